  localparam int SETTLE_RAMP_CHANNELS = 3;
  localparam int SETTLE_RAMP_ONE_STEP_CHANNELS = 3;
  localparam int SETTLE_RAMP_FIRST = 3201;
  localparam int SETTLE_RAMP_ONE_STEP_FIRST = 3301;
  localparam longint SETTLE_RAMP_CHANNEL_CLOCKS = 800_000;
  localparam int SETTLE_RAMP_START_LIMIT = 2000;

  // The centres rise through settle on the grid (about 150,000 clocks), the
  // wait for the first tracking window and the observation, near 60 steps.
  localparam int SETTLE_RAMP_HEADROOM = 72;

  // read errors of the span that ends RESTART_RAMP_OBSERVE clocks after hand-off
  real settle_ramp_read_kept[RANKS][LANES];
  longint unsigned settle_ramp_read_kept_when[RANKS][LANES];
  int settle_ramp_read_kept_code[RANKS][LANES];
  real settle_ramp_read_kept_centre[RANKS][LANES];

  function automatic void settle_ramp_keep_reads();
    track_sample();
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        settle_ramp_read_kept[r][l] = track_read_worst[r][l];
        settle_ramp_read_kept_when[r][l] = track_read_when[r][l];
        settle_ramp_read_kept_code[r][l] = track_read_code[r][l];
        settle_ramp_read_kept_centre[r][l] = track_read_centre[r][l];
      end
    end
  endfunction

  function automatic void settle_ramp_restore_reads();
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        track_read_worst[r][l] = settle_ramp_read_kept[r][l];
        track_read_when[r][l] = settle_ramp_read_kept_when[r][l];
        track_read_code[r][l] = settle_ramp_read_kept_code[r][l];
        track_read_centre[r][l] = settle_ramp_read_kept_centre[r][l];
      end
    end
  endfunction

  function automatic void settle_ramp_clear_writes();
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        track_write_worst[r][l] = 0.0;
        track_write_when[r][l] = 0;
        track_write_code[r][l] = 0;
        track_write_centre[r][l] = 0.0;
      end
    end
  endfunction

  // One channel: training without drift, then the ramp and the grant grid from
  // the clock of the last program step's end, in which settle starts. Read
  // codes are held to the target from the hand-off on, and write codes from the
  // end of the first tracking window, because settle's write targets take no
  // lead in the first settle of a program.
  task automatic settle_ramp_channel(string name, int unsigned channel, int jitter,
                                     output string line, output bit failed);
    gly_step_list_t steps;
    gly_rng pick;
    string what;
    longint clocks;
    longint stop_clocks;
    longint unsigned started;
    longint unsigned settle_start;
    longint unsigned settle_seen;
    longint unsigned write_from;
    bit [31:0] word;
    int phase;
    int over;
    int errors_before;
    int eye_misses;
    int eye_lanes;
    real read_worst;
    real write_worst;
    string rates;
    bit settled;

    pick = new(longint'(channel) * 31 + 7);
    phase = pick.range(1, RAMP_GRID - 1);
    what = $sformatf("%s channel %0d", name, channel);
    restart_ramp_what = what;
    restart_ramp_span = " settle";
    restart_ramp_prompt = 0;
    hold_eye_name = what;
    errors_before = errors;
    eye_misses = hold_eye_misses;
    eye_lanes = hold_eye_lanes;
    restart_ramp_eye_clear();

    // training with prompt grants and no controller traffic
    ramp_next_channel();
    target_channel(channel);
    track_channel(SETTLE_RAMP_HEADROOM, jitter, 0, 1, PROBE_EYE_MIN);
    ctrl.traffic_en = 0;
    ramp_prompt();
    ver_backpressure();
    track_setup(.rounds(16), .osc_bound(0));
    track_refs_valid = 0;
    steps = '{STEP_TABLE, STEP_READ_EYE, STEP_WRITE_EYE};
    ver_program(steps);
    ver_load_cfg();
    ver_snapshot_codes();
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    started = cycle;
    track_ctrl(ALL_RANKS, 1, 1, 1);
    run_start_cycle = cycle;

    // The step-end list belongs to the previous program until STATUS.BUSY rises.
    while (ver_busy_rise_cycle < started) @(posedge clk);
    while (ver_step_end_cycles.size() < 3 * RANKS) @(posedge clk);
    settle_start = ver_step_end_cycles[3*RANKS-1];
    restart_probe_drift(1.0, 1.0);
    chan.drift_start = settle_start;
    restart_ramp_origin = settle_start + longint'(phase);
    ramp_grid(restart_ramp_origin);
    restart_ramp_handoff = 0;
    restart_ramp_armed = 1;
    track_first_done = 0;
    track_first_armed = 1;
    track_clear();
    track_sampling = 1;

    // TRK_STATUS can still read idle for a few clocks after the step end
    do ver_read(REG_TRK_STATUS, word);
    while (word[1:0] != 2'd2 && cycle < settle_start + longint'(SETTLE_RAMP_START_LIMIT));
    settle_seen = cycle;
    if (word[1:0] != 2'd2)
      tb_error($sformatf("%s: TRK_STATUS 0x%08h %0d clocks after the last program step, settle not seen",
                         what, word, cycle - settle_start));

    ver_wait_idle(RUN_LIMIT, clocks);
    if (restart_ramp_handoff == 0) begin
      tb_error($sformatf("%s: STATUS.BUSY was not seen to fall at the hand-off", what));
      restart_ramp_handed_over();
    end
    for (int e = 0; e < 3; e++) level_expect_all(e, SST_OK, what);
    ver_read(REG_TRK_STATUS, word);
    settled = word[2];
    track_expect_handoff(what);
    track_handoff_refs(what, 3);

    // write errors from the end of the first tracking window on
    while (!track_first_done && cycle < restart_ramp_handoff + longint'(RESTART_RAMP_OBSERVE))
      @(posedge clk);
    if (!track_first_done)
      tb_error($sformatf("%s: no tracking window in the %0d clocks after the hand-off", what,
                         RESTART_RAMP_OBSERVE));
    write_from = cycle;
    settle_ramp_clear_writes();

    while (cycle < restart_ramp_handoff + longint'(RESTART_RAMP_OBSERVE)) @(posedge clk);
    settle_ramp_keep_reads();
    while (cycle < write_from + longint'(RESTART_RAMP_OBSERVE)) @(posedge clk);
    track_span_end();
    hold_eye_on = 0;
    lag_on = 0;
    settle_ramp_restore_reads();
    rates = track_rate_check(what);
    track_report(what, TRACK_TOLERANCE, read_worst, write_worst, over);
    track_profile(what);
    ramp_headroom_check(what, SETTLE_RAMP_HEADROOM);
    track_stop(what, stop_clocks);

    eye_misses = hold_eye_misses - eye_misses;
    eye_lanes = hold_eye_lanes - eye_lanes;
    failed = errors != errors_before;
    line = $sformatf("channel %0d: grid %0d clocks after settle start, TRK_STATUS state 2 read %0d clocks after it, settle %0d clocks, SETTLE_OK %0d, at hand-off read %0.2f write %0.2f, then worst read %0.2f, write %0.2f from the first tracking window %0d clocks after hand-off (%0d over), eye use read %0.2f write %0.2f (%0d samples of %0d lanes out), over settle read %0.2f write %0.2f against the channel, %s, %s, %s, %s, %s",
                     channel, phase, settle_seen - settle_start,
                     restart_ramp_handoff - settle_start, settled,
                     restart_ramp_handoff_read, restart_ramp_handoff_write, read_worst, write_worst,
                     write_from - restart_ramp_handoff, over, hold_eye_read_worst,
                     hold_eye_write_worst, eye_misses, eye_lanes, restart_ramp_gap_read,
                     restart_ramp_gap_write, rates, track_grant_text(), lag_text(),
                     track_age_text(), failed ? "FAILED" : "passed");
    $display("%s: %s", name, line);
  endtask

  // A channel count of 0 takes the test's own, and +CHANNELS overrides either.
  task automatic t_settle_ramp(string name, int jitter, int count = 0);
    string line;
    string summary;
    int channels;
    int unsigned first;
    int failures;
    bit failed;

    if (count > 0) channels = count;
    else if (jitter == 1) channels = SETTLE_RAMP_ONE_STEP_CHANNELS;
    else channels = SETTLE_RAMP_CHANNELS;
    first = (jitter == 1) ? SETTLE_RAMP_ONE_STEP_FIRST : SETTLE_RAMP_FIRST;
    channels = ramp_channel_count(name, channels);
    void'($value$plusargs("FIRST_CHANNEL=%d", first));
    max_cycles = cycle + longint'(channels) * SETTLE_RAMP_CHANNEL_CLOCKS + 1_000_000;
    ramp_print_all(channels);

    lag_fail_on = 0;
    track_start_watch();
    hold_start_watch();
    restart_ramp_start_watch();
    lag_start_watch();
    summary = "";
    failures = 0;

    for (int c = 0; c < channels; c++) begin
      settle_ramp_channel(name, first + c, jitter, line, failed);
      summary = {summary, " ", line, ";"};
      if (failed) failures++;
    end
    ver_note = $sformatf("ramp of one step per 4,000 clocks and grants every %0d clocks from the start of the program's settle, jitter %0d, eyes %0.2f to %0.2f UI, %0d of %0d channels failed:%s",
                         RAMP_GRID, jitter, PROBE_EYE_MIN, PROBE_EYE_MAX, failures, channels,
                         summary);
  endtask

  // The restart and settle ramp tests one after another, a few channels each.
  // Each body is called once, because every call adds a copy of it to the build.
  localparam int RAMP_CORNER_CHANNELS = 2;
  localparam int RAMP_CORNER_TESTS = 5;

  task automatic t_ramp_corner();
    string names[RAMP_CORNER_TESTS];
    int jitters[RAMP_CORNER_TESTS];
    string note;
    names = '{"track_restart_ramp_grid", "track_restart_ramp_prompt",
              "track_restart_ramp_grid_one_step", "settle_ramp_grid", "settle_ramp_grid_one_step"};
    jitters = '{3, 3, 1, 3, 1};
    note = $sformatf("%0d ranks, %0d groups of %0d bits, %0d-bit fine codes, %0d channels per test",
                     RANKS, GROUPS, GROUP_BITS, FINE_W, RAMP_CORNER_CHANNELS);
    for (int t = 0; t < RAMP_CORNER_TESTS; t++) begin
      if (names[t].substr(0, 5) == "settle")
        t_settle_ramp(names[t], jitters[t], RAMP_CORNER_CHANNELS);
      else
        t_track_restart_ramp(names[t], names[t] == "track_restart_ramp_prompt", jitters[t],
                             RAMP_CORNER_CHANNELS);
      note = {note, "; ", names[t], ": ", ver_note};
    end
    ver_note = note;
  endtask
