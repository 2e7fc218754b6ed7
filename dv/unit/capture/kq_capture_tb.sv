// =============================================================================
// kq_capture_tb.sv : capture engine against a ring model
// =============================================================================

module kq_capture_tb;
  import kq_pkg::*;
  import kq_capture_ref_pkg::*;

  localparam int IndexBits = WindowWidth + 1;
  localparam int QuietLimit = 40000;
  localparam int MaxErrors = 20;
  localparam int PollCycles = 8;
  localparam int SettleCycles = 4;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  typedef struct {
    longint              start;
    int                  cycles;
    int                  result_bit;
    logic [TagWidth-1:0] tag;
    logic [15:0]         samples[$];
  } window_t;

  typedef struct {
    longint              cycle;
    int                  result_bit;
    bit                  value;
    bit                  invalid;
    logic [TagWidth-1:0] tag;
    longint              sum_i;
    longint              sum_q;
  } shot_t;

  typedef struct {
    longint      cycle;
    err_code_e   code;
    logic [15:0] detail;
  } log_event_t;

  typedef struct {
    bit          write;
    logic [7:0]  offset;
    logic [31:0] data;
  } reg_request_t;

  typedef struct {
    logic [31:0] rdata;
    bit          acknowledged;
    bit          error;
    err_code_e   code;
    longint      request_tick;
  } reg_response_t;

  logic                                                             clk;
  logic                                                             rst_n;
  time_t                                                            now;
  longint                                                           tick = 0;
  string                                                            test_name;
  int                                                               errors;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic   [    AxiIdWidth-1:0]                                      awid;
  logic   [  CapAddrWidth-1:0]                                      awaddr;
  logic   [               7:0]                                      awlen;
  logic   [               2:0]                                      awsize;
  logic   [               1:0]                                      awburst;
  logic   [               3:0]                                      awcache;
  logic   [               2:0]                                      awprot;
  logic                                                             awvalid;
  logic                                                             awready;
  logic   [  CapDataWidth-1:0]                                      wdata;
  logic   [CapDataWidth/8-1:0]                                      wstrb;
  logic                                                             wlast;
  logic                                                             wvalid;
  logic                                                             wready;
  logic   [    AxiIdWidth-1:0]                                      bid;
  logic   [               1:0]                                      bresp;
  logic                                                             bvalid;
  logic                                                             bready;

  logic   [     NumInputs-1:0]                                      capture_valid;
  logic   [     NumInputs-1:0]                                      capture_last;
  logic   [     NumInputs-1:0][     IndexBits-1:0]                  capture_index;
  logic   [     NumInputs-1:0][ResultBitWidth-1:0]                  capture_bit;
  logic   [     NumInputs-1:0][      TagWidth-1:0]                  capture_tag;
  logic   [     NumInputs-1:0][      AdcLanes-1:0][SampleWidth-1:0] capture_samples;

  logic                                                             capture_threshold;
  logic                                                             capture_overflow;
  logic                                                             capture_error;

  kq_result_if result_bus[NumInputs] ();
  kq_reg_if reg_bus ();
  kq_err_if err_bus ();

  kq_capture u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .now              (now),
      .m_axi_awid       (awid),
      .m_axi_awaddr     (awaddr),
      .m_axi_awlen      (awlen),
      .m_axi_awsize     (awsize),
      .m_axi_awburst    (awburst),
      .m_axi_awcache    (awcache),
      .m_axi_awprot     (awprot),
      .m_axi_awvalid    (awvalid),
      .m_axi_awready    (awready),
      .m_axi_wdata      (wdata),
      .m_axi_wstrb      (wstrb),
      .m_axi_wlast      (wlast),
      .m_axi_wvalid     (wvalid),
      .m_axi_wready     (wready),
      .m_axi_bid        (bid),
      .m_axi_bresp      (bresp),
      .m_axi_bvalid     (bvalid),
      .m_axi_bready     (bready),
      .capture_valid    (capture_valid),
      .capture_last     (capture_last),
      .capture_index    (capture_index),
      .capture_bit      (capture_bit),
      .capture_tag      (capture_tag),
      .capture_samples  (capture_samples),
      .results          (result_bus),
      .regs             (reg_bus),
      .err              (err_bus),
      .capture_threshold(capture_threshold),
      .capture_overflow (capture_overflow),
      .capture_error    (capture_error)
  );

  kq_axi_slave_mem u_memory (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awcache(awcache),
      .s_axi_awprot (awprot),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready)
  );

  // ===========================================================================
  // Model and stimulus state
  // ===========================================================================

  logic          [             2:0] shadow_ctrl;
  logic          [CapAddrWidth-1:0] shadow_base;
  int                               shadow_size;
  longint                           host_rptr;
  longint                           checked_to;
  record_bits_t                     expected            [NumStreams] [$];
  record_t                          expected_info       [NumStreams] [$];
  int                               produced            [NumStreams];
  int                               matched;
  int                               skipped;
  longint                           acked               [longint];
  int                               finished_seen;
  log_event_t                       events              [         $];
  int                               overflow_pulses;
  int                               error_pulses;
  bit                               empty_beats_allowed;

  window_t                          windows             [ NumInputs] [$];
  shot_t                            shots               [ NumInputs] [$];

  reg_request_t                     reg_requests        [         $];
  reg_response_t                    reg_responses       [         $];
  int                               reg_issued = 0;
  int                               reg_done = 0;
  longint                           reg_tick = 0;
  bit                               reg_pending = 1'b0;
  logic                             reg_ack_due;
  int                               reset_cycles = 0;
  int                               reset_offers = 0;
  longint                           response_cycles     [         $];
  longint                           command_cycles      [         $];
  longint                           last_write_cycle;

  // ===========================================================================
  // Testbench methods
  // ===========================================================================

  // Static methods of a class are compiled once, where tasks of the module
  // would be copied into every caller.
  class bench;

    // =========================================================================
    // Common
    // =========================================================================

    static function automatic void fail(string text);
      errors++;
      $display("[%0d] FAIL %s: %s", tick, test_name, text);
      if (errors >= MaxErrors) begin
        $fatal(1, "kq_capture_tb: too many errors");
      end
    endfunction

    static task automatic step(int cycles = 1);
      repeat (cycles) @(posedge clk);
    endtask

    static function automatic void clear_model();
      for (int stream = 0; stream < NumStreams; stream++) begin
        expected[stream].delete();
        expected_info[stream].delete();
        produced[stream] = 0;
      end
      matched    = 0;
      skipped    = 0;
      host_rptr  = 0;
      checked_to = 0;
      acked.delete();
      events.delete();
      overflow_pulses = 0;
      error_pulses    = 0;
    endfunction

    static function automatic void expect_record(record_t record);
      int stream;

      stream = stream_of(record);
      expected[stream].push_back(pack_record(record));
      expected_info[stream].push_back(record);
      produced[stream]++;
    endfunction

    // =========================================================================
    // Stimulus plans
    // =========================================================================

    static function automatic logic [15:0] random_sample();
      int pick;

      pick = $urandom_range(15);
      case (pick)
        0: return 16'h8000;
        1: return 16'h7fff;
        2: return 16'h0000;
        default: return 16'($urandom);
      endcase
    endfunction

    // Raw records carry the time base of the ADC cycle of their first sample,
    // which is one cycle before the hook presents it.
    static function automatic void plan_window(int input_index, longint start, int cycles,
                                               int result_bit);
      window_t window;

      window.start      = start;
      window.cycles     = cycles;
      window.result_bit = result_bit;
      window.tag        = TagWidth'($urandom);
      for (int sample = 0; sample < AdcLanes * cycles; sample ++) begin
        window.samples.push_back(random_sample());
      end
      windows[input_index].push_back(window);
      if (!shadow_ctrl[CtrlRawLsb+input_index]) return;

      for (int first = 0; first < AdcLanes * cycles; first += RecordSamples) begin
        record_t record;

        record.kind         = KindRaw;
        record.input_index  = input_index;
        record.result_bit   = result_bit;
        record.tag          = window.tag;
        record.stamp        = start + first / AdcLanes - 1;
        record.first_index  = first;
        record.sample_count = 0;
        record.sum_i        = 0;
        record.sum_q        = 0;
        record.value        = 1'b0;
        record.invalid      = 1'b0;
        for (int sample = 0; sample < RecordSamples; sample ++) begin
          if (first + sample < AdcLanes * cycles) begin
            record.samples[sample] = window.samples[first+sample];
            record.sample_count++;
          end else begin
            record.samples[sample] = '0;
          end
        end
        expect_record(record);
      end
    endfunction

    static function automatic longint random_sum();
      logic signed [SumWidth-1:0] value;

      value = SumWidth'({$urandom, $urandom});
      return longint'(value >>> $urandom_range(SumWidth - 8));
    endfunction

    static function automatic void plan_shot(int input_index, longint cycle);
      shot_t   shot;
      record_t record;

      shot.cycle      = cycle;
      shot.result_bit = $urandom_range(NumResultBits - 1);
      shot.invalid    = $urandom_range(7) == 0;
      shot.value      = shot.invalid ? 1'b0 : 1'($urandom);
      shot.tag        = 4'($urandom);
      shot.sum_i      = random_sum();
      shot.sum_q      = random_sum();
      shots[input_index].push_back(shot);
      if (!shadow_ctrl[CtrlResultBit]) return;

      record.kind         = KindResult;
      record.input_index  = input_index;
      record.result_bit   = shot.result_bit;
      record.tag          = shot.tag;
      record.stamp        = cycle - ResultStampLag;
      record.first_index  = 0;
      record.sample_count = 0;
      record.sum_i        = shot.sum_i;
      record.sum_q        = shot.sum_q;
      record.value        = shot.value;
      record.invalid      = shot.invalid;
      for (int sample = 0; sample < RecordSamples; sample ++) begin
        record.samples[sample] = '0;
      end
      expect_record(record);
    endfunction

    // Windows of one input keep at least the gap a readout can leave, and shots
    // of an input never share a cycle.
    static function automatic longint plan_traffic(longint start, longint span, int inputs,
                                                   int max_cycles, int min_gap, int max_gap,
                                                   int shot_gap);
      longint last;

      last = start;
      for (int input_index = 0; input_index < NumInputs; input_index++) begin
        longint cursor;

        if (!inputs[input_index]) continue;
        cursor = start + $urandom_range(8);
        while (cursor < start + span) begin
          int cycles;

          cycles = $urandom_range(4) == 0 ? 1 + $urandom_range(3) :
              1 + $urandom_range(max_cycles - 1);
          plan_window(input_index, cursor, cycles, $urandom_range(NumResultBits - 1));
          cursor += cycles + min_gap + $urandom_range(max_gap - min_gap);
          if (cursor > last) last = cursor;
        end
        if (shot_gap == 0) continue;
        cursor = start + $urandom_range(shot_gap);
        while (cursor < start + span) begin
          plan_shot(input_index, cursor);
          cursor += 1 + $urandom_range(shot_gap);
          if (cursor > last) last = cursor;
        end
      end
      return last;
    endfunction

    static function automatic bit plans_done();
      for (int input_index = 0; input_index < NumInputs; input_index++) begin
        if (windows[input_index].size() != 0 || shots[input_index].size() != 0) return 1'b0;
      end
      return 1'b1;
    endfunction

    static function automatic void drop_plans();
      for (int input_index = 0; input_index < NumInputs; input_index++) begin
        windows[input_index].delete();
        shots[input_index].delete();
      end
    endfunction

    // =========================================================================
    // Register access
    // =========================================================================

    static task automatic reg_access(input bit write, input logic [7:0] offset,
                                     input logic [31:0] data, output reg_response_t response);
      reg_request_t request;
      int           number;

      request.write  = write;
      request.offset = offset;
      request.data   = data;
      reg_requests.push_back(request);
      number = reg_issued++;
      while (reg_done <= number) @(posedge clk);
      response = reg_responses.pop_front();
    endtask

    static function automatic void check_write(logic [7:0] offset, logic [31:0] data,
                                               reg_response_t response, err_code_e expected_code);
      if (!response.acknowledged) begin
        fail($sformatf("write %h to offset %h not acknowledged", data, offset));
      end else if (expected_code == ERR_NONE && response.error) begin
        fail($sformatf("write %h to %h refused with %s", data, offset, response.code.name()));
      end else if (expected_code != ERR_NONE && (!response.error || response.code != expected_code)) begin
        fail($sformatf(
             "write %h to offset %h gave error %0b code %s, expected %s",
             data,
             offset,
             response.error,
             response.code.name(),
             expected_code.name()
             ));
      end
    endfunction

    static task automatic write_reg(logic [7:0] offset, logic [31:0] data,
                                    err_code_e expected_code = ERR_NONE);
      reg_response_t response;

      reg_access(1'b1, offset, data, response);
      check_write(offset, data, response, expected_code);
    endtask

    static task automatic read_reg(logic [7:0] offset, output logic [31:0] data);
      reg_response_t response;

      reg_access(1'b0, offset, '0, response);
      data = response.rdata;
      if (!response.acknowledged || response.error) begin
        fail($sformatf(
             "read of offset %h gave ack %0b error %0b",
             offset,
             response.acknowledged,
             response.error
             ));
      end
    endtask

    static task automatic expect_reg(logic [7:0] offset, logic [31:0] value, string name);
      logic [31:0] data;

      read_reg(offset, data);
      if (data !== value) begin
        fail($sformatf("%s reads %h, expected %h", name, data, value));
      end
    endtask

    // =========================================================================
    // Setup
    // =========================================================================

    static task automatic reset_dut(int cycles);
      rst_n <= 1'b0;
      drop_plans();
      step(cycles);
      rst_n <= 1'b1;
      step(1);
      u_memory.epoch++;
      u_memory.memory.delete();
      u_memory.window_bytes = 0;
      shadow_ctrl = '0;
      shadow_base = '0;
      shadow_size = MinSizeLog2;
      clear_model();
    endtask

    static task automatic set_backpressure(int aw_percent, int w_percent, int b_percent,
                                           int b_delay_max);
      u_memory.aw_percent  = aw_percent;
      u_memory.w_percent   = w_percent;
      u_memory.b_percent   = b_percent;
      u_memory.b_delay_max = b_delay_max;
      u_memory.hold_aw     = 1'b0;
      u_memory.w_allowance = -1;
      u_memory.b_allowance = -1;
    endtask

    static function automatic logic [CapAddrWidth-1:0] random_base(int size_log2);
      logic [63:0] value;

      value = {$urandom, $urandom};
      value = value & ((64'd1 << CapAddrWidth) - 1);
      return CapAddrWidth'((value >> size_log2) << size_log2);
    endfunction

    static task automatic capture_reset();
      u_memory.epoch++;
      empty_beats_allowed = 1'b1;
      write_reg(CapCmd, 32'(1 << CmdResetBit));
      wait_idle();
      empty_beats_allowed = 1'b0;
      u_memory.clear_counts();
    endtask

    // A capture reset empties the ring and must come before the CTRL write,
    // which is locked while the engine is busy. The base is cleared first
    // because SIZE is checked against it.
    static task automatic configure(logic [CapAddrWidth-1:0] base, int size_log2, logic [2:0] ctrl);
      set_backpressure(100, 100, 100, 0);
      capture_reset();
      expect_reg(CapWptr, 32'h0, "WPTR after a capture reset");
      expect_reg(CapRptr, 32'h0, "RPTR after a capture reset");
      write_reg(CapCtrl, '0);
      write_reg(CapBaseLo, '0);
      write_reg(CapBaseHi, '0);
      write_reg(CapSize, 32'(size_log2));
      write_reg(CapBaseLo, base[31:0]);
      write_reg(CapBaseHi, 32'(base[CapAddrWidth-1:32]));
      write_reg(CapCtrl, 32'(ctrl));
      shadow_ctrl = ctrl;
      shadow_base = base;
      shadow_size = size_log2;
      u_memory.window_base = base;
      u_memory.window_bytes = ring_bytes(size_log2);
      u_memory.memory.delete();
      clear_model();
    endtask

    // =========================================================================
    // Ring checks
    // =========================================================================

    static function automatic record_bits_t fetch_record(longint offset);
      record_bits_t bits;
      longint       word;

      word = (longint'(shadow_base) + offset) / BeatBytes;
      for (int beat = 0; beat < RecordBeats; beat++) begin
        bits[CapDataWidth*beat+:CapDataWidth] = u_memory.memory.exists(word + beat) ?
            u_memory.memory[word+beat] : 'x;
      end
      return bits;
    endfunction

    // A record matches the head of its stream or a later entry. Entries
    // passed over count as dropped, which only a phase with drops allows.
    static function automatic void match_record(record_bits_t bits, longint offset,
                                                bit allow_drops);
      for (int stream = 0; stream < NumStreams; stream++) begin
        for (int entry = 0; entry < expected[stream].size(); entry++) begin
          if (expected[stream][entry] !== bits) continue;
          if (entry != 0 && !allow_drops) begin
            string first;

            first = describe(expected_info[stream][0]);
            fail($sformatf("%0d records missing before offset %h, first %s", entry, offset, first));
          end
          repeat (entry + 1) begin
            void'(expected[stream].pop_front());
            void'(expected_info[stream].pop_front());
          end
          skipped += entry;
          matched++;
          return;
        end
      end
      fail($sformatf("record at offset %h not expected: %h", offset, bits));
      for (int stream = 0; stream < NumStreams; stream++) begin
        if (expected[stream].size() != 0) begin
          $display("  stream %0d head %s: %h", stream, describe(expected_info[stream][0]),
                   expected[stream][0]);
        end
      end
    endfunction

    static task automatic consume(bit advance, bit allow_drops);
      reg_response_t        response;
      logic          [31:0] wptr;
      longint               records;
      longint               held;

      reg_access(1'b0, CapWptr, '0, response);
      wptr = response.rdata;
      if (!response.acknowledged || response.error) begin
        fail("WPTR read refused");
        return;
      end
      if (wptr % RecordBytes != 0 || longint'(wptr) >= ring_bytes(shadow_size)) begin
        fail($sformatf("WPTR %h outside the ring or off a record boundary", wptr));
        return;
      end
      records = ring_distance(checked_to, longint'(wptr), shadow_size) / RecordBytes;
      held = ring_distance(host_rptr, longint'(wptr), shadow_size);
      if (held < ring_distance(host_rptr, checked_to, shadow_size)) begin
        fail($sformatf("WPTR %h moved back from %h", wptr, checked_to));
        return;
      end
      for (longint record = 0; record < records; record++) begin
        longint offset;
        longint word;

        offset = (checked_to + RecordBytes * record) & (ring_bytes(shadow_size) - 1);
        word   = offset / BeatBytes;
        for (int beat = 0; beat < RecordBeats; beat++) begin
          if (!acked.exists(word + beat) || acked[word+beat] >= response.request_tick) begin
            fail($sformatf("WPTR %h passes offset %h before its OKAY response", wptr, offset));
          end
          acked.delete(word + beat);
        end
        match_record(fetch_record(offset), offset, allow_drops);
      end
      checked_to = longint'(wptr);
      if (advance && host_rptr != checked_to) begin
        write_reg(CapRptr, 32'(checked_to));
        host_rptr = checked_to;
      end
    endtask

    static task automatic wait_plans();
      int cycles;

      cycles = 0;
      while (!plans_done()) begin
        step(1);
        cycles++;
        if (cycles > 4 * QuietLimit) begin
          fail("stimulus never finished");
          drop_plans();
        end
      end
    endtask

    static task automatic wait_idle();
      logic [31:0] status;
      int          cycles;

      cycles = 0;
      forever begin
        step(PollCycles);
        cycles += PollCycles;
        if (u_memory.open_bursts() == 0 && !awvalid && !wvalid) begin
          read_reg(CapStatus, status);
          if (status[0]) break;
        end
        if (cycles > QuietLimit) begin
          fail($sformatf("engine not idle after %0d cycles", cycles));
          break;
        end
      end
    endtask

    static task automatic check_left(bit allow_drops);
      for (int stream = 0; stream < NumStreams; stream++) begin
        if (expected[stream].size() == 0) continue;
        if (allow_drops) begin
          skipped += expected[stream].size();
        end else begin
          string first;

          first = describe(expected_info[stream][0]);
          fail($sformatf(
               "%0d records of stream %0d never written, first %s",
               expected[stream].size(),
               stream,
               first
               ));
        end
        expected[stream].delete();
        expected_info[stream].delete();
      end
    endtask

    static function automatic int count_events(err_code_e code);
      int count;

      count = 0;
      foreach (events[entry]) begin
        if (events[entry].code == code) count++;
      end
      return count;
    endfunction

    static task automatic check_events(int overflows, int write_errors);
      int overflow_events;
      int write_events;

      overflow_events = count_events(ERR_CAPTURE_OVERFLOW);
      write_events = count_events(ERR_CAPTURE_WRITE);
      if (events.size() != overflows + write_errors || overflow_events != overflows ||
          write_events != write_errors) begin
        fail($sformatf(
             "%0d log events (%0d overflow, %0d write), expected %0d and %0d",
             events.size(),
             overflow_events,
             write_events,
             overflows,
             write_errors
             ));
      end
      foreach (events[entry]) begin
        if (events[entry].detail != '0) begin
          fail($sformatf(
               "log event %s with detail %h", events[entry].code.name(), events[entry].detail));
        end
      end
    endtask

    // Threshold cause follows the bytes held, checked at a quiet point.
    static task automatic check_threshold();
      longint held;

      held = ring_distance(host_rptr, checked_to, shadow_size);
      if (held == 0) return;
      write_reg(CapThreshold, 32'(held));
      step(SettleCycles);
      if (!capture_threshold)
        fail($sformatf("threshold cause low with %0d of %0d bytes", held, held));
      write_reg(CapThreshold, 32'(held + RecordBytes));
      step(SettleCycles);
      if (capture_threshold) begin
        fail($sformatf("threshold cause high with %0d of %0d bytes", held, held + RecordBytes));
      end
    endtask

    static task automatic finish_phase(string name, bit allow_drops, int expected_drops,
                                       logic [31:0] expected_status, int overflows,
                                       int write_errors);
      logic [31:0] drops;

      wait_plans();
      wait_idle();
      consume(1'b0, allow_drops);
      check_left(allow_drops);
      if (expected_drops >= 0 && skipped != expected_drops) begin
        fail($sformatf("%s: %0d records missing, expected %0d", name, skipped, expected_drops));
      end
      read_reg(CapDrops, drops);
      if (drops != 32'(skipped)) begin
        fail($sformatf("%s: DROPS %0d, records missing %0d", name, drops, skipped));
      end
      check_status(expected_status);
      check_events(overflows, write_errors);
      if (error_pulses != write_errors) begin
        fail($sformatf("%s: %0d error cause pulses", name, error_pulses));
      end
      if ((overflow_pulses != 0) != (skipped != 0)) begin
        fail($sformatf("%s: %0d overflow pulses, %0d drops", name, overflow_pulses, skipped));
      end
      $display("[%0d] %s: %0d records written, %0d dropped, WPTR %h", tick, name, matched, skipped,
               checked_to);
    endtask

    // Bits 1:0 are exact. The overflow bit must be set after a drop, and how
    // it clears is not checked.
    static task automatic check_status(logic [31:0] expected_status);
      logic [31:0] status;

      read_reg(CapStatus, status);
      if (status[1:0] != expected_status[1:0] || status[31:3] != '0 ||
          (expected_status[2] && !status[2])) begin
        fail($sformatf("STATUS %h, expected %h", status, expected_status));
      end
    endtask

    // Clears the counts of one phase while the ring keeps its pointers.
    static task automatic start_phase();
      logic [31:0] drops;

      read_reg(CapDrops, drops);
      if (drops != 0) write_reg(CapDrops, '0);
      for (int stream = 0; stream < NumStreams; stream++) begin
        produced[stream] = 0;
      end
      matched = 0;
      skipped = 0;
      events.delete();
      overflow_pulses = 0;
      error_pulses    = 0;
    endtask

    // =========================================================================
    // Register map
    // =========================================================================

    static task automatic test_registers();
      reg_response_t response;

      expect_reg(CapCtrl, 32'h0, "CTRL after reset");
      expect_reg(CapCmd, 32'h0, "CMD after reset");
      expect_reg(CapStatus, StatusIdle, "STATUS after reset");
      expect_reg(CapBaseLo, 32'h0, "BASE_LO after reset");
      expect_reg(CapBaseHi, 32'h0, "BASE_HI after reset");
      expect_reg(CapSize, 32'(MinSizeLog2), "SIZE after reset");
      expect_reg(CapWptr, 32'h0, "WPTR after reset");
      expect_reg(CapRptr, 32'h0, "RPTR after reset");
      expect_reg(CapThreshold, 32'h0, "THRESHOLD after reset");
      expect_reg(CapDrops, 32'h0, "DROPS after reset");

      // Field widths
      write_reg(CapCtrl, 32'hffff_fff8);
      expect_reg(CapCtrl, 32'h0, "CTRL unused bits");
      write_reg(CapBaseHi, 32'hffff_ff5a);
      expect_reg(CapBaseHi, 32'h5a, "BASE_HI field");
      write_reg(CapBaseHi, 32'h0);
      write_reg(CapThreshold, 32'h1234_5678);
      expect_reg(CapThreshold, 32'h1234_5678, "THRESHOLD");
      write_reg(CapThreshold, 32'h0);
      write_reg(CapWptr, 32'h40);
      expect_reg(CapWptr, 32'h0, "WPTR after a write");

      // Value checks
      write_reg(CapSize, 32'(MinSizeLog2 - 1), ERR_REG_VALUE);
      write_reg(CapSize, 32'(MaxSizeLog2 + 1), ERR_REG_VALUE);
      expect_reg(CapSize, 32'(MinSizeLog2), "SIZE after refused writes");
      write_reg(CapSize, 32'(MaxSizeLog2));
      expect_reg(CapSize, 32'(MaxSizeLog2), "SIZE");
      write_reg(CapBaseLo, 32'h0001_0000, ERR_REG_VALUE);
      write_reg(CapSize, 32'd16);
      write_reg(CapBaseLo, 32'h0001_0000);
      write_reg(CapBaseLo, 32'h0001_8000, ERR_REG_VALUE);
      expect_reg(CapBaseLo, 32'h0001_0000, "BASE_LO after a refused write");
      write_reg(CapSize, 32'd17, ERR_REG_VALUE);
      expect_reg(CapSize, 32'd16, "SIZE against an unaligned base");
      write_reg(CapBaseLo, 32'h0);
      write_reg(CapSize, 32'(MinSizeLog2));

      // Offsets outside the map are not acknowledged
      reg_access(1'b0, 8'h28, '0, response);
      if (response.acknowledged) fail("read of offset 0x28 acknowledged");
      reg_access(1'b1, 8'hfc, 32'h1, response);
      if (response.acknowledged) fail("write of offset 0xfc acknowledged");
    endtask

    // =========================================================================
    // Capture scenarios
    // =========================================================================

    static task automatic test_stream();
      int size_log2;

      size_log2 = 16 + $urandom_range(4);
      configure(random_base(size_log2), size_log2, 3'($urandom_range(1, 7)));
      set_backpressure(40 + $urandom_range(60), 60 + $urandom_range(40), 40 + $urandom_range(60),
                       $urandom_range(8));
      start_phase();
      void'(plan_traffic(longint'(now) + 8, 3000, 2'b11, 40, 60, 140, 90));
      finish_phase("stream", 1'b0, 0, StatusIdle, 0, 0);
      check_threshold();
    endtask

    // The host reads behind the engine and moves RPTR, so the ring wraps.
    static task automatic test_wrap();
      longint finish;

      configure(random_base(MinSizeLog2), MinSizeLog2, 3'b111);
      set_backpressure(60, 80, 60, 4);
      start_phase();
      finish = plan_traffic(longint'(now) + 8, 5000, 2'b11, 32, 40, 100, 80);
      while (longint'(now) < finish) begin
        step(60);
        consume(1'b1, 1'b0);
      end
      finish_phase("wrap", 1'b0, 0, StatusIdle, 0, 0);
      if (matched < 2 * int'(ring_capacity(MinSizeLog2))) begin
        fail($sformatf("wrap: only %0d records, the ring did not wrap", matched));
      end
      write_reg(CapRptr, 32'(checked_to));
      host_rptr = checked_to;
    endtask

    // The host never moves RPTR, so the records up to the capacity fit and
    // every later one is dropped. One source keeps the order exact.
    static task automatic test_full();
      int     capacity;
      longint start;

      configure(random_base(MinSizeLog2), MinSizeLog2, 3'b001);
      set_backpressure(70, 80, 70, 4);
      start_phase();
      capacity = int'(ring_capacity(MinSizeLog2));
      start = longint'(now) + 8;
      for (int window = 0; window < 10; window++) begin
        plan_window(0, start, 64, window);
        start += 64 + 8;
      end
      finish_phase("full", 1'b1, produced[0] - capacity, StatusIdle | StatusOverflow, 1, 0);
      if (checked_to != longint'(capacity) * RecordBytes) begin
        fail($sformatf("full ring ends at WPTR %h", checked_to));
      end
      check_threshold();

      // A cleared DROPS arms the log again
      write_reg(CapRptr, 32'(checked_to));
      host_rptr = checked_to;
      start_phase();
      start = longint'(now) + 8;
      for (int window = 0; window < 9; window++) begin
        plan_window(0, start, 64, window);
        start += 64 + 8;
      end
      finish_phase("full again", 1'b1, produced[0] - capacity, StatusIdle | StatusOverflow, 1, 0);
    endtask

    // Both inputs close records in one cycle, a result follows, and input 1
    // then closes a full record and a one-cycle final record back to back.
    // The FIFO is nearly empty throughout, so nothing may be dropped.
    static task automatic test_record_burst();
      longint start;

      configure(random_base(16), 16, 3'b111);
      set_backpressure(100, 100, 100, 0);
      start_phase();
      for (int round = 0; round < 8; round++) begin
        start = longint'(now) + 8 + 100 * round;
        plan_window(1, start, 25, 2 * round);
        plan_window(0, start + 2, 18, 2 * round + 1);
        plan_shot(0, start + 2);
        plan_shot(0, start + 5);
        plan_shot(1, start + 20 + round % 3);
      end
      finish_phase("record burst", 1'b0, 0, StatusIdle, 0, 0);
    endtask

    static task automatic test_fifo_overflow();
      int size_log2;

      size_log2 = 18;
      configure(random_base(size_log2), size_log2, 3'b111);
      set_backpressure(30, 8 + $urandom_range(10), 30, 24);
      start_phase();
      void'(plan_traffic(longint'(now) + 8, 1500, 2'b11, 300, 4, 8, 3));
      finish_phase("fifo overflow", 1'b1, -1, StatusIdle | StatusOverflow, 1, 0);
      if (skipped == 0) fail("fifo overflow: no record was dropped");
    endtask

    // Responses are held until every beat is out, then one or two bursts fail.
    static task automatic test_write_error(logic [1:0] response, int failures);
      int     records;
      int     cycles;
      int     first_error;
      longint start;
      longint error_offset;
      longint wptr_expected;

      configure(random_base(16), 16, 3'b111);
      set_backpressure(100, 100, 100, 0);
      u_memory.b_allowance = 0;
      u_memory.inject.delete();
      start_phase();
      start = longint'(now) + 8;
      plan_window(0, start, 12, 5);
      plan_window(1, start + 5, 10, 6);
      for (int shot = 0; shot < 4; shot++) begin
        plan_shot(shot % NumInputs, start + 3 + 7 * shot);
      end
      records = 0;
      for (int stream = 0; stream < NumStreams; stream++) records += produced[stream];
      wait_plans();

      // Locks while bursts are open
      write_reg(CapSize, 32'(MinSizeLog2), ERR_REG_LOCKED);
      write_reg(CapBaseLo, '0, ERR_REG_LOCKED);
      write_reg(CapCtrl, 32'(1 << CtrlResultBit), ERR_REG_LOCKED);
      expect_reg(CapSize, 32'd16, "SIZE after a locked write");
      expect_reg(CapCtrl, 32'(shadow_ctrl), "CTRL after a locked write");
      write_reg(CapThreshold, 32'h20);

      // One response at a time while the engine has four bursts open
      cycles = 0;
      while (u_memory.beats_taken < RecordBeats * records) begin
        step(1);
        cycles++;
        if (cycles % 64 == 0 && u_memory.open_bursts() >= 4) u_memory.b_allowance++;
        if (cycles > QuietLimit) begin
          fail("write error: beats never arrived");
          break;
        end
      end
      step(SettleCycles);

      first_error  = u_memory.responses_taken + $urandom_range(u_memory.open_bursts() - 1);
      error_offset = -1;
      foreach (u_memory.response_queue[entry]) begin
        if (u_memory.response_queue[entry].number == first_error) begin
          error_offset = longint'(u_memory.response_queue[entry].addr) - longint'(shadow_base);
        end
      end
      if (error_offset < 0) fail("write error: failing burst not found");
      for (int count = 0; count < failures; count++) begin
        u_memory.inject[first_error+count] = response;
      end
      wptr_expected = (error_offset / RecordBytes) * RecordBytes;
      empty_beats_allowed = 1'b1;
      u_memory.b_allowance = -1;

      wait_idle();
      consume(1'b0, 1'b0);
      if (checked_to != wptr_expected) begin
        fail($sformatf("WPTR %h after a write error at offset %h", checked_to, error_offset));
      end
      check_status(StatusIdle | StatusStopped);
      check_events(0, 1);
      if (error_pulses != 1) fail($sformatf("write error: %0d error cause pulses", error_pulses));
      u_memory.inject.delete();

      // Records beyond the failure are lost
      for (int stream = 0; stream < NumStreams; stream++) begin
        expected[stream].delete();
        expected_info[stream].delete();
      end
      write_reg(CapCmd, 32'(1 << CmdClearBit));
      step(SettleCycles);
      check_status(StatusIdle);
      empty_beats_allowed = 1'b0;

      // Capture goes on from WPTR
      start_phase();
      void'(plan_traffic(longint'(now) + 8, 200, 2'b11, 16, 20, 40, 30));
      finish_phase("after write error", 1'b0, 0, StatusIdle, 0, 0);
    endtask

    // RPTR is written ahead of WPTR on an empty ring, as a host does that
    // writes back an RPTR read before a capture reset. With RPTR k records
    // ahead the ring is full after k - 1 records, and the rest are dropped.
    static task automatic test_rptr_ahead();
      localparam int Shots = 10;

      longint start;
      int     kept;

      configure(random_base(MinSizeLog2), MinSizeLog2, 3'(1 << CtrlResultBit));
      for (int ahead = 1; ahead <= 7; ahead++) begin
        capture_reset();
        clear_model();
        write_reg(CapRptr, 32'(ahead * RecordBytes));
        host_rptr = ahead * RecordBytes;
        step(SettleCycles);

        start_phase();
        start = longint'(now) + 8;
        for (int shot = 0; shot < Shots; shot++) begin
          plan_shot(0, start + 3 * shot);
        end
        kept = ahead - 1;
        for (int stream = 0; stream < NumStreams; stream++) begin
          while (expected[stream].size() > kept) begin
            void'(expected[stream].pop_back());
            void'(expected_info[stream].pop_back());
          end
        end
        skipped = Shots - kept;
        finish_phase($sformatf("RPTR %0d records ahead", ahead), 1'b0, Shots - kept,
                     StatusIdle | StatusOverflow, 1, 0);
        if (checked_to != longint'(kept) * RecordBytes) begin
          fail($sformatf("RPTR %0d records ahead: ring ends at WPTR %h", ahead, checked_to));
        end
      end
    endtask

    // The write is on the register port in the given cycle of the time base,
    // where kq_cap_regs judges it.
    static task automatic write_reg_at(longint cycle, logic [7:0] offset, logic [31:0] data);
      @(negedge clk);
      if (longint'(now) >= cycle - 1) begin
        fail($sformatf("write of offset %h planned for past cycle %0d", offset, cycle));
      end
      while (longint'(now) < cycle - 1) @(negedge clk);
      @(posedge clk);
      write_reg(offset, data);
      if (last_write_cycle != cycle) begin
        fail($sformatf("write of offset %h in cycle %0d, planned for %0d", offset,
                       last_write_cycle, cycle));
      end
    endtask

    // Removes the record planned last on a stream, which the ring rule drops.
    static function automatic void unplan_last(int stream);
      void'(expected[stream].pop_back());
      void'(expected_info[stream].pop_back());
    endfunction

    // RPTR is written on an empty ring in cycle W while results of input 0
    // complete around it. RPTR counts from W + 3, so the records admitted in
    // W + 1 and W + 2 lie before it and a later record can land on RPTR
    // itself. Each record is judged at its own allocation against RPTR of two
    // cycles before, with a whole slot left behind it.
    static task automatic test_rptr_near();
      localparam int Cases = 6;
      localparam int Shots = 6;

      int      rptr_values [Cases];
      int      shot_cycles [Cases] [Shots];
      record_t probe;
      int      stream;
      longint  write_cycle;
      longint  alloc;
      longint  rptr;
      longint  free_bytes;
      int      dropped;

      rptr_values = '{'h040, 'h060, 'h020, 'h050, 'h090, 'h0c0};
      shot_cycles = '{
          '{-1, 2, 3, 4, 5, 6},
          '{-1, 1, 2, 3, 4, 5},
          '{-1, 2, 3, 4, 5, 6},
          '{-1, 2, 3, 4, 5, 6},
          '{-1, 2, 3, 4, 5, 6},
          '{-2, -1, 1, 2, 3, 4}
      };
      probe.kind        = KindResult;
      probe.input_index = 0;
      stream            = stream_of(probe);

      configure(random_base(MinSizeLog2), MinSizeLog2, 3'(1 << CtrlResultBit));
      for (int index = 0; index < Cases; index++) begin
        capture_reset();
        clear_model();
        step(SettleCycles);
        start_phase();

        // Ring rule
        write_cycle = longint'(now) + 16;
        alloc       = 0;
        dropped     = 0;
        for (int shot = 0; shot < Shots; shot++) begin
          longint cycle;

          cycle = write_cycle + shot_cycles[index][shot];
          rptr = cycle >= write_cycle + 3 ? longint'(rptr_values[index]) : 0;
          free_bytes = ring_distance(alloc, rptr, MinSizeLog2);
          if (free_bytes == 0) free_bytes = ring_bytes(MinSizeLog2);
          plan_shot(0, cycle);
          if (free_bytes >= 2 * RecordBytes) begin
            alloc += RecordBytes;
          end else begin
            unplan_last(stream);
            dropped++;
          end
        end

        write_reg_at(write_cycle, CapRptr, 32'(rptr_values[index]));
        skipped = dropped;
        finish_phase($sformatf("RPTR %h written among admissions", rptr_values[index]), 1'b0,
                     dropped, dropped != 0 ? StatusIdle | StatusOverflow : StatusIdle,
                     dropped != 0 ? 1 : 0, 0);
        if (checked_to != alloc) begin
          fail($sformatf("RPTR %h written among admissions: WPTR %h, expected %h",
                         rptr_values[index], checked_to, alloc));
        end
      end
    endtask

    // SIZE goes from 64 KB to 4 KB in cycle W while the engine is idle and
    // holds records that were never read. Both inputs complete a result in W
    // and in the three cycles after it, with the ring nearly full under the
    // new size. The records held are undefined after the write, so only the
    // drop count is compared, against the ring rule with the size of each
    // record's own cycle. A capture in the 4 KB ring follows a capture reset.
    static task automatic test_size_held();
      localparam int OldSizeLog2 = 16;
      localparam int Completions = 4;

      longint        start;
      longint        write_cycle;
      longint        alloc;
      longint        free_bytes;
      int            size_log2;
      int            dropped;
      logic   [31:0] drops;

      for (int held = 122; held <= 128; held++) begin
        configure(random_base(OldSizeLog2), OldSizeLog2, 3'(1 << CtrlResultBit));
        start_phase();
        start = longint'(now) + 8;
        for (int record = 0; record < held; record++) begin
          plan_shot(record % NumInputs, start + 2 * record);
        end
        finish_phase($sformatf("%0d records before the SIZE write", held), 1'b0, 0, StatusIdle,
                     0, 0);

        // Ring rule
        start_phase();
        write_cycle = longint'(now) + 16;
        alloc       = longint'(held) * RecordBytes;
        dropped     = 0;
        for (int cycle = 0; cycle < Completions; cycle++) begin
          size_log2 = cycle >= 1 ? MinSizeLog2 : OldSizeLog2;
          for (int input_index = 0; input_index < NumInputs; input_index++) begin
            plan_shot(input_index, write_cycle + cycle);
            free_bytes = ring_distance(alloc, 0, size_log2);
            if (free_bytes == 0) free_bytes = ring_bytes(size_log2);
            if (free_bytes >= 2 * RecordBytes) begin
              alloc += RecordBytes;
            end else begin
              dropped++;
            end
          end
        end
        for (int stream = 0; stream < NumStreams; stream++) begin
          expected[stream].delete();
          expected_info[stream].delete();
        end

        write_reg_at(write_cycle, CapSize, 32'(MinSizeLog2));
        wait_plans();
        wait_idle();
        read_reg(CapDrops, drops);
        if (drops != 32'(dropped)) begin
          fail($sformatf("SIZE written with %0d records held: DROPS %0d, the ring rule drops %0d",
                         held, drops, dropped));
        end
        check_events(dropped != 0 ? 1 : 0, 0);

        // Next capture in the new ring
        step(10);
        capture_reset();
        shadow_size = MinSizeLog2;
        u_memory.window_bytes = ring_bytes(MinSizeLog2);
        u_memory.memory.delete();
        clear_model();
        start_phase();
        start = longint'(now) + 8;
        for (int record = 0; record < 8; record++) begin
          plan_shot(record % NumInputs, start + 2 * record);
        end
        finish_phase("4 KB ring after the SIZE write", 1'b0, 0, StatusIdle, 0, 0);
      end
    endtask

    // rst_n falls in the cycle the slave offers a held response, for one to
    // three cycles. The monitor checks BREADY against rst_n in every cycle.
    static task automatic test_reset_with_response();
      int cycles;
      int offers;

      for (int length = 1; length <= 3; length++) begin
        configure(random_base(MinSizeLog2), MinSizeLog2, 3'(1 << CtrlResultBit));
        u_memory.b_allowance = 0;
        start_phase();
        for (int shot = 0; shot < 6; shot++) begin
          plan_shot(shot % NumInputs, longint'(now) + 8 + 3 * shot);
        end
        wait_plans();
        cycles = 0;
        while (u_memory.response_queue.size() < 2 && cycles < QuietLimit) begin
          step(1);
          cycles++;
        end
        if (u_memory.response_queue.size() < 2) fail("reset setup: no responses held");

        // Both are set on a falling edge, so the slave raises BVALID at the
        // same rising edge as rst_n falls.
        offers = reset_offers;
        empty_beats_allowed = 1'b1;
        @(negedge clk);
        u_memory.b_allowance = 1;
        @(negedge clk);
        reset_dut(length);
        empty_beats_allowed = 1'b0;
        if (reset_offers != offers + 1) begin
          fail($sformatf("reset setup: no response in the first of %0d reset cycles", length));
        end
        test_registers_after_reset();
      end

      configure(random_base(MinSizeLog2), MinSizeLog2, 3'b111);
      start_phase();
      void'(plan_traffic(longint'(now) + 8, 400, 2'b11, 32, 40, 80, 60));
      finish_phase("after rst_n with a response", 1'b0, 0, StatusIdle, 0, 0);
    endtask

    static task automatic test_registers_after_reset();
      expect_reg(CapCtrl, 32'h0, "CTRL after rst_n");
      expect_reg(CapStatus, StatusIdle, "STATUS after rst_n");
      expect_reg(CapBaseLo, 32'h0, "BASE_LO after rst_n");
      expect_reg(CapSize, 32'(MinSizeLog2), "SIZE after rst_n");
      expect_reg(CapWptr, 32'h0, "WPTR after rst_n");
      expect_reg(CapRptr, 32'h0, "RPTR after rst_n");
      expect_reg(CapDrops, 32'h0, "DROPS after rst_n");
    endtask

    static task automatic test_reset_in_traffic();
      int size_log2;

      size_log2 = 14;
      configure(random_base(size_log2), size_log2, 3'b111);
      set_backpressure(50, 50, 50, 10);
      empty_beats_allowed = 1'b1;
      void'(plan_traffic(longint'(now) + 8, 2000, 2'b11, 64, 4, 10, 4));
      step(300 + $urandom_range(600));
      reset_dut(1 + $urandom_range(8));
      empty_beats_allowed = 1'b0;
      test_registers_after_reset();
      if (events.size() != 0) fail("log event right after rst_n");
      configure(random_base(size_log2), size_log2, 3'b111);
      start_phase();
      void'(plan_traffic(longint'(now) + 8, 800, 2'b11, 32, 40, 80, 60));
      finish_phase("after rst_n", 1'b0, 0, StatusIdle, 0, 0);
    endtask

    // =========================================================================
    // Drain scenarios
    // =========================================================================

    // Waits until no new address has appeared for a while.
    static task automatic wait_addresses();
      int stable;
      int last;
      int cycles;

      stable = 0;
      last   = -1;
      cycles = 0;
      while (stable < 32 && cycles < QuietLimit) begin
        step(1);
        cycles++;
        if (u_memory.aw_number != last || awvalid) begin
          last   = u_memory.aw_number;
          stable = 0;
        end else begin
          stable++;
        end
      end
    endtask

    // Waits until a count in the memory model reaches a value.
    static task automatic wait_count(ref int count, input int target, input string what);
      int cycles;

      cycles = 0;
      while (count < target && cycles < QuietLimit) begin
        step(1);
        cycles++;
      end
      if (count < target)
        fail($sformatf("drain setup: %s reached %0d of %0d", what, count, target));
    endtask

    // Four one-record bursts hold the engine at its limit while eight more
    // records queue up. Two responses then let one long burst form. The
    // capture reset comes with two bursts awaiting responses and the long
    // one six beats in. WPTR keeps the two answered records until the drain
    // ends and is zero after it. The access right after the last response
    // is a THRESHOLD write or a STATUS read.
    static task automatic test_drain(bit write_after);
      longint               start;
      int                   long_beats;
      bit                   beat_pending;
      logic          [31:0] wptr_before;
      logic          [31:0] data;
      reg_response_t        response;

      configure(random_base(16), 16, 3'b001);
      u_memory.b_allowance = 0;
      start_phase();
      start = longint'(now) + 8;
      for (int record = 0; record < 4; record++) begin
        plan_window(0, start + 24 * record, RecordCycles, record);
      end
      wait_plans();
      wait_count(u_memory.aw_number, 4, "single bursts");
      wait_count(u_memory.beats_taken, 4 * RecordBeats, "single burst beats");
      step(8);
      if (u_memory.aw_number != 4) begin
        fail($sformatf("drain setup: %0d bursts for four spaced records", u_memory.aw_number));
      end

      u_memory.w_allowance = 0;
      plan_window(0, longint'(now) + 8, 8 * RecordCycles, 9);
      wait_plans();
      step(8);
      u_memory.b_allowance = 2;
      wait_count(u_memory.aw_number, 5, "long burst");
      wait_addresses();
      if (u_memory.aw_number != 5 || u_memory.address_queue.size() != 1) begin
        fail($sformatf(
             "drain setup: %0d bursts issued, %0d without data",
             u_memory.aw_number,
             u_memory.address_queue.size()
             ));
        return;
      end
      long_beats = u_memory.address_queue[0].beats;
      if (long_beats < 7) begin
        fail($sformatf("drain setup: the burst after the limit has %0d beats", long_beats));
        return;
      end
      u_memory.w_allowance = 6;
      wait_count(u_memory.beat_number, 6, "beats of the long burst");
      step(8);
      if (u_memory.responses_taken != 2 || u_memory.response_queue.size() != 2) begin
        fail($sformatf(
             "drain setup: %0d responses taken, %0d awaited",
             u_memory.responses_taken,
             u_memory.response_queue.size()
             ));
      end

      // Capture reset. A beat already on the bus keeps its data.
      wptr_before  = 32'(2 * RecordBytes);
      beat_pending = wvalid;
      u_memory.epoch++;
      write_reg(CapCmd, 32'(1 << CmdResetBit));
      step(SettleCycles);
      expect_reg(CapWptr, wptr_before, "WPTR in the drain");
      read_reg(CapStatus, data);
      if (data[0]) fail("STATUS idle with bursts open");
      write_reg(CapThreshold, 32'h40, ERR_SOFT_RESET);
      expect_reg(CapThreshold, 32'h0, "THRESHOLD after a refused write");

      // Remaining beats go out empty
      empty_beats_allowed  = 1'b1;
      u_memory.w_allowance = -1;
      wait_count(u_memory.beats_taken, 4 * RecordBeats + long_beats, "beats after the reset");
      step(8);
      if (u_memory.aw_number != 5) begin
        fail($sformatf("%0d addresses issued after the capture reset", u_memory.aw_number - 5));
      end
      foreach (u_memory.response_queue[entry]) begin
        burst_t burst;

        burst = u_memory.response_queue[entry];
        if (burst.number == 4 && burst.data_beats != 6 + int'(beat_pending)) begin
          fail($sformatf(
               "long burst carried %0d data and %0d empty beats, %0d beats were sent",
               burst.data_beats,
               burst.empty_beats,
               6 + int'(beat_pending)
               ));
        end
      end
      expect_reg(CapWptr, wptr_before, "WPTR before the stale responses");
      read_reg(CapStatus, data);
      if (data[0]) fail("STATUS idle with responses outstanding");

      // Stale responses but the last
      u_memory.b_allowance = u_memory.open_bursts() - 1;
      wait_count(u_memory.responses_taken, 4, "stale responses");
      step(8);
      expect_reg(CapWptr, wptr_before, "WPTR after stale responses");
      read_reg(CapStatus, data);
      if (data[0]) fail("STATUS idle with one response outstanding");

      // Last response, then an access in the next cycle
      u_memory.b_allowance = 1;
      while (!(bvalid && bready)) step(1);
      if (write_after) begin
        reg_access(1'b1, CapThreshold, 32'h60, response);
        check_write(CapThreshold, 32'h60, response, ERR_NONE);
        expect_reg(CapThreshold, 32'h60, "THRESHOLD written after the drain");
      end else begin
        reg_access(1'b0, CapStatus, '0, response);
        if (!response.acknowledged || response.error || response.rdata != StatusIdle) begin
          fail($sformatf("STATUS read in the cycle after the drain gave %h", response.rdata));
        end
      end
      expect_reg(CapWptr, 32'h0, "WPTR after the drain");
      check_events(0, 0);
      if (error_pulses != 0) fail("error cause after a capture reset");
      empty_beats_allowed = 1'b0;

      // Capture starts again at offset zero
      for (int stream = 0; stream < NumStreams; stream++) begin
        expected[stream].delete();
        expected_info[stream].delete();
      end
      set_backpressure(60, 80, 60, 6);
      write_reg(CapThreshold, '0);
      start_phase();
      void'(plan_traffic(longint'(now) + 8, 600, 2'b01, 32, 20, 60, 0));
      finish_phase("after drain", 1'b0, 0, StatusIdle, 0, 0);
    endtask

    // An address already presented must complete after a capture reset. Only
    // a beat already on the bus may carry data, and the records queued
    // behind it are never written.
    static task automatic test_reset_with_backlog();
      longint        start;
      bit            beat_pending;
      logic   [31:0] data;

      configure(random_base(16), 16, 3'b111);
      set_backpressure(100, 100, 100, 0);
      u_memory.hold_aw     = 1'b1;
      u_memory.w_allowance = 0;
      start_phase();
      start = longint'(now) + 8;
      plan_window(0, start, 30, 3);
      plan_window(1, start + 3, 30, 4);
      plan_shot(0, start + 10);
      plan_shot(1, start + 10);
      wait_plans();
      step(16);
      if (!awvalid) fail("backlog setup: no address presented");

      beat_pending = wvalid;
      empty_beats_allowed = 1'b1;
      u_memory.epoch++;
      write_reg(CapCmd, 32'(1 << CmdResetBit));
      step(SettleCycles);
      u_memory.hold_aw     = 1'b0;
      u_memory.w_allowance = -1;
      wait_idle();
      if (u_memory.aw_number > 1) begin
        fail($sformatf(
             "%0d bursts after a capture reset with one address presented", u_memory.aw_number));
      end
      if (u_memory.beats_taken - u_memory.empty_beats_taken != int'(beat_pending)) begin
        fail($sformatf(
             "%0d of %0d beats after the capture reset carried data",
             u_memory.beats_taken - u_memory.empty_beats_taken,
             u_memory.beats_taken
             ));
      end
      expect_reg(CapWptr, 32'h0, "WPTR after a capture reset with a backlog");
      read_reg(CapDrops, data);
      $display("[%0d] backlog: DROPS %0d after the capture reset", tick, data);
      empty_beats_allowed = 1'b0;

      for (int stream = 0; stream < NumStreams; stream++) begin
        expected[stream].delete();
        expected_info[stream].delete();
      end
      write_reg(CapCtrl, 32'(shadow_ctrl));
      start_phase();
      void'(plan_traffic(longint'(now) + 8, 400, 2'b11, 32, 20, 60, 40));
      finish_phase("after backlog", 1'b0, 0, StatusIdle, 0, 0);
    endtask

    // The host has read the first of six records, so RPTR and WPTR are both
    // off zero when a capture reset comes with one response held. Results
    // then complete in every cycle while the response is let go. Those up to
    // cycle D + 1 of the drain end are dropped, and the rest fill the emptied
    // ring from offset 0. A reset that kept RPTR would leave the ring full.
    static task automatic test_reset_clears_ring();
      localparam int FirstRecords = 6;
      localparam int Shots = 24;
      localparam int ReleaseCycle = 8;

      longint        start;
      longint        drain_end;
      int            beats_before;
      int            lost;
      int            stream;
      logic   [31:0] data;

      configure(random_base(MinSizeLog2), MinSizeLog2, 3'(1 << CtrlResultBit));
      set_backpressure(100, 100, 100, 0);
      start_phase();
      start = longint'(now) + 8;
      for (int shot = 0; shot < FirstRecords; shot++) begin
        plan_shot(shot % NumInputs, start + 4 * shot);
      end
      finish_phase("before the reset", 1'b0, 0, StatusIdle, 0, 0);
      write_reg(CapRptr, 32'(RecordBytes));
      host_rptr = RecordBytes;
      expect_reg(CapWptr, 32'(FirstRecords * RecordBytes), "WPTR before the reset");
      expect_reg(CapRptr, 32'(RecordBytes), "RPTR before the reset");

      // One record waits for its response
      u_memory.b_allowance = 0;
      beats_before = u_memory.beats_taken;
      plan_shot(0, longint'(now) + 8);
      wait_plans();
      wait_count(u_memory.beats_taken, beats_before + RecordBeats, "beats of the held record");
      step(8);
      if (u_memory.response_queue.size() != 1) begin
        fail($sformatf("reset setup: %0d responses held", u_memory.response_queue.size()));
      end

      // Capture reset, then one result per cycle across the drain end
      for (int index = 0; index < NumStreams; index++) begin
        expected[index].delete();
        expected_info[index].delete();
      end
      start_phase();
      u_memory.epoch++;
      empty_beats_allowed = 1'b1;
      write_reg(CapCmd, 32'(1 << CmdResetBit));
      start = longint'(now) + 8;
      for (int shot = 0; shot < Shots; shot++) begin
        plan_shot(0, start + shot);
      end
      while (longint'(now) < start + ReleaseCycle) step(1);
      response_cycles.delete();
      u_memory.b_allowance = -1;
      wait_plans();
      wait_idle();
      empty_beats_allowed = 1'b0;
      drain_end = response_cycles.size() != 0 ? response_cycles[0] : 0;
      expect_reg(CapRptr, 32'h0, "RPTR after the reset drain");

      // Results up to D + 1 are refused
      lost = int'(drain_end + 2 - start);
      if (lost < 1 || lost >= Shots) begin
        fail($sformatf("reset setup: drain ended in %0d, results from %0d", drain_end, start));
        return;
      end
      stream = -1;
      for (int index = 0; index < NumStreams; index++) begin
        if (expected[index].size() != 0) stream = index;
      end
      repeat (lost) begin
        void'(expected[stream].pop_front());
        void'(expected_info[stream].pop_front());
      end
      skipped    = lost;
      host_rptr  = 0;
      checked_to = 0;
      finish_phase("reset clears ring", 1'b0, lost, StatusIdle | StatusOverflow, 1, 0);
      if (checked_to != longint'(Shots - lost) * RecordBytes) begin
        fail($sformatf("emptied ring ends at WPTR %h", checked_to));
      end
      read_reg(CapRptr, data);
      if (data != 0) fail($sformatf("RPTR %h after the records behind the reset", data));
    endtask

    // The capture reset is on the register bus in cycle S, one cycle after its
    // acceptance at the host port, so its drain starts in S + 2. A record
    // completing in S has its payload written into the FIFO in S + 2, which is
    // no handshake of the drain, and nothing else is outstanding, so the drain
    // ends in S + 2. The record of S + 3 is dropped and the one of S + 4 is
    // written at offset 0.
    static task automatic test_drain_end_staged();
      localparam int FirstRecords = 3;

      longint start;

      configure(random_base(MinSizeLog2), MinSizeLog2, 3'b011);
      start_phase();
      start = longint'(now) + 8;
      for (int record = 0; record < FirstRecords; record++) begin
        plan_window(record % NumInputs, start + 4 * record, 1, record);
      end
      finish_phase("before the staged reset", 1'b0, 0, StatusIdle, 0, 0);
      expect_reg(CapWptr, 32'(FirstRecords * RecordBytes), "WPTR before the staged reset");

      // One-cycle windows around the drain
      start_phase();
      for (int stream = 0; stream < NumStreams; stream++) begin
        expected[stream].delete();
        expected_info[stream].delete();
      end
      start = longint'(now) + 16;
      plan_window(0, start, 1, 5);
      plan_window(1, start + 3, 1, 6);
      plan_window(0, start + 4, 1, 7);
      void'(expected[0].pop_front());
      void'(expected_info[0].pop_front());
      void'(expected[1].pop_front());
      void'(expected_info[1].pop_front());

      // Command in cycle S
      command_cycles.delete();
      u_memory.epoch++;
      @(negedge clk);
      while (longint'(now) < start - 1) @(negedge clk);
      @(posedge clk);
      write_reg(CapCmd, 32'(1 << CmdResetBit));
      if (command_cycles.size() != 1 || command_cycles[0] != start) begin
        fail($sformatf(
             "staged reset setup: command in cycle %0d, planned for %0d",
             command_cycles.size() != 0 ? command_cycles[0] : -1,
             start
             ));
        return;
      end

      skipped    = 1;
      host_rptr  = 0;
      checked_to = 0;
      finish_phase("drain end with a staged payload", 1'b0, 1, StatusIdle | StatusOverflow, 1, 0);
      if (checked_to != RecordBytes) begin
        fail($sformatf("ring after the staged reset ends at WPTR %h", checked_to));
      end
    endtask

  endclass

  // ===========================================================================
  // Clock and time base
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always_ff @(posedge clk) begin
    now <= rst_n ? now + 1'b1 : '0;
  end

  always @(posedge clk) begin
    tick <= tick + 1;
  end

  // ===========================================================================
  // Hook and result drivers
  // ===========================================================================

  // Values set at an edge belong to the next cycle, whose time base is now+1.
  for (genvar i = 0; i < NumInputs; i++) begin : g_input
    always @(posedge clk) begin
      longint next;
      bit     drive_window;
      bit     drive_shot;

      next         = longint'(now) + 1;
      drive_window = 1'b0;
      drive_shot   = 1'b0;
      if (rst_n && windows[i].size() != 0 && next >= windows[i][0].start) begin
        int offset;

        offset = int'(next - windows[i][0].start);
        drive_window = 1'b1;
        capture_valid[i] <= 1'b1;
        capture_last[i]  <= offset == windows[i][0].cycles - 1;
        capture_index[i] <= IndexBits'(AdcLanes * offset);
        capture_bit[i]   <= ResultBitWidth'(windows[i][0].result_bit);
        capture_tag[i]   <= windows[i][0].tag;
        for (int lane = 0; lane < AdcLanes; lane++) begin
          capture_samples[i][lane] <= windows[i][0].samples[AdcLanes*offset+lane];
        end
        if (offset == windows[i][0].cycles - 1) begin
          void'(windows[i].pop_front());
        end
      end
      if (!drive_window) begin
        capture_valid[i]   <= 1'b0;
        capture_last[i]    <= 1'b0;
        capture_index[i]   <= IndexBits'({$urandom, $urandom});
        capture_bit[i]     <= ResultBitWidth'($urandom);
        capture_tag[i]     <= TagWidth'($urandom);
        capture_samples[i] <= (AdcLanes * SampleWidth)'($urandom);
      end

      if (rst_n && shots[i].size() != 0 && next == shots[i][0].cycle) begin
        shot_t shot;

        shot = shots[i].pop_front();
        drive_shot = 1'b1;
        result_bus[i].valid      <= 1'b1;
        result_bus[i].result_bit <= ResultBitWidth'(shot.result_bit);
        result_bus[i].value      <= shot.value;
        result_bus[i].invalid    <= shot.invalid;
        result_bus[i].tag        <= shot.tag;
        result_bus[i].sum_i      <= SumWidth'(shot.sum_i);
        result_bus[i].sum_q      <= SumWidth'(shot.sum_q);
      end else if (rst_n && shots[i].size() != 0 && next > shots[i][0].cycle) begin
        bench::fail($sformatf("input %0d shot planned for a past cycle", i));
        void'(shots[i].pop_front());
      end
      if (!drive_shot) begin
        result_bus[i].valid      <= 1'b0;
        result_bus[i].result_bit <= ResultBitWidth'($urandom);
        result_bus[i].value      <= 1'($urandom);
        result_bus[i].invalid    <= 1'($urandom);
        result_bus[i].tag        <= 4'($urandom);
        result_bus[i].sum_i      <= SumWidth'({$urandom, $urandom});
        result_bus[i].sum_q      <= SumWidth'({$urandom, $urandom});
      end
    end
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================

  always_ff @(posedge clk) begin
    reg_ack_due <= rst_n && reg_bus.valid;
  end

  always @(posedge clk) begin
    reset_cycles <= rst_n ? 0 : reset_cycles + 1;
    if (!rst_n && reset_cycles == 0 && bvalid) reset_offers++;
    if (bready !== rst_n) begin
      bench::fail($sformatf("BREADY %b with rst_n %b", bready, rst_n));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (err_bus.valid) begin
        log_event_t entry;

        entry.cycle  = tick;
        entry.code   = err_bus.code;
        entry.detail = err_bus.detail;
        events.push_back(entry);
      end
      if (capture_overflow) overflow_pulses++;
      if (capture_error) error_pulses++;
      if (bvalid && bready) response_cycles.push_back(longint'(now));
      if (reg_bus.valid && reg_bus.write && reg_bus.addr[7:0] == CapCmd) begin
        command_cycles.push_back(longint'(now));
      end
      if (reg_bus.valid && reg_bus.write) last_write_cycle = longint'(now);
      if (wvalid && wready) begin
        if (wstrb != '0 && wstrb != '1) begin
          bench::fail($sformatf("W beat with partial strobe %h", wstrb));
        end
        if (wstrb == '0 && !empty_beats_allowed) begin
          bench::fail("W beat with WSTRB zero outside a drain");
        end
      end
      if (reg_bus.ack && !reg_ack_due) begin
        bench::fail("register ack without a request");
      end
    end
  end

  // Responses are taken from the memory model after the edge, so the burst
  // list is complete whichever process ran first.
  always @(negedge clk) begin
    while (finished_seen < u_memory.finished.size()) begin
      burst_t burst;

      burst = u_memory.finished[finished_seen];
      finished_seen++;
      if (burst.resp == RespOkay && burst.epoch == u_memory.epoch) begin
        longint first_word;

        first_word = (longint'(burst.addr) - longint'(shadow_base)) / BeatBytes;
        for (int beat = 0; beat < burst.beats; beat++) begin
          acked[first_word+beat] = burst.done_cycle;
        end
      end
    end
  end

  // ===========================================================================
  // Register port
  // ===========================================================================

  // One process owns the bus and moves it on the falling edge, so a request
  // queued at a rising edge is on the bus for the whole next cycle.
  always @(negedge clk) begin
    if (reg_pending) begin
      reg_response_t response;

      response.rdata        = reg_bus.rdata;
      response.acknowledged = reg_bus.ack;
      response.error        = reg_bus.error;
      response.code         = reg_bus.error_code;
      response.request_tick = reg_tick;
      reg_responses.push_back(response);
      reg_done++;
      reg_pending = 1'b0;
    end else if (reg_requests.size() != 0) begin
      reg_request_t request;

      request       = reg_requests.pop_front();
      reg_tick      = tick;
      reg_pending   = 1'b1;
      reg_bus.valid = 1'b1;
      reg_bus.write = request.write;
      reg_bus.addr  = RegCaptureBase | RegAddrWidth'(request.offset);
      reg_bus.wdata = request.data;
      reg_bus.wstrb = '1;
    end
    if (!reg_pending) begin
      reg_bus.valid = 1'b0;
      reg_bus.write = 1'($urandom);
      reg_bus.addr  = RegAddrWidth'($urandom);
      reg_bus.wdata = $urandom;
      reg_bus.wstrb = 4'($urandom);
    end
  end

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    errors = 0;
    finished_seen = 0;
    empty_beats_allowed = 1'b0;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "exact";
    bench::reset_dut(4);

    case (test_name)
      "exact": begin
        bench::test_registers();
        bench::test_stream();
        bench::test_wrap();
        bench::test_full();
        bench::test_rptr_ahead();
        bench::test_rptr_near();
        bench::test_size_held();
        bench::test_record_burst();
        bench::test_fifo_overflow();
        bench::test_write_error($urandom_range(1) != 0 ? RespSlvErr : RespDecErr,
                                1 + $urandom_range(1));
        bench::test_reset_in_traffic();
        bench::test_reset_with_response();
      end
      "drain": begin
        bench::test_drain(1'b1);
        bench::test_drain(1'b0);
        bench::test_reset_with_backlog();
        bench::test_reset_clears_ring();
        bench::test_drain_end_staged();
      end
      default: bench::fail($sformatf("unknown test %s", test_name));
    endcase

    errors += u_memory.errors;
    if (errors != 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
