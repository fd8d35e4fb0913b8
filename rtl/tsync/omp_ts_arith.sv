// Shared arithmetic unit of the time synchronization core
//
// Requesters hold their jobs in one place each, and the queue hands the
// sequencer one job at a time, urgent jobs first. The sequencer copies the
// job's operands and runs the job type's fixed list of steps over a pipelined
// time difference, a 16x16 limb multiplier, an iterative divider, a two-cycle
// 64-bit adder and four working registers. The last step answers the place.
module omp_ts_arith
  import omp_pkg::*;
  import omp_ts_pkg::*;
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
  localparam int unsigned NumValues = 2;
  localparam int unsigned NumWork = 4;
  localparam int unsigned WorkIndexWidth = $clog2(NumWork);
  localparam int unsigned StampIndexWidth = $clog2(NumStamps);
  localparam int unsigned CheckWidthBits = $clog2(ValueWidth);
  localparam int unsigned StepIndexWidth = 6;

  typedef logic [WorkIndexWidth-1:0] work_index_t;
  typedef logic [StampIndexWidth-1:0] stamp_index_t;
  typedef logic [StepIndexWidth-1:0] step_index_t;

  // Step format. A job runs its type's steps in order from its entry, one
  // step at a time. Every step other than a time difference first waits
  // until the time differences already started have been written.
  typedef enum logic [2:0] {
    OpAnswer = 3'd0,  // answer a and b as value[0] and value[1], fail sets error
    OpTdiff  = 3'd1,  // w[dst] = stamp[stamp_a] - stamp[stamp_b], 1 cycle to issue
    OpAdd    = 3'd2,  // w[dst] = a + b, or (a + b) >>> 1 with halve, 2 cycles
    OpSub    = 3'd3,  // w[dst] = a - b, or (a - b) >>> 1 with halve, 2 cycles
    OpMul    = 3'd4,  // w[dst] = a * b, or floor(a * b / 2^41) with scaled
    OpDiv    = 3'd5,  // w[dst] = trunc(a * 2^41 / b), 32 divisor bits kept
    OpCheck  = 3'd6   // error unless a fits check_width bits
  } op_e;

  typedef enum logic [2:0] {
    SrcW0   = 3'd0,
    SrcW1   = 3'd1,
    SrcW2   = 3'd2,
    SrcW3   = 3'd3,
    SrcV0   = 3'd4,
    SrcV1   = 3'd5,
    SrcZero = 3'd6
  } src_e;

  // a_limbs and b_limbs give each multiplier operand's 16-bit limbs less
  // one, the top limb signed. check_width counts the sign bit when
  // check_signed is set.
  typedef struct packed {
    op_e                       op;
    src_e                      a;
    src_e                      b;
    work_index_t               dst;
    stamp_index_t              stamp_a;
    stamp_index_t              stamp_b;
    logic                      halve;
    logic [1:0]                a_limbs;
    logic [1:0]                b_limbs;
    logic                      scaled;
    logic                      check_signed;
    logic [CheckWidthBits-1:0] check_width;
    logic                      fail;
  } step_t;

  // Step constructors
  function automatic step_t op_tdiff(input work_index_t dst, input stamp_index_t stamp_a,
                                     input stamp_index_t stamp_b);
    step_t step;
    step         = '0;
    step.op      = OpTdiff;
    step.dst     = dst;
    step.stamp_a = stamp_a;
    step.stamp_b = stamp_b;
    return step;
  endfunction

  function automatic step_t op_add(input op_e op, input work_index_t dst, input src_e a,
                                   input src_e b, input logic halve);
    step_t step;
    step       = '0;
    step.op    = op;
    step.dst   = dst;
    step.a     = a;
    step.b     = b;
    step.halve = halve;
    return step;
  endfunction

  function automatic step_t op_mul(input work_index_t dst, input src_e a, input logic [1:0] a_limbs,
                                   input src_e b, input logic [1:0] b_limbs);
    step_t step;
    step         = '0;
    step.op      = OpMul;
    step.dst     = dst;
    step.a       = a;
    step.b       = b;
    step.a_limbs = a_limbs;
    step.b_limbs = b_limbs;
    step.scaled  = 1'b1;
    return step;
  endfunction

  function automatic step_t op_div(input work_index_t dst, input src_e a, input src_e b);
    step_t step;
    step     = '0;
    step.op  = OpDiv;
    step.dst = dst;
    step.a   = a;
    step.b   = b;
    return step;
  endfunction

  function automatic step_t op_check(input src_e a, input logic is_signed,
                                     input logic [CheckWidthBits-1:0] width);
    step_t step;
    step              = '0;
    step.op           = OpCheck;
    step.a            = a;
    step.check_signed = is_signed;
    step.check_width  = width;
    return step;
  endfunction

  function automatic step_t op_answer(input src_e a, input logic fail);
    step_t step;
    step      = '0;
    step.op   = OpAnswer;
    step.a    = a;
    step.b    = SrcZero;
    step.fail = fail;
    return step;
  endfunction

  localparam work_index_t W0 = 2'd0;
  localparam work_index_t W1 = 2'd1;
  localparam work_index_t W2 = 2'd2;

  // Programs
  localparam step_index_t EntryRateRatio = 6'd0;
  localparam step_index_t EntryLinkDelay = 6'd5;
  localparam step_index_t EntryIncrement = 6'd14;
  localparam step_index_t EntryLater = 6'd20;

  function automatic step_t program_step(input step_index_t index);
    case (index)
      // Rate ratio: (dt3 - dt4) * 2^41 / dt4
      6'd0: return op_tdiff(W0, 2'd0, 2'd1);
      6'd1: return op_tdiff(W1, 2'd2, 2'd3);
      6'd2: return op_add(OpSub, W2, SrcW0, SrcW1, 1'b0);
      6'd3: return op_div(W0, SrcW2, SrcW1);
      6'd4: return op_answer(SrcW0, 1'b0);

      // Link delay: (d41 + floor(d41 * r / 2^41) - d32) >>> 1
      6'd5:  return op_check(SrcV0, 1'b1, 32);
      6'd6:  return op_tdiff(W0, 2'd0, 2'd1);
      6'd7:  return op_tdiff(W1, 2'd2, 2'd3);
      6'd8:  return op_check(SrcW0, 1'b0, 47);
      6'd9:  return op_check(SrcW1, 1'b0, 47);
      6'd10: return op_mul(W2, SrcW0, 2'd2, SrcV0, 2'd1);
      6'd11: return op_add(OpSub, W0, SrcW0, SrcW1, 1'b0);
      6'd12: return op_add(OpAdd, W0, SrcW0, SrcW2, 1'b1);
      6'd13: return op_answer(SrcW0, 1'b0);

      // Increment: inc + floor(inc * y / 2^41)
      6'd14: return op_check(SrcV0, 1'b0, 36);
      6'd15: return op_check(SrcV1, 1'b1, 34);
      6'd16: return op_mul(W0, SrcV0, 2'd2, SrcV1, 2'd2);
      6'd17: return op_add(OpAdd, W0, SrcV0, SrcW0, 1'b0);
      6'd18: return op_check(SrcW0, 1'b0, 36);
      6'd19: return op_answer(SrcW0, 1'b0);

      // Sync receipt, Follow_Up, servo and unknown jobs answer with error
      default: return op_answer(SrcZero, 1'b1);
    endcase
  endfunction

  function automatic step_index_t entry(input omp_ts_job_e kind);
    case (kind)
      JobRateRatio: return EntryRateRatio;
      JobLinkDelay: return EntryLinkDelay;
      JobIncrement: return EntryIncrement;
      default: return EntryLater;
    endcase
  endfunction

  // Queue
  logic [NumReq-1:0] valid;
  logic [NumReq-1:0] urgent;
  logic [NumReq-1:0] answer_q;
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
      .answer_i     (answer_q),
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
  logic                          busy_q;
  logic                          started_q;
  step_t                         step_q;
  step_index_t                   next_index_q;
  logic             [NumReq-1:0] place_q;
  logic                          error_q;

  logic                          start;
  logic                          advance;
  logic                          finishing;
  logic                          entering;
  step_index_t                   next_index;
  step_t                         next_step;
  logic                          step_error;

  logic                          tdiff_busy;
  logic                          tdiff_idle_next;
  logic                          tdiff_valid;
  work_index_t                   tdiff_tag;
  omp_ts_interval_t              tdiff_diff;
  logic                          tdiff_error;
  logic                          add_done;
  logic                          mul_done;
  logic                          div_done;
  logic                          div_error;
  logic                          check_fail;

  assign start = busy_q && !started_q && (step_q.op == OpTdiff || !tdiff_busy);

  always_comb begin
    case (step_q.op)
      OpAdd, OpSub: advance = add_done;
      OpMul:        advance = mul_done;
      OpDiv:        advance = div_done;
      default:      advance = start;
    endcase
  end

  assign finishing = start && step_q.op == OpAnswer;
  assign next_index = load ? entry(job.kind) : next_index_q;
  assign next_step = program_step(next_index);
  assign entering = load || (advance && step_q.op != OpAnswer);

  // The next job is granted one cycle ahead of the answer step, so that
  // its operands are copied while the answer goes out. Without a waiting
  // job then, it is granted in the answer cycle or later.
  assign enable = (!load && (!busy_q || finishing)) ||
      (entering && next_step.op == OpAnswer && tdiff_idle_next);

  assign step_error = (tdiff_valid && tdiff_error) || check_fail || (div_done && div_error);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      started_q    <= 1'b0;
      step_q       <= '0;
      next_index_q <= '0;
      place_q      <= '0;
      error_q      <= 1'b0;
      answer_q     <= '0;
    end else begin
      answer_q <= finishing ? place_q : '0;
      if (load) begin
        busy_q       <= 1'b1;
        started_q    <= 1'b0;
        step_q       <= next_step;
        next_index_q <= next_index + 1'b1;
        place_q      <= grant;
        error_q      <= 1'b0;
      end else begin
        error_q <= error_q || step_error;
        if (advance) begin
          started_q <= 1'b0;
          if (step_q.op == OpAnswer) begin
            busy_q <= 1'b0;
          end else begin
            step_q       <= next_step;
            next_index_q <= next_index_q + 1'b1;
          end
        end else if (start) begin
          started_q <= 1'b1;
        end
      end
    end
  end

  // Operand sources
  omp_ts_interval_t [NumWork-1:0] work_q;
  omp_ts_interval_t               a_value;
  omp_ts_interval_t               b_value;

  function automatic omp_ts_interval_t source(input src_e src,
                                              input omp_ts_interval_t [NumWork-1:0] work,
                                              input omp_ts_interval_t [NumValues-1:0] value);
    case (src)
      SrcW0:   return work[0];
      SrcW1:   return work[1];
      SrcW2:   return work[2];
      SrcW3:   return work[3];
      SrcV0:   return value[0];
      SrcV1:   return value[1];
      default: return '0;
    endcase
  endfunction

  assign a_value = source(step_q.a, work_q, value_q);
  assign b_value = source(step_q.b, work_q, value_q);

  // Time differences
  omp_ts_tdiff #(
      .TagWidth(WorkIndexWidth)
  ) u_tdiff (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (start && step_q.op == OpTdiff),
      .tag_i       (step_q.dst),
      .minuend_i   (stamp_q[step_q.stamp_a]),
      .subtrahend_i(stamp_q[step_q.stamp_b]),
      .busy_o      (tdiff_busy),
      .idle_next_o (tdiff_idle_next),
      .valid_o     (tdiff_valid),
      .tag_o       (tdiff_tag),
      .diff_o      (tdiff_diff),
      .error_o     (tdiff_error)
  );

  // Adder, low half then high half
  logic                             add_start;
  logic                             subtract;
  omp_ts_interval_t                 b_operand;
  logic             [  HalfWidth:0] low_sum;
  logic             [  HalfWidth:0] high_sum;
  logic                             add_high_q;
  logic             [HalfWidth-1:0] add_low_q;
  logic                             add_carry_q;
  logic             [HalfWidth-1:0] add_a_high_q;
  logic             [HalfWidth-1:0] add_b_high_q;
  omp_ts_interval_t                 add_result;

  assign add_start = start && (step_q.op == OpAdd || step_q.op == OpSub);
  assign subtract = step_q.op == OpSub;
  assign b_operand = subtract ? ~b_value : b_value;
  assign low_sum   = {1'b0, a_value[HalfWidth-1:0]} + {1'b0, b_operand[HalfWidth-1:0]} +
      (HalfWidth + 1)'(subtract);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_high_q <= 1'b0;
    end else begin
      add_high_q <= add_start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (add_start) begin
      add_low_q    <= low_sum[HalfWidth-1:0];
      add_carry_q  <= low_sum[HalfWidth];
      add_a_high_q <= a_value[ValueWidth-1:HalfWidth];
      add_b_high_q <= b_operand[ValueWidth-1:HalfWidth];
    end
  end

  assign high_sum   = {add_a_high_q[HalfWidth-1], add_a_high_q} +
      {add_b_high_q[HalfWidth-1], add_b_high_q} + (HalfWidth + 1)'(add_carry_q);
  assign add_result = step_q.halve ? {high_sum, add_low_q[HalfWidth-1:1]} :
      {high_sum[HalfWidth-1:0], add_low_q};
  assign add_done = add_high_q;

  // Multiplier
  omp_ts_interval_t mul_product;

  omp_ts_mul u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (start && step_q.op == OpMul),
      .a_i      (a_value),
      .b_i      (b_value),
      .a_limbs_i(step_q.a_limbs),
      .b_limbs_i(step_q.b_limbs),
      .scaled_i (step_q.scaled),
      .done_o   (mul_done),
      .product_o(mul_product)
  );

  // Divider
  omp_ts_interval_t div_quot;

  omp_ts_div u_div (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start && step_q.op == OpDiv),
      .num_i  (a_value),
      .den_i  (b_value),
      .done_o (div_done),
      .error_o(div_error),
      .quot_o (div_quot)
  );

  // Range check
  logic [ValueWidth-1:0] check_mask;
  logic [ValueWidth-1:0] check_bits;

  assign check_mask = {ValueWidth{1'b1}} << (step_q.check_width - CheckWidthBits'(step_q.check_signed));
  assign check_bits = a_value & check_mask;
  assign check_fail = start && step_q.op == OpCheck &&
      !(check_bits == '0 || (step_q.check_signed && check_bits == check_mask));

  // Working registers
  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < NumWork; index++) begin
      if (tdiff_valid && tdiff_tag == work_index_t'(index)) begin
        work_q[index] <= tdiff_diff;
      end else if (add_done && step_q.dst == work_index_t'(index)) begin
        work_q[index] <= add_result;
      end else if (mul_done && step_q.dst == work_index_t'(index)) begin
        work_q[index] <= mul_product;
      end else if (div_done && step_q.dst == work_index_t'(index)) begin
        work_q[index] <= div_quot;
      end
    end
  end

  // Answer, shared by every place. A job with an error answers zero.
  logic                             answer_error;
  logic                             rsp_error_q;
  omp_ts_interval_t [NumValues-1:0] rsp_value_q;

  assign answer_error = error_q || step_q.fail;

  always_ff @(posedge clk_i) begin
    if (finishing) begin
      rsp_error_q    <= answer_error;
      rsp_value_q[0] <= answer_error ? '0 : a_value;
      rsp_value_q[1] <= answer_error ? '0 : b_value;
    end
  end

  for (genvar place = 0; place < NumReq; place++) begin : g_rsp
    assign rsp_o[place].valid = answer_q[place];
    assign rsp_o[place].error = rsp_error_q;
    assign rsp_o[place].value = rsp_value_q;
    assign rsp_o[place].stamp = '0;
  end

`ifndef SYNTHESIS
  // Cycles from the start of service to the answer, each exact
  localparam int unsigned CyclesRateRatio = 45;
  localparam int unsigned CyclesLinkDelay = 25;
  localparam int unsigned CyclesIncrement = 21;
  localparam int unsigned CyclesLater = 2;

  function automatic int unsigned service_cycles(input omp_ts_job_e kind);
    case (kind)
      JobRateRatio: return CyclesRateRatio;
      JobLinkDelay: return CyclesLinkDelay;
      JobIncrement: return CyclesIncrement;
      default: return CyclesLater;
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
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_o[place].valid |=> !rsp_o[place].valid);
    // verilog_format: off
    answer_to_job_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_o[place].valid |-> req_i[place].valid && held[place] && !waiting[place]);
    operands_held_a :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        req_i[place].valid && !rsp_o[place].valid |=> $stable(req_i[place]));
    // verilog_format: on
  end

  one_place_answered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(answer_q));
  in_service_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> $onehot(place_q));
  no_preemption_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !busy_q || finishing);
  // verilog_format: off
  in_service_not_waiting_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q |-> (place_q & waiting) == '0 && (place_q & ~held) == '0);
  place_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q && !finishing |=> place_q == $past(place_q));
  service_cycles_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finishing |-> served_q + 1 == service_cycles(kind_q));
  one_unit_writes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0({tdiff_valid, add_done, mul_done, div_done}));
  tdiff_drained_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (add_done || mul_done || div_done || finishing) |-> !tdiff_busy);
  // verilog_format: on
`endif

endmodule
