  typedef struct {
    int pre_beats;
    bit [15:0] pre_pattern;
    int length;
    int reads;
    int fraction;
    int gap;
    int jitter;
    int dqs_jitter;
    int latency_shift;
    bit glitch;
  } gate_probe_case_t;

  // read preamble of each length, beat 0 in bit 0: DDR5's setting where there
  // is one, else a single high beat or low beats followed by 1, 0, 1, 0
  function automatic bit [15:0] gate_probe_preamble(int beats);
    case (beats)
      1: return 16'b1;
      2, 3, 4, 5, 6: return 16'(1 << (beats - 2));
      default: return 16'((1 << (beats - 4)) | (1 << (beats - 2)));
    endcase
  endfunction

  // Peak jitter of a DQS sample split between the burst and the sample. The
  // model floors each sample's draw, so a bound in whole steps is exact.
  function automatic void gate_probe_jitter(int index, output int burst, output int sample);
    int burst_part[5] = '{3, 0, 1, 2, 0};
    int sample_part[5] = '{0, 3, 2, 1, 2};
    burst = burst_part[index%5];
    sample = sample_part[index%5];
  endfunction

  // DQS offsets within a fine step or a few of 0, of 1 UI and of the half UI,
  // the rest drawn
  function automatic int gate_probe_offset(int index, bit edges_only);
    int picks[18];
    picks = '{0, UNIT - 1, 1, UNIT - 2, 2, UNIT - 3, 3, UNIT - 4, UNIT / 2, 4, UNIT / 2 - 1,
              UNIT / 2 + 1, UNIT - 5, 5, UNIT / 2 - 3, UNIT / 2 + 3, 6, UNIT - 6};
    if (edges_only) return picks[index%9];
    if (index % 24 < 18) return picks[index%24];
    return chan.rng.range(0, UNIT - 1);
  endfunction

  // GAP whose 16 UI per clock hold the preamble and the longest postamble
  function automatic int gate_probe_gap_min(int pre_beats);
    return (pre_beats + 3 + 15) / 16;
  endfunction

  function automatic string gate_probe_describe(gate_probe_case_t probe);
    string text;
    text = $sformatf("PRE_BEATS %0d preamble 0x%0h PAT_LEN %0d READS %0d FRACTION %0d GAP %0d jitter %0d and %0d, LATENCY shift %0d",
                     probe.pre_beats, probe.pre_pattern, probe.length, probe.reads, probe.fraction,
                     probe.gap, probe.jitter, probe.dqs_jitter, probe.latency_shift);
    if (probe.glitch) text = {text, ", glitch 2 UI before the preamble"};
    return text;
  endfunction

  // one gate step on both ranks of a fresh channel
  task automatic gate_probe_run(string name, int run, gate_probe_case_t probe, bit edges_only);
    gly_step_list_t steps;
    longint clocks;
    bit [31:0] pattern;
    int latency;
    int noise;
    int stable;
    int stable_max;
    string what;

    chan.randomize_target(1.5, 3.0, 0.35, 0.6, probe.jitter);
    chan.pre_beats = probe.pre_beats;
    chan.pre_pattern = probe.pre_pattern;
    chan.dqs_jitter = real'(probe.dqs_jitter);
    chan.glitch_offset = 2;
    chan.glitch_width = UNIT;
    for (int r = 0; r < RANKS; r++)
      for (int g = 0; g < GROUPS; g++) begin
        chan.dqs_offset[r][g] = gate_probe_offset(run * 7 + r * GROUPS + g, edges_only);
        chan.glitch[r][g] = probe.glitch;
      end
    if (run == 0) ver_setup(.n(4));
    for (int r = 0; r < RANKS; r++) begin
      latency = chan.latency[r] + probe.latency_shift;
      ver_set_latency(r, latency);
      fix_gate_base[r] = gly_ref_pkg::gate_base(latency, probe.pre_beats);
    end

    // STABLE from the noise width to the most that leaves stable runs inside the window
    noise = 1 + probe.jitter + probe.dqs_jitter;
    stable_max = UNIT / 2 - noise;
    if (stable_max > 15) stable_max = 15;
    case (run % 3)
      0: stable = noise;
      1: stable = stable_max;
      default: stable = chan.rng.range(noise, stable_max);
    endcase

    level_params(.stable(stable), .reads(probe.reads), .fraction(probe.fraction),
                 .pattern_length(probe.length), .gap(probe.gap));
    pattern = chan.gate_pattern(probe.length);
    steps = '{STEP_TABLE, STEP_GATE};
    ver_program(steps);
    level_snapshot();
    fix_gate_count = 0;
    fix_gate_filled = 0;
    fix_gate_watch_on = 1;
    ver_run(ALL_RANKS, clocks);
    fix_gate_watch_on = 0;

    what = $sformatf("%s run %0d", name, run);
    $display("%s: %s STABLE %0d, %0d clocks", what, gate_probe_describe(probe), stable, clocks);
    for (int r = 0; r < RANKS; r++)
      fix_gate_check(what, r, probe.reads, probe.fraction, pattern, probe.length, stable,
                     probe.jitter + probe.dqs_jitter);
  endtask

  // cases of one probe, the lists stepped at coprime strides
  function automatic void gate_probe_cases(string name, output gate_probe_case_t cases[$]);
    int reads[11] = '{1, 15, 2, 3, 8, 1, 5, 12, 2, 1, 4};
    int fractions[9] = '{0, 255, 16, 1, UNIT, UNIT - 1, 200, UNIT / 2, 127};
    int gaps[7] = '{1, 15, 2, 1, 7, 1, 3};
    int alias_pre[20] = '{2, 2, 2, 2, 2, 2, 2, 2, 1, 1, 1, 4, 4, 3, 8, 8, 8, 8, 4, 4};
    int alias_len[20] = '{1, 2, 3, 8, 17, 18, 19, 31, 1, 2, 3, 1, 2, 2, 1, 2, 4, 4, 4, 12};
    bit [15:0] alias_preamble[20] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 16'h7, 16'h7, 0, 16'h33,
                                      16'h33, 16'h33, 16'hCC, 16'h5, 16'h5};
    int shift_pre[8] = '{2, 2, 2, 4, 4, 6, 8, 1};
    int shift_len[8] = '{8, 1, 18, 12, 8, 14, 16, 2};
    gate_probe_case_t probe;
    int count;

    cases.delete();
    count = (name == "gate_probe_preambles") ? 16 : 20;
    for (int run = 0; run < count; run++) begin
      probe.fraction = fractions[run%9];
      gate_probe_jitter(run, probe.jitter, probe.dqs_jitter);
      probe.latency_shift = 0;
      probe.glitch = 0;
      case (name)

        // every length of PRE_BEATS, and the DDR4-style two-clock preamble
        "gate_probe_preambles": begin
          probe.pre_beats = (run < 15) ? run + 1 : 4;
          probe.pre_pattern = (run < 15) ? gate_probe_preamble(probe.pre_beats) : 16'b0111;
          probe.reads = reads[run%11];
          probe.gap = gaps[run%7];
          probe.length = chan.rng.range(probe.pre_beats + 1, 31);
        end

        // patterns that match again one, two or four UI later, few reads
        "gate_probe_alias": begin
          probe.pre_beats = alias_pre[run];
          probe.pre_pattern = alias_preamble[run];
          if (probe.pre_pattern == 0) probe.pre_pattern = gate_probe_preamble(probe.pre_beats);
          probe.length = alias_len[run];
          probe.reads = (run % 4 == 3) ? reads[run%11] : 1 + run % 3;
          probe.gap = gaps[run%7];
        end

        // LATENCY a beat below and above the round trip, as the latency step
        // may leave it, then a glitch that the window a beat early holds
        default: begin
          probe.pre_beats = shift_pre[(run/2)%8];
          probe.pre_pattern = (run / 2 == 4) ? 16'b0111 : gate_probe_preamble(probe.pre_beats);
          probe.length = shift_len[(run/2)%8];
          probe.latency_shift = (run % 2 == 0) ? 1 : -1;
          probe.reads = 1 + (run / 2) % 3;
          probe.gap = gaps[run%7];
          if (run >= 16) begin
            probe.pre_beats = (run < 18) ? 2 : 4;
            probe.pre_pattern = gate_probe_preamble(probe.pre_beats);
            probe.length = probe.pre_beats + 8;
            probe.latency_shift = -1;
            probe.glitch = 1;
          end
        end
      endcase
      if (probe.gap < gate_probe_gap_min(probe.pre_beats)) probe.gap = gate_probe_gap_min(probe.pre_beats);
      cases.push_back(probe);
    end
  endfunction

  task automatic t_gate_probe(string name);
    gate_probe_case_t cases[$];
    fork
      fix_gate_watch();
    join_none
    ver_backpressure();
    gate_probe_cases(name, cases);
    foreach (cases[run]) gate_probe_run(name, run, cases[run], name != "gate_probe_preambles");
    ver_note = $sformatf("%0d runs, %0d groups, %0d failed, %0d off the preamble (%0d late)",
                         cases.size(), fix_gate_groups, fix_gate_failures, fix_gate_misses,
                         fix_gate_late);
  endtask
