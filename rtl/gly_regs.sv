module gly_regs
  import gly_pkg::*;
#(
  parameter int RANKS = 2,
  parameter int GROUPS = 20,
  parameter int GROUP_BITS = 4,
  parameter int FINE_W = 6
) (
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         psel,
  input  logic                         penable,
  input  logic                         pwrite,
  input  logic            [APB_AW-1:0] paddr,
  input  logic            [APB_DW-1:0] pwdata,
  input  logic            [       3:0] pstrb,
  input  logic            [       2:0] pprot,
  output logic            [APB_DW-1:0] prdata,
  output logic                         pready,
  output logic                         pslverr,
  output logic                         irq,
         gly_cfg_if.regs               cfg,
         gly_evt_if.regs               evt,
         gly_code_if.user              code,
         gly_shw_if.src                shw
);

  localparam int LANES = GROUPS * GROUP_BITS;
  localparam int GROUP_BANKS = (GROUPS + 15) / 16;
  localparam int GROUP_PAD = GROUP_BANKS * 16;
  localparam int IRQ_W = 9;
  localparam int WORD_W = 6;
  localparam int PARAM_WORDS = int'(REG_VREF_LIST[7:2]) - int'(REG_TRAFFIC[7:2]) + VREF_POINTS / 4;
  localparam int ADDR_MSB = 13;

  // word numbers inside the first 256 bytes
  localparam logic [WORD_W-1:0] WORD_ID = REG_ID[7:2];
  localparam logic [WORD_W-1:0] WORD_BUILD = REG_BUILD[7:2];
  localparam logic [WORD_W-1:0] WORD_CTRL = REG_CTRL[7:2];
  localparam logic [WORD_W-1:0] WORD_STATUS = REG_STATUS[7:2];
  localparam logic [WORD_W-1:0] WORD_IRQ_STATUS = REG_IRQ_STATUS[7:2];
  localparam logic [WORD_W-1:0] WORD_IRQ_ENABLE = REG_IRQ_ENABLE[7:2];
  localparam logic [WORD_W-1:0] WORD_FAIL_INFO = REG_FAIL_INFO[7:2];
  localparam logic [WORD_W-1:0] WORD_PARAM_BASE = REG_TRAFFIC[7:2];
  localparam logic [WORD_W-1:0] WORD_LATENCY = REG_LATENCY[7:2];
  localparam logic [WORD_W-1:0] WORD_TRK_STATUS = REG_TRK_STATUS[7:2];
  localparam logic [WORD_W-1:0] WORD_TRK_RANGES = REG_TRK_RANGES[7:2];
  localparam logic [WORD_W-1:0] WORD_TRK_PRED = REG_TRK_PRED[7:2];
  localparam logic [WORD_W-1:0] WORD_TRK_LOOP = REG_TRK_LOOP[7:2];
  localparam logic [WORD_W-1:0] WORD_SETTLE_CHK = REG_SETTLE_CHK[7:2];
  localparam logic [WORD_W-1:0] WORD_STEP_STATUS = REG_STEP_STATUS[7:2];
  localparam logic [WORD_W-1:0] WORD_GROUP_FAIL = REG_GROUP_FAIL[7:2];

  function automatic logic [APB_DW-1:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // pprot and the byte offset are ignored by the map
  logic unused_apb;
  assign unused_apb = ^{pprot, paddr[1:0]};

  // address decode in the setup phase
  typedef enum logic [3:0] {
    RGN_NONE,
    RGN_REG,
    RGN_PROG,
    RGN_TABLE,
    RGN_LANE,
    RGN_MRR,
    RGN_RESULT,
    RGN_EYE_MAP,
    RGN_CODE
  } region_e;

  region_e dec_region;
  logic dec_mapped;
  logic dec_writable;
  logic dec_config;
  code_kind_e dec_code_kind;
  logic [7:0] dec_code_index;
  logic [WORD_W-1:0] dec_word;

  assign dec_word = paddr[7:2];

  always_comb begin
    dec_region = RGN_NONE;
    dec_mapped = 1'b0;
    dec_writable = 1'b0;
    dec_config = 1'b0;
    dec_code_kind = CODE_RD;
    dec_code_index = paddr[9:2];

    if (paddr[15:14] == REG_CODE_BASE[15:14]) begin
      dec_region   = RGN_CODE;
      dec_writable = 1'b1;
      dec_config   = 1'b1;
      if (paddr[11:10] == CODE_OFS_RD[11:10]) begin
        dec_mapped = 32'(paddr[9:2]) < LANES;
      end else if (paddr[11:10] == CODE_OFS_WR[11:10]) begin
        dec_code_kind = CODE_WR;
        dec_mapped = 32'(paddr[9:2]) < LANES;
      end else begin
        dec_code_index = {3'b0, paddr[6:2]};
        dec_mapped = 32'(paddr[6:2]) < GROUPS;
        if (paddr[11:7] == CODE_OFS_RE[11:7]) begin
          dec_code_kind = CODE_RE;
        end else if (paddr[11:7] == CODE_OFS_WDQS[11:7]) begin
          dec_code_kind = CODE_WDQS;
        end else if (paddr[11:7] == CODE_OFS_VREF[11:7]) begin
          dec_code_kind = CODE_VREF;
        end else begin
          dec_mapped = 1'b0;
        end
      end
      dec_mapped = dec_mapped && (32'(paddr[13:12]) < RANKS);
    end else if (paddr[15:13] == REG_RESULT_BASE[15:13]) begin
      dec_region = RGN_RESULT;
      dec_mapped = (32'(paddr[12:11]) < RANKS) && (32'(paddr[9:2]) < LANES);
    end else if (paddr[15:13] == REG_EYEMAP_BASE[15:13]) begin
      dec_region = RGN_EYE_MAP;
      dec_mapped = (32'(paddr[12:11]) < RANKS) && (32'(paddr[10:6]) < GROUPS);
    end else if (paddr[15:9] == REG_MRR_BASE[15:9]) begin
      dec_region = RGN_MRR;
      dec_mapped = (32'(paddr[8:7]) < RANKS) && (32'(paddr[6:2]) < GROUPS);
    end else if (paddr[15:10] == REG_LANE_BASE[15:10]) begin
      dec_region   = RGN_LANE;
      dec_mapped   = 32'(paddr[9:2]) < LANES;
      dec_writable = 1'b1;
      dec_config   = 1'b1;
    end else if (paddr[15:9] == REG_TABLE_BASE[15:9]) begin
      dec_region   = RGN_TABLE;
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_config   = 1'b1;
    end else if (paddr[15:6] == REG_PROG_BASE[15:6]) begin
      dec_region   = RGN_PROG;
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_config   = 1'b1;
    end else if (paddr[15:8] == 8'h00) begin
      dec_region = RGN_REG;
      case (dec_word)
        WORD_ID, WORD_BUILD, WORD_STATUS, WORD_FAIL_INFO, WORD_TRK_STATUS: dec_mapped = 1'b1;
        WORD_CTRL, WORD_IRQ_STATUS, WORD_IRQ_ENABLE: begin
          dec_mapped   = 1'b1;
          dec_writable = 1'b1;
        end
        WORD_TRK_RANGES, WORD_TRK_PRED, WORD_TRK_LOOP, WORD_SETTLE_CHK: begin
          dec_mapped   = 1'b1;
          dec_writable = 1'b1;
          dec_config   = 1'b1;
        end
        default: begin
          if ((dec_word >= WORD_PARAM_BASE) &&
              (int'(dec_word) < int'(WORD_PARAM_BASE) + PARAM_WORDS)) begin
            dec_mapped   = 1'b1;
            dec_writable = 1'b1;
            dec_config   = 1'b1;
          end
          for (int r = 0; r < RANKS; r++) begin
            if (dec_word == WORD_LATENCY + WORD_W'(r)) begin
              dec_mapped   = 1'b1;
              dec_writable = 1'b1;
              dec_config   = 1'b1;
            end
            if ((dec_word == WORD_STEP_STATUS + WORD_W'(r)) ||
                (dec_word == WORD_GROUP_FAIL + WORD_W'(r))) begin
              dec_mapped = 1'b1;
            end
          end
        end
      endcase
    end
  end

  // transfer state
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DECIDE,
    ST_SELECT,
    ST_CODE,
    ST_MEMORY,
    ST_SHADOW,
    ST_DONE
  } state_e;

  state_e state_q;
  region_e req_region_q;
  logic req_write_q;
  logic [ADDR_MSB:2] req_addr_q;
  logic [APB_DW-1:0] req_wdata_q;
  logic [3:0] req_strb_q;
  logic req_refused_q;
  logic req_config_q;
  code_kind_e req_code_kind_q;
  logic [7:0] req_code_index_q;
  logic pready_q;
  logic pslverr_q;
  logic [APB_DW-1:0] rdata_q;

  logic setup;
  logic run_active;
  logic start_write;
  logic refused;
  logic write_ok;
  logic read_ok;
  logic [APB_DW-1:0] write_mask;
  logic [WORD_W-1:0] req_word;
  logic [RANK_W-1:0] mrr_rank;
  logic [4:0] mrr_group;

  assign setup = (state_q == ST_IDLE) && psel && !penable;
  assign run_active = evt.busy || evt.tracking;
  assign req_word = req_addr_q[7:2];
  assign mrr_rank = req_addr_q[8:7];
  assign mrr_group = req_addr_q[6:2];
  assign write_mask = strobe_mask(req_strb_q);

  assign start_write = (req_region_q == RGN_REG) && (req_word == WORD_CTRL) && req_write_q &&
      req_strb_q[0] && req_wdata_q[0];
  assign refused = req_refused_q || (req_write_q && req_config_q && run_active) ||
      (start_write && (run_active || evt.stuck));
  assign write_ok = (state_q == ST_DECIDE) && req_write_q && !refused;
  assign read_ok = (state_q == ST_DECIDE) && !req_write_q && !refused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_region_q <= RGN_NONE;
      req_write_q <= 1'b0;
      req_addr_q <= '0;
      req_wdata_q <= '0;
      req_strb_q <= '0;
      req_code_kind_q <= CODE_RD;
      req_code_index_q <= '0;
      req_config_q <= 1'b0;
      req_refused_q <= 1'b0;
    end else if (setup) begin
      req_region_q <= dec_region;
      req_write_q <= pwrite;
      req_addr_q <= paddr[ADDR_MSB:2];
      req_wdata_q <= pwdata;
      req_strb_q <= pstrb;
      req_code_kind_q <= dec_code_kind;
      req_code_index_q <= dec_code_index;
      req_config_q <= dec_config;
      req_refused_q <= !dec_mapped || (pwrite && !dec_writable) ||
          (pwrite && (dec_region == RGN_CODE) && (pstrb != 4'hF));
    end
  end

  logic code_done;
  logic [APB_DW-1:0] code_data;
  logic mem_done;
  logic [APB_DW-1:0] mem_data;
  logic shadow_ready;
  logic [APB_DW-1:0] select_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= ST_IDLE;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      rdata_q   <= '0;
    end else begin
      pready_q <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          pslverr_q <= 1'b0;
          if (setup) begin
            state_q <= ST_DECIDE;
          end
        end
        ST_DECIDE: begin
          rdata_q <= '0;
          if (refused) begin
            pslverr_q <= 1'b1;
            pready_q  <= 1'b1;
            state_q   <= ST_DONE;
          end else if (req_write_q) begin
            if (req_region_q == RGN_CODE) begin
              state_q <= ST_SHADOW;
            end else begin
              pready_q <= 1'b1;
              state_q  <= ST_DONE;
            end
          end else if (req_region_q == RGN_CODE) begin
            state_q <= ST_CODE;
          end else if ((req_region_q == RGN_RESULT) || (req_region_q == RGN_EYE_MAP)) begin
            state_q <= ST_MEMORY;
          end else begin
            state_q <= ST_SELECT;
          end
        end
        ST_SELECT: begin
          rdata_q  <= select_data;
          pready_q <= 1'b1;
          state_q  <= ST_DONE;
        end
        ST_CODE: begin
          if (code_done) begin
            rdata_q  <= code_data;
            pready_q <= 1'b1;
            state_q  <= ST_DONE;
          end
        end
        ST_MEMORY: begin
          if (mem_done) begin
            rdata_q  <= mem_data;
            pready_q <= 1'b1;
            state_q  <= ST_DONE;
          end
        end
        ST_SHADOW: begin
          if (shadow_ready) begin
            pready_q <= 1'b1;
            state_q  <= ST_DONE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // gated with rst_n so that pready is also low in the first cycle of a reset,
  // before the synchronous reset has cleared the flop
  assign pready  = pready_q && rst_n;
  assign pslverr = pslverr_q && pready;
  assign prdata  = rdata_q;

  // control
  logic trk_en_q;
  logic settle_en_q;
  logic [RANKS-1:0] rank_en_q;
  logic start_q;
  logic abort_q;
  logic apply_q;
  logic ctrl_write;

  assign ctrl_write = write_ok && (req_region_q == RGN_REG) && (req_word == WORD_CTRL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trk_en_q <= 1'b0;
      settle_en_q <= 1'b0;
      rank_en_q <= '1;
      start_q <= 1'b0;
      abort_q <= 1'b0;
      apply_q <= 1'b0;
    end else begin
      start_q <= 1'b0;
      abort_q <= 1'b0;
      apply_q <= 1'b0;
      if (ctrl_write && req_strb_q[0]) begin
        abort_q  <= req_wdata_q[1];
        trk_en_q <= req_wdata_q[3];
        // only ABORT and TRK_EN take effect while a program or tracking runs
        if (!run_active) begin
          start_q <= req_wdata_q[0];
          apply_q <= req_wdata_q[2];
          settle_en_q <= req_wdata_q[4];
        end
      end
      if (ctrl_write && req_strb_q[1] && !run_active) begin
        rank_en_q <= req_wdata_q[8+:RANKS];
      end
    end
  end

  // interrupts
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_clear;
  logic irq_q;

  assign irq_event = {
    evt.ev_apply_done,
    evt.ev_clamp,
    evt.ev_ack_drop,
    evt.ev_stuck,
    evt.ev_aborted,
    evt.ev_timeout,
    evt.ev_step_fail,
    evt.ev_item_fail || evt.ev_osc_reject,
    evt.prog_end
  };

  always_comb begin
    irq_clear = '0;
    if (write_ok && (req_region_q == RGN_REG) && (req_word == WORD_IRQ_STATUS)) begin
      irq_clear = IRQ_W'(req_wdata_q & write_mask);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
      if (write_ok && (req_region_q == RGN_REG) && (req_word == WORD_IRQ_ENABLE)) begin
        if (req_strb_q[0]) begin
          irq_enable_q[7:0] <= req_wdata_q[7:0];
        end
        if (req_strb_q[1]) begin
          irq_enable_q[8] <= req_wdata_q[8];
        end
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // step results
  logic [RANKS-1:0][PROG_ENTRIES-1:0][2:0] step_status_q;
  logic [RANKS-1:0][GROUPS-1:0] group_fail_q;
  step_status_e last_status_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_status_q <= '0;
      group_fail_q  <= '0;
      last_status_q <= SST_NONE;
    end else begin
      if (start_q) begin
        step_status_q <= '0;
        group_fail_q  <= '0;
        last_status_q <= SST_NONE;
      end
      // settle runs as step END and has no program entry of its own
      if (evt.step_end) begin
        last_status_q <= evt.step_status;
        for (int r = 0; r < RANKS; r++) begin
          if ((int'(evt.cur_rank) == r) && (evt.cur_step != STEP_END)) begin
            step_status_q[r][evt.prog_idx] <= evt.step_status;
          end
        end
      end
      if (evt.grp_fail_we) begin
        for (int r = 0; r < RANKS; r++) begin
          for (int g = 0; g < GROUPS; g++) begin
            if ((int'(evt.grp_fail_rank) == r) && (int'(evt.grp_fail_group) == g)) begin
              group_fail_q[r][g] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // read stage 1
  logic [APB_DW-1:0] reg_word;
  logic [APB_DW-1:0] reg_s1;
  logic [RANKS-1:0][GROUP_BANKS-1:0][15:0] mrr_s1;
  logic [RANKS-1:0][GROUP_PAD-1:0][15:0] mrr_pad;

  for (genvar r = 0; r < RANKS; r++) begin : g_mrr_pad
    assign mrr_pad[r] = (GROUP_PAD * 16)'(evt.mrr_value[r]);
  end

  always_comb begin
    reg_word = '0;
    case (req_word)
      WORD_ID: reg_word = ID_VALUE;
      WORD_BUILD: begin
        reg_word[2:0]   = 3'(RANKS);
        reg_word[12:8]  = 5'(GROUPS);
        reg_word[19:16] = 4'(GROUP_BITS);
        reg_word[27:24] = 4'(FINE_W);
      end
      WORD_CTRL: begin
        reg_word[3] = trk_en_q;
        reg_word[4] = settle_en_q;
        reg_word[8+:RANKS] = rank_en_q;
      end
      WORD_STATUS: begin
        reg_word[0] = evt.busy;
        reg_word[1] = evt.tracking;
        reg_word[2] = evt.dirty;
        reg_word[3] = evt.win_active;
        reg_word[4] = evt.stuck;
        reg_word[10:8] = evt.prog_idx;
        reg_word[13:12] = evt.cur_rank;
        reg_word[19:16] = evt.cur_step;
        reg_word[22:20] = last_status_q;
      end
      WORD_IRQ_STATUS: reg_word = APB_DW'(irq_status_q);
      WORD_IRQ_ENABLE: reg_word = APB_DW'(irq_enable_q);
      WORD_FAIL_INFO: reg_word = evt.fail_info;
      WORD_TRK_STATUS: reg_word = evt.trk_status;
      default: begin
        for (int r = 0; r < RANKS; r++) begin
          if (req_word == WORD_STEP_STATUS + WORD_W'(r)) begin
            for (int e = 0; e < PROG_ENTRIES; e++) begin
              reg_word[4*e+:3] = step_status_q[r][e];
            end
          end
          if (req_word == WORD_GROUP_FAIL + WORD_W'(r)) begin
            reg_word = APB_DW'(group_fail_q[r]);
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (read_ok) begin
      reg_s1 <= reg_word;
      for (int r = 0; r < RANKS; r++) begin
        for (int b = 0; b < GROUP_BANKS; b++) begin
          mrr_s1[r][b] <= mrr_pad[r][b*16+int'(mrr_group[3:0])];
        end
      end
    end
  end

  // read stage 2
  logic [APB_DW-1:0] cfg_data;

  always_comb begin
    select_data = cfg_data;
    if (req_region_q == RGN_REG) begin
      select_data = select_data | reg_s1;
    end
    for (int r = 0; r < RANKS; r++) begin
      for (int b = 0; b < GROUP_BANKS; b++) begin
        if ((req_region_q == RGN_MRR) && (int'(mrr_rank) == r) && (int'(mrr_group[4]) == b)) begin
          select_data = APB_DW'(mrr_s1[r][b]);
        end
      end
    end
  end

  // parameters, program, table and lanes
  gly_regs_cfg #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS)
  ) u_cfg (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .evt(evt),
    .start(start_q),
    .abort(abort_q),
    .apply(apply_q),
    .trk_en(trk_en_q),
    .settle_en(settle_en_q),
    .rank_en(rank_en_q),
    .write(write_ok),
    .read_start(read_ok),
    .sel_page(req_region_q == RGN_REG),
    .sel_prog(req_region_q == RGN_PROG),
    .sel_table(req_region_q == RGN_TABLE),
    .sel_lane(req_region_q == RGN_LANE),
    .addr(req_addr_q[9:2]),
    .wdata(req_wdata_q),
    .strb(req_strb_q),
    .read_data(cfg_data)
  );

  // results and eye map
  logic mem_req;
  logic [RANKS-1:0] clear_ranks;

  assign clear_ranks = start_q ? rank_en_q : '0;

  assign mem_req = (read_ok && ((req_region_q == RGN_RESULT) || (req_region_q == RGN_EYE_MAP))) ||
      (state_q == ST_MEMORY);

  gly_regs_mem #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS)
  ) u_mem (
    .clk(clk),
    .rst_n(rst_n),
    .evt(evt),
    .clear_ranks(clear_ranks),
    .read_req(mem_req),
    .read_map(req_region_q == RGN_EYE_MAP),
    .read_rank(req_addr_q[12:11]),
    .read_kind(req_addr_q[10]),
    .read_lane(req_addr_q[9:2]),
    .read_group(req_addr_q[10:6]),
    .read_point(req_addr_q[5:2]),
    .read_done(mem_done),
    .read_data(mem_data)
  );

  // code window
  gly_regs_code #(
    .RANKS(RANKS),
    .GROUPS(GROUPS),
    .GROUP_BITS(GROUP_BITS),
    .FINE_W(FINE_W)
  ) u_code (
    .clk(clk),
    .rst_n(rst_n),
    .code(code),
    .shw(shw),
    .kind(req_code_kind_q),
    .rank(req_addr_q[13:12]),
    .index(req_code_index_q),
    .read_start(read_ok && (req_region_q == RGN_CODE)),
    .read_done(code_done),
    .read_data(code_data),
    .write_valid(state_q == ST_SHADOW),
    .write_data(req_wdata_q[RE_COARSE_W+FINE_W-1:0]),
    .write_ready(shadow_ready)
  );

endmodule
