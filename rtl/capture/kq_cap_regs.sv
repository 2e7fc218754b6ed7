// =============================================================================
// kq_cap_regs.sv : capture register window and drop counter
// =============================================================================

module kq_cap_regs
  import kq_pkg::*;
  import kq_capture_pkg::*;
(
    input logic clk,
    input logic rst_n,

    kq_reg_if.slave regs,

    // engine state
    input logic                      idle,
    input logic                      draining,
    input logic                      stopped,
    input logic [   OffsetWidth-1:0] wptr,
    input logic                      ring_clear,
    input logic [DropCountWidth-1:0] drop_count,

    // settings
    output logic [ EnableWidth-1:0] enable,
    output logic [CapAddrWidth-1:0] base,
    output logic [ OffsetWidth-1:0] mask,
    output logic [ OffsetWidth-1:0] mask_next,
    output logic [ OffsetWidth-1:0] rptr,
    output logic [RegDataWidth-1:0] threshold,

    // commands, seen in C+2
    output logic capture_reset,
    output logic clear_stop,

    // first drop since enable or DROPS clear
    output logic overflow_log
);

  localparam int OffsetLsb = 2;
  localparam int OffsetMsb = 7;

  typedef logic [OffsetMsb-OffsetLsb:0] word_t;

  localparam word_t WordCtrl = RegCapCtrl[OffsetMsb:OffsetLsb];
  localparam word_t WordCmd = RegCapCmd[OffsetMsb:OffsetLsb];
  localparam word_t WordStatus = RegCapStatus[OffsetMsb:OffsetLsb];
  localparam word_t WordBaseLo = RegCapBaseLo[OffsetMsb:OffsetLsb];
  localparam word_t WordBaseHi = RegCapBaseHi[OffsetMsb:OffsetLsb];
  localparam word_t WordSize = RegCapSize[OffsetMsb:OffsetLsb];
  localparam word_t WordWptr = RegCapWptr[OffsetMsb:OffsetLsb];
  localparam word_t WordRptr = RegCapRptr[OffsetMsb:OffsetLsb];
  localparam word_t WordThreshold = RegCapThreshold[OffsetMsb:OffsetLsb];
  localparam word_t WordDrops = RegCapDrops[OffsetMsb:OffsetLsb];

  localparam int DropsWidth = RegDataWidth;

  // Window matching is done by the crossbar and WSTRB errors by the host port.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bus;
  assign unused_bus = ^{regs.addr[RegAddrWidth-1:OffsetMsb+1], regs.addr[OffsetLsb-1:0],
                        regs.wstrb};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Decode, locks and value checks
  // ===========================================================================

  word_t                   word;
  logic                    decoded;
  logic                    ring_setting;
  logic                    soft_reset;
  logic                    locked;
  logic                    bad_value;
  logic                    refused;
  logic                    write_ok;
  logic  [  SizeWidth-1:0] size_q;
  logic  [  SizeWidth-1:0] size_new;
  logic  [OffsetWidth-1:0] base_lo;

  assign word     = regs.addr[OffsetMsb:OffsetLsb];
  assign size_new = regs.wdata[SizeWidth-1:0];
  assign base_lo  = base[OffsetWidth-1:0];

  always_comb begin
    case (word)
      WordCtrl, WordCmd, WordStatus, WordBaseLo, WordBaseHi, WordSize, WordWptr, WordRptr,
          WordThreshold, WordDrops:
      decoded = regs.valid;
      default: decoded = 1'b0;
    endcase
  end

  // BASE and SIZE stay locked until the engine is idle even with every enable
  // clear, because records admitted before the enables fell are still
  // planned into the ring from them.
  assign ring_setting = word inside {WordBaseLo, WordBaseHi, WordSize};
  assign soft_reset   = draining && (word != WordCmd);
  assign locked       = !idle && (ring_setting || (word == WordCtrl && enable != '0));

  always_comb begin
    bad_value = 1'b0;
    if (word == WordSize) begin
      bad_value = (size_new < SizeWidth'(SizeMin)) || (size_new > SizeWidth'(SizeMax)) ||
          ((base_lo & ring_mask(size_new)) != '0);
    end else if (word == WordBaseLo) begin
      bad_value = (regs.wdata & mask) != '0;
    end
  end

  assign refused  = decoded && regs.write && (soft_reset || locked || bad_value);
  assign write_ok = decoded && regs.write && !refused;

  // ===========================================================================
  // Settings
  // ===========================================================================

  logic enable_rise;
  logic drops_clear;
  logic size_write;

  assign enable_rise = write_ok && (word == WordCtrl) && (enable == '0) &&
      (regs.wdata[EnableWidth-1:0] != '0);
  assign drops_clear = write_ok && (word == WordDrops);
  assign size_write  = write_ok && (word == WordSize);

  // The admission judges a record with the ring size of its own cycle, so it
  // takes the mask a cycle early.
  assign mask_next = size_write ? ring_mask(size_new) : mask;

  // A capture reset empties the ring at the end of its drain, in the cycle
  // WPTR is cleared. Writes are refused while the drain runs, so no RPTR
  // write can meet the clear.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable    <= '0;
      base      <= '0;
      size_q    <= SizeReset;
      mask      <= ring_mask(SizeReset);
      rptr      <= '0;
      threshold <= '0;
    end else begin
      mask <= mask_next;
      if (ring_clear) begin
        rptr <= '0;
      end
      if (write_ok) begin
        case (word)
          WordCtrl:      enable <= regs.wdata[EnableWidth-1:0];
          WordBaseLo:    base[OffsetWidth-1:0] <= regs.wdata;
          WordBaseHi:    base[CapAddrWidth-1:OffsetWidth] <= regs.wdata[BaseHiWidth-1:0];
          WordSize:      size_q <= size_new;
          WordRptr:      rptr <= regs.wdata;
          WordThreshold: threshold <= regs.wdata;
          default:       ;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_reset <= 1'b0;
      clear_stop    <= 1'b0;
    end else begin
      capture_reset <= write_ok && (word == WordCmd) && regs.wdata[CmdResetBit];
      clear_stop    <= write_ok && (word == WordCmd) && regs.wdata[CmdClearStopBit];
    end
  end

  // ===========================================================================
  // Drop counter and overflow flag
  // ===========================================================================

  logic [DropsWidth-1:0] drops;
  logic [DropsWidth-1:0] drops_base;
  logic [  DropsWidth:0] drops_sum;
  logic                  overflow_q;
  logic                  overflow_base;
  logic                  dropped;

  // A clear in the cycle of a drop acts first, so that drop counts and is
  // logged again.
  assign dropped       = drop_count != '0;
  assign drops_base    = drops_clear ? '0 : drops;
  assign drops_sum     = drops_base + (DropsWidth + 1)'(drop_count);
  assign overflow_base = overflow_q && !drops_clear && !enable_rise;
  assign overflow_log  = dropped && !overflow_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drops      <= '0;
      overflow_q <= 1'b0;
    end else begin
      drops      <= drops_sum[DropsWidth] ? '1 : drops_sum[DropsWidth-1:0];
      overflow_q <= overflow_base || dropped;
    end
  end

  // ===========================================================================
  // Read data and response
  // ===========================================================================

  logic      [RegDataWidth-1:0] read_value;
  err_code_e                    refuse_code;

  always_comb begin
    read_value = '0;
    case (word)
      WordCtrl:      read_value[EnableWidth-1:0] = enable;
      WordStatus: begin
        read_value[StatusIdleBit]     = idle;
        read_value[StatusStoppedBit]  = stopped;
        read_value[StatusOverflowBit] = overflow_q;
      end
      WordBaseLo:    read_value = base_lo;
      WordBaseHi:    read_value[BaseHiWidth-1:0] = base[CapAddrWidth-1:OffsetWidth];
      WordSize:      read_value[SizeWidth-1:0] = size_q;
      WordWptr:      read_value = wptr;
      WordRptr:      read_value = rptr;
      WordThreshold: read_value = threshold;
      WordDrops:     read_value = drops;
      default:       read_value = '0;
    endcase
  end

  always_comb begin
    if (soft_reset) begin
      refuse_code = ERR_SOFT_RESET;
    end else if (locked) begin
      refuse_code = ERR_REG_LOCKED;
    end else begin
      refuse_code = ERR_REG_VALUE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack        <= 1'b0;
      regs.error      <= 1'b0;
      regs.error_code <= ERR_NONE;
      regs.rdata      <= '0;
    end else begin
      regs.ack        <= decoded;
      regs.error      <= refused;
      regs.error_code <= refused ? refuse_code : ERR_NONE;
      regs.rdata      <= (decoded && !regs.write) ? read_value : '0;
    end
  end

endmodule
