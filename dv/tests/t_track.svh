  localparam real TRACK_RATE = 1.0 / 4000.0;
  localparam int TRACK_GRANT_PERIOD = 8000;
  localparam int TRACK_CLOCKS = 400_000;
  localparam int TRACK_TOLERANCE = 3;
  localparam int TRACK_SAMPLE = 50;
  localparam int TRACK_OSC_PERIOD = 2000;
  localparam int TRACK_OSC_WAIT = 200;
  localparam int TRACK_INTERVAL = 1024;
  localparam int TRACK_KI_SHIFT = 14;
  localparam int TRACK_STOP_BOUND = 20_000;
  localparam int TRACK_FAIR_WIN_LEN = 5;
  localparam int TRACK_FAIR_PERIOD = 1000;
  localparam int TRACK_FAIR_WINDOWS = 40;

  // one grant interval of lead, and four UI of oscillator counts
  localparam int TRACK_LEAD = 8000;
  localparam int TRACK_OSC_BOUND = 1024;

  // the channel's oscillator moves 4 counts per fine step, so the gain is 1/4 in 8.8
  localparam int TRACK_GAIN = 64;

  real track_read_worst[RANKS][LANES];
  real track_write_worst[RANKS][LANES];
  longint unsigned track_read_when[RANKS][LANES];
  longint unsigned track_write_when[RANKS][LANES];
  int track_read_code[RANKS][LANES];
  int track_write_code[RANKS][LANES];
  real track_read_centre[RANKS][LANES];
  real track_write_centre[RANKS][LANES];
  bit track_sampling = 0;
  int track_samples = 0;
  int track_windows = 0;
  int track_blind_reads = 0;
  int track_own_reads = 0;
  longint unsigned track_window_last = 0;
  longint unsigned track_window_gap = 0;
  longint unsigned track_window_first = 0;
  longint unsigned track_sample_start = 0;
  real track_profile_read[$];
  real track_profile_write[$];
  bit track_watch_running = 0;

  // controller reads per rank and grant lateness on the grid
  localparam real TRACK_READ_RATE_MIN = 0.03;
  localparam real TRACK_READ_RATE_MAX = 0.05;
  localparam int TRACK_GRANT_LATE_MAX = 64;
  longint track_rank_reads[RANKS];
  bit track_late_check_on = 1;
  int track_grid_grants = 0;
  longint track_grant_late_worst = 0;
  longint unsigned track_grant_late_when = 0;
  int track_grant_late_misses = 0;
  int track_grant_grid_asked = 0;
  longint unsigned track_grant_origin_asked = 0;
  longint unsigned track_stop_cleared = 0;

  // two-step limit of tracking windows, from the ports
  int track_limit_rd[RANKS][LANES];
  int track_limit_wr[RANKS][LANES];
  bit track_limit_exempt[2][RANKS][LANES];
  bit track_limit_open = 0;
  longint unsigned track_limit_opened = 0;
  longint unsigned track_limit_due = 0;
  int track_limit_windows = 0;
  int track_limit_misses = 0;
  int track_training_windows = 0;
  int track_tracking_windows = 0;
  longint unsigned track_training_end = 0;

  // ages at tracking windows
  longint unsigned track_target_written[RANKS][GROUPS];
  int track_rd_prev[RANKS][LANES];
  longint unsigned track_count_start[RANKS];
  longint unsigned track_count_stand[RANKS];
  longint unsigned track_count_next[RANKS];
  longint unsigned track_count_from[RANKS];
  longint unsigned track_set_start = 0;
  longint track_set_longest = 0;
  longint track_target_age_limit = 0;
  longint track_count_age_limit = 0;
  longint track_target_age_worst = 0;
  longint track_count_age_worst = 0;
  longint unsigned track_count_age_when = 0;
  int track_age_windows = 0;
  bit track_age_on = 0;
  int track_age_misses = 0;

  // the tracking run since the last hand-off
  longint unsigned track_run_start = 0;
  longint unsigned track_run_request = 0;
  int track_run_windows = 0;

  // codes at the end of the first tracking window
  bit track_first_armed = 0;
  bit track_first_done = 0;
  longint unsigned track_first_cycle = 0;
  real track_first_read[RANKS][LANES];
  real track_first_write[RANKS][LANES];

  // tracking shadow mirror and application fairness
  localparam int TRACK_SHADOW_W = RE_COARSE_W + FINE_W + 2;
  int track_shadow[2][RANKS][LANES];
  bit track_fair_on = 0;
  bit track_fair_dirty[RANKS][GROUPS];
  bit track_fair_touched[RANKS][GROUPS];
  int track_fair_codes[RANKS][LANES][2];
  int track_fair_wait[RANKS][GROUPS];
  int track_fair_class_size[RANKS][GROUPS];
  bit track_fair_ahead[RANKS][GROUPS][RANKS*GROUPS];
  int track_fair_top = 0;
  int track_fair_win_len = 1;
  int track_fair_worst = 0;
  int track_fair_windows = 0;
  int track_fair_dirty_pairs = 0;
  int track_fair_fewest = -1;
  int track_fair_misses = 0;

  // references fixed at hand-off
  int track_latency[RANKS];
  int track_write_trained[RANKS][LANES];
  real track_write_base[RANKS];
  bit track_refs_valid = 0;
  real track_step_drift[$];
  typedef real track_centres_t[RANKS][LANES];
  track_centres_t track_step_centres[$];

  function automatic real track_read_expected(int rank, int lane);
    int latency_used;
    latency_used = track_refs_valid ? track_latency[rank] : chan.latency[rank];
    return gly_ref_pkg::aligned_centre(chan.true_rd_centre(rank, lane, cycle), chan.latency[rank],
                                       latency_used, FINE_W);
  endfunction

  // The write loop sees drift only, so its reference is the trained centre plus
  // the drift since the rank's oscillator baseline.
  function automatic real track_write_expected(int rank, int lane);
    if (!track_refs_valid) return chan.true_wr_centre(rank, lane, cycle);
    return real'(track_write_trained[rank][lane]) + chan.wr_drift(cycle) - track_write_base[rank];
  endfunction

  function automatic real track_read_error(int rank, int lane);
    return real'(port_rd(rank, lane)) - track_read_expected(rank, lane);
  endfunction

  function automatic real track_write_error(int rank, int lane);
    return real'(port_wr(rank, lane)) - track_write_expected(rank, lane);
  endfunction

  function automatic void track_clear();
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        track_read_worst[r][l] = 0.0;
        track_write_worst[r][l] = 0.0;
        track_read_when[r][l] = 0;
        track_write_when[r][l] = 0;
        track_read_code[r][l] = 0;
        track_write_code[r][l] = 0;
        track_read_centre[r][l] = 0.0;
        track_write_centre[r][l] = 0.0;
      end
      track_rank_reads[r] = 0;
    end
    track_grid_grants = 0;
    track_grant_late_worst = 0;
    track_grant_late_when = 0;
    track_samples = 0;
    track_windows = 0;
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
          track_read_code[r][l] = port_rd(r, l);
          track_read_centre[r][l] = track_read_expected(r, l);
        end
        error = track_write_error(r, l);
        track_profile_write[bin] = worse(track_profile_write[bin], error);
        if (real_abs(error) > real_abs(track_write_worst[r][l])) begin
          track_write_worst[r][l] = error;
          track_write_when[r][l] = cycle;
          track_write_code[r][l] = port_wr(r, l);
          track_write_centre[r][l] = track_write_expected(r, l);
        end
      end
    end
  endfunction

  // last sample of a check span
  function automatic void track_span_end();
    if (track_sampling) track_sample();
    track_sampling = 0;
  endfunction

  // A tracking window moves no read or write code by more than two steps, except
  // a code that the test itself writes through the code window.
  function automatic void track_limit_take();
    track_limit_open = 1;
    track_limit_due = 0;
    track_limit_opened = cycle;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        track_limit_rd[r][l] = port_rd(r, l);
        track_limit_wr[r][l] = port_wr(r, l);
      end
    end
  endfunction

  function automatic void track_limit_compare();
    int code;
    int opening;
    track_limit_open = 0;
    track_limit_due = 0;
    track_limit_windows++;
    for (int k = 0; k < 2; k++) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          if (track_limit_exempt[k][r][l]) continue;
          code = (k == 0) ? port_rd(r, l) : port_wr(r, l);
          opening = (k == 0) ? track_limit_rd[r][l] : track_limit_wr[r][l];
          if (abs_int(code - opening) <= 2) continue;
          track_limit_misses++;
          if (track_limit_misses <= 8)
            tb_error($sformatf("tracking window opened at clock %0d: rank %0d lane %0d %s code moved from %0d to %0d, more than two steps",
                               track_limit_opened, r, l, (k == 0) ? "read" : "write", opening,
                               code));
        end
      end
    end
  endfunction

  // Lateness of a grant after the last slot of the grid that was set when its
  // request rose. A grid set while a request waits is not measured.
  function automatic void track_grant_check();
    longint unsigned slot;
    longint late;
    if (track_grant_grid_asked == 0 || ctrl.grant_grid != track_grant_grid_asked ||
        ctrl.grant_origin != track_grant_origin_asked || cycle < ctrl.grant_origin)
      return;
    slot = ctrl.grant_origin + ((cycle - ctrl.grant_origin) / longint'(ctrl.grant_grid)) *
           longint'(ctrl.grant_grid);
    late = longint'(cycle - slot);
    track_grid_grants++;
    if (late > track_grant_late_worst) begin
      track_grant_late_worst = late;
      track_grant_late_when = cycle;
    end
    if (late <= longint'(TRACK_GRANT_LATE_MAX) || !track_late_check_on) return;
    track_grant_late_misses++;
    if (track_grant_late_misses <= 8)
      tb_error($sformatf("grant %0d clocks after its slot of clock %0d on the %0d-clock grid, limit %0d",
                         late, slot, ctrl.grant_grid, TRACK_GRANT_LATE_MAX));
  endfunction

  function automatic string track_grant_text();
    return $sformatf("%0d grants on the grid, the latest %0d clocks after its slot",
                     track_grid_grants, track_grant_late_worst);
  endfunction

  // controller reads per clock of each rank since the span began
  function automatic string track_rate_check(string what);
    string text;
    real rate;
    longint unsigned clocks;
    clocks = cycle - track_sample_start;
    text = "controller reads per clock";
    for (int r = 0; r < RANKS; r++) begin
      rate = (clocks == 0) ? 0.0 : real'(track_rank_reads[r]) / real'(clocks);
      text = {text, $sformatf(" %0.3f (rank %0d)", rate, r)};
      if (rate < TRACK_READ_RATE_MIN || rate > TRACK_READ_RATE_MAX)
        tb_error($sformatf("%s: rank %0d took %0.3f controller reads per clock over %0d clocks, expected %0.2f to %0.2f",
                           what, r, rate, clocks, TRACK_READ_RATE_MIN, TRACK_READ_RATE_MAX));
    end
    return text;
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

  // tracking shadow writes
  function automatic void track_shadow_write();
    int rank;
    int group;
    rank = int'(dut.shw_trk.rank);
    group = int'(dut.shw_trk.group);
    if (rank < RANKS && group < GROUPS && dut.shw_trk.kind == CODE_RD)
      track_target_written[rank][group] = cycle;
  endfunction

  // A count stands for the drift in the middle of the oscillator wait and is in
  // use once its measurement has been compared.
  function automatic void track_count_command();
    int rank;
    longint unsigned done;
    rank = int'(cmd_rank);
    if (rank >= RANKS) return;
    if (cmd_type == CMD_MRW && int'(cmd_mr_addr) == MR_OSC_RUN) track_count_start[rank] = cycle;
    if (cmd_type != CMD_MRR || int'(cmd_mr_addr) != MR_OSC_MSB) return;
    track_osc_check(rank);
    done = cycle + longint'((chan.latency[rank] + BEATS - 1) / BEATS + RETIRE_LAG + 1);
    if (cycle >= track_count_from[rank]) track_count_stand[rank] = track_count_next[rank];
    track_count_next[rank] = track_count_start[rank] + longint'(TRACK_OSC_WAIT / 2);
    track_count_from[rank] = done;

    // longest set while tracking, from rank 0's start to the last rank's end
    if (!track_age_on || dut.evt.busy) return;
    if (rank == 0) track_set_start = track_count_start[rank];
    if (rank == RANKS - 1 && track_set_start != 0 && longint'(done - track_set_start) > track_set_longest)
      track_set_longest = longint'(done - track_set_start);
  endfunction

  // read targets applied by the window so far
  function automatic void track_target_applied();
    longint age;
    bit changed;
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        changed = 0;
        for (int b = 0; b < GROUP_BITS; b++) begin
          if (port_rd(r, g * GROUP_BITS + b) != track_rd_prev[r][g*GROUP_BITS+b]) changed = 1;
          track_rd_prev[r][g*GROUP_BITS+b] = port_rd(r, g * GROUP_BITS + b);
        end
        if (!changed) continue;
        age = longint'(cycle - track_target_written[r][g]);
        if (age > track_target_age_worst) track_target_age_worst = age;
        if (age > track_target_age_limit) begin
          track_age_misses++;
          if (track_age_misses <= 8)
            tb_error($sformatf("tracking window at clock %0d: rank %0d group %0d applied a read target written %0d clocks before, limit %0d",
                               cycle, r, g, age, track_target_age_limit));
        end
      end
    end
  endfunction

  function automatic void track_mirror_write();
    logic [GROUP_BITS*TRACK_SHADOW_W-1:0] values;
    int kind;
    int rank;
    int lane;
    int code;
    if (dut.shw_trk.kind == CODE_RD) kind = 0;
    else if (dut.shw_trk.kind == CODE_WR) kind = 1;
    else return;
    rank = int'(dut.shw_trk.rank);
    values = dut.shw_trk.value;
    for (int b = 0; b < GROUP_BITS; b++) begin
      if (!dut.shw_trk.mask[b]) continue;
      lane = int'(dut.shw_trk.group) * GROUP_BITS + b;
      code = int'($signed(values[b*TRACK_SHADOW_W+:TRACK_SHADOW_W]));
      if (code < 0) code = 0;
      if (code > CODE_TOP) code = CODE_TOP;
      if (rank < RANKS && lane < LANES) track_shadow[kind][rank][lane] = code;
    end
    if (rank < RANKS && int'(dut.shw_trk.group) < GROUPS) track_fair_touched[rank][dut.shw_trk.group] = 1;
  endfunction

  function automatic void track_fair_forget(int rank, int group);
    track_fair_wait[rank][group] = 0;
    track_fair_class_size[rank][group] = 0;
    for (int slot = 0; slot < RANKS * GROUPS; slot++) track_fair_ahead[rank][group][slot] = 0;
  endfunction

  function automatic void track_mirror_reset();
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        track_shadow[0][r][l] = port_rd(r, l);
        track_shadow[1][r][l] = port_wr(r, l);
      end
      for (int g = 0; g < GROUPS; g++) track_fair_forget(r, g);
    end
  endfunction

  function automatic int max_int(int first, int second);
    return (first > second) ? first : second;
  endfunction

  // error class of a shadow-to-active distance
  function automatic int track_class(int distance);
    if (distance <= 2) return distance;
    if (distance <= 4) return 3;
    if (distance <= 8) return 4;
    if (distance <= 16) return 5;
    if (distance <= 32) return 6;
    return 7;
  endfunction

  // groups of the largest pending class and their codes as a tracking window opens
  function automatic void track_fair_open();
    int group_class[RANKS][GROUPS];
    int top;
    int distance;
    top = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        distance = 0;
        for (int b = 0; b < GROUP_BITS; b++) begin
          int lane;
          lane = g * GROUP_BITS + b;
          track_fair_codes[r][lane][0] = port_rd(r, lane);
          track_fair_codes[r][lane][1] = port_wr(r, lane);
          distance = max_int(distance, abs_int(track_shadow[0][r][lane] - port_rd(r, lane)));
          distance = max_int(distance, abs_int(track_shadow[1][r][lane] - port_wr(r, lane)));
        end
        group_class[r][g] = track_class(distance);
        top = max_int(top, group_class[r][g]);
      end
    end
    track_fair_top = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        track_fair_touched[r][g] = 0;
        track_fair_dirty[r][g] = (top > 0) && (group_class[r][g] == top);
        if (track_fair_dirty[r][g]) track_fair_top++;
      end
    end
    track_fair_dirty_pairs += track_fair_top;
    if (track_fair_fewest < 0 || track_fair_top < track_fair_fewest) track_fair_fewest = track_fair_top;
  endfunction

  // A group of the largest class that the window passed over waits one more
  // window. The pointer takes every slot between it and the waiting group once at
  // most, so with D groups met in the largest class or applied during the wait, the
  // group must be applied within ceil(D / WIN_LEN) windows. Groups that join the
  // class ahead of it during the wait therefore count. A group whose shadow was
  // written during the window may have changed class, so that window does not
  // count for it.
  function automatic void track_fair_close();
    bit applied[RANKS][GROUPS];
    int bound;
    track_fair_windows++;
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        applied[r][g] = 0;
        for (int b = 0; b < GROUP_BITS; b++) begin
          int lane;
          lane = g * GROUP_BITS + b;
          if (track_fair_codes[r][lane][0] != port_rd(r, lane) ||
              track_fair_codes[r][lane][1] != port_wr(r, lane))
            applied[r][g] = 1;
        end
      end
    end
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (applied[r][g] || !track_fair_dirty[r][g]) begin
          track_fair_forget(r, g);
          continue;
        end
        if (track_fair_touched[r][g]) continue;
        track_fair_wait[r][g]++;
        track_fair_class_size[r][g] = 0;
        for (int other = 0; other < RANKS * GROUPS; other++) begin
          if (track_fair_dirty[other/GROUPS][other%GROUPS] || applied[other/GROUPS][other%GROUPS])
            track_fair_ahead[r][g][other] = 1;
          if (track_fair_ahead[r][g][other]) track_fair_class_size[r][g]++;
        end
        bound = gly_ref_pkg::fair_windows(track_fair_class_size[r][g], track_fair_win_len);
        if (track_fair_wait[r][g] > track_fair_worst) track_fair_worst = track_fair_wait[r][g];
        if (track_fair_wait[r][g] >= bound) begin
          track_fair_misses++;
          if (track_fair_misses <= 8)
            tb_error($sformatf("tracking window at clock %0d: rank %0d group %0d of the largest class passed over in %0d windows, %0d groups met in the class or applied while it waited, WIN_LEN %0d",
                               cycle, r, g, track_fair_wait[r][g], track_fair_class_size[r][g],
                               track_fair_win_len));
        end
      end
    end
  endfunction

  // Ages when a tracking window opens. The count limit needs the length of a set,
  // so the oldest count is judged when tracking stops.
  function automatic void track_age_check();
    longint age;
    longint unsigned stand;
    track_age_windows++;
    track_run_windows++;
    track_target_age_limit = gly_ref_pkg::read_target_age_limit(TRACK_INTERVAL, RANKS, LANES);
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) track_rd_prev[r][l] = port_rd(r, l);
      stand = (cycle >= track_count_from[r]) ? track_count_next[r] : track_count_stand[r];
      age = longint'(cycle - stand);
      if (age > track_count_age_worst) begin
        track_count_age_worst = age;
        track_count_age_when = cycle;
      end
    end
  endfunction

  // Longest wait from a request to its grant under the controller's settings,
  // with an interval of slack for the drain.
  function automatic longint track_grant_wait();
    longint spacing;
    spacing = longint'(ctrl.grant_delay_max);
    if (longint'(ctrl.grant_period) > spacing) spacing = longint'(ctrl.grant_period);
    if (longint'(ctrl.grant_grid) > spacing) spacing = longint'(ctrl.grant_grid);
    return spacing + longint'(ctrl.grant_late) + longint'(TRACK_INTERVAL);
  endfunction

  // A run is owed a window when its first tracking request had been up for the
  // controller's longest grant wait before TRK_EN was cleared, or when the
  // channel drifted past the tracking target during the run. A stop straight
  // after hand-off owes none, and neither does a run under withheld grants.
  function automatic void track_age_verdict(string what, longint unsigned stopped);
    bit owed;
    real read_moved;
    real write_moved;
    if (!track_age_on) return;
    track_count_age_limit = longint'(TRACK_OSC_PERIOD) + track_set_longest;
    read_moved = real_abs(chan.rd_drift(stopped) - chan.rd_drift(track_run_start));
    write_moved = real_abs(chan.wr_drift(stopped) - chan.wr_drift(track_run_start));
    owed = track_run_request != 0 && longint'(stopped - track_run_request) > track_grant_wait();
    if (read_moved > real'(TRACK_TOLERANCE) || write_moved > real'(TRACK_TOLERANCE)) owed = 1;
    if (ctrl.withhold_grant) owed = 0;
    if (owed && track_run_windows == 0)
      tb_error($sformatf("%s: no tracking window to check ages at in the run from clock %0d, its first tracking request rose at %0d and TRK_EN was cleared at %0d",
                         what, track_run_start, track_run_request, stopped));
    if (track_count_age_worst > track_count_age_limit)
      tb_error($sformatf("%s: the window at clock %0d used an oscillator count %0d clocks old, limit %0d (PERIOD and the longest set)",
                         what, track_count_age_when, track_count_age_worst, track_count_age_limit));
  endfunction

  // ages, step moves and grant misses of one channel
  function automatic void track_channel_clear();
    for (int r = 0; r < RANKS; r++) begin
      track_count_start[r] = 0;
      track_count_stand[r] = 0;
      track_count_next[r] = 0;
      track_count_from[r] = 0;
    end
    track_set_start = 0;
    track_set_longest = 0;
    track_target_age_worst = 0;
    track_count_age_worst = 0;
    track_count_age_when = 0;
    track_age_windows = 0;
    track_age_misses = 0;
    track_limit_open = 0;
    track_limit_due = 0;
    track_limit_windows = 0;
    track_limit_misses = 0;
    track_grant_late_misses = 0;
    track_refs_valid = 0;
  endfunction

  function automatic string track_age_text();
    return $sformatf("%0d windows with oldest count %0d clocks (limit %0d, longest set %0d) and oldest applied read target %0d clocks (limit %0d), %0d over, %0d tracking windows held to two steps a code, %0d codes over",
                     track_age_windows, track_count_age_worst, track_count_age_limit,
                     track_set_longest, track_target_age_worst, track_target_age_limit,
                     track_age_misses, track_limit_windows, track_limit_misses);
  endfunction

  // Targets lead the centre by TRK_PRED.LEAD clocks of drift, so the first window
  // is judged against the channel's centre that far ahead.
  function automatic void track_first_window();
    real read_lead;
    real write_lead;
    track_first_armed = 0;
    track_first_done = 1;
    track_first_cycle = cycle;
    read_lead = chan.rd_drift(cycle + TRACK_LEAD) - chan.rd_drift(cycle);
    write_lead = chan.wr_drift(cycle + TRACK_LEAD) - chan.wr_drift(cycle);
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        track_first_read[r][l] = track_read_error(r, l) - read_lead;
        track_first_write[r][l] = track_write_error(r, l) - write_lead;
      end
    end
  endfunction

  // tracking monitor
  task automatic track_watch();
    bit window_q;
    bit tracking_q;
    bit busy_q;
    bit tracking_run_q;
    bit request_q;
    window_q = 0;
    tracking_q = 0;
    busy_q = 0;
    tracking_run_q = 0;
    request_q = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        window_q = 0;
        busy_q = 0;
        tracking_run_q = 0;
        request_q = 0;
        track_limit_open = 0;
        track_limit_due = 0;
        continue;
      end
      if (dut.evt.busy && !busy_q) begin
        track_step_drift.delete();
        track_step_centres.delete();
      end
      if (dut.evt.step_end) begin
        track_centres_t centres;
        track_step_drift.push_back(chan.wr_drift(cycle));
        for (int r = 0; r < RANKS; r++)
          for (int l = 0; l < LANES; l++) centres[r][l] = chan.true_wr_centre(r, l, cycle);
        track_step_centres.push_back(centres);
      end
      busy_q = dut.evt.busy;

      // tracking run and its first request
      if (dut.evt.tracking && !dut.evt.busy && !tracking_run_q) begin
        track_run_start = cycle;
        track_run_request = 0;
        track_run_windows = 0;
      end
      tracking_run_q = dut.evt.tracking && !dut.evt.busy;
      if (tracking_run_q && phyupd_req && !request_q && phyupd_type == 2'd1 && track_run_request == 0)
        track_run_request = cycle;
      if (phyupd_req && !request_q) begin
        track_grant_grid_asked = ctrl.grant_grid;
        track_grant_origin_asked = ctrl.grant_origin;
      end
      request_q = phyupd_req;
      if (window_q && tracking_q && track_age_on) track_target_applied();
      if (dut.shw_trk.valid && dut.shw_trk.ready) begin
        track_shadow_write();
        track_mirror_write();
      end
      if (window_q && !(phyupd_req && phyupd_ack) && !tracking_q) track_training_end = cycle;
      if (window_q && !(phyupd_req && phyupd_ack) && tracking_q) begin
        if (track_first_armed) track_first_window();
        if (track_fair_on) track_fair_close();
        if (track_limit_open) track_limit_due = cycle + 2;
      end

      // A code changes up to a clock after the last clock of its window.
      if (track_limit_open && track_limit_due != 0 && cycle >= track_limit_due)
        track_limit_compare();
      if (phyupd_req && phyupd_ack && !window_q) begin
        if (track_limit_open) track_limit_compare();
        if (track_sampling) track_sample();
        track_grant_check();
        if (phyupd_type == 2'd1) track_limit_take();
        tracking_q = (phyupd_type == 2'd1);
        if (phyupd_type == 2'd0) track_training_windows++;
        else track_tracking_windows++;
        if (tracking_q && track_fair_on) track_fair_open();
      end
      if (phyupd_req && phyupd_ack && !window_q && phyupd_type == 2'd1 && track_age_on)
        track_age_check();
      if (cmd_valid && cmd_ready) track_count_command();
      if (track_sampling && phyupd_req && phyupd_ack && !window_q && phyupd_type == 2'd1) begin
        track_windows++;
        if (track_window_first == 0) track_window_first = cycle - track_sample_start;
        if (track_window_last != 0 && cycle - track_window_last > track_window_gap)
          track_window_gap = cycle - track_window_last;
        track_window_last = cycle;
      end
      window_q = phyupd_req && phyupd_ack;
      if (track_sampling && mem_cmd.valid && !mem_cmd.injected && mem_cmd.kind == CMD_RD) begin
        track_own_reads++;
        if (int'(mem_cmd.rank) < RANKS) track_rank_reads[mem_cmd.rank]++;
      end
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
          tb_error($sformatf("%s rank %0d lane %0d: read error %0.2f at clock %0d with code %0d and centre %0.2f, limit %0d",
                             what, r, l, track_read_worst[r][l], track_read_when[r][l],
                             track_read_code[r][l], track_read_centre[r][l], tolerance));
        end
        if (real_abs(track_write_worst[r][l]) > real'(tolerance)) begin
          over++;
          tb_error($sformatf("%s rank %0d lane %0d: write error %0.2f at clock %0d with code %0d and centre %0.2f, limit %0d",
                             what, r, l, track_write_worst[r][l], track_write_when[r][l],
                             track_write_code[r][l], track_write_centre[r][l], tolerance));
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
  // trained centre past the range end. With a latency step the read skews are also
  // folded up from the bottom of the range, because lanes low in the range make the
  // alignment rule pick a beat early and every centre then lands a UI higher.
  function automatic void track_channel(int headroom, int jitter, bit latency_step = 0,
                                       int direction = 1, real eye_min = 0.35);
    int limit;
    int bottom;
    int unsigned channel_seed;
    if ($value$plusargs("CHANNEL=%d", channel_seed)) begin
      chan = new(channel_seed, RANKS, GROUPS, GROUP_BITS, FINE_W);
      u_ctrl.chan = chan;
      u_dram.chan = chan;
      u_slice.chan = chan;
    end
    chan.randomize_target(1.5, 3.0, eye_min, 0.6, jitter);
    chan.fb_noise = chan.jitter;
    limit = CODE_TOP - chan.centre - headroom;
    bottom = -(3 * UNIT / 4);

    // A falling ramp takes the mirror image of these skews, so that its
    // headroom lies below the centre. The skews are drawn symmetric.
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        chan.rd_skew[r][l] *= direction;
        chan.wr_skew[r][l] *= direction;
        if (chan.rd_skew[r][l] > limit) chan.rd_skew[r][l] = -chan.rd_skew[r][l];
        if (chan.wr_skew[r][l] > limit) chan.wr_skew[r][l] = -chan.wr_skew[r][l];
        if (latency_step && chan.rd_skew[r][l] < bottom)
          chan.rd_skew[r][l] = bottom + (bottom - chan.rd_skew[r][l]) % (limit - bottom + 1);
        chan.rd_skew[r][l] *= direction;
        chan.wr_skew[r][l] *= direction;
      end
    end
  endfunction

  // The alignment rule must pick the channel's own latency, or the headroom is lost.
  task automatic track_expect_latency(string what);
    gly_ref_pkg::arrival_t sure[];
    gly_ref_pkg::arrival_t maybe[];
    bit ok;
    int predicted_sure;
    int predicted_maybe;
    for (int r = 0; r < RANKS; r++) begin
      sure = new[LANES];
      maybe = new[LANES];
      for (int l = 0; l < LANES; l++) begin
        real width;
        width = chan.rd_width(r, l, port_vref(r, l / GROUP_BITS));
        sure[l] = gly_ref_pkg::arrival_predict(chan.true_rd_centre(r, l, cycle), width, chan.jitter,
                                               chan.latency[r], ver_cfg.lat_lo, ver_cfg.lat_hi,
                                               FINE_W, 1);
        maybe[l] = gly_ref_pkg::arrival_predict(chan.true_rd_centre(r, l, cycle), width,
                                                chan.jitter, chan.latency[r], ver_cfg.lat_lo,
                                                ver_cfg.lat_hi, FINE_W, 0);
      end
      predicted_sure = gly_ref_pkg::latency_choice(sure, ver_cfg.lat_lo, ver_cfg.lat_hi, FINE_W, ok);
      predicted_maybe = gly_ref_pkg::latency_choice(maybe, ver_cfg.lat_lo, ver_cfg.lat_hi, FINE_W,
                                                    ok);
      if (predicted_sure != chan.latency[r] || predicted_maybe != chan.latency[r])
        tb_error($sformatf("%s: rank %0d channel latency %0d, the alignment rule gives %0d or %0d",
                           what, r, chan.latency[r], predicted_sure, predicted_maybe));
    end
  endtask

  task automatic track_params(int kp_shift = 6, int ki_shift = TRACK_KI_SHIFT,
                              int interval = TRACK_INTERVAL, int rounds = 16,
                              int osc_bound = TRACK_OSC_BOUND);
    bit [31:0] loop;
    ver_write(REG_TRK_CFG, {16'(interval), 8'h0, 4'(ki_shift), 4'(kp_shift)});
    ver_write(REG_TRK_PRED, {16'(osc_bound), 16'(TRACK_LEAD)});
    ver_write(REG_TRK_OSC, {16'(TRACK_OSC_WAIT), 16'(TRACK_OSC_PERIOD)});
    ver_write(REG_TRK_GAIN, 32'(16'(TRACK_GAIN)));
    ver_write(REG_SETTLE_CFG, 32'(8'(rounds)));

    // Detector slope of 16 per step of the channel's peak data jitter, the
    // other loop fields at their reset values. The reset slope is that of
    // three steps and is left unwritten, because the tracking figures move
    // with the timing of the setup writes.
    if (chan.jitter != 3) begin
      ver_read(REG_TRK_LOOP, loop);
      loop[23:16] = 8'(16 * ((chan.jitter > 0) ? chan.jitter : 1));
      ver_write(REG_TRK_LOOP, loop);
    end
  endtask

  // leveling and gate preset
  task automatic track_setup(int rounds = 16, int osc_bound = TRACK_OSC_BOUND);
    ver_setup(.n(4));
    level_params();
    track_params(.rounds(rounds), .osc_bound(osc_bound));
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

  // latencies and trained write centres at hand-off
  task automatic track_handoff_refs(string what, int entries);
    bit [31:0] word;
    int left;
    int right;
    int centre;
    int status;
    int index;
    real trained;
    for (int r = 0; r < RANKS; r++) begin
      ver_read(REG_LATENCY + 16'(4 * r), word);
      track_latency[r] = int'(word[9:0]);
      index = r * entries + entries - 1;
      if (index < track_step_drift.size()) begin
        track_write_base[r] = track_step_drift[index];
      end else begin
        track_write_base[r] = chan.wr_drift(cycle);
        tb_error($sformatf("%s: %0d step ends seen, rank %0d write eye missing", what,
                           track_step_drift.size(), r));
      end

      // The reference is the trained centre, so it must meet the write centring
      // target against the channel as it was at the end of the rank's write eye.
      // A test may shift the channel after that, so the centre is not taken now.
      for (int l = 0; l < LANES; l++) begin
        ver_result(r, 1, l, left, right, centre, status);
        track_write_trained[r][l] = centre;
        if (status != gly_ref_pkg::RES_CENTRED) begin
          tb_error($sformatf("%s: rank %0d lane %0d write result status %0d", what, r, l, status));
          continue;
        end
        if (chan.dead[r][l] || index >= track_step_centres.size()) continue;
        trained = track_step_centres[index][r][l];
        if (real_abs(real'(centre) - trained) > real'(WRITE_TOLERANCE))
          tb_error($sformatf("%s: rank %0d lane %0d write RESULT.CENTRE %0d, channel centre %0.2f at its write eye, limit %0d",
                             what, r, l, centre, trained, WRITE_TOLERANCE));
      end
    end
    track_refs_valid = 1;
    track_age_on = 1;
  endtask

  task automatic track_train(string what, output longint clocks);
    gly_step_list_t steps;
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
    track_handoff_refs(what, 3);
  endtask

  // every step on every rank, then settle and hand-off
  task automatic track_train_full(string what, output longint clocks);
    target_program(4, 3);
    track_params();
    ver_load_cfg();
    track_expect_latency(what);
    ver_snapshot_codes();
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    track_ctrl(ALL_RANKS, 1, 1, 1);
    run_start_cycle = cycle;
    ver_wait_idle(RUN_LIMIT, clocks);
    for (int e = 0; e < 6; e++) level_expect_all(e, SST_OK, what);
    track_expect_handoff(what);
    track_handoff_refs(what, 6);
    for (int r = 0; r < RANKS; r++) begin
      if (track_latency[r] != chan.latency[r])
        tb_error($sformatf("%s: rank %0d LATENCY %0d, channel %0d", what, r, track_latency[r],
                           chan.latency[r]));
    end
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
    track_stop_cleared = start;
    do begin
      ver_read(REG_STATUS, word);
      if (cycle - start > longint'(TRACK_STOP_BOUND)) begin
        tb_error($sformatf("%s: STATUS.TRACKING still set %0d clocks after TRK_EN was cleared",
                           what, TRACK_STOP_BOUND));
        break;
      end
    end while (word[1]);
    clocks = longint'(cycle - start);
    track_age_verdict(what, start);
  endtask

  task automatic t_track_target(string name, int jitter, bit integer_jitter = 0);
    longint clocks;
    longint stop_clocks;
    real read_worst;
    real write_worst;
    string rates;
    real handoff_read;
    real handoff_write;
    real channel_write;
    int over;
    int shorts;
    int direction;
    int delay;
    int phase;
    bit grid;

    // ramp direction, and a grant grid laid against the ramp start
    direction = 1;
    delay = 0;
    void'($value$plusargs("RAMP_DIR=%d", direction));
    void'($value$plusargs("RAMP_DELAY=%d", delay));
    grid = $value$plusargs("RAMP_PHASE=%d", phase);
    if (direction < 0) direction = -1;
    else direction = 1;

    track_channel(TRACK_CLOCKS / 4000 + 4, jitter, 1, direction);
    chan.integer_jitter = integer_jitter;
    max_cycles = 4_000_000;
    ver_backpressure();
    track_start_watch();
    track_train_full(name, clocks);
    void'(track_check_now(name, CODE_TOP, CODE_TOP, handoff_read, handoff_write));

    // the window rule is reported here, and fails only the ramp tests
    lag_fail_on = 0;
    lag_start_watch();
    if (grid) begin
      phase = (phase % RAMP_GRID + RAMP_GRID) % RAMP_GRID;
      ramp_grid(cycle + longint'((delay - phase + RAMP_GRID * (1 + delay / RAMP_GRID)) % RAMP_GRID));
      $display("%s: ramp direction %0d, %0d clocks after hand-off and %0d clocks after a slot of the %0d-clock grid",
               name, direction, delay, phase, RAMP_GRID);
    end else begin
      track_controller(TRACK_GRANT_PERIOD);
    end
    wait_clocks(delay);
    track_ramp(direction * TRACK_RATE, direction * TRACK_RATE);
    lag_dir = direction;
    lag_arm();
    track_clear();
    track_sampling = 1;
    wait_clocks(TRACK_CLOCKS);
    track_span_end();
    lag_on = 0;

    track_report(name, TRACK_TOLERANCE, read_worst, write_worst, over);
    lag_report(name, shorts);
    channel_write = 0.0;
    for (int r = 0; r < RANKS; r++)
      for (int l = 0; l < LANES; l++)
        channel_write = worse(channel_write, real'(port_wr(r, l)) - chan.true_wr_centre(r, l, cycle));
    if (track_windows < TRACK_CLOCKS / TRACK_GRANT_PERIOD / 2)
      tb_error($sformatf("%s: only %0d tracking windows", name, track_windows));
    if (track_window_gap > longint'(TRACK_GRANT_PERIOD))
      tb_error($sformatf("%s: tracking windows %0d clocks apart, the ramp outruns two steps per window",
                         name, track_window_gap));
    rates = track_rate_check(name);
    track_profile(name);
    track_stop(name, stop_clocks);
    ver_note = $sformatf("jitter %0d, %0d clocks of ramp, worst read error %0.2f, worst write error %0.2f against the trained centre and drift (limit %0d), %0d lanes over, write %0.2f against the channel at the end, at hand-off %0.2f and %0.2f, %0d windows at most %0d clocks apart, the first %0d clocks after hand-off, %s, %s, %s, %s, training %0d clocks, stop %0d clocks",
                         jitter, TRACK_CLOCKS, read_worst, write_worst, TRACK_TOLERANCE, over,
                         channel_write, handoff_read, handoff_write, track_windows,
                         track_window_gap, track_window_first, track_age_text(), lag_text(),
                         rates, track_grant_text(), clocks, stop_clocks);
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
    track_span_end();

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

  // Codes against the channel now. A read code counts as on target anywhere
  // between the centre plus lead_low and plus lead_high, the span of drift that a
  // settle target aims ahead.
  function automatic int track_check_now(string what, int read_tolerance, int write_tolerance,
                                         output real read_worst, output real write_worst,
                                         input real lead_low = 0.0, input real lead_high = 0.0);
    int misses;
    real error;
    misses = 0;
    read_worst = 0.0;
    write_worst = 0.0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        error = track_read_error(r, l);
        if (error > lead_high) error -= lead_high;
        else if (error < lead_low) error -= lead_low;
        else error = 0.0;
        read_worst = worse(read_worst, error);
        if (real_abs(error) > real'(read_tolerance)) begin
          misses++;
          tb_error($sformatf("%s rank %0d lane %0d: read code %0d, channel %0.2f, lead %0.2f to %0.2f",
                             what, r, l, port_rd(r, l), chan.true_rd_centre(r, l, cycle), lead_low,
                             lead_high));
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

  // Worst first-window errors against the centre one grant interval ahead. A
  // window moves a code two steps at most while the ramp moves the centre two steps
  // per interval, so a code further than the tracking target from that centre is
  // off target by the next window.
  function automatic int track_first_check(string what, output real read_worst,
                                           output real write_worst);
    int misses;
    misses = 0;
    read_worst = 0.0;
    write_worst = 0.0;
    if (!track_first_done) begin
      tb_error($sformatf("%s: no tracking window ended", what));
      return 1;
    end
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        read_worst = worse(read_worst, track_first_read[r][l]);
        write_worst = worse(write_worst, track_first_write[r][l]);
        if (real_abs(track_first_read[r][l]) > real'(TRACK_TOLERANCE) ||
            real_abs(track_first_write[r][l]) > real'(TRACK_TOLERANCE)) begin
          misses++;
          tb_error($sformatf("%s rank %0d lane %0d: read error %0.2f, write error %0.2f after the first tracking window at clock %0d",
                             what, r, l, track_first_read[r][l], track_first_write[r][l],
                             track_first_cycle));
        end
      end
    end
    return misses;
  endfunction

  // Drift runs from rank 0's write eye to the end of the last rank's read eye, so
  // only settle can remove what builds up while the later ranks train. With through
  // set the ramp resumes after the last write eye and runs on into tracking.
  task automatic t_track_settle(string name, real read_rate, bit through);
    gly_step_list_t steps;
    longint clocks;
    longint stop_clocks;
    real drifted;
    real settled_read;
    real settled_write;
    real first_read;
    real first_write;
    real tracked_read;
    real tracked_write;
    real lead_low;
    real lead_high;
    longint aim;
    longint oldest;
    int misses;
    int first_misses;
    int over;
    int blind;

    track_channel(through ? 60 : 40, 3);
    ver_backpressure();
    track_setup(.rounds(32));
    track_start_watch();
    steps = '{STEP_TABLE, STEP_READ_EYE, STEP_WRITE_EYE};
    ver_program(steps);
    ver_load_cfg();
    ver_snapshot_codes();
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    track_first_armed = through;
    track_ctrl(ALL_RANKS, 1, 1, 1);
    run_start_cycle = cycle;

    while (ver_step_end_cycles.size() < 3) @(posedge clk);
    track_ramp(read_rate, TRACK_RATE);
    while (ver_step_end_cycles.size() < 3 * RANKS - 1) @(posedge clk);
    chan.drift_stop = cycle;

    // The ramp pauses for the last write eye, whose reads would leave their eyes,
    // and goes on through settle.
    if (through) begin
      while (ver_step_end_cycles.size() < 3 * RANKS) @(posedge clk);
      chan.drift_start = cycle - chan.drift_clocks(cycle);
      chan.drift_stop = '1;
    end
    ver_wait_idle(RUN_LIMIT, clocks);
    drifted = chan.wr_drift(cycle);
    if (through) track_controller(TRACK_GRANT_PERIOD);
    for (int e = 0; e < 3; e++) level_expect_all(e, SST_OK, name);
    track_expect_handoff(name);
    track_handoff_refs(name, 3);

    // Settle read targets aim LEAD + INTERVAL / 2 clocks past their pass, and the
    // last training window applies targets up to the tracking age limit old.
    aim = gly_ref_pkg::read_target_lead(TRACK_LEAD, TRACK_INTERVAL);
    oldest = gly_ref_pkg::read_target_age_limit(TRACK_INTERVAL, RANKS, LANES);
    lead_low = chan.rd_drift(track_training_end + aim - oldest) - chan.rd_drift(cycle);
    lead_high = chan.rd_drift(track_training_end + aim) - chan.rd_drift(cycle);
    if (lead_low > lead_high) begin
      real swap;
      swap = lead_low;
      lead_low = lead_high;
      lead_high = swap;
    end
    misses = track_check_now($sformatf("%s at hand-off", name), READ_TOLERANCE, WRITE_TOLERANCE,
                             settled_read, settled_write, lead_low, lead_high);
    blind = track_blind_reads;

    track_controller(through ? TRACK_GRANT_PERIOD : 0);
    track_clear();
    track_sampling = 1;
    wait_clocks(40_000);
    track_span_end();
    first_misses = through ? track_first_check(name, first_read, first_write) : 0;
    track_report(name, TRACK_TOLERANCE, tracked_read, tracked_write, over);
    track_stop(name, stop_clocks);
    ver_note = $sformatf("%0.1f steps of write drift and %0.1f of read drift before hand-off, at hand-off worst read %0.2f beyond a lead of %0.2f to %0.2f, write %0.2f (%0d misses), %s then worst read %0.2f write %0.2f, %0d oscillator counts read through a lane outside its eye",
                         drifted, chan.rd_drift(cycle), settled_read, lead_low, lead_high,
                         settled_write, misses,
                         through ? $sformatf("after the first tracking window read %0.2f write %0.2f (%0d lanes off),",
                                             first_read, first_write, first_misses) : "",
                         tracked_read, tracked_write, blind);
  endtask

  // Setting TRK_EN again restarts tracking through settle, under training rules,
  // which STATUS and TRK_STATUS show while the restart is polled.
  task automatic track_restart(string what, output bit settle_seen, output longint clocks);
    bit [31:0] word;
    bit [31:0] state;
    bit busy_seen;
    longint unsigned start;
    int tracking_windows;
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    track_first_done = 0;
    track_first_armed = 1;
    tracking_windows = track_tracking_windows;
    start = cycle;
    track_ctrl(ALL_RANKS, 1, 1, 0);
    settle_seen = 0;
    busy_seen = 0;
    do begin
      ver_read(REG_TRK_STATUS, state);
      if (state[1:0] == 2'd2) settle_seen = 1;
      ver_read(REG_STATUS, word);
      if (word[0]) busy_seen = 1;
      if (cycle - start > longint'(RUN_LIMIT)) begin
        tb_error($sformatf("%s: STATUS 0x%08h %0d clocks after the restart", what, word, RUN_LIMIT));
        break;
      end
    end while (word[0] || !word[1] || state[1:0] != 2'd3);
    clocks = longint'(cycle - start);
    if (!settle_seen || !busy_seen)
      tb_error($sformatf("%s: the restart did not pass through settle (TRK_STATUS state 2 %0s, STATUS.BUSY %0s)",
                         what, settle_seen ? "seen" : "not seen", busy_seen ? "seen" : "not seen"));
    // A restart over which nothing drifted can hand over without moving a code,
    // so it owes no window, but every window it opens is a training window.
    if (track_tracking_windows != tracking_windows)
      tb_error($sformatf("%s: %0d tracking windows during the restart's settle", what,
                         track_tracking_windows - tracking_windows));
    ver_expect_irq(0, 1, $sformatf("%s PROG_DONE", what));
    ver_expect_irq(1, 0, $sformatf("%s settle ITEM_FAIL", what));
  endtask

  task automatic t_track_stop();
    longint clocks;
    longint stop_clocks;
    longint restart_clocks;
    real read_worst;
    real write_worst;
    real first_read;
    real first_write;
    real resumed_read;
    real resumed_write;
    int over;
    int first_misses;
    int frozen_rd[RANKS][LANES];
    int frozen_wr[RANKS][LANES];
    int moved;
    int windows;
    bit settle_seen;

    track_channel(40, 1);
    ver_backpressure();
    track_setup();
    track_start_watch();
    track_train("track_stop", clocks);
    track_controller(TRACK_GRANT_PERIOD);
    track_ramp(TRACK_RATE, TRACK_RATE);
    track_clear();
    track_sampling = 1;
    wait_clocks(40_000);
    track_span_end();
    track_report("track_stop before", TRACK_TOLERANCE, read_worst, write_worst, over);

    // codes frozen while stopped under the ramp
    track_stop("track_stop", stop_clocks);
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
    wait_clocks(TRACK_STOP_BOUND);
    moved = 0;
    for (int r = 0; r < RANKS; r++)
      for (int l = 0; l < LANES; l++)
        if (port_rd(r, l) != frozen_rd[r][l] || port_wr(r, l) != frozen_wr[r][l]) moved++;
    if (moved > 0) tb_error($sformatf("track_stop: %0d lanes moved after tracking stopped", moved));
    if (ctrl.grants != windows)
      tb_error($sformatf("track_stop: %0d windows after tracking stopped", ctrl.grants - windows));

    // restart through settle, then the target
    track_restart("track_stop", settle_seen, restart_clocks);
    track_controller(TRACK_GRANT_PERIOD);
    track_clear();
    track_sampling = 1;
    wait_clocks(60_000);
    track_span_end();
    first_misses = track_first_check("track_stop restart", first_read, first_write);
    track_report("track_stop after", TRACK_TOLERANCE, resumed_read, resumed_write, over);
    track_stop("track_stop again", stop_clocks);
    ver_note = $sformatf("worst before the stop read %0.2f write %0.2f, %0d lanes moved in %0d stopped clocks, restart with settle %0s in %0d clocks, after the first window read %0.2f write %0.2f (%0d lanes off), then read %0.2f write %0.2f, %s",
                         read_worst, write_worst, moved, TRACK_STOP_BOUND,
                         settle_seen ? "seen" : "not seen", restart_clocks, first_read,
                         first_write, first_misses, resumed_read, resumed_write, track_age_text());
  endtask

  // One implausible oscillator count on one group. The count must be dropped
  // and reported, and no write code may move by it.
  task automatic t_track_osc_bound();
    longint clocks;
    longint stop_clocks;
    longint unsigned waited;
    bit [31:0] word;
    real read_worst;
    real write_worst;
    int group;
    int bad_count;
    int frozen_wr[RANKS][LANES];
    int moved;
    int over;

    track_channel(40, 1);
    ver_backpressure();
    track_setup();
    track_start_watch();
    track_train("track_osc_bound", clocks);
    track_controller(TRACK_OSC_PERIOD);
    track_age_on = 1;
    wait_clocks(4 * TRACK_OSC_PERIOD);
    ver_read(REG_TRK_STATUS, word);
    if (word[3]) tb_error($sformatf("track_osc_bound: TRK_STATUS 0x%08h, OSC_REJECT before the bad count", word));
    ver_write(REG_IRQ_STATUS, 32'h1FF);

    // bad count, no drift, so every good count leaves the write codes alone
    group = GROUPS / 2 + 1;
    bad_count = chan.osc_count(0, group, cycle) + 4 * TRACK_OSC_BOUND;
    for (int r = 0; r < RANKS; r++)
      for (int l = 0; l < LANES; l++) frozen_wr[r][l] = port_wr(r, l);
    chan.osc_fault_group = group;
    chan.osc_fault_count = bad_count;
    chan.osc_fault_rank = 0;
    waited = 0;
    while (chan.osc_fault_rank >= 0 && waited < longint'(4 * TRACK_OSC_PERIOD)) begin
      @(posedge clk);
      waited++;
    end
    if (chan.osc_fault_rank >= 0) tb_error("track_osc_bound: the bad count was never latched");
    wait_clocks(4 * TRACK_OSC_PERIOD);
    moved = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (port_wr(r, l) != frozen_wr[r][l]) begin
          moved++;
          tb_error($sformatf("track_osc_bound: rank %0d lane %0d write code %0d moved to %0d after the bad count",
                             r, l, frozen_wr[r][l], port_wr(r, l)));
        end
      end
    end
    ver_read(REG_TRK_STATUS, word);
    if (!word[3]) tb_error($sformatf("track_osc_bound: TRK_STATUS 0x%08h, OSC_REJECT clear", word));
    ver_expect_irq(1, 1, "track_osc_bound ITEM_FAIL");

    // good counts are still followed
    track_ramp(0.0, TRACK_RATE);
    track_clear();
    track_sampling = 1;
    wait_clocks(24_000);
    track_span_end();
    track_report("track_osc_bound", TRACK_TOLERANCE, read_worst, write_worst, over);
    track_stop("track_osc_bound", stop_clocks);
    ver_note = $sformatf("count %0d on rank 0 group %0d latched at clock %0d, %0d write codes moved, report 0x%08h, then under a write ramp worst read %0.2f write %0.2f, %s",
                         bad_count, group, chan.osc_fault_cycle, moved, word, read_worst,
                         write_worst, track_age_text());
  endtask

  // A steep read ramp keeps most groups pending in one class while a short window
  // takes only some of them.
  // A firmware request that is open when tracking starts also takes the
  // tracking targets, which keep their step limit in its window.
  localparam int APPLY_LIMIT_HOLD = 60_000;

  function automatic int track_far_targets();
    int far;
    far = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (track_shadow[0][r][l] - port_rd(r, l) > 2 || port_rd(r, l) - track_shadow[0][r][l] > 2)
          far++;
      end
    end
    return far;
  endfunction

  task automatic t_track_apply_limit();
    longint clocks;
    longint stop_clocks;
    gly_step_list_t steps;
    bit [31:0] word;
    int before_rd[RANKS][LANES];
    int before_wr[RANKS][LANES];
    int far_targets;
    int far_channel;
    int toward;
    int moved;
    int full_steps;
    int step;
    int window_type;
    longint unsigned held;

    track_channel(80, 1);
    ver_backpressure();
    track_setup();
    track_start_watch();
    track_train("track_apply_limit", clocks);
    track_age_on = 0;
    track_stop("track_apply_limit", stop_clocks);
    track_controller(0);

    // firmware request open, grant withheld
    ctrl.withhold_grant = 1;
    ver_code_write(0, CODE_WDQS, 0, int'({wdqs_coarse[0][0], wdqs_fine[0][0]}) + 1);
    ver_read(REG_CTRL, word);
    ver_write(REG_CTRL, (word & ~32'hF) | 32'h4);
    for (int i = 0; i < 200 && !phyupd_req; i++) @(posedge clk);
    if (!phyupd_req || phyupd_type != 2'd2)
      tb_error($sformatf("track_apply_limit: no firmware request after APPLY (req %0d type %0d)",
                         phyupd_req, phyupd_type));

    // tracking from an empty program without settle
    steps = '{};
    ver_program(steps);
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    track_ctrl(ALL_RANKS, 0, 1, 1);
    held = cycle;
    do begin
      wait_clocks(16);
      ver_read(REG_STATUS, word);
    end while (!word[1] && cycle - held < 20_000);
    if (!word[1]) tb_error("track_apply_limit: tracking did not start");
    if (!phyupd_req || phyupd_type != 2'd2 || phyupd_ack)
      tb_error("track_apply_limit: firmware request not open when tracking started");

    // hold the grant until tracking targets lie more than two steps away
    track_mirror_reset();
    track_ramp(1.0 / 1000.0, 0.0);
    held = cycle;
    while (cycle - held < APPLY_LIMIT_HOLD && track_far_targets() < LANES / 4) wait_clocks(16);
    far_targets = track_far_targets();
    far_channel = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        before_rd[r][l] = port_rd(r, l);
        before_wr[r][l] = port_wr(r, l);
        if (real_abs(track_read_expected(r, l) - real'(before_rd[r][l])) > 2.0) far_channel++;
      end
    end
    if (far_targets == 0)
      tb_error($sformatf("track_apply_limit: no tracking target more than two steps from its code after %0d clocks",
                         cycle - held));

    // the firmware window
    ctrl.withhold_grant = 0;
    held = cycle;
    while (!(phyupd_req && phyupd_ack) && cycle - held < 20_000) @(posedge clk);
    window_type = int'(phyupd_type);
    if (!(phyupd_req && phyupd_ack)) tb_error("track_apply_limit: window never granted");
    else if (window_type != 2)
      tb_error($sformatf("track_apply_limit: first window after the grant has phyupd_type %0d, expected 2",
                         window_type));
    while (phyupd_req && cycle - held < 40_000) @(posedge clk);
    wait_clocks(2);

    // at most two fine steps for every tracked code, toward the channel
    moved = 0;
    full_steps = 0;
    toward = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        step = port_rd(r, l) - before_rd[r][l];
        if (step != 0) moved++;
        if (step == 2 || step == -2) full_steps++;
        if (step != 0 && (real'(step) * (track_read_expected(r, l) - real'(before_rd[r][l])) > 0.0))
          toward++;
        if (step > 2 || step < -2)
          tb_error($sformatf("track_apply_limit: rank %0d lane %0d read code moved %0d -> %0d in the firmware window, channel %0.2f",
                             r, l, before_rd[r][l], port_rd(r, l), track_read_expected(r, l)));
        step = port_wr(r, l) - before_wr[r][l];
        if (step > 2 || step < -2)
          tb_error($sformatf("track_apply_limit: rank %0d lane %0d write code moved %0d -> %0d in the firmware window",
                             r, l, before_wr[r][l], port_wr(r, l)));
      end
    end
    if (full_steps == 0)
      tb_error("track_apply_limit: no read code took a full two-step move in the firmware window");
    ctrl.withhold_grant = 0;
    track_stop("track_apply_limit", stop_clocks);
    ver_note = $sformatf("%0d tracking targets and %0d channel centres more than two steps away at the grant, window type %0d, %0d read codes moved (%0d by two steps, %0d toward the channel)",
                         far_targets, far_channel, window_type, moved, full_steps, toward);
  endtask

  task automatic t_track_fair();
    longint clocks;
    longint stop_clocks;
    longint restart_clocks;
    bit [31:0] word;
    bit settle_seen;

    track_channel(80, 1);
    ver_backpressure();
    track_setup();
    track_start_watch();
    track_train("track_fair", clocks);

    // Short windows need a stop, because configuration is locked while tracking.
    // The stop comes before any tracking window, so ages are judged after the restart.
    track_age_on = 0;
    track_stop("track_fair", stop_clocks);
    ver_read(REG_WINDOW, word);
    word[9:0] = 10'(TRACK_FAIR_WIN_LEN);
    ver_write(REG_WINDOW, word);
    track_restart("track_fair", settle_seen, restart_clocks);
    track_age_on = 1;

    track_controller(TRACK_FAIR_PERIOD);
    track_ramp(1.0 / real'(TRACK_FAIR_PERIOD), 0.0);
    track_mirror_reset();
    track_fair_win_len = TRACK_FAIR_WIN_LEN;
    track_fair_on = 1;
    wait_clocks(TRACK_FAIR_WINDOWS * TRACK_FAIR_PERIOD);
    track_fair_on = 0;
    if (track_fair_windows < TRACK_FAIR_WINDOWS / 2)
      tb_error($sformatf("track_fair: only %0d tracking windows", track_fair_windows));
    if (track_fair_dirty_pairs <= track_fair_windows * TRACK_FAIR_WIN_LEN)
      tb_error($sformatf("track_fair: %0d groups of the largest class over %0d windows, no more than the windows can take",
                         track_fair_dirty_pairs, track_fair_windows));
    track_stop("track_fair again", stop_clocks);
    ver_note = $sformatf("WIN_LEN %0d, %0d tracking windows, %0d groups of the largest class at their openings (at least %0d), longest wait %0d windows, %0d over the bound, restart in %0d clocks",
                         TRACK_FAIR_WIN_LEN, track_fair_windows, track_fair_dirty_pairs,
                         track_fair_fewest, track_fair_worst, track_fair_misses, restart_clocks);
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
    track_span_end();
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
    track_limit_exempt[0][0][5] = 1;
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

  // Clearing TRK_EN in an oscillator wait lets the measurement read its count,
  // which is then dropped. Clearing it inside a tracking window lets the window
  // apply every pending group.
  task automatic t_track_stop_osc();
    localparam int QUIET = 4000;
    longint clocks;
    longint stop_clocks;
    longint restart_clocks;
    bit settle_seen;
    bit [31:0] word;
    bit [31:0] ctrl_word;
    bit [15:0] count_before;
    longint unsigned run_at;
    longint unsigned stop_at;
    longint unsigned lsb_at;
    longint unsigned msb_at;
    longint unsigned last_tracking;
    longint unsigned opened;
    longint unsigned wait_stop;
    longint unsigned wait_end;
    int frozen_rd[RANKS][LANES];
    int frozen_wr[RANKS][LANES];
    int opening_rd[RANKS][LANES];
    int opening_wr[RANKS][LANES];
    bit expect_move[RANKS][GROUPS];
    int moved;
    int expected;
    int applied;
    int missed;
    int too_far;
    int cycles;
    int requests;
    real lead;

    track_channel(40, 1);
    ver_backpressure();
    track_setup();
    track_start_watch();
    track_train("track_stop_osc", clocks);
    track_controller(TRACK_GRANT_PERIOD);
    track_ramp(TRACK_RATE, TRACK_RATE);
    wait_clocks(3 * TRACK_OSC_PERIOD);

    // stop in rank 0's oscillator wait, with grants held back
    ver_read(REG_CTRL, ctrl_word);
    ctrl.withhold_grant = 1;
    while (phyupd_ack) @(posedge clk);
    do @(posedge clk);
    while (!(cmd_valid && cmd_ready && cmd_type == CMD_MRW && int'(cmd_mr_addr) == MR_OSC_RUN &&
             cmd_rank == 0));
    run_at = cycle;
    ver_read(REG_TRK_STATUS, word);
    count_before = word[31:16];
    ver_write(REG_CTRL, ctrl_word & ~32'h0000_0008);
    stop_at = cycle;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        frozen_rd[r][l] = port_rd(r, l);
        frozen_wr[r][l] = port_wr(r, l);
      end
    end
    if (stop_at >= run_at + longint'(TRACK_OSC_WAIT))
      tb_error($sformatf("track_stop_osc: TRK_EN cleared %0d clocks after the oscillator start, not in its wait",
                         stop_at - run_at));

    lsb_at = 0;
    msb_at = 0;
    last_tracking = cycle;
    fork
      begin
        while (msb_at == 0 && cycle < stop_at + longint'(TRACK_STOP_BOUND)) begin
          @(posedge clk);
          if (cmd_valid && cmd_ready && cmd_type == CMD_MRR && cmd_rank == 0) begin
            if (int'(cmd_mr_addr) == MR_OSC_LSB) lsb_at = cycle;
            if (int'(cmd_mr_addr) == MR_OSC_MSB) msb_at = cycle;
          end
        end
      end
      begin
        do begin
          ver_read(REG_STATUS, word);
          if (word[1]) last_tracking = cycle;
        end while (word[1] && cycle < stop_at + longint'(TRACK_STOP_BOUND));
      end
    join
    if (lsb_at == 0 || msb_at == 0) begin
      tb_error($sformatf("track_stop_osc: the count reads of the stopped measurement were not issued (low byte %0s, high byte %0s)",
                         (lsb_at == 0) ? "missing" : "read", (msb_at == 0) ? "missing" : "read"));
    end else begin
      if (lsb_at < run_at + longint'(TRACK_OSC_WAIT))
        tb_error($sformatf("track_stop_osc: count read %0d clocks after the oscillator start, WAIT %0d",
                           lsb_at - run_at, TRACK_OSC_WAIT));
      if (last_tracking < msb_at)
        tb_error($sformatf("track_stop_osc: STATUS.TRACKING fell before clock %0d, before the count read of clock %0d",
                           last_tracking, msb_at));
    end
    wait_stop = stop_at - run_at;
    wait_end = last_tracking - run_at;
    if (word[1]) tb_error("track_stop_osc: STATUS.TRACKING still set after the first stop");
    ver_read(REG_TRK_STATUS, word);
    if (word[31:16] != count_before)
      tb_error($sformatf("track_stop_osc: TRK_STATUS.OSC_COUNT %0d after the stop, %0d before, the stopped count was used",
                         word[31:16], count_before));

    // no window and no code change once stopped
    ctrl.withhold_grant = 0;
    ctrl.grant_period = 0;
    ctrl.grant_lead = 0;
    requests = 0;
    for (int i = 0; i < QUIET; i++) begin
      @(posedge clk);
      if (phyupd_req) requests++;
    end
    moved = 0;
    for (int r = 0; r < RANKS; r++)
      for (int l = 0; l < LANES; l++)
        if (port_rd(r, l) != frozen_rd[r][l] || port_wr(r, l) != frozen_wr[r][l]) moved++;
    if (moved > 0 || requests > 0)
      tb_error($sformatf("track_stop_osc: after the stop in the oscillator wait %0d lanes moved and phyupd_req was high %0d clocks",
                         moved, requests));

    // stop inside a tracking window
    track_restart("track_stop_osc", settle_seen, restart_clocks);
    track_controller(TRACK_GRANT_PERIOD);
    wait_clocks(2 * TRACK_GRANT_PERIOD);
    ver_read(REG_CTRL, ctrl_word);
    wait (!(phyupd_req && phyupd_ack));
    wait (phyupd_req && phyupd_ack && phyupd_type == 2'd1);
    opened = cycle;
    lead = chan.wr_drift(cycle + TRACK_LEAD) - chan.wr_drift(cycle);
    expected = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) expect_move[r][g] = 0;
      for (int l = 0; l < LANES; l++) begin
        opening_rd[r][l] = port_rd(r, l);
        opening_wr[r][l] = port_wr(r, l);
        // A write code this far behind the centre a lead ahead has a target of its own.
        if (real'(port_wr(r, l)) < track_write_expected(r, l) + lead - 1.5)
          expect_move[r][l/GROUP_BITS] = 1;
      end
    end
    ver_write(REG_CTRL, ctrl_word & ~32'h0000_0008);
    stop_at = cycle;
    if (!(phyupd_req && phyupd_ack))
      tb_error($sformatf("track_stop_osc: the window had closed when TRK_EN was cleared %0d clocks after it opened",
                         stop_at - opened));
    cycles = 0;
    while (phyupd_req) begin
      if (phyupd_ack) cycles++;
      @(posedge clk);
    end
    applied = 0;
    missed = 0;
    too_far = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        bit changed;
        changed = 0;
        for (int b = 0; b < GROUP_BITS; b++) begin
          int lane;
          lane = g * GROUP_BITS + b;
          if (port_rd(r, lane) != opening_rd[r][lane] || port_wr(r, lane) != opening_wr[r][lane])
            changed = 1;
          if (abs_int(port_rd(r, lane) - opening_rd[r][lane]) > 2 ||
              abs_int(port_wr(r, lane) - opening_wr[r][lane]) > 2)
            too_far++;
        end
        if (changed) applied++;
        if (expect_move[r][g]) begin
          expected++;
          if (!changed) begin
            missed++;
            if (missed <= 8)
              tb_error($sformatf("track_stop_osc: rank %0d group %0d trailed its target and was not applied by the window stopped at clock %0d",
                                 r, g, stop_at));
          end
        end
      end
    end
    if (expected == 0) tb_error("track_stop_osc: no group trailed its target at the window");
    if (too_far > 0) tb_error($sformatf("track_stop_osc: %0d codes moved more than two steps in the stopped window", too_far));

    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        frozen_rd[r][l] = port_rd(r, l);
        frozen_wr[r][l] = port_wr(r, l);
      end
    end
    ctrl.grant_period = 0;
    ctrl.grant_lead = 0;
    requests = 0;
    last_tracking = cycle;
    for (int i = 0; i < QUIET; i++) begin
      @(posedge clk);
      if (phyupd_req && !phyupd_ack) requests++;
    end
    ver_read(REG_STATUS, word);
    if (word[1]) tb_error("track_stop_osc: STATUS.TRACKING still set after the stop in the window");
    moved = 0;
    for (int r = 0; r < RANKS; r++)
      for (int l = 0; l < LANES; l++)
        if (port_rd(r, l) != frozen_rd[r][l] || port_wr(r, l) != frozen_wr[r][l]) moved++;
    if (moved > 0 || requests > 0)
      tb_error($sformatf("track_stop_osc: after the window %0d lanes moved and phyupd_req was high %0d clocks",
                         moved, requests));
    ver_note = $sformatf("stop %0d clocks into rank 0's oscillator wait, count reads at +%0d and +%0d, tracking until +%0d; stop %0d clocks into a window of %0d application cycles, %0d of %0d trailing groups applied (%0d groups in all), restart %0d clocks",
                         wait_stop, lsb_at - run_at, msb_at - run_at, wait_end,
                         stop_at - opened, cycles, expected - missed, expected, applied,
                         restart_clocks);
  endtask
