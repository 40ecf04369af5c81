  // command-table ranges
  gly_range_t range_cleanup;
  gly_range_t range_pattern_on;
  gly_range_t range_pattern_off;
  gly_range_t range_level_coarse;
  gly_range_t range_level_fine;
  gly_range_t range_level_off;
  gly_range_t range_osc_start;
  gly_range_t range_osc_read;
  gly_range_t range_none;

  // lane patterns, per lane and per dram dq
  bit [14:0] lane_seed[LANES];
  bit lane_wr_invert[LANES];
  bit [7:0] dq_select;
  bit [7:0] dq_invert;
  bit [7:0] pattern_seed0;
  bit [7:0] pattern_seed1;

  // step parameters
  bit [VREF_W-1:0] vref_points[VREF_POINTS];
  int train_bank;
  int train_row;
  int train_col;
  int osc_run_code;
  longint unsigned run_start_cycle;

  function automatic void fw_defaults();
    range_none = '{0, 0};
    for (int l = 0; l < LANES; l++) begin
      lane_seed[l] = 15'(l + 1);
      lane_wr_invert[l] = 0;
    end
    dq_select = 8'h00;
    dq_invert = 8'h00;
    pattern_seed0 = 8'hA5;
    pattern_seed1 = 8'h3C;
    for (int i = 0; i < VREF_POINTS; i++) vref_points[i] = 7'd64;
    train_bank = 2;
    train_row = 'h100;
    train_col = 0;
    osc_run_code = 8;
    run_start_cycle = 0;
  endfunction

  function automatic bit [15:0] code_address(int rank, code_kind_e kind, int index);
    bit [11:0] offset;
    case (kind)
      CODE_RD:   offset = CODE_OFS_RD;
      CODE_WR:   offset = CODE_OFS_WR;
      CODE_RE:   offset = CODE_OFS_RE;
      CODE_WDQS: offset = CODE_OFS_WDQS;
      default:   offset = CODE_OFS_VREF;
    endcase
    return REG_CODE_BASE + 16'(rank * 'h1000) + 16'(offset) + 16'(4 * index);
  endfunction

  // command table
  task automatic fw_table_entry(int index, cmd_type_e kind, int delay = 0, int mr_addr = 0,
                                int mr_data = 0, bit pre_all = 0, bit mrr_slot = 0, int row = 0,
                                int col = 0, int bank = 0);
    bit [15:0] addr;
    bit [31:0] word;
    addr = REG_TABLE_BASE + 16'(16 * index);
    word = {8'(mr_data), 8'(mr_addr), 8'(delay), 3'b000, mrr_slot, pre_all, 3'(kind)};
    apb_write(addr, word);
    apb_write(addr + 4, 32'(ROW_W'(row)));
    apb_write(addr + 8, {11'b0, 5'(bank), 5'b0, 11'(col)});
  endtask

  task automatic fw_table_patterns();
    int index;
    index = range_pattern_on.start;
    fw_table_entry(index + 0, CMD_MRW, .mr_addr(MR_PAT_SEED0), .mr_data(int'(pattern_seed0)));
    fw_table_entry(index + 1, CMD_MRW, .mr_addr(MR_PAT_SEED1), .mr_data(int'(pattern_seed1)));
    fw_table_entry(index + 2, CMD_MRW, .mr_addr(MR_PAT_INVERT), .mr_data(int'(dq_invert)));
    fw_table_entry(index + 3, CMD_MRW, .mr_addr(MR_PAT_SELECT), .mr_data(int'(dq_select)));
    fw_table_entry(index + 4, CMD_MRW, .mr_addr(MR_PAT_MODE), .mr_data(1));
  endtask

  task automatic fw_table_std();
    bit [31:0] word;
    range_cleanup = '{0, 3};
    range_pattern_on = '{3, 5};
    range_pattern_off = '{8, 1};
    range_level_coarse = '{9, 1};
    range_level_fine = '{10, 1};
    range_level_off = '{11, 1};
    range_osc_start = '{12, 1};
    range_osc_read = '{13, 2};

    fw_table_entry(0, CMD_PRE, .pre_all(1), .bank(31), .col(1 << 10));
    fw_table_entry(1, CMD_MRW, .mr_addr(MR_PAT_MODE), .mr_data(0));
    fw_table_entry(2, CMD_MRW, .mr_addr(MR_LEVELING), .mr_data(0));
    fw_table_patterns();
    fw_table_entry(8, CMD_MRW, .mr_addr(MR_PAT_MODE), .mr_data(0));
    fw_table_entry(9, CMD_MRW, .mr_addr(MR_LEVELING), .mr_data(int'(LEVELING_COARSE)));
    fw_table_entry(10, CMD_MRW, .mr_addr(MR_LEVELING), .mr_data(int'(LEVELING_FINE)));
    fw_table_entry(11, CMD_MRW, .mr_addr(MR_LEVELING), .mr_data(0));
    fw_table_entry(12, CMD_MRW, .mr_addr(MR_OSC_RUN), .mr_data(osc_run_code));
    fw_table_entry(13, CMD_MRR, .mr_addr(MR_OSC_LSB), .mrr_slot(0));
    fw_table_entry(14, CMD_MRR, .mr_addr(MR_OSC_MSB), .mrr_slot(1));

    word = '0;
    word[4:0] = 5'(range_osc_start.start);
    word[10:5] = 6'(range_osc_start.count);
    word[20:16] = 5'(range_osc_read.start);
    word[26:21] = 6'(range_osc_read.count);
    apb_write(REG_TRK_RANGES, word);
  endtask

  // lane registers and the dram's matching pattern settings
  task automatic fw_lane_patterns(int unsigned pattern_seed);
    gly_rng pick;
    bit [31:0] word;
    pick = new(longint'(pattern_seed) * 23 + 9);
    pattern_seed0 = 8'(pick.range(1, 255));
    pattern_seed1 = 8'(pick.range(1, 255));
    dq_select = 8'(pick.next());
    dq_invert = 8'(pick.next());
    for (int l = 0; l < LANES; l++) begin
      lane_seed[l] = 15'(pick.range(1, 32767));
      lane_wr_invert[l] = pick.chance(25);
    end

    for (int l = 0; l < LANES; l++) begin
      word = '0;
      word[14:0] = lane_seed[l];
      word[16] = lane_wr_invert[l];
      word[17] = dq_select[l%GROUP_BITS];
      word[18] = dq_invert[l%GROUP_BITS];
      apb_write(REG_LANE_BASE + 16'(4 * l), word);
    end
    apb_write(REG_RDPAT, {16'h0, pattern_seed1, pattern_seed0});
    fw_table_patterns();
  endtask

  // step program
  task automatic fw_program_entry(int index, step_type_e kind, gly_range_t entry_range,
                                  gly_range_t mid_range, gly_range_t exit_range);
    bit [15:0] addr;
    bit [31:0] word;
    addr = REG_PROG_BASE + 16'(8 * index);
    word = '0;
    word[3:0] = 4'(kind);
    word[12:8] = 5'(entry_range.start);
    word[21:16] = 6'(entry_range.count);
    apb_write(addr, word);

    word = '0;
    word[4:0] = 5'(mid_range.start);
    word[13:8] = 6'(mid_range.count);
    word[20:16] = 5'(exit_range.start);
    word[29:24] = 6'(exit_range.count);
    apb_write(addr + 4, word);
  endtask

  task automatic fw_program(gly_step_list_t steps);
    for (int e = 0; e < PROG_ENTRIES; e++) begin
      if (e >= steps.size()) begin
        fw_program_entry(e, STEP_END, range_none, range_none, range_none);
        continue;
      end
      case (steps[e])
        STEP_TABLE: fw_program_entry(e, STEP_TABLE, range_cleanup, range_none, range_none);
        STEP_LATENCY, STEP_GATE, STEP_READ_EYE:
        fw_program_entry(e, steps[e], range_pattern_on, range_none, range_pattern_off);
        STEP_WLVL:
        fw_program_entry(e, STEP_WLVL, range_level_coarse, range_level_fine, range_level_off);
        default: fw_program_entry(e, steps[e], range_none, range_none, range_none);
      endcase
    end
  endtask

  // step parameters
  task automatic fw_params(int n = 8, int passes = 3, bit pat_rd = 0, int lat_lo = -1,
                           int lat_hi = -1, int win_len = 64, int err_thresh = 0,
                           int vref_nominal = 0, int vref_count = 1);
    bit [31:0] word;
    int lowest;
    lowest = chan.latency[0];
    for (int r = 1; r < RANKS; r++) if (chan.latency[r] < lowest) lowest = chan.latency[r];
    if (lat_lo < 0) lat_lo = (lowest > 12) ? lowest - 12 : 0;
    if (lat_hi < 0) lat_hi = lat_lo + LAT_SPAN - 1;

    apb_write(REG_TRAFFIC, {8'h0, 8'(MR_PAT_READ), 3'b0, pat_rd, 4'(passes), 2'b0, 6'(n)});
    apb_write(REG_LAT_RANGE, {6'b0, 10'(lat_hi), 6'b0, 10'(lat_lo)});
    apb_write(REG_WINDOW, {6'b0, 10'(err_thresh), 6'b0, 10'(win_len)});
    apb_write(REG_VREF_CFG, {23'b0, 5'(vref_count), 4'(vref_nominal)});
    for (int w = 0; w < VREF_POINTS / 4; w++) begin
      word = '0;
      for (int j = 0; j < 4; j++) word[8*j+:VREF_W] = vref_points[4*w+j];
      apb_write(REG_VREF_LIST + 16'(4 * w), word);
    end
    apb_write(REG_TRAIN_ROW, {3'b0, 5'(train_bank), 6'b0, 18'(train_row)});
    apb_write(REG_TRAIN_COL, 32'(11'(train_col)));
  endtask

  task automatic fw_lvl_gate_params(int strobes = 5, int stable = 4, int reads = 4,
                                    int fraction = UNIT / 4, int pattern_length = -1,
                                    int gap = 1);
    bit [31:0] word;
    if (pattern_length < 0) pattern_length = chan.pre_beats + 8;
    word = '0;
    word[5:0] = 6'(chan.fb_delay);
    word[11:8] = 4'(strobes);
    word[15:12] = 4'(stable);
    apb_write(REG_LVL_CFG, word);

    word = '0;
    word[3:0] = 4'(reads);
    word[9:4] = 6'(pattern_length);
    word[15:12] = 4'(chan.pre_beats);
    word[23:16] = 8'(fraction);
    word[27:24] = 4'(gap);
    apb_write(REG_GATE_CFG, word);
    apb_write(REG_GATE_PATTERN, chan.gate_pattern(pattern_length));
  endtask

  task automatic fw_timeouts(int step_clocks, int cleanup_clocks);
    apb_write(REG_STEP_TIMEOUT, 32'(step_clocks));
    apb_write(REG_CLEANUP_TIMEOUT, 32'(16'(cleanup_clocks)));
  endtask

  task automatic fw_set_latency(int rank, int beats);
    apb_write(REG_LATENCY + 16'(4 * rank), 32'(10'(beats)));
  endtask

  // run control
  task automatic fw_start(bit [3:0] rank_en, bit settle = 0, bit track = 0);
    apb_write(REG_IRQ_STATUS, 32'h1FF);
    apb_write(REG_CTRL, {20'h0, rank_en, 3'b0, settle, track, 3'b001});
    run_start_cycle = cycle;
  endtask

  task automatic fw_wait_idle(int max_clocks, output longint clocks);
    bit [31:0] status;
    forever begin
      apb_read(REG_STATUS, status);
      if (!status[0]) break;
      if (cycle - run_start_cycle > longint'(max_clocks)) begin
        tb_error($sformatf("fw: busy for %0d clocks, status 0x%08h", max_clocks, status));
        break;
      end
      wait_clocks(4);
    end
    clocks = longint'(cycle - run_start_cycle);
  endtask

  task automatic fw_step_status(int rank, int entry, output int status);
    bit [31:0] word;
    apb_read(REG_STEP_STATUS + 16'(4 * rank), word);
    status = int'(word[4*entry+:3]);
  endtask

  task automatic fw_group_fail(int rank, output bit [31:0] groups);
    apb_read(REG_GROUP_FAIL + 16'(4 * rank), groups);
  endtask

  // results and codes
  task automatic fw_read_result(int rank, int kind, int lane, output int left, output int right,
                                output int centre, output int status);
    bit [31:0] word;
    apb_read(REG_RESULT_BASE + 16'('h800 * rank + 'h400 * kind + 4 * lane), word);
    left   = int'(word[8:0]);
    right  = int'(word[17:9]);
    centre = int'(word[26:18]);
    status = int'(word[29:27]);
  endtask

  task automatic fw_read_code(int rank, code_kind_e kind, int index, output int code);
    bit [31:0] word;
    apb_read(code_address(rank, kind, index), word);
    code = int'(word);
  endtask

  task automatic fw_write_code(int rank, code_kind_e kind, int index, int code);
    apb_write(code_address(rank, kind, index), 32'(code));
  endtask

  task automatic fw_apply(int max_clocks = 200000);
    bit [31:0] word;
    longint unsigned start;
    apb_write(REG_IRQ_STATUS, 32'h100);
    apb_read(REG_CTRL, word);
    apb_write(REG_CTRL, (word & ~32'h7) | 32'h4);
    start = cycle;
    forever begin
      apb_read(REG_IRQ_STATUS, word);
      if (word[8]) break;
      if (cycle - start > longint'(max_clocks)) begin
        tb_error("fw: apply not done");
        break;
      end
      wait_clocks(4);
    end
    apb_write(REG_IRQ_STATUS, 32'h100);
  endtask

  // presets from the channel, applied by a later fw_apply
  task automatic fw_preset_write_dqs(int rank);
    for (int g = 0; g < GROUPS; g++) fw_write_code(rank, CODE_WDQS, g, chan.leveled_wdqs(rank, g));
  endtask

  task automatic fw_preset_gate(int rank, int fraction = UNIT / 4);
    for (int g = 0; g < GROUPS; g++) begin
      fw_write_code(rank, CODE_RE, g, chan.gate_code(rank, g, fraction));
    end
  endtask

  task automatic fw_preset_read(int rank);
    for (int l = 0; l < LANES; l++)
      fw_write_code(rank, CODE_RD, l, $rtoi($floor(chan.true_rd_centre(rank, l, cycle) + 0.5)));
  endtask

  task automatic fw_preset_write(int rank);
    for (int l = 0; l < LANES; l++)
      fw_write_code(rank, CODE_WR, l, $rtoi($floor(chan.true_wr_centre(rank, l, cycle) + 0.5)));
  endtask

  task automatic fw_preset_vref(int rank, int code);
    for (int g = 0; g < GROUPS; g++) fw_write_code(rank, CODE_VREF, g, code);
  endtask
