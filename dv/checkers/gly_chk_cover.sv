module gly_chk_cover
  import gly_pkg::*;
#(
  parameter int FINE_W = 6
) (
  input logic              clk,
  input logic              rst_n,
  input logic              psel,
  input logic              penable,
  input logic              pwrite,
  input logic [APB_AW-1:0] paddr,
  input logic [APB_DW-1:0] pwdata,
  input logic              pready,
  input logic              phyupd_req,
  input logic              phyupd_ack,
  input logic              res_we,
  input logic [      31:0] res_data,
  input logic              map_we,
  input logic              grp_fail_we,
  input logic              ev_ack_drop
);

  localparam logic [APB_AW-1:0] RESULT_BASE = 16'h2000;
  localparam logic [APB_AW-1:0] EYE_MAP_END = 16'h6000;
  localparam int ACK_DROP_BIT = 6;
  localparam int EDGE_W = 9;
  localparam int STATUS_LSB = 27;

  logic request_q;
  logic ack_q;
  logic granted;

  logic [EDGE_W-1:0] left_edge;
  logic [EDGE_W-1:0] right_edge;
  lane_status_e lane_status;
  logic result_read;
  logic w1c_ack_drop;

  always_ff @(posedge clk) begin
    request_q <= phyupd_req;
    ack_q <= phyupd_ack;
    if (!rst_n || !phyupd_req) granted <= 1'b0;
    else if (phyupd_ack) granted <= 1'b1;
  end

  assign left_edge = res_data[EDGE_W-1:0];
  assign right_edge = res_data[2*EDGE_W-1:EDGE_W];
  assign lane_status = lane_status_e'(res_data[STATUS_LSB+:3]);
  assign result_read = psel && penable && !pwrite && paddr >= RESULT_BASE && paddr < EYE_MAP_END;
  assign w1c_ack_drop = psel && penable && pready && pwrite && paddr == REG_IRQ_STATUS
      && pwdata[ACK_DROP_BIT];

  // window closed early by the controller
  c_early_close :
  cover property (@(posedge clk) disable iff (!rst_n) request_q && phyupd_req && ack_q && !phyupd_ack);

  // window request withdrawn before its grant
  c_withdraw :
  cover property (@(posedge clk) disable iff (!rst_n) request_q && !phyupd_req && !granted);

  c_straddle :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_we && lane_status == LRES_CENTRED && (left_edge >> FINE_W) != (right_edge >> FINE_W));

  c_group_dead :
  cover property (@(posedge clk) disable iff (!rst_n) grp_fail_we);

  c_result_clash :
  cover property (@(posedge clk) disable iff (!rst_n) result_read && (res_we || map_we));

  c_w1c_event :
  cover property (@(posedge clk) disable iff (!rst_n) w1c_ack_drop && ev_ack_drop);

endmodule
