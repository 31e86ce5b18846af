// ASAP7 sequential cells for gate-level simulation in Verilator

// These replace the PDK's sequential cell file in the gate-level builds. Its
// flop with asynchronous set and reset races in Verilator at zero delay: on a
// chain of them, a flop takes the value that the flop ahead of it loads on the
// same edge, so a pipeline loses a stage. The models below load through
// nonblocking assignments and sample every input from before the edge. Only
// rising-edge flops are modelled, because the RTL has no latch and no
// falling-edge flop, and a netlist with another sequential cell fails to build.
`timescale 1ns / 10ps

// Asynchronous set and reset, both active low
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end
endmodule

// Rising edge
module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(posedge CLK) Q <= D;
endmodule
