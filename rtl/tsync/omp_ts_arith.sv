// Shared arithmetic unit of the time synchronization core
//
// Requesters hold their jobs in one place each, and the queue hands the
// sequencer one job at a time, urgent jobs first. The sequencer copies the
// job's operands and issues its type's fixed list of steps in order, at most
// one a cycle, to a pipelined time difference, a limb multiplier, a divider,
// a two-cycle adder and a stamp adder. A step waits only while a working
// register it reads or writes still has a result on its way, so independent
// steps overlap, and the answer takes the last results as they arrive.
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
  localparam int unsigned NumValues = NumJobValues;
  localparam int unsigned NumWork = 4;
  localparam int unsigned WorkIndexWidth = $clog2(NumWork);
  localparam int unsigned TdiffTagWidth = WorkIndexWidth + 1;
  localparam int unsigned CheckWidthBits = $clog2(ValueWidth);
  localparam int unsigned StepIndexWidth = 6;
  localparam int unsigned LimbWidth = 16;
  localparam int unsigned GainWidth = ValueWidth / 2;
  localparam int unsigned FarValue = NumValues - 1;

  typedef logic [WorkIndexWidth-1:0] work_index_t;
  typedef logic [StepIndexWidth-1:0] step_index_t;
  typedef logic [NumWork-1:0] work_mask_t;

  // Step format. A job issues its type's steps in order from its entry, at
  // most one a cycle. A step is held while a working register that it reads
  // or writes waits for a result, or while its unit is busy. Every unit reads
  // its operands in the issue cycle. The cycles below run from the issue to
  // the first step that can read the result. The answer waits for every
  // result, taking the last ones in the cycle they arrive, and gives W0 up to
  // W2 as value[0] up to value[2], the far flag as value[3] and the stamp sum
  // as the stamp, as its fields ask.
  typedef enum logic [2:0] {
    OpAnswer   = 3'd0,  // answer, error with fail
    OpTdiff    = 3'd1,  // w[dst] = stamp[stamp_a] - stamp[stamp_b], 4 cycles
    OpAdd      = 3'd2,  // w[dst] = a + b, or (a + b) >>> 1 with halve, 2 cycles
    OpSub      = 3'd3,  // w[dst] = a - b, or (a - b) >>> 1 with halve, 2 cycles
    OpMul      = 3'd4,  // w[dst] = floor(a * b / 2^shift), partials + 3 cycles
    OpDiv      = 3'd5,  // w[dst] = trunc(a * 2^41 / b), 32 divisor bits kept, 21 cycles
    OpCheck    = 3'd6,  // nothing but the check
    OpStampAdd = 3'd7   // sum = stamp[stamp_a] + a, a in [0, 1 s), 2 cycles
  } op_e;

  typedef enum logic [3:0] {
    SrcW0     = 4'd0,
    SrcW1     = 4'd1,
    SrcW2     = 4'd2,
    SrcW3     = 4'd3,
    SrcV0     = 4'd4,
    SrcV1     = 4'd5,
    SrcV2     = 4'd6,
    SrcV3     = 4'd7,
    SrcV3High = 4'd8,
    SrcV3Low  = 4'd9,
    SrcZero   = 4'd10
  } src_e;

  typedef enum logic [2:0] {
    Stamp0   = 3'd0,
    Stamp1   = 3'd1,
    Stamp2   = 3'd2,
    Stamp3   = 3'd3,
    StampSum = 3'd4
  } stamp_e;

  // Range check of a, at issue, on any step: a must fit check_width bits,
  // counting the sign bit when signed
  typedef enum logic [1:0] {
    CheckNone     = 2'd0,
    CheckSigned   = 2'd1,
    CheckUnsigned = 2'd2
  } check_e;

  // The multiplier takes each operand as limbs of 16 bits, less one in
  // a_limbs and b_limbs, the top limb signed unless b is marked unsigned.
  // An operand that does not fit its limbs fails the job. A multiply can
  // issue as many cycles after the one before as that one had partials.
  typedef struct packed {
    op_e                       op;
    src_e                      a;
    src_e                      b;
    work_index_t               dst;
    stamp_e                    stamp_a;
    stamp_e                    stamp_b;
    check_e                    check;
    logic [CheckWidthBits-1:0] check_width;
    logic                      halve;
    logic [1:0]                a_limbs;
    logic [1:0]                b_limbs;
    logic                      b_unsigned;
    logic [5:0]                shift;
    logic                      far_flag;
    logic [1:0]                count;
    logic                      stamp;
    logic                      fail;
  } step_t;

  // Step constructors
  function automatic step_t blank(input op_e op);
    step_t step;
    step    = '0;
    step.op = op;
    step.a  = SrcZero;
    step.b  = SrcZero;
    return step;
  endfunction

  // A time difference out of range fails the job, or with far_flag sets the
  // far flag and gives zero
  function automatic step_t op_tdiff(input work_index_t dst, input stamp_e stamp_a,
                                     input stamp_e stamp_b, input logic far_flag);
    step_t step;
    step          = blank(OpTdiff);
    step.dst      = dst;
    step.stamp_a  = stamp_a;
    step.stamp_b  = stamp_b;
    step.far_flag = far_flag;
    return step;
  endfunction

  function automatic step_t op_add(input op_e op, input work_index_t dst, input src_e a,
                                   input src_e b, input logic halve);
    step_t step;
    step       = blank(op);
    step.dst   = dst;
    step.a     = a;
    step.b     = b;
    step.halve = halve;
    return step;
  endfunction

  function automatic step_t op_mul(input work_index_t dst, input src_e a, input logic [2:0] a_limbs,
                                   input src_e b, input logic [2:0] b_limbs,
                                   input logic b_unsigned, input logic [5:0] shift);
    step_t step;
    step            = blank(OpMul);
    step.dst        = dst;
    step.a          = a;
    step.b          = b;
    step.a_limbs    = 2'(a_limbs - 1'b1);
    step.b_limbs    = 2'(b_limbs - 1'b1);
    step.b_unsigned = b_unsigned;
    step.shift      = shift;
    return step;
  endfunction

  function automatic step_t op_div(input work_index_t dst, input src_e a, input src_e b);
    step_t step;
    step     = blank(OpDiv);
    step.dst = dst;
    step.a   = a;
    step.b   = b;
    return step;
  endfunction

  function automatic step_t op_stamp_add(input stamp_e stamp_a, input src_e a);
    step_t step;
    step         = blank(OpStampAdd);
    step.stamp_a = stamp_a;
    step.a       = a;
    return step;
  endfunction

  function automatic step_t checked(input step_t base, input check_e check,
                                    input logic [CheckWidthBits-1:0] width);
    step_t step;
    step             = base;
    step.check       = check;
    step.check_width = width;
    return step;
  endfunction

  function automatic step_t op_check(input src_e a, input check_e check,
                                     input logic [CheckWidthBits-1:0] width);
    step_t step;
    step   = blank(OpCheck);
    step.a = a;
    return checked(step, check, width);
  endfunction

  function automatic step_t op_answer(input logic [1:0] count, input logic far_flag,
                                      input logic stamp, input logic fail);
    step_t step;
    step          = blank(OpAnswer);
    step.count    = count;
    step.far_flag = far_flag;
    step.stamp    = stamp;
    step.fail     = fail;
    return step;
  endfunction

  localparam work_index_t W0 = 2'd0;
  localparam work_index_t W1 = 2'd1;
  localparam work_index_t W2 = 2'd2;
  localparam work_index_t W3 = 2'd3;
  localparam logic [5:0] Rate = 6'd41;
  localparam logic [5:0] Gain = 6'd16;

  // Programs
  localparam step_index_t EntryRateRatio = 6'd0;
  localparam step_index_t EntryLinkDelay = 6'd5;
  localparam step_index_t EntryIncrement = 6'd12;
  localparam step_index_t EntrySyncReceipt = 6'd17;
  localparam step_index_t EntryFollowUp = 6'd28;
  localparam step_index_t EntryServo = 6'd35;
  localparam step_index_t EntryUnknown = 6'd41;

  function automatic step_t program_step(input step_index_t index);
    case (index)
      // Rate ratio: (dt3 - dt4) * 2^41 / dt4
      6'd0: return op_tdiff(W0, Stamp0, Stamp1, 1'b0);
      6'd1: return op_tdiff(W1, Stamp2, Stamp3, 1'b0);
      6'd2: return op_add(OpSub, W2, SrcW0, SrcW1, 1'b0);
      6'd3: return op_div(W0, SrcW2, SrcW1);
      6'd4: return op_answer(1, 1'b0, 1'b0, 1'b0);

      // Link delay: (d41 + floor(d41 * r / 2^41) - d32) >>> 1
      6'd5:  return op_tdiff(W0, Stamp0, Stamp1, 1'b0);
      6'd6:  return op_tdiff(W1, Stamp2, Stamp3, 1'b0);
      6'd7:  return checked(op_mul(W2, SrcW0, 3, SrcV0, 2, 1'b0, Rate), CheckUnsigned, 47);
      6'd8:  return op_check(SrcW1, CheckUnsigned, 47);
      6'd9:  return op_add(OpSub, W0, SrcW0, SrcW1, 1'b0);
      6'd10: return op_add(OpAdd, W0, SrcW0, SrcW2, 1'b1);
      6'd11: return op_answer(1, 1'b0, 1'b0, 1'b0);

      // Increment: inc + floor(inc * y / 2^41)
      6'd12: return checked(op_mul(W0, SrcV0, 3, SrcV1, 3, 1'b0, Rate), CheckUnsigned, 36);
      6'd13: return op_check(SrcV1, CheckSigned, 34);
      6'd14: return op_add(OpAdd, W0, SrcV0, SrcW0, 1'b0);
      6'd15: return op_check(SrcW0, CheckUnsigned, 36);
      6'd16: return op_answer(1, 1'b0, 1'b0, 1'b0);

      // Sync receipt: rate ratio, link delay in local time, interval since
      // the origin, grandmaster time and offset. The correction needs no
      // check of its own, because the other terms are below 2^48, so a sum
      // that wraps lands far outside [0, 1 s) and fails there.
      6'd17: return op_mul(W0, SrcV3, 2, SrcV2, 2, 1'b0, Rate);
      6'd18: return op_add(OpAdd, W1, SrcV3, SrcV2, 1'b0);
      6'd19: return checked(op_mul(W2, SrcV1, 3, SrcV2, 2, 1'b0, Rate), CheckSigned, 47);
      6'd20: return op_add(OpAdd, W1, SrcW1, SrcW0, 1'b0);
      6'd21: return op_add(OpSub, W2, SrcV1, SrcW2, 1'b0);
      6'd22: return op_mul(W0, SrcW2, 3, SrcW1, 3, 1'b0, Rate);
      6'd23: return op_add(OpAdd, W3, SrcV0, SrcW2, 1'b0);
      6'd24: return op_add(OpAdd, W3, SrcW3, SrcW0, 1'b0);
      6'd25: return op_stamp_add(Stamp1, SrcW3);
      6'd26: return op_tdiff(W0, Stamp0, StampSum, 1'b1);
      6'd27: return op_answer(3, 1'b1, 1'b1, 1'b0);

      // Follow_Up: c + R + floor(R * RR / 2^41). The correction is checked
      // to keep the sum from wrapping, and the rate ratio while the time
      // difference is under way.
      6'd28: return op_tdiff(W0, Stamp0, Stamp1, 1'b0);
      6'd29: return op_check(SrcV1, CheckSigned, 40);
      6'd30: return op_add(OpAdd, W0, SrcW0, SrcV2, 1'b0);
      6'd31: return checked(op_mul(W1, SrcW0, 3, SrcV1, 3, 1'b0, Rate), CheckUnsigned, 47);
      6'd32: return checked(op_add(OpAdd, W2, SrcV0, SrcW0, 1'b0), CheckSigned, 63);
      6'd33: return op_add(OpAdd, W0, SrcW2, SrcW1, 1'b0);
      6'd34: return op_answer(1, 1'b0, 1'b0, 1'b0);

      // Servo: RR - floor(kp * o / 2^16) - floor(ki * (s + o) / 2^16). The
      // limits of o, s + o and RR keep every product and sum inside 64 bits.
      6'd35: return checked(op_mul(W2, SrcV0, 3, SrcV3High, 2, 1'b1, Gain), CheckSigned, 46);
      6'd36: return op_add(OpAdd, W1, SrcV2, SrcV0, 1'b0);
      6'd37: return checked(op_mul(W3, SrcW1, 3, SrcV3Low, 2, 1'b1, Gain), CheckSigned, 46);
      6'd38: return checked(op_add(OpSub, W0, SrcV1, SrcW2, 1'b0), CheckSigned, 40);
      6'd39: return op_add(OpSub, W0, SrcW0, SrcW3, 1'b0);
      6'd40: return op_answer(2, 1'b0, 1'b0, 1'b0);

      // Unknown job types answer with error
      default: return op_answer(0, 1'b0, 1'b0, 1'b1);
    endcase
  endfunction

  function automatic step_index_t entry(input omp_ts_job_e kind);
    case (kind)
      JobRateRatio:   return EntryRateRatio;
      JobLinkDelay:   return EntryLinkDelay;
      JobIncrement:   return EntryIncrement;
      JobSyncReceipt: return EntrySyncReceipt;
      JobFollowUp:    return EntryFollowUp;
      JobServo:       return EntryServo;
      default:        return EntryUnknown;
    endcase
  endfunction

  // Step fields
  function automatic logic reads_work(input src_e src);
    return src inside {SrcW0, SrcW1, SrcW2, SrcW3};
  endfunction

  function automatic work_mask_t work_bit(input work_index_t index);
    return work_mask_t'(1) << index;
  endfunction

  function automatic work_mask_t read_mask(input src_e a, input src_e b);
    work_mask_t mask;
    mask = '0;
    if (reads_work(a)) begin
      mask |= work_bit(work_index_t'(a));
    end
    if (reads_work(b)) begin
      mask |= work_bit(work_index_t'(b));
    end
    return mask;
  endfunction

  function automatic logic writes_work(input op_e op);
    return op inside {OpTdiff, OpAdd, OpSub, OpMul, OpDiv};
  endfunction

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
  step_t                         step_q;
  step_index_t                   next_index_q;
  logic             [NumReq-1:0] place_q;
  logic                          error_q;
  logic                          far_q;
  work_mask_t                    pending_q;
  logic                          sum_pending_q;

  logic                          hold;
  logic                          issue;
  logic                          finishing;
  step_index_t                   next_index;
  step_t                         next_step;
  op_e                           coming_op;
  logic                          coming_busy;
  work_mask_t                    issue_mask;
  work_mask_t                    landing;
  work_mask_t                    landing_next;
  work_mask_t                    pending_next;
  logic                          sum_pending_next;
  logic                          all_landed;
  logic                          all_land_next;
  logic                          check_fail;
  logic                          operand_fail;
  logic                          step_error;
  logic                          far_now;

  logic                          tdiff_valid_next;
  // The far bit of the announced tag is not needed ahead
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TdiffTagWidth-1:0]      tdiff_tag_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          tdiff_valid;
  logic [TdiffTagWidth-1:0]      tdiff_tag;
  omp_ts_interval_t              tdiff_diff;
  logic                          tdiff_error;
  logic                          add_start;
  logic                          add_done;
  work_index_t                   add_dst_q;
  omp_ts_interval_t              add_result;
  logic                          mul_ready;
  logic                          mul_done_next;
  work_index_t                   mul_tag_next;
  logic                          mul_done;
  work_index_t                   mul_tag;
  omp_ts_interval_t              mul_product;
  logic                          div_idle;
  logic                          div_done_next;
  logic                          div_done;
  logic                          div_error;
  work_index_t                   div_dst_q;
  omp_ts_interval_t              div_quot;
  logic                          sum_start;
  logic                          sum_done;
  logic                          sum_error;
  omp_ts_stamp_t                 sum_result;
  omp_ts_stamp_t                 sum_q;

  // Hazards. The answer may take results that arrive in its own cycle.
  assign all_landed = (pending_q & ~landing) == '0 && !(sum_pending_q && !sum_done);

  always_comb begin
    hold = 1'b0;
    if (step_q.op == OpAnswer) begin
      hold = !all_landed;
    end else begin
      if ((read_mask(step_q.a, step_q.b) & pending_q) != '0) begin
        hold = 1'b1;
      end
      if (writes_work(step_q.op) && pending_q[step_q.dst]) begin
        hold = 1'b1;
      end
      if (step_q.op == OpTdiff && (step_q.stamp_a == StampSum || step_q.stamp_b == StampSum) &&
          sum_pending_q) begin
        hold = 1'b1;
      end
      if (step_q.op == OpStampAdd && sum_pending_q) begin
        hold = 1'b1;
      end
      if (step_q.op == OpMul && !mul_ready) begin
        hold = 1'b1;
      end
      if (step_q.op == OpDiv && !div_idle) begin
        hold = 1'b1;
      end
    end
  end

  assign issue      = busy_q && !hold;
  assign finishing  = issue && step_q.op == OpAnswer;
  assign issue_mask = issue && writes_work(step_q.op) ? work_bit(step_q.dst) : '0;
  assign next_index = load ? entry(job.kind) : next_index_q;
  assign next_step  = program_step(next_index);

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
      landing_next |= work_bit(step_q.dst);
    end
    if (mul_done_next) begin
      landing_next |= work_bit(mul_tag_next);
    end
    if (div_done_next) begin
      landing_next |= work_bit(div_dst_q);
    end
  end

  assign pending_next     = (pending_q & ~landing) | issue_mask;
  assign sum_pending_next = (sum_pending_q && !sum_done) || sum_start;
  assign all_land_next    = (pending_next & ~landing_next) == '0 && !(sum_pending_next && !sum_start);

  // The next job is granted one cycle ahead of the answer, so that its
  // operands are copied while the answer goes out. The answer issues in the
  // next cycle exactly when it is the coming step and every result it waits
  // for lands by then. Without a waiting job then, the next one is granted in
  // the answer cycle or later.
  assign coming_busy = load || (busy_q && !finishing);
  assign coming_op   = (load || issue) ? next_step.op : step_q.op;
  assign enable = (!load && (!busy_q || finishing)) ||
      (coming_busy && coming_op == OpAnswer && all_land_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      step_q        <= '0;
      next_index_q  <= '0;
      place_q       <= '0;
      error_q       <= 1'b0;
      far_q         <= 1'b0;
      pending_q     <= '0;
      sum_pending_q <= 1'b0;
      answer_q      <= '0;
    end else begin
      answer_q      <= finishing ? place_q : '0;
      pending_q     <= pending_next;
      sum_pending_q <= sum_pending_next;
      if (load) begin
        busy_q       <= 1'b1;
        step_q       <= next_step;
        next_index_q <= next_index + 1'b1;
        place_q      <= grant;
        error_q      <= 1'b0;
        far_q        <= 1'b0;
      end else begin
        error_q <= error_q || step_error;
        far_q   <= far_q || far_now;
        if (issue) begin
          if (step_q.op == OpAnswer) begin
            busy_q <= 1'b0;
          end else begin
            step_q       <= next_step;
            next_index_q <= next_index_q + 1'b1;
          end
        end
      end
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

  function automatic omp_ts_stamp_t stamp_source(input stamp_e select,
                                                 input omp_ts_stamp_t [NumStamps-1:0] stamps,
                                                 input omp_ts_stamp_t sum);
    case (select)
      Stamp0:  return stamps[0];
      Stamp1:  return stamps[1];
      Stamp2:  return stamps[2];
      Stamp3:  return stamps[3];
      default: return sum;
    endcase
  endfunction

  assign a_value = source(step_q.a, work_q, value_q);
  assign b_value = source(step_q.b, work_q, value_q);

  // Checks at issue
  assign check_fail = issue && step_q.check != CheckNone &&
      !fits(a_value, 32'(step_q.check_width), step_q.check == CheckSigned);
  assign operand_fail = issue && step_q.op == OpMul &&
      !(fits(a_value, LimbWidth * (32'(step_q.a_limbs) + 1), 1'b1) &&
        fits(b_value, LimbWidth * (32'(step_q.b_limbs) + 1), !step_q.b_unsigned));

  // Time differences
  omp_ts_tdiff #(
      .TagWidth(TdiffTagWidth)
  ) u_tdiff (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (issue && step_q.op == OpTdiff),
      .tag_i       ({step_q.far_flag, step_q.dst}),
      .minuend_i   (stamp_source(step_q.stamp_a, stamp_q, sum_q)),
      .subtrahend_i(stamp_source(step_q.stamp_b, stamp_q, sum_q)),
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

  assign add_start = issue && (step_q.op == OpAdd || step_q.op == OpSub);
  assign subtract  = step_q.op == OpSub;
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
      add_dst_q    <= step_q.dst;
      add_halve_q  <= step_q.halve;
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
      .start_i     (issue && step_q.op == OpMul),
      .a_i         (a_value),
      .b_i         (b_value),
      .a_limbs_i   (step_q.a_limbs),
      .b_limbs_i   (step_q.b_limbs),
      .b_unsigned_i(step_q.b_unsigned),
      .shift_i     (step_q.shift),
      .tag_i       (step_q.dst),
      .ready_o     (mul_ready),
      .done_next_o (mul_done_next),
      .tag_next_o  (mul_tag_next),
      .done_o      (mul_done),
      .tag_o       (mul_tag),
      .product_o   (mul_product)
  );

  // Divider
  always_ff @(posedge clk_i) begin
    if (issue && step_q.op == OpDiv) begin
      div_dst_q <= step_q.dst;
    end
  end

  omp_ts_div u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (issue && step_q.op == OpDiv),
      .num_i      (a_value),
      .den_i      (b_value),
      .idle_o     (div_idle),
      .done_next_o(div_done_next),
      .done_o     (div_done),
      .error_o    (div_error),
      .quot_o     (div_quot)
  );

  // Stamp adder
  assign sum_start = issue && step_q.op == OpStampAdd;

  omp_ts_stamp_sum u_stamp_sum (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (sum_start),
      .stamp_i   (stamp_source(step_q.stamp_a, stamp_q, sum_q)),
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

  assign answer_error = error_q || step_error || step_q.fail;
  assign sum_d        = sum_done ? sum_result : sum_q;

  always_ff @(posedge clk_i) begin
    if (finishing) begin
      rsp_error_q <= answer_error;
      for (int unsigned index = 0; index < FarValue; index++) begin
        rsp_value_q[index] <= (answer_error || index >= 32'(step_q.count)) ? '0 : work_d[index];
      end
      rsp_value_q[FarValue] <= ValueWidth'(!answer_error && step_q.far_flag && (far_q || far_now));
      rsp_stamp_q <= (answer_error || !step_q.stamp) ? '0 : sum_d;
    end
  end

  for (genvar place = 0; place < NumReq; place++) begin : g_rsp
    assign rsp_o[place].valid = answer_q[place];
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
  landing_was_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (landing & ~pending_q) == '0);
  landing_predicted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && $past(rst_ni) |-> landing == $past(landing_next) && sum_done == $past(sum_start));
  idle_between_jobs_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load |-> pending_next == '0 && !sum_pending_next && mul_ready && (div_idle || div_done));
  // verilog_format: on

  for (genvar index = 0; index < NumWork; index++) begin : g_work_checks
    // verilog_format: off
    one_writer_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        $countones({tdiff_valid && tdiff_tag[WorkIndexWidth-1:0] == work_index_t'(index),
                    add_done && add_dst_q == work_index_t'(index),
                    mul_done && mul_tag == work_index_t'(index),
                    div_done && div_dst_q == work_index_t'(index)}) <= 1);
    // verilog_format: on
  end
`endif

endmodule
