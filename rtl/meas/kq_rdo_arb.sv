// =============================================================================
// kq_rdo_arb.sv : readout request arbitration at announce
// =============================================================================

module kq_rdo_arb
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // requests, one cycle before their start
    input logic [   NumChannels-1:0] announce,
    input logic [   NumChannels-1:0] input_sel,
    input logic [ResultBitWidth-1:0] result_bit[NumChannels],
    input logic [  DiscSetWidth-1:0] disc_set  [NumChannels],
    input logic [   WindowWidth-1:0] window    [NumChannels],

    // input state and bit tags
    input logic [NumInputs-1:0] busy_next,
    input logic [NumInputs-1:0] update_mode,
    input logic [NumInputs-1:0] in_reset,
    input logic [ TagWidth-1:0] tag        [NumResultBits],

    // bit ownership for the next cycle
    output logic [NumResultBits-1:0] own_next,
    output logic [NumResultBits-1:0] refuse_next,

    // accepted windows, in the start cycle
    output logic [     NumInputs-1:0] start,
    output logic [ResultBitWidth-1:0] start_bit   [NumInputs],
    output logic [  DiscSetWidth-1:0] start_disc  [NumInputs],
    output logic [   WindowWidth-1:0] start_window[NumInputs],
    output logic [      TagWidth-1:0] start_tag   [NumInputs],

    // rejections, in the start cycle
    output logic      [   NumChannels-1:0] rejected,
    output err_code_e                      reject_code[NumChannels],
    output logic      [ResultBitWidth-1:0] reject_bit [NumChannels]
);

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

  logic      [NumChannels-1:0] owner;
  logic      [NumChannels-1:0] input_busy;
  logic      [NumChannels-1:0] input_updating;
  logic      [NumChannels-1:0] accept;
  err_code_e                   code           [NumChannels];

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    assign owner[c] = announce[c] && !bit_lost[c];
    assign input_busy[c] = busy_next[input_sel[c]] || in_reset[input_sel[c]];
    assign input_updating[c] = update_mode[input_sel[c]];
    assign accept[c] = owner[c] && !input_lost[c] && !input_busy[c] && !input_updating[c];

    always_comb begin
      if (input_lost[c] || bit_lost[c]) begin
        code[c] = ERR_RDO_COLLISION;
      end else if (input_busy[c]) begin
        code[c] = ERR_RDO_BUSY;
      end else begin
        code[c] = ERR_RDO_UPDATE_MODE;
      end
    end
  end

  always_comb begin
    own_next    = '0;
    refuse_next = '0;
    for (int c = 0; c < NumChannels; c++) begin
      own_next[result_bit[c]] |= owner[c];
      refuse_next[result_bit[c]] |= owner[c] && !accept[c];
    end
  end

  // ===========================================================================
  // Window requests
  // ===========================================================================

  logic [     NumInputs-1:0] start_next;
  logic [ResultBitWidth-1:0] bit_next   [NumInputs];
  logic [  DiscSetWidth-1:0] disc_next  [NumInputs];
  logic [   WindowWidth-1:0] window_next[NumInputs];
  logic [      TagWidth-1:0] tag_next   [NumInputs];

  // At most one channel is accepted per input, so the fields are OR-ed.
  always_comb begin
    for (int i = 0; i < NumInputs; i++) begin
      start_next[i]  = 1'b0;
      bit_next[i]    = '0;
      disc_next[i]   = '0;
      window_next[i] = '0;
      for (int c = 0; c < NumChannels; c++) begin
        if (accept[c] && (int'(input_sel[c]) == i)) begin
          start_next[i]  = 1'b1;
          bit_next[i]    = bit_next[i] | result_bit[c];
          disc_next[i]   = disc_next[i] | disc_set[c];
          window_next[i] = window_next[i] | window[c];
        end
      end
      tag_next[i] = tag[bit_next[i]] + 1'b1;
    end
  end

  // ===========================================================================
  // Start cycle registers
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start    <= '0;
      rejected <= '0;
      for (int i = 0; i < NumInputs; i++) begin
        start_bit[i]    <= '0;
        start_disc[i]   <= '0;
        start_window[i] <= '0;
        start_tag[i]    <= '0;
      end
      for (int c = 0; c < NumChannels; c++) begin
        reject_code[c] <= ERR_NONE;
        reject_bit[c]  <= '0;
      end
    end else begin
      start    <= start_next;
      rejected <= announce & ~accept;
      for (int i = 0; i < NumInputs; i++) begin
        start_bit[i]    <= bit_next[i];
        start_disc[i]   <= disc_next[i];
        start_window[i] <= window_next[i];
        start_tag[i]    <= tag_next[i];
      end
      for (int c = 0; c < NumChannels; c++) begin
        reject_code[c] <= code[c];
        reject_bit[c]  <= result_bit[c];
      end
    end
  end

endmodule
