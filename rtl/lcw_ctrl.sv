// Pipeline controller
// It keeps the job contexts, the output credits and the slot line, and clears them while the
// register unit's flush window is high. A descriptor goes into the lowest free context.
// The slot line is a one-bit valid line per cycle plus, between two taps, a short FIFO of slot
// records. A tap pops its FIFO when the valid line says an admission is due there and pushes
// the record into the next tap's FIFO, so every admitted RE shows up once at every tap, in order.
// A lag count holds admission back while the LLR stream is behind its schedule. Each stalled beat
// cycle adds one, and each slot takes off the beat cycles its RE leaves free (three when it admits
// nothing), since those reach the output ahead of any RE admitted later. An RE of r beats may be
// admitted while the count is at most 3 - r.
module lcw_ctrl
  import lcw_pkg::*;
#(
    parameter int unsigned TAP_ROT   = OFS_ROT,
    parameter int unsigned TAP_TOP   = OFS_TOP,
    parameter int unsigned TAP_LOW1  = OFS_LOW1,
    parameter int unsigned TAP_LOW2  = OFS_LOW2,
    parameter int unsigned TAP_LOW3  = OFS_LOW3,
    parameter int unsigned TAP_CHYP  = OFS_CHYP,
    parameter int unsigned TAP_LLR   = OFS_LLR,
    parameter int unsigned FLUSH_LEN = lcw_pkg::FLUSH_CYCLES,
    parameter int unsigned CREDITS   = OUTBUF_N,
    parameter int unsigned CONTEXTS  = CTX_N
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Descriptor from the register unit
    input  logic                       i_desc_valid,
    input  lcw_desc_t                  i_desc,
    output logic                       o_desc_ready,
    // Flush window, from the register unit
    input  logic                       i_flush,
    // Contexts
    output lcw_desc_t [     CTX_N-1:0] o_ctx,
    output logic      [     CTX_N-1:0] o_ctx_active,
    output logic                       o_alloc_valid,
    output logic      [     CTX_W-1:0] o_alloc_ctx,
    output logic      [ CTX_CNT_W-1:0] o_ctx_used,
    output logic                       o_busy,
    // Admission, credits and output stalls
    input  lcw_slot_t                  i_adm,
    output logic      [LLR_BEAT_N-1:0] o_credit_ok,
    input  logic                       i_credit_return,
    input  logic      [  CREDIT_W-1:0] i_buf_free,
    input  logic                       i_llr_stall,
    // Taps
    output lcw_slot_t                  o_tap_rot,
    output lcw_slot_t                  o_tap_top,
    output lcw_slot_t [           2:0] o_tap_low,
    output lcw_slot_t                  o_tap_chyp,
    output lcw_slot_t                  o_tap_llr,
    // Groups written to the output buffer
    input  logic                       i_grp_written,
    input  logic      [     CTX_W-1:0] i_grp_written_ctx,
    input  logic                       i_grp_written_last,
    output logic                       o_job_done,
    output logic      [     TAG_W-1:0] o_job_done_tag
);

  localparam int unsigned TAP_N = 7;
  localparam int unsigned SLOT_CYCLES = PHASE_N;

  // The admission record arrives one cycle after the RX handshake, and a tap register is
  // loaded one cycle before its offset.
  localparam int unsigned ADM_OFS = 1;
  localparam int unsigned LINE_N = TAP_LLR - 2;

  // Handshakes fall in phase 0 of the slot grid that both we and the aligner run from reset, so
  // an admission record can only arrive in phase 1.
  localparam logic [1:0] ADM_PHASE = 2'(ADM_OFS);

  // After each slot's update the count is at most one slot. An RE of r beats is admitted only
  // from 3 - r or less, and three stalls later its slot takes 3 - r off again, while a slot with
  // no admission takes three off. Two more stalls can come before the next update.
  localparam int unsigned LAG_SLOT_MAX = SLOT_CYCLES;
  localparam int unsigned LAG_MAX = LAG_SLOT_MAX + SLOT_CYCLES - 1;
  localparam int unsigned LAG_W = $clog2(LAG_MAX + 1);
  localparam logic [LAG_W:0] SLOT_LAG = (LAG_W + 1)'(SLOT_CYCLES);
  localparam int unsigned BEATS_W = $clog2(LLR_BEAT_N + 1);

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

  // Records a tap's FIFO holds at most, with admissions at least one slot apart. It runs at
  // elaboration only, so it is kept out of line coverage.
  /* verilator coverage_off */
  function automatic int unsigned fifo_depth(int unsigned tap);
    int unsigned span;
    if (tap == 0) begin
      span = tap_ofs(0) - ADM_OFS - 1;
    end else begin
      span = tap_ofs(tap) - tap_ofs(tap - 1) - 1;
    end
    fifo_depth = (span + SLOT_CYCLES - 1) / SLOT_CYCLES;
  endfunction
  /* verilator coverage_on */

  // Contexts
  logic                       desc_take;
  logic                       desc_ready_r;
  lcw_desc_t [  CONTEXTS-1:0] ctx_r;
  logic      [  CONTEXTS-1:0] ctx_active_r;
  logic      [  CONTEXTS-1:0] ctx_active_nxt;
  logic      [     CTX_W-1:0] free_ctx;
  logic                       free_any;
  logic      [  CONTEXTS-1:0] alloc_hit;
  logic      [  CONTEXTS-1:0] retire_hit;
  logic      [  CONTEXTS-1:0] adm_hit;
  logic      [     TAG_W-1:0] retire_tag;
  logic                       alloc_valid_r;
  logic      [     CTX_W-1:0] alloc_ctx_r;
  logic      [ CTX_CNT_W-1:0] ctx_used_r;
  logic      [ CTX_CNT_W-1:0] ctx_used_nxt;
  logic                       retire;
  logic                       job_done_r;
  logic      [     TAG_W-1:0] job_done_tag_r;
  logic                       busy_r;
  logic                       flush;

  // Credits and the lag count
  logic      [  CREDIT_W-1:0] credit_r;
  logic      [  CREDIT_W-1:0] credit_nxt;
  logic      [LLR_BEAT_N-1:0] credit_ok_r;
  logic      [LLR_BEAT_N-1:0] credit_ok_nxt;
  logic      [   BEATS_W-1:0] adm_beats;
  logic      [           1:0] grid_r;
  logic                       slot_end;
  logic      [       LAG_W:0] slot_free;
  logic      [     LAG_W-1:0] lag_r;
  logic      [       LAG_W:0] lag_sum;
  logic      [     LAG_W-1:0] lag_nxt;

  // Slot line
  logic                       adm_take;
  logic      [    LINE_N-1:0] line_r;
  logic      [     TAP_N-1:0] tap_pop;
  lcw_slot_t [     TAP_N-1:0] tap_head;
  lcw_slot_t [     TAP_N-1:0] tap_r;
  lcw_slot_t [     TAP_N-1:0] fifo_in;

  assign flush = i_flush;

  // Lowest free context
  always_comb begin
    free_any = 1'b0;
    free_ctx = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (!ctx_active_r[c]) begin
        free_any = 1'b1;
        free_ctx = CTX_W'(c);
      end
    end
  end

  // The register unit forms the same transfer from the same three registers. The packer's write
  // strobe is not masked in the first flush cycle, so it is masked here.
  assign desc_take = i_desc_valid && desc_ready_r && !flush;
  assign retire = i_grp_written && i_grp_written_last && !flush;

  // Tag decodes. A tag at or above CONTEXTS hits no context, so no read by tag passes the end of
  // an array.
  always_comb begin
    retire_tag = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      alloc_hit[c]  = desc_take && 32'(free_ctx) == c;
      retire_hit[c] = retire && 32'(i_grp_written_ctx) == c;
      adm_hit[c]    = 32'(i_adm.ctx) == c;
      if (32'(i_grp_written_ctx) == c) begin
        retire_tag = ctx_r[c].tag;
      end
    end
  end

  always_comb begin
    ctx_active_nxt = (ctx_active_r & ~retire_hit) | alloc_hit;
    if (flush) begin
      ctx_active_nxt = '0;
    end

    ctx_used_nxt = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_used_nxt = ctx_used_nxt + CTX_CNT_W'(ctx_active_nxt[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_active_r <= '0;
      desc_ready_r <= 1'b1;
      alloc_valid_r <= 1'b0;
      alloc_ctx_r <= '0;
      ctx_used_r <= '0;
      job_done_r <= 1'b0;
      job_done_tag_r <= '0;
      busy_r <= 1'b0;
    end else begin
      ctx_active_r  <= ctx_active_nxt;
      desc_ready_r  <= ctx_active_nxt != '1;
      alloc_valid_r <= desc_take;
      if (desc_take) begin
        alloc_ctx_r <= free_ctx;
      end
      ctx_used_r <= ctx_used_nxt;
      job_done_r <= retire;
      if (retire) begin
        job_done_tag_r <= retire_tag;
      end
      busy_r <= ctx_active_nxt != '0 || line_r != '0 || adm_take;
    end
  end

  // Beats of each context's LLR groups, kept beside the context so that the lag count reads two
  // bits by the admitted record's context and not the whole descriptor
  logic [CONTEXTS-1:0][BEATS_W-1:0] ctx_beats_r;
  logic [ BEATS_W-1:0]              adm_ctx_beats;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r <= '0;
      ctx_beats_r <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (alloc_hit[c]) begin
          ctx_r[c] <= i_desc;
          ctx_beats_r[c] <= BEATS_W'(job_beats(i_desc));
        end
      end
    end
  end

  always_comb begin
    adm_ctx_beats = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (adm_hit[c]) begin
        adm_ctx_beats = ctx_beats_r[c];
      end
    end
  end

  // In the first flush cycle these still show the state from before it, and a context allocated
  // in the cycle before the flush. Every receiver gives the flush priority.
  assign o_desc_ready = desc_ready_r;

  for (genvar c = 0; c < CTX_N; c++) begin : g_ctx_out
    if (c < CONTEXTS) begin : g_used
      assign o_ctx[c] = ctx_r[c];
      assign o_ctx_active[c] = ctx_active_r[c];
    end else begin : g_unused
      assign o_ctx[c] = '0;
      assign o_ctx_active[c] = 1'b0;
    end
  end

  assign o_alloc_valid = alloc_valid_r;
  assign o_alloc_ctx = alloc_ctx_r;
  assign o_ctx_used = ctx_used_r;
  assign o_busy = busy_r;
  assign o_job_done = job_done_r;
  assign o_job_done_tag = job_done_tag_r;

  // Credits, reloaded from the buffer's free count while the flush runs. The free count is a
  // register and leaves out a credit returned in the same cycle, so it is added here.
  assign adm_take = i_adm.valid && !flush;

  always_comb begin
    credit_nxt = credit_r;
    if (flush) begin
      credit_nxt = i_buf_free + CREDIT_W'(i_credit_return);
    end else begin
      case ({
        adm_take, i_credit_return
      })
        2'b10:   credit_nxt = credit_r - 1'b1;
        2'b01:   credit_nxt = credit_r + 1'b1;
        default: ;
      endcase
    end
  end

  // Slot grid, phase 0 in the handshake cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grid_r <= '0;
    end else begin
      grid_r <= (grid_r == 2'(SLOT_CYCLES - 1)) ? '0 : grid_r + 1'b1;
    end
  end

  // Lag count in beat cycles, never below zero. A fill RE's record counts with its job's beats.
  assign slot_end  = grid_r == ADM_PHASE;
  assign adm_beats = i_adm.valid ? adm_ctx_beats : '0;
  assign slot_free = SLOT_LAG - (LAG_W + 1)'(adm_beats);
  assign lag_sum   = (LAG_W + 1)'(lag_r) + (LAG_W + 1)'(i_llr_stall);

  always_comb begin
    lag_nxt = LAG_W'(lag_sum);
    if (slot_end) begin
      lag_nxt = (lag_sum > slot_free) ? LAG_W'(lag_sum - slot_free) : '0;
    end
    if (flush) begin
      lag_nxt = '0;
    end
  end

  // Bit r - 1 admits an RE of r beats
  always_comb begin
    for (int beat = 0; beat < LLR_BEAT_N; beat++) begin
      credit_ok_nxt[beat] = credit_nxt != '0 && 32'(lag_nxt) <= SLOT_CYCLES - 1 - beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_W'(CREDITS);
      credit_ok_r <= '1;
      lag_r <= '0;
    end else begin
      credit_r <= credit_nxt;
      credit_ok_r <= credit_ok_nxt;
      lag_r <= lag_nxt;
    end
  end

  assign o_credit_ok = credit_ok_r;

  // Valid line, bit j set in the cycle 1 + j after an admission
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      line_r <= '0;
    end else begin
      line_r <= {line_r[LINE_N-2:0], adm_take};
    end
  end

  // Tap FIFOs
  for (genvar tap = 0; tap < TAP_N; tap++) begin : g_tap
    localparam int unsigned DEPTH = fifo_depth(tap);
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    lcw_slot_t             entry_r  [DEPTH];
    logic      [PTR_W-1:0] wr_ptr_r;
    logic      [PTR_W-1:0] rd_ptr_r;
    logic                  push;

    if (tap == 0) begin : g_first
      assign fifo_in[tap] = i_adm;
      assign push = adm_take;
    end else begin : g_next
      assign fifo_in[tap] = tap_r[tap-1];
      assign push = tap_r[tap-1].valid;
    end

    assign tap_pop[tap] = line_r[tap_ofs(tap)-ADM_OFS-2];

    // Head read over the used entries only, as DEPTH need not be a power of two
    always_comb begin
      tap_head[tap] = entry_r[0];
      for (int i = 1; i < DEPTH; i++) begin
        if (32'(rd_ptr_r) == i) begin
          tap_head[tap] = entry_r[i];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || flush) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
      end else begin
        if (push) begin
          wr_ptr_r <= (32'(wr_ptr_r) == DEPTH - 1) ? '0 : wr_ptr_r + 1'b1;
        end
        if (tap_pop[tap]) begin
          rd_ptr_r <= (32'(rd_ptr_r) == DEPTH - 1) ? '0 : rd_ptr_r + 1'b1;
        end
      end
    end

    // Records are data, qualified by the valid line
    always_ff @(posedge i_clk) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (push && 32'(wr_ptr_r) == i) begin
          entry_r[i] <= fifo_in[tap];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || flush) begin
        tap_r[tap] <= '0;
      end else if (tap_pop[tap]) begin
        tap_r[tap] <= tap_head[tap];
      end else begin
        tap_r[tap] <= '0;
      end
    end
  end

  assign o_tap_rot = tap_r[0];
  assign o_tap_top = tap_r[1];
  assign o_tap_low[0] = tap_r[2];
  assign o_tap_low[1] = tap_r[3];
  assign o_tap_low[2] = tap_r[4];
  assign o_tap_chyp = tap_r[5];
  assign o_tap_llr = tap_r[6];

`ifndef SYNTHESIS
  // Reference line of whole records, one entry per cycle, cleared like the real one
  lcw_slot_t [TAP_LLR-ADM_OFS-1:0] ref_line_r;
  logic      [          TAP_N-1:0] tap_match;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      ref_line_r <= '0;
    end else begin
      ref_line_r <= {ref_line_r[TAP_LLR-ADM_OFS-2:0], adm_take ? i_adm : lcw_slot_t'('0)};
    end
  end

  always_comb begin
    for (int tap = 0; tap < TAP_N; tap++) begin
      tap_match[tap] = tap_r[tap] == ref_line_r[tap_ofs(tap)-ADM_OFS-1];
    end
  end

  // Offsets the slot line can serve, checked once at the start, so kept out of line coverage
  /* verilator coverage_off */
  function automatic bit offsets_ok();
    offsets_ok = tap_ofs(0) >= ADM_OFS + 2;
    for (int tap = 1; tap < TAP_N; tap++) begin
      if (tap_ofs(tap) < tap_ofs(tap - 1) + 2) begin
        offsets_ok = 1'b0;
      end
    end
  endfunction
  /* verilator coverage_on */

  initial begin
    a_offsets :
    assert (offsets_ok())
    else $error("tap offsets closer than the slot line can serve");

    a_contexts :
    assert (CONTEXTS >= 1 && CONTEXTS <= CTX_N)
    else $error("context count outside 1 to CTX_N");
  end

  // Length of the last flush
  int unsigned flush_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !flush) begin
      flush_run_r <= 0;
    end else begin
      flush_run_r <= flush_run_r + 1;
    end
  end

  // Each admitted RE appears once at every tap, at its offset and in order
  a_taps_follow_admission :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tap_match == '1);

  a_admission_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_adm.valid || !($past(
      i_adm.valid
  ) || $past(
      i_adm.valid, 2
  )));

  a_admission_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_adm.valid || grid_r == ADM_PHASE);

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(CREDITS));

  a_admission_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !adm_take || credit_r != '0);

  a_return_below_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_credit_return && !flush && !adm_take) || credit_r < CREDIT_W'(CREDITS));

  a_alloc_free_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !desc_take || (alloc_hit != '0 && (alloc_hit & ctx_active_r) == '0));

  a_ready_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_ready_r == free_any);

  a_retire_active_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !retire || (retire_hit & ctx_active_r) != '0);

  a_admission_active_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !adm_take || (adm_hit & ctx_active_r) != '0);

  a_context_tag_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!alloc_valid_r || 32'(alloc_ctx_r) < CONTEXTS) && (!adm_take || 32'(i_adm.ctx) < CONTEXTS) &&
      (!retire || 32'(i_grp_written_ctx) < CONTEXTS));

  a_ctx_used_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ctx_used_r) <= CONTEXTS);

  a_flush_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush || flush_run_r == 0 || flush_run_r == FLUSH_LEN);

  // Lag count and credit-ok two cycles back
  logic [     LAG_W-1:0] lag_past1_r;
  logic [     LAG_W-1:0] lag_past2_r;
  logic [LLR_BEAT_N-1:0] credit_ok_past1_r;
  logic [LLR_BEAT_N-1:0] credit_ok_past2_r;

  always_ff @(posedge i_clk) begin
    lag_past1_r <= lag_r;
    lag_past2_r <= lag_past1_r;
    credit_ok_past1_r <= credit_ok_r;
    credit_ok_past2_r <= credit_ok_past1_r;
  end

  // Lag count: within its bound, up by one stalled cycle at most, zero after a flush cycle, and
  // no RE admitted that the count was too high for. The aligner decides two cycles before the
  // record arrives, from the credit-ok register.
  a_lag_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lag_r <= LAG_W'(LAG_MAX));

  a_lag_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lag_r == '0 || lag_r <= $past(
      lag_r
  ) + LAG_W'($past(
      i_llr_stall
  )));

  a_lag_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(flush) || lag_r == '0);

  a_lag_slot_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grid_r != 2'(ADM_PHASE + 1) || lag_r <= LAG_W'(LAG_SLOT_MAX));

  for (genvar beat = 0; beat < LLR_BEAT_N; beat++) begin : g_lag_holds
    a_lag_holds_admission :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !credit_ok_r[beat] || 32'(lag_r) <= SLOT_CYCLES - 1 - beat);
  end

  // An RE of fewer beats may go wherever one of more beats may
  a_credit_ok_nested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((credit_ok_r >> 1) & ~credit_ok_r) == '0);

  a_alloc_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !desc_take || job_beats(i_desc) != '0);

  a_admission_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !adm_take || adm_beats != '0);

  a_no_admission_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !adm_take || (32'(lag_past2_r) <= SLOT_CYCLES - 32'(adm_beats) &&
      credit_ok_past2_r[adm_beats-1]));
`endif

endmodule
