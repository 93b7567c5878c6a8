// Next queued picture, from tpz_ctl to tpz_fetch
interface tpz_pic_if;
  import tpz_pkg::*;

  logic valid;
  logic ready;
  tag_t tag;

  modport source(output valid, output tag, input ready);
  modport sink(input valid, input tag, output ready);
endinterface
