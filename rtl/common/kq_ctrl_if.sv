// =============================================================================
// kq_ctrl_if.sv : per-cycle channel control word
// =============================================================================

interface kq_ctrl_if;
  import kq_pkg::*;

  ctrl_t ctrl;

  modport source(output ctrl);
  modport sink(input ctrl);
endinterface
