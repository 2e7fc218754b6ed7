// =============================================================================
// kq_weight_mem.sv : weight memory, host port and line prefetch
// =============================================================================

module kq_weight_mem
  import kq_pkg::*;
  import kq_ro_pkg::*;
(
    input logic clk,
    input logic rst_n,

    kq_mem_if.slave host,

    // input state, current cycle
    input  logic update_mode,
    input  logic busy,
    input  logic in_reset,
    output logic rmw_hold_next,

    // window schedule, in selection cycles (two cycles ahead of the samples)
    input logic                       start,
    input logic [WeightAddrWidth-1:0] base,
    input logic                       select,
    input logic                       select_last,
    input logic                       stop,

    // weights of the samples of the cycle after next, registered
    output sample_t [AdcLanes-1:0] weight
);

  localparam logic [WeightAddrWidth-1:0] LastEntry = '1;
  localparam logic [WeightAddrWidth-1:0] LastPairStart = LastEntry - WeightAddrWidth'(2);
  localparam logic [WeightOffsetWidth-1:0] LastOffset = '1;

  typedef logic [WeightLineWidth-1:0] line_t;
  typedef logic [WeightOffsetWidth-1:0] offset_t;

  logic [LineWidth-1:0] macro_rdata;

  // ===========================================================================
  // Host access rules
  // ===========================================================================

  logic host_read_allowed;
  logic host_write_allowed;
  logic host_accept;
  logic rmw_open_q;
  line_t rmw_line_q;
  logic rmw_continue;
  logic rmw_close;
  logic rmw_start;

  // The upper line bits select the input and are matched by the memory port.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_line_bits;
  assign unused_line_bits = ^host.line[MemLineAddrWidth-1:WeightLineWidth];
  /* verilator lint_on UNUSEDSIGNAL */

  assign rmw_continue = host.write && host.rmw && rmw_open_q &&
      (host.line[WeightLineWidth-1:0] == rmw_line_q);
  assign rmw_close = host.valid && host.write && host.rmw;

  // A partial write reads with rmw set, and that read half follows the rule of writes.
  assign host_read_allowed = !host.rmw || update_mode;
  assign host_write_allowed = update_mode || rmw_continue;
  assign host_accept = host.valid && !in_reset && !busy &&
      (host.write ? host_write_allowed : host_read_allowed);
  assign rmw_start = host_accept && host.rmw && !host.write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rmw_open_q <= 1'b0;
      rmw_line_q <= '0;
    end else if (rmw_start) begin
      rmw_open_q <= 1'b1;
      rmw_line_q <= host.line[WeightLineWidth-1:0];
    end else if (rmw_close) begin
      rmw_open_q <= 1'b0;
    end
  end

  // The write half of an accepted read-modify-write follows three cycles
  // later. Holding the mode until then keeps RDOs off the macro meanwhile.
  assign rmw_hold_next = rmw_start || (rmw_open_q && !rmw_close);

  // ===========================================================================
  // Line prefetch
  // ===========================================================================

  // Two lines are held, the current one and the next. A pair of weights
  // straddles them only when the first weight is entry 15 of the current line,
  // so just entry 0 of the next line is ever needed from it, and right after
  // the first fetches it is taken straight from the macro output.
  logic                          active_q;
  logic    [WeightAddrWidth-1:0] entry_q;
  logic    [  WeightLineWidth:0] fetch_line_q;
  logic    [      LineWidth-1:0] current_q;
  logic    [      LineWidth-1:0] next_q;
  logic                          current_valid_q;
  logic                          next_valid_q;
  logic                          pending_q;

  offset_t                       offset;
  offset_t                       offset_second;
  logic                          straddle;
  logic    [WeightAddrWidth-1:0] entry_next;
  logic                          advance;
  logic    [                1:0] held;
  logic                          fetch;
  logic                          fetch_start;
  line_t                         fetch_address;
  logic    [    SampleWidth-1:0] next_first;

  assign offset = entry_q[WeightOffsetWidth-1:0];
  assign straddle = (offset == LastOffset) && (entry_q != LastEntry);
  assign offset_second = (entry_q == LastEntry) ? LastOffset : offset + 1'b1;
  assign entry_next = (entry_q > LastPairStart) ? LastEntry : entry_q + WeightAddrWidth'(2);
  assign advance = select && !select_last &&
      (entry_next[WeightAddrWidth-1:WeightOffsetWidth] !=
       entry_q[WeightAddrWidth-1:WeightOffsetWidth]);
  assign next_first = next_valid_q ? next_q[SampleWidth-1:0] : macro_rdata[SampleWidth-1:0];

  // lines held or in flight after this cycle
  assign held = 2'(current_valid_q) + 2'(next_valid_q) + 2'(pending_q) - 2'(advance);
  assign fetch_start = start && !stop;
  assign fetch = active_q && !stop && !start && !fetch_line_q[WeightLineWidth] && (held < 2'd2);
  assign fetch_address = fetch_start ? base[WeightAddrWidth-1:WeightOffsetWidth] :
      fetch_line_q[WeightLineWidth-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q        <= 1'b0;
      entry_q         <= '0;
      fetch_line_q    <= '0;
      current_valid_q <= 1'b0;
      next_valid_q    <= 1'b0;
      pending_q       <= 1'b0;
    end else if (fetch_start) begin
      active_q        <= 1'b1;
      entry_q         <= base;
      fetch_line_q    <= {1'b0, base[WeightAddrWidth-1:WeightOffsetWidth]} + 1'b1;
      current_valid_q <= 1'b0;
      next_valid_q    <= 1'b0;
      pending_q       <= 1'b1;
    end else begin
      if (stop || (select && select_last)) begin
        active_q <= 1'b0;
      end
      if (select) begin
        entry_q <= entry_next;
      end
      if (fetch) begin
        fetch_line_q <= fetch_line_q + 1'b1;
      end
      pending_q <= fetch;
      if (pending_q) begin
        if (current_valid_q && !advance) begin
          next_valid_q <= 1'b1;
        end
        current_valid_q <= 1'b1;
      end else if (advance) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pending_q) begin
      if (!current_valid_q || advance) begin
        current_q <= macro_rdata;
      end else begin
        next_q <= macro_rdata;
      end
    end else if (advance) begin
      current_q <= next_q;
    end
  end

  // ===========================================================================
  // Pair selection
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (select) begin
      weight[0] <= current_q[SampleWidth*offset+:SampleWidth];
      weight[1] <= straddle ? next_first : current_q[SampleWidth*offset_second+:SampleWidth];
    end
  end

  // ===========================================================================
  // Macro
  // ===========================================================================

  logic  macro_en;
  logic  macro_write;
  line_t macro_addr;

  // The host is refused while busy and the prefetch runs only while busy, so
  // they never meet on the port.
  assign macro_en    = host_accept || fetch_start || fetch;
  assign macro_write = host_accept && host.write;
  assign macro_addr  = host_accept ? host.line[WeightLineWidth-1:0] : fetch_address;

  kq_ram_sp #(
      .Depth(WeightLines),
      .Width(LineWidth)
  ) u_ram (
      .clk  (clk),
      .en   (macro_en),
      .write(macro_write),
      .addr (macro_addr),
      .wdata(host.wdata),
      .rdata(macro_rdata)
  );

  // ===========================================================================
  // Host responses
  // ===========================================================================

  logic request_q;
  logic refused_q;
  logic reset_q;
  logic read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_q <= 1'b0;
      refused_q <= 1'b0;
      reset_q   <= 1'b0;
      read_q    <= 1'b0;
    end else begin
      request_q <= host.valid;
      refused_q <= host.valid && !host_accept;
      reset_q   <= host.valid && in_reset;
      read_q    <= host_accept && !host.write;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host.rsp_valid <= 1'b0;
      host.rsp_error <= 1'b0;
      host.rsp_reset <= 1'b0;
      host.rsp_rdata <= '0;
    end else begin
      host.rsp_valid <= request_q;
      host.rsp_error <= refused_q;
      host.rsp_reset <= reset_q;
      host.rsp_rdata <= read_q ? macro_rdata : '0;
    end
  end

endmodule
