// Two-state model of the ASAP7 flop that synthesis maps to, for Verilator

// The platform model is built on a UDP table, which Verilator does not read
module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
