// Original samples of the CTU for both lanes, filled from the source slot.
// Luma is held a 32x32 quadrant at a time in two buffers (Q0 and Q2 share one,
// Q1 and Q3 the other) and chroma whole. Each lane has its own copy of four
// banks, so both lanes read a beat every cycle without conflicts.
module tpz_rdo_cache
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              ctu_start,
    input  slot_t                                             ctu_slot,
    input  logic                [         3:0]                quadrant_inside,
           tpz_src_rd_if.reader                               src_rd,
           tpz_slot_if.source                                 slot_free,
    input  logic                [         1:0]                retire_request,
    input  logic                [         1:0]                buffer_busy,
    output logic                [         1:0]                buffer_valid,
    output logic                [         1:0][          1:0] buffer_quadrant,
    output logic                                              chroma_valid,
    input  cache_req_t          [NumLanes-1:0]                read_req,
    output sample_t             [NumLanes-1:0][BeatElems-1:0] read_data
);

  // Fill steps in order: Q0, chroma, Q1, Q2, Q3
  typedef enum logic [2:0] {
    StepQ0 = 3'd0,
    StepChroma = 3'd1,
    StepQ1 = 3'd2,
    StepQ2 = 3'd3,
    StepQ3 = 3'd4,
    StepDone = 3'd5
  } step_e;

  step_e step;
  logic [5:0] fill_row;
  slot_t slot;
  logic slot_held;
  logic [3:0] quadrant_present;

  logic [1:0] step_quadrant;
  logic step_is_luma;
  logic step_needed;
  logic step_blocked;
  logic [5:0] step_rows;
  logic issue;
  logic step_end;

  always_comb begin
    step_is_luma = step != StepChroma;
    case (step)
      StepQ0:  step_quadrant = 2'd0;
      StepQ1:  step_quadrant = 2'd1;
      StepQ2:  step_quadrant = 2'd2;
      default: step_quadrant = 2'd3;
    endcase
    step_needed = (step == StepChroma) || (step != StepDone && quadrant_present[step_quadrant]);
    step_blocked = step_is_luma && buffer_valid[step_quadrant[0]];
    step_rows = step_is_luma ? 6'd31 : 6'd63;
    issue = slot_held && step != StepDone && step_needed && !step_blocked;
    step_end = issue && fill_row == step_rows;
  end

  // Fill sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= StepDone;
      fill_row <= '0;
      slot_held <= 1'b0;
      quadrant_present <= '0;
    end else if (ctu_start) begin
      step <= StepQ0;
      fill_row <= '0;
      slot_held <= 1'b1;
      quadrant_present <= quadrant_inside;
    end else if (slot_held) begin
      if (step == StepDone) begin
        slot_held <= 1'b0;
      end else if (!step_needed || step_end) begin
        step <= step_e'(step + 3'd1);
        fill_row <= '0;
      end else if (issue) begin
        fill_row <= fill_row + 6'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctu_start) slot <= ctu_slot;
  end

  // Slot reads
  always_comb begin
    src_rd.en   = issue;
    src_rd.slot = slot;
    if (step_is_luma) begin
      src_rd.addr = {1'b0, step_quadrant[1], fill_row[4:0], step_quadrant[0]};
    end else begin
      src_rd.addr = SrcAddrW'(SrcCbBase) + SrcAddrW'(fill_row);
    end
  end

  // The slot goes back in the cycle after the last read, or at the next CTU start
  // when the tree finished the CTU before a quadrant it never used was filled
  always_comb begin
    slot_free.release_valid = slot_held && (step == StepDone || ctu_start);
    slot_free.release_slot  = slot;
  end

  // Bank writes one cycle after the read
  logic write_valid;
  logic write_chroma;
  logic write_region;
  logic [4:0] write_row;
  logic write_last;
  logic [1:0] write_quadrant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= issue && !ctu_start;
    end
    write_chroma <= !step_is_luma;
    write_region <= step_is_luma ? step_quadrant[0] : fill_row[5];
    write_row <= fill_row[4:0];
    write_last <= step_end;
    write_quadrant <= step_quadrant;
  end

  // Resident contents
  always_ff @(posedge clk) begin
    if (!rst_n || ctu_start) begin
      buffer_valid <= '0;
      chroma_valid <= 1'b0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (write_valid && write_last && !write_chroma && write_region == b[0]) begin
          buffer_valid[b] <= 1'b1;
        end else if (retire_request[b] && !buffer_busy[b]) begin
          buffer_valid[b] <= 1'b0;
        end
      end
      if (write_valid && write_last && write_chroma) chroma_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_quadrant <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (write_valid && write_last && !write_chroma && write_region == b[0]) begin
          buffer_quadrant[b] <= write_quadrant;
        end
      end
    end
  end

  // Bank of a 4-sample group, skewed by row so every beat shape hits four banks
  function automatic logic [1:0] bank_of(input logic [1:0] group, input logic [1:0] row);
    logic [1:0] skew;
    case (row)
      2'd0: skew = 2'd0;
      2'd1: skew = 2'd2;
      2'd2: skew = 2'd1;
      default: skew = 2'd3;
    endcase
    return group ^ skew;
  endfunction

  logic [CacheBanks-1:0][CacheWordW-1:0] write_word;
  logic [CacheAddrW-1:0] write_addr;

  always_comb begin
    write_addr = {write_chroma, write_region, write_row};
    for (int k = 0; k < CacheBanks; k++) begin
      logic [1:0] low_group;
      low_group = 2'(k) ^ bank_of(2'd0, write_row[1:0]);
      write_word[k] = {
        src_rd.rdata[SampleW*CacheGroup*(int'(low_group)+4)+:SampleW*CacheGroup],
        src_rd.rdata[SampleW*CacheGroup*int'(low_group)+:SampleW*CacheGroup]
      };
    end
  end

  // Lane copies
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic [CacheBanks-1:0][CacheAddrW-1:0] read_addr;
    logic [CacheBanks-1:0][CacheWordW-1:0] bank_data;
    logic [3:0][1:0] group_bank;
    logic [3:0] group_half;
    logic [3:0][1:0] group_bank_q;
    logic [3:0] group_half_q;

    always_comb begin
      read_addr = '0;
      for (int i = 0; i < 4; i++) begin
        logic [4:0] row;
        logic [2:0] group;
        case (read_req[lane].log2_size)
          3'd2: begin
            row   = read_req[lane].row + 5'(i);
            group = read_req[lane].group;
          end
          3'd3: begin
            row   = read_req[lane].row + 5'(i / 2);
            group = read_req[lane].group + 3'(i % 2);
          end
          default: begin
            row   = read_req[lane].row;
            group = read_req[lane].group + 3'(i);
          end
        endcase
        group_bank[i] = bank_of(group[1:0], row[1:0]);
        group_half[i] = group[2];
        read_addr[group_bank[i]] = {read_req[lane].chroma, read_req[lane].region, row};
      end
    end

    for (genvar k = 0; k < CacheBanks; k++) begin : g_bank
      tpz_ram_1r1w #(
          .Depth(CacheDepth),
          .Width(CacheWordW)
      ) u_bank (
          .clk    (clk),
          .wr_en  (write_valid),
          .wr_addr(write_addr),
          .wr_data(write_word[k]),
          .rd_en  (read_req[lane].valid),
          .rd_addr(read_addr[k]),
          .rd_data(bank_data[k])
      );
    end

    always_ff @(posedge clk) begin
      group_bank_q <= group_bank;
      group_half_q <= group_half;
    end

    always_comb begin
      for (int e = 0; e < BeatElems; e++) begin
        logic [CacheWordW-1:0] word;
        word = bank_data[group_bank_q[e/4]];
        read_data[lane][e] = word[SampleW*(CacheGroup*group_half_q[e/4]+e%4)+:SampleW];
      end
    end
  end

endmodule
