// Sideband store of a search stage: written at the stage's tap, read in order
module lcw_sb_fifo
  import lcw_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_wr,
    input  lcw_sb_t i_sb,
    input  logic    i_rd,
    output lcw_sb_t o_sb
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned SB_W = $bits(lcw_sb_t);

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [ SB_W-1:0] rd_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
    end else begin
      if (i_wr) begin
        wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      end
      if (i_rd) begin
        rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
    end
  end

  lcw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(SB_W)
  ) u_store (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_sb),
      .i_rd_en  (i_rd),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(rd_data)
  );

  // Read data is valid in the cycle after i_rd
  assign o_sb = lcw_sb_t'(rd_data);

endmodule
