// Proof clock, toggling on every step. The unmasked task starts it low, which halves the traces
// that its search has to consider.
module lcw_m21_clock (
    output logic o_clk
);

`ifdef LCW_CLOCK_LOW
  initial o_clk = 1'b0;
`endif

  always @($global_clock) begin
    o_clk <= !o_clk;
  end

endmodule
