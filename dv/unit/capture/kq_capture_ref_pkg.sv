// =============================================================================
// kq_capture_ref_pkg.sv : reference model of capture records
// =============================================================================

package kq_capture_ref_pkg;
  import kq_pkg::*;

  localparam int RecordBytes = 32;
  localparam int BeatBytes = CapDataWidth / 8;
  localparam int RecordBeats = RecordBytes / BeatBytes;
  localparam int RecordSamples = 8;
  localparam int RecordCycles = RecordSamples / AdcLanes;
  localparam int NumStreams = 2 * NumInputs;

  localparam int MinSizeLog2 = 12;
  localparam int MaxSizeLog2 = 32;

  // Register offsets of the capture window
  localparam logic [7:0] CapCtrl = 8'h00;
  localparam logic [7:0] CapCmd = 8'h04;
  localparam logic [7:0] CapStatus = 8'h08;
  localparam logic [7:0] CapBaseLo = 8'h0c;
  localparam logic [7:0] CapBaseHi = 8'h10;
  localparam logic [7:0] CapSize = 8'h14;
  localparam logic [7:0] CapWptr = 8'h18;
  localparam logic [7:0] CapRptr = 8'h1c;
  localparam logic [7:0] CapThreshold = 8'h20;
  localparam logic [7:0] CapDrops = 8'h24;

  // Register fields
  localparam int CtrlRawLsb = 0;
  localparam int CtrlResultBit = 2;
  localparam int CmdResetBit = 0;
  localparam int CmdClearBit = 1;
  localparam logic [31:0] StatusIdle = 32'h1;
  localparam logic [31:0] StatusStopped = 32'h2;
  localparam logic [31:0] StatusOverflow = 32'h4;

  typedef enum int {
    KindRaw    = 0,
    KindResult = 1
  } record_kind_e;

  typedef struct {
    record_kind_e kind;
    int           input_index;
    int           result_bit;
    logic [3:0]   tag;
    longint       stamp;
    longint       first_index;
    int           sample_count;
    logic [15:0]  samples[RecordSamples];
    longint       sum_i;
    longint       sum_q;
    bit           value;
    bit           invalid;
  } record_t;

  typedef logic [8*RecordBytes-1:0] record_bits_t;

  // One write burst as the memory model saw it
  typedef struct {
    int                      number;
    int                      epoch;
    logic [AxiIdWidth-1:0]   id;
    logic [CapAddrWidth-1:0] addr;
    int                      beats;
    logic [1:0]              resp;
    int                      data_beats;
    int                      empty_beats;
    longint                  done_cycle;
  } burst_t;

  // ===========================================================================
  // Record layout
  // ===========================================================================

  // The specification has no record table yet. These positions were read
  // from the records kq_capture writes and must be confirmed against it.
  localparam int StampLsb = 0;
  localparam int KindLsb = 48;
  localparam int InputLsb = 50;
  localparam int BitLsb = 51;
  localparam int TagLsb = 56;
  localparam int CountLsb = 60;
  localparam int IndexLsb = 64;
  localparam int ValueLsb = 97;
  localparam int InvalidLsb = 98;
  localparam int PayloadLsb = 128;
  localparam int SumSlot = 64;

  localparam logic [1:0] KindCodeRaw = 2'd1;
  localparam logic [1:0] KindCodeResult = 2'd2;

  // A result record is stamped with the last ADC cycle of its window.
  localparam int ResultStampLag = LResult - LDeliver;

  function automatic record_bits_t pack_record(record_t record);
    record_bits_t bits;

    bits = '0;
    bits[StampLsb+:TimeWidth] = record.stamp[TimeWidth-1:0];
    bits[InputLsb] = record.input_index[0];
    bits[BitLsb+:ResultBitWidth] = record.result_bit[ResultBitWidth-1:0];
    bits[TagLsb+:TagWidth] = record.tag;
    if (record.kind == KindRaw) begin
      bits[KindLsb+:2] = KindCodeRaw;
      bits[CountLsb+:4] = record.sample_count[3:0];
      bits[IndexLsb+:WindowWidth+1] = record.first_index[WindowWidth:0];
      for (int sample = 0; sample < RecordSamples; sample ++) begin
        bits[PayloadLsb+SampleWidth*sample+:SampleWidth] = record.samples[sample];
      end
    end else begin
      bits[KindLsb+:2] = KindCodeResult;
      bits[ValueLsb] = record.value;
      bits[InvalidLsb] = record.invalid;
      bits[PayloadLsb+:SumSlot] = SumSlot'(record.sum_i);
      bits[PayloadLsb+SumSlot+:SumSlot] = SumSlot'(record.sum_q);
    end
    return bits;
  endfunction

  function automatic string describe(record_t record);
    if (record.kind == KindRaw) begin
      return $sformatf(
          "raw input %0d bit %0d time %0d index %0d count %0d",
          record.input_index,
          record.result_bit,
          record.stamp,
          record.first_index,
          record.sample_count
      );
    end
    return $sformatf(
        "result input %0d bit %0d time %0d tag %0d value %0b invalid %0b",
        record.input_index,
        record.result_bit,
        record.stamp,
        record.tag,
        record.value,
        record.invalid
    );
  endfunction

  function automatic int stream_of(record_t record);
    return 2 * int'(record.kind) + record.input_index;
  endfunction

  // ===========================================================================
  // Ring arithmetic
  // ===========================================================================

  function automatic longint ring_bytes(int size_log2);
    return longint'(1) << size_log2;
  endfunction

  function automatic longint ring_distance(longint from, longint to, int size_log2);
    return (to - from) & (ring_bytes(size_log2) - 1);
  endfunction

  // One record slot stays empty, so WPTR equal to RPTR always means empty.
  function automatic longint ring_capacity(int size_log2);
    return ring_bytes(size_log2) / RecordBytes - 1;
  endfunction

endpackage
