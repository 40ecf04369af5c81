  localparam int HANDOFF_ENTRIES = 6;
  localparam int HANDOFF_ROUNDS = 16;
  localparam int HANDOFF_SHIFT_LOW = 2;
  localparam int HANDOFF_SHIFT_HIGH = 4;
  localparam int HANDOFF_ROUND_READS = 64;
  localparam int HANDOFF_WINDOWS = 2;
  localparam int HANDOFF_TRACK_CLOCKS = 40_000;
  localparam int HANDOFF_IDLE_CLOCKS = 256;
  localparam int HANDOFF_TABLE_WAIT = 96;

  typedef struct {
    int rd[RANKS][LANES];
    int wr[RANKS][LANES];
    int re[RANKS][GROUPS];
    int wdqs[RANKS][GROUPS];
    int vref[RANKS][GROUPS];
  } handoff_codes_t;

  // clocks of one oscillator measurement's count reads
  typedef struct {
    longint unsigned shown;
    longint unsigned taken;
    longint unsigned last;
  } handoff_osc_t;

  // settle commands, from the last step's end to hand-off
  bit handoff_recording = 0;
  bit handoff_watch_running = 0;
  int handoff_reads[$];
  int handoff_osc_runs[RANKS];
  int handoff_ups[RANKS][LANES];
  int handoff_downs[RANKS][LANES];
  int handoff_last_rd[RANKS][LANES];
  longint unsigned handoff_first_up[RANKS][LANES];
  longint unsigned handoff_first_down[RANKS][LANES];
  longint unsigned handoff_windows[$];
  longint unsigned handoff_from;
  int handoff_shifts[RANKS][LANES];
  handoff_osc_t handoff_osc[RANKS][$];
  handoff_osc_t handoff_osc_open[RANKS];
  int handoff_osc_settled[RANKS];
  bit handoff_osc_shown[RANKS];

  function automatic void handoff_take(output handoff_codes_t codes);
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        codes.rd[r][l] = port_rd(r, l);
        codes.wr[r][l] = port_wr(r, l);
      end
      for (int g = 0; g < GROUPS; g++) begin
        codes.re[r][g] = port_re(r, g);
        codes.wdqs[r][g] = port_wdqs(r, g);
        codes.vref[r][g] = port_vref(r, g);
      end
    end
  endfunction

  // read code moves of every lane during settle
  function automatic void handoff_moves();
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (port_rd(r, l) > handoff_last_rd[r][l] && handoff_ups[r][l]++ == 0)
          handoff_first_up[r][l] = cycle - handoff_from;
        if (port_rd(r, l) < handoff_last_rd[r][l] && handoff_downs[r][l]++ == 0)
          handoff_first_down[r][l] = cycle - handoff_from;
        handoff_last_rd[r][l] = port_rd(r, l);
      end
    end
  endfunction

  function automatic void handoff_osc_read();
    int rank;
    rank = int'(cmd_rank);
    if (!cmd_valid || cmd_type != CMD_MRR || rank >= RANKS) return;
    if (int'(cmd_mr_addr) == MR_OSC_LSB) begin
      if (!handoff_osc_shown[rank]) handoff_osc_open[rank].shown = cycle;
      handoff_osc_shown[rank] = 1;
      if (cmd_ready) handoff_osc_open[rank].taken = cycle;
    end else if (int'(cmd_mr_addr) == MR_OSC_MSB && cmd_ready) begin
      handoff_osc_open[rank].last = cycle;
      handoff_osc[rank].push_back(handoff_osc_open[rank]);
      handoff_osc_shown[rank] = 0;
    end
  endfunction

  task automatic handoff_watch();
    bit window_q;
    window_q = 0;
    forever begin
      @(posedge clk);
      if (handoff_recording) handoff_moves();
      if (handoff_recording && phyupd_req && phyupd_ack && !window_q)
        handoff_windows.push_back(cycle - handoff_from);
      window_q = phyupd_req && phyupd_ack;
      handoff_osc_read();
      if (!handoff_recording || !(cmd_valid && cmd_ready) || int'(cmd_rank) >= RANKS) continue;
      if (ver_cfg.pat_rd ? cmd_type == CMD_RD
                         : cmd_type == CMD_MRR && int'(cmd_mr_addr) == ver_cfg.pat_mra)
        handoff_reads.push_back(int'(cmd_rank));
      if (cmd_type == CMD_MRW && int'(cmd_mr_addr) == MR_OSC_RUN) handoff_osc_runs[cmd_rank]++;
    end
  endtask

  function automatic void handoff_start_watch();
    handoff_reads.delete();
    handoff_windows.delete();
    for (int r = 0; r < RANKS; r++) begin
      handoff_osc_runs[r] = 0;
      handoff_osc[r].delete();
      handoff_osc_shown[r] = 0;
      for (int l = 0; l < LANES; l++) begin
        handoff_ups[r][l] = 0;
        handoff_downs[r][l] = 0;
        handoff_shifts[r][l] = 0;
        handoff_first_up[r][l] = 0;
        handoff_first_down[r][l] = 0;
      end
    end
    if (handoff_watch_running) return;
    handoff_watch_running = 1;
    fork
      handoff_watch();
    join_none
  endfunction

  // Settle reads come in rounds. Each round gives the ranks passes of
  // TRAFFIC.N reads in turn from the lowest until each has had 64, and each
  // rank with a baseline is measured twice. Every rank here has a baseline
  // (checked below), so the reads of one more round follow each of the two
  // measurement sets.
  function automatic void handoff_check_rounds(string what, int rounds);
    int index;
    int pass_reads;
    int passes;
    int batches;
    index = 0;
    pass_reads = (ver_cfg.n_reads == 0) ? 1 : ver_cfg.n_reads;
    passes = (HANDOFF_ROUND_READS + pass_reads - 1) / pass_reads;
    batches = rounds + 2;
    if (handoff_reads.size() != batches * RANKS * passes * pass_reads)
      tb_error($sformatf("%s: %0d settle reads in %0d rounds and two more, expected %0d per rank and round",
                         what, handoff_reads.size(), rounds, passes * pass_reads));
    for (int round = 0; round < batches; round++) begin
      for (int p = 0; p < passes; p++) begin
        for (int r = 0; r < RANKS; r++) begin
          for (int i = 0; i < pass_reads && index < handoff_reads.size(); i++) begin
            if (handoff_reads[index] != r) begin
              tb_error($sformatf("%s: settle read %0d of round %0d went to rank %0d, rank %0d was due",
                                 what, index, round, handoff_reads[index], r));
              return;
            end
            index++;
          end
        end
      end
    end
    for (int r = 0; r < RANKS; r++) begin
      if (handoff_osc_runs[r] != 2)
        tb_error($sformatf("%s: rank %0d measured %0d times in settle, expected 2", what, r,
                           handoff_osc_runs[r]));
    end
  endfunction

  // Every group of every rank moves by a few steps, the write side as its
  // oscillator sees it.
  function automatic void handoff_shift(gly_rng pick);
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        chan.wr_shift[r][g] = pick.range(HANDOFF_SHIFT_LOW, HANDOFF_SHIFT_HIGH)
            * (pick.chance(50) ? 1 : -1);
      end
      for (int l = 0; l < LANES; l++) begin
        handoff_shifts[r][l] = pick.range(HANDOFF_SHIFT_LOW, HANDOFF_SHIFT_HIGH)
            * (pick.chance(50) ? 1 : -1);
        chan.rd_skew[r][l] += handoff_shifts[r][l];
      end
    end
  endfunction

  function automatic int clamp_code(int code);
    if (code < 0) return 0;
    if (code > CODE_TOP) return CODE_TOP;
    return code;
  endfunction

  // The write loop from the rank's last three measurements, the baseline and the
  // two of settle. The start of the read range that age counts from lies between
  // the first count read's presentation and its acceptance, so the step is given
  // as a range.
  function automatic void handoff_write_step(string what, int rank, int count_before,
                                             int count_now, output int low, output int high,
                                             output longint since_baseline, output longint rate);
    int size;
    int swap;
    longint unsigned done[3];
    longint age_low;
    longint age_high;
    handoff_osc_t last;
    size = handoff_osc_settled[rank];
    low = 0;
    high = 0;
    since_baseline = 0;
    rate = 0;
    if (size < 3) begin
      tb_error($sformatf("%s: rank %0d has %0d oscillator measurements, expected a baseline and two in settle",
                         what, rank, size));
      return;
    end
    for (int i = 0; i < 3; i++)
      done[i] = handoff_osc[rank][size - 3 + i].last + longint'(track_latency[rank] / BEATS + 3);
    since_baseline = longint'(done[1] - done[0]);
    rate = gly_ref_pkg::osc_rate(0, count_now, count_before, longint'(done[1] - done[0]),
                                 TRACK_KI_SHIFT);
    rate = gly_ref_pkg::osc_rate(rate, count_now, count_now, longint'(done[2] - done[1]),
                                 TRACK_KI_SHIFT);
    last = handoff_osc[rank][size - 1];
    age_low = longint'(TRACK_OSC_WAIT / 2) + longint'(done[2] - last.taken);
    age_high = longint'(TRACK_OSC_WAIT / 2) + longint'(done[2] - last.shown) + 2;
    low = gly_ref_pkg::osc_write_step(count_now, count_before, rate, age_low, TRACK_GAIN, FINE_W);
    high = gly_ref_pkg::osc_write_step(count_now, count_before, rate, age_high, TRACK_GAIN, FINE_W);
    if (low > high) begin
      swap = low;
      low = high;
      high = swap;
    end
  endfunction

  // training of both ranks, settle after a shift of the channel, then tracking
  task automatic t_settle(string name, bit shifted);
    gly_rng pick;
    handoff_codes_t trained;
    handoff_codes_t handed;
    int count_before[RANKS][GROUPS];
    int expected_low;
    int expected_high;
    int step_low;
    int step_high;
    int steps_open;
    longint since_baseline;
    longint write_rate;
    int rounds;
    int misses;
    int wrong_moves;
    int windows;
    longint unsigned settle_start;
    longint unsigned handoff;
    bit [31:0] word;
    bit window_q;
    string window_list;
    real error;
    real read_worst;
    real write_channel_worst;
    real tracked_read;
    real tracked_write;
    int write_worst;
    int over;
    longint stop_clocks;

    pick = new(longint'(seed) * 31 + 7);
    track_channel(40, 3, 1);
    max_cycles = 4_000_000;
    ver_backpressure();
    track_start_watch();
    handoff_start_watch();
    target_program(4, 3);
    track_params(.rounds(HANDOFF_ROUNDS));
    ver_load_cfg();
    track_expect_latency(name);
    ver_snapshot_codes();
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    track_ctrl(ALL_RANKS, 1, 1, 1);
    run_start_cycle = cycle;
    wait (dut.evt.busy);

    // shift between the last write eye and settle
    while (ver_step_end_cycles.size() < HANDOFF_ENTRIES * RANKS && dut.evt.busy) @(posedge clk);
    handoff_take(trained);
    for (int r = 0; r < RANKS; r++)
      for (int l = 0; l < LANES; l++) handoff_last_rd[r][l] = trained.rd[r][l];
    for (int r = 0; r < RANKS; r++)
      for (int g = 0; g < GROUPS; g++) count_before[r][g] = chan.osc_count(r, g, cycle);
    if (shifted) handoff_shift(pick);
    settle_start = cycle;
    handoff_from = cycle;
    handoff_recording = 1;
    while (dut.evt.busy && cycle - run_start_cycle < longint'(RUN_LIMIT)) @(posedge clk);
    handoff_recording = 0;
    handoff = cycle;
    handoff_take(handed);

    // Tracking measures rank 0 as soon as it starts, so the write step is taken
    // from the measurements made up to hand-off.
    for (int r = 0; r < RANKS; r++) handoff_osc_settled[r] = handoff_osc[r].size();
    if (dut.evt.busy) tb_error($sformatf("%s: no hand-off within %0d clocks", name, RUN_LIMIT));

    // hand-off report
    for (int e = 0; e < HANDOFF_ENTRIES; e++) level_expect_all(e, SST_OK, name);
    track_expect_handoff(name);
    ver_expect_irq(0, 1, $sformatf("%s PROG_DONE", name));
    ver_read(REG_TRK_STATUS, word);
    rounds = int'(word[15:8]);
    if (rounds != HANDOFF_ROUNDS)
      tb_error($sformatf("%s: TRK_STATUS 0x%08h, %0d settle rounds, SETTLE_CFG.ROUNDS %0d", name,
                         word, rounds, HANDOFF_ROUNDS));
    handoff_check_rounds(name, rounds);
    window_list = "";
    foreach (handoff_windows[i]) window_list = {window_list, $sformatf(" %0d", handoff_windows[i])};
    $display("%s: settle windows at clocks%s after the last step", name, window_list);
    track_handoff_refs(name, HANDOFF_ENTRIES);

    // Read codes within the centring target, each moved one step per round at most.
    // Without drift a code that starts within a step of the centre may still end
    // anywhere inside the target, because its phase keeps the loop's noise and its
    // target rounds toward the rate that settle learned from that noise.
    misses = 0;
    wrong_moves = 0;
    read_worst = 0.0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        error = real'(handed.rd[r][l]) - track_read_expected(r, l);
        read_worst = worse(read_worst, error);
        if (real_abs(error) > real'(READ_TOLERANCE)) begin
          misses++;
          tb_error($sformatf("%s rank %0d lane %0d: read code %0d at hand-off (%0d before settle, %0d moves up from clock +%0d and %0d down from +%0d), channel %0.2f after a shift of %0d",
                             name, r, l, handed.rd[r][l], trained.rd[r][l], handoff_ups[r][l],
                             handoff_first_up[r][l], handoff_downs[r][l],
                             handoff_first_down[r][l], track_read_expected(r, l),
                             handoff_shifts[r][l]));
        end
        if (abs_int(handed.rd[r][l] - trained.rd[r][l]) > rounds - 1) begin
          wrong_moves++;
          tb_error($sformatf("%s rank %0d lane %0d: read code moved %0d steps in %0d rounds", name,
                             r, l, handed.rd[r][l] - trained.rd[r][l], rounds));
        end
      end
    end

    // write codes by the oscillator correction of each group
    write_worst = 0;
    write_channel_worst = 0.0;
    steps_open = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        handoff_write_step(name, r, count_before[r][g], chan.osc_count(r, g, cycle), step_low,
                           step_high, since_baseline, write_rate);
        for (int b = 0; b < GROUP_BITS; b++) begin
          int lane;
          int miss;
          lane = g * GROUP_BITS + b;
          expected_low = clamp_code(trained.wr[r][lane] + step_low);
          expected_high = clamp_code(trained.wr[r][lane] + step_high);
          miss = 0;
          if (handed.wr[r][lane] < expected_low) miss = handed.wr[r][lane] - expected_low;
          if (handed.wr[r][lane] > expected_high) miss = handed.wr[r][lane] - expected_high;
          if (abs_int(miss) > abs_int(write_worst)) write_worst = miss;
          write_channel_worst = worse(write_channel_worst,
                                      real'(handed.wr[r][lane]) - chan.true_wr_centre(r, lane, cycle));
          if (miss != 0) begin
            misses++;
            tb_error($sformatf("%s rank %0d lane %0d: write code %0d at hand-off (%0d before settle), the oscillator step %0d to %0d gives %0d to %0d (count %0d to %0d, first settle count %0d clocks after the baseline, rate %0d)",
                               name, r, lane, handed.wr[r][lane], trained.wr[r][lane], step_low,
                               step_high, expected_low, expected_high, count_before[r][g],
                               chan.osc_count(r, g, cycle), since_baseline, write_rate));
          end
          track_write_trained[r][lane] += chan.wr_shift[r][g];
        end
        if (step_low != step_high) steps_open++;
      end
    end

    // first tracking windows, then the tracking limit
    track_controller(TRACK_GRANT_PERIOD);
    windows = 0;
    window_q = 0;
    while (windows < HANDOFF_WINDOWS && cycle - handoff < longint'(4 * TRACK_GRANT_PERIOD)) begin
      @(posedge clk);
      if (window_q && !(phyupd_req && phyupd_ack)) windows++;
      window_q = phyupd_req && phyupd_ack && phyupd_type == 2'd1;
    end
    if (windows < HANDOFF_WINDOWS)
      tb_error($sformatf("%s: %0d tracking windows in %0d clocks after hand-off", name, windows,
                         4 * TRACK_GRANT_PERIOD));
    track_clear();
    track_sampling = 1;
    wait_clocks(HANDOFF_TRACK_CLOCKS);
    track_span_end();
    track_report(name, TRACK_TOLERANCE, tracked_read, tracked_write, over);
    track_stop(name, stop_clocks);
    ver_note = $sformatf("%s, settle %0d clocks in %0d rounds, at hand-off read %0.2f from the channel (limit %0d), write %0d from the oscillator step (%0d groups with a step range, write %0.2f from the channel), %0d misses, %0d lanes moved faster than a step per round, then tracking read %0.2f write %0.2f (limit %0d), %0d lanes over, %0d gate and %0d oscillator spacings, %0d window types and %0d sweep reads checked",
                         shifted ? $sformatf("centres shifted by %0d to %0d steps", HANDOFF_SHIFT_LOW,
                                             HANDOFF_SHIFT_HIGH) : "no shift",
                         handoff - settle_start, rounds, read_worst, READ_TOLERANCE,
                         write_worst, steps_open, write_channel_worst, misses, wrong_moves,
                         tracked_read,
                         tracked_write, TRACK_TOLERANCE, over, dut.u_chk_order.gate_checks,
                         dut.u_chk_order.osc_checks, dut.u_chk_order.window_checks,
                         dut.u_chk_order.sweep_reads);
  endtask

  // abort runs

  // The clean-up PRE waits before the next entry, so that an abort can land
  // inside the table step.
  task automatic handoff_table_wait();
    ver_write(REG_TABLE_BASE, {16'h0, 8'(HANDOFF_TABLE_WAIT), 3'b000, 1'b0, 1'b1, 3'(CMD_PRE)});
  endtask

  task automatic handoff_expect_trained(string what);
    target_figures_t figures;
    target_check(what, figures);
    if (figures.misses > 0)
      tb_error($sformatf("%s: %0d misses, worst read %0.2f write %0.2f", what, figures.misses,
                         figures.read_worst, figures.write_worst));
    ver_expect_irq(0, 1, $sformatf("%s PROG_DONE", what));
    ver_expect_irq(4, 0, $sformatf("%s ABORTED", what));
  endtask

  task automatic handoff_train(string what, output longint clocks);
    target_program(4, 3);
    handoff_table_wait();
    ver_run(ALL_RANKS, clocks);
    handoff_expect_trained(what);
  endtask

  // ABORT with nothing running is ignored, and a full training follows as usual
  task automatic t_abort_after_reset();
    longint clocks;
    bit [31:0] word;
    int presented;
    int requested;
    int aborts;

    chan.randomize_target(1.5, 3.0, 0.35, 0.6, 3);
    chan.fb_noise = chan.jitter;
    ver_backpressure();
    reset_dut(4);
    aborts = dut.u_chk_progress.aborts;
    ver_write(REG_CTRL, {20'h0, ALL_RANKS, 8'h02});
    presented = 0;
    requested = 0;
    for (int i = 0; i < HANDOFF_IDLE_CLOCKS; i++) begin
      @(posedge clk);
      if (cmd_valid) presented++;
      if (phyupd_req) requested++;
    end
    ver_read(REG_STATUS, word);
    if (word[1:0] != 2'b00 || word[4])
      tb_error($sformatf("abort_after_reset: STATUS 0x%08h after an idle ABORT", word));
    ver_read(REG_IRQ_STATUS, word);
    if (word != 0) tb_error($sformatf("abort_after_reset: IRQ_STATUS 0x%03h after an idle ABORT", word));
    for (int r = 0; r < RANKS; r++) begin
      ver_read(REG_STEP_STATUS + 16'(4 * r), word);
      if (word != 0) tb_error($sformatf("abort_after_reset: rank %0d STEP_STATUS 0x%08h", r, word));
    end
    if (presented > 0 || requested > 0)
      tb_error($sformatf("abort_after_reset: %0d clocks with a command and %0d with a request after an idle ABORT",
                         presented, requested));
    if (dut.u_chk_progress.aborts != aborts)
      tb_error("abort_after_reset: the idle ABORT ended a step");

    handoff_train("abort_after_reset", clocks);
    ver_note = $sformatf("idle ABORT ignored, then full training of %0d ranks in %0d clocks, %0d steps checked",
                         RANKS, clocks, ver_stream.checked_steps);
  endtask

  function automatic int handoff_entry(step_type_e kind);
    case (kind)
      STEP_TABLE: return 0;
      STEP_LATENCY: return 1;
      STEP_WLVL: return 2;
      STEP_GATE: return 3;
      STEP_READ_EYE: return 4;
      default: return 5;
    endcase
  endfunction

  // commands into the step before the abort, well inside the shortest step
  function automatic int handoff_commands(gly_rng pick, step_type_e kind);
    case (kind)
      STEP_LATENCY: return pick.range(6, 400);
      STEP_WLVL: return pick.range(2, 300);
      STEP_GATE: return pick.range(6, 400);
      STEP_READ_EYE: return pick.range(6, 3000);
      STEP_WRITE_EYE: return pick.range(1, 7000);
      default: return 1;
    endcase
  endfunction

  // Codes that the aborted step sweeps go back to their values at its start at
  // the next window, every other code stays.
  function automatic void handoff_expect_code(string what, string label, int rank, int index,
                                              bit swept, int start_code, int cleaned_code,
                                              int applied_code, inout int misses);
    int expected;
    expected = swept ? start_code : cleaned_code;
    if (applied_code == expected) return;
    misses++;
    if (misses <= 8)
      tb_error($sformatf("%s: rank %0d %s %0d at %0d after the next window, expected %0d", what,
                         rank, label, index, applied_code, expected));
  endfunction

  function automatic int handoff_restore_misses(string what, int rank, step_type_e kind,
                                                handoff_codes_t start, handoff_codes_t cleaned,
                                                handoff_codes_t applied);
    int misses;
    bit own;
    misses = 0;
    for (int r = 0; r < RANKS; r++) begin
      own = r == rank;
      for (int l = 0; l < LANES; l++) begin
        handoff_expect_code(what, "read lane", r, l,
                            own && (kind == STEP_LATENCY || kind == STEP_READ_EYE),
                            start.rd[r][l], cleaned.rd[r][l], applied.rd[r][l], misses);
        handoff_expect_code(what, "write lane", r, l, own && kind == STEP_WRITE_EYE,
                            start.wr[r][l], cleaned.wr[r][l], applied.wr[r][l], misses);
      end
      for (int g = 0; g < GROUPS; g++) begin
        handoff_expect_code(what, "receive-enable group", r, g, own && kind == STEP_GATE,
                            start.re[r][g], cleaned.re[r][g], applied.re[r][g], misses);
        handoff_expect_code(what, "write DQS group", r, g, own && kind == STEP_WLVL,
                            start.wdqs[r][g], cleaned.wdqs[r][g], applied.wdqs[r][g], misses);
        handoff_expect_code(what, "Vref group", r, g, own && kind == STEP_READ_EYE,
                            start.vref[r][g], cleaned.vref[r][g], applied.vref[r][g], misses);
      end
    end
    return misses;
  endfunction

  function automatic int handoff_moved(handoff_codes_t first, handoff_codes_t second);
    int moved;
    moved = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++)
        if (first.rd[r][l] != second.rd[r][l] || first.wr[r][l] != second.wr[r][l]) moved++;
      for (int g = 0; g < GROUPS; g++) begin
        if (first.re[r][g] != second.re[r][g] || first.wdqs[r][g] != second.wdqs[r][g] ||
            first.vref[r][g] != second.vref[r][g])
          moved++;
      end
    end
    return moved;
  endfunction

  // ABORT at a random point of one step of a full program, then a full rerun
  task automatic t_abort_step(string name, step_type_e kind);
    gly_rng pick;
    handoff_codes_t start;
    handoff_codes_t cleaned;
    handoff_codes_t applied;
    longint clocks;
    longint unsigned abort_cycle;
    longint unsigned step_start;
    bit [31:0] word;
    int rank;
    int entry;
    int commands;
    int first_command;
    int expected;
    int pending;
    int misses;

    pick = new(longint'(seed) * 41 + longint'(kind));
    rank = pick.range(0, RANKS - 1);
    entry = handoff_entry(kind);
    commands = handoff_commands(pick, kind);
    chan.randomize_target(1.5, 3.0, 0.35, 0.6, 3);
    chan.fb_noise = chan.jitter;
    ver_backpressure();
    target_program(4, 3);
    handoff_table_wait();
    ver_load_cfg();
    ver_snapshot_codes();
    ver_start(ALL_RANKS);
    wait (dut.evt.busy);

    // the chosen step of the chosen rank
    while (ver_step_end_cycles.size() < rank * HANDOFF_ENTRIES + entry) @(posedge clk);
    step_start = cycle;
    handoff_take(start);
    first_command = ver_rank_commands[rank];
    if (kind == STEP_TABLE) begin
      while (ver_rank_commands[rank] == first_command) @(posedge clk);
      wait_clocks(pick.range(0, HANDOFF_TABLE_WAIT - 16));
    end else begin
      while (ver_rank_commands[rank] < first_command + commands) @(posedge clk);
    end
    if (!dut.evt.busy || int'(dut.evt.cur_step) != int'(kind))
      tb_error($sformatf("%s: step %0d not running at the ABORT", name, kind));
    ver_abort(abort_cycle);
    ver_wait_idle(RUN_LIMIT, clocks);
    handoff_take(cleaned);

    // documented outcome
    ver_check_abort_end(abort_cycle, name);
    for (int r = 0; r < RANKS; r++) begin
      for (int e = 0; e < HANDOFF_ENTRIES; e++) begin
        if (r < rank || (r == rank && e < entry)) expected = int'(SST_OK);
        else if (r == rank && e == entry) expected = int'(SST_ABORTED);
        else expected = int'(SST_NONE);
        ver_expect_status(r, e, expected, name);
      end
    end
    ver_expect_irq(4, 1, $sformatf("%s ABORTED", name));
    ver_expect_irq(3, 0, $sformatf("%s TIMEOUT", name));
    if (dut.u_chk_progress.aborts != 1)
      tb_error($sformatf("%s: %0d aborted steps seen", name, dut.u_chk_progress.aborts));
    if (training[rank] || level_mode[rank] != 2'(LEVEL_OFF))
      tb_error($sformatf("%s: rank %0d left in a training mode (pattern %0d, leveling %0d)", name,
                         rank, training[rank], level_mode[rank]));
    if (ver_row_open[rank]) tb_error($sformatf("%s: rank %0d row left open", name, rank));
    if (phyupd_req) tb_error($sformatf("%s: phyupd_req up after the program stopped", name));

    // restore at the next window
    pending = handoff_moved(start, cleaned);
    ver_read(REG_STATUS, word);
    if (kind != STEP_TABLE && pending > 0 && !word[2])
      tb_error($sformatf("%s: STATUS 0x%08h, DIRTY clear with the restore pending", name, word));
    ver_apply();
    handoff_take(applied);
    misses = handoff_restore_misses(name, rank, kind, start, cleaned, applied);
    ver_read(REG_STATUS, word);
    if (word[2]) tb_error($sformatf("%s: STATUS.DIRTY still set after the restore", name));

    // full rerun
    ver_run(ALL_RANKS, clocks);
    handoff_expect_trained($sformatf("%s rerun", name));
    ver_note = $sformatf("ABORT in step type %0d (entry %0d) of rank %0d, %0d clocks into it, %0d codes away from the step start, %0d restore misses, rerun in %0d clocks, %0d steps and %0d WAIT spacings checked",
                         kind, entry, rank, abort_cycle - step_start, pending, misses, clocks,
                         ver_stream.checked_steps, ver_stream.spacing_checks);
  endtask

  // ABORT at an early, a middle and an exit point of every step on every rank

  localparam int ABORT_EARLY = 0;
  localparam int ABORT_MIDDLE = 1;
  localparam int ABORT_EXIT = 2;
  localparam int ABORT_EXIT_START = 15;
  localparam int ABORT_EXIT_COUNT = 3;
  localparam int ABORT_MARK_MR = 60;
  localparam int ABORT_MARK_WAIT = 200;
  localparam int ABORT_VREF_COUNT = 3;
  localparam int ABORT_VREF_NOMINAL = 1;
  localparam int ABORT_CLEANUP = 4096;
  localparam int ABORT_POLL = 8;

  typedef struct {
    int cases;
    int restore_misses;
    longint longest_cleanup;
    longint clocks;
  } abort_tally_t;

  // MR60 has no function in the DRAM model, so its write only marks the exit
  // range, and its WAIT holds the range open for the ABORT.
  task automatic abort_exit_table();
    ver_write(REG_TABLE_BASE + 16'(16 * ABORT_EXIT_START),
              {8'h5A, 8'(ABORT_MARK_MR), 8'(ABORT_MARK_WAIT), 5'b0, 3'(CMD_MRW)});
    ver_write(REG_TABLE_BASE + 16'(16 * (ABORT_EXIT_START + 1)),
              {8'h00, 8'(MR_PAT_MODE), 8'h00, 5'b0, 3'(CMD_MRW)});
    ver_write(REG_TABLE_BASE + 16'(16 * (ABORT_EXIT_START + 2)),
              {8'h00, 8'(MR_LEVELING), 8'h00, 5'b0, 3'(CMD_MRW)});
  endtask

  task automatic abort_prog_entry(int index, step_type_e kind, gly_range_t entry_range,
                                  gly_range_t mid_range, gly_range_t exit_range);
    ver_write(REG_PROG_BASE + 16'(8 * index),
              {10'b0, 6'(entry_range.count), 3'b0, 5'(entry_range.start), 4'b0, 4'(kind)});
    ver_write(REG_PROG_BASE + 16'(8 * index + 4),
              {2'b0, 6'(exit_range.count), 3'b0, 5'(exit_range.start), 2'b0, 6'(mid_range.count),
               3'b0, 5'(mid_range.start)});
  endtask

  // a clean-up table step, then the step under test with the marked exit range
  task automatic abort_case_program(step_type_e kind);
    gly_step_list_t steps;
    gly_range_t exit_range;
    steps = '{STEP_TABLE};
    ver_program(steps);
    handoff_table_wait();
    abort_exit_table();
    exit_range = '{ABORT_EXIT_START, ABORT_EXIT_COUNT};
    case (kind)
      STEP_TABLE: abort_prog_entry(1, kind, range_cleanup, range_none, exit_range);
      STEP_WLVL: abort_prog_entry(1, kind, range_level_coarse, range_level_fine, exit_range);
      STEP_WRITE_EYE: abort_prog_entry(1, kind, range_none, range_none, exit_range);
      default: abort_prog_entry(1, kind, range_pattern_on, range_none, exit_range);
    endcase
  endtask

  // every code at the channel's trained value, so that each step runs as in a full program
  task automatic abort_presets();
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        ver_code_write(r, CODE_WDQS, g, chan.leveled_wdqs(r, g));
        ver_code_write(r, CODE_RE, g, chan.gate_code(r, g, GATE_FRACTION));
        ver_code_write(r, CODE_VREF, g, int'(vref_points[ABORT_VREF_NOMINAL]));
      end
      for (int l = 0; l < LANES; l++) begin
        ver_code_write(r, CODE_RD, l, $rtoi($floor(chan.true_rd_centre(r, l, cycle) + 0.5)));
        ver_code_write(r, CODE_WR, l, $rtoi($floor(chan.true_wr_centre(r, l, cycle) + 0.5)));
      end
    end
    ver_apply();
  endtask

  // commands of the step before a middle ABORT, about half of its traffic
  function automatic int abort_middle_commands(gly_rng pick, step_type_e kind);
    case (kind)
      STEP_LATENCY: return pick.range(200, 300);
      STEP_WLVL: return pick.range(250, 400);
      STEP_GATE: return pick.range(200, 300);
      STEP_READ_EYE: return pick.range(1200, 2000);
      STEP_WRITE_EYE: return pick.range(3000, 4500);
      default: return 1;
    endcase
  endfunction

  function automatic string abort_point_name(int where);
    case (where)
      ABORT_EARLY: return "early";
      ABORT_MIDDLE: return "middle";
      default: return "exit";
    endcase
  endfunction

  // every code at the ports equal to the one taken before the ABORT
  function automatic int handoff_kept_misses(string what, handoff_codes_t trained,
                                             handoff_codes_t applied);
    int misses;
    misses = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        handoff_expect_code(what, "read lane", r, l, 0, 0, trained.rd[r][l], applied.rd[r][l], misses);
        handoff_expect_code(what, "write lane", r, l, 0, 0, trained.wr[r][l], applied.wr[r][l], misses);
      end
      for (int g = 0; g < GROUPS; g++) begin
        handoff_expect_code(what, "receive-enable group", r, g, 0, 0, trained.re[r][g],
                            applied.re[r][g], misses);
        handoff_expect_code(what, "write DQS group", r, g, 0, 0, trained.wdqs[r][g],
                            applied.wdqs[r][g], misses);
        handoff_expect_code(what, "Vref group", r, g, 0, 0, trained.vref[r][g], applied.vref[r][g],
                            misses);
      end
    end
    return misses;
  endfunction

  // lane results of an eye step written, and a centred lane at its trained code
  task automatic abort_result_misses(string what, int rank, step_type_e kind,
                                     handoff_codes_t trained, output int misses);
    int left;
    int right;
    int centre;
    int status;
    int code;
    misses = 0;
    for (int l = 0; l < LANES; l++) begin
      ver_result(rank, (kind == STEP_WRITE_EYE) ? 1 : 0, l, left, right, centre, status);
      code = (kind == STEP_WRITE_EYE) ? trained.wr[rank][l] : trained.rd[rank][l];
      if (status == gly_ref_pkg::RES_FAILED) continue;
      if (status == gly_ref_pkg::RES_CENTRED && centre == code) continue;
      misses++;
      if (misses <= 8)
        tb_error($sformatf("%s: lane %0d result status %0d centre %0d, code %0d kept", what, l,
                           status, centre, code));
    end
  endtask

  // one ABORT of one step on one rank, with its outcome and restore
  task automatic abort_case(string name, int where, int rank, step_type_e kind, gly_rng pick,
                            inout abort_tally_t tally);
    handoff_codes_t start;
    handoff_codes_t cleaned;
    handoff_codes_t applied;
    handoff_codes_t trained;
    longint unsigned abort_cycle;
    longint unsigned idle_cycle;
    longint unsigned step_start;
    bit [31:0] word;
    string what;
    int first_command;
    int commands;
    int pending;
    int misses;
    int aborts;
    int trained_moves;
    int result_misses;
    bit marked;
    bit body_ended;

    what = $sformatf("%s rank %0d step %0d", name, rank, kind);
    for (int p = 0; p < VREF_POINTS; p++) vref_points[p] = 7'(58 + 6 * p);
    ver_setup(.n(4), .vref_nominal(ABORT_VREF_NOMINAL), .vref_count(ABORT_VREF_COUNT));
    level_params();
    abort_presets();
    abort_case_program(kind);
    ver_load_cfg();
    ver_snapshot_codes();
    aborts = dut.u_chk_progress.aborts;
    ver_start(4'(1 << rank));
    wait (dut.evt.busy);

    // the monitor clears the step ends of the last case at the clock after the rise
    repeat (2) @(posedge clk);

    // the step under test, entry 1
    while (ver_step_end_cycles.size() < 1) @(posedge clk);
    step_start = cycle;
    handoff_take(start);
    first_command = ver_rank_commands[rank];
    case (where)
      ABORT_EARLY: begin
        while (ver_rank_commands[rank] == first_command) @(posedge clk);
        wait_clocks(pick.range(0, 4));
      end
      ABORT_MIDDLE: begin
        if (kind == STEP_TABLE) begin
          while (ver_rank_commands[rank] == first_command) @(posedge clk);
          wait_clocks(pick.range(8, HANDOFF_TABLE_WAIT - 16));
        end else begin
          commands = abort_middle_commands(pick, kind);
          while (ver_rank_commands[rank] < first_command + commands) @(posedge clk);
        end
      end
      default: begin
        marked = 0;
        while (!marked) begin
          @(posedge clk);
          marked = cmd_valid && cmd_ready && cmd_type == CMD_MRW &&
              int'(cmd_mr_addr) == ABORT_MARK_MR && int'(cmd_rank) == rank;
        end
        wait_clocks(pick.range(1, ABORT_MARK_WAIT - 50));
      end
    endcase
    if (!dut.evt.busy || int'(dut.evt.cur_step) != int'(kind))
      tb_error($sformatf("%s: step not running at the %s ABORT", what, abort_point_name(where)));
    body_ended = where == ABORT_EXIT &&
        kind inside {STEP_WLVL, STEP_GATE, STEP_READ_EYE, STEP_WRITE_EYE};
    handoff_take(trained);
    ver_abort(abort_cycle);

    // cleanup within its bound, polled through STATUS
    do begin
      wait_clocks(ABORT_POLL);
      ver_read(REG_STATUS, word);
    end while (word[0] && cycle - abort_cycle < longint'(2 * ABORT_CLEANUP));
    idle_cycle = cycle;
    if (word[0] || word[4] || cycle - abort_cycle > longint'(ABORT_CLEANUP + 2 * ABORT_POLL + 16))
      tb_error($sformatf("%s: STATUS 0x%08h %0d clocks after the ABORT, CLEANUP_TIMEOUT %0d", what,
                         word, cycle - abort_cycle, ABORT_CLEANUP));
    if (idle_cycle - abort_cycle > tally.longest_cleanup) tally.longest_cleanup = idle_cycle - abort_cycle;
    handoff_take(cleaned);

    // specified outcome
    ver_check_abort_end(abort_cycle, what);
    if (int'(word[22:20]) != int'(SST_ABORTED))
      tb_error($sformatf("%s: STATUS.LAST_STATUS %0d, expected ABORTED", what, word[22:20]));
    for (int r = 0; r < RANKS; r++) begin
      ver_expect_status(r, 0, (r == rank) ? int'(SST_OK) : int'(SST_NONE), what);
      ver_expect_status(r, 1, (r == rank) ? int'(SST_ABORTED) : int'(SST_NONE), what);
      ver_expect_status(r, 2, int'(SST_NONE), what);
    end
    ver_expect_irq(4, 1, $sformatf("%s ABORTED", what));
    ver_expect_irq(3, 0, $sformatf("%s TIMEOUT", what));
    ver_expect_irq(5, 0, $sformatf("%s STUCK", what));
    if (dut.u_chk_progress.aborts != aborts + 1)
      tb_error($sformatf("%s: %0d aborted steps seen, expected one", what,
                         dut.u_chk_progress.aborts - aborts));
    if (training[rank] || level_mode[rank] != 2'(LEVEL_OFF))
      tb_error($sformatf("%s: rank %0d left in a training mode (pattern %0d, leveling %0d)", what,
                         rank, training[rank], level_mode[rank]));
    if (ver_row_open[rank]) tb_error($sformatf("%s: rank %0d row left open", what, rank));
    if (phyupd_req) tb_error($sformatf("%s: phyupd_req up after the program stopped", what));

    // after the body the trained codes and results stay, before it the swept codes come back
    if (body_ended) begin
      pending = handoff_moved(trained, cleaned);
      trained_moves = handoff_moved(start, trained);
      if (pending > 0 || word[2])
        tb_error($sformatf("%s: STATUS 0x%08h, %0d codes moved by the cleanup after the body", what,
                           word, pending));
      if (trained_moves == 0)
        tb_error($sformatf("%s: no code moved by the step before the ABORT", what));
      ver_apply();
      handoff_take(applied);
      misses = handoff_kept_misses(what, trained, applied);
      if (kind inside {STEP_READ_EYE, STEP_WRITE_EYE}) begin
        abort_result_misses(what, rank, kind, trained, result_misses);
        misses += result_misses;
      end
    end else begin
      pending = handoff_moved(start, cleaned);
      if (kind != STEP_TABLE && pending > 0 && !word[2])
        tb_error($sformatf("%s: STATUS 0x%08h, DIRTY clear with the restore pending", what, word));
      ver_apply();
      handoff_take(applied);
      misses = handoff_restore_misses(what, rank, kind, start, cleaned, applied);
    end
    ver_read(REG_STATUS, word);
    if (word[2]) tb_error($sformatf("%s: STATUS.DIRTY still set after the next window", what));
    if (body_ended)
      $display("%s: ABORT %0d clocks into the step, idle %0d clocks later, %0d trained codes kept, %0d misses",
               what, abort_cycle - step_start, idle_cycle - abort_cycle, trained_moves, misses);
    else
      $display("%s: ABORT %0d clocks into the step, idle %0d clocks later, %0d codes pending, %0d restore misses",
               what, abort_cycle - step_start, idle_cycle - abort_cycle, pending, misses);
    tally.cases++;
    tally.restore_misses += misses;
  endtask

  task automatic t_abort_points(string name, int where);
    gly_rng pick;
    abort_tally_t tally;
    step_type_e kinds[HANDOFF_ENTRIES];
    longint clocks;
    longint unsigned began;

    kinds = '{STEP_TABLE, STEP_LATENCY, STEP_WLVL, STEP_GATE, STEP_READ_EYE, STEP_WRITE_EYE};
    pick = new(longint'(seed) * 59 + longint'(where));
    max_cycles = 8_000_000;
    chan.randomize_target(1.5, 3.0, 0.35, 0.6, 3);
    chan.fb_noise = chan.jitter;
    chan.strict_rows = 1;
    ver_backpressure();
    tally = '{0, 0, 0, 0};
    began = cycle;
    for (int r = 0; r < RANKS; r++) begin
      foreach (kinds[k]) begin
        if (tally.cases > 0) begin
          reset_dut(16);
          wait_clocks(8);
        end
        abort_case(name, where, r, kinds[k], pick, tally);
      end
    end
    tally.clocks = longint'(cycle - began);

    // full rerun
    reset_dut(16);
    wait_clocks(8);
    handoff_train($sformatf("%s rerun", name), clocks);
    ver_note = $sformatf("%s ABORT in %0d cases (%0d steps on %0d ranks) in %0d clocks, longest cleanup %0d clocks (CLEANUP_TIMEOUT %0d), %0d restore misses, rerun in %0d clocks, %0d cleanups and %0d Vref points checked by the order checker",
                         abort_point_name(where), tally.cases, HANDOFF_ENTRIES, RANKS, tally.clocks,
                         tally.longest_cleanup, ABORT_CLEANUP, tally.restore_misses, clocks,
                         dut.u_chk_order.cleanups_checked, dut.u_chk_order.points_checked);
  endtask
