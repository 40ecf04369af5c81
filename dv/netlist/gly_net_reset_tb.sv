`timescale 1ns / 1ps

module gly_net_reset_tb
  import gly_pkg::*;
;

  // layout-size build of the synthesized netlist
  localparam int RANKS = 1;
  localparam int GROUPS = 4;
  localparam int GROUP_BITS = 4;
  localparam int FINE_W = 6;
  localparam int LANES = GROUPS * GROUP_BITS;
  localparam int RESET_CLOCKS = 16;
  localparam int CHECK_CLOCKS = 64;
  localparam real HALF_PERIOD = 1.389;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic cmd_valid;
  logic [2:0] cmd_type;
  logic [RANK_W-1:0] cmd_rank;
  logic [BANK_W-1:0] cmd_bank;
  logic [ROW_W-1:0] cmd_row;
  logic [COL_W-1:0] cmd_col;
  logic [MRA_W-1:0] cmd_mr_addr;
  logic [MRD_W-1:0] cmd_mr_data;
  logic [LANES*BEATS-1:0] cmd_wdata;
  logic phyupd_req;
  logic [1:0] phyupd_type;
  logic [RANKS*LANES*COARSE_W-1:0] rd_coarse;
  logic [RANKS*LANES*FINE_W-1:0] rd_fine;
  logic [RANKS*LANES*COARSE_W-1:0] wr_coarse;
  logic [RANKS*LANES*FINE_W-1:0] wr_fine;
  logic [RANKS*GROUPS*RE_COARSE_W-1:0] re_coarse;
  logic [RANKS*GROUPS*FINE_W-1:0] re_fine;
  logic [RANKS*GROUPS*COARSE_W-1:0] wdqs_coarse;
  logic [RANKS*GROUPS*FINE_W-1:0] wdqs_fine;
  logic [RANKS*GROUPS*VREF_W-1:0] vref;

  int clocks = 0;
  int checked = 0;
  int errors = 0;

  always #(HALF_PERIOD) clk = ~clk;

  gly_top dut (
    .clk(clk),
    .rst_n(rst_n),
    .psel(1'b0),
    .penable(1'b0),
    .pwrite(1'b0),
    .paddr({APB_AW{1'b0}}),
    .pwdata({APB_DW{1'b0}}),
    .pstrb(4'h0),
    .pprot(3'h0),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .cmd_valid(cmd_valid),
    .cmd_ready(1'b1),
    .cmd_type(cmd_type),
    .cmd_rank(cmd_rank),
    .cmd_bank(cmd_bank),
    .cmd_row(cmd_row),
    .cmd_col(cmd_col),
    .cmd_mr_addr(cmd_mr_addr),
    .cmd_mr_data(cmd_mr_data),
    .cmd_wdata(cmd_wdata),
    .rd_dq({LANES * BEATS{1'b0}}),
    .rd_edge({LANES * BEATS{1'b0}}),
    .rd_dqs({GROUPS * BEATS{1'b0}}),
    .rd_valid({GROUPS * BEATS{1'b0}}),
    .rd_rank({GROUPS * RANK_W{1'b0}}),
    .wl_fb({GROUPS{1'b0}}),
    .phyupd_req(phyupd_req),
    .phyupd_type(phyupd_type),
    .phyupd_ack(1'b0),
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

  task automatic check_known(string name, logic [1023:0] value, int width);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
        errors++;
        $display("ERROR: clock %0d: %s[%0d] is %b", clocks, name, bit_index, value[bit_index]);
        return;
      end
    end
  endtask

  // sample away from the clock edge
  always @(negedge clk) begin
    clocks <= clocks + 1;
    if (clocks >= RESET_CLOCKS - 1) begin
      checked <= checked + 1;
      check_known("cmd_valid", 1024'(cmd_valid), 1);
      check_known("phyupd_req", 1024'(phyupd_req), 1);
      check_known("pready", 1024'(pready), 1);
      check_known("pslverr", 1024'(pslverr), 1);
      check_known("irq", 1024'(irq), 1);
      check_known("rd_coarse", 1024'(rd_coarse), $bits(rd_coarse));
      check_known("rd_fine", 1024'(rd_fine), $bits(rd_fine));
      check_known("wr_coarse", 1024'(wr_coarse), $bits(wr_coarse));
      check_known("wr_fine", 1024'(wr_fine), $bits(wr_fine));
      check_known("re_coarse", 1024'(re_coarse), $bits(re_coarse));
      check_known("re_fine", 1024'(re_fine), $bits(re_fine));
      check_known("wdqs_coarse", 1024'(wdqs_coarse), $bits(wdqs_coarse));
      check_known("wdqs_fine", 1024'(wdqs_fine), $bits(wdqs_fine));
      check_known("vref", 1024'(vref), $bits(vref));
    end
  end

  // outputs before the first edge show that the run starts from X
  initial begin
    #(HALF_PERIOD / 2);
    if ($isunknown({cmd_valid, phyupd_req, pready, rd_coarse, vref}) !== 1'b1) begin
      errors++;
      $display("ERROR: outputs known before the first clock");
    end
  end

  initial begin
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CHECK_CLOCKS) @(posedge clk);
    @(posedge clk);
    if (checked < CHECK_CLOCKS) $display("ERROR: only %0d clocks checked", checked);
    else if (errors == 0) $display("NETLIST RESET PASSED: %0d clocks checked", checked);
    else $display("NETLIST RESET FAILED: %0d errors", errors);
    $finish;
  end

endmodule
