// =============================================================================
// kq_start_if.sv : run control of one channel
// =============================================================================

interface kq_start_if;
  import kq_pkg::*;

  // time base to channel
  logic      prime;
  logic      go;
  logic      frames_clear;
  logic      stop;

  // channel to time base
  ch_state_e state;

  modport timebase(output prime, output go, output frames_clear, output stop, input state);
  modport channel(input prime, input go, input frames_clear, input stop, output state);
endinterface
