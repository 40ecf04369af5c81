  // precharge of a stopped job

  localparam int STOP_TABLE_START = 16;
  localparam int STOP_BANK = 5;
  localparam int STOP_ROW = 'h2A5;
  localparam int STOP_COL = 'h400;
  // a read is compared three clocks after the clock of its due beat
  localparam int STOP_COMPARE_CLOCKS = 3;

  // table entries with their WAIT, matched on the port by kind, row and column
  int stop_entry_kind[$];
  int stop_entry_row[$];
  int stop_entry_col[$];
  int stop_entry_wait[$];

  // port record
  bit stop_watch_on = 0;
  bit stop_held_q;
  bit stop_row_open;
  int stop_open_rank;
  int stop_open_bank;
  longint unsigned stop_last_accept;
  int stop_last_wait;
  longint unsigned stop_compared;
  bit stop_pending;
  bit stop_trk;
  bit stop_presented;
  longint unsigned stop_seen;
  int stop_traffic;
  int stop_row_commands;

  // results
  int stop_stops;
  int stop_checks;
  int stop_wait_held;
  int stop_read_held;
  int stop_misses;

  function automatic int stop_wait_of(int kind, int row, int col);
    foreach (stop_entry_kind[i]) begin
      if (kind == stop_entry_kind[i] && (kind != int'(CMD_ACT) || row == stop_entry_row[i]) &&
          (!(kind inside {int'(CMD_RD), int'(CMD_WR)}) || col == stop_entry_col[i]) &&
          (kind != int'(CMD_PRE) || col == stop_entry_col[i]))
        return stop_entry_wait[i];
    end
    return 0;
  endfunction

  function automatic void stop_sample();
    bit stop_now;
    bit busy_now;
    longint unsigned floor_wait;
    longint unsigned floor_read;
    int rank;

    // a job that is stopped ends without presenting more than its precharge
    stop_now = (dut.job_seq.stop && dut.job_seq.busy) || (dut.job_trk.stop && dut.job_trk.busy);
    if (!stop_pending && stop_now) begin
      stop_pending = 1;
      stop_trk = dut.job_trk.busy;
      stop_seen = cycle;
      stop_presented = 0;
      stop_stops++;
    end

    if (cmd_valid && !stop_held_q && stop_pending && cycle > stop_seen) begin
      floor_wait = stop_last_accept + 1 + longint'(stop_last_wait);
      floor_read = stop_compared + 1;
      if (stop_presented) begin
        tb_error($sformatf("stop: second command (type %0d) presented by a stopped job at %0d",
                           cmd_type, cycle));
        stop_misses++;
      end else if (!stop_row_open || cmd_type != CMD_PRE || int'(cmd_rank) != stop_open_rank ||
                   int'(cmd_bank) != stop_open_bank) begin
        tb_error($sformatf("stop: command type %0d to %0d/%0d presented at %0d, open row %0d at %0d/%0d",
                           cmd_type, cmd_rank, cmd_bank, cycle, stop_row_open, stop_open_rank,
                           stop_open_bank));
        stop_misses++;
      end else begin
        stop_checks++;
        if (floor_wait > stop_seen + 1) stop_wait_held++;
        if (floor_read > stop_seen + 1) stop_read_held++;
        if (cycle < floor_wait) begin
          tb_error($sformatf("stop: precharge presented at %0d, the WAIT %0d of the command accepted at %0d ends at %0d",
                             cycle, stop_last_wait, stop_last_accept, floor_wait));
          stop_misses++;
        end
        if (cycle < floor_read) begin
          tb_error($sformatf("stop: precharge presented at %0d, the last read is compared at %0d",
                             cycle, stop_compared));
          stop_misses++;
        end
      end
      stop_presented = 1;
    end

    if (cmd_valid && cmd_ready) begin
      rank = int'(cmd_rank);
      stop_last_accept = cycle;
      stop_last_wait = stop_wait_of(int'(cmd_type), int'(cmd_row), int'(cmd_col));
      if (cmd_type inside {CMD_RD, CMD_MRR}) begin
        stop_compared = cycle + longint'(chan.latency[rank] / BEATS) + longint'(STOP_COMPARE_CLOCKS);
      end
      if (cmd_type inside {CMD_ACT, CMD_RD, CMD_WR}) stop_traffic++;
      if (cmd_type inside {CMD_RD, CMD_WR}) stop_row_commands++;
      if (cmd_type == CMD_ACT) begin
        stop_row_commands = 0;
        stop_row_open = 1;
        stop_open_rank = rank;
        stop_open_bank = int'(cmd_bank);
      end else if (cmd_type == CMD_PRE && rank == stop_open_rank &&
                   (int'(cmd_bank) == stop_open_bank || is_precharge_all_port())) begin
        stop_row_open = 0;
      end
    end

    busy_now = stop_trk ? dut.job_trk.busy : dut.job_seq.busy;
    if (stop_pending && !busy_now) stop_pending = 0;
    stop_held_q = cmd_valid && !cmd_ready;
  endfunction

  function automatic bit is_precharge_all_port();
    return (cmd_bank == '1) && cmd_col[10];
  endfunction

  task automatic stop_watch();
    stop_held_q = 0;
    stop_row_open = 0;
    stop_last_accept = 0;
    stop_last_wait = 0;
    stop_compared = 0;
    stop_pending = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      if (stop_watch_on) stop_sample();
    end
  endtask

  task automatic stop_table_entry(int index, cmd_type_e kind, int delay, int row, int col, int bank);
    bit [15:0] addr;
    addr = REG_TABLE_BASE + 16'(16 * index);
    ver_write(addr, {16'h0, 8'(delay), 5'b0, 3'(kind)});
    ver_write(addr + 4, 32'(ROW_W'(row)));
    ver_write(addr + 8, {11'b0, 5'(bank), 5'b0, 11'(col)});
    if (kind != CMD_WAIT) begin
      stop_entry_kind.push_back(int'(kind));
      stop_entry_row.push_back(row);
      stop_entry_col.push_back(col);
      stop_entry_wait.push_back(delay);
    end
  endtask

  // a table step that opens a row and reads it with WAITs between the entries
  task automatic stop_table_setup();
    bit [31:0] word;
    stop_table_entry(STOP_TABLE_START + 0, CMD_ACT, 40, STOP_ROW, 0, STOP_BANK);
    stop_table_entry(STOP_TABLE_START + 1, CMD_RD, 30, 0, STOP_COL, STOP_BANK);
    stop_table_entry(STOP_TABLE_START + 2, CMD_RD, 25, 0, STOP_COL + 16, STOP_BANK);
    stop_table_entry(STOP_TABLE_START + 3, CMD_WAIT, 50, 0, 0, 0);
    stop_table_entry(STOP_TABLE_START + 4, CMD_RD, 70, 0, STOP_COL + 32, STOP_BANK);
    stop_table_entry(STOP_TABLE_START + 5, CMD_PRE, 0, 0, 0, STOP_BANK);
    word = '0;
    word[3:0] = 4'(STEP_TABLE);
    word[12:8] = 5'(STOP_TABLE_START);
    word[21:16] = 6'd6;
    ver_write(REG_PROG_BASE + 16'd8, word);
    ver_write(REG_PROG_BASE + 16'd12, 32'h0);
  endtask

  // One run, aborted once it has issued a number of training commands and
  // the open row has seen between first and last reads or writes.
  task automatic stop_run(string what, int rank, bit settle, int after, int first, int last,
                          int delay);
    bit [31:0] word;
    longint clocks;
    longint unsigned abort_cycle;
    longint unsigned from;
    int checks;

    checks = stop_checks;
    ver_load_cfg();
    ver_snapshot_codes();
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    stop_traffic = 0;
    track_ctrl(4'(1 << rank), settle, 0, 1);
    run_start_cycle = cycle;
    wait (dut.evt.busy);
    from = cycle;
    while (!(stop_traffic >= after && stop_row_open && stop_row_commands >= first &&
             stop_row_commands <= last) && dut.evt.busy && cycle - from < 200_000)
      @(posedge clk);
    if (!dut.evt.busy || cycle - from >= 200_000) begin
      tb_error($sformatf("%s: no open row after %0d training commands before the program ended",
                         what, after));
      ver_wait_idle(RUN_LIMIT, clocks);
      return;
    end
    wait_clocks(delay);
    ver_abort(abort_cycle);
    ver_wait_idle(RUN_LIMIT, clocks);

    ver_read(REG_STATUS, word);
    if (word[4] || word[22:20] != 3'(SST_ABORTED))
      tb_error($sformatf("%s: STATUS 0x%08h after the ABORT, expected LAST_STATUS ABORTED", what,
                         word));
    if (stop_row_open || ver_row_open[rank])
      tb_error($sformatf("%s: rank %0d row left open", what, rank));
    $display("stop %s: rank %0d, ABORT %0d clocks after %0d commands, %0d precharges checked",
             what, rank, delay, stop_traffic, stop_checks - checks);
  endtask

  task automatic t_stop_precharge();
    gly_rng pick;
    gly_step_list_t steps;
    int checks;
    int wait_held;
    int read_held;
    int rank;

    pick = new(longint'(seed) * 59 + 3);
    chan.randomize_target(1.0, 3.0, 0.4, 0.6, 3);
    chan.strict_rows = 1;
    ver_write_setup();
    track_params(.rounds(8));
    fork
      stop_watch();
    join_none
    stop_watch_on = 1;

    // table step, stopped inside the WAITs that follow its ACT and reads
    steps = '{STEP_TABLE, STEP_TABLE};
    ver_program(steps);
    stop_table_setup();
    for (int k = 1; k <= 4; k++) begin
      rank = k % RANKS;
      stop_run($sformatf("table %0d", k), rank, 0, k, 0, 3, pick.range(0, 6));
    end
    wait_held = stop_wait_held;
    if (stop_checks < 4 || wait_held < 4)
      tb_error($sformatf("stop_precharge: table step gave %0d precharges, %0d held by a WAIT",
                         stop_checks, wait_held));

    // read-eye traffic with rows, stopped with reads in flight
    ver_write(REG_TRAFFIC, {8'h0, 8'(MR_PAT_READ), 3'b0, 1'b1, 4'd2, 2'b0, 6'd32});
    steps = '{STEP_TABLE, STEP_READ_EYE};
    ver_program(steps);
    checks = stop_checks;
    read_held = stop_read_held;
    for (int k = 0; k < 3; k++) begin
      rank = (k + 1) % RANKS;
      stop_run($sformatf("read eye %0d", k), rank, 0, 40 * k + pick.range(1, 20), 2, 8,
               pick.range(0, 3));
    end
    if (stop_checks - checks < 3 || stop_read_held - read_held < 3)
      tb_error($sformatf("stop_precharge: read eye gave %0d precharges, %0d held by reads",
                         stop_checks - checks, stop_read_held - read_held));

    // write-eye traffic, stopped among the writes and among the reads
    steps = '{STEP_TABLE, STEP_WRITE_EYE};
    ver_program(steps);
    checks = stop_checks;
    for (int k = 0; k < 3; k++) begin
      rank = k % RANKS;
      stop_run($sformatf("write eye %0d", k), rank, 0, 30 * k + pick.range(1, 20), 2 + 18 * k,
               6 + 18 * k, pick.range(0, 3));
    end
    if (stop_checks - checks < 3)
      tb_error($sformatf("stop_precharge: write eye gave %0d precharges", stop_checks - checks));

    // settle votes of the tracking unit, stopped by an ABORT
    steps = '{STEP_TABLE};
    ver_program(steps);
    checks = stop_checks;
    read_held = stop_read_held;
    for (int k = 0; k < 3; k++) begin
      rank = (k + 1) % RANKS;
      stop_run($sformatf("settle %0d", k), rank, 1, 40 * k + pick.range(1, 20), 2, 8,
               pick.range(0, 3));
    end
    if (stop_checks - checks < 3 || stop_read_held - read_held < 3)
      tb_error($sformatf("stop_precharge: settle gave %0d precharges, %0d held by reads",
                         stop_checks - checks, stop_read_held - read_held));

    stop_watch_on = 0;
    ver_note = $sformatf("%0d stops, %0d precharges checked, %0d held by a WAIT, %0d by reads, %0d misses",
                         stop_stops, stop_checks, stop_wait_held, stop_read_held, stop_misses);
  endtask

  // tracking stop while a firmware request waits for a grant that never comes

  localparam int HOLD_OSC_START = 20;
  localparam int HOLD_BANK = 9;
  localparam int HOLD_ROW = 'h1C3;

  // oscillator ranges that open a row before the run code and close it after the counts
  task automatic stop_osc_row_ranges();
    bit [31:0] word;
    stop_table_entry(HOLD_OSC_START, CMD_ACT, 0, HOLD_ROW, 0, HOLD_BANK);
    for (int i = 0; i < 3; i++) begin
      for (int w = 0; w < 3; w++) begin
        ver_read(REG_TABLE_BASE + 16'(16 * (range_osc_start.start + i) + 4 * w), word);
        ver_write(REG_TABLE_BASE + 16'(16 * (HOLD_OSC_START + 1 + i) + 4 * w), word);
      end
    end
    stop_table_entry(HOLD_OSC_START + 4, CMD_PRE, 0, 0, 0, HOLD_BANK);
    word = '0;
    word[4:0] = 5'(HOLD_OSC_START);
    word[10:5] = 6'd2;
    word[20:16] = 5'(HOLD_OSC_START + 2);
    word[26:21] = 6'd3;
    ver_write(REG_TRK_RANGES, word);
  endtask

  bit hold_watch_on = 0;
  bit hold_acked;

  task automatic hold_ack_watch();
    hold_acked = 0;
    while (hold_watch_on) begin
      @(posedge clk);
      if (phyupd_req && phyupd_ack) hold_acked = 1;
    end
  endtask

  task automatic t_stop_apply_withheld();
    longint clocks;
    longint stop_clocks;
    gly_step_list_t steps;
    bit [31:0] word;
    bit [31:0] irq_word;
    bit err;
    int code;
    longint unsigned from;
    longint unsigned setup_at;
    longint unsigned stop_at;
    longint unsigned late_request;
    longint unsigned ended_at;
    longint unsigned raised_at;
    bit request_at_stop;

    track_channel(80, 1);
    ver_backpressure();
    track_setup();
    track_start_watch();
    track_train("stop_apply_withheld", clocks);
    track_age_on = 0;
    track_stop("stop_apply_withheld", stop_clocks);
    track_controller(0);
    stop_osc_row_ranges();
    fork
      stop_watch();
    join_none
    stop_watch_on = 1;

    // firmware request open across the start of tracking
    ctrl.withhold_grant = 1;
    code = int'({wdqs_coarse[0][0], wdqs_fine[0][0]}) + 1;
    ver_code_write(0, CODE_WDQS, 0, code);
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    ver_read(REG_CTRL, word);
    ver_write(REG_CTRL, (word & ~32'hF) | 32'h4);
    for (int i = 0; i < 200 && !phyupd_req; i++) @(posedge clk);
    if (!phyupd_req || phyupd_type != 2'd2)
      tb_error($sformatf("stop_apply_withheld: no firmware request after APPLY (req %0d type %0d)",
                         phyupd_req, phyupd_type));
    steps = '{};
    ver_program(steps);
    track_ctrl(ALL_RANKS, 0, 1, 1);
    from = cycle;
    do begin
      wait_clocks(16);
      ver_read(REG_STATUS, word);
    end while (!word[1] && cycle - from < 20_000);
    if (!word[1]) tb_error("stop_apply_withheld: tracking did not start");

    // Grants are held until tracking targets lie more than two steps away, so
    // that the limited firmware window leaves the APPLY pending.
    track_mirror_reset();
    track_ramp(1.0 / 1000.0, 0.0);
    from = cycle;
    while (cycle - from < APPLY_LIMIT_HOLD && track_far_targets() < LANES / 4) wait_clocks(16);
    if (track_far_targets() == 0)
      tb_error("stop_apply_withheld: no tracking target more than two steps from its code");

    // grants return until an oscillator job has opened its row
    ctrl.withhold_grant = 0;
    from = cycle;
    while (!(phyupd_req && phyupd_ack) && cycle - from < 20_000) @(posedge clk);
    while (phyupd_req && cycle - from < 40_000) @(posedge clk);
    from = cycle;
    while (!(stop_row_open && stop_open_bank == HOLD_BANK) && cycle - from < 100_000)
      @(posedge clk);
    if (!stop_row_open) begin
      tb_error("stop_apply_withheld: no oscillator job opened its row within 100,000 clocks");
      stop_watch_on = 0;
      return;
    end

    // no grant from here on, and the stop
    ctrl.withhold_grant = 1;
    hold_watch_on = 1;
    fork
      hold_ack_watch();
    join_none
    request_at_stop = phyupd_req;
    ver_apb_timed(1'b1, REG_CTRL, {20'h0, 4'(ALL_RANKS), 8'h0}, word, err, setup_at, stop_at);
    if (err) tb_error("stop_apply_withheld: the write that clears TRK_EN was refused");

    // the request is down from the second clock after the write until the stop has completed
    late_request = 0;
    while (dut.evt.tracking && cycle - stop_at < longint'(TRACK_STOP_BOUND)) begin
      @(posedge clk);
      if (phyupd_req && cycle >= stop_at + 2 && late_request == 0) late_request = cycle;
    end
    hold_watch_on = 0;
    ended_at = dut.evt.tracking ? 0 : cycle;
    ver_read(REG_IRQ_STATUS, irq_word);
    if (irq_word[8])
      tb_error("stop_apply_withheld: APPLY_DONE set at the stop, so the stop met no pending CTRL.APPLY");
    if (ended_at == 0)
      tb_error($sformatf("stop_apply_withheld: STATUS.TRACKING still set %0d clocks after TRK_EN was cleared, row %s, phyupd_req %0d type %0d",
                         TRACK_STOP_BOUND, stop_row_open ? "open" : "closed", phyupd_req,
                         phyupd_type));
    else if (stop_row_open)
      tb_error("stop_apply_withheld: tracking stopped with the row of its job open");
    if (late_request != 0 && !hold_acked)
      tb_error($sformatf("stop_apply_withheld: phyupd_req up in clock %0d, the write that clears TRK_EN completed in clock %0d and the stop %s",
                         late_request, stop_at, ended_at == 0 ? "has not completed" : $sformatf(
                         "completed in clock %0d", ended_at)));

    // the firmware request again once the stop has completed
    raised_at = 0;
    if (ended_at != 0) begin
      from = cycle;
      while (!phyupd_req && cycle - from < 2000) @(posedge clk);
      if (phyupd_req && phyupd_type == 2'd2) raised_at = cycle;
      else
        tb_error($sformatf("stop_apply_withheld: no firmware request within 2,000 clocks of the stop (req %0d type %0d)",
                           phyupd_req, phyupd_type));
    end

    // grants back: the stop completes and nothing is left pending
    ctrl.withhold_grant = 0;
    from = cycle;
    while (dut.evt.tracking && cycle - from < longint'(TRACK_STOP_BOUND)) @(posedge clk);
    ver_read(REG_STATUS, word);
    if (word[1]) tb_error("stop_apply_withheld: STATUS.TRACKING still set after grants returned");
    if (stop_row_open) tb_error("stop_apply_withheld: row still open after the stop");
    from = cycle;
    do begin
      wait_clocks(16);
      ver_read(REG_IRQ_STATUS, word);
    end while (!word[8] && cycle - from < 200_000);
    if (!word[8]) tb_error("stop_apply_withheld: APPLY_DONE not set after grants returned");
    if (int'({wdqs_coarse[0][0], wdqs_fine[0][0]}) != code)
      tb_error($sformatf("stop_apply_withheld: write DQS code %0d after the windows, written %0d",
                         int'({wdqs_coarse[0][0], wdqs_fine[0][0]}), code));
    ver_read(REG_STATUS, word);
    if (word[2]) tb_error("stop_apply_withheld: STATUS.DIRTY still set after APPLY_DONE");
    stop_watch_on = 0;
    ver_note = $sformatf("firmware request %0d at the stop write (clock %0d), stop %s, request again %0d clocks after it, %0d precharges checked",
                         request_at_stop, stop_at, ended_at == 0 ? $sformatf(
                         "not complete after %0d clocks", TRACK_STOP_BOUND) : $sformatf(
                         "complete after %0d clocks", ended_at - stop_at),
                         raised_at == 0 ? -1 : longint'(raised_at - ended_at), stop_checks);
  endtask
