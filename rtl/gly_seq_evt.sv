module gly_seq_evt
  import gly_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           next_busy,
    input logic                           step_end_now,
    input step_status_e                   next_status,
    input logic                           enter_cleanup,
    input logic                           settle_fail,
    input logic                           eye_fail_valid,
    input logic          [           4:0] eye_fail_group,
    input logic                           lvl_fail_valid,
    input logic          [           4:0] lvl_fail_group,
    input logic          [           7:0] lat_arrived,
    input logic          [    RANK_W-1:0] cur_rank,
    input step_type_e                     cur_step,
    input logic          [PROG_IDX_W-1:0] prog_idx,
    input logic                           tracking,
    input logic                           stuck,
    input logic                           ev_stuck,
          gly_evt_if.seq                  evt
);

  logic busy;
  logic step_end;
  step_status_e step_status;
  logic prog_end;
  logic ev_item_fail;
  logic ev_step_fail;
  logic ev_timeout;
  logic ev_aborted;
  logic [31:0] fail_info;
  logic grp_fail_we;
  logic [RANK_W-1:0] grp_fail_rank;
  logic [4:0] grp_fail_group;
  logic [4:0] fail_group;

  function automatic logic [31:0] fail_word(input logic [7:0] item, input logic is_group,
                                            input logic [RANK_W-1:0] rank, input step_type_e step);
    return {16'd0, step, rank, 1'b0, is_group, item};
  endfunction

  assign fail_group = eye_fail_valid ? eye_fail_group : lvl_fail_group;

  // events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      step_end <= 1'b0;
      step_status <= SST_NONE;
      prog_end <= 1'b0;
      ev_item_fail <= 1'b0;
      ev_step_fail <= 1'b0;
      ev_timeout <= 1'b0;
      ev_aborted <= 1'b0;
      fail_info <= '0;
      grp_fail_we <= 1'b0;
      grp_fail_rank <= '0;
      grp_fail_group <= '0;
    end else begin
      busy <= next_busy;
      prog_end <= busy && !next_busy;

      step_end <= step_end_now;
      if (step_end_now) begin
        step_status <= next_status;
      end

      ev_item_fail <= (step_end_now && (next_status == SST_ITEM_FAIL)) || settle_fail;
      ev_step_fail <= step_end_now && (next_status == SST_STEP_FAIL);
      ev_timeout <= enter_cleanup && (next_status == SST_TIMEOUT);
      ev_aborted <= enter_cleanup && (next_status == SST_ABORTED);

      grp_fail_we <= eye_fail_valid || lvl_fail_valid;
      grp_fail_rank <= cur_rank;
      grp_fail_group <= fail_group;

      if (eye_fail_valid || lvl_fail_valid) begin
        fail_info <= fail_word(8'(fail_group), 1'b1, cur_rank, cur_step);
      end else if (step_end_now && (cur_step == STEP_LATENCY) && (next_status == SST_STEP_FAIL)) begin
        fail_info <= fail_word(lat_arrived, 1'b0, cur_rank, cur_step);
      end else if (step_end_now && !((next_status == SST_OK) || (next_status == SST_ITEM_FAIL))) begin
        fail_info <= fail_word(8'd0, 1'b0, cur_rank, cur_step);
      end else if (settle_fail) begin
        fail_info <= fail_word(8'd0, 1'b0, cur_rank, STEP_END);
      end
    end
  end

  assign evt.busy = busy;
  assign evt.tracking = tracking;
  assign evt.stuck = stuck;
  assign evt.prog_idx = prog_idx;
  assign evt.cur_rank = cur_rank;
  assign evt.cur_step = cur_step;
  assign evt.step_end = step_end;
  assign evt.step_status = step_status;
  assign evt.prog_end = prog_end;
  assign evt.ev_item_fail = ev_item_fail;
  assign evt.ev_step_fail = ev_step_fail;
  assign evt.ev_timeout = ev_timeout;
  assign evt.ev_aborted = ev_aborted;
  assign evt.ev_stuck = ev_stuck;
  assign evt.fail_info = fail_info;
  assign evt.grp_fail_we = grp_fail_we;
  assign evt.grp_fail_rank = grp_fail_rank;
  assign evt.grp_fail_group = grp_fail_group;

endmodule
