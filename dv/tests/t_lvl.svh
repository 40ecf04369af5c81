  localparam bit [3:0] ALL_RANKS = 4'((1 << RANKS) - 1);
  localparam int GATE_FRACTION = UNIT / 4;

  int level_start_wdqs[RANKS][GROUPS];
  int level_start_re[RANKS][GROUPS];

  // strobe and gate read monitor
  bit level_mode_on[RANKS];
  bit level_segment_check = 0;
  int level_strobes[RANKS];
  int level_fine_entries[RANKS];
  int level_gate_reads[RANKS];
  int level_segment_strobes = 0;
  int level_segment_reads = 0;
  int level_segments = 0;
  int level_bad_segments = 0;
  int level_strobes_expected = 5;
  int level_reads_expected = 4;

  function automatic int port_wdqs(int rank, int group);
    return int'({wdqs_coarse[rank][group], wdqs_fine[rank][group]});
  endfunction

  function automatic int port_re(int rank, int group);
    return int'({re_coarse[rank][group], re_fine[rank][group]});
  endfunction

  function automatic int abs_int(int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic void level_snapshot();
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        level_start_wdqs[r][g] = port_wdqs(r, g);
        level_start_re[r][g] = port_re(r, g);
      end
    end
  endfunction

  function automatic void level_close_segment();
    if (level_segment_check && level_segment_strobes != 0) begin
      level_segments++;
      if (level_segment_strobes != level_strobes_expected) begin
        level_bad_segments++;
        if (level_bad_segments <= 4)
          tb_error($sformatf("leveling position with %0d strobes, LVL_CFG.STROBES is %0d",
                             level_segment_strobes, level_strobes_expected));
      end
    end
    if (level_segment_check && level_segment_reads != 0) begin
      level_segments++;
      if (level_segment_reads != level_reads_expected) begin
        level_bad_segments++;
        if (level_bad_segments <= 4)
          tb_error($sformatf("gate position with %0d reads, GATE_CFG.READS is %0d",
                             level_segment_reads, level_reads_expected));
      end
    end
    level_segment_strobes = 0;
    level_segment_reads = 0;
  endfunction

  // Follow the DRAM's leveling mode from accepted MRWs, because a strobe right
  // behind the mode write reaches the models before their mode output changes.
  function automatic void level_command();
    int rank;
    rank = int'(cmd_rank);
    if (rank >= RANKS) return;
    if (cmd_type == CMD_MRW && int'(cmd_mr_addr) == MR_LEVELING) begin
      level_mode_on[rank] = (cmd_mr_data & LEVELING_ON) != 0;
      if (cmd_mr_data == LEVELING_FINE) level_fine_entries[rank]++;
    end
    if (cmd_type == CMD_WR && level_mode_on[rank]) begin
      level_strobes[rank]++;
      level_segment_strobes++;
      if (int'(cmd_bank) != train_bank || int'(cmd_col) != train_col)
        tb_error($sformatf("strobe to bank %0d col %0d, training address is bank %0d col %0d",
                           cmd_bank, cmd_col, train_bank, train_col));
    end
    if (cmd_type == CMD_MRR && int'(cmd_mr_addr) == MR_PAT_READ) begin
      level_gate_reads[rank]++;
      level_segment_reads++;
    end
  endfunction

  task automatic level_watch();
    bit window_q;
    window_q = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        level_segment_strobes = 0;
        level_segment_reads = 0;
        window_q = 0;
        continue;
      end
      if (phyupd_req && phyupd_ack && !window_q) level_close_segment();
      window_q = phyupd_req && phyupd_ack;
      if (cmd_valid && cmd_ready) level_command();
    end
  endtask

  function automatic void level_watch_clear();
    for (int r = 0; r < RANKS; r++) begin
      level_strobes[r] = 0;
      level_fine_entries[r] = 0;
      level_gate_reads[r] = 0;
    end
    level_segments = 0;
    level_bad_segments = 0;
    level_segment_strobes = 0;
    level_segment_reads = 0;
  endfunction

  task automatic level_start_watch();
    for (int r = 0; r < RANKS; r++) level_mode_on[r] = 0;
    level_watch_clear();
    fork
      level_watch();
    join_none
  endtask

  task automatic level_params(int strobes = 5, int stable = 4, int reads = 4,
                              int fraction = GATE_FRACTION, int pattern_length = -1, int gap = 1);
    bit [31:0] word;
    if (pattern_length < 0) pattern_length = chan.pre_beats + 8;
    level_strobes_expected = strobes;
    level_reads_expected = reads;
    word = '0;
    word[5:0] = 6'(chan.fb_delay);
    word[11:8] = 4'(strobes);
    word[15:12] = 4'(stable);
    ver_write(REG_LVL_CFG, word);
    word = '0;
    word[3:0] = 4'(reads);
    word[9:4] = 6'(pattern_length);
    word[15:12] = 4'(chan.pre_beats);
    word[23:16] = 8'(fraction);
    word[27:24] = 4'(gap);
    ver_write(REG_GATE_CFG, word);
    ver_write(REG_GATE_PATTERN, chan.gate_pattern(pattern_length));
  endtask

  task automatic level_group_fail(int rank, output bit [31:0] groups);
    ver_read(REG_GROUP_FAIL + 16'(4 * rank), groups);
  endtask

  // leveled write DQS check
  task automatic level_check_wdqs(int rank, bit [31:0] expect_fail, int tolerance, string what,
                                  output int misses, output int worst);
    bit [31:0] failed;
    int code;
    int window_code;
    int miss;
    misses = 0;
    worst = 0;
    level_group_fail(rank, failed);
    for (int g = 0; g < GROUPS; g++) begin
      code = port_wdqs(rank, g);
      ver_code_read(rank, CODE_WDQS, g, window_code);
      if (window_code != code)
        tb_error($sformatf("%s rank %0d group %0d: code window reads %0d, port %0d", what, rank, g,
                           window_code, code));
      if (expect_fail[g]) begin
        if (!failed[g]) begin
          tb_error($sformatf("%s rank %0d group %0d: no feedback, GROUP_FAIL clear", what, rank, g));
          misses++;
        end
        if (code != level_start_wdqs[rank][g]) begin
          tb_error($sformatf("%s rank %0d group %0d: failed group moved from %0d to %0d", what,
                             rank, g, level_start_wdqs[rank][g], code));
          misses++;
        end
        continue;
      end
      if (failed[g]) begin
        tb_error($sformatf("%s rank %0d group %0d: GROUP_FAIL set, fly-by %0.2f UI", what, rank, g,
                           real'(chan.flyby[rank][g]) / real'(UNIT)));
        misses++;
      end
      miss = code - chan.leveled_wdqs(rank, g);
      if (abs_int(miss) > abs_int(worst)) worst = miss;
      if (abs_int(miss) > tolerance) begin
        tb_error($sformatf("%s rank %0d group %0d: write DQS %0d, leveled point %0d (fly-by %0.2f UI), miss %0d",
                           what, rank, g, code, chan.leveled_wdqs(rank, g),
                           real'(chan.flyby[rank][g]) / real'(UNIT), miss));
        misses++;
      end
    end
  endtask

  // receive-enable check
  task automatic level_check_gate(int rank, int fraction, int tolerance, string what,
                                  output int misses, output int worst);
    bit [31:0] failed;
    int code;
    int window_code;
    int expected;
    int miss;
    misses = 0;
    worst = 0;
    level_group_fail(rank, failed);
    if (failed != 0) begin
      tb_error($sformatf("%s rank %0d: GROUP_FAIL 0x%05h", what, rank, failed));
      misses++;
    end
    for (int g = 0; g < GROUPS; g++) begin
      code = port_re(rank, g);
      ver_code_read(rank, CODE_RE, g, window_code);
      if (window_code != code)
        tb_error($sformatf("%s rank %0d group %0d: code window reads %0d, port %0d", what, rank, g,
                           window_code, code));
      expected = chan.gate_code(rank, g, fraction);
      miss = code - expected;
      if (abs_int(miss) > abs_int(worst)) worst = miss;
      if (abs_int(miss) > tolerance) begin
        tb_error($sformatf("%s rank %0d group %0d: receive enable %0d, channel %0d (DQS offset %0d), miss %0d",
                           what, rank, g, code, expected, chan.dqs_offset[rank][g], miss));
        misses++;
      end
    end
  endtask

  task automatic level_expect_all(int entry, step_status_e status, string what);
    for (int r = 0; r < RANKS; r++) ver_expect_status(r, entry, int'(status), what);
  endtask

  // Rank 0 takes fly-by skews that put coarse positions on feedback transitions and
  // the neighbouring rising CK edge just outside the fine window.
  function automatic int level_flyby(int rank, int group);
    int picks[16];
    picks = '{0, 4 * UNIT / 5, 6 * UNIT / 5, 5 * UNIT / 2, 3 * UNIT, UNIT / 2, 3 * UNIT / 2,
              2 * UNIT, 2 * UNIT - 1, 2 * UNIT + 1, UNIT, UNIT / 4, 7 * UNIT / 4, 9 * UNIT / 4,
              11 * UNIT / 4, 3 * UNIT - 1};
    if (rank == 0 && group < 16) return picks[group];
    return chan.rng.range(0, 3 * UNIT);
  endfunction

  task automatic t_level_flyby();
    gly_step_list_t steps;
    longint clocks;
    int misses[RANKS];
    int worst[RANKS];
    int worst_all;

    chan.randomize_target(1.5, 3.0, 0.35, 0.6, 3);
    chan.fb_noise = chan.jitter;
    for (int r = 0; r < RANKS; r++)
      for (int g = 0; g < GROUPS; g++) chan.flyby[r][g] = level_flyby(r, g);
    ver_backpressure();
    ver_setup(.n(4));
    level_params();
    level_start_watch();
    level_segment_check = 1;
    steps = '{STEP_TABLE, STEP_WLVL};
    ver_program(steps);
    level_snapshot();
    ver_run(ALL_RANKS, clocks);

    level_expect_all(0, SST_OK, "level_flyby");
    level_expect_all(1, SST_OK, "level_flyby");
    ver_expect_irq(0, 1, "level_flyby PROG_DONE");
    worst_all = 0;
    for (int r = 0; r < RANKS; r++) begin
      level_check_wdqs(r, '0, chan.fb_noise, "level_flyby", misses[r], worst[r]);
      if (abs_int(worst[r]) > abs_int(worst_all)) worst_all = worst[r];
      if (level_fine_entries[r] != 1)
        tb_error($sformatf("level_flyby: rank %0d entered fine leveling %0d times", r,
                           level_fine_entries[r]));
    end
    if (level_segments < RANKS * 5) tb_error($sformatf("level_flyby: only %0d positions", level_segments));
    ver_note = $sformatf("worst write DQS miss %0d steps over %0d groups (noise band %0d), %0d positions, %0d strobes, %0d clocks",
                         worst_all, RANKS * GROUPS, chan.fb_noise, level_segments,
                         level_strobes[0] + level_strobes[RANKS-1], clocks);
  endtask

  // DQS edges near a sampling phase
  function automatic int gate_offset(int group);
    int picks[20];
    picks = '{0, 1, 2, 3, 4, UNIT - 1, UNIT - 2, UNIT - 3, UNIT - 4, UNIT / 2 - 4, UNIT / 2 - 3,
              UNIT / 2 - 2, UNIT / 2 - 1, UNIT / 2, UNIT / 2 + 1, UNIT / 2 + 2, UNIT / 2 + 3,
              UNIT / 2 + 4, 2, UNIT / 2 - 2};
    return picks[group%20];
  endfunction

  task automatic gate_run(string what, output longint clocks);
    gly_step_list_t steps;
    steps = '{STEP_TABLE, STEP_GATE};
    ver_program(steps);
    level_snapshot();
    ver_run(ALL_RANKS, clocks);
    level_expect_all(0, SST_OK, what);
    level_expect_all(1, SST_OK, what);
    ver_expect_irq(0, 1, what);
  endtask

  task automatic t_gate_phase();
    longint clocks;
    int misses[RANKS];
    int worst[RANKS];
    int worst_all;

    chan.randomize_target(1.5, 3.0, 0.35, 0.6, 3);
    for (int r = 0; r < RANKS; r++)
      for (int g = 0; g < GROUPS; g++) chan.dqs_offset[r][g] = gate_offset(g + 7 * r);
    ver_backpressure();
    ver_setup(.n(4));
    level_params();
    level_start_watch();
    level_segment_check = 1;
    gate_run("gate_phase", clocks);

    worst_all = 0;
    for (int r = 0; r < RANKS; r++) begin
      level_check_gate(r, GATE_FRACTION, chan.jitter, "gate_phase", misses[r], worst[r]);
      if (abs_int(worst[r]) > abs_int(worst_all)) worst_all = worst[r];
    end
    ver_note = $sformatf("worst gate miss %0d steps over %0d groups (jitter %0d), %0d positions, %0d gate reads, %0d clocks",
                         worst_all, RANKS * GROUPS, chan.jitter, level_segments,
                         level_gate_reads[0] + level_gate_reads[RANKS-1], clocks);
  endtask

  task automatic t_gate_glitch();
    longint clocks;
    int misses[RANKS];
    int worst[RANKS];
    int worst_all;

    chan.randomize_target(1.5, 3.0, 0.35, 0.6, 3);
    chan.glitch_offset = 2;
    chan.glitch_width = UNIT;
    for (int r = 0; r < RANKS; r++)
      for (int g = 0; g < GROUPS; g++) chan.glitch[r][g] = 1;
    ver_backpressure();
    ver_setup(.n(4));

    // a latency three beats short opens the DQS window before the glitch on rank 0
    ver_set_latency(0, chan.latency[0] - 3);
    level_params();
    level_start_watch();
    level_segment_check = 1;
    gate_run("gate_glitch", clocks);

    worst_all = 0;
    for (int r = 0; r < RANKS; r++) begin
      level_check_gate(r, GATE_FRACTION, chan.jitter, "gate_glitch", misses[r], worst[r]);
      if (abs_int(worst[r]) > abs_int(worst_all)) worst_all = worst[r];
    end
    ver_note = $sformatf("glitch %0d beats before every preamble, worst gate miss %0d steps, %0d clocks",
                         chan.glitch_offset, worst_all, clocks);
  endtask

  task automatic t_level_no_feedback();
    gly_step_list_t steps;
    longint clocks;
    bit [31:0] word;
    bit [31:0] silent[RANKS];
    bit [31:0] all_groups;
    int misses;
    int worst;
    int last;
    int step_clocks;
    longint unsigned longest;

    chan.randomize_target(1.5, 3.0, 0.35, 0.6, 3);
    chan.fb_noise = chan.jitter;
    all_groups = 32'((64'd1 << GROUPS) - 1);

    // silent groups and a silent rank
    for (int r = 0; r < RANKS; r++) silent[r] = '0;
    chan.fb_stuck[0][1] = 0;
    chan.fb_stuck[0][GROUPS-2] = 1;
    silent[0] = (32'd1 << 1) | (32'd1 << (GROUPS - 2));
    if (RANKS > 1) begin
      for (int g = 0; g < GROUPS; g++) chan.fb_stuck[RANKS-1][g] = 0;
      silent[RANKS-1] = all_groups;
    end
    ver_backpressure();
    ver_setup(.n(4));
    level_params();
    step_clocks = 200_000;
    ver_timeouts(step_clocks, 4096);

    // start codes away from reset
    for (int r = 0; r < RANKS; r++)
      for (int g = 0; g < GROUPS; g++) ver_code_write(r, CODE_WDQS, g, 40 + 3 * g);
    ver_apply();
    level_start_watch();
    level_segment_check = 1;
    steps = '{STEP_TABLE, STEP_WLVL};
    ver_program(steps);
    level_snapshot();
    ver_run(ALL_RANKS, clocks);

    level_expect_all(1, SST_ITEM_FAIL, "level_no_feedback");
    ver_expect_irq(0, 1, "level_no_feedback PROG_DONE");
    ver_expect_irq(1, 1, "level_no_feedback ITEM_FAIL");
    for (int r = 0; r < RANKS; r++) begin
      level_check_wdqs(r, silent[r], chan.fb_noise, "level_no_feedback", misses, worst);
      level_group_fail(r, word);
      if (word != silent[r])
        tb_error($sformatf("level_no_feedback: rank %0d GROUP_FAIL 0x%05h, expected 0x%05h", r,
                           word, silent[r]));
    end

    // silent rank skips the fine search
    if (RANKS > 1) begin
      if (level_fine_entries[RANKS-1] != 0)
        tb_error($sformatf("level_no_feedback: silent rank entered fine leveling %0d times",
                           level_fine_entries[RANKS-1]));
      if (level_strobes[RANKS-1] != 4 * level_strobes_expected)
        tb_error($sformatf("level_no_feedback: silent rank got %0d strobes, the coarse search needs %0d",
                           level_strobes[RANKS-1], 4 * level_strobes_expected));
    end

    ver_read(REG_FAIL_INFO, word);
    last = RANKS - 1;
    if (!word[8] || int'(word[11:10]) != last || int'(word[7:0]) >= GROUPS ||
        !silent[last][word[4:0]])
      tb_error($sformatf("level_no_feedback: FAIL_INFO 0x%04h does not name a silent group of rank %0d",
                         word, last));
    if (int'(word[15:12]) != int'(STEP_WLVL) && int'(word[15:12]) != 1)
      tb_error($sformatf("level_no_feedback: FAIL_INFO step field %0d", word[15:12]));

    longest = 0;
    for (int i = 1; i < ver_step_end_cycles.size(); i++)
      if (ver_step_end_cycles[i] - ver_step_end_cycles[i-1] > longest)
        longest = ver_step_end_cycles[i] - ver_step_end_cycles[i-1];
    if (longest > longint'(step_clocks))
      tb_error($sformatf("level_no_feedback: a step took %0d clocks, bound %0d", longest, step_clocks));
    ver_note = $sformatf("failed groups reported, longest step %0d clocks (bound %0d), silent rank %0d strobes, FAIL_INFO 0x%04h",
                         longest, step_clocks, level_strobes[RANKS-1], word);
  endtask

  task automatic level_wait_fine(int rank, int strobes);
    int seen;
    while (!(level_mode_on[rank] && level_fine_entries[rank] > 0)) @(posedge clk);
    seen = level_strobes[rank];
    while (level_strobes[rank] < seen + strobes) @(posedge clk);
  endtask

  task automatic level_rerun(string what);
    gly_step_list_t steps;
    longint clocks;
    int misses;
    int worst;
    level_watch_clear();
    steps = '{STEP_TABLE, STEP_WLVL};
    ver_program(steps);
    level_snapshot();
    ver_run(ALL_RANKS, clocks);
    level_expect_all(0, SST_OK, what);
    level_expect_all(1, SST_OK, what);
    for (int r = 0; r < RANKS; r++) level_check_wdqs(r, '0, chan.fb_noise, what, misses, worst);
    if (level_mode_on[0]) tb_error($sformatf("%s: the DRAM is still in leveling mode", what));
  endtask

  task automatic t_level_abort();
    gly_step_list_t steps;
    longint clocks;
    bit [31:0] word;
    int moved;

    chan.randomize_target(1.5, 3.0, 0.35, 0.6, 3);
    chan.fb_noise = chan.jitter;
    ver_backpressure();
    ver_setup(.n(4));
    level_params();
    level_start_watch();
    steps = '{STEP_TABLE, STEP_WLVL, STEP_WLVL};
    ver_program(steps);
    level_snapshot();
    ver_load_cfg();
    ver_snapshot_codes();
    ver_start(ALL_RANKS);

    // abort in the fine search
    level_wait_fine(0, 20 * level_strobes_expected);
    if (level_mode[0] != 2'(LEVEL_FINE)) tb_error("level_abort: the DRAM is not in fine leveling mode");
    ver_ctrl_write(32'h2);
    ver_wait_idle(RUN_LIMIT, clocks);

    ver_expect_status(0, 1, int'(SST_ABORTED), "level_abort");
    ver_expect_status(0, 2, int'(SST_NONE), "level_abort");
    ver_expect_irq(4, 1, "level_abort ABORTED");
    if (level_mode_on[0] || level_mode[0] != 2'(LEVEL_OFF))
      tb_error("level_abort: cleanup left the DRAM in leveling mode");

    // restore at the next window
    moved = 0;
    for (int g = 0; g < GROUPS; g++) if (port_wdqs(0, g) != level_start_wdqs[0][g]) moved++;
    ver_read(REG_STATUS, word);
    if (moved > 0 && !word[2])
      tb_error($sformatf("level_abort: %0d write DQS codes away from the start, STATUS.DIRTY clear", moved));
    ver_apply();
    for (int g = 0; g < GROUPS; g++) begin
      if (port_wdqs(0, g) != level_start_wdqs[0][g])
        tb_error($sformatf("level_abort: group %0d write DQS %0d after the restore, was %0d", g,
                           port_wdqs(0, g), level_start_wdqs[0][g]));
    end

    level_rerun("level_abort rerun");
    ver_note = $sformatf("aborted in the fine search with %0d codes moved, busy for %0d clocks, clean rerun",
                         moved, clocks);
  endtask

  // reset with a first-cycle access
  task automatic level_reset_access(string what, output int waits);
    apb_busy = 1;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= REG_ID;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    waits = 0;
    while (!pready && waits < 64) begin
      waits++;
      @(posedge clk);
    end
    if (!pready || waits > 4)
      tb_error($sformatf("%s: first access after reset %s after %0d wait clocks", what,
                         pready ? "completed" : "still open", waits));
    else if (prdata != ID_VALUE || pslverr)
      tb_error($sformatf("%s: first access after reset read 0x%08h err %0d", what, prdata, pslverr));
    psel <= 1'b0;
    penable <= 1'b0;
    apb_busy = 0;
  endtask

  task automatic t_level_reset();
    gly_step_list_t steps;
    bit [31:0] word;
    int waits;

    chan.randomize_target(1.5, 3.0, 0.35, 0.6, 3);
    chan.fb_noise = chan.jitter;
    ver_backpressure();
    ver_setup(.n(4));
    level_params();
    level_start_watch();
    steps = '{STEP_TABLE, STEP_WLVL};
    ver_program(steps);
    level_snapshot();
    ver_load_cfg();
    ver_snapshot_codes();
    ver_start(ALL_RANKS);

    level_wait_fine(0, 20 * level_strobes_expected);
    level_reset_access("level_reset", waits);
    wait_clocks(2);

    // DRAM keeps its mode
    if (level_mode[0] != 2'(LEVEL_FINE))
      tb_error("level_reset: the DRAM left leveling mode, the rerun proves nothing");
    ver_read(REG_STATUS, word);
    if (word[0] || word[1]) tb_error($sformatf("level_reset: STATUS 0x%08h after reset", word));
    if (phyupd_req || cmd_valid) tb_error("level_reset: request or command up after reset");
    for (int g = 0; g < GROUPS; g++) begin
      if (port_wdqs(0, g) != gly_ref_pkg::code_centre(FINE_W)) begin
        tb_error($sformatf("level_reset: group %0d write DQS %0d after reset", g, port_wdqs(0, g)));
        break;
      end
    end

    wait_clocks(100);
    ver_setup(.n(4));
    level_params();
    level_rerun("level_reset rerun");
    ver_note = $sformatf("reset in fine leveling, first access after %0d waits, clean rerun", waits);
  endtask

  // The model's feedback is random within fb_noise steps of a transition, a band of
  // 2 * fb_noise - 1 codes. A falling CK edge counts only if the band holds a stable
  // run of S zeros followed by S ones, so S equal to fb_noise is the least that rejects it.
  localparam int LEVEL_NOISE_WORST = 3;
  localparam int LEVEL_STABLE_RUNS = 3;

  function automatic int level_stable_minimum(int noise);
    return noise;
  endfunction

  task automatic t_level_stable_min();
    gly_step_list_t steps;
    longint clocks;
    longint total;
    int stable;
    int misses;
    int worst;
    int worst_all;
    string what;

    chan.randomize_target(1.5, 3.0, 0.35, 0.6, 3);
    chan.fb_noise = LEVEL_NOISE_WORST;
    for (int r = 0; r < RANKS; r++)
      for (int g = 0; g < GROUPS; g++) chan.flyby[r][g] = level_flyby(r, g);
    stable = level_stable_minimum(chan.fb_noise);
    ver_backpressure();
    ver_setup(.n(4));
    level_params(.strobes(1), .stable(stable));
    level_start_watch();
    level_segment_check = 1;

    // fresh noise on every run
    worst_all = 0;
    total = 0;
    for (int run = 0; run < LEVEL_STABLE_RUNS; run++) begin
      what = $sformatf("level_stable_min run %0d", run);
      level_watch_clear();
      steps = '{STEP_TABLE, STEP_WLVL};
      ver_program(steps);
      level_snapshot();
      ver_run(ALL_RANKS, clocks);
      total += clocks;
      level_expect_all(0, SST_OK, what);
      level_expect_all(1, SST_OK, what);
      for (int r = 0; r < RANKS; r++) begin
        level_check_wdqs(r, '0, chan.fb_noise, what, misses, worst);
        if (abs_int(worst) > abs_int(worst_all)) worst_all = worst;
      end
    end
    ver_note = $sformatf("STABLE %0d against a noise band of %0d codes, %0d runs, worst write DQS miss %0d steps over %0d groups, %0d clocks",
                         stable, 2 * chan.fb_noise - 1, LEVEL_STABLE_RUNS, worst_all,
                         RANKS * GROUPS, total);
  endtask
