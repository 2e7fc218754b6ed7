// =============================================================================
// kq_fifo.sv : synchronous first-word-fall-through FIFO in flops
// =============================================================================

module kq_fifo #(
    parameter int Width,
    parameter int Depth,
    parameter bit WriteAlways = 1'b0,

    localparam int CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  push,
    input  logic [     Width-1:0] push_data,
    output logic                  full,
    input  logic                  pop,
    output logic [     Width-1:0] pop_data,
    output logic                  empty,
    output logic [CountWidth-1:0] count
);

  // With WriteAlways the storage holds one spare entry, so the entry at the
  // write pointer is always free and push_data is written there in every
  // cycle. Only the pointer waits for the push, which keeps a late push
  // decision off the storage enables.
  localparam int Slots = WriteAlways ? Depth + 1 : Depth;
  localparam int PointerWidth = (Slots > 1) ? $clog2(Slots) : 1;
  localparam logic [PointerWidth-1:0] LastSlot = PointerWidth'(Slots - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic [Width-1:0] storage[Slots];
  logic [PointerWidth-1:0] write_pointer;
  logic [PointerWidth-1:0] read_pointer;
  logic push_accept;
  logic pop_accept;
  logic [CountWidth-1:0] count_next;

  // ===========================================================================
  // Accepted operations
  // ===========================================================================

  // A push while full is taken when a pop frees the head in the same cycle.
  // Other illegal requests are dropped so that the pointers stay consistent.
  assign pop_accept  = pop && !empty;
  assign push_accept = push && (!full || pop_accept);

  always_comb begin
    count_next = count;
    if (push_accept && !pop_accept) begin
      count_next = count + 1'b1;
    end else if (pop_accept && !push_accept) begin
      count_next = count - 1'b1;
    end
  end

  // ===========================================================================
  // Pointers and flags
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      count         <= '0;
      full          <= 1'b0;
      empty         <= 1'b1;
    end else begin
      if (push_accept) begin
        write_pointer <= (write_pointer == LastSlot) ? '0 : write_pointer + 1'b1;
      end
      if (pop_accept) begin
        read_pointer <= (read_pointer == LastSlot) ? '0 : read_pointer + 1'b1;
      end
      count <= count_next;
      full  <= (count_next == FullCount);
      empty <= (count_next == '0);
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (push_accept || WriteAlways) begin
      storage[write_pointer] <= push_data;
    end
  end

  assign pop_data = storage[read_pointer];

endmodule
