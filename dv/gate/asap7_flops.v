// =============================================================================
// asap7_flops.v
// ASAP7 flip-flops for the Verilator netlist build
// =============================================================================

// The platform models build each flop from two UDPs, and Verilator 5.052
// updates their outputs at once, so a flop feeding another flop on the same
// clock edge passes its new value straight through. These models give the
// cell functions of the liberty files with nonblocking updates, and replace
// the platform's sequential file in the Verilator build only.

module DFFHQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);

  always @(posedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFHQNx2_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);

  always @(posedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFHQNx3_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);

  always @(posedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFHQx4_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule

module DFFLQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);

  always @(negedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFLQNx2_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);

  always @(negedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFLQNx3_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);

  always @(negedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFLQx4_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);

  always @(negedge CLK) begin
    Q <= D;
  end

endmodule
