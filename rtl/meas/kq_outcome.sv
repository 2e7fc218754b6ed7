// =============================================================================
// kq_outcome.sv : outcome register, one cycle ahead, with tags
// =============================================================================

module kq_outcome
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // owners of RDOs starting in t+2 and t+1, invalid writes of cycle t
    input logic [NumResultBits-1:0] own_ahead,
    input logic [NumResultBits-1:0] own_soon,
    input logic [NumResultBits-1:0] refuse,

    // results, in the write cycle
    input logic [     NumInputs-1:0] result_valid,
    input logic [ResultBitWidth-1:0] result_bit    [NumInputs],
    input logic [     NumInputs-1:0] result_value,
    input logic [     NumInputs-1:0] result_invalid,
    input logic [      TagWidth-1:0] result_tag    [NumInputs],

    output logic [ TagWidth-1:0] tag  [NumResultBits],
    output logic [NumInputs-1:0] stale,

    // outcome register of the next cycle, for the channels
    output logic [NumResultBits-1:0] view_valid,
    output logic [NumResultBits-1:0] view_value,
    output logic [NumResultBits-1:0] view_invalid,
    output logic [NumResultBits-1:0] view_pending,
    output logic [NumResultBits-1:0] view_delivered,

    // outcome register, for the host
    output logic [NumResultBits-1:0] valid,
    output logic [NumResultBits-1:0] value,
    output logic [NumResultBits-1:0] invalid,
    output logic [NumResultBits-1:0] pending
);

  // A write in cycle t reaches the view at the end of t and the register one
  // cycle later, which makes the delivery delay.
  if (LDeliver != 2) begin : g_deliver_check
    $error("kq_outcome: built for a delivery delay of 2 cycles, not %0d", LDeliver);
  end

  // ===========================================================================
  // Write
  // ===========================================================================

  logic [    NumInputs-1:0] current;
  logic [    NumInputs-1:0] take;
  logic [NumResultBits-1:0] later_owner;
  logic [NumResultBits-1:0] write;
  logic [NumResultBits-1:0] write_value;
  logic [NumResultBits-1:0] write_invalid;
  logic [NumResultBits-1:0] deliver;

  // Any RDO that owns the bit by the delivery cycle makes the write stale.
  // The tags of the view already count owners up to t+1.
  assign later_owner = own_soon | own_ahead;

  for (genvar i = 0; i < NumInputs; i++) begin : g_input
    assign current[i] = result_valid[i] && view_pending[result_bit[i]] &&
        (result_tag[i] == tag[result_bit[i]]) && !later_owner[result_bit[i]];
  end

  // An invalid write from the start cycle holds the newest tag, so it goes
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

  assign stale   = result_valid & ~take;
  assign deliver = write & ~later_owner;

  // ===========================================================================
  // View and tags
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      view_valid     <= '0;
      view_value     <= '0;
      view_invalid   <= '0;
      view_pending   <= '0;
      view_delivered <= '0;
      for (int b = 0; b < NumResultBits; b++) begin
        tag[b] <= '0;
      end
    end else begin
      view_valid     <= view_valid | deliver;
      view_value     <= (view_value & ~deliver) | (write_value & deliver);
      view_invalid   <= (view_invalid & ~deliver) | (write_invalid & deliver);
      view_pending   <= own_ahead | (view_pending & ~deliver);
      view_delivered <= deliver;
      for (int b = 0; b < NumResultBits; b++) begin
        tag[b] <= tag[b] + TagWidth'(own_ahead[b]);
      end
    end
  end

  // ===========================================================================
  // Register
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid   <= '0;
      value   <= '0;
      invalid <= '0;
      pending <= '0;
    end else begin
      valid   <= view_valid;
      value   <= view_value;
      invalid <= view_invalid;
      pending <= view_pending;
    end
  end

endmodule
