// =============================================================================
// kq_meas_ref_pkg.sv : reference model of the measurement unit
// =============================================================================

package kq_meas_ref_pkg;
  import kq_pkg::*;

  localparam int NumWords = 7;
  localparam int NumMeasLanes = NumChannels + NumInputs;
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
    logic [NumChannels-1:0]    cut;
    logic [NumInputs-1:0]      busy_ahead;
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
    logic [NumInputs-1:0]      cut_window;
    logic [NumInputs-1:0]      committed;
    bits_t                     valid;
    bits_t                     value;
    bits_t                     invalid;
    bits_t                     pending;
    bits_t                     delivered;
    bits_t                     default_value;
    logic [NumMeasLanes-1:0]   lane_valid;
    err_code_e                 lane_code[NumMeasLanes];
    logic [ErrDetailWidth-1:0] lane_detail[NumMeasLanes];
    logic                      ack;
    logic [RegDataWidth-1:0]   rdata;
  } meas_out_t;

  // One committed RDO, from its announcement to its start cycle
  typedef struct {
    int                        start;
    int                        channel;
    int                        input_index;
    logic [ResultBitWidth-1:0] bit_index;
    logic [DiscSetWidth-1:0]   disc;
    logic [WindowWidth-1:0]    window;
    bit                        owner;
    bit                        accepted;
    bit                        killed;
    err_code_e                 code;
    logic [TagWidth-1:0]       tag;
  } rdo_t;

  // ===========================================================================
  // Model
  // ===========================================================================

  // The model keeps the outcome register of the current and the next cycle
  // and the RDOs between their announcement and their start. step() takes
  // the inputs of cycle t, returns the outputs of cycle t and moves on.
  class meas_model;
    int                        now;
    bits_t                     valid          [            2];
    bits_t                     value          [            2];
    bits_t                     invalid        [            2];
    bits_t                     pending        [            2];
    bits_t                     delivered_next;
    logic      [ TagWidth-1:0] tag            [NumResultBits];
    bits_t                     default_value;
    rdo_t                      rdos           [            $];
    bit                        held_live      [    NumInputs];
    int                        held_channel   [    NumInputs];
    int                        held_end       [    NumInputs];
    logic      [NumInputs-1:0] cut_pending;
    meas_out_t                 held;
    longint                    stale_count;
    longint                    rejected_count;

    // coverage
    int                        accepted_total;
    int                        stale_total;
    int                        killed_total;
    int                        cut_total;
    int                        tag_wraps;
    int                        code_total     [            3];
    int                        burst_total;

    function new();
      accepted_total = 0;
      stale_total    = 0;
      killed_total   = 0;
      cut_total      = 0;
      tag_wraps      = 0;
      burst_total    = 0;
      code_total     = '{0, 0, 0};
      reset();
    endfunction

    function void reset();
      now            = 0;
      valid          = '{'0, '0};
      value          = '{'0, '0};
      invalid        = '{'0, '0};
      pending        = '{'0, '0};
      delivered_next = '0;
      default_value  = '0;
      cut_pending    = '0;
      stale_count    = 0;
      rejected_count = 0;
      rdos.delete();
      for (int b = 0; b < NumResultBits; b++) tag[b] = '0;
      for (int i = 0; i < NumInputs; i++) held_live[i] = 1'b0;
      held.lane_valid = '0;
      held.ack        = 1'b0;
      held.rdata      = '0;
      for (int m = 0; m < NumMeasLanes; m++) begin
        held.lane_code[m]   = ERR_NONE;
        held.lane_detail[m] = '0;
      end
    endfunction

    function automatic longint add_events(longint count, bit clear, int events);
      longint total;
      total = (clear ? 0 : count) + longint'(events);
      return (total > CountMax) ? CountMax : total;
    endfunction

    function automatic bits_t owners_at(int cycle);
      bits_t owned = '0;
      foreach (rdos[k]) if (rdos[k].start == cycle && rdos[k].owner) owned[rdos[k].bit_index] = 1;
      return owned;
    endfunction

    function automatic meas_out_t step(meas_in_t in);
      meas_out_t                    out;
      logic      [   NumInputs-1:0] input_busy;
      bits_t                        soon;
      bits_t                        ahead;
      bits_t                        write;
      bits_t                        write_value;
      bits_t                        write_invalid;
      bits_t                        deliver;
      logic      [   NumInputs-1:0] stale;
      logic      [   NumInputs-1:0] cut_next;
      int                           rejected_now;
      int                           word;
      logic                         decoded;
      logic      [RegDataWidth-1:0] read_data;

      out            = held;
      out.cut_window = cut_pending;
      out.valid      = valid[1];
      out.value      = value[1];
      out.invalid    = invalid[1];
      out.pending    = pending[1];
      out.delivered  = delivered_next;

      // Windows that start now
      out.start      = '0;
      for (int i = 0; i < NumInputs; i++) begin
        out.start_bit[i]    = '0;
        out.start_disc[i]   = '0;
        out.start_window[i] = '0;
        out.start_tag[i]    = '0;
      end
      foreach (rdos[k]) begin
        if (rdos[k].start == now && rdos[k].accepted && !rdos[k].killed) begin
          out.start[rdos[k].input_index]        = 1'b1;
          out.start_bit[rdos[k].input_index]    = rdos[k].bit_index;
          out.start_disc[rdos[k].input_index]   = rdos[k].disc;
          out.start_window[rdos[k].input_index] = rdos[k].window;
          out.start_tag[rdos[k].input_index]    = rdos[k].tag;
        end
      end

      // Accepted RDOs from S-2 to S, cancelled or not
      out.committed = '0;
      foreach (rdos[k]) begin
        if (rdos[k].accepted && rdos[k].start >= now && rdos[k].start <= now + 2) begin
          out.committed[rdos[k].input_index] = 1'b1;
        end
      end

      // Arbitration of the announcements, for a start in t+3
      for (int i = 0; i < NumInputs; i++) begin
        input_busy[i] = in.busy_ahead[i] && !cut_pending[i];
      end
      foreach (rdos[k]) begin
        if (rdos[k].accepted && !rdos[k].killed && rdos[k].start >= now) begin
          input_busy[rdos[k].input_index] = 1'b1;
        end
      end
      for (int c = 0; c < NumChannels; c++) begin
        rdo_t r;
        bit   input_taken;
        bit   bit_taken;
        bit   blocked;
        if (!in.announce[c]) continue;
        input_taken = 0;
        bit_taken   = 0;
        for (int lower = 0; lower < c; lower++) begin
          if (in.announce[lower] && in.input_sel[lower] == in.input_sel[c]) input_taken = 1;
          if (in.announce[lower] && in.request_bit[lower] == in.request_bit[c]) bit_taken = 1;
        end
        blocked = input_busy[in.input_sel[c]] || in.in_reset[in.input_sel[c]];
        r.start = now + LAnn;
        r.channel = c;
        r.input_index = int'(in.input_sel[c]);
        r.bit_index = in.request_bit[c];
        r.disc = in.request_disc[c];
        r.window = in.request_window[c];
        r.owner = !bit_taken;
        r.accepted = r.owner && !input_taken && !blocked && !in.update_mode[in.input_sel[c]];
        r.killed = r.accepted && in.cut[c];
        r.code = (input_taken || bit_taken) ? ERR_RDO_COLLISION :
            blocked ? ERR_RDO_BUSY : ERR_RDO_UPDATE_MODE;
        r.tag = '0;
        accepted_total += int'(r.accepted);
        rdos.push_back(r);
      end

      // Cuts and readout resets reach the RDOs that have not started
      foreach (rdos[k]) begin
        if (rdos[k].accepted && !rdos[k].killed && rdos[k].start > now &&
            rdos[k].start < now + LAnn &&
            (in.cut[rdos[k].channel] || in.in_reset[rdos[k].input_index])) begin
          rdos[k].killed = 1'b1;
        end
      end

      // Started windows whose pulse has not ended are cut through the readout
      for (int i = 0; i < NumInputs; i++) begin
        cut_next[i] = held_live[i] && held_end[i] >= now - 1 && in.cut[held_channel[i]];
        if (out.start[i]) begin
          foreach (rdos[k]) begin
            if (rdos[k].start == now && rdos[k].input_index == i && rdos[k].accepted &&
                !rdos[k].killed) begin
              cut_next[i] |= in.cut[rdos[k].channel];
              if (!in.cut[rdos[k].channel] && !in.in_reset[i]) begin
                held_live[i]    = 1'b1;
                held_channel[i] = rdos[k].channel;
                held_end[i]     = now + int'(rdos[k].window) - 1;
              end
            end
          end
        end
        if (cut_next[i] || in.in_reset[i]) held_live[i] = 1'b0;
      end
      cut_total += $countones(cut_next);

      // Invalid writes and events of the RDOs that start now
      write         = '0;
      write_value   = '0;
      write_invalid = '0;
      for (int m = 0; m < NumMeasLanes; m++) begin
        held.lane_valid[m]  = 1'b0;
        held.lane_detail[m] = '0;
        held.lane_code[m]   = (m >= NumChannels) ? ERR_STALE_RESULT : ERR_NONE;
      end
      rejected_now = 0;
      foreach (rdos[k]) begin
        if (rdos[k].start != now) continue;
        if (!rdos[k].accepted) begin
          rejected_now++;
          code_total[int'(rdos[k].code)-int'(ERR_RDO_BUSY)]++;
          held.lane_valid[rdos[k].channel]  = 1'b1;
          held.lane_code[rdos[k].channel]   = rdos[k].code;
          held.lane_detail[rdos[k].channel] = ErrDetailWidth'(rdos[k].bit_index);
        end else if (rdos[k].killed) begin
          killed_total++;
          held.lane_valid[rdos[k].channel]  = 1'b1;
          held.lane_code[rdos[k].channel]   = ERR_RDO_CUT;
          held.lane_detail[rdos[k].channel] = ErrDetailWidth'(rdos[k].bit_index);
        end
        if (rdos[k].owner && (!rdos[k].accepted || rdos[k].killed)) begin
          write[rdos[k].bit_index]         = 1'b1;
          write_invalid[rdos[k].bit_index] = 1'b1;
        end
      end
      if (rejected_now == NumChannels) burst_total++;

      // Results, against the register of t+1 and the owners of t+2
      soon  = owners_at(now + 1);
      ahead = owners_at(now + 2);
      for (int i = 0; i < NumInputs; i++) begin
        logic [ResultBitWidth-1:0] b;
        b = in.result_bit[i];
        stale[i] = in.result_valid[i];
        if (in.result_valid[i] && pending[1][b] && in.result_tag[i] == tag[b] && !soon[b] &&
            !ahead[b] && !write[b]) begin
          stale[i]         = 1'b0;
          write[b]         = 1'b1;
          write_value[b]   = in.result_value[i];
          write_invalid[b] = in.result_invalid[i];
        end
        held.lane_valid[NumChannels+i]  = stale[i];
        held.lane_detail[NumChannels+i] = ErrDetailWidth'(b);
      end
      stale_total += $countones(stale);
      deliver = write & ~soon & ~ahead;

      // Register access, on the register of cycle t
      word    = int'(in.reg_addr[7:2]);
      decoded = in.reg_valid && word < NumWords;
      unique case (word)
        WordDefault:  read_data = default_value;
        WordValid:    read_data = valid[0];
        WordValue:    read_data = value[0];
        WordInvalid:  read_data = invalid[0];
        WordPending:  read_data = pending[0];
        WordStale:    read_data = RegDataWidth'(stale_count);
        WordRejected: read_data = RegDataWidth'(rejected_count);
        default:      read_data = '0;
      endcase
      // the view shows the default register itself, one cycle behind a write
      out.default_value = default_value;
      held.ack = decoded;
      held.rdata = (decoded && !in.reg_write) ? read_data : '0;
      stale_count =
          add_events(stale_count, decoded && in.reg_write && word == WordStale, $countones(stale));
      rejected_count =
          add_events(rejected_count, decoded && in.reg_write && word == WordRejected, rejected_now);
      if (decoded && in.reg_write && word == WordDefault) begin
        default_value = in.reg_wdata[NumResultBits-1:0];
      end

      // Register of t+2, and the tags of the RDOs that start then
      valid[0] = valid[1];
      value[0] = value[1];
      invalid[0] = invalid[1];
      pending[0] = pending[1];
      valid[1] = valid[1] | deliver;
      value[1] = (value[1] & ~deliver) | (write_value & deliver);
      invalid[1] = (invalid[1] & ~deliver) | (write_invalid & deliver);
      pending[1] = ahead | (pending[1] & ~deliver);
      delivered_next = deliver;
      foreach (rdos[k]) begin
        if (rdos[k].start == now + 2 && rdos[k].owner) begin
          if (tag[rdos[k].bit_index] == '1) tag_wraps++;
          tag[rdos[k].bit_index] = tag[rdos[k].bit_index] + 1'b1;
          rdos[k].tag = tag[rdos[k].bit_index];
        end
      end

      cut_pending = cut_next;
      for (int k = rdos.size() - 1; k >= 0; k--) begin
        if (rdos[k].start <= now) rdos.delete(k);
      end
      now++;
      return out;
    endfunction
  endclass

endpackage
