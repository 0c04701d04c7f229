// Proof harness of the output packer
// The assumptions describe the LLR unit and the controller around lcw_pack, with at most CREDITS
// groups held. The assertions follow every group by its position in the input order, so one free
// index (i_watch) stands for all of them: the group at that position must leave with its own tag,
// RE index, flags and TKEEP, after the groups before it and before those after it, never before
// its first beat is due, and without a gap once it is due and next. Every check is a clocked
// property of one expression, so the proof tool and the simulators read the same text.
module lcw_pack_formal
  import lcw_pkg::*;
#(
    parameter int unsigned CREDITS    = 4,
    parameter bit          CHECK_DATA = 1'b1,
    parameter int unsigned IDX_W      = 4,
    parameter int unsigned QUIET      = 8,
    parameter int unsigned CLOSE_WAIT = 8,
    parameter int unsigned FLUSH_LEN  = FLUSH_CYCLES
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_flush,
    input lcw_desc_t [CTX_N-1:0] i_ctx,
    input lcw_slot_t             i_tap,
    input lcw_llrs_t             i_llrs,
    input logic                  i_llr_tready,
    input logic      [IDX_W-1:0] i_watch
);

  localparam int unsigned KEEP_N = LLR_KEEP_W;
  localparam int unsigned N_W = $clog2(LLR_N + 1);
  localparam int unsigned BEATS_W = $clog2(LLR_BEAT_N + 1);
  localparam int unsigned WAIT_W = 5;
  localparam int unsigned FLUSH_W = $clog2(FLUSH_LEN + 1);

  logic                  llr_tvalid;
  logic [LLR_DATA_W-1:0] llr_tdata;
  logic [LLR_KEEP_W-1:0] llr_tkeep;
  logic [LLR_USER_W-1:0] llr_tuser;
  logic                  llr_tlast;
  logic                  credit_return;
  logic [  CREDIT_W-1:0] buf_free;
  logic                  grp_written;
  logic [     CTX_W-1:0] grp_written_ctx;
  logic                  grp_written_last;
  logic                  llr_stall;

  lcw_pack u_pack (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_ctx             (i_ctx),
      .i_tap             (i_tap),
      .i_llrs            (i_llrs),
      .o_llr_tvalid      (llr_tvalid),
      .i_llr_tready      (i_llr_tready),
      .o_llr_tdata       (llr_tdata),
      .o_llr_tkeep       (llr_tkeep),
      .o_llr_tuser       (llr_tuser),
      .o_llr_tlast       (llr_tlast),
      .o_llr_stall       (llr_stall),
      .o_credit_return   (credit_return),
      .o_buf_free        (buf_free),
      .o_grp_written     (grp_written),
      .o_grp_written_ctx (grp_written_ctx),
      .o_grp_written_last(grp_written_last)
  );

  // Descriptors that pass the commit checks, as far as the packer reads them
  function automatic logic descriptor_ok(lcw_desc_t desc);
    for (int layer = 0; layer < LAYER_N; layer++) begin
      if (desc.mods[layer] > MOD_QAM1024) begin
        return 1'b0;
      end
    end
    case (desc.mode)
      MODE_SU:   return 1'b1;
      MODE_MU:   return desc.rank_m1 != '0 && desc.wanted <= desc.rank_m1;
      MODE_SFBC: return desc.rank_m1 == 2'd1;
      default:   return 1'b0;
    endcase
  endfunction

  // LLRs per RE of a job, from its descriptor
  function automatic logic [N_W-1:0] group_llrs(lcw_desc_t desc);
    logic [N_W-1:0] count;
    count = '0;
    case (desc.mode)
      MODE_MU:   count = N_W'(mod_bits(desc.mods[desc.wanted]));
      MODE_SFBC: count = N_W'(mod_bits(desc.mods[0]));
      default: begin
        for (int layer = 0; layer < LAYER_N; layer++) begin
          if (layer <= int'(desc.rank_m1)) begin
            count = count + N_W'(mod_bits(desc.mods[layer]));
          end
        end
      end
    endcase
    return count;
  endfunction

  function automatic logic [BEATS_W-1:0] group_beats(logic [N_W-1:0] count);
    logic [BEATS_W-1:0] beats;
    beats = BEATS_W'(1);
    for (int beat = 1; beat < LLR_BEAT_N; beat++) begin
      if (int'(count) > beat * KEEP_N) begin
        beats = BEATS_W'(beat + 1);
      end
    end
    return beats;
  endfunction

  function automatic logic [LLR_KEEP_W-1:0] keep_mask(logic [N_W-1:0] bytes);
    logic [LLR_KEEP_W-1:0] mask;
    for (int lane = 0; lane < KEEP_N; lane++) begin
      mask[lane] = int'(bytes) > lane;
    end
    return mask;
  endfunction

  // Output beat fields
  logic [TAG_W-1:0] out_tag;
  logic [ RE_W-1:0] out_re;
  logic             out_eog;
  logic             out_err;
  logic             out_closing;

  assign out_tag     = llr_tuser[LLR_USER_TAG+:TAG_W];
  assign out_re      = llr_tuser[LLR_USER_RE+:RE_W];
  assign out_eog     = llr_tuser[LLR_USER_EOG];
  assign out_err     = llr_tuser[LLR_USER_ERR];
  assign out_closing = llr_tuser[LLR_USER_FLUSH];

  // The proof starts in reset, and every reset lasts two cycles or more. These two registers need
  // their start values, as they say where the proof begins.
  /* verilator lint_off PROCASSINIT */
  logic       started_r = 1'b0;
  logic [1:0] rst_n_hist_r = 2'b11;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    rst_n_hist_r <= {rst_n_hist_r[0], i_rst_n};
  end

  logic after_reset;
  assign after_reset = i_rst_n && !rst_n_hist_r[0];

  // Slot grid of the LLR unit, phase taken from the first group after reset
  logic [1:0] grid_r;
  logic [1:0] phase_r;
  logic       phase_known_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grid_r <= '0;
      phase_r <= '0;
      phase_known_r <= 1'b0;
    end else begin
      grid_r <= (grid_r == 2'(PHASE_N - 1)) ? '0 : grid_r + 1'b1;
      if (i_tap.valid && !phase_known_r) begin
        phase_r <= grid_r;
        phase_known_r <= 1'b1;
      end
    end
  end

  // Handshakes and flush edges
  logic tap_take;
  logic beat_take;
  logic stall_r;
  logic flush_r;
  logic flush_start;
  logic new_beat;

  assign tap_take    = i_rst_n && i_tap.valid;
  assign beat_take   = i_rst_n && llr_tvalid && i_llr_tready;
  assign flush_start = i_rst_n && i_flush && !flush_r;
  assign new_beat    = llr_tvalid && !stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_r <= 1'b0;
      flush_r <= 1'b0;
    end else begin
      stall_r <= llr_tvalid && !i_llr_tready;
      flush_r <= i_flush;
    end
  end

  // Flush windows of FLUSH_LEN cycles, at least one cycle apart
  logic [FLUSH_W-1:0] flush_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_left_r <= '0;
    end else if (flush_start) begin
      flush_left_r <= FLUSH_W'(FLUSH_LEN - 1);
    end else if (flush_left_r != '0) begin
      flush_left_r <= flush_left_r - 1'b1;
    end
  end

  // Contexts held by the packer's jobs. The controller keeps a context unchanged from its job's
  // first group to the write of its last group, and a job's groups arrive together.
  typedef struct packed {
    lcw_mode_e mode;
    logic [1:0] rank_m1;
    logic [1:0] wanted;
    lcw_mod_e [LAYER_N-1:0] mods;
    logic [TAG_W-1:0] tag;
  } ctx_view_t;

  ctx_view_t [CTX_N-1:0] ctx_view;
  ctx_view_t [CTX_N-1:0] ctx_view_r;
  logic      [CTX_N-1:0] owned_r;
  logic      [CTX_N-1:0] closed_r;
  logic                  in_open_r;
  logic      [CTX_W-1:0] in_ctx_r;
  logic                  retire;

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      ctx_view[c] = '{
          mode: i_ctx[c].mode,
          rank_m1: i_ctx[c].rank_m1,
          wanted: i_ctx[c].wanted,
          mods: i_ctx[c].mods,
          tag: i_ctx[c].tag
      };
    end
  end

  assign retire = i_rst_n && !i_flush && grp_written && grp_written_last;

  always_ff @(posedge i_clk) begin
    ctx_view_r <= ctx_view;
    if (!i_rst_n || i_flush) begin
      owned_r   <= '0;
      closed_r  <= '0;
      in_open_r <= 1'b0;
      in_ctx_r  <= '0;
    end else begin
      for (int c = 0; c < CTX_N; c++) begin
        if (retire && grp_written_ctx == CTX_W'(c)) begin
          owned_r[c]  <= 1'b0;
          closed_r[c] <= 1'b0;
        end
      end
      if (tap_take) begin
        owned_r[i_tap.ctx] <= 1'b1;
        closed_r[i_tap.ctx] <= i_tap.job_last;
        in_open_r <= !i_tap.job_last;
        in_ctx_r <= i_tap.ctx;
      end
    end
  end

  // Credits held, as the controller counts them. The free count leaves out a credit returned in
  // the same cycle.
  logic [CREDIT_W-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else if (i_flush) begin
      held_r <= CREDIT_W'(OUTBUF_N) - buf_free - CREDIT_W'(credit_return);
    end else begin
      held_r <= held_r + CREDIT_W'(tap_take) - CREDIT_W'(credit_return);
    end
  end

  // Group positions: taken in, written to the buffer, and sent. A flush drops every group not
  // yet on the bus, and the beat it finds on the bus leaves outside the count.
  logic [  IDX_W-1:0] in_idx_r;
  logic [  IDX_W-1:0] written_idx_r;
  logic [  IDX_W-1:0] out_idx_r;
  logic [  IDX_W-1:0] out_idx_next;
  logic               cut_r;
  logic               group_beat;
  logic [BEATS_W-1:0] out_beat_r;

  assign group_beat   = llr_tvalid && !out_closing && !cut_r;
  assign out_idx_next = out_idx_r + IDX_W'(beat_take && group_beat && out_eog);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_idx_r      <= '0;
      written_idx_r <= '0;
      out_idx_r     <= '0;
      cut_r         <= 1'b0;
      out_beat_r    <= '0;
    end else begin
      out_idx_r <= out_idx_next;
      if (flush_start) begin
        in_idx_r      <= out_idx_next;
        written_idx_r <= out_idx_next;
        cut_r         <= llr_tvalid && !i_llr_tready && !out_closing;
      end else if (i_flush) begin
        written_idx_r <= in_idx_r;
        if (beat_take) begin
          cut_r <= 1'b0;
        end
      end else begin
        in_idx_r      <= in_idx_r + IDX_W'(tap_take);
        written_idx_r <= written_idx_r + IDX_W'(grp_written);
        if (beat_take) begin
          cut_r <= 1'b0;
        end
      end
      if (flush_start || (beat_take && (out_eog || out_closing || cut_r))) begin
        out_beat_r <= '0;
      end else if (beat_take) begin
        out_beat_r <= out_beat_r + 1'b1;
      end
    end
  end

  // The watched group
  logic                  watch_in_r;
  logic [     TAG_W-1:0] watch_tag_r;
  logic [      RE_W-1:0] watch_re_r;
  logic                  watch_err_r;
  logic                  watch_last_r;
  logic [     CTX_W-1:0] watch_ctx_r;
  logic [       N_W-1:0] watch_llrs_r;
  logic [    WAIT_W-1:0] watch_age_r;
  logic [     IDX_W-1:0] watch_idx_r;
  logic                  watched;
  logic                  watch_capture;
  logic                  watch_next;
  logic [   BEATS_W-1:0] watch_beats;
  logic [    WAIT_W-1:0] watch_due;
  logic [LLR_KEEP_W-1:0] watch_keep;

  assign watch_capture = tap_take && !i_flush && in_idx_r == i_watch;
  assign watch_next = watch_in_r && out_idx_r == i_watch;
  assign watched = group_beat && watch_next;
  assign watch_beats = group_beats(watch_llrs_r);
  assign watch_due = WAIT_W'(LAT_PACK + 1) - WAIT_W'(watch_beats);
  assign watch_keep = keep_mask(watch_llrs_r - N_W'(KEEP_N) * N_W'(out_beat_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush_start) begin
      watch_in_r  <= 1'b0;
      watch_age_r <= '0;
    end else if (watch_capture) begin
      watch_in_r  <= 1'b1;
      watch_age_r <= WAIT_W'(1);
    end else begin
      if (beat_take && watched && out_eog) begin
        watch_in_r <= 1'b0;
      end
      if (watch_age_r != '1) begin
        watch_age_r <= watch_age_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    watch_idx_r <= i_watch;
    if (watch_capture) begin
      watch_tag_r  <= i_ctx[i_tap.ctx].tag;
      watch_re_r   <= i_tap.re_index;
      watch_err_r  <= i_tap.err;
      watch_last_r <= i_tap.job_last;
      watch_ctx_r  <= i_tap.ctx;
      watch_llrs_r <= group_llrs(i_ctx[i_tap.ctx]);
    end
  end

  // Packets at the output, and the closing beat a flush owes an open one
  logic             open_r;
  logic [TAG_W-1:0] open_tag_r;
  logic             close_due_r;
  logic             smooth_r;
  logic             flush_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= 1'b0;
      open_tag_r   <= '0;
      close_due_r  <= 1'b0;
      smooth_r     <= 1'b1;
      flush_seen_r <= 1'b0;
    end else begin
      if (flush_start) begin
        flush_seen_r <= 1'b1;
      end
      if (beat_take) begin
        open_r <= !llr_tlast;
        if (!open_r) begin
          open_tag_r <= out_tag;
        end
      end
      if (!i_flush && flush_r) begin
        close_due_r <= 1'b1;
      end else if ((beat_take && out_closing) || (!open_r && !cut_r)) begin
        close_due_r <= 1'b0;
      end
      if (i_flush || (llr_tvalid && !i_llr_tready)) begin
        smooth_r <= 1'b0;
      end
    end
  end

  // A closing beat is owed once the flush has ended and the beat it found has left. In the first
  // cycle of a flush the packer cannot know of it yet, so that cycle counts as outside.
  logic flush_later;
  logic close_owed;
  assign flush_later = i_flush && !flush_start;
  assign close_owed  = close_due_r && open_r && !cut_r && !flush_later;

  logic [WAIT_W-1:0] close_wait_r;
  logic [WAIT_W-1:0] quiet_r;

  // Cycles since the last flush, its held beat and its closing beat are all gone. The closing
  // beat holds the buffer's reads back, so the first groups after it may wait two cycles more.
  localparam int unsigned SETTLE = 3;
  logic [1:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || close_due_r || cut_r) begin
      settle_r <= '0;
    end else if (settle_r != 2'(SETTLE)) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !close_owed || llr_tvalid) begin
      close_wait_r <= '0;
    end else if (close_wait_r != '1) begin
      close_wait_r <= close_wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || tap_take || llr_tvalid) begin
      quiet_r <= '0;
    end else if (quiet_r != '1) begin
      quiet_r <= quiet_r + 1'b1;
    end
  end

  // Presented beat, for the hold check
  logic [LLR_DATA_W-1:0] tdata_r;
  logic [LLR_KEEP_W-1:0] tkeep_r;
  logic [LLR_USER_W-1:0] tuser_r;
  logic                  tlast_r;

  always_ff @(posedge i_clk) begin
    tdata_r <= llr_tdata;
    tkeep_r <= llr_tkeep;
    tuser_r <= llr_tuser;
    tlast_r <= llr_tlast;
  end

  // Environment
  m_start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  m_reset_length :
  assume property (@(posedge i_clk) !(i_rst_n && !rst_n_hist_r[0] && rst_n_hist_r[1]));

  m_flush_after_reset :
  assume property (@(posedge i_clk) !i_flush || (i_rst_n && !after_reset));

  m_flush_length :
  assume property (@(posedge i_clk) !i_rst_n || i_flush == (flush_left_r != '0 || flush_start));

  m_tap_grid :
  assume property (@(posedge i_clk) !i_tap.valid || !phase_known_r || grid_r == phase_r);

  m_tap_quiet :
  assume property (@(posedge i_clk) !i_tap.valid || (i_rst_n && !after_reset && !i_flush));

  m_tap_credit :
  assume property (@(posedge i_clk) !tap_take || held_r < CREDIT_W'(CREDITS));

  m_tap_job_together :
  assume property (@(posedge i_clk) !tap_take || !in_open_r || i_tap.ctx == in_ctx_r);

  m_tap_context :
  assume property (@(posedge i_clk) !i_tap.valid || 32'(i_tap.ctx) < CTX_N);

  m_tap_context_free :
  assume property (@(posedge i_clk) !tap_take || !closed_r[i_tap.ctx]);

  for (genvar c = 0; c < CTX_N; c++) begin : g_context_held
    m_context_held :
    assume property (@(posedge i_clk)
      !i_rst_n || i_flush || !owned_r[c] || ctx_view[c] == ctx_view_r[c]);
  end

  m_tap_fill_flagged :
  assume property (@(posedge i_clk) !i_tap.valid || !i_tap.fill || i_tap.err);

  m_context_valid :
  assume property (@(posedge i_clk) !tap_take || descriptor_ok(i_ctx[i_tap.ctx]));

  m_watch_held :
  assume property (@(posedge i_clk) !i_rst_n || !watch_in_r || i_watch == watch_idx_r);

  // Order: each group once, in order, as it came in
  a_no_beat_in_reset :
  assert property (@(posedge i_clk) (i_rst_n && !after_reset) || !llr_tvalid);

  a_group_exists :
  assert property (@(posedge i_clk) !i_rst_n || !group_beat || out_idx_r != in_idx_r);

  a_group_written_first :
  assert property (@(posedge i_clk) !i_rst_n || !group_beat || out_idx_r != written_idx_r);

  a_write_exists :
  assert property (@(posedge i_clk) !i_rst_n || i_flush || !grp_written || written_idx_r != in_idx_r);

  a_in_flight :
  assert property (@(posedge i_clk) !i_rst_n || IDX_W'(in_idx_r - out_idx_r) <= IDX_W'(CREDITS));

  a_written_fields :
  assert property (@(posedge i_clk) !i_rst_n || i_flush || !grp_written || !watch_in_r ||
    written_idx_r != i_watch || (grp_written_ctx == watch_ctx_r && grp_written_last == watch_last_r));

  a_group_tag :
  assert property (@(posedge i_clk) !watched || (out_tag == watch_tag_r && out_re == watch_re_r));

  a_group_flags :
  assert property (@(posedge i_clk) !watched || (out_err == watch_err_r && llr_tlast == (out_eog && watch_last_r)));

  a_group_keep :
  assert property (@(posedge i_clk) !watched || llr_tkeep == watch_keep);

  a_group_beats :
  assert property (@(posedge i_clk) !watched || out_eog == (out_beat_r + 1'b1 == watch_beats));

  // With no backpressure and no flush since reset, a group of r beats has beat b on the bus
  // LAT_PACK - r + 1 + b cycles after it came in, so its last beat at LAT_PACK
  a_group_latency :
  assert property (@(posedge i_clk) !i_rst_n || !smooth_r || !watch_in_r ||
    watch_age_r != WAIT_W'(LAT_PACK) || (watched && out_eog));

  a_group_beat_time :
  assert property (@(posedge i_clk) !i_rst_n || !smooth_r || !watch_in_r ||
    watch_age_r < watch_due || watch_age_r > WAIT_W'(LAT_PACK) ||
    (watched && WAIT_W'(out_beat_r) == watch_age_r - watch_due));

  // A group never starts before its first beat is due. Once it is due and next in order, it is
  // on the bus however late it is, so a backlog drains without gaps, unless a flush has not yet
  // settled.
  a_group_not_early :
  assert property (@(posedge i_clk) !watched || out_beat_r != '0 || watch_age_r >= watch_due);

  a_group_no_gap :
  assert property (@(posedge i_clk) !i_rst_n || !watch_next || watch_age_r < watch_due ||
    settle_r != 2'(SETTLE) || watched);

  // Stall report: a presented beat not taken, a cycle later
  a_stall_report :
  assert property (@(posedge i_clk) !i_rst_n || llr_stall == stall_r);

  // Packets: one job's tag throughout, TLAST closes, and a flush closes an open packet once
  a_packet_tag :
  assert property (@(posedge i_clk) !i_rst_n || !llr_tvalid || !open_r || out_tag == open_tag_r);

  a_flush_no_beat :
  assert property (@(posedge i_clk) !i_rst_n || !new_beat || !flush_later);

  a_closing_owed :
  assert property (@(posedge i_clk) !i_rst_n || !new_beat || out_closing == close_owed);

  a_closing_fields :
  assert property (@(posedge i_clk) !i_rst_n || !llr_tvalid || !out_closing ||
    (llr_tlast && llr_tkeep == '0 && out_re == '0 && !out_eog && !out_err));

  a_closing_data :
  assert property (@(posedge i_clk) !CHECK_DATA || !i_rst_n || !llr_tvalid || !out_closing || llr_tdata == '0);

  a_closing_wait :
  assert property (@(posedge i_clk) !i_rst_n || close_wait_r <= WAIT_W'(CLOSE_WAIT));

  // A presented beat holds until taken, through a flush too
  a_beat_held :
  assert property (@(posedge i_clk) !i_rst_n || !stall_r ||
    (llr_tvalid && llr_tkeep == tkeep_r && llr_tuser == tuser_r && llr_tlast == tlast_r));

  a_beat_data_held :
  assert property (@(posedge i_clk) !CHECK_DATA || !i_rst_n || !stall_r || llr_tdata == tdata_r);

  // Credits: none returned that was not held, and all back once the packer has gone quiet
  a_credit_held :
  assert property (@(posedge i_clk) !i_rst_n || i_flush || !credit_return || held_r != '0);

  a_buffer_free_range :
  assert property (@(posedge i_clk) !i_rst_n || buf_free <= CREDIT_W'(OUTBUF_N));

  a_credits_back :
  assert property (@(posedge i_clk) !i_rst_n || quiet_r < WAIT_W'(QUIET) ||
    (held_r == '0 && buf_free == CREDIT_W'(OUTBUF_N) && !credit_return));

  // Reachability
  c_group_after_flush :
  cover property (@(posedge i_clk) watched && out_eog && beat_take && flush_seen_r);

  c_quiet_after_flush :
  cover property (@(posedge i_clk) i_rst_n && flush_seen_r && quiet_r == WAIT_W'(QUIET));

  c_closing_beat :
  cover property (@(posedge i_clk) i_rst_n && beat_take && out_closing);

  c_two_beat_group :
  cover property (@(posedge i_clk) watched && out_beat_r == BEATS_W'(1) && out_eog && beat_take);

  c_three_beat_group :
  cover property (@(posedge i_clk) watched && out_beat_r == BEATS_W'(2) && beat_take);

  c_late_group_no_gap :
  cover property (@(posedge i_clk)
    watched && out_beat_r == '0 && watch_age_r > watch_due && !stall_r && settle_r == 2'(SETTLE));

  c_cut_group :
  cover property (@(posedge i_clk) i_rst_n && cut_r && beat_take);

  c_credits_used_up :
  cover property (@(posedge i_clk) i_rst_n && held_r == CREDIT_W'(CREDITS) && stall_r);

endmodule
