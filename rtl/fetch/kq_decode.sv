// =============================================================================
// kq_decode.sv : instruction decode and legality checks
// =============================================================================

module kq_decode
  import kq_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [ChannelIdWidth-1:0] channel_index,

    // raw words from fetch
    input  logic                     word_valid,
    output logic                     word_ready,
    input  logic [   InstrWidth-1:0] word,
    input  logic [ProgAddrWidth-1:0] word_addr,
    input  logic                     word_past_end,

    // fetch control, passed through from the issue engine
    output logic fetch_restart,
    output logic fetch_swap,
    output logic fetch_busy,
    input  logic fetch_swap_ready,

    kq_env_if.decoder  env,
    kq_instr_if.source instr
);

  typedef logic [InstrWidth-1:0] word_t;

  function automatic word_t field(input int msb, input int lsb);
    word_t mask;
    mask = '0;
    for (int bit_index = lsb; bit_index <= msb; bit_index++) begin
      mask[bit_index] = 1'b1;
    end
    return mask;
  endfunction

  // ===========================================================================
  // Reserved bits per opcode
  // ===========================================================================

  localparam word_t ReservedSta = field(DurLsb - 1, AmpMsb + 1);
  localparam word_t ReservedStp = field(DurLsb - 1, StpModeBit + 1);
  localparam word_t ReservedRdo = field(CondModeMsb, CondModeLsb) | field(RdoResvMsb, RdoResvLsb);
  localparam word_t ReservedWait = field(SilentBit, WaitMsb + 1);
  localparam word_t ReservedSync = field(SilentBit, SyncTrigMsb + 1);
  localparam word_t ReservedBar = field(SilentBit, BarMaskMsb + 1);
  localparam word_t ReservedEnd = field(SilentBit, DurMsb + 1) | field(DurLsb - 1, 0);

  localparam int EnvSumWidth = EnvLenWidth + 1;
  localparam logic [EnvSumWidth-1:0] EnvLimit = EnvSumWidth'(EnvDepth);
  localparam logic [PulseDurWidth-1:0] MinEndDuration = PulseDurWidth'(LSwap);

  opcode_e                         opcode;
  logic                            opcode_known;
  logic                            is_pulse;
  logic                            is_rdo;
  logic       [   NumChannels-1:0] bar_mask;
  logic                            uses_env;
  word_t                           reserved;

  logic       [    EnvIdWidth-1:0] env_id;
  env_desc_t                       env_desc;
  logic       [   EnvSumWidth-1:0] env_end;
  logic       [ PulseDurWidth-1:0] header_duration;
  logic       [   WindowWidth-1:0] rdo_window;
  logic       [     WaitWidth-1:0] wait_duration;
  cond_mode_e                      cond_mode;
  logic       [ResultBitWidth-1:0] cond_bit;

  logic                            bad_field;
  logic                            bad_duration;
  logic                            bad_env;
  logic                            short_end;
  err_code_e                       halt_code;
  instr_t                          decoded;

  logic                            load;
  logic                            out_valid;
  instr_t                          out_instr;

  // ===========================================================================
  // Fields
  // ===========================================================================

  always_comb begin
    opcode_known = 1'b1;
    case (word[OpcodeMsb:OpcodeLsb])
      OP_STA:  opcode = OP_STA;
      OP_STF:  opcode = OP_STF;
      OP_STP:  opcode = OP_STP;
      OP_STAP: opcode = OP_STAP;
      OP_RDO:  opcode = OP_RDO;
      OP_WAIT: opcode = OP_WAIT;
      OP_SYNC: opcode = OP_SYNC;
      OP_BAR:  opcode = OP_BAR;
      OP_END:  opcode = OP_END;
      default: begin
        opcode       = OP_ILLEGAL;
        opcode_known = 1'b0;
      end
    endcase
  end

  assign is_pulse = (opcode == OP_STA) || (opcode == OP_STF) || (opcode == OP_STP) ||
      (opcode == OP_STAP);
  assign is_rdo = (opcode == OP_RDO);
  assign bar_mask = word[BarMaskMsb:BarMaskLsb];
  assign uses_env = is_pulse || is_rdo;

  assign cond_mode = cond_mode_e'(word[CondModeMsb:CondModeLsb]);
  assign cond_bit = word[CondBitMsb:CondBitLsb];
  assign env_id = word[EnvIdMsb:EnvIdLsb];
  assign header_duration = word[DurMsb:DurLsb];
  assign rdo_window = word[RdoWindowMsb:RdoWindowLsb];
  assign wait_duration = word[WaitMsb:WaitLsb];

  assign env_desc = env.desc[env_id];
  assign env_end = EnvSumWidth'(env_desc.start) + EnvSumWidth'(env_desc.length);

  // ===========================================================================
  // Legality, in the order that picks the halt code
  // ===========================================================================

  always_comb begin
    case (opcode)
      OP_STA:  reserved = ReservedSta;
      OP_STP:  reserved = ReservedStp;
      OP_RDO:  reserved = ReservedRdo;
      OP_WAIT: reserved = ReservedWait;
      OP_SYNC: reserved = ReservedSync;
      OP_BAR:  reserved = ReservedBar;
      OP_END:  reserved = ReservedEnd;
      default: reserved = '0;
    endcase
  end

  // The bit field of an unconditional pulse is treated as reserved.
  assign bad_field = |(word & reserved) ||
      (is_pulse && (cond_mode == COND_ILLEGAL)) ||
      (is_pulse && (cond_mode == COND_ALWAYS) && (cond_bit != '0)) ||
      ((opcode == OP_BAR) && !bar_mask[channel_index]);

  always_comb begin
    case (opcode)
      OP_STA, OP_STF, OP_STP, OP_STAP, OP_END: bad_duration = (header_duration == '0);
      OP_RDO:                                  bad_duration = (rdo_window == '0);
      OP_WAIT:                                 bad_duration = (wait_duration == '0);
      default:                                 bad_duration = 1'b0;
    endcase
  end

  assign bad_env = uses_env && (env_id != '0) &&
      ((env_id > env.count) || (env_desc.length == '0) || (env_end > EnvLimit));

  assign short_end = (opcode == OP_END) && (header_duration < MinEndDuration);

  always_comb begin
    if (word_past_end) begin
      halt_code = ERR_FETCH_PAST_END;
    end else if (!opcode_known) begin
      halt_code = ERR_ILLEGAL_OPCODE;
    end else if (bad_field) begin
      halt_code = ERR_ILLEGAL_FIELD;
    end else if (bad_duration) begin
      halt_code = ERR_ZERO_DURATION;
    end else if (bad_env) begin
      halt_code = ERR_ENV_RANGE;
    end else if (short_end) begin
      halt_code = ERR_SHORT_END;
    end else begin
      halt_code = ERR_NONE;
    end
  end

  // ===========================================================================
  // Decoded instruction
  // ===========================================================================

  always_comb begin
    decoded           = '0;
    decoded.pc        = word_addr;
    decoded.op        = word_past_end ? OP_ILLEGAL : opcode;
    decoded.halt      = (halt_code != ERR_NONE);
    decoded.halt_code = halt_code;
    decoded.cond_mode = COND_ALWAYS;

    // pulse header
    if (uses_env) begin
      decoded.silent = word[SilentBit];
      decoded.frame  = word[FrameMsb:FrameLsb];
      decoded.env    = env_desc;
    end
    if (is_pulse) begin
      decoded.cond_mode = cond_mode;
      decoded.cond_bit  = cond_bit;
      decoded.duration  = DurationWidth'(header_duration);
    end

    // payloads
    case (opcode)
      OP_STA: begin
        decoded.amp_upd = 1'b1;
        decoded.amp     = word[AmpMsb:AmpLsb];
      end
      OP_STF: begin
        decoded.freq_upd = 1'b1;
        decoded.freq     = word[FreqMsb:FreqLsb];
      end
      OP_STP: begin
        decoded.phase_upd = 1'b1;
        decoded.phase_add = word[StpModeBit];
        decoded.phase     = {word[StpPhaseMsb:StpPhaseLsb], 16'b0};
      end
      OP_STAP: begin
        decoded.amp_upd   = 1'b1;
        decoded.amp       = {word[StapAmpMsb:StapAmpLsb], 2'b0};
        decoded.phase_upd = 1'b1;
        decoded.phase     = {word[StapPhaseMsb:StapPhaseLsb], 18'b0};
      end
      OP_RDO: begin
        decoded.duration  = DurationWidth'(rdo_window);
        decoded.rdo_input = word[RdoInputBit];
        decoded.rdo_bit   = word[RdoBitMsb:RdoBitLsb];
        decoded.rdo_disc  = word[RdoDiscMsb:RdoDiscLsb];
      end
      OP_WAIT: begin
        decoded.duration = DurationWidth'(wait_duration);
      end
      OP_SYNC: begin
        decoded.sync_trigger = word[SyncTrigMsb:SyncTrigLsb];
        decoded.timeout      = word[TimeoutMsb:TimeoutLsb];
      end
      OP_BAR: begin
        decoded.bar_mask = word[BarMaskMsb:BarMaskLsb];
        decoded.timeout  = word[TimeoutMsb:TimeoutLsb];
      end
      OP_END: begin
        decoded.duration = DurationWidth'(header_duration);
      end
      default: ;
    endcase

    // Clear the updates of an illegal instruction as well, so that a halt can
    // never apply them.
    if (decoded.halt) begin
      decoded.amp_upd   = 1'b0;
      decoded.freq_upd  = 1'b0;
      decoded.phase_upd = 1'b0;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  // A restart drops the held instruction and refuses the word on offer, so
  // nothing fetched before the restart reaches the issue queue after it.
  assign word_ready = (!out_valid || instr.ready) && !instr.restart;
  assign load = word_valid && word_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || instr.restart) begin
      out_valid <= 1'b0;
    end else if (load) begin
      out_valid <= 1'b1;
    end else if (instr.ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_instr <= decoded;
    end
  end

  assign instr.valid = out_valid && !instr.restart;
  assign instr.instr = out_instr;

  // ===========================================================================
  // Fetch control
  // ===========================================================================

  assign fetch_restart = instr.restart;
  assign fetch_swap = instr.swap;
  assign fetch_busy = instr.busy;
  assign instr.swap_ready = fetch_swap_ready;

endmodule
