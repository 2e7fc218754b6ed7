// =============================================================================
// kq_run_if.sv : channel state summary for other units
// =============================================================================

interface kq_run_if;
  import kq_pkg::*;

  logic [NumChannels-1:0] busy;
  logic [NumChannels-1:0] halted;
  logic [NumChannels-1:0] done;
  logic [NumChannels-1:0] stopped;

  modport timebase(output busy, output halted, output done, output stopped);
  modport monitor(input busy, input halted, input done, input stopped);
endinterface
