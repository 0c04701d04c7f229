// LLR stream sink with random TREADY, long stalls, sparse single-cycle refusals and a one-in-N ready
module tb_top_sink (
    input  logic i_clk,
    input  logic i_tvalid,
    output logic o_tready
);

  localparam int BURST_MAX = 6;
  localparam int BURST_GAP_MAX = 40;
  localparam int PATTERN_QUIET_MIN = 30;
  localparam int PATTERN_QUIET_MAX = 300;
  localparam int PATTERN_GAP_MAX = 4;

  int ready_pct;
  int stall_len;
  int stall_left;
  int run_left;
  int sparse_quiet;
  int burst_left;
  int gap_left;
  bit hold;
  bit sparse_low;
  int pattern_seed;
  bit pattern_run;
  bit pattern_low;
  int pattern_gap;
  int pattern_burst;
  int pattern_low_cycles;
  int unsigned pattern_state;
  int every;
  int every_phase;
  logic ready_q;

  initial begin
    ready_pct = 100;
    stall_len = 0;
    stall_left = 0;
    run_left = 0;
    sparse_quiet = 0;
    burst_left = 0;
    gap_left = 0;
    hold = 0;
    pattern_seed = 0;
    pattern_run = 0;
    pattern_low_cycles = 0;
    every = 0;
    every_phase = 0;
  end

  // The fixed pattern draws from its own generator, so that it is the same in every run with
  // the same seed whatever the block does and whatever the simulator's random order
  function automatic int pattern_draw(int low, int high);
    pattern_state ^= pattern_state << 13;
    pattern_state ^= pattern_state >> 17;
    pattern_state ^= pattern_state << 5;
    return low + int'(pattern_state % unsigned'(high - low + 1));
  endfunction

  // Start the pattern again at the next presented beat
  function automatic void pattern_restart(int seed);
    pattern_seed = seed;
    pattern_run = 0;
    pattern_low_cycles = 0;
  endfunction

  // Hold takes effect at once, so the sequencer sets it between clock edges
  assign o_tready = ready_q && !hold;

  // A long stall of stall_len cycles follows a run of stall_len to twice that. In sparse mode
  // a burst of one to BURST_MAX low cycles follows a quiet run of sparse_quiet to twice that.
  // Half the gaps inside a burst are 0 to 2 cycles, so refusals may touch, the rest up to
  // BURST_GAP_MAX.
  always @(posedge i_clk) begin
    if (stall_len > 0) begin
      if (stall_left > 0) begin
        stall_left--;
        if (stall_left == 0) run_left = stall_len + $urandom_range(stall_len);
      end else if (run_left > 0) begin
        run_left--;
      end else begin
        stall_left = stall_len;
      end
    end else begin
      stall_left = 0;
    end
    sparse_low = 0;
    if (sparse_quiet > 0) begin
      if (gap_left > 0) begin
        gap_left--;
      end else if (burst_left > 0) begin
        sparse_low = 1;
        burst_left--;
        if (burst_left == 0) gap_left = sparse_quiet + $urandom_range(sparse_quiet);
        else if ($urandom_range(1) == 1) gap_left = $urandom_range(2);
        else gap_left = $urandom_range(BURST_GAP_MAX);
      end else begin
        burst_left = 1 + $urandom_range(BURST_MAX - 1);
      end
    end

    // Fixed pattern from the first presented beat: bursts of one to BURST_MAX single low
    // cycles, 0 to PATTERN_GAP_MAX apart, between quiet runs
    pattern_low = 0;
    if (pattern_seed != 0 && !pattern_run && i_tvalid === 1'b1) begin
      pattern_run   = 1;
      pattern_state = unsigned'(pattern_seed);
      pattern_gap   = pattern_draw(PATTERN_QUIET_MIN, PATTERN_QUIET_MAX);
      pattern_burst = 0;
    end
    if (pattern_seed != 0 && pattern_run) begin
      if (pattern_gap > 0) begin
        pattern_gap--;
      end else begin
        if (pattern_burst == 0) pattern_burst = pattern_draw(1, BURST_MAX);
        pattern_low = 1;
        pattern_low_cycles++;
        pattern_burst--;
        pattern_gap = pattern_burst > 0 ? pattern_draw(0, PATTERN_GAP_MAX) :
            pattern_draw(PATTERN_QUIET_MIN, PATTERN_QUIET_MAX);
      end
    end
    // One ready cycle in every, counted from the first presented beat
    if (every == 0 || (every_phase == 0 && i_tvalid !== 1'b1)) every_phase = 0;
    else every_phase = (every_phase + 1) % every;
    ready_q <= stall_left == 0 && !sparse_low && !pattern_low && $urandom_range(99) < ready_pct &&
        (every == 0 || every_phase == every - 1);
  end

endmodule
