module tb_gly_cmd;
  import gly_pkg::*;

  parameter int RANKS = 2;
  parameter int GROUPS = 20;
  parameter int GROUP_BITS = 4;
  parameter int LEDGER_DEPTH = 32;
  parameter int SEED = 1;
  parameter int SCENARIOS = 400;

  localparam int LANES = GROUPS * GROUP_BITS;
  localparam int FINE_W = 6;
  localparam int MAX_ERRORS = 20;
  localparam int WATCHDOG = 6000;
  localparam int NOW_MOD = 1 << CLK_W;

  typedef logic [LANES-1:0][BEATS-1:0] wdata_t;

  typedef struct packed {
    cmd_type_e kind;
    logic [RANK_W-1:0] rank;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [MRA_W-1:0] mr_addr;
    logic [MRD_W-1:0] mr_data;
    wdata_t wdata;
  } port_t;

  typedef struct {
    port_t port;
    bit read;
    read_kind_e read_kind;
    pattern_e pattern;
    bit restart;
    bit pass_last;
    bit job_last;
    bit mrr_slot;
    int latency;
    int wait_own;
    int wait_before;
    bit pause_before;
    bit first;
  } expected_t;

  typedef struct {
    job_kind_e kind;
    int rank;
    int tbl_start;
    int tbl_count;
    bit restart;
    int count;
  } job_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  gly_cfg_if #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
  ) cfg ();
  gly_job_if job_seq ();
  gly_job_if job_trk ();
  gly_ldg_if ldg ();
  gly_code_if #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
  ) code ();

  logic cmd_valid;
  logic cmd_ready = 1'b0;
  cmd_type_e cmd_type;
  logic [RANK_W-1:0] cmd_rank;
  logic [BANK_W-1:0] cmd_bank;
  logic [ROW_W-1:0] cmd_row;
  logic [COL_W-1:0] cmd_col;
  logic [MRA_W-1:0] cmd_mr_addr;
  logic [MRD_W-1:0] cmd_mr_data;
  wdata_t cmd_wdata;

  gly_cmd #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W),
    .LEDGER_DEPTH(LEDGER_DEPTH)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg.unit),
    .code(code.user),
    .job_seq(job_seq.cmd),
    .job_trk(job_trk.cmd),
    .ldg(ldg.cmd),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_type(cmd_type),
    .cmd_rank(cmd_rank),
    .cmd_bank(cmd_bank),
    .cmd_row(cmd_row),
    .cmd_col(cmd_col),
    .cmd_mr_addr(cmd_mr_addr),
    .cmd_mr_data(cmd_mr_data),
    .cmd_wdata(cmd_wdata)
  );

  // no update window in this bench
  assign code.hold = 1'b0;

  // the compare unit retires the head exactly at its due clock plus the lag
  assign ldg.pop = ldg.head_valid && (ldg.now == ldg.head.due_clk + CLK_W'(RETIRE_LAG));

  // checking
  int errors = 0;
  int cycle = 0;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
      if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
    end
  endfunction

  function automatic bit is_read(cmd_type_e kind);
    return kind == CMD_RD || kind == CMD_MRR;
  endfunction

  function automatic string show(port_t p);
    return $sformatf(
      "type %0d rank %0d bank %0d row %0h col %0h mra %0h mrd %0h",
      p.kind,
      p.rank,
      p.bank,
      p.row,
      p.col,
      p.mr_addr,
      p.mr_data
    );
  endfunction

  // write data generator, one bit per UI
  function automatic logic [BEATS-1:0] prbs_burst(inout logic [14:0] state);
    logic [BEATS-1:0] bits;
    for (int b = 0; b < BEATS; b++) begin
      bits[b] = state[14];
      state   = {state[13:0], state[14] ^ state[13]};
    end
    return bits;
  endfunction

  // expected command stream
  expected_t expected[$];
  int pending_wait;
  bit pending_pause;
  bit job_first;
  int trailing_wait;

  function automatic expected_t command(cmd_type_e kind, int rank);
    expected_t c;
    c.port.kind = kind;
    c.port.rank = RANK_W'(rank);
    c.port.bank = '0;
    c.port.row = '0;
    c.port.col = '0;
    c.port.mr_addr = '0;
    c.port.mr_data = '0;
    c.port.wdata = '0;
    c.read = 1'b0;
    c.read_kind = RK_CMP;
    c.pattern = PAT_RDLFSR;
    c.restart = 1'b0;
    c.pass_last = 1'b0;
    c.job_last = 1'b0;
    c.mrr_slot = 1'b0;
    c.latency = 0;
    c.wait_own = 0;
    c.wait_before = 0;
    c.pause_before = 1'b0;
    c.first = 1'b0;
    return c;
  endfunction

  function automatic void add(expected_t c);
    c.wait_before = pending_wait;
    c.pause_before = pending_pause;
    c.first = job_first;
    expected.push_back(c);
    pending_wait = 0;
    pending_pause = 1'b0;
    job_first = 1'b0;
  endfunction

  function automatic expected_t train_act(int rank);
    expected_t c = command(CMD_ACT, rank);
    c.port.bank = cfg.train_bank;
    c.port.row  = cfg.train_row;
    return c;
  endfunction

  function automatic expected_t train_pre(int rank);
    expected_t c = command(CMD_PRE, rank);
    c.port.bank = cfg.train_bank;
    return c;
  endfunction

  function automatic expected_t pattern_read(int rank, bit mrr, int burst, read_kind_e kind,
                                             pattern_e pattern, int latency);
    expected_t c = command(mrr ? CMD_MRR : CMD_RD, rank);
    if (mrr) begin
      c.port.mr_addr = cfg.pat_mra;
    end else begin
      c.port.bank = cfg.train_bank;
      c.port.col  = COL_W'(int'(cfg.train_col) + 16 * burst);
    end
    c.read = 1'b1;
    c.read_kind = kind;
    c.pattern = pattern;
    c.latency = latency;
    return c;
  endfunction

  function automatic void expand(job_t j);
    int latency;
    int passes;
    int reads;
    bit row;
    expected_t c;

    pending_wait = 0;
    pending_pause = 1'b0;
    job_first = 1'b1;
    latency = int'(cfg.latency[j.rank]);
    passes = (cfg.passes == 0) ? 1 : int'(cfg.passes);
    reads = (cfg.n_reads == 0) ? 1 : int'(cfg.n_reads);
    row = cfg.pat_rd_cmd;

    case (j.kind)
      JOB_TABLE: begin
        for (int i = 0; i < j.tbl_count; i++) begin
          tbl_entry_t e = cfg.tbl[(j.tbl_start+i)%TBL_ENTRIES];
          if (int'(e.kind) <= int'(CMD_MRR)) begin
            c = command(e.kind, j.rank);
            c.port.bank = e.bank;
            c.port.row = e.row;
            c.port.col = e.col;
            c.port.mr_addr = e.mr_addr;
            c.port.mr_data = e.mr_data;
            c.wait_own = int'(e.wait_clks);
            // only PRE_ALL sets the all-bank bit of a PRE, whatever COL holds
            if (e.kind == CMD_PRE) begin
              c.port.col = '0;
              c.port.col[10] = e.pre_all;
              if (e.pre_all) c.port.bank = '1;
            end
            if (is_read(e.kind)) begin
              c.read = 1'b1;
              c.read_kind = (e.kind == CMD_MRR) ? RK_MRR : RK_VOTE;
              c.pattern = PAT_PRBS;
              c.mrr_slot = e.mrr_slot;
              c.latency = latency;
            end
            add(c);
          end else begin
            pending_wait += int'(e.wait_clks);
            pending_pause = 1'b1;
          end
        end
      end

      JOB_READ: begin
        for (int p = 0; p < passes; p++) begin
          if (row) add(train_act(j.rank));
          for (int i = 0; i < reads; i++) begin
            c = pattern_read(j.rank, !row, i, RK_CMP, PAT_RDLFSR, latency);
            c.restart = (p == 0 && i == 0) ? j.restart : 1'b0;
            c.pass_last = i == reads - 1;
            c.job_last = c.pass_last && p == passes - 1;
            add(c);
          end
          if (row) add(train_pre(j.rank));
        end
      end

      JOB_WRITE_READ: begin
        logic [LANES-1:0][14:0] state;
        for (int p = 0; p < passes; p++) begin
          add(train_act(j.rank));
          state = cfg.prbs_seed;
          for (int i = 0; i < reads; i++) begin
            c = command(CMD_WR, j.rank);
            c.port.bank = cfg.train_bank;
            c.port.col = COL_W'(int'(cfg.train_col) + 16 * i);
            for (int l = 0; l < LANES; l++) begin
              logic [14:0] lane_state = state[l];
              c.port.wdata[l] = prbs_burst(lane_state) ^ {BEATS{cfg.wr_invert[l]}};
              state[l] = lane_state;
            end
            add(c);
          end
          for (int i = 0; i < reads; i++) begin
            c = pattern_read(j.rank, 1'b0, i, RK_CMP, PAT_PRBS, latency);
            c.restart = i == 0;
            c.pass_last = i == reads - 1;
            c.job_last = c.pass_last && p == passes - 1;
            add(c);
          end
          add(train_pre(j.rank));
        end
      end

      JOB_LATENCY: begin
        int lo = int'(cfg.lat_lo);
        int hi = int'(cfg.lat_hi);
        int burst = 0;
        if (hi > lo + LAT_SPAN - 1) hi = lo + LAT_SPAN - 1;
        if (hi >= lo) begin
          if (row) add(train_act(j.rank));
          for (int cand = lo; cand <= hi; cand++) begin
            for (int k = 0; k < 2; k++) begin
              c = pattern_read(j.rank, !row, burst, RK_LAT, PAT_RDLFSR, cand);
              c.restart = (burst == 0) ? j.restart : 1'b0;
              c.pass_last = k == 1;
              c.job_last = cand == hi && k == 1;
              add(c);
              burst++;
            end
          end
          if (row) add(train_pre(j.rank));
        end
      end

      JOB_STROBE: begin
        for (int i = 0; i < j.count; i++) begin
          c = command(CMD_WR, j.rank);
          c.port.bank = cfg.train_bank;
          c.port.col = cfg.train_col;
          add(c);
        end
      end

      JOB_GATE, JOB_VOTE: begin
        int gate = latency - int'(cfg.gate_pre_beats) - 1;
        if (j.count > 0) begin
          if (row) add(train_act(j.rank));
          for (int i = 0; i < j.count; i++) begin
            if (j.kind == JOB_GATE) begin
              c = pattern_read(j.rank, !row, i, RK_GATE, PAT_RDLFSR, (gate < 0) ? 0 : gate);
              if (i < j.count - 1) c.wait_own = int'(cfg.gate_gap);
            end else begin
              c = pattern_read(j.rank, !row, i, RK_VOTE, PAT_RDLFSR, latency);
            end
            c.restart   = (i == 0) ? j.restart : 1'b0;
            c.pass_last = i == j.count - 1;
            c.job_last  = c.pass_last;
            add(c);
          end
          if (row) add(train_pre(j.rank));
        end
      end

      default: ;
    endcase
    trailing_wait = pending_wait;
  endfunction

  // model state
  ledger_entry_t outstanding[$];
  int last_due;
  int model_now;
  int since_reset;
  int reset_cycles;
  bit tb_busy;
  bit owner_trk;
  bit stop_mode;
  int stop_cycle;
  int progress_cycle;
  bit job_has_commands;
  bit job_ends_in_pause;
  bit held;
  port_t held_port;
  int present_cycle;
  int expect_cycle;
  string expect_after;
  int floor_base;
  int floor_wait;
  int last_accept_cycle;
  bit row_open;
  logic [RANK_W-1:0] open_rank;
  logic [BANK_W-1:0] open_bank;
  bit stuck_mode;
  int start_log[$];
  int done_count;

  // coverage
  int starts_by_kind[8];
  int accepted_total;
  int full_cycles;
  int rate_checks;
  int gap_checks;
  int prbs_bursts;
  int stops;
  int stops_completed;
  int stop_precharges;
  int stop_floor_checks;
  int stops_held_back;
  int collisions;
  int resets_in_job;
  int stuck_runs;

  function automatic void model_reset();
    if (tb_busy) resets_in_job++;
    expected.delete();
    outstanding.delete();
    last_due = -1;
    model_now = 0;
    tb_busy = 1'b0;
    stop_mode = 1'b0;
    held = 1'b0;
    expect_cycle = -1;
    floor_base = 0;
    floor_wait = 0;
    last_accept_cycle = -1;
    row_open = 1'b0;
  endfunction

  function automatic port_t sample_port();
    port_t p;
    p.kind = cmd_type;
    p.rank = cmd_rank;
    p.bank = cmd_bank;
    p.row = cmd_row;
    p.col = cmd_col;
    p.mr_addr = cmd_mr_addr;
    p.mr_data = cmd_mr_data;
    p.wdata = cmd_wdata;
    return p;
  endfunction

  function automatic void accept_command(port_t p, int count_before, bit stop_now);
    expected_t e;
    string message;
    int own_wait = 0;
    accepted_total++;
    progress_cycle = cycle;
    check(tb_busy, "command accepted with no job");

    if (stop_mode && present_cycle > stop_cycle) begin
      stop_precharges++;
      message = $sformatf("stop precharge to %0d/%0d open %0d", open_rank, open_bank, row_open);
      message = {message, ", got ", show(p)};
      check(p.kind == CMD_PRE && row_open && p.rank == open_rank && p.bank == open_bank, message);
      check(p.row == '0 && p.col == '0 && p.mr_addr == '0 && p.mr_data == '0,
            "stop precharge carries stray fields");
    end else if (expected.size() == 0) begin
      check(1'b0, $sformatf("unexpected command %s", show(p)));
    end else begin
      port_t got;
      port_t want;
      e = expected.pop_front();
      got = p;
      want = e.port;
      got.wdata = '0;
      want.wdata = '0;
      check(got == want, $sformatf("command %s, expected %s", show(p), show(e.port)));
      check(p.wdata == e.port.wdata, $sformatf("write data of %s", show(p)));
      if (p.kind == CMD_WR && e.port.wdata != '0) prbs_bursts++;
      own_wait = e.wait_own;

      if (e.read) begin
        ledger_entry_t l;
        int due = cycle * BEATS + e.latency;
        check(due / BEATS > last_due, "testbench broke the due order rule");
        last_due = due / BEATS;
        l.due_clk = CLK_W'((model_now + e.latency / BEATS) % NOW_MOD);
        l.due_beat = BEAT_W'(e.latency % BEATS);
        l.kind = e.read_kind;
        l.rank = e.port.rank;
        l.pattern = e.pattern;
        l.restart = e.restart;
        l.pass_last = e.pass_last;
        l.job_last = e.job_last;
        l.mrr_slot = e.mrr_slot;
        l.cand = LAT_W'(e.latency);
        outstanding.push_back(l);
      end

      // the next command must follow as soon as its own wait ends when nothing else holds it back
      if (!stop_now && expected.size() != 0 && expected[0].wait_before == 0 &&
          !expected[0].pause_before &&
          (!expected[0].read || count_before + int'(e.read) + 1 <= LEDGER_DEPTH)) begin
        expect_cycle = cycle + 1 + e.wait_own;
        expect_after = $sformatf("%s with wait %0d", show(p), e.wait_own);
        if (e.read_kind == RK_GATE && e.wait_own != 0) gap_checks++;
      end
    end

    if (p.kind == CMD_ACT) begin
      row_open  = 1'b1;
      open_rank = p.rank;
      open_bank = p.bank;
    end else if (p.kind == CMD_PRE && row_open && p.rank == open_rank &&
                 (p.bank == open_bank || (p.bank == '1 && p.col[10]))) begin
      row_open = 1'b0;
    end

    floor_base = cycle + 1;
    floor_wait = own_wait;
    last_accept_cycle = cycle;
  endfunction

  function automatic void finish_job(bit acc);
    bit normal = expected.size() == 0;
    // a job runs to its end once its last command is accepted, also after a
    // stop, but a stop before the take of a last WAIT leaves that WAIT out
    bit ran_to_end = normal && !(stop_mode && job_ends_in_pause);
    bit complete = owner_trk ? job_trk.complete : job_seq.complete;
    check(complete == ran_to_end, $sformatf("complete %0b at done, expected %0b", complete, ran_to_end));
    if (ran_to_end && stop_mode) stops_completed++;
    if (!normal) begin
      check(stop_mode, $sformatf("done with %0d commands left", expected.size()));
      check(!row_open, "stop ended with a row open");
    end else if (job_has_commands && !job_ends_in_pause) begin
      check(acc && last_accept_cycle == cycle,
            "done not in the acceptance clock of the last command");
    end
    check(!(cmd_valid && !cmd_ready), "done while a command is still presented");
    // a stopped job leaves its trailing WAIT entries unconsumed
    if (normal && !stop_mode) floor_wait += trailing_wait;
    expected.delete();
    tb_busy   = 1'b0;
    stop_mode = 1'b0;
    done_count++;
  endfunction

  function automatic void start_job(bit trk);
    job_t j;
    j.kind = trk ? job_trk.kind : job_seq.kind;
    j.rank = int'(trk ? job_trk.rank : job_seq.rank);
    j.tbl_start = int'(trk ? job_trk.tbl_start : job_seq.tbl_start);
    j.tbl_count = int'(trk ? job_trk.tbl_count : job_seq.tbl_count);
    j.restart = trk ? job_trk.restart : job_seq.restart;
    j.count = int'(trk ? job_trk.count : job_seq.count);
    expand(j);
    job_has_commands  = expected.size() != 0;
    job_ends_in_pause = pending_pause;
    starts_by_kind[j.kind]++;
    tb_busy = 1'b1;
    owner_trk = trk;
    progress_cycle = cycle;
    start_log.push_back(int'(trk));
  endfunction

  // cycle monitor
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (reset_cycles > 0) begin
        check(!cmd_valid, "cmd_valid in reset");
        check(!job_seq.ready && !job_trk.ready, "job ready in reset");
        check(!ldg.head_valid, "ledger entry in reset");
      end
      reset_cycles++;
      model_reset();
      since_reset = 0;
    end else begin
      bit v;
      bit acc;
      bit stop_now;
      bit read_shown;
      int count_before;
      int floor;
      bit start_seq;
      bit start_trk;
      port_t p;

      reset_cycles = 0;
      since_reset++;
      v = cmd_valid;
      acc = cmd_valid && cmd_ready;
      p = sample_port();
      stop_now = tb_busy && (stop_mode || (owner_trk ? job_trk.stop : job_seq.stop));
      count_before = outstanding.size();
      read_shown = v && is_read(p.kind);

      // timebase and ledger
      check(ldg.now == CLK_W'(model_now), $sformatf("now %0d, expected %0d", ldg.now, model_now));
      check(ldg.head_valid == (count_before != 0), "head_valid");
      if (ldg.head_valid && count_before != 0) begin
        check(ldg.head == outstanding[0], $sformatf(
              "ledger head %p, expected %p", ldg.head, outstanding[0]));
      end
      check(job_seq.ledger_empty == (count_before == 0 && !read_shown), "ledger_empty");
      check(job_trk.ledger_empty == job_seq.ledger_empty, "ledger_empty differs");
      check(count_before + int'(read_shown) <= LEDGER_DEPTH, "read presented without ledger room");
      if (count_before + int'(read_shown) == LEDGER_DEPTH) full_cycles++;
      if (ldg.pop) void'(outstanding.pop_front());

      // port rules
      if (!(v && p.kind == CMD_WR)) check(p.wdata == '0, "write data outside a WR");
      if (held) begin
        check(v, "presented command withdrawn");
        check(p == held_port, $sformatf(
              "presented command changed from %s to %s", show(held_port), show(p)));
      end
      if (v && !held) begin
        present_cycle = cycle;
        check(tb_busy, "command presented with no job");
        if (!stop_mode) begin
          floor = floor_base + floor_wait + ((expected.size() != 0) ? expected[0].wait_before : 0);
          check(cycle >= floor, $sformatf(
                "command presented at %0d before its wait ends at %0d", cycle, floor));
        end else begin
          // the precharge of a stop keeps the WAIT of the last command and follows every retire
          floor = floor_base + floor_wait;
          check(cycle >= floor, $sformatf(
                "stop precharge presented at %0d before the wait ends at %0d", cycle, floor));
          check(count_before == 0, $sformatf(
                "stop precharge presented with %0d reads outstanding", count_before));
          stop_floor_checks++;
        end
      end
      if (expect_cycle == cycle) begin
        rate_checks++;
        check(v, {"next command not presented at full rate after ", expect_after});
      end

      // job ports
      check(job_seq.busy == (tb_busy && !owner_trk), "seq busy");
      check(job_trk.busy == (tb_busy && owner_trk), "trk busy");
      if (tb_busy) begin
        check(!job_seq.ready && !job_trk.ready, "ready while busy");
      end else if (since_reset >= 2) begin
        check(job_seq.ready, "seq not ready while idle");
        check(job_trk.ready == !job_seq.valid, "trk ready ignores seq priority");
      end
      check(job_seq.accepted == (acc && !owner_trk), "seq accepted");
      check(job_trk.accepted == (acc && owner_trk), "trk accepted");
      if (acc) begin
        check(job_seq.accepted_kind == p.kind && job_trk.accepted_kind == p.kind, "accepted_kind");
      end
      if (!tb_busy) check(!job_seq.done && !job_trk.done, "done with no job");
      check(!(job_seq.complete && !job_seq.done) && !(job_trk.complete && !job_trk.done),
            "complete without done");
      if (tb_busy) check(!(owner_trk ? job_seq.done : job_trk.done), "done on the wrong port");

      // stop, seen by the block in this same clock
      if (tb_busy && !stop_mode && (owner_trk ? job_trk.stop : job_seq.stop)) begin
        stop_mode  = 1'b1;
        stop_cycle = cycle;
        stops++;
        if (row_open && (floor_base + floor_wait > cycle + 1 || count_before != 0)) stops_held_back++;
        // a stop seen while a WAIT runs keeps the next command back
        if (expect_cycle > cycle) expect_cycle = -1;
      end

      if (acc) accept_command(p, count_before, stop_now);
      if (tb_busy && (owner_trk ? job_trk.done : job_seq.done)) finish_job(acc);

      // job start
      start_seq = job_seq.valid && job_seq.ready;
      start_trk = job_trk.valid && job_trk.ready;
      begin
        check(!(start_seq && start_trk), "both jobs accepted");
        if (job_seq.valid && job_trk.valid && (start_seq || start_trk)) begin
          collisions++;
          check(start_seq, "trk job taken over a waiting seq job");
        end
        if (start_seq || start_trk) begin
          check(!tb_busy, "job accepted while busy");
          start_job(start_trk);
        end
      end

      if (tb_busy && !stuck_mode) check(cycle - progress_cycle < WATCHDOG, "job makes no progress");

      held = v && !cmd_ready;
      held_port = p;
      model_now = (model_now + 1) % NOW_MOD;
    end
  end

  // controller
  int ready_mode;
  bit ready_hold_low;
  int burst_left;
  bit burst_level;

  always @(negedge clk) begin
    if (ready_hold_low) begin
      cmd_ready = 1'b0;
    end else begin
      case (ready_mode)
        0: cmd_ready = 1'b1;
        1: cmd_ready = 1'($urandom_range(0, 1));
        2: cmd_ready = $urandom_range(0, 9) != 0;
        default: begin
          if (burst_left == 0) begin
            burst_level = !burst_level;
            burst_left  = $urandom_range(1, 20);
          end
          burst_left--;
          cmd_ready = burst_level;
        end
      endcase
    end
  end

  // configuration
  function automatic int pick_latency();
    int roll = $urandom_range(0, 99);
    if (roll < 5) return $urandom_range(0, 15);
    if (roll < 80) return $urandom_range(16, 300);
    return $urandom_range(700, 1023);
  endfunction

  function automatic void randomize_config();
    int span;
    cfg.n_reads = ($urandom_range(0, 9) == 0) ? N_W'($urandom_range(0, 63)) :
      N_W'($urandom_range(0, 10));
    cfg.passes = ($urandom_range(0, 9) == 0) ? PASS_W'($urandom_range(0, 15)) :
      PASS_W'($urandom_range(0, 4));
    cfg.pat_rd_cmd = 1'($urandom_range(0, 1));
    cfg.pat_mra = MRA_W'($urandom);
    cfg.lat_lo = LAT_W'($urandom_range(0, 1023));
    span = $urandom_range(0, 45) - 5;
    cfg.lat_hi = LAT_W'((int'(cfg.lat_lo) + span < 0) ? 0 :
                        (int'(cfg.lat_lo) + span > 1023) ? 1023 : int'(cfg.lat_lo) + span);
    cfg.train_row = ROW_W'($urandom);
    cfg.train_bank = BANK_W'($urandom);
    cfg.train_col = COL_W'($urandom);
    for (int r = 0; r < RANKS; r++) cfg.latency[r] = LAT_W'(pick_latency());
    cfg.gate_pre_beats = 4'($urandom);
    cfg.gate_gap = ($urandom_range(0, 4) == 0) ? 4'($urandom) : 4'($urandom_range(0, 2));
    for (int l = 0; l < LANES; l++) begin
      cfg.prbs_seed[l] = 15'($urandom_range(1, 32767));
      cfg.wr_invert[l] = 1'($urandom_range(0, 1));
    end
    for (int i = 0; i < TBL_ENTRIES; i++) begin
      tbl_entry_t e;
      int roll = $urandom_range(0, 99);
      e = tbl_entry_t'(63'({$urandom, $urandom}));
      if (roll < 15) e.kind = CMD_ACT;
      else if (roll < 30) e.kind = CMD_RD;
      else if (roll < 42) e.kind = CMD_WR;
      else if (roll < 57) e.kind = CMD_PRE;
      else if (roll < 67) e.kind = CMD_MRW;
      else if (roll < 82) e.kind = CMD_MRR;
      else if (roll < 95) e.kind = CMD_WAIT;
      else e.kind = cmd_type_e'(3'd6);
      roll = $urandom_range(0, 99);
      if (roll < 60) e.wait_clks = 8'd0;
      else if (roll < 95) e.wait_clks = 8'($urandom_range(1, 5));
      else e.wait_clks = 8'($urandom_range(20, 60));
      cfg.tbl[i] = e;
    end
  endfunction

  // job masters
  function automatic job_t random_job(bit compatible, int rank);
    job_t j;
    int   roll = $urandom_range(0, 99);
    if (compatible) begin
      if (roll < 30) j.kind = JOB_TABLE;
      else if (roll < 55) j.kind = JOB_READ;
      else if (roll < 75) j.kind = JOB_WRITE_READ;
      else if (roll < 88) j.kind = JOB_VOTE;
      else j.kind = JOB_STROBE;
    end else begin
      if (roll < 25) j.kind = JOB_TABLE;
      else if (roll < 45) j.kind = JOB_READ;
      else if (roll < 60) j.kind = JOB_WRITE_READ;
      else if (roll < 70) j.kind = JOB_LATENCY;
      else if (roll < 80) j.kind = JOB_STROBE;
      else if (roll < 90) j.kind = JOB_GATE;
      else j.kind = JOB_VOTE;
    end
    j.rank = (rank < 0) ? $urandom_range(0, RANKS - 1) : rank;
    j.tbl_start = $urandom_range(0, TBL_ENTRIES - 1);
    j.tbl_count = ($urandom_range(0, 19) == 0) ? $urandom_range(0, 63) : $urandom_range(0, 10);
    j.restart = 1'($urandom_range(0, 1));
    j.count = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 63) : $urandom_range(0, 12);
    return j;
  endfunction

  task automatic drive(bit trk, job_t j);
    @(negedge clk);
    if (trk) begin
      job_trk.kind = j.kind;
      job_trk.rank = RANK_W'(j.rank);
      job_trk.tbl_start = TBL_IDX_W'(j.tbl_start);
      job_trk.tbl_count = (TBL_IDX_W + 1)'(j.tbl_count);
      job_trk.restart = j.restart;
      job_trk.count = 6'(j.count);
      job_trk.valid = 1'b1;
      do @(posedge clk); while (!job_trk.ready);
      @(negedge clk);
      job_trk.valid = 1'b0;
    end else begin
      job_seq.kind = j.kind;
      job_seq.rank = RANK_W'(j.rank);
      job_seq.tbl_start = TBL_IDX_W'(j.tbl_start);
      job_seq.tbl_count = (TBL_IDX_W + 1)'(j.tbl_count);
      job_seq.restart = j.restart;
      job_seq.count = 6'(j.count);
      job_seq.valid = 1'b1;
      do @(posedge clk); while (!job_seq.ready);
      @(negedge clk);
      job_seq.valid = 1'b0;
    end
  endtask

  task automatic wait_done(int target);
    while (done_count < target) @(negedge clk);
  endtask

  task automatic wait_idle();
    int guard = 0;
    while (tb_busy || outstanding.size() != 0 || cmd_valid || job_seq.valid || job_trk.valid) begin
      @(negedge clk);
      guard++;
      if (guard > 4 * WATCHDOG) $fatal(1, "block never went idle");
    end
  endtask

  task automatic pulse_reset(int clocks);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // scenarios
  task automatic scenario_single();
    int   target = done_count + 1;
    job_t j = random_job(1'b0, -1);
    if (j.kind == JOB_GATE && $urandom_range(0, 2) == 0) begin
      cfg.latency[j.rank] = LAT_W'($urandom_range(0, 15));
    end
    drive(1'($urandom_range(0, 1)), j);
    wait_done(target);
  endtask

  task automatic scenario_collision();
    int   rank = $urandom_range(0, RANKS - 1);
    int   target = done_count + 2;
    int   first = start_log.size();
    job_t a = random_job(1'b1, rank);
    job_t b = random_job(1'b1, rank);
    fork
      drive(1'b0, a);
      drive(1'b1, b);
    join
    wait_done(target);
    check(start_log[first] == 0, "trk job started ahead of seq job");
  endtask

  task automatic scenario_chain();
    int rank = $urandom_range(0, RANKS - 1);
    int jobs = $urandom_range(2, 4);
    int target = done_count + jobs;
    bit trk = 1'($urandom_range(0, 1));
    repeat (jobs) drive(trk, random_job(1'b1, rank));
    wait_done(target);
  endtask

  task automatic scenario_overlap();
    int rank = $urandom_range(0, RANKS - 1);
    int target = done_count + 2;
    bit first_trk = 1'($urandom_range(0, 1));
    int first = start_log.size();
    drive(first_trk, random_job(1'b1, rank));
    repeat ($urandom_range(0, 20)) @(negedge clk);
    drive(!first_trk, random_job(1'b1, rank));
    wait_done(target);
    check(start_log[first] == int'(first_trk), "busy job overtaken");
  endtask

  task automatic scenario_stop();
    int   target = done_count + 1;
    bit   trk = 1'($urandom_range(0, 1));
    bit   pulse = $urandom_range(0, 3) == 0;
    bit   at_last = $urandom_range(0, 3) == 0;
    job_t j = random_job(1'b0, -1);
    if ($urandom_range(0, 1) == 1) begin
      cfg.pat_rd_cmd = 1'b1;
      j.kind = ($urandom_range(0, 1) == 1) ? JOB_WRITE_READ : JOB_READ;
    end
    drive(trk, j);
    if ($urandom_range(0, 1) == 1) begin
      int guard = 0;
      while (tb_busy && !row_open && guard < 200) begin
        @(negedge clk);
        guard++;
      end
    end
    // a stop while the last command is presented still lets the job run to its end
    if (at_last) begin
      int guard = 0;
      while (tb_busy && !(cmd_valid && expected.size() == 1) && guard < 400) begin
        @(negedge clk);
        guard++;
      end
    end else begin
      repeat ($urandom_range(0, 12)) @(negedge clk);
    end
    if (tb_busy) begin
      if (trk) job_trk.stop = 1'b1;
      else job_seq.stop = 1'b1;
    end

    // a one-clock pulse must still end the job
    if (pulse) begin
      @(negedge clk);
      job_trk.stop = 1'b0;
      job_seq.stop = 1'b0;
    end
    wait_done(target);
    @(negedge clk);
    job_trk.stop = 1'b0;
    job_seq.stop = 1'b0;
  endtask

  task automatic scenario_stuck();
    job_t j = random_job(1'b0, -1);
    int   guard = 0;
    j.kind = JOB_READ;
    ready_mode = 0;
    drive(1'b0, j);
    while (!cmd_valid && guard < 100) begin
      @(negedge clk);
      guard++;
    end
    ready_hold_low = 1'b1;
    stuck_mode = 1'b1;
    @(negedge clk);
    job_seq.stop = tb_busy;
    repeat (100) @(negedge clk);
    if (job_seq.stop) begin
      stuck_runs++;
      check(tb_busy && cmd_valid, "stopped job left an unaccepted command");
    end
    pulse_reset($urandom_range(1, 4));
    job_seq.stop = 1'b0;
    ready_hold_low = 1'b0;
    stuck_mode = 1'b0;
  endtask

  task automatic scenario_reset();
    job_t j = random_job(1'b0, -1);
    j.kind = ($urandom_range(0, 1) == 1) ? JOB_WRITE_READ : JOB_READ;
    drive(1'($urandom_range(0, 1)), j);
    repeat ($urandom_range(0, 40)) @(negedge clk);
    pulse_reset($urandom_range(1, 4));
  endtask

  task automatic scenario_flood();
    int   rank = $urandom_range(0, RANKS - 1);
    int   target = done_count + 1;
    job_t j = random_job(1'b0, rank);
    cfg.latency[rank] = LAT_W'($urandom_range(900, 1023));
    cfg.n_reads = N_W'($urandom_range(24, 40));
    cfg.passes = PASS_W'($urandom_range(2, 3));
    ready_mode = 0;
    j.kind = ($urandom_range(0, 1) == 1) ? JOB_READ : JOB_VOTE;
    j.count = 63;
    drive(1'($urandom_range(0, 1)), j);
    wait_done(target);
  endtask

  initial begin
    int roll;
    int seed = SEED;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    job_seq.valid = 1'b0;
    job_trk.valid = 1'b0;
    job_seq.stop = 1'b0;
    job_trk.stop = 1'b0;
    ready_mode = 0;
    ready_hold_low = 1'b0;
    stuck_mode = 1'b0;
    randomize_config();
    model_reset();
    resets_in_job = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int s = 0; s < SCENARIOS; s++) begin
      wait_idle();
      if ($urandom_range(0, 3) == 0) randomize_config();
      ready_mode = $urandom_range(0, 3);
      roll = $urandom_range(0, 99);
      if (roll < 35) scenario_single();
      else if (roll < 47) scenario_collision();
      else if (roll < 59) scenario_chain();
      else if (roll < 67) scenario_overlap();
      else if (roll < 82) scenario_stop();
      else if (roll < 86) scenario_stuck();
      else if (roll < 92) scenario_reset();
      else scenario_flood();
    end
    wait_idle();
    repeat (10) @(negedge clk);

    $display(
      "jobs by kind: table %0d read %0d write_read %0d latency %0d strobe %0d gate %0d vote %0d",
      starts_by_kind[JOB_TABLE], starts_by_kind[JOB_READ], starts_by_kind[JOB_WRITE_READ],
      starts_by_kind[JOB_LATENCY], starts_by_kind[JOB_STROBE], starts_by_kind[JOB_GATE],
      starts_by_kind[JOB_VOTE]);
    $display("commands %0d, full-rate checks %0d, prbs bursts %0d, ledger-full cycles %0d",
             accepted_total, rate_checks, prbs_bursts, full_cycles);
    $display("gate read gaps checked %0d", gap_checks);
    $display("stops %0d with %0d precharges, stuck %0d, collisions %0d, resets in a job %0d",
             stops, stop_precharges, stuck_runs, collisions, resets_in_job);
    $display("stopped jobs that still ran to their end %0d", stops_completed);
    $display("stops with a wait or reads ahead of the precharge %0d, precharge floors checked %0d",
             stops_held_back, stop_floor_checks);

    for (int k = 0; k <= int'(JOB_VOTE); k++) check(starts_by_kind[k] != 0, "a job kind never ran");
    check(rate_checks != 0 && prbs_bursts != 0 && full_cycles != 0, "traffic coverage missing");
    check(gap_checks != 0, "no gate read gap checked");
    check(stops_held_back != 0 && stop_floor_checks != 0, "no stop precharge held back");
    check(stop_precharges != 0 && stuck_runs != 0 && collisions != 0 && resets_in_job != 0,
          "control coverage missing");
    check(stops_completed != 0, "no stopped job ran to its end");

    if (errors == 0) $display("PASS tb_gly_cmd seed %0d cycles %0d", seed, cycle);
    else $fatal(1, "FAIL tb_gly_cmd with %0d errors", errors);
    $finish;
  end

endmodule
