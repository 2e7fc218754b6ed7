// =============================================================================
// kq_stats_chk.sv : bound assertions for kq_stats
// =============================================================================

module kq_stats_chk
  import kq_pkg::*;
#(
    parameter int CountWidth = RegDataWidth,
    parameter int NumJoints  = 4
) (
    input logic clk,
    input logic rst_n,

    // register bus and its write strobes
    input logic                      regs_valid,
    input logic                      regs_ack,
    input logic                      regs_error,
    input logic                      clear,
    input logic [NumCorrelators-1:0] pair_write,
    input logic [     NumJoints-1:0] joint_clear[NumCorrelators],

    // counters
    input logic [CountWidth-1:0] shots   [ NumResultBits],
    input logic [CountWidth-1:0] ones    [ NumResultBits],
    input logic [CountWidth-1:0] invalids[ NumResultBits],
    input logic [CountWidth-1:0] joint   [NumCorrelators][NumJoints],

    // sum updates
    input logic [     NumInputs-1:0] add,
    input logic [ResultBitWidth-1:0] add_bit[NumInputs],

    // correlators
    input logic [NumCorrelators-1:0] pair_enable,
    input logic [NumCorrelators-1:0] fresh_a,
    input logic [NumCorrelators-1:0] fresh_b,
    input logic [     NumJoints-1:0] joint_increment[NumCorrelators]
);

  typedef logic [CountWidth-1:0] count_t;

  localparam count_t CountMax = '1;

  logic                        model_valid;
  logic                        clear_last;
  logic                        valid_last;
  logic   [NumCorrelators-1:0] pair_write_last;
  logic   [     NumJoints-1:0] joint_clear_last[NumCorrelators];
  count_t                      shots_last      [ NumResultBits];
  count_t                      ones_last       [ NumResultBits];
  count_t                      invalids_last   [ NumResultBits];
  count_t                      joint_last      [NumCorrelators] [NumJoints];
  logic   [NumCorrelators-1:0] fresh_a_last;
  logic   [NumCorrelators-1:0] fresh_b_last;

  always_ff @(posedge clk) begin
    model_valid     <= rst_n;
    clear_last      <= clear;
    valid_last      <= regs_valid;
    pair_write_last <= pair_write;
    fresh_a_last    <= fresh_a;
    fresh_b_last    <= fresh_b;
    for (int b = 0; b < NumResultBits; b++) begin
      shots_last[b]    <= shots[b];
      ones_last[b]     <= ones[b];
      invalids_last[b] <= invalids[b];
    end
    for (int c = 0; c < NumCorrelators; c++) begin
      joint_clear_last[c] <= joint_clear[c];
      for (int k = 0; k < NumJoints; k++) begin
        joint_last[c][k] <= joint[c][k];
      end
    end
  end

  // ===========================================================================
  // Violation masks
  // ===========================================================================

  logic [ NumResultBits-1:0] bit_fell;
  logic [ NumResultBits-1:0] bit_overcount;
  logic [NumCorrelators-1:0] joint_fell;
  logic [NumCorrelators-1:0] flags_apart;
  logic [NumCorrelators-1:0] flags_disabled;
  logic [NumCorrelators-1:0] joint_many;
  logic                      sum_twice;

  always_comb begin
    for (int b = 0; b < NumResultBits; b++) begin
      bit_fell[b] = !clear_last && ((shots[b] < shots_last[b]) || (ones[b] < ones_last[b]) ||
          (invalids[b] < invalids_last[b]));
      bit_overcount[b] = (shots[b] != CountMax) &&
          ((CountWidth + 1)'(ones[b]) + (CountWidth + 1)'(invalids[b]) >
           (CountWidth + 1)'(shots[b]));
    end
    for (int c = 0; c < NumCorrelators; c++) begin
      joint_fell[c] = 1'b0;
      for (int k = 0; k < NumJoints; k++) begin
        if (!clear_last && !joint_clear_last[c][k] && (joint[c][k] < joint_last[c][k])) begin
          joint_fell[c] = 1'b1;
        end
      end
      flags_apart[c] = !clear_last && !pair_write_last[c] &&
          ((fresh_a_last[c] && !fresh_a[c] && fresh_b[c]) ||
           (fresh_b_last[c] && !fresh_b[c] && fresh_a[c]));
      flags_disabled[c] = !pair_enable[c] && (fresh_a[c] || fresh_b[c]);
      joint_many[c] = !$onehot0(joint_increment[c]);
    end
    sum_twice = 1'b0;
    for (int i = 0; i < NumInputs; i++) begin
      for (int j = 0; j < i; j++) begin
        if (add[i] && add[j] && (add_bit[i] == add_bit[j])) begin
          sum_twice = 1'b1;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Register bus
  // ===========================================================================

  a_ack_after_request :
  assert property (model_valid && regs_ack |-> valid_last)
  else $error("kq_stats_chk: ack without a request in the cycle before");

  a_no_error :
  assert property (!regs_error)
  else $error("kq_stats_chk: error response from a window without locks");

  // ===========================================================================
  // Counters
  // ===========================================================================

  a_counts_rise :
  assert property (model_valid |-> bit_fell == '0)
  else $error("kq_stats_chk: SHOTS, ONES or INVALIDS fell without CLEAR on bits %h", bit_fell);

  a_counts_within_shots :
  assert property (bit_overcount == '0)
  else $error("kq_stats_chk: ONES plus INVALIDS above SHOTS on bits %h", bit_overcount);

  a_joint_rise :
  assert property (model_valid |-> joint_fell == '0)
  else $error("kq_stats_chk: joint count fell without a clear in correlators %b", joint_fell);

  a_sum_once :
  assert property (!sum_twice)
  else $error("kq_stats_chk: two sum updates on one bit in a cycle");

  // ===========================================================================
  // Correlators
  // ===========================================================================

  a_flags_together :
  assert property (model_valid |-> flags_apart == '0)
  else $error("kq_stats_chk: fresh flags cleared apart in correlators %b", flags_apart);

  a_flags_enabled :
  assert property (flags_disabled == '0)
  else $error("kq_stats_chk: fresh flags set in disabled correlators %b", flags_disabled);

  a_one_joint :
  assert property (joint_many == '0)
  else $error("kq_stats_chk: several joint counts in one cycle in correlators %b", joint_many);

endmodule

bind kq_stats kq_stats_chk #(
    .CountWidth(CountWidth),
    .NumJoints (NumJoints)
) u_kq_stats_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .regs_valid     (regs.valid),
    .regs_ack       (regs.ack),
    .regs_error     (regs.error),
    .clear          (clear),
    .pair_write     (pair_write),
    .joint_clear    (joint_clear),
    .shots          (shots),
    .ones           (ones),
    .invalids       (invalids),
    .joint          (joint),
    .add            (add),
    .add_bit        (add_bit),
    .pair_enable    (pair_enable),
    .fresh_a        (fresh_a),
    .fresh_b        (fresh_b),
    .joint_increment(joint_increment)
);
