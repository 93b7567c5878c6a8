// Two RDO lanes around the shared original cache. A CTU start refills the cache
// half that the CTU before last used, once the previous fill is done and neither
// lane still has a job reading that half. The lanes keep taking jobs of the other
// half meanwhile and take jobs of the new half from the cycle after its fill
// completes, which is also when the source slot goes back to fetch.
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
          tpz_commit_if.sink   commit0,
          tpz_commit_if.sink   commit1,
          tpz_fs_wr_if.lane    fs_wr0,
          tpz_fs_wr_if.lane    fs_wr1
);

  cache_req_t [NumLanes-1:0] cache_req;
  sample_t [NumLanes-1:0][BeatElems-1:0] cache_data;
  logic [NumLanes-1:0][1:0] region_busy;
  loop_link_t [NumLanes-1:0] loop_link;

  // CTU start and fill
  logic filling;
  logic [1:0] half_ready;
  logic fill_done;
  logic next_region;
  logic ctu_start;
  slot_t slot_q;

  assign ctu_in.ready = !filling && !region_busy[0][next_region] && !region_busy[1][next_region];
  assign ctu_start = ctu_in.valid && ctu_in.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling <= 1'b0;
      half_ready <= '0;
      next_region <= 1'b0;
    end else if (ctu_start) begin
      filling <= 1'b1;
      half_ready[next_region] <= 1'b0;
      next_region <= !next_region;
    end else if (fill_done) begin
      filling <= 1'b0;
      half_ready[!next_region] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ctu_start) slot_q <= ctu_in.desc.slot;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) slot_free.release_valid <= 1'b0;
    else slot_free.release_valid <= fill_done;
  end

  assign slot_free.release_slot = slot_q;

  tpz_rdo_cache u_cache (
      .clk        (clk),
      .rst_n      (rst_n),
      .fill_start (ctu_start),
      .fill_region(next_region),
      .fill_slot  (ctu_in.desc.slot),
      .fill_done  (fill_done),
      .src_rd     (src_rd),
      .read_req   (cache_req),
      .read_data  (cache_data)
  );

  tpz_rdo_lane #(
      .LaneIndex(1'b0)
  ) u_lane0 (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .job        (job0),
      .result     (result0),
      .commit     (commit0),
      .fs_wr      (fs_wr0),
      .half_ready (half_ready),
      .cache_req  (cache_req[0]),
      .cache_data (cache_data[0]),
      .region_busy(region_busy[0]),
      .loop_out   (loop_link[0]),
      .loop_in    (loop_link[1])
  );

  tpz_rdo_lane #(
      .LaneIndex(1'b1)
  ) u_lane1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .job        (job1),
      .result     (result1),
      .commit     (commit1),
      .fs_wr      (fs_wr1),
      .half_ready (half_ready),
      .cache_req  (cache_req[1]),
      .cache_data (cache_data[1]),
      .region_busy(region_busy[1]),
      .loop_out   (loop_link[1]),
      .loop_in    (loop_link[0])
  );

endmodule
