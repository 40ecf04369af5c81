module gly_chk_progress
  import gly_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                start,
  input logic                abort,
  input logic         [31:0] step_timeout,
  input logic         [15:0] cleanup_timeout,
  input logic                busy,
  input logic                tracking,
  input logic                stuck,
  input logic                step_end,
  input step_status_e        step_status,
  input logic                ev_aborted,
  input logic                ev_stuck
);

  // Clocks allowed between a step boundary (program start or the previous
  // step's end) and the start of the step's own count, and between the end of
  // a step and the start of its cleanup count.
  localparam longint STEP_SLACK = 8;
  localparam longint CLEANUP_SLACK = 8;
  localparam longint ABORT_SLACK = 2;
  localparam longint START_SLACK = 8;

  typedef enum logic [1:0] {
    PH_IDLE,
    PH_STEP,
    PH_CLEANUP,
    PH_STUCK
  } phase_e;

  int failures = 0;
  int timeouts = 0;
  int aborts = 0;
  int stucks = 0;
  longint last_timeout_count = -1;
  longint last_stuck_count = -1;

  phase_e phase;
  logic busy_q;
  longint step_count;
  longint cleanup_count;
  longint abort_count;
  longint start_count;
  logic abort_pending;
  logic start_pending;

  logic ends_program;
  logic step_overrun;
  logic timeout_early_late;
  logic cleanup_overrun;
  logic stuck_early_late;
  logic abort_late;
  logic start_late;
  logic status_missing;

  assign ends_program = step_end && (step_status == SST_TIMEOUT || step_status == SST_ABORTED);

  always_ff @(posedge clk) begin
    busy_q <= busy;
    if (!rst_n) begin
      phase <= PH_IDLE;
      step_count <= 0;
      cleanup_count <= 0;
      abort_count <= 0;
      start_count <= 0;
      abort_pending <= 1'b0;
      start_pending <= 1'b0;
    end else begin
      step_count <= step_count + 1;
      cleanup_count <= cleanup_count + 1;
      abort_count <= abort_count + 1;
      start_count <= start_count + 1;

      // start to busy
      if (start && !busy && !stuck && !tracking) begin
        start_pending <= 1'b1;
        start_count   <= 1;
      end
      if (busy) start_pending <= 1'b0;

      // abort to step end
      if (abort && phase == PH_STEP && !step_end && !abort_pending) begin
        abort_pending <= 1'b1;
        abort_count   <= 1;
      end
      // An abort between steps ends the program with no step end.
      if (step_end || ev_aborted || !busy) abort_pending <= 1'b0;

      case (phase)
        PH_IDLE: begin
          if (busy && !busy_q) begin
            phase <= PH_STEP;
            step_count <= 1;
          end
        end
        PH_STEP: begin
          if (ends_program) begin
            phase <= PH_CLEANUP;
            cleanup_count <= 1;
          end else if (step_end) begin
            step_count <= 1;
          end
          if (!busy) phase <= PH_IDLE;
        end
        PH_CLEANUP: begin
          if (ev_stuck) phase <= PH_STUCK;
          if (!busy) phase <= PH_IDLE;
        end
        default: begin
          if (!busy) phase <= PH_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst_n && phase == PH_STEP && step_end && step_status == SST_TIMEOUT) begin
      timeouts <= timeouts + 1;
      last_timeout_count <= step_count;
    end
    if (rst_n && phase == PH_STEP && step_end && step_status == SST_ABORTED) aborts <= aborts + 1;
    if (rst_n && ev_stuck) begin
      stucks <= stucks + 1;
      last_stuck_count <= cleanup_count;
    end
  end

  // overruns are flagged once, in the first clock past the bound
  assign step_overrun = (phase == PH_STEP) && busy && !step_end
      && (step_count == longint'(step_timeout) + STEP_SLACK + 1);
  assign timeout_early_late = (phase == PH_STEP) && step_end && (step_status == SST_TIMEOUT)
      && ((step_count < longint'(step_timeout))
          || (step_count > longint'(step_timeout) + STEP_SLACK));
  assign cleanup_overrun = (phase == PH_CLEANUP) && busy && !ev_stuck
      && (cleanup_count == longint'(cleanup_timeout) + CLEANUP_SLACK + 1);
  assign stuck_early_late = ev_stuck && ((phase != PH_CLEANUP)
      || (cleanup_count < longint'(cleanup_timeout))
      || (cleanup_count > longint'(cleanup_timeout) + CLEANUP_SLACK));
  assign abort_late = abort_pending && !step_end && !ev_aborted && (abort_count == ABORT_SLACK + 1);
  assign start_late = start_pending && !busy && (start_count == START_SLACK + 1);
  assign status_missing = step_end && (step_status == SST_NONE);

  a_step_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !step_overrun)
  else begin
    failures++;
    $display("%t ERROR: chk_progress: no step end %0d clocks after the step began (bound %0d)",
             $time, step_count, longint'(step_timeout) + STEP_SLACK);
  end

  a_timeout_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) !timeout_early_late)
  else begin
    failures++;
    $display("%t ERROR: chk_progress: TIMEOUT %0d clocks after the step began, STEP_TIMEOUT is %0d",
             $time, step_count, step_timeout);
  end

  a_cleanup_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !cleanup_overrun)
  else begin
    failures++;
    $display("%t ERROR: chk_progress: cleanup neither ended nor reported stuck after %0d clocks",
             $time, cleanup_count);
  end

  a_stuck_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) !stuck_early_late)
  else begin
    failures++;
    $display("%t ERROR: chk_progress: STUCK %0d clocks into cleanup, CLEANUP_TIMEOUT is %0d",
             $time, cleanup_count, cleanup_timeout);
  end

  a_abort_ends_step :
  assert property (@(posedge clk) disable iff (!rst_n) !abort_late)
  else begin
    failures++;
    $display("%t ERROR: chk_progress: no step end %0d clocks after ABORT", $time, abort_count);
  end

  a_start_runs :
  assert property (@(posedge clk) disable iff (!rst_n) !start_late)
  else begin
    failures++;
    $display("%t ERROR: chk_progress: START accepted but STATUS.BUSY did not rise", $time);
  end

  a_step_status :
  assert property (@(posedge clk) disable iff (!rst_n) !status_missing)
  else begin
    failures++;
    $display("%t ERROR: chk_progress: step ended with status none", $time);
  end

  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) step_end && step_status == SST_TIMEOUT);
  c_stuck :
  cover property (@(posedge clk) disable iff (!rst_n) ev_stuck);

endmodule
