// =============================================================================
// kq_trig_if.sv : filtered trigger edges for one channel
// =============================================================================

interface kq_trig_if;
  import kq_pkg::*;

  logic [NumTriggers-1:0] edge_seen;
  logic [NumTriggers-1:0] broken;
  logic [NumTriggers-1:0] waiting;

  modport trigger(output edge_seen, output broken, input waiting);
  modport channel(input edge_seen, input broken, output waiting);
endinterface
