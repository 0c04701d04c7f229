// Response queue for the register port
module lcw_regs_queue #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 3
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_push,
    input  logic [          WIDTH-1:0] i_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count,
    output logic                       o_valid,
    input  logic                       i_ready,
    output logic [          WIDTH-1:0] o_data
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [  WIDTH-1:0] entry_r   [DEPTH];
  logic [  WIDTH-1:0] entry_nxt [DEPTH];
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] push_pos;
  logic               pop;

  assign pop = count_r != '0 && i_ready;
  assign push_pos = count_r - COUNT_W'(pop);

  // Head at entry 0
  always_comb begin
    entry_nxt = entry_r;
    if (pop) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        entry_nxt[i] = entry_r[i+1];
      end
    end
    for (int i = 0; i < DEPTH; i++) begin
      if (i_push && push_pos == COUNT_W'(i)) begin
        entry_nxt[i] = i_data;
      end
    end
    count_nxt = count_r + COUNT_W'(i_push) - COUNT_W'(pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  // Entries are data only
  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
  end

  assign o_count = count_r;
  assign o_valid = count_r != '0;
  assign o_data  = entry_r[0];

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_push || count_r < COUNT_W'(DEPTH) || pop);

  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n && o_valid && !i_ready
  ) || (o_valid && o_data == $past(
      o_data
  )));
`endif

endmodule
