module gly_chk_ledger
  import gly_pkg::*;
#(
  parameter int LEDGER_DEPTH = 32
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       cmd_valid,
  input logic                       cmd_ready,
  input cmd_type_e                  cmd_type,
  input logic          [RANK_W-1:0] cmd_rank,
  input logic          [ MRA_W-1:0] cmd_mr_addr,
  input logic          [ MRA_W-1:0] pat_mra,
  input logic                       phyupd_req,
  input logic          [       1:0] phyupd_type,
  input logic                       phyupd_ack,
  input logic          [ CLK_W-1:0] ldg_now,
  input logic                       ldg_head_valid,
  input ledger_entry_t              ldg_head,
  input logic                       ldg_pop
);

  // room for twice the ledger, so an overflow is seen before the model wraps
  localparam int SLOTS = 2 * LEDGER_DEPTH + 2;
  localparam int SLOT_W = $clog2(SLOTS);
  // latest retire after acceptance: the longest latency (1023 beats) plus the lag
  localparam int RETIRE_BOUND = (1 << LAT_W) / BEATS + RETIRE_LAG + 16;
  localparam int TRACKING = 1;
  // reads of one sweep pass in the read-eye test
  localparam int PASS_READS = 8;

  int failures = 0;
  int retired = 0;
  int deepest = 0;

  logic [SLOTS-1:0][RANK_W-1:0] slot_rank;
  logic [SLOTS-1:0] slot_rd;
  logic [SLOTS-1:0] slot_value_mrr;
  logic [SLOTS-1:0][CLK_W-1:0] slot_now;
  logic [SLOTS-1:0][31:0] slot_age;
  logic [SLOT_W-1:0] head;
  logic [SLOT_W-1:0] tail;
  logic [SLOT_W:0] outstanding;
  logic request_q;

  logic accept_read;
  logic [CLK_W-1:0] retire_at;
  logic [CLK_W-1:0] head_slack;
  logic [CLK_W-1:0] issue_span;

  logic spurious_pop;
  logic pop_early_late;
  logic missed_due;
  logic overdue;
  logic wrong_entry;
  logic overflow;
  logic stale;
  logic ack_busy;
  logic request_busy;

  assign accept_read = cmd_valid && cmd_ready && (cmd_type == CMD_RD || cmd_type == CMD_MRR);
  assign retire_at   = ldg_head.due_clk + CLK_W'(RETIRE_LAG);
  assign head_slack  = retire_at - ldg_now;
  assign issue_span  = ldg_head.due_clk - slot_now[head];

  // model of the outstanding reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      outstanding <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) slot_age[s] <= slot_age[s] + 1;
      if (accept_read && outstanding < (SLOT_W + 1)'(SLOTS)) begin
        slot_rank[tail] <= cmd_rank;
        slot_rd[tail] <= (cmd_type == CMD_RD);
        slot_value_mrr[tail] <= (cmd_type == CMD_MRR) && (cmd_mr_addr != pat_mra);
        slot_now[tail] <= ldg_now;
        slot_age[tail] <= '0;
        tail <= (tail == SLOT_W'(SLOTS - 1)) ? '0 : tail + 1'b1;
      end
      if (ldg_pop && outstanding != '0) begin
        head <= (head == SLOT_W'(SLOTS - 1)) ? '0 : head + 1'b1;
      end
      outstanding <= outstanding + (SLOT_W + 1)'(accept_read && outstanding < (SLOT_W + 1)'(SLOTS))
          - (SLOT_W + 1)'(ldg_pop && outstanding != '0);
    end
    request_q <= phyupd_req;
  end

  always @(posedge clk) begin
    if (rst_n && ldg_pop) retired <= retired + 1;
    if (rst_n && int'(outstanding) > deepest) deepest <= int'(outstanding);
  end

  assign spurious_pop = ldg_pop && (outstanding == '0 || !ldg_head_valid);
  assign pop_early_late = ldg_pop && ldg_head_valid && (ldg_now != retire_at);
  assign missed_due = ldg_head_valid && (ldg_now == retire_at) && !ldg_pop;
  // a head already past its retire clock was queued behind a later one
  assign overdue = ldg_head_valid && head_slack[CLK_W-1];
  assign wrong_entry = ldg_pop && outstanding != '0 && ldg_head_valid
      && ((ldg_head.rank != slot_rank[head])
          || (slot_rd[head] && ldg_head.kind == RK_MRR)
          || (slot_value_mrr[head] && ldg_head.kind != RK_MRR)
          || (32'(issue_span) > RETIRE_BOUND));
  assign overflow = outstanding > (SLOT_W + 1)'(LEDGER_DEPTH);
  assign stale = outstanding != '0 && slot_age[head] == RETIRE_BOUND + 1;
  assign ack_busy = phyupd_ack && (outstanding != '0 || ldg_head_valid);
  assign request_busy = phyupd_req && !request_q && (phyupd_type != 2'(TRACKING))
      && (outstanding != '0 || ldg_head_valid);

  a_pop_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !spurious_pop)
  else begin
    failures++;
    $display("%t ERROR: chk_ledger: pop with no read outstanding", $time);
  end

  a_pop_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) !pop_early_late)
  else begin
    failures++;
    $display("%t ERROR: chk_ledger: pop at clock %0d, entry due at %0d retires at %0d", $time,
             ldg_now, ldg_head.due_clk, retire_at);
  end

  a_pop_not_missed :
  assert property (@(posedge clk) disable iff (!rst_n) !missed_due)
  else begin
    failures++;
    $display("%t ERROR: chk_ledger: head due at %0d not popped at clock %0d", $time,
             ldg_head.due_clk, ldg_now);
  end

  a_due_order :
  assert property (@(posedge clk) disable iff (!rst_n) !overdue)
  else begin
    failures++;
    $display("%t ERROR: chk_ledger: head due at %0d is already late at clock %0d", $time,
             ldg_head.due_clk, ldg_now);
  end

  a_entry_matches_read :
  assert property (@(posedge clk) disable iff (!rst_n) !wrong_entry)
  else begin
    failures++;
    $display(
        "%t ERROR: chk_ledger: popped entry (rank %0d kind %0d due %0d) does not match the oldest read (rank %0d %s at clock %0d)",
        $time, ldg_head.rank, ldg_head.kind, ldg_head.due_clk, slot_rank[head],
        slot_rd[head] ? "RD" : "MRR", slot_now[head]);
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow)
  else begin
    failures++;
    $display("%t ERROR: chk_ledger: %0d reads outstanding, ledger holds %0d", $time, outstanding,
             LEDGER_DEPTH);
  end

  a_read_retires :
  assert property (@(posedge clk) disable iff (!rst_n) !stale)
  else begin
    failures++;
    $display("%t ERROR: chk_ledger: read accepted at clock %0d not retired after %0d clocks",
             $time, slot_now[head], RETIRE_BOUND);
  end

  a_ack_ledger_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !ack_busy)
  else begin
    failures++;
    $display("%t ERROR: chk_ledger: phyupd_ack with %0d reads outstanding", $time, outstanding);
  end

  a_request_ledger_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !request_busy)
  else begin
    failures++;
    $display("%t ERROR: chk_ledger: training request raised with %0d reads outstanding", $time,
             outstanding);
  end

  c_ledger_pass :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding >= (SLOT_W + 1)'(PASS_READS));

  c_ledger_deep :
  cover property (@(posedge clk) disable iff (!rst_n)
      outstanding >= (SLOT_W + 1)'(LEDGER_DEPTH / 2));

endmodule
