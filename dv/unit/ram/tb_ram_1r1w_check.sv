// Random traffic against one lcw_ram_1r1w instance
module tb_ram_1r1w_check #(
    parameter int DEPTH  = 16,
    parameter int WIDTH  = 32,
    parameter int CYCLES = 2000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_checks,
    output int   o_errors
);

  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                  wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [     WIDTH-1:0] wr_data;
  logic                  rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic [     WIDTH-1:0] rd_data;

  lcw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  // Reference contents
  logic [WIDTH-1:0] model  [DEPTH];
  bit               written[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b++) begin
      word[b] = 1'($urandom());
    end
    return word;
  endfunction

  initial begin
    logic             expect_valid;
    logic [WIDTH-1:0] expect_data;
    int               same_address;

    o_done       = 1'b0;
    o_checks     = 0;
    o_errors     = 0;
    expect_valid = 1'b0;
    expect_data  = '0;
    same_address = 0;
    wr_en        = 1'b0;
    rd_en        = 1'b0;
    wr_addr      = '0;
    rd_addr      = '0;
    wr_data      = '0;

    repeat (CYCLES) begin
      @(negedge i_clk);

      // Check the read issued one cycle ago
      if (expect_valid) begin
        o_checks++;
        if (rd_data !== expect_data) begin
          o_errors++;
          $display("ram_1r1w %0dx%0d: read got %h, expected %h", DEPTH, WIDTH, rd_data,
                   expect_data);
        end
      end

      // Next request, often reading the address being written
      wr_en   = ($urandom_range(0, 3) != 0);
      rd_en   = ($urandom_range(0, 3) != 0);
      wr_addr = ADDR_WIDTH'($urandom_range(0, DEPTH - 1));
      rd_addr = ($urandom_range(0, 3) == 0) ? wr_addr : ADDR_WIDTH'($urandom_range(0, DEPTH - 1));
      wr_data = random_word();
      if (wr_en && rd_en && wr_addr == rd_addr && written[rd_addr]) begin
        same_address++;
      end

      // Reads see the contents before this cycle's write
      expect_valid = rd_en && written[rd_addr];
      expect_data  = model[rd_addr];
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
    end

    @(negedge i_clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    if (same_address == 0) begin
      o_errors++;
      $display("ram_1r1w %0dx%0d: no read met a write of its address", DEPTH, WIDTH);
    end
    o_done = 1'b1;
  end

endmodule
