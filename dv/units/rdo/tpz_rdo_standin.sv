// Behavioural stand-in for tpz_rdo that codes every job through the model, used to check the testbench itself
module tpz_rdo
  import tpz_pkg::*;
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

  import "DPI-C" function void standin_code_job(
    input int comp,
    input int log2_size,
    input int mode,
    input int qp,
    input int bit_depth,
    input int chroma_offset,
    input int strong_smooth,
    input int refs[MaxRefs],
    input int original[1024],
    input int costs[NumCosts],
    output int sse,
    output int rate,
    output int cbf,
    output int recon[1024],
    output int levels[1024]
  );

  localparam int PendingDepth = 8;

  typedef struct {
    int id;
    int due;
    int sse;
    int rate;
    int cbf;
    int comp;
    int x4;
    int y4;
    int log2_size;
    int scratch;
    int recon[1024];
    int levels[1024];
  } pending_t;

  // Fill of the whole CTU, one word a cycle
  logic filling;
  logic read_pending;
  int fill_addr;
  int read_addr;
  slot_t fill_slot;
  logic [SampleW-1:0] original[SrcWords][SrcWordSamples];

  assign ctu_in.ready = rst_n && !filling;
  assign src_rd.en = filling && fill_addr < SrcWords;
  assign src_rd.slot = fill_slot;
  assign src_rd.addr = SrcAddrW'(fill_addr);

  always_ff @(posedge clk) begin
    slot_free.release_valid <= 1'b0;
    read_pending <= src_rd.en;
    read_addr <= fill_addr;
    if (read_pending) begin
      for (int k = 0; k < SrcWordSamples; k++)
      original[read_addr][k] <= src_rd.rdata[SampleW*k+:SampleW];
    end
    if (!rst_n) begin
      filling <= 1'b0;
      read_pending <= 1'b0;
      fill_addr <= 0;
    end else if (ctu_in.valid && ctu_in.ready) begin
      filling   <= 1'b1;
      fill_addr <= 0;
      fill_slot <= ctu_in.desc.slot;
    end else if (filling && fill_addr < SrcWords) begin
      fill_addr <= fill_addr + 1;
    end else if (filling && !read_pending) begin
      filling <= 1'b0;
      slot_free.release_valid <= 1'b1;
      slot_free.release_slot <= fill_slot;
    end
  end

  // Coding at accept time
  int now;

  always_ff @(posedge clk) begin
    if (!rst_n) now <= 0;
    else now <= now + 1;
  end

  function automatic int store_address(int comp, int column, int row);
    if (comp == 0) return 16 * row + column;
    return (comp == 1 ? FsCbBase : FsCrBase) + 8 * row + column;
  endfunction

  function automatic void code_job(input job_t job, output pending_t entry);
    int refs[MaxRefs];
    int samples[1024];
    int costs[NumCosts];
    int size;
    cfg_t picture;
    int offset;
    size = 1 << job.log2_size;
    picture = cfg.ring[job.tag];
    offset = job.comp == CompCb ? int'(picture.cb_qp_offset) : job.comp == CompCr ? int'(picture.cr_qp_offset) : 0;
    for (int k = 0; k < MaxRefs; k++) refs[k] = int'(job.refs[k]);
    for (int y = 0; y < size; y++) begin
      for (int x = 0; x < size; x++) begin
        int column;
        int row;
        column = 4 * int'(job.x4) + x;
        row = 4 * int'(job.y4) + y;
        if (job.comp == CompY) samples[y*size+x] = int'(original[2*row+column/32][column%32]);
        else
          samples[y*size+x] = int'(original[(job.comp==CompCb?SrcCbBase : SrcCrBase)+row][column]);
      end
    end
    for (int k = 0; k < NumCosts; k++) costs[k] = int'(cfg.tables[picture.bank].cost[k]);
    standin_code_job(int'(job.comp), int'(job.log2_size), int'(job.mode), int'(job.qp),
                     picture.bit_depth_10 ? 10 : 8, offset, int'(picture.strong_smooth), refs,
                     samples, costs, entry.sse, entry.rate, entry.cbf, entry.recon, entry.levels);
    entry.id = int'(job.id);
    entry.comp = int'(job.comp);
    entry.x4 = int'(job.x4);
    entry.y4 = int'(job.y4);
    entry.log2_size = int'(job.log2_size);
    entry.scratch = int'(job.scratch);

    // Chain jobs return after three cycles and background blocks much later, so results overtake
    entry.due = now + (job.chain ? 3 : 10 + size * size / 8);
  endfunction

  function automatic result_t result_of(pending_t entry);
    result_t result;
    int size;
    size = 1 << entry.log2_size;
    result = '0;
    result.id = JobIdW'(entry.id);
    result.sse = SseW'(entry.sse);
    result.rate = RateW'(entry.rate);
    result.cbf = entry.cbf != 0;
    for (int k = 0; k < size; k++) begin
      result.bottom[k] = SampleW'(entry.recon[(size-1)*size+k]);
      result.right[k]  = SampleW'(entry.recon[k*size+size-1]);
    end
    return result;
  endfunction

  // Lanes
  pending_t pending[2][$];
  logic [BlkReconW-1:0] scratch_recon[2][2][FsWords];
  logic [BlkLevelW-1:0] scratch_levels[2][2][FsWords];
  int pick[2];
  logic commit_busy[2];
  commit_t commit_now[2];
  int commit_words[2][$];

  // The earliest due entry stays picked until it is taken, because later entries are due later
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      pick[lane] = -1;
      for (int i = 0; i < pending[lane].size(); i++) begin
        if (pending[lane][i].due <= now && (pick[lane] < 0 || pending[lane][i].due < pending[lane][pick[lane]].due))
          pick[lane] = i;
      end
    end
  end

  assign job0.ready = rst_n && !filling && pending[0].size() < PendingDepth;
  assign job1.ready = rst_n && !filling && pending[1].size() < PendingDepth;
  assign result0.valid = pick[0] >= 0;
  assign result1.valid = pick[1] >= 0;
  assign result0.result = pick[0] >= 0 ? result_of(pending[0][pick[0]]) : '0;
  assign result1.result = pick[1] >= 0 ? result_of(pending[1][pick[1]]) : '0;
  assign commit0.ready = rst_n && !commit_busy[0];
  assign commit1.ready = rst_n && !commit_busy[1];

  function automatic void write_scratch(int lane, pending_t entry);
    int size;
    size = 1 << entry.log2_size;
    for (int by = 0; by < size / 4; by++) begin
      for (int bx = 0; bx < size / 4; bx++) begin
        logic [BlkReconW-1:0] recon;
        logic [BlkLevelW-1:0] levels;
        int address;
        for (int k = 0; k < BlkSamples; k++) begin
          recon[SampleW*k+:SampleW] = SampleW'(entry.recon[(4*by+k/4)*size+4*bx+k%4]);
          levels[LevelW*k+:LevelW]  = LevelW'(entry.levels[(4*by+k/4)*size+4*bx+k%4]);
        end
        address = store_address(entry.comp, entry.x4 + bx, entry.y4 + by);
        scratch_recon[lane][entry.scratch][address] = recon;
        scratch_levels[lane][entry.scratch][address] = levels;
      end
    end
  endfunction

  always_ff @(posedge clk) begin
    pending_t entry;
    logic [1:0] job_take;
    logic [1:0] result_take;
    logic [1:0] commit_take;
    job_t jobs[2];
    commit_t commits[2];
    job_take = {job1.valid && job1.ready, job0.valid && job0.ready};
    result_take = {result1.valid && result1.ready, result0.valid && result0.ready};
    commit_take = {commit1.valid && commit1.ready, commit0.valid && commit0.ready};
    jobs = '{job0.job, job1.job};
    commits = '{commit0.commit, commit1.commit};
    fs_wr0.en <= 1'b0;
    fs_wr1.en <= 1'b0;
    commit0.done <= 1'b0;
    commit1.done <= 1'b0;
    if (!rst_n) begin
      for (int lane = 0; lane < 2; lane++) begin
        pending[lane].delete();
        commit_words[lane].delete();
        commit_busy[lane] <= 1'b0;
      end
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (result_take[lane]) begin
          write_scratch(lane, pending[lane][pick[lane]]);
          pending[lane].delete(pick[lane]);
        end
        if (job_take[lane]) begin
          code_job(jobs[lane], entry);
          pending[lane].push_back(entry);
        end

        // Commit copy, one word a cycle
        if (commit_take[lane]) begin
          commit_busy[lane] <= 1'b1;
          commit_now[lane]  <= commits[lane];
          for (int y = 0; y < (1 << commits[lane].log2_size) / 4; y++) begin
            for (int x = 0; x < (1 << commits[lane].log2_size) / 4; x++) begin
              commit_words[lane].push_back(
                  store_address(
                  int'(commits[lane].comp), int'(commits[lane].x4) + x, int'(commits[lane].y4) + y
                  ));
            end
          end
        end else if (commit_busy[lane]) begin
          int address;
          address = commit_words[lane].pop_front();
          if (lane == 0) begin
            fs_wr0.en <= 1'b1;
            fs_wr0.half <= commit_now[0].fs_half;
            fs_wr0.addr <= FsAddrW'(address);
            fs_wr0.recon <= scratch_recon[0][commit_now[0].scratch][address];
            fs_wr0.levels <= scratch_levels[0][commit_now[0].scratch][address];
            if (commit_words[0].size() == 0) commit0.done <= 1'b1;
          end else begin
            fs_wr1.en <= 1'b1;
            fs_wr1.half <= commit_now[1].fs_half;
            fs_wr1.addr <= FsAddrW'(address);
            fs_wr1.recon <= scratch_recon[1][commit_now[1].scratch][address];
            fs_wr1.levels <= scratch_levels[1][commit_now[1].scratch][address];
            if (commit_words[1].size() == 0) commit1.done <= 1'b1;
          end
          if (commit_words[lane].size() == 0) commit_busy[lane] <= 1'b0;
        end
      end
    end
  end

endmodule
