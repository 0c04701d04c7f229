// Cover points of the constrained-random regression: mode, modulation and fault crosses
module tb_top_random_cover (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_llr_tvalid,
    input logic        i_llr_tready,
    input logic [26:0] i_llr_tuser,
    input logic        i_llr_tlast,
    input bit          i_flushing,
    // Job at the output, settled before each rising edge
    input int          i_job_mode,
    input int          i_job_rank,
    input int          i_job_mod,
    input bit          i_job_ant2,
    input bit          i_job_ant8,
    input int          i_job_clip,
    input int          i_job_group_size,
    input int          i_job_re_count,
    input int          i_pending,
    input bit          i_job_apr,
    // Modes of the committed jobs not yet closed at the output
    input logic [ 2:0] i_open_modes
);

  localparam int MODE_SU = 0;
  localparam int MODE_MU = 1;
  localparam int MODE_SFBC = 2;
  localparam int QPSK = 0;
  localparam int QAM16 = 1;
  localparam int QAM64 = 2;
  localparam int QAM256 = 3;
  localparam int QAM1024 = 4;
  localparam int GROUP_MAX = 255;
  localparam int CLIP_MAX = 127;
  localparam int EOG = 24;
  localparam int ERROR = 25;
  localparam int FLUSH = 26;

  logic llr_hs;
  logic group_end;
  logic su;
  logic mu;
  logic sfbc;
  assign llr_hs    = i_llr_tvalid && i_llr_tready && !i_llr_tuser[FLUSH];
  assign group_end = llr_hs && i_llr_tuser[EOG];
  assign su        = i_job_mode == MODE_SU;
  assign mu        = i_job_mode == MODE_MU;
  assign sfbc      = i_job_mode == MODE_SFBC;

`ifndef SYNTHESIS
  // Jobs with priors per mode, and a group flagged before the job's last
  su_priors :
  cover property (@(posedge i_clk) group_end && su && i_job_apr);
  mu_priors :
  cover property (@(posedge i_clk) group_end && mu && i_job_apr);
  sfbc_priors :
  cover property (@(posedge i_clk) group_end && sfbc && i_job_apr);
  priors_flagged_inside :
  cover property (@(posedge i_clk) group_end && i_job_apr && i_llr_tuser[ERROR] && !i_llr_tlast);

  // Single-user rank and modulation of the first layer
  su_rank1_qpsk :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 1 && i_job_mod == QPSK);
  su_rank1_qam16 :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 1 && i_job_mod == QAM16);
  su_rank1_qam64 :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 1 && i_job_mod == QAM64);
  su_rank1_qam256 :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 1 && i_job_mod == QAM256);
  su_rank1_qam1024 :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 1 && i_job_mod == QAM1024);
  su_rank2_qpsk :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 2 && i_job_mod == QPSK);
  su_rank2_qam16 :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 2 && i_job_mod == QAM16);
  su_rank2_qam64 :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 2 && i_job_mod == QAM64);
  su_rank2_qam256 :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 2 && i_job_mod == QAM256);
  su_rank2_qam1024 :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 2 && i_job_mod == QAM1024);
  su_rank3_qpsk :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 3 && i_job_mod == QPSK);
  su_rank3_qam16 :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 3 && i_job_mod == QAM16);
  su_rank3_qam64 :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 3 && i_job_mod == QAM64);
  su_rank3_qam256 :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 3 && i_job_mod == QAM256);
  su_rank3_qam1024 :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 3 && i_job_mod == QAM1024);
  su_rank4_qpsk :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 4 && i_job_mod == QPSK);
  su_rank4_qam16 :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 4 && i_job_mod == QAM16);
  su_rank4_qam64 :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 4 && i_job_mod == QAM64);
  su_rank4_qam256 :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 4 && i_job_mod == QAM256);
  su_rank4_qam1024 :
  cover property (@(posedge i_clk) group_end && su && i_job_rank == 4 && i_job_mod == QAM1024);

  // Multi-user rank and modulation of the wanted layer
  mu_rank2_qpsk :
  cover property (@(posedge i_clk) group_end && mu && i_job_rank == 2 && i_job_mod == QPSK);
  mu_rank2_qam16 :
  cover property (@(posedge i_clk) group_end && mu && i_job_rank == 2 && i_job_mod == QAM16);
  mu_rank2_qam64 :
  cover property (@(posedge i_clk) group_end && mu && i_job_rank == 2 && i_job_mod == QAM64);
  mu_rank2_qam256 :
  cover property (@(posedge i_clk) group_end && mu && i_job_rank == 2 && i_job_mod == QAM256);
  mu_rank2_qam1024 :
  cover property (@(posedge i_clk) group_end && mu && i_job_rank == 2 && i_job_mod == QAM1024);
  mu_rank3_qpsk :
  cover property (@(posedge i_clk) group_end && mu && i_job_rank == 3 && i_job_mod == QPSK);
  mu_rank3_qam16 :
  cover property (@(posedge i_clk) group_end && mu && i_job_rank == 3 && i_job_mod == QAM16);
  mu_rank3_qam64 :
  cover property (@(posedge i_clk) group_end && mu && i_job_rank == 3 && i_job_mod == QAM64);
  mu_rank3_qam256 :
  cover property (@(posedge i_clk) group_end && mu && i_job_rank == 3 && i_job_mod == QAM256);
  mu_rank3_qam1024 :
  cover property (@(posedge i_clk) group_end && mu && i_job_rank == 3 && i_job_mod == QAM1024);
  mu_rank4_qpsk :
  cover property (@(posedge i_clk) group_end && mu && i_job_rank == 4 && i_job_mod == QPSK);
  mu_rank4_qam16 :
  cover property (@(posedge i_clk) group_end && mu && i_job_rank == 4 && i_job_mod == QAM16);
  mu_rank4_qam64 :
  cover property (@(posedge i_clk) group_end && mu && i_job_rank == 4 && i_job_mod == QAM64);
  mu_rank4_qam256 :
  cover property (@(posedge i_clk) group_end && mu && i_job_rank == 4 && i_job_mod == QAM256);
  mu_rank4_qam1024 :
  cover property (@(posedge i_clk) group_end && mu && i_job_rank == 4 && i_job_mod == QAM1024);

  // SFBC modulation, and two and eight antennas in every mode
  sfbc_qpsk :
  cover property (@(posedge i_clk) group_end && sfbc && i_job_mod == QPSK);
  sfbc_qam16 :
  cover property (@(posedge i_clk) group_end && sfbc && i_job_mod == QAM16);
  sfbc_qam64 :
  cover property (@(posedge i_clk) group_end && sfbc && i_job_mod == QAM64);
  sfbc_qam256 :
  cover property (@(posedge i_clk) group_end && sfbc && i_job_mod == QAM256);
  sfbc_qam1024 :
  cover property (@(posedge i_clk) group_end && sfbc && i_job_mod == QAM1024);
  su_two_antennas :
  cover property (@(posedge i_clk) group_end && su && i_job_ant2);
  mu_two_antennas :
  cover property (@(posedge i_clk) group_end && mu && i_job_ant2);
  sfbc_two_antennas :
  cover property (@(posedge i_clk) group_end && sfbc && i_job_ant2);
  su_eight_antennas :
  cover property (@(posedge i_clk) group_end && su && i_job_ant8);
  mu_eight_antennas :
  cover property (@(posedge i_clk) group_end && mu && i_job_ant8);
  sfbc_eight_antennas :
  cover property (@(posedge i_clk) group_end && sfbc && i_job_ant8);
  su_eight_antennas_flagged :
  cover property (@(posedge i_clk) group_end && su && i_job_ant8 && i_llr_tuser[ERROR]);

  // Descriptor extremes
  clip_one :
  cover property (@(posedge i_clk) group_end && i_job_clip == 1);
  clip_max :
  cover property (@(posedge i_clk) group_end && i_job_clip == CLIP_MAX);
  group_one :
  cover property (@(posedge i_clk) group_end && i_job_group_size == 1);
  group_max :
  cover property (@(posedge i_clk) group_end && i_job_group_size == GROUP_MAX);
  job_one_re :
  cover property (@(posedge i_clk) group_end && i_llr_tlast && i_job_re_count == 1);

  // Input faults by mode: a flagged group inside a job (channel side), a flagged last
  // group (RX side or fill RE)
  su_flagged_inside :
  cover property (@(posedge i_clk) group_end && su && i_llr_tuser[ERROR] && !i_llr_tlast);
  mu_flagged_inside :
  cover property (@(posedge i_clk) group_end && mu && i_llr_tuser[ERROR] && !i_llr_tlast);
  sfbc_flagged_inside :
  cover property (@(posedge i_clk) group_end && sfbc && i_llr_tuser[ERROR] && !i_llr_tlast);
  su_flagged_last :
  cover property (@(posedge i_clk) group_end && su && i_llr_tuser[ERROR] && i_llr_tlast);
  mu_flagged_last :
  cover property (@(posedge i_clk) group_end && mu && i_llr_tuser[ERROR] && i_llr_tlast);
  sfbc_flagged_last :
  cover property (@(posedge i_clk) group_end && sfbc && i_llr_tuser[ERROR] && i_llr_tlast);

  // Flush and reset with a job of each mode in flight
  su_flush :
  cover property (@(posedge i_clk) i_rst_n && !i_flushing ##1 i_flushing && i_open_modes[MODE_SU]);
  mu_flush :
  cover property (@(posedge i_clk) i_rst_n && !i_flushing ##1 i_flushing && i_open_modes[MODE_MU]);
  sfbc_flush :
  cover property (@(posedge i_clk) i_rst_n && !i_flushing ##1 i_flushing && i_open_modes[MODE_SFBC]);
  su_reset :
  cover property (@(posedge i_clk) i_rst_n && i_pending > 0 && i_open_modes[MODE_SU] ##1 !i_rst_n);
  mu_reset :
  cover property (@(posedge i_clk) i_rst_n && i_pending > 0 && i_open_modes[MODE_MU] ##1 !i_rst_n);
  sfbc_reset :
  cover property (@(posedge i_clk) i_rst_n && i_pending > 0 && i_open_modes[MODE_SFBC] ##1 !i_rst_n);
`endif

endmodule
