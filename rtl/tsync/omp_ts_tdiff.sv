// Exact difference of two timestamps in 2^-16 ns
//
// The fields are subtracted in pieces of at most 31 bits, and the low byte of
// the seconds difference is scaled by 10^9 through two constant tables, one
// per nibble. The table entries end in 9 and 13 zero bits, so the two adds
// that follow are short. A new pair is accepted every cycle and its
// difference leaves three cycles later, announced one cycle ahead. Seconds
// that differ by more than 127 set the error flag.
module omp_ts_tdiff
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter int unsigned TagWidth = 2
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            valid_i,
    input  logic             [TagWidth-1:0] tag_i,
    input  omp_ts_stamp_t                   minuend_i,
    input  omp_ts_stamp_t                   subtrahend_i,
    output logic                            valid_next_o,
    output logic             [TagWidth-1:0] tag_next_o,
    output logic                            valid_o,
    output logic             [TagWidth-1:0] tag_o,
    output omp_ts_interval_t                diff_o,
    output logic                            error_o
);

  localparam int unsigned SecLowWidth = 24;
  localparam int unsigned SecHighWidth = SecWidth - SecLowWidth;
  localparam int unsigned NsDiffWidth = NsWidth + 1;
  localparam int unsigned NibbleNsWidth = 34;
  localparam int unsigned CoarseWidth = 38;
  localparam int unsigned RangeBits = 7;
  localparam int unsigned DiffWidth = CoarseWidth + StampFracWidth;
  localparam int unsigned IntervalWidth = $bits(omp_ts_interval_t);
  localparam logic signed [CoarseWidth-1:0] SixteenSeconds = CoarseWidth'(16 * 64'(NsPerSecond));

  // Seconds times 10^9, one table per nibble. The high nibble carries the
  // sign of the 8-bit difference.
  function automatic logic [NibbleNsWidth-1:0] low_nibble_ns(input logic [3:0] nibble);
    return NibbleNsWidth'(nibble) * NibbleNsWidth'(NsPerSecond);
  endfunction

  function automatic logic signed [CoarseWidth-1:0] high_nibble_ns(input logic [3:0] nibble);
    logic signed [CoarseWidth-1:0] extended;
    extended = {{(CoarseWidth - 4) {nibble[3]}}, nibble};
    return extended * SixteenSeconds;
  endfunction

  // Stage 1: fraction and low seconds
  logic                    valid1_q;
  logic [    TagWidth-1:0] tag1_q;
  logic [StampFracWidth:0] frac1_q;
  logic [   SecLowWidth:0] sec_low1_q;
  logic [     NsWidth-1:0] ns_minuend1_q;
  logic [     NsWidth-1:0] ns_subtrahend1_q;
  logic [SecHighWidth-1:0] sec_high_minuend1_q;
  logic [SecHighWidth-1:0] sec_high_subtrahend1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      tag1_q <= tag_i;
      frac1_q <= {1'b0, minuend_i.frac} - {1'b0, subtrahend_i.frac};
      sec_low1_q             <= {1'b0, minuend_i.sec[SecLowWidth-1:0]} -
          {1'b0, subtrahend_i.sec[SecLowWidth-1:0]};
      ns_minuend1_q <= minuend_i.ns;
      ns_subtrahend1_q <= subtrahend_i.ns;
      sec_high_minuend1_q <= minuend_i.sec[SecWidth-1:SecLowWidth];
      sec_high_subtrahend1_q <= subtrahend_i.sec[SecWidth-1:SecLowWidth];
    end
  end

  // Stage 2: nanoseconds, high seconds and table lookups
  logic                             valid2_q;
  logic        [      TagWidth-1:0] tag2_q;
  logic        [StampFracWidth-1:0] frac2_q;
  logic        [   SecLowWidth-1:0] sec_low2_q;
  logic        [    SecHighWidth:0] sec_high2_q;
  logic        [   NsDiffWidth-1:0] ns_diff2_q;
  logic        [ NibbleNsWidth-1:0] low_ns2_q;
  logic signed [   CoarseWidth-1:0] high_ns2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      tag2_q <= tag1_q;
      frac2_q <= frac1_q[StampFracWidth-1:0];
      sec_low2_q <= sec_low1_q[SecLowWidth-1:0];
      sec_high2_q <= {1'b0, sec_high_minuend1_q} - {1'b0, sec_high_subtrahend1_q} -
          (SecHighWidth + 1)'(sec_low1_q[SecLowWidth]);
      ns_diff2_q  <= {1'b0, ns_minuend1_q} - {1'b0, ns_subtrahend1_q} -
          NsDiffWidth'(frac1_q[StampFracWidth]);
      low_ns2_q <= low_nibble_ns(sec_low1_q[3:0]);
      high_ns2_q <= high_nibble_ns(sec_low1_q[7:4]);
    end
  end

  // Stage 3: low nibble sum and seconds range
  logic                                               valid3_q;
  logic        [                        TagWidth-1:0] tag3_q;
  logic        [                  StampFracWidth-1:0] frac3_q;
  logic signed [                     CoarseWidth-1:0] coarse3_q;
  logic signed [                     CoarseWidth-1:0] high_ns3_q;
  logic                                               in_range3_q;
  logic        [SecHighWidth+SecLowWidth-RangeBits:0] sec_upper;
  logic                                               in_range;

  // The difference fits -127..127 when every bit above the low seven is a
  // copy of the sign, leaving out -128
  assign sec_upper = {sec_high2_q, sec_low2_q[SecLowWidth-1:RangeBits]};
  assign in_range  = (sec_upper == '0) || (&sec_upper && sec_low2_q[RangeBits-1:0] != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      tag3_q <= tag2_q;
      frac3_q <= frac2_q;
      coarse3_q <= $signed(
          {{(CoarseWidth - NsDiffWidth) {ns_diff2_q[NsDiffWidth-1]}}, ns_diff2_q}
      ) + $signed(
          {{(CoarseWidth - NibbleNsWidth) {1'b0}}, low_ns2_q}
      );
      high_ns3_q <= high_ns2_q;
      in_range3_q <= in_range;
    end
  end

  // Output: high nibble sum
  logic signed [CoarseWidth-1:0] coarse;
  logic        [  DiffWidth-1:0] diff;

  assign coarse       = coarse3_q + high_ns3_q;
  assign diff         = {coarse, frac3_q};

  assign valid_o      = valid3_q;
  assign tag_o        = tag3_q;
  assign diff_o       = {{(IntervalWidth - DiffWidth) {diff[DiffWidth-1]}}, diff};
  assign error_o      = !in_range3_q;
  assign valid_next_o = valid2_q;
  assign tag_next_o   = tag2_q;

`ifndef SYNTHESIS
  // verilog_format: off
  stamps_normalized_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      valid_i |-> minuend_i.ns < NsWidth'(NsPerSecond) && subtrahend_i.ns < NsWidth'(NsPerSecond));
  // verilog_format: on
`endif

endmodule
