// Sorted QR unit and factorization store
//
// A channel group passes a fixed chain of blocks: scaling, then a pivot block
// and a projection block for each of the four steps, then the store writer.
// Every block holds one group for at most QR_II cycles, so a new group can
// enter every QR_II cycles and all groups take the same number of cycles, at
// every antenna count. Records go to the store in order, three words each. The
// rotation unit reads it through the port here in the cycles that o_st_free
// announces a cycle ahead as free of writes.
module lcw_qr
  import lcw_pkg::*;
  import lcw_qr_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_test_en,
    input  logic                         i_flush,
    input  lcw_desc_t [       CTX_N-1:0] i_ctx,
    input  logic                         i_grp_valid,
    output logic                         o_grp_ready,
    input  lcw_grp_t                     i_grp,
    output logic      [   REC_PTR_W-1:0] o_rec_wr,
    input  logic      [   REC_PTR_W-1:0] i_rec_rd,
    output logic                         o_st_free,
    input  logic                         i_st_rd_en,
    input  logic      [STORE_ADDR_W-1:0] i_st_rd_addr,
    output logic                         o_st_rd_valid,
    output logic      [      WORD_W-1:0] o_st_rd_data
);

  localparam int unsigned STEP_N = POS_N;
  localparam int unsigned GAP_W = $clog2(QR_II);
  localparam int unsigned WORD_IDX_W = REC_WORD_W;
  localparam int unsigned REC_IDX_W = $clog2(REC_N);

  // Admission
  logic                                                ready_r;
  logic                                                ready_nxt;
  logic                                                grp_take;
  logic          [           GAP_W-1:0]                gap_r;
  logic          [           GAP_W-1:0]                gap_nxt;
  logic          [       REC_PTR_W-1:0]                taken_r;
  logic          [       REC_PTR_W-1:0]                taken_nxt;
  logic          [       REC_PTR_W-1:0]                occupancy;
  logic                                                admit;

  // Group state at entry
  // Only the ordering fields and the LLR scale of the descriptor are read here
  /* verilator lint_off UNUSEDSIGNAL */
  lcw_desc_t                                           desc;
  /* verilator lint_on UNUSEDSIGNAL */
  lcw_qr_state_t                                       entry;
  logic          [           COL_N-1:0]                active;
  logic          [           ANT_N-1:0]                antenna_on;
  logic          [          LVAL_W+1:0]                qpsk_sum;
  logic          [          LVAL_W+1:0]                qam16_sum;
  logic                                                layer_full;
  logic          [       COL_IDX_W-1:0]                source_layer;

  // Block chain
  logic          [          2*STEP_N:0]                stage_valid;
  lcw_qr_state_t [          2*STEP_N:0]                stage_state;
  // Only the last projection block's early valid is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [          STEP_N-1:0]                proj_ahead;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [          STEP_N-1:0]                pivot_ahead;

  // Record assembly and store writes
  lcw_rec_t                                            rec_nxt;
  lcw_rec_t                                            rec_r;
  logic          [REC_WORDS*WORD_W-1:0]                rec_words;
  logic          [           COL_N-1:0][COL_IDX_W-1:0] slot_at;
  logic                                                write_r;
  logic          [      WORD_IDX_W-1:0]                word_r;
  logic          [       REC_PTR_W-1:0]                rec_wr_r;

  // Store port
  logic                                                ram_en;
  logic          [    STORE_ADDR_W-1:0]                ram_addr;
  logic          [          WORD_W-1:0]                ram_wr_data;
  logic          [          WORD_W-1:0]                ram_rd_data;
  logic                                                free_nxt;
  logic                                                free_r;
  logic                                                read_take;
  logic                                                read_pend_r;
  logic                                                read_valid_r;
  logic          [          WORD_W-1:0]                read_data_r;

  // Admission: one group every QR_II cycles while a record is free. The
  // counters see a take in a flush cycle too, because the flush clears them.
  // A take restarts the gap, so the ready falls after it whatever the count.
  // Reading the take straight into the ready keeps the stream inputs and their
  // hold buffers off the count's adder.
  always_comb begin
    admit     = i_grp_valid && ready_r;
    grp_take  = admit && !i_flush;
    taken_nxt = taken_r + REC_PTR_W'(admit);
    if (admit) begin
      gap_nxt = GAP_W'(QR_II - 1);
    end else if (gap_r != '0) begin
      gap_nxt = gap_r - 1'b1;
    end else begin
      gap_nxt = '0;
    end
    occupancy = taken_r - i_rec_rd;
    ready_nxt = !admit && gap_r <= GAP_W'(1) && occupancy < REC_PTR_W'(REC_N);
  end

  // The flush clears the ready through the reset branch alone, which keeps the
  // flush input off the ready's data path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ready_r <= 1'b0;
      gap_r   <= '0;
      taken_r <= '0;
    end else begin
      ready_r <= ready_nxt;
      gap_r   <= gap_nxt;
      taken_r <= taken_nxt;
    end
  end

  // The ready may be high in a flush cycle. Neither side counts a transfer
  // then, because the flush clears both.
  assign o_grp_ready = ready_r;

  // Job fields from the group's context
  always_comb begin
    desc = ctx_desc(i_ctx, i_grp.ctx);
    qpsk_sum = '0;
    for (int i = 0; i < 2; i++) begin
      qpsk_sum = qpsk_sum + (LVAL_W + 2)'(desc.lvec.qpsk[i]);
    end
    qam16_sum = '0;
    for (int i = 0; i < 4; i++) begin
      qam16_sum = qam16_sum + (LVAL_W + 2)'(desc.lvec.qam16[i]);
    end

    entry = '0;
    entry.ant2 = desc.ant2;
    entry.ant8 = desc.ant8;
    entry.sfbc = desc.mode == MODE_SFBC;
    entry.mods = desc.mods;
    active = entry.sfbc ? '1 : COL_N'((1 << (desc.rank_m1 + 1)) - 1);
    for (int a = 0; a < ANT_N; a++) begin
      antenna_on[a] = row_on(desc.ant2, desc.ant8, a);
    end

    // full expansion: every active layer expands its top symbol completely
    entry.full = desc.mode == MODE_SU;
    for (int l = 0; l < LAYER_N; l++) begin
      layer_full = (desc.mods[l] == MOD_QPSK && qpsk_sum == (LVAL_W + 2)'(4)) ||
          (desc.mods[l] == MOD_QAM16 && qam16_sum == (LVAL_W + 2)'(16));
      if (active[l] && !layer_full) begin
        entry.full = 1'b0;
      end
    end

    entry.remain = active;
    if (desc.mode == MODE_MU) begin
      entry.aside = (COL_N'(1) << desc.wanted) & active;
    end
    for (int s = 0; s < COL_N; s++) begin
      entry.pos[s] = COL_IDX_W'(s);
      source_layer = entry.sfbc ? SFBC_LAYER[s] : COL_IDX_W'(s);
      for (int a = 0; a < ANT_N; a++) begin
        if (active[s] && antenna_on[a]) begin
          entry.col[s][a] = i_grp.h[source_layer][a];
        end
      end
    end
    entry.nvi_m = i_grp.nvi_m;
    entry.nvi_e = i_grp.nvi_e;
    entry.ctx   = i_grp.ctx;
    entry.err   = i_grp.err;
  end

  // Scaling, then pivot and projection per step
  lcw_qr_scale u_scale (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_en  (i_test_en),
      .i_flush    (i_flush),
      .i_valid    (grp_take),
      .i_state    (entry),
      .i_llr_scale(desc.llr_scale),
      .o_valid    (stage_valid[0]),
      .o_state    (stage_state[0])
  );

  for (genvar step = 0; step < STEP_N; step++) begin : g_step
    lcw_qr_pivot #(
        .STEP(step)
    ) u_pivot (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_flush      (i_flush),
        .i_valid      (stage_valid[2*step]),
        .i_state      (stage_state[2*step]),
        .o_valid      (stage_valid[2*step+1]),
        .o_valid_ahead(pivot_ahead[step]),
        .o_state      (stage_state[2*step+1])
    );

    lcw_qr_proj #(
        .LAST(step == STEP_N - 1)
    ) u_proj (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_test_en    (i_test_en),
        .i_flush      (i_flush),
        .i_valid_ahead(pivot_ahead[step]),
        .i_valid      (stage_valid[2*step+1]),
        .i_state      (stage_state[2*step+1]),
        .o_valid      (stage_valid[2*step+2]),
        .o_valid_ahead(proj_ahead[step]),
        .o_state      (stage_state[2*step+2])
    );
  end

  // Record from the final state, R entries moved from slots to positions
  always_comb begin
    // The working columns and norms end here
    /* verilator lint_off UNUSEDSIGNAL */
    lcw_qr_state_t final_state;
    /* verilator lint_on UNUSEDSIGNAL */

    final_state = stage_state[2*STEP_N];
    slot_at = '0;
    for (int p = 0; p < POS_N; p++) begin
      for (int s = 0; s < COL_N; s++) begin
        if (final_state.pos[s] == COL_IDX_W'(p)) begin
          slot_at[p] = COL_IDX_W'(s);
        end
      end
    end

    rec_nxt = '0;
    rec_nxt.ant2 = final_state.ant2;
    rec_nxt.ant8 = final_state.ant8;
    rec_nxt.q = final_state.q;
    rec_nxt.r_diag = final_state.r_diag;
    for (int row = 0; row < POS_N; row++) begin
      for (int col = row + 1; col < POS_N; col++) begin
        rec_nxt.r_off[off_index(row, col)] = final_state.coef[row][slot_at[col]];
      end
    end
    for (int p = 0; p < POS_N; p++) begin
      rec_nxt.layer[p] = final_state.sfbc ? SFBC_LAYER[slot_at[p]] : slot_at[p];
      rec_nxt.mods[p]  = final_state.mods[final_state.sfbc?2'd0 : rec_nxt.layer[p]];
    end
    rec_nxt.gsh = final_state.gsh;
    rec_nxt.pshift = final_state.pshift;
    rec_nxt.wy = final_state.wy;
    rec_nxt.wsh = final_state.wsh;
    rec_nxt.nvi_m = final_state.nvi_m;
    rec_nxt.nvi_e = final_state.nvi_e;
    rec_nxt.ctx = final_state.ctx;
    rec_nxt.err = final_state.err;
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid[2*STEP_N]) begin
      rec_r <= rec_nxt;
    end
  end

  // Three store words per record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      write_r  <= 1'b0;
      word_r   <= '0;
      rec_wr_r <= '0;
    end else if (stage_valid[2*STEP_N]) begin
      write_r <= 1'b1;
      word_r  <= '0;
    end else if (write_r) begin
      word_r <= word_r + 1'b1;
      if (word_r == WORD_IDX_W'(REC_WORDS - 1)) begin
        write_r  <= 1'b0;
        rec_wr_r <= rec_wr_r + 1'b1;
      end
    end
  end

  assign o_rec_wr = rec_wr_r;

  // Read windows. A record's words are written in the REC_WORDS cycles after
  // the chain's valid, and the last block raises its early valid a cycle
  // before that, so we know every write cycle two cycles ahead. o_st_free
  // says that the next cycle has no write.
  assign free_nxt = !(proj_ahead[STEP_N-1] || stage_valid[2*STEP_N] ||
      (write_r && word_r < WORD_IDX_W'(REC_WORDS - 2)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      free_r <= 1'b0;
    end else begin
      free_r <= free_nxt;
    end
  end

  assign o_st_free = free_r;

  // Store port
  always_comb begin
    rec_words = {REC_PAD_W'(0), rec_r};
    read_take = i_st_rd_en && !i_flush;
    ram_en = write_r || read_take;
    ram_addr = write_r ? {rec_wr_r[REC_IDX_W-1:0], word_r} : i_st_rd_addr;
    // The unused word index reads zeros, not past the end of the record
    ram_wr_data = '0;
    for (int w = 0; w < REC_WORDS; w++) begin
      if (word_r == WORD_IDX_W'(w)) begin
        ram_wr_data = rec_words[w*WORD_W+:WORD_W];
      end
    end
  end

  lcw_ram_1p #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(WORD_W)
  ) u_store (
      .i_clk    (i_clk),
      .i_en     (ram_en),
      .i_wr     (write_r),
      .i_addr   (ram_addr),
      .i_wr_data(ram_wr_data),
      .o_rd_data(ram_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      read_pend_r  <= 1'b0;
      read_valid_r <= 1'b0;
    end else begin
      read_pend_r  <= read_take;
      read_valid_r <= read_pend_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_pend_r) begin
      read_data_r <= ram_rd_data;
    end
  end

  assign o_st_rd_valid = read_valid_r;
  assign o_st_rd_data  = read_data_r;

  // The record must fit its store words
  if (REC_W > REC_WORDS * WORD_W) begin : g_record_check
    $error("factorization record wider than its store words");
  end

`ifndef SYNTHESIS
  logic [GAP_W:0] since_take_r;

  // a flush empties every block, so the spacing restarts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      since_take_r <= (GAP_W + 1)'(QR_II);
    end else if (grp_take) begin
      since_take_r <= '0;
    end else if (since_take_r != (GAP_W + 1)'(QR_II)) begin
      since_take_r <= since_take_r + 1'b1;
    end
  end

  a_group_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grp_take |-> since_take_r >= (GAP_W + 1)'(QR_II - 1));

  a_store_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      REC_PTR_W'(taken_r - i_rec_rd) <= REC_PTR_W'(REC_N));

  a_written_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      REC_PTR_W'(taken_r - rec_wr_r) <= REC_PTR_W'(REC_N));

  a_diag_non_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_r |-> !rec_r.r_diag[0][R_W-1] && !rec_r.r_diag[1][R_W-1] &&
      !rec_r.r_diag[2][R_W-1] && !rec_r.r_diag[3][R_W-1]);

  a_grp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_grp_valid && !o_grp_ready |=> i_grp_valid && $stable(
      i_grp
  ));

  a_no_take_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !grp_take ##1 !o_grp_ready);

  a_free_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_st_free |=> !write_r);

  a_read_in_free_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_st_rd_en |-> !write_r && $past(
      o_st_free
  ));

  a_read_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_st_rd_valid |-> !$isunknown(
      o_st_rd_data
  ));

  // A group names one of the contexts
  a_group_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grp_valid |-> 32'(i_grp.ctx) < CTX_N);

  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_r |-> word_r < WORD_IDX_W'(REC_WORDS));

  a_chain_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_valid[2*STEP_N] |-> !write_r);
`endif

endmodule
