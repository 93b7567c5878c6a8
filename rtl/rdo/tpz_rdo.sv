// Two RDO lanes around the original sample cache.
// A CTU start from the tree begins the cache fill from its source slot. We take
// it only when neither lane offers or still reads a job of the previous CTU,
// because the fill overwrites the buffers those jobs read.
module tpz_rdo
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          tpz_cfg_if.unit      cfg,
          tpz_desc_if.sink     ctu_in,
          tpz_src_rd_if.reader src_rd,
          tpz_slot_if.source   slot_free,
          tpz_job_if.sink      job0,
          tpz_job_if.sink      job1,
          tpz_result_if.source result0,
          tpz_result_if.source result1,
          tpz_fs_wr_if.lane    fs_wr0,
          tpz_fs_wr_if.lane    fs_wr1
);

  logic [1:0] buffer_valid;
  logic [1:0][1:0] buffer_quadrant;
  logic chroma_valid;
  cache_req_t [NumLanes-1:0] cache_req;
  sample_t [NumLanes-1:0][BeatElems-1:0] cache_data;
  logic [NumLanes-1:0] pending_luma;
  logic [NumLanes-1:0][1:0] pending_quadrant;
  logic [NumLanes-1:0][1:0] luma_reading;
  logic [NumLanes-1:0] reads_idle;

  // CTU start
  logic ctu_start;
  logic [WidthW-1:0] picture_width;
  logic [HeightW-1:0] picture_height;
  logic [3:0] quadrant_inside;

  assign ctu_in.ready = &reads_idle && !job0.valid && !job1.valid;
  assign ctu_start = ctu_in.valid && ctu_in.ready;
  assign picture_width = cfg.ring[ctu_in.desc.tag].width;
  assign picture_height = cfg.ring[ctu_in.desc.tag].height;

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      logic [ WidthW-1:0] left;
      logic [HeightW-1:0] top;
      left = WidthW'({ctu_in.desc.ctu_x, q[0], 5'b0});
      top = HeightW'({ctu_in.desc.ctu_y, q[1], 5'b0});
      quadrant_inside[q] = left < picture_width && top < picture_height;
    end
  end

  // Luma buffer hand-over: a buffer is given up once a lane offers a job for the
  // quadrant that replaces it (or a later one) and no lane reads or offers a job
  // for the quadrant it holds. Jobs must come in quadrant order across both lanes.
  logic [1:0] retire_request;
  logic [1:0] buffer_busy;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      retire_request[b] = 1'b0;
      buffer_busy[b] = 1'b0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (pending_luma[lane] && 3'(pending_quadrant[lane]) >= 3'(buffer_quadrant[b]) + 3'd2) begin
          retire_request[b] = 1'b1;
        end
        if (pending_luma[lane] && pending_quadrant[lane] == buffer_quadrant[b]) begin
          buffer_busy[b] = 1'b1;
        end
        if (luma_reading[lane][b]) buffer_busy[b] = 1'b1;
      end
    end
  end

  tpz_rdo_cache u_cache (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctu_start      (ctu_start),
      .ctu_slot       (ctu_in.desc.slot),
      .quadrant_inside(quadrant_inside),
      .src_rd         (src_rd),
      .slot_free      (slot_free),
      .retire_request (retire_request),
      .buffer_busy    (buffer_busy),
      .buffer_valid   (buffer_valid),
      .buffer_quadrant(buffer_quadrant),
      .chroma_valid   (chroma_valid),
      .read_req       (cache_req),
      .read_data      (cache_data)
  );

  tpz_rdo_lane u_lane0 (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .job             (job0),
      .result          (result0),
      .fs_wr           (fs_wr0),
      .buffer_valid    (buffer_valid),
      .buffer_quadrant (buffer_quadrant),
      .chroma_valid    (chroma_valid),
      .cache_req       (cache_req[0]),
      .cache_data      (cache_data[0]),
      .pending_luma    (pending_luma[0]),
      .pending_quadrant(pending_quadrant[0]),
      .luma_reading    (luma_reading[0]),
      .reads_idle      (reads_idle[0])
  );

  tpz_rdo_lane u_lane1 (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .job             (job1),
      .result          (result1),
      .fs_wr           (fs_wr1),
      .buffer_valid    (buffer_valid),
      .buffer_quadrant (buffer_quadrant),
      .chroma_valid    (chroma_valid),
      .cache_req       (cache_req[1]),
      .cache_data      (cache_data[1]),
      .pending_luma    (pending_luma[1]),
      .pending_quadrant(pending_quadrant[1]),
      .luma_reading    (luma_reading[1]),
      .reads_idle      (reads_idle[1])
  );

endmodule
