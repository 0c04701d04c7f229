// Random run of the packer's proof harness, so that its properties also run in simulation
module tb_pack_formal;
  import lcw_pkg::*;

  localparam int unsigned CREDITS = OUTBUF_N;
  localparam int unsigned IDX_W = 7;
  localparam int unsigned CYCLES = 40000;

  logic                    i_clk;
  logic                    i_rst_n;
  logic                    i_flush;
  lcw_desc_t   [CTX_N-1:0] i_ctx;
  lcw_slot_t               i_tap;
  lcw_llrs_t               i_llrs;
  logic                    i_llr_tready;
  logic        [IDX_W-1:0] i_watch;

  int unsigned             seen_groups;
  int unsigned             seen_closing;
  int unsigned             seen_flush;
  int unsigned             seen_two_beat;
  int unsigned             seen_three_beat;
  int unsigned             seen_late;
  logic        [      1:0] phase;
  int unsigned             job_left;
  logic        [ RE_W-1:0] job_re;
  int unsigned             stall_left;
  int unsigned             seen_timed;
  int unsigned             seen_full;
  logic                    smooth;

  lcw_pack_formal #(
      .CREDITS(CREDITS),
      .IDX_W  (IDX_W)
  ) u_harness (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_ctx       (i_ctx),
      .i_tap       (i_tap),
      .i_llrs      (i_llrs),
      .i_llr_tready(i_llr_tready),
      .i_watch     (i_watch)
  );

  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = ~i_clk;
  end

  // A descriptor that passes the commit checks, random in every field the packer reads, and
  // often a rank-4 job of three-beat groups
  function automatic lcw_desc_t random_desc();
    lcw_desc_t desc;
    for (int b = 0; b < $bits(lcw_desc_t); b++) begin
      desc[b] = 1'($urandom);
    end
    for (int layer = 0; layer < LAYER_N; layer++) begin
      desc.mods[layer] = lcw_mod_e'($urandom_range(MOD_QAM1024));
    end
    case ($urandom_range(
        3
    ))
      0: desc.mode = MODE_SU;
      1: begin
        desc.mode = MODE_SU;
        desc.rank_m1 = 2'd3;
        for (int layer = 0; layer < LAYER_N; layer++) begin
          desc.mods[layer] = lcw_mod_e'($urandom_range(MOD_QAM1024, MOD_QAM256));
        end
      end
      2: begin
        desc.mode = MODE_MU;
        desc.rank_m1 = 2'($urandom_range(3, 1));
        desc.wanted = 2'($urandom_range(int'(desc.rank_m1)));
      end
      default: begin
        desc.mode = MODE_SFBC;
        desc.rank_m1 = 2'd1;
      end
    endcase
    return desc;
  endfunction

  function automatic logic pick_free(output logic [CTX_W-1:0] ctx);
    int unsigned start;
    start = $urandom_range(CTX_N - 1);
    ctx   = '0;
    for (int step = 0; step < CTX_N; step++) begin
      if (!u_harness.owned_r[(start+step)%CTX_N]) begin
        ctx = CTX_W'((start + step) % CTX_N);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic idle_inputs();
    i_flush = 1'b0;
    i_tap   = '0;
    for (int b = 0; b < $bits(lcw_llrs_t); b++) begin
      i_llrs[b] = 1'($urandom);
    end
  endtask

  task automatic reset_for(int unsigned cycles);
    idle_inputs();
    i_rst_n = 1'b0;
    i_llr_tready = 1'b0;
    job_left = 0;
    repeat (cycles) @(negedge i_clk);
    i_rst_n = 1'b1;
    phase   = 2'($urandom_range(PHASE_N - 1));
  endtask

  // Inputs for one cycle, set at the falling edge from the harness's registered state
  task automatic drive_cycle();
    logic [CTX_W-1:0] ctx;
    logic             can_flush;

    idle_inputs();

    can_flush = u_harness.rst_n_hist_r[0] && !u_harness.flush_r && u_harness.flush_left_r == '0;
    if (u_harness.flush_left_r != '0) begin
      i_flush = 1'b1;
    end else if (can_flush && !smooth && $urandom_range(399) == 0) begin
      i_flush = 1'b1;
      seen_flush++;
    end
    if (i_flush) begin
      job_left = 0;
    end

    if (!u_harness.watch_in_r) begin
      i_watch = u_harness.in_idx_r;
    end

    // Contexts not held may change at any time
    for (int c = 0; c < CTX_N; c++) begin
      if (!u_harness.owned_r[c] && $urandom_range(19) == 0) begin
        i_ctx[c] = random_desc();
      end
    end

    if (!i_flush && u_harness.rst_n_hist_r[0] && u_harness.grid_r == phase &&
        u_harness.held_r < CREDIT_W'(CREDITS) && $urandom_range(
            9
        ) < 7) begin
      if (u_harness.in_open_r && job_left != 0) begin
        ctx = u_harness.in_ctx_r;
      end else if (pick_free(ctx)) begin
        i_ctx[ctx] = random_desc();
        job_left   = $urandom_range(6, 1);
        job_re     = '0;
      end else begin
        job_left = 0;
      end
      if (job_left != 0) begin
        for (int b = 0; b < $bits(lcw_slot_t); b++) begin
          i_tap[b] = 1'($urandom);
        end
        i_tap.valid = 1'b1;
        i_tap.ctx = ctx;
        i_tap.re_index = job_re;
        i_tap.job_last = job_left == 1;
        i_tap.err = $urandom_range(9) == 0;
        i_tap.fill = i_tap.job_last && i_tap.err && $urandom_range(1) == 0;
        job_re++;
        job_left--;
      end
    end

    if (smooth) begin
      i_llr_tready = 1'b1;
    end else if (stall_left != 0) begin
      stall_left--;
      i_llr_tready = 1'b0;
    end else if ($urandom_range(999) == 0) begin
      stall_left   = $urandom_range(600, 10);
      i_llr_tready = 1'b0;
    end else begin
      i_llr_tready = $urandom_range(9) < 7;
    end
  endtask

  always @(posedge i_clk) begin
    if (u_harness.beat_take && u_harness.out_closing) begin
      seen_closing <= seen_closing + 1;
    end
    if (u_harness.held_r == CREDIT_W'(CREDITS) && u_harness.buf_free == '0) begin
      seen_full <= seen_full + 1;
    end
    if (u_harness.smooth_r && u_harness.watch_in_r && u_harness.watch_age_r == LAT_PACK) begin
      seen_timed <= seen_timed + 1;
    end
    if (u_harness.beat_take && u_harness.watched && u_harness.out_eog) begin
      seen_groups <= seen_groups + 1;
      if (u_harness.out_beat_r != '0) begin
        seen_two_beat <= seen_two_beat + 1;
      end
      if (u_harness.out_beat_r == 2'd2) begin
        seen_three_beat <= seen_three_beat + 1;
      end
    end
    if (u_harness.watched && u_harness.out_beat_r == '0 && !u_harness.stall_r &&
        u_harness.watch_age_r > u_harness.watch_due) begin
      seen_late <= seen_late + 1;
    end
  end

  initial begin
    seen_groups = 0;
    seen_closing = 0;
    seen_flush = 0;
    seen_two_beat = 0;
    seen_three_beat = 0;
    seen_late = 0;
    stall_left = 0;
    seen_timed = 0;
    seen_full = 0;
    smooth = 1'b1;
    i_watch = '0;
    for (int c = 0; c < CTX_N; c++) begin
      i_ctx[c] = random_desc();
    end
    reset_for(3);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Every 4000 cycles a reset, then either no backpressure and no flush, or both at random
      if (cycle % 4000 == 3999 || $urandom_range(9999) == 0) begin
        reset_for(2 + $urandom_range(2));
        smooth = $urandom_range(3) == 0;
      end
      drive_cycle();
      @(negedge i_clk);
    end

    $display("%0d watched groups out (%0d of two or three beats, %0d of three, %0d timed)",
             seen_groups, seen_two_beat, seen_three_beat, seen_timed);
    $display("%0d closing beats, %0d flushes, %0d late groups straight after the one before",
             seen_closing, seen_flush, seen_late);
    $display("%0d cycles with the output buffer full", seen_full);
    if (seen_groups < CYCLES / 40 || seen_two_beat < 100 || seen_three_beat < 100 ||
        seen_timed < 100 || seen_closing < 10 || seen_flush < 20 || seen_full < 10 ||
        seen_late < 100) begin
      $display("TEST FAILED: too little traffic");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
