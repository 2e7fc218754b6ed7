// =============================================================================
// kq_host_regs_formal.sv : read response proof of kq_host_regs
// =============================================================================

module kq_host_regs_formal
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [  RegAddrWidth-1:0] awaddr,
    input logic                      awvalid,
    input logic [  RegDataWidth-1:0] wdata,
    input logic [RegDataWidth/8-1:0] wstrb,
    input logic                      wvalid,
    input logic                      bready,
    input logic [  RegAddrWidth-1:0] araddr,
    input logic                      arvalid,
    input logic                      rready,

    input logic                         bus_ack,
    input logic                         bus_error,
    input err_code_e                    bus_error_code,
    input logic      [RegDataWidth-1:0] bus_rdata
);

  localparam logic [1:0] RespSlvErr = 2'b10;

  logic                    awready;
  logic                    wready;
  logic [             1:0] bresp;
  logic                    bvalid;
  logic                    arready;
  logic [RegDataWidth-1:0] rdata;
  logic [             1:0] rresp;
  logic                    rvalid;

  kq_reg_if bus ();
  kq_err_if err ();

  assign bus.ack        = bus_ack;
  assign bus.error      = bus_error;
  assign bus.error_code = bus_error_code;
  assign bus.rdata      = bus_rdata;

  kq_host_regs u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (awaddr),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_araddr (araddr),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .bus           (bus),
      .err           (err)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The targets answer freely, a refused read included, so the proof does
  // not rest on their write-only refusals.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!(rvalid && rresp == RespSlvErr));
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (rvalid && rresp == 2'b00 && rdata != '0);
      cover (rvalid && rresp == 2'b11);
      cover (bvalid && bresp == RespSlvErr && wstrb == '1);
    end
  end

  // reset in the first cycle
  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    if (!past_valid) begin
      assume (!rst_n);
    end
  end

endmodule
