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
    int loop;
    int recon[1024];
    int levels[1024];
  } pending_t;

  // Fill of the whole CTU into half k mod 2, one word a cycle
  logic filling;
  logic read_pending;
  logic fill_half;
  int fill_addr;
  int read_addr;
  slot_t fill_slot;
  logic [SampleW-1:0] original[2][SrcWords][SrcWordSamples];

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
      original[fill_half][read_addr][k] <= src_rd.rdata[SampleW*k+:SampleW];
    end
    if (!rst_n) begin
      filling <= 1'b0;
      read_pending <= 1'b0;
      fill_addr <= 0;
      fill_half <= 1'b1;
    end else if (ctu_in.valid && ctu_in.ready) begin
      filling   <= 1'b1;
      fill_half <= !fill_half;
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

  // Loop store of each lane, with the first prediction beat of the job held in each slot
  int loop_recon[2][LoopSlots][16];
  int loop_levels[2][LoopSlots][16];
  int loop_beat[2][LoopSlots];
  int last_beat[2];

  // Splicing and substitution of a 4x4 luma job, kept apart from the model on purpose
  function automatic void loop_refs(input job_t job, input int bit_depth, inout int refs[MaxRefs]);
    int unit_start[6] = '{0, 4, 8, 9, 13, 17};
    logic avail[17];
    int first;
    for (int unit = 0; unit < LoopUnits; unit++) begin
      for (int k = unit_start[unit]; k < unit_start[unit+1]; k++) begin
        int offset;
        int lane;
        int slot;
        offset = k - unit_start[unit];
        lane = int'(job.splice[unit].lane);
        slot = int'(job.splice[unit].slot);
        avail[k] = job.avail[unit];
        if (job.splice[unit].take) begin
          if (unit < 2) refs[k] = loop_recon[lane][slot][4*(3-offset)+3];
          else if (unit == 2) refs[k] = loop_recon[lane][slot][15];
          else refs[k] = loop_recon[lane][slot][12+offset];
        end
      end
    end
    first = -1;
    for (int k = 0; k < 17; k++) if (first < 0 && avail[k]) first = k;
    if (first < 0) begin
      for (int k = 0; k < 17; k++) refs[k] = 1 << (bit_depth - 1);
    end else begin
      if (!avail[0]) refs[0] = refs[first];
      for (int k = 1; k < 17; k++) if (!avail[k]) refs[k] = refs[k-1];
    end
  endfunction

  // First beat of a 4x4 job: after the accept, after every spliced source has turned the loop, and after the
  // lane's previous 4x4 beat
  function automatic int first_beat(input job_t job, input int lane);
    int beat;
    beat = now + tpz_rdo_pkg::LaneFirstBeat;
    if (last_beat[lane] + 1 > beat) beat = last_beat[lane] + 1;
    if (job.comp == CompY) begin
      for (int unit = 0; unit < LoopUnits; unit++) begin
        if (job.splice[unit].take) begin
          int source;
          source = loop_beat[job.splice[unit].lane][job.splice[unit].slot] + tpz_rdo_pkg::LaneLoopTurn;
          if (source > beat) beat = source;
        end
      end
    end
    return beat;
  endfunction

  function automatic void code_job(input job_t job, input int lane, output pending_t entry);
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
        if (job.comp == CompY) samples[y*size+x] = int'(original[job.ctu][2*row+column/32][column%32]);
        else
          samples[y*size+x] =
              int'(original[job.ctu][(job.comp==CompCb?SrcCbBase : SrcCrBase)+row][column]);
      end
    end
    if (job.comp == CompY && job.log2_size == 2) loop_refs(job, picture.bit_depth_10 ? 10 : 8, refs);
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
    entry.loop = int'(job.loop && job.log2_size == 2);

    // Chain blocks return well ahead of background blocks, so results overtake, and 4x4 jobs follow the loop
    if (job.log2_size == 2) begin
      int beat;
      beat = first_beat(job, lane);
      last_beat[lane] = beat;
      entry.due = beat + tpz_rdo_pkg::LaneLatency4x4;
      if (entry.loop != 0) begin
        loop_beat[lane][job.loop_slot] = beat;
        for (int k = 0; k < 16; k++) begin
          loop_recon[lane][job.loop_slot][k]  = entry.recon[k];
          loop_levels[lane][job.loop_slot][k] = entry.levels[k];
        end
      end
    end else begin
      entry.due = now + tpz_rdo_pkg::LaneFirstBeat + (job.chain ? 12 : 20 + size * size / 8);
    end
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
  logic [BlkReconW-1:0] commit_loop_recon[2];
  logic [BlkLevelW-1:0] commit_loop_levels[2];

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

  assign job0.ready = rst_n && !(filling && fill_half == job0.job.ctu) && pending[0].size() < PendingDepth;
  assign job1.ready = rst_n && !(filling && fill_half == job1.job.ctu) && pending[1].size() < PendingDepth;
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
        last_beat[lane] = 0;
      end
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (result_take[lane]) begin
          if (pending[lane][pick[lane]].loop == 0) write_scratch(lane, pending[lane][pick[lane]]);
          pending[lane].delete(pick[lane]);
        end
        if (job_take[lane]) begin
          code_job(jobs[lane], lane, entry);
          pending[lane].push_back(entry);
        end

        // Commit copy, one word a cycle
        if (commit_take[lane]) begin
          commit_busy[lane] <= 1'b1;
          commit_now[lane]  <= commits[lane];
          for (int k = 0; k < BlkSamples; k++) begin
            commit_loop_recon[lane][SampleW*k+:SampleW] <=
                SampleW'(loop_recon[lane][commits[lane].loop_slot][k]);
            commit_loop_levels[lane][LevelW*k+:LevelW] <=
                LevelW'(loop_levels[lane][commits[lane].loop_slot][k]);
          end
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
            fs_wr0.recon <= commit_now[0].from_loop ? commit_loop_recon[0] :
                scratch_recon[0][commit_now[0].scratch][address];
            fs_wr0.levels <= commit_now[0].from_loop ? commit_loop_levels[0] :
                scratch_levels[0][commit_now[0].scratch][address];
            if (commit_words[0].size() == 0) commit0.done <= 1'b1;
          end else begin
            fs_wr1.en <= 1'b1;
            fs_wr1.half <= commit_now[1].fs_half;
            fs_wr1.addr <= FsAddrW'(address);
            fs_wr1.recon <= commit_now[1].from_loop ? commit_loop_recon[1] :
                scratch_recon[1][commit_now[1].scratch][address];
            fs_wr1.levels <= commit_now[1].from_loop ? commit_loop_levels[1] :
                scratch_levels[1][commit_now[1].scratch][address];
            if (commit_words[1].size() == 0) commit1.done <= 1'b1;
          end
          if (commit_words[lane].size() == 0) commit_busy[lane] <= 1'b0;
        end
      end
    end
  end

endmodule
