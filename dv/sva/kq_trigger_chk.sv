// =============================================================================
// kq_trigger_chk.sv : bound assertions for kq_trigger
// =============================================================================

module kq_trigger_chk
  import kq_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [NumTriggers-1:0] level,
    input logic [NumTriggers-1:0] filtered,
    input logic [NumTriggers-1:0] edge_seen,
    input logic [NumTriggers-1:0] glitch,
    input logic [NumTriggers-1:0] waiting,
    input logic [            7:0] width       [NumTriggers],
    input logic [NumTriggers-1:0] err_valid,
    input logic [NumTriggers-1:0] source,
    input logic [NumTriggers-1:0] broken,
    input logic [NumTriggers-1:0] channel_edge,
    input logic [NumTriggers-1:0] fire,
    input logic                   mark_broken,
    input logic [NumTriggers-1:0] pin_edge
);

  localparam int RunWidth = 9;
  localparam logic [RunWidth-1:0] RunMax = '1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Each trigger logs on its own lane, one cycle after its glitch.
  logic [NumTriggers-1:0] glitch_last;

  always_ff @(posedge clk) begin
    glitch_last <= rst_n ? glitch : '0;
  end

  a_glitch_logged :
  assert property (err_valid == glitch_last)
  else $error("kq_trigger_chk: glitch events %b, glitches %b", err_valid, glitch_last);

  // ===========================================================================
  // Link source
  // ===========================================================================

  logic [NumTriggers-1:0] source_last;
  logic [NumTriggers-1:0] waiting_any_last;
  logic [NumTriggers-1:0] pin_link_last;
  logic [NumTriggers-1:0] broken_last;
  logic                   mark_last;
  logic                   started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source_last      <= '0;
      waiting_any_last <= '0;
      pin_link_last    <= '0;
      broken_last      <= '0;
      mark_last        <= 1'b0;
      started          <= 1'b0;
    end else begin
      source_last      <= source;
      waiting_any_last <= waiting;
      pin_link_last    <= edge_seen & source;
      broken_last      <= broken;
      mark_last        <= mark_broken;
      started          <= 1'b1;
    end
  end

  a_channel_edge :
  assert property (channel_edge == ((edge_seen & ~source) | (fire & source)))
  else $error("kq_trigger_chk: channel edges %b, source %b", channel_edge, source);

  a_pin_edge :
  assert property (started |-> pin_edge == pin_link_last)
  else $error("kq_trigger_chk: pin edges to the link %b, expected %b", pin_edge, pin_link_last);

  a_broken_from_mark :
  assert property (started |-> (broken & ~broken_last) == '0 || mark_last)
  else $error("kq_trigger_chk: BROKEN set %b without a mark", broken & ~broken_last);

  a_source_locked :
  assert property (started |-> ((source ^ source_last) & waiting_any_last) == '0)
  else $error("kq_trigger_chk: source of a waited line changed");

  // Previous-cycle values are kept in flops because $past inside this generate
  // loop reads the wrong instance in Verilator 5.052.
  for (genvar n = 0; n < NumTriggers; n++) begin : g_trigger
    logic [RunWidth-1:0] high_run;
    logic [RunWidth-1:0] low_run;
    logic [         7:0] window;
    logic [         7:0] window_last;
    logic [         7:0] width_last;
    logic                filtered_last;
    logic                waiting_last;
    logic                running;

    assign window = (width[n] == '0) ? 8'd1 : width[n];

    // Consecutive cycles of the synchronized level, up to the previous cycle
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        high_run      <= '0;
        low_run       <= '0;
        window_last   <= 8'd1;
        width_last    <= 8'd1;
        filtered_last <= 1'b0;
        waiting_last  <= 1'b0;
        running       <= 1'b0;
      end else begin
        high_run      <= level[n] ? ((high_run == RunMax) ? RunMax : high_run + 1'b1) : '0;
        low_run       <= level[n] ? '0 : ((low_run == RunMax) ? RunMax : low_run + 1'b1);
        window_last   <= window;
        width_last    <= width[n];
        filtered_last <= filtered[n];
        waiting_last  <= waiting[n];
        running       <= 1'b1;
      end
    end

    a_edge_after_width :
    assert property (edge_seen[n] |-> high_run >= RunWidth'(window_last))
    else $error("kq_trigger_chk: trigger %0d edge after %0d high cycles", n, high_run);

    a_fall_after_width :
    assert property (running && filtered_last && !filtered[n] |-> low_run >= RunWidth'(window_last))
    else $error("kq_trigger_chk: trigger %0d fell after %0d low cycles", n, low_run);

    a_edge_is_rise :
    assert property (edge_seen[n] |-> filtered[n] && !filtered_last)
    else $error("kq_trigger_chk: trigger %0d edge without a rise", n);

    a_rise_has_edge :
    assert property (running && !filtered_last && filtered[n] |-> edge_seen[n])
    else $error("kq_trigger_chk: trigger %0d rise without an edge", n);

    a_width_locked :
    assert property (running && width[n] != width_last |-> !waiting_last)
    else $error("kq_trigger_chk: trigger %0d width changed while a channel waits", n);
  end

endmodule

bind kq_trigger kq_trigger_chk u_kq_trigger_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .level       (level),
    .filtered    (filtered),
    .edge_seen   (edge_seen),
    .glitch      (glitch),
    .waiting     (waiting),
    .width       (width),
    .err_valid   ({err[3].valid, err[2].valid, err[1].valid, err[0].valid}),
    .source      (source),
    .broken      (broken),
    .channel_edge(channel_edge),
    .fire        (link.fire),
    .mark_broken (link.mark_broken),
    .pin_edge    (link.pin_edge)
);
