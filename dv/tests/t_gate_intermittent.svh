  localparam int GATE_INTERMITTENT_CHANNELS = 4;
  localparam int GATE_INTERMITTENT_READS = 3;
  localparam int GATE_INTERMITTENT_FRACTION = 16;
  localparam int GATE_INTERMITTENT_STABLE = 3;
  localparam int GATE_INTERMITTENT_PERCENT = 50;
  localparam int GATE_INTERMITTENT_EXTRA = 17;
  localparam int GATE_INTERMITTENT_CLOCKS = 100_000;

  // Offset of a phase when every read must also equal the first read below
  // the match, -1 when that compare fails. A glitch that comes before some
  // reads only fails it.
  function automatic int gate_intermittent_strict(input bit [31:0] windows[],
                                                  input bit [31:0] pattern, input int length);
    int offset;
    offset = gly_ref_pkg::gate_clean_offset(windows, pattern, length);
    if (offset < 0) return -1;
    foreach (windows[i])
      for (int b = 0; b < offset; b++) if (windows[i][b] != windows[0][b]) return -1;
    return offset;
  endfunction

  // groups of a rank that have a gate, but none under the compare from window bit 0
  function automatic int gate_intermittent_exposed(int rank, int reads, bit [31:0] pattern,
                                                   int length);
    int index[$];
    bit [31:0] zero[];
    bit [31:0] half[];
    int first_rise;
    int centre;
    int strict_centre;
    int exposed;

    for (int i = 0; i < fix_gate_count; i++) if (fix_gate_rank[i] == rank) index.push_back(i);
    if (index.size() < 2 * reads) return 0;
    first_rise = gly_ref_pkg::gate_first_rise(pattern, length);
    zero = new[reads];
    half = new[reads];
    exposed = 0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int k = 0; k < reads; k++) begin
        zero[k] = fix_gate_window[index[k]][g];
        half[k] = fix_gate_window[index[reads+k]][g];
      end
      centre = gly_ref_pkg::gate_centre(gly_ref_pkg::gate_clean_offset(zero, pattern, length),
                                        gly_ref_pkg::gate_clean_offset(half, pattern, length),
                                        fix_gate_base[rank], first_rise, FINE_W);
      strict_centre = gly_ref_pkg::gate_centre(gate_intermittent_strict(zero, pattern, length),
                                               gate_intermittent_strict(half, pattern, length),
                                               fix_gate_base[rank], first_rise, FINE_W);
      if (centre >= 0 && strict_centre < 0) exposed++;
    end
    return exposed;
  endfunction

  // DDR5 two-clock preamble, a glitch 1 or 2 UI ahead of half of the group
  // bursts, then a table step and the gate step on every rank
  task automatic gate_intermittent_channel(string what, bit setup, output int exposed);
    gly_step_list_t steps;
    longint clocks;
    bit [31:0] pattern;
    bit [31:0] failed;
    int length;
    int tolerance;
    int failures;
    int misses;
    longint unsigned draws;
    longint unsigned glitches;

    chan.randomize_target(1.5, 3.0, 0.35, 0.6, 0);
    chan.pre_beats = 4;
    chan.pre_pattern = gate_probe_preamble(chan.pre_beats);
    chan.dqs_jitter = 0.5;
    chan.burst_glitch_percent = GATE_INTERMITTENT_PERCENT;
    chan.burst_glitch_lead_min = 1;
    chan.burst_glitch_lead_max = 2;
    for (int r = 0; r < RANKS; r++)
      for (int g = 0; g < GROUPS; g++)
        chan.dqs_offset[r][g] = chan.rng.range((5 * UNIT + 99) / 100, (95 * UNIT) / 100);
    if (setup) ver_setup(.n(4));
    for (int r = 0; r < RANKS; r++) begin
      ver_set_latency(r, chan.latency[r]);
      fix_gate_base[r] = gly_ref_pkg::gate_base(chan.latency[r], chan.pre_beats);
    end

    length = chan.pre_beats + GATE_INTERMITTENT_EXTRA;
    level_params(.stable(GATE_INTERMITTENT_STABLE), .reads(GATE_INTERMITTENT_READS),
                 .fraction(GATE_INTERMITTENT_FRACTION), .pattern_length(length), .gap(1));
    pattern = chan.gate_pattern(length);
    steps = '{STEP_TABLE, STEP_GATE};
    ver_program(steps);
    level_snapshot();
    draws = chan.burst_glitch_draws;
    glitches = chan.burst_glitch_count;
    fix_gate_count = 0;
    fix_gate_filled = 0;
    fix_gate_watch_on = 1;
    ver_run(ALL_RANKS, clocks);
    fix_gate_watch_on = 0;
    draws = chan.burst_glitch_draws - draws;
    glitches = chan.burst_glitch_count - glitches;

    // every group at its preamble, none failed
    tolerance = $rtoi($ceil(chan.dqs_jitter)) + chan.jitter;
    failures = fix_gate_failures;
    misses = fix_gate_misses;
    exposed = 0;
    for (int r = 0; r < RANKS; r++) begin
      fix_gate_check(what, r, GATE_INTERMITTENT_READS, GATE_INTERMITTENT_FRACTION, pattern, length,
                     GATE_INTERMITTENT_STABLE, tolerance);
      ver_expect_status(r, 1, int'(SST_OK), what);
      level_group_fail(r, failed);
      if (failed != 0) tb_error($sformatf("%s rank %0d: GROUP_FAIL 0x%05h", what, r, failed));
      exposed += gate_intermittent_exposed(r, GATE_INTERMITTENT_READS, pattern, length);
    end
    failures = fix_gate_failures - failures;
    misses = fix_gate_misses - misses;
    $display("%s: %0d groups, %0d off the preamble, %0d failed, %0d that a compare from window bit 0 fails, glitch before %0d of %0d group bursts, %0d clocks",
             what, RANKS * GROUPS, misses, failures, exposed, glitches, draws, clocks);
  endtask

  task automatic t_gate_intermittent(string name);
    int exposed;
    int exposed_total;

    fork
      fix_gate_watch();
    join_none
    ver_backpressure();
    exposed_total = 0;
    for (int c = 0; c < GATE_INTERMITTENT_CHANNELS; c++) begin
      gate_intermittent_channel($sformatf("%s channel %0d", name, c), c == 0, exposed);
      exposed_total += exposed;
    end
    if (exposed_total == 0)
      tb_error($sformatf("%s: no group has a glitch below its match in some reads only, the run does not test the compare",
                         name));
    ver_note = $sformatf("%0d channels, %0d groups, %0d failed, %0d off the preamble (%0d late), %0d that a compare from window bit 0 fails",
                         GATE_INTERMITTENT_CHANNELS, fix_gate_groups, fix_gate_failures,
                         fix_gate_misses, fix_gate_late, exposed_total);
  endtask

  // Gate step of a training corner against the intermittent glitch, after the
  // corner's own training. The block is reset first, as between the corner's
  // channels, and the watchdog gets the clocks of the extra channels.
  task automatic t_gate_intermittent_corner();
    string note;
    note = ver_note;
    reset_dut(16);
    wait_clocks(8);
    if (max_cycles < cycle + GATE_INTERMITTENT_CHANNELS * GATE_INTERMITTENT_CLOCKS)
      max_cycles = cycle + GATE_INTERMITTENT_CHANNELS * GATE_INTERMITTENT_CLOCKS;
    t_gate_intermittent(test_name);
    ver_note = {note, "; gate step with an intermittent glitch: ", ver_note};
  endtask
