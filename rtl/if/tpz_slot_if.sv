// Source slot returned to tpz_fetch by its last reader
interface tpz_slot_if;
  import tpz_pkg::*;

  logic  release_valid;
  slot_t release_slot;

  modport source(output release_valid, output release_slot);
  modport sink(input release_valid, input release_slot);
endinterface
