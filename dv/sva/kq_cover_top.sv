// =============================================================================
// kq_cover_top.sv : AXI response and capture backpressure cover points
// =============================================================================

module kq_cover_top (
    input logic clk,
    input logic rst_n,

    input logic [1:0] s_axil_bresp,
    input logic       s_axil_bvalid,
    input logic       s_axil_bready,
    input logic [1:0] s_axil_rresp,
    input logic       s_axil_rvalid,
    input logic       s_axil_rready,

    input logic [1:0] s_axi_bresp,
    input logic       s_axi_bvalid,
    input logic       s_axi_bready,
    input logic [1:0] s_axi_rresp,
    input logic       s_axi_rvalid,
    input logic       s_axi_rready,

    input logic [1:0] m_axi_bresp,
    input logic       m_axi_bvalid,
    input logic       m_axi_bready,
    input logic       m_axi_wvalid,
    input logic       m_axi_wready
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  logic axil_b;
  logic axil_r;
  logic axi_b;
  logic axi_r;
  logic cap_b;

  assign axil_b = s_axil_bvalid && s_axil_bready;
  assign axil_r = s_axil_rvalid && s_axil_rready;
  assign axi_b  = s_axi_bvalid && s_axi_bready;
  assign axi_r  = s_axi_rvalid && s_axi_rready;
  assign cap_b  = m_axi_bvalid && m_axi_bready;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Register port
  // ===========================================================================

  c_axil_b_okay :
  cover property (axil_b && s_axil_bresp == RespOkay);
  c_axil_b_slverr :
  cover property (axil_b && s_axil_bresp == RespSlvErr);
  c_axil_b_decerr :
  cover property (axil_b && s_axil_bresp == RespDecErr);
  c_axil_r_okay :
  cover property (axil_r && s_axil_rresp == RespOkay);
  c_axil_r_decerr :
  cover property (axil_r && s_axil_rresp == RespDecErr);

  // ===========================================================================
  // Memory port
  // ===========================================================================

  c_axi_b_okay :
  cover property (axi_b && s_axi_bresp == RespOkay);
  c_axi_b_slverr :
  cover property (axi_b && s_axi_bresp == RespSlvErr);
  c_axi_b_decerr :
  cover property (axi_b && s_axi_bresp == RespDecErr);
  c_axi_r_okay :
  cover property (axi_r && s_axi_rresp == RespOkay);
  c_axi_r_slverr :
  cover property (axi_r && s_axi_rresp == RespSlvErr);
  c_axi_r_decerr :
  cover property (axi_r && s_axi_rresp == RespDecErr);

  // ===========================================================================
  // Capture master
  // ===========================================================================

  c_cap_b_okay :
  cover property (cap_b && m_axi_bresp == RespOkay);
  c_cap_b_slverr :
  cover property (cap_b && m_axi_bresp == RespSlvErr);
  c_cap_b_decerr :
  cover property (cap_b && m_axi_bresp == RespDecErr);
  c_cap_w_stall :
  cover property (m_axi_wvalid && !m_axi_wready);

endmodule

bind kq_top kq_cover_top u_kq_cover_top (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axil_bresp (s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_rresp (s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_rresp  (s_axi_rresp),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready)
);
