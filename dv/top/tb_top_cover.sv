// Cover points of the top-level test plan
module tb_top_cover (
    input logic                                i_clk,
    input logic                                i_rst_n,
    // AXI4-Lite
    input logic                                i_awvalid,
    input logic                                i_awready,
    input logic [                        11:0] i_awaddr,
    input logic                                i_wvalid,
    input logic                                i_wready,
    input logic [                        31:0] i_wdata,
    input logic [                         3:0] i_wstrb,
    input logic                                i_bvalid,
    input logic                                i_bready,
    input logic [                         1:0] i_bresp,
    input logic                                i_arvalid,
    input logic                                i_arready,
    input logic [                        11:0] i_araddr,
    input logic                                i_rvalid,
    input logic                                i_rready,
    input logic [                        31:0] i_rdata,
    // Streams
    input logic                                i_rx_tvalid,
    input logic                                i_rx_tready,
    input logic                                i_ch_tvalid,
    input logic                                i_ch_tready,
    input logic                                i_ch_tlast,
    input logic                                i_apr_tvalid,
    input logic                                i_apr_tready,
    input logic                                i_apr_tlast,
    input logic                                i_llr_tvalid,
    input logic                                i_llr_tready,
    input logic [                        15:0] i_llr_tkeep,
    input logic [                        26:0] i_llr_tuser,
    input logic                                i_llr_tlast,
    input logic                                i_irq,
    // Testbench state, settled before each rising edge
    input int                                  i_job_mode,
    input int                                  i_job_rank,
    input int                                  i_job_mod,
    input bit                                  i_job_ant2,
    input int                                  i_job_antennas,
    input bit                                  i_job_apr,
    input int                                  i_beat_index,
    input int                                  i_outstanding,
    input int                                  i_pending,
    // Jobs committed and not yet closed at the output, the shadow's own included
    input int                                  i_open_jobs,
    input int                                  i_sfbc_gaps,
    // Eight-antenna input events of the last edge: a first beat held, a wrong-length RE by
    // form (half flag on a first beat, second beat without it, first beat with TLAST), a
    // five-beat packet cut short or too long, and a job change between antenna counts with
    // the previous job in flight (10 times the old count plus the new one, 0 for none)
    input bit                                  i_half_held,
    input logic [                         2:0] i_half_form,
    input logic                                i_ch_short5,
    input logic                                i_ch_long5,
    input int                                  i_antenna_change,
    // Gate groups opened and left closed by the RE the gating monitor checked, and its mode
    input int                                  i_gate_mode,
    input logic [tb_top_gate_pkg::GROUP_N-1:0] i_gate_open,
    input logic [tb_top_gate_pkg::GROUP_N-1:0] i_gate_closed
);

  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_ERR_STATUS = 12'h018;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int MODE_SU = 0;
  localparam int MODE_MU = 1;
  localparam int MODE_SFBC = 2;
  // Sparse refusals hold admission, so the REs of the 46 slots in flight wait. Refusals that
  // keep pace with the free beat cycles fill every one of the 64 output credits.
  localparam int OUTSTANDING_MOST = 46;
  localparam int CREDITS = 64;
  // Twelve contexts and the shadow hold at most 13 jobs, so a 14th open job means that a job
  // was retired and its context copied anew while its groups still wait in the output buffer.
  localparam int CONTEXTS = 12;
  localparam int REUSED_OPEN_JOBS = CONTEXTS + 2;
  localparam int QAM1024 = 4;
  localparam int EOG = 24;
  localparam int ERROR = 25;
  localparam int FLUSH = 26;

  logic aw_hs;
  logic w_hs;
  logic ar_hs;
  logic b_hs;
  logic r_hs;
  logic ch_hs;
  logic llr_hs;
  logic apr_hs;
  logic apr_group;
  assign apr_hs = i_apr_tvalid && i_apr_tready;
  assign apr_group = llr_hs && i_job_apr && !i_llr_tuser[FLUSH];
  assign aw_hs = i_awvalid && i_awready;
  assign w_hs = i_wvalid && i_wready;
  assign ar_hs = i_arvalid && i_arready;
  assign b_hs = i_bvalid && i_bready;
  assign r_hs = i_rvalid && i_rready;
  assign ch_hs = i_ch_tvalid && i_ch_tready;
  assign llr_hs = i_llr_tvalid && i_llr_tready;

  // Write halves, read address and open packets
  logic        aw_done_r;
  logic        w_done_r;
  logic [11:0] write_addr_r;
  logic [31:0] write_data_r;
  logic [ 3:0] write_strb_r;
  logic [11:0] read_addr_r;
  logic        ch_open_r;
  logic        llr_open_r;

  logic        group_end;
  logic        write_fire;
  logic [11:0] write_addr;
  logic [31:0] write_data;
  logic [ 3:0] write_strb;
  logic        flush_write;
  logic        beat_first;

  assign write_fire  = (aw_hs || aw_done_r) && (w_hs || w_done_r);
  assign write_addr  = aw_hs ? i_awaddr : write_addr_r;
  assign write_data  = w_hs ? i_wdata : write_data_r;
  assign write_strb  = w_hs ? i_wstrb : write_strb_r;
  assign flush_write = write_fire && write_addr == ADDR_CTRL && write_data[0] && write_strb[0];
  assign beat_first  = i_beat_index == 0;
  assign group_end   = llr_hs && i_llr_tuser[EOG] && !i_llr_tuser[FLUSH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_done_r    <= 1'b0;
      w_done_r     <= 1'b0;
      write_addr_r <= '0;
      write_data_r <= '0;
      write_strb_r <= '0;
      read_addr_r  <= '0;
      ch_open_r    <= 1'b0;
      llr_open_r   <= 1'b0;
    end else begin
      aw_done_r <= (aw_hs || aw_done_r) && !write_fire;
      w_done_r  <= (w_hs || w_done_r) && !write_fire;
      if (aw_hs) write_addr_r <= i_awaddr;
      if (w_hs) begin
        write_data_r <= i_wdata;
        write_strb_r <= i_wstrb;
      end
      if (ar_hs) read_addr_r <= i_araddr;
      if (ch_hs) ch_open_r <= !i_ch_tlast;
      if (llr_hs) llr_open_r <= !i_llr_tlast;
    end
  end

`ifndef SYNTHESIS
  // Gate groups opened and left closed per mode. Modes that the gating rule never opens or
  // never closes a group in have no bin (doc/test_plan.rst).
  int gate_open_mode  [tb_top_gate_pkg::GROUP_N];
  int gate_closed_mode[tb_top_gate_pkg::GROUP_N];

  always_comb begin
    for (int g = 0; g < tb_top_gate_pkg::GROUP_N; g++) begin
      gate_open_mode[g]   = i_gate_open[g] ? i_gate_mode : -1;
      gate_closed_mode[g] = i_gate_closed[g] ? i_gate_mode : -1;
    end
  end

  covergroup gate_cover @(posedge i_clk);
    top_search_open: coverpoint gate_open_mode[tb_top_gate_pkg::TOP_SEARCH] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    top_search_closed: coverpoint gate_closed_mode[tb_top_gate_pkg::TOP_SEARCH] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    top_lane_open: coverpoint gate_open_mode[tb_top_gate_pkg::TOP_LANE] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    top_lane_closed: coverpoint gate_closed_mode[tb_top_gate_pkg::TOP_LANE] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    lower_slot_open: coverpoint gate_open_mode[tb_top_gate_pkg::LOWER_SLOT] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    lower_slot_closed: coverpoint gate_closed_mode[tb_top_gate_pkg::LOWER_SLOT] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    lower_rprod_open: coverpoint gate_open_mode[tb_top_gate_pkg::LOWER_RPROD] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    lower_rprod_closed: coverpoint gate_closed_mode[tb_top_gate_pkg::LOWER_RPROD] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    lower_in_open: coverpoint gate_open_mode[tb_top_gate_pkg::LOWER_IN] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    lower_in_closed: coverpoint gate_closed_mode[tb_top_gate_pkg::LOWER_IN] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    lower_pos_open: coverpoint gate_open_mode[tb_top_gate_pkg::LOWER_POS] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    lower_pos_closed: coverpoint gate_closed_mode[tb_top_gate_pkg::LOWER_POS] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    lower_wait_open: coverpoint gate_open_mode[tb_top_gate_pkg::LOWER_WAIT] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    lower_wait_closed: coverpoint gate_closed_mode[tb_top_gate_pkg::LOWER_WAIT] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    chyp_obs_open: coverpoint gate_open_mode[tb_top_gate_pkg::CHYP_OBS] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    chyp_obs_closed: coverpoint gate_closed_mode[tb_top_gate_pkg::CHYP_OBS] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    chyp_flip_shared_open: coverpoint gate_open_mode[tb_top_gate_pkg::CHYP_FLIP_SHARED] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    chyp_flip_shared_closed: coverpoint gate_closed_mode[tb_top_gate_pkg::CHYP_FLIP_SHARED] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    chyp_flip_lane_open: coverpoint gate_open_mode[tb_top_gate_pkg::CHYP_FLIP_LANE] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    chyp_flip_lane_closed: coverpoint gate_closed_mode[tb_top_gate_pkg::CHYP_FLIP_LANE] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    chyp_redetect_a_open: coverpoint gate_open_mode[tb_top_gate_pkg::CHYP_REDETECT_A] {
      bins su = {tb_top_gate_pkg::COVER_SU}; bins mu = {tb_top_gate_pkg::COVER_MU};
    }
    chyp_redetect_a_closed: coverpoint gate_closed_mode[tb_top_gate_pkg::CHYP_REDETECT_A] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    chyp_redetect_b_open: coverpoint gate_open_mode[tb_top_gate_pkg::CHYP_REDETECT_B] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    chyp_redetect_b_closed: coverpoint gate_closed_mode[tb_top_gate_pkg::CHYP_REDETECT_B] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    llr_comb_open: coverpoint gate_open_mode[tb_top_gate_pkg::LLR_COMB] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    llr_comb_closed: coverpoint gate_closed_mode[tb_top_gate_pkg::LLR_COMB] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    llr_comb_scale_open: coverpoint gate_open_mode[tb_top_gate_pkg::LLR_COMB_SCALE] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    llr_comb_scale_closed: coverpoint gate_closed_mode[tb_top_gate_pkg::LLR_COMB_SCALE] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    llr_search_scale_open: coverpoint gate_open_mode[tb_top_gate_pkg::LLR_SEARCH_SCALE] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    llr_search_scale_closed: coverpoint gate_closed_mode[tb_top_gate_pkg::LLR_SEARCH_SCALE] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    rot_ant_hi_open: coverpoint gate_open_mode[tb_top_gate_pkg::ROT_ANT_HI] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
    }
    rot_ant_hi_closed: coverpoint gate_closed_mode[tb_top_gate_pkg::ROT_ANT_HI] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
    rot_ant_mid_open: coverpoint gate_open_mode[tb_top_gate_pkg::ROT_ANT_MID] {
      bins su = {tb_top_gate_pkg::COVER_SU};
      bins mu = {tb_top_gate_pkg::COVER_MU};
      bins sfbc = {tb_top_gate_pkg::COVER_SFBC};
    }
    rot_ant_mid_closed: coverpoint gate_closed_mode[tb_top_gate_pkg::ROT_ANT_MID] {
      bins x2 = {tb_top_gate_pkg::COVER_X2};
    }
  endgroup

  gate_cover gate_cover_inst = new;

  // 1024-QAM at each tree position of the REs that the gating monitor checked. Each function
  // gives the rank of an RE that fits, and 0 otherwise.
  function automatic bit checked_qam1024(int mode, bit ant2, int position);
    return tb_top_gate_pkg::checked_valid && tb_top_gate_pkg::checked.mode == mode &&
        tb_top_gate_pkg::checked.ant2 == ant2 && position < tb_top_gate_pkg::checked.rank &&
        tb_top_gate_pkg::checked.mods[position] == QAM1024;
  endfunction

  function automatic int su_rank(bit ant2, int position);
    return checked_qam1024(MODE_SU, ant2, position) ? tb_top_gate_pkg::checked.rank : 0;
  endfunction

  // An interfering layer, below the wanted one
  function automatic int mu_rank(bit ant2, int position);
    return checked_qam1024(MODE_MU, ant2, position) &&
        position < tb_top_gate_pkg::checked.rank - 1 ? tb_top_gate_pkg::checked.rank : 0;
  endfunction

  // The wanted layer, which the ordering puts on top
  function automatic int wanted_rank(bit ant2, int layer);
    return checked_qam1024(MODE_MU, ant2, tb_top_gate_pkg::checked.rank - 1) &&
        tb_top_gate_pkg::checked.wanted == layer ? tb_top_gate_pkg::checked.rank : 0;
  endfunction

  function automatic int sfbc_antennas();
    if (checked_qam1024(MODE_SFBC, 0, 0)) return 4;
    return checked_qam1024(MODE_SFBC, 1, 0) ? 2 : 0;
  endfunction

  // verilog_format: off
  covergroup qam1024_cover @(posedge i_clk);
    su_position0: coverpoint su_rank(0, 0) {
      bins rank1 = {1};
      bins rank2 = {2};
      bins rank3 = {3};
      bins rank4 = {4};
    }
    su_position1: coverpoint su_rank(0, 1) {
      bins rank2 = {2};
      bins rank3 = {3};
      bins rank4 = {4};
    }
    su_position2: coverpoint su_rank(0, 2) {
      bins rank3 = {3};
      bins rank4 = {4};
    }
    su_position3: coverpoint su_rank(0, 3) {
      bins rank4 = {4};
    }
    mu_wanted0: coverpoint wanted_rank(0, 0) {
      bins rank2 = {2};
      bins rank3 = {3};
      bins rank4 = {4};
    }
    mu_wanted1: coverpoint wanted_rank(0, 1) {
      bins rank2 = {2};
      bins rank3 = {3};
      bins rank4 = {4};
    }
    mu_wanted2: coverpoint wanted_rank(0, 2) {
      bins rank3 = {3};
      bins rank4 = {4};
    }
    mu_wanted3: coverpoint wanted_rank(0, 3) {
      bins rank4 = {4};
    }
    mu_position0: coverpoint mu_rank(0, 0) {
      bins rank2 = {2};
      bins rank3 = {3};
      bins rank4 = {4};
    }
    mu_position1: coverpoint mu_rank(0, 1) {
      bins rank3 = {3};
      bins rank4 = {4};
    }
    mu_position2: coverpoint mu_rank(0, 2) {
      bins rank4 = {4};
    }
    sfbc: coverpoint sfbc_antennas() {
      bins four_antennas = {4};
      bins two_antennas = {2};
    }
    x2_su_position0: coverpoint su_rank(1, 0) {
      bins rank1 = {1};
      bins rank2 = {2};
    }
    x2_su_position1: coverpoint su_rank(1, 1) {
      bins rank2 = {2};
    }
    x2_mu_wanted0: coverpoint wanted_rank(1, 0) {
      bins rank2 = {2};
    }
    x2_mu_wanted1: coverpoint wanted_rank(1, 1) {
      bins rank2 = {2};
    }
    x2_mu_position0: coverpoint mu_rank(1, 0) {
      bins rank2 = {2};
    }
  endgroup
  // verilog_format: on

  qam1024_cover qam1024_cover_inst = new;

  // Mode, rank and antennas of the job at the output
  su_rank1 :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_SU && i_job_rank == 1);
  su_rank2 :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_SU && i_job_rank == 2);
  su_rank3 :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_SU && i_job_rank == 3);
  su_rank4 :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_SU && i_job_rank == 4);
  mu_rank2 :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_MU && i_job_rank == 2);
  mu_rank3 :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_MU && i_job_rank == 3);
  mu_rank4 :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_MU && i_job_rank == 4);
  sfbc :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_SFBC);
  two_antennas :
  cover property (@(posedge i_clk) llr_hs && i_job_ant2);

  // Jobs with priors per mode, rank and antenna count
  apr_su_rank1 :
  cover property (@(posedge i_clk) apr_group && i_job_mode == MODE_SU && i_job_rank == 1);
  apr_su_rank2 :
  cover property (@(posedge i_clk) apr_group && i_job_mode == MODE_SU && i_job_rank == 2);
  apr_su_rank3 :
  cover property (@(posedge i_clk) apr_group && i_job_mode == MODE_SU && i_job_rank == 3);
  apr_su_rank4 :
  cover property (@(posedge i_clk) apr_group && i_job_mode == MODE_SU && i_job_rank == 4);
  apr_mu :
  cover property (@(posedge i_clk) apr_group && i_job_mode == MODE_MU);
  apr_sfbc :
  cover property (@(posedge i_clk) apr_group && i_job_mode == MODE_SFBC);
  apr_antennas2 :
  cover property (@(posedge i_clk) apr_group && i_job_antennas == 2);
  apr_antennas4 :
  cover property (@(posedge i_clk) apr_group && i_job_antennas == 4);
  apr_antennas8 :
  cover property (@(posedge i_clk) apr_group && i_job_antennas == 8);
  apr_qam1024 :
  cover property (@(posedge i_clk) apr_group && i_job_mod == QAM1024);
  apr_three_beats :
  cover property (@(posedge i_clk) apr_group && i_llr_tuser[EOG] && i_beat_index == 2);
  apr_flagged_group :
  cover property (@(posedge i_clk) apr_group && i_llr_tuser[ERROR] && !i_llr_tlast);
  apr_after_plain :
  cover property (@(posedge i_clk) llr_hs && i_llr_tlast && !i_job_apr ##1 i_job_apr);
  plain_after_apr :
  cover property (@(posedge i_clk) llr_hs && i_llr_tlast && i_job_apr ##1 !i_job_apr);

  // Prior stream flow
  apr_waits :
  cover property (@(posedge i_clk) i_rst_n && i_apr_tvalid && !i_apr_tready);
  apr_three_in_a_row :
  cover property (@(posedge i_clk) apr_hs ##1 apr_hs ##1 apr_hs);
  apr_waits_llr_held :
  cover property (@(posedge i_clk) i_rst_n && i_apr_tvalid && !i_apr_tready && i_llr_tvalid &&
                  !i_llr_tready);
  apr_last :
  cover property (@(posedge i_clk) apr_hs && i_apr_tlast);

  // Antenna count per mode
  su_antennas2 :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_SU && i_job_antennas == 2);
  su_antennas4 :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_SU && i_job_antennas == 4);
  su_antennas8 :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_SU && i_job_antennas == 8);
  su_rank1_antennas8 :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_SU && i_job_rank == 1 &&
                  i_job_antennas == 8);
  su_rank4_antennas8 :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_SU && i_job_rank == 4 &&
                  i_job_antennas == 8);
  mu_antennas2 :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_MU && i_job_antennas == 2);
  mu_antennas4 :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_MU && i_job_antennas == 4);
  mu_antennas8 :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_MU && i_job_antennas == 8);
  sfbc_antennas2 :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_SFBC && i_job_antennas == 2);
  sfbc_antennas4 :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_SFBC && i_job_antennas == 4);
  sfbc_antennas8 :
  cover property (@(posedge i_clk) llr_hs && i_job_mode == MODE_SFBC && i_job_antennas == 8);

  // Job changes between antenna counts, the previous job still in flight
  change_antennas2_to4 :
  cover property (@(posedge i_clk) i_rst_n && i_antenna_change == 24);
  change_antennas2_to8 :
  cover property (@(posedge i_clk) i_rst_n && i_antenna_change == 28);
  change_antennas4_to2 :
  cover property (@(posedge i_clk) i_rst_n && i_antenna_change == 42);
  change_antennas4_to8 :
  cover property (@(posedge i_clk) i_rst_n && i_antenna_change == 48);
  change_antennas8_to2 :
  cover property (@(posedge i_clk) i_rst_n && i_antenna_change == 82);
  change_antennas8_to4 :
  cover property (@(posedge i_clk) i_rst_n && i_antenna_change == 84);

  // Eight-antenna REs and channel packets of the wrong length
  rx_half_on_first :
  cover property (@(posedge i_clk) i_rst_n && i_half_form[0]);
  rx_half_missing :
  cover property (@(posedge i_clk) i_rst_n && i_half_form[1]);
  rx_half_first_last :
  cover property (@(posedge i_clk) i_rst_n && i_half_form[2]);
  ch_short_five_beats :
  cover property (@(posedge i_clk) i_rst_n && i_ch_short5);
  ch_long_five_beats :
  cover property (@(posedge i_clk) i_rst_n && i_ch_long5);

  // Modulation of the first layer sent
  mod_qpsk :
  cover property (@(posedge i_clk) llr_hs && i_job_mod == 0);
  mod_qam16 :
  cover property (@(posedge i_clk) llr_hs && i_job_mod == 1);
  mod_qam64 :
  cover property (@(posedge i_clk) llr_hs && i_job_mod == 2);
  mod_qam256 :
  cover property (@(posedge i_clk) llr_hs && i_job_mod == 3);
  mod_qam1024 :
  cover property (@(posedge i_clk) llr_hs && i_job_mod == QAM1024);

  // TKEEP of a group's first beat
  keep_first_2 :
  cover property (@(posedge i_clk) llr_hs && beat_first && i_llr_tkeep == 16'h0003);
  keep_first_4 :
  cover property (@(posedge i_clk) llr_hs && beat_first && i_llr_tkeep == 16'h000F);
  keep_first_6 :
  cover property (@(posedge i_clk) llr_hs && beat_first && i_llr_tkeep == 16'h003F);
  keep_first_8 :
  cover property (@(posedge i_clk) llr_hs && beat_first && i_llr_tkeep == 16'h00FF);
  keep_first_10 :
  cover property (@(posedge i_clk) llr_hs && beat_first && i_llr_tkeep == 16'h03FF);
  keep_first_12 :
  cover property (@(posedge i_clk) llr_hs && beat_first && i_llr_tkeep == 16'h0FFF);
  keep_first_14 :
  cover property (@(posedge i_clk) llr_hs && beat_first && i_llr_tkeep == 16'h3FFF);
  keep_first_16 :
  cover property (@(posedge i_clk) llr_hs && beat_first && i_llr_tkeep == 16'hFFFF);

  // TKEEP of a group's second beat
  keep_second_2 :
  cover property (@(posedge i_clk) llr_hs && !beat_first && i_llr_tkeep == 16'h0003);
  keep_second_4 :
  cover property (@(posedge i_clk) llr_hs && !beat_first && i_llr_tkeep == 16'h000F);
  keep_second_6 :
  cover property (@(posedge i_clk) llr_hs && !beat_first && i_llr_tkeep == 16'h003F);
  keep_second_8 :
  cover property (@(posedge i_clk) llr_hs && !beat_first && i_llr_tkeep == 16'h00FF);
  keep_second_10 :
  cover property (@(posedge i_clk) llr_hs && !beat_first && i_llr_tkeep == 16'h03FF);
  keep_second_12 :
  cover property (@(posedge i_clk) llr_hs && !beat_first && i_llr_tkeep == 16'h0FFF);
  keep_second_14 :
  cover property (@(posedge i_clk) llr_hs && !beat_first && i_llr_tkeep == 16'h3FFF);
  keep_second_16 :
  cover property (@(posedge i_clk) llr_hs && !beat_first && i_llr_tkeep == 16'hFFFF);

  // TKEEP of a group's third beat, which holds LLRs 32 to 39
  keep_third_2 :
  cover property (@(posedge i_clk) llr_hs && i_beat_index == 2 && i_llr_tkeep == 16'h0003);
  keep_third_4 :
  cover property (@(posedge i_clk) llr_hs && i_beat_index == 2 && i_llr_tkeep == 16'h000F);
  keep_third_6 :
  cover property (@(posedge i_clk) llr_hs && i_beat_index == 2 && i_llr_tkeep == 16'h003F);
  keep_third_8 :
  cover property (@(posedge i_clk) llr_hs && i_beat_index == 2 && i_llr_tkeep == 16'h00FF);

  // Groups of one, two and three beats, and three-beat groups back to back
  group_one_beat :
  cover property (@(posedge i_clk) group_end && i_beat_index == 0);
  group_two_beats :
  cover property (@(posedge i_clk) group_end && i_beat_index == 1);
  group_three_beats :
  cover property (@(posedge i_clk) group_end && i_beat_index == 2);
  three_beat_groups_back_to_back :
  cover property (@(posedge i_clk) group_end && i_beat_index == 2 ##1 llr_hs ##1 llr_hs ##1
                  group_end && i_beat_index == 2);

  // Output framing and flow
  two_beat_group :
  cover property (@(posedge i_clk) llr_hs && !i_llr_tuser[EOG] ##1 llr_hs && i_llr_tuser[EOG]);
  jobs_back_to_back :
  cover property (@(posedge i_clk) llr_hs && i_llr_tlast ##1 llr_hs);
  llr_beat_held :
  cover property (@(posedge i_clk) i_llr_tvalid && !i_llr_tready ##1 llr_hs);
  outstanding_most :
  cover property (@(posedge i_clk) i_rst_n && i_outstanding == OUTSTANDING_MOST);
  outstanding_credits :
  cover property (@(posedge i_clk) i_rst_n && i_outstanding == CREDITS);
  rx_waits :
  cover property (@(posedge i_clk) i_rst_n && i_rx_tvalid && !i_rx_tready);
  ch_waits :
  cover property (@(posedge i_clk) i_rst_n && i_ch_tvalid && !i_ch_tready);
  sfbc_pair_gap :
  cover property (@(posedge i_clk) $changed(i_sfbc_gaps) && i_sfbc_gaps > 0);

  // Error flags on the output
  flagged_group :
  cover property (@(posedge i_clk) llr_hs && i_llr_tuser[ERROR] && !i_llr_tlast);
  fill_group :
  cover property (@(posedge i_clk) llr_hs && i_llr_tuser[ERROR] && i_llr_tlast &&
                  !i_llr_tuser[FLUSH]);

  // ERR_STATUS bits read back set
  err_desc :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_ERR_STATUS && i_rdata[0]);
  err_busy :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_ERR_STATUS && i_rdata[1]);
  err_rx_short :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_ERR_STATUS && i_rdata[2]);
  err_rx_long :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_ERR_STATUS && i_rdata[3]);
  err_rx_start :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_ERR_STATUS && i_rdata[4]);
  err_ch_short :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_ERR_STATUS && i_rdata[5]);
  err_ch_long :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_ERR_STATUS && i_rdata[6]);
  err_ch_start :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_ERR_STATUS && i_rdata[7]);
  err_ch_end_early :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_ERR_STATUS && i_rdata[8]);
  err_ch_end_missing :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_ERR_STATUS && i_rdata[9]);
  err_sfbc_lone :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_ERR_STATUS && i_rdata[10]);
  err_job_cut :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_ERR_STATUS && i_rdata[11]);
  err_rx_half :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_ERR_STATUS && i_rdata[12]);
  err_apr_short :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_ERR_STATUS && i_rdata[13]);
  err_apr_long :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_ERR_STATUS && i_rdata[14]);
  err_apr_start :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_ERR_STATUS && i_rdata[15]);
  err_apr_cut :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_ERR_STATUS && i_rdata[16]);

  // Register port
  aw_before_w :
  cover property (@(posedge i_clk) aw_hs && !w_hs && !w_done_r);
  w_before_aw :
  cover property (@(posedge i_clk) w_hs && !aw_hs && !aw_done_r);
  aw_with_w :
  cover property (@(posedge i_clk) aw_hs && w_hs);
  write_slverr :
  cover property (@(posedge i_clk) b_hs && i_bresp == SLVERR);
  shadow_pending_read :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_STATUS && i_rdata[0]);
  irq_raised :
  cover property (@(posedge i_clk) i_rst_n && !i_irq ##1 i_irq);

  // Job contexts
  contexts_full_read :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_STATUS &&
                  i_rdata[7:4] == 4'(CONTEXTS));
  commit_held_read :
  cover property (@(posedge i_clk) r_hs && read_addr_r == ADDR_STATUS && i_rdata[0] &&
                  i_rdata[7:4] == 4'(CONTEXTS));
  context_reused_buffered :
  cover property (@(posedge i_clk) i_rst_n && i_open_jobs >= REUSED_OPEN_JOBS);

  // Flush
  flush_group_held :
  cover property (@(posedge i_clk) flush_write && i_llr_tvalid && !i_llr_tready &&
                  i_beat_index == 1);
  flush_output_idle :
  cover property (@(posedge i_clk) flush_write && !i_llr_tvalid && llr_open_r);
  flush_channel_cut :
  cover property (@(posedge i_clk) flush_write && ch_open_r);
  flush_half_held :
  cover property (@(posedge i_clk) flush_write && i_half_held);
  flush_prior_waiting :
  cover property (@(posedge i_clk) flush_write && i_apr_tvalid && !i_apr_tready);
  flush_closing_beat :
  cover property (@(posedge i_clk) llr_hs && i_llr_tuser[FLUSH] && i_llr_tlast);

  // Reset under traffic, then every port asked in the first cycle after it
  reset_in_traffic :
  cover property (@(posedge i_clk) i_rst_n && i_pending > 0 ##1 !i_rst_n);
  reset_half_held :
  cover property (@(posedge i_clk) i_rst_n && i_half_held ##1 !i_rst_n);
  reset_prior_first_cycle :
  cover property (@(posedge i_clk) !i_rst_n ##1 i_rst_n && i_apr_tvalid);
  reset_first_cycle :
  cover property (@(posedge i_clk) !i_rst_n ##1 i_rst_n && i_awvalid && i_wvalid && i_arvalid &&
                  i_rx_tvalid && i_ch_tvalid && i_llr_tready);
`endif

endmodule
