// stand-in for the asap7 flop that synthesis maps to, because its own model
// is a udp table that Verilator does not take; the platform's dff.v covers
// the DFFHQN cells

module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
