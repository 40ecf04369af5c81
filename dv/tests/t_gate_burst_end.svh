  localparam int GATE_END_RUNS = 16;
  localparam int GATE_END_FAIL_PERCENT = 2;
  localparam int GATE_END_EXTRA = 17;
  localparam int GATE_END_SHORT = 8;

  // glitch of 1 UI two beats before the one-clock and the two-clock preamble,
  // LATENCY a beat below, at and above the round trip, pattern one beat past the burst
  function automatic void gate_end_cases(output gate_probe_case_t cases[$]);
    int shifts[GATE_END_RUNS] = '{-1, 0, 1, 0, 1, -1, 1, -1, 0, -1, 0, -1, 1, 1, 0, -1};
    int reads[GATE_END_RUNS] = '{1, 1, 1, 2, 2, 2, 3, 3, 3, 1, 1, 2, 3, 1, 2, 3};
    int fractions[9] = '{0, 255, 16, 1, UNIT, UNIT - 1, 200, UNIT / 2, 127};
    int gaps[7] = '{1, 15, 2, 1, 7, 1, 3};
    gate_probe_case_t probe;

    cases.delete();
    for (int run = 0; run < GATE_END_RUNS; run++) begin
      probe.pre_beats = (run < 10) ? 2 : 4;
      probe.pre_pattern = gate_probe_preamble(probe.pre_beats);
      probe.length = probe.pre_beats + GATE_END_EXTRA;
      probe.reads = reads[run];
      probe.fraction = fractions[run%9];
      probe.gap = gaps[run%7];
      if (probe.gap < gate_probe_gap_min(probe.pre_beats)) probe.gap = gate_probe_gap_min(probe.pre_beats);
      gate_probe_jitter(run, probe.jitter, probe.dqs_jitter);
      probe.latency_shift = shifts[run];
      probe.glitch = 1;
      cases.push_back(probe);
    end
  endfunction

  // Groups of a rank whose beat windows would centre the fine search a UI or
  // more lower with a toggling pattern that ends inside the burst, that is
  // groups where the glitch reads as the preamble.
  function automatic int gate_end_exposed(int rank, int reads, int length);
    int index[$];
    bit [31:0] zero[];
    bit [31:0] half[];
    bit [31:0] full_pattern;
    bit [31:0] short_pattern;
    int first_rise;
    int full_centre;
    int short_centre;
    int exposed;

    for (int i = 0; i < fix_gate_count; i++) if (fix_gate_rank[i] == rank) index.push_back(i);
    if (index.size() < 2 * reads) return 0;
    full_pattern = chan.gate_pattern(length);
    short_pattern = chan.gate_pattern(chan.pre_beats + GATE_END_SHORT);
    first_rise = gly_ref_pkg::gate_first_rise(full_pattern, length);
    zero = new[reads];
    half = new[reads];
    exposed = 0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int k = 0; k < reads; k++) begin
        zero[k] = fix_gate_window[index[k]][g];
        half[k] = fix_gate_window[index[reads+k]][g];
      end
      full_centre = gly_ref_pkg::gate_centre(gly_ref_pkg::gate_clean_offset(zero, full_pattern, length),
                                             gly_ref_pkg::gate_clean_offset(half, full_pattern, length),
                                             fix_gate_base[rank], first_rise, FINE_W);
      short_centre = gly_ref_pkg::gate_centre(
          gly_ref_pkg::gate_clean_offset(zero, short_pattern, chan.pre_beats + GATE_END_SHORT),
          gly_ref_pkg::gate_clean_offset(half, short_pattern, chan.pre_beats + GATE_END_SHORT),
          fix_gate_base[rank], first_rise, FINE_W);
      if (short_centre >= 0 && (full_centre < 0 || short_centre <= full_centre - UNIT)) exposed++;
    end
    return exposed;
  endfunction

  task automatic t_gate_burst_end(string name);
    gate_probe_case_t cases[$];
    bit [31:0] failed;
    int code;
    int target;
    int glitch_target;
    int groups;
    int failures;
    int taken;
    int exposed;
    int exposed_total;
    string what;

    fork
      fix_gate_watch();
    join_none
    ver_backpressure();
    gate_end_cases(cases);
    groups = 0;
    failures = 0;
    taken = 0;
    exposed_total = 0;

    foreach (cases[run]) begin
      gate_probe_run(name, run, cases[run], 0);
      what = $sformatf("%s run %0d", name, run);

      // glitch in reach of a short pattern
      exposed = 0;
      for (int r = 0; r < RANKS; r++) exposed += gate_end_exposed(r, cases[run].reads, cases[run].length);
      exposed_total += exposed;
      $display("%s: %0d groups where a pattern of %0d beats would take the glitch", what, exposed,
               cases[run].pre_beats + GATE_END_SHORT);
      if (cases[run].pre_beats == 2 && cases[run].latency_shift <= 0 && exposed == 0)
        tb_error($sformatf("%s: no group has the glitch in its windows, the run does not test the pattern's end",
                           what));

      // gate nearer the glitch's rising edge than the preamble's
      for (int r = 0; r < RANKS; r++) begin
        level_group_fail(r, failed);
        for (int g = 0; g < GROUPS; g++) begin
          groups++;
          if (failed[g]) begin
            failures++;
            continue;
          end
          code = port_re(r, g);
          target = chan.gate_code(r, g, cases[run].fraction);
          glitch_target = target - (chan.glitch_offset + chan.first_rise()) * UNIT;
          if (abs_int(code - glitch_target) < abs_int(code - target)) begin
            taken++;
            tb_error($sformatf("%s rank %0d group %0d: receive enable %0d took the glitch, its edge less FRACTION %0d, the preamble's %0d (DQS offset %0d)",
                               what, r, g, code, glitch_target, target, chan.dqs_offset[r][g]));
          end
        end
      end
    end

    if (failures * 100 > groups * GATE_END_FAIL_PERCENT)
      tb_error($sformatf("%s: %0d of %0d groups failed, at most %0d %% may", name, failures, groups,
                         GATE_END_FAIL_PERCENT));
    ver_note = $sformatf("%0d runs, %0d groups, %0d failed, %0d off the preamble (%0d late), %0d took the glitch, %0d with the glitch in reach of a short pattern",
                         cases.size(), fix_gate_groups, fix_gate_failures, fix_gate_misses,
                         fix_gate_late, taken, exposed_total);
  endtask
