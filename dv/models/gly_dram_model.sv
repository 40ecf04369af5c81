// int indices and class fields read through handles are reported as unused bits
/* verilator lint_off UNUSEDSIGNAL */

module gly_dram_model
  import gly_pkg::*;
  import gly_tb_pkg::*;
#(
  parameter int RANKS = 2,
  parameter int GROUPS = 20,
  parameter int GROUP_BITS = 4,
  localparam int LANES = GROUPS * GROUP_BITS
) (
  input  logic                             clk,
  input  longint unsigned                  cycle,
  input  gly_mem_cmd_t                     cmd,
  input  gly_mem_cmd_t                     capture,
  input  logic         [LANES-1:0][BEATS-1:0] capture_data,
  output gly_mem_cmd_t                     burst,
  output logic         [LANES-1:0][BEATS-1:0] burst_data,
  output logic         [CHAN_RANKS-1:0][1:0]   level_mode,
  output logic         [CHAN_RANKS-1:0]        training
);

  typedef logic [LANES-1:0][BEATS-1:0] burst_t;

  // far enough in the past that no timing rule reaches it
  localparam longint NEVER = -(64'sd1 <<< 40);

  gly_chan chan;
  gly_ctrl_cfg ctrl;
  gly_rng rng;

  logic [7:0] mode_reg[CHAN_RANKS][256];
  logic bank_open[CHAN_RANKS][CHAN_BANKS];
  logic [ROW_W-1:0] open_row[CHAN_RANKS][CHAN_BANKS];
  longint act_at[CHAN_RANKS][CHAN_BANKS];
  longint pre_at[CHAN_RANKS][CHAN_BANKS];
  longint read_end;
  int read_rank;
  logic [ROW_W-1:0] write_row[longint unsigned];
  logic [7:0] lfsr0[CHAN_RANKS];
  logic [7:0] lfsr1[CHAN_RANKS];
  logic osc_running[CHAN_RANKS];
  longint unsigned osc_start[CHAN_RANKS];
  longint unsigned osc_done[CHAN_RANKS];
  logic [15:0] osc_value[CHAN_RANKS][CHAN_GROUPS];
  burst_t store[longint unsigned];

  gly_mem_cmd_t next_burst;
  burst_t next_data;

  initial begin
    for (int r = 0; r < CHAN_RANKS; r++) begin
      for (int a = 0; a < 256; a++) mode_reg[r][a] = '0;
      for (int b = 0; b < CHAN_BANKS; b++) begin
        bank_open[r][b] = 1'b0;
        open_row[r][b]  = '0;
        act_at[r][b] = NEVER;
        pre_at[r][b] = NEVER;
      end
      lfsr0[r] = 8'h01;
      lfsr1[r] = 8'h01;
      osc_running[r] = 1'b0;
      osc_start[r] = 0;
      osc_done[r] = 0;
      for (int g = 0; g < CHAN_GROUPS; g++) osc_value[r][g] = '0;
    end
    read_end = NEVER;
    read_rank = 0;
    next_burst = '0;
    next_data  = '0;
    burst = '0;
    level_mode = '0;
    training = '0;
  end

  function automatic longint unsigned store_key(int rank, int bank, logic [ROW_W-1:0] row,
                                                logic [COL_W-1:0] col);
    return {28'd0, 2'(rank), 5'(bank), row, col};
  endfunction

  function automatic burst_t random_burst();
    burst_t data;
    for (int l = 0; l < LANES; l++) data[l] = 16'(rng.next());
    return data;
  endfunction

  function automatic void report(string msg);
    gly_tb.tb_error($sformatf("dram: %s", msg));
  endfunction

  // read training pattern
  function automatic burst_t pattern_burst(int rank);
    burst_t data;
    logic [BEATS-1:0] bits0;
    logic [BEATS-1:0] bits1;
    logic [BEATS-1:0] bits;
    int dq;
    bits0 = lfsr8_burst(lfsr0[rank]);
    bits1 = lfsr8_burst(lfsr1[rank]);
    for (int l = 0; l < LANES; l++) begin
      dq = l % GROUP_BITS;
      bits = mode_reg[rank][MR_PAT_SELECT][dq] ? bits1 : bits0;
      data[l] = mode_reg[rank][MR_PAT_INVERT][dq] ? ~bits : bits;
    end
    lfsr0[rank] = lfsr8_next(lfsr0[rank]);
    lfsr1[rank] = lfsr8_next(lfsr1[rank]);
    return data;
  endfunction

  function automatic logic [7:0] register_value(int rank, int group, int addr);
    if (addr == MR_OSC_LSB) return osc_value[rank][group][7:0];
    if (addr == MR_OSC_MSB) return osc_value[rank][group][15:8];
    return mode_reg[rank][addr];
  endfunction

  function automatic burst_t register_burst(int rank, int addr);
    burst_t data;
    data = random_burst();
    for (int g = 0; g < GROUPS; g++) data[g*GROUP_BITS][7:0] = register_value(rank, g, addr);
    return data;
  endfunction

  function automatic burst_t array_read(gly_mem_cmd_t c);
    longint unsigned key;
    int rank;
    rank = int'(c.rank);
    if (mode_reg[rank][MR_PAT_MODE][0]) return pattern_burst(rank);
    if (!bank_open[rank][c.bank]) return random_burst();
    key = store_key(rank, int'(c.bank), open_row[rank][c.bank], c.col);
    if (store.exists(key)) return store[key];
    return random_burst();
  endfunction

  // the row was taken when the WR arrived, the data lands a clock later
  function automatic void array_write(gly_mem_cmd_t c, burst_t data);
    if (!write_row.exists(c.cycle)) return;
    store[store_key(int'(c.rank), int'(c.bank), write_row[c.cycle], c.col)] = data;
    write_row.delete(c.cycle);
  endfunction

  // command rules, in the clocks of acceptance
  function automatic void check(gly_mem_cmd_t c);
    int rank;
    longint at;
    longint first_beat;
    longint gap;
    string name;
    rank = int'(c.rank);
    at = longint'(c.cycle);
    name = $sformatf("%s to bank %0d of rank %0d", c.kind.name(), c.bank, rank);

    // a leveling mode takes strobes, mode registers and precharges only
    if (leveling(rank) != 2'(LEVEL_OFF) && c.kind inside {CMD_ACT, CMD_RD, CMD_MRR})
      report($sformatf("%s in leveling mode", name));

    case (c.kind)
      CMD_ACT: begin
        if (bank_open[rank][c.bank]) report($sformatf("%s, row %0h open", name, open_row[rank][c.bank]));
        if (at < pre_at[rank][c.bank] + longint'(ctrl.pre_to_act))
          report($sformatf("%s %0d clocks after PRE", name, at - pre_at[rank][c.bank]));
      end
      CMD_RD, CMD_WR: begin
        if (c.kind == CMD_WR && leveling(rank) != 2'(LEVEL_OFF)) return;
        if (!bank_open[rank][c.bank]) report($sformatf("%s, bank closed", name));
        else if (at < act_at[rank][c.bank] + longint'(ctrl.act_to_rd))
          report($sformatf("%s %0d clocks after ACT", name, at - act_at[rank][c.bank]));
      end
      default: ;
    endcase

    // read bursts on the shared bus
    if (c.kind inside {CMD_RD, CMD_MRR}) begin
      first_beat = at * longint'(BEATS) + longint'(chan.latency[rank]);
      gap = (rank != read_rank) ? longint'(ctrl.rank_gap) : 0;
      if (first_beat < read_end + gap)
        report($sformatf("%s, burst %0d beats into the previous one", name,
                         read_end + gap - first_beat));
      read_end = first_beat + longint'(BEATS);
      read_rank = rank;
    end
  endfunction

  function automatic void mode_write(gly_mem_cmd_t c);
    int rank;
    int run;
    rank = int'(c.rank);
    mode_reg[rank][c.mr_addr] = c.mr_data;
    case (int'(c.mr_addr))
      MR_PAT_SEED0: lfsr0[rank] = c.mr_data;
      MR_PAT_SEED1: lfsr1[rank] = c.mr_data;
      MR_OSC_RUN: begin
        run = (c.mr_data == 0) ? 4096 : 16 * int'(c.mr_data);
        osc_running[rank] = 1'b1;
        osc_start[rank] = c.cycle;
        osc_done[rank] = c.cycle + longint'(run);
      end
      default: ;
    endcase
  endfunction

  function automatic void execute(gly_mem_cmd_t c);
    int rank;
    rank = int'(c.rank);
    if (ctrl != null) check(c);
    case (c.kind)
      CMD_ACT: begin
        bank_open[rank][c.bank] = 1'b1;
        open_row[rank][c.bank]  = c.row;
        act_at[rank][c.bank] = longint'(c.cycle);
      end
      CMD_PRE: begin
        for (int b = 0; b < CHAN_BANKS; b++) begin
          if (is_precharge_all(c) || b == int'(c.bank)) begin
            bank_open[rank][b] = 1'b0;
            pre_at[rank][b] = longint'(c.cycle);
          end
        end
      end
      CMD_WR: begin
        if (leveling(rank) == 2'(LEVEL_OFF) && bank_open[rank][c.bank])
          write_row[c.cycle] = open_row[rank][c.bank];
      end
      CMD_RD: begin
        next_burst = c;
        next_data  = array_read(c);
      end
      CMD_MRR: begin
        next_burst = c;
        next_data = (int'(c.mr_addr) == MR_PAT_READ) ? pattern_burst(rank) :
          register_burst(rank, int'(c.mr_addr));
      end
      CMD_MRW: mode_write(c);
      default: ;
    endcase
  endfunction

  function automatic logic [1:0] leveling(int rank);
    logic [7:0] value;
    value = mode_reg[rank][MR_LEVELING];
    if ((value & LEVELING_ON) == 0) return 2'(LEVEL_OFF);
    return ((value & LEVELING_INTERNAL) != 0) ? 2'(LEVEL_COARSE) : 2'(LEVEL_FINE);
  endfunction

  function automatic void step();
    next_burst.valid = 1'b0;
    if (chan == null) return;
    if (rng == null) rng = new(longint'(chan.seed) * 17 + 11);

    // a captured write lands before the command of this clock
    if (capture.valid) array_write(capture, capture_data);
    if (cmd.valid) execute(cmd);

    // oscillator counts
    for (int r = 0; r < RANKS; r++) begin
      if (osc_running[r] && cycle >= osc_done[r]) begin
        osc_running[r] = 1'b0;
        for (int g = 0; g < GROUPS; g++) begin
          osc_value[r][g] = 16'(chan.osc_count(r, g, (osc_start[r] + osc_done[r]) / 2));
        end
        if (chan.osc_fault_rank == r) begin
          for (int g = 0; g < GROUPS; g++)
            if (chan.osc_fault_group < 0 || g == chan.osc_fault_group)
              osc_value[r][g] = 16'(chan.osc_fault_count);
          chan.osc_fault_rank = -1;
          chan.osc_fault_cycle = cycle;
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    step();
    burst <= next_burst;
    if (next_burst.valid) burst_data <= next_data;
    for (int r = 0; r < CHAN_RANKS; r++) begin
      level_mode[r] <= leveling(r);
      training[r]   <= (leveling(r) != 2'(LEVEL_OFF)) || mode_reg[r][MR_PAT_MODE][0];
    end
  end

endmodule
