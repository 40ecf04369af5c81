`timescale 1ns / 1ps

module gly_trk_tb
  import gly_pkg::*;
  import gly_trk_tb_pkg::*;
#(
    parameter int RANKS = 2,
    parameter int GROUPS = 20,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 6,
    parameter int RAMP_CLOCKS = 400000
);

  localparam int LANES = GROUPS * GROUP_BITS;
  localparam int CODE_W = COARSE_W + FINE_W;
  localparam int CODE_MAX = (1 << CODE_W) - 1;
  localparam int CENTRE = 1 << (FINE_W + 1);
  localparam int RING = 32;
  localparam int MRR_LATENCY = 12;
  localparam int OSC_START_IDX = 12;
  localparam int OSC_READ_IDX = 13;
  // data-lane jitter draws per fine step, as in the channel model
  localparam int JITTER_RES = 64;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  gly_cfg_if #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) cfg ();

  gly_evt_if #(
      .RANKS (RANKS),
      .GROUPS(GROUPS)
  ) evt ();

  gly_code_if #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) code ();

  gly_shw_if #(
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) shw ();

  gly_cres_if #(
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS)
  ) cres ();

  gly_job_if job ();
  gly_trk_if ctl ();

  logic [ LANES-1:0][ BEATS-1:0] rd_dq;
  logic [ LANES-1:0][ BEATS-1:0] rd_edge;
  logic [GROUPS-1:0][ BEATS-1:0] rd_valid;
  logic [GROUPS-1:0][RANK_W-1:0] rd_rank;

  gly_trk #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .ctl(ctl.trk),
      .job(job.master),
      .cres(cres.user),
      .code(code.user),
      .shw(shw.src),
      .evt(evt.trk),
      .rd_dq(rd_dq),
      .rd_edge(rd_edge),
      .rd_valid(rd_valid),
      .rd_rank(rd_rank)
  );

  // state

  tb_rng rng;
  int errors = 0;
  int test_errors = 0;
  int passed = 0;
  int failed = 0;

  // channel
  real centre[RANKS][LANES];
  real rd_rate;
  real wr_rate;
  longint drift_start;
  longint drift_end;
  int jitter;
  int traffic_pct;
  int adjacent_pct;
  int osc_base[RANKS][GROUPS];

  // codes as the update engine holds them
  int active_rd[RANKS][LANES];
  int shadow_rd[RANKS][LANES];
  int active_wr[RANKS][LANES];
  int shadow_wr[RANKS][LANES];
  bit dirty;

  // windows
  bit training_windows;
  bit hold_windows;
  int training_delay;
  longint training_period;
  longint win_period;
  longint next_window;
  int windows_applied;
  int shadow_ready_pct;

  // beat ring, one slot per clock
  logic [BEATS-1:0] ring_dq[RING][LANES];
  logic [BEATS-1:0] ring_edge[RING][LANES];
  logic [BEATS-1:0] ring_valid[RING][GROUPS];
  logic [RANK_W-1:0] ring_rank[RING][GROUPS];
  longint next_free;

  // reference vote tallies
  int tally_diff[RANKS][LANES];
  int tally_total[RANKS][LANES];
  int tally_half[RANKS][LANES];
  int code_seen[RANKS][LANES];
  // A code that a test task changes between clocks reaches the unit with the
  // next clock's drive, so vote restarts follow the driven codes.
  int code_driven[RANKS][LANES];
  int pend_step[LANES];
  int pend_votes[LANES];
  int pend_rank[GROUPS];
  logic last_dq[LANES];
  logic last_valid[GROUPS];
  int last_rank[GROUPS];
  bit take_seen;
  int take_rank_seen;
  int take_group_seen;
  int snap_diff[MAX_BITS];
  int snap_total[MAX_BITS];
  int saturated_takes;

  // reference filter and settle state
  longint ref_phase[RANKS][LANES];
  longint ref_sum[RANKS][LANES];
  longint ref_rate[RANKS][GROUPS];
  bit ref_fresh;
  // initialisations and vote clears as the specification orders them
  bit ref_handed;
  bit ref_init_due;
  bit ref_init_pass;
  bit ref_vote_clear;
  bit track_q;
  longint handoff_cycle;
  int first_passes_checked;
  bit ref_over;
  int ref_round_pass;
  longint last_any_take;
  int pass_dt;
  int pass_time;
  int ref_rounds;
  longint last_pass_take;
  bit exact_passes;
  longint pass_spacing_checked;
  int beyond_range_writes;

  // expected writes
  group_write_t expect_rd[$];
  group_write_t expect_wr[$];
  int checked_rd;
  int checked_wr;

  // oscillator and baselines
  bit baseline_run;
  int baseline_count[RANKS][GROUPS];
  int baseline_code[RANKS][LANES];
  bit baseline_known[RANKS];
  int osc_last[RANKS][GROUPS];
  longint osc_rate_ref[RANKS][GROUPS];
  longint osc_end[RANKS];
  // end of the measurement that gave each group its last count
  longint osc_kept[RANKS][GROUPS];
  bit osc_unrated[RANKS][GROUPS];
  bit osc_lead_on[RANKS];
  bit osc_restarted[RANKS];
  bit osc_relearn[RANKS];
  int settle_lead_writes;
  bit window_waiting;
  bit busy_seen;
  longint window_end;
  int window_interval;
  int expected_rejects;
  longint last_rd_write[RANKS][GROUPS];
  longint oldest_target;
  int rejects_seen;
  int read_counts[RANKS][GROUPS];
  int job_counts[GROUPS];
  int mrr_seen;
  int gain_value;
  // counts added to the next measurement of rank 0, and clocks that the next
  // read range of a measurement waits for acceptance
  int osc_glitch;
  int read_stall;
  int osc_counts_seen[RANKS];
  real last_drift_wr;

  // command model
  bit cmd_busy;
  bit cmd_done_next;
  int cmd_kind;
  int cmd_rank;
  int cmd_start;
  int cmd_left;
  int cmd_index;
  longint cmd_next;
  bit cmd_stopped;
  int outstanding;
  longint retire_at[$];
  typedef struct {
    longint at;
    int slot;
    int rank;
    int counts[GROUPS];
  } mrr_event_t;
  mrr_event_t mrr_queue[$];
  job_log_t jobs[$];
  longint job_done_at[$];
  localparam int JOB_PAYLOAD_W = 3 + RANK_W + TBL_IDX_W + TBL_IDX_W + 1 + 6;
  logic job_valid_q;
  logic [JOB_PAYLOAD_W-1:0] job_payload_q;
  longint request_cycle;
  localparam int SHW_PAYLOAD_W = 3 + RANK_W + 5 + GROUP_BITS * (RE_COARSE_W + FINE_W + 2);
  logic shw_held_q;
  logic [SHW_PAYLOAD_W-1:0] shw_payload_q;
  bit stop_seen;
  bit settle_mode;
  int round_full_lanes;
  int tail_full_lanes;
  bit settle_done_seen;
  bit settle_ok_seen;
  int settle_done_count;

  // helpers

  function automatic void fail(string message);
    errors++;
    test_errors++;
    if (test_errors <= 12) $display("%0d ERROR: %s", cycle, message);
  endfunction

  function automatic int clamp_code(int value);
    if (value < 0) return 0;
    if (value > CODE_MAX) return CODE_MAX;
    return value;
  endfunction

  // clocks of drift so far, the drift stops at drift_end
  function automatic real drift_clocks();
    longint now;
    now = (cycle < drift_end) ? cycle : drift_end;
    return (now > drift_start) ? real'(now - drift_start) : 0.0;
  endfunction

  function automatic real true_centre(int rank, int lane);
    return centre[rank][lane] + rd_rate * drift_clocks();
  endfunction

  function automatic real wr_drift();
    return wr_rate * drift_clocks();
  endfunction

  function automatic int slot_of(longint beat);
    return int'((beat / BEATS) % RING);
  endfunction

  function automatic int beat_of(longint beat);
    return int'(beat % BEATS);
  endfunction

  // settle rounds fill collections of their own size
  function automatic int collection_votes();
    return dut.in_rounds ? int'(cfg.settle_votes) : int'(cfg.trk_votes);
  endfunction

  // read targets aim half a pass interval beyond the lead
  function automatic longint read_lead();
    longint sum;
    sum = longint'(cfg.trk_lead) + longint'(cfg.trk_interval) / 2;
    return (sum > 65535) ? 65535 : sum;
  endfunction

  function automatic bit rank_enabled(int rank);
    return cfg.rank_en[rank];
  endfunction

  // one burst of a rank, data random, edges from each lane's sampling point
  function automatic void place_burst(int rank, longint start);
    for (int g = 0; g < GROUPS; g++) begin
      for (int half = 0; half < 2; half++) begin
        int slot;
        logic [2*BEATS-1:0] wide;
        logic [BEATS-1:0] part;
        wide = 32'hFFFF << beat_of(start);
        part = (half == 0) ? wide[15:0] : wide[31:16];
        slot = slot_of(start + longint'(half) * BEATS);
        if (part == 0) continue;
        if ((ring_valid[slot][g] != 0) && (int'(ring_rank[slot][g]) != rank)) continue;
        ring_valid[slot][g] |= part;
        ring_rank[slot][g] = RANK_W'(rank);
      end
    end
    for (int l = 0; l < LANES; l++) begin
      logic [BEATS-1:0] data;
      logic [BEATS-1:0] edges;
      logic prior;
      real offset;
      bit early;
      data   = 16'(rng.next());
      prior  = ring_dq[slot_of(start-1)][l][beat_of(start-1)];
      offset = real'(active_rd[rank][l]) + real'(rng.range(-jitter * JITTER_RES, jitter * JITTER_RES)) /
          real'(JITTER_RES) - true_centre(rank, l);
      if (offset < 0.0) early = 1'b1;
      else if (offset > 0.0) early = 1'b0;
      else early = rng.chance(50);
      edges = early ? {data[BEATS-2:0], prior} : data;
      for (int b = 0; b < BEATS; b++) begin
        longint beat;
        beat = start + longint'(b);
        ring_dq[slot_of(beat)][l][beat_of(beat)] = data[b];
        ring_edge[slot_of(beat)][l][beat_of(beat)] = edges[b];
      end
    end
  endfunction

  function automatic void clear_slot(int slot);
    for (int l = 0; l < LANES; l++) begin
      ring_dq[slot][l]   = 16'(rng.next());
      ring_edge[slot][l] = 16'(rng.next());
    end
    for (int g = 0; g < GROUPS; g++) begin
      ring_valid[slot][g] = '0;
      ring_rank[slot][g]  = '0;
    end
  endfunction

  // votes of the beats driven in this clock, counted beat by beat
  function automatic void count_votes();
    for (int g = 0; g < GROUPS; g++) begin
      pend_rank[g] = int'(rd_rank[g]);
      for (int i = 0; i < GROUP_BITS; i++) begin
        int l;
        l = g * GROUP_BITS + i;
        pend_step[l] = 0;
        pend_votes[l] = 0;
        for (int b = 0; b < BEATS; b++) begin
          bit   prev_ok;
          logic prev_bit;
          if (b == 0) begin
            prev_ok  = last_valid[g] && (last_rank[g] == int'(rd_rank[g]));
            prev_bit = last_dq[l];
          end else begin
            prev_ok  = rd_valid[g][b-1];
            prev_bit = rd_dq[l][b-1];
          end
          if (!rd_valid[g][b] || !prev_ok || (rd_dq[l][b] == prev_bit)) continue;
          pend_votes[l]++;
          if (rd_edge[l][b] == prev_bit) pend_step[l]++;
          else pend_step[l]--;
        end
      end
    end
    for (int l = 0; l < LANES; l++) last_dq[l] = rd_dq[l][BEATS-1];
    for (int g = 0; g < GROUPS; g++) begin
      last_valid[g] = rd_valid[g][BEATS-1];
      last_rank[g]  = int'(rd_rank[g]);
    end
  endfunction

  // reference at a group read

  function automatic int round_limit();
    int check_rounds;
    check_rounds = 1 << int'(cfg.settle_check);
    return (int'(cfg.settle_rounds) < check_rounds) ? check_rounds : int'(cfg.settle_rounds);
  endfunction

  function automatic void reference_take(int rank, int group);
    group_write_t expected;
    bit writes;
    bit settle_pass;
    bit sum_clear;
    bit check;
    int count;
    longint sum;
    longint forward;
    longint lead;
    longint new_phase[MAX_BITS];
    expected.rank  = rank;
    expected.group = group;
    expected.limit = dut.u_pi.mode_settle ? 0 : (settle_mode ? 0 : 1);
    for (int b = 0; b < MAX_BITS; b++) expected.value[b] = 0;
    writes = 1'b0;
    settle_pass = dut.u_pi.mode_settle;
    if ((rank == 0) && (group == 0)) begin
      ref_init_pass = ref_init_due;
      ref_init_due = 1'b0;
      if (dut.u_pi.mode_init != ref_init_pass)
        fail($sformatf("pass %s an initialisation, expected %s", dut.u_pi.mode_init ? "is" : "is not",
                       ref_init_pass ? "one" : "none"));
      pass_dt = (last_any_take < 0) ? 65535 : int'(cycle - last_any_take);
      if (pass_dt > 65535) pass_dt = 65535;
      last_any_take = cycle;
      pass_time = int'((cycle - 1) % 65536);
      if (settle_pass) ref_rounds++;
      // the first initialisation clears the read rates, a restart the write rates
      if (ref_init_pass) begin
        for (int r = 0; r < RANKS; r++) begin
          if (ref_fresh) begin
            for (int g = 0; g < GROUPS; g++) ref_rate[r][g] = 0;
          end else begin
            for (int g = 0; g < GROUPS; g++) begin
              osc_rate_ref[r][g] = 0;
              osc_unrated[r][g] = 1'b1;
            end
            osc_restarted[r] = 1'b1;
            osc_relearn[r] = 1'b1;
          end
        end
        ref_fresh = 1'b0;
      end

      // the first settle round that learns the rates starts them from 0
      if (settle_pass && (ref_rounds - 1 == round_limit() / 4)) begin
        for (int r = 0; r < RANKS; r++) begin
          for (int g = 0; g < GROUPS; g++) ref_rate[r][g] = 0;
        end
      end
    end
    sum_clear = settle_pass && (ref_rounds == round_limit() - (1 << int'(cfg.settle_check)) + 1);
    check = settle_pass && (ref_rounds == round_limit());
    count = 0;
    sum = 0;
    for (int b = 0; b < GROUP_BITS; b++) begin
      int l;
      int age;
      bit full;
      longint predicted;
      longint innovation;
      l = group * GROUP_BITS + b;
      snap_diff[b] = tally_diff[rank][l];
      snap_total[b] = tally_total[rank][l];
      full = (snap_total[b] >= (1 << collection_votes())) && !ref_init_pass;
      age = (pass_time - tally_half[rank][l]) & 16'hFFFF;
      if (age >= 32768) age -= 65536;
      predicted = ref_phase[rank][l] + floor_shift(ref_rate[rank][group] * longint'(pass_dt), 8);
      innovation = full ? pi_innovation(predicted, ref_rate[rank][group], snap_diff[b],
                                        snap_total[b], code_seen[rank][l], age,
                                        int'(cfg.trk_det_gain), collection_votes(),
                                        settle_pass) : 0;
      new_phase[b] = limit(predicted + floor_shift(innovation, int'(cfg.trk_kp_shift)),
                           (64'sd1 << (CODE_W + 17)) - 1);
      if (settle_pass) ref_sum[rank][l] = sum_clear ? innovation : ref_sum[rank][l] + innovation;
      if (ref_init_pass) begin
        new_phase[b] = longint'(code_seen[rank][l]) * ONE;
        ref_sum[rank][l] = 0;
      end
      if (check && rank_enabled(rank) &&
          ((ref_sum[rank][l] > (longint'(cfg.settle_bound) <<< (12 + int'(cfg.settle_check)))) ||
           (-ref_sum[rank][l] > (longint'(cfg.settle_bound) <<< (12 + int'(cfg.settle_check))))))
        ref_over = 1'b1;
      ref_phase[rank][l] = new_phase[b];
      if (full) begin
        count++;
        sum += innovation;
      end
      if ((snap_total[b] >= (1 << collection_votes())) &&
          ((snap_diff[b] == snap_total[b]) || (snap_diff[b] == -snap_total[b])))
        saturated_takes++;
      if (snap_total[b] >= (1 << collection_votes()) + 16)
        fail($sformatf("rank %0d lane %0d: collection of %0d votes, full at %0d", rank, l,
                       snap_total[b], 1 << collection_votes()));
    end
    // full lanes of the settle rounds and of the passes after them
    if (settle_pass) round_full_lanes += count;
    else if (settle_mode && !dut.u_pi.mode_init) tail_full_lanes += count;
    if ((count > 0) && !(settle_pass && (ref_rounds - 1 < round_limit() / 4)))
      ref_rate[rank][group] = limit(ref_rate[rank][group] +
                                    floor_shift(sum * reciprocal(count), int'(cfg.trk_kr_shift) + 8),
                                    RATE_LIMIT);
    // a settle round that holds the rates leads by no more than the clocks
    // since the last pass
    lead = read_lead();
    if (settle_pass && (ref_rounds - 1 < round_limit() / 4) && (pass_dt < lead)) lead = pass_dt;
    forward = floor_shift(ref_rate[rank][group] * lead, 8);
    if (!ref_init_pass) begin
      for (int b = 0; b < GROUP_BITS; b++)
        expected.value[b] = pi_target(new_phase[b], forward, int'(cfg.trk_dir_min));
      writes = rank_enabled(rank);
    end
    for (int b = 0; b < MAX_BITS; b++) begin
      expected.low[b]  = expected.value[b];
      expected.high[b] = expected.value[b];
    end
    if (writes) expect_rd.push_back(expected);

    // passes start one interval apart, the first one an interval after hand-off
    if (!ref_init_pass && !dut.u_pi.mode_settle && !settle_mode && (rank == 0) && (group == 0)) begin
      if ((last_pass_take < 0) &&
          ((cycle - 1 - handoff_cycle < longint'(cfg.trk_interval)) ||
           (exact_passes && (cycle - 1 - handoff_cycle != longint'(cfg.trk_interval))))) begin
        fail($sformatf("first pass started %0d clocks after hand-off, interval %0d",
                       cycle - 1 - handoff_cycle, cfg.trk_interval));
      end
      if (last_pass_take < 0) first_passes_checked++;
      // a pass that waits for its writes delays the next one, never the reverse
      if ((last_pass_take >= 0) && (cfg.trk_interval != 0) &&
          ((cycle - last_pass_take < longint'(cfg.trk_interval)) ||
           (exact_passes && (cycle - last_pass_take != longint'(cfg.trk_interval))))) begin
        fail($sformatf(
             "pass started %0d clocks after the previous one, interval %0d",
             cycle - last_pass_take,
             cfg.trk_interval
             ));
      end
      last_pass_take = cycle;
      pass_spacing_checked++;
    end
  endfunction

  // Expected write codes once both count bytes of a rank have arrived. The
  // testbench sees the end of a measurement and the start of its read range a
  // few clocks from where the unit takes them, so the extrapolated code is
  // checked against the range that those clocks allow. A group's gap runs
  // from the measurement that gave it its last count, which a rejected count
  // leaves in place.
  function automatic void reference_counts(int rank);
    int dt;
    int read_start;
    int span_low;
    int span_high;
    int lead;
    bit hold;
    bit restarted;
    bit relearn;
    int lead_shift;
    for (int g = 0; g < GROUPS; g++) read_counts[rank][g] = job_counts[g];
    osc_counts_seen[rank]++;
    dt = int'(cycle - osc_end[rank]);
    if (dt > 65535) dt = 65535;
    osc_end[rank] = cycle;
    restarted = osc_restarted[rank];
    osc_restarted[rank] = 1'b0;
    hold = (dt >= 65535) || restarted;

    // settle leads by the last window interval once a tracking count or a count
    // without a rate has followed the baseline
    lead = int'(cfg.trk_lead);
    if (settle_mode && !osc_lead_on[rank]) lead = 0;
    else if (settle_mode && (window_interval < lead)) lead = window_interval;
    if (baseline_run) osc_lead_on[rank] = 1'b0;
    else if (!settle_mode || hold) osc_lead_on[rank] = 1'b1;
    if (baseline_run) begin
      osc_relearn[rank] = 1'b0;
      for (int g = 0; g < GROUPS; g++) begin
        baseline_count[rank][g] = job_counts[g];
        osc_last[rank][g] = job_counts[g];
        osc_rate_ref[rank][g] = 0;
      end
      for (int l = 0; l < LANES; l++) baseline_code[rank][l] = active_wr[rank][l];
      baseline_known[rank] = 1'b1;
      for (int g = 0; g < GROUPS; g++) begin
        osc_kept[rank][g] = cycle;
        osc_unrated[rank][g] = 1'b0;
      end
      return;
    end
    if (!baseline_known[rank]) return;
    read_start = 0;
    for (int i = jobs.size() - 1; i >= 0; i--) begin
      if ((jobs[i].tbl_start == OSC_READ_IDX) && (jobs[i].rank == rank)) begin
        read_start = int'(jobs[i].cycle);
        break;
      end
    end
    // the lead and the age together are limited to 65535 clocks
    span_low = lead + int'(cfg.trk_osc_wait) / 2 + int'(cycle) - read_start - 2;
    span_high = span_low + 14;
    if (span_low > 65535) span_low = 65535;
    if (span_high > 65535) span_high = 65535;

    // the count after one without a rate takes the lead's power of two as the least shift
    relearn = osc_relearn[rank];
    osc_relearn[rank] = hold;
    lead_shift = 0;
    while (int'(cfg.trk_lead) > (1 << lead_shift)) lead_shift++;

    for (int g = 0; g < GROUPS; g++) begin
      group_write_t expected;
      longint rates[2];
      longint gap_rate;
      longint rate_low;
      longint rate_high;
      int distance;
      int gap;
      bit unrated;
      int shift;
      int gaps[$];
      distance = job_counts[g] - baseline_count[rank][g];
      if (distance < 0) distance = -distance;
      if ((cfg.trk_osc_bound != 0) && (distance > int'(cfg.trk_osc_bound))) begin
        expected_rejects++;
        continue;
      end
      gap = (cycle - osc_kept[rank][g] > 65535) ? 65535 : int'(cycle - osc_kept[rank][g]);
      unrated = (gap >= 65535) || osc_unrated[rank][g];
      osc_kept[rank][g] = cycle;
      osc_unrated[rank][g] = 1'b0;
      shift = (relearn && !unrated) ? lead_shift : int'(cfg.trk_ki_shift);

      // the gaps that the unit may have counted, both sides of a change of the gain shift
      gaps = '{gap - 6, gap + 6};
      if ((gap - 6 <= (1 << shift)) && (gap + 6 > (1 << shift)))
        gaps = '{gap - 6, gap + 6, 1 << shift, (1 << shift) + 1};
      rates[0] = RATE_LIMIT;
      rates[1] = -RATE_LIMIT;
      foreach (gaps[i]) begin
        gap_rate = osc_rate(osc_rate_ref[rank][g], job_counts[g], osc_last[rank][g], gaps[i],
                            shift, unrated);
        if (gap_rate < rates[0]) rates[0] = gap_rate;
        if (gap_rate > rates[1]) rates[1] = gap_rate;
      end
      rate_low  = rates[0] - (unrated ? 0 : 2);
      rate_high = rates[1] + (unrated ? 0 : 2);
      osc_rate_ref[rank][g] = osc_rate(osc_rate_ref[rank][g], job_counts[g], osc_last[rank][g], gap,
                                       shift, unrated);
      osc_last[rank][g] = job_counts[g];
      expected.rank = rank;
      expected.group = g;
      for (int b = 0; b < MAX_BITS; b++) begin
        expected.value[b] = 0;
        expected.low[b]   = 0;
        expected.high[b]  = 0;
      end
      for (int b = 0; b < GROUP_BITS; b++) begin
        int low;
        int high;
        int base;
        int unled;
        low  = 1 << 30;
        high = -(1 << 30);
        base = baseline_code[rank][g*GROUP_BITS+b];
        foreach (rates[i]) begin
          longint rate;
          rate = (i == 0) ? rate_low : rate_high;
          for (int k = 0; k < 2; k++) begin
            int corr;
            corr = osc_correction(job_counts[g], baseline_count[rank][g], rate,
                                  (k == 0) ? span_low : span_high, gain_value, CODE_W);
            if (corr < low) low = corr;
            if (corr > high) high = corr;
          end
        end
        expected.value[b] = base + osc_correction(
            job_counts[g],
            baseline_count[rank][g],
            osc_rate_ref[rank][g],
            span_low,
            gain_value,
            CODE_W
        );
        unled = base + osc_correction(
            job_counts[g],
            baseline_count[rank][g],
            osc_rate_ref[rank][g],
            span_low - lead,
            gain_value,
            CODE_W
        );
        if (settle_mode && (lead != 0) && (b == 0) && (expected.value[b] != unled))
          settle_lead_writes++;
        expected.low[b]  = base + low;
        expected.high[b] = base + high;
      end
      expect_wr.push_back(expected);
    end
  endfunction

  function automatic void check_write();
    group_write_t expected;
    bit is_read;
    is_read = shw.kind == CODE_RD;
    if (shw.mask != '1) fail("shadow write with a partial mask");
    if (is_read ? (expect_rd.size() == 0) : (expect_wr.size() == 0)) begin
      fail($sformatf(
           "unexpected %s write rank %0d group %0d", is_read ? "read" : "write", shw.rank, shw.group
           ));
      return;
    end
    expected = is_read ? expect_rd.pop_front() : expect_wr.pop_front();
    if ((int'(shw.rank) != expected.rank) || (int'(shw.group) != expected.group)) begin
      fail($sformatf(
           "%s write for rank %0d group %0d, expected rank %0d group %0d",
           is_read ? "read" : "write",
           shw.rank,
           shw.group,
           expected.rank,
           expected.group
           ));
      return;
    end
    if (is_read && (shw.limit != expected.limit[0]))
      fail($sformatf("read write rank %0d group %0d with step limit %0d, expected %0d", shw.rank,
                     shw.group, shw.limit, expected.limit));
    for (int b = 0; b < GROUP_BITS; b++) begin
      int got;
      got = int'($signed(shw.value[b]));
      if ((got < expected.low[b]) || (got > expected.high[b])) begin
        fail($sformatf(
             "%s code rank %0d lane %0d: wrote %0d, expected %0d to %0d",
             is_read ? "read" : "write",
             expected.rank,
             expected.group * GROUP_BITS + b,
             got,
             expected.low[b],
             expected.high[b]
             ));
      end
      if (got > CODE_MAX || got < 0) beyond_range_writes++;
      if (is_read) shadow_rd[expected.rank][expected.group*GROUP_BITS+b] = clamp_code(got);
      else shadow_wr[expected.rank][expected.group*GROUP_BITS+b] = clamp_code(got);
    end
    if (is_read) begin
      checked_rd++;
      last_rd_write[expected.rank][expected.group] = cycle;
    end else begin
      checked_wr++;
    end
  endfunction

  // command model

  function automatic void cmd_issue_one();
    if (cmd_kind == int'(JOB_TABLE)) begin
      int index;
      tbl_entry_t entry;
      index = (cmd_start + cmd_index) % TBL_ENTRIES;
      entry = cfg.tbl[index];
      if (entry.kind == CMD_MRR) begin
        mrr_event_t event_item;
        event_item.at   = cycle + MRR_LATENCY;
        event_item.slot = int'(entry.mrr_slot);
        event_item.rank = cmd_rank;
        if (cmd_index == 0) begin
          for (int g = 0; g < GROUPS; g++) begin
            job_counts[g] = osc_base[cmd_rank][g] + $rtoi($floor(4.0 * wr_drift() + 0.5));
            if (cmd_rank == 0) job_counts[g] += osc_glitch;
            if (job_counts[g] < 0) job_counts[g] = 0;
            if (job_counts[g] > 65535) job_counts[g] = 65535;
          end
          if (cmd_rank == 0) osc_glitch = 0;
        end
        for (int g = 0; g < GROUPS; g++) event_item.counts[g] = job_counts[g];
        mrr_queue.push_back(event_item);
        outstanding++;
        retire_at.push_back(event_item.at + 1);
      end
    end else begin
      longint start;
      start = (cycle + 1) * BEATS + 40 + 5 * cmd_rank;
      if (start < next_free) start = next_free;
      place_burst(cmd_rank, start);
      next_free = start + BEATS;
      outstanding++;
      retire_at.push_back(start / BEATS + 1);
    end
    cmd_index++;
    cmd_left--;
  endfunction

  // main model, one step per clock

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      cmd_busy = 1'b0;
      cmd_done_next = 1'b0;
      outstanding = 0;
      retire_at.delete();
      mrr_queue.delete();
      job.ready <= 1'b0;
      job.busy <= 1'b0;
      job.done <= 1'b0;
      job.accepted <= 1'b0;
      job.accepted_kind <= CMD_ACT;
      job.ledger_empty <= 1'b1;
      cres.mrr_valid <= 1'b0;
      cres.mrr_slot <= 1'b0;
      cres.mrr_rank <= '0;
      cres.mrr_data <= '0;
      cres.idle <= 1'b1;
      shw.ready <= 1'b0;
      job_valid_q <= 1'b0;
      shw_held_q <= 1'b0;
      take_seen = 1'b0;
      track_q = 1'b0;
      ref_handed = 1'b0;
      ref_init_due = 1'b0;
      ref_init_pass = 1'b0;
      ref_vote_clear = 1'b0;
      for (int r = 0; r < RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          tally_diff[r][l]  = 0;
          tally_total[r][l] = 0;
          tally_half[r][l]  = 0;
          code_seen[r][l]   = 0;
          code_driven[r][l] = 0;
        end
      end
      for (int l = 0; l < LANES; l++) begin
        pend_step[l] = 0;
        pend_votes[l] = 0;
        last_dq[l] = 1'b0;
      end
      for (int g = 0; g < GROUPS; g++) begin
        pend_rank[g]  = 0;
        last_valid[g] = 1'b0;
        last_rank[g]  = 0;
      end
    end else begin
      // observed handshakes of this clock
      if (shw.valid && shw.ready) check_write();
      if (shw_held_q && (!shw.valid || ({shw.kind, shw.rank, shw.group, shw.value} != shw_payload_q)))
        fail("shadow write changed or withdrawn before it was taken");
      shw_held_q <= shw.valid && !shw.ready;
      shw_payload_q <= {shw.kind, shw.rank, shw.group, shw.value};

      if (job_valid_q && (!job.valid || ({job.kind, job.rank, job.tbl_start, job.tbl_count, job.count}
                                          != job_payload_q)))
        fail("job request changed or withdrawn before it was accepted");
      if (job.valid && !job_valid_q) request_cycle = cycle;
      job_valid_q   <= job.valid && !job.ready;
      job_payload_q <= {job.kind, job.rank, job.tbl_start, job.tbl_count, job.count};

      if (settle_mode && !ctl.busy && (job.valid || shw.valid))
        fail("request while the unit waits for a training window");

      // a wait of settle for its window ends a clock before busy rises again or done is seen
      if (settle_mode && busy_seen && !ctl.busy) window_waiting = 1'b1;
      if (window_waiting && (ctl.busy || ctl.settle_done)) begin
        window_interval = (cycle - window_end > 65535) ? 65535 : int'(cycle - window_end);
        window_end = cycle;
        window_waiting = 1'b0;
      end
      busy_seen = ctl.busy;

      if (job.stop) stop_seen = 1'b1;
      if (evt.ev_osc_reject) rejects_seen++;
      if (ctl.settle_done) begin
        settle_done_seen = 1'b1;
        settle_ok_seen   = ctl.settle_ok;
        settle_done_count++;
      end

      // A settle start initialises the read loop, and so does a start of
      // tracking that no settle handed over to since the last program start.
      // Both clear every collection in the clock of the request.
      ref_vote_clear = 1'b0;
      if (cfg.start) begin
        ref_handed = 1'b0;
        ref_fresh  = 1'b1;
      end
      if (ctl.settle_start) begin
        ref_init_due = 1'b1;
        ref_vote_clear = 1'b1;
        ref_handed = 1'b0;
      end else if (ctl.track && !track_q) begin
        if (!ref_handed) begin
          ref_init_due = 1'b1;
          ref_vote_clear = 1'b1;
        end
        ref_handed = 1'b0;
        handoff_cycle = cycle + 1;
        last_pass_take = -1;
      end
      if (ctl.settle_done) ref_handed = 1'b1;
      track_q = ctl.track;

      if (job.valid && job.ready) begin
        job_log_t item;
        item.cycle = request_cycle;
        item.kind = int'(job.kind);
        item.rank = int'(job.rank);
        item.tbl_start = int'(job.tbl_start);
        item.tbl_count = int'(job.tbl_count);
        item.count = int'(job.count);
        jobs.push_back(item);
        cmd_busy = 1'b1;
        cmd_kind = int'(job.kind);
        cmd_rank = int'(job.rank);
        cmd_start = int'(job.tbl_start);
        cmd_left = (job.kind == JOB_TABLE) ? int'(job.tbl_count) : int'(job.count);
        cmd_index = 0;
        cmd_next = cycle + 1 + rng.range(0, 3);
        cmd_stopped = 1'b0;
      end

      // compare the previous group read with the reference snapshot
      if (take_seen) begin
        for (int b = 0; b < GROUP_BITS; b++) begin
          if ((int'($signed(
                  dut.u_vote.take_diff[b]
              )) != snap_diff[b]) || (int'(dut.u_vote.take_total[b]) != snap_total[b])) begin
            fail($sformatf(
                 "votes rank %0d lane %0d: %0d of %0d, expected %0d of %0d",
                 take_rank_seen,
                 take_group_seen * GROUP_BITS + b,
                 $signed(
                     dut.u_vote.take_diff[b]
                 ),
                 dut.u_vote.take_total[b],
                 snap_diff[b],
                 snap_total[b]
                 ));
          end
        end
      end
      take_seen = dut.u_pi.take;
      if (take_seen) begin
        take_rank_seen  = int'(dut.u_pi.take_rank);
        take_group_seen = int'(dut.u_pi.take_group);
        reference_take(take_rank_seen, take_group_seen);
      end

      // accumulate the previous clock's votes, a read or clear starts a new tally
      for (int r = 0; r < RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          int g;
          bit own;
          bit cleared;
          g = l / GROUP_BITS;
          own = pend_rank[g] == r;
          cleared = (settle_mode && dut.u_vote.clear) || ref_vote_clear ||
              (code_driven[r][l] != code_seen[r][l]) ||
              (dut.u_pi.take && (int'(dut.u_pi.take_rank) == r) && (int'(dut.u_pi.take_group) == g) &&
               (tally_total[r][l] >= (1 << collection_votes())));
          code_seen[r][l] = code_driven[r][l];
          if (cleared) begin
            tally_diff[r][l]  = own ? pend_step[l] : 0;
            tally_total[r][l] = own ? pend_votes[l] : 0;
            tally_half[r][l]  = int'(cycle % 65536);
          end else if (own && (tally_total[r][l] < (1 << collection_votes()))) begin
            if (tally_total[r][l] < (1 << (collection_votes() - 1)))
              tally_half[r][l] = int'(cycle % 65536);
            tally_diff[r][l] += pend_step[l];
            if (tally_diff[r][l] > VOTE_MAX) tally_diff[r][l] = VOTE_MAX;
            if (tally_diff[r][l] < VOTE_MIN) tally_diff[r][l] = VOTE_MIN;
            tally_total[r][l] += pend_votes[l];
            if (tally_total[r][l] > TOTAL_MAX) tally_total[r][l] = TOTAL_MAX;
          end
        end
      end
      count_votes();

      // command model: busy from the clock after acceptance up to the done clock
      job.done <= 1'b0;
      if (cmd_busy) begin
        if (job.stop) cmd_stopped = 1'b1;
        if (cmd_done_next) begin
          cmd_busy = 1'b0;
          cmd_done_next = 1'b0;
          job_done_at.push_back(cycle);
        end else if (cmd_stopped || (cmd_left == 0)) begin
          cmd_done_next = 1'b1;
          job.done <= 1'b1;
        end else if (cycle >= cmd_next) begin
          cmd_issue_one();
          cmd_next = cycle + 1 + ((cmd_kind == int'(JOB_VOTE)) ? rng.range(0, 1) : rng.range(0, 4));
          if (cmd_left == 0) begin
            cmd_done_next = 1'b1;
            job.done <= 1'b1;
          end
        end
      end
      job.busy <= cmd_busy;
      // a stall holds ready low from before the read range is requested
      begin
        bit reading;
        reading = job.valid && (job.kind == JOB_TABLE) && (int'(job.tbl_start) == OSC_READ_IDX);
        if (reading && (read_stall > 0)) read_stall--;
        job.ready <= !cmd_busy && rng.chance(60) && !((read_stall > 0) && (reading || !job.valid));
      end

      // mode-register results
      cres.mrr_valid <= 1'b0;
      if ((mrr_queue.size() > 0) && (mrr_queue[0].at <= cycle + 1)) begin
        mrr_event_t item;
        item = mrr_queue.pop_front();
        cres.mrr_valid <= 1'b1;
        cres.mrr_slot  <= 1'(item.slot);
        cres.mrr_rank  <= RANK_W'(item.rank);
        for (int g = 0; g < GROUPS; g++) begin
          cres.mrr_data[g] <= item.slot ? 8'(item.counts[g] >> 8) : 8'(item.counts[g]);
        end
        mrr_seen++;
        if (item.slot == 1) reference_counts(item.rank);
      end

      while ((retire_at.size() > 0) && (retire_at[0] <= cycle)) begin
        void'(retire_at.pop_front());
        outstanding--;
      end
      cres.idle <= (outstanding == 0) && (mrr_queue.size() == 0);

      // windows, training ones a few clocks after the request or on a grid
      if (training_windows && !hold_windows && dirty && !ctl.busy) begin
        if ((training_period > 0) && (cycle % training_period != 0)) begin
          training_delay = 0;
        end else if (training_delay == 0) begin
          for (int r = 0; r < RANKS; r++) begin
            for (int l = 0; l < LANES; l++) begin
              active_rd[r][l] = shadow_rd[r][l];
              active_wr[r][l] = shadow_wr[r][l];
            end
          end
          windows_applied++;
          training_delay = rng.range(3, 40);
        end else begin
          training_delay--;
        end
      end
      if ((win_period > 0) && (cycle >= next_window)) begin
        for (int r = 0; r < RANKS; r++) begin
          for (int g = 0; g < GROUPS; g++) begin
            if (rank_enabled(
                    r
                ) && (last_rd_write[r][g] > 0) && (cycle - last_rd_write[r][g] > oldest_target))
              oldest_target = cycle - last_rd_write[r][g];
          end
        end
        for (int r = 0; r < RANKS; r++) begin
          for (int l = 0; l < LANES; l++) begin
            int step;
            step = shadow_rd[r][l] - active_rd[r][l];
            if (step > 2) step = 2;
            if (step < -2) step = -2;
            active_rd[r][l] += step;
            step = shadow_wr[r][l] - active_wr[r][l];
            if (step > 2) step = 2;
            if (step < -2) step = -2;
            active_wr[r][l] += step;
          end
        end
        windows_applied++;
        next_window += win_period;
      end

      dirty = 1'b0;
      for (int r = 0; r < RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          if ((shadow_rd[r][l] != active_rd[r][l]) || (shadow_wr[r][l] != active_wr[r][l]))
            dirty = 1'b1;
          code.rd[r][l] <= CODE_W'(active_rd[r][l]);
          code_driven[r][l] = active_rd[r][l];
          code.wr[r][l] <= CODE_W'(active_wr[r][l]);
        end
      end
      code.dirty_any <= dirty;
      shw.ready <= rng.chance(shadow_ready_pct);

      // normal traffic
      if (rng.chance(traffic_pct)) begin
        int rank;
        longint start;
        rank = rng.range(0, RANKS - 1);
        if (rank_enabled(rank)) begin
          start = (cycle + 3) * BEATS + rng.range(0, BEATS - 1);
          if (start < next_free) start = next_free;
          if (start < (cycle + RING - 4) * BEATS) begin
            place_burst(rank, start);
            next_free = start + BEATS + (rng.chance(adjacent_pct) ? 0 : rng.range(1, 20));
          end
        end
      end

      // slice outputs of the next clock
      begin
        int slot;
        slot = int'((cycle + 1) % RING);
        for (int l = 0; l < LANES; l++) begin
          rd_dq[l]   <= ring_dq[slot][l];
          rd_edge[l] <= ring_edge[slot][l];
        end
        for (int g = 0; g < GROUPS; g++) begin
          rd_valid[g] <= ring_valid[slot][g];
          rd_rank[g]  <= ring_rank[slot][g];
        end
        clear_slot(int'(cycle % RING));
      end
    end
  end

  // test control

  // tasks act in the middle of a clock, away from the edge the unit samples
  task automatic tick(int count = 1);
    repeat (count) begin
      @(posedge clk);
      #0.5;
    end
  endtask

  // largest read error over every lane now, and its rank and lane as one index
  function automatic real read_error_now(output int worst_lane);
    real worst;
    worst = 0.0;
    worst_lane = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        real error;
        error = real'(active_rd[r][l]) - true_centre(r, l);
        if (error < 0.0) error = -error;
        if (error > worst) begin
          worst = error;
          worst_lane = r * LANES + l;
        end
      end
    end
    return worst;
  endfunction

  // read codes at each lane's centre, moved by up to offset steps either way
  function automatic void place_read_codes(int offset);
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        active_rd[r][l] = clamp_code(int'($floor(centre[r][l] + 0.5)) + rng.range(-offset, offset));
        shadow_rd[r][l] = active_rd[r][l];
      end
    end
  endfunction

  // passes are spaced by the interval only within one run of tracking
  task automatic stop_tracking();
    ctl.track = 1'b0;
    tick(2);
    wait_busy_low(3000, "end of tracking");
    expect_rd.delete();
    last_pass_take = -1;
  endtask

  task automatic wait_busy_low(int limit, string what);
    int waited;
    waited = 0;
    while (ctl.busy && (waited < limit)) begin
      tick();
      waited++;
    end
    if (ctl.busy) fail($sformatf("busy still high %0d clocks into %s", limit, what));
  endtask

  task automatic start_test(string name);
    test_errors = 0;
    $display("-- %s", name);
    rst_n = 1'b0;
    ctl.settle_start = 1'b0;
    ctl.settle_abort = 1'b0;
    ctl.baseline = 1'b0;
    ctl.track = 1'b0;
    ctl.baseline_rank = '0;
    jitter = 0;
    traffic_pct = 0;
    adjacent_pct = 20;
    rd_rate = 0.0;
    wr_rate = 0.0;
    drift_start = 0;
    drift_end = 64'sd1 << 62;
    training_windows = 1'b0;
    hold_windows = 1'b0;
    training_delay = 5;
    training_period = 0;
    win_period = 0;
    next_window = 0;
    windows_applied = 0;
    shadow_ready_pct = 70;
    next_free = 0;
    expect_rd.delete();
    expect_wr.delete();
    jobs.delete();
    job_done_at.delete();
    checked_rd = 0;
    checked_wr = 0;
    beyond_range_writes = 0;
    saturated_takes = 0;
    last_pass_take = -1;
    last_any_take = -1;
    ref_fresh = 1'b1;
    osc_glitch = 0;
    read_stall = 0;
    handoff_cycle = 0;
    first_passes_checked = 0;
    exact_passes = 1'b1;
    pass_spacing_checked = 0;
    baseline_run = 1'b0;
    settle_mode = 1'b0;
    stop_seen = 1'b0;
    settle_done_seen = 1'b0;
    settle_done_count = 0;
    mrr_seen = 0;
    expected_rejects = 0;
    rejects_seen = 0;
    oldest_target = 0;
    settle_lead_writes = 0;
    window_waiting = 1'b0;
    busy_seen = 1'b0;
    window_end = 0;
    window_interval = 0;
    for (int r = 0; r < RANKS; r++) begin
      baseline_known[r] = 1'b0;
      osc_lead_on[r] = 1'b0;
      osc_restarted[r] = 1'b0;
      osc_relearn[r] = 1'b0;
      osc_end[r] = 0;
      osc_counts_seen[r] = 0;
      for (int g = 0; g < GROUPS; g++) begin
        osc_kept[r][g] = 0;
        osc_unrated[r][g] = 1'b0;
      end
      for (int g = 0; g < GROUPS; g++) last_rd_write[r][g] = 0;
      for (int g = 0; g < GROUPS; g++) osc_base[r][g] = rng.range(1500, 2500);
      for (int l = 0; l < LANES; l++) begin
        centre[r][l] = real'(CENTRE + rng.range(-24, 24)) + real'(rng.range(1, 99)) / 100.0;
        active_rd[r][l] = CENTRE;
        shadow_rd[r][l] = CENTRE;
        active_wr[r][l] = CENTRE + rng.range(-20, 20);
        shadow_wr[r][l] = active_wr[r][l];
        ref_phase[r][l] = 0;
        ref_sum[r][l] = 0;
      end
      for (int g = 0; g < GROUPS; g++) ref_rate[r][g] = 0;
    end
    for (int s = 0; s < RING; s++) clear_slot(s);

    // no result writes, every lane live
    evt.res_we = 1'b0;
    evt.res_rank = '0;
    evt.res_kind = 1'b0;
    evt.res_lane = '0;
    evt.res_data = '0;

    // settings
    cfg.rank_en = '1;
    cfg.start = 1'b0;
    cfg.n_reads = 6'd8;
    cfg.settle_rounds = 8'd16;
    cfg.settle_check = 3'd2;
    cfg.settle_bound = 8'd24;
    cfg.settle_reads = 8'd64;
    cfg.settle_votes = 4'd8;
    cfg.trk_kp_shift = 4'd1;
    cfg.trk_kr_shift = 4'd7;
    cfg.trk_votes = 4'd8;
    cfg.trk_det_gain = 8'd48;
    cfg.trk_dir_min = 8'd4;
    cfg.trk_ki_shift = 4'd14;
    cfg.trk_lead = 16'd4500;
    cfg.trk_osc_bound = 16'd0;
    cfg.trk_interval = 16'd0;
    cfg.trk_osc_period = 16'd0;
    cfg.trk_osc_wait = 16'd150;
    cfg.trk_wr_gain = 16'd64;
    gain_value = 64;
    cfg.trk_osc_start_idx = 5'(OSC_START_IDX);
    cfg.trk_osc_start_cnt = 6'd1;
    cfg.trk_osc_read_idx = 5'(OSC_READ_IDX);
    cfg.trk_osc_read_cnt = 6'd2;
    for (int i = 0; i < TBL_ENTRIES; i++) cfg.tbl[i] = '0;
    cfg.tbl[OSC_START_IDX].kind = CMD_MRW;
    cfg.tbl[OSC_READ_IDX].kind = CMD_MRR;
    cfg.tbl[OSC_READ_IDX].mrr_slot = 1'b0;
    cfg.tbl[OSC_READ_IDX+1].kind = CMD_MRR;
    cfg.tbl[OSC_READ_IDX+1].mrr_slot = 1'b1;

    tick(4);
    rst_n = 1'b1;
    tick(2);
  endtask

  task automatic end_test(string name);
    if (expect_rd.size() != 0) fail($sformatf("%0d read writes never arrived", expect_rd.size()));
    if (expect_wr.size() != 0) fail($sformatf("%0d write writes never arrived", expect_wr.size()));
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s (read writes %0d, write writes %0d, windows %0d)", name, checked_rd,
               checked_wr, windows_applied);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, test_errors);
    end
  endtask

  task automatic pulse_baseline(int rank);
    int first_job;
    first_job = jobs.size();
    baseline_run = 1'b1;
    ctl.baseline_rank = RANK_W'(rank);
    ctl.baseline = 1'b1;
    tick();
    ctl.baseline = 1'b0;
    tick();
    if (!ctl.busy) fail("busy not raised after the baseline pulse");
    wait_busy_low(4000, "baseline");
    baseline_run = 1'b0;
    check_osc_jobs(first_job, rank);
  endtask

  // one oscillator run, the start range and then the read range after the wait
  function automatic void check_osc_jobs(int first, int rank);
    if (jobs.size() < first + 2) begin
      fail($sformatf("oscillator run of rank %0d issued %0d jobs", rank, jobs.size() - first));
      return;
    end
    if ((jobs[first].kind != int'(JOB_TABLE)) || (jobs[first].tbl_start != OSC_START_IDX) ||
        (jobs[first].tbl_count != 1) || (jobs[first].rank != rank))
      fail("first oscillator job is not the start range");
    if ((jobs[first+1].kind != int'(JOB_TABLE)) || (jobs[first+1].tbl_start != OSC_READ_IDX) ||
        (jobs[first+1].tbl_count != 2) || (jobs[first+1].rank != rank))
      fail("second oscillator job is not the read range");
    if ((job_done_at.size() > first) &&
        (jobs[first+1].cycle - job_done_at[first] < longint'(cfg.trk_osc_wait)))
      fail($sformatf(
           "read range %0d clocks after the start range ended, wait is %0d",
           jobs[first+1].cycle - job_done_at[first],
           cfg.trk_osc_wait
           ));
  endfunction

  task automatic pulse_settle();
    settle_done_seen = 1'b0;
    ref_rounds = 0;
    ref_over = 1'b0;
    ctl.settle_start = 1'b1;
    tick();
    ctl.settle_start = 1'b0;
  endtask

  task automatic run_settle(int limit, output bit ok, output int rounds);
    int first_job;
    int waited;
    first_job = jobs.size();
    round_full_lanes = 0;
    tail_full_lanes = 0;
    settle_mode = 1'b1;
    training_windows = 1'b1;
    pulse_settle();
    tick();
    if (!ctl.busy) fail("busy not raised after settle start");
    waited = 0;
    while (!settle_done_seen && (waited < limit)) begin
      tick();
      waited++;
    end
    settle_mode = 1'b0;
    training_windows = 1'b0;
    ok = settle_ok_seen;
    rounds = ref_rounds;
    if (!settle_done_seen) begin
      fail($sformatf("settle not done after %0d clocks", limit));
      return;
    end
    check_settle_jobs(first_job);
    // the passes after the rounds take the votes of reads of their own
    if ((round_full_lanes > 0) && (tail_full_lanes == 0))
      fail($sformatf("no full lane in the passes after the settle rounds (%0d in the rounds)",
                     round_full_lanes));
  endtask

  int round_jobs_seen;
  int settle_osc_runs;

  // Settle vote jobs from index on, in turn over the enabled ranks from the
  // lowest; votes counts the jobs of the step so far.
  function automatic void take_vote_jobs(inout int index, inout int votes, input int ranks);
    while ((index < jobs.size()) && (jobs[index].kind == int'(JOB_VOTE))) begin
      int expected_rank;
      int n;
      expected_rank = 0;
      n = 0;
      for (int r = 0; r < RANKS; r++) begin
        if (rank_enabled(r)) begin
          if (n == votes % ranks) expected_rank = r;
          n++;
        end
      end
      if ((jobs[index].rank != expected_rank) || (jobs[index].count != int'(cfg.n_reads)))
        fail($sformatf(
             "settle vote job %0d is rank %0d count %0d, expected rank %0d",
             votes,
             jobs[index].rank,
             jobs[index].count,
             expected_rank
             ));
      votes++;
      index++;
    end
  endfunction

  // Rounds of vote passes over the enabled ranks, READS per rank, then two
  // oscillator sets, each followed by the reads of one more round for the pass
  // after it. Without a rank to measure, the reads of one more round follow
  // the rounds.
  function automatic void check_settle_jobs(int first);
    int index;
    int votes;
    int ranks;
    int passes;
    int batch;
    int measured;
    int set_runs;
    int set_first;
    passes = (((cfg.settle_reads == 0) ? 64 : int'(cfg.settle_reads)) +
              ((cfg.n_reads == 0) ? 1 : int'(cfg.n_reads)) - 1) /
        ((cfg.n_reads == 0) ? 1 : int'(cfg.n_reads));
    index = first;
    votes = 0;
    ranks = 0;
    measured = 0;
    for (int r = 0; r < RANKS; r++) begin
      if (rank_enabled(r)) ranks++;
    end
    batch = ranks * passes;
    take_vote_jobs(index, votes, ranks);
    if (votes % batch != 0)
      fail($sformatf("%0d vote jobs for %0d ranks of %0d passes", votes, ranks, passes));
    round_jobs_seen = votes / batch;
    for (int set = 0; set < 2; set++) begin
      set_runs = 0;
      for (int r = 0; r < RANKS; r++) begin
        if (!(rank_enabled(r) && baseline_known[r])) continue;
        check_osc_jobs(index, r);
        index += 2;
        measured++;
        set_runs++;
      end
      if (set_runs == 0) break;
      set_first = votes;
      take_vote_jobs(index, votes, ranks);
      if (votes - set_first != batch)
        fail($sformatf("%0d vote jobs after oscillator set %0d, expected %0d", votes - set_first, set,
                       batch));
    end
    // the last batch before the end is the reads of the pass after the rounds
    if (measured == 0) round_jobs_seen--;
    if (index != jobs.size())
      fail($sformatf("%0d jobs after the settle oscillator sets", jobs.size() - index));
    settle_osc_runs = measured;
  endfunction

  // tests

  task automatic test_baseline_write();
    int first;
    int period;
    longint starts[$];
    period = 400 + 300 * RANKS;
    start_test("baseline_write");
    for (int r = 0; r < RANKS; r++) pulse_baseline(r);
    if (evt.trk_status[31:16] != 16'(baseline_count[0][0]))
      fail($sformatf(
           "status count %0d, rank 0 group 0 read %0d", evt.trk_status[31:16], baseline_count[0][0]
           ));
    if (evt.trk_status[7:4] != 4'((1 << RANKS) - 1)) fail("status baseline bits");

    // write loop alone, drift up with a positive gain
    drift_start = cycle;
    wr_rate = 1.0 / 150.0;
    win_period = 500;
    next_window = cycle + 250;
    cfg.trk_osc_period = 16'(period);
    first = jobs.size();
    ctl.track = 1'b1;
    tick(period * 8);
    if (evt.trk_status[1:0] != 2'd3) fail("status does not show tracking");
    ctl.track = 1'b0;
    tick(2);
    wait_busy_low(3000, "end of tracking");
    tick(20);
    for (int i = first; i < jobs.size(); i++) begin
      if ((jobs[i].tbl_start == OSC_START_IDX) && (jobs[i].rank == 0))
        starts.push_back(jobs[i].cycle);
    end
    if (starts.size() < 6) fail($sformatf("only %0d oscillator runs of rank 0", starts.size()));
    for (int i = 1; i < starts.size(); i++) begin
      if (starts[i] - starts[i-1] != longint'(period))
        fail($sformatf(
             "oscillator runs %0d clocks apart, period %0d", starts[i] - starts[i-1], period));
    end

    // sign and scale: gain 64 turns four counts per step into one fine step per step of drift
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        real moved;
        real drift;
        moved = real'(osc_correction(read_counts[r][g], baseline_count[r][g], 0, 0, 64, CODE_W));
        drift = real'(read_counts[r][g] - baseline_count[r][g]) / 4.0;
        if ((moved < drift - 1.0) || (moved > drift + 1.0) || (moved <= 0.0))
          fail($sformatf(
               "rank %0d group %0d corrected %0.1f steps for %0.1f steps of drift",
               r,
               g,
               moved,
               drift
               ));
      end
    end
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (shadow_wr[r][l] <= baseline_code[r][l])
          fail($sformatf("write code rank %0d lane %0d did not follow the drift up", r, l));
      end
    end

    // a period too short for a whole set still serves every rank in turn
    cfg.trk_osc_period = 16'd250;
    first = jobs.size();
    ctl.track = 1'b1;
    tick(250 * 6 * RANKS);
    ctl.track = 1'b0;
    tick(2);
    wait_busy_low(3000, "end of tracking");
    tick(20);
    // a measurement cut short by the end of tracking writes nothing
    expect_wr.delete();
    for (int r = 0; r < RANKS; r++) begin
      int runs;
      runs = 0;
      for (int i = first; i < jobs.size(); i++) begin
        if ((jobs[i].tbl_start == OSC_START_IDX) && (jobs[i].rank == r)) runs++;
      end
      if (runs < 2) fail($sformatf("rank %0d measured %0d times with an overrun period", r, runs));
    end
    begin
      int previous;
      previous = -1;
      for (int i = first; i < jobs.size(); i++) begin
        if (jobs[i].tbl_start != OSC_START_IDX) continue;
        if ((previous >= 0) && (jobs[i].rank != (previous + 1) % RANKS))
          fail($sformatf("rank %0d measured after rank %0d, not in turn", jobs[i].rank, previous));
        previous = jobs[i].rank;
      end
    end

    // negative gain, large enough to reach the correction limit
    cfg.trk_wr_gain = 16'hF000;
    gain_value = -4096;
    cfg.trk_osc_period = 16'(period);
    ctl.track = 1'b1;
    tick(period * 3);
    ctl.track = 1'b0;
    tick(2);
    wait_busy_low(3000, "end of tracking");
    tick(20);
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (shadow_wr[r][l] >= baseline_code[r][l])
          fail($sformatf("write code rank %0d lane %0d did not move down with a negative gain", r, l
               ));
      end
    end
    end_test("baseline_write");
  endtask

  task automatic test_settle(string name, int jitter_steps, int offset, int rounds_limit, int reads,
                             bit exact_finish);
    bit ok;
    int rounds;
    start_test(name);
    jitter = jitter_steps;
    cfg.trk_det_gain = 8'((jitter_steps == 0) ? 32 : jitter_steps * 16);
    cfg.settle_rounds = 8'(rounds_limit);
    cfg.n_reads = 6'(reads);
    pulse_baseline(0);
    drift_start = cycle;
    wr_rate = 1.0 / 400.0;
    place_read_codes(offset);
    tick(10);
    run_settle(400000, ok, rounds);
    if (ok != !ref_over)
      fail($sformatf("settle ok %0d, reference check over bound %0d", ok, ref_over));
    if (round_jobs_seen != rounds)
      fail($sformatf("%0d vote rounds for %0d decision passes", round_jobs_seen, rounds));
    if (rounds != round_limit())
      fail($sformatf("settle ended after %0d rounds, expected %0d", rounds, round_limit()));
    if (settle_osc_runs != 2)
      fail($sformatf("%0d oscillator runs in settle, expected 2", settle_osc_runs));
    if (evt.trk_status[2] != ok) fail("status settle result");
    if (int'(evt.trk_status[15:8]) != rounds) fail("status rounds");
    if (exact_finish && ok) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          real error;
          error = real'(active_rd[r][l]) - true_centre(r, l);
          if ((error > 1.0) || (error < -1.0))
            fail($sformatf("rank %0d lane %0d settled %0.2f steps from its centre", r, l, error));
        end
      end
    end
    $display("   %0d rounds, ok %0d", rounds, ok);
    if (settle_done_count != 1) fail("settle done count");
    end_test(name);
  endtask

  // Settle under a read ramp that starts with it. Tracking starts at hand-off,
  // so the hand-off codes must lie within the tracking target of the centre
  // that their last pass aimed at (LEAD clocks after it), and within a step of
  // it on average. Tracking then runs on for six grant periods. With settle
  // windows on the grant grid its worst error is held to the limit of a
  // restart under a running ramp. Prompt settle windows apply the tracking
  // lead a grant interval early, so there the error is only printed.
  task automatic test_settle_ramp(string name, int jitter_steps, bit grid);
    bit ok;
    int rounds;
    real offset_mean;
    real offset_low;
    real offset_high;
    real worst;
    longint worst_at;
    longint handoff_cycle;
    start_test(name);
    jitter = jitter_steps;
    cfg.trk_det_gain = 8'(16 * jitter_steps);
    traffic_pct = 4 * RANKS;
    cfg.n_reads = 6'd4;
    cfg.trk_lead = 16'd8000;
    cfg.trk_interval = 16'd1024;
    // Prompt rounds learn the rate slowly. After 40 of them the hand-off codes
    // of the small configuration lie about a step behind on average, so the
    // prompt cases are given 80.
    cfg.settle_rounds = 8'(grid ? 16 : 80);
    // A settle on the grant grid lasts about 34 steps of the ramp, and six
    // grant periods of tracking follow, so its ramp starts from a quarter of
    // the code range.
    if (grid) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int l = 0; l < LANES; l++)
          centre[r][l] = real'(CENTRE / 2 + rng.range(-12, 12)) + real'(rng.range(1, 99)) / 100.0;
      end
    end
    place_read_codes(grid ? 2 : 4);
    drift_start = cycle;
    rd_rate = 1.0 / 4000.0;
    tick(10);
    training_period = grid ? 8000 : 0;
    run_settle(400000, ok, rounds);
    training_period = 0;
    if (!ok) fail($sformatf("settle under the ramp not settled after %0d rounds", rounds));
    offset_mean = 0.0;
    offset_low  = 100.0;
    offset_high = -100.0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        real offset;
        offset = real'(active_rd[r][l]) - true_centre(r, l) -
            rd_rate * real'(last_any_take + read_lead() - cycle);
        offset_mean += offset;
        if (offset < offset_low) offset_low = offset;
        if (offset > offset_high) offset_high = offset;
      end
    end
    offset_mean /= real'(RANKS * LANES);
    $display(
        "   %0d rounds, hand-off codes %0.2f steps from the centre on average (%0.2f to %0.2f)",
        rounds, offset_mean, offset_low, offset_high);
    handoff_cycle = cycle;
    if ((offset_mean < -1.0) || (offset_mean > 1.0))
      fail($sformatf("hand-off codes %0.2f steps from the centre on average, limit 1", offset_mean
           ));
    if ((offset_low < -3.0) || (offset_high > 3.0))
      fail($sformatf(
           "hand-off codes %0.2f to %0.2f steps from the centre, limit 3", offset_low, offset_high
           ));

    // tracking from the hand-off codes, the first grant a window period on
    win_period = 8000;
    next_window = grid ? next_grant(8000, 1'b1) : cycle + 8000;
    ctl.track = 1'b1;
    worst = 0.0;
    for (int t = 0; t < 48000; t += 50) begin
      real now;
      int  lane;
      tick(50);
      now = read_error_now(lane);
      if (now > worst) begin
        worst = now;
        worst_at = cycle;
      end
    end
    stop_tracking();
    $display("   worst read error %0.2f steps while tracking, %0d clocks after hand-off", worst,
             worst_at - handoff_cycle);
    if (grid && (worst > 3.5))
      fail($sformatf("read error %0.2f steps while tracking exceeds 3.5", worst));
    end_test(name);
  endtask

  task automatic test_settle_abort();
    bit ok;
    int rounds;
    int waited;
    start_test("settle_abort");
    jitter = 0;
    place_read_codes(3);

    // abort while the vote job runs
    settle_mode = 1'b1;
    training_windows = 1'b1;
    cfg.n_reads = 6'd32;
    pulse_settle();
    waited = 0;
    while (!(cmd_busy && (cmd_kind == int'(JOB_VOTE)) && (cmd_index > 4)) && (waited < 2000)) begin
      tick();
      waited++;
    end
    stop_seen = 1'b0;
    ctl.settle_abort = 1'b1;
    tick();
    ctl.settle_abort = 1'b0;
    waited = 0;
    while (ctl.busy && (waited < 100)) begin
      tick();
      waited++;
    end
    if (ctl.busy) fail("busy still high 100 clocks after the abort");
    if (!stop_seen) fail("the running vote job was not stopped");
    if (cmd_busy) fail("job still running after busy fell");
    expect_rd.delete();
    tick(300);
    if (settle_done_seen) fail("settle done after an abort");
    if (shw.valid || job.valid) fail("requests after the abort");

    // abort while waiting for a window
    cfg.n_reads  = 6'd8;
    hold_windows = 1'b1;
    pulse_settle();
    waited = 0;
    tick(4);
    while ((ctl.busy || !dirty) && (waited < 4000)) begin
      tick();
      waited++;
    end
    tick(20);
    if (ctl.busy || !dirty) fail("settle never waited for a window");
    ctl.settle_abort = 1'b1;
    tick();
    ctl.settle_abort = 1'b0;
    tick(200);
    if (settle_done_seen) fail("settle done after an abort in the window wait");
    if (ctl.busy || (evt.trk_status[1:0] != 2'd0)) fail("unit not idle after the abort");
    hold_windows = 1'b0;
    settle_mode = 1'b0;
    training_windows = 1'b0;
    tick(100);

    // a full settle afterwards
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) shadow_rd[r][l] = active_rd[r][l];
    end
    run_settle(400000, ok, rounds);
    if (!ok) fail("settle after an abort did not converge");
    end_test("settle_abort");
  endtask

  task automatic test_track(string name, int clocks, int jitter_steps, bit ramp, bit random_gains,
                            int window, bit check_error);
    real worst;
    int  worst_lane;
    start_test(name);
    jitter = jitter_steps;
    traffic_pct = 4 * RANKS;
    cfg.trk_interval = 16'd1024;
    if (random_gains) begin
      cfg.trk_kp_shift = 4'(rng.range(0, 15));
      cfg.trk_ki_shift = 4'(rng.range(0, 15));
      cfg.trk_interval = 16'(rng.range(2 * RANKS * LANES, 3 * RANKS * LANES));
      traffic_pct = 10 * RANKS;
      $display("   kp %0d ki %0d interval %0d", cfg.trk_kp_shift, cfg.trk_ki_shift,
               cfg.trk_interval);
    end
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        int start;
        start = int'($floor(centre[r][l] + 0.5));
        if (random_gains) start += rng.range(-8, 8);
        active_rd[r][l] = clamp_code(start);
        shadow_rd[r][l] = active_rd[r][l];
      end
    end
    if (random_gains) begin
      // one lane pressed against the top of the range
      centre[0][1] = real'(CODE_MAX) + 3.0;
      active_rd[0][1] = CODE_MAX - 1;
      shadow_rd[0][1] = CODE_MAX - 1;
      rd_rate = 1.0 / 1500.0;
    end
    // the first grant comes one window period after hand-off, as after a settle window
    win_period  = window;
    next_window = random_gains ? cycle + rng.range(1, window) : cycle + window + rng.range(0, 50);
    tick(5);
    drift_start = cycle;
    if (ramp) rd_rate = 1.0 / 4000.0;
    if (check_error) shadow_ready_pct = 100;
    ctl.track = 1'b1;
    worst = 0.0;
    worst_lane = 0;
    for (int t = 0; t < clocks; t += 50) begin
      tick(50);
      if (check_error) begin
        real now;
        int  lane;
        now = read_error_now(lane);
        if (now > worst) begin
          worst = now;
          worst_lane = lane;
        end
      end
    end
    stop_tracking();
    if (pass_spacing_checked < 2) fail("fewer than two tracking passes");
    if (check_error) begin
      longint bound;
      bound = longint'(cfg.trk_interval) + longint'(RANKS * LANES) + 16;
      $display("   oldest read target at a window %0d clocks, bound %0d", oldest_target, bound);
      if (oldest_target > bound)
        fail($sformatf(
             "a window applied a read target %0d clocks old, bound %0d", oldest_target, bound));
      $display("   worst read error %0.2f steps (rank %0d lane %0d)", worst, worst_lane / LANES,
               worst_lane % LANES);
      if (worst > 3.0) fail($sformatf("read error %0.2f steps exceeds 3", worst));
    end
    if (random_gains && (beyond_range_writes == 0)) fail("no write past the range end was seen");
    end_test(name);
  endtask

  task automatic test_saturate();
    start_test("vote_saturate");
    jitter = 0;
    traffic_pct = 100;
    adjacent_pct = 100;
    cfg.rank_en = 1;
    cfg.trk_interval = 16'd9000;
    cfg.trk_votes = 4'd12;
    for (int l = 0; l < LANES; l++) begin
      centre[0][l] = real'(CENTRE) + 20.5;
      active_rd[0][l] = CENTRE;
      shadow_rd[0][l] = CENTRE;
    end
    ctl.track = 1'b1;
    tick(20000);
    ctl.track = 1'b0;
    tick(2);
    wait_busy_low(3000, "end of tracking");
    expect_rd.delete();
    if (saturated_takes == 0) fail("no lane filled a one-sided collection");
    end_test("vote_saturate");
  endtask

  task automatic test_track_stop();
    int waited;
    int jobs_at_stop;
    int first_job;
    bit held_at_stop;
    start_test("track_stop");
    pulse_baseline(0);
    cfg.trk_osc_period = 16'd400;
    cfg.trk_osc_wait = 16'd200;
    cfg.trk_interval = 16'(RANKS * LANES + 12);
    traffic_pct = 5;
    shadow_ready_pct = 10;
    exact_passes = 1'b0;
    first_job = jobs.size();
    ctl.track = 1'b1;
    waited = 0;
    tick(1500);
    while (!(cmd_busy && (cmd_kind == int'(JOB_TABLE)) && (cmd_start == OSC_READ_IDX) &&
             dut.u_pi.busy && dut.u_pi.out_valid) && (waited < 20000)) begin
      tick();
      waited++;
    end
    stop_seen = 1'b0;
    jobs_at_stop = jobs.size();
    if (!dut.u_pi.busy) fail("no pass running when tracking ends");
    for (int i = first_job; i < jobs.size(); i++) begin
      if (jobs[i].rank != 0)
        fail($sformatf("oscillator job for rank %0d, which has no baseline", jobs[i].rank));
    end
    ctl.track = 1'b0;
    held_at_stop = shw.valid && !shw.ready;
    tick();
    // only a write already presented may still complete
    waited = 0;
    while (ctl.busy && (waited < 500)) begin
      if (shw.valid && !held_at_stop) fail("new shadow write presented after tracking ended");
      if (shw.valid && shw.ready) held_at_stop = 1'b0;
      tick();
      waited++;
    end
    wait_busy_low(10, "end of tracking");
    if (stop_seen) fail("the job in progress was stopped at the end of tracking");
    if (cmd_busy) fail("job still running after busy fell");
    if (jobs.size() != jobs_at_stop) fail("job started after tracking ended");
    expect_rd.delete();
    expect_wr.delete();
    for (int i = 0; i < 2000; i++) begin
      tick();
      if (shw.valid || job.valid || ctl.busy) begin
        fail("activity after tracking ended");
        break;
      end
    end
    end_test("track_stop");
  endtask

  // the write loop alone under a write ramp for a number of measurement periods
  task automatic track_write_ramp(real rate, int periods);
    int period;
    period = 400 + 300 * RANKS;
    drift_start = cycle;
    wr_rate = rate;
    win_period = 500;
    next_window = cycle + 250;
    cfg.trk_osc_period = 16'(period);
    ctl.track = 1'b1;
    tick(period * periods);
    ctl.track = 1'b0;
    tick(2);
    wait_busy_low(3000, "end of tracking");
    tick(20);
  endtask

  // A restart under a write ramp. The restart clears the rate and its first
  // count gives none, so the second settle target of a rank that has tracked
  // since its baseline is led by the rate of the two settle counts, and some
  // of those targets must differ from the targets without the lead. The lead
  // is set below the shortest settle round, so the design must take all of
  // it. The second count takes the power of two at or above the lead as its
  // least shift. The codes start low and a fast rate gain learns the ramp
  // within a few counts in tracking, so the ramp stays inside the code range.
  task automatic test_restart_write();
    bit ok;
    int rounds;
    int first_job;
    int per_round;
    longint shortest;
    longint round_start[$];
    start_test("restart_write");
    cfg.trk_lead = 16'd150;
    cfg.trk_ki_shift = 4'd10;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        active_wr[r][l] = rng.range(4, 12);
        shadow_wr[r][l] = active_wr[r][l];
      end
      pulse_baseline(r);
    end
    track_write_ramp(1.0 / 100.0, 5);
    expect_rd.delete();
    expect_wr.delete();
    win_period = 0;

    place_read_codes(2);
    first_job = jobs.size();
    run_settle(400000, ok, rounds);
    per_round = RANKS * ((64 + int'(cfg.n_reads) - 1) / int'(cfg.n_reads));
    // the reads after the rounds follow the oscillator sets and start no round
    for (int i = first_job; (i < jobs.size()) && (i < first_job + rounds * per_round); i += per_round) begin
      if (jobs[i].kind == int'(JOB_VOTE)) round_start.push_back(jobs[i].cycle);
    end
    shortest = 64'sd1 << 40;
    for (int i = 1; i < round_start.size(); i++) begin
      if (round_start[i] - round_start[i-1] < shortest)
        shortest = round_start[i] - round_start[i-1];
    end
    if ((round_start.size() < 2) || (shortest <= longint'(cfg.trk_lead)))
      fail($sformatf(
           "%0d settle rounds, shortest %0d clocks, lead %0d",
           round_start.size(),
           shortest,
           cfg.trk_lead
           ));
    if (settle_osc_runs != 2 * RANKS)
      fail($sformatf("%0d oscillator runs in settle, expected %0d", settle_osc_runs, 2 * RANKS));
    if (settle_lead_writes == 0) fail("no settle write target of a tracked rank took the lead");
    $display("   %0d settle write targets moved by the lead", settle_lead_writes);
    end_test("restart_write");
  endtask

  // first tracking grant, on the fixed grid of the settle windows or at random
  function automatic longint next_grant(int grant_period, bit grid);
    if (grid) return (cycle / longint'(grant_period) + 1) * longint'(grant_period);
    return cycle + longint'(rng.range(50, grant_period));
  endfunction

  // A restart after a stop, on a channel of one or three steps of jitter. The
  // ramp runs from the hand-off of a program's settle to the stop, and then
  // either stops with tracking or runs on through the stop and after it. The restart's settle must hand over codes
  // that tracking keeps within three steps of their centres and inside their
  // eyes. Tracking grants come every 1,000 clocks or on the 8,000-clock grid,
  // and the restart's settle windows are prompt or on the same grid. Under a
  // running ramp the read limit is the worst error of the read loop's budget,
  // 3.5 steps, because the loop misses three steps on a few lanes whatever the
  // start. Write codes are held to three steps in every case.
  task automatic test_restart(string name, bit running, int grant_period, bit settle_grid,
                              int jitter_steps);
    bit ok;
    int rounds;
    int stopped;
    int eye_half;
    int outside;
    real read_worst;
    real write_worst;
    int read_lane;
    int write_lane;
    real read_limit;
    start_test(name);
    read_limit = running ? 3.5 : 3.0;
    jitter = jitter_steps;
    cfg.trk_det_gain = 8'(16 * jitter_steps);
    traffic_pct = 4 * RANKS;
    cfg.trk_interval = 16'd1024;
    cfg.trk_lead = 16'd8000;
    cfg.trk_osc_period = 16'd2000;
    cfg.trk_osc_wait = 16'd200;
    eye_half = (45 << FINE_W) / 200;

    // A settle on the grant grid lasts about 32 steps of the ramp, so a
    // ramp that runs on through it starts from a quarter of the code range.
    if (running && settle_grid) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          centre[r][l] = real'(CENTRE / 2 + rng.range(-12, 12)) + real'(rng.range(1, 99)) / 100.0;
          active_wr[r][l] = CENTRE / 2 + rng.range(-12, 12);
          shadow_wr[r][l] = active_wr[r][l];
        end
      end
    end
    for (int r = 0; r < RANKS; r++) pulse_baseline(r);
    place_read_codes(2);
    tick(10);
    run_settle(400000, ok, rounds);
    if (!ok) fail("settle of the program not settled");

    // ramp from hand-off to the stop, or on through it
    drift_start = cycle;
    drift_end = running ? (64'sd1 << 62) : cycle + 40000;
    rd_rate = 1.0 / 4000.0;
    wr_rate = 1.0 / 4000.0;
    win_period = grant_period;
    next_window = next_grant(grant_period, settle_grid);
    ctl.track = 1'b1;
    tick(running ? rng.range(40000, 48000) : 40000);
    stop_tracking();
    expect_wr.delete();
    win_period = 0;
    stopped = running ? rng.range(5000, 30000) : rng.range(40000, 70000);
    tick(stopped);

    // restart through settle
    training_period = settle_grid ? grant_period : 0;
    run_settle(400000, ok, rounds);
    training_period = 0;
    if (ok != !ref_over)
      fail($sformatf("restart settle ok %0d, reference check over bound %0d", ok, ref_over));
    win_period = grant_period;
    next_window = next_grant(grant_period, settle_grid);
    ctl.track = 1'b1;
    read_worst = 0.0;
    write_worst = 0.0;
    read_lane = 0;
    write_lane = 0;
    outside = 0;
    for (int t = 0; t < 30000; t += 50) begin
      tick(50);
      for (int r = 0; r < RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          real read_error;
          real write_error;
          read_error = real'(active_rd[r][l]) - true_centre(r, l);
          write_error = real'(active_wr[r][l]) - real'(baseline_code[r][l]) - wr_drift();
          if (read_error < 0.0) read_error = -read_error;
          if (write_error < 0.0) write_error = -write_error;
          if (read_error > read_worst) begin
            read_worst = read_error;
            read_lane  = r * LANES + l;
          end
          if (write_error > write_worst) begin
            write_worst = write_error;
            write_lane  = r * LANES + l;
          end
          if ((read_error > real'(eye_half)) || (write_error > real'(eye_half))) outside++;
        end
      end
    end
    stop_tracking();
    expect_wr.delete();
    $display("   stopped %0d clocks, restart settle ok %0d", stopped, ok);
    $display("   after hand-off worst read error %0.2f (rank %0d lane %0d), write %0.2f (rank %0d lane %0d)",
             read_worst, read_lane / LANES, read_lane % LANES, write_worst, write_lane / LANES,
             write_lane % LANES);
    if (read_worst > read_limit)
      fail($sformatf("read error %0.2f steps after the restart exceeds %0.1f", read_worst,
                     read_limit));
    if (write_worst > 3.0)
      fail($sformatf("write error %0.2f steps after the restart exceeds 3", write_worst));
    if (outside > 0) fail($sformatf("%0d samples of a code outside its eye of %0d steps either way",
                                    outside, eye_half));
    end_test(name);
  endtask

  // A program's settle under a write ramp that starts with it, with windows on the
  // 8,000-clock grid. Each rank's first settle count comes over 65,535 clocks
  // after its baseline and gives no rate, so the second one learns the rate for
  // the hand-off target, which is led to the next window. Tracking on the same
  // grid must then hold every write code within three steps from its first
  // window on.
  task automatic test_settle_write_grid();
    bit ok;
    int rounds;
    longint first_window;
    real write_worst;
    int write_lane;
    start_test("settle_write_grid");
    jitter = 3;
    traffic_pct = 4 * RANKS;
    cfg.trk_interval = 16'd1024;
    cfg.trk_lead = 16'd8000;
    cfg.trk_osc_period = 16'd2000;
    cfg.trk_osc_wait = 16'd200;

    // settle and tracking take about 45 steps of the ramp
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        active_wr[r][l] = CENTRE / 2 + rng.range(-12, 12);
        shadow_wr[r][l] = active_wr[r][l];
      end
      pulse_baseline(r);
    end
    place_read_codes(2);
    tick(70000);

    drift_start = cycle;
    wr_rate = 1.0 / 4000.0;
    training_period = 8000;
    run_settle(400000, ok, rounds);
    training_period = 0;
    if (!ok) fail("settle under the write ramp not settled");
    if (settle_lead_writes == 0) fail("no settle write target took the lead");

    win_period = 8000;
    next_window = next_grant(8000, 1'b1);
    first_window = next_window;
    ctl.track = 1'b1;
    while (cycle <= first_window) tick();
    write_worst = 0.0;
    write_lane  = 0;
    for (int t = 0; t < 48000; t += 50) begin
      tick(50);
      for (int r = 0; r < RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          real error;
          error = real'(active_wr[r][l]) - real'(baseline_code[r][l]) - wr_drift();
          if (error < 0.0) error = -error;
          if (error > write_worst) begin
            write_worst = error;
            write_lane  = r * LANES + l;
          end
        end
      end
    end
    stop_tracking();
    expect_wr.delete();
    $display(
        "   %0d settle write targets moved by the lead, worst write error %0.2f (rank %0d lane %0d)",
        settle_lead_writes, write_worst, write_lane / LANES, write_lane % LANES);
    if (write_worst > 3.0)
      fail($sformatf("write error %0.2f steps after the hand-off exceeds 3", write_worst));
    end_test("settle_write_grid");
  endtask

  // a count far from the baseline is dropped and reported, the other groups go on
  task automatic test_osc_reject();
    int bad_group;
    start_test("osc_reject");
    for (int r = 0; r < RANKS; r++) pulse_baseline(r);
    bad_group = rng.range(0, GROUPS - 1);
    osc_base[0][bad_group] += 700;
    cfg.trk_osc_bound = 16'd64;
    track_write_ramp(1.0 / 2000.0, 6);
    expect_wr.delete();
    if (expected_rejects == 0) fail("no count beyond the bound was read");
    if (rejects_seen != expected_rejects)
      fail($sformatf("%0d reject events for %0d rejected counts", rejects_seen, expected_rejects));
    if (!evt.trk_status[3]) fail("status does not show the rejected count");
    for (int b = 0; b < GROUP_BITS; b++) begin
      int l;
      l = bad_group * GROUP_BITS + b;
      if (shadow_wr[0][l] != baseline_code[0][l])
        fail($sformatf("rank 0 lane %0d of the rejected group moved to %0d", l, shadow_wr[0][l]));
    end
    if (checked_wr == 0) fail("no write code of the other groups was written");
    cfg.start = 1'b1;
    ref_fresh = 1'b1;
    tick();
    cfg.start = 1'b0;
    tick(3);
    if (evt.trk_status[3]) fail("rejected-count status survives a program start");
    $display("   group %0d rejected %0d times", bad_group, expected_rejects);
    end_test("osc_reject");
  endtask

  // A settle without tracking, then a program without settle that retrains
  // every read centre six steps higher. Tracking must start from the new
  // codes, so the first pass after the initialisation writes every target
  // within a step of its lane's code.
  task automatic test_handed_stale();
    bit ok;
    int rounds;
    int first_writes;
    int far;
    start_test("handed_stale");
    jitter = 3;
    traffic_pct = 4 * RANKS;
    place_read_codes(0);
    tick(10);
    run_settle(400000, ok, rounds);
    tick(100);
    cfg.start = 1'b1;
    tick();
    cfg.start = 1'b0;
    tick(10);
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        centre[r][l] += 6.0;
        active_rd[r][l] = clamp_code(int'($floor(centre[r][l] + 0.5)));
        shadow_rd[r][l] = active_rd[r][l];
      end
    end
    tick(10);
    cfg.trk_interval = 16'd1024;
    first_writes = 0;
    far = 0;
    ctl.track = 1'b1;
    for (int t = 0; t < 1800; t++) begin
      if (shw.valid && shw.ready && (shw.kind == CODE_RD) && (first_writes < RANKS * GROUPS)) begin
        for (int b = 0; b < GROUP_BITS; b++) begin
          int step;
          step = int'($signed(shw.value[b])) - active_rd[shw.rank][int'(shw.group) * GROUP_BITS + b];
          if ((step > 1) || (step < -1)) far++;
        end
        first_writes++;
      end
      tick();
    end
    stop_tracking();
    $display("   first-pass lanes over a step from their code %0d of %0d", far,
             first_writes * GROUP_BITS);
    if (first_writes != RANKS * GROUPS)
      fail($sformatf("%0d read writes in the first pass, expected %0d", first_writes,
                     RANKS * GROUPS));
    if (far != 0) fail($sformatf("%0d first-pass targets over a step from their code", far));
    end_test("handed_stale");
  endtask

  // Votes counted before tracking starts without settle must not reach the
  // first measurement, so every lane must hold a partial collection when the
  // initialisation clears them.
  task automatic test_init_votes();
    int partial;
    start_test("init_votes");
    jitter = 3;
    traffic_pct = 4 * RANKS;
    place_read_codes(0);
    cfg.trk_interval = 16'd1024;
    tick(400);
    partial = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if ((tally_total[r][l] > 0) && (tally_total[r][l] < (1 << int'(cfg.trk_votes)))) partial++;
      end
    end
    $display("   %0d of %0d lanes hold a partial collection at the start", partial, RANKS * LANES);
    if (partial < RANKS * LANES / 2) fail("too few partial collections before tracking");
    ctl.track = 1'b1;
    tick(3500);
    stop_tracking();
    if (pass_spacing_checked < 2) fail("fewer than two tracking passes");
    end_test("init_votes");
  endtask

  // A code that moves in the clock in which a pass takes its group is paired
  // with the collection of the old code. The codes sit at their centres, so
  // the pass must leave the targets of that group within a step of the old
  // codes. Taken with the new code, the collection reads two steps early.
  task automatic test_take_code();
    int old_code[MAX_BITS];
    int waited;
    bit hit;
    bit written;
    start_test("take_code");
    jitter = 3;
    traffic_pct = 8 * RANKS;
    shadow_ready_pct = 100;
    place_read_codes(0);
    tick(10);
    cfg.trk_interval = 16'd1024;
    ctl.track = 1'b1;
    tick(2200);
    waited = 0;
    hit = 1'b0;
    while (!hit && (waited < 20000)) begin
      bit full;
      full = 1'b1;
      for (int b = 0; b < GROUP_BITS; b++) begin
        if (tally_total[0][b] < (1 << int'(cfg.trk_votes))) full = 1'b0;
      end
      if (dut.pi_start && dut.pi_limit && full) begin
        for (int b = 0; b < GROUP_BITS; b++) begin
          old_code[b] = active_rd[0][b];
          active_rd[0][b] = old_code[b] + 2;
          shadow_rd[0][b] = active_rd[0][b];
        end
        tick();
        hit = dut.u_pi.take && (dut.u_pi.take_rank == '0) && (dut.u_pi.take_group == '0) &&
            (int'(code.rd[0][0]) == old_code[0] + 2);
        if (!hit) fail("the code change missed the take of rank 0 group 0");
        break;
      end
      tick();
      waited++;
    end
    if (!hit) fail("no pass found with a full group 0 of rank 0");
    written = 1'b0;
    waited = 0;
    while (hit && !written && (waited < 200)) begin
      if (shw.valid && shw.ready && (shw.kind == CODE_RD) && (shw.rank == '0) && (shw.group == '0)) begin
        written = 1'b1;
        for (int b = 0; b < GROUP_BITS; b++) begin
          int target;
          target = int'($signed(shw.value[b]));
          $display("   lane %0d code %0d moved to %0d, target %0d", b, old_code[b], old_code[b] + 2,
                   target);
          if ((target > old_code[b] + 1) || (target < old_code[b] - 1))
            fail($sformatf("lane %0d target %0d, old code %0d", b, target, old_code[b]));
        end
      end
      tick();
      waited++;
    end
    if (hit && !written) fail("no read write of rank 0 group 0 after the take");
    stop_tracking();
    end_test("take_code");
  endtask

  // The first tracking pass comes one interval after hand-off, both after a
  // settle, whose last pass came before its last window, and after the
  // initialisation of tracking without settle.
  task automatic test_first_pass();
    bit ok;
    int rounds;
    start_test("first_pass");
    jitter = 3;
    traffic_pct = 4 * RANKS;
    place_read_codes(1);
    tick(10);
    cfg.trk_interval = 16'd1024;
    run_settle(400000, ok, rounds);
    tick(50);
    ctl.track = 1'b1;
    tick(3500);
    stop_tracking();
    cfg.start = 1'b1;
    tick();
    cfg.start = 1'b0;
    tick(50);
    ctl.track = 1'b1;
    tick(3500);
    stop_tracking();
    if (first_passes_checked != 2)
      fail($sformatf("%0d first passes checked, expected 2", first_passes_checked));
    end_test("first_pass");
  endtask

  // Under a write ramp of one count per 1,000 clocks, one measurement of rank
  // 0 fails the check in every group and the next one is normal. The rate of
  // the normal count is taken over the gap from the last count that the
  // group kept, so it must match the reference.
  task automatic test_osc_gap();
    int seen;
    int waited;
    int worst;
    start_test("osc_gap");
    cfg.rank_en = 1;
    cfg.trk_ki_shift = 4'd11;
    cfg.trk_osc_bound = 16'd20;
    cfg.trk_osc_wait = 16'd200;
    pulse_baseline(0);
    drift_start = cycle;
    wr_rate = 1.0 / 4000.0;
    win_period = 500;
    next_window = cycle + 250;
    cfg.trk_osc_period = 16'd2000;
    ctl.track = 1'b1;
    tick(2000 * 5 + 100);
    osc_glitch = 100;
    waited = 0;
    while ((expected_rejects < GROUPS) && (waited < 6000)) begin
      tick();
      waited++;
    end
    if (expected_rejects != GROUPS)
      fail($sformatf("%0d groups rejected, expected %0d", expected_rejects, GROUPS));
    seen = osc_counts_seen[0];
    waited = 0;
    while ((osc_counts_seen[0] == seen) && (waited < 6000)) begin
      tick();
      waited++;
    end
    tick(GROUPS + 60);
    worst = 0;
    for (int g = 0; g < GROUPS; g++) begin
      int error;
      error = int'($signed(dut.u_osc.rate[g])) - int'(osc_rate_ref[0][g]);
      if (error < 0) error = -error;
      if (error > worst) worst = error;
    end
    $display("   group rates within %0d units of the reference after the count that follows the rejected one",
             worst);
    if (worst > 16) fail($sformatf("rate differs from the reference by %0d units", worst));
    ctl.track = 1'b0;
    tick(2);
    wait_busy_low(3000, "end of tracking");
    expect_wr.delete();
    if (rejects_seen != expected_rejects)
      fail($sformatf("%0d reject events for %0d rejected counts", rejects_seen, expected_rejects));
    end_test("osc_gap");
  endtask

  // With LEAD and WAIT at 65535 and a read range that waits 40,000 clocks
  // for acceptance, the lead and age of a count exceed 65535 clocks, and the
  // target must take the limit. The rate comes from a short ramp and is kept
  // through a program start.
  task automatic test_osc_span();
    int waited;
    int writes;
    start_test("osc_span");
    cfg.rank_en = 1;
    cfg.trk_ki_shift = 4'd11;
    pulse_baseline(0);
    track_write_ramp(1.0 / 4000.0, 8);
    drift_end = cycle;
    expect_wr.delete();
    if (osc_rate_ref[0][0] == 0) fail("no write rate was learned");
    cfg.start = 1'b1;
    tick();
    cfg.start = 1'b0;
    tick(10);
    cfg.trk_lead = 16'd65535;
    cfg.trk_osc_wait = 16'd65535;
    cfg.trk_osc_period = 16'd65535;
    read_stall = 40000;
    writes = checked_wr;
    ctl.track = 1'b1;
    waited = 0;
    while ((checked_wr < writes + GROUPS) && (waited < 150000)) begin
      tick();
      waited++;
    end
    $display("   write codes %0d clocks after the start of tracking, rate %0d", waited,
             osc_rate_ref[0][0]);
    if (checked_wr < writes + GROUPS) fail("no write codes from the long measurement");
    ctl.track = 1'b0;
    tick(2);
    wait_busy_low(150000, "end of tracking");
    expect_wr.delete();
    end_test("osc_span");
  endtask

  initial begin
    int seed;
    int ramp_jitter;
    string only;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", only)) only = "";
    if (!$value$plusargs("RAMP_JITTER=%d", ramp_jitter)) ramp_jitter = 1;
    rng = new(longint'(seed) * 1009 + longint'(RANKS * 131 + GROUPS * 17 + GROUP_BITS + FINE_W));
    $display("gly_trk unit test: RANKS %0d GROUPS %0d GROUP_BITS %0d FINE_W %0d seed %0d", RANKS,
             GROUPS, GROUP_BITS, FINE_W, seed);

    if (only == "" || only == "baseline_write") test_baseline_write();
    if (only == "" || only == "settle_exact") test_settle("settle_exact", 0, 4, 16, 8, 1'b1);
    if (only == "" || only == "settle_noisy") test_settle("settle_noisy", 2, 3, 3, 2, 1'b0);
    if (only == "" || only == "settle_jitter") test_settle("settle_jitter", 3, 3, 16, 8, 1'b0);
    if (only == "" || only == "settle_abort") test_settle_abort();
    if (only == "" || only == "osc_reject") test_osc_reject();
    if (only == "" || only == "vote_saturate") test_saturate();
    if (only == "" || only == "track_gains")
      test_track("track_gains", 30000, 3, 1'b0, 1'b1, 900, 1'b0);
    if (only == "" || only == "track_ramp")
      test_track("track_ramp", RAMP_CLOCKS, ramp_jitter, 1'b1, 1'b0, 8000, 1'b1);
    if (only == "" || only == "track_stop") test_track_stop();
    if (only == "" || only == "restart_write") test_restart_write();
    if (only == "" || only == "settle_ramp") begin
      test_settle_ramp("settle_ramp_1", 1, 1'b0);
      test_settle_ramp("settle_ramp_3", 3, 1'b0);
    end
    if (only == "" || only == "settle_ramp_grid") begin
      test_settle_ramp("settle_ramp_grid_1", 1, 1'b1);
      test_settle_ramp("settle_ramp_grid_3", 3, 1'b1);
    end
    if (only == "" || only == "restart_still") test_restart("restart_still", 1'b0, 1000, 1'b0, 3);
    if (only == "" || only == "restart_ramp") test_restart("restart_ramp", 1'b1, 8000, 1'b0, 3);
    if (only == "" || only == "restart_ramp_grid")
      test_restart("restart_ramp_grid", 1'b1, 8000, 1'b1, 3);
    if (only == "" || only == "restart_ramp_grid_1")
      test_restart("restart_ramp_grid_1", 1'b1, 8000, 1'b1, 1);
    if (only == "" || only == "restart_still_grid_1")
      test_restart("restart_still_grid_1", 1'b0, 8000, 1'b1, 1);
    if (only == "" || only == "settle_write_grid") test_settle_write_grid();
    if (only == "" || only == "handed_stale") test_handed_stale();
    if (only == "" || only == "init_votes") test_init_votes();
    if (only == "" || only == "take_code") test_take_code();
    if (only == "" || only == "first_pass") test_first_pass();
    if (only == "" || only == "osc_gap") test_osc_gap();
    if (only == "" || only == "osc_span") test_osc_span();

    $display("trk: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
