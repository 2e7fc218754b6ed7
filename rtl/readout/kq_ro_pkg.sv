// =============================================================================
// kq_ro_pkg.sv : readout widths, register map and types
// =============================================================================

package kq_ro_pkg;
  import kq_pkg::*;

  // ===========================================================================
  // Widths and limits
  // ===========================================================================

  localparam int RoDelayWidth = 16;
  localparam int CoefWidth = 16;
  localparam int ThresholdWidth = 32;
  localparam int InShiftWidth = 5;
  localparam int OutShiftWidth = 5;
  localparam int FilterWidth = 4;
  localparam int DwellWidth = 16;

  localparam int MaxInShift = 16;
  localparam int MaxFilter = 8;
  localparam int ResetCycles = 16;

  // weight lines of 16 entries
  localparam int WeightsPerLine = LineWidth / SampleWidth;
  localparam int WeightLines = WeightDepth / WeightsPerLine;
  localparam int WeightLineWidth = $clog2(WeightLines);
  localparam int WeightOffsetWidth = $clog2(WeightsPerLine);

  // reference ci and cq, and one weighted sample before the input shift
  localparam int RefWidth = SincosWidth;
  localparam int PartWidth = SampleWidth + RefWidth - 1;

  // ===========================================================================
  // Register words (offsets are in kq_pkg)
  // ===========================================================================

  // words of one discrimination set
  localparam logic [2:0] SetRotation = RegRoRotation[4:2];
  localparam logic [2:0] SetThreshold = RegRoThreshold[4:2];
  localparam logic [2:0] SetShift = RegRoShift[4:2];
  localparam logic [2:0] SetWeight = RegRoWeight[4:2];
  localparam logic [2:0] SetCharge = RegRoCharge[4:2];

  localparam logic [31:0] RotationReset = 32'h0000_7fff;

  // ===========================================================================
  // Types
  // ===========================================================================

  // Elements of a packed array are signed only through a signed element type.
  typedef logic signed [SincosWidth-1:0] sincos_t;
  typedef logic signed [RefWidth-1:0] ref_t;
  typedef logic signed [PartWidth-1:0] part_t;

  typedef struct packed {
    logic signed [CoefWidth-1:0]      cosine;
    logic signed [CoefWidth-1:0]      sine;
    logic signed [ThresholdWidth-1:0] threshold;
    logic [InShiftWidth-1:0]          in_shift;
    logic [OutShiftWidth-1:0]         out_shift;
    logic [WeightAddrWidth-1:0]       weight_base;
    logic [FilterWidth-1:0]           filter;
    logic                             polarity;
    logic [DwellWidth-1:0]            dwell;
  } disc_set_t;

  // Settings of one window, taken at its start. The sine is stored negated
  // and the dwell less one, with a dwell of 0 acting as 1.
  typedef struct packed {
    logic                             charge;
    logic [InShiftWidth-1:0]          in_shift;
    logic signed [CoefWidth-1:0]      cosine;
    logic signed [CoefWidth:0]        minus_sine;
    logic [OutShiftWidth-1:0]         out_shift;
    logic signed [ThresholdWidth-1:0] threshold;
    logic [FilterWidth-1:0]           filter;
    logic                             polarity;
    logic [DwellWidth-1:0]            dwell_minus_one;
    logic [ResultBitWidth-1:0]        result_bit;
    logic [TagWidth-1:0]              tag;
  } window_settings_t;

  // settings still needed after stage 4
  typedef struct packed {
    logic                             charge;
    logic [OutShiftWidth-1:0]         out_shift;
    logic signed [ThresholdWidth-1:0] threshold;
    logic [ResultBitWidth-1:0]        result_bit;
    logic [TagWidth-1:0]              tag;
  } tail_settings_t;

  // marks of one sample cycle
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } marks_t;

endpackage
