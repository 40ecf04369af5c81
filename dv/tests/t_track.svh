  localparam real TRACK_RATE = 1.0 / 4000.0;
  localparam int TRACK_GRANT_PERIOD = 8000;
  localparam int TRACK_CLOCKS = 400_000;
  localparam int TRACK_TOLERANCE = 3;
  localparam int TRACK_SAMPLE = 50;
  localparam int TRACK_OSC_PERIOD = 2000;
  localparam int TRACK_OSC_WAIT = 200;
  localparam int TRACK_STOP_BOUND = 20_000;

  // one grant interval of lead, and four UI of oscillator counts
  localparam int TRACK_LEAD = 8000;
  localparam int TRACK_OSC_BOUND = 1024;

  // the channel's oscillator moves 4 counts per fine step, so the gain is 1/4 in 8.8
  localparam int TRACK_GAIN = 64;

  real track_read_worst[RANKS][LANES];
  real track_write_worst[RANKS][LANES];
  longint unsigned track_read_when[RANKS][LANES];
  longint unsigned track_write_when[RANKS][LANES];
  bit track_sampling = 0;
  int track_samples = 0;
  int track_windows = 0;
  longint unsigned track_osc_read[RANKS];
  longint unsigned track_osc_oldest = 0;
  int track_blind_reads = 0;
  int track_own_reads = 0;
  longint unsigned track_window_last = 0;
  longint unsigned track_window_gap = 0;
  longint unsigned track_window_first = 0;
  longint unsigned track_sample_start = 0;
  real track_profile_read[$];
  real track_profile_write[$];
  bit track_watch_running = 0;

  function automatic real track_read_error(int rank, int lane);
    return real'(port_rd(rank, lane)) - chan.true_rd_centre(rank, lane, cycle);
  endfunction

  function automatic real track_write_error(int rank, int lane);
    return real'(port_wr(rank, lane)) - chan.true_wr_centre(rank, lane, cycle);
  endfunction

  function automatic void track_clear();
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        track_read_worst[r][l] = 0.0;
        track_write_worst[r][l] = 0.0;
        track_read_when[r][l] = 0;
        track_write_when[r][l] = 0;
      end
      track_osc_read[r] = cycle;
    end
    track_samples = 0;
    track_windows = 0;
    track_osc_oldest = 0;
    track_blind_reads = 0;
    track_own_reads = 0;
    track_window_last = 0;
    track_window_gap = 0;
    track_window_first = 0;
    track_sample_start = cycle;
    track_profile_read.delete();
    track_profile_write.delete();
  endfunction

  function automatic void track_sample();
    real error;
    int bin;
    track_samples++;
    bin = int'((cycle - track_sample_start) / longint'(TRACK_GRANT_PERIOD));
    while (track_profile_read.size() <= bin) begin
      track_profile_read.push_back(0.0);
      track_profile_write.push_back(0.0);
    end
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (chan.dead[r][l]) continue;
        error = track_read_error(r, l);
        track_profile_read[bin] = worse(track_profile_read[bin], error);
        if (real_abs(error) > real_abs(track_read_worst[r][l])) begin
          track_read_worst[r][l] = error;
          track_read_when[r][l] = cycle;
        end
        error = track_write_error(r, l);
        track_profile_write[bin] = worse(track_profile_write[bin], error);
        if (real_abs(error) > real_abs(track_write_worst[r][l])) begin
          track_write_worst[r][l] = error;
          track_write_when[r][l] = cycle;
        end
      end
    end
  endfunction

  // The first lane of a group carries its MRR count, so note every oscillator read
  // taken while that lane samples outside its eye.
  function automatic void track_osc_check(int rank);
    int lane;
    real half;
    for (int g = 0; g < GROUPS; g++) begin
      lane = g * GROUP_BITS;
      half = chan.rd_width(rank, lane, port_vref(rank, g)) / 2.0 - real'(chan.jitter);
      if (real_abs(track_read_error(rank, lane)) >= half) begin
        track_blind_reads++;
        if (track_blind_reads <= 8)
          $display("note: oscillator read of rank %0d group %0d at clock %0d, lane %0d is %0.2f steps off a %0.1f step eye",
                   rank, g, cycle, lane, track_read_error(rank, lane),
                   chan.rd_width(rank, lane, port_vref(rank, g)));
      end
    end
  endfunction

  // tracking monitor
  task automatic track_watch();
    bit window_q;
    window_q = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        window_q = 0;
        continue;
      end
      if (cmd_valid && cmd_ready && cmd_type == CMD_MRR && int'(cmd_mr_addr) == MR_OSC_MSB &&
          int'(cmd_rank) < RANKS) begin
        track_osc_read[int'(cmd_rank)] = cycle;
        track_osc_check(int'(cmd_rank));
      end
      if (track_sampling && phyupd_req && phyupd_ack && !window_q && phyupd_type == 2'd1) begin
        track_windows++;
        if (track_window_first == 0) track_window_first = cycle - track_sample_start;
        if (track_window_last != 0 && cycle - track_window_last > track_window_gap)
          track_window_gap = cycle - track_window_last;
        track_window_last = cycle;
        for (int r = 0; r < RANKS; r++)
          if (cycle - track_osc_read[r] > track_osc_oldest) track_osc_oldest = cycle - track_osc_read[r];
      end
      window_q = phyupd_req && phyupd_ack;
      if (track_sampling && mem_cmd.valid && !mem_cmd.injected && mem_cmd.kind == CMD_RD)
        track_own_reads++;
      if (track_sampling && cycle % longint'(TRACK_SAMPLE) == 0) track_sample();
    end
  endtask

  task automatic track_start_watch();
    track_clear();
    if (track_watch_running) return;
    track_watch_running = 1;
    fork
      track_watch();
    join_none
  endtask

  // per-lane worst errors
  function automatic void track_report(string what, int tolerance, output real read_worst,
                                       output real write_worst, output int over);
    string line;
    read_worst = 0.0;
    write_worst = 0.0;
    over = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        line = $sformatf("%s: rank %0d group %2d read", what, r, g);
        for (int b = 0; b < GROUP_BITS; b++)
          line = {line, $sformatf(" %6.2f", track_read_worst[r][g*GROUP_BITS+b])};
        line = {line, "  write"};
        for (int b = 0; b < GROUP_BITS; b++)
          line = {line, $sformatf(" %6.2f", track_write_worst[r][g*GROUP_BITS+b])};
        $display("%s", line);
      end
      for (int l = 0; l < LANES; l++) begin
        read_worst = worse(read_worst, track_read_worst[r][l]);
        write_worst = worse(write_worst, track_write_worst[r][l]);
        if (real_abs(track_read_worst[r][l]) > real'(tolerance)) begin
          over++;
          tb_error($sformatf("%s rank %0d lane %0d: read error %0.2f at clock %0d, limit %0d", what,
                             r, l, track_read_worst[r][l], track_read_when[r][l], tolerance));
        end
        if (real_abs(track_write_worst[r][l]) > real'(tolerance)) begin
          over++;
          tb_error($sformatf("%s rank %0d lane %0d: write error %0.2f at clock %0d, limit %0d",
                             what, r, l, track_write_worst[r][l], track_write_when[r][l], tolerance));
        end
      end
    end
  endfunction

  // worst error per grant period
  function automatic void track_profile(string what);
    string read_line;
    string write_line;
    read_line = "";
    write_line = "";
    foreach (track_profile_read[i]) begin
      read_line = {read_line, $sformatf(" %0.1f", track_profile_read[i])};
      write_line = {write_line, $sformatf(" %0.1f", track_profile_write[i])};
    end
    $display("%s: worst read error per %0d clocks:%s", what, TRACK_GRANT_PERIOD, read_line);
    $display("%s: worst write error per %0d clocks:%s", what, TRACK_GRANT_PERIOD, write_line);
  endfunction

  // Mirror skews that leave no room above the centre, so the ramp never carries a
  // trained centre past the range end.
  function automatic void track_channel(int headroom, int jitter);
    int limit;
    chan.randomize_target(1.5, 3.0, 0.35, 0.6, jitter);
    chan.fb_noise = chan.jitter;
    limit = CODE_TOP - chan.centre - headroom;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (chan.rd_skew[r][l] > limit) chan.rd_skew[r][l] = -chan.rd_skew[r][l];
        if (chan.wr_skew[r][l] > limit) chan.wr_skew[r][l] = -chan.wr_skew[r][l];
      end
    end
  endfunction

  // loop settings can be overridden from the command line to explore them
  task automatic track_params(int kp_shift = 6, int ki_shift = 14, int interval = 1024,
                              int rounds = 16);
    int lead;
    lead = TRACK_LEAD;
    void'($value$plusargs("TRK_KP=%d", kp_shift));
    void'($value$plusargs("TRK_KI=%d", ki_shift));
    void'($value$plusargs("TRK_LEAD=%d", lead));
    ver_write(REG_TRK_CFG, {16'(interval), 8'h0, 4'(ki_shift), 4'(kp_shift)});
    ver_write(REG_TRK_PRED, {16'(TRACK_OSC_BOUND), 16'(lead)});
    ver_write(REG_TRK_OSC, {16'(TRACK_OSC_WAIT), 16'(TRACK_OSC_PERIOD)});
    ver_write(REG_TRK_GAIN, 32'(16'(TRACK_GAIN)));
    ver_write(REG_SETTLE_CFG, 32'(8'(rounds)));
  endtask

  // leveling and gate preset
  task automatic track_setup(int rounds = 16);
    ver_setup(.n(4));
    level_params();
    track_params(.rounds(rounds));
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        ver_code_write(r, CODE_WDQS, g, chan.leveled_wdqs(r, g));
        ver_code_write(r, CODE_RE, g, chan.gate_code(r, g, GATE_FRACTION));
      end
    end
    ver_apply();
  endtask

  // hand-off state
  task automatic track_expect_handoff(string what);
    bit [31:0] word;
    ver_read(REG_STATUS, word);
    if (!word[1]) tb_error($sformatf("%s: STATUS 0x%08h after training, not tracking", what, word));
    ver_read(REG_TRK_STATUS, word);
    if (word[1:0] != 2'd3 || word[7:4] != ALL_RANKS || !word[2])
      tb_error($sformatf("%s: TRK_STATUS 0x%08h at hand-off, expected state 3, baselines 0x%0h and SETTLE_OK",
                         what, word, ALL_RANKS));
    ver_expect_irq(1, 0, $sformatf("%s settle ITEM_FAIL", what));
  endtask

  task automatic track_ctrl(bit [3:0] rank_en, bit settle, bit track, bit start);
    ver_write(REG_CTRL, {20'h0, rank_en, 3'b0, settle, track, 2'b00, start});
  endtask

  task automatic track_train(string what, output longint clocks);
    gly_step_list_t steps;
    bit [31:0] word;
    steps = '{STEP_TABLE, STEP_READ_EYE, STEP_WRITE_EYE};
    ver_program(steps);
    ver_load_cfg();
    ver_snapshot_codes();
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    track_ctrl(ALL_RANKS, 1, 1, 1);
    run_start_cycle = cycle;
    ver_wait_idle(RUN_LIMIT, clocks);
    for (int e = 0; e < 3; e++) level_expect_all(e, SST_OK, what);
    track_expect_handoff(what);
  endtask

  // Own traffic gives about 0.04 reads per clock per rank. A periodic drain starts
  // 64 clocks early, so windows stay at most one period apart.
  function automatic void track_controller(int grant_period);
    ctrl.ready_pct = 80;
    ctrl.refresh_en = 1;
    ctrl.grant_delay_min = 0;
    ctrl.grant_delay_max = 64;
    ctrl.grant_period = grant_period;
    ctrl.grant_lead = (grant_period > 0) ? 64 : 0;
    ctrl.traffic_en = 1;
    ctrl.traffic_pct = 30;
  endfunction

  function automatic void track_ramp(real read_rate, real write_rate);
    chan.drift_start = cycle;
    chan.drift_rd = read_rate;
    chan.drift_wr = write_rate;
  endfunction

  task automatic track_stop(string what, output longint clocks);
    bit [31:0] word;
    longint unsigned start;
    ver_read(REG_CTRL, word);
    ver_write(REG_CTRL, word & ~32'h0000_000F);
    start = cycle;
    do begin
      ver_read(REG_STATUS, word);
      if (cycle - start > longint'(TRACK_STOP_BOUND)) begin
        tb_error($sformatf("%s: STATUS.TRACKING still set %0d clocks after TRK_EN was cleared",
                           what, TRACK_STOP_BOUND));
        break;
      end
    end while (word[1]);
    clocks = longint'(cycle - start);
  endtask

  task automatic t_track_target(string name, int jitter);
    longint clocks;
    longint stop_clocks;
    real read_worst;
    real write_worst;
    real read_rate;
    real handoff_read;
    real handoff_write;
    int over;

    track_channel(TRACK_CLOCKS / 4000 + 4, jitter);
    max_cycles = 3_000_000;
    ver_backpressure();
    track_setup();
    track_start_watch();
    track_train(name, clocks);
    void'(track_check_now(name, CODE_TOP, CODE_TOP, handoff_read, handoff_write));

    track_controller(TRACK_GRANT_PERIOD);
    track_ramp(TRACK_RATE, TRACK_RATE);
    track_clear();
    track_sampling = 1;
    wait_clocks(TRACK_CLOCKS);
    track_sampling = 0;

    track_report(name, TRACK_TOLERANCE, read_worst, write_worst, over);
    if (track_windows < TRACK_CLOCKS / TRACK_GRANT_PERIOD / 2)
      tb_error($sformatf("%s: only %0d tracking windows", name, track_windows));
    if (track_window_gap > longint'(TRACK_GRANT_PERIOD))
      tb_error($sformatf("%s: tracking windows %0d clocks apart, the ramp outruns two steps per window",
                         name, track_window_gap));
    if (track_osc_oldest > longint'(TRACK_OSC_PERIOD) + 512)
      tb_error($sformatf("%s: a tracking window came %0d clocks after the last oscillator read", name,
                         track_osc_oldest));
    read_rate = real'(track_own_reads) / real'(TRACK_CLOCKS) / real'(RANKS);
    track_profile(name);
    track_stop(name, stop_clocks);
    ver_note = $sformatf("jitter %0d, %0d clocks of ramp, worst read error %0.2f, worst write error %0.2f (limit %0d), %0d lanes over, at hand-off %0.2f and %0.2f, %0d windows at most %0d clocks apart, the first %0d clocks after hand-off, oldest count %0d clocks, %0.3f controller reads per clock per rank, training %0d clocks, stop %0d clocks",
                         jitter, TRACK_CLOCKS, read_worst, write_worst, TRACK_TOLERANCE, over,
                         handoff_read, handoff_write, track_windows, track_window_gap,
                         track_window_first, track_osc_oldest, read_rate, clocks, stop_clocks);
  endtask

  // centres next to UI boundaries
  task automatic t_track_carry();
    longint clocks;
    longint stop_clocks;
    real read_worst;
    real write_worst;
    int over;
    int carries;
    int crossed;
    int lanes[4];
    int start_rd[4];
    int start_wr[4];

    track_channel(40, 1);
    lanes = '{1, 22, 43, 64};
    chan.rd_skew[0][lanes[0]] = -UNIT - 2;
    chan.rd_skew[0][lanes[1]] = -2;
    chan.rd_skew[0][lanes[2]] = UNIT - 3;
    chan.rd_skew[RANKS-1][lanes[3]] = -3;
    chan.wr_skew[0][lanes[0]] = -UNIT + 2;
    chan.wr_skew[0][lanes[1]] = 2;
    chan.wr_skew[0][lanes[2]] = UNIT + 1;
    chan.wr_skew[RANKS-1][lanes[3]] = 3;
    ver_backpressure();
    track_setup();
    track_start_watch();
    track_train("track_carry", clocks);

    for (int i = 0; i < 4; i++) begin
      start_rd[i] = port_rd((i == 3) ? RANKS - 1 : 0, lanes[i]);
      start_wr[i] = port_wr((i == 3) ? RANKS - 1 : 0, lanes[i]);
    end
    carries = dut.u_chk_carry.carries;
    track_controller(4000);
    track_ramp(TRACK_RATE, -TRACK_RATE);
    track_clear();
    track_sampling = 1;
    wait_clocks(40_000);
    track_sampling = 0;

    track_report("track_carry", TRACK_TOLERANCE, read_worst, write_worst, over);
    crossed = 0;
    for (int i = 0; i < 4; i++) begin
      int rank;
      rank = (i == 3) ? RANKS - 1 : 0;
      if ((port_rd(rank, lanes[i]) >> FINE_W) != (start_rd[i] >> FINE_W)) crossed++;
      else tb_error($sformatf("track_carry: rank %0d lane %0d read code %0d to %0d stayed in its UI",
                              rank, lanes[i], start_rd[i], port_rd(rank, lanes[i])));
      if ((port_wr(rank, lanes[i]) >> FINE_W) != (start_wr[i] >> FINE_W)) crossed++;
      else tb_error($sformatf("track_carry: rank %0d lane %0d write code %0d to %0d stayed in its UI",
                              rank, lanes[i], start_wr[i], port_wr(rank, lanes[i])));
    end
    if (dut.u_chk_carry.carries == carries) tb_error("track_carry: no carry while tracking");
    track_stop("track_carry", stop_clocks);
    ver_note = $sformatf("%0d of 8 codes crossed a UI boundary, %0d carries while tracking, worst read %0.2f, write %0.2f",
                         crossed, dut.u_chk_carry.carries - carries, read_worst, write_worst);
  endtask

  task automatic t_track_clamp();
    longint clocks;
    longint stop_clocks;
    bit [31:0] word;
    int lane;
    int highest_rd;
    int highest_wr;
    bit wrapped;
    int left;
    int right;
    int centre;
    int status;

    track_channel(40, 1);
    lane = 9;
    chan.rd_skew[0][lane] = CODE_TOP - chan.centre - 12;
    chan.wr_skew[0][lane] = CODE_TOP - chan.centre - 12;
    chan.rd_width_max[0][lane] = 0.5 * UNIT;
    chan.wr_width[0][lane] = 0.5 * UNIT;
    ver_backpressure();
    track_setup();
    track_start_watch();
    track_train("track_clamp", clocks);
    ver_write(REG_IRQ_STATUS, 32'h1FF);

    // drift past the range top
    track_controller(2000);
    track_ramp(TRACK_RATE, TRACK_RATE);
    highest_rd = 0;
    highest_wr = 0;
    wrapped = 0;
    for (int i = 0; i < 1000; i++) begin
      wait_clocks(100);
      if (port_rd(0, lane) > highest_rd) highest_rd = port_rd(0, lane);
      if (port_wr(0, lane) > highest_wr) highest_wr = port_wr(0, lane);
      if (port_rd(0, lane) < highest_rd - 2 || port_wr(0, lane) < highest_wr - 2) wrapped = 1;
    end

    if (wrapped) tb_error($sformatf("track_clamp: lane %0d code fell from its highest (read %0d, write %0d)",
                                    lane, highest_rd, highest_wr));
    if (port_rd(0, lane) != CODE_TOP || port_wr(0, lane) != CODE_TOP)
      tb_error($sformatf("track_clamp: lane %0d read %0d write %0d, expected both held at %0d", lane,
                         port_rd(0, lane), port_wr(0, lane), CODE_TOP));
    ver_expect_irq(7, 1, "track_clamp CLAMP");
    ver_read(REG_STATUS, word);
    if (!word[1]) tb_error("track_clamp: tracking stopped at the clamp");
    ver_result(0, 0, lane, left, right, centre, status);
    track_stop("track_clamp", stop_clocks);
    ver_note = $sformatf("lane %0d held at %0d (read) and %0d (write), read result status %0d, CLAMP raised",
                         lane, port_rd(0, lane), port_wr(0, lane), status);
  endtask

  // codes against the channel now
  function automatic int track_check_now(string what, int read_tolerance, int write_tolerance,
                                         output real read_worst, output real write_worst);
    int misses;
    real error;
    misses = 0;
    read_worst = 0.0;
    write_worst = 0.0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        error = track_read_error(r, l);
        read_worst = worse(read_worst, error);
        if (real_abs(error) > real'(read_tolerance)) begin
          misses++;
          tb_error($sformatf("%s rank %0d lane %0d: read code %0d, channel %0.2f", what, r, l,
                             port_rd(r, l), chan.true_rd_centre(r, l, cycle)));
        end
        error = track_write_error(r, l);
        write_worst = worse(write_worst, error);
        if (real_abs(error) > real'(write_tolerance)) begin
          misses++;
          tb_error($sformatf("%s rank %0d lane %0d: write code %0d, channel %0.2f", what, r, l,
                             port_wr(r, l), chan.true_wr_centre(r, l, cycle)));
        end
      end
    end
    return misses;
  endfunction

  // Drift runs from rank 0's write eye to the last rank's write eye, so only
  // settle can remove it before hand-off.
  task automatic t_track_settle(string name, real read_rate);
    gly_step_list_t steps;
    longint clocks;
    longint stop_clocks;
    real drifted;
    real settled_read;
    real settled_write;
    real tracked_read;
    real tracked_write;
    int misses;
    int over;
    int blind;

    track_channel(40, 3);
    ver_backpressure();
    track_setup(.rounds(32));
    track_start_watch();
    steps = '{STEP_TABLE, STEP_READ_EYE, STEP_WRITE_EYE};
    ver_program(steps);
    ver_load_cfg();
    ver_snapshot_codes();
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    track_ctrl(ALL_RANKS, 1, 1, 1);
    run_start_cycle = cycle;

    while (ver_step_end_cycles.size() < 3) @(posedge clk);
    track_ramp(read_rate, TRACK_RATE);
    while (ver_step_end_cycles.size() < 3 * RANKS - 1) @(posedge clk);
    chan.drift_stop = cycle;
    drifted = chan.wr_drift(cycle);
    ver_wait_idle(RUN_LIMIT, clocks);
    for (int e = 0; e < 3; e++) level_expect_all(e, SST_OK, name);
    track_expect_handoff(name);

    misses = track_check_now($sformatf("%s at hand-off", name), READ_TOLERANCE, WRITE_TOLERANCE,
                             settled_read, settled_write);
    blind = track_blind_reads;

    track_controller(0);
    track_clear();
    track_sampling = 1;
    wait_clocks(40_000);
    track_sampling = 0;
    track_report(name, TRACK_TOLERANCE, tracked_read, tracked_write, over);
    track_stop(name, stop_clocks);
    ver_note = $sformatf("%0.1f steps of write drift and %0.1f of read drift before hand-off, at hand-off worst read %0.2f write %0.2f (%0d misses), then worst read %0.2f write %0.2f, %0d oscillator counts read through a lane outside its eye",
                         drifted, chan.rd_drift(cycle), settled_read, settled_write, misses,
                         tracked_read, tracked_write, blind);
  endtask

  // resume with an empty program
  task automatic track_resume(string what);
    gly_step_list_t steps;
    longint clocks;
    bit [31:0] word;
    steps = '{};
    ver_program(steps);
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    track_ctrl(ALL_RANKS, 1, 1, 1);
    run_start_cycle = cycle;
    ver_wait_idle(RUN_LIMIT, clocks);
    ver_read(REG_STATUS, word);
    if (!word[1]) tb_error($sformatf("%s: STATUS 0x%08h, tracking did not resume", what, word));
    ver_expect_irq(0, 1, $sformatf("%s PROG_DONE", what));
  endtask

  task automatic t_track_stop();
    longint clocks;
    longint stop_clocks;
    longint unsigned stopped_at;
    real read_worst;
    real write_worst;
    real resumed_read;
    real resumed_write;
    int over;
    int frozen_rd[RANKS][LANES];
    int frozen_wr[RANKS][LANES];
    int moved;
    int windows;

    track_channel(40, 1);
    ver_backpressure();
    track_setup();
    track_start_watch();
    track_train("track_stop", clocks);
    track_controller(2000);
    track_ramp(1.0 / 4000.0, 1.0 / 4000.0);
    track_clear();
    track_sampling = 1;
    wait_clocks(30_000);
    track_sampling = 0;
    track_report("track_stop before", TRACK_TOLERANCE, read_worst, write_worst, over);

    // codes frozen while stopped
    track_stop("track_stop", stop_clocks);
    stopped_at = cycle;
    if (phyupd_req && phyupd_type == 2'd1) tb_error("track_stop: tracking request up after the stop");
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        frozen_rd[r][l] = port_rd(r, l);
        frozen_wr[r][l] = port_wr(r, l);
      end
    end
    windows = ctrl.grants;
    ctrl.grant_period = 0;
    ctrl.grant_lead = 0;
    wait_clocks(20_000);
    moved = 0;
    for (int r = 0; r < RANKS; r++)
      for (int l = 0; l < LANES; l++)
        if (port_rd(r, l) != frozen_rd[r][l] || port_wr(r, l) != frozen_wr[r][l]) moved++;
    if (moved > 0) tb_error($sformatf("track_stop: %0d lanes moved after tracking stopped", moved));
    if (ctrl.grants != windows)
      tb_error($sformatf("track_stop: %0d windows after tracking stopped", ctrl.grants - windows));

    // resume and settle
    track_resume("track_stop");
    track_controller(2000);
    track_clear();
    track_sampling = 1;
    wait_clocks(30_000);
    track_sampling = 0;
    track_report("track_stop after", TRACK_TOLERANCE, resumed_read, resumed_write, over);
    track_stop("track_stop again", stop_clocks);
    ver_note = $sformatf("stopped %0d clocks after TRK_EN cleared, %0d lanes moved while stopped, worst before read %0.2f write %0.2f, after resume read %0.2f write %0.2f",
                         stop_clocks, moved, read_worst, write_worst, resumed_read, resumed_write);
  endtask

  function automatic int track_reset_codes();
    int wrong;
    wrong = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (port_rd(r, l) != chan.centre || port_wr(r, l) != chan.centre) wrong++;
      end
      for (int g = 0; g < GROUPS; g++) begin
        if (port_wdqs(r, g) != chan.centre || port_re(r, g) != 0 || port_vref(r, g) != 64) wrong++;
      end
    end
    return wrong;
  endfunction

  task automatic t_track_reset();
    longint clocks;
    longint stop_clocks;
    bit [31:0] word;
    real read_worst;
    real write_worst;
    int over;
    int waits;
    int wrong;

    track_channel(40, 1);
    ver_backpressure();
    track_setup();
    track_start_watch();
    track_train("track_reset", clocks);
    track_controller(2000);
    track_ramp(1.0 / 4000.0, 1.0 / 4000.0);
    wait_clocks(20_000);

    // reset inside a tracking window
    wait (phyupd_req && phyupd_ack && phyupd_type == 2'd1);
    chan.drift_stop = cycle;
    level_reset_access("track_reset", waits);
    wait_clocks(2);
    ver_read(REG_STATUS, word);
    if (word[1:0] != 2'b00) tb_error($sformatf("track_reset: STATUS 0x%08h after reset", word));
    if (phyupd_req) tb_error("track_reset: phyupd_req up after reset");
    wrong = track_reset_codes();
    if (wrong > 0) tb_error($sformatf("track_reset: %0d codes not at their reset values", wrong));
    ctrl.traffic_en = 0;
    ctrl.grant_period = 0;
    wait_clocks(2000);
    if (phyupd_req) tb_error("track_reset: a window was requested with nothing to track");

    // clean rerun
    track_setup();
    track_train("track_reset rerun", clocks);
    track_controller(2000);
    track_clear();
    track_sampling = 1;
    wait_clocks(30_000);
    track_sampling = 0;
    track_report("track_reset rerun", TRACK_TOLERANCE, read_worst, write_worst, over);
    track_stop("track_reset", stop_clocks);
    ver_note = $sformatf("reset inside a tracking window, first access after %0d waits, %0d codes off reset, rerun worst read %0.2f write %0.2f",
                         waits, wrong, read_worst, write_worst);
  endtask

  // results and locks while tracking
  task automatic t_track_apb();
    longint clocks;
    longint stop_clocks;
    bit [31:0] word;
    bit [31:0] old_word;
    bit err;
    bit [31:0] results[RANKS][2][LANES];
    bit [31:0] eye_map[RANKS][GROUPS];
    longint unsigned started;
    longint unsigned slowest;
    int reads;
    int changed;
    int refused;
    int code;
    int port_before;
    int expected_count;

    track_channel(40, 1);
    ver_backpressure();
    track_setup();
    track_start_watch();
    track_train("track_apb", clocks);
    for (int r = 0; r < RANKS; r++) begin
      for (int kind = 0; kind < 2; kind++)
        for (int l = 0; l < LANES; l++) ver_read(gly_ref_pkg::result_address(r, kind, l), results[r][kind][l]);
      for (int g = 0; g < GROUPS; g++) ver_read(gly_ref_pkg::eye_map_address(r, g, 0), eye_map[r][g]);
    end
    track_controller(2000);
    track_ramp(TRACK_RATE, TRACK_RATE);

    // result sweeps
    slowest = 0;
    reads = 0;
    changed = 0;
    for (int sweep = 0; sweep < 3; sweep++) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int kind = 0; kind < 2; kind++) begin
          for (int l = 0; l < LANES; l++) begin
            started = cycle;
            ver_read(gly_ref_pkg::result_address(r, kind, l), word);
            if (cycle - started > slowest) slowest = cycle - started;
            reads++;
            if (word != results[r][kind][l]) begin
              changed++;
              tb_error($sformatf("track_apb: rank %0d kind %0d lane %0d result 0x%08h, 0x%08h at hand-off",
                                 r, kind, l, word, results[r][kind][l]));
            end
          end
        end
        for (int g = 0; g < GROUPS; g++) begin
          started = cycle;
          ver_read(gly_ref_pkg::eye_map_address(r, g, 0), word);
          if (cycle - started > slowest) slowest = cycle - started;
          reads++;
          if (word != eye_map[r][g]) begin
            changed++;
            tb_error($sformatf("track_apb: rank %0d group %0d eye map 0x%08h, 0x%08h at hand-off", r,
                               g, word, eye_map[r][g]));
          end
        end
      end
    end
    if (slowest > longint'(LANES) + 12)
      tb_error($sformatf("track_apb: a results read took %0d clocks", slowest));

    // status, locks and code window
    ver_read(REG_STATUS, word);
    if (word[1:0] != 2'b10) tb_error($sformatf("track_apb: STATUS 0x%08h while tracking", word));
    refused = 0;
    ver_read(REG_TRAFFIC, old_word);
    ver_write_err(REG_TRAFFIC, old_word ^ 32'h0000_0F00, err);
    ver_read(REG_TRAFFIC, word);
    if (err && word == old_word) refused++;
    else tb_error($sformatf("track_apb: TRAFFIC write err %0d, 0x%08h became 0x%08h", err, old_word, word));
    ver_read(REG_TRK_CFG, old_word);
    ver_write_err(REG_TRK_CFG, old_word ^ 32'h0000_0011, err);
    ver_read(REG_TRK_CFG, word);
    if (err && word == old_word) refused++;
    else tb_error($sformatf("track_apb: TRK_CFG write err %0d, 0x%08h became 0x%08h", err, old_word, word));
    ver_read(REG_CTRL, old_word);
    ver_write_err(REG_CTRL, old_word | 32'h1, err);
    ver_read(REG_STATUS, word);
    if (err && word[1]) refused++;
    else tb_error($sformatf("track_apb: START while tracking err %0d, STATUS 0x%08h", err, word));
    ver_write_err(gly_ref_pkg::code_address(0, 0, 5), 32'(CODE_TOP / 3), err);
    if (err) refused++;
    else tb_error("track_apb: code window write accepted while tracking");
    ver_write_err(REG_IRQ_ENABLE, 32'h80, err);
    if (err) tb_error("track_apb: IRQ_ENABLE write refused while tracking");
    ver_write(REG_IRQ_ENABLE, 32'h0);

    for (int l = 0; l < LANES; l += 7) begin
      port_before = port_rd(0, l);
      ver_code_read(0, CODE_RD, l, code);
      if (code != port_before && code != port_rd(0, l))
        tb_error($sformatf("track_apb: code window lane %0d reads %0d, port %0d then %0d", l, code,
                           port_before, port_rd(0, l)));
    end

    // oscillator count in TRK_STATUS
    ver_read(REG_TRK_STATUS, word);
    expected_count = chan.osc_count(0, 0, cycle);
    if (word[1:0] != 2'd3 || abs_int(int'(word[31:16]) - expected_count) > 4)
      tb_error($sformatf("track_apb: TRK_STATUS 0x%08h, expected state 3 and a count near %0d", word,
                         expected_count));
    track_stop("track_apb", stop_clocks);
    ver_note = $sformatf("%0d results and eye-map reads while tracking, %0d changed, slowest %0d clocks, %0d writes refused, TRK_STATUS 0x%08h",
                         reads, changed, slowest, refused, word);
  endtask
