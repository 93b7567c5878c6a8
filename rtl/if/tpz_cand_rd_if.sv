// Candidate store read port and half release, tpz_tree into tpz_rmd
interface tpz_cand_rd_if;
  import tpz_pkg::*;

  logic en;
  logic half;
  logic [PuIdxW-1:0] pu;
  cand_t rdata;
  // Rough split choice of the CU whose 2Nx2N PU is read, with rdata; NarrowNone from depth 3 on
  narrow_e narrow;
  // CUs of depths 0 to 2 narrowed to their split in the half being read, by PU index
  logic [NarrowPus-1:0] narrowed_split;
  logic release_valid;

  modport reader(
      output en,
      output half,
      output pu,
      output release_valid,
      input rdata,
      input narrow,
      input narrowed_split
  );
  modport store(
      input en,
      input half,
      input pu,
      input release_valid,
      output rdata,
      output narrow,
      output narrowed_split
  );
endinterface
