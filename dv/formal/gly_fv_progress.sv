module gly_fv_progress
  import gly_pkg::*;
#(
    parameter int RANKS = 2,
    parameter int GROUPS = 2,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 4,
    localparam int SOURCES = 4,
    localparam int ENGINES = 2,
    localparam int SHW_W = RE_COARSE_W + FINE_W + 2
) (
    input logic clk,
    input logic rst_n,

    // configuration
    input logic                           start,
    input logic                           abort,
    input logic                           apply,
    input logic                           trk_en,
    input logic                           settle_en,
    input logic        [       RANKS-1:0] rank_en,
    input prog_entry_t [PROG_ENTRIES-1:0] prog,
    input logic        [            31:0] step_timeout,
    input logic        [            15:0] cleanup_timeout,
    input logic        [             9:0] win_len,
    input logic        [             3:0] lvl_strobes,
    input logic        [             3:0] gate_reads,

    // step engines, eye first
    input logic         [ENGINES-1:0]      engine_busy,
    input logic         [ENGINES-1:0]      engine_pos_ready,
    input job_kind_e    [ENGINES-1:0]      engine_pos_job,
    input logic         [ENGINES-1:0]      engine_done,
    input step_status_e [ENGINES-1:0]      engine_status,
    input logic         [ENGINES-1:0]      engine_fail_valid,
    input logic         [ENGINES-1:0][4:0] engine_fail_group,

    // command unit, compare, latency and tracking answers
    input logic                  job_ready,
    input logic                  job_busy,
    input logic                  job_done,
    input logic                  job_complete,
    input logic                  job_accepted,
    input cmd_type_e             job_accepted_kind,
    input logic                  job_ledger_empty,
    input logic                  compare_idle,
    input logic                  lat_done,
    input logic                  lat_ok,
    input logic      [LAT_W-1:0] lat_value,
    input logic      [      7:0] lat_arrived,
    input logic                  settle_done,
    input logic                  settle_ok,
    input logic                  trk_busy,

    // other shadow writers: eye, leveling, tracking, firmware
    input logic       [SOURCES-1:0]                            shw_valid,
    input code_kind_e [SOURCES-1:0]                            shw_kind,
    input logic       [SOURCES-1:0][    RANK_W-1:0]            shw_rank,
    input logic       [SOURCES-1:0][           4:0]            shw_group,
    input logic       [SOURCES-1:0][GROUP_BITS-1:0]            shw_mask,
    input logic       [SOURCES-1:0][GROUP_BITS-1:0][SHW_W-1:0] shw_value,
    input logic       [SOURCES-1:0]                            shw_limit,

    input logic phyupd_ack
);

  localparam int TIMEOUT_MAX = 12;
  localparam int AGE_W = 4;

  // sequencer states, by their place in its enumeration
  localparam logic [4:0] IDLE_STATE = 5'd0;
  localparam logic [4:0] MID_STATE = 5'd4;
  localparam logic [4:0] EXIT_STATE = 5'd5;
  localparam logic [4:0] POST_STATE = 5'd6;
  localparam logic [4:0] JOB_STATE = 5'd9;
  localparam logic [4:0] WINDOW_STATE = 5'd10;
  localparam logic [4:0] FILL_STATE = 5'd11;
  localparam logic [4:0] ENGINE_STATE = 5'd12;
  localparam logic [4:0] LAT_PHASE_STATE = 5'd14;
  localparam logic [4:0] LAT_NEXT_STATE = 5'd15;
  localparam logic [4:0] SETTLE_STATE = 5'd18;
  localparam logic [4:0] CLEAN_STOP_STATE = 5'd21;
  localparam logic [4:0] CLEAN_DRAIN_STATE = 5'd22;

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
  ) shw_seq ();

  gly_shw_if #(
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) shw[SOURCES] ();

  gly_job_if job ();
  gly_lat_if lat ();
  gly_step_if step[ENGINES] ();
  gly_win_if win ();
  gly_trk_if trk ();

  logic phyupd_req;
  logic [1:0] phyupd_type;

  assign cfg.start = start;
  assign cfg.abort = abort;
  assign cfg.apply = apply;
  assign cfg.trk_en = trk_en;
  assign cfg.settle_en = settle_en;
  assign cfg.rank_en = rank_en;
  assign cfg.prog = prog;
  assign cfg.step_timeout = step_timeout;
  assign cfg.cleanup_timeout = cleanup_timeout;
  assign cfg.win_len = win_len;
  assign cfg.lvl_strobes = lvl_strobes;
  assign cfg.gate_reads = gate_reads;

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    assign step[e].busy = engine_busy[e];
    assign step[e].pos_ready = engine_pos_ready[e];
    assign step[e].pos_job = engine_pos_job[e];
    assign step[e].done = engine_done[e];
    assign step[e].status = engine_status[e];
    assign step[e].fail_valid = engine_fail_valid[e];
    assign step[e].fail_group = engine_fail_group[e];
  end

  assign job.ready = job_ready;
  assign job.busy = job_busy;
  assign job.done = job_done;
  assign job.complete = job_complete;
  assign job.accepted = job_accepted;
  assign job.accepted_kind = job_accepted_kind;
  assign job.ledger_empty = job_ledger_empty;
  assign cres.idle = compare_idle;
  assign lat.done = lat_done;
  assign lat.ok = lat_ok;
  assign lat.value = lat_value;
  assign lat.arrived = lat_arrived;
  assign trk.settle_done = settle_done;
  assign trk.settle_ok = settle_ok;
  assign trk.busy = trk_busy;

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    assign shw[s].valid = shw_valid[s];
    assign shw[s].kind  = shw_kind[s];
    assign shw[s].rank  = shw_rank[s];
    assign shw[s].group = shw_group[s];
    assign shw[s].mask  = shw_mask[s];
    assign shw[s].value = shw_value[s];
    assign shw[s].limit = shw_limit[s];
  end

  gly_seq #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .evt(evt),
      .code(code),
      .cres(cres),
      .job(job),
      .lat(lat),
      .step_eye(step[0]),
      .step_lvl(step[1]),
      .win(win),
      .shw(shw_seq),
      .trk(trk)
  );

  gly_upd #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) u_upd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .code(code),
      .win(win),
      .shw_seq(shw_seq),
      .shw_eye(shw[0]),
      .shw_lvl(shw[1]),
      .shw_trk(shw[2]),
      .shw_fw(shw[3]),
      .evt(evt),
      .phyupd_req(phyupd_req),
      .phyupd_type(phyupd_type),
      .phyupd_ack(phyupd_ack)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // small bounds, held for the whole run
  logic [31:0] step_timeout_q;
  logic [15:0] cleanup_timeout_q;

  always_ff @(posedge clk) begin
    step_timeout_q <= step_timeout;
    cleanup_timeout_q <= cleanup_timeout;
  end

  always_comb begin
    assume (step_timeout <= 32'(TIMEOUT_MAX));
    assume (cleanup_timeout <= 16'(TIMEOUT_MAX));
    if (started) begin
      assume (step_timeout == step_timeout_q);
      assume (cleanup_timeout == cleanup_timeout_q);
    end
  end

  // a bound of 0 acts as 1
  logic [AGE_W-1:0] step_bound;
  logic [AGE_W-1:0] cleanup_bound;

  assign step_bound = (step_timeout == '0) ? AGE_W'(1) : AGE_W'(step_timeout);
  assign cleanup_bound = (cleanup_timeout == '0) ? AGE_W'(1) : AGE_W'(cleanup_timeout);

  // Step and settle boundaries are taken from the sequencer's own step
  // flag, which no port shows. A settle is the step that runs with no
  // program entry.
  logic in_step_q;
  logic step_start;
  logic settle_start;
  logic step_open;
  logic settle_open;
  logic [AGE_W-1:0] step_age;

  assign step_start   = u_seq.in_step && !in_step_q && (evt.cur_step != STEP_END);
  assign settle_start = u_seq.in_step && !in_step_q && (evt.cur_step == STEP_END);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_step_q <= 1'b0;
      step_open <= 1'b0;
      settle_open <= 1'b0;
      step_age <= '0;
    end else begin
      in_step_q <= u_seq.in_step;
      if (step_start) step_open <= 1'b1;
      else if (evt.step_end) step_open <= 1'b0;
      if (settle_start) settle_open <= 1'b1;
      else if (!u_seq.in_step) settle_open <= 1'b0;
      if (step_start || settle_start) step_age <= AGE_W'(1);
      else if (step_age != '1) step_age <= step_age + 1'b1;
    end
  end

  // cleanup after a timeout or an abort
  logic cleanup_start;
  logic cleanup_open;
  logic [AGE_W-1:0] cleanup_age;

  assign cleanup_start = evt.ev_timeout || evt.ev_aborted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleanup_open <= 1'b0;
      cleanup_age  <= '0;
    end else begin
      if (cleanup_start) begin
        cleanup_open <= 1'b1;
        cleanup_age  <= AGE_W'(1);
      end else begin
        if (!evt.busy || evt.stuck) cleanup_open <= 1'b0;
        if (cleanup_age != '1) cleanup_age <= cleanup_age + 1'b1;
      end
    end
  end

  // progress
  always_comb begin
    if (started && rst_n) begin
      if (step_open && (step_age == step_bound)) assert (evt.step_end && cleanup_start);
      if (evt.ev_timeout) assert ((step_open || settle_open) && (step_age == step_bound));
      if (evt.step_end && cleanup_start) assert (evt.step_status inside {SST_TIMEOUT, SST_ABORTED});
      if (evt.step_end) assert (step_open || settle_open);
      if (evt.step_end && settle_open) assert (cleanup_start);
      if (step_start || settle_start) assert (!step_open && !settle_open);
      if (settle_open && (step_age == step_bound)) assert (evt.step_end && cleanup_start);
      if (cleanup_open && (cleanup_age == cleanup_bound)) assert (!evt.busy || evt.stuck);
      if (evt.ev_stuck) assert (cleanup_open && (cleanup_age == cleanup_bound));
    end
  end

`ifndef FV_PROPERTY_ONLY
  // Strengthening for the induction. The timers count with the open step or
  // cleanup, and the sequencer's flags agree with the open ones.
  always_comb begin
    if (started && rst_n) begin
      if (step_open || settle_open) begin
        assert (step_age <= step_bound);
        assert (u_seq.u_step_timer.count == 32'(step_age) + 1);
      end
      if (cleanup_open) assert (cleanup_age <= cleanup_bound);
      if (cleanup_open && evt.busy && !evt.stuck) assert (u_seq.cleaning);
      if (step_open && !evt.step_end) assert (u_seq.in_step);
      if (u_seq.in_step && in_step_q) assert (step_open || settle_open);
      if (settle_open) assert (evt.cur_step == STEP_END);
      if (u_seq.state != SETTLE_STATE) assert (u_seq.u_settle.state == 2'd0);
      if (settle_open && u_seq.in_step) assert (u_seq.u_settle.state == 2'd1);
      if (step_open && u_seq.in_step) assert (evt.cur_step != STEP_END);
      if (u_seq.in_step) assert ((evt.cur_step == STEP_END) == (u_seq.state == SETTLE_STATE));
      if (evt.stuck || cleanup_start) assert (u_seq.cleaning);
      if (u_seq.state inside {CLEAN_STOP_STATE, CLEAN_DRAIN_STATE}) assert (u_seq.cleaning);
      if (u_seq.in_step && (u_seq.state == WINDOW_STATE))
        assert (u_seq.win_return inside {JOB_STATE, EXIT_STATE});
      if (u_seq.in_step && ((u_seq.state == JOB_STATE)
          || ((u_seq.state == WINDOW_STATE) && (u_seq.win_return == JOB_STATE))))
        assert (u_seq.job_return inside {MID_STATE, EXIT_STATE, POST_STATE, ENGINE_STATE,
                                         LAT_PHASE_STATE, LAT_NEXT_STATE});
      if (u_seq.cleaning) begin
        assert (evt.busy);
        assert (u_seq.state inside {JOB_STATE, FILL_STATE, CLEAN_STOP_STATE, CLEAN_DRAIN_STATE});
        if (u_seq.state == JOB_STATE) assert (u_seq.job_return == IDLE_STATE);
      end
      if (u_seq.cleaning && !evt.stuck && !cleanup_start) begin
        assert (cleanup_open);
        assert (u_seq.u_run.u_cleanup_timer.count == 16'(cleanup_age) + 1);
      end
    end
  end
`endif

endmodule
