// Final store write of one 4x4 block by one RDO lane
interface tpz_fs_wr_if;
  import tpz_pkg::*;

  logic en;
  logic half;
  logic [FsAddrW-1:0] addr;
  logic [BlkReconW-1:0] recon;
  logic [BlkLevelW-1:0] levels;

  modport lane(output en, output half, output addr, output recon, output levels);
  modport store(input en, input half, input addr, input recon, input levels);
endinterface
