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

  // ends the scheduled or open window, as a readout reset does
  logic                      cut;

  // an accepted RDO between its arbitration and its start cycle
  logic                      committed;

  // input state, from the demodulator
  logic                      busy_ahead;
  logic                      update_mode;
  logic                      in_reset;

  modport meas(
      output start,
      output result_bit,
      output disc_set,
      output window,
      output tag,
      output cut,
      output committed,
      input busy_ahead,
      input update_mode,
      input in_reset
  );
  modport demod(
      input start,
      input result_bit,
      input disc_set,
      input window,
      input tag,
      input cut,
      input committed,
      output busy_ahead,
      output update_mode,
      output in_reset
  );
  modport monitor(input start, input result_bit, input tag);
endinterface
