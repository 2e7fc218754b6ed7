// =============================================================================
// kq_instr_if.sv : decoded instructions, decode to issue
// =============================================================================

interface kq_instr_if;
  import kq_pkg::*;

  logic   valid;
  logic   ready;
  instr_t instr;

  // refetch from address 0, issue to fetch
  logic   restart;
  logic   swap;
  logic   swap_ready;
  logic   busy;

  modport source(
      output valid,
      output instr,
      input ready,
      input restart,
      input swap,
      output swap_ready,
      input busy
  );
  modport sink(
      input valid,
      input instr,
      output ready,
      output restart,
      output swap,
      input swap_ready,
      output busy
  );
  modport monitor(
      input valid,
      input instr,
      input ready,
      input restart,
      input swap,
      input swap_ready,
      input busy
  );
endinterface
