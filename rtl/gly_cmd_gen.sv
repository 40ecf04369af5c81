module gly_cmd_gen
  import gly_pkg::*;
#(
  parameter  int RANKS = 2,
  localparam int IDX_W = 6
) (
  input  logic                           clk,
  input  logic                           rst_n,
         gly_cfg_if.unit                 cfg,
  input  logic                           start,
  input  logic                           done,
  input  job_kind_e                      req_kind,
  input  logic           [   RANK_W-1:0] req_rank,
  input  logic           [TBL_IDX_W-1:0] req_tbl_start,
  input  logic           [  TBL_IDX_W:0] req_tbl_count,
  input  logic                           req_restart,
  input  logic           [    IDX_W-1:0] req_count,
  input  logic           [   RANK_W-1:0] job_rank,
  input  logic                           next_take,
  output logic                           init_empty,
  output logic                           next_valid,
  output cmd_slot_t                      next_slot
);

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

  // traffic shape at job start
  logic [LAT_W-1:0] rank_latency;
  logic [LAT_W-1:0] gate_lead;
  logic [LAT_W-1:0] gate_latency;
  logic [LAT_W-1:0] lat_span;
  logic [IDX_W-2:0] pairs_last;
  logic [IDX_W-1:0] reads_last;
  logic [PASS_W-1:0] passes_left;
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
  cmd_command_t gen_command;
  logic gen_pause;
  logic gen_first_write;
  cmd_slot_t gen_slot;

  // latencies
  always_comb begin
    rank_latency = '0;
    for (int r = 0; r < RANKS; r++) begin
      if (req_rank == RANK_W'(r)) rank_latency = cfg.latency[r];
    end
  end

  // the gate window opens a beat ahead of the preamble, as LATENCY may be a beat high
  assign gate_lead = LAT_W'(cfg.gate_pre_beats) + LAT_W'(1);
  assign gate_latency = (rank_latency > gate_lead) ? rank_latency - gate_lead : '0;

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
          // a PRE entry drops its COL field, because firmware may leave bit 10 set
          // there and the controller would then close every bank
          CMD_PRE: begin
            gen_command.col = '0;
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
        if (gen_read_kind == RK_GATE && !gen_rd_end)
          gen_command.wait_clks = CMD_WAIT_W'(cfg.gate_gap);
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

endmodule
