  localparam int HOLD_RAMP_CLOCKS = 40_000;
  localparam int HOLD_CHECK_CLOCKS = 30_000;
  localparam int HOLD_RECOVER_CLOCKS = 10_000;
  localparam int HOLD_CASES = 2;
  localparam int HOLD_HEADROOM = 40;
  localparam real HOLD_EYE_MIN = 0.45;

  // Stop lengths from the clear of TRK_EN to the write that sets it again.
  function automatic int hold_stop_clocks(int index);
    return (index == 0) ? 45_000 : 65_000;
  endfunction

  // eye watch, from the first hand-off to the end of the test
  string hold_eye_name = "track_restart_hold";
  bit hold_eye_on = 0;
  bit hold_eye_running = 0;
  int hold_eye_misses = 0;
  int hold_eye_lanes = 0;
  int hold_eye_channel_lanes = 0;
  longint unsigned hold_restart_set = 0;
  bit hold_eye_seen[RANKS][LANES];
  real hold_eye_read_worst = 0.0;
  real hold_eye_write_worst = 0.0;

  // read codes moved by the first training window of a restart
  bit hold_first_armed = 0;
  bit hold_first_done = 0;
  int hold_first_codes[RANKS][LANES];
  real hold_first_move[RANKS];

  // Share of the eye half-width that a code uses, with 1.0 on its edge.
  function automatic real hold_eye_share(real error, real width);
    if (width <= 0.0) return 0.0;
    return real_abs(error) / (width / 2.0);
  endfunction

  function automatic void hold_eye_sample();
    real read_share;
    real write_share;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (chan.dead[r][l]) continue;
        read_share = hold_eye_share(track_read_error(r, l),
                                    chan.rd_width(r, l, port_vref(r, l / GROUP_BITS)));
        write_share = hold_eye_share(real'(port_wr(r, l)) - chan.true_wr_centre(r, l, cycle),
                                     chan.wr_eye_width(r, l));
        if (read_share > hold_eye_read_worst) hold_eye_read_worst = read_share;
        if (write_share > hold_eye_write_worst) hold_eye_write_worst = write_share;
        if (read_share < 1.0 && write_share < 1.0) continue;
        hold_eye_misses++;
        if (hold_eye_seen[r][l]) continue;
        hold_eye_seen[r][l] = 1;
        hold_eye_lanes++;
        hold_eye_channel_lanes++;
        if (hold_eye_channel_lanes > 8) continue;
        if (read_share >= 1.0)
          tb_error($sformatf("%s rank %0d lane %0d: read code %0d outside its eye (centre %0.2f, eye %0.2f)",
                             hold_eye_name, r, l, port_rd(r, l), track_read_expected(r, l),
                             chan.rd_width(r, l, port_vref(r, l / GROUP_BITS))));
        if (write_share >= 1.0)
          tb_error($sformatf("%s rank %0d lane %0d: write code %0d outside its eye (centre %0.2f, eye %0.2f)",
                             hold_eye_name, r, l, port_wr(r, l), chan.true_wr_centre(r, l, cycle),
                             chan.wr_eye_width(r, l)));
      end
    end
  endfunction

  function automatic void hold_first_window();
    hold_first_armed = 0;
    hold_first_done = 1;
    for (int r = 0; r < RANKS; r++) begin
      int moved;
      moved = 0;
      for (int l = 0; l < LANES; l++) moved += port_rd(r, l) - hold_first_codes[r][l];
      hold_first_move[r] = real'(moved) / real'(LANES);
    end
  endfunction

  task automatic hold_watch();
    bit window_q;
    window_q = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        window_q = 0;
        continue;
      end
      if (window_q && !(phyupd_req && phyupd_ack) && hold_first_armed) hold_first_window();
      window_q = phyupd_req && phyupd_ack && phyupd_type == 2'd0;
      if (hold_eye_on && cycle % longint'(TRACK_SAMPLE) == 0) hold_eye_sample();
    end
  endtask

  function automatic void hold_start_watch();
    if (hold_eye_running) return;
    hold_eye_running = 1;
    fork
      hold_watch();
    join_none
  endfunction

  // Centres of every group move up one step per 4,000 clocks from now for
  // HOLD_RAMP_CLOCKS, then hold.
  function automatic void hold_ramp();
    chan.drift_base_rd = chan.rd_drift(cycle);
    chan.drift_base_wr = chan.wr_drift(cycle);
    chan.drift_start = cycle;
    chan.drift_stop = cycle + longint'(HOLD_RAMP_CLOCKS);
    chan.drift_rd = TRACK_RATE;
    chan.drift_wr = TRACK_RATE;
  endfunction

  // Sets TRK_EN and polls until the restart's settle has handed over. Settle
  // may report, so SETTLE_OK is returned rather than required. A write that
  // meets a stop still in progress finds tracking and no settle yet, so the
  // poll ends only after STATUS.BUSY has been seen.
  task automatic hold_restart(string what, output bit settled, output longint clocks);
    bit [31:0] word;
    bit [31:0] state;
    bit [31:0] irq;
    bit busy_seen;
    bit settle_seen;
    longint unsigned start;
    int training_windows;
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    for (int r = 0; r < RANKS; r++)
      for (int l = 0; l < LANES; l++) hold_first_codes[r][l] = port_rd(r, l);
    hold_first_done = 0;
    hold_first_armed = 1;
    training_windows = track_training_windows;
    start = cycle;
    track_ctrl(ALL_RANKS, 1, 1, 0);
    hold_restart_set = cycle;
    busy_seen = 0;
    settle_seen = 0;
    do begin
      ver_read(REG_TRK_STATUS, state);
      if (state[1:0] == 2'd2) settle_seen = 1;
      ver_read(REG_STATUS, word);
      if (word[0]) busy_seen = 1;
      if (cycle - start > longint'(RUN_LIMIT)) begin
        tb_error($sformatf("%s: STATUS 0x%08h %0d clocks after the restart", what, word, RUN_LIMIT));
        break;
      end
    end while (!busy_seen || word[0] || !word[1] || state[1:0] != 2'd3);
    clocks = longint'(cycle - start);
    if (!settle_seen || !busy_seen)
      tb_error($sformatf("%s: the restart did not pass through settle (TRK_STATUS state 2 %0s, STATUS.BUSY %0s)",
                         what, settle_seen ? "seen" : "not seen", busy_seen ? "seen" : "not seen"));
    if (track_training_windows == training_windows)
      tb_error($sformatf("%s: no training window during the restart", what));
    ver_expect_irq(0, 1, $sformatf("%s PROG_DONE", what));

    // a settle that misses its check must say so
    settled = state[2];
    ver_read(REG_IRQ_STATUS, irq);
    if (irq[1] == settled)
      tb_error($sformatf("%s: TRK_STATUS 0x%08h with IRQ_STATUS 0x%03h, SETTLE_OK and ITEM_FAIL disagree",
                         what, state, irq));
    if (!settled) begin
      ver_read(REG_FAIL_INFO, word);
      if (word[15:12] != 4'(STEP_END))
        tb_error($sformatf("%s: settle reported with FAIL_INFO 0x%08h, expected step 0", what, word));
    end
  endtask

  // Tracking target over HOLD_CHECK_CLOCKS from now, after some clocks of
  // recovery when settle reported.
  task automatic hold_track_after(string what, bit settled, output real read_worst,
                                  output real write_worst, output int over,
                                  input int recover = HOLD_RECOVER_CLOCKS);
    if (!settled) wait_clocks(recover);
    track_clear();
    track_sampling = 1;
    wait_clocks(HOLD_CHECK_CLOCKS);
    track_span_end();
    track_report(what, TRACK_TOLERANCE, read_worst, write_worst, over);
    track_profile(what);
  endtask

  // A ramp under tracking, a stop once the centres hold, and a restart after
  // they have held for the whole stop.
  task automatic t_track_restart_hold();
    string name;
    string summary;
    longint clocks;
    longint stop_clocks;
    longint restart_clocks;
    longint unsigned stopped;
    real read_worst;
    real write_worst;
    int over;
    int total_over;
    bit settled;

    name = "track_restart_hold";
    track_channel(HOLD_HEADROOM, 3, 0, 1, HOLD_EYE_MIN);
    max_cycles = 3_000_000;
    ver_backpressure();
    track_setup(.rounds(16), .osc_bound(0));
    track_start_watch();
    hold_start_watch();
    track_train(name, clocks);
    track_controller(0);
    hold_eye_on = 1;
    summary = "";
    total_over = 0;

    for (int c = 0; c < HOLD_CASES; c++) begin
      string what;
      what = $sformatf("%s stop %0d", name, hold_stop_clocks(c));

      // ramp, then the stop as the centres come to rest
      hold_ramp();
      track_clear();
      track_sampling = 1;
      wait_clocks(HOLD_RAMP_CLOCKS);
      track_span_end();
      track_report({what, " ramp"}, CODE_TOP, read_worst, write_worst, over);
      summary = {summary, $sformatf(" stop %0d: ramp read %0.2f write %0.2f,", hold_stop_clocks(c),
                                    read_worst, write_worst)};
      stopped = cycle;
      track_stop(what, stop_clocks);
      while (cycle < stopped + longint'(hold_stop_clocks(c))) @(posedge clk);

      hold_restart(what, settled, restart_clocks);
      summary = {summary, $sformatf(" TRK_EN clear to set %0d clocks,",
                                    hold_restart_set - track_stop_cleared)};
      if (!hold_first_done)
        tb_error($sformatf("%s: no training window ended during the restart", what));
      hold_track_after(what, settled, read_worst, write_worst, over);
      total_over += over;
      summary = {summary, $sformatf(" settle %0d clocks, %0s, first settle window moved read codes by %0.2f (rank 0) and %0.2f (rank %0d) on average, then read %0.2f write %0.2f (%0d over);",
                                    restart_clocks, settled ? "SETTLE_OK" : "settle reported",
                                    hold_first_move[0], hold_first_move[RANKS-1], RANKS - 1,
                                    read_worst, write_worst, over)};
    end
    hold_eye_on = 0;
    track_stop(name, stop_clocks);
    ver_note = $sformatf("prompt grants, jitter 3, eyes %0.2f to 0.6 UI:%s worst eye use read %0.2f write %0.2f of the half-width, %0d samples of %0d lanes out of an eye, %s",
                         HOLD_EYE_MIN, summary, hold_eye_read_worst, hold_eye_write_worst,
                         hold_eye_misses, hold_eye_lanes, track_age_text());
  endtask
