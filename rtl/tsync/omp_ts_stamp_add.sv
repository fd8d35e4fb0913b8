// Stamp adder: both clocks of a captured time plus a signed adjustment
//
// The adjustment is a signed count of 2^-16 ns below 2^23 ns in magnitude,
// so the nanoseconds wrap at most once and the seconds move by at most one.
// Four stages, one add in depth each: the fraction with its carry, the signed
// nanosecond sum, both wrapped candidates with the borrow out of the seconds,
// then the selection with the carry into the seconds. The step count is passed
// along.
module omp_ts_stamp_add
  import omp_pkg::*;
  import omp_ts_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  omp_ts_now_t        now_i,
    input  logic signed [39:0] adjust_i,
    output logic               valid_o,
    output omp_ts_now_t        stamp_o
);

  localparam int unsigned NumClocks = 2;
  localparam int unsigned ClockLocal = 0;
  localparam int unsigned ClockSync = 1;
  localparam int unsigned AdjustWidth = 40;
  localparam int unsigned AdjustNsWidth = AdjustWidth - StampFracWidth;
  localparam int unsigned SumWidth = 32;
  localparam logic [SumWidth-1:0] Billion = SumWidth'(NsPerSecond);

  omp_ts_stamp_t [NumClocks-1:0] clock_in;

  assign clock_in[ClockLocal] = now_i.local_time;
  assign clock_in[ClockSync]  = now_i.sync_time;

  // Stage 1: fraction and its carry
  logic                                        valid1_q;
  logic [     NumClocks-1:0][    SecWidth-1:0] sec1_q;
  logic [     NumClocks-1:0][     NsWidth-1:0] ns1_q;
  logic [     NumClocks-1:0][StampFracWidth:0] frac1_q;
  logic [ AdjustNsWidth-1:0]                   adjust_ns1_q;
  logic [StepCountWidth-1:0]                   steps1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int unsigned c = 0; c < NumClocks; c++) begin
        sec1_q[c]  <= clock_in[c].sec;
        ns1_q[c]   <= clock_in[c].ns;
        frac1_q[c] <= {1'b0, clock_in[c].frac} + {1'b0, adjust_i[StampFracWidth-1:0]};
      end
      adjust_ns1_q <= adjust_i[AdjustWidth-1:StampFracWidth];
      steps1_q     <= now_i.steps;
    end
  end

  // Stage 2: signed nanosecond sum
  logic                                          valid2_q;
  logic [     NumClocks-1:0][      SecWidth-1:0] sec2_q;
  logic [     NumClocks-1:0][      SumWidth-1:0] ns2_q;
  logic [     NumClocks-1:0][StampFracWidth-1:0] frac2_q;
  logic [StepCountWidth-1:0]                     steps2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      for (int unsigned c = 0; c < NumClocks; c++) begin
        sec2_q[c] <= sec1_q[c];
        ns2_q[c]   <= SumWidth'(ns1_q[c]) +
            {{(SumWidth - AdjustNsWidth) {adjust_ns1_q[AdjustNsWidth-1]}}, adjust_ns1_q} +
            SumWidth'(frac1_q[c][StampFracWidth]);
        frac2_q[c] <= frac1_q[c][StampFracWidth-1:0];
      end
      steps2_q <= steps1_q;
    end
  end

  // Stage 3: the sum and both wrapped candidates
  logic                                          valid3_q;
  logic [     NumClocks-1:0][      SecWidth-1:0] sec3_q;
  logic [     NumClocks-1:0][       NsWidth-1:0] ns3_q;
  logic [     NumClocks-1:0][       NsWidth-1:0] ns_up3_q;
  logic [     NumClocks-1:0][       NsWidth-1:0] ns_down3_q;
  logic [     NumClocks-1:0]                     borrow3_q;
  logic [     NumClocks-1:0]                     carry3_q;
  logic [     NumClocks-1:0][StampFracWidth-1:0] frac3_q;
  logic [StepCountWidth-1:0]                     steps3_q;
  logic [     NumClocks-1:0][      SumWidth-1:0] ns_up;
  logic [     NumClocks-1:0][      SumWidth-1:0] ns_down;

  always_comb begin
    for (int unsigned c = 0; c < NumClocks; c++) begin
      ns_up[c]   = ns2_q[c] + Billion;
      ns_down[c] = ns2_q[c] - Billion;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      for (int unsigned c = 0; c < NumClocks; c++) begin
        sec3_q[c]     <= sec2_q[c] - SecWidth'(ns2_q[c][SumWidth-1]);
        ns3_q[c]      <= ns2_q[c][NsWidth-1:0];
        ns_up3_q[c]   <= ns_up[c][NsWidth-1:0];
        ns_down3_q[c] <= ns_down[c][NsWidth-1:0];
        borrow3_q[c]  <= ns2_q[c][SumWidth-1];
        carry3_q[c]   <= !ns_down[c][SumWidth-1];
        frac3_q[c]    <= frac2_q[c];
      end
      steps3_q <= steps2_q;
    end
  end

  // Stage 4: selection and the carry into the seconds. The borrow is taken
  // in stage 3, because a seconds adder steered by both flags missed the
  // clock at eight ports.
  omp_ts_stamp_t [NumClocks-1:0] clock_out;

  always_comb begin
    for (int unsigned c = 0; c < NumClocks; c++) begin
      clock_out[c].frac = frac3_q[c];
      if (borrow3_q[c]) begin
        clock_out[c].ns  = ns_up3_q[c];
        clock_out[c].sec = sec3_q[c];
      end else if (carry3_q[c]) begin
        clock_out[c].ns  = ns_down3_q[c];
        clock_out[c].sec = sec3_q[c] + 1'b1;
      end else begin
        clock_out[c].ns  = ns3_q[c];
        clock_out[c].sec = sec3_q[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      stamp_o <= '0;
    end else begin
      valid_o <= valid3_q;
      if (valid3_q) begin
        stamp_o.local_time <= clock_out[ClockLocal];
        stamp_o.sync_time  <= clock_out[ClockSync];
        stamp_o.steps      <= steps3_q;
      end
    end
  end

`ifndef SYNTHESIS
  localparam int unsigned Stages = 4;

  input_normalized_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) valid_i |->
      32'(now_i.local_time.ns) < NsPerSecond && 32'(now_i.sync_time.ns) < NsPerSecond);
  output_normalized_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) valid_o |->
      32'(stamp_o.local_time.ns) < NsPerSecond && 32'(stamp_o.sync_time.ns) < NsPerSecond);
  fixed_latency_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) valid_i |-> ##Stages valid_o);
  no_extra_output_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) valid_o |-> $past(valid_i, Stages));
`endif

endmodule
