// =============================================================================
// kq_rdo_arb.sv : registered RDO arbitration and window schedule
// =============================================================================

module kq_rdo_arb
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // announcements from the channel flops, in S-3
    input logic [   NumChannels-1:0] announce,
    input logic [   NumChannels-1:0] input_sel,
    input logic [ResultBitWidth-1:0] result_bit[NumChannels],
    input logic [  DiscSetWidth-1:0] disc_set  [NumChannels],
    input logic [   WindowWidth-1:0] window    [NumChannels],
    input logic [   NumChannels-1:0] cut,

    // input state and the tags of the outcome view
    input logic [NumInputs-1:0] busy_ahead,
    input logic [NumInputs-1:0] update_mode,
    input logic [NumInputs-1:0] in_reset,
    input logic [ TagWidth-1:0] tag        [NumResultBits],

    // owners of the bits two cycles and one cycle ahead
    output logic [NumResultBits-1:0] own_ahead,
    output logic [NumResultBits-1:0] own_soon,

    // accepted windows, in the start cycle
    output logic [     NumInputs-1:0] start,
    output logic [ResultBitWidth-1:0] start_bit   [NumInputs],
    output logic [  DiscSetWidth-1:0] start_disc  [NumInputs],
    output logic [   WindowWidth-1:0] start_window[NumInputs],
    output logic [      TagWidth-1:0] start_tag   [NumInputs],
    output logic [     NumInputs-1:0] cut_window,
    output logic [     NumInputs-1:0] committed,

    // invalid writes and events, in the start cycle
    output logic      [ NumResultBits-1:0] refuse,
    output logic      [   NumChannels-1:0] rejected,
    output logic      [   NumChannels-1:0] event_valid,
    output err_code_e                      event_code [NumChannels],
    output logic      [ResultBitWidth-1:0] event_bit  [NumChannels]
);

  localparam int NumStages = 3;
  localparam int StageArb = 0;
  localparam int StageSoon = 1;
  localparam int StageStart = 2;

  typedef struct packed {
    logic                      rejected;
    logic                      owner;
    err_code_e                 code;
    logic [ResultBitWidth-1:0] result_bit;
  } request_t;

  typedef struct packed {
    logic                      valid;
    logic                      killed;
    logic [ChannelIdWidth-1:0] channel;
    logic [ResultBitWidth-1:0] result_bit;
    logic [DiscSetWidth-1:0]   disc_set;
    logic [WindowWidth-1:0]    window;
    logic [TagWidth-1:0]       tag;
  } slot_t;

  request_t                 request_q  [NumStages] [NumChannels];
  slot_t                    slot_q     [NumStages] [  NumInputs];
  logic     [NumInputs-1:0] cut_q;

  // ===========================================================================
  // Input state seen by the arbitration
  // ===========================================================================

  logic     [NumInputs-1:0] slot_live  [NumStages];
  logic     [NumInputs-1:0] input_busy;

  // A window still in the stages below, or held by the demodulator past
  // cycle S, keeps the input busy. A cut under way frees it at once.
  always_comb begin
    for (int i = 0; i < NumInputs; i++) begin
      input_busy[i] = busy_ahead[i] && !cut_q[i];
      for (int s = 0; s < NumStages; s++) begin
        slot_live[s][i] = slot_q[s][i].valid && !slot_q[s][i].killed;
        input_busy[i] |= slot_live[s][i];
      end
    end
  end

  // ===========================================================================
  // Collisions
  // ===========================================================================

  logic [NumChannels-1:0] input_lost;
  logic [NumChannels-1:0] bit_lost;

  // A lower channel wins even when it is rejected itself.
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      input_lost[c] = 1'b0;
      bit_lost[c]   = 1'b0;
      for (int lower = 0; lower < c; lower++) begin
        input_lost[c] |= announce[lower] && (input_sel[lower] == input_sel[c]);
        bit_lost[c] |= announce[lower] && (result_bit[lower] == result_bit[c]);
      end
    end
  end

  // ===========================================================================
  // Decisions
  // ===========================================================================

  logic      [  NumChannels-1:0] owner;
  logic      [  NumChannels-1:0] blocked;
  logic      [  NumChannels-1:0] accept;
  err_code_e                     code     [NumChannels];
  logic      [NumResultBits-1:0] own_next;

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    assign owner[c]   = announce[c] && !bit_lost[c];
    assign blocked[c] = input_busy[input_sel[c]] || in_reset[input_sel[c]];
    assign accept[c]  = owner[c] && !input_lost[c] && !blocked[c] && !update_mode[input_sel[c]];

    always_comb begin
      if (input_lost[c] || bit_lost[c]) begin
        code[c] = ERR_RDO_COLLISION;
      end else if (blocked[c]) begin
        code[c] = ERR_RDO_BUSY;
      end else begin
        code[c] = ERR_RDO_UPDATE_MODE;
      end
    end
  end

  always_comb begin
    own_next = '0;
    for (int c = 0; c < NumChannels; c++) begin
      own_next[result_bit[c]] |= owner[c];
    end
  end

  // At most one channel is accepted per input, so the fields are OR-ed.
  slot_t slot_next[NumInputs];

  always_comb begin
    for (int i = 0; i < NumInputs; i++) begin
      slot_next[i] = '0;
      for (int c = 0; c < NumChannels; c++) begin
        if (accept[c] && (int'(input_sel[c]) == i)) begin
          slot_next[i].valid      = 1'b1;
          slot_next[i].killed     = cut[c];
          slot_next[i].channel    = slot_next[i].channel | ChannelIdWidth'(c);
          slot_next[i].result_bit = slot_next[i].result_bit | result_bit[c];
          slot_next[i].disc_set   = slot_next[i].disc_set | disc_set[c];
          slot_next[i].window     = slot_next[i].window | window[c];
        end
      end
    end
  end

  // ===========================================================================
  // Stages S-2, S-1 and S
  // ===========================================================================

  // The tag is taken in S-2, when the view tags already count every owner
  // before S. A cut of the owning channel or a readout reset of the input
  // kills the window on its way down, and the kill is kept to the start
  // cycle so that the bit is still written.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_ahead <= '0;
      own_soon  <= '0;
      for (int s = 0; s < NumStages; s++) begin
        for (int c = 0; c < NumChannels; c++) begin
          request_q[s][c] <= '{rejected: 1'b0, owner: 1'b0, code: ERR_NONE, result_bit: '0};
        end
        for (int i = 0; i < NumInputs; i++) begin
          slot_q[s][i] <= '0;
        end
      end
    end else begin
      own_ahead <= own_next;
      own_soon  <= own_ahead;
      for (int c = 0; c < NumChannels; c++) begin
        request_q[StageArb][c] <= '{
            rejected: announce[c] && !accept[c],
            owner: owner[c],
            code: code[c],
            result_bit: result_bit[c]
        };
        for (int s = StageSoon; s < NumStages; s++) begin
          request_q[s][c] <= request_q[s-1][c];
        end
      end
      for (int i = 0; i < NumInputs; i++) begin
        slot_q[StageArb][i] <= slot_next[i];
        for (int s = StageSoon; s < NumStages; s++) begin
          slot_q[s][i] <= slot_q[s-1][i];
          slot_q[s][i].killed <= slot_q[s-1][i].killed || cut[slot_q[s-1][i].channel] ||
              in_reset[i];
        end
        slot_q[StageSoon][i].tag <= tag[slot_q[StageArb][i].result_bit] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Start cycle
  // ===========================================================================

  for (genvar i = 0; i < NumInputs; i++) begin : g_start
    assign start[i]        = slot_q[StageStart][i].valid && !slot_q[StageStart][i].killed;
    assign start_bit[i]    = slot_q[StageStart][i].result_bit;
    assign start_disc[i]   = slot_q[StageStart][i].disc_set;
    assign start_window[i] = slot_q[StageStart][i].window;
    assign start_tag[i]    = slot_q[StageStart][i].tag;
  end

  always_comb begin
    refuse = '0;
    for (int c = 0; c < NumChannels; c++) begin
      request_t request;
      request = request_q[StageStart][c];
      rejected[c] = request.rejected;
      event_valid[c] = request.rejected;
      event_code[c] = request.code;
      event_bit[c] = request.result_bit;
      refuse[request.result_bit] |= request.rejected && request.owner;
    end
    for (int i = 0; i < NumInputs; i++) begin
      if (slot_q[StageStart][i].valid && slot_q[StageStart][i].killed) begin
        refuse[slot_q[StageStart][i].result_bit]   = 1'b1;
        event_valid[slot_q[StageStart][i].channel] = 1'b1;
        event_code[slot_q[StageStart][i].channel]  = ERR_RDO_CUT;
        event_bit[slot_q[StageStart][i].channel]   = slot_q[StageStart][i].result_bit;
      end
    end
  end

  // ===========================================================================
  // Pulse of the started RDO and window cut
  // ===========================================================================

  // pulse_left counts the cycles of the RDO pulse still to come after the
  // previous cycle, so it is non-zero in H+1 exactly when the pulse had not
  // ended by the cut cycle H.
  logic [   WindowWidth-1:0] pulse_left   [NumInputs];
  logic [ChannelIdWidth-1:0] pulse_channel[NumInputs];
  logic [     NumInputs-1:0] cut_next;

  for (genvar i = 0; i < NumInputs; i++) begin : g_pulse
    assign cut_next[i] = (start[i] && cut[slot_q[StageStart][i].channel]) ||
        (pulse_left[i] != '0 && cut[pulse_channel[i]]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pulse_left[i]    <= '0;
        pulse_channel[i] <= '0;
        cut_q[i]         <= 1'b0;
      end else begin
        cut_q[i] <= cut_next[i];
        if (cut_next[i] || in_reset[i]) begin
          pulse_left[i] <= '0;
        end else if (start[i]) begin
          pulse_left[i]    <= start_window[i];
          pulse_channel[i] <= slot_q[StageStart][i].channel;
        end else if (pulse_left[i] != '0) begin
          pulse_left[i] <= pulse_left[i] - 1'b1;
        end
      end
    end
  end

  assign cut_window = cut_q;

  // Every accepted RDO from S-2 to S, cancelled or not, for the MODE lock of
  // its input.
  always_comb begin
    for (int i = 0; i < NumInputs; i++) begin
      committed[i] = 1'b0;
      for (int s = 0; s < NumStages; s++) begin
        committed[i] |= slot_q[s][i].valid;
      end
    end
  end

endmodule
