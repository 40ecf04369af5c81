// int indices and class fields read through handles are reported as unused bits
/* verilator lint_off UNUSEDSIGNAL */

module gly_tb
  import gly_pkg::*;
  import gly_tb_pkg::*;
#(
  parameter int RANKS = 2,
  parameter int GROUPS = 20,
  parameter int GROUP_BITS = 4,
  parameter int FINE_W = 6,
  parameter int LEDGER_DEPTH = 32
);

  localparam int LANES = GROUPS * GROUP_BITS;
  localparam int MAX_RANKS = CHAN_RANKS;
  localparam int UNIT = 1 << FINE_W;
  localparam int APB_HANG_LIMIT = 10000;

  // clock and reset
  logic clk;
  logic rst_n;

  always #1.39 clk = ~clk;

  // firmware port
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_AW-1:0] paddr;
  logic [APB_DW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // command injection
  logic cmd_valid;
  logic cmd_ready;
  cmd_type_e cmd_type;
  logic [RANK_W-1:0] cmd_rank;
  logic [BANK_W-1:0] cmd_bank;
  logic [ROW_W-1:0] cmd_row;
  logic [COL_W-1:0] cmd_col;
  logic [MRA_W-1:0] cmd_mr_addr;
  logic [MRD_W-1:0] cmd_mr_data;
  logic [LANES-1:0][BEATS-1:0] cmd_wdata;

  // slices
  logic [LANES-1:0][BEATS-1:0] rd_dq;
  logic [LANES-1:0][BEATS-1:0] rd_edge;
  logic [GROUPS-1:0][BEATS-1:0] rd_dqs;
  logic [GROUPS-1:0][BEATS-1:0] rd_valid;
  logic [GROUPS-1:0][RANK_W-1:0] rd_rank;
  logic [GROUPS-1:0] wl_fb;

  // update handshake and codes
  logic phyupd_req;
  logic [1:0] phyupd_type;
  logic phyupd_ack;
  logic [RANKS-1:0][LANES-1:0][COARSE_W-1:0] rd_coarse;
  logic [RANKS-1:0][LANES-1:0][FINE_W-1:0] rd_fine;
  logic [RANKS-1:0][LANES-1:0][COARSE_W-1:0] wr_coarse;
  logic [RANKS-1:0][LANES-1:0][FINE_W-1:0] wr_fine;
  logic [RANKS-1:0][GROUPS-1:0][RE_COARSE_W-1:0] re_coarse;
  logic [RANKS-1:0][GROUPS-1:0][FINE_W-1:0] re_fine;
  logic [RANKS-1:0][GROUPS-1:0][COARSE_W-1:0] wdqs_coarse;
  logic [RANKS-1:0][GROUPS-1:0][FINE_W-1:0] wdqs_fine;
  logic [RANKS-1:0][GROUPS-1:0][VREF_W-1:0] vref;

  // model links
  gly_mem_cmd_t mem_cmd;
  logic [LANES-1:0][BEATS-1:0] mem_wdata;
  gly_mem_cmd_t mem_capture;
  logic [LANES-1:0][BEATS-1:0] mem_capture_data;
  gly_mem_cmd_t mem_burst;
  logic [LANES-1:0][BEATS-1:0] mem_burst_data;
  logic [MAX_RANKS-1:0][1:0] level_mode;
  logic [MAX_RANKS-1:0] training;

  // harness state
  longint unsigned cycle;
  int errors;
  int error_print_limit;
  gly_chan chan;
  gly_ctrl_cfg ctrl;
  gly_rng apb_rng;
  int unsigned seed;
  string test_name;
  longint unsigned max_cycles;
  bit test_done;
  bit apb_busy;
  bit apb_release;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    cycle = 0;
    errors = 0;
    error_print_limit = 200;
    test_done = 0;
    apb_busy = 0;
    apb_release = 0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  gly_top #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W),
    .LEDGER_DEPTH(LEDGER_DEPTH)
  ) dut (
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
    .rd_dq(rd_dq),
    .rd_edge(rd_edge),
    .rd_dqs(rd_dqs),
    .rd_valid(rd_valid),
    .rd_rank(rd_rank),
    .wl_fb(wl_fb),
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

  gly_ctrl_model #(
    .RANKS(RANKS),
    .LANES(LANES)
  ) u_ctrl (
    .clk(clk),
    .cycle(cycle),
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
    .training(training),
    .mem_cmd(mem_cmd),
    .mem_wdata(mem_wdata)
  );

  gly_dram_model #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS)
  ) u_dram (
    .clk(clk),
    .cycle(cycle),
    .cmd(mem_cmd),
    .capture(mem_capture),
    .capture_data(mem_capture_data),
    .burst(mem_burst),
    .burst_data(mem_burst_data),
    .level_mode(level_mode),
    .training(training)
  );

  gly_slice_model #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
  ) u_slice (
    .clk(clk),
    .cycle(cycle),
    .cmd(mem_cmd),
    .cmd_wdata(mem_wdata),
    .burst(mem_burst),
    .burst_data(mem_burst_data),
    .level_mode(level_mode),
    .capture(mem_capture),
    .capture_data(mem_capture_data),
    .rd_coarse(rd_coarse),
    .rd_fine(rd_fine),
    .wr_coarse(wr_coarse),
    .wr_fine(wr_fine),
    .re_coarse(re_coarse),
    .re_fine(re_fine),
    .wdqs_coarse(wdqs_coarse),
    .wdqs_fine(wdqs_fine),
    .vref(vref),
    .rd_dq(rd_dq),
    .rd_edge(rd_edge),
    .rd_dqs(rd_dqs),
    .rd_valid(rd_valid),
    .rd_rank(rd_rank),
    .wl_fb(wl_fb)
  );

  function automatic void tb_error(string msg);
    errors++;
    if (errors <= error_print_limit) $display("ERROR: %s (clock %0d)", msg, cycle);
  endfunction

  task automatic finish_test();
    if (test_done) return;
    test_done = 1;
`ifdef GLY_NETLIST
    errors += u_chk_carry.failures + u_chk_step.failures;
`endif
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED (%0d errors)", test_name, errors);
    $finish;
  endtask

  task automatic wait_clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reset_dut(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // apb master
  // drive at the falling edge, because Verilator committed two nonblocking writes of
  // psel in one time step (end of one access, start of the next) in the wrong order
  function automatic void apb_release_bus();
    if (!apb_release || apb_busy) return;
    psel = 1'b0;
    penable = 1'b0;
    apb_release = 0;
  endfunction

  always @(negedge clk) apb_release_bus();

  task automatic apb_access(bit write, bit [15:0] addr, bit [31:0] data, bit [3:0] strobe,
                            output bit [31:0] read_data, output bit err);
    int gap;
    int waits;
    while (apb_busy) @(posedge clk);
    apb_busy = 1;

    // idle gap
    gap = apb_rng.range(0, 3);
    repeat (gap) begin
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end

    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : apb_rng.next();
    pstrb = write ? strobe : 4'h0;
    pprot = 3'(apb_rng.next());
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);

    waits = 0;
    while (!pready && waits < APB_HANG_LIMIT) begin
      waits++;
      @(posedge clk);
    end
    if (!pready) tb_error($sformatf("apb: no pready at 0x%04h after %0d waits", addr, waits));
    read_data = prdata;
    err = pslverr;

    apb_release = 1;
    apb_busy = 0;
  endtask

  task automatic apb_write_err(bit [15:0] addr, bit [31:0] data, output bit err);
    bit [31:0] unused;
    apb_access(1'b1, addr, data, 4'hF, unused, err);
  endtask

  task automatic apb_read_err(bit [15:0] addr, output bit [31:0] data, output bit err);
    apb_access(1'b0, addr, '0, 4'h0, data, err);
  endtask

  task automatic apb_write(bit [15:0] addr, bit [31:0] data);
    bit err;
    apb_write_err(addr, data, err);
    if (err) tb_error($sformatf("apb: write 0x%08h to 0x%04h refused", data, addr));
  endtask

  task automatic apb_read(bit [15:0] addr, output bit [31:0] data);
    bit err;
    apb_read_err(addr, data, err);
    if (err) tb_error($sformatf("apb: read of 0x%04h refused", addr));
  endtask

  `include "gly_fw.svh"
  `include "gly_smoke.svh"
`ifdef GLY_NETLIST
  // the test list reads checker counters and internal state of the RTL
  task automatic run_test(string name);
    tb_error($sformatf("test %s does not run on the netlist", name));
  endtask
`else
  `include "gly_tests.svh"
`endif

  // watchdog
  always @(posedge clk) begin
    if (cycle >= max_cycles && !test_done && max_cycles != 0) begin
      tb_error($sformatf("watchdog after %0d clocks", cycle));
      finish_test();
    end
  end

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 5_000_000;

    chan = new(seed, RANKS, GROUPS, GROUP_BITS, FINE_W);
    if ($test$plusargs("NO_SEAMLESS_DQS")) chan.seamless_dqs = 0;
    ctrl = new(seed);
    apb_rng = new(longint'(seed) * 19 + 1);
    u_ctrl.cfg = ctrl;
    u_ctrl.chan = chan;
    u_dram.chan = chan;
    u_dram.ctrl = ctrl;
    u_slice.chan = chan;
    fw_defaults();

    reset_dut(16);
    if (test_name == "smoke") begin
      test_smoke();
`ifndef GLY_NETLIST
      // the test list counts the checkers in ver_finish, which smoke does not reach
      if (ver_checker_failures() > 0)
        tb_error($sformatf("%0d bound checker failures", ver_checker_failures()));
`endif
    end else begin
      run_test(test_name);
    end
    finish_test();
  end

endmodule
