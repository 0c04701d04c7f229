// Slot map of the top position: slot to parent rank, child rank and valid
//
// Slots are numbered parent by parent, L[m] children for parent rank m, so a
// slot's parent is the number of parents whose slots all lie below it and its
// child is its offset from the first slot of that parent. The last stage
// loads on i_load and holds for the three phases of a slot.
module lcw_top_slot_map
  import lcw_pkg::*;
#(
    localparam int unsigned GRID_N  = 2 ** (SYM_W - 1),
    localparam int unsigned RANK_W  = $clog2(GRID_N),
    localparam int unsigned STAGE_N = 5
) (
    input  logic      [ STAGE_N:1]             i_stage_clk,
    input  logic                               i_load,
    input  lcw_lval_t [GRID_N-1:0]             i_lvec,
    output logic      [SLOT_N-1:0][RANK_W-1:0] o_parent,
    output lcw_lval_t [SLOT_N-1:0]             o_child,
    output logic      [SLOT_N-1:0]             o_valid,
    output logic      [LANE_N-1:0]             o_phase0_load
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUP_N = GRID_N / GROUP;
  localparam int unsigned PART_W = LVAL_W + $clog2(GROUP);
  localparam int unsigned CUM_W = LVAL_W + RANK_W;
  localparam int unsigned COUNT_W = RANK_W + 1;

  typedef logic [PART_W-1:0] part_t;
  typedef logic [CUM_W-1:0] cum_t;

  // Stage 1: running sums inside each group of eight parents
  part_t [GRID_N-1:0] part_nxt;
  part_t [GRID_N-1:0] part_r;

  always_comb begin
    for (int unsigned g = 0; g < GROUP_N; g++) begin
      part_t sum;
      sum = '0;
      for (int unsigned i = 0; i < GROUP; i++) begin
        sum = sum + part_t'(i_lvec[GROUP*g+i]);
        part_nxt[GROUP*g+i] = sum;
      end
    end
  end

  always_ff @(posedge i_stage_clk[1]) begin
    part_r <= part_nxt;
  end

  // Stage 2: end of each parent's slots, end_r[m] = L[0] + ... + L[m]
  cum_t [GRID_N-1:0] end_nxt;
  cum_t [GRID_N-1:0] end_r;

  always_comb begin
    cum_t group_base;
    group_base = '0;
    for (int unsigned g = 0; g < GROUP_N; g++) begin
      for (int unsigned i = 0; i < GROUP; i++) begin
        end_nxt[GROUP*g+i] = group_base + cum_t'(part_r[GROUP*g+i]);
      end
      group_base = group_base + cum_t'(part_r[GROUP*g+GROUP-1]);
    end
  end

  always_ff @(posedge i_stage_clk[2]) begin
    end_r <= end_nxt;
  end

  // Stage 3: which parents end at or before each slot
  logic [SLOT_N-1:0][GRID_N-1:0] passed_r;
  cum_t [GRID_N-1:0] end_r3;

  always_ff @(posedge i_stage_clk[3]) begin
    for (int unsigned i = 0; i < SLOT_N; i++) begin
      for (int unsigned m = 0; m < GRID_N; m++) begin
        passed_r[i][m] <= end_r[m] <= cum_t'(i);
      end
    end
    end_r3 <= end_r;
  end

  // Stage 4: parent rank of each slot
  logic [SLOT_N-1:0][COUNT_W-1:0] parent_nxt;
  logic [SLOT_N-1:0][COUNT_W-1:0] parent_r;
  cum_t [GRID_N-1:0] end_r4;

  always_comb begin
    for (int unsigned i = 0; i < SLOT_N; i++) begin
      parent_nxt[i] = '0;
      for (int unsigned m = 0; m < GRID_N; m++) begin
        parent_nxt[i] = parent_nxt[i] + COUNT_W'(passed_r[i][m]);
      end
    end
  end

  always_ff @(posedge i_stage_clk[4]) begin
    parent_r <= parent_nxt;
    end_r4   <= end_r3;
  end

  // Stage 5: child rank and valid, held for the phases
  logic [SLOT_N-1:0][RANK_W-1:0] parent_out_nxt;
  lcw_lval_t [SLOT_N-1:0] child_nxt;
  logic [SLOT_N-1:0] valid_nxt;

  always_comb begin
    for (int unsigned i = 0; i < SLOT_N; i++) begin
      cum_t start;
      start = (parent_r[i] == '0) ? '0 : end_r4[parent_r[i][RANK_W-1:0]-1'b1];
      parent_out_nxt[i] = parent_r[i][RANK_W-1:0];
      child_nxt[i] = lcw_lval_t'(cum_t'(i) - start);
      valid_nxt[i] = lcw_gate_pkg::slot_filled(32'(end_r4[GRID_N-1]), i);
    end
  end

  always_ff @(posedge i_stage_clk[5]) begin
    if (i_load) begin
      o_parent <= parent_out_nxt;
      o_child  <= child_nxt;
      o_valid  <= valid_nxt;
    end
  end

  assign o_phase0_load = valid_nxt[LANE_N-1:0];

endmodule
