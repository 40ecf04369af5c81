interface gly_evt_if #(
  parameter int RANKS = 2,
  parameter int GROUPS = 20
);
  import gly_pkg::*;

  // sequencer state and events
  logic busy;
  logic tracking;
  logic stuck;
  logic [PROG_IDX_W-1:0] prog_idx;
  logic [RANK_W-1:0] cur_rank;
  step_type_e cur_step;
  logic step_end;
  step_status_e step_status;
  logic prog_end;
  logic ev_item_fail;
  logic ev_step_fail;
  logic ev_timeout;
  logic ev_aborted;
  logic ev_stuck;
  logic [31:0] fail_info;
  logic grp_fail_we;
  logic [RANK_W-1:0] grp_fail_rank;
  logic [4:0] grp_fail_group;

  // latency result
  logic lat_we;
  logic [RANK_W-1:0] lat_rank;
  logic [LAT_W-1:0] lat_value;

  // per-lane results memory
  logic res_we;
  logic [RANK_W-1:0] res_rank;
  logic res_kind;
  logic [7:0] res_lane;
  logic [31:0] res_data;

  // narrowest-eye map memory
  logic map_we;
  logic [RANK_W-1:0] map_rank;
  logic [4:0] map_group;
  logic [VPT_W-1:0] map_point;
  logic [15:0] map_data;

  // update engine
  logic dirty;
  logic win_active;
  logic ev_ack_drop;
  logic ev_clamp;
  logic ev_apply_done;

  // mode-register read captures
  logic [RANKS-1:0][GROUPS-1:0][15:0] mrr_value;

  // tracking
  logic [31:0] trk_status;
  logic ev_osc_reject;

  modport seq(
      output busy, tracking, stuck, prog_idx, cur_rank, cur_step, step_end, step_status,
      output prog_end, ev_item_fail, ev_step_fail, ev_timeout, ev_aborted, ev_stuck, fail_info,
      output grp_fail_we, grp_fail_rank, grp_fail_group
  );
  modport eye(output res_we, res_rank, res_kind, res_lane, res_data,
              output map_we, map_rank, map_group, map_point, map_data);
  modport upd(output dirty, win_active, ev_ack_drop, ev_clamp, ev_apply_done);
  modport cmp(output lat_we, lat_rank, lat_value, mrr_value);
  modport trk(output trk_status, ev_osc_reject, input res_we, res_rank, res_kind, res_lane, res_data);
  modport regs(
      input busy, tracking, stuck, prog_idx, cur_rank, cur_step, step_end, step_status,
      input prog_end, ev_item_fail, ev_step_fail, ev_timeout, ev_aborted, ev_stuck, fail_info,
      input grp_fail_we, grp_fail_rank, grp_fail_group,
      input lat_we, lat_rank, lat_value,
      input res_we, res_rank, res_kind, res_lane, res_data,
      input map_we, map_rank, map_group, map_point, map_data,
      input dirty, win_active, ev_ack_drop, ev_clamp, ev_apply_done, mrr_value, trk_status,
      input ev_osc_reject
  );

endinterface
