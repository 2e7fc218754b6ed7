// =============================================================================
// kq_err_if.sv : error events to the log
// =============================================================================

interface kq_err_if;
  import kq_pkg::*;

  logic                           valid;
  err_code_e                      code;
  logic      [ErrDetailWidth-1:0] detail;

  modport source(output valid, output code, output detail);
  modport log(input valid, input code, input detail);
endinterface
