module gly_trk_vote
  import gly_pkg::*;
#(
  parameter int RANKS = 2,
  parameter int GROUPS = 20,
  parameter int GROUP_BITS = 4,
  parameter int FINE_W = 6,
  parameter int VOTE_W = 14,
  localparam int LANES = GROUPS * GROUP_BITS,
  localparam int CODE_W = COARSE_W + FINE_W,
  localparam int COUNT_W = 5
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic [     LANES-1:0][ BEATS-1:0] rd_dq,
  input  logic [     LANES-1:0][ BEATS-1:0] rd_edge,
  input  logic [    GROUPS-1:0][ BEATS-1:0] rd_valid,
  input  logic [    GROUPS-1:0][RANK_W-1:0] rd_rank,
  input  logic [RANKS-1:0][LANES-1:0][CODE_W-1:0] code_rd,
  input  logic [           3:0]             votes,
  input  logic                              clear,
  input  logic                              take,
  input  logic [    RANK_W-1:0]             take_rank,
  input  logic [           4:0]             take_group,
  output logic [GROUP_BITS-1:0][VOTE_W-1:0] take_diff,
  output logic [GROUP_BITS-1:0][VOTE_W-1:0] take_total,
  output logic [GROUP_BITS-1:0][      15:0] take_half,
  output logic [GROUP_BITS-1:0][CODE_W-1:0] take_code,
  output logic [           15:0]             clock
);

  localparam int INC_W = COUNT_W + 1;
  localparam logic signed [VOTE_W:0] DIFF_MAX = (VOTE_W + 1)'((1 << (VOTE_W - 1)) - 1);
  localparam logic signed [VOTE_W:0] DIFF_MIN = -(VOTE_W + 1)'(1 << (VOTE_W - 1));
  localparam logic [VOTE_W:0] TOTAL_MAX = (VOTE_W + 1)'((1 << VOTE_W) - 1);

  // beat 15 of the previous clock
  logic [LANES-1:0] last_dq;
  logic [GROUPS-1:0] last_valid;
  logic [GROUPS-1:0][RANK_W-1:0] last_rank;

  logic [LANES-1:0][BEATS-1:0] early_mask;
  logic [LANES-1:0][BEATS-1:0] late_mask;
  logic [LANES-1:0][COUNT_W-1:0] early_count;
  logic [LANES-1:0][COUNT_W-1:0] late_count;

  // stage 1
  logic [LANES-1:0][COUNT_W-1:0] early_q;
  logic [LANES-1:0][COUNT_W-1:0] late_q;
  logic [GROUPS-1:0][RANK_W-1:0] rank_q;

  // accumulators
  logic [RANKS-1:0][LANES-1:0][VOTE_W-1:0] diff_acc;
  logic [RANKS-1:0][LANES-1:0][VOTE_W-1:0] total_acc;
  logic [LANES-1:0][INC_W-1:0] lane_step;
  logic [LANES-1:0][INC_W-1:0] lane_votes;
  logic [LANES-1:0][VOTE_W-1:0] diff_sum;
  logic [LANES-1:0][VOTE_W-1:0] total_sum;
  logic [RANKS-1:0][GROUPS-1:0] cleared;
  logic [RANKS-1:0][LANES-1:0] owner;

  // collections
  logic [VOTE_W-1:0] full_votes;
  logic [VOTE_W-1:0] half_votes;
  logic [RANKS-1:0][LANES-1:0][CODE_W-1:0] code_q;
  logic [RANKS-1:0][LANES-1:0][15:0] half_acc;
  logic [RANKS-1:0][LANES-1:0] restart;
  logic [LANES-1:0] lane_full;
  logic [LANES-1:0] lane_half;

  assign full_votes = VOTE_W'(1) << votes;
  assign half_votes = full_votes >> 1;

  // transition masks
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      int g;
      logic [BEATS-1:0] prev_dq;
      logic [BEATS-1:0] prev_valid;
      logic [BEATS-1:0] flips;
      g = l / GROUP_BITS;
      prev_dq = {rd_dq[l][BEATS-2:0], last_dq[l]};
      prev_valid = {rd_valid[g][BEATS-2:0], last_valid[g] && (last_rank[g] == rd_rank[g])};
      flips = rd_valid[g] & prev_valid & (rd_dq[l] ^ prev_dq);
      early_mask[l] = flips & ~(rd_edge[l] ^ prev_dq);
      late_mask[l] = flips & ~(rd_edge[l] ^ rd_dq[l]);
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_count
    gly_popcount16 u_early (
      .bits (early_mask[l]),
      .count(early_count[l])
    );

    gly_popcount16 u_late (
      .bits (late_mask[l]),
      .count(late_count[l])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_dq <= '0;
      last_valid <= '0;
      last_rank <= '0;
      early_q <= '0;
      late_q <= '0;
      rank_q <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) last_dq[l] <= rd_dq[l][BEATS-1];
      for (int g = 0; g < GROUPS; g++) last_valid[g] <= rd_valid[g][BEATS-1];
      last_rank <= rd_rank;
      early_q <= early_count;
      late_q <= late_count;
      rank_q <= rd_rank;
    end
  end

  // stage 2, one adder pair per lane on the group's rank
  always_comb begin
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        cleared[r][g] = clear || (take && (take_rank == RANK_W'(r)) && (take_group == 5'(g)));
      end
      for (int l = 0; l < LANES; l++) begin
        owner[r][l] = rank_q[l/GROUP_BITS] == RANK_W'(r);
      end
    end

    for (int l = 0; l < LANES; l++) begin
      logic [VOTE_W-1:0] diff_now;
      logic [VOTE_W-1:0] total_now;
      logic signed [VOTE_W:0] diff_next;
      logic [VOTE_W:0] total_next;
      diff_now  = '0;
      total_now = '0;
      for (int r = 0; r < RANKS; r++) begin
        if (rank_q[l/GROUP_BITS] == RANK_W'(r)) begin
          diff_now  = diff_acc[r][l];
          total_now = total_acc[r][l];
        end
      end
      lane_step[l] = {1'b0, early_q[l]} - {1'b0, late_q[l]};
      lane_votes[l] = {1'b0, early_q[l]} + {1'b0, late_q[l]};
      lane_full[l] = total_now >= full_votes;
      lane_half[l] = total_now >= half_votes;
      diff_next = $signed({diff_now[VOTE_W-1], diff_now}) +
        $signed({{(VOTE_W + 1 - INC_W) {lane_step[l][INC_W-1]}}, lane_step[l]});
      total_next = {1'b0, total_now} + (VOTE_W + 1)'(lane_votes[l]);
      if (diff_next > DIFF_MAX) diff_sum[l] = DIFF_MAX[VOTE_W-1:0];
      else if (diff_next < DIFF_MIN) diff_sum[l] = DIFF_MIN[VOTE_W-1:0];
      else diff_sum[l] = diff_next[VOTE_W-1:0];
      total_sum[l] = (total_next > TOTAL_MAX) ? TOTAL_MAX[VOTE_W-1:0] : total_next[VOTE_W-1:0];
    end
  end

  // A lane restarts its collection when a visit takes it full, when its code
  // changes (its votes would mix two codes) and on a clear.
  always_comb begin
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        restart[r][l] = (code_rd[r][l] != code_q[r][l]) || clear ||
            (cleared[r][l/GROUP_BITS] && (total_acc[r][l] >= full_votes));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_q <= '0;
      clock  <= '0;
    end else begin
      code_q <= code_rd;
      clock  <= clock + 16'd1;
    end
  end

  // A restarted lane starts from this clock's votes, so nothing that arrives
  // in the cycle of the visit is lost. A full lane adds no more votes.
  always_ff @(posedge clk) begin
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (!rst_n) begin
          diff_acc[r][l]  <= '0;
          total_acc[r][l] <= '0;
          half_acc[r][l]  <= '0;
        end else if (restart[r][l]) begin
          diff_acc[r][l] <= owner[r][l] ? {{(VOTE_W - INC_W) {lane_step[l][INC_W-1]}}, lane_step[l]} : '0;
          total_acc[r][l] <= owner[r][l] ? VOTE_W'(lane_votes[l]) : '0;
          half_acc[r][l] <= clock;
        end else if (owner[r][l] && !lane_full[l]) begin
          diff_acc[r][l]  <= diff_sum[l];
          total_acc[r][l] <= total_sum[l];
          if (!lane_half[l]) half_acc[r][l] <= clock;
        end
      end
    end
  end

  // Read port, the values before this cycle's votes. The code comes from
  // code_q, the code they were counted under, because a code that changes in
  // the take cycle restarts the lane only in the next cycle.
  always_ff @(posedge clk) begin
    if (take) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int g = 0; g < GROUPS; g++) begin
          if ((take_rank == RANK_W'(r)) && (take_group == 5'(g))) begin
            take_diff  <= diff_acc[r][g*GROUP_BITS+:GROUP_BITS];
            take_total <= total_acc[r][g*GROUP_BITS+:GROUP_BITS];
            take_half  <= half_acc[r][g*GROUP_BITS+:GROUP_BITS];
            take_code  <= code_q[r][g*GROUP_BITS+:GROUP_BITS];
          end
        end
      end
    end
  end

endmodule
