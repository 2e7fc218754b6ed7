// =============================================================================
// kq_meas_ref_pkg.sv : reference model of the measurement unit
// =============================================================================

package kq_meas_ref_pkg;
  import kq_pkg::*;

  localparam int NumWords = 7;
  localparam longint CountMax = (longint'(1) << RegDataWidth) - 1;

  // register words in the window
  localparam int WordDefault = 0;
  localparam int WordValid = 1;
  localparam int WordValue = 2;
  localparam int WordInvalid = 3;
  localparam int WordPending = 4;
  localparam int WordStale = 5;
  localparam int WordRejected = 6;

  typedef logic [NumResultBits-1:0] bits_t;

  // Unit inputs of one cycle
  typedef struct {
    logic [NumChannels-1:0]    announce;
    logic [NumChannels-1:0]    input_sel;
    logic [ResultBitWidth-1:0] request_bit[NumChannels];
    logic [DiscSetWidth-1:0]   request_disc[NumChannels];
    logic [WindowWidth-1:0]    request_window[NumChannels];
    logic [NumInputs-1:0]      busy_next;
    logic [NumInputs-1:0]      update_mode;
    logic [NumInputs-1:0]      in_reset;
    logic [NumInputs-1:0]      result_valid;
    logic [ResultBitWidth-1:0] result_bit[NumInputs];
    logic [NumInputs-1:0]      result_value;
    logic [NumInputs-1:0]      result_invalid;
    logic [TagWidth-1:0]       result_tag[NumInputs];
    logic                      reg_valid;
    logic                      reg_write;
    logic [RegAddrWidth-1:0]   reg_addr;
    logic [RegDataWidth-1:0]   reg_wdata;
  } meas_in_t;

  // Unit outputs of one cycle
  typedef struct {
    logic [NumInputs-1:0]      start;
    logic [ResultBitWidth-1:0] start_bit[NumInputs];
    logic [DiscSetWidth-1:0]   start_disc[NumInputs];
    logic [WindowWidth-1:0]    start_window[NumInputs];
    logic [TagWidth-1:0]       start_tag[NumInputs];
    bits_t                     valid;
    bits_t                     value;
    bits_t                     invalid;
    bits_t                     pending;
    bits_t                     delivered;
    bits_t                     default_value;
    logic                      err_valid;
    err_code_e                 err_code;
    logic [ErrDetailWidth-1:0] err_detail;
    logic                      ack;
    logic                      error;
    err_code_e                 error_code;
    logic [RegDataWidth-1:0]   rdata;
  } meas_out_t;

  // ===========================================================================
  // Model
  // ===========================================================================

  // The model keeps the register state, the write stage and every registered
  // output. step() returns the outputs of the cycle and advances one cycle.
  class meas_model;
    logic      [      TagWidth-1:0] tag             [NumResultBits];
    bits_t                          valid;
    bits_t                          value;
    bits_t                          invalid;
    bits_t                          pending;
    bits_t                          default_value;
    bits_t                          own_start;
    bits_t                          refuse;
    bits_t                          written;
    bits_t                          written_value;
    bits_t                          written_invalid;
    logic      [     NumInputs-1:0] taken;
    logic      [ResultBitWidth-1:0] taken_bit       [    NumInputs];
    logic      [   NumChannels-1:0] rejected;
    err_code_e                      reject_code     [  NumChannels];
    logic      [ResultBitWidth-1:0] reject_bit      [  NumChannels];
    longint                         stale_count;
    longint                         rejected_count;
    meas_out_t                      held;

    // coverage
    int                             accepted_total;
    int                             stale_total;
    int                             kept_pending;
    int                             tag_wraps;
    int                             code_total      [            3];

    function new();
      accepted_total = 0;
      stale_total    = 0;
      kept_pending   = 0;
      tag_wraps      = 0;
      code_total     = '{0, 0, 0};
      reset();
    endfunction

    function void reset();
      valid           = '0;
      value           = '0;
      invalid         = '0;
      pending         = '0;
      default_value   = '0;
      own_start       = '0;
      refuse          = '0;
      written         = '0;
      written_value   = '0;
      written_invalid = '0;
      taken           = '0;
      rejected        = '0;
      stale_count     = 0;
      rejected_count  = 0;
      for (int b = 0; b < NumResultBits; b++) begin
        tag[b] = '0;
      end
      for (int c = 0; c < NumChannels; c++) begin
        reject_code[c] = ERR_NONE;
        reject_bit[c]  = '0;
      end
      for (int i = 0; i < NumInputs; i++) begin
        taken_bit[i] = '0;
      end
      held.start      = '0;
      held.err_valid  = 1'b0;
      held.err_code   = ERR_NONE;
      held.err_detail = '0;
      held.ack        = 1'b0;
      held.error      = 1'b0;
      held.error_code = ERR_NONE;
      held.rdata      = '0;
      for (int i = 0; i < NumInputs; i++) begin
        held.start_bit[i]    = '0;
        held.start_disc[i]   = '0;
        held.start_window[i] = '0;
        held.start_tag[i]    = '0;
      end
    endfunction

    function automatic longint add_events(longint count, bit clear, int events);
      longint total;
      total = (clear ? 0 : count) + longint'(events);
      return (total > CountMax) ? CountMax : total;
    endfunction

    function automatic meas_out_t step(meas_in_t in);
      meas_out_t                      out;
      logic      [   NumChannels-1:0] collided;
      logic      [   NumChannels-1:0] owner;
      logic      [   NumChannels-1:0] accept;
      err_code_e                      code           [NumChannels];
      bits_t                          own_next;
      bits_t                          refuse_next;
      bits_t                          write;
      bits_t                          write_value;
      bits_t                          write_invalid;
      logic      [     NumInputs-1:0] take;
      logic      [     NumInputs-1:0] stale;
      logic      [     NumInputs-1:0] cancel;
      bits_t                          delivered;
      logic                           event_valid;
      err_code_e                      event_code;
      logic      [ResultBitWidth-1:0] event_bit;
      int                             word;
      logic                           decoded;
      logic                           stale_clear;
      logic                           rejected_clear;
      logic      [  RegDataWidth-1:0] read_data;

      out = held;

      // Arbitration of this cycle's announces
      own_next    = '0;
      refuse_next = '0;
      for (int c = 0; c < NumChannels; c++) begin
        logic input_taken;
        logic bit_taken;
        logic blocked;

        input_taken = 1'b0;
        bit_taken   = 1'b0;
        for (int lower = 0; lower < c; lower++) begin
          if (in.announce[lower] && in.input_sel[lower] == in.input_sel[c]) input_taken = 1'b1;
          if (in.announce[lower] && in.request_bit[lower] == in.request_bit[c]) bit_taken = 1'b1;
        end
        blocked = in.busy_next[in.input_sel[c]] || in.in_reset[in.input_sel[c]];
        collided[c] = input_taken || bit_taken;
        owner[c] = in.announce[c] && !bit_taken;
        accept[c] = owner[c] && !input_taken && !blocked && !in.update_mode[in.input_sel[c]];
        code[c] = collided[c] ? ERR_RDO_COLLISION : blocked ? ERR_RDO_BUSY : ERR_RDO_UPDATE_MODE;
        if (owner[c]) begin
          own_next[in.request_bit[c]] = 1'b1;
          if (!accept[c]) refuse_next[in.request_bit[c]] = 1'b1;
        end
      end

      // A result is stale when another RDO owns its bit by the delivery
      // cycle, so an RDO announced in the write cycle or in the cycle after
      // it drops the result as well.
      write         = refuse;
      write_value   = '0;
      write_invalid = refuse;
      for (int i = 0; i < NumInputs; i++) begin
        logic [ResultBitWidth-1:0] b;

        b = in.result_bit[i];
        take[i] = in.result_valid[i] && pending[b] && in.result_tag[i] == tag[b] &&
            !own_next[b] && !write[b];
        if (take[i]) begin
          write[b]         = 1'b1;
          write_value[b]   = in.result_value[i];
          write_invalid[b] = in.result_invalid[i];
        end
        cancel[i] = taken[i] && own_next[taken_bit[i]];
        stale[i]  = in.result_valid[i] && !take[i];
      end
      delivered     = written & ~own_next;

      // Channel view, one cycle ahead of the register
      out.valid     = valid | delivered;
      out.value     = (value & ~delivered) | (written_value & delivered);
      out.invalid   = (invalid & ~delivered) | (written_invalid & delivered);
      out.pending   = own_next | (pending & ~(delivered & ~own_start));
      out.delivered = delivered;

      // Register access
      word          = int'(in.reg_addr[7:2]);
      decoded       = in.reg_valid && word < NumWords;
      unique case (word)
        WordDefault:  read_data = default_value;
        WordValid:    read_data = valid;
        WordValue:    read_data = value;
        WordInvalid:  read_data = invalid;
        WordPending:  read_data = pending;
        WordStale:    read_data = RegDataWidth'(stale_count);
        WordRejected: read_data = RegDataWidth'(rejected_count);
        default:      read_data = '0;
      endcase
      out.default_value = (decoded && in.reg_write && word == WordDefault) ?
          in.reg_wdata[NumResultBits-1:0] : default_value;

      // One log event a cycle, rejections before stale results
      event_valid = 1'b0;
      event_code = ERR_NONE;
      event_bit = '0;
      for (int c = NumChannels - 1; c >= 0; c--) begin
        if (rejected[c]) begin
          event_valid = 1'b1;
          event_code  = reject_code[c];
          event_bit   = reject_bit[c];
        end
      end
      if (!event_valid) begin
        for (int i = NumInputs - 1; i >= 0; i--) begin
          if (stale[i] || cancel[i]) begin
            event_valid = 1'b1;
            event_code  = ERR_STALE_RESULT;
            event_bit   = stale[i] ? in.result_bit[i] : taken_bit[i];
          end
        end
      end

      // Coverage
      accepted_total += $countones(accept);
      stale_total += $countones({stale, cancel});
      kept_pending += $countones(out.delivered & out.pending);
      for (int c = 0; c < NumChannels; c++) begin
        if (rejected[c]) code_total[int'(reject_code[c])-int'(ERR_RDO_BUSY)]++;
        if (accept[c] && tag[in.request_bit[c]] == '1) tag_wraps++;
      end

      // Next cycle
      stale_clear = decoded && in.reg_write && word == WordStale;
      rejected_clear = decoded && in.reg_write && word == WordRejected;
      stale_count = add_events(stale_count, stale_clear, $countones({stale, cancel}));
      rejected_count = add_events(rejected_count, rejected_clear, $countones(rejected));

      for (int i = 0; i < NumInputs; i++) begin
        held.start[i]        = 1'b0;
        held.start_bit[i]    = '0;
        held.start_disc[i]   = '0;
        held.start_window[i] = '0;
        held.start_tag[i]    = '0;
      end
      for (int c = 0; c < NumChannels; c++) begin
        if (accept[c]) begin
          held.start[in.input_sel[c]]        = 1'b1;
          held.start_bit[in.input_sel[c]]    = in.request_bit[c];
          held.start_disc[in.input_sel[c]]   = in.request_disc[c];
          held.start_window[in.input_sel[c]] = in.request_window[c];
          held.start_tag[in.input_sel[c]]    = tag[in.request_bit[c]] + 1'b1;
        end
      end
      held.err_valid  = event_valid;
      held.err_code   = event_code;
      held.err_detail = ErrDetailWidth'(event_bit);
      held.ack        = decoded;
      held.error      = 1'b0;
      held.error_code = ERR_NONE;
      held.rdata      = (decoded && !in.reg_write) ? read_data : '0;

      rejected        = in.announce & ~accept;
      for (int c = 0; c < NumChannels; c++) begin
        reject_code[c] = code[c];
        reject_bit[c]  = in.request_bit[c];
      end

      for (int b = 0; b < NumResultBits; b++) begin
        if (own_next[b]) tag[b] = tag[b] + 1'b1;
      end
      own_start       = own_next;
      refuse          = refuse_next;
      written         = write;
      written_value   = write_value;
      written_invalid = write_invalid;
      taken           = take;
      for (int i = 0; i < NumInputs; i++) begin
        taken_bit[i] = in.result_bit[i];
      end
      valid         = out.valid;
      value         = out.value;
      invalid       = out.invalid;
      pending       = out.pending;
      default_value = out.default_value;
      return out;
    endfunction
  endclass

endpackage
