// =============================================================================
// kq_env_tb.sv : envelope engines and memory against a reference
// =============================================================================

module kq_env_tb;
  import kq_pkg::*;

  localparam int ResetCycles = 4;
  localparam int RunsPerBatch = 30;
  localparam int Batches = 2;
  localparam int MinRunCycles = 200;
  localparam int MaxRunCycles = 2500;
  localparam int DrainCycles = 16;
  localparam int MinPrimedCycles = 4;
  localparam int MaxPrimedCycles = 9;
  localparam int PipeDepth = 9;
  localparam int PhasorDepth = 5;
  localparam int Ring = 16;
  localparam int WatchdogCycles = 600000;
  localparam int MaxReports = 20;

  localparam int IdleChannel = 0;
  localparam int PrimedChannel = 1;
  localparam int RunningChannel = 2;
  localparam int DrainingChannel = 3;

  localparam int MinEachStretch = 20;
  localparam int MinHeld = 200;
  localparam int MinSlewLimited = 2000;
  localparam int MinSaturated = 20;
  localparam int MinDropped = RunsPerBatch;
  localparam int SweepFirst = -5;
  localparam int SweepLast = 8;
  localparam int SweepHold = 12;
  localparam int RmwGap = 3;
  localparam int MinRefused = 50;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  // ===========================================================================
  // Clock, watchdog and error reports
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial
    forever begin
      @(posedge clk);
      if (cycle > WatchdogCycles) begin
        $display("FAIL kq_env_tb: watchdog expired at cycle %0d", cycle);
        $fatal(1);
      end
    end

  function automatic void report(input string text);
    errors++;
    if (errors <= MaxReports) begin
      $display("FAIL cycle %0d: %s", cycle, text);
    end
  endfunction

  // ===========================================================================
  // Reference arithmetic
  // ===========================================================================

  function automatic longint rnd(input longint value, input int shift);
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic longint sat16(input longint value);
    if (value > 32767) begin
      return 32767;
    end else if (value < -32768) begin
      return -32768;
    end
    return value;
  endfunction

  function automatic longint clamp(input longint value, input longint low, input longint high);
    if (value < low) begin
      return low;
    end else if (value > high) begin
      return high;
    end
    return value;
  endfunction

  // ===========================================================================
  // Reference memory and descriptors
  // ===========================================================================

  longint env_ref    [ EnvDepth];
  longint start_ref  [NumEnvIds];
  longint length_ref [NumEnvIds];
  longint stretch_ref[NumEnvIds];
  int     count_ref;

  function automatic longint envelope(input int id, input longint n);
    longint s;
    longint idx;
    longint r;
    longint last;
    longint a;
    longint b;
    longint frac;

    if (id == 0) begin
      return 32768;
    end
    s    = stretch_ref[id];
    idx  = n / s;
    r    = n % s;
    last = length_ref[id] - 1;
    a    = env_ref[int'(start_ref[id]+((idx < last) ? idx : last))];
    b    = env_ref[int'(start_ref[id]+((idx + 1 < last) ? idx + 1 : last))];
    frac = r * ((131072 + s) / (2 * s));
    return a + rnd((b - a) * frac, 16);
  endfunction

  function automatic logic [LineWidth-1:0] env_line(input int line);
    logic [LineWidth-1:0] data;
    for (int x = 0; x < EnvPerLine; x++) begin
      data[16*x+:16] = 16'(env_ref[EnvPerLine*line+x]);
    end
    return data;
  endfunction

  function automatic logic [LineWidth-1:0] desc_line(input int line);
    logic [LineWidth-1:0] data;
    data = '0;
    for (int j = 0; j < 4; j++) begin
      automatic int id = 4 * line + j;
      if (id != 0) begin
        data[64*j+:14]    = 14'(start_ref[id]);
        data[64*j+16+:15] = 15'(length_ref[id]);
        data[64*j+32+:4]  = 4'(stretch_ref[id] - 1);
      end
    end
    return data;
  endfunction

  function automatic longint draw_sample();
    case ($urandom_range(
        9
    ))
      0:       return -32768;
      1:       return 32767;
      default: return longint'($signed(16'($urandom)));
    endcase
  endfunction

  function automatic longint draw_amp();
    case ($urandom_range(
        7
    ))
      0:       return -32768;
      1:       return 32767;
      2:       return longint'($urandom_range(255)) - 128;
      default: return longint'($signed(16'($urandom)));
    endcase
  endfunction

  // ===========================================================================
  // Memory unit
  // ===========================================================================

  kq_env_if env_bus[NumChannels] ();
  kq_mem_if copy_bus[NumChannels] ();
  kq_env_share_if share ();
  kq_mem_if mem ();
  kq_reg_if regs ();
  kq_run_if run ();

  logic [NumChannels-1:0] channel_busy;
  logic [NumChannels-1:0] channel_prime;
  logic [NumChannels-1:0] force_busy;
  logic [NumChannels-1:0] force_prime;
  logic [NumChannels-1:0] prime;

  assign run.busy    = channel_busy | force_busy;
  assign run.halted  = '0;
  assign run.done    = '0;
  assign run.stopped = '0;
  assign prime       = channel_prime | force_prime;

  kq_env_host u_host (
      .clk   (clk),
      .rst_n (rst_n),
      .prime (prime),
      .run   (run),
      .regs  (regs),
      .host  (mem),
      .copies(copy_bus),
      .share (share)
  );

  env_desc_t [NumEnvIds-1:0] copy_desc[NumChannels];

  for (genvar c = 0; c < NumChannels; c++) begin : g_copy
    assign copy_desc[c] = env_bus[c].desc;

    kq_env_mem #(
        .Responder(c == 0)
    ) u_mem (
        .clk  (clk),
        .rst_n(rst_n),
        .env  (env_bus[c]),
        .host (copy_bus[c]),
        .share(share)
    );
  end

  // ===========================================================================
  // Host bus monitor
  // ===========================================================================

  bit                      rsp_expect      [4];
  bit                      rsp_expect_error[4];
  logic [   LineWidth-1:0] rsp_expect_data [4];
  bit                      ack_expect      [2];
  bit                      ack_expect_error[2];
  logic [RegDataWidth-1:0] ack_expect_data [2];
  int                      dropped;
  int                      sweeps;
  int                      sweeps_landed;
  int                      refused;
  bit                      locked_model;

  // Expectations are taken at the rising edge, when every driver has settled.
  initial
    forever begin
      int slot;
      bit busy_any;
      bit lock_now;
      bit locked;
      bit accept;
      bit hit;
      int line;

      @(posedge clk);
      cycle <= cycle + 1;
      slot                    = (cycle + 2) % 4;
      busy_any                = (run.busy != '0);
      lock_now                = busy_any || (prime != '0);
      locked                  = locked_model;

      rsp_expect[slot]        = 1'b0;
      rsp_expect_error[slot]  = 1'b0;
      rsp_expect_data[slot]   = '0;
      ack_expect[(cycle+1)%2] = 1'b0;

      if (!rst_n) begin
        locked_model = 1'b0;
      end else begin
        locked_model = lock_now;

        // memory bus
        if (mem.valid) begin
          line   = int'(mem.line);
          accept = !locked;
          if (mem.write && mem.rmw && !accept) begin
            dropped++;
          end
          if (!accept) begin
            refused++;
          end

          rsp_expect[slot]       = 1'b1;
          rsp_expect_error[slot] = !accept;
          if (accept && !mem.write) begin
            rsp_expect_data[slot] = mem.line[10] ? desc_line(line % 16) : env_line(line % 1024);
          end
          if (accept && mem.write && !mem.line[10]) begin
            for (int x = 0; x < EnvPerLine; x++) begin
              env_ref[EnvPerLine*(line%1024)+x] = longint'($signed(mem.wdata[16*x+:16]));
            end
          end
          if (accept && mem.write && mem.line[10]) begin
            for (int j = 0; j < 4; j++) begin
              automatic int id = 4 * (line % 16) + j;
              if (id != 0) begin
                start_ref[id]   = longint'(mem.wdata[64*j+:14]);
                length_ref[id]  = longint'(mem.wdata[64*j+16+:15]);
                stretch_ref[id] = longint'(mem.wdata[64*j+32+:4]) + 1;
              end
            end
          end
        end

        // register bus
        hit = regs.valid && (regs.addr[7:2] == 6'd0);
        ack_expect[(cycle+1)%2] = hit;
        ack_expect_error[(cycle+1)%2] = hit && regs.write && lock_now;
        ack_expect_data[(cycle+1)%2] = (hit && !regs.write) ? RegDataWidth'(count_ref) : '0;
        if (hit && regs.write && !lock_now && regs.wstrb[0]) begin
          count_ref = int'(regs.wdata[EnvIdWidth-1:0]);
        end
      end
    end

  initial
    forever begin
      int slot;
      int reg_slot;
      @(negedge clk);
      slot     = cycle % 4;
      reg_slot = cycle % 2;
      if (rst_n && cycle > ResetCycles + 2) begin
        if (mem.rsp_valid !== rsp_expect[slot] ||
          (rsp_expect[slot] && (mem.rsp_error !== rsp_expect_error[slot] ||
                                mem.rsp_rdata !== rsp_expect_data[slot]))) begin
          report($sformatf(
                 "memory response valid %b error %b, expected %b %b (data match %b)",
                 mem.rsp_valid,
                 mem.rsp_error,
                 rsp_expect[slot],
                 rsp_expect_error[slot],
                 mem.rsp_rdata === rsp_expect_data[slot]
                 ));
        end
        if (regs.ack !== ack_expect[reg_slot] ||
          (ack_expect[reg_slot] && (regs.error !== ack_expect_error[reg_slot] ||
                                    regs.rdata !== ack_expect_data[reg_slot] ||
                                    (regs.error && regs.error_code != ERR_REG_LOCKED)))) begin
          report($sformatf(
                 "register response ack %b error %b data %h, expected %b %b %h",
                 regs.ack,
                 regs.error,
                 regs.rdata,
                 ack_expect[reg_slot],
                 ack_expect_error[reg_slot],
                 ack_expect_data[reg_slot]
                 ));
        end
      end
    end

  // ===========================================================================
  // Bus drivers, called at a falling edge
  // ===========================================================================

  task automatic host_access(input bit write, input bit rmw, input int line,
                             input logic [LineWidth-1:0] data);
    mem.valid = 1'b1;
    mem.write = write;
    mem.rmw   = rmw;
    mem.line  = MemLineAddrWidth'(line);
    mem.wdata = data;
    @(negedge clk);
    mem.valid = 1'b0;
    mem.wdata = {LineWidth / 32{$urandom}};
  endtask

  task automatic reg_access(input bit write, input int offset, input int data,
                            input logic [3:0] strobe);
    regs.valid = 1'b1;
    regs.write = write;
    regs.addr  = RegEnvBase | 16'(offset);
    regs.wdata = data;
    regs.wstrb = strobe;
    @(negedge clk);
    regs.valid = 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic logic [LineWidth-1:0] random_env_line();
    logic [LineWidth-1:0] data;
    for (int x = 0; x < EnvPerLine; x++) begin
      data[16*x+:16] = 16'(draw_sample());
    end
    return data;
  endfunction

  // Stretch and length favour the edges of their ranges, and IDs 1 to 16 cover every stretch.
  function automatic logic [63:0] random_entry(input int id);
    logic [63:0] word;
    int          stretch;
    int          length;
    int          start;

    case ($urandom_range(
        3
    ))
      0:       stretch = 1;
      1:       stretch = 16;
      default: stretch = $urandom_range(1, 16);
    endcase
    if (id <= MaxStretch) begin
      stretch = id;
    end
    case ($urandom_range(
        5
    ))
      0:       length = $urandom_range(1, 5);
      1:       length = $urandom_range(1, 40);
      2:       length = $urandom_range(1, 600);
      3:       length = (EnvDepth >> $urandom_range(0, 6)) - $urandom_range(0, 1);
      default: length = $urandom_range(1, 3000);
    endcase
    case ($urandom_range(
        3
    ))
      0:       start = EnvDepth - length;
      1:       start = 16 * $urandom_range(0, (EnvDepth - length) / 16);
      default: start = $urandom_range(0, EnvDepth - length);
    endcase
    word = {$urandom, $urandom} & 64'h0000_000f_7fff_3fff;
    word[13:0] = 14'(start);
    word[30:16] = 15'(length);
    word[35:32] = 4'(stretch - 1);
    return word;
  endfunction

  task automatic program_memory();
    logic [LineWidth-1:0] data;

    // every envelope line, back to back
    for (int line = 0; line < EnvLines; line++) begin
      host_access(1'b1, 1'b0, line, random_env_line());
    end

    // descriptors, half by full lines and half by read-modify-write
    for (int line = 0; line < 16; line++) begin
      for (int j = 0; j < 4; j++) begin
        data[64*j+:64] = random_entry(4 * line + j);
      end
      host_access(1'b1, 1'b0, 1024 + line, data);
    end
    for (int line = 0; line < 16; line++) begin
      int j = $urandom_range(3);
      host_access(1'b0, 1'b1, 1024 + line, '0);
      idle(2);
      data = desc_line(line);
      data[64*j+:64] = random_entry(4 * line + j);
      host_access(1'b1, 1'b1, 1024 + line, data);
    end

    reg_access(1'b1, 0, $urandom_range(MaxStretch, NumEnvIds - 1), 4'hf);
    reg_access(1'b0, 0, 0, 0);
    idle(2);
  endtask

  task automatic read_back(input int reads);
    for (int n = 0; n < reads; n++) begin
      if ($urandom_range(3) == 0) begin
        host_access(1'b0, 1'b0, 1024 + $urandom_range(15), '0);
      end else begin
        host_access(1'b0, 1'($urandom_range(1)), $urandom_range(EnvLines - 1), '0);
      end
    end
    idle(2);
  endtask

  // ===========================================================================
  // Channels
  // ===========================================================================

  bit start_request[NumChannels];
  int channel_phase[NumChannels];
  int restarts_by_stretch[MaxStretch+1];
  int held_samples;
  int slew_limited;
  int saturated;

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    kq_ctrl_if ctrl_bus ();
    kq_iq_if #(.Width(SincosWidth)) phasor ();
    kq_iq_if #(.Width(SampleWidth)) out ();

    logic                 dc_mode;
    logic [SlewWidth-1:0] slew;
    logic                 busy_bit;
    logic                 prime_bit;

    assign channel_busy[c]  = busy_bit;
    assign channel_prime[c] = prime_bit;

    kq_env u_env (
        .clk    (clk),
        .rst_n  (rst_n),
        .ctrl   (ctrl_bus),
        .env_rd (env_bus[c]),
        .phasor (phasor),
        .dc_mode(dc_mode),
        .slew   (slew),
        .out    (out)
    );

    // Tasks use plain copies of the interface members because the simulator cannot resolve an
    // interface instance from a task inside a generate block.
    ctrl_t                                    ctrl_word;
    logic signed [Lanes-1:0][SincosWidth-1:0] cos_word;
    logic signed [Lanes-1:0][SincosWidth-1:0] sin_word;
    logic signed [Lanes-1:0][SampleWidth-1:0] out_i;
    logic signed [Lanes-1:0][SampleWidth-1:0] out_q;
    logic                                     out_zero;
    logic                                     out_clear;

    assign ctrl_bus.ctrl = ctrl_word;
    assign phasor.i      = cos_word;
    assign phasor.q      = sin_word;
    assign phasor.zero   = 1'b0;
    assign phasor.clear  = 1'b0;
    assign out_i         = out.i;
    assign out_q         = out.q;
    assign out_zero      = out.zero;
    assign out_clear     = out.clear;

    // channel and model state
    int     phase_left;
    int     run_left;
    int     instr_left;
    bit     on;
    longint amp;
    int     env_id;
    longint restart_cycle;
    longint level;

    // per-cycle records, indexed by cycle modulo Ring
    bit     record_mask   [Ring];
    bit     record_dc     [Ring];
    longint record_m      [Ring] [Lanes];
    longint record_dc_i   [Ring] [Lanes];
    longint cos_ring      [Ring] [Lanes];
    longint sin_ring      [Ring] [Lanes];

    function automatic longint draw_sincos();
      case ($urandom_range(
          9
      ))
        0:       return -131071;
        1:       return 131071;
        default: return longint'($urandom_range(262142)) - 131071;
      endcase
    endfunction

    task automatic check_output();
      int slot;
      longint expect_i;
      longint expect_q;

      slot = (cycle - PipeDepth) % Ring;
      if (out_zero !== record_mask[slot] || out_clear !== record_mask[slot]) begin
        report($sformatf("channel %0d mask %b, expected %b", c, out_zero, record_mask[slot]));
      end
      for (int k = 0; k < Lanes; k++) begin
        if (record_mask[slot]) begin
          expect_i = 0;
          expect_q = 0;
        end else if (record_dc[slot]) begin
          expect_i = record_dc_i[slot][k];
          expect_q = 0;
        end else begin
          expect_i = sat16(rnd(record_m[slot][k] * cos_ring[slot][k], 17));
          expect_q = sat16(rnd(record_m[slot][k] * sin_ring[slot][k], 17));
          if (expect_i != rnd(record_m[slot][k] * cos_ring[slot][k], 17)) begin
            saturated++;
          end
        end
        if (longint'($signed(
                out_i[k]
            )) != expect_i || longint'($signed(
                out_q[k]
            )) != expect_q) begin
          report($sformatf(
                 "channel %0d lane %0d I %0d Q %0d, expected %0d %0d",
                 c,
                 k,
                 longint'($signed(
                     out_i[k]
                 )),
                 longint'($signed(
                     out_q[k]
                 )),
                 expect_i,
                 expect_q
                 ));
        end
      end
    endtask

    task automatic drive_cycle();
      ctrl_t  word;
      bit     active;
      bit     live;
      int     slot;
      longint e;
      longint y;
      longint n;

      word = ctrl_t'($bits(ctrl_t)'({$urandom, $urandom, $urandom, $urandom}));
      word.env_restart = 1'b0;
      active = 1'b0;
      prime_bit = 1'b0;

      // run phases
      case (channel_phase[c])
        IdleChannel: begin
          if (start_request[c]) begin
            start_request[c] = 1'b0;
            prime_bit        = 1'b1;
            channel_phase[c] = PrimedChannel;
            phase_left       = $urandom_range(MinPrimedCycles, MaxPrimedCycles);
          end
        end
        PrimedChannel: begin
          phase_left--;
          if (phase_left == 0) begin
            channel_phase[c] = RunningChannel;
            run_left         = $urandom_range(MinRunCycles, MaxRunCycles);
            instr_left       = 0;
            on               = 1'b0;
            amp              = 0;
          end
        end
        default: ;
      endcase

      // The prime cycle itself is not busy yet, as in the time base.
      busy_bit = (channel_phase[c] != IdleChannel) && !prime_bit;

      if (channel_phase[c] == RunningChannel) begin
        active = 1'b1;
        if (instr_left == 0) begin
          int kind = $urandom_range(99);
          if (kind < 40) begin
            on = 1'b1;
            word.env_restart = 1'b1;
            env_id = ($urandom_range(6) == 0 || count_ref == 0) ? 0 : $urandom_range(1, count_ref);
            restart_cycle = longint'(cycle);
            if ($urandom_range(1) == 1) begin
              amp = draw_amp();
            end
            restarts_by_stretch[(env_id==0)?0 : int'(stretch_ref[env_id])]++;
          end else if (kind < 55) begin
            on = 1'b0;
            if ($urandom_range(1) == 1) begin
              amp = draw_amp();
            end
          end
          case ($urandom_range(
              19
          ))
            0:       instr_left = $urandom_range(61, 400);
            1, 2, 3: instr_left = $urandom_range(7, 60);
            default: instr_left = $urandom_range(1, 6);
          endcase
        end
        instr_left--;
        run_left--;
      end else if (channel_phase[c] == IdleChannel) begin
        on = 1'($urandom_range(1));
      end

      // resolved descriptor, as the decoder would pass it
      if (word.env_restart) begin
        word.env = env_bus[c].desc[env_id];
        if (env_id == 0) begin
          if (!word.env.flat) begin
            report($sformatf("channel %0d descriptor 0 not flat", c));
          end
        end else if (word.env.flat || longint'(word.env.start) != start_ref[env_id] ||
                     longint'(word.env.length) != length_ref[env_id] ||
                     longint'(word.env.stretch) != stretch_ref[env_id]) begin
          report($sformatf("channel %0d descriptor %0d decoded wrongly", c, env_id));
        end
      end

      word.active       = active;
      word.on           = on;
      word.amp          = AmpWidth'(amp);
      ctrl_word         = word;

      // reference samples of this cycle
      live              = active && on;
      slot              = cycle % Ring;
      record_mask[slot] = !active;
      record_dc[slot]   = dc_mode;
      y                 = level;
      for (int k = 0; k < Lanes; k++) begin
        n = 4 * (longint'(cycle) - restart_cycle) + longint'(k);
        e = live ? envelope(env_id, n) : 0;
        if (live && env_id != 0 && n / stretch_ref[env_id] >= length_ref[env_id] - 1) begin
          held_samples++;
        end
        if (!live) begin
          level = 0;
        end else if (slew == '0) begin
          level = amp;
        end else begin
          level = clamp(
              amp,
              y - longint'(k) * longint'(slew) - longint'(slew),
              y + longint'(k) * longint'(slew) + longint'(slew)
          );
          if (dc_mode && level != amp) begin
            slew_limited++;
          end
        end
        record_m[slot][k]    = sat16(rnd(amp * e, 15));
        record_dc_i[slot][k] = sat16(rnd(level * e, 15));
        cos_ring[slot][k]    = draw_sincos();
        sin_ring[slot][k]    = draw_sincos();
      end

      // phasor of the samples from PhasorDepth cycles ago
      slot = (cycle - PhasorDepth) % Ring;
      for (int k = 0; k < Lanes; k++) begin
        cos_word[k] = SincosWidth'(cos_ring[slot][k]);
        sin_word[k] = SincosWidth'(sin_ring[slot][k]);
      end

      // run end
      if (channel_phase[c] == RunningChannel && run_left == 0) begin
        channel_phase[c] = DrainingChannel;
        phase_left = DrainCycles;
      end else if (channel_phase[c] == DrainingChannel) begin
        phase_left--;
        if (phase_left == 0) begin
          channel_phase[c] = IdleChannel;
        end
      end
    endtask

    initial begin
      for (int slot = 0; slot < Ring; slot++) begin
        record_mask[slot] = 1'b1;
        record_dc[slot]   = 1'b0;
        for (int k = 0; k < Lanes; k++) begin
          record_m[slot][k]    = 0;
          record_dc_i[slot][k] = 0;
          cos_ring[slot][k]    = 0;
          sin_ring[slot][k]    = 0;
        end
      end
    end

    initial
      forever begin
        @(negedge clk);
        if (cycle >= PipeDepth) begin
          check_output();
        end
        if (!rst_n) begin
          channel_phase[c] = IdleChannel;
          start_request[c] = 1'b0;
          busy_bit         = 1'b0;
          prime_bit        = 1'b0;
          level            = 0;
          on               = 1'b0;
          amp              = 0;
          env_id           = 0;
          restart_cycle    = longint'(cycle);
        end
        drive_cycle();
        if (!rst_n) begin
          record_mask[cycle%Ring] = 1'b1;
        end
      end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic wait_all_idle();
    bit busy;
    do begin
      @(negedge clk);
      busy = 1'b0;
      for (int c = 0; c < NumChannels; c++) begin
        busy |= (channel_phase[c] != IdleChannel) || start_request[c];
      end
    end while (busy);
    idle(PipeDepth);
  endtask

  task automatic lock_checks();
    int line;

    // rmw read while free, lock, then the write half is dropped
    line = $urandom_range(EnvLines - 1);
    host_access(1'b0, 1'b1, line, '0);
    force_prime = NumChannels'(1) << $urandom_range(NumChannels - 1);
    idle(1);
    force_busy  = force_prime;
    force_prime = '0;
    idle(1);
    host_access(1'b1, 1'b1, line, random_env_line());

    // refused while busy
    host_access(1'b1, 1'b0, $urandom_range(EnvLines - 1), random_env_line());
    host_access(1'b0, 1'b0, $urandom_range(EnvLines - 1), '0);
    host_access(1'b1, 1'b0, 1024 + $urandom_range(15), {8{$urandom}});
    host_access(1'b0, 1'b1, 1024 + 1, '0);
    idle(2);
    host_access(1'b1, 1'b1, 1024 + 1, {8{$urandom}});
    reg_access(1'b1, 0, $urandom_range(63), 4'hf);
    reg_access(1'b0, 0, 0, 0);
    reg_access(1'b0, 4, 0, 0);
    idle(2);

    force_busy = '0;
    idle(2);
    reg_access(1'b1, 0, $urandom_range(63), 4'he);
    reg_access(1'b1, 0, $urandom_range(MaxStretch, NumEnvIds - 1), 4'hf);

    // lock edges, one access in each cycle from the prime to the release
    force_prime = NumChannels'(1) << $urandom_range(NumChannels - 1);
    host_access(1'b0, 1'b0, $urandom_range(EnvLines - 1), '0);
    force_busy  = force_prime;
    force_prime = '0;
    host_access(1'b0, 1'b0, $urandom_range(EnvLines - 1), '0);
    reg_access(1'b0, 0, 0, 0);
    force_busy = '0;
    host_access(1'b0, 1'b0, $urandom_range(EnvLines - 1), '0);
    host_access(1'b0, 1'b0, $urandom_range(EnvLines - 1), '0);
    read_back(50);
  endtask

  // ===========================================================================
  // Writes swept across a prime
  // ===========================================================================

  function automatic env_desc_t entry_of(input logic [63:0] word);
    env_desc_t entry;
    entry.flat    = 1'b0;
    entry.start   = word[13:0];
    entry.length  = word[30:16];
    entry.stretch = StretchWidth'(word[35:32]) + 1'b1;
    return entry;
  endfunction

  function automatic bit table_matches(input int c, input int line,
                                       input logic [LineWidth-1:0] data);
    for (int j = 0; j < 4; j++) begin
      if (4 * line + j != 0 && copy_desc[c][4*line+j] != entry_of(data[64*j+:64])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A line write, or the write half of a read-modify-write, is placed in cycle
  // offset of the prime. It must land exactly when it reaches the copies before
  // the lock, so that the first decode in the cycle after the prime sees it whole.
  task automatic sweep_one(input int offset, input bit rmw, input bit descriptor);
    logic [NumChannels-1:0] mask;
    logic [  LineWidth-1:0] old_data;
    logic [  LineWidth-1:0] new_data;
    bit                     landed;
    bit                     error_seen;
    int                     line;

    mask = NumChannels'(1) << $urandom_range(NumChannels - 1);
    line = descriptor ? $urandom_range(15) : $urandom_range(EnvLines - 1);
    old_data = descriptor ? desc_line(line) : env_line(line);
    new_data = old_data;
    for (int j = 0; j < 4; j++) begin
      new_data[64*j+:64] = descriptor ? random_entry(4 * line + j) : 64'({$urandom, $urandom});
    end
    landed     = (offset <= 0);
    error_seen = 1'b0;

    for (int t = SweepFirst - RmwGap - 1; t <= SweepHold; t++) begin
      force_prime = (t == 0) ? mask : '0;
      force_busy  = (t >= 1 && t < SweepHold - 1) ? mask : '0;
      mem.valid   = 1'b0;
      if (rmw && t == offset - RmwGap) begin
        mem.valid = 1'b1;
        mem.write = 1'b0;
        mem.rmw   = 1'b1;
        mem.line  = MemLineAddrWidth'((descriptor ? 1024 : 0) + line);
      end
      if (t == offset) begin
        mem.valid = 1'b1;
        mem.write = 1'b1;
        mem.rmw   = rmw;
        mem.line  = MemLineAddrWidth'((descriptor ? 1024 : 0) + line);
        mem.wdata = new_data;
      end
      if (t == offset + MemRspLatency) begin
        error_seen = mem.rsp_error;
      end

      // first decode of the run, then every cycle under the lock
      if (descriptor && t >= 1 && t < SweepHold) begin
        for (int c = 0; c < NumChannels; c++) begin
          if (!table_matches(c, line, landed ? new_data : old_data)) begin
            report($sformatf(
                   "sweep offset %0d rmw %b: copy %0d differs in cycle %0d, landed %b",
                   offset,
                   rmw,
                   c,
                   t,
                   landed
                   ));
          end
        end
      end
      @(negedge clk);
    end
    force_prime = '0;
    force_busy  = '0;
    mem.valid   = 1'b0;

    if (error_seen == landed) begin
      report($sformatf(
             "sweep offset %0d rmw %b descriptor %b: error %b, expected %b",
             offset,
             rmw,
             descriptor,
             error_seen,
             !landed
             ));
    end
    idle(2);

    // the envelope line is compared by the bus monitor
    if (!descriptor) begin
      host_access(1'b0, 1'b0, line, '0);
      idle(2);
    end
    sweeps++;
    if (landed) begin
      sweeps_landed++;
    end
  endtask

  task automatic start_sweep();
    for (int offset = SweepFirst; offset <= SweepLast; offset++) begin
      for (int kind = 0; kind < 4; kind++) begin
        sweep_one(offset, kind[0], kind[1]);
      end
    end
  endtask

  task automatic run_batch(input int runs);
    for (int run_index = 0; run_index < runs; run_index++) begin
      logic [NumChannels-1:0] chosen;
      int                     line;

      wait_all_idle();
      chosen = NumChannels'($urandom) | (NumChannels'(1) << $urandom_range(NumChannels - 1));
      for (int c = 0; c < NumChannels; c++) begin
        if (chosen[c]) begin
          set_mode(c, $urandom_range(2) != 0, draw_slew());
        end
      end

      // a few host updates between runs
      repeat ($urandom_range(
          3
      )) begin
        host_access(1'b1, 1'b0, $urandom_range(EnvLines - 1), random_env_line());
      end

      // The write half of this read-modify-write meets the lock and is dropped.
      line = $urandom_range(EnvLines - 1);
      host_access(1'b0, 1'b1, line, '0);
      for (int c = 0; c < NumChannels; c++) begin
        if (chosen[c]) begin
          start_request[c] = 1'b1;
        end
      end
      idle(2);
      host_access(1'b1, 1'b1, line, random_env_line());

      // refused traffic while the engines read
      idle(20);
      repeat ($urandom_range(
          1, 5
      )) begin
        case ($urandom_range(
            3
        ))
          0: host_access(1'b1, 1'b0, $urandom_range(EnvLines - 1), random_env_line());
          1: host_access(1'b0, 1'($urandom_range(1)), $urandom_range(2047), '0);
          2: host_access(1'b1, 1'b1, $urandom_range(2047), random_env_line());
          default: reg_access(1'b1, 0, $urandom_range(63), 4'hf);
        endcase
      end
    end
    wait_all_idle();
  endtask

  function automatic int draw_slew();
    case ($urandom_range(
        5
    ))
      0:       return 0;
      1:       return $urandom_range(1, 16);
      2:       return 65535;
      default: return $urandom_range(1, 3000);
    endcase
  endfunction

  task automatic set_mode(input int c, input bit dc, input int rate);
    case (c)
      0: begin
        g_channel[0].dc_mode = dc;
        g_channel[0].slew = SlewWidth'(rate);
      end
      1: begin
        g_channel[1].dc_mode = dc;
        g_channel[1].slew = SlewWidth'(rate);
      end
      2: begin
        g_channel[2].dc_mode = dc;
        g_channel[2].slew = SlewWidth'(rate);
      end
      3: begin
        g_channel[3].dc_mode = dc;
        g_channel[3].slew = SlewWidth'(rate);
      end
      4: begin
        g_channel[4].dc_mode = dc;
        g_channel[4].slew = SlewWidth'(rate);
      end
      5: begin
        g_channel[5].dc_mode = dc;
        g_channel[5].slew = SlewWidth'(rate);
      end
      6: begin
        g_channel[6].dc_mode = dc;
        g_channel[6].slew = SlewWidth'(rate);
      end
      default: begin
        g_channel[7].dc_mode = dc;
        g_channel[7].slew = SlewWidth'(rate);
      end
    endcase
  endtask

  task automatic reset_unit();
    rst_n = 1'b0;
    idle(ResetCycles);
    for (int id = 0; id < NumEnvIds; id++) begin
      start_ref[id]   = 0;
      length_ref[id]  = 0;
      stretch_ref[id] = 1;
    end
    count_ref = 0;
    rst_n = 1'b1;
    idle(2);
  endtask

  initial begin
    cycle       = 0;
    errors      = 0;
    rst_n       = 1'b0;
    force_busy  = '0;
    force_prime = '0;
    for (int c = 0; c < NumChannels; c++) begin
      set_mode(c, 1'b0, 0);
    end
    mem.valid  = 1'b0;
    mem.write  = 1'b0;
    mem.rmw    = 1'b0;
    mem.line   = '0;
    mem.wdata  = '0;
    regs.valid = 1'b0;
    regs.write = 1'b0;
    regs.addr  = '0;
    regs.wdata = '0;
    regs.wstrb = '0;

    @(negedge clk);
    reset_unit();
    program_memory();
    read_back(200);
    lock_checks();
    start_sweep();
    run_batch(RunsPerBatch);

    // reset in between keeps the envelope but clears descriptors and count
    for (int batch = 1; batch < Batches; batch++) begin
      reset_unit();
      read_back(20);
      program_memory();
      run_batch(RunsPerBatch);
    end

    // coverage
    for (int s = 1; s <= MaxStretch; s++) begin
      if (restarts_by_stretch[s] < MinEachStretch) begin
        report($sformatf("stretch %0d restarted only %0d times", s, restarts_by_stretch[s]));
      end
    end
    if (held_samples < MinHeld || slew_limited < MinSlewLimited || saturated < MinSaturated ||
        dropped < MinDropped || refused < MinRefused) begin
      report($sformatf(
             "coverage: held %0d, slew limited %0d, saturated %0d, dropped %0d, refused %0d",
             held_samples,
             slew_limited,
             saturated,
             dropped,
             refused
             ));
    end

    if (sweeps_landed == 0 || sweeps_landed == sweeps) begin
      report($sformatf("sweep: %0d of %0d writes landed", sweeps_landed, sweeps));
    end

    if (errors == 0) begin
      $display("PASS kq_env_tb (%0d cycles, %0d flat restarts, %0d held, %0d slew limited)", cycle,
               restarts_by_stretch[0], held_samples, slew_limited);
      $finish;
    end else begin
      $display("FAIL kq_env_tb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
