// =============================================================================
// kq_host_regs_chk.sv : bound assertions for kq_host_regs
// =============================================================================

module kq_host_regs_chk
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [  RegAddrWidth-1:0] s_axil_awaddr,
    input logic                      s_axil_awvalid,
    input logic                      s_axil_awready,
    input logic [  RegDataWidth-1:0] s_axil_wdata,
    input logic [RegDataWidth/8-1:0] s_axil_wstrb,
    input logic                      s_axil_wvalid,
    input logic                      s_axil_wready,
    input logic [               1:0] s_axil_bresp,
    input logic                      s_axil_bvalid,
    input logic                      s_axil_bready,
    input logic [  RegAddrWidth-1:0] s_axil_araddr,
    input logic                      s_axil_arvalid,
    input logic                      s_axil_arready,
    input logic [  RegDataWidth-1:0] s_axil_rdata,
    input logic [               1:0] s_axil_rresp,
    input logic                      s_axil_rvalid,
    input logic                      s_axil_rready,

    input logic bus_valid,
    input logic bus_write,
    input logic bus_ack,
    input logic bus_error,
    input logic global_ack,
    input logic err_valid
);

  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic b_fire;
  logic r_fire;
  logic write_open;
  logic read_open;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire  = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign b_fire  = s_axil_bvalid && s_axil_bready;
  assign r_fire  = s_axil_rvalid && s_axil_rready;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Reset
  // ===========================================================================

  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid)
  else $error("kq_host_regs_chk: ready or valid during reset");

  // ===========================================================================
  // Channel handshakes
  // ===========================================================================

  // The port gate of kq_top drops the valids in the first cycle in which rst_n
  // is low, and the reset reaches this unit L_RESET cycles later. A drop is
  // therefore judged that many cycles on, and the unit's own reset by then
  // excuses it.
  localparam int ResetDelay = LReset;

  a_aw_hold :
  assert property (s_axil_awvalid && !s_axil_awready ##1 !(s_axil_awvalid && $stable(
      s_axil_awaddr
  )) |-> ##ResetDelay !rst_n)
  else $error("kq_host_regs_chk: AW dropped or changed before AWREADY");

  a_w_hold :
  assert property (s_axil_wvalid && !s_axil_wready ##1 !(s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  )) |-> ##ResetDelay !rst_n)
  else $error("kq_host_regs_chk: W dropped or changed before WREADY");

  a_ar_hold :
  assert property (s_axil_arvalid && !s_axil_arready ##1 !(s_axil_arvalid && $stable(
      s_axil_araddr
  )) |-> ##ResetDelay !rst_n)
  else $error("kq_host_regs_chk: AR dropped or changed before ARREADY");

  a_b_hold :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("kq_host_regs_chk: B dropped or changed before BREADY");

  a_r_hold :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else $error("kq_host_regs_chk: R dropped or changed before RREADY");

  a_ready_pair :
  assert property (s_axil_awready == s_axil_wready && !(s_axil_arready && s_axil_awready))
  else $error("kq_host_regs_chk: AWREADY and WREADY differ, or ARREADY with AWREADY");

  // The readies rise for valids seen in the cycle before, which the master
  // holds, so they are judged like a dropped valid.
  a_write_together :
  assert property (s_axil_awready && !(s_axil_awvalid && s_axil_wvalid) |-> ##ResetDelay !rst_n)
  else $error("kq_host_regs_chk: AW and W not accepted together");

  a_read_valid :
  assert property (s_axil_arready && !s_axil_arvalid |-> ##ResetDelay !rst_n)
  else $error("kq_host_regs_chk: ARREADY without ARVALID");

  // ===========================================================================
  // One access at a time
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open <= 1'b0;
      read_open  <= 1'b0;
    end else begin
      if (aw_fire) begin
        write_open <= 1'b1;
      end else if (b_fire) begin
        write_open <= 1'b0;
      end
      if (ar_fire) begin
        read_open <= 1'b1;
      end else if (r_fire) begin
        read_open <= 1'b0;
      end
    end
  end

  a_single_access :
  assert property ((aw_fire || ar_fire) |-> !write_open && !read_open)
  else $error("kq_host_regs_chk: access accepted before the previous response was taken");

  a_b_expected :
  assert property (s_axil_bvalid |-> write_open)
  else $error("kq_host_regs_chk: B without an accepted write");

  a_r_expected :
  assert property (s_axil_rvalid |-> read_open)
  else $error("kq_host_regs_chk: R without an accepted read");

  a_w_with_aw :
  assert property (w_fire == aw_fire)
  else $error("kq_host_regs_chk: W accepted apart from AW");

  // ===========================================================================
  // Register bus and response timing
  // ===========================================================================

  // Past cycles are kept in flops rather than taken with $past, which gave
  // wrong values in this Verilator release when one signal was delayed by
  // several amounts.
  logic [2:0] accept_history;
  logic       request_last;
  logic       response_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_history <= '0;
      request_last   <= 1'b0;
      response_last  <= 1'b0;
    end else begin
      accept_history <= {accept_history[1:0], aw_fire || ar_fire};
      request_last   <= bus_valid;
      response_last  <= s_axil_bvalid || s_axil_rvalid;
    end
  end

  a_request_time :
  assert property (bus_valid |-> accept_history[0])
  else $error("kq_host_regs_chk: register request not in the cycle after the accept");

  a_request_single :
  assert property (bus_valid |-> !request_last)
  else $error("kq_host_regs_chk: register request held for more than one cycle");

  a_ack_time :
  assert property (bus_ack |-> request_last)
  else $error("kq_host_regs_chk: register ack without a request in the previous cycle");

  a_ack_single :
  assert property (!(bus_ack && global_ack))
  else $error("kq_host_regs_chk: global block and a target both answered");

  a_response_time :
  assert property ((s_axil_bvalid || s_axil_rvalid) && !response_last |-> accept_history[2])
  else $error("kq_host_regs_chk: response not three cycles after the accept");

  a_error_time :
  assert property (err_valid |-> accept_history[1])
  else $error("kq_host_regs_chk: error event not two cycles after the accept");

  // ===========================================================================
  // Read responses
  // ===========================================================================

  a_target_refuses_writes :
  assert property (bus_ack && bus_error |-> bus_write)
  else $error("kq_host_regs_chk: register target refused a read");

  a_read_not_slverr :
  assert property (s_axil_rvalid |-> s_axil_rresp != 2'b10)
  else $error("kq_host_regs_chk: read answered with SLVERR");

endmodule

bind kq_host_regs kq_host_regs_chk u_kq_host_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .bus_valid     (bus_valid_q),
    .bus_write     (access_write),
    .bus_ack       (bus_ack),
    .bus_error     (bus_error),
    .global_ack    (global_ack),
    .err_valid     (err.valid)
);
