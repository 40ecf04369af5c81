// the carry and step checkers see only ports of the top, so they are bound
// where the testbench has the same names when the top is the netlist
// The entry limit flags are internal to the update engine, so on the netlist
// the step limit and the carry jump are not checked.
`ifdef GLY_NETLIST
`define GLY_PORT_SCOPE gly_tb
`else
`define GLY_PORT_SCOPE gly_top
`endif

bind `GLY_PORT_SCOPE gly_chk_carry #(
  .RANKS(RANKS),
  .GROUPS(GROUPS),
  .GROUP_BITS(GROUP_BITS),
  .FINE_W(FINE_W)
) u_chk_carry (
  .clk(clk),
  .rst_n(rst_n),
  .phyupd_req(phyupd_req),
  .phyupd_type(phyupd_type),
`ifdef GLY_NETLIST
  .limited('0),
`else
  .limited(u_upd.limit_q),
`endif
  .rd_coarse(rd_coarse),
  .rd_fine(rd_fine),
  .wr_coarse(wr_coarse),
  .wr_fine(wr_fine),
  .re_coarse(re_coarse),
  .re_fine(re_fine),
  .wdqs_coarse(wdqs_coarse),
  .wdqs_fine(wdqs_fine)
);

bind `GLY_PORT_SCOPE gly_chk_step #(
  .RANKS(RANKS),
  .GROUPS(GROUPS),
  .GROUP_BITS(GROUP_BITS),
  .FINE_W(FINE_W)
) u_chk_step (
  .clk(clk),
  .rst_n(rst_n),
  .phyupd_req(phyupd_req),
  .phyupd_type(phyupd_type),
`ifdef GLY_NETLIST
  .limited('0),
`else
  .limited(u_upd.limit_q),
`endif
  .rd_coarse(rd_coarse),
  .rd_fine(rd_fine),
  .wr_coarse(wr_coarse),
  .wr_fine(wr_fine),
  .re_coarse(re_coarse),
  .re_fine(re_fine),
  .wdqs_coarse(wdqs_coarse),
  .wdqs_fine(wdqs_fine),
  .vref(vref)
);

`ifndef GLY_NETLIST

bind gly_top gly_chk_window #(
  .RANKS(RANKS),
  .GROUPS(GROUPS),
  .GROUP_BITS(GROUP_BITS),
  .FINE_W(FINE_W)
) u_chk_window (
  .clk(clk),
  .rst_n(rst_n),
  .phyupd_req(phyupd_req),
  .phyupd_ack(phyupd_ack),
  .win_len(cfg.win_len),
  .rd_coarse(rd_coarse),
  .rd_fine(rd_fine),
  .wr_coarse(wr_coarse),
  .wr_fine(wr_fine),
  .re_coarse(re_coarse),
  .re_fine(re_fine),
  .wdqs_coarse(wdqs_coarse),
  .wdqs_fine(wdqs_fine),
  .vref(vref)
);

bind gly_top gly_chk_ledger #(
  .LEDGER_DEPTH(LEDGER_DEPTH)
) u_chk_ledger (
  .clk(clk),
  .rst_n(rst_n),
  .cmd_valid(cmd_valid),
  .cmd_ready(cmd_ready),
  .cmd_type(cmd_type),
  .cmd_rank(cmd_rank),
  .cmd_mr_addr(cmd_mr_addr),
  .pat_mra(cfg.pat_mra),
  .phyupd_req(phyupd_req),
  .phyupd_type(phyupd_type),
  .phyupd_ack(phyupd_ack),
  .ldg_now(ldg.now),
  .ldg_head_valid(ldg.head_valid),
  .ldg_head(ldg.head),
  .ldg_pop(ldg.pop)
);

bind gly_top gly_chk_handshake #(
  .GROUPS(GROUPS),
  .GROUP_BITS(GROUP_BITS),
  .FINE_W(FINE_W)
) u_chk_handshake (
  .clk(clk),
  .rst_n(rst_n),
  .pready(pready),
  .cmd_valid(cmd_valid),
  .cmd_ready(cmd_ready),
  .cmd_type(cmd_type),
  .cmd_rank(cmd_rank),
  .cmd_bank(cmd_bank),
  .cmd_row(cmd_row),
  .cmd_col(cmd_col),
  .cmd_mr_addr(cmd_mr_addr),
  .cmd_mr_data(cmd_mr_data),
  .cmd_wdata(cmd_wdata),
  .phyupd_req(phyupd_req),
  .phyupd_type(phyupd_type),
  .phyupd_ack(phyupd_ack),
  .job_seq(job_seq),
  .job_trk(job_trk),
  .shw_seq(shw_seq),
  .shw_eye(shw_eye),
  .shw_lvl(shw_lvl),
  .shw_trk(shw_trk),
  .shw_fw(shw_fw),
  .win(win)
);

bind gly_top gly_chk_progress u_chk_progress (
  .clk(clk),
  .rst_n(rst_n),
  .start(cfg.start),
  .abort(cfg.abort),
  .step_timeout(cfg.step_timeout),
  .cleanup_timeout(cfg.cleanup_timeout),
  .busy(evt.busy),
  .tracking(evt.tracking),
  .stuck(evt.stuck),
  .step_end(evt.step_end),
  .step_status(evt.step_status),
  .ev_aborted(evt.ev_aborted),
  .ev_stuck(evt.ev_stuck)
);

bind gly_top gly_chk_order #(
  .RANKS(RANKS),
  .GROUPS(GROUPS),
  .GROUP_BITS(GROUP_BITS),
  .FINE_W(FINE_W)
) u_chk_order (
  .clk(clk),
  .rst_n(rst_n),
  .psel(psel),
  .penable(penable),
  .pwrite(pwrite),
  .paddr(paddr),
  .pwdata(pwdata),
  .pstrb(pstrb),
  .prdata(prdata),
  .pready(pready),
  .pslverr(pslverr),
  .cmd_valid(cmd_valid),
  .cmd_ready(cmd_ready),
  .cmd_type(cmd_type),
  .cmd_rank(cmd_rank),
  .cmd_bank(cmd_bank),
  .cmd_row(cmd_row),
  .cmd_col(cmd_col),
  .cmd_mr_addr(cmd_mr_addr),
  .cmd_mr_data(cmd_mr_data),
  .phyupd_req(phyupd_req),
  .phyupd_type(phyupd_type),
  .phyupd_ack(phyupd_ack),
  .rd_coarse(rd_coarse),
  .rd_fine(rd_fine),
  .wr_coarse(wr_coarse),
  .wr_fine(wr_fine),
  .re_coarse(re_coarse),
  .re_fine(re_fine),
  .wdqs_coarse(wdqs_coarse),
  .wdqs_fine(wdqs_fine),
  .vref(vref)
);

bind gly_top gly_chk_cover #(
  .FINE_W(FINE_W)
) u_chk_cover (
  .clk(clk),
  .rst_n(rst_n),
  .psel(psel),
  .penable(penable),
  .pwrite(pwrite),
  .paddr(paddr),
  .pwdata(pwdata),
  .pready(pready),
  .phyupd_req(phyupd_req),
  .phyupd_ack(phyupd_ack),
  .res_we(evt.res_we),
  .res_data(evt.res_data),
  .map_we(evt.map_we),
  .grp_fail_we(evt.grp_fail_we),
  .ev_ack_drop(evt.ev_ack_drop)
);

`endif
