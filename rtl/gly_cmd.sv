module gly_cmd
  import gly_pkg::*;
#(
  parameter int RANKS = 2,
  parameter int GROUPS = 20,
  parameter int GROUP_BITS = 4,
  /* verilator lint_off UNUSEDPARAM */
  // the top hands every unit the same parameter list
  parameter int FINE_W = 6,
  /* verilator lint_on UNUSEDPARAM */
  parameter int LEDGER_DEPTH = 32,
  localparam int LANES = GROUPS * GROUP_BITS
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
         gly_cfg_if.unit                         cfg,
         gly_job_if.cmd                          job_seq,
         gly_job_if.cmd                          job_trk,
         gly_ldg_if.cmd                          ldg,
  output logic                                   cmd_valid,
  input  logic                                   cmd_ready,
  output cmd_type_e                              cmd_type,
  output logic           [RANK_W-1:0]            cmd_rank,
  output logic           [BANK_W-1:0]            cmd_bank,
  output logic           [ ROW_W-1:0]            cmd_row,
  output logic           [ COL_W-1:0]            cmd_col,
  output logic           [ MRA_W-1:0]            cmd_mr_addr,
  output logic           [ MRD_W-1:0]            cmd_mr_data,
  output logic           [ LANES-1:0][BEATS-1:0] cmd_wdata
);

  localparam int IDX_W = 6;
  localparam int WAIT_W = 8;
  localparam int PRE_ALL_BIT = 10;
  localparam logic [BANK_W-1:0] BANK_ALL = '1;
  localparam logic [IDX_W-2:0] PAIRS_MAX = (IDX_W - 1)'(LAT_SPAN - 1);

  typedef enum logic [2:0] {
    PHASE_TABLE,
    PHASE_ACT,
    PHASE_WR,
    PHASE_RD,
    PHASE_PRE
  } phase_e;

  // one command with its ledger descriptor
  typedef struct packed {
    cmd_type_e kind;
    logic [RANK_W-1:0] rank;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [MRA_W-1:0] mr_addr;
    logic [MRD_W-1:0] mr_data;
    logic [WAIT_W-1:0] wait_clks;
    logic read;
    logic last;
    read_kind_e read_kind;
    pattern_e pattern;
    logic restart;
    logic pass_last;
    logic job_last;
    logic mrr_slot;
    logic [LAT_W-1:0] latency;
  } command_t;

  // prefetched entry, a WAIT entry is carried as a pause
  typedef struct packed {
    command_t command;
    logic pause;
    logic wr_prbs;
    logic wr_first;
  } slot_t;

  // job state
  logic busy;
  logic ready;
  logic owner_trk;
  logic [RANK_W-1:0] job_rank;
  logic stop_held;
  logic empty_job;
  logic stopping;
  logic done;

  // request
  logic start;
  logic start_seq;
  logic start_trk;
  job_kind_e req_kind;
  logic [RANK_W-1:0] req_rank;
  logic [TBL_IDX_W-1:0] req_tbl_start;
  logic [TBL_IDX_W:0] req_tbl_count;
  logic req_restart;
  logic [IDX_W-1:0] req_count;

  // traffic shape at job start
  logic [LAT_W-1:0] rank_latency;
  logic [LAT_W-1:0] gate_latency;
  logic [LAT_W-1:0] lat_span;
  logic [IDX_W-2:0] pairs_last;
  logic [IDX_W-1:0] reads_last;
  logic [PASS_W-1:0] passes_left;
  logic init_empty;
  logic init_has_wr;
  logic init_has_rd;
  logic init_use_row;
  logic init_wr_prbs;
  logic init_col_step;
  logic init_pairs;
  logic init_restart;
  logic init_restart_pass;
  logic [IDX_W-1:0] init_wr_last;
  logic [IDX_W-1:0] init_rd_last;
  logic [PASS_W-1:0] init_passes_left;
  read_kind_e init_read_kind;
  pattern_e init_pattern;
  logic [LAT_W-1:0] init_latency;
  phase_e init_phase;

  // generator
  logic gen_busy;
  phase_e gen_phase;
  phase_e gen_first_phase;
  logic [IDX_W-1:0] gen_index;
  logic [COL_W-1:0] gen_col;
  logic [PASS_W-1:0] gen_passes_left;
  logic [IDX_W-1:0] gen_wr_last;
  logic [IDX_W-1:0] gen_rd_last;
  logic gen_has_wr;
  logic gen_has_rd;
  logic gen_use_row;
  logic gen_rd_mrr;
  logic gen_wr_prbs;
  logic gen_col_step;
  logic gen_pairs;
  logic gen_restart;
  logic gen_restart_pass;
  read_kind_e gen_read_kind;
  pattern_e gen_pattern;
  logic [LAT_W-1:0] gen_latency;
  logic [TBL_IDX_W-1:0] gen_tbl_ptr;
  logic [TBL_IDX_W:0] gen_tbl_left;
  logic gen_wr_end;
  logic gen_rd_end;
  logic gen_pass_end;
  logic gen_take;
  tbl_entry_t entry;
  command_t gen_command;
  logic gen_pause;
  logic gen_first_write;
  slot_t gen_slot;

  // prefetch and output stages
  logic next_valid;
  slot_t next_slot;
  command_t out_command;
  command_t pre_command;
  logic next_take;
  logic next_go;
  logic pause_take;
  logic slot_free;
  logic wait_zero;
  logic accept;
  logic valid_q;
  logic job_end;
  logic stop_pre;
  logic stop_end;
  logic [WAIT_W-1:0] gap;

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

  // ledger
  logic [CLK_W-1:0] now;
  logic ledger_room;
  logic ledger_empty;
  logic ledger_reserve;
  logic ledger_push;
  ledger_entry_t push_entry;

  // arbitration
  assign start_seq = ready && job_seq.valid;
  assign start_trk = ready && !job_seq.valid && job_trk.valid;
  assign start = start_seq || start_trk;

  assign req_kind = job_seq.valid ? job_seq.kind : job_trk.kind;
  assign req_rank = job_seq.valid ? job_seq.rank : job_trk.rank;
  assign req_tbl_start = job_seq.valid ? job_seq.tbl_start : job_trk.tbl_start;
  assign req_tbl_count = job_seq.valid ? job_seq.tbl_count : job_trk.tbl_count;
  assign req_restart = job_seq.valid ? job_seq.restart : job_trk.restart;
  assign req_count = job_seq.valid ? job_seq.count : job_trk.count;

  // latencies
  always_comb begin
    rank_latency = '0;
    for (int r = 0; r < RANKS; r++) begin
      if (req_rank == RANK_W'(r)) rank_latency = cfg.latency[r];
    end
  end

  assign gate_latency = (rank_latency > LAT_W'(cfg.gate_pre_beats)) ?
      rank_latency - LAT_W'(cfg.gate_pre_beats) : '0;

  // counts
  assign lat_span = cfg.lat_hi - cfg.lat_lo;
  assign pairs_last = (lat_span > LAT_W'(PAIRS_MAX)) ? PAIRS_MAX : lat_span[IDX_W-2:0];
  assign reads_last = (cfg.n_reads == '0) ? '0 : IDX_W'(cfg.n_reads - 1'b1);
  assign passes_left = (cfg.passes == '0) ? '0 : cfg.passes - 1'b1;

  // job shape
  always_comb begin
    init_empty = 1'b0;
    init_has_wr = 1'b0;
    init_has_rd = 1'b0;
    init_use_row = 1'b0;
    init_wr_prbs = 1'b0;
    init_col_step = 1'b1;
    init_pairs = 1'b0;
    init_restart = req_restart;
    init_restart_pass = 1'b0;
    init_wr_last = '0;
    init_rd_last = '0;
    init_passes_left = '0;
    init_read_kind = RK_CMP;
    init_pattern = PAT_RDLFSR;
    init_latency = rank_latency;

    unique case (req_kind)
      JOB_TABLE: begin
        init_empty = req_tbl_count == '0;
        init_restart = 1'b0;
        init_read_kind = RK_VOTE;
        init_pattern = PAT_PRBS;
      end
      JOB_READ: begin
        init_has_rd = 1'b1;
        init_use_row = cfg.pat_rd_cmd;
        init_rd_last = reads_last;
        init_passes_left = passes_left;
      end
      JOB_WRITE_READ: begin
        init_has_wr = 1'b1;
        init_has_rd = 1'b1;
        init_use_row = 1'b1;
        init_wr_prbs = 1'b1;
        init_restart = 1'b1;
        init_restart_pass = 1'b1;
        init_wr_last = reads_last;
        init_rd_last = reads_last;
        init_passes_left = passes_left;
        init_pattern = PAT_PRBS;
      end
      JOB_LATENCY: begin
        init_empty = cfg.lat_hi < cfg.lat_lo;
        init_has_rd = 1'b1;
        init_use_row = cfg.pat_rd_cmd;
        init_pairs = 1'b1;
        init_rd_last = {pairs_last, 1'b1};
        init_read_kind = RK_LAT;
        init_latency = cfg.lat_lo;
      end
      JOB_STROBE: begin
        init_empty = req_count == '0;
        init_has_wr = 1'b1;
        init_col_step = 1'b0;
        init_wr_last = req_count - 1'b1;
      end
      JOB_GATE: begin
        init_empty = req_count == '0;
        init_has_rd = 1'b1;
        init_use_row = cfg.pat_rd_cmd;
        init_rd_last = req_count - 1'b1;
        init_read_kind = RK_GATE;
        init_latency = gate_latency;
      end
      JOB_VOTE: begin
        init_empty = req_count == '0;
        init_has_rd = 1'b1;
        init_use_row = cfg.pat_rd_cmd;
        init_rd_last = req_count - 1'b1;
        init_read_kind = RK_VOTE;
      end
      default: init_empty = 1'b1;
    endcase

    if (req_kind == JOB_TABLE) init_phase = PHASE_TABLE;
    else if (init_use_row) init_phase = PHASE_ACT;
    else if (init_has_wr) init_phase = PHASE_WR;
    else init_phase = PHASE_RD;
  end

  // job control
  assign stopping = busy && ((owner_trk ? job_trk.stop : job_seq.stop) || stop_held);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      ready <= 1'b0;
      owner_trk <= 1'b0;
      job_rank <= '0;
      stop_held <= 1'b0;
      empty_job <= 1'b0;
    end else begin
      if (start) begin
        busy <= 1'b1;
        ready <= 1'b0;
        owner_trk <= start_trk;
        job_rank <= req_rank;
      end else if (done) begin
        busy  <= 1'b0;
        ready <= 1'b1;
      end else begin
        ready <= !busy;
      end
      stop_held <= stopping && !done;
      empty_job <= start && init_empty;
    end
  end

  // generator position
  assign gen_wr_end = gen_index == gen_wr_last;
  assign gen_rd_end = gen_index == gen_rd_last;

  always_comb begin
    unique case (gen_phase)
      PHASE_WR:  gen_pass_end = gen_wr_end && !gen_has_rd && !gen_use_row;
      PHASE_RD:  gen_pass_end = gen_rd_end && !gen_use_row;
      PHASE_PRE: gen_pass_end = 1'b1;
      default:   gen_pass_end = 1'b0;
    endcase
  end

  // next command of the job
  assign entry = cfg.tbl[gen_tbl_ptr];

  always_comb begin
    gen_command = '0;
    gen_pause = 1'b0;
    gen_first_write = 1'b0;
    gen_command.rank = job_rank;
    gen_command.read_kind = gen_read_kind;
    gen_command.pattern = gen_pattern;
    gen_command.latency = gen_latency;
    gen_command.last = gen_pass_end && (gen_passes_left == '0);

    unique case (gen_phase)
      PHASE_TABLE: begin
        gen_command.kind = entry.kind;
        gen_command.bank = entry.bank;
        gen_command.row = entry.row;
        gen_command.col = entry.col;
        gen_command.mr_addr = entry.mr_addr;
        gen_command.mr_data = entry.mr_data;
        gen_command.wait_clks = entry.wait_clks;
        gen_command.mrr_slot = entry.mrr_slot;
        gen_command.last = gen_tbl_left == (TBL_IDX_W + 1)'(1);
        unique case (entry.kind)
          CMD_ACT, CMD_WR, CMD_MRW: ;
          CMD_RD: gen_command.read = 1'b1;
          CMD_MRR: begin
            gen_command.read = 1'b1;
            gen_command.read_kind = RK_MRR;
          end
          CMD_PRE: begin
            if (entry.pre_all) begin
              gen_command.bank = BANK_ALL;
              gen_command.col[PRE_ALL_BIT] = 1'b1;
            end
          end
          default: gen_pause = 1'b1;
        endcase
      end
      PHASE_ACT: begin
        gen_command.kind = CMD_ACT;
        gen_command.bank = cfg.train_bank;
        gen_command.row  = cfg.train_row;
      end
      PHASE_WR: begin
        gen_command.kind = CMD_WR;
        gen_command.bank = cfg.train_bank;
        gen_command.col  = gen_col;
        gen_first_write  = gen_wr_prbs && (gen_index == '0);
      end
      PHASE_RD: begin
        if (gen_rd_mrr) begin
          gen_command.kind = CMD_MRR;
          gen_command.mr_addr = cfg.pat_mra;
        end else begin
          gen_command.kind = CMD_RD;
          gen_command.bank = cfg.train_bank;
          gen_command.col  = gen_col;
        end
        gen_command.read = 1'b1;
        gen_command.restart = gen_restart;
        gen_command.pass_last = gen_pairs ? gen_index[0] : gen_rd_end;
        gen_command.job_last = gen_rd_end && (gen_passes_left == '0);
        // idle clocks after a gate read let the next one carry its own preamble
        if (gen_read_kind == RK_GATE && !gen_rd_end) gen_command.wait_clks = WAIT_W'(cfg.gate_gap);
      end
      PHASE_PRE: begin
        gen_command.kind = CMD_PRE;
        gen_command.bank = cfg.train_bank;
      end
      default: ;
    endcase
  end

  assign gen_slot.command = gen_command;
  assign gen_slot.pause = gen_pause;
  assign gen_slot.wr_prbs = gen_wr_prbs && (gen_phase == PHASE_WR);
  assign gen_slot.wr_first = gen_first_write;

  // generator advance
  assign gen_take = gen_busy && (!next_valid || next_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_busy <= 1'b0;
      gen_phase <= PHASE_TABLE;
      gen_first_phase <= PHASE_TABLE;
      gen_index <= '0;
      gen_col <= '0;
      gen_passes_left <= '0;
      gen_wr_last <= '0;
      gen_rd_last <= '0;
      gen_has_wr <= 1'b0;
      gen_has_rd <= 1'b0;
      gen_use_row <= 1'b0;
      gen_rd_mrr <= 1'b0;
      gen_wr_prbs <= 1'b0;
      gen_col_step <= 1'b0;
      gen_pairs <= 1'b0;
      gen_restart <= 1'b0;
      gen_restart_pass <= 1'b0;
      gen_read_kind <= RK_CMP;
      gen_pattern <= PAT_RDLFSR;
      gen_latency <= '0;
      gen_tbl_ptr <= '0;
      gen_tbl_left <= '0;
    end else if (start) begin
      gen_busy <= !init_empty;
      gen_phase <= init_phase;
      gen_first_phase <= init_phase;
      gen_index <= '0;
      gen_col <= cfg.train_col;
      gen_passes_left <= init_passes_left;
      gen_wr_last <= init_wr_last;
      gen_rd_last <= init_rd_last;
      gen_has_wr <= init_has_wr;
      gen_has_rd <= init_has_rd;
      gen_use_row <= init_use_row;
      gen_rd_mrr <= !init_use_row;
      gen_wr_prbs <= init_wr_prbs;
      gen_col_step <= init_col_step;
      gen_pairs <= init_pairs;
      gen_restart <= init_restart;
      gen_restart_pass <= init_restart_pass;
      gen_read_kind <= init_read_kind;
      gen_pattern <= init_pattern;
      gen_latency <= init_latency;
      gen_tbl_ptr <= req_tbl_start;
      gen_tbl_left <= req_tbl_count;
    end else if (done) begin
      gen_busy <= 1'b0;
    end else if (gen_take) begin
      if (gen_phase == PHASE_RD) begin
        gen_restart <= 1'b0;
        if (gen_pairs && gen_index[0]) gen_latency <= gen_latency + 1'b1;
      end

      if (gen_pass_end) begin
        if (gen_passes_left == '0) gen_busy <= 1'b0;
        gen_passes_left <= gen_passes_left - 1'b1;
        gen_phase <= gen_first_phase;
        gen_index <= '0;
        gen_col <= cfg.train_col;
        if (gen_restart_pass) gen_restart <= 1'b1;
      end else begin
        unique case (gen_phase)
          PHASE_TABLE: begin
            if (gen_tbl_left == (TBL_IDX_W + 1)'(1)) gen_busy <= 1'b0;
            gen_tbl_ptr  <= gen_tbl_ptr + 1'b1;
            gen_tbl_left <= gen_tbl_left - 1'b1;
          end
          PHASE_ACT: begin
            gen_phase <= gen_has_wr ? PHASE_WR : PHASE_RD;
          end
          PHASE_WR: begin
            if (gen_wr_end) begin
              gen_phase <= gen_has_rd ? PHASE_RD : PHASE_PRE;
              gen_index <= '0;
              gen_col   <= cfg.train_col;
            end else begin
              gen_index <= gen_index + 1'b1;
              if (gen_col_step) gen_col <= gen_col + COL_W'(BEATS);
            end
          end
          PHASE_RD: begin
            if (gen_rd_end) begin
              gen_phase <= PHASE_PRE;
            end else begin
              gen_index <= gen_index + 1'b1;
              gen_col   <= gen_col + COL_W'(BEATS);
            end
          end
          default: ;
        endcase
      end
    end
  end

  // prefetch stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
    end else if (done) begin
      next_valid <= 1'b0;
    end else if (gen_take) begin
      next_valid <= 1'b1;
    end else if (next_take) begin
      next_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (gen_take) next_slot <= gen_slot;
  end

  // The output stage reloads in the acceptance clock only when the command's
  // WAIT is zero. Otherwise the gap counter holds off the next command, also
  // across jobs.
  assign accept = cmd_valid && cmd_ready;
  assign wait_zero = out_command.wait_clks == '0;
  assign slot_free = cmd_valid ? (cmd_ready && wait_zero) : (gap <= WAIT_W'(1));
  assign next_go = next_valid && !next_slot.pause && slot_free && !stopping &&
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
  assign stop_pre = stopping && !job_end && slot_free && ledger_empty && row_open_next;
  assign stop_end = stopping && !job_end && (!cmd_valid || cmd_ready) && !row_open_next;
  assign done = busy && (job_end || stop_end);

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
    .seed(cfg.prbs_seed),
    .invert(cfg.wr_invert),
    .wdata(cmd_wdata)
  );

  // timebase
  always_ff @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // ledger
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

  gly_cmd_ledger #(
    .DEPTH(LEDGER_DEPTH)
  ) u_ledger (
    .clk(clk),
    .rst_n(rst_n),
    .reserve(ledger_reserve),
    .push(ledger_push),
    .push_entry(push_entry),
    .pop(ldg.pop),
    .room(ledger_room),
    .empty(ledger_empty),
    .head_valid(ldg.head_valid),
    .head(ldg.head)
  );

  assign ldg.now = now;

  // job ports
  assign job_seq.ready = ready;
  assign job_seq.busy = busy && !owner_trk;
  assign job_seq.done = done && !owner_trk;
  assign job_seq.accepted = accept && !owner_trk;
  assign job_seq.accepted_kind = cmd_type;
  assign job_seq.ledger_empty = ledger_empty;

  assign job_trk.ready = ready && !job_seq.valid;
  assign job_trk.busy = busy && owner_trk;
  assign job_trk.done = done && owner_trk;
  assign job_trk.accepted = accept && owner_trk;
  assign job_trk.accepted_kind = cmd_type;
  assign job_trk.ledger_empty = ledger_empty;

endmodule
