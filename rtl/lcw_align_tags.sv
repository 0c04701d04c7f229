// Per-tag marks of the jobs an input has passed
//
// One entry of WIDTH bits for each of the 2^TAG_W tags, so a mark holds however many jobs pass
// before the start that it waits for comes. A write replaces its tag's entry. With two writes to
// one tag in a cycle, port B's value is kept. A clear empties every other entry in its cycle.
// Reset clears every entry and a flush keeps them, so the module has no flush input. The read is
// combinational.
module lcw_align_tags
  import lcw_pkg::*;
#(
    parameter int unsigned WIDTH = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic             i_wr_a,
    input  logic [TAG_W-1:0] i_wr_a_tag,
    input  logic [WIDTH-1:0] i_wr_a_val,
    input  logic             i_wr_b,
    input  logic [TAG_W-1:0] i_wr_b_tag,
    input  logic [WIDTH-1:0] i_wr_b_val,
    input  logic [TAG_W-1:0] i_rd_tag,
    output logic [WIDTH-1:0] o_rd_val
);

  localparam int unsigned TAG_N = 2 ** TAG_W;

  logic [TAG_N-1:0][WIDTH-1:0] mark_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_r <= '0;
    end else begin
      for (int unsigned t = 0; t < TAG_N; t++) begin
        if (i_wr_b && i_wr_b_tag == TAG_W'(t)) begin
          mark_r[t] <= i_wr_b_val;
        end else if (i_wr_a && i_wr_a_tag == TAG_W'(t)) begin
          mark_r[t] <= i_wr_a_val;
        end else if (i_clear) begin
          mark_r[t] <= '0;
        end
      end
    end
  end

  assign o_rd_val = mark_r[i_rd_tag];

`ifndef SYNTHESIS
  // A written entry holds its value, port B's when both ports name it
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_b |=> mark_r[$past(
      i_wr_b_tag
  )] == $past(
      i_wr_b_val
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_a && !(i_wr_b && i_wr_b_tag == i_wr_a_tag) |=>
      mark_r[$past(
      i_wr_a_tag
  )] == $past(
      i_wr_a_val
  ));

  // Without a write every entry keeps its value, or a clear empties them all
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear && !i_wr_a && !i_wr_b |=> mark_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_clear && !i_wr_a && !i_wr_b |=> mark_r == $past(
      mark_r
  ));

  // Reset clears every entry
  assert property (@(posedge i_clk) !i_rst_n |=> mark_r == '0);
`endif

endmodule
