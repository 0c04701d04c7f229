// Sorted QR internal types and constants
package lcw_qr_pkg;

  // Column slots, one per channel column. In SFBC mode slots 2 and 3 hold
  // copies of columns 1 and 0 for the second factorization.
  localparam int unsigned COL_N = 4;
  localparam int unsigned COL_IDX_W = 2;
  localparam int unsigned COL_W = 16;
  localparam int unsigned NORM_W = 34;
  localparam int unsigned EXP_W = 5;
  localparam int unsigned ISQ_W = 17;
  localparam int unsigned Y_OUT_W = 16;
  localparam int unsigned PHASE_W = 5;
  localparam int unsigned PROD_W = 32;
  localparam int unsigned APRIME_W = 32;

  // Antenna rows behind the mid and high row gates
  localparam int unsigned ROW_MID = 2;
  localparam int unsigned ROW_HI = 4;

  // Group shift limits
  localparam int unsigned GSH_MIN = 1;
  localparam int unsigned GSH_MAX = 20;
  localparam int unsigned GSH_MSB_OFFSET = 12;

  // Newton step constant, 1.5 with 15 fraction bits
  localparam int unsigned NEWTON_THREE_HALVES = 49152;

  typedef logic signed [COL_W-1:0] lcw_qr_part_t;
  typedef lcw_qr_part_t [lcw_pkg::ANT_N-1:0][lcw_pkg::DIM_N-1:0] lcw_qr_col_t;
  typedef lcw_pkg::lcw_q_t [lcw_pkg::ANT_N-1:0][lcw_pkg::DIM_N-1:0] lcw_qr_qcol_t;
  typedef logic [NORM_W-1:0] lcw_qr_norm_t;
  typedef logic [lcw_pkg::COL_SHIFT_W-1:0] lcw_qr_shift_t;

  // Group state handed from one QR block to the next
  typedef struct packed {
    // job
    logic ant2;
    logic ant8;
    logic sfbc;
    logic full;
    lcw_pkg::lcw_mod_e [lcw_pkg::LAYER_N-1:0] mods;

    // columns by slot
    logic [COL_N-1:0] remain;
    logic [COL_N-1:0] aside;
    logic [COL_N-1:0][COL_IDX_W-1:0] pos;
    lcw_qr_col_t [COL_N-1:0] col;
    lcw_qr_norm_t [COL_N-1:0] norm;
    lcw_qr_shift_t [COL_N-1:0] col_shift;

    // current step
    logic pick_valid;
    logic [COL_IDX_W-1:0] pick;
    logic [COL_IDX_W-1:0] row;
    logic [COL_N-1:0] upd;
    logic [Y_OUT_W-1:0] y;
    logic [EXP_W-1:0] y_exp;
    lcw_qr_qcol_t qcol;

    // results by row
    lcw_qr_qcol_t [lcw_pkg::POS_N-1:0] q;
    lcw_pkg::lcw_r_t [lcw_pkg::POS_N-1:0] r_diag;
    lcw_pkg::lcw_r_t [lcw_pkg::POS_N-1:0][COL_N-1:0][lcw_pkg::DIM_N-1:0] coef;

    // group
    logic [lcw_pkg::GSH_W-1:0] gsh;
    lcw_pkg::lcw_psh_t pshift;
    logic [lcw_pkg::WY_W-1:0] wy;
    logic [lcw_pkg::WSH_W-1:0] wsh;
    logic [lcw_pkg::NVI_M_W-1:0] nvi_m;
    logic [lcw_pkg::NVI_E_W-1:0] nvi_e;
    logic [lcw_pkg::CTX_W-1:0] ctx;
    logic err;
  } lcw_qr_state_t;

  // SFBC steps: even factorization in slots 0 and 1, odd one in slots 2 and 3
  localparam logic [COL_N-1:0][COL_IDX_W-1:0] SFBC_PICK = {2'd3, 2'd1, 2'd2, 2'd0};
  localparam logic [COL_N-1:0][COL_N-1:0] SFBC_UPD = {4'b0000, 4'b0000, 4'b1000, 4'b0010};
  localparam logic [COL_N-1:0][1:0] SFBC_LAYER = {2'd0, 2'd1, 2'd1, 2'd0};

  // Lowest slot of smallest norm in the common scale, n >> 2d, among the
  // flagged ones, slot 0 when none is flagged. Every pair of keys is compared
  // at once, so the choice takes one compare level and the logic that reads
  // the six results.
  function automatic logic [COL_IDX_W-1:0] argmin(input logic [COL_N-1:0] flag,
                                                  input lcw_qr_norm_t [COL_N-1:0] norm,
                                                  input lcw_qr_shift_t [COL_N-1:0] shift);
    lcw_qr_norm_t [COL_N-1:0] key;
    logic [COL_N-1:0][COL_N-1:0] beats;
    logic [COL_N-1:0] wins;

    for (int i = 0; i < COL_N; i++) begin
      key[i] = norm[i] >> {shift[i], 1'b0};
    end
    beats = '0;
    for (int i = 0; i < COL_N; i++) begin
      for (int j = i + 1; j < COL_N; j++) begin
        beats[j][i] = key[j] < key[i];
        beats[i][j] = !beats[j][i];
      end
    end
    argmin = '0;
    for (int i = 0; i < COL_N; i++) begin
      wins[i] = flag[i];
      for (int j = 0; j < COL_N; j++) begin
        if (j != i && flag[j] && !beats[i][j]) begin
          wins[i] = 1'b0;
        end
      end
      if (wins[i]) begin
        argmin = COL_IDX_W'(i);
      end
    end
  endfunction

  // Antenna row in use by a group of the given antenna count
  function automatic logic row_on(input logic ant2, input logic ant8, input int unsigned row);
    if (row >= ROW_HI) begin
      row_on = ant8;
    end else if (row >= ROW_MID) begin
      row_on = !ant2;
    end else begin
      row_on = 1'b1;
    end
  endfunction

  // Index of the most significant set bit, 0 for 0
  function automatic logic [5:0] msb_index(input logic [63:0] value);
    msb_index = '0;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      if (value[bit_index]) begin
        msb_index = 6'(bit_index);
      end
    end
  endfunction

endpackage
