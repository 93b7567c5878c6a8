// Read port into one downsampled companion, data one cycle after the request
interface tpz_ds_rd_if;
  import tpz_pkg::*;

  logic en;
  slot_t slot;
  logic [DsAddrW-1:0] addr;
  logic [DsWordW-1:0] rdata;

  modport reader(output en, output slot, output addr, input rdata);
  modport ring(input en, input slot, input addr, output rdata);
endinterface
