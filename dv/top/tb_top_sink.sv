// LLR stream sink with random TREADY, long stalls and sparse single-cycle refusals
module tb_top_sink (
    input  logic i_clk,
    output logic o_tready
);

  localparam int BURST_MAX = 6;
  localparam int BURST_GAP_MAX = 40;

  int   ready_pct;
  int   stall_len;
  int   stall_left;
  int   run_left;
  int   sparse_quiet;
  int   burst_left;
  int   gap_left;
  bit   hold;
  bit   sparse_low;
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
  end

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
    ready_q <= stall_left == 0 && !sparse_low && $urandom_range(99) < ready_pct;
  end

endmodule
