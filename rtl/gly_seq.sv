module gly_seq
  import gly_pkg::*;
#(
    parameter int RANKS = 2,
    parameter int GROUPS = 20,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 6
) (
    input logic             clk,
    input logic             rst_n,
          gly_cfg_if.unit   cfg,
          gly_evt_if.seq    evt,
          gly_code_if.user  code,
          gly_cres_if.user  cres,
          gly_job_if.master job,
          gly_lat_if.seq    lat,
          gly_step_if.seq   step_eye,
          gly_step_if.seq   step_lvl,
          gly_win_if.master win,
          gly_shw_if.src    shw,
          gly_trk_if.seq    trk
);

  localparam int CURSOR_W = RANK_W + 1;
  // busy and idle answers of the other units lag the pulse that causes them by up to two cycles,
  // so they are sampled only once the gap counter has run out
  localparam logic [1:0] LAG = 2'd2;
  localparam logic [PROG_IDX_W-1:0] LAST_ENTRY = PROG_IDX_W'(PROG_ENTRIES - 1);
  localparam logic [2:0] LAST_PHASE = 3'd7;

  // settle and tracking run in the hand-off controller while the sequencer waits in ST_SETTLE
  typedef enum logic [4:0] {
    ST_IDLE = 5'd0,
    ST_RANK = 5'd1,
    ST_DISPATCH = 5'd2,
    ST_STEP = 5'd3,
    ST_MID = 5'd4,
    ST_EXIT = 5'd5,
    ST_POST = 5'd6,
    ST_BASELINE = 5'd7,
    ST_DONE = 5'd8,
    ST_JOB = 5'd9,
    ST_WINDOW = 5'd10,
    ST_FILL = 5'd11,
    ST_ENGINE = 5'd12,
    ST_POSITION = 5'd13,
    ST_LAT_PHASE = 5'd14,
    ST_LAT_NEXT = 5'd15,
    ST_LAT_EVAL = 5'd16,
    ST_SETTLE = 5'd18,
    ST_CLEAN_STOP = 5'd21,
    ST_CLEAN_DRAIN = 5'd22
  } state_e;

  state_e state;
  state_e next_state;

  // program position
  logic [CURSOR_W-1:0] rank_cursor;
  logic [RANK_W-1:0] cur_rank;
  logic [PROG_IDX_W-1:0] prog_idx;
  prog_entry_t entry;
  prog_entry_t next_entry;
  step_type_e cur_step;
  step_status_e status;
  step_status_e next_status;
  logic rank_found;
  logic [RANK_W-1:0] rank_pick;

  // step flags
  logic in_step;
  logic cleaning;
  logic clean_exit;
  logic exit_done;
  logic first_traffic;
  logic use_eye;
  logic engine_started;
  logic engine_live;
  logic restore_pending;
  logic restore_fill;
  logic [1:0] gap;
  logic gap_load;
  logic [2:0] phase;

  // job and window requests
  logic job_valid;
  logic job_active;
  job_kind_e job_kind;
  logic [TBL_IDX_W:0] job_tbl_count;
  state_e job_return;
  state_e win_return;
  logic win_req;
  logic settle_req;
  logic job_accept;
  logic job_finished;

  logic load_job;
  job_kind_e load_kind;
  logic [TBL_IDX_W-1:0] load_start;
  logic [TBL_IDX_W:0] load_tbl_count;
  logic [5:0] load_count;
  state_e load_return;
  logic load_win_return;
  state_e load_win_state;

  // engine
  logic eng_busy;
  logic eng_pos_ready;
  job_kind_e eng_pos_job;
  logic eng_done;
  step_status_e eng_status;
  logic eng_start;
  logic eng_pos_req;
  logic eng_abort;
  logic eye_start;
  logic eye_pos_req;
  logic eye_abort;
  logic lvl_start;
  logic lvl_pos_req;
  logic lvl_abort;

  // latency fill
  logic snapshot_take;
  logic fill_start;
  logic fill_restore;
  logic fill_stop;
  logic fill_busy;
  logic lat_clear;
  logic lat_finish;
  logic lat_clear_q;
  logic lat_finish_q;

  // timers
  logic step_restart;
  logic step_expired;

  // events
  logic enter_cleanup;
  logic step_end_now;
  logic settle_fail;
  logic next_busy;
  logic stuck;
  logic tracking;
  logic ev_stuck;
  logic track;
  logic win_tracking;
  logic trk_settle_start;
  logic trk_baseline;
  logic handoff_start;
  logic handoff_abort;
  logic handoff_restart;
  logic handoff_settling;
  logic handoff_done;
  logic handoff_tracking;
  logic settle_begin;
  logic settle_start_q;
  logic settle_abort_q;
  logic baseline_q;

  // next enabled rank at or above the cursor
  always_comb begin
    rank_found = 1'b0;
    rank_pick  = '0;
    for (int r = RANKS - 1; r >= 0; r--) begin
      if (cfg.rank_en[r] && (r >= int'(rank_cursor))) begin
        rank_found = 1'b1;
        rank_pick  = r[RANK_W-1:0];
      end
    end
  end

  assign next_entry = cfg.prog[prog_idx];

  // selected engine
  assign eng_busy = use_eye ? step_eye.busy : step_lvl.busy;
  assign eng_pos_ready = use_eye ? step_eye.pos_ready : step_lvl.pos_ready;
  assign eng_pos_job = use_eye ? step_eye.pos_job : step_lvl.pos_job;
  assign eng_done = use_eye ? step_eye.done : step_lvl.done;
  assign eng_status = use_eye ? step_eye.status : step_lvl.status;

  // control
  always_comb begin
    next_state = state;
    next_status = status;
    handoff_start = 1'b0;
    load_job = 1'b0;
    load_kind = JOB_TABLE;
    load_start = '0;
    load_tbl_count = '0;
    load_count = '0;
    load_return = ST_IDLE;
    load_win_return = 1'b0;
    load_win_state = ST_JOB;
    gap_load = 1'b0;
    step_restart = 1'b0;
    snapshot_take = 1'b0;
    fill_start = 1'b0;
    fill_restore = 1'b0;
    fill_stop = 1'b0;
    lat_clear = 1'b0;
    lat_finish = 1'b0;
    eng_start = 1'b0;
    eng_pos_req = 1'b0;
    trk_baseline = 1'b0;
    step_end_now = 1'b0;

    case (state)
      ST_IDLE: begin
        if (cfg.start) begin
          next_state = ST_RANK;
        end else if (handoff_restart) begin
          next_state = ST_SETTLE;
          handoff_start = 1'b1;
        end
      end

      ST_RANK: begin
        if (rank_found) begin
          next_state = ST_DISPATCH;
        end else if (cfg.settle_en || cfg.trk_en) begin
          next_state = ST_SETTLE;
          handoff_start = 1'b1;
        end else begin
          next_state = ST_IDLE;
        end
      end

      ST_DISPATCH: begin
        if (next_entry.kind == STEP_END) begin
          next_state = ST_RANK;
        end else begin
          next_state   = ST_STEP;
          step_restart = 1'b1;
        end
      end

      // entry range first, for every kind
      ST_STEP: begin
        load_job = 1'b1;
        load_start = entry.entry_start;
        load_tbl_count = entry.entry_count;
        case (entry.kind)
          STEP_TABLE: begin
            next_status = SST_OK;
            load_return = ST_MID;
          end
          STEP_LATENCY: begin
            snapshot_take = 1'b1;
            lat_clear = 1'b1;
            load_return = ST_LAT_PHASE;
          end
          STEP_WLVL, STEP_GATE, STEP_READ_EYE, STEP_WRITE_EYE: begin
            load_return = ST_ENGINE;
          end
          default: begin
            load_job = 1'b0;
            next_status = SST_STEP_FAIL;
            next_state = ST_DONE;
            step_end_now = 1'b1;
          end
        endcase
      end

      ST_MID: begin
        load_job = 1'b1;
        load_start = entry.mid_start;
        load_tbl_count = entry.mid_count;
        load_return = ST_EXIT;
      end

      ST_EXIT: begin
        load_job = 1'b1;
        load_start = entry.exit_start;
        load_tbl_count = entry.exit_count;
        load_return = ST_POST;
      end

      ST_POST: begin
        if ((entry.kind == STEP_WRITE_EYE) && ((status == SST_OK) || (status == SST_ITEM_FAIL))) begin
          next_state   = ST_BASELINE;
          trk_baseline = 1'b1;
        end else begin
          next_state   = ST_DONE;
          step_end_now = 1'b1;
        end
      end

      ST_BASELINE: begin
        if ((gap == '0) && !trk.busy) begin
          next_state   = ST_DONE;
          step_end_now = 1'b1;
        end
      end

      ST_DONE: begin
        if (((status == SST_OK) || (status == SST_ITEM_FAIL)) && (prog_idx != LAST_ENTRY)) begin
          next_state = ST_DISPATCH;
        end else begin
          next_state = ST_RANK;
        end
      end

      ST_JOB: begin
        if (job_finished) begin
          next_state = job_return;
        end
      end

      // the job follows the window's done without a gap
      ST_WINDOW: begin
        if (win.done && !code.dirty_any) begin
          if (win_return != ST_JOB) begin
            next_state = win_return;
          end else if ((job_kind == JOB_TABLE) && (job_tbl_count == '0)) begin
            next_state = job_return;
          end else begin
            next_state = ST_JOB;
          end
        end
      end

      ST_FILL: begin
        if (!fill_busy) begin
          next_state = cleaning ? ST_CLEAN_DRAIN : ST_WINDOW;
        end
      end

      // engine loop
      ST_ENGINE: begin
        if (!engine_started) begin
          eng_start = 1'b1;
          gap_load  = 1'b1;
        end else if ((gap == '0) && !eng_busy) begin
          next_state  = ST_POSITION;
          eng_pos_req = 1'b1;
        end
      end

      ST_POSITION: begin
        if (eng_pos_ready) begin
          next_state = ST_WINDOW;
          load_job = 1'b1;
          load_kind = eng_pos_job;
          load_return = ST_ENGINE;
          load_win_return = 1'b1;
          load_win_state = ST_JOB;
          if (eng_pos_job == JOB_TABLE) begin
            load_start = entry.mid_start;
            load_tbl_count = entry.mid_count;
          end else if (eng_pos_job == JOB_STROBE) begin
            load_count = 6'(cfg.lvl_strobes);
          end else if (eng_pos_job == JOB_GATE) begin
            load_count = 6'(cfg.gate_reads);
          end
        end else if (eng_done) begin
          next_state = ST_WINDOW;
          next_status = eng_status;
          load_win_return = 1'b1;
          load_win_state = ST_EXIT;
        end
      end

      // latency phases
      ST_LAT_PHASE: begin
        next_state = ST_FILL;
        fill_start = 1'b1;
        load_job = 1'b1;
        load_kind = JOB_LATENCY;
        load_return = ST_LAT_NEXT;
        load_win_return = 1'b1;
        load_win_state = ST_JOB;
      end

      ST_LAT_NEXT: begin
        if (phase == LAST_PHASE) begin
          next_state = ST_LAT_EVAL;
          lat_finish = 1'b1;
        end else begin
          next_state = ST_LAT_PHASE;
        end
      end

      ST_LAT_EVAL: begin
        if (lat.done) begin
          next_state = ST_FILL;
          next_status = lat.ok ? SST_OK : SST_STEP_FAIL;
          fill_start = 1'b1;
          fill_restore = 1'b1;
          load_win_return = 1'b1;
          load_win_state = ST_EXIT;
        end
      end

      // settle and tracking
      ST_SETTLE: begin
        if (handoff_done) begin
          next_state = ST_IDLE;
        end
      end

      // cleanup
      ST_CLEAN_STOP: begin
        fill_stop = 1'b1;
        if (!job_valid && !job_active && !engine_live && !fill_busy) begin
          if (restore_pending) begin
            next_state   = ST_FILL;
            fill_start   = 1'b1;
            fill_restore = 1'b1;
          end else begin
            next_state = ST_CLEAN_DRAIN;
          end
        end
      end

      ST_CLEAN_DRAIN: begin
        if ((gap == '0) && cres.idle && !trk.busy) begin
          if (clean_exit && !exit_done) begin
            load_job = 1'b1;
            load_start = entry.exit_start;
            load_tbl_count = entry.exit_count;
            load_return = ST_IDLE;
          end else begin
            next_state = ST_IDLE;
          end
        end
      end

      default: begin
        next_state = ST_IDLE;
      end
    endcase

    // settle starts its step timer also when it follows the program or a restart directly
    if (settle_begin) begin
      step_restart = 1'b1;
    end

    // a table job of no entries is skipped
    if (load_job && !load_win_return) begin
      if ((load_kind == JOB_TABLE) && (load_tbl_count == '0)) begin
        next_state = load_return;
      end else begin
        next_state = ST_JOB;
      end
    end

    // timeout and abort take over from any step state
    enter_cleanup = 1'b0;
    if (in_step && (cfg.abort || step_expired)) begin
      enter_cleanup = 1'b1;
    end else if (cfg.abort && ((state == ST_RANK) || (state == ST_DISPATCH) ||
                               (state == ST_DONE))) begin
      enter_cleanup = 1'b1;
    end
    if (enter_cleanup) begin
      next_state = ST_CLEAN_STOP;
      next_status = cfg.abort ? SST_ABORTED : SST_TIMEOUT;
      step_end_now = in_step;
      load_job = 1'b0;
      load_win_return = 1'b0;
      fill_start = 1'b0;
      eng_start = 1'b0;
      eng_pos_req = 1'b0;
      lat_clear = 1'b0;
      lat_finish = 1'b0;
      handoff_start = 1'b0;
      trk_baseline = 1'b0;
    end
  end

  assign in_step = !cleaning && ((state inside {ST_STEP, ST_MID, ST_EXIT, ST_POST, ST_BASELINE, ST_JOB,
                                                ST_WINDOW, ST_FILL, ST_ENGINE, ST_POSITION,
                                                ST_LAT_PHASE, ST_LAT_NEXT, ST_LAT_EVAL}) ||
                                 ((state == ST_SETTLE) && handoff_settling));
  assign handoff_abort = enter_cleanup && (state == ST_SETTLE);
  assign eng_abort = enter_cleanup && engine_live && !eng_done;
  assign next_busy = !((next_state == ST_IDLE) || ((next_state == ST_SETTLE) && handoff_tracking));

  // state and program position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      rank_cursor <= '0;
      cur_rank <= '0;
      prog_idx <= '0;
      entry <= '0;
      cur_step <= STEP_END;
      status <= SST_NONE;
      gap <= '0;
      phase <= '0;
    end else begin
      state  <= next_state;
      status <= next_status;

      if ((next_state != state) || gap_load) begin
        gap <= LAG;
      end else if (job.done && (state == ST_JOB)) begin
        gap <= LAG;
      end else if (gap != '0) begin
        gap <= gap - 2'd1;
      end

      if ((state == ST_IDLE) && cfg.start) begin
        rank_cursor <= '0;
      end else if ((state == ST_RANK) && !rank_found) begin
        rank_cursor <= '0;
      end else if ((state == ST_RANK) && rank_found) begin
        rank_cursor <= {1'b0, rank_pick} + CURSOR_W'(1);
        cur_rank <= rank_pick;
      end

      if (state == ST_RANK) begin
        prog_idx <= '0;
      end else if ((state == ST_DONE) && (next_state == ST_DISPATCH)) begin
        prog_idx <= prog_idx + PROG_IDX_W'(1);
      end

      if (state == ST_DISPATCH) begin
        entry <= next_entry;
        cur_step <= next_entry.kind;
      end else if (settle_begin) begin
        cur_step <= STEP_END;
      end

      if (state == ST_STEP) begin
        phase <= '0;
      end else if ((state == ST_LAT_NEXT) && (next_state == ST_LAT_PHASE)) begin
        phase <= phase + 3'd1;
      end
    end
  end

  // step flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_traffic <= 1'b0;
      use_eye <= 1'b0;
      engine_started <= 1'b0;
      engine_live <= 1'b0;
      restore_pending <= 1'b0;
      restore_fill <= 1'b0;
    end else begin
      if (state == ST_STEP) begin
        first_traffic <= 1'b1;
      end else if (job_accept && job.restart) begin
        first_traffic <= 1'b0;
      end

      if (state == ST_STEP) begin
        use_eye <= (entry.kind == STEP_READ_EYE) || (entry.kind == STEP_WRITE_EYE);
      end

      if (state == ST_STEP) begin
        engine_started <= 1'b0;
      end else if (eng_start) begin
        engine_started <= 1'b1;
      end

      if (eng_start) begin
        engine_live <= 1'b1;
      end else if (eng_done) begin
        engine_live <= 1'b0;
      end

      if (fill_start) begin
        restore_fill <= fill_restore;
      end
      if (fill_start && !fill_restore) begin
        restore_pending <= 1'b1;
      end else if ((state == ST_FILL) && !fill_busy && restore_fill) begin
        restore_pending <= 1'b0;
      end
    end
  end

  // return states of jobs and windows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_return <= ST_IDLE;
      win_return <= ST_IDLE;
    end else begin
      if (load_job) begin
        job_return <= load_return;
      end

      if (load_win_return) begin
        win_return <= load_win_state;
      end
    end
  end

  // window requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_req <= 1'b0;
    end else begin
      win_req <= next_state == ST_WINDOW;
    end
  end

  // pulses to the engines, latency evaluation and tracking
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eye_start <= 1'b0;
      eye_pos_req <= 1'b0;
      eye_abort <= 1'b0;
      lvl_start <= 1'b0;
      lvl_pos_req <= 1'b0;
      lvl_abort <= 1'b0;
      lat_clear_q <= 1'b0;
      lat_finish_q <= 1'b0;
      settle_start_q <= 1'b0;
      settle_abort_q <= 1'b0;
      baseline_q <= 1'b0;
    end else begin
      eye_start <= eng_start && use_eye;
      eye_pos_req <= eng_pos_req && use_eye;
      eye_abort <= eng_abort && use_eye;
      lvl_start <= eng_start && !use_eye;
      lvl_pos_req <= eng_pos_req && !use_eye;
      lvl_abort <= eng_abort && !use_eye;
      lat_clear_q <= lat_clear;
      lat_finish_q <= lat_finish;
      settle_start_q <= trk_settle_start;
      settle_abort_q <= handoff_abort && settle_start_q;
      baseline_q <= trk_baseline;
    end
  end

  gly_seq_timer #(
      .WIDTH(32)
  ) u_step_timer (
      .clk(clk),
      .rst_n(rst_n),
      .restart(step_restart),
      .limit(cfg.step_timeout),
      .expired(step_expired)
  );

  gly_seq_evt u_evt (
      .clk(clk),
      .rst_n(rst_n),
      .next_busy(next_busy),
      .step_end_now(step_end_now),
      .next_status(next_status),
      .enter_cleanup(enter_cleanup),
      .settle_fail(settle_fail),
      .eye_fail_valid(step_eye.fail_valid),
      .eye_fail_group(step_eye.fail_group),
      .lvl_fail_valid(step_lvl.fail_valid),
      .lvl_fail_group(step_lvl.fail_group),
      .lat_arrived(lat.arrived),
      .cur_rank(cur_rank),
      .cur_step(cur_step),
      .prog_idx(prog_idx),
      .tracking(tracking),
      .stuck(stuck),
      .ev_stuck(ev_stuck),
      .evt(evt)
  );

  gly_seq_run u_run (
      .clk(clk),
      .rst_n(rst_n),
      .launch((next_state == ST_JOB) && (state != ST_JOB)),
      .load_job(load_job),
      .load_kind(load_kind),
      .load_start(load_start),
      .load_tbl_count(load_tbl_count),
      .load_count(load_count),
      .first_traffic(first_traffic),
      .stopping(next_state == ST_CLEAN_STOP),
      .gap_zero(gap == '0),
      .reads_idle(cres.idle),
      .job_valid(job_valid),
      .job_active(job_active),
      .job_accept(job_accept),
      .job_finished(job_finished),
      .job_kind(job_kind),
      .job_tbl_count(job_tbl_count),
      .enter_cleanup(enter_cleanup),
      .clean_body(in_step && (state != ST_SETTLE)),
      .going_idle(next_state == ST_IDLE),
      .step_begin(state == ST_STEP),
      .exit_load(state == ST_EXIT),
      .exit_empty((state == ST_EXIT) && (entry.exit_count == '0)),
      .cleanup_timeout(cfg.cleanup_timeout),
      .cleaning(cleaning),
      .clean_exit(clean_exit),
      .exit_done(exit_done),
      .stuck(stuck),
      .ev_stuck(ev_stuck),
      .job(job),
      .cur_rank(cur_rank)
  );

  gly_seq_settle u_settle (
      .clk(clk),
      .rst_n(rst_n),
      .prog_start(cfg.start && (state == ST_IDLE)),
      .start(handoff_start),
      .abort(handoff_abort),
      .settle_en(cfg.settle_en),
      .trk_en(cfg.trk_en),
      .restart_req(handoff_restart),
      .settle_begin(settle_begin),
      .settling(handoff_settling),
      .done(handoff_done),
      .next_tracking(handoff_tracking),
      .settle_fail(settle_fail),
      .trk_busy(trk.busy),
      .trk_settle_done(trk.settle_done),
      .trk_settle_ok(trk.settle_ok),
      .reads_idle(cres.idle),
      .dirty_any(code.dirty_any),
      .win_busy(win.busy),
      .win_done(win.done),
      .trk_settle_start(trk_settle_start),
      .settle_req(settle_req),
      .track(track),
      .win_tracking(win_tracking),
      .tracking(tracking)
  );

  gly_seq_lat #(
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) u_lat (
      .clk(clk),
      .rst_n(rst_n),
      .code(code),
      .shw(shw),
      .rank(cur_rank),
      .take(snapshot_take),
      .fill(fill_start),
      .restore(fill_restore),
      .phase(phase),
      .stop(fill_stop),
      .busy(fill_busy)
  );

  // outputs
  assign lat.clear = lat_clear_q;
  assign lat.phase = phase;
  assign lat.finish = lat_finish_q;

  assign step_eye.start = eye_start;
  assign step_eye.kind = cur_step;
  assign step_eye.rank = cur_rank;
  assign step_eye.pos_req = eye_pos_req;
  assign step_eye.abort = eye_abort;
  assign step_lvl.start = lvl_start;
  assign step_lvl.kind = cur_step;
  assign step_lvl.rank = cur_rank;
  assign step_lvl.pos_req = lvl_pos_req;
  assign step_lvl.abort = lvl_abort;

  assign win.req = win_req || settle_req;
  assign win.tracking = win_tracking;
  assign win.withdraw = cleaning;
  // A stop of tracking pauses the requests, so a firmware apply that is never
  // granted cannot hold the commands of the job in progress.
  assign win.pause = tracking && !track;

  assign trk.settle_start = settle_start_q;
  // The stop is handed over in the clock in which it is taken, because with a
  // registered copy the tracking unit requests one more vote job. A settle that
  // the tracking unit is told to start in that same clock is still idle there
  // and gets the registered copy instead.
  assign trk.settle_abort = (handoff_abort && !settle_start_q) || settle_abort_q;
  assign trk.baseline = baseline_q;
  assign trk.baseline_rank = cur_rank;
  assign trk.track = track;

endmodule
