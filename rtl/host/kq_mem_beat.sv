// =============================================================================
// kq_mem_beat.sv : AXI4 beat address decode and step
// =============================================================================

module kq_mem_beat
  import kq_pkg::*;
#(
    parameter int NumTargets = NumChannels + 1 + NumInputs,
    parameter int SizeWidth  = 2
) (
    input  logic [    MemAddrWidth-1:0] addr,
    input  logic [       SizeWidth-1:0] size,
    input  logic                        fixed,
    output logic                        mapped,
    output logic [      NumTargets-1:0] target,
    output logic [MemLineAddrWidth-1:0] line,
    output logic [    MemAddrWidth-1:0] next_addr,
    output logic                        line_end
);

  localparam int AddrMsb = MemAddrWidth - 1;
  localparam int LineLsb = $clog2(LineWidth / 8);
  localparam int BankBit = $clog2(MemProgBankSpan);
  localparam int ChannelLsb = $clog2(MemProgChanSpan);
  localparam int ProgTopLsb = ChannelLsb + ChannelIdWidth;
  localparam int EnvTopLsb = $clog2(MemEnvSpan);
  localparam int DescTopLsb = $clog2(MemDescSpan);
  localparam int DescSelectBit = MemLineAddrWidth - 1;
  localparam int InputIdWidth = $clog2(NumInputs);
  localparam int InputLsb = $clog2(MemWeightSpan);
  localparam int WeightTopLsb = InputLsb + InputIdWidth;
  localparam int EnvTarget = NumChannels;
  localparam int WeightTarget = NumChannels + 1;
  localparam int StepWidth = 1 << SizeWidth;

  logic                      prog_hit;
  logic                      env_hit;
  logic                      desc_hit;
  logic                      weight_hit;
  logic [ChannelIdWidth-1:0] channel;
  logic [  InputIdWidth-1:0] weight_input;
  logic [     StepWidth-1:0] step;
  logic [     StepWidth-1:0] step_mask;

  // ===========================================================================
  // Regions
  // ===========================================================================

  assign prog_hit     = addr[AddrMsb:ProgTopLsb] == MemProgBase[AddrMsb:ProgTopLsb];
  assign env_hit      = addr[AddrMsb:EnvTopLsb] == MemEnvBase[AddrMsb:EnvTopLsb];
  assign desc_hit     = addr[AddrMsb:DescTopLsb] == MemDescBase[AddrMsb:DescTopLsb];
  assign weight_hit   = addr[AddrMsb:WeightTopLsb] == MemWeightBase[AddrMsb:WeightTopLsb];
  assign channel      = addr[ProgTopLsb-1:ChannelLsb];
  assign weight_input = addr[WeightTopLsb-1:InputLsb];
  assign mapped       = prog_hit || env_hit || desc_hit || weight_hit;

  always_comb begin
    target = '0;
    line   = '0;
    if (prog_hit) begin
      for (int c = 0; c < NumChannels; c++) begin
        target[c] = (channel == ChannelIdWidth'(c));
      end
      line = MemLineAddrWidth'(addr[BankBit:LineLsb]);
    end else if (env_hit) begin
      target[EnvTarget] = 1'b1;
      line = MemLineAddrWidth'(addr[EnvTopLsb-1:LineLsb]);
    end else if (desc_hit) begin
      target[EnvTarget] = 1'b1;
      line = MemLineAddrWidth'(addr[DescTopLsb-1:LineLsb]);
      line[DescSelectBit] = 1'b1;
    end else if (weight_hit) begin
      for (int i = 0; i < NumInputs; i++) begin
        target[WeightTarget+i] = (weight_input == InputIdWidth'(i));
      end
      line = MemLineAddrWidth'(addr[InputLsb-1:LineLsb]);
    end
  end

  // ===========================================================================
  // Next beat
  // ===========================================================================

  // INCR beats after the first are aligned to the size, so a beat ends its line
  // when the step carries out of the line offset.
  assign step      = StepWidth'(1) << size;
  assign step_mask = step - 1'b1;
  assign next_addr = fixed ? addr : (addr & ~MemAddrWidth'(step_mask)) + MemAddrWidth'(step);
  assign line_end  = !fixed && ((addr[LineLsb-1:0] | LineLsb'(step_mask)) == '1);

endmodule
