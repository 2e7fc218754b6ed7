// =============================================================================
// kq_fetch_tb.sv : program banks, fetch and decode test
// =============================================================================

module kq_fetch_tb;
  import kq_pkg::*;

  localparam int ChannelIndex = 5;
  localparam int Banks = 2;
  localparam int Runs = 48;
  localparam int WatchdogCycles = 1000000;
  localparam int RunCycleLimit = 20000;
  localparam int NoBound = 32'h7fff_ffff;

  // Decode output valid by R+3 puts the word at the issue queue head by R+4.
  localparam int RestartBound = 3;

  typedef logic [LineWidth-1:0] line_t;
  typedef logic [InstrWidth-1:0] word_t;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  kq_mem_if host ();
  kq_env_if env ();
  kq_instr_if instr_bus ();

  logic                      word_valid;
  logic                      word_ready;
  word_t                     word;
  logic  [ProgAddrWidth-1:0] word_addr;
  logic                      word_past_end;
  logic                      fetch_restart;
  logic                      fetch_swap;
  logic                      fetch_busy;
  logic                      swap_ready;
  logic                      bank_write;
  logic                      bank_value;
  logic                      arm;
  logic                      disarm;
  logic                      active_bank;
  logic                      armed;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  kq_prog_fetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .host         (host),
      .word_valid   (word_valid),
      .word_ready   (word_ready),
      .word         (word),
      .word_addr    (word_addr),
      .word_past_end(word_past_end),
      .restart      (fetch_restart),
      .swap         (fetch_swap),
      .busy         (fetch_busy),
      .swap_ready   (swap_ready),
      .bank_write   (bank_write),
      .bank_value   (bank_value),
      .arm          (arm),
      .disarm       (disarm),
      .active_bank  (active_bank),
      .armed        (armed)
  );

  kq_decode u_decode (
      .clk             (clk),
      .rst_n           (rst_n),
      .channel_index   (ChannelIdWidth'(ChannelIndex)),
      .word_valid      (word_valid),
      .word_ready      (word_ready),
      .word            (word),
      .word_addr       (word_addr),
      .word_past_end   (word_past_end),
      .fetch_restart   (fetch_restart),
      .fetch_swap      (fetch_swap),
      .fetch_busy      (fetch_busy),
      .fetch_swap_ready(swap_ready),
      .env             (env),
      .instr           (instr_bus)
  );

  // The envelope read port belongs to the engine, so it is tied off and
  // folded into one unused net here.
  assign env.rd_valid = 1'b0;
  assign env.rd_line  = '0;
  assign env.rd_data  = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  // Reason: sink for the envelope read port, which no unit here reads
  logic unused_env;
  assign unused_env = ^{env.rd_valid, env.rd_line, env.rd_data};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Clock and watchdog
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL kq_fetch_tb: watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // ===========================================================================
  // Reference decode
  // ===========================================================================

  env_desc_t       desc_model  [NumEnvIds];
  logic      [5:0] count_model;

  function automatic instr_t reference(input word_t w, input logic [ProgAddrWidth-1:0] addr,
                                       input bit past_end);
    instr_t    r;
    int        op;
    bit        pulse;
    bit        field_bad;
    bit        zero;
    bit        env_bad;
    int        id;
    env_desc_t d;

    r           = '0;
    r.pc        = addr;
    r.cond_mode = COND_ALWAYS;
    op          = int'(w[63:60]);
    pulse       = (op >= 1) && (op <= 4);
    id          = int'(w[49:44]);
    d           = desc_model[id];

    if (past_end) begin
      r.halt      = 1'b1;
      r.halt_code = ERR_FETCH_PAST_END;
      return r;
    end
    if (op < 1 || op > 9) begin
      r.halt      = 1'b1;
      r.halt_code = ERR_ILLEGAL_OPCODE;
      return r;
    end
    r.op = opcode_e'(op);

    field_bad = 1'b0;
    if (pulse) begin
      field_bad = (w[56:55] == 2'd3) || (w[56:55] == 2'd0 && w[54:50] != 0);
      if (op == 1) field_bad |= (w[27:16] != 0);
      if (op == 3) field_bad |= (w[27:17] != 0);
    end
    case (op)
      5: field_bad = (w[56:55] != 0) || (w[40:32] != 0);
      6: field_bad = (w[59:44] != 0);
      7: field_bad = (w[59:34] != 0);
      8: field_bad = (w[59:40] != 0) || !w[32+ChannelIndex];
      9: field_bad = (w[59:44] != 0) || (w[27:0] != 0);
      default: ;
    endcase

    zero = 1'b0;
    if (pulse || op == 9) zero = (w[43:28] == 0);
    if (op == 5) zero = (w[31:0] == 0);
    if (op == 6) zero = (w[43:0] == 0);

    env_bad = (pulse || op == 5) && id != 0 &&
        (id > int'(count_model) || d.length == 0 || int'(d.start) + int'(d.length) > 16384);

    if (field_bad) r.halt_code = ERR_ILLEGAL_FIELD;
    else if (zero) r.halt_code = ERR_ZERO_DURATION;
    else if (env_bad) r.halt_code = ERR_ENV_RANGE;
    else if (op == 9 && int'(w[43:28]) < LSwap) r.halt_code = ERR_SHORT_END;
    if (r.halt_code != ERR_NONE) begin
      r.halt = 1'b1;
      return r;
    end

    if (pulse || op == 5) begin
      r.silent = w[59];
      r.frame  = w[58:57];
      r.env    = d;
    end
    if (pulse) begin
      r.cond_mode = cond_mode_e'(w[56:55]);
      r.cond_bit  = w[54:50];
      r.duration  = {28'd0, w[43:28]};
    end
    case (op)
      1: begin
        r.amp_upd = 1'b1;
        r.amp     = w[15:0];
      end
      2: begin
        r.freq_upd = 1'b1;
        r.freq     = w[27:0];
      end
      3: begin
        r.phase_upd = 1'b1;
        r.phase_add = w[16];
        r.phase     = {w[15:0], 16'h0000};
      end
      4: begin
        r.amp_upd   = 1'b1;
        r.amp       = {w[27:14], 2'b00};
        r.phase_upd = 1'b1;
        r.phase     = {w[13:0], 18'h00000};
      end
      5: begin
        r.duration  = {12'd0, w[31:0]};
        r.rdo_bit   = w[54:50];
        r.rdo_input = w[43];
        r.rdo_disc  = w[42:41];
      end
      6:       r.duration = w[43:0];
      7: begin
        r.sync_trigger = w[33:32];
        r.timeout      = w[31:0];
      end
      8: begin
        r.bar_mask = w[39:32];
        r.timeout  = w[31:0];
      end
      9:       r.duration = {28'd0, w[43:28]};
      default: ;
    endcase
    return r;
  endfunction

  // ===========================================================================
  // Stimulus words and descriptors
  // ===========================================================================

  function automatic word_t random_word();
    word_t w;
    int    op;
    int    choice;

    choice = $urandom_range(99);
    if (choice < 5) begin
      return {$urandom, $urandom};
    end

    w = '0;
    op = $urandom_range(1, 9);
    w[63:60] = 4'(op);
    case (op)
      1, 2, 3, 4, 5: begin
        w[59]    = 1'($urandom);
        w[58:57] = 2'($urandom);
        w[49:44] = ($urandom_range(3) == 0) ? 6'($urandom) : 6'($urandom_range(int'(count_model)));
        if (op == 5) begin
          w[54:50] = 5'($urandom);
          w[43:41] = 3'($urandom);
          w[31:0]  = ($urandom_range(1) == 0) ? 32'($urandom_range(1, 64)) : $urandom;
        end else begin
          w[56:55] = 2'($urandom_range(2));
          if (w[56:55] != 0) w[54:50] = 5'($urandom);
          w[43:28] = 16'($urandom_range(1, 65535));
          w[27:0]  = 28'($urandom);
          if (op == 1) w[27:16] = '0;
          if (op == 3) w[27:17] = '0;
        end
      end
      6:
      w[43:0] = ($urandom_range(1) == 0) ? 44'($urandom_range(1, 64)) : {12'($urandom), $urandom};
      7: begin
        w[33:32] = 2'($urandom);
        w[31:0]  = $urandom;
      end
      8: begin
        w[39:32] = 8'($urandom);
        w[32+ChannelIndex] = ($urandom_range(9) != 0);
        w[31:0] = $urandom;
      end
      default: w[43:28] = 16'($urandom_range(1, 12));
    endcase

    // corruptions
    choice = $urandom_range(99);
    if (choice < 8) begin
      w ^= word_t'(1) << $urandom_range(InstrWidth - 1);
    end else if (choice < 11) begin
      w[43:28] = '0;
      if (op == 5) w[31:0] = '0;
      if (op == 6) w[43:0] = '0;
    end else if (choice < 13 && op <= 4) begin
      w[56:55] = 2'd3;
    end
    return w;
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int slot = 0; slot < InstrPerLine; slot++) begin
      line[slot*InstrWidth+:InstrWidth] = random_word();
    end
    return line;
  endfunction

  task automatic randomize_env();
    count_model = 6'($urandom);
    for (int id = 0; id < NumEnvIds; id++) begin
      env_desc_t d;
      d.flat = (id == 0);
      d.start = 14'($urandom);
      d.stretch = 5'($urandom_range(1, MaxStretch));
      case ($urandom_range(
          9
      ))
        0: d.length = '0;
        1: d.length = 15'($urandom_range(1, EnvDepth));
        default: d.length = 15'($urandom_range(1, EnvDepth - int'(d.start)));
      endcase
      if (id == 0) begin
        d = '0;
        d.flat = 1'b1;
        d.length = 15'(EnvDepth);
        d.stretch = 5'd1;
      end
      desc_model[id] = d;
      env.desc[id]   = d;
    end
    env.count = count_model;
  endtask

  // ===========================================================================
  // Host bus driver
  // ===========================================================================

  bit host_enable;
  bit host_active;

  task automatic host_drive(input bit write, input bit rmw, input bit bank,
                            input logic [ProgLineAddrWidth-1:0] line, input line_t data);
    host.valid = 1'b1;
    host.write = write;
    host.rmw   = rmw;
    host.line  = MemLineAddrWidth'({bank, line});
    host.wdata = data;
    @(negedge clk);
    host.valid = 1'b0;
    host.write = 1'b0;
    host.rmw   = 1'b0;
  endtask

  // Read, take the response, then write back one changed word.
  task automatic host_rmw(input bit bank, input logic [ProgLineAddrWidth-1:0] line, input int gap);
    line_t merged;
    host_drive(1'b0, 1'b1, bank, line, '0);
    @(negedge clk);
    if (host.rsp_error) begin
      return;
    end
    merged = host.rsp_rdata;
    merged[$urandom_range(InstrPerLine-1)*InstrWidth+:InstrWidth] = random_word();
    repeat (gap) @(negedge clk);
    host_drive(1'b1, 1'b1, bank, line, merged);
  endtask

  // Two reads back to back, each written back in the cycle after its answer,
  // as the memory port does for partial writes to two lines.
  task automatic host_rmw_pair(input bit bank_a, input bit bank_b,
                               input logic [ProgLineAddrWidth-1:0] line);
    line_t merged_a;
    line_t merged_b;
    bit    error_a;
    bit    error_b;
    host_drive(1'b0, 1'b1, bank_a, line, '0);
    host_drive(1'b0, 1'b1, bank_b, line + 1'b1, '0);
    error_a = host.rsp_error;
    merged_a = host.rsp_rdata;
    merged_a[InstrWidth-1:0] = random_word();
    @(negedge clk);
    error_b = host.rsp_error;
    merged_b = host.rsp_rdata;
    merged_b[LineWidth-1-:InstrWidth] = random_word();
    if (!error_a) begin
      host_drive(1'b1, 1'b1, bank_a, line, merged_a);
    end else begin
      @(negedge clk);
    end
    if (!error_b) begin
      host_drive(1'b1, 1'b1, bank_b, line + 1'b1, merged_b);
    end
  endtask

  task automatic host_random_op();
    bit                           bank;
    logic [ProgLineAddrWidth-1:0] line;
    int                           choice;
    bank   = 1'($urandom);
    line   = ProgLineAddrWidth'($urandom);
    choice = $urandom_range(9);
    if (choice < 4) begin
      host_drive(1'b1, 1'b0, bank, line, random_line());
    end else if (choice < 7) begin
      host_drive(1'b0, 1'b0, bank, line, '0);
    end else if (choice < 9) begin
      host_rmw(bank, line, $urandom_range(2));
    end else begin
      host_rmw_pair(bank, 1'($urandom), line);
    end
  endtask

  initial begin
    host.valid  = 1'b0;
    host.write  = 1'b0;
    host.rmw    = 1'b0;
    host.line   = '0;
    host.wdata  = '0;
    host_enable = 1'b0;
    host_active = 1'b0;
    forever begin
      @(negedge clk);
      if (host_enable && $urandom_range(3) == 0) begin
        host_active = 1'b1;
        host_random_op();
        host_active = 1'b0;
      end
    end
  end

  task automatic host_pause();
    host_enable = 1'b0;
    wait (!host_active);
  endtask

  // ===========================================================================
  // Reference model and checks
  // ===========================================================================

  line_t mem_model           [        Banks] [ProgLines];
  bit    active_model;
  bit    armed_model;
  int    rmw_open            [        Banks];

  // response pipeline, index 0 is the newest request
  bit    exp_valid           [MemRspLatency];
  bit    exp_error           [MemRspLatency];
  line_t exp_rdata           [MemRspLatency];

  // run state
  bit    run_active;
  bit    run_bank;
  int    run_count;
  bit    run_finished;
  bit    first_seen;
  int    restart_cycle;
  int    bound_cycle;
  bit    fast_mode;
  bit    consuming;
  int    max_latency;
  int    max_drain_latency;
  bit    drained_run;
  int    instructions;
  int    halts;
  int    swaps;
  int    drains;
  int    refusals;
  int    drains_through_lock;

  always @(posedge clk) begin
    model_cycle();
  end

  task automatic model_cycle();
    if (!rst_n) begin
      active_model = 1'b0;
      armed_model  = 1'b0;
      run_active   = 1'b0;
      for (int bank = 0; bank < Banks; bank++) begin
        rmw_open[bank] = 0;
      end
      for (int stage = 0; stage < MemRspLatency; stage++) begin
        exp_valid[stage] = 1'b0;
      end
    end else begin

      // outputs against the state at the start of the cycle
      if (active_bank !== active_model) fail("active bank differs from model");
      if (armed !== armed_model) fail("armed differs from model");
      if (swap_ready !== (armed_model && rmw_open[!active_model] == 0)) begin
        fail("swap_ready differs from model");
      end
      if (instr_bus.swap_ready !== swap_ready) fail("swap_ready not passed to the issue side");

      // response of the request two cycles back
      if (host.rsp_valid !== exp_valid[MemRspLatency-1]) begin
        fail("response valid mismatch");
      end else if (host.rsp_valid) begin
        if (host.rsp_error !== exp_error[MemRspLatency-1]) begin
          fail($sformatf(
               "response error %0b, expected %0b", host.rsp_error, exp_error[MemRspLatency-1]));
        end else if (!host.rsp_error && host.rsp_rdata !== exp_rdata[MemRspLatency-1]) begin
          fail("read data mismatch");
        end
      end
      for (int stage = MemRspLatency - 1; stage > 0; stage--) begin
        exp_valid[stage] = exp_valid[stage-1];
        exp_error[stage] = exp_error[stage-1];
        exp_rdata[stage] = exp_rdata[stage-1];
      end

      // host request
      exp_valid[0] = host.valid;
      exp_error[0] = 1'b0;
      exp_rdata[0] = '0;
      if (host.valid) begin
        bit                           bank;
        logic [ProgLineAddrWidth-1:0] line;
        bit                           locked;
        bit                           continues;
        bit                           accept;
        bank = host.line[ProgLineAddrWidth];
        line = host.line[ProgLineAddrWidth-1:0];
        locked = (bank == active_model) ? fetch_busy : armed_model;
        continues = host.write && host.rmw && rmw_open[bank] != 0;
        accept = !locked || continues;
        if (continues && locked) drains_through_lock++;
        exp_error[0] = !accept;
        if (!accept) refusals++;
        if (accept && !host.write) exp_rdata[0] = mem_model[bank][line];
        if (accept && host.write) mem_model[bank][line] = host.wdata;
        if (accept && !host.write && host.rmw) begin
          rmw_open[bank]++;
        end
        if (continues) begin
          rmw_open[bank]--;
          if (run_active && !first_seen && bank == run_bank) begin
            bound_cycle = cycle + RestartBound;
            drained_run = 1'b1;
            drains++;
          end
        end
      end

      // instruction stream
      if (run_active && !first_seen && !fetch_restart) begin
        if (instr_bus.valid) begin
          first_seen = 1'b1;
          if (cycle > bound_cycle) fail("first instruction late");
          if (drained_run) begin
            if (cycle - restart_cycle > max_drain_latency) begin
              max_drain_latency = cycle - restart_cycle;
            end
          end else if (cycle - restart_cycle > max_latency) begin
            max_latency = cycle - restart_cycle;
          end
        end else if (cycle > bound_cycle) begin
          fail("first instruction missing at its bound");
          bound_cycle = NoBound;
        end
      end
      if (run_active && first_seen && fast_mode && consuming && !run_finished &&
          !fetch_restart && !instr_bus.valid) begin
        fail("bubble in the instruction stream");
      end
      if (instr_bus.valid && instr_bus.ready) begin
        if (!run_active || run_finished) begin
          fail("instruction outside a run");
        end else begin
          instr_t expected;
          word_t  source;
          bit     past_end;
          past_end = (run_count == ProgDepth);
          source = mem_model[run_bank][(run_count%ProgDepth)/InstrPerLine]
              [(run_count%InstrPerLine)*InstrWidth+:InstrWidth];
          expected = reference(source, ProgAddrWidth'(run_count), past_end);
          if (expected.halt) begin
            halts++;
            if (instr_bus.instr.pc !== expected.pc || !instr_bus.instr.halt ||
                instr_bus.instr.halt_code !== expected.halt_code) begin
              fail($sformatf(
                   "pc %0d word %h: halt code %h, expected %h",
                   run_count,
                   source,
                   instr_bus.instr.halt_code,
                   expected.halt_code
                   ));
            end
          end else if (instr_bus.instr !== expected) begin
            fail($sformatf(
                 "pc %0d word %h: decoded %p, expected %p",
                 run_count,
                 source,
                 instr_bus.instr,
                 expected
                 ));
          end
          instructions++;
          run_count++;
          run_finished = past_end;
        end
      end

      // control state
      if (fetch_restart) begin
        run_bank      = fetch_swap ? !active_model : active_model;
        run_active    = 1'b1;
        run_count     = 0;
        run_finished  = 1'b0;
        first_seen    = 1'b0;
        drained_run   = 1'b0;
        restart_cycle = cycle;
        bound_cycle   = (rmw_open[run_bank] != 0) ? NoBound : cycle + RestartBound;
      end
      if (fetch_restart && fetch_swap) begin
        if (!swap_ready) fail("swap taken without swap_ready");
        active_model = !active_model;
        swaps++;
      end else if (bank_write) begin
        active_model = bank_value;
      end
      if (disarm) begin
        armed_model = 1'b0;
      end else if (arm) begin
        armed_model = 1'b1;
      end else if (fetch_restart && fetch_swap) begin
        armed_model = 1'b0;
      end
      if (!fetch_busy && !fetch_restart) begin
        run_active = 1'b0;
      end
    end
  endtask

  // ===========================================================================
  // Issue engine and register block side
  // ===========================================================================

  int ready_percent;

  always @(negedge clk) begin
    if (!consuming) begin
      instr_bus.ready = 1'b0;
    end else if (fast_mode) begin
      instr_bus.ready = 1'b1;
    end else begin
      instr_bus.ready = ($urandom_range(99) < ready_percent);
    end
  end

  task automatic pulse_restart(input bit with_swap);
    instr_bus.restart = 1'b1;
    instr_bus.swap    = with_swap;
    @(negedge clk);
    instr_bus.restart = 1'b0;
    instr_bus.swap    = 1'b0;
  endtask

  task automatic command(input int kind);
    case (kind)
      0: arm = 1'b1;
      1: disarm = 1'b1;
      default: begin
        bank_write = 1'b1;
        bank_value = 1'($urandom);
      end
    endcase
    @(negedge clk);
    arm        = 1'b0;
    disarm     = 1'b0;
    bank_write = 1'b0;
  endtask

  // Prime variants: 0 busy with the restart, 1 busy one cycle later, 2 a
  // read-modify-write open on the bank, 3 its read in the restart cycle,
  // 4 a host write to the bank in the restart cycle.
  task automatic prime(input int variant);
    bit                           bank;
    logic [ProgLineAddrWidth-1:0] line;
    bank = active_model;
    line = ProgLineAddrWidth'($urandom_range(3));
    case (variant)
      0: begin
        instr_bus.busy = 1'b1;
        pulse_restart(1'b0);
      end
      1: begin
        instr_bus.restart = 1'b1;
        @(negedge clk);
        instr_bus.restart = 1'b0;
        instr_bus.busy    = 1'b1;
      end
      2: begin
        fork
          host_rmw(bank, line, $urandom_range(2));
          begin
            @(negedge clk);
            instr_bus.busy = 1'b1;
            pulse_restart(1'b0);
          end
        join
      end
      3: begin
        fork
          host_rmw(bank, line, $urandom_range(2));
          begin
            instr_bus.restart = 1'b1;
            @(negedge clk);
            instr_bus.restart = 1'b0;
            instr_bus.busy    = 1'b1;
          end
        join
      end
      default: begin
        fork
          host_drive(1'b1, 1'b0, bank, line, random_line());
          begin
            instr_bus.restart = 1'b1;
            @(negedge clk);
            instr_bus.restart = 1'b0;
            instr_bus.busy    = 1'b1;
          end
        join
      end
    endcase
  endtask

  task automatic run_once();
    int target;
    int swaps_left;
    int limit;

    // idle
    instr_bus.busy = 1'b0;
    consuming = 1'b0;
    host_enable = 1'b1;
    repeat ($urandom_range(20, 120)) @(negedge clk);
    host_pause();
    if ($urandom_range(3) == 0) randomize_env();
    if (!armed_model && $urandom_range(3) == 0) command(2);
    if ($urandom_range(4) == 0) command(0);

    // prime and run
    fast_mode     = ($urandom_range(2) == 0);
    ready_percent = $urandom_range(20, 95);
    target        = ($urandom_range(3) == 0) ? ProgDepth + 1 : $urandom_range(1, 600);
    swaps_left    = $urandom_range(3);
    prime($urandom_range(4));
    consuming   = 1'b1;
    host_enable = 1'b1;
    limit       = cycle + RunCycleLimit;
    while (!run_finished && run_count < target && cycle < limit) begin
      if (swaps_left > 0 && swap_ready && $urandom_range(15) == 0) begin
        pulse_restart(1'b1);
        swaps_left--;
        if (fast_mode && $urandom_range(1) == 0) target = ProgDepth + 1;
      end else if (target <= ProgDepth && $urandom_range(150) == 0) begin
        pulse_restart(1'b0);
      end else if (!armed_model && $urandom_range(40) == 0) begin
        command(0);
      end else if (armed_model && $urandom_range(400) == 0) begin
        command(1);
      end else begin
        @(negedge clk);
      end
    end
    if (target == ProgDepth + 1 && !run_finished) fail("run did not reach the past-end halt");

    // drain with the queue stalled, then idle
    consuming = 1'b0;
    repeat ($urandom_range(0, 8)) @(negedge clk);
    if (run_finished) begin
      repeat (8) @(negedge clk);
      if (instr_bus.valid) fail("instruction offered after the past-end halt");
    end
    host_pause();
    instr_bus.busy = 1'b0;
    @(negedge clk);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rst_n               = 1'b0;
    cycle               = 0;
    errors              = 0;
    instr_bus.restart   = 1'b0;
    instr_bus.swap      = 1'b0;
    instr_bus.busy      = 1'b0;
    arm                 = 1'b0;
    disarm              = 1'b0;
    bank_write          = 1'b0;
    bank_value          = 1'b0;
    consuming           = 1'b0;
    fast_mode           = 1'b0;
    instructions        = 0;
    halts               = 0;
    swaps               = 0;
    drains              = 0;
    refusals            = 0;
    drains_through_lock = 0;
    max_latency         = 0;
    max_drain_latency   = 0;
    randomize_env();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // fill both banks
    for (int bank = 0; bank < Banks; bank++) begin
      for (int line = 0; line < ProgLines; line++) begin
        host_drive(1'b1, 1'b0, 1'(bank), ProgLineAddrWidth'(line), random_line());
      end
    end
    repeat (4) @(negedge clk);

    for (int run = 0; run < Runs; run++) begin
      run_once();
    end
    repeat (8) @(negedge clk);

    $display("instructions %0d, halts %0d, swaps %0d, drains %0d, refusals %0d", instructions,
             halts, swaps, drains, refusals);
    $display("write halves accepted through a lock %0d", drains_through_lock);
    $display("restart latency %0d, after a drain %0d", max_latency, max_drain_latency);
    if (swaps == 0 || drains == 0 || refusals == 0 || drains_through_lock == 0)
      fail("a scenario was never reached");
    if (errors != 0) begin
      $display("FAIL kq_fetch_tb: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS kq_fetch_tb");
    $finish;
  end

endmodule
