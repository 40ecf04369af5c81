module gly_chk_handshake
  import gly_pkg::*;
#(
  parameter int GROUPS = 20,
  parameter int GROUP_BITS = 4,
  parameter int FINE_W = 6,
  localparam int LANES = GROUPS * GROUP_BITS
) (
  input logic                              clk,
  input logic                              rst_n,
  input logic                              pready,
  input logic                              cmd_valid,
  input logic                              cmd_ready,
  input cmd_type_e                         cmd_type,
  input logic      [RANK_W-1:0]            cmd_rank,
  input logic      [BANK_W-1:0]            cmd_bank,
  input logic      [ ROW_W-1:0]            cmd_row,
  input logic      [ COL_W-1:0]            cmd_col,
  input logic      [ MRA_W-1:0]            cmd_mr_addr,
  input logic      [ MRD_W-1:0]            cmd_mr_data,
  input logic      [ LANES-1:0][BEATS-1:0] cmd_wdata,
  input logic                              phyupd_req,
  input logic      [       1:0]            phyupd_type,
  input logic                              phyupd_ack,
        gly_job_if                         job_seq,
        gly_job_if                         job_trk,
        gly_shw_if                         shw_seq,
        gly_shw_if                         shw_eye,
        gly_shw_if                         shw_lvl,
        gly_shw_if                         shw_trk,
        gly_shw_if                         shw_fw,
        gly_win_if                         win
);

  localparam int TRACKING = 1;
  localparam int JOB_W = $bits(job_kind_e) + RANK_W + 2 * TBL_IDX_W + 1 + 1 + 6;
  localparam int SHW_W = RE_COARSE_W + FINE_W + 2;
  localparam int SHW_PAYLOAD_W = $bits(code_kind_e) + RANK_W + 5 + GROUP_BITS * (1 + SHW_W);
  // power-on cycles before the reset outputs are judged, since the first
  // edges see the random initial state
  localparam int POWER_ON = 2;

  int   failures = 0;
  int   stalls = 0;

  logic cmd_valid_q;
  logic cmd_accepted_q;
  logic ack_low_seen;
  logic window_q;
  logic request_q;
  int   power_on = 0;

  logic new_command;
  logic accepted;

  always_ff @(posedge clk) begin
    cmd_valid_q <= rst_n && cmd_valid;
    cmd_accepted_q <= cmd_valid && cmd_ready;
    window_q <= phyupd_req && phyupd_ack;
    request_q <= phyupd_req;
    if (!rst_n || phyupd_req) ack_low_seen <= 1'b0;
    else if (!phyupd_ack) ack_low_seen <= 1'b1;
  end

  always @(posedge clk) begin
    if (power_on < POWER_ON) power_on <= power_on + 1;
    if (rst_n && cmd_valid && !cmd_ready) stalls <= stalls + 1;
  end

  assign accepted = cmd_valid && cmd_ready;
  assign new_command = cmd_valid && (!cmd_valid_q || cmd_accepted_q);

  // command port
  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_type
  ) && $stable(
      cmd_rank
  ) && $stable(
      cmd_bank
  ) && $stable(
      cmd_row
  ) && $stable(
      cmd_col
  ) && $stable(
      cmd_mr_addr
  ) && $stable(
      cmd_mr_data
  ))
  else begin
    failures++;
    $display("%t ERROR: chk_handshake: command changed or was withdrawn before it was accepted",
             $time);
  end

  a_wdata_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready && cmd_type == CMD_WR |=> $stable(
      cmd_wdata
  ))
  else begin
    failures++;
    $display("%t ERROR: chk_handshake: write data changed before the WR was accepted", $time);
  end

  a_no_accept_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) !(accepted && phyupd_ack))
  else begin
    failures++;
    $display("%t ERROR: chk_handshake: command accepted while phyupd_ack is 1", $time);
  end

  a_no_new_command_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      phyupd_req && phyupd_type != 2'(TRACKING) |-> !new_command)
  else begin
    failures++;
    $display("%t ERROR: chk_handshake: new command presented while a training window is requested",
             $time);
  end

  // update handshake
  a_request_rearm :
  assert property (@(posedge clk) disable iff (!rst_n) phyupd_req && !request_q |-> ack_low_seen)
  else begin
    failures++;
    $display("%t ERROR: chk_handshake: phyupd_req raised again before phyupd_ack was low", $time);
  end

  a_ack_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      phyupd_req && !phyupd_ack && window_q |=> !phyupd_req)
  else begin
    failures++;
    $display("%t ERROR: chk_handshake: phyupd_req still up a cycle after phyupd_ack dropped",
             $time);
  end

  a_type_held :
  assert property (@(posedge clk) disable iff (!rst_n) phyupd_req && request_q |-> $stable(
      phyupd_type
  ))
  else begin
    failures++;
    $display("%t ERROR: chk_handshake: phyupd_type changed while phyupd_req is up", $time);
  end

  a_win_kind_held :
  assert property (@(posedge clk) disable iff (!rst_n) win.req && $past(
      win.req
  ) |-> $stable(
      win.tracking
  ))
  else begin
    failures++;
    $display("%t ERROR: chk_handshake: window kind changed while the window is requested", $time);
  end

  // outputs in reset
  a_reset_quiet :
  assert property (@(posedge clk) power_on == POWER_ON && !rst_n |-> !cmd_valid && !phyupd_req && !pready)
  else begin
    failures++;
    $display("%t ERROR: chk_handshake: cmd_valid %0d phyupd_req %0d pready %0d while rst_n is 0",
             $time, cmd_valid, phyupd_req, pready);
  end

  // internal valid and ready links
  gly_chk_vr #(
    .WIDTH(JOB_W),
    .NAME ("job_seq")
  ) u_job_seq (
    .clk(clk),
    .rst_n(rst_n),
    .valid(job_seq.valid),
    .ready(job_seq.ready),
    .payload({
      job_seq.kind,
      job_seq.rank,
      job_seq.tbl_start,
      job_seq.tbl_count,
      job_seq.restart,
      job_seq.count
    })
  );

  gly_chk_vr #(
    .WIDTH(JOB_W),
    .NAME ("job_trk")
  ) u_job_trk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(job_trk.valid),
    .ready(job_trk.ready),
    .payload({
      job_trk.kind,
      job_trk.rank,
      job_trk.tbl_start,
      job_trk.tbl_count,
      job_trk.restart,
      job_trk.count
    })
  );

  gly_chk_vr #(
    .WIDTH(SHW_PAYLOAD_W),
    .NAME ("shw_seq")
  ) u_shw_seq (
    .clk(clk),
    .rst_n(rst_n),
    .valid(shw_seq.valid),
    .ready(shw_seq.ready),
    .payload({shw_seq.kind, shw_seq.rank, shw_seq.group, shw_seq.mask, shw_seq.value})
  );

  gly_chk_vr #(
    .WIDTH(SHW_PAYLOAD_W),
    .NAME ("shw_eye")
  ) u_shw_eye (
    .clk(clk),
    .rst_n(rst_n),
    .valid(shw_eye.valid),
    .ready(shw_eye.ready),
    .payload({shw_eye.kind, shw_eye.rank, shw_eye.group, shw_eye.mask, shw_eye.value})
  );

  gly_chk_vr #(
    .WIDTH(SHW_PAYLOAD_W),
    .NAME ("shw_lvl")
  ) u_shw_lvl (
    .clk(clk),
    .rst_n(rst_n),
    .valid(shw_lvl.valid),
    .ready(shw_lvl.ready),
    .payload({shw_lvl.kind, shw_lvl.rank, shw_lvl.group, shw_lvl.mask, shw_lvl.value})
  );

  gly_chk_vr #(
    .WIDTH(SHW_PAYLOAD_W),
    .NAME ("shw_trk")
  ) u_shw_trk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(shw_trk.valid),
    .ready(shw_trk.ready),
    .payload({shw_trk.kind, shw_trk.rank, shw_trk.group, shw_trk.mask, shw_trk.value})
  );

  gly_chk_vr #(
    .WIDTH(SHW_PAYLOAD_W),
    .NAME ("shw_fw")
  ) u_shw_fw (
    .clk(clk),
    .rst_n(rst_n),
    .valid(shw_fw.valid),
    .ready(shw_fw.ready),
    .payload({shw_fw.kind, shw_fw.rank, shw_fw.group, shw_fw.mask, shw_fw.value})
  );

  function automatic int link_failures();
    return u_job_seq.failures + u_job_trk.failures + u_shw_seq.failures + u_shw_eye.failures
        + u_shw_lvl.failures + u_shw_trk.failures + u_shw_fw.failures;
  endfunction

  c_cmd_stall :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready);

endmodule
