// Servo step: the difference of two timestamps in PTP form
//
// We subtract both ways at once, each in four short stages (fraction,
// nanoseconds with their borrow, then the seconds in two halves), and keep
// the one that comes out non-negative. The result is a magnitude with a sign,
// as a step of the synchronized clock takes it.
module omp_ts_servo_step
  import omp_pkg::*;
  import omp_ts_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          valid_i,
    input  omp_ts_stamp_t minuend_i,
    input  omp_ts_stamp_t subtrahend_i,
    output omp_ts_step_t  step_o
);

  localparam int unsigned LowWidth = 32;
  localparam int unsigned HighWidth = SecWidth - LowWidth;
  localparam int unsigned NumWays = 2;
  localparam int unsigned Stages = 4;
  localparam logic [NsWidth-1:0] Billion = NsWidth'(NsPerSecond);

  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  // Way 0 is minuend less subtrahend, way 1 the reverse
  omp_ts_stamp_t [NumWays-1:0] left;
  omp_ts_stamp_t [NumWays-1:0] right;
  omp_ts_stamp_t [NumWays-1:0] result;
  logic          [NumWays-1:0] negative;

  assign left[0]  = minuend_i;
  assign right[0] = subtrahend_i;
  assign left[1]  = subtrahend_i;
  assign right[1] = minuend_i;

  for (genvar w = 0; w < NumWays; w++) begin : g_way
    // Fraction, nanoseconds and low seconds apart
    logic [StampFracWidth-1:0] frac1_q;
    logic                      frac_borrow1_q;
    logic [         NsWidth:0] ns1_q;
    logic [      LowWidth-1:0] sec_low1_q;
    logic                      low_borrow1_q;
    logic [     HighWidth-1:0] left_high1_q;
    logic [     HighWidth-1:0] right_high1_q;

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        {frac_borrow1_q, frac1_q} <= {1'b0, left[w].frac} - {1'b0, right[w].frac};
        ns1_q <= {1'b0, left[w].ns} - {1'b0, right[w].ns};
        {low_borrow1_q, sec_low1_q} <= {1'b0, left[w].sec[LowWidth-1:0]} -
            {1'b0, right[w].sec[LowWidth-1:0]};
        left_high1_q <= left[w].sec[SecWidth-1:LowWidth];
        right_high1_q <= right[w].sec[SecWidth-1:LowWidth];
      end
    end

    // Fraction borrow into the nanoseconds, high seconds
    logic [StampFracWidth-1:0] frac2_q;
    logic [         NsWidth:0] ns2_q;
    logic [      LowWidth-1:0] sec_low2_q;
    logic [       HighWidth:0] sec_high2_q;

    always_ff @(posedge clk_i) begin
      if (valid_q[0]) begin
        frac2_q <= frac1_q;
        ns2_q <= ns1_q - (NsWidth + 1)'(frac_borrow1_q);
        sec_low2_q <= sec_low1_q;
        sec_high2_q <= {1'b0, left_high1_q} - {1'b0, right_high1_q} -
            (HighWidth + 1)'(low_borrow1_q);
      end
    end

    // Nanosecond borrow
    logic [StampFracWidth-1:0] frac3_q;
    logic [       NsWidth-1:0] ns3_q;
    logic [      LowWidth-1:0] sec_low3_q;
    logic                      sec_borrow3_q;
    logic [       HighWidth:0] sec_high3_q;
    logic                      ns_negative;
    logic [       NsWidth-1:0] ns_wrapped;

    assign ns_negative = ns2_q[NsWidth];
    assign ns_wrapped  = ns2_q[NsWidth-1:0] + Billion;

    always_ff @(posedge clk_i) begin
      if (valid_q[1]) begin
        frac3_q                     <= frac2_q;
        ns3_q                       <= ns_negative ? ns_wrapped : ns2_q[NsWidth-1:0];
        {sec_borrow3_q, sec_low3_q} <= {1'b0, sec_low2_q} - (LowWidth + 1)'(ns_negative);
        sec_high3_q                 <= sec_high2_q;
      end
    end

    // Seconds borrow, and the sign of the whole difference
    logic [HighWidth:0] sec_high4;

    assign sec_high4 = sec_high3_q - (HighWidth + 1)'(sec_borrow3_q);

    always_ff @(posedge clk_i) begin
      if (valid_q[2]) begin
        result[w].frac <= frac3_q;
        result[w].ns   <= ns3_q;
        result[w].sec  <= {sec_high4[HighWidth-1:0], sec_low3_q};
        negative[w]    <= sec_high4[HighWidth];
      end
    end
  end

  // A zero difference comes out of way 0
  always_comb begin
    step_o          = '0;
    step_o.valid    = valid_q[Stages-1];
    step_o.negative = negative[0];
    step_o.value    = negative[0] ? result[1] : result[0];
  end

`ifndef SYNTHESIS
  // verilog_format: off
  step_ns_legal_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      step_o.valid |-> 32'(step_o.value.ns) < NsPerSecond);
  one_way_negative_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      step_o.valid |-> !(negative[0] && negative[1]));
  // verilog_format: on
`endif

endmodule
