module gly_lvl_tb
  import gly_pkg::*;
  import gly_lvl_tb_pkg::*;
#(
    parameter int RANKS = 2,
    parameter int GROUPS = 20,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 6
);

  localparam int UI = 2 ** FINE_W;
  localparam int CODE_MAX = 4 * UI - 1;
  localparam int RE_MAX = 2 ** (RE_COARSE_W + FINE_W) - 1;
  localparam int ANSWER_LIMIT = 5000;
  localparam int WDQS = 0;
  localparam int RE = 1;

  typedef enum int {
    ABORT_NONE,
    ABORT_AT,
    ABORT_LATE
  } abort_e;

  logic clk;
  logic rst_n;
  logic strobe_accepted;
  logic [GROUPS-1:0] wl_fb;

  gly_cfg_if #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) cfg ();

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

  gly_step_if step ();

  gly_lvl #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .step(step.engine),
      .cres(cres.user),
      .code(code.user),
      .shw(shw.src),
      .strobe_accepted(strobe_accepted),
      .wl_fb(wl_fb)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  gly_lvl_rng rng;
  gly_lvl_chan chan;
  gly_lvl_ref reference;

  // codes as the update engine would hold them, write DQS and receive enable
  int shadow[RANKS][2][GROUPS];
  int active[RANKS][2][GROUPS];
  int snapshot[GROUPS];

  // test bookkeeping
  string test_name;
  int cycle;
  int errors;
  int reported;
  int passed;
  int failed;

  // step under test
  bit step_gate;
  int step_rank;
  int latency;
  int strobes;
  int stable;
  int reads;
  int fb_delay;
  int fraction;
  int pattern_length;
  bit backpressure;
  bit all_fail;
  bit fine_mode;
  int positions;

  // monitor state
  bit request_open;
  bit abort_open;
  bit got_ready;
  bit got_done;
  step_status_e done_status;
  job_kind_e ready_job;
  int writes[GROUPS];
  int fail_seen[GROUPS];
  bit final_open;
  bit quiet;
  bit busy_watch;
  abort_e abort_mode;
  int abort_position;
  int abort_cycle;
  bit aborted;
  int reset_cycle;
  bit reset_hit;

  // traffic of the current position
  int strobes_left;
  int strobe_wait;
  logic [GROUPS-1:0] fb_due[int];
  int fb_pending;
  int fb_ones[];
  int reads_left;
  int read_wait;
  window_set_t windows[$];

  function automatic void error(string message);
    errors++;
    if (reported < 30) begin
      reported++;
      $display("ERROR %s cycle %0d: %s", test_name, cycle, message);
    end
  endfunction

  function automatic int kind_index();
    return step_gate ? RE : WDQS;
  endfunction

  function automatic void publish_active();
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        code.wdqs[r][g] = (COARSE_W + FINE_W)'(active[r][WDQS][g]);
        code.re[r][g]   = (RE_COARSE_W + FINE_W)'(active[r][RE][g]);
      end
    end
  endfunction

  function automatic void apply_window();
    for (int r = 0; r < RANKS; r++) active[r] = shadow[r];
    publish_active();
  endfunction

  function automatic void randomize_codes();
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        shadow[r][WDQS][g] = rng.range(0, CODE_MAX);
        shadow[r][RE][g]   = rng.range(0, RE_MAX);
      end
    end
    apply_window();
  endfunction

  function automatic void take_shadow_write();
    int g;
    g = int'(shw.group);
    if (!request_open && !abort_open) error("shadow write outside a request");
    if (int'(shw.rank) != step_rank) error($sformatf("shadow write to rank %0d", shw.rank));
    if (shw.kind != (step_gate ? CODE_RE : CODE_WDQS))
      error($sformatf("shadow write of kind %0d", shw.kind));
    if (shw.mask != GROUP_BITS'(1)) error($sformatf("shadow write with mask %0h", shw.mask));
    for (int i = 1; i < GROUP_BITS; i++)
    if (shw.value[i] != '0) error("shadow write with a second element");
    if (g >= GROUPS) begin
      error($sformatf("shadow write to group %0d", g));
      return;
    end
    if (int'(shw.value[0]) > (step_gate ? RE_MAX : CODE_MAX)) begin
      error($sformatf("group %0d code %0h out of range", g, shw.value[0]));
    end
    shadow[step_rank][kind_index()][g] = int'(shw.value[0]);
    writes[g]++;
  endfunction

  // one clock, sampled and driven at the falling edge
  task automatic tick();
    @(negedge clk);
    cycle++;
    clock();
  endtask

  function automatic void clock();
    bit ready;

    if (reset_cycle >= 0 && cycle == reset_cycle) begin
      rst_n = 1'b0;
      reset_hit = 1;
    end
    if (!rst_n) return;

    if (quiet && (shw.valid || step.busy || step.pos_ready || step.done || step.fail_valid)) begin
      error("engine active while idle");
    end
    if (busy_watch && !step.busy) error("busy low while results are due");

    // answers
    if (step.pos_ready && step.done) error("pos_ready and done together");
    if (step.pos_ready) begin
      if (!request_open) error("pos_ready without a request");
      got_ready = 1;
      ready_job = step.pos_job;
      request_open = 0;
    end
    if (step.done) begin
      if (!request_open && !abort_open) error("done without a request or abort");
      got_done = 1;
      done_status = step.status;
      request_open = 0;
      abort_open = 0;
    end
    if (step.fail_valid) begin
      if (!final_open) error("failure reported outside the final writes");
      if (int'(step.fail_group) >= GROUPS) error("failure of a missing group");
      else fail_seen[int'(step.fail_group)]++;
    end

    // shadow port
    ready = !backpressure || rng.chance(60);
    shw.ready = ready;
    if (shw.valid && ready) take_shadow_write();

    // strobes and their feedback
    strobe_accepted = 1'b0;
    if (strobes_left > 0) begin
      if (strobe_wait > 0) begin
        strobe_wait--;
      end else begin
        logic [GROUPS-1:0] value;
        for (int g = 0; g < GROUPS; g++)
        value[g] = chan.feedback(g, active[step_rank][WDQS][g], fine_mode);
        strobe_accepted = 1'b1;
        fb_due[cycle+fb_delay] = value;
        fb_pending++;
        strobes_left--;
        strobe_wait = rng.range(0, 3);
      end
    end else if (!busy_watch && (request_open || !step.busy) && rng.chance(3)) begin
      // table writes between positions must not count as strobes
      strobe_accepted = 1'b1;
    end
    if (fb_due.exists(cycle)) begin
      wl_fb = fb_due[cycle];
      for (int g = 0; g < GROUPS; g++) fb_ones[g] += wl_fb[g];
      fb_due.delete(cycle);
      fb_pending--;
    end else begin
      wl_fb = GROUPS'({rng.next(), rng.next()});
    end

    // gate reads
    cres.dqs_valid = 1'b0;
    cres.dqs_job_last = 1'b0;
    cres.dqs_win = {GROUPS{rng.next()}};
    if (reads_left > 0) begin
      if (read_wait > 0) begin
        read_wait--;
      end else begin
        window_set_t set;
        set = new[GROUPS];
        for (int g = 0; g < GROUPS; g++) begin
          set[g] = chan.dqs_window(g, active[step_rank][RE][g]);
          cres.dqs_win[g] = set[g];
        end
        windows.push_back(set);
        cres.dqs_valid = 1'b1;
        cres.dqs_job_last = reads_left == 1;
        reads_left--;
        read_wait = rng.range(0, 3);
      end
    end

    // abort injection
    step.abort = 1'b0;
    if (abort_cycle >= 0 && cycle == abort_cycle && !got_done) begin
      step.abort = 1'b1;
      aborted = 1;
      abort_open = 1;
      request_open = 0;
      abort_cycle = -1;
    end
  endfunction

  function automatic void idle_inputs();
    step.start = 1'b0;
    step.pos_req = 1'b0;
    step.abort = 1'b0;
    cres.dqs_valid = 1'b0;
    cres.dqs_job_last = 1'b0;
    strobe_accepted = 1'b0;
    shw.ready = 1'b1;
    strobes_left = 0;
    reads_left = 0;
    fb_due.delete();
    fb_pending = 0;
  endfunction

  function automatic void configure();
    cfg.lvl_fb_delay = 6'(fb_delay);
    cfg.lvl_strobes = 4'(strobes);
    cfg.lvl_stable = 4'(stable);
    cfg.gate_reads = 4'(reads);
    cfg.gate_pat_len = 6'(pattern_length);
    cfg.gate_pre_beats = 4'(chan.pre_beats);
    cfg.gate_fraction = 8'(fraction);
    cfg.gate_pattern = chan.gate_pattern(pattern_length);
    for (int r = 0; r < RANKS; r++)
    cfg.latency[r] = LAT_W'((r == step_rank) ? latency : latency + 3 * r + 1);
    reference.strobes = strobes;
    reference.stable = stable;
    reference.reads = reads;
    reference.fraction = fraction;
    reference.pattern_length = pattern_length;
    reference.pattern = chan.gate_pattern(pattern_length);
    reference.base = (latency > chan.pre_beats + 1) ? latency - chan.pre_beats - 1 : 0;
  endfunction

  // one position's traffic, as the sequencer would run it
  task automatic run_job(job_kind_e job);
    int waited;
    waited = 0;
    case (job)
      JOB_STROBE: begin
        fb_ones = new[GROUPS];
        strobes_left = strobes;
        strobe_wait = rng.range(2, 12);
        busy_watch = 1;
        while (strobes_left > 0 || fb_pending > 0) begin
          tick();
          if (aborted || reset_hit) return;
          if (++waited > ANSWER_LIMIT) begin
            error("strobes never finished");
            return;
          end
        end
        busy_watch = 0;
        reference.take_strobes(fb_ones);
      end
      JOB_TABLE: begin
        fine_mode = 1;
        reference.take_mid();
        repeat (rng.range(
            2, 10
        )) begin
          tick();
          if (aborted || reset_hit) return;
        end
      end
      JOB_GATE: begin
        windows.delete();
        reads_left = reads;
        read_wait  = rng.range(2, 12);
        busy_watch = 1;
        while (reads_left > 0) begin
          tick();
          if (aborted || reset_hit) return;
        end
        busy_watch = 0;
        reference.take_reads(windows);
      end
      default: error($sformatf("position job %0d", job));
    endcase
  endtask

  function automatic void check_position(int latency_cycles);
    job_kind_e expected_job;
    expected_job = reference.job();
    if (ready_job != expected_job) begin
      error($sformatf(
            "position %0d job %s, expected %s", positions, ready_job.name(), expected_job.name()));
    end
    for (int g = 0; g < GROUPS; g++) begin
      int expected_writes;
      expected_writes = (expected_job == JOB_TABLE) ? 0 : 1;
      if (writes[g] != expected_writes) begin
        error($sformatf("position %0d group %0d written %0d times", positions, g, writes[g]));
      end
    end
    if (!backpressure && expected_job != JOB_TABLE && latency_cycles > GROUPS + 3) begin
      error($sformatf("position fill took %0d cycles", latency_cycles));
    end
    apply_window();
    if (expected_job == JOB_TABLE) return;
    for (int g = 0; g < GROUPS; g++) begin
      if (active[step_rank][kind_index()][g] != reference.code[g]) begin
        error($sformatf(
              "position %0d group %0d at code %0d, expected %0d",
              positions,
              g,
              active[step_rank][kind_index()][g],
              reference.code[g]
              ));
      end
    end
  endfunction

  task automatic drive_positions();
    forever begin
      int waited;
      int request_cycle;
      waited = 0;
      while (step.busy) begin
        tick();
        if (aborted || reset_hit) return;
        if (++waited > ANSWER_LIMIT) begin
          error("busy never fell");
          return;
        end
      end
      repeat (rng.range(
          0, 2
      )) begin
        tick();
        if (aborted || reset_hit) return;
      end

      for (int g = 0; g < GROUPS; g++) writes[g] = 0;
      got_ready = 0;
      got_done = 0;
      final_open = reference.stage == R_END;
      step.pos_req = 1'b1;
      request_open = 1;
      request_cycle = cycle;
      if (abort_mode == ABORT_AT && abort_cycle < 0) begin
        if (final_open) abort_cycle = cycle + 1 + rng.range(0, GROUPS);
        else if (positions >= abort_position) abort_cycle = cycle + 1 + rng.range(0, GROUPS + 40);
      end
      tick();
      step.pos_req = 1'b0;
      if (aborted || reset_hit) return;
      waited = 0;
      while (!got_ready && !got_done) begin
        tick();
        if (aborted || reset_hit) return;
        if (++waited > ANSWER_LIMIT) begin
          error("no answer to pos_req");
          return;
        end
      end
      if (got_done) return;
      if (reference.stage == R_END) begin
        error("position after the last one");
        return;
      end
      check_position(cycle - request_cycle);
      positions++;
      run_job(ready_job);
      if (aborted || reset_hit) return;
      repeat (2) begin
        tick();
        if (aborted || reset_hit) return;
      end
    end
  endtask

  task automatic wait_done(int limit, string what);
    int waited;
    waited = 0;
    while (!got_done) begin
      tick();
      if (++waited > limit) begin
        error($sformatf("no done within %0d cycles of %s", limit, what));
        return;
      end
    end
  endtask

  function automatic void check_restored();
    if (done_status != SST_ABORTED) error($sformatf("abort ended with status %0d", done_status));
    for (int g = 0; g < GROUPS; g++) begin
      if (shadow[step_rank][kind_index()][g] != snapshot[g]) begin
        error($sformatf(
              "group %0d left at %0d after abort, snapshot %0d",
              g,
              shadow[step_rank][kind_index()][g],
              snapshot[g]
              ));
      end
    end
  endfunction

  // results against the reference rules and against the channel
  function automatic void check_results();
    bit any_failed;
    any_failed = 0;
    if (reference.stage != R_END)
      error($sformatf("step ended at stage %s", reference.stage.name()));
    for (int g = 0; g < GROUPS; g++) begin
      int got;
      got = shadow[step_rank][kind_index()][g];
      any_failed |= !reference.ok[g];
      if (writes[g] != 1) error($sformatf("group %0d final code written %0d times", g, writes[g]));
      if (got != reference.result[g]) begin
        error($sformatf("group %0d trained to %0d, expected %0d", g, got, reference.result[g]));
      end
      if (fail_seen[g] != (reference.ok[g] ? 0 : 1)) begin
        error($sformatf("group %0d failure reported %0d times", g, fail_seen[g]));
      end
      if (all_fail) begin
        if (reference.ok[g]) error($sformatf("group %0d passed where every group must fail", g));
      end else if (!step_gate && chan.fb_kind[g] == FB_SYNTH) begin
        if (!reference.ok[g]) error($sformatf("synthetic group %0d failed leveling", g));
      end else if (!step_gate && chan.fb_kind[g] == FB_NORMAL) begin
        if (!reference.ok[g]) error($sformatf("healthy group %0d failed leveling", g));
        else if (got - chan.leveled(
                g
            ) > chan.fb_noise || chan.leveled(
                g
            ) - got > chan.fb_noise) begin
          error($sformatf("group %0d leveled at %0d, true %0d", g, got, chan.leveled(g)));
        end
      end
      // the code lies within the jitter of the true edge, rounded up to whole steps
      if (!all_fail && step_gate && !chan.dqs_missing[g]) begin
        int truth;
        int distance;
        truth = chan.gate_edge(g, reference.base) - fraction * chan.grain;
        if (truth < 0) truth = 0;
        distance = got * chan.grain - truth;
        if (!reference.ok[g]) error($sformatf("healthy group %0d failed the gate", g));
        else if (distance > chan.jitter + chan.grain - 1 || -distance > chan.jitter) begin
          error($sformatf("group %0d gate at %0d, true %0.2f", g, got, real'(truth) / chan.grain));
        end
      end
      if ((!step_gate && (chan.fb_kind[g] == FB_NONE || chan.fb_kind[g] == FB_STUCK)) ||
          (step_gate && chan.dqs_missing[g])) begin
        if (reference.ok[g]) error($sformatf("group %0d without a signal passed", g));
      end
    end
    if (done_status != (any_failed ? SST_ITEM_FAIL : SST_OK)) begin
      error($sformatf("status %0d", done_status));
    end
  endfunction

  task automatic run_step(bit gate, int rank);
    int start_cycle;
    step_gate = gate;
    step_rank = rank;
    configure();
    for (int g = 0; g < GROUPS; g++) begin
      snapshot[g] = active[rank][kind_index()][g];
      fail_seen[g] = 0;
      writes[g] = 0;
    end
    reference.start(gate, snapshot);
    fine_mode = 0;
    positions = 0;
    aborted = 0;
    reset_hit = 0;
    got_done = 0;
    quiet = 0;
    final_open = 0;

    step.kind = gate ? STEP_GATE : STEP_WLVL;
    step.rank = RANK_W'(rank);
    step.start = 1'b1;
    start_cycle = cycle;
    if (abort_mode == ABORT_AT && abort_position < 0) abort_cycle = cycle + 1 + rng.range(0, 3);
    tick();
    step.start = 1'b0;
    drive_positions();
    if (!aborted) abort_cycle = -1;

    if (reset_hit) return;
    if (aborted) begin
      strobes_left = 0;
      reads_left   = 0;
      fb_due.delete();
      fb_pending   = 0;
      busy_watch   = 0;
      step.pos_req = 1'b0;
      wait_done(backpressure ? 8 * GROUPS + 60 : GROUPS + 12, "an abort");
      check_restored();
    end else begin
      if (!got_done) error("step never finished");
      check_results();
      // an abort planned past the end of the step crosses the done pulse instead
      if (abort_mode == ABORT_LATE || abort_mode == ABORT_AT) begin
        aborted = 1;
        abort_cycle = cycle + 1;
        got_done = 0;
        wait_done(backpressure ? 8 * GROUPS + 60 : GROUPS + 12, "a late abort");
        check_restored();
      end
    end
    $display("  %s: %0d positions in %0d cycles", test_name, positions, cycle - start_cycle);
    abort_mode  = ABORT_NONE;
    abort_cycle = -1;
    busy_watch  = 0;
    final_open  = 0;
    repeat (2) tick();
    quiet = 1;
    repeat (4) tick();
    quiet = 0;
    apply_window();
  endtask

  typedef enum int {
    T_LEVEL_FLYBY,
    T_LEVEL_NOISY,
    T_LEVEL_EXACT,
    T_LEVEL_EVEN,
    T_LEVEL_SILENT,
    T_LEVEL_NO_STROBES,
    T_LEVEL_TIES,
    T_LEVEL_WINDOW_END,
    T_GATE_RANDOM,
    T_GATE_PHASE,
    T_GATE_GLITCH,
    T_GATE_EXACT,
    T_GATE_FLOOR,
    T_GATE_NO_READS,
    T_GATE_BAD_PATTERN,
    T_GATE_LATE,
    T_GATE_TRAILING,
    T_GATE_SHORT,
    T_GATE_TOGGLE,
    T_ABORT,
    T_ABORT_LATE,
    T_RESET,
    T_AFTER_RESET
  } test_e;

  typedef struct {
    test_e kind;
    int round;
  } plan_entry_t;

  plan_entry_t plan[$];
  bit plan_gate;
  int plan_rank;

  function automatic void begin_test(string name);
    test_name = name;
    errors = 0;
    reported = 0;
    abort_mode = ABORT_NONE;
    abort_cycle = -1;
    reset_cycle = -1;
    backpressure = 0;
    all_fail = 0;
    abort_position = -1;
    chan = new(GROUPS, FINE_W, rng);
    reference = new(GROUPS, FINE_W);
    latency = rng.range(40, 300);
    strobes = 5;
    stable = 3;
    reads = 4;
    fb_delay = rng.range(1, 30);
    fraction = UI / 4;
    pattern_length = chan.pre_beats + 8;
    plan_gate = 0;
    plan_rank = 0;
  endfunction

  function automatic void end_test();
    if (errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, errors);
    end
  endfunction

  // fly-by skews over 0 to 3 UI, the named ones first
  function automatic void spread_flyby();
    int named[5];
    named = '{0, UI * 8 / 10, UI * 12 / 10, UI * 25 / 10, 3 * UI};
    for (int g = 0; g < GROUPS; g++) begin
      chan.flyby[g] = (g < 5) ? named[g] : rng.range(0, 3 * UI);
    end
  endfunction

  // dqs edges near a sampling phase for even groups, anywhere for odd ones
  function automatic void spread_dqs(int near);
    for (int g = 0; g < GROUPS; g++) begin
      int phase;
      phase = rng.chance(50) ? 0 : UI / 2;
      if (g % 2 == 0) chan.dqs_offset[g] = floor_mod(phase + rng.range(-near, near), UI);
      else chan.dqs_offset[g] = rng.range(0, UI - 1);
    end
  endfunction

  function automatic void prepare(test_e kind, int round);
    case (kind)
      T_LEVEL_FLYBY: begin
        begin_test($sformatf("level_flyby_%0d", round));
        spread_flyby();
        backpressure = round % 2 == 1;
        plan_rank = round % RANKS;
      end

      T_LEVEL_NOISY: begin
        begin_test("level_noisy");
        spread_flyby();
        chan.fb_noise = 3;
        strobes = 7;
        stable = 4;
        backpressure = 1;
        chan.fb_kind[1] = FB_NONE;
        chan.fb_kind[GROUPS-1] = FB_STUCK;
        plan_rank = RANKS - 1;
      end

      T_LEVEL_EXACT: begin
        begin_test("level_exact");
        spread_flyby();
        chan.fb_noise = 0;
        strobes = 1;
        stable = 0;
        fb_delay = 0;
      end

      T_LEVEL_EVEN: begin
        begin_test("level_even_strobes");
        spread_flyby();
        strobes  = 4;
        stable   = (UI / 4 > 15) ? 15 : UI / 4;
        fb_delay = 63;
      end

      T_LEVEL_SILENT: begin
        begin_test("level_silent");
        for (int g = 0; g < GROUPS; g++) chan.fb_kind[g] = FB_NONE;
      end

      T_LEVEL_NO_STROBES: begin
        begin_test("level_no_strobes");
        spread_flyby();
        strobes  = 0;
        all_fail = 1;
      end

      // equal coarse runs and equally near fine edges, with real groups beside them
      T_LEVEL_TIES: begin
        bit [3:0] hits[5];
        int rise[5];
        begin_test("level_ties");
        spread_flyby();
        hits = '{4'b0110, 4'b1001, 4'b1101, 4'b1011, 4'b1010};
        rise = '{UI, UI / 4, 0, UI / 2, 3 * UI / 4};
        for (int g = 0; g < 5 && g < GROUPS; g++) begin
          chan.fb_kind[g] = FB_SYNTH;
          chan.synth_hits[g] = hits[g];
          chan.synth_rise[g] = rise[g];
        end
      end

      // an edge on the last code of the window, a full UI from the centre
      T_LEVEL_WINDOW_END: begin
        begin_test("level_window_end");
        spread_flyby();
        stable = 1;
        chan.fb_noise = 0;
        chan.synth_period = 3 * UI / 4;
        chan.synth_width = UI / 4;
        for (int g = 0; g < 2; g++) begin
          chan.fb_kind[g] = FB_SYNTH;
          chan.synth_hits[g] = 4'b0110;
          chan.synth_rise[g] = 3 * UI / 2 + UI / 4 + g;
        end
      end

      T_GATE_RANDOM: begin
        begin_test($sformatf("gate_random_%0d", round));
        chan.jitter = (FINE_W > 4) ? 3 : 2;
        chan.shift  = rng.range(0, 8);
        for (int g = 0; g < GROUPS; g++) chan.dqs_offset[g] = rng.range(0, UI - 1);
        backpressure = round % 2 == 1;
        plan_gate = 1;
        plan_rank = round % RANKS;
      end

      T_GATE_PHASE: begin
        begin_test("gate_near_phase");
        chan.jitter = (FINE_W > 4) ? 3 : 2;
        chan.shift  = rng.range(0, 4);
        spread_dqs(4);
        plan_gate = 1;
        plan_rank = RANKS - 1;
      end

      // A glitch that comes and goes below the preamble's match leaves a phase
      // clean; the DQS edges lie away from both phases.
      T_GATE_GLITCH: begin
        int margin;
        begin_test("gate_glitch");
        chan.jitter = 2;
        chan.shift = rng.range(3, 10);
        chan.glitch_offset = rng.range(1, 3);
        margin = chan.jitter + 2;
        for (int g = 0; g < GROUPS; g++) begin
          chan.dqs_offset[g] = rng.range(margin, UI / 2 - margin) + (rng.chance(50) ? UI / 2 : 0);
          chan.glitch[g] = g % 3 != 2;
          chan.glitch_steady[g] = g % 3 == 1;
        end
        chan.glitch_chance = 50;
        chan.dqs_missing[2] = 1;
        backpressure = 1;
        plan_gate = 1;
      end

      T_GATE_EXACT: begin
        begin_test("gate_exact");
        chan.jitter = 0;
        reads = 1;
        stable = 1;
        fraction = 0;
        pattern_length = chan.pre_beats + 16;
        for (int g = 0; g < GROUPS; g++) chan.dqs_offset[g] = UI / 2 + rng.range(-UI / 4, UI / 4);
        plan_gate = 1;
      end

      // a preamble at the start of the code range clips the window and saturates the gate
      T_GATE_FLOOR: begin
        begin_test("gate_floor");
        chan.jitter = 1;
        latency = chan.pre_beats;
        chan.shift = 1;
        chan.pre_pattern = 16'b0001;
        pattern_length = chan.pre_beats + 4;
        fraction = 255;
        reads = 3;
        spread_dqs(UI / 2);
        plan_gate = 1;
      end

      T_GATE_NO_READS: begin
        begin_test("gate_no_reads");
        reads = 0;
        all_fail = 1;
        plan_gate = 1;
      end

      T_GATE_BAD_PATTERN: begin
        begin_test("gate_bad_pattern");
        pattern_length = 40;
        for (int g = 0; g < GROUPS; g++) chan.dqs_offset[g] = rng.range(1, UI / 2 - 2);
        all_fail  = 1;
        plan_gate = 1;
      end

      // the preamble lands where the whole pattern no longer fits in the window
      T_GATE_LATE: begin
        begin_test("gate_late");
        pattern_length = chan.pre_beats + 8;
        chan.shift = 33 - pattern_length;
        for (int g = 0; g < GROUPS; g++) chan.dqs_offset[g] = UI / 4;
        all_fail  = 1;
        plan_gate = 1;
      end

      // the next read's toggles fill the end of the window, which the sweep must not see
      T_GATE_TRAILING: begin
        begin_test("gate_trailing");
        chan.pre_beats = 5;
        chan.pre_pattern = 16'b00001;
        chan.trailing = 1;
        pattern_length = 12;
        plan_gate = 1;
      end

      // a two-bit pattern matches at every toggle, and the first match must win
      T_GATE_SHORT: begin
        begin_test("gate_short_pattern");
        chan.pre_pattern = 16'b0010;
        chan.jitter = 1;
        chan.shift = rng.range(0, 6);
        pattern_length = 2;
        spread_dqs(UI / 2);
        plan_gate = 1;
      end

      // DDR5's 1 tCK preamble with every phase-0 sample near a DQS edge, where
      // noise can move the first read's lowest match by whole periods
      T_GATE_TOGGLE: begin
        begin_test($sformatf("gate_toggle_reads%0d_%0d", (round < 4) ? 2 : 1, round));
        reads = (round < 4) ? 2 : 1;
        chan.pre_beats = 2;
        chan.pre_pattern = 16'b01;
        chan.grain = 100;
        chan.sample_jitter = 1;
        chan.jitter = 250;
        for (int g = 0; g < GROUPS; g++) chan.dqs_offset[g] = rng.range(97 * UI, 99 * UI);
        pattern_length = 8;
        fraction = UI / 4;
        stable = (FINE_W > 4) ? 5 : 4;
        plan_gate = 1;
        plan_rank = RANKS - 1;
      end

      T_ABORT: begin
        begin_test($sformatf("abort_%0d", round));
        spread_flyby();
        spread_dqs(UI / 2);
        chan.jitter  = 2;
        backpressure = round % 3 == 1;
        abort_mode   = ABORT_AT;
        if (round % 4 != 0) abort_position = rng.range(0, 2 * UI + 8);
        plan_gate = 1'(round % 2);
        plan_rank = round % RANKS;
      end

      T_ABORT_LATE: begin
        begin_test("abort_late");
        spread_flyby();
        abort_mode = ABORT_LATE;
      end

      T_RESET: begin
        begin_test("reset_mid_step");
        spread_flyby();
        reset_cycle = cycle + rng.range(20, 1000);
      end

      default: begin
        begin_test("gate_after_reset");
        chan.jitter = 1;
        for (int g = 0; g < GROUPS; g++) chan.dqs_offset[g] = rng.range(0, UI - 1);
        plan_gate = 1;
      end
    endcase
  endfunction

  task automatic recover_reset();
    if (!reset_hit) error("reset never hit");
    reset_cycle = -1;
    idle_inputs();
    busy_watch   = 0;
    request_open = 0;
    abort_open   = 0;
    repeat (3) begin
      tick();
      if (shw.valid || step.busy || step.pos_ready || step.done || step.fail_valid) begin
        error("engine active in reset");
      end
    end
    rst_n = 1'b1;
    quiet = 1;
    repeat (8) tick();
    quiet = 0;
    randomize_codes();
  endtask

  // an abort with no step since reset has no snapshot to restore
  task automatic abort_after_reset();
    int earlier[GROUPS];
    for (int g = 0; g < GROUPS; g++) earlier[g] = writes[g];
    got_done = 0;
    abort_cycle = cycle + 1;
    wait_done(GROUPS + 12, "an abort after reset");
    abort_cycle = -1;
    if (done_status != SST_ABORTED) begin
      error($sformatf("abort after reset ended with status %0d", done_status));
    end
    for (int g = 0; g < GROUPS; g++) begin
      if (writes[g] != earlier[g]) error($sformatf("group %0d written by an abort after reset", g));
    end
  endtask

  function automatic void add(test_e kind, int round);
    plan_entry_t entry;
    entry.kind  = kind;
    entry.round = round;
    plan.push_back(entry);
  endfunction

  initial begin
    bit [63:0] seed;
    string suite;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("suite=%s", suite)) suite = "default";
    rng = new(seed);
    cycle = 0;
    passed = 0;
    failed = 0;
    request_open = 0;
    abort_open = 0;
    reset_cycle = -1;
    abort_cycle = -1;
    quiet = 0;
    busy_watch = 0;
    final_open = 0;
    cfg.gate_pattern = '0;
    cfg.latency = '0;
    cres.dqs_win = '0;
    step.kind = STEP_WLVL;
    step.rank = '0;
    wl_fb = '0;
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) tick();
    rst_n = 1'b1;
    randomize_codes();
    $display("gly_lvl_tb %s: RANKS %0d GROUPS %0d GROUP_BITS %0d FINE_W %0d seed %0d", suite,
             RANKS, GROUPS, GROUP_BITS, FINE_W, seed);

    for (int round = 0; round < 4; round++) add(T_LEVEL_FLYBY, round);
    add(T_LEVEL_NOISY, 0);
    add(T_LEVEL_EXACT, 0);
    add(T_LEVEL_EVEN, 0);
    add(T_LEVEL_SILENT, 0);
    add(T_LEVEL_NO_STROBES, 0);
    add(T_LEVEL_TIES, 0);
    add(T_LEVEL_WINDOW_END, 0);
    for (int round = 0; round < 4; round++) add(T_GATE_RANDOM, round);
    add(T_GATE_PHASE, 0);
    add(T_GATE_GLITCH, 0);
    add(T_GATE_EXACT, 0);
    add(T_GATE_FLOOR, 0);
    add(T_GATE_NO_READS, 0);
    add(T_GATE_BAD_PATTERN, 0);
    add(T_GATE_LATE, 0);
    add(T_GATE_TRAILING, 0);
    add(T_GATE_SHORT, 0);
    for (int round = 0; round < 8; round++) add(T_GATE_TOGGLE, round);
    for (int round = 0; round < 8; round++) add(T_ABORT, round);
    add(T_ABORT_LATE, 0);
    add(T_RESET, 0);
    add(T_AFTER_RESET, 0);

    foreach (plan[i]) begin
      prepare(plan[i].kind, plan[i].round);
      run_step(plan_gate, plan_rank);
      if (plan[i].kind == T_RESET) begin
        recover_reset();
        abort_after_reset();
      end
      end_test();
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
