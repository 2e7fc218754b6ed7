// =============================================================================
// kq_rdo_if.sv : readout announcements from one channel
// =============================================================================

interface kq_rdo_if;
  import kq_pkg::*;

  // announcement from a flop, LAnn cycles before the RDO start
  logic                      announce;
  logic                      input_sel;
  logic [ResultBitWidth-1:0] result_bit;
  logic [  DiscSetWidth-1:0] disc_set;
  logic [   WindowWidth-1:0] window;

  // from a flop, in the cycle after the channel halts or stops
  logic                      cut;

  modport source(
      output announce,
      output input_sel,
      output result_bit,
      output disc_set,
      output window,
      output cut
  );
  modport sink(
      input announce,
      input input_sel,
      input result_bit,
      input disc_set,
      input window,
      input cut
  );
endinterface
