// =============================================================================
// kq_skew.sv : sample skew ring with lane rotation
// =============================================================================

module kq_skew
  import kq_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [SkewWidth-1:0]                  skew,
    input  logic [    Lanes-1:0][SampleWidth-1:0] in_i,
    input  logic [    Lanes-1:0][SampleWidth-1:0] in_q,
    input  logic                                  in_zero,
    output logic [    Lanes-1:0][SampleWidth-1:0] out_i,
    output logic [    Lanes-1:0][SampleWidth-1:0] out_q,
    output logic [    Lanes-1:0]                  out_zero
);

  localparam int LaneShiftWidth = $clog2(Lanes);
  localparam int RingAddrWidth = SkewWidth - LaneShiftWidth;
  localparam int RingDepth = 1 << RingAddrWidth;
  localparam int LaneGroupWidth = Lanes * SampleWidth;
  localparam int WordWidth = 2 * LaneGroupWidth;

  typedef logic [Lanes-1:0][SampleWidth-1:0] lanes_t;

  logic [RingAddrWidth-1:0] write_pointer;
  logic [RingAddrWidth-1:0] read_pointer;
  logic [RingAddrWidth-1:0] word_shift;
  logic [LaneShiftWidth-1:0] lane_shift;
  logic same_word;

  logic [WordWidth-1:0] ring_data;
  logic [RingDepth-1:0] ring_zero;

  logic [WordWidth-1:0] bypass_word;
  logic bypass_select;
  logic current_zero;
  logic [WordWidth-1:0] current_word;
  logic [WordWidth-1:0] previous_word;
  logic previous_zero;

  lanes_t current_i;
  lanes_t current_q;
  lanes_t previous_i;
  lanes_t previous_q;

  // ===========================================================================
  // Ring addressing
  // ===========================================================================

  // Skew k_s = 4 c + r: c whole words through the ring, r lanes by rotation
  assign word_shift   = skew[SkewWidth-1:LaneShiftWidth];
  assign lane_shift   = skew[LaneShiftWidth-1:0];
  assign same_word    = (word_shift == '0);
  assign read_pointer = write_pointer - word_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
    end else begin
      write_pointer <= write_pointer + 1'b1;
    end
  end

  // ===========================================================================
  // Stage 17: ring write and read address
  // ===========================================================================

  kq_ram_1r1w #(
      .Depth(RingDepth),
      .Width(WordWidth)
  ) u_ring (
      .clk       (clk),
      .read_en   (!same_word),
      .read_addr (read_pointer),
      .read_data (ring_data),
      .write_en  (1'b1),
      .write_addr(write_pointer),
      .write_data({in_q, in_i})
  );

  // A word cannot be read from the ring in the cycle it is written, so skews
  // below one word take the stage 17 word from a bypass register instead.
  always_ff @(posedge clk) begin
    bypass_word <= {in_q, in_i};
  end

  // The masks are set by reset, so ring contents from before reset never reach the DAC.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_zero     <= '1;
      bypass_select <= 1'b1;
      current_zero  <= 1'b1;
      previous_zero <= 1'b1;
    end else begin
      ring_zero[write_pointer] <= in_zero;
      bypass_select            <= same_word;
      current_zero             <= same_word ? in_zero : ring_zero[read_pointer];
      previous_zero            <= current_zero;
    end
  end

  // ===========================================================================
  // Stage 18: read data, lane rotate
  // ===========================================================================

  assign current_word = bypass_select ? bypass_word : ring_data;

  always_ff @(posedge clk) begin
    previous_word <= current_word;
  end

  assign {current_q, current_i}   = current_word;
  assign {previous_q, previous_i} = previous_word;

  // Output lane k takes lane k - r of the current word, or lane k - r + 4 of
  // the previous word when k < r.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane >= int'(lane_shift)) begin
        out_i[lane]    = current_i[lane-int'(lane_shift)];
        out_q[lane]    = current_q[lane-int'(lane_shift)];
        out_zero[lane] = current_zero;
      end else begin
        out_i[lane]    = previous_i[lane-int'(lane_shift)+Lanes];
        out_q[lane]    = previous_q[lane-int'(lane_shift)+Lanes];
        out_zero[lane] = previous_zero;
      end
    end
  end

endmodule
