// =============================================================================
// kq_result_if.sv : shot results, readout to measurement
// =============================================================================

interface kq_result_if;
  import kq_pkg::*;

  logic                             valid;
  logic        [ResultBitWidth-1:0] result_bit;
  logic                             value;
  logic                             invalid;
  logic        [      TagWidth-1:0] tag;
  logic signed [      SumWidth-1:0] sum_i;
  logic signed [      SumWidth-1:0] sum_q;

  modport source(
      output valid,
      output result_bit,
      output value,
      output invalid,
      output tag,
      output sum_i,
      output sum_q
  );
  modport sink(
      input valid,
      input result_bit,
      input value,
      input invalid,
      input tag,
      input sum_i,
      input sum_q
  );
endinterface
