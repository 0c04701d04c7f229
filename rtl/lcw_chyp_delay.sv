// Per-RE delay line with one register per slot
//
// An RE's value is captured in the last cycle it is valid (SRC_END cycles
// after the unit's input) and moves on every third cycle, so each register
// holds one RE for a whole slot. The value must be valid in cycles DST to
// DST + WINDOW - 1. When the plain three-cycle steps do not land on that
// window, the last register loads in cycle DST - 1 instead.
module lcw_chyp_delay
  import lcw_pkg::*;
#(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned SRC_END = 0,
    parameter int unsigned DST = 1,
    parameter int unsigned WINDOW = 1
) (
    input  logic              i_clk,
    input  logic [LAT_CHYP:0] i_vld,
    input  logic [ WIDTH-1:0] i_data,
    output logic [ WIDTH-1:0] o_data
);

  // Steps of three cycles up to the first register that holds the window
  localparam int unsigned STEP_N = (DST + WINDOW + 2 > SRC_END + 6) ?
      (DST + WINDOW + 2 - SRC_END - 6 + 2) / 3 : 0;
  localparam bit ALIGNED = SRC_END + 3 * STEP_N + 1 <= DST;
  localparam int unsigned REG_N = ALIGNED ? STEP_N + 1 : (DST - 1 - SRC_END + 2) / 3 + 1;

  function automatic int unsigned load_cycle(int unsigned index);
    return (!ALIGNED && index == REG_N - 1) ? DST - 1 : SRC_END + 3 * index;
  endfunction

  logic [REG_N-1:0][WIDTH-1:0] data_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned m = 0; m < REG_N; m++) begin
      if (i_vld[load_cycle(m)]) begin
        data_r[m] <= (m == 0) ? i_data : data_r[(m==0)?0 : m-1];
      end
    end
  end

  assign o_data = data_r[REG_N-1];

`ifndef SYNTHESIS
  if (DST <= SRC_END || DST > LAT_CHYP + 1 || WINDOW == 0 || WINDOW > 3) begin : g_bad_span
    $error("lcw_chyp_delay: cycle span %0d to %0d not supported", SRC_END, DST);
  end
`endif

endmodule
