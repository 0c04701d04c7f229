// Prior stream receiver: job framing, group assembly and the three-group buffer
//
// Prior jobs enter a queue of their own at commit, with their tags, so a start is matched only
// against queued prior jobs. The job in progress leaves the queue when it starts and is framed
// from the state. The ready is a register that does not look at the beat, and a beat is judged in
// its handshake cycle. A beat that cannot be used yet (a start that cuts or skips a job, a start
// with no prior job queued, a group's first beat with the buffer full, a start that ends a run,
// any beat while zero groups are still owed) waits in a one-beat hold register with the ready
// low. Beats that lost their start are counted as a run against the oldest queued prior job,
// which gets zero groups only when the run's TLAST is that job's last beat. Per-tag marks of the
// jobs passed without their start tell a late or quiet start from one that begins a run.
module lcw_align_apr
  import lcw_pkg::*;
#(
    parameter int unsigned JOB_W = 4
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_flush,
    input  logic                          i_apr_tvalid,
    output logic                          o_apr_tready,
    input  logic         [APR_DATA_W-1:0] i_apr_tdata,
    input  logic         [APR_USER_W-1:0] i_apr_tuser,
    input  logic                          i_apr_tlast,
    input  lcw_desc_t    [     CTX_N-1:0] i_ctx,
    input  logic         [     JOB_W-1:0] i_job_tail,
    input  logic                          i_job_alloc,
    input  logic         [     CTX_W-1:0] i_alloc_ctx,
    input  logic         [     JOB_W-1:0] i_rx_job,
    output logic                          o_grp_valid,
    output logic         [     JOB_W-1:0] o_grp_job,
    output logic                          o_grp_err,
    output lcw_apr_grp_t                  o_grp,
    input  logic                          i_grp_pop,
    output logic         [     ERR_N-1:0] o_err_set,
    output logic         [     TAG_W-1:0] o_err_tag
);

  localparam int unsigned BUF_N = APR_BUF_GROUPS;
  localparam int unsigned BUF_W = $clog2(BUF_N);
  localparam int unsigned COUNT_W = $clog2(BUF_N + 1);
  localparam int unsigned BEAT_BYTES = APR_DATA_W / PRIOR_W;
  localparam int unsigned RING_W = CTX_W;
  localparam int unsigned QUEUE_W = RING_W + 1;
  localparam logic [JOB_W-1:0] JOB_AGE_MAX = JOB_W'(CTX_N);

  typedef enum logic [1:0] {
    APR_IDLE,
    APR_RECV,
    APR_ZERO,
    APR_RUN
  } apr_mode_e;

  typedef struct packed {
    apr_mode_e            mode;
    logic                 quiet;
    logic                 over;
    logic                 ended;
    logic [JOB_W-1:0]     job;
    logic [TAG_W-1:0]     tag;
    logic [RE_W-1:0]      remain;
    logic [1:0]           group_beats;
    logic [LLR_CNT_W-1:0] llrs;
    logic [1:0]           beat;
  } apr_state_t;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic             err;
  } apr_meta_t;

  // Mark of a tag: passed without its start (late), or left the queue unpassed (quiet)
  typedef struct packed {
    logic quiet;
    logic late;
  } apr_mark_t;

  localparam apr_mark_t MARK_NONE = '{quiet: 1'b0, late: 1'b0};
  localparam apr_mark_t MARK_LATE = '{quiet: 1'b0, late: 1'b1};
  localparam apr_mark_t MARK_QUIET = '{quiet: 1'b1, late: 1'b0};

  function automatic logic [BUF_W-1:0] buf_next(logic [BUF_W-1:0] index);
    return (index == BUF_W'(BUF_N - 1)) ? '0 : index + 1'b1;
  endfunction

  // A job that the RX side has finished lies 1 to CTX_N jobs behind it
  function automatic logic rx_done(logic [JOB_W-1:0] rx_job, logic [JOB_W-1:0] job);
    logic [JOB_W-1:0] age;
    age = rx_job - job;
    return (age != '0) && (age <= JOB_AGE_MAX);
  endfunction

  // Prior job queue, with each job's sequence number in the aligner's job ring
  logic         [    RING_N-1:0][    JOB_W-1:0] seq_r;
  logic         [    RING_N-1:0][    TAG_W-1:0] tag_r;
  logic         [    RING_N-1:0][     RE_W-1:0] re_count_r;
  logic         [    RING_N-1:0][          1:0] group_beats_r;
  logic         [    RING_N-1:0][LLR_CNT_W-1:0] llrs_r;
  logic         [    RING_N-1:0]                ended_r;
  logic         [   QUEUE_W-1:0]                head_r;
  logic         [   QUEUE_W-1:0]                tail_r;

  apr_state_t                                   state_r;
  apr_state_t                                   state_nxt;
  apr_state_t                                   cur;
  logic                                         tready_r;

  // Queue search
  logic         [    RING_W-1:0]                head;
  logic         [   QUEUE_W-1:0]                queue_count;
  logic                                         queue_empty;
  logic                                         queue_full;
  logic                                         commit;
  logic                                         full_commit;
  logic                                         leave;
  logic                                         evict;
  logic                                         head_ended;
  logic         [    RING_N-1:0]                queued;
  logic         [    RING_N-1:0]                tag_equal;
  logic                                         tag_hit;
  logic                                         tag_hit_head;
  logic         [      RE_W-1:0]                head_re_count;

  // Tag marks, with the write of the last decision pending in front of the array
  logic         [     TAG_W-1:0]                beat_tag;
  apr_mark_t                                    mark_array;
  apr_mark_t                                    mark;
  logic                                         mark_write;
  logic         [     TAG_W-1:0]                mark_write_tag;
  apr_mark_t                                    mark_write_val;
  logic                                         mark_clear;
  logic                                         mark_clear_r;
  logic                                         mark_pend_r;
  logic         [     TAG_W-1:0]                mark_pend_tag_r;
  apr_mark_t                                    mark_pend_val_r;

  // Beat on the port or in the hold register
  logic                                         hold_valid_r;
  logic         [APR_DATA_W-1:0]                hold_data_r;
  logic         [APR_USER_W-1:0]                hold_user_r;
  logic                                         hold_last_r;
  logic                                         hold_take;
  logic                                         hold_valid_nxt;
  logic                                         port_beat;
  logic                                         beat_valid;
  logic         [APR_DATA_W-1:0]                beat_data;
  logic         [APR_USER_W-1:0]                beat_user;
  logic                                         beat_last;
  logic                                         beat_start;
  logic                                         consume;
  logic                                         own_start;
  logic                                         skip;
  logic                                         skipped_r;
  logic                                         run_beat;
  logic                                         run_first;
  logic                                         run_end;
  logic                                         silent_drop;
  logic                                         late_drop;
  logic                                         quiet_drop;
  logic                                         flush_quiet;

  // Beat checks
  logic                                         last_group;
  logic                                         last_in_group;
  logic                                         discard;
  logic                                         room;
  logic         [     ERR_N-1:0]                err_nxt;

  // Buffer
  lcw_apr_grp_t [     BUF_N-1:0]                slot_r;
  apr_meta_t    [     BUF_N-1:0]                meta_r;
  logic         [     BUF_W-1:0]                wr_r;
  logic         [     BUF_W-1:0]                rd_r;
  logic         [   COUNT_W-1:0]                count_r;
  logic                                         write_beat;
  logic                                         push;
  logic                                         push_zero;
  logic                                         push_err;
  logic                                         drop;

  assign commit      = i_job_alloc && ctx_desc(i_ctx, i_alloc_ctx).apr;
  assign head        = head_r[RING_W-1:0];
  assign queue_count = tail_r - head_r;
  assign queue_empty = (queue_count == '0);
  assign queue_full  = (queue_count == QUEUE_W'(RING_N));

  // A commit to a full queue moves the head on in any case. When no job leaves, the head job is
  // evicted, and while that can happen the idle state takes no decision.
  assign full_commit = commit && queue_full && !i_flush;
  assign evict       = full_commit && !leave;

  // Prior jobs in commit order. The framing and LLR counts are copied as well, because the RX side
  // can end a job early and free its context while the prior stream still owes the job's beats. An
  // entry's ended bit holds once the RX side has finished the job, because the age alone wraps
  // when the prior stream lags by more jobs than the age can tell apart.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_r        <= '0;
      tail_r        <= '0;
      seq_r         <= '0;
      tag_r         <= '0;
      re_count_r    <= '0;
      group_beats_r <= '0;
      llrs_r        <= '0;
      ended_r       <= '0;
    end else begin
      for (int unsigned e = 0; e < RING_N; e++) begin
        ended_r[e] <= ended_r[e] || rx_done(i_rx_job, seq_r[e]);
      end
      if (leave || evict) begin
        head_r <= head_r + 1'b1;
      end
      if (commit) begin
        tail_r                            <= tail_r + 1'b1;
        seq_r[tail_r[RING_W-1:0]]         <= i_job_tail;
        tag_r[tail_r[RING_W-1:0]]         <= ctx_desc(i_ctx, i_alloc_ctx).tag;
        re_count_r[tail_r[RING_W-1:0]]    <= ctx_desc(i_ctx, i_alloc_ctx).re_count;
        group_beats_r[tail_r[RING_W-1:0]] <= job_beats(ctx_desc(i_ctx, i_alloc_ctx));
        llrs_r[tail_r[RING_W-1:0]]        <= job_llrs(ctx_desc(i_ctx, i_alloc_ctx));
        ended_r[tail_r[RING_W-1:0]]       <= 1'b0;
      end
    end
  end

  // Tag search. A context can be reused while the prior stream still owes beats of its old job
  // (one that the RX side ended early), so starts are matched against the tags kept at commit.
  // The queued entries and the head's tag come from registers alone, so that the beat's tag
  // meets only the compares and an OR.
  assign beat_tag = beat_user[APR_USER_TAG+:TAG_W];

  // The distance from the head wraps at RING_W bits. It is kept in a variable of that width,
  // because a size cast would widen the subtraction to QUEUE_W bits.
  always_comb begin
    logic [RING_W-1:0] distance;
    for (int unsigned e = 0; e < RING_N; e++) begin
      distance     = RING_W'(e) - head;
      queued[e]    = (QUEUE_W'(distance) < queue_count);
      tag_equal[e] = (tag_r[e] == beat_tag);
    end
  end

  assign tag_hit       = |(queued & tag_equal);
  assign tag_hit_head  = !queue_empty && (tag_r[head] == beat_tag);
  assign head_re_count = re_count_r[head];
  assign head_ended    = ended_r[head] || rx_done(i_rx_job, seq_r[head]);

  // Marks of passed tags. Reset clears them and a flush keeps them. A write or a clear waits a
  // cycle in the pending registers, so that the port's decision does not enable all 256 entries,
  // and the read takes the pending write, then the pending clear, over the array. At most one
  // write or clear is decided in a cycle. A clear waits as a write does, so the write decided
  // in the cycle before it lands first and is cleared with the rest.
  lcw_align_tags #(
      .WIDTH($bits(apr_mark_t))
  ) u_marks (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (mark_clear_r),
      .i_wr_a    (mark_pend_r),
      .i_wr_a_tag(mark_pend_tag_r),
      .i_wr_a_val(mark_pend_val_r),
      .i_wr_b    (1'b0),
      .i_wr_b_tag('0),
      .i_wr_b_val(MARK_NONE),
      .i_rd_tag  (beat_tag),
      .o_rd_val  (mark_array)
  );

  always_comb begin
    if (mark_pend_r && mark_pend_tag_r == beat_tag) begin
      mark = mark_pend_val_r;
    end else if (mark_clear_r) begin
      mark = MARK_NONE;
    end else begin
      mark = mark_array;
    end
  end

  // Job of the next beat: the current one, or the oldest queued one when idle
  always_comb begin
    cur       = state_r;
    cur.ended = state_r.ended || rx_done(i_rx_job, state_r.job);
    if (state_r.mode == APR_IDLE) begin
      cur.over        = 1'b0;
      cur.ended       = head_ended;
      cur.job         = seq_r[head];
      cur.tag         = tag_r[head];
      cur.remain      = head_re_count;
      cur.group_beats = group_beats_r[head];
      cur.llrs        = llrs_r[head];
      cur.beat        = '0;
    end
  end

  assign port_beat     = !hold_valid_r && tready_r && i_apr_tvalid;
  assign beat_valid    = !i_flush && (hold_valid_r || port_beat);
  assign beat_data     = hold_valid_r ? hold_data_r : i_apr_tdata;
  assign beat_user     = hold_valid_r ? hold_user_r : i_apr_tuser;
  assign beat_last     = hold_valid_r ? hold_last_r : i_apr_tlast;
  assign beat_start    = beat_user[APR_USER_START];

  assign last_group    = (cur.remain == RE_W'(1));
  assign last_in_group = (cur.beat == cur.group_beats - 1'b1);
  assign discard       = cur.ended;
  assign room          = (count_r != COUNT_W'(BUF_N));

  always_comb begin
    logic data_beat;
    logic count_beat;

    state_nxt   = state_r;
    consume     = 1'b0;
    data_beat   = 1'b0;
    count_beat  = 1'b0;
    own_start   = 1'b0;
    skip        = 1'b0;
    run_first   = 1'b0;
    run_end     = 1'b0;
    silent_drop = 1'b0;
    late_drop   = 1'b0;
    quiet_drop  = 1'b0;
    write_beat  = 1'b0;
    push        = 1'b0;
    push_zero   = 1'b0;
    push_err    = 1'b0;
    err_nxt     = '0;

    if (i_flush) begin
      state_nxt = state_r;
    end else if (state_r.mode == APR_ZERO) begin
      // Zero groups, one per cycle while the buffer has room, none once the RX side has
      // finished the job. Every beat waits in the hold register meanwhile.
      if (discard) begin
        state_nxt.mode = APR_IDLE;
      end else if (room) begin
        push             = 1'b1;
        push_zero        = 1'b1;
        push_err         = 1'b1;
        state_nxt.remain = state_r.remain - 1'b1;
        if (last_group) begin
          state_nxt.mode = APR_IDLE;
        end
      end
    end else if (state_r.mode == APR_RECV && beat_valid && beat_start) begin
      // Start inside a job: the group in progress and the rest are zero, then the start
      // is judged again
      err_nxt[ERR_APR_CUT] = 1'b1;
      state_nxt.mode       = APR_ZERO;
      state_nxt.beat       = '0;
    end else if (state_r.mode == APR_RECV && beat_valid) begin
      data_beat = 1'b1;
    end else if (state_r.mode == APR_RUN && beat_valid && beat_start) begin
      // A start ends the run and is judged from the hold register
      state_nxt.mode = APR_IDLE;
      state_nxt.over = 1'b0;
    end else if (state_r.mode == APR_RUN && beat_valid) begin
      count_beat = 1'b1;
    end else if (state_r.mode == APR_IDLE && beat_valid && !beat_start &&
                 (state_r.quiet || queue_empty)) begin
      consume         = 1'b1;
      silent_drop     = 1'b1;
      state_nxt.quiet = state_r.quiet && !beat_last;
    end else if (state_r.mode == APR_IDLE && full_commit) begin
      // The head job leaves the queue in this cycle, so the beat waits to be judged against
      // the next one
    end else if (state_r.mode == APR_IDLE && beat_valid && !beat_start) begin
      err_nxt[ERR_APR_START] = 1'b1;
      count_beat             = 1'b1;
      run_first              = 1'b1;
    end else if (state_r.mode == APR_IDLE && beat_valid && !queue_empty && !tag_hit &&
                 !i_job_alloc) begin
      // Start of no queued prior job, judged once no job is entering the queue. A start of a
      // job passed without its start (late) or evicted from the queue (quiet) is dropped with
      // the beats behind it, and any other begins a run.
      err_nxt[ERR_APR_START] = !mark.quiet;
      count_beat             = 1'b1;
      run_first              = !mark.late && !mark.quiet;
      late_drop              = mark.late;
      quiet_drop             = mark.quiet;
    end else if (state_r.mode == APR_IDLE && beat_valid && tag_hit && !tag_hit_head) begin
      // Start of a later prior job: the oldest one gets zero groups
      err_nxt[ERR_APR_START] = 1'b1;
      skip                   = 1'b1;
      state_nxt              = cur;
      state_nxt.mode         = APR_ZERO;
      state_nxt.quiet        = 1'b0;
    end else if (state_r.mode == APR_IDLE && beat_valid && tag_hit_head) begin
      data_beat = 1'b1;
    end

    // Beat of the current group, the first one of a job included. A group's first beat
    // needs a free buffer entry unless the job is discarded.
    if (data_beat && (cur.beat != '0 || room || discard)) begin
      consume         = 1'b1;
      own_start       = (state_r.mode == APR_IDLE);
      write_beat      = !discard;
      state_nxt       = cur;
      state_nxt.mode  = APR_RECV;
      state_nxt.quiet = 1'b0;
      if (beat_last && !(last_group && last_in_group)) begin
        err_nxt[ERR_APR_SHORT] = 1'b1;
        state_nxt.mode         = APR_ZERO;
        state_nxt.beat         = '0;
      end else if (last_in_group) begin
        push             = !discard;
        state_nxt.beat   = '0;
        state_nxt.remain = cur.remain - 1'b1;
        if (last_group) begin
          err_nxt[ERR_APR_LONG] = !beat_last;
          state_nxt.mode        = APR_IDLE;
          state_nxt.quiet       = !beat_last;
        end
      end else begin
        state_nxt.beat = cur.beat + 1'b1;
      end
    end

    // Beat of a run, counted against the oldest queued job as its own beats would be. Nothing
    // is stored, so no buffer room is needed. Only a TLAST on the job's last beat ends the job,
    // with zero groups. Any other run leaves the job queued, and one that goes past the job's
    // last beat is dropped up to its TLAST or a start.
    if (count_beat) begin
      consume         = 1'b1;
      state_nxt       = cur;
      state_nxt.mode  = APR_RUN;
      state_nxt.quiet = 1'b0;
      if (beat_last && !cur.over && last_group && last_in_group) begin
        run_end          = 1'b1;
        state_nxt.mode   = APR_ZERO;
        state_nxt.remain = head_re_count;
        state_nxt.beat   = '0;
      end else if (beat_last) begin
        state_nxt.mode = APR_IDLE;
        state_nxt.over = 1'b0;
      end else if (!cur.over && last_in_group) begin
        state_nxt.beat   = '0;
        state_nxt.remain = cur.remain - 1'b1;
        state_nxt.over   = last_group;
      end else if (!cur.over) begin
        state_nxt.beat = cur.beat + 1'b1;
      end
    end

    // A dropped start loads the run counters too, which the idle state does not read, so that
    // the marks stay out of their enables
    run_beat = count_beat && !late_drop && !quiet_drop;
    if (late_drop || quiet_drop) begin
      run_end         = 1'b0;
      state_nxt.mode  = APR_IDLE;
      state_nxt.over  = 1'b0;
      state_nxt.quiet = !beat_last;
    end

    // A run whose job is evicted counts no further and ends at its TLAST or a start
    if (state_r.mode == APR_RUN && full_commit && state_nxt.mode == APR_RUN) begin
      state_nxt.over = 1'b1;
    end

    state_nxt.ended = cur.ended;
  end

  // The head job leaves the queue when it starts, when a start skips it and when a run ends it
  assign leave = own_start || skip || run_end;

  // A start of the oldest job clears every mark, unless it skipped jobs on the way. Then the
  // job that it starts gets the late mark, as does a job passed without its start, and an
  // evicted job gets the quiet mark. A dropped start clears the mark of its own tag.
  assign mark_clear = own_start && !skipped_r;
  assign mark_write = skip || run_end || (own_start && skipped_r) || evict || late_drop ||
      quiet_drop;
  assign mark_write_tag = (late_drop || quiet_drop) ? beat_tag : tag_r[head];
  assign mark_write_val = evict ? MARK_QUIET : (late_drop || quiet_drop) ? MARK_NONE : MARK_LATE;

  assign hold_take = port_beat && !consume;
  assign hold_valid_nxt = hold_take || (hold_valid_r && !consume);

  // A flush that finds partial input leaves the input in a silent drop
  assign flush_quiet = state_r.quiet || state_r.mode == APR_RECV || state_r.mode == APR_RUN ||
      hold_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= '0;
      tready_r     <= 1'b0;
      hold_valid_r <= 1'b0;
    end else if (i_flush) begin
      state_r       <= '0;
      state_r.quiet <= flush_quiet;
      tready_r      <= 1'b0;
      hold_valid_r  <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      tready_r     <= !hold_valid_nxt;
      hold_valid_r <= hold_valid_nxt;
    end
  end

  // A write or clear decided before a flush still lands, because a flush keeps the marks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_pend_r  <= 1'b0;
      mark_clear_r <= 1'b0;
    end else begin
      mark_pend_r  <= mark_write;
      mark_clear_r <= mark_clear;
    end
  end

  // The held start skipped jobs, so its later start of the oldest job clears nothing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      skipped_r <= 1'b0;
    end else begin
      skipped_r <= skip || (skipped_r && !consume);
    end
  end

  always_ff @(posedge i_clk) begin
    mark_pend_tag_r <= mark_write_tag;
    mark_pend_val_r <= mark_write_val;
  end

  always_ff @(posedge i_clk) begin
    if (hold_take) begin
      hold_data_r <= i_apr_tdata;
      hold_user_r <= i_apr_tuser;
      hold_last_r <= i_apr_tlast;
    end
  end

  // Buffer entries in order. The entry at the write index is assembled in place and counts
  // only once its group is complete, so a flush, a reset or a discard drops a partial group
  // whole.
  assign drop = (count_r != '0) && !i_grp_pop && rx_done(i_rx_job, meta_r[rd_r].job);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_r    <= '0;
      rd_r    <= '0;
      count_r <= '0;
    end else begin
      if (push) begin
        wr_r <= buf_next(wr_r);
      end
      if (i_grp_pop || drop) begin
        rd_r <= buf_next(rd_r);
      end
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(i_grp_pop || drop);
    end
  end

  // Bytes past the job's LLR count read zero, and a group's first beat clears the later ones
  always_ff @(posedge i_clk) begin
    for (int unsigned j = 0; j < LLR_N; j++) begin
      if (push_zero) begin
        slot_r[wr_r][j] <= '0;
      end else if (write_beat && cur.beat == 2'(j / BEAT_BYTES)) begin
        slot_r[wr_r][j] <= (LLR_CNT_W'(j) < cur.llrs) ?
            beat_data[PRIOR_W*(j%BEAT_BYTES)+:PRIOR_W] : '0;
      end else if (write_beat && cur.beat == '0) begin
        slot_r[wr_r][j] <= '0;
      end
    end
    if (push) begin
      meta_r[wr_r] <= '{job: cur.job, err: push_err};
    end
  end

  assign o_apr_tready = tready_r && !i_flush && i_rst_n;
  assign o_grp_valid  = (count_r != '0);
  assign o_grp_job    = meta_r[rd_r].job;
  assign o_grp_err    = meta_r[rd_r].err;
  assign o_grp        = slot_r[rd_r];
  assign o_err_set    = err_nxt;
  assign o_err_tag    = late_drop ? beat_tag : cur.tag;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !o_apr_tready);

  // The port is closed while a beat is held
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_valid_r |-> !tready_r);

  // Buffer bounds: a pop finds a group, a push finds room, and a pop is never a drop
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_grp_pop |-> count_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) push |-> room);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !(i_grp_pop && drop));

  // The entries between the read and write indices are the counted ones
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      count_r == COUNT_W'((32'(wr_r) + BUF_N - 32'(rd_r)) % BUF_N) ||
      (count_r == COUNT_W'(BUF_N) && wr_r == rd_r));

  // A head entry holds until popped or dropped
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_grp_valid && !i_grp_pop && !drop |=> o_grp_valid && $stable(
      o_grp
  ) && $stable(
      o_grp_job
  ) && $stable(
      o_grp_err
  ));

  // The prior job queue never holds more than sixteen jobs, and the tag search sees exactly the
  // queued entries, the head's included, also when the queue wraps
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count <= QUEUE_W'(RING_N));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      queued
  ) == 32'(queue_count) && (queue_empty || queued[head]));

  // The head moves one entry at a time, by a job leaving or by an eviction. Only a commit to a
  // full queue evicts, the twelve contexts leave the evicted job one that the RX side has
  // finished, and the idle state takes no decision meanwhile.
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !(leave && evict));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) leave |-> !queue_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evict |-> commit && queue_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evict |-> head_ended);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r.mode == APR_IDLE && full_commit |-> !consume || silent_drop);

  // A zero group is always flagged, and a data group never is
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> push_err == push_zero);

  // A run counts against a queued job, and one past the job's last beat counts no further. A
  // run that can still end its job frames the head job.
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r.mode == APR_RUN |-> queue_count != '0 && state_r.beat < state_r.group_beats);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r.mode == APR_RUN && !state_r.over |->
      state_r.remain != '0 && state_r.job == seq_r[head] && state_r.tag == tag_r[head]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r.mode != APR_RUN |-> !state_r.over);

  // Nothing is held during a run, and a start ends it without being taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r.mode == APR_RUN |-> !hold_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r.mode == APR_RUN && beat_valid && beat_start |-> !consume);

  // A run ends its job only with TLAST on the job's last beat
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      run_end |-> beat_last && !cur.over && last_group && last_in_group);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      run_beat && state_nxt.mode == APR_ZERO |-> run_end);

  // Only a run's first beat raises an error, the start error with the oldest queued job's tag
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      run_beat && !run_first |-> err_nxt == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      run_first |-> err_nxt == (ERR_N'(1) << ERR_APR_START) && o_err_tag == tag_r[head]);

  // A silent drop raises nothing and passes no job, and no job, run or zero group is inside one
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      silent_drop |-> err_nxt == '0 && !leave && state_nxt.mode == state_r.mode);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r.mode != APR_IDLE |-> !state_r.quiet);

  // A start is taken as the oldest job's, as a run's first beat or as a late or quiet start
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      consume && beat_start |-> tag_hit_head || run_first || late_drop || quiet_drop);

  // A late or quiet start has a marked tag that no queued or entering job has. It passes no
  // job and leaves a silent drop unless it has TLAST. Only a late start raises an error, the
  // start error with its own tag.
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      late_drop || quiet_drop |-> !tag_hit && !queue_empty && !i_job_alloc);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      late_drop || quiet_drop |-> !leave && state_nxt.mode == APR_IDLE &&
      state_nxt.quiet == !beat_last);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      late_drop |-> mark == MARK_LATE && err_nxt == (ERR_N'(1) << ERR_APR_START) &&
      o_err_tag == beat_tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      quiet_drop |-> mark == MARK_QUIET && err_nxt == '0);

  // A tag holds one mark at most. Reset clears the pending write and clear, a flush writes and
  // clears nothing, and an eviction comes with no other write.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(mark.late && mark.quiet));
  assert property (@(posedge i_clk) !i_rst_n |=> !mark_pend_r && !mark_clear_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush |-> !mark_write && !mark_clear && !evict);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      evict |-> !leave && !late_drop && !quiet_drop);

  // A job leaves the queue with exactly one mark write or clear. A start of the oldest job
  // clears every mark only when it skipped nothing, and otherwise marks that job late.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(mark_write && mark_clear));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave |-> mark_write || mark_clear);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      own_start && skipped_r |-> mark_write && mark_write_val == MARK_LATE &&
      mark_write_tag == tag_r[head]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      skip |-> mark_write && mark_write_val == MARK_LATE && mark_write_tag == tag_r[head]);

  // After a clear every tag reads unmarked, except one written in the same cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mark_clear_r && !(mark_pend_r && mark_pend_tag_r == beat_tag) |-> mark == MARK_NONE);

  // The skip flag belongs to the held start, and a skip always leaves the start held
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skipped_r |-> hold_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) skip |-> !consume);
`endif

endmodule
