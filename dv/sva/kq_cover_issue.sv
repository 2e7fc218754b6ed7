// =============================================================================
// kq_cover_issue.sv : issue, queue, deadline and link cover points
// =============================================================================

module kq_cover_issue
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            issue,
    input opcode_e                         op,
    input cond_mode_e                      cond_mode,
    input logic                            queue_full,
    input logic                            queue_empty,
    input logic                            queue_offered,
    input logic                            running,
    input logic                            word_start,
    input logic                            conditional,
    input logic                            applies,
    input logic                            bit_usable,
    input logic                            cond_late,
    input logic       [ResultBitWidth-1:0] cond_bit,
    input logic       [ NumResultBits-1:0] delivered,
    input logic                            swap_ready,
    input logic                            sync_wait,
    input logic                            sync_edge,
    input logic                            sync_broken,
    input logic                            sync_refused,
    input logic                            sync_due,
    input logic                            line_broken,
    input logic                            link_stop,
    input logic                            stopping
);

  logic                      late_last;
  logic [ResultBitWidth-1:0] late_bit;
  logic                      skipping;
  logic                      swap_ready_last;

  // A skipped conditional waits out its duration until the next word starts.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_last       <= 1'b0;
      skipping        <= 1'b0;
      swap_ready_last <= 1'b0;
    end else begin
      late_last       <= cond_late;
      swap_ready_last <= swap_ready;
      if (word_start) begin
        skipping <= conditional && !applies;
      end else if (!running) begin
        skipping <= 1'b0;
      end
    end
    late_bit <= cond_bit;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Opcode and condition at issue
  // ===========================================================================

  c_sta_always :
  cover property (issue && op == OP_STA && cond_mode == COND_ALWAYS);
  c_sta_if_set :
  cover property (issue && op == OP_STA && cond_mode == COND_IF_SET);
  c_sta_if_clear :
  cover property (issue && op == OP_STA && cond_mode == COND_IF_CLEAR);
  c_sta_illegal :
  cover property (issue && op == OP_STA && cond_mode == COND_ILLEGAL);
  c_stf_always :
  cover property (issue && op == OP_STF && cond_mode == COND_ALWAYS);
  c_stf_if_set :
  cover property (issue && op == OP_STF && cond_mode == COND_IF_SET);
  c_stf_if_clear :
  cover property (issue && op == OP_STF && cond_mode == COND_IF_CLEAR);
  c_stf_illegal :
  cover property (issue && op == OP_STF && cond_mode == COND_ILLEGAL);
  c_stp_always :
  cover property (issue && op == OP_STP && cond_mode == COND_ALWAYS);
  c_stp_if_set :
  cover property (issue && op == OP_STP && cond_mode == COND_IF_SET);
  c_stp_if_clear :
  cover property (issue && op == OP_STP && cond_mode == COND_IF_CLEAR);
  c_stp_illegal :
  cover property (issue && op == OP_STP && cond_mode == COND_ILLEGAL);
  c_stap_always :
  cover property (issue && op == OP_STAP && cond_mode == COND_ALWAYS);
  c_stap_if_set :
  cover property (issue && op == OP_STAP && cond_mode == COND_IF_SET);
  c_stap_if_clear :
  cover property (issue && op == OP_STAP && cond_mode == COND_IF_CLEAR);
  c_stap_illegal :
  cover property (issue && op == OP_STAP && cond_mode == COND_ILLEGAL);
  c_rdo_always :
  cover property (issue && op == OP_RDO && cond_mode == COND_ALWAYS);
  c_wait_always :
  cover property (issue && op == OP_WAIT && cond_mode == COND_ALWAYS);
  c_sync_always :
  cover property (issue && op == OP_SYNC && cond_mode == COND_ALWAYS);
  c_bar_always :
  cover property (issue && op == OP_BAR && cond_mode == COND_ALWAYS);
  c_end_always :
  cover property (issue && op == OP_END && cond_mode == COND_ALWAYS);

  // ===========================================================================
  // Instruction queue
  // ===========================================================================

  c_queue_full :
  cover property (running && queue_full && queue_offered);
  c_queue_empty :
  cover property (running && queue_empty);

  // ===========================================================================
  // Deadline
  // ===========================================================================

  c_result_at_deadline :
  cover property (word_start && conditional && bit_usable && delivered[cond_bit]);
  c_result_after_deadline :
  cover property (late_last && delivered[late_bit]);

  // ===========================================================================
  // Swap
  // ===========================================================================

  c_swap_in_cond_wait :
  cover property (skipping && swap_ready && !swap_ready_last);

  // ===========================================================================
  // Chip link
  // ===========================================================================

  c_sync_broken_waiting :
  cover property (sync_broken);
  c_sync_broken_at_start :
  cover property (sync_refused);
  c_sync_broken_at_timeout :
  cover property (sync_broken && sync_due);
  c_sync_edge_on_broken :
  cover property (sync_wait && sync_edge && line_broken);
  c_link_stop_busy :
  cover property (link_stop && stopping);

endmodule

bind kq_issue kq_cover_issue u_kq_cover_issue (
    .clk          (clk),
    .rst_n        (rst_n),
    .issue        (take && !queue_empty),
    .op           (head.op),
    .cond_mode    (head.cond_mode),
    .queue_full   (queue_full),
    .queue_empty  (queue_empty),
    .queue_offered(instr.valid),
    .running      (state == CH_RUNNING),
    .word_start   (word_start),
    .conditional  (conditional),
    .applies      (applies),
    .bit_usable   (bit_usable),
    .cond_late    (cond_late),
    .cond_bit     (word.cond_bit),
    .delivered    (outcome.delivered),
    .swap_ready   (instr.swap_ready),
    .sync_wait    (sync_wait),
    .sync_edge    (sync_edge),
    .sync_broken  (sync_broken),
    .sync_refused (sync_refused),
    .sync_due     (due),
    .line_broken  (trig.broken[trigger]),
    .link_stop    (start.stop),
    .stopping     (stopping)
);
