// =============================================================================
// kq_mem_gather.sv : write beats gathered into line operations
// =============================================================================

module kq_mem_gather
  import kq_pkg::*;
#(
    parameter int NumTargets = NumChannels + 1 + NumInputs,
    parameter int BurstTagWidth = 2,
    parameter int LenWidth = 8,
    parameter int SizeWidth = 2,
    parameter int BeatWidth = 64,

    localparam int BeatBytes = BeatWidth / 8,
    localparam int LineBytes = LineWidth / 8
) (
    input logic clk,
    input logic rst_n,

    input  logic                     burst_valid,
    output logic                     burst_pop,
    input  logic [BurstTagWidth-1:0] burst_tag,
    input  logic [ MemAddrWidth-1:0] burst_addr,
    input  logic [     LenWidth-1:0] burst_len,
    input  logic [    SizeWidth-1:0] burst_size,
    input  logic                     burst_fixed,
    input  logic                     burst_bad,

    input  logic                 beat_valid,
    output logic                 beat_pop,
    input  logic [BeatWidth-1:0] beat_data,
    input  logic [BeatBytes-1:0] beat_strobe,

    output logic                        op_valid,
    input  logic                        op_taken,
    output logic                        op_memory,
    output logic                        op_bad,
    output logic                        op_full,
    output logic [      NumTargets-1:0] op_target,
    output logic [MemLineAddrWidth-1:0] op_line,
    output logic [       LineWidth-1:0] op_data,
    output logic [       LineBytes-1:0] op_strobe,
    output logic [  ErrDetailWidth-1:0] op_detail,
    output logic [   BurstTagWidth-1:0] op_tag,
    output logic                        op_last
);

  localparam int LineLsb = $clog2(LineBytes);
  localparam int WordLsb = $clog2(BeatBytes);
  localparam int DetailLsb = MemAddrWidth - ErrDetailWidth;

  logic                        active;
  logic [   BurstTagWidth-1:0] tag;
  logic [    MemAddrWidth-1:0] addr;
  logic [        LenWidth-1:0] beats_left;
  logic [       SizeWidth-1:0] size;
  logic                        fixed;
  logic                        bad;

  logic                        mapped;
  logic [      NumTargets-1:0] target;
  logic [MemLineAddrWidth-1:0] line;
  logic [    MemAddrWidth-1:0] next_addr;
  logic                        line_end;

  logic                        last_beat;
  logic                        closes_group;
  logic                        op_free;
  logic                        take;

  logic                        group_open;
  logic [       LineWidth-1:0] group_data;
  logic [       LineBytes-1:0] group_strobe;
  logic [  ErrDetailWidth-1:0] group_detail;
  logic [       LineWidth-1:0] merged_data;
  logic [       LineBytes-1:0] merged_strobe;

  // ===========================================================================
  // Beat decode
  // ===========================================================================

  kq_mem_beat #(
      .NumTargets(NumTargets),
      .SizeWidth (SizeWidth)
  ) u_beat (
      .addr     (addr),
      .size     (size),
      .fixed    (fixed),
      .mapped   (mapped),
      .target   (target),
      .line     (line),
      .next_addr(next_addr),
      .line_end (line_end)
  );

  // A bad burst is one group, so it becomes one operation and one log entry.
  assign last_beat    = (beats_left == '0);
  assign closes_group = last_beat || (!bad && line_end);
  assign op_free      = !op_valid || op_taken;
  assign take         = active && beat_valid && (!closes_group || op_free);
  assign beat_pop     = take;
  assign burst_pop    = burst_valid && (!active || (take && last_beat));

  // ===========================================================================
  // Burst
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (burst_pop) begin
      active <= 1'b1;
    end else if (take && last_beat) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_pop) begin
      tag        <= burst_tag;
      addr       <= burst_addr;
      beats_left <= burst_len;
      size       <= burst_size;
      fixed      <= burst_fixed;
      bad        <= burst_bad;
    end else if (take) begin
      addr       <= next_addr;
      beats_left <= beats_left - 1'b1;
    end
  end

  // ===========================================================================
  // Line merge
  // ===========================================================================

  always_comb begin
    merged_data   = group_data;
    merged_strobe = group_strobe;
    for (int b = 0; b < LineBytes; b++) begin
      if (b / BeatBytes == int'(addr[LineLsb-1:WordLsb]) && beat_strobe[b%BeatBytes]) begin
        merged_data[8*b+:8] = beat_data[8*(b%BeatBytes)+:8];
        merged_strobe[b]    = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_open   <= 1'b0;
      group_strobe <= '0;
    end else if (take) begin
      group_open   <= !closes_group;
      group_strobe <= closes_group ? '0 : merged_strobe;
    end
  end

  always_ff @(posedge clk) begin
    if (take && !closes_group) begin
      group_data <= merged_data;
      if (!group_open) begin
        group_detail <= addr[MemAddrWidth-1:DetailLsb];
      end
    end
  end

  // ===========================================================================
  // Line operation
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else if (take && closes_group) begin
      op_valid <= 1'b1;
    end else if (op_taken) begin
      op_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take && closes_group) begin
      op_memory <= mapped && !bad;
      op_bad    <= bad;
      op_full   <= (merged_strobe == '1);
      op_target <= bad ? '0 : target;
      op_line   <= line;
      op_data   <= merged_data;
      op_strobe <= merged_strobe;
      op_detail <= group_open ? group_detail : addr[MemAddrWidth-1:DetailLsb];
      op_tag    <= tag;
      op_last   <= last_beat;
    end
  end

endmodule
