// =============================================================================
// kq_env_mem_eqy.sv : flat-port shell of kq_env_mem for equivalence runs
// =============================================================================

module kq_env_mem_eqy
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                             rd_valid,
    input  logic      [EnvLineAddrWidth-1:0] rd_line,
    output logic      [     2*LineWidth-1:0] rd_data,
    output env_desc_t [       NumEnvIds-1:0] desc,
    output logic      [      EnvIdWidth-1:0] count,

    input  logic                        host_valid,
    input  logic                        host_write,
    input  logic                        host_rmw,
    input  logic [MemLineAddrWidth-1:0] host_line,
    input  logic [       LineWidth-1:0] host_wdata,
    output logic                        rsp_valid,
    output logic                        rsp_error,
    output logic [       LineWidth-1:0] rsp_rdata,

    input logic                  share_locked,
    input logic [EnvIdWidth-1:0] share_count
);

  // Both designs start with a reset cycle, because the two reset values of a
  // flop can only be told apart from the state after reset. The descriptor
  // table is shown as zero in that cycle, since its flops are still unset.
  logic started = 1'b0;
  logic core_rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign core_rst_n = rst_n && started;

  kq_env_if env ();
  kq_mem_if host ();
  kq_env_share_if share ();

  assign env.rd_valid = rd_valid;
  assign env.rd_line  = rd_line;
  assign rd_data      = env.rd_data;
  assign desc         = started ? env.desc : '0;
  assign count        = env.count;

  assign host.valid   = host_valid;
  assign host.write   = host_write;
  assign host.rmw     = host_rmw;
  assign host.line    = host_line;
  assign host.wdata   = host_wdata;
  assign rsp_valid    = host.rsp_valid;
  assign rsp_error    = host.rsp_error;
  assign rsp_rdata    = host.rsp_rdata;

  assign share.locked = share_locked;
  assign share.count  = share_count;

  kq_env_mem u_env_mem (
      .clk  (clk),
      .rst_n(core_rst_n),
      .env  (env),
      .host (host),
      .share(share)
  );

endmodule
