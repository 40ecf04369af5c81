module gly_regs_code
  import gly_pkg::*;
#(
  parameter int RANKS = 2,
  parameter int GROUPS = 20,
  parameter int GROUP_BITS = 4,
  parameter int FINE_W = 6
) (
  input  logic                                     clk,
  input  logic                                     rst_n,
         gly_code_if.user                          code,
         gly_shw_if.src                            shw,
  input  code_kind_e                               kind,
  input  logic            [            RANK_W-1:0] rank,
  input  logic            [                   7:0] index,
  input  logic                                     read_start,
  output logic                                     read_done,
  output logic            [            APB_DW-1:0] read_data,
  input  logic                                     write_valid,
  input  logic            [RE_COARSE_W+FINE_W-1:0] write_data,
  output logic                                     write_ready
);

  localparam int LANES = GROUPS * GROUP_BITS;
  localparam int CODE_W = COARSE_W + FINE_W;
  localparam int RE_W = RE_COARSE_W + FINE_W;
  localparam int SHW_W = RE_COARSE_W + FINE_W + 2;
  localparam int LANE_BANKS = (LANES + 15) / 16;
  localparam int GROUP_BANKS = (GROUPS + 15) / 16;
  localparam int LANE_PAD = LANE_BANKS * 16;
  localparam int GROUP_PAD = GROUP_BANKS * 16;
  localparam int GROUP_SHIFT = $clog2(GROUP_BITS);

  // zero-padded views
  logic [RANKS-1:0][ LANE_PAD-1:0][CODE_W-1:0] rd_pad;
  logic [RANKS-1:0][ LANE_PAD-1:0][CODE_W-1:0] wr_pad;
  logic [RANKS-1:0][GROUP_PAD-1:0][  RE_W-1:0] re_pad;
  logic [RANKS-1:0][GROUP_PAD-1:0][CODE_W-1:0] wdqs_pad;
  logic [RANKS-1:0][GROUP_PAD-1:0][VREF_W-1:0] vref_pad;

  for (genvar r = 0; r < RANKS; r++) begin : g_pad
    assign rd_pad[r]   = (LANE_PAD * CODE_W)'(code.rd[r]);
    assign wr_pad[r]   = (LANE_PAD * CODE_W)'(code.wr[r]);
    assign re_pad[r]   = (GROUP_PAD * RE_W)'(code.re[r]);
    assign wdqs_pad[r] = (GROUP_PAD * CODE_W)'(code.wdqs[r]);
    assign vref_pad[r] = (GROUP_PAD * VREF_W)'(code.vref[r]);
  end

  // the readback mux covers up to 640 codes and is split over three cycles
  // to meet the clock
  logic stage1_q;
  logic stage2_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_q <= 1'b0;
      stage2_q <= 1'b0;
    end else begin
      stage1_q <= read_start;
      stage2_q <= stage1_q;
    end
  end

  assign read_done = stage2_q;

  // element within bank
  logic [RANKS-1:0][ LANE_BANKS-1:0][CODE_W-1:0] rd_s1;
  logic [RANKS-1:0][ LANE_BANKS-1:0][CODE_W-1:0] wr_s1;
  logic [RANKS-1:0][GROUP_BANKS-1:0][  RE_W-1:0] re_s1;
  logic [RANKS-1:0][GROUP_BANKS-1:0][CODE_W-1:0] wdqs_s1;
  logic [RANKS-1:0][GROUP_BANKS-1:0][VREF_W-1:0] vref_s1;

  always_ff @(posedge clk) begin
    if (read_start) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int b = 0; b < LANE_BANKS; b++) begin
          rd_s1[r][b] <= rd_pad[r][b*16+int'(index[3:0])];
          wr_s1[r][b] <= wr_pad[r][b*16+int'(index[3:0])];
        end
        for (int b = 0; b < GROUP_BANKS; b++) begin
          re_s1[r][b]   <= re_pad[r][b*16+int'(index[3:0])];
          wdqs_s1[r][b] <= wdqs_pad[r][b*16+int'(index[3:0])];
          vref_s1[r][b] <= vref_pad[r][b*16+int'(index[3:0])];
        end
      end
    end
  end

  // bank
  logic [RANKS-1:0][CODE_W-1:0] rd_s2;
  logic [RANKS-1:0][CODE_W-1:0] wr_s2;
  logic [RANKS-1:0][  RE_W-1:0] re_s2;
  logic [RANKS-1:0][CODE_W-1:0] wdqs_s2;
  logic [RANKS-1:0][VREF_W-1:0] vref_s2;

  always_ff @(posedge clk) begin
    if (stage1_q) begin
      for (int r = 0; r < RANKS; r++) begin
        rd_s2[r]   <= '0;
        wr_s2[r]   <= '0;
        re_s2[r]   <= '0;
        wdqs_s2[r] <= '0;
        vref_s2[r] <= '0;
        for (int b = 0; b < LANE_BANKS; b++) begin
          if (int'(index[7:4]) == b) begin
            rd_s2[r] <= rd_s1[r][b];
            wr_s2[r] <= wr_s1[r][b];
          end
        end
        for (int b = 0; b < GROUP_BANKS; b++) begin
          if (int'(index[7:4]) == b) begin
            re_s2[r]   <= re_s1[r][b];
            wdqs_s2[r] <= wdqs_s1[r][b];
            vref_s2[r] <= vref_s1[r][b];
          end
        end
      end
    end
  end

  // kind and rank
  always_comb begin
    read_data = '0;
    for (int r = 0; r < RANKS; r++) begin
      if (int'(rank) == r) begin
        case (kind)
          CODE_RD:   read_data = APB_DW'(rd_s2[r]);
          CODE_WR:   read_data = APB_DW'(wr_s2[r]);
          CODE_RE:   read_data = APB_DW'(re_s2[r]);
          CODE_WDQS: read_data = APB_DW'(wdqs_s2[r]);
          CODE_VREF: read_data = APB_DW'(vref_s2[r]);
          default:   read_data = '0;
        endcase
      end
    end
  end

  // shadow write
  logic lane_kind;
  logic [SHW_W-1:0] value;

  assign lane_kind = (kind == CODE_RD) || (kind == CODE_WR);

  always_comb begin
    case (kind)
      CODE_RE:   value = SHW_W'(write_data[RE_W-1:0]);
      CODE_VREF: value = SHW_W'(write_data[VREF_W-1:0]);
      default:   value = SHW_W'(write_data[CODE_W-1:0]);
    endcase
  end

  assign shw.valid = write_valid;
  assign shw.kind = kind;
  assign shw.rank = rank;
  assign shw.group = lane_kind ? 5'(index >> GROUP_SHIFT) : index[4:0];
  assign shw.mask = lane_kind ? GROUP_BITS'(1) << index[GROUP_SHIFT-1:0] : GROUP_BITS'(1);
  assign shw.value = {GROUP_BITS{value}};
  assign shw.limit = 1'b0;
  assign write_ready = shw.ready;

endmodule
