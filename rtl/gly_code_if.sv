interface gly_code_if #(
  parameter int RANKS = 2,
  parameter int GROUPS = 20,
  parameter int GROUP_BITS = 4,
  parameter int FINE_W = 6
);
  import gly_pkg::*;

  localparam int LANES = GROUPS * GROUP_BITS;
  localparam int CODE_W = COARSE_W + FINE_W;
  localparam int RE_W = RE_COARSE_W + FINE_W;

  // active arrays, as driven to the slices
  logic [RANKS-1:0][LANES-1:0][CODE_W-1:0] rd;
  logic [RANKS-1:0][LANES-1:0][CODE_W-1:0] wr;
  logic [RANKS-1:0][GROUPS-1:0][RE_W-1:0] re;
  logic [RANKS-1:0][GROUPS-1:0][CODE_W-1:0] wdqs;
  logic [RANKS-1:0][GROUPS-1:0][VREF_W-1:0] vref;

  // some shadow code differs from its active code
  logic dirty_any;

  // no new command may be presented
  logic hold;

  modport upd(output rd, wr, re, wdqs, vref, dirty_any, hold);
  modport user(input rd, wr, re, wdqs, vref, dirty_any, hold);

endinterface
