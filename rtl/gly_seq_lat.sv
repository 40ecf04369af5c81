module gly_seq_lat
  import gly_pkg::*;
#(
    parameter int GROUPS = 20,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 6
) (
    input  logic                         clk,
    input  logic                         rst_n,
           gly_code_if.user              code,
           gly_shw_if.src                shw,
    input  logic            [RANK_W-1:0] rank,
    input  logic                         take,
    input  logic                         fill,
    input  logic                         restore,
    input  logic            [       2:0] phase,
    input  logic                         stop,
    output logic                         busy
);

  localparam int CODE_W = COARSE_W + FINE_W;
  localparam int SHW_W = RE_COARSE_W + FINE_W + 2;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam logic [CODE_W-1:0] CENTRE = CODE_W'(1) << (FINE_W + 1);
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(GROUPS - 1);
  localparam logic [GROUP_W-1:0] NEXT = GROUP_W'(1);

  typedef logic [GROUP_BITS-1:0][CODE_W-1:0] group_codes_t;
  typedef logic [GROUP_BITS-1:0][SHW_W-1:0] group_value_t;

  group_codes_t [GROUPS-1:0] snapshot;

  logic take_delayed;
  logic valid;
  logic restore_mode;
  logic [RANK_W-1:0] fill_rank;
  logic [GROUP_W-1:0] group;
  logic [GROUP_W-1:0] next_group;
  logic [CODE_W-1:0] phase_code;
  group_value_t value;
  group_value_t next_value;

  // snapshot of the rank's read codes, a cycle after the request to keep the wide enable off the decode
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_delayed <= 1'b0;
    end else begin
      take_delayed <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take_delayed) begin
      snapshot <= code.rd[rank];
    end
  end

  // phase code, held by the caller through the fill
  assign phase_code = CENTRE + (CODE_W'(phase) << (FINE_W - 3));

  // value of the next group
  assign next_group = fill ? '0 : group + NEXT;

  always_comb begin
    for (int i = 0; i < GROUP_BITS; i++) begin
      if (fill ? restore : restore_mode) begin
        next_value[i] = SHW_W'(snapshot[next_group][i]);
      end else begin
        next_value[i] = SHW_W'(phase_code);
      end
    end
  end

  // one (rank, group) per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= 1'b0;
      restore_mode <= 1'b0;
      fill_rank <= '0;
      group <= '0;
    end else if (fill) begin
      valid <= 1'b1;
      restore_mode <= restore;
      fill_rank <= rank;
      group <= '0;
    end else if (valid && shw.ready) begin
      if (stop || (group == LAST_GROUP)) begin
        valid <= 1'b0;
      end else begin
        group <= next_group;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value <= '0;
    end else if (fill || (valid && shw.ready)) begin
      value <= next_value;
    end
  end

  assign busy = valid;

  assign shw.valid = valid;
  assign shw.kind = CODE_RD;
  assign shw.rank = fill_rank;
  assign shw.group = 5'(group);
  assign shw.mask = {GROUP_BITS{valid}};
  assign shw.value = value;
  assign shw.limit = 1'b0;

endmodule
