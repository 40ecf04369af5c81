module gly_chk_carry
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
  input logic [RANKS-1:0][GROUPS-1:0][     FINE_W-1:0] wdqs_fine
);

  localparam int LANE_CODES = RANKS * LANES;
  localparam int GROUP_CODES = RANKS * GROUPS;
  localparam int CODES = 2 * LANE_CODES + 2 * GROUP_CODES;
  localparam int MAX_STEP = 2;

  int failures = 0;

  // every coarse and fine pair as one number, widened to the receive-enable width
  logic [CODES-1:0][RE_W-1:0] code;
  logic [CODES-1:0][RE_W-1:0] code_q;
  logic [CODES-1:0] changed;
  logic [CODES-1:0] seen;
  logic [CODES-1:0] twice;
  logic [CODES-1:0] jump;
  logic [CODES-1:0] carried;
  int carries = 0;
  logic [CODES-1:0] code_limited;
  logic [1:0][CODES-1:0] limited_history;
  logic request_q;
  logic live_q;

  for (genvar r = 0; r < RANKS; r++) begin : g_rank
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      assign code[r*LANES+l] = RE_W'({rd_coarse[r][l], rd_fine[r][l]});
      assign code[LANE_CODES+r*LANES+l] = RE_W'({wr_coarse[r][l], wr_fine[r][l]});
      assign code_limited[r*LANES+l] = limited[r*GROUPS+l/GROUP_BITS][3+GROUP_BITS+l%GROUP_BITS];
      assign code_limited[LANE_CODES+r*LANES+l] = limited[r*GROUPS+l/GROUP_BITS][3+l%GROUP_BITS];
    end
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      assign code[2*LANE_CODES+r*GROUPS+g] = {re_coarse[r][g], re_fine[r][g]};
      assign code[2*LANE_CODES+GROUP_CODES+r*GROUPS+g] = RE_W'({
        wdqs_coarse[r][g], wdqs_fine[r][g]
      });
      assign code_limited[2*LANE_CODES+r*GROUPS+g] = limited[r*GROUPS+g][2];
      assign code_limited[2*LANE_CODES+GROUP_CODES+r*GROUPS+g] = limited[r*GROUPS+g][1];
    end
  end

  // limit flags as they stood when the group's step was computed
  always_ff @(posedge clk) begin
    code_q <= code;
    request_q <= phyupd_req;
    limited_history <= {limited_history[0], code_limited};
    live_q <= rst_n;
  end

  for (genvar i = 0; i < CODES; i++) begin : g_code
    logic [RE_W:0] distance;
    assign changed[i] = live_q && (code[i] != code_q[i]);
    assign distance = (code[i] > code_q[i]) ? {1'b0, code[i]} - {1'b0, code_q[i]}
                                            : {1'b0, code_q[i]} - {1'b0, code[i]};
    assign twice[i] = changed[i] && seen[i];
    assign jump[i] = changed[i] && limited_history[1][i] && (distance > (RE_W + 1)'(MAX_STEP));
    assign carried[i] = changed[i] && (distance < (RE_W + 1)'(1 << FINE_W))
        && (code[i][RE_W-1:FINE_W] != code_q[i][RE_W-1:FINE_W]);
  end

  // A code whose coarse and fine land in different cycles changes twice in
  // one window, and in a limited code the first half shows as a jump of about
  // a UI.
  always_ff @(posedge clk) begin
    if (!rst_n || !request_q) seen <= '0;
    else seen <= seen | changed;
  end

  function automatic string code_name(int index);
    if (index < LANE_CODES)
      return $sformatf("read code rank %0d lane %0d", index / LANES, index % LANES);
    if (index < 2 * LANE_CODES)
      return $sformatf(
          "write code rank %0d lane %0d", (index - LANE_CODES) / LANES, (index - LANE_CODES) % LANES
      );
    if (index < 2 * LANE_CODES + GROUP_CODES)
      return $sformatf(
          "receive-enable code rank %0d group %0d",
          (index - 2 * LANE_CODES) / GROUPS,
          (index - 2 * LANE_CODES) % GROUPS
      );
    return $sformatf(
        "write DQS code rank %0d group %0d",
        (index - 2 * LANE_CODES - GROUP_CODES) / GROUPS,
        (index - 2 * LANE_CODES - GROUP_CODES) % GROUPS
    );
  endfunction

  function automatic string first_of(logic [CODES-1:0] flags);
    for (int i = 0; i < CODES; i++) begin
      if (flags[i]) return $sformatf("%s from %0d to %0d", code_name(i), code_q[i], code[i]);
    end
    return "no code";
  endfunction

  a_carry_once :
  assert property (@(posedge clk) disable iff (!rst_n) twice == '0)
  else begin
    failures++;
    $display("%t ERROR: chk_carry: %s changed a second time in one window", $time, first_of(twice));
  end

  a_carry_no_jump :
  assert property (@(posedge clk) disable iff (!rst_n) jump == '0)
  else begin
    failures++;
    $display("%t ERROR: chk_carry: %s jumped with its step limit set", $time, first_of(jump));
  end

  // carries between fine and coarse
  always @(posedge clk) begin
    if (rst_n && carried != '0) carries <= carries + 1;
  end

  c_carry :
  cover property (@(posedge clk) disable iff (!rst_n) carried != '0);

endmodule
