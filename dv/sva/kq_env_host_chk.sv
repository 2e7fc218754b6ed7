// =============================================================================
// kq_env_host_chk.sv : bound assertions for kq_env_host
// =============================================================================

module kq_env_host_chk
  import kq_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic      [NumChannels-1:0] busy,
    input logic      [NumChannels-1:0] prime,
    input logic                        locked,
    input logic                        reg_valid,
    input logic                        reg_write,
    input logic      [            5:0] reg_offset,
    input logic      [ EnvIdWidth-1:0] reg_wdata,
    input logic                        reg_wstrb,
    input logic                        reg_ack,
    input logic                        reg_error,
    input err_code_e                   reg_error_code,
    input logic      [ EnvIdWidth-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic lock_any;
  logic reg_hit;

  assign lock_any = |busy || |prime;
  assign reg_hit  = reg_valid && (reg_offset == RegEnvCount[7:2]);

  // ===========================================================================
  // Lock
  // ===========================================================================

  a_lock_follows :
  assert property (##1 locked == $past(lock_any))
  else $error("kq_env_host_chk: lock does not follow busy and prime by one cycle");

  a_lock_covers_busy :
  assert property (|busy |-> locked)
  else $error("kq_env_host_chk: a channel is busy while the copies are unlocked");

  // ===========================================================================
  // ENV_COUNT
  // ===========================================================================

  // A request in a reset cycle is not answered.
  a_reg_ack :
  assert property (reg_ack == ($past(rst_n) && $past(reg_hit)))
  else $error("kq_env_host_chk: ENV_COUNT ack not one cycle after its request");

  a_reg_locked :
  assert property (reg_hit && reg_write && lock_any |=>
      reg_error && reg_error_code == ERR_REG_LOCKED && $stable(
      count
  ))
  else $error("kq_env_host_chk: ENV_COUNT write while busy not refused");

  a_reg_write :
  assert property (reg_hit && reg_write && !lock_any && reg_wstrb |=> !reg_error && count == $past(
      reg_wdata
  ))
  else $error("kq_env_host_chk: ENV_COUNT write lost");

  a_count_hold :
  assert property (!(reg_hit && reg_write) |=> $stable(count))
  else $error("kq_env_host_chk: ENV_COUNT changed without a write");

endmodule

bind kq_env_host kq_env_host_chk u_kq_env_host_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .busy          (run.busy),
    .prime         (prime),
    .locked        (locked_q),
    .reg_valid     (regs.valid),
    .reg_write     (regs.write),
    .reg_offset    (regs.addr[7:2]),
    .reg_wdata     (regs.wdata[EnvIdWidth-1:0]),
    .reg_wstrb     (regs.wstrb[0]),
    .reg_ack       (regs.ack),
    .reg_error     (regs.error),
    .reg_error_code(regs.error_code),
    .count         (count_q)
);
