// Shared arithmetic unit of the time synchronization core
//
// Requesters hold their jobs in one place each, and the queue hands the
// sequencer one job at a time, urgent jobs first. We copy the job's operands,
// and each step that the sequencer issues reads them and the working
// registers into a pipelined time difference, a limb multiplier, a divider,
// a two-cycle adder or a stamp adder. Results land in the working registers,
// and the answer takes the last ones in the cycle they arrive.
module omp_ts_arith
  import omp_pkg::*;
  import omp_ts_pkg::*;
  import omp_ts_arith_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg,
    parameter int unsigned NumReq = num_requesters(CFG.num_ports)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  omp_ts_job_req_t [NumReq-1:0] req_i,
    output omp_ts_job_rsp_t [NumReq-1:0] rsp_o
);

  localparam int unsigned ValueWidth = $bits(omp_ts_interval_t);
  localparam int unsigned HalfWidth = ValueWidth / 2;
  localparam int unsigned NumStamps = 4;
  localparam int unsigned NumValues = NumJobValues;
  localparam int unsigned TdiffTagWidth = WorkIndexWidth + 1;
  localparam int unsigned LimbWidth = 16;
  localparam int unsigned GainWidth = ValueWidth / 2;
  localparam int unsigned FarValue = NumValues - 1;

  function automatic logic fits(input omp_ts_interval_t value, input int unsigned width,
                                input logic is_signed);
    logic [ValueWidth-1:0] mask;
    logic [ValueWidth-1:0] bits;
    mask = {ValueWidth{1'b1}} << (width - 32'(is_signed));
    bits = value & mask;
    return bits == '0 || (is_signed && bits == mask);
  endfunction

  // Queue
  logic [NumReq-1:0] valid;
  logic [NumReq-1:0] urgent;
  logic [NumReq-1:0] answered;
  logic [NumReq-1:0] held;
  logic [NumReq-1:0] waiting;
  logic [NumReq-1:0] grant;
  logic              load;
  logic              enable;

  for (genvar place = 0; place < NumReq; place++) begin : g_place
    assign valid[place]  = req_i[place].valid;
    assign urgent[place] = job_urgent(req_i[place].kind);
  end

  omp_ts_arith_queue #(
      .NumReq(NumReq)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (valid),
      .urgent_i     (urgent),
      .answer_i     (answered),
      .enable_i     (enable),
      .grant_valid_o(load),
      .grant_o      (grant),
      .held_o       (held),
      .waiting_o    (waiting)
  );

  // Operand copy of the granted place
  omp_ts_job_req_t job;

  always_comb begin
    job = '0;
    for (int unsigned place = 0; place < NumReq; place++) begin
      if (grant[place]) begin
        job = omp_ts_job_req_t'(job | req_i[place]);
      end
    end
  end

  omp_ts_stamp_t    [NumStamps-1:0] stamp_q;
  omp_ts_interval_t [NumValues-1:0] value_q;

  always_ff @(posedge clk_i) begin
    if (load) begin
      stamp_q <= job.stamp;
      value_q <= job.value;
    end
  end

  // Sequencer
  step_t                                step;
  logic                                 busy;
  logic                                 issue;
  logic                                 finishing;
  logic             [       NumReq-1:0] serving;
  logic                                 error_q;
  logic                                 far_q;
  work_mask_t                           landing;
  work_mask_t                           landing_next;
  logic                                 check_fail;
  logic                                 operand_fail;
  logic                                 step_error;
  logic                                 far_now;

  logic                                 tdiff_valid_next;
  // The far bit of the announced tag is not needed ahead
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [TdiffTagWidth-1:0] tdiff_tag_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 tdiff_valid;
  logic             [TdiffTagWidth-1:0] tdiff_tag;
  omp_ts_interval_t                     tdiff_diff;
  logic                                 tdiff_error;
  logic                                 add_start;
  logic                                 add_done;
  work_index_t                          add_dst_q;
  omp_ts_interval_t                     add_result;
  logic                                 mul_ready;
  logic                                 mul_done_next;
  work_index_t                          mul_tag_next;
  logic                                 mul_done;
  work_index_t                          mul_tag;
  omp_ts_interval_t                     mul_product;
  logic                                 div_idle;
  logic                                 div_done_next;
  logic                                 div_done;
  logic                                 div_error;
  work_index_t                          div_dst_q;
  omp_ts_interval_t                     div_quot;
  logic                                 sum_start;
  logic                                 sum_done;
  logic                                 sum_error;
  omp_ts_stamp_t                        sum_result;
  omp_ts_stamp_t                        sum_q;

  omp_ts_arith_seq #(
      .NumReq(NumReq)
  ) u_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (load),
      .kind_i        (job.kind),
      .grant_i       (grant),
      .landing_i     (landing),
      .landing_next_i(landing_next),
      .sum_start_i   (sum_start),
      .sum_done_i    (sum_done),
      .mul_ready_i   (mul_ready),
      .div_idle_i    (div_idle),
      .step_o        (step),
      .busy_o        (busy),
      .issue_o       (issue),
      .finishing_o   (finishing),
      .enable_o      (enable),
      .place_o       (serving),
      .answer_o      (answered)
  );

  // Results that land in this cycle and in the next
  always_comb begin
    landing = '0;
    if (tdiff_valid) begin
      landing |= work_bit(tdiff_tag[WorkIndexWidth-1:0]);
    end
    if (add_done) begin
      landing |= work_bit(add_dst_q);
    end
    if (mul_done) begin
      landing |= work_bit(mul_tag);
    end
    if (div_done) begin
      landing |= work_bit(div_dst_q);
    end
  end

  always_comb begin
    landing_next = '0;
    if (tdiff_valid_next) begin
      landing_next |= work_bit(tdiff_tag_next[WorkIndexWidth-1:0]);
    end
    if (add_start) begin
      landing_next |= work_bit(step.dst);
    end
    if (mul_done_next) begin
      landing_next |= work_bit(mul_tag_next);
    end
    if (div_done_next) begin
      landing_next |= work_bit(div_dst_q);
    end
  end

  // Errors and the far flag of the job in service
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
      far_q   <= 1'b0;
    end else if (load) begin
      error_q <= 1'b0;
      far_q   <= 1'b0;
    end else begin
      error_q <= error_q || step_error;
      far_q   <= far_q || far_now;
    end
  end

  // Operand sources
  omp_ts_interval_t [NumWork-1:0] work_q;
  omp_ts_interval_t [NumWork-1:0] work_d;
  omp_ts_interval_t               a_value;
  omp_ts_interval_t               b_value;

  function automatic omp_ts_interval_t source(input src_e src,
                                              input omp_ts_interval_t [NumWork-1:0] work,
                                              input omp_ts_interval_t [NumValues-1:0] value);
    case (src)
      SrcW0:     return work[0];
      SrcW1:     return work[1];
      SrcW2:     return work[2];
      SrcW3:     return work[3];
      SrcV0:     return value[0];
      SrcV1:     return value[1];
      SrcV2:     return value[2];
      SrcV3:     return value[3];
      SrcV3High: return {{GainWidth{1'b0}}, value[3][ValueWidth-1:GainWidth]};
      SrcV3Low:  return {{GainWidth{1'b0}}, value[3][GainWidth-1:0]};
      default:   return '0;
    endcase
  endfunction

  function automatic omp_ts_stamp_t stamp_source(
      input stamp_e select, input omp_ts_stamp_t [NumStamps-1:0] stamps, input omp_ts_stamp_t sum);
    case (select)
      Stamp0:  return stamps[0];
      Stamp1:  return stamps[1];
      Stamp2:  return stamps[2];
      Stamp3:  return stamps[3];
      default: return sum;
    endcase
  endfunction

  assign a_value = source(step.a, work_q, value_q);
  assign b_value = source(step.b, work_q, value_q);

  // Checks at issue
  assign check_fail = issue && step.check != CheckNone && !fits(
      a_value, 32'(step.check_width), step.check == CheckSigned
  );
  assign operand_fail = issue && step.op == OpMul && !(fits(
      a_value, LimbWidth * (32'(step.a_limbs) + 1), 1'b1
  ) && fits(
      b_value, LimbWidth * (32'(step.b_limbs) + 1), !step.b_unsigned
  ));

  // Time differences
  omp_ts_tdiff #(
      .TagWidth(TdiffTagWidth)
  ) u_tdiff (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (issue && step.op == OpTdiff),
      .tag_i       ({step.far_flag, step.dst}),
      .minuend_i   (stamp_source(step.stamp_a, stamp_q, sum_q)),
      .subtrahend_i(stamp_source(step.stamp_b, stamp_q, sum_q)),
      .valid_next_o(tdiff_valid_next),
      .tag_next_o  (tdiff_tag_next),
      .valid_o     (tdiff_valid),
      .tag_o       (tdiff_tag),
      .diff_o      (tdiff_diff),
      .error_o     (tdiff_error)
  );

  assign far_now = tdiff_valid && tdiff_error && tdiff_tag[WorkIndexWidth];

  // Adder, low half then high half
  logic                             subtract;
  logic                             add_halve_q;
  omp_ts_interval_t                 b_operand;
  logic             [  HalfWidth:0] low_sum;
  logic             [  HalfWidth:0] high_sum;
  logic             [HalfWidth-1:0] add_low_q;
  logic                             add_carry_q;
  logic             [HalfWidth-1:0] add_a_high_q;
  logic             [HalfWidth-1:0] add_b_high_q;

  assign add_start = issue && (step.op == OpAdd || step.op == OpSub);
  assign subtract = step.op == OpSub;
  assign b_operand = subtract ? ~b_value : b_value;
  assign low_sum   = {1'b0, a_value[HalfWidth-1:0]} + {1'b0, b_operand[HalfWidth-1:0]} +
      (HalfWidth + 1)'(subtract);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_done <= 1'b0;
    end else begin
      add_done <= add_start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (add_start) begin
      add_dst_q    <= step.dst;
      add_halve_q  <= step.halve;
      add_low_q    <= low_sum[HalfWidth-1:0];
      add_carry_q  <= low_sum[HalfWidth];
      add_a_high_q <= a_value[ValueWidth-1:HalfWidth];
      add_b_high_q <= b_operand[ValueWidth-1:HalfWidth];
    end
  end

  assign high_sum   = {add_a_high_q[HalfWidth-1], add_a_high_q} +
      {add_b_high_q[HalfWidth-1], add_b_high_q} + (HalfWidth + 1)'(add_carry_q);
  assign add_result = add_halve_q ? {high_sum, add_low_q[HalfWidth-1:1]} :
      {high_sum[HalfWidth-1:0], add_low_q};

  // Multiplier
  omp_ts_mul #(
      .TagWidth(WorkIndexWidth)
  ) u_mul (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (issue && step.op == OpMul),
      .a_i         (a_value),
      .b_i         (b_value),
      .a_limbs_i   (step.a_limbs),
      .b_limbs_i   (step.b_limbs),
      .b_unsigned_i(step.b_unsigned),
      .shift_i     (step.shift),
      .tag_i       (step.dst),
      .ready_o     (mul_ready),
      .done_next_o (mul_done_next),
      .tag_next_o  (mul_tag_next),
      .done_o      (mul_done),
      .tag_o       (mul_tag),
      .product_o   (mul_product)
  );

  // Divider
  always_ff @(posedge clk_i) begin
    if (issue && step.op == OpDiv) begin
      div_dst_q <= step.dst;
    end
  end

  omp_ts_div u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (issue && step.op == OpDiv),
      .num_i      (a_value),
      .den_i      (b_value),
      .idle_o     (div_idle),
      .done_next_o(div_done_next),
      .done_o     (div_done),
      .error_o    (div_error),
      .quot_o     (div_quot)
  );

  // Stamp adder
  assign sum_start = issue && step.op == OpStampAdd;

  omp_ts_stamp_sum u_stamp_sum (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (sum_start),
      .stamp_i   (stamp_source(step.stamp_a, stamp_q, sum_q)),
      .interval_i(a_value),
      .valid_o   (sum_done),
      .sum_o     (sum_result),
      .error_o   (sum_error)
  );

  always_ff @(posedge clk_i) begin
    if (sum_done) begin
      sum_q <= sum_result;
    end
  end

  // Working registers. No two units land on one register in a cycle, because
  // a step that writes a register waits until its last result has landed.
  always_comb begin
    work_d = work_q;
    for (int unsigned index = 0; index < NumWork; index++) begin
      if (tdiff_valid && tdiff_tag[WorkIndexWidth-1:0] == work_index_t'(index)) begin
        work_d[index] = far_now ? '0 : tdiff_diff;
      end
      if (add_done && add_dst_q == work_index_t'(index)) begin
        work_d[index] = add_result;
      end
      if (mul_done && mul_tag == work_index_t'(index)) begin
        work_d[index] = mul_product;
      end
      if (div_done && div_dst_q == work_index_t'(index)) begin
        work_d[index] = div_quot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    work_q <= work_d;
  end

  assign step_error = check_fail || operand_fail || (tdiff_valid && tdiff_error && !far_now) ||
      (div_done && div_error) || (sum_done && sum_error);

  // Answer, shared by every place. A job with an error answers zero.
  logic                             answer_error;
  logic                             rsp_error_q;
  omp_ts_interval_t [NumValues-1:0] rsp_value_q;
  omp_ts_stamp_t                    rsp_stamp_q;
  omp_ts_stamp_t                    sum_d;

  assign answer_error = error_q || step_error || step.fail;
  assign sum_d        = sum_done ? sum_result : sum_q;

  always_ff @(posedge clk_i) begin
    if (finishing) begin
      rsp_error_q <= answer_error;
      for (int unsigned index = 0; index < FarValue; index++) begin
        rsp_value_q[index] <= (answer_error || index >= 32'(step.count)) ? '0 : work_d[index];
      end
      rsp_value_q[FarValue] <= ValueWidth'(!answer_error && step.far_flag && (far_q || far_now));
      rsp_stamp_q <= (answer_error || !step.stamp) ? '0 : sum_d;
    end
  end

  for (genvar place = 0; place < NumReq; place++) begin : g_rsp
    assign rsp_o[place].valid = answered[place];
    assign rsp_o[place].error = rsp_error_q;
    assign rsp_o[place].value = rsp_value_q;
    assign rsp_o[place].stamp = rsp_stamp_q;
  end

`ifndef SYNTHESIS
  // Cycles from the start of service to the answer, each exact
  localparam int unsigned CyclesRateRatio = 29;
  localparam int unsigned CyclesLinkDelay = 16;
  localparam int unsigned CyclesIncrement = 17;
  localparam int unsigned CyclesSyncReceipt = 36;
  localparam int unsigned CyclesFollowUp = 21;
  localparam int unsigned CyclesServo = 18;
  localparam int unsigned CyclesUnknown = 2;

  function automatic int unsigned service_cycles(input omp_ts_job_e kind);
    case (kind)
      JobRateRatio:   return CyclesRateRatio;
      JobLinkDelay:   return CyclesLinkDelay;
      JobIncrement:   return CyclesIncrement;
      JobSyncReceipt: return CyclesSyncReceipt;
      JobFollowUp:    return CyclesFollowUp;
      JobServo:       return CyclesServo;
      default:        return CyclesUnknown;
    endcase
  endfunction

  omp_ts_job_e kind_q;
  int unsigned served_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_q <= 0;
    end else if (load) begin
      kind_q   <= job.kind;
      served_q <= 1;
    end else begin
      served_q <= served_q + 1;
    end
  end

  for (genvar place = 0; place < NumReq; place++) begin : g_place_checks
    one_answer_a :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) rsp_o[place].valid |=> !rsp_o[place].valid);
    // verilog_format: off
    answer_to_job_a :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
        rsp_o[place].valid |-> req_i[place].valid && held[place] && !waiting[place]);
    operands_held_a :
    assume property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
        req_i[place].valid && !rsp_o[place].valid |=> $stable(req_i[place]));
    // verilog_format: on
  end

  one_place_answered_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) $onehot0(answered));
  in_service_onehot_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) busy |-> $onehot(serving));
  no_preemption_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) load |-> !busy || finishing);
  // verilog_format: off
  in_service_not_waiting_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      busy |-> (serving & waiting) == '0 && (serving & ~held) == '0);
  place_kept_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      busy && !finishing |=> serving == $past(serving));
  service_cycles_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      finishing |-> served_q + 1 == service_cycles(kind_q));
  units_idle_between_jobs_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      load |-> mul_ready && (div_idle || div_done));
  // verilog_format: on

  for (genvar index = 0; index < NumWork; index++) begin : g_work_checks
    // verilog_format: off
    one_writer_a :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
        $countones({tdiff_valid && tdiff_tag[WorkIndexWidth-1:0] == work_index_t'(index),
                    add_done && add_dst_q == work_index_t'(index),
                    mul_done && mul_tag == work_index_t'(index),
                    div_done && div_dst_q == work_index_t'(index)}) <= 1);
    // verilog_format: on
  end
`endif

endmodule
