// LLR stream sink with random TREADY and long stalls
module tb_top_sink (
    input  logic i_clk,
    output logic o_tready
);

  int   ready_pct;
  int   stall_len;
  int   stall_left;
  int   run_left;
  bit   hold;
  logic ready_q;

  initial begin
    ready_pct = 100;
    stall_len = 0;
    stall_left = 0;
    run_left = 0;
    hold = 0;
  end

  // Hold takes effect at once, so the sequencer sets it between clock edges
  assign o_tready = ready_q && !hold;

  // A long stall of stall_len cycles follows a run of stall_len to twice that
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
    ready_q <= stall_left == 0 && $urandom_range(99) < ready_pct;
  end

endmodule
