// =============================================================================
// kq_axi_slave_mem.sv : AXI4 write slave memory with backpressure
// =============================================================================

module kq_axi_slave_mem
  import kq_pkg::*;
  import kq_capture_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [    AxiIdWidth-1:0] s_axi_awid,
    input  logic [  CapAddrWidth-1:0] s_axi_awaddr,
    input  logic [               7:0] s_axi_awlen,
    input  logic [               2:0] s_axi_awsize,
    input  logic [               1:0] s_axi_awburst,
    input  logic [               3:0] s_axi_awcache,
    input  logic [               2:0] s_axi_awprot,
    input  logic                      s_axi_awvalid,
    output logic                      s_axi_awready,
    input  logic [  CapDataWidth-1:0] s_axi_wdata,
    input  logic [CapDataWidth/8-1:0] s_axi_wstrb,
    input  logic                      s_axi_wlast,
    input  logic                      s_axi_wvalid,
    output logic                      s_axi_wready,
    output logic [    AxiIdWidth-1:0] s_axi_bid,
    output logic [               1:0] s_axi_bresp,
    output logic                      s_axi_bvalid,
    input  logic                      s_axi_bready
);

  localparam int StrbWidth = CapDataWidth / 8;
  localparam int BeatShift = $clog2(StrbWidth);
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam int MaxBeats = 16;
  localparam int PageBytes = 4096;

  typedef logic [CapDataWidth-1:0] beat_t;

  typedef struct {
    beat_t                data;
    logic [StrbWidth-1:0] strobe;
    logic                 last;
  } beat_entry_t;

  // ===========================================================================
  // Settings, written by the testbench
  // ===========================================================================

  int                             aw_percent = 100;
  int                             w_percent = 100;
  int                             b_percent = 100;
  int                             b_delay_max = 0;
  bit                             hold_aw = 1'b0;
  int                             w_allowance = -1;
  int                             b_allowance = -1;
  logic        [CapAddrWidth-1:0] window_base = '0;
  longint                         window_bytes = 0;
  logic        [             1:0] inject            [int];
  int                             epoch = 0;

  // ===========================================================================
  // State and results
  // ===========================================================================

  beat_t                          memory            [longint];
  burst_t                         address_queue     [$];
  beat_entry_t                    beat_queue        [$];
  burst_t                         response_queue    [$];
  burst_t                         finished          [$];
  int                             aw_number;
  int                             responses_taken;
  int                             beat_number;
  int                             beats_taken;
  int                             empty_beats_taken;
  int                             errors = 0;
  longint                         cycle = 0;

  function automatic void fail(string text);
    errors++;
    $display("[%0d] kq_axi_slave_mem: %s", cycle, text);
  endfunction

  function automatic int open_bursts();
    return address_queue.size() + response_queue.size();
  endfunction

  // Only valid while no burst is open
  function automatic void clear_counts();
    aw_number         = 0;
    responses_taken   = 0;
    beats_taken       = 0;
    empty_beats_taken = 0;
    inject.delete();
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // ===========================================================================
  // Address checks
  // ===========================================================================

  function automatic void check_address();
    longint start;
    longint bytes;

    start = longint'(s_axi_awaddr);
    bytes = (longint'(s_axi_awlen) + 1) << BeatShift;
    if (s_axi_awsize != 3'(BeatShift) || s_axi_awburst != BurstIncr) begin
      fail($sformatf("AW size %0d burst %0d", s_axi_awsize, s_axi_awburst));
    end
    if (s_axi_awcache != 4'b0011 || s_axi_awprot != 3'b000) begin
      fail($sformatf("AW cache %b prot %b", s_axi_awcache, s_axi_awprot));
    end
    if (int'(s_axi_awlen) >= MaxBeats) begin
      fail($sformatf("AW of %0d beats", int'(s_axi_awlen) + 1));
    end
    if (start % (1 << BeatShift) != 0) begin
      fail($sformatf("AW address %h not aligned", s_axi_awaddr));
    end
    if ((start % PageBytes) + bytes > PageBytes) begin
      fail($sformatf("AW at %h of %0d bytes crosses 4 KB", s_axi_awaddr, bytes));
    end
    if (window_bytes != 0 && (start < longint'(window_base) ||
                              start + bytes > longint'(window_base) + window_bytes)) begin
      fail($sformatf("AW at %h of %0d bytes leaves the ring", s_axi_awaddr, bytes));
    end
  endfunction

  // ===========================================================================
  // Beats to memory, in AW order
  // ===========================================================================

  function automatic void retire_beats();
    while (address_queue.size() != 0 && beat_queue.size() != 0) begin
      beat_entry_t beat;
      longint      word;
      beat_t       old_value;

      beat = beat_queue.pop_front();
      word = (longint'(address_queue[0].addr) >> BeatShift) + beat_number;
      if (beat.last != (beat_number == address_queue[0].beats - 1)) begin
        fail($sformatf(
             "burst %0d beat %0d has WLAST %0b of %0d beats",
             address_queue[0].number,
             beat_number,
             beat.last,
             address_queue[0].beats
             ));
      end
      if (beat.strobe == '0) begin
        address_queue[0].empty_beats++;
      end else begin
        address_queue[0].data_beats++;
      end

      old_value = memory.exists(word) ? memory[word] : '0;
      for (int byte_index = 0; byte_index < StrbWidth; byte_index++) begin
        if (beat.strobe[byte_index]) begin
          old_value[8*byte_index+:8] = beat.data[8*byte_index+:8];
        end
      end
      memory[word] = old_value;

      beat_number++;
      if (beat.last || beat_number == address_queue[0].beats) begin
        burst_t burst;

        burst = address_queue.pop_front();
        burst.done_cycle = cycle + longint'($urandom_range(b_delay_max));
        response_queue.push_back(burst);
        beat_number = 0;
      end
    end
  endfunction

  // ===========================================================================
  // Channel process
  // ===========================================================================

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      s_axi_awready <= 1'b0;
      s_axi_wready  <= 1'b0;
      s_axi_bvalid  <= 1'b0;
      s_axi_bid     <= '0;
      s_axi_bresp   <= RespOkay;
      address_queue.delete();
      beat_queue.delete();
      response_queue.delete();
      aw_number         = 0;
      responses_taken   = 0;
      beat_number       = 0;
      beats_taken       = 0;
      empty_beats_taken = 0;
    end else begin

      // Accepted address
      if (s_axi_awvalid && s_axi_awready) begin
        burst_t burst;

        check_address();
        burst.number      = aw_number;
        burst.epoch       = epoch;
        burst.id          = s_axi_awid;
        burst.addr        = s_axi_awaddr;
        burst.beats       = int'(s_axi_awlen) + 1;
        burst.resp        = RespOkay;
        burst.data_beats  = 0;
        burst.empty_beats = 0;
        burst.done_cycle  = 0;
        address_queue.push_back(burst);
        aw_number++;
      end

      // Accepted beat
      if (s_axi_wvalid && s_axi_wready) begin
        beat_entry_t beat;

        beat.data   = s_axi_wdata;
        beat.strobe = s_axi_wstrb;
        beat.last   = s_axi_wlast;
        beat_queue.push_back(beat);
        beats_taken++;
        if (s_axi_wstrb == '0) begin
          empty_beats_taken++;
        end
        if (w_allowance > 0) begin
          w_allowance--;
        end
      end
      retire_beats();
      if (beat_queue.size() > MaxBeats) begin
        fail($sformatf("%0d W beats ahead of their AW", beat_queue.size()));
      end

      // Response
      if (s_axi_bvalid && s_axi_bready) begin
        burst_t burst;

        burst            = response_queue.pop_front();
        burst.resp       = s_axi_bresp;
        burst.done_cycle = cycle;
        finished.push_back(burst);
        responses_taken++;
      end
      if (s_axi_bvalid && !s_axi_bready) begin
        fail("BREADY low with a response waiting");
      end
      if ((!s_axi_bvalid || s_axi_bready) && b_allowance != 0) begin
        if (response_queue.size() != 0 && response_queue[0].done_cycle <= cycle && chance(
                b_percent
            )) begin
          s_axi_bvalid <= 1'b1;
          s_axi_bid <= response_queue[0].id;
          s_axi_bresp <= inject.exists(
              response_queue[0].number
          ) ? inject[response_queue[0].number] : RespOkay;
          if (b_allowance > 0) begin
            b_allowance--;
          end
        end else begin
          s_axi_bvalid <= 1'b0;
        end
      end else if (s_axi_bready) begin
        s_axi_bvalid <= 1'b0;
      end

      // Ready for the next cycle
      s_axi_awready <= !hold_aw && chance(aw_percent);
      s_axi_wready  <= w_allowance != 0 && chance(w_percent);
    end
  end

endmodule
