// Job programs and step sequencer of the arithmetic unit
//
// A granted job starts at its type's entry in the program table, and the
// sequencer offers its steps in order, one a cycle at most. A step is held
// while a working register it reads or writes still waits for a result, or
// while its unit is busy. The sequencer asks the queue for the next job one
// cycle ahead of an answer whose results all land in time.
module omp_ts_arith_seq
  import omp_ts_pkg::*;
  import omp_ts_arith_pkg::*;
#(
    parameter int unsigned NumReq = 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     load_i,
    input  omp_ts_job_e              kind_i,
    input  logic        [NumReq-1:0] grant_i,
    input  work_mask_t               landing_i,
    input  work_mask_t               landing_next_i,
    input  logic                     sum_start_i,
    input  logic                     sum_done_i,
    input  logic                     mul_ready_i,
    input  logic                     div_idle_i,
    output step_t                    step_o,
    output logic                     busy_o,
    output logic                     issue_o,
    output logic                     finishing_o,
    output logic                     enable_o,
    output logic        [NumReq-1:0] place_o,
    output logic        [NumReq-1:0] answer_o
);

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

  // Sequencer
  logic                     busy_q;
  step_t                    step_q;
  step_index_t              next_index_q;
  logic        [NumReq-1:0] place_q;
  logic        [NumReq-1:0] answer_q;
  work_mask_t               pending_q;
  logic                     sum_pending_q;

  logic                     hold;
  logic                     issue;
  logic                     finishing;
  step_index_t              next_index;
  step_t                    next_step;
  op_e                      coming_op;
  logic                     coming_busy;
  work_mask_t               issue_mask;
  work_mask_t               pending_next;
  logic                     sum_pending_next;
  logic                     all_landed;
  logic                     all_land_next;

  // Hazards. The answer may take results that arrive in its own cycle.
  assign all_landed = (pending_q & ~landing_i) == '0 && !(sum_pending_q && !sum_done_i);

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
      if (step_q.op == OpMul && !mul_ready_i) begin
        hold = 1'b1;
      end
      if (step_q.op == OpDiv && !div_idle_i) begin
        hold = 1'b1;
      end
    end
  end

  assign issue = busy_q && !hold;
  assign finishing = issue && step_q.op == OpAnswer;
  assign issue_mask = issue && writes_work(step_q.op) ? work_bit(step_q.dst) : '0;
  assign next_index = load_i ? entry(kind_i) : next_index_q;
  assign next_step = program_step(next_index);

  assign pending_next = (pending_q & ~landing_i) | issue_mask;
  assign sum_pending_next = (sum_pending_q && !sum_done_i) || sum_start_i;
  assign all_land_next    = (pending_next & ~landing_next_i) == '0 &&
      !(sum_pending_next && !sum_start_i);

  // The next job is granted one cycle ahead of the answer, so that its
  // operands are copied while the answer goes out. The answer issues in the
  // next cycle exactly when it is the coming step and every result it waits
  // for lands by then. Without a waiting job then, the next one is granted in
  // the answer cycle or later.
  assign coming_busy = load_i || (busy_q && !finishing);
  assign coming_op = (load_i || issue) ? next_step.op : step_q.op;
  assign enable_o = (!load_i && (!busy_q || finishing)) ||
      (coming_busy && coming_op == OpAnswer && all_land_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      step_q        <= '0;
      next_index_q  <= '0;
      place_q       <= '0;
      pending_q     <= '0;
      sum_pending_q <= 1'b0;
      answer_q      <= '0;
    end else begin
      answer_q      <= finishing ? place_q : '0;
      pending_q     <= pending_next;
      sum_pending_q <= sum_pending_next;
      if (load_i) begin
        busy_q       <= 1'b1;
        step_q       <= next_step;
        next_index_q <= next_index + 1'b1;
        place_q      <= grant_i;
      end else if (issue) begin
        if (step_q.op == OpAnswer) begin
          busy_q <= 1'b0;
        end else begin
          step_q       <= next_step;
          next_index_q <= next_index_q + 1'b1;
        end
      end
    end
  end

  assign step_o      = step_q;
  assign busy_o      = busy_q;
  assign issue_o     = issue;
  assign finishing_o = finishing;
  assign place_o     = place_q;
  assign answer_o    = answer_q;

`ifndef SYNTHESIS
  // verilog_format: off
  landing_was_pending_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) (landing_i & ~pending_q) == '0);
  landing_predicted_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      rst_ni && $past(rst_ni) |->
      landing_i == $past(landing_next_i) && sum_done_i == $past(sum_start_i));
  idle_between_jobs_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      load_i |-> pending_next == '0 && !sum_pending_next);
  // verilog_format: on
`endif

endmodule
