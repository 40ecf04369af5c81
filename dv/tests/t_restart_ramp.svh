  localparam int RESTART_RAMP_GRID_CHANNELS = 6;
  localparam int RESTART_RAMP_PROMPT_CHANNELS = 4;
  localparam int RESTART_RAMP_ONE_STEP_CHANNELS = 3;
  localparam int RESTART_RAMP_FIRST = 3001;
  localparam int RESTART_RAMP_ONE_STEP_FIRST = 3101;
  localparam int RESTART_RAMP_STOP_MIN = 40_000;
  localparam int RESTART_RAMP_STOP_MAX = 48_000;
  localparam int RESTART_RAMP_PAUSE_MIN = 5_000;
  localparam int RESTART_RAMP_PAUSE_MAX = 30_000;
  localparam int RESTART_RAMP_OBSERVE = 80_000;
  localparam longint RESTART_RAMP_CHANNEL_CLOCKS = 1_000_000;
  localparam int RESTART_RAMP_DRAIN = 1000;

  // The ramp never stops, so the centres rise by the stop, the restart's
  // settle (about 150,000 clocks on the grid) and the observation, near 80
  // steps in all.
  localparam int RESTART_RAMP_HEADROOM = 96;

  // hand-off of the restart, at the clock in which STATUS.BUSY falls
  bit restart_ramp_running = 0;
  bit restart_ramp_armed = 0;
  bit restart_ramp_prompt = 0;
  string restart_ramp_what = "";
  string restart_ramp_span = " stop and settle";
  longint unsigned restart_ramp_origin = 0;
  longint unsigned restart_ramp_handoff = 0;
  real restart_ramp_gap_read = 0.0;
  real restart_ramp_gap_write = 0.0;
  real restart_ramp_handoff_read = 0.0;
  real restart_ramp_handoff_write = 0.0;

  // channels run so far, so that each one after the first starts from a reset
  int ramp_channels_run = 0;

  // The error over the stop and the settle is only reported. From the hand-off
  // on every code is held to the target and to its eye, and the fixed grid
  // comes back after prompt settle grants.
  function automatic void restart_ramp_handed_over();
    int over;
    restart_ramp_armed = 0;
    restart_ramp_handoff = cycle;
    if (restart_ramp_prompt) ramp_grid(restart_ramp_origin);
    restart_ramp_handoff_read = 0.0;
    restart_ramp_handoff_write = 0.0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (chan.dead[r][l]) continue;
        restart_ramp_handoff_read = worse(restart_ramp_handoff_read, track_read_error(r, l));
        restart_ramp_handoff_write = worse(restart_ramp_handoff_write, track_write_error(r, l));
      end
    end
    track_span_end();
    track_report({restart_ramp_what, restart_ramp_span}, CODE_TOP, restart_ramp_gap_read,
                 restart_ramp_gap_write, over);
    track_clear();
    track_sampling = 1;
    hold_eye_on = 1;
    lag_arm();
  endfunction

  task automatic restart_ramp_watch();
    bit busy_q;
    busy_q = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        busy_q = 0;
        continue;
      end
      if (restart_ramp_armed && busy_q && !dut.evt.busy) restart_ramp_handed_over();
      busy_q = dut.evt.busy;
    end
  endtask

  function automatic void restart_ramp_start_watch();
    if (restart_ramp_running) return;
    restart_ramp_running = 1;
    fork
      restart_ramp_watch();
    join_none
  endfunction

  function automatic void restart_ramp_eye_clear();
    for (int r = 0; r < RANKS; r++)
      for (int l = 0; l < LANES; l++) hold_eye_seen[r][l] = 0;
    hold_eye_read_worst = 0.0;
    hold_eye_write_worst = 0.0;
    hold_eye_channel_lanes = 0;
  endfunction

  // The next channel has other latencies, so the controller's reads must land
  // before it replaces this one.
  task automatic ramp_next_channel();
    if (ramp_channels_run > 0) begin
      ctrl.traffic_en = 0;
      wait_clocks(RESTART_RAMP_DRAIN);
      track_age_on = 0;
      reset_dut(16);
      wait_clocks(8);
    end
    track_channel_clear();
    ramp_channels_run++;
  endtask

  // Codes clamped at the top of the range would fail for want of room.
  function automatic void ramp_headroom_check(string what, int headroom);
    real risen;
    risen = chan.rd_drift(cycle) + real'(TRACK_LEAD) * TRACK_RATE;
    if (risen > real'(headroom))
      tb_error($sformatf("%s: the centres rose %0.1f steps with the lead, headroom %0d", what,
                         risen, headroom));
  endfunction

  // Every miss is printed, because a known failure is matched line by line. A
  // channel gives at most one read and one write miss per lane and a few more.
  function automatic void ramp_print_all(int channels);
    int needed;
    needed = errors + channels * (2 * RANKS * LANES + 32);
    if (error_print_limit < needed) error_print_limit = needed;
  endfunction

  // One channel: training, the ramp from hand-off on, a stop drawn in time and
  // length, the restart and the observation after its hand-off.
  task automatic restart_ramp_channel(string name, int unsigned channel, bit prompt, int jitter,
                                      output string line, output bit failed);
    gly_step_list_t steps;
    gly_rng pick;
    string what;
    string rates;
    string before_rates;
    string before_grants;
    longint clocks;
    longint stop_clocks;
    longint restart_clocks;
    longint unsigned handoff;
    longint unsigned cleared;
    longint unsigned started;
    longint unsigned references;
    longint unsigned stopped;
    int stop_at;
    int pause;
    int phase;
    int over;
    int errors_before;
    int eye_misses;
    int eye_lanes;
    real before_read;
    real before_write;
    real read_worst;
    real write_worst;
    bit settled;

    pick = new(longint'(channel) * 31 + 7);
    stop_at = pick.range(RESTART_RAMP_STOP_MIN, RESTART_RAMP_STOP_MAX);
    pause = pick.range(RESTART_RAMP_PAUSE_MIN, RESTART_RAMP_PAUSE_MAX);
    phase = pick.range(1, RAMP_GRID - 1);
    what = $sformatf("%s channel %0d", name, channel);
    restart_ramp_what = what;
    restart_ramp_span = " stop and settle";
    hold_eye_name = what;
    errors_before = errors;
    eye_misses = hold_eye_misses;
    eye_lanes = hold_eye_lanes;
    restart_ramp_eye_clear();

    // training with prompt grants and no controller traffic
    ramp_next_channel();
    target_channel(channel);
    track_channel(RESTART_RAMP_HEADROOM, jitter, 0, 1, PROBE_EYE_MIN);
    ctrl.traffic_en = 0;
    ramp_prompt();
    ver_backpressure();
    track_setup(.rounds(16), .osc_bound(0));
    steps = '{STEP_TABLE, STEP_READ_EYE, STEP_WRITE_EYE};
    ver_program(steps);
    ver_load_cfg();
    ver_snapshot_codes();
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    started = cycle;
    track_ctrl(ALL_RANKS, 1, 1, 1);
    run_start_cycle = cycle;

    // Grid and ramp from the clock in which STATUS.BUSY falls, and the
    // references are read after it. The grid's phase is drawn, because where
    // the slots fall against the centres' whole steps decides how far a code
    // trails before a window.
    while (ver_busy_rise_cycle < started && cycle < started + longint'(RUN_LIMIT)) @(posedge clk);
    while (dut.evt.busy && cycle < started + longint'(RUN_LIMIT)) @(posedge clk);
    handoff = cycle;
    restart_ramp_origin = handoff + longint'(phase);
    ramp_grid(restart_ramp_origin);
    restart_probe_drift(1.0, 1.0);
    track_clear();
    track_sampling = 1;
    track_age_on = 1;
    hold_eye_on = 1;
    ver_wait_idle(RUN_LIMIT, clocks);
    for (int e = 0; e < 3; e++) level_expect_all(e, SST_OK, what);
    track_expect_handoff(what);
    track_handoff_refs(what, 3);
    references = cycle - handoff;

    while (cycle < handoff + longint'(stop_at)) @(posedge clk);
    track_span_end();
    hold_eye_on = 0;
    before_rates = track_rate_check({what, " before the stop"});
    before_grants = track_grant_text();
    track_report({what, " before the stop"}, CODE_TOP, before_read, before_write, over);

    // stop while the centres run on
    track_clear();
    track_sampling = 1;
    cleared = cycle;
    track_stop(what, stop_clocks);
    while (cycle < cleared + longint'(pause)) @(posedge clk);

    // restart, then the target from its hand-off on
    restart_ramp_prompt = prompt;
    if (prompt) ramp_prompt();
    restart_ramp_handoff = 0;
    restart_ramp_armed = 1;
    hold_restart(what, settled, restart_clocks);
    stopped = hold_restart_set - track_stop_cleared;
    if (!settled)
      tb_error($sformatf("%s: settle reported after the restart (TRK_STATUS.SETTLE_OK 0)", what));
    if (restart_ramp_handoff == 0) begin
      tb_error($sformatf("%s: STATUS.BUSY was not seen to fall at the hand-off", what));
      restart_ramp_handed_over();
    end
    while (cycle < restart_ramp_handoff + longint'(RESTART_RAMP_OBSERVE)) @(posedge clk);
    track_span_end();
    hold_eye_on = 0;
    lag_on = 0;
    rates = track_rate_check(what);
    track_report(what, TRACK_TOLERANCE, read_worst, write_worst, over);
    track_profile(what);
    ramp_headroom_check(what, RESTART_RAMP_HEADROOM);
    track_stop(what, stop_clocks);

    eye_misses = hold_eye_misses - eye_misses;
    eye_lanes = hold_eye_lanes - eye_lanes;
    failed = errors != errors_before;
    line = $sformatf("channel %0d: grid %0d clocks after hand-off, references read %0d clocks after it, stop %0d clocks after hand-off for %0d clocks (TRK_EN clear to set %0d clocks), settle %0d clocks, SETTLE_OK %0d, at the restart's hand-off read %0.2f write %0.2f, after it worst read %0.2f write %0.2f (%0d over), eye use read %0.2f write %0.2f (%0d samples of %0d lanes out), before the stop read %0.2f write %0.2f with %s and %s, over the stop and settle read %0.2f write %0.2f, after the restart %s and %s, %s, %s, %s",
                     channel, phase, references, stop_at, pause, stopped, restart_clocks, settled,
                     restart_ramp_handoff_read, restart_ramp_handoff_write, read_worst, write_worst,
                     over, hold_eye_read_worst, hold_eye_write_worst, eye_misses, eye_lanes,
                     before_read, before_write, before_rates, before_grants,
                     restart_ramp_gap_read, restart_ramp_gap_write, rates, track_grant_text(),
                     lag_text(), track_age_text(), failed ? "FAILED" : "passed");
    $display("%s: %s", name, line);
  endtask

  function automatic int ramp_channel_count(string name, int channels);
    void'($value$plusargs("CHANNELS=%d", channels));
    if (channels <= 0) tb_error($sformatf("%s: no channel run, CHANNELS %0d", name, channels));
    return channels;
  endfunction

  // A channel count of 0 takes the test's own, and +CHANNELS overrides either.
  task automatic t_track_restart_ramp(string name, bit prompt, int jitter, int count = 0);
    string line;
    string summary;
    string grants;
    int channels;
    int unsigned first;
    int failures;
    bit failed;

    if (count > 0) channels = count;
    else if (prompt) channels = RESTART_RAMP_PROMPT_CHANNELS;
    else if (jitter == 1) channels = RESTART_RAMP_ONE_STEP_CHANNELS;
    else channels = RESTART_RAMP_GRID_CHANNELS;
    first = (jitter == 1) ? RESTART_RAMP_ONE_STEP_FIRST : RESTART_RAMP_FIRST;
    channels = ramp_channel_count(name, channels);
    void'($value$plusargs("FIRST_CHANNEL=%d", first));
    max_cycles = cycle + longint'(channels) * RESTART_RAMP_CHANNEL_CLOCKS + 1_000_000;
    ramp_print_all(channels);

    // The window checker only reports here. Until a restart has learned the
    // rate again, a target need not lie where the channel's centre does.
    lag_fail_on = 0;
    track_start_watch();
    hold_start_watch();
    restart_ramp_start_watch();
    lag_start_watch();
    summary = "";
    failures = 0;
    if (prompt) grants = "prompt";
    else grants = "on the grid";

    for (int c = 0; c < channels; c++) begin
      restart_ramp_channel(name, first + c, prompt, jitter, line, failed);
      summary = {summary, " ", line, ";"};
      if (failed) failures++;
    end
    ver_note = $sformatf("settle grants %s, tracking grants every %0d clocks, ramp of one step per 4,000 clocks from hand-off, jitter %0d, eyes %0.2f to %0.2f UI, %0d of %0d channels failed:%s",
                         grants, RAMP_GRID, jitter, PROBE_EYE_MIN, PROBE_EYE_MAX,
                         failures, channels, summary);
  endtask
