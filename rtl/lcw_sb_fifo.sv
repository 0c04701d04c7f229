// Sideband store of a search stage: written at the stage's tap, read in order
//
// The priors of an RE wait beside its sideband in registers of their own. An
// entry's gate opens only when an RE of a prior job is written, and an
// ungated flag per entry reads the priors of every other RE as zero, so a
// closed gate's stale entry never leaves.
module lcw_sb_fifo
  import lcw_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_test_en,
    input  logic     i_wr,
    input  lcw_sb_t  i_sb,
    input  logic     i_apr_on,
    input  lcw_apr_t i_apr,
    input  logic     i_rd,
    output lcw_sb_t  o_sb,
    output logic     o_apr_on,
    output lcw_apr_t o_apr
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

  // Prior entries and their flags
  logic [DEPTH-1:0] entry_on_r;
  lcw_apr_t [DEPTH-1:0] entry_apr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_on_r <= '0;
    end else if (i_wr) begin
      entry_on_r[wr_ptr_r] <= i_apr_on;
    end
  end

  for (genvar e = 0; e < DEPTH; e++) begin : g_apr_entry
    logic entry_clk;
    logic write;
    lcw_apr_t apr_r;

    assign write = i_wr && (wr_ptr_r == PTR_W'(e));

    lcw_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (write && i_apr_on),
        .i_test_en(i_test_en),
        .o_gclk   (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      if (write) begin
        apr_r <= i_apr;
      end
    end

    assign entry_apr[e] = apr_r;
  end

  // Prior read register, same timing as the sideband's read data
  logic read_on_r;
  logic read_clk;
  lcw_apr_t read_apr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_on_r <= 1'b0;
    end else if (i_rd) begin
      read_on_r <= entry_on_r[rd_ptr_r];
    end
  end

  lcw_clock_gate u_read_gate (
      .i_clk    (i_clk),
      .i_en     (i_rd && entry_on_r[rd_ptr_r]),
      .i_test_en(i_test_en),
      .o_gclk   (read_clk)
  );

  always_ff @(posedge read_clk) begin
    if (i_rd) begin
      read_apr_r <= entry_apr[rd_ptr_r];
    end
  end

  assign o_apr_on = read_on_r;
  assign o_apr = read_on_r ? read_apr_r : '0;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // An RE without priors leaves with zero priors
  a_apr_off :
  assert property (i_rd && !entry_on_r[rd_ptr_r] |=> o_apr == '0);

  // Occupancy, so that neither side overruns the other
  int unsigned fill;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill <= 0;
    end else begin
      fill <= fill + 32'(i_wr) - 32'(i_rd);
    end
  end

  a_no_overflow :
  assert property (i_wr && !i_rd |-> fill < DEPTH);

  a_no_underflow :
  assert property (i_rd |-> fill > 0);
`endif

endmodule
