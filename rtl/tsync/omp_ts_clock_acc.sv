// One clock in PTP form, advanced by its increment at every edge
//
// The fraction is added one cycle ahead of the nanoseconds and seconds, and
// its carry is registered between them. The upper part tries every count of
// 10^9 wraps at once and keeps the candidate that lands in range, so a set or
// a step of any size takes the same single cycle as a plain edge. We prepare
// the step's share of each candidate in the cycle the fraction is added.
module omp_ts_clock_acc
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_inc_t ResetInc = '0,
    parameter bit          Stepped  = 1'b1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // Increment and step of edge n+3 in cycle n
    input  omp_ts_inc_t       inc_i,
    input  omp_ts_step_t      step_i,
    input  omp_ts_step_mode_t mode_i,
    // Time of edge n+1 in cycle n
    output omp_ts_clock_t     time_o
);

  localparam int unsigned NumWraps = Stepped ? 3 : 2;
  localparam int unsigned CarryWidth = 2;
  localparam int unsigned CandWidth = 32;
  localparam int unsigned IncNsWidth = IncWidth - FracWidth;
  localparam int unsigned SecLowWidth = 32;
  localparam int unsigned SecHighWidth = SecWidth - SecLowWidth;
  localparam int unsigned FracSumWidth = FracWidth + CarryWidth;
  localparam logic signed [CandWidth-1:0] Billion = CandWidth'(NsPerSecond);

  // Step kind. It comes decoded from its own register, because the three
  // flags select every bit of the step operands and their fan-out sits in
  // front of the candidate adds.
  logic setting;
  logic adding;
  logic negative;

  assign setting  = Stepped && mode_i.set;
  assign adding   = Stepped && mode_i.add;
  assign negative = Stepped && mode_i.negative;

  // Fraction, one cycle ahead
  logic [   FracWidth-1:0] step_frac;
  logic [   FracWidth-1:0] frac_addend;
  logic [FracSumWidth-1:0] frac_sum;
  logic [   FracWidth-1:0] frac_q;
  logic [  CarryWidth-1:0] carry_q;

  assign step_frac = {step_i.value.frac, {(FracWidth - StampFracWidth) {1'b0}}};

  always_comb begin
    if (negative) begin
      frac_addend = ~step_frac;
    end else if (adding) begin
      frac_addend = step_frac;
    end else begin
      frac_addend = '0;
    end
  end

  // A backward step adds the two's complement of its fraction, which biases
  // the carry by one. The nanosecond candidates take the bias off again.
  assign frac_sum = FracSumWidth'(frac_q) + FracSumWidth'(inc_i[FracWidth-1:0]) +
      FracSumWidth'(frac_addend) + FracSumWidth'(negative);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frac_q  <= ResetInc[FracWidth-1:0];
      carry_q <= '0;
    end else begin
      frac_q  <= setting ? step_frac : frac_sum[FracWidth-1:0];
      carry_q <= frac_sum[FracSumWidth-1:FracWidth];
    end
  end

  // Candidates of the next nanosecond and second update. Candidate j of a
  // forward step or a plain edge wraps j times, that of a backward step j - 1
  // times. A set keeps its value in candidate 0. Each candidate is one add
  // of the increment, the step operand and a constant.
  logic        [IncNsWidth-1:0]                inc_ns;
  logic signed [ CandWidth-1:0]                ns_operand;
  logic signed [  NumWraps-1:0][CandWidth-1:0] wrap_offset;
  logic        [  SecWidth-1:0]                sec_operand;
  logic signed [  NumWraps-1:0][CandWidth-1:0] cand_ns_d;
  logic        [  NumWraps-1:0][ SecWidth-1:0] cand_sec_d;
  logic signed [  NumWraps-1:0][CandWidth-1:0] cand_ns_q;
  logic        [  NumWraps-1:0][ SecWidth-1:0] cand_sec_q;
  logic                                        set_q;

  assign inc_ns = inc_i[IncWidth-1:FracWidth];

  // A backward step adds the complement of its nanoseconds and seconds, one
  // less than their negatives. The carry bias and the borrowed second make
  // up for it.
  always_comb begin
    if (negative) begin
      ns_operand  = ~CandWidth'(step_i.value.ns);
      sec_operand = ~step_i.value.sec;
    end else if (adding) begin
      ns_operand  = CandWidth'(step_i.value.ns);
      sec_operand = step_i.value.sec;
    end else begin
      ns_operand  = '0;
      sec_operand = '0;
    end

    for (int j = 0; j < NumWraps; j++) begin
      wrap_offset[j] = negative ? Billion - CandWidth'(j) * Billion : -(CandWidth'(j) * Billion);
      cand_ns_d[j]   = CandWidth'(inc_ns) + ns_operand + wrap_offset[j];
      cand_sec_d[j]  = sec_operand + SecWidth'(j);
    end

    if (setting) begin
      cand_ns_d[0]  = CandWidth'(step_i.value.ns);
      cand_sec_d[0] = step_i.value.sec;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < NumWraps; j++) begin
        cand_ns_q[j]  <= CandWidth'(ResetInc[IncWidth-1:FracWidth]) - CandWidth'(j) * Billion;
        cand_sec_q[j] <= SecWidth'(j);
      end
      set_q <= 1'b0;
    end else begin
      cand_ns_q  <= cand_ns_d;
      cand_sec_q <= cand_sec_d;
      set_q      <= setting;
    end
  end

  // Nanoseconds and seconds
  logic        [ NsWidth-1:0]                   ns_q;
  logic        [SecWidth-1:0]                   sec_q;
  logic signed [NumWraps-1:0][   CandWidth-1:0] ns_sum;
  logic        [NumWraps-1:0]                   in_range;
  logic        [NumWraps-1:0][    SecWidth-1:0] sec_sum;
  logic        [NumWraps-1:0][   SecLowWidth:0] sec_low;
  logic        [NumWraps-1:0][SecHighWidth-1:0] sec_high;
  logic        [NumWraps-1:0][SecHighWidth-1:0] sec_high_carry;
  logic        [NumWraps-1:0]                   chosen;
  logic        [ NsWidth-1:0]                   ns_next;
  logic        [SecWidth-1:0]                   sec_next;

  // The seconds add selects its upper part on the lower part's carry
  always_comb begin
    for (int j = 0; j < NumWraps; j++) begin
      ns_sum[j] = CandWidth'(ns_q) + CandWidth'(carry_q) + cand_ns_q[j];
      in_range[j] = !ns_sum[j][CandWidth-1];
      sec_low[j] = (SecLowWidth + 1)'(sec_q[SecLowWidth-1:0]) +
          (SecLowWidth + 1)'(cand_sec_q[j][SecLowWidth-1:0]);
      sec_high[j] = sec_q[SecWidth-1:SecLowWidth] + cand_sec_q[j][SecWidth-1:SecLowWidth];
      sec_high_carry[j] = sec_q[SecWidth-1:SecLowWidth] +
          cand_sec_q[j][SecWidth-1:SecLowWidth] + 1'b1;
      sec_sum[j] = {
        sec_low[j][SecLowWidth] ? sec_high_carry[j] : sec_high[j], sec_low[j][SecLowWidth-1:0]
      };
    end

    // The last candidate in range is the right one
    ns_next  = '0;
    sec_next = '0;
    for (int j = 0; j < NumWraps; j++) begin
      chosen[j] = in_range[j] && (j == NumWraps - 1 || !in_range[(j+1)%NumWraps]);
      if (chosen[j]) begin
        ns_next  = ns_next | ns_sum[j][NsWidth-1:0];
        sec_next = sec_next | sec_sum[j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ns_q  <= '0;
      sec_q <= '0;
    end else if (set_q) begin
      ns_q  <= cand_ns_q[0][NsWidth-1:0];
      sec_q <= cand_sec_q[0];
    end else begin
      ns_q  <= ns_next;
      sec_q <= sec_next;
    end
  end

  // Fraction aligned with the upper part
  logic [FracWidth-1:0] frac_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frac_out_q <= '0;
    end else begin
      frac_out_q <= frac_q;
    end
  end

  assign time_o.sec  = sec_q;
  assign time_o.ns   = ns_q;
  assign time_o.frac = frac_out_q;

`ifndef SYNTHESIS
  ns_below_billion_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) 32'(ns_q) < NsPerSecond);
  lowest_candidate_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) !set_q |-> in_range[0]);
  one_candidate_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) !set_q |-> $onehot(chosen));
  mode_matches_step_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) mode_i == step_mode(
      step_i.valid, step_i.set, step_i.negative
  ));
  step_normalized_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      step_i.valid |-> 32'(step_i.value.ns) < NsPerSecond);
`endif

endmodule
