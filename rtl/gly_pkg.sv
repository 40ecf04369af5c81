package gly_pkg;

  // fixed sizes
  localparam int BEATS = 16;
  localparam int BEAT_W = 4;
  localparam int COARSE_W = 2;
  localparam int RE_COARSE_W = 10;
  localparam int VREF_W = 7;
  localparam int RANK_W = 2;
  localparam int TBL_ENTRIES = 32;
  localparam int TBL_IDX_W = 5;
  localparam int PROG_ENTRIES = 8;
  localparam int PROG_IDX_W = 3;
  localparam int VREF_POINTS = 16;
  localparam int VPT_W = 4;

  // command port fields
  localparam int BANK_W = 5;
  localparam int ROW_W = 18;
  localparam int COL_W = 11;
  localparam int MRA_W = 8;
  localparam int MRD_W = 8;

  // timebase and latency
  localparam int CLK_W = 12;
  localparam int LAT_W = 10;
  localparam int LAT_SPAN = 32;
  localparam int RETIRE_LAG = 3;

  // traffic and error counting
  localparam int N_W = 6;
  localparam int PASS_W = 4;
  localparam int ERR_W = 10;
  localparam int THR_W = 10;

  // apb
  localparam int APB_AW = 16;
  localparam int APB_DW = 32;

  // register map, byte addresses
  localparam logic [APB_AW-1:0] REG_ID = 16'h0000;
  localparam logic [APB_AW-1:0] REG_BUILD = 16'h0004;
  localparam logic [APB_AW-1:0] REG_CTRL = 16'h0008;
  localparam logic [APB_AW-1:0] REG_STATUS = 16'h000C;
  localparam logic [APB_AW-1:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [APB_AW-1:0] REG_IRQ_ENABLE = 16'h0014;
    localparam logic [APB_AW-1:0] REG_FAIL_INFO = 16'h001C;
  localparam logic [APB_AW-1:0] REG_TRAFFIC = 16'h0020;
  localparam logic [APB_AW-1:0] REG_LAT_RANGE = 16'h0024;
  localparam logic [APB_AW-1:0] REG_STEP_TIMEOUT = 16'h0028;
  localparam logic [APB_AW-1:0] REG_CLEANUP_TIMEOUT = 16'h002C;
  localparam logic [APB_AW-1:0] REG_WINDOW = 16'h0030;
  localparam logic [APB_AW-1:0] REG_VREF_CFG = 16'h0034;
  localparam logic [APB_AW-1:0] REG_RDPAT = 16'h0038;
  localparam logic [APB_AW-1:0] REG_TRAIN_ROW = 16'h003C;
  localparam logic [APB_AW-1:0] REG_TRAIN_COL = 16'h0040;
  localparam logic [APB_AW-1:0] REG_LVL_CFG = 16'h0044;
  localparam logic [APB_AW-1:0] REG_GATE_CFG = 16'h0048;
  localparam logic [APB_AW-1:0] REG_GATE_PATTERN = 16'h004C;
  localparam logic [APB_AW-1:0] REG_TRK_CFG = 16'h0050;
  localparam logic [APB_AW-1:0] REG_TRK_OSC = 16'h0054;
  localparam logic [APB_AW-1:0] REG_TRK_GAIN = 16'h0058;
  localparam logic [APB_AW-1:0] REG_SETTLE_CFG = 16'h005C;
  localparam logic [APB_AW-1:0] REG_VREF_LIST = 16'h0060;
  localparam logic [APB_AW-1:0] REG_LATENCY = 16'h0070;
  localparam logic [APB_AW-1:0] REG_TRK_STATUS = 16'h0080;
  localparam logic [APB_AW-1:0] REG_TRK_RANGES = 16'h0084;
  localparam logic [APB_AW-1:0] REG_TRK_PRED = 16'h0088;
  localparam logic [APB_AW-1:0] REG_TRK_LOOP = 16'h0094;
  localparam logic [APB_AW-1:0] REG_SETTLE_CHK = 16'h0098;
  localparam logic [APB_AW-1:0] REG_STEP_STATUS = 16'h00A0;
  localparam logic [APB_AW-1:0] REG_GROUP_FAIL = 16'h00B0;
  localparam logic [APB_AW-1:0] REG_PROG_BASE = 16'h0100;
  localparam logic [APB_AW-1:0] REG_TABLE_BASE = 16'h0200;
  localparam logic [APB_AW-1:0] REG_LANE_BASE = 16'h0400;
  localparam logic [APB_AW-1:0] REG_MRR_BASE = 16'h0800;
  localparam logic [APB_AW-1:0] REG_RESULT_BASE = 16'h2000;
  localparam logic [APB_AW-1:0] REG_EYEMAP_BASE = 16'h4000;
  localparam logic [APB_AW-1:0] REG_CODE_BASE = 16'h8000;

  localparam logic [31:0] ID_VALUE = 32'h474C_5901;

  // code window offsets inside one rank's 4 KiB page
  localparam logic [11:0] CODE_OFS_RD = 12'h000;
  localparam logic [11:0] CODE_OFS_WR = 12'h400;
  localparam logic [11:0] CODE_OFS_RE = 12'h800;
  localparam logic [11:0] CODE_OFS_WDQS = 12'h880;
  localparam logic [11:0] CODE_OFS_VREF = 12'h900;

  typedef enum logic [2:0] {
    CMD_ACT = 3'd0,
    CMD_RD = 3'd1,
    CMD_WR = 3'd2,
    CMD_PRE = 3'd3,
    CMD_MRW = 3'd4,
    CMD_MRR = 3'd5,
    CMD_WAIT = 3'd7
  } cmd_type_e;

  typedef enum logic [2:0] {
    CODE_RD = 3'd0,
    CODE_WR = 3'd1,
    CODE_RE = 3'd2,
    CODE_WDQS = 3'd3,
    CODE_VREF = 3'd4
  } code_kind_e;

  typedef enum logic [3:0] {
    STEP_END = 4'd0,
    STEP_TABLE = 4'd1,
    STEP_LATENCY = 4'd2,
    STEP_WLVL = 4'd3,
    STEP_GATE = 4'd4,
    STEP_READ_EYE = 4'd5,
    STEP_WRITE_EYE = 4'd6
  } step_type_e;

  typedef enum logic [2:0] {
    SST_NONE = 3'd0,
    SST_OK = 3'd1,
    SST_ITEM_FAIL = 3'd2,
    SST_STEP_FAIL = 3'd3,
    SST_TIMEOUT = 3'd4,
    SST_ABORTED = 3'd5
  } step_status_e;

  typedef enum logic [2:0] {
    JOB_TABLE = 3'd0,
    JOB_READ = 3'd1,
    JOB_WRITE_READ = 3'd2,
    JOB_LATENCY = 3'd3,
    JOB_STROBE = 3'd4,
    JOB_GATE = 3'd5,
    JOB_VOTE = 3'd6
  } job_kind_e;

  typedef enum logic [2:0] {
    RK_CMP = 3'd0,
    RK_LAT = 3'd1,
    RK_GATE = 3'd2,
    RK_MRR = 3'd3,
    RK_VOTE = 3'd4
  } read_kind_e;

  typedef enum logic [0:0] {
    PAT_RDLFSR = 1'b0,
    PAT_PRBS = 1'b1
  } pattern_e;

  typedef enum logic [2:0] {
    LRES_NONE = 3'd0,
    LRES_CENTRED = 3'd1,
    LRES_FAILED = 3'd2
  } lane_status_e;

  typedef struct packed {
    step_type_e kind;
    logic [TBL_IDX_W-1:0] entry_start;
    logic [TBL_IDX_W:0] entry_count;
    logic [TBL_IDX_W-1:0] mid_start;
    logic [TBL_IDX_W:0] mid_count;
    logic [TBL_IDX_W-1:0] exit_start;
    logic [TBL_IDX_W:0] exit_count;
  } prog_entry_t;

  typedef struct packed {
    cmd_type_e kind;
    logic pre_all;
    logic mrr_slot;
    logic [7:0] wait_clks;
    logic [MRA_W-1:0] mr_addr;
    logic [MRD_W-1:0] mr_data;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [BANK_W-1:0] bank;
  } tbl_entry_t;

  typedef struct packed {
    logic [CLK_W-1:0] due_clk;
    logic [BEAT_W-1:0] due_beat;
    read_kind_e kind;
    logic [RANK_W-1:0] rank;
    pattern_e pattern;
    logic restart;
    logic pass_last;
    logic job_last;
    logic mrr_slot;
    logic [LAT_W-1:0] cand;
  } ledger_entry_t;

  // command of the command unit with its ledger descriptor
  localparam int CMD_WAIT_W = 8;

  typedef struct packed {
    cmd_type_e kind;
    logic [RANK_W-1:0] rank;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [MRA_W-1:0] mr_addr;
    logic [MRD_W-1:0] mr_data;
    logic [CMD_WAIT_W-1:0] wait_clks;
    logic read;
    logic last;
    read_kind_e read_kind;
    pattern_e pattern;
    logic restart;
    logic pass_last;
    logic job_last;
    logic mrr_slot;
    logic [LAT_W-1:0] latency;
  } cmd_command_t;

  // prefetched entry, a WAIT entry is carried as a pause
  typedef struct packed {
    cmd_command_t command;
    logic pause;
    logic wr_prbs;
    logic wr_first;
  } cmd_slot_t;

  // one step of the parallel generators, BEATS bits per call
  function automatic logic [14:0] prbs15_next(input logic [14:0] state);
    logic [14:0] s;
    s = state;
    for (int i = 0; i < BEATS; i++) s = {s[13:0], s[14] ^ s[13]};
    return s;
  endfunction

  function automatic logic [BEATS-1:0] prbs15_burst(input logic [14:0] state);
    logic [14:0] s;
    logic [BEATS-1:0] bits;
    s = state;
    for (int i = 0; i < BEATS; i++) begin
      bits[i] = s[14];
      s = {s[13:0], s[14] ^ s[13]};
    end
    return bits;
  endfunction

  function automatic logic [7:0] lfsr8_next(input logic [7:0] state);
    logic [7:0] s;
    s = state;
    for (int i = 0; i < BEATS; i++) s = {s[6:0], s[7] ^ s[5] ^ s[4] ^ s[3]};
    return s;
  endfunction

  function automatic logic [BEATS-1:0] lfsr8_burst(input logic [7:0] state);
    logic [7:0] s;
    logic [BEATS-1:0] bits;
    s = state;
    for (int i = 0; i < BEATS; i++) begin
      bits[i] = s[7];
      s = {s[6:0], s[7] ^ s[5] ^ s[4] ^ s[3]};
    end
    return bits;
  endfunction

endpackage
