  localparam int RANK_SLOTS = 1 << RANK_W;
  localparam int CODE_TOP = (1 << (COARSE_W + FINE_W)) - 1;
  localparam int READ_TOLERANCE = 2;
  localparam int WRITE_TOLERANCE = 3;
  localparam int RUN_LIMIT = 2_000_000;

  gly_ref_pkg::gly_ref_cfg ver_cfg;
  gly_ref_pkg::gly_ref_stream ver_stream;
  string ver_note;

  // monitor state
  bit ver_uniform_check = 0;
  int ver_uniform_misses = 0;
  int ver_uniform_reads = 0;
  bit ver_row_open[RANK_SLOTS];
  int ver_rank_commands[RANK_SLOTS];
  int ver_write_eye_writes = 0;
  int ver_step_ends = 0;
  int ver_vref_trace[RANK_SLOTS][$];
  longint unsigned ver_vref_cycles[RANK_SLOTS][$];
  longint unsigned ver_step_end_cycles[$];
  longint unsigned ver_busy_rise_cycle = 0;
  longint unsigned ver_last_step_end_cycle = 0;
  int ver_last_status = 0;

  // codes at program start
  int ver_start_rd[RANK_SLOTS][LANES];
  int ver_start_wr[RANK_SLOTS][LANES];
  int ver_start_vref[RANK_SLOTS][GROUPS];

  // port code readers

  function automatic int port_rd(int rank, int lane);
    return int'({rd_coarse[rank][lane], rd_fine[rank][lane]});
  endfunction

  function automatic int port_wr(int rank, int lane);
    return int'({wr_coarse[rank][lane], wr_fine[rank][lane]});
  endfunction

  function automatic int port_vref(int rank, int group);
    return int'(vref[rank][group]);
  endfunction

  function automatic void ver_snapshot_codes();
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        ver_start_rd[r][l] = port_rd(r, l);
        ver_start_wr[r][l] = port_wr(r, l);
      end
      for (int g = 0; g < GROUPS; g++) ver_start_vref[r][g] = port_vref(r, g);
    end
  endfunction

  // command monitor

  function automatic void ver_record_command();
    gly_ref_pkg::gly_ref_cmd command;
    command = new();
    command.cycle = longint'(cycle);
    command.kind = int'(cmd_type);
    command.rank = int'(cmd_rank);
    command.bank = int'(cmd_bank);
    command.row = int'(cmd_row);
    command.col = int'(cmd_col);
    command.mr_addr = int'(cmd_mr_addr);
    command.mr_data = int'(cmd_mr_data);
    command.wdata = new[LANES];
    for (int l = 0; l < LANES; l++) command.wdata[l] = cmd_wdata[l];
    command.wdata_zero = (cmd_wdata == '0);
    ver_stream.add_command(command);

    ver_rank_commands[cmd_rank]++;
    if (cmd_type == CMD_ACT) ver_row_open[cmd_rank] = 1;
    if (cmd_type == CMD_PRE) ver_row_open[cmd_rank] = 0;
    if (cmd_type == CMD_WR && dut.evt.cur_step == STEP_WRITE_EYE) ver_write_eye_writes++;

    // During a sweep at the nominal point alone every read code of the rank
    // moves together, so a read that meets unequal codes ran while part of a
    // position was still pending.
    if (ver_uniform_check && dut.evt.cur_step == STEP_READ_EYE && ver_stream.is_pattern_read(command)) begin
      ver_uniform_reads++;
      for (int l = 1; l < LANES; l++) begin
        if (port_rd(cmd_rank, l) != port_rd(cmd_rank, 0)) begin
          ver_uniform_misses++;
          if (ver_uniform_misses <= 4)
            tb_error($sformatf("pattern read with lane %0d at code %0d and lane 0 at %0d", l,
                               port_rd(cmd_rank, l), port_rd(cmd_rank, 0)));
          break;
        end
      end
    end
  endfunction

  function automatic void ver_step_ended();
    int status;
    int entry;
    int rank;
    status = int'(dut.evt.step_status);
    entry = int'(dut.evt.prog_idx);
    rank = int'(dut.evt.cur_rank);
    ver_step_ends++;
    ver_last_status = status;
    ver_last_step_end_cycle = cycle;
    ver_step_end_cycles.push_back(cycle);
    if (status == SST_OK || status == SST_ITEM_FAIL) begin
      ver_stream.check_step(ver_cfg.prog[entry].kind, rank, entry);
    end
    ver_stream.clear();

    // the latency step leaves the read codes as it found them
    if (ver_cfg.prog[entry].kind == STEP_LATENCY && status == SST_OK) begin
      for (int l = 0; l < LANES; l++) begin
        if (port_rd(rank, l) != ver_start_rd[rank][l]) begin
          tb_error($sformatf("latency step left rank %0d lane %0d at code %0d, was %0d", rank, l,
                             port_rd(rank, l), ver_start_rd[rank][l]));
          break;
        end
      end
    end
  endfunction

  task automatic ver_monitor();
    bit window_q;
    bit busy_q;
    int vref_q[RANK_SLOTS];
    window_q = 0;
    busy_q = 0;
    for (int r = 0; r < RANK_SLOTS; r++) vref_q[r] = -1;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        ver_stream.clear();
        window_q = 0;
        busy_q = 0;
        continue;
      end
      if (dut.evt.busy && !busy_q) begin
        ver_stream.clear();
        ver_busy_rise_cycle = cycle;
        ver_step_end_cycles.delete();
        for (int r = 0; r < RANKS; r++) begin
          ver_vref_trace[r].delete();
          ver_vref_cycles[r].delete();
        end
      end
      if (cmd_valid && cmd_ready) ver_record_command();
      if (phyupd_req && phyupd_ack && !window_q) ver_stream.add_window(longint'(cycle));
      if (dut.evt.step_end) ver_step_ended();
      for (int r = 0; r < RANKS; r++) begin
        if (port_vref(r, 0) != vref_q[r]) begin
          if (dut.evt.busy) begin
            ver_vref_trace[r].push_back(port_vref(r, 0));
            ver_vref_cycles[r].push_back(cycle);
          end
          vref_q[r] = port_vref(r, 0);
        end
      end
      window_q = phyupd_req && phyupd_ack;
      busy_q = dut.evt.busy;
    end
  endtask

  // configuration mirror, read back as firmware left it

  task automatic ver_load_cfg_body();
    bit [31:0] word;
    bit [31:0] words[3];
    bit [15:0] scalar[] = '{16'h0020, 16'h0024, 16'h0030, 16'h0034, 16'h0038, 16'h003C, 16'h0040,
                            16'h0060, 16'h0064, 16'h0068, 16'h006C, 16'h0084};
    foreach (scalar[i]) begin
      apb_read(scalar[i], word);
      ver_cfg.load(scalar[i], word);
    end
    for (int l = 0; l < LANES; l++) begin
      apb_read(REG_LANE_BASE + 16'(4 * l), word);
      ver_cfg.load(REG_LANE_BASE + 16'(4 * l), word);
    end
    for (int i = 0; i < gly_ref_pkg::TABLE_SIZE; i++) begin
      for (int w = 0; w < 3; w++) apb_read(REG_TABLE_BASE + 16'(16 * i + 4 * w), words[w]);
      ver_cfg.table_entries[i] = gly_ref_pkg::table_decode(words[0], words[1], words[2]);
    end
    for (int e = 0; e < gly_ref_pkg::PROG_SIZE; e++) begin
      for (int w = 0; w < 2; w++) apb_read(REG_PROG_BASE + 16'(8 * e + 4 * w), words[w]);
      ver_cfg.prog[e] = gly_ref_pkg::prog_decode(words[0], words[1]);
    end
  endtask

  // common setup

  task automatic ver_backpressure();
    ctrl.ready_pct = 70;
    ctrl.refresh_en = 1;
    ctrl.grant_delay_min = 0;
    ctrl.grant_delay_max = 64;
  endtask

  task automatic ver_setup_body(int n, int passes, bit pat_rd, int vref_nominal, int vref_count,
                                int win_len);
    fw_table_std();
    fw_lane_patterns(seed);
    fw_params(.n(n), .passes(passes), .pat_rd(pat_rd), .win_len(win_len),
              .vref_nominal(vref_nominal), .vref_count(vref_count));
    for (int r = 0; r < RANKS; r++) fw_set_latency(r, chan.latency[r]);
  endtask

  task automatic ver_run_body(bit [3:0] rank_en, output longint clocks);
    ver_load_cfg_body();
    ver_snapshot_codes();
    fw_start(rank_en);
    fw_wait_idle(RUN_LIMIT, clocks);
  endtask

  task automatic ver_expect_status(int rank, int entry, int expected, string what);
    int status;
    ver_step_status(rank, entry, status);
    if (status != expected)
      tb_error($sformatf("%s: rank %0d entry %0d status %0d, expected %0d", what, rank, entry,
                         status, expected));
  endtask

  task automatic ver_expect_irq(int bit_index, bit expected, string what);
    bit [31:0] word;
    ver_read(REG_IRQ_STATUS, word);
    if (word[bit_index] != expected)
      tb_error($sformatf("%s: IRQ_STATUS 0x%03h, bit %0d expected %0d", what, word, bit_index,
                         expected));
  endtask

  // Expected sampling centre of one lane, at the latency the block uses.
  function automatic real ver_expected(int rank, int kind, int lane, int latency_used);
    if (kind == 1) return chan.true_wr_centre(rank, lane, cycle);
    return gly_ref_pkg::aligned_centre(chan.true_rd_centre(rank, lane, cycle), chan.latency[rank],
                                       latency_used, FINE_W);
  endfunction

  // Every lane of one rank and kind against the channel. Dead lanes must be
  // failed and keep their code from the program start.
  task automatic ver_check_lanes_body(int rank, int kind, int latency_used, output int misses,
                                      output real worst);
    int left;
    int right;
    int centre;
    int status;
    int code;
    int start_code;
    real expected;
    real miss;
    int tolerance;
    string label;
    misses = 0;
    worst = 0.0;
    tolerance = (kind == 1) ? WRITE_TOLERANCE : READ_TOLERANCE;
    label = (kind == 1) ? "write" : "read";
    for (int l = 0; l < LANES; l++) begin
      fw_read_result(rank, kind, l, left, right, centre, status);
      code = (kind == 1) ? port_wr(rank, l) : port_rd(rank, l);
      start_code = (kind == 1) ? ver_start_wr[rank][l] : ver_start_rd[rank][l];
      if (chan.dead[rank][l]) begin
        if (status != gly_ref_pkg::RES_FAILED) begin
          tb_error($sformatf("%s rank %0d lane %0d: dead lane has status %0d", label, rank, l,
                             status));
          misses++;
        end
        if (code != start_code) begin
          tb_error($sformatf("%s rank %0d lane %0d: dead lane code %0d, was %0d at start", label,
                             rank, l, code, start_code));
          misses++;
        end
        continue;
      end
      expected = ver_expected(rank, kind, l, latency_used);
      miss = real'(centre) - expected;
      if (real_abs(miss) > real_abs(worst)) worst = miss;
      if (status != gly_ref_pkg::RES_CENTRED) begin
        tb_error($sformatf("%s rank %0d lane %0d: status %0d (left %0d right %0d), expected centred",
                           label, rank, l, status, left, right));
        misses++;
        continue;
      end
      if (centre != gly_ref_pkg::centre_of(left, right)) begin
        tb_error($sformatf("%s rank %0d lane %0d: centre %0d from left %0d right %0d, rule gives %0d",
                           label, rank, l, centre, left, right, gly_ref_pkg::centre_of(left, right)));
        misses++;
      end
      if (!gly_ref_pkg::near(real'(centre), expected, real'(tolerance))) begin
        tb_error($sformatf("%s rank %0d lane %0d: centre %0d (left %0d right %0d), channel %0.2f, miss %0.2f",
                           label, rank, l, centre, left, right, expected, miss));
        misses++;
      end
      if (code != centre) begin
        tb_error($sformatf("%s rank %0d lane %0d: code port %0d, result centre %0d", label, rank,
                           l, code, centre));
        misses++;
      end
    end
  endtask

  // Eye map of one rank against the Vref rule and the lane results. Returns
  // the number of groups whose Vref port differs from the prediction.
  task automatic ver_check_vref_body(int rank, output int wrong, output int groups_failed);
    bit [31:0] word;
    bit [31:0] fail_word;
    gly_ref_pkg::eye_point_t map[];
    int live;
    int narrowest;
    int chosen;
    int expected_code;
    int left;
    int right;
    int centre;
    int status;
    wrong = 0;
    groups_failed = 0;
    map = new[ver_cfg.vref_count];
    apb_read(REG_GROUP_FAIL + 16'(4 * rank), fail_word);
    for (int g = 0; g < GROUPS; g++) begin
      live = 0;
      narrowest = -1;
      for (int b = 0; b < GROUP_BITS; b++) begin
        fw_read_result(rank, 0, g * GROUP_BITS + b, left, right, centre, status);
        if (status == gly_ref_pkg::RES_FAILED) continue;
        live++;
        if (narrowest < 0 || right - left + 1 < narrowest) narrowest = right - left + 1;
      end
      for (int p = 0; p < ver_cfg.vref_count; p++) begin
        apb_read(gly_ref_pkg::eye_map_address(rank, g, p), word);
        map[p] = gly_ref_pkg::eye_point_unpack(word);
      end
      if (live == 0) begin
        groups_failed++;
        if (!fail_word[g]) tb_error($sformatf("rank %0d group %0d: no live lane, GROUP_FAIL clear",
                                              rank, g));
        if (port_vref(rank, g) != ver_start_vref[rank][g]) begin
          tb_error($sformatf("rank %0d group %0d: failed group Vref %0d, was %0d", rank, g,
                             port_vref(rank, g), ver_start_vref[rank][g]));
          wrong++;
        end
        continue;
      end
      if (fail_word[g]) tb_error($sformatf("rank %0d group %0d: GROUP_FAIL set with %0d live lanes",
                                           rank, g, live));
      for (int p = 0; p < ver_cfg.vref_count; p++) begin
        if (!map[p].valid) begin
          tb_error($sformatf("rank %0d group %0d point %0d: eye map word not valid", rank, g, p));
        end else if (map[p].live != live) begin
          tb_error($sformatf("rank %0d group %0d point %0d: eye map has %0d live lanes, results %0d",
                             rank, g, p, map[p].live, live));
        end
      end
      chosen = gly_ref_pkg::vref_choice(map, ver_cfg.vref_count, ver_cfg.vref_nominal);
      if (chosen < 0) begin
        wrong++;
        continue;
      end
      expected_code = ver_cfg.vref_list[chosen];
      if (port_vref(rank, g) != expected_code) begin
        tb_error($sformatf("rank %0d group %0d: Vref %0d, eye map picks point %0d (code %0d, width %0d)",
                           rank, g, port_vref(rank, g), chosen, expected_code, map[chosen].width));
        wrong++;
      end
      if (map[chosen].width != narrowest) begin
        tb_error($sformatf("rank %0d group %0d: eye map width %0d at the chosen point, narrowest result eye %0d",
                           rank, g, map[chosen].width, narrowest));
      end
    end
  endtask

  // Vref walk of one rank as seen at the group 0 port: nominal point, down
  // to point 0, up from the nominal point, then the chosen point.
  function automatic void ver_check_vref_walk(int rank);
    int order[$];
    int expected[$];
    gly_ref_pkg::vref_order(ver_cfg.vref_count, ver_cfg.vref_nominal, order);
    foreach (order[i]) begin
      int code;
      code = ver_cfg.vref_list[order[i]];
      if (expected.size() == 0 || expected[$] != code) expected.push_back(code);
    end
    if (ver_start_vref[rank][0] == expected[0]) void'(expected.pop_front());
    for (int i = 0; i < expected.size(); i++) begin
      if (i >= ver_vref_trace[rank].size() || ver_vref_trace[rank][i] != expected[i]) begin
        tb_error($sformatf("rank %0d: Vref walk %p, expected it to start %p", rank,
                           ver_vref_trace[rank], expected));
        return;
      end
    end
  endfunction


  // Service process. Verilator inlines a task at every call site, so every
  // harness task that talks to APB is called from this one process and the
  // tests reach it through the small wrappers below.

  typedef enum int {
    OP_READ,
    OP_WRITE,
    OP_SETUP,
    OP_WRITE_SETUP,
    OP_PROGRAM,
    OP_START,
    OP_WAIT_IDLE,
    OP_RUN,
    OP_LOAD_CFG,
    OP_APPLY,
    OP_RESULT,
    OP_STEP_STATUS,
    OP_CODE_READ,
    OP_CODE_WRITE,
    OP_TIMEOUTS,
    OP_LATENCY,
    OP_CHECK_LANES,
    OP_CHECK_VREF,
    OP_CHECK_RESTORE
  } ver_op_e;

  ver_op_e ver_op;
  bit ver_request = 0;
  int ver_arg[8];
  int ver_out[4];
  bit [31:0] ver_word;
  bit ver_err;
  longint ver_clocks;
  real ver_real;
  string ver_text;
  gly_step_list_t ver_steps;

  task automatic ver_service();
    forever begin
      wait (ver_request);
      case (ver_op)
        OP_READ: apb_access(1'b0, 16'(ver_arg[0]), '0, 4'h0, ver_word, ver_err);
        OP_WRITE: begin
          bit [31:0] unused;
          apb_access(1'b1, 16'(ver_arg[0]), ver_word, 4'(ver_arg[1]), unused, ver_err);
        end
        OP_SETUP: ver_setup_body(ver_arg[0], ver_arg[1], ver_arg[2] != 0, ver_arg[3], ver_arg[4],
                                 ver_arg[5]);
        OP_WRITE_SETUP: ver_write_setup_body();
        OP_PROGRAM: fw_program(ver_steps);
        OP_START: fw_start(4'(ver_arg[0]));
        OP_WAIT_IDLE: fw_wait_idle(ver_arg[0], ver_clocks);
        OP_RUN: ver_run_body(4'(ver_arg[0]), ver_clocks);
        OP_LOAD_CFG: ver_load_cfg_body();
        OP_APPLY: fw_apply();
        OP_RESULT: fw_read_result(ver_arg[0], ver_arg[1], ver_arg[2], ver_out[0], ver_out[1],
                                  ver_out[2], ver_out[3]);
        OP_STEP_STATUS: fw_step_status(ver_arg[0], ver_arg[1], ver_out[0]);
        OP_CODE_READ: fw_read_code(ver_arg[0], code_kind_e'(ver_arg[1]), ver_arg[2], ver_out[0]);
        OP_CODE_WRITE: fw_write_code(ver_arg[0], code_kind_e'(ver_arg[1]), ver_arg[2], ver_arg[3]);
        OP_TIMEOUTS: fw_timeouts(ver_arg[0], ver_arg[1]);
        OP_LATENCY: fw_set_latency(ver_arg[0], ver_arg[1]);
        OP_CHECK_LANES: ver_check_lanes_body(ver_arg[0], ver_arg[1], ver_arg[2], ver_out[0], ver_real);
        OP_CHECK_VREF: ver_check_vref_body(ver_arg[0], ver_out[0], ver_out[1]);
        OP_CHECK_RESTORE: ver_check_restore_body(ver_arg[0], ver_arg[1], ver_text);
        default: tb_error($sformatf("unknown service %0d", ver_op));
      endcase
      ver_request = 0;
    end
  endtask

  task automatic ver_do(ver_op_e op);
    ver_op = op;
    ver_request = 1;
    wait (!ver_request);
  endtask

  task automatic ver_read_err(bit [15:0] addr, output bit [31:0] data, output bit err);
    ver_arg[0] = int'(addr);
    ver_do(OP_READ);
    data = ver_word;
    err = ver_err;
  endtask

  task automatic ver_read(bit [15:0] addr, output bit [31:0] data);
    bit err;
    ver_read_err(addr, data, err);
    if (err) tb_error($sformatf("apb: read of 0x%04h refused", addr));
  endtask

  task automatic ver_write_strobe(bit [15:0] addr, bit [31:0] data, bit [3:0] strobe, output bit err);
    ver_arg[0] = int'(addr);
    ver_arg[1] = int'(strobe);
    ver_word = data;
    ver_do(OP_WRITE);
    err = ver_err;
  endtask

  task automatic ver_write_err(bit [15:0] addr, bit [31:0] data, output bit err);
    ver_write_strobe(addr, data, 4'hF, err);
  endtask

  task automatic ver_write(bit [15:0] addr, bit [31:0] data);
    bit err;
    ver_write_strobe(addr, data, 4'hF, err);
    if (err) tb_error($sformatf("apb: write 0x%08h to 0x%04h refused", data, addr));
  endtask

  task automatic ver_setup(int n = 4, int passes = 3, bit pat_rd = 0, int vref_nominal = 0,
                           int vref_count = 1, int win_len = 64);
    ver_arg = '{n, passes, int'(pat_rd), vref_nominal, vref_count, win_len, 0, 0};
    ver_do(OP_SETUP);
  endtask

  task automatic ver_write_setup();
    ver_do(OP_WRITE_SETUP);
  endtask

  task automatic ver_program(gly_step_list_t steps);
    ver_steps = steps;
    ver_do(OP_PROGRAM);
  endtask

  task automatic ver_start(bit [3:0] rank_en);
    ver_arg[0] = int'(rank_en);
    ver_do(OP_START);
  endtask

  task automatic ver_wait_idle(int max_clocks, output longint clocks);
    ver_arg[0] = max_clocks;
    ver_do(OP_WAIT_IDLE);
    clocks = ver_clocks;
  endtask

  task automatic ver_run(bit [3:0] rank_en, output longint clocks);
    ver_arg[0] = int'(rank_en);
    ver_do(OP_RUN);
    clocks = ver_clocks;
  endtask

  task automatic ver_load_cfg();
    ver_do(OP_LOAD_CFG);
  endtask

  task automatic ver_apply();
    ver_do(OP_APPLY);
  endtask

  task automatic ver_result(int rank, int kind, int lane, output int left, output int right,
                            output int centre, output int status);
    ver_arg[0] = rank;
    ver_arg[1] = kind;
    ver_arg[2] = lane;
    ver_do(OP_RESULT);
    left = ver_out[0];
    right = ver_out[1];
    centre = ver_out[2];
    status = ver_out[3];
  endtask

  task automatic ver_step_status(int rank, int entry, output int status);
    ver_arg[0] = rank;
    ver_arg[1] = entry;
    ver_do(OP_STEP_STATUS);
    status = ver_out[0];
  endtask

  task automatic ver_code_read(int rank, code_kind_e kind, int index, output int code);
    ver_arg[0] = rank;
    ver_arg[1] = int'(kind);
    ver_arg[2] = index;
    ver_do(OP_CODE_READ);
    code = ver_out[0];
  endtask

  task automatic ver_code_write(int rank, code_kind_e kind, int index, int code);
    ver_arg[0] = rank;
    ver_arg[1] = int'(kind);
    ver_arg[2] = index;
    ver_arg[3] = code;
    ver_do(OP_CODE_WRITE);
  endtask

  task automatic ver_timeouts(int step_clocks, int cleanup_clocks);
    ver_arg[0] = step_clocks;
    ver_arg[1] = cleanup_clocks;
    ver_do(OP_TIMEOUTS);
  endtask

  task automatic ver_set_latency(int rank, int beats);
    ver_arg[0] = rank;
    ver_arg[1] = beats;
    ver_do(OP_LATENCY);
  endtask

  task automatic ver_check_lanes(int rank, int kind, int latency_used, output int misses,
                                 output real worst);
    ver_arg[0] = rank;
    ver_arg[1] = kind;
    ver_arg[2] = latency_used;
    ver_do(OP_CHECK_LANES);
    misses = ver_out[0];
    worst = ver_real;
  endtask

  task automatic ver_check_vref(int rank, output int wrong, output int groups_failed);
    ver_arg[0] = rank;
    ver_do(OP_CHECK_VREF);
    wrong = ver_out[0];
    groups_failed = ver_out[1];
  endtask

  task automatic ver_check_restore(int rank, int kind, string what);
    ver_arg[0] = rank;
    ver_arg[1] = kind;
    ver_text = what;
    ver_do(OP_CHECK_RESTORE);
  endtask

  // checker results

  function automatic int ver_checker_failures();
    int total;
    total = dut.u_chk_window.failures + dut.u_chk_carry.failures + dut.u_chk_step.failures
        + dut.u_chk_ledger.failures + dut.u_chk_handshake.failures
        + dut.u_chk_handshake.link_failures() + dut.u_chk_progress.failures
        + dut.u_chk_order.failures;
    return total;
  endfunction

  task automatic ver_finish(string name);
    int checker_failures;
    checker_failures = ver_checker_failures();
    if (checker_failures > 0) tb_error($sformatf("%0d bound checker failures", checker_failures));
    if (ver_stream.errors > 0) tb_error($sformatf("%0d command stream errors", ver_stream.errors));
    if (dut.u_chk_handshake.stalls == 0) tb_error("no command was held by backpressure");
    $display("SUMMARY %s: %s; %0d steps checked, %0d WR data checked, %0d windows, %0d carries, %0d reads retired, ledger depth %0d, %0d checker failures, %0d errors",
             name, ver_note, ver_stream.checked_steps, ver_stream.checked_writes, ctrl.grants,
             dut.u_chk_carry.carries, dut.u_chk_ledger.retired, dut.u_chk_ledger.deepest,
             checker_failures, errors);
  endtask

  `include "t_main.svh"
  `include "t_robust.svh"
  `include "t_apb.svh"
  `include "t_vref.svh"
  `include "t_write.svh"
  `include "t_ranks.svh"
  `include "t_lvl.svh"
  `include "t_target.svh"
  `include "t_track.svh"
  `include "t_handoff.svh"
  `include "t_restart.svh"
  `include "t_restart_hold.svh"
  `include "t_stop.svh"
  `include "t_ramp.svh"
  `include "t_fixes.svh"
  `include "t_gate_probe.svh"
  `include "t_gate_burst_end.svh"
  `include "t_gate_intermittent.svh"
  `include "t_restart_probe.svh"
  `include "t_restart_ramp.svh"
  `include "t_settle_ramp.svh"
  `include "t_stop_probe.svh"
  `include "t_track_start.svh"

  // Every class of tests runs in its own process. Verilator emits each process as
  // one C++ function, and a single process holding every test made one file that
  // took most of the build.
  bit test_dispatch = 0;
  int test_classes = 0;
  int test_declined = 0;
  int test_classes_done = 0;

  function automatic void test_class_end(bit ran);
    if (!ran) test_declined++;
    test_classes_done++;
  endfunction

`ifndef GLY_TRAINING_ONLY
`ifndef GLY_RAMP_ONLY
  initial begin : main_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "read_eye": t_read_eye();
      "latency": t_latency();
      "straddle": t_straddle();
      "dead_lane": t_dead_lane();
      "write_eye": t_write_eye();
      "write_straddle": t_write_straddle();
      "abort_write": t_abort_write();
      "two_ranks": t_two_ranks();
      "rank_disabled": t_rank_disabled();
      default: ran = 0;
    endcase
    test_class_end(ran);
  end

  initial begin : robust_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "early_close": t_early_close();
      "grant_timeout": t_grant_timeout();
      "abort_pending": t_abort_pending();
      "apply_withdraw": t_apply_withdraw();
      "stuck_cleanup": t_stuck_cleanup();
      "reset_mid_sweep": t_reset_mid_sweep();
      default: ran = 0;
    endcase
    test_class_end(ran);
  end

  initial begin : apb_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "apb_regs": t_apb_regs();
      "apb_conflicts": t_apb_conflicts();
      default: ran = 0;
    endcase
    test_class_end(ran);
  end

  initial begin : vref_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "vref_2d": t_vref_2d();
      "vref_ascending": t_vref_ascending();
      "timeout_vref": t_timeout_vref();
      "vref_closed_nominal": t_vref_closed_nominal();
      default: ran = 0;
    endcase
    test_class_end(ran);
  end
`endif
`endif

`ifndef GLY_RAMP_ONLY
  initial begin : level_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "level_flyby": t_level_flyby();
      "level_no_feedback": t_level_no_feedback();
      "level_abort": t_level_abort();
      "level_reset": t_level_reset();
      "level_stable_min": t_level_stable_min();
      "gate_phase": t_gate_phase();
      "gate_glitch": t_gate_glitch();
      default: ran = 0;
    endcase
    test_class_end(ran);
  end

  initial begin : target_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "centring_0", "centring_1", "centring_2", "centring_3", "centring_4", "centring_5",
          "centring_6", "centring_7", "centring_8", "centring_9":
        t_centring(test_name.substr(9, 9).atoi());
      "budget": t_budget();
      default: begin
        if (test_name.substr(0, 6) == "corner_" && test_name != "corner_one_rank_ramp") begin
          t_train_corner();
          if (RANKS == 1) t_gate_intermittent_corner();
        end else begin
          ran = 0;
        end
      end
    endcase
    test_class_end(ran);
  end
`endif

`ifndef GLY_TRAINING_ONLY
`ifndef GLY_RAMP_ONLY
  initial begin : track_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "track_target", "track_target_integer_jitter", "track_target_low_jitter":
        t_track_target(test_name, (test_name == "track_target_low_jitter") ? 1 : 3,
                       test_name == "track_target_integer_jitter");
      "track_carry": t_track_carry();
      "track_clamp": t_track_clamp();
      "track_settle", "track_settle_write":
        t_track_settle(test_name, (test_name == "track_settle") ? TRACK_RATE : 0.0,
                       test_name == "track_settle");
      default: ran = 0;
    endcase
    test_class_end(ran);
  end

  // the tracking class is split in two because it alone was half of the build
  initial begin : track_control_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "track_stop": t_track_stop();
      "track_stop_osc": t_track_stop_osc();
      "track_reset": t_track_reset();
      "track_apb": t_track_apb();
      "track_osc_bound": t_track_osc_bound();
      "track_fair": t_track_fair();
      "track_apply_limit": t_track_apply_limit();
      default: ran = 0;
    endcase
    test_class_end(ran);
  end

  // settle, hand-off and abort
  initial begin : handoff_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "abort_after_reset": t_abort_after_reset();
      "abort_table": t_abort_step(test_name, STEP_TABLE);
      "abort_latency": t_abort_step(test_name, STEP_LATENCY);
      "abort_level": t_abort_step(test_name, STEP_WLVL);
      "abort_gate": t_abort_step(test_name, STEP_GATE);
      "abort_read_eye": t_abort_step(test_name, STEP_READ_EYE);
      "abort_write_eye": t_abort_step(test_name, STEP_WRITE_EYE);
      default: ran = 0;
    endcase
    test_class_end(ran);
  end

  // Settle and the aborts at points of every step have classes of their own,
  // because Verilator inlines every task of a class into one function and the
  // hand-off class alone made the slowest file of the build.
  initial begin : settle_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "settle_offset": t_settle(test_name, 1);
      "settle_no_drift": t_settle(test_name, 0);
      default: ran = 0;
    endcase
    test_class_end(ran);
  end

  initial begin : abort_point_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "abort_early": t_abort_points(test_name, ABORT_EARLY);
      "abort_middle": t_abort_points(test_name, ABORT_MIDDLE);
      "abort_exit": t_abort_points(test_name, ABORT_EXIT);
      default: ran = 0;
    endcase
    test_class_end(ran);
  end

  // restart, abort and meeting requests around tracking
  initial begin : restart_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "track_restart_drain": t_track_restart_drain();
      "abort_settle": t_abort_settle();
      "abort_settle_traffic": t_abort_settle_traffic();
      "abort_track": t_abort_track();
      "stop_precharge": t_stop_precharge();
      "stop_apply_withheld": t_stop_apply_withheld();
      "track_requests": t_track_requests();
      default: ran = 0;
    endcase
    test_class_end(ran);
  end

  // restart after the drift has come to rest
  initial begin : restart_hold_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "track_restart_hold": t_track_restart_hold();
      default: ran = 0;
    endcase
    test_class_end(ran);
  end

  // restarts after stops of every length, with the drift at rest or moving
  initial begin : restart_probe_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "track_restart_probe_short", "track_restart_probe_long", "track_restart_probe_reverse",
          "track_restart_probe_grid":
        t_track_restart_probe(test_name);
      default: ran = 0;
    endcase
    test_class_end(ran);
  end

  // restarts under a ramp that runs on, several channels each
  initial begin : restart_ramp_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "track_restart_ramp_grid", "track_restart_ramp_prompt", "track_restart_ramp_grid_one_step":
        t_track_restart_ramp(test_name, test_name == "track_restart_ramp_prompt",
                             (test_name == "track_restart_ramp_grid_one_step") ? 1 : 3);
      default: ran = 0;
    endcase
    test_class_end(ran);
  end

  // ramps against the grant grid, traffic gaps and late grants
  initial begin : ramp_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "track_ramp_handoff": t_ramp_handoff(test_name, 1);
      "track_ramp_handoff_mirror": t_ramp_handoff(test_name, -1);
      "track_ramp_late": t_ramp_late(test_name, 1);
      "track_ramp_late_mirror": t_ramp_late(test_name, -1);
      "track_traffic_gap": t_track_traffic_gap();
      "track_restart_slow": t_track_restart_slow();
      "track_late_grant": t_track_late_grant();
      "track_traffic_mix": t_track_traffic_mix();
      default: ran = 0;
    endcase
    test_class_end(ran);
  end

  // tracking started without settle, and rejected oscillator counts under a ramp
  initial begin : track_start_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "track_start_after_settle": t_track_start_after_settle(test_name, 1);
      "track_start_after_settle_mirror": t_track_start_after_settle(test_name, -1);
      "track_start_no_settle_votes": t_track_start_no_settle_votes(test_name);
      "track_osc_reject_ramp": t_track_osc_reject_ramp(test_name);
      default: ran = 0;
    endcase
    test_class_end(ran);
  end

  // settle of a program under a ramp that is under way
  initial begin : settle_ramp_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "settle_ramp_grid", "settle_ramp_grid_one_step":
        t_settle_ramp(test_name, (test_name == "settle_ramp_grid_one_step") ? 1 : 3);
      default: ran = 0;
    endcase
    test_class_end(ran);
  end
`else
  // The tracking corner holds this class alone, because every class that calls
  // the ramp bodies adds its own copy of them to the build.
  initial begin : ramp_corner_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "corner_one_rank_ramp": t_ramp_corner();
      default: ran = 0;
    endcase
    test_class_end(ran);
  end
`endif
`endif

`ifndef GLY_TRAINING_ONLY
`ifndef GLY_RAMP_ONLY
  // short preamble, table precharge, stops of settle and exit ranges
  initial begin : fix_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "gate_short_preamble": t_gate_short_preamble(test_name, 2);
      "gate_short_preamble_one_read": t_gate_short_preamble(test_name, 1);
      "table_precharge": t_table_precharge();
      "settle_stop_reads": t_settle_stop_reads();
      "abort_exit_range": t_abort_exit_range();
      default: ran = 0;
    endcase
    test_class_end(ran);
  end

  // table fields, stops at every clock of a step and exit ranges
  initial begin : probe_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "table_fields": t_table_fields();
      "stop_probe_table": t_stop_probe(test_name, STEP_TABLE, 0);
      "stop_probe_latency": t_stop_probe(test_name, STEP_LATENCY, 0);
      "stop_probe_level": t_stop_probe(test_name, STEP_WLVL, 0);
      "stop_probe_gate": t_stop_probe(test_name, STEP_GATE, 0);
      "stop_probe_read_eye": t_stop_probe(test_name, STEP_READ_EYE, 0);
      "stop_probe_write_eye": t_stop_probe(test_name, STEP_WRITE_EYE, 0);
      "stop_probe_settle": t_stop_probe(test_name, STEP_TABLE, 1);
      "exit_range_probe": t_exit_range_probe();
      default: ran = 0;
    endcase
    test_class_end(ran);
  end
`endif
`endif

`ifndef GLY_RAMP_ONLY
  // gate training over preambles, patterns and latencies, also in the training-only builds
  initial begin : gate_probe_tests
    bit ran;
    test_classes++;
    wait (test_dispatch);
    ran = 1;
    case (test_name)
      "gate_probe_preambles", "gate_probe_alias", "gate_probe_latency": t_gate_probe(test_name);
      "gate_probe_burst_end": t_gate_burst_end(test_name);
      "gate_glitch_intermittent": t_gate_intermittent(test_name);
      default: ran = 0;
    endcase
    test_class_end(ran);
  end
`endif

  task automatic run_test(string name);
    ver_cfg = new(RANKS, GROUPS, GROUP_BITS, FINE_W);
    ver_stream = new(ver_cfg);
    ver_stream.name = name;
    ver_note = "";
    for (int r = 0; r < RANK_SLOTS; r++) begin
      ver_row_open[r] = 0;
      ver_rank_commands[r] = 0;
    end
    fork
      ver_monitor();
      ver_service();
    join_none

    test_dispatch = 1;
    wait (test_classes_done == test_classes);
    if (test_declined == test_classes) tb_error($sformatf("unknown test %s", name));

    ver_finish(name);
  endtask
