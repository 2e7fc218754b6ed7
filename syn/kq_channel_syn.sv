// =============================================================================
// kq_channel_syn.sv : channel with flat ports for synthesis
// =============================================================================

module kq_channel_syn
  import kq_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [ChannelIdWidth-1:0] channel_index,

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

    // program memory port
    input  logic                        prog_valid,
    input  logic                        prog_write,
    input  logic                        prog_rmw,
    input  logic [MemLineAddrWidth-1:0] prog_line,
    input  logic [       LineWidth-1:0] prog_wdata,
    output logic                        prog_rsp_valid,
    output logic                        prog_rsp_error,
    output logic                        prog_rsp_reset,
    output logic [       LineWidth-1:0] prog_rsp_rdata,

    // envelope copy and descriptors
    input  logic                        env_valid,
    input  logic                        env_write,
    input  logic                        env_rmw,
    input  logic [MemLineAddrWidth-1:0] env_line,
    input  logic [       LineWidth-1:0] env_wdata,
    output logic                        env_rsp_valid,
    output logic                        env_rsp_error,
    output logic                        env_rsp_reset,
    output logic [       LineWidth-1:0] env_rsp_rdata,
    input  logic                        env_locked,
    input  logic [      EnvIdWidth-1:0] env_count,

    // run control
    input  logic      start_prime,
    input  logic      start_go,
    input  logic      start_frames_clear,
    input  logic      start_stop,
    output ch_state_e start_state,

    // triggers
    input  logic [NumTriggers-1:0] trig_edge_seen,
    input  logic [NumTriggers-1:0] trig_broken,
    output logic [NumTriggers-1:0] trig_waiting,

    // barrier
    output logic                    bar_arrive,
    output logic [ NumChannels-1:0] bar_mask,
    output logic [TimeoutWidth-1:0] bar_timeout,
    output logic                    bar_failed,
    input  logic                    bar_release_go,
    input  logic                    bar_timed_out,
    input  logic                    bar_member_failed,

    // readout requests
    output logic                      rdo_announce,
    output logic                      rdo_input_sel,
    output logic [ResultBitWidth-1:0] rdo_result_bit,
    output logic [  DiscSetWidth-1:0] rdo_disc_set,
    output logic [   WindowWidth-1:0] rdo_window,
    output logic                      rdo_cut,

    // outcome register view
    input logic [NumResultBits-1:0] outcome_value,
    input logic [NumResultBits-1:0] outcome_valid,
    input logic [NumResultBits-1:0] outcome_invalid,
    input logic [NumResultBits-1:0] outcome_pending,
    input logic [NumResultBits-1:0] outcome_default_value,
    input logic [NumResultBits-1:0] outcome_delivered,

    // error events
    output logic                           err_valid,
    output err_code_e                      err_code,
    output logic      [ErrDetailWidth-1:0] err_detail,

    // converters
    output logic [Lanes-1:0][SampleWidth-1:0] dac_i_o,
    output logic [Lanes-1:0][SampleWidth-1:0] dac_q_o
);

  kq_reg_if regs ();
  kq_mem_if prog_mem ();
  kq_mem_if env_mem ();
  kq_env_share_if env_share ();
  kq_start_if start ();
  kq_trig_if trig ();
  kq_bar_if bar ();
  kq_rdo_if rdo ();
  kq_outcome_if outcome ();
  kq_err_if err ();

  // ===========================================================================
  // Port to interface mapping
  // ===========================================================================

  assign regs.valid            = regs_valid;
  assign regs.write            = regs_write;
  assign regs.addr             = regs_addr;
  assign regs.wdata            = regs_wdata;
  assign regs.wstrb            = regs_wstrb;
  assign regs_ack              = regs.ack;
  assign regs_error            = regs.error;
  assign regs_error_code       = regs.error_code;
  assign regs_rdata            = regs.rdata;

  assign prog_mem.valid        = prog_valid;
  assign prog_mem.write        = prog_write;
  assign prog_mem.rmw          = prog_rmw;
  assign prog_mem.line         = prog_line;
  assign prog_mem.wdata        = prog_wdata;
  assign prog_rsp_valid        = prog_mem.rsp_valid;
  assign prog_rsp_error        = prog_mem.rsp_error;
  assign prog_rsp_reset        = prog_mem.rsp_reset;
  assign prog_rsp_rdata        = prog_mem.rsp_rdata;

  assign env_mem.valid         = env_valid;
  assign env_mem.write         = env_write;
  assign env_mem.rmw           = env_rmw;
  assign env_mem.line          = env_line;
  assign env_mem.wdata         = env_wdata;
  assign env_rsp_valid         = env_mem.rsp_valid;
  assign env_rsp_error         = env_mem.rsp_error;
  assign env_rsp_reset         = env_mem.rsp_reset;
  assign env_rsp_rdata         = env_mem.rsp_rdata;
  assign env_share.locked      = env_locked;
  assign env_share.count       = env_count;

  assign start.prime           = start_prime;
  assign start.go              = start_go;
  assign start.frames_clear    = start_frames_clear;
  assign start.stop            = start_stop;
  assign start_state           = start.state;

  assign trig.edge_seen        = trig_edge_seen;
  assign trig.broken           = trig_broken;
  assign trig_waiting          = trig.waiting;

  assign bar_arrive            = bar.arrive;
  assign bar_mask              = bar.mask;
  assign bar_timeout           = bar.timeout;
  assign bar_failed            = bar.failed;
  assign bar.release_go        = bar_release_go;
  assign bar.timed_out         = bar_timed_out;
  assign bar.member_failed     = bar_member_failed;

  assign rdo_announce          = rdo.announce;
  assign rdo_input_sel         = rdo.input_sel;
  assign rdo_result_bit        = rdo.result_bit;
  assign rdo_disc_set          = rdo.disc_set;
  assign rdo_window            = rdo.window;
  assign rdo_cut               = rdo.cut;

  assign outcome.value         = outcome_value;
  assign outcome.valid         = outcome_valid;
  assign outcome.invalid       = outcome_invalid;
  assign outcome.pending       = outcome_pending;
  assign outcome.default_value = outcome_default_value;
  assign outcome.delivered     = outcome_delivered;

  assign err_valid             = err.valid;
  assign err_code              = err.code;
  assign err_detail            = err.detail;

  // ===========================================================================
  // Channel
  // ===========================================================================

  kq_channel u_channel (
      .clk          (clk),
      .rst_n        (rst_n),
      .channel_index(channel_index),
      .regs         (regs),
      .prog_mem     (prog_mem),
      .env_mem      (env_mem),
      .env_share    (env_share),
      .start        (start),
      .trig         (trig),
      .bar          (bar),
      .rdo          (rdo),
      .outcome      (outcome),
      .err          (err),
      .dac_i_o      (dac_i_o),
      .dac_q_o      (dac_q_o)
  );

endmodule
