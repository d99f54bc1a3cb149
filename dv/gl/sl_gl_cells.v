// Two-state ASAP7 sequential cells for the Verilator build of the netlist.

// The platform models clock each flop through a UDP that also watches its own
// timing-check notifier. Verilator gives every notifier a trigger, and its
// scheduler slows down with the square of the flop count, so these models
// follow the ff and latch groups of the RVT Liberty files instead.

`timescale 1ns / 10ps

// RISING EDGE FLOPS
module DFFHQNx1_ASAP7_75t_R (
    output QN,
    input  D,
    input  CLK
);
  reg IQN;
  always @(posedge CLK) IQN <= ~D;
  assign QN = IQN;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output QN,
    input  D,
    input  CLK
);
  reg IQN;
  always @(posedge CLK) IQN <= ~D;
  assign QN = IQN;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output QN,
    input  D,
    input  CLK
);
  reg IQN;
  always @(posedge CLK) IQN <= ~D;
  assign QN = IQN;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output Q,
    input  D,
    input  CLK
);
  reg IQ;
  always @(posedge CLK) IQ <= D;
  assign Q = IQ;
endmodule

// Both pins low leave IQN low, as clear_preset_var1 of the Liberty cell says.
// Note that the pin named RESETN presets IQN, so it drives QN high.
module DFFASRHQNx1_ASAP7_75t_R (
    output QN,
    input  D,
    input  RESETN,
    input  SETN,
    input  CLK
);
  reg IQN;
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) IQN <= 1'b0;
    else if (!RESETN) IQN <= 1'b1;
    else IQN <= ~D;
  end
  assign QN = IQN;
endmodule

// FALLING EDGE FLOPS
module DFFLQNx1_ASAP7_75t_R (
    output QN,
    input  D,
    input  CLK
);
  reg IQN;
  always @(negedge CLK) IQN <= ~D;
  assign QN = IQN;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    output QN,
    input  D,
    input  CLK
);
  reg IQN;
  always @(negedge CLK) IQN <= ~D;
  assign QN = IQN;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    output QN,
    input  D,
    input  CLK
);
  reg IQN;
  always @(negedge CLK) IQN <= ~D;
  assign QN = IQN;
endmodule

module DFFLQx4_ASAP7_75t_R (
    output Q,
    input  D,
    input  CLK
);
  reg IQ;
  always @(negedge CLK) IQ <= D;
  assign Q = IQ;
endmodule

// LATCHES
module DHLx1_ASAP7_75t_R (
    output Q,
    input  D,
    input  CLK
);
  reg IQ;
  always_latch if (CLK) IQ = D;
  assign Q = IQ;
endmodule

module DHLx2_ASAP7_75t_R (
    output Q,
    input  D,
    input  CLK
);
  reg IQ;
  always_latch if (CLK) IQ = D;
  assign Q = IQ;
endmodule

module DHLx3_ASAP7_75t_R (
    output Q,
    input  D,
    input  CLK
);
  reg IQ;
  always_latch if (CLK) IQ = D;
  assign Q = IQ;
endmodule

module DLLx1_ASAP7_75t_R (
    output Q,
    input  D,
    input  CLK
);
  reg IQ;
  always_latch if (!CLK) IQ = D;
  assign Q = IQ;
endmodule

module DLLx2_ASAP7_75t_R (
    output Q,
    input  D,
    input  CLK
);
  reg IQ;
  always_latch if (!CLK) IQ = D;
  assign Q = IQ;
endmodule

module DLLx3_ASAP7_75t_R (
    output Q,
    input  D,
    input  CLK
);
  reg IQ;
  always_latch if (!CLK) IQ = D;
  assign Q = IQ;
endmodule

// TRIPLICATED COPIES
// The build renames the cell of every copy flop of a triplicated register to
// one of these, whose state is public for the upset driver. Other flops keep
// their state private to avoid slowing the model.
module DFFASRHQNx1_ASAP7_75t_R_copy (
    output QN,
    input  D,
    input  RESETN,
    input  SETN,
    input  CLK
);
  reg IQN;
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) IQN <= 1'b0;
    else if (!RESETN) IQN <= 1'b1;
    else IQN <= ~D;
  end
  assign QN = IQN;
endmodule

module DFFHQNx1_ASAP7_75t_R_copy (
    output QN,
    input  D,
    input  CLK
);
  reg IQN;
  always @(posedge CLK) IQN <= ~D;
  assign QN = IQN;
endmodule

module DFFHQNx2_ASAP7_75t_R_copy (
    output QN,
    input  D,
    input  CLK
);
  reg IQN;
  always @(posedge CLK) IQN <= ~D;
  assign QN = IQN;
endmodule

module DFFHQNx3_ASAP7_75t_R_copy (
    output QN,
    input  D,
    input  CLK
);
  reg IQN;
  always @(posedge CLK) IQN <= ~D;
  assign QN = IQN;
endmodule
