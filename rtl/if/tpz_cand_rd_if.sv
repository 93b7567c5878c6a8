// Candidate store read port and half release, tpz_tree into tpz_rmd
interface tpz_cand_rd_if;
  import tpz_pkg::*;

  logic en;
  logic half;
  logic [PuIdxW-1:0] pu;
  cand_t rdata;
  // Rough split choice of the CU whose 2Nx2N PU is read, with rdata; NarrowNone from depth 3 on
  narrow_e narrow;
  logic release_valid;

  modport reader(output en, output half, output pu, output release_valid, input rdata, input narrow);
  modport store(input en, input half, input pu, input release_valid, output rdata, output narrow);
endinterface
