// =============================================================================
// kq_cap_raw.sv : raw sample record builder of one input
// =============================================================================

module kq_cap_raw
  import kq_pkg::*;
  import kq_capture_pkg::*;
#(
    parameter int InputIndex = 0
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  time_t                                         now,
    input  logic                                          enable,
    input  logic                                          sample_valid,
    input  logic                                          sample_last,
    input  logic    [    IndexWidth-1:0]                  sample_index,
    input  logic    [ResultBitWidth-1:0]                  sample_bit,
    input  logic    [      TagWidth-1:0]                  sample_tag,
    input  logic    [      AdcLanes-1:0][SampleWidth-1:0] samples,
    output logic                                          complete,
    output record_t                                       record,
    output logic                                          open
);

  localparam int PairBits = AdcLanes * SampleWidth;
  localparam logic [PairCountWidth:0] FullPairs = (PairCountWidth + 1)'(PairsPerRecord);

  // ===========================================================================
  // Record under construction
  // ===========================================================================

  logic                       take;
  logic                       first;
  logic                       close;
  logic                       fill;
  logic  [PairCountWidth-1:0] pairs_q;
  logic  [PairCountWidth-1:0] slot;
  logic  [  PairCountWidth:0] pairs;
  time_t                      stamp_q;
  time_t                      stamp;
  logic  [    IndexWidth-1:0] index_q;
  logic  [    IndexWidth-1:0] index;
  logic  [ResultBitWidth-1:0] bit_q;
  logic  [ResultBitWidth-1:0] result_bit;
  logic  [      TagWidth-1:0] tag_q;
  logic  [      TagWidth-1:0] tag;
  logic  [  CapDataWidth-1:0] payload_q;
  logic  [  CapDataWidth-1:0] payload;

  // A record ends with its fourth pair or the window's last pair. A window
  // ended by a readout reset, or capture disabled under an open record, shows
  // no last pair, so the stored pairs go out in the first cycle without one.
  assign take       = sample_valid && enable;
  assign first      = take && !open;
  assign close      = !take && open;
  assign slot       = first ? '0 : pairs_q;
  assign pairs      = take ? ({1'b0, slot} + 1'b1) : {1'b0, pairs_q};
  assign fill       = take && (sample_last || pairs == FullPairs);

  assign complete   = fill || close;

  assign stamp      = first ? now - 1'b1 : stamp_q;
  assign index      = first ? sample_index : index_q;
  assign result_bit = first ? sample_bit : bit_q;
  assign tag        = first ? sample_tag : tag_q;

  // Pairs past the last one stay zero, which pads a short record.
  always_comb begin
    payload = first ? '0 : payload_q;
    if (take) begin
      payload[slot*PairBits+:PairBits] = samples;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open    <= 1'b0;
      pairs_q <= '0;
    end else if (complete) begin
      open    <= 1'b0;
      pairs_q <= '0;
    end else if (take) begin
      open    <= 1'b1;
      pairs_q <= pairs[PairCountWidth-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      stamp_q   <= stamp;
      index_q   <= index;
      bit_q     <= result_bit;
      tag_q     <= tag;
      payload_q <= payload;
    end
  end

  // ===========================================================================
  // Completed record
  // ===========================================================================

  always_comb begin
    record                    = '0;
    record.payload            = payload;
    record.header.stamp       = stamp;
    record.header.kind        = KIND_RAW;
    record.header.input_index = 1'(InputIndex);
    record.header.result_bit  = result_bit;
    record.header.tag         = tag;
    record.header.count       = SampleCountWidth'(AdcLanes) * SampleCountWidth'(pairs);
    record.header.index       = index;
  end

endmodule
