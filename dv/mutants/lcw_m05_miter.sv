// Miter of the pipeline controller and its mutant m05 under the aligner's admission grid
module lcw_m05_miter
  import lcw_pkg::*;
#(
    parameter int unsigned TAP_ROT  = OFS_ROT,
    parameter int unsigned TAP_TOP  = OFS_TOP,
    parameter int unsigned TAP_LOW1 = OFS_LOW1,
    parameter int unsigned TAP_LOW2 = OFS_LOW2,
    parameter int unsigned TAP_LOW3 = OFS_LOW3,
    parameter int unsigned TAP_CHYP = OFS_CHYP,
    parameter int unsigned TAP_LLR  = OFS_LLR
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_desc_valid,
    input lcw_desc_t                i_desc,
    input logic                     i_flush,
    input lcw_slot_t                i_adm,
    input logic                     i_credit_return,
    input logic      [CREDIT_W-1:0] i_buf_free,
    input logic                     i_llr_stall,
    input logic                     i_grp_written,
    input logic      [   CTX_W-1:0] i_grp_written_ctx,
    input logic                     i_grp_written_last,
    // Mutant FIFO slot that the first prove task follows, held for the whole run
    input logic      [         7:0] i_watch_slot
);

  localparam int unsigned TAP_N = 7;
  localparam int unsigned SLOT_CYCLES = PHASE_N;
  localparam int unsigned LINE_N = TAP_LLR - 2;
  localparam int unsigned COUNT_W = 8;
  localparam logic [1:0] ADM_PHASE = 2'd1;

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

  // Valid-line bits during which a tap's FIFO holds a record. The record is written in the cycle
  // it leaves the tap before and read in the cycle before its own tap.
  function automatic int unsigned window_low(int unsigned tap);
    window_low = (tap == 0) ? 0 : tap_ofs(tap - 1) - 1;
  endfunction

  function automatic int unsigned window_high(int unsigned tap);
    window_high = tap_ofs(tap) - 3;
  endfunction

  // FIFO depths of the unchanged controller and of the mutant, whose span adds the offset of the
  // tap before. A wrong depth here can only fail the helper invariants, never pass the proof.
  function automatic int unsigned gold_depth(int unsigned tap);
    int unsigned span;
    span = (tap == 0) ? tap_ofs(0) - 2 : tap_ofs(tap) - tap_ofs(tap - 1) - 1;
    gold_depth = (span + SLOT_CYCLES - 1) / SLOT_CYCLES;
  endfunction

  function automatic int unsigned mutant_depth(int unsigned tap);
    int unsigned span;
    span = (tap == 0) ? tap_ofs(0) - 2 : tap_ofs(tap) + tap_ofs(tap - 1) - 1;
    mutant_depth = (span + SLOT_CYCLES - 1) / SLOT_CYCLES;
  endfunction

  typedef struct packed {
    logic                  desc_ready;
    lcw_desc_t [CTX_N-1:0] ctx;
    logic [CTX_N-1:0]      ctx_active;
    logic                  alloc_valid;
    logic [CTX_W-1:0]      alloc_ctx;
    logic [CTX_CNT_W-1:0]  ctx_used;
    logic                  busy;
    logic [LLR_BEAT_N-1:0] credit_ok;
    lcw_slot_t             tap_rot;
    lcw_slot_t             tap_top;
    lcw_slot_t [2:0]       tap_low;
    lcw_slot_t             tap_chyp;
    lcw_slot_t             tap_llr;
    logic                  job_done;
    logic [TAG_W-1:0]      job_done_tag;
  } ctrl_out_t;

  ctrl_out_t gold;
  ctrl_out_t mutant;

  lcw_ctrl #(
      .TAP_ROT (TAP_ROT),
      .TAP_TOP (TAP_TOP),
      .TAP_LOW1(TAP_LOW1),
      .TAP_LOW2(TAP_LOW2),
      .TAP_LOW3(TAP_LOW3),
      .TAP_CHYP(TAP_CHYP),
      .TAP_LLR (TAP_LLR)
  ) u_gold (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_desc_valid      (i_desc_valid),
      .i_desc            (i_desc),
      .o_desc_ready      (gold.desc_ready),
      .i_flush           (i_flush),
      .o_ctx             (gold.ctx),
      .o_ctx_active      (gold.ctx_active),
      .o_alloc_valid     (gold.alloc_valid),
      .o_alloc_ctx       (gold.alloc_ctx),
      .o_ctx_used        (gold.ctx_used),
      .o_busy            (gold.busy),
      .i_adm             (i_adm),
      .o_credit_ok       (gold.credit_ok),
      .i_credit_return   (i_credit_return),
      .i_buf_free        (i_buf_free),
      .i_llr_stall       (i_llr_stall),
      .o_tap_rot         (gold.tap_rot),
      .o_tap_top         (gold.tap_top),
      .o_tap_low         (gold.tap_low),
      .o_tap_chyp        (gold.tap_chyp),
      .o_tap_llr         (gold.tap_llr),
      .i_grp_written     (i_grp_written),
      .i_grp_written_ctx (i_grp_written_ctx),
      .i_grp_written_last(i_grp_written_last),
      .o_job_done        (gold.job_done),
      .o_job_done_tag    (gold.job_done_tag)
  );

  lcw_ctrl_mutant #(
      .TAP_ROT (TAP_ROT),
      .TAP_TOP (TAP_TOP),
      .TAP_LOW1(TAP_LOW1),
      .TAP_LOW2(TAP_LOW2),
      .TAP_LOW3(TAP_LOW3),
      .TAP_CHYP(TAP_CHYP),
      .TAP_LLR (TAP_LLR)
  ) u_mutant (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_desc_valid      (i_desc_valid),
      .i_desc            (i_desc),
      .o_desc_ready      (mutant.desc_ready),
      .i_flush           (i_flush),
      .o_ctx             (mutant.ctx),
      .o_ctx_active      (mutant.ctx_active),
      .o_alloc_valid     (mutant.alloc_valid),
      .o_alloc_ctx       (mutant.alloc_ctx),
      .o_ctx_used        (mutant.ctx_used),
      .o_busy            (mutant.busy),
      .i_adm             (i_adm),
      .o_credit_ok       (mutant.credit_ok),
      .i_credit_return   (i_credit_return),
      .i_buf_free        (i_buf_free),
      .i_llr_stall       (i_llr_stall),
      .o_tap_rot         (mutant.tap_rot),
      .o_tap_top         (mutant.tap_top),
      .o_tap_low         (mutant.tap_low),
      .o_tap_chyp        (mutant.tap_chyp),
      .o_tap_llr         (mutant.tap_llr),
      .i_grp_written     (i_grp_written),
      .i_grp_written_ctx (i_grp_written_ctx),
      .i_grp_written_last(i_grp_written_last),
      .o_job_done        (mutant.job_done),
      .o_job_done_tag    (mutant.job_done_tag)
  );

  // The proof starts in reset
  /* verilator lint_off PROCASSINIT */
  logic started_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Watched slot, held for the run
  logic [COUNT_W-1:0] watch_slot_r;

  always_ff @(posedge i_clk) begin
    watch_slot_r <= i_watch_slot;
  end

  // Slot grid of the aligner, run from the same reset
  logic [1:0] grid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grid_r <= '0;
    end else begin
      grid_r <= (grid_r == 2'(SLOT_CYCLES - 1)) ? '0 : grid_r + 1'b1;
    end
  end

  // Every register outside the tap FIFOs, which the mutant leaves alone, in two parts: the grid
  // and the valid line, and the rest but the tap registers
  logic same_line;
  logic same_rest;
  assign same_line = u_gold.grid_r == u_mutant.grid_r && u_gold.line_r == u_mutant.line_r;
  assign same_rest =
      u_gold.ctx_active_r == u_mutant.ctx_active_r && u_gold.desc_ready_r == u_mutant.desc_ready_r &&
      u_gold.alloc_valid_r == u_mutant.alloc_valid_r && u_gold.alloc_ctx_r == u_mutant.alloc_ctx_r &&
      u_gold.ctx_used_r == u_mutant.ctx_used_r && u_gold.job_done_r == u_mutant.job_done_r &&
      u_gold.job_done_tag_r == u_mutant.job_done_tag_r && u_gold.busy_r == u_mutant.busy_r &&
      u_gold.ctx_r == u_mutant.ctx_r && u_gold.ctx_beats_r == u_mutant.ctx_beats_r &&
      u_gold.credit_r == u_mutant.credit_r && u_gold.credit_ok_r == u_mutant.credit_ok_r &&
      u_gold.lag_r == u_mutant.lag_r;

  // Environment. Both copies power up alike outside the FIFOs, whose entries and pointers only
  // matter after the reset. The one rule kept is the aligner's: it admits an RE only in phase 1
  // of its slot grid, so admissions are a slot apart. The crowd task lets them come two cycles
  // apart instead.
  m_start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  m_same_power_up :
  assume property (@(posedge i_clk) started_r ||
    (same_line && same_rest && u_gold.tap_r == u_mutant.tap_r));

  m_watch_held :
  assume property (@(posedge i_clk) i_watch_slot == watch_slot_r);

`ifndef LCW_ADMIT_CROWDED
  m_admission_grid :
  assume property (@(posedge i_clk) !i_rst_n || !i_adm.valid || grid_r == ADM_PHASE);
`else
  m_admission_apart :
  assume property (@(posedge i_clk) !i_rst_n || !i_adm.valid || !u_gold.line_r[0]);
`endif

  // Every output equal in every cycle
  a_same_outputs :
  assert property (@(posedge i_clk) gold == mutant);

  // Helper invariants. Outside the FIFOs the copies are equal, and the valid line holds one bit
  // per admission, on the grid. Each FIFO holds exactly the records of its window of the valid
  // line, which is never more than the unchanged depth, so the two copies hold the same count
  // and the same records from their read pointers on, although their pointers wrap at different
  // depths. m05.sby says which prove task shows which of them.
`ifndef LCW_ADMIT_CROWDED
  a_same_line :
  assert property (@(posedge i_clk) !started_r || same_line);

  a_grid_known :
  assert property (@(posedge i_clk) !started_r || (grid_r != 2'd3 && u_gold.grid_r == grid_r));

  for (genvar bit_index = 0; bit_index < LINE_N; bit_index++) begin : g_line
    a_line_on_grid :
    assert property (@(posedge i_clk) !started_r || !u_gold.line_r[bit_index] ||
      32'(grid_r) == (bit_index + 2) % SLOT_CYCLES);
  end

  a_same_rest :
  assert property (@(posedge i_clk) same_rest);

  for (genvar tap = 0; tap < TAP_N; tap++) begin : g_fifo
    localparam int unsigned LOW = window_low(tap);
    localparam int unsigned HIGH = window_high(tap);
    localparam int unsigned GOLD_N = gold_depth(tap);
    localparam int unsigned MUTANT_N = mutant_depth(tap);

    logic      [ COUNT_W-1:0] count;
    logic      [ COUNT_W-1:0] gold_rd;
    logic      [ COUNT_W-1:0] gold_wr;
    logic      [ COUNT_W-1:0] mutant_rd;
    logic      [ COUNT_W-1:0] mutant_wr;
    lcw_slot_t [  GOLD_N-1:0] gold_entry;
    lcw_slot_t [MUTANT_N-1:0] mutant_entry;
    logic      [  GOLD_N-1:0] gold_used;
    logic      [MUTANT_N-1:0] mutant_used;
    logic                     gold_push;
    logic                     mutant_push;
    logic                     mutant_pop;

    always_comb begin
      count = '0;
      for (int j = LOW; j <= HIGH; j++) begin
        count = count + COUNT_W'(u_gold.line_r[j]);
      end
    end

    assign gold_rd     = COUNT_W'(u_gold.g_tap[tap].rd_ptr_r);
    assign gold_wr     = COUNT_W'(u_gold.g_tap[tap].wr_ptr_r);
    assign mutant_rd   = COUNT_W'(u_mutant.g_tap[tap].rd_ptr_r);
    assign mutant_wr   = COUNT_W'(u_mutant.g_tap[tap].wr_ptr_r);
    assign gold_push   = u_gold.g_tap[tap].push;
    assign mutant_push = u_mutant.g_tap[tap].push;
    assign mutant_pop  = u_mutant.tap_pop[tap];

    // Entries copied out one by one
    always_comb begin
      for (int i = 0; i < GOLD_N; i++) begin
        gold_entry[i] = u_gold.g_tap[tap].entry_r[i];
      end
      for (int i = 0; i < MUTANT_N; i++) begin
        mutant_entry[i] = u_mutant.g_tap[tap].entry_r[i];
      end
    end

    // Slots between the read and the write pointer, or all of them when full
    always_comb begin
      for (int j = 0; j < GOLD_N; j++) begin
        if (count == COUNT_W'(GOLD_N)) begin
          gold_used[j] = 1'b1;
        end else if (gold_rd <= gold_wr) begin
          gold_used[j] = gold_rd <= COUNT_W'(j) && COUNT_W'(j) < gold_wr;
        end else begin
          gold_used[j] = gold_rd <= COUNT_W'(j) || COUNT_W'(j) < gold_wr;
        end
      end
      for (int m = 0; m < MUTANT_N; m++) begin
        if (count == COUNT_W'(MUTANT_N)) begin
          mutant_used[m] = 1'b1;
        end else if (mutant_rd <= mutant_wr) begin
          mutant_used[m] = mutant_rd <= COUNT_W'(m) && COUNT_W'(m) < mutant_wr;
        end else begin
          mutant_used[m] = mutant_rd <= COUNT_W'(m) || COUNT_W'(m) < mutant_wr;
        end
      end
    end

    // Both write pointers run count places ahead of their read pointers, modulo their depths,
    // and every used slot holds a record
    logic pointers_ok;
    logic valid_ok;

    assign pointers_ok =
        gold_rd < COUNT_W'(GOLD_N) && gold_wr < COUNT_W'(GOLD_N) &&
        mutant_rd < COUNT_W'(MUTANT_N) && mutant_wr < COUNT_W'(MUTANT_N) &&
        count <= COUNT_W'(GOLD_N) &&
        gold_wr == ((gold_rd + count >= COUNT_W'(GOLD_N)) ?
            gold_rd + count - COUNT_W'(GOLD_N) : gold_rd + count) &&
        mutant_wr == ((mutant_rd + count >= COUNT_W'(MUTANT_N)) ?
            mutant_rd + count - COUNT_W'(MUTANT_N) : mutant_rd + count);

    always_comb begin
      valid_ok = 1'b1;
      for (int j = 0; j < GOLD_N; j++) begin
        valid_ok = valid_ok && (!gold_used[j] || gold_entry[j].valid);
      end
      for (int m = 0; m < MUTANT_N; m++) begin
        valid_ok = valid_ok && (!mutant_used[m] || mutant_entry[m].valid);
      end
    end

    // Slots of the mutant in use, and for each the slot of the unchanged FIFO that was written
    // with it. Keeping the pairing in registers lets the record check go without arithmetic.
    logic [MUTANT_N-1:0]              used_r;
    logic [MUTANT_N-1:0][COUNT_W-1:0] pair_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        used_r <= '0;
      end else begin
        for (int m = 0; m < MUTANT_N; m++) begin
          if (mutant_push && mutant_wr == COUNT_W'(m)) begin
            used_r[m] <= 1'b1;
          end else if (mutant_pop && mutant_rd == COUNT_W'(m)) begin
            used_r[m] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int m = 0; m < MUTANT_N; m++) begin
        if (mutant_push && mutant_wr == COUNT_W'(m)) begin
          pair_r[m] <= gold_wr;
        end
      end
    end

    // Pairing of each slot: in use while it lies within count places of the read pointer, and
    // paired with the slot as far from the other read pointer. What the record check needs of it:
    // partners within the unchanged FIFO, the heads paired, and no partner in use written over.
    // Records of each slot: the same as its partner.
    logic [MUTANT_N-1:0] pairing_ok;
    logic [MUTANT_N-1:0] record_ok;

    always_comb begin
      lcw_slot_t partner_entry;
      for (int m = 0; m < MUTANT_N; m++) begin
        pairing_ok[m] = (!used_r[m] || pair_r[m] < COUNT_W'(GOLD_N)) &&
            (mutant_rd != COUNT_W'(m) || !mutant_pop || (used_r[m] && pair_r[m] == gold_rd)) &&
            (!used_r[m] || !gold_push || pair_r[m] != gold_wr ||
             (mutant_pop && mutant_rd == COUNT_W'(m)));

        partner_entry = gold_entry[0];
        for (int j = 1; j < GOLD_N; j++) begin
          if (pair_r[m] == COUNT_W'(j)) begin
            partner_entry = gold_entry[j];
          end
        end
        record_ok[m] = !used_r[m] || mutant_entry[m] == partner_entry;
      end
    end

    // The watched slot alone does the arithmetic
    logic               watched_used;
    logic [COUNT_W-1:0] watched_pair;
    logic [COUNT_W-1:0] watched_offset;
    logic [COUNT_W-1:0] watched_partner;
    logic               watched_pairing_ok;

    always_comb begin
      watched_used = 1'b0;
      watched_pair = '0;
      watched_pairing_ok = 1'b1;
      for (int m = 0; m < MUTANT_N; m++) begin
        if (watch_slot_r == COUNT_W'(m)) begin
          watched_used = used_r[m];
          watched_pair = pair_r[m];
          watched_pairing_ok = pairing_ok[m];
        end
      end

      if (watch_slot_r >= mutant_rd) begin
        watched_offset = watch_slot_r - mutant_rd;
      end else begin
        watched_offset = watch_slot_r + COUNT_W'(MUTANT_N) - mutant_rd;
      end
      watched_partner = gold_rd + watched_offset;
      if (watched_partner >= COUNT_W'(GOLD_N)) begin
        watched_partner = watched_partner - COUNT_W'(GOLD_N);
      end

      if (watch_slot_r < COUNT_W'(MUTANT_N)) begin
        watched_pairing_ok = watched_pairing_ok && watched_used == (watched_offset < count) &&
            (!watched_used || watched_pair == watched_partner);
      end
    end

    a_pointers :
    assert property (@(posedge i_clk) !started_r || pointers_ok);

    a_ranges :
    assert property (@(posedge i_clk) !started_r ||
      (gold_rd < COUNT_W'(GOLD_N) && mutant_rd < COUNT_W'(MUTANT_N)));

    a_valid :
    assert property (@(posedge i_clk) !started_r || valid_ok);

    a_same_valid :
    assert property (@(posedge i_clk) !started_r ||
      u_gold.tap_r[tap].valid == u_mutant.tap_r[tap].valid);

    // The last tap loads the output, past the end of the valid line
    if (tap < TAP_N - 1) begin : g_valid
      localparam int unsigned LINE_BIT = tap_ofs(tap) - 2;

      a_tap_valid :
      assert property (@(posedge i_clk) !started_r ||
        u_gold.tap_r[tap].valid == u_gold.line_r[LINE_BIT]);
    end

    a_pairing_watched :
    assert property (@(posedge i_clk) !started_r || watched_pairing_ok);

    a_pairing :
    assert property (@(posedge i_clk) !started_r || pairing_ok == '1);

    a_record :
    assert property (@(posedge i_clk) !started_r || record_ok == '1);

    a_same_tap :
    assert property (@(posedge i_clk) !started_r || u_gold.tap_r[tap] == u_mutant.tap_r[tap]);
  end
`endif

  // Reachability: the read pointers part once the unchanged FIFO wraps, and a record still leaves
  // both at the same time
  c_pointers_part :
  cover property (@(posedge i_clk) i_rst_n && gold.tap_top.valid &&
    32'(u_gold.g_tap[1].rd_ptr_r) != 32'(u_mutant.g_tap[1].rd_ptr_r));

endmodule
