// Rotation unit: Q^H y per RE and the per-RE sideband
//
// The 128 real products of an RE run on 44 multipliers, in four banks of one
// antenna pair each, over the three cycles after its tap, from copies of Q and y
// taken at the tap. A four-level adder tree, the shift with saturation and the
// rounding bit follow, and each part is clamped to the bound of its position,
// which the record buffers compute once per record. The banks of antennas 2-3
// and 4-7 are clock gated per RE by the record's antenna bits, which also clear
// their terms at the second level. The rest of the sideband is copied at the tap
// and moves along once per slot, so a record is released at the tap of its last
// slot. The prior group is converted beside the rotation and leaves with it.
module lcw_rot
  import lcw_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_test_en,
    input  logic                                       i_flush,
    input  lcw_desc_t    [       CTX_N-1:0]            i_ctx,
    input  logic                                       i_st_free,
    output logic                                       o_st_rd_en,
    output logic         [STORE_ADDR_W-1:0]            o_st_rd_addr,
    input  logic                                       i_st_rd_valid,
    input  logic         [      WORD_W-1:0]            i_st_rd_data,
    input  logic         [   REC_PTR_W-1:0]            i_rec_wr,
    output logic         [   REC_PTR_W-1:0]            o_rec_rd,
    output logic         [   REC_PTR_W-1:0]            o_rec_loaded,
    input  logic                                       i_rec_skip,
    // The RE index and the job-last flag are read by later units from their own taps
    // verilator lint_off UNUSEDSIGNAL
    input  lcw_slot_t                                  i_tap,
    // verilator lint_on UNUSEDSIGNAL
    input  lcw_y_t       [       ANT_N-1:0][DIM_N-1:0] i_y,
    input  lcw_apr_grp_t                               i_apr_grp,
    output lcw_sb_t                                    o_sb,
    output lcw_apr_t                                   o_apr
);

  localparam int unsigned BUF_N = 3;
  localparam int unsigned TERM_N = 4;
  localparam int unsigned BANK_N = 4;
  localparam int unsigned BANK_ANT_N = ANT_N / BANK_N;
  localparam int unsigned BANK_PROD_N = POS_N * BANK_ANT_N * TERM_N;
  localparam int unsigned BANK_MUL_N = (BANK_PROD_N + PHASE_N - 1) / PHASE_N;
  localparam int unsigned BANK_MID = 1;
  localparam int unsigned BANK_HI = 2;
  localparam int unsigned PROD_W = Q_W + Y_W;
  localparam int unsigned SUM1_W = PROD_W + 1;
  localparam int unsigned SUM2_W = PROD_W + 2;
  localparam int unsigned SUM3_W = PROD_W + 3;
  localparam int unsigned SUM_W = PROD_W + 4;
  localparam int unsigned SCALED_W = SUM_W + 1;
  localparam int unsigned SHIFT_W = GSH_W;
  localparam int unsigned HOLD_N = 3;
  localparam logic signed [SCALED_W-1:0] Z_MAX = SCALED_W'(2 ** (Z_W - 1) - 1);
  localparam logic signed [SCALED_W-1:0] Z_MIN = -SCALED_W'(2 ** (Z_W - 1));

  // Bound of the rotated vector, below 2^16 times (32 + 3 * 2 * 31)
  localparam int unsigned BOUND_W = (R_W - 1) + $clog2(PAM_MAX + 2 * (POS_N - 1) * (PAM_MAX - 1));
  localparam logic [BOUND_W-1:0] BOUND_Z_MAX = BOUND_W'(2 ** (Z_W - 1) - 1);

  // Stages after the tap: multiplies in 1 to 3, adds in 4 to 7, shift,
  // saturation and clamp in 8, rounding bit and sideband in 9, output register
  // visible at 10
  localparam int unsigned STAGE_N = LAT_ROT - 1;
  localparam int unsigned STAGE_ADD = PHASE_N + 1;
  localparam int unsigned STAGE_SHIFT = STAGE_ADD + 4;
  localparam int unsigned STAGE_OUT = STAGE_SHIFT + 1;
  localparam int unsigned STAGE_BOUND = STAGE_SHIFT - 2;

  // The aligner signals a skip in the cycle it would present an admission, two
  // cycles before that slot's tap, so a skip is delayed to meet the releases
  // of the slots in order.
  localparam int unsigned SKIP_DELAY = OFS_ROT - 1;

  typedef struct packed {
    logic               valid;
    logic               fill;
    logic               odd;
    logic               ant2;
    logic               ant8;
    logic [1:0]         rank_m1;
    logic [SHIFT_W-1:0] shift;
    logic [BUF_N-1:0]   buffer;
  } rot_meta_t;

  typedef logic [BOUND_W-1:0] bound_t;

  // Record fields that pass to the sideband unchanged or reordered
  typedef struct packed {
    lcw_r_t [POS_N-1:0]            r_diag;
    lcw_r_t [OFF_N-1:0][DIM_N-1:0] r_off;
    logic [POS_N-1:0][1:0]         layer;
    lcw_mod_e [POS_N-1:0]          mods;
    logic [GSH_W-1:0]              gsh;
    lcw_psh_t                      pshift;
    logic [NVI_M_W-1:0]            nvi_m;
    logic [NVI_E_W-1:0]            nvi_e;
  } rot_hold_t;

  typedef logic signed [POS_N-1:0][DIM_N-1:0][BANK_ANT_N-1:0][SUM1_W-1:0] bank_sum1_t;

  // Record buffers
  logic        [     BUF_N-1:0]                                        buf_valid;
  logic        [     BUF_N-1:0][REC_PTR_W-1:0]                         buf_seq;
  lcw_rec_t    [     BUF_N-1:0]                                        buf_rec;
  bound_t      [     BUF_N-1:0][    POS_N-1:0]                         buf_bound;
  logic        [     BUF_N-1:0][REC_PTR_W-1:0]                         buf_bound_seq;
  logic        [     BUF_N-1:0]                                        buf_hit;
  lcw_rec_t                                                            tap_rec;
  // Only the mode, rank, wanted layer, modulations and prior bit are read
  // verilator lint_off UNUSEDSIGNAL
  lcw_desc_t                                                           tap_desc;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                                release_slot;
  logic        [SKIP_DELAY-1:0]                                        skip_r;

  // Slot pipeline
  rot_meta_t                                                           meta_in;
  rot_meta_t   [     STAGE_N:1]                                        meta_r;
  rot_hold_t                                                           hold_in;
  rot_hold_t   [    HOLD_N-1:0]                                        hold_r;
  bound_t      [     POS_N-1:0]                                        bound_nxt;
  bound_t      [     POS_N-1:0]                                        bound_r;

  // Antenna gates
  logic        [   STAGE_ADD:0]                                        mid_line;
  logic        [   STAGE_ADD:0]                                        hi_line;
  logic                                                                mid_in_en;
  logic                                                                mid_prod_en;
  logic                                                                mid_sum_en;
  logic                                                                hi_in_en;
  logic                                                                hi_prod_en;
  logic                                                                hi_sum_en;
  logic                                                                mid_in_clk;
  logic                                                                mid_prod_clk;
  logic                                                                mid_sum_clk;
  logic                                                                hi_in_clk;
  logic                                                                hi_prod_clk;
  logic                                                                hi_sum_clk;

  // Sums and the rotated vector
  bank_sum1_t  [    BANK_N-1:0]                                        bank_sum1;
  logic signed [     POS_N-1:0][    DIM_N-1:0][BANK_N-1:0][SUM2_W-1:0] sum2_r;
  logic signed [     POS_N-1:0][    DIM_N-1:0][       1:0][SUM3_W-1:0] sum3_r;
  logic signed [     POS_N-1:0][    DIM_N-1:0][ SUM_W-1:0]             sum_r;
  lcw_z_t      [     POS_N-1:0][    DIM_N-1:0]                         z_base_r;
  logic        [     POS_N-1:0][    DIM_N-1:0]                         z_inc_r;
  lcw_z_t      [     POS_N-1:0][    DIM_N-1:0]                         z_nxt;
  lcw_sb_t                                                             sb_nxt;

  // Bank 0 is always in use, bank 1 unless the group has two antennas, and
  // banks 2 and 3 only with eight
  function automatic logic bank_used(logic ant2, logic ant8, int unsigned bank);
    if (bank >= BANK_HI) begin
      return ant8;
    end
    if (bank == BANK_MID) begin
      return !ant2;
    end
    return 1'b1;
  endfunction

  lcw_rot_buf #(
      .BUF_N  (BUF_N),
      .BOUND_W(BOUND_W)
  ) u_buf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_ctx          (i_ctx),
      .i_st_free      (i_st_free),
      .o_st_rd_en     (o_st_rd_en),
      .o_st_rd_addr   (o_st_rd_addr),
      .i_st_rd_valid  (i_st_rd_valid),
      .i_st_rd_data   (i_st_rd_data),
      .i_rec_wr       (i_rec_wr),
      .o_rec_rd       (o_rec_rd),
      .o_rec_loaded   (o_rec_loaded),
      .i_release_slot (release_slot),
      .i_release_skip (skip_r[SKIP_DELAY-1]),
      .o_buf_valid    (buf_valid),
      .o_buf_seq      (buf_seq),
      .o_buf          (buf_rec),
      .o_buf_bound    (buf_bound),
      .o_buf_bound_seq(buf_bound_seq)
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

  assign tap_desc = ctx_desc(i_ctx, i_tap.ctx);

  always_comb begin
    meta_in = '0;
    meta_in.valid = i_tap.valid;
    meta_in.fill = i_tap.fill;
    meta_in.odd = i_tap.parity;
    meta_in.ant2 = tap_rec.ant2;
    meta_in.ant8 = tap_rec.ant8;
    meta_in.rank_m1 = tap_desc.rank_m1;
    meta_in.shift = (tap_rec.gsh == '0) ? '0 : tap_rec.gsh - 1'b1;
    meta_in.buffer = buf_hit;

    hold_in = '{
        r_diag: tap_rec.r_diag,
        r_off: tap_rec.r_off,
        layer: tap_rec.layer,
        mods: tap_rec.mods,
        gsh: tap_rec.gsh,
        pshift: tap_rec.pshift,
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

  // The bound is taken from the slot's buffer at stage 6, not at the tap,
  // because it is written up to a cycle after the group's first tap. The buffer
  // keeps it until the tap plus 9 at the earliest, even after the release at
  // the group's last tap, because the next record's bound takes that long.
  always_comb begin
    bound_nxt = '0;
    for (int unsigned b = 0; b < BUF_N; b++) begin
      if (meta_r[STAGE_BOUND].buffer[b]) begin
        bound_nxt = bound_nxt | buf_bound[b];
      end
    end
  end

  // Stage 8 works in every cycle, so the bound is reset to keep its result
  // known before the first RE arrives
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_r <= '0;
    end else if (meta_r[STAGE_BOUND].valid) begin
      bound_r <= bound_nxt;
    end
  end

  // Gate enables. Stage 0 is the tap, whose term is formed in its own cycle
  // because the operand copies load with the tap.
  always_comb begin
    mid_line[0] = meta_in.valid && bank_used(meta_in.ant2, meta_in.ant8, BANK_MID);
    hi_line[0]  = meta_in.valid && bank_used(meta_in.ant2, meta_in.ant8, BANK_HI);
    for (int unsigned s = 1; s <= STAGE_ADD; s++) begin
      mid_line[s] = meta_r[s].valid && bank_used(meta_r[s].ant2, meta_r[s].ant8, BANK_MID);
      hi_line[s]  = meta_r[s].valid && bank_used(meta_r[s].ant2, meta_r[s].ant8, BANK_HI);
    end
  end

  assign mid_in_en   = |mid_line[PHASE_N-1:0];
  assign mid_prod_en = |mid_line[PHASE_N:1];
  assign mid_sum_en  = mid_line[STAGE_ADD];
  assign hi_in_en    = |hi_line[PHASE_N-1:0];
  assign hi_prod_en  = |hi_line[PHASE_N:1];
  assign hi_sum_en   = hi_line[STAGE_ADD];

  lcw_clock_gate u_mid_in_gate (
      .i_clk    (i_clk),
      .i_en     (mid_in_en),
      .i_test_en(i_test_en),
      .o_gclk   (mid_in_clk)
  );

  lcw_clock_gate u_mid_prod_gate (
      .i_clk    (i_clk),
      .i_en     (mid_prod_en),
      .i_test_en(i_test_en),
      .o_gclk   (mid_prod_clk)
  );

  lcw_clock_gate u_mid_sum_gate (
      .i_clk    (i_clk),
      .i_en     (mid_sum_en),
      .i_test_en(i_test_en),
      .o_gclk   (mid_sum_clk)
  );

  lcw_clock_gate u_hi_in_gate (
      .i_clk    (i_clk),
      .i_en     (hi_in_en),
      .i_test_en(i_test_en),
      .o_gclk   (hi_in_clk)
  );

  lcw_clock_gate u_hi_prod_gate (
      .i_clk    (i_clk),
      .i_en     (hi_prod_en),
      .i_test_en(i_test_en),
      .o_gclk   (hi_prod_clk)
  );

  lcw_clock_gate u_hi_sum_gate (
      .i_clk    (i_clk),
      .i_en     (hi_sum_en),
      .i_test_en(i_test_en),
      .o_gclk   (hi_sum_clk)
  );

  // Antenna banks: operand copies, multipliers and first sums
  for (genvar bank = 0; bank < BANK_N; bank++) begin : g_bank
    logic                                                     in_clk;
    logic                                                     prod_clk;
    logic                                                     sum_clk;
    lcw_q_t      [      POS_N-1:0][BANK_ANT_N-1:0][DIM_N-1:0] q_r;
    lcw_y_t      [ BANK_ANT_N-1:0][     DIM_N-1:0]            y_r;
    logic signed [ BANK_MUL_N-1:0][       Q_W-1:0]            mul_a_nxt;
    logic signed [ BANK_MUL_N-1:0][       Y_W-1:0]            mul_b_nxt;
    logic signed [ BANK_MUL_N-1:0][       Q_W-1:0]            mul_a_r;
    logic signed [ BANK_MUL_N-1:0][       Y_W-1:0]            mul_b_r;
    logic signed [BANK_PROD_N-1:0][    PROD_W-1:0]            prod_r;
    bank_sum1_t                                               sum1_r;

    if (bank == 0) begin : g_free
      assign in_clk   = i_clk;
      assign prod_clk = i_clk;
      assign sum_clk  = i_clk;
    end else if (bank == BANK_MID) begin : g_mid
      assign in_clk   = mid_in_clk;
      assign prod_clk = mid_prod_clk;
      assign sum_clk  = mid_sum_clk;
    end else begin : g_hi
      assign in_clk   = hi_in_clk;
      assign prod_clk = hi_prod_clk;
      assign sum_clk  = hi_sum_clk;
    end

    // Operand copies for phases 1 and 2. The load enable stays behind the
    // gate, because a gate held open by the test enable would reload them.
    always_ff @(posedge in_clk) begin
      if (i_tap.valid) begin
        for (int unsigned k = 0; k < POS_N; k++) begin
          for (int unsigned a = 0; a < BANK_ANT_N; a++) begin
            q_r[k][a] <= tap_rec.q[k][BANK_ANT_N*bank+a];
          end
        end
        for (int unsigned a = 0; a < BANK_ANT_N; a++) begin
          y_r[a] <= i_y[BANK_ANT_N*bank+a];
        end
      end
    end

    // Product n = 8k + 4a + t of position k and the bank's antenna a runs on
    // multiplier n mod 11 in phase n / 11. Terms t are Re q Re y, Im q Im y,
    // Re q Im y and Im q Re y. Phase 0 takes its operands straight from the
    // tap, so that nothing but the multiply sits in the multiply stage.
    always_comb begin
      for (int unsigned m = 0; m < BANK_MUL_N; m++) begin
        mul_a_nxt[m] = '0;
        mul_b_nxt[m] = '0;
        for (int unsigned p = 0; p < PHASE_N; p++) begin
          int unsigned n;
          int unsigned k;
          int unsigned a;
          int unsigned t;
          n = p * BANK_MUL_N + m;
          k = n / (BANK_ANT_N * TERM_N);
          a = (n / TERM_N) % BANK_ANT_N;
          t = n % TERM_N;
          if (n < BANK_PROD_N && p == 0 && i_tap.valid) begin
            mul_a_nxt[m] = tap_rec.q[k][BANK_ANT_N*bank+a][t%2];
            mul_b_nxt[m] = i_y[BANK_ANT_N*bank+a][(t==1||t==2)?1 : 0];
          end else if (n < BANK_PROD_N && p != 0 && meta_r[p].valid) begin
            mul_a_nxt[m] = q_r[k][a][t%2];
            mul_b_nxt[m] = y_r[a][(t==1||t==2)?1 : 0];
          end
        end
      end
    end

    always_ff @(posedge in_clk) begin
      mul_a_r <= mul_a_nxt;
      mul_b_r <= mul_b_nxt;
    end

    always_ff @(posedge prod_clk) begin
      for (int unsigned p = 0; p < PHASE_N; p++) begin
        if (meta_r[p+1].valid) begin
          for (int unsigned m = 0; m < BANK_MUL_N; m++) begin
            if (p * BANK_MUL_N + m < BANK_PROD_N) begin
              prod_r[p*BANK_MUL_N+m] <= $signed(mul_a_r[m]) * $signed(mul_b_r[m]);
            end
          end
        end
      end
    end

    always_ff @(posedge sum_clk) begin
      for (int unsigned k = 0; k < POS_N; k++) begin
        for (int unsigned a = 0; a < BANK_ANT_N; a++) begin
          int unsigned n;
          n = TERM_N * (BANK_ANT_N * k + a);
          sum1_r[k][0][a] <= SUM1_W'($signed(prod_r[n])) + SUM1_W'($signed(prod_r[n+1]));
          sum1_r[k][1][a] <= SUM1_W'($signed(prod_r[n+2])) - SUM1_W'($signed(prod_r[n+3]));
        end
      end
    end

    assign bank_sum1[bank] = sum1_r;
  end

  // Second level. A bank the group does not use is cleared here, because its
  // gated registers still hold the last values of an RE that used it.
  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < POS_N; k++) begin
      for (int unsigned d = 0; d < DIM_N; d++) begin
        for (int unsigned b = 0; b < BANK_N; b++) begin
          logic signed [SUM1_W-1:0] first;
          logic signed [SUM1_W-1:0] second;
          first  = '0;
          second = '0;
          if (bank_used(meta_r[STAGE_ADD+1].ant2, meta_r[STAGE_ADD+1].ant8, b)) begin
            first  = bank_sum1[b][k][d][0];
            second = bank_sum1[b][k][d][1];
          end
          sum2_r[k][d][b] <= SUM2_W'(first) + SUM2_W'(second);
        end
      end
    end
  end

  // Third and fourth levels
  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < POS_N; k++) begin
      for (int unsigned d = 0; d < DIM_N; d++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          sum3_r[k][d][h] <= SUM3_W'($signed(sum2_r[k][d][2*h])) +
              SUM3_W'($signed(sum2_r[k][d][2*h+1]));
        end
        sum_r[k][d] <= SUM_W'($signed(sum3_r[k][d][0])) + SUM_W'($signed(sum3_r[k][d][1]));
      end
    end
  end

  // Shift by the group shift minus two, saturate and clamp. The sum is taken
  // times four and shifted by g - 1, so g = 1 doubles it and the last bit
  // shifted out sits at the bottom. That bit is added in the next stage, so the
  // compares against the bound look at the shifted value and that bit. A value
  // that would round past the upper limit takes the limit here with no bit to
  // add, so the add can't overflow. A value below -B takes ~B and a bit of 1,
  // which the add turns into -B.
  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < POS_N; k++) begin
      for (int unsigned d = 0; d < DIM_N; d++) begin
        logic signed [  SCALED_W:0] extended;
        logic signed [SCALED_W-1:0] shifted;
        logic                       last;
        bound_t                     bound;
        logic signed [SCALED_W-1:0] upper;
        logic signed [SCALED_W-1:0] lower;
        logic                       above;
        logic                       below;
        logic                       wide;
        extended = $signed({sum_r[k][d], 2'b00}) >>> meta_r[STAGE_SHIFT].shift;
        shifted  = extended[SCALED_W:1];
        last     = extended[0];

        // Rounded value above B or below -B, with lower = -B - 1
        bound    = bound_r[k];
        upper    = SCALED_W'(bound);
        lower    = ~upper;
        above    = (shifted > upper) || (last && shifted == upper);
        below    = (shifted < lower) || (!last && shifted == lower);
        wide     = bound > BOUND_Z_MAX;

        if (shifted >= Z_MAX || above) begin
          z_base_r[k][d] <= wide ? Z_MAX[Z_W-1:0] : bound[Z_W-1:0];
          z_inc_r[k][d]  <= 1'b0;
        end else if ((shifted < Z_MIN || below) && wide) begin
          z_base_r[k][d] <= Z_MIN[Z_W-1:0];
          z_inc_r[k][d]  <= 1'b0;
        end else if (shifted < Z_MIN || below) begin
          z_base_r[k][d] <= ~bound[Z_W-1:0];
          z_inc_r[k][d]  <= 1'b1;
        end else begin
          z_base_r[k][d] <= shifted[Z_W-1:0];
          z_inc_r[k][d]  <= last;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < POS_N; k++) begin
      for (int unsigned d = 0; d < DIM_N; d++) begin
        z_nxt[k][d] = z_base_r[k][d] + Z_W'(z_inc_r[k][d]);
      end
    end
  end

  // Sideband: an odd SFBC RE takes the record's positions 2 and 3 as 0 and 1,
  // a fill RE gets a zero z and R, and positions at or above the rank a zero z
  always_comb begin
    rot_hold_t held;
    logic [1:0] swap;
    held          = hold_r[HOLD_N-1];
    swap          = meta_r[STAGE_OUT].odd ? 2'd2 : 2'd0;

    sb_nxt        = '0;
    sb_nxt.gsh    = held.gsh;
    sb_nxt.pshift = held.pshift;
    sb_nxt.nvi_m  = held.nvi_m;
    sb_nxt.nvi_e  = held.nvi_e;
    for (int unsigned p = 0; p < POS_N; p++) begin
      sb_nxt.layer[p] = held.layer[2'(p)^swap];
      sb_nxt.mods[p]  = held.mods[2'(p)^swap];
      if (!meta_r[STAGE_OUT].fill) begin
        sb_nxt.r_diag[p] = held.r_diag[2'(p)^swap];
        if (p <= 32'(meta_r[STAGE_OUT].rank_m1)) begin
          sb_nxt.z[p] = z_nxt[2'(p)^swap];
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

  // Priors, converted beside the rotation
  lcw_rot_apr #(
      .STAGE_OUT(STAGE_OUT)
  ) u_apr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_flush  (i_flush),
      .i_valid  (i_tap.valid),
      .i_apr    (tap_desc.apr),
      .i_fill   (i_tap.fill),
      .i_mode   (tap_desc.mode),
      .i_rank_m1(tap_desc.rank_m1),
      .i_wanted (tap_desc.wanted),
      .i_mods   (tap_desc.mods),
      .i_layer  (tap_rec.layer),
      .i_wy     (tap_rec.wy),
      .i_wsh    (tap_rec.wsh),
      .i_grp    (i_apr_grp),
      .o_apr    (o_apr)
  );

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

  // A valid slot names one of the contexts
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_tap.valid |-> 32'(i_tap.ctx) < CTX_N);

  // The bound a slot takes at stage 6 is that of its own record
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      meta_r[STAGE_BOUND].valid |-> $onehot(
      meta_r[STAGE_BOUND].buffer
  ) && buf_bound_seq[$clog2(
      meta_r[STAGE_BOUND].buffer
  )] == $past(
      i_tap.rec, STAGE_BOUND
  ));

  // Slots are at least three cycles apart, so the multiply phases and the
  // held fields never meet
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_tap.valid |=> !i_tap.valid ##1 !i_tap.valid);

  // A group has two, four or eight antennas
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_tap.valid |-> !(tap_rec.ant2 && tap_rec.ant8));

  // An unused bank enters the tree as zero, whatever its gated registers hold
  for (genvar bank = 1; bank < BANK_N; bank++) begin : g_unused_zero
    logic bank_zero;

    always_comb begin
      bank_zero = 1'b1;
      for (int unsigned k = 0; k < POS_N; k++) begin
        for (int unsigned d = 0; d < DIM_N; d++) begin
          if (sum2_r[k][d][bank] != '0) begin
            bank_zero = 1'b0;
          end
        end
      end
    end

    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        meta_r[STAGE_ADD+1].valid && !bank_used(
        meta_r[STAGE_ADD+1].ant2, meta_r[STAGE_ADD+1].ant8, bank
    ) |=> bank_zero);
  end

  // The converted priors change only when the sideband does
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      meta_r[STAGE_OUT].valid
  ) |-> $stable(
      o_apr
  ));

  // The antenna bits stay with their RE along the line
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_tap.valid |=> ##(STAGE_OUT - 1) meta_r[STAGE_OUT].valid &&
      meta_r[STAGE_OUT].ant8 == $past(
      tap_rec.ant8, STAGE_OUT
  ) && meta_r[STAGE_OUT].ant2 == $past(
      tap_rec.ant2, STAGE_OUT
  ));

  // The rounding bit never carries a clamped value past the range
  for (genvar k = 0; k < POS_N; k++) begin : g_round_range
    for (genvar d = 0; d < DIM_N; d++) begin : g_dim
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          z_inc_r[k][d] |-> z_base_r[k][d] != Z_MAX[Z_W-1:0]);
    end
  end

  // Every part of the output lies within the bound of its position, which is
  // zero for a fill RE
  bound_t [POS_N-1:0] out_bound;

  always_comb begin
    for (int unsigned p = 0; p < POS_N; p++) begin
      out_bound[p] = '0;
      if (!meta_r[STAGE_OUT].fill) begin
        out_bound[p] = bound_r[2'(p)^(meta_r[STAGE_OUT].odd?2'd2 : 2'd0)];
      end
    end
  end

  function automatic logic within_bound(lcw_z_t z, bound_t bound);
    logic signed [BOUND_W:0] value;
    logic signed [BOUND_W:0] limit;
    value = (BOUND_W + 1)'(z);
    limit = {1'b0, bound};
    return value <= limit && value >= -limit;
  endfunction

  for (genvar p = 0; p < POS_N; p++) begin : g_out_bound
    for (genvar d = 0; d < DIM_N; d++) begin : g_dim
      assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
          meta_r[STAGE_OUT].valid |=> within_bound(
          o_sb.z[p][d], $past(out_bound[p])
      ));
    end
  end

  if (STAGE_OUT != STAGE_N) begin : g_stage_check
    $error("rotation stages do not add up to LAT_ROT");
  end
`endif

endmodule
