interface gly_trk_if;
  import gly_pkg::*;

  logic settle_start;
  logic settle_abort;
  logic baseline;
  logic [RANK_W-1:0] baseline_rank;
  logic track;

  logic settle_done;
  logic settle_ok;
  logic busy;

  modport seq(
      output settle_start, settle_abort, baseline, baseline_rank, track,
      input settle_done, settle_ok, busy
  );
  modport trk(
      input settle_start, settle_abort, baseline, baseline_rank, track,
      output settle_done, settle_ok, busy
  );

endinterface
