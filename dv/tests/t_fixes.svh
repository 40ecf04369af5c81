  localparam int FIX_GATE_READS_MAX = 8192;
  localparam int FIX_GATE_CHANNELS = 8;
  localparam int FIX_GATE_FRACTION = 16;
  localparam int FIX_GATE_STABLE = 5;
  localparam int FIX_GATE_LENGTH = 8;
  localparam int RE_TOP = (1 << (RE_COARSE_W + FINE_W)) - 1;

  // gate reads seen at the ports, with every group's DQS window
  bit fix_gate_watch_on = 0;
  int fix_gate_count = 0;
  int fix_gate_filled = 0;
  longint unsigned fix_gate_accepted[FIX_GATE_READS_MAX];
  int fix_gate_rank[FIX_GATE_READS_MAX];
  int fix_gate_code[FIX_GATE_READS_MAX][GROUPS];
  bit [31:0] fix_gate_window[FIX_GATE_READS_MAX][GROUPS];
  int fix_gate_base[RANKS];

  // totals over the groups of a gate test
  int fix_gate_groups = 0;
  int fix_gate_failures = 0;
  int fix_gate_misses = 0;
  int fix_gate_late = 0;

  function automatic longint fix_first_beat(int read);
    return longint'(fix_gate_accepted[read]) * BEATS + longint'(fix_gate_base[fix_gate_rank[read]]);
  endfunction

  function automatic void fix_gate_sample();
    longint beat;
    for (int i = fix_gate_filled; i < fix_gate_count; i++) begin
      for (int b = 0; b < 32; b++) begin
        beat = fix_first_beat(i) + b;
        if (beat / BEATS != longint'(cycle)) continue;
        for (int g = 0; g < GROUPS; g++) fix_gate_window[i][g][b] = rd_dqs[g][beat%BEATS];
      end
    end
    while (fix_gate_filled < fix_gate_count &&
           (fix_first_beat(fix_gate_filled) + 31) / BEATS <= longint'(cycle))
      fix_gate_filled++;
  endfunction

  task automatic fix_gate_watch();
    forever begin
      @(posedge clk);
      if (!rst_n || !fix_gate_watch_on) continue;
      fix_gate_sample();
      if (cmd_valid && cmd_ready && cmd_type == CMD_MRR && int'(cmd_mr_addr) == MR_PAT_READ) begin
        if (fix_gate_count == FIX_GATE_READS_MAX) begin
          tb_error("gate watch: too many gate reads");
          continue;
        end
        fix_gate_accepted[fix_gate_count] = cycle;
        fix_gate_rank[fix_gate_count] = int'(cmd_rank);
        for (int g = 0; g < GROUPS; g++) fix_gate_code[fix_gate_count][g] = port_re(int'(cmd_rank), g);
        fix_gate_window[fix_gate_count] = '{default: '0};
        fix_gate_count++;
      end
    end
  endtask

  // Expected receive-enable code of every group of one rank, from the windows
  // that the gate reads carried. A failed group expects -1, and a group whose
  // reads met other codes than the rule's has no prediction (-2).
  function automatic void fix_gate_predict(int rank, int reads, int fraction, bit [31:0] pattern,
                                           int length, int stable, string what,
                                           output int expected[GROUPS], output int clean_zero,
                                           output int clean_half);
    int index[$];
    int base;
    int first_rise;
    bit [31:0] zero[];
    bit [31:0] half[];
    int offset_zero;
    int offset_half;
    int centre;
    int low;
    int high;
    int fine_reads;
    bit votes[];
    int ones;
    int bit_index;
    int edge_code;

    for (int i = 0; i < fix_gate_count; i++) if (fix_gate_rank[i] == rank) index.push_back(i);
    base = fix_gate_base[rank];
    first_rise = gly_ref_pkg::gate_first_rise(pattern, length);
    clean_zero = 0;
    clean_half = 0;
    for (int g = 0; g < GROUPS; g++) expected[g] = -1;
    if (index.size() < 2 * reads) begin
      tb_error($sformatf("%s rank %0d: %0d gate reads, both beat positions need %0d", what, rank,
                         index.size(), 2 * reads));
      return;
    end

    zero = new[reads];
    half = new[reads];
    for (int g = 0; g < GROUPS; g++) begin

      // beat positions at phase 0 and at the half UI
      for (int k = 0; k < reads; k++) begin
        zero[k] = fix_gate_window[index[k]][g];
        half[k] = fix_gate_window[index[reads+k]][g];
        if (fix_gate_code[index[k]][g] != base * UNIT ||
            fix_gate_code[index[reads+k]][g] != base * UNIT + UNIT / 2) begin
          tb_error($sformatf("%s rank %0d group %0d: beat reads at codes %0d and %0d, expected %0d and %0d",
                             what, rank, g, fix_gate_code[index[k]][g],
                             fix_gate_code[index[reads+k]][g], base * UNIT, base * UNIT + UNIT / 2));
          expected[g] = -2;
          break;
        end
      end
      if (expected[g] == -2) continue;
      offset_zero = gly_ref_pkg::gate_clean_offset(zero, pattern, length);
      offset_half = gly_ref_pkg::gate_clean_offset(half, pattern, length);
      if (offset_zero >= 0) clean_zero++;
      if (offset_half >= 0) clean_half++;
      centre = gly_ref_pkg::gate_centre(offset_zero, offset_half, base, first_rise, FINE_W);
      if (centre < 0) continue;

      // fine search, one code per position until the top of the window
      low = (centre > UNIT) ? centre - UNIT : 0;
      high = (centre + UNIT < RE_TOP) ? centre + UNIT : RE_TOP;
      votes = new[high - low + 1];
      fine_reads = index.size() - 2 * reads;
      if (fine_reads < (high - low + 1) * reads) begin
        tb_error($sformatf("%s rank %0d group %0d: %0d fine reads, the window from %0d to %0d needs %0d",
                           what, rank, g, fine_reads, low, high, (high - low + 1) * reads));
        expected[g] = -2;
        continue;
      end
      for (int position = 0; position <= high - low; position++) begin
        ones = 0;
        for (int k = 0; k < reads; k++) begin
          int read;
          read = index[2*reads+position*reads+k];
          if (fix_gate_code[read][g] != low + position) begin
            tb_error($sformatf("%s rank %0d group %0d: fine position %0d at code %0d, expected %0d (centre %0d)",
                               what, rank, g, position, fix_gate_code[read][g], low + position,
                               centre));
            expected[g] = -2;
            break;
          end
          bit_index = (low + position) / UNIT - base;
          if (bit_index >= 0 && bit_index < 32 && fix_gate_window[read][g][bit_index]) ones++;
        end
        votes[position] = 2 * ones > reads;
        if (expected[g] == -2) break;
      end
      if (expected[g] == -2) continue;
      edge_code = gly_ref_pkg::edge_choice(votes, low, centre, stable);
      if (edge_code < 0) continue;
      expected[g] = (edge_code > fraction) ? edge_code - fraction : 0;
    end
  endfunction

  // Gate step of one rank against the rules applied to its windows, then
  // against the channel. The program is a table step and the gate step.
  task automatic fix_gate_check(string what, int rank, int reads, int fraction, bit [31:0] pattern,
                                int length, int stable, int tolerance);
    int expected[GROUPS];
    int clean_zero;
    int clean_half;
    bit [31:0] failed;
    int status;
    int code;
    int target;

    fix_gate_predict(rank, reads, fraction, pattern, length, stable, what, expected, clean_zero,
                     clean_half);
    level_group_fail(rank, failed);
    ver_expect_status(rank, 0, int'(SST_OK), what);
    ver_step_status(rank, 1, status);
    if (status != int'(failed != 0 ? SST_ITEM_FAIL : SST_OK))
      tb_error($sformatf("%s rank %0d: gate step status %0d with GROUP_FAIL 0x%05h", what, rank,
                         status, failed));
    for (int g = 0; g < GROUPS; g++) begin
      fix_gate_groups++;
      code = port_re(rank, g);
      target = chan.gate_code(rank, g, fraction);

      // reference model from the windows at the ports
      if (expected[g] == -1 && !failed[g])
        tb_error($sformatf("%s rank %0d group %0d: receive enable %0d, windows give no gate", what,
                           rank, g, code));
      if (expected[g] >= 0 && (failed[g] || code != expected[g]))
        tb_error($sformatf("%s rank %0d group %0d: receive enable %0d%s, windows give %0d", what,
                           rank, g, code, failed[g] ? " and GROUP_FAIL" : "", expected[g]));

      // channel truth
      if (failed[g]) begin
        fix_gate_failures++;
        if (code != level_start_re[rank][g])
          tb_error($sformatf("%s rank %0d group %0d: failed group moved from %0d to %0d", what,
                             rank, g, level_start_re[rank][g], code));
        continue;
      end
      if (abs_int(code - target) > tolerance) begin
        fix_gate_misses++;
        if (code > target) fix_gate_late++;
        tb_error($sformatf("%s rank %0d group %0d: receive enable %0d, preamble edge less FRACTION %0d (DQS offset %0d), miss %0d",
                           what, rank, g, code, target, chan.dqs_offset[rank][g], code - target));
      end
    end
    $display("%s rank %0d: %0d groups clean at phase 0, %0d at the half UI, GROUP_FAIL 0x%05h",
             what, rank, clean_zero, clean_half, failed);
  endtask

  // one-clock preamble, DQS edges next to every phase-0 sample
  task automatic t_gate_short_preamble(string name, int reads);
    gly_step_list_t steps;
    longint clocks;
    bit [31:0] pattern;
    int lowest;
    int highest;

    fork
      fix_gate_watch();
    join_none
    ver_backpressure();
    lowest = (97 * UNIT + 99) / 100;
    highest = (99 * UNIT) / 100;
    steps = '{STEP_TABLE, STEP_GATE};

    for (int channel = 0; channel < FIX_GATE_CHANNELS; channel++) begin
      chan.randomize_target(1.5, 3.0, 0.35, 0.6, 0);
      chan.pre_beats = 2;
      chan.pre_pattern = 16'b01;
      chan.dqs_jitter = 2.5;
      for (int r = 0; r < RANKS; r++)
        for (int g = 0; g < GROUPS; g++) chan.dqs_offset[r][g] = chan.rng.range(lowest, highest);
      if (channel == 0) ver_setup(.n(4));
      for (int r = 0; r < RANKS; r++) begin
        ver_set_latency(r, chan.latency[r]);
        fix_gate_base[r] = gly_ref_pkg::gate_base(chan.latency[r], chan.pre_beats);
      end
      level_params(.stable(FIX_GATE_STABLE), .reads(reads), .fraction(FIX_GATE_FRACTION),
                   .pattern_length(FIX_GATE_LENGTH), .gap(1));
      pattern = chan.gate_pattern(FIX_GATE_LENGTH);
      ver_program(steps);
      level_snapshot();
      fix_gate_count = 0;
      fix_gate_filled = 0;
      fix_gate_watch_on = 1;
      ver_run(ALL_RANKS, clocks);
      fix_gate_watch_on = 0;
      for (int r = 0; r < RANKS; r++)
        fix_gate_check($sformatf("%s channel %0d", name, channel), r, reads, FIX_GATE_FRACTION,
                       pattern, FIX_GATE_LENGTH, FIX_GATE_STABLE, 3);
    end
    ver_note = $sformatf("%0d channels, %0d groups, %0d failed, %0d off the preamble (%0d late)",
                         FIX_GATE_CHANNELS, fix_gate_groups, fix_gate_failures, fix_gate_misses,
                         fix_gate_late);
  endtask

  // command port as the tests below see it
  typedef struct {
    longint unsigned cycle;
    int kind;
    int rank;
    int bank;
    int row;
    int col;
    int mr_addr;
    int mr_data;
    bit wdata_zero;
  } fix_cmd_t;

  fix_cmd_t fix_accepted[$];
  fix_cmd_t fix_presented[$];

  function automatic fix_cmd_t fix_cmd_now();
    fix_cmd_t command;
    command.cycle = cycle;
    command.kind = int'(cmd_type);
    command.rank = int'(cmd_rank);
    command.bank = int'(cmd_bank);
    command.row = int'(cmd_row);
    command.col = int'(cmd_col);
    command.mr_addr = int'(cmd_mr_addr);
    command.mr_data = int'(cmd_mr_data);
    command.wdata_zero = cmd_wdata == '0;
    return command;
  endfunction

  task automatic fix_cmd_watch();
    bit valid_q;
    bit accepted_q;
    valid_q = 0;
    accepted_q = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        valid_q = 0;
        accepted_q = 0;
        continue;
      end
      if (cmd_valid && (!valid_q || accepted_q)) fix_presented.push_back(fix_cmd_now());
      if (cmd_valid && cmd_ready) fix_accepted.push_back(fix_cmd_now());
      valid_q = cmd_valid;
      accepted_q = cmd_valid && cmd_ready;
    end
  endtask

  function automatic void fix_cmd_clear();
    fix_accepted.delete();
    fix_presented.delete();
  endfunction

  task automatic fix_table_entry(int index, cmd_type_e kind, int delay = 0, int mr_addr = 0,
                                 int mr_data = 0, bit pre_all = 0, int bank = 0, int col = 0);
    bit [15:0] addr;
    addr = REG_TABLE_BASE + 16'(16 * index);
    ver_write(addr, {8'(mr_data), 8'(mr_addr), 8'(delay), 3'b000, 1'b0, pre_all, 3'(kind)});
    ver_write(addr + 4, 32'h0);
    ver_write(addr + 8, {11'b0, 5'(bank), 5'b0, 11'(col)});
  endtask

  task automatic fix_program_table(gly_range_t entry_range, gly_range_t exit_range);
    ver_write(REG_PROG_BASE, {10'b0, 6'(entry_range.count), 3'b0, 5'(entry_range.start), 4'b0,
                              4'(STEP_TABLE)});
    ver_write(REG_PROG_BASE + 4, {2'b0, 6'(exit_range.count), 3'b0, 5'(exit_range.start), 16'h0});
    for (int e = 1; e < PROG_ENTRIES; e++) begin
      ver_write(REG_PROG_BASE + 16'(8 * e), 32'h0);
      ver_write(REG_PROG_BASE + 16'(8 * e + 4), 32'h0);
    end
  endtask

  task automatic fix_start(bit [3:0] rank_en, bit settle, output longint unsigned done_cycle);
    bit [31:0] unused;
    bit err;
    longint unsigned setup_cycle;
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    ver_apb_timed(1'b1, REG_CTRL, {20'h0, rank_en, 3'b0, settle, 1'b0, 3'b001}, unused, err,
                  setup_cycle, done_cycle);
    if (err) tb_error("START refused");
  endtask

  task automatic fix_abort(bit [3:0] rank_en, bit settle, output longint unsigned done_cycle);
    bit [31:0] unused;
    bit err;
    longint unsigned setup_cycle;
    ver_apb_timed(1'b1, REG_CTRL, {20'h0, rank_en, 3'b0, settle, 1'b0, 3'b010}, unused, err,
                  setup_cycle, done_cycle);
    if (err) tb_error("ABORT write refused");
  endtask

  // BUSY rises within 8 clocks of the START write, so polling starts after that
  task automatic fix_wait_idle(longint unsigned start_done, string what);
    bit [31:0] word;
    while (cycle < start_done + 8) @(posedge clk);
    forever begin
      ver_read(REG_STATUS, word);
      if (!word[0]) break;
      if (cycle - start_done > 20000) begin
        tb_error($sformatf("%s: still busy 20000 clocks after START", what));
        break;
      end
      repeat (4) @(posedge clk);
    end
    repeat (64) @(posedge clk);
  endtask

  // table PRE with and without PRE_ALL
  task automatic t_table_precharge();
    bit [31:0] words[3];
    int pres;
    fork
      fix_cmd_watch();
    join_none
    ver_backpressure();
    ver_setup(.n(4));

    for (int pre_all = 0; pre_all < 2; pre_all++) begin
      fix_table_entry(0, CMD_PRE, .pre_all(1'(pre_all)), .bank(31), .col('h400));
      for (int w = 0; w < 3; w++) ver_read(REG_TABLE_BASE + 16'(4 * w), words[w]);
      if (words[0][3:0] != {1'(pre_all), 3'(CMD_PRE)} || words[2][20:16] != 5'd31 ||
          words[2][10:0] != 11'h400)
        tb_error($sformatf("table_precharge: entry 0 reads back 0x%08h 0x%08h, written PRE_ALL %0d BANK 31 COL 0x400",
                           words[0], words[2], pre_all));
      fix_program_table('{0, 1}, '{0, 0});
      fix_cmd_clear();
      begin
        longint clocks;
        ver_run(ALL_RANKS, clocks);
      end
      level_expect_all(0, SST_OK, "table_precharge");

      pres = 0;
      foreach (fix_accepted[i]) begin
        if (fix_accepted[i].kind != int'(CMD_PRE)) continue;
        pres++;
        if (fix_accepted[i].bank != 31 || fix_accepted[i].col != pre_all * 'h400)
          tb_error($sformatf("table_precharge: PRE_ALL %0d presented as PRE bank %0d col 0x%03h at clock %0d, expected bank 31 col 0x%03h",
                             pre_all, fix_accepted[i].bank, fix_accepted[i].col,
                             fix_accepted[i].cycle, pre_all * 'h400));
      end
      if (pres != RANKS)
        tb_error($sformatf("table_precharge: %0d PREs with PRE_ALL %0d, expected one per rank", pres,
                           pre_all));
    end
    ver_note = "table PRE with and without PRE_ALL";
  endtask

  // settle reads counted from the last START
  function automatic int fix_settle_reads(longint unsigned after);
    int reads;
    reads = 0;
    foreach (fix_accepted[i])
      if (fix_accepted[i].cycle > after && fix_accepted[i].kind == int'(CMD_MRR) &&
          fix_accepted[i].mr_addr == MR_PAT_READ)
        reads++;
    return reads;
  endfunction

  function automatic void fix_expect_quiet(longint unsigned last_allowed, string what);
    foreach (fix_presented[i]) begin
      if (fix_presented[i].cycle <= last_allowed) continue;
      tb_error($sformatf("%s: command type %0d (mr %0d) first presented in clock %0d, the stop allows none after %0d",
                         what, fix_presented[i].kind, fix_presented[i].mr_addr,
                         fix_presented[i].cycle, last_allowed));
      break;
    end
  endfunction

  task automatic fix_expect_last_status(step_status_e expected, string what);
    bit [31:0] word;
    ver_read(REG_STATUS, word);
    if (word[1:0] != 2'b00 || word[22:20] != 3'(expected))
      tb_error($sformatf("%s: STATUS 0x%08h, expected idle with LAST_STATUS %0d", what, word,
                         expected));
  endtask

  // settle stopped by abort and by timeout
  task automatic t_settle_stop_reads();
    int offsets[6] = '{3, 10, 26, 41, 57, 78};
    int timeouts[3] = '{6, 22, 39};
    longint unsigned start_done;
    longint unsigned abort_done;
    longint unsigned first_read;
    longint unsigned table_end;
    longint unsigned step_end;
    int lead;
    int timeout;
    string what;

    fork
      fix_cmd_watch();
    join_none
    ctrl.ready_pct = 100;
    ctrl.refresh_en = 0;
    ver_setup(.n(8));
    ver_write(REG_SETTLE_CFG, 32'd200);
    fix_program_table('{0, 3}, '{0, 0});
    ver_load_cfg();
    lead = -1;

    // aborts among back-to-back settle reads
    for (int run = 0; run <= $size(offsets); run++) begin
      what = $sformatf("settle_stop_reads abort after %0d reads",
                       offsets[run % $size(offsets)]);
      if (run == $size(offsets)) begin
        ver_backpressure();
        what = {what, " with backpressure"};
      end
      fix_cmd_clear();
      fix_start(4'b0001, 1, start_done);
      while (fix_settle_reads(start_done) < offsets[run % $size(offsets)]) @(posedge clk);
      fix_abort(4'b0001, 1, abort_done);
      fix_wait_idle(start_done, what);
      ver_check_abort_end(abort_done, what);
      fix_expect_quiet(abort_done + 1, what);
      fix_expect_last_status(SST_ABORTED, what);
      if (lead < 0) begin
        foreach (fix_presented[i]) begin
          if (fix_presented[i].kind == int'(CMD_MRR) && fix_presented[i].mr_addr == MR_PAT_READ) begin
            lead = int'(fix_presented[i].cycle - start_done);
            break;
          end
        end
      end
    end
    ctrl.ready_pct = 100;
    ctrl.refresh_en = 0;

    // Settle's first cycle lies between the end of the table step and its first
    // read, which bounds the clock of the timeout.
    foreach (timeouts[i]) begin
      timeout = lead + timeouts[i];
      what = $sformatf("settle_stop_reads STEP_TIMEOUT %0d", timeout);
      ver_timeouts(timeout, 4096);
      fix_cmd_clear();
      fix_start(4'b0001, 1, start_done);
      fix_wait_idle(start_done, what);
      first_read = 0;
      foreach (fix_presented[i]) begin
        if (fix_presented[i].kind == int'(CMD_MRR) && fix_presented[i].mr_addr == MR_PAT_READ) begin
          first_read = fix_presented[i].cycle;
          break;
        end
      end
      if (ver_step_end_cycles.size() != 2) begin
        tb_error($sformatf("%s: %0d step ends, expected the table step and settle", what,
                           ver_step_end_cycles.size()));
        continue;
      end
      table_end = ver_step_end_cycles[0];
      step_end = ver_step_end_cycles[1];
      if (first_read == 0 || first_read > step_end) begin
        tb_error($sformatf("%s: no settle read before the timeout at clock %0d", what, step_end));
        continue;
      end
      if (step_end < table_end + longint'(timeout) || step_end > first_read + longint'(timeout))
        tb_error($sformatf("%s: settle timed out at clock %0d, table step ended at %0d and the first settle read came at %0d",
                           what, step_end, table_end, first_read));
      fix_expect_quiet(step_end, what);
      fix_expect_last_status(SST_TIMEOUT, what);
    end
    ver_timeouts(32'h000F_FFFF, 4096);
    ver_note = $sformatf("%0d aborts and %0d timeouts of settle, first settle read %0d clocks after START",
                         $size(offsets) + 1, $size(timeouts), lead);
  endtask

  // abort at every offset around the exit range
  task automatic t_abort_exit_range();
    localparam int OFFSETS = 28;
    localparam int PRESSED = 8;
    int offset;
    longint unsigned start_done;
    longint unsigned abort_done;
    longint unsigned accepted_mr2;
    longint unsigned accepted_mr25;
    longint unsigned presented_mr2;
    longint unsigned presented_mr25;
    string mrw_order;
    int status;
    int classes[4];
    string what;
    string got;
    bit ok;

    fork
      fix_cmd_watch();
    join_none
    ctrl.ready_pct = 100;
    ctrl.refresh_en = 0;
    ver_setup(.n(4));
    fix_table_entry(0, CMD_PRE, .pre_all(1), .bank(31), .col('h400));
    fix_table_entry(1, CMD_MRW, .mr_addr(MR_LEVELING), .mr_data(0));
    fix_table_entry(2, CMD_MRW, .mr_addr(MR_PAT_MODE), .mr_data(0));
    fix_program_table('{0, 1}, '{1, 2});
    ver_load_cfg();
    classes = '{default: 0};

    // every offset with the port always ready, then a few under backpressure
    for (int run = 0; run < OFFSETS + PRESSED; run++) begin
      offset = (run < OFFSETS) ? run : run - OFFSETS;
      what = $sformatf("abort_exit_range offset %0d", offset);
      if (run >= OFFSETS) begin
        ver_backpressure();
        what = {what, " with backpressure"};
      end
      fix_cmd_clear();
      fix_start(4'b0001, 0, start_done);
      repeat (offset) @(posedge clk);
      fix_abort(4'b0001, 0, abort_done);
      fix_wait_idle(start_done, what);

      mrw_order = "";
      accepted_mr2 = 0;
      accepted_mr25 = 0;
      presented_mr2 = 0;
      presented_mr25 = 0;
      got = "";
      foreach (fix_accepted[i]) begin
        if (fix_accepted[i].cycle <= start_done || fix_accepted[i].kind != int'(CMD_MRW)) continue;
        mrw_order = {mrw_order, $sformatf("%0d ", fix_accepted[i].mr_addr)};
        got = {got, $sformatf(" MR%0d@%0d", fix_accepted[i].mr_addr, fix_accepted[i].cycle)};
        if (fix_accepted[i].mr_addr == MR_LEVELING && accepted_mr2 == 0)
          accepted_mr2 = fix_accepted[i].cycle;
        if (fix_accepted[i].mr_addr == MR_PAT_MODE && accepted_mr25 == 0)
          accepted_mr25 = fix_accepted[i].cycle;
      end
      foreach (fix_presented[i]) begin
        if (fix_presented[i].cycle <= start_done || fix_presented[i].kind != int'(CMD_MRW)) continue;
        if (fix_presented[i].mr_addr == MR_LEVELING && presented_mr2 == 0)
          presented_mr2 = fix_presented[i].cycle;
        if (fix_presented[i].mr_addr == MR_PAT_MODE && presented_mr25 == 0)
          presented_mr25 = fix_presented[i].cycle;
      end

      // The stop takes effect in the clock after the write. A last MRW accepted
      // in that same clock, or held across it by backpressure, is left open by
      // the specification, so both outcomes pass. So does a first MRW in that
      // clock or held across it, which cleanup may count as its own.
      ver_step_status(0, 0, status);
      if (status == int'(SST_NONE)) begin
        ok = mrw_order == "";
        classes[3]++;
      end else if (status == int'(SST_OK)) begin
        ok = mrw_order == "2 25 " && accepted_mr25 <= abort_done + 1;
        classes[0]++;
      end else if (status != int'(SST_ABORTED)) begin
        ok = 0;
      end else if (accepted_mr25 != 0 && accepted_mr25 <= abort_done) begin
        ok = mrw_order == "2 25 ";
        classes[0]++;
      end else if (presented_mr25 != 0 && presented_mr25 <= abort_done + 1) begin
        ok = mrw_order == "2 25 " || mrw_order == "2 25 2 25 ";
        classes[1]++;
      end else if (presented_mr2 != 0 && presented_mr2 <= abort_done + 1) begin
        ok = mrw_order == "2 2 25 " || (accepted_mr2 >= abort_done + 1 && mrw_order == "2 25 ");
        classes[2]++;
      end else begin
        ok = mrw_order == "2 25 ";
        classes[3]++;
      end
      $display("%s: START in clock %0d, ABORT in clock %0d, step status %0d, MRWs%s", what,
               start_done, abort_done, status, got);
      if (!ok)
        tb_error($sformatf("%s: ABORT write completed in clock %0d, step status %0d, exit range MRWs%s",
                           what, abort_done, status, got));
    end
    if (classes[0] == 0 || classes[2] == 0 || classes[3] == 0)
      tb_error($sformatf("abort_exit_range: runs per stop point %p, every point before, inside and after the exit range must be met",
                         classes));
    ver_note = $sformatf("%0d runs: %0d stopped after the exit range, %0d with its last MRW in the stop clock or held across it, %0d inside it, %0d before it",
                         OFFSETS + PRESSED, classes[0], classes[1], classes[2], classes[3]);
  endtask
