// Proof harness of the pipeline controller at reduced size
// The assumptions describe the aligner, the register unit and the packer around lcw_ctrl. The
// assertions compare the controller's ports with small reference models kept here. Every check is
// a clocked property of one expression, so the proof tool and the simulators read the same text.
module lcw_ctrl_formal
  import lcw_pkg::*;
#(
    parameter int unsigned TAP_ROT   = 3,
    parameter int unsigned TAP_TOP   = 5,
    parameter int unsigned TAP_LOW1  = 10,
    parameter int unsigned TAP_LOW2  = 12,
    parameter int unsigned TAP_LOW3  = 14,
    parameter int unsigned TAP_CHYP  = 21,
    parameter int unsigned TAP_LLR   = 23,
    parameter int unsigned FLUSH_LEN = 4,
    parameter int unsigned CREDITS   = 3,
    parameter int unsigned CONTEXTS  = 3
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_desc_valid,
    input lcw_desc_t                i_desc,
    input logic                     i_flush_req,
    input lcw_slot_t                i_adm,
    input logic                     i_credit_return,
    input logic      [CREDIT_W-1:0] i_buf_free,
    input logic                     i_llr_stall,
    input logic                     i_grp_written,
    input logic      [   CTX_W-1:0] i_grp_written_ctx,
    input logic                     i_grp_written_last
);

  localparam int unsigned TAP_N = 7;
  localparam int unsigned SLOT_CYCLES = PHASE_N;
  localparam int unsigned REF_N = TAP_LLR - 1;
  localparam int unsigned FLUSH_W = $clog2(FLUSH_LEN + 1);
  localparam logic [1:0] ADM_PHASE = 2'd1;
  localparam int unsigned LAG_W = 4;
  localparam int unsigned LAG_SLOT_LIMIT = SLOT_CYCLES;
  localparam int unsigned LAG_LIMIT = 2 * SLOT_CYCLES - 1;
  localparam int unsigned BEATS_W = 2;

  function automatic int unsigned tap_ofs(int unsigned tap);
    case (tap)
      0: tap_ofs = TAP_ROT;
      1: tap_ofs = TAP_TOP;
      2: tap_ofs = TAP_LOW1;
      3: tap_ofs = TAP_LOW2;
      4: tap_ofs = TAP_LOW3;
      5: tap_ofs = TAP_CHYP;
      default: tap_ofs = TAP_LLR;
    endcase
  endfunction

  // Beats of a job's LLR groups, from the LLR counts per mode. Both functions read a few fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BEATS_W-1:0] desc_beats(lcw_desc_t desc);
    int unsigned llrs;
    llrs = 0;
    if (desc.mode == MODE_SU) begin
      for (int unsigned layer = 0; layer < LAYER_N; layer++) begin
        if (layer <= 32'(desc.rank_m1)) begin
          llrs += 2 * (32'(desc.mods[layer]) + 1);
        end
      end
    end else if (desc.mode == MODE_MU) begin
      llrs = 2 * (32'(desc.mods[desc.wanted]) + 1);
    end else begin
      llrs = 2 * (32'(desc.mods[0]) + 1);
    end
    if (llrs > 2 * LLR_KEEP_W) begin
      desc_beats = 2'd3;
    end else if (llrs > LLR_KEEP_W) begin
      desc_beats = 2'd2;
    end else begin
      desc_beats = 2'd1;
    end
  endfunction

  // Modulation codes the register unit lets through
  function automatic logic desc_codes_ok(lcw_desc_t desc);
    desc_codes_ok = 1'b1;
    for (int layer = 0; layer < LAYER_N; layer++) begin
      if (desc.mods[layer] > MOD_QAM1024) begin
        desc_codes_ok = 1'b0;
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic                       flush_model;
  logic                       desc_ready;
  logic                       desc_take;
  lcw_desc_t [     CTX_N-1:0] ctx;
  logic      [     CTX_N-1:0] ctx_active;
  logic                       alloc_valid;
  logic      [     CTX_W-1:0] alloc_ctx;
  logic      [ CTX_CNT_W-1:0] ctx_used;
  logic                       busy;
  logic      [LLR_BEAT_N-1:0] credit_ok;
  lcw_slot_t                  tap_rot;
  lcw_slot_t                  tap_top;
  lcw_slot_t [           2:0] tap_low;
  lcw_slot_t                  tap_chyp;
  lcw_slot_t                  tap_llr;
  logic                       job_done;
  logic      [     TAG_W-1:0] job_done_tag;

  lcw_ctrl #(
      .TAP_ROT  (TAP_ROT),
      .TAP_TOP  (TAP_TOP),
      .TAP_LOW1 (TAP_LOW1),
      .TAP_LOW2 (TAP_LOW2),
      .TAP_LOW3 (TAP_LOW3),
      .TAP_CHYP (TAP_CHYP),
      .TAP_LLR  (TAP_LLR),
      .FLUSH_LEN(FLUSH_LEN),
      .CREDITS  (CREDITS),
      .CONTEXTS (CONTEXTS)
  ) u_ctrl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_desc_valid      (i_desc_valid),
      .i_desc            (i_desc),
      .o_desc_ready      (desc_ready),
      .i_flush           (flush_model),
      .o_ctx             (ctx),
      .o_ctx_active      (ctx_active),
      .o_alloc_valid     (alloc_valid),
      .o_alloc_ctx       (alloc_ctx),
      .o_ctx_used        (ctx_used),
      .o_busy            (busy),
      .i_adm             (i_adm),
      .o_credit_ok       (credit_ok),
      .i_credit_return   (i_credit_return),
      .i_buf_free        (i_buf_free),
      .i_llr_stall       (i_llr_stall),
      .o_tap_rot         (tap_rot),
      .o_tap_top         (tap_top),
      .o_tap_low         (tap_low),
      .o_tap_chyp        (tap_chyp),
      .o_tap_llr         (tap_llr),
      .i_grp_written     (i_grp_written),
      .i_grp_written_ctx (i_grp_written_ctx),
      .i_grp_written_last(i_grp_written_last),
      .o_job_done        (job_done),
      .o_job_done_tag    (job_done_tag)
  );

  // The proof starts in reset, and every reset lasts two cycles or more. The controller's
  // spacing check looks two cycles back, which a one-cycle reset would not cover. These two
  // registers need their start values, as they say where the proof begins.
  /* verilator lint_off PROCASSINIT */
  logic       started_r = 1'b0;
  logic [1:0] rst_n_hist_r = 2'b11;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    rst_n_hist_r <= {rst_n_hist_r[0], i_rst_n};
  end

  // Slot grid from reset, as the aligner runs it: it decides in phase 2 from the credit-ok line,
  // takes the RE in phase 0, and its admission record arrives in phase 1
  logic [1:0] grid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grid_r <= '0;
    end else begin
      grid_r <= (grid_r == 2'(SLOT_CYCLES - 1)) ? '0 : grid_r + 1'b1;
    end
  end

  // Flush window, as the register unit drives it
  logic [FLUSH_W-1:0] flush_left_r;
  logic               flush_was_r;

  logic               flush_seen_r;

  assign flush_model = i_flush_req || flush_left_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_left_r <= '0;
      flush_was_r  <= 1'b0;
      flush_seen_r <= 1'b0;
    end else begin
      if (i_flush_req) begin
        flush_left_r <= FLUSH_W'(FLUSH_LEN - 1);
      end else if (flush_left_r != '0) begin
        flush_left_r <= flush_left_r - 1'b1;
      end
      flush_was_r <= flush_model;
      if (flush_model) begin
        flush_seen_r <= 1'b1;
      end
    end
  end

  // Admitted records, one entry per cycle
  logic                  adm_take;
  lcw_slot_t [REF_N-1:0] ref_line_r;
  lcw_slot_t [TAP_N-1:0] tap_seen;
  lcw_slot_t [TAP_N-1:0] tap_expect;

  assign adm_take = i_adm.valid && !flush_model;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush_model) begin
      ref_line_r <= '0;
    end else begin
      ref_line_r <= {ref_line_r[REF_N-2:0], adm_take ? i_adm : lcw_slot_t'('0)};
    end
  end

  assign tap_seen = {tap_llr, tap_chyp, tap_low[2], tap_low[1], tap_low[0], tap_top, tap_rot};

  always_comb begin
    for (int tap = 0; tap < TAP_N; tap++) begin
      tap_expect[tap] = ref_line_r[tap_ofs(tap)-2];
    end
  end

  // Contexts, as announced by allocations and ended by retirements. Tags are decoded over the
  // allocated contexts, so a tag past them owns nothing.
  logic                              retire;
  logic [ CONTEXTS-1:0]              alloc_onehot;
  logic [ CONTEXTS-1:0]              retire_onehot;
  logic [ CONTEXTS-1:0]              adm_onehot;
  logic [ CONTEXTS-1:0]              owned_r;
  logic [ CONTEXTS-1:0]              owned_now;
  logic [ CONTEXTS-1:0]              owned_before_r;
  logic [CTX_CNT_W-1:0]              owned_count;
  logic [    TAG_W-1:0]              desc_tag_r;
  logic [    TAG_W-1:0]              tag_r          [CONTEXTS];
  logic [    TAG_W-1:0]              alloc_tag;
  logic [  BEATS_W-1:0]              desc_beats_r;
  logic [ CONTEXTS-1:0][BEATS_W-1:0] beats_r;
  logic [  BEATS_W-1:0]              adm_ctx_beats;
  logic [  BEATS_W-1:0]              adm_beats;
  logic [    TAG_W-1:0]              retire_ctx_tag;
  logic                              retire_r;
  logic [    TAG_W-1:0]              retire_tag_r;

  assign desc_take = i_desc_valid && desc_ready && !flush_model;
  assign retire = i_grp_written && i_grp_written_last && !flush_model;

  always_comb begin
    alloc_tag = '0;
    adm_ctx_beats = '0;
    retire_ctx_tag = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      alloc_onehot[c]  = alloc_valid && 32'(alloc_ctx) == c;
      retire_onehot[c] = retire && 32'(i_grp_written_ctx) == c;
      adm_onehot[c]    = 32'(i_adm.ctx) == c;
      if (32'(alloc_ctx) == c) begin
        alloc_tag = ctx[c].tag;
      end
      if (adm_onehot[c]) begin
        adm_ctx_beats = beats_r[c];
      end
      if (32'(i_grp_written_ctx) == c) begin
        retire_ctx_tag = tag_r[c];
      end
    end
  end

  assign owned_now = owned_r | alloc_onehot;

  always_comb begin
    owned_count = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      owned_count = owned_count + CTX_CNT_W'(owned_now[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush_model) begin
      owned_r <= '0;
    end else begin
      owned_r <= owned_now & ~retire_onehot;
    end
  end

  // Contexts held when the descriptor was taken, before that cycle's retirement
  always_ff @(posedge i_clk) begin
    owned_before_r <= owned_now;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_r <= 1'b0;
    end else begin
      retire_r <= retire;
    end
  end

  // Beats of each context's job, from the descriptor taken for it
  assign adm_beats = (alloc_valid && alloc_ctx == i_adm.ctx) ? desc_beats_r : adm_ctx_beats;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_beats_r <= '0;
      beats_r <= '0;
    end else begin
      if (desc_take) begin
        desc_beats_r <= desc_beats(i_desc);
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        if (alloc_onehot[c]) begin
          beats_r[c] <= desc_beats_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (desc_take) begin
      desc_tag_r <= i_desc.tag;
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      if (alloc_onehot[c]) begin
        tag_r[c] <= desc_tag_r;
      end
    end
    if (retire) begin
      retire_tag_r <= (alloc_valid && alloc_ctx == i_grp_written_ctx) ? desc_tag_r : retire_ctx_tag;
    end
  end

  // Credits held by admitted groups, reloaded from the packer at a flush. The packer's free count
  // leaves out a credit returned in the same cycle.
  logic [CREDIT_W-1:0] held_r;
  logic [  CREDIT_W:0] free_now;

  assign free_now = (CREDIT_W + 1)'(i_buf_free) + (CREDIT_W + 1)'(i_credit_return);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else if (flush_model) begin
      held_r <= CREDIT_W'(CREDITS - free_now);
    end else begin
      held_r <= held_r + CREDIT_W'(adm_take) - CREDIT_W'(i_credit_return);
    end
  end

  // Decision history: credit-ok, the flush line and the lag count one and two cycles back
  logic [LLR_BEAT_N-1:0] credit_ok_r1;
  logic [LLR_BEAT_N-1:0] credit_ok_r2;
  logic                  flush_r1;
  logic                  flush_r2;
  logic [     LAG_W-1:0] lag_r1;
  logic [     LAG_W-1:0] lag_r2;
  logic                  admit_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_ok_r1 <= '0;
      credit_ok_r2 <= '0;
      flush_r1 <= 1'b0;
      flush_r2 <= 1'b0;
    end else begin
      credit_ok_r1 <= credit_ok;
      credit_ok_r2 <= credit_ok_r1;
      flush_r1 <= flush_model;
      flush_r2 <= flush_r1;
    end
  end

  // The aligner admits an RE of r beats on bit r - 1, decided two cycles before its record
  assign admit_ok = adm_beats != '0 && credit_ok_r2[adm_beats-1] && !flush_r1 && !flush_r2;

  // Lag count: a stalled beat cycle adds one, a slot takes off three less the beats of the RE
  // it admits, down to zero, and reset and every flush cycle clear it
  logic [LAG_W-1:0] lag_r;
  logic [LAG_W-1:0] lag_up;
  logic [LAG_W-1:0] slot_free;

  assign lag_up = lag_r + LAG_W'(i_llr_stall);
  assign slot_free = LAG_W'(SLOT_CYCLES) - (i_adm.valid ? LAG_W'(adm_beats) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush_model) begin
      lag_r <= '0;
    end else if (grid_r == ADM_PHASE) begin
      lag_r <= (lag_up > slot_free) ? lag_up - slot_free : '0;
    end else begin
      lag_r <= lag_up;
    end
  end

  always_ff @(posedge i_clk) begin
    lag_r1 <= lag_r;
    lag_r2 <= lag_r1;
  end

  logic lag_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lag_seen_r <= 1'b0;
    end else if (lag_r != '0) begin
      lag_seen_r <= 1'b1;
    end
  end

  // Environment
  m_start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  m_reset_length :
  assume property (@(posedge i_clk) !(i_rst_n && !rst_n_hist_r[0] && rst_n_hist_r[1]));

  m_admission_grid :
  assume property (@(posedge i_clk) !i_rst_n || !i_adm.valid || grid_r == ADM_PHASE);

  m_admission_credit :
  assume property (@(posedge i_clk) !i_rst_n || !i_adm.valid || flush_model || admit_ok);

  m_desc_codes :
  assume property (@(posedge i_clk) !i_desc_valid || desc_codes_ok(i_desc));

  m_admission_context :
  assume property (@(posedge i_clk)
    !i_rst_n || !i_adm.valid || flush_model || (owned_now & adm_onehot) != '0);

  m_return_held :
  assume property (@(posedge i_clk) !i_rst_n || !i_credit_return || flush_model || held_r != '0);

  m_buffer_free :
  assume property (@(posedge i_clk) !i_rst_n || !flush_model ||
    (free_now <= (CREDIT_W + 1)'(CREDITS) && free_now >= (CREDIT_W + 1)'(CREDITS - held_r)));

  m_retire_owned :
  assume property (@(posedge i_clk) !i_rst_n || !retire || (owned_now & retire_onehot) != '0);

  // A new request only once the last flush has ended, so that each flush lasts FLUSH_LEN cycles
  m_flush_apart :
  assume property (@(posedge i_clk) !i_rst_n || !i_flush_req || !flush_was_r);

  m_quiet_in_reset :
  assume property (@(posedge i_clk) i_rst_n || !i_adm.valid);

  m_no_stall_in_reset :
  assume property (@(posedge i_clk) i_rst_n || !i_llr_stall);

  // Each admitted RE once at every tap, in order, at the tap's offset, and nothing from before
  // a flush
  for (genvar tap = 0; tap < TAP_N; tap++) begin : g_tap_check
    a_tap_record :
    assert property (@(posedge i_clk) !i_rst_n || tap_seen[tap] == tap_expect[tap]);
  end

  // Contexts
  a_context_active :
  assert property (@(posedge i_clk)
    !i_rst_n || !started_r || flush_model || ctx_active == CTX_N'(owned_now));

  a_desc_ready :
  assert property (@(posedge i_clk)
    !i_rst_n || !started_r || flush_model || desc_ready == (owned_now != '1));

  a_alloc_fresh :
  assert property (@(posedge i_clk)
    !i_rst_n || !alloc_valid || (alloc_onehot != '0 && (owned_r & alloc_onehot) == '0));

  a_alloc_lowest :
  assert property (@(posedge i_clk)
    !i_rst_n || !alloc_valid || (owned_before_r & (alloc_onehot - 1'b1)) == (alloc_onehot - 1'b1));

  a_alloc_taken_in_order :
  assert property (@(posedge i_clk) !i_rst_n || !alloc_valid || alloc_tag == desc_tag_r);

  a_context_count :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || flush_model || ctx_used == owned_count);

  a_job_done :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || job_done == retire_r);

  a_job_done_tag :
  assert property (@(posedge i_clk) !i_rst_n || !job_done || job_done_tag == retire_tag_r);

  // Credits and the lag count: admission is open only with a credit free and the output on
  // its schedule
  for (genvar beat = 0; beat < LLR_BEAT_N; beat++) begin : g_credit_check
    a_credit_ok :
    assert property (@(posedge i_clk) !i_rst_n || !started_r ||
      credit_ok[beat] == (held_r < CREDIT_W'(CREDITS) && lag_r <= LAG_W'(SLOT_CYCLES - 1 - beat)));
  end

  a_lag_bound :
  assert property (@(posedge i_clk) !i_rst_n || lag_r <= LAG_W'(LAG_LIMIT));

  a_lag_slot_bound :
  assert property (@(posedge i_clk)
    !i_rst_n || grid_r != 2'(ADM_PHASE + 1) || lag_r <= LAG_W'(LAG_SLOT_LIMIT));

  a_credit_held :
  assert property (@(posedge i_clk) !i_rst_n || held_r <= CREDIT_W'(CREDITS));

  // Flush. The outputs are registers, so the first flush cycle still shows the state before it.
  a_flush_no_alloc :
  assert property (@(posedge i_clk) !i_rst_n || !flush_model || !flush_was_r ||
    (!alloc_valid && ctx_active == '0 && desc_ready));

  a_flush_clears :
  assert property (@(posedge i_clk) !i_rst_n || !flush_was_r || flush_model ||
    (!busy && ctx_used == '0 && tap_seen == '0));

  // Idle means nothing in flight and no job open
  a_idle :
  assert property (@(posedge i_clk) !i_rst_n || busy || (tap_seen == '0 && ctx_active == '0));

  // Reachability of the cases above
  c_record_after_flush :
  cover property (@(posedge i_clk) i_rst_n && flush_seen_r && tap_llr.valid);

  c_two_jobs_in_flight :
  cover property (@(posedge i_clk)
    i_rst_n && tap_llr.valid && tap_top.valid && tap_llr.ctx != tap_top.ctx);

  c_context_reused :
  cover property (@(posedge i_clk) i_rst_n && retire_r && alloc_valid && tap_chyp.valid);

  c_all_contexts :
  cover property (@(posedge i_clk) i_rst_n && ctx_used == CTX_CNT_W'(CONTEXTS));

  c_lower_context_reused :
  cover property (@(posedge i_clk)
    i_rst_n && alloc_valid && alloc_onehot[0] && owned_r[CONTEXTS-1]);

  c_context_between_held :
  cover property (@(posedge i_clk) i_rst_n && alloc_valid && !alloc_onehot[0] &&
    !alloc_onehot[CONTEXTS-1] && owned_r[0] && owned_r[CONTEXTS-1]);

  c_descriptor_waits :
  cover property (@(posedge i_clk) i_rst_n && i_desc_valid && !desc_ready && !flush_model);

  c_credits_used_up :
  cover property (@(posedge i_clk) i_rst_n && started_r && credit_ok == '0 && tap_top.valid);

  c_lag_holds_admission :
  cover property (@(posedge i_clk)
    i_rst_n && credit_ok == '0 && held_r == '0 && lag_r == LAG_W'(LAG_LIMIT));

  c_lag_holds_one_beat :
  cover property (@(posedge i_clk)
    i_rst_n && credit_ok == '0 && held_r == '0 && lag_r == LAG_W'(LAG_SLOT_LIMIT));

  c_one_beat_behind :
  cover property (@(posedge i_clk) i_rst_n && adm_take && adm_beats == 2'd1 && lag_r2 == 4'd2);

  c_two_beats_behind :
  cover property (@(posedge i_clk) i_rst_n && adm_take && adm_beats == 2'd2 && lag_r2 == 4'd1);

  c_one_beat_takes_lag :
  cover property (@(posedge i_clk)
    i_rst_n && adm_take && adm_beats == 2'd1 && grid_r == ADM_PHASE && lag_up == 4'd3);

  c_three_beats_keep_lag :
  cover property (@(posedge i_clk) i_rst_n && adm_take && adm_beats == 2'd3 && lag_up == 4'd3);

  c_admission_after_lag :
  cover property (@(posedge i_clk) i_rst_n && adm_take && lag_seen_r && lag_r == '0);

endmodule
