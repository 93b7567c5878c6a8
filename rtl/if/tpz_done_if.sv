// Picture finished on both streams, from tpz_out to tpz_ctl
interface tpz_done_if;
  import tpz_pkg::*;

  logic valid;
  tag_t tag;

  modport source(output valid, output tag);
  modport sink(input valid, input tag);
endinterface
