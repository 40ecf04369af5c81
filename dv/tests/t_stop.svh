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
