// One-port RAM
module lcw_ram_1p #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 256,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic                  i_wr,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wr_data,
    output logic [     WIDTH-1:0] o_rd_data
);

  // Read data is valid only in the cycle after a read (i_en without i_wr).

  // The stock flow refuses flop memories over this size
  localparam int FLOP_LIMIT_BITS = 4096;

  localparam int MACRO_DEPTH = 64;
  localparam int MACRO_WIDTH = 256;
  localparam int MACRO_ADDR_WIDTH = 6;

  if (DEPTH * WIDTH > FLOP_LIMIT_BITS) begin : g_macro
    localparam int TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED_WIDTH = TILES * MACRO_WIDTH;

    logic [MACRO_ADDR_WIDTH-1:0] addr;
    logic [    PADDED_WIDTH-1:0] wr_data;
    logic [    PADDED_WIDTH-1:0] rd_data;

    if (DEPTH > MACRO_DEPTH) begin : g_no_macro
      $error("lcw_ram_1p: no RAM macro holds %0d words", DEPTH);
    end

    assign addr      = MACRO_ADDR_WIDTH'(i_addr);
    assign wr_data   = PADDED_WIDTH'(i_wr_data);
    assign o_rd_data = rd_data[WIDTH-1:0];

    // RAM columns side by side
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      fakeram7_64x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_wr),
          .addr_in(addr),
          .wd_in  (wr_data[tile*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (rd_data[tile*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r     [DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_wr) begin
        mem_r[i_addr] <= i_wr_data;
      end
      if (i_en && !i_wr) begin
        rd_data_r <= mem_r[i_addr];
      end
    end

    assign o_rd_data = rd_data_r;
  end

`ifndef SYNTHESIS
  if (DEPTH < (1 << ADDR_WIDTH)) begin : g_address_checks
    a_addr_range :
    assert property (@(posedge i_clk) i_en |-> i_addr < ADDR_WIDTH'(DEPTH));
  end
`endif

endmodule
