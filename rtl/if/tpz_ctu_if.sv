// CTU descriptor with its preprocessing result and candidate store half
interface tpz_ctu_if;
  import tpz_pkg::*;

  logic valid;
  logic ready;
  ctu_desc_t desc;
  pre_res_t pre;
  logic cand_half;

  modport source(output valid, output desc, output pre, output cand_half, input ready);
  modport sink(input valid, input desc, input pre, input cand_half, output ready);
endinterface
