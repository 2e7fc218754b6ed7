// =============================================================================
// kq_prog_fetch.sv : program banks, host port and instruction fetch
// =============================================================================

module kq_prog_fetch
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    kq_mem_if.slave host,

    // raw words to decode
    output logic                     word_valid,
    input  logic                     word_ready,
    output logic [   InstrWidth-1:0] word,
    output logic [ProgAddrWidth-1:0] word_addr,
    output logic                     word_past_end,

    // issue engine control
    input  logic restart,
    input  logic swap,
    input  logic busy,
    output logic swap_ready,

    // channel registers
    input  logic bank_write,
    input  logic bank_value,
    input  logic arm,
    input  logic disarm,
    output logic active_bank,
    output logic armed
);

  localparam int Banks = 2;
  localparam int Slots = 2;
  localparam int WordIndexWidth = $clog2(InstrPerLine);
  localparam int LineCountWidth = ProgLineAddrWidth + 1;
  localparam int WordCountWidth = ProgAddrWidth + 1;
  localparam int HeldWidth = $clog2(Slots + 2);

  // The memory port keeps at most MemRspLatency + 1 reads open before the first
  // write half returns, and three bits leave room above that.
  localparam int RmwCountWidth = 3;

  typedef logic [ProgLineAddrWidth-1:0] line_addr_t;
  typedef logic [LineWidth-1:0] line_t;

  // host request
  logic                            host_bank;
  line_addr_t                      host_line;
  logic                            host_locked;
  logic                            host_continues;
  logic                            host_accept;
  logic       [         Banks-1:0] host_use;

  // open read-modify-writes
  logic       [ RmwCountWidth-1:0] rmw_count      [Banks];
  logic       [         Banks-1:0] rmw_open;
  logic       [         Banks-1:0] rmw_opened;
  logic       [         Banks-1:0] rmw_closed;

  // response pipeline
  logic                            rsp_pending;
  logic                            rsp_refused;
  logic                            rsp_read;
  logic                            rsp_bank;

  // macro ports
  logic       [         Banks-1:0] ram_en;
  logic       [         Banks-1:0] ram_write;
  line_addr_t                      ram_addr       [Banks];
  line_t                           ram_rdata      [Banks];

  // fetch reads
  logic       [LineCountWidth-1:0] next_line;
  logic                            read_bank;
  line_addr_t                      read_line;
  logic       [     HeldWidth-1:0] lines_held;
  logic                            read_wanted;
  logic                            read_issue;
  logic       [         Banks-1:0] fetch_use;
  logic                            read_pending;
  logic                            pending_bank;
  line_t                           pending_data;

  // line buffer
  line_t                           slot_data      [Slots];
  logic       [         Slots-1:0] slot_valid;
  logic                            head;
  logic                            tail;
  logic       [WordIndexWidth-1:0] word_index;
  logic       [WordCountWidth-1:0] word_count;
  logic                            marker_sent;
  logic                            stream_valid;
  logic                            marker_valid;
  logic                            take;
  logic                            line_done;
  logic                            fill;

  // ===========================================================================
  // Host access rules
  // ===========================================================================

  assign host_bank = host.line[ProgLineAddrWidth];
  assign host_line = host.line[ProgLineAddrWidth-1:0];
  assign host_locked = (host_bank == active_bank) ? busy : armed;

  // The write half of a read-modify-write passes any lock taken since its
  // read, so a partial write is never lost. The memory port can have several
  // reads open before the first write half, so they are counted per bank
  // rather than matched by line.
  assign host_continues = host.write && host.rmw && rmw_open[host_bank];
  assign host_accept = host.valid && (host_continues || !host_locked);

  for (genvar bank = 0; bank < Banks; bank++) begin : g_rmw
    assign host_use[bank]   = host_accept && (host_bank == bank);
    assign rmw_opened[bank] = host_use[bank] && !host.write && host.rmw;
    assign rmw_closed[bank] = host_use[bank] && host_continues;
    assign rmw_open[bank]   = (rmw_count[bank] != '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rmw_count[bank] <= '0;
      end else if (rmw_opened[bank]) begin
        rmw_count[bank] <= rmw_count[bank] + 1'b1;
      end else if (rmw_closed[bank]) begin
        rmw_count[bank] <= rmw_count[bank] - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Host response
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_pending    <= 1'b0;
      rsp_refused    <= 1'b0;
      rsp_read       <= 1'b0;
      host.rsp_valid <= 1'b0;
      host.rsp_error <= 1'b0;
    end else begin
      rsp_pending    <= host.valid;
      rsp_refused    <= host.valid && !host_accept;
      rsp_read       <= host_accept && !host.write;
      host.rsp_valid <= rsp_pending;
      host.rsp_error <= rsp_refused;
    end
  end

  always_ff @(posedge clk) begin
    rsp_bank       <= host_bank;
    host.rsp_rdata <= rsp_read ? ram_rdata[rsp_bank] : '0;
  end

  // ===========================================================================
  // Bank select and swap arm
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_bank <= 1'b0;
    end else if (restart && swap) begin
      active_bank <= !active_bank;
    end else if (bank_write) begin
      active_bank <= bank_value;
    end
  end

  // An arm in the cycle of a swap arms the new shadow bank. A disarm in the
  // same cycle as an arm wins, as the command bits act in bit order.
  always_ff @(posedge clk) begin
    if (!rst_n || disarm) begin
      armed <= 1'b0;
    end else if (arm) begin
      armed <= 1'b1;
    end else if (restart && swap) begin
      armed <= 1'b0;
    end
  end

  assign swap_ready = armed && !rmw_open[!active_bank];

  // ===========================================================================
  // Fetch read scheduling
  // ===========================================================================

  // The first line is read in the restart cycle itself, even when busy is not
  // yet high, to meet the restart-to-queue bound. A host access granted in
  // that cycle keeps the port, and an open read-modify-write on the bank must
  // complete before any fetch read.
  assign read_bank = (restart && swap) ? !active_bank : active_bank;
  assign read_line = restart ? '0 : next_line[ProgLineAddrWidth-1:0];
  assign lines_held = HeldWidth'(slot_valid[0]) + HeldWidth'(slot_valid[1]) +
      HeldWidth'(read_pending);
  assign read_wanted = restart ||
      (busy && !next_line[ProgLineAddrWidth] && (lines_held < HeldWidth'(Slots)));
  assign read_issue = read_wanted && !host_use[read_bank] && !rmw_open[read_bank];

  for (genvar bank = 0; bank < Banks; bank++) begin : g_fetch_use
    assign fetch_use[bank] = read_issue && (read_bank == bank);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_line    <= '0;
      read_pending <= 1'b0;
    end else begin
      if (restart) begin
        next_line <= LineCountWidth'(read_issue);
      end else if (read_issue) begin
        next_line <= next_line + 1'b1;
      end
      read_pending <= read_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      pending_bank <= read_bank;
    end
  end

  // ===========================================================================
  // Program banks
  // ===========================================================================

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign ram_en[bank]    = host_use[bank] || fetch_use[bank];
    assign ram_write[bank] = host_use[bank] && host.write;
    assign ram_addr[bank]  = host_use[bank] ? host_line : read_line;

    kq_ram_sp #(
        .Depth(ProgLines),
        .Width(LineWidth)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[bank]),
        .write(ram_write[bank]),
        .addr (ram_addr[bank]),
        .wdata(host.wdata),
        .rdata(ram_rdata[bank])
    );
  end

  assign pending_data = ram_rdata[pending_bank];

  // ===========================================================================
  // Line buffer
  // ===========================================================================

  assign stream_valid = slot_valid[head] || read_pending;
  assign marker_valid = word_count[ProgAddrWidth] && !marker_sent;
  assign take = word_valid && word_ready && !restart;
  assign line_done = take && stream_valid && (word_index == WordIndexWidth'(InstrPerLine - 1));
  assign fill = read_pending && !restart;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      slot_valid  <= '0;
      head        <= 1'b0;
      tail        <= 1'b0;
      word_index  <= '0;
      word_count  <= '0;
      marker_sent <= 1'b0;
    end else begin
      if (fill) begin
        slot_valid[tail] <= 1'b1;
        tail             <= !tail;
      end
      if (take && stream_valid) begin
        word_index <= word_index + 1'b1;
        word_count <= word_count + 1'b1;
      end
      if (line_done) begin
        slot_valid[head] <= 1'b0;
        head             <= !head;
      end
      if (take && !stream_valid) begin
        marker_sent <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill) begin
      slot_data[tail] <= pending_data;
    end
  end

  // A line that arrives while the buffer is empty offers its first word
  // straight from the macro, which saves the cycle the restart bound needs
  // when the read had to wait for the host.
  assign word_valid = stream_valid || marker_valid;
  assign word = slot_valid[head] ? slot_data[head][word_index*InstrWidth+:InstrWidth] :
      pending_data[InstrWidth-1:0];
  assign word_addr = word_count[ProgAddrWidth-1:0];
  assign word_past_end = word_count[ProgAddrWidth];

  assign host.rsp_reset = 1'b0;

endmodule
