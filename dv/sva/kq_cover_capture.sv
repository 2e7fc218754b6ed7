// =============================================================================
// kq_cover_capture.sv : capture reset cover point
// =============================================================================

module kq_cover_capture (
    input logic clk,
    input logic rst_n,

    input logic capture_reset,
    input logic busy
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Capture reset
  // ===========================================================================

  c_reset_busy :
  cover property (capture_reset && busy);

endmodule

// Busy here is the idle term of the status without the reset itself.
bind kq_capture kq_cover_capture u_kq_cover_capture (
    .clk          (clk),
    .rst_n        (rst_n),
    .capture_reset(capture_reset),
    .busy         (!engine_idle || alloc_ptr != read_ptr || writing || queued || raw_open != '0)
);
