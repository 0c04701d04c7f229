// One-read one-write RAM
module lcw_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 256,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_wr_addr,
    input  logic [     WIDTH-1:0] i_wr_data,
    input  logic                  i_rd_en,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data
);

  // A read and a write of the same address in one cycle return the old data.
  // Read data is valid only in the cycle after i_rd_en.

  // The stock flow refuses flop memories over this size
  localparam int FLOP_LIMIT_BITS = 4096;

  localparam int MACRO_DEPTH = 64;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_WIDTH = 6;

  if (DEPTH * WIDTH > FLOP_LIMIT_BITS) begin : g_macro
    localparam int TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED_WIDTH = TILES * MACRO_WIDTH;

    logic [MACRO_ADDR_WIDTH-1:0] wr_addr;
    logic [MACRO_ADDR_WIDTH-1:0] rd_addr;
    logic [    PADDED_WIDTH-1:0] wr_data;
    logic [    PADDED_WIDTH-1:0] rd_data;

    if (DEPTH > MACRO_DEPTH) begin : g_no_macro
      $error("lcw_ram_1r1w: no register-file macro holds %0d words", DEPTH);
    end

    assign wr_addr   = MACRO_ADDR_WIDTH'(i_wr_addr);
    assign rd_addr   = MACRO_ADDR_WIDTH'(i_rd_addr);
    assign wr_data   = PADDED_WIDTH'(i_wr_data);
    assign o_rd_data = rd_data[WIDTH-1:0];

    // Register-file columns side by side
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      fakeregfile_64x64 u_macro (
          .rclk     (i_clk),
          .ren_in   (i_rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data[tile*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (i_clk),
          .wen_in   (i_wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data[tile*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}})
      );
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r     [DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;
  end

`ifndef SYNTHESIS
  if (DEPTH < (1 << ADDR_WIDTH)) begin : g_address_checks
    a_wr_addr_range :
    assert property (@(posedge i_clk) i_wr_en |-> i_wr_addr < ADDR_WIDTH'(DEPTH));
    a_rd_addr_range :
    assert property (@(posedge i_clk) i_rd_en |-> i_rd_addr < ADDR_WIDTH'(DEPTH));
  end
`endif

endmodule
