// =============================================================================
// kq_link_events_formal.sv : firing proof of the link event queue
// =============================================================================

module kq_link_events_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       insert,
    input logic [5:0] insert_target,
    input logic [3:0] insert_lines,
    input logic       load,
    input logic [5:0] load_time,
    input logic       tag
);

  localparam int TimeBits = 6;
  localparam int Depth = 4;
  localparam int Lines = 4;
  localparam int CountWidth = $clog2(Depth + 1);

  typedef logic [TimeBits-1:0] stamp_t;

  logic                    full;
  logic                    empty;
  logic   [CountWidth-1:0] count;
  logic   [     Lines-1:0] fire;
  stamp_t                  now;

  kq_link_events #(
      .TimeBits(TimeBits),
      .Depth   (Depth)
  ) u_events (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .insert       (insert),
      .insert_target(insert_target),
      .insert_lines (insert_lines),
      .full         (full),
      .empty        (empty),
      .count        (count),
      .fire         (fire)
  );

  // ===========================================================================
  // Time base
  // ===========================================================================

  // The time base counts up by one and is loaded only while the queue is
  // empty, as the link requests a load.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else if (load) begin
      now <= load_time;
    end else begin
      now <= now + 1'b1;
    end
  end

  // ===========================================================================
  // Reference queue
  // ===========================================================================

  // Each slot fires in the cycle the time base equals its target and can take
  // a new entry in that cycle. Slots are filled lowest free first, which is free to differ from
  // the design because firing must not depend on the slot.
  logic   [Depth-1:0] ref_valid;
  stamp_t             ref_target[Depth];
  logic   [Lines-1:0] ref_lines [Depth];
  logic   [Lines-1:0] ref_fire;
  logic   [Depth-1:0] ref_take;
  logic               accept;

  assign accept = insert && !full;

  always_comb begin
    ref_fire = '0;
    for (int k = 0; k < Depth; k++) begin
      if (ref_valid[k] && ref_target[k] == now) begin
        ref_fire = ref_fire | ref_lines[k];
      end
    end
  end

  always_comb begin
    logic taken;
    taken    = 1'b0;
    ref_take = '0;
    for (int k = 0; k < Depth; k++) begin
      if ((!ref_valid[k] || ref_target[k] == now) && !taken) begin
        ref_take[k] = accept;
        taken       = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_valid <= '0;
    end else begin
      for (int k = 0; k < Depth; k++) begin
        if (ref_take[k]) begin
          ref_valid[k]  <= 1'b1;
          ref_target[k] <= insert_target;
          ref_lines[k]  <= insert_lines;
        end else if (ref_valid[k] && ref_target[k] == now) begin
          ref_valid[k] <= 1'b0;
        end
      end
    end
  end

  // The design frees a slot at the end of cycle T - 1, when its fire flop is
  // set, so a reference entry that fires now is no longer counted.
  logic [CountWidth-1:0] ref_count;

  always_comb begin
    ref_count = '0;
    for (int k = 0; k < Depth; k++) begin
      ref_count = ref_count + CountWidth'(ref_valid[k] && ref_target[k] != now);
    end
  end

  // ===========================================================================
  // Watched entry
  // ===========================================================================

  // One accepted entry picked by the solver must fire all its lines in the
  // cycle of its target and leave the queue then.
  logic               watched_in;
  logic               watched_done;
  stamp_t             watched_target;
  logic   [Lines-1:0] watched_lines;
  logic   [      1:0] watched_slot;
  logic   [      1:0] take_slot;

  always_comb begin
    take_slot = '0;
    for (int k = Depth - 1; k >= 0; k--) begin
      if (ref_take[k]) begin
        take_slot = 2'(k);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_in   <= 1'b0;
      watched_done <= 1'b0;
    end else if (accept && tag && !watched_in && !watched_done) begin
      watched_in     <= 1'b1;
      watched_target <= insert_target;
      watched_lines  <= insert_lines;
      watched_slot   <= take_slot;
    end else if (watched_in && now == watched_target) begin
      watched_in   <= 1'b0;
      watched_done <= 1'b1;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  stamp_t lead;

  assign lead = insert_target - now;

  always_comb begin
    if (!past_valid) begin
      assume (!rst_n);
    end
    if (insert) begin
      assume (lead >= stamp_t'(2));
      assume (!load);
    end
    if (load) begin
      assume (empty);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (past_valid && rst_n) begin
      // fires exactly the lines of the entries due now
      assert (fire == ref_fire);
      assert (count == ref_count);
      assert (full == (ref_count == CountWidth'(Depth)));
      assert (empty == (ref_count == '0));

      // the watched entry fires once, at its target
      if (watched_in && now == watched_target) begin
        assert ((fire & watched_lines) == watched_lines);
      end
      if (watched_in && now != watched_target) begin
        assert (!empty);
      end

      // slot by slot agreement, for the induction
      for (int k = 0; k < Depth; k++) begin
        assert (u_events.entry_valid[k] == (ref_valid[k] && ref_target[k] != now));
        if (u_events.entry_valid[k]) begin
          assert (u_events.entry_due[k] == ref_target[k] - 1'b1);
          assert (u_events.entry_lines[k] == ref_lines[k]);
        end
      end
      if (watched_in) begin
        assert (ref_valid[watched_slot]);
        assert (ref_target[watched_slot] == watched_target);
        assert (ref_lines[watched_slot] == watched_lines);
      end

      // reference entries never pass their target
      for (int k = 0; k < Depth; k++) begin
        if (ref_valid[k]) begin
          assert (ref_target[k] != now - 1'b1);
        end
      end
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  logic [1:0] fired_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fired_count <= '0;
    end else if (|fire && fired_count != 2'd3) begin
      fired_count <= fired_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid && rst_n) begin
      cover (full);
      cover (watched_done && fired_count == 2'd3);
      cover (count == 3'd2 && fire != '0);
    end
  end

endmodule
