module gly_chk_order
  import gly_pkg::*;
#(
    parameter int RANKS = 2,
    parameter int GROUPS = 20,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 6,
    localparam int LANES = GROUPS * GROUP_BITS
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                psel,
    input logic                                                penable,
    input logic                                                pwrite,
    input logic      [ APB_AW-1:0]                             paddr,
    input logic      [ APB_DW-1:0]                             pwdata,
    input logic      [        3:0]                             pstrb,
    input logic      [ APB_DW-1:0]                             prdata,
    input logic                                                pready,
    input logic                                                pslverr,
    input logic                                                cmd_valid,
    input logic                                                cmd_ready,
    input cmd_type_e                                           cmd_type,
    input logic      [ RANK_W-1:0]                             cmd_rank,
    input logic      [ BANK_W-1:0]                             cmd_bank,
    input logic      [  ROW_W-1:0]                             cmd_row,
    input logic      [  COL_W-1:0]                             cmd_col,
    input logic      [  MRA_W-1:0]                             cmd_mr_addr,
    input logic      [  MRD_W-1:0]                             cmd_mr_data,
    input logic                                                phyupd_req,
    input logic      [        1:0]                             phyupd_type,
    input logic                                                phyupd_ack,
    input logic      [  RANKS-1:0][ LANES-1:0][   COARSE_W-1:0] rd_coarse,
    input logic      [  RANKS-1:0][ LANES-1:0][     FINE_W-1:0] rd_fine,
    input logic      [  RANKS-1:0][ LANES-1:0][   COARSE_W-1:0] wr_coarse,
    input logic      [  RANKS-1:0][ LANES-1:0][     FINE_W-1:0] wr_fine,
    input logic      [  RANKS-1:0][GROUPS-1:0][RE_COARSE_W-1:0] re_coarse,
    input logic      [  RANKS-1:0][GROUPS-1:0][     FINE_W-1:0] re_fine,
    input logic      [  RANKS-1:0][GROUPS-1:0][   COARSE_W-1:0] wdqs_coarse,
    input logic      [  RANKS-1:0][GROUPS-1:0][     FINE_W-1:0] wdqs_fine,
    input logic      [  RANKS-1:0][GROUPS-1:0][     VREF_W-1:0] vref
);

  localparam int UNIT = 1 << FINE_W;
  localparam int CENTRE = 2 * UNIT;
  localparam int CODE_TOP = 4 * UNIT - 1;
  localparam int RE_TOP = (1 << (RE_COARSE_W + FINE_W)) - 1;
  localparam int PHASES = 8;
  localparam int PHASE_STEP = UNIT / PHASES;
  localparam int STRIDE = UNIT / 4;
  localparam int SCAN_POSITIONS = 16;
  localparam int TABLE_WAIT = 7;
  localparam int PRE_ALL_BIT = 10;
  localparam int BANK_ALL = 31;
  localparam int SLOTS = LANES > GROUPS ? LANES : GROUPS;
  localparam int MESSAGE_LIMIT = 40;

  // register reset values
  localparam logic [31:0] TRAFFIC_RESET = 32'h001F_0308;
  localparam logic [31:0] GATE_CFG_RESET = 32'h0100_0000;
  localparam logic [31:0] LVL_CFG_RESET = 32'h0000_4000;
  localparam logic [31:0] STEP_TIMEOUT_RESET = 32'h000F_FFFF;

  typedef enum logic [1:0] {
    WIN_TRAINING = 2'd0,
    WIN_TRACKING = 2'd1,
    WIN_FIRMWARE = 2'd2
  } window_type_e;

  typedef enum int {
    PH_ENTRY,
    PH_BODY,
    PH_MID,
    PH_FINE,
    PH_EXIT,
    PH_OSC,
    PH_DONE
  } phase_e;

  int failures = 0;
  int gate_checks = 0;
  int osc_checks = 0;
  int sweep_reads = 0;
  int sweep_writes = 0;
  int window_checks = 0;
  int positions_checked = 0;
  int points_checked = 0;
  int steps_followed = 0;
  int cleanups_checked = 0;
  int status_reads_checked = 0;
  int code_changes_checked = 0;
  int runs_released = 0;

  longint now = 0;

  function automatic void fail(string message);
    failures++;
    if (failures <= MESSAGE_LIMIT) $display("%t ERROR: chk_order: %s (clock %0d)", $time, message, now);
  endfunction

  // configuration as written through APB
  logic [31:0] traffic;
  logic [31:0] lat_range;
  logic [31:0] step_timeout;
  logic [31:0] vref_cfg;
  logic [31:0] vref_list[4];
  logic [31:0] train_row;
  logic [31:0] train_col;
  logic [31:0] lvl_cfg;
  logic [31:0] gate_cfg;
  logic [31:0] trk_osc;
  logic [31:0] trk_ranges;
  logic [31:0] table_word[TBL_ENTRIES][3];
  logic [31:0] prog_word[PROG_ENTRIES][2];

  logic apb_done;
  logic apb_write_done;
  logic apb_read_done;
  logic [APB_AW-1:0] word_addr;
  logic [31:0] strobe_mask;

  assign apb_done = rst_n && psel && penable && pready && !pslverr;
  assign apb_write_done = apb_done && pwrite;
  assign apb_read_done = apb_done && !pwrite;
  assign word_addr = {paddr[APB_AW-1:2], 2'b00};
  assign strobe_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  function automatic logic [31:0] merged(logic [31:0] old_word);
    return (old_word & ~strobe_mask) | (pwdata & strobe_mask);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      traffic <= TRAFFIC_RESET;
      lat_range <= '0;
      step_timeout <= STEP_TIMEOUT_RESET;
      vref_cfg <= '0;
      train_row <= '0;
      train_col <= '0;
      lvl_cfg <= LVL_CFG_RESET;
      gate_cfg <= GATE_CFG_RESET;
      trk_osc <= '0;
      trk_ranges <= '0;
      for (int i = 0; i < 4; i++) vref_list[i] <= '0;
      for (int i = 0; i < TBL_ENTRIES; i++) for (int w = 0; w < 3; w++) table_word[i][w] <= '0;
      for (int i = 0; i < PROG_ENTRIES; i++) for (int w = 0; w < 2; w++) prog_word[i][w] <= '0;
    end else if (apb_write_done) begin
      case (word_addr)
        REG_TRAFFIC: traffic <= merged(traffic);
        REG_LAT_RANGE: lat_range <= merged(lat_range);
        REG_STEP_TIMEOUT: step_timeout <= merged(step_timeout);
        REG_VREF_CFG: vref_cfg <= merged(vref_cfg);
        REG_TRAIN_ROW: train_row <= merged(train_row);
        REG_TRAIN_COL: train_col <= merged(train_col);
        REG_LVL_CFG: lvl_cfg <= merged(lvl_cfg);
        REG_GATE_CFG: gate_cfg <= merged(gate_cfg);
        REG_TRK_OSC: trk_osc <= merged(trk_osc);
        REG_TRK_RANGES: trk_ranges <= merged(trk_ranges);
        default: ;
      endcase
      if (word_addr >= REG_VREF_LIST && word_addr < REG_VREF_LIST + 16)
        vref_list[word_addr[3:2]] <= merged(vref_list[word_addr[3:2]]);
      if (word_addr >= REG_TABLE_BASE && word_addr < REG_TABLE_BASE + 16'h0200 && word_addr[3:2] != 2'd3)
        table_word[word_addr[8:4]][word_addr[3:2]] <= merged(
            table_word[word_addr[8:4]][word_addr[3:2]]
        );
      if (word_addr >= REG_PROG_BASE && word_addr < REG_PROG_BASE + 16'h0040)
        prog_word[word_addr[5:3]][word_addr[2]] <= merged(prog_word[word_addr[5:3]][word_addr[2]]);
    end
  end

  // field views
  logic pat_rd;
  logic [MRA_W-1:0] pat_mra;
  int n_reads;
  int passes;
  int strobes;
  int gate_reads;
  logic [3:0] gate_gap;
  logic [15:0] osc_wait;
  int vref_count;
  int nominal_point;
  int train_bank;

  assign pat_rd = traffic[12];
  assign pat_mra = traffic[23:16];
  assign n_reads = int'(traffic[5:0]);
  assign passes = int'(traffic[11:8]);
  assign strobes = int'(lvl_cfg[11:8]);
  assign gate_reads = int'(gate_cfg[3:0]);
  assign gate_gap = gate_cfg[27:24];
  assign osc_wait = trk_osc[31:16];
  assign vref_count = int'(vref_cfg[8:4]);
  assign nominal_point = int'(vref_cfg[3:0]);
  assign train_bank = int'(train_row[28:24]);

  function automatic int point_vref(int point);
    return int'(vref_list[point/4][8*(point%4)+:VREF_W]);
  endfunction

  // walk index to point
  function automatic int walk_point(int walk);
    if (walk <= nominal_point) return nominal_point - walk;
    return walk;
  endfunction

  // port codes
  function automatic int read_code(int rank, int lane);
    return int'({rd_coarse[rank][lane], rd_fine[rank][lane]});
  endfunction

  function automatic int write_code(int rank, int lane);
    return int'({wr_coarse[rank][lane], wr_fine[rank][lane]});
  endfunction

  function automatic int enable_code(int rank, int group);
    return int'({re_coarse[rank][group], re_fine[rank][group]});
  endfunction

  function automatic int dqs_code(int rank, int group);
    return int'({wdqs_coarse[rank][group], wdqs_fine[rank][group]});
  endfunction

  // command port
  logic cmd_valid_q;
  logic cmd_accepted_q;
  logic accepted;
  logic new_command;
  logic pattern_read;

  assign accepted = rst_n && cmd_valid && cmd_ready;
  assign new_command = rst_n && cmd_valid && (!cmd_valid_q || cmd_accepted_q);
  assign pattern_read = pat_rd ? (cmd_type == CMD_RD)
                               : (cmd_type == CMD_MRR && cmd_mr_addr == pat_mra);

  always_ff @(posedge clk) begin
    cmd_valid_q <= rst_n && cmd_valid;
    cmd_accepted_q <= accepted;
  end

  always @(posedge clk) now <= now + 1;

  // table entries
  function automatic logic is_wait(int entry);
    return table_word[entry%TBL_ENTRIES][0][2:0] == 3'(TABLE_WAIT);
  endfunction

  function automatic logic entry_matches(int entry);
    logic [31:0] word;
    logic [31:0] row_word;
    logic [31:0] col_word;
    if (entry < 0) return 1'b0;
    word = table_word[entry%TBL_ENTRIES][0];
    row_word = table_word[entry%TBL_ENTRIES][1];
    col_word = table_word[entry%TBL_ENTRIES][2];
    if (cmd_type != cmd_type_e'(word[2:0])) return 1'b0;
    case (cmd_type)
      CMD_MRW: return cmd_mr_addr == word[23:16] && cmd_mr_data == word[31:24];
      CMD_MRR: return cmd_mr_addr == word[23:16];
      CMD_ACT: return int'(cmd_bank) == int'(col_word[20:16]) && cmd_row == row_word[ROW_W-1:0];
      CMD_RD, CMD_WR: return int'(cmd_bank) == int'(col_word[20:16]) && cmd_col == col_word[COL_W-1:0];
      CMD_PRE:
      if (word[3]) return int'(cmd_bank) == BANK_ALL && cmd_col[PRE_ALL_BIT];
      else return int'(cmd_bank) == int'(col_word[20:16]);
      default: return 1'b1;
    endcase
  endfunction

  // first command entry of a range at or after offset, -1 for none
  function automatic int range_command(int start, int count, int offset);
    for (int i = offset; i < count; i++) if (!is_wait(start + i)) return i;
    return -1;
  endfunction

  function automatic int last_command(int start, int count);
    int found;
    found = -1;
    for (int i = 0; i < count; i++) if (!is_wait(start + i)) found = (start + i) % TBL_ENTRIES;
    return found;
  endfunction

  // program entries
  function automatic int prog_type(int entry);
    return int'(prog_word[entry][0][3:0]);
  endfunction

  function automatic int prog_range_start(int entry, int which);
    case (which)
      0: return int'(prog_word[entry][0][12:8]);
      1: return int'(prog_word[entry][1][4:0]);
      default: return int'(prog_word[entry][1][20:16]);
    endcase
  endfunction

  function automatic int prog_range_count(int entry, int which);
    case (which)
      0: return int'(prog_word[entry][0][21:16]);
      1: return int'(prog_word[entry][1][13:8]);
      default: return int'(prog_word[entry][1][29:24]);
    endcase
  endfunction

  function automatic int prog_length();
    for (int e = 0; e < PROG_ENTRIES; e++) if (prog_type(e) == int'(STEP_END)) return e;
    return PROG_ENTRIES;
  endfunction

  function automatic logic sweeps(int kind);
    return kind == int'(STEP_LATENCY) || kind == int'(STEP_WLVL) || kind == int'(STEP_GATE) ||
        kind == int'(STEP_READ_EYE) || kind == int'(STEP_WRITE_EYE);
  endfunction

  // run state, followed from START and the command port only
  logic run = 1'b0;
  logic lost = 1'b0;
  int rank_list[$];
  int rank_pos;
  int entry;
  int length;
  int kind;
  int run_rank;
  phase_e phase;
  int range_start;
  int range_count;
  int range_offset;
  longint step_floor;
  longint last_accept;
  logic row_open;
  int open_bank;
  logic [3:0] run_rank_en;

  // abort and cleanup
  logic aborting = 1'b0;
  longint abort_end;
  logic held;
  logic held_checked;
  logic cleanup;
  logic cleanup_pre_done;
  int cleanup_start;
  int cleanup_count;
  int cleanup_offset;
  logic cleanup_expected = 1'b0;
  int exit_resume;

  // position state of a sweep
  int slot_count;
  int position_sig[SLOTS];
  int position_vref[GROUPS];
  logic have_position;
  int units;
  int per_position;
  int positions;
  logic counted;
  int frame;
  int frame_count;
  int burst;

  // latency and eye sweeps
  int sweep_code;
  logic nominal_done;
  int walk;
  int point_positions;
  logic walk_lost;
  int lane_state[LANES];
  int lane_anchor[LANES];
  int lane_scans[LANES];

  // leveling and gate
  int coarse_positions;
  int beat_positions;
  int beat_base;
  int fine_positions;
  int fine_start[GROUPS];
  int fine_moves[GROUPS];
  logic fine_stopped[GROUPS];

  localparam int LANE_FIRST = 0;
  localparam int LANE_SCAN = 1;
  localparam int LANE_DOWN = 2;
  localparam int LANE_UP = 3;
  localparam int LANE_HOLD = 4;
  localparam int LANE_OPEN = 5;

  function automatic string step_label();
    return $sformatf("rank %0d entry %0d (step %0d)", run_rank, entry, kind);
  endfunction

  function automatic void load_range(int which);
    range_start = prog_range_start(entry, which);
    range_count = prog_range_count(entry, which);
    range_offset = 0;
  endfunction

  function automatic void body_reset();
    have_position = 1'b0;
    units = 0;
    positions = 0;
    frame = 0;
    frame_count = 0;
    burst = 0;
    sweep_code = -1;
    nominal_done = 1'b0;
    walk = 0;
    walk_lost = 1'b0;
    point_positions = 0;
    coarse_positions = 0;
    beat_positions = 0;
    beat_base = 0;
    fine_positions = 0;
    for (int g = 0; g < GROUPS; g++) begin
      fine_start[g] = 0;
      fine_moves[g] = 0;
      fine_stopped[g] = 1'b0;
    end
    counted = 1'b1;
    case (step_type_e'(kind))
      STEP_LATENCY: per_position = 2 * (int'(lat_range[25:16]) - int'(lat_range[9:0]) + 1);
      STEP_WLVL: per_position = strobes;
      STEP_GATE: per_position = gate_reads;
      STEP_READ_EYE, STEP_WRITE_EYE: per_position = passes * n_reads;
      default: per_position = 0;
    endcase
    if (per_position <= 0 || (kind == int'(STEP_LATENCY) && per_position > 2 * LAT_SPAN))
      counted = 1'b0;
  endfunction

  function automatic void enter_step(int new_rank_pos, int new_entry);
    rank_pos = new_rank_pos;
    entry = new_entry;
    run_rank = rank_list[rank_pos];
    kind = prog_type(entry);
    phase = PH_ENTRY;
    load_range(0);
    body_reset();
    steps_followed++;
  endfunction

  // The step floor is a lower bound of the step's first cycle, so a timeout can
  // end the step no earlier than the floor plus STEP_TIMEOUT.
  function automatic void release_run(string reason);
    if (run && !lost) runs_released++;
    lost = 1'b1;
  endfunction

  // commands that belong to a step's body
  function automatic logic body_command();
    case (step_type_e'(kind))
      STEP_LATENCY, STEP_GATE, STEP_READ_EYE:
      if (pat_rd)
        return (cmd_type == CMD_ACT || cmd_type == CMD_RD || cmd_type == CMD_PRE) &&
            int'(cmd_bank) == train_bank;
      else return pattern_read;
      STEP_WRITE_EYE:
      return (cmd_type == CMD_ACT || cmd_type == CMD_WR || cmd_type == CMD_RD ||
              cmd_type == CMD_PRE) && int'(cmd_bank) == train_bank;
      STEP_WLVL: return cmd_type == CMD_WR && int'(cmd_bank) == train_bank;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic traffic_unit();
    case (step_type_e'(kind))
      STEP_WRITE_EYE: return cmd_type == CMD_WR;
      STEP_WLVL: return cmd_type == CMD_WR;
      default: return pattern_read;
    endcase
  endfunction

  // swept codes of the running rank
  function automatic int current_code(int slot);
    case (step_type_e'(kind))
      STEP_LATENCY, STEP_READ_EYE: return read_code(run_rank, slot);
      STEP_WRITE_EYE: return write_code(run_rank, slot);
      STEP_GATE: return enable_code(run_rank, slot);
      default: return dqs_code(run_rank, slot);
    endcase
  endfunction

  function automatic int swept_slots();
    return (kind == int'(STEP_GATE) || kind == int'(STEP_WLVL)) ? GROUPS : LANES;
  endfunction

  function automatic logic position_changed();
    if (!have_position) return 1'b1;
    for (int s = 0; s < slot_count; s++) if (current_code(s) != position_sig[s]) return 1'b1;
    if (kind == int'(STEP_READ_EYE))
      for (int g = 0; g < GROUPS; g++) if (int'(vref[run_rank][g]) != position_vref[g]) return 1'b1;
    return 1'b0;
  endfunction

  // one code on every slot, -1 when they differ
  function automatic int uniform_code();
    int first;
    first = current_code(0);
    for (int s = 1; s < slot_count; s++) if (current_code(s) != first) return -1;
    return first;
  endfunction

  // one Vref on every group of the rank, -1 when they differ
  function automatic int uniform_vref();
    int first;
    first = int'(vref[run_rank][0]);
    for (int g = 1; g < GROUPS; g++) if (int'(vref[run_rank][g]) != first) return -1;
    return first;
  endfunction

  // per-lane walk at a Vref point other than the nominal one
  function automatic void lane_point_start();
    for (int l = 0; l < LANES; l++) begin
      lane_state[l] = LANE_FIRST;
      lane_anchor[l] = position_sig[l];
      lane_scans[l] = 1;
    end
    point_positions = 1;
  endfunction

  function automatic logic on_scan_grid(int code);
    return code % STRIDE == STRIDE / 2;
  endfunction

  // Returns 1 when the lane has finished, that is it holds its code.
  function automatic logic lane_step(int lane, int previous, int code);
    int anchor;
    anchor = lane_anchor[lane];
    case (lane_state[lane])
      LANE_FIRST: begin
        if (code == previous) lane_state[lane] = LANE_HOLD;
        else if (code == previous - 1) lane_state[lane] = LANE_DOWN;
        else if (code == previous + 1 && previous == 0) lane_state[lane] = LANE_UP;
        else if (code == previous + STRIDE && on_scan_grid(previous) && previous == STRIDE / 2) begin
          lane_state[lane] = LANE_SCAN;
          lane_scans[lane] = 2;
        end else begin
          fail($sformatf("%s Vref point %0d lane %0d moved from %0d to %0d at its second position",
                         step_label(), walk_point(walk), lane, previous, code));
          lane_state[lane] = LANE_OPEN;
        end
      end
      LANE_SCAN: begin
        if (code == previous + STRIDE && lane_scans[lane] < SCAN_POSITIONS) begin
          lane_scans[lane]++;
        end else if (code == previous - 1) begin
          lane_state[lane] = LANE_DOWN;
          lane_anchor[lane] = previous;
        end else if (code == previous) begin
          lane_state[lane] = LANE_HOLD;
          lane_anchor[lane] = previous;
        end else begin
          fail($sformatf("%s Vref point %0d lane %0d scan moved from %0d to %0d after %0d scan codes",
                         step_label(), walk_point(walk), lane, previous, code, lane_scans[lane]));
          lane_state[lane] = LANE_OPEN;
        end
      end
      LANE_DOWN: begin
        if (code == previous - 1 && previous > 0) ;
        else if (code == anchor + 1) lane_state[lane] = LANE_UP;
        else if (code == anchor && anchor == CODE_TOP) lane_state[lane] = LANE_HOLD;
        else begin
          fail($sformatf("%s Vref point %0d lane %0d walked down to %0d, then to %0d (start %0d)",
                         step_label(), walk_point(walk), lane, previous, code, anchor));
          lane_state[lane] = LANE_OPEN;
        end
      end
      LANE_UP: begin
        if (code == previous + 1 && previous < CODE_TOP) ;
        else if (code == anchor) lane_state[lane] = LANE_HOLD;
        else begin
          fail($sformatf("%s Vref point %0d lane %0d walked up to %0d, then to %0d (start %0d)",
                         step_label(), walk_point(walk), lane, previous, code, anchor));
          lane_state[lane] = LANE_OPEN;
        end
      end
      LANE_HOLD: begin
        if (code != previous) begin
          fail($sformatf("%s Vref point %0d lane %0d moved from %0d to %0d after it had finished",
                         step_label(), walk_point(walk), lane, previous, code));
          lane_state[lane] = LANE_OPEN;
        end
      end
      default: ;
    endcase
    return lane_state[lane] == LANE_HOLD;
  endfunction

  // next Vref point in walk order, points with the Vref of the last one show no change
  function automatic void next_point(int value);
    int next_walk;
    int old_value;
    old_value = point_vref(walk_point(walk));
    next_walk = walk + 1;
    while (next_walk < vref_count && point_vref(walk_point(next_walk)) == old_value &&
           value != old_value)
      next_walk++;
    if (next_walk >= vref_count || point_vref(walk_point(next_walk)) != value) begin
      fail($sformatf("%s moved from Vref point %0d (code %0d) to Vref %0d, walk expects point %0d (code %0d)",
                     step_label(), walk_point(walk), old_value, value,
                     next_walk < vref_count ? walk_point(next_walk) : -1,
                     next_walk < vref_count ? point_vref(walk_point(next_walk)) : -1));
      counted = 1'b0;
      walk_lost = 1'b1;
      return;
    end
    walk = next_walk;
    points_checked++;
  endfunction

  // a new position of the running sweep
  function automatic void new_position();
    int code;
    int value;
    int previous[SLOTS];
    logic all_held;
    logic moved;
    logic merged;
    int step_code;

    // A fine search that starts on the half-UI code of every group shows no code
    // change after the half-UI beat position, so the two merge into one.
    merged = kind == int'(STEP_GATE) && beat_positions == 2 && fine_positions == 0 &&
        units == 2 * per_position;
    if (have_position && counted && units != per_position && !merged)
      fail($sformatf("%s position %0d ran %0d traffic commands, expected %0d", step_label(),
                     positions, units, per_position));
    for (int s = 0; s < slot_count; s++) previous[s] = position_sig[s];
    for (int s = 0; s < slot_count; s++) position_sig[s] = current_code(s);
    for (int g = 0; g < GROUPS; g++) position_vref[g] = int'(vref[run_rank][g]);
    code = uniform_code();
    units = 0;
    positions++;
    positions_checked++;

    case (step_type_e'(kind))
      STEP_LATENCY: begin
        step_code = CENTRE + (positions - 1) * PHASE_STEP;
        if (positions > PHASES || code != step_code)
          fail($sformatf("%s phase %0d met %s, expected %0d on every lane", step_label(),
                         positions - 1, code < 0 ? "unequal read codes" : $sformatf("read code %0d", code),
                         step_code));
      end

      STEP_WRITE_EYE: begin
        if (positions > CODE_TOP + 1 || code != positions - 1)
          fail($sformatf("%s sweep position %0d met %s", step_label(), positions - 1,
                         code < 0 ? "unequal write codes" : $sformatf("write code %0d", code)));
        sweep_code = code;
      end

      STEP_READ_EYE: begin
        value = uniform_vref();
        if (!nominal_done) begin
          if (code == positions - 1 && value == point_vref(nominal_point)) begin
            sweep_code = code;
            if (code == CODE_TOP) nominal_done = 1'b1;
            return;
          end
          fail($sformatf("%s nominal sweep position %0d met %s and %s", step_label(), positions - 1,
                         code < 0 ? "unequal read codes" : $sformatf("read code %0d", code),
                         value < 0 ? "unequal Vref codes" : $sformatf("Vref %0d", value)));
          counted = 1'b0;
          nominal_done = 1'b1;
          return;
        end
        if (walk_lost) return;
        if (value < 0) begin
          fail($sformatf("%s traffic met unequal Vref codes across groups", step_label()));
          walk_lost = 1'b1;
          return;
        end
        if (walk == 0 || value != position_vref_point_value()) begin
          next_point(value);
          lane_point_start();
          return;
        end
        point_positions++;
        all_held = 1'b1;
        for (int l = 0; l < LANES; l++)
          if (!lane_step(l, previous[l], position_sig[l])) all_held = 1'b0;
        if (all_held)
          fail($sformatf("%s Vref point %0d ran position %0d after every lane had finished",
                         step_label(), walk_point(walk), point_positions - 1));
      end

      STEP_WLVL: begin
        if (phase == PH_BODY) begin
          coarse_positions++;
          if (coarse_positions > 4 || code != (coarse_positions - 1) * UNIT)
            fail($sformatf("%s coarse position %0d met %s, expected %0d on every group",
                           step_label(), coarse_positions - 1,
                           code < 0 ? "unequal write DQS codes" : $sformatf("write DQS %0d", code),
                           (coarse_positions - 1) * UNIT));
        end else begin
          fine_position(previous, CODE_TOP);
        end
      end

      STEP_GATE: begin
        if (fine_positions == 0 && beat_positions == 0) begin
          beat_positions = 1;
          beat_base = code;
          if (code < 0 || code % UNIT != 0)
            fail($sformatf("%s first beat position met %s, expected one whole-UI code on every group",
                           step_label(), code < 0 ? "unequal receive-enable codes" : $sformatf(
                           "receive enable %0d", code)));
        end else if (fine_positions == 0 && beat_positions == 1) begin
          beat_positions = 2;
          if (code != beat_base + UNIT / 2)
            fail($sformatf("%s second beat position met %s, expected the half-UI code %0d on every group",
                           step_label(), code < 0 ? "unequal receive-enable codes" : $sformatf(
                           "receive enable %0d", code), beat_base + UNIT / 2));
        end else if (merged) begin
          for (int g = 0; g < GROUPS; g++) begin
            fine_start[g] = beat_base + UNIT / 2;
            fine_moves[g] = 0;
            fine_stopped[g] = 1'b0;
          end
          fine_positions = 1;
          fine_position(previous, RE_TOP);
        end else begin
          fine_position(previous, RE_TOP);
        end
      end

      default: ;
    endcase
  endfunction

  function automatic int position_vref_point_value();
    return point_vref(walk_point(walk));
  endfunction

  // fine search: every group that passed moves up one code per position
  function automatic void fine_position(int previous[SLOTS], int top);
    fine_positions++;
    if (fine_positions == 1) begin
      for (int g = 0; g < GROUPS; g++) begin
        fine_start[g] = position_sig[g];
        fine_moves[g] = 0;
        fine_stopped[g] = 1'b0;
      end
      return;
    end
    for (int g = 0; g < GROUPS; g++) begin
      if (position_sig[g] == previous[g] + 1 && !fine_stopped[g]) begin
        fine_moves[g]++;
      end else if (position_sig[g] == previous[g]) begin
        fine_stopped[g] = 1'b1;
      end else begin
        fail($sformatf("%s fine position %0d moved group %0d from %0d to %0d%s", step_label(),
                       fine_positions - 1, g, previous[g], position_sig[g],
                       fine_stopped[g] ? " after it had stopped" : ""));
        fine_stopped[g] = 1'b1;
      end
    end
  endfunction

  function automatic void fine_end(int top);
    int last;
    int longest;
    if (fine_positions == 0) return;
    longest = 0;
    for (int g = 0; g < GROUPS; g++) if (fine_moves[g] > longest) longest = fine_moves[g];
    if (fine_positions != longest + 1)
      fail($sformatf("%s fine search ran %0d positions, the longest window moved %0d codes",
                     step_label(), fine_positions, longest));
    for (int g = 0; g < GROUPS; g++) begin
      if (fine_moves[g] == 0) continue;
      last = fine_start[g] + fine_moves[g];
      if (fine_start[g] != 0 && fine_start[g] % (UNIT / 2) != 0)
        fail($sformatf("%s group %0d fine window starts at %0d, off the half-UI grid of its centre",
                       step_label(), g, fine_start[g]));
      if (fine_moves[g] > 2 * UNIT ||
          (fine_moves[g] != 2 * UNIT && fine_start[g] != 0 && last != top))
        fail($sformatf("%s group %0d fine window ran from %0d to %0d, expected %0d codes", step_label(),
                       g, fine_start[g], last, 2 * UNIT + 1));
    end
  endfunction

  // The body ends at a command that is not traffic of the step.
  function automatic void body_end();
    if (have_position && counted && units != per_position)
      fail($sformatf("%s last position %0d ran %0d traffic commands, expected %0d", step_label(),
                     positions - 1, units, per_position));
    if (frame != 0)
      fail($sformatf("%s pass left open at the end of its position", step_label()));
    case (step_type_e'(kind))
      STEP_LATENCY:
      if (have_position && positions != PHASES)
        fail($sformatf("%s ended after %0d phases", step_label(), positions));
      STEP_WRITE_EYE:
      if (have_position && sweep_code != CODE_TOP)
        fail($sformatf("%s write sweep ended at code %0d", step_label(), sweep_code));
      STEP_READ_EYE: begin
        if (have_position && !nominal_done)
          fail($sformatf("%s nominal sweep ended at code %0d", step_label(), sweep_code));
        else if (have_position && !walk_lost && walk < vref_count - 1 &&
                 point_vref(walk_point(walk + 1)) != point_vref(walk_point(walk)))
          fail($sformatf("%s ended at Vref point %0d of walk index %0d, %0d points programmed",
                         step_label(), walk_point(walk), walk, vref_count));
      end
      STEP_WLVL:
      if (phase == PH_FINE) fine_end(CODE_TOP);
      else if (have_position && coarse_positions != 4)
        fail($sformatf("%s coarse search ended after %0d positions", step_label(), coarse_positions));
      STEP_GATE: fine_end(RE_TOP);
      default: ;
    endcase
  endfunction

  // pass framing: ACT, N WR, N RD, PRE for writes, ACT, N RD, PRE for reads
  function automatic void frame_command();
    logic writes;
    int column;
    writes = kind == int'(STEP_WRITE_EYE);
    if (!writes && !(pat_rd && kind == int'(STEP_READ_EYE))) return;
    column = int'(train_col[COL_W-1:0]) + 16 * burst;
    case (frame)
      0: begin
        if (cmd_type != CMD_ACT || cmd_row != train_row[ROW_W-1:0])
          fail($sformatf("%s pass opened with command %0d, expected ACT of the training row",
                         step_label(), cmd_type));
        frame = writes ? 1 : 2;
        frame_count = 0;
        burst = 0;
      end
      1: begin
        if (cmd_type != CMD_WR || int'(cmd_col) != column % (1 << COL_W))
          fail($sformatf("%s write %0d of a pass is command %0d at column %0d, expected WR at %0d",
                         step_label(), frame_count, cmd_type, cmd_col, column % (1 << COL_W)));
        frame_count++;
        burst++;
        if (frame_count == n_reads) begin
          frame = 2;
          frame_count = 0;
          burst = 0;
        end
      end
      2: begin
        if (cmd_type != CMD_RD || int'(cmd_col) != column % (1 << COL_W))
          fail($sformatf("%s read %0d of a pass is command %0d at column %0d, expected RD at %0d",
                         step_label(), frame_count, cmd_type, cmd_col, column % (1 << COL_W)));
        frame_count++;
        burst++;
        if (frame_count == n_reads) frame = 3;
      end
      default: begin
        if (cmd_type != CMD_PRE)
          fail($sformatf("%s pass closed with command %0d, expected PRE", step_label(), cmd_type));
        frame = 0;
      end
    endcase
  endfunction

  function automatic logic inside_pass();
    if (frame == 0) return 1'b0;
    return !(frame == (kind == int'(STEP_WRITE_EYE) ? 1 : 2) && frame_count == 0);
  endfunction

  function automatic void body_take();
    int mid_first;
    if (traffic_unit()) begin
      if (position_changed()) begin
        if (inside_pass()) fail($sformatf("%s codes moved inside a pass", step_label()));
        // without a mid range the fine search follows the fourth coarse position
        mid_first = range_command(prog_range_start(entry, 1), prog_range_count(entry, 1), 0);
        if (kind == int'(STEP_WLVL) && phase == PH_BODY && coarse_positions == 4 && mid_first < 0)
        begin
          body_end();
          phase = PH_FINE;
          have_position = 1'b0;
        end
        new_position();
        have_position = 1'b1;
      end
      units++;
      if (kind == int'(STEP_WRITE_EYE)) sweep_writes++;
      else sweep_reads++;
    end
    frame_command();
  endfunction

  // range of the table, in order
  function automatic logic range_take(output logic complete);
    int next;
    next = range_command(range_start, range_count, range_offset);
    complete = next < 0;
    if (complete) return 1'b0;
    if (!entry_matches(range_start + next)) return 1'b0;
    range_offset = next + 1;
    complete = range_command(range_start, range_count, range_offset) < 0;
    return 1'b1;
  endfunction

  function automatic logic range_open();
    return range_command(range_start, range_count, range_offset) >= 0;
  endfunction

  // the oscillator measurement that ends a write-eye step
  int osc_part;
  function automatic logic osc_take();
    logic complete;
    if (osc_part == 0) begin
      range_start = int'(trk_ranges[4:0]);
      range_count = int'(trk_ranges[10:5]);
      range_offset = 0;
      osc_part = 1;
    end
    if (range_take(complete)) begin
      if (complete && osc_part == 1) begin
        range_start = int'(trk_ranges[20:16]);
        range_count = int'(trk_ranges[26:21]);
        range_offset = 0;
        osc_part = 2;
      end
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // successor of the current step, 0 when the program has ended
  function automatic logic next_step(output int new_rank_pos, output int new_entry);
    new_rank_pos = rank_pos;
    new_entry = entry + 1;
    if (new_entry < length) return 1'b1;
    new_rank_pos = rank_pos + 1;
    new_entry = 0;
    return new_rank_pos < rank_list.size() && length > 0;
  endfunction

  function automatic logic known_type(int entry_index);
    return prog_type(entry_index) >= int'(STEP_TABLE) && prog_type(entry_index) <= int'(STEP_WRITE_EYE);
  endfunction

  // The step that this command opens: the next entry of the rank, past
  // entries of an unknown type, which issue nothing, or after a STEP_FAIL the
  // first steps of a later rank.
  function automatic logic successor(output int new_rank_pos, output int new_entry);
    int first_entry;
    for (int position = rank_pos; position < rank_list.size(); position++) begin
      first_entry = (position == rank_pos) ? entry + 1 : 0;
      for (int e = first_entry; e < length; e++) begin
        if (step_opens(position, e)) begin
          new_rank_pos = position;
          new_entry = e;
          return 1'b1;
        end
        if (known_type(e)) break;
      end
    end
    new_rank_pos = rank_pos;
    new_entry = entry;
    return 1'b0;
  endfunction

  // a step surely runs, so windows of other types must not rise
  function automatic logic surely_running();
    int new_rank_pos;
    int new_entry;
    if (!in_program()) return 1'b0;
    if (next_step(new_rank_pos, new_entry)) return 1'b1;
    return (phase == PH_ENTRY || phase == PH_MID || phase == PH_EXIT) && range_open();
  endfunction

  // can this command open the step at (rank position, entry)
  function automatic logic step_opens(int at_rank_pos, int at_entry);
    int saved_kind;
    int first;
    int start;
    int count;
    logic opens;
    if (int'(cmd_rank) != rank_list[at_rank_pos]) return 1'b0;
    saved_kind = kind;
    kind = prog_type(at_entry);
    opens = 1'b0;
    for (int which = 0; which < 3 && !opens; which++) begin
      start = prog_range_start(at_entry, which);
      count = prog_range_count(at_entry, which);
      first = range_command(start, count, 0);
      if (first >= 0) begin
        opens = entry_matches(start + first);
        break;
      end
      if (which == 0 && kind != int'(STEP_TABLE)) begin
        opens = body_command();
        break;
      end
    end
    kind = saved_kind;
    return opens;
  endfunction

  // The command is taken by the current step, or opens a later one. Steps
  // that issue nothing (STEP_FAIL, an unknown type, empty ranges) are skipped.
  function automatic void follow();
    logic complete;
    int new_rank_pos;
    int new_entry;
    int probe_rank_pos;
    int probe_entry;
    logic found;

    if (int'(cmd_rank) != run_rank && phase != PH_DONE) begin
      // a command of another rank can only open a later step
      if ((phase == PH_ENTRY || phase == PH_MID || phase == PH_EXIT) && range_open())
        fail($sformatf("%s command %0d to rank %0d inside a table range", step_label(), cmd_type,
                       cmd_rank));
      if (phase == PH_BODY || phase == PH_FINE) body_end();
      phase = PH_DONE;
    end

    for (int guard = 0; guard < 8; guard++) begin
      case (phase)
        PH_ENTRY, PH_MID, PH_EXIT: begin
          if (range_open()) begin
            if (range_take(complete)) return;
            fail($sformatf("%s command %0d (MR %0d) out of order, table entry %0d expected",
                           step_label(), cmd_type, cmd_mr_addr,
                           (range_start + range_command(range_start, range_count, range_offset)) %
                           TBL_ENTRIES));
            release_run("order");
            return;
          end
          case (phase)
            PH_ENTRY: begin
              if (kind == int'(STEP_TABLE)) begin
                phase = PH_MID;
                load_range(1);
              end else if (sweeps(kind)) begin
                phase = PH_BODY;
                slot_count = swept_slots();
              end else begin
                phase = PH_EXIT;
                load_range(2);
              end
            end
            PH_MID: begin
              if (kind == int'(STEP_WLVL)) begin
                phase = PH_FINE;
                have_position = 1'b0;
                units = 0;
              end else begin
                phase = PH_EXIT;
                load_range(2);
              end
            end
            default: begin
              phase = kind == int'(STEP_WRITE_EYE) ? PH_OSC : PH_DONE;
              osc_part = 0;
            end
          endcase
        end

        PH_BODY, PH_FINE: begin
          if (body_command()) begin
            body_take();
            return;
          end
          body_end();
          if (kind == int'(STEP_WLVL) && phase == PH_BODY) begin
            phase = PH_MID;
            load_range(1);
            if (!range_open() || !entry_matches(range_start + range_command(
                    range_start, range_count, 0
                ))) begin
              // every group failed, so neither the mid range nor the fine search runs
              phase = PH_EXIT;
              load_range(2);
            end
          end else begin
            phase = PH_EXIT;
            load_range(2);
          end
        end

        PH_OSC: begin
          if (osc_take()) return;
          phase = PH_DONE;
        end

        default: begin
          found = 1'b0;
          if (!successor(new_rank_pos, new_entry)) begin
            // settle, tracking or a command the program does not explain
            run = 1'b0;
            return;
          end
          step_floor = last_accept;
          enter_step(new_rank_pos, new_entry);
        end
      endcase
    end
    fail($sformatf("%s command %0d not placed in the program", step_label(), cmd_type));
    release_run("order");
  endfunction

  // The step has presented its last command, so an abort before the next step's
  // first command may end either step.
  function automatic logic step_issued_all();
    if (phase == PH_DONE) return 1'b1;
    if (!(phase inside {PH_ENTRY, PH_MID, PH_EXIT}) || range_open()) return 1'b0;
    if (phase == PH_EXIT) return kind != int'(STEP_WRITE_EYE);
    if (kind != int'(STEP_TABLE)) return 1'b0;
    if (phase == PH_ENTRY && range_command(prog_range_start(entry, 1), prog_range_count(entry, 1), 0) >= 0)
      return 1'b0;
    return range_command(prog_range_start(entry, 2), prog_range_count(entry, 2), 0) < 0;
  endfunction

  // cleanup after an abort: the row close, then the exit range, then nothing
  function automatic void cleanup_take();
    int next;
    int new_rank_pos;
    int new_entry;
    if (cmd_type == CMD_PRE && row_open && !cleanup_pre_done && cleanup_offset == 0 &&
        (int'(cmd_bank) == open_bank || (int'(cmd_bank) == BANK_ALL && cmd_col[PRE_ALL_BIT]))) begin
      cleanup_pre_done = 1'b1;
      return;
    end
    // A measurement that has begun runs to its end. It begins between the
    // exit range's last acceptance and its own first command, so a stop in
    // between may find it begun.
    if (cleanup_offset == 0 && kind == int'(STEP_WRITE_EYE) && (phase == PH_OSC ||
        (phase == PH_EXIT && !range_open()))) begin
      int saved_start;
      int saved_count;
      int saved_offset;
      saved_start = range_start;
      saved_count = range_count;
      saved_offset = range_offset;
      if (phase == PH_EXIT) osc_part = 0;
      if (osc_take()) begin
        phase = PH_OSC;
        return;
      end
      if (osc_part == 1 && phase == PH_EXIT) begin
        osc_part = 0;
        range_start = saved_start;
        range_count = saved_count;
        range_offset = saved_offset;
      end
    end
    if (int'(cmd_rank) != run_rank)
      fail($sformatf("cleanup of %s sent a command to rank %0d", step_label(), cmd_rank));
    if (cleanup_offset == 0) begin
      // the range of the aborted step, which can be the one after the last command seen
      cleanup_start = prog_range_start(entry, 2);
      cleanup_count = prog_range_count(entry, 2);
      next = range_command(cleanup_start, cleanup_count, 0);
      if ((next < 0 || !entry_matches(cleanup_start + next)) && step_issued_all() &&
          next_step(new_rank_pos, new_entry)) begin
        cleanup_start = prog_range_start(new_entry, 2);
        cleanup_count = prog_range_count(new_entry, 2);
      end
      // an ABORT inside the exit range can also let the range run on
      next = range_command(cleanup_start, cleanup_count, 0);
      if ((next < 0 || !entry_matches(cleanup_start + next)) && exit_resume > 0)
        cleanup_offset = exit_resume;
    end
    next = range_command(cleanup_start, cleanup_count, cleanup_offset);
    if (next < 0 || !entry_matches(cleanup_start + next)) begin
      fail($sformatf("cleanup of %s sent command %0d (MR %0d bank %0d), expected %s", step_label(),
                     cmd_type, cmd_mr_addr, cmd_bank, next < 0 ? "nothing more" : $sformatf(
                     "table entry %0d", (cleanup_start + next) % TBL_ENTRIES)));
      cleanup_offset = cleanup_count + 1;
      return;
    end
    cleanup_offset = next + 1;
  endfunction

  function automatic void cleanup_finish();
    if (!aborting || lost) return;
    cleanups_checked++;
    if (cleanup_expected && cleanup_offset <= cleanup_count &&
        range_command(cleanup_start, cleanup_count, cleanup_offset) >= 0)
      fail($sformatf("cleanup of %s did not run the whole exit range", step_label()));
  endfunction

  // window permissions from firmware writes and observed status
  logic train_allowed;
  logic track_allowed;
  logic apply_allowed;
  logic apply_done_armed;
  logic request_q;
  logic window_q;
  logic [31:0] ctrl_word;
  int status_seen[4];
  logic status_read[4];

  function automatic logic in_program();
    return run && !lost && !aborting;
  endfunction

  function automatic int program_order(int rank, int at_entry);
    for (int i = 0; i < rank_list.size(); i++) if (rank_list[i] == rank) return i * PROG_ENTRIES + at_entry;
    return -1;
  endfunction

  longint start_at;

  function automatic void start_run();
    cleanup_finish();
    start_at = now;
    run_rank_en = pwdata[11:8] & 4'((1 << RANKS) - 1);
    rank_list.delete();
    for (int r = 0; r < RANKS; r++) if (run_rank_en[r]) rank_list.push_back(r);
    length = prog_length();
    run = rank_list.size() > 0 && length > 0;
    lost = 1'b0;
    aborting = 1'b0;
    cleanup = 1'b0;
    row_open = 1'b0;
    step_floor = now;
    last_accept = now;
    for (int r = 0; r < 4; r++) status_read[r] = 1'b0;
    if (run) begin
      enter_step(0, 0);
      // the first command opens the first step, whatever it skips
      phase = PH_DONE;
      rank_pos = 0;
      entry = -1;
      run_rank = rank_list[0];
      kind = int'(STEP_END);
    end
  endfunction

  // STEP_STATUS as read: steps of a rank run in order, a stopped program runs no later step
  function automatic void check_step_status(int rank, logic [31:0] word);
    int status;
    logic gap;
    logic stopped;
    gap = 1'b0;
    stopped = 1'b0;
    for (int e = 0; e < PROG_ENTRIES; e++) begin
      status = int'(word[4*e+:3]);
      if (status != 0 && (gap || stopped || e >= length))
        fail($sformatf("STEP_STATUS of rank %0d reads 0x%08h, entry %0d has status %0d after %s", rank,
                       word, e, status, e >= length ? "the program's END" : (stopped ?
                       "a step that stopped the rank" : "an entry that did not run")));
      if (status == 0) gap = 1'b1;
      if (status >= int'(SST_STEP_FAIL)) stopped = 1'b1;
    end
    for (int r = 0; r < rank; r++) begin
      if (!status_read[r] || !run_rank_en[r]) continue;
      for (int e = 0; e < PROG_ENTRIES; e++) begin
        status = int'(status_seen[r][4*e+:3]);
        if (status >= int'(SST_TIMEOUT) && word != 0)
          fail($sformatf("STEP_STATUS of rank %0d reads 0x%08h after rank %0d stopped the program with status %0d",
                         rank, word, r, status));
      end
    end
    status_seen[rank] = int'(word);
    status_read[rank] = 1'b1;
    status_reads_checked++;
  endfunction

  // STATUS as read: the running step never lies behind the command stream
  function automatic void check_status(logic [31:0] word);
    int reported;
    int followed;
    int step;
    int entry_named;
    int entry_before;
    status_reads_checked++;
    // BUSY rises within a few clocks of the START write
    if (now < start_at + 16) return;
    if (!word[0]) train_allowed = 1'b0;
    if (!word[0] && !word[1]) track_allowed = 1'b0;
    if (!word[0]) begin
      if (in_program() && phase != PH_DONE && (phase == PH_BODY || phase == PH_FINE)) body_end();
      if (in_program()) run = 1'b0;
      return;
    end
    if (!in_program() || entry < 0) return;
    // At a step boundary STEP can still give the type of the entry before
    // PROG_IDX, and the END entry shows between one rank's program and the next.
    step = int'(word[19:16]);
    entry_named = int'(word[10:8]);
    entry_before = (entry_named == 0) ? length - 1 : entry_named - 1;
    if (step == int'(STEP_END) || entry_named == length) return;
    reported = program_order(int'(word[13:12]), int'(word[10:8]));
    followed = program_order(run_rank, entry);
    if (reported < 0 || entry_named > length)
      fail($sformatf("STATUS 0x%08h names rank %0d entry %0d outside the program", word,
                     word[13:12], word[10:8]));
    else if (reported < followed)
      fail($sformatf("STATUS 0x%08h names rank %0d entry %0d, the command port has reached %s", word,
                     word[13:12], word[10:8], step_label()));
    else if (step != prog_type(entry_named) && step != prog_type(entry_before))
      fail($sformatf("STATUS 0x%08h reports step %0d at entry %0d, whose type is %0d", word, step,
                     entry_named, prog_type(entry_named)));
  endfunction

  // codes change only in windows
  logic [RANKS*LANES*(COARSE_W+FINE_W)-1:0] read_q;
  logic [RANKS*LANES*(COARSE_W+FINE_W)-1:0] write_q;
  logic [RANKS*GROUPS*(RE_COARSE_W+FINE_W)-1:0] enable_q;
  logic [RANKS*GROUPS*(COARSE_W+FINE_W)-1:0] dqs_q;
  logic [RANKS*GROUPS*VREF_W-1:0] vref_q;
  logic applying_q;
  logic reset_q;
  logic codes_moved;

  assign codes_moved = {rd_coarse, rd_fine} != read_q || {wr_coarse, wr_fine} != write_q ||
      {re_coarse, re_fine} != enable_q || {wdqs_coarse, wdqs_fine} != dqs_q || vref != vref_q;

  always_ff @(posedge clk) begin
    read_q <= {rd_coarse, rd_fine};
    write_q <= {wr_coarse, wr_fine};
    enable_q <= {re_coarse, re_fine};
    dqs_q <= {wdqs_coarse, wdqs_fine};
    vref_q <= vref;
    applying_q <= phyupd_req && phyupd_ack;
    reset_q <= rst_n;
  end

  // gate read spacing and oscillator wait
  logic gate_seen;
  logic [RANK_W-1:0] gate_rank;
  longint gate_accepted_at;
  int osc_start_last;
  logic osc_start_seen;
  logic [RANK_W-1:0] osc_rank;
  longint osc_started_at;

  assign osc_start_last = last_command(int'(trk_ranges[4:0]), int'(trk_ranges[10:5]));

  // the monitor
  always @(posedge clk) begin
    logic gate_step;
    logic osc_read_now;
    logic [31:0] word;
    int osc_read_first;

    if (!rst_n) begin
      cleanup_finish();
      run = 1'b0;
      lost = 1'b0;
      aborting = 1'b0;
      cleanup = 1'b0;
      train_allowed = 1'b0;
      track_allowed = 1'b0;
      apply_allowed = 1'b0;
      apply_done_armed = 1'b0;
      gate_seen = 1'b0;
      osc_start_seen = 1'b0;
      request_q = 1'b0;
      window_q = 1'b0;
      ctrl_word = 32'h0000_0F00;
    end else begin
      // codes
      if (reset_q && codes_moved) begin
        code_changes_checked++;
        if (!applying_q) fail("a code output changed without phyupd_req and phyupd_ack in the cycle before");
      end

      // window requests
      if (phyupd_req && !request_q) begin
        window_checks++;
        case (phyupd_type)
          WIN_TRAINING:
          if (!train_allowed) fail("training window requested with no program or restart running");
          WIN_TRACKING:
          if (!track_allowed || surely_running())
            fail($sformatf("tracking window requested %s", surely_running() ? $sformatf(
                 "while %s runs", step_label()) : "with tracking off"));
          // a request pending at START may come back while the program runs
          WIN_FIRMWARE:
          if (!apply_allowed) fail("firmware window requested without CTRL.APPLY");
          default: fail($sformatf("window of type %0d requested", phyupd_type));
        endcase
        if (aborting && phyupd_type == WIN_TRAINING && now > abort_end)
          fail("training window requested during the cleanup of an aborted step");
      end
      request_q = phyupd_req;

      // timeout bound, after which the order is no longer followed
      if (in_program() && now - step_floor >= longint'(step_timeout == 0 ? 1 : step_timeout))
        release_run("timeout");

      // gate read spacing inside a gate position
      gate_step = in_program() && kind == int'(STEP_GATE) && phase == PH_BODY;
      if (new_command && gate_step && pattern_read && gate_seen && cmd_rank == gate_rank) begin
        gate_checks++;
        if (now < gate_accepted_at + 1 + longint'(gate_gap))
          fail($sformatf("gate read to rank %0d presented %0d clocks after the last was accepted, GATE_CFG.GAP %0d",
                         cmd_rank, now - gate_accepted_at, gate_gap));
      end
      if (!gate_step) gate_seen = 1'b0;
      else if (accepted && pattern_read) begin
        gate_seen = 1'b1;
        gate_rank = cmd_rank;
        gate_accepted_at = now;
      end

      // oscillator wait, from the last command of the start range to the first of the read range
      osc_read_first = range_command(int'(trk_ranges[20:16]), int'(trk_ranges[26:21]), 0);
      osc_read_now = accepted && osc_start_seen && cmd_rank == osc_rank && osc_read_first >= 0 &&
          entry_matches(int'(trk_ranges[20:16]) + osc_read_first);
      if (osc_read_now) begin
        osc_checks++;
        if (now - osc_started_at < longint'(osc_wait))
          fail($sformatf("oscillator read of rank %0d accepted %0d clocks after its start range, TRK_OSC.WAIT %0d",
                         cmd_rank, now - osc_started_at, osc_wait));
      end
      if (accepted) begin
        osc_start_seen = entry_matches(osc_start_last);
        osc_rank = cmd_rank;
        osc_started_at = now;
      end

      // command order
      if (accepted && run && !lost) begin
        if (aborting && now > abort_end && !held) begin
          cleanup = 1'b1;
          cleanup_take();
        end else begin
          if (aborting) held = 1'b0;
          follow();
          last_accept = now;
        end
        // a table step can open its row in any bank
        if (cmd_type == CMD_ACT) begin
          row_open = 1'b1;
          open_bank = int'(cmd_bank);
        end
        if (cmd_type == CMD_PRE) row_open = 1'b0;
      end
      if (aborting && now == abort_end && !held_checked) begin
        held = cmd_valid && !accepted;
        held_checked = 1'b1;
      end

      // firmware
      if (apb_write_done && word_addr == REG_CTRL) begin
        word = merged(ctrl_word);
        if (pwdata[0]) begin
          start_run();
          train_allowed = 1'b1;
          track_allowed = pwdata[3];
          ctrl_word = word & ~32'h7;
        end else begin
          ctrl_word = (ctrl_word & ~32'h8) | (word & 32'h8);
          if (word[3]) begin
            train_allowed = 1'b1;
            track_allowed = 1'b1;
          end
          if (pwdata[2] && !in_program()) begin
            apply_allowed = 1'b1;
            apply_done_armed = 1'b0;
          end
          if (pwdata[1] && in_program()) begin
            aborting = 1'b1;
            abort_end = now + 1;
            held = 1'b0;
            held_checked = 1'b0;
            cleanup_pre_done = 1'b0;
            cleanup_offset = 0;
            cleanup_start = 0;
            cleanup_count = 0;
            exit_resume = (phase == PH_EXIT) ? range_offset : 0;
            cleanup_expected = phase == PH_BODY || phase == PH_FINE || phase == PH_ENTRY ||
                phase == PH_MID || (phase == PH_EXIT && range_open());
          end
        end
      end
      // A CTRL.APPLY request lives until APPLY_DONE, across START and cleanup.
      // Only a bit that firmware saw clear after the APPLY write is taken as its end.
      if (apb_write_done && word_addr == REG_IRQ_STATUS && pstrb[1] && pwdata[8])
        apply_done_armed = 1'b1;
      if (apb_read_done && word_addr == REG_IRQ_STATUS) begin
        if (prdata[8] && apply_done_armed) apply_allowed = 1'b0;
        if (!prdata[8]) apply_done_armed = 1'b1;
      end
      if (apb_read_done && word_addr == REG_STATUS) check_status(prdata);
      if (apb_read_done && word_addr >= REG_STEP_STATUS && word_addr < REG_STEP_STATUS + 16 &&
          int'(word_addr[3:2]) < RANKS)
        check_step_status(int'(word_addr[3:2]), prdata);
    end
  end

  final cleanup_finish();

endmodule
