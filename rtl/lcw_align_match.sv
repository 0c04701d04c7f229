// Job-start tag search over the committed jobs an input has not started
module lcw_align_match
  import lcw_pkg::*;
#(
    parameter int unsigned JOB_W = 4
) (
    input  lcw_desc_t [ CTX_N-1:0]            i_ctx,
    input  logic      [RING_N-1:0][CTX_W-1:0] i_ring,
    input  logic      [ JOB_W-1:0]            i_head,
    input  logic      [ JOB_W-1:0]            i_tail,
    input  logic      [ TAG_W-1:0]            i_tag,
    output logic                              o_empty,
    output logic      [ CTX_W-1:0]            o_head_ctx,
    output lcw_desc_t                         o_head_desc,
    output logic                              o_hit,
    output logic                              o_hit_head
);

  localparam int unsigned RING_W = CTX_W;

  logic [ JOB_W-1:0] count;
  logic [ CTX_N-1:0] match;

  // Tag compares of every context number the ring can hold. Numbers from CTX_N up name no
  // context and compare false.
  logic [RING_N-1:0] tag_equal;

  always_comb begin
    tag_equal = '0;
    for (int unsigned c = 0; c < CTX_N; c++) begin
      tag_equal[c] = (i_ctx[c].tag == i_tag);
    end
  end

  assign count = i_tail - i_head;

  always_comb begin
    for (int unsigned k = 0; k < CTX_N; k++) begin
      logic [RING_W-1:0] slot;
      slot = i_head[RING_W-1:0] + RING_W'(k);
      match[k] = (JOB_W'(k) < count) && tag_equal[i_ring[slot]];
    end
  end

  assign o_empty     = (count == '0);
  assign o_head_ctx  = i_ring[i_head[RING_W-1:0]];
  assign o_head_desc = ctx_desc(i_ctx, o_head_ctx);
  assign o_hit       = |match;
  assign o_hit_head  = match[0];

endmodule
