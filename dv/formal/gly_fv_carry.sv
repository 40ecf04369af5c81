module gly_fv_carry
  import gly_pkg::*;
#(
    parameter int RANKS = 2,
    parameter int GROUPS = 2,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 4,
    localparam int SOURCES = 5,
    localparam int SHW_W = RE_COARSE_W + FINE_W + 2,
    localparam int CODE_W = COARSE_W + FINE_W,
    localparam int RE_W = RE_COARSE_W + FINE_W,
    localparam int BIT_W = $clog2(GROUP_BITS)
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
    input logic                                                phyupd_ack,
    input logic       [ RANK_W-1:0]                            pick_rank,
    input logic       [        4:0]                            pick_group,
    input code_kind_e                                          pick_kind,
    input logic       [  BIT_W-1:0]                            pick_bit
);

  localparam logic [RE_W-1:0] CENTRE = RE_W'(1) << (FINE_W + 1);
  localparam logic [RE_W-1:0] CODE_MAX = RE_W'((1 << CODE_W) - 1);
  localparam logic [RE_W-1:0] RE_MAX = '1;
  localparam logic [RE_W-1:0] VREF_MAX = RE_W'((1 << VREF_W) - 1);
  localparam logic [RE_W-1:0] VREF_RESET = RE_W'(64);
  localparam int LAG = 3;
  localparam int MAX_STEP = 2;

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

  logic [SOURCES-1:0] shw_ready;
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
    assign shw_ready[s] = shw[s].ready;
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

  // one code, chosen freely and held
  logic [RANK_W-1:0] pick_rank_q;
  logic [4:0] pick_group_q;
  code_kind_e pick_kind_q;
  logic [BIT_W-1:0] pick_bit_q;

  always_ff @(posedge clk) begin
    pick_rank_q  <= pick_rank;
    pick_group_q <= pick_group;
    pick_kind_q  <= pick_kind;
    pick_bit_q   <= pick_bit;
  end

  always_comb begin
    assume (pick_rank < RANK_W'(RANKS));
    assume (pick_group < 5'(GROUPS));
    assume (pick_kind inside {CODE_RD, CODE_WR, CODE_RE, CODE_WDQS, CODE_VREF});
    if (started) begin
      assume (pick_rank == pick_rank_q);
      assume (pick_group == pick_group_q);
      assume (pick_kind == pick_kind_q);
      assume (pick_bit == pick_bit_q);
    end
  end

  logic [RE_W-1:0] observed;
  logic [RE_W-1:0] limit;
  logic [RE_W-1:0] reset_value;
  logic lane_kind;
  int lane;

  assign lane = int'(pick_group) * GROUP_BITS + int'(pick_bit);
  assign lane_kind = (pick_kind == CODE_RD) || (pick_kind == CODE_WR);

  always_comb begin
    unique case (pick_kind)
      CODE_RD: begin
        observed = RE_W'(code.rd[pick_rank][lane]);
        limit = CODE_MAX;
        reset_value = CENTRE;
      end
      CODE_WR: begin
        observed = RE_W'(code.wr[pick_rank][lane]);
        limit = CODE_MAX;
        reset_value = CENTRE;
      end
      CODE_RE: begin
        observed = code.re[pick_rank][pick_group];
        limit = RE_MAX;
        reset_value = '0;
      end
      CODE_WDQS: begin
        observed = RE_W'(code.wdqs[pick_rank][pick_group]);
        limit = CODE_MAX;
        reset_value = CENTRE;
      end
      default: begin
        observed = RE_W'(code.vref[pick_rank][pick_group]);
        limit = VREF_MAX;
        reset_value = VREF_RESET;
      end
    endcase
  end

  // shadow of the chosen code, from accepted writes
  logic write_hit;
  logic [SHW_W-1:0] write_raw;
  logic [RE_W-1:0] write_value;

  always_comb begin
    write_hit = 1'b0;
    write_raw = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (shw_valid[s] && shw_ready[s] && (shw_rank[s] == pick_rank)
          && (shw_group[s] == pick_group) && (shw_kind[s] == pick_kind)
          && shw_mask[s][lane_kind ? pick_bit : '0]) begin
        write_hit = 1'b1;
        write_raw = shw_value[s][lane_kind?pick_bit : '0];
      end
    end

    if (write_raw[SHW_W-1]) write_value = '0;
    else if (write_raw > SHW_W'(limit)) write_value = limit;
    else write_value = RE_W'(write_raw);
  end

  // A window applies the shadow as it stood LAG cycles before the change,
  // so later writes wait for the next window.
  logic [LAG:0][RE_W-1:0] shadow_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_history <= {(LAG + 1) {reset_value}};
    end else begin
      shadow_history[0] <= write_hit ? write_value : shadow_history[0];
      for (int k = 1; k <= LAG; k++) shadow_history[k] <= shadow_history[k-1];
    end
  end

  // expected value of a change
  // A group's step is computed two cycles before its codes change, with the
  // limit flag of the code as it stood then.
  logic live_q;
  logic [1:0] limited_history;
  logic limited;
  logic limit_design;
  int limit_slot;

  assign limit_slot = int'(pick_rank) * GROUPS + int'(pick_group);

  always_comb begin
    unique case (pick_kind)
      CODE_RD:   limit_design = u_upd.limit_q[limit_slot].rd[pick_bit];
      CODE_WR:   limit_design = u_upd.limit_q[limit_slot].wr[pick_bit];
      CODE_RE:   limit_design = u_upd.limit_q[limit_slot].re;
      CODE_WDQS: limit_design = u_upd.limit_q[limit_slot].wdqs;
      default:   limit_design = u_upd.limit_q[limit_slot].vref;
    endcase
  end
  logic [RE_W-1:0] observed_q;
  logic [RE_W-1:0] target;
  logic [RE_W-1:0] expected;

  always_ff @(posedge clk) begin
    live_q <= rst_n;
    limited_history <= {limited_history[0], limit_design};
    observed_q <= observed;
  end

  assign target = shadow_history[LAG];
  assign limited = limited_history[1];

  always_comb begin
    if (limited && ({1'b0, target} > {1'b0, observed_q} + (RE_W + 1)'(MAX_STEP)))
      expected = observed_q + RE_W'(MAX_STEP);
    else if (limited && ({1'b0, target} + (RE_W + 1)'(MAX_STEP) < {1'b0, observed_q}))
      expected = observed_q - RE_W'(MAX_STEP);
    else expected = target;
  end

  always_comb begin
    if (started && live_q && (observed != observed_q)) assert (observed == expected);
  end

`ifndef FV_PROPERTY_ONLY
  // the design's shadow copy tracks the model, which keeps the induction short
  logic [RE_W-1:0] shadow_design;
  int slot;

  assign slot = int'(pick_rank) * GROUPS + int'(pick_group);

  always_comb begin
    unique case (pick_kind)
      CODE_RD:   shadow_design = RE_W'(u_upd.shadow_q[slot].rd[pick_bit]);
      CODE_WR:   shadow_design = RE_W'(u_upd.shadow_q[slot].wr[pick_bit]);
      CODE_RE:   shadow_design = u_upd.shadow_q[slot].re;
      CODE_WDQS: shadow_design = RE_W'(u_upd.shadow_q[slot].wdqs);
      default:   shadow_design = RE_W'(u_upd.shadow_q[slot].vref);
    endcase
    if (started && live_q) assert (shadow_design == shadow_history[1]);
  end
`endif

endmodule
