// Record buffers of the rotation unit
//
// Records are read from the factorization store in sequence order, three words
// each, into three buffers used round robin. A read is decided in a cycle in
// which the QR unit announces the next one free and is sent from a register in
// that next cycle. A buffer is released in order, by the last slot of its group
// or by a skip, and releases that arrive before their record is loaded wait
// until it is.
module lcw_rot_buf
  import lcw_pkg::*;
#(
    parameter int unsigned BUF_N = 3
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_flush,
    input  logic                                       i_st_free,
    output logic                                       o_st_rd_en,
    output logic     [STORE_ADDR_W-1:0]                o_st_rd_addr,
    input  logic                                       i_st_rd_valid,
    input  logic     [      WORD_W-1:0]                i_st_rd_data,
    input  logic     [   REC_PTR_W-1:0]                i_rec_wr,
    output logic     [   REC_PTR_W-1:0]                o_rec_rd,
    output logic     [   REC_PTR_W-1:0]                o_rec_loaded,
    input  logic                                       i_release_slot,
    input  logic                                       i_release_skip,
    output logic     [       BUF_N-1:0]                o_buf_valid,
    output logic     [       BUF_N-1:0][REC_PTR_W-1:0] o_buf_seq,
    output lcw_rec_t [       BUF_N-1:0]                o_buf
);

  localparam int unsigned LAST_W = REC_W - (REC_WORDS - 1) * WORD_W;
  localparam int unsigned RD_LAT = 2;
  localparam int unsigned PEND_W = REC_PTR_W + 1;

  // Store reads
  logic [   REC_PTR_W-1:0]                req_seq_r;
  logic [  REC_WORD_W-1:0]                req_word_r;
  logic [   REC_PTR_W-1:0]                req_ahead;
  logic [   REC_PTR_W-1:0]                req_written;
  logic                                   req_nxt;
  logic                                   req_r;
  logic [STORE_ADDR_W-1:0]                req_addr_r;
  logic [      RD_LAT-1:0]                in_flight_r;
  logic                                   take;

  // Returned words, and one-hot handles of the buffer loading and the oldest
  logic [  REC_WORD_W-1:0]                ret_word_r;
  logic [       BUF_N-1:0]                load_buf_r;
  logic [   REC_PTR_W-1:0]                loaded_r;

  // Releases
  logic [      PEND_W-1:0]                pend_r;
  logic [       BUF_N-1:0]                rel_buf_r;
  logic [   REC_PTR_W-1:0]                rd_r;
  logic                                   release_now;
  logic                                   load_done;

  // Buffers
  logic [       BUF_N-1:0]                valid_r;
  logic [       BUF_N-1:0]                valid_nxt;
  logic [       BUF_N-1:0][REC_PTR_W-1:0] seq_r;
  logic [       BUF_N-1:0][    REC_W-1:0] data_r;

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

  assign o_rec_rd     = rd_r;
  // A record counts as loaded once its last read is decided. Its data is in
  // the buffer four cycles later, and a slot admitted on this count reaches
  // the tap five cycles later at the earliest.
  assign o_rec_loaded = req_seq_r;
  assign o_buf_valid  = valid_r;
  assign o_buf_seq    = seq_r;
  assign o_buf        = data_r;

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

  // Handles stay one-hot
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot(
      load_buf_r
  ) && $onehot(
      rel_buf_r
  ));
`endif

endmodule
