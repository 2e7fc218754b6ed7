// =============================================================================
// kq_mem_if.sv : host memory bus, one line per request
// =============================================================================

interface kq_mem_if;
  import kq_pkg::*;

  // request, held for one cycle
  logic                        valid;
  logic                        write;
  logic                        rmw;
  logic [MemLineAddrWidth-1:0] line;
  logic [       LineWidth-1:0] wdata;

  // response, exactly MemRspLatency cycles after the request
  logic                        rsp_valid;
  logic                        rsp_error;
  // Set with rsp_error when the target is held in a soft reset. Waived because
  // only the memory port reads it, so a bench of a single target does not.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        rsp_reset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       LineWidth-1:0] rsp_rdata;

  modport master(
      output valid,
      output write,
      output rmw,
      output line,
      output wdata,
      input rsp_valid,
      input rsp_error,
      input rsp_reset,
      input rsp_rdata
  );
  modport slave(
      input valid,
      input write,
      input rmw,
      input line,
      input wdata,
      output rsp_valid,
      output rsp_error,
      output rsp_reset,
      output rsp_rdata
  );
  modport monitor(
      input valid,
      input write,
      input rmw,
      input line,
      input wdata,
      input rsp_valid,
      input rsp_error,
      input rsp_reset,
      input rsp_rdata
  );
endinterface
