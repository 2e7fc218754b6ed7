// =============================================================================
// kq_rdo_if.sv : readout requests from one channel
// =============================================================================

interface kq_rdo_if;
  import kq_pkg::*;

  // announce, one cycle before the RDO start
  logic                      announce;
  logic                      input_sel;
  logic [ResultBitWidth-1:0] result_bit;
  logic [  DiscSetWidth-1:0] disc_set;
  logic [   WindowWidth-1:0] window;

  // start cycle
  logic                      start;

  modport source(
      output announce,
      output input_sel,
      output result_bit,
      output disc_set,
      output window,
      output start
  );
  modport sink(
      input announce,
      input input_sel,
      input result_bit,
      input disc_set,
      input window,
      input start
  );
endinterface
