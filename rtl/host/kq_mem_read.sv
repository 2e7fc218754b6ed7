// =============================================================================
// kq_mem_read.sv : AXI4 read channels, beat requests and R responses
// =============================================================================

module kq_mem_read
  import kq_pkg::*;
#(
    parameter int IdWidth    = 4,
    parameter int DataWidth  = 64,
    parameter int LenWidth   = 8,
    parameter int SizeWidth  = 3,
    parameter int BurstWidth = 2,
    parameter int RespWidth  = 2,
    parameter int NumTargets = NumChannels + 1 + NumInputs,
    parameter int MaxBursts  = 4,

    localparam int StrbWidth = DataWidth / 8,
    localparam int WordWidth = $clog2(LineWidth / DataWidth)
) (
    input logic clk,
    input logic rst_n,

    input  logic [     IdWidth-1:0] s_axi_arid,
    input  logic [MemAddrWidth-1:0] s_axi_araddr,
    input  logic [    LenWidth-1:0] s_axi_arlen,
    input  logic [   SizeWidth-1:0] s_axi_arsize,
    input  logic [  BurstWidth-1:0] s_axi_arburst,
    input  logic                    s_axi_arvalid,
    output logic                    s_axi_arready,
    output logic [     IdWidth-1:0] s_axi_rid,
    output logic [   DataWidth-1:0] s_axi_rdata,
    output logic [   RespWidth-1:0] s_axi_rresp,
    output logic                    s_axi_rlast,
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,

    // beat operations
    output logic                        op_valid,
    input  logic                        op_taken,
    output logic                        op_memory,
    output logic                        op_bad,
    output logic [      NumTargets-1:0] op_target,
    output logic [MemLineAddrWidth-1:0] op_line,
    output logic [  ErrDetailWidth-1:0] op_detail,
    output logic                        op_last,
    output logic                        op_first,
    output logic [         IdWidth-1:0] op_id,
    output logic [       WordWidth-1:0] op_word,

    // completed beat operations
    input logic                 done_valid,
    input logic [  IdWidth-1:0] done_id,
    input logic [DataWidth-1:0] done_word,
    input logic [RespWidth-1:0] done_resp,
    input logic                 done_last
);

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int CountWidth = $clog2(MaxBursts + 1);
  localparam int BeatSizeWidth = 2;
  localparam logic [SizeWidth-1:0] MaxSize = SizeWidth'($clog2(StrbWidth));
  localparam int ReadBufferDepth = 5;
  localparam int ReserveWidth = $clog2(ReadBufferDepth + 1);
  localparam int WordLsb = $clog2(StrbWidth);
  localparam int DetailLsb = MemAddrWidth - ErrDetailWidth;

  localparam logic [BurstWidth-1:0] BurstFixed = 2'b00;
  localparam logic [BurstWidth-1:0] BurstIncr = 2'b01;
  localparam logic [RespWidth-1:0] RespOkay = 2'b00;

  typedef struct packed {
    logic [IdWidth-1:0]       id;
    logic [MemAddrWidth-1:0]  addr;
    logic [LenWidth-1:0]      len;
    logic [BeatSizeWidth-1:0] size;
    logic                     fixed;
    logic                     bad;
  } read_burst_t;

  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [DataWidth-1:0] data;
    logic [RespWidth-1:0] resp;
    logic                 last;
  } read_beat_t;

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic                               arready_q;
  logic                               rvalid_q;
  logic                               ar_fire;
  logic                               r_fire;
  logic                               r_last_fire;
  logic        [      CountWidth-1:0] read_outstanding;
  logic        [      CountWidth-1:0] read_outstanding_next;

  logic                               ar_bad;
  read_burst_t                        ar_in;
  read_burst_t                        ar_head;
  logic                               ar_empty;
  logic                               ar_pop;

  logic                               read_active;
  logic        [         IdWidth-1:0] read_id;
  logic        [    MemAddrWidth-1:0] read_addr;
  logic        [        LenWidth-1:0] read_beats_left;
  logic        [   BeatSizeWidth-1:0] read_size;
  logic                               read_fixed;
  logic                               read_bad;
  logic                               read_first;
  logic        [    ReserveWidth-1:0] read_reserved;
  logic                               read_mapped;
  logic        [      NumTargets-1:0] read_target;
  logic        [MemLineAddrWidth-1:0] read_line;
  logic        [    MemAddrWidth-1:0] read_next_addr;
  logic                               read_last_beat;

  read_beat_t                         r_in;
  read_beat_t                         r_head;
  logic                               r_empty;
  logic                               r_load;

  // ===========================================================================
  // Address channel
  // ===========================================================================

  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign r_fire = s_axi_rvalid && s_axi_rready;
  assign r_last_fire = r_fire && s_axi_rlast;

  assign read_outstanding_next = read_outstanding + CountWidth'(ar_fire) - CountWidth'(r_last_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_outstanding <= '0;
      arready_q        <= 1'b0;
    end else begin
      read_outstanding <= read_outstanding_next;
      arready_q        <= (read_outstanding_next < CountWidth'(MaxBursts));
    end
  end

  // Readies and valids are masked while rst_n is low, because the flops keep
  // their old value until the first reset edge.
  assign s_axi_arready = arready_q && rst_n;
  assign s_axi_rvalid = rvalid_q && rst_n;

  // WRAP, the reserved burst type and beats wider than the bus are answered
  // with SLVERR and never reach a target.
  assign ar_bad = (s_axi_arburst != BurstFixed && s_axi_arburst != BurstIncr) ||
      (s_axi_arsize > MaxSize);

  assign ar_in = '{
          id: s_axi_arid,
          addr: s_axi_araddr,
          len: s_axi_arlen,
          size: s_axi_arsize[BeatSizeWidth-1:0],
          fixed: (s_axi_arburst == BurstFixed),
          bad: ar_bad
      };

  // The burst counter bounds the address queue, so it never fills.
  /* verilator lint_off PINCONNECTEMPTY */
  kq_fifo #(
      .Width($bits(read_burst_t)),
      .Depth(MaxBursts)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ar_fire),
      .push_data(ar_in),
      .full     (),
      .pop      (ar_pop),
      .pop_data (ar_head),
      .empty    (ar_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Read engine
  // ===========================================================================

  // Reads take one line operation per beat, so the line end is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  kq_mem_beat #(
      .NumTargets(NumTargets),
      .SizeWidth (BeatSizeWidth)
  ) u_read_beat (
      .addr     (read_addr),
      .size     (read_size),
      .fixed    (read_fixed),
      .mapped   (read_mapped),
      .target   (read_target),
      .line     (read_line),
      .next_addr(read_next_addr),
      .line_end ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign read_last_beat = (read_beats_left == '0);
  assign ar_pop = !ar_empty && (!read_active || (op_taken && read_last_beat));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_active <= 1'b0;
    end else if (ar_pop) begin
      read_active <= 1'b1;
    end else if (op_taken && read_last_beat) begin
      read_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_pop) begin
      read_id         <= ar_head.id;
      read_addr       <= ar_head.addr;
      read_beats_left <= ar_head.len;
      read_size       <= ar_head.size;
      read_fixed      <= ar_head.fixed;
      read_bad        <= ar_head.bad;
      read_first      <= 1'b1;
    end else if (op_taken) begin
      read_addr       <= read_next_addr;
      read_beats_left <= read_beats_left - 1'b1;
      read_first      <= 1'b0;
    end
  end

  // Each beat reserves its place in the read buffer when it is issued, so a
  // stalled R channel can never overflow the buffer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_reserved <= '0;
    end else begin
      read_reserved <= read_reserved + ReserveWidth'(op_taken) - ReserveWidth'(r_load);
    end
  end

  assign op_valid = read_active && (read_reserved < ReserveWidth'(ReadBufferDepth));
  assign op_memory = read_mapped && !read_bad;
  assign op_bad = read_bad;
  assign op_target = read_bad ? '0 : read_target;
  assign op_line = read_line;
  assign op_detail = read_addr[MemAddrWidth-1:DetailLsb];
  assign op_last = read_last_beat;
  assign op_first = read_first;
  assign op_id = read_id;
  assign op_word = read_addr[WordLsb+:WordWidth];

  // ===========================================================================
  // Read responses
  // ===========================================================================

  assign r_in = '{
          id: done_id,
          data: (done_resp == RespOkay) ? done_word : '0,
          resp: done_resp,
          last: done_last
      };

  /* verilator lint_off PINCONNECTEMPTY */
  kq_fifo #(
      .Width($bits(read_beat_t)),
      .Depth(ReadBufferDepth)
  ) u_r_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (done_valid),
      .push_data(r_in),
      .full     (),
      .pop      (r_load),
      .pop_data (r_head),
      .empty    (r_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign r_load = !r_empty && (!rvalid_q || s_axi_rready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
    end else if (r_load) begin
      rvalid_q <= 1'b1;
    end else if (s_axi_rready) begin
      rvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axi_rid   <= '0;
      s_axi_rdata <= '0;
      s_axi_rresp <= RespOkay;
      s_axi_rlast <= 1'b0;
    end else if (r_load) begin
      s_axi_rid   <= r_head.id;
      s_axi_rdata <= r_head.data;
      s_axi_rresp <= r_head.resp;
      s_axi_rlast <= r_head.last;
    end
  end

endmodule
