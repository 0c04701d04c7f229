// Per-RE delay line of the priors on gated registers
//
// The line follows lcw_chyp_delay with a window of three cycles. Each
// register has its own clock gate, opened only when an RE of a prior job
// moves in, and an ungated flag line beside it zeroes the output for every
// other RE, so a closed gate's stale contents never leave the unit.
module lcw_chyp_apr_delay
  import lcw_pkg::*;
#(
    parameter int unsigned SRC_END = 0,
    parameter int unsigned DST = 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_test_en,
    input  logic     [LAT_CHYP:0] i_vld,
    input  logic                  i_on,
    input  lcw_apr_t              i_apr,
    output lcw_apr_t              o_apr
);

  localparam int unsigned WINDOW = 3;
  localparam int unsigned STEP_N = (DST + WINDOW + 2 > SRC_END + 6) ?
      (DST + WINDOW + 2 - SRC_END - 6 + 2) / 3 : 0;
  localparam bit ALIGNED = SRC_END + 3 * STEP_N + 1 <= DST;
  localparam int unsigned REG_N = ALIGNED ? STEP_N + 1 : (DST - 1 - SRC_END + 2) / 3 + 1;

  function automatic int unsigned load_cycle(int unsigned index);
    return (!ALIGNED && index == REG_N - 1) ? DST - 1 : SRC_END + 3 * index;
  endfunction

  logic [REG_N-1:0] on_r;
  lcw_apr_t [REG_N-1:0] apr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      on_r <= '0;
    end else begin
      for (int unsigned m = 0; m < REG_N; m++) begin
        if (i_vld[load_cycle(m)]) begin
          on_r[m] <= (m == 0) ? i_on : on_r[(m==0)?0 : m-1];
        end
      end
    end
  end

  for (genvar m = 0; m < REG_N; m++) begin : g_line
    logic load;
    logic apr_clk;

    if (m == 0) begin : g_first
      assign load = i_vld[load_cycle(0)] && i_on;
    end else begin : g_next
      assign load = i_vld[load_cycle(m)] && on_r[m-1];
    end

    lcw_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (load),
        .i_test_en(i_test_en),
        .o_gclk   (apr_clk)
    );

    lcw_apr_t apr_q;

    // The load stays qualified, because the test enable opens the gate in
    // every cycle and the line must still hold for a slot
    always_ff @(posedge apr_clk) begin
      if (load) begin
        apr_q <= (m == 0) ? i_apr : apr_r[(m==0)?0 : m-1];
      end
    end

    assign apr_r[m] = apr_q;
  end

  assign o_apr = on_r[REG_N-1] ? apr_r[REG_N-1] : '0;

`ifndef SYNTHESIS
  if (DST <= SRC_END || DST > LAT_CHYP + 1) begin : g_bad_span
    $error("lcw_chyp_apr_delay: cycle span %0d to %0d not supported", SRC_END, DST);
  end

  // Nothing but zeros leaves for an RE without priors
  a_off_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !on_r[REG_N-1] |-> o_apr == '0);
`endif

endmodule
