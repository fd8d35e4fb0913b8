// Reset synchronizer that asserts and releases on the clock
//
// rst_ni is sampled by two flops, and only their output resets the logic
// behind it. The reset therefore reaches every flop just after an edge, and a
// flop on another reset that samples one of them sees a timed change.
// clear_ni still clears the flops at once, for power-up, when the clock may
// not run yet.
module omp_ts_rst_sync (
    input  logic clk_i,
    input  logic clear_ni,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge clear_ni) begin
    if (!clear_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], rst_ni};
    end
  end

  assign rst_no = sync_q[1];

endmodule
