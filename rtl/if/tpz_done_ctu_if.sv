// Encoded CTU handed from tpz_tree to tpz_out
interface tpz_done_ctu_if;
  import tpz_pkg::*;

  logic valid;
  logic ready;
  ctu_done_t info;

  modport source(output valid, output info, input ready);
  modport sink(input valid, input info, output ready);
endinterface
