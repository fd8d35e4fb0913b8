// Difference of two compact times in nanoseconds, two stages
//
// A compact time keeps the low seconds bits and the nanoseconds, so the
// seconds difference is taken modulo 2^SecWidth and read as signed. The
// result is end - base - OffsetNs, held at 0 below and at all ones above.
module omp_gcl_sched_diff #(
    parameter int unsigned SecWidth = 4,
    parameter int unsigned NsWidth  = 30,
    parameter int unsigned OffsetNs = 0
) (
    input  logic                clk_i,
    input  logic [SecWidth-1:0] end_sec_i,
    input  logic [ NsWidth-1:0] end_ns_i,
    input  logic [SecWidth-1:0] base_sec_i,
    input  logic [ NsWidth-1:0] base_ns_i,
    output logic [        31:0] diff_o
);

  localparam int unsigned SumWidth = 36;
  localparam longint NsPerSecondLong = 64'd1_000_000_000;

  // Whole seconds that can still leave a result inside 32 bits
  localparam int FirstSecond = 0;
  localparam int LastSecond = 5;

  typedef logic [SumWidth-1:0] sum_t;

  // Stage 1: nanoseconds difference, and the seconds weight less the offset
  // from the short seconds difference, so that stage 2 holds the add alone
  logic [NsWidth:0] ns_diff_q;
  logic [SecWidth-1:0] sec_diff;
  sum_t weight;
  logic behind;
  logic ahead;
  sum_t weight_q;
  logic behind_q;
  logic ahead_q;

  assign sec_diff = end_sec_i - base_sec_i;

  always_comb begin
    int seconds;
    seconds = int'($signed(sec_diff));
    behind  = seconds < FirstSecond;
    ahead   = seconds > LastSecond;
    weight  = sum_t'(-longint'(OffsetNs));
    for (int s = FirstSecond; s <= LastSecond; s++) begin
      if (seconds == s) begin
        weight = sum_t'(longint'(s) * NsPerSecondLong - longint'(OffsetNs));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ns_diff_q <= {1'b0, end_ns_i} - {1'b0, base_ns_i};
    weight_q  <= weight;
    behind_q  <= behind;
    ahead_q   <= ahead;
  end

  // Stage 2: add the weight. The clamp is decided here too and held in two
  // flags, so the 32 bits of the result are not chosen through the sum's
  // top bits after the edge.
  sum_t sum;
  logic [31:0] sum_q;
  logic low_q;
  logic high_q;

  assign sum = sum_t'($signed(ns_diff_q)) + weight_q;

  always_ff @(posedge clk_i) begin
    sum_q  <= sum[31:0];
    low_q  <= behind_q || (!ahead_q && sum[SumWidth-1]);
    high_q <= !behind_q && (ahead_q || (!sum[SumWidth-1] && |sum[SumWidth-2:32]));
  end

  // Clamp
  always_comb begin
    if (low_q) begin
      diff_o = '0;
    end else if (high_q) begin
      diff_o = '1;
    end else begin
      diff_o = sum_q;
    end
  end

endmodule
