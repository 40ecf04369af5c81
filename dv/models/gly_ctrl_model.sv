// int indices and class fields read through handles are reported as unused bits
/* verilator lint_off UNUSEDSIGNAL */

module gly_ctrl_model
  import gly_pkg::*;
  import gly_tb_pkg::*;
#(
  parameter int RANKS = 2,
  parameter int LANES = 80
) (
  input  logic                             clk,
  input  longint unsigned                  cycle,

  // injection port
  input  logic                             cmd_valid,
  output logic                             cmd_ready,
  input  cmd_type_e                        cmd_type,
  input  logic         [RANK_W-1:0]        cmd_rank,
  input  logic         [BANK_W-1:0]        cmd_bank,
  input  logic         [ROW_W-1:0]         cmd_row,
  input  logic         [COL_W-1:0]         cmd_col,
  input  logic         [MRA_W-1:0]         cmd_mr_addr,
  input  logic         [MRD_W-1:0]         cmd_mr_data,
  input  logic         [LANES-1:0][BEATS-1:0] cmd_wdata,

  // update handshake
  input  logic                             phyupd_req,
  input  logic         [1:0]               phyupd_type,
  output logic                             phyupd_ack,

  // dram side
  input  logic         [CHAN_RANKS-1:0]     training,
  output gly_mem_cmd_t                     mem_cmd,
  output logic         [LANES-1:0][BEATS-1:0] mem_wdata
);

  // lanes may see their burst up to this many beats late
  localparam int MAX_LANE_SHIFT = 4;

  typedef enum int {
    UPD_IDLE,
    UPD_WAIT,
    UPD_DRAIN,
    UPD_ACK,
    UPD_RELEASE
  } upd_state_e;

  gly_ctrl_cfg cfg;
  gly_chan chan;

  // bank and bus timing
  longint unsigned act_ready_at[CHAN_RANKS][CHAN_BANKS];
  longint unsigned rdwr_ready_at[CHAN_RANKS][CHAN_BANKS];
  bit bank_open[CHAN_RANKS][CHAN_BANKS];
  bit block_row[CHAN_RANKS][CHAN_BANKS];
  longint last_read_end;
  int last_read_rank;
  longint unsigned reads_done_at;
  int latency[CHAN_RANKS];
  int rank_gap;

  // own traffic
  int own_count[CHAN_RANKS];
  int own_rank;

  // update window
  upd_state_e upd_state;
  longint unsigned grant_at;
  longint unsigned grant_slot;
  int applied;
  int drop_after;

  // refresh
  bit refreshing;
  longint unsigned refresh_until;
  longint unsigned next_refresh;

  bit stalled;

  // decisions for the next clock
  gly_mem_cmd_t issued;
  logic [LANES-1:0][BEATS-1:0] issued_wdata;
  logic ack_next;
  logic own_valid;
  gly_mem_cmd_t own_next;
  logic open_next;
  logic backpressure_next;

  // registered decisions
  logic inject_open;
  logic backpressure_ok;
  logic own_now;
  gly_mem_cmd_t own_cmd;

  initial begin
    for (int r = 0; r < CHAN_RANKS; r++) begin
      for (int b = 0; b < CHAN_BANKS; b++) begin
        act_ready_at[r][b] = 0;
        rdwr_ready_at[r][b] = 0;
        bank_open[r][b] = 0;
        block_row[r][b] = 0;
      end
      own_count[r] = 0;
      latency[r]   = 0;
    end
    last_read_end = 0;
    last_read_rank = 0;
    reads_done_at = 0;
    rank_gap = 0;
    own_rank = 0;
    upd_state = UPD_IDLE;
    grant_at = 0;
    grant_slot = 0;
    applied = 0;
    drop_after = 0;
    refreshing = 0;
    refresh_until = 0;
    next_refresh = 0;
    stalled = 0;
    issued_wdata = '0;

    // links start idle, because the first clock comes before any step has run
    mem_cmd = '0;
    phyupd_ack = 1'b0;
    inject_open = 1'b0;
    backpressure_ok = 1'b0;
    own_now = 1'b0;
    own_cmd = '0;
  end

  function automatic bit bus_free(int rank, longint unsigned at_cycle);
    longint first_beat;
    first_beat = longint'(at_cycle) * longint'(BEATS) + longint'(latency[rank]);
    return first_beat >= last_read_end + ((rank != last_read_rank) ? longint'(rank_gap) : 0);
  endfunction

  // timing rules are met by holding ready low
  always_comb begin
    cmd_ready = inject_open && backpressure_ok;
    if (cmd_ready && cmd_valid) begin
      case (cmd_type)
        CMD_ACT: begin
          cmd_ready = (cycle >= act_ready_at[cmd_rank][cmd_bank]) &&
              !(bank_open[cmd_rank][cmd_bank] && !block_row[cmd_rank][cmd_bank]);
        end
        CMD_RD: begin
          cmd_ready = (cycle >= rdwr_ready_at[cmd_rank][cmd_bank]) &&
            bus_free(int'(cmd_rank), cycle);
        end
        CMD_MRR: cmd_ready = bus_free(int'(cmd_rank), cycle);
        CMD_WR:  cmd_ready = cycle >= rdwr_ready_at[cmd_rank][cmd_bank];
        default: ;
      endcase
    end
  end

  function automatic bit any_block_row();
    for (int r = 0; r < RANKS; r++) begin
      for (int b = 0; b < CHAN_BANKS; b++) if (bank_open[r][b] && block_row[r][b]) return 1;
    end
    return 0;
  endfunction

  function automatic void track(gly_mem_cmd_t c);
    int rank;
    longint last_beat;
    longint unsigned done;
    rank = int'(c.rank);
    case (c.kind)
      CMD_ACT: begin
        bank_open[rank][c.bank] = 1;
        block_row[rank][c.bank] = c.injected;
        rdwr_ready_at[rank][c.bank] = c.cycle + longint'(cfg.act_to_rd);
        if (!c.injected) own_count[rank] = 0;
      end
      CMD_PRE: begin
        for (int b = 0; b < CHAN_BANKS; b++) begin
          if (is_precharge_all(c) || b == int'(c.bank)) begin
            bank_open[rank][b] = 0;
            block_row[rank][b] = 0;
            act_ready_at[rank][b] = c.cycle + longint'(cfg.pre_to_act);
          end
        end
      end
      CMD_RD, CMD_MRR: begin
        last_beat = longint'(c.cycle + 1) * longint'(BEATS) + longint'(latency[rank]) - 1;
        last_read_end = last_beat + 1;
        last_read_rank = rank;
        done = longint'((last_beat + longint'(MAX_LANE_SHIFT)) / longint'(BEATS)) +
            longint'(cfg.drain_tail);
        if (done > reads_done_at) reads_done_at = done;
        if (!c.injected) own_count[rank]++;
      end
      CMD_WR:  if (!c.injected) own_count[rank]++;
      default: ;
    endcase
  endfunction

  function automatic gly_mem_cmd_t make_command(cmd_type_e kind, int rank, int bank);
    gly_mem_cmd_t c;
    c = '0;
    c.valid = 1;
    c.kind = kind;
    c.rank = RANK_W'(rank);
    c.bank = BANK_W'(bank);
    c.row = ROW_W'(cfg.rng.next());
    c.col = COL_W'(cfg.rng.range(0, 127) * BEATS);
    return c;
  endfunction

  // own reads and writes, one rank at a time in turn
  function automatic bit pick_own(longint unsigned at_cycle, output gly_mem_cmd_t c);
    int rank;
    int bank;
    bank = cfg.own_bank;
    for (int i = 0; i < RANKS; i++) begin
      rank = (own_rank + i) % RANKS;
      if (bank_open[rank][bank] && block_row[rank][bank]) continue;
      if (bank_open[rank][bank]) begin
        if (training[rank] || own_count[rank] >= cfg.own_bursts)
          c = make_command(CMD_PRE, rank, bank);
        else if (at_cycle < rdwr_ready_at[rank][bank]) continue;
        else if (cfg.rng.chance(cfg.own_read_pct[rank]) && bus_free(rank, at_cycle))
          c = make_command(CMD_RD, rank, bank);
        else c = make_command(CMD_WR, rank, bank);
      end else begin
        if (training[rank] || at_cycle < act_ready_at[rank][bank]) continue;
        c = make_command(CMD_ACT, rank, bank);
      end
      own_rank = (rank + 1) % RANKS;
      return 1;
    end
    return 0;
  endfunction

  // On a grid the ack rises on the first slot after the previous grant, or later
  // when the drain takes longer than the lead.
  function automatic longint unsigned next_slot();
    longint unsigned slot;
    longint unsigned after;
    after = (cfg.last_grant_cycle > cycle + 1) ? cfg.last_grant_cycle : cycle + 1;
    if (after <= cfg.grant_origin) return cfg.grant_origin;
    slot = cfg.grant_origin + ((after - cfg.grant_origin + longint'(cfg.grant_grid) - 1) /
                               longint'(cfg.grant_grid)) * longint'(cfg.grant_grid);
    if (cfg.grants > 0 && slot == cfg.last_grant_cycle) slot += longint'(cfg.grant_grid);
    return slot;
  endfunction

  function automatic logic next_ack();
    logic ack;
    longint unsigned earliest;
    ack = phyupd_ack;
    case (upd_state)
      UPD_IDLE: begin
        if (phyupd_req) begin
          grant_at = cycle + longint'(cfg.rng.range(cfg.grant_delay_min, cfg.grant_delay_max));
          earliest = cfg.last_grant_cycle + longint'(cfg.grant_period) - longint'(cfg.grant_lead);
          if (cfg.grant_period > 0 && cfg.grants > 0 && grant_at < earliest) grant_at = earliest;
          if (cfg.grant_grid > 0) begin
            grant_slot = next_slot() + longint'(cfg.grant_late);
            cfg.grant_late = 0;
            grant_at = grant_slot - longint'(cfg.grant_lead);
          end
          upd_state = UPD_WAIT;
        end
      end
      UPD_WAIT: begin
        if (!phyupd_req) begin
          cfg.withdrawals++;
          upd_state = UPD_IDLE;
        end else if (!cfg.withhold_grant && cycle >= grant_at) begin
          upd_state = UPD_DRAIN;
        end
      end
      UPD_DRAIN: begin
        if (!phyupd_req) begin
          cfg.withdrawals++;
          upd_state = UPD_IDLE;
        end else if (cycle >= reads_done_at && (cfg.grant_grid == 0 || cycle + 1 >= grant_slot)) begin
          ack = 1;
          applied = 0;
          drop_after = 0;
          if (cfg.ack_drop || cfg.rng.chance(cfg.early_close_pct)) drop_after = cfg.rng.range(1, 4);
          cfg.ack_drop = 0;
          cfg.grants++;
          cfg.last_grant_cycle = cycle + 1;
          cfg.last_grant_type = phyupd_type;
          upd_state = UPD_ACK;
        end
      end
      UPD_ACK: begin
        if (!phyupd_req) begin
          ack = 0;
          upd_state = UPD_IDLE;
        end else begin
          applied++;
          if (drop_after > 0 && applied >= drop_after) begin
            ack = 0;
            cfg.early_drops++;
            upd_state = UPD_RELEASE;
          end
        end
      end
      UPD_RELEASE: if (!phyupd_req) upd_state = UPD_IDLE;
      default: upd_state = UPD_IDLE;
    endcase
    return ack;
  endfunction

  // refresh waits while a row of the block is open
  function automatic void schedule_refresh(longint unsigned at_cycle);
    if (!cfg.refresh_en) begin
      refreshing   = 0;
      next_refresh = at_cycle + longint'(cfg.refresh_period);
      return;
    end
    if (refreshing && at_cycle >= refresh_until) refreshing = 0;
    if (!refreshing && at_cycle >= next_refresh && !any_block_row()) begin
      refreshing = 1;
      refresh_until = at_cycle + longint'(cfg.refresh_length);
      next_refresh = at_cycle + longint'(cfg.refresh_period);
      cfg.refreshes++;
    end
  endfunction

  function automatic void step();
    issued = '0;
    ack_next = 0;
    own_valid = 0;
    own_next = '0;
    open_next = 0;
    backpressure_next = 0;
    if (cfg == null || chan == null) return;
    for (int r = 0; r < CHAN_RANKS; r++) latency[r] = chan.latency[r];
    rank_gap = cfg.rank_gap;

    // command of this clock
    if (cmd_valid && cmd_ready) begin
      issued.valid = 1;
      issued.injected = 1;
      issued.kind = cmd_type;
      issued.rank = cmd_rank;
      issued.bank = cmd_bank;
      issued.row = cmd_row;
      issued.col = cmd_col;
      issued.mr_addr = cmd_mr_addr;
      issued.mr_data = cmd_mr_data;
      issued_wdata = cmd_wdata;
      cfg.injected++;
    end else if (own_now) begin
      issued = own_cmd;
      for (int l = 0; l < LANES; l++) issued_wdata[l] = 16'(cfg.rng.next());
      cfg.own_commands++;
    end
    issued.cycle = cycle;
    if (issued.valid) track(issued);
    if (cfg.stall_ready_after >= 0 && cfg.injected >= longint'(cfg.stall_ready_after)) stalled = 1;

    ack_next = next_ack();
    schedule_refresh(cycle + 1);

    // an ACT of the block that meets an own row waits until that row is closed
    if ((upd_state == UPD_IDLE || upd_state == UPD_WAIT) && !refreshing) begin
      if (cmd_valid && !cmd_ready && cmd_type == CMD_ACT && bank_open[cmd_rank][cmd_bank] &&
          !block_row[cmd_rank][cmd_bank]) begin
        own_next  = make_command(CMD_PRE, int'(cmd_rank), int'(cmd_bank));
        own_valid = 1;
      end else if (cfg.traffic_en && cfg.rng.chance(cfg.traffic_pct)) begin
        own_valid = pick_own(cycle + 1, own_next);
      end
    end

    backpressure_next = cfg.rng.chance(cfg.ready_pct);
    open_next = (upd_state == UPD_IDLE || upd_state == UPD_WAIT) && !refreshing && !stalled &&
        !own_valid;
  endfunction

  always @(posedge clk) begin
    step();
    mem_cmd <= issued;
    if (issued.valid && issued.kind == CMD_WR) mem_wdata <= issued_wdata;
    phyupd_ack <= ack_next;
    own_now <= own_valid;
    own_cmd <= own_next;
    inject_open <= open_next;
    backpressure_ok <= backpressure_next;
  end

endmodule
