// Source slots and downsampled companions with their write and read port selection
module tpz_fetch_ring
  import tpz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  [1:0]               src_we,
    input slot_t [1:0]               src_slot,
    input logic  [1:0][SrcAddrW-1:0] src_addr,
    input logic  [1:0][SrcWordW-1:0] src_wdata,
    input logic  [1:0]               ds_we,
    input logic  [1:0][ DsAddrW-1:0] ds_addr,
    input logic  [1:0][ DsWordW-1:0] ds_wdata,

    tpz_ds_rd_if.ring  ds_rd,
    tpz_src_rd_if.ring rmd_rd,
    tpz_src_rd_if.ring rdo_rd
);

  logic [NumSlots-1:0][SrcWordW-1:0] src_rdata;
  logic [NumSlots-1:0][DsWordW-1:0] ds_rdata;
  slot_t ds_slot_q;
  slot_t rmd_slot_q;
  slot_t rdo_slot_q;

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    logic [1:0] lane_hit;
    logic rmd_hit;
    logic rdo_hit;
    logic src_en;
    logic [SrcAddrW-1:0] src_port_addr;
    logic [1:0] ds_lane_hit;
    logic ds_reader_hit;
    logic ds_en;
    logic [DsAddrW-1:0] ds_port_addr;

    // Source slot port: a lane while fetch fills it, otherwise one reader
    assign lane_hit[0] = src_we[0] && (src_slot[0] == slot_t'(s));
    assign lane_hit[1] = src_we[1] && (src_slot[1] == slot_t'(s));
    assign rmd_hit = rmd_rd.en && (rmd_rd.slot == slot_t'(s));
    assign rdo_hit = rdo_rd.en && (rdo_rd.slot == slot_t'(s));
    assign src_en = |lane_hit || rmd_hit || rdo_hit;

    always_comb begin
      if (lane_hit[0]) src_port_addr = src_addr[0];
      else if (lane_hit[1]) src_port_addr = src_addr[1];
      else if (rmd_hit) src_port_addr = rmd_rd.addr;
      else src_port_addr = rdo_rd.addr;
    end

    tpz_ram_1rw #(
        .Depth(SrcWords),
        .Width(SrcWordW)
    ) u_src (
        .clk  (clk),
        .en   (src_en),
        .we   (|lane_hit),
        .addr (src_port_addr),
        .wdata(lane_hit[1] ? src_wdata[1] : src_wdata[0]),
        .rdata(src_rdata[s])
    );

    // Companion port
    assign ds_lane_hit[0] = ds_we[0] && (src_slot[0] == slot_t'(s));
    assign ds_lane_hit[1] = ds_we[1] && (src_slot[1] == slot_t'(s));
    assign ds_reader_hit = ds_rd.en && (ds_rd.slot == slot_t'(s));
    assign ds_en = |ds_lane_hit || ds_reader_hit;

    always_comb begin
      if (ds_lane_hit[0]) ds_port_addr = ds_addr[0];
      else if (ds_lane_hit[1]) ds_port_addr = ds_addr[1];
      else ds_port_addr = ds_rd.addr;
    end

    tpz_ram_1rw #(
        .Depth(DsWords),
        .Width(DsWordW)
    ) u_ds (
        .clk  (clk),
        .en   (ds_en),
        .we   (|ds_lane_hit),
        .addr (ds_port_addr),
        .wdata(ds_lane_hit[1] ? ds_wdata[1] : ds_wdata[0]),
        .rdata(ds_rdata[s])
    );
  end

  // Read data follows the slot named one cycle earlier
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ds_slot_q  <= '0;
      rmd_slot_q <= '0;
      rdo_slot_q <= '0;
    end else begin
      if (ds_rd.en) ds_slot_q <= ds_rd.slot;
      if (rmd_rd.en) rmd_slot_q <= rmd_rd.slot;
      if (rdo_rd.en) rdo_slot_q <= rdo_rd.slot;
    end
  end

  always_comb begin
    ds_rd.rdata  = '0;
    rmd_rd.rdata = '0;
    rdo_rd.rdata = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (ds_slot_q == slot_t'(s)) ds_rd.rdata = ds_rdata[s];
      if (rmd_slot_q == slot_t'(s)) rmd_rd.rdata = src_rdata[s];
      if (rdo_slot_q == slot_t'(s)) rdo_rd.rdata = src_rdata[s];
    end
  end

endmodule
