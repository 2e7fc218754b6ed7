// =============================================================================
// kq_stats.sv : shot statistics per result bit and pair correlators
// =============================================================================

module kq_stats
  import kq_pkg::*;
#(
    parameter int CountWidth     = RegDataWidth,
    parameter int NumCountedBits = NumResultBits
) (
    input logic clk,
    input logic rst_n,

    kq_outcome_if.channel outcome,
    kq_window_if.monitor  windows[NumInputs],
    kq_result_if.sink     results[NumInputs],
    kq_reg_if.slave       regs
);

  localparam int NumSums = 2;
  localparam int NumJoints = 4;
  localparam int JointIdWidth = $clog2(NumJoints);
  localparam int PairIdWidth = $clog2(NumCorrelators);
  localparam int HalfWidth = RegDataWidth;
  localparam int AddendHighWidth = SumWidth - HalfWidth;
  localparam int CountedIdWidth = $clog2(NumCountedBits);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [HalfWidth-1:0] half_t;
  typedef logic [AddendHighWidth-1:0] addend_high_t;
  typedef logic [CountedIdWidth-1:0] counted_id_t;
  typedef logic [NumSums-1:0][SumWidth-1:0] sums_t;

  typedef struct packed {
    logic  up;
    logic  down;
    half_t value;
  } high_result_t;

  typedef struct packed {
    logic                      valid;
    logic                      current;
    logic [ResultBitWidth-1:0] result_bit;
    logic                      value;
    logic                      invalid;
    sums_t                     sums;
  } shot_t;

  localparam half_t HighMax = {1'b0, {(HalfWidth - 1) {1'b1}}};
  localparam half_t HighMin = {1'b1, {(HalfWidth - 1) {1'b0}}};
  localparam count_t CountMax = '1;

  if (CountWidth > RegDataWidth) begin : g_count_width_check
    $error("kq_stats: counters of %0d bits do not fit a register", CountWidth);
  end
  if (SumWidth <= HalfWidth || SumWidth > 2 * HalfWidth) begin : g_sum_width_check
    $error("kq_stats: result sums of %0d bits do not split into two halves", SumWidth);
  end

  // Fewer counted bits are for reduced layout builds only. Results on the
  // bits above are dropped, and a SELECT of them reads a lower bit.
  if (NumCountedBits < 2 || NumCountedBits > NumResultBits ||
      (NumCountedBits & (NumCountedBits - 1)) != 0) begin : g_counted_bits_check
    $error(
        "kq_stats: %0d counted bits is not a power of two from 2 to %0d",
        NumCountedBits,
        NumResultBits
    );
  end

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam int OffsetLsb = 2;
  localparam int OffsetMsb = 7;

  typedef logic [OffsetMsb-OffsetLsb:0] offset_t;

  localparam offset_t OffsetClear = RegStatsClear[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetSelect = RegStatsSelect[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetShots = RegStatsShots[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetOnes = RegStatsOnes[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetInvalids = RegStatsInvalids[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetSumILow = RegStatsSumILo[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetSumIHigh = RegStatsSumIHi[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetSumQLow = RegStatsSumQLo[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetSumQHigh = RegStatsSumQHi[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetPair = RegStatsPair[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetJoint = RegStatsJoint[OffsetMsb:OffsetLsb];

  // field positions
  localparam int ClearBit = 0;
  localparam int PairALsb = 0;
  localparam int PairBLsb = 8;
  localparam int PairEnableBit = 16;

  // sum order in the shot record
  localparam int SumI = 0;
  localparam int SumQ = 1;

  // ===========================================================================
  // Outcome register and results
  // ===========================================================================

  // The view runs one cycle ahead, so these flops hold the outcome register
  // itself, and a set bit of delivered marks a delivery in this cycle.
  logic  [NumResultBits-1:0] delivered;
  logic  [NumResultBits-1:0] bit_valid;
  logic  [NumResultBits-1:0] bit_value;
  logic  [NumResultBits-1:0] bit_invalid;
  logic  [NumResultBits-1:0] bit_pending;
  logic  [NumResultBits-1:0] usable;

  shot_t                     shot_in     [NumInputs];
  shot_t                     shot_delay  [NumInputs] [LDeliver];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delivered   <= '0;
      bit_valid   <= '0;
      bit_value   <= '0;
      bit_invalid <= '0;
      bit_pending <= '0;
    end else begin
      delivered   <= outcome.delivered;
      bit_valid   <= outcome.valid;
      bit_value   <= outcome.value;
      bit_invalid <= outcome.invalid;
      bit_pending <= outcome.pending;
    end
  end

  assign usable = bit_valid & ~bit_invalid;

  // Tags of the bits, as the outcome register holds them. A window start
  // carries the tag that the register takes in the same cycle. A refused RDO
  // also moves the register's tag but starts no window, and the copy here
  // then lags behind. That is harmless, because every result still in flight
  // for the bit is stale and no current one can meet it before the next start.
  logic [     NumInputs-1:0] window_start;
  logic [ResultBitWidth-1:0] window_bit   [    NumInputs];
  logic [      TagWidth-1:0] window_tag   [    NumInputs];
  logic [      TagWidth-1:0] bit_tag      [NumResultBits];
  logic [      TagWidth-1:0] result_owner [    NumInputs];

  for (genvar i = 0; i < NumInputs; i++) begin : g_window
    assign window_start[i] = windows[i].start;
    assign window_bit[i]   = windows[i].result_bit;
    assign window_tag[i]   = windows[i].tag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NumResultBits; b++) begin
        bit_tag[b] <= '0;
      end
    end else begin
      for (int i = 0; i < NumInputs; i++) begin
        if (window_start[i]) begin
          bit_tag[window_bit[i]] <= window_tag[i];
        end
      end
    end
  end

  for (genvar i = 0; i < NumInputs; i++) begin : g_result
    always_comb begin
      result_owner[i] = bit_tag[results[i].result_bit];
      for (int w = 0; w < NumInputs; w++) begin
        if (window_start[w] && (window_bit[w] == results[i].result_bit)) begin
          result_owner[i] = window_tag[w];
        end
      end
    end

    assign shot_in[i].valid      = results[i].valid;
    assign shot_in[i].current    = results[i].tag == result_owner[i];
    assign shot_in[i].result_bit = results[i].result_bit;
    assign shot_in[i].value      = results[i].value;
    assign shot_in[i].invalid    = results[i].invalid;
    assign shot_in[i].sums[SumI] = results[i].sum_i;
    assign shot_in[i].sums[SumQ] = results[i].sum_q;
  end

  // results, aligned with their delivery
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NumInputs; i++) begin
        for (int stage = 0; stage < LDeliver; stage++) begin
          shot_delay[i][stage] <= '0;
        end
      end
    end else begin
      for (int i = 0; i < NumInputs; i++) begin
        shot_delay[i][0] <= shot_in[i];
        for (int stage = 1; stage < LDeliver; stage++) begin
          shot_delay[i][stage] <= shot_delay[i][stage-1];
        end
      end
    end
  end

  // Only a result written under the bit's tag can be the one delivered. Two
  // such results on one bit meet only after a tag wrap, and then the lower
  // input is taken, as in the outcome register.
  logic  [     NumInputs-1:0] add;
  logic  [ResultBitWidth-1:0] add_bit[NumInputs];
  sums_t                      addend [NumInputs];

  always_comb begin
    for (int i = 0; i < NumInputs; i++) begin
      shot_t shot;

      shot = shot_delay[i][LDeliver-1];
      add_bit[i] = shot.result_bit;
      addend[i] = shot.sums;
      add[i] = shot.valid && shot.current && !shot.invalid && delivered[shot.result_bit] &&
          usable[shot.result_bit] && (bit_value[shot.result_bit] == shot.value);
      for (int lower = 0; lower < i; lower++) begin
        if (add[lower] && (add_bit[lower] == shot.result_bit)) begin
          add[i] = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Register decode
  // ===========================================================================

  offset_t                      offset;
  logic                         decoded;
  logic                         write_ok;
  logic                         pair_access;
  logic                         joint_access;
  logic    [   PairIdWidth-1:0] pair_id;
  logic    [   PairIdWidth-1:0] joint_pair_id;
  logic    [  JointIdWidth-1:0] joint_id;
  logic                         clear;
  logic                         select_write;
  logic    [NumCorrelators-1:0] pair_write;
  logic    [     NumJoints-1:0] joint_clear   [NumCorrelators];
  logic    [  RegDataWidth-1:0] read_value;

  assign offset = regs.addr[OffsetMsb:OffsetLsb];
  assign pair_access = (offset >> PairIdWidth) == (OffsetPair >> PairIdWidth);
  assign joint_access = (offset >> (PairIdWidth + JointIdWidth)) ==
      (OffsetJoint >> (PairIdWidth + JointIdWidth));
  assign pair_id = offset[PairIdWidth-1:0];
  assign joint_id = offset[JointIdWidth-1:0];
  assign joint_pair_id = offset[JointIdWidth+:PairIdWidth];

  always_comb begin
    case (offset)
      OffsetClear, OffsetSelect, OffsetShots, OffsetOnes, OffsetInvalids, OffsetSumILow,
      OffsetSumIHigh, OffsetSumQLow, OffsetSumQHigh:
      decoded = regs.valid;
      default: decoded = regs.valid && (pair_access || joint_access);
    endcase
  end

  // Nothing in this window is locked or range checked.
  assign write_ok = decoded && regs.write;
  assign clear = write_ok && (offset == OffsetClear) && regs.wdata[ClearBit];
  assign select_write = write_ok && (offset == OffsetSelect);

  always_comb begin
    for (int c = 0; c < NumCorrelators; c++) begin
      pair_write[c] = write_ok && pair_access && (int'(pair_id) == c);
      for (int k = 0; k < NumJoints; k++) begin
        joint_clear[c][k] = write_ok && joint_access && (int'(joint_pair_id) == c) &&
            (int'(joint_id) == k);
      end
    end
  end

  // ===========================================================================
  // Counters per bit
  // ===========================================================================

  count_t shots   [NumCountedBits];
  count_t ones    [NumCountedBits];
  count_t invalids[NumCountedBits];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NumCountedBits; b++) begin
        shots[b]    <= '0;
        ones[b]     <= '0;
        invalids[b] <= '0;
      end
    end else begin
      for (int b = 0; b < NumCountedBits; b++) begin
        shots[b] <= count_up(shots[b], clear, delivered[b]);
        ones[b] <= count_up(ones[b], clear, delivered[b] && usable[b] && bit_value[b]);
        invalids[b] <= count_up(invalids[b], clear, delivered[b] && bit_invalid[b]);
      end
    end
  end

  // ===========================================================================
  // Sums per bit
  // ===========================================================================

  // A sum is kept as two halves. The low half takes the shot in its delivery
  // cycle and passes its carry on, and the high half adds it one cycle later.
  // A high half that saturates forces the low half in the same cycle, so a
  // shot of the next cycle on the same bit starts from the saturated value.
  half_t                             sum_low      [NumCountedBits] [NumSums];
  half_t                             sum_high     [NumCountedBits] [NumSums];

  logic         [     NumInputs-1:0] high_pending;
  logic         [ResultBitWidth-1:0] high_bit     [     NumInputs];
  addend_high_t                      high_addend  [     NumInputs] [NumSums];
  logic         [       NumSums-1:0] high_carry   [     NumInputs];

  high_result_t                      high_result  [     NumInputs] [NumSums];
  logic         [       NumSums-1:0] saturate_up  [NumCountedBits];
  logic         [       NumSums-1:0] saturate_down[NumCountedBits];
  half_t                             low_next     [     NumInputs] [NumSums];
  logic         [       NumSums-1:0] carry_next   [     NumInputs];

  // high half
  always_comb begin
    for (int i = 0; i < NumInputs; i++) begin
      for (int q = 0; q < NumSums; q++) begin
        high_result[i][q] =
            add_high(sum_high[counted(high_bit[i])][q], high_addend[i][q], high_carry[i][q]);
      end
    end
    for (int b = 0; b < NumCountedBits; b++) begin
      saturate_up[b]   = '0;
      saturate_down[b] = '0;
      for (int i = 0; i < NumInputs; i++) begin
        if (high_pending[i] && (int'(high_bit[i]) == b)) begin
          for (int q = 0; q < NumSums; q++) begin
            saturate_up[b][q]   = high_result[i][q].up;
            saturate_down[b][q] = high_result[i][q].down;
          end
        end
      end
    end
  end

  // low half, with the base replaced after a clear or a saturation
  always_comb begin
    for (int i = 0; i < NumInputs; i++) begin
      for (int q = 0; q < NumSums; q++) begin
        half_t               addend_low;
        logic  [HalfWidth:0] low_sum;

        addend_low = addend[i][q][HalfWidth-1:0];
        low_sum = {1'b0, sum_low[counted(add_bit[i])][q]} + {1'b0, addend_low};
        if (clear || saturate_down[counted(add_bit[i])][q]) begin
          low_next[i][q]   = addend_low;
          carry_next[i][q] = 1'b0;
        end else if (saturate_up[counted(add_bit[i])][q]) begin
          low_next[i][q]   = addend_low - 1'b1;
          carry_next[i][q] = |addend_low;
        end else begin
          low_next[i][q]   = low_sum[HalfWidth-1:0];
          carry_next[i][q] = low_sum[HalfWidth];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_pending <= '0;
      for (int i = 0; i < NumInputs; i++) begin
        high_bit[i]   <= '0;
        high_carry[i] <= '0;
        for (int q = 0; q < NumSums; q++) begin
          high_addend[i][q] <= '0;
        end
      end
    end else begin
      high_pending <= add;
      for (int i = 0; i < NumInputs; i++) begin
        high_bit[i]   <= add_bit[i];
        high_carry[i] <= carry_next[i];
        for (int q = 0; q < NumSums; q++) begin
          high_addend[i][q] <= addend[i][q][SumWidth-1:HalfWidth];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NumCountedBits; b++) begin
        for (int q = 0; q < NumSums; q++) begin
          sum_low[b][q]  <= '0;
          sum_high[b][q] <= '0;
        end
      end
    end else begin
      for (int b = 0; b < NumCountedBits; b++) begin
        for (int q = 0; q < NumSums; q++) begin
          if (clear) begin
            sum_low[b][q]  <= '0;
            sum_high[b][q] <= '0;
          end else begin
            if (saturate_up[b][q]) begin
              sum_low[b][q] <= '1;
            end else if (saturate_down[b][q]) begin
              sum_low[b][q] <= '0;
            end
            for (int i = 0; i < NumInputs; i++) begin
              if (high_pending[i] && (int'(high_bit[i]) == b)) begin
                sum_high[b][q] <= high_result[i][q].value;
              end
            end
          end
          for (int i = 0; i < NumInputs; i++) begin
            if (add[i] && (int'(add_bit[i]) == b)) begin
              sum_low[b][q] <= low_next[i][q];
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Snapshot
  // ===========================================================================

  // The snapshot holds the counters as they stand in the first cycle of the
  // new SELECT value. The sums are copied with any high half still in flight
  // and completed one cycle later, which is still before the host port can
  // send its next request.
  logic         [ResultBitWidth-1:0] select;
  logic                              snapshot_take;
  logic                              snapshot_settle;
  count_t                            snapshot_shots;
  count_t                            snapshot_ones;
  count_t                            snapshot_invalids;
  half_t                             staged_low        [NumSums];
  half_t                             staged_high       [NumSums];
  addend_high_t                      staged_addend     [NumSums];
  logic         [       NumSums-1:0] staged_carry;
  high_result_t                      settled           [NumSums];
  half_t                             snapshot_low      [NumSums];
  half_t                             snapshot_high     [NumSums];

  // select and capture strobes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select          <= '0;
      snapshot_take   <= 1'b0;
      snapshot_settle <= 1'b0;
    end else begin
      if (select_write) begin
        select <= regs.wdata[ResultBitWidth-1:0];
      end
      snapshot_take   <= select_write;
      snapshot_settle <= snapshot_take;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snapshot_shots    <= '0;
      snapshot_ones     <= '0;
      snapshot_invalids <= '0;
      staged_carry      <= '0;
      for (int q = 0; q < NumSums; q++) begin
        staged_low[q]    <= '0;
        staged_high[q]   <= '0;
        staged_addend[q] <= '0;
      end
    end else if (snapshot_take) begin
      snapshot_shots    <= shots[counted(select)];
      snapshot_ones     <= ones[counted(select)];
      snapshot_invalids <= invalids[counted(select)];
      staged_carry      <= '0;
      for (int q = 0; q < NumSums; q++) begin
        staged_low[q]    <= sum_low[counted(select)][q];
        staged_high[q]   <= sum_high[counted(select)][q];
        staged_addend[q] <= '0;
      end
      for (int i = 0; i < NumInputs; i++) begin
        if (high_pending[i] && (high_bit[i] == select)) begin
          staged_carry <= high_carry[i];
          for (int q = 0; q < NumSums; q++) begin
            staged_addend[q] <= high_addend[i][q];
          end
        end
      end
    end
  end

  // high halves completed
  always_comb begin
    for (int q = 0; q < NumSums; q++) begin
      settled[q] = add_high(staged_high[q], staged_addend[q], staged_carry[q]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NumSums; q++) begin
        snapshot_low[q]  <= '0;
        snapshot_high[q] <= '0;
      end
    end else if (snapshot_settle) begin
      for (int q = 0; q < NumSums; q++) begin
        snapshot_high[q] <= settled[q].value;
        snapshot_low[q]  <= settled[q].up ? '1 : settled[q].down ? '0 : staged_low[q];
      end
    end
  end

  // ===========================================================================
  // Pair correlators
  // ===========================================================================

  logic   [NumCorrelators-1:0] pair_enable;
  logic   [ResultBitWidth-1:0] pair_a         [NumCorrelators];
  logic   [ResultBitWidth-1:0] pair_b         [NumCorrelators];
  logic   [NumCorrelators-1:0] fresh_a;
  logic   [NumCorrelators-1:0] fresh_b;
  logic   [     NumJoints-1:0] joint_increment[NumCorrelators];
  count_t                      joint          [NumCorrelators] [NumJoints];

  // pair settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_enable <= '0;
      for (int c = 0; c < NumCorrelators; c++) begin
        pair_a[c] <= '0;
        pair_b[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumCorrelators; c++) begin
        if (pair_write[c]) begin
          pair_enable[c] <= regs.wdata[PairEnableBit];
          pair_a[c]      <= regs.wdata[PairALsb+:ResultBitWidth];
          pair_b[c]      <= regs.wdata[PairBLsb+:ResultBitWidth];
        end
      end
    end
  end

  // Both sides see the register after this cycle's deliveries, so two
  // deliveries in one cycle and a pair with a equal to b count once.
  for (genvar c = 0; c < NumCorrelators; c++) begin : g_pair
    logic seen_a;
    logic seen_b;
    logic fire;
    logic [JointIdWidth-1:0] joint_index;

    assign seen_a = (fresh_a[c] && !clear) || delivered[pair_a[c]];
    assign seen_b = (fresh_b[c] && !clear) || delivered[pair_b[c]];
    assign fire = pair_enable[c] && seen_a && seen_b && !bit_pending[pair_a[c]] &&
        !bit_pending[pair_b[c]];
    assign joint_index = {bit_value[pair_a[c]], bit_value[pair_b[c]]};
    assign joint_increment[c] = (fire && usable[pair_a[c]] && usable[pair_b[c]]) ?
        NumJoints'(1) << joint_index : '0;

    // A PAIR write starts the pair afresh from the next cycle.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fresh_a[c] <= 1'b0;
        fresh_b[c] <= 1'b0;
      end else begin
        fresh_a[c] <= pair_enable[c] && !pair_write[c] && seen_a && !fire;
        fresh_b[c] <= pair_enable[c] && !pair_write[c] && seen_b && !fire;
      end
    end
  end

  // joint counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCorrelators; c++) begin
        for (int k = 0; k < NumJoints; k++) begin
          joint[c][k] <= '0;
        end
      end
    end else begin
      for (int c = 0; c < NumCorrelators; c++) begin
        for (int k = 0; k < NumJoints; k++) begin
          joint[c][k] <= count_up(joint[c][k], clear || joint_clear[c][k], joint_increment[c][k]);
        end
      end
    end
  end

  // ===========================================================================
  // Read data and response
  // ===========================================================================

  always_comb begin
    read_value = '0;
    case (offset)
      OffsetSelect: read_value[ResultBitWidth-1:0] = select;
      OffsetShots: read_value[CountWidth-1:0] = snapshot_shots;
      OffsetOnes: read_value[CountWidth-1:0] = snapshot_ones;
      OffsetInvalids: read_value[CountWidth-1:0] = snapshot_invalids;
      OffsetSumILow: read_value = snapshot_low[SumI];
      OffsetSumIHigh: read_value = snapshot_high[SumI];
      OffsetSumQLow: read_value = snapshot_low[SumQ];
      OffsetSumQHigh: read_value = snapshot_high[SumQ];
      default: begin
        if (pair_access) begin
          read_value[PairALsb+:ResultBitWidth] = pair_a[pair_id];
          read_value[PairBLsb+:ResultBitWidth] = pair_b[pair_id];
          read_value[PairEnableBit]            = pair_enable[pair_id];
        end else if (joint_access) begin
          read_value[CountWidth-1:0] = joint[joint_pair_id][joint_id];
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack        <= 1'b0;
      regs.error      <= 1'b0;
      regs.error_code <= ERR_NONE;
      regs.rdata      <= '0;
    end else begin
      regs.ack        <= decoded;
      regs.error      <= 1'b0;
      regs.error_code <= ERR_NONE;
      regs.rdata      <= (decoded && !regs.write) ? read_value : '0;
    end
  end

  // The defaults belong to the channels. Window matching is done by the
  // crossbar and WSTRB errors by the host port.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_signals;
  assign unused_signals = ^{outcome.default_value, regs.addr, regs.wstrb};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Functions
  // ===========================================================================

  function automatic counted_id_t counted(logic [ResultBitWidth-1:0] result_bit);
    return result_bit[CountedIdWidth-1:0];
  endfunction

  function automatic count_t count_up(count_t count, logic restart, logic increment);
    if (restart) begin
      return count_t'(increment);
    end
    return (increment && (count != CountMax)) ? count + 1'b1 : count;
  endfunction

  function automatic high_result_t add_high(half_t high, addend_high_t addend_high, logic carry);
    logic [HalfWidth:0] sum;
    high_result_t result;

    sum = {high[HalfWidth-1], high} + (HalfWidth + 1)'($signed(addend_high)) +
        (HalfWidth + 1)'(carry);
    result.up = !sum[HalfWidth] && sum[HalfWidth-1];
    result.down = sum[HalfWidth] && !sum[HalfWidth-1];
    result.value = result.up ? HighMax : result.down ? HighMin : sum[HalfWidth-1:0];
    return result;
  endfunction

endmodule
