// CTU descriptor handshake between stages
interface tpz_desc_if;
  import tpz_pkg::*;

  logic valid;
  logic ready;
  ctu_desc_t desc;

  modport source(output valid, output desc, input ready);
  modport sink(input valid, input desc, output ready);
endinterface
