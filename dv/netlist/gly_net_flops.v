// flop of the netlist for Verilator, which takes no UDP table of the
// platform model
module DFFHQx4_ASAP7_75t_R (
  output reg Q,
  input D,
  input CLK
);

  always @(posedge CLK) Q <= D;

endmodule
