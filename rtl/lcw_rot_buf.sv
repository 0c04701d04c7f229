// Record buffers of the rotation unit
//
// Records are read from the factorization store in sequence order, three words
// each, into three buffers used round robin. A read is decided in a cycle in
// which the QR unit announces the next one free and is sent from a register in
// that next cycle. A buffer is released in order, by the last slot of its group
// or by a skip, and releases that arrive before their record is loaded wait
// until it is. The bound of the rotated vector is computed from the first word
// of each record once it is in its buffer.
module lcw_rot_buf
  import lcw_pkg::*;
#(
    parameter int unsigned BUF_N   = 3,
    parameter int unsigned BOUND_W = 23
) (
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  logic                                                     i_flush,
    input  lcw_desc_t [       CTX_N-1:0]                             i_ctx,
    input  logic                                                     i_st_free,
    output logic                                                     o_st_rd_en,
    output logic      [STORE_ADDR_W-1:0]                             o_st_rd_addr,
    input  logic                                                     i_st_rd_valid,
    input  logic      [      WORD_W-1:0]                             i_st_rd_data,
    input  logic      [   REC_PTR_W-1:0]                             i_rec_wr,
    output logic      [   REC_PTR_W-1:0]                             o_rec_rd,
    output logic      [   REC_PTR_W-1:0]                             o_rec_loaded,
    input  logic                                                     i_release_slot,
    input  logic                                                     i_release_skip,
    output logic      [       BUF_N-1:0]                             o_buf_valid,
    output logic      [       BUF_N-1:0][REC_PTR_W-1:0]              o_buf_seq,
    output lcw_rec_t  [       BUF_N-1:0]                             o_buf,
    output logic      [       BUF_N-1:0][    POS_N-1:0][BOUND_W-1:0] o_buf_bound,
    output logic      [       BUF_N-1:0][REC_PTR_W-1:0]              o_buf_bound_seq
);

  localparam int unsigned LAST_W = REC_W - (REC_WORDS - 1) * WORD_W;
  localparam int unsigned RD_LAT = 2;
  localparam int unsigned PEND_W = REC_PTR_W + 1;

  // Bound terms are a part of R times P - 1 or R(k,k) times P. Position k sums
  // its diagonal term and both parts of every later position, seven leaves at
  // most, in three adder levels.
  localparam int unsigned TERM_W = R_W - 1 + $clog2(PAM_MAX);
  localparam int unsigned LEAF_N = 8;
  localparam int unsigned PAIR_N = LEAF_N / 2;
  localparam int unsigned QUAD_N = LEAF_N / 4;
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned BOUND_LAT = 4;
  localparam int unsigned LOW_FIELDS_W = REC_W - 2 - POS_N * ANT_N * DIM_N * Q_W;

  typedef logic [BOUND_W-1:0] bound_t;

  // Store reads
  logic     [   REC_PTR_W-1:0]                req_seq_r;
  logic     [  REC_WORD_W-1:0]                req_word_r;
  logic     [   REC_PTR_W-1:0]                req_ahead;
  logic     [   REC_PTR_W-1:0]                req_written;
  logic                                       req_nxt;
  logic                                       req_r;
  logic     [STORE_ADDR_W-1:0]                req_addr_r;
  logic     [      RD_LAT-1:0]                in_flight_r;
  logic                                       take;

  // Returned words, and one-hot handles of the buffer loading and the oldest
  logic     [  REC_WORD_W-1:0]                ret_word_r;
  logic     [       BUF_N-1:0]                load_buf_r;
  logic     [   REC_PTR_W-1:0]                loaded_r;

  // Releases
  logic     [      PEND_W-1:0]                pend_r;
  logic     [       BUF_N-1:0]                rel_buf_r;
  logic     [   REC_PTR_W-1:0]                rd_r;
  logic                                       release_now;
  logic                                       load_done;

  // Buffers
  logic     [       BUF_N-1:0]                valid_r;
  logic     [       BUF_N-1:0]                valid_nxt;
  logic     [       BUF_N-1:0][REC_PTR_W-1:0] seq_r;
  logic     [       BUF_N-1:0][    REC_W-1:0] data_r;

  // Bound pipeline. Only R, the modulations and the context tag of the first
  // word are read.
  logic     [      WORD_W-1:0]                first_data;
  // verilator lint_off UNUSEDSIGNAL
  lcw_rec_t                                   first_word;
  // verilator lint_on UNUSEDSIGNAL
  logic                                       first_sfbc;
  logic     [             1:0]                first_rank_m1;
  logic                                       bound_take;
  logic     [       POS_N-1:0][  SHIFT_W-1:0] pam_shift;
  logic     [       POS_N-1:0][    POS_N-1:0] pair_used;
  bound_t   [       POS_N-1:0][   LEAF_N-1:0] leaf_nxt;
  bound_t   [       POS_N-1:0][   LEAF_N-1:0] leaf_r;
  bound_t   [       POS_N-1:0][   PAIR_N-1:0] pair_r;
  bound_t   [       POS_N-1:0][   QUAD_N-1:0] quad_r;
  logic     [   BOUND_LAT-1:0][    BUF_N-1:0] bound_buf_r;
  bound_t   [       BUF_N-1:0][    POS_N-1:0] bound_r;
  logic     [   BOUND_LAT-1:0][REC_PTR_W-1:0] bound_seq_line_r;
  logic     [       BUF_N-1:0][REC_PTR_W-1:0] bound_seq_r;

  // Shift of a modulation's PAM size
  function automatic logic [SHIFT_W-1:0] pam_bits(lcw_mod_e mod);
    case (mod)
      MOD_QPSK:   return SHIFT_W'(1);
      MOD_QAM16:  return SHIFT_W'(2);
      MOD_QAM64:  return SHIFT_W'(3);
      MOD_QAM256: return SHIFT_W'(4);
      default:    return SHIFT_W'(5);
    endcase
  endfunction

  // |x| (P - 1) as one subtract, (x << s) - x or x - (x << s) by the sign of x
  function automatic bound_t spread_term(lcw_r_t part, logic [SHIFT_W-1:0] shift);
    logic signed [TERM_W:0] value;
    logic signed [TERM_W:0] scaled;
    logic signed [TERM_W:0] minuend;
    logic signed [TERM_W:0] subtrahend;
    logic signed [TERM_W:0] term;
    value      = (TERM_W + 1)'(part);
    scaled     = value <<< shift;
    minuend    = part[R_W-1] ? value : scaled;
    subtrahend = part[R_W-1] ? scaled : value;
    term       = minuend - subtrahend;
    return BOUND_W'($unsigned(term));
  endfunction

  // A record is requested once it is written and a buffer is free for it
  assign req_ahead = req_seq_r - rd_r;
  assign req_written = i_rec_wr - req_seq_r;
  assign req_nxt = i_st_free && (req_ahead < REC_PTR_W'(BUF_N)) && (req_written != '0) &&
      (req_written <= REC_PTR_W'(REC_N));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      req_r       <= 1'b0;
      req_seq_r   <= '0;
      req_word_r  <= '0;
      in_flight_r <= '0;
    end else begin
      req_r       <= req_nxt;
      in_flight_r <= {in_flight_r[RD_LAT-2:0], req_r};
      if (req_nxt) begin
        if (req_word_r == REC_WORD_W'(REC_WORDS - 1)) begin
          req_word_r <= '0;
          req_seq_r  <= req_seq_r + 1'b1;
        end else begin
          req_word_r <= req_word_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_nxt) begin
      req_addr_r <= {req_seq_r[REC_PTR_W-2:0], req_word_r};
    end
  end

  assign o_st_rd_en = req_r;
  assign o_st_rd_addr = req_addr_r;

  // Data of a read from before a flush is not taken
  assign take = i_st_rd_valid && in_flight_r[RD_LAT-1] && !i_flush;

  always_ff @(posedge i_clk) begin
    if (take) begin
      for (int unsigned w = 0; w < REC_WORDS - 1; w++) begin
        if (ret_word_r == REC_WORD_W'(w)) begin
          for (int unsigned b = 0; b < BUF_N; b++) begin
            if (load_buf_r[b]) begin
              data_r[b][w*WORD_W+:WORD_W] <= i_st_rd_data;
            end
          end
        end
      end
      if (ret_word_r == REC_WORD_W'(REC_WORDS - 1)) begin
        for (int unsigned b = 0; b < BUF_N; b++) begin
          if (load_buf_r[b]) begin
            data_r[b][REC_W-1-:LAST_W] <= i_st_rd_data[LAST_W-1:0];
          end
        end
      end
    end
  end

  assign release_now = (pend_r != '0) && ((valid_r & rel_buf_r) != '0);
  assign load_done   = take && (ret_word_r == REC_WORD_W'(REC_WORDS - 1));

  always_comb begin
    valid_nxt = valid_r;
    if (load_done) begin
      valid_nxt = valid_nxt | load_buf_r;
    end
    if (release_now) begin
      valid_nxt = valid_nxt & ~rel_buf_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ret_word_r <= '0;
      load_buf_r <= BUF_N'(1);
      loaded_r   <= '0;
      rel_buf_r  <= BUF_N'(1);
      rd_r       <= '0;
      pend_r     <= '0;
      valid_r    <= '0;
      seq_r      <= '0;
    end else begin
      valid_r <= valid_nxt;

      // Loads
      if (take) begin
        ret_word_r <= ret_word_r + 1'b1;
        if (load_done) begin
          ret_word_r <= '0;
          for (int unsigned b = 0; b < BUF_N; b++) begin
            if (load_buf_r[b]) begin
              seq_r[b] <= loaded_r;
            end
          end
          loaded_r   <= loaded_r + 1'b1;
          load_buf_r <= {load_buf_r[BUF_N-2:0], load_buf_r[BUF_N-1]};
        end
      end

      // Releases, oldest first
      pend_r <= pend_r + PEND_W'(i_release_slot) + PEND_W'(i_release_skip) - PEND_W'(release_now);
      if (release_now) begin
        rel_buf_r <= {rel_buf_r[BUF_N-2:0], rel_buf_r[BUF_N-1]};
        rd_r      <= rd_r + 1'b1;
      end
    end
  end

  // Bound of the rotated vector. The terms are formed in the cycle after the
  // first word is taken, from its copy in the buffer, because the store's read
  // data comes from another unit and leaves too little of its cycle for them.
  // The one-hot handle of that buffer travels with the sums, since the loads
  // have moved on by the time the bound is written.
  assign bound_take = take && (ret_word_r == '0);

  // verilator lint_off UNUSEDSIGNAL
  lcw_desc_t first_desc;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    first_data = '0;
    for (int unsigned b = 0; b < BUF_N; b++) begin
      if (bound_buf_r[0][b]) begin
        first_data = first_data | data_r[b][WORD_W-1:0];
      end
    end
    first_word    = lcw_rec_t'(REC_W'(first_data));
    first_desc    = ctx_desc(i_ctx, first_word.ctx);
    first_sfbc    = first_desc.mode == MODE_SFBC;
    first_rank_m1 = first_desc.rank_m1;
    pair_used     = '0;
    for (int unsigned k = 0; k < POS_N; k++) begin
      pam_shift[k] = pam_bits(first_word.mods[k]);
      for (int unsigned j = k + 1; j < POS_N; j++) begin
        if (first_sfbc) begin
          pair_used[k][j] = (k % 2 == 0) && (j == k + 1);
        end else begin
          pair_used[k][j] = (j <= 32'(first_rank_m1));
        end
      end
    end

    leaf_nxt = '0;
    for (int unsigned k = 0; k < POS_N; k++) begin
      leaf_nxt[k][0] = BOUND_W'(first_word.r_diag[k][R_W-2:0]) << pam_shift[k];
      for (int unsigned j = k + 1; j < POS_N; j++) begin
        for (int unsigned d = 0; d < DIM_N; d++) begin
          if (pair_used[k][j]) begin
            leaf_nxt[k][1+DIM_N*(j-k-1)+d] =
                spread_term(first_word.r_off[off_index(k, j)][d], pam_shift[j]);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (bound_buf_r[0] != '0) begin
      leaf_r <= leaf_nxt;
    end
    for (int unsigned k = 0; k < POS_N; k++) begin
      if (bound_buf_r[1] != '0) begin
        for (int unsigned i = 0; i < PAIR_N; i++) begin
          pair_r[k][i] <= leaf_r[k][2*i] + leaf_r[k][2*i+1];
        end
      end
      if (bound_buf_r[2] != '0) begin
        for (int unsigned i = 0; i < QUAD_N; i++) begin
          quad_r[k][i] <= pair_r[k][2*i] + pair_r[k][2*i+1];
        end
      end
    end
    for (int unsigned b = 0; b < BUF_N; b++) begin
      if (bound_buf_r[BOUND_LAT-1][b]) begin
        for (int unsigned k = 0; k < POS_N; k++) begin
          bound_r[b][k] <= quad_r[k][0] + quad_r[k][1];
        end
        bound_seq_r[b] <= bound_seq_line_r[BOUND_LAT-1];
      end
    end
  end

  // Sequence number of the record whose bound a buffer holds, for the checks
  always_ff @(posedge i_clk) begin
    bound_seq_line_r[0] <= loaded_r;
    for (int unsigned s = 1; s < BOUND_LAT; s++) begin
      bound_seq_line_r[s] <= bound_seq_line_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      bound_buf_r <= '0;
    end else begin
      bound_buf_r[0] <= bound_take ? load_buf_r : '0;
      for (int unsigned s = 1; s < BOUND_LAT; s++) begin
        bound_buf_r[s] <= bound_buf_r[s-1];
      end
    end
  end

  assign o_rec_rd        = rd_r;
  // A record counts as loaded once its last read is decided. Its data is in
  // the buffer four cycles later, and a slot admitted on this count reaches
  // the tap five cycles later at the earliest.
  assign o_rec_loaded    = req_seq_r;
  assign o_buf_valid     = valid_r;
  assign o_buf_seq       = seq_r;
  assign o_buf           = data_r;
  assign o_buf_bound     = bound_r;
  assign o_buf_bound_seq = bound_seq_r;

  // R, the modulations and the context tag sit in the first word
  if (LOW_FIELDS_W > WORD_W) begin : g_first_word_check
    $error("record fields below Q do not fit the first store word");
  end
  if (LEAF_N < 1 + DIM_N * (POS_N - 1) || BOUND_W < TERM_W + $clog2(LEAF_N)) begin : g_bound_check
    $error("bound tree too small");
  end

`ifndef SYNTHESIS
  // Reads go out only in announced cycles, and the data arrives exactly two
  // cycles after the read
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_st_rd_en |-> $past(
      i_st_free
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_st_rd_valid == in_flight_r[RD_LAT-1]);

  // Counters stay ordered: released, loaded, requested, written
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (loaded_r - rd_r) <= REC_PTR_W'(BUF_N));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (req_seq_r - loaded_r) <= REC_PTR_W'(BUF_N));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_rec_wr - rd_r) <= REC_PTR_W'(REC_N));

  // Never more pending releases than records in the store
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) pend_r <= PEND_W'(REC_N));

  // A loaded buffer holds the record the counters say
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) release_now |-> (seq_r[$clog2(
      rel_buf_r
  )] == rd_r));

  // A record names one of the contexts
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      bound_buf_r[0] != '0 |-> 32'(first_word.ctx) < CTX_N);

  // R(k,k) is never negative, so its sign bit is left out of the bound
  for (genvar k = 0; k < POS_N; k++) begin : g_diag_sign
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        bound_buf_r[0] != '0 |-> !first_word.r_diag[k][R_W-1]);
  end

  // A buffer's bound is written once per load and never while its next record loads
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot0(
      bound_buf_r[BOUND_LAT-1]
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      bound_take |-> (bound_buf_r & {BOUND_LAT{load_buf_r}}) == '0);

  // Handles stay one-hot
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot(
      load_buf_r
  ) && $onehot(
      rel_buf_r
  ));
`endif

endmodule
