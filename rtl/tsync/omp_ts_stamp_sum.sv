// Timestamp plus an interval below one second
//
// The interval's nanoseconds and fraction are added to the timestamp's in the
// first cycle, and the second applies the fraction's carry, wraps the
// nanoseconds once and carries into the seconds. An interval outside
// [0, 10^9 ns) or a timestamp whose nanoseconds are not below 10^9 sets the
// error flag, and the sum is then zero.
module omp_ts_stamp_sum
  import omp_pkg::*;
  import omp_ts_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  omp_ts_stamp_t    stamp_i,
    input  omp_ts_interval_t interval_i,
    output logic             valid_o,
    output omp_ts_stamp_t    sum_o,
    output logic             error_o
);

  localparam int unsigned IntervalWidth = $bits(omp_ts_interval_t);
  localparam int unsigned IntervalTop = NsWidth + StampFracWidth;
  localparam int unsigned NsSumWidth = NsWidth + 1;
  localparam int unsigned WrapWidth = NsSumWidth + 1;
  localparam logic [NsWidth-1:0] Billion = NsWidth'(NsPerSecond);

  // Stage 1: separate sums and the range
  logic                    valid1_q;
  logic                    ok1_q;
  logic [StampFracWidth:0] frac1_q;
  logic [  NsSumWidth-1:0] ns1_q;
  logic [    SecWidth-1:0] sec1_q;
  logic [    SecWidth-1:0] sec_up1_q;
  logic [     NsWidth-1:0] interval_ns;
  logic                    interval_ok;
  logic                    stamp_ok;

  assign interval_ns = interval_i[IntervalTop-1:StampFracWidth];
  assign interval_ok = interval_i[IntervalWidth-1:IntervalTop] == '0 && interval_ns < Billion;
  assign stamp_ok    = stamp_i.ns < Billion;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      ok1_q     <= interval_ok && stamp_ok;
      frac1_q   <= {1'b0, stamp_i.frac} + {1'b0, interval_i[StampFracWidth-1:0]};
      ns1_q     <= {1'b0, stamp_i.ns} + {1'b0, interval_ns};
      sec1_q    <= stamp_i.sec;
      sec_up1_q <= stamp_i.sec + 1'b1;
    end
  end

  // Stage 2: carry, wrap and seconds
  logic [  NsWidth-1:0] ns_carried;
  logic [WrapWidth-1:0] ns_wrapped;
  logic                 wrap;

  assign ns_carried = ns1_q[NsWidth-1:0] + NsWidth'(frac1_q[StampFracWidth]);
  assign ns_wrapped = {1'b0, ns1_q} + WrapWidth'(frac1_q[StampFracWidth]) - WrapWidth'(NsPerSecond);
  assign wrap = !ns_wrapped[WrapWidth-1];

  always_comb begin
    sum_o = '0;
    if (ok1_q) begin
      sum_o.frac = frac1_q[StampFracWidth-1:0];
      sum_o.ns   = wrap ? ns_wrapped[NsWidth-1:0] : ns_carried;
      sum_o.sec  = wrap ? sec_up1_q : sec1_q;
    end
  end

  assign valid_o = valid1_q;
  assign error_o = !ok1_q;

`ifndef SYNTHESIS
  // verilog_format: off
  sum_normalized_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      valid_o |-> 32'(sum_o.ns) < NsPerSecond);
  // verilog_format: on
`endif

endmodule
