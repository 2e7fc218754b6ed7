// =============================================================================
// kq_trigger.sv : trigger synchronizers, glitch filters and registers
// =============================================================================

module kq_trigger
  import kq_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                   [NumTriggers-1:0] trig_i,
          kq_reg_if.slave                           regs,
          kq_trig_if.trigger                        trigs [NumChannels],
          kq_link_trig_if.trigger                   link,
          kq_err_if.source                          err   [NumTriggers]
);

  typedef logic [NumTriggers-1:0] trigger_mask_t;

  localparam int WidthBits = 8;
  localparam int GlitchBits = RegDataWidth;

  localparam logic [5:0] WordWidth = RegTrigWidth[7:2];
  localparam logic [5:0] WordGlitch = RegTrigGlitch[7:2];
  localparam logic [5:0] WordLevel = RegTrigLevel[7:2];
  localparam logic [5:0] WordSource = RegTrigSource[7:2];
  localparam logic [5:0] WordBroken = RegTrigBroken[7:2];

  // ===========================================================================
  // Synchronizer
  // ===========================================================================

  trigger_mask_t level;

  kq_sync2 #(
      .Width(NumTriggers)
  ) u_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .async_i(trig_i),
      .sync_o (level)
  );

  // ===========================================================================
  // Channel fan-out
  // ===========================================================================

  trigger_mask_t edge_seen;
  trigger_mask_t channel_edge;
  trigger_mask_t source;
  trigger_mask_t broken;
  trigger_mask_t waiting;
  trigger_mask_t channel_waiting[NumChannels];

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    assign trigs[c].edge_seen = channel_edge;
    assign trigs[c].broken    = broken;
    assign channel_waiting[c] = trigs[c].waiting;
  end

  always_comb begin
    waiting = '0;
    for (int c = 0; c < NumChannels; c++) begin
      waiting |= channel_waiting[c];
    end
  end

  // ===========================================================================
  // Register decode
  // ===========================================================================

  logic          [           5:0] word;
  logic                           read_request;
  logic                           write_request;
  trigger_mask_t                  width_select;
  trigger_mask_t                  glitch_select;
  trigger_mask_t                  width_write;
  trigger_mask_t                  glitch_clear;
  logic                           source_write;
  logic                           source_locked;
  trigger_mask_t                  broken_clear;
  logic                           locked;

  logic          [ WidthBits-1:0] width         [NumTriggers];
  logic          [GlitchBits-1:0] glitch_count  [NumTriggers];
  trigger_mask_t                  filtered;

  assign word          = regs.addr[7:2];
  assign read_request  = regs.valid && !regs.write;
  assign write_request = regs.valid && regs.write;

  for (genvar n = 0; n < NumTriggers; n++) begin : g_select
    assign width_select[n]  = word == WordWidth + 6'(n);
    assign glitch_select[n] = word == WordGlitch + 6'(n);
  end

  // Width and source locked while a channel waits on the line
  assign source_write = write_request && word == WordSource;
  assign source_locked = source_write &&
      |((regs.wdata[TrigSourceLinkLsb+:NumTriggers] ^ source) & waiting);
  assign locked = (write_request && |(width_select & waiting)) || source_locked;
  assign width_write = write_request ? width_select & ~waiting : '0;
  assign glitch_clear = write_request ? glitch_select : '0;
  assign broken_clear  = (write_request && word == WordBroken) ?
      regs.wdata[TrigBrokenLinesLsb+:NumTriggers] : '0;

  // ===========================================================================
  // Register response
  // ===========================================================================

  logic                    decoded;
  logic [RegDataWidth-1:0] read_value;

  always_comb begin
    decoded    = 1'b0;
    read_value = '0;
    for (int n = 0; n < NumTriggers; n++) begin
      if (width_select[n]) begin
        decoded    = 1'b1;
        read_value = RegDataWidth'(width[n]);
      end
      if (glitch_select[n]) begin
        decoded    = 1'b1;
        read_value = glitch_count[n];
      end
    end
    if (word == WordLevel) begin
      decoded    = 1'b1;
      read_value = RegDataWidth'(filtered);
    end
    if (word == WordSource) begin
      decoded    = 1'b1;
      read_value = RegDataWidth'(source) << TrigSourceLinkLsb;
    end
    if (word == WordBroken) begin
      decoded    = 1'b1;
      read_value = RegDataWidth'(broken) << TrigBrokenLinesLsb;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack        <= 1'b0;
      regs.error      <= 1'b0;
      regs.error_code <= ERR_NONE;
      regs.rdata      <= '0;
    end else begin
      regs.ack        <= regs.valid && decoded;
      regs.error      <= locked;
      regs.error_code <= locked ? ERR_REG_LOCKED : ERR_NONE;
      regs.rdata      <= read_request ? read_value : '0;
    end
  end

  // ===========================================================================
  // Glitch filters
  // ===========================================================================

  trigger_mask_t glitch;

  for (genvar n = 0; n < NumTriggers; n++) begin : g_filter
    logic [WidthBits-1:0] window;
    logic [WidthBits-1:0] run_length;
    logic [  WidthBits:0] run_next;
    logic                 differs;
    logic                 flip;
    logic                 filter_level;
    logic                 rise;

    assign window      = (width[n] == '0) ? WidthBits'(1) : width[n];
    assign differs     = level[n] != filter_level;
    assign run_next    = run_length + 1'b1;
    assign flip        = differs && run_next >= (WidthBits + 1)'(window);
    assign rise        = flip && level[n];

    // A level that returns before the width is reached is a rejected change.
    assign glitch[n]   = !differs && run_length != '0;
    assign filtered[n] = filter_level;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        filter_level <= 1'b0;
        run_length   <= '0;
        edge_seen[n] <= 1'b0;
      end else begin
        edge_seen[n] <= rise;
        if (flip) begin
          filter_level <= level[n];
          run_length   <= '0;
        end else if (differs) begin
          run_length <= run_next[WidthBits-1:0];
        end else begin
          run_length <= '0;
        end
      end
    end

    // Width and glitch counter
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        width[n]        <= WidthBits'(1);
        glitch_count[n] <= '0;
      end else begin
        if (width_write[n]) begin
          width[n] <= regs.wdata[WidthBits-1:0];
        end

        // A clear in the cycle of a glitch leaves the count at one.
        if (glitch_clear[n]) begin
          glitch_count[n] <= GlitchBits'(glitch[n]);
        end else if (glitch[n] && glitch_count[n] != '1) begin
          glitch_count[n] <= glitch_count[n] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Link source
  // ===========================================================================

  trigger_mask_t source_last;

  // The link fires its edge in cycle T from its own flop, so the select is the
  // only logic between that flop and the channels.
  assign channel_edge = (edge_seen & ~source) | (link.fire & source);

  // A mark arrives one cycle after its event cycle and applies to the lines
  // that were link-sourced then. A clear and a mark in one cycle leave the bit set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source        <= '0;
      source_last   <= '0;
      broken        <= '0;
      link.pin_edge <= '0;
    end else begin
      if (source_write && !source_locked) begin
        source <= regs.wdata[TrigSourceLinkLsb+:NumTriggers];
      end
      source_last   <= source;
      broken        <= (broken & ~broken_clear) | (link.mark_broken ? source_last : '0);
      link.pin_edge <= edge_seen & source;
    end
  end

  // ===========================================================================
  // Glitch events
  // ===========================================================================

  // Every trigger has its own lane, so glitches of one cycle are all logged.
  for (genvar n = 0; n < NumTriggers; n++) begin : g_event
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        err[n].valid <= 1'b0;
      end else begin
        err[n].valid <= glitch[n];
      end
    end

    assign err[n].code   = ERR_TRIGGER_GLITCH;
    assign err[n].detail = ErrDetailWidth'(n);
  end

endmodule
