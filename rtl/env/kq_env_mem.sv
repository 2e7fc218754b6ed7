// =============================================================================
// kq_env_mem.sv : one channel's envelope copy and descriptor table
// =============================================================================

module kq_env_mem
  import kq_pkg::*;
#(
    parameter bit Responder = 1'b1
) (
    input logic                clk,
    input logic                rst_n,
          kq_env_if.memory     env,
          kq_mem_if.slave      host,
          kq_env_share_if.copy share
);

  // ===========================================================================
  // Layout
  // ===========================================================================

  localparam int MacroSelWidth = $clog2(EnvMacros);
  localparam int RowWidth = $clog2(EnvMacroDepth);
  localparam int EntryWidth = 64;
  localparam int EntriesPerLine = LineWidth / EntryWidth;
  localparam int DescLines = NumEnvIds / EntriesPerLine;
  localparam int DescLineWidth = $clog2(DescLines);
  localparam int StretchCodeWidth = StretchWidth - 1;

  localparam int DescSelectBit = MemLineAddrWidth - 1;

  typedef struct packed {
    logic [EnvAddrWidth-1:0]     start;
    logic [EnvLenWidth-1:0]      length;
    logic [StretchCodeWidth-1:0] stretch_code;
  } entry_t;

  function automatic logic [EntryWidth-1:0] pack_entry(input entry_t entry);
    logic [EntryWidth-1:0] word;
    word = '0;
    word[DescStartLsb+:EnvAddrWidth] = entry.start;
    word[DescLengthLsb+:EnvLenWidth] = entry.length;
    word[DescStretchLsb+:StretchCodeWidth] = entry.stretch_code;
    return word;
  endfunction

  // ===========================================================================
  // Host access rules
  // ===========================================================================

  logic                     host_desc;
  logic [     RowWidth-1:0] host_row;
  logic [MacroSelWidth-1:0] host_macro;
  logic [DescLineWidth-1:0] host_desc_line;
  logic                     host_accept;
  logic                     env_write;
  logic                     env_read;
  logic                     desc_write;
  logic                     desc_read;

  assign host_desc = host.line[DescSelectBit];
  assign host_row = host.line[EnvLineAddrWidth-1:MacroSelWidth];
  assign host_macro = host.line[MacroSelWidth-1:0];
  assign host_desc_line = host.line[DescLineWidth-1:0];

  // Every copy sees the same requests and the same lock, so all of them take
  // the same decisions. The write half of a read-modify-write is judged on its
  // own and is dropped if the lock was taken after its read. Letting it through
  // would change an entry after the first decode of the run had read it.
  assign host_accept = host.valid && !share.locked;
  assign env_write = host_accept && !host_desc && host.write;
  assign env_read = host_accept && !host_desc && !host.write;
  assign desc_write = host_accept && host_desc && host.write;
  assign desc_read = host_accept && host_desc && !host.write;

  // The read and write halves look alike here, the memory port merges them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rmw;
  assign unused_rmw = host.rmw;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Envelope copy
  // ===========================================================================

  logic                        engine_valid;
  logic [EnvLineAddrWidth-1:0] engine_line;
  logic [   MacroSelWidth-1:0] first;
  logic [   MacroSelWidth-1:0] second;
  logic [        RowWidth-1:0] row;
  logic                        wrap;

  logic                        macro_en     [EnvMacros];
  logic                        macro_write  [EnvMacros];
  logic [        RowWidth-1:0] macro_addr   [EnvMacros];
  logic [       LineWidth-1:0] macro_rdata  [EnvMacros];

  logic [   MacroSelWidth-1:0] first_q;
  logic                        pending_q;
  logic [     2*LineWidth-1:0] rd_data_q;

  assign engine_valid = env.rd_valid;
  assign engine_line  = env.rd_line;
  assign first        = engine_line[MacroSelWidth-1:0];
  assign second       = first + 1'b1;
  assign row          = engine_line[EnvLineAddrWidth-1:MacroSelWidth];
  assign wrap         = (first == MacroSelWidth'(EnvMacros - 1));

  // Line L sits in macro L mod 4, so lines L and L+1 always use two macros and only
  // macro 0 can need the next row. Host reads use the macros of the responding copy only.
  for (genvar m = 0; m < EnvMacros; m++) begin : g_macro
    logic host_hit;
    logic engine_hit;

    assign host_hit = (env_write || (env_read && Responder)) && (host_macro == MacroSelWidth'(m));
    assign engine_hit = engine_valid &&
        ((first == MacroSelWidth'(m)) || (second == MacroSelWidth'(m)));

    assign macro_en[m] = host_hit || engine_hit;
    assign macro_write[m] = host_hit && host.write;
    if (m == 0) begin : g_wrap
      assign macro_addr[m] = host_hit ? host_row : row + RowWidth'(wrap);
    end else begin : g_same_row
      assign macro_addr[m] = host_hit ? host_row : row;
    end

    kq_ram_sp #(
        .Depth(EnvMacroDepth),
        .Width(LineWidth)
    ) u_ram (
        .clk  (clk),
        .en   (macro_en[m]),
        .write(macro_write[m]),
        .addr (macro_addr[m]),
        .wdata(host.wdata),
        .rdata(macro_rdata[m])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      first_q   <= '0;
    end else begin
      pending_q <= engine_valid;
      first_q   <= first;
    end
  end

  always_ff @(posedge clk) begin
    if (pending_q) begin
      rd_data_q <= {macro_rdata[first_q+1'b1], macro_rdata[first_q]};
    end
  end

  assign env.rd_data = rd_data_q;

  // ===========================================================================
  // Descriptor table and count
  // ===========================================================================

  entry_t                                    entry_q    [1:NumEnvIds-1];
  env_desc_t [ NumEnvIds-1:0]                desc_table;
  logic      [ DescLines-1:0][LineWidth-1:0] desc_lines;
  logic      [EnvIdWidth-1:0]                count_q;

  // Unwritten entries read as length 0, which the decoder rejects as out of range.
  for (genvar id = 1; id < NumEnvIds; id++) begin : g_entry
    localparam int EntryBase = EntryWidth * (id % EntriesPerLine);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_q[id] <= '0;
      end else if (desc_write && (host_desc_line == DescLineWidth'(id / EntriesPerLine))) begin
        entry_q[id].start        <= host.wdata[EntryBase+DescStartLsb+:EnvAddrWidth];
        entry_q[id].length       <= host.wdata[EntryBase+DescLengthLsb+:EnvLenWidth];
        entry_q[id].stretch_code <= host.wdata[EntryBase+DescStretchLsb+:StretchCodeWidth];
      end
    end

    assign desc_table[id] = '{
            flat: 1'b0,
            start: entry_q[id].start,
            length: entry_q[id].length,
            stretch: StretchWidth'(entry_q[id].stretch_code) + 1'b1
        };
    assign desc_lines[id/EntriesPerLine][EntryWidth*(id%EntriesPerLine)+:EntryWidth] = pack_entry(
        entry_q[id]
    );
  end

  // ID 0 is the flat envelope and reads as zero
  assign desc_table[0] = '{
          flat: 1'b1,
          start: '0,
          length: EnvLenWidth'(1),
          stretch: StretchWidth'(1)
      };
  assign desc_lines[0][EntryWidth-1:0] = '0;

  // The count is registered again here so that the decoder reads a local flop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= share.count;
    end
  end

  assign env.desc  = desc_table;
  assign env.count = count_q;

  // ===========================================================================
  // Host responses
  // ===========================================================================

  if (Responder) begin : g_responder
    logic                     rsp_valid_q;
    logic                     rsp_error_q;
    logic                     env_read_q;
    logic                     desc_read_q;
    logic [MacroSelWidth-1:0] host_macro_q;
    logic [DescLineWidth-1:0] host_desc_line_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rsp_valid_q <= 1'b0;
        rsp_error_q <= 1'b0;
        env_read_q  <= 1'b0;
        desc_read_q <= 1'b0;
      end else begin
        rsp_valid_q <= host.valid;
        rsp_error_q <= host.valid && !host_accept;
        env_read_q  <= env_read;
        desc_read_q <= desc_read;
      end
    end

    always_ff @(posedge clk) begin
      host_macro_q     <= host_macro;
      host_desc_line_q <= host_desc_line;
    end

    // The table is read a cycle after the request, which still gives the requested value
    // because a write in that cycle only lands at its end.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        host.rsp_valid <= 1'b0;
        host.rsp_error <= 1'b0;
        host.rsp_rdata <= '0;
      end else begin
        host.rsp_valid <= rsp_valid_q;
        host.rsp_error <= rsp_error_q;
        if (env_read_q) begin
          host.rsp_rdata <= macro_rdata[host_macro_q];
        end else if (desc_read_q) begin
          host.rsp_rdata <= desc_lines[host_desc_line_q];
        end else begin
          host.rsp_rdata <= '0;
        end
      end
    end
  end else begin : g_silent
    assign host.rsp_valid = 1'b0;
    assign host.rsp_error = 1'b0;
    assign host.rsp_rdata = '0;

    // Only the responding copy reads the table back.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_read_path;
    assign unused_read_path = ^{desc_read, desc_lines};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  assign host.rsp_reset = 1'b0;

endmodule
