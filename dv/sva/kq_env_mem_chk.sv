// =============================================================================
// kq_env_mem_chk.sv : bound assertions for kq_env_mem
// =============================================================================

module kq_env_mem_chk
  import kq_pkg::*;
#(
    localparam int MacroSelWidth = $clog2(EnvMacros),
    localparam int RowWidth      = $clog2(EnvMacroDepth)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic      [     NumChannels-1:0] busy,
    input logic                             host_valid,
    input logic                             host_write,
    input logic                             host_rmw,
    input logic      [MemLineAddrWidth-1:0] host_line,
    input logic                             rsp_valid,
    input logic                             rsp_error,
    input logic                             engine_valid  [NumChannels],
    input logic      [EnvLineAddrWidth-1:0] engine_line   [NumChannels],
    input logic      [     2*LineWidth-1:0] rd_data       [NumChannels],
    input logic                             macro_en      [NumChannels][EnvMacros],
    input logic                             macro_write   [NumChannels][EnvMacros],
    input logic      [        RowWidth-1:0] macro_addr    [NumChannels][EnvMacros],
    input logic      [       LineWidth-1:0] macro_rdata   [NumChannels][EnvMacros],
    input logic                             reg_valid,
    input logic                             reg_write,
    input logic      [                 5:0] reg_offset,
    input logic      [      EnvIdWidth-1:0] reg_wdata,
    input logic                             reg_wstrb,
    input logic                             reg_ack,
    input logic                             reg_error,
    input err_code_e                        reg_error_code,
    input logic      [      EnvIdWidth-1:0] count,
    input logic                             env_read,
    input logic                             desc_read,
    input logic                             env_read_q,
    input logic                             desc_read_q
);

  localparam int DescSelectBit = MemLineAddrWidth - 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Read-modify-write model
  // ===========================================================================

  logic                        busy_any;
  logic                        open_q;
  logic [MemLineAddrWidth-1:0] open_line_q;
  logic                        continuation;
  logic                        allowed;

  assign busy_any = |busy;
  assign continuation = host_valid && host_write && host_rmw && open_q &&
      (host_line == open_line_q);
  assign allowed = host_valid && (!busy_any || continuation);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      open_line_q <= '0;
    end else if (host_valid && host_rmw && !host_write) begin
      open_q      <= !busy_any;
      open_line_q <= host_line;
    end else if (continuation) begin
      open_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Host responses
  // ===========================================================================

  a_rsp_latency :
  assert property (host_valid |-> ##MemRspLatency rsp_valid)
  else $error("kq_env_mem_chk: no response %0d cycles after a request", MemRspLatency);

  a_rsp_origin :
  assert property (rsp_valid |-> $past(host_valid, MemRspLatency))
  else $error("kq_env_mem_chk: response without a request");

  a_locked_refused :
  assert property (host_valid && !allowed |-> ##MemRspLatency rsp_error)
  else $error("kq_env_mem_chk: access while busy was not refused");

  a_open_accepted :
  assert property (allowed |-> ##MemRspLatency !rsp_error)
  else $error("kq_env_mem_chk: allowed access was refused");

  // ===========================================================================
  // Macro ports
  // ===========================================================================

  for (genvar c = 0; c < NumChannels; c++) begin : g_copy
    logic [MacroSelWidth-1:0] first;
    logic [MacroSelWidth-1:0] second;
    logic [     RowWidth-1:0] row;
    logic [MacroSelWidth-1:0] first_q;
    logic                     pending_q;
    logic                     returning_q;
    logic [  2*LineWidth-1:0] expect_q;

    assign first  = engine_line[c][MacroSelWidth-1:0];
    assign second = first + 1'b1;
    assign row    = engine_line[c][EnvLineAddrWidth-1:MacroSelWidth];

    for (genvar m = 0; m < EnvMacros; m++) begin : g_macro
      logic engine_needs;

      assign engine_needs = engine_valid[c] &&
          ((first == MacroSelWidth'(m)) || (second == MacroSelWidth'(m)));

      a_host_write_allowed :
      assert property (macro_write[c][m] |->
          host_valid && host_write && !host_line[DescSelectBit] &&
          (!busy_any || continuation))
      else $error("kq_env_mem_chk: copy %0d macro %0d written while locked", c, m);

      a_busy_macro_use :
      assert property (busy_any && macro_en[c][m] |->
          engine_needs || (macro_write[c][m] && continuation))
      else $error("kq_env_mem_chk: host reached copy %0d macro %0d while busy", c, m);

      a_engine_port :
      assert property (engine_needs |-> macro_en[c][m] && !macro_write[c][m] &&
          macro_addr[c][m] == row + RowWidth'(second == MacroSelWidth'(m) && second == '0))
      else $error("kq_env_mem_chk: copy %0d macro %0d not set up for the engine read", c, m);
    end

    // reference for the returned line pair
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_q   <= 1'b0;
        returning_q <= 1'b0;
        first_q     <= '0;
      end else begin
        pending_q   <= engine_valid[c];
        returning_q <= pending_q;
        first_q     <= first;
      end
      if (pending_q) begin
        expect_q <= {macro_rdata[c][first_q+1'b1], macro_rdata[c][first_q]};
      end
    end

    a_read_return :
    assert property (returning_q |-> rd_data[c] == expect_q)
    else
      $error("kq_env_mem_chk: copy %0d read data not returned after %0d cycles", c, EnvRdLatency);
  end

  // ===========================================================================
  // ENV_COUNT
  // ===========================================================================

  logic reg_hit;

  assign reg_hit = reg_valid && (reg_offset == RegEnvCount[7:2]);

  a_reg_ack :
  assert property (reg_ack == $past(reg_hit))
  else $error("kq_env_mem_chk: ENV_COUNT ack not one cycle after its request");

  a_reg_locked :
  assert property (reg_hit && reg_write && busy_any |=>
      reg_error && reg_error_code == ERR_REG_LOCKED && $stable(
      count
  ))
  else $error("kq_env_mem_chk: ENV_COUNT write while busy not refused");

  a_reg_write :
  assert property (reg_hit && reg_write && !busy_any && reg_wstrb |=> !reg_error && count == $past(
      reg_wdata
  ))
  else $error("kq_env_mem_chk: ENV_COUNT write lost");

  a_count_hold :
  assert property (!(reg_hit && reg_write) |=> $stable(count))
  else $error("kq_env_mem_chk: ENV_COUNT changed without a write");

  // ===========================================================================
  // Response select
  // ===========================================================================

  a_read_select :
  assert property (env_read_q == $past(env_read) && desc_read_q == $past(desc_read))
  else $error("kq_env_mem_chk: response select does not follow the accepted read");

endmodule

bind kq_env_mem kq_env_mem_chk u_kq_env_mem_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .busy          (run.busy),
    .host_valid    (host.valid),
    .host_write    (host.write),
    .host_rmw      (host.rmw),
    .host_line     (host.line),
    .rsp_valid     (host.rsp_valid),
    .rsp_error     (host.rsp_error),
    .engine_valid  (engine_valid),
    .engine_line   (engine_line),
    .rd_data       (rd_data_q),
    .macro_en      (macro_en),
    .macro_write   (macro_write),
    .macro_addr    (macro_addr),
    .macro_rdata   (macro_rdata),
    .reg_valid     (regs.valid),
    .reg_write     (regs.write),
    .reg_offset    (regs.addr[7:2]),
    .reg_wdata     (regs.wdata[EnvIdWidth-1:0]),
    .reg_wstrb     (regs.wstrb[0]),
    .reg_ack       (regs.ack),
    .reg_error     (regs.error),
    .reg_error_code(regs.error_code),
    .count         (count_q),
    .env_read      (env_read),
    .desc_read     (desc_read),
    .env_read_q    (env_read_q),
    .desc_read_q   (desc_read_q)
);
