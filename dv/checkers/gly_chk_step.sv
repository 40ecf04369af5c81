module gly_chk_step
  import gly_pkg::*;
#(
  parameter int RANKS = 2,
  parameter int GROUPS = 20,
  parameter int GROUP_BITS = 4,
  parameter int FINE_W = 6,
  localparam int LANES = GROUPS * GROUP_BITS,
  localparam int CODE_W = COARSE_W + FINE_W,
  localparam int RE_W = RE_COARSE_W + FINE_W
) (
  input logic                                          clk,
  input logic                                          rst_n,
  input logic                                          phyupd_req,
  input logic [      1:0]                              phyupd_type,
  input logic [RANKS*GROUPS-1:0][2*GROUP_BITS+2:0]     limited,
  input logic [RANKS-1:0][ LANES-1:0][   COARSE_W-1:0] rd_coarse,
  input logic [RANKS-1:0][ LANES-1:0][     FINE_W-1:0] rd_fine,
  input logic [RANKS-1:0][ LANES-1:0][   COARSE_W-1:0] wr_coarse,
  input logic [RANKS-1:0][ LANES-1:0][     FINE_W-1:0] wr_fine,
  input logic [RANKS-1:0][GROUPS-1:0][RE_COARSE_W-1:0] re_coarse,
  input logic [RANKS-1:0][GROUPS-1:0][     FINE_W-1:0] re_fine,
  input logic [RANKS-1:0][GROUPS-1:0][   COARSE_W-1:0] wdqs_coarse,
  input logic [RANKS-1:0][GROUPS-1:0][     FINE_W-1:0] wdqs_fine,
  input logic [RANKS-1:0][GROUPS-1:0][     VREF_W-1:0] vref
);

  localparam int TRACKING = 1;
  localparam int MAX_STEP = 2;
  localparam int PAIRS = RANKS * GROUPS;
  // per group: read and write code of each lane, receive enable, write DQS, Vref
  localparam int PER_GROUP = 2 * GROUP_BITS + 3;

  int failures = 0;
  int tracking_windows = 0;

  logic [PAIRS-1:0][PER_GROUP-1:0][RE_W-1:0] code;
  logic [PAIRS-1:0][PER_GROUP-1:0][RE_W-1:0] code_q;
  logic [PAIRS-1:0][PER_GROUP-1:0][RE_W-1:0] base;
  logic [PAIRS-1:0][PER_GROUP-1:0] too_far;
  logic [PAIRS-1:0] group_changed;
  logic [PAIRS-1:0][PER_GROUP-1:0] limited_change;
  logic limited_step;
  logic [PAIRS-1:0] group_seen;
  logic [PAIRS-1:0] rewritten;
  logic [PAIRS-1:0][PER_GROUP-1:0] code_limited;
  logic [1:0][PAIRS-1:0][PER_GROUP-1:0] limited_history;
  logic request_q;
  logic live_q;

  for (genvar r = 0; r < RANKS; r++) begin : g_rank
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      localparam int P = r * GROUPS + g;
      // flags packed from the top as read lanes, write lanes, receive enable, write DQS, Vref
      for (genvar b = 0; b < GROUP_BITS; b++) begin : g_bit
        assign code[P][2*b]   = RE_W'({rd_coarse[r][g*GROUP_BITS+b], rd_fine[r][g*GROUP_BITS+b]});
        assign code[P][2*b+1] = RE_W'({wr_coarse[r][g*GROUP_BITS+b], wr_fine[r][g*GROUP_BITS+b]});
        assign code_limited[P][2*b] = limited[P][3+GROUP_BITS+b];
        assign code_limited[P][2*b+1] = limited[P][3+b];
      end
      assign code[P][2*GROUP_BITS]   = {re_coarse[r][g], re_fine[r][g]};
      assign code[P][2*GROUP_BITS+1] = RE_W'({wdqs_coarse[r][g], wdqs_fine[r][g]});
      assign code[P][2*GROUP_BITS+2] = RE_W'(vref[r][g]);
      assign code_limited[P][2*GROUP_BITS] = limited[P][2];
      assign code_limited[P][2*GROUP_BITS+1] = limited[P][1];
      assign code_limited[P][2*GROUP_BITS+2] = limited[P][0];

      for (genvar c = 0; c < PER_GROUP; c++) begin : g_code
        logic [RE_W:0] distance;
        assign distance = (code[P][c] > base[P][c]) ? {1'b0, code[P][c]} - {1'b0, base[P][c]}
                                                    : {1'b0, base[P][c]} - {1'b0, code[P][c]};
        assign limited_change[P][c] = live_q && limited_history[1][P][c]
            && (code[P][c] != code_q[P][c]);
        assign too_far[P][c] = limited_change[P][c] && (distance > (RE_W + 1)'(MAX_STEP));
      end

      assign group_changed[P] = live_q && (code[P] != code_q[P]);
      assign rewritten[P] = request_q && group_changed[P] && group_seen[P];
    end
  end

  // The base follows the codes while no request is up, so inside a window it
  // holds the value before the window. A group's step is computed two cycles
  // before its codes change, from the limit flags of its codes as they were
  // then.
  always_ff @(posedge clk) begin
    code_q <= code;
    request_q <= phyupd_req;
    limited_history <= {limited_history[0], code_limited};
    live_q <= rst_n;
    if (!request_q) base <= code;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !request_q) group_seen <= '0;
    else group_seen <= group_seen | group_changed;
  end

  always @(posedge clk) begin
    if (rst_n && phyupd_req && !request_q && phyupd_type == 2'(TRACKING))
      tracking_windows <= tracking_windows + 1;
  end

  function automatic string code_name(int pair, int index);
    int rank;
    int group;
    rank  = pair / GROUPS;
    group = pair % GROUPS;
    if (index < 2 * GROUP_BITS && index % 2 == 0)
      return $sformatf("read code rank %0d lane %0d", rank, group * GROUP_BITS + index / 2);
    if (index < 2 * GROUP_BITS)
      return $sformatf("write code rank %0d lane %0d", rank, group * GROUP_BITS + index / 2);
    if (index == 2 * GROUP_BITS)
      return $sformatf("receive-enable code rank %0d group %0d", rank, group);
    if (index == 2 * GROUP_BITS + 1)
      return $sformatf("write DQS code rank %0d group %0d", rank, group);
    return $sformatf("Vref rank %0d group %0d", rank, group);
  endfunction

  function automatic string first_far();
    for (int p = 0; p < PAIRS; p++) begin
      for (int c = 0; c < PER_GROUP; c++) begin
        if (too_far[p][c])
          return $sformatf("%s moved from %0d to %0d", code_name(p, c), base[p][c], code[p][c]);
      end
    end
    return "no code";
  endfunction

  function automatic string first_rewritten();
    for (int p = 0; p < PAIRS; p++) begin
      if (rewritten[p]) return $sformatf("rank %0d group %0d", p / GROUPS, p % GROUPS);
    end
    return "no group";
  endfunction

  assign limited_step = limited_change != '0;

  a_step_limit :
  assert property (@(posedge clk) disable iff (!rst_n) too_far == '0)
  else begin
    failures++;
    $display("%t ERROR: chk_step: %s in one window with its step limit set", $time, first_far());
  end

  a_group_once :
  assert property (@(posedge clk) disable iff (!rst_n) rewritten == '0)
  else begin
    failures++;
    $display("%t ERROR: chk_step: %s written twice in one window", $time,
             first_rewritten());
  end

  c_limited_step :
  cover property (@(posedge clk) disable iff (!rst_n) limited_step);

endmodule
