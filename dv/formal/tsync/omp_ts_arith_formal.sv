// Arithmetic job queue proof: free requesters that keep the hold rule, a free sequencer
module omp_ts_arith_formal #(
    parameter int unsigned NumReq = 4
) (
    input logic              clk_i,
    input logic [NumReq-1:0] valid_i,
    input logic [NumReq-1:0] urgent_i,
    input logic [NumReq-1:0] answer_i,
    input logic              enable_i
);

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  logic              grant_valid;
  logic [NumReq-1:0] grant;
  logic [NumReq-1:0] held;
  logic [NumReq-1:0] waiting;

  omp_ts_arith_queue #(
      .NumReq(NumReq)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .valid_i      (valid_i),
      .urgent_i     (urgent_i),
      .answer_i     (answer_i),
      .enable_i     (enable_i),
      .grant_valid_o(grant_valid),
      .grant_o      (grant),
      .held_o       (held),
      .waiting_o    (waiting)
  );

  // A requester holds its job and its kind until the answer. The sequencer
  // answers one granted job at a time, whenever it likes, and may ask for
  // the next job at any time.
  logic [NumReq-1:0] job;
  logic [NumReq-1:0] granted;
  logic [NumReq-1:0] urgent;

  assign job     = u_dut.u_arith_check.job_q;
  assign granted = u_dut.u_arith_check.granted_q;
  assign urgent  = u_dut.u_arith_check.urgent_q;

  assume_hold_a :
  assume property (@(posedge clk_i) (job & ~valid_i) == '0 && (job & (urgent ^ urgent_i)) == '0);
  assume_answer_a :
  assume property (@(posedge clk_i) (answer_i & ~granted) == '0
      && (answer_i & (answer_i - 1'b1)) == '0);

  // Invariants for the induction. The checker's arrival order is a total
  // order with ties among the jobs present, and the age matrix and the
  // urgent flags of the queue agree with it.
  logic [NumReq-1:0][NumReq-1:0] order;
  logic                          order_total;

  assign order = u_dut.u_arith_check.before_q;

  always_comb begin
    order_total = 1'b1;
    for (int unsigned p = 0; p < NumReq; p++) begin
      for (int unsigned q = 0; q < NumReq; q++) begin
        if (job[p] && job[q] && order[p][q] && order[q][p]) begin
          order_total = 1'b0;
        end
        for (int unsigned r = 0; r < NumReq; r++) begin
          if (job[p] && job[q] && job[r] && !order[q][p] && !order[r][q] && order[r][p]) begin
            order_total = 1'b0;
          end
        end
      end
    end
  end

  order_total_a :
  assert property (@(posedge clk_i) !rst_n || order_total);

  for (genvar low = 0; low < NumReq; low++) begin : g_low
    for (genvar high = low + 1; high < NumReq; high++) begin : g_high
      localparam int unsigned Pair = low * NumReq - low * (low + 1) / 2 + high - low - 1;

      ages_agree_a :
      assert property (@(posedge clk_i) !rst_n || !held[low] || !held[high]
          || u_dut.older_q[Pair] == (u_dut.u_arith_check.before_q[low][high]
          || !u_dut.u_arith_check.before_q[high][low]));
    end
  end

  flags_agree_a :
  assert property (@(posedge clk_i) !rst_n
      || ((u_dut.urgent_q & held) == (urgent & job)
      && (!grant_valid || (grant != '0 && (grant & ~job) == '0 && (grant & granted) == '0))
      && (grant_valid || grant == '0)
      && (u_dut.u_arith_check.new_q & ~job) == '0
      && (granted & ~job) == '0));

  // Reachability: an urgent job granted ahead of an older plain one, a tie
  // of one cycle broken to the lower place, and every place waiting at once
  logic [NumReq-1:0] eligible;

  assign eligible = u_dut.u_arith_check.eligible;

  cover_urgent_overtakes_c :
  cover property (@(posedge clk_i) rst_n && grant_valid && (grant & urgent) != '0
      && (eligible & ~urgent) != '0);
  cover_tie_c :
  cover property (@(posedge clk_i) rst_n && grant_valid && grant[1] && eligible[2]
      && !u_dut.u_arith_check.before_q[1][2] && !u_dut.u_arith_check.before_q[2][1]);
  cover_all_waiting_c :
  cover property (@(posedge clk_i) rst_n && eligible == '1 && enable_i);

endmodule
