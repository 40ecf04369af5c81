module gly_eye_tb
  import gly_pkg::*;
  import gly_eye_tb_pkg::*;
#(
    parameter int RANKS = 2,
    parameter int GROUPS = 4,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 5
);

  localparam int LANES = GROUPS * GROUP_BITS;
  localparam int CODE_W = COARSE_W + FINE_W;
  localparam int CODE_MAX = 2 ** CODE_W - 1;
  localparam int UI = 2 ** FINE_W;
  localparam int CENTRE = 2 * UI;
  localparam int SCALE = UI / 32;
  localparam int MAP_MAX = 511;
  localparam int ANSWER_LIMIT = 20000;

  typedef enum int {
    ABORT_NONE,
    ABORT_AT_START,
    ABORT_AT_POSITION,
    ABORT_LATE
  } abort_e;

  typedef enum int {
    T_READ_RANDOM,
    T_READ_NOISE,
    T_UP_ONLY,
    T_DOWN_ONLY,
    T_SINGLE_POINT,
    T_DEAD_RANK,
    T_CORNER,
    T_WRITE_RANDOM,
    T_FULL_RANGE,
    T_ABORT,
    T_ABORT_LATE,
    T_RESET,
    T_AFTER_RESET,
    T_SIXTEEN,
    T_LATE,
    T_LATE_RANDOM,
    T_WRITE_DEFAULT
  } test_e;

  typedef struct {
    test_e kind;
    int round;
  } plan_entry_t;

  logic clk;
  logic rst_n;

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

  gly_step_if step ();

  gly_eye #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.unit),
      .step (step.engine),
      .cres (cres.user),
      .code (code.user),
      .shw  (shw.src),
      .evt  (evt.eye)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  gly_eye_rng rng;
  gly_eye_channel channel;
  gly_eye_ref reference;

  // code arrays as the update engine would hold them
  int shadow_code[RANKS][2][LANES];
  int shadow_vref[RANKS][GROUPS];
  int active_code[RANKS][2][LANES];
  int active_vref[RANKS][GROUPS];
  int snapshot_code[LANES];
  int snapshot_vref[GROUPS];
  int vref_list[VREF_POINTS];

  // step under test
  string test_name;
  int cycle;
  int errors;
  int reported;
  int passed;
  int failed;
  bit step_write;
  int step_rank;
  int point_count;
  int nominal_point;
  int passes;
  int err_thresh;
  bit noise;
  bit backpressure;
  int visit;
  int position;

  plan_entry_t plan[$];
  bit plan_write;
  int plan_rank;

  // monitor state
  bit request_open;
  bit abort_open;
  bit got_ready;
  bit got_done;
  step_status_e done_status;
  abort_e abort_mode;
  int abort_cycle;
  int abort_delay;
  int abort_visit;
  int abort_position;
  bit aborted;
  int reset_cycle;
  bit reset_hit;
  bit quiet;
  event sampled;
  int code_writes[GROUPS];
  int vref_writes[GROUPS];
  int fail_seen[GROUPS];
  int result_seen[LANES];
  logic [31:0] result_word[LANES];
  int map_seen[GROUPS][VREF_POINTS];
  logic [15:0] map_word[GROUPS][VREF_POINTS];

  function automatic void error(string message);
    errors++;
    if (reported < 30) begin
      reported++;
      $display("ERROR %s cycle %0d: %s", test_name, cycle, message);
    end
  endfunction

  function automatic int kind_index(bit write);
    return write ? 1 : 0;
  endfunction

  function automatic int point_of_vref(int value);
    for (int q = 0; q < point_count; q++) begin
      if (vref_list[q] == value) return q;
    end
    return -1;
  endfunction

  function automatic void publish_active();
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        code.rd[r][l] = CODE_W'(active_code[r][0][l]);
        code.wr[r][l] = CODE_W'(active_code[r][1][l]);
      end
      for (int g = 0; g < GROUPS; g++) begin
        code.vref[r][g] = VREF_W'(active_vref[r][g]);
      end
    end
  endfunction

  // a window applies every pending code of the rank
  function automatic void apply_window();
    for (int r = 0; r < RANKS; r++) begin
      active_code[r] = shadow_code[r];
      active_vref[r] = shadow_vref[r];
    end
    publish_active();
  endfunction

  function automatic void randomize_codes();
    for (int r = 0; r < RANKS; r++) begin
      for (int k = 0; k < 2; k++) begin
        for (int l = 0; l < LANES; l++) begin
          shadow_code[r][k][l] = rng.range(0, CODE_MAX);
        end
      end
      for (int g = 0; g < GROUPS; g++) begin
        shadow_vref[r][g] = rng.range(0, 127);
      end
    end
    apply_window();
  endfunction

  // shadow write accepted at the coming edge
  function automatic void take_shadow_write();
    int g;
    int kind;
    g = int'(shw.group);
    if (int'(shw.rank) != step_rank) error($sformatf("shadow write to rank %0d", shw.rank));
    if (g >= GROUPS) begin
      error($sformatf("shadow write to group %0d", g));
      return;
    end
    if (!request_open && !abort_open) error("shadow write outside a request");
    case (shw.kind)
      CODE_VREF: begin
        if (step_write) error("Vref write in a write-eye step");
        if (shw.mask != GROUP_BITS'(1)) error("Vref write with a lane mask");
        if (int'(shw.value[0]) > 127) error($sformatf("Vref value %0h", shw.value[0]));
        shadow_vref[step_rank][g] = int'(shw.value[0]);
        vref_writes[g]++;
      end
      CODE_RD, CODE_WR: begin
        kind = (shw.kind == CODE_WR) ? 1 : 0;
        if (kind != kind_index(step_write)) error($sformatf("code kind %0d", shw.kind));
        if (shw.mask != '1) error("code write without every lane");
        for (int i = 0; i < GROUP_BITS; i++) begin
          if (int'(shw.value[i]) > CODE_MAX) error($sformatf("code value %0h", shw.value[i]));
          shadow_code[step_rank][kind][g*GROUP_BITS+i] = int'(shw.value[i]);
        end
        code_writes[g]++;
      end
      default: error($sformatf("shadow write of kind %0d", shw.kind));
    endcase
  endfunction

  // every check and the abort pulse happen at the falling edge, before the driver moves
  function automatic void monitor();
    bit ready;

    if (quiet && (shw.valid || evt.res_we || evt.map_we || step.busy || step.pos_ready ||
                  step.done || step.fail_valid)) begin
      error("engine active while idle");
    end

    // answers
    if (step.pos_ready && step.done) error("pos_ready and done together");
    if (step.pos_ready) begin
      if (!request_open) error("pos_ready without a request");
      if (step.pos_job != (step_write ? JOB_WRITE_READ : JOB_READ)) error("wrong pos_job");
      got_ready = 1;
      request_open = 0;
    end
    if (step.done) begin
      if (!request_open && !abort_open) error("done without a request or abort");
      got_done = 1;
      done_status = step.status;
      request_open = 0;
      abort_open = 0;
    end

    // shadow port
    ready = !backpressure || rng.chance(60);
    shw.ready = ready;
    if (shw.valid && ready) take_shadow_write();

    // result and map memories
    if (evt.res_we) begin
      int lane;
      lane = int'(evt.res_lane);
      if (int'(evt.res_rank) != step_rank) error("result for another rank");
      if (evt.res_kind != step_write) error("result of the wrong kind");
      if (lane >= LANES) error($sformatf("result for lane %0d", lane));
      else begin
        result_seen[lane]++;
        result_word[lane] = evt.res_data;
      end
    end
    if (evt.map_we) begin
      int g;
      int q;
      g = int'(evt.map_group);
      q = int'(evt.map_point);
      if (step_write) error("eye map write in a write-eye step");
      if (int'(evt.map_rank) != step_rank) error("eye map for another rank");
      if (g >= GROUPS) error($sformatf("eye map for group %0d", g));
      else begin
        map_seen[g][q]++;
        map_word[g][q] = evt.map_data;
      end
    end
    if (step.fail_valid) begin
      if (int'(step.fail_group) >= GROUPS) error("failure of a missing group");
      else fail_seen[int'(step.fail_group)]++;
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

  // testbench process at the falling edge, blocking writes are intended
  /* verilator lint_off BLKSEQ */
  always @(negedge clk) begin
    cycle++;
    if (reset_cycle >= 0 && cycle == reset_cycle) begin
      rst_n = 1'b0;
      reset_hit = 1;
    end
    if (rst_n) monitor();
    ->sampled;
  end
  /* verilator lint_on BLKSEQ */

  task automatic tick();
    @(sampled);
  endtask

  function automatic void idle_inputs();
    step.start = 1'b0;
    step.pos_req = 1'b0;
    step.abort = 1'b0;
    cres.pass_valid = 1'b0;
    cres.pass_job_last = 1'b0;
    shw.ready = 1'b1;
  endfunction

  // configuration of a step
  function automatic void configure(int count, int nominal, int pass_count, int thresh);
    point_count = count;
    nominal_point = nominal;
    passes = pass_count;
    err_thresh = thresh;
    cfg.vref_count = (VPT_W + 1)'(count);
    cfg.vref_nominal = VPT_W'(nominal);
    cfg.passes = PASS_W'(pass_count);
    cfg.err_thresh = THR_W'(thresh);
    for (int q = 0; q < VREF_POINTS; q++) begin
      cfg.vref_list[q] = VREF_W'(vref_list[q]);
    end
  endfunction

  function automatic void spread_vref_list(int first, int step_size);
    for (int q = 0; q < VREF_POINTS; q++) vref_list[q] = (first + q * step_size) % 128;
  endfunction

  // per-lane error counts of one pass, with a minority of passes flipped when noisy
  task automatic send_passes();
    int total;
    int kind;
    bit open  [LANES];
    int flips [LANES];
    total = (passes == 0) ? 1 : passes;
    kind  = kind_index(step_write);
    for (int l = 0; l < LANES; l++) begin
      int q;
      int limit;
      q = 0;
      if (!step_write) begin
        q = point_of_vref(active_vref[step_rank][l/GROUP_BITS]);
        if (q < 0) begin
          error($sformatf(
                "traffic at Vref %0d outside the list", active_vref[step_rank][l/GROUP_BITS]));
          q = 0;
        end
      end
      open[l] = channel.opens(l, q, active_code[step_rank][kind][l]);
      limit = open[l] ? (total - 1) / 2 : total / 2;
      flips[l] = 0;
      if (noise) begin
        int count;
        count = rng.range(0, limit);
        while ($countones(flips[l]) < count) flips[l] |= 1 << rng.range(0, total - 1);
      end
    end

    repeat (rng.range(
        0, 3
    )) begin
      tick();
      if (aborted || reset_hit) return;
    end
    for (int p = 0; p < total; p++) begin
      for (int l = 0; l < LANES; l++) begin
        bit good;
        good = open[l] ^ flips[l][p];
        cres.pass_err[l] =
            ERR_W'(good ? rng.range(0, err_thresh) :
                   ((rng.chance(10)) ? 1023 : rng.range(err_thresh + 1, err_thresh + 40)));
      end
      cres.pass_valid = 1'b1;
      cres.pass_rank = RANK_W'(step_rank);
      cres.pass_job_last = p == total - 1;
      tick();
      cres.pass_valid = 1'b0;
      cres.pass_job_last = 1'b0;
      if (aborted || reset_hit) return;
      if (p != total - 1) begin
        repeat (rng.range(
            0, 2
        )) begin
          tick();
          if (aborted || reset_hit) return;
          if (!step.busy) error("busy low between passes");
        end
      end
    end
  endtask

  // checks once every shadow write of a position is in
  function automatic void check_position(int latency);
    int point;
    int items;
    point = reference.order[visit];
    items = 0;
    for (int g = 0; g < GROUPS; g++) begin
      if (code_writes[g] != 1)
        error($sformatf("group %0d code written %0d times", g, code_writes[g]));
      if (!step_write && position == 0) begin
        if (vref_writes[g] != 1)
          error($sformatf("group %0d Vref written %0d times", g, vref_writes[g]));
      end else if (vref_writes[g] != 0) begin
        error($sformatf("group %0d Vref rewritten inside a point", g));
      end
      items += code_writes[g] + vref_writes[g];
    end
    if (!backpressure && latency > items + 1) begin
      error($sformatf("position fill took %0d cycles for %0d writes", latency, items));
    end

    apply_window();
    for (int l = 0; l < LANES; l++) begin
      int expected;
      expected = reference.code_at(visit, position, l);
      if (active_code[step_rank][kind_index(step_write)][l] != expected) begin
        error($sformatf(
              "point %0d position %0d lane %0d at code %0d, expected %0d",
              point,
              position,
              l,
              active_code[step_rank][kind_index(
                  step_write
              )][l],
              expected
              ));
      end
    end
    if (!step_write) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (active_vref[step_rank][g] != vref_list[point]) begin
          error($sformatf("point %0d group %0d at Vref %0d", point, g, active_vref[step_rank][g]));
        end
      end
    end
  endfunction

  task automatic drive_positions();
    forever begin
      int wait_cycles;
      int request_cycle;
      int last_pass;
      wait_cycles = 0;
      while (step.busy) begin
        tick();
        if (aborted || reset_hit) return;
        if (++wait_cycles > ANSWER_LIMIT) begin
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

      for (int g = 0; g < GROUPS; g++) begin
        code_writes[g] = 0;
        vref_writes[g] = 0;
      end
      got_ready = 0;
      got_done = 0;
      step.pos_req = 1'b1;
      request_open = 1;
      request_cycle = cycle;
      if (abort_mode == ABORT_AT_POSITION && visit == abort_visit && position == abort_position) begin
        abort_cycle = cycle + 1 + abort_delay;
      end
      tick();
      step.pos_req = 1'b0;
      if (aborted || reset_hit) return;
      wait_cycles = 0;
      while (!got_ready && !got_done) begin
        tick();
        if (aborted || reset_hit) return;
        if (++wait_cycles > ANSWER_LIMIT) begin
          error("no answer to pos_req");
          return;
        end
      end
      if (got_done) return;

      if (visit >= reference.order.size()) begin
        error("position past the end of the step");
        return;
      end
      check_position(cycle - request_cycle);

      send_passes();
      if (aborted || reset_hit) return;

      // busy must fall a few cycles after the last pass
      last_pass = cycle;
      while (step.busy) begin
        tick();
        if (aborted || reset_hit) return;
      end
      position++;
      if (position == reference.positions[visit]) begin
        if (cycle - last_pass > 8)
          error($sformatf("point close took %0d cycles", cycle - last_pass));
        visit++;
        position = 0;
      end else if (cycle - last_pass > 4) begin
        error($sformatf("next position took %0d cycles", cycle - last_pass));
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
    int kind;
    kind = kind_index(step_write);
    if (done_status != SST_ABORTED) error($sformatf("abort ended with status %0d", done_status));
    for (int l = 0; l < LANES; l++) begin
      if (shadow_code[step_rank][kind][l] != snapshot_code[l]) begin
        error($sformatf(
              "lane %0d left at %0d after abort, snapshot %0d",
              l,
              shadow_code[step_rank][kind][l],
              snapshot_code[l]
              ));
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      if (shadow_vref[step_rank][g] != snapshot_vref[g]) begin
        error($sformatf(
              "group %0d Vref %0d after abort, snapshot %0d",
              g,
              shadow_vref[step_rank][g],
              snapshot_vref[g]
              ));
      end
    end
  endfunction

  // end of step against the reference
  function automatic void check_results();
    int kind;
    bit failed_any;
    kind = kind_index(step_write);
    failed_any = 0;
    if (visit != reference.order.size() || position != 0) begin
      error($sformatf(
            "step ended at visit %0d position %0d of %0d visits",
            visit,
            position,
            reference.order.size()
            ));
    end
    for (int l = 0; l < LANES; l++) begin
      int g;
      int q;
      int expected;
      g = l / GROUP_BITS;
      q = reference.chosen[g];
      failed_any |= !reference.live[l];
      expected = reference.live[l] ? reference.point_centre(l, q) : snapshot_code[l];
      if (shadow_code[step_rank][kind][l] != expected) begin
        error($sformatf(
              "lane %0d trained to %0d, expected %0d", l, shadow_code[step_rank][kind][l], expected
              ));
      end
      if (result_seen[l] != 1) begin
        error($sformatf("lane %0d result written %0d times", l, result_seen[l]));
      end else if (reference.live[l]) begin
        if (result_word[l][29:27] != LRES_CENTRED || result_word[l][8:0] != 9'(reference.left[l][q]) ||
            result_word[l][17:9] != 9'(reference.right[l][q]) ||
            result_word[l][26:18] != 9'(reference.point_centre(
                l, q
            )) || result_word[l][31:30] != 0) begin
          error($sformatf(
                "lane %0d result %08h, expected left %0d right %0d at point %0d",
                l,
                result_word[l],
                reference.left[l][q],
                reference.right[l][q],
                q
                ));
        end
      end else if (result_word[l][29:27] != LRES_FAILED) begin
        error($sformatf("failed lane %0d result %08h", l, result_word[l]));
      end
    end

    for (int g = 0; g < GROUPS; g++) begin
      if (fail_seen[g] != (reference.group_dead[g] ? 1 : 0)) begin
        error($sformatf("group %0d failure reported %0d times", g, fail_seen[g]));
      end
      if (!step_write) begin
        int expected;
        expected = reference.group_dead[g] ? snapshot_vref[g] : vref_list[reference.chosen[g]];
        if (shadow_vref[step_rank][g] != expected) begin
          error($sformatf(
                "group %0d Vref %0d, expected %0d (point %0d)",
                g,
                shadow_vref[step_rank][g],
                expected,
                reference.chosen[g]
                ));
        end
        for (int q = 0; q < VREF_POINTS; q++) begin
          int writes;
          writes = (q < channel.points) ? reference.map_writes(g, q) : 0;
          if (map_seen[g][q] != writes) begin
            error($sformatf("map of group %0d point %0d written %0d times, expected %0d", g, q,
                            map_seen[g][q], writes));
          end else if (writes != 0) begin
            logic [15:0] expected_word;
            int narrowest;
            narrowest = reference.narrow[g][q] > MAP_MAX ? MAP_MAX : reference.narrow[g][q];
            expected_word = {1'b1, 2'b00, 4'(reference.live_count[g][q]), 9'(narrowest)};
            if (map_word[g][q] != expected_word) begin
              error($sformatf(
                    "map of group %0d point %0d is %04h, expected %04h",
                    g,
                    q,
                    map_word[g][q],
                    expected_word
                    ));
            end
          end
        end
      end else if (shadow_vref[step_rank][g] != snapshot_vref[g]) begin
        error("write eye moved a Vref");
      end
    end
    if (done_status != (failed_any ? SST_ITEM_FAIL : SST_OK)) begin
      error($sformatf("status %0d", done_status));
    end
  endfunction

  task automatic run_step(bit write, int rank);
    int kind;
    step_write = write;
    step_rank = rank;
    kind = kind_index(write);
    reference.run(point_count, nominal_point, write);
    for (int l = 0; l < LANES; l++) begin
      snapshot_code[l] = active_code[rank][kind][l];
      result_seen[l]   = 0;
    end
    if (test_name == "read_late_lanes") check_late_stimulus();
    for (int g = 0; g < GROUPS; g++) begin
      snapshot_vref[g] = active_vref[rank][g];
      fail_seen[g] = 0;
      for (int q = 0; q < VREF_POINTS; q++) map_seen[g][q] = 0;
    end
    visit = 0;
    position = 0;
    aborted = 0;
    reset_hit = 0;
    got_done = 0;
    quiet = 0;

    step.kind = write ? STEP_WRITE_EYE : STEP_READ_EYE;
    step.rank = RANK_W'(rank);
    step.start = 1'b1;
    if (abort_mode == ABORT_AT_START) abort_cycle = cycle + 1 + abort_delay;
    tick();
    step.start = 1'b0;
    drive_positions();
    if (!aborted) abort_cycle = -1;

    if (reset_hit) return;
    if (aborted) begin
      cres.pass_valid = 1'b0;
      step.pos_req = 1'b0;
      wait_done(backpressure ? 40 * GROUPS + 100 : 4 * GROUPS + 40, "abort");
      check_restored();
    end else begin
      check_results();
      if (abort_mode == ABORT_LATE) begin
        abort_cycle = cycle + 1;
        got_done = 0;
        wait_done(backpressure ? 40 * GROUPS + 100 : 4 * GROUPS + 40, "a late abort");
        check_restored();
      end
    end
    abort_mode  = ABORT_NONE;
    abort_cycle = -1;
    repeat (2) tick();
    quiet = 1;
    repeat (4) tick();
    quiet = 0;
    apply_window();
  endtask

  // lane eyes that narrow away from an optimum point of their group
  function automatic void random_channel(int points, int nominal, int dead_percent);
    int optimum[GROUPS];
    channel   = new(LANES, points);
    reference = new(channel, GROUPS, GROUP_BITS, CODE_MAX);
    for (int g = 0; g < GROUPS; g++) optimum[g] = rng.range(0, points - 1);
    for (int l = 0; l < LANES; l++) begin
      int centre;
      int base;
      int slope;
      int drift;
      int reach;
      if (rng.chance(dead_percent)) continue;
      centre = CENTRE + rng.range(-3 * UI / 2, 3 * UI / 2);
      base = rng.range(UI * 35 / 100, UI * 60 / 100);
      slope = rng.range(1, 3) * SCALE;
      drift = rng.range(-2, 2) * SCALE;
      reach = (nominal > optimum[l/GROUP_BITS]) ? nominal - optimum[l/GROUP_BITS] :
          optimum[l/GROUP_BITS] - nominal;
      for (int q = 0; q < points; q++) begin
        int distance;
        int width;
        distance = (q > optimum[l/GROUP_BITS]) ? q - optimum[l/GROUP_BITS] :
            optimum[l/GROUP_BITS] - q;
        width = base + slope * (reach - distance);
        if (q != nominal) width += rng.range(-SCALE, SCALE);
        if (width > 0) begin
          channel.set_centred(l, q, centre + drift * (q - nominal) + rng.range(-1, 1), width);
        end
      end
    end
  endfunction

  function automatic void close_eye(int lane, int point);
    channel.set_eye(lane, point, 1, 0);
  endfunction

  // lanes closed at the nominal point that open at later points, hand-placed
  function automatic void late_channel();
    int points;
    int nominal;
    int late;
    points = 8;
    nominal = 6;
    random_channel(points, nominal, 0);
    for (int g = 0; g < 4; g++) begin
      for (int b = 0; b < GROUP_BITS; b++) begin
        for (int q = 0; q < points; q++) begin
          channel.set_centred(g * GROUP_BITS + b, q, CENTRE + 5 * b - 3 * g, UI / 2 + q);
        end
      end
    end

    // open 0.4 UI at points 2 to 5 only
    late = 1;
    for (int q = 0; q < points; q++) close_eye(late, q);
    for (int q = 2; q <= 5; q++) channel.set_centred(late, q, CENTRE + UI / 3 + q, 2 * UI / 5);

    // dead lane, and a lane open only on the far side of the nominal point
    for (int q = 0; q < points; q++) close_eye(GROUP_BITS, q);
    late = GROUP_BITS + 2;
    for (int q = 0; q < points; q++) close_eye(late, q);
    channel.set_centred(late, 7, CENTRE - UI, 2 * UI / 5);

    // a group closed at the nominal point, and a lane that never shares a point with it
    for (int b = 0; b < GROUP_BITS; b++) begin
      for (int q = 0; q < points; q++) close_eye(2 * GROUP_BITS + b, q);
      if (b < GROUP_BITS - 1) begin
        channel.set_centred(2 * GROUP_BITS + b, 3, CENTRE + UI / 2, UI / 2);
        channel.set_centred(2 * GROUP_BITS + b, 4, CENTRE + UI / 2 + 2, UI / 2);
      end else begin
        channel.set_centred(2 * GROUP_BITS + b, 0, CENTRE, UI / 2);
      end
    end

    // a lane that must scan again across the nominal point, and one at the range end
    late = 3 * GROUP_BITS;
    for (int q = 0; q < points; q++) close_eye(late, q);
    channel.set_centred(late, 5, CENTRE - UI / 2, 2 * UI / 5);
    channel.set_centred(late, 4, CENTRE - UI / 2 + 3, 2 * UI / 5);
    channel.set_centred(late, 7, CENTRE + UI, 2 * UI / 5);
    late = 3 * GROUP_BITS + 1;
    for (int q = 0; q < points; q++) close_eye(late, q);
    channel.set_eye(late, 5, CODE_MAX - 2 * UI / 5, CODE_MAX + 10);
    channel.set_eye(late, 4, CODE_MAX - UI / 2, CODE_MAX + 10);
  endfunction

  // outcome that the hand-placed eyes call for, against the reference model
  function automatic void expect_live(int lane, bit live);
    if (reference.live[lane] != live) begin
      error($sformatf("stimulus: lane %0d live %0d in the reference, placed for %0d", lane,
                      reference.live[lane], live));
    end
  endfunction

  function automatic void check_late_stimulus();
    for (int b = 0; b < GROUP_BITS; b++) begin
      expect_live(b, 1);
      expect_live(GROUP_BITS + b, b != 0);
      expect_live(2 * GROUP_BITS + b, b != GROUP_BITS - 1);
      expect_live(3 * GROUP_BITS + b, 1);
    end
    if (reference.chosen[0] < 2 || reference.chosen[0] > 5) error("stimulus: group 0 choice");
    if (reference.chosen[1] != 7) error("stimulus: group 1 choice");
    if (reference.chosen[2] < 3 || reference.chosen[2] > 4) error("stimulus: group 2 choice");
    if (reference.last_join[3] == 0 || reference.map_writes(3, 6) != 2) begin
      error("stimulus: group 3 map not rewritten");
    end
  endfunction

  function automatic void begin_test(string name);
    test_name = name;
    errors = 0;
    reported = 0;
    abort_mode = ABORT_NONE;
    abort_cycle = -1;
    reset_cycle = -1;
    noise = 0;
    backpressure = 0;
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

  // tests
  function automatic void prepare(test_e kind, int round);
    int u;
    u = SCALE;
    plan_write = 0;
    plan_rank = 0;
    case (kind)
      T_READ_RANDOM: begin
        begin_test("read_random");
        spread_vref_list(30, 6);
        configure(5, 2, 3, 0);
        random_channel(5, 2, 5);
      end

      T_READ_NOISE: begin
        begin_test("read_noise");
        noise = 1;
        backpressure = 1;
        spread_vref_list(90, -5);
        configure(7, 3, 4, 6);
        random_channel(7, 3, 5);
        plan_rank = RANKS - 1;
      end

      T_UP_ONLY: begin
        begin_test("read_up_only");
        spread_vref_list(20, 7);
        configure(4, 0, 0, 2);
        random_channel(4, 0, 0);
      end

      T_DOWN_ONLY: begin
        begin_test("read_down_only");
        noise = 1;
        spread_vref_list(100, -3);
        configure(4, 3, 5, 0);
        random_channel(4, 3, 0);
      end

      T_SINGLE_POINT: begin
        begin_test("read_single_point");
        spread_vref_list(64, 1);
        configure(1, 0, 3, 0);
        random_channel(1, 0, 10);
      end

      T_DEAD_RANK: begin
        begin_test("read_dead_rank");
        spread_vref_list(40, 4);
        configure(3, 1, 3, 0);
        channel   = new(LANES, 3);
        reference = new(channel, GROUPS, GROUP_BITS, CODE_MAX);
      end

      // hand-placed eyes in units of 1/32 UI, the rest random
      T_CORNER: begin
        begin_test("read_corner");
        spread_vref_list(40, 12);
        configure(5, 2, 3, 0);
        random_channel(5, 2, 0);

        // eyes across a UI boundary and eyes clipped by the code range
        channel.set_eye(0, 2, 50 * u, 79 * u);
        channel.set_eye(0, 1, 52 * u, 76 * u);
        channel.set_eye(0, 0, 55 * u, 70 * u);
        channel.set_eye(0, 3, 51 * u, 78 * u);
        channel.set_eye(0, 4, 50 * u, 80 * u);
        channel.set_eye(1, 2, 20 * u, 44 * u);
        channel.set_eye(1, 1, 21 * u, 43 * u);
        channel.set_eye(1, 0, 22 * u, 42 * u);
        channel.set_eye(1, 3, 20 * u, 45 * u);
        channel.set_eye(1, 4, 19 * u, 46 * u);
        for (int q = 0; q < 5; q++) begin
          channel.set_eye(2, q, -40, 15 * u + q);
          channel.set_eye(3, q, CODE_MAX - 17 * u - q, CODE_MAX + 40);
        end

        // dead lane, equal runs, a short first run, a lane that closes and reopens
        for (int q = 0; q < 5; q++) begin
          channel.set_eye(4, q, 1, 0);
          channel.set_eye(5, q, 10 * u, 20 * u - 1);
          channel.set_eye(6, q, 41 * u, 69 * u);
        end
        channel.set_eye(5, 2, 60 * u, 70 * u - 1);
        channel.island_low[5][2]  = 10 * u;
        channel.island_high[5][2] = 20 * u - 1;
        channel.island_low[6][2]  = 5 * u;
        channel.island_high[6][2] = 8 * u;
        channel.set_eye(7, 2, 50 * u, 70 * u);
        channel.set_eye(7, 1, 90 * u, 100 * u);
        channel.set_eye(7, 0, 50 * u, 64 * u);
        channel.set_eye(7, 3, 90 * u, 100 * u);
        channel.set_eye(7, 4, 58 * u, 80 * u);

        // dead group
        for (int b = 0; b < GROUP_BITS; b++) begin
          for (int q = 0; q < 5; q++) channel.set_eye(2 * GROUP_BITS + b, q, 1, 0);
        end

        // equal narrowest eyes at points 1 and 3
        for (int b = 0; b < GROUP_BITS; b++) begin
          int l;
          l = 3 * GROUP_BITS + b;
          channel.set_centred(l, 2, 64 * u + b, 10 * u + b);
          channel.set_centred(l, 1, 64 * u + b, 14 * u + b);
          channel.set_centred(l, 3, 64 * u + b, 14 * u + b);
          channel.set_centred(l, 0, 64 * u + b, 12 * u + b);
          channel.set_centred(l, 4, 64 * u + b, 12 * u + b);
        end
      end

      T_WRITE_RANDOM: begin
        begin_test("write_random");
        noise = 1;
        backpressure = 1;
        configure(1, 0, 3, 4);
        random_channel(1, 0, 5);
        plan_write = 1;
        plan_rank  = RANKS - 1;
      end

      T_FULL_RANGE: begin
        begin_test("read_full_range");
        spread_vref_list(50, 9);
        configure(3, 1, 1, 0);
        random_channel(3, 1, 0);
        for (int q = 0; q < 3; q++) channel.set_eye(1, q, -10, CODE_MAX + 10);
        plan_rank = RANKS - 1;
      end

      T_ABORT: begin
        begin_test($sformatf("abort_%0d", round));
        plan_write = round % 4 == 3;
        plan_rank = round % RANKS;
        backpressure = round % 2 == 1;
        spread_vref_list(30 + round, 6);
        if (plan_write) configure(1, 0, 2, 0);
        else configure(4, 1, 2, 0);
        random_channel(point_count, nominal_point, 5);
        reference.run(point_count, nominal_point, plan_write);
        if (round % 4 == 0) begin
          abort_mode  = ABORT_AT_START;
          abort_delay = rng.range(0, 3);
        end else begin
          abort_mode  = ABORT_AT_POSITION;
          abort_delay = rng.range(0, 2 * GROUPS + 12);
          abort_visit = rng.range(0, reference.order.size());
          if (round % 4 == 2) abort_visit = reference.order.size();
          if (abort_visit == reference.order.size()) begin
            abort_position = 0;
            abort_delay = rng.range(0, LANES / 2);
          end else begin
            abort_position = rng.range(0, reference.positions[abort_visit] - 1);
          end
        end
      end

      T_ABORT_LATE: begin
        begin_test("abort_late");
        spread_vref_list(45, 3);
        configure(2, 0, 1, 0);
        random_channel(2, 0, 0);
        abort_mode = ABORT_LATE;
      end

      T_RESET: begin
        begin_test("reset_mid_step");
        spread_vref_list(30, 6);
        configure(3, 1, 3, 0);
        random_channel(3, 1, 0);
        reset_cycle = cycle + rng.range(100, 10 * (CODE_MAX + 1));
      end

      T_AFTER_RESET: begin
        begin_test("read_after_reset");
        spread_vref_list(33, 5);
        configure(3, 2, 3, 0);
        random_channel(3, 2, 0);
      end

      T_SIXTEEN: begin
        begin_test("read_sixteen_points");
        noise = 1;
        spread_vref_list(16, 7);
        configure(16, 7, 3, 0);
        random_channel(16, 7, 3);
        plan_rank = 1;
      end

      T_LATE: begin
        begin_test("read_late_lanes");
        spread_vref_list(20, 9);
        configure(8, 6, 3, 0);
        late_channel();
        plan_rank = RANKS - 1;
      end

      T_LATE_RANDOM: begin
        begin_test($sformatf("read_late_random_%0d", round));
        noise = 1;
        backpressure = round % 2 == 1;
        spread_vref_list(24 + round, 8);
        configure(6, 2 + round % 2, 3, 2);
        random_channel(6, nominal_point, 5);
        for (int l = 0; l < LANES; l++) if (rng.chance(20)) close_eye(l, nominal_point);
      end

      default: begin
        begin_test("write_default");
        configure(1, 0, 3, 0);
        random_channel(1, 0, 3);
        plan_write = 1;
      end
    endcase
  endfunction

  task automatic recover_reset();
    if (!reset_hit) error("reset never hit");
    reset_cycle = -1;
    idle_inputs();
    request_open = 0;
    abort_open   = 0;
    repeat (3) begin
      tick();
      if (shw.valid || evt.res_we || evt.map_we || step.busy || step.pos_ready || step.done ||
          step.fail_valid) begin
        error("engine active in reset");
      end
    end
    rst_n = 1'b1;
    quiet = 1;
    repeat (30) tick();
    quiet = 0;
    randomize_codes();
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
    if (!$value$plusargs("suite=%s", suite)) suite = "small";
    rng = new(seed);
    cycle = 0;
    passed = 0;
    failed = 0;
    request_open = 0;
    abort_open = 0;
    reset_cycle = -1;
    abort_cycle = -1;
    quiet = 0;
    for (int q = 0; q < VREF_POINTS; q++) vref_list[q] = 64;
    cfg.vref_list = '0;
    cfg.vref_count = 1;
    cfg.vref_nominal = '0;
    cfg.passes = 3;
    cfg.err_thresh = '0;
    cres.pass_err = '0;
    cres.pass_rank = '0;
    cres.dqs_valid = 1'b0;
    cres.mrr_valid = 1'b0;
    cres.idle = 1'b1;
    step.kind = STEP_READ_EYE;
    step.rank = '0;
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) tick();
    rst_n = 1'b1;
    randomize_codes();
    $display("gly_eye_tb %s: RANKS %0d GROUPS %0d GROUP_BITS %0d FINE_W %0d seed %0d", suite,
             RANKS, GROUPS, GROUP_BITS, FINE_W, seed);

    if (suite == "small") begin
      add(T_READ_RANDOM, 0);
      add(T_READ_NOISE, 0);
      add(T_UP_ONLY, 0);
      add(T_DOWN_ONLY, 0);
      add(T_SINGLE_POINT, 0);
      add(T_DEAD_RANK, 0);
      add(T_CORNER, 0);
      add(T_WRITE_RANDOM, 0);
      for (int round = 0; round < 8; round++) add(T_ABORT, round);
      add(T_ABORT_LATE, 0);
      add(T_RESET, 0);
      add(T_AFTER_RESET, 0);
      add(T_LATE, 0);
      for (int round = 0; round < 4; round++) add(T_LATE_RANDOM, round);
    end else if (suite == "wide") begin
      add(T_READ_NOISE, 0);
      add(T_CORNER, 0);
      add(T_FULL_RANGE, 0);
      add(T_WRITE_RANDOM, 0);
      for (int round = 0; round < 4; round++) add(T_ABORT, round);
      add(T_LATE, 0);
      add(T_LATE_RANDOM, 1);
    end else begin
      add(T_SIXTEEN, 0);
      add(T_LATE, 0);
      add(T_LATE_RANDOM, 0);
      add(T_WRITE_DEFAULT, 0);
      add(T_ABORT, 1);
      add(T_ABORT, 2);
    end

    foreach (plan[i]) begin
      prepare(plan[i].kind, plan[i].round);
      run_step(plan_write, plan_rank);
      if (plan[i].kind == T_RESET) recover_reset();
      if (plan[i].kind == T_ABORT && !aborted) error("abort never reached the engine");
      end_test();
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
