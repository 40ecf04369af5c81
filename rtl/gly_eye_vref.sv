module gly_eye_vref
  import gly_pkg::*;
#(
    parameter int GROUPS = 20,
    parameter int GROUP_BITS = 4,
    parameter int CODE_W = 8,
    localparam int LANES = GROUPS * GROUP_BITS,
    localparam int WIDTH_W = CODE_W + 1,
    localparam int GROUP_W = $clog2(GROUPS)
) (
    input logic clk,
    input logic rst_n,

    input logic              step_start,
    input logic              cancel,
    input logic              map_enable,
    input logic              nominal,
    input logic              last_point,
    input logic [ VPT_W-1:0] nominal_point,
    input logic [   VPT_W:0] point_count,
    input logic [ VPT_W-1:0] point,
    input logic [ VPT_W-1:0] walk_index,
    input logic [ VPT_W-1:0] distance,
    input logic [VREF_W-1:0] point_vref,

    // lane widths after close
    input logic [LANES-1:0][WIDTH_W-1:0] width,
    input logic [LANES-1:0]              live,
    input logic                          join_stage,
    input logic                          group_stage,
    input logic                          choose_stage,

    output logic [GROUPS-1:0]             group_open,
    output logic [GROUPS-1:0]             take,
    output logic [GROUPS-1:0]             group_live,
    output logic [GROUPS-1:0][VREF_W-1:0] chosen_vref,

    // eye map writes
    output logic             map_busy,
    output logic             map_we,
    output logic [      4:0] map_group,
    output logic [VPT_W-1:0] map_point,
    output logic [     15:0] map_data
);

  localparam int COUNT_W = 4;
  localparam int NARROW_W = 9;
  localparam logic [WIDTH_W-1:0] WIDTH_NONE = '1;

  logic [GROUPS-1:0][WIDTH_W-1:0] narrow;
  logic [GROUPS-1:0][COUNT_W-1:0] live_count;
  logic [GROUPS-1:0][WIDTH_W-1:0] chosen_narrow;
  logic [GROUPS-1:0][VPT_W-1:0] chosen_distance;
  logic [GROUPS-1:0] joined;
  logic [GROUPS-1:0][VPT_W-1:0] join_index;
  logic [GROUPS-1:0] late_join;

  logic [GROUPS-1:0][WIDTH_W-1:0] map_narrow;
  logic [GROUPS-1:0][COUNT_W-1:0] map_live;
  logic [GROUP_W:0] map_left;
  logic [4:0] map_index;
  logic [VPT_W-1:0] map_index_point;
  logic [NARROW_W-1:0] map_width;

  logic rewrite_armed;
  logic rewrite_active;
  logic [VPT_W-1:0] rewrite_point;
  logic [GROUP_W:0] rewrite_group;
  logic [VPT_W-1:0] rewrite_index;
  logic rewrite_we;
  logic [4:0] rewrite_group_q;
  logic [VPT_W-1:0] rewrite_point_q;
  logic [COUNT_W-1:0] rewrite_live;

  function automatic logic [WIDTH_W-1:0] group_min(
      input logic [GROUP_BITS-1:0][WIDTH_W-1:0] lane_width, input logic [GROUP_BITS-1:0] lane_live);
    logic [GROUP_BITS-1:0][WIDTH_W-1:0] level;
    for (int i = 0; i < GROUP_BITS; i++) begin
      level[i] = lane_live[i] ? lane_width[i] : WIDTH_NONE;
    end
    for (int span = GROUP_BITS / 2; span > 0; span = span / 2) begin
      for (int i = 0; i < span; i++) begin
        level[i] = (level[2*i+1] < level[2*i]) ? level[2*i+1] : level[2*i];
      end
    end
    return level[0];
  endfunction

  function automatic logic [COUNT_W-1:0] ones(input logic [GROUP_BITS-1:0] bits);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int i = 0; i < GROUP_BITS; i++) begin
      total = total + COUNT_W'(bits[i]);
    end
    return total;
  endfunction

  // narrowest eye per group
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic [GROUP_BITS-1:0][WIDTH_W-1:0] lane_width;
    logic [GROUP_BITS-1:0] lane_live;
    logic [WIDTH_W-1:0] minimum;
    logic [GROUP_BITS-1:0] lane_open;
    logic better;

    assign lane_width = width[g*GROUP_BITS+:GROUP_BITS];
    assign lane_live = live[g*GROUP_BITS+:GROUP_BITS];
    assign minimum = group_min(lane_width, lane_live);

    // a closed lane joins only where every live lane of its group is open
    always_comb begin
      lane_open = '0;
      for (int i = 0; i < GROUP_BITS; i++) begin
        lane_open[i] = lane_width[i] != '0;
      end
    end

    assign group_open[g] = &(lane_open | ~lane_live);

    always_ff @(posedge clk) begin
      if (!rst_n || step_start) begin
        joined[g] <= 1'b0;
      end else if (join_stage) begin
        joined[g] <= !nominal && group_open[g] && |(lane_open & ~lane_live);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        narrow[g] <= '0;
        live_count[g] <= '0;
      end else if (group_stage) begin
        narrow[g] <= (lane_live == '0) ? '0 : minimum;
        live_count[g] <= ones(lane_live);
      end
    end

    // choice, nearer point wins a tie and a join drops the points before it
    assign better = (narrow[g] > chosen_narrow[g]) ||
        ((narrow[g] == chosen_narrow[g]) && (distance < chosen_distance[g]));

    always_ff @(posedge clk) begin
      if (!rst_n || step_start) begin
        take[g] <= 1'b0;
        group_live[g] <= 1'b0;
        chosen_narrow[g] <= '0;
        chosen_distance[g] <= '0;
        chosen_vref[g] <= '0;
        join_index[g] <= '0;
      end else if (choose_stage) begin
        take[g] <= nominal || joined[g] || better;
        group_live[g] <= live_count[g] != '0;
        if (nominal || joined[g] || better) begin
          chosen_narrow[g] <= narrow[g];
          chosen_distance[g] <= distance;
          chosen_vref[g] <= point_vref;
        end
        if (joined[g]) begin
          join_index[g] <= walk_index;
        end
      end else begin
        take[g] <= 1'b0;
      end
    end

    assign late_join[g] = join_index[g] != '0;
  end

  // map writer, one group per cycle from a shift register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_left <= '0;
      map_index <= '0;
      map_index_point <= '0;
    end else if (choose_stage && map_enable) begin
      map_left <= (GROUP_W + 1)'(GROUPS);
      map_index <= '0;
      map_index_point <= point;
    end else if (map_left != '0) begin
      map_left  <= map_left - 1'b1;
      map_index <= map_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (choose_stage && map_enable) begin
      map_narrow <= narrow;
      map_live   <= live_count;
    end else if (map_left != '0) begin
      map_narrow <= map_narrow >> WIDTH_W;
      map_live   <= map_live >> COUNT_W;
    end
  end

  // words of points visited before a group's last join left that lane out and
  // are written again as closed after the last point, with an idle slot after
  // each point so that a firmware read waits for one burst at most
  assign rewrite_index = (rewrite_point <= nominal_point) ? nominal_point - rewrite_point :
      rewrite_point;

  always_ff @(posedge clk) begin
    if (!rst_n || step_start || cancel) begin
      rewrite_armed  <= 1'b0;
      rewrite_active <= 1'b0;
      rewrite_point  <= '0;
      rewrite_group  <= '0;
    end else if (choose_stage && map_enable && last_point) begin
      rewrite_armed <= 1'b1;
    end else if (rewrite_armed && map_left == '0) begin
      rewrite_armed  <= 1'b0;
      rewrite_active <= |late_join;
      rewrite_point  <= '0;
      rewrite_group  <= '0;
    end else if (rewrite_active) begin
      if (rewrite_group == (GROUP_W + 1)'(GROUPS)) begin
        rewrite_group <= '0;
        rewrite_point <= rewrite_point + 1'b1;
        if ({1'b0, rewrite_point} + 1'b1 == point_count) begin
          rewrite_active <= 1'b0;
        end
      end else begin
        rewrite_group <= rewrite_group + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || step_start || cancel) begin
      rewrite_we <= 1'b0;
      rewrite_group_q <= '0;
      rewrite_point_q <= '0;
      rewrite_live <= '0;
    end else begin
      rewrite_we <= 1'b0;
      if (rewrite_active && rewrite_group < (GROUP_W + 1)'(GROUPS)) begin
        rewrite_we <= rewrite_index < join_index[rewrite_group[GROUP_W-1:0]];
        rewrite_group_q <= 5'(rewrite_group);
        rewrite_point_q <= rewrite_point;
        rewrite_live <= live_count[rewrite_group[GROUP_W-1:0]];
      end
    end
  end

  // a full-range eye at the widest code does not fit the map field and saturates
  if (WIDTH_W > NARROW_W) begin : g_saturate
    assign map_width = (map_narrow[0] >> NARROW_W) != '0 ? '1 : map_narrow[0][NARROW_W-1:0];
  end else begin : g_fit
    assign map_width = NARROW_W'(map_narrow[0]);
  end

  always_comb begin
    map_data = '0;
    map_data[15] = 1'b1;
    if (rewrite_we) begin
      map_data[12:9] = rewrite_live;
    end else begin
      map_data[NARROW_W-1:0] = map_width;
      map_data[12:9] = map_live[0];
    end
  end

  assign map_we = (map_left != '0) || rewrite_we;
  assign map_group = rewrite_we ? rewrite_group_q : map_index;
  assign map_point = rewrite_we ? rewrite_point_q : map_index_point;
  assign map_busy = (map_left != '0) || rewrite_armed || rewrite_active || rewrite_we;

endmodule
