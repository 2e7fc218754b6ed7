// =============================================================================
// kq_axi_master_chk.sv : AXI4 write-master protocol assertions
// =============================================================================

module kq_axi_master_chk
  import kq_pkg::*;
#(
    parameter int IdWidth     = AxiIdWidth,
    parameter int AddrWidth   = CapAddrWidth,
    parameter int DataWidth   = CapDataWidth,
    parameter int MaxBursts   = 4,
    parameter int WLeadBursts = 1,

    localparam int StrbWidth = DataWidth / 8,
    localparam int BeatShift = $clog2(StrbWidth)
) (
    input logic clk,
    input logic rst_n,

    input logic [  IdWidth-1:0] m_axi_awid,
    input logic [AddrWidth-1:0] m_axi_awaddr,
    input logic [          7:0] m_axi_awlen,
    input logic [          2:0] m_axi_awsize,
    input logic [          1:0] m_axi_awburst,
    input logic [          3:0] m_axi_awcache,
    input logic [          2:0] m_axi_awprot,
    input logic                 m_axi_awvalid,
    input logic                 m_axi_awready,
    input logic [DataWidth-1:0] m_axi_wdata,
    input logic [StrbWidth-1:0] m_axi_wstrb,
    input logic                 m_axi_wlast,
    input logic                 m_axi_wvalid,
    input logic                 m_axi_wready,
    input logic                 m_axi_bvalid,
    input logic                 m_axi_bready
);

  // Room for every burst the master may hold open, with margin so that an
  // overrun is reported by a_outstanding before the tables wrap.
  localparam int TableDepth = 4 * MaxBursts;
  localparam int IndexWidth = $clog2(TableDepth);
  localparam int CountWidth = 32;

  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] BeatSize = 3'(BeatShift);
  localparam logic [3:0] CacheBits = 4'b0011;
  localparam int PageBytes = 4096;

  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Reset
  // ===========================================================================

  a_reset_valid :
  assert property (disable iff (1'b0) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid)
  else $error("kq_axi_master_chk: AWVALID or WVALID during reset");

  a_reset_bready :
  assert property (disable iff (1'b0) !rst_n |-> !m_axi_bready)
  else $error("kq_axi_master_chk: BREADY high during reset");

  a_bready_high :
  assert property (disable iff (1'b0) rst_n |-> m_axi_bready)
  else $error("kq_axi_master_chk: BREADY low outside reset");

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awcache,
        m_axi_awprot
      }
  ))
  else $error("kq_axi_master_chk: AW dropped or changed before AWREADY");

  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("kq_axi_master_chk: W dropped or changed before WREADY");

  // ===========================================================================
  // Address channel
  // ===========================================================================

  logic [12:0] burst_end;

  assign burst_end = {1'b0, m_axi_awaddr[11:0]} + ((13'(m_axi_awlen) + 13'd1) << BeatShift);

  a_aw_attributes :
  assert property (m_axi_awvalid |->
      m_axi_awsize == BeatSize && m_axi_awburst == BurstIncr &&
      m_axi_awcache == CacheBits && m_axi_awprot == 3'b000)
  else
    $error(
        "kq_axi_master_chk: AW size %0d, burst %0d, cache %b, prot %b",
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awcache,
        m_axi_awprot
    );

  a_aw_aligned :
  assert property (m_axi_awvalid |-> m_axi_awaddr[BeatShift-1:0] == '0)
  else $error("kq_axi_master_chk: AW address %h not beat aligned", m_axi_awaddr);

  a_aw_page :
  assert property (m_axi_awvalid |-> int'(burst_end) <= PageBytes)
  else
    $error(
        "kq_axi_master_chk: burst at %h of %0d beats crosses 4 KB",
        m_axi_awaddr,
        int'(m_axi_awlen) + 1
    );

  // ===========================================================================
  // Burst accounting
  // ===========================================================================

  // Counts run from reset. A W beat belongs to burst w_burst, whose AW is
  // either in the table (already accepted) or on the bus now.
  logic [           7:0] aw_len      [TableDepth];
  logic [CountWidth-1:0] aw_count;
  logic [CountWidth-1:0] w_burst;
  logic [           7:0] w_beat;
  logic [CountWidth-1:0] b_count;
  logic [CountWidth-1:0] open_bursts;
  logic [CountWidth-1:0] lead_limit;
  logic                  w_has_aw;
  logic [           7:0] w_len;

  assign open_bursts = aw_count - b_count;
  assign lead_limit = aw_count + (m_axi_awvalid ? CountWidth'(WLeadBursts) : '0);
  assign w_has_aw = w_burst < aw_count;
  assign w_len = w_has_aw ? aw_len[w_burst[IndexWidth-1:0]] : m_axi_awlen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= '0;
      w_burst  <= '0;
      w_beat   <= '0;
      b_count  <= '0;
    end else begin

      // AW table
      if (aw_fire) begin
        aw_len[aw_count[IndexWidth-1:0]] <= m_axi_awlen;
        aw_count                         <= aw_count + 1'b1;
      end

      // W beats against their AW
      if (w_fire) begin
        a_w_after_aw :
        assert (w_burst < lead_limit)
        else
          $error("kq_axi_master_chk: W beat of burst %0d with %0d AWs accepted", w_burst, aw_count);
        a_wlast_position :
        assert (m_axi_wlast == (w_beat == w_len))
        else
          $error(
              "kq_axi_master_chk: burst %0d beat %0d has WLAST %0b, AWLEN is %0d",
              w_burst,
              w_beat,
              m_axi_wlast,
              w_len
          );
        if (m_axi_wlast) begin
          w_burst <= w_burst + 1'b1;
          w_beat  <= '0;
        end else begin
          w_beat <= w_beat + 1'b1;
        end
      end

      // One B per completed burst
      if (b_fire) begin
        a_b_expected :
        assert (b_count < aw_count && b_count < w_burst)
        else
          $error(
              "kq_axi_master_chk: B number %0d with %0d AWs and %0d W bursts done",
              b_count + 1,
              aw_count,
              w_burst
          );
        b_count <= b_count + 1'b1;
      end
    end
  end

  a_outstanding :
  assert property (open_bursts <= CountWidth'(MaxBursts))
  else $error("kq_axi_master_chk: %0d bursts outstanding, at most %0d", open_bursts, MaxBursts);

endmodule

bind kq_capture kq_axi_master_chk u_kq_axi_master_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);
