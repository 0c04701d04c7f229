// Integrated clock gate
module lcw_clock_gate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);

`ifdef LCW_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_en),
      .SE  (i_test_en),
      .GCLK(o_gclk)
  );
`else
  // Enable latch, open while the clock is low
  logic enable_latch;

  always_latch begin
    if (!i_clk) begin
      enable_latch = i_en || i_test_en;
    end
  end

  assign o_gclk = i_clk && enable_latch;
`endif

endmodule
