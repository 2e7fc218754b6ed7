// =============================================================================
// kq_reg_if.sv : internal register bus
// =============================================================================

interface kq_reg_if;
  import kq_pkg::*;

  // request, held for one cycle
  logic                      valid;
  logic                      write;
  logic [  RegAddrWidth-1:0] addr;
  logic [  RegDataWidth-1:0] wdata;
  logic [RegDataWidth/8-1:0] wstrb;

  // response, exactly one cycle after the request
  logic                      ack;
  logic                      error;
  err_code_e                 error_code;
  logic [  RegDataWidth-1:0] rdata;

  modport master(
      output valid,
      output write,
      output addr,
      output wdata,
      output wstrb,
      input ack,
      input error,
      input error_code,
      input rdata
  );
  modport slave(
      input valid,
      input write,
      input addr,
      input wdata,
      input wstrb,
      output ack,
      output error,
      output error_code,
      output rdata
  );
  modport monitor(
      input valid,
      input write,
      input addr,
      input wdata,
      input wstrb,
      input ack,
      input error,
      input error_code,
      input rdata
  );
endinterface
