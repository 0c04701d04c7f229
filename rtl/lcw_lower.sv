// Lower search stage, one tree position
//
// Every candidate lane cancels the interference of its own symbols above
// position rank-1-STAGE, slices both dimensions there and adds the PED to its
// metric. Eight lane pipelines serve the three phases of a slot. When the job's
// rank leaves no position for this stage, or the job does not search (rank 1,
// SFBC), the lanes pass through unchanged with the same latency.
module lcw_lower
  import lcw_pkg::*;
#(
    parameter int unsigned STAGE = 1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  lcw_desc_t [ CTX_N-1:0] i_ctx,
    // The stage reads only the valid bit and context of the slot record
    /* verilator lint_off UNUSEDSIGNAL */
    input  lcw_slot_t              i_tap,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lcw_sb_t                i_sb,
    input  lcw_lane_t [LANE_N-1:0] i_lane,
    output lcw_sb_t                o_sb,
    output lcw_lane_t [LANE_N-1:0] o_lane
);

  // Input register, lane pipeline, metric update, then padding to LAT_LOWER
  localparam int unsigned PAD_N = LAT_LOWER - LAT_LANE_POS - 2;
  localparam int unsigned SB_DELAY = LAT_LOWER - 1;
  localparam int unsigned SB_DEPTH = (SB_DELAY + PHASE_N - 1) / PHASE_N;

  typedef logic [$clog2(POS_N)-1:0] pos_t;

  function automatic lcw_met_t add_saturate(lcw_met_t metric, lcw_met_t ped);
    logic [MET_W:0] sum;
    sum = {1'b0, metric} + {1'b0, ped};
    return sum[MET_W] ? MET_MAX : sum[MET_W-1:0];
  endfunction

  // Position of this stage for the slot's job, from the context's mode and rank
  /* verilator lint_off UNUSEDSIGNAL */
  lcw_desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic active_nxt;
  pos_t pos_nxt;
  lcw_z_t [DIM_N-1:0] z_nxt;
  lcw_r_t r_diag_nxt;
  lcw_r_t [POS_N-1:0][DIM_N-1:0] r_row_nxt;
  lcw_mod_e mod_nxt;

  always_comb begin
    desc = i_ctx[i_tap.ctx];
    active_nxt = (desc.mode != MODE_SFBC) && (32'(desc.rank_m1) >= STAGE);
    pos_nxt = desc.rank_m1 - pos_t'(STAGE);
    z_nxt = i_sb.z[pos_nxt];
    r_diag_nxt = i_sb.r_diag[pos_nxt];
    mod_nxt = i_sb.mods[pos_nxt];
    for (int unsigned j = 0; j < POS_N; j++) begin
      r_row_nxt[j] = '0;
      if (j > 32'(pos_nxt)) begin
        r_row_nxt[j] = i_sb.r_off[off_index(32'(pos_nxt), j)];
      end
    end
  end

  // Slot values, held for the three phases
  logic active_r;
  pos_t pos_r;
  lcw_z_t [DIM_N-1:0] z_r;
  lcw_r_t r_diag_r;
  lcw_r_t [POS_N-1:0][DIM_N-1:0] r_row_r;
  lcw_mod_e mod_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      pos_r    <= '0;
    end else if (i_tap.valid) begin
      active_r <= active_nxt;
      pos_r    <= pos_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tap.valid) begin
      z_r      <= z_nxt;
      r_diag_r <= r_diag_nxt;
      r_row_r  <= r_row_nxt;
      mod_r    <= mod_nxt;
    end
  end

  // Slot window of the three phases after the tap
  logic [1:0] tap_hist_r;
  logic window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_hist_r <= '0;
    end else begin
      tap_hist_r <= {tap_hist_r[0], i_tap.valid};
    end
  end

  assign window = i_tap.valid || (|tap_hist_r);

  // Lane input register. Lanes outside the slot window are dropped, because
  // after a flush the stage above still drains slots whose taps were cleared.
  lcw_lane_t [LANE_N-1:0] lane_in_r;

  always_ff @(posedge i_clk) begin
    lane_in_r <= i_lane;
    for (int unsigned l = 0; l < LANE_N; l++) begin
      lane_in_r[l].valid <= i_rst_n && i_lane[l].valid && window;
    end
  end

  // Lane pipelines. A lane runs when it carries a candidate and the stage has
  // a position; its run bit is the enable for a clock gate on the pipeline.
  logic [LANE_N-1:0] run_in;
  lcw_sym_t [LANE_N-1:0][DIM_N-1:0] pos_sym;
  lcw_met_t [LANE_N-1:0] pos_ped;

  for (genvar l = 0; l < LANE_N; l++) begin : g_lane
    assign run_in[l] = lane_in_r[l].valid && active_r;

    // The lower stages keep no cancelled observation
    /* verilator lint_off PINCONNECTEMPTY */
    lcw_lane_pos u_lane_pos (
        .i_clk   (i_clk),
        .i_z     (z_r),
        .i_r_diag(r_diag_r),
        .i_r_row (r_row_r),
        .i_sym   (lane_in_r[l].sym),
        .i_mod   (mod_r),
        .o_e     (),
        .o_sym   (pos_sym[l]),
        .o_ped   (pos_ped[l])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Candidates wait beside their lane pipelines
  lcw_lane_t [LANE_N-1:0] lane_d[LAT_LANE_POS+1];
  logic [LANE_N-1:0] run_d[LAT_LANE_POS+1];
  pos_t pos_d[LAT_LANE_POS+1];

  assign lane_d[0] = lane_in_r;
  assign run_d[0]  = run_in;
  assign pos_d[0]  = pos_r;

  for (genvar s = 1; s <= LAT_LANE_POS; s++) begin : g_wait
    always_ff @(posedge i_clk) begin
      lane_d[s] <= lane_d[s-1];
      run_d[s]  <= run_d[s-1];
      pos_d[s]  <= pos_d[s-1];
      if (!i_rst_n) begin
        for (int unsigned l = 0; l < LANE_N; l++) begin
          lane_d[s][l].valid <= 1'b0;
        end
        run_d[s] <= '0;
      end
    end
  end

  // Write the sliced symbol and accumulate the metric
  lcw_lane_t [LANE_N-1:0] lane_upd_nxt;

  always_comb begin
    lane_upd_nxt = lane_d[LAT_LANE_POS];
    for (int unsigned l = 0; l < LANE_N; l++) begin
      if (run_d[LAT_LANE_POS][l]) begin
        lane_upd_nxt[l].sym[pos_d[LAT_LANE_POS]] = pos_sym[l];
        lane_upd_nxt[l].metric = add_saturate(lane_d[LAT_LANE_POS][l].metric, pos_ped[l]);
      end
    end
  end

  // Update register and padding
  lcw_lane_t [LANE_N-1:0] lane_out_r[PAD_N+1];

  always_ff @(posedge i_clk) begin
    lane_out_r[0] <= lane_upd_nxt;
    for (int unsigned s = 1; s <= PAD_N; s++) begin
      lane_out_r[s] <= lane_out_r[s-1];
    end
    if (!i_rst_n) begin
      for (int unsigned s = 0; s <= PAD_N; s++) begin
        for (int unsigned l = 0; l < LANE_N; l++) begin
          lane_out_r[s][l].valid <= 1'b0;
        end
      end
    end
  end

  assign o_lane = lane_out_r[PAD_N];

  // Sideband store, read one cycle ahead of the output
  logic [SB_DELAY:1] tap_d;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_d <= '0;
    end else begin
      tap_d <= {tap_d[SB_DELAY-1:1], i_tap.valid};
    end
  end

  lcw_sb_fifo #(
      .DEPTH(SB_DEPTH)
  ) u_sb_store (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wr   (i_tap.valid),
      .i_sb   (i_sb),
      .i_rd   (tap_d[SB_DELAY]),
      .o_sb   (o_sb)
  );

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Slots are at least one slot apart, which bounds the sideband store
  a_tap_spacing :
  assert property (i_tap.valid |=> !i_tap.valid ##1 !i_tap.valid);

  // Candidates run only in the three phases of a slot
  a_lane_phase :
  assert property (|run_in |-> $past(window));

  // Only lanes that carry a candidate run
  for (genvar l = 0; l < LANE_N; l++) begin : g_run_checks
    a_run_valid :
    assert property (run_d[LAT_LANE_POS][l] |-> lane_d[LAT_LANE_POS][l].valid);
  end
`endif

endmodule
