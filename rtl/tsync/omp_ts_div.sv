// Rate divider: numerator times 2^41 over a positive divisor
//
// We keep the top 32 significant bits of the divisor and scale the magnitude
// of the numerator by 2^41 over the same power of two, which is exact. A
// restoring division in radix 4 then gives two quotient bits a cycle,
// truncated toward zero. A divisor that is not positive, or a quotient of
// 2^31 or more in magnitude, sets the error flag. The quotient leaves 20
// cycles after the start, announced one cycle ahead.
module omp_ts_div
  import omp_ts_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             start_i,
    input  omp_ts_interval_t num_i,
    input  omp_ts_interval_t den_i,
    output logic             idle_o,
    output logic             done_next_o,
    output logic             done_o,
    output logic             error_o,
    output omp_ts_interval_t quot_o
);

  localparam int unsigned ValueWidth = $bits(omp_ts_interval_t);
  localparam int unsigned HalfWidth = ValueWidth / 2;
  localparam int unsigned DivisorWidth = 32;
  localparam int unsigned QuotWidth = 31;
  localparam int unsigned DigitWidth = 2;
  localparam int unsigned DoubleWidth = QuotWidth + 1;
  localparam int unsigned NumSteps = DoubleWidth / DigitWidth;
  localparam int unsigned RateShift = 41;
  localparam int unsigned ShiftWidth = $clog2(ValueWidth);
  localparam int unsigned AlignWidth = $clog2(RateShift + 1);
  localparam int unsigned ScaledWidth = ValueWidth + RateShift;
  localparam int unsigned StepWidth = $clog2(NumSteps);
  localparam int unsigned TrialWidth = DivisorWidth + DigitWidth;

  typedef enum logic [2:0] {
    DivIdle,
    DivScale,
    DivMagnitude,
    DivAlign,
    DivStep,
    DivSign
  } state_e;

  state_e                              state_q;
  logic             [   StepWidth-1:0] step_q;

  // Operands
  omp_ts_interval_t                    num_q;
  omp_ts_interval_t                    den_q;
  logic                                negative_q;
  logic                                den_ok_q;
  logic             [  ShiftWidth-1:0] shift_q;
  logic             [  AlignWidth-1:0] align_q;
  logic             [  ValueWidth-1:0] magnitude_q;
  logic                                carry_q;
  logic             [DivisorWidth-1:0] divisor_q;
  logic             [  TrialWidth-1:0] triple_q;

  // Division
  logic             [DivisorWidth-1:0] rem_q;
  logic             [ DoubleWidth-1:0] bits_q;
  logic             [ DoubleWidth-1:0] quot_q;
  logic                                over_q;

  logic             [    ShiftWidth:0] den_length;
  logic             [     HalfWidth:0] low_sum;
  logic             [ ScaledWidth-1:0] scaled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DivIdle;
      step_q  <= '0;
    end else begin
      case (state_q)
        DivIdle: begin
          if (start_i) begin
            state_q <= DivScale;
          end
        end
        DivScale: begin
          state_q <= DivMagnitude;
        end
        DivMagnitude: begin
          state_q <= DivAlign;
        end
        DivAlign: begin
          state_q <= DivStep;
          step_q  <= '0;
        end
        DivStep: begin
          step_q <= step_q + 1'b1;
          if (step_q == StepWidth'(NumSteps - 1)) begin
            state_q <= DivSign;
          end
        end
        default: begin
          state_q <= DivIdle;
        end
      endcase
    end
  end

  // Divisor length and numerator magnitude
  always_comb begin
    den_length = '0;
    for (int unsigned b = 0; b < ValueWidth; b++) begin
      if (den_q[b]) begin
        den_length = (ShiftWidth + 1)'(b + 1);
      end
    end
  end

  assign low_sum = {1'b0, num_q[HalfWidth-1:0] ^ {HalfWidth{negative_q}}} + (HalfWidth + 1)'(negative_q);

  always_ff @(posedge clk_i) begin
    if (state_q == DivIdle && start_i) begin
      num_q      <= num_i;
      den_q      <= den_i;
      negative_q <= num_i[ValueWidth-1];
    end

    if (state_q == DivScale) begin
      den_ok_q <= !den_q[ValueWidth-1] && den_q != '0;
      shift_q                      <= (den_length > (ShiftWidth + 1)'(DivisorWidth)) ?
          ShiftWidth'(den_length - DivisorWidth) : '0;
      magnitude_q[HalfWidth-1:0] <= low_sum[HalfWidth-1:0];
      carry_q <= low_sum[HalfWidth];
    end

    if (state_q == DivMagnitude) begin
      magnitude_q[ValueWidth-1:HalfWidth] <= (num_q[ValueWidth-1:HalfWidth] ^ {HalfWidth{negative_q}}) +
          HalfWidth'(carry_q);
      divisor_q <= DivisorWidth'(den_q >> shift_q);
      align_q <= AlignWidth'(RateShift - shift_q);
    end
  end

  // Radix-4 restoring division of twice the scaled numerator, whose quotient
  // has one bit more than we keep. Its bits above the first 32-bit remainder
  // must be zero, and that remainder below the divisor, else the quotient is
  // too large.
  logic [TrialWidth-1:0] trial;
  logic [TrialWidth:0] less_one;
  logic [TrialWidth:0] less_two;
  logic [TrialWidth:0] less_three;
  logic [DivisorWidth-1:0] rem_next;
  logic [DigitWidth-1:0] digit;

  assign scaled     = {{RateShift{1'b0}}, magnitude_q} << align_q;
  assign trial      = {rem_q, bits_q[DoubleWidth-1-:DigitWidth]};
  assign less_one   = {1'b0, trial} - {3'b0, divisor_q};
  assign less_two   = {1'b0, trial} - {2'b0, divisor_q, 1'b0};
  assign less_three = {1'b0, trial} - {1'b0, triple_q};

  always_comb begin
    if (!less_three[TrialWidth]) begin
      digit    = 2'd3;
      rem_next = less_three[DivisorWidth-1:0];
    end else if (!less_two[TrialWidth]) begin
      digit    = 2'd2;
      rem_next = less_two[DivisorWidth-1:0];
    end else if (!less_one[TrialWidth]) begin
      digit    = 2'd1;
      rem_next = less_one[DivisorWidth-1:0];
    end else begin
      digit    = 2'd0;
      rem_next = trial[DivisorWidth-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == DivAlign) begin
      rem_q    <= scaled[QuotWidth+DivisorWidth-1:QuotWidth];
      bits_q   <= {scaled[QuotWidth-1:0], 1'b0};
      over_q   <= scaled[ScaledWidth-1:QuotWidth+DivisorWidth] != '0;
      triple_q <= {2'b0, divisor_q} + {1'b0, divisor_q, 1'b0};
    end

    if (state_q == DivStep) begin
      rem_q  <= rem_next;
      bits_q <= {bits_q[DoubleWidth-DigitWidth-1:0], {DigitWidth{1'b0}}};
      quot_q <= {quot_q[DoubleWidth-DigitWidth-1:0], digit};
      if (step_q == '0 && rem_q >= divisor_q) begin
        over_q <= 1'b1;
      end
    end
  end

  // Sign, dropping the extra quotient bit
  logic [QuotWidth:0] quot_signed;

  assign quot_signed = negative_q ? -{1'b0, quot_q[DoubleWidth-1:1]} : {1'b0, quot_q[DoubleWidth-1:1]};

  assign idle_o = state_q == DivIdle;
  assign done_next_o = state_q == DivStep && step_q == StepWidth'(NumSteps - 1);
  assign done_o = state_q == DivSign;
  assign error_o = !den_ok_q || over_q;
  assign quot_o = {{(ValueWidth - QuotWidth - 1) {quot_signed[QuotWidth]}}, quot_signed};

`ifndef SYNTHESIS
  // verilog_format: off
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) start_i |-> state_q == DivIdle);
  remainder_below_divisor_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      state_q == DivStep && step_q != '0 && den_ok_q && !over_q |-> rem_q < divisor_q);
  divisor_normalized_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      state_q == DivAlign && den_ok_q && shift_q != '0 |-> divisor_q[DivisorWidth-1]);
  // verilog_format: on
`endif

endmodule
