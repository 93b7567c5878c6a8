// Final store and decision list reads by tpz_out, data one cycle after the request
interface tpz_fs_rd_if;
  import tpz_pkg::*;

  logic recon_en;
  logic [FsAddrW-1:0] recon_addr;
  logic [BlkReconW-1:0] recon_rdata;
  logic level_en;
  logic [FsAddrW-1:0] level_addr;
  logic [BlkLevelW-1:0] level_rdata;
  logic dl_en;
  logic [DlAddrW-1:0] dl_addr;
  dl_entry_t dl_rdata;
  logic half;
  logic release_valid;

  modport reader(
      output recon_en,
      output recon_addr,
      output level_en,
      output level_addr,
      output dl_en,
      output dl_addr,
      output half,
      output release_valid,
      input recon_rdata,
      input level_rdata,
      input dl_rdata
  );
  modport store(
      input recon_en,
      input recon_addr,
      input level_en,
      input level_addr,
      input dl_en,
      input dl_addr,
      input half,
      input release_valid,
      output recon_rdata,
      output level_rdata,
      output dl_rdata
  );
endinterface
