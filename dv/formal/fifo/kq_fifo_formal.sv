// =============================================================================
// kq_fifo_formal.sv : ordering and flag proof of kq_fifo
// =============================================================================

module kq_fifo_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       push,
    input logic [3:0] push_data,
    input logic       pop,
    input logic       tag_first,
    input logic       tag_second
);

  localparam int Width = 4;
  localparam int Depth = 4;
  localparam int CountWidth = $clog2(Depth + 1);

  logic                  full;
  logic                  empty;
  logic [     Width-1:0] pop_data;
  logic [CountWidth-1:0] count;

  kq_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  // ===========================================================================
  // Reference occupancy
  // ===========================================================================

  logic                  started;
  logic                  push_accept;
  logic                  pop_accept;
  logic [CountWidth-1:0] entries;

  assign pop_accept  = pop && !empty;
  assign push_accept = push && (!full || pop_accept);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b1;
      entries <= '0;
    end else begin
      entries <= entries + CountWidth'(push_accept) - CountWidth'(pop_accept);
    end
  end

  // ===========================================================================
  // Two watched words
  // ===========================================================================

  // Any two accepted pushes, picked by the solver through the tag inputs, must
  // leave once each, in order and with the values they were pushed with.
  logic [Width-1:0] first_data;
  logic [Width-1:0] second_data;

  logic [CountWidth-1:0] first_ahead;
  logic [CountWidth-1:0] second_ahead;
  logic                  first_in;
  logic                  second_in;
  logic                  first_out;
  logic                  second_out;
  logic                  first_take;
  logic                  second_take;

  assign first_take  = push_accept && tag_first && !first_in && !first_out;
  assign second_take = push_accept && tag_second && first_in && !first_take && !second_in && !second_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_in     <= 1'b0;
      second_in    <= 1'b0;
      first_out    <= 1'b0;
      second_out   <= 1'b0;
      first_ahead  <= '0;
      second_ahead <= '0;
    end else begin
      if (first_take) begin
        first_in    <= 1'b1;
        first_ahead <= entries - CountWidth'(pop_accept);
      end else if (first_in && pop_accept) begin
        if (first_ahead == '0) begin
          first_in  <= 1'b0;
          first_out <= 1'b1;
        end else begin
          first_ahead <= first_ahead - 1'b1;
        end
      end

      if (second_take) begin
        second_in    <= 1'b1;
        second_ahead <= entries - CountWidth'(pop_accept);
      end else if (second_in && pop_accept) begin
        if (second_ahead == '0) begin
          second_in  <= 1'b0;
          second_out <= 1'b1;
        end else begin
          second_ahead <= second_ahead - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first_take) begin
      first_data <= push_data;
    end
    if (second_take) begin
      second_data <= push_data;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // full and empty exact
      assert (count == entries);
      assert (full == (entries == CountWidth'(Depth)));
      assert (empty == (entries == '0));

      // nothing lost, duplicated or reordered
      if (first_in && pop_accept && first_ahead == '0) begin
        assert (pop_data == first_data);
      end
      if (second_in && pop_accept && second_ahead == '0) begin
        assert (pop_data == second_data);
      end
      if (first_in && second_in) begin
        assert (first_ahead < second_ahead);
      end
      if (second_in || second_out) begin
        assert (first_in || first_out);
      end
      if (first_in) begin
        assert (first_ahead < entries);
      end
      if (second_in) begin
        assert (second_ahead < entries);
      end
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
