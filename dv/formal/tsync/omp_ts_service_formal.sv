// Arithmetic unit service proof: one free requester that keeps the hold rule
module omp_ts_service_formal
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter int unsigned NumReq = 1
) (
    input logic                     clk_i,
    input logic        [NumReq-1:0] raise_i,
    input omp_ts_job_e [NumReq-1:0] kind_i
);

  localparam omp_ts_cfg_t Cfg = '{
      num_ports: 1,
      window_depth: 2,
      tick_cycles: 16,
      clock_period_ps: 1876
  };

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // Requesters. A job is held with its kind and operands until its answer,
  // and the next may follow in the cycle after.
  omp_ts_job_req_t [NumReq-1:0] req;
  omp_ts_job_rsp_t [NumReq-1:0] rsp;
  logic            [NumReq-1:0] hold_q;
  omp_ts_job_e     [NumReq-1:0] kind_q;

  (* anyconst *) omp_ts_stamp_t    [NumReq-1:0][3:0] stamps;
  (* anyconst *) omp_ts_interval_t [NumReq-1:0][NumJobValues-1:0] values;

  always_comb begin
    for (int unsigned p = 0; p < NumReq; p++) begin
      req[p]       = '0;
      req[p].valid = rst_n && (hold_q[p] || raise_i[p]);
      req[p].kind  = hold_q[p] ? kind_q[p] : kind_i[p];
      req[p].stamp = stamps[p];
      req[p].value = values[p];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      hold_q <= '0;
      kind_q <= JobRateRatio;
    end else begin
      for (int unsigned p = 0; p < NumReq; p++) begin
        hold_q[p] <= req[p].valid && !rsp[p].valid;
        kind_q[p] <= req[p].kind;
      end
    end
  end

  omp_ts_arith #(
      .CFG   (Cfg),
      .NumReq(NumReq)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .req_i (req),
      .rsp_o (rsp)
  );

  // Reachability: an answer of every kind, and the answer of a job raised
  // in the cycle after the answer before
  logic [NumReq-1:0] answer;
  logic              answered_q;

  for (genvar p = 0; p < NumReq; p++) begin : g_answer
    assign answer[p] = rsp[p].valid;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      answered_q <= 1'b0;
    end else if (answer != '0) begin
      answered_q <= 1'b1;
    end
  end

  omp_ts_job_e answered_kind;

  always_comb begin
    answered_kind = JobRateRatio;
    for (int unsigned p = 0; p < NumReq; p++) begin
      if (answer[p]) begin
        answered_kind = u_dut.u_service_check.kind_q[p];
      end
    end
  end

  for (genvar k = 0; k <= int'(JobIncrement); k++) begin : g_kind
    cover_answer_c :
    cover property (@(posedge clk_i) rst_n && answer != '0 && answered_kind == omp_ts_job_e'(k));
  end
  cover_second_answer_c :
  cover property (@(posedge clk_i) rst_n && answered_q && answer != '0);

endmodule
