  // command port probes

  localparam int PROBE_MARK_MR = 60;
  localparam int PROBE_SPARE_MR = 61;
  localparam int PROBE_MARK_DATA = 'h5A;
  localparam int PROBE_BODY = 16;
  localparam int PROBE_MID = 22;
  localparam int PROBE_EXIT = 24;
  localparam int PROBE_BANK = 5;
  localparam int PROBE_ROW = 'h1B7;
  localparam int PROBE_COL = 'h40;
  localparam int PROBE_CLEANUP = 6000;
  localparam int PROBE_REQ_BOUND = 2;
  localparam int PROBE_SETTLE_ROUNDS = 4;
  localparam int PROBE_SETTLE_READS = 16;
  localparam int PROBE_PLAIN_MR = 64;
  localparam int PROBE_PRESET_SHIFT = 6;

  typedef enum int {
    PROBE_NONE,
    PROBE_ABORT,
    PROBE_TIMEOUT
  } probe_stop_e;

  typedef gly_ref_pkg::ref_table_t probe_entry_t;

  // window requests seen at the port
  longint unsigned probe_rises[$];
  longint unsigned probe_req_last = 0;
  bit probe_watching = 0;

  task automatic probe_window_watch();
    bit req_q;
    req_q = 0;
    forever begin
      @(posedge clk);
      if (phyupd_req && !req_q) probe_rises.push_back(cycle);
      if (phyupd_req) probe_req_last = cycle;
      req_q = phyupd_req;
    end
  endtask

  task automatic probe_start_watch();
    if (probe_watching) return;
    probe_watching = 1;
    fork
      fix_cmd_watch();
      probe_window_watch();
    join_none
  endtask

  function automatic void probe_clear();
    fix_cmd_clear();
    probe_rises.delete();
    probe_req_last = 0;
  endfunction

  // command at the port against a table entry, field by field
  function automatic string probe_mismatch(fix_cmd_t command, probe_entry_t entry, int rank);
    int bank;
    int col;
    if (command.kind != entry.kind)
      return $sformatf("type %0d where the entry gives type %0d", command.kind, entry.kind);
    if (command.rank != rank) return $sformatf("rank %0d, running rank %0d", command.rank, rank);
    case (entry.kind)
      int'(CMD_ACT): begin
        if (command.bank != entry.bank || command.row != entry.row)
          return $sformatf("ACT bank %0d row 0x%05h, entry bank %0d row 0x%05h", command.bank,
                           command.row, entry.bank, entry.row);
      end
      int'(CMD_RD), int'(CMD_WR): begin
        if (command.bank != entry.bank || command.col != entry.col)
          return $sformatf("type %0d bank %0d col 0x%03h, entry bank %0d col 0x%03h", entry.kind,
                           command.bank, command.col, entry.bank, entry.col);
        if (entry.kind == int'(CMD_WR) && !command.wdata_zero) return "WR with data other than zero";
      end
      int'(CMD_PRE): begin
        bank = entry.pre_all ? 31 : entry.bank;
        col = entry.pre_all ? 'h400 : 0;
        if (command.bank != bank || command.col != col)
          return $sformatf("PRE bank %0d col 0x%03h, entry PRE_ALL %0d BANK %0d gives bank %0d col 0x%03h",
                           command.bank, command.col, entry.pre_all, entry.bank, bank, col);
      end
      int'(CMD_MRW): begin
        if (command.mr_addr != entry.mr_addr || command.mr_data != entry.mr_data)
          return $sformatf("MRW %0d data 0x%02h, entry MRW %0d data 0x%02h", command.mr_addr,
                           command.mr_data, entry.mr_addr, entry.mr_data);
      end
      int'(CMD_MRR): begin
        if (command.mr_addr != entry.mr_addr)
          return $sformatf("MRR %0d, entry MRR %0d", command.mr_addr, entry.mr_addr);
      end
      default: return $sformatf("type %0d at the port", command.kind);
    endcase
    return "";
  endfunction

  function automatic string probe_text(fix_cmd_t command);
    case (command.kind)
      int'(CMD_ACT): return $sformatf("ACT b%0d r%0h", command.bank, command.row);
      int'(CMD_RD): return $sformatf("RD b%0d c%0h", command.bank, command.col);
      int'(CMD_WR): return $sformatf("WR b%0d c%0h", command.bank, command.col);
      int'(CMD_PRE): return $sformatf("PRE b%0d c%0h", command.bank, command.col);
      int'(CMD_MRW): return $sformatf("MRW %0d=%0h", command.mr_addr, command.mr_data);
      int'(CMD_MRR): return $sformatf("MRR %0d", command.mr_addr);
      default: return $sformatf("type %0d", command.kind);
    endcase
  endfunction

  function automatic string probe_entry_text(probe_entry_t entry);
    fix_cmd_t command;
    command.kind = entry.kind;
    command.bank = entry.pre_all ? 31 : entry.bank;
    command.row = entry.row;
    command.col = entry.kind == int'(CMD_PRE) ? (entry.pre_all ? 'h400 : 0) : entry.col;
    command.mr_addr = entry.mr_addr;
    command.mr_data = entry.mr_data;
    return probe_text(command);
  endfunction

  // commands first presented from index first on, with their clocks
  function automatic string probe_list(int first);
    string text;
    text = "";
    for (int i = first; i < fix_presented.size(); i++) begin
      text = {text, $sformatf(" %s@%0d", probe_text(fix_presented[i]), fix_presented[i].cycle)};
      if (i - first == 12) begin
        text = {text, " ..."};
        break;
      end
    end
    return (text == "") ? " none" : text;
  endfunction

  function automatic probe_entry_t probe_entry(cmd_type_e kind, int delay = 0, int mr_addr = 0,
                                               int mr_data = 0, bit pre_all = 0,
                                               bit mrr_slot = 0, int row = 0, int col = 0,
                                               int bank = 0);
    probe_entry_t entry;
    entry.kind = int'(kind);
    entry.wait_clocks = delay;
    entry.mr_addr = mr_addr;
    entry.mr_data = mr_data;
    entry.pre_all = pre_all;
    entry.mrr_slot = mrr_slot;
    entry.row = row;
    entry.col = col;
    entry.bank = bank;
    return entry;
  endfunction

  // one table entry, with junk in the bits outside its fields
  task automatic probe_write_entry(int index, probe_entry_t entry, bit [31:0] junk[4]);
    bit [15:0] addr;
    addr = REG_TABLE_BASE + 16'(16 * (index % TBL_ENTRIES));
    ver_write(addr, {8'(entry.mr_data), 8'(entry.mr_addr), 8'(entry.wait_clocks), junk[0][7:5],
                     entry.mrr_slot, entry.pre_all, 3'(entry.kind)});
    ver_write(addr + 4, {junk[1][31:18], 18'(entry.row)});
    ver_write(addr + 8, {junk[2][31:21], 5'(entry.bank), junk[2][15:11], 11'(entry.col)});
    ver_write(addr + 12, junk[3]);
  endtask

  task automatic probe_write_range(int start, probe_entry_t entries[$]);
    bit [31:0] clean[4];
    clean = '{default: '0};
    foreach (entries[i]) probe_write_entry(start + i, entries[i], clean);
  endtask

  task automatic probe_prog_entry(int index, step_type_e kind, gly_range_t entry_range,
                                  gly_range_t mid_range, gly_range_t exit_range);
    ver_write(REG_PROG_BASE + 16'(8 * index),
              {10'b0, 6'(entry_range.count), 3'b0, 5'(entry_range.start), 4'b0, 4'(kind)});
    ver_write(REG_PROG_BASE + 16'(8 * index + 4),
              {2'b0, 6'(exit_range.count), 3'b0, 5'(exit_range.start), 2'b0, 6'(mid_range.count),
               3'b0, 5'(mid_range.start)});
  endtask

  task automatic probe_program_end(int from);
    for (int e = from; e < PROG_ENTRIES; e++) probe_prog_entry(e, STEP_END, range_none, range_none,
                                                               range_none);
  endtask

  // ready always offered, no refresh, grants at once
  function automatic void probe_quiet();
    ctrl.ready_pct = 100;
    ctrl.refresh_en = 0;
    ctrl.grant_delay_min = 0;
    ctrl.grant_delay_max = 0;
  endfunction

  task automatic probe_wait_idle(longint unsigned from, int limit, string what,
                                 output longint unsigned idle);
    bit [31:0] word;
    while (cycle < from + 8) @(posedge clk);
    forever begin
      ver_read(REG_STATUS, word);
      if (!word[0]) break;
      if (cycle - from > longint'(limit)) begin
        tb_error($sformatf("%s: still busy %0d clocks after clock %0d, STATUS 0x%08h", what,
                           limit, from, word));
        break;
      end
      repeat (4) @(posedge clk);
    end
    idle = cycle;
    repeat (16) @(posedge clk);
  endtask

  // expected state of a stopped step after its first commands
  longint unsigned probe_stop;
  int probe_rank;
  int probe_exit_from;
  int probe_osc_from;
  probe_entry_t probe_exit_cmds[$];
  int probe_exit_gaps[$];
  int probe_exit_waits;
  int probe_exit_trail;
  probe_entry_t probe_osc_cmds[$];
  int probe_compare_beats;
  int probe_tails;
  int probe_reruns;
  int probe_open_rows;
  int probe_either;

  // WAIT of a command that a table entry gives, 0 for training traffic
  function automatic int probe_wait_of(fix_cmd_t command);
    for (int i = 0; i < TBL_ENTRIES; i++) begin
      if (ver_cfg.table_entries[i].kind == 7) continue;
      if (probe_mismatch(command, ver_cfg.table_entries[i], command.rank) == "")
        return ver_cfg.table_entries[i].wait_clocks;
    end
    return 0;
  endfunction

  function automatic bit probe_is_read(fix_cmd_t command);
    if (command.kind == int'(CMD_MRR)) return 1;
    return command.kind == int'(CMD_RD) && command.bank != PROBE_BANK;
  endfunction

  // Tail that cleanup must send after the first prefix commands: the precharge
  // of an open row, the exit range when it has not run to its end (rerun 1, or
  // 2 when the stop clock leaves it open), and the rest of an oscillator
  // measurement that has begun.
  function automatic void probe_expect(int prefix, output probe_entry_t tail[$], output int rerun,
                                       output bit row_open, output string state);
    int open_bank;
    int taken;
    int last;
    longint unsigned accepted;
    longint unsigned wait_lo;
    longint unsigned wait_hi;
    row_open = 0;
    open_bank = 0;
    tail.delete();
    for (int i = 0; i < prefix; i++) begin
      if (fix_accepted[i].kind == int'(CMD_ACT)) begin
        row_open = 1;
        open_bank = fix_accepted[i].bank;
      end
      if (fix_accepted[i].kind == int'(CMD_PRE) &&
          (fix_accepted[i].bank == open_bank || (fix_accepted[i].bank == 31 && fix_accepted[i].col[10])))
        row_open = 0;
    end
    if (row_open) tail.push_back(probe_entry(CMD_PRE, .bank(open_bank)));

    state = (prefix > 0) ? $sformatf("last command before it %s accepted in clock %0d",
                                     probe_text(fix_accepted[prefix-1]), fix_accepted[prefix-1].cycle)
                         : "no command before it";
    taken = (probe_exit_from < 0) ? 0 : prefix - probe_exit_from;
    if (taken < 0) taken = 0;
    if (taken > probe_exit_cmds.size()) taken = probe_exit_cmds.size();
    if (probe_exit_cmds.size() == 0) rerun = 0;
    else if (taken < probe_exit_cmds.size()) rerun = 1;
    else begin
      last = probe_exit_from + probe_exit_cmds.size() - 1;
      accepted = fix_accepted[last].cycle;
      state = {state, $sformatf(", last exit command accepted in clock %0d", accepted)};
      if (probe_exit_waits > 0) begin
        // The last WAIT entry starts where a command in its place could first
        // be presented, a clock later for each earlier WAIT entry that adds one.
        // A stop in that clock may find it taken or not, so both outcomes pass
        // there and nowhere else.
        wait_lo = accepted + 1 + longint'(probe_exit_cmds[$].wait_clocks + probe_exit_trail);
        wait_hi = wait_lo + longint'(probe_exit_waits - 1);
        state = {state, (wait_lo == wait_hi) ?
                 $sformatf(", its last WAIT entry starts in clock %0d", wait_lo) :
                 $sformatf(", its last WAIT entry starts in clock %0d to %0d", wait_lo, wait_hi)};
        if (probe_stop < wait_lo) rerun = 1;
        else if (probe_stop <= wait_hi) rerun = 2;
        else rerun = 0;
      end else begin
        rerun = (accepted < probe_stop) ? 0 : 2;
      end
    end
    if (taken < probe_exit_cmds.size())
      state = {state, $sformatf(", %0d of %0d exit commands before it", taken,
                                probe_exit_cmds.size())};
    if (rerun == 1) foreach (probe_exit_cmds[i]) tail.push_back(probe_exit_cmds[i]);

    if (probe_osc_from >= 0 && prefix > probe_osc_from) begin
      for (int i = prefix - probe_osc_from; i < probe_osc_cmds.size(); i++)
        tail.push_back(probe_osc_cmds[i]);
    end
  endfunction

  // the commands presented from prefix on against a tail, with the exit range
  // put after the precharge when with_exit is set
  function automatic bit probe_tail_is(int prefix, probe_entry_t tail[$], bit with_exit);
    probe_entry_t full[$];
    int count;
    int at;
    full = tail;
    if (with_exit) begin
      at = (full.size() > 0 && full[0].kind == int'(CMD_PRE)) ? 1 : 0;
      for (int i = probe_exit_cmds.size() - 1; i >= 0; i--) full.insert(at, probe_exit_cmds[i]);
    end
    count = fix_presented.size() - prefix;
    if (count != full.size()) return 0;
    for (int i = 0; i < count; i++)
      if (probe_mismatch(fix_presented[prefix+i], full[i], probe_rank) != "") return 0;
    return 1;
  endfunction

  // a write eye whose exit range ran to its end before the stop, with no
  // command of its measurement presented
  int probe_osc_late;
  function automatic bit probe_osc_may_begin(int prefix, int rerun);
    return probe_osc_cmds.size() > 0 && probe_exit_from >= 0 && rerun == 0 &&
        prefix >= probe_exit_from + probe_exit_cmds.size() &&
        (probe_osc_from < 0 || prefix <= probe_osc_from);
  endfunction

  // Commands first presented after the stop are cleanup's alone. A command first
  // presented in the stop clock may be the step's last or cleanup's first.
  function automatic void probe_check_tail(string what);
    int prefix_late;
    int prefix_early;
    int rerun;
    int prefix;
    bit row_open;
    bit matched;
    bit either;
    bit sent_exit;
    probe_entry_t tail[$];
    string expected;
    string state;

    prefix_late = 0;
    while (prefix_late < fix_presented.size() && fix_presented[prefix_late].cycle <= probe_stop)
      prefix_late++;
    prefix_early = prefix_late;
    while (prefix_early > 0 && fix_presented[prefix_early-1].cycle == probe_stop) prefix_early--;

    matched = 0;
    either = 0;
    sent_exit = 0;
    prefix = prefix_late;
    for (int p = prefix_late; p >= prefix_early && !matched; p--) begin
      probe_expect(p, tail, rerun, row_open, state);
      if (probe_tail_is(p, tail, 0)) begin
        matched = 1;
        sent_exit = rerun == 1;
      end else if (rerun == 2 && probe_tail_is(p, tail, 1)) begin
        matched = 1;
        sent_exit = 1;
      end else if (probe_osc_may_begin(p, rerun)) begin
        // the measurement begins between the exit range's end and its first command
        probe_entry_t with_osc[$];
        with_osc = tail;
        foreach (probe_osc_cmds[i]) with_osc.push_back(probe_osc_cmds[i]);
        if (probe_tail_is(p, with_osc, 0)) begin
          matched = 1;
          probe_osc_late++;
        end
      end
      if (matched) begin
        prefix = p;
        either = rerun == 2;
      end
    end
    probe_tails++;
    if (!matched) begin
      probe_expect(prefix_late, tail, rerun, row_open, state);
      expected = "";
      foreach (tail[i]) expected = {expected, " ", probe_entry_text(tail[i])};
      if (rerun == 2) expected = {expected, " with or without the exit range"};
      tb_error($sformatf("%s: stop in clock %0d (%s), first presented after it:%s, cleanup allows%s",
                         what, probe_stop, state, probe_list(prefix_late), expected == "" ? " none" :
                         expected));
      return;
    end
    probe_expect(prefix, tail, rerun, row_open, state);
    if (either) probe_either++;
    if (row_open) probe_open_rows++;
    if (sent_exit) probe_reruns++;

    // the precharge keeps the spacing of the last command and waits for its reads
    if (row_open && prefix > 0 && prefix < fix_presented.size()) begin
      longint unsigned floor_wait;
      longint unsigned floor_read;
      floor_wait = fix_accepted[prefix-1].cycle + 1 + longint'(probe_wait_of(fix_accepted[prefix-1]));
      floor_read = 0;
      for (int i = 0; i < prefix; i++) begin
        if (!probe_is_read(fix_accepted[i])) continue;
        floor_read = fix_accepted[i].cycle + longint'(probe_compare_beats / BEATS) +
            longint'(STOP_COMPARE_CLOCKS) + 1;
      end
      if (fix_presented[prefix].cycle < floor_wait || fix_presented[prefix].cycle < floor_read)
        tb_error($sformatf("%s: precharge presented in clock %0d, WAIT allows it from %0d and the last read from %0d",
                           what, fix_presented[prefix].cycle, floor_wait, floor_read));
    end

    // a range sent again keeps its WAIT spacing
    for (int i = prefix + 1; sent_exit && i < fix_presented.size(); i++) begin
      int index;
      index = i - prefix - (row_open ? 1 : 0);
      if (index < 1 || index >= probe_exit_cmds.size()) continue;
      if (fix_presented[i].cycle < fix_accepted[i-1].cycle + longint'(probe_exit_gaps[index-1]))
        tb_error($sformatf("%s: exit command %0d sent again in clock %0d, %0d clocks after the one before, WAIT gives %0d",
                           what, index, fix_presented[i].cycle,
                           fix_presented[i].cycle - fix_accepted[i-1].cycle,
                           probe_exit_gaps[index-1]));
    end
  endfunction

  // exit range of program entry e, from the configuration as read back
  function automatic void probe_exit_of(int e);
    probe_entry_t all[$];
    probe_exit_cmds.delete();
    probe_exit_waits = 0;
    probe_exit_trail = 0;
    void'(ver_cfg.table_commands(ver_cfg.prog[e].exit_start, ver_cfg.prog[e].exit_count, all));
    probe_exit_cmds = all;
    ver_cfg.range_gaps(ver_cfg.prog[e].exit_start, ver_cfg.prog[e].exit_count, probe_exit_gaps);

    // WAIT entries after the last command, the last one's own clocks left out
    for (int i = ver_cfg.prog[e].exit_count - 1; i >= 0; i--) begin
      probe_entry_t entry;
      entry = ver_cfg.table_entries[(ver_cfg.prog[e].exit_start + i) % TBL_ENTRIES];
      if (entry.kind != 7) break;
      if (probe_exit_waits > 0) probe_exit_trail += entry.wait_clocks;
      probe_exit_waits++;
    end
  endfunction

  // status words after a run
  task automatic probe_status(output int entries[PROG_ENTRIES], output bit [31:0] status,
                              output bit [31:0] irq, output bit [31:0] fail_info);
    bit [31:0] word;
    ver_read(REG_STEP_STATUS + 16'(4 * probe_rank), word);
    for (int e = 0; e < PROG_ENTRIES; e++) entries[e] = int'(word[4*e+:3]);
    ver_read(REG_STATUS, status);
    ver_read(REG_IRQ_STATUS, irq);
    ver_read(REG_FAIL_INFO, fail_info);
  endtask

  // One run from START, stopped at an offset or not at all. The stop clock is
  // W + 1 for ABORT, and the clock of the step end for a timeout.
  task automatic probe_run(probe_stop_e how, int offset, bit settle, string what,
                           output longint unsigned start_done, output longint unsigned idle);
    longint unsigned abort_done;
    probe_clear();
    if (how == PROBE_TIMEOUT) ver_timeouts(offset, 4096);
    ver_snapshot_codes();
    fix_start(4'(1 << probe_rank), settle, start_done);
    probe_stop = 0;
    if (how == PROBE_ABORT) begin
      repeat (offset) @(posedge clk);
      fix_abort(4'(1 << probe_rank), settle, abort_done);
      probe_stop = abort_done + 1;
    end
    probe_wait_idle((probe_stop > start_done) ? probe_stop : start_done,
                    (how == PROBE_ABORT) ? PROBE_CLEANUP : RUN_LIMIT, what, idle);
    if (how == PROBE_TIMEOUT) begin
      ver_timeouts(32'h000F_FFFF, 4096);
      if (ver_step_end_cycles.size() > 0) probe_stop = ver_step_end_cycles[$];
    end
  endtask

  // codes back at the preset, applied in one window
  handoff_codes_t probe_preset_codes;

  task automatic probe_restore();
    handoff_codes_t now;
    int written;
    handoff_take(now);
    written = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (now.rd[r][l] != probe_preset_codes.rd[r][l]) begin
          ver_code_write(r, CODE_RD, l, probe_preset_codes.rd[r][l]);
          written++;
        end
        if (now.wr[r][l] != probe_preset_codes.wr[r][l]) begin
          ver_code_write(r, CODE_WR, l, probe_preset_codes.wr[r][l]);
          written++;
        end
      end
      for (int g = 0; g < GROUPS; g++) begin
        if (now.re[r][g] != probe_preset_codes.re[r][g]) begin
          ver_code_write(r, CODE_RE, g, probe_preset_codes.re[r][g]);
          written++;
        end
        if (now.wdqs[r][g] != probe_preset_codes.wdqs[r][g]) begin
          ver_code_write(r, CODE_WDQS, g, probe_preset_codes.wdqs[r][g]);
          written++;
        end
        if (now.vref[r][g] != probe_preset_codes.vref[r][g]) begin
          ver_code_write(r, CODE_VREF, g, probe_preset_codes.vref[r][g]);
          written++;
        end
      end
    end
    if (written > 0) ver_apply();
  endtask

  // Every code a few steps from its channel value, so that a step's final codes
  // differ from those at its start.
  task automatic probe_preset();
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        ver_code_write(r, CODE_WDQS, g, chan.leveled_wdqs(r, g) + PROBE_PRESET_SHIFT);
        ver_code_write(r, CODE_RE, g, chan.gate_code(r, g, GATE_FRACTION) + PROBE_PRESET_SHIFT);
        ver_code_write(r, CODE_VREF, g, 64);
      end
      for (int l = 0; l < LANES; l++) begin
        ver_code_write(r, CODE_RD, l, $rtoi($floor(chan.true_rd_centre(r, l, cycle) + 0.5)) +
                       PROBE_PRESET_SHIFT);
        ver_code_write(r, CODE_WR, l, $rtoi($floor(chan.true_wr_centre(r, l, cycle) + 0.5)) +
                       PROBE_PRESET_SHIFT);
      end
    end
    ver_apply();
    handoff_take(probe_preset_codes);
  endtask

  // every table type with random values in the fields that its type ignores

  localparam int FIELD_ROUNDS = 24;
  localparam int FIELD_ENTRY_START = 20;
  localparam int FIELD_ENTRY_COUNT = 8;
  localparam int FIELD_MID_START = 28;
  localparam int FIELD_MID_COUNT = 6;
  localparam int FIELD_EXIT_START = 2;
  localparam int FIELD_EXIT_COUNT = 5;

  task automatic field_table(gly_rng pick, output int mrr_expected[2], inout int types[8]);
    probe_entry_t entry;
    bit [31:0] junk[4];
    bit [31:0] words[4];
    bit [31:0] masks[4];
    bit open[CHAN_BANKS];
    int written[$];
    int mr_value[int];
    int kind;
    int bank;
    int indices[$];
    int opened;

    masks = '{32'hFFFF_FF1F, 32'h0003_FFFF, 32'h001F_07FF, 32'h0};
    for (int i = 0; i < FIELD_ENTRY_COUNT; i++) indices.push_back(FIELD_ENTRY_START + i);
    for (int i = 0; i < FIELD_MID_COUNT; i++) indices.push_back((FIELD_MID_START + i) % TBL_ENTRIES);
    for (int i = 0; i < FIELD_EXIT_COUNT; i++) indices.push_back(FIELD_EXIT_START + i);
    open = '{default: 0};
    opened = 0;
    mrr_expected = '{-1, -1};

    foreach (indices[n]) begin
      for (int w = 0; w < 4; w++) junk[w] = pick.next();
      entry.pre_all = pick.chance(50);
      entry.mrr_slot = pick.chance(50);
      entry.wait_clocks = pick.chance(80) ? pick.range(0, 6) : pick.range(7, 40);
      entry.mr_addr = pick.range(0, 255);
      entry.mr_data = pick.range(0, 255);
      entry.row = pick.range(0, (1 << ROW_W) - 1);
      entry.col = pick.range(0, (1 << COL_W) - 1);
      entry.bank = pick.range(0, 31);

      // a legal order of bank commands, and every row closed at the end
      do begin
        kind = pick.range(0, 7);
        if (kind == 6) continue;
        if (kind == int'(CMD_ACT) && opened >= 2) continue;
        if ((kind == int'(CMD_RD) || kind == int'(CMD_WR)) && opened == 0) continue;
        if (kind == int'(CMD_MRR) && written.size() == 0) continue;
        break;
      end while (1);
      if (n == indices.size() - 1) kind = int'(CMD_PRE);
      entry.kind = kind;
      case (kind)
        int'(CMD_ACT): begin
          do bank = pick.range(4, 29); while (open[bank]);
          entry.bank = bank;
          open[bank] = 1;
          opened++;
        end
        int'(CMD_RD), int'(CMD_WR): begin
          do bank = pick.range(4, 29); while (!open[bank]);
          entry.bank = bank;
        end
        int'(CMD_PRE): begin
          if (n == indices.size() - 1) entry.pre_all = 1;
          if (entry.pre_all) begin
            open = '{default: 0};
            opened = 0;
          end else begin
            if (opened > 0 && pick.chance(70)) begin
              do bank = pick.range(4, 29); while (!open[bank]);
              entry.bank = bank;
            end else if (entry.bank == 30) entry.bank = 31;
            if (open[entry.bank]) opened--;
            open[entry.bank] = 0;
          end
        end
        int'(CMD_MRW): begin
          entry.mr_addr = PROBE_PLAIN_MR + pick.range(0, 31);
          written.push_back(entry.mr_addr);
          mr_value[entry.mr_addr] = entry.mr_data;
        end
        int'(CMD_MRR): begin
          entry.mr_addr = written[pick.range(0, written.size() - 1)];
          mrr_expected[entry.mrr_slot] = mr_value[entry.mr_addr];
        end
        default: ;
      endcase
      types[kind]++;
      probe_write_entry(indices[n], entry, junk);

      // every field reads back as written, other bits as 0
      words[0] = {8'(entry.mr_data), 8'(entry.mr_addr), 8'(entry.wait_clocks), junk[0][7:5],
                  entry.mrr_slot, entry.pre_all, 3'(entry.kind)};
      words[1] = {junk[1][31:18], 18'(entry.row)};
      words[2] = {junk[2][31:21], 5'(entry.bank), junk[2][15:11], 11'(entry.col)};
      words[3] = junk[3];
      for (int w = 0; w < 4; w++) begin
        bit [31:0] word;
        ver_read(REG_TABLE_BASE + 16'(16 * indices[n] + 4 * w), word);
        if (word != (words[w] & masks[w]))
          tb_error($sformatf("table_fields: entry %0d word %0d reads 0x%08h, written 0x%08h, fields 0x%08h",
                             indices[n], w, word, words[w], words[w] & masks[w]));
      end
    end
  endtask

  // the commands of one rank against the ranges, in order and with their spacing
  function automatic int field_check_rank(int rank, int first, string what);
    int index;
    int ranges[3][2];
    ranges = '{'{FIELD_ENTRY_START, FIELD_ENTRY_COUNT}, '{FIELD_MID_START, FIELD_MID_COUNT},
               '{FIELD_EXIT_START, FIELD_EXIT_COUNT}};
    index = first;
    for (int r = 0; r < 3; r++) begin
      probe_entry_t commands[$];
      int gaps[$];
      void'(ver_cfg.table_commands(ranges[r][0], ranges[r][1], commands));
      ver_cfg.range_gaps(ranges[r][0], ranges[r][1], gaps);
      foreach (commands[i]) begin
        string why;
        if (index >= fix_presented.size()) begin
          tb_error($sformatf("%s rank %0d: range %0d command %0d (%s) never presented", what, rank,
                             r, i, probe_entry_text(commands[i])));
          return index;
        end
        why = probe_mismatch(fix_presented[index], commands[i], rank);
        if (why != "")
          tb_error($sformatf("%s rank %0d: range %0d command %0d presented in clock %0d as %s",
                             what, rank, r, i, fix_presented[index].cycle, why));
        if (i > 0 && fix_presented[index].cycle < fix_accepted[index-1].cycle + longint'(gaps[i-1]))
          tb_error($sformatf("%s rank %0d: range %0d command %0d presented %0d clocks after the last acceptance, WAIT gives %0d",
                             what, rank, r, i, fix_presented[index].cycle - fix_accepted[index-1].cycle,
                             gaps[i-1]));
        index++;
      end
    end
    return index;
  endfunction

  task automatic t_table_fields();
    gly_rng pick;
    longint unsigned start_done;
    longint unsigned idle;
    int mrr_expected[2];
    int types[8];
    int index;
    int checked;
    bit [31:0] word;
    string what;

    pick = new(longint'(seed) * 71 + 5);
    probe_start_watch();
    probe_quiet();
    ver_setup(.n(4));
    probe_preset();
    probe_prog_entry(0, STEP_TABLE, '{FIELD_ENTRY_START, FIELD_ENTRY_COUNT},
                     '{FIELD_MID_START, FIELD_MID_COUNT}, '{FIELD_EXIT_START, FIELD_EXIT_COUNT});
    probe_program_end(1);
    types = '{default: 0};
    checked = 0;

    for (int round = 0; round < FIELD_ROUNDS; round++) begin
      what = $sformatf("table_fields round %0d", round);
      if (round >= FIELD_ROUNDS / 2) ver_backpressure();
      field_table(pick, mrr_expected, types);
      ver_load_cfg();
      probe_clear();
      fix_start(ALL_RANKS, 0, start_done);
      probe_wait_idle(start_done, 20000, what, idle);
      probe_quiet();
      level_expect_all(0, SST_OK, what);

      index = 0;
      for (int r = 0; r < RANKS; r++) index = field_check_rank(r, index, what);
      if (index != fix_presented.size())
        tb_error($sformatf("%s: %0d commands presented, the table gives %0d:%s", what,
                           fix_presented.size(), index, probe_list(index)));
      foreach (fix_presented[i]) begin
        if (i < fix_accepted.size() && probe_text(fix_accepted[i]) != probe_text(fix_presented[i]))
          tb_error($sformatf("%s: command %0d presented as %s, accepted as %s", what, i,
                             probe_text(fix_presented[i]), probe_text(fix_accepted[i])));
      end
      checked += index;

      // MRR_SLOT names the byte, whatever the other fields hold
      for (int r = 0; r < RANKS; r++) begin
        for (int g = 0; g < GROUPS; g++) begin
          ver_read(REG_MRR_BASE + 16'('h80 * r + 4 * g), word);
          for (int s = 0; s < 2; s++) begin
            if (mrr_expected[s] >= 0 && int'(word[8*s+:8]) != mrr_expected[s])
              tb_error($sformatf("%s rank %0d group %0d: MRR_VALUE slot %0d 0x%02h, the last MRR into it read 0x%02h",
                                 what, r, g, s, word[8*s+:8], mrr_expected[s]));
          end
        end
      end
    end
    ver_note = $sformatf("%0d rounds on %0d ranks, %0d commands checked, entry types %p",
                         FIELD_ROUNDS, RANKS, checked, types);
  endtask

  // ABORT and timeout at every clock offset of one step

  // reference timeline, clocks from the START write
  longint unsigned probe_ref_ends[$];
  longint unsigned probe_ref_idle;
  longint unsigned probe_ref_compare;
  longint unsigned probe_ref_final;
  longint unsigned probe_ref_exit;
  handoff_codes_t probe_ref_codes;
  fix_cmd_t probe_ref_accepted[$];

  function automatic bit probe_is_mark(fix_cmd_t command);
    return command.kind == int'(CMD_MRW) && command.mr_addr == PROBE_MARK_MR &&
        command.mr_data == PROBE_MARK_DATA;
  endfunction

  function automatic bit probe_is_traffic(fix_cmd_t command);
    if (command.kind == int'(CMD_MRR)) return command.mr_addr == MR_PAT_READ;
    if (command.kind inside {int'(CMD_ACT), int'(CMD_RD), int'(CMD_WR), int'(CMD_PRE)})
      return command.bank == train_bank;
    return 0;
  endfunction

  function automatic void probe_find_marks(longint unsigned after);
    probe_exit_from = -1;
    probe_osc_from = -1;
    foreach (fix_presented[i]) begin
      if (fix_presented[i].cycle <= after) continue;
      if (probe_exit_from < 0 && probe_is_mark(fix_presented[i])) probe_exit_from = i;
      if (probe_osc_from < 0 && fix_presented[i].kind == int'(CMD_MRW) &&
          fix_presented[i].mr_addr == MR_OSC_RUN)
        probe_osc_from = i;
    end
  endfunction

  bit [31:0] probe_word;

  // program: the clean-up table step, then the step with a marked exit range
  task automatic probe_step_setup(step_type_e kind, bit settle);
    probe_entry_t entries[$];
    probe_entry_t off;
    gly_range_t entry_range;
    gly_range_t mid_range;
    gly_range_t exit_range;

    ver_setup(.n(1), .passes(1), .pat_rd(kind inside {STEP_READ_EYE, STEP_GATE}));
    level_params(.strobes(1), .reads(1));
    ver_write(REG_SETTLE_CFG, 32'(PROBE_SETTLE_ROUNDS));
    ver_read(REG_SETTLE_CHK, probe_word);
    probe_word[23:16] = 8'(PROBE_SETTLE_READS);
    ver_write(REG_SETTLE_CHK, probe_word);
    if (kind == STEP_LATENCY)
      ver_write(REG_LAT_RANGE, {6'b0, 10'(chan.latency[probe_rank] + 1), 6'b0,
                                10'(chan.latency[probe_rank] - 1)});
    probe_prog_entry(0, STEP_TABLE, range_cleanup, range_none, range_none);
    probe_program_end(1);
    if (settle) return;

    entry_range = range_pattern_on;
    mid_range = range_none;
    off = probe_entry(CMD_MRW, .mr_addr(MR_PAT_MODE));
    case (kind)
      STEP_TABLE: begin
        entries = '{probe_entry(CMD_ACT, .delay(3), .row(PROBE_ROW), .bank(PROBE_BANK)),
                    probe_entry(CMD_RD, .delay(2), .col(PROBE_COL), .bank(PROBE_BANK)),
                    probe_entry(CMD_WAIT, .delay(4)),
                    probe_entry(CMD_RD, .col(PROBE_COL + 16), .bank(PROBE_BANK)),
                    probe_entry(CMD_PRE, .delay(2), .bank(PROBE_BANK))};
        probe_write_range(PROBE_BODY, entries);
        entries = '{probe_entry(CMD_MRW, .delay(2), .mr_addr(PROBE_SPARE_MR), .mr_data('h11))};
        probe_write_range(PROBE_MID, entries);
        entry_range = '{PROBE_BODY, 5};
        mid_range = '{PROBE_MID, 1};
      end
      STEP_WLVL: begin
        entry_range = range_level_coarse;
        mid_range = range_level_fine;
        off = probe_entry(CMD_MRW, .mr_addr(MR_LEVELING));
      end
      STEP_WRITE_EYE: begin
        entry_range = range_none;
        off = probe_entry(CMD_MRW, .mr_addr(PROBE_SPARE_MR), .mr_data('h22));
      end
      default: ;
    endcase
    entries = '{probe_entry(CMD_MRW, .delay(2), .mr_addr(PROBE_MARK_MR), .mr_data(PROBE_MARK_DATA)),
                off};
    probe_write_range(PROBE_EXIT, entries);
    exit_range = '{PROBE_EXIT, 2};
    probe_prog_entry(1, kind, entry_range, mid_range, exit_range);
  endtask

  // compare latency of the reads of the step, in beats
  function automatic int probe_step_beats(step_type_e kind);
    int latency;
    latency = chan.latency[probe_rank];
    if (kind == STEP_GATE) return gly_ref_pkg::gate_base(latency, chan.pre_beats);
    if (kind == STEP_LATENCY) return latency - 1;
    return latency;
  endfunction

  // expected outcome of one stopped run
  task automatic probe_check_run(string what, probe_stop_e how, step_type_e kind, bit settle,
                                 bit strict, longint unsigned start_done);
    int entries[PROG_ENTRIES];
    int stopped;
    int stop_status;
    int last_entry;
    bit [31:0] status;
    bit [31:0] irq;
    bit [31:0] fail_info;
    handoff_codes_t applied;
    longint unsigned stop_rel;
    bit keep;
    bit restore;
    int from_start;
    int from_final;
    bit in_settle;

    probe_status(entries, status, irq, fail_info);
    stop_status = (how == PROBE_ABORT) ? int'(SST_ABORTED) : int'(SST_TIMEOUT);
    last_entry = settle ? 0 : 1;
    stopped = -1;
    for (int e = 0; e <= last_entry; e++) if (entries[e] == stop_status) stopped = e;
    if (status[0] || status[4])
      tb_error($sformatf("%s: STATUS 0x%08h after cleanup", what, status));
    for (int e = last_entry + 1; e < PROG_ENTRIES; e++)
      if (entries[e] != 0) tb_error($sformatf("%s: entry %0d has status %0d", what, e, entries[e]));

    // where the stop fell, and the statuses around it
    if (how == PROBE_TIMEOUT && int'(status[22:20]) != int'(SST_TIMEOUT)) begin
      // the bound outlasted the program
      for (int e = 0; e <= last_entry; e++)
        if (entries[e] != int'(SST_OK))
          tb_error($sformatf("%s: no timeout, entry %0d status %0d", what, e, entries[e]));
      if (irq[3]) tb_error($sformatf("%s: IRQ_STATUS 0x%03h with TIMEOUT and no step timed out",
                                     what, irq));
      if (fix_presented.size() != probe_ref_accepted.size())
        tb_error($sformatf("%s: %0d commands, %0d without a stop", what, fix_presented.size(),
                           probe_ref_accepted.size()));
      return;
    end
    if (how == PROBE_ABORT && int'(status[22:20]) != int'(SST_ABORTED)) begin
      // before the first step, between steps or after the program, so nothing follows the stop
      if (stopped >= 0 || !(entries[0] inside {0, int'(SST_OK)}) ||
          (entries[0] == 0 && entries[1] != 0))
        tb_error($sformatf("%s: LAST_STATUS %0d with entry statuses %0d %0d", what, status[22:20],
                           entries[0], entries[1]));
      for (int i = 0; i < fix_presented.size(); i++) begin
        if (fix_presented[i].cycle > probe_stop) begin
          tb_error($sformatf("%s: no step stopped by the ABORT in clock %0d, then presented:%s",
                             what, probe_stop, probe_list(i)));
          break;
        end
      end
      if (!settle && entries[1] == 0 && !irq[4])
        tb_error($sformatf("%s: program ended before entry 1 without the ABORTED interrupt", what));
      return;
    end
    if (stopped < 0 && !settle) begin
      tb_error($sformatf("%s: LAST_STATUS %0d, no entry has it (%0d %0d)", what, status[22:20],
                         entries[0], entries[1]));
      return;
    end
    in_settle = settle && stopped < 0;
    for (int e = 0; e <= last_entry; e++) begin
      int expected;
      if (in_settle) expected = int'(SST_OK);
      else expected = (e < stopped) ? int'(SST_OK) : (e == stopped) ? stop_status : 0;
      if (entries[e] != expected)
        tb_error($sformatf("%s: entry %0d status %0d, expected %0d", what, e, entries[e], expected));
    end
    if (!irq[(how == PROBE_ABORT) ? 4 : 3])
      tb_error($sformatf("%s: IRQ_STATUS 0x%03h", what, irq));
    if (how == PROBE_ABORT && (ver_step_end_cycles.size() == 0 || ver_step_end_cycles[$] != probe_stop))
      tb_error($sformatf("%s: ABORT write completed in clock %0d, step ended in clock %0d", what,
                         probe_stop - 1, ver_step_end_cycles.size() > 0 ? ver_step_end_cycles[$] : 0));
    if (how == PROBE_TIMEOUT || in_settle) begin
      int step;
      step = in_settle ? int'(STEP_END) : int'((stopped == 0) ? STEP_TABLE : kind);
      if (int'(fail_info[15:12]) != step || int'(fail_info[11:10]) != probe_rank ||
          fail_info[7:0] != 8'h0)
        tb_error($sformatf("%s: FAIL_INFO 0x%04h, expected step %0d rank %0d item 0", what,
                           fail_info[15:0], step, probe_rank));
    end

    // what cleanup sent
    if (probe_req_last > probe_stop + PROBE_REQ_BOUND)
      tb_error($sformatf("%s: phyupd_req up in clock %0d, the step ended in clock %0d", what,
                         probe_req_last, probe_stop));
    if (in_settle || stopped == 0) begin
      probe_exit_cmds.delete();
      probe_exit_gaps.delete();
      probe_exit_waits = 0;
      probe_exit_trail = 0;
    end else probe_exit_of(1);
    probe_find_marks(start_done);
    if (in_settle || stopped == 0) begin
      probe_exit_from = -1;
      probe_osc_from = -1;
    end
    if (kind != STEP_WRITE_EYE) probe_osc_from = -1;
    probe_check_tail(what);
    if (training[probe_rank] || level_mode[probe_rank] != 2'(LEVEL_OFF) || ver_row_open[probe_rank])
      tb_error($sformatf("%s: rank %0d left with pattern mode %0d, leveling %0d, row open %0d", what,
                         probe_rank, training[probe_rank], level_mode[probe_rank],
                         ver_row_open[probe_rank]));

    // codes back at the step's start, or the final codes when the body had ended
    if (settle || kind == STEP_TABLE) return;
    if (status[2]) ver_apply();
    handoff_take(applied);
    from_start = handoff_moved(probe_preset_codes, applied);
    if (kind inside {STEP_READ_EYE, STEP_WRITE_EYE}) probe_result_misses(kind, applied, from_final);
    else from_final = handoff_moved(probe_ref_codes, applied);
    stop_rel = probe_stop - start_done;
    restore = stopped == 0 || kind == STEP_LATENCY || stop_rel < probe_ref_compare;
    keep = strict && stopped == 1 && kind != STEP_LATENCY && stop_rel >= probe_ref_final;
    if (restore && from_start != 0)
      tb_error($sformatf("%s: stop %0d clocks after START, before the last compare at %0d, %0d codes away from the step's start",
                         what, stop_rel, probe_ref_compare, from_start));
    else if (keep && from_final != 0)
      tb_error($sformatf("%s: stop %0d clocks after START, at or after the final window request at %0d, %0d codes away from the final codes or results",
                         what, stop_rel, probe_ref_final, from_final));
    else if (from_start != 0 && from_final != 0)
      tb_error($sformatf("%s: stop %0d clocks after START, %0d codes away from the step's start and %0d from its final codes",
                         what, stop_rel, from_start, from_final));
  endtask

  // Lanes of an eye step whose code is not its result, the centre of a centred
  // lane or the start code of a failed one. Lanes outside their eye show random
  // bits that can pass a position, so the final codes can differ from run to run.
  task automatic probe_result_misses(step_type_e kind, handoff_codes_t applied, output int misses);
    int left;
    int right;
    int centre;
    int status;
    int code;
    int start_code;
    int written;
    misses = 0;
    written = 0;
    for (int l = 0; l < LANES; l++) begin
      ver_result(probe_rank, (kind == STEP_WRITE_EYE) ? 1 : 0, l, left, right, centre, status);
      code = (kind == STEP_WRITE_EYE) ? applied.wr[probe_rank][l] : applied.rd[probe_rank][l];
      start_code = (kind == STEP_WRITE_EYE) ? probe_preset_codes.wr[probe_rank][l] :
          probe_preset_codes.rd[probe_rank][l];
      if (status != gly_ref_pkg::RES_NONE) written++;
      if (status == gly_ref_pkg::RES_CENTRED && code == centre) continue;
      if (status == gly_ref_pkg::RES_FAILED && code == start_code) continue;
      misses++;
    end
    if (written == 0) misses = LANES;
  endtask

  // reference run without a stop, which fixes the timeline of the ready port
  task automatic probe_reference(step_type_e kind, bit settle, string name);
    longint unsigned start_done;
    longint unsigned idle;
    longint unsigned last_traffic;
    int beats;

    probe_run(PROBE_NONE, 0, settle, {name, " reference"}, start_done, idle);
    probe_ref_ends.delete();
    foreach (ver_step_end_cycles[i]) probe_ref_ends.push_back(ver_step_end_cycles[i] - start_done);
    probe_ref_idle = idle - start_done;
    probe_ref_accepted = fix_accepted;
    ver_expect_status(probe_rank, 0, int'(SST_OK), name);
    if (!settle) ver_expect_status(probe_rank, 1, int'(SST_OK), name);
    handoff_take(probe_ref_codes);

    // last compare of the body, the final window request and the exit range
    beats = probe_step_beats(kind);
    last_traffic = 0;
    probe_ref_exit = probe_ref_idle;
    probe_ref_compare = probe_ref_idle;
    foreach (fix_accepted[i]) begin
      if (probe_is_mark(fix_accepted[i]) && fix_accepted[i].cycle > start_done + probe_ref_ends[0]) begin
        probe_ref_exit = fix_presented[i].cycle - start_done;
        break;
      end
      if (!probe_is_traffic(fix_accepted[i])) continue;
      last_traffic = fix_accepted[i].cycle - start_done;
      probe_ref_compare = last_traffic;
      if (probe_is_read(fix_accepted[i]))
        probe_ref_compare = last_traffic + longint'(beats / BEATS + STOP_COMPARE_CLOCKS);
    end
    probe_ref_final = probe_ref_exit;
    foreach (probe_rises[i]) begin
      if (probe_rises[i] - start_done >= probe_ref_compare) begin
        if (probe_rises[i] - start_done < probe_ref_final) probe_ref_final = probe_rises[i] - start_done;
        break;
      end
    end
    $display("%s reference: step ends at %p, last traffic %0d, last compare %0d, final window %0d, exit range %0d, idle %0d clocks after START, %0d commands",
             name, probe_ref_ends, last_traffic, probe_ref_compare, probe_ref_final, probe_ref_exit,
             probe_ref_idle, probe_ref_accepted.size());
  endtask

  localparam int PROBE_MIDDLE = 4;
  localparam int PROBE_BUDGET = 600_000;
  localparam int PROBE_RUN_COST = 300;

  // Stop clocks to probe, in clocks from the START write, taken in order of
  // priority until their clocks would pass the budget: the start of the program,
  // the exit range and the clocks after it, the final window request and the
  // last compare, every fourth clock to the end, a few between, then the rest.
  function automatic void probe_offsets(int dense_to, output int stops[$]);
    int wanted[$];
    int seen[int];
    int spent;
    int last;
    last = int'(probe_ref_idle) + 3;
    for (int s = 1; s <= dense_to; s++) wanted.push_back(s);
    for (int s = int'(probe_ref_exit) - 2; s <= int'(probe_ref_exit) + 12; s++) wanted.push_back(s);
    wanted.push_back(int'(probe_ref_final));
    wanted.push_back(int'(probe_ref_compare));
    for (int s = int'(probe_ref_exit) + 16; s <= last; s += 4) wanted.push_back(s);
    wanted.push_back(last);
    for (int k = 1; k <= PROBE_MIDDLE; k++)
      wanted.push_back(dense_to + k * (int'(probe_ref_compare) - dense_to) / (PROBE_MIDDLE + 1));
    for (int d = 1; d <= 10; d++) begin
      wanted.push_back(int'(probe_ref_final) - d);
      wanted.push_back(int'(probe_ref_final) + d);
      wanted.push_back(int'(probe_ref_compare) - d);
      wanted.push_back(int'(probe_ref_compare) + d);
    end
    for (int s = int'(probe_ref_exit) + 13; s <= last; s++) wanted.push_back(s);
    spent = 0;
    foreach (wanted[i]) begin
      if (wanted[i] < 1 || wanted[i] > last || seen.exists(wanted[i])) continue;
      if (spent + wanted[i] + PROBE_RUN_COST > PROBE_BUDGET) continue;
      seen[wanted[i]] = 1;
      spent += wanted[i] + PROBE_RUN_COST;
    end
    stops.delete();
    foreach (seen[s]) stops.push_back(s);
  endfunction

  localparam int PROBE_PRESSED = 6;

  task automatic t_stop_probe(string name, step_type_e kind, bit settle);
    gly_rng pick;
    int stops[$];
    int dense_to;
    int lead;
    int offset;
    int runs;
    int first_step_rel;
    longint unsigned start_done;
    longint unsigned idle;
    string what;

    pick = new(longint'(seed) * 83 + longint'(kind));
    probe_rank = 0;
    chan.fb_noise = 0;
    probe_start_watch();
    probe_quiet();
    probe_step_setup(kind, settle);
    ver_load_cfg();
    probe_preset();
    probe_compare_beats = probe_step_beats(kind);
    probe_osc_cmds.delete();
    if (kind == STEP_WRITE_EYE && !settle) begin
      probe_entry_t reads[$];
      void'(ver_cfg.table_commands(ver_cfg.osc_start_idx, ver_cfg.osc_start_cnt, probe_osc_cmds));
      void'(ver_cfg.table_commands(ver_cfg.osc_read_idx, ver_cfg.osc_read_cnt, reads));
      probe_osc_cmds = {probe_osc_cmds, reads};
    end
    probe_tails = 0;
    probe_reruns = 0;
    probe_open_rows = 0;
    probe_either = 0;
    probe_osc_late = 0;

    probe_reference(kind, settle, name);
    probe_restore();
    dense_to = (probe_ref_idle < 600) ? int'(probe_ref_idle) + 3 : int'(probe_ref_ends[0]) + 160;
    probe_offsets(dense_to, stops);
    first_step_rel = int'(probe_ref_ends[0]);
    runs = 0;

    // the first run measures the clocks from the offset to the stop
    lead = -1;
    foreach (stops[i]) begin
      offset = (lead < 0) ? 0 : stops[i] - lead;
      if (offset < 0) continue;
      what = $sformatf("%s ABORT offset %0d", name, offset);
      probe_run(PROBE_ABORT, offset, settle, what, start_done, idle);
      if (lead < 0) lead = int'(probe_stop - start_done) - offset;
      probe_check_run(what, PROBE_ABORT, kind, settle, 1, start_done);
      probe_restore();
      runs++;
    end

    // the same stop clocks by the step bound, counted from the step's first cycle
    foreach (stops[i]) begin
      int bound;
      bound = (stops[i] <= first_step_rel) ? stops[i] : stops[i] - first_step_rel;
      if (stops[i] > first_step_rel && bound <= first_step_rel) continue;
      what = $sformatf("%s STEP_TIMEOUT %0d", name, bound);
      probe_run(PROBE_TIMEOUT, bound, settle, what, start_done, idle);
      probe_check_run(what, PROBE_TIMEOUT, kind, settle, 1, start_done);
      probe_restore();
      runs++;
    end

    // backpressure, refresh and late grants
    for (int k = 0; k < PROBE_PRESSED; k++) begin
      bit by_abort;
      by_abort = (k % 2) == 0;
      offset = (k < PROBE_PRESSED / 2) ? pick.range(1, dense_to) : pick.range(1, int'(probe_ref_idle));
      what = $sformatf("%s %s %0d with backpressure", name, by_abort ? "ABORT offset" : "STEP_TIMEOUT",
                       offset);
      ver_backpressure();
      probe_run(by_abort ? PROBE_ABORT : PROBE_TIMEOUT, offset, settle, what, start_done, idle);
      probe_quiet();
      probe_check_run(what, by_abort ? PROBE_ABORT : PROBE_TIMEOUT, kind, settle, 0, start_done);
      probe_restore();
      runs++;
    end
    ver_note = $sformatf("%0d stopped runs, %0d stop clocks from 1 to %0d after START, %0d tails checked, %0d with a precharge, %0d with the exit range sent by cleanup, %0d in a clock that the specification leaves open, %0d with a measurement begun before its first command",
                         runs, stops.size(), probe_ref_idle + 3, probe_tails, probe_open_rows,
                         probe_reruns, probe_either, probe_osc_late);
  endtask

  // exit ranges of several shapes, with the stop around every acceptance

  localparam int EXIT_SHAPES = 7;

  function automatic void exit_shape(int shape, output probe_entry_t entries[$]);
    probe_entry_t mark;
    mark = probe_entry(CMD_MRW, .mr_addr(PROBE_MARK_MR), .mr_data(PROBE_MARK_DATA));
    case (shape)
      0: entries = '{mark};
      1: entries = '{mark, probe_entry(CMD_MRW, .mr_addr(PROBE_SPARE_MR), .mr_data('h11))};
      2: entries = '{probe_entry(CMD_MRW, .delay(3), .mr_addr(PROBE_MARK_MR), .mr_data(PROBE_MARK_DATA)),
                     probe_entry(CMD_MRR, .delay(2), .mr_addr(PROBE_SPARE_MR), .mrr_slot(1)),
                     probe_entry(CMD_MRW, .mr_addr(62), .mr_data('h22))};
      3: entries = '{probe_entry(CMD_ACT, .delay(2), .row(PROBE_ROW), .bank(PROBE_BANK)),
                     probe_entry(CMD_RD, .delay(1), .col(PROBE_COL), .bank(PROBE_BANK)),
                     probe_entry(CMD_WR, .col(PROBE_COL + 16), .bank(PROBE_BANK)),
                     probe_entry(CMD_PRE, .delay(4), .bank(PROBE_BANK))};
      4: entries = '{probe_entry(CMD_MRW, .delay(1), .mr_addr(PROBE_MARK_MR), .mr_data(PROBE_MARK_DATA)),
                     probe_entry(CMD_WAIT, .delay(5))};
      5: entries = '{probe_entry(CMD_WAIT, .delay(3)),
                     probe_entry(CMD_ACT, .row(PROBE_ROW), .bank(PROBE_BANK)),
                     probe_entry(CMD_PRE, .bank(PROBE_BANK)),
                     probe_entry(CMD_WAIT, .delay(2)),
                     probe_entry(CMD_MRW, .delay(2), .mr_addr(PROBE_SPARE_MR), .mr_data('h33))};
      default: entries = '{probe_entry(CMD_ACT, .row(PROBE_ROW + 1), .bank(PROBE_BANK)),
                           probe_entry(CMD_RD, .col(PROBE_COL), .bank(PROBE_BANK)),
                           probe_entry(CMD_PRE, .bank(PROBE_BANK)),
                           probe_entry(CMD_WAIT, .delay(4))};
    endcase
  endfunction

  // one run of a single table step: status, then what cleanup sent
  task automatic exit_check(string what, probe_stop_e how, longint unsigned start_done);
    int entries[PROG_ENTRIES];
    bit [31:0] status;
    bit [31:0] irq;
    bit [31:0] fail_info;
    int stop_status;
    stop_status = (how == PROBE_ABORT) ? int'(SST_ABORTED) : int'(SST_TIMEOUT);
    probe_status(entries, status, irq, fail_info);
    if (status[0] || status[4]) tb_error($sformatf("%s: STATUS 0x%08h after cleanup", what, status));
    if (entries[0] == stop_status) begin
      if (ver_step_end_cycles.size() == 0 || ver_step_end_cycles[$] != probe_stop)
        tb_error($sformatf("%s: stop in clock %0d, step ended in clock %0d", what, probe_stop,
                           ver_step_end_cycles.size() > 0 ? ver_step_end_cycles[$] : 0));
      probe_exit_from = (fix_presented.size() > 2) ? 2 : -1;
      probe_check_tail(what);
    end else begin
      if (entries[0] != int'(SST_OK) && entries[0] != 0)
        tb_error($sformatf("%s: entry 0 status %0d", what, entries[0]));
      if (how == PROBE_TIMEOUT && entries[0] != int'(SST_OK))
        tb_error($sformatf("%s: no timeout and entry 0 status %0d", what, entries[0]));
      if (how == PROBE_ABORT) begin
        for (int i = 0; i < fix_presented.size(); i++) begin
          if (fix_presented[i].cycle > probe_stop) begin
            tb_error($sformatf("%s: entry 0 status %0d with the stop in clock %0d, then presented:%s",
                               what, entries[0], probe_stop, probe_list(i)));
            break;
          end
        end
      end
    end
    if (ver_row_open[0] || training[0] || level_mode[0] != 2'(LEVEL_OFF))
      tb_error($sformatf("%s: rank 0 left with row open %0d, pattern mode %0d, leveling %0d", what,
                         ver_row_open[0], training[0], level_mode[0]));
  endtask

  task automatic t_exit_range_probe();
    gly_rng pick;
    probe_entry_t entries[$];
    longint unsigned start_done;
    longint unsigned idle;
    int lead;
    int offset;
    int runs;
    int length;
    string what;

    pick = new(longint'(seed) * 89 + 1);
    probe_rank = 0;
    probe_start_watch();
    probe_quiet();
    ver_setup(.n(4));
    probe_preset();
    probe_compare_beats = chan.latency[0];
    probe_tails = 0;
    probe_reruns = 0;
    probe_open_rows = 0;
    probe_either = 0;
    runs = 0;
    entries = '{probe_entry(CMD_PRE, .delay(2), .pre_all(1), .bank(31), .col('h400)),
                probe_entry(CMD_MRW, .delay(3), .mr_addr(63), .mr_data('h44))};
    probe_write_range(PROBE_BODY, entries);
    probe_program_end(1);

    for (int shape = 0; shape < EXIT_SHAPES; shape++) begin
      exit_shape(shape, entries);
      probe_write_range(PROBE_EXIT, entries);
      probe_prog_entry(0, STEP_TABLE, '{PROBE_BODY, 2}, range_none, '{PROBE_EXIT, entries.size()});
      ver_load_cfg();
      probe_exit_of(0);
      probe_osc_from = -1;

      probe_run(PROBE_NONE, 0, 0, $sformatf("exit_range_probe shape %0d reference", shape),
                start_done, idle);
      ver_expect_status(0, 0, int'(SST_OK), "exit_range_probe reference");
      length = int'(idle - start_done);
      $display("exit_range_probe shape %0d: %0d commands, idle %0d clocks after START:%s", shape,
               fix_presented.size(), length, probe_list(0));

      // every stop clock up to the end of the program, by ABORT and by the bound
      lead = -1;
      for (int stop = 1; stop <= length + 3; stop++) begin
        offset = (lead < 0) ? 0 : stop - lead;
        if (offset < 0) continue;
        what = $sformatf("exit_range_probe shape %0d ABORT offset %0d", shape, offset);
        probe_run(PROBE_ABORT, offset, 0, what, start_done, idle);
        if (lead < 0) lead = int'(probe_stop - start_done) - offset;
        exit_check(what, PROBE_ABORT, start_done);
        runs++;
      end
      for (int bound = 1; bound <= length; bound++) begin
        what = $sformatf("exit_range_probe shape %0d STEP_TIMEOUT %0d", shape, bound);
        probe_run(PROBE_TIMEOUT, bound, 0, what, start_done, idle);
        exit_check(what, PROBE_TIMEOUT, start_done);
        runs++;
      end
      for (int k = 0; k < 4; k++) begin
        offset = pick.range(0, length);
        what = $sformatf("exit_range_probe shape %0d ABORT offset %0d with backpressure", shape,
                         offset);
        ver_backpressure();
        probe_run(PROBE_ABORT, offset, 0, what, start_done, idle);
        probe_quiet();
        exit_check(what, PROBE_ABORT, start_done);
        runs++;
      end
    end
    ver_note = $sformatf("%0d exit range shapes, %0d stopped runs, %0d tails checked, %0d with a precharge, %0d with the exit range sent by cleanup, %0d in a clock that the specification leaves open",
                         EXIT_SHAPES, runs, probe_tails, probe_open_rows, probe_reruns,
                         probe_either);
  endtask
