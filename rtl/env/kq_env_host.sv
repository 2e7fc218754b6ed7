// =============================================================================
// kq_env_host.sv : envelope lock, ENV_COUNT and host fan-out
// =============================================================================

module kq_env_host
  import kq_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [NumChannels-1:0] prime,

    kq_run_if.monitor      run,
    kq_reg_if.slave        regs,
    kq_mem_if.slave        host,
    kq_mem_if.master       copies[NumChannels],
    kq_env_share_if.source share
);

  // ===========================================================================
  // Lock
  // ===========================================================================

  logic busy_any;
  logic lock_next;
  logic locked_q;

  // A prime in flight counts as busy because the channel state follows a cycle
  // later. The registered lock therefore rises with busy at the copies and
  // falls one cycle after the last channel leaves busy.
  assign busy_any  = |run.busy;
  assign lock_next = busy_any || |prime;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
    end else begin
      locked_q <= lock_next;
    end
  end

  // ===========================================================================
  // ENV_COUNT
  // ===========================================================================

  logic                  reg_hit;
  logic                  reg_refused;
  logic [EnvIdWidth-1:0] count_q;

  assign reg_hit     = regs.valid && (regs.addr[7:2] == RegEnvCount[7:2]);
  assign reg_refused = reg_hit && regs.write && lock_next;

  // The window base is matched upstream, and the other data and strobe bits are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_reg_bits;
  assign unused_reg_bits = ^{regs.addr[15:8], regs.addr[1:0], regs.wdata[31:EnvIdWidth],
                             regs.wstrb[3:1]};
  /* verilator lint_on UNUSEDSIGNAL */

  // The channel copies take the count a cycle later, so a write is also
  // refused in the prime cycle. Otherwise the first decode of the run could
  // still see the old count.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (reg_hit && regs.write && !lock_next && regs.wstrb[0]) begin
      count_q <= regs.wdata[EnvIdWidth-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack        <= 1'b0;
      regs.error      <= 1'b0;
      regs.error_code <= ERR_NONE;
      regs.rdata      <= '0;
    end else begin
      regs.ack        <= reg_hit;
      regs.error      <= reg_refused;
      regs.error_code <= reg_refused ? ERR_REG_LOCKED : ERR_NONE;
      regs.rdata      <= (reg_hit && !regs.write) ? RegDataWidth'(count_q) : '0;
    end
  end

  assign share.locked = locked_q;
  assign share.count  = count_q;

  // ===========================================================================
  // Host fan-out
  // ===========================================================================

  // The request leaves the memory port registers and reaches every copy in the
  // same cycle. Copy 0 answers for all of them.
  for (genvar c = 0; c < NumChannels; c++) begin : g_copy
    assign copies[c].valid = host.valid;
    assign copies[c].write = host.write;
    assign copies[c].rmw   = host.rmw;
    assign copies[c].line  = host.line;
    assign copies[c].wdata = host.wdata;
  end

  assign host.rsp_valid = copies[0].rsp_valid;
  assign host.rsp_error = copies[0].rsp_error;
  assign host.rsp_reset = copies[0].rsp_reset;
  assign host.rsp_rdata = copies[0].rsp_rdata;

endmodule
