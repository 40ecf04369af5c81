  task automatic ver_write_setup_body();
    ver_backpressure();
    ver_setup_body(4, 3, 0, 0, 1, 64);
    for (int r = 0; r < RANKS; r++) begin
      fw_preset_write_dqs(r);
      fw_preset_read(r);
    end
    fw_apply();
  endtask

  task automatic t_write_eye();
    gly_step_list_t steps;
    longint clocks;
    int misses;
    real worst;

    chan.randomize_target(1.5, 3.0, 0.35, 0.6, 3);
    ver_write_setup();
    steps = '{STEP_TABLE, STEP_WRITE_EYE};
    ver_program(steps);
    ver_run(4'b0001, clocks);

    ver_expect_status(0, 1, SST_OK, "write_eye");
    ver_check_lanes(0, 1, chan.latency[0], misses, worst);
    if (ver_stream.checked_writes == 0) tb_error("write_eye: no training write was checked");
    ver_note = $sformatf("worst write miss %0.2f, %0d lane misses, %0d clocks", worst, misses, clocks);
  endtask

  task automatic t_write_straddle();
    gly_step_list_t steps;
    longint clocks;
    int misses;
    int straddled;
    real worst;
    int lanes[4];

    chan.randomize_target(1.0, 3.0, 0.4, 0.6, 3);
    lanes = '{5, 30, 51, 76};
    chan.wr_skew[0][lanes[0]] = UNIT;
    chan.wr_skew[0][lanes[1]] = -UNIT;
    chan.wr_skew[0][lanes[2]] = UNIT - 1;
    chan.wr_skew[0][lanes[3]] = -UNIT + 1;
    ver_write_setup();
    steps = '{STEP_TABLE, STEP_WRITE_EYE};
    ver_program(steps);
    ver_run(4'b0001, clocks);

    ver_expect_status(0, 1, SST_OK, "write_straddle");
    ver_check_lanes(0, 1, chan.latency[0], misses, worst);
    straddled = 0;
    foreach (lanes[i]) begin
      int left;
      int right;
      int centre;
      int status;
      ver_result(0, 1, lanes[i], left, right, centre, status);
      if ((left >> FINE_W) != (right >> FINE_W)) straddled++;
      else tb_error($sformatf("write_straddle: lane %0d eye %0d to %0d does not cross a UI boundary",
                              lanes[i], left, right));
    end
    ver_note = $sformatf("%0d of 4 boundary eyes crossed, worst write miss %0.2f, %0d clocks",
                         straddled, worst, clocks);
  endtask

  task automatic t_abort_write();
    gly_step_list_t steps;
    longint clocks;
    longint unsigned abort_cycle;
    int writes;

    chan.randomize_target(1.0, 3.0, 0.4, 0.6, 3);
    ver_write_setup();
    steps = '{STEP_TABLE, STEP_WRITE_EYE, STEP_WRITE_EYE};
    ver_program(steps);
    ver_load_cfg();
    ver_snapshot_codes();
    ver_start(4'b0001);

    // abort right after a training write, with the row open
    writes = 10 * ver_cfg.passes * ver_cfg.n_reads + 2;
    wait (ver_write_eye_writes >= writes);
    if (!ver_row_open[0]) tb_error("abort_write: row not open at the abort");
    ver_abort(abort_cycle);
    ver_wait_idle(RUN_LIMIT, clocks);
    ver_check_abort_end(abort_cycle, "abort_write");

    ver_expect_status(0, 1, SST_ABORTED, "abort_write");
    ver_expect_status(0, 2, SST_NONE, "abort_write");
    ver_expect_irq(4, 1, "abort_write ABORTED");
    if (ver_row_open[0]) tb_error("abort_write: cleanup left the training row open");
    ver_check_restore(0, 1, "abort_write");
    ver_note = $sformatf("aborted after %0d training writes, busy for %0d clocks", ver_write_eye_writes,
                         clocks);
  endtask
