// =============================================================================
// kq_charge_sense.sv : moving average, threshold and dwell of raw samples
// =============================================================================

module kq_charge_sense
  import kq_pkg::*;
  import kq_ro_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ADC cycle t: history read for the sample pair of cycle t
    input logic                   read_enable,
    input logic [FilterWidth-1:0] read_filter,

    // stage 1
    input logic                             valid,
    input logic                             first,
    input sample_t     [      AdcLanes-1:0] sample,
    input logic        [   FilterWidth-1:0] filter,
    input logic signed [ThresholdWidth-1:0] threshold,
    input logic                             polarity,
    input logic        [    DwellWidth-1:0] dwell_minus_one,

    // stage 3: no sample of the pair in this stage was evaluated
    output logic too_short,

    // stage 7: a blip was seen in the window so far
    output logic blip
);

  localparam int HistoryDepth = 1 << (MaxFilter - 1);
  localparam int HistoryAddrWidth = $clog2(HistoryDepth);
  localparam int PairWidth = AdcLanes * SampleWidth;
  localparam int CountWidth = HistoryAddrWidth + 1;
  localparam int MovingWidth = SampleWidth + MaxFilter + 1;
  localparam int RunWidth = DwellWidth + 1;

  localparam logic [CountWidth-1:0] CountMax = '1;
  localparam logic [RunWidth-1:0] RunMax = RunWidth'({DwellWidth{1'b1}});

  typedef logic [HistoryAddrWidth-1:0] history_addr_t;

  // history span in cycles, 2^(k-1) for k >= 1
  function automatic logic [CountWidth-1:0] span(input logic [FilterWidth-1:0] k);
    return (k == '0) ? '0 : CountWidth'(1) << (k - 1'b1);
  endfunction

  // ===========================================================================
  // History of sample pairs
  // ===========================================================================

  // A pair enters the history from stage 1 in the cycle after its ADC cycle,
  // while its partner 2^(k-1) cycles older is read in the ADC cycle itself.
  // With a span of one cycle that read meets the write of the same entry, so
  // the previous stage 1 pair is used instead.
  history_addr_t                 write_addr_q;
  history_addr_t                 read_addr;
  logic          [PairWidth-1:0] history_data;
  sample_t       [ AdcLanes-1:0] previous_q;
  sample_t       [ AdcLanes-1:0] older;

  assign read_addr = history_addr_t'(CountWidth'(write_addr_q) + 1'b1 - span(read_filter));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_addr_q <= '0;
    end else begin
      write_addr_q <= write_addr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    previous_q <= sample;
  end

  kq_ram_1r1w #(
      .Depth(HistoryDepth),
      .Width(PairWidth)
  ) u_history (
      .clk       (clk),
      .read_en   (read_enable),
      .read_addr (read_addr),
      .read_data (history_data),
      .write_en  (valid),
      .write_addr(write_addr_q),
      .write_data(sample)
  );

  assign older = (filter == FilterWidth'(1)) ? previous_q : history_data;

  // ===========================================================================
  // Stage 2: moving sums of the even and odd sample
  // ===========================================================================

  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count;
  logic [CountWidth-1:0] history_span;
  logic                  history_ok;
  logic                  eval_even;
  logic                  eval_odd;

  // count is the number of window cycles before this one
  assign count        = first ? '0 : count_q;
  assign history_span = span(filter);
  assign history_ok   = (filter != '0) && (count >= history_span);
  assign eval_even    = (filter == '0) || (count >= history_span);
  assign eval_odd     = (filter == '0) || ({1'b0, count} + 1'b1 >= {1'b0, history_span});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (valid) begin
      count_q <= (count == CountMax) ? CountMax : count + 1'b1;
    end
  end

  logic                          valid_2_q;
  logic                          first_2_q;
  logic                          eval_even_2_q;
  logic                          eval_odd_2_q;
  logic signed [MovingWidth-1:0] even_q;
  logic signed [MovingWidth-1:0] odd_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_2_q <= 1'b0;
      first_2_q <= 1'b0;
    end else begin
      valid_2_q <= valid;
      first_2_q <= first;
    end
  end

  logic signed [MovingWidth-1:0] carried;
  logic signed [MovingWidth-1:0] leaving_even;
  logic signed [MovingWidth-1:0] leaving_odd;
  logic signed [MovingWidth-1:0] even_next;
  logic signed [MovingWidth-1:0] odd_next;

  assign carried      = first ? '0 : odd_q;
  assign leaving_even = history_ok ? MovingWidth'(older[0]) : '0;
  assign leaving_odd  = history_ok ? MovingWidth'(older[1]) : '0;

  always_comb begin
    if (filter == '0) begin
      even_next = MovingWidth'(sample[0]);
      odd_next  = MovingWidth'(sample[1]);
    end else begin
      even_next = carried + MovingWidth'(sample[0]) - leaving_even;
      odd_next = carried + MovingWidth'(sample[0]) + MovingWidth'(sample[1]) - leaving_even -
          leaving_odd;
    end
  end

  always_ff @(posedge clk) begin
    if (valid) begin
      even_q        <= even_next;
      odd_q         <= odd_next;
      eval_even_2_q <= eval_even;
      eval_odd_2_q  <= eval_odd;
    end
  end

  // ===========================================================================
  // Stage 3: filtered values
  // ===========================================================================

  logic                          valid_3_q;
  logic                          first_3_q;
  logic                          eval_even_3_q;
  logic                          eval_odd_3_q;
  logic signed [SampleWidth-1:0] filtered_even_q;
  logic signed [SampleWidth-1:0] filtered_odd_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_3_q <= 1'b0;
      first_3_q <= 1'b0;
    end else begin
      valid_3_q <= valid_2_q;
      first_3_q <= first_2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_2_q) begin
      filtered_even_q <= SampleWidth'(even_q >>> filter);
      filtered_odd_q  <= SampleWidth'(odd_q >>> filter);
      eval_even_3_q   <= eval_even_2_q;
      eval_odd_3_q    <= eval_odd_2_q;
    end
  end

  assign too_short = !eval_odd_3_q;

  // ===========================================================================
  // Stage 4: threshold compare
  // ===========================================================================

  logic valid_4_q;
  logic first_4_q;
  logic past_even_4_q;
  logic past_odd_4_q;

  function automatic logic past(input logic signed [SampleWidth-1:0] value,
                                input logic signed [ThresholdWidth-1:0] limit, input logic below);
    return below ? (ThresholdWidth'(value) < limit) : (ThresholdWidth'(value) > limit);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_4_q     <= 1'b0;
      first_4_q     <= 1'b0;
      past_even_4_q <= 1'b0;
      past_odd_4_q  <= 1'b0;
    end else begin
      valid_4_q     <= valid_3_q;
      first_4_q     <= first_3_q;
      past_even_4_q <= valid_3_q && eval_even_3_q && past(filtered_even_q, threshold, polarity);
      past_odd_4_q  <= valid_3_q && eval_odd_3_q && past(filtered_odd_q, threshold, polarity);
    end
  end

  // ===========================================================================
  // Stage 5: alignment with the rotation sum
  // ===========================================================================

  logic valid_5_q;
  logic first_5_q;
  logic past_even_5_q;
  logic past_odd_5_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_5_q     <= 1'b0;
      first_5_q     <= 1'b0;
      past_even_5_q <= 1'b0;
      past_odd_5_q  <= 1'b0;
    end else begin
      valid_5_q     <= valid_4_q;
      first_5_q     <= first_4_q;
      past_even_5_q <= past_even_4_q;
      past_odd_5_q  <= past_odd_4_q;
    end
  end

  // ===========================================================================
  // Stage 6: dwell count
  // ===========================================================================

  logic                valid_6_q;
  logic                first_6_q;
  logic                blip_6_q;
  logic [RunWidth-1:0] run_q;
  logic [RunWidth-1:0] run;
  logic [RunWidth-1:0] run_plus_one;
  logic [RunWidth-1:0] run_plus_two;
  logic [RunWidth-1:0] run_next;
  logic                blip_even;
  logic                blip_odd;

  // A run needs dwell samples, so a sample completes it when the run before
  // it is at least dwell - 1 long.
  assign run = first_5_q ? '0 : run_q;
  assign run_plus_one = run + 1'b1;
  assign run_plus_two = run + RunWidth'(2);
  assign blip_even = past_even_5_q && (run >= RunWidth'(dwell_minus_one));
  assign blip_odd     = past_odd_5_q &&
      (past_even_5_q ? (run_plus_one >= RunWidth'(dwell_minus_one)) : (dwell_minus_one == '0));

  always_comb begin
    if (!past_odd_5_q) begin
      run_next = '0;
    end else if (!past_even_5_q) begin
      run_next = RunWidth'(1);
    end else begin
      run_next = (run_plus_two > RunMax) ? RunMax : run_plus_two;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_6_q <= 1'b0;
      first_6_q <= 1'b0;
      blip_6_q  <= 1'b0;
      run_q     <= '0;
    end else begin
      valid_6_q <= valid_5_q;
      first_6_q <= first_5_q;
      blip_6_q  <= valid_5_q && (blip_even || blip_odd);
      if (valid_5_q) begin
        run_q <= run_next;
      end
    end
  end

  // ===========================================================================
  // Stage 7: blip decision
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blip <= 1'b0;
    end else if (valid_6_q || first_6_q) begin
      blip <= (blip && !first_6_q) || blip_6_q;
    end
  end

endmodule
