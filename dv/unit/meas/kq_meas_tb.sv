// =============================================================================
// kq_meas_tb.sv : directed and random test of kq_meas
// =============================================================================

module kq_meas_tb;
  import kq_pkg::*;
  import kq_meas_ref_pkg::*;

  localparam int ResultDelay = LResult - LDeliver;
  localparam int ResetCycles = 3;
  localparam int ResetsPerMillion = 200;
  localparam int MaxReports = 10;
  localparam int MaxWindow = 12;
  localparam int TagCount = 1 << TagWidth;

  typedef logic [$clog2(NumChannels)-1:0] channel_t;
  typedef logic [ResultBitWidth-1:0] bit_t;
  typedef logic [$clog2(NumInputs)-1:0] input_t;

  localparam logic [7:0] OffsetDefault = 8'h00;
  localparam logic [7:0] OffsetValid = 8'h04;
  localparam logic [7:0] OffsetValue = 8'h08;
  localparam logic [7:0] OffsetInvalid = 8'h0c;
  localparam logic [7:0] OffsetPending = 8'h10;
  localparam logic [7:0] OffsetStale = 8'h14;
  localparam logic [7:0] OffsetRejected = 8'h18;
  localparam logic [7:0] OffsetUnused = 8'h1c;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  kq_reg_if regs ();
  kq_rdo_if rdo[NumChannels] ();
  kq_window_if windows[NumInputs] ();
  kq_result_if results[NumInputs] ();
  kq_outcome_if outcome ();
  kq_err_if err ();

  kq_meas u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .regs   (regs),
      .rdo    (rdo),
      .windows(windows),
      .results(results),
      .outcome(outcome),
      .err    (err)
  );

  // ===========================================================================
  // Unit inputs, driven on the falling edge
  // ===========================================================================

  logic [   NumChannels-1:0] announce;
  logic [   NumChannels-1:0] announce_last;
  logic [   NumChannels-1:0] input_sel;
  logic [ResultBitWidth-1:0] request_bit    [NumChannels];
  logic [  DiscSetWidth-1:0] request_disc   [NumChannels];
  logic [   WindowWidth-1:0] request_window [NumChannels];

  logic [     NumInputs-1:0] busy_next;
  logic [     NumInputs-1:0] update_mode;
  logic [     NumInputs-1:0] in_reset;
  logic [     NumInputs-1:0] result_valid;
  logic [ResultBitWidth-1:0] result_bit     [  NumInputs];
  logic [     NumInputs-1:0] result_value;
  logic [     NumInputs-1:0] result_invalid;
  logic [      TagWidth-1:0] result_tag     [  NumInputs];
  logic [      SumWidth-1:0] result_sum_i   [  NumInputs];
  logic [      SumWidth-1:0] result_sum_q   [  NumInputs];

  logic                      reg_valid;
  logic                      reg_write;
  logic [  RegAddrWidth-1:0] reg_addr;
  logic [  RegDataWidth-1:0] reg_wdata;

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    assign rdo[c].announce   = announce[c];
    assign rdo[c].input_sel  = input_sel[c];
    assign rdo[c].result_bit = request_bit[c];
    assign rdo[c].disc_set   = request_disc[c];
    assign rdo[c].window     = request_window[c];
    assign rdo[c].start      = announce_last[c];
  end

  logic [     NumInputs-1:0] window_start;
  logic [ResultBitWidth-1:0] window_bit   [NumInputs];
  logic [  DiscSetWidth-1:0] window_disc  [NumInputs];
  logic [   WindowWidth-1:0] window_length[NumInputs];
  logic [      TagWidth-1:0] window_tag   [NumInputs];

  for (genvar i = 0; i < NumInputs; i++) begin : g_input
    assign window_start[i]        = windows[i].start;
    assign window_bit[i]          = windows[i].result_bit;
    assign window_disc[i]         = windows[i].disc_set;
    assign window_length[i]       = windows[i].window;
    assign window_tag[i]          = windows[i].tag;
    assign windows[i].busy_next   = busy_next[i];
    assign windows[i].update_mode = update_mode[i];
    assign windows[i].in_reset    = in_reset[i];
    assign results[i].valid       = result_valid[i];
    assign results[i].result_bit  = result_bit[i];
    assign results[i].value       = result_value[i];
    assign results[i].invalid     = result_invalid[i];
    assign results[i].tag         = result_tag[i];
    assign results[i].sum_i       = result_sum_i[i];
    assign results[i].sum_q       = result_sum_q[i];
  end

  assign regs.valid = reg_valid;
  assign regs.write = reg_write;
  assign regs.addr  = reg_addr;
  assign regs.wdata = reg_wdata;
  assign regs.wstrb = '1;

  // ===========================================================================
  // Clock
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Reference compare
  // ===========================================================================

  // Every cycle out of reset is compared at its closing edge, before the
  // registers move, and the outputs are kept for the directed cases.
  meas_model model;
  meas_out_t observed;
  int        observed_cycle;

  function automatic meas_in_t unit_inputs();
    meas_in_t in;
    in.announce    = announce;
    in.input_sel   = input_sel;
    in.busy_next   = busy_next;
    in.update_mode = update_mode;
    in.in_reset    = in_reset;
    for (int c = 0; c < NumChannels; c++) begin
      in.request_bit[c]    = request_bit[c];
      in.request_disc[c]   = request_disc[c];
      in.request_window[c] = request_window[c];
    end
    in.result_valid   = result_valid;
    in.result_value   = result_value;
    in.result_invalid = result_invalid;
    for (int i = 0; i < NumInputs; i++) begin
      in.result_bit[i] = result_bit[i];
      in.result_tag[i] = result_tag[i];
    end
    in.reg_valid = reg_valid;
    in.reg_write = reg_write;
    in.reg_addr  = reg_addr;
    in.reg_wdata = reg_wdata;
    return in;
  endfunction

  function automatic meas_out_t unit_outputs();
    meas_out_t out;
    out.start = window_start;
    for (int i = 0; i < NumInputs; i++) begin
      out.start_bit[i]    = window_bit[i];
      out.start_disc[i]   = window_disc[i];
      out.start_window[i] = window_length[i];
      out.start_tag[i]    = window_tag[i];
    end
    out.valid         = outcome.valid;
    out.value         = outcome.value;
    out.invalid       = outcome.invalid;
    out.pending       = outcome.pending;
    out.delivered     = outcome.delivered;
    out.default_value = outcome.default_value;
    out.err_valid     = err.valid;
    out.err_code      = err.code;
    out.err_detail    = err.detail;
    out.ack           = regs.ack;
    out.error         = regs.error;
    out.error_code    = regs.error_code;
    out.rdata         = regs.rdata;
    return out;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= MaxReports) $display("FAIL cycle %0d: %s", cycle, message);
  endtask

  function automatic string window_text(meas_out_t out, input_t i);
    return $sformatf(
        "bit %0d set %0d length %0d tag %0d",
        out.start_bit[i],
        out.start_disc[i],
        out.start_window[i],
        out.start_tag[i]
    );
  endfunction

  function automatic string view_text(meas_out_t out);
    return $sformatf(
        "valid %h value %h invalid %h pending %h delivered %h default %h",
        out.valid,
        out.value,
        out.invalid,
        out.pending,
        out.delivered,
        out.default_value
    );
  endfunction

  function automatic string log_text(meas_out_t out);
    return $sformatf("valid %b code %h detail %0d", out.err_valid, out.err_code, out.err_detail);
  endfunction

  function automatic string response_text(meas_out_t out);
    return $sformatf("ack %b error %b rdata %h", out.ack, out.error, out.rdata);
  endfunction

  task automatic compare(meas_out_t expected, meas_out_t seen);
    string seen_text;
    string expected_text;

    if (seen.start !== expected.start) begin
      fail($sformatf("window starts %b, expected %b", seen.start, expected.start));
    end
    for (int i = 0; i < NumInputs; i++) begin
      seen_text     = window_text(seen, input_t'(i));
      expected_text = window_text(expected, input_t'(i));
      if (seen.start[i] && expected.start[i] && seen_text != expected_text) begin
        fail($sformatf("input %0d window %s, expected %s", i, seen_text, expected_text));
      end
    end

    seen_text     = view_text(seen);
    expected_text = view_text(expected);
    if (seen_text != expected_text) begin
      fail({"view ", seen_text});
      fail({"expected ", expected_text});
    end

    seen_text     = log_text(seen);
    expected_text = log_text(expected);
    if (seen.err_valid !== expected.err_valid ||
        (expected.err_valid && seen_text != expected_text)) begin
      fail({"log ", seen_text, ", expected ", expected_text});
    end

    seen_text     = response_text(seen);
    expected_text = response_text(expected);
    if (seen.ack !== expected.ack || seen.error !== 1'b0 ||
        (expected.ack && (seen.rdata !== expected.rdata || seen.error_code !== ERR_NONE))) begin
      fail({"register ", seen_text, ", expected ", expected_text});
    end
  endtask

  always @(posedge clk) begin
    meas_out_t expected;

    observed       <= unit_outputs();
    observed_cycle <= cycle;
    if (!rst_n) begin
      model.reset();
    end else begin
      expected = model.step(unit_inputs());
      compare(expected, unit_outputs());
    end
    cycle         <= cycle + 1;
    announce_last <= rst_n ? announce : '0;
  end

  // ===========================================================================
  // Readout model
  // ===========================================================================

  // Each accepted window keeps its input busy to its last cycle W and returns
  // one result ResultDelay cycles later, in window order.
  typedef struct {
    int                        due;
    logic [ResultBitWidth-1:0] bit_index;
    logic [TagWidth-1:0]       tag;
  } shot_t;

  shot_t shots         [NumInputs] [$];
  int    busy_until    [NumInputs];
  int    ro_delay      [NumInputs];
  bit    use_forced;
  logic  forced_value  [NumInputs];
  logic  forced_invalid[NumInputs];

  task automatic drive_readout();
    for (int i = 0; i < NumInputs; i++) begin
      if (!rst_n) begin
        shots[i].delete();
        busy_until[i] = -1;
      end else if (window_start[i]) begin
        busy_until[i] = cycle + ro_delay[i] + int'(window_length[i]) - 1;
        shots[i].push_back('{due: busy_until[i] + ResultDelay, bit_index: window_bit[i],
                           tag: window_tag[i]});
      end
      busy_next[i]      = busy_until[i] >= cycle + 1;
      result_valid[i]   = 1'b0;
      result_bit[i]     = ResultBitWidth'($urandom);
      result_value[i]   = 1'($urandom);
      result_invalid[i] = 1'($urandom);
      result_tag[i]     = TagWidth'($urandom);
      result_sum_i[i]   = SumWidth'({$urandom, $urandom});
      result_sum_q[i]   = SumWidth'({$urandom, $urandom});
      if (shots[i].size() != 0 && shots[i][0].due == cycle) begin
        shot_t shot;
        shot = shots[i].pop_front();
        result_valid[i] = 1'b1;
        result_bit[i] = shot.bit_index;
        result_tag[i] = shot.tag;
        result_invalid[i] = use_forced ? forced_invalid[i] : ($urandom_range(7) == 0);
        result_value[i] = use_forced ?
            forced_value[i] : (!result_invalid[i] && $urandom_range(1) == 1);
      end
    end
  endtask

  // ===========================================================================
  // Cycle control and requests
  // ===========================================================================

  task automatic clear_requests();
    announce  = '0;
    reg_valid = 1'b0;
    reg_write = 1'b0;
    reg_addr  = RegAddrWidth'($urandom);
    reg_wdata = $urandom;
    for (int c = 0; c < NumChannels; c++) begin
      input_sel[c]      = 1'($urandom);
      request_bit[c]    = ResultBitWidth'($urandom);
      request_disc[c]   = DiscSetWidth'($urandom);
      request_window[c] = $urandom;
    end
  endtask

  // Moves to the next cycle with no request, and returns with the outputs of
  // the cycle just closed in observed.
  task automatic next_cycle();
    @(negedge clk);
    clear_requests();
    drive_readout();
  endtask

  task automatic observe(int target);
    while (observed_cycle < target) next_cycle();
    if (observed_cycle != target) fail($sformatf("cycle %0d already passed", target));
  endtask

  task automatic request(channel_t channel, logic input_index, bit_t bit_index,
                         logic [WindowWidth-1:0] length);
    announce[channel]       = 1'b1;
    input_sel[channel]      = input_index;
    request_bit[channel]    = bit_index;
    request_disc[channel]   = DiscSetWidth'(channel);
    request_window[channel] = length;
  endtask

  task automatic force_results(logic value, logic invalid);
    use_forced = 1'b1;
    for (int i = 0; i < NumInputs; i++) begin
      forced_value[i]   = value;
      forced_invalid[i] = invalid;
    end
  endtask

  // Request in this cycle, response in the next one
  task automatic register_access(logic write, logic [7:0] offset, logic [31:0] data);
    int asked;
    asked     = cycle;
    reg_valid = 1'b1;
    reg_write = write;
    reg_addr  = RegMeasBase | 16'(offset);
    reg_wdata = data;
    observe(asked + 1);
    if (observed.ack !== 1'b1 || observed.error !== 1'b0) begin
      fail($sformatf("register %h: ack %b error %b", offset, observed.ack, observed.error));
    end
  endtask

  task automatic register_read(logic [7:0] offset, output logic [31:0] data);
    register_access(1'b0, offset, '0);
    data = observed.rdata;
  endtask

  task automatic expect_read(logic [7:0] offset, logic [31:0] value);
    logic [31:0] data;
    register_read(offset, data);
    if (data !== value) fail($sformatf("register %h reads %h, expected %h", offset, data, value));
  endtask

  task automatic expect_bit(string label, int bit_index, logic pending, logic valid, logic value,
                            logic invalid, logic delivered);
    if (observed.pending[bit_index] !== pending || observed.valid[bit_index] !== valid ||
        observed.value[bit_index] !== value || observed.invalid[bit_index] !== invalid ||
        observed.delivered[bit_index] !== delivered) begin
      fail($sformatf(
           "%s: bit %0d pending %b valid %b value %b invalid %b delivered %b",
           label,
           bit_index,
           observed.pending[bit_index],
           observed.valid[bit_index],
           observed.value[bit_index],
           observed.invalid[bit_index],
           observed.delivered[bit_index]
           ));
    end
  endtask

  task automatic expect_log(string label, logic valid, err_code_e code,
                            logic [ErrDetailWidth-1:0] detail);
    if (observed.err_valid !== valid ||
        (valid && (observed.err_code !== code || observed.err_detail !== detail))) begin
      fail($sformatf(
           "%s: log valid %b code %s detail %0d",
           label,
           observed.err_valid,
           observed.err_code.name(),
           observed.err_detail
           ));
    end
  endtask

  task automatic expect_start(string label, logic [NumInputs-1:0] start, logic input_index,
                              bit_t bit_index, logic [TagWidth-1:0] tag);
    if (observed.start !== start || observed.start_bit[input_index] !== bit_index ||
        observed.start_tag[input_index] !== tag) begin
      fail($sformatf(
           "%s: starts %b, input %0d bit %0d tag %0d",
           label,
           observed.start,
           input_index,
           observed.start_bit[input_index],
           observed.start_tag[input_index]
           ));
    end
  endtask

  task automatic reset_unit();
    rst_n = 1'b0;
    clear_requests();
    update_mode = '0;
    in_reset    = '0;
    use_forced  = 1'b0;
    for (int i = 0; i < NumInputs; i++) begin
      ro_delay[i] = MinRoDelay;
    end
    repeat (ResetCycles) next_cycle();
    rst_n = 1'b1;
    next_cycle();
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  task automatic case_basic();
    int announced;
    int last;

    force_results(1'b1, 1'b0);
    announced = cycle;
    request(0, 0, 3, 2);
    observe(announced);
    expect_bit("pending in the announce view", 3, 1, 0, 0, 0, 0);
    observe(announced + 1);
    expect_start("basic start", 2'b01, 0, 3, 1);
    if (observed.start_window[0] !== 32'd2) fail("basic: window length");

    last = announced + 1 + MinRoDelay + 2 - 1;
    observe(last + LResult - 2);
    expect_bit("before delivery", 3, 1, 0, 0, 0, 0);
    observe(last + LResult - 1);
    expect_bit("delivery", 3, 0, 1, 1, 0, 1);
    observe(last + LResult);
    expect_bit("after delivery", 3, 0, 1, 1, 0, 0);

    expect_read(OffsetValid, 32'h8);
    expect_read(OffsetValue, 32'h8);
    expect_read(OffsetInvalid, 32'h0);
    expect_read(OffsetPending, 32'h0);
    use_forced = 1'b0;
  endtask

  task automatic case_input_collision();
    int          announced;
    logic [31:0] rejected_before;
    logic [31:0] rejected_after;

    register_read(OffsetRejected, rejected_before);
    announced = cycle;
    request(2, 1, 10, 3);
    request(5, 1, 11, 3);
    observe(announced);
    expect_bit("input collision owner", 10, 1, 0, 0, 0, 0);
    expect_bit("input collision loser", 11, 1, 0, 0, 0, 0);
    observe(announced + 1);
    expect_start("input collision start", 2'b10, 1, 10, 1);
    observe(announced + 2);
    expect_log("input collision log", 1'b1, ERR_RDO_COLLISION, 11);
    expect_bit("input collision delivery", 11, 0, 1, 0, 1, 1);
    expect_bit("input collision owner pending", 10, 1, 0, 0, 0, 0);
    register_read(OffsetRejected, rejected_after);
    if (rejected_after != rejected_before + 1) begin
      fail($sformatf("REJECTED went from %0d to %0d", rejected_before, rejected_after));
    end
    observe(announced + 40);
  endtask

  task automatic case_bit_collision();
    int announced;

    force_results(1'b0, 1'b1);
    announced = cycle;
    request(1, 0, 7, 1);
    request(4, 1, 7, 1);
    observe(announced + 1);
    expect_start("bit collision start", 2'b01, 0, 7, 1);
    observe(announced + 2);
    expect_log("bit collision log", 1'b1, ERR_RDO_COLLISION, 7);
    expect_bit("bit collision writes nothing", 7, 1, 0, 0, 0, 0);
    observe(announced + 1 + MinRoDelay + LResult - 1);
    expect_bit("bit collision owner delivery", 7, 0, 1, 0, 1, 1);
    use_forced = 1'b0;
    observe(announced + 40);
  endtask

  task automatic case_busy_and_modes();
    int announced;

    request(0, 0, 1, 8);
    next_cycle();
    announced = cycle;
    request(3, 0, 2, 8);
    observe(announced + 1);
    if (observed.start !== 2'b00) fail("busy: second window started");
    observe(announced + 2);
    expect_log("busy log", 1'b1, ERR_RDO_BUSY, 2);
    expect_bit("busy delivery", 2, 0, 1, 0, 1, 1);
    observe(announced + 40);

    // Two rejections in one cycle log the lower channel only.
    announced = cycle;
    update_mode[1] = 1'b1;
    in_reset[0]    = 1'b1;
    request(7, 0, 21, 1);
    request(6, 1, 20, 1);
    next_cycle();
    update_mode = '0;
    in_reset    = '0;
    observe(announced + 2);
    expect_log("update mode log", 1'b1, ERR_RDO_UPDATE_MODE, 20);
    expect_bit("update mode delivery", 20, 0, 1, 0, 1, 1);
    expect_bit("readout reset delivery", 21, 0, 1, 0, 1, 1);
    observe(announced + 3);
    expect_log("second rejection not logged", 1'b0, ERR_NONE, 0);
    observe(announced + 10);
  endtask

  task automatic case_stale();
    int announced;
    int last;

    register_access(1'b1, OffsetStale, '0);
    announced = cycle;
    request(0, 0, 9, 6);
    last = announced + 1 + MinRoDelay + 6 - 1;
    observe(announced + 2);
    request(1, 1, 9, 1);
    observe(last + ResultDelay - 1);
    if (!result_valid[0] || result_bit[0] != 5'd9) fail("stale: result not presented");
    observe(last + ResultDelay + 1);
    expect_log("stale log", 1'b1, ERR_STALE_RESULT, 9);
    if (observed.delivered[9]) fail("stale: result delivered");
    expect_read(OffsetStale, 32'd1);
    observe(last + 30);
  endtask

  task automatic first_window(bit_t bit_index, output int written);
    written = cycle + 1 + MinRoDelay + 2 - 1 + ResultDelay;
    request(0, 0, bit_index, 2);
  endtask

  // A later RDO that owns the bit by the delivery cycle drops the result.
  task automatic case_owner_near_delivery();
    int written;

    force_results(1'b1, 1'b0);

    // owner from the cycle after the write
    first_window(12, written);
    observe(written - 1);
    request(3, 1, 12, 2);
    observe(written + 1);
    expect_bit("owner after the write", 12, 1, 0, 0, 0, 0);
    expect_log("owner after the write", 1'b1, ERR_STALE_RESULT, 12);
    observe(written + 30);

    // owner from the delivery cycle
    first_window(13, written);
    observe(written);
    request(3, 1, 13, 2);
    observe(written + 1);
    expect_bit("owner in the delivery cycle", 13, 1, 0, 0, 0, 0);
    observe(written + 2);
    expect_log("owner in the delivery cycle", 1'b1, ERR_STALE_RESULT, 13);
    observe(written + 30);

    // owner one cycle later
    first_window(15, written);
    observe(written + 1);
    expect_bit("owner after the delivery", 15, 0, 1, 1, 0, 1);
    request(3, 1, 15, 2);
    observe(written + 2);
    expect_bit("new owner after the delivery", 15, 1, 1, 1, 0, 0);
    expect_log("new owner after the delivery", 1'b0, ERR_NONE, 0);
    use_forced = 1'b0;
    observe(written + 30);
  endtask

  // A result whose bit saw TagCount more RDOs is current again by its tag.
  // When the last of them is refused in the result's own cycle, the
  // refusal's invalid write wins and the result counts as stale.
  task automatic case_tag_wrap();
    int          announced;
    int          last;
    logic [31:0] stale_before;

    force_results(1'b1, 1'b0);
    register_read(OffsetStale, stale_before);
    announced = cycle;
    request(0, 0, 16, 10);
    last = announced + 1 + MinRoDelay + 10 - 1;
    in_reset[1] = 1'b1;
    for (int k = 1; k < TagCount; k++) begin
      observe(announced + k - 1);
      request(1, 1, 16, 1);
    end
    observe(last + ResultDelay - 2);
    request(1, 1, 16, 1);
    observe(last + ResultDelay - 1);
    in_reset[1] = 1'b0;
    if (!result_valid[0] || result_bit[0] != 5'd16) fail("tag wrap: result not presented");
    observe(last + ResultDelay + 1);
    expect_log("tag wrap log", 1'b1, ERR_RDO_BUSY, 16);
    expect_bit("tag wrap delivery", 16, 0, 1, 0, 1, 1);
    expect_read(OffsetStale, stale_before + 1);
    use_forced = 1'b0;
    observe(last + 30);
  endtask

  task automatic case_counter_clear();
    int announced;
    int last;

    announced = cycle;
    request(0, 0, 14, 3);
    last = announced + 1 + MinRoDelay + 3 - 1;
    next_cycle();
    request(1, 1, 14, 1);
    observe(last + ResultDelay - 1);
    reg_valid = 1'b1;
    reg_write = 1'b1;
    reg_addr  = RegMeasBase | 16'(OffsetStale);
    observe(last + ResultDelay);
    expect_read(OffsetStale, 32'd1);
    observe(last + 30);
  endtask

  task automatic case_default();
    int asked;

    asked     = cycle;
    reg_valid = 1'b1;
    reg_write = 1'b1;
    reg_addr  = RegMeasBase | 16'(OffsetDefault);
    reg_wdata = 32'ha5a5_0f0f;
    observe(asked);
    if (observed.default_value !== 32'ha5a5_0f0f) fail("DEFAULT not in the view of its write");
    expect_read(OffsetDefault, 32'ha5a5_0f0f);

    asked     = cycle;
    reg_valid = 1'b1;
    reg_addr  = RegMeasBase | 16'(OffsetUnused);
    observe(asked + 1);
    if (observed.ack !== 1'b0) fail("offset 0x1c answered");
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  int resets;

  task automatic random_run(int cycles, int request_percent, int bit_span);
    logic input_index;
    bit_t bit_index;

    for (int k = 0; k < cycles; k++) begin
      for (int c = 0; c < NumChannels; c++) begin
        if ($urandom_range(99) < request_percent) begin
          input_index = 1'($urandom);
          bit_index   = bit_t'($urandom_range(bit_span - 1));
          request(channel_t'(c), input_index, bit_index, $urandom_range(1, MaxWindow));
        end
      end
      for (int i = 0; i < NumInputs; i++) begin
        if ($urandom_range(199) == 0) update_mode[i] = !update_mode[i];
        if ($urandom_range(399) == 0) in_reset[i] = !in_reset[i];
      end
      if ($urandom_range(19) == 0) begin
        reg_valid = 1'b1;
        reg_write = $urandom_range(3) == 0;
        reg_addr  = RegMeasBase | 16'(4 * $urandom_range(NumWords));
      end

      // Resets in the middle of traffic, with requests still arriving
      if (rst_n && $urandom_range(999_999) < ResetsPerMillion) begin
        rst_n = 1'b0;
        resets++;
      end else if (!rst_n && $urandom_range(ResetCycles - 1) == 0) begin
        rst_n = 1'b1;
      end
      next_cycle();
    end
    rst_n       = 1'b1;
    update_mode = '0;
    in_reset    = '0;
    repeat (60) next_cycle();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  function automatic string coverage_text();
    string text;
    text = $sformatf("%0d accepted", model.accepted_total);
    text = {text, $sformatf(", %0d stale", model.stale_total)};
    text = {text, $sformatf(", %0d kept pending", model.kept_pending)};
    text = {text, $sformatf(", %0d tag wraps", model.tag_wraps)};
    text = {text, $sformatf(", %0d resets", resets)};
    text = {text, $sformatf(", %0d busy", model.code_total[0])};
    text = {text, $sformatf(", %0d collision", model.code_total[1])};
    return {text, $sformatf(", %0d update mode", model.code_total[2])};
  endfunction

  initial begin
    errors       = 0;
    resets       = 0;
    busy_next    = '0;
    result_valid = '0;
    model        = new();

    reset_unit();
    case_basic();
    case_input_collision();
    case_bit_collision();
    case_busy_and_modes();
    case_stale();
    case_owner_near_delivery();
    case_tag_wrap();
    case_counter_clear();
    case_default();

    reset_unit();
    for (int i = 0; i < NumInputs; i++) begin
      ro_delay[i] = MinRoDelay + $urandom_range(3);
    end
    random_run(20000, 6, NumResultBits);
    random_run(20000, 15, 6);
    random_run(20000, 3, 3);

    if (model.accepted_total < 1000 || model.stale_total < 100 || model.kept_pending < 10 ||
        model.code_total[0] < 100 || model.code_total[1] < 100 || model.code_total[2] < 50 ||
        model.tag_wraps == 0 || resets == 0) begin
      fail($sformatf("too little coverage: %s", coverage_text()));
    end
    if (errors == 0) begin
      $display("PASS kq_meas_tb (%0d cycles, %s)", cycle, coverage_text());
      $finish;
    end else begin
      $display("FAIL kq_meas_tb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
