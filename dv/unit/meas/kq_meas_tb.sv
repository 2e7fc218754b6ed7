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
  localparam int ResetWindow = 16;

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
  kq_err_if err[NumMeasLanes] ();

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
  logic [   NumChannels-1:0] input_sel;
  logic [ResultBitWidth-1:0] request_bit    [NumChannels];
  logic [  DiscSetWidth-1:0] request_disc   [NumChannels];
  logic [   WindowWidth-1:0] request_window [NumChannels];
  logic [   NumChannels-1:0] cut;

  logic [     NumInputs-1:0] busy_ahead;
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
    assign rdo[c].cut        = cut[c];
  end

  logic      [     NumInputs-1:0] window_start;
  logic      [ResultBitWidth-1:0] window_bit   [   NumInputs];
  logic      [  DiscSetWidth-1:0] window_disc  [   NumInputs];
  logic      [   WindowWidth-1:0] window_length[   NumInputs];
  logic      [      TagWidth-1:0] window_tag   [   NumInputs];
  logic      [     NumInputs-1:0] window_cut;
  logic      [     NumInputs-1:0] window_committed;

  logic      [  NumMeasLanes-1:0] lane_valid;
  err_code_e                      lane_code    [NumMeasLanes];
  logic      [ErrDetailWidth-1:0] lane_detail  [NumMeasLanes];

  for (genvar m = 0; m < NumMeasLanes; m++) begin : g_lane
    assign lane_valid[m]  = err[m].valid;
    assign lane_code[m]   = err[m].code;
    assign lane_detail[m] = err[m].detail;
  end

  for (genvar i = 0; i < NumInputs; i++) begin : g_input
    assign window_start[i]        = windows[i].start;
    assign window_bit[i]          = windows[i].result_bit;
    assign window_disc[i]         = windows[i].disc_set;
    assign window_length[i]       = windows[i].window;
    assign window_tag[i]          = windows[i].tag;
    assign window_cut[i]          = windows[i].cut;
    assign window_committed[i]    = windows[i].committed;
    assign windows[i].busy_ahead  = busy_ahead[i];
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
    in.cut         = cut;
    in.busy_ahead  = busy_ahead;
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
    out.cut_window = window_cut;
    out.committed  = window_committed;
    out.lane_valid = lane_valid;
    for (int m = 0; m < NumMeasLanes; m++) begin
      out.lane_code[m]   = lane_code[m];
      out.lane_detail[m] = lane_detail[m];
    end
    out.valid         = outcome.valid;
    out.value         = outcome.value;
    out.invalid       = outcome.invalid;
    out.pending       = outcome.pending;
    out.delivered     = outcome.delivered;
    out.default_value = outcome.default_value;
    out.ack           = regs.ack;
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

  function automatic string response_text(meas_out_t out);
    return $sformatf("ack %b rdata %h", out.ack, out.rdata);
  endfunction

  task automatic compare(meas_out_t expected, meas_out_t seen);
    string seen_text;
    string expected_text;

    if (seen.cut_window !== expected.cut_window) begin
      fail($sformatf("window cuts %b, expected %b", seen.cut_window, expected.cut_window));
    end
    if (seen.committed !== expected.committed) begin
      fail($sformatf("committed inputs %b, expected %b", seen.committed, expected.committed));
    end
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

    if (seen.lane_valid !== expected.lane_valid) begin
      fail($sformatf("lane events %b, expected %b", seen.lane_valid, expected.lane_valid));
    end
    for (int m = 0; m < NumMeasLanes; m++) begin
      if (expected.lane_valid[m] && (seen.lane_code[m] !== expected.lane_code[m] ||
          seen.lane_detail[m] !== expected.lane_detail[m])) begin
        fail($sformatf(
             "lane %0d logs %s detail %0d, expected %s detail %0d",
             m,
             seen.lane_code[m].name(),
             seen.lane_detail[m],
             expected.lane_code[m].name(),
             expected.lane_detail[m]
             ));
      end
    end

    seen_text     = response_text(seen);
    expected_text = response_text(expected);
    if (seen.ack !== expected.ack || regs.error !== 1'b0 || regs.error_code !== ERR_NONE ||
        (expected.ack && seen.rdata !== expected.rdata)) begin
      fail({"register ", seen_text, ", expected ", expected_text});
    end
  endtask

  always @(posedge clk) begin
    meas_out_t expected;

    in_reset_last  <= in_reset_seen;
    in_reset_seen  <= rst_n ? in_reset : '0;
    observed       <= unit_outputs();
    observed_cycle <= cycle;
    if (!rst_n) begin
      model.reset();
    end else begin
      expected = model.step(unit_inputs());
      compare(expected, unit_outputs());
    end
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Readout model
  // ===========================================================================

  // Each accepted window keeps its input busy to its last cycle W and returns
  // one result ResultDelay cycles later. A cut in cycle a, or a readout reset
  // that starts with in_reset in a, ends the window in a+1 with an invalid
  // result.
  typedef struct {
    int                        due;
    logic [ResultBitWidth-1:0] bit_index;
    logic [TagWidth-1:0]       tag;
    logic                      forced_invalid;
  } shot_t;

  shot_t                      shots         [NumInputs] [$];
  int                         busy_until    [NumInputs];
  int                         ro_delay      [NumInputs];
  logic  [ResultBitWidth-1:0] open_bit      [NumInputs];
  logic  [      TagWidth-1:0] open_tag      [NumInputs];
  logic  [     NumInputs-1:0] in_reset_seen;
  logic  [     NumInputs-1:0] in_reset_last;
  bit                         use_forced;
  logic                       forced_value  [NumInputs];
  logic                       forced_invalid[NumInputs];

  // The window's own result is replaced by an invalid one from the end
  // cycle.
  task automatic end_window(input_t i, int ended);
    for (int k = shots[i].size() - 1; k >= 0; k--) begin
      if (shots[i][k].tag == open_tag[i] && shots[i][k].bit_index == open_bit[i] &&
          shots[i][k].due >= ended + ResultDelay) begin
        shots[i].delete(k);
      end
    end
    shots[i].push_back('{due: ended + ResultDelay, bit_index: open_bit[i], tag: open_tag[i],
                       forced_invalid: 1'b1});
    busy_until[i] = ended;
  endtask

  // Called at the falling edge of cycle t. The cut seen now is an output of
  // cycle t, and in_reset still holds the input of cycle t-1.
  task automatic drive_readout();
    for (int i = 0; i < NumInputs; i++) begin
      if (!rst_n) begin
        shots[i].delete();
        busy_until[i] = -1;
        busy_ahead[i] = 1'b0;
      end else begin
        // The reset has already moved the schedule, a cut moves it next cycle,
        // and a window that starts now is not seen before the next cycle.
        if (in_reset_seen[i] && !in_reset_last[i] && busy_until[i] >= cycle) begin
          end_window(input_t'(i), cycle);
        end
        busy_ahead[i] = busy_until[i] >= cycle + 3;
        if (window_cut[i] && busy_until[i] >= cycle + 1) begin
          end_window(input_t'(i), cycle + 1);
        end
        if (window_start[i]) begin
          busy_until[i] = cycle + ro_delay[i] + int'(window_length[i]) - 1;
          open_bit[i]   = window_bit[i];
          open_tag[i]   = window_tag[i];
          shots[i].push_back('{due: busy_until[i] + ResultDelay, bit_index: window_bit[i],
                             tag: window_tag[i], forced_invalid: 1'b0});
        end
      end
    end
  endtask

  task automatic present_results();
    for (int i = 0; i < NumInputs; i++) begin
      result_valid[i]   = 1'b0;
      result_bit[i]     = ResultBitWidth'($urandom);
      result_value[i]   = 1'($urandom);
      result_invalid[i] = 1'($urandom);
      result_tag[i]     = TagWidth'($urandom);
      result_sum_i[i]   = SumWidth'({$urandom, $urandom});
      result_sum_q[i]   = SumWidth'({$urandom, $urandom});
      shots[i].sort() with (item.due);
      if (shots[i].size() != 0 && shots[i][0].due == cycle) begin
        shot_t shot;
        shot = shots[i].pop_front();
        result_valid[i] = 1'b1;
        result_bit[i] = shot.bit_index;
        result_tag[i] = shot.tag;
        result_invalid[i] = shot.forced_invalid ? 1'b1 :
            use_forced ? forced_invalid[i] : ($urandom_range(7) == 0);
        result_value[i] = (use_forced && !shot.forced_invalid) ?
            forced_value[i] : (!result_invalid[i] && $urandom_range(1) == 1);
      end
    end
  endtask

  // ===========================================================================
  // Cycle control and requests
  // ===========================================================================

  task automatic clear_requests();
    announce  = '0;
    cut       = '0;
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
    drive_readout();
    clear_requests();
    present_results();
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
    if (observed.ack !== 1'b1) begin
      fail($sformatf("register %h: ack %b", offset, observed.ack));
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

  task automatic expect_lane(string label, int lane, logic valid, err_code_e code,
                             logic [ErrDetailWidth-1:0] detail);
    if (observed.lane_valid[lane] !== valid ||
        (valid && (observed.lane_code[lane] !== code || observed.lane_detail[lane] !== detail)))
    begin
      fail($sformatf(
           "%s: lane %0d valid %b code %s detail %0d",
           label,
           lane,
           observed.lane_valid[lane],
           observed.lane_code[lane].name(),
           observed.lane_detail[lane]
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

  // An RDO announced in A starts in S = A + 3. The view of S - 1 shows the
  // register of S, and a result written in X is in the view of X + 1.
  task automatic case_basic();
    int announced;
    int start;
    int last;

    force_results(1'b1, 1'b0);
    announced = cycle;
    start     = announced + LAnn;
    request(0, 0, 3, 2);
    observe(start - 2);
    expect_bit("before the start", 3, 0, 0, 0, 0, 0);
    observe(start - 1);
    expect_bit("pending in the view of S-1", 3, 1, 0, 0, 0, 0);
    observe(start);
    expect_start("basic start", 2'b01, 0, 3, 1);
    if (observed.start_window[0] !== 32'd2) fail("basic: window length");

    last = start + MinRoDelay + 2 - 1;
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

  // Eight RDOs rejected in one cycle give eight lane events in S + 1.
  task automatic case_eight_rejected();
    int          announced;
    int          start;
    logic [31:0] rejected_before;
    logic [31:0] rejected_after;

    register_read(OffsetRejected, rejected_before);
    update_mode[1] = 1'b1;
    announced = cycle;
    start = announced + LAnn;
    for (int c = 0; c < NumChannels; c++) begin
      request(channel_t'(c), 1, bit_t'(20 + c), 1);
    end
    next_cycle();
    update_mode = '0;
    observe(start + 1);
    for (int c = 0; c < NumChannels; c++) begin
      expect_lane("eight rejected", c, 1'b1, (c == 0) ? ERR_RDO_UPDATE_MODE : ERR_RDO_COLLISION,
                  ErrDetailWidth'(20 + c));
    end
    expect_bit("eight rejected, delivery", 20, 0, 1, 0, 1, 1);
    register_read(OffsetRejected, rejected_after);
    if (rejected_after != rejected_before + NumChannels) begin
      fail($sformatf("REJECTED went from %0d to %0d", rejected_before, rejected_after));
    end
    observe(announced + 20);
  endtask

  task automatic case_input_collision();
    int announced;
    int start;

    announced = cycle;
    start = announced + LAnn;
    request(2, 1, 10, 3);
    request(5, 1, 11, 3);
    observe(start - 1);
    expect_bit("input collision owner", 10, 1, 0, 0, 0, 0);
    expect_bit("input collision loser", 11, 1, 0, 0, 0, 0);
    observe(start);
    expect_start("input collision start", 2'b10, 1, 10, 1);
    observe(start + 1);
    expect_lane("input collision log", 5, 1'b1, ERR_RDO_COLLISION, 11);
    expect_bit("input collision delivery", 11, 0, 1, 0, 1, 1);
    expect_bit("input collision owner pending", 10, 1, 0, 0, 0, 0);
    observe(announced + 40);
  endtask

  // The input stays busy to W, and a window announced for W + 1 is taken.
  task automatic case_busy();
    int start;
    int last;

    start = cycle + LAnn;
    last  = start + MinRoDelay + 8 - 1;
    request(0, 0, 1, 8);
    observe(last - LAnn - 1);
    request(3, 0, 2, 8);
    next_cycle();
    request(4, 0, 4, 1);
    observe(last);
    if (observed.start !== 2'b00) fail("busy: window started in W");
    observe(last + 1);
    expect_lane("busy in W", 3, 1'b1, ERR_RDO_BUSY, 2);
    expect_bit("busy delivery", 2, 0, 1, 0, 1, 1);
    expect_start("start after W", 2'b01, 0, 4, 1);
    observe(last + 40);
  endtask

  // A halt in H reaches the unit as a cut in H + 1. An RDO that starts in
  // H + 2 opens no window and is written invalid in its start cycle, one
  // that started in H + 1 is ended by the readout in H + 3.
  task automatic case_cut();
    int halt;

    force_results(1'b1, 1'b0);
    halt = cycle + LAnn - 1;
    request(6, 0, 30, 5);
    next_cycle();
    request(6, 1, 31, 5);
    observe(halt);
    cut[6] = 1'b1;
    observe(halt + 2);
    if (observed.start !== 2'b00) fail("cut: window opened in H+2");
    if (observed.cut_window !== 2'b01) begin
      fail($sformatf("cut: window cuts %b in H+2", observed.cut_window));
    end
    observe(halt + 3);
    expect_lane("cut before the start", 6, 1'b1, ERR_RDO_CUT, 31);
    expect_bit("cut before the start, delivery", 31, 0, 1, 0, 1, 1);
    expect_bit("cut window still pending", 30, 1, 0, 0, 0, 0);
    observe(halt + 3 + ResultDelay);
    expect_bit("cut window before delivery", 30, 1, 0, 0, 0, 0);
    observe(halt + 3 + ResultDelay + 1);
    expect_bit("cut window delivery", 30, 0, 1, 0, 1, 1);
    use_forced = 1'b0;
    observe(halt + 40);
  endtask

  // A readout reset shows in_reset from Q. It ends an open window in Q + 1,
  // cuts an accepted RDO that starts in Q + 1 and rejects one announced in Q.
  task automatic case_readout_reset();
    int q;

    force_results(1'b1, 1'b0);
    q = cycle + 10;
    request(0, 1, 5, 20);
    observe(q - 1);
    in_reset[1] = 1'b1;
    observe(q + ResultDelay + 1);
    expect_bit("reset, window ended before delivery", 5, 1, 0, 0, 0, 0);
    observe(q + ResultDelay + 2);
    expect_bit("reset, ended window", 5, 0, 1, 0, 1, 1);
    observe(q + ResetWindow - 1);
    in_reset[1] = 1'b0;

    q = cycle + 2;
    request(1, 1, 6, 4);
    observe(q - 1);
    in_reset[1] = 1'b1;
    request(2, 1, 7, 4);
    observe(q + 1);
    if (observed.start !== 2'b00) fail("reset: window opened in Q+1");
    observe(q + 2);
    expect_lane("reset, RDO of Q+1", 1, 1'b1, ERR_RDO_CUT, 6);
    expect_bit("reset, RDO of Q+1", 6, 0, 1, 0, 1, 1);
    observe(q + 4);
    expect_lane("reset, RDO announced in Q", 2, 1'b1, ERR_RDO_BUSY, 7);
    observe(q + ResetWindow - 1);
    in_reset[1] = 1'b0;
    use_forced  = 1'b0;
    observe(q + 40);
  endtask

  task automatic case_stale();
    int announced;
    int start;
    int last;

    register_access(1'b1, OffsetStale, '0);
    announced = cycle;
    start = announced + LAnn;
    request(0, 0, 9, 6);
    last = start + MinRoDelay + 6 - 1;
    observe(announced + 2);
    request(1, 1, 9, 1);
    observe(last + ResultDelay - 1);
    if (!result_valid[0] || result_bit[0] != 5'd9) fail("stale: result not presented");
    observe(last + ResultDelay + 1);
    expect_lane("stale log", NumChannels, 1'b1, ERR_STALE_RESULT, 9);
    if (observed.delivered[9]) fail("stale: result delivered");
    expect_read(OffsetStale, 32'd1);
    observe(last + 30);
  endtask

  task automatic first_window(bit_t bit_index, output int written);
    written = cycle + LAnn + MinRoDelay + 2 - 1 + ResultDelay;
    request(0, 0, bit_index, 2);
  endtask

  // A later RDO that owns the bit by the delivery cycle drops the result.
  task automatic case_owner_near_delivery();
    int written;

    force_results(1'b1, 1'b0);

    // owner from the cycle after the write
    first_window(12, written);
    observe(written - LAnn);
    request(3, 1, 12, 2);
    observe(written + 1);
    expect_bit("owner after the write", 12, 1, 0, 0, 0, 0);
    expect_lane("owner after the write", NumChannels, 1'b1, ERR_STALE_RESULT, 12);
    observe(written + 30);

    // owner from the delivery cycle
    first_window(13, written);
    observe(written + 1 - LAnn);
    request(3, 1, 13, 2);
    observe(written + 1);
    expect_bit("owner in the delivery cycle", 13, 1, 0, 0, 0, 0);
    expect_lane("owner in the delivery cycle", NumChannels, 1'b1, ERR_STALE_RESULT, 13);
    observe(written + 30);

    // owner one cycle later
    first_window(15, written);
    observe(written + 2 - LAnn);
    request(3, 1, 15, 2);
    observe(written + 1);
    expect_bit("owner after the delivery", 15, 0, 1, 1, 0, 1);
    expect_lane("owner after the delivery", NumChannels, 1'b0, ERR_NONE, 0);
    observe(written + 2);
    expect_bit("new owner after the delivery", 15, 1, 1, 1, 0, 0);
    use_forced = 1'b0;
    observe(written + 30);
  endtask

  task automatic case_default();
    int asked;

    asked     = cycle;
    reg_valid = 1'b1;
    reg_write = 1'b1;
    reg_addr  = RegMeasBase | 16'(OffsetDefault);
    reg_wdata = 32'ha5a5_0f0f;
    observe(asked + 1);
    if (observed.default_value !== 32'ha5a5_0f0f) fail("DEFAULT not in the view after its write");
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
  int last_announce[NumChannels];
  int quiet_until  [NumChannels];

  // A channel cut in H + 1 announced nothing in H, and stays quiet until a
  // new start.
  task automatic random_run(int cycles, int request_percent, int bit_span, int cut_per_mille);
    logic input_index;
    bit_t bit_index;

    for (int k = 0; k < cycles; k++) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (rst_n && cycle > quiet_until[c] && last_announce[c] < cycle - 1 && $urandom_range(
                999
            ) < cut_per_mille) begin
          cut[c] = 1'b1;
          quiet_until[c] = cycle + 20;
        end else if (cycle > quiet_until[c] && $urandom_range(99) < request_percent) begin
          last_announce[c] = cycle;
          input_index = 1'($urandom);
          bit_index = bit_t'($urandom_range(bit_span - 1));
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
    text = {text, $sformatf(", %0d cut before the start", model.killed_total)};
    text = {text, $sformatf(", %0d windows cut", model.cut_total)};
    text = {text, $sformatf(", %0d bursts of eight", model.burst_total)};
    text = {text, $sformatf(", %0d tag wraps", model.tag_wraps)};
    text = {text, $sformatf(", %0d resets", resets)};
    text = {text, $sformatf(", %0d busy", model.code_total[0])};
    text = {text, $sformatf(", %0d collision", model.code_total[1])};
    return {text, $sformatf(", %0d update mode", model.code_total[2])};
  endfunction

  initial begin
    errors       = 0;
    resets       = 0;
    busy_ahead   = '0;
    result_valid = '0;
    model        = new();
    for (int c = 0; c < NumChannels; c++) begin
      last_announce[c] = -10;
      quiet_until[c]   = -10;
    end

    reset_unit();
    case_basic();
    case_eight_rejected();
    case_input_collision();
    case_busy();
    case_cut();
    case_readout_reset();
    case_stale();
    case_owner_near_delivery();
    case_default();

    reset_unit();
    for (int i = 0; i < NumInputs; i++) begin
      ro_delay[i] = MinRoDelay + $urandom_range(3);
    end
    random_run(20000, 6, NumResultBits, 2);
    random_run(20000, 15, 6, 5);
    random_run(20000, 3, 3, 10);

    if (model.accepted_total < 1000 || model.stale_total < 100 || model.killed_total < 10 ||
        model.cut_total < 10 || model.burst_total == 0 ||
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
