module gly_regs_tb
  import gly_pkg::*;
#(
  parameter int RANKS = 2,
  parameter int GROUPS = 20,
  parameter int GROUP_BITS = 4,
  parameter int FINE_W = 6
);

  localparam int LANES = GROUPS * GROUP_BITS;
  localparam int CODE_W = COARSE_W + FINE_W;
  localparam int RE_W = RE_COARSE_W + FINE_W;
  localparam int NORMAL_LIMIT = 4;
  localparam int CONFLICT_LIMIT = LANES + 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  always #5 clk = ~clk;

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
  ) shw ();

  gly_regs #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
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
    .cfg(cfg.regs),
    .evt(evt.regs),
    .code(code.user),
    .shw(shw.src)
  );

  // bookkeeping
  int errors = 0;
  int checks = 0;
  longint unsigned cycle = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 40) $display("ERROR: cycle %0d: %s", cycle, what);
    end
  endfunction

  always @(posedge clk) cycle++;

  // stimulus on the other ports
  logic [RANKS-1:0][ LANES-1:0][CODE_W-1:0] code_rd = '0;
  logic [RANKS-1:0][ LANES-1:0][CODE_W-1:0] code_wr = '0;
  logic [RANKS-1:0][GROUPS-1:0][  RE_W-1:0] code_re = '0;
  logic [RANKS-1:0][GROUPS-1:0][CODE_W-1:0] code_wdqs = '0;
  logic [RANKS-1:0][GROUPS-1:0][VREF_W-1:0] code_vref = '0;

  assign code.rd = code_rd;
  assign code.wr = code_wr;
  assign code.re = code_re;
  assign code.wdqs = code_wdqs;
  assign code.vref = code_vref;
  assign code.dirty_any = 1'b0;

  task automatic evt_idle();
    evt.busy = 0;
    evt.tracking = 0;
    evt.stuck = 0;
    evt.prog_idx = 0;
    evt.cur_rank = 0;
    evt.cur_step = STEP_END;
    evt.step_end = 0;
    evt.step_status = SST_NONE;
    evt.prog_end = 0;
    evt.ev_item_fail = 0;
    evt.ev_step_fail = 0;
    evt.ev_timeout = 0;
    evt.ev_aborted = 0;
    evt.ev_stuck = 0;
    evt.fail_info = 0;
    evt.grp_fail_we = 0;
    evt.grp_fail_rank = 0;
    evt.grp_fail_group = 0;
    evt.lat_we = 0;
    evt.lat_rank = 0;
    evt.lat_value = 0;
    evt.res_we = 0;
    evt.res_rank = 0;
    evt.res_kind = 0;
    evt.res_lane = 0;
    evt.res_data = 0;
    evt.map_we = 0;
    evt.map_rank = 0;
    evt.map_group = 0;
    evt.map_point = 0;
    evt.map_data = 0;
    evt.dirty = 0;
    evt.win_active = 0;
    evt.ev_ack_drop = 0;
    evt.ev_clamp = 0;
    evt.ev_apply_done = 0;
    evt.mrr_value = '0;
    evt.trk_status = 0;
    evt.ev_osc_reject = 0;
  endtask

  // reference model of the register map
  bit [31:0] m_rw[bit [15:0]];
  bit m_trk_en;
  bit m_settle_en;
  bit [3:0] m_rank_en;
  bit [8:0] m_irq_status;
  bit [2:0] m_step_status[RANKS][PROG_ENTRIES];
  bit [GROUPS-1:0] m_group_fail[RANKS];
  bit [2:0] m_last_status;
  bit [29:0] m_result[RANKS][2][LANES];
  bit m_result_valid[RANKS][2][LANES];
  bit [15:0] m_map[RANKS][GROUPS][16];
  bit m_map_valid[RANKS][GROUPS][16];
  int m_starts;
  int m_aborts;
  int m_applies;

  typedef struct {
    code_kind_e kind;
    int rank;
    int index;
    bit [31:0] value;
  } shadow_write_t;

  shadow_write_t m_shadow_q[$];

  typedef enum {
    A_NONE,
    A_RO,
    A_RW,
    A_CONFIG,
    A_CTRL,
    A_W1C
  } access_e;

  function automatic bit is_lane_page(bit [15:0] a);
    return a >= 16'h0400 && a < 16'h0800;
  endfunction

  // access class of a word address, straight from the register map
  function automatic access_e map_access(bit [15:0] a);
    int rank;
    if (a < 16'h0100) begin
      case (a)
        16'h0000, 16'h0004, 16'h000C, 16'h001C, 16'h0080: return A_RO;
        16'h0008: return A_CTRL;
        16'h0010: return A_W1C;
        16'h0014: return A_RW;
        16'h0084, 16'h0088, 16'h0094, 16'h0098: return A_CONFIG;
        default: ;
      endcase
      if (a >= 16'h0020 && a <= 16'h006C) return A_CONFIG;
      rank = (a & 16'h000F) >> 2;
      if (a >= 16'h0070 && a <= 16'h007C && rank < RANKS) return A_CONFIG;
      if (a >= 16'h00A0 && a <= 16'h00BC && rank < RANKS) return A_RO;
      return A_NONE;
    end
    if (a >= 16'h0100 && a < 16'h0140) return A_CONFIG;
    if (a >= 16'h0200 && a < 16'h0400) return A_CONFIG;
    if (is_lane_page(a)) return ((a - 16'h0400) >> 2) < LANES ? A_CONFIG : A_NONE;
    if (a >= 16'h0800 && a < 16'h0A00) begin
      return (((a - 16'h0800) >> 7) < RANKS && ((a >> 2) & 31) < GROUPS) ? A_RO : A_NONE;
    end
    if (a >= 16'h2000 && a < 16'h4000) begin
      return (((a - 16'h2000) >> 11) < RANKS && ((a >> 2) & 255) < LANES) ? A_RO : A_NONE;
    end
    if (a >= 16'h4000 && a < 16'h6000) begin
      return (((a - 16'h4000) >> 11) < RANKS && ((a >> 6) & 31) < GROUPS) ? A_RO : A_NONE;
    end
    if (a >= 16'h8000 && a < 16'hC000) begin
      if (((a - 16'h8000) >> 12) >= RANKS) return A_NONE;
      if ((a & 16'h0FFF) < 16'h0800) return ((a >> 2) & 255) < LANES ? A_CONFIG : A_NONE;
      if ((a & 16'h0FFF) < 16'h0980) return ((a >> 2) & 31) < GROUPS ? A_CONFIG : A_NONE;
      return A_NONE;
    end
    return A_NONE;
  endfunction

  function automatic bit is_code(bit [15:0] a);
    return a >= 16'h8000 && a < 16'hC000;
  endfunction

  // writable bits and reset values of plain read-write words
  function automatic bit [31:0] rw_mask(bit [15:0] a);
    if (a >= 16'h0100 && a < 16'h0140) return a[2] ? 32'h3F1F_3F1F : 32'h003F_1F0F;
    if (a >= 16'h0200 && a < 16'h0400) begin
      case (a[3:2])
        2'd0: return 32'hFFFF_FF1F;
        2'd1: return 32'h0003_FFFF;
        2'd2: return 32'h001F_07FF;
        default: return 32'h0;
      endcase
    end
    if (is_lane_page(a)) return 32'h0007_7FFF;
    if (a >= 16'h0070 && a <= 16'h007C) return 32'h0000_03FF;
    if (a >= 16'h0060 && a <= 16'h006C) return 32'h7F7F_7F7F;
    case (a)
      16'h0014: return 32'h0000_01FF;
      16'h0020: return 32'h00FF_1F3F;
      16'h0024: return 32'h03FF_03FF;
      16'h0028: return 32'hFFFF_FFFF;
      16'h002C: return 32'h0000_FFFF;
      16'h0030: return 32'h03FF_03FF;
      16'h0034: return 32'h0000_01FF;
      16'h0038: return 32'h0000_FFFF;
      16'h003C: return 32'h1F03_FFFF;
      16'h0040: return 32'h0000_07FF;
      16'h0044: return 32'h0000_FF3F;
      16'h0048: return 32'h0FFF_F3FF;
      16'h004C: return 32'hFFFF_FFFF;
      16'h0050: return 32'hFFFF_00FF;
      16'h0054: return 32'hFFFF_FFFF;
      16'h0058: return 32'h0000_FFFF;
      16'h005C: return 32'h0000_00FF;
      16'h0084: return 32'h07FF_07FF;
      16'h0088: return 32'hFFFF_FFFF;
      16'h0094: return 32'hFFFF_0FFF;
      16'h0098: return 32'h0FFF_FF07;
      default:  return 32'h0;
    endcase
  endfunction

  function automatic bit [31:0] rw_reset(bit [15:0] a);
    if (is_lane_page(a)) return 32'h0000_7FFF;
    case (a)
      16'h0020: return (31 << 16) | (3 << 8) | 8;
      16'h0028: return 32'h000F_FFFF;
      16'h002C: return 4096;
      16'h0030: return 64;
      16'h0044: return 4 << 12;
      16'h0048: return 1 << 24;
      16'h0088: return 4500;
      16'h0094: return 32'h0430_0718;
      16'h0098: return 32'h0840_1802;
      default:  return 0;
    endcase
  endfunction

  function automatic bit [31:0] rw_value(bit [15:0] a);
    if (m_rw.exists(a)) return m_rw[a];
    return rw_reset(a);
  endfunction

  function automatic void model_reset();
    m_rw.delete();
    m_trk_en = 0;
    m_settle_en = 0;
    m_rank_en = 4'((1 << RANKS) - 1);
    m_irq_status = 0;
    m_last_status = 0;
    for (int r = 0; r < RANKS; r++) begin
      m_group_fail[r] = 0;
      for (int e = 0; e < PROG_ENTRIES; e++) m_step_status[r][e] = 0;
      for (int k = 0; k < 2; k++) begin
        for (int l = 0; l < LANES; l++) m_result_valid[r][k][l] = 0;
      end
      for (int g = 0; g < GROUPS; g++) begin
        for (int p = 0; p < 16; p++) m_map_valid[r][g][p] = 0;
      end
    end
    m_shadow_q.delete();
  endfunction

  function automatic void model_start();
    m_starts++;
    m_last_status = 0;
    for (int r = 0; r < RANKS; r++) begin
      m_group_fail[r] = 0;
      for (int e = 0; e < PROG_ENTRIES; e++) m_step_status[r][e] = 0;
      if (m_rank_en[r]) begin
        for (int k = 0; k < 2; k++) begin
          for (int l = 0; l < LANES; l++) m_result_valid[r][k][l] = 0;
        end
        for (int g = 0; g < GROUPS; g++) begin
          for (int p = 0; p < 16; p++) m_map_valid[r][g][p] = 0;
        end
      end
    end
  endfunction

  function automatic bit [31:0] strobe_bits(bit [3:0] strb);
    bit [31:0] m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{strb[b]}};
    return m;
  endfunction

  function automatic bit [31:0] code_value(bit [15:0] a);
    int rank = (a - 16'h8000) >> 12;
    int ofs = a & 16'h0FFF;
    int lane = (a >> 2) & 255;
    int group = (a >> 2) & 31;
    if (ofs < 16'h0400) return 32'(code_rd[rank][lane]);
    if (ofs < 16'h0800) return 32'(code_wr[rank][lane]);
    if (ofs < 16'h0880) return 32'(code_re[rank][group]);
    if (ofs < 16'h0900) return 32'(code_wdqs[rank][group]);
    return 32'(code_vref[rank][group]);
  endfunction

  function automatic bit [31:0] model_read(bit [15:0] a);
    bit [31:0] d = 0;
    int rank;
    if (map_access(a) == A_NONE) return 0;
    case (a)
      16'h0000: return 32'h474C_5901;
      16'h0004: return (FINE_W << 24) | (GROUP_BITS << 16) | (GROUPS << 8) | RANKS;
      16'h0008: return (32'(m_rank_en) << 8) | (m_settle_en << 4) | (m_trk_en << 3);
      16'h000C: begin
        d[0] = evt.busy;
        d[1] = evt.tracking;
        d[2] = evt.dirty;
        d[3] = evt.win_active;
        d[4] = evt.stuck;
        d[10:8] = evt.prog_idx;
        d[13:12] = evt.cur_rank;
        d[19:16] = evt.cur_step;
        d[22:20] = m_last_status;
        return d;
      end
      16'h0010: return 32'(m_irq_status);
      16'h001C: return evt.fail_info;
      16'h0080: return evt.trk_status;
      default:  ;
    endcase
    if (a >= 16'h00A0 && a < 16'h00B0) begin
      rank = (a >> 2) & 3;
      for (int e = 0; e < PROG_ENTRIES; e++) d[4*e+:3] = m_step_status[rank][e];
      return d;
    end
    if (a >= 16'h00B0 && a < 16'h00C0) return 32'(m_group_fail[(a>>2)&3]);
    if (a >= 16'h0800 && a < 16'h0A00) return 32'(evt.mrr_value[(a-16'h0800)>>7][(a>>2)&31]);
    if (a >= 16'h2000 && a < 16'h4000) begin
      rank = (a - 16'h2000) >> 11;
      if (!m_result_valid[rank][a[10]][(a>>2)&255]) return 0;
      return 32'(m_result[rank][a[10]][(a>>2)&255]);
    end
    if (a >= 16'h4000 && a < 16'h6000) begin
      rank = (a - 16'h4000) >> 11;
      if (!m_map_valid[rank][(a>>6)&31][(a>>2)&15]) return 0;
      return 32'(m_map[rank][(a>>6)&31][(a>>2)&15] & 16'h9FFF);
    end
    if (is_code(a)) return code_value(a);
    return rw_value(a) & rw_mask(a);
  endfunction

  // returns the expected pslverr and applies an accepted write
  function automatic bit model_write(bit [15:0] a, bit [31:0] d, bit [3:0] strb);
    access_e acc = map_access(a);
    bit [31:0] m = strobe_bits(strb);
    bit active = evt.busy || evt.tracking;
    shadow_write_t sw;
    case (acc)
      A_NONE, A_RO: return 1;
      A_CONFIG: begin
        if (active) return 1;
        if (is_code(a)) begin
          if (strb != 4'hF) return 1;
          sw.rank  = (a - 16'h8000) >> 12;
          sw.index = (a & 16'h0FFF) < 16'h0800 ? (a >> 2) & 255 : (a >> 2) & 31;
          case ((a & 16'h0FFF) >> 7)
            16, 17, 18: begin
              sw.kind = ((a & 16'h0FFF) < 16'h0880) ? CODE_RE :
                  ((a & 16'h0FFF) < 16'h0900) ? CODE_WDQS : CODE_VREF;
            end
            default: sw.kind = ((a & 16'h0FFF) < 16'h0400) ? CODE_RD : CODE_WR;
          endcase
          case (sw.kind)
            CODE_RE:   sw.value = d & ((1 << RE_W) - 1);
            CODE_VREF: sw.value = d & ((1 << VREF_W) - 1);
            default:   sw.value = d & ((1 << CODE_W) - 1);
          endcase
          m_shadow_q.push_back(sw);
          return 0;
        end
        m_rw[a] = (rw_value(a) & ~(m & rw_mask(a))) | (d & m & rw_mask(a));
        return 0;
      end
      A_RW: begin
        m_rw[a] = (rw_value(a) & ~(m & rw_mask(a))) | (d & m & rw_mask(a));
        return 0;
      end
      A_W1C: begin
        m_irq_status &= ~9'(d & m);
        return 0;
      end
      A_CTRL: begin
        if (strb[0] && d[0] && (active || evt.stuck)) return 1;
        if (strb[0]) begin
          if (d[1]) m_aborts++;
          m_trk_en = d[3];
          if (!active) begin
            m_settle_en = d[4];
            if (d[2]) m_applies++;
          end
        end
        if (strb[1] && !active) m_rank_en = 4'(d[8+:RANKS]);
        if (strb[0] && d[0]) model_start();
        return 0;
      end
      default: return 1;
    endcase
  endfunction

  // cfg outputs against the model
  function automatic void check_cfg();
    bit [31:0] w;
    bit [31:0] w1;
    bit [31:0] w2;
    bit ok = 1;
    w = rw_value(16'h0020);
    ok &= cfg.n_reads == w[5:0] && cfg.passes == w[11:8] && cfg.pat_rd_cmd == w[12] &&
        cfg.pat_mra == w[23:16];
    w = rw_value(16'h0024);
    ok &= cfg.lat_lo == w[9:0] && cfg.lat_hi == w[25:16];
    ok &= cfg.step_timeout == rw_value(16'h0028);
    ok &= cfg.cleanup_timeout == (rw_value(16'h002C) & 32'hFFFF);
    w = rw_value(16'h0030);
    ok &= cfg.win_len == w[9:0] && cfg.err_thresh == w[25:16];
    w = rw_value(16'h0034);
    ok &= cfg.vref_nominal == w[3:0] && cfg.vref_count == w[8:4];
    w = rw_value(16'h0038);
    ok &= cfg.rdpat_seed0 == w[7:0] && cfg.rdpat_seed1 == w[15:8];
    w = rw_value(16'h003C);
    ok &= cfg.train_row == w[17:0] && cfg.train_bank == w[28:24];
    ok &= cfg.train_col == (rw_value(16'h0040) & 32'h7FF);
    w = rw_value(16'h0044);
    ok &= cfg.lvl_fb_delay == w[5:0] && cfg.lvl_strobes == w[11:8] && cfg.lvl_stable == w[15:12];
    w = rw_value(16'h0048);
    ok &= cfg.gate_reads == w[3:0] && cfg.gate_pat_len == w[9:4] && cfg.gate_pre_beats == w[15:12] &&
        cfg.gate_fraction == w[23:16] && cfg.gate_gap == w[27:24];
    ok &= cfg.gate_pattern == rw_value(16'h004C);
    w = rw_value(16'h0050);
    ok &= cfg.trk_ki_shift == w[7:4] && cfg.trk_interval == w[31:16];
    w = rw_value(16'h0054);
    ok &= cfg.trk_osc_period == w[15:0] && cfg.trk_osc_wait == w[31:16];
    ok &= cfg.trk_wr_gain == (rw_value(16'h0058) & 32'hFFFF);
    ok &= cfg.settle_rounds == (rw_value(16'h005C) & 32'hFF);
    w = rw_value(16'h0084);
    ok &= cfg.trk_osc_start_idx == w[4:0] && cfg.trk_osc_start_cnt == w[10:5] &&
        cfg.trk_osc_read_idx == w[20:16] && cfg.trk_osc_read_cnt == w[26:21];
    w = rw_value(16'h0088);
    ok &= cfg.trk_lead == w[15:0] && cfg.trk_osc_bound == w[31:16];
    w = rw_value(16'h0094);
    ok &= cfg.trk_votes == w[3:0] && cfg.trk_kp_shift == w[7:4] && cfg.trk_kr_shift == w[11:8] &&
        cfg.trk_det_gain == w[23:16] && cfg.trk_dir_min == w[31:24];
    w = rw_value(16'h0098);
    ok &= cfg.settle_check == w[2:0] && cfg.settle_bound == w[15:8] && cfg.settle_reads == w[23:16] &&
        cfg.settle_votes == w[27:24];
    check(ok, "cfg parameter fields differ from the register model");

    for (int p = 0; p < 16; p++) begin
      w = rw_value(16'(16'h0060 + 4 * (p / 4)));
      check(cfg.vref_list[p] == w[8*(p%4)+:7], $sformatf("cfg.vref_list[%0d]", p));
    end
    for (int r = 0; r < RANKS; r++) begin
      check(cfg.latency[r] == (rw_value(16'(16'h0070 + 4 * r)) & 32'h3FF), $sformatf(
            "cfg.latency[%0d]", r));
    end
    check(
        cfg.trk_en == m_trk_en && cfg.settle_en == m_settle_en &&
          cfg.rank_en == m_rank_en[RANKS-1:0],
        "cfg control levels");

    for (int e = 0; e < PROG_ENTRIES; e++) begin
      w  = rw_value(16'(16'h0100 + 8 * e));
      w1 = rw_value(16'(16'h0104 + 8 * e));
      check(
          cfg.prog[e].kind == w[3:0] && cfg.prog[e].entry_start == w[12:8] &&
            cfg.prog[e].entry_count == w[21:16] && cfg.prog[e].mid_start == w1[4:0] &&
            cfg.prog[e].mid_count == w1[13:8] && cfg.prog[e].exit_start == w1[20:16] &&
            cfg.prog[e].exit_count == w1[29:24],
          $sformatf("cfg.prog[%0d]", e));
    end
    for (int i = 0; i < TBL_ENTRIES; i++) begin
      w  = rw_value(16'(16'h0200 + 16 * i));
      w1 = rw_value(16'(16'h0204 + 16 * i));
      w2 = rw_value(16'(16'h0208 + 16 * i));
      check(
          cfg.tbl[i].kind == w[2:0] && cfg.tbl[i].pre_all == w[3] && cfg.tbl[i].mrr_slot == w[4] &&
            cfg.tbl[i].wait_clks == w[15:8] && cfg.tbl[i].mr_addr == w[23:16] &&
            cfg.tbl[i].mr_data == w[31:24] && cfg.tbl[i].row == w1[17:0] &&
            cfg.tbl[i].col == w2[10:0] && cfg.tbl[i].bank == w2[20:16],
          $sformatf("cfg.tbl[%0d]", i));
    end
    for (int l = 0; l < LANES; l++) begin
      w = rw_value(16'(16'h0400 + 4 * l));
      check(
          cfg.prbs_seed[l] == w[14:0] && cfg.wr_invert[l] == w[16] &&
            cfg.rd_lfsr_sel[l] == w[17] && cfg.rd_invert[l] == w[18],
          $sformatf("cfg lane %0d", l));
    end
  endfunction

  // pulse and shadow-port monitors
  int seen_starts;
  int seen_aborts;
  int seen_applies;
  int shadow_stall;
  logic shw_ready_q = 1'b0;
  int shw_delay = 0;
  int shw_wait = 0;
  int shw_max_delay = 3;
  logic shw_prev_valid = 1'b0;
  code_kind_e shw_prev_kind;
  logic [RANK_W-1:0] shw_prev_rank;
  logic [4:0] shw_prev_group;
  logic [GROUP_BITS-1:0] shw_prev_mask;

  assign shw.ready = shw_ready_q;

  always @(negedge clk) begin
    if (rst_n) begin
      seen_starts += int'(cfg.start);
      seen_aborts += int'(cfg.abort);
      seen_applies += int'(cfg.apply);
    end
  end

  // sampled at the rising edge so that the first cycle of a reset is covered
  always @(posedge clk) begin
    if (!rst_n) check(!pready, "pready high in reset");
  end

  // irq must stay high while a held event meets the clear of its bit
  bit irq_watch = 0;
  int irq_drops = 0;

  always @(negedge clk) begin
    if (irq_watch && !irq) irq_drops++;
  end

  // shadow sink with a random ready delay
  always @(negedge clk) begin
    if (shw_prev_valid) begin
      check(
          shw.valid && shw.kind == shw_prev_kind && shw.rank == shw_prev_rank &&
            shw.group == shw_prev_group && shw.mask == shw_prev_mask,
          "shadow write fields changed while stalled");
    end
    shw_ready_q = 1'b0;
    if (shw.valid) begin
      if (shw_wait == 0) shw_delay = $urandom_range(0, shw_max_delay);
      if (shw_wait >= shw_delay) begin
        shw_ready_q = 1'b1;
        shw_wait = 0;
        shadow_check();
      end else begin
        shw_wait++;
        shadow_stall++;
      end
    end
    shw_prev_valid = shw.valid && !shw_ready_q;
    shw_prev_kind  = shw.kind;
    shw_prev_rank  = shw.rank;
    shw_prev_group = shw.group;
    shw_prev_mask  = shw.mask;
  end

  function automatic void shadow_check();
    shadow_write_t sw;
    int element;
    if (m_shadow_q.size() == 0) begin
      check(0, "unexpected shadow write");
      return;
    end
    sw = m_shadow_q.pop_front();
    element = (sw.kind == CODE_RD || sw.kind == CODE_WR) ? sw.index % GROUP_BITS : 0;
    check(shw.kind == sw.kind && shw.rank == sw.rank, "shadow write kind or rank");
    if (sw.kind == CODE_RD || sw.kind == CODE_WR) begin
      check(shw.group == sw.index / GROUP_BITS && shw.mask == GROUP_BITS'(1 << element), $sformatf(
            "lane shadow write group %0d mask %b for lane %0d", shw.group, shw.mask, sw.index));
    end else begin
      check(shw.group == sw.index && shw.mask[0], "group shadow write target");
    end
    check(32'(shw.value[element]) == sw.value, $sformatf(
          "shadow value %0h, expected %0h", shw.value[element], sw.value));
  endfunction

  // apb master, driven and sampled at the falling edge
  int gap_max = 3;
  int last_cycles;
  int worst_normal;

  task automatic idle_cycles(int n);
    for (int i = 0; i < n; i++) begin
      @(negedge clk);
      psel = 0;
      penable = 0;
    end
  endtask

  task automatic wait_cycles(int n);
    for (int i = 0; i < n; i++) @(negedge clk);
  endtask

  task automatic apb(input bit write, input bit [15:0] addr, input bit [31:0] data,
                     input bit [3:0] strb, output bit [31:0] rdata, output bit err,
                     input int limit = NORMAL_LIMIT);
    int cycles;
    idle_cycles($urandom_range(0, gap_max));
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : $urandom;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1;
    cycles  = 1;
    while (!pready) begin
      @(negedge clk);
      cycles++;
      if (cycles > limit + 64) break;
    end
    check(cycles <= limit, $sformatf(
          "%s of %h took %0d cycles", write ? "write" : "read", addr, cycles));
    last_cycles = cycles;
    rdata = prdata;
    err = pslverr;
  endtask

  // every access and model check runs in one driver process, fed by a queue
  typedef enum {
    OP_READ,
    OP_WRITE,
    OP_CONFLICT_READ,
    OP_CHECK_CFG,
    OP_CHECK_PULSES,
    OP_CHECK_IRQ,
    OP_RESET_ACCESS
  } op_e;

  typedef struct {
    op_e kind;
    bit [15:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
  } op_t;

  op_t op_q[$];
  int ops_issued = 0;
  int ops_done = 0;

  task automatic run_op(op_t op);
    bit [31:0] rdata;
    bit err;
    bit expect_err;
    bit [31:0] expect_data;
    bit [15:0] word = {op.addr[15:2], 2'b00};
    case (op.kind)
      OP_WRITE: begin
        expect_err = model_write(word, op.data, op.strb);
        apb(1, op.addr, op.data, op.strb, rdata, err, is_code(word
            ) ? NORMAL_LIMIT + shw_max_delay : NORMAL_LIMIT);
        check(err == expect_err, $sformatf(
              "write %h: pslverr %0d, expected %0d", op.addr, err, expect_err));
        if (!is_code(word)) worst_normal = last_cycles > worst_normal ? last_cycles : worst_normal;
      end
      OP_READ: begin
        apb(0, op.addr, 0, 0, rdata, err, NORMAL_LIMIT);
        expect_err  = map_access(word) == A_NONE;
        expect_data = expect_err ? 0 : model_read(word);
        check(err == expect_err, $sformatf(
              "read %h: pslverr %0d, expected %0d", op.addr, err, expect_err));
        if (!expect_err) begin
          check(rdata == expect_data, $sformatf(
                "read %h: %h, expected %h", op.addr, rdata, expect_data));
        end
        worst_normal = last_cycles > worst_normal ? last_cycles : worst_normal;
      end
      OP_CONFLICT_READ: begin
        // a read that meets an engine burst returns the old or the new word and
        // waits at most for the end of the burst
        apb(0, op.addr, 0, 0, rdata, err, CONFLICT_LIMIT);
        check(!err, $sformatf("conflict read %h refused", op.addr));
        check(rdata == op.data || rdata == model_read(word), $sformatf(
              "conflict read %h: %h, expected %h or %h", op.addr, rdata, op.data, model_read(word)
              ));
      end
      OP_CHECK_CFG: check_cfg();
      OP_RESET_ACCESS: reset_in_access(int'(op.addr), int'(op.data));
      OP_CHECK_PULSES: check_pulses();
      default: check_irq();
    endcase
  endtask

  initial begin
    forever begin
      if (op_q.size() == 0) begin
        @(negedge clk);
        psel = 0;
        penable = 0;
      end else begin
        run_op(op_q.pop_front());
        ops_done++;
      end
    end
  end

  task automatic push_op(op_e kind, bit [15:0] addr = 0, bit [31:0] data = 0,
                         bit [3:0] strb = 4'hF);
    op_t op;
    int  id;
    op.kind = kind;
    op.addr = addr;
    op.data = data;
    op.strb = strb;
    // let pulses and the registered irq settle before checking them
    if (kind == OP_CHECK_PULSES || kind == OP_CHECK_IRQ) wait_cycles(3);
    op_q.push_back(op);
    ops_issued++;
    id = ops_issued;
    while (ops_done < id) @(negedge clk);
  endtask

  task automatic access (input bit write, input bit [15:0] addr, input bit [31:0] data = 0,
                         input bit [3:0] strb = 4'hF);
    push_op(write ? OP_WRITE : OP_READ, addr, data, strb);
  endtask

  // address generator over every page, mapped or not
  function automatic bit [15:0] random_addr();
    bit [15:0] a;
    case ($urandom_range(
        0, 11
    ))
      0, 1: a = 16'($urandom_range(0, 63) * 4);
      2: a = 16'h0100 + 16'($urandom_range(0, 63) * 4);
      3: a = 16'h0200 + 16'($urandom_range(0, 127) * 4);
      4: a = 16'h0400 + 16'($urandom_range(0, 255) * 4);
      5: a = 16'h0800 + 16'($urandom_range(0, 127) * 4);
      6: a = 16'h2000 + 16'($urandom_range(0, 2047) * 4);
      7: a = 16'h4000 + 16'($urandom_range(0, 2047) * 4);
      8, 9: a = 16'h8000 + 16'($urandom_range(0, 4095) * 4);
      10: a = 16'h0020 + 16'($urandom_range(0, 25) * 4);
      default: a = 16'($urandom);
    endcase
    if ($urandom_range(0, 7) == 0) a[1:0] = 2'($urandom);
    return a;
  endfunction

  function automatic bit [3:0] random_strb();
    return ($urandom_range(0, 2) == 0) ? 4'($urandom) : 4'hF;
  endfunction

  task automatic randomize_inputs();
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        code_rd[r][l] = CODE_W'($urandom);
        code_wr[r][l] = CODE_W'($urandom);
      end
      for (int g = 0; g < GROUPS; g++) begin
        code_re[r][g] = RE_W'($urandom);
        code_wdqs[r][g] = CODE_W'($urandom);
        code_vref[r][g] = VREF_W'($urandom);
        evt.mrr_value[r][g] = 16'($urandom);
      end
    end
    evt.fail_info = $urandom;
    evt.trk_status = $urandom;
    evt.dirty = 1'($urandom);
    evt.win_active = 1'($urandom);
    evt.prog_idx = 3'($urandom);
    evt.cur_rank = 2'($urandom);
    evt.cur_step = step_type_e'($urandom_range(0, 6));
  endtask

  task automatic irq_events(bit [8:0] bits);
    @(negedge clk);
    psel = 0;
    penable = 0;
    {evt.ev_apply_done, evt.ev_clamp, evt.ev_ack_drop, evt.ev_stuck, evt.ev_aborted, evt.ev_timeout,
     evt.ev_step_fail, evt.ev_item_fail, evt.prog_end} = bits;
    @(negedge clk);
    {evt.ev_apply_done, evt.ev_clamp, evt.ev_ack_drop, evt.ev_stuck, evt.ev_aborted, evt.ev_timeout,
     evt.ev_step_fail, evt.ev_item_fail, evt.prog_end} = '0;
  endtask

  function automatic void check_pulses();
    check(seen_starts == m_starts, $sformatf("%0d START pulses, expected %0d", seen_starts, m_starts
          ));
    check(seen_aborts == m_aborts, $sformatf("%0d ABORT pulses, expected %0d", seen_aborts, m_aborts
          ));
    check(seen_applies == m_applies, $sformatf(
          "%0d APPLY pulses, expected %0d", seen_applies, m_applies));
  endfunction

  function automatic void check_irq();
    bit [31:0] enable;
    enable = rw_value(16'h0014) & rw_mask(16'h0014);
    check(irq == |(m_irq_status & enable[8:0]), "irq differs from IRQ_STATUS & IRQ_ENABLE");
  endfunction

  task automatic do_reset(int n);
    @(negedge clk);
    rst_n = 0;
    psel = 0;
    penable = 0;
    repeat (n) @(negedge clk);
    rst_n = 1;
    model_reset();
    seen_starts = 0;
    seen_aborts = 0;
    seen_applies = 0;
    m_starts = 0;
    m_aborts = 0;
    m_applies = 0;
  endtask

  // tests
  task automatic test_reset_values();
    int mapped = 0;
    for (int a = 0; a < 16'h0100; a += 4) begin
      access (0, 16'(a));
    end
    for (int a = 16'h0100; a < 16'h0A00; a += 4) begin
      access (0, 16'(a));
    end
    for (int r = 0; r < 4; r++) begin
      access (0, 16'(16'h2000 + 16'h800 * r + 4 * $urandom_range(0, 255)));
      access (0, 16'(16'h4000 + 16'h800 * r + 4 * $urandom_range(0, 511)));
      access (0, 16'(16'h8000 + 16'h1000 * r + 4 * $urandom_range(0, 1023)));
    end
    access (0, 16'h1000);
    access (0, 16'h6000);
    access (0, 16'hC000);
    access (0, 16'hFFFC);
    push_op(OP_CHECK_CFG);
    push_op(OP_CHECK_PULSES);
    check(irq == 0, "irq after reset");
  endtask

  task automatic test_random_rw(int count);
    bit [15:0] a;
    for (int i = 0; i < count; i++) begin
      if (i % 64 == 0) randomize_inputs();
      if (i % 200 == 100) begin
        // run state for a while, then idle again
        evt.busy = 1'($urandom);
        evt.tracking = !evt.busy && 1'($urandom);
        evt.stuck = 1'($urandom_range(0, 3) == 0);
      end else if (i % 200 == 150) begin
        evt.busy = 0;
        evt.tracking = 0;
        evt.stuck = 0;
      end
      a = random_addr();
      if ($urandom_range(0, 1)) begin
        access (1, a, $urandom, random_strb());
      end else begin
        access (0, a);
      end
      if (i % 97 == 0) begin
        push_op(OP_CHECK_CFG);
        push_op(OP_CHECK_PULSES);
      end
    end
    evt.busy = 0;
    evt.tracking = 0;
    evt.stuck = 0;
    push_op(OP_CHECK_CFG);
    push_op(OP_CHECK_PULSES);
  endtask

  task automatic test_ctrl();
    evt_idle();
    access (1, 16'h0008, 32'h0000_0F1C);
    access (0, 16'h0008);
    access (1, 16'h0008, 32'h0000_0001);
    access (1, 16'h0008, 32'h0000_0002);
    access (1, 16'h0008, 32'h0000_0004);
    access (1, 16'h0008, 32'h0000_0007, 4'b0010);
    evt.busy = 1;
    access (1, 16'h0008, 32'h0000_0001);
    access (1, 16'h0008, 32'h0000_0016);
    access (1, 16'h0008, 32'h0000_000A);
    access (1, 16'h0008, 32'h0000_0000);
    access (1, 16'h0020, 32'h0000_0001);
    access (0, 16'h0008);
    evt.busy = 0;
    evt.tracking = 1;
    access (1, 16'h0008, 32'h0000_0009);
    access (1, 16'h0024, 32'h0000_0001);
    access (1, 16'h0300, 32'h0000_0001);
    access (1, 16'h0400, 32'h0000_0001);
    access (1, 16'h8000, 32'h0000_0001);
    evt.tracking = 0;
    evt.stuck = 1;
    access (1, 16'h0008, 32'h0000_0001);
    access (1, 16'h0008, 32'h0000_0300);
    access (0, 16'h0008);
    evt.stuck = 0;
    access (1, 16'h0008, 32'h0000_0101);
    push_op(OP_CHECK_CFG);
    push_op(OP_CHECK_PULSES);
  endtask

  task automatic test_events();
    bit [8:0] bits;
    evt_idle();
    access (1, 16'h0014, 32'h0000_01FF);
    for (int b = 0; b < 9; b++) begin
      irq_events(9'(1 << b));
      m_irq_status[b] = 1;
      access (0, 16'h0010);
      push_op(OP_CHECK_IRQ);
      access (1, 16'h0010, 32'(1 << b));
      access (0, 16'h0010);
      push_op(OP_CHECK_IRQ);
    end

    // every bit set, then cleared byte by byte
    bits = 9'h1FF;
    irq_events(bits);
    m_irq_status = bits;
    access (1, 16'h0014, 32'h0000_0100);
    push_op(OP_CHECK_IRQ);
    access (1, 16'h0010, 32'h0000_01FF, 4'b0001);
    access (0, 16'h0010);
    push_op(OP_CHECK_IRQ);
    access (1, 16'h0014, 32'h0000_0001);
    push_op(OP_CHECK_IRQ);

    // a status event and its clear in the same access: the bit stays set, so
    // with the event held over the whole access irq never falls
    access (1, 16'h0014, 32'h0000_0008);
    evt.ev_timeout  = 1;
    m_irq_status[3] = 1;
    wait_cycles(3);
    irq_watch = 1;
    access (1, 16'h0010, 32'h0000_0008);
    m_irq_status[3] = 1;
    wait_cycles(3);
    irq_watch = 0;
    check(irq_drops == 0, $sformatf("irq fell for %0d cycles under a held event", irq_drops));
    evt.ev_timeout = 0;
    access (0, 16'h0010);
    access (1, 16'h0010, 32'h0000_0008);
    access (0, 16'h0010);
    access (1, 16'h0014, 32'h0000_01FF);
    push_op(OP_CHECK_IRQ);

    // step status, group failures, latency
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      evt.prog_idx = 3'($urandom);
      evt.cur_rank = 2'($urandom_range(0, RANKS - 1));
      evt.step_status = step_status_e'($urandom_range(1, 6));
      evt.cur_step = step_type_e'($urandom_range(0, 6));
      evt.step_end = 1;
      // a settle step (END) sets the last status only
      if (evt.cur_step != STEP_END) m_step_status[evt.cur_rank][evt.prog_idx] = evt.step_status;
      m_last_status = evt.step_status;
      @(negedge clk);
      evt.step_end = 0;
      evt.grp_fail_rank = 2'($urandom_range(0, RANKS - 1));
      evt.grp_fail_group = 5'($urandom_range(0, GROUPS - 1));
      evt.grp_fail_we = 1;
      m_group_fail[evt.grp_fail_rank][evt.grp_fail_group] = 1;
      @(negedge clk);
      evt.grp_fail_we = 0;
      evt.lat_rank = 2'($urandom_range(0, RANKS - 1));
      evt.lat_value = 10'($urandom);
      evt.lat_we = 1;
      m_rw[16'(16'h0070+4*evt.lat_rank)] = 32'(evt.lat_value);
      @(negedge clk);
      evt.lat_we = 0;
    end
    for (int r = 0; r < RANKS; r++) begin
      access (0, 16'(16'h00A0 + 4 * r));
      access (0, 16'(16'h00B0 + 4 * r));
      access (0, 16'(16'h0070 + 4 * r));
    end
    access (0, 16'h000C);
    push_op(OP_CHECK_CFG);

    // START clears the per-run state
    access (1, 16'h0008, 32'h0000_0001 | (((1 << RANKS) - 1) << 8));
    for (int r = 0; r < RANKS; r++) begin
      access (0, 16'(16'h00A0 + 4 * r));
      access (0, 16'(16'h00B0 + 4 * r));
    end
    access (0, 16'h000C);
    push_op(OP_CHECK_PULSES);
  endtask

  task automatic engine_result(int rank, int kind, int lane, bit [31:0] data);
    evt.res_we = 1;
    evt.res_rank = 2'(rank);
    evt.res_kind = 1'(kind);
    evt.res_lane = 8'(lane);
    evt.res_data = data;
    m_result[rank][kind][lane] = data[29:0];
    m_result_valid[rank][kind][lane] = 1;
  endtask

  task automatic engine_map(int rank, int group, int point, bit [15:0] data);
    evt.map_we = 1;
    evt.map_rank = 2'(rank);
    evt.map_group = 5'(group);
    evt.map_point = 4'(point);
    evt.map_data = data;
    m_map[rank][group][point] = data;
    m_map_valid[rank][group][point] = 1;
  endtask

  task automatic result_burst(int rank, int kind, int gap_pct);
    int lane = 0;
    while (lane < LANES) begin
      @(negedge clk);
      evt.res_we = 0;
      if ($urandom_range(0, 99) >= gap_pct) begin
        engine_result(rank, kind, lane, $urandom);
        lane++;
      end
    end
    @(negedge clk);
    evt.res_we = 0;
  endtask

  task automatic map_burst(int rank, int point, int gap_pct);
    int group = 0;
    while (group < GROUPS) begin
      @(negedge clk);
      evt.map_we = 0;
      if ($urandom_range(0, 99) >= gap_pct) begin
        engine_map(rank, group, point, 16'($urandom));
        group++;
      end
    end
    @(negedge clk);
    evt.map_we = 0;
  endtask

  task automatic test_memories();
    bit [15:0] a;
    bit [31:0] old_word;
    int lane;
    int group;
    int point;
    evt_idle();

    // plain writes and reads
    for (int r = 0; r < RANKS; r++) begin
      result_burst(r, 0, 0);
      result_burst(r, 1, 50);
      for (int p = 0; p < 16; p += 5) map_burst(r, p, 30);
    end
    for (int i = 0; i < 200; i++) begin
      access (0, 16'(16'h2000 + 16'h800 * $urandom_range(0, RANKS - 1) + 4 * $urandom_range(0, 511
              )));
      access (0, 16'(16'h4000 + 16'h800 * $urandom_range(0, RANKS - 1) + 4 * $urandom_range(0, 511
              )));
    end

    // reads meeting dense and sparse bursts
    for (int i = 0; i < 40; i++) begin
      lane = $urandom_range(0, LANES - 1);
      a = 16'(16'h2000 + 16'h800 * (i % RANKS) + 16'h400 * (i % 2) + 4 * lane);
      old_word = model_read(a);
      fork
        result_burst(i % RANKS, i % 2, (i < 20) ? 0 : 60);
        begin
          wait_cycles($urandom_range(0, 6));
          push_op(OP_CONFLICT_READ, a, old_word);
        end
      join
      access (0, a);
    end
    for (int i = 0; i < 40; i++) begin
      group = $urandom_range(0, GROUPS - 1);
      point = $urandom_range(0, 15);
      a = 16'(16'h4000 + 16'h800 * (i % RANKS) + 16'h40 * group + 4 * point);
      old_word = model_read(a);
      fork
        map_burst(i % RANKS, point, (i < 20) ? 0 : 60);
        begin
          wait_cycles($urandom_range(0, 4));
          push_op(OP_CONFLICT_READ, a, old_word);
        end
      join
      access (0, a);
    end

    // START forgets the words of enabled ranks only
    access (1, 16'h0008, 32'h0000_0101);
    for (int r = 0; r < RANKS; r++) begin
      for (int i = 0; i < 20; i++) begin
        access (0, 16'(16'h2000 + 16'h800 * r + 4 * $urandom_range(0, 511)));
        access (0, 16'(16'h4000 + 16'h800 * r + 4 * $urandom_range(0, 511)));
      end
    end
    push_op(OP_CHECK_PULSES);
  endtask

  task automatic test_code_window();
    bit [15:0] a;
    evt_idle();
    for (int i = 0; i < 400; i++) begin
      if (i % 16 == 0) randomize_inputs();
      a = 16'h8000 + 16'($urandom_range(0, 4095) * 4);
      if ($urandom_range(0, 1)) begin
        access (1, a, $urandom, ($urandom_range(0, 5) == 0) ? 4'($urandom) : 4'hF);
      end else begin
        access (0, a);
      end
    end
    for (int r = 0; r < RANKS; r++) begin
      access (1, 16'(16'h8000 + 16'h1000 * r + 4 * (LANES - 1)), $urandom);
      access (1, 16'(16'h8400 + 16'h1000 * r), $urandom);
      access (1, 16'(16'h8800 + 16'h1000 * r + 4 * (GROUPS - 1)), $urandom);
      access (1, 16'(16'h8880 + 16'h1000 * r), $urandom);
      access (1, 16'(16'h8900 + 16'h1000 * r + 4 * (GROUPS - 1)), $urandom);
      access (0, 16'(16'h8000 + 16'h1000 * r + 4 * (LANES - 1)));
      access (0, 16'(16'h8900 + 16'h1000 * r + 4 * (GROUPS - 1)));
    end
    evt.busy = 1;
    access (1, 16'h8004, $urandom);
    access (0, 16'h8004);
    evt.busy = 0;
    wait_cycles(4);
    check(m_shadow_q.size() == 0, "shadow writes missing");
  endtask

  // reset lands 'at' cycles into an access, then a read starts in the first
  // cycle after reset
  task automatic reset_in_access(int at, int kind);
    bit [31:0] rdata;
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = kind == 0;
    paddr = (kind == 2) ? 16'h8000 : 16'h0030;
    pwdata = $urandom;
    pstrb = 4'hF;
    for (int c = 0; c < at; c++) begin
      @(negedge clk);
      penable = 1;
    end
    rst_n = 0;
    @(negedge clk);
    psel = 0;
    penable = 0;
    @(negedge clk);
    rst_n = 1;
    model_reset();
    m_starts = 0;
    m_aborts = 0;
    m_applies = 0;
    seen_starts = 0;
    seen_aborts = 0;
    seen_applies = 0;
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = 16'h0030;
    @(negedge clk);
    penable = 1;
    while (!pready) @(negedge clk);
    rdata = prdata;
    check(!pslverr && rdata == 64, $sformatf("first read after reset: %h err %0d", rdata, pslverr));
  endtask

  task automatic test_reset_mid_access();
    for (int i = 0; i < 21; i++) begin
      access (1, 16'h0030, $urandom);
      access (1, 16'h0014, 32'h1FF);
      push_op(OP_RESET_ACCESS, 16'(i / 3), i % 3);
      access (0, 16'h0014);
      access (0, 16'h0008);
      push_op(OP_CHECK_CFG);
    end
  endtask

  initial begin
    int seed;
    int count;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("COUNT=%d", count)) count = 4000;
    void'($urandom(seed));
    evt_idle();
    model_reset();
    repeat (3) @(negedge clk);
    do_reset(4);

    $display("regs tb: reset values");
    test_reset_values();
    $display("regs tb: ctrl");
    test_ctrl();
    $display("regs tb: events");
    test_events();
    $display("regs tb: random accesses");
    test_random_rw(count);
    $display("regs tb: memories");
    test_memories();
    $display("regs tb: code window");
    test_code_window();
    gap_max = 0;
    $display("regs tb: back-to-back random accesses");
    test_random_rw(count / 4);
    gap_max = 3;
    $display("regs tb: reset mid access");
    test_reset_mid_access();

    repeat (4) @(negedge clk);
    check(worst_normal <= NORMAL_LIMIT, "access longer than the normal limit");
    check(shadow_stall > 0, "shadow port never stalled");
    $display(
        "regs tb: RANKS=%0d GROUPS=%0d GROUP_BITS=%0d FINE_W=%0d seed %0d: %0d checks, %0d errors",
        RANKS, GROUPS, GROUP_BITS, FINE_W, seed, checks, errors);
    if (errors == 0) begin
      $display("TEST regs PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST regs FAILED (%0d errors)", errors);
    end
  end

  always @(posedge clk) begin
    if (cycle > 2_000_000) $fatal(1, "TEST regs FAILED (watchdog)");
  end

endmodule
