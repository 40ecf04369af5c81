interface gly_shw_if #(
  parameter int GROUP_BITS = 4,
  parameter int FINE_W = 6
);
  import gly_pkg::*;

  // two's complement, one bit of headroom either side of every code kind
  localparam int SHW_W = RE_COARSE_W + FINE_W + 2;

  logic valid;
  logic ready;
  code_kind_e kind;
  logic [RANK_W-1:0] rank;
  logic [4:0] group;
  logic [GROUP_BITS-1:0] mask;
  logic [GROUP_BITS-1:0][SHW_W-1:0] value;
  // applied at most two fine steps per window while pending
  logic limit;

  modport src(output valid, kind, rank, group, mask, value, limit, input ready);
  modport dst(input valid, kind, rank, group, mask, value, limit, output ready);

endinterface
