// =============================================================================
// kq_gate_full_tb.sv : pulse on all eight channels
// =============================================================================

`timescale 1ps / 1ps

module kq_gate_full_tb;

  localparam int HalfLow = 1562;
  localparam int HalfHigh = 1563;
  localparam int Settle = 100;

  localparam int NumChannels = 8;
  localparam int Lanes = 4;
  localparam int SampleWidth = 16;
  localparam int DacWidth = NumChannels * Lanes * SampleWidth;
  localparam int ChannelWidth = Lanes * SampleWidth;

  localparam int LStart = 15;
  localparam int LOut = 19;
  localparam int LDrain = 84;
  localparam int PulseCycles = 12;
  localparam int WatchCycles = LStart + LOut + PulseCycles + 40;
  localparam int Timeout = 2000;

  localparam logic [15:0] GlobalId = 16'h0000;
  localparam logic [15:0] StartReg = 16'h0110;
  localparam logic [15:0] ChannelStatus = 16'h1008;
  localparam logic [15:0] ChannelStride = 16'h0100;
  localparam logic [19:0] BankStride = 20'h04000;
  localparam logic [7:0] AllChannels = 8'hff;
  localparam logic [31:0] IdValue = 32'h4b51_4355;
  localparam logic [2:0] StateDone = 3'd4;

  // STA amp=20000 dur=12 on frame 0 without envelope, then END dur=9 (L_SWAP)
  localparam logic [63:0] PulseWord = 64'h1000_0000_c000_4e20;
  localparam logic [63:0] EndWord = 64'h9000_0000_9000_0000;

  // ===========================================================================
  // Ports
  // ===========================================================================

  logic                clk;
  logic                rst_n;

  logic [        15:0] s_axil_awaddr;
  logic                s_axil_awvalid;
  wire                 s_axil_awready;
  logic [        31:0] s_axil_wdata;
  logic [         3:0] s_axil_wstrb;
  logic                s_axil_wvalid;
  wire                 s_axil_wready;
  wire  [         1:0] s_axil_bresp;
  wire                 s_axil_bvalid;
  logic                s_axil_bready;
  logic [        15:0] s_axil_araddr;
  logic                s_axil_arvalid;
  wire                 s_axil_arready;
  wire  [        31:0] s_axil_rdata;
  wire  [         1:0] s_axil_rresp;
  wire                 s_axil_rvalid;
  logic                s_axil_rready;

  logic [         3:0] s_axi_awid;
  logic [        19:0] s_axi_awaddr;
  logic [         7:0] s_axi_awlen;
  logic [         2:0] s_axi_awsize;
  logic [         1:0] s_axi_awburst;
  logic                s_axi_awvalid;
  wire                 s_axi_awready;
  logic [        63:0] s_axi_wdata;
  logic [         7:0] s_axi_wstrb;
  logic                s_axi_wlast;
  logic                s_axi_wvalid;
  wire                 s_axi_wready;
  wire  [         3:0] s_axi_bid;
  wire  [         1:0] s_axi_bresp;
  wire                 s_axi_bvalid;
  logic                s_axi_bready;
  logic [         3:0] s_axi_arid;
  logic [        19:0] s_axi_araddr;
  logic [         7:0] s_axi_arlen;
  logic [         2:0] s_axi_arsize;
  logic [         1:0] s_axi_arburst;
  logic                s_axi_arvalid;
  wire                 s_axi_arready;
  wire  [         3:0] s_axi_rid;
  wire  [        63:0] s_axi_rdata;
  wire  [         1:0] s_axi_rresp;
  wire                 s_axi_rlast;
  wire                 s_axi_rvalid;
  logic                s_axi_rready;

  wire  [         3:0] m_axi_awid;
  wire  [        39:0] m_axi_awaddr;
  wire  [         7:0] m_axi_awlen;
  wire  [         2:0] m_axi_awsize;
  wire  [         1:0] m_axi_awburst;
  wire  [         3:0] m_axi_awcache;
  wire  [         2:0] m_axi_awprot;
  wire                 m_axi_awvalid;
  logic                m_axi_awready;
  wire  [       127:0] m_axi_wdata;
  wire  [        15:0] m_axi_wstrb;
  wire                 m_axi_wlast;
  wire                 m_axi_wvalid;
  logic                m_axi_wready;
  logic [         3:0] m_axi_bid;
  logic [         1:0] m_axi_bresp;
  logic                m_axi_bvalid;
  wire                 m_axi_bready;

  wire  [DacWidth-1:0] dac_i_o;
  wire  [DacWidth-1:0] dac_q_o;
  logic [        63:0] adc_data_i;
  logic [         1:0] adc_oor_i;
  logic [         3:0] trig_i;
  wire                 irq_o;

  kq_top dut (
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
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_arid    (s_axi_arid),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (s_axi_arsize),
      .s_axi_arburst (s_axi_arburst),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .dac_i_o       (dac_i_o),
      .dac_q_o       (dac_q_o),
      .adc_data_i    (adc_data_i),
      .adc_oor_i     (adc_oor_i),
      .trig_i        (trig_i),
      .irq_o         (irq_o)
  );

  // ===========================================================================
  // Clock and cycle count
  // ===========================================================================

  int cycle = 0;
  int errors = 0;

  initial begin
    clk = 1'b0;
    forever begin
      #HalfLow clk = 1'b1;
      #HalfHigh clk = 1'b0;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic step();
    @(posedge clk);
    #Settle;
  endtask

  task automatic fail(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // ===========================================================================
  // AXI4-Lite master
  // ===========================================================================

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data, output int accepted);
    int waited;
    s_axil_awaddr = addr;
    s_axil_wdata = data;
    s_axil_wstrb = 4'hf;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(s_axil_awready && s_axil_wready) && waited < Timeout);
    accepted = cycle;
    #Settle;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!s_axil_bvalid && waited < Timeout);
    if (waited >= Timeout) fail($sformatf("no write response at 0x%04h", addr));
    else if (s_axil_bresp !== 2'b00) fail($sformatf("BRESP %b at 0x%04h", s_axil_bresp, addr));
    #Settle;
    s_axil_bready = 1'b0;
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    int waited;
    s_axil_araddr = addr;
    s_axil_arvalid = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!s_axil_arready && waited < Timeout);
    #Settle;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!s_axil_rvalid && waited < Timeout);
    data = s_axil_rdata;
    if (waited >= Timeout) fail($sformatf("no read response at 0x%04h", addr));
    else if (s_axil_rresp !== 2'b00) fail($sformatf("RRESP %b at 0x%04h", s_axil_rresp, addr));
    #Settle;
    s_axil_rready = 1'b0;
  endtask

  // ===========================================================================
  // AXI4 memory port, one INCR burst
  // ===========================================================================

  task automatic mem_write(input logic [19:0] addr, input logic [63:0] first,
                           input logic [63:0] second);
    int waited;
    s_axi_awid    = 4'd1;
    s_axi_awaddr  = addr;
    s_axi_awlen   = 8'd1;
    s_axi_awsize  = 3'd3;
    s_axi_awburst = 2'b01;
    s_axi_awvalid = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!s_axi_awready && waited < Timeout);
    #Settle;
    s_axi_awvalid = 1'b0;

    for (int beat = 0; beat < 2; beat++) begin
      s_axi_wdata = (beat == 0) ? first : second;
      s_axi_wstrb = 8'hff;
      s_axi_wlast = (beat == 1);
      s_axi_wvalid = 1'b1;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!s_axi_wready && waited < Timeout);
      #Settle;
    end
    s_axi_wvalid = 1'b0;
    s_axi_wlast = 1'b0;

    s_axi_bready = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!s_axi_bvalid && waited < Timeout);
    if (waited >= Timeout) fail("no memory write response");
    else if (s_axi_bresp !== 2'b00 || s_axi_bid !== 4'd1) begin
      fail($sformatf("memory write BRESP %b BID %0d", s_axi_bresp, s_axi_bid));
    end
    #Settle;
    s_axi_bready = 1'b0;
  endtask

  // ===========================================================================
  // DAC checks
  // ===========================================================================

  function automatic logic [ChannelWidth-1:0] channel_i(input int channel);
    return dac_i_o[channel*ChannelWidth+:ChannelWidth];
  endfunction

  function automatic logic [ChannelWidth-1:0] channel_q(input int channel);
    return dac_q_o[channel*ChannelWidth+:ChannelWidth];
  endfunction

  function automatic bit all_lanes_nonzero(input logic [ChannelWidth-1:0] lanes);
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lanes[lane*SampleWidth+:SampleWidth] === '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic watch_pulse(input int accepted);
    int first_active[NumChannels];
    int last_active[NumChannels];
    int first_expected;
    int last_expected;

    for (int channel = 0; channel < NumChannels; channel++) begin
      first_active[channel] = -1;
      last_active[channel]  = -1;
    end

    while (cycle <= accepted + WatchCycles) begin
      @(posedge clk);
      if ($isunknown({dac_i_o, dac_q_o})) begin
        fail("unknown DAC sample");
      end
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (channel_i(channel) !== '0 || channel_q(channel) !== '0) begin
          if (first_active[channel] < 0) first_active[channel] = cycle;
          last_active[channel] = cycle;
          if (!all_lanes_nonzero(channel_i(channel))) begin
            fail($sformatf("channel %0d I lanes %h during the pulse", channel, channel_i(channel)));
          end
        end
      end
    end

    first_expected = accepted + LStart + LOut;
    last_expected  = first_expected + PulseCycles - 1;
    for (int channel = 0; channel < NumChannels; channel++) begin
      $display("START accepted in cycle %0d, channel %0d active from cycle %0d to %0d", accepted,
               channel, first_active[channel], last_active[channel]);
      if (first_active[channel] != first_expected) begin
        fail($sformatf(
             "channel %0d first sample in cycle %0d, expected %0d",
             channel,
             first_active[channel],
             first_expected
             ));
      end
      if (last_active[channel] != last_expected) begin
        fail($sformatf(
             "channel %0d last sample in cycle %0d, expected %0d",
             channel,
             last_active[channel],
             last_expected
             ));
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    logic [31:0] value;
    int          accepted;

    rst_n          = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_araddr  = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
    s_axi_awid     = '0;
    s_axi_awaddr   = '0;
    s_axi_awlen    = '0;
    s_axi_awsize   = '0;
    s_axi_awburst  = '0;
    s_axi_awvalid  = 1'b0;
    s_axi_wdata    = '0;
    s_axi_wstrb    = '0;
    s_axi_wlast    = 1'b0;
    s_axi_wvalid   = 1'b0;
    s_axi_bready   = 1'b0;
    s_axi_arid     = '0;
    s_axi_araddr   = '0;
    s_axi_arlen    = '0;
    s_axi_arsize   = '0;
    s_axi_arburst  = '0;
    s_axi_arvalid  = 1'b0;
    s_axi_rready   = 1'b0;
    m_axi_awready  = 1'b1;
    m_axi_wready   = 1'b1;
    m_axi_bid      = '0;
    m_axi_bresp    = '0;
    m_axi_bvalid   = 1'b0;
    adc_data_i     = '0;
    adc_oor_i      = '0;
    trig_i         = '0;

    // reset
    repeat (16) step();
    rst_n = 1'b1;
    repeat (8) step();

    reg_read(GlobalId, value);
    if (value !== IdValue) fail($sformatf("ID reads %h", value));

    // program, bank 0 of every channel
    for (int channel = 0; channel < NumChannels; channel++) begin
      mem_write(BankStride * channel, PulseWord, EndWord);
    end
    repeat (4) step();

    // immediate start of all channels
    reg_write(StartReg, {24'h0, AllChannels}, accepted);
    watch_pulse(accepted);

    repeat (LDrain) step();
    for (int channel = 0; channel < NumChannels; channel++) begin
      reg_read(ChannelStatus + ChannelStride * channel, value);
      if (value[2:0] !== StateDone) begin
        fail($sformatf("channel %0d STATUS %h, expected DONE", channel, value));
      end
    end

    $display("%0d errors", errors);
    if (errors == 0) $display("PASS gate full");
    else $display("FAIL gate full");
    $finish;
  end

  initial begin
    #(64'd2_000_000_000);
    $display("FAIL gate full: time-out");
    $finish;
  end

endmodule
