module gly_cmd
  import gly_pkg::*;
#(
  parameter int RANKS = 2,
  parameter int GROUPS = 20,
  parameter int GROUP_BITS = 4,
  /* verilator lint_off UNUSEDPARAM */
  // the top hands every unit the same parameter list
  parameter int FINE_W = 6,
  /* verilator lint_on UNUSEDPARAM */
  parameter int LEDGER_DEPTH = 32,
  localparam int LANES = GROUPS * GROUP_BITS
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
         gly_cfg_if.unit                         cfg,
         gly_code_if.user                        code,
         gly_job_if.cmd                          job_seq,
         gly_job_if.cmd                          job_trk,
         gly_ldg_if.cmd                          ldg,
  output logic                                   cmd_valid,
  input  logic                                   cmd_ready,
  output cmd_type_e                              cmd_type,
  output logic           [RANK_W-1:0]            cmd_rank,
  output logic           [BANK_W-1:0]            cmd_bank,
  output logic           [ ROW_W-1:0]            cmd_row,
  output logic           [ COL_W-1:0]            cmd_col,
  output logic           [ MRA_W-1:0]            cmd_mr_addr,
  output logic           [ MRD_W-1:0]            cmd_mr_data,
  output logic           [ LANES-1:0][BEATS-1:0] cmd_wdata
);

  localparam int IDX_W = 6;

  // job state
  logic busy;
  logic ready;
  logic owner_trk;
  logic [RANK_W-1:0] job_rank;
  logic stop_held;
  logic empty_job;
  logic stopping;
  logic done;
  logic complete;

  // request
  logic start;
  logic start_seq;
  logic start_trk;
  job_kind_e req_kind;
  logic [RANK_W-1:0] req_rank;
  logic [TBL_IDX_W-1:0] req_tbl_start;
  logic [TBL_IDX_W:0] req_tbl_count;
  logic req_restart;
  logic [IDX_W-1:0] req_count;
  logic init_empty;

  // generator and issue stage
  logic next_valid;
  cmd_slot_t next_slot;
  logic next_take;
  logic accept;

  // ledger
  logic [CLK_W-1:0] now;
  logic ledger_room;
  logic ledger_empty;
  logic ledger_reserve;
  logic ledger_push;
  ledger_entry_t push_entry;

  // arbitration
  assign start_seq = ready && job_seq.valid;
  assign start_trk = ready && !job_seq.valid && job_trk.valid;
  assign start = start_seq || start_trk;

  assign req_kind = job_seq.valid ? job_seq.kind : job_trk.kind;
  assign req_rank = job_seq.valid ? job_seq.rank : job_trk.rank;
  assign req_tbl_start = job_seq.valid ? job_seq.tbl_start : job_trk.tbl_start;
  assign req_tbl_count = job_seq.valid ? job_seq.tbl_count : job_trk.tbl_count;
  assign req_restart = job_seq.valid ? job_seq.restart : job_trk.restart;
  assign req_count = job_seq.valid ? job_seq.count : job_trk.count;

  // job control
  assign stopping = busy && ((owner_trk ? job_trk.stop : job_seq.stop) || stop_held);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      ready <= 1'b0;
      owner_trk <= 1'b0;
      job_rank <= '0;
      stop_held <= 1'b0;
      empty_job <= 1'b0;
    end else begin
      if (start) begin
        busy <= 1'b1;
        ready <= 1'b0;
        owner_trk <= start_trk;
        job_rank <= req_rank;
      end else if (done) begin
        busy  <= 1'b0;
        ready <= 1'b1;
      end else begin
        ready <= !busy;
      end
      stop_held <= stopping && !done;
      empty_job <= start && init_empty;
    end
  end

  gly_cmd_gen #(
    .RANKS(RANKS)
  ) u_gen (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .start(start),
    .done(done),
    .req_kind(req_kind),
    .req_rank(req_rank),
    .req_tbl_start(req_tbl_start),
    .req_tbl_count(req_tbl_count),
    .req_restart(req_restart),
    .req_count(req_count),
    .job_rank(job_rank),
    .next_take(next_take),
    .init_empty(init_empty),
    .next_valid(next_valid),
    .next_slot(next_slot)
  );

  gly_cmd_issue #(
    .LANES(LANES)
  ) u_issue (
    .clk(clk),
    .rst_n(rst_n),
    .busy(busy),
    .stopping(stopping),
    .hold(code.hold),
    .empty_job(empty_job),
    .next_valid(next_valid),
    .next_slot(next_slot),
    .ledger_room(ledger_room),
    .ledger_empty(ledger_empty),
    .prbs_seed(cfg.prbs_seed),
    .wr_invert(cfg.wr_invert),
    .now(now),
    .next_take(next_take),
    .accept(accept),
    .done(done),
    .complete(complete),
    .ledger_reserve(ledger_reserve),
    .ledger_push(ledger_push),
    .push_entry(push_entry),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_type(cmd_type),
    .cmd_rank(cmd_rank),
    .cmd_bank(cmd_bank),
    .cmd_row(cmd_row),
    .cmd_col(cmd_col),
    .cmd_mr_addr(cmd_mr_addr),
    .cmd_mr_data(cmd_mr_data),
    .cmd_wdata(cmd_wdata)
  );

  // timebase
  always_ff @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // ledger
  gly_cmd_ledger #(
    .DEPTH(LEDGER_DEPTH)
  ) u_ledger (
    .clk(clk),
    .rst_n(rst_n),
    .reserve(ledger_reserve),
    .push(ledger_push),
    .push_entry(push_entry),
    .pop(ldg.pop),
    .room(ledger_room),
    .empty(ledger_empty),
    .head_valid(ldg.head_valid),
    .head(ldg.head)
  );

  assign ldg.now = now;

  // job ports
  assign job_seq.ready = ready;
  assign job_seq.busy = busy && !owner_trk;
  assign job_seq.done = done && !owner_trk;
  assign job_seq.complete = complete && !owner_trk;
  assign job_seq.accepted = accept && !owner_trk;
  assign job_seq.accepted_kind = cmd_type;
  assign job_seq.ledger_empty = ledger_empty;

  assign job_trk.ready = ready && !job_seq.valid;
  assign job_trk.busy = busy && owner_trk;
  assign job_trk.done = done && owner_trk;
  assign job_trk.complete = complete && owner_trk;
  assign job_trk.accepted = accept && owner_trk;
  assign job_trk.accepted_kind = cmd_type;
  assign job_trk.ledger_empty = ledger_empty;

endmodule
