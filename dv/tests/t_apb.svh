  // APB access with no idle gap, returning the clocks of its phases
  task automatic ver_apb_timed(bit write, bit [15:0] addr, bit [31:0] data, output bit [31:0] rdata,
                               output bit err, output longint unsigned setup_cycle,
                               output longint unsigned done_cycle);
    while (apb_busy) @(posedge clk);
    apb_busy = 1;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= write ? 4'hF : 4'h0;
    @(posedge clk);
    setup_cycle = cycle;
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    done_cycle = cycle;
    rdata = prdata;
    err = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    apb_busy = 0;
  endtask

  task automatic ver_rw_check(bit [15:0] addr, bit [31:0] mask, bit [31:0] pattern);
    bit [31:0] word;
    ver_write(addr, pattern | ~mask);
    ver_read(addr, word);
    if (word != (pattern & mask))
      tb_error($sformatf("apb_regs: 0x%04h reads 0x%08h after writing 0x%08h (mask 0x%08h)", addr,
                         word, pattern | ~mask, mask));
  endtask

  task automatic ver_refused(bit [15:0] addr, bit [31:0] data, string why);
    bit [31:0] old_word;
    bit [31:0] new_word;
    bit err;
    bit read_err;
    ver_read_err(addr, old_word, read_err);
    ver_write_err(addr, data, err);
    ver_read_err(addr, new_word, read_err);
    if (!err) tb_error($sformatf("apb_regs: write to 0x%04h (%s) completed without pslverr", addr, why));
    if (new_word != old_word)
      tb_error($sformatf("apb_regs: refused write to 0x%04h (%s) changed it from 0x%08h to 0x%08h",
                         addr, why, old_word, new_word));
  endtask

  // CTRL without its write-one bits, which would start a program
  task automatic apb_ctrl_check(bit [31:0] value);
    bit [31:0] word;
    ver_write(REG_CTRL, value);
    ver_read(REG_CTRL, word);
    if (word != value) tb_error($sformatf("apb_regs: CTRL reads 0x%08h after writing 0x%08h", word, value));
  endtask

  task automatic t_apb_regs();
    gly_step_list_t steps;
    longint clocks;
    bit [31:0] word;
    bit [31:0] saved;
    bit [31:0] build;
    bit err;
    int code;
    int checked;
    bit [15:0] rw_addr[];
    bit [31:0] rw_mask[];
    bit [15:0] unmapped[];
    bit [15:0] read_only[];
    bit [1:0] apply_type;

    // reset values, 0 where the map states none
    build = {4'b0, 4'(FINE_W), 4'b0, 4'(GROUP_BITS), 3'b0, 5'(GROUPS), 5'b0, 3'(RANKS)};
    begin
      bit [15:0] addr[] = '{REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE,
                            REG_FAIL_INFO, REG_TRAFFIC, REG_LAT_RANGE, REG_STEP_TIMEOUT,
                            REG_CLEANUP_TIMEOUT, REG_WINDOW, REG_VREF_CFG, REG_RDPAT,
                            REG_TRAIN_ROW, REG_TRAIN_COL, REG_LVL_CFG, REG_GATE_CFG,
                            REG_GATE_PATTERN, REG_TRK_CFG, REG_TRK_OSC, REG_TRK_GAIN,
                            REG_SETTLE_CFG, REG_VREF_LIST, REG_VREF_LIST + 16'hC, REG_TRK_STATUS,
                            REG_TRK_RANGES, REG_PROG_BASE, REG_PROG_BASE + 16'h3C, REG_TABLE_BASE,
                            REG_TABLE_BASE + 16'h1F8, REG_LANE_BASE,
                            REG_LANE_BASE + 16'(4 * (LANES - 1)), REG_MRR_BASE};
      bit [31:0] value[] = '{ID_VALUE, build, 32'(((1 << RANKS) - 1) << 8), 32'h0, 32'h0, 32'h0,
                             32'h0, 32'h001F_0308, 32'h0, 32'h000F_FFFF, 32'h0000_1000,
                             32'h0000_0040, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0000_4000, 32'h0100_0000,
                             32'h0, 32'h0,
                             32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0,
                             32'h0, 32'h0000_7FFF, 32'h0000_7FFF, 32'h0};
      foreach (addr[i]) begin
        ver_read(addr[i], word);
        if (word != value[i])
          tb_error($sformatf("apb_regs: 0x%04h resets to 0x%08h, expected 0x%08h", addr[i], word,
                             value[i]));
      end
    end
    for (int r = 0; r < RANKS; r++) begin
      ver_read(REG_STEP_STATUS + 16'(4 * r), word);
      if (word != 0) tb_error($sformatf("apb_regs: STEP_STATUS[%0d] resets to 0x%08h", r, word));
      ver_read(REG_GROUP_FAIL + 16'(4 * r), word);
      if (word != 0) tb_error($sformatf("apb_regs: GROUP_FAIL[%0d] resets to 0x%08h", r, word));
      for (int l = 0; l < LANES; l += 13) begin
        ver_read(gly_ref_pkg::result_address(r, l % 2, l), word);
        if (word != 0) tb_error($sformatf("apb_regs: RESULT rank %0d lane %0d reads 0x%08h", r, l, word));
        ver_code_read(r, CODE_RD, l, code);
        if (code != gly_ref_pkg::code_centre(FINE_W))
          tb_error($sformatf("apb_regs: read code rank %0d lane %0d resets to %0d", r, l, code));
        ver_code_read(r, CODE_WR, l, code);
        if (code != gly_ref_pkg::code_centre(FINE_W))
          tb_error($sformatf("apb_regs: write code rank %0d lane %0d resets to %0d", r, l, code));
      end
      for (int g = 0; g < GROUPS; g += 7) begin
        ver_read(gly_ref_pkg::eye_map_address(r, g, g % 16), word);
        if (word != 0) tb_error($sformatf("apb_regs: EYE_MAP rank %0d group %0d reads 0x%08h", r, g, word));
        ver_code_read(r, CODE_RE, g, code);
        if (code != 0) tb_error($sformatf("apb_regs: receive-enable code rank %0d group %0d resets to %0d", r, g, code));
        ver_code_read(r, CODE_WDQS, g, code);
        if (code != gly_ref_pkg::code_centre(FINE_W))
          tb_error($sformatf("apb_regs: write DQS code rank %0d group %0d resets to %0d", r, g, code));
        ver_code_read(r, CODE_VREF, g, code);
        if (code != 64) tb_error($sformatf("apb_regs: Vref rank %0d group %0d resets to %0d", r, g, code));
      end
    end

    // read and write, reserved bits read 0
    rw_addr = '{REG_IRQ_ENABLE, REG_STEP_TIMEOUT, REG_CLEANUP_TIMEOUT, REG_WINDOW, REG_RDPAT,
                REG_TRAIN_ROW, REG_TRAIN_COL, REG_LVL_CFG, REG_GATE_CFG, REG_GATE_PATTERN,
                REG_TRK_CFG, REG_TRK_OSC, REG_TRK_GAIN, REG_SETTLE_CFG, REG_VREF_LIST,
                REG_VREF_LIST + 16'h4, REG_VREF_LIST + 16'h8, REG_VREF_LIST + 16'hC, REG_LATENCY,
                REG_TRK_RANGES, REG_LANE_BASE, REG_LANE_BASE + 16'(4 * (LANES - 1))};
    rw_mask = '{32'h0000_01FF, 32'hFFFF_FFFF, 32'h0000_FFFF, 32'h03FF_03FF, 32'h0000_FFFF,
                32'h1F03_FFFF, 32'h0000_07FF, 32'h0000_FF3F, 32'h0FFF_F3FF, 32'hFFFF_FFFF,
                32'hFFFF_00FF, 32'hFFFF_FFFF, 32'h0000_FFFF, 32'h0000_00FF, 32'h7F7F_7F7F,
                32'h7F7F_7F7F, 32'h7F7F_7F7F, 32'h7F7F_7F7F, 32'h0000_03FF, 32'h07FF_07FF,
                32'h0007_7FFF, 32'h0007_7FFF};
    foreach (rw_addr[i]) begin
      ver_read(rw_addr[i], saved);
      ver_rw_check(rw_addr[i], rw_mask[i], 32'hA5C3_5A3C);
      ver_rw_check(rw_addr[i], rw_mask[i], 32'h5A3C_A5C3);
      ver_write(rw_addr[i], saved);
    end
    ver_read(REG_TRAFFIC, saved);
    ver_rw_check(REG_TRAFFIC, 32'h00FF_1F3F, 32'h00AA_1F20);
    ver_rw_check(REG_TRAFFIC, 32'h00FF_1F3F, 32'h0055_0101);
    ver_write(REG_TRAFFIC, saved);
    ver_rw_check(REG_LAT_RANGE, 32'h03FF_03FF, 32'h011F_0100);
    ver_rw_check(REG_LAT_RANGE, 32'h03FF_03FF, 32'h0014_0005);
    ver_rw_check(REG_VREF_CFG, 32'h0000_01FF, 32'h0000_0105);
    ver_rw_check(REG_VREF_CFG, 32'h0000_01FF, 32'h0000_0010);
    apb_ctrl_check(32'h0000_0310);
    apb_ctrl_check(32'h0000_0100);

    // program and table fields, table word 3 reads 0
    for (int e = 0; e < PROG_ENTRIES; e++) begin
      ver_rw_check(REG_PROG_BASE + 16'(8 * e), 32'h003F_1F0F, 32'h5EED_0000 ^ 32'(e * 'h1357));
      ver_rw_check(REG_PROG_BASE + 16'(8 * e + 4), 32'h3F1F_3F1F, 32'hC0DE_0000 ^ 32'(e * 'h2468));
    end
    for (int i = 0; i < gly_ref_pkg::TABLE_SIZE; i += 5) begin
      ver_rw_check(REG_TABLE_BASE + 16'(16 * i), 32'hFFFF_FF1F, 32'h1234_5678 ^ 32'(i * 'h10101));
      ver_rw_check(REG_TABLE_BASE + 16'(16 * i + 4), 32'h0003_FFFF, 32'h1234_5679 ^ 32'(i * 'h10101));
      ver_rw_check(REG_TABLE_BASE + 16'(16 * i + 8), 32'h001F_07FF, 32'h1234_567A ^ 32'(i * 'h10101));
      ver_rw_check(REG_TABLE_BASE + 16'(16 * i + 12), 32'h0, 32'hFFFF_FFFF);
    end

    // byte strobes
    ver_read(REG_TRAFFIC, saved);
    ver_write_strobe(REG_TRAFFIC, 32'hFFFF_FFFF, 4'h2, err);
    ver_read(REG_TRAFFIC, word);
    if (err || word != ((saved & ~32'h0000_FF00) | 32'h0000_1F00))
      tb_error($sformatf("apb_regs: TRAFFIC 0x%08h after a byte 1 write over 0x%08h", word, saved));
    ver_write(REG_TRAFFIC, saved);

    // read-only registers refuse writes
    read_only = '{REG_ID, REG_BUILD, REG_STATUS, REG_FAIL_INFO, REG_TRK_STATUS, REG_STEP_STATUS,
                  REG_GROUP_FAIL, REG_MRR_BASE, gly_ref_pkg::result_address(0, 0, 0),
                  gly_ref_pkg::result_address(RANKS - 1, 1, LANES - 1),
                  gly_ref_pkg::eye_map_address(0, 0, 0)};
    foreach (read_only[i]) ver_refused(read_only[i], 32'hFFFF_FFFF, "read-only");

    // unmapped addresses, including ranks, lanes and groups the build does not have
    unmapped = '{16'h0018, 16'h008C, 16'h0090, 16'h009C, 16'h00C0, 16'h00FC, 16'h0140, 16'h01FC,
                 16'h0A00, 16'h1000, 16'h1FFC, 16'h6000, 16'h7FFC, 16'hC000, 16'hFFFC,
                 REG_LANE_BASE + 16'(4 * LANES), REG_MRR_BASE + 16'(4 * GROUPS),
                 gly_ref_pkg::result_address(0, 0, LANES), gly_ref_pkg::result_address(0, 1, LANES),
                 gly_ref_pkg::eye_map_address(0, GROUPS, 0), code_address(0, CODE_RD, LANES),
                 code_address(0, CODE_WR, LANES), code_address(0, CODE_RE, GROUPS),
                 code_address(0, CODE_WDQS, GROUPS), code_address(0, CODE_VREF, GROUPS)};
    if (RANKS < 4) begin
      bit [15:0] absent[] = '{REG_LATENCY + 16'(4 * RANKS), REG_STEP_STATUS + 16'(4 * RANKS),
                              REG_GROUP_FAIL + 16'(4 * RANKS), REG_MRR_BASE + 16'('h80 * RANKS),
                              gly_ref_pkg::result_address(RANKS, 0, 0),
                              gly_ref_pkg::eye_map_address(RANKS, 0, 0), code_address(RANKS, CODE_RD, 0)};
      unmapped = {unmapped, absent};
    end
    checked = 0;
    foreach (unmapped[i]) begin
      ver_read_err(unmapped[i], word, err);
      if (!err) tb_error($sformatf("apb_regs: read of unmapped 0x%04h completed without pslverr", unmapped[i]));
      ver_write_err(unmapped[i], 32'hFFFF_FFFF, err);
      if (!err) tb_error($sformatf("apb_regs: write to unmapped 0x%04h completed without pslverr", unmapped[i]));
      checked++;
    end

    // interrupt status, enable and clear
    ver_setup(.n(4));
    steps = '{STEP_TABLE};
    ver_program(steps);
    ver_start(4'b0001);
    ver_wait_idle(100000, clocks);
    ver_write(REG_IRQ_ENABLE, 32'h0);
    wait_clocks(2);
    if (irq) tb_error("apb_regs: irq with IRQ_ENABLE 0");
    ver_expect_irq(0, 1, "apb_regs PROG_DONE");
    ver_write(REG_IRQ_ENABLE, 32'h1);
    wait_clocks(2);
    if (!irq) tb_error("apb_regs: no irq with PROG_DONE set and enabled");
    ver_write(REG_IRQ_STATUS, 32'h2);
    ver_expect_irq(0, 1, "apb_regs PROG_DONE after clearing another bit");
    ver_write(REG_IRQ_STATUS, 32'h1);
    ver_expect_irq(0, 0, "apb_regs PROG_DONE after its W1C");
    wait_clocks(2);
    if (irq) tb_error("apb_regs: irq still up after the W1C");
    ver_write(REG_IRQ_ENABLE, 32'h0);

    // configuration is refused while a program runs
    chan.randomize_target(1.0, 3.0, 0.4, 0.6, 3);
    ver_backpressure();
    ver_setup(.n(4));
    steps = '{STEP_TABLE, STEP_READ_EYE};
    ver_program(steps);
    ver_start(4'b0001);
    do ver_read(REG_STATUS, word);
    while (word[0] && word[19:16] != 4'(STEP_READ_EYE));
    if (!word[0] || word[10:8] != 3'd1 || word[13:12] != 2'd0)
      tb_error($sformatf("apb_regs: STATUS 0x%08h during the read eye", word));
    begin
      bit [15:0] busy_addr[] = '{REG_TRAFFIC, REG_LAT_RANGE, REG_STEP_TIMEOUT, REG_WINDOW,
                                 REG_VREF_LIST, REG_LATENCY, REG_TRK_RANGES, REG_PROG_BASE + 16'h8,
                                 REG_TABLE_BASE, REG_LANE_BASE, code_address(0, CODE_RD, 0)};
      foreach (busy_addr[i]) ver_refused(busy_addr[i], 32'h0000_0101, "while busy");
    end
    ver_read(REG_CTRL, saved);
    ver_write_err(REG_CTRL, 32'h0000_0311, err);
    ver_read(REG_CTRL, word);
    if (!err || word != saved)
      tb_error($sformatf("apb_regs: START while busy: err %0d, CTRL 0x%08h was 0x%08h", err, word, saved));
    ver_write_err(REG_CTRL, 32'h0000_0210, err);
    ver_read(REG_CTRL, word);
    if (word != saved)
      tb_error($sformatf("apb_regs: CTRL write while busy changed CTRL to 0x%08h from 0x%08h", word, saved));
    ver_write_err(REG_IRQ_ENABLE, 32'h0000_01FF, err);
    ver_read(REG_IRQ_ENABLE, word);
    if (err || word != 32'h1FF) tb_error("apb_regs: IRQ_ENABLE not writable while busy");
    ver_write(REG_IRQ_ENABLE, 32'h0);
    ver_ctrl_write(32'h2);
    ver_wait_idle(RUN_LIMIT, clocks);
    ver_expect_status(0, 1, SST_ABORTED, "apb_regs abort");

    // code window writes reach the ports through a firmware window
    begin
      int rank;
      int old_code;
      rank = RANKS - 1;
      ver_code_read(rank, CODE_RD, 5, old_code);
      ver_code_write(rank, CODE_RD, 5, 77);
      ver_code_write(rank, CODE_WR, 9, 200);
      ver_code_write(rank, CODE_RE, 1, 1000);
      ver_code_write(rank, CODE_WDQS, 3, 100);
      ver_code_write(rank, CODE_VREF, 2, 32'hFFFF_FF32);
      ver_code_read(rank, CODE_RD, 5, code);
      if (code != old_code)
        tb_error($sformatf("apb_regs: code window reads %0d before APPLY, active is %0d", code, old_code));
      ver_write_strobe(code_address(rank, CODE_RD, 6), 32'd99, 4'h1, err);
      if (!err) tb_error("apb_regs: code window write with partial strobes completed without pslverr");
      apply_type = 2'd3;
      fork
        begin
          wait (phyupd_req);
          apply_type = phyupd_type;
        end
      join_none
      ver_apply();
      if (apply_type != 2'd2) tb_error($sformatf("apb_regs: APPLY window has phyupd_type %0d", apply_type));
      if (port_rd(rank, 5) != 77 || port_wr(rank, 9) != 200 || port_vref(rank, 2) != 50
          || {re_coarse[rank][1], re_fine[rank][1]} != (RE_COARSE_W + FINE_W)'(1000)
          || {wdqs_coarse[rank][3], wdqs_fine[rank][3]} != (COARSE_W + FINE_W)'(100))
        tb_error("apb_regs: code window values not on the ports after APPLY");
      if (port_rd(rank, 6) != gly_ref_pkg::code_centre(FINE_W))
        tb_error("apb_regs: refused code window write reached the port");
      ver_code_read(rank, CODE_RD, 5, code);
      if (code != 77) tb_error($sformatf("apb_regs: code window reads %0d after APPLY", code));
    end

    // START clears the step status of the last run
    ver_step_status(0, 1, code);
    if (code != SST_ABORTED) tb_error($sformatf("apb_regs: aborted entry has status %0d", code));
    steps = '{STEP_TABLE};
    ver_program(steps);
    ver_start(4'b0001);
    ver_wait_idle(100000, clocks);
    ver_expect_status(0, 0, SST_OK, "apb_regs second run");
    ver_expect_status(0, 1, SST_NONE, "apb_regs second run");

    ver_note = $sformatf("%0d RW registers, %0d read-only, %0d unmapped addresses checked",
                         rw_addr.size() + 3, read_only.size(), checked);
  endtask

  // results, eye map and IRQ_STATUS meeting engine writes
  localparam int W1C_WINDOWS = 512;

  task automatic t_apb_conflicts();
    gly_step_list_t steps;
    longint clocks;
    bit [31:0] word;
    bit err;
    longint unsigned setup_cycle;
    longint unsigned done_cycle;
    longint unsigned event_cycle;
    longint unsigned clear_cycle;
    longint unsigned ack_rise;
    int overlaps;
    int longest;
    int reads;
    int coincidences;
    int lost;
    int stale;
    int offset;
    bit [31:0] seen[int];
    bit [31:0] final_word;

    chan.randomize_target(1.0, 3.0, 0.4, 0.6, 3);
    ver_backpressure();
    ver_setup(.n(4));
    steps = '{STEP_TABLE, STEP_READ_EYE};
    ver_program(steps);
    ver_load_cfg();
    ver_start(4'b0001);
    wait (dut.evt.busy);

    // reads of the results and eye map while the engine writes them
    overlaps = 0;
    longest = 0;
    reads = 0;
    while (dut.evt.busy || reads == 0) begin
      bit [15:0] addr;
      bit overlapped;
      int lane;
      lane = reads % LANES;
      addr = (reads % 4 == 3) ? gly_ref_pkg::eye_map_address(0, lane % GROUPS, 0)
                              : gly_ref_pkg::result_address(0, 0, lane);
      overlapped = 0;
      fork
        ver_apb_timed(1'b0, addr, 32'h0, word, err, setup_cycle, done_cycle);
        begin
          while (psel !== 1'b1) @(posedge clk);
          while (psel === 1'b1) begin
            if (dut.evt.res_we || dut.evt.map_we) overlapped = 1;
            @(posedge clk);
          end
        end
      join
      if (err) tb_error($sformatf("apb_conflicts: read of 0x%04h refused", addr));
      if (overlapped) overlaps++;
      if (int'(done_cycle - setup_cycle) > longest) longest = int'(done_cycle - setup_cycle);
      if (word != 0) begin
        if (seen.exists(addr) && seen[addr] != word)
          tb_error($sformatf("apb_conflicts: 0x%04h read 0x%08h after 0x%08h", addr, word, seen[addr]));
        seen[addr] = word;
      end
      reads++;
    end
    ver_wait_idle(RUN_LIMIT, clocks);
    foreach (seen[addr]) begin
      ver_read(16'(addr), final_word);
      if (final_word != seen[addr])
        tb_error($sformatf("apb_conflicts: 0x%04h read 0x%08h during the burst, 0x%08h after", addr,
                           seen[addr], final_word));
    end
    if (longest > LANES + 4 + 4)
      tb_error($sformatf("apb_conflicts: a results read took %0d clocks, bound %0d", longest, LANES + 8));
    if (overlaps == 0) tb_error("apb_conflicts: no read met an engine write");

    // ACK_DROP events against W1C writes of the same bit
    ctrl.early_close_pct = 100;
    coincidences = 0;
    lost = 0;
    stale = 0;
    event_cycle = 0;
    clear_cycle = 0;
    offset = 0;
    fork
      forever begin
        @(posedge clk);
        if (dut.evt.ev_ack_drop) event_cycle = cycle;
      end
    join_none
    ver_start(4'b0001);
    wait (dut.evt.busy);
    while (dut.evt.busy || offset == 0) begin
      longint unsigned read_setup;
      longint unsigned unused;
      longint unsigned event_before;
      wait (phyupd_ack || !dut.evt.busy);
      if (!dut.evt.busy) break;
      ack_rise = cycle;
      repeat (offset % 8) @(posedge clk);
      ver_apb_timed(1'b1, REG_IRQ_STATUS, 32'h40, word, err, setup_cycle, done_cycle);
      clear_cycle = done_cycle;
      @(negedge clk);
      event_before = event_cycle;
      if (event_before == clear_cycle) coincidences++;
      ver_apb_timed(1'b0, REG_IRQ_STATUS, 32'h0, word, err, read_setup, unused);
      // Events up to the clearing cycle must survive. An event a clock or two
      // before it may have been cleared, and one during the read may not show.
      if (event_before >= clear_cycle && event_before < read_setup && !word[6]) begin
        lost++;
        tb_error($sformatf("apb_conflicts: ACK_DROP at clock %0d lost to the W1C at clock %0d",
                           event_before, clear_cycle));
      end
      if (event_cycle + 2 < clear_cycle && word[6]) begin
        stale++;
        tb_error($sformatf("apb_conflicts: ACK_DROP still set after the W1C at clock %0d", clear_cycle));
      end
      offset++;
      wait (!phyupd_ack);
      if (offset == W1C_WINDOWS) ver_ctrl_write(32'h2);
    end
    ver_wait_idle(RUN_LIMIT, clocks);
    if (coincidences == 0) tb_error("apb_conflicts: no ACK_DROP event met its W1C in one cycle");
    ver_note = $sformatf("%0d reads, %0d met engine writes, longest %0d clocks; %0d W1C windows, %0d in the event cycle, %0d lost",
                         reads, overlaps, longest, offset, coincidences, lost);
  endtask
