// Step format of the arithmetic unit's programs
package omp_ts_arith_pkg;
  import omp_ts_pkg::*;

  localparam int unsigned NumWork = 4;
  localparam int unsigned WorkIndexWidth = $clog2(NumWork);
  localparam int unsigned CheckWidthBits = $clog2($bits(omp_ts_interval_t));
  localparam int unsigned StepIndexWidth = 6;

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
                                   input src_e b, input logic [2:0] b_limbs, input logic b_unsigned,
                                   input logic [5:0] shift);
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

endpackage
