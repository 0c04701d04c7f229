// Priors of the combining datapath
//
// The even RE's priors score x1 and the odd RE's x2, both at position 0. We hold an RE's priors
// in two registers in turn, each loaded once per slot and read in the three cycles after, which
// the combining datapath's one RE per slot allows. From them come each side's penalty table of
// the 32 PAM slots and the own priors of its label bits, each in the cycle the minimum trees
// take them. Every register sits on a clock that opens only for REs of prior jobs, and the
// ungated side flags zero whatever they hold for an RE without priors.
module lcw_llr_prior
  import lcw_pkg::*;
#(
    localparam int unsigned VAL_N   = PAM_MAX,
    localparam int unsigned LABEL_N = BIT_N / DIM_N
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_test_en,
    input  logic                               i_flush,
    // The next cycle starts a combining RE of a prior job
    input  logic                               i_early,
    input  logic                               i_start,
    input  logic                               i_job_apr,
    input  logic                               i_even_apr,
    input  logic                               i_odd_apr,
    input  logic      [BIT_N-1:0]              i_even_nz,
    input  logic      [BIT_N-1:0]              i_even_neg,
    input  lcw_pen_t  [BIT_N-1:0]              i_even_pen,
    input  logic      [BIT_N-1:0]              i_odd_nz,
    input  logic      [BIT_N-1:0]              i_odd_neg,
    input  lcw_pen_t  [BIT_N-1:0]              i_odd_pen,
    // Modulations one and four cycles after the start
    input  lcw_mod_e                           i_x2_mod,
    input  lcw_mod_e                           i_x1_mod,
    // x2's penalties two cycles after the start and its own priors three after, x1's at five and
    // six
    output lcw_penv_t [DIM_N-1:0][  VAL_N-1:0] o_x2_pen,
    output logic      [DIM_N-1:0][LABEL_N-1:0] o_x2_nz,
    output logic      [DIM_N-1:0][LABEL_N-1:0] o_x2_neg,
    output lcw_pen_t  [DIM_N-1:0][LABEL_N-1:0] o_x2_prior_pen,
    output lcw_penv_t [DIM_N-1:0][  VAL_N-1:0] o_x1_pen,
    output logic      [DIM_N-1:0][LABEL_N-1:0] o_x1_nz,
    output logic      [DIM_N-1:0][LABEL_N-1:0] o_x1_neg,
    output lcw_pen_t  [DIM_N-1:0][LABEL_N-1:0] o_x1_prior_pen
);

  localparam int unsigned HOLD_B = 3;
  localparam int unsigned X2_TABLE = 1;
  localparam int unsigned X1_TABLE = 4;
  localparam int unsigned X2_OWN = 3;
  localparam int unsigned X1_OWN = 6;

  typedef struct packed {
    logic [BIT_N-1:0] nz;
    logic [BIT_N-1:0] neg;
    lcw_pen_t [BIT_N-1:0] pen;
  } pos_apr_t;

  typedef struct packed {
    pos_apr_t even;
    pos_apr_t odd;
  } side_apr_t;

  typedef lcw_penv_t [DIM_N-1:0][VAL_N-1:0] pen_table_t;

  // Penalty of every PAM slot in each dimension, bit b = 2i + d of the position being label bit
  // c_i of dimension d
  function automatic pen_table_t pen_table(lcw_mod_e mod, logic [BIT_N-1:0] neg,
                                           lcw_pen_t [BIT_N-1:0] pen);
    pen_table_t result;
    logic [DIM_BIT_N-1:0] dim_neg;
    lcw_pen_t [DIM_BIT_N-1:0] dim_pen;
    for (int dim = 0; dim < int'(DIM_N); dim++) begin
      for (int index = 0; index < int'(DIM_BIT_N); index++) begin
        dim_neg[index] = neg[DIM_N*index+dim];
        dim_pen[index] = pen[DIM_N*index+dim];
      end
      for (int slot = 0; slot < int'(VAL_N); slot++) begin
        result[dim][slot] =
            pam_penalty(mod, lcw_sym_t'(2 * slot - int'(VAL_N) + 1), dim_neg, dim_pen);
      end
    end
    return result;
  endfunction

  // Run and side lines
  logic apr_in_r;
  logic [X1_TABLE:1] apr_run_r;
  logic [X1_OWN:1] even_apr_line_r;
  logic [X2_OWN:1] odd_apr_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      apr_in_r <= 1'b0;
      apr_run_r <= '0;
      even_apr_line_r <= '0;
      odd_apr_line_r <= '0;
    end else begin
      apr_in_r <= i_early;
      apr_run_r <= {apr_run_r[X1_TABLE-1:1], i_start && i_job_apr};
      even_apr_line_r <= {even_apr_line_r[X1_OWN-1:1], i_start && i_even_apr};
      odd_apr_line_r <= {odd_apr_line_r[X2_OWN-1:1], i_start && i_odd_apr};
    end
  end

  // Holds and tables. The holds keep their load enables behind the gates, because the test
  // enable opens every gate and a hold must keep its RE for three cycles.
  side_apr_t prior_nxt;
  side_apr_t prior_a;
  pos_apr_t prior_b;
  pen_table_t pen_odd_r;
  pen_table_t pen_even_r;
  logic prior_a_clk;
  logic prior_b_clk;
  logic pen_odd_clk;
  logic pen_even_clk;

  assign prior_nxt.even.nz  = i_even_nz;
  assign prior_nxt.even.neg = i_even_neg;
  assign prior_nxt.even.pen = i_even_pen;
  assign prior_nxt.odd.nz   = i_odd_nz;
  assign prior_nxt.odd.neg  = i_odd_neg;
  assign prior_nxt.odd.pen  = i_odd_pen;

  lcw_clock_gate u_prior_a_gate (
      .i_clk    (i_clk),
      .i_en     (apr_in_r),
      .i_test_en(i_test_en),
      .o_gclk   (prior_a_clk)
  );

  lcw_clock_gate u_pen_odd_gate (
      .i_clk    (i_clk),
      .i_en     (apr_run_r[X2_TABLE]),
      .i_test_en(i_test_en),
      .o_gclk   (pen_odd_clk)
  );

  lcw_clock_gate u_prior_b_gate (
      .i_clk    (i_clk),
      .i_en     (apr_run_r[HOLD_B]),
      .i_test_en(i_test_en),
      .o_gclk   (prior_b_clk)
  );

  lcw_clock_gate u_pen_even_gate (
      .i_clk    (i_clk),
      .i_en     (apr_run_r[X1_TABLE]),
      .i_test_en(i_test_en),
      .o_gclk   (pen_even_clk)
  );

  always_ff @(posedge prior_a_clk) begin
    if (apr_in_r) begin
      prior_a <= prior_nxt;
    end
  end

  always_ff @(posedge pen_odd_clk) begin
    pen_odd_r <= pen_table(i_x2_mod, prior_a.odd.neg, prior_a.odd.pen);
  end

  always_ff @(posedge prior_b_clk) begin
    if (apr_run_r[HOLD_B]) begin
      prior_b <= prior_a.even;
    end
  end

  always_ff @(posedge pen_even_clk) begin
    pen_even_r <= pen_table(i_x1_mod, prior_b.neg, prior_b.pen);
  end

  // Outputs, zero for a side without priors
  assign o_x2_pen = odd_apr_line_r[X2_TABLE+1] ? pen_odd_r : '0;
  assign o_x1_pen = even_apr_line_r[X1_TABLE+1] ? pen_even_r : '0;

  always_comb begin
    for (int index = 0; index < int'(LABEL_N); index++) begin
      for (int dim = 0; dim < int'(DIM_N); dim++) begin
        o_x2_nz[dim][index] = odd_apr_line_r[X2_OWN] && prior_a.odd.nz[DIM_N*index+dim];
        o_x2_neg[dim][index] = prior_a.odd.neg[DIM_N*index+dim];
        o_x2_prior_pen[dim][index] = prior_a.odd.pen[DIM_N*index+dim];
        o_x1_nz[dim][index] = even_apr_line_r[X1_OWN] && prior_b.nz[DIM_N*index+dim];
        o_x1_neg[dim][index] = prior_b.neg[DIM_N*index+dim];
        o_x1_prior_pen[dim][index] = prior_b.pen[DIM_N*index+dim];
      end
    end
  end

`ifndef SYNTHESIS
  // Each hold is read only in the three cycles after its load
  initial begin
    a_prior_holds :
    assert (X2_TABLE >= 1 && X2_OWN <= PHASE_N && X1_TABLE > HOLD_B && X1_OWN <= HOLD_B + PHASE_N);
  end

  // The first hold's enable, formed a cycle ahead, matches the start
  a_prior_enable_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    apr_in_r == (i_start && i_job_apr));

  // A side without priors never reaches a penalty or an own prior, whatever the gates hold
  a_no_prior :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!odd_apr_line_r[X2_TABLE+1] |-> o_x2_pen == '0) and
    (!odd_apr_line_r[X2_OWN] |-> o_x2_nz == '0) and
    (!even_apr_line_r[X1_TABLE+1] |-> o_x1_pen == '0) and
    (!even_apr_line_r[X1_OWN] |-> o_x1_nz == '0));
`endif

endmodule
