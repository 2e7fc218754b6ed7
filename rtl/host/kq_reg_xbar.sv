// =============================================================================
// kq_reg_xbar.sv : register bus split into address windows
// =============================================================================

module kq_reg_xbar
  import kq_pkg::*;
#(
    parameter int NumTargets = 1,
    parameter logic [RegAddrWidth-1:0] WindowBase[NumTargets] = '{default: '0}
) (
    kq_reg_if.slave  host,
    kq_reg_if.master targets[NumTargets]
);

  localparam int WindowBits = 8;
  localparam int CodeWidth = $bits(err_code_e);

  logic [NumTargets-1:0] ack;
  logic [NumTargets-1:0] error;
  logic [CodeWidth-1:0] code[NumTargets];
  logic [RegDataWidth-1:0] rdata[NumTargets];

  // ===========================================================================
  // Requests
  // ===========================================================================

  for (genvar k = 0; k < NumTargets; k++) begin : g_target
    assign targets[k].valid = host.valid &&
        (host.addr[RegAddrWidth-1:WindowBits] == WindowBase[k][RegAddrWidth-1:WindowBits]);
    assign targets[k].write = host.write;
    assign targets[k].addr = host.addr;
    assign targets[k].wdata = host.wdata;
    assign targets[k].wstrb = host.wstrb;

    assign ack[k] = targets[k].ack;
    assign error[k] = targets[k].ack && targets[k].error;
    assign code[k] = targets[k].ack ? targets[k].error_code : '0;
    assign rdata[k] = targets[k].ack ? targets[k].rdata : '0;
  end

  // ===========================================================================
  // Responses
  // ===========================================================================

  // Every field is gated by its own ack, so a target may leave its outputs
  // undefined between responses.
  always_comb begin
    logic [CodeWidth-1:0] code_any;

    code_any   = '0;
    host.rdata = '0;
    for (int k = 0; k < NumTargets; k++) begin
      code_any   = code_any | code[k];
      host.rdata = host.rdata | rdata[k];
    end
    host.ack        = |ack;
    host.error      = |error;
    host.error_code = err_code_e'(code_any);
  end

endmodule
