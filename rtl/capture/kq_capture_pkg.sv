// =============================================================================
// kq_capture_pkg.sv : capture record layout, register map and limits
// =============================================================================

package kq_capture_pkg;
  import kq_pkg::*;

  // ===========================================================================
  // Sources
  // ===========================================================================

  localparam int NumSources = 2 * NumInputs;
  localparam int SourceRaw0 = 0;
  localparam int SourceResult0 = NumInputs;

  localparam int EnableRaw0 = 0;
  localparam int EnableResults = NumInputs;
  localparam int EnableWidth = NumInputs + 1;

  // records dropped in one cycle
  localparam int DropCountWidth = $clog2(NumSources + 1);

  // ===========================================================================
  // Records, FIFO and bursts
  // ===========================================================================

  localparam int BeatBytes = CapDataWidth / 8;
  localparam int BeatsPerRecord = 2;
  localparam int RecordBytes = BeatsPerRecord * BeatBytes;
  localparam int SamplesPerRecord = CapDataWidth / SampleWidth;
  localparam int PairsPerRecord = SamplesPerRecord / AdcLanes;
  localparam int PairCountWidth = $clog2(PairsPerRecord);
  localparam int IndexWidth = WindowWidth + 1;
  localparam int SampleCountWidth = 4;
  localparam int KindWidth = 2;
  localparam int HeaderSpare = CapDataWidth - TimeWidth - KindWidth - 1 - ResultBitWidth -
      TagWidth - SampleCountWidth - IndexWidth - 2;

  localparam int FifoDepth = 64;
  localparam int FifoAddrWidth = $clog2(FifoDepth);
  localparam int FifoPtrWidth = FifoAddrWidth + 1;

  localparam int MaxBurstBeats = 16;
  localparam int MaxBursts = 4;
  localparam int BurstIdWidth = $clog2(MaxBursts);
  localparam int BurstPtrWidth = BurstIdWidth + 1;
  localparam int BoundaryBytes = 4096;
  localparam int BoundaryBits = $clog2(BoundaryBytes);
  localparam int BeatOffsetBits = $clog2(BeatBytes);

  localparam int OffsetWidth = 32;
  localparam int SizeWidth = 6;
  localparam int SizeMin = 12;
  localparam int SizeMax = 32;
  localparam int BaseHiWidth = CapAddrWidth - OffsetWidth;

  // The result of a window is written L_RESULT - L_DELIVER cycles after its
  // last ADC cycle, which is the time its record carries.
  localparam int ResultAge = LResult - LDeliver;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [2:0] AxiSizeBeat = 3'($clog2(BeatBytes));
  localparam logic [3:0] AxiCache = 4'b0011;
  localparam logic [2:0] AxiProt = 3'b000;

  // ===========================================================================
  // Record layout, beat 0 at the lower address
  // ===========================================================================

  typedef enum logic [KindWidth-1:0] {
    KIND_NONE       = 2'd0,
    KIND_RAW        = 2'd1,
    KIND_INTEGRATED = 2'd2
  } record_kind_e;

  typedef struct packed {
    logic [HeaderSpare-1:0]      reserved;
    logic                        invalid;
    logic                        value;
    logic [IndexWidth-1:0]       index;
    logic [SampleCountWidth-1:0] count;
    logic [TagWidth-1:0]         tag;
    logic [ResultBitWidth-1:0]   result_bit;
    logic                        input_index;
    record_kind_e                kind;
    time_t                       stamp;
  } header_t;

  typedef struct packed {
    logic [CapDataWidth-1:0] payload;
    header_t                 header;
  } record_t;

  // ===========================================================================
  // Register fields (offsets are in kq_pkg)
  // ===========================================================================

  localparam int CmdResetBit = 0;
  localparam int CmdClearStopBit = 1;

  localparam int StatusIdleBit = 0;
  localparam int StatusStoppedBit = 1;
  localparam int StatusOverflowBit = 2;

  localparam logic [SizeWidth-1:0] SizeReset = SizeWidth'(SizeMin);

  // mask of the offsets inside a ring of 2^size bytes
  function automatic logic [OffsetWidth-1:0] ring_mask(logic [SizeWidth-1:0] size);
    for (int b = 0; b < OffsetWidth; b++) begin
      ring_mask[b] = SizeWidth'(b) < size;
    end
  endfunction

endpackage
