// Random traffic against one lcw_ram_1p instance
module tb_ram_1p_check #(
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

  logic                  en;
  logic                  wr;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wr_data;
  logic [     WIDTH-1:0] rd_data;

  lcw_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_en     (en),
      .i_wr     (wr),
      .i_addr   (addr),
      .i_wr_data(wr_data),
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

    o_done       = 1'b0;
    o_checks     = 0;
    o_errors     = 0;
    expect_valid = 1'b0;
    expect_data  = '0;
    en           = 1'b0;
    wr           = 1'b0;
    addr         = '0;
    wr_data      = '0;

    repeat (CYCLES) begin
      @(negedge i_clk);

      // Check the read issued one cycle ago
      if (expect_valid) begin
        o_checks++;
        if (rd_data !== expect_data) begin
          o_errors++;
          $display("ram_1p %0dx%0d: read got %h, expected %h", DEPTH, WIDTH, rd_data, expect_data);
        end
      end

      // Next request
      en           = ($urandom_range(0, 3) != 0);
      wr           = ($urandom_range(0, 1) != 0);
      addr         = ADDR_WIDTH'($urandom_range(0, DEPTH - 1));
      wr_data      = random_word();

      expect_valid = en && !wr && written[addr];
      expect_data  = model[addr];
      if (en && wr) begin
        model[addr]   = wr_data;
        written[addr] = 1'b1;
      end
    end

    @(negedge i_clk);
    en     = 1'b0;
    o_done = 1'b1;
  end

endmodule
