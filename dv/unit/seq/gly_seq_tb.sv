module gly_seq_tb
  import gly_pkg::*;
#(
    parameter int RANKS = 2,
    parameter int GROUPS = 20,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 6
);

  localparam int LANES = GROUPS * GROUP_BITS;
  localparam int CODE_W = COARSE_W + FINE_W;
  localparam int CENTRE = 1 << (FINE_W + 1);
  localparam int PHASES = 8;
  localparam int READ_CLOCKS = 12;
  localparam int WINDOW_CLOCKS = 5;
  localparam int TRACK_WINDOW_PERIOD = 40;
  localparam int LATENCY_CLOCKS = 6;
  localparam int BASELINE_CLOCKS = 30;
  localparam int ROUND_CLOCKS = 40;
  localparam int STOP_CLOCKS = 25;
  localparam int RUN_LIMIT = 40000;
  localparam int STEP_LIMIT = 600;
  localparam int CLEANUP_LIMIT = 300;
  localparam int NO_GROUP = -1;

  typedef struct {
    job_kind_e kind;
    int start;
    int count;
    int rank;
    int step;
    bit exit;
  } job_t;

  typedef struct {
    int rank;
    int index;
    step_type_e kind;
    step_status_e status;
    int serial;
  } step_t;

  typedef enum {
    TRIGGER_NONE,
    TRIGGER_JOB,
    TRIGGER_POSITION,
    TRIGGER_WINDOW,
    TRIGGER_STEP_END,
    TRIGGER_BASELINE,
    TRIGGER_SHADOW,
    TRIGGER_SETTLE_ROUND,
    TRIGGER_TIMEOUT_EDGE
  } trigger_e;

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

  gly_cres_if #(
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS)
  ) cres ();

  gly_shw_if #(
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) shw ();

  gly_job_if job ();
  gly_lat_if lat ();
  gly_step_if step_eye ();
  gly_step_if step_lvl ();
  gly_win_if win ();
  gly_trk_if trk ();

  gly_seq #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .evt(evt.seq),
      .code(code.user),
      .cres(cres.user),
      .job(job.master),
      .lat(lat.seq),
      .step_eye(step_eye.seq),
      .step_lvl(step_lvl.seq),
      .win(win.master),
      .shw(shw.src),
      .trk(trk.seq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle;
  int errors;
  int run_errors;
  int passed;
  int failed;

  // models
  logic compared_any;
  logic eye_wrote;
  logic lvl_wrote;

  gly_seq_tb_engine #(
      .NAME("eye"),
      .FIRST_KIND(STEP_READ_EYE),
      .SECOND_KIND(STEP_WRITE_EYE)
  ) eye_engine (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .compared(compared_any),
      .reads_pending(issued.size() != 0),
      .step(step_eye.engine),
      .wrote(eye_wrote)
  );

  gly_seq_tb_engine #(
      .NAME("leveling"),
      .FIRST_KIND(STEP_WLVL),
      .SECOND_KIND(STEP_GATE)
  ) lvl_engine (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .compared(compared_any),
      .reads_pending(issued.size() != 0),
      .step(step_lvl.engine),
      .wrote(lvl_wrote)
  );

  // settings of a run
  int idle_lag;
  int position_reads;
  int short_windows;
  bit window_hang;
  bit shadow_stall;
  bit command_hold;
  bit latency_ok;
  int latency_arrived;
  bit latency_hang;
  int settle_rounds;
  bit settle_ok;
  bit settle_hang;
  bit expect_tracking;
  trigger_e trigger;
  job_kind_e trigger_kind;
  int trigger_count;
  int trigger_delay;
  bit abort_between;
  bit timeout_check;
  bit restore_check;
  int expect_eye_aborts;
  int expect_lvl_aborts;
  int expect_stuck;
  step_type_e abort_kind;

  // expectations
  job_t expected[$];
  step_t steps[$];
  int steps_expected;
  int steps_ended;
  int program_ends;
  int step_serial;
  int last_serial;

  // figures of one run
  int jobs_run;
  int reads_compared;
  int windows_run;
  int baselines;
  int baseline_serial;
  int settle_fails;
  logic [31:0] settle_fail_info;
  int settle_starts;
  int settle_aborts;
  int pause_clocks;
  int settle_windows;
  int shadow_writes;
  int cleanups;
  int stuck_events;
  int latency_jobs;

  // command unit model, one command per clock and done with the last one
  logic command_busy;
  int command_left;
  int command_index;
  job_kind_e command_kind;
  logic command_cut;
  bit command_exit;
  int command_step;
  logic job_held;
  job_t job_seen;
  logic stop_seen;

  // compare model, a read is compared READ_CLOCKS after its acceptance clock
  int unsigned issued[$];
  logic compare_idle;

  // update unit model, windows apply the shadow read codes
  logic [CODE_W-1:0] shadow[RANKS][LANES];
  logic [CODE_W-1:0] active[RANKS][LANES];
  logic [CODE_W-1:0] snapshot[LANES];
  logic pending;
  int window_wait;
  logic window_hold;
  logic window_done;
  logic window_seen;
  logic window_training;
  int track_wait;

  // latency model
  logic latency_done;
  int latency_wait;
  int latency_step_rank;
  logic latency_cleared;

  // tracking unit model
  int baseline_left;
  int round_left;
  int round;
  logic round_wrote;
  logic settle_active;
  logic settle_done;
  logic settle_done_q;
  int stop_left;
  logic track_q;
  logic trk_busy_q;
  logic win_busy_q;

  // step boundaries and cleanup
  int unsigned step_cycle;
  int unsigned settle_cycle;
  int unsigned abort_cycle;
  int unsigned cleanup_cycle;
  int unsigned settle_abort_cycle;
  logic settle_ended;
  logic settle_halted;
  int exit_complete_serial;
  bit rerun_due;
  int rerun_serial;
  job_t rerun_job;
  logic [RANK_W-1:0] rank_q;
  logic [PROG_IDX_W-1:0] index_q;
  step_type_e step_q;
  logic cleaning;
  logic trigger_hit;
  int trigger_seen;
  logic tracking_q;
  logic busy_q;
  logic req_q;

  function automatic void error(string message);
    errors++;
    $display("ERROR %0t cycle %0d: %s", $time, cycle, message);
  endfunction

  function automatic bit table_read(int index);
    cmd_type_e kind;
    kind = cfg.tbl[index%TBL_ENTRIES].kind;
    return (kind == CMD_RD) || (kind == CMD_MRR);
  endfunction

  function automatic int phase_code(int phase);
    return CENTRE + phase * (1 << (FINE_W - 3));
  endfunction

  function automatic bit pattern_job(job_kind_e kind);
    return (kind == JOB_READ) || (kind == JOB_LATENCY) || (kind == JOB_GATE);
  endfunction

  assign job.ready = !command_busy && !command_hold;
  assign job.busy = command_busy;
  assign job.done = command_busy && (command_left == 1);
  assign job.complete = job.done && !command_cut;
  assign job.accepted = 1'b0;
  assign job.accepted_kind = CMD_WAIT;
  assign job.ledger_empty = issued.size() == 0;

  assign cres.idle = compare_idle;
  assign cres.pass_valid = 1'b0;
  assign cres.pass_job_last = 1'b0;
  assign cres.pass_rank = '0;
  assign cres.pass_err = '0;
  assign cres.dqs_valid = 1'b0;
  assign cres.dqs_job_last = 1'b0;
  assign cres.dqs_win = '0;
  assign cres.mrr_valid = 1'b0;
  assign cres.mrr_slot = 1'b0;
  assign cres.mrr_rank = '0;
  assign cres.mrr_data = '0;

  assign win.busy = window_wait != 0;
  assign win.done = window_done;

  always_comb begin
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) code.rd[r][l] = active[r][l];
    end
  end
  assign code.wr = '0;
  assign code.re = '0;
  assign code.wdqs = '0;
  assign code.vref = '0;
  assign code.dirty_any = pending;

  assign lat.done = latency_done;
  assign lat.ok = latency_ok;
  assign lat.value = '0;
  assign lat.arrived = 8'(latency_arrived);

  assign trk.settle_done = settle_done;
  assign trk.settle_ok = settle_ok;
  assign trk.busy = (baseline_left != 0) || (round_left != 0) || (stop_left != 0);

  assign shw.ready = !shadow_stall || (cycle % 3 != 0);

  // Jobs left after a cleanup starts: the one presented, then the step's exit
  // range unless that range has run to its end by the time cleanup gets to it.
  function automatic void cleanup_jobs(bit in_step);
    job_t kept[$];
    prog_entry_t entry;
    if (job.valid && expected.size() != 0) kept.push_back(expected.pop_front());
    expected = kept;
    if (in_step && steps.size() != 0) begin
      entry = cfg.prog[steps[0].index];
      rerun_due = entry.exit_count != 0;
      rerun_serial = steps[0].serial;
      rerun_job = '{JOB_TABLE, int'(entry.exit_start), int'(entry.exit_count), steps[0].rank,
                    steps[0].serial, 1'b0};
    end
  endfunction

  // models and checks
  always @(posedge clk) begin
    int   compared;
    job_t want;
    logic step_jobs_left;

    if (!rst_n) begin
      command_busy <= 1'b0;
      command_cut <= 1'b0;
      command_left <= 0;
      issued.delete();
      compare_idle <= 1'b1;
      window_wait <= 0;
      window_hold <= 1'b0;
      window_done <= 1'b0;
      window_seen <= 1'b0;
      window_training <= 1'b0;
      track_wait <= TRACK_WINDOW_PERIOD;
      pending <= 1'b0;
      latency_done <= 1'b0;
      latency_wait <= 0;
      latency_cleared <= 1'b0;
      baseline_left <= 0;
      round_left <= 0;
      round_wrote <= 1'b0;
      settle_active <= 1'b0;
      settle_halted <= 1'b0;
      settle_done <= 1'b0;
      settle_done_q <= 1'b0;
      stop_left <= 0;
      track_q <= 1'b0;
      trk_busy_q <= 1'b0;
      win_busy_q <= 1'b0;
      job_held <= 1'b0;
      stop_seen <= 1'b0;
      rank_q <= '0;
      index_q <= '0;
      step_q <= STEP_END;
      cleaning <= 1'b0;
      tracking_q <= 1'b0;
      busy_q <= 1'b0;
      req_q <= 1'b0;
    end else begin
      cycle++;
      settle_ended = 1'b0;

      // step boundaries as the status shows them
      if (evt.cur_rank != rank_q || evt.prog_idx != index_q || evt.cur_step != step_q) begin
        step_cycle = cycle;
      end
      rank_q  <= evt.cur_rank;
      index_q <= evt.prog_idx;
      step_q  <= evt.cur_step;

      // abort and timeout
      if (cfg.abort) abort_cycle = cycle;
      if (evt.ev_aborted || evt.ev_timeout) begin
        cleanups++;
        if (cleaning) error("second cleanup");
        if (evt.ev_aborted && evt.ev_timeout) error("abort and timeout events together");
        if (evt.ev_aborted && cycle != abort_cycle + 1) begin
          error($sformatf("abort ends the step %0d clocks after the abort", cycle - abort_cycle));
        end
        if (evt.ev_timeout && timeout_check) begin
          if (settle_active && cycle != settle_cycle + cfg.step_timeout) begin
            error($sformatf(
                  "settle timed out after %0d clocks, bound %0d",
                  cycle - settle_cycle,
                  cfg.step_timeout
                  ));
          end else if (!settle_active && cycle != step_cycle + cfg.step_timeout) begin
            error($sformatf(
                  "step timed out after %0d clocks, bound %0d", cycle - step_cycle, cfg.step_timeout
                  ));
          end
        end
        cleaning <= 1'b1;
        cleanup_cycle = cycle;
        if (settle_active) begin
          // settle ends as step END and has no program entry
          if (!evt.step_end) error("settle cleanup without a step end");
          else if (evt.cur_step != STEP_END || evt.step_status != (evt.ev_aborted ? SST_ABORTED : SST_TIMEOUT))
            error($sformatf("settle ended as %s with %s", evt.cur_step.name(), evt.step_status.name()));
          settle_ended = 1'b1;
          settle_active <= 1'b0;
          steps.delete();
          cleanup_jobs(1'b0);
        end else if (abort_between) begin
          if (evt.step_end) error("step end at a cleanup outside a step");
          steps.delete();
          cleanup_jobs(1'b0);
        end else begin
          if (!evt.step_end) error("cleanup without a step end");
          if (abort_kind != STEP_END && (steps.size() == 0 || steps[0].kind != abort_kind)) begin
            error($sformatf("cleanup outside the %s step", abort_kind.name()));
          end
          if (steps.size() != 0) begin
            steps[0].status = evt.ev_aborted ? SST_ABORTED : SST_TIMEOUT;
            while (steps.size() > 1) void'(steps.pop_back());
          end
          cleanup_jobs(1'b1);
        end
      end
      if (cleaning && cycle == cleanup_cycle + 1 && win.req) error("window request not withdrawn");
      if (cleaning && cycle > cleanup_cycle + 1 && win.req && !req_q)
        error("window requested in cleanup");

      // job port, a presented job stays unchanged until accepted
      if (job_held && job.valid) begin
        if (job.kind != job_seen.kind || int'(job.rank) != job_seen.rank ||
            int'(job.tbl_start) != job_seen.start || int'(job.tbl_count) != job_seen.count) begin
          error("presented job changed before acceptance");
        end
      end
      if (job_held && !job.valid) error("presented job withdrawn");
      job_held <= job.valid && !job.ready;
      job_seen <= '{job.kind, int'(job.tbl_start), int'(job.tbl_count), int'(job.rank), 0, 1'b0};
      if (job.valid && !busy_q && !evt.busy) error("job presented while idle");

      if (job.valid && job.ready) begin
        if (cleaning && expected.size() == 0 && rerun_due) begin
          if (exit_complete_serial == rerun_serial) begin
            error("exit range sent again after it had run to its end");
          end else begin
            expected.push_back(rerun_job);
          end
          rerun_due = 1'b0;
        end
        if (issued.size() != 0) begin
          error($sformatf("job presented while %0d reads are not compared", issued.size()));
        end
        if (expected.size() == 0) begin
          error($sformatf("unexpected job of kind %s", job.kind.name()));
        end else begin
          want = expected.pop_front();
          command_exit <= want.exit;
          command_step <= want.step;
          jobs_run++;
          if (job.kind != want.kind || int'(job.rank) != want.rank) begin
            error($sformatf(
                  "job %s on rank %0d, expected %s on rank %0d",
                  job.kind.name(),
                  job.rank,
                  want.kind.name(),
                  want.rank
                  ));
          end
          if (want.kind == JOB_TABLE &&
              (int'(job.tbl_start) != want.start || int'(job.tbl_count) != want.count)) begin
            error($sformatf(
                  "table range %0d+%0d, expected %0d+%0d",
                  job.tbl_start,
                  job.tbl_count,
                  want.start,
                  want.count
                  ));
          end
          if ((want.kind == JOB_STROBE || want.kind == JOB_GATE) && int'(job.count) != want.count) begin
            error($sformatf(
                  "%s job of %0d commands, expected %0d", job.kind.name(), job.count, want.count));
          end
          if (pattern_job(want.kind) && job.restart != (want.start != 0)) begin
            error($sformatf(
                  "%s job restart %0b, expected %0b", job.kind.name(), job.restart, want.start != 0
                  ));
          end
          if (want.kind != JOB_TABLE && !window_seen) begin
            error($sformatf("%s job without a window since the position was ready", want.kind.name()
                  ));
          end
          if (want.kind != JOB_TABLE && pending) error("position traffic while codes are pending");
          if (want.kind == JOB_LATENCY) begin
            if (int'(lat.phase) != latency_jobs) begin
              error($sformatf("latency job at phase %0d, expected %0d", lat.phase, latency_jobs));
            end
            for (int l = 0; l < LANES; l++) begin
              if (int'(active[want.rank][l]) != phase_code(latency_jobs)) begin
                error($sformatf(
                      "latency phase %0d runs with lane %0d at code %0d, expected %0d",
                      latency_jobs,
                      l,
                      active[want.rank][l],
                      phase_code(
                          latency_jobs
                      )
                      ));
                break;
              end
            end
            if (!latency_cleared) error("latency job before the clear");
            latency_jobs++;
          end
        end
        command_busy  <= 1'b1;
        command_kind  <= job.kind;
        command_index <= int'(job.tbl_start);
        if (job.kind == JOB_TABLE) command_left <= int'(job.tbl_count);
        else if (job.kind == JOB_STROBE || job.kind == JOB_GATE) command_left <= int'(job.count);
        else command_left <= position_reads;
        stop_seen <= 1'b0;
        command_cut <= 1'b0;
      end else if (command_busy) begin
        if (command_kind == JOB_TABLE ? table_read(
                command_index
            ) : command_kind != JOB_STROBE) begin
          issued.push_back(cycle - 1);
        end
        command_index <= command_index + 1;
        command_left  <= command_left - 1;
        if (command_left == 1) command_busy <= 1'b0;
        // stop ends the job after the command in flight
        if (job.stop && command_left > 2) begin
          command_left <= 2;
          command_cut  <= 1'b1;
        end
        if (job.complete && command_exit) exit_complete_serial = command_step;
        if (job.stop) stop_seen <= 1'b1;
        if (cleaning && cycle == cleanup_cycle + 2 && command_left > 2 && !job.stop && !stop_seen) begin
          error("running job not stopped by the cleanup");
        end
      end
      if (job.stop && !cleaning && !evt.ev_aborted && !evt.ev_timeout) begin
        error("job stopped outside a cleanup");
      end

      // compare, the idle flag trails a new read by idle_lag clocks
      compared = 0;
      while (issued.size() != 0 && issued[0] + READ_CLOCKS <= cycle) begin
        void'(issued.pop_front());
        compared++;
        reads_compared++;
      end
      compared_any <= compared != 0;
      compare_idle <= 1'b1;
      foreach (issued[i]) begin
        if (cycle - issued[i] >= idle_lag) compare_idle <= 1'b0;
      end

      // shadow writes of the sequencer, read codes of the running rank only
      if (shw.valid && shw.ready) begin
        shadow_writes++;
        if (shw.kind != CODE_RD) error($sformatf("shadow write of %s", shw.kind.name()));
        if (int'(shw.rank) != latency_step_rank) begin
          error($sformatf(
                "shadow write to rank %0d in a step of rank %0d", shw.rank, latency_step_rank));
        end
        if (int'(shw.group) >= GROUPS) error($sformatf("shadow write to group %0d", shw.group));
        if (shw.mask != '1) error("shadow write with a partial mask");
        if (int'(shw.rank) < RANKS && int'(shw.group) < GROUPS) begin
          for (int i = 0; i < GROUP_BITS; i++) begin
            shadow[shw.rank][int'(shw.group)*GROUP_BITS+i] = CODE_W'(shw.value[i]);
          end
        end
        pending <= 1'b1;
      end
      if (eye_wrote || lvl_wrote || round_wrote) pending <= 1'b1;

      // windows, training ones on request and tracking ones on their own
      window_done <= 1'b0;
      if (window_wait != 0) begin
        window_wait <= window_wait - 1;
        if (window_wait == 1) begin
          window_done <= 1'b1;
          window_hold <= 1'b1;
          windows_run++;
          if (short_windows != 0 && window_training) begin
            short_windows--;
          end else begin
            for (int r = 0; r < RANKS; r++) active[r] = shadow[r];
            pending <= 1'b0;
            window_seen <= 1'b1;
          end
          if (window_training && settle_active) settle_windows++;
        end
      end else if (window_hold) begin
        window_hold <= 1'b0;
      end else if (win.req) begin
        if (win.tracking) error("training window requested in tracking mode");
        if (issued.size() != 0) error("window requested while reads are not compared");
        if (settle_active && trk.busy)
          error("settle window requested while the tracking unit is busy");
        if (!window_hang) window_wait <= WINDOW_CLOCKS;
        window_training <= 1'b1;
      end else if (win.tracking) begin
        if (track_wait != 0) begin
          track_wait <= track_wait - 1;
        end else begin
          track_wait <= TRACK_WINDOW_PERIOD;
          window_wait <= WINDOW_CLOCKS;
          window_training <= 1'b0;
        end
      end
      if (eye_wrote || lvl_wrote || (shw.valid && shw.ready)) window_seen <= 1'b0;
      if (evt.tracking && !cleaning && trk.track != win.tracking)
        error("window mode differs from tracking");
      // requests pause for the whole stop of tracking and only then
      if (win.pause != (evt.tracking && !trk.track))
        error("window pause differs from the stop of tracking");
      if (win.pause && (win.req || win.tracking)) error("window requested while paused");
      if (win.pause) pause_clocks++;

      // latency evaluation
      latency_done <= 1'b0;
      if (lat.clear) begin
        if (latency_cleared) error("second latency clear in a step");
        latency_cleared <= 1'b1;
        latency_jobs = 0;
        latency_step_rank = int'(evt.cur_rank);
        for (int l = 0; l < LANES; l++) snapshot[l] = active[evt.cur_rank][l];
      end
      if (lat.finish) begin
        if (latency_jobs != PHASES) error($sformatf("latency finish after %0d jobs", latency_jobs));
        if (issued.size() != 0) error("latency finish while reads are not compared");
        if (!latency_hang) latency_wait <= LATENCY_CLOCKS;
      end
      if (latency_wait != 0) begin
        latency_wait <= latency_wait - 1;
        if (latency_wait == 1) latency_done <= 1'b1;
      end

      // tracking unit, baseline measurement, settle rounds and stop
      round_wrote   <= 1'b0;
      settle_done_q <= settle_done;
      settle_done   <= 1'b0;
      if (baseline_left != 0) baseline_left <= baseline_left - 1;
      if (trk.baseline) begin
        baselines++;
        step_jobs_left = 1'b0;
        foreach (expected[i]) begin
          if (steps.size() != 0 && expected[i].step == steps[0].serial) step_jobs_left = 1'b1;
        end
        if (steps.size() != 0) baseline_serial = steps[0].serial;
        if (steps.size() == 0 || steps[0].kind != STEP_WRITE_EYE)
          error("baseline outside a write-eye step");
        else if (int'(trk.baseline_rank) != steps[0].rank) begin
          error($sformatf(
                "baseline of rank %0d in a step of rank %0d", trk.baseline_rank, steps[0].rank));
        end
        if (step_jobs_left || command_busy || issued.size() != 0)
          error("baseline before the exit range ended");
        baseline_left <= BASELINE_CLOCKS;
      end
      if (trk.settle_start) begin
        settle_starts++;
        settle_cycle = cycle;
        if (settle_active) error("settle started twice");
        if (steps.size() != 0) error("settle started before the last step ended");
        if (!evt.busy) error("settle runs while not busy");
        settle_active <= 1'b1;
        settle_halted <= 1'b0;
        round = 0;
        round_left <= ROUND_CLOCKS;
      end
      if (round_left != 0) begin
        round_left <= round_left - 1;
        if (round_left == 1) round_wrote <= 1'b1;
      end else if (settle_active && !settle_halted && !trk.settle_abort && !round_wrote && !pending &&
                   !trk.settle_start) begin
        round++;
        if (round < settle_rounds || settle_hang) begin
          round_left <= ROUND_CLOCKS;
        end else begin
          settle_done   <= 1'b1;
          settle_active <= 1'b0;
        end
      end
      if (trk.settle_abort) begin
        settle_aborts++;
        if (!settle_active) error("settle abort while no settle runs");
        settle_halted <= 1'b1;
        settle_abort_cycle = cycle;
        round_left <= 0;
      end

      // the stop reaches the tracking unit in the clock in which the sequencer
      // takes it, or one clock later for a settle started in that clock
      if (settle_ended) begin
        if (settle_abort_cycle != ((settle_cycle + 1 == cycle) ? cycle : cycle - 1)) begin
          error($sformatf(
                "settle stopped %0d clocks before its cleanup event, settle started %0d clocks before",
                int'(cycle) - int'(settle_abort_cycle),
                cycle - settle_cycle
                ));
        end
      end
      if (settle_active && !evt.busy) error("settle runs while not busy");
      if (stop_left != 0) stop_left <= stop_left - 1;
      if (track_q && !trk.track) stop_left <= STOP_CLOCKS;
      track_q <= trk.track;

      // tracking ends only when its work and its window have ended
      if (tracking_q && !evt.tracking && (trk_busy_q || win_busy_q)) begin
        error("tracking ended while its loops or a window were busy");
      end
      trk_busy_q <= trk.busy;
      win_busy_q <= win.busy;
      tracking_q <= evt.tracking;

      // step and program ends
      if (evt.step_end && !settle_ended) begin
        steps_ended++;
        if (steps.size() == 0) begin
          error($sformatf("unexpected step end %s", evt.step_status.name()));
        end else begin
          if (evt.step_status != steps[0].status || int'(evt.cur_rank) != steps[0].rank ||
              int'(evt.prog_idx) != steps[0].index || evt.cur_step != steps[0].kind) begin
            error($sformatf(
                  "step end %s of entry %0d (%s) on rank %0d, expected %s of entry %0d (%s) on rank %0d",
                  evt.step_status.name(),
                  evt.prog_idx,
                  evt.cur_step.name(),
                  evt.cur_rank,
                  steps[0].status.name(),
                  steps[0].index,
                  steps[0].kind.name(),
                  steps[0].rank
                  ));
          end
          if (steps[0].kind == STEP_WRITE_EYE &&
              (steps[0].status == SST_OK || steps[0].status == SST_ITEM_FAIL)) begin
            if (baseline_serial != steps[0].serial)
              error("write-eye step ended without its baseline");
            if (trk_busy_q) error("write-eye step ended during its baseline measurement");
          end
          if (steps[0].kind == STEP_LATENCY && steps[0].status != SST_ABORTED &&
              steps[0].status != SST_TIMEOUT) begin
            if (pending) error("latency step ended with codes pending");
            for (int l = 0; l < LANES; l++) begin
              if (active[steps[0].rank][l] != snapshot[l]) begin
                error($sformatf(
                      "latency step ended with lane %0d at %0d, %0d at its start",
                      l,
                      active[steps[0].rank][l],
                      snapshot[l]
                      ));
                break;
              end
            end
          end
          if (steps[0].kind == STEP_LATENCY) latency_cleared <= 1'b0;
          void'(steps.pop_front());
        end
        if (evt.ev_item_fail != (evt.step_status == SST_ITEM_FAIL))
          error("item-fail event mismatch");
        if (evt.ev_step_fail != (evt.step_status == SST_STEP_FAIL))
          error("step-fail event mismatch");
        if (issued.size() != 0 && evt.step_status != SST_ABORTED && evt.step_status != SST_TIMEOUT) begin
          error("step ended before its reads were compared");
        end
      end else if (evt.ev_step_fail) begin
        error("step-fail event without a step end");
      end else if (evt.ev_item_fail) begin
        settle_fails++;
        settle_fail_info = evt.fail_info;
        if (!settle_active && !settle_done_q) error("item-fail event outside a step and settle");
      end
      if (evt.ev_stuck) stuck_events++;
      if (evt.prog_end) begin
        program_ends++;
        if (issued.size() != 0) error("program ended before its reads were compared");
        if (job.valid || command_busy) error("program ended with a job running");
        if (evt.busy) error("program end while busy");
        if (rerun_due && exit_complete_serial != rerun_serial)
          error("exit range not run again after a stop part way");
        rerun_due = 1'b0;
        cleaning <= 1'b0;
      end
      if (busy_q && !evt.busy && !evt.prog_end) error("busy fell without a program end");
      busy_q <= evt.busy;
      req_q  <= win.req;

      // abort trigger
      case (trigger)
        TRIGGER_JOB: if (job.valid && job.ready && job.kind == trigger_kind) trigger_seen++;
        TRIGGER_POSITION: if (step_eye.pos_req || step_lvl.pos_req) trigger_seen++;
        TRIGGER_WINDOW: if (win.req && !req_q && !win.tracking) trigger_seen++;
        TRIGGER_STEP_END: if (evt.step_end) trigger_seen++;
        TRIGGER_BASELINE: if (trk.baseline) trigger_seen++;
        TRIGGER_SHADOW: if (shw.valid && shw.ready) trigger_seen++;
        TRIGGER_SETTLE_ROUND: if (round_wrote) trigger_seen++;
        TRIGGER_TIMEOUT_EDGE:
        if (evt.busy && cycle + 2 == step_cycle + cfg.step_timeout) trigger_seen++;
        default: ;
      endcase
      trigger_hit <= trigger != TRIGGER_NONE && trigger_seen == trigger_count;
    end
  end

  // fail reports of the step engines and of the latency step
  always @(posedge clk) begin
    int group;
    if (rst_n) begin
      if (step_eye.fail_valid || step_lvl.fail_valid) begin
        group = int'(step_eye.fail_valid ? step_eye.fail_group : step_lvl.fail_group);
        @(posedge clk);
        if (!evt.grp_fail_we || int'(evt.grp_fail_group) != group ||
            int'(evt.grp_fail_rank) != int'(evt.cur_rank)) begin
          error("group failure not reported");
        end
        if (evt.fail_info[8] != 1'b1 || int'(evt.fail_info[11:10]) != int'(evt.cur_rank) ||
            evt.fail_info[15:12] != 4'(evt.cur_step)) begin
          error($sformatf("fail information %h after a group failure", evt.fail_info));
        end
      end
    end
  end

  // program and expected jobs
  function automatic void set_table(int index, cmd_type_e kind);
    tbl_entry_t entry;
    entry = '0;
    entry.kind = kind;
    cfg.tbl[index] = entry;
  endfunction

  function automatic void add_job(job_kind_e kind, int start, int count, int rank, int step,
                                  bit exit);
    expected.push_back('{kind, start, count, rank, step, exit});
  endfunction

  function automatic void add_range(int rank, int start, int count, int step, bit exit);
    if (count != 0) add_job(JOB_TABLE, start, count, rank, step, exit);
  endfunction

  function automatic void add_step(int index, step_type_e kind, int entry_start, int entry_count,
                                   int mid_start, int mid_count, int exit_start, int exit_count);
    prog_entry_t entry;
    entry.kind = kind;
    entry.entry_start = TBL_IDX_W'(entry_start);
    entry.entry_count = (TBL_IDX_W + 1)'(entry_count);
    entry.mid_start = TBL_IDX_W'(mid_start);
    entry.mid_count = (TBL_IDX_W + 1)'(mid_count);
    entry.exit_start = TBL_IDX_W'(exit_start);
    entry.exit_count = (TBL_IDX_W + 1)'(exit_count);
    cfg.prog[index] = entry;
  endfunction

  function automatic void set_plan(step_type_e kind, job_kind_e job_kind, int positions,
                                   step_status_e status, int fail_group);
    for (int p = 0; p < positions; p++) begin
      eye_engine.plan_job[kind][p] = job_kind;
      lvl_engine.plan_job[kind][p] = job_kind;
    end
    eye_engine.plan_length[kind] = positions;
    lvl_engine.plan_length[kind] = positions;
    eye_engine.plan_status[kind] = status;
    lvl_engine.plan_status[kind] = status;
    eye_engine.plan_fail_group[kind] = fail_group;
    lvl_engine.plan_fail_group[kind] = fail_group;
  endfunction

  // leveling runs four coarse positions, the mid range and the fine positions
  function automatic void set_leveling(int fine, step_status_e status);
    set_plan(STEP_WLVL, JOB_STROBE, 4 + 1 + fine, status, 3);
    lvl_engine.plan_job[STEP_WLVL][4] = JOB_TABLE;
  endfunction

  function automatic step_status_e step_result(step_type_e kind);
    case (kind)
      STEP_TABLE: return SST_OK;
      STEP_LATENCY: return latency_ok ? SST_OK : SST_STEP_FAIL;
      STEP_WLVL, STEP_GATE: return lvl_engine.plan_status[kind];
      STEP_READ_EYE, STEP_WRITE_EYE: return eye_engine.plan_status[kind];
      default: return SST_STEP_FAIL;
    endcase
  endfunction

  // a pattern job marks the first one of its step in its start field
  function automatic void add_position(job_kind_e kind, int rank, int serial, prog_entry_t entry,
                                       ref bit first);
    case (kind)
      JOB_TABLE: add_range(rank, int'(entry.mid_start), int'(entry.mid_count), serial, 1'b0);
      JOB_STROBE: add_job(kind, 0, int'(cfg.lvl_strobes), rank, serial, 1'b0);
      JOB_GATE: add_job(kind, int'(first), int'(cfg.gate_reads), rank, serial, 1'b0);
      default: add_job(kind, pattern_job(kind) ? int'(first) : 0, 0, rank, serial, 1'b0);
    endcase
    if (pattern_job(kind)) first = 1'b0;
  endfunction

  function automatic void expect_program();
    prog_entry_t entry;
    step_status_e status;
    bit first;
    int plan_length;
    expected.delete();
    steps.delete();
    steps_expected = 0;
    step_serial = 0;
    for (int r = 0; r < RANKS; r++) begin
      if (!cfg.rank_en[r]) continue;
      for (int p = 0; p < PROG_ENTRIES; p++) begin
        entry = cfg.prog[p];
        if (entry.kind == STEP_END) break;
        status = step_result(entry.kind);
        steps_expected++;
        step_serial++;
        steps.push_back('{r, p, entry.kind, status, step_serial});
        if (entry.kind inside {STEP_TABLE, STEP_LATENCY, STEP_WLVL, STEP_GATE, STEP_READ_EYE,
                               STEP_WRITE_EYE}) begin
          first = 1'b1;
          add_range(r, int'(entry.entry_start), int'(entry.entry_count), step_serial, 1'b0);
          case (entry.kind)
            STEP_TABLE: begin
              add_range(r, int'(entry.mid_start), int'(entry.mid_count), step_serial, 1'b0);
            end
            STEP_LATENCY: begin
              for (int k = 0; k < PHASES; k++) begin
                add_position(JOB_LATENCY, r, step_serial, entry, first);
              end
            end
            STEP_WLVL, STEP_GATE: begin
              plan_length = lvl_engine.plan_length[entry.kind];
              for (int k = 0; k < plan_length; k++) begin
                add_position(lvl_engine.plan_job[entry.kind][k], r, step_serial, entry, first);
              end
            end
            default: begin
              plan_length = eye_engine.plan_length[entry.kind];
              for (int k = 0; k < plan_length; k++) begin
                add_position(eye_engine.plan_job[entry.kind][k], r, step_serial, entry, first);
              end
            end
          endcase
          add_range(r, int'(entry.exit_start), int'(entry.exit_count), step_serial, 1'b1);
        end
        if (status == SST_STEP_FAIL) break;
      end
    end
  endfunction

  function automatic void configure();
    cfg.start = 1'b0;
    cfg.abort = 1'b0;
    cfg.apply = 1'b0;
    cfg.trk_en = 1'b0;
    cfg.settle_en = 1'b0;
    cfg.rank_en = '1;
    cfg.step_timeout = 32'h000F_FFFF;
    cfg.cleanup_timeout = 16'd4096;
    cfg.win_len = 10'd8;
    cfg.lvl_strobes = 4'd4;
    cfg.gate_reads = 4'd3;
    cfg.prog = '0;
    for (int i = 0; i < TBL_ENTRIES; i++) set_table(i, CMD_MRW);
    set_table(4, CMD_MRR);
    set_table(9, CMD_RD);
    set_table(13, CMD_MRR);
    set_table(20, CMD_MRR);
    set_table(0, CMD_MRR);
    set_table(30, CMD_WAIT);
    idle_lag = 2;
    position_reads = 1;
    short_windows = 0;
    window_hang = 1'b0;
    shadow_stall = 1'b0;
    command_hold = 1'b0;
    latency_ok = 1'b1;
    latency_arrived = 0;
    latency_hang = 1'b0;
    settle_rounds = 3;
    settle_ok = 1'b1;
    settle_hang = 1'b0;
    expect_tracking = 1'b0;
    trigger = TRIGGER_NONE;
    trigger_kind = JOB_TABLE;
    trigger_count = 1;
    trigger_delay = 0;
    abort_between = 1'b0;
    timeout_check = 1'b0;
    restore_check = 1'b0;
    expect_eye_aborts = 0;
    expect_lvl_aborts = 0;
    expect_stuck = 0;
    abort_kind = STEP_END;
    eye_engine.clear_counts();
    lvl_engine.clear_counts();
    set_plan(STEP_READ_EYE, JOB_READ, 3, SST_OK, 0);
    set_plan(STEP_WRITE_EYE, JOB_WRITE_READ, 3, SST_OK, 0);
    set_plan(STEP_GATE, JOB_GATE, 4, SST_OK, 0);
    set_leveling(3, SST_OK);
  endfunction

  // every step kind in one program
  function automatic void all_kinds();
    add_step(0, STEP_TABLE, 2, 3, 8, 2, 12, 2);
    add_step(1, STEP_LATENCY, 20, 1, 0, 0, 12, 2);
    add_step(2, STEP_WLVL, 2, 1, 13, 1, 30, 2);
    add_step(3, STEP_GATE, 0, 1, 0, 0, 4, 1);
    add_step(4, STEP_READ_EYE, 20, 1, 0, 0, 12, 2);
    add_step(5, STEP_WRITE_EYE, 6, 2, 0, 0, 9, 1);
  endfunction

  task automatic reset_models();
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        active[r][l] = CODE_W'(r * 53 + l * 7 + 11);
        shadow[r][l] = active[r][l];
      end
    end
    run_errors = errors;
    steps_ended = 0;
    program_ends = 0;
    jobs_run = 0;
    reads_compared = 0;
    windows_run = 0;
    baselines = 0;
    baseline_serial = 0;
    settle_fails = 0;
    settle_fail_info = '0;
    settle_starts = 0;
    settle_aborts = 0;
    pause_clocks = 0;
    settle_windows = 0;
    shadow_writes = 0;
    cleanups = 0;
    stuck_events = 0;
    latency_jobs = 0;
    trigger_seen = 0;
    trigger_hit = 1'b0;
    step_cycle = 0;
    settle_cycle = 0;
    settle_abort_cycle = 0;
    abort_cycle = 0;
    exit_complete_serial = -1;
    rerun_due = 1'b0;
  endtask

  task automatic start_program();
    expect_program();
    reset_models();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    cfg.start = 1'b1;
    @(negedge clk);
    cfg.start = 1'b0;
  endtask

  task automatic pulse_abort();
    cfg.abort = 1'b1;
    @(negedge clk);
    cfg.abort = 1'b0;
  endtask

  task automatic wait_program_end(int ends);
    for (int i = 0; i < RUN_LIMIT && program_ends < ends; i++) begin
      @(negedge clk);
      if (trigger_hit) begin
        trigger = TRIGGER_NONE;
        trigger_hit = 1'b0;
        repeat (trigger_delay) @(negedge clk);
        pulse_abort();
      end
    end
    repeat (READ_CLOCKS + 4) @(negedge clk);
  endtask

  task automatic wait_trigger();
    for (int i = 0; i < RUN_LIMIT && !trigger_hit; i++) @(negedge clk);
    if (!trigger_hit) error("abort trigger not reached");
    trigger = TRIGGER_NONE;
    trigger_hit = 1'b0;
  endtask

  task automatic finish_run(string name, int ends);
    if (program_ends != ends)
      error($sformatf("%0d program ends, expected %0d", program_ends, ends));
    if (evt.busy) error("still busy after the program end");
    if (evt.tracking != expect_tracking) error($sformatf("tracking %0b at the end", evt.tracking));
    if (steps.size() != 0) error($sformatf("%0d steps did not end", steps.size()));
    if (expected.size() != 0) error($sformatf("%0d jobs not run", expected.size()));
    if (eye_engine.aborts != expect_eye_aborts) begin
      error($sformatf(
            "eye engine aborted %0d times, expected %0d", eye_engine.aborts, expect_eye_aborts));
    end
    if (lvl_engine.aborts != expect_lvl_aborts) begin
      error($sformatf(
            "leveling engine aborted %0d times, expected %0d", lvl_engine.aborts, expect_lvl_aborts
            ));
    end
    if (stuck_events != expect_stuck) error($sformatf("%0d stuck events", stuck_events));
    if (restore_check) begin
      for (int l = 0; l < LANES; l++) begin
        if (shadow[latency_step_rank][l] != snapshot[l]) begin
          error($sformatf(
                "lane %0d left at shadow code %0d, %0d at the step's start",
                l,
                shadow[latency_step_rank][l],
                snapshot[l]
                ));
          break;
        end
      end
    end
    errors += eye_engine.errors + lvl_engine.errors;
    eye_engine.errors = 0;
    lvl_engine.errors = 0;
    if (errors == run_errors) begin
      passed++;
      $display("PASS %s (%0d jobs, %0d reads compared, %0d windows, %0d steps, %0d shadow writes)",
               name, jobs_run, reads_compared, windows_run, steps_ended, shadow_writes);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  task automatic run_program(string name);
    start_program();
    wait_program_end(1);
    finish_run(name, 1);
  endtask

  // stuck cleanup: the controller takes no command while the abort is cleaned up
  task automatic run_stuck(string name);
    int unsigned stuck_cycle;
    configure();
    cfg.cleanup_timeout = 16'd200;
    expect_stuck = 1;
    all_kinds();
    trigger = TRIGGER_JOB;
    trigger_kind = JOB_TABLE;
    trigger_count = 1;
    start_program();
    wait_trigger();
    command_hold = 1'b1;
    repeat (4) @(negedge clk);
    pulse_abort();
    stuck_cycle = 0;
    for (int i = 0; i < 2 * CLEANUP_LIMIT && stuck_cycle == 0; i++) begin
      @(negedge clk);
      if (evt.stuck) stuck_cycle = cycle;
    end
    if (stuck_cycle < abort_cycle + cfg.cleanup_timeout ||
        stuck_cycle > abort_cycle + cfg.cleanup_timeout + 2) begin
      error($sformatf(
            "stuck after %0d clocks of cleanup, bound %0d",
            stuck_cycle - abort_cycle,
            cfg.cleanup_timeout
            ));
    end
    if (!job.valid) error("stalled job withdrawn");
    if (!evt.busy) error("cleanup ended while a job is presented");
    repeat (20) @(negedge clk);
    command_hold = 1'b0;
    wait_program_end(1);
    if (evt.stuck) error("stuck after the cleanup ended");
    finish_run(name, 1);
  endtask

  // settle, hand-off, stop and restart of tracking
  task automatic run_tracking(string name, bit settle, bit restart);
    configure();
    cfg.settle_en = settle;
    cfg.trk_en = 1'b1;
    add_step(0, STEP_TABLE, 2, 3, 8, 2, 12, 2);
    add_step(1, STEP_WRITE_EYE, 6, 2, 0, 0, 9, 1);
    expect_tracking = 1'b1;
    start_program();
    wait_program_end(1);
    if (settle_starts != int'(settle)) error($sformatf("%0d settle starts", settle_starts));
    if (!evt.tracking) error("not tracking after the hand-off");

    // abort is ignored while tracking
    pulse_abort();
    repeat (20) @(negedge clk);
    if (cleanups != 0 || !evt.tracking || evt.busy) error("abort taken while tracking");

    // stop at a safe point
    repeat (30) @(negedge clk);
    cfg.trk_en = 1'b0;
    for (int i = 0; i < 200 && evt.tracking; i++) @(negedge clk);
    if (evt.tracking) error("tracking did not stop");
    expect_tracking = 1'b0;
    if (restart) begin
      repeat (10) @(negedge clk);
      cfg.trk_en = 1'b1;
      expect_tracking = 1'b1;
      wait_program_end(2);
      if (settle_starts != int'(settle) + 1) error("restart without settle");
      cfg.trk_en = 1'b0;
      for (int i = 0; i < 200 && evt.tracking; i++) @(negedge clk);
      expect_tracking = 1'b0;
      finish_run(name, 2);
    end else begin
      finish_run(name, 1);
    end
  endtask

  // abort in the full program at the given count of one kind of event, between steps for no kind
  task automatic run_abort(string name, step_type_e kind, trigger_e on, job_kind_e job_kind,
                           int count, int eye_aborts, int lvl_aborts);
    configure();
    all_kinds();
    abort_between = kind == STEP_END;
    trigger = on;
    trigger_kind = job_kind;
    trigger_count = count;
    expect_eye_aborts = eye_aborts;
    expect_lvl_aborts = lvl_aborts;
    abort_kind = kind;
    run_program(name);
  endtask

  // read-eye step that times out with the engine or the update unit not answering
  task automatic run_eye_timeout(string name, bit engine_silent, bit window_silent);
    configure();
    cfg.step_timeout = 32'(STEP_LIMIT);
    eye_engine.hang = engine_silent;
    window_hang = window_silent;
    add_step(0, STEP_TABLE, 2, 3, 0, 0, 0, 0);
    add_step(1, STEP_READ_EYE, 20, 1, 0, 0, 12, 2);
    timeout_check = 1'b1;
    expect_eye_aborts = 1;
    abort_kind = STEP_READ_EYE;
    run_program(name);
  endtask

  // tracking enabled again before its stop has completed
  task automatic run_restart_stopping(string name);
    configure();
    cfg.trk_en = 1'b1;
    add_step(0, STEP_TABLE, 2, 3, 8, 2, 12, 2);
    expect_tracking = 1'b1;
    start_program();
    wait_program_end(1);
    cfg.trk_en = 1'b0;
    repeat (3) @(negedge clk);
    if (!evt.tracking || !trk.busy) error("stop completed before tracking was enabled again");
    if (pause_clocks == 0) error("no window pause in the stop");
    cfg.trk_en = 1'b1;
    wait_program_end(2);
    if (settle_starts != 1) error($sformatf("%0d settle starts after the restart", settle_starts));
    cfg.trk_en = 1'b0;
    for (int i = 0; i < 200 && evt.tracking; i++) @(negedge clk);
    expect_tracking = 1'b0;
    finish_run(name, 2);
  endtask

  initial begin
    rst_n  = 1'b0;
    errors = 0;
    cycle  = 0;
    configure();

    // table steps end with a read in every range, one of them wraps
    for (int lag = 1; lag <= 2; lag++) begin
      configure();
      idle_lag = lag;
      add_step(0, STEP_TABLE, 2, 3, 8, 2, 12, 2);
      add_step(1, STEP_TABLE, 20, 1, 0, 0, 30, 3);
      run_program($sformatf("table_ranges_lag%0d", lag));
    end

    // eye step with one and with three reads per position
    for (int lag = 1; lag <= 2; lag++) begin
      for (int reads = 1; reads <= 3; reads += 2) begin
        configure();
        idle_lag = lag;
        position_reads = reads;
        add_step(0, STEP_TABLE, 2, 3, 0, 0, 0, 0);
        add_step(1, STEP_READ_EYE, 20, 1, 0, 0, 12, 2);
        run_program($sformatf("eye_positions_lag%0d_reads%0d", lag, reads));
      end
    end

    // every step kind, with windows cut short and a stalling shadow port
    for (int lag = 1; lag <= 2; lag++) begin
      configure();
      idle_lag = lag;
      position_reads = 2;
      short_windows = 6;
      shadow_stall = 1'b1;
      all_kinds();
      run_program($sformatf("all_kinds_lag%0d", lag));
    end

    // failed items go on, a failed step skips the rest of its rank
    configure();
    set_plan(STEP_READ_EYE, JOB_READ, 2, SST_ITEM_FAIL, 5);
    set_plan(STEP_WRITE_EYE, JOB_WRITE_READ, 2, SST_ITEM_FAIL, 1);
    set_plan(STEP_GATE, JOB_GATE, 3, SST_ITEM_FAIL, GROUPS - 1);
    add_step(0, STEP_READ_EYE, 20, 1, 0, 0, 12, 2);
    add_step(1, STEP_WRITE_EYE, 6, 2, 0, 0, 9, 1);
    add_step(2, STEP_GATE, 0, 1, 0, 0, 4, 1);
    add_step(3, STEP_TABLE, 2, 1, 0, 0, 0, 0);
    run_program("item_fail");

    configure();
    set_leveling(2, SST_STEP_FAIL);
    add_step(0, STEP_TABLE, 2, 3, 0, 0, 0, 0);
    add_step(1, STEP_WLVL, 2, 1, 13, 1, 30, 2);
    add_step(2, STEP_TABLE, 20, 1, 0, 0, 0, 0);
    run_program("leveling_step_fail");

    configure();
    add_step(0, STEP_WLVL, 2, 1, 13, 0, 30, 2);
    run_program("leveling_empty_mid");

    configure();
    set_plan(STEP_WRITE_EYE, JOB_WRITE_READ, 2, SST_STEP_FAIL, 0);
    add_step(0, STEP_WRITE_EYE, 6, 2, 0, 0, 9, 1);
    add_step(1, STEP_TABLE, 20, 1, 0, 0, 0, 0);
    run_program("write_eye_step_fail");

    configure();
    latency_ok = 1'b0;
    latency_arrived = 7;
    add_step(0, STEP_LATENCY, 20, 1, 0, 0, 12, 2);
    add_step(1, STEP_READ_EYE, 20, 1, 0, 0, 12, 2);
    start_program();
    wait_program_end(1);
    if (evt.fail_info != {16'd0, 4'(STEP_LATENCY), 2'(RANKS - 1), 1'b0, 1'b0, 8'd7}) begin
      error($sformatf("fail information %h after a failed latency step", evt.fail_info));
    end
    finish_run("latency_step_fail", 1);

    configure();
    add_step(0, STEP_TABLE, 2, 1, 0, 0, 0, 0);
    add_step(1, step_type_e'(4'd7), 20, 1, 0, 0, 12, 2);
    add_step(2, STEP_TABLE, 4, 1, 0, 0, 0, 0);
    run_program("unknown_step");

    // eight entries and no end, and a rank left out
    configure();
    for (int p = 0; p < PROG_ENTRIES; p++) add_step(p, STEP_TABLE, p, 1, 0, 0, 0, 0);
    if (RANKS > 1) cfg.rank_en = (RANKS)'(2);
    run_program("full_program");

    // settle and tracking
    configure();
    cfg.settle_en = 1'b1;
    add_step(0, STEP_TABLE, 2, 3, 8, 2, 12, 2);
    run_program("settle_only");

    configure();
    cfg.settle_en = 1'b1;
    settle_ok = 1'b0;
    add_step(0, STEP_TABLE, 2, 3, 8, 2, 12, 2);
    start_program();
    wait_program_end(1);
    if (settle_fails != 1) error($sformatf("%0d item-fail events of settle", settle_fails));
    if (settle_fail_info != {16'd0, 4'(STEP_END), 2'(RANKS - 1), 1'b0, 1'b0, 8'd0}) begin
      error($sformatf("fail information %h after an unsettled settle", settle_fail_info));
    end
    if (settle_windows < settle_rounds) error($sformatf("%0d settle windows", settle_windows));
    finish_run("settle_not_settled", 1);

    run_tracking("tracking_without_settle", 1'b0, 1'b0);
    run_tracking("settle_tracking_restart", 1'b1, 1'b1);
    run_restart_stopping("restart_while_stopping");

    // abort in each step kind
    run_abort("abort_table", STEP_TABLE, TRIGGER_JOB, JOB_TABLE, 2, 0, 0);

    configure();
    add_step(0, STEP_TABLE, 2, 1, 0, 0, 0, 0);
    add_step(1, STEP_LATENCY, 20, 1, 0, 0, 12, 2);
    trigger = TRIGGER_JOB;
    trigger_kind = JOB_LATENCY;
    trigger_count = 3;
    restore_check = 1'b1;
    abort_kind = STEP_LATENCY;
    run_program("abort_latency_job");

    configure();
    shadow_stall = 1'b1;
    add_step(0, STEP_LATENCY, 20, 1, 0, 0, 12, 2);
    trigger = TRIGGER_SHADOW;
    trigger_count = GROUPS + 2;
    restore_check = 1'b1;
    abort_kind = STEP_LATENCY;
    run_program("abort_latency_fill");

    run_abort("abort_leveling", STEP_WLVL, TRIGGER_JOB, JOB_STROBE, 5, 0, 1);
    run_abort("abort_gate", STEP_GATE, TRIGGER_POSITION, JOB_TABLE, 8 + 2, 0, 1);
    run_abort("abort_read_eye", STEP_READ_EYE, TRIGGER_JOB, JOB_READ, 2, 1, 0);
    run_abort("abort_write_eye_window", STEP_WRITE_EYE, TRIGGER_WINDOW, JOB_TABLE,
              9 + 9 + 5 + 4 + 2, 1, 0);
    run_abort("abort_write_eye_baseline", STEP_WRITE_EYE, TRIGGER_BASELINE, JOB_TABLE, 1, 0, 0);
    run_abort("abort_between_steps", STEP_END, TRIGGER_STEP_END, JOB_TABLE, 2, 0, 0);

    configure();
    cfg.settle_en = 1'b1;
    cfg.trk_en = 1'b1;
    add_step(0, STEP_TABLE, 2, 3, 8, 2, 12, 2);
    trigger = TRIGGER_SETTLE_ROUND;
    trigger_count = 2;
    start_program();
    wait_program_end(1);
    if (settle_aborts != 1) error($sformatf("%0d settle aborts", settle_aborts));
    finish_run("abort_settle", 1);

    // abort at each clock from the start of a five-entry exit range to well
    // after its end, which is sent again only when it was stopped part way
    for (int delay = 0; delay <= 10; delay++) begin
      configure();
      add_step(0, STEP_TABLE, 2, 1, 0, 0, 12, 5);
      trigger = TRIGGER_JOB;
      trigger_kind = JOB_TABLE;
      trigger_count = 2;
      trigger_delay = delay;
      abort_kind = STEP_TABLE;
      run_program($sformatf("abort_exit_delay%0d", delay));
    end

    // abort while idle and during cleanup is ignored
    configure();
    add_step(0, STEP_TABLE, 2, 3, 8, 2, 12, 2);
    reset_models();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    expected.delete();
    steps.delete();
    pulse_abort();
    repeat (10) @(negedge clk);
    if (evt.busy || cleanups != 0 || steps_ended != 0) error("abort taken while idle");
    finish_run("abort_idle", 0);

    configure();
    all_kinds();
    trigger = TRIGGER_POSITION;
    trigger_count = 3;
    expect_lvl_aborts = 1;
    abort_kind = STEP_WLVL;
    start_program();
    wait_trigger();
    pulse_abort();
    @(negedge clk);
    pulse_abort();
    wait_program_end(1);
    finish_run("abort_in_cleanup", 1);

    // step timeouts, the timeout in the cycle of an abort loses
    run_eye_timeout("timeout_read_eye", 1'b1, 1'b0);

    configure();
    cfg.step_timeout = 32'(STEP_LIMIT);
    latency_hang = 1'b1;
    add_step(0, STEP_TABLE, 2, 3, 0, 0, 0, 0);
    add_step(1, STEP_LATENCY, 20, 1, 0, 0, 12, 2);
    timeout_check = 1'b1;
    restore_check = 1'b1;
    abort_kind = STEP_LATENCY;
    run_program("timeout_latency");

    run_eye_timeout("timeout_window", 1'b0, 1'b1);

    configure();
    cfg.step_timeout = 32'(STEP_LIMIT);
    lvl_engine.hang  = 1'b1;
    add_step(0, STEP_GATE, 0, 1, 0, 0, 4, 1);
    timeout_check = 1'b1;
    trigger = TRIGGER_TIMEOUT_EDGE;
    expect_lvl_aborts = 1;
    abort_kind = STEP_GATE;
    run_program("timeout_with_abort");

    configure();
    cfg.step_timeout = 32'(STEP_LIMIT * 2);
    cfg.settle_en = 1'b1;
    cfg.trk_en = 1'b1;
    settle_hang = 1'b1;
    add_step(0, STEP_TABLE, 2, 1, 0, 0, 0, 0);
    timeout_check = 1'b1;
    start_program();
    wait_program_end(1);
    if (settle_aborts != 1) error($sformatf("%0d settle aborts", settle_aborts));
    finish_run("timeout_settle", 1);

    // a bound of one clock stops settle in the clock in which the tracking unit starts it
    configure();
    cfg.step_timeout = 32'd1;
    cfg.settle_en = 1'b1;
    cfg.trk_en = 1'b1;
    timeout_check = 1'b1;
    start_program();
    wait_program_end(1);
    if (settle_aborts != 1) error($sformatf("%0d settle aborts", settle_aborts));
    finish_run("timeout_settle_start", 1);

    run_stuck("stuck_cleanup");

    $display("seq: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
