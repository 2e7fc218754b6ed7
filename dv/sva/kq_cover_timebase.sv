// =============================================================================
// kq_cover_timebase.sv : link loads, START_ALIGN refusals and link stop
// =============================================================================

module kq_cover_timebase
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic load,
    input logic load_take,
    input logic load_taken,
    input logic start_request,
    input logic command_valid,
    input logic link_stop,
    input logic busy
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Time-base load
  // ===========================================================================

  c_load_taken :
  cover property (load && load_take);
  c_load_refused :
  cover property (load && !load_take);

  // ===========================================================================
  // START around a taken load
  // ===========================================================================

  c_start_before_load :
  cover property (command_valid && load_take);
  c_start_in_load :
  cover property (command_valid && load_taken);
  c_start_after_load :
  cover property (start_request && load_taken);

  // ===========================================================================
  // Link stop
  // ===========================================================================

  c_link_stop_busy :
  cover property (link_stop && busy);

endmodule

bind kq_timebase kq_cover_timebase u_kq_cover_timebase (
    .clk          (clk),
    .rst_n        (rst_n),
    .load         (align.load),
    .load_take    (load_take),
    .load_taken   (align.taken),
    .start_request(start_request),
    .command_valid(command_valid),
    .link_stop    (align.stop),
    .busy         (|busy)
);
