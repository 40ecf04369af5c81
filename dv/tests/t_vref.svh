  // Channel view of the Vref choice: the chosen point must be within the
  // jitter's reach of the point that the channel itself would prefer.
  task automatic ver_check_vref_channel(int rank, output int far);
    far = 0;
    for (int g = 0; g < GROUPS; g++) begin
      real best;
      real at_chosen;
      int chosen;
      bit live;
      chosen = -1;
      best = -1.0;
      at_chosen = -1.0;
      live = 0;
      for (int b = 0; b < GROUP_BITS; b++) if (!chan.dead[rank][g*GROUP_BITS+b]) live = 1;
      if (!live) continue;
      for (int p = 0; p < ver_cfg.vref_count; p++) begin
        real narrowest;
        narrowest = -1.0;
        for (int b = 0; b < GROUP_BITS; b++) begin
          int lane;
          real width;
          lane = g * GROUP_BITS + b;
          if (chan.dead[rank][lane]) continue;
          width = chan.rd_width(rank, lane, ver_cfg.vref_list[p]);
          if (narrowest < 0.0 || width < narrowest) narrowest = width;
        end
        if (narrowest > best) best = narrowest;
        if (ver_cfg.vref_list[p] == port_vref(rank, g)) begin
          chosen = p;
          at_chosen = narrowest;
        end
      end
      if (chosen < 0) begin
        tb_error($sformatf("rank %0d group %0d: Vref %0d is not in the list", rank, g, port_vref(rank, g)));
        far++;
      end else if (at_chosen < best - real'(2 * chan.jitter + 2)) begin
        tb_error($sformatf("rank %0d group %0d: chosen point %0d has a %0.1f step eye, the channel offers %0.1f",
                           rank, g, chosen, at_chosen, best));
        far++;
      end
    end
  endtask

  task automatic t_vref_2d();
    gly_step_list_t steps;
    longint clocks;
    int misses;
    int wrong;
    int far;
    int groups_failed;
    real worst;

    chan.randomize_target(1.5, 3.0, 0.35, 0.6, 3);
    ver_backpressure();
    for (int p = 0; p < 8; p++) vref_points[p] = 7'(46 + 6 * p);
    ver_setup(.n(4), .vref_nominal(3), .vref_count(8));
    steps = '{STEP_TABLE, STEP_READ_EYE};
    ver_program(steps);
    ver_run(4'b0001, clocks);

    ver_expect_status(0, 1, SST_OK, "vref_2d");
    ver_check_lanes(0, 0, chan.latency[0], misses, worst);
    ver_check_vref(0, wrong, groups_failed);
    ver_check_vref_walk(0);
    ver_check_vref_channel(0, far);
    ver_note = $sformatf("%0d of %0d groups on the predicted Vref, %0d far from the channel optimum, worst read miss %0.2f, %0d clocks",
                         GROUPS - wrong, GROUPS, far, worst, clocks);
  endtask

  task automatic t_vref_ascending();
    gly_step_list_t steps;
    longint clocks;
    int misses;
    int wrong;
    int far;
    int groups_failed;
    int closed_low;
    real worst;

    chan.randomize_target(1.0, 3.0, 0.45, 0.6, 3);
    chan.dead[0][7] = 1;
    ver_backpressure();

    // ascending list, optimum in the middle, nominal point next to it
    for (int p = 0; p < VREF_POINTS; p++) vref_points[p] = 7'(34 + 4 * p);
    ver_setup(.n(4), .vref_nominal(7), .vref_count(VREF_POINTS));
    closed_low = 0;
    for (int l = 0; l < LANES; l++) if (!chan.dead[0][l] && chan.rd_width(0, l, 34) < real'(2 * chan.jitter + 2)) closed_low++;
    if (closed_low == 0) tb_error("vref_ascending: no lane is closed at the first point");
    steps = '{STEP_TABLE, STEP_READ_EYE};
    ver_program(steps);
    ver_run(4'b0001, clocks);

    ver_expect_status(0, 1, SST_ITEM_FAIL, "vref_ascending");
    ver_check_lanes(0, 0, chan.latency[0], misses, worst);
    ver_check_vref(0, wrong, groups_failed);
    ver_check_vref_walk(0);
    ver_check_vref_channel(0, far);
    ver_note = $sformatf("%0d lanes closed at the first point, %0d lane misses, %0d Vref misses, %0d far, worst read miss %0.2f, %0d clocks",
                         closed_low, misses, wrong, far, worst, clocks);
  endtask

  task automatic t_timeout_vref();
    gly_step_list_t steps;
    longint clocks;
    longint unsigned step_start;
    longint unsigned walk_start;
    longint unsigned step_stop;
    int step_clocks;
    int walked;

    chan.randomize_target(1.0, 3.0, 0.4, 0.6, 3);
    ver_backpressure();
    for (int p = 0; p < 8; p++) vref_points[p] = 7'(46 + 6 * p);
    ver_setup(.n(4), .vref_nominal(3), .vref_count(8));
    steps = '{STEP_TABLE, STEP_READ_EYE};
    ver_program(steps);

    // a first run measures where the Vref loop lies
    ver_run(4'b0001, clocks);
    ver_expect_status(0, 1, SST_OK, "timeout_vref first run");
    if (ver_step_end_cycles.size() < 2 || ver_vref_cycles[0].size() < 2) begin
      tb_error("timeout_vref: first run shows no Vref loop");
      return;
    end
    step_start = ver_step_end_cycles[0];
    step_stop = ver_step_end_cycles[1];
    walk_start = ver_vref_cycles[0][0];
    foreach (ver_vref_cycles[0][i]) begin
      if (ver_vref_trace[0][i] != ver_cfg.vref_list[ver_cfg.vref_nominal]) begin
        walk_start = ver_vref_cycles[0][i];
        break;
      end
    end
    step_clocks = int'(walk_start - step_start) + int'(step_stop - walk_start) / 2;

    // the second run times out halfway through the loop
    ver_timeouts(step_clocks, 4096);
    ver_run(4'b0001, clocks);
    ver_expect_status(0, 1, SST_TIMEOUT, "timeout_vref");
    ver_expect_irq(3, 1, "timeout_vref TIMEOUT");
    walked = 0;
    foreach (ver_vref_trace[0][i]) if (ver_vref_trace[0][i] != ver_cfg.vref_list[ver_cfg.vref_nominal]) walked++;
    if (walked == 0) tb_error("timeout_vref: the timeout came before the Vref loop");
    ver_check_restore(0, 0, "timeout_vref");
    ver_note = $sformatf("STEP_TIMEOUT %0d, TIMEOUT %0d clocks after the step boundary, %0d Vref moves before it",
                         step_clocks, dut.u_chk_progress.last_timeout_count, walked);
  endtask

  // One lane of group 1 is closed at the nominal point and everywhere else except
  // points 2 to 5, and a second lane of the same group is dead.
  localparam int CLOSED_POINTS = 8;
  localparam int CLOSED_NOMINAL = 6;
  localparam int CLOSED_FIRST = 2;
  localparam int CLOSED_LAST = 5;
  localparam int CLOSED_LANE = GROUP_BITS + 1;
  localparam int CLOSED_DEAD_LANE = GROUP_BITS + 2;
  localparam real CLOSED_WIDTH_UI = 0.4;

  task automatic t_vref_closed_nominal();
    gly_step_list_t steps;
    longint clocks;
    bit [31:0] word;
    gly_ref_pkg::eye_point_t point;
    int group;
    int code;
    int chosen;
    int misses;
    int wrong;
    int groups_failed;
    int left;
    int right;
    int centre;
    int status;
    real worst;

    chan.randomize_target(1.5, 3.0, 0.35, 0.6, 3);
    chan.vref_curve = 0.01;
    for (int p = 0; p < CLOSED_POINTS; p++) vref_points[p] = 7'(46 + 4 * p);
    for (int p = 0; p < CLOSED_POINTS; p++) begin
      code = int'(vref_points[p]);
      chan.rd_width_at[0][CLOSED_LANE][code] =
          (p >= CLOSED_FIRST && p <= CLOSED_LAST) ? CLOSED_WIDTH_UI * real'(UNIT) : 0.0;
    end
    chan.dead[0][CLOSED_DEAD_LANE] = 1;
    group = CLOSED_LANE / GROUP_BITS;
    ver_backpressure();
    ver_setup(.n(4), .vref_nominal(CLOSED_NOMINAL), .vref_count(CLOSED_POINTS));
    steps = '{STEP_TABLE, STEP_READ_EYE};
    ver_program(steps);
    ver_run(4'b0001, clocks);

    // the dead lane fails the step, the closed lane is centred
    ver_expect_status(0, 0, SST_OK, "vref_closed_nominal");
    ver_expect_status(0, 1, SST_ITEM_FAIL, "vref_closed_nominal");
    ver_check_lanes(0, 0, chan.latency[0], misses, worst);
    ver_check_vref(0, wrong, groups_failed);
    ver_check_vref_walk(0);
    ver_result(0, 0, CLOSED_LANE, left, right, centre, status);
    if (status != gly_ref_pkg::RES_CENTRED)
      tb_error($sformatf("vref_closed_nominal: lane %0d status %0d, expected centred", CLOSED_LANE,
                         status));

    // the group can only settle where the closed lane opens
    chosen = -1;
    for (int p = 0; p < CLOSED_POINTS; p++) if (int'(vref_points[p]) == port_vref(0, group)) chosen = p;
    if (chosen < CLOSED_FIRST || chosen > CLOSED_LAST)
      tb_error($sformatf("vref_closed_nominal: group %0d Vref %0d (point %0d), the lane opens at points %0d to %0d only",
                         group, port_vref(0, group), chosen, CLOSED_FIRST, CLOSED_LAST));
    for (int p = 0; p < CLOSED_POINTS; p++) begin
      ver_read(gly_ref_pkg::eye_map_address(0, group, p), word);
      point = gly_ref_pkg::eye_point_unpack(word);
      if (point.live != GROUP_BITS - 1)
        tb_error($sformatf("vref_closed_nominal: group %0d point %0d eye map counts %0d live lanes, expected %0d",
                           group, p, point.live, GROUP_BITS - 1));
      if ((p < CLOSED_FIRST || p > CLOSED_LAST) && point.width != 0)
        tb_error($sformatf("vref_closed_nominal: group %0d point %0d eye map width %0d where the lane is closed",
                           group, p, point.width));
    end
    ver_note = $sformatf("lane %0d centred at %0d (channel %0.2f), group %0d at point %0d, %0d lane misses, %0d Vref misses, worst read miss %0.2f, %0d clocks",
                         CLOSED_LANE, centre, chan.true_rd_centre(0, CLOSED_LANE, cycle), group,
                         chosen, misses, wrong, worst, clocks);
  endtask
