// =============================================================================
// kq_chain_top.sv : chain of chips joined by their links
// =============================================================================

module kq_chain_top
  import kq_pkg::*;
#(
    parameter int NumChips = 3
) (
    input logic                clk,
    input logic [NumChips-1:0] rst_n,

    // host registers
    input  logic [NumChips-1:0][  RegAddrWidth-1:0] s_axil_awaddr,
    input  logic [NumChips-1:0]                     s_axil_awvalid,
    output logic [NumChips-1:0]                     s_axil_awready,
    input  logic [NumChips-1:0][  RegDataWidth-1:0] s_axil_wdata,
    input  logic [NumChips-1:0][RegDataWidth/8-1:0] s_axil_wstrb,
    input  logic [NumChips-1:0]                     s_axil_wvalid,
    output logic [NumChips-1:0]                     s_axil_wready,
    output logic [NumChips-1:0][               1:0] s_axil_bresp,
    output logic [NumChips-1:0]                     s_axil_bvalid,
    input  logic [NumChips-1:0]                     s_axil_bready,
    input  logic [NumChips-1:0][  RegAddrWidth-1:0] s_axil_araddr,
    input  logic [NumChips-1:0]                     s_axil_arvalid,
    output logic [NumChips-1:0]                     s_axil_arready,
    output logic [NumChips-1:0][  RegDataWidth-1:0] s_axil_rdata,
    output logic [NumChips-1:0][               1:0] s_axil_rresp,
    output logic [NumChips-1:0]                     s_axil_rvalid,
    input  logic [NumChips-1:0]                     s_axil_rready,

    // memory port, writes and the read handshake outputs
    input  logic [NumChips-1:0][  MemAddrWidth-1:0] s_axi_awaddr,
    input  logic [NumChips-1:0]                     s_axi_awvalid,
    output logic [NumChips-1:0]                     s_axi_awready,
    input  logic [NumChips-1:0][  MemDataWidth-1:0] s_axi_wdata,
    input  logic [NumChips-1:0][MemDataWidth/8-1:0] s_axi_wstrb,
    input  logic [NumChips-1:0]                     s_axi_wvalid,
    output logic [NumChips-1:0]                     s_axi_wready,
    output logic [NumChips-1:0][               1:0] s_axi_bresp,
    output logic [NumChips-1:0]                     s_axi_bvalid,
    output logic [NumChips-1:0]                     s_axi_arready,
    output logic [NumChips-1:0]                     s_axi_rvalid,

    // capture master, handshake outputs only
    output logic [NumChips-1:0] m_axi_awvalid,
    output logic [NumChips-1:0] m_axi_wvalid,
    output logic [NumChips-1:0] m_axi_bready,

    // links
    output logic [NumChips-1:0][     LinkWordWidth-1:0] link_up_tx_o,
    input  logic [NumChips-1:0][     LinkWordWidth-1:0] link_up_rx_i,
    input  logic [NumChips-1:0]                         link_up_rx_valid_i,
    input  logic [NumChips-1:0][LinkRxLatencyWidth-1:0] link_up_rx_latency_i,
    output logic [NumChips-1:0][     LinkWordWidth-1:0] link_down_tx_o,
    input  logic [NumChips-1:0][     LinkWordWidth-1:0] link_down_rx_i,
    input  logic [NumChips-1:0]                         link_down_rx_valid_i,
    input  logic [NumChips-1:0][LinkRxLatencyWidth-1:0] link_down_rx_latency_i,

    // converters, triggers, time
    output logic  [NumChips-1:0][NumChannels-1:0][Lanes-1:0][SampleWidth-1:0] dac_i_o,
    output logic  [NumChips-1:0][NumChannels-1:0][Lanes-1:0][SampleWidth-1:0] dac_q_o,
    input  logic  [NumChips-1:0][NumTriggers-1:0]                             trig_i,
    output logic  [NumChips-1:0]                                              irq_o,
    output time_t [NumChips-1:0]                                              now_o
);

  for (genvar chip = 0; chip < NumChips; chip++) begin : g_chip
    logic [NumInputs-1:0][AdcLanes-1:0][SampleWidth-1:0] adc_idle;
    logic [AxiIdWidth-1:0] bid_unused;
    logic [AxiIdWidth-1:0] rid_unused;
    logic [MemDataWidth-1:0] rdata_unused;
    logic [1:0] rresp_unused;
    logic rlast_unused;
    logic [AxiIdWidth-1:0] cap_awid_unused;
    logic [CapAddrWidth-1:0] cap_awaddr_unused;
    logic [7:0] cap_awlen_unused;
    logic [2:0] cap_awsize_unused;
    logic [1:0] cap_awburst_unused;
    logic [3:0] cap_awcache_unused;
    logic [2:0] cap_awprot_unused;
    logic [CapDataWidth-1:0] cap_wdata_unused;
    logic [CapDataWidth/8-1:0] cap_wstrb_unused;
    logic cap_wlast_unused;

    assign adc_idle = '0;

    kq_top u_chip (
        .clk                   (clk),
        .rst_n                 (rst_n[chip]),
        .s_axil_awaddr         (s_axil_awaddr[chip]),
        .s_axil_awvalid        (s_axil_awvalid[chip]),
        .s_axil_awready        (s_axil_awready[chip]),
        .s_axil_wdata          (s_axil_wdata[chip]),
        .s_axil_wstrb          (s_axil_wstrb[chip]),
        .s_axil_wvalid         (s_axil_wvalid[chip]),
        .s_axil_wready         (s_axil_wready[chip]),
        .s_axil_bresp          (s_axil_bresp[chip]),
        .s_axil_bvalid         (s_axil_bvalid[chip]),
        .s_axil_bready         (s_axil_bready[chip]),
        .s_axil_araddr         (s_axil_araddr[chip]),
        .s_axil_arvalid        (s_axil_arvalid[chip]),
        .s_axil_arready        (s_axil_arready[chip]),
        .s_axil_rdata          (s_axil_rdata[chip]),
        .s_axil_rresp          (s_axil_rresp[chip]),
        .s_axil_rvalid         (s_axil_rvalid[chip]),
        .s_axil_rready         (s_axil_rready[chip]),
        .s_axi_awid            ('0),
        .s_axi_awaddr          (s_axi_awaddr[chip]),
        .s_axi_awlen           (8'd0),
        .s_axi_awsize          (3'd3),
        .s_axi_awburst         (2'd1),
        .s_axi_awvalid         (s_axi_awvalid[chip]),
        .s_axi_awready         (s_axi_awready[chip]),
        .s_axi_wdata           (s_axi_wdata[chip]),
        .s_axi_wstrb           (s_axi_wstrb[chip]),
        .s_axi_wlast           (1'b1),
        .s_axi_wvalid          (s_axi_wvalid[chip]),
        .s_axi_wready          (s_axi_wready[chip]),
        .s_axi_bid             (bid_unused),
        .s_axi_bresp           (s_axi_bresp[chip]),
        .s_axi_bvalid          (s_axi_bvalid[chip]),
        .s_axi_bready          (1'b1),
        .s_axi_arid            ('0),
        .s_axi_araddr          ('0),
        .s_axi_arlen           (8'd0),
        .s_axi_arsize          (3'd3),
        .s_axi_arburst         (2'd1),
        .s_axi_arvalid         (1'b0),
        .s_axi_arready         (s_axi_arready[chip]),
        .s_axi_rid             (rid_unused),
        .s_axi_rdata           (rdata_unused),
        .s_axi_rresp           (rresp_unused),
        .s_axi_rlast           (rlast_unused),
        .s_axi_rvalid          (s_axi_rvalid[chip]),
        .s_axi_rready          (1'b1),
        .m_axi_awid            (cap_awid_unused),
        .m_axi_awaddr          (cap_awaddr_unused),
        .m_axi_awlen           (cap_awlen_unused),
        .m_axi_awsize          (cap_awsize_unused),
        .m_axi_awburst         (cap_awburst_unused),
        .m_axi_awcache         (cap_awcache_unused),
        .m_axi_awprot          (cap_awprot_unused),
        .m_axi_awvalid         (m_axi_awvalid[chip]),
        .m_axi_awready         (1'b0),
        .m_axi_wdata           (cap_wdata_unused),
        .m_axi_wstrb           (cap_wstrb_unused),
        .m_axi_wlast           (cap_wlast_unused),
        .m_axi_wvalid          (m_axi_wvalid[chip]),
        .m_axi_wready          (1'b0),
        .m_axi_bid             ('0),
        .m_axi_bresp           (2'd0),
        .m_axi_bvalid          (1'b0),
        .m_axi_bready          (m_axi_bready[chip]),
        .dac_i_o               (dac_i_o[chip]),
        .dac_q_o               (dac_q_o[chip]),
        .adc_data_i            (adc_idle),
        .adc_oor_i             ('0),
        .trig_i                (trig_i[chip]),
        .irq_o                 (irq_o[chip]),
        .link_up_tx_o          (link_up_tx_o[chip]),
        .link_up_rx_i          (link_up_rx_i[chip]),
        .link_up_rx_valid_i    (link_up_rx_valid_i[chip]),
        .link_up_rx_latency_i  (link_up_rx_latency_i[chip]),
        .link_down_tx_o        (link_down_tx_o[chip]),
        .link_down_rx_i        (link_down_rx_i[chip]),
        .link_down_rx_valid_i  (link_down_rx_valid_i[chip]),
        .link_down_rx_latency_i(link_down_rx_latency_i[chip])
    );

    // The time base register is read across the hierarchy, because the
    // chips have no port that shows it in every cycle.
    assign now_o[chip] = u_chip.u_timebase.now;
  end

endmodule
