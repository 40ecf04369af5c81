module gly_seq_settle
  import gly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // control from the step sequencer
    input  logic prog_start,
    input  logic start,
    input  logic abort,
    input  logic settle_en,
    input  logic trk_en,
    output logic restart_req,
    output logic settle_begin,
    output logic settling,
    output logic done,
    output logic next_tracking,
    output logic settle_fail,

    // tracking unit and windows
    input  logic trk_busy,
    input  logic trk_settle_done,
    input  logic trk_settle_ok,
    input  logic reads_idle,
    input  logic dirty_any,
    input  logic win_busy,
    input  logic win_done,
    output logic trk_settle_start,
    output logic settle_req,
    output logic track,
    output logic win_tracking,
    output logic tracking
);

  localparam logic [1:0] LAG = 2'd2;

  typedef enum logic [1:0] {
    HO_IDLE,
    HO_SETTLE,
    HO_TRACK,
    HO_TRACK_DRAIN
  } handoff_e;

  handoff_e state;
  handoff_e next_state;
  logic next_settle_req;
  logic [1:0] gap;
  logic tracked;
  logic trk_en_q;
  logic restart;

  always_comb begin
    next_state = state;
    next_settle_req = settle_req;
    trk_settle_start = 1'b0;
    settle_fail = 1'b0;

    case (state)
      HO_IDLE: begin
        if (start) begin
          next_state = (settle_en || restart) ? HO_SETTLE : HO_TRACK;
          trk_settle_start = settle_en || restart;
        end
      end

      // settle of every enabled rank
      HO_SETTLE: begin
        if (trk_settle_done) begin
          next_state = trk_en ? HO_TRACK : HO_IDLE;
          next_settle_req = 1'b0;
          settle_fail = !trk_settle_ok;
        end else if (win_done || trk_busy || !reads_idle) begin
          next_settle_req = 1'b0;
        end else if (!settle_req && dirty_any && !trk_busy && reads_idle && !win_busy &&
                     (gap == '0)) begin
          next_settle_req = 1'b1;
        end
      end

      // tracking
      HO_TRACK: begin
        if (!trk_en) begin
          next_state = HO_TRACK_DRAIN;
        end
      end

      HO_TRACK_DRAIN: begin
        if ((gap == '0) && !trk_busy && !win_busy) begin
          if (restart && trk_en) begin
            next_state = HO_SETTLE;
            trk_settle_start = 1'b1;
          end else begin
            next_state = HO_IDLE;
          end
        end
      end

      default: begin
        next_state = HO_IDLE;
      end
    endcase

    if (abort) begin
      next_state = HO_IDLE;
      next_settle_req = 1'b0;
      trk_settle_start = 1'b0;
      settle_fail = 1'b0;
    end
  end

  assign settle_begin = trk_settle_start;
  assign settling = state == HO_SETTLE;
  assign done = (state != HO_IDLE) && (next_state == HO_IDLE) && !abort;
  assign next_tracking = (next_state == HO_TRACK) || (next_state == HO_TRACK_DRAIN);
  assign restart_req = restart && trk_en && (state == HO_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= HO_IDLE;
      gap <= '0;
      settle_req <= 1'b0;
      track <= 1'b0;
      win_tracking <= 1'b0;
      tracking <= 1'b0;
    end else begin
      state <= next_state;

      if (next_state != state) begin
        gap <= LAG;
      end else if (gap != '0) begin
        gap <= gap - 2'd1;
      end

      settle_req <= next_settle_req && (next_state == HO_SETTLE);
      track <= next_state == HO_TRACK;
      win_tracking <= next_state == HO_TRACK;
      tracking <= (next_state == HO_TRACK) || (next_state == HO_TRACK_DRAIN);
    end
  end

  // A restart is armed once tracking has run, by setting TRK_EN again while
  // idle or stopping. It always goes through settle, because the codes
  // drifted while the loops were stopped.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked  <= 1'b0;
      trk_en_q <= 1'b0;
      restart  <= 1'b0;
    end else begin
      trk_en_q <= trk_en;

      if (prog_start) begin
        tracked <= 1'b0;
      end else if (state == HO_TRACK) begin
        tracked <= 1'b1;
      end

      if (prog_start || !trk_en || trk_settle_start) begin
        restart <= 1'b0;
      end else if (tracked && !trk_en_q && ((state == HO_IDLE) || (state == HO_TRACK_DRAIN))) begin
        restart <= 1'b1;
      end
    end
  end

endmodule
