// Read port into one source slot, data one cycle after the request
interface tpz_src_rd_if;
  import tpz_pkg::*;

  logic en;
  slot_t slot;
  logic [SrcAddrW-1:0] addr;
  logic [SrcWordW-1:0] rdata;

  modport reader(output en, output slot, output addr, input rdata);
  modport ring(input en, input slot, input addr, output rdata);
endinterface
