// Behavioural models of the sequential cells of the ASAP7 RVT library, with the function of the
// UDP tables in asap7sc7p5t_SEQ_RVT_TT_220101.v and without timing checks. Verilator reads the
// library's UDP tables without an error but does not simulate them as the tables give.

// flops, rising edge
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

// flops, falling edge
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

// flop with asynchronous set and reset
//
// SETN low forces QN low and wins over RESETN. RESETN low with SETN high forces QN high, also
// when SETN rises while RESETN is still low, so that case has an edge of its own.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);
  wire force_low;
  wire force_high;

  assign force_low  = ~SETN;
  assign force_high = SETN & ~RESETN;

  always @(posedge CLK or posedge force_low or posedge force_high) begin
    if (force_low) begin
      QN <= 1'b0;
    end else if (force_high) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end
endmodule

// scan flops
module SDFHx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);
  always @(posedge CLK) QN <= ~(SE ? SI : D);
endmodule

module SDFHx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);
  always @(posedge CLK) QN <= ~(SE ? SI : D);
endmodule

module SDFHx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);
  always @(posedge CLK) QN <= ~(SE ? SI : D);
endmodule

module SDFHx4_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);
  always @(posedge CLK) QN <= ~(SE ? SI : D);
endmodule

module SDFLx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);
  always @(negedge CLK) QN <= ~(SE ? SI : D);
endmodule

module SDFLx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);
  always @(negedge CLK) QN <= ~(SE ? SI : D);
endmodule

module SDFLx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);
  always @(negedge CLK) QN <= ~(SE ? SI : D);
endmodule

module SDFLx4_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);
  always @(negedge CLK) QN <= ~(SE ? SI : D);
endmodule

// latches, transparent while CLK is high
module DHLx1_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @* if (CLK) Q = D;
endmodule

module DHLx2_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @* if (CLK) Q = D;
endmodule

module DHLx3_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @* if (CLK) Q = D;
endmodule

// latches, transparent while CLK is low
module DLLx1_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @* if (!CLK) Q = D;
endmodule

module DLLx2_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @* if (!CLK) Q = D;
endmodule

module DLLx3_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @* if (!CLK) Q = D;
endmodule

// clock gates, enable latched while CLK is low
module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable_latched;

  always @* if (!CLK) enable_latched = ENA | SE;

  assign GCLK = CLK & enable_latched;
endmodule

module ICGx2_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable_latched;

  always @* if (!CLK) enable_latched = ENA | SE;

  assign GCLK = CLK & enable_latched;
endmodule

module ICGx2p67DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable_latched;

  always @* if (!CLK) enable_latched = ENA | SE;

  assign GCLK = CLK & enable_latched;
endmodule

module ICGx3_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable_latched;

  always @* if (!CLK) enable_latched = ENA | SE;

  assign GCLK = CLK & enable_latched;
endmodule

module ICGx4DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable_latched;

  always @* if (!CLK) enable_latched = ENA | SE;

  assign GCLK = CLK & enable_latched;
endmodule

module ICGx4_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable_latched;

  always @* if (!CLK) enable_latched = ENA | SE;

  assign GCLK = CLK & enable_latched;
endmodule

module ICGx5_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable_latched;

  always @* if (!CLK) enable_latched = ENA | SE;

  assign GCLK = CLK & enable_latched;
endmodule

module ICGx5p33DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable_latched;

  always @* if (!CLK) enable_latched = ENA | SE;

  assign GCLK = CLK & enable_latched;
endmodule

module ICGx6p67DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable_latched;

  always @* if (!CLK) enable_latched = ENA | SE;

  assign GCLK = CLK & enable_latched;
endmodule

module ICGx8DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable_latched;

  always @* if (!CLK) enable_latched = ENA | SE;

  assign GCLK = CLK & enable_latched;
endmodule
