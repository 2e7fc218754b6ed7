// =============================================================================
// kq_outcome_formal.sv : tag and pending proof of kq_outcome
// =============================================================================

module kq_outcome_formal
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NumResultBits-1:0] own_ahead,
    input logic [NumResultBits-1:0] refuse,

    input logic [     NumInputs-1:0] result_valid,
    input logic [ResultBitWidth-1:0] result_bit    [NumInputs],
    input logic [     NumInputs-1:0] result_value,
    input logic [     NumInputs-1:0] result_invalid,
    input logic [      TagWidth-1:0] result_tag    [NumInputs]
);

  typedef logic [NumResultBits-1:0] bit_mask_t;

  bit_mask_t                 own_soon;
  bit_mask_t                 own_before;
  logic      [ TagWidth-1:0] tag            [NumResultBits];
  logic      [NumInputs-1:0] stale;
  bit_mask_t                 view_valid;
  bit_mask_t                 view_value;
  bit_mask_t                 view_invalid;
  bit_mask_t                 view_pending;
  bit_mask_t                 view_delivered;
  bit_mask_t                 valid;
  bit_mask_t                 value;
  bit_mask_t                 invalid;
  bit_mask_t                 pending;

  kq_outcome u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .own_ahead     (own_ahead),
      .own_soon      (own_soon),
      .refuse        (refuse),
      .result_valid  (result_valid),
      .result_bit    (result_bit),
      .result_value  (result_value),
      .result_invalid(result_invalid),
      .result_tag    (result_tag),
      .tag           (tag),
      .stale         (stale),
      .view_valid    (view_valid),
      .view_value    (view_value),
      .view_invalid  (view_invalid),
      .view_pending  (view_pending),
      .view_delivered(view_delivered),
      .valid         (valid),
      .value         (value),
      .invalid       (invalid),
      .pending       (pending)
  );

  // ===========================================================================
  // Arbitration side
  // ===========================================================================

  // Owners come two cycles ahead of the start cycle, and an invalid write
  // only comes from the owner starting in this cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_soon   <= '0;
      own_before <= '0;
    end else begin
      own_soon   <= own_ahead;
      own_before <= own_soon;
    end
  end

  always_comb begin
    assume ((refuse & ~own_before) == '0);
  end

  // ===========================================================================
  // Reference bits
  // ===========================================================================

  logic      [ TagWidth-1:0] newest        [NumResultBits];
  bit_mask_t                 open;
  bit_mask_t                 delivery;
  bit_mask_t                 delivery_last;
  bit_mask_t                 later_owner;
  logic      [NumInputs-1:0] old_tag;

  assign later_owner = own_ahead | own_soon;

  always_comb begin
    delivery = refuse;
    for (int i = 0; i < NumInputs; i++) begin
      old_tag[i] = result_tag[i] != newest[result_bit[i]];
      if (result_valid[i] && !old_tag[i] && open[result_bit[i]]) begin
        delivery[result_bit[i]] = 1'b1;
      end
    end
    delivery &= ~later_owner;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open          <= '0;
      delivery_last <= '0;
      for (int b = 0; b < NumResultBits; b++) begin
        newest[b] <= '0;
      end
    end else begin
      open          <= own_ahead | (open & ~delivery);
      delivery_last <= delivery;
      for (int b = 0; b < NumResultBits; b++) begin
        newest[b] <= newest[b] + TagWidth'(own_ahead[b]);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  bit_mask_t usable;
  bit_mask_t value_last;
  bit_mask_t invalid_last;
  bit_mask_t valid_last;
  logic      was_running;

  assign usable = view_valid & ~view_pending & ~view_invalid;

  always_ff @(posedge clk) begin
    was_running  <= rst_n;
    value_last   <= view_value;
    invalid_last <= view_invalid;
    valid_last   <= view_valid;
  end

  always_comb begin
    if (rst_n) begin
      for (int b = 0; b < NumResultBits; b++) begin
        assert (tag[b] == newest[b]);
      end

      // pending from the owner until the delivery of the newest tag
      assert (view_pending == open);
      assert ((open & usable) == '0);

      // a result with an old tag never writes
      for (int i = 0; i < NumInputs; i++) begin
        if (result_valid[i] && old_tag[i]) begin
          assert (stale[i]);
        end
      end

      if (was_running) begin
        assert (view_delivered == delivery_last);
        assert (((view_value ^ value_last) & ~delivery_last) == '0);
        assert (((view_invalid ^ invalid_last) & ~delivery_last) == '0);
        assert (((view_valid ^ valid_last) & ~delivery_last) == '0);
      end
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (result_valid[0] && old_tag[0] && open[result_bit[0]] && view_valid[result_bit[0]]);
      cover (view_delivered[3] && newest[3] == TagWidth'(2));
    end
  end

  // reset in the first cycle
  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    if (!past_valid) begin
      assume (!rst_n);
    end
  end

endmodule
