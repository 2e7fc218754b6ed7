// =============================================================================
// kq_host_regs.sv : AXI4-Lite slave and global registers
// =============================================================================

module kq_host_regs
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [  RegAddrWidth-1:0] s_axil_awaddr,
    input  logic                      s_axil_awvalid,
    output logic                      s_axil_awready,
    input  logic [  RegDataWidth-1:0] s_axil_wdata,
    input  logic [RegDataWidth/8-1:0] s_axil_wstrb,
    input  logic                      s_axil_wvalid,
    output logic                      s_axil_wready,
    output logic [               1:0] s_axil_bresp,
    output logic                      s_axil_bvalid,
    input  logic                      s_axil_bready,
    input  logic [  RegAddrWidth-1:0] s_axil_araddr,
    input  logic                      s_axil_arvalid,
    output logic                      s_axil_arready,
    output logic [  RegDataWidth-1:0] s_axil_rdata,
    output logic [               1:0] s_axil_rresp,
    output logic                      s_axil_rvalid,
    input  logic                      s_axil_rready,

    kq_reg_if.master bus,
    kq_err_if.source err
);

  localparam int StrobeWidth = RegDataWidth / 8;
  localparam int WindowBits = 8;
  localparam logic [RegAddrWidth-1:0] WordMask = '1 << 2;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  typedef enum logic [2:0] {
    HOST_IDLE,
    HOST_ACCEPT,
    HOST_REQUEST,
    HOST_ANSWER,
    HOST_RESPOND
  } host_state_e;

  host_state_e                    state;
  logic                           awready_q;
  logic                           wready_q;
  logic                           arready_q;
  logic                           bvalid_q;
  logic                           rvalid_q;

  logic                           write_pending;
  logic                           response_taken;
  logic                           next_access;
  logic                           start_write;
  logic                           start_read;
  logic                           accepted;

  logic        [RegAddrWidth-1:0] accept_addr;
  logic                           accept_strobe_error;
  logic                           accept_global;

  logic                           access_write;
  logic        [RegAddrWidth-1:0] access_addr;
  logic        [RegDataWidth-1:0] access_wdata;
  logic        [ StrobeWidth-1:0] access_wstrb;
  logic                           strobe_error;
  logic                           bus_valid_q;

  logic                           global_hit;
  logic        [  WindowBits-1:0] global_offset;
  logic                           global_ack;
  logic        [RegDataWidth-1:0] global_rdata;
  logic        [RegDataWidth-1:0] scratch;

  logic                           bus_ack;
  logic                           bus_error;
  logic                           target_error;
  logic                           answered;
  logic        [             1:0] answer_resp;
  logic        [RegDataWidth-1:0] answer_rdata;

  // ===========================================================================
  // Access order
  // ===========================================================================

  // A write whose AW or W has arrived holds off reads until both halves are
  // present, so a read issued behind it returns the written value.
  assign write_pending = s_axil_awvalid || s_axil_wvalid;
  assign response_taken = (s_axil_bvalid && s_axil_bready) || (s_axil_rvalid && s_axil_rready);
  assign accepted = (s_axil_awvalid && s_axil_awready) || (s_axil_arvalid && s_axil_arready);
  assign next_access = (state == HOST_IDLE) || (state == HOST_RESPOND && response_taken) ||
      (state == HOST_ACCEPT && !accepted);
  assign start_write = next_access && s_axil_awvalid && s_axil_wvalid;
  assign start_read = next_access && !write_pending && s_axil_arvalid;

  // ===========================================================================
  // Access sequence
  // ===========================================================================

  // Readies come from flops and rise in the cycle after the valids are seen. A
  // master holds its valids until ready, so a write completes its handshake
  // then. ARREADY is also dropped at once by a write that arrives in that
  // cycle, and the choice is made again, so the write still goes first.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= HOST_IDLE;
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      arready_q <= 1'b0;
    end else begin
      awready_q <= start_write;
      wready_q  <= start_write;
      arready_q <= start_read;

      unique case (state)
        HOST_IDLE: begin
          if (start_write || start_read) begin
            state <= HOST_ACCEPT;
          end
        end
        HOST_ACCEPT: begin
          if (accepted) begin
            state <= HOST_REQUEST;
          end else if (!(start_write || start_read)) begin
            state <= HOST_IDLE;
          end
        end
        HOST_REQUEST: state <= HOST_ANSWER;
        HOST_ANSWER: state <= HOST_RESPOND;
        HOST_RESPOND: begin
          if (start_write || start_read) begin
            state <= HOST_ACCEPT;
          end else if (response_taken) begin
            state <= HOST_IDLE;
          end
        end
        default: state <= HOST_IDLE;
      endcase
    end
  end

  // Readies and valids are masked while rst_n is low, because the flops keep
  // their old value until the first reset edge.
  assign s_axil_awready = awready_q && rst_n;
  assign s_axil_wready = wready_q && rst_n;
  assign s_axil_arready = arready_q && !write_pending && rst_n;
  assign s_axil_bvalid = bvalid_q && rst_n;
  assign s_axil_rvalid = rvalid_q && rst_n;

  // ===========================================================================
  // Request capture
  // ===========================================================================

  assign accept_addr = awready_q ? s_axil_awaddr : s_axil_araddr;
  assign accept_strobe_error = awready_q && (s_axil_wstrb != '1);
  assign accept_global = accept_addr[RegAddrWidth-1:WindowBits] ==
      RegGlobalBase[RegAddrWidth-1:WindowBits];

  always_ff @(posedge clk) begin
    if (accepted) begin
      access_write <= awready_q;
      access_addr  <= accept_addr & WordMask;
      access_wdata <= s_axil_wdata;
      access_wstrb <= s_axil_wstrb;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe_error <= 1'b0;
      bus_valid_q  <= 1'b0;
    end else if (accepted) begin
      strobe_error <= accept_strobe_error;
      bus_valid_q  <= !accept_strobe_error && !accept_global;
    end else begin
      bus_valid_q <= 1'b0;
    end
  end

  assign bus.valid = bus_valid_q;
  assign bus.write = access_write;
  assign bus.addr = access_addr;
  assign bus.wdata = access_wdata;
  assign bus.wstrb = access_wstrb;

  // ===========================================================================
  // Global block
  // ===========================================================================

  assign global_hit = (access_addr[RegAddrWidth-1:WindowBits] ==
                       RegGlobalBase[RegAddrWidth-1:WindowBits]) && !strobe_error;
  assign global_offset = access_addr[WindowBits-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      global_ack   <= 1'b0;
      global_rdata <= '0;
      scratch      <= '0;
    end else begin
      global_ack   <= 1'b0;
      global_rdata <= '0;
      if (state == HOST_REQUEST && global_hit) begin
        unique case (global_offset)
          RegId: begin
            global_ack   <= 1'b1;
            global_rdata <= BlockId;
          end
          RegVersion: begin
            global_ack   <= 1'b1;
            global_rdata <= BlockVersion;
          end
          RegScratch: begin
            global_ack   <= 1'b1;
            global_rdata <= scratch;
            if (access_write) begin
              scratch <= access_wdata;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Response
  // ===========================================================================

  assign bus_ack      = bus.ack;
  assign bus_error    = bus.error;
  assign target_error = bus_ack && bus_error && access_write;
  assign answered     = bus_ack || global_ack;

  always_comb begin
    if (strobe_error || target_error) begin
      answer_resp = RespSlvErr;
    end else if (answered) begin
      answer_resp = RespOkay;
    end else begin
      answer_resp = RespDecErr;
    end
    answer_rdata = (answered && !target_error) ? (bus.rdata | global_rdata) : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      rvalid_q <= 1'b0;
    end else if (state == HOST_ANSWER) begin
      bvalid_q <= access_write;
      rvalid_q <= !access_write;
    end else begin
      if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
      if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axil_bresp <= RespOkay;
      s_axil_rresp <= RespOkay;
      s_axil_rdata <= '0;
    end else if (state == HOST_ANSWER) begin
      s_axil_bresp <= answer_resp;
      s_axil_rresp <= answer_resp;
      s_axil_rdata <= answer_rdata;
    end
  end

  // ===========================================================================
  // Error events
  // ===========================================================================

  // The target decides a refusal in the request cycle and answers from a flop
  // in the next one, so its answer is forwarded here without another register
  // to keep the log time on the request cycle.
  assign err.valid  = (state == HOST_ANSWER) && (strobe_error || target_error);
  assign err.code   = strobe_error ? ERR_REG_VALUE : bus.error_code;
  assign err.detail = access_addr;

endmodule
