  localparam int RESTART_CLEAR_DELAY = 8;
  localparam int RESTART_QUIET_CLOCKS = 2000;
  localparam int RESTART_LIMIT = 200_000;
  localparam int RESTART_TRACK_CLOCKS = 40_000;
  localparam int RESTART_SHORT_CLOCKS = 24_000;
  localparam int RESTART_SETTLE_READS = 192;
  localparam real RESTART_SETTLE_SHIFT = 3.0;
  localparam int RESTART_TRIES = 8;
  localparam int RESTART_CLEANUP_BOUND = 4096 + 64;
  localparam bit [31:0] RESTART_TRK_BITS = 32'h0000_000F;

  // port events since the last mark
  bit restart_watch_running = 0;
  bit restart_record_settle = 0;
  longint unsigned restart_mark = 0;
  int restart_rises[4];
  int restart_windows[4];
  int restart_presented = 0;
  int restart_settle_reads = 0;
  int restart_untracked = 0;
  longint unsigned restart_osc_runs[$];
  longint unsigned restart_osc_reads[$];
  longint unsigned restart_first_read = 0;
  longint unsigned restart_busy_rise = 0;
  longint unsigned restart_busy_fall = 0;
  longint unsigned restart_tracking_fall = 0;
  longint unsigned restart_request_fall = 0;
  longint unsigned restart_shadow_last = 0;
  int restart_count_reads = 0;
  longint unsigned restart_count_last = 0;
  longint unsigned restart_count_at_rise = 0;

  // the same events up to the fall of STATUS.BUSY
  int restart_handoff_rises[4];
  int restart_handoff_windows[4];
  int restart_handoff_runs = 0;

  function automatic void restart_mark_now();
    restart_mark = cycle;
    for (int t = 0; t < 4; t++) begin
      restart_rises[t] = 0;
      restart_windows[t] = 0;
      restart_handoff_rises[t] = 0;
      restart_handoff_windows[t] = 0;
    end
    restart_presented = 0;
    restart_settle_reads = 0;
    restart_osc_runs.delete();
    restart_osc_reads.delete();
    restart_first_read = 0;
    restart_busy_rise = 0;
    restart_busy_fall = 0;
    restart_tracking_fall = 0;
    restart_request_fall = 0;
    restart_handoff_runs = 0;
  endfunction

  function automatic bit restart_pattern_read();
    if (ver_cfg.pat_rd) return cmd_type == CMD_RD;
    return cmd_type == CMD_MRR && int'(cmd_mr_addr) == ver_cfg.pat_mra;
  endfunction

  function automatic void restart_command();
    if (int'(cmd_rank) >= RANKS) return;
    if (cmd_type == CMD_MRW && int'(cmd_mr_addr) == MR_OSC_RUN) restart_osc_runs.push_back(cycle);
    if (cmd_type == CMD_MRR && int'(cmd_mr_addr) == MR_OSC_LSB) restart_count_reads++;
    if (cmd_type == CMD_MRR && int'(cmd_mr_addr) == MR_OSC_MSB) begin
      restart_osc_reads.push_back(cycle);
      restart_count_last = cycle;
    end
    if (restart_pattern_read()) begin
      restart_settle_reads++;
      if (restart_first_read == 0) restart_first_read = cycle;
    end
  endfunction

  function automatic void restart_handoff_snapshot();
    restart_busy_fall = cycle;
    restart_handoff_rises = restart_rises;
    restart_handoff_windows = restart_windows;
    restart_handoff_runs = restart_osc_runs.size();
    if (restart_record_settle) handoff_recording = 0;
    restart_record_settle = 0;
  endfunction

  task automatic restart_watch();
    bit request_q;
    bit window_q;
    bit busy_q;
    bit tracking_q;
    bit shadow_q;
    request_q = 0;
    window_q = 0;
    busy_q = 0;
    tracking_q = 0;
    shadow_q = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        request_q = 0;
        window_q = 0;
        continue;
      end
      if (phyupd_req && !request_q) restart_rises[phyupd_type]++;
      if (!phyupd_req && request_q && restart_request_fall == 0) restart_request_fall = cycle;
      if (phyupd_req && phyupd_ack && !window_q) restart_windows[phyupd_type]++;

      // STATUS.TRACKING stays up while a tracking window is open
      if (phyupd_req && phyupd_ack && phyupd_type == 2'd1 && !dut.evt.tracking) begin
        restart_untracked++;
        if (restart_untracked <= 4)
          tb_error("tracking window open with STATUS.TRACKING 0");
      end

      if (cmd_valid) restart_presented++;
      if (cmd_valid && cmd_ready) restart_command();
      if (dut.shw_trk.valid && !shadow_q) restart_shadow_last = cycle;
      if (dut.evt.busy && !busy_q && restart_busy_rise == 0) begin
        restart_busy_rise = cycle;
        restart_count_at_rise = restart_count_last;
      end
      if (!dut.evt.busy && busy_q && restart_busy_rise != 0) restart_handoff_snapshot();
      if (!dut.evt.tracking && tracking_q && restart_tracking_fall == 0)
        restart_tracking_fall = cycle;
      request_q = phyupd_req;
      window_q = phyupd_req && phyupd_ack;
      busy_q = dut.evt.busy;
      tracking_q = dut.evt.tracking;
      shadow_q = dut.shw_trk.valid;
    end
  endtask

  function automatic void restart_start_watch();
    restart_mark_now();
    if (restart_watch_running) return;
    restart_watch_running = 1;
    fork
      restart_watch();
    join_none
  endfunction

  function automatic int restart_sum(int counts[4]);
    return counts[0] + counts[1] + counts[2] + counts[3];
  endfunction

  // CTRL with the tracking bits replaced and no pulse bits
  task automatic restart_ctrl_bits(bit [31:0] bits, output bit [31:0] word);
    ver_read(REG_CTRL, word);
    word = (word & ~RESTART_TRK_BITS) | bits;
  endtask

  task automatic restart_set_trk(bit enable);
    bit [31:0] word;
    restart_ctrl_bits(enable ? 32'h8 : 32'h0, word);
    ver_write(REG_CTRL, word);
  endtask

  // Nothing may start by itself: no busy, no command and no request.
  task automatic restart_expect_quiet(string what);
    restart_mark_now();
    wait_clocks(RESTART_QUIET_CLOCKS);
    if (restart_busy_rise != 0 || restart_presented > 0 || restart_sum(restart_rises) > 0)
      tb_error($sformatf("%s: in %0d idle clocks STATUS.BUSY rose at %0d, %0d clocks with a command, %0d requests",
                         what, RESTART_QUIET_CLOCKS, restart_busy_rise, restart_presented,
                         restart_sum(restart_rises)));
  endtask

  // Settle needs a training window per round, and grants every 8,000 clocks
  // leave it behind the ramp, so the controller grants at once until hand-off.
  function automatic void restart_prompt_grants();
    ctrl.grant_period = 0;
    ctrl.grant_lead = 0;
  endfunction

  // Polls TRK_STATUS until STATUS.BUSY has risen and fallen again.
  task automatic restart_wait_handoff(string what, longint unsigned from, output bit settle_seen,
                                      output longint clocks);
    bit [31:0] word;
    settle_seen = 0;
    while (restart_busy_rise == 0 || restart_busy_fall <= restart_busy_rise) begin
      if (cycle - from > longint'(RESTART_LIMIT)) begin
        tb_error($sformatf("%s: no hand-off %0d clocks after TRK_EN was set (STATUS.BUSY rose at %0d)",
                           what, RESTART_LIMIT, restart_busy_rise));
        break;
      end
      ver_read(REG_TRK_STATUS, word);
      if (word[1:0] == 2'd2) settle_seen = 1;
      wait_clocks(16);
    end
    clocks = longint'(cycle - from);
  endtask

  task automatic restart_expect_handoff(string what, bit settle_seen);
    bit [31:0] word;
    int rounds;
    track_expect_handoff(what);
    ver_expect_irq(0, 1, $sformatf("%s PROG_DONE", what));
    ver_read(REG_TRK_STATUS, word);
    rounds = int'(word[15:8]);
    handoff_check_rounds(what, rounds);
    if (!settle_seen)
      tb_error($sformatf("%s: TRK_STATUS never read state 2 during the restart", what));
    if (restart_handoff_windows[0] == 0)
      tb_error($sformatf("%s: no training window before the hand-off", what));
    if (restart_handoff_rises[1] > 0 || restart_handoff_rises[2] > 0)
      tb_error($sformatf("%s: %0d tracking and %0d firmware requests rose before the hand-off", what,
                         restart_handoff_rises[1], restart_handoff_rises[2]));
  endtask

  // Sets TRK_EN and follows the restart to its hand-off.
  task automatic restart_tracking(string what, output longint clocks);
    bit settle_seen;
    longint unsigned from;
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    restart_mark_now();
    handoff_start_watch();
    handoff_recording = 1;
    restart_record_settle = 1;
    from = cycle;
    restart_prompt_grants();
    restart_set_trk(1);
    restart_wait_handoff(what, from, settle_seen, clocks);
    restart_expect_handoff(what, settle_seen);
    track_controller(TRACK_GRANT_PERIOD);
  endtask

  task automatic restart_track_for(string what, int clocks, output real read_worst,
                                   output real write_worst);
    int over;
    restart_mark_now();
    track_clear();
    track_sampling = 1;
    wait_clocks(clocks);
    track_span_end();
    track_report(what, TRACK_TOLERANCE, read_worst, write_worst, over);
    if (restart_windows[1] < clocks / TRACK_GRANT_PERIOD - 1)
      tb_error($sformatf("%s: %0d tracking windows in %0d clocks", what, restart_windows[1],
                         clocks));
  endtask

  // abort outcome

  function automatic int restart_pending_lanes();
    int pending;
    pending = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (port_rd(r, l) != track_shadow[0][r][l] || port_wr(r, l) != track_shadow[1][r][l])
          pending++;
      end
    end
    return pending;
  endfunction

  task automatic restart_expect_aborted(string what, longint unsigned abort_cycle, int entries,
                                        int aborts);
    bit [31:0] word;
    // the step ends one clock after the write completes
    repeat (2) @(posedge clk);
    ver_check_abort_end(abort_cycle, what);
    if (dut.u_chk_progress.aborts != aborts + 1)
      tb_error($sformatf("%s: %0d aborted steps seen, expected %0d", what,
                         dut.u_chk_progress.aborts, aborts + 1));
    while (dut.evt.busy && cycle - abort_cycle < longint'(RESTART_CLEANUP_BOUND)) @(posedge clk);
    if (dut.evt.busy) tb_error($sformatf("%s: still busy %0d clocks after the ABORT", what,
                                         RESTART_CLEANUP_BOUND));

    ver_read(REG_STATUS, word);
    if (word[1:0] != 2'b00 || word[22:20] != 3'(SST_ABORTED))
      tb_error($sformatf("%s: STATUS 0x%08h after the ABORT, expected idle with LAST_STATUS ABORTED",
                         what, word));
    ver_read(REG_TRK_STATUS, word);
    if (word[1:0] != 2'd0) tb_error($sformatf("%s: TRK_STATUS 0x%08h after the ABORT", what, word));
    ver_expect_irq(4, 1, $sformatf("%s ABORTED", what));
    ver_expect_irq(3, 0, $sformatf("%s TIMEOUT", what));
    for (int e = 0; e < entries; e++) level_expect_all(e, SST_OK, what);
    level_expect_all(entries, SST_NONE, what);
    if (phyupd_req) tb_error($sformatf("%s: phyupd_req up after the ABORT", what));
    if (restart_shadow_last > abort_cycle + 1)
      tb_error($sformatf("%s: a settle shadow write was presented at clock %0d, after the ABORT at %0d",
                         what, restart_shadow_last, abort_cycle));
    restart_expect_quiet($sformatf("%s after the ABORT", what));
  endtask

  // Settle shadow codes stay pending and reach the ports at the next window.
  // TRK_EN is cleared first, because the APPLY write carries it.
  task automatic restart_expect_pending(string what, handoff_codes_t start_codes,
                                        output int pending);
    handoff_codes_t applied;
    bit [31:0] word;
    int misses;
    pending = restart_pending_lanes();
    ver_read(REG_STATUS, word);
    if (pending > 0 && !word[2])
      tb_error($sformatf("%s: %0d lanes wait for their settle codes, STATUS.DIRTY clear", what,
                         pending));
    restart_set_trk(0);
    ver_apply();
    handoff_take(applied);
    misses = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (applied.rd[r][l] == track_shadow[0][r][l] && applied.wr[r][l] == track_shadow[1][r][l])
          continue;
        misses++;
        if (misses <= 8)
          tb_error($sformatf("%s: rank %0d lane %0d read %0d write %0d after the next window, last settle shadow writes %0d and %0d",
                             what, r, l, applied.rd[r][l], applied.wr[r][l], track_shadow[0][r][l],
                             track_shadow[1][r][l]));
      end
      for (int g = 0; g < GROUPS; g++) begin
        if (applied.re[r][g] != start_codes.re[r][g] ||
            applied.wdqs[r][g] != start_codes.wdqs[r][g] ||
            applied.vref[r][g] != start_codes.vref[r][g])
          tb_error($sformatf("%s: rank %0d group %0d receive-enable, write DQS or Vref code moved",
                             what, r, g));
      end
    end
    ver_read(REG_STATUS, word);
    if (word[2]) tb_error($sformatf("%s: STATUS.DIRTY still set after the next window", what));
  endtask

  // The read centres move a few steps once the settle reads are in, so that a
  // later round still has codes to move when the loop has already converged.
  function automatic void restart_settle_shift();
    chan.drift_base_rd += RESTART_SETTLE_SHIFT;
  endfunction

  // ABORT a few rounds into settle, then the documented outcome. Grants are
  // withheld from then on, so the ABORT meets a settle request with its codes
  // pending.
  task automatic restart_abort_settle(string what, int entries, output int pending);
    handoff_codes_t start_codes;
    longint unsigned abort_cycle;
    longint unsigned from;
    int aborts;
    int withdrawals;
    restart_mark_now();
    from = cycle;
    while (restart_settle_reads < RESTART_SETTLE_READS && cycle - from < longint'(RESTART_LIMIT))
      @(posedge clk);
    restart_settle_shift();
    ctrl.withhold_grant = 1;
    while (!(phyupd_req && !phyupd_ack) && dut.evt.busy && cycle - from < longint'(RESTART_LIMIT))
      @(posedge clk);
    wait_clocks(16);
    handoff_take(start_codes);
    if (!dut.evt.busy || !phyupd_req)
      tb_error($sformatf("%s: settle running %0d, request %0d at the ABORT", what, dut.evt.busy,
                         phyupd_req));
    aborts = dut.u_chk_progress.aborts;
    withdrawals = ctrl.withdrawals;
    ver_abort(abort_cycle);
    restart_expect_aborted(what, abort_cycle, entries, aborts);
    if (ctrl.withdrawals == withdrawals)
      tb_error($sformatf("%s: the settle request was not withdrawn", what));
    ctrl.withhold_grant = 0;
    restart_expect_pending(what, start_codes, pending);
  endtask

  // program of table, read eye and write eye with settle and tracking
  task automatic restart_program_start();
    gly_step_list_t steps;
    steps = '{STEP_TABLE, STEP_READ_EYE, STEP_WRITE_EYE};
    ver_program(steps);
    ver_load_cfg();
    ver_snapshot_codes();
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    track_ctrl(ALL_RANKS, 1, 1, 1);
    run_start_cycle = cycle;
    wait (dut.evt.busy);

    // The step ends of an earlier run are cleared only at the clock after the
    // rise. Without this wait the mirror takes the codes of the START.
    repeat (2) @(posedge clk);
    while (ver_step_end_cycles.size() < 3 * RANKS && dut.evt.busy) @(posedge clk);
    track_mirror_reset();
  endtask

  // tests

  task automatic t_track_restart_drain();
    string name;
    longint clocks;
    longint restart_clocks;
    longint stop_clocks;
    longint unsigned setup_cycle;
    longint unsigned clear_done;
    longint unsigned set_done;
    longint unsigned job_end;
    longint unsigned count_cycle;
    longint unsigned busy_rise;
    longint unsigned handoff;
    bit [31:0] word;
    bit [31:0] stop_word;
    bit err;
    bit met;
    bit settle_seen;
    int tries;
    int count_reads;
    int early_runs;
    real read_worst;
    real write_worst;

    name = "track_restart_drain";
    track_channel(60, 1, 1);
    max_cycles = 4_000_000;
    ver_backpressure();
    track_start_watch();
    handoff_start_watch();
    restart_start_watch();
    track_train_full(name, clocks);
    track_controller(TRACK_GRANT_PERIOD);
    track_ramp(TRACK_RATE, TRACK_RATE);
    wait_clocks(2 * TRACK_GRANT_PERIOD);

    // The stop waits for the count reads of a measurement, so TRK_EN is cleared
    // as the first of them is accepted and set again at once.
    restart_ctrl_bits(32'h0, stop_word);
    met = 0;
    tries = 0;
    while (!met && tries < RESTART_TRIES) begin
      tries++;
      ver_write(REG_IRQ_STATUS, 32'h1FF);
      count_reads = restart_count_reads;
      wait (restart_count_reads != count_reads && !dut.evt.busy);
      count_cycle = cycle;
      restart_mark_now();
      handoff_start_watch();
      handoff_recording = 1;
      restart_record_settle = 1;
      ver_apb_timed(1'b1, REG_CTRL, stop_word, word, err, setup_cycle, clear_done);
      ver_apb_timed(1'b1, REG_CTRL, stop_word | 32'h8, word, err, setup_cycle, set_done);
      met = restart_tracking_fall == 0;
      restart_prompt_grants();
      restart_wait_handoff(name, set_done, settle_seen, restart_clocks);
      if (!met) track_controller(TRACK_GRANT_PERIOD);
    end
    if (!met)
      tb_error($sformatf("%s: the stop ended before TRK_EN was set again in %0d tries", name,
                         tries));

    // the measurement ran to its end, then settle, and no tracking job after the clear
    job_end = restart_count_at_rise;
    busy_rise = restart_busy_rise;
    handoff = restart_busy_fall;
    if (job_end < count_cycle)
      tb_error($sformatf("%s: settle began at clock %0d before the measurement of the stop read its last count (first count read at %0d)",
                         name, busy_rise, count_cycle));
    if (restart_first_read != 0 && restart_first_read <= job_end)
      tb_error($sformatf("%s: first settle read at clock %0d, the measurement of the stop read its count at %0d",
                         name, restart_first_read, job_end));
    early_runs = 0;
    foreach (restart_osc_runs[i]) if (restart_osc_runs[i] < busy_rise) early_runs++;
    if (early_runs > 0)
      tb_error($sformatf("%s: %0d oscillator measurements started after TRK_EN was cleared", name,
                         early_runs));
    restart_expect_handoff(name, settle_seen);
    track_controller(TRACK_GRANT_PERIOD);

    // tracking resumes
    restart_track_for(name, RESTART_TRACK_CLOCKS, read_worst, write_worst);
    track_stop(name, stop_clocks);
    ver_note = $sformatf("TRK_EN cleared at a count read and set again %0d clocks later (%0d tries), last count read at %0d clocks from the clear, settle from +%0d to hand-off at +%0d with %0d settle reads, then %0d clocks of tracking with worst read %0.2f write %0.2f, %s",
                         set_done - clear_done, tries, longint'(job_end) - longint'(clear_done),
                         busy_rise - clear_done, handoff - clear_done, handoff_reads.size(),
                         RESTART_TRACK_CLOCKS, read_worst, write_worst, track_age_text());
  endtask

  // ABORT in the settle of a START and in the settle of a restart
  task automatic t_abort_settle();
    string name;
    longint clocks;
    longint restart_clocks;
    longint stop_clocks;
    bit [31:0] word;
    int first_pending;
    int second_pending;
    real read_worst;
    real write_worst;

    name = "abort_settle";
    track_channel(40, 1);
    ver_backpressure();
    track_setup();
    track_start_watch();
    handoff_start_watch();
    restart_start_watch();

    restart_program_start();
    restart_abort_settle({name, " first run"}, 3, first_pending);

    // TRK_EN alone does not resume what never tracked since the START
    restart_set_trk(1);
    restart_expect_quiet({name, " TRK_EN without tracking"});
    ver_read(REG_STATUS, word);
    if (word[1:0] != 2'b00)
      tb_error($sformatf("%s: STATUS 0x%08h after TRK_EN on an aborted settle", name, word));

    // a new run hands over
    restart_program_start();
    ver_wait_idle(RUN_LIMIT, clocks);
    for (int e = 0; e < 3; e++) level_expect_all(e, SST_OK, name);
    track_expect_handoff(name);
    track_handoff_refs(name, 3);
    track_controller(TRACK_GRANT_PERIOD);
    track_ramp(TRACK_RATE, TRACK_RATE);
    wait_clocks(2 * TRACK_GRANT_PERIOD);
    track_stop(name, stop_clocks);

    // abort the settle of a restart, then restart again
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    restart_prompt_grants();
    restart_set_trk(1);
    restart_abort_settle({name, " restart"}, 3, second_pending);
    restart_tracking(name, restart_clocks);
    restart_track_for(name, RESTART_SHORT_CLOCKS, read_worst, write_worst);
    track_stop(name, stop_clocks);
    ver_note = $sformatf("ABORT after %0d settle reads, %0d and %0d lanes with settle codes pending, restart in %0d clocks, then worst read %0.2f write %0.2f",
                         RESTART_SETTLE_READS, first_pending, second_pending, restart_clocks,
                         read_worst, write_worst);
  endtask

  // ABORT of settle while its reads run or while its window applies
  task automatic restart_abort_settle_at(string what, bit in_window, int entries, gly_rng pick,
                                         output int pending, output longint lead);
    handoff_codes_t start_codes;
    longint unsigned abort_cycle;
    longint unsigned setup_cycle;
    longint unsigned last_read;
    longint unsigned from;
    bit [31:0] abort_word;
    bit [31:0] word;
    bit err;
    bit landed;
    bit shifted;
    int aborts;
    int reads;

    restart_mark_now();
    ver_read(REG_CTRL, abort_word);
    abort_word = (abort_word & ~32'h7) | 32'h2;
    aborts = dut.u_chk_progress.aborts;
    reads = pick.range(16, RESTART_SETTLE_READS);
    from = cycle;
    last_read = 0;

    // settle reads or a settle window, then the write at once
    shifted = !in_window;
    forever begin
      @(posedge clk);
      if (cycle - from > longint'(RESTART_LIMIT) || !dut.evt.busy) break;
      if (!shifted && restart_settle_reads >= reads) begin
        restart_settle_shift();
        shifted = 1;
      end
      if (cmd_valid && cmd_ready && restart_pattern_read()) last_read = cycle;
      if (in_window && restart_settle_reads >= reads && phyupd_req && phyupd_ack &&
          phyupd_type == 2'd0)
        break;
      if (!in_window && restart_settle_reads >= reads && last_read == cycle) break;
    end
    handoff_take(start_codes);
    ver_apb_timed(1'b1, REG_CTRL, abort_word, word, err, setup_cycle, abort_cycle);
    if (err) tb_error($sformatf("%s: ABORT write refused", what));
    landed = in_window ? (phyupd_req && phyupd_ack) : (dut.u_chk_ledger.outstanding > 0);
    lead = in_window ? 0 : longint'(abort_cycle - last_read);
    if (!landed)
      tb_error($sformatf("%s: the ABORT at clock %0d did not meet %s", what, abort_cycle,
                         in_window ? "an open settle window" : "outstanding settle reads"));
    restart_expect_aborted(what, abort_cycle, entries, aborts);
    ver_read(REG_FAIL_INFO, word);
    if (int'(word[15:12]) != int'(STEP_END))
      tb_error($sformatf("%s: FAIL_INFO 0x%04h, expected step END", what, word));
    for (int r = 0; r < RANKS; r++) begin
      if (training[r] || level_mode[r] != 2'(LEVEL_OFF) || ver_row_open[r])
        tb_error($sformatf("%s: rank %0d left with pattern mode %0d, leveling %0d, row open %0d",
                           what, r, training[r], level_mode[r], ver_row_open[r]));
    end
    restart_expect_pending(what, start_codes, pending);
  endtask

  task automatic t_abort_settle_traffic();
    string name;
    gly_rng pick;
    longint clocks;
    longint stop_clocks;
    longint lead;
    longint unsigned began;
    int traffic_pending;
    int window_pending;

    name = "abort_settle_traffic";
    pick = new(longint'(seed) * 61 + 5);
    began = cycle;
    track_channel(40, 1);
    ver_backpressure();
    track_setup();
    track_start_watch();
    handoff_start_watch();
    restart_start_watch();

    restart_program_start();
    restart_abort_settle_at({name, " reads"}, 0, 3, pick, traffic_pending, lead);
    restart_program_start();
    restart_abort_settle_at({name, " window"}, 1, 3, pick, window_pending, clocks);

    // a new run hands over
    restart_program_start();
    ver_wait_idle(RUN_LIMIT, clocks);
    for (int e = 0; e < 3; e++) level_expect_all(e, SST_OK, name);
    track_expect_handoff(name);
    track_stop(name, stop_clocks);
    ver_note = $sformatf("ABORT %0d clocks after a settle read with %0d lanes pending, ABORT in an open settle window with %0d lanes pending, then hand-off, %0d clocks in all",
                         lead, traffic_pending, window_pending, cycle - began);
  endtask

  // ABORT into a pending and into an open tracking window is ignored
  task automatic restart_abort_window(string what, bit open, output int tries);
    bit [31:0] status_before;
    bit [31:0] status_after;
    bit [31:0] step_before[RANKS];
    bit [31:0] word;
    bit [31:0] abort_word;
    bit err;
    longint unsigned setup_cycle;
    longint unsigned abort_cycle;
    longint unsigned from;
    int step_ends;
    int withdrawals;
    bit landed;
    string label;

    label = open ? "open" : "pending";
    ver_read(REG_STATUS, status_before);
    for (int r = 0; r < RANKS; r++) ver_read(REG_STEP_STATUS + 16'(4 * r), step_before[r]);
    ver_read(REG_CTRL, abort_word);
    abort_word = (abort_word & ~32'h7) | 32'h2;
    landed = 0;
    tries = 0;
    while (!landed && tries < RESTART_TRIES) begin
      tries++;
      if (open) wait (phyupd_req && phyupd_ack && phyupd_type == 2'd1);
      else wait (phyupd_req && !phyupd_ack && phyupd_type == 2'd1);
      step_ends = ver_step_end_cycles.size();
      withdrawals = ctrl.withdrawals;
      ver_apb_timed(1'b1, REG_CTRL, abort_word, word, err, setup_cycle, abort_cycle);
      if (err) tb_error($sformatf("%s: ABORT write refused while tracking", what));
      landed = open ? (phyupd_req && phyupd_ack) : (phyupd_req && !phyupd_ack);

      // the window goes on to its end
      from = cycle;
      while (phyupd_req && cycle - from < longint'(2 * TRACK_GRANT_PERIOD)) @(posedge clk);
      if (ctrl.withdrawals != withdrawals)
        tb_error($sformatf("%s: tracking request withdrawn after an ABORT at clock %0d", what,
                           abort_cycle));
      if (ver_step_end_cycles.size() != step_ends)
        tb_error($sformatf("%s: a step ended after an ABORT while tracking", what));
    end
    if (!landed)
      tb_error($sformatf("%s: no ABORT met a %s tracking window in %0d tries", what, label, tries));

    ver_read(REG_STATUS, status_after);
    if (status_after[1:0] != 2'b10 || status_after[22:20] != status_before[22:20])
      tb_error($sformatf("%s: STATUS 0x%08h after an ABORT into a %s window, 0x%08h before", what,
                         status_after, label, status_before));
    for (int r = 0; r < RANKS; r++) begin
      ver_read(REG_STEP_STATUS + 16'(4 * r), word);
      if (word != step_before[r])
        tb_error($sformatf("%s: rank %0d STEP_STATUS 0x%08h after the ABORT, 0x%08h before", what,
                           r, word, step_before[r]));
    end
    ver_expect_irq(4, 0, $sformatf("%s ABORTED", what));
  endtask

  task automatic t_abort_track();
    string name;
    longint clocks;
    longint restart_clocks;
    longint stop_clocks;
    int aborts;
    int pending_tries;
    int open_tries;
    real read_worst;
    real write_worst;
    real resumed_read;
    real resumed_write;

    name = "abort_track";
    track_channel(40, 1);
    ver_backpressure();
    track_setup();
    track_start_watch();
    handoff_start_watch();
    restart_start_watch();
    track_train(name, clocks);
    track_controller(TRACK_GRANT_PERIOD);
    track_ramp(TRACK_RATE, TRACK_RATE);
    wait_clocks(TRACK_GRANT_PERIOD);
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    aborts = dut.u_chk_progress.aborts;

    restart_abort_window(name, 0, pending_tries);
    restart_abort_window(name, 1, open_tries);
    if (dut.u_chk_progress.aborts != aborts)
      tb_error($sformatf("%s: %0d steps aborted while tracking", name,
                         dut.u_chk_progress.aborts - aborts));
    restart_track_for(name, RESTART_SHORT_CLOCKS, read_worst, write_worst);

    // a restart still hands over
    track_stop(name, stop_clocks);
    if (phyupd_req) tb_error($sformatf("%s: phyupd_req up after the stop", name));
    restart_tracking(name, restart_clocks);
    restart_track_for({name, " restart"}, RESTART_SHORT_CLOCKS, resumed_read, resumed_write);
    track_stop(name, stop_clocks);
    ver_note = $sformatf("ABORT into a pending tracking window (%0d tries) and an open one (%0d tries) ignored, then worst read %0.2f write %0.2f, restart in %0d clocks, then read %0.2f write %0.2f",
                         pending_tries, open_tries, read_worst, write_worst, restart_clocks,
                         resumed_read, resumed_write);
  endtask

  // APPLY while tracking, TRK_EN cleared in a tracking window, START while the
  // stop drains, APPLY and START during the settle of a restart
  task automatic t_track_requests();
    string name;
    longint clocks;
    longint restart_clocks;
    longint stop_clocks;
    longint unsigned setup_cycle;
    longint unsigned clear_done;
    longint unsigned start_done;
    longint unsigned from;
    bit [31:0] word;
    bit [31:0] stop_word;
    bit [31:0] start_word;
    bit err;
    bit start_err;
    bit landed;
    bit settle_seen;
    int tries;
    int settle_refused;
    real read_worst;
    real write_worst;

    name = "track_requests";
    track_channel(40, 1);
    ver_backpressure();
    track_setup();
    track_start_watch();
    handoff_start_watch();
    restart_start_watch();
    track_train(name, clocks);
    track_controller(TRACK_GRANT_PERIOD);
    track_ramp(TRACK_RATE, TRACK_RATE);
    wait_clocks(TRACK_GRANT_PERIOD);
    ver_write(REG_IRQ_STATUS, 32'h1FF);

    // APPLY while tracking
    restart_mark_now();
    ver_ctrl_write(32'h4);
    wait_clocks(2 * TRACK_GRANT_PERIOD);
    if (restart_rises[2] > 0)
      tb_error($sformatf("%s: APPLY while tracking raised a firmware request", name));
    if (restart_windows[1] == 0)
      tb_error($sformatf("%s: no tracking window after the APPLY", name));
    ver_expect_irq(8, 0, $sformatf("%s APPLY_DONE while tracking", name));

    // TRK_EN cleared inside a tracking window, START while the stop drains
    restart_ctrl_bits(32'h0, stop_word);
    start_word = (stop_word & ~RESTART_TRK_BITS) | 32'h19;
    landed = 0;
    tries = 0;
    while (!landed && tries < RESTART_TRIES) begin
      tries++;
      wait (phyupd_req && phyupd_ack && phyupd_type == 2'd1);
      restart_mark_now();
      ver_apb_timed(1'b1, REG_CTRL, stop_word, word, err, setup_cycle, clear_done);
      landed = phyupd_req && phyupd_ack;
      if (err) tb_error($sformatf("%s: TRK_EN clear refused", name));
      ver_apb_timed(1'b1, REG_CTRL, start_word, word, start_err, setup_cycle, start_done);
      if (landed) break;

      // missed the window, so track again and retry
      from = cycle;
      while (dut.evt.tracking && cycle - from < longint'(TRACK_STOP_BOUND)) @(posedge clk);
      restart_tracking({name, " retry"}, restart_clocks);
    end
    if (!landed)
      tb_error($sformatf("%s: no TRK_EN clear met an open tracking window in %0d tries", name,
                         tries));
    if (!start_err) tb_error($sformatf("%s: START accepted while the stop drained", name));
    if (restart_tracking_fall != 0 && restart_tracking_fall <= start_done)
      tb_error($sformatf("%s: STATUS.TRACKING fell at clock %0d, before the START write at %0d", name,
                         restart_tracking_fall, start_done));
    from = cycle;
    while (dut.evt.tracking && cycle - from < longint'(TRACK_STOP_BOUND)) @(posedge clk);
    ver_read(REG_STATUS, word);
    if (word[1:0] != 2'b00)
      tb_error($sformatf("%s: STATUS 0x%08h %0d clocks after TRK_EN was cleared", name, word,
                         TRACK_STOP_BOUND));
    ver_read(REG_CTRL, word);
    if (word[3]) tb_error($sformatf("%s: CTRL 0x%08h, the refused START set TRK_EN", name, word));
    restart_expect_quiet({name, " after the stop"});
    track_age_verdict(name, clear_done);

    // APPLY and START while the restart settles
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    restart_mark_now();
    handoff_start_watch();
    handoff_recording = 1;
    restart_record_settle = 1;
    from = cycle;
    restart_prompt_grants();
    restart_set_trk(1);
    while (restart_settle_reads < RESTART_SETTLE_READS && cycle - from < longint'(RESTART_LIMIT))
      @(posedge clk);
    ver_ctrl_write(32'h4);
    settle_refused = 0;
    ver_read(REG_CTRL, word);
    ver_write_err(REG_CTRL, word | 32'h1, err);
    if (err) settle_refused++;
    else tb_error($sformatf("%s: START accepted during settle", name));
    restart_wait_handoff(name, from, settle_seen, restart_clocks);
    restart_expect_handoff(name, settle_seen);
    track_controller(TRACK_GRANT_PERIOD);
    ver_expect_irq(8, 0, $sformatf("%s APPLY_DONE during settle", name));

    restart_track_for(name, RESTART_SHORT_CLOCKS, read_worst, write_worst);
    track_stop(name, stop_clocks);
    ver_note = $sformatf("APPLY ignored while tracking, TRK_EN cleared in a tracking window (%0d tries), START refused %0d clocks later with the stop draining, %0d START refused during settle, restart in %0d clocks, then worst read %0.2f write %0.2f",
                         tries, start_done - clear_done, settle_refused, restart_clocks,
                         read_worst, write_worst);
  endtask
