module gly_fv_step
  import gly_pkg::*;
#(
    parameter int RANKS = 2,
    parameter int GROUPS = 2,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 4,
    localparam int SOURCES = 5,
    localparam int SHW_W = RE_COARSE_W + FINE_W + 2,
    localparam int RE_W = RE_COARSE_W + FINE_W,
    localparam int SLOTS = RANKS * GROUPS,
    localparam int PER_GROUP = 2 * GROUP_BITS + 3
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

  logic phyupd_req;
  logic [1:0] phyupd_type;
  logic [SOURCES-1:0] shw_ready;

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

  // every code of a (rank, group) as one number
  logic [SLOTS-1:0][PER_GROUP-1:0][RE_W-1:0] codes;

  for (genvar r = 0; r < RANKS; r++) begin : g_rank
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      for (genvar b = 0; b < GROUP_BITS; b++) begin : g_bit
        assign codes[r*GROUPS+g][2*b]   = RE_W'(code.rd[r][g*GROUP_BITS+b]);
        assign codes[r*GROUPS+g][2*b+1] = RE_W'(code.wr[r][g*GROUP_BITS+b]);
      end
      assign codes[r*GROUPS+g][2*GROUP_BITS]   = code.re[r][g];
      assign codes[r*GROUPS+g][2*GROUP_BITS+1] = RE_W'(code.wdqs[r][g]);
      assign codes[r*GROUPS+g][2*GROUP_BITS+2] = RE_W'(code.vref[r][g]);
    end
  end

  // The base follows the codes while no request is up, so inside a window
  // it holds the values from before the window.
  logic live_q;
  logic window_q;
  logic granted_q;
  logic [SLOTS-1:0][PER_GROUP-1:0][RE_W-1:0] codes_q;
  logic [SLOTS-1:0][PER_GROUP-1:0][RE_W-1:0] base;
  logic [SLOTS-1:0] group_changed;
  logic [SLOTS-1:0] group_seen;

  always_ff @(posedge clk) begin
    live_q <= rst_n;
    window_q <= phyupd_req;
    granted_q <= phyupd_req && phyupd_ack;
    codes_q <= codes;
    if (!phyupd_req) base <= codes;
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) group_changed[s] = codes[s] != codes_q[s];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !window_q) group_seen <= '0;
    else group_seen <= group_seen | group_changed;
  end

  // limit flags of the codes
  // The wrapper keeps the limit of the last accepted write to every code. A
  // group's step is computed two cycles before its codes change, from the
  // flags as they stood then.
  logic [SLOTS-1:0][PER_GROUP-1:0] limit_design;
  logic [1:0][SLOTS-1:0][PER_GROUP-1:0] limit_model;
  logic [1:0][SLOTS-1:0][PER_GROUP-1:0] limit_history;

  for (genvar s = 0; s < SLOTS; s++) begin : g_limit
    for (genvar b = 0; b < GROUP_BITS; b++) begin : g_bit
      assign limit_design[s][2*b]   = u_upd.limit_q[s].rd[b];
      assign limit_design[s][2*b+1] = u_upd.limit_q[s].wr[b];
    end
    assign limit_design[s][2*GROUP_BITS]   = u_upd.limit_q[s].re;
    assign limit_design[s][2*GROUP_BITS+1] = u_upd.limit_q[s].wdqs;
    assign limit_design[s][2*GROUP_BITS+2] = u_upd.limit_q[s].vref;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_model <= '0;
    end else begin
      limit_model[1] <= limit_model[0];
      for (int src = 0; src < SOURCES; src++) begin
        if (shw_valid[src] && shw_ready[src] && (shw_group[src] < 5'(GROUPS))
            && (int'(shw_rank[src]) < RANKS)) begin
          for (int s = 0; s < SLOTS; s++) begin
            if (int'(shw_rank[src]) * GROUPS + int'(shw_group[src]) == s) begin
              for (int b = 0; b < GROUP_BITS; b++) begin
                if (shw_kind[src] == CODE_RD && shw_mask[src][b])
                  limit_model[0][s][2*b] <= shw_limit[src];
                if (shw_kind[src] == CODE_WR && shw_mask[src][b])
                  limit_model[0][s][2*b+1] <= shw_limit[src];
              end
              if (shw_kind[src] == CODE_RE && shw_mask[src][0])
                limit_model[0][s][2*GROUP_BITS] <= shw_limit[src];
              if (shw_kind[src] == CODE_WDQS && shw_mask[src][0])
                limit_model[0][s][2*GROUP_BITS+1] <= shw_limit[src];
              if (shw_kind[src] == CODE_VREF && shw_mask[src][0])
                limit_model[0][s][2*GROUP_BITS+2] <= shw_limit[src];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) limit_history <= {limit_history[0], limit_design};

  // A limited code moves at most two steps in a window, a group changes once
  // per window, and every flag holds the limit of the last write to its code.
  always_comb begin
    logic [RE_W:0] distance;
    for (int s = 0; s < SLOTS; s++) begin
      for (int c = 0; c < PER_GROUP; c++) begin
        distance = (codes[s][c] > base[s][c]) ? {1'b0, codes[s][c]} - {1'b0, base[s][c]}
                                              : {1'b0, base[s][c]} - {1'b0, codes[s][c]};
        if (started && live_q && limit_history[1][s][c] && (codes[s][c] != codes_q[s][c]))
          assert (distance <= (RE_W + 1)'(MAX_STEP));
      end
      if (started && live_q && window_q) assert (!(group_changed[s] && group_seen[s]));
    end
    if (started && live_q) assert (limit_design == limit_model[1]);
  end

`ifndef FV_PROPERTY_ONLY
  // Strengthening for the induction. The idle state, the first of its
  // enumeration, never holds the request. A group seen to change in this
  // window is marked as applied, and any other group still holds its base.
  always_comb begin
    if (started && live_q) begin
      assert (!u_upd.req_q || (u_upd.state_q != '0));
      assert (granted_q || (group_changed == '0));
      for (int s = 0; s < SLOTS; s++) begin
        if (window_q && group_seen[s]) assert (u_upd.applied_q[s]);
        if (window_q && !group_seen[s]) assert (codes_q[s] == base[s]);
      end
    end
  end
`endif

endmodule
