  localparam int PROBE_CASES = 3;
  localparam int PROBE_HEADROOM = 16;
  localparam real PROBE_EYE_MIN = 0.45;
  localparam real PROBE_EYE_MAX = 0.6;
  localparam int PROBE_ON = -1;

  // With the drift at rest the write loop has no rate, so a write code is off
  // its reference by the target's rounding and a quarter step of count
  // rounding, at the count and at the baseline.
  localparam real PROBE_WRITE_REST = 1.0;

  // While settle holds the rate, a round moves a phase by at most half of the
  // detector's range plus half a step beside the kept rate's advance, and
  // every target is applied in full.
  localparam int PROBE_HELD_MOVE = 2;
  localparam int PROBE_PROMPT_ROUND = 2000;

  // Drift of one case, rates in units of the tracking ramp. The stop rates
  // start at the clear of TRK_EN and run for moving clocks, or on through the
  // restart and its check.
  typedef struct {
    int pre_clocks;
    real pre_rd;
    real pre_wr;
    int stop_clocks;
    real stop_rd;
    real stop_wr;
    int moving;
  } restart_case_t;

  function automatic restart_case_t restart_probe_make(int pre_clocks, real pre_rd, real pre_wr,
                                             int stop_clocks, real stop_rd, real stop_wr,
                                             int moving);
    restart_case_t c;
    c.pre_clocks = pre_clocks;
    c.pre_rd = pre_rd;
    c.pre_wr = pre_wr;
    c.stop_clocks = stop_clocks;
    c.stop_rd = stop_rd;
    c.stop_wr = stop_wr;
    c.moving = moving;
    return c;
  endfunction

  // Stop lengths and drift per test. The net drift of a test stays within the
  // headroom on either side of the trained centres.
  function automatic restart_case_t restart_probe_case(string name, int index);
    case (name)
      "track_restart_probe_short":
        case (index)
          0: return restart_probe_make(32_000, 1.0, 1.0, 300, 0.0, 0.0, 0);
          1: return restart_probe_make(32_000, -0.5, -0.5, 2_000, -0.5, -0.5, PROBE_ON);
          default: return restart_probe_make(32_000, 0.5, 0.5, 8_000, -0.25, -0.25, PROBE_ON);
        endcase
      "track_restart_probe_long":
        case (index)
          0: return restart_probe_make(32_000, 1.0, 1.0, 60_000, 1.0, 1.0, 12_000);
          1: return restart_probe_make(32_000, -1.0, -1.0, 90_000, 0.0, 0.0, 0);
          default: return restart_probe_make(32_000, 1.0, 1.0, 25_000, 1.0, 1.0, 10_000);
        endcase
      "track_restart_probe_reverse":
        case (index)
          0: return restart_probe_make(40_000, 0.5, 0.5, 45_000, -0.5, -0.5, PROBE_ON);
          1: return restart_probe_make(40_000, 0.5, 0.5, 100_000, 0.25, -0.25, PROBE_ON);
          default: return restart_probe_make(40_000, -0.5, 0.5, 40_000, -0.5, 0.0, PROBE_ON);
        endcase
      default:
        case (index)
          0: return restart_probe_make(40_000, 0.5, 0.5, 50_000, 0.0, 0.0, 0);
          1: return restart_probe_make(40_000, -0.25, -0.25, 30_000, -0.25, -0.25, PROBE_ON);
          default: return restart_probe_make(40_000, 0.5, 0.5, 700, 0.0, 0.0, 0);
        endcase
    endcase
  endfunction

  // grant period during the restart's settle and in tracking, 0 for prompt grants
  function automatic int restart_probe_settle_grants(string name);
    return (name == "track_restart_probe_grid") ? TRACK_GRANT_PERIOD : 0;
  endfunction

  function automatic int restart_probe_track_grants(string name);
    if (name == "track_restart_probe_reverse" || name == "track_restart_probe_grid")
      return TRACK_GRANT_PERIOD;
    return 0;
  endfunction

  // The centres move from their present drift at the given rates from now on.
  function automatic void restart_probe_drift(real read_rate, real write_rate);
    chan.drift_base_rd = chan.rd_drift(cycle);
    chan.drift_base_wr = chan.wr_drift(cycle);
    chan.drift_start = cycle;
    chan.drift_stop = '1;
    chan.drift_rd = read_rate * TRACK_RATE;
    chan.drift_wr = write_rate * TRACK_RATE;
  endfunction

  // Skews are clipped so that the headroom lies on both sides of every centre.
  function automatic void restart_probe_channel();
    int high;
    int low;
    track_channel(PROBE_HEADROOM, 3, 0, 1, PROBE_EYE_MIN);
    high = CODE_TOP - chan.centre - PROBE_HEADROOM;
    low = PROBE_HEADROOM - chan.centre;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (chan.rd_skew[r][l] > high) chan.rd_skew[r][l] = high;
        if (chan.rd_skew[r][l] < low) chan.rd_skew[r][l] = low;
        if (chan.wr_skew[r][l] > high) chan.wr_skew[r][l] = high;
        if (chan.wr_skew[r][l] < low) chan.wr_skew[r][l] = low;
      end
    end
  endfunction

  // Clocks within which tracking must bring back a lane that settle reported.
  // A code further than half the widest eye of the envelope from its centre is
  // out of its eye, which fails on its own. Beyond the detector's range of J
  // steps a pass moves the phase by J / 2, inside it the offset halves in each
  // pass (2^CHECK passes and one for the window are added), and a window
  // moves a code by two steps at most.
  function automatic int restart_probe_recover_clocks(int grant_period);
    real half_eye;
    int passes;
    int windows;
    half_eye = PROBE_EYE_MAX * real'(UNIT) / 2.0;
    passes = $rtoi($ceil(half_eye * 2.0 / real'(chan.jitter))) + 4 + 1;
    windows = $rtoi($ceil(half_eye / 2.0)) + 1;
    return max_int(passes * TRACK_INTERVAL, windows * grant_period);
  endfunction

  // settle windows of a restart and the oscillator counts around its stop
  string restart_probe_what = "";
  bit restart_probe_running = 0;
  bit restart_probe_settle_on = 0;
  int restart_probe_settle_reads = 0;
  int restart_probe_held_reads = 0;
  int restart_probe_held_windows = 0;
  int restart_probe_held_worst = 0;
  int restart_probe_held_misses = 0;
  int restart_probe_held_round = 0;
  int restart_probe_held_limit = PROBE_HELD_MOVE;
  int restart_probe_open_codes[2][RANKS][LANES];
  longint unsigned restart_probe_count_prev[RANKS];
  longint unsigned restart_probe_count_last[RANKS];
  longint unsigned restart_probe_count_first[RANKS];

  function automatic int restart_probe_code(int kind, int rank, int lane);
    return (kind == 0) ? port_rd(rank, lane) : port_wr(rank, lane);
  endfunction

  function automatic void restart_probe_window_open(int round_reads);
    restart_probe_held_round = restart_probe_settle_reads / round_reads;
    for (int k = 0; k < 2; k++)
      for (int r = 0; r < RANKS; r++)
        for (int l = 0; l < LANES; l++) restart_probe_open_codes[k][r][l] = restart_probe_code(k, r, l);
  endfunction

  function automatic void restart_probe_window_close();
    int moved;
    restart_probe_held_windows++;
    for (int k = 0; k < 2; k++) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          moved = restart_probe_code(k, r, l) - restart_probe_open_codes[k][r][l];
          if (abs_int(moved) > restart_probe_held_worst) restart_probe_held_worst = abs_int(moved);
          if (abs_int(moved) <= restart_probe_held_limit) continue;
          restart_probe_held_misses++;
          if (restart_probe_held_misses <= 8)
            tb_error($sformatf("%s: rank %0d lane %0d %s code moved from %0d to %0d in the settle window of round %0d, which holds the rate, limit %0d",
                               restart_probe_what, r, l, lag_kind(k), restart_probe_open_codes[k][r][l],
                               restart_probe_code(k, r, l), restart_probe_held_round,
                               restart_probe_held_limit));
        end
      end
    end
  endfunction

  function automatic void restart_probe_count_read();
    int rank;
    rank = int'(cmd_rank);
    if (rank >= RANKS || cmd_type != CMD_MRR || int'(cmd_mr_addr) != MR_OSC_MSB) return;
    restart_probe_count_prev[rank] = restart_probe_count_last[rank];
    restart_probe_count_last[rank] = cycle;
    if (restart_probe_settle_on && dut.evt.busy && restart_probe_count_first[rank] == 0)
      restart_probe_count_first[rank] = cycle;
  endfunction

  task automatic restart_probe_watch(int round_reads);
    bit window_q;
    bit held;
    int settle_wait;
    window_q = 0;
    held = 0;
    settle_wait = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        window_q = 0;
        continue;
      end
      if (cmd_valid && cmd_ready) begin
        restart_probe_count_read();
        if (restart_probe_settle_on && dut.evt.busy && restart_pattern_read()) restart_probe_settle_reads++;
      end

      // codes are compared a few clocks after the window, when the last write has landed
      if (settle_wait > 0) begin
        settle_wait--;
        if (settle_wait == 0) restart_probe_window_close();
      end
      if (phyupd_req && phyupd_ack && !window_q) begin
        held = restart_probe_settle_on && phyupd_type == 2'd0 && restart_probe_settle_reads <= restart_probe_held_reads;
        if (held) restart_probe_window_open(round_reads);
      end
      if (window_q && !(phyupd_req && phyupd_ack) && held) begin
        held = 0;
        settle_wait = 4;
      end
      window_q = phyupd_req && phyupd_ack;
    end
  endtask

  // Reads of one settle round and of the rounds that hold the rate, from the
  // registers as firmware left them.
  task automatic restart_probe_start_watch();
    bit [31:0] word;
    int n;
    int reads;
    int rounds;
    int round_reads;
    ver_read(REG_TRAFFIC, word);
    n = int'(word[5:0]);
    ver_read(REG_SETTLE_CHK, word);
    reads = (word[23:16] == 0) ? 64 : int'(word[23:16]);
    rounds = 1 << int'(word[2:0]);
    ver_read(REG_SETTLE_CFG, word);
    rounds = max_int(rounds, int'(word[7:0]));
    round_reads = (n == 0) ? reads * RANKS : ((reads + n - 1) / n) * n * RANKS;
    restart_probe_held_reads = (rounds / 4) * round_reads;
    for (int r = 0; r < RANKS; r++) begin
      restart_probe_count_prev[r] = 0;
      restart_probe_count_last[r] = 0;
    end
    if (restart_probe_running) return;
    restart_probe_running = 1;
    fork
      restart_probe_watch(round_reads);
    join_none
  endtask

  // The last count of each rank that was compared before the clear, as the
  // clear is written.
  task automatic restart_probe_clear(output longint unsigned cleared,
                             output longint unsigned last_counts[RANKS]);
    bit [31:0] word;
    ver_read(REG_CTRL, word);
    ver_write(REG_CTRL, word & ~32'h0000_000F);
    cleared = cycle;
    for (int r = 0; r < RANKS; r++) begin
      longint unsigned compared;
      compared = restart_probe_count_last[r] + longint'(chan.latency[r] / BEATS + RETIRE_LAG + 2);
      last_counts[r] = (compared <= cleared) ? restart_probe_count_last[r] : restart_probe_count_prev[r];
    end
  endtask

  function automatic string restart_probe_rates(real read_rate, real write_rate);
    return $sformatf("read %0.2f write %0.2f", read_rate, write_rate);
  endfunction

  // A stop, drift over it, a restart through settle and tracking after it.
  task automatic restart_probe_one(string name, int index, output string summary,
                                    output int total_over);
    restart_case_t c;
    string what;
    string counts;
    string span;
    string rest;
    longint unsigned cleared;
    longint unsigned last_counts[RANKS];
    longint restart_clocks;
    real read_worst;
    real write_worst;
    real rest_worst;
    int over;
    int rest_misses;
    bit settled;
    bit resting;
    bit write_resting;
    bit stopping;
    bit [31:0] word;

    c = restart_probe_case(name, index);
    resting = c.moving != PROBE_ON;
    write_resting = resting || c.stop_wr == 0.0;
    what = $sformatf("%s stop %0d", name, c.stop_clocks);
    restart_probe_what = what;

    // ramp under tracking, reported only, then the stop
    restart_probe_drift(c.pre_rd, c.pre_wr);
    track_clear();
    track_sampling = 1;
    wait_clocks(c.pre_clocks);
    track_span_end();
    track_report({what, " ramp"}, CODE_TOP, read_worst, write_worst, over);
    summary = $sformatf(" stop %0d after a ramp of %s (worst read %0.2f write %0.2f),",
                        c.stop_clocks, restart_probe_rates(c.pre_rd, c.pre_wr), read_worst, write_worst);
    restart_probe_drift(c.stop_rd, c.stop_wr);
    restart_probe_clear(cleared, last_counts);
    track_age_verdict(what, cleared);
    if (c.moving != PROBE_ON) begin
      while (cycle < cleared + longint'(c.moving)) @(posedge clk);
      restart_probe_drift(0.0, 0.0);
    end
    while (cycle < cleared + longint'(c.stop_clocks)) @(posedge clk);

    // restart and its settle
    ver_read(REG_STATUS, word);
    stopping = word[1];
    if (restart_probe_settle_grants(name) == 0) restart_prompt_grants();

    // The held rounds lead their read targets along the kept rate by the clocks
    // between passes, so a window may also move a code by that rate's advance
    // over one round.
    restart_probe_held_limit = PROBE_HELD_MOVE +
        $rtoi($ceil(((c.pre_rd < 0.0) ? -c.pre_rd : c.pre_rd) * TRACK_RATE *
                    real'(max_int(restart_probe_settle_grants(name), PROBE_PROMPT_ROUND))));
    for (int r = 0; r < RANKS; r++) restart_probe_count_first[r] = 0;
    restart_probe_settle_reads = 0;
    restart_probe_held_windows = 0;
    restart_probe_held_worst = 0;
    restart_probe_settle_on = 1;
    hold_restart(what, settled, restart_clocks);
    restart_probe_settle_on = 0;
    track_controller(restart_probe_track_grants(name));
    if (!hold_first_done) tb_error($sformatf("%s: no training window ended during the restart", what));
    if (restart_probe_held_windows == 0)
      tb_error($sformatf("%s: no settle window in the rounds that hold the rate", what));
    counts = "";
    for (int r = 0; r < RANKS; r++) begin
      if (restart_probe_count_first[r] == 0 || last_counts[r] == 0)
        counts = {counts, $sformatf(" rank %0d unknown", r)};
      else
        counts = {counts, $sformatf(" rank %0d %0d", r, restart_probe_count_first[r] - last_counts[r])};
    end

    // tracking after the hand-off
    hold_track_after(what, settled, read_worst, write_worst, over,
                     restart_probe_recover_clocks(restart_probe_track_grants(name)));
    rest_misses = 0;
    rest_worst = 0.0;
    if (write_resting) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          if (chan.dead[r][l]) continue;
          rest_worst = worse(rest_worst, track_write_worst[r][l]);
          if (real_abs(track_write_worst[r][l]) <= PROBE_WRITE_REST) continue;
          rest_misses++;
          if (rest_misses <= 8)
            tb_error($sformatf("%s rank %0d lane %0d: write error %0.2f at clock %0d with the drift at rest, limit %0.1f",
                               what, r, l, track_write_worst[r][l], track_write_when[r][l],
                               PROBE_WRITE_REST));
        end
      end
    end
    if (resting) begin
      span = $sformatf("for %0d clocks", c.moving);
    end else begin
      restart_probe_drift(0.0, 0.0);
      span = "on through the check";
    end
    rest = "";
    if (write_resting)
      rest = $sformatf(", write %0.2f at rest, %0d over %0.1f", rest_worst, rest_misses,
                       PROBE_WRITE_REST);
    total_over = over + rest_misses;
    summary = {summary, $sformatf(" drift %s %s, TRK_EN set %0s, first count after the stop about%s clocks after the last one before it, settle %0d clocks, %0s, %0d settle windows holding the rate with moves up to %0d, first settle window moved read codes by %0.2f (rank 0) and %0.2f (rank %0d) on average, then read %0.2f write %0.2f (%0d over%s);",
                                  restart_probe_rates(c.stop_rd, c.stop_wr), span,
                                  stopping ? "while STATUS.TRACKING was still 1" : "after the stop",
                                  counts, restart_clocks,
                                  settled ? "SETTLE_OK" : "settle reported", restart_probe_held_windows,
                                  restart_probe_held_worst, hold_first_move[0], hold_first_move[RANKS-1],
                                  RANKS - 1, read_worst, write_worst, over, rest)};
  endtask

  task automatic t_track_restart_probe(string name);
    string summary;
    string text;
    longint clocks;
    longint stop_clocks;
    int over;
    int total_over;

    restart_probe_channel();
    max_cycles = 3_000_000;
    ver_backpressure();
    track_setup(.rounds(16));
    track_start_watch();
    hold_eye_name = name;
    hold_start_watch();
    restart_probe_start_watch();
    track_train(name, clocks);
    track_controller(restart_probe_track_grants(name));
    hold_eye_on = 1;
    summary = "";
    total_over = 0;
    for (int c = 0; c < PROBE_CASES; c++) begin
      restart_probe_one(name, c, text, over);
      summary = {summary, text};
      total_over += over;
    end
    hold_eye_on = 0;
    track_stop(name, stop_clocks);
    ver_note = $sformatf("settle grants every %0d clocks (0 prompt), tracking grants every %0d, jitter 3, eyes %0.2f to %0.2f UI, recovery allowed %0d clocks:%s %0d lanes over in all, worst eye use read %0.2f write %0.2f of the half-width, %0d samples of %0d lanes out of an eye, %0d held-rate moves over %0d, %s",
                         restart_probe_settle_grants(name), restart_probe_track_grants(name), PROBE_EYE_MIN,
                         PROBE_EYE_MAX, restart_probe_recover_clocks(restart_probe_track_grants(name)), summary,
                         total_over, hold_eye_read_worst, hold_eye_write_worst, hold_eye_misses,
                         hold_eye_lanes, restart_probe_held_misses, restart_probe_held_limit, track_age_text());
  endtask
