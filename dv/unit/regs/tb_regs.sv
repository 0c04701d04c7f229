// Register unit with the controller, against the register map and request rules
module tb_regs;
  import lcw_pkg::*;

  // Register map and rules of the interface specification
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] A_ERR_STATUS = 12'h018;
  localparam logic [11:0] A_ERR_JOB = 12'h01C;
  localparam logic [11:0] A_DONE_JOB = 12'h020;
  localparam logic [11:0] A_DESC_CFG = 12'h040;
  localparam logic [11:0] A_DESC_SIZE = 12'h044;
  localparam logic [11:0] A_DESC_LLR = 12'h048;
  localparam logic [11:0] A_L_QPSK = 12'h050;
  localparam logic [11:0] A_L_QAM16 = 12'h054;
  localparam logic [11:0] A_L_QAM64 = 12'h058;
  localparam logic [11:0] A_L_QAM256 = 12'h060;
  localparam logic [11:0] A_COMMIT = 12'h070;
  localparam logic [11:0] A_L_QAM1024 = 12'h080;
  localparam logic [11:0] A_L_END = 12'h0A0;
  localparam int L_REGS = 16;
  localparam int L_QAM1024 = 8;
  localparam int LAG_LIMIT = 5;
  localparam int OKAY = 0;
  localparam int SLVERR = 2;
  localparam int FLUSH_LEN = 8;
  localparam int CONTEXTS = 12;
  localparam int CREDIT_MAX = 64;
  localparam int TAPS = 7;
  localparam int TAP_OFFSET[TAPS] = '{3, 13, 27, 39, 51, 63, 117};
  localparam int IRQ_JOB = 0;
  localparam int IRQ_FREE = 1;
  localparam int IRQ_ERR = 2;
  localparam int IRQ_FLUSH = 3;
  localparam int E_DESC = 0;
  localparam int E_BUSY = 1;
  localparam int E_RX_HALF = 12;
  localparam int E_APR_SHORT = 13;
  localparam int E_APR_LONG = 14;
  localparam int E_APR_START = 15;
  localparam int E_APR_CUT = 16;
  localparam int ERRORS = 17;
  localparam logic [31:0] ERR_ALL = 32'((1 << ERRORS) - 1);
  localparam logic [31:0] VERSION = 32'h0001_0200;
  localparam int BEATS = 3;
  localparam int DROPPED = -1;

  typedef enum int {
    R_NONE,
    R_ID,
    R_VERSION,
    R_CTRL,
    R_STATUS,
    R_IRQ_STATUS,
    R_IRQ_ENABLE,
    R_ERR_STATUS,
    R_ERR_JOB,
    R_DONE_JOB,
    R_CFG,
    R_SIZE,
    R_LLR,
    R_L,
    R_COMMIT
  } reg_e;

  // Clock, reset and the unit's ports
  logic clk;
  logic rst_n;
  int cycle;
  int errors;
  int checks;

  logic awvalid;
  logic awready;
  logic [11:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [11:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;

  logic desc_valid;
  lcw_desc_t desc;
  logic desc_ready;
  logic desc_take;
  logic flush;
  logic flush_was;
  lcw_desc_t [CTX_N-1:0] ctx;
  logic [CTX_N-1:0] ctx_active;
  logic alloc_valid;
  logic [CTX_W-1:0] alloc_ctx;
  logic [CTX_CNT_W-1:0] ctx_used;
  logic busy;
  logic job_done;
  logic [TAG_W-1:0] job_done_tag;
  logic [ERR_N-1:0] err_set;
  logic [TAG_W-1:0] err_tag;
  logic irq;
  lcw_slot_t adm;
  logic [BEATS-1:0] credit_ok;
  logic credit_return;
  logic [CREDIT_W-1:0] buf_free;
  logic llr_stall;
  lcw_slot_t [TAPS-1:0] tap;
  logic grp_written;
  logic [CTX_W-1:0] grp_written_ctx;
  logic grp_written_last;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  lcw_regs u_regs (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_awvalid     (awvalid),
      .o_awready     (awready),
      .i_awaddr      (awaddr),
      .i_wvalid      (wvalid),
      .o_wready      (wready),
      .i_wdata       (wdata),
      .i_wstrb       (wstrb),
      .o_bvalid      (bvalid),
      .i_bready      (bready),
      .o_bresp       (bresp),
      .i_arvalid     (arvalid),
      .o_arready     (arready),
      .i_araddr      (araddr),
      .o_rvalid      (rvalid),
      .i_rready      (rready),
      .o_rdata       (rdata),
      .o_rresp       (rresp),
      .o_desc_valid  (desc_valid),
      .o_desc        (desc),
      .i_desc_ready  (desc_ready),
      .o_flush       (flush),
      .i_job_done    (job_done),
      .i_job_done_tag(job_done_tag),
      .i_err_set     (err_set),
      .i_err_tag     (err_tag),
      .i_ctx_used    (ctx_used),
      .i_busy        (busy),
      .o_irq         (irq)
  );

  lcw_ctrl u_ctrl (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_desc_valid      (desc_valid),
      .i_desc            (desc),
      .o_desc_ready      (desc_ready),
      .i_flush           (flush),
      .o_ctx             (ctx),
      .o_ctx_active      (ctx_active),
      .o_alloc_valid     (alloc_valid),
      .o_alloc_ctx       (alloc_ctx),
      .o_ctx_used        (ctx_used),
      .o_busy            (busy),
      .i_adm             (adm),
      .o_credit_ok       (credit_ok),
      .i_credit_return   (credit_return),
      .i_buf_free        (buf_free),
      .i_llr_stall       (llr_stall),
      .o_tap_rot         (tap[0]),
      .o_tap_top         (tap[1]),
      .o_tap_low         (tap[4:2]),
      .o_tap_chyp        (tap[5]),
      .o_tap_llr         (tap[6]),
      .i_grp_written     (grp_written),
      .i_grp_written_ctx (grp_written_ctx),
      .i_grp_written_last(grp_written_last),
      .o_job_done        (job_done),
      .o_job_done_tag    (job_done_tag)
  );

  // Both units take the descriptor when valid and ready meet outside a flush
  assign desc_take = desc_valid && desc_ready && !flush;

  always @(posedge clk) begin
    flush_was <= rst_n && flush;
  end

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("cycle %0d: %s", cycle, message);
    end
  endtask

  // Software register header
  import "DPI-C" function int lcw_header_value(
    input string name,
    output int value
  );

  typedef struct {
    string register_name;
    string field;
    string macro;
    logic [31:0] value;
  } header_row_t;

  function automatic logic [11:0] header_address(string name);
    int value = 0;
    if (lcw_header_value({"LCW_REG_", name}, value) == 0) begin
      errors++;
      $display("TEST FAILED: sw/lcw_regs.h has no LCW_REG_%s", name);
    end
    return 12'(value);
  endfunction

  // Every value of the header against the register map, fields as masks where the header has them
  task automatic check_header();
    header_row_t rows[] = '{
        '{"ID", "address", "LCW_REG_ID", 32'(A_ID)},
        '{"VERSION", "address", "LCW_REG_VERSION", 32'(A_VERSION)},
        '{"CTRL", "address", "LCW_REG_CTRL", 32'(A_CTRL)},
        '{"STATUS", "address", "LCW_REG_STATUS", 32'(A_STATUS)},
        '{"IRQ_STATUS", "address", "LCW_REG_IRQ_STATUS", 32'(A_IRQ_STATUS)},
        '{"IRQ_ENABLE", "address", "LCW_REG_IRQ_ENABLE", 32'(A_IRQ_ENABLE)},
        '{"ERR_STATUS", "address", "LCW_REG_ERR_STATUS", 32'(A_ERR_STATUS)},
        '{"ERR_JOB", "address", "LCW_REG_ERR_JOB", 32'(A_ERR_JOB)},
        '{"DONE_JOB", "address", "LCW_REG_DONE_JOB", 32'(A_DONE_JOB)},
        '{"DESC_CFG", "address", "LCW_REG_DESC_CFG", 32'(A_DESC_CFG)},
        '{"DESC_SIZE", "address", "LCW_REG_DESC_SIZE", 32'(A_DESC_SIZE)},
        '{"DESC_LLR", "address", "LCW_REG_DESC_LLR", 32'(A_DESC_LLR)},
        '{"DESC_L_QPSK", "address", "LCW_REG_DESC_L_QPSK", 32'(A_L_QPSK)},
        '{"DESC_L_QAM16", "address", "LCW_REG_DESC_L_QAM16", 32'(A_L_QAM16)},
        '{"DESC_L_QAM64", "address", "LCW_REG_DESC_L_QAM64", 32'(A_L_QAM64)},
        '{"DESC_L_QAM256", "address", "LCW_REG_DESC_L_QAM256", 32'(A_L_QAM256)},
        '{"COMMIT", "address", "LCW_REG_COMMIT", 32'(A_COMMIT)},
        '{"DESC_L_QAM1024", "address", "LCW_REG_DESC_L_QAM1024", 32'(A_L_QAM1024)},
        '{"DESC_L_QAM64", "entry 0", "LCW_REG_DESC_L_QAM64_ENTRY(0)", 32'h058},
        '{"DESC_L_QAM64", "entry 3", "LCW_REG_DESC_L_QAM64_ENTRY(3)", 32'h058},
        '{"DESC_L_QAM64", "entry 4", "LCW_REG_DESC_L_QAM64_ENTRY(4)", 32'h05C},
        '{"DESC_L_QAM64", "entry 7", "LCW_REG_DESC_L_QAM64_ENTRY(7)", 32'h05C},
        '{"DESC_L_QAM256", "entry 0", "LCW_REG_DESC_L_QAM256_ENTRY(0)", 32'h060},
        '{"DESC_L_QAM256", "entry 4", "LCW_REG_DESC_L_QAM256_ENTRY(4)", 32'h064},
        '{"DESC_L_QAM256", "entry 8", "LCW_REG_DESC_L_QAM256_ENTRY(8)", 32'h068},
        '{"DESC_L_QAM256", "entry 11", "LCW_REG_DESC_L_QAM256_ENTRY(11)", 32'h068},
        '{"DESC_L_QAM256", "entry 12", "LCW_REG_DESC_L_QAM256_ENTRY(12)", 32'h06C},
        '{"DESC_L_QAM256", "entry 15", "LCW_REG_DESC_L_QAM256_ENTRY(15)", 32'h06C},
        '{"DESC_L_QAM1024", "entry 0", "LCW_REG_DESC_L_QAM1024_ENTRY(0)", 32'h080},
        '{"DESC_L_QAM1024", "entry 3", "LCW_REG_DESC_L_QAM1024_ENTRY(3)", 32'h080},
        '{"DESC_L_QAM1024", "entry 4", "LCW_REG_DESC_L_QAM1024_ENTRY(4)", 32'h084},
        '{"DESC_L_QAM1024", "entry 13", "LCW_REG_DESC_L_QAM1024_ENTRY(13)", 32'h08C},
        '{"DESC_L_QAM1024", "entry 16", "LCW_REG_DESC_L_QAM1024_ENTRY(16)", 32'h090},
        '{"DESC_L_QAM1024", "entry 27", "LCW_REG_DESC_L_QAM1024_ENTRY(27)", 32'h098},
        '{"DESC_L_QAM1024", "entry 28", "LCW_REG_DESC_L_QAM1024_ENTRY(28)", 32'h09C},
        '{"DESC_L_QAM1024", "entry 31", "LCW_REG_DESC_L_QAM1024_ENTRY(31)", 32'h09C},

        '{"ID", "value", "LCW_ID_VALUE", 32'h4C43_5731},
        '{"VERSION", "value", "LCW_VERSION_VALUE", VERSION},

        '{"CTRL", "FLUSH", "LCW_CTRL_FLUSH", 32'h0000_0001},
        '{"STATUS", "SHADOW_PENDING", "LCW_STATUS_SHADOW_PENDING", 32'h0000_0001},
        '{"STATUS", "FLUSHING", "LCW_STATUS_FLUSHING", 32'h0000_0002},
        '{"STATUS", "BUSY", "LCW_STATUS_BUSY", 32'h0000_0004},
        '{"STATUS", "contexts in use", "LCW_STATUS_CTX_USED_SHIFT", 4},
        '{"STATUS", "contexts in use", "LCW_STATUS_CTX_USED_MASK", 32'h0000_00F0},
        '{"STATUS", "contexts", "LCW_CONTEXTS", 32'(CONTEXTS)},
        '{"IRQ_STATUS", "JOB_DONE", "LCW_IRQ_JOB_DONE", 32'(1 << IRQ_JOB)},
        '{"IRQ_STATUS", "SHADOW_FREE", "LCW_IRQ_SHADOW_FREE", 32'(1 << IRQ_FREE)},
        '{"IRQ_STATUS", "ERROR", "LCW_IRQ_ERROR", 32'(1 << IRQ_ERR)},
        '{"IRQ_STATUS", "FLUSH_DONE", "LCW_IRQ_FLUSH_DONE", 32'(1 << IRQ_FLUSH)},

        '{"ERR_STATUS", "DESC", "LCW_ERR_DESC", 32'(1 << E_DESC)},
        '{"ERR_STATUS", "BUSY", "LCW_ERR_BUSY", 32'(1 << E_BUSY)},
        '{"ERR_STATUS", "RX_SHORT", "LCW_ERR_RX_SHORT", 32'(1 << 2)},
        '{"ERR_STATUS", "RX_LONG", "LCW_ERR_RX_LONG", 32'(1 << 3)},
        '{"ERR_STATUS", "RX_START", "LCW_ERR_RX_START", 32'(1 << 4)},
        '{"ERR_STATUS", "CH_SHORT", "LCW_ERR_CH_SHORT", 32'(1 << 5)},
        '{"ERR_STATUS", "CH_LONG", "LCW_ERR_CH_LONG", 32'(1 << 6)},
        '{"ERR_STATUS", "CH_START", "LCW_ERR_CH_START", 32'(1 << 7)},
        '{"ERR_STATUS", "CH_END_EARLY", "LCW_ERR_CH_END_EARLY", 32'(1 << 8)},
        '{"ERR_STATUS", "CH_END_MISSING", "LCW_ERR_CH_END_MISSING", 32'(1 << 9)},
        '{"ERR_STATUS", "SFBC_LONE", "LCW_ERR_SFBC_LONE", 32'(1 << 10)},
        '{"ERR_STATUS", "JOB_CUT", "LCW_ERR_JOB_CUT", 32'(1 << 11)},
        '{"ERR_STATUS", "RX_HALF", "LCW_ERR_RX_HALF", 32'(1 << E_RX_HALF)},
        '{"ERR_STATUS", "APR_SHORT", "LCW_ERR_APR_SHORT", 32'(1 << E_APR_SHORT)},
        '{"ERR_STATUS", "APR_LONG", "LCW_ERR_APR_LONG", 32'(1 << E_APR_LONG)},
        '{"ERR_STATUS", "APR_START", "LCW_ERR_APR_START", 32'(1 << E_APR_START)},
        '{"ERR_STATUS", "APR_CUT", "LCW_ERR_APR_CUT", 32'(1 << E_APR_CUT)},
        '{"ERR_STATUS", "every error", "LCW_ERR_ALL", 32'((1 << ERRORS) - 1)},
        '{"ERR_JOB", "tag", "LCW_ERR_JOB_TAG_MASK", 32'h0000_00FF},
        '{"ERR_JOB", "valid", "LCW_ERR_JOB_VALID", 32'h8000_0000},
        '{"DONE_JOB", "tag", "LCW_DONE_JOB_TAG_MASK", 32'h0000_00FF},
        '{"DONE_JOB", "count", "LCW_DONE_JOB_COUNT_SHIFT", 16},
        '{"DONE_JOB", "count", "LCW_DONE_JOB_COUNT_MASK", 32'hFFFF_0000},

        '{"DESC_CFG", "MODE", "LCW_CFG_MODE_SHIFT", 0},
        '{"DESC_CFG", "MODE", "LCW_CFG_MODE_MASK", 32'h0000_0003},
        '{"DESC_CFG", "RANK", "LCW_CFG_RANK_SHIFT", 2},
        '{"DESC_CFG", "RANK", "LCW_CFG_RANK_MASK", 32'h0000_000C},
        '{"DESC_CFG", "ANT2", "LCW_CFG_ANT2", 32'h0000_0010},
        '{"DESC_CFG", "ANT8", "LCW_CFG_ANT8", 32'h0000_0020},
        '{"DESC_CFG", "two antennas", "LCW_CFG_ANTENNAS(2)", 32'h0000_0010},
        '{"DESC_CFG", "four antennas", "LCW_CFG_ANTENNAS(4)", 32'h0000_0000},
        '{"DESC_CFG", "eight antennas", "LCW_CFG_ANTENNAS(8)", 32'h0000_0020},
        '{"DESC_CFG", "WANTED", "LCW_CFG_WANTED_SHIFT", 6},
        '{"DESC_CFG", "WANTED", "LCW_CFG_WANTED_MASK", 32'h0000_00C0},
        '{"DESC_CFG", "TAG", "LCW_CFG_TAG_SHIFT", 8},
        '{"DESC_CFG", "TAG", "LCW_CFG_TAG_MASK", 32'h0000_FF00},
        '{"DESC_CFG", "MOD0", "LCW_CFG_MOD_SHIFT(0)", 16},
        '{"DESC_CFG", "MOD3", "LCW_CFG_MOD_SHIFT(3)", 22},
        '{"DESC_CFG", "MOD0", "LCW_CFG_MOD_MASK(0)", 32'h0003_0000},
        '{"DESC_CFG", "MOD1", "LCW_CFG_MOD_MASK(1)", 32'h000C_0000},
        '{"DESC_CFG", "MOD2", "LCW_CFG_MOD_MASK(2)", 32'h0030_0000},
        '{"DESC_CFG", "MOD3", "LCW_CFG_MOD_MASK(3)", 32'h00C0_0000},
        '{"DESC_CFG", "MODX", "LCW_CFG_MODX_SHIFT", 24},
        '{"DESC_CFG", "MODX", "LCW_CFG_MODX_MASK", 32'h0F00_0000},
        '{"DESC_CFG", "MODX of layer 0", "LCW_CFG_MODX(0)", 32'h0100_0000},
        '{"DESC_CFG", "MODX of layer 3", "LCW_CFG_MODX(3)", 32'h0800_0000},
        '{"DESC_CFG", "APR", "LCW_CFG_APR", 32'h1000_0000},
        '{"DESC_CFG", "MODE single-user", "LCW_MODE_SU", 0},
        '{"DESC_CFG", "MODE multi-user", "LCW_MODE_MU", 1},
        '{"DESC_CFG", "MODE SFBC", "LCW_MODE_SFBC", 2},
        '{"DESC_CFG", "MOD QPSK", "LCW_MOD_QPSK", 0},
        '{"DESC_CFG", "MOD 16-QAM", "LCW_MOD_QAM16", 1},
        '{"DESC_CFG", "MOD 64-QAM", "LCW_MOD_QAM64", 2},
        '{"DESC_CFG", "MOD 256-QAM", "LCW_MOD_QAM256", 3},
        '{"DESC_CFG", "MOD 1024-QAM", "LCW_MOD_QAM1024", 4},
        '{
            "DESC_CFG",
            "MOD0 to MOD3",
            "LCW_MODS(LCW_MOD_QAM256, LCW_MOD_QAM64, LCW_MOD_QAM16, LCW_MOD_QPSK)",
            32'h0000_001B
        },
        '{
            "DESC_CFG",
            "every field",
            "LCW_CFG(LCW_MODE_MU, 4, 0, 3, 0xA5, LCW_MODS(1, 2, 3, 0))",
            32'h0039_A5CD
        },
        '{"DESC_CFG", "every field", "LCW_CFG(LCW_MODE_SFBC, 2, 1, 0, 0x5A, 0)", 32'h0000_5A16},
        '{
            "DESC_CFG",
            "MOD0 to MOD3 and MODX",
            "LCW_MODS(LCW_MOD_QAM1024, LCW_MOD_QPSK, LCW_MOD_QAM1024, LCW_MOD_QAM16)",
            32'h0000_0540
        },
        '{
            "DESC_CFG",
            "every field with MODX",
            "LCW_CFG(LCW_MODE_SU, 4, 0, 0, 0x12, LCW_MODS(4, 3, 4, 2))",
            32'h058C_120C
        },
        '{
            "DESC_CFG",
            "every field with ANT8",
            "LCW_CFG(LCW_MODE_MU, 4, 0, 3, 0x81, LCW_MODS(4, 1, 1, 1)) | LCW_CFG_ANTENNAS(8)",
            32'h0154_81ED
        },

        '{"DESC_SIZE", "RE_COUNT", "LCW_SIZE_RE_COUNT_SHIFT", 0},
        '{"DESC_SIZE", "RE_COUNT", "LCW_SIZE_RE_COUNT_MASK", 32'h0000_FFFF},
        '{"DESC_SIZE", "GROUP_SIZE", "LCW_SIZE_GROUP_SIZE_SHIFT", 16},
        '{"DESC_SIZE", "GROUP_SIZE", "LCW_SIZE_GROUP_SIZE_MASK", 32'h00FF_0000},
        '{"DESC_SIZE", "every field", "LCW_SIZE(0xBEEF, 0x3C)", 32'h003C_BEEF},
        '{"DESC_LLR", "LLR_SCALE", "LCW_LLR_SCALE_SHIFT", 0},
        '{"DESC_LLR", "LLR_SCALE", "LCW_LLR_SCALE_MASK", 32'h0000_FFFF},
        '{"DESC_LLR", "LLR_CLIP", "LCW_LLR_CLIP_SHIFT", 16},
        '{"DESC_LLR", "LLR_CLIP", "LCW_LLR_CLIP_MASK", 32'h007F_0000},
        '{"DESC_LLR", "every field", "LCW_LLR(0x0180, 100)", 32'h0064_0180},

        '{"DESC_L", "entry 0", "LCW_L_ENTRY_SHIFT(0)", 0},
        '{"DESC_L", "entry 3", "LCW_L_ENTRY_SHIFT(3)", 24},
        '{"DESC_L", "entry 0", "LCW_L_ENTRY_MASK(0)", 32'h0000_001F},
        '{"DESC_L", "entry 1", "LCW_L_ENTRY_MASK(1)", 32'h0000_1F00},
        '{"DESC_L", "entry 2", "LCW_L_ENTRY_MASK(2)", 32'h001F_0000},
        '{"DESC_L", "entry 3", "LCW_L_ENTRY_MASK(3)", 32'h1F00_0000},
        '{"DESC_L", "every entry", "LCW_L_WORD(16, 9, 1, 31)", 32'h1F01_0910},
        '{"DESC_L", "largest sum", "LCW_L_SUM_MAX", 24},

        '{"COMMIT", "commit", "LCW_COMMIT_GO", 32'h0000_0001},

        '{"DESC_CFG", "reset", "LCW_RESET_DESC_CFG", 32'h0000_0000},
        '{"DESC_SIZE", "reset", "LCW_RESET_DESC_SIZE", 32'h0001_0001},
        '{"DESC_LLR", "reset", "LCW_RESET_DESC_LLR", 32'h007F_0100},
        '{"DESC_L_QPSK", "reset", "LCW_RESET_L_QPSK", 32'h0000_0202},
        '{"DESC_L_QAM16", "reset", "LCW_RESET_L_QAM16", 32'h0404_0404},
        '{"DESC_L_QAM64", "reset of entries 0 to 3", "LCW_RESET_L_QAM64_0", 32'h0303_0505},
        '{"DESC_L_QAM64", "reset of entries 4 to 7", "LCW_RESET_L_QAM64_1", 32'h0000_0202},
        '{"DESC_L_QAM256", "reset of entries 0 to 3", "LCW_RESET_L_QAM256_0", 32'h0304_0506},
        '{"DESC_L_QAM256", "reset of entries 4 to 7", "LCW_RESET_L_QAM256_1", 32'h0001_0203},
        '{"DESC_L_QAM256", "reset of entries 8 to 11", "LCW_RESET_L_QAM256_2", 32'h0000_0000},
        '{"DESC_L_QAM256", "reset of entries 12 to 15", "LCW_RESET_L_QAM256_3", 32'h0000_0000},
        '{"DESC_L_QAM1024", "reset of entries 0 to 3", "LCW_RESET_L_QAM1024_0", 32'h0404_0606},
        '{"DESC_L_QAM1024", "reset of entries 4 to 7", "LCW_RESET_L_QAM1024_1", 32'h0000_0202},
        '{"DESC_L_QAM1024", "reset of entries 8 to 11", "LCW_RESET_L_QAM1024_2", 32'h0000_0000},
        '{"DESC_L_QAM1024", "reset of entries 12 to 15", "LCW_RESET_L_QAM1024_3", 32'h0000_0000},
        '{"DESC_L_QAM1024", "reset of entries 16 to 19", "LCW_RESET_L_QAM1024_4", 32'h0000_0000},
        '{"DESC_L_QAM1024", "reset of entries 20 to 23", "LCW_RESET_L_QAM1024_5", 32'h0000_0000},
        '{"DESC_L_QAM1024", "reset of entries 24 to 27", "LCW_RESET_L_QAM1024_6", 32'h0000_0000},
        '{"DESC_L_QAM1024", "reset of entries 28 to 31", "LCW_RESET_L_QAM1024_7", 32'h0000_0000}
    };
    int mismatches = 0;

    foreach (rows[i]) begin
      int value = 0;
      bit found;
      string shown;
      found = lcw_header_value(rows[i].macro, value) != 0;
      shown = found ? $sformatf("%08h", value) : "missing";
      checks++;
      if (!found || 32'(value) !== rows[i].value) begin
        errors++;
        mismatches++;
        $display("TEST FAILED: sw/lcw_regs.h %s %s: %s is %s, the register map gives %08h",
                 rows[i].register_name, rows[i].field, rows[i].macro, shown, rows[i].value);
      end
    end
    $display("%0d header values checked, %0d mismatches", rows.size(), mismatches);
  endtask

  // Host bus-functional model, and handshake counts by request number
  int aw_count;
  int w_count;
  int ar_count;
  int b_count;
  int aw_cycle[int];
  int w_cycle[int];
  int ar_cycle[int];
  int exec_cycle[int];

  lcw_axil_host u_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(awvalid),
      .i_awready(awready),
      .o_awaddr (awaddr),
      .o_wvalid (wvalid),
      .i_wready (wready),
      .o_wdata  (wdata),
      .o_wstrb  (wstrb),
      .i_bvalid (bvalid),
      .o_bready (bready),
      .i_bresp  (bresp),
      .o_arvalid(arvalid),
      .i_arready(arready),
      .o_araddr (araddr),
      .i_rvalid (rvalid),
      .o_rready (rready),
      .i_rdata  (rdata),
      .i_rresp  (rresp)
  );

  function automatic int write_nb(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                                  int aw_delay, int w_delay);
    return u_host.write_nb(addr, data, strb, aw_delay, w_delay);
  endfunction

  function automatic int read_nb(logic [11:0] addr, int delay);
    return u_host.read_nb(addr, delay);
  endfunction

  function automatic int response(logic [1:0] resp);
    return $isunknown(resp) ? DROPPED : int'(resp);
  endfunction

  task automatic wait_write(int id, output int resp);
    logic [1:0] bus_resp;
    u_host.wait_write(id, bus_resp);
    resp = response(bus_resp);
  endtask

  task automatic wait_read(int id, output logic [31:0] data, output int resp);
    logic [1:0] bus_resp;
    u_host.wait_read(id, data, bus_resp);
    resp = response(bus_resp);
  endtask

  task automatic write(logic [11:0] addr, logic [31:0] data, output int resp);
    int id;
    id = write_nb(addr, data, 4'hF, 0, 0);
    wait_write(id, resp);
  endtask

  task automatic read(logic [11:0] addr, output logic [31:0] data, output int resp);
    int id;
    id = read_nb(addr, 0);
    wait_read(id, data, resp);
  endtask

  task automatic expect_write(logic [11:0] addr, logic [31:0] data, int expected, string what);
    int resp;
    write(addr, data, resp);
    check(resp == expected, $sformatf(
          "%s: write %03h got response %0d, expected %0d", what, addr, resp, expected));
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] expected, int expected_resp,
                             string what);
    logic [31:0] data;
    int resp;
    read(addr, data, resp);
    check(data === expected && resp == expected_resp, $sformatf(
          "%s: read %03h got %08h/%0d, expected %08h/%0d",
          what,
          addr,
          data,
          resp,
          expected,
          expected_resp
          ));
  endtask

  // Reference register state
  logic [1:0] m_mode;
  logic [1:0] m_rank;
  logic m_ant2;
  logic m_ant8;
  logic [1:0] m_wanted;
  logic [7:0] m_tag;
  logic [7:0] m_mods;
  logic [3:0] m_modx;
  logic m_apr;
  logic [15:0] m_re_count;
  logic [7:0] m_group_size;
  logic [15:0] m_scale;
  logic [6:0] m_clip;
  logic [4:0] m_l[L_REGS][4];
  bit m_pending;
  logic [3:0] m_irq;
  logic [3:0] m_irq_en;
  logic [ERRORS-1:0] m_err;
  bit m_err_job_valid;
  logic [7:0] m_err_job_tag;
  logic [7:0] m_done_tag;
  logic [15:0] m_done_count;
  int m_flush_left;
  bit m_port_en;
  int m_ctx_count;
  int m_credits;
  int m_lag;
  int m_lag_past[2];
  int m_last_flush;
  lcw_slot_t m_adm_hist[int];
  lcw_desc_t m_taken;
  bit m_alloc_due;
  bit m_job_due;
  logic [7:0] m_job_due_tag;
  logic [1:0] exp_b[$];
  logic [33:0] exp_r[$];
  logic [11:0] m_aw[$];
  bit m_rd_due;
  logic [11:0] m_rd_addr;
  bit m_wr_due;
  logic [11:0] m_wr_addr;
  logic [31:0] m_wr_data;
  logic [3:0] m_wr_strb;
  logic [35:0] m_w[$];

  // Pipeline side of the bench
  int cover_taps;
  int cover_flush;
  int cover_take;
  int cover_take_at_flush;
  bit events_on;
  bit traffic_on;
  int active_ctx[$];
  logic [7:0] ctx_tag[CTX_N];
  int outstanding;
  int reset_cycle;
  int adm_pct;
  int return_pct;
  int retire_permille;
  int flush_keep;
  int stall_pct;
  int stall_left;
  int lag_stall_pct[4] = '{5, 30, 70, 0};
  logic [BEATS-1:0] decide_ok;
  int ctx_beats[CTX_N];
  int cover_adm_beats[BEATS];
  int cover_adm_limit[BEATS];
  int cover_ant8_taken;

  function automatic reg_e decode(logic [11:0] addr);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    case (word)
      A_ID: return R_ID;
      A_VERSION: return R_VERSION;
      A_CTRL: return R_CTRL;
      A_STATUS: return R_STATUS;
      A_IRQ_STATUS: return R_IRQ_STATUS;
      A_IRQ_ENABLE: return R_IRQ_ENABLE;
      A_ERR_STATUS: return R_ERR_STATUS;
      A_ERR_JOB: return R_ERR_JOB;
      A_DONE_JOB: return R_DONE_JOB;
      A_DESC_CFG: return R_CFG;
      A_DESC_SIZE: return R_SIZE;
      A_DESC_LLR: return R_LLR;
      A_COMMIT: return R_COMMIT;
      default:
      return ((word >= A_L_QPSK && word <= 12'h06C) || (word >= A_L_QAM1024 && word < A_L_END)) ?
          R_L : R_NONE;
    endcase
  endfunction

  // L registers in model order: QPSK, 16-QAM, 64-QAM 0 and 1, 256-QAM 0 to 3, 1024-QAM 0 to 7
  function automatic int l_index(logic [11:0] addr);
    if (addr >= A_L_QAM1024) return L_QAM1024 + (int'(addr[11:2]) - int'(A_L_QAM1024[11:2]));
    return (int'(addr[11:2]) - int'(A_L_QPSK[11:2]));
  endfunction

  function automatic void model_reset();
    int defaults[L_REGS][4] = '{
        '{2, 2, 0, 0},
        '{4, 4, 4, 4},
        '{5, 5, 3, 3},
        '{2, 2, 0, 0},
        '{6, 5, 4, 3},
        '{3, 2, 1, 0},
        '{0, 0, 0, 0},
        '{0, 0, 0, 0},
        '{6, 6, 4, 4},
        '{2, 2, 0, 0},
        '{0, 0, 0, 0},
        '{0, 0, 0, 0},
        '{0, 0, 0, 0},
        '{0, 0, 0, 0},
        '{0, 0, 0, 0},
        '{0, 0, 0, 0}
    };
    m_mode = 0;
    m_rank = 0;
    m_ant2 = 0;
    m_ant8 = 0;
    m_wanted = 0;
    m_tag = 0;
    m_mods = 0;
    m_modx = 0;
    m_apr = 0;
    m_re_count = 1;
    m_group_size = 1;
    m_scale = 16'h0100;
    m_clip = 127;
    for (int r = 0; r < L_REGS; r++) begin
      for (int e = 0; e < 4; e++) begin
        m_l[r][e] = 5'(defaults[r][e]);
      end
    end
    m_pending = 0;
    m_irq = 0;
    m_irq_en = 0;
    m_err = 0;
    m_err_job_valid = 0;
    m_err_job_tag = 0;
    m_done_tag = 0;
    m_done_count = 0;
    m_flush_left = 0;
    m_port_en = 0;
    m_ctx_count = 0;
    m_credits = CREDIT_MAX;
    m_lag = 0;
    m_lag_past = '{0, 0};
    m_alloc_due = 0;
    m_job_due = 0;
  endfunction

  function automatic logic [31:0] l_word(int r);
    logic [31:0] word = '0;
    for (int e = 0; e < 4; e++) begin
      word[8*e+:5] = m_l[r][e];
    end
    return word;
  endfunction

  function automatic logic [33:0] model_read(logic [11:0] addr);
    logic [31:0] data = '0;
    case (decode(
        addr
    ))
      R_ID: data = 32'h4C435731;
      R_VERSION: data = VERSION;
      R_CTRL: data[0] = m_flush_left > 0;
      R_STATUS: data = {24'b0, 4'(m_ctx_count), 1'b0, busy, 1'(m_flush_left > 0), m_pending};
      R_IRQ_STATUS: data[3:0] = m_irq;
      R_IRQ_ENABLE: data[3:0] = m_irq_en;
      R_ERR_STATUS: data[ERRORS-1:0] = m_err;
      R_ERR_JOB: data = {m_err_job_valid, 23'b0, m_err_job_tag};
      R_DONE_JOB: data = {m_done_count, 8'b0, m_done_tag};
      R_CFG: begin
        data = {4'b0, m_modx, m_mods, m_tag, m_wanted, m_ant8, m_ant2, m_rank, m_mode};
        data[28] = m_apr;
      end
      R_SIZE: data = {8'b0, m_group_size, m_re_count};
      R_LLR: data = {9'b0, m_clip, m_scale};
      R_L: data = l_word(l_index(addr));
      default: data = '0;
    endcase
    return {(decode(addr) == R_NONE) ? 2'(SLVERR) : 2'(OKAY), data};
  endfunction

  // Commit checks of the interface specification
  function automatic int model_mod(int layer);
    return int'({m_modx[layer], m_mods[2*layer+:2]});
  endfunction

  function automatic bit model_desc_ok();
    int pam[L_REGS] = '{2, 4, 8, 8, 16, 16, 16, 16, 32, 32, 32, 32, 32, 32, 32, 32};
    int first[5] = '{0, 1, 2, 4, 8};
    int last[5] = '{0, 1, 3, 7, 15};
    int rank = int'(m_rank) + 1;
    if (m_mode == 3) return 0;
    for (int layer = 0; layer < 4; layer++) begin
      if (model_mod(layer) > 4) return 0;
    end
    if (m_re_count == 0 || m_group_size == 0 || m_clip == 0) return 0;
    if (m_ant2 && rank > 2) return 0;
    if (m_ant2 && m_ant8) return 0;
    if (m_mode == 1 && (rank == 1 || int'(m_wanted) >= rank)) return 0;
    if (m_mode == 2 && (rank != 2 || m_group_size[0] || m_re_count[0])) return 0;
    for (int v = 0; v < 5; v++) begin
      int sum = 0;
      if (m_l[first[v]][0] == 0) return 0;
      for (int r = first[v]; r <= last[v]; r++) begin
        for (int e = 0; e < ((v == 0) ? 2 : 4); e++) begin
          if (int'(m_l[r][e]) > pam[r]) return 0;
          sum += int'(m_l[r][e]);
        end
      end
      if (sum > 24) return 0;
    end
    return 1;
  endfunction

  function automatic lcw_desc_t model_desc();
    lcw_desc_t d;
    d.apr = m_apr;
    d.mode = lcw_mode_e'(m_mode);
    d.rank_m1 = m_rank;
    d.ant2 = m_ant2;
    d.ant8 = m_ant8;
    d.wanted = m_wanted;
    for (int layer = 0; layer < 4; layer++) begin
      d.mods[layer] = lcw_mod_e'(model_mod(layer));
    end
    d.tag = m_tag;
    d.re_count = m_re_count;
    d.group_size = m_group_size;
    d.llr_scale = m_scale;
    d.llr_clip = m_clip;
    for (int e = 0; e < 2; e++) d.lvec.qpsk[e] = m_l[0][e];
    for (int e = 0; e < 4; e++) d.lvec.qam16[e] = m_l[1][e];
    for (int e = 0; e < 8; e++) d.lvec.qam64[e] = m_l[2+e/4][e%4];
    for (int e = 0; e < 16; e++) d.lvec.qam256[e] = m_l[4+e/4][e%4];
    for (int e = 0; e < 32; e++) d.lvec.qam1024[e] = m_l[L_QAM1024+e/4][e%4];
    return d;
  endfunction

  // Beats of each LLR group of a job, from the LLR group table of the specification
  function automatic int model_beats(lcw_desc_t d);
    int llrs = 0;
    case (d.mode)
      MODE_SU: begin
        for (int layer = 0; layer <= int'(d.rank_m1); layer++) begin
          llrs += 2 * (int'(d.mods[layer]) + 1);
        end
      end
      MODE_MU: llrs = 2 * (int'(d.mods[d.wanted]) + 1);
      default: llrs = 2 * (int'(d.mods[0]) + 1);
    endcase
    return (llrs + 15) / 16;
  endfunction

  // One write, as the specification describes it. Returns the response.
  function automatic logic [1:0] model_write(
      logic [11:0] addr, logic [31:0] data, logic [3:0] strb, inout logic [3:0] irq_clear,
      inout logic [ERRORS-1:0] err_clear, inout logic [ERRORS-1:0] own_err, inout bit commit_ok);
    reg_e sel = decode(addr);
    bit   desc_reg = sel inside {R_CFG, R_SIZE, R_LLR, R_L, R_COMMIT};
    if (sel == R_NONE) return 2'(SLVERR);
    if (desc_reg && m_pending) begin
      own_err[E_BUSY] = 1'b1;
      return 2'(SLVERR);
    end
    case (sel)
      R_IRQ_STATUS: if (strb[0]) irq_clear = data[3:0];
      R_IRQ_ENABLE: if (strb[0]) m_irq_en = data[3:0];
      R_ERR_STATUS: begin
        for (int b = 0; b < ERRORS; b++) begin
          if (strb[b/8] && data[b]) err_clear[b] = 1'b1;
        end
      end
      R_CFG: begin
        if (strb[0]) begin
          m_mode   = data[1:0];
          m_rank   = data[3:2];
          m_ant2   = data[4];
          m_ant8   = data[5];
          m_wanted = data[7:6];
        end
        if (strb[1]) m_tag = data[15:8];
        if (strb[2]) m_mods = data[23:16];
        if (strb[3]) begin
          m_modx = data[27:24];
          m_apr  = data[28];
        end
      end
      R_SIZE: begin
        if (strb[0]) m_re_count[7:0] = data[7:0];
        if (strb[1]) m_re_count[15:8] = data[15:8];
        if (strb[2]) m_group_size = data[23:16];
      end
      R_LLR: begin
        if (strb[0]) m_scale[7:0] = data[7:0];
        if (strb[1]) m_scale[15:8] = data[15:8];
        if (strb[2]) m_clip = data[22:16];
      end
      R_L: begin
        for (int e = 0; e < ((l_index(addr) == 0) ? 2 : 4); e++) begin
          if (strb[e]) m_l[l_index(addr)][e] = data[8*e+:5];
        end
      end
      R_COMMIT: begin
        if (strb[0] && data[0]) begin
          if (model_desc_ok()) begin
            commit_ok = 1'b1;
          end else begin
            own_err[E_DESC] = 1'b1;
            return 2'(SLVERR);
          end
        end
      end
      default: ;
    endcase
    return 2'(OKAY);
  endfunction

  // Channel monitor and reference model, on the values of the cycle that ends at this edge
  always @(posedge clk) begin
    logic [3:0] irq_clear;
    logic [ERRORS-1:0] err_clear;
    logic [ERRORS-1:0] own_err;
    logic [ERRORS-1:0] events;
    logic [ERRORS-1:0] kept;
    bit commit_ok;
    bit flush_start;
    bit flushing;
    bit retire;
    bit adm_taken;
    logic [1:0] resp;
    int admitted;
    int free;
    bit due;

    cycle++;
    if (!rst_n) begin
      check(!awready && !wready && !arready && !bvalid && !rvalid && !irq,
            "port active during reset");
      model_reset();
      exp_b.delete();
      exp_r.delete();
      m_aw.delete();
      m_w.delete();
      m_rd_due = 1'b0;
      m_wr_due = 1'b0;
      aw_count = u_host.writes_issued;
      w_count  = u_host.writes_issued;
      b_count  = u_host.writes_issued;
      ar_count = u_host.reads_issued;
      active_ctx.delete();
      outstanding = 0;
      m_adm_hist.delete();
      reset_cycle  = cycle;
      m_last_flush = cycle;
    end else begin
      flushing = m_flush_left > 0;

      // Ports closed in the first cycle after reset and during a flush
      if (!m_port_en || flushing) begin
        check(!awready && !wready && !arready, "request channel ready while closed");
      end
      check(irq == ((m_irq & m_irq_en) != 0), "o_irq differs from IRQ_STATUS & IRQ_ENABLE");
      check(flush == flushing, "flush length or start");
      for (int b = 0; b < BEATS; b++) begin
        check(credit_ok[b] == (m_credits != 0 && m_lag <= 2 - b), $sformatf(
              "credit_ok %03b with %0d credits and a lag of %0d", credit_ok, m_credits, m_lag));
      end
      check(m_lag <= LAG_LIMIT, $sformatf("lag count %0d", m_lag));
      check(32'(ctx_used) == m_ctx_count, "contexts in use");
      check(m_ctx_count == 0 || busy, "BUSY low with a context active");

      // Controller: copy the pending descriptor as soon as a context is free
      check(desc_take == (m_pending && m_ctx_count < CONTEXTS && !flushing),
            "descriptor copy timing");
      if (desc_take) begin
        check(desc == model_desc(), "descriptor handed over differs from the registers");
        if (desc.ant8) cover_ant8_taken++;
      end
      // Not masked by the flush, whose first cycle can still show a copy from the cycle before
      check(alloc_valid == m_alloc_due, "alloc_valid timing");
      if (alloc_valid) begin
        check(ctx[alloc_ctx] == m_taken, "context contents differ from the commit");
        if (!flushing) begin
          active_ctx.push_back(int'(alloc_ctx));
          ctx_tag[alloc_ctx]   = m_taken.tag;
          ctx_beats[alloc_ctx] = model_beats(m_taken);
        end
      end
      check(job_done == m_job_due && (!m_job_due || job_done_tag == m_job_due_tag),
            "job done pulse or tag");

      // Taps at their offsets
      for (int t = 0; t < TAPS; t++) begin
        admitted = cycle - int'(TAP_OFFSET[t]) + 1;
        due = m_adm_hist.exists(admitted) && m_last_flush < admitted;
        if (due) begin
          check(tap[t] == m_adm_hist[admitted], $sformatf("tap %0d record", t));
        end else begin
          check(!tap[t].valid, $sformatf("tap %0d valid with no admission", t));
        end
      end

      // Requests take effect in the cycle after their last handshake
      irq_clear = '0;
      err_clear = '0;
      own_err = '0;
      commit_ok = 1'b0;
      flush_start = 1'b0;
      if (m_rd_due) begin
        exp_r.push_back(model_read(m_rd_addr));
        m_rd_due = 1'b0;
      end
      if (m_wr_due) begin
        exec_cycle[b_count+exp_b.size()] = cycle;
        resp =
            model_write(m_wr_addr, m_wr_data, m_wr_strb, irq_clear, err_clear, own_err, commit_ok);
        exp_b.push_back(resp);
        m_wr_due = 1'b0;
      end
      if (arvalid && arready) begin
        m_rd_due = 1'b1;
        m_rd_addr = araddr;
        ar_cycle[ar_count++] = cycle;
      end
      if (awvalid && awready) begin
        m_aw.push_back(awaddr);
        aw_cycle[aw_count++] = cycle;
      end
      if (wvalid && wready) begin
        m_w.push_back({wstrb, wdata});
        w_cycle[w_count++] = cycle;
      end
      if (m_aw.size() > 0 && m_w.size() > 0) begin
        m_wr_due = 1'b1;
        m_wr_addr = m_aw.pop_front();
        {m_wr_strb, m_wr_data} = m_w.pop_front();
        // The flush starts in the cycle after the write's last handshake
        flush_start = decode(m_wr_addr) == R_CTRL && m_wr_strb[0] && m_wr_data[0];
        if (flush_start && desc_take) cover_take_at_flush++;
      end

      // Responses, in order
      if (bvalid && bready) begin
        check(exp_b.size() > 0, "write response with no write");
        if (exp_b.size() > 0) begin
          check(bresp == exp_b[0], $sformatf("write response %0d, expected %0d", bresp, exp_b[0]));
          void'(exp_b.pop_front());
        end
        b_count++;
      end
      if (rvalid && rready) begin
        check(exp_r.size() > 0, "read response with no read");
        if (exp_r.size() > 0) begin
          check({rresp, rdata} == exp_r[0], $sformatf(
                "read %08h/%0d, expected %08h/%0d", rdata, rresp, exp_r[0][31:0], exp_r[0][33:32]));
          void'(exp_r.pop_front());
        end
      end

      // Hardware events, which win over a clear in the same cycle
      events = own_err | err_set;
      kept   = m_err & ~err_clear;
      if (kept == 0 && events != 0) begin
        m_err_job_tag = (own_err != 0) ? m_tag : err_tag;
      end
      m_err = kept | events;
      m_err_job_valid = m_err != 0;
      if (m_err == 0) m_err_job_tag = '0;
      m_irq = m_irq & ~irq_clear;
      if (job_done) begin
        m_irq[IRQ_JOB] = 1'b1;
        m_done_tag = job_done_tag;
        m_done_count++;
      end
      if (desc_take) m_irq[IRQ_FREE] = 1'b1;
      if (events != 0) m_irq[IRQ_ERR] = 1'b1;
      if (m_flush_left == 1) m_irq[IRQ_FLUSH] = 1'b1;

      // Shadow and contexts
      if (desc_take) m_pending = 0;
      if (commit_ok) m_pending = 1;
      if (flush_start) m_pending = 0;
      m_alloc_due = desc_take;
      m_taken = desc;
      retire = grp_written && grp_written_last && !flushing;
      m_job_due = retire;
      m_job_due_tag = ctx_tag[grp_written_ctx];
      m_ctx_count = flushing ? 0 : m_ctx_count + int'(desc_take) - int'(retire);

      // Credits, admissions and the output lag: one per stalled beat cycle, and in the slot's
      // second cycle three off, less the beats of the RE admitted in the slot
      adm_taken = adm.valid && !flushing;
      if (adm_taken) begin
        m_adm_hist[cycle] = adm;
        cover_adm_beats[ctx_beats[adm.ctx]-1]++;
        if (m_lag_past[1] == 3 - ctx_beats[adm.ctx]) cover_adm_limit[ctx_beats[adm.ctx]-1]++;
      end
      m_lag_past[1] = m_lag_past[0];
      m_lag_past[0] = m_lag;
      if (flushing) begin
        m_credits = int'(buf_free) + int'(credit_return);
        m_last_flush = cycle;
        m_lag = 0;
      end else begin
        m_credits = m_credits - int'(adm_taken) + int'(credit_return);
        m_lag = m_lag + int'(llr_stall);
        if ((cycle - reset_cycle) % 3 == 2) begin
          free  = adm.valid ? 3 - ctx_beats[adm.ctx] : 3;
          m_lag = (m_lag > free) ? m_lag - free : 0;
        end
      end
      if (m_flush_left > 0) m_flush_left--;
      if (flush_start) m_flush_left = FLUSH_LEN;
      m_port_en = 1;
      check(m_aw.size() <= 1 && m_w.size() <= 1, "more than one half write waiting");
    end
  end

  // Pipeline stimulus: errors, admissions, credit returns, retired jobs
  initial begin
    int pick;
    int ready_ctx[$];
    err_set = '0;
    err_tag = '0;
    adm = '0;
    credit_return = 1'b0;
    buf_free = 7'(CREDIT_MAX);
    grp_written = 1'b0;
    grp_written_ctx = '0;
    grp_written_last = 1'b0;
    llr_stall = 1'b0;
    stall_left = 0;
    decide_ok = '0;
    forever begin
      @(negedge clk);
      if (events_on) begin
        err_set = '0;
        if ($urandom_range(0, 29) == 0) begin
          err_set = ERRORS'($urandom_range(1, (1 << ERRORS) - 1)) & ~ERRORS'(3);
          err_tag = 8'($urandom());
        end
      end
      if (traffic_on) begin
        adm = '0;
        credit_return = 1'b0;
        grp_written = 1'b0;
        grp_written_last = 1'b0;
        llr_stall = 1'b0;
        if (rst_n && stall_left > 0) begin
          llr_stall = 1'b1;
          stall_left--;
        end else if (rst_n && $urandom_range(0, 99) < stall_pct) begin
          llr_stall = 1'b1;
          if ($urandom_range(0, 19) == 0) stall_left = $urandom_range(1, 30);
        end
        // As the aligner: decide in the slot's last cycle from credit-ok, take the RE in its
        // first, and present the record in its second
        if (rst_n && !flush) begin
          // Only a job whose beat count the lag allows
          ready_ctx.delete();
          foreach (active_ctx[i]) begin
            if (decide_ok[ctx_beats[active_ctx[i]]-1]) ready_ctx.push_back(active_ctx[i]);
          end
          if (ready_ctx.size() > 0 && (cycle - reset_cycle) % 3 == 1 && $urandom_range(
                  0, 99
              ) < adm_pct) begin
            adm.valid = 1'b1;
            adm.ctx = CTX_W'(ready_ctx[$urandom_range(0, ready_ctx.size()-1)]);
            adm.re_index = 16'($urandom());
            adm.job_last = 1'($urandom());
            adm.parity = 1'($urandom());
            adm.err = 1'($urandom());
            adm.fill = 1'($urandom());
            adm.rec = 5'($urandom());
            adm.rec_last = 1'($urandom());
            outstanding++;
          end
          if (outstanding > 0 && $urandom_range(0, 99) < return_pct) begin
            credit_return = 1'b1;
            outstanding--;
          end
          if (active_ctx.size() > 0 && $urandom_range(0, 999) < retire_permille) begin
            pick = $urandom_range(0, active_ctx.size() - 1);
            grp_written = 1'b1;
            grp_written_ctx = CTX_W'(active_ctx[pick]);
            grp_written_last = $urandom_range(0, 2) != 0;
            if (grp_written_last) active_ctx.delete(pick);
          end
        end
        if (flush) begin
          active_ctx.delete();
          outstanding = (outstanding > flush_keep) ? flush_keep : outstanding;
        end
        buf_free = 7'(CREDIT_MAX - outstanding);
      end
      case ((cycle - reset_cycle) % 3)
        2: decide_ok = (rst_n && !flush) ? credit_ok : '0;
        0: decide_ok = (rst_n && !flush) ? decide_ok : '0;
        default: ;
      endcase
    end
  end

  // Retire one context in this cycle, or every active one
  task automatic retire_ctx(int pick);
    @(negedge clk);
    grp_written = 1'b1;
    grp_written_ctx = CTX_W'(active_ctx[pick]);
    grp_written_last = 1'b1;
    active_ctx.delete(pick);
    @(negedge clk);
    grp_written = 1'b0;
    grp_written_last = 1'b0;
  endtask

  task automatic retire_all();
    repeat (3) @(negedge clk);
    while (active_ctx.size() > 0) begin
      retire_ctx(0);
    end
    repeat (3) @(negedge clk);
  endtask

  task automatic reset_for(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic settle();
    u_host.wait_idle();
    @(posedge clk);
    #1;
  endtask

  // Tests
  task automatic test_reset_values();
    string names[29] = '{
        "ID",
        "VERSION",
        "CTRL",
        "STATUS",
        "IRQ_STATUS",
        "IRQ_ENABLE",
        "ERR_STATUS",
        "ERR_JOB",
        "DONE_JOB",
        "DESC_CFG",
        "DESC_SIZE",
        "DESC_LLR",
        "DESC_L_QPSK",
        "DESC_L_QAM16",
        "DESC_L_QAM64",
        "DESC_L_QAM64_ENTRY(4)",
        "DESC_L_QAM256",
        "DESC_L_QAM256_ENTRY(4)",
        "DESC_L_QAM256_ENTRY(8)",
        "DESC_L_QAM256_ENTRY(12)",
        "DESC_L_QAM1024",
        "DESC_L_QAM1024_ENTRY(4)",
        "DESC_L_QAM1024_ENTRY(8)",
        "DESC_L_QAM1024_ENTRY(12)",
        "DESC_L_QAM1024_ENTRY(16)",
        "DESC_L_QAM1024_ENTRY(20)",
        "DESC_L_QAM1024_ENTRY(24)",
        "DESC_L_QAM1024_ENTRY(28)",
        "COMMIT"
    };
    logic [31:0] values[29] = '{
        32'h4C435731,
        VERSION,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0001_0001,
        32'h007F_0100,
        32'h0000_0202,
        32'h0404_0404,
        32'h0303_0505,
        32'h0000_0202,
        32'h0304_0506,
        32'h0001_0203,
        32'h0,
        32'h0,
        32'h0404_0606,
        32'h0000_0202,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0
    };
    for (int i = 0; i < 29; i++) begin
      expect_read(header_address(names[i]), values[i], OKAY, {"reset value of ", names[i]});
    end
  endtask

  // Each writable register through its header address, read back through the register map's
  task automatic test_header_addresses();
    string names[16] = '{
        "IRQ_ENABLE",
        "DESC_CFG",
        "DESC_SIZE",
        "DESC_LLR",
        "DESC_L_QPSK",
        "DESC_L_QAM16",
        "DESC_L_QAM64_ENTRY(0)",
        "DESC_L_QAM64_ENTRY(4)",
        "DESC_L_QAM256_ENTRY(0)",
        "DESC_L_QAM256_ENTRY(4)",
        "DESC_L_QAM256_ENTRY(8)",
        "DESC_L_QAM256_ENTRY(12)",
        "DESC_L_QAM1024_ENTRY(0)",
        "DESC_L_QAM1024_ENTRY(7)",
        "DESC_L_QAM1024_ENTRY(18)",
        "DESC_L_QAM1024_ENTRY(31)"
    };
    logic [11:0] addrs[16] = '{
        A_IRQ_ENABLE,
        A_DESC_CFG,
        A_DESC_SIZE,
        A_DESC_LLR,
        A_L_QPSK,
        A_L_QAM16,
        A_L_QAM64,
        12'h05C,
        A_L_QAM256,
        12'h064,
        12'h068,
        12'h06C,
        A_L_QAM1024,
        12'h084,
        12'h090,
        12'h09C
    };
    logic [31:0] values[16] = '{
        32'h0000_0005,
        32'h1A39_A5CD,
        32'h003C_BEEF,
        32'h0064_0180,
        32'h0000_0701,
        32'h0B0A_0908,
        32'h0F0E_0D0C,
        32'h1312_1110,
        32'h1716_1514,
        32'h1B1A_1918,
        32'h1F1E_1D1C,
        32'h0302_0100,
        32'h0706_0504,
        32'h1F00_1E01,
        32'h0B0A_0908,
        32'h0F0E_0D0C
    };
    logic [31:0] defaults[16] = '{
        32'h0,
        32'h0,
        32'h0001_0001,
        32'h007F_0100,
        32'h0000_0202,
        32'h0404_0404,
        32'h0303_0505,
        32'h0000_0202,
        32'h0304_0506,
        32'h0001_0203,
        32'h0,
        32'h0,
        32'h0404_0606,
        32'h0000_0202,
        32'h0,
        32'h0
    };
    foreach (names[i]) begin
      expect_write(header_address(names[i]), values[i], OKAY, {"header address of ", names[i]});
    end
    foreach (names[i]) begin
      expect_read(addrs[i], values[i], OKAY, {"written through the header address of ", names[i]});
    end
    foreach (names[i]) begin
      expect_write(addrs[i], defaults[i], OKAY, "restore");
    end
  endtask

  task automatic test_unmapped();
    logic [11:0] holes[] = '{
        12'h024,
        12'h03C,
        12'h04C,
        12'h074,
        12'h07C,
        12'h0A0,
        12'h100,
        12'hFFC
    };
    foreach (holes[i]) begin
      expect_read(holes[i], 32'h0, SLVERR, "unmapped");
      expect_write(holes[i], 32'hFFFF_FFFF, SLVERR, "unmapped");
    end
    expect_read(A_IRQ_ENABLE, 32'h0, OKAY, "unmapped write changed nothing");
    expect_write(A_ID, 32'h1234_5678, OKAY, "read-only");
    expect_read(A_ID, 32'h4C435731, OKAY, "read-only kept");
  endtask

  task automatic test_wstrb();
    int id;
    int resp;
    id = write_nb(A_DESC_SIZE, 32'h00AB_CDEF, 4'b0100, 0, 0);
    wait_write(id, resp);
    expect_read(A_DESC_SIZE, 32'h00AB_0001, OKAY, "WSTRB byte 2");
    id = write_nb(A_DESC_SIZE, 32'h0000_1200, 4'b0010, 0, 0);
    wait_write(id, resp);
    expect_read(A_DESC_SIZE, 32'h00AB_1201, OKAY, "WSTRB byte 1");
    id = write_nb(A_DESC_LLR, 32'hFFFF_FFFF, 4'b0000, 0, 0);
    wait_write(id, resp);
    check(resp == OKAY, "empty WSTRB");
    expect_read(A_DESC_LLR, 32'h007F_0100, OKAY, "WSTRB none");
    id = write_nb(A_L_QAM16, 32'h0101_0101, 4'b1010, 0, 0);
    wait_write(id, resp);
    expect_read(A_L_QAM16, 32'h0104_0104, OKAY, "WSTRB on L entries");
    id = write_nb(A_L_QPSK, 32'h0101_0101, 4'b1111, 0, 0);
    wait_write(id, resp);
    expect_read(A_L_QPSK, 32'h0000_0101, OKAY, "QPSK has two entries");
    expect_write(A_DESC_SIZE, 32'h0001_0001, OKAY, "restore");
    expect_write(A_L_QAM16, 32'h0404_0404, OKAY, "restore");
    expect_write(A_L_QPSK, 32'h0000_0202, OKAY, "restore");
  endtask

  // Write data before, after and with the address, and full rate back to back
  task automatic test_channel_order();
    int ids[8];
    int resp;
    int first;
    settle();
    ids[0] = write_nb(A_IRQ_ENABLE, 32'h1, 4'hF, 5, 0);
    settle();
    ids[1] = write_nb(header_address("IRQ_ENABLE"), 32'h2, 4'hF, 0, 4);
    wait_write(ids[1], resp);
    expect_read(A_IRQ_ENABLE, 32'h2, OKAY, "write data before and after address");
    check(exec_cycle[ids[0]] == aw_cycle[ids[0]] + 1,
          "write with late address takes place after AW");
    check(exec_cycle[ids[1]] == w_cycle[ids[1]] + 1, "write with late data takes place after W");
    settle();
    u_host.bready_pct = 100;
    u_host.rready_pct = 100;
    for (int i = 0; i < 8; i++) ids[i] = write_nb(A_IRQ_ENABLE, 32'(i), 4'hF, 0, 0);
    wait_write(ids[7], resp);
    first = aw_cycle[ids[0]];
    for (int i = 0; i < 8; i++) begin
      check(aw_cycle[ids[i]] == first + i && w_cycle[ids[i]] == first + i,
            "writes back to back at full rate");
    end
    for (int i = 0; i < 8; i++) ids[i] = read_nb(A_DESC_LLR, 0);
    begin
      logic [31:0] data;
      wait_read(ids[7], data, resp);
    end
    first = ar_cycle[ids[0]];
    for (int i = 0; i < 8; i++) begin
      check(ar_cycle[ids[i]] == first + i, "reads back to back at full rate");
    end
    expect_write(A_IRQ_ENABLE, 32'h0, OKAY, "restore");
    u_host.bready_pct = 70;
    u_host.rready_pct = 70;
  endtask

  // A read and a write of one address in one cycle
  task automatic test_read_write_same_cycle();
    int wid;
    int rid;
    int resp;
    logic [31:0] data;
    settle();
    wid = write_nb(header_address("DESC_CFG"), 32'h0000_5A00, 4'hF, 0, 0);
    rid = read_nb(A_DESC_CFG, 0);
    wait_read(rid, data, resp);
    wait_write(wid, resp);
    check(ar_cycle[rid] == aw_cycle[wid] && ar_cycle[rid] == w_cycle[wid],
          "read and write were not in one cycle");
    check(data == 32'h0, $sformatf("read in the write's cycle got %08h, expected the old 0", data));
    expect_read(A_DESC_CFG, 32'h0000_5A00, OKAY, "value after the write");
    expect_write(A_DESC_CFG, 32'h0, OKAY, "restore");
  endtask

  // W1C in the cycle the hardware sets the bit, and two errors in one cycle
  task automatic test_w1c_meets_set();
    int id;
    int resp;
    int set_cycle;
    settle();
    @(negedge clk);
    err_set = ERRORS'(1 << 5);
    err_tag = 8'h33;
    @(negedge clk);
    err_set = '0;
    expect_read(A_ERR_JOB, 32'h8000_0033, OKAY, "ERR_JOB after one error");
    settle();
    id = write_nb(A_ERR_STATUS, ERR_ALL, 4'hF, 0, 0);
    wait (awvalid && wvalid);
    @(negedge clk);
    err_set   = ERRORS'(1 << 5) | ERRORS'(1 << 9);
    err_tag   = 8'h44;
    set_cycle = cycle + 1;
    @(negedge clk);
    err_set = '0;
    wait_write(id, resp);
    check(exec_cycle[id] == set_cycle, "W1C was not in the setting cycle");
    expect_read(header_address("ERR_STATUS"), 32'h0000_0220, OKAY, "error bits set while cleared");
    expect_read(header_address("ERR_JOB"), 32'h8000_0044, OKAY, "ERR_JOB takes the new tag");
    expect_write(A_ERR_STATUS, ERR_ALL, OKAY, "clear");
    expect_read(A_ERR_JOB, 32'h0000_0000, OKAY, "ERR_JOB cleared with ERR_STATUS");
    expect_write(A_IRQ_STATUS, 32'hF, OKAY, "clear");
    expect_read(A_IRQ_STATUS, 32'h0, OKAY, "IRQ_STATUS cleared");
    // Interrupt line follows IRQ_STATUS & IRQ_ENABLE
    expect_write(A_IRQ_ENABLE, 32'h4, OKAY, "enable ERROR");
    @(negedge clk);
    err_set = ERRORS'(1 << 2);
    @(negedge clk);
    err_set = '0;
    @(negedge clk);
    check(irq, "o_irq after an enabled error");
    expect_write(A_IRQ_STATUS, 32'h4, OKAY, "clear ERROR");
    @(negedge clk);
    check(!irq, "o_irq after the clear");
    expect_write(A_ERR_STATUS, ERR_ALL, OKAY, "clear");
    expect_write(A_IRQ_ENABLE, 32'h0, OKAY, "restore");
  endtask

  // ANT8 through every byte strobe, and a descriptor with it handed to a context
  task automatic test_ant8();
    int id;
    int resp;
    settle();
    retire_all();
    expect_write(header_address("DESC_CFG"), 32'h0000_0020, OKAY, "ANT8 alone");
    expect_read(A_DESC_CFG, 32'h0000_0020, OKAY, "ANT8 reads back");
    id = write_nb(A_DESC_CFG, 32'h0F00_7A00, 4'b1110, 0, 0);
    wait_write(id, resp);
    expect_read(A_DESC_CFG, 32'h0F00_7A20, OKAY, "ANT8 kept by writes to the upper bytes");
    id = write_nb(A_DESC_CFG, 32'hFFFF_FF1C, 4'b0001, 0, 0);
    wait_write(id, resp);
    expect_read(A_DESC_CFG, 32'h0F00_7A1C, OKAY, "ANT8 cleared through byte 0");
    id = write_nb(A_DESC_CFG, 32'h0000_00EC, 4'b0001, 0, 0);
    wait_write(id, resp);
    expect_read(A_DESC_CFG, 32'h0F00_7AEC, OKAY, "ANT8 set with the rest of byte 0");

    // Eight-antenna single-user rank 4 with 1024-QAM, taken into a context as written
    expect_write(A_DESC_CFG, 32'h0F00_7A2C, OKAY, "eight-antenna descriptor");
    expect_write(A_COMMIT, 32'h1, OKAY, "commit on eight antennas");
    repeat (4) @(negedge clk);
    check(active_ctx.size() == 1 && ctx[active_ctx[0]].ant8 && !ctx[active_ctx[0]].ant2,
          "eight-antenna context");
    check(ctx_beats[active_ctx[0]] == 3, "eight-antenna rank-4 1024-QAM job is three beats");
    retire_all();

    // A 1.1 driver never sets bit 5, so its values keep their meaning
    expect_write(A_DESC_CFG, 32'h058C_120C, OKAY, "1.1 descriptor");
    expect_read(A_DESC_CFG, 32'h058C_120C, OKAY, "1.1 descriptor reads back");
    expect_write(A_COMMIT, 32'h1, OKAY, "commit of the 1.1 descriptor");
    repeat (4) @(negedge clk);
    check(active_ctx.size() == 1 && !ctx[active_ctx[0]].ant8, "1.1 descriptor on four antennas");
    retire_all();
    expect_write(A_DESC_CFG, 32'h0, OKAY, "restore");
  endtask

  // One pipeline error event with its job tag
  task automatic raise_error(int bit_index, logic [7:0] tag);
    @(negedge clk);
    err_set = ERRORS'(1 << bit_index);
    err_tag = tag;
    @(negedge clk);
    err_set = '0;
  endtask

  // RX_HALF from the aligner: sticky, cleared only through byte 1, and kept in ERR_JOB
  task automatic test_rx_half();
    int id;
    int resp;
    int set_cycle;
    settle();
    expect_write(A_ERR_STATUS, ERR_ALL, OKAY, "clear errors");
    expect_write(A_IRQ_STATUS, 32'hF, OKAY, "clear interrupts");
    raise_error(E_RX_HALF, 8'h5C);
    expect_read(header_address("ERR_STATUS"), 32'h0000_1000, OKAY, "RX_HALF set");
    expect_read(A_ERR_JOB, 32'h8000_005C, OKAY, "RX_HALF records its job's tag");
    expect_read(A_IRQ_STATUS, 32'h0000_0004, OKAY, "ERROR raised by RX_HALF");
    repeat (20) @(negedge clk);
    expect_read(A_ERR_STATUS, 32'h0000_1000, OKAY, "RX_HALF sticky");
    raise_error(E_RX_HALF, 8'h6D);
    raise_error(2, 8'h11);
    expect_read(A_ERR_STATUS, 32'h0000_1004, OKAY, "RX_HALF and RX_SHORT");
    expect_read(A_ERR_JOB, 32'h8000_005C, OKAY, "ERR_JOB keeps the first error's tag");

    id = write_nb(A_ERR_STATUS, 32'h0000_1000, 4'b0001, 0, 0);
    wait_write(id, resp);
    expect_read(A_ERR_STATUS, 32'h0000_1004, OKAY, "W1C without byte 1 leaves RX_HALF");
    id = write_nb(A_ERR_STATUS, 32'h0000_1004, 4'b0010, 0, 0);
    wait_write(id, resp);
    expect_read(A_ERR_STATUS, 32'h0000_0004, OKAY, "W1C through byte 1 clears RX_HALF alone");
    expect_read(A_ERR_JOB, 32'h8000_005C, OKAY, "ERR_JOB kept while an error is left");
    expect_write(A_ERR_STATUS, 32'h0000_0004, OKAY, "clear RX_SHORT");
    expect_read(A_ERR_JOB, 32'h0, OKAY, "ERR_JOB cleared with the last error");

    // RX_HALF in the cycle a W1C clears everything takes ERR_JOB
    raise_error(3, 8'h21);
    settle();
    id = write_nb(A_ERR_STATUS, ERR_ALL, 4'hF, 0, 0);
    wait (awvalid && wvalid);
    @(negedge clk);
    err_set   = ERRORS'(1 << E_RX_HALF);
    err_tag   = 8'hA7;
    set_cycle = cycle + 1;
    @(negedge clk);
    err_set = '0;
    wait_write(id, resp);
    check(exec_cycle[id] == set_cycle, "W1C was not in the cycle of RX_HALF");
    expect_read(A_ERR_STATUS, 32'h0000_1000, OKAY, "RX_HALF set while the rest is cleared");
    expect_read(A_ERR_JOB, 32'h8000_00A7, OKAY, "ERR_JOB takes RX_HALF's tag");

    // RX_HALF with a lower pipeline error in one cycle shares its tag
    expect_write(A_ERR_STATUS, ERR_ALL, OKAY, "clear errors");
    @(negedge clk);
    err_set = ERRORS'(1 << E_RX_HALF) | ERRORS'(1 << 11);
    err_tag = 8'h3E;
    @(negedge clk);
    err_set = '0;
    expect_read(A_ERR_STATUS, 32'h0000_1800, OKAY, "RX_HALF and JOB_CUT together");
    expect_read(A_ERR_JOB, 32'h8000_003E, OKAY, "tag of both");
    expect_write(A_ERR_STATUS, ERR_ALL, OKAY, "clear errors");
    expect_write(A_IRQ_STATUS, 32'hF, OKAY, "clear interrupts");
  endtask

  // Prior stream errors: sticky, W1C per byte, ERR_JOB and ERROR as for the other inputs, and
  // the APR bit of DESC_CFG written through byte 3 alone
  task automatic test_apr();
    int id;
    int resp;
    settle();
    expect_write(A_ERR_STATUS, ERR_ALL, OKAY, "clear errors");
    expect_write(A_IRQ_STATUS, 32'hF, OKAY, "clear interrupts");
    raise_error(E_APR_START, 8'h42);
    expect_read(header_address("ERR_STATUS"), 32'h0000_8000, OKAY, "APR_START set");
    expect_read(A_ERR_JOB, 32'h8000_0042, OKAY, "APR_START records its job's tag");
    expect_read(A_IRQ_STATUS, 32'h0000_0004, OKAY, "ERROR raised by APR_START");
    raise_error(E_APR_SHORT, 8'h43);
    raise_error(E_APR_LONG, 8'h44);
    raise_error(E_APR_CUT, 8'h45);
    expect_read(A_ERR_STATUS, 32'h0001_E000, OKAY, "every prior error");
    expect_read(A_ERR_JOB, 32'h8000_0042, OKAY, "ERR_JOB keeps the first error's tag");

    id = write_nb(A_ERR_STATUS, 32'h0001_E000, 4'b0100, 0, 0);
    wait_write(id, resp);
    expect_read(A_ERR_STATUS, 32'h0000_E000, OKAY, "W1C through byte 2 clears APR_CUT alone");
    id = write_nb(A_ERR_STATUS, 32'h0000_A000, 4'b0010, 0, 0);
    wait_write(id, resp);
    expect_read(A_ERR_STATUS, 32'h0000_4000, OKAY, "W1C through byte 1 clears APR_SHORT and START");
    expect_write(A_ERR_STATUS, 32'h0000_4000, OKAY, "clear APR_LONG");
    expect_read(A_ERR_JOB, 32'h0, OKAY, "ERR_JOB cleared with the last error");

    // Two prior errors in one cycle share the tag
    @(negedge clk);
    err_set = ERRORS'(1 << E_APR_SHORT) | ERRORS'(1 << E_APR_CUT);
    err_tag = 8'h7B;
    @(negedge clk);
    err_set = '0;
    expect_read(A_ERR_STATUS, 32'h0001_2000, OKAY, "APR_SHORT and APR_CUT together");
    expect_read(A_ERR_JOB, 32'h8000_007B, OKAY, "tag of both");
    expect_write(A_ERR_STATUS, ERR_ALL, OKAY, "clear errors");
    expect_write(A_IRQ_STATUS, 32'hF, OKAY, "clear interrupts");

    // APR alone, then with MODX, and cleared by a byte 3 write
    id = write_nb(A_DESC_CFG, 32'hFFFF_FFFF, 4'b1000, 0, 0);
    wait_write(id, resp);
    expect_read(A_DESC_CFG, 32'h1F00_0000, OKAY, "APR and MODX written through byte 3");
    id = write_nb(A_DESC_CFG, 32'h1000_0000, 4'b1000, 0, 0);
    wait_write(id, resp);
    expect_read(A_DESC_CFG, 32'h1000_0000, OKAY, "APR alone");
    id = write_nb(A_DESC_CFG, 32'h0000_0000, 4'b0111, 0, 0);
    wait_write(id, resp);
    expect_read(A_DESC_CFG, 32'h1000_0000, OKAY, "APR kept without byte 3");
    expect_write(A_DESC_CFG, 32'h0, OKAY, "restore");
    expect_read(A_DESC_CFG, 32'h0, OKAY, "APR cleared");
  endtask

  // Commit checks, each refusal and the accepted boundaries
  typedef struct {
    logic [11:0] addr;
    logic [31:0] data;
    bit ok;
    string what;
  } desc_case_t;

  task automatic commit_expect(bit ok, string what);
    int resp;
    logic [31:0] status;
    logic [31:0] err;
    expect_write(A_ERR_STATUS, ERR_ALL, OKAY, "clear errors");
    write(header_address("COMMIT"), 32'h1, resp);
    check(resp == (ok ? OKAY : SLVERR), $sformatf("commit %s: response %0d", what, resp));
    read(A_ERR_STATUS, err, resp);
    check(err[E_DESC] == !ok, $sformatf("commit %s: DESC error %0d", what, err[E_DESC]));
    retire_all();
    read(A_STATUS, status, resp);
    check(status[0] == 1'b0, $sformatf("commit %s: shadow still pending", what));
  endtask

  task automatic test_commit_checks();
    desc_case_t cases[] = '{
        '{A_DESC_CFG, 32'h0000_0000, 1, "defaults"},
        '{A_DESC_CFG, 32'h0000_0003, 0, "MODE 3"},
        '{A_DESC_CFG, 32'h0000_0000, 1, "MODE 0"},
        '{A_DESC_SIZE, 32'h0001_0000, 0, "RE_COUNT 0"},
        '{A_DESC_SIZE, 32'h0000_FFFF, 0, "GROUP_SIZE 0"},
        '{A_DESC_SIZE, 32'hFF00_FFFF, 0, "GROUP_SIZE 0 in bits 23:16"},
        '{A_DESC_SIZE, 32'h00FF_FFFF, 1, "largest sizes"},
        '{A_DESC_LLR, 32'h0000_0100, 0, "LLR_CLIP 0"},
        '{A_DESC_LLR, 32'h0001_0000, 1, "LLR_CLIP 1, scale 0"},
        '{A_DESC_CFG, 32'h0000_0014, 1, "ANT2 with rank 2"},
        '{A_DESC_CFG, 32'h0000_0018, 0, "ANT2 with rank 3"},
        '{A_DESC_CFG, 32'h0000_001C, 0, "ANT2 with rank 4"},
        '{A_DESC_CFG, 32'h0000_0001, 0, "multi-user rank 1"},
        '{A_DESC_CFG, 32'h0000_0045, 1, "multi-user rank 2, wanted 1"},
        '{A_DESC_CFG, 32'h0000_0085, 0, "multi-user rank 2, wanted 2"},
        '{A_DESC_CFG, 32'h0000_00CD, 1, "multi-user rank 4, wanted 3"},
        '{A_DESC_CFG, 32'h0000_00C9, 0, "multi-user rank 3, wanted 3"},
        '{A_DESC_CFG, 32'h0000_0006, 0, "SFBC rank 2, odd sizes"},
        '{A_DESC_SIZE, 32'h0002_0004, 1, "SFBC rank 2, even sizes"},
        '{A_DESC_SIZE, 32'h0003_0004, 0, "SFBC odd group size"},
        '{A_DESC_SIZE, 32'h0002_0005, 0, "SFBC odd RE count"},
        '{A_DESC_SIZE, 32'h0002_0004, 1, "SFBC even again"},
        '{A_DESC_CFG, 32'h0000_0026, 1, "SFBC on eight antennas"},
        '{A_DESC_CFG, 32'h0000_0036, 0, "SFBC with ANT2 and ANT8"},
        '{A_DESC_CFG, 32'h0000_0002, 0, "SFBC rank 1"},
        '{A_DESC_CFG, 32'h0000_000A, 0, "SFBC rank 3"},
        '{A_DESC_CFG, 32'h0000_0000, 1, "single-user again"},
        '{A_DESC_CFG, 32'h0000_0020, 1, "ANT8 with rank 1"},
        '{A_DESC_CFG, 32'h0000_002C, 1, "ANT8 with rank 4"},
        '{A_DESC_CFG, 32'h0000_0030, 0, "ANT2 and ANT8 with rank 1"},
        '{A_DESC_CFG, 32'h0000_0034, 0, "ANT2 and ANT8 with rank 2"},
        '{A_DESC_CFG, 32'h0000_00ED, 1, "ANT8 multi-user rank 4, wanted 3"},
        '{A_DESC_CFG, 32'h0000_00F5, 0, "ANT2 and ANT8 multi-user rank 2"},
        '{A_DESC_CFG, 32'h0000_0000, 1, "four antennas again"},
        '{A_L_QPSK, 32'h0000_0302, 0, "QPSK entry 3"},
        '{A_L_QPSK, 32'h0000_0002, 1, "QPSK entry 1 zero"},
        '{A_L_QPSK, 32'h0000_0200, 0, "QPSK entry 0 zero"},
        '{A_L_QPSK, 32'h0000_0202, 1, "QPSK default"},
        '{A_L_QAM16, 32'h0404_0405, 0, "16-QAM entry 5"},
        '{A_L_QAM16, 32'h0000_0001, 1, "16-QAM single path"},
        '{A_L_QAM16, 32'h0404_0404, 1, "16-QAM default"},
        '{12'h05C, 32'h0000_0000, 1, "64-QAM upper entries zero"},
        '{A_L_QAM64, 32'h0008_0808, 1, "64-QAM sum 24"},
        '{12'h05C, 32'h0000_0001, 0, "64-QAM sum 25"},
        '{12'h05C, 32'h0000_0000, 1, "64-QAM sum 24 again"},
        '{A_L_QAM64, 32'h0008_0809, 0, "64-QAM entry 9"},
        '{A_L_QAM64, 32'h0000_0001, 1, "64-QAM single path"},
        '{12'h05C, 32'h0900_0000, 0, "64-QAM entry 7 is 9"},
        '{12'h05C, 32'h0000_0202, 1, "64-QAM default upper"},
        '{A_L_QAM64, 32'h0303_0505, 1, "64-QAM default"},
        '{A_L_QAM256, 32'h0000_0010, 1, "256-QAM entry 16"},
        '{A_L_QAM256, 32'h0000_0011, 0, "256-QAM entry 17"},
        '{A_L_QAM256, 32'h0000_0000, 0, "256-QAM entry 0 zero"},
        '{A_L_QAM256, 32'h0101_0101, 1, "256-QAM four ones"},
        '{12'h064, 32'h0505_0505, 1, "256-QAM sum 24"},
        '{12'h06C, 32'h0100_0000, 0, "256-QAM sum 25 through entry 15"},
        '{12'h06C, 32'h0000_0000, 1, "256-QAM sum 24 again"},
        '{12'h068, 32'h0000_0100, 0, "256-QAM sum 25 through entry 9"},
        '{12'h068, 32'h0000_0000, 1, "256-QAM back to 24"},
        '{12'h064, 32'h0001_0203, 1, "256-QAM default 1"},
        '{A_L_QAM256, 32'h0304_0506, 1, "256-QAM default 0"},
        '{A_DESC_CFG, 32'h0100_0000, 1, "1024-QAM on layer 0"},
        '{A_DESC_CFG, 32'h0F00_000C, 1, "1024-QAM on every layer, rank 4"},
        '{A_DESC_CFG, 32'h0F01_000C, 0, "code 5 on layer 0"},
        '{A_DESC_CFG, 32'h0F08_000C, 0, "code 6 on layer 1"},
        '{A_DESC_CFG, 32'h0F30_000C, 0, "code 7 on layer 2"},
        '{A_DESC_CFG, 32'h0840_0000, 0, "code 5 on layer 3, unused at rank 1"},
        '{A_DESC_CFG, 32'h0800_0000, 1, "code 4 on layer 3, unused at rank 1"},
        '{A_DESC_CFG, 32'h0303_0045, 0, "code 7 on the interferer of a multi-user job"},
        '{A_DESC_CFG, 32'h0200_0045, 1, "multi-user with 1024-QAM wanted"},
        '{A_DESC_CFG, 32'h00FF_0000, 1, "MODX clear, 256-QAM everywhere"},
        '{A_DESC_CFG, 32'h0F00_002C, 1, "ANT8 with 1024-QAM on every layer"},
        '{A_DESC_CFG, 32'h0F00_003C, 0, "ANT2 and ANT8 with 1024-QAM, rank 4"},
        '{A_DESC_CFG, 32'h0000_0000, 1, "1.0 descriptor again"},
        '{A_L_QAM1024, 32'h0000_0000, 0, "1024-QAM entry 0 zero"},
        '{A_L_QAM1024, 32'h0000_0018, 0, "1024-QAM entry 0 is 24, sum 28"},
        '{12'h084, 32'h0000_0000, 1, "1024-QAM sum 24 in entry 0"},
        '{A_L_QAM1024, 32'h0000_0019, 0, "1024-QAM entry 0 is 25"},
        '{A_L_QAM1024, 32'h0000_001F, 0, "1024-QAM entry 0 is 31"},
        '{A_L_QAM1024, 32'h0000_0001, 1, "1024-QAM single path"},
        '{12'h09C, 32'h1700_0000, 1, "1024-QAM entry 31 brings the sum to 24"},
        '{12'h090, 32'h0000_0100, 0, "1024-QAM sum 25 through entry 17"},
        '{12'h090, 32'h0000_0000, 1, "1024-QAM back to 24"},
        '{12'h08C, 32'h0101_0101, 0, "1024-QAM sum 28 in the middle"},
        '{12'h08C, 32'h0000_0000, 1, "1024-QAM middle cleared"},
        '{12'h09C, 32'h0000_0000, 1, "1024-QAM entry 31 cleared"},
        '{12'h084, 32'h0000_0202, 1, "1024-QAM default 1"},
        '{A_L_QAM1024, 32'h0404_0606, 1, "1024-QAM default 0"}
    };
    foreach (cases[i]) begin
      expect_write(cases[i].addr, cases[i].data, OKAY, cases[i].what);
      commit_expect(cases[i].ok, cases[i].what);
    end
    expect_write(A_DESC_SIZE, 32'h0001_0001, OKAY, "restore");
    expect_write(A_DESC_LLR, 32'h007F_0100, OKAY, "restore");
  endtask

  // Shadow pending: commit, descriptor writes and the copy
  task automatic test_pending();
    int resp;
    int ids[2];
    int set_cycle;
    logic [31:0] data;
    settle();
    retire_all();
    expect_write(A_ERR_STATUS, ERR_ALL, OKAY, "clear errors");
    expect_write(A_IRQ_STATUS, 32'hF, OKAY, "clear interrupts");

    // A descriptor write right after a commit meets SHADOW_PENDING, one later does not
    u_host.bready_pct = 100;
    ids[0] = write_nb(A_COMMIT, 32'h1, 4'hF, 0, 0);
    ids[1] = write_nb(A_DESC_SIZE, 32'h0001_0002, 4'hF, 0, 0);
    wait_write(ids[1], resp);
    check(exec_cycle[ids[1]] == exec_cycle[ids[0]] + 1, "write was not right after the commit");
    check(response(u_host.write_resp[ids[0]]) == OKAY && resp == SLVERR,
          "descriptor write in the cycle after a commit");
    expect_read(A_DESC_SIZE, 32'h0001_0001, OKAY, "refused write changed nothing");
    expect_read(A_ERR_STATUS, 32'h2, OKAY, "BUSY error");
    expect_read(header_address("IRQ_STATUS"), 32'h6, OKAY, "SHADOW_FREE and ERROR");
    ids[0] = write_nb(A_COMMIT, 32'h1, 4'hF, 0, 0);
    ids[1] = write_nb(A_DESC_SIZE, 32'h0001_0002, 4'hF, 2, 2);
    wait_write(ids[1], resp);
    check(exec_cycle[ids[1]] >= exec_cycle[ids[0]] + 2, "write was too early");
    check(resp == OKAY, "descriptor write after the copy");
    expect_write(A_DESC_SIZE, 32'h0001_0001, OKAY, "restore");

    // Fill every context, then one more commit stays pending
    retire_all();
    for (int j = 0; j < CONTEXTS; j++) begin
      expect_write(A_DESC_CFG, 32'(j) << 8, OKAY, "tag");
      expect_write(A_COMMIT, 32'h1, OKAY, "commit into a free context");
    end
    repeat (3) @(negedge clk);
    expect_read(header_address("STATUS"), 32'h0000_00C4, OKAY, "twelve contexts in use");
    expect_write(A_DESC_CFG, 32'h0000_2A00, OKAY, "tag");
    expect_write(A_COMMIT, 32'h1, OKAY, "commit with no free context");
    expect_read(A_STATUS, 32'h0000_00C5, OKAY, "SHADOW_PENDING");
    expect_write(A_ERR_STATUS, ERR_ALL, OKAY, "clear errors");
    expect_write(A_COMMIT, 32'h1, SLVERR, "commit while pending");
    expect_write(A_COMMIT, 32'h0, SLVERR, "COMMIT write of 0 while pending");
    expect_write(A_L_QAM256, 32'h0, SLVERR, "descriptor write while pending");
    expect_write(A_IRQ_ENABLE, 32'h0, OKAY, "other writes still work");
    expect_read(A_ERR_STATUS, 32'h2, OKAY, "BUSY error");
    expect_read(A_ERR_JOB, 32'h8000_002A, OKAY, "BUSY error carries the shadow's tag");
    expect_read(A_DESC_CFG, 32'h0000_2A00, OKAY, "shadow kept");

    // The unit's BUSY error and a pipeline error in one cycle: the lower bit's tag wins
    expect_write(A_ERR_STATUS, ERR_ALL, OKAY, "clear errors");
    settle();
    ids[0] = write_nb(A_DESC_SIZE, 32'h0001_0001, 4'hF, 0, 0);
    wait (awvalid && wvalid);
    @(negedge clk);
    err_set   = ERRORS'(1 << 3);
    err_tag   = 8'h77;
    set_cycle = cycle + 1;
    @(negedge clk);
    err_set = '0;
    wait_write(ids[0], resp);
    check(exec_cycle[ids[0]] == set_cycle && resp == SLVERR, "BUSY error not in the error's cycle");
    expect_read(A_ERR_STATUS, 32'h0000_000A, OKAY, "BUSY and RX_LONG");
    expect_read(A_ERR_JOB, 32'h8000_002A, OKAY, "tag of the lower error bit");

    // A job's end while the commit is held: the freed context takes the copy in the next cycle
    expect_read(A_STATUS, 32'h0000_00C5, OKAY, "twelve contexts in use and the commit held");
    expect_write(A_IRQ_STATUS, 32'hF, OKAY, "clear interrupts");
    @(negedge clk);
    grp_written = 1'b1;
    grp_written_ctx = CTX_W'(active_ctx[3]);
    grp_written_last = 1'b1;
    active_ctx.delete(3);
    check(!desc_take, "copy before the context is free");
    @(negedge clk);
    grp_written = 1'b0;
    grp_written_last = 1'b0;
    check(desc_take, "copy not in the cycle after the job ended");
    expect_read(A_IRQ_STATUS, 32'h3, OKAY, "JOB_DONE and SHADOW_FREE");
    read(header_address("DONE_JOB"), data, resp);
    check(data[7:0] == 8'h03 && data[31:16] != 0, "DONE_JOB tag and count of the finished job");
    retire_all();
    expect_write(A_DESC_CFG, 32'h0, OKAY, "restore");
    expect_write(A_ERR_STATUS, ERR_ALL, OKAY, "clear errors");
    expect_write(A_IRQ_STATUS, 32'hF, OKAY, "clear interrupts");
    u_host.bready_pct = 70;
  endtask

  // Commit and a job's end in one cycle, with one context free for the copy
  task automatic test_commit_meets_job_done();
    int id;
    int resp;
    int set_cycle;
    settle();
    retire_all();
    for (int j = 0; j < CONTEXTS; j++) begin
      expect_write(A_COMMIT, 32'h1, OKAY, "fill");
    end
    repeat (3) @(negedge clk);
    expect_read(A_STATUS, 32'h0000_00C4, OKAY, "twelve contexts in use before the commit");
    settle();
    id = write_nb(A_COMMIT, 32'h1, 4'hF, 0, 0);
    wait (awvalid && wvalid);
    @(negedge clk);
    grp_written = 1'b1;
    grp_written_ctx = CTX_W'(active_ctx[5]);
    grp_written_last = 1'b1;
    active_ctx.delete(5);
    set_cycle = cycle + 1;
    @(negedge clk);
    grp_written = 1'b0;
    grp_written_last = 1'b0;
    wait_write(id, resp);
    check(resp == OKAY, "commit in the job's last cycle");
    check(exec_cycle[id] == set_cycle, "commit was not in the job's last cycle");
    repeat (4) @(negedge clk);
    expect_read(A_STATUS, 32'h0000_00C4, OKAY, "freed context reused, nothing pending");
    retire_all();
  endtask

  // Flush: the port is closed for eight cycles and a pending commit is dropped
  task automatic test_flush();
    int id;
    int ids[3];
    int resp;
    logic [31:0] data;
    settle();
    retire_all();
    for (int j = 0; j <= CONTEXTS; j++) begin
      expect_write(A_COMMIT, 32'h1, OKAY, "fill and pend");
    end
    expect_write(A_IRQ_STATUS, 32'hF, OKAY, "clear interrupts");
    expect_write(A_IRQ_ENABLE, 32'h8, OKAY, "enable FLUSH_DONE");
    u_host.bready_pct = 100;
    u_host.rready_pct = 100;
    id = write_nb(A_CTRL, 32'h1, 4'hF, 0, 0);
    ids[0] = read_nb(A_IRQ_STATUS, 1);
    ids[1] = write_nb(A_IRQ_ENABLE, 32'h8, 4'hF, 1, 1);
    wait_read(ids[0], data, resp);
    wait_write(ids[1], resp);
    check(ar_cycle[ids[0]] == exec_cycle[id] + FLUSH_LEN, $sformatf(
          "read taken %0d cycles after the flush write", ar_cycle[ids[0]] - exec_cycle[id]));
    check(exec_cycle[ids[1]] == exec_cycle[id] + FLUSH_LEN + 1, "write taken during the flush");
    check(data == 32'h8, "FLUSH_DONE readable when the port opens");
    active_ctx.delete();
    expect_read(A_STATUS, 32'h0, OKAY, "flush cleared the contexts and the pending commit");
    expect_read(A_CTRL, 32'h0, OKAY, "FLUSH reads 0 when done");
    expect_read(A_IRQ_STATUS, 32'h8, OKAY, "no SHADOW_FREE from the dropped commit");
    check(irq, "FLUSH_DONE interrupt");
    expect_write(A_IRQ_STATUS, 32'hF, OKAY, "clear interrupts");
    expect_write(A_IRQ_ENABLE, 32'h0, OKAY, "restore");
    expect_write(A_COMMIT, 32'h1, OKAY, "commit after the flush");
    retire_all();

    // A copy in the flush write's cycle is dropped with the contexts
    settle();
    void'(write_nb(A_COMMIT, 32'h1, 4'hF, 0, 0));
    void'(write_nb(A_IRQ_ENABLE, 32'h0, 4'hF, 0, 0));
    void'(write_nb(A_CTRL, 32'h1, 4'hF, 0, 0));
    settle();
    repeat (10) @(negedge clk);
    expect_read(A_STATUS, 32'h0, OKAY, "copy in the flush write's cycle dropped");
    u_host.bready_pct = 70;
    u_host.rready_pct = 70;
  endtask

  // CTRL and STATUS read in the FLUSH write's cycle, so that they are answered while it runs
  task automatic test_flush_read();
    int wid;
    int rid[2];
    int resp;
    logic [31:0] data[2];
    settle();
    retire_all();
    u_host.bready_pct = 100;
    u_host.rready_pct = 100;
    wid = write_nb(header_address("CTRL"), 32'h1, 4'hF, 0, 0);
    rid[0] = read_nb(header_address("CTRL"), 0);
    wait_read(rid[0], data[0], resp);
    check(ar_cycle[rid[0]] == aw_cycle[wid] && ar_cycle[rid[0]] == w_cycle[wid],
          "CTRL read and FLUSH write were not in one cycle");
    check(data[0] == 32'h1, $sformatf("CTRL read in the flush got %08h, expected 1", data[0]));
    settle();
    active_ctx.delete();

    wid = write_nb(A_CTRL, 32'h1, 4'hF, 0, 0);
    rid[1] = read_nb(A_STATUS, 0);
    wait_read(rid[1], data[1], resp);
    check(ar_cycle[rid[1]] == aw_cycle[wid], "STATUS read and FLUSH write were not in one cycle");
    check(data[1] == 32'h2, $sformatf(
          "STATUS read as the flush starts got %08h, expected FLUSHING alone", data[1]));
    settle();
    active_ctx.delete();
    expect_read(A_CTRL, 32'h0, OKAY, "FLUSH reads 0 when done");
    expect_write(A_IRQ_STATUS, 32'hF, OKAY, "clear interrupts");
    u_host.bready_pct = 70;
    u_host.rready_pct = 70;
  endtask

  // The FLUSH write meets a job's end: STATUS read and a job's last group written in the write's
  // cycle, and another job's last group reported in the first flush cycle
  task automatic test_flush_meets_job_end();
    int wid;
    int rid;
    int resp;
    int mark;
    logic [31:0] data;
    logic [31:0] done_before;
    settle();
    retire_all();
    for (int j = 0; j <= CONTEXTS; j++) begin
      expect_write(A_COMMIT, 32'h1, OKAY, "fill and pend");
    end
    repeat (3) @(negedge clk);
    expect_write(A_IRQ_STATUS, 32'hF, OKAY, "clear interrupts");
    read(A_DONE_JOB, done_before, resp);
    settle();
    u_host.bready_pct = 100;
    u_host.rready_pct = 100;

    // Write, read and the first retire in one cycle
    wid = write_nb(A_CTRL, 32'h1, 4'hF, 0, 0);
    rid = read_nb(A_STATUS, 0);
    wait (awvalid && wvalid && arvalid);
    grp_written = 1'b1;
    grp_written_ctx = CTX_W'(active_ctx[0]);
    grp_written_last = 1'b1;
    mark = cycle + 1;
    @(negedge clk);
    grp_written_ctx = CTX_W'(active_ctx[1]);
    @(negedge clk);
    grp_written = 1'b0;
    grp_written_last = 1'b0;
    active_ctx.delete();

    wait_read(rid, data, resp);
    wait_write(wid, resp);
    check(aw_cycle[wid] == mark && w_cycle[wid] == mark && ar_cycle[rid] == mark,
          "FLUSH write, STATUS read and the job's last group were not in one cycle");
    check(data == 32'h0000_00B6, $sformatf(
          "STATUS read with the FLUSH write got %08h, expected 11 contexts, BUSY and FLUSHING", data
          ));
    settle();
    repeat (2) @(negedge clk);
    read(A_DONE_JOB, data, resp);
    check(data[31:16] == done_before[31:16] + 16'd1, $sformatf(
          "DONE_JOB count %0d after the flush, expected %0d", data[31:16], done_before[31:16] + 1));
    expect_read(A_IRQ_STATUS, 32'h9, OKAY, "JOB_DONE and FLUSH_DONE, no SHADOW_FREE");
    expect_read(A_STATUS, 32'h0, OKAY, "flush cleared the contexts and the pending commit");
    expect_write(A_IRQ_STATUS, 32'hF, OKAY, "clear interrupts");
    u_host.bready_pct = 70;
    u_host.rready_pct = 70;
  endtask

  // Reset in mid-traffic, then requests waiting in the first cycle after reset
  task automatic test_reset_under_traffic();
    int ids[3];
    int resp;
    logic [31:0] data;
    int released;
    for (int i = 0; i < 40; i++) begin
      void'(write_nb(
          A_IRQ_ENABLE, 32'($urandom_range(0, 15)), 4'hF, $urandom_range(0, 2), $urandom_range(0, 2)
      ));
      void'(read_nb(A_IRQ_ENABLE, $urandom_range(0, 2)));
    end
    void'(write_nb(A_COMMIT, 32'h1, 4'hF, 0, 0));
    repeat ($urandom_range(5, 30)) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    released = cycle + 1;
    ids[0] = read_nb(A_ID, 0);
    ids[1] = write_nb(A_IRQ_ENABLE, 32'h5, 4'hF, 0, 0);
    ids[2] = read_nb(A_IRQ_ENABLE, 0);
    wait_read(ids[0], data, resp);
    check(data == 32'h4C435731 && resp == OKAY, "read after reset");
    check(ar_cycle[ids[0]] > released, "read taken in the first cycle after reset");
    wait_write(ids[1], resp);
    check(exec_cycle[ids[1]] > released, "write taken in the first cycle after reset");
    wait_read(ids[2], data, resp);
    check(data == 32'h0 || data == 32'h5, "IRQ_ENABLE after reset");
    expect_read(A_IRQ_ENABLE, 32'h5, OKAY, "write after reset");
    expect_read(A_DESC_SIZE, 32'h0001_0001, OKAY, "reset value after traffic");
    expect_write(A_IRQ_ENABLE, 32'h0, OKAY, "restore");

    // Reset in the middle of a flush
    settle();
    void'(write_nb(A_CTRL, 32'h1, 4'hF, 0, 0));
    wait (flush);
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(!flush, "flush outlived the reset");
    expect_read(A_STATUS, 32'h0, OKAY, "status after a reset in a flush");
    expect_read(A_IRQ_STATUS, 32'h0, OKAY, "no FLUSH_DONE from a flush cut by reset");
  endtask

  // Random traffic with events, admissions, jobs and flushes
  task automatic test_random(int count);
    logic [11:0] addrs[] = '{
        A_ID,
        A_CTRL,
        A_STATUS,
        A_IRQ_STATUS,
        A_IRQ_ENABLE,
        A_ERR_STATUS,
        A_ERR_JOB,
        A_DONE_JOB,
        A_DESC_CFG,
        A_DESC_SIZE,
        A_DESC_LLR,
        A_L_QPSK,
        A_L_QAM16,
        A_L_QAM64,
        12'h05C,
        A_L_QAM256,
        12'h064,
        12'h068,
        12'h06C,
        A_L_QAM1024,
        12'h084,
        12'h08C,
        12'h098,
        12'h09C,
        A_COMMIT,
        A_COMMIT,
        A_COMMIT,
        12'h04C,
        12'h07C,
        12'h200
    };
    logic [7:0] cfg_low[] = '{
        8'h00,
        8'h04,
        8'h08,
        8'h0C,
        8'h45,
        8'h06,
        8'h14,
        8'h03,
        8'h2C,
        8'h26,
        8'h34
    };
    events_on  = 1'b1;
    traffic_on = 1'b1;
    for (int i = 0; i < count; i++) begin
      logic [11:0] addr = addrs[$urandom_range(0, addrs.size()-1)];
      logic [31:0] data = $urandom();
      bit wild = $urandom_range(0, 7) == 0;
      if (addr == A_COMMIT) data = 32'h1;
      if (addr == A_CTRL) data = ($urandom_range(0, 9) == 0) ? 32'h1 : 32'h0;
      if (decode(addr) == R_L && !wild) data = (data & 32'h0101_0101) | 32'h1;
      if (addr == A_DESC_CFG && !wild) begin
        data[7:0] = cfg_low[$urandom_range(0, cfg_low.size()-1)];
        // 1024-QAM on the layers with MODX set, not codes 5 to 7
        for (int layer = 0; layer < 4; layer++) begin
          if (data[24+layer]) data[16+2*layer+:2] = 2'b00;
        end
      end
      if (addr == A_DESC_SIZE && !wild) data = data & 32'h000E_000E;
      if ($urandom_range(0, 1) == 0) begin
        void'(write_nb(addr, data, 4'($urandom_range(0, 15)), $urandom_range(0, 3),
                       $urandom_range(0, 3)));
      end else begin
        void'(read_nb(addr, $urandom_range(0, 3)));
      end
      if (i % 20 == 0) begin
        u_host.bready_pct = $urandom_range(20, 100);
        u_host.rready_pct = $urandom_range(20, 100);
        wait (u_host.aw_queue.size() < 4 && u_host.ar_queue.size() < 4);
      end
    end
    settle();
    events_on  = 1'b0;
    traffic_on = 1'b0;
    @(negedge clk);
    err_set = '0;
    adm = '0;
    credit_return = 1'b0;
    llr_stall = 1'b0;
    grp_written = 1'b0;
    grp_written_last = 1'b0;
  endtask

  // Admissions at full rate through a flush and with the credits run out
  task automatic test_slot_line();
    settle();
    retire_all();
    expect_write(A_COMMIT, 32'h1, OKAY, "job for the slot line");
    repeat (3) @(negedge clk);
    adm_pct = 100;
    return_pct = 40;
    retire_permille = 0;
    traffic_on = 1'b1;
    repeat (400) @(negedge clk);
    return_pct = 0;
    repeat (300) @(negedge clk);
    flush_keep = 2;
    void'(write_nb(A_CTRL, 32'h1, 4'hF, 0, 0));
    repeat (20) @(negedge clk);
    expect_write(A_COMMIT, 32'h1, OKAY, "job after the flush");
    repeat (300) @(negedge clk);
    check(credit_ok == '0, "credits not used up after the flush");
    return_pct = 100;
    repeat (400) @(negedge clk);
    traffic_on = 1'b0;
    @(negedge clk);
    adm = '0;
    credit_return = 1'b0;
    llr_stall = 1'b0;
    repeat (150) @(negedge clk);
    retire_all();
    adm_pct = 67;
    return_pct = 25;
    retire_permille = 20;
    flush_keep = 1;
  endtask

  // Stalled beat cycles under full-rate admissions: single ones, runs, and none, for jobs of one,
  // two and three beats (rank-1 QPSK, rank-4 256-QAM, rank-4 1024-QAM), then all three at once
  task automatic test_output_lag();
    logic [31:0] cfg[3] = '{32'h0000_0000, 32'h00FF_000C, 32'h0F00_000C};
    settle();
    retire_all();
    adm_pct = 100;
    return_pct = 40;
    retire_permille = 0;
    for (int job = 0; job <= 3; job++) begin
      if (job < 3) begin
        expect_write(A_DESC_CFG, cfg[job], OKAY, "descriptor for the lag count");
        expect_write(A_COMMIT, 32'h1, OKAY, "job for the lag count");
      end else begin
        foreach (cfg[i]) begin
          expect_write(A_DESC_CFG, cfg[i], OKAY, "descriptor for the lag count");
          expect_write(A_COMMIT, 32'h1, OKAY, "job for the lag count");
        end
      end
      repeat (3) @(negedge clk);
      traffic_on = 1'b1;
      foreach (lag_stall_pct[i]) begin
        stall_pct = lag_stall_pct[i];
        repeat (300) @(negedge clk);
      end
      // Runs of stalls from a settled count, starting in every phase of the slot
      for (int run = 0; run < 15; run++) begin
        stall_pct = 100;
        repeat (30 + run % 3) @(negedge clk);
        stall_pct = 0;
        repeat (30) @(negedge clk);
      end
      traffic_on = 1'b0;
      @(negedge clk);
      adm = '0;
      credit_return = 1'b0;
      llr_stall = 1'b0;
      repeat (150) @(negedge clk);
      retire_all();
    end
    expect_write(A_DESC_CFG, 32'h0, OKAY, "restore");
    adm_pct = 67;
    return_pct = 25;
    retire_permille = 20;
  endtask

  // Cases the runs have to reach
  int cover_lag_hold;
  int cover_lag_limit;
  int cover_adm_after_lag;
  int lag_age;

  always @(posedge clk) begin
    if (rst_n && tap[6].valid) cover_taps++;
    if (rst_n && flush && !flush_was) cover_flush++;
    if (rst_n && desc_take) cover_take++;
    if (rst_n && !credit_ok[BEATS-1] && m_credits != 0) cover_lag_hold++;
    if (rst_n && m_lag == LAG_LIMIT) cover_lag_limit++;
    lag_age = (m_lag != 0) ? 0 : lag_age + 1;
    if (rst_n && adm.valid && lag_age < 6) cover_adm_after_lag++;
  end

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    checks = 0;
    u_host.bready_pct = 70;
    u_host.rready_pct = 70;
    events_on = 1'b0;
    traffic_on = 1'b0;
    adm_pct = 67;
    return_pct = 25;
    retire_permille = 20;
    flush_keep = 1;
    stall_pct = 0;
    check_header();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_reset_values();
    test_header_addresses();
    test_unmapped();
    test_wstrb();
    test_channel_order();
    test_read_write_same_cycle();
    test_w1c_meets_set();
    test_rx_half();
    test_apr();
    test_ant8();
    test_commit_checks();
    test_pending();
    test_commit_meets_job_done();
    test_flush();
    test_flush_read();
    test_flush_meets_job_end();
    test_reset_under_traffic();
    test_slot_line();
    test_output_lag();
    stall_pct = 10;
    test_random(3000);
    reset_for(2);
    test_random(3000);
    settle();

    check(cover_taps > 200, $sformatf("only %0d REs reached the last tap", cover_taps));
    check(cover_flush > 3, $sformatf("only %0d flushes", cover_flush));
    check(cover_take > 20, $sformatf("only %0d descriptors copied", cover_take));
    check(cover_take_at_flush > 0, "no copy in a flush write's cycle");
    check(cover_lag_hold > 100, $sformatf("lag held admission in only %0d cycles", cover_lag_hold));
    check(cover_lag_limit > 10, $sformatf(
          "lag count at its limit in only %0d cycles", cover_lag_limit));
    check(cover_adm_after_lag > 20, $sformatf(
          "only %0d admissions right after a lag", cover_adm_after_lag));
    for (int b = 0; b < BEATS; b++) begin
      check(cover_adm_beats[b] > 100, $sformatf(
            "only %0d admissions of %0d-beat REs", cover_adm_beats[b], b + 1));
      check(cover_adm_limit[b] > 10, $sformatf(
            "only %0d admissions of %0d-beat REs at a lag of %0d", cover_adm_limit[b], b + 1, 2 - b
            ));
    end
    check(cover_ant8_taken > 5, $sformatf(
          "only %0d eight-antenna descriptors copied", cover_ant8_taken));
    $display("%0d checks, %0d errors, %0d REs at the last tap, %0d flushes, %0d copies", checks,
             errors, cover_taps, cover_flush, cover_take);
    $display("admissions of 1, 2 and 3 beats: %0d, %0d, %0d, at their lag limit: %0d, %0d, %0d",
             cover_adm_beats[0], cover_adm_beats[1], cover_adm_beats[2], cover_adm_limit[0],
             cover_adm_limit[1], cover_adm_limit[2]);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("tb_regs: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #20ms;
    $display("TEST FAILED: time-out");
    $finish;
  end

  // Write halves ahead of each other, and the address of each read in flight
  int cover_aw_count;
  int cover_w_count;
  logic [11:0] cover_read_addr[$];
  logic cover_busy_read;

  always @(posedge clk) begin
    cover_busy_read <= 1'b0;
    if (!rst_n) begin
      cover_aw_count = 0;
      cover_w_count  = 0;
      cover_read_addr.delete();
    end else begin
      if (awvalid && awready) cover_aw_count++;
      if (wvalid && wready) cover_w_count++;
      if (arvalid && arready) cover_read_addr.push_back(araddr);
      if (rvalid && rready && cover_read_addr.size() > 0) begin
        cover_busy_read <= cover_read_addr[0] == A_ERR_STATUS && rdata[E_BUSY];
        void'(cover_read_addr.pop_front());
      end
    end
  end

`ifndef SYNTHESIS
  aw_before_w :
  cover property (@(posedge clk) rst_n && awvalid && awready && !(wvalid && wready) &&
                  cover_aw_count >= cover_w_count);
  w_before_aw :
  cover property (@(posedge clk) rst_n && wvalid && wready && !(awvalid && awready) &&
                  cover_w_count >= cover_aw_count);
  aw_with_w :
  cover property (@(posedge clk) rst_n && awvalid && awready && wvalid && wready);
  write_slverr :
  cover property (@(posedge clk) rst_n && bvalid && bready && bresp == 2'(SLVERR));
  read_slverr :
  cover property (@(posedge clk) rst_n && rvalid && rready && rresp == 2'(SLVERR));
  busy_error_read :
  cover property (@(posedge clk) cover_busy_read);
  irq_raised :
  cover property (@(posedge clk) rst_n && !irq ##1 rst_n && irq);
  contexts_full :
  cover property (@(posedge clk) rst_n && ctx_used == CTX_CNT_W'(CONTEXTS));
`endif

endmodule
