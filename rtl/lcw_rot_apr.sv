// Prior path of the rotation unit
//
// An RE's prior group is taken at the tap beside its received vector and is
// moved from LLR order into position order by the record's layer map three
// cycles later. Fourteen 7x16 multipliers convert the magnitudes by the group's
// weight over the next three cycles, and each product is rounded by the weight
// shift one cycle after its multiply, so the last converted prior is ready in
// the cycle the rotated vector leaves. Every register here is clock gated per RE
// of a prior job, and an ungated flag forces the output to zero for other REs
// and for fill REs.
module lcw_rot_apr
  import lcw_pkg::*;
#(
    parameter int unsigned STAGE_OUT = LAT_ROT - 1
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_test_en,
    input  logic                            i_flush,
    input  logic                            i_valid,
    input  logic                            i_apr,
    input  logic                            i_fill,
    input  lcw_mode_e                       i_mode,
    input  logic         [        1:0]      i_rank_m1,
    input  logic         [        1:0]      i_wanted,
    input  lcw_mod_e     [LAYER_N-1:0]      i_mods,
    input  logic         [  POS_N-1:0][1:0] i_layer,
    input  logic         [   WY_W-1:0]      i_wy,
    input  logic         [  WSH_W-1:0]      i_wsh,
    input  lcw_apr_grp_t                    i_grp,
    output lcw_apr_t                        o_apr
);

  localparam int unsigned MUL_N = (LLR_N + PHASE_N - 1) / PHASE_N;
  localparam int unsigned MAG_W = $clog2(PRIOR_MAX + 1);
  localparam int unsigned PROD_W = MAG_W + WY_W;
  localparam int unsigned PAIR_W = $clog2(LLR_N / 2 + BIT_N / 2);
  localparam int unsigned PAIR_N = 2 ** PAIR_W;
  localparam int unsigned COUNT_W = $clog2(2 * BIT_N);

  // A capped weight of 2^7 metric units per LLR unit is the largest there is
  localparam int unsigned PEN_LIMIT = PRIOR_MAX * 2 ** WEIGHT_CAP_E;

  // Stages after the tap: map in 3, operands in 4 to 6, products in 5 to 7,
  // rounding in 6 to 8, output register loaded in 9
  localparam int unsigned STAGE_PEN = STAGE_OUT - PHASE_N;
  localparam int unsigned STAGE_PROD = STAGE_PEN - 1;
  localparam int unsigned STAGE_OPER = STAGE_PROD - 1;
  localparam int unsigned STAGE_MAP = STAGE_OPER - 1;

  typedef struct packed {
    logic valid;
    logic apr;
    logic fill;
  } line_t;

  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [PROD_W-1:0] prod_t;
  typedef lcw_prior_t [1:0] pair_t;
  typedef lcw_prior_t [BIT_N-1:0] window_t;

  // Slot line, ungated
  line_t        [STAGE_OUT:1]             line_r;
  logic         [STAGE_OUT:0]             take;
  logic                                   out_apr_r;

  // Gates
  logic                                   in_clk;
  logic                                   map_clk;
  logic                                   oper_clk;
  logic                                   prod_clk;
  logic                                   pen_clk;
  logic                                   out_clk;

  // Group and record fields from the tap
  lcw_apr_grp_t                           grp_r;
  lcw_mode_e                              mode_r;
  logic         [        1:0]             rank_m1_r;
  logic         [        1:0]             wanted_r;
  lcw_mod_e     [LAYER_N-1:0]             mods_r;
  logic         [LAYER_N-1:0][PAIR_W-1:0] first_nxt;
  logic         [LAYER_N-1:0][PAIR_W-1:0] first_r;
  logic         [  POS_N-1:0][       1:0] layer_r;
  logic         [   WY_W-1:0]             wy_r;
  logic         [  WSH_W-1:0]             wsh_r;

  // Priors in position order, flat index k * BIT_N + b
  pair_t        [ PAIR_N-1:0]             pairs;
  window_t      [LAYER_N-1:0]             window;
  mag_t         [  LLR_N-1:0]             map_mag_nxt;
  logic         [  LLR_N-1:0]             map_neg_nxt;
  logic         [  LLR_N-1:0]             map_nz_nxt;
  mag_t         [  LLR_N-1:0]             map_mag_r;
  logic         [  LLR_N-1:0]             map_neg_r;
  logic         [  LLR_N-1:0]             map_nz_r;
  logic         [   WY_W-1:0]             map_wy_r;
  logic         [  WSH_W-1:0]             map_wsh_r;

  // Conversion
  mag_t         [  MUL_N-1:0]             oper_mag_r;
  logic         [  MUL_N-1:0]             oper_neg_r;
  logic         [  MUL_N-1:0]             oper_nz_r;
  logic         [   WY_W-1:0]             oper_wy_r;
  logic         [  WSH_W-1:0]             oper_wsh_r;
  prod_t        [  MUL_N-1:0]             prod_r;
  logic         [  MUL_N-1:0]             prod_neg_r;
  logic         [  MUL_N-1:0]             prod_nz_r;
  logic         [  WSH_W-1:0]             prod_wsh_r;
  prod_t        [  MUL_N-1:0]             rounded;
  lcw_pen_t     [  LLR_N-1:0]             pen_r;
  logic         [  LLR_N-1:0]             pen_neg_r;
  logic         [  LLR_N-1:0]             pen_nz_r;
  lcw_apr_t                               out_r;

  // rnd(x, s), with the last bit shifted out added back
  function automatic prod_t round_shift(prod_t value, logic [WSH_W-1:0] shift);
    logic [PROD_W:0] extended;
    extended = {value, 1'b0} >> shift;
    return extended[PROD_W:1] + PROD_W'(extended[0]);
  endfunction

  // Slot line
  always_comb begin
    take[0] = i_valid && i_apr;
    for (int unsigned s = 1; s <= STAGE_OUT; s++) begin
      take[s] = line_r[s].valid && line_r[s].apr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      line_r <= '0;
    end else begin
      line_r[1] <= '{valid: i_valid, apr: i_apr, fill: i_fill};
      for (int unsigned s = 2; s <= STAGE_OUT; s++) begin
        line_r[s] <= line_r[s-1];
      end
    end
  end

  // Clock gates
  lcw_clock_gate u_in_gate (
      .i_clk    (i_clk),
      .i_en     (take[0]),
      .i_test_en(i_test_en),
      .o_gclk   (in_clk)
  );

  lcw_clock_gate u_map_gate (
      .i_clk    (i_clk),
      .i_en     (take[STAGE_MAP]),
      .i_test_en(i_test_en),
      .o_gclk   (map_clk)
  );

  lcw_clock_gate u_oper_gate (
      .i_clk    (i_clk),
      .i_en     (|take[STAGE_OPER+:PHASE_N]),
      .i_test_en(i_test_en),
      .o_gclk   (oper_clk)
  );

  lcw_clock_gate u_prod_gate (
      .i_clk    (i_clk),
      .i_en     (|take[STAGE_PROD+:PHASE_N]),
      .i_test_en(i_test_en),
      .o_gclk   (prod_clk)
  );

  lcw_clock_gate u_pen_gate (
      .i_clk    (i_clk),
      .i_en     (|take[STAGE_PEN+:PHASE_N]),
      .i_test_en(i_test_en),
      .o_gclk   (pen_clk)
  );

  lcw_clock_gate u_out_gate (
      .i_clk    (i_clk),
      .i_en     (take[STAGE_OUT]),
      .i_test_en(i_test_en),
      .o_gclk   (out_clk)
  );

  // Every load below also waits for its own RE, because a gate held open by
  // the test enable must not load anything else.

  // First byte of each layer in the group. Every layer sends an even count, so
  // the starts are counted in units of two. They are summed at the tap to keep
  // the adds out of the select three cycles later.
  always_comb begin
    for (int unsigned l = 0; l < LAYER_N; l++) begin
      first_nxt[l] = '0;
      for (int unsigned below = 0; below < l; below++) begin
        first_nxt[l] += PAIR_W'(i_mods[below]) + 1'b1;
      end
    end
  end

  // Tap copy
  always_ff @(posedge in_clk) begin
    if (take[0]) begin
      grp_r     <= i_grp;
      mode_r    <= i_mode;
      rank_m1_r <= i_rank_m1;
      wanted_r  <= i_wanted;
      mods_r    <= i_mods;
      first_r   <= first_nxt;
      layer_r   <= i_layer;
      wy_r      <= i_wy;
      wsh_r     <= i_wsh;
    end
  end

  // The group is padded with zeros to a power of two, so that no start of an
  // unusual descriptor reads past it.
  assign pairs = (PAIR_N * 2 * PRIOR_W)'(grp_r);

  always_comb begin
    for (int unsigned l = 0; l < LAYER_N; l++) begin
      for (int unsigned i = 0; i < BIT_N / 2; i++) begin
        window[l][2*i+:2] = pairs[first_r[l]+PAIR_W'(i)];
      end
    end
  end

  // Position order
  always_comb begin
    window_t selected;
    logic [COUNT_W-1:0] count;
    logic active;
    lcw_prior_t prior;
    int unsigned n;

    for (int unsigned k = 0; k < POS_N; k++) begin
      case (mode_r)
        MODE_SU: begin
          active   = k <= 32'(rank_m1_r);
          selected = window[layer_r[k]];
          count    = COUNT_W'(mod_bits(mods_r[layer_r[k]]));
        end
        MODE_MU: begin
          active   = k == 32'(rank_m1_r);
          selected = window[0];
          count    = COUNT_W'(mod_bits(mods_r[wanted_r]));
        end
        default: begin
          active   = k == 0;
          selected = window[0];
          count    = COUNT_W'(mod_bits(mods_r[0]));
        end
      endcase

      for (int unsigned b = 0; b < BIT_N; b++) begin
        n     = k * BIT_N + b;
        prior = '0;
        if (active && COUNT_W'(b) < count) begin
          prior = selected[b];
        end
        map_neg_nxt[n] = prior[PRIOR_W-1];
        map_nz_nxt[n]  = prior != '0;
        if (prior[PRIOR_W-1]) begin
          map_mag_nxt[n] = (prior == lcw_prior_t'(-PRIOR_MAX - 1)) ? MAG_W'(PRIOR_MAX) :
              MAG_W'(-prior);
        end else begin
          map_mag_nxt[n] = MAG_W'(prior);
        end
      end
    end
  end

  always_ff @(posedge map_clk) begin
    if (take[STAGE_MAP]) begin
      map_mag_r <= map_mag_nxt;
      map_neg_r <= map_neg_nxt;
      map_nz_r  <= map_nz_nxt;
      map_wy_r  <= wy_r;
      map_wsh_r <= wsh_r;
    end
  end

  // Operands. Bit n runs on multiplier n mod 14 in phase n / 14, and the two
  // spare multipliers of the last phase take zero.
  always_ff @(posedge oper_clk) begin
    for (int unsigned p = 0; p < PHASE_N; p++) begin
      if (take[STAGE_OPER+p]) begin
        for (int unsigned m = 0; m < MUL_N; m++) begin
          oper_mag_r[m] <= '0;
          oper_neg_r[m] <= 1'b0;
          oper_nz_r[m]  <= 1'b0;
          if (p * MUL_N + m < LLR_N) begin
            oper_mag_r[m] <= map_mag_r[p*MUL_N+m];
            oper_neg_r[m] <= map_neg_r[p*MUL_N+m];
            oper_nz_r[m]  <= map_nz_r[p*MUL_N+m];
          end
        end
        oper_wy_r  <= map_wy_r;
        oper_wsh_r <= map_wsh_r;
      end
    end
  end

  // Multiplies
  always_ff @(posedge prod_clk) begin
    if (|take[STAGE_PROD+:PHASE_N]) begin
      for (int unsigned m = 0; m < MUL_N; m++) begin
        prod_r[m] <= oper_mag_r[m] * oper_wy_r;
      end
      prod_neg_r <= oper_neg_r;
      prod_nz_r  <= oper_nz_r;
      prod_wsh_r <= oper_wsh_r;
    end
  end

  // Rounding
  always_comb begin
    for (int unsigned m = 0; m < MUL_N; m++) begin
      rounded[m] = round_shift(prod_r[m], prod_wsh_r);
    end
  end

  always_ff @(posedge pen_clk) begin
    for (int unsigned p = 0; p < PHASE_N; p++) begin
      if (take[STAGE_PEN+p]) begin
        for (int unsigned m = 0; m < MUL_N; m++) begin
          if (p * MUL_N + m < LLR_N) begin
            pen_r[p*MUL_N+m]     <= rounded[m][PEN_W-1:0];
            pen_neg_r[p*MUL_N+m] <= prod_neg_r[m];
            pen_nz_r[p*MUL_N+m]  <= prod_nz_r[m];
          end
        end
      end
    end
  end

  // Output. The first phase of the next RE is rounded in the same cycle, so
  // the converted priors are copied to a register of their own.
  always_ff @(posedge out_clk) begin
    if (take[STAGE_OUT]) begin
      for (int unsigned k = 0; k < POS_N; k++) begin
        for (int unsigned b = 0; b < BIT_N; b++) begin
          out_r.pen[k][b] <= pen_r[k*BIT_N+b];
          out_r.neg[k][b] <= pen_neg_r[k*BIT_N+b];
          out_r.nz[k][b]  <= pen_nz_r[k*BIT_N+b];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_apr_r <= 1'b0;
    end else if (line_r[STAGE_OUT].valid) begin
      out_apr_r <= line_r[STAGE_OUT].apr && !line_r[STAGE_OUT].fill;
    end
  end

  assign o_apr = out_apr_r ? out_r : '0;

  if (STAGE_MAP < 1 || STAGE_MAP > PHASE_N || MUL_N * PHASE_N < LLR_N) begin : g_stage_check
    $error("prior path stages do not fit the slot");
  end

`ifndef SYNTHESIS
  // The registers are shared by consecutive REs, so slots stay three cycles apart
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_valid |=> !i_valid ##1 !i_valid);

  // Mapping moves every prior of the group, because the group is zero past its
  // end
  int unsigned grp_nonzero;

  always_comb begin
    grp_nonzero = 0;
    for (int unsigned j = 0; j < LLR_N; j++) begin
      grp_nonzero += 32'(grp_r[j] != '0);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      take[STAGE_MAP] |-> $countones(
      map_nz_nxt
  ) == grp_nonzero);

  // In multi-user mode only the top position takes priors
  logic [LLR_N-1:0] top_bits;

  assign top_bits = LLR_N'((2 ** BIT_N) - 1) << (BIT_N * rank_m1_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      take[STAGE_MAP] && mode_r == MODE_MU |-> (map_nz_nxt & ~top_bits) == '0);

  // A converted prior fits its field and never exceeds 127 times the capped weight
  for (genvar m = 0; m < MUL_N; m++) begin : g_pen_range
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        |take[STAGE_PEN+:PHASE_N] |-> rounded[m] <= PROD_W'(PEN_LIMIT));
  end

  // An RE without priors or a fill RE leaves with none, and a bit without a
  // prior has no penalty and no sign
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      line_r[STAGE_OUT].valid && (!line_r[STAGE_OUT].apr || line_r[STAGE_OUT].fill) |=>
      o_apr == '0);

  for (genvar k = 0; k < POS_N; k++) begin : g_out_pen
    for (genvar b = 0; b < BIT_N; b++) begin : g_bit
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_apr.pen[k][b] <= lcw_pen_t'(PEN_LIMIT));
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !o_apr.nz[k][b] |-> o_apr.pen[k][b] == '0 && !o_apr.neg[k][b]);
    end
  end
`endif

endmodule
