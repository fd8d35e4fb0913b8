// Config change calculator
//
// Finds the cycle boundary that a config change or a restart lands on, one
// request at a time, with the gate list engine served first. We form the
// elapsed time between base and reference as a nanosecond count by shift and
// add, reduce it modulo the cycle time with a restoring divider one bit a
// cycle, and add the offset to the reference or take it off.
module omp_cfg_change
  import omp_pkg::*;
#(
    // The calculator has no sizes of its own, but takes the configuration
    // like every unit.
    /* verilator lint_off UNUSEDPARAM */
    parameter omp_cfg_t CFG = OmpDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  omp_cc_req_t [NumCcPorts-1:0] req_i,
    output omp_cc_rsp_t [NumCcPorts-1:0] rsp_o
);

  localparam int unsigned PortWidth = (NumCcPorts > 1) ? $clog2(NumCcPorts) : 1;
  localparam int unsigned SecDiffWidth = 35;
  localparam int unsigned ElapsedWidth = 65;
  localparam int unsigned HalfWidth = 32;
  localparam int unsigned HighWidth = ElapsedWidth - HalfWidth;
  localparam int unsigned DivSteps = 64;
  localparam int unsigned StepWidth = 7;
  localparam int unsigned MaxWraps = 5;
  localparam int unsigned WrapWidth = 3;
  localparam int unsigned SubWidth = 34;
  localparam logic [31:0] Billion = NsPerSecond;
  localparam int unsigned WrapEntries = 2 ** WrapWidth;
  localparam logic [SubWidth-1:0] WrapNs[WrapEntries] = '{
      SubWidth'(0),
      SubWidth'(1 * 64'(NsPerSecond)),
      SubWidth'(2 * 64'(NsPerSecond)),
      SubWidth'(3 * 64'(NsPerSecond)),
      SubWidth'(4 * 64'(NsPerSecond)),
      SubWidth'(5 * 64'(NsPerSecond)),
      SubWidth'(6 * 64'(NsPerSecond)),
      SubWidth'(7 * 64'(NsPerSecond))
  };

  // 10^9 in canonical signed digits:
  // 2^30 - 2^26 - 2^23 + 2^21 - 2^18 - 2^16 - 2^14 + 2^11 + 2^9
  localparam int unsigned NumDigits = 9;
  localparam int unsigned NumTerms = NumDigits + 1;
  localparam int unsigned DigitShift[NumDigits] = '{9, 11, 14, 16, 18, 21, 23, 26, 30};
  localparam bit DigitNegative[NumDigits] = '{0, 0, 1, 1, 1, 0, 1, 1, 0};

  typedef enum logic [3:0] {
    StIdle,
    StCompare,
    StOrder,
    StNsDiff,
    StSecLow,
    StSecHigh,
    StMultiply,
    StDivide,
    StOffset,
    StAdd,
    StSubDiff,
    StSubWrap,
    StSubFix,
    StRespond
  } state_e;

  state_e                       state_q;
  state_e                       state_d;

  // Request capture
  logic                         grant_valid;
  logic      [   PortWidth-1:0] grant_port;
  logic      [   PortWidth-1:0] port_q;
  logic                         restart_q;
  omp_time_t                    base_q;
  omp_time_t                    ref_q;
  logic      [            31:0] cycle_q;

  // Compare and order
  logic                         sec_high_gt_q;
  logic                         sec_high_eq_q;
  logic                         sec_low_gt_q;
  logic                         sec_low_eq_q;
  logic                         ns_gt_q;
  logic                         ns_eq_q;
  logic                         ns_invalid_q;
  logic                         cycle_zero_q;
  logic                         ref_after_base;
  logic                         ref_equals_base;
  logic                         base_later_q;
  logic                         base_later;
  omp_time_t                    late_q;
  omp_time_t                    early_q;

  // Difference
  logic      [            32:0] ns_diff;
  logic      [            31:0] ns_diff_q;
  logic                         ns_borrow_q;
  logic      [            32:0] sec_low_diff;
  logic      [            31:0] sec_low_q;
  logic                         sec_borrow_q;
  logic      [            15:0] sec_high_diff;
  logic      [SecDiffWidth-1:0] sec_diff_q;

  // Multiply and divide
  logic      [   StepWidth-1:0] step_q;
  logic      [ElapsedWidth-1:0] term;
  logic      [ElapsedWidth-1:0] term_q;
  logic                         term_valid_q;
  logic      [  SecDiffWidth:0] sec_negated_q;
  logic      [   HighWidth-1:0] term_high_q;
  logic                         high_valid_q;
  logic                         low_carry_q;
  logic      [   HalfWidth-1:0] acc_low_q;
  logic      [   HighWidth-1:0] acc_high_q;
  logic      [     HalfWidth:0] low_sum;
  logic      [            32:0] div_trial;
  logic      [            33:0] div_diff;
  logic      [            31:0] rem_q;

  // Final time arithmetic
  logic      [            31:0] offset_q;
  logic                         add_start_q;
  logic                         add_valid;
  omp_time_t                    add_time;
  logic      [    SubWidth-1:0] sub_diff_q;
  logic      [   WrapWidth-1:0] wraps;
  logic      [   WrapWidth-1:0] wraps_q;
  logic      [    SubWidth-1:0] sub_fixed;

  // Response
  logic      [  NumCcPorts-1:0] ready_q;
  logic                         error_q;
  omp_time_t                    cct_q;
  logic                         respond;
  logic                         respond_error;

  // Arbitration, port 0 first
  always_comb begin
    grant_valid = 1'b0;
    grant_port  = '0;
    for (int unsigned p = 0; p < NumCcPorts; p++) begin
      if (req_i[p].valid && !grant_valid) begin
        grant_valid = 1'b1;
        grant_port  = PortWidth'(p);
      end
    end
  end

  assign ref_after_base  = sec_high_gt_q || (sec_high_eq_q && (sec_low_gt_q || (sec_low_eq_q && ns_gt_q)));
  assign ref_equals_base = sec_high_eq_q && sec_low_eq_q && ns_eq_q;

  assign base_later = !ref_after_base && !ref_equals_base;

  // Control
  always_comb begin
    state_d       = state_q;
    respond       = 1'b0;
    respond_error = 1'b0;
    case (state_q)
      StIdle: begin
        if (grant_valid) begin
          state_d = StCompare;
        end
      end
      StCompare: begin
        state_d = StOrder;
      end
      StOrder: begin
        // Nanoseconds at or past 10^9 are refused like a zero cycle
        if (cycle_zero_q || ns_invalid_q) begin
          respond       = 1'b1;
          respond_error = 1'b1;
        end else if (!restart_q && !ref_after_base) begin
          respond = 1'b1;
        end else begin
          state_d = StNsDiff;
        end
      end
      StNsDiff: begin
        state_d = StSecLow;
      end
      StSecLow: begin
        state_d = StSecHigh;
      end
      StSecHigh: begin
        if (sec_high_diff[15:SecDiffWidth-32] != '0) begin
          respond       = 1'b1;
          respond_error = 1'b1;
        end else begin
          state_d = StMultiply;
        end
      end
      StMultiply: begin
        if (step_q == StepWidth'(NumTerms + 1)) begin
          state_d = StDivide;
        end
      end
      StDivide: begin
        if (step_q == '0 && acc_high_q[HighWidth-1]) begin
          respond       = 1'b1;
          respond_error = 1'b1;
        end else if (step_q == StepWidth'(DivSteps - 1)) begin
          state_d = StOffset;
        end
      end
      StOffset: begin
        state_d = restart_q ? StSubDiff : StAdd;
      end
      StAdd: begin
        if (add_valid) begin
          respond = 1'b1;
        end
      end
      StSubDiff: begin
        state_d = StSubWrap;
      end
      StSubWrap: begin
        state_d = StSubFix;
      end
      StSubFix: begin
        respond = 1'b1;
      end
      StRespond: begin
        state_d = StIdle;
      end
      default: begin
        state_d = StIdle;
      end
    endcase
    if (respond) begin
      state_d = StRespond;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      port_q       <= '0;
      step_q       <= '0;
      term_valid_q <= 1'b0;
      high_valid_q <= 1'b0;
      add_start_q  <= 1'b0;
      ready_q      <= '0;
      error_q      <= 1'b0;
    end else begin
      state_q     <= state_d;
      add_start_q <= state_q == StOffset && !restart_q;
      ready_q     <= '0;
      if (respond) begin
        ready_q[port_q] <= 1'b1;
        error_q         <= respond_error;
      end
      if (state_q == StIdle && grant_valid) begin
        port_q <= grant_port;
      end

      if (state_q != state_d || state_q == StIdle) begin
        step_q <= '0;
      end else begin
        step_q <= step_q + 1'b1;
      end

      term_valid_q <= state_q == StMultiply && step_q < StepWidth'(NumTerms);
      high_valid_q <= term_valid_q;
    end
  end

  // Request capture and compare
  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && grant_valid) begin
      restart_q <= req_i[grant_port].restart;
      base_q    <= req_i[grant_port].base;
      ref_q     <= req_i[grant_port].ref_time;
      cycle_q   <= req_i[grant_port].cycle;
    end

    if (state_q == StCompare) begin
      sec_high_gt_q <= ref_q.sec[47:32] > base_q.sec[47:32];
      sec_high_eq_q <= ref_q.sec[47:32] == base_q.sec[47:32];
      sec_low_gt_q  <= ref_q.sec[31:0] > base_q.sec[31:0];
      sec_low_eq_q  <= ref_q.sec[31:0] == base_q.sec[31:0];
      ns_gt_q       <= ref_q.ns > base_q.ns;
      ns_eq_q       <= ref_q.ns == base_q.ns;
      cycle_zero_q  <= cycle_q == '0;
      ns_invalid_q  <= base_q.ns >= NsPerSecond || ref_q.ns >= NsPerSecond;
    end

    // The later and earlier time are registered here rather than chosen
    // in front of the differences, because the choice fans out to 160 bits
    if (state_q == StOrder) begin
      base_later_q <= base_later;
      late_q       <= base_later ? base_q : ref_q;
      early_q      <= base_later ? ref_q : base_q;
    end
  end

  // Elapsed seconds and nanoseconds, borrows registered between halves
  assign ns_diff       = {1'b0, late_q.ns} - {1'b0, early_q.ns};
  assign sec_low_diff  = {1'b0, late_q.sec[31:0]} - {1'b0, early_q.sec[31:0]} - 33'(ns_borrow_q);
  assign sec_high_diff = late_q.sec[47:32] - early_q.sec[47:32] - 16'(sec_borrow_q);

  always_ff @(posedge clk_i) begin
    if (state_q == StNsDiff) begin
      ns_diff_q   <= ns_diff[31:0];
      ns_borrow_q <= ns_diff[32];
    end

    if (state_q == StSecLow) begin
      sec_low_q    <= sec_low_diff[31:0];
      sec_borrow_q <= sec_low_diff[32];
      if (ns_borrow_q) begin
        ns_diff_q <= ns_diff_q + Billion;
      end
    end

    if (state_q == StSecHigh) begin
      sec_diff_q <= {sec_high_diff[SecDiffWidth-33:0], sec_low_q};
    end
  end

  // Seconds times 10^9 plus nanoseconds, one signed digit a cycle. The high
  // half adds the carry of the low half one cycle later.
  always_comb begin
    term = {{(ElapsedWidth - 32) {1'b0}}, ns_diff_q};
    for (int unsigned d = 0; d < NumDigits; d++) begin
      if (step_q == StepWidth'(d)) begin
        if (DigitNegative[d]) begin
          term = {{(ElapsedWidth - SecDiffWidth - 1) {sec_negated_q[SecDiffWidth]}}, sec_negated_q} <<
              DigitShift[d];
        end else begin
          term = {{(ElapsedWidth - SecDiffWidth) {1'b0}}, sec_diff_q} << DigitShift[d];
        end
      end
    end
  end

  assign low_sum = {1'b0, acc_low_q} + {1'b0, term_q[HalfWidth-1:0]};

  always_ff @(posedge clk_i) begin
    if (state_q == StMultiply) begin
      term_q <= term;
    end

    // The first two digits are positive, so the negated seconds are ready
    // before the first negative digit needs them.
    if (state_q == StMultiply && step_q == '0) begin
      sec_negated_q <= -{1'b0, sec_diff_q};
    end

    if (state_q == StSecHigh) begin
      acc_low_q  <= '0;
      acc_high_q <= '0;
    end else if (state_q == StDivide) begin
      acc_high_q <= {acc_high_q[HighWidth-2:0], acc_low_q[HalfWidth-1]};
      acc_low_q  <= {acc_low_q[HalfWidth-2:0], 1'b0};
    end else begin
      if (term_valid_q) begin
        acc_low_q   <= low_sum[HalfWidth-1:0];
        low_carry_q <= low_sum[HalfWidth];
        term_high_q <= term_q[ElapsedWidth-1:HalfWidth];
      end
      if (high_valid_q) begin
        acc_high_q <= acc_high_q + term_high_q + HighWidth'(low_carry_q);
      end
    end
  end

  // Restoring division, remainder only
  assign div_trial = {rem_q, acc_high_q[HighWidth-2]};
  assign div_diff  = {1'b0, div_trial} - {2'b0, cycle_q};

  always_ff @(posedge clk_i) begin
    if (state_q == StMultiply) begin
      rem_q <= '0;
    end else if (state_q == StDivide) begin
      rem_q <= div_diff[33] ? div_trial[31:0] : div_diff[31:0];
    end
  end

  // Offset from the reference. A zero remainder puts the answer on the
  // reference itself, in both directions.
  always_ff @(posedge clk_i) begin
    if (state_q == StOffset) begin
      if (rem_q == '0) begin
        offset_q <= '0;
      end else if (restart_q && !base_later_q) begin
        offset_q <= rem_q;
      end else begin
        offset_q <= cycle_q - rem_q;
      end
    end
  end

  omp_time_add u_time_add (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (add_start_q),
      .time_i    (ref_q),
      .interval_i(offset_q),
      .valid_o   (add_valid),
      .time_o    (add_time)
  );

  // Reference less the offset, borrowing up to five seconds
  always_comb begin
    wraps = WrapWidth'(MaxWraps);
    for (int unsigned k = MaxWraps; k > 0; k--) begin
      if ($signed(sub_diff_q) >= -$signed(WrapNs[k-1])) begin
        wraps = WrapWidth'(k - 1);
      end
    end
  end

  assign sub_fixed = sub_diff_q + WrapNs[wraps_q];

  always_ff @(posedge clk_i) begin
    if (state_q == StSubDiff) begin
      sub_diff_q <= {2'b0, ref_q.ns} - {2'b0, offset_q};
    end
    if (state_q == StSubWrap) begin
      wraps_q <= wraps;
    end
  end

  // Answer
  always_ff @(posedge clk_i) begin
    if (state_q == StOrder) begin
      cct_q <= base_q;
    end
    if (state_q == StAdd && add_valid) begin
      cct_q <= add_time;
    end
    if (state_q == StSubFix) begin
      cct_q.sec <= ref_q.sec - 48'(wraps_q);
      cct_q.ns  <= sub_fixed[31:0];
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumCcPorts; p++) begin
      rsp_o[p].ready = ready_q[p];
      rsp_o[p].error = error_q;
      rsp_o[p].cct   = cct_q;
    end
  end

`ifndef SYNTHESIS
  localparam int unsigned MaxLatency = NumTerms + DivSteps + 16;

  for (genvar p = 0; p < NumCcPorts; p++) begin : gen_port_checks
    ready_while_valid_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_o[p].ready |-> req_i[p].valid);
    ready_single_pulse_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_o[p].ready |=> !rsp_o[p].ready);
    // verilog_format: off
    request_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_i[p].valid && !rsp_o[p].ready |=> $stable(req_i[p]));
    // verilog_format: on
  end

  one_port_served_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ready_q));
  // verilog_format: off
  served_port_granted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StIdle && grant_valid |=> port_q == $past(grant_port));
  // verilog_format: on
  first_port_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i[0].valid |-> ##[0:2*MaxLatency] rsp_o[0].ready);
  answer_normalized_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|ready_q) && !error_q |-> cct_q.ns < NsPerSecond);
  trial_remainder_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StDivide && !div_diff[33] |-> !div_diff[32]);
  remainder_below_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StDivide && step_q != '0 |-> rem_q < cycle_q);
  borrow_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StSubFix |-> !sub_fixed[SubWidth-1] && sub_fixed < SubWidth'(NsPerSecond));
`endif

endmodule
