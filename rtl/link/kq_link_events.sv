// =============================================================================
// kq_link_events.sv : timed event queue of the chip link
// =============================================================================

module kq_link_events
  import kq_pkg::*;
#(
    parameter int TimeBits = TimeWidth,
    parameter int Depth    = LinkEventDepth,

    localparam int CountWidth = $clog2(Depth + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [   TimeBits-1:0] now,
    input  logic                   insert,
    input  logic [   TimeBits-1:0] insert_target,
    input  logic [NumTriggers-1:0] insert_lines,
    output logic                   full,
    output logic                   empty,
    output logic [ CountWidth-1:0] count,
    output logic [NumTriggers-1:0] fire
);

  typedef logic [TimeBits-1:0] stamp_t;
  typedef logic [NumTriggers-1:0] lines_t;

  logic   [Depth-1:0] entry_valid;
  stamp_t             entry_due   [Depth];
  lines_t             entry_lines [Depth];

  // ===========================================================================
  // Match one cycle ahead
  // ===========================================================================

  // An entry is kept as T - 1 and compared with the time base, so the fire
  // flop is high in cycle T. An insert must therefore come by cycle T - 2.
  logic   [Depth-1:0] due_now;
  lines_t             fire_next;

  always_comb begin
    fire_next = '0;
    for (int k = 0; k < Depth; k++) begin
      due_now[k] = entry_valid[k] && (entry_due[k] == now);
      if (due_now[k]) begin
        fire_next = fire_next | entry_lines[k];
      end
    end
  end

  // ===========================================================================
  // Free slot
  // ===========================================================================

  logic [Depth-1:0] slot_free;
  logic [Depth-1:0] slot_take;

  assign slot_free = ~entry_valid;

  always_comb begin
    slot_take = '0;
    for (int k = Depth - 1; k >= 0; k--) begin
      if (slot_free[k]) begin
        slot_take    = '0;
        slot_take[k] = insert && !full;
      end
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  stamp_t insert_due;

  assign insert_due = insert_target - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      fire        <= '0;
    end else begin
      fire <= fire_next;
      for (int k = 0; k < Depth; k++) begin
        if (slot_take[k]) begin
          entry_valid[k] <= 1'b1;
        end else if (due_now[k]) begin
          entry_valid[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < Depth; k++) begin
      if (slot_take[k]) begin
        entry_due[k]   <= insert_due;
        entry_lines[k] <= insert_lines;
      end
    end
  end

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  always_comb begin
    count = '0;
    for (int k = 0; k < Depth; k++) begin
      count = count + CountWidth'(entry_valid[k]);
    end
  end

  assign full  = &entry_valid;
  assign empty = ~|entry_valid;

endmodule
