// =============================================================================
// kq_cover_nco.sv : frequency change on a wrapping frame
// =============================================================================

module kq_cover_nco
  import kq_pkg::*;
#(
    parameter int AdvanceShift = 6
) (
    input logic clk,
    input logic rst_n,

    input logic                  on,
    input logic                  freq_upd,
    input logic [PhaseWidth-1:0] acc_start,
    input logic [ FreqWidth-1:0] freq_now
);

  logic [PhaseWidth:0] advanced;
  logic                wraps;
  logic                on_last;

  assign advanced = {1'b0, acc_start} + {1'b0, PhaseWidth'(freq_now) << AdvanceShift};
  assign wraps    = advanced[PhaseWidth];

  always_ff @(posedge clk) begin
    on_last <= rst_n && on;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The frame of the new frequency carries out of its accumulator in the
  // cycle of the change while the previous pulse is still playing.
  c_freq_change_wrap :
  cover property (on_last && on && freq_upd && wraps);

endmodule

bind kq_nco kq_cover_nco #(
    .AdvanceShift(AdvanceShift)
) u_kq_cover_nco (
    .clk      (clk),
    .rst_n    (rst_n),
    .on       (ctrl.ctrl.on),
    .freq_upd (ctrl.ctrl.freq_upd),
    .acc_start(acc_start[ctrl.ctrl.frame]),
    .freq_now (freq_now[ctrl.ctrl.frame])
);
