// =============================================================================
// kq_window_if.sv : accepted readout windows for one input
// =============================================================================

interface kq_window_if;
  import kq_pkg::*;

  // accepted RDO, in its start cycle
  logic                      start;
  logic [ResultBitWidth-1:0] result_bit;
  logic [  DiscSetWidth-1:0] disc_set;
  logic [   WindowWidth-1:0] window;
  logic [      TagWidth-1:0] tag;

  // input state, from the demodulator
  logic                      busy_next;
  logic                      update_mode;
  logic                      in_reset;

  modport meas(
      output start,
      output result_bit,
      output disc_set,
      output window,
      output tag,
      input busy_next,
      input update_mode,
      input in_reset
  );
  modport demod(
      input start,
      input result_bit,
      input disc_set,
      input window,
      input tag,
      output busy_next,
      output update_mode,
      output in_reset
  );
  modport monitor(input start, input result_bit, input tag);
endinterface
