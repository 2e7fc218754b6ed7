// =============================================================================
// kq_link_trig_if.sv : trigger edges between the link and the triggers
// =============================================================================

interface kq_link_trig_if;
  import kq_pkg::*;

  // link to triggers
  logic [NumTriggers-1:0] fire;
  logic                   mark_broken;

  // triggers to link
  logic [NumTriggers-1:0] pin_edge;

  modport link(output fire, output mark_broken, input pin_edge);
  modport trigger(input fire, input mark_broken, output pin_edge);
endinterface
