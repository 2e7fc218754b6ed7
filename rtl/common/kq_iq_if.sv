// =============================================================================
// kq_iq_if.sv : four-sample I/Q bundle between stages
// =============================================================================

interface kq_iq_if #(
    parameter int Width = kq_pkg::SampleWidth
);
  import kq_pkg::*;

  logic signed [Lanes-1:0][Width-1:0] i;
  logic signed [Lanes-1:0][Width-1:0] q;
  logic                               zero;
  logic                               clear;

  modport source(output i, output q, output zero, output clear);
  modport sink(input i, input q, input zero, input clear);
endinterface
