// Stream identification cover point, bound into every omp_ing_cls
//
// Headers of the two MACs meet at the key arbiter only when they complete in
// the same cycle, which the unit testbench of the classifier can drive and
// one wire hardly can. The group therefore sits on the classifier itself, so
// the unit runs and the top-level runs add up in the coverage data.
module omp_cover_cam
  import omp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic express_header,
    input logic preempt_header,
    input logic preempt_held,
    input logic result_valid,
    input logic result_hit
);

  localparam int unsigned OrderExpressAlone = 0;
  localparam int unsigned OrderPreemptAlone = 1;
  localparam int unsigned OrderExpressFirst = 2;
  localparam int unsigned OrderPreemptHeld = 3;

  covergroup cg_cam with function sample (int unsigned order, bit hit);
    cp_order: coverpoint order {
      bins express_alone = {OrderExpressAlone};
      bins preempt_alone = {OrderPreemptAlone};
      bins express_first = {OrderExpressFirst};
      bins preempt_held = {OrderPreemptHeld};
    }
    cp_hit: coverpoint hit {
      bins miss = {0};
      bins hit = {1};
    }
    x_order_hit: cross cp_order, cp_hit;
  endgroup

  cg_cam cov_cam = new;

  // Arbiter order of each key, carried beside the search to its result
  int unsigned order_q[CamLatency];

  always @(posedge clk) begin
    int unsigned order;
    if (preempt_held) order = OrderPreemptHeld;
    else if (express_header && preempt_header) order = OrderExpressFirst;
    else if (express_header) order = OrderExpressAlone;
    else order = OrderPreemptAlone;
    order_q[0] <= order;
    for (int s = 1; s < CamLatency; s++) order_q[s] <= order_q[s-1];
    if (rst_n && result_valid) cov_cam.sample(order_q[CamLatency-1], result_hit);
  end

endmodule

bind omp_ing_cls omp_cover_cam u_cover_cam (
    .clk           (clk_i),
    .rst_n         (rst_ni),
    .express_header(hdr_i[omp_pkg::MacExpress].valid),
    .preempt_header(hdr_i[omp_pkg::MacPreempt].valid),
    .preempt_held  (held_q.valid),
    .result_valid  (cam_res.valid),
    .result_hit    (cam_res.hit)
);
