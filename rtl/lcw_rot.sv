// Rotation unit: Q^H y per RE and the per-RE sideband
//
// The 64 real products of an RE run on 22 multipliers over the three cycles
// after its tap, from copies of Q and y taken at the tap, and an adder tree, the
// rounding and the saturation follow. The rest of the sideband (R, layer order,
// modulations, shift and noise weight) is copied at the tap too and moves
// along once per slot, so a record is released at the tap of its last slot.
module lcw_rot
  import lcw_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_flush,
    input  lcw_desc_t [       CTX_N-1:0]            i_ctx,
    input  logic                                    i_st_free,
    output logic                                    o_st_rd_en,
    output logic      [STORE_ADDR_W-1:0]            o_st_rd_addr,
    input  logic                                    i_st_rd_valid,
    input  logic      [      WORD_W-1:0]            i_st_rd_data,
    input  logic      [   REC_PTR_W-1:0]            i_rec_wr,
    output logic      [   REC_PTR_W-1:0]            o_rec_rd,
    output logic      [   REC_PTR_W-1:0]            o_rec_loaded,
    input  logic                                    i_rec_skip,
    // The RE index and the job-last flag are read by later units from their own taps
    // verilator lint_off UNUSEDSIGNAL
    input  lcw_slot_t                               i_tap,
    // verilator lint_on UNUSEDSIGNAL
    input  lcw_y_t    [       ANT_N-1:0][DIM_N-1:0] i_y,
    output lcw_sb_t                                 o_sb
);

  localparam int unsigned BUF_N = 3;
  localparam int unsigned MUL_N = 22;
  localparam int unsigned TERM_N = 4;
  localparam int unsigned ROT_ANT_N = BEAT_ANT_N;
  localparam int unsigned PROD_N = POS_N * ROT_ANT_N * TERM_N;
  localparam int unsigned PROD_W = Q_W + Y_W;
  localparam int unsigned SUM1_W = PROD_W + 1;
  localparam int unsigned SUM2_W = PROD_W + 2;
  localparam int unsigned SUM_W = PROD_W + 3;
  localparam int unsigned SHIFT_W = GSH_W;
  localparam int unsigned HALF_W = 2 ** SHIFT_W;
  localparam int unsigned HOLD_N = 3;
  localparam logic signed [SUM_W-1:0] Z_MAX = SUM_W'(2 ** (Z_W - 1) - 1);
  localparam logic signed [SUM_W-1:0] Z_MIN = -SUM_W'(2 ** (Z_W - 1));

  // Stages after the tap: multiplies in 1 to 3, adds in 4 to 6, rounding in 7,
  // shift and saturation in 8, sideband in 9, output register visible at 10
  localparam int unsigned STAGE_N = LAT_ROT - 1;
  localparam int unsigned STAGE_ADD = PHASE_N + 1;
  localparam int unsigned STAGE_ROUND = STAGE_ADD + 3;
  localparam int unsigned STAGE_SHIFT = STAGE_ROUND + 1;
  localparam int unsigned STAGE_OUT = STAGE_SHIFT + 1;

  // The aligner signals a skip in the cycle it would present an admission, two
  // cycles before that slot's tap, so a skip is delayed to meet the releases
  // of the slots in order.
  localparam int unsigned SKIP_DELAY = OFS_ROT - 1;

  typedef struct packed {
    logic               valid;
    logic               fill;
    logic               odd;
    logic [1:0]         rank_m1;
    logic [SHIFT_W-1:0] shift;
  } rot_meta_t;

  // Record fields that pass to the sideband unchanged or reordered
  typedef struct packed {
    lcw_r_t [POS_N-1:0]            r_diag;
    lcw_r_t [OFF_N-1:0][DIM_N-1:0] r_off;
    logic [POS_N-1:0][1:0]         layer;
    lcw_mod_e [POS_N-1:0]          mods;
    logic [GSH_W-1:0]              gsh;
    logic [NVI_M_W-1:0]            nvi_m;
    logic [NVI_E_W-1:0]            nvi_e;
  } rot_hold_t;

  // Record buffers
  logic        [     BUF_N-1:0]                                       buf_valid;
  logic        [     BUF_N-1:0][REC_PTR_W-1:0]                        buf_seq;
  lcw_rec_t    [     BUF_N-1:0]                                       buf_rec;
  logic        [     BUF_N-1:0]                                       buf_hit;
  lcw_rec_t                                                           tap_rec;
  logic                                                               release_slot;
  logic        [SKIP_DELAY-1:0]                                       skip_r;

  // Slot pipeline
  rot_meta_t                                                          meta_in;
  rot_meta_t   [     STAGE_N:1]                                       meta_r;
  rot_hold_t                                                          hold_in;
  rot_hold_t   [    HOLD_N-1:0]                                       hold_r;
  lcw_q_t      [     POS_N-1:0][    ANT_N-1:0][DIM_N-1:0]             q_r;
  lcw_y_t      [     ANT_N-1:0][    DIM_N-1:0]                        y_r;

  // Products, sums and the rotated vector
  logic signed [     MUL_N-1:0][      Q_W-1:0]                        mul_a_nxt;
  logic signed [     MUL_N-1:0][      Y_W-1:0]                        mul_b_nxt;
  logic signed [     MUL_N-1:0][      Q_W-1:0]                        mul_a_r;
  logic signed [     MUL_N-1:0][      Y_W-1:0]                        mul_b_r;
  logic signed [    PROD_N-1:0][   PROD_W-1:0]                        prod_r;
  logic signed [     POS_N-1:0][    DIM_N-1:0][ROT_ANT_N-1:0][SUM1_W-1:0] sum1_r;
  logic signed [     POS_N-1:0][    DIM_N-1:0][      1:0][SUM2_W-1:0] sum2_r;
  logic signed [     POS_N-1:0][    DIM_N-1:0][SUM_W-1:0]             sum_r;
  logic signed [     POS_N-1:0][    DIM_N-1:0][SUM_W-1:0]             round_r;
  logic        [    HALF_W-1:0]                                       half_r;
  lcw_z_t      [     POS_N-1:0][    DIM_N-1:0]                        z_r;
  lcw_sb_t                                                            sb_nxt;

  lcw_rot_buf #(
      .BUF_N(BUF_N)
  ) u_buf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_st_free     (i_st_free),
      .o_st_rd_en    (o_st_rd_en),
      .o_st_rd_addr  (o_st_rd_addr),
      .i_st_rd_valid (i_st_rd_valid),
      .i_st_rd_data  (i_st_rd_data),
      .i_rec_wr      (i_rec_wr),
      .o_rec_rd      (o_rec_rd),
      .o_rec_loaded  (o_rec_loaded),
      .i_release_slot(release_slot),
      .i_release_skip(skip_r[SKIP_DELAY-1]),
      .o_buf_valid   (buf_valid),
      .o_buf_seq     (buf_seq),
      .o_buf         (buf_rec)
  );

  // Record of the slot at the tap
  always_comb begin
    tap_rec = '0;
    for (int unsigned b = 0; b < BUF_N; b++) begin
      buf_hit[b] = buf_valid[b] && (buf_seq[b] == i_tap.rec);
      if (buf_hit[b]) begin
        tap_rec = tap_rec | buf_rec[b];
      end
    end
  end

  always_comb begin
    meta_in = '0;
    meta_in.valid = i_tap.valid;
    meta_in.fill = i_tap.fill;
    meta_in.odd = i_tap.parity;
    meta_in.rank_m1 = i_ctx[i_tap.ctx].rank_m1;
    meta_in.shift = (tap_rec.gsh == '0) ? '0 : tap_rec.gsh - 1'b1;

    hold_in = '{
        r_diag: tap_rec.r_diag,
        r_off: tap_rec.r_off,
        layer: tap_rec.layer,
        mods: tap_rec.mods,
        gsh: tap_rec.gsh,
        nvi_m: tap_rec.nvi_m,
        nvi_e: tap_rec.nvi_e
    };
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      meta_r <= '0;
    end else begin
      meta_r[1] <= meta_in;
      for (int unsigned s = 2; s <= STAGE_N; s++) begin
        meta_r[s] <= meta_r[s-1];
      end
    end
  end

  // Held record fields move on at stages 3 and 6, in step with the slot grid,
  // and are read at stage 9
  always_ff @(posedge i_clk) begin
    if (i_tap.valid) begin
      hold_r[0] <= hold_in;
    end
    for (int unsigned h = 1; h < HOLD_N; h++) begin
      if (meta_r[PHASE_N*h].valid) begin
        hold_r[h] <= hold_r[h-1];
      end
    end
  end

  // Operands, held for the three multiply phases
  always_ff @(posedge i_clk) begin
    if (i_tap.valid) begin
      q_r <= tap_rec.q;
      y_r <= i_y;
    end
  end

  // Multiplies: product n = 16k + 4a + t of position k and antenna a runs on
  // multiplier n mod 22 in phase n / 22. Terms t are Re q Re y, Im q Im y,
  // Re q Im y and Im q Re y. The operands of each phase are registered in the
  // cycle before it, those of phase 0 straight from the tap, so nothing but
  // the multiply sits in the multiply stage.
  always_comb begin
    for (int unsigned m = 0; m < MUL_N; m++) begin
      mul_a_nxt[m] = '0;
      mul_b_nxt[m] = '0;
      for (int unsigned p = 0; p < PHASE_N; p++) begin
        int unsigned n;
        int unsigned k;
        int unsigned a;
        int unsigned t;
        n = p * MUL_N + m;
        k = n / (ROT_ANT_N * TERM_N);
        a = (n / TERM_N) % ROT_ANT_N;
        t = n % TERM_N;
        if (n < PROD_N && p == 0 && i_tap.valid) begin
          mul_a_nxt[m] = tap_rec.q[k][a][t%2];
          mul_b_nxt[m] = i_y[a][(t==1||t==2)?1 : 0];
        end else if (n < PROD_N && p != 0 && meta_r[p].valid) begin
          mul_a_nxt[m] = q_r[k][a][t%2];
          mul_b_nxt[m] = y_r[a][(t==1||t==2)?1 : 0];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mul_a_r <= mul_a_nxt;
    mul_b_r <= mul_b_nxt;
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < PHASE_N; p++) begin
      if (meta_r[p+1].valid) begin
        for (int unsigned m = 0; m < MUL_N; m++) begin
          if (p * MUL_N + m < PROD_N) begin
            prod_r[p*MUL_N+m] <= $signed(mul_a_r[m]) * $signed(mul_b_r[m]);
          end
        end
      end
    end
  end

  // Adder tree
  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < POS_N; k++) begin
      for (int unsigned a = 0; a < ROT_ANT_N; a++) begin
        int unsigned n;
        n = TERM_N * (ROT_ANT_N * k + a);
        sum1_r[k][0][a] <= SUM1_W'($signed(prod_r[n])) + SUM1_W'($signed(prod_r[n+1]));
        sum1_r[k][1][a] <= SUM1_W'($signed(prod_r[n+2])) - SUM1_W'($signed(prod_r[n+3]));
      end
      for (int unsigned d = 0; d < DIM_N; d++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          sum2_r[k][d][h] <= SUM2_W'($signed(sum1_r[k][d][2*h])) +
              SUM2_W'($signed(sum1_r[k][d][2*h+1]));
        end
        sum_r[k][d] <= SUM_W'($signed(sum2_r[k][d][0])) + SUM_W'($signed(sum2_r[k][d][1]));
      end
    end
  end

  // Rounding to the group shift minus one, then saturation to Z_W bits. The
  // rounding constant is decoded a stage ahead to keep the add alone.
  always_ff @(posedge i_clk) begin
    half_r <= (meta_r[STAGE_ROUND-1].shift == '0) ? '0 :
        (HALF_W'(1) << (meta_r[STAGE_ROUND-1].shift - 1'b1));
    for (int unsigned k = 0; k < POS_N; k++) begin
      for (int unsigned d = 0; d < DIM_N; d++) begin
        round_r[k][d] <= sum_r[k][d] + SUM_W'(half_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < POS_N; k++) begin
      for (int unsigned d = 0; d < DIM_N; d++) begin
        logic signed [SUM_W-1:0] shifted;
        shifted = $signed(round_r[k][d]) >>> meta_r[STAGE_SHIFT].shift;
        if (shifted > Z_MAX) begin
          z_r[k][d] <= Z_MAX[Z_W-1:0];
        end else if (shifted < Z_MIN) begin
          z_r[k][d] <= Z_MIN[Z_W-1:0];
        end else begin
          z_r[k][d] <= shifted[Z_W-1:0];
        end
      end
    end
  end

  // Sideband: an odd SFBC RE takes the record's positions 2 and 3 as 0 and 1,
  // a fill RE gets a zero z and R, and positions at or above the rank a zero z
  always_comb begin
    rot_hold_t held;
    logic [1:0] swap;
    held         = hold_r[HOLD_N-1];
    swap         = meta_r[STAGE_OUT].odd ? 2'd2 : 2'd0;

    sb_nxt       = '0;
    sb_nxt.gsh   = held.gsh;
    sb_nxt.nvi_m = held.nvi_m;
    sb_nxt.nvi_e = held.nvi_e;
    for (int unsigned p = 0; p < POS_N; p++) begin
      sb_nxt.layer[p] = held.layer[2'(p)^swap];
      sb_nxt.mods[p]  = held.mods[2'(p)^swap];
      if (!meta_r[STAGE_OUT].fill) begin
        sb_nxt.r_diag[p] = held.r_diag[2'(p)^swap];
        if (p <= 32'(meta_r[STAGE_OUT].rank_m1)) begin
          sb_nxt.z[p] = z_r[2'(p)^swap];
        end
      end
    end
    if (!meta_r[STAGE_OUT].fill) begin
      sb_nxt.r_off = held.r_off;
      if (meta_r[STAGE_OUT].odd) begin
        sb_nxt.r_off[off_index(0, 1)] = held.r_off[off_index(2, 3)];
        sb_nxt.r_off[off_index(2, 3)] = held.r_off[off_index(0, 1)];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (meta_r[STAGE_OUT].valid) begin
      o_sb <= sb_nxt;
    end
  end

  // Releases: a slot's record at the tap of the group's last slot, a skip in
  // order with the slots
  assign release_slot = i_tap.valid && i_tap.rec_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      skip_r <= '0;
    end else begin
      skip_r <= {skip_r[SKIP_DELAY-2:0], i_rec_skip};
    end
  end

`ifndef SYNTHESIS
  // A slot's record is in exactly one buffer and belongs to the slot's job,
  // and a flagged group flags its slots
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_tap.valid |-> $onehot(
      buf_hit
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_tap.valid |-> tap_rec.ctx == i_tap.ctx);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_tap.valid && tap_rec.err |-> i_tap.err);

  // Slots are at least three cycles apart, so the multiply phases and the
  // held fields never meet
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_tap.valid |=> !i_tap.valid ##1 !i_tap.valid);
`endif

endmodule
