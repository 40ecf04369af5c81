module gly_trk_fifo #(
  parameter  int WIDTH   = 32,
  parameter  int DEPTH   = 4,
  localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               push,
  input  logic [  WIDTH-1:0] push_data,
  input  logic               pop,
  output logic               valid,
  output logic [  WIDTH-1:0] data
);

  logic [DEPTH-1:0][WIDTH-1:0] slots;
  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;
  logic [COUNT_W-1:0] count;

  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] pointer);
    return (pointer == PTR_W'(DEPTH - 1)) ? '0 : pointer + PTR_W'(1);
  endfunction

  // pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (push) tail <= advance(tail);
      if (pop) head <= advance(head);
      if (push && !pop) count <= count + COUNT_W'(1);
      else if (pop && !push) count <= count - COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (push) slots[tail] <= push_data;
  end

  assign valid = count != '0;
  assign data  = slots[head];

endmodule
