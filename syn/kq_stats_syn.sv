// =============================================================================
// kq_stats_syn.sv : statistics unit with flat ports for layout
// =============================================================================

module kq_stats_syn
  import kq_pkg::*;
#(
    parameter int CountWidth     = RegDataWidth,
    parameter int NumCountedBits = NumResultBits
) (
    input logic clk,
    input logic rst_n,

    // register bus
    input  logic                           reg_valid,
    input  logic                           reg_write,
    input  logic      [  RegAddrWidth-1:0] reg_addr,
    input  logic      [  RegDataWidth-1:0] reg_wdata,
    input  logic      [RegDataWidth/8-1:0] reg_wstrb,
    output logic                           reg_ack,
    output logic                           reg_error,
    output err_code_e                      reg_error_code,
    output logic      [  RegDataWidth-1:0] reg_rdata,

    // outcome register view
    input logic [NumResultBits-1:0] view_valid,
    input logic [NumResultBits-1:0] view_value,
    input logic [NumResultBits-1:0] view_invalid,
    input logic [NumResultBits-1:0] view_pending,
    input logic [NumResultBits-1:0] view_default,
    input logic [NumResultBits-1:0] view_delivered,

    // window starts
    input logic [NumInputs-1:0]                     window_start,
    input logic [NumInputs-1:0][ResultBitWidth-1:0] window_bit,
    input logic [NumInputs-1:0][      TagWidth-1:0] window_tag,

    // results
    input logic [NumInputs-1:0]                     result_valid,
    input logic [NumInputs-1:0][ResultBitWidth-1:0] result_bit,
    input logic [NumInputs-1:0]                     result_value,
    input logic [NumInputs-1:0]                     result_invalid,
    input logic [NumInputs-1:0][      TagWidth-1:0] result_tag,
    input logic [NumInputs-1:0][      SumWidth-1:0] result_sum_i,
    input logic [NumInputs-1:0][      SumWidth-1:0] result_sum_q
);

  kq_reg_if regs ();
  kq_outcome_if outcome ();
  kq_window_if windows[NumInputs] ();
  kq_result_if results[NumInputs] ();

  assign regs.valid            = reg_valid;
  assign regs.write            = reg_write;
  assign regs.addr             = reg_addr;
  assign regs.wdata            = reg_wdata;
  assign regs.wstrb            = reg_wstrb;
  assign reg_ack               = regs.ack;
  assign reg_error             = regs.error;
  assign reg_error_code        = regs.error_code;
  assign reg_rdata             = regs.rdata;

  assign outcome.valid         = view_valid;
  assign outcome.value         = view_value;
  assign outcome.invalid       = view_invalid;
  assign outcome.pending       = view_pending;
  assign outcome.default_value = view_default;
  assign outcome.delivered     = view_delivered;

  for (genvar i = 0; i < NumInputs; i++) begin : g_input
    assign windows[i].start      = window_start[i];
    assign windows[i].result_bit = window_bit[i];
    assign windows[i].tag        = window_tag[i];
    assign results[i].valid      = result_valid[i];
    assign results[i].result_bit = result_bit[i];
    assign results[i].value      = result_value[i];
    assign results[i].invalid    = result_invalid[i];
    assign results[i].tag        = result_tag[i];
    assign results[i].sum_i      = result_sum_i[i];
    assign results[i].sum_q      = result_sum_q[i];
  end

  kq_stats #(
      .CountWidth    (CountWidth),
      .NumCountedBits(NumCountedBits)
  ) u_stats (
      .clk    (clk),
      .rst_n  (rst_n),
      .outcome(outcome),
      .windows(windows),
      .results(results),
      .regs   (regs)
  );

endmodule
