// Random run of the aligner's proof harness, so that its properties also run in simulation
module tb_align_formal;
  import lcw_pkg::*;

  localparam int unsigned MAX_RES = 24;
  localparam int unsigned MAX_GROUP = 6;
  localparam int unsigned CYCLES = 80000;

  // How a job's first beat reaches an input: as sent, without its start flag, with a tag no job
  // has, behind stray beats, after a copy of the whole job without start flags, or after the next
  // job's beats
  typedef enum int {
    FATE_SENT,
    FATE_LOST,
    FATE_DAMAGED,
    FATE_STRAY,
    FATE_COPY,
    FATE_SWAP
  } fate_e;

  typedef struct {
    logic [CTX_W-1:0] ctx;
    logic [TAG_W-1:0] tag;
    int unsigned      res;
    int unsigned      groups;
    int unsigned      re_beats;
    int unsigned      grp_beats;
    int unsigned      apr_beats;
    fate_e            rx_fate;
    fate_e            ch_fate;
    fate_e            apr_fate;
    int unsigned      rx_prefix;
    int unsigned      ch_prefix;
    int unsigned      apr_prefix;
  } job_t;

  logic                         i_clk;
  logic                         i_rst_n;
  logic                         i_flush;
  logic                         i_rx_tvalid;
  logic        [ RX_DATA_W-1:0] i_rx_tdata;
  logic        [ RX_USER_W-1:0] i_rx_tuser;
  logic                         i_rx_tlast;
  logic                         i_ch_tvalid;
  logic        [ CH_DATA_W-1:0] i_ch_tdata;
  logic        [ CH_USER_W-1:0] i_ch_tuser;
  logic                         i_ch_tlast;
  logic                         i_apr_tvalid;
  logic        [APR_DATA_W-1:0] i_apr_tdata;
  logic        [APR_USER_W-1:0] i_apr_tuser;
  logic                         i_apr_tlast;
  logic                         i_apr_rules;
  lcw_desc_t   [     CTX_N-1:0] i_ctx;
  logic                         i_alloc_valid;
  logic        [     CTX_W-1:0] i_alloc_ctx;
  logic                         i_retire;
  logic        [     CTX_W-1:0] i_retire_ctx;
  logic                         i_grp_ready;
  logic        [ REC_PTR_W-1:0] i_rec_loaded;
  logic        [LLR_BEAT_N-1:0] i_credit_ok;
  logic        [ REC_PTR_W-1:0] i_watch;

  job_t                         rx_jobs            [    $];
  job_t                         ch_jobs            [    $];
  job_t                         apr_jobs           [    $];
  int unsigned                  apr_pos;
  int unsigned                  rx_prefix_pos;
  int unsigned                  ch_prefix_pos;
  int unsigned                  apr_prefix_pos;
  int unsigned                  seen_run_ends      [    3];
  int unsigned                  seen_late_starts   [    3];
  int unsigned                  seen_short_runs    [    3];
  int unsigned                  seen_losses        [    3];
  int unsigned                  seen_drop_beats;
  int unsigned                  seen_run_fills;
  int unsigned                  seen_run_groups;
  int unsigned                  seen_run_priors;
  int unsigned                  seen_quiet_flushes;
  int unsigned                  longest_owed_wait;
  logic                         apr_new;
  logic                         rx_new;
  logic                         ch_new;
  logic                         full_rate;
  int                           cycle_count;
  int                           adm_cycles         [    $];
  int unsigned                  seen_apr_groups;
  int unsigned                  seen_apr_errors;
  int unsigned                  longest_apr_wait;
  int unsigned                  rx_pos;
  int unsigned                  ch_pos;
  int unsigned                  seen_pairs;
  int unsigned                  seen_jobs;
  int unsigned                  seen_flush;
  int unsigned                  seen_starts;
  int unsigned                  seen_reused;
  int unsigned                  seen_pair_res;
  int unsigned                  seen_half;
  int unsigned                  longest_ch_wait;
  int unsigned                  longest_rx_wait;
  int unsigned                  allocs             [CTX_N];
  logic                         in_flush;

  lcw_align_formal #(
      .MAX_RES  (MAX_RES),
      .MAX_GROUP(MAX_GROUP),
      .MAX_JOBS (CTX_N),
      .JOB_ID_W (16)
  ) u_harness (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_rx_tvalid  (i_rx_tvalid),
      .i_rx_tdata   (i_rx_tdata),
      .i_rx_tuser   (i_rx_tuser),
      .i_rx_tlast   (i_rx_tlast),
      .i_ch_tvalid  (i_ch_tvalid),
      .i_ch_tdata   (i_ch_tdata),
      .i_ch_tuser   (i_ch_tuser),
      .i_ch_tlast   (i_ch_tlast),
      .i_apr_tvalid (i_apr_tvalid),
      .i_apr_tdata  (i_apr_tdata),
      .i_apr_tuser  (i_apr_tuser),
      .i_apr_tlast  (i_apr_tlast),
      .i_apr_rules  (i_apr_rules),
      .i_ctx        (i_ctx),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc_ctx  (i_alloc_ctx),
      .i_retire     (i_retire),
      .i_retire_ctx (i_retire_ctx),
      .i_grp_ready  (i_grp_ready),
      .i_rec_loaded (i_rec_loaded),
      .i_credit_ok  (i_credit_ok),
      .i_watch      (i_watch)
  );

  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = ~i_clk;
  end

  function automatic logic tag_in_use(logic [TAG_W-1:0] tag);
    for (int c = 0; c < CTX_N; c++) begin
      if (u_harness.active_r[c] && i_ctx[c].tag == tag) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A descriptor that passes the commit checks, within the harness's sizes
  function automatic lcw_desc_t random_desc();
    lcw_desc_t desc;
    for (int b = 0; b < $bits(lcw_desc_t); b++) begin
      desc[b] = 1'($urandom);
    end
    desc.ant2 = 1'b0;
    desc.ant8 = 1'($urandom_range(1));
    for (int l = 0; l < LAYER_N; l++) begin
      desc.mods[l] = lcw_mod_e'($urandom_range(4));
    end
    desc.re_count   = RE_W'($urandom_range(MAX_RES, 1));
    desc.group_size = GS_W'($urandom_range(MAX_GROUP, 1));
    case ($urandom_range(
        2
    ))
      0: desc.mode = MODE_SU;
      1: begin
        desc.mode = MODE_MU;
        desc.rank_m1 = 2'($urandom_range(3, 1));
        desc.wanted = 2'($urandom_range(int'(desc.rank_m1)));
      end
      default: begin
        desc.mode = MODE_SFBC;
        desc.rank_m1 = 2'd1;
        desc.re_count = RE_W'(2 * $urandom_range(MAX_RES / 2, 1));
        desc.group_size = GS_W'(2 * $urandom_range(MAX_GROUP / 2, 1));
      end
    endcase
    do begin
      desc.tag = TAG_W'($urandom_range(15));
    end while (tag_in_use(
        desc.tag
    ));
    return desc;
  endfunction

  function automatic fate_e random_fate();
    case ($urandom_range(
        99
    ))
      0, 1, 2: return FATE_LOST;
      3, 4, 5: return FATE_DAMAGED;
      6, 7: return FATE_STRAY;
      8, 9: return FATE_COPY;
      10, 11: return FATE_SWAP;
      default: return FATE_SENT;
    endcase
  endfunction

  function automatic int unsigned prefix_beats(fate_e fate, int unsigned beats);
    case (fate)
      FATE_STRAY: return $urandom_range(3, 1);
      FATE_COPY: return beats;
      default: return 0;
    endcase
  endfunction

  // A tag that no job uses
  function automatic logic [TAG_W-1:0] foreign_tag();
    return TAG_W'($urandom_range(255, 16));
  endfunction

  // A wrong tag: one that no job uses, or that of a job held in a context. A free tag is never
  // sent, because a commit of that tag while the beat waits would leave it to the timing whether
  // the beat names the new job.
  function automatic logic [TAG_W-1:0] wrong_tag();
    int unsigned start;
    if ($urandom_range(1) == 0) begin
      start = $urandom_range(CTX_N - 1);
      for (int step = 0; step < CTX_N; step++) begin
        if (u_harness.active_r[(start+step)%CTX_N]) begin
          return i_ctx[(start+step)%CTX_N].tag;
        end
      end
    end
    return foreign_tag();
  endfunction

  task automatic reset_for(int unsigned cycles);
    i_rst_n = 1'b0;
    i_flush = 1'b0;
    // A source outside the reset may keep its beat presented
    i_rx_tvalid = 1'($urandom);
    i_ch_tvalid = 1'($urandom);
    i_apr_tvalid = 1'($urandom);
    i_apr_rules = !i_apr_rules;
    i_alloc_valid = 1'b0;
    i_retire = 1'b0;
    i_rec_loaded = '0;
    rx_jobs.delete();
    ch_jobs.delete();
    apr_jobs.delete();
    rx_pos = 0;
    ch_pos = 0;
    apr_pos = 0;
    rx_prefix_pos = 0;
    ch_prefix_pos = 0;
    apr_prefix_pos = 0;
    repeat (cycles) @(negedge i_clk);
    i_rst_n = 1'b1;
  endtask

  // The first job's beats follow the next job's, when that job was committed before this cycle.
  // Its start then skips the first job, whose own start comes late. Returns the first job's new
  // place.
  function automatic int unsigned swap_jobs(ref job_t jobs[$]);
    job_t job;
    if (jobs.size() < 2 || (i_alloc_valid && jobs[1].ctx == i_alloc_ctx)) begin
      return 0;
    end
    job = jobs[0];
    jobs[0] = jobs[1];
    jobs[1] = job;
    return 1;
  endfunction

  // Next RX beat of the job at the head of the RX queue, now and then with a framing error or a
  // lost or repeated half of an eight-antenna RE
  task automatic next_rx_beat();
    job_t job;
    int unsigned beats;
    if (rx_pos == 0 && rx_prefix_pos == 0 && rx_jobs[0].rx_fate == FATE_SWAP) begin
      rx_jobs[swap_jobs(rx_jobs)].rx_fate = FATE_SENT;
    end
    job   = rx_jobs[0];
    beats = job.res * job.re_beats;
    for (int b = 0; b < RX_DATA_W; b++) begin
      i_rx_tdata[b] = 1'($urandom);
    end
    if (rx_prefix_pos < job.rx_prefix) begin
      i_rx_tuser = {TAG_W'($urandom), 1'b0};
      if (job.re_beats == 2) begin
        i_rx_tuser[RX_USER_HALF] = 1'(rx_prefix_pos % 2);
      end
      i_rx_tlast = job.rx_fate == FATE_COPY && rx_prefix_pos == beats - 1;
      rx_prefix_pos++;
      return;
    end
    if (rx_pos == 0) begin
      case (job.rx_fate)
        FATE_LOST: i_rx_tuser = {TAG_W'($urandom) & ~TAG_W'(1), 1'b0};
        FATE_DAMAGED: i_rx_tuser = {foreign_tag(), 1'b1};
        default: i_rx_tuser = {job.tag, 1'b1};
      endcase
    end else begin
      i_rx_tuser = {TAG_W'($urandom), 1'b0};
      if (job.re_beats == 2) begin
        i_rx_tuser[RX_USER_HALF] = 1'(rx_pos % 2);
      end
    end
    i_rx_tlast = rx_pos == beats - 1;
    case (full_rate ? 99 : $urandom_range(
        99
    ))
      0: i_rx_tlast = 1'b1;
      1: i_rx_tlast = 1'b0;
      2: i_rx_tuser[RX_USER_TAG+:TAG_W] = wrong_tag();
      3: i_rx_tuser[RX_USER_START] = 1'b1;
      4: if (rx_pos != 0) i_rx_tuser[RX_USER_HALF] = !i_rx_tuser[RX_USER_HALF];
      5: if (job.re_beats == 2) rx_pos--;
      6: if (job.re_beats == 2 && rx_pos + 1 < beats) rx_pos++;
      default: ;
    endcase
    rx_pos++;
    if (rx_pos == beats) begin
      void'(rx_jobs.pop_front());
      rx_pos = 0;
      rx_prefix_pos = 0;
    end
  endtask

  // Next channel beat: three per group, or five at eight antennas, the start flag on the job's
  // first beat, the end flag on its last group, TLAST on each group's last beat
  task automatic next_ch_beat();
    job_t job;
    int unsigned group;
    if (ch_pos == 0 && ch_prefix_pos == 0 && ch_jobs[0].ch_fate == FATE_SWAP) begin
      ch_jobs[swap_jobs(ch_jobs)].ch_fate = FATE_SENT;
    end
    job = ch_jobs[0];
    for (int b = 0; b < CH_DATA_W; b++) begin
      i_ch_tdata[b] = 1'($urandom);
    end
    if (ch_prefix_pos < job.ch_prefix) begin
      group = ch_prefix_pos / job.grp_beats;
      if (job.ch_fate == FATE_COPY) begin
        i_ch_tuser = {TAG_W'($urandom), 1'(group == job.groups - 1), 1'b0};
        i_ch_tlast = ch_prefix_pos % job.grp_beats == job.grp_beats - 1;
      end else begin
        i_ch_tuser = {TAG_W'($urandom), 1'($urandom), 1'b0};
        i_ch_tlast = 1'b0;
      end
      ch_prefix_pos++;
      return;
    end
    group = ch_pos / job.grp_beats;
    i_ch_tuser = {job.tag, 1'(group == job.groups - 1), 1'(ch_pos == 0)};
    if (ch_pos == 0 && job.ch_fate == FATE_LOST) begin
      i_ch_tuser[CH_USER_START] = 1'b0;
    end else if (ch_pos == 0 && job.ch_fate == FATE_DAMAGED) begin
      i_ch_tuser[CH_USER_TAG+:TAG_W] = foreign_tag();
    end
    i_ch_tlast = ch_pos % job.grp_beats == job.grp_beats - 1;
    case (full_rate ? 99 : $urandom_range(
        99
    ))
      0: i_ch_tlast = 1'b1;
      1: i_ch_tlast = 1'b0;
      2: i_ch_tuser[CH_USER_END] = 1'b1;
      3: i_ch_tuser[CH_USER_START] = 1'b1;
      4: i_ch_tuser[CH_USER_TAG+:TAG_W] = wrong_tag();
      default: ;
    endcase
    ch_pos++;
    if (ch_pos == job.grp_beats * job.groups) begin
      void'(ch_jobs.pop_front());
      ch_pos = 0;
      ch_prefix_pos = 0;
    end
  endtask

  // Next prior beat: one to three per group, the start flag on the job's first beat and TLAST on
  // its last. A group's first beat carries its RE index and job tag. Without the rules, now and
  // then a beat is lost or repeated, or TLAST, the start flag or the tag is wrong.
  task automatic next_apr_beat();
    job_t job;
    if (apr_pos == 0 && apr_prefix_pos == 0 && apr_jobs[0].apr_fate == FATE_SWAP) begin
      if (i_apr_rules) begin
        apr_jobs[0].apr_fate = FATE_SENT;
      end else begin
        apr_jobs[swap_jobs(apr_jobs)].apr_fate = FATE_SENT;
      end
    end
    job = apr_jobs[0];
    for (int b = 0; b < APR_DATA_W; b++) begin
      i_apr_tdata[b] = 1'($urandom);
    end
    if (!i_apr_rules && apr_prefix_pos < job.apr_prefix) begin
      i_apr_tuser = {TAG_W'($urandom), 1'b0};
      i_apr_tlast = job.apr_fate == FATE_COPY && apr_prefix_pos == job.apr_beats * job.res - 1;
      apr_prefix_pos++;
      return;
    end
    if (apr_pos % job.apr_beats == 0) begin
      i_apr_tdata[15:0] = {job.tag, 8'(apr_pos / job.apr_beats)};
    end
    i_apr_tuser = {(apr_pos == 0) ? job.tag : TAG_W'($urandom), 1'(apr_pos == 0)};
    i_apr_tlast = apr_pos == job.apr_beats * job.res - 1;
    if (!i_apr_rules && apr_pos == 0 && job.apr_fate == FATE_LOST) begin
      i_apr_tuser[APR_USER_START] = 1'b0;
    end else if (!i_apr_rules && apr_pos == 0 && job.apr_fate == FATE_DAMAGED) begin
      i_apr_tuser[APR_USER_TAG+:TAG_W] = foreign_tag();
    end
    if (!i_apr_rules) begin
      case ($urandom_range(
          199
      ))
        0: i_apr_tlast = 1'b1;
        1: i_apr_tlast = 1'b0;
        2: i_apr_tuser[APR_USER_TAG+:TAG_W] = wrong_tag();
        3: i_apr_tuser[APR_USER_START] = 1'b1;
        4: if (apr_pos != 0) apr_pos--;
        5: if (apr_pos + 1 < job.apr_beats * job.res) apr_pos++;
        default: ;
      endcase
    end
    apr_pos++;
    if (apr_pos == job.apr_beats * job.res) begin
      void'(apr_jobs.pop_front());
      apr_pos = 0;
      apr_prefix_pos = 0;
    end
  endtask

  // Inputs for one cycle, set at the falling edge from the harness's registered state
  task automatic drive_cycle();
    logic clear;

    // Flush windows of eight cycles
    i_flush = 1'b0;
    if (u_harness.flush_left_r != '0) begin
      i_flush = 1'b1;
    end else if (!full_rate && u_harness.rst_n_hist_r[0] && !u_harness.flush_r && ($urandom_range(
            2999
        ) == 0 || (rx_pos == 0 && rx_prefix_pos == 0 && !u_harness.rx_stall_r && $urandom_range(
            299
        ) == 0)) && !(i_apr_rules && u_harness.apr_stall_r)) begin
      i_flush = 1'b1;
      seen_flush++;
      rx_jobs.delete();
      ch_jobs.delete();
      apr_jobs.delete();
      rx_pos = 0;
      ch_pos = 0;
      apr_pos = 0;
      rx_prefix_pos = 0;
      ch_prefix_pos = 0;
      apr_prefix_pos = 0;
    end
    clear = i_flush;

    // Commit and retire
    i_alloc_valid = 1'b0;
    i_retire = 1'b0;
    apr_new = 1'b0;
    rx_new = 1'b0;
    ch_new = 1'b0;
    if (!clear && !full_rate && $urandom_range(9) < 2) begin
      for (int c = 0; c < CTX_N; c++) begin
        if (!u_harness.active_r[c]) begin
          job_t job;
          i_ctx[c] = random_desc();
          i_alloc_valid = 1'b1;
          i_alloc_ctx = CTX_W'(c);
          job.ctx = CTX_W'(c);
          job.tag = i_ctx[c].tag;
          job.res = int'(i_ctx[c].re_count);
          job.groups = (job.res + int'(i_ctx[c].group_size) - 1) / int'(i_ctx[c].group_size);
          job.re_beats = i_ctx[c].ant8 ? 2 : 1;
          job.grp_beats = i_ctx[c].ant8 ? 5 : 3;
          job.apr_beats = int'(job_beats(i_ctx[c]));
          job.rx_fate = random_fate();
          job.ch_fate = random_fate();
          job.apr_fate = random_fate();
          job.rx_prefix = prefix_beats(job.rx_fate, job.res * job.re_beats);
          job.ch_prefix = prefix_beats(job.ch_fate, job.grp_beats * job.groups);
          job.apr_prefix = prefix_beats(job.apr_fate, job.apr_beats * job.res);
          rx_new = rx_jobs.size() == 0;
          ch_new = ch_jobs.size() == 0;
          rx_jobs.push_back(job);
          ch_jobs.push_back(job);
          if (i_ctx[c].apr) begin
            apr_new = apr_jobs.size() == 0;
            apr_jobs.push_back(job);
          end
          break;
        end
      end
    end
    if (!clear && $urandom_range(1) == 0) begin
      int unsigned start;
      start = $urandom_range(CTX_N - 1);
      for (int step = 0; step < CTX_N; step++) begin
        int unsigned c;
        c = (start + step) % CTX_N;
        if (u_harness.active_r[c] && u_harness.ended_r[c] && !u_harness.rx_queued_r[c] &&
            !u_harness.ch_queued_r[c] && !u_harness.apr_queued_r[c] &&
            !u_harness.rx_job_open[c] && !u_harness.ch_job_open[c] && !u_harness.apr_job_open[c] &&
            u_harness.groups_r[c] == u_harness.group_count(
                u_harness.ctx_view[c]
            )) begin
          i_retire = 1'b1;
          i_retire_ctx = CTX_W'(c);
          break;
        end
      end
    end

    // Streams: a beat left waiting is held, otherwise a new one may follow
    if (!u_harness.rx_stall_r) begin
      i_rx_tvalid = 1'b0;
      if (rx_jobs.size() != 0 && !rx_new && (full_rate || $urandom_range(9) < 6)) begin
        next_rx_beat();
        i_rx_tvalid = 1'b1;
      end
    end
    if (!u_harness.apr_stall_r) begin
      i_apr_tvalid = 1'b0;
      // A job's first beat waits for the cycle after its commit, as the rules ask
      if (apr_jobs.size() != 0 && !apr_new && (full_rate || $urandom_range(9) < 8)) begin
        next_apr_beat();
        i_apr_tvalid = 1'b1;
      end
    end
    if (!u_harness.ch_stall_r) begin
      i_ch_tvalid = 1'b0;
      if (ch_jobs.size() != 0 && !ch_new && (full_rate || $urandom_range(9) < 7)) begin
        next_ch_beat();
        i_ch_tvalid = 1'b1;
      end
    end

    // QR unit, rotation unit and credits
    i_grp_ready = full_rate || $urandom_range(9) < 6;
    case ($urandom_range(
        19
    ))
      0: i_credit_ok = '0;
      1: i_credit_ok = 3'b001;
      2: i_credit_ok = 3'b011;
      default: i_credit_ok = '1;
    endcase
    if (full_rate) begin
      i_credit_ok = '1;
    end
    if (clear) begin
      i_rec_loaded = '0;
    end else begin
      i_rec_loaded = u_harness.loaded_r;
      if (u_harness.loaded_r != u_harness.sent_r &&
          u_harness.buffers_held < REC_PTR_W'(3) && (full_rate || $urandom_range(
              9
          ) < 7)) begin
        i_rec_loaded = u_harness.loaded_r + 1'b1;
      end
    end

    if (!u_harness.watch_valid_r) begin
      i_watch = u_harness.sent_r;
    end
  endtask

  always @(posedge i_clk) begin
    if (int'(u_harness.ch_wait_r) > longest_ch_wait) begin
      longest_ch_wait <= int'(u_harness.ch_wait_r);
    end
    if (int'(u_harness.rx_wait_r) > longest_rx_wait) begin
      longest_rx_wait <= int'(u_harness.rx_wait_r);
    end
    if (int'(u_harness.apr_wait_r) > longest_apr_wait) begin
      longest_apr_wait <= int'(u_harness.apr_wait_r);
    end
    if (u_harness.adm_hist_r[1].valid && !u_harness.adm_hist_r[1].fill &&
        u_harness.apr_hist_r[1] && i_apr_rules) begin
      seen_apr_groups <= seen_apr_groups + 1;
    end
    if (i_rst_n && u_harness.err_set[ERR_APR_CUT:ERR_APR_SHORT] != '0) begin
      seen_apr_errors <= seen_apr_errors + 1;
    end
    if (u_harness.pair_re) begin
      seen_pair_res <= seen_pair_res + 1;
    end
    if (i_rst_n && u_harness.err_set[ERR_RX_HALF]) begin
      seen_half <= seen_half + 1;
    end
    if (u_harness.watch_re) begin
      seen_pairs <= seen_pairs + 1;
      if (allocs[u_harness.adm.ctx] > 1) begin
        seen_reused <= seen_reused + 1;
      end
    end
    if (u_harness.clear) begin
      allocs <= '{default: 0};
    end else if (i_alloc_valid) begin
      allocs[i_alloc_ctx] <= allocs[i_alloc_ctx] + 1;
    end
    if (i_rst_n && u_harness.adm.valid && u_harness.adm.job_last) begin
      seen_jobs <= seen_jobs + 1;
    end
    if (u_harness.rx_take && u_harness.rx_start && (u_harness.rx_hits & u_harness.rx_head) != '0) begin
      seen_starts <= seen_starts + 1;
    end
  end

  // Reach of the framing references
  always @(posedge i_clk) begin
    if (i_rst_n && !i_flush) begin
      if (u_harness.rx_judge && !u_harness.rx_lost_r) begin
        seen_run_ends[0] <= seen_run_ends[0] + int'(u_harness.rx_run_end_set != '0);
        seen_late_starts[0] <= seen_late_starts[0] + int'(u_harness.rx_late_start);
        seen_short_runs[0] <= seen_short_runs[0] + int'(u_harness.rx_short_run);
      end
      if (u_harness.ch_take && !u_harness.ch_lost_r) begin
        seen_run_ends[1] <= seen_run_ends[1] + int'(u_harness.ch_run_end_set != '0);
        seen_late_starts[1] <= seen_late_starts[1] + int'(u_harness.ch_late_start);
        seen_short_runs[1] <= seen_short_runs[1] + int'(u_harness.ch_short_run);
      end
      if (u_harness.apr_judge && !u_harness.apr_lost_r) begin
        seen_run_ends[2] <= seen_run_ends[2] + int'(u_harness.apr_run_end_set != '0);
        seen_late_starts[2] <= seen_late_starts[2] + int'(u_harness.apr_late_start);
        seen_short_runs[2] <= seen_short_runs[2] + int'(u_harness.apr_short_run);
      end
      if (u_harness.rx_take && !u_harness.rx_lost_r && !u_harness.rx_unsure_r &&
          u_harness.rx_frame_r == u_harness.FRAME_DROP && !u_harness.rx_start) begin
        seen_drop_beats <= seen_drop_beats + 1;
      end
      if (u_harness.adm.valid && u_harness.adm.fill && u_harness.rx_run_ended_r[u_harness.adm.ctx]) begin
        seen_run_fills <= seen_run_fills + 1;
      end
      if (u_harness.grp_take && u_harness.ch_run_ended_r[u_harness.grp.ctx]) begin
        seen_run_groups <= seen_run_groups + 1;
      end
      if (u_harness.replaced && u_harness.apr_run_ended_r[u_harness.adm.ctx]) begin
        seen_run_priors <= seen_run_priors + 1;
      end
    end
    if (u_harness.flush_start && u_harness.rx_frame_r == u_harness.FRAME_EXPECT &&
        !u_harness.rx_unsure_r && !u_harness.rx_held_r && !u_harness.rx_lost_r &&
        !u_harness.rx_pend_r && u_harness.rx_queued_r != '0) begin
      seen_quiet_flushes <= seen_quiet_flushes + 1;
    end
    seen_losses[0] <= seen_losses[0] + int'(u_harness.rx_lost_r && !u_harness.rx_checked_r && $past(
        u_harness.rx_checked_r
    ));
    seen_losses[1] <= seen_losses[1] + int'(u_harness.ch_lost_r && !u_harness.ch_checked_r && $past(
        u_harness.ch_checked_r
    ));
    seen_losses[2] <= seen_losses[2] + int'(u_harness.apr_lost_r && !u_harness.apr_checked_r &&
                                            $past(
        u_harness.apr_checked_r
    ));
    if (int'(u_harness.fill_wait_r) > longest_owed_wait) begin
      longest_owed_wait <= int'(u_harness.fill_wait_r);
    end
    if (int'(u_harness.apr_start_wait_r) > longest_owed_wait) begin
      longest_owed_wait <= int'(u_harness.apr_start_wait_r);
    end
    if (int'(u_harness.ch_group_wait_r) > longest_owed_wait) begin
      longest_owed_wait <= int'(u_harness.ch_group_wait_r);
    end
  end

  // One prior job of 24 REs in groups of six, three prior beats per RE, with every source
  // presenting a beat in every cycle and nothing else holding the RX input back. From the second
  // RE on, every RE must be admitted three cycles after the one before.
  task automatic check_full_rate();
    job_t job;
    lcw_desc_t desc;
    int late;
    desc = '0;
    desc.apr = 1'b1;
    desc.mode = MODE_SU;
    desc.rank_m1 = 2'd3;
    desc.mods = {MOD_QAM256, MOD_QAM256, MOD_QAM256, MOD_QAM1024};
    desc.tag = 8'h5A;
    desc.re_count = RE_W'(MAX_RES);
    desc.group_size = GS_W'(MAX_GROUP);
    i_apr_rules = 1'b0;
    reset_for(3);
    i_rx_tvalid  = 1'b0;
    i_ch_tvalid  = 1'b0;
    i_apr_tvalid = 1'b0;
    @(negedge i_clk);
    full_rate = 1'b1;
    i_ctx[0] = desc;
    job.ctx = '0;
    job.tag = desc.tag;
    job.res = MAX_RES;
    job.groups = MAX_RES / MAX_GROUP;
    job.re_beats = 1;
    job.grp_beats = 3;
    job.apr_beats = int'(job_beats(desc));
    job.rx_fate = FATE_SENT;
    job.ch_fate = FATE_SENT;
    job.apr_fate = FATE_SENT;
    job.rx_prefix = 0;
    job.ch_prefix = 0;
    job.apr_prefix = 0;
    rx_jobs.push_back(job);
    ch_jobs.push_back(job);
    apr_jobs.push_back(job);
    adm_cycles.delete();
    i_alloc_valid = 1'b1;
    i_alloc_ctx   = '0;
    @(negedge i_clk);
    for (int cycle = 0; cycle < 1000 && adm_cycles.size() < MAX_RES; cycle++) begin
      drive_cycle();
      @(negedge i_clk);
    end
    full_rate = 1'b0;
    late = 0;
    for (int re = 1; re < adm_cycles.size(); re++) begin
      if (adm_cycles[re] - adm_cycles[re-1] != 3) begin
        late++;
      end
    end
    $display(
        "full rate with three prior beats per RE: %0d REs, %0d cycles from the first to the last, %0d late",
        adm_cycles.size(), adm_cycles[$] - adm_cycles[0], late);
    if (job.apr_beats != 3 || adm_cycles.size() != MAX_RES || late != 0) begin
      $display("TEST FAILED: prior job below full rate");
      $fatal(1);
    end
  endtask

  always @(posedge i_clk) begin
    cycle_count <= cycle_count + 1;
    if (full_rate && i_rst_n && u_harness.adm.valid && !u_harness.adm.fill) begin
      adm_cycles.push_back(cycle_count);
    end
  end

  initial begin
    full_rate = 1'b0;
    cycle_count = 0;
    seen_pairs = 0;
    seen_jobs = 0;
    seen_flush = 0;
    seen_starts = 0;
    seen_reused = 0;
    seen_pair_res = 0;
    seen_half = 0;
    longest_ch_wait = 0;
    longest_rx_wait = 0;
    seen_apr_groups = 0;
    seen_apr_errors = 0;
    longest_apr_wait = 0;
    seen_run_ends = '{default: 0};
    seen_late_starts = '{default: 0};
    seen_short_runs = '{default: 0};
    seen_losses = '{default: 0};
    seen_drop_beats = 0;
    seen_run_fills = 0;
    seen_run_groups = 0;
    seen_run_priors = 0;
    seen_quiet_flushes = 0;
    longest_owed_wait = 0;
    rx_prefix_pos = 0;
    ch_prefix_pos = 0;
    apr_prefix_pos = 0;
    i_apr_tdata = '0;
    i_apr_tuser = '0;
    i_apr_tlast = 1'b0;
    i_apr_rules = 1'b0;
    i_watch = '0;
    i_retire_ctx = '0;
    i_alloc_ctx = '0;
    i_rx_tdata = '0;
    i_rx_tuser = '0;
    i_rx_tlast = 1'b0;
    i_ch_tdata = '0;
    i_ch_tuser = '0;
    i_ch_tlast = 1'b0;
    i_grp_ready = 1'b0;
    i_credit_ok = 1'b0;
    for (int c = 0; c < CTX_N; c++) begin
      i_ctx[c] = '0;
    end
    reset_for(3);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if ($urandom_range(9999) == 0) begin
        reset_for(2 + $urandom_range(2));
      end
      drive_cycle();
      @(negedge i_clk);
    end
    check_full_rate();

    $display(
        "%0d watched pairs (%0d in a reused context), %0d jobs ended, %0d RX starts, %0d flushes",
        seen_pairs, seen_reused, seen_jobs, seen_starts, seen_flush);
    $display("%0d eight-antenna REs admitted, %0d RX_HALF errors", seen_pair_res, seen_half);
    $display("longest start waits: %0d cycles on the channel input, %0d on the RX input",
             longest_ch_wait, longest_rx_wait);
    $display("%0d prior groups checked, %0d prior errors, longest prior beat wait %0d cycles",
             seen_apr_groups, seen_apr_errors, longest_apr_wait);
    $display(
        "runs that ended a job (RX, channel, prior): %0d %0d %0d, late starts %0d %0d %0d, other runs %0d %0d %0d",
        seen_run_ends[0], seen_run_ends[1], seen_run_ends[2], seen_late_starts[0],
        seen_late_starts[1], seen_late_starts[2], seen_short_runs[0], seen_short_runs[1],
        seen_short_runs[2]);
    $display(
        "%0d fills, %0d zero groups and %0d zero prior groups of jobs ended by a run, longest owed wait %0d cycles",
        seen_run_fills, seen_run_groups, seen_run_priors, longest_owed_wait);
    $display(
        "%0d RX beats dropped silently, %0d flushes between RX jobs, references lost %0d %0d %0d times",
        seen_drop_beats, seen_quiet_flushes, seen_losses[0], seen_losses[1], seen_losses[2]);
    if (seen_pairs < 100 || seen_reused < 50 || seen_jobs < 500 || seen_starts < 500 ||
        seen_flush < 5 || longest_ch_wait < 8 || longest_rx_wait < 3 || seen_pair_res < 1000 ||
        seen_half < 50 || seen_apr_groups < 1000 || seen_apr_errors < 20) begin
      $display("TEST FAILED: too little traffic");
      $fatal(1);
    end
    if (seen_run_ends[0] < 15 || seen_run_ends[1] < 20 || seen_run_ends[2] < 3 ||
        seen_late_starts[0] < 10 || seen_late_starts[1] < 50 || seen_late_starts[2] < 1 ||
        seen_short_runs[0] < 100 || seen_short_runs[1] < 30 || seen_short_runs[2] < 5 ||
        seen_run_fills < 15 || seen_run_groups < 80 || seen_run_priors < 5 ||
        seen_drop_beats < 800) begin
      $display("TEST FAILED: too few runs, late starts or silent drops");
      $fatal(1);
    end
    if (seen_losses[0] > 10 || seen_losses[1] > 10 || seen_losses[2] > 10) begin
      $display("TEST FAILED: a framing reference stopped too often");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
