// Channel stream receiver: group assembly, job framing and zero groups
//
// Beats are classified in the cycle before o_ch_tready rises, as on the RX
// side. A group is three beats, or five for an eight-antenna job, and leaves
// in the cycle its last beat is taken. A job whose channel data ends early, is skipped or is
// ended by a run gets all-zero flagged groups until its group count is reached or the RX side
// has finished it. Once the RX side has finished a job, the rest of its packets are still
// framed and checked up to its last group or the next job start, but no group
// is sent, so the error bits do not depend on when the RX stream ended.
module lcw_align_ch
  import lcw_pkg::*;
#(
    parameter int unsigned JOB_W = 4
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_flush,
    input  logic                                 i_ch_tvalid,
    output logic                                 o_ch_tready,
    input  logic      [CH_DATA_W-1:0]            i_ch_tdata,
    input  logic      [CH_USER_W-1:0]            i_ch_tuser,
    input  logic                                 i_ch_tlast,
    input  lcw_desc_t [    CTX_N-1:0]            i_ctx,
    input  logic      [   RING_N-1:0][CTX_W-1:0] i_ring,
    input  logic      [    JOB_W-1:0]            i_job_tail,
    input  logic                                 i_job_alloc,
    input  logic      [    JOB_W-1:0]            i_rx_job,
    output logic                                 o_grp_valid,
    output logic                                 o_grp_valid_nxt,
    input  logic                                 i_grp_ready,
    output lcw_grp_t                             o_grp,
    output logic      [    JOB_W-1:0]            o_grp_job,
    output logic      [    JOB_W-1:0]            o_job,
    output logic      [    ERR_N-1:0]            o_err_set,
    output logic      [    TAG_W-1:0]            o_err_tag
);

  // Beats of a group: channel beats, then the noise weight
  localparam int unsigned CHAN_BEATS = 2 * ANT_N / BEAT_ANT_N;
  localparam int unsigned BEAT_W = $clog2(CHAN_BEATS + 1);
  localparam logic [BEAT_W-1:0] LAST_BEAT4 = BEAT_W'(CHAN_BEATS / 2);
  localparam logic [BEAT_W-1:0] LAST_BEAT8 = BEAT_W'(CHAN_BEATS);

  typedef enum logic [1:0] {
    CH_IDLE,
    CH_RECV,
    CH_ZERO
  } ch_mode_e;

  typedef enum logic [1:0] {
    ACT_NONE,
    ACT_BEAT,
    ACT_STEP
  } act_e;

  typedef struct packed {
    ch_mode_e          mode;
    logic              quiet;
    logic              run;
    logic              open;
    logic              open_end;
    logic              extra;
    logic [JOB_W-1:0]  job;
    logic [CTX_W-1:0]  ctx;
    logic [TAG_W-1:0]  tag;
    logic [GS_W-1:0]   group_size;
    logic [1:0]        rank_m1;
    logic              ant2;
    logic              ant8;
    logic [RE_W-1:0]   remain;
    logic [BEAT_W-1:0] beat;
    logic              early;
    logic              missing;
  } ch_state_t;

  // How a group is built at its decision
  typedef struct packed {
    logic              push;
    logic              zero;
    logic              data;
    logic [BEAT_W-1:0] beat;
    logic              err;
    logic [CTX_W-1:0]  ctx;
    logic [1:0]        rank_m1;
    logic              ant2;
    logic              ant8;
    logic [JOB_W-1:0]  job;
  } ch_push_t;

  localparam int unsigned NVI_W = NVI_M_W + NVI_E_W;
  localparam int unsigned LAYER_PAIR_N = LAYER_N / 2;
  localparam int unsigned ANT_BITS = DIM_N * H_W;
  localparam int unsigned LAYER_BITS = BEAT_ANT_N * ANT_BITS;
  localparam logic [JOB_W-1:0] JOB_AGE_MAX = JOB_W'(CTX_N);

  ch_state_t                 state_r;
  ch_state_t                 pend_r;
  ch_state_t                 pend_nxt;
  ch_state_t                 cur;
  ch_push_t                  push_nxt;
  act_e                      act_r;
  act_e                      act_nxt;
  logic      [    ERR_N-1:0] err_pend_r;
  logic      [    ERR_N-1:0] err_nxt;
  logic      [    TAG_W-1:0] tag_pend_r;
  logic      [    TAG_W-1:0] tag_nxt;
  logic                      tready_r;
  logic                      exec;
  logic                      decide;

  // Queue search
  logic      [    JOB_W-1:0] queue_head;
  logic                      queue_empty;
  logic      [    CTX_W-1:0] head_ctx;
  // Only the framing fields of a queued descriptor are read here
  // verilator lint_off UNUSEDSIGNAL
  lcw_desc_t                 head_desc;
  // verilator lint_on UNUSEDSIGNAL
  logic                      tag_hit;
  logic                      tag_hit_head;

  // Beat checks
  logic                      beat_start;
  logic                      beat_end;
  logic                      last_group;
  logic      [   BEAT_W-1:0] last_beat;
  logic      [     RE_W-1:0] remain_next;
  logic      [    JOB_W-1:0] rx_age;
  logic                      rx_done;
  logic                      discard;
  logic                      out_free;
  logic                      out_room;

  // Runs, late starts and silent drops
  logic                      first_beat;
  logic                      end_mark;
  logic                      run_beat;
  logic                      run_fresh;
  logic                      head_last;
  logic                      cont_last;
  logic      [     RE_W-1:0] head_next;
  logic      [     RE_W-1:0] cont_next;
  logic      [     RE_W-1:0] run_next;
  logic                      run_last;
  logic                      partial;
  logic                      passed;
  logic                      in_order_nxt;
  logic                      in_order_r;
  logic                      mark_clear;
  logic                      skip_start_nxt;
  logic                      skip_start_r;
  logic                      late_start;
  logic                      late_nxt;
  logic                      late_r;
  logic                      late_clear;

  // Group assembly and output
  logic      [CH_DATA_W-1:0] beat_r         [CHAN_BEATS];
  logic      [CH_DATA_W-1:0] chan_beat      [CHAN_BEATS];
  logic      [    NVI_W-1:0] nvi_raw;
  lcw_grp_t                  grp_build;
  logic                      out_valid_r;
  logic                      out_valid_nxt;
  lcw_grp_t                  out_r;
  logic      [    JOB_W-1:0] out_job_r;

  assign queue_head = (state_r.mode == CH_IDLE) ? state_r.job : state_r.job + 1'b1;

  lcw_align_match #(
      .JOB_W(JOB_W)
  ) u_match (
      .i_ctx      (i_ctx),
      .i_ring     (i_ring),
      .i_head     (queue_head),
      .i_tail     (i_job_tail),
      .i_tag      (i_ch_tuser[CH_USER_TAG+:TAG_W]),
      .o_empty    (queue_empty),
      .o_head_ctx (head_ctx),
      .o_head_desc(head_desc),
      .o_hit      (tag_hit),
      .o_hit_head (tag_hit_head)
  );

  // Packet framing of the stream itself, for runs and silent drops. The end flag is read from a
  // packet's first beat, which is the beat after a TLAST or any beat with the start flag.
  assign first_beat = beat_start || !state_r.open;
  assign end_mark   = i_ch_tlast && (first_beat ? beat_end : state_r.open_end);

  // A run counts the oldest queued job's groups down from its RE count, as a job does. Both
  // counts are ready before the beat, which only picks one: a start begins a new run.
  assign run_fresh  = !state_r.run || beat_start;
  assign head_last  = (head_desc.re_count <= RE_W'(head_desc.group_size));
  assign cont_last  = (state_r.remain <= RE_W'(head_desc.group_size));
  assign head_next  = head_desc.re_count - RE_W'(head_desc.group_size);
  assign cont_next  = state_r.remain - RE_W'(head_desc.group_size);
  assign run_last   = run_fresh ? head_last : cont_last;
  assign run_next   = run_fresh ? head_next : cont_next;

  // A flush that cuts a job, a run or a silent drop leaves a silent drop behind it
  assign partial    = (state_r.mode == CH_RECV) || state_r.run || state_r.quiet;

  // Marks of passed tags. The read is a 256:1 mux on the beat's tag, so it only steers the
  // registered outcome of a start of no queued job and never the ready.
  lcw_align_tags #(
      .WIDTH(1)
  ) u_tags (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (mark_clear),
      .i_wr_a    (passed),
      .i_wr_a_tag(pend_r.tag),
      .i_wr_a_val(!in_order_r),
      .i_wr_b    (late_clear),
      .i_wr_b_tag(tag_pend_r),
      .i_wr_b_val(1'b0),
      .i_rd_tag  (i_ch_tuser[CH_USER_TAG+:TAG_W]),
      .o_rd_val  (late_start)
  );

  // A job is passed when the receiver leaves the start it was expecting: started, skipped or
  // ended by a run. Its tag is marked unless its own start began it in order, and then every mark
  // is cleared. A start that skipped jobs is judged again after their zero groups and then marks
  // the job it starts, because its tag may be a damaged one. A late start clears the mark of its
  // own tag.
  assign passed = exec && (state_r.mode == CH_IDLE) &&
      ((pend_r.mode != CH_IDLE) || (pend_r.job != state_r.job));
  assign mark_clear = passed && in_order_r;
  assign late_clear = exec && late_r;

  // Job of the next group: the current one, or the oldest queued one when idle. Every start
  // that is taken ends a run or a silent drop.
  always_comb begin
    cur = state_r;
    if (state_r.mode == CH_IDLE) begin
      cur.quiet      = 1'b0;
      cur.run        = 1'b0;
      cur.ctx        = head_ctx;
      cur.tag        = head_desc.tag;
      cur.group_size = head_desc.group_size;
      cur.rank_m1    = head_desc.rank_m1;
      cur.ant2       = head_desc.ant2;
      cur.ant8       = head_desc.ant8;
      cur.remain     = head_desc.re_count;
      cur.beat       = '0;
      cur.early      = 1'b0;
      cur.missing    = 1'b0;
      cur.extra      = 1'b0;
    end
  end

  assign beat_start  = i_ch_tuser[CH_USER_START];
  assign beat_end    = i_ch_tuser[CH_USER_END];
  assign last_group  = (cur.remain <= RE_W'(cur.group_size));
  assign last_beat   = cur.ant8 ? LAST_BEAT8 : LAST_BEAT4;
  assign remain_next = cur.remain - RE_W'(cur.group_size);
  assign rx_age      = i_rx_job - state_r.job;
  assign rx_done     = (rx_age != '0) && (rx_age <= JOB_AGE_MAX);
  assign discard     = (state_r.mode != CH_IDLE) && rx_done;
  assign out_free    = !out_valid_r;
  assign out_room    = out_free || discard;

  assign exec        = !i_flush && ((act_r == ACT_STEP) || (tready_r && i_ch_tvalid));
  assign decide      = !i_flush && (act_r == ACT_NONE);

  always_comb begin
    logic early;
    logic missing;
    logic complete;
    logic short_packet;
    logic long_packet;

    act_nxt          = ACT_NONE;
    pend_nxt         = state_r;
    push_nxt         = '0;
    push_nxt.ctx     = cur.ctx;
    push_nxt.job     = state_r.job;
    push_nxt.beat    = cur.beat;
    push_nxt.rank_m1 = cur.rank_m1;
    push_nxt.ant2    = cur.ant2;
    push_nxt.ant8    = cur.ant8;
    err_nxt          = '0;
    tag_nxt          = cur.tag;
    in_order_nxt     = 1'b0;
    late_nxt         = 1'b0;

    // The waiting start beat has skipped jobs until it is taken
    skip_start_nxt   = skip_start_r && !(tready_r && i_ch_tvalid);

    early            = (cur.beat == '0) ? beat_end && !last_group : cur.early;
    missing          = (cur.beat == '0) ? !beat_end && last_group : cur.missing;
    complete         = i_ch_tlast || (cur.beat == last_beat);
    short_packet     = i_ch_tlast && (cur.beat != last_beat);
    long_packet      = !i_ch_tlast && (cur.beat == last_beat);
    run_beat         = 1'b0;

    if (!decide) begin
      act_nxt = ACT_NONE;
    end else if (state_r.mode == CH_ZERO && discard) begin
      // No zero groups for a job the RX side has finished
      act_nxt        = ACT_STEP;
      pend_nxt.mode  = CH_IDLE;
      pend_nxt.job   = state_r.job + 1'b1;
      pend_nxt.extra = 1'b0;
      pend_nxt.beat  = '0;
    end else if (state_r.mode == CH_ZERO) begin
      // Beats wait here. A run that they began now would end the next job before this one has
      // all its zero groups, and the groups must leave in job order.
      if (out_free) begin
        act_nxt         = ACT_STEP;
        push_nxt.push   = 1'b1;
        push_nxt.zero   = 1'b1;
        push_nxt.err    = 1'b1;
        pend_nxt.remain = remain_next;
        if (last_group) begin
          pend_nxt.mode = CH_IDLE;
          pend_nxt.job  = state_r.job + 1'b1;
        end
      end
    end else if (state_r.mode == CH_RECV && i_ch_tvalid && beat_start) begin
      // Start inside a job: a partial group is completed with zeros
      if (cur.beat != '0 && !cur.extra) begin
        if (out_room) begin
          act_nxt                   = ACT_STEP;
          push_nxt.push             = !discard;
          push_nxt.err              = 1'b1;
          err_nxt[ERR_CH_SHORT]     = 1'b1;
          err_nxt[ERR_CH_END_EARLY] = !last_group;
          pend_nxt.beat             = '0;
          pend_nxt.early            = 1'b0;
          pend_nxt.missing          = 1'b0;
          pend_nxt.remain           = remain_next;
          pend_nxt.mode             = last_group ? CH_IDLE : CH_ZERO;
          pend_nxt.job              = last_group ? state_r.job + 1'b1 : state_r.job;
          pend_nxt.quiet            = 1'b0;
        end
      end else begin
        act_nxt                   = ACT_STEP;
        err_nxt[ERR_CH_END_EARLY] = 1'b1;
        pend_nxt.mode             = CH_ZERO;
        pend_nxt.extra            = 1'b0;
      end
    end else if (state_r.mode == CH_RECV && i_ch_tvalid && cur.extra) begin
      // Extra beats of a long packet, through its TLAST
      act_nxt        = ACT_BEAT;
      pend_nxt.extra = !i_ch_tlast;
    end else if (state_r.mode == CH_IDLE && i_ch_tvalid && !beat_start) begin
      act_nxt = ACT_BEAT;
      if (queue_empty || state_r.quiet) begin
        pend_nxt.quiet = state_r.quiet && !end_mark;
      end else begin
        run_beat              = 1'b1;
        err_nxt[ERR_CH_START] = !state_r.run;
      end
    end else if (state_r.mode == CH_IDLE && i_ch_tvalid && !queue_empty && !tag_hit &&
                 !i_job_alloc) begin
      // Start of no queued job, judged once no job is entering the queue. A late start reports
      // its own tag.
      act_nxt               = ACT_BEAT;
      err_nxt[ERR_CH_START] = 1'b1;
      if (late_start) begin
        late_nxt       = 1'b1;
        tag_nxt        = i_ch_tuser[CH_USER_TAG+:TAG_W];
        pend_nxt.run   = 1'b0;
        pend_nxt.quiet = !end_mark;
      end else begin
        run_beat = 1'b1;
      end
    end else if (state_r.mode == CH_IDLE && i_ch_tvalid && tag_hit && !tag_hit_head) begin
      // Start of a later job: the oldest queued job gets zero groups
      act_nxt               = ACT_STEP;
      err_nxt[ERR_CH_START] = 1'b1;
      pend_nxt              = cur;
      pend_nxt.mode         = CH_ZERO;
      skip_start_nxt        = 1'b1;
    end else if (i_ch_tvalid && (state_r.mode == CH_RECV || tag_hit_head)) begin
      // Beat of the current group, or the first beat of the oldest queued job
      in_order_nxt                = (state_r.mode == CH_IDLE) && !skip_start_r;
      err_nxt[ERR_CH_END_EARLY]   = (cur.beat == '0) && early;
      err_nxt[ERR_CH_END_MISSING] = (cur.beat == '0) && missing;
      if (!complete) begin
        act_nxt          = ACT_BEAT;
        pend_nxt         = cur;
        pend_nxt.mode    = CH_RECV;
        pend_nxt.beat    = cur.beat + 1'b1;
        pend_nxt.early   = early;
        pend_nxt.missing = missing;
      end else if (out_room) begin
        act_nxt               = ACT_BEAT;
        push_nxt.push         = !discard;
        push_nxt.data         = 1'b1;
        push_nxt.err          = missing || short_packet || long_packet;
        err_nxt[ERR_CH_SHORT] = short_packet;
        err_nxt[ERR_CH_LONG]  = long_packet;
        pend_nxt              = cur;
        pend_nxt.beat         = '0;
        pend_nxt.early        = 1'b0;
        pend_nxt.missing      = 1'b0;
        pend_nxt.remain       = remain_next;
        pend_nxt.extra        = 1'b0;
        if (last_group) begin
          pend_nxt.mode  = CH_IDLE;
          pend_nxt.job   = state_r.job + 1'b1;
          pend_nxt.quiet = missing || long_packet;
        end else if (early) begin
          pend_nxt.mode  = CH_ZERO;
          pend_nxt.quiet = long_packet;
        end else begin
          pend_nxt.mode  = CH_RECV;
          pend_nxt.extra = long_packet;
        end
      end else begin
        // Completing beat waits for the output register
        err_nxt = '0;
      end
    end

    // Beat of a run. Only an end mark that completes the length ends the oldest queued job, as
    // a skip does. Any other end mark drops the run, and a run past the length is dropped as a
    // silent drop is, since the two behave alike from there to the end mark or a start.
    if (run_beat) begin
      pend_nxt.quiet = 1'b0;
      if (end_mark && run_last) begin
        pend_nxt      = cur;
        pend_nxt.mode = CH_ZERO;
      end else if (end_mark) begin
        pend_nxt.run = 1'b0;
      end else if (i_ch_tlast && run_last) begin
        pend_nxt.run   = 1'b0;
        pend_nxt.quiet = 1'b1;
      end else begin
        pend_nxt.run = 1'b1;
        if (i_ch_tlast) begin
          pend_nxt.remain = run_next;
        end else if (run_fresh) begin
          pend_nxt.remain = head_desc.re_count;
        end
      end
    end

    if (act_nxt == ACT_BEAT) begin
      pend_nxt.open     = !i_ch_tlast;
      pend_nxt.open_end = first_beat ? beat_end : state_r.open_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r       <= '0;
      state_r.quiet <= i_rst_n && partial;
      pend_r        <= '0;
      act_r         <= ACT_NONE;
      tready_r      <= 1'b0;
      err_pend_r    <= '0;
      tag_pend_r    <= '0;
      in_order_r    <= 1'b0;
      skip_start_r  <= 1'b0;
      late_r        <= 1'b0;
      out_valid_r   <= 1'b0;
      out_job_r     <= '0;

      // A flush keeps the stream's packet framing, so that the silent drop it may leave ends at
      // the end mark of the packet it cut
      if (i_rst_n) begin
        state_r.open     <= state_r.open;
        state_r.open_end <= state_r.open_end;
      end
    end else begin
      act_r        <= act_nxt;
      tready_r     <= (act_nxt == ACT_BEAT);
      pend_r       <= pend_nxt;
      err_pend_r   <= err_nxt;
      tag_pend_r   <= tag_nxt;
      in_order_r   <= in_order_nxt;
      skip_start_r <= skip_start_nxt;
      late_r       <= late_nxt;
      out_valid_r  <= out_valid_nxt;

      if (exec) begin
        state_r <= pend_r;
      end

      if (push_nxt.push) begin
        out_job_r <= push_nxt.job;
      end
    end
  end

  // A group is presented from the decision on, so in the cycle its last beat
  // is taken: the source holds that beat, and a flush clears both.
  always_comb begin
    out_valid_nxt = out_valid_r;
    if (push_nxt.push) begin
      out_valid_nxt = 1'b1;
    end else if (out_valid_r && i_grp_ready) begin
      out_valid_nxt = 1'b0;
    end
  end

  // Errors of an executed step, registered by the aligner with those of the
  // RX side
  assign o_err_set = exec ? err_pend_r : '0;
  assign o_err_tag = tag_pend_r;

  // Channel beats of the group in assembly
  always_ff @(posedge i_clk) begin
    for (int unsigned b = 0; b < CHAN_BEATS; b++) begin
      if (exec && act_r == ACT_BEAT && pend_r.mode == CH_RECV && pend_r.beat == BEAT_W'(b + 1)) begin
        beat_r[b] <= i_ch_tdata;
      end
    end
  end

  // Group from the held beats, the beat on the input and zeros for missing
  // beats. Beat b holds layers 2(b mod 2) and 2(b mod 2)+1 of antennas
  // 4(b/2) to 4(b/2)+3, and beats 2 and 3 exist only at eight antennas.
  always_comb begin
    for (int unsigned b = 0; b < CHAN_BEATS; b++) begin
      chan_beat[b] = '0;
      if (!push_nxt.zero && (b < CHAN_BEATS / 2 || push_nxt.ant8)) begin
        if (push_nxt.data && push_nxt.beat == BEAT_W'(b)) begin
          chan_beat[b] = i_ch_tdata;
        end else if (BEAT_W'(b) < push_nxt.beat) begin
          chan_beat[b] = beat_r[b];
        end
      end
    end

    nvi_raw = '0;
    if (!push_nxt.zero && push_nxt.data &&
        push_nxt.beat == (push_nxt.ant8 ? LAST_BEAT8 : LAST_BEAT4)) begin
      nvi_raw = i_ch_tdata[NVI_W-1:0];
    end

    grp_build       = '0;
    grp_build.nvi_m = nvi_raw[NVI_M_W-1:0];
    grp_build.nvi_e = nvi_raw[NVI_W-1:NVI_M_W];
    grp_build.ctx   = push_nxt.ctx;
    grp_build.err   = push_nxt.err;

    for (int unsigned b = 0; b < CHAN_BEATS; b++) begin
      for (int unsigned c = 0; c < LAYER_PAIR_N; c++) begin
        for (int unsigned a = 0; a < BEAT_ANT_N; a++) begin
          grp_build.h[LAYER_PAIR_N*(b%2)+c][BEAT_ANT_N*(b/2)+a] =
              chan_beat[b][LAYER_BITS*c+ANT_BITS*a+:ANT_BITS];
        end
      end
    end

    // Layers at or above the rank and antennas 2 and 3 of a two-antenna job
    for (int unsigned l = 0; l < LAYER_N; l++) begin
      for (int unsigned a = 0; a < ANT_N; a++) begin
        if (l > 32'(push_nxt.rank_m1) || (push_nxt.ant2 && a >= 2)) begin
          grp_build.h[l][a] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_nxt.push) begin
      out_r <= grp_build;
    end
  end

  // Nothing is taken in a reset cycle, although the ready is still the register
  // value from before it
  assign o_ch_tready     = tready_r && !i_flush && i_rst_n;
  assign o_grp_valid     = out_valid_r;
  assign o_grp_valid_nxt = out_valid_nxt;
  assign o_grp           = out_r;
  assign o_grp_job       = out_job_r;
  assign o_job           = state_r.job;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ch_tready |-> i_ch_tvalid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !o_ch_tready);

  // A presented group holds until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_grp_valid && !i_grp_ready |=> o_grp_valid && $stable(
      o_grp
  ) && $stable(
      o_grp_job
  ));

  // A push always finds the output free
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_nxt.push |-> !out_valid_r);

  // A group built from a beat in transfer is followed by that beat's handshake
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      push_nxt.push && push_nxt.data |=> i_flush || (o_ch_tready && i_ch_tvalid));

  // The job queue never holds more jobs than contexts
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_job_tail - queue_head) <= JOB_W'(CTX_N));

  // A discarded job is the one the RX side has just left, and stays discarded
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      discard |-> rx_age == JOB_W'(1));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      discard |=> discard || state_r.mode == CH_IDLE);

  // No group of a discarded job is sent, and none of its beats waits
  assert property (@(posedge i_clk) disable iff (!i_rst_n) discard |-> !push_nxt.push);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && discard && (i_ch_tvalid || state_r.mode == CH_ZERO) |-> act_nxt != ACT_NONE);

  // Runs and silent drops only while a start is expected, never both
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r.run |-> state_r.mode == CH_IDLE && !state_r.quiet);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r.mode == CH_RECV |-> !state_r.quiet);

  // A run has a queued job and stays within its length
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r.run |-> !queue_empty && state_r.remain != '0 && state_r.remain <= head_desc.re_count);

  // Only the first beat of a run raises an error, and no run or silent drop sends a group
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && i_ch_tvalid && !beat_start && (state_r.run || state_r.quiet) &&
      state_r.mode == CH_IDLE |-> err_nxt == '0 && !push_nxt.push);

  // A run raises CH_START on its first beat alone, ends a job only at an end mark that completes
  // the length, and never outlives the length
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && run_beat |-> err_nxt == (ERR_N'(run_fresh) << ERR_CH_START) && !push_nxt.push);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && run_beat && pend_nxt.mode != CH_IDLE |-> end_mark && run_last);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && run_beat && i_ch_tlast && run_last |-> !pend_nxt.run);

  // A start of no queued job is late exactly when its tag is marked. A late start reports its
  // own tag and is dropped without a run, and any other begins a run.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && state_r.mode == CH_IDLE && i_ch_tvalid && beat_start && !tag_hit &&
      act_nxt == ACT_BEAT |-> late_nxt == late_start && run_beat == !late_start);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && late_nxt |-> !run_beat && !pend_nxt.run && pend_nxt.mode == CH_IDLE &&
      pend_nxt.job == state_r.job && pend_nxt.quiet == !end_mark && err_nxt[ERR_CH_START] &&
      tag_nxt == i_ch_tuser[CH_USER_TAG+:TAG_W]);

  // Jobs are passed one at a time, only from the expected start, and never by a late start
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      passed |-> state_r.mode == CH_IDLE && pend_r.job - state_r.job <= JOB_W'(1));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) passed |-> !late_r);

  // Only a start of the oldest queued job that skipped no job passes it in order, and only that
  // pass clears the marks
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && in_order_nxt |-> state_r.mode == CH_IDLE && i_ch_tvalid && beat_start &&
      tag_hit_head && !skip_start_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && act_nxt == ACT_STEP && state_r.mode == CH_IDLE |-> !in_order_nxt);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mark_clear |-> passed && !late_clear && !i_flush);

  // A skip start is flagged from its decision until its beat is taken, and meanwhile it names a
  // queued job, so the job it starts in the end is marked
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      decide && state_r.mode == CH_IDLE && i_ch_tvalid && beat_start && tag_hit && !tag_hit_head
      |=> skip_start_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      skip_start_r && !(o_ch_tready && i_ch_tvalid) |=> skip_start_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ch_tready && i_ch_tvalid |=> !skip_start_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && skip_start_r && state_r.mode == CH_IDLE |-> i_ch_tvalid && beat_start &&
      tag_hit && !state_r.run);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skip_start_r |-> state_r.mode != CH_RECV && !late_r);

  // Nothing is taken while zero groups are owed
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r.mode == CH_ZERO |-> act_nxt != ACT_BEAT);

  // Reset leaves no run or silent drop. A flush writes no mark and leaves a silent drop exactly
  // when it cut partial input.
  assert property (@(posedge i_clk) !i_rst_n |=> !state_r.run && !state_r.quiet);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> !state_r.run);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !passed && !late_clear);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && partial |=> state_r.quiet);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && !partial |=> !state_r.quiet);
`endif

endmodule
