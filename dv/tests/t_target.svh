  localparam int TARGET_CHANNELS = 4;
  localparam int TARGET_VREF_NOMINAL = 8;
  localparam longint TARGET_BUDGET = 1_000_000;
  localparam int TARGET_STEPS = 6;

  typedef struct {
    int latency[RANKS];
    real read_worst;
    real write_worst;
    int wdqs_worst;
    int gate_worst;
    int misses;
    longint clocks;
  } target_figures_t;

  // fresh channel per seed
  task automatic target_channel(int unsigned channel_seed);
    seed = channel_seed;
    chan = new(channel_seed, RANKS, GROUPS, GROUP_BITS, FINE_W);
    u_ctrl.chan = chan;
    u_dram.chan = chan;
    u_slice.chan = chan;
    chan.randomize_target(1.5, 3.0, 0.35, 0.6, 3);
    chan.fb_noise = chan.jitter;
  endtask

  // full program, sixteen Vref points
  task automatic target_program(int n, int passes);
    gly_step_list_t steps;
    int count;
    int nominal;

    // A shorter Vref list keeps the nominal point at the same code.
    count = VREF_POINTS;
    nominal = TARGET_VREF_NOMINAL;
    void'($value$plusargs("VREF_COUNT=%d", count));
    void'($value$plusargs("VREF_NOMINAL=%d", nominal));
    for (int p = 0; p < VREF_POINTS; p++)
      vref_points[p] = 7'(40 + 3 * (p + TARGET_VREF_NOMINAL - nominal));
    ver_setup(.n(n), .passes(passes), .vref_nominal(nominal), .vref_count(count));
    for (int r = 0; r < RANKS; r++) ver_set_latency(r, 0);
    level_params();
    steps = '{STEP_TABLE, STEP_LATENCY, STEP_WLVL, STEP_GATE, STEP_READ_EYE, STEP_WRITE_EYE};
    ver_program(steps);
  endtask

  function automatic real worse(real current, real candidate);
    return (real_abs(candidate) > real_abs(current)) ? candidate : current;
  endfunction

  // checks against channel truth
  task automatic target_check(string what, inout target_figures_t figures);
    bit [31:0] word;
    int misses;
    int wrong;
    int groups_failed;
    int worst;
    real miss;
    figures.read_worst = 0.0;
    figures.write_worst = 0.0;
    figures.wdqs_worst = 0;
    figures.gate_worst = 0;
    figures.misses = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int e = 0; e < 6; e++) ver_expect_status(r, e, int'(SST_OK), what);
      ver_read(REG_LATENCY + 16'(4 * r), word);
      figures.latency[r] = int'(word[9:0]);

      ver_check_lanes(r, 0, figures.latency[r], misses, miss);
      figures.read_worst = worse(figures.read_worst, miss);
      figures.misses += misses;
      ver_check_lanes(r, 1, figures.latency[r], misses, miss);
      figures.write_worst = worse(figures.write_worst, miss);
      figures.misses += misses;
      ver_check_vref(r, wrong, groups_failed);
      figures.misses += wrong + groups_failed;

      level_check_wdqs(r, '0, chan.fb_noise, what, misses, worst);
      if (abs_int(worst) > abs_int(figures.wdqs_worst)) figures.wdqs_worst = worst;
      figures.misses += misses;
      level_check_gate(r, GATE_FRACTION, chan.jitter, what, misses, worst);
      if (abs_int(worst) > abs_int(figures.gate_worst)) figures.gate_worst = worst;
      figures.misses += misses;
    end
  endtask

  // worst lane of one kind over every rank, from the code ports
  function automatic string target_worst_lane(int kind, target_figures_t figures);
    int worst_rank;
    int worst_lane;
    real worst;
    real miss;
    worst_rank = 0;
    worst_lane = 0;
    worst = 0.0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (chan.dead[r][l]) continue;
        miss = real'((kind == 1) ? port_wr(r, l) : port_rd(r, l)) -
            ver_expected(r, kind, l, figures.latency[r]);
        if (real_abs(miss) > real_abs(worst)) begin
          worst = miss;
          worst_rank = r;
          worst_lane = l;
        end
      end
    end
    return $sformatf("rank %0d lane %0d %0.2f", worst_rank, worst_lane, worst);
  endfunction

  function automatic string target_latencies(target_figures_t figures);
    string text;
    text = "";
    for (int r = 0; r < RANKS; r++)
      text = {text, $sformatf("%s%0d/%0d", (r == 0) ? "" : " ", figures.latency[r], chan.latency[r])};
    return text;
  endfunction

  task automatic t_centring(int part);
    target_figures_t figures;
    int unsigned first;
    int unsigned channel_seed;
    int missed;
    real read_worst;
    real write_worst;
    int wdqs_worst;
    int gate_worst;
    longint longest;

    first = 1 + TARGET_CHANNELS * part + 40 * (seed - 1);
    max_cycles = 2_000_000 * TARGET_CHANNELS + 1_000_000;
    missed = 0;
    read_worst = 0.0;
    write_worst = 0.0;
    wdqs_worst = 0;
    gate_worst = 0;
    longest = 0;
    ver_backpressure();

    for (int c = 0; c < TARGET_CHANNELS; c++) begin
      channel_seed = first + c;
      if (c > 0) begin
        reset_dut(16);
        wait_clocks(8);
      end
      target_channel(channel_seed);
      target_program(4, 3);
      ver_run(ALL_RANKS, figures.clocks);
      target_check($sformatf("centring channel %0d", channel_seed), figures);

      $display("centring: channel %0d: L %s, worst read %0.2f, write %0.2f, write DQS %0d, gate %0d, %0d misses, %0d clocks",
               channel_seed, target_latencies(figures), figures.read_worst, figures.write_worst,
               figures.wdqs_worst, figures.gate_worst, figures.misses, figures.clocks);
      $display("centring: channel %0d: worst read at %s, write at %s", channel_seed,
               target_worst_lane(0, figures), target_worst_lane(1, figures));
      if (figures.misses > 0) missed++;
      read_worst = worse(read_worst, figures.read_worst);
      write_worst = worse(write_worst, figures.write_worst);
      if (abs_int(figures.wdqs_worst) > abs_int(wdqs_worst)) wdqs_worst = figures.wdqs_worst;
      if (abs_int(figures.gate_worst) > abs_int(gate_worst)) gate_worst = figures.gate_worst;
      if (figures.clocks > longest) longest = figures.clocks;
    end
    ver_note = $sformatf("channels %0d to %0d, %0d with misses, worst read %0.2f (limit %0d), write %0.2f (limit %0d), write DQS %0d, gate %0d, longest training %0d clocks",
                         first, first + TARGET_CHANNELS - 1, missed, read_worst, READ_TOLERANCE,
                         write_worst, WRITE_TOLERANCE, wdqs_worst, gate_worst, longest);
  endtask

  // Every grant is delayed by the longest stated 64 clocks, so the count bounds
  // the budget's controller from above.
  task automatic t_budget();
    target_figures_t figures;
    longint step_clocks[TARGET_STEPS];
    int gap;

    gap = 1;
    step_clocks = '{default: 0};

    chan.randomize_target(1.5, 3.0, 0.35, 0.6, 3);
    chan.fb_noise = chan.jitter;
    ctrl.ready_pct = 100;
    ctrl.refresh_en = 1;
    ctrl.refresh_period = 1404;
    ctrl.refresh_length = 106;
    ctrl.act_to_rd = 6;
    ctrl.pre_to_act = 6;
    ctrl.grant_delay_min = 64;
    ctrl.grant_delay_max = 64;
    target_program(8, 3);
    if ($value$plusargs("GATE_GAP=%d", gap)) level_params(.gap(gap));
    ver_run(ALL_RANKS, figures.clocks);
    target_check("budget", figures);
    for (int i = 1; i < ver_step_end_cycles.size(); i++)
      step_clocks[i%TARGET_STEPS] += ver_step_end_cycles[i] - ver_step_end_cycles[i-1];

    $display("budget: full training of %0d ranks with %0d Vref points took %0d clocks (limit %0d), %0d windows, %0d refreshes, %0d commands, GATE_CFG.GAP %0d",
             RANKS, VREF_POINTS, figures.clocks, TARGET_BUDGET, ctrl.grants, ctrl.refreshes,
             ctrl.injected, gap);
    $display("budget: clocks from the end of the previous step, both ranks: latency %0d, leveling %0d, gate %0d, read eye %0d, write eye %0d, table %0d",
             step_clocks[1], step_clocks[2], step_clocks[3], step_clocks[4], step_clocks[5],
             step_clocks[0]);
    if (figures.clocks > TARGET_BUDGET)
      tb_error($sformatf("budget: %0d clocks, limit %0d", figures.clocks, TARGET_BUDGET));
    ver_note = $sformatf("%0d clocks for both ranks (limit %0d), %0d windows, L %s, worst read %0.2f, write %0.2f",
                         figures.clocks, TARGET_BUDGET, ctrl.grants, target_latencies(figures),
                         figures.read_worst, figures.write_worst);
  endtask

  // full training at one corner of the parameter range
  localparam int CORNER_CHANNELS = 2;

  task automatic t_train_corner();
    target_figures_t figures;
    int unsigned first;
    int unsigned channel_seed;
    int missed;
    real read_worst;
    real write_worst;
    longint longest;

    first = 1001 + CORNER_CHANNELS * (seed - 1);
    max_cycles = 2_000_000 * CORNER_CHANNELS + 1_000_000;
    missed = 0;
    read_worst = 0.0;
    write_worst = 0.0;
    longest = 0;
    ver_backpressure();

    for (int c = 0; c < CORNER_CHANNELS; c++) begin
      channel_seed = first + c;
      if (c > 0) begin
        reset_dut(16);
        wait_clocks(8);
      end
      target_channel(channel_seed);
      target_program(4, 3);
      ver_run(ALL_RANKS, figures.clocks);
      target_check($sformatf("%s channel %0d", test_name, channel_seed), figures);

      $display("%s: channel %0d: L %s, worst read %0.2f, write %0.2f, write DQS %0d, gate %0d, %0d misses, %0d clocks",
               test_name, channel_seed, target_latencies(figures), figures.read_worst,
               figures.write_worst, figures.wdqs_worst, figures.gate_worst, figures.misses,
               figures.clocks);
      if (figures.misses > 0) missed++;
      read_worst = worse(read_worst, figures.read_worst);
      write_worst = worse(write_worst, figures.write_worst);
      if (figures.clocks > longest) longest = figures.clocks;
    end
    ver_note = $sformatf("%0d ranks, %0d groups of %0d bits, %0d-bit fine codes, %0d channels, %0d with misses, worst read %0.2f (limit %0d), write %0.2f (limit %0d), longest training %0d clocks",
                         RANKS, GROUPS, GROUP_BITS, FINE_W, CORNER_CHANNELS, missed, read_worst,
                         READ_TOLERANCE, write_worst, WRITE_TOLERANCE, longest);
  endtask
