// Enable and gated clock of one clock gate, bound into every lcw_clock_gate for the gating monitor
module tb_top_gate_probe (
    input logic i_clk,
    input logic i_en,
    input logic i_gclk
);

  int id;

  initial id = tb_top_gate_pkg::register($sformatf("%m"));

  // Sampled before the edge's updates, as the gate's latch sees it
  always @(posedge i_clk) tb_top_gate_pkg::enables[id] = i_en;

  // Cleared by the monitor between the edges
  always @(posedge i_gclk) tb_top_gate_pkg::pulses[id] = 1'b1;

endmodule
