// =============================================================================
// kq_env_mem_chk.sv : bound assertions for kq_env_mem
// =============================================================================

module kq_env_mem_chk
  import kq_pkg::*;
#(
    parameter  bit Responder     = 1'b1,
    localparam int MacroSelWidth = $clog2(EnvMacros),
    localparam int RowWidth      = $clog2(EnvMacroDepth)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             locked,
    input logic      [      EnvIdWidth-1:0] shared_count,
    input logic                             host_valid,
    input logic                             host_write,
    input logic      [MemLineAddrWidth-1:0] host_line,
    input logic                             rsp_valid,
    input logic                             rsp_error,
    input logic                             engine_valid,
    input logic      [EnvLineAddrWidth-1:0] engine_line,
    input logic      [     2*LineWidth-1:0] rd_data,
    input logic                             macro_en    [EnvMacros],
    input logic                             macro_write [EnvMacros],
    input logic      [        RowWidth-1:0] macro_addr  [EnvMacros],
    input logic      [       LineWidth-1:0] macro_rdata [EnvMacros],
    input env_desc_t [       NumEnvIds-1:0] desc,
    input logic      [      EnvIdWidth-1:0] count
);

  localparam int DescSelectBit = MemLineAddrWidth - 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Host responses
  // ===========================================================================

  if (Responder) begin : g_responder
    logic allowed;

    assign allowed = host_valid && !locked;

    a_rsp_latency :
    assert property (host_valid |-> ##MemRspLatency rsp_valid)
    else $error("kq_env_mem_chk: no response %0d cycles after a request", MemRspLatency);

    a_rsp_origin :
    assert property (rsp_valid |-> $past(host_valid, MemRspLatency))
    else $error("kq_env_mem_chk: response without a request");

    a_locked_refused :
    assert property (host_valid && !allowed |-> ##MemRspLatency rsp_error)
    else $error("kq_env_mem_chk: access while locked was not refused");

    a_open_accepted :
    assert property (allowed |-> ##MemRspLatency !rsp_error)
    else $error("kq_env_mem_chk: allowed access was refused");
  end else begin : g_silent
    a_silent :
    assert property (!rsp_valid && !rsp_error)
    else $error("kq_env_mem_chk: a copy other than copy 0 answered the host");
  end

  // ===========================================================================
  // Macro ports
  // ===========================================================================

  logic [MacroSelWidth-1:0] first;
  logic [MacroSelWidth-1:0] second;
  logic [     RowWidth-1:0] row;
  logic [MacroSelWidth-1:0] first_q;
  logic                     pending_q;
  logic                     returning_q;
  logic [  2*LineWidth-1:0] expect_q;

  assign first  = engine_line[MacroSelWidth-1:0];
  assign second = first + 1'b1;
  assign row    = engine_line[EnvLineAddrWidth-1:MacroSelWidth];

  for (genvar m = 0; m < EnvMacros; m++) begin : g_macro
    logic engine_needs;

    assign engine_needs = engine_valid &&
        ((first == MacroSelWidth'(m)) || (second == MacroSelWidth'(m)));

    a_host_write_allowed :
    assert property (macro_write[m] |->
        host_valid && host_write && !host_line[DescSelectBit] && !locked)
    else $error("kq_env_mem_chk: macro %0d written while locked", m);

    a_locked_macro_use :
    assert property (locked && macro_en[m] |-> engine_needs && !macro_write[m])
    else $error("kq_env_mem_chk: host reached macro %0d while locked", m);

    a_engine_port :
    assert property (engine_needs |-> macro_en[m] && !macro_write[m] &&
        macro_addr[m] == row + RowWidth'(second == MacroSelWidth'(m) && second == '0))
    else $error("kq_env_mem_chk: macro %0d not set up for the engine read", m);
  end

  // reference for the returned line pair
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q   <= 1'b0;
      returning_q <= 1'b0;
      first_q     <= '0;
    end else begin
      pending_q   <= engine_valid;
      returning_q <= pending_q;
      first_q     <= first;
    end
    if (pending_q) begin
      expect_q <= {macro_rdata[first_q+1'b1], macro_rdata[first_q]};
    end
  end

  a_read_return :
  assert property (returning_q |-> rd_data == expect_q)
  else $error("kq_env_mem_chk: read data not returned after %0d cycles", EnvRdLatency);

  // ===========================================================================
  // Descriptor table and count
  // ===========================================================================

  logic table_write;

  assign table_write = host_valid && host_write && host_line[DescSelectBit] && !locked;

  a_table_hold :
  assert property (!table_write |=> $stable(desc))
  else $error("kq_env_mem_chk: descriptor table changed without an allowed write");

  // The first decode of a run reads the table in the cycle the lock arrives.
  a_table_locked :
  assert property (locked |=> $stable(desc))
  else $error("kq_env_mem_chk: descriptor table changed while locked");

  a_flat_entry :
  assert property (desc[0].flat && desc[0].length == EnvLenWidth'(1) &&
      desc[0].stretch == StretchWidth'(1))
  else $error("kq_env_mem_chk: ID 0 is not the flat envelope");

  // The copy holds the ENV_COUNT reset value in the cycle after a reset.
  a_count_copy :
  assert property (count == ($past(rst_n) ? $past(shared_count) : '0))
  else $error("kq_env_mem_chk: count copy does not follow the shared count");

endmodule

bind kq_env_mem kq_env_mem_chk #(
    .Responder(Responder)
) u_kq_env_mem_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .locked      (share.locked),
    .shared_count(share.count),
    .host_valid  (host.valid),
    .host_write  (host.write),
    .host_line   (host.line),
    .rsp_valid   (host.rsp_valid),
    .rsp_error   (host.rsp_error),
    .engine_valid(engine_valid),
    .engine_line (engine_line),
    .rd_data     (rd_data_q),
    .macro_en    (macro_en),
    .macro_write (macro_write),
    .macro_addr  (macro_addr),
    .macro_rdata (macro_rdata),
    .desc        (desc_table),
    .count       (count_q)
);
