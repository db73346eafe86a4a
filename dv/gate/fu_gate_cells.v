// =============================================================================
// fu_gate_cells.v
// ASAP7 sequential cell models for Verilator gate runs
// =============================================================================
//
// The platform's table primitives build in Verilator, but there the
// asynchronous set and reset flip-flop differs from Icarus in a shift chain.
// These models replace the platform's sequential cell file in the Verilator
// gate run only. dv/gate/fu_gate_cell_check.v compares each of them with the
// platform model in Icarus before the netlist runs. Scan flip-flops and clock
// gates are on the flow's do-not-use list and have no model here, so a netlist
// that holds one does not build.
`timescale 1ns / 10ps

// -----------------------------------------------------------------------------
// Rising edge flip-flops
// -----------------------------------------------------------------------------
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

// The set input wins when both are low, as in the platform model. Releasing
// one while the other is held applies the held one and is no clock edge.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);
  reg set_previous;
  reg reset_previous;

  always @(posedge CLK or negedge RESETN or posedge RESETN or negedge SETN or posedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else if (SETN === set_previous && RESETN === reset_previous) QN <= ~D;
    set_previous   = SETN;
    reset_previous = RESETN;
  end
endmodule

// -----------------------------------------------------------------------------
// Falling edge flip-flops
// -----------------------------------------------------------------------------
module DFFLQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(negedge CLK) Q <= D;
endmodule

// -----------------------------------------------------------------------------
// Latches
// -----------------------------------------------------------------------------
module DHLx1_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(*) if (CLK) Q = D;
endmodule

module DHLx2_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(*) if (CLK) Q = D;
endmodule

module DHLx3_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(*) if (CLK) Q = D;
endmodule

module DLLx1_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(*) if (!CLK) Q = D;
endmodule

module DLLx2_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(*) if (!CLK) Q = D;
endmodule

module DLLx3_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(*) if (!CLK) Q = D;
endmodule
