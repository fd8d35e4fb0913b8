// Recovery proof: two functions, free traffic on both MACs, free gate answers and resets
module omp_frer_formal
  import omp_pkg::*;
(
    input logic                clk_i,
    // Free choices of the two MACs and of software
    input logic                start_i,
    input logic [MacWidth-1:0] start_mac_i,
    input logic                finish_i,
    input logic [MacWidth-1:0] finish_mac_i,
    input logic                good_i,
    input logic                count_i,
    input logic                func_i,
    input logic                seq_valid_i,
    input logic [SeqWidth-1:0] seq_i,
    input logic                tbl_i,
    input logic                tbl_reset_i,
    input logic                tbl_func_i,
    input logic                tbl_ms_i,
    // Delivered number that the covers follow
    input logic                watch_i
);

  function automatic omp_cfg_t small_cfg();
    omp_cfg_t cfg = OmpDefaultCfg;
    cfg.num_recovery   = 2;
    cfg.history_length = 4;
    cfg.cycles_per_ms  = 6;
    return cfg;
  endfunction

  localparam omp_cfg_t Cfg = small_cfg();
  localparam int unsigned NumFunc = Cfg.num_recovery;
  localparam int unsigned HistLen = Cfg.history_length;
  localparam logic [5:0] HistLenWord = 6'd32;

  typedef enum logic [1:0] {
    Idle,
    Deciding,
    Passed,
    Discarded
  } phase_e;

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // One frame per MAC between its decision and its end
  phase_e        [NumMacs-1:0]                 phase_q;
  logic          [NumMacs-1:0][RecovWidth-1:0] func_q;
  logic          [NumMacs-1:0]                 seq_valid_q;
  logic          [NumMacs-1:0][  SeqWidth-1:0] seq_q;

  omp_frer_req_t                               req;
  omp_frer_rsp_t                               rsp;
  logic                                        rsp_count;
  omp_frer_end_t                               fin;
  omp_frer_rsp_t                               commit;
  omp_tbl_req_t                                tbl_req;
  omp_tbl_rsp_t                                tbl_rsp;

  // A preemptable frame neither starts nor ends while an express frame is
  // on the wire, and one MAC does one thing a cycle
  logic                                        express_idle;
  logic                                        may_start;
  logic                                        may_finish;

  assign express_idle = phase_q[MacExpress] == Idle;
  assign may_start = start_i && phase_q[start_mac_i] == Idle
      && (start_mac_i == MacWidth'(MacExpress) || express_idle);
  assign may_finish = finish_i && (phase_q[finish_mac_i] == Passed || phase_q[finish_mac_i] == Discarded)
      && (finish_mac_i == MacWidth'(MacExpress) || express_idle)
      && !(may_start && start_mac_i == finish_mac_i);

  always_comb begin
    req           = '0;
    req.valid     = rst_n && may_start;
    req.mac       = start_mac_i;
    req.func      = RecovWidth'(func_i);
    req.seq_valid = seq_valid_i;
    req.seq       = seq_i;
    fin           = '0;
    fin.valid     = rst_n && may_finish && phase_q[finish_mac_i] == Passed;
    fin.mac       = finish_mac_i;
    fin.good      = good_i;
    fin.func      = func_q[finish_mac_i];
    fin.seq_valid = seq_valid_q[finish_mac_i];
    fin.seq       = seq_q[finish_mac_i];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      phase_q     <= {NumMacs{Idle}};
      func_q      <= '0;
      seq_valid_q <= '0;
      seq_q       <= '0;
    end else begin
      if (may_finish) begin
        phase_q[finish_mac_i] <= Idle;
      end
      // A frame that its stream gate discarded never ends at recovery
      if (rsp.valid) begin
        phase_q[rsp.mac] <= rsp.pass && rsp_count ? Passed : Discarded;
      end
      if (req.valid) begin
        phase_q[req.mac]     <= Deciding;
        func_q[req.mac]      <= req.func;
        seq_valid_q[req.mac] <= req.seq_valid;
        seq_q[req.mac]       <= req.seq;
      end
    end
  end

  // Software: RCV_RESET, or RCV_CTRL with the full history length and a
  // reset timeout of 0 or 1 ms. valid is held until ready.
  logic tbl_valid_q;
  logic tbl_reset_q;
  logic tbl_func_q;
  logic tbl_ms_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      tbl_valid_q <= 1'b0;
      tbl_reset_q <= 1'b0;
      tbl_func_q  <= 1'b0;
      tbl_ms_q    <= 1'b0;
    end else if (tbl_valid_q) begin
      if (tbl_rsp.ready) begin
        tbl_valid_q <= 1'b0;
      end
    end else if (tbl_i) begin
      tbl_valid_q <= 1'b1;
      tbl_reset_q <= tbl_reset_i;
      tbl_func_q  <= tbl_func_i;
      tbl_ms_q    <= tbl_ms_i;
    end
  end

  always_comb begin
    tbl_req       = '0;
    tbl_req.valid = tbl_valid_q;
    tbl_req.write = 1'b1;
    tbl_req.addr  = {11'd0, tbl_func_q, tbl_reset_q ? 2'd1 : 2'd0};
    tbl_req.wdata = tbl_reset_q ? 32'd1 : {15'd0, tbl_ms_q, 10'd0, HistLenWord};
  end

  omp_frer_rcv #(
      .CFG(Cfg)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .req_i      (req),
      .rsp_o      (rsp),
      .rsp_count_i(rsp_count),
      .end_i      (fin),
      .commit_o   (commit),
      .tbl_req_i  (tbl_req),
      .tbl_rsp_o  (tbl_rsp)
  );

  assign rsp_count = count_i && rsp.valid;

  // Answers arrive for frames that wait for them
  answer_expected_a :
  assert property (@(posedge clk_i) !rst_n || !rsp.valid || phase_q[rsp.mac] == Deciding);

  // Sequence numbers near the wrap (0 to 7 and 65528 to 65535), all tagged
  assume_seq_near_wrap_a :
  assume property (@(posedge clk_i) seq_i[SeqWidth-1:3] == '0 || seq_i[SeqWidth-1:3] == '1);
  assume_tagged_a :
  assume property (@(posedge clk_i) seq_valid_i);

  // Invariants for the induction. The checker's window of a function is the
  // recovery state of the cycle before, and an express frame that passed
  // its decision still passes on the stored state until it ends.
  logic                             past_valid_q;
  logic [NumFunc-1:0]               past_take_any_q;
  logic [NumFunc-1:0][SeqWidth-1:0] past_recov_q;
  logic [NumFunc-1:0][ HistLen-1:0] past_history_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= rst_n;
    for (int unsigned f = 0; f < NumFunc; f++) begin
      past_take_any_q[f] <= u_dut.state_q[f].take_any;
      past_recov_q[f]    <= u_dut.state_q[f].recov_seq_num;
      past_history_q[f]  <= u_dut.state_q[f].history;
    end
  end

  function automatic logic accepts(logic take_any, logic [SeqWidth-1:0] recov,
                                   logic [HistLen-1:0] history, logic [SeqWidth-1:0] seq);
    logic signed [SeqWidth-1:0] distance;
    distance = signed'(seq - recov);
    if (take_any) begin
      return 1'b1;
    end
    if (distance > 0) begin
      return distance < signed'(SeqWidth'(HistLen));
    end
    return distance > -signed'(SeqWidth'(HistLen)) && !history[-distance];
  endfunction

  logic express_func;

  assign express_func = func_q[MacExpress][0];

  for (genvar f = 0; f < NumFunc; f++) begin : g_inv
    config_kept_a :
    assert property (@(posedge clk_i) !rst_n
        || (u_dut.config_q[f].history_length == HistLenWord && !u_dut.config_q[f].take_no_sequence));
    ghost_follows_state_a :
    assert property (@(posedge clk_i) !rst_n || !past_valid_q
        || (u_dut.u_deliver_check.any_q[f] == past_take_any_q[f]
        && (past_take_any_q[f] || (u_dut.u_deliver_check.top_q[f] == past_recov_q[f]
        && u_dut.u_deliver_check.seen_q[f] == past_history_q[f]))));
  end

  express_still_passes_a :
  assert property (@(posedge clk_i) !rst_n || phase_q[MacExpress] != Passed || accepts(
      u_dut.state_q[express_func].take_any,
      u_dut.state_q[express_func].recov_seq_num,
      u_dut.state_q[express_func].history,
      seq_q[MacExpress]
  ));

  // The request queue's pointers agree with its fill level
  request_queue_pointers_a :
  assert property (@(posedge clk_i) !rst_n || (u_dut.u_requests.count_q <= 2'd2
      && u_dut.u_requests.wr_ptr_q == (u_dut.u_requests.rd_ptr_q ^ u_dut.u_requests.count_q[0])));

  // Reachability
  cover_preempt_delivered_c :
  cover property (@(posedge clk_i) rst_n && commit.valid && commit.pass && commit.mac == MacWidth'(MacPreempt));
  cover_commit_refused_c :
  cover property (@(posedge clk_i) rst_n && commit.valid && !commit.pass);
  cover_duplicate_discarded_c :
  cover property (@(posedge clk_i) rst_n && rsp.valid && !rsp.pass && phase_q[MacPreempt] == Passed);

  // A delivered number, chosen freely, and a second copy of it that asks
  // for a decision after the function wrapped or was reset
  logic                watch_q;
  logic                watch_func_q;
  logic [SeqWidth-1:0] watch_seq_q;
  logic                wrapped_q;
  logic                timed_out_q;
  logic                delivered;
  logic                timeout;

  assign delivered = u_dut.u_deliver_check.deliver;
  assign timeout = u_dut.read_q.op.valid && u_dut.read_q.op.kind == 2'd2
      && u_dut.compute_write && u_dut.compute_state.take_any;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      watch_q      <= 1'b0;
      watch_func_q <= 1'b0;
      watch_seq_q  <= '0;
      wrapped_q    <= 1'b0;
      timed_out_q  <= 1'b0;
    end else if (!watch_q) begin
      if (delivered && watch_i) begin
        watch_q      <= 1'b1;
        watch_func_q <= u_dut.u_deliver_check.func[0];
        watch_seq_q  <= u_dut.u_deliver_check.seq;
      end
    end else begin
      if (delivered && u_dut.u_deliver_check.func[0] == watch_func_q
          && watch_seq_q[SeqWidth-1] && !u_dut.u_deliver_check.seq[SeqWidth-1]) begin
        wrapped_q <= 1'b1;
      end
      if (timeout && u_dut.read_q.op.func[0] == watch_func_q) begin
        timed_out_q <= 1'b1;
      end
    end
  end

  cover_copy_after_wrap_c :
  cover property (@(posedge clk_i) rst_n && req.valid && watch_q && wrapped_q
      && req.func[0] == watch_func_q && req.seq == watch_seq_q);
  cover_copy_after_timeout_c :
  cover property (@(posedge clk_i) rst_n && req.valid && watch_q && timed_out_q
      && req.func[0] == watch_func_q && req.seq == watch_seq_q);

endmodule
