// =============================================================================
// kq_align_if.sv : time-base load and channel stop from the link
// =============================================================================

interface kq_align_if;
  import kq_pkg::*;

  // link to time base
  logic  load;
  time_t load_time;
  logic  stop;

  // time base to link
  logic  taken;
  logic  refused;

  modport link(output load, output load_time, output stop, input taken, input refused);
  modport timebase(input load, input load_time, input stop, output taken, output refused);
endinterface
