  localparam int RAMP_GRID = 8000;
  localparam int RAMP_LEAD = 64;
  localparam int RAMP_CASE_CLOCKS = 60_000;
  localparam int RAMP_QUIET_CLOCKS = 100_000;
  localparam int RAMP_EARLY = 200;
  localparam int RAMP_PHASES = 4;
  localparam int RAMP_GAP_CLOCKS = 20_000;
  localparam int RAMP_LATE_CLOCKS = 1000;
  localparam int RAMP_RESTART_LIMIT = 400_000;
  localparam int RAMP_SETTLE_QUIET = 40_000;

  // A phase with a quarter step of noise leaves its code more than half a step
  // off in about 5% of samples. Twice that is allowed.
  localparam real RAMP_OFF_SHARE = 0.10;
  localparam real RAMP_MEAN_SPREAD = 0.5;

  // A code whose target lies more than the limit, half a step of rounding and a
  // quarter step of phase noise away must take the full limit in a window that
  // applies every group.
  localparam int LAG_LIMIT = 2;
  localparam real LAG_MARGIN = 0.75;
  localparam real LAG_SLACK = 0.05;

  // window checker state, from the ports and the channel only
  bit lag_running = 0;
  bit lag_on = 0;
  bit lag_fail_on = 1;
  int lag_dir = 1;
  int lag_lead = TRACK_LEAD;
  int lag_win_len = 64;
  int lag_snap[2][RANKS][LANES];
  int lag_due[2][RANKS][LANES];
  bit lag_locked[2][RANKS][LANES];
  real lag_first[2][RANKS][LANES];
  longint unsigned lag_first_cycle[2][RANKS][LANES];
  real lag_low[2][RANKS][LANES];
  real lag_high[2][RANKS][LANES];
  real lag_last[2][RANKS][LANES];
  real lag_before[2][RANKS][LANES];
  int lag_full[2][RANKS][LANES];
  int lag_windows = 0;
  int lag_cut = 0;
  int lag_due_count[RANKS];
  int lag_short[RANKS];
  int lag_short_acquiring[RANKS];
  int lag_short_window_worst = 0;
  longint unsigned lag_open_cycle = 0;
  longint unsigned lag_close_cycle = 0;
  longint unsigned lag_prev_close = 0;
  int lag_errors = 0;

  // valid transitions per (rank, lane), counted from the slice ports
  bit vote_on = 0;
  longint vote_count[RANKS][LANES];
  logic [LANES-1:0] vote_prev_dq;
  logic [GROUPS-1:0] vote_prev_valid;
  logic [GROUPS-1:0][RANK_W-1:0] vote_prev_rank;

  function automatic real lag_centre(int kind, int rank, int lane, longint unsigned at_cycle);
    int latency_used;
    if (kind == 1) begin
      if (!track_refs_valid) return chan.true_wr_centre(rank, lane, at_cycle);
      return real'(track_write_trained[rank][lane]) + chan.wr_drift(at_cycle) - track_write_base[rank];
    end
    latency_used = track_refs_valid ? track_latency[rank] : chan.latency[rank];
    return gly_ref_pkg::aligned_centre(chan.true_rd_centre(rank, lane, at_cycle), chan.latency[rank],
                                       latency_used, FINE_W);
  endfunction

  function automatic string lag_kind(int kind);
    string name;
    if (kind == 0) name = "read";
    else name = "write";
    return name;
  endfunction

  function automatic int lag_code(int kind, int rank, int lane);
    return (kind == 0) ? port_rd(rank, lane) : port_wr(rank, lane);
  endfunction

  function automatic void lag_arm();
    for (int k = 0; k < 2; k++) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          lag_due[k][r][l] = 0;
          lag_locked[k][r][l] = 0;
          lag_first[k][r][l] = 0.0;
          lag_first_cycle[k][r][l] = 0;
          lag_low[k][r][l] = 0.0;
          lag_high[k][r][l] = 0.0;
          lag_last[k][r][l] = 0.0;
          lag_before[k][r][l] = 0.0;
          lag_full[k][r][l] = 0;
        end
      end
    end
    for (int r = 0; r < RANKS; r++) begin
      lag_due_count[r] = 0;
      lag_short[r] = 0;
      lag_short_acquiring[r] = 0;
    end
    lag_windows = 0;
    lag_cut = 0;
    lag_short_window_worst = 0;
    lag_prev_close = 0;
    lag_on = 1;
  endfunction

  function automatic void lag_open();
    real target;
    real distance;
    lag_open_cycle = cycle;
    for (int k = 0; k < 2; k++) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          lag_snap[k][r][l] = lag_code(k, r, l);
          lag_due[k][r][l] = 0;
          if (chan.dead[r][l]) continue;
          target = lag_centre(k, r, l, cycle + longint'(lag_lead));
          distance = target - real'(lag_snap[k][r][l]);
          if (real_abs(distance) <= real'(LAG_LIMIT) + LAG_MARGIN) continue;
          if (distance > 0.0 && lag_snap[k][r][l] + LAG_LIMIT > CODE_TOP) continue;
          if (distance < 0.0 && lag_snap[k][r][l] - LAG_LIMIT < 0) continue;
          lag_due[k][r][l] = (distance > 0.0) ? 1 : -1;
        end
      end
    end
  endfunction

  // A window that is cut short, or whose length cannot take every (rank, group),
  // is counted but does not fail.
  function automatic void lag_close(bit cut);
    int moved;
    int shorts;
    real offset;
    bit every;
    lag_close_cycle = cycle;
    lag_windows++;
    if (cut) lag_cut++;
    every = !cut && (lag_win_len >= RANKS * GROUPS);
    shorts = 0;
    for (int k = 0; k < 2; k++) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          if (chan.dead[r][l]) continue;
          moved = lag_code(k, r, l) - lag_snap[k][r][l];
          offset = real'(lag_code(k, r, l)) - lag_centre(k, r, l, cycle);
          lag_before[k][r][l] = lag_last[k][r][l];
          lag_last[k][r][l] = offset;
          lag_full[k][r][l] = (abs_int(moved) == LAG_LIMIT) ? moved : 0;
          if (lag_due[k][r][l] != 0) begin
            lag_due_count[r]++;
            if (moved * lag_due[k][r][l] < LAG_LIMIT) begin
              if (!lag_locked[k][r][l]) lag_short_acquiring[r]++;
              else begin
                lag_short[r]++;
                shorts++;
                if (every && lag_fail_on) begin
                  lag_errors++;
                  if (lag_errors <= 8)
                    tb_error($sformatf("tracking window %0d to %0d: rank %0d lane %0d %s code %0d moved %0d toward a target %0.2f steps away, limit %0d",
                                       lag_open_cycle, cycle, r, l, lag_kind(k),
                                       lag_snap[k][r][l], moved,
                                       lag_centre(k, r, l, lag_open_cycle + longint'(lag_lead)) -
                                       real'(lag_snap[k][r][l]), LAG_LIMIT));
                end
              end
            end
          end
          if (moved == LAG_LIMIT * lag_dir && !lag_locked[k][r][l]) begin
            lag_locked[k][r][l] = 1;
            lag_first[k][r][l] = offset;
            lag_first_cycle[k][r][l] = cycle;
            lag_low[k][r][l] = offset;
            lag_high[k][r][l] = offset;
          end else if (lag_locked[k][r][l]) begin
            if (offset < lag_low[k][r][l]) lag_low[k][r][l] = offset;
            if (offset > lag_high[k][r][l]) lag_high[k][r][l] = offset;
          end
        end
      end
    end
    if (shorts > lag_short_window_worst) lag_short_window_worst = shorts;
    lag_prev_close = cycle;
  endfunction

  function automatic void vote_clear();
    for (int r = 0; r < RANKS; r++)
      for (int l = 0; l < LANES; l++) vote_count[r][l] = 0;
  endfunction

  // a vote is a valid transition, as the specification defines it
  function automatic void vote_sample();
    logic [BEATS-1:0] bits;
    logic [BEATS-1:0] earlier;
    logic [BEATS-1:0] valid;
    logic [BEATS-1:0] pair;
    int group;
    int rank;
    for (int l = 0; l < LANES; l++) begin
      group = l / GROUP_BITS;
      rank = int'(rd_rank[group]);
      bits = rd_dq[l];
      valid = rd_valid[group];
      earlier = {bits[BEATS-2:0], vote_prev_dq[l]};
      pair = valid & {valid[BEATS-2:0], vote_prev_valid[group] &&
                      (vote_prev_rank[group] == rd_rank[group])};
      if (rank < RANKS) vote_count[rank][l] += longint'($countones((bits ^ earlier) & pair));
      vote_prev_dq[l] = bits[BEATS-1];
    end
    for (int g = 0; g < GROUPS; g++) begin
      vote_prev_valid[g] = rd_valid[g][BEATS-1];
      vote_prev_rank[g] = rd_rank[g];
    end
  endfunction

  task automatic lag_watch();
    bit window_q;
    bit tracking_q;
    window_q = 0;
    tracking_q = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        window_q = 0;
        continue;
      end
      if (vote_on) vote_sample();
      if (window_q && !(phyupd_req && phyupd_ack) && tracking_q && lag_on) lag_close(phyupd_req);
      if (phyupd_req && phyupd_ack && !window_q) begin
        tracking_q = (phyupd_type == 2'd1);
        if (tracking_q && lag_on) lag_open();
      end
      window_q = phyupd_req && phyupd_ack;
    end
  endtask

  task automatic lag_start_watch();
    bit [31:0] word;
    ver_read(REG_WINDOW, word);
    lag_win_len = (word[9:0] == 0) ? 1 : int'(word[9:0]);
    lag_on = 0;
    if (lag_running) return;
    lag_running = 1;
    fork
      lag_watch();
    join_none
  endtask

  // Per rank the codes that the rule held to the limit, the short ones, and the
  // worst lane with its offset after the windows since it first took the limit.
  function automatic void lag_report(string what, output int shorts);
    int worst_lane;
    real worst;
    shorts = 0;
    for (int r = 0; r < RANKS; r++) begin
      shorts += lag_short[r];
      $display("%s: rank %0d, %0d tracking windows (%0d cut short), %0d codes due for the full limit, %0d short after taking it once, %0d short while acquiring",
               what, r, lag_windows, lag_cut, lag_due_count[r], lag_short[r],
               lag_short_acquiring[r]);
      for (int k = 0; k < 2; k++) begin
        worst_lane = -1;
        worst = 0.0;
        for (int l = 0; l < LANES; l++) begin
          real error;
          if (chan.dead[r][l]) continue;
          error = (k == 0) ? track_read_worst[r][l] : track_write_worst[r][l];
          if (worst_lane < 0 || real_abs(error) > real_abs(worst)) begin
            worst = error;
            worst_lane = l;
          end
        end
        if (worst_lane < 0) continue;
        if (lag_locked[k][r][worst_lane])
          $display("%s: rank %0d worst %s lane %0d, error %0.2f, frozen offset %0.2f at clock %0d, after later windows %0.2f to %0.2f",
                   what, r, lag_kind(k), worst_lane, worst,
                   lag_first[k][r][worst_lane], lag_first_cycle[k][r][worst_lane],
                   lag_low[k][r][worst_lane], lag_high[k][r][worst_lane]);
        else
          $display("%s: rank %0d worst %s lane %0d, error %0.2f, never took the full limit, offset %0.2f after the last window",
                   what, r, lag_kind(k), worst_lane, worst,
                   lag_last[k][r][worst_lane]);
      end
    end
  endfunction

  // Under the ramp the error runs from a down to a - 2 (rising), so a must lie
  // between -1 and 3 after every window. On the fixed grid the windows are
  // exactly one interval apart, and then a never grows past its frozen value.
  function automatic void lag_frozen_check(string what);
    int misses;
    int unlocked;
    real first;
    real high;
    real low;
    bit grid;
    grid = ctrl.grant_grid == RAMP_GRID;
    misses = 0;
    unlocked = 0;
    for (int k = 0; k < 2; k++) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          if (chan.dead[r][l]) continue;
          if (!lag_locked[k][r][l]) begin
            unlocked++;
            continue;
          end
          first = real'(lag_dir) * lag_first[k][r][l];
          high = (lag_dir > 0) ? lag_high[k][r][l] : -lag_low[k][r][l];
          low = (lag_dir > 0) ? lag_low[k][r][l] : -lag_high[k][r][l];
          if (first <= -1.0 || first >= 3.0 || low <= -1.0 || high >= 3.0 ||
              (grid && high > first + LAG_SLACK)) begin
            misses++;
            if (misses <= 8)
              tb_error($sformatf("%s: rank %0d lane %0d %s offset %0.2f at its first full window (clock %0d), %0.2f to %0.2f later, ramp direction %0d",
                                 what, r, l, lag_kind(k), lag_first[k][r][l],
                                 lag_first_cycle[k][r][l], lag_low[k][r][l], lag_high[k][r][l],
                                 lag_dir));
          end
        end
      end
    end
    if (unlocked > 0)
      tb_error($sformatf("%s: %0d codes never took the full limit under the ramp", what, unlocked));
  endfunction

  function automatic real lag_mean_first(int kind, int rank);
    real sum;
    int count;
    sum = 0.0;
    count = 0;
    for (int l = 0; l < LANES; l++) begin
      if (chan.dead[rank][l] || !lag_locked[kind][rank][l]) continue;
      sum += real'(lag_dir) * lag_first[kind][rank][l];
      count++;
    end
    return (count == 0) ? 0.0 : sum / real'(count);
  endfunction

  function automatic int lag_short_total();
    int total;
    total = 0;
    for (int r = 0; r < RANKS; r++) total += lag_short[r];
    return total;
  endfunction

  function automatic string lag_text();
    int due;
    int short_count;
    int acquiring;
    due = 0;
    short_count = 0;
    acquiring = 0;
    for (int r = 0; r < RANKS; r++) begin
      due += lag_due_count[r];
      short_count += lag_short[r];
      acquiring += lag_short_acquiring[r];
    end
    return $sformatf("%0d codes due for the full limit in %0d windows, %0d short (worst window %0d), %0d short while acquiring",
                     due, lag_windows, short_count, lag_short_window_worst, acquiring);
  endfunction

  // Grants on a fixed grid. The drain starts RAMP_LEAD clocks ahead of each slot.
  // One rank takes all of the controller's accesses, about 0.06 reads per clock
  // at 30 %, so its share is cut to keep about 0.04.
  function automatic void ramp_grid(longint unsigned origin);
    ctrl.ready_pct = 80;
    ctrl.refresh_en = 1;
    ctrl.grant_delay_min = 0;
    ctrl.grant_delay_max = 64;
    ctrl.grant_period = 0;
    ctrl.grant_grid = RAMP_GRID;
    ctrl.grant_lead = RAMP_LEAD;
    ctrl.grant_origin = origin;
    ctrl.traffic_en = 1;
    ctrl.traffic_pct = (RANKS == 1) ? 18 : 30;
  endfunction

  function automatic void ramp_prompt();
    ctrl.grant_grid = 0;
    ctrl.grant_period = 0;
    ctrl.grant_lead = 0;
  endfunction

  // Phase of the ramp start after the last slot: just after a window, a quarter,
  // a half, and just before a window.
  function automatic int ramp_phase(int index);
    case (index)
      0: return RAMP_EARLY;
      1: return RAMP_GRID / 4;
      2: return RAMP_GRID / 2;
      default: return RAMP_GRID - RAMP_EARLY;
    endcase
  endfunction

  // A new ramp starts from the drift built so far, in either direction. The
  // ramp that starts just after a window begins a twentieth of a step in, so a
  // code that sat on its centre is slightly behind it.
  function automatic void ramp_begin(real rate, int phase);
    chan.drift_base_rd = chan.rd_drift(cycle);
    chan.drift_base_wr = chan.wr_drift(cycle);
    chan.drift_stop = '1;
    chan.drift_start = cycle;
    chan.drift_rd = rate;
    chan.drift_wr = rate;
    lag_dir = (rate < 0.0) ? -1 : 1;
    if (phase == RAMP_EARLY) chan.drift_start -= RAMP_EARLY;
  endfunction

  function automatic void ramp_hold();
    chan.drift_stop = cycle;
  endfunction

  function automatic int ramp_over(int tolerance);
    int over;
    over = 0;
    for (int r = 0; r < RANKS; r++)
      for (int l = 0; l < LANES; l++)
        if (real_abs(track_read_worst[r][l]) > real'(tolerance) ||
            real_abs(track_write_worst[r][l]) > real'(tolerance))
          over++;
    return over;
  endfunction

  // One case: the ramp from now on for RAMP_CASE_CLOCKS with the error sampled
  // and every window judged. A test that skews the traffic between ranks does
  // not check the read rate.
  task automatic ramp_case(string what, output real read_worst,
                           output real write_worst, output int over, output int shorts,
                           input bit rate_check = 1);
    string rates;
    lag_arm();
    track_clear();
    track_sampling = 1;
    wait_clocks(RAMP_CASE_CLOCKS);
    track_span_end();
    ramp_hold();
    lag_on = 0;
    if (rate_check) rates = track_rate_check(what);
    else rates = "controller reads not checked";
    $display("%s: %s, %s", what, rates, track_grant_text());
    track_report(what, TRACK_TOLERANCE, read_worst, write_worst, over);
    lag_report(what, shorts);
    lag_frozen_check(what);
    if (lag_windows < RAMP_CASE_CLOCKS / RAMP_GRID - 1)
      tb_error($sformatf("%s: %0d tracking windows in %0d clocks", what, lag_windows,
                         RAMP_CASE_CLOCKS));
  endtask

  task automatic ramp_train(string name, int jitter, int headroom = 40);
    longint clocks;
    track_channel(headroom, jitter);
    max_cycles = 6_000_000;
    ver_backpressure();
    track_setup();
    lag_start_watch();
    track_start_watch();
    track_train(name, clocks);
  endtask

  // first slot at or after the given clock
  function automatic longint unsigned ramp_slot_after(longint unsigned at_cycle);
    if (at_cycle <= ctrl.grant_origin) return ctrl.grant_origin;
    return ctrl.grant_origin + ((at_cycle - ctrl.grant_origin + RAMP_GRID - 1) / RAMP_GRID) * RAMP_GRID;
  endfunction

  // Restart through settle, and the ramp and the grid from the clock of the
  // hand-off on. Settle is granted as the caller left the controller. A phase
  // below 0 leaves the grid and the ramp as they are.
  task automatic ramp_restart(string what, real rate, int phase, output longint clocks);
    bit [31:0] word;
    longint unsigned start;
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    start = cycle;
    track_ctrl(ALL_RANKS, 1, 1, 0);
    while (!dut.evt.busy && cycle - start < longint'(RAMP_RESTART_LIMIT)) @(posedge clk);
    while (dut.evt.busy && cycle - start < longint'(RAMP_RESTART_LIMIT)) @(posedge clk);
    clocks = longint'(cycle - start);
    if (dut.evt.busy) tb_error($sformatf("%s: no hand-off %0d clocks after the restart", what, clocks));
    if (phase >= 0) begin
      ramp_grid(cycle + longint'(RAMP_GRID - phase));
      ramp_begin(rate, phase);
    end
    ver_read(REG_TRK_STATUS, word);
    if (word[1:0] != 2'd3 || !word[2])
      tb_error($sformatf("%s: TRK_STATUS 0x%08h after the restart, expected state 3 and SETTLE_OK",
                         what, word));
    ver_expect_irq(0, 1, $sformatf("%s PROG_DONE", what));
    ver_expect_irq(1, 0, $sformatf("%s settle ITEM_FAIL", what));
  endtask

  function automatic string ramp_name(int direction);
    string name;
    if (direction > 0) name = "rising";
    else name = "falling";
    return name;
  endfunction

  // Cases alternate in direction, so the drift stays within one case's ramp.
  function automatic int ramp_sign(int first, int index);
    return (index % 2 == 0) ? first : -first;
  endfunction

  // Ramps that start at hand-off, one restart through settle per phase, with
  // prompt grants during settle.
  task automatic t_ramp_handoff(string name, int direction);
    real read_worst;
    real write_worst;
    int over;
    int shorts;
    longint clocks;
    longint stop_clocks;
    string summary;

    ramp_train(name, 3);
    summary = "";
    for (int p = 0; p < RAMP_PHASES; p++) begin
      string what;
      what = $sformatf("%s phase %0d %s", name, ramp_phase(p), ramp_name(ramp_sign(direction, p)));
      track_stop(what, stop_clocks);
      ramp_prompt();
      ramp_restart(what, ramp_sign(direction, p) * TRACK_RATE, ramp_phase(p), clocks);
      ramp_case(what, read_worst, write_worst, over, shorts);
      summary = {summary, $sformatf(" phase %0d %s, settle %0d clocks, read %0.2f write %0.2f (%0d over, %0d short);",
                                    ramp_phase(p), ramp_name(ramp_sign(direction, p)), clocks,
                                    read_worst, write_worst, over, shorts)};

      // quiet spell before the next hand-off
      if (p < RAMP_PHASES - 1) wait_clocks(RAMP_SETTLE_QUIET);
    end
    track_stop(name, stop_clocks);
    ver_note = $sformatf("ramps from hand-off:%s %s", summary, track_age_text());
  endtask

  // Ramps that start after RAMP_QUIET_CLOCKS of tracking without drift.
  task automatic t_ramp_late(string name, int direction);
    real read_worst;
    real write_worst;
    int over;
    int shorts;
    longint stop_clocks;
    longint unsigned slot;
    string summary;

    ramp_train(name, 3);
    ramp_grid(cycle + longint'(RAMP_GRID / 2));
    summary = "";
    for (int p = 0; p < RAMP_PHASES; p++) begin
      string what;
      what = $sformatf("%s phase %0d %s", name, ramp_phase(p), ramp_name(ramp_sign(direction, p)));
      wait_clocks(RAMP_QUIET_CLOCKS);
      slot = ramp_slot_after(cycle);
      while (cycle < slot + longint'(ramp_phase(p))) @(posedge clk);
      ramp_begin(ramp_sign(direction, p) * TRACK_RATE, ramp_phase(p));
      ramp_case(what, read_worst, write_worst, over, shorts);
      summary = {summary, $sformatf(" phase %0d %s, read %0.2f write %0.2f (%0d over, %0d short);",
                                    ramp_phase(p), ramp_name(ramp_sign(direction, p)), read_worst,
                                    write_worst, over, shorts)};
    end
    track_stop(name, stop_clocks);
    ver_note = $sformatf("ramps after %0d quiet clocks:%s %s", RAMP_QUIET_CLOCKS, summary,
                         track_age_text());
  endtask

  function automatic void vote_rates(longint unsigned clocks, output real rates[RANKS]);
    for (int r = 0; r < RANKS; r++) begin
      longint total;
      total = 0;
      for (int l = 0; l < LANES; l++) total += vote_count[r][l];
      rates[r] = 1000.0 * real'(total) / real'(LANES) / real'(clocks);
    end
  endfunction

  // The controller's traffic stops for RAMP_GAP_CLOCKS under the ramp. Without
  // votes every phase goes on by its rate and targets are still rewritten, so
  // every window of the gap must still take the full limit.
  task automatic t_track_traffic_gap();
    real read_worst;
    real write_worst;
    real earlier[RANKS];
    real during[RANKS];
    int over;
    int shorts;
    int gap_windows;
    int gap_short;
    longint stop_clocks;
    longint unsigned slot;
    string rates;

    ramp_train("track_traffic_gap", 3);
    ramp_grid(cycle + longint'(RAMP_GRID / 2));
    slot = ramp_slot_after(cycle);
    while (cycle < slot + longint'(RAMP_GRID / 4)) @(posedge clk);
    ramp_begin(TRACK_RATE, RAMP_GRID / 4);
    lag_arm();
    track_clear();
    track_sampling = 1;
    vote_clear();
    vote_on = 1;
    wait_clocks(40_000);
    vote_rates(40_000, earlier);

    vote_clear();
    ctrl.traffic_en = 0;
    gap_windows = lag_windows;
    gap_short = lag_short_total();
    wait_clocks(RAMP_GAP_CLOCKS);
    vote_rates(RAMP_GAP_CLOCKS, during);
    gap_windows = lag_windows - gap_windows;
    gap_short = lag_short_total() - gap_short;
    ctrl.traffic_en = 1;
    vote_on = 0;
    wait_clocks(40_000);
    track_span_end();
    ramp_hold();
    lag_on = 0;

    track_report("track_traffic_gap", TRACK_TOLERANCE, read_worst, write_worst, over);
    lag_report("track_traffic_gap", shorts);
    lag_frozen_check("track_traffic_gap");
    if (gap_windows < RAMP_GAP_CLOCKS / RAMP_GRID)
      tb_error($sformatf("track_traffic_gap: %0d tracking windows in the gap", gap_windows));
    rates = "";
    for (int r = 0; r < RANKS; r++)
      rates = {rates, $sformatf(" rank %0d %0.1f then %0.1f", r, earlier[r], during[r])};
    track_stop("track_traffic_gap", stop_clocks);
    ver_note = $sformatf("votes per lane per 1000 clocks before and in the gap:%s, %0d windows in the gap with %0d short codes, worst read %0.2f write %0.2f, %0d over, %s, %s",
                         rates, gap_windows, gap_short, read_worst, write_worst, over, lag_text(),
                         track_grant_text());
  endtask

  // A restart of tracking under the ramp with grants only on the grid, also
  // during its settle.
  task automatic t_track_restart_slow();
    real read_worst;
    real write_worst;
    int over;
    int shorts;
    longint clocks;
    longint stop_clocks;
    longint unsigned slot;

    // The ramp runs on through the restart's settle, about 70 steps in all.
    ramp_train("track_restart_slow", 3, 80);
    ramp_grid(cycle + longint'(RAMP_GRID / 2));
    slot = ramp_slot_after(cycle);
    while (cycle < slot + longint'(RAMP_GRID / 4)) @(posedge clk);
    ramp_begin(TRACK_RATE, RAMP_GRID / 4);
    ramp_case("track_restart_slow before", read_worst, write_worst, over, shorts);
    chan.drift_stop = '1;

    track_stop("track_restart_slow", stop_clocks);
    ramp_restart("track_restart_slow", TRACK_RATE, -1, clocks);
    ramp_case("track_restart_slow after", read_worst, write_worst, over, shorts);
    track_stop("track_restart_slow again", stop_clocks);
    ver_note = $sformatf("restart under the ramp with grants every %0d clocks, hand-off %0d clocks after TRK_EN, then worst read %0.2f write %0.2f, %0d over, %s",
                         RAMP_GRID, clocks, read_worst, write_worst, over, lag_text());
  endtask

  // The controller draws the next slot when the next request rises, which can
  // follow the end of a window at once, so slots are changed inside a window.
  task automatic lag_wait_open();
    while (!(phyupd_req && phyupd_ack && phyupd_type == 2'd1)) @(posedge clk);
  endtask

  // Waits for the next tracking window to close and returns the offsets after it.
  task automatic lag_next_window(output real offsets[2][RANKS][LANES], output int full[2][RANKS][LANES],
                                 output longint unsigned closed);
    int windows;
    windows = lag_windows;
    while (lag_windows == windows) @(posedge clk);
    offsets = lag_last;
    full = lag_full;
    closed = lag_close_cycle;
  endtask

  // Offset change of every code that took the full limit in the direction of the
  // ramp, against the change that the window's lateness gives.
  function automatic int lag_cost_check(string what, real expected, real earlier[2][RANKS][LANES],
                                        real later[2][RANKS][LANES], int full[2][RANKS][LANES],
                                        output real mean, output int checked);
    int misses;
    real change;
    misses = 0;
    mean = 0.0;
    checked = 0;
    for (int k = 0; k < 2; k++) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          if (chan.dead[r][l] || full[k][r][l] * lag_dir != LAG_LIMIT) continue;
          change = real'(lag_dir) * (later[k][r][l] - earlier[k][r][l]);
          mean += change;
          checked++;
          if (real_abs(change - expected) > LAG_SLACK) begin
            misses++;
            if (misses <= 8)
              tb_error($sformatf("%s: rank %0d lane %0d %s offset went from %0.2f to %0.2f, the window's timing gives a change of %0.2f",
                                 what, r, l, lag_kind(k), earlier[k][r][l],
                                 later[k][r][l], real'(lag_dir) * expected));
          end
        end
      end
    end
    if (checked > 0) mean /= real'(checked);
    if (checked < LANES)
      tb_error($sformatf("%s: only %0d codes took the full limit", what, checked));
    return misses;
  endfunction

  // A window that comes d clocks after its slot moves the centre 2 + d/4000 steps
  // while a saturated code moves two. On the fixed grid the next window gives the
  // steps back. A controller that counts its period from that late grant keeps
  // the loss.
  task automatic t_track_late_grant();
    real read_worst;
    real write_worst;
    real offsets[4][2][RANKS][LANES];
    int full[4][2][RANKS][LANES];
    longint unsigned closed[4];
    real cost;
    real late_mean;
    real back_mean;
    real shift_mean;
    real kept_mean;
    int checked;
    int misses;
    int over;
    int shorts;
    longint stop_clocks;
    longint unsigned slot;

    ramp_train("track_late_grant", 3);
    track_late_check_on = 0;
    ramp_grid(cycle + longint'(RAMP_GRID / 2));
    slot = ramp_slot_after(cycle);
    while (cycle < slot + longint'(RAMP_GRID / 4)) @(posedge clk);
    ramp_begin(TRACK_RATE, RAMP_GRID / 4);
    lag_arm();
    track_clear();
    track_sampling = 1;
    wait_clocks(5 * RAMP_GRID);
    cost = real'(RAMP_LATE_CLOCKS) * TRACK_RATE;
    misses = 0;

    // one late slot on the fixed grid
    lag_wait_open();
    ctrl.grant_late = RAMP_LATE_CLOCKS;
    lag_next_window(offsets[0], full[0], closed[0]);
    lag_next_window(offsets[1], full[1], closed[1]);
    lag_next_window(offsets[2], full[2], closed[2]);
    misses += lag_cost_check("track_late_grant late slot", -cost, offsets[0], offsets[1], full[1],
                             late_mean, checked);
    misses += lag_cost_check("track_late_grant next slot", cost, offsets[1], offsets[2], full[2],
                             back_mean, checked);

    // the grid moves by the lateness and stays there
    lag_wait_open();
    ctrl.grant_late = RAMP_LATE_CLOCKS;
    lag_next_window(offsets[2], full[2], closed[2]);
    lag_wait_open();
    ctrl.grant_origin += longint'(RAMP_LATE_CLOCKS);
    lag_next_window(offsets[3], full[3], closed[3]);
    misses += lag_cost_check("track_late_grant shifted grid", -cost, offsets[2], offsets[3], full[3],
                             shift_mean, checked);
    offsets[0] = offsets[3];
    for (int w = 0; w < 2; w++) begin
      lag_next_window(offsets[1], full[1], closed[1]);
      misses += lag_cost_check("track_late_grant after the shift", 0.0, offsets[0], offsets[1],
                               full[1], kept_mean, checked);
      offsets[0] = offsets[1];
    end
    track_span_end();
    ramp_hold();
    lag_on = 0;
    track_report("track_late_grant", TRACK_TOLERANCE, read_worst, write_worst, over);
    lag_report("track_late_grant", shorts);
    track_stop("track_late_grant", stop_clocks);
    ver_note = $sformatf("a grant %0d clocks late costs %0.2f steps: measured %0.3f at the late slot, %0.3f back at the next slot, %0.3f when the grid moves and %0.3f after it, %0d codes off, worst read %0.2f write %0.2f, %0d over, %s, %s (lateness not checked)",
                         RAMP_LATE_CLOCKS, cost, late_mean, back_mean, shift_mean, kept_mean,
                         misses, read_worst, write_worst, over, lag_text(), track_grant_text());
  endtask

  // Rank 0 carries most of the controller's reads and rank 1 few. With the gain
  // independent of the vote count both ranks sit on their centres alike when
  // quiet and freeze alike under the ramp.
  task automatic t_track_traffic_mix();
    real read_worst;
    real write_worst;
    real rates[RANKS];
    real off_share[RANKS];
    real mean[RANKS];
    int off_count[RANKS];
    int samples;
    int over;
    int shorts;
    longint stop_clocks;
    longint unsigned slot;
    string text;

    ramp_train("track_traffic_mix", 3);
    ctrl.own_read_pct[0] = 80;
    ctrl.own_read_pct[RANKS-1] = 20;
    ramp_grid(cycle + longint'(RAMP_GRID / 2));
    wait_clocks(2 * RAMP_GRID);

    // quiet: share of samples with a read code more than half a step off
    vote_clear();
    vote_on = 1;
    samples = 0;
    for (int r = 0; r < RANKS; r++) off_count[r] = 0;
    for (int i = 0; i < 400; i++) begin
      wait_clocks(100);
      samples++;
      for (int r = 0; r < RANKS; r++)
        for (int l = 0; l < LANES; l++)
          if (!chan.dead[r][l] && real_abs(track_read_error(r, l)) > 0.5) off_count[r]++;
    end
    vote_on = 0;
    vote_rates(40_000, rates);
    for (int r = 0; r < RANKS; r++) off_share[r] = real'(off_count[r]) / real'(samples * LANES);

    // ramp
    slot = ramp_slot_after(cycle);
    while (cycle < slot + longint'(RAMP_GRID / 4)) @(posedge clk);
    ramp_begin(TRACK_RATE, RAMP_GRID / 4);
    ramp_case("track_traffic_mix", read_worst, write_worst, over, shorts, 0);
    for (int r = 0; r < RANKS; r++) mean[r] = lag_mean_first(0, r);

    text = "";
    for (int r = 0; r < RANKS; r++) begin
      text = {text, $sformatf(" rank %0d %0.1f votes per lane per 1000 clocks, %0.3f of quiet samples off, mean frozen read offset %0.2f;",
                              r, rates[r], off_share[r], mean[r])};
      if (off_share[r] > RAMP_OFF_SHARE)
        tb_error($sformatf("track_traffic_mix: rank %0d read codes more than half a step off in %0.3f of the quiet samples, limit %0.2f",
                           r, off_share[r], RAMP_OFF_SHARE));
    end
    if (rates[0] < 2.0 * rates[RANKS-1])
      tb_error($sformatf("track_traffic_mix: vote rates %0.1f and %0.1f are too close to test", rates[0],
                         rates[RANKS-1]));
    if (real_abs(mean[0] - mean[RANKS-1]) > RAMP_MEAN_SPREAD)
      tb_error($sformatf("track_traffic_mix: mean frozen read offsets %0.2f and %0.2f differ by more than %0.2f",
                         mean[0], mean[RANKS-1], RAMP_MEAN_SPREAD));
    track_stop("track_traffic_mix", stop_clocks);
    ver_note = $sformatf("%s worst read %0.2f write %0.2f, %0d over, %s", text, read_worst,
                         write_worst, over, lag_text());
  endtask
