module gly_seq_run
  import gly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job requests from the step sequencer
    input  logic                      launch,
    input  logic                      load_job,
    input  job_kind_e                 load_kind,
    input  logic      [TBL_IDX_W-1:0] load_start,
    input  logic      [  TBL_IDX_W:0] load_tbl_count,
    input  logic      [          5:0] load_count,
    input  logic                      first_traffic,
    input  logic                      stopping,
    input  logic                      gap_zero,
    input  logic                      reads_idle,
    output logic                      job_valid,
    output logic                      job_active,
    output logic                      job_accept,
    output logic                      job_finished,
    output job_kind_e                 job_kind,
    output logic      [  TBL_IDX_W:0] job_tbl_count,

    // cleanup
    input  logic        enter_cleanup,
    input  logic        clean_body,
    input  logic        going_idle,
    input  logic        step_begin,
    input  logic        exit_load,
    input  logic        exit_empty,
    input  logic [15:0] cleanup_timeout,
    output logic        cleaning,
    output logic        clean_exit,
    output logic        exit_done,
    output logic        stuck,
    output logic        ev_stuck,

    gly_job_if.master job,
    input logic [RANK_W-1:0] cur_rank
);

  logic job_done_seen;
  logic [TBL_IDX_W-1:0] job_tbl_start;
  logic job_restart;
  logic [5:0] job_count;
  logic job_stop;
  logic job_exit;
  logic cleanup_expired;

  assign job_accept   = job_valid && job.ready;
  assign job_finished = job_done_seen && gap_zero && reads_idle;

  // job port, held until accepted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
      job_active <= 1'b0;
      job_done_seen <= 1'b0;
      job_kind <= JOB_TABLE;
      job_tbl_start <= '0;
      job_tbl_count <= '0;
      job_restart <= 1'b0;
      job_count <= '0;
      job_stop <= 1'b0;
    end else begin
      if (launch) begin
        job_valid <= 1'b1;
      end else if (job.ready) begin
        job_valid <= 1'b0;
      end

      if (job_accept) begin
        job_active <= 1'b1;
      end else if (job.done) begin
        job_active <= 1'b0;
      end

      if (launch) begin
        job_done_seen <= 1'b0;
      end else if (job.done && (job_active || job_accept)) begin
        job_done_seen <= 1'b1;
      end

      if (load_job) begin
        job_kind <= load_kind;
        job_tbl_start <= load_start;
        job_tbl_count <= load_tbl_count;
        job_count <= load_count;
        job_restart <= (load_kind != JOB_TABLE) && first_traffic;
      end

      job_stop <= stopping && (job_valid || job_active);
    end
  end

  // cleanup flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleaning   <= 1'b0;
      clean_exit <= 1'b0;
      exit_done  <= 1'b0;
      job_exit   <= 1'b0;
    end else begin
      if (enter_cleanup) begin
        cleaning   <= 1'b1;
        clean_exit <= clean_body;
      end else if (going_idle) begin
        cleaning   <= 1'b0;
        clean_exit <= 1'b0;
      end

      if (step_begin) begin
        job_exit <= 1'b0;
      end else if (load_job) begin
        job_exit <= exit_load;
      end

      // The exit range is marked as run in the clock after its last entry is
      // taken rather than once the job has drained, because a stop in between
      // would send the range again. A last WAIT counts from its start, as a
      // stop never cuts a started WAIT short.
      if (step_begin) begin
        exit_done <= 1'b0;
      end else if (job_exit && job.complete) begin
        exit_done <= 1'b1;
      end else if (exit_empty) begin
        exit_done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stuck <= 1'b0;
      ev_stuck <= 1'b0;
    end else begin
      ev_stuck <= 1'b0;
      if (going_idle) begin
        stuck <= 1'b0;
      end else if (cleaning && cleanup_expired && !stuck) begin
        stuck <= 1'b1;
        ev_stuck <= 1'b1;
      end
    end
  end

  gly_seq_timer #(
      .WIDTH(16)
  ) u_cleanup_timer (
      .clk(clk),
      .rst_n(rst_n),
      .restart(enter_cleanup),
      .limit(cleanup_timeout),
      .expired(cleanup_expired)
  );

  assign job.valid = job_valid;
  assign job.kind = job_kind;
  assign job.rank = cur_rank;
  assign job.tbl_start = job_tbl_start;
  assign job.tbl_count = job_tbl_count;
  assign job.restart = job_restart;
  assign job.count = job_count;
  assign job.stop = job_stop;

endmodule
