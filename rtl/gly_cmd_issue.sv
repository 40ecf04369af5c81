module gly_cmd_issue
  import gly_pkg::*;
#(
  parameter int LANES = 80
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  logic                                  busy,
  input  logic                                  stopping,
  input  logic                                  hold,
  input  logic                                  empty_job,
  input  logic                                  next_valid,
  input  cmd_slot_t                             next_slot,
  input  logic                                  ledger_room,
  input  logic                                  ledger_empty,
  input  logic          [ LANES-1:0][     14:0] prbs_seed,
  input  logic          [ LANES-1:0]            wr_invert,
  input  logic          [ CLK_W-1:0]            now,
  output logic                                  next_take,
  output logic                                  accept,
  output logic                                  done,
  output logic                                  complete,
  output logic                                  ledger_reserve,
  output logic                                  ledger_push,
  output ledger_entry_t                         push_entry,
  output logic                                  cmd_valid,
  input  logic                                  cmd_ready,
  output cmd_type_e                             cmd_type,
  output logic          [RANK_W-1:0]            cmd_rank,
  output logic          [BANK_W-1:0]            cmd_bank,
  output logic          [ ROW_W-1:0]            cmd_row,
  output logic          [ COL_W-1:0]            cmd_col,
  output logic          [ MRA_W-1:0]            cmd_mr_addr,
  output logic          [ MRD_W-1:0]            cmd_mr_data,
  output logic          [ LANES-1:0][BEATS-1:0] cmd_wdata
);

  localparam int PRE_ALL_BIT = 10;
  localparam logic [BANK_W-1:0] BANK_ALL = '1;

  // output stage
  cmd_command_t out_command;
  cmd_command_t pre_command;
  logic next_go;
  logic pause_take;
  logic slot_free;
  logic wait_zero;
  logic valid_q;
  logic job_end;
  logic stop_pre;
  logic stop_end;
  logic [CMD_WAIT_W-1:0] gap;

  // open row
  logic row_open;
  logic [RANK_W-1:0] open_rank;
  logic [BANK_W-1:0] open_bank;
  logic act_accept;
  logic pre_all;
  logic pre_closes;
  logic row_open_next;
  logic [RANK_W-1:0] open_rank_next;
  logic [BANK_W-1:0] open_bank_next;

  // The output stage reloads in the acceptance clock only when the command's
  // WAIT is zero. Otherwise the gap counter holds off the next command, also
  // across jobs.
  assign accept = cmd_valid && cmd_ready;
  assign wait_zero = out_command.wait_clks == '0;
  assign slot_free = cmd_valid ? (cmd_ready && wait_zero) : (gap <= CMD_WAIT_W'(1));
  assign next_go = next_valid && !next_slot.pause && slot_free && !stopping && !hold &&
      (ledger_room || !next_slot.command.read);
  assign pause_take = next_valid && next_slot.pause && slot_free && !stopping;
  assign next_take = next_go || pause_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap <= '0;
    end else if (accept && !wait_zero) begin
      gap <= out_command.wait_clks;
    end else if (pause_take) begin
      gap <= next_slot.command.wait_clks;
    end else if (gap != '0) begin
      gap <= gap - 1'b1;
    end
  end

  // open row
  assign act_accept = accept && (out_command.kind == CMD_ACT);
  assign pre_all = (out_command.bank == BANK_ALL) && out_command.col[PRE_ALL_BIT];
  assign pre_closes = accept && (out_command.kind == CMD_PRE) && (out_command.rank == open_rank) &&
      ((out_command.bank == open_bank) || pre_all);
  assign row_open_next = act_accept || (row_open && !pre_closes);
  assign open_rank_next = act_accept ? out_command.rank : open_rank;
  assign open_bank_next = act_accept ? out_command.bank : open_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_open  <= 1'b0;
      open_rank <= '0;
      open_bank <= '0;
    end else begin
      row_open  <= row_open_next;
      open_rank <= open_rank_next;
      open_bank <= open_bank_next;
    end
  end

  // stop and completion
  assign job_end = (accept && out_command.last) || (pause_take && next_slot.command.last) ||
      empty_job;
  // The closing PRE of a stop waits like the next entry would, and also until
  // every read has retired, because cleanup compares before it closes the row.
  assign stop_pre = stopping && !job_end && slot_free && ledger_empty && row_open_next && !hold;
  assign stop_end = stopping && !job_end && (!cmd_valid || cmd_ready) && !row_open_next;
  assign done = busy && (job_end || stop_end);
  assign complete = busy && job_end;

  always_comb begin
    pre_command = '0;
    pre_command.kind = CMD_PRE;
    pre_command.rank = open_rank_next;
    pre_command.bank = open_bank_next;
  end

  // output stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q     <= 1'b0;
      out_command <= '0;
    end else if (stop_pre) begin
      valid_q     <= 1'b1;
      out_command <= pre_command;
    end else if (next_go) begin
      valid_q     <= 1'b1;
      out_command <= next_slot.command;
    end else if (accept) begin
      valid_q <= 1'b0;
    end
  end

  // no command is offered while the block is in reset
  assign cmd_valid = valid_q && rst_n;

  assign cmd_type = out_command.kind;
  assign cmd_rank = out_command.rank;
  assign cmd_bank = out_command.bank;
  assign cmd_row = out_command.row;
  assign cmd_col = out_command.col;
  assign cmd_mr_addr = out_command.mr_addr;
  assign cmd_mr_data = out_command.mr_data;

  gly_cmd_wdata #(
    .LANES(LANES)
  ) u_wdata (
    .clk(clk),
    .rst_n(rst_n),
    .load(next_go || stop_pre),
    .prbs(next_go && next_slot.wr_prbs),
    .first(next_slot.wr_first),
    .clear(accept),
    .seed(prbs_seed),
    .invert(wr_invert),
    .wdata(cmd_wdata)
  );

  // ledger entry of an accepted read
  assign ledger_reserve = next_go && next_slot.command.read;
  assign ledger_push = accept && out_command.read;

  always_comb begin
    push_entry.due_clk = now + CLK_W'(out_command.latency[LAT_W-1:BEAT_W]);
    push_entry.due_beat = out_command.latency[BEAT_W-1:0];
    push_entry.kind = out_command.read_kind;
    push_entry.rank = out_command.rank;
    push_entry.pattern = out_command.pattern;
    push_entry.restart = out_command.restart;
    push_entry.pass_last = out_command.pass_last;
    push_entry.job_last = out_command.job_last;
    push_entry.mrr_slot = out_command.mrr_slot;
    push_entry.cand = out_command.latency;
  end

endmodule
