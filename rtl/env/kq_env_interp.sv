// =============================================================================
// kq_env_interp.sv : envelope position, window reads and interpolation
// =============================================================================

module kq_env_interp
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input env_desc_t desc,
    input logic      restart,
    input logic      live,

    output logic                        rd_valid,
    output logic [EnvLineAddrWidth-1:0] rd_line,
    input  logic [     2*LineWidth-1:0] rd_data,

    output logic                                live_s4,
    output logic [Lanes-1:0][EnvScaleWidth-1:0] envelope
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int OffsetWidth = $clog2(EnvPerLine);
  localparam int SelectWidth = $clog2(2 * EnvPerLine);
  localparam int RemWidth = $clog2(MaxStretch);
  localparam int StepWidth = $clog2(Lanes + 1);
  localparam int RoomWidth = $clog2(EnvWindow);
  localparam int MultipleWidth = StretchWidth + StepWidth;
  localparam int RecipWidth = EnvFracWidth + 1;
  localparam int DiffWidth = EnvSampleWidth + 1;
  localparam int InterpWidth = DiffWidth + EnvFracWidth + 1;

  localparam int InterpShift = EnvFracWidth;

  localparam logic [RoomWidth-1:0] MaxRoom = RoomWidth'(EnvWindow - 1);
  localparam logic signed [EnvScaleWidth-1:0] FlatLevel = EnvScaleWidth'(1 << 15);

  typedef struct packed {
    logic [StepWidth-1:0] step;
    logic [RemWidth-1:0]  rem;
  } split_t;

  // ===========================================================================
  // Arithmetic helpers
  // ===========================================================================

  // (rem + offset) divided by the stretch, with rem below the stretch
  function automatic split_t split_lane(input logic [RemWidth-1:0] rem,
                                        input logic [StepWidth-1:0] offset,
                                        input logic [StretchWidth-1:0] stretch);
    logic   [MultipleWidth-1:0] total;
    logic   [MultipleWidth-1:0] multiple[Lanes+1];
    split_t                     result;

    total = MultipleWidth'(rem) + MultipleWidth'(offset);
    for (int m = 0; m <= Lanes; m++) begin
      multiple[m] = MultipleWidth'(m) * MultipleWidth'(stretch);
    end

    result.step = '0;
    for (int m = 1; m <= Lanes; m++) begin
      if (total >= multiple[m]) begin
        result.step = StepWidth'(m);
      end
    end
    result.rem = RemWidth'(total - multiple[result.step]);
    return result;
  endfunction

  // round(65536 / s), ties up
  function automatic logic [RecipWidth-1:0] reciprocal(input logic [StretchWidth-1:0] stretch);
    case (stretch)
      5'd1:    return 17'd65536;
      5'd2:    return 17'd32768;
      5'd3:    return 17'd21845;
      5'd4:    return 17'd16384;
      5'd5:    return 17'd13107;
      5'd6:    return 17'd10923;
      5'd7:    return 17'd9362;
      5'd8:    return 17'd8192;
      5'd9:    return 17'd7282;
      5'd10:   return 17'd6554;
      5'd11:   return 17'd5958;
      5'd12:   return 17'd5461;
      5'd13:   return 17'd5041;
      5'd14:   return 17'd4681;
      5'd15:   return 17'd4369;
      default: return 17'd4096;
    endcase
  endfunction

  // ===========================================================================
  // Stage 0: envelope position and memory request
  // ===========================================================================

  // Position of lane 0 in the next cycle, used when it does not restart
  logic                      flat_q;
  logic   [StretchWidth-1:0] stretch_q;
  logic   [    RemWidth-1:0] rem_q;
  logic   [EnvAddrWidth-1:0] addr_q;
  logic   [EnvAddrWidth-1:0] last_q;

  // restart from sample 0
  logic   [ EnvLenWidth-1:0] span_new;
  split_t                    advance_new;
  logic   [   StepWidth-1:0] step_new;
  logic   [EnvAddrWidth-1:0] addr_next_new;
  logic   [EnvAddrWidth-1:0] last_new;

  assign span_new = desc.length - 1'b1;
  assign advance_new = split_lane('0, StepWidth'(Lanes), desc.stretch);
  assign step_new      = (EnvLenWidth'(advance_new.step) > span_new) ? span_new[StepWidth-1:0]
                                                                     : advance_new.step;
  assign addr_next_new = desc.start + EnvAddrWidth'(step_new);
  assign last_new = desc.start + span_new[EnvAddrWidth-1:0];

  // carry on, holding the last sample
  split_t                    advance_hold;
  logic   [  EnvAddrWidth:0] reach;
  logic   [EnvAddrWidth-1:0] addr_next_hold;

  assign advance_hold   = split_lane(rem_q, StepWidth'(Lanes), stretch_q);
  assign reach          = {1'b0, addr_q} + (EnvAddrWidth + 1)'(advance_hold.step);
  assign addr_next_hold = (reach > {1'b0, last_q}) ? last_q : reach[EnvAddrWidth-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flat_q    <= 1'b1;
      stretch_q <= StretchWidth'(1);
      rem_q     <= '0;
      addr_q    <= '0;
      last_q    <= '0;
    end else if (restart) begin
      flat_q    <= desc.flat;
      stretch_q <= desc.stretch;
      rem_q     <= advance_new.rem;
      addr_q    <= addr_next_new;
      last_q    <= last_new;
    end else begin
      rem_q  <= advance_hold.rem;
      addr_q <= addr_next_hold;
    end
  end

  // this cycle
  logic                    flat_now;
  logic [StretchWidth-1:0] stretch_now;
  logic [    RemWidth-1:0] rem_now;
  logic [EnvAddrWidth-1:0] addr_now;
  logic [EnvAddrWidth-1:0] distance_hold;
  logic [   RoomWidth-1:0] room_now;

  assign flat_now      = restart ? desc.flat : flat_q;
  assign stretch_now   = restart ? desc.stretch : stretch_q;
  assign rem_now       = restart ? '0 : rem_q;
  assign addr_now      = restart ? desc.start : addr_q;
  assign distance_hold = last_q - addr_q;

  always_comb begin
    if (restart) begin
      room_now = (span_new > EnvLenWidth'(MaxRoom)) ? MaxRoom : span_new[RoomWidth-1:0];
    end else begin
      room_now = (distance_hold > EnvAddrWidth'(MaxRoom)) ? MaxRoom : distance_hold[RoomWidth-1:0];
    end
  end

  // The request leaves in stage 0 through the restart mux only, because the line address of a
  // continuing envelope is computed a cycle ahead. Its data returns in stage 2.
  assign rd_valid = live && !flat_now;
  assign rd_line  = addr_now[EnvAddrWidth-1:OffsetWidth];

  // ===========================================================================
  // Stage 1: lane index and remainder
  // ===========================================================================

  split_t                    lane_now   [Lanes];
  logic   [   StepWidth-1:0] step_s1    [Lanes];
  logic   [    RemWidth-1:0] rem_s1     [Lanes];
  logic   [ OffsetWidth-1:0] offset_s1;
  logic   [   RoomWidth-1:0] room_s1;
  logic   [StretchWidth-1:0] stretch_s1;

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      lane_now[k] = split_lane(rem_now, StepWidth'(k), stretch_now);
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < Lanes; k++) begin
      step_s1[k] <= lane_now[k].step;
      rem_s1[k]  <= lane_now[k].rem;
    end
    offset_s1  <= addr_now[OffsetWidth-1:0];
    room_s1    <= room_now;
    stretch_s1 <= stretch_now;
  end

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  logic [4:1] live_pipe;
  logic [2:1] flat_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_pipe <= '0;
      flat_pipe <= '1;
    end else begin
      live_pipe <= {live_pipe[3:1], live};
      flat_pipe <= {flat_pipe[1], flat_now};
    end
  end

  assign live_s4 = live_pipe[4];

  // ===========================================================================
  // Stage 2: fraction and window selects (memory read)
  // ===========================================================================

  logic [EnvFracWidth-1:0] frac_s2[Lanes];
  logic [ SelectWidth-1:0] low_s2 [Lanes];
  logic [ SelectWidth-1:0] high_s2[Lanes];

  // Note that r * R(s) stays below 2^16 for every stretch, so the top bit is dropped.
  always_ff @(posedge clk) begin
    for (int k = 0; k < Lanes; k++) begin
      frac_s2[k] <= EnvFracWidth'(rem_s1[k] * reciprocal(stretch_s1));
      low_s2[k] <= SelectWidth'(offset_s1) +
          SelectWidth'((RoomWidth'(step_s1[k]) > room_s1) ? room_s1 : RoomWidth'(step_s1[k]));
      high_s2[k] <= SelectWidth'(offset_s1) +
          SelectWidth'((RoomWidth'(step_s1[k]) >= room_s1) ? room_s1
                                                           : RoomWidth'(step_s1[k] + 1'b1));
    end
  end

  // ===========================================================================
  // Stage 3: window samples and slopes
  // ===========================================================================

  logic        [ 2*EnvPerLine-1:0][EnvSampleWidth-1:0] line_pair;

  logic signed [EnvScaleWidth-1:0]                     base_s3   [Lanes];
  logic signed [    DiffWidth-1:0]                     diff_s3   [Lanes];
  logic        [ EnvFracWidth-1:0]                     frac_s3   [Lanes];

  assign line_pair = rd_data;

  always_ff @(posedge clk) begin
    for (int k = 0; k < Lanes; k++) begin
      if (flat_pipe[2]) begin
        base_s3[k] <= FlatLevel;
        diff_s3[k] <= '0;
      end else begin
        base_s3[k] <= EnvScaleWidth'($signed(line_pair[low_s2[k]]));
        diff_s3[k] <= DiffWidth'($signed(
            line_pair[high_s2[k]]
        )) - DiffWidth'($signed(
            line_pair[low_s2[k]]
        ));
      end
      frac_s3[k] <= frac_s2[k];
    end
  end

  // ===========================================================================
  // Stage 4: interpolation products
  // ===========================================================================

  logic signed [  InterpWidth-1:0] interp_s4[Lanes];
  logic signed [EnvScaleWidth-1:0] base_s4  [Lanes];

  always_ff @(posedge clk) begin
    for (int k = 0; k < Lanes; k++) begin
      interp_s4[k] <= InterpWidth'(diff_s3[k]) * InterpWidth'($signed({1'b0, frac_s3[k]}));
      base_s4[k]   <= base_s3[k];
    end
  end

  // ===========================================================================
  // Stage 5: envelope samples
  // ===========================================================================

  logic signed [EnvScaleWidth-1:0] envelope_s5 [Lanes];
  logic signed [  InterpWidth-1:0] interp_round[Lanes];

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      interp_round[k] = (interp_s4[k] + InterpWidth'(1 << (InterpShift - 1))) >>> InterpShift;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < Lanes; k++) begin
      if (live_pipe[4]) begin
        envelope_s5[k] <= base_s4[k] + EnvScaleWidth'(interp_round[k]);
      end else begin
        envelope_s5[k] <= '0;
      end
    end
  end

  for (genvar k = 0; k < Lanes; k++) begin : g_out
    assign envelope[k] = envelope_s5[k];
  end

endmodule
