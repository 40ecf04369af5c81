interface gly_job_if;
  import gly_pkg::*;

  // request, held until accepted
  logic valid;
  logic ready;
  job_kind_e kind;
  logic [RANK_W-1:0] rank;
  logic [TBL_IDX_W-1:0] tbl_start;
  logic [TBL_IDX_W:0] tbl_count;
  logic restart;
  logic [5:0] count;

  // progress
  logic busy;
  logic done;
  logic complete;
  logic stop;
  logic accepted;
  cmd_type_e accepted_kind;
  logic ledger_empty;

  modport master(
      output valid, kind, rank, tbl_start, tbl_count, restart, count, stop,
      input ready, busy, done, complete, accepted, accepted_kind, ledger_empty
  );
  modport cmd(
      input valid, kind, rank, tbl_start, tbl_count, restart, count, stop,
      output ready, busy, done, complete, accepted, accepted_kind, ledger_empty
  );

endinterface
