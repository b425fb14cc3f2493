// Two-state flop model for the Verilator run of the gate-level check.
`timescale 1ns / 1ps

module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) Q <= D;
endmodule
