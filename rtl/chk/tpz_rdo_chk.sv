// Protocol and invariant checks for tpz_rdo
module tpz_rdo_chk
  import tpz_pkg::*;
  import tpz_rdo_pkg::LaneLatency8x8;
  import tpz_rdo_pkg::LaneLatency16x16;
#(
    parameter int unsigned CtxDepth = 32
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ctu_valid,
    input logic                     ctu_ready,
    input ctu_desc_t                ctu_desc,
    input logic                     src_en,
    input slot_t                    src_slot,
    input logic      [SrcAddrW-1:0] src_addr,
    input logic                     release_valid,
    input slot_t                    release_slot,
    input logic      [NumLanes-1:0] job_valid,
    input logic      [NumLanes-1:0] job_ready,
    input job_t      [NumLanes-1:0] job,
    input logic      [NumLanes-1:0] result_valid,
    input logic      [NumLanes-1:0] result_ready,
    input result_t   [NumLanes-1:0] result,
    input logic      [NumLanes-1:0] fs_en
);

  localparam int unsigned CountW = $clog2(CtxDepth + 1);
  localparam int unsigned PtrW = $clog2(CtxDepth);

  logic ctu_take;
  logic [NumLanes-1:0] job_take;
  logic [NumLanes-1:0] result_take;
  logic [31:0] now;

  assign ctu_take = ctu_valid && ctu_ready;
  assign job_take = job_valid & job_ready;
  assign result_take = result_valid & result_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now + 32'd1;
  end

  // verilog_format: off
  // CTU start and slot handshakes
  a_ctu_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({ctu_valid, ctu_ready}));
  a_ctu_hold: assert property (@(posedge clk) disable iff (!rst_n)
      ctu_valid && !ctu_ready |=> ctu_valid && $stable(ctu_desc));
  a_outputs_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({release_valid, src_en, fs_en, job_ready}));
  // verilog_format: on

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic [7:0] issued_id[CtxDepth];
    logic [31:0] issued_at[CtxDepth];
    logic issued_wide[CtxDepth];
    logic [PtrW-1:0] push_ptr;
    logic [PtrW-1:0] pop_ptr;
    logic [CountW-1:0] in_flight;
    logic [15:0] word_credit;
    logic [15:0] job_words;

    // Jobs in flight
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        push_ptr  <= '0;
        pop_ptr   <= '0;
        in_flight <= '0;
      end else begin
        if (job_take[lane]) push_ptr <= push_ptr + PtrW'(1);
        if (result_take[lane]) pop_ptr <= pop_ptr + PtrW'(1);
        in_flight <= in_flight + CountW'(job_take[lane]) - CountW'(result_take[lane]);
      end
      if (job_take[lane]) begin
        issued_id[push_ptr]   <= job[lane].id;
        issued_at[push_ptr]   <= now;
        issued_wide[push_ptr] <= job[lane].log2_size == 3'd4;
      end
    end

    // Final store words owed by jobs with write_fs
    assign job_words = (job_take[lane] && job[lane].write_fs)
        ? 16'(1) << (2 * job[lane].log2_size - 4) : 16'd0;

    always_ff @(posedge clk) begin
      if (!rst_n) word_credit <= '0;
      else word_credit <= word_credit + job_words - 16'(fs_en[lane]);
    end

    // verilog_format: off
    // Job and result handshakes
    a_job_known: assert property (@(posedge clk) disable iff (!rst_n)
        !$isunknown(job_valid[lane]));
    a_job_hold: assert property (@(posedge clk) disable iff (!rst_n)
        job_valid[lane] && !job_ready[lane] |=> job_valid[lane] && $stable(job[lane]));
    a_result_known: assert property (@(posedge clk) disable iff (!rst_n)
        !$isunknown(result_valid[lane]));
    a_result_hold: assert property (@(posedge clk) disable iff (!rst_n)
        result_valid[lane] && !result_ready[lane] |=> result_valid[lane] && $stable(result[lane]));

    // Jobs the lanes can run in this build
    a_job_size: assert property (@(posedge clk) disable iff (!rst_n)
        job_take[lane] |-> job[lane].log2_size inside {3'd3, 3'd4});
    a_job_chroma_size: assert property (@(posedge clk) disable iff (!rst_n)
        job_take[lane] && job[lane].comp != CompY |-> job[lane].log2_size == 3'd3);
    a_job_mode: assert property (@(posedge clk) disable iff (!rst_n)
        job_take[lane] |-> job[lane].mode == ModeDc);

    // Results in issue order, no earlier than the lane latency, never more in
    // flight than the lane has result slots
    a_no_overflow: assert property (@(posedge clk) disable iff (!rst_n)
        in_flight <= CountW'(CtxDepth));
    a_no_underflow: assert property (@(posedge clk) disable iff (!rst_n)
        result_valid[lane] |-> in_flight != '0);
    a_in_order: assert property (@(posedge clk) disable iff (!rst_n)
        result_take[lane] |-> result[lane].id == issued_id[pop_ptr]);
    a_latency: assert property (@(posedge clk) disable iff (!rst_n)
        result_take[lane] |-> now - issued_at[pop_ptr]
            >= (issued_wide[pop_ptr] ? LaneLatency16x16 : LaneLatency8x8));

    // No final store write without write_fs
    a_fs_with_write_fs: assert property (@(posedge clk) disable iff (!rst_n)
        fs_en[lane] |-> word_credit != '0);
    // verilog_format: on
  end

  // Result stalls per lane
  c_lane0_result_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid[0] && !result_ready[0]);

  c_lane1_result_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid[1] && !result_ready[1]);

  c_both_lanes_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      g_lane[0].in_flight != '0 && g_lane[1].in_flight != '0);

  // Source slot: reads name only the slot of the open CTU, and it goes back once
  logic  held;
  slot_t held_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) held <= 1'b0;
    else if (ctu_take) held <= 1'b1;
    else if (release_valid) held <= 1'b0;
    if (ctu_take) held_slot <= ctu_desc.slot;
  end

  // verilog_format: off
  a_release_owned: assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> held && release_slot == held_slot);
  a_read_owned: assert property (@(posedge clk) disable iff (!rst_n)
      src_en |-> held && src_slot == held_slot);
  a_read_range: assert property (@(posedge clk) disable iff (!rst_n)
      src_en |-> src_addr < SrcAddrW'(SrcWords));
  // verilog_format: on

  // Cache hit before use: every row of the job's quadrant, or every chroma row,
  // was read since the CTU start, and the quadrant that replaces it was not
  logic [3:0][5:0] luma_rows;
  logic [6:0] chroma_rows;
  logic [1:0] read_quadrant;

  assign read_quadrant = {src_addr[6], src_addr[0]};

  always_ff @(posedge clk) begin
    if (!rst_n || ctu_take) begin
      luma_rows   <= '0;
      chroma_rows <= '0;
    end else if (src_en) begin
      if (src_addr[7]) chroma_rows <= chroma_rows + 7'd1;
      else luma_rows[read_quadrant] <= luma_rows[read_quadrant] + 6'd1;
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_hit
    logic [1:0] quadrant;

    assign quadrant = {job[lane].y4[3], job[lane].x4[3]};

    // verilog_format: off
    a_luma_hit: assert property (@(posedge clk) disable iff (!rst_n)
        job_take[lane] && job[lane].comp == CompY
        |-> luma_rows[quadrant] == 6'd32
            && (quadrant[1] || luma_rows[{1'b1, quadrant[0]}] == '0));
    a_chroma_hit: assert property (@(posedge clk) disable iff (!rst_n)
        job_take[lane] && job[lane].comp != CompY |-> chroma_rows == 7'd64);
    // verilog_format: on
  end

endmodule
