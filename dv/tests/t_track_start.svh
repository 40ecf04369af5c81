  localparam int START_SHIFT = 6;
  localparam int START_OBSERVE = 64_000;
  localparam int START_VOTES_OBSERVE = 24_000;
  localparam int START_VOTES_READS = 16;
  localparam int START_PRINTS = 8;

  // Eyes of 30.1 steps with 3 steps of jitter pass every read within 12 steps
  // of the centre and almost never 13 steps out, so the read eye centres
  // almost every lane exactly.
  localparam real START_EYE = 30.1;

  // The last sweep code lies 6 to 10 steps off the centre of the next eye up,
  // so reads of the sweep's end give saturated votes.
  localparam int START_TOP_OFFSET = 6;

  localparam int REJECT_AFTER = 60_000;
  localparam int REJECT_OBSERVE = 80_000;
  localparam int REJECT_HEADROOM = 60;
  localparam int REJECT_COUNT = 0;

  // read codes at every tracking window, from the ports and the channel
  string start_name = "";
  bit start_running = 0;
  bit start_on = 0;
  int start_windows = 0;
  int start_moves = 0;
  int start_over = 0;
  int start_wide = 0;
  int start_away = 0;
  int start_sitting = 0;
  int start_prints = 0;
  real start_worst = 0.0;
  longint unsigned start_worst_when = 0;
  longint unsigned start_first_move = 0;
  int start_first_away = 0;
  int start_first_toward = 0;
  int start_snap[RANKS][LANES];
  bit start_sits[RANKS][LANES];

  function automatic int start_centre_code(int rank, int lane);
    return $rtoi($floor(track_read_expected(rank, lane) + 0.5));
  endfunction

  function automatic void start_clear();
    start_windows = 0;
    start_moves = 0;
    start_over = 0;
    start_wide = 0;
    start_away = 0;
    start_sitting = 0;
    start_prints = 0;
    start_worst = 0.0;
    start_worst_when = 0;
    start_first_move = 0;
    start_first_away = 0;
    start_first_toward = 0;
  endfunction

  // A lane sits on its centre when its code and every code of its group lie on
  // their centres, so that the group's rate takes no lead from other lanes.
  function automatic void start_open();
    bit group_sits;
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_sits = 1;
        for (int b = 0; b < GROUP_BITS; b++) begin
          int lane;
          lane = g * GROUP_BITS + b;
          start_snap[r][lane] = port_rd(r, lane);
          if (chan.dead[r][lane] || port_rd(r, lane) != start_centre_code(r, lane)) group_sits = 0;
        end
        for (int b = 0; b < GROUP_BITS; b++) start_sits[r][g*GROUP_BITS+b] = group_sits;
      end
    end
  endfunction

  // The first window that moves a read code applies the first measurements
  // after the initialisation, so a lane that sat on its centre may move one
  // step by noise but never two.
  function automatic void start_close();
    real error;
    real was;
    bit first;
    start_windows++;
    first = 0;
    if (start_first_move == 0) begin
      for (int r = 0; r < RANKS; r++)
        for (int l = 0; l < LANES; l++) if (port_rd(r, l) != start_snap[r][l]) first = 1;
      if (first) start_first_move = cycle;
    end

    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (chan.dead[r][l]) continue;
        error = track_read_error(r, l);
        if (real_abs(error) > real_abs(start_worst)) begin
          start_worst = error;
          start_worst_when = cycle;
        end
        if (real_abs(error) > real'(READ_TOLERANCE)) start_wide++;
        if (real_abs(error) > real'(TRACK_TOLERANCE)) begin
          start_over++;
          start_prints++;
          if (start_prints <= START_PRINTS)
            tb_error($sformatf("%s: tracking window ending at clock %0d left rank %0d lane %0d at read code %0d, channel centre %0.2f, limit %0d",
                               start_name, cycle, r, l, port_rd(r, l), track_read_expected(r, l),
                               TRACK_TOLERANCE));
        end
        if (!first) continue;
        if (start_sits[r][l]) start_sitting++;
        if (port_rd(r, l) == start_snap[r][l]) continue;
        was = real_abs(real'(start_snap[r][l]) - track_read_expected(r, l));
        if (real_abs(error) > was) start_first_away++;
        if (real_abs(error) < was) start_first_toward++;
        if (start_sits[r][l] && real_abs(error) >= 2.0) begin
          start_away++;
          start_prints++;
          if (start_prints <= START_PRINTS)
            tb_error($sformatf("%s: first tracking window to move a code, ending at clock %0d, moved rank %0d lane %0d from read code %0d, on its centre %0.2f as was every lane of its group, to %0d",
                               start_name, cycle, r, l, start_snap[r][l],
                               track_read_expected(r, l), port_rd(r, l)));
        end
      end
    end
  endfunction

  task automatic start_watch();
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
      if (window_q && !(phyupd_req && phyupd_ack) && tracking_q && start_on) start_close();
      if (phyupd_req && phyupd_ack && !window_q) begin
        tracking_q = (phyupd_type == 2'd1);
        if (tracking_q && start_on) start_open();
      end
      window_q = phyupd_req && phyupd_ack;
    end
  endtask

  function automatic void start_start_watch();
    start_clear();
    if (start_running) return;
    start_running = 1;
    fork
      start_watch();
    join_none
  endfunction

  // Runs one program on every rank and returns once STATUS.BUSY has fallen.
  // Controller traffic for tracking starts as the last step ends, so that
  // training runs without it as in the other tracking tests.
  task automatic start_program(string what, gly_step_list_t steps, bit settle, bit track,
                               output longint clocks);
    ver_program(steps);
    ver_load_cfg();
    ver_snapshot_codes();
    ver_write(REG_IRQ_STATUS, 32'h1FF);
    track_ctrl(ALL_RANKS, settle, track, 1);
    run_start_cycle = cycle;
    while (ver_busy_rise_cycle < run_start_cycle) @(posedge clk);
    while (ver_step_end_cycles.size() < steps.size() * RANKS && dut.evt.busy) @(posedge clk);
    if (track) track_controller(0);
    ver_wait_idle(RUN_LIMIT, clocks);
    for (int e = 0; e < steps.size(); e++) level_expect_all(e, SST_OK, what);
    ver_expect_irq(0, 1, $sformatf("%s PROG_DONE", what));
  endtask

  // Tracking without settle and without a baseline, checked at every window.
  // Write codes must not move, because no rank has a write loop.
  task automatic start_observe(string what, int clocks, output int write_moved,
                               output real start_read);
    bit [31:0] word;
    int frozen_wr[RANKS][LANES];
    longint unsigned began;
    ver_read(REG_STATUS, word);
    if (word[0] || !word[1])
      tb_error($sformatf("%s: STATUS 0x%08h after the program, expected tracking", what, word));
    began = cycle;
    ver_read(REG_TRK_STATUS, word);
    if (word[1:0] != 2'd3 || word[7:4] != 4'h0)
      tb_error($sformatf("%s: TRK_STATUS 0x%08h, expected state 3 and no baseline", what, word));
    start_read = 0.0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        frozen_wr[r][l] = port_wr(r, l);
        if (!chan.dead[r][l]) start_read = worse(start_read, track_read_error(r, l));
      end
    end

    while (cycle < began + longint'(clocks)) @(posedge clk);
    start_on = 0;
    write_moved = 0;
    for (int r = 0; r < RANKS; r++)
      for (int l = 0; l < LANES; l++) if (port_wr(r, l) != frozen_wr[r][l]) write_moved++;
    if (write_moved > 0)
      tb_error($sformatf("%s: %0d write codes moved while tracking without a baseline", what,
                         write_moved));
    if (start_first_move == 0)
      tb_error($sformatf("%s: no tracking window moved a read code in %0d clocks", what, clocks));
    else if (start_sitting == 0)
      tb_error($sformatf("%s: no lane sat with its group on its centre as the first window to move a code opened",
                         what));
  endtask

  function automatic string start_text(real start_read, int write_moved);
    return $sformatf("read error %0.2f at the start of tracking, first window to move a code ended at clock %0d with %0d lanes sitting with their group on the centre as it opened, %0d codes moved away from the centre (%0d of those lanes by two steps) and %0d toward it, %0d tracking windows, worst read error %0.2f at clock %0d, %0d lane windows over %0d steps and %0d over %0d, %0d write codes moved",
                     start_read, start_first_move, start_sitting, start_first_away, start_away,
                     start_first_toward, start_windows, start_worst, start_worst_when, start_wide,
                     READ_TOLERANCE, start_over, TRACK_TOLERANCE, write_moved);
  endfunction

  // Settle ends a program that leaves tracking off. The centres then move and a
  // second program retrains the read eye and starts tracking without settle.
  task automatic t_track_start_after_settle(string name, int direction);
    gly_step_list_t steps;
    bit [31:0] word;
    longint clocks;
    longint retrain_clocks;
    longint stop_clocks;
    int write_moved;
    real start_read;

    start_name = name;
    track_channel(40, 3, 0, direction);
    ver_backpressure();
    track_setup();
    track_start_watch();
    start_start_watch();
    steps = '{STEP_TABLE, STEP_READ_EYE};

    // settle on, tracking off
    start_program({name, " first program"}, steps, 1, 0, clocks);
    ver_read(REG_STATUS, word);
    if (word[1]) tb_error($sformatf("%s: STATUS 0x%08h, tracking after a program without TRK_EN", name, word));
    ver_read(REG_TRK_STATUS, word);
    if (word[1:0] != 2'd0 || !word[2] || word[15:8] != 8'd16)
      tb_error($sformatf("%s: TRK_STATUS 0x%08h after the first program, expected idle after 16 settled rounds",
                         name, word));
    ver_expect_irq(1, 0, $sformatf("%s settle ITEM_FAIL", name));

    chan.drift_base_rd = real'(direction * START_SHIFT);

    // read eye again, tracking on, settle off
    start_on = 1;
    start_program({name, " second program"}, steps, 0, 1, retrain_clocks);
    start_observe(name, START_OBSERVE, write_moved, start_read);
    track_stop(name, stop_clocks);
    ver_note = $sformatf("read centres moved %0d steps between the programs, %s, programs of %0d and %0d clocks",
                         direction * START_SHIFT, start_text(start_read, write_moved), clocks,
                         retrain_clocks);
  endtask

  // Read eye of exact centres whose sweep ends in saturated votes of the next eye
  // up, then tracking without settle. Every lane of a group sits on the same side.
  function automatic void start_vote_channel();
    int offset;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        offset = START_TOP_OFFSET + l % 5;
        if ((l / GROUP_BITS) % 2 == 1) offset = -offset;
        chan.dead[r][l] = 0;
        chan.rd_vref_best[r][l] = 64;
        chan.rd_width_max[r][l] = START_EYE;
        chan.rd_skew[r][l] = CODE_TOP - UNIT - offset - chan.centre;
      end
    end
  endfunction

  task automatic t_track_start_no_settle_votes(string name);
    gly_step_list_t steps;
    bit [31:0] word;
    longint clocks;
    longint stop_clocks;
    int write_moved;
    real start_read;

    start_name = name;
    track_channel(40, 3);
    start_vote_channel();
    ver_backpressure();
    track_setup();
    ver_read(REG_TRAFFIC, word);
    word[5:0] = 6'(START_VOTES_READS);
    ver_write(REG_TRAFFIC, word);
    track_start_watch();
    start_start_watch();
    steps = '{STEP_TABLE, STEP_READ_EYE};

    start_on = 1;
    start_program(name, steps, 0, 1, clocks);
    start_observe(name, START_VOTES_OBSERVE, write_moved, start_read);
    track_stop(name, stop_clocks);
    ver_note = $sformatf("%0d reads per pass in the read eye, %s, program of %0d clocks",
                         START_VOTES_READS, start_text(start_read, write_moved), clocks);
  endtask

  // One set of rank 0 counts that fails OSC_BOUND in every group, under the
  // write ramp on the grant grid. The oscillator count falls as the write path
  // slows here, which the negative gain turns back into steps.
  task automatic t_track_osc_reject_ramp(string name);
    bit [31:0] word;
    longint clocks;
    longint stop_clocks;
    longint unsigned handoff;
    longint unsigned waited;
    longint unsigned latched;
    real before_read;
    real before_write;
    real after_read;
    real after_write;
    int before_over;
    int after_over;
    int base_count[GROUPS];
    bit reported;

    track_channel(REJECT_HEADROOM, 3);
    chan.osc_per_step = -chan.osc_per_step;
    ver_backpressure();
    track_setup();
    ver_write(REG_TRK_GAIN, 32'(16'(-TRACK_GAIN)));
    track_start_watch();
    track_train(name, clocks);

    // the ramp and the grid from hand-off
    handoff = cycle;
    for (int g = 0; g < GROUPS; g++) begin
      base_count[g] = chan.osc_count(0, g, handoff);
      if (abs_int(REJECT_COUNT - base_count[g]) <= TRACK_OSC_BOUND)
        tb_error($sformatf("%s: count %0d of group %0d lies within OSC_BOUND of its baseline %0d",
                           name, REJECT_COUNT, g, base_count[g]));
    end
    ramp_grid(handoff + longint'(RAMP_GRID / 2));
    track_ramp(0.0, TRACK_RATE);
    track_clear();
    track_sampling = 1;
    while (cycle < handoff + longint'(REJECT_AFTER)) @(posedge clk);
    track_sampling = 0;
    track_report({name, " before the rejected counts"}, TRACK_TOLERANCE, before_read, before_write,
                 before_over);
    ver_read(REG_TRK_STATUS, word);
    if (word[3]) tb_error($sformatf("%s: TRK_STATUS 0x%08h, OSC_REJECT before the bad counts", name, word));
    ver_expect_irq(1, 0, $sformatf("%s ITEM_FAIL before the bad counts", name));

    // every group of the next rank 0 measurement
    track_clear();
    track_sampling = 1;
    chan.osc_fault_group = -1;
    chan.osc_fault_count = REJECT_COUNT;
    chan.osc_fault_rank = 0;
    waited = 0;
    while (chan.osc_fault_rank >= 0 && waited < longint'(4 * TRACK_OSC_PERIOD)) begin
      @(posedge clk);
      waited++;
    end
    latched = chan.osc_fault_cycle;
    if (chan.osc_fault_rank >= 0) begin
      tb_error($sformatf("%s: the bad counts were never latched", name));
      chan.osc_fault_rank = -1;
      latched = cycle;
    end

    // reported within a period of the latch
    while (cycle < latched + longint'(TRACK_OSC_PERIOD)) @(posedge clk);
    ver_read(REG_TRK_STATUS, word);
    reported = word[3];
    if (!word[3]) tb_error($sformatf("%s: TRK_STATUS 0x%08h, OSC_REJECT clear after the bad counts", name, word));
    ver_expect_irq(1, 1, $sformatf("%s ITEM_FAIL after the bad counts", name));

    while (cycle < latched + longint'(REJECT_OBSERVE)) @(posedge clk);
    track_sampling = 0;
    track_report(name, TRACK_TOLERANCE, after_read, after_write, after_over);
    track_profile(name);
    track_stop(name, stop_clocks);
    ver_note = $sformatf("write ramp of one step per 4,000 clocks with grants every %0d clocks from hand-off, TRK_GAIN %0d against %0.1f counts per step, count %0d in every group of rank 0 latched at clock %0d (%0d clocks after hand-off), OSC_REJECT %0d, worst write error %0.2f before (read %0.2f, %0d over) and %0.2f in the %0d clocks after (read %0.2f, limit %0d, %0d over), %s",
                         RAMP_GRID, -TRACK_GAIN, chan.osc_per_step, REJECT_COUNT, latched,
                         latched - handoff, reported, before_write, before_read, before_over,
                         after_write, REJECT_OBSERVE, after_read, TRACK_TOLERANCE, after_over,
                         track_age_text());
  endtask
