// =============================================================================
// kq_outcome.sv : outcome register with tags and delivery delay
// =============================================================================

module kq_outcome
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ownership from the arbiter, one cycle ahead of the start
    input logic [NumResultBits-1:0] own_next,
    input logic [NumResultBits-1:0] refuse_next,

    // results, in the write cycle
    input logic [     NumInputs-1:0] result_valid,
    input logic [ResultBitWidth-1:0] result_bit    [NumInputs],
    input logic [     NumInputs-1:0] result_value,
    input logic [     NumInputs-1:0] result_invalid,
    input logic [      TagWidth-1:0] result_tag    [NumInputs],

    output logic [TagWidth-1:0] tag[NumResultBits],
    output logic [NumInputs-1:0] stale,
    output logic [ResultBitWidth-1:0] stale_bit[NumInputs],

    // register state, for the host views
    output logic [NumResultBits-1:0] valid,
    output logic [NumResultBits-1:0] value,
    output logic [NumResultBits-1:0] invalid,
    output logic [NumResultBits-1:0] pending,

    // state of the next cycle, for the channels
    output logic [NumResultBits-1:0] valid_next,
    output logic [NumResultBits-1:0] value_next,
    output logic [NumResultBits-1:0] invalid_next,
    output logic [NumResultBits-1:0] pending_next,
    output logic [NumResultBits-1:0] delivered_next
);

  // The write stage and the outcome flops make the delivery delay.
  if (LDeliver != 2) begin : g_deliver_check
    $error("kq_outcome: built for a delivery delay of 2 cycles, not %0d", LDeliver);
  end

  logic [ NumResultBits-1:0] own_start;
  logic [ NumResultBits-1:0] refuse;

  // ===========================================================================
  // Write
  // ===========================================================================

  logic [     NumInputs-1:0] current;
  logic [ResultBitWidth-1:0] take_bit_q    [NumInputs];
  logic [     NumInputs-1:0] cancel;
  logic [     NumInputs-1:0] take;
  logic [ NumResultBits-1:0] write;
  logic [ NumResultBits-1:0] write_value;
  logic [ NumResultBits-1:0] write_invalid;

  // A result counts only while its bit is pending under the same tag. An RDO
  // that takes the bit before the delivery makes the result stale as well, so
  // the tag is checked again in the write stage below.
  for (genvar i = 0; i < NumInputs; i++) begin : g_input
    assign current[i] = result_valid[i] && pending[result_bit[i]] &&
        (result_tag[i] == tag[result_bit[i]]) && !own_next[result_bit[i]];
  end

  // A refused RDO started this cycle and holds the newest tag, so it writes
  // first. Two results on one bit can only meet after a tag wrap, and then
  // the lower input is kept.
  always_comb begin
    write         = refuse;
    write_value   = '0;
    write_invalid = refuse;
    for (int i = 0; i < NumInputs; i++) begin
      take[i] = current[i] && !write[result_bit[i]];
      if (take[i]) begin
        write[result_bit[i]]         = 1'b1;
        write_value[result_bit[i]]   = result_value[i];
        write_invalid[result_bit[i]] = result_invalid[i];
      end
    end
  end

  assign stale = (result_valid & ~take) | cancel;

  // A result dropped in the write cycle wins the log over a delivery
  // cancelled in the same cycle, and the counters see both.
  for (genvar i = 0; i < NumInputs; i++) begin : g_stale_bit
    assign stale_bit[i] = (result_valid[i] && !take[i]) ? result_bit[i] : take_bit_q[i];
  end

  // ===========================================================================
  // Tags and write stage
  // ===========================================================================

  logic [NumResultBits-1:0] written;
  logic [NumResultBits-1:0] written_value;
  logic [NumResultBits-1:0] written_invalid;
  logic [NumResultBits-1:0] delivered;
  logic [    NumInputs-1:0] take_q;

  // recheck in the write stage
  for (genvar i = 0; i < NumInputs; i++) begin : g_cancel
    assign cancel[i] = take_q[i] && own_next[take_bit_q[i]];
  end

  assign delivered = written & ~own_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_start       <= '0;
      refuse          <= '0;
      take_q          <= '0;
      written         <= '0;
      written_value   <= '0;
      written_invalid <= '0;
      for (int b = 0; b < NumResultBits; b++) begin
        tag[b] <= '0;
      end
    end else begin
      own_start       <= own_next;
      refuse          <= refuse_next;
      written         <= write;
      written_value   <= write_value;
      written_invalid <= write_invalid;
      take_q          <= take;
      for (int i = 0; i < NumInputs; i++) begin
        take_bit_q[i] <= result_bit[i];
      end
      for (int b = 0; b < NumResultBits; b++) begin
        tag[b] <= tag[b] + TagWidth'(own_next[b]);
      end
    end
  end

  // ===========================================================================
  // Delivery
  // ===========================================================================

  // A delivery leaves the bit pending when a later RDO took it after the
  // write, because that RDO's window is still open.
  assign valid_next     = valid | delivered;
  assign value_next     = (value & ~delivered) | (written_value & delivered);
  assign invalid_next   = (invalid & ~delivered) | (written_invalid & delivered);
  assign pending_next   = own_next | (pending & ~(delivered & ~own_start));
  assign delivered_next = delivered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid   <= '0;
      value   <= '0;
      invalid <= '0;
      pending <= '0;
    end else begin
      valid   <= valid_next;
      value   <= value_next;
      invalid <= invalid_next;
      pending <= pending_next;
    end
  end

endmodule
