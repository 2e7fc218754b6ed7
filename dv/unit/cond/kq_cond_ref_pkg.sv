// =============================================================================
// kq_cond_ref_pkg.sv : reference model of the conditioning arithmetic
// =============================================================================

package kq_cond_ref_pkg;
  import kq_pkg::*;

  localparam int CoefWidth = 16;
  localparam int CoefFrac = 14;
  localparam int FirTaps = 16;
  localparam int IirDecayWidth = 22;
  localparam int IirGainWidth = 30;
  localparam int IirDecayFrac = 26;
  localparam int IirGainFrac = 32;
  localparam int IirCutShift = 27;
  localparam int IirSections = 2;
  localparam int X2Width = 20;
  localparam int StateWidth = 56;
  localparam int StateFrac = 32;
  localparam longint Unity = longint'(1) << CoefFrac;

  typedef struct {
    bit     dc_mode;
    longint matrix[4];
    longint offset[2];
    longint fir_i[FirTaps];
    longint fir_q[FirTaps];
    longint iir_d[IirSections][Lanes];
    longint iir_b[IirSections][Lanes];
  } coef_t;

  // Section states after a cycle, with the number of clamps in that cycle
  typedef struct {
    longint value[IirSections];
    int     clamps;
  } iir_state_t;

  // ===========================================================================
  // Fixed point
  // ===========================================================================

  function automatic longint rnd(longint value, int shift);
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic bit fits(longint value, int width);
    return value >= -(longint'(1) << (width - 1)) && value < (longint'(1) << (width - 1));
  endfunction

  function automatic longint clamp(longint value, int width);
    if (value >= (longint'(1) << (width - 1))) return (longint'(1) << (width - 1)) - 1;
    if (value < -(longint'(1) << (width - 1))) return -(longint'(1) << (width - 1));
    return value;
  endfunction

  function automatic longint signed_field(longint raw, int width);
    longint value;
    value = raw & ((longint'(1) << width) - 1);
    return (value >= (longint'(1) << (width - 1))) ? value - (longint'(1) << width) : value;
  endfunction

  // ===========================================================================
  // Coefficient sets
  // ===========================================================================

  function automatic coef_t identity(bit dc_mode);
    coef_t coef;
    coef.dc_mode = dc_mode;
    coef.matrix = '{Unity, 0, 0, Unity};
    coef.offset = '{0, 0};
    coef.fir_i = '{default: 0};
    coef.fir_q = '{default: 0};
    coef.fir_i[0] = Unity;
    coef.fir_q[0] = Unity;
    coef.iir_d = '{default: '{default: 0}};
    coef.iir_b = '{default: '{default: 0}};
    return coef;
  endfunction

  // Look-ahead decays and gains of s[n] = a s[n-1] + g x[n] for both sections
  function automatic coef_t poles(coef_t coef, real a[IirSections], real g[IirSections]);
    real power;
    for (int k = 0; k < IirSections; k++) begin
      power = 1.0;
      for (int m = 0; m < Lanes; m++) begin
        coef.iir_b[k][m] = longint'($rtoi(g[k] * power * 2.0 ** IirGainFrac));
        power = power * a[k];
        coef.iir_d[k][m] = longint'($rtoi((1.0 - power) * 2.0 ** IirDecayFrac));
      end
    end
    return coef;
  endfunction

  // ===========================================================================
  // Chain
  // ===========================================================================

  function automatic void qmc(coef_t coef, longint i, longint q, output longint x1_i,
                              output longint x1_q);
    if (coef.dc_mode) begin
      x1_i = i + coef.offset[0];
      x1_q = 0;
    end else begin
      x1_i = rnd(coef.matrix[0] * i + coef.matrix[1] * q, CoefFrac) + coef.offset[0];
      x1_q = rnd(coef.matrix[2] * i + coef.matrix[3] * q, CoefFrac) + coef.offset[1];
    end
  endfunction

  // samples[k] is x1[n - k]; the result is rounded but not yet clamped
  function automatic longint fir(longint taps[FirTaps], longint samples[FirTaps]);
    longint total;
    total = 0;
    for (int k = 0; k < FirTaps; k++) begin
      total += taps[k] * samples[k];
    end
    return rnd(total, CoefFrac);
  endfunction

  // One cycle of both sections on the I rail. The caller passes the states of
  // the previous cycle, zero when that cycle was masked.
  function automatic iir_state_t iir(coef_t coef, longint x[Lanes], iir_state_t previous,
                                     output longint x3[Lanes]);
    iir_state_t state;
    longint value;
    longint multiplicand;
    longint merged[Lanes];
    state.clamps = 0;
    merged = '{default: 0};
    for (int k = 0; k < IirSections; k++) begin
      multiplicand = 2 * (previous.value[k] >>> IirCutShift) + 1;
      for (int p = 0; p < Lanes; p++) begin
        value = previous.value[k] - coef.iir_d[k][p] * multiplicand;
        for (int i = 0; i <= p; i++) begin
          value += coef.iir_b[k][p-i] * x[i];
        end
        state.clamps += int'(!fits(value, StateWidth));
        value = clamp(value, StateWidth);
        merged[p] += value;
        if (p == Lanes - 1) state.value[k] = value;
      end
    end
    for (int p = 0; p < Lanes; p++) begin
      x3[p] = x[p] + rnd(merged[p], StateFrac);
    end
    return state;
  endfunction

  // ===========================================================================
  // Port images
  // ===========================================================================

  function automatic logic [3:0][CoefWidth-1:0] matrix_port(coef_t coef);
    logic [3:0][CoefWidth-1:0] value;
    for (int index = 0; index < 4; index++) value[index] = CoefWidth'(coef.matrix[index]);
    return value;
  endfunction

  function automatic logic [1:0][SampleWidth-1:0] offset_port(coef_t coef);
    return {SampleWidth'(coef.offset[1]), SampleWidth'(coef.offset[0])};
  endfunction

  function automatic logic [FirTaps-1:0][CoefWidth-1:0] taps_port(longint taps[FirTaps]);
    logic [FirTaps-1:0][CoefWidth-1:0] value;
    for (int k = 0; k < FirTaps; k++) value[k] = CoefWidth'(taps[k]);
    return value;
  endfunction

  function automatic logic [IirSections-1:0][Lanes-1:0][IirDecayWidth-1:0] decay_port(
      longint coef[IirSections][Lanes]);
    logic [IirSections-1:0][Lanes-1:0][IirDecayWidth-1:0] value;
    for (int k = 0; k < IirSections; k++) begin
      for (int p = 0; p < Lanes; p++) value[k][p] = IirDecayWidth'(coef[k][p]);
    end
    return value;
  endfunction

  function automatic logic [IirSections-1:0][Lanes-1:0][IirGainWidth-1:0] gain_port(
      longint coef[IirSections][Lanes]);
    logic [IirSections-1:0][Lanes-1:0][IirGainWidth-1:0] value;
    for (int k = 0; k < IirSections; k++) begin
      for (int p = 0; p < Lanes; p++) value[k][p] = IirGainWidth'(coef[k][p]);
    end
    return value;
  endfunction

endpackage
