// Enable changes in both clock phases against lcw_clock_gate
module tb_clock_gate_check #(
    parameter int CYCLES = 2000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_checks,
    output int   o_errors
);

  logic en;
  logic test_en;
  logic gclk;

  lcw_clock_gate u_dut (
      .i_clk    (i_clk),
      .i_en     (en),
      .i_test_en(test_en),
      .o_gclk   (gclk)
  );

  // Gated edges only at clock edges
  always @(gclk) begin
    if (gclk !== i_clk) begin
      o_errors++;
      $display("clock_gate: gated clock moved to %b while the clock is %b at %0t", gclk, i_clk,
               $time);
    end
  end

  initial begin
    logic enable_seen;

    o_done   = 1'b0;
    o_checks = 0;
    o_errors = 0;
    en       = 1'b0;
    test_en  = 1'b0;

    repeat (CYCLES) begin
      // Low phase sets up the next pulse
      @(negedge i_clk);
      #1;
      en          = ($urandom_range(0, 1) != 0);
      test_en     = ($urandom_range(0, 7) == 0);
      enable_seen = en || test_en;

      // High phase changes must not reach the gated clock
      @(posedge i_clk);
      #1;
      o_checks++;
      if (gclk !== enable_seen) begin
        o_errors++;
        $display("clock_gate: pulse %b, expected %b at %0t", gclk, enable_seen, $time);
      end
      en      = ($urandom_range(0, 1) != 0);
      test_en = ($urandom_range(0, 7) == 0);
    end

    o_done = 1'b1;
  end

endmodule
