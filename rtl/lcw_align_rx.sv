// RX stream receiver: job framing, fill slots and RE admission
//
// We classify each beat in the cycle before o_rx_tready rises, while the source
// holds it, so the ready is a plain register and the handshake is the admission.
// A slot (a received RE or a fill) falls on the three-cycle grid and needs the
// record of its group loaded in the rotation unit, an active context and a
// credit. An eight-antenna RE is two beats: the first one is taken unseen into
// a hold register as soon as one is due, and the pair is judged together when
// the second beat shows. Beats without a start of their own are counted as a run
// against the oldest queued job, and a run whose TLAST falls exactly on that job's
// length ends the job with a fill. Records at the head of the record queue that
// belong to a job this input has finished are released through o_rec_skip.
module lcw_align_rx
  import lcw_pkg::*;
#(
    parameter int unsigned JOB_W = 4
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_flush,
    input  logic                                     i_rx_tvalid,
    output logic                                     o_rx_tready,
    input  logic         [ RX_DATA_W-1:0]            i_rx_tdata,
    input  logic         [ RX_USER_W-1:0]            i_rx_tuser,
    input  logic                                     i_rx_tlast,
    input  lcw_desc_t    [     CTX_N-1:0]            i_ctx,
    input  logic         [     CTX_N-1:0]            i_ctx_active,
    input  logic         [    RING_N-1:0][CTX_W-1:0] i_ring,
    input  logic         [     JOB_W-1:0]            i_job_tail,
    input  logic                                     i_job_alloc,
    input  logic         [     CTX_W-1:0]            i_alloc_ctx,
    input  logic                                     i_rec_valid,
    input  logic         [     JOB_W-1:0]            i_rec_job,
    input  logic                                     i_rec_err,
    input  logic         [ REC_PTR_W-1:0]            i_rec_seq,
    input  logic         [ REC_PTR_W-1:0]            i_rec_loaded,
    output logic                                     o_rec_pop,
    output logic                                     o_rec_skip,
    input  logic         [LLR_BEAT_N-1:0]            i_credit_ok,
    input  logic                                     i_apr_valid,
    input  logic         [     JOB_W-1:0]            i_apr_job,
    input  logic                                     i_apr_err,
    input  lcw_apr_grp_t                             i_apr_grp,
    output logic                                     o_apr_pop,
    output lcw_slot_t                                o_adm,
    output lcw_y_t       [     ANT_N-1:0][DIM_N-1:0] o_adm_y,
    output lcw_apr_grp_t                             o_adm_apr,
    output logic         [     JOB_W-1:0]            o_job,
    output logic         [     ERR_N-1:0]            o_err_set,
    output logic         [     TAG_W-1:0]            o_err_tag
);

  // Run length in beats, up to two per RE
  localparam int unsigned RUN_W = RE_W + 1;

  // A take waits for the handshake of the beat on the port, a step does not
  typedef enum logic [1:0] {
    ACT_NONE,
    ACT_TAKE,
    ACT_STEP
  } act_e;

  typedef struct packed {
    logic             active;
    logic             quiet;
    logic             run;
    logic             run_start;
    // The start in front has skipped jobs, one per decision. It is judged again until
    // it is taken, also from the hold register, and then marks its own job and clears
    // no mark.
    logic             skipped;
    logic [RUN_W-1:0] run_left;
    logic [JOB_W-1:0] job;
    logic [CTX_W-1:0] ctx;
    logic [TAG_W-1:0] tag;
    logic [RE_W-1:0]  count;
    logic [GS_W-1:0]  group_size;
    logic             sfbc;
    logic             ant2;
    logic             ant8;
    logic [1:0]       beats;
    logic             apr;
    logic [RE_W-1:0]  index;
    logic [GS_W-1:0]  group_pos;
  } rx_state_t;

  localparam logic [1:0] GRID_LAST = 2'(PHASE_N - 1);

  // The record lead of the rotation unit is at most its three buffers, and
  // skipped records can leave it up to REC_N behind, so half the counter range
  // separates the two.
  localparam logic [REC_PTR_W-1:0] LOAD_LEAD_MAX = REC_PTR_W'(REC_N / 2);
  localparam logic [JOB_W-1:0] JOB_AGE_MAX = JOB_W'(CTX_N);
  localparam int unsigned Y_STAGES = OFS_ROT;

  rx_state_t                                           state_r;
  rx_state_t                                           pend_r;
  rx_state_t                                           pend_nxt;
  rx_state_t                                           cur;
  act_e                                                act_r;
  act_e                                                act_nxt;
  lcw_slot_t                                           slot_pend_r;
  lcw_slot_t                                           slot_nxt;
  logic         [     ERR_N-1:0]                       err_pend_r;
  logic         [     ERR_N-1:0]                       err_nxt;
  logic         [     TAG_W-1:0]                       tag_pend_r;
  logic         [     TAG_W-1:0]                       beat_tag_pend_r;
  logic                                                late_pend_r;
  logic                                                pop_pend_r;
  logic                                                pop_nxt;
  logic                                                drop_hold_pend_r;
  logic                                                drop_hold_nxt;
  logic                                                y_hold_pend_r;
  logic                                                y_hold_nxt;
  logic                                                apr_pend_r;
  logic                                                apr_nxt;
  logic         [           1:0]                       grid_r;
  logic                                                tready_r;
  logic                                                exec;
  logic                                                decide;
  logic                                                skip;

  // LLR beats per RE of each context's job, set when the job is committed and zero before
  logic         [     CTX_N-1:0][      1:0]            beats_r;

  // Context state over every context number. Numbers from CTX_N up name no context and read
  // zero, so no read goes past the end of an array.
  logic         [    RING_N-1:0]                       active_padded;
  logic         [    RING_N-1:0][      1:0]            beats_padded;

  // Hold register for the first beat of an eight-antenna RE
  logic                                                hold_valid_r;
  logic         [ RX_DATA_W-1:0]                       hold_data_r;
  logic         [ RX_USER_W-1:0]                       hold_user_r;
  logic                                                hold_last_r;
  logic                                                hold_ready_r;
  logic                                                hold_ready_nxt;
  logic                                                hold_take;
  logic                                                hold_valid_next;
  logic                                                expect_pair;
  logic                                                expect_pair_next;

  // Queue search
  logic         [     JOB_W-1:0]                       queue_head;
  logic                                                queue_empty;
  logic         [     CTX_W-1:0]                       head_ctx;
  // Only the framing fields of a queued descriptor are read here
  // verilator lint_off UNUSEDSIGNAL
  lcw_desc_t                                           head_desc;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                tag_hit;
  logic                                                tag_hit_head;

  // Runs and late starts
  logic         [     RUN_W-1:0]                       run_len;
  logic                                                pass_pend_r;
  logic                                                pass_nxt;
  logic                                                pass_mark_pend_r;
  logic                                                pass_mark_nxt;
  logic                                                late_clear;
  logic                                                marks_clear;
  logic                                                tag_marked;
  logic                                                start_flag;
  logic                                                unknown;
  logic                                                late;
  logic                                                run_beat;
  logic                                                run_first;
  logic                                                run_done;
  logic                                                flush_partial;

  // Beat and slot checks
  logic                                                beat_valid;
  logic         [ RX_USER_W-1:0]                       beat_user;
  logic                                                beat_start;
  logic                                                beat_half;
  logic                                                beat_last;
  logic                                                second_start;
  logic                                                second_half;
  logic                                                last_re;
  logic                                                group_end;
  logic         [  LLR_BEAT_N:0]                       credit_by_beats;
  logic         [ REC_PTR_W-1:0]                       rec_lead;
  logic                                                rec_ok;
  logic                                                rec_old;
  logic         [     JOB_W-1:0]                       rec_age;
  logic                                                slot_ok;
  logic                                                apr_ok;

  // Received vector delay line
  lcw_y_t       [  Y_STAGES-1:0][ANT_N-1:0][DIM_N-1:0] y_r;
  lcw_y_t       [     ANT_N-1:0][DIM_N-1:0]            y_in;
  lcw_y_t       [BEAT_ANT_N-1:0][DIM_N-1:0]            y_first;
  lcw_y_t       [BEAT_ANT_N-1:0][DIM_N-1:0]            y_second;

  // Prior group delay line, beside the received vector's
  lcw_apr_grp_t [  Y_STAGES-1:0]                       apr_r;
  lcw_apr_grp_t                                        apr_in;

  assign queue_head = state_r.active ? state_r.job + 1'b1 : state_r.job;

  // A held beat is judged before the port's beat, so its tag goes to the search
  assign beat_user  = hold_valid_r ? hold_user_r : i_rx_tuser;

  lcw_align_match #(
      .JOB_W(JOB_W)
  ) u_match (
      .i_ctx      (i_ctx),
      .i_ring     (i_ring),
      .i_head     (queue_head),
      .i_tail     (i_job_tail),
      .i_tag      (beat_user[RX_USER_TAG+:TAG_W]),
      .o_empty    (queue_empty),
      .o_head_ctx (head_ctx),
      .o_head_desc(head_desc),
      .o_hit      (tag_hit),
      .o_hit_head (tag_hit_head)
  );

  always_comb begin
    active_padded = '0;
    beats_padded  = '0;
    for (int unsigned c = 0; c < CTX_N; c++) begin
      active_padded[c] = i_ctx_active[c];
      beats_padded[c]  = beats_r[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_r <= '0;
    end else if (i_job_alloc) begin
      beats_r[i_alloc_ctx] <= job_beats(ctx_desc(i_ctx, i_alloc_ctx));
    end
  end

  // Job of the next slot: the current one, or the oldest queued one when idle
  always_comb begin
    cur = state_r;
    if (!state_r.active) begin
      cur.ctx        = head_ctx;
      cur.tag        = head_desc.tag;
      cur.count      = head_desc.re_count;
      cur.group_size = head_desc.group_size;
      cur.sfbc       = (head_desc.mode == MODE_SFBC);
      cur.ant2       = head_desc.ant2;
      cur.ant8       = head_desc.ant8;
      cur.beats      = beats_padded[head_ctx];
      cur.apr        = head_desc.apr;
      cur.index      = '0;
      cur.group_pos  = '0;
    end
  end

  // While an eight-antenna job expects a first beat, the port's beat goes into
  // the hold register unseen and is judged from there
  assign expect_pair = !hold_valid_r &&
      (state_r.active ? state_r.ant8 : (!queue_empty && head_desc.ant8));
  assign beat_valid = hold_valid_r || (i_rx_tvalid && !hold_ready_r && !expect_pair);
  assign beat_start = beat_user[RX_USER_START];
  assign beat_half = beat_user[RX_USER_HALF];
  assign beat_last = hold_valid_r ? hold_last_r : i_rx_tlast;
  assign second_start = i_rx_tuser[RX_USER_START];
  assign second_half = i_rx_tuser[RX_USER_HALF];
  assign last_re = (cur.index == cur.count - 1'b1);
  assign group_end = (cur.group_pos == cur.group_size - 1'b1);

  // Runs, framed as the oldest queued job's, which cur holds while idle. A start
  // of no queued job is judged only once no job is entering the queue.
  assign run_len = cur.ant8 ? {cur.count, 1'b0} : {1'b0, cur.count};

  // Marks of the jobs passed without their own start. A job is passed at the
  // execution of a slot decided while idle, and a late start clears its mark at
  // its own execution, so the two never meet. A job started in order, with no
  // skip for its start, clears every mark instead of writing its own.
  assign late_clear = exec && late_pend_r;
  assign marks_clear = exec && pass_pend_r && !pass_mark_pend_r;

  lcw_align_tags #(
      .WIDTH(1)
  ) u_marks (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (marks_clear),
      .i_wr_a    (exec && pass_pend_r && pass_mark_pend_r),
      .i_wr_a_tag(pend_r.tag),
      .i_wr_a_val(1'b1),
      .i_wr_b    (late_clear),
      .i_wr_b_tag(beat_tag_pend_r),
      .i_wr_b_val(1'b0),
      .i_rd_tag  (beat_user[RX_USER_TAG+:TAG_W]),
      .o_rd_val  (tag_marked)
  );

  // A start of no queued job begins a run in a decision of its own and stays in
  // front, to be counted as the run's first beat in the next. This keeps the tag
  // search out of the run's end and its fill.
  assign start_flag = beat_start && !state_r.run_start;
  assign unknown = !state_r.active && start_flag && !queue_empty && !tag_hit && !i_job_alloc;
  assign late = unknown && tag_marked;
  assign run_beat = !state_r.active && !start_flag && !queue_empty && !state_r.quiet;
  assign run_first = run_beat && !state_r.run;

  // A run ends its job only with TLAST on the beat that completes the length. A
  // run_left of zero marks a run past the length, which can only be dropped.
  assign run_done = run_beat && beat_last &&
      (run_first ? (run_len == RUN_W'(1)) : (state_r.run_left == RUN_W'(1)));

  // Record at the queue head: ours and loaded, or left over from a finished job
  assign rec_lead = i_rec_loaded - i_rec_seq;
  assign rec_age = state_r.job - i_rec_job;
  assign rec_ok     = i_rec_valid && (i_rec_job == state_r.job) && (rec_lead != '0) &&
      (rec_lead <= LOAD_LEAD_MAX);
  assign rec_old = i_rec_valid && (rec_age != '0) && (rec_age <= JOB_AGE_MAX);

  // A job of r LLR beats per RE needs credit bit r - 1. Beats 0, a context never committed,
  // selects the zero below the port's bits.
  assign credit_by_beats = {i_credit_ok, 1'b0};
  assign slot_ok    = (grid_r == GRID_LAST) && credit_by_beats[cur.beats] &&
      active_padded[cur.ctx] && rec_ok;

  // An RE of a prior job also needs its whole prior group at the head of the prior buffer
  assign apr_ok = !cur.apr || (i_apr_valid && i_apr_job == cur.job);

  assign exec = !i_flush && ((act_r == ACT_STEP) || (tready_r && i_rx_tvalid));
  assign decide = !i_flush && (act_r == ACT_NONE) && beat_valid;

  // Beat classification. With an eight-antenna job the judged beat is the held
  // first beat and the port shows the second.
  always_comb begin
    logic is_re;
    logic is_fill;
    logic pair;
    logic first_bad;
    logic second_cut;
    logic second_bad;
    logic half_bad;
    logic admit;
    logic fill;
    logic re_tlast;
    logic job_last;
    logic short_job;
    logic lone;
    logic half_quiet;
    logic take;

    act_nxt = ACT_NONE;
    pend_nxt = state_r;
    slot_nxt = '0;
    err_nxt = '0;
    pop_nxt = 1'b0;
    drop_hold_nxt = 1'b0;
    y_hold_nxt = hold_valid_r;
    apr_nxt = 1'b0;
    pass_nxt = 1'b0;
    pass_mark_nxt = 1'b0;

    is_re = state_r.active ? !beat_start : (start_flag && tag_hit_head);
    is_fill = state_r.active ? beat_start : (start_flag && tag_hit && !tag_hit_head);
    pair = is_re && cur.ant8;
    first_bad = pair && ((!beat_start && beat_half) || beat_last);
    second_cut = pair && !first_bad && i_rx_tvalid && second_start;
    second_bad = pair && !first_bad && i_rx_tvalid && !second_start && !second_half;
    half_bad = first_bad || second_bad;
    admit = is_re && (!cur.ant8 || (i_rx_tvalid && !first_bad && !second_start && second_half));
    fill = is_fill || half_bad || second_cut || run_done;
    re_tlast = cur.ant8 ? i_rx_tlast : beat_last;
    job_last = fill || last_re || re_tlast;
    short_job = admit && re_tlast && !last_re;
    lone = admit && job_last && cur.sfbc && !cur.index[0];

    // A bad RE whose dropped beats hold TLAST leaves no silent drop. The port's
    // beat after a bad second beat is dropped in the silent drop itself.
    half_quiet = second_bad || (first_bad && !beat_last);

    // A one-beat RE found in the hold register is admitted from there, and the
    // beat that completes a run is taken with its fill
    take = (admit && (cur.ant8 || !hold_valid_r)) || (run_done && !hold_valid_r);

    if (decide && (admit || fill) && slot_ok && (fill || apr_ok)) begin
      act_nxt                = take ? ACT_TAKE : ACT_STEP;
      drop_hold_nxt          = hold_valid_r && !is_fill;
      slot_nxt.valid         = 1'b1;
      slot_nxt.ctx           = cur.ctx;
      slot_nxt.re_index      = cur.index;
      slot_nxt.job_last      = job_last;
      slot_nxt.parity        = cur.sfbc && cur.index[0];
      slot_nxt.err           = fill || short_job || lone || i_rec_err || (cur.apr && i_apr_err);
      slot_nxt.fill          = fill;
      slot_nxt.rec           = i_rec_seq;
      slot_nxt.rec_last      = job_last || group_end;
      err_nxt[ERR_RX_SHORT]  = short_job;
      err_nxt[ERR_RX_LONG]   = admit && last_re && !re_tlast;
      err_nxt[ERR_SFBC_LONE] = lone;
      err_nxt[ERR_JOB_CUT]   = (is_fill && state_r.active) || second_cut;
      err_nxt[ERR_RX_START]  = (is_fill && !state_r.active) || run_first;
      err_nxt[ERR_RX_HALF]   = half_bad;
      pop_nxt                = slot_nxt.rec_last;
      apr_nxt                = admit && cur.apr;
      pend_nxt               = cur;
      pend_nxt.run           = 1'b0;
      pend_nxt.run_start     = 1'b0;
      pend_nxt.skipped       = is_fill && !state_r.active;
      pass_nxt               = !state_r.active;
      pass_mark_nxt          = !is_re || state_r.skipped;
      if (job_last) begin
        pend_nxt.active = 1'b0;
        pend_nxt.job    = state_r.job + 1'b1;
        pend_nxt.quiet  = err_nxt[ERR_RX_LONG] || half_quiet;
      end else begin
        pend_nxt.active    = 1'b1;
        pend_nxt.quiet     = 1'b0;
        pend_nxt.index     = cur.index + 1'b1;
        pend_nxt.group_pos = group_end ? '0 : cur.group_pos + 1'b1;
      end
    end else if (decide && unknown && !late) begin
      // Start of no queued job opens a run
      act_nxt               = ACT_STEP;
      err_nxt[ERR_RX_START] = 1'b1;
      pend_nxt.quiet        = 1'b0;
      pend_nxt.run          = 1'b1;
      pend_nxt.run_start    = 1'b1;
      pend_nxt.run_left     = run_len;
    end else if (decide && !state_r.active && (!start_flag || late) && !run_done) begin
      // Beat taken without a slot: a run's beat, a late start, or a silent drop
      act_nxt               = hold_valid_r ? ACT_STEP : ACT_TAKE;
      drop_hold_nxt         = hold_valid_r;
      err_nxt[ERR_RX_START] = run_first || late;
      pend_nxt.quiet        = late ? !beat_last : (!run_beat && state_r.quiet && !beat_last);
      pend_nxt.run          = run_beat && !beat_last;
      pend_nxt.run_start    = 1'b0;
      if (run_first) begin
        pend_nxt.run_left = run_len - 1'b1;
      end else if (state_r.run_left != '0) begin
        pend_nxt.run_left = state_r.run_left - 1'b1;
      end
    end
  end

  // A flush that cuts a job, a run or a silent drop, or finds a beat held, leaves
  // a silent drop behind. The flag carries itself through the later flush cycles.
  assign flush_partial = state_r.active || state_r.quiet || state_r.run || hold_valid_r;

  // Execution in the cycle after the decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r          <= '0;
      state_r.quiet    <= i_rst_n && flush_partial;
      pend_r           <= '0;
      act_r            <= ACT_NONE;
      tready_r         <= 1'b0;
      slot_pend_r      <= '0;
      err_pend_r       <= '0;
      tag_pend_r       <= '0;
      late_pend_r      <= 1'b0;
      pop_pend_r       <= 1'b0;
      pass_pend_r      <= 1'b0;
      pass_mark_pend_r <= 1'b0;
      drop_hold_pend_r <= 1'b0;
      y_hold_pend_r    <= 1'b0;
      apr_pend_r       <= 1'b0;
      o_adm            <= '0;
      o_rec_skip       <= 1'b0;
    end else begin
      act_r            <= act_nxt;
      tready_r         <= (act_nxt == ACT_TAKE);
      pend_r           <= pend_nxt;
      slot_pend_r      <= slot_nxt;
      err_pend_r       <= err_nxt;
      tag_pend_r       <= cur.tag;
      late_pend_r      <= decide && late;
      pop_pend_r       <= pop_nxt;
      pass_pend_r      <= pass_nxt;
      pass_mark_pend_r <= pass_mark_nxt;
      drop_hold_pend_r <= drop_hold_nxt;
      y_hold_pend_r    <= y_hold_nxt;
      apr_pend_r       <= apr_nxt;
      o_rec_skip       <= skip;

      if (exec) begin
        state_r <= pend_r;
        o_adm   <= slot_pend_r;
      end else begin
        o_adm.valid <= 1'b0;
      end
    end
  end

  // First beats are taken while nothing is held and no decision waits. The
  // ready rises in the cycle after a second beat's handshake, so a steady
  // source delivers a pair every slot. Only a job that ends in this cycle and
  // leaves the queue head in place is looked ahead to.
  assign hold_take = hold_ready_r && i_rx_tvalid && !i_flush;
  assign hold_valid_next = (hold_valid_r && !(exec && drop_hold_pend_r)) || hold_take;

  always_comb begin
    if (exec ? pend_r.active : state_r.active) begin
      expect_pair_next = exec ? pend_r.ant8 : state_r.ant8;
    end else if ((exec ? pend_r.job : state_r.job) == queue_head) begin
      expect_pair_next = !queue_empty && head_desc.ant8;
    end else begin
      expect_pair_next = 1'b0;
    end
  end

  assign hold_ready_nxt = !i_flush && !hold_valid_next && expect_pair_next && (act_nxt == ACT_NONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hold_valid_r <= 1'b0;
      hold_ready_r <= 1'b0;
    end else begin
      hold_valid_r <= hold_valid_next;
      hold_ready_r <= hold_ready_nxt;
    end
  end

  // A late start reports its own tag, taken from the beat in every cycle and
  // chosen behind the register to keep it off the port's path
  always_ff @(posedge i_clk) begin
    beat_tag_pend_r <= beat_user[RX_USER_TAG+:TAG_W];
  end

  always_ff @(posedge i_clk) begin
    if (hold_take) begin
      hold_data_r <= i_rx_tdata;
      hold_user_r <= i_rx_tuser;
      hold_last_r <= i_rx_tlast;
    end
  end

  // Slot grid: a slot is decided in the grid's last cycle and taken in its
  // first. The grid runs from reset and a flush does not move it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grid_r <= '0;
    end else begin
      grid_r <= (grid_r == GRID_LAST) ? '0 : grid_r + 1'b1;
    end
  end

  // Nothing is taken in a reset cycle, although the ready is still the register
  // value from before it
  assign o_rx_tready = (tready_r || hold_ready_r) && !i_flush && i_rst_n;

  // A record of a finished job leaves the queue in a cycle without a slot
  assign skip        = rec_old && !exec && !i_flush;
  assign o_rec_pop   = (exec && pop_pend_r) || skip;
  assign o_apr_pop   = exec && apr_pend_r;
  assign o_job       = state_r.job;

  // Errors of an executed beat or fill, registered by the aligner with those
  // of the channel side
  assign o_err_set   = exec ? err_pend_r : '0;
  assign o_err_tag   = late_pend_r ? beat_tag_pend_r : tag_pend_r;

  // Received vector
  assign y_first     = y_hold_pend_r ? hold_data_r : i_rx_tdata;
  assign y_second    = i_rx_tdata;

  always_comb begin
    y_in = '0;
    if (!slot_pend_r.fill) begin
      y_in[BEAT_ANT_N-1:0] = y_first;
      if (pend_r.ant8) begin
        y_in[ANT_N-1:BEAT_ANT_N] = y_second;
      end
      if (pend_r.ant2) begin
        y_in[ANT_N-1:2] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    y_r[0] <= y_in;
    for (int unsigned s = 1; s < Y_STAGES; s++) begin
      y_r[s] <= y_r[s-1];
    end
  end

  assign o_adm_y = y_r[Y_STAGES-1];

  // A fill RE and an RE of a job without priors carry zero priors
  assign apr_in  = apr_pend_r ? i_apr_grp : '0;

  always_ff @(posedge i_clk) begin
    apr_r[0] <= apr_in;
    for (int unsigned s = 1; s < Y_STAGES; s++) begin
      apr_r[s] <= apr_r[s-1];
    end
  end

  assign o_adm_apr = apr_r[Y_STAGES-1];

`ifndef SYNTHESIS
  // A decided take is for a beat classified while held
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tready_r && !i_flush |-> i_rx_tvalid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !o_rx_tready);

  // The hold ready never meets a decided take or an execution, and never
  // opens while a beat is held
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      hold_ready_r |-> !tready_r && act_r == ACT_NONE && !hold_valid_r);

  // Only an eight-antenna job or a start waits in the hold, and a pair is
  // always judged from it
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      hold_valid_r && state_r.active |-> state_r.ant8);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      decide && cur.ant8 && (state_r.active || !queue_empty) |-> hold_valid_r);

  // Slots fall on the grid
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      exec && slot_pend_r.valid |-> grid_r == '0);

  // A slot's record is loaded, and a skip never meets a slot
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_adm.valid |-> (i_rec_loaded - o_adm.rec) != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rec_skip && o_adm.valid));

  // A popped record exists, and a pop is the record the slot used
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_pop |-> i_rec_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      exec && pop_pend_r |-> i_rec_seq == slot_pend_r.rec);

  // The job queue never holds more jobs than contexts
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_job_tail - queue_head) <= JOB_W'(CTX_N));

  // A prior group is taken only by an RE of its own job
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_apr_pop |-> i_apr_valid && i_apr_job == state_r.job);

  // Every job whose record is at the queue head has one to three LLR beats per RE, so no slot is
  // decided with beats 0
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      decide && rec_ok |-> cur.beats != '0);

  // Runs and silent drops only while a start is expected, never both, and a run
  // only while its job is queued
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r.run |-> !state_r.active && !state_r.quiet && !queue_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r.quiet |-> !state_r.active);

  // A run never counts past its job's length, and ends the job only with TLAST on
  // the beat that completes it, by one fill at RE 0
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r.run |-> (state_r.run_start ? state_r.run_left == run_len : state_r.run_left < run_len));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r.run_start |-> state_r.run && beat_valid && beat_start);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      decide && run_done |-> beat_last && (run_first || state_r.run_left == RUN_W'(1)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      decide && run_done && act_nxt != ACT_NONE |->
      slot_nxt.fill && slot_nxt.job_last && slot_nxt.re_index == '0);

  // Beats dropped silently, and the beats of a run after its first, raise nothing
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      decide && !state_r.active && !start_flag && !run_beat |-> err_nxt == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      decide && state_r.run && !start_flag |-> err_nxt == '0);

  // A late start names a marked tag and no queued one, reports its own tag and
  // clears its mark
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      decide && late |-> tag_marked && !tag_hit && !queue_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      decide && late |-> act_nxt != ACT_NONE && err_nxt[ERR_RX_START]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      exec && late_pend_r |-> o_err_tag == beat_user[RX_USER_TAG+:TAG_W]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      late_clear |-> !(exec && pass_pend_r) && !marks_clear);

  // Only a slot decided while idle passes a job
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      exec && pass_pend_r |-> slot_pend_r.valid && !state_r.active);

  // A job started in order clears every mark, and a job started by a start that
  // skipped jobs is marked
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      decide && !state_r.active && start_flag && tag_hit_head && act_nxt != ACT_NONE |->
      pass_nxt && (pass_mark_nxt == state_r.skipped));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) marks_clear |=> !tag_marked);

  // A skipped job and a job ended by a run are marked, and both get their fill at RE 0
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      decide && !state_r.active && start_flag && tag_hit && !tag_hit_head && act_nxt != ACT_NONE
      |-> pass_nxt && pass_mark_nxt && pend_nxt.skipped &&
      slot_nxt.fill && slot_nxt.job_last && slot_nxt.re_index == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      decide && run_done && act_nxt != ACT_NONE |-> pass_nxt && pass_mark_nxt);

  // The skip flag belongs to a start in front, on the port or held, that names a
  // queued job, and leaves with the beat
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r.skipped |-> !state_r.active && beat_start && (hold_valid_r || i_rx_tvalid));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      decide && state_r.skipped |-> start_flag && tag_hit);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      decide && (act_nxt == ACT_TAKE || drop_hold_nxt) |-> !pend_nxt.skipped);
`endif

endmodule
