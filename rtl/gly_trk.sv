module gly_trk
  import gly_pkg::*;
#(
    parameter int RANKS = 2,
    parameter int GROUPS = 20,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 6,
    localparam int LANES = GROUPS * GROUP_BITS
) (
    input logic                                      clk,
    input logic                                      rst_n,
          gly_cfg_if.unit                            cfg,
          gly_trk_if.trk                             ctl,
          gly_job_if.master                          job,
          gly_cres_if.user                           cres,
          gly_code_if.user                           code,
          gly_shw_if.src                             shw,
          gly_evt_if.trk                             evt,
    input logic             [ LANES-1:0][ BEATS-1:0] rd_dq,
    input logic             [ LANES-1:0][ BEATS-1:0] rd_edge,
    input logic             [GROUPS-1:0][ BEATS-1:0] rd_valid,
    input logic             [GROUPS-1:0][RANK_W-1:0] rd_rank
);

  localparam int SHW_W = RE_COARSE_W + FINE_W + 2;
  localparam int VOTE_W = 14;
  localparam int CODE_W = COARSE_W + FINE_W;

  // reads can retire two cycles after the job reports done
  localparam logic [2:0] LAG = 3'd2;
  // the last beats of a read reach the accumulators after the compare is idle
  localparam logic [2:0] VOTE_LAG = 3'd4;

  // settle rounds
  localparam int DEFAULT_READS = 64;
  localparam int READS_W = 9;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_BASELINE,
    ST_INIT,
    ST_SETTLE_OSC,
    ST_OSC_WINDOW,
    ST_ROUND,
    ST_REPASS,
    ST_VOTES,
    ST_DRAIN,
    ST_PASS,
    ST_WINDOW,
    ST_TAIL,
    ST_TRACK,
    ST_STOP
  } state_e;

  typedef enum logic [1:0] {
    MODE_IDLE = 2'd0,
    MODE_BASELINE = 2'd1,
    MODE_SETTLE = 2'd2,
    MODE_TRACK = 2'd3
  } mode_e;

  state_e state;
  state_e next_state;
  mode_e mode;
  logic [RANKS-1:0] pending;
  logic [RANKS-1:0] pending_next;
  logic [RANK_W-1:0] pending_rank;
  logic [RANKS-1:0] osc_ranks;
  logic osc_second;
  logic osc_rejected;
  logic reject_q;
  logic [15:0] pass_clock;
  logic [15:0] pass_elapsed;
  logic [7:0] round;
  logic [7:0] round_limit;
  logic [READS_W-1:0] round_reads;
  logic [READS_W-1:0] reads_goal;
  logic [7:0] check_rounds;
  logic settle_ok;
  logic holding;
  logic relearn;
  logic initialised;
  logic restart;
  logic handed;
  logic drained;
  logic [2:0] gap;
  logic aborting;
  logic stop_abort;
  logic busy;
  logic done_q;
  logic ok_q;
  logic [31:0] status;
  logic settle_done;
  logic settle_result;
  logic activity;

  // tracking timers
  logic [15:0] interval_count;
  logic [15:0] period_count;
  logic pass_due;
  logic [RANKS-1:0] osc_todo;
  logic [RANK_W-1:0] osc_last;
  logic [RANKS-1:0] osc_pick;
  logic [RANK_W-1:0] osc_pick_rank;

  // unit controls
  logic vote_clear;
  logic pi_start;
  logic pi_init;
  logic pi_rate_clear;
  logic pi_rate_hold;
  logic pi_settle;
  logic pi_sum_clear;
  logic pi_check;
  logic pi_limit;
  logic pi_stop;
  logic pi_busy;
  logic pi_over;
  logic [15:0] vote_clock;
  logic [15:0] pass_time;
  logic [16:0] read_lead_sum;
  logic [15:0] track_lead;
  logic [15:0] read_lead;
  logic [RANKS-1:0][LANES-1:0] lane_failed;
  logic in_rounds;
  logic [3:0] votes;
  logic [3:0] kp_shift_q;
  logic [3:0] kr_shift_q;
  logic [3:0] ki_shift_q;
  logic [3:0] trk_votes_q;
  logic [3:0] settle_votes_q;
  logic [7:0] det_gain_q;
  logic [7:0] dir_min_q;
  logic [2:0] settle_check_q;
  logic [7:0] settle_bound_q;
  logic [15:0] wr_gain_q;
  logic [15:0] lead_q;
  logic [15:0] osc_bound_q;
  logic osc_start;
  logic osc_store;
  logic [RANK_W-1:0] osc_rank;
  logic osc_stop;
  logic osc_busy;
  logic osc_reject;
  logic osc_settle;
  logic osc_window_end;
  logic [RANKS-1:0] baseline_valid;
  logic [15:0] first_count;

  // votes
  logic take;
  logic [RANK_W-1:0] take_rank;
  logic [4:0] take_group;
  logic [GROUP_BITS-1:0][VOTE_W-1:0] take_diff;
  logic [GROUP_BITS-1:0][VOTE_W-1:0] take_total;
  logic [GROUP_BITS-1:0][15:0] take_half;
  logic [GROUP_BITS-1:0][CODE_W-1:0] take_code;

  // job port
  logic vote_job;
  logic osc_job_req;
  logic [RANK_W-1:0] osc_job_rank;
  logic [TBL_IDX_W-1:0] osc_job_start;
  logic [TBL_IDX_W:0] osc_job_count;
  logic job_valid;
  logic job_stop;
  job_kind_e job_kind;
  logic [RANK_W-1:0] job_rank;
  logic [TBL_IDX_W-1:0] job_tbl_start;
  logic [TBL_IDX_W:0] job_tbl_count;
  logic [5:0] job_count;

  // group writes
  logic pi_valid;
  logic [RANK_W-1:0] pi_rank;
  logic [4:0] pi_group;
  logic [GROUP_BITS-1:0][SHW_W-1:0] pi_value;
  logic pi_out_limit;
  logic pi_pop;
  logic osc_valid;
  logic [RANK_W-1:0] osc_out_rank;
  logic [4:0] osc_group;
  logic [GROUP_BITS-1:0][SHW_W-1:0] osc_value;
  logic osc_pop;
  logic hold;
  logic hold_osc;
  logic pick_osc;
  logic present;
  logic discard;

  // settle runs at least the rounds of its check
  assign check_rounds = 8'(1) << cfg.settle_check;
  assign round_limit = (cfg.settle_rounds < check_rounds) ? check_rounds : cfg.settle_rounds;
  assign reads_goal = (cfg.settle_reads == '0) ? READS_W'(DEFAULT_READS) : READS_W'(cfg.settle_reads);
  assign osc_ranks = RANKS'(cfg.rank_en) & baseline_valid;

  // lowest rank still pending in a settle round or measurement set
  always_comb begin
    pending_rank = '0;
    pending_next = pending;
    for (int r = RANKS - 1; r >= 0; r--) begin
      if (pending[r]) pending_rank = RANK_W'(r);
    end
    for (int r = 0; r < RANKS; r++) begin
      if (pending_rank == RANK_W'(r)) pending_next[r] = 1'b0;
    end
  end

  // next rank due for an oscillator run, in turn after the last one served
  always_comb begin
    osc_pick = '0;
    osc_pick_rank = '0;
    for (int step = RANKS; step >= 1; step--) begin
      int candidate;
      candidate = int'(osc_last) + step;
      if (candidate >= RANKS) candidate -= RANKS;
      if (osc_todo[candidate]) begin
        osc_pick = RANKS'(1) << candidate;
        osc_pick_rank = RANK_W'(candidate);
      end
    end
  end

  assign activity = pi_busy || osc_busy || job_valid || job.busy || present;

  // control
  always_comb begin
    next_state = state;
    vote_clear = 1'b0;
    vote_job = 1'b0;
    pi_start = 1'b0;
    pi_init = 1'b0;
    pi_rate_clear = 1'b0;
    pi_rate_hold = 1'b0;
    pi_settle = 1'b0;
    pi_sum_clear = 1'b0;
    pi_check = 1'b0;
    pi_limit = 1'b0;
    osc_start = 1'b0;
    osc_store = 1'b0;
    osc_rank = pending_rank;
    settle_done = 1'b0;
    settle_result = 1'b0;

    unique case (state)
      ST_IDLE: begin
        if (ctl.baseline) begin
          next_state = ST_BASELINE;
          osc_start  = 1'b1;
          osc_store  = 1'b1;
          osc_rank   = ctl.baseline_rank;
        end else if (ctl.settle_start) begin
          next_state = ST_INIT;
          vote_clear = 1'b1;
          pi_start = 1'b1;
          pi_init = 1'b1;
          pi_rate_clear = !initialised;
        end else if (ctl.track) begin
          // tracking without settle starts the loop from the active codes
          next_state = ST_TRACK;
          vote_clear = !handed;
          pi_start = !handed;
          pi_init = !handed;
          pi_rate_clear = !handed;
        end
      end

      ST_BASELINE: begin
        if (!osc_busy) next_state = ST_IDLE;
      end

      ST_INIT: begin
        if (!pi_busy) next_state = ST_ROUND;
      end

      // passes of reads to every enabled rank until each has its reads for the round
      ST_ROUND: begin
        next_state = ST_VOTES;
        vote_clear = 1'b1;
        vote_job   = 1'b1;
      end

      ST_REPASS: begin
        next_state = ST_VOTES;
        vote_job   = 1'b1;
      end

      ST_VOTES: begin
        if (job.done) begin
          if (pending != '0) vote_job = 1'b1;
          else if (round_reads < reads_goal) next_state = ST_REPASS;
          else next_state = ST_DRAIN;
        end
      end

      ST_DRAIN: begin
        if (drained && (gap == '0)) begin
          pi_start = 1'b1;
          if (round < round_limit) begin
            next_state = ST_PASS;
            pi_settle = 1'b1;
            pi_sum_clear = round == round_limit - check_rounds;
            pi_check = round == round_limit - 8'd1;
            // The rate learns only once the phase has been acquired, and from 0.
            // A restart's rate carries the phase through the held rounds but is
            // not handed on, because short rounds could not learn it away.
            pi_rate_hold = holding;
            pi_rate_clear = relearn;
          end else begin
            // The reads after the rounds feed a pass of tracking rules, so the
            // hand-off targets rest on a measurement one window old.
            next_state = ST_TAIL;
          end
        end
      end

      ST_PASS: begin
        if (!pi_busy && !present) next_state = ST_WINDOW;
      end

      // Busy is low here, so the sequencer applies the codes under training
      // rules. The oscillator is read only after the read rounds, because its
      // counts arrive through the first lane of each group.
      ST_WINDOW: begin
        if ((gap == '0) && !code.dirty_any) begin
          if ((round < round_limit) || (osc_ranks == '0)) next_state = ST_ROUND;
          else next_state = ST_SETTLE_OSC;
        end
      end

      // fresh read targets for each oscillator window, from reads of their own
      ST_TAIL: begin
        if (!pi_busy && !present && (gap == '0)) next_state = ST_OSC_WINDOW;
      end

      // two measurements of every rank with a baseline, each applied in a window
      ST_SETTLE_OSC: begin
        if (!osc_busy && !present && (gap == '0)) begin
          if (pending != '0) begin
            osc_start = 1'b1;
            osc_rank  = pending_rank;
          end else begin
            next_state = ST_ROUND;
          end
        end
      end

      ST_OSC_WINDOW: begin
        if ((gap == '0) && !code.dirty_any) begin
          if (!osc_second && (osc_ranks != '0)) begin
            next_state = ST_SETTLE_OSC;
          end else begin
            next_state = ST_IDLE;
            settle_done = 1'b1;
            settle_result = settle_ok;
          end
        end
      end

      ST_TRACK: begin
        if (!ctl.track) begin
          next_state = ST_STOP;
        end else begin
          if (pass_due && !pi_busy) begin
            pi_start = 1'b1;
            pi_limit = 1'b1;
          end
          if ((osc_todo != '0) && !osc_busy) begin
            osc_start = 1'b1;
            osc_rank  = osc_pick_rank;
          end
        end
      end

      ST_STOP: begin
        if (!activity && (gap == '0) && cres.idle) next_state = ST_IDLE;
      end

      default: next_state = ST_IDLE;
    endcase

    // an abort from the sequencer ends settle without a result
    if (ctl.settle_abort && (mode == MODE_SETTLE) && (state != ST_IDLE) && (state != ST_STOP)) begin
      next_state = ST_STOP;
      vote_job = 1'b0;
      pi_start = 1'b0;
      osc_start = 1'b0;
      settle_done = 1'b0;
    end
  end

  assign pi_stop  = state == ST_STOP;
  assign restart  = pi_init && initialised;
  assign osc_stop = state == ST_STOP;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      mode <= MODE_IDLE;
      pending <= '0;
      osc_second <= 1'b0;
      round <= '0;
      round_reads <= '0;
      settle_ok <= 1'b0;
      holding <= 1'b0;
      relearn <= 1'b0;
      initialised <= 1'b0;
      handed <= 1'b0;
      drained <= 1'b0;
      gap <= '0;
      aborting <= 1'b0;
    end else begin
      state <= next_state;

      if (next_state != state) gap <= LAG;
      else if (gap != '0) gap <= gap - 3'd1;

      if (state == ST_IDLE) begin
        if (ctl.baseline) mode <= MODE_BASELINE;
        else if (ctl.settle_start) mode <= MODE_SETTLE;
        else if (ctl.track) mode <= MODE_TRACK;
      end else if (next_state == ST_IDLE) begin
        mode <= MODE_IDLE;
      end

      if ((state == ST_IDLE) && ctl.settle_start) begin
        round <= '0;
      end else if ((state == ST_PASS) && (next_state == ST_WINDOW)) begin
        round <= round + 8'd1;
      end

      // a round lasts far longer than the clock that these flags lag it by
      holding <= round < (round_limit >> 2);
      relearn <= round == (round_limit >> 2);

      // an initialisation after an earlier one since the program start is a restart
      if (cfg.start) initialised <= 1'b0;
      else if (pi_init) initialised <= 1'b1;

      // the loop state that settle hands over, which a new program discards
      if (cfg.start) handed <= 1'b0;
      else if (settle_done) handed <= 1'b1;
      else if ((state == ST_IDLE) && (ctl.track || ctl.settle_start || ctl.baseline)) handed <= 1'b0;

      // reads of the current round per rank, a pass of none counts as one
      if (state == ST_ROUND) begin
        round_reads <= READS_W'(cfg.n_reads) + READS_W'(cfg.n_reads == '0);
      end else if ((state == ST_REPASS) && (round_reads < reads_goal)) begin
        round_reads <= round_reads + READS_W'(cfg.n_reads) + READS_W'(cfg.n_reads == '0);
      end

      // ranks of the current vote round or measurement set
      if (vote_job || osc_start) begin
        pending <= pending_next;
      end else if ((next_state == ST_ROUND) || (next_state == ST_REPASS)) begin
        pending <= RANKS'(cfg.rank_en);
      end else if ((next_state == ST_SETTLE_OSC) && (state != ST_SETTLE_OSC)) begin
        pending <= osc_ranks;
      end

      if ((state == ST_WINDOW) && (next_state != ST_WINDOW) && (round >= round_limit)) begin
        settle_ok <= !pi_over;
        osc_second <= 1'b0;
      end else if ((state == ST_OSC_WINDOW) && (next_state == ST_SETTLE_OSC)) begin
        osc_second <= 1'b1;
      end

      if (settle_done) settle_ok <= settle_result;

      if (state != ST_DRAIN) begin
        drained <= 1'b0;
      end else if (!drained && (gap == '0) && cres.idle) begin
        drained <= 1'b1;
        gap <= VOTE_LAG;
      end

      aborting <= (next_state == ST_STOP) && stop_abort;
    end
  end

  // tracking timers, a value of 0 turns the loop off
  assign pass_due = (cfg.trk_interval != '0) && (interval_count == cfg.trk_interval);

  // The interval runs from hand-off, then from the start of the previous pass,
  // which waits for its writes. The count is 0 in the first tracking cycle and
  // 1 in the cycle after a pass starts.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      interval_count <= '0;
      period_count <= '0;
      osc_todo <= '0;
      osc_last <= RANK_W'(RANKS - 1);
    end else if (state != ST_TRACK) begin
      osc_last <= RANK_W'(RANKS - 1);
      interval_count <= '0;
      period_count <= '0;
      osc_todo <= (next_state == ST_TRACK) && (cfg.trk_osc_period != '0) ?
          RANKS'(cfg.rank_en) & baseline_valid : '0;
    end else begin
      if (pi_start) begin
        interval_count <= 16'd1;
      end else if (interval_count != cfg.trk_interval) begin
        interval_count <= interval_count + 16'd1;
      end

      if ((cfg.trk_osc_period == '0) || (period_count == cfg.trk_osc_period - 16'd1)) begin
        period_count <= '0;
      end else begin
        period_count <= period_count + 16'd1;
      end
      // a set that overruns its period keeps its pending ranks and is topped up
      if ((cfg.trk_osc_period != '0) && (period_count == cfg.trk_osc_period - 16'd1)) begin
        osc_todo <= (osc_todo & ~(osc_start ? osc_pick : '0)) | (RANKS'(cfg.rank_en) & baseline_valid);
      end else if (osc_start) begin
        osc_todo <= osc_todo & ~osc_pick;
      end
      if (osc_start) osc_last <= osc_pick_rank;
    end
  end

  // job port, a request is held until accepted
  assign stop_abort = (state == ST_STOP) ? aborting : (state != ST_TRACK);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
      job_stop <= 1'b0;
      job_kind <= JOB_TABLE;
      job_rank <= '0;
      job_tbl_start <= '0;
      job_tbl_count <= '0;
      job_count <= '0;
    end else begin
      if (vote_job || osc_job_req) begin
        job_valid <= 1'b1;
        job_kind <= vote_job ? JOB_VOTE : JOB_TABLE;
        job_rank <= vote_job ? pending_rank : osc_job_rank;
        job_tbl_start <= vote_job ? '0 : osc_job_start;
        job_tbl_count <= vote_job ? '0 : osc_job_count;
        job_count <= vote_job ? 6'(cfg.n_reads) : '0;
      end else if (job.ready) begin
        job_valid <= 1'b0;
      end

      // ending tracking lets the job in progress finish, an abort stops it
      job_stop <= (next_state == ST_STOP) && stop_abort && (job_valid || job.busy);
    end
  end

  assign job.valid = job_valid;
  assign job.kind = job_kind;
  assign job.rank = job_rank;
  assign job.tbl_start = job_tbl_start;
  assign job.tbl_count = job_tbl_count;
  assign job.restart = 1'b0;
  assign job.count = job_count;
  assign job.stop = job_stop;

  // shadow writes, read codes before write codes
  // A write that has been presented stays until it is taken, also while the
  // rest of the queued results are being dropped.
  assign discard = state == ST_STOP;
  assign pick_osc = hold ? hold_osc : !pi_valid;
  assign present = hold || (!discard && (pi_valid || osc_valid));
  assign pi_pop = (present && shw.ready && !pick_osc) || (discard && !hold && pi_valid);
  assign osc_pop = (present && shw.ready && pick_osc) || (discard && !hold && osc_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold <= 1'b0;
      hold_osc <= 1'b0;
    end else begin
      hold <= present && !shw.ready;
      hold_osc <= pick_osc;
    end
  end

  assign shw.valid = present;
  assign shw.kind  = pick_osc ? CODE_WR : CODE_RD;
  assign shw.rank  = pick_osc ? osc_out_rank : pi_rank;
  assign shw.group = pick_osc ? osc_group : pi_group;
  assign shw.mask  = '1;
  assign shw.value = pick_osc ? osc_value : pi_value;
  assign shw.limit = pick_osc ? (mode == MODE_TRACK) : pi_out_limit;

  // handshake and status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else begin
      busy <= (next_state inside {ST_BASELINE, ST_INIT, ST_SETTLE_OSC, ST_ROUND, ST_REPASS, ST_VOTES,
                                  ST_DRAIN, ST_PASS, ST_TAIL, ST_STOP}) ||
          ((next_state == ST_TRACK) && activity);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      ok_q   <= 1'b0;
      status <= '0;
    end else begin
      done_q <= settle_done;
      ok_q   <= settle_result;
      status <= {first_count, round, 4'(baseline_valid), osc_rejected, settle_ok, mode};
    end
  end

  assign ctl.busy = busy;
  assign ctl.settle_done = done_q;
  assign ctl.settle_ok = ok_q;
  assign evt.trk_status = status;
  assign evt.ev_osc_reject = reject_q;

  // rejected counts, sticky until the next program start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      osc_rejected <= 1'b0;
      reject_q <= 1'b0;
    end else begin
      reject_q <= osc_reject;
      if (cfg.start) osc_rejected <= 1'b0;
      else if (osc_reject) osc_rejected <= 1'b1;
    end
  end

  // Settle rounds have fewer reads than a tracking interval, so they fill
  // smaller collections.
  always_ff @(posedge clk) begin
    if (!rst_n) in_rounds <= 1'b0;
    else if (next_state == ST_ROUND) in_rounds <= 1'b1;
    else if ((state == ST_WINDOW) && (next_state != ST_WINDOW)) in_rounds <= 1'b0;
    else if (state == ST_IDLE) in_rounds <= 1'b0;
  end

  // The configuration registers refuse writes while a step runs or tracking
  // is on, so a copy of the loop settings one clock late is exact. It keeps
  // the port's input delay off the loop arithmetic.
  always_ff @(posedge clk) begin
    kp_shift_q     <= cfg.trk_kp_shift;
    kr_shift_q     <= cfg.trk_kr_shift;
    ki_shift_q     <= cfg.trk_ki_shift;
    trk_votes_q    <= cfg.trk_votes;
    settle_votes_q <= cfg.settle_votes;
    det_gain_q     <= cfg.trk_det_gain;
    dir_min_q      <= cfg.trk_dir_min;
    settle_check_q <= cfg.settle_check;
    settle_bound_q <= cfg.settle_bound;
    wr_gain_q      <= cfg.trk_wr_gain;
    lead_q         <= cfg.trk_lead;
    osc_bound_q    <= cfg.trk_osc_bound;
  end

  assign votes = in_rounds ? settle_votes_q : trk_votes_q;

  // lanes that the last read eye failed, from its result writes
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      lane_failed <= '0;
    end else if (evt.res_we && !evt.res_kind) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          if ((evt.res_rank == RANK_W'(r)) && (evt.res_lane == 8'(l))) begin
            lane_failed[r][l] <= evt.res_data[29:27] == 3'(LRES_FAILED);
          end
        end
      end
    end
  end

  // A read target is applied anywhere up to an interval after its pass, so it
  // aims half an interval beyond the lead. The target of a settle round that
  // holds the rates is read in the next round, which comes about as long
  // after its pass as this pass came after the last one, so it aims no
  // further than that.
  assign read_lead_sum = {1'b0, lead_q} + 17'(cfg.trk_interval >> 1);

  always_ff @(posedge clk) begin
    if (!rst_n) track_lead <= '0;
    else track_lead <= read_lead_sum[16] ? '1 : read_lead_sum[15:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) read_lead <= '0;
    else if (in_rounds && holding && (pass_elapsed < track_lead)) read_lead <= pass_elapsed;
    else read_lead <= track_lead;
  end

  // clocks between the starts of successive passes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_clock   <= '0;
      pass_elapsed <= '0;
      pass_time    <= '0;
    end else if (pi_start) begin
      pass_clock   <= 16'd1;
      pass_elapsed <= pass_clock;
      pass_time    <= vote_clock;
    end else if (pass_clock != '1) begin
      pass_clock <= pass_clock + 16'd1;
    end
  end

  gly_trk_vote #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W),
      .VOTE_W(VOTE_W)
  ) u_vote (
      .clk(clk),
      .rst_n(rst_n),
      .rd_dq(rd_dq),
      .rd_edge(rd_edge),
      .rd_valid(rd_valid),
      .rd_rank(rd_rank),
      .code_rd(code.rd),
      .votes(votes),
      .clear(vote_clear),
      .take(take),
      .take_rank(take_rank),
      .take_group(take_group),
      .take_diff(take_diff),
      .take_total(take_total),
      .take_half(take_half),
      .take_code(take_code),
      .clock(vote_clock)
  );

  gly_trk_pi #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W),
      .VOTE_W(VOTE_W)
  ) u_pi (
      .clk(clk),
      .rst_n(rst_n),
      .start(pi_start),
      .init(pi_init),
      .rate_clear(pi_rate_clear),
      .rate_hold(pi_rate_hold),
      .settle(pi_settle),
      .sum_clear(pi_sum_clear),
      .check(pi_check),
      .limit(pi_limit),
      .rank_mask(RANKS'(cfg.rank_en)),
      .stop(pi_stop),
      .kp_shift(kp_shift_q),
      .kr_shift(kr_shift_q),
      .votes(votes),
      .det_gain(det_gain_q),
      .dir_min(dir_min_q),
      .check_shift(settle_check_q),
      .bound(settle_bound_q),
      .lead(read_lead),
      .elapsed(pass_elapsed),
      .pass_time(pass_time),
      .busy(pi_busy),
      .over(pi_over),
      .take(take),
      .take_rank(take_rank),
      .take_group(take_group),
      .take_diff(take_diff),
      .take_total(take_total),
      .take_half(take_half),
      .take_code(take_code),
      .failed(lane_failed),
      .out_valid(pi_valid),
      .out_rank(pi_rank),
      .out_group(pi_group),
      .out_value(pi_value),
      .out_limit(pi_out_limit),
      .out_pop(pi_pop)
  );

  // settle windows time the lead of settle write targets
  assign osc_settle = mode == MODE_SETTLE;
  assign osc_window_end = ((state == ST_WINDOW) || (state == ST_OSC_WINDOW)) && (next_state != state);

  gly_trk_osc #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) u_osc (
      .clk(clk),
      .rst_n(rst_n),
      .start(osc_start),
      .store(osc_store),
      .start_rank(osc_rank),
      .stop(osc_stop),
      .abort(aborting),
      .restart(restart),
      .settle(osc_settle),
      .window_end(osc_window_end),
      .busy(osc_busy),
      .baseline_valid(baseline_valid),
      .first_count(first_count),
      .reject(osc_reject),
      .start_idx(cfg.trk_osc_start_idx),
      .start_cnt(cfg.trk_osc_start_cnt),
      .read_idx(cfg.trk_osc_read_idx),
      .read_cnt(cfg.trk_osc_read_cnt),
      .wait_clks(cfg.trk_osc_wait),
      .gain(wr_gain_q),
      .lead(lead_q),
      .bound(osc_bound_q),
      .rate_shift(ki_shift_q),
      .job_req(osc_job_req),
      .job_rank(osc_job_rank),
      .job_tbl_start(osc_job_start),
      .job_tbl_count(osc_job_count),
      .job_done(job.done),
      .mrr_valid(cres.mrr_valid),
      .mrr_slot(cres.mrr_slot),
      .mrr_rank(cres.mrr_rank),
      .mrr_data(cres.mrr_data),
      .reads_idle(cres.idle),
      .code_wr(code.wr),
      .out_valid(osc_valid),
      .out_rank(osc_out_rank),
      .out_group(osc_group),
      .out_value(osc_value),
      .out_pop(osc_pop)
  );

endmodule
