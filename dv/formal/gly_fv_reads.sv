module gly_fv_reads
  import gly_pkg::*;
#(
    parameter int RANKS = 2,
    parameter int GROUPS = 2,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 4,
    parameter int LEDGER_DEPTH = 4,
    localparam int LANES = GROUPS * GROUP_BITS,
    localparam int MASTERS = 2
) (
    input logic clk,
    input logic rst_n,

    // configuration
    input logic       [        N_W-1:0]            n_reads,
    input logic       [     PASS_W-1:0]            passes,
    input logic                                    pat_rd_cmd,
    input logic       [      MRA_W-1:0]            pat_mra,
    input logic       [      LAT_W-1:0]            lat_lo,
    input logic       [      LAT_W-1:0]            lat_hi,
    input logic       [      RANKS-1:0][LAT_W-1:0] latency,
    input logic       [            3:0]            gate_pre_beats,
    input logic       [            3:0]            gate_gap,
    input logic       [            7:0]            rdpat_seed0,
    input logic       [            7:0]            rdpat_seed1,
    input logic       [      ROW_W-1:0]            train_row,
    input logic       [     BANK_W-1:0]            train_bank,
    input logic       [      COL_W-1:0]            train_col,
    input logic       [      LANES-1:0][     14:0] prbs_seed,
    input logic       [      LANES-1:0]            wr_invert,
    input logic       [      LANES-1:0]            rd_lfsr_sel,
    input logic       [      LANES-1:0]            rd_invert,
    input tbl_entry_t [TBL_ENTRIES-1:0]            tbl,

    // job requests, sequencer first
    input logic      [MASTERS-1:0]                job_valid,
    input job_kind_e [MASTERS-1:0]                job_kind,
    input logic      [MASTERS-1:0][   RANK_W-1:0] job_rank,
    input logic      [MASTERS-1:0][TBL_IDX_W-1:0] job_tbl_start,
    input logic      [MASTERS-1:0][  TBL_IDX_W:0] job_tbl_count,
    input logic      [MASTERS-1:0]                job_restart,
    input logic      [MASTERS-1:0][          5:0] job_count,
    input logic      [MASTERS-1:0]                job_stop,

    // latency measurement control
    input logic       lat_clear,
    input logic [2:0] lat_phase,
    input logic       lat_finish,

    // update window hold, free
    input logic hold,

    // controller and slices
    input logic                         cmd_ready,
    input logic [ LANES-1:0][BEATS-1:0] rd_dq,
    input logic [GROUPS-1:0][BEATS-1:0] rd_dqs
);

  localparam int COUNT_W = 4;
  localparam int SLOTS = 8;
  localparam int SLOT_W = 3;
  localparam int INDEX_W = 7;

  typedef struct packed {
    job_kind_e kind;
    logic [RANK_W-1:0] rank;
    logic [TBL_IDX_W-1:0] tbl_start;
    logic [TBL_IDX_W:0] tbl_count;
    logic restart;
    logic [5:0] count;
  } job_request_t;

  gly_cfg_if #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) cfg ();

  gly_cres_if #(
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS)
  ) cres ();

  gly_evt_if #(
      .RANKS (RANKS),
      .GROUPS(GROUPS)
  ) evt ();

  gly_job_if job[MASTERS] ();
  gly_ldg_if ldg ();
  gly_lat_if lat ();
  gly_code_if #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) code ();

  logic [MASTERS-1:0] job_ready;
  logic cmd_valid;
  cmd_type_e cmd_type;
  logic [RANK_W-1:0] cmd_rank;

  assign cfg.n_reads = n_reads;
  assign cfg.passes = passes;
  assign cfg.pat_rd_cmd = pat_rd_cmd;
  assign cfg.pat_mra = pat_mra;
  assign cfg.lat_lo = lat_lo;
  assign cfg.lat_hi = lat_hi;
  assign cfg.latency = latency;
  assign cfg.gate_pre_beats = gate_pre_beats;
  assign cfg.gate_gap = gate_gap;
  assign cfg.rdpat_seed0 = rdpat_seed0;
  assign cfg.rdpat_seed1 = rdpat_seed1;
  assign cfg.train_row = train_row;
  assign cfg.train_bank = train_bank;
  assign cfg.train_col = train_col;
  assign cfg.prbs_seed = prbs_seed;
  assign cfg.wr_invert = wr_invert;
  assign cfg.rd_lfsr_sel = rd_lfsr_sel;
  assign cfg.rd_invert = rd_invert;
  assign cfg.tbl = tbl;

  for (genvar m = 0; m < MASTERS; m++) begin : g_master
    assign job[m].valid = job_valid[m];
    assign job[m].kind = job_kind[m];
    assign job[m].rank = job_rank[m];
    assign job[m].tbl_start = job_tbl_start[m];
    assign job[m].tbl_count = job_tbl_count[m];
    assign job[m].restart = job_restart[m];
    assign job[m].count = job_count[m];
    assign job[m].stop = job_stop[m];
    assign job_ready[m] = job[m].ready;
  end

  assign code.hold = hold;

  assign lat.clear  = lat_clear;
  assign lat.phase  = lat_phase;
  assign lat.finish = lat_finish;

  gly_cmd #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W),
      .LEDGER_DEPTH(LEDGER_DEPTH)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .code(code),
      .job_seq(job[0]),
      .job_trk(job[1]),
      .ldg(ldg),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_type(cmd_type),
      .cmd_rank(cmd_rank),
      .cmd_bank(),
      .cmd_row(),
      .cmd_col(),
      .cmd_mr_addr(),
      .cmd_mr_data(),
      .cmd_wdata()
  );

  gly_cmp #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .ldg(ldg),
      .cres(cres),
      .lat(lat),
      .evt(evt),
      .rd_dq(rd_dq),
      .rd_dqs(rd_dqs)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // timebase
  logic [CLK_W-1:0] clock;

  always_ff @(posedge clk) begin
    if (!rst_n) clock <= '0;
    else clock <= clock + 1'b1;
  end

  // job start, as the command unit arbitrates
  logic job_start;
  logic start_master;
  job_kind_e start_kind;
  logic [RANK_W-1:0] start_rank;
  logic [LAT_W-1:0] rank_latency;
  logic [LAT_W-1:0] start_latency;

  assign job_start = |(job_valid & job_ready);
  assign start_master = !(job_valid[0] && job_ready[0]);
  assign start_kind = job_kind[start_master];
  assign start_rank = job_rank[start_master];
  assign rank_latency = latency[start_rank];

  always_comb begin
    unique case (start_kind)
      JOB_LATENCY: start_latency = lat_lo;
      JOB_GATE:
      start_latency = (rank_latency > LAT_W'(gate_pre_beats) + LAT_W'(1)) ?
          rank_latency - LAT_W'(gate_pre_beats) - LAT_W'(1) : '0;
      default: start_latency = rank_latency;
    endcase
  end

  // latency of every read of the running job
  logic job_pairs;
  logic [LAT_W-1:0] job_latency;
  logic [4:0] job_span;
  logic [INDEX_W-1:0] read_index;
  logic [LAT_W-1:0] read_latency;
  logic [LAT_W-1:0] last_latency;
  logic accept_read;

  assign accept_read  = cmd_valid && cmd_ready && (cmd_type == CMD_RD || cmd_type == CMD_MRR);
  assign read_latency = job_latency + (job_pairs ? LAT_W'(read_index >> 1) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_pairs <= 1'b0;
      job_latency <= '0;
      job_span <= '0;
      read_index <= '0;
      last_latency <= '0;
    end else begin
      if (job_start) begin
        job_pairs <= start_kind == JOB_LATENCY;
        job_latency <= start_latency;
        job_span <= (lat_hi >= lat_lo) ? 5'(lat_hi - lat_lo) : '0;
        read_index <= '0;
      end else if (accept_read && (read_index != '1)) begin
        read_index <= read_index + 1'b1;
      end
      if (accept_read) last_latency <= read_latency;
    end
  end

  // accepted and retired reads, with the due clock of each outstanding one
  logic [COUNT_W-1:0] accepted;
  logic [COUNT_W-1:0] retired;
  logic [COUNT_W-1:0] outstanding;
  logic [SLOTS-1:0][CLK_W-1:0] due;
  logic [SLOTS-1:0][RANK_W-1:0] due_rank;
  logic [CLK_W-1:0] head_due;
  logic [RANK_W-1:0] head_rank;

  assign outstanding = accepted - retired;
  assign head_due = due[retired[SLOT_W-1:0]];
  assign head_rank = due_rank[retired[SLOT_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= '0;
      retired  <= '0;
    end else begin
      if (accept_read) begin
        accepted <= accepted + 1'b1;
        due[accepted[SLOT_W-1:0]] <= clock + CLK_W'(read_latency[LAT_W-1:BEAT_W]);
        due_rank[accepted[SLOT_W-1:0]] <= cmd_rank;
      end
      if (ldg.pop && (outstanding != '0)) retired <= retired + 1'b1;
    end
  end

  // masters and configuration
  job_request_t [MASTERS-1:0] request;
  job_request_t [MASTERS-1:0] request_q;
  logic [MASTERS-1:0] held_q;

  always_comb begin
    for (int m = 0; m < MASTERS; m++) begin
      request[m] = '{
          kind: job_kind[m],
          rank: job_rank[m],
          tbl_start: job_tbl_start[m],
          tbl_count: job_tbl_count[m],
          restart: job_restart[m],
          count: job_count[m]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) held_q <= '0;
    else held_q <= job_valid & ~job_ready;
    request_q <= request;
  end

  // A master waits for an empty ledger before a job with a lower latency,
  // because the ledger retires in push order.
  always_comb begin
    for (int m = 0; m < MASTERS; m++) begin
      assume (job_rank[m] < RANK_W'(RANKS));
      if (held_q[m]) assume (job_valid[m] && (request[m] == request_q[m]));
    end
    if (lat_hi >= lat_lo) assume (lat_hi - lat_lo < LAT_W'(LAT_SPAN));
    if (rst_n && job_start && (outstanding != '0)) assume (start_latency >= last_latency);
  end

  // accounting
  always_comb begin
    if (started && rst_n) begin
      assert (ldg.now == clock);
      assert (outstanding <= COUNT_W'(LEDGER_DEPTH));
      if (ldg.pop) begin
        assert (outstanding != '0);
        assert (clock == head_due + CLK_W'(RETIRE_LAG));
        assert (ldg.head.due_clk == head_due);
        assert (ldg.head.rank == head_rank);
      end
      if ((outstanding != '0) && (clock == head_due + CLK_W'(RETIRE_LAG))) assert (ldg.pop);
    end
  end

`ifndef FV_PROPERTY_ONLY
  // Strengthening for the induction. The ledger and the command pipeline are
  // tied to the model entry by entry, and outstanding due clocks lie ahead
  // of the timebase in rising order.
  localparam int PTR_W = $clog2(LEDGER_DEPTH);
  localparam int REACH = (1 << (LAT_W - BEAT_W)) + RETIRE_LAG;
  // the generator's table phase is the first of its enumeration
  localparam logic [2:0] TABLE_PHASE = 3'd0;

  logic presented;
  logic prefetched;
  logic [INDEX_W:0] generated;
  logic [SLOT_W-1:0] tail;
  logic [SLOTS-1:0] live;
  logic [SLOTS-1:0][CLK_W-1:0] ahead;

  function automatic logic [LAT_W-1:0] latency_of(input logic [INDEX_W:0] index);
    return job_latency + (job_pairs ? LAT_W'(index >> 1) : '0);
  endfunction

  assign presented = cmd_valid && u_cmd.u_issue.out_command.read;
  assign prefetched = u_cmd.next_valid && u_cmd.next_slot.command.read && !u_cmd.next_slot.pause;
  assign generated = (INDEX_W + 1)'(read_index) + (INDEX_W + 1)'(presented)
      + (INDEX_W + 1)'(prefetched);
  assign tail = accepted[SLOT_W-1:0] - 1'b1;

  always_comb begin
    logic [SLOT_W-1:0] position;
    for (int k = 0; k < SLOTS; k++) begin
      position = SLOT_W'(k) - retired[SLOT_W-1:0];
      live[k]  = COUNT_W'(position) < outstanding;
      ahead[k] = due[k] + CLK_W'(RETIRE_LAG) - clock;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assert (COUNT_W'(u_cmd.u_ledger.stored) == outstanding);
      assert (COUNT_W'(u_cmd.u_ledger.reserved) == outstanding + COUNT_W'(presented));
      assert (outstanding + COUNT_W'(presented) <= COUNT_W'(LEDGER_DEPTH));
      assert (u_cmd.u_ledger.read_ptr == retired[PTR_W-1:0]);
      assert (u_cmd.u_ledger.write_ptr == accepted[PTR_W-1:0]);

      if (!u_cmd.busy) assert (!u_cmd.u_gen.gen_busy && !u_cmd.next_valid && !cmd_valid);
      if (cmd_valid) assert (u_cmd.u_issue.out_command.read == (cmd_type inside {CMD_RD, CMD_MRR}));
      if (u_cmd.next_valid && !u_cmd.next_slot.pause) begin
        assert (u_cmd.next_slot.command.read
                == (u_cmd.next_slot.command.kind inside {CMD_RD, CMD_MRR}));
      end
      if (cmd_valid && u_cmd.u_issue.out_command.last) assert (!u_cmd.u_gen.gen_busy && !u_cmd.next_valid);
      if (u_cmd.next_valid && u_cmd.next_slot.command.last) assert (!u_cmd.u_gen.gen_busy);
      if (u_cmd.busy) assert (u_cmd.u_gen.gen_pairs == job_pairs);
      if (job_pairs)
        assert ((LAT_W + 1)'(job_latency) + (LAT_W + 1)'(job_span) < (LAT_W + 1)'(1 << LAT_W));
      if (job_pairs && u_cmd.next_valid) assert (!u_cmd.next_slot.pause);
      if (job_pairs && u_cmd.busy) assert (generated <= (INDEX_W + 1)'({job_span, 1'b1}) + 1'b1);
      if (job_pairs && u_cmd.u_gen.gen_busy) begin
        assert (u_cmd.u_gen.gen_rd_last == {job_span, 1'b1});
        assert (u_cmd.u_gen.gen_passes_left == '0);
        assert (u_cmd.u_gen.gen_has_rd && !u_cmd.u_gen.gen_has_wr && (u_cmd.u_gen.gen_phase != TABLE_PHASE));
        assert (u_cmd.u_gen.gen_first_phase != TABLE_PHASE);
        assert (u_cmd.u_gen.gen_command.kind inside {CMD_ACT, CMD_RD, CMD_MRR, CMD_PRE});
        if (u_cmd.u_gen.gen_command.kind == CMD_PRE) assert (u_cmd.u_gen.gen_use_row);
        if (u_cmd.u_gen.gen_command.kind == CMD_ACT)
          assert (u_cmd.u_gen.gen_use_row && (u_cmd.u_gen.gen_index == '0) && (generated == '0));
        if (u_cmd.u_gen.gen_command.kind inside {CMD_RD, CMD_MRR})
          assert (((INDEX_W + 1)'(u_cmd.u_gen.gen_index) == generated)
                  && (u_cmd.u_gen.gen_index <= u_cmd.u_gen.gen_rd_last));
        if (u_cmd.u_gen.gen_command.kind == CMD_PRE)
          assert (generated == (INDEX_W + 1)'(u_cmd.u_gen.gen_rd_last) + 1'b1);
      end
      if (presented) assert (u_cmd.u_issue.out_command.latency == latency_of((INDEX_W + 1)'(read_index)));
      if (prefetched) begin
        assert (u_cmd.next_slot.command.latency ==
                latency_of((INDEX_W + 1)'(read_index) + (INDEX_W + 1)'(presented)));
      end
      if (u_cmd.u_gen.gen_busy) assert (u_cmd.u_gen.gen_latency == latency_of(generated));
      if (u_cmd.busy && (outstanding != '0)
          && (!job_pairs || ((INDEX_W + 1)'(read_index) <= (INDEX_W + 1)'({job_span, 1'b1}))))
        assert (latency_of((INDEX_W + 1)'(read_index)) >= last_latency);

      for (int k = 0; k < SLOTS; k++) begin
        if (live[k]) begin
          assert (u_cmd.u_ledger.entries[k%LEDGER_DEPTH].due_clk == due[k]);
          assert (u_cmd.u_ledger.entries[k%LEDGER_DEPTH].rank == due_rank[k]);
          assert (ahead[k] <= CLK_W'(REACH));
          if (live[(k+1)%SLOTS] && (SLOT_W'(k) != tail)) assert (ahead[k] < ahead[(k+1)%SLOTS]);
        end
      end
      if (outstanding != '0)
        assert (ahead[tail] < CLK_W'(last_latency[LAT_W-1:BEAT_W]) + CLK_W'(RETIRE_LAG));
    end
  end
`endif

endmodule
