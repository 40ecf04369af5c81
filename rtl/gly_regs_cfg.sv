module gly_regs_cfg
  import gly_pkg::*;
#(
  parameter int RANKS = 2,
  parameter int GROUPS = 20,
  parameter int GROUP_BITS = 4
) (
  input  logic                        clk,
  input  logic                        rst_n,
         gly_cfg_if.regs              cfg,
         gly_evt_if.regs              evt,
  input  logic                        start,
  input  logic                        abort,
  input  logic                        apply,
  input  logic                        trk_en,
  input  logic                        settle_en,
  input  logic           [ RANKS-1:0] rank_en,
  input  logic                        write,
  input  logic                        read_start,
  input  logic                        sel_page,
  input  logic                        sel_prog,
  input  logic                        sel_table,
  input  logic                        sel_lane,
  input  logic           [       9:2] addr,
  input  logic           [APB_DW-1:0] wdata,
  input  logic           [       3:0] strb,
  output logic           [APB_DW-1:0] read_data
);

  localparam int LANES = GROUPS * GROUP_BITS;
  localparam int LANE_BANKS = (LANES + 15) / 16;
  localparam int LANE_PAD = LANE_BANKS * 16;
  localparam int TBL_BANKS = TBL_ENTRIES / 16;
  localparam int LANE_W = 18;
  localparam int WORD_W = 6;

  localparam logic [WORD_W-1:0] WORD_PARAM_BASE = REG_TRAFFIC[7:2];
  localparam logic [WORD_W-1:0] WORD_LATENCY = REG_LATENCY[7:2];
  localparam logic [WORD_W-1:0] WORD_TRK_RANGES = REG_TRK_RANGES[7:2];
  localparam logic [WORD_W-1:0] WORD_TRK_PRED = REG_TRK_PRED[7:2];
  localparam logic [WORD_W-1:0] WORD_TRK_LOOP = REG_TRK_LOOP[7:2];
  localparam logic [WORD_W-1:0] WORD_SETTLE_CHK = REG_SETTLE_CHK[7:2];

  // parameter words from TRAFFIC to VREF_LIST
  localparam int P_TRAFFIC = 0;
  localparam int P_LAT_RANGE = int'(REG_LAT_RANGE[7:2]) - int'(REG_TRAFFIC[7:2]);
  localparam int P_STEP_TIMEOUT = int'(REG_STEP_TIMEOUT[7:2]) - int'(REG_TRAFFIC[7:2]);
  localparam int P_CLEANUP_TIMEOUT = int'(REG_CLEANUP_TIMEOUT[7:2]) - int'(REG_TRAFFIC[7:2]);
  localparam int P_WINDOW = int'(REG_WINDOW[7:2]) - int'(REG_TRAFFIC[7:2]);
  localparam int P_VREF_CFG = int'(REG_VREF_CFG[7:2]) - int'(REG_TRAFFIC[7:2]);
  localparam int P_RDPAT = int'(REG_RDPAT[7:2]) - int'(REG_TRAFFIC[7:2]);
  localparam int P_TRAIN_ROW = int'(REG_TRAIN_ROW[7:2]) - int'(REG_TRAFFIC[7:2]);
  localparam int P_TRAIN_COL = int'(REG_TRAIN_COL[7:2]) - int'(REG_TRAFFIC[7:2]);
  localparam int P_LVL_CFG = int'(REG_LVL_CFG[7:2]) - int'(REG_TRAFFIC[7:2]);
  localparam int P_GATE_CFG = int'(REG_GATE_CFG[7:2]) - int'(REG_TRAFFIC[7:2]);
  localparam int P_GATE_PATTERN = int'(REG_GATE_PATTERN[7:2]) - int'(REG_TRAFFIC[7:2]);
  localparam int P_TRK_CFG = int'(REG_TRK_CFG[7:2]) - int'(REG_TRAFFIC[7:2]);
  localparam int P_TRK_OSC = int'(REG_TRK_OSC[7:2]) - int'(REG_TRAFFIC[7:2]);
  localparam int P_TRK_GAIN = int'(REG_TRK_GAIN[7:2]) - int'(REG_TRAFFIC[7:2]);
  localparam int P_SETTLE_CFG = int'(REG_SETTLE_CFG[7:2]) - int'(REG_TRAFFIC[7:2]);
  localparam int P_VREF_LIST = int'(REG_VREF_LIST[7:2]) - int'(REG_TRAFFIC[7:2]);
  localparam int PARAM_WORDS = P_VREF_LIST + VREF_POINTS / 4;

  localparam logic [APB_DW-1:0] TRK_RANGES_MASK = 32'h07FF_07FF;
  localparam logic [APB_DW-1:0] TRK_PRED_RESET = 32'h0000_1194;
  localparam logic [APB_DW-1:0] TRK_LOOP_MASK = 32'hFFFF_0FFF;
  localparam logic [APB_DW-1:0] TRK_LOOP_RESET = 32'h0430_0718;
  localparam logic [APB_DW-1:0] SETTLE_CHK_MASK = 32'h0FFF_FF07;
  localparam logic [APB_DW-1:0] SETTLE_CHK_RESET = 32'h0840_1802;
  localparam logic [APB_DW-1:0] LATENCY_MASK = 32'h0000_03FF;

  function automatic logic [APB_DW-1:0] param_mask(int index);
    case (index)
      P_TRAFFIC: return 32'h00FF_1F3F;
      P_LAT_RANGE: return 32'h03FF_03FF;
      P_STEP_TIMEOUT: return 32'hFFFF_FFFF;
      P_CLEANUP_TIMEOUT: return 32'h0000_FFFF;
      P_WINDOW: return 32'h03FF_03FF;
      P_VREF_CFG: return 32'h0000_01FF;
      P_RDPAT: return 32'h0000_FFFF;
      P_TRAIN_ROW: return 32'h1F03_FFFF;
      P_TRAIN_COL: return 32'h0000_07FF;
      P_LVL_CFG: return 32'h0000_FF3F;
      P_GATE_CFG: return 32'h0FFF_F3FF;
      P_GATE_PATTERN: return 32'hFFFF_FFFF;
      P_TRK_CFG: return 32'hFFFF_00FF;
      P_TRK_OSC: return 32'hFFFF_FFFF;
      P_TRK_GAIN: return 32'h0000_FFFF;
      P_SETTLE_CFG: return 32'h0000_00FF;
      default: return 32'h7F7F_7F7F;
    endcase
  endfunction

  function automatic logic [APB_DW-1:0] param_reset(int index);
    case (index)
      P_TRAFFIC: return 32'h001F_0308;
      P_STEP_TIMEOUT: return 32'h000F_FFFF;
      P_CLEANUP_TIMEOUT: return 32'h0000_1000;
      P_WINDOW: return 32'h0000_0040;
      P_LVL_CFG: return 32'h0000_4000;
      P_GATE_CFG: return 32'h0100_0000;
      default: return 32'h0000_0000;
    endcase
  endfunction

  function automatic logic [APB_DW-1:0] merge(logic [APB_DW-1:0] old, logic [APB_DW-1:0] data,
                                              logic [APB_DW-1:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // program and table word images
  function automatic logic [APB_DW-1:0] prog_word(prog_entry_t entry, logic word);
    if (!word) begin
      return {10'b0, entry.entry_count, 3'b0, entry.entry_start, 4'b0, entry.kind};
    end
    return {
      2'b0, entry.exit_count, 3'b0, entry.exit_start, 2'b0, entry.mid_count, 3'b0, entry.mid_start
    };
  endfunction

  function automatic logic [APB_DW-1:0] tbl_word(tbl_entry_t entry, logic [1:0] word);
    case (word)
      2'd0:
      return {
        entry.mr_data,
        entry.mr_addr,
        entry.wait_clks,
        3'b0,
        entry.mrr_slot,
        entry.pre_all,
        entry.kind
      };
      2'd1: return {14'b0, entry.row};
      2'd2: return {11'b0, entry.bank, 5'b0, entry.col};
      default: return '0;
    endcase
  endfunction

  function automatic logic [APB_DW-1:0] lane_word(logic [LANE_W-1:0] lane);
    return {13'b0, lane[17:15], 1'b0, lane[14:0]};
  endfunction

  logic [WORD_W-1:0] word;
  logic [TBL_IDX_W-1:0] tbl_index;
  logic [1:0] tbl_word_index;
  logic [PROG_IDX_W-1:0] prog_index;
  logic [7:0] lane_index;
  logic [APB_DW-1:0] write_mask;

  assign word = addr[7:2];
  assign tbl_index = addr[8:4];
  assign tbl_word_index = addr[3:2];
  assign prog_index = addr[5:3];
  assign lane_index = addr[9:2];
  assign write_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};

  // control bits of CTRL
  // Drive these members here and not in gly_regs. The synthesis front end takes
  // every output of the regs modport on this instance as a driver, so a member
  // that the parent assigns gets two drivers and is tied off in the netlist.
  assign cfg.start = start;
  assign cfg.abort = abort;
  assign cfg.apply = apply;
  assign cfg.trk_en = trk_en;
  assign cfg.settle_en = settle_en;
  assign cfg.rank_en = rank_en;

  // parameters
  logic [PARAM_WORDS-1:0][APB_DW-1:0] param_q;
  logic [APB_DW-1:0] trk_ranges_q;
  logic [APB_DW-1:0] trk_pred_q;
  logic [APB_DW-1:0] trk_loop_q;
  logic [APB_DW-1:0] settle_chk_q;
  logic [RANKS-1:0][LAT_W-1:0] latency_q;
  logic page_write;

  assign page_write = write && sel_page;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < PARAM_WORDS; i++) begin
        param_q[i] <= param_reset(i);
      end
      trk_ranges_q <= '0;
      trk_pred_q <= TRK_PRED_RESET;
      trk_loop_q <= TRK_LOOP_RESET;
      settle_chk_q <= SETTLE_CHK_RESET;
      latency_q <= '0;
    end else begin
      for (int i = 0; i < PARAM_WORDS; i++) begin
        if (page_write && (word == WORD_PARAM_BASE + WORD_W'(i))) begin
          param_q[i] <= merge(param_q[i], wdata, write_mask & param_mask(i));
        end
      end
      if (page_write && (word == WORD_TRK_RANGES)) begin
        trk_ranges_q <= merge(trk_ranges_q, wdata, write_mask & TRK_RANGES_MASK);
      end
      if (page_write && (word == WORD_TRK_PRED)) begin
        trk_pred_q <= merge(trk_pred_q, wdata, write_mask);
      end
      if (page_write && (word == WORD_TRK_LOOP)) begin
        trk_loop_q <= merge(trk_loop_q, wdata, write_mask & TRK_LOOP_MASK);
      end
      if (page_write && (word == WORD_SETTLE_CHK)) begin
        settle_chk_q <= merge(settle_chk_q, wdata, write_mask & SETTLE_CHK_MASK);
      end
      for (int r = 0; r < RANKS; r++) begin
        if (evt.lat_we && (int'(evt.lat_rank) == r)) begin
          latency_q[r] <= evt.lat_value;
        end else if (page_write && (word == WORD_LATENCY + WORD_W'(r))) begin
          latency_q[r] <= LAT_W'(merge(APB_DW'(latency_q[r]), wdata, write_mask & LATENCY_MASK));
        end
      end
    end
  end

  assign cfg.n_reads = param_q[P_TRAFFIC][5:0];
  assign cfg.passes = param_q[P_TRAFFIC][11:8];
  assign cfg.pat_rd_cmd = param_q[P_TRAFFIC][12];
  assign cfg.pat_mra = param_q[P_TRAFFIC][23:16];
  assign cfg.lat_lo = param_q[P_LAT_RANGE][9:0];
  assign cfg.lat_hi = param_q[P_LAT_RANGE][25:16];
  assign cfg.step_timeout = param_q[P_STEP_TIMEOUT];
  assign cfg.cleanup_timeout = param_q[P_CLEANUP_TIMEOUT][15:0];
  assign cfg.win_len = param_q[P_WINDOW][9:0];
  assign cfg.err_thresh = param_q[P_WINDOW][25:16];
  assign cfg.vref_nominal = param_q[P_VREF_CFG][3:0];
  assign cfg.vref_count = param_q[P_VREF_CFG][8:4];
  assign cfg.rdpat_seed0 = param_q[P_RDPAT][7:0];
  assign cfg.rdpat_seed1 = param_q[P_RDPAT][15:8];
  assign cfg.train_row = param_q[P_TRAIN_ROW][17:0];
  assign cfg.train_bank = param_q[P_TRAIN_ROW][28:24];
  assign cfg.train_col = param_q[P_TRAIN_COL][10:0];
  assign cfg.lvl_fb_delay = param_q[P_LVL_CFG][5:0];
  assign cfg.lvl_strobes = param_q[P_LVL_CFG][11:8];
  assign cfg.lvl_stable = param_q[P_LVL_CFG][15:12];
  assign cfg.gate_reads = param_q[P_GATE_CFG][3:0];
  assign cfg.gate_pat_len = param_q[P_GATE_CFG][9:4];
  assign cfg.gate_pre_beats = param_q[P_GATE_CFG][15:12];
  assign cfg.gate_fraction = param_q[P_GATE_CFG][23:16];
  assign cfg.gate_gap = param_q[P_GATE_CFG][27:24];
  assign cfg.gate_pattern = param_q[P_GATE_PATTERN];
  assign cfg.trk_ki_shift = param_q[P_TRK_CFG][7:4];
  assign cfg.trk_interval = param_q[P_TRK_CFG][31:16];
  assign cfg.trk_osc_period = param_q[P_TRK_OSC][15:0];
  assign cfg.trk_osc_wait = param_q[P_TRK_OSC][31:16];
  assign cfg.trk_wr_gain = param_q[P_TRK_GAIN][15:0];
  assign cfg.settle_rounds = param_q[P_SETTLE_CFG][7:0];
  assign cfg.trk_osc_start_idx = trk_ranges_q[4:0];
  assign cfg.trk_osc_start_cnt = trk_ranges_q[10:5];
  assign cfg.trk_osc_read_idx = trk_ranges_q[20:16];
  assign cfg.trk_osc_read_cnt = trk_ranges_q[26:21];
  assign cfg.trk_lead = trk_pred_q[15:0];
  assign cfg.trk_osc_bound = trk_pred_q[31:16];
  assign cfg.trk_votes = trk_loop_q[3:0];
  assign cfg.trk_kp_shift = trk_loop_q[7:4];
  assign cfg.trk_kr_shift = trk_loop_q[11:8];
  assign cfg.trk_det_gain = trk_loop_q[23:16];
  assign cfg.trk_dir_min = trk_loop_q[31:24];
  assign cfg.settle_check = settle_chk_q[2:0];
  assign cfg.settle_bound = settle_chk_q[15:8];
  assign cfg.settle_reads = settle_chk_q[23:16];
  assign cfg.settle_votes = settle_chk_q[27:24];
  assign cfg.latency = latency_q;

  for (genvar p = 0; p < VREF_POINTS; p++) begin : g_vref_list
    assign cfg.vref_list[p] = param_q[P_VREF_LIST+p/4][8*(p%4)+:VREF_W];
  end

  // program and command table
  prog_entry_t [PROG_ENTRIES-1:0] prog_q;
  tbl_entry_t [TBL_ENTRIES-1:0] tbl_q;

  logic prog_write;
  logic tbl_write;

  assign prog_write = write && sel_prog;
  assign tbl_write  = write && sel_table;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prog_q <= '0;
    end else begin
      for (int e = 0; e < PROG_ENTRIES; e++) begin
        if (prog_write && (int'(prog_index) == e) && !addr[2]) begin
          if (strb[0]) begin
            prog_q[e].kind <= step_type_e'(wdata[3:0]);
          end
          if (strb[1]) begin
            prog_q[e].entry_start <= wdata[12:8];
          end
          if (strb[2]) begin
            prog_q[e].entry_count <= wdata[21:16];
          end
        end
        if (prog_write && (int'(prog_index) == e) && addr[2]) begin
          if (strb[0]) begin
            prog_q[e].mid_start <= wdata[4:0];
          end
          if (strb[1]) begin
            prog_q[e].mid_count <= wdata[13:8];
          end
          if (strb[2]) begin
            prog_q[e].exit_start <= wdata[20:16];
          end
          if (strb[3]) begin
            prog_q[e].exit_count <= wdata[29:24];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tbl_q <= '0;
    end else begin
      for (int i = 0; i < TBL_ENTRIES; i++) begin
        if (tbl_write && (int'(tbl_index) == i) && (tbl_word_index == 2'd0)) begin
          if (strb[0]) begin
            tbl_q[i].kind <= cmd_type_e'(wdata[2:0]);
            tbl_q[i].pre_all <= wdata[3];
            tbl_q[i].mrr_slot <= wdata[4];
          end
          if (strb[1]) begin
            tbl_q[i].wait_clks <= wdata[15:8];
          end
          if (strb[2]) begin
            tbl_q[i].mr_addr <= wdata[23:16];
          end
          if (strb[3]) begin
            tbl_q[i].mr_data <= wdata[31:24];
          end
        end
        if (tbl_write && (int'(tbl_index) == i) && (tbl_word_index == 2'd1)) begin
          if (strb[0]) begin
            tbl_q[i].row[7:0] <= wdata[7:0];
          end
          if (strb[1]) begin
            tbl_q[i].row[15:8] <= wdata[15:8];
          end
          if (strb[2]) begin
            tbl_q[i].row[17:16] <= wdata[17:16];
          end
        end
        if (tbl_write && (int'(tbl_index) == i) && (tbl_word_index == 2'd2)) begin
          if (strb[0]) begin
            tbl_q[i].col[7:0] <= wdata[7:0];
          end
          if (strb[1]) begin
            tbl_q[i].col[10:8] <= wdata[10:8];
          end
          if (strb[2]) begin
            tbl_q[i].bank <= wdata[20:16];
          end
        end
      end
    end
  end

  assign cfg.prog = prog_q;
  assign cfg.tbl  = tbl_q;

  // lane words {rd_invert, rd_lfsr_sel, wr_invert, prbs_seed}
  logic [LANES-1:0][LANE_W-1:0] lane_q;
  logic [LANE_W-1:0] lane_write;

  assign lane_write = {wdata[18:16], wdata[14:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        lane_q[l] <= {3'b000, 15'h7FFF};
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (write && sel_lane && (int'(lane_index) == l)) begin
          if (strb[0]) begin
            lane_q[l][7:0] <= lane_write[7:0];
          end
          if (strb[1]) begin
            lane_q[l][14:8] <= lane_write[14:8];
          end
          if (strb[2]) begin
            lane_q[l][17:15] <= lane_write[17:15];
          end
        end
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign cfg.prbs_seed[l]   = lane_q[l][14:0];
    assign cfg.wr_invert[l]   = lane_q[l][15];
    assign cfg.rd_lfsr_sel[l] = lane_q[l][16];
    assign cfg.rd_invert[l]   = lane_q[l][17];
  end

  // read stage 1
  logic [APB_DW-1:0] page_word;
  logic [APB_DW-1:0] page_s1;
  logic [APB_DW-1:0] prog_s1;
  logic [TBL_BANKS-1:0][APB_DW-1:0] tbl_s1;
  logic [LANE_BANKS-1:0][LANE_W-1:0] lane_s1;
  logic [LANE_PAD-1:0][LANE_W-1:0] lane_pad;

  assign lane_pad = (LANE_PAD * LANE_W)'(lane_q);

  always_comb begin
    page_word = '0;
    for (int i = 0; i < PARAM_WORDS; i++) begin
      if (word == WORD_PARAM_BASE + WORD_W'(i)) begin
        page_word = param_q[i];
      end
    end
    for (int r = 0; r < RANKS; r++) begin
      if (word == WORD_LATENCY + WORD_W'(r)) begin
        page_word = APB_DW'(latency_q[r]);
      end
    end
    if (word == WORD_TRK_RANGES) begin
      page_word = trk_ranges_q;
    end
    if (word == WORD_TRK_PRED) begin
      page_word = trk_pred_q;
    end
    if (word == WORD_TRK_LOOP) begin
      page_word = trk_loop_q;
    end
    if (word == WORD_SETTLE_CHK) begin
      page_word = settle_chk_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_start) begin
      page_s1 <= page_word;
      prog_s1 <= prog_word(prog_q[prog_index], addr[2]);
      for (int b = 0; b < TBL_BANKS; b++) begin
        tbl_s1[b] <= tbl_word(tbl_q[b*16+int'(tbl_index[3:0])], tbl_word_index);
      end
      for (int b = 0; b < LANE_BANKS; b++) begin
        lane_s1[b] <= lane_pad[b*16+int'(lane_index[3:0])];
      end
    end
  end

  // read stage 2
  always_comb begin
    read_data = '0;
    if (sel_page) begin
      read_data = page_s1;
    end
    if (sel_prog) begin
      read_data = prog_s1;
    end
    for (int b = 0; b < TBL_BANKS; b++) begin
      if (sel_table && (int'(tbl_index[TBL_IDX_W-1:4]) == b)) begin
        read_data = tbl_s1[b];
      end
    end
    for (int b = 0; b < LANE_BANKS; b++) begin
      if (sel_lane && (int'(lane_index[7:4]) == b)) begin
        read_data = lane_word(lane_s1[b]);
      end
    end
  end

endmodule
