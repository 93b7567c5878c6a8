// Final CTU store and decision list, two halves of two lane banks each.
// The lanes write one half while tpz_out reads the other, so every RAM sees
// either writes or reads in a cycle and a single port is enough. A bank bit
// per store word names the lane that wrote it last, and reads return that bank.
module tpz_tree_fs
  import tpz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    tpz_fs_wr_if.store fs_wr0,
    tpz_fs_wr_if.store fs_wr1,
    tpz_fs_rd_if.store fs_rd,

    // Decision list writes
    input logic                    dl_wr_en,
    input logic                    dl_wr_half,
    input logic      [DlAddrW-1:0] dl_wr_addr,
    input dl_entry_t               dl_wr_data
);

  localparam int unsigned NumHalves = 2;
  localparam int unsigned DlW = $bits(dl_entry_t);

  logic [NumLanes-1:0] wr_en;
  logic [NumLanes-1:0] wr_half;
  logic [NumLanes-1:0][FsAddrW-1:0] wr_addr;
  logic [NumLanes-1:0][BlkReconW-1:0] wr_recon;
  logic [NumLanes-1:0][BlkLevelW-1:0] wr_levels;

  assign wr_en = {fs_wr1.en, fs_wr0.en};
  assign wr_half = {fs_wr1.half, fs_wr0.half};
  assign wr_addr = {fs_wr1.addr, fs_wr0.addr};
  assign wr_recon = {fs_wr1.recon, fs_wr0.recon};
  assign wr_levels = {fs_wr1.levels, fs_wr0.levels};

  // Bank bits, one per store word, set by every lane write
  logic [NumHalves-1:0][FsWords-1:0] bank_bit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_bit <= '0;
    end else begin
      for (int b = 0; b < NumLanes; b++) begin
        if (wr_en[b]) bank_bit[wr_half[b]][wr_addr[b]] <= b != 0;
      end
    end
  end

  // Read selects, held with the RAM outputs
  logic recon_half_q;
  logic recon_bank_q;
  logic level_half_q;
  logic level_bank_q;
  logic dl_half_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recon_half_q <= 1'b0;
      recon_bank_q <= 1'b0;
      level_half_q <= 1'b0;
      level_bank_q <= 1'b0;
      dl_half_q    <= 1'b0;
    end else begin
      if (fs_rd.recon_en) begin
        recon_half_q <= fs_rd.half;
        recon_bank_q <= bank_bit[fs_rd.half][fs_rd.recon_addr];
      end
      if (fs_rd.level_en) begin
        level_half_q <= fs_rd.half;
        level_bank_q <= bank_bit[fs_rd.half][fs_rd.level_addr];
      end
      if (fs_rd.dl_en) dl_half_q <= fs_rd.half;
    end
  end

  // Store RAMs
  logic [NumHalves-1:0][NumLanes-1:0][BlkReconW-1:0] recon_rdata;
  logic [NumHalves-1:0][NumLanes-1:0][BlkLevelW-1:0] level_rdata;
  logic [NumHalves-1:0][DlW-1:0] dl_rdata;

  for (genvar h = 0; h < NumHalves; h++) begin : g_half
    for (genvar b = 0; b < NumLanes; b++) begin : g_bank
      logic write;
      logic recon_read;
      logic level_read;

      assign write = wr_en[b] && wr_half[b] == (h != 0);
      assign recon_read = fs_rd.recon_en && fs_rd.half == (h != 0);
      assign level_read = fs_rd.level_en && fs_rd.half == (h != 0);

      tpz_ram_1rw #(
          .Depth(FsWords),
          .Width(BlkReconW)
      ) u_recon (
          .clk  (clk),
          .en   (write || recon_read),
          .we   (write),
          .addr (write ? wr_addr[b] : fs_rd.recon_addr),
          .wdata(wr_recon[b]),
          .rdata(recon_rdata[h][b])
      );

      tpz_ram_1rw #(
          .Depth(FsWords),
          .Width(BlkLevelW)
      ) u_levels (
          .clk  (clk),
          .en   (write || level_read),
          .we   (write),
          .addr (write ? wr_addr[b] : fs_rd.level_addr),
          .wdata(wr_levels[b]),
          .rdata(level_rdata[h][b])
      );
    end

    logic dl_write;
    logic dl_read;

    assign dl_write = dl_wr_en && dl_wr_half == (h != 0);
    assign dl_read  = fs_rd.dl_en && fs_rd.half == (h != 0);

    tpz_ram_1rw #(
        .Depth(DlEntries),
        .Width(DlW)
    ) u_dl (
        .clk  (clk),
        .en   (dl_write || dl_read),
        .we   (dl_write),
        .addr (dl_write ? dl_wr_addr : fs_rd.dl_addr),
        .wdata(dl_wr_data),
        .rdata(dl_rdata[h])
    );
  end

  assign fs_rd.recon_rdata = recon_rdata[recon_half_q][recon_bank_q];
  assign fs_rd.level_rdata = level_rdata[level_half_q][level_bank_q];
  assign fs_rd.dl_rdata = dl_entry_t'(dl_rdata[dl_half_q]);

endmodule
