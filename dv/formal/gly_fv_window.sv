module gly_fv_window
  import gly_pkg::*;
#(
    parameter int RANKS = 2,
    parameter int GROUPS = 2,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 4,
    localparam int SOURCES = 5,
    localparam int SHW_W = RE_COARSE_W + FINE_W + 2,
    localparam int LANES = GROUPS * GROUP_BITS,
    localparam int CODE_W = COARSE_W + FINE_W,
    localparam int RE_W = RE_COARSE_W + FINE_W
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                apply,
    input logic       [        9:0]                            win_len,
    input logic                                                win_req,
    input logic                                                win_tracking,
    input logic                                                win_withdraw,
    input logic                                                win_pause,
    input logic       [SOURCES-1:0]                            shw_valid,
    input code_kind_e [SOURCES-1:0]                            shw_kind,
    input logic       [SOURCES-1:0][    RANK_W-1:0]            shw_rank,
    input logic       [SOURCES-1:0][           4:0]            shw_group,
    input logic       [SOURCES-1:0][GROUP_BITS-1:0]            shw_mask,
    input logic       [SOURCES-1:0][GROUP_BITS-1:0][SHW_W-1:0] shw_value,
    input logic       [SOURCES-1:0]                            shw_limit,
    input logic                                                phyupd_ack
);

  gly_cfg_if #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) cfg ();

  gly_code_if #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) code ();

  gly_evt_if #(
      .RANKS (RANKS),
      .GROUPS(GROUPS)
  ) evt ();

  gly_win_if win ();

  gly_shw_if #(
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) shw[SOURCES] ();

  logic phyupd_req;
  logic [1:0] phyupd_type;

  assign cfg.apply = apply;
  assign cfg.win_len = win_len;
  assign win.req = win_req;
  assign win.tracking = win_tracking;
  assign win.withdraw = win_withdraw;
  assign win.pause = win_pause;

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    assign shw[s].valid = shw_valid[s];
    assign shw[s].kind  = shw_kind[s];
    assign shw[s].rank  = shw_rank[s];
    assign shw[s].group = shw_group[s];
    assign shw[s].mask  = shw_mask[s];
    assign shw[s].value = shw_value[s];
    assign shw[s].limit = shw_limit[s];
  end

  gly_upd #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) u_upd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .code(code),
      .win(win),
      .shw_seq(shw[0]),
      .shw_eye(shw[1]),
      .shw_lvl(shw[2]),
      .shw_trk(shw[3]),
      .shw_fw(shw[4]),
      .evt(evt),
      .phyupd_req(phyupd_req),
      .phyupd_type(phyupd_type),
      .phyupd_ack(phyupd_ack)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // codes and handshake of the previous cycle
  logic live_q;
  logic window_q;
  logic [RANKS-1:0][LANES-1:0][CODE_W-1:0] rd_q;
  logic [RANKS-1:0][LANES-1:0][CODE_W-1:0] wr_q;
  logic [RANKS-1:0][GROUPS-1:0][RE_W-1:0] re_q;
  logic [RANKS-1:0][GROUPS-1:0][CODE_W-1:0] wdqs_q;
  logic [RANKS-1:0][GROUPS-1:0][VREF_W-1:0] vref_q;
  logic changed;

  always_ff @(posedge clk) begin
    live_q <= rst_n;
    window_q <= phyupd_req && phyupd_ack;
    rd_q <= code.rd;
    wr_q <= code.wr;
    re_q <= code.re;
    wdqs_q <= code.wdqs;
    vref_q <= code.vref;
  end

  assign changed = (code.rd != rd_q) || (code.wr != wr_q) || (code.re != re_q)
      || (code.wdqs != wdqs_q) || (code.vref != vref_q);

  always_comb begin
    if (started && live_q && changed) assert (window_q);
  end

endmodule
