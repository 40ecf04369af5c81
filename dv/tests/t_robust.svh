  // read codes and Vref of one rank against the program start
  function automatic int ver_count_moved(int rank, int kind);
    int moved;
    moved = 0;
    for (int l = 0; l < LANES; l++) begin
      if (kind == 0 && port_rd(rank, l) != ver_start_rd[rank][l]) moved++;
      if (kind == 1 && port_wr(rank, l) != ver_start_wr[rank][l]) moved++;
    end
    if (kind == 0) for (int g = 0; g < GROUPS; g++) if (port_vref(rank, g) != ver_start_vref[rank][g]) moved++;
    return moved;
  endfunction

  // ABORT by a write whose completion clock is known, then the step must end
  // in the next clock
  task automatic ver_abort(output longint unsigned done_cycle);
    bit [31:0] word;
    bit err;
    longint unsigned setup_cycle;
    ver_read(REG_CTRL, word);
    ver_apb_timed(1'b1, REG_CTRL, (word & ~32'h7) | 32'h2, word, err, setup_cycle, done_cycle);
    if (err) tb_error("ABORT write refused");
  endtask

  function automatic void ver_check_abort_end(longint unsigned done_cycle, string what);
    if (ver_step_end_cycles.size() == 0)
      tb_error($sformatf("%s: no step ended after the ABORT write", what));
    else if (ver_step_end_cycles[$] != done_cycle + 1)
      tb_error($sformatf("%s: step ended at clock %0d, ABORT write completed at %0d", what,
                         ver_step_end_cycles[$], done_cycle));
  endfunction

  task automatic ver_ctrl_write(bit [31:0] set_bits);
    bit [31:0] word;
    ver_read(REG_CTRL, word);
    ver_write(REG_CTRL, (word & ~32'h7) | set_bits);
  endtask

  // A restore left pending by cleanup must reach the ports at the next window
  // and not before.
  task automatic ver_check_restore_body(int rank, int kind, string what);
    bit [31:0] word;
    int moved;
    apb_read(REG_STATUS, word);
    moved = ver_count_moved(rank, kind);
    if (moved > 0 && !word[2])
      tb_error($sformatf("%s: %0d codes away from the start, STATUS.DIRTY clear", what, moved));
    fw_apply();
    moved = ver_count_moved(rank, kind);
    if (moved > 0) tb_error($sformatf("%s: %0d codes not restored after the next window", what, moved));
    apb_read(REG_STATUS, word);
    if (word[2]) tb_error($sformatf("%s: STATUS.DIRTY still set after the restore", what));
  endtask

  task automatic t_early_close();
    gly_step_list_t steps;
    longint clocks;
    int misses;
    real worst;

    chan.randomize_target(1.5, 3.0, 0.35, 0.6, 3);
    ver_backpressure();
    ctrl.early_close_pct = 30;
    ctrl.ack_drop = 1;
    ver_setup(.n(4), .win_len(8));
    steps = '{STEP_TABLE, STEP_READ_EYE};
    ver_program(steps);
    ver_uniform_check = 1;
    ver_run(4'b0001, clocks);
    ver_uniform_check = 0;

    ver_expect_status(0, 1, SST_OK, "early_close");
    ver_expect_irq(6, 1, "early_close ACK_DROP");
    if (ctrl.early_drops == 0) tb_error("early_close: the controller never dropped an acknowledge");
    if (ver_uniform_reads == 0) tb_error("early_close: no pattern read was checked for a whole position");
    ver_check_lanes(0, 0, chan.latency[0], misses, worst);
    ver_note = $sformatf("%0d early drops in %0d windows, %0d reads on whole positions, worst read miss %0.2f",
                         ctrl.early_drops, ctrl.grants, ver_uniform_reads, worst);
  endtask

  task automatic t_grant_timeout();
    gly_step_list_t steps;
    longint clocks;
    int step_clocks;
    int withdrawals;

    chan.randomize_target(1.0, 3.0, 0.4, 0.6, 3);
    ver_backpressure();
    ver_setup(.n(4));
    step_clocks = 20000;
    ver_timeouts(step_clocks, 4096);
    steps = '{STEP_TABLE, STEP_READ_EYE, STEP_READ_EYE};
    ver_program(steps);
    ver_load_cfg();
    ver_snapshot_codes();
    ver_start(4'b0001);

    // grants stop partway through the sweep
    while (ctrl.grants < 20) @(posedge clk);
    ctrl.withhold_grant = 1;
    withdrawals = ctrl.withdrawals;
    ver_wait_idle(RUN_LIMIT, clocks);

    ver_expect_status(0, 1, SST_TIMEOUT, "grant_timeout");
    ver_expect_status(0, 2, SST_NONE, "grant_timeout");
    ver_expect_irq(3, 1, "grant_timeout TIMEOUT");
    if (dut.u_chk_progress.timeouts != 1)
      tb_error($sformatf("grant_timeout: %0d timeouts seen", dut.u_chk_progress.timeouts));
    if (ctrl.withdrawals == withdrawals) tb_error("grant_timeout: the pending request was not withdrawn");
    if (phyupd_req) tb_error("grant_timeout: phyupd_req still up after the program stopped");

    ctrl.withhold_grant = 0;
    ver_check_restore(0, 0, "grant_timeout");
    ver_note = $sformatf("TIMEOUT %0d clocks after the step boundary (STEP_TIMEOUT %0d), busy for %0d clocks",
                         dut.u_chk_progress.last_timeout_count, step_clocks, clocks);
  endtask

  task automatic t_abort_pending();
    gly_step_list_t steps;
    longint clocks;
    longint unsigned abort_cycle;
    longint unsigned withdraw_cycle;

    chan.randomize_target(1.0, 3.0, 0.4, 0.6, 3);
    ver_backpressure();
    ver_setup(.n(4));
    steps = '{STEP_TABLE, STEP_READ_EYE, STEP_READ_EYE};
    ver_program(steps);
    ver_load_cfg();
    ver_snapshot_codes();
    ver_start(4'b0001);

    // abort while a request waits for a grant that never comes
    while (ctrl.grants < 20) @(posedge clk);
    ctrl.withhold_grant = 1;
    wait (!phyupd_req);
    wait (phyupd_req);
    wait_clocks(50);
    if (!phyupd_req) tb_error("abort_pending: request not pending when the abort was written");
    ver_abort(abort_cycle);
    withdraw_cycle = 0;
    for (int i = 0; i < 64 && withdraw_cycle == 0; i++) begin
      @(posedge clk);
      if (!phyupd_req) withdraw_cycle = cycle;
    end
    if (withdraw_cycle == 0) tb_error("abort_pending: request still up 64 clocks after ABORT");
    ver_wait_idle(RUN_LIMIT, clocks);

    ver_expect_status(0, 1, SST_ABORTED, "abort_pending");
    ver_check_abort_end(abort_cycle, "abort_pending");
    ver_expect_status(0, 2, SST_NONE, "abort_pending");
    ver_expect_irq(4, 1, "abort_pending ABORTED");
    if (dut.u_chk_progress.aborts != 1)
      tb_error($sformatf("abort_pending: %0d aborted steps seen", dut.u_chk_progress.aborts));

    ctrl.withhold_grant = 0;
    ver_check_restore(0, 0, "abort_pending");
    ver_note = $sformatf("request withdrawn %0d clocks after the ABORT write, busy for %0d clocks",
                         withdraw_cycle - abort_cycle, clocks);
  endtask

  // A firmware request open across a program start is withdrawn by the
  // program's cleanup, and its codes wait for the next window.
  localparam int WITHDRAW_BOUND = 2;
  longint unsigned withdraw_fall_cycle = 0;

  task automatic apply_withdraw_round(bit by_abort, int code, output longint delay);
    gly_step_list_t steps;
    longint clocks;
    longint unsigned end_cycle;
    longint unsigned abort_cycle;
    bit [31:0] word;
    int ends;
    string what;

    what = by_abort ? "apply_withdraw ABORT" : "apply_withdraw TIMEOUT";
    ver_timeouts(by_abort ? 32'h000F_FFFF : 20000, 4096);
    steps = '{STEP_TABLE, STEP_READ_EYE};
    ver_program(steps);
    ver_load_cfg();
    ver_snapshot_codes();

    // firmware request open, grant withheld
    ctrl.withhold_grant = 1;
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    ver_code_write(0, CODE_WDQS, 0, code);
    ver_read(REG_CTRL, word);
    ver_write(REG_CTRL, (word & ~32'hF) | 32'h4);
    for (int i = 0; i < 200 && !phyupd_req; i++) @(posedge clk);
    if (!phyupd_req || phyupd_type != 2'd2)
      tb_error($sformatf("%s: no firmware request after APPLY (req %0d type %0d)", what, phyupd_req,
                         phyupd_type));

    ends = ver_step_ends;
    ver_start(4'b0001);
    withdraw_fall_cycle = 0;
    fork
      begin
        while (phyupd_req) @(posedge clk);
        withdraw_fall_cycle = cycle;
      end
    join_none
    if (by_abort) begin
      wait_clocks(2000);
      if (!phyupd_req) tb_error($sformatf("%s: request not open when the ABORT was written", what));
      ver_abort(abort_cycle);
    end
    // an abort between steps ends the program without a step end
    if (by_abort) begin
      end_cycle = abort_cycle + 1;
      wait_clocks(1);
    end else begin
      // the table step ends normally first
      end_cycle = cycle + 200000;
      while (!(ver_step_ends != ends && ver_last_status == SST_TIMEOUT) && cycle < end_cycle)
        @(posedge clk);
      if (ver_last_status != SST_TIMEOUT) tb_error($sformatf("%s: no step timed out", what));
      end_cycle = ver_step_end_cycles[$];
    end
    for (int i = 0; i < 64 && withdraw_fall_cycle == 0; i++) @(posedge clk);
    if (withdraw_fall_cycle == 0) begin
      tb_error($sformatf("%s: firmware request still up 64 clocks after the step end", what));
      delay = 64;
    end else begin
      delay = longint'(withdraw_fall_cycle) - longint'(end_cycle);
      if (delay < 0 || delay > longint'(WITHDRAW_BOUND))
        tb_error($sformatf("%s: request withdrawn %0d clocks after the step end, bound %0d", what,
                           delay, WITHDRAW_BOUND));
    end

    // no request while cleanup runs, then the firmware request again
    while (dut.evt.busy) begin
      @(posedge clk);
      if (phyupd_req) begin
        tb_error($sformatf("%s: request raised during cleanup", what));
        break;
      end
    end
    ver_wait_idle(RUN_LIMIT, clocks);
    ver_expect_irq(by_abort ? 4 : 3, 1, what);
    for (int i = 0; i < 200 && !phyupd_req; i++) @(posedge clk);
    if (!phyupd_req || phyupd_type != 2'd2)
      tb_error($sformatf("%s: firmware request not raised again after cleanup", what));
    ver_read(REG_STATUS, word);
    if (!word[2]) tb_error($sformatf("%s: STATUS.DIRTY clear before the next window", what));
    if (int'({wdqs_coarse[0][0], wdqs_fine[0][0]}) == code)
      tb_error($sformatf("%s: firmware code applied without a window", what));

    // the next window applies the firmware code and the restore
    ctrl.withhold_grant = 0;
    for (int i = 0; i < 200000 && !dut.evt.ev_apply_done; i++) @(posedge clk);
    wait_clocks(4);
    ver_expect_irq(8, 1, $sformatf("%s APPLY_DONE", what));
    if (int'({wdqs_coarse[0][0], wdqs_fine[0][0]}) != code)
      tb_error($sformatf("%s: write DQS code %0d after the window, written %0d", what,
                         int'({wdqs_coarse[0][0], wdqs_fine[0][0]}), code));
    if (ver_count_moved(0, 0) > 0)
      tb_error($sformatf("%s: %0d codes not restored after the next window", what,
                         ver_count_moved(0, 0)));
    ver_read(REG_STATUS, word);
    if (word[2]) tb_error($sformatf("%s: STATUS.DIRTY still set after the window", what));
  endtask

  task automatic t_apply_withdraw();
    longint abort_delay;
    longint timeout_delay;
    longint clocks;
    int centre;
    int stalls;
    int misses;
    real worst;

    chan.randomize_target(1.0, 3.0, 0.4, 0.6, 3);
    ver_backpressure();
    ver_setup(.n(4));
    centre = 1 << (FINE_W + 1);
    apply_withdraw_round(1, centre + 5, abort_delay);
    apply_withdraw_round(0, centre - 3, timeout_delay);

    // The firmware request holds back every command of both rounds, so the
    // program runs once more without it to meet the backpressure.
    ver_timeouts(32'h000F_FFFF, 4096);
    stalls = dut.u_chk_handshake.stalls;
    ver_run(4'b0001, clocks);
    stalls = dut.u_chk_handshake.stalls - stalls;
    ver_expect_status(0, 0, SST_OK, "apply_withdraw rerun");
    ver_expect_status(0, 1, SST_OK, "apply_withdraw rerun");
    ver_check_lanes(0, 0, chan.latency[0], misses, worst);
    if (stalls == 0) tb_error("apply_withdraw: no command of the rerun was held by backpressure");
    ver_note = $sformatf("firmware request withdrawn %0d clocks after the aborted step ended and %0d after the timed-out one (bound %0d), rerun with %0d clocks of backpressure, worst read miss %0.2f",
                         abort_delay, timeout_delay, WITHDRAW_BOUND, stalls, worst);
  endtask

  task automatic t_stuck_cleanup();
    gly_step_list_t steps;
    longint clocks;
    bit [31:0] word;
    bit err;
    int status;
    int step_clocks;
    int cleanup_clocks;
    int misses;
    real worst;
    longint unsigned limit;

    chan.randomize_target(1.0, 3.0, 0.4, 0.6, 3);
    ver_backpressure();
    ver_setup(.n(4));
    step_clocks = 20000;
    cleanup_clocks = 2000;
    ver_timeouts(step_clocks, cleanup_clocks);
    steps = '{STEP_TABLE, STEP_READ_EYE};
    ver_program(steps);
    ver_load_cfg();
    ver_snapshot_codes();
    ver_start(4'b0001);

    // the controller stops accepting for good partway through the sweep
    ctrl.stall_ready_after = longint'(ctrl.injected) + 300;
    limit = cycle + longint'(step_clocks + cleanup_clocks + 2000);
    do begin
      wait_clocks(16);
      ver_read(REG_STATUS, word);
    end while (!word[4] && cycle < limit);

    if (!word[4]) tb_error("stuck_cleanup: STATUS.STUCK never set");
    if (!word[0]) tb_error("stuck_cleanup: STATUS.BUSY fell while cleanup is stuck");
    if (!cmd_valid) tb_error("stuck_cleanup: the stalled command is no longer presented");
    ver_step_status(0, 1, status);
    if (status != SST_TIMEOUT)
      tb_error($sformatf("stuck_cleanup: step status %0d, expected TIMEOUT", status));
    ver_expect_irq(3, 1, "stuck_cleanup TIMEOUT");
    ver_expect_irq(5, 1, "stuck_cleanup STUCK");
    ver_read(REG_CTRL, word);
    ver_write_err(REG_CTRL, (word & ~32'h7) | 32'h1, err);
    if (!err) tb_error("stuck_cleanup: START accepted while stuck");

    // release the port, let cleanup finish, then a full rerun
    ctrl.stall_ready_after = -1;
    u_ctrl.stalled = 0;
    run_start_cycle = cycle;
    ver_wait_idle(RUN_LIMIT, clocks);
    ver_timeouts(32'h000F_FFFF, 4096);
    ver_read(REG_CTRL, word);
    ver_snapshot_codes();
    ver_write_err(REG_CTRL, (word & ~32'h7) | 32'h1, err);
    if (err) tb_error("stuck_cleanup: START refused after cleanup completed");
    run_start_cycle = cycle;
    ver_wait_idle(RUN_LIMIT, clocks);
    ver_expect_status(0, 1, SST_OK, "stuck_cleanup rerun");
    ver_check_lanes(0, 0, chan.latency[0], misses, worst);
    ver_note = $sformatf("TIMEOUT at %0d, STUCK %0d clocks into cleanup (bound %0d), rerun worst read miss %0.2f",
                         dut.u_chk_progress.last_timeout_count, dut.u_chk_progress.last_stuck_count,
                         cleanup_clocks, worst);
  endtask

  task automatic t_reset_mid_sweep();
    gly_step_list_t steps;
    longint clocks;
    bit [31:0] word;
    int waits;
    int misses;
    real worst;

    chan.randomize_target(1.0, 3.0, 0.4, 0.6, 3);
    ver_backpressure();
    ver_setup(.n(4), .pat_rd(1));
    steps = '{STEP_TABLE, STEP_READ_EYE};
    ver_program(steps);
    ver_load_cfg();
    ver_snapshot_codes();
    ver_start(4'b0001);

    // reset inside a pass, with the row open and the pattern mode on
    do @(posedge clk);
    while (!(ver_row_open[0] && ver_rank_commands[0] > 200 && cmd_valid && cmd_type == CMD_RD));
    apb_busy = 1;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);

    // read ID in the first cycle after reset
    rst_n <= 1'b1;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= REG_ID;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    waits = 0;
    while (!pready && waits < 64) begin
      waits++;
      @(posedge clk);
    end
    if (!pready || waits > 4)
      tb_error($sformatf("reset_mid_sweep: first access after reset %s after %0d wait clocks",
                         pready ? "completed" : "still open", waits));
    else if (prdata != ID_VALUE || pslverr)
      tb_error($sformatf("reset_mid_sweep: first access after reset read 0x%08h err %0d", prdata,
                         pslverr));
    psel <= 1'b0;
    penable <= 1'b0;
    apb_busy = 0;

    // reset state
    ver_read(REG_STATUS, word);
    if (word[0]) tb_error($sformatf("reset_mid_sweep: STATUS 0x%08h after reset", word));
    for (int l = 0; l < LANES; l++) begin
      if (port_rd(0, l) != gly_ref_pkg::code_centre(FINE_W)) begin
        tb_error($sformatf("reset_mid_sweep: lane %0d read code %0d after reset", l, port_rd(0, l)));
        break;
      end
    end
    if (!training[0]) $display("note: the DRAM left pattern mode before the reset");

    // full rerun from a clean register file
    wait_clocks(200);
    ver_setup(.n(4), .pat_rd(1));
    ver_program(steps);
    ver_run(4'b0001, clocks);
    ver_expect_status(0, 0, SST_OK, "reset_mid_sweep rerun");
    ver_expect_status(0, 1, SST_OK, "reset_mid_sweep rerun");
    ver_check_lanes(0, 0, chan.latency[0], misses, worst);
    ver_note = $sformatf("first access after reset took %0d waits, rerun in %0d clocks, worst read miss %0.2f",
                         waits, clocks, worst);
  endtask
