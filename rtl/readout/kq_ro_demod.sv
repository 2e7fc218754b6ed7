// =============================================================================
// kq_ro_demod.sv : demodulator and discriminator of one readout input
// =============================================================================

module kq_ro_demod
  import kq_pkg::*;
  import kq_ro_pkg::*;
#(
    parameter int InputIndex = 0
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic               [AdcLanes-1:0][SampleWidth-1:0] adc_data,
    input  logic                                               adc_oor,
    input  logic                                               nco_clear,
           kq_window_if.demod                                  window,
           kq_result_if.source                                 result,
           kq_mem_if.slave                                     weights,
           kq_reg_if.slave                                     regs,
           kq_err_if.source                                    err,
    output logic                                               window_open,
    output logic                                               in_reset,

    // raw samples for capture, one cycle after their ADC cycle
    output logic                                       capture_valid,
    output logic                                       capture_last,
    output logic [     WindowWidth:0]                  capture_index,
    output logic [ResultBitWidth-1:0]                  capture_bit,
    output logic [      TagWidth-1:0]                  capture_tag,
    output logic [      AdcLanes-1:0][SampleWidth-1:0] capture_samples
);

  localparam logic signed [SampleWidth-1:0] FullScaleHigh = {1'b0, {(SampleWidth - 1) {1'b1}}};
  localparam logic signed [SampleWidth-1:0] FullScaleLow = {1'b1, {(SampleWidth - 1) {1'b0}}};
  localparam int SelectLead = 3;
  localparam int ResetCountWidth = $clog2(ResetCycles + 1);

  if (InputIndex < 0 || InputIndex >= NumInputs) begin : g_index_check
    $error("kq_ro_demod: input index %0d out of range", InputIndex);
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic                         charge_mode;
  logic                         update_mode;
  logic                         update_next;
  logic      [RoDelayWidth-1:0] ro_delay;
  phase_t                       nco_step;
  phase_t                       nco_step_x6;
  phase_t                       nco_step_x7;
  disc_set_t                    sets          [NumDiscSets];
  logic                         readout_reset;
  logic                         busy;

  kq_ro_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs         (regs),
      .busy         (busy),
      .committed    (window.committed),
      .in_reset     (in_reset),
      .charge_mode  (charge_mode),
      .update_mode  (update_mode),
      .update_next  (update_next),
      .ro_delay     (ro_delay),
      .nco_step     (nco_step),
      .nco_step_x6  (nco_step_x6),
      .nco_step_x7  (nco_step_x7),
      .sets         (sets),
      .readout_reset(readout_reset)
  );

  // ===========================================================================
  // Readout reset
  // ===========================================================================

  // The command is seen in C+2 and the input is in reset from C+3 for 16
  // cycles. The window interface shows the state of the next cycle.
  logic [ResetCountWidth-1:0] reset_count_q;
  logic                       window_end;
  logic                       end_start_q;

  // A cut from the measurement unit ends the window as the reset does,
  // without the reset period.
  assign window_end = readout_reset || window.cut;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_count_q <= '0;
      end_start_q   <= 1'b0;
    end else begin
      end_start_q <= window_end;
      if (readout_reset) begin
        reset_count_q <= ResetCountWidth'(ResetCycles);
      end else if (reset_count_q != '0) begin
        reset_count_q <= reset_count_q - 1'b1;
      end
    end
  end

  assign in_reset = reset_count_q != '0;

  // ===========================================================================
  // Window schedule
  // ===========================================================================

  // The schedule runs in selection cycles, two cycles ahead of the ADC cycle
  // of the samples, so weights can be picked before the samples arrive.
  typedef enum logic [2:0] {
    RO_IDLE,
    RO_WAIT,
    RO_SELECT,
    RO_CLOSE,
    RO_LAST
  } schedule_e;

  schedule_e                    state_q;
  logic      [RoDelayWidth-1:0] wait_q;
  logic      [ WindowWidth-1:0] length_q;
  logic                         busy_q;
  logic                         accept;
  logic                         select;
  logic                         select_first;
  logic                         select_last;
  logic      [ WindowWidth-1:0] length_start;
  logic                         busy_next;

  assign accept       = window.start && !busy_q;
  assign busy         = busy_q || window.start;
  assign window_open  = busy;
  assign select_first = (state_q == RO_WAIT) && (wait_q == '0) && !window_end;
  assign select       = ((state_q == RO_SELECT) && !window_end) || select_first;
  assign select_last  = select && (length_q == '0);
  assign length_start = (window.window == '0) ? '0 : window.window - 1'b1;

  // A window ends in its last ADC cycle W. The selection of W happens in
  // W-2, and RO_CLOSE and RO_LAST are the cycles W-1 and W.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= RO_IDLE;
      wait_q   <= '0;
      length_q <= '0;
      busy_q   <= 1'b0;
    end else begin
      busy_q <= busy_next;
      if (window_end) begin
        state_q <= RO_IDLE;
      end else if (accept) begin
        state_q  <= RO_WAIT;
        wait_q   <= ro_delay - RoDelayWidth'(SelectLead);
        length_q <= length_start;
      end else begin
        case (state_q)
          RO_WAIT: begin
            if (wait_q != '0) begin
              wait_q <= wait_q - 1'b1;
            end else if (length_q == '0) begin
              state_q <= RO_CLOSE;
            end else begin
              state_q  <= RO_SELECT;
              length_q <= length_q - 1'b1;
            end
          end
          RO_SELECT: begin
            if (length_q == '0) begin
              state_q <= RO_CLOSE;
            end else begin
              length_q <= length_q - 1'b1;
            end
          end
          RO_CLOSE: state_q <= RO_LAST;
          RO_LAST:  state_q <= RO_IDLE;
          default:  state_q <= RO_IDLE;
        endcase
      end
    end
  end

  assign busy_next = accept || (state_q inside {RO_WAIT, RO_SELECT, RO_CLOSE});

  // Busy three cycles ahead, for the arbitration in S-3. The last sample of
  // the window is wait_q + length_q + 2 cycles away in RO_WAIT and
  // length_q + 2 cycles away in RO_SELECT.
  assign window.busy_ahead = ((state_q == RO_WAIT) && (wait_q != '0 || length_q != '0)) ||
      ((state_q == RO_SELECT) && (length_q != '0));

  // ===========================================================================
  // Settings of the window
  // ===========================================================================

  window_settings_t settings_start;
  window_settings_t settings_q;
  disc_set_t set_start;

  assign set_start = sets[window.disc_set];

  always_comb begin
    settings_start.charge          = charge_mode;
    settings_start.in_shift        = set_start.in_shift;
    settings_start.cosine          = set_start.cosine;
    settings_start.minus_sine      = -(CoefWidth + 1)'(set_start.sine);
    settings_start.out_shift       = set_start.out_shift;
    settings_start.threshold       = set_start.threshold;
    settings_start.filter          = set_start.filter;
    settings_start.polarity        = set_start.polarity;
    settings_start.dwell_minus_one = (set_start.dwell == '0) ? '0 : set_start.dwell - 1'b1;
    settings_start.result_bit      = window.result_bit;
    settings_start.tag             = window.tag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settings_q <= '0;
    end else if (accept) begin
      settings_q <= settings_start;
    end
  end

  // ===========================================================================
  // Invalid causes of the schedule
  // ===========================================================================

  // A clear pulse in cycle c zeroes racc in c+1, so the registered pulse is
  // checked against the windows scheduled before c+1. A window accepted in
  // c+1 itself opens at least MIN_RO_DELAY later on the cleared phase, so a
  // run that starts with a clear and an RDO keeps its first shot.
  logic clear_effect_q;
  logic clear_in_window;
  logic schedule_invalid_q;
  logic force_end;

  assign force_end       = end_start_q && busy_q;
  assign clear_in_window = clear_effect_q && busy_q && !force_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_effect_q     <= 1'b0;
      schedule_invalid_q <= 1'b0;
    end else begin
      clear_effect_q <= nco_clear;
      if (accept) begin
        schedule_invalid_q <= in_reset || update_mode;
      end else if (clear_in_window) begin
        schedule_invalid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid  <= 1'b0;
      err.code   <= ERR_NONE;
      err.detail <= '0;
    end else begin
      err.valid <= clear_in_window || force_end;
      if (force_end) begin
        err.code   <= ERR_RDO_CUT;
        err.detail <= ErrDetailWidth'(settings_q.result_bit);
      end else begin
        err.code   <= ERR_RO_CLEAR_IN_WINDOW;
        err.detail <= ErrDetailWidth'(InputIndex);
      end
    end
  end

  // ===========================================================================
  // Input state for the measurement unit
  // ===========================================================================

  logic rmw_hold_next;

  assign window.update_mode = update_next || rmw_hold_next;
  assign window.in_reset    = readout_reset || (reset_count_q > ResetCountWidth'(1));

  // ===========================================================================
  // Weights, selected in cycle t-2 and held in t-1
  // ===========================================================================

  sample_t [AdcLanes-1:0] weight;
  marks_t                 select_marks;
  marks_t                 weight_marks_q;
  marks_t                 reference_marks_q;

  kq_weight_mem u_weight_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .host         (weights),
      .update_mode  (update_mode),
      .busy         (busy),
      .in_reset     (in_reset),
      .rmw_hold_next(rmw_hold_next),
      .start        (accept),
      .base         (set_start.weight_base),
      .select       (select),
      .select_last  (select_last),
      .stop         (window_end),
      .weight       (weight)
  );

  assign select_marks = '{valid: select, first: select_first, last: select_last};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weight_marks_q    <= '0;
      reference_marks_q <= '0;
    end else begin
      weight_marks_q    <= select_marks;
      reference_marks_q <= weight_marks_q;
    end
  end

  // ===========================================================================
  // Readout NCO and reference
  // ===========================================================================

  sincos_t [AdcLanes-1:0] sine;
  sincos_t [AdcLanes-1:0] cosine;

  kq_ro_nco u_nco (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (nco_clear),
      .step   (nco_step),
      .step_x6(nco_step_x6),
      .step_x7(nco_step_x7),
      .sine   (sine),
      .cosine (cosine)
  );

  // ===========================================================================
  // Stage 1: ADC input register
  // ===========================================================================

  window_settings_t                sample_settings_q;
  tail_settings_t                  tail_settings_q;
  marks_t                          marks_q           [1:7];
  logic                            invalid_q         [1:7];
  sample_t          [AdcLanes-1:0] sample_q;
  logic                            sample_bad_q;
  logic                            opened_q;
  logic                            first_in;
  logic                            empty_first;

  // A window ended by the readout reset before it opened still yields one
  // result, so its last mark also carries a first mark.
  assign empty_first = force_end && !opened_q;
  assign first_in    = reference_marks_q.first || empty_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marks_q[1]   <= '0;
      invalid_q[1] <= 1'b0;
      sample_bad_q <= 1'b0;
      opened_q     <= 1'b0;
    end else begin
      marks_q[1] <= '{
          valid: reference_marks_q.valid,
          first: first_in,
          last: reference_marks_q.last || force_end
      };
      invalid_q[1] <= schedule_invalid_q || clear_in_window || force_end;
      sample_bad_q <= reference_marks_q.valid &&
          (adc_oor || adc_data[0] inside {FullScaleHigh, FullScaleLow} ||
           adc_data[1] inside {FullScaleHigh, FullScaleLow});
      if (accept) begin
        opened_q <= 1'b0;
      end else if (first_in) begin
        opened_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reference_marks_q.valid) begin
      sample_q <= adc_data;
    end
  end

  // A window ended before it opened keeps its result bit and tag apart, so
  // that its first mark, which can come a few cycles after the last sample of
  // the window before, leaves the settings of that window alone.
  logic [ResultBitWidth-1:0] empty_bit_q;
  logic [      TagWidth-1:0] empty_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_settings_q <= '0;
    end else if (reference_marks_q.first) begin
      sample_settings_q <= settings_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      empty_bit_q <= '0;
      empty_tag_q <= '0;
    end else if (empty_first) begin
      empty_bit_q <= settings_q.result_bit;
      empty_tag_q <= settings_q.tag;
    end
  end

  logic reflect_1;
  logic charge_1;

  assign reflect_1 = marks_q[1].valid && !sample_settings_q.charge;
  assign charge_1  = marks_q[1].valid && sample_settings_q.charge;

  // ===========================================================================
  // Raw samples for capture
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_index <= '0;
    end else if (reference_marks_q.valid) begin
      capture_index <= reference_marks_q.first ? '0 : capture_index + (WindowWidth + 1)'(AdcLanes);
    end
  end

  assign capture_valid   = marks_q[1].valid;
  assign capture_last    = marks_q[1].last;
  assign capture_bit     = sample_settings_q.result_bit;
  assign capture_tag     = sample_settings_q.tag;
  assign capture_samples = sample_q;

  // ===========================================================================
  // Reflectometry: reference, weighting and integration
  // ===========================================================================

  part_t       [AdcLanes-1:0] part_i;
  part_t       [AdcLanes-1:0] part_q;
  logic        [AdcLanes-1:0] round_i;
  logic        [AdcLanes-1:0] round_q;
  logic                       reflect_2_q;
  logic signed [SumWidth-1:0] sum_i;
  logic signed [SumWidth-1:0] sum_q;
  logic                       saturated_i;
  logic                       saturated_q;

  kq_ddc u_ddc (
      .clk            (clk),
      .rst_n          (rst_n),
      .reference_valid(weight_marks_q.valid),
      .weight         (weight),
      .sine           (sine),
      .cosine         (cosine),
      .sample_valid   (reflect_1),
      .sample         (sample_q),
      .in_shift       (sample_settings_q.in_shift),
      .part_i         (part_i),
      .part_q         (part_q),
      .round_i        (round_i),
      .round_q        (round_q)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reflect_2_q <= 1'b0;
    end else begin
      reflect_2_q <= reflect_1;
    end
  end

  kq_integrator u_integrator_i (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (reflect_2_q),
      .first    (marks_q[2].first),
      .part     (part_i),
      .round    (round_i),
      .sum      (sum_i),
      .saturated(saturated_i)
  );

  kq_integrator u_integrator_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (reflect_2_q),
      .first    (marks_q[2].first),
      .part     (part_q),
      .round    (round_q),
      .sum      (sum_q),
      .saturated(saturated_q)
  );

  // ===========================================================================
  // Reflectometry: discriminator, stages 4 to 7
  // ===========================================================================

  // The sums hold from stage 3 until the first sample of the next window is
  // added at the end of W+7 at the earliest, so stage 8 takes them directly.
  logic outcome;
  logic out_of_range;

  kq_discriminator u_discriminator (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (marks_q[3].last && !sample_settings_q.charge),
      .sum_i       (sum_i),
      .sum_q       (sum_q),
      .cosine      (sample_settings_q.cosine),
      .minus_sine  (sample_settings_q.minus_sine),
      .out_shift   (tail_settings_q.out_shift),
      .threshold   (tail_settings_q.threshold),
      .outcome     (outcome),
      .out_of_range(out_of_range)
  );

  // ===========================================================================
  // Charge sensing, stages 2 to 7
  // ===========================================================================

  logic too_short;
  logic blip;

  kq_charge_sense u_charge (
      .clk            (clk),
      .rst_n          (rst_n),
      .read_enable    (reference_marks_q.valid && settings_q.charge),
      .read_filter    (settings_q.filter),
      .valid          (charge_1),
      .first          (marks_q[1].first),
      .sample         (sample_q),
      .filter         (sample_settings_q.filter),
      .threshold      (sample_settings_q.threshold),
      .polarity       (sample_settings_q.polarity),
      .dwell_minus_one(sample_settings_q.dwell_minus_one),
      .too_short      (too_short),
      .blip           (blip)
  );

  // ===========================================================================
  // Marks, stages 2 to 7
  // ===========================================================================

  // A stage uses the settings of the window whose first sample it has seen.
  // Stage 1 takes them in cycle O and keeps them until the first sample of
  // the next window, no earlier than W+5. The tail copy is taken as that
  // sample enters stage 4 and serves stages 5 to 8.
  logic bad_seen_q;
  logic bad_so_far;

  assign bad_so_far = (bad_seen_q && !marks_q[1].first) || sample_bad_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bad_seen_q <= 1'b0;
    end else if (marks_q[1].valid || marks_q[1].first) begin
      bad_seen_q <= bad_so_far;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 2; s <= 7; s++) begin
        marks_q[s]   <= '0;
        invalid_q[s] <= 1'b0;
      end
    end else begin
      for (int s = 2; s <= 7; s++) begin
        marks_q[s]   <= marks_q[s-1];
        invalid_q[s] <= invalid_q[s-1];
      end
      invalid_q[2] <= invalid_q[1] || bad_so_far;
      invalid_q[4] <= invalid_q[3] || (sample_settings_q.charge ?
          (too_short || !marks_q[3].valid) : (saturated_i || saturated_q));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_settings_q <= '0;
    end else if (marks_q[3].first && marks_q[3].valid) begin
      tail_settings_q <= '{
          charge: sample_settings_q.charge,
          out_shift: sample_settings_q.out_shift,
          threshold: sample_settings_q.threshold,
          result_bit: sample_settings_q.result_bit,
          tag: sample_settings_q.tag
      };
    end
  end

  // ===========================================================================
  // Stage 8: result
  // ===========================================================================

  // The integrators idle in charge sensing and still hold the sums of an
  // earlier window, so a charge-sensing result carries zero sums. So does the
  // result of a window ended before it opened, whose first mark carries no
  // sample. The integrators then keep the sums of the window before, whose
  // result may still be on its way to this stage.

  logic invalid_7;
  logic empty_7;
  logic no_sums_7;

  assign invalid_7 = invalid_q[7] || (!tail_settings_q.charge && out_of_range);
  assign empty_7   = marks_q[7].first && !marks_q[7].valid;
  assign no_sums_7 = tail_settings_q.charge || empty_7;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result.valid      <= 1'b0;
      result.result_bit <= '0;
      result.value      <= 1'b0;
      result.invalid    <= 1'b0;
      result.tag        <= '0;
      result.sum_i      <= '0;
      result.sum_q      <= '0;
    end else begin
      result.valid <= marks_q[7].last;
      if (marks_q[7].last) begin
        result.result_bit <= empty_7 ? empty_bit_q : tail_settings_q.result_bit;
        result.tag        <= empty_7 ? empty_tag_q : tail_settings_q.tag;
        result.invalid    <= invalid_7;
        result.value      <= !invalid_7 && (tail_settings_q.charge ? blip : outcome);
        result.sum_i      <= no_sums_7 ? '0 : sum_i;
        result.sum_q      <= no_sums_7 ? '0 : sum_q;
      end
    end
  end

endmodule
