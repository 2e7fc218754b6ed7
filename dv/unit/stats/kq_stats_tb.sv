// =============================================================================
// kq_stats_tb.sv : record-driven testbench of kq_stats
// =============================================================================

module kq_stats_tb;
  import kq_pkg::*;

  parameter int NarrowWidth = 8;

  localparam int NumWidths = 2;
  localparam int RecordBytes = 72;
  localparam int RecordPad = 15;
  localparam int MaxReports = 10;

  typedef struct packed {
    logic                      valid;
    logic [ResultBitWidth-1:0] result_bit;
    logic                      value;
    logic                      invalid;
    logic [TagWidth-1:0]       tag;
    logic [SumWidth-1:0]       sum_i;
    logic [SumWidth-1:0]       sum_q;
  } result_t;

  typedef struct packed {
    logic                      start;
    logic [ResultBitWidth-1:0] result_bit;
    logic [TagWidth-1:0]       tag;
  } window_t;

  typedef struct packed {
    logic                     rst_n;
    logic [NumResultBits-1:0] view_valid;
    logic [NumResultBits-1:0] view_value;
    logic [NumResultBits-1:0] view_invalid;
    logic [NumResultBits-1:0] view_pending;
    logic [NumResultBits-1:0] view_delivered;
    logic [NumResultBits-1:0] view_default;
    result_t [NumInputs-1:0]  results;
    window_t [NumInputs-1:0]  windows;
    logic                     req_valid;
    logic                     req_write;
    logic [RegAddrWidth-1:0]  req_addr;
    logic [RegDataWidth-1:0]  req_wdata;
  } stimulus_t;

  // Index 0 holds the full-width counters, index 1 the narrow ones.
  typedef struct packed {
    logic                                   check;
    logic                                   ack;
    logic [NumWidths-1:0][RegDataWidth-1:0] rdata;
    logic [RegAddrWidth-1:0]                answered;
  } response_t;

  // Field order and widths must match the packing in stats_bench.py.
  typedef struct packed {
    stimulus_t            stimulus;
    response_t            response;
    logic [RecordPad-1:0] pad;
  } record_t;

  logic                                               clk;
  logic                                               rst_n;

  logic                                               reg_valid;
  logic                                               reg_write;
  logic      [  RegAddrWidth-1:0]                     reg_addr;
  logic      [  RegDataWidth-1:0]                     reg_wdata;
  logic      [RegDataWidth/8-1:0]                     reg_wstrb;
  logic      [     NumWidths-1:0]                     reg_ack;
  logic      [     NumWidths-1:0]                     reg_error;
  err_code_e                                          reg_error_code [NumWidths];
  logic      [     NumWidths-1:0][  RegDataWidth-1:0] reg_rdata;

  logic      [ NumResultBits-1:0]                     view_valid;
  logic      [ NumResultBits-1:0]                     view_value;
  logic      [ NumResultBits-1:0]                     view_invalid;
  logic      [ NumResultBits-1:0]                     view_pending;
  logic      [ NumResultBits-1:0]                     view_default;
  logic      [ NumResultBits-1:0]                     view_delivered;

  logic      [     NumInputs-1:0]                     window_start;
  logic      [     NumInputs-1:0][ResultBitWidth-1:0] window_bit;
  logic      [     NumInputs-1:0][      TagWidth-1:0] window_tag;
  logic      [     NumInputs-1:0]                     result_valid;
  logic      [     NumInputs-1:0][ResultBitWidth-1:0] result_bit;
  logic      [     NumInputs-1:0]                     result_value;
  logic      [     NumInputs-1:0]                     result_invalid;
  logic      [     NumInputs-1:0][      TagWidth-1:0] result_tag;
  logic      [     NumInputs-1:0][      SumWidth-1:0] result_sum_i;
  logic      [     NumInputs-1:0][      SumWidth-1:0] result_sum_q;

  // Both widths see the same records, each answering from its own column.
  for (genvar w = 0; w < NumWidths; w++) begin : g_width
    kq_stats_wrap #(
        .CountWidth(w == 0 ? RegDataWidth : NarrowWidth)
    ) u_wrap (
        .clk           (clk),
        .rst_n         (rst_n),
        .reg_valid     (reg_valid),
        .reg_write     (reg_write),
        .reg_addr      (reg_addr),
        .reg_wdata     (reg_wdata),
        .reg_wstrb     (reg_wstrb),
        .reg_ack       (reg_ack[w]),
        .reg_error     (reg_error[w]),
        .reg_error_code(reg_error_code[w]),
        .reg_rdata     (reg_rdata[w]),
        .view_valid    (view_valid),
        .view_value    (view_value),
        .view_invalid  (view_invalid),
        .view_pending  (view_pending),
        .view_default  (view_default),
        .view_delivered(view_delivered),
        .window_start  (window_start),
        .window_bit    (window_bit),
        .window_tag    (window_tag),
        .result_valid  (result_valid),
        .result_bit    (result_bit),
        .result_value  (result_value),
        .result_invalid(result_invalid),
        .result_tag    (result_tag),
        .result_sum_i  (result_sum_i),
        .result_sum_q  (result_sum_q)
    );
  end

  // ===========================================================================
  // Clock
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Record replay
  // ===========================================================================

  task automatic apply(stimulus_t stimulus);
    rst_n          = stimulus.rst_n;
    view_valid     = stimulus.view_valid;
    view_value     = stimulus.view_value;
    view_invalid   = stimulus.view_invalid;
    view_pending   = stimulus.view_pending;
    view_delivered = stimulus.view_delivered;
    view_default   = stimulus.view_default;
    for (int i = 0; i < NumInputs; i++) begin
      window_start[i]   = stimulus.windows[i].start;
      window_bit[i]     = stimulus.windows[i].result_bit;
      window_tag[i]     = stimulus.windows[i].tag;
      result_valid[i]   = stimulus.results[i].valid;
      result_bit[i]     = stimulus.results[i].result_bit;
      result_value[i]   = stimulus.results[i].value;
      result_invalid[i] = stimulus.results[i].invalid;
      result_tag[i]     = stimulus.results[i].tag;
      result_sum_i[i]   = stimulus.results[i].sum_i;
      result_sum_q[i]   = stimulus.results[i].sum_q;
    end
    reg_valid = stimulus.req_valid;
    reg_write = stimulus.req_write;
    reg_addr  = stimulus.req_addr;
    reg_wdata = stimulus.req_wdata;
  endtask

  initial begin
    string                           path;
    int                              fd;
    int                              count;
    int                              cycles;
    int                              checks;
    int                              reads;
    int                              errors;
    logic      [$bits(record_t)-1:0] raw;
    record_t                         record;
    response_t                       response;

    if ($bits(record_t) != 8 * RecordBytes) begin
      $display("FAIL kq_stats_tb: record of %0d bits, expected %0d", $bits(record_t),
               8 * RecordBytes);
      $fatal(1);
    end

    reg_wstrb = '1;
    apply(stimulus_t'(0));

    if (!$value$plusargs("stim=%s", path)) begin
      $display("FAIL kq_stats_tb: no +stim file given");
      $fatal(1);
    end
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      $display("FAIL kq_stats_tb: cannot open %s", path);
      $fatal(1);
    end

    cycles = 0;
    checks = 0;
    reads  = 0;
    errors = 0;
    forever begin
      @(negedge clk);
      count = $fread(raw, fd);
      if (count == 0) break;
      record = record_t'(raw);
      if (count != RecordBytes || record.pad != '0) begin
        $display("FAIL kq_stats_tb: record %0d is short or out of step", cycles);
        $fatal(1);
      end
      apply(record.stimulus);
      response = record.response;

      // Response to the request of the cycle before
      if (response.check) begin
        checks++;
        reads += int'(response.ack);
        for (int w = 0; w < NumWidths; w++) begin
          if (reg_ack[w] !== response.ack || reg_rdata[w] !== response.rdata[w] ||
              reg_error[w] !== 1'b0 || reg_error_code[w] !== ERR_NONE) begin
            errors++;
            if (errors <= MaxReports) begin
              $display("FAIL cycle %0d width %0d: address %h ack %b error %b rdata %h, %s %b %s %h",
                       cycles, w == 0 ? RegDataWidth : NarrowWidth, response.answered, reg_ack[w],
                       reg_error[w], reg_rdata[w], "expected ack", response.ack, "error 0 rdata",
                       response.rdata[w]);
            end
          end
        end
      end
      cycles++;
    end
    $fclose(fd);

    if (errors == 0 && reads > 0) begin
      $display("PASS kq_stats_tb: %0d cycles, %0d checks, %0d responses at widths %0d and %0d",
               cycles, checks, reads, RegDataWidth, NarrowWidth);
      $finish;
    end else begin
      $display("FAIL kq_stats_tb: %0d mismatches in %0d checks, %0d responses", errors, checks,
               reads);
      $fatal(1);
    end
  end

endmodule
