module gly_top
  import gly_pkg::*;
#(
  parameter int RANKS = 2,
  parameter int GROUPS = 20,
  parameter int GROUP_BITS = 4,
  parameter int FINE_W = 6,
  parameter int LEDGER_DEPTH = 32,
  localparam int LANES = GROUPS * GROUP_BITS,
  localparam int CODE_W = COARSE_W + FINE_W,
  localparam int RE_W = RE_COARSE_W + FINE_W
) (
  input logic clk,
  input logic rst_n,

  // firmware
  input  logic              psel,
  input  logic              penable,
  input  logic              pwrite,
  input  logic [APB_AW-1:0] paddr,
  input  logic [APB_DW-1:0] pwdata,
  input  logic [       3:0] pstrb,
  input  logic [       2:0] pprot,
  output logic [APB_DW-1:0] prdata,
  output logic              pready,
  output logic              pslverr,
  output logic              irq,

  // command injection
  output logic                              cmd_valid,
  input  logic                              cmd_ready,
  output cmd_type_e                         cmd_type,
  output logic      [RANK_W-1:0]            cmd_rank,
  output logic      [BANK_W-1:0]            cmd_bank,
  output logic      [ ROW_W-1:0]            cmd_row,
  output logic      [ COL_W-1:0]            cmd_col,
  output logic      [ MRA_W-1:0]            cmd_mr_addr,
  output logic      [ MRD_W-1:0]            cmd_mr_data,
  output logic      [ LANES-1:0][BEATS-1:0] cmd_wdata,

  // slices
  input logic [ LANES-1:0][ BEATS-1:0] rd_dq,
  input logic [ LANES-1:0][ BEATS-1:0] rd_edge,
  input logic [GROUPS-1:0][ BEATS-1:0] rd_dqs,
  input logic [GROUPS-1:0][ BEATS-1:0] rd_valid,
  input logic [GROUPS-1:0][RANK_W-1:0] rd_rank,
  input logic [GROUPS-1:0]             wl_fb,

  // update handshake
  output logic       phyupd_req,
  output logic [1:0] phyupd_type,
  input  logic       phyupd_ack,

  // codes
  output logic [RANKS-1:0][ LANES-1:0][   COARSE_W-1:0] rd_coarse,
  output logic [RANKS-1:0][ LANES-1:0][     FINE_W-1:0] rd_fine,
  output logic [RANKS-1:0][ LANES-1:0][   COARSE_W-1:0] wr_coarse,
  output logic [RANKS-1:0][ LANES-1:0][     FINE_W-1:0] wr_fine,
  output logic [RANKS-1:0][GROUPS-1:0][RE_COARSE_W-1:0] re_coarse,
  output logic [RANKS-1:0][GROUPS-1:0][     FINE_W-1:0] re_fine,
  output logic [RANKS-1:0][GROUPS-1:0][   COARSE_W-1:0] wdqs_coarse,
  output logic [RANKS-1:0][GROUPS-1:0][     FINE_W-1:0] wdqs_fine,
  output logic [RANKS-1:0][GROUPS-1:0][     VREF_W-1:0] vref
);

  gly_cfg_if #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
  ) cfg ();

  gly_evt_if #(
    .RANKS (RANKS),
    .GROUPS(GROUPS)
  ) evt ();

  gly_code_if #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
  ) code ();

  gly_shw_if #(
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
  ) shw_seq ();

  gly_shw_if #(
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
  ) shw_eye ();

  gly_shw_if #(
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
  ) shw_lvl ();

  gly_shw_if #(
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
  ) shw_trk ();

  gly_shw_if #(
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
  ) shw_fw ();

  gly_win_if win ();
  gly_job_if job_seq ();
  gly_job_if job_trk ();
  gly_ldg_if ldg ();
  gly_lat_if lat ();
  gly_step_if step_eye ();
  gly_step_if step_lvl ();
  gly_trk_if trk_ctl ();

  gly_cres_if #(
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS)
  ) cres ();

  logic strobe_accepted;

  assign strobe_accepted = cmd_valid && cmd_ready && (cmd_type == CMD_WR);

  gly_regs #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
  ) u_regs (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pprot(pprot),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .cfg(cfg.regs),
    .evt(evt.regs),
    .code(code.user),
    .shw(shw_fw.src)
  );

  gly_seq #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
  ) u_seq (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg.unit),
    .evt(evt.seq),
    .code(code.user),
    .cres(cres.user),
    .job(job_seq.master),
    .lat(lat.seq),
    .step_eye(step_eye.seq),
    .step_lvl(step_lvl.seq),
    .win(win.master),
    .shw(shw_seq.src),
    .trk(trk_ctl.seq)
  );

  gly_cmd #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W),
    .LEDGER_DEPTH(LEDGER_DEPTH)
  ) u_cmd (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg.unit),
    .code(code.user),
    .job_seq(job_seq.cmd),
    .job_trk(job_trk.cmd),
    .ldg(ldg.cmd),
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

  gly_cmp #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
  ) u_cmp (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg.unit),
    .ldg(ldg.cmp),
    .cres(cres.cmp),
    .lat(lat.cmp),
    .evt(evt.cmp),
    .rd_dq(rd_dq),
    .rd_dqs(rd_dqs)
  );

  gly_eye #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
  ) u_eye (
    .clk  (clk),
    .rst_n(rst_n),
    .cfg  (cfg.unit),
    .step (step_eye.engine),
    .cres (cres.user),
    .code (code.user),
    .shw  (shw_eye.src),
    .evt  (evt.eye)
  );

  gly_lvl #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
  ) u_lvl (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg.unit),
    .step(step_lvl.engine),
    .cres(cres.user),
    .code(code.user),
    .shw(shw_lvl.src),
    .strobe_accepted(strobe_accepted),
    .wl_fb(wl_fb)
  );

  gly_trk #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
  ) u_trk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg.unit),
    .ctl(trk_ctl.trk),
    .job(job_trk.master),
    .cres(cres.user),
    .code(code.user),
    .shw(shw_trk.src),
    .evt(evt.trk),
    .rd_dq(rd_dq),
    .rd_edge(rd_edge),
    .rd_valid(rd_valid),
    .rd_rank(rd_rank)
  );

  gly_upd #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
  ) u_upd (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg.unit),
    .code(code.upd),
    .win(win.upd),
    .shw_seq(shw_seq.dst),
    .shw_eye(shw_eye.dst),
    .shw_lvl(shw_lvl.dst),
    .shw_trk(shw_trk.dst),
    .shw_fw(shw_fw.dst),
    .evt(evt.upd),
    .phyupd_req(phyupd_req),
    .phyupd_type(phyupd_type),
    .phyupd_ack(phyupd_ack)
  );

  // code ports
  for (genvar r = 0; r < RANKS; r++) begin : g_rank
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      assign rd_coarse[r][l] = code.rd[r][l][CODE_W-1:FINE_W];
      assign rd_fine[r][l]   = code.rd[r][l][FINE_W-1:0];
      assign wr_coarse[r][l] = code.wr[r][l][CODE_W-1:FINE_W];
      assign wr_fine[r][l]   = code.wr[r][l][FINE_W-1:0];
    end
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      assign re_coarse[r][g] = code.re[r][g][RE_W-1:FINE_W];
      assign re_fine[r][g] = code.re[r][g][FINE_W-1:0];
      assign wdqs_coarse[r][g] = code.wdqs[r][g][CODE_W-1:FINE_W];
      assign wdqs_fine[r][g] = code.wdqs[r][g][FINE_W-1:0];
      assign vref[r][g] = code.vref[r][g];
    end
  end

endmodule
