module gly_eye
  import gly_pkg::*;
#(
    parameter int RANKS = 2,
    parameter int GROUPS = 20,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 6,
    localparam int LANES = GROUPS * GROUP_BITS,
    localparam int CODE_W = COARSE_W + FINE_W
) (
    input logic clk,
    input logic rst_n,
    gly_cfg_if.unit cfg,
    gly_step_if.engine step,
    gly_cres_if.user cres,
    gly_code_if.user code,
    gly_shw_if.src shw,
    gly_evt_if.eye evt
);

  localparam int WIDTH_W = CODE_W + 1;
  localparam int SHW_W = RE_COARSE_W + FINE_W + 2;
  localparam int SLOT_W = $clog2(GROUP_BITS);
  localparam logic [CODE_W-1:0] CODE_MAX = '1;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam logic [GROUP_W-1:0] GROUP_LAST = GROUP_W'(GROUPS - 1);
  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(GROUP_BITS - 1);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_READY,
    ST_FILL,
    ST_TRAFFIC,
    ST_EVALUATE,
    ST_DECIDE,
    ST_CLOSE,
    ST_JOIN,
    ST_GROUP,
    ST_CHOOSE,
    ST_TAKE,
    ST_FINAL,
    ST_RESTORE
  } state_e;

  state_e state;

  // step context
  logic write_eye;
  logic [RANK_W-1:0] rank;
  logic snapshot_held;
  logic nominal;
  logic [VPT_W-1:0] nominal_point;
  logic [VPT_W:0] point_count;
  logic [VPT_W-1:0] point;
  logic [VPT_W-1:0] distance;
  logic [VPT_W-1:0] walk_index;
  logic [VREF_W-1:0] point_vref;
  logic [CODE_W-1:0] sweep_code;
  logic sweep_last;
  logic vref_pending;
  logic finishing;
  logic [VPT_W-1:0] next_point;
  logic any_failed;
  logic busy_hold;
  logic [PASS_W-1:0] majority;
  logic [GROUPS-1:0][VREF_W-1:0] snapshot_vref;

  // lanes
  logic [LANES-1:0][CODE_W-1:0] lane_snapshot;
  logic [GROUPS-1:0][GROUP_BITS-1:0][CODE_W-1:0] shadow_code;
  logic [LANES-1:0] finished;
  logic [LANES-1:0] live;
  logic [LANES-1:0][WIDTH_W-1:0] width;
  logic [GROUPS-1:0][GROUP_BITS-1:0][31:0] result;
  logic [GROUPS-1:0] take;
  logic [GROUPS-1:0] group_open;
  logic [GROUPS-1:0] group_live;
  logic [GROUPS-1:0][VREF_W-1:0] chosen_vref;
  logic map_busy;

  logic step_start;
  logic pass_valid;
  logic count_clear;
  logic evaluate;
  logic close;
  logic join_stage;
  logic walk_update;
  logic side_switch;
  logic point_start;
  logic final_codes;
  logic restore;

  // shadow writer
  logic writer_vref;
  logic [GROUP_W-1:0] writer_group;
  logic writer_halt;
  logic writer_start;
  logic writer_start_vref;
  logic writer_accept;
  logic writer_last;
  logic writer_finish;
  logic writer_next;
  logic [GROUP_W-1:0] load_group;
  logic load_vref;
  logic [GROUP_BITS-1:0][CODE_W-1:0] load_codes;
  logic [VREF_W-1:0] load_vref_code;

  // result writer
  logic results_active;
  logic [GROUP_W-1:0] results_group;
  logic [SLOT_W-1:0] results_slot;
  logic slice_valid;
  logic [7:0] slice_lane;
  logic [GROUP_BITS-1:0][31:0] slice;

  logic abort_now;
  logic up_valid;
  logic [VPT_W:0] up_point;

  assign step_start = (state == ST_IDLE) && step.start;
  assign pass_valid = (state == ST_TRAFFIC) && cres.pass_valid && (cres.pass_rank == rank);
  assign evaluate = state == ST_EVALUATE;
  assign close = state == ST_CLOSE;
  assign join_stage = state == ST_JOIN;
  assign walk_update = state == ST_GROUP;
  assign point_start = (state == ST_TAKE) && !finishing;
  assign side_switch = point == '0;
  assign abort_now = step.abort && (state != ST_IDLE) && (state != ST_RESTORE);
  assign count_clear = (state == ST_READY) && step.pos_req;

  // majority threshold, a zero pass count counts as one pass
  assign majority = (cfg.passes == '0) ? '0 : cfg.passes >> 1;

  // step snapshot
  always_comb begin
    lane_snapshot = '0;
    for (int r = 0; r < RANKS; r++) begin
      if (step.rank == RANK_W'(r)) begin
        lane_snapshot = (step.kind == STEP_WRITE_EYE) ? code.wr[r] : code.rd[r];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snapshot_vref <= '0;
    end else if (step_start) begin
      for (int r = 0; r < RANKS; r++) begin
        if (step.rank == RANK_W'(r)) begin
          snapshot_vref <= code.vref[r];
        end
      end
    end
  end

  // walk order, n-1 down to 0 and then n+1 upward
  assign up_point = (point <= nominal_point) ? {1'b0, nominal_point} + 1'b1 : {1'b0, point} + 1'b1;
  assign up_valid = up_point < point_count;

  // step sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      write_eye <= 1'b0;
      rank <= '0;
      snapshot_held <= 1'b0;
      nominal <= 1'b0;
      nominal_point <= '0;
      point_count <= '0;
      point <= '0;
      distance <= '0;
      walk_index <= '0;
      point_vref <= '0;
      sweep_code <= '0;
      sweep_last <= 1'b0;
      vref_pending <= 1'b0;
      finishing <= 1'b0;
      next_point <= '0;
      any_failed <= 1'b0;
      busy_hold <= 1'b0;
      final_codes <= 1'b0;
      restore <= 1'b0;
      writer_halt <= 1'b0;
      step.pos_ready <= 1'b0;
      step.done <= 1'b0;
      step.status <= SST_NONE;
    end else begin
      step.pos_ready <= 1'b0;
      step.done <= 1'b0;

      // the presented shadow write is finished before the snapshot goes back
      if (abort_now) begin
        state <= ST_RESTORE;
        writer_halt <= 1'b1;
        busy_hold <= 1'b0;
        final_codes <= 1'b0;
        restore <= 1'b1;
      end else begin
        case (state)
          ST_IDLE: begin
            if (step.start) begin
              state <= ST_READY;
              write_eye <= step.kind == STEP_WRITE_EYE;
              rank <= step.rank;
              snapshot_held <= 1'b1;
              nominal <= 1'b1;
              nominal_point <= cfg.vref_nominal;
              point_count <= cfg.vref_count;
              point <= cfg.vref_nominal;
              distance <= '0;
              walk_index <= '0;
              point_vref <= cfg.vref_list[cfg.vref_nominal];
              sweep_code <= '0;
              vref_pending <= step.kind != STEP_WRITE_EYE;
              finishing <= 1'b0;
              any_failed <= 1'b0;
              busy_hold <= 1'b0;
              final_codes <= 1'b0;
              restore <= 1'b0;
              writer_halt <= 1'b0;
            end else if (step.abort) begin
              // an abort that crosses the done pulse restores the last step once more
              state <= ST_RESTORE;
              writer_halt <= 1'b1;
              restore <= 1'b1;
            end
          end

          ST_READY: begin
            if (step.pos_req) begin
              state <= finishing ? ST_FINAL : ST_FILL;
            end
          end

          ST_FILL: begin
            if (writer_finish) begin
              state <= ST_TRAFFIC;
              vref_pending <= 1'b0;
              step.pos_ready <= 1'b1;
            end
          end

          ST_TRAFFIC: begin
            if (cres.pass_valid) begin
              busy_hold <= 1'b1;
              if (cres.pass_job_last) begin
                state <= ST_EVALUATE;
              end
            end
          end

          ST_EVALUATE: begin
            state <= ST_DECIDE;
            if (nominal) begin
              sweep_last <= sweep_code == CODE_MAX;
              sweep_code <= sweep_code + 1'b1;
            end
          end

          ST_DECIDE: begin
            if (nominal ? sweep_last : &finished) begin
              state <= ST_CLOSE;
            end else begin
              state <= ST_READY;
              busy_hold <= 1'b0;
            end
          end

          ST_CLOSE: begin
            state <= ST_JOIN;
          end

          ST_JOIN: begin
            state <= ST_GROUP;
          end

          // lane liveness is settled from here on
          ST_GROUP: begin
            state <= ST_CHOOSE;
            any_failed <= !(&live);
            if (write_eye) begin
              finishing <= 1'b1;
            end else if ((point <= nominal_point) && (point != '0)) begin
              next_point <= point - 1'b1;
            end else if (up_valid) begin
              next_point <= up_point[VPT_W-1:0];
            end else begin
              finishing <= 1'b1;
            end
          end

          ST_CHOOSE: begin
            state <= ST_TAKE;
          end

          ST_TAKE: begin
            state <= ST_READY;
            busy_hold <= 1'b0;
            nominal <= 1'b0;
            final_codes <= finishing;
            if (!finishing) begin
              point <= next_point;
              point_vref <= cfg.vref_list[next_point];
              distance <= (next_point > nominal_point) ? next_point - nominal_point :
                  nominal_point - next_point;
              walk_index <= walk_index + 1'b1;
              vref_pending <= 1'b1;
            end
          end

          ST_FINAL: begin
            if (writer_finish) begin
              final_codes <= 1'b0;
            end
            if (!final_codes && !results_active && !slice_valid && !evt.res_we && !map_busy) begin
              state <= ST_IDLE;
              step.done <= 1'b1;
              step.status <= any_failed ? SST_ITEM_FAIL : SST_OK;
            end
          end

          ST_RESTORE: begin
            if (writer_halt && !shw.valid) begin
              writer_halt <= 1'b0;
            end else if (!writer_halt && !shw.valid && !map_busy) begin
              state <= ST_IDLE;
              restore <= 1'b0;
              step.done <= 1'b1;
              step.status <= SST_ABORTED;
            end
          end

          default: state <= ST_IDLE;
        endcase
      end
    end
  end

  assign writer_last   = !writer_vref && (writer_group == GROUP_LAST);
  assign writer_finish = writer_accept && writer_last;
  assign writer_next   = writer_accept && !writer_last && !writer_halt && !abort_now;

  // the first item is loaded in the request cycle, so a fill costs one cycle per item
  always_comb begin
    writer_start = 1'b0;
    writer_start_vref = 1'b0;
    if (state == ST_READY && step.pos_req && !step.abort) begin
      writer_start = 1'b1;
      writer_start_vref = finishing ? !write_eye : vref_pending;
    end else if (state == ST_RESTORE && writer_halt && !shw.valid && snapshot_held) begin
      writer_start = 1'b1;
      writer_start_vref = !write_eye;
    end
  end

  // lanes
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    gly_eye_lane #(
        .CODE_W(CODE_W)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .step_start(step_start),
        .snapshot(lane_snapshot[l]),
        .nominal(nominal),
        .sweep_code(sweep_code),
        .pass_valid(pass_valid),
        .pass_err(cres.pass_err[l]),
        .err_thresh(cfg.err_thresh),
        .count_clear(count_clear),
        .majority(majority),
        .evaluate(evaluate),
        .close(close),
        .join_stage(join_stage),
        .group_open(group_open[l/GROUP_BITS]),
        .walk_update(walk_update),
        .side_switch(side_switch),
        .take(take[l/GROUP_BITS]),
        .point_start(point_start),
        .final_codes(final_codes),
        .restore(restore),
        .shadow_code(shadow_code[l/GROUP_BITS][l%GROUP_BITS]),
        .finished(finished[l]),
        .live(live[l]),
        .width(width[l]),
        .result(result[l/GROUP_BITS][l%GROUP_BITS])
    );
  end

  gly_eye_vref #(
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .CODE_W(CODE_W)
  ) u_vref (
      .clk(clk),
      .rst_n(rst_n),
      .step_start(step_start),
      .cancel(abort_now),
      .map_enable(!write_eye),
      .nominal(nominal),
      .last_point(finishing),
      .nominal_point(nominal_point),
      .point_count(point_count),
      .point(point),
      .walk_index(walk_index),
      .distance(distance),
      .point_vref(point_vref),
      .width(width),
      .live(live),
      .join_stage(join_stage),
      .group_stage(walk_update),
      .choose_stage(state == ST_CHOOSE),
      .group_open(group_open),
      .take(take),
      .group_live(group_live),
      .chosen_vref(chosen_vref),
      .map_busy(map_busy),
      .map_we(evt.map_we),
      .map_group(evt.map_group),
      .map_point(evt.map_point),
      .map_data(evt.map_data)
  );

  assign evt.map_rank  = rank;

  // shadow writer, Vref items first, then one code item per group
  assign writer_accept = shw.valid && shw.ready;

  always_comb begin
    load_vref  = writer_start_vref;
    load_group = '0;
    if (!writer_start) begin
      load_vref  = writer_vref && (writer_group != GROUP_LAST);
      load_group = (writer_group == GROUP_LAST) ? '0 : writer_group + 1'b1;
    end
  end

  always_comb begin
    load_codes = shadow_code[load_group];
    if (restore || (final_codes && !group_live[load_group])) begin
      load_vref_code = snapshot_vref[load_group];
    end else if (final_codes) begin
      load_vref_code = chosen_vref[load_group];
    end else begin
      load_vref_code = point_vref;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shw.valid <= 1'b0;
      shw.kind <= CODE_RD;
      shw.group <= '0;
      shw.mask <= '0;
      writer_vref <= 1'b0;
      writer_group <= '0;
    end else begin
      if (writer_start || writer_next) begin
        shw.valid <= 1'b1;
        shw.kind <= load_vref ? CODE_VREF : (write_eye ? CODE_WR : CODE_RD);
        shw.group <= 5'(load_group);
        shw.mask <= load_vref ? GROUP_BITS'(1) : '1;
        writer_vref <= load_vref;
        writer_group <= load_group;
      end else if (writer_accept) begin
        shw.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (writer_start || writer_next) begin
      for (int i = 0; i < GROUP_BITS; i++) begin
        shw.value[i] <= load_vref ? ((i == 0) ? SHW_W'(load_vref_code) : '0) :
            SHW_W'(load_codes[i]);
      end
    end
  end

  assign shw.rank = rank;
  assign shw.limit = 1'b0;

  // group failures, reported as each failed group gets its codes back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step.fail_valid <= 1'b0;
      step.fail_group <= '0;
    end else begin
      step.fail_valid <= 1'b0;
      if (state == ST_FINAL && writer_accept && !writer_vref) begin
        step.fail_valid <= !group_live[writer_group];
        step.fail_group <= 5'(writer_group);
      end
    end
  end

  // result writer, a group slice is loaded and then shifted out one lane per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      results_active <= 1'b0;
      results_group <= '0;
      results_slot <= '0;
      slice_valid <= 1'b0;
      slice_lane <= '0;
    end else begin
      slice_valid <= results_active && state == ST_FINAL;
      if (state == ST_READY && step.pos_req && !step.abort && finishing) begin
        results_active <= 1'b1;
        results_group <= '0;
        results_slot <= '0;
        slice_lane <= '0;
      end else if (state != ST_FINAL) begin
        results_active <= 1'b0;
      end else if (results_active) begin
        results_slot <= results_slot + 1'b1;
        slice_lane   <= 8'({results_group, results_slot});
        if (results_slot == SLOT_LAST) begin
          results_group <= results_group + 1'b1;
          if (results_group == GROUP_LAST) begin
            results_active <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (results_active && results_slot == '0) begin
      slice <= result[results_group];
    end else begin
      slice <= slice >> 32;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt.res_we   <= 1'b0;
      evt.res_lane <= '0;
      evt.res_data <= '0;
    end else begin
      evt.res_we   <= slice_valid;
      evt.res_lane <= slice_lane;
      evt.res_data <= slice[0];
    end
  end

  assign evt.res_rank = rank;
  assign evt.res_kind = write_eye;

  // interface outputs
  assign step.busy = busy_hold || pass_valid || (state inside {ST_EVALUATE, ST_DECIDE, ST_CLOSE,
                                                               ST_JOIN, ST_GROUP, ST_CHOOSE, ST_TAKE});
  assign step.pos_job = write_eye ? JOB_WRITE_READ : JOB_READ;

endmodule
