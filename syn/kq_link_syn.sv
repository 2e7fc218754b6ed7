// =============================================================================
// kq_link_syn.sv : link unit with flat ports for synthesis
// =============================================================================

module kq_link_syn
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // UP port
    output logic [     LinkWordWidth-1:0] link_up_tx_o,
    input  logic [     LinkWordWidth-1:0] link_up_rx_i,
    input  logic                          link_up_rx_valid_i,
    input  logic [LinkRxLatencyWidth-1:0] link_up_rx_latency_i,

    // DOWN port
    output logic [     LinkWordWidth-1:0] link_down_tx_o,
    input  logic [     LinkWordWidth-1:0] link_down_rx_i,
    input  logic                          link_down_rx_valid_i,
    input  logic [LinkRxLatencyWidth-1:0] link_down_rx_latency_i,

    input time_t now,

    // register window
    input  logic                           regs_valid,
    input  logic                           regs_write,
    input  logic      [  RegAddrWidth-1:0] regs_addr,
    input  logic      [  RegDataWidth-1:0] regs_wdata,
    input  logic      [RegDataWidth/8-1:0] regs_wstrb,
    output logic                           regs_ack,
    output logic                           regs_error,
    output err_code_e                      regs_error_code,
    output logic      [  RegDataWidth-1:0] regs_rdata,

    // time base
    output logic  align_load,
    output time_t align_load_time,
    output logic  align_stop,
    input  logic  align_taken,
    input  logic  align_refused,

    // triggers
    output logic [NumTriggers-1:0] trig_fire,
    output logic                   trig_mark_broken,
    input  logic [NumTriggers-1:0] trig_pin_edge,

    // error lanes
    output logic      [NumLinkLanes-1:0]                     err_valid,
    output err_code_e [NumLinkLanes-1:0]                     err_code,
    output logic      [NumLinkLanes-1:0][ErrDetailWidth-1:0] err_detail
);

  kq_reg_if regs ();
  kq_align_if align ();
  kq_link_trig_if trig ();
  kq_err_if err[NumLinkLanes] ();

  // ===========================================================================
  // Port to interface mapping
  // ===========================================================================

  assign regs.valid       = regs_valid;
  assign regs.write       = regs_write;
  assign regs.addr        = regs_addr;
  assign regs.wdata       = regs_wdata;
  assign regs.wstrb       = regs_wstrb;
  assign regs_ack         = regs.ack;
  assign regs_error       = regs.error;
  assign regs_error_code  = regs.error_code;
  assign regs_rdata       = regs.rdata;

  assign align_load       = align.load;
  assign align_load_time  = align.load_time;
  assign align_stop       = align.stop;
  assign align.taken      = align_taken;
  assign align.refused    = align_refused;

  assign trig_fire        = trig.fire;
  assign trig_mark_broken = trig.mark_broken;
  assign trig.pin_edge    = trig_pin_edge;

  for (genvar k = 0; k < NumLinkLanes; k++) begin : g_lane
    assign err_valid[k]  = err[k].valid;
    assign err_code[k]   = err[k].code;
    assign err_detail[k] = err[k].detail;
  end

  // ===========================================================================
  // Link unit
  // ===========================================================================

  kq_link u_link (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .link_up_tx_o          (link_up_tx_o),
      .link_up_rx_i          (link_up_rx_i),
      .link_up_rx_valid_i    (link_up_rx_valid_i),
      .link_up_rx_latency_i  (link_up_rx_latency_i),
      .link_down_tx_o        (link_down_tx_o),
      .link_down_rx_i        (link_down_rx_i),
      .link_down_rx_valid_i  (link_down_rx_valid_i),
      .link_down_rx_latency_i(link_down_rx_latency_i),
      .now                   (now),
      .regs                  (regs),
      .align                 (align),
      .trig                  (trig),
      .err                   (err)
  );

endmodule
