// Timestamp path of a tap
//
// Both clocks and the phase are captured with the word that holds the first
// data byte, and the phase and the port's latency become one signed
// adjustment for the stamp adder, five cycles from capture to stamp. The
// first data byte is always in lane 0, so the lane term of the stamp is zero
// at every speed and no byte time enters.
module omp_ts_stamp_cap
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter bit Egress = 1'b0
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  omp_ts_latency_t latency_i,
    input  omp_ts_now_t     now_i,
    input  omp_ts_phase_t   phase_i,
    input  logic            capture_i,
    output logic            valid_o,
    output omp_ts_now_t     stamp_o
);

  localparam int unsigned AdjustWidth = 40;

  // Latency, signed a cycle ahead so that the adjustment takes one subtract
  logic [AdjustWidth-1:0] latency_q;

  always_ff @(posedge clk_i) begin
    if (Egress) begin
      latency_q <= AdjustWidth'(latency_i);
    end else begin
      latency_q <= -AdjustWidth'(latency_i);
    end
  end

  // Capture
  logic          capture_q;
  omp_ts_now_t   now_q;
  omp_ts_phase_t phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= 1'b0;
    end else begin
      capture_q <= capture_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      now_q   <= now_i;
      phase_q <= phase_i;
    end
  end

  // Adjustment. The adder reads now_q two edges after the capture, and the
  // next capture can load it at that edge at the earliest.
  logic                   adjust_valid_q;
  logic [AdjustWidth-1:0] adjust_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adjust_valid_q <= 1'b0;
    end else begin
      adjust_valid_q <= capture_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_q) begin
      adjust_q <= latency_q - AdjustWidth'(phase_q);
    end
  end

  omp_ts_stamp_add u_add (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (adjust_valid_q),
      .now_i   (now_q),
      .adjust_i(adjust_q),
      .valid_o (valid_o),
      .stamp_o (stamp_o)
  );

`ifndef SYNTHESIS
  capture_gap_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) capture_i |=> !capture_i);
`endif

endmodule
