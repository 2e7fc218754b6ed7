// =============================================================================
// kq_env_chk.sv : bound assertions for kq_env
// =============================================================================

module kq_env_chk
  import kq_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  restart,
    input env_desc_t                                             desc,
    input logic                                                  flat_q,
    input logic        [      StretchWidth-1:0]                  stretch_q,
    input logic        [$clog2(MaxStretch)-1:0]                  rem_q,
    input logic        [      EnvAddrWidth-1:0]                  addr_q,
    input logic        [      EnvAddrWidth-1:0]                  last_q,
    input logic                                                  rd_valid,
    input logic                                                  live_s2,
    input logic                                                  flat_s2,
    input logic                                                  live_s4,
    input logic signed [          AmpWidth-1:0]                  target,
    input logic signed [          AmpWidth-1:0]                  held,
    input logic signed [          AmpWidth-1:0]                  level_s5 [Lanes],
    input logic        [         SlewWidth-1:0]                  slew,
    input logic                                                  dc_mode,
    input logic signed [             Lanes-1:0][SampleWidth-1:0] out_i,
    input logic signed [             Lanes-1:0][SampleWidth-1:0] out_q,
    input logic                                                  out_zero,
    input logic                                                  out_clear
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic bit between(input int value, input int bound_a, input int bound_b);
    return (value >= ((bound_a < bound_b) ? bound_a : bound_b)) &&
        (value <= ((bound_a < bound_b) ? bound_b : bound_a));
  endfunction

  function automatic int magnitude(input int value);
    return (value < 0) ? -value : value;
  endfunction

  // ===========================================================================
  // Descriptor and position
  // ===========================================================================

  a_descriptor_range :
  assert property (restart && !desc.flat |->
      desc.length != '0 && int'(desc.length) <= EnvDepth &&
      desc.stretch != '0 && int'(desc.stretch) <= MaxStretch &&
      int'(desc.start) + int'(desc.length) <= EnvDepth)
  else $error("kq_env_chk: envelope restart with an out-of-range descriptor");

  a_position :
  assert property (!flat_q |-> StretchWidth'(rem_q) < stretch_q && addr_q <= last_q)
  else $error("kq_env_chk: envelope position rem %0d addr %0d past its limits", rem_q, addr_q);

  // ===========================================================================
  // Envelope reads
  // ===========================================================================

  a_read_returned :
  assert property (live_s2 && !flat_s2 |-> $past(rd_valid, EnvRdLatency))
  else $error("kq_env_chk: window selected without a read two cycles earlier");

  // ===========================================================================
  // Slew limiter
  // ===========================================================================

  a_level_off :
  assert property (!live_s4 |=> held == '0)
  else $error("kq_env_chk: DC level not zero after an off cycle");

  for (genvar k = 0; k < Lanes; k++) begin : g_lane
    a_level_interval :
    assert property (live_s4 |=> between(int'(level_s5[k]), int'($past(held)), int'($past(target))))
    else $error("kq_env_chk: lane %0d level %0d outside [y, A]", k, level_s5[k]);

    a_level_step :
    assert property (live_s4 && slew != '0 |=> magnitude(
        int'(level_s5[k]) - int'($past(held))
    ) <= (k + 1) * int'($past(
        slew
    )))
    else $error("kq_env_chk: lane %0d level moved more than %0d r", k, k + 1);

    a_level_unlimited :
    assert property (live_s4 && slew == '0 |=> level_s5[k] == $past(target))
    else $error("kq_env_chk: lane %0d level differs from A without a slew limit", k);
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  a_clear_follows_zero :
  assert property (out_clear == out_zero)
  else $error("kq_env_chk: clear and zero differ");

  a_masked_exact_zero :
  assert property (out_zero |-> out_i == '0 && out_q == '0)
  else $error("kq_env_chk: masked samples are not zero");

  a_dc_quadrature_zero :
  assert property (dc_mode |-> out_q == '0)
  else $error("kq_env_chk: Q not zero in DC mode");

  a_output_known :
  assert property (!$isunknown({out_zero, out_clear, out_i, out_q}))
  else $error("kq_env_chk: unknown output");

endmodule

bind kq_env kq_env_chk u_kq_env_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .restart  (restart),
    .desc     (desc),
    .flat_q   (u_interp.flat_q),
    .stretch_q(u_interp.stretch_q),
    .rem_q    (u_interp.rem_q),
    .addr_q   (u_interp.addr_q),
    .last_q   (u_interp.last_q),
    .rd_valid (env_rd.rd_valid),
    .live_s2  (u_interp.live_pipe[2]),
    .flat_s2  (u_interp.flat_pipe[2]),
    .live_s4  (u_interp.live_pipe[4]),
    .target   (u_mix.amp_pipe[4]),
    .held     (u_mix.level_s5[Lanes-1]),
    .level_s5 (u_mix.level_s5),
    .slew     (slew),
    .dc_mode  (dc_mode),
    .out_i    (out.i),
    .out_q    (out.q),
    .out_zero (out.zero),
    .out_clear(out.clear)
);
