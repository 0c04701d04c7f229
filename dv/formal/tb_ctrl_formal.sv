// Random run of the controller's proof harness, so that its properties also run in simulation
module tb_ctrl_formal;
  import lcw_pkg::*;

  // The proof's three credits, but every context of the package, which the proof reduces
  localparam int unsigned CREDITS = 3;
  localparam int unsigned CONTEXTS = CTX_N;
  localparam int unsigned CYCLES = 20000;

  logic                       i_clk = 1'b0;
  logic                       i_rst_n;
  logic                       i_desc_valid;
  lcw_desc_t                  i_desc;
  logic                       i_flush_req;
  lcw_slot_t                  i_adm;
  logic                       i_credit_return;
  logic        [CREDIT_W-1:0] i_buf_free;
  logic                       i_llr_stall;
  logic                       i_grp_written;
  logic        [   CTX_W-1:0] i_grp_written_ctx;
  logic                       i_grp_written_last;

  int unsigned                seen_llr;
  int unsigned                seen_done;
  int unsigned                seen_flush;
  int unsigned                seen_lag;
  int unsigned                seen_beats         [LLR_BEAT_N];
  int unsigned                seen_behind        [LLR_BEAT_N];
  int unsigned                stall_pct;
  int unsigned                stall_left;

  lcw_ctrl_formal #(
      .CREDITS (CREDITS),
      .CONTEXTS(CONTEXTS)
  ) u_harness (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_desc_valid      (i_desc_valid),
      .i_desc            (i_desc),
      .i_flush_req       (i_flush_req),
      .i_adm             (i_adm),
      .i_credit_return   (i_credit_return),
      .i_buf_free        (i_buf_free),
      .i_llr_stall       (i_llr_stall),
      .i_grp_written     (i_grp_written),
      .i_grp_written_ctx (i_grp_written_ctx),
      .i_grp_written_last(i_grp_written_last)
  );

  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = ~i_clk;
  end

  // Any descriptor the register unit lets through, so every modulation code is 0 to 4
  function automatic lcw_desc_t random_desc();
    lcw_desc_t desc;
    for (int b = 0; b < $bits(lcw_desc_t); b++) begin
      desc[b] = 1'($urandom);
    end
    for (int layer = 0; layer < LAYER_N; layer++) begin
      desc.mods[layer] = lcw_mod_e'($urandom_range(32'(MOD_QAM1024)));
    end

    // Most random jobs are one beat, so a third are made rank-4 jobs of two or three beats
    if ($urandom_range(2) == 0) begin
      desc.mode = MODE_SU;
      desc.rank_m1 = 2'd3;
      desc.mods = {LAYER_N{$urandom_range(1) == 0 ? MOD_QAM256 : MOD_QAM1024}};
    end
    return desc;
  endfunction

  // Beats of a held context's job, counting one allocated in this cycle
  function automatic int unsigned owned_beats(logic [CTX_W-1:0] ctx);
    if (u_harness.alloc_valid && u_harness.alloc_ctx == ctx) begin
      return int'(u_harness.desc_beats_r);
    end
    return int'(u_harness.beats_r[ctx]);
  endfunction

  // A random context among those held, or none. For an admission, only a context whose beat
  // count the credit-ok bits allowed two cycles back.
  function automatic logic pick_owned(output logic [CTX_W-1:0] ctx, input logic for_admission);
    logic [CONTEXTS-1:0] owned;
    logic [CTX_W-1:0] pick;
    int unsigned start;
    int unsigned beats;
    owned = u_harness.owned_now;
    start = $urandom_range(CONTEXTS - 1);
    ctx   = '0;
    for (int step = 0; step < CONTEXTS; step++) begin
      pick  = CTX_W'((start + step) % CONTEXTS);
      beats = owned_beats(pick);
      if (owned[pick] && (!for_admission || (beats != 0 && u_harness.credit_ok_r2[beats-1]))) begin
        ctx = pick;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic idle_inputs();
    i_desc_valid = 1'b0;
    i_desc = '0;
    i_flush_req = 1'b0;
    i_adm = '0;
    i_credit_return = 1'b0;
    i_buf_free = CREDIT_W'(CREDITS);
    i_llr_stall = 1'b0;
    i_grp_written = 1'b0;
    i_grp_written_ctx = '0;
    i_grp_written_last = 1'b0;
  endtask

  task automatic reset_for(int unsigned cycles);
    idle_inputs();
    i_rst_n = 1'b0;
    repeat (cycles) @(negedge i_clk);
    i_rst_n = 1'b1;
    stall_pct = $urandom_range(3) * 10;
    stall_left = 0;
  endtask

  // Inputs for one cycle, set at the falling edge from the harness's registered state
  task automatic drive_cycle();
    logic                    flush_now;
    logic        [CTX_W-1:0] ctx;
    int unsigned             low;

    idle_inputs();

    if (!u_harness.flush_was_r && u_harness.flush_left_r == '0 && $urandom_range(299) == 0) begin
      i_flush_req = 1'b1;
      seen_flush++;
    end
    flush_now = i_flush_req || u_harness.flush_left_r != '0;

    if ($urandom_range(9) < 3) begin
      i_desc_valid = 1'b1;
      i_desc = random_desc();
    end

    // The aligner's decision two cycles back, from the harness's history of credit-ok and flush
    if (!flush_now && u_harness.grid_r == u_harness.ADM_PHASE &&
        !u_harness.flush_r1 && !u_harness.flush_r2 && $urandom_range(
            9
        ) < 8 && pick_owned(
            ctx, 1'b1
        )) begin
      for (int b = 0; b < $bits(lcw_slot_t); b++) begin
        i_adm[b] = 1'($urandom);
      end
      i_adm.valid = 1'b1;
      i_adm.ctx   = ctx;
    end

    if (!flush_now && u_harness.held_r != '0 && $urandom_range(9) < 3) begin
      i_credit_return = 1'b1;
    end

    // Stalled beat cycles, single and in runs
    if (stall_left != 0) begin
      stall_left--;
      i_llr_stall = 1'b1;
    end else if ($urandom_range(99) < stall_pct) begin
      i_llr_stall = 1'b1;
      if ($urandom_range(19) == 0) begin
        stall_left = $urandom_range(40);
      end
    end

    if (flush_now) begin
      low = CREDITS - int'(u_harness.held_r);
      i_buf_free = CREDIT_W'($urandom_range(CREDITS, low));
    end else begin
      i_buf_free = CREDIT_W'($urandom);
    end

    if ($urandom_range(9) < 2 && pick_owned(ctx, 1'b0)) begin
      i_grp_written = 1'b1;
      i_grp_written_ctx = ctx;
      i_grp_written_last = $urandom_range(3) == 0;
    end else if ($urandom_range(9) == 0) begin
      i_grp_written = 1'b1;
      i_grp_written_ctx = CTX_W'($urandom);
    end
  endtask

  always @(posedge i_clk) begin
    if (i_rst_n && u_harness.tap_llr.valid) begin
      seen_llr <= seen_llr + 1;
    end
    if (i_rst_n && u_harness.job_done) begin
      seen_done <= seen_done + 1;
    end
    if (i_rst_n && u_harness.lag_r != '0 && u_harness.held_r == '0 && !u_harness.credit_ok[2]) begin
      seen_lag <= seen_lag + 1;
    end
    if (i_rst_n && u_harness.adm_take) begin
      seen_beats[u_harness.adm_beats-1] <= seen_beats[u_harness.adm_beats-1] + 1;
      if (32'(u_harness.lag_r2) == LLR_BEAT_N - 32'(u_harness.adm_beats)) begin
        seen_behind[u_harness.adm_beats-1] <= seen_behind[u_harness.adm_beats-1] + 1;
      end
    end
  end

  initial begin
    seen_llr = 0;
    seen_done = 0;
    seen_flush = 0;
    seen_lag = 0;

    seen_beats = '{0, 0, 0};
    seen_behind = '{0, 0, 0};

    reset_for(3);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if ($urandom_range(4999) == 0) begin
        reset_for(2 + $urandom_range(2));
      end
      drive_cycle();
      @(negedge i_clk);
    end

    $display("%0d records at the LLR tap, %0d jobs done, %0d flushes, %0d cycles held by the lag",
             seen_llr, seen_done, seen_flush, seen_lag);
    $display("admissions of 1, 2 and 3 beats: %0d, %0d, %0d, at their lag limit: %0d, %0d, %0d",
             seen_beats[0], seen_beats[1], seen_beats[2], seen_behind[0], seen_behind[1],
             seen_behind[2]);
    if (seen_llr < CYCLES / 20 || seen_done < 100 || seen_flush < 10 || seen_lag < 100) begin
      $display("TEST FAILED: too little traffic");
      $fatal(1);
    end
    for (int beat = 0; beat < LLR_BEAT_N; beat++) begin
      if (seen_beats[beat] < 100 || seen_behind[beat] < 10) begin
        $display("TEST FAILED: too few admissions of %0d-beat REs", beat + 1);
        $fatal(1);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
