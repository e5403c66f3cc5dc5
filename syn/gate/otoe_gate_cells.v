// Flop of the netlist for Verilator
// The platform's model of this flop is built from UDP tables, which Verilator
// does not take, so we model it as a plain rising-edge flop, as the platform's
// own dff.v does for the DFFHQN flops. Icarus keeps the platform's model.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input wire D,
    input wire CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
