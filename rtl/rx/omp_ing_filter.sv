// Stream filters of the receive classifier, their counters and the decisions
//
// We read the stream filter of a CAM hit, issue the stream gate lookup and
// the recovery request together, and merge their answers into the decision of
// the frame's MAC. The merge also tells recovery whether its answer counts,
// which it does only when the gate passed the frame. Every decision waits in
// its MAC's queue for the frame's end from the ingress buffer, which may
// count an oversize frame, block its stream, send the end to the recovery
// function and, on the preemptable MAC, give the buffer the frame's verdict.
module omp_ing_filter
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  omp_cam_res_t                    cam_res_i,
    input  logic             [MacWidth-1:0] frame_mac_i,
    input  logic             [ TcWidth-1:0] frame_pcp_i,
    input  logic                            frame_seq_valid_i,
    input  logic             [SeqWidth-1:0] frame_seq_i,
    input  omp_time_t                       frame_arrival_i,
    output omp_sg_lookup_t                  sg_lookup_o,
    input  omp_sg_result_t                  sg_result_i,
    output omp_frer_req_t                   frer_req_o,
    input  omp_frer_rsp_t                   frer_rsp_i,
    output logic                            frer_count_o,
    output omp_frer_end_t                   frer_end_o,
    input  omp_frer_rsp_t                   frer_commit_i,
    output omp_ing_dec_t     [ NumMacs-1:0] dec_o,
    input  omp_ing_end_t     [ NumMacs-1:0] end_i,
    output omp_ing_verdict_t                verdict_o,
    input  omp_tbl_req_t                    tbl_req_i,
    output omp_tbl_rsp_t                    tbl_rsp_o,
    output logic                            blocked_o
);

  localparam int unsigned NumStreams = CFG.num_streams;
  localparam int unsigned KindWidth = 2;
  localparam int unsigned CounterCount = NumStreams << KindWidth;
  localparam int unsigned CounterIndexWidth = $clog2(CounterCount);
  localparam int unsigned AnswerLatency = SgLookupLatency;

  // Decisions of one MAC whose frame has not ended. A MAC's next header comes
  // at least a minimum frame after the last one, long after the buffer has
  // answered the decision before, so two entries would do and four leave
  // margin.
  localparam int unsigned PendDepth = 4;
  // Good preemptable ends whose verdict waits for a recovery commit
  localparam int unsigned VerdictDepth = 4;
  localparam int unsigned CommitDepth = 2;
  localparam int unsigned CountQueueDepth = 4;

  // Window words
  localparam int unsigned FilterBase = 'h200 >> 2;
  localparam int unsigned StatusBase = 'h400 >> 2;
  localparam int unsigned CounterBase = 'h800 >> 2;

  typedef enum logic [KindWidth-1:0] {
    CntMatching = 2'd0,
    CntPassing = 2'd1,
    CntNotPass = 2'd2,
    CntSduDiscard = 2'd3
  } cnt_kind_e;

  typedef struct packed {
    logic                       recov_enable;
    logic [RecovWidth-1:0]      recov;
    logic                       gate_enable;
    logic [StreamGateWidth-1:0] gate;
    logic                       cut_through;
    logic                       block_oversize;
    logic [LenWidth-1:0]        max_sdu;
  } filter_t;

  // Frame on its way from the filter read to the merge
  typedef struct packed {
    logic                   valid;
    logic [MacWidth-1:0]    mac;
    logic                   hit;
    logic [StreamWidth-1:0] handle;
    filter_t                filter;
    logic                   blocked;
    logic [TcWidth-1:0]     pcp;
    logic                   seq_valid;
    logic [SeqWidth-1:0]    seq;
  } stage_t;

  // Decision waiting for its frame's end
  typedef struct packed {
    logic                   stream_valid;
    logic [StreamWidth-1:0] handle;
    logic                   blocked;
    logic                   recov_end;
    logic [RecovWidth-1:0]  func;
    logic                   seq_valid;
    logic [SeqWidth-1:0]    seq;
  } pend_t;

  typedef struct packed {
    logic [StreamWidth-1:0] handle;
    cnt_kind_e              kind;
  } cnt_evt_t;

  function automatic logic [31:0] filter_to_word(filter_t f);
    logic [31:0] word;
    word        = '0;
    word[10:0]  = f.max_sdu;
    word[11]    = f.block_oversize;
    word[12]    = f.cut_through;
    word[19:16] = f.gate;
    word[20]    = f.gate_enable;
    word[29:24] = f.recov;
    word[30]    = f.recov_enable;
    return word;
  endfunction

  // Table access decode
  logic tbl_filter, tbl_status, tbl_counter, tbl_local;
  logic [StreamWidth-1:0] tbl_handle;
  logic                   tbl_answer;
  logic filter_write, status_clear;
  omp_tbl_rsp_t        local_rsp_q;
  logic                cnt_ready;
  logic         [31:0] cnt_rdata;

  assign tbl_filter = tbl_req_i.addr >= 14'(FilterBase)
      && tbl_req_i.addr < 14'(FilterBase + NumStreams);
  assign tbl_status = tbl_req_i.addr >= 14'(StatusBase)
      && tbl_req_i.addr < 14'(StatusBase + NumStreams);
  assign tbl_counter = tbl_req_i.addr >= 14'(CounterBase)
      && tbl_req_i.addr < 14'(CounterBase + CounterCount);
  assign tbl_local = !tbl_counter;
  assign tbl_handle = tbl_req_i.addr[StreamWidth-1:0];
  assign tbl_answer = tbl_req_i.valid && tbl_local && !local_rsp_q.ready;
  assign filter_write = tbl_answer && tbl_req_i.write && tbl_filter;
  assign status_clear = tbl_answer && tbl_req_i.write && tbl_status && tbl_req_i.wdata[0];

  // Stream filters and their BLOCKED flags
  filter_t write_filter;
  logic    unused_wdata;

  assign write_filter.max_sdu = tbl_req_i.wdata[10:0];
  assign write_filter.block_oversize = tbl_req_i.wdata[11];
  assign write_filter.cut_through = tbl_req_i.wdata[12];
  assign write_filter.gate = tbl_req_i.wdata[19:16];
  assign write_filter.gate_enable = tbl_req_i.wdata[20];
  assign write_filter.recov = tbl_req_i.wdata[29:24];
  assign write_filter.recov_enable = tbl_req_i.wdata[30];
  assign unused_wdata = ^{tbl_req_i.wdata[31], tbl_req_i.wdata[23:21], tbl_req_i.wdata[15:13]};

  filter_t [NumStreams-1:0] filter_q;
  logic    [NumStreams-1:0] blocked_q;
  logic    [NumStreams-1:0] block_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_q <= '0;
    end else if (filter_write) begin
      filter_q[tbl_handle] <= write_filter;
    end
  end

  // A block set by a frame's end wins over a clear in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NumStreams; h++) begin
        if (block_set[h]) begin
          blocked_q[h] <= 1'b1;
        end else if (status_clear && tbl_handle == StreamWidth'(h)) begin
          blocked_q[h] <= 1'b0;
        end
      end
    end
  end

  // Local words answer in the cycle after the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_rsp_q <= '0;
    end else begin
      local_rsp_q <= '0;
      if (tbl_answer) begin
        local_rsp_q.ready <= 1'b1;
        local_rsp_q.error <= !tbl_filter && !tbl_status;
        if (!tbl_req_i.write && tbl_filter) begin
          local_rsp_q.rdata <= filter_to_word(filter_q[tbl_handle]);
        end else if (!tbl_req_i.write && tbl_status) begin
          local_rsp_q.rdata <= 32'(blocked_q[tbl_handle]);
        end
      end
    end
  end

  assign tbl_rsp_o.ready = local_rsp_q.ready || cnt_ready;
  assign tbl_rsp_o.error = local_rsp_q.error;
  assign tbl_rsp_o.rdata = cnt_ready ? cnt_rdata : local_rsp_q.rdata;

  // Filter read of the CAM result
  stage_t read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q.valid <= cam_res_i.valid;
      if (cam_res_i.valid) begin
        read_q.mac       <= frame_mac_i;
        read_q.hit       <= cam_res_i.hit;
        read_q.handle    <= cam_res_i.handle;
        read_q.filter    <= cam_res_i.hit ? filter_q[cam_res_i.handle] : '0;
        read_q.blocked   <= cam_res_i.hit && blocked_q[cam_res_i.handle];
        read_q.pcp       <= frame_pcp_i;
        read_q.seq_valid <= frame_seq_valid_i;
        read_q.seq       <= frame_seq_i;
      end
    end
  end

  // The lookup times the gate at the frame's arrival, which the classifier
  // keeps per MAC until the next frame starts there
  omp_time_t arrival_q;

  always_ff @(posedge clk_i) begin
    if (cam_res_i.valid) begin
      arrival_q <= frame_arrival_i;
    end
  end

  // Gate lookup and recovery request go out together, and both answer
  // AnswerLatency cycles later. The recovery request is therefore made before
  // the gate's answer is known, and the merge decides whether it counts.
  logic lookup, recover;

  assign lookup  = read_q.valid && read_q.hit && !read_q.blocked && read_q.filter.gate_enable;
  assign recover = read_q.valid && read_q.hit && !read_q.blocked && read_q.filter.recov_enable;

  always_comb begin
    sg_lookup_o          = '0;
    sg_lookup_o.valid    = lookup;
    sg_lookup_o.gate     = read_q.filter.gate;
    sg_lookup_o.arrival  = arrival_q;
    frer_req_o           = '0;
    frer_req_o.valid     = recover;
    frer_req_o.mac       = read_q.mac;
    frer_req_o.func      = read_q.filter.recov;
    frer_req_o.seq_valid = read_q.seq_valid;
    frer_req_o.seq       = read_q.seq;
  end

  stage_t [AnswerLatency-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q[0] <= read_q;
      for (int unsigned i = 1; i < AnswerLatency; i++) begin
        wait_q[i] <= wait_q[i-1];
      end
    end
  end

  // Merge
  stage_t merge;
  logic gate_closed, recov_used, pass;
  logic [TcWidth-1:0] prio;
  omp_ing_dec_t [NumMacs-1:0] dec_q;
  pend_t pend_in;
  cnt_evt_t dec_evt;

  assign merge = wait_q[AnswerLatency-1];
  assign gate_closed = merge.hit && !merge.blocked && merge.filter.gate_enable && !sg_result_i.open;
  assign recov_used = merge.hit && !merge.blocked && merge.filter.recov_enable;
  assign pass = !merge.hit || (!merge.blocked && !gate_closed && (!recov_used || frer_rsp_i.pass));
  assign prio = (merge.hit && !merge.blocked && merge.filter.gate_enable && sg_result_i.ipv_valid)
      ? sg_result_i.ipv : merge.pcp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NumMacs; m++) begin
        dec_q[m] <= '0;
        if (merge.valid && merge.mac == MacWidth'(m)) begin
          dec_q[m].valid        <= 1'b1;
          dec_q[m].pass         <= pass;
          dec_q[m].cut_through  <= !merge.hit || (pass && merge.filter.cut_through);
          dec_q[m].max_sdu      <= merge.hit ? merge.filter.max_sdu : '0;
          dec_q[m].stream_valid <= merge.hit;
          dec_q[m].stream       <= merge.hit ? merge.handle : '0;
          dec_q[m].prio         <= prio;
          dec_q[m].seq_valid    <= merge.seq_valid;
          dec_q[m].seq          <= merge.seq;
        end
      end
    end
  end

  assign dec_o = dec_q;

  // Recovery counts its answer only for a frame the gate passed
  assign frer_count_o = merge.valid && recov_used && !gate_closed;

  assign pend_in.stream_valid = merge.hit;
  assign pend_in.handle = merge.handle;
  assign pend_in.blocked = merge.hit && merge.blocked;
  assign pend_in.recov_end = recov_used && pass;
  assign pend_in.func = merge.filter.recov;
  assign pend_in.seq_valid = merge.seq_valid;
  assign pend_in.seq = merge.seq;

  assign dec_evt.handle = merge.handle;
  assign dec_evt.kind = merge.blocked ? CntSduDiscard : (gate_closed ? CntNotPass : CntPassing);

  // Decisions waiting for their ends, one queue per MAC
  pend_t [NumMacs-1:0] pend_out;
  logic [NumMacs-1:0] pend_push, pend_ready, pend_valid;
  logic [NumMacs-1:0][$clog2(PendDepth+1)-1:0] pend_count;

  for (genvar m = 0; m < NumMacs; m++) begin : g_pend
    assign pend_push[m] = merge.valid && merge.mac == MacWidth'(m);

    omp_fifo #(
        .Width($bits(pend_t)),
        .Depth(PendDepth)
    ) u_pend (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (pend_push[m]),
        .in_ready_o (pend_ready[m]),
        .in_data_i  (pend_in),
        .out_valid_o(pend_valid[m]),
        .out_ready_i(end_i[m].valid),
        .out_data_o (pend_out[m]),
        .count_o    (pend_count[m])
    );
  end

  // Ends. An oversize frame is registered here and blocks its stream in the
  // next cycle. A frame discarded at its decision for BLOCKED was counted
  // then, so its oversize end is not counted again.
  logic [NumMacs-1:0] over_q;
  logic [NumMacs-1:0][StreamWidth-1:0] over_handle_q;
  logic [NumMacs-1:0] over_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      over_q        <= '0;
      over_handle_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NumMacs; m++) begin
        over_q[m] <= end_i[m].valid && end_i[m].oversize && pend_out[m].stream_valid
            && !pend_out[m].blocked;
        over_handle_q[m] <= pend_out[m].handle;
      end
    end
  end

  always_comb begin
    block_set = '0;
    for (int unsigned m = 0; m < NumMacs; m++) begin
      over_block[m] = over_q[m] && filter_q[over_handle_q[m]].block_oversize;
      if (over_block[m]) begin
        block_set[over_handle_q[m]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_o <= 1'b0;
    end else begin
      blocked_o <= |over_block;
    end
  end

  // Recovery ends, one per MAC in flight. They enter the recovery pipeline
  // only in cycles without a request, so a request is always answered
  // FrerDecideLatency cycles later.
  omp_frer_end_t [NumMacs-1:0] rend_q;
  logic [NumMacs-1:0] rend_send;

  always_comb begin
    rend_send = '0;
    if (!recover) begin
      if (rend_q[MacExpress].valid) begin
        rend_send[MacExpress] = 1'b1;
      end else if (rend_q[MacPreempt].valid) begin
        rend_send[MacPreempt] = 1'b1;
      end
    end
    frer_end_o = rend_q[MacPreempt];
    if (rend_send[MacExpress]) begin
      frer_end_o = rend_q[MacExpress];
    end
    frer_end_o.valid = |rend_send;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rend_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NumMacs; m++) begin
        if (end_i[m].valid && pend_out[m].recov_end) begin
          rend_q[m].valid     <= 1'b1;
          rend_q[m].mac       <= MacWidth'(m);
          rend_q[m].good      <= end_i[m].good;
          rend_q[m].func      <= pend_out[m].func;
          rend_q[m].seq_valid <= pend_out[m].seq_valid;
          rend_q[m].seq       <= pend_out[m].seq;
        end else if (rend_send[m]) begin
          rend_q[m].valid <= 1'b0;
        end
      end
    end
  end

  // Verdicts of good preemptable ends, in order. One that went to recovery
  // takes the next preemptable commit, straight from the port when none is
  // queued.
  logic verdict_push, verdict_ready, verdict_valid, verdict_recov, verdict_pop;
  logic commit_in, commit_push, commit_ready, commit_valid, commit_pass, commit_pop;
  logic commit_bypass;
  logic [$clog2(VerdictDepth+1)-1:0] verdict_count;
  logic [$clog2(CommitDepth+1)-1:0] commit_count;

  assign verdict_push = end_i[MacPreempt].valid && end_i[MacPreempt].good;
  assign commit_in = frer_commit_i.valid && frer_commit_i.mac == MacWidth'(MacPreempt);
  assign commit_bypass = verdict_valid && verdict_recov && !commit_valid && commit_in;
  assign commit_push = commit_in && !commit_bypass;
  assign commit_pop = verdict_valid && verdict_recov && commit_valid;
  assign verdict_pop = verdict_valid && (!verdict_recov || commit_valid || commit_in);

  omp_fifo #(
      .Width(1),
      .Depth(VerdictDepth)
  ) u_verdict (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (verdict_push),
      .in_ready_o (verdict_ready),
      .in_data_i  (pend_out[MacPreempt].recov_end),
      .out_valid_o(verdict_valid),
      .out_ready_i(verdict_pop),
      .out_data_o (verdict_recov),
      .count_o    (verdict_count)
  );

  omp_fifo #(
      .Width(1),
      .Depth(CommitDepth)
  ) u_commit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (commit_push),
      .in_ready_o (commit_ready),
      .in_data_i  (frer_commit_i.pass),
      .out_valid_o(commit_valid),
      .out_ready_i(commit_pop),
      .out_data_o (commit_pass),
      .count_o    (commit_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_o <= '0;
    end else begin
      verdict_o.valid <= verdict_pop;
      verdict_o.pass  <= !verdict_recov || (commit_valid ? commit_pass : frer_commit_i.pass);
    end
  end

  // Counter updates: oversize ends first, then the two updates of each hit
  // decision, its match and its outcome
  logic [NumMacs-1:0] cnt_end_q;
  logic [NumMacs-1:0][StreamWidth-1:0] cnt_end_handle_q;
  cnt_evt_t cnt_dec;
  logic cnt_dec_push, cnt_dec_ready, cnt_dec_valid, cnt_dec_pop;
  logic [$clog2(CountQueueDepth+1)-1:0] cnt_dec_count;
  logic cnt_match_done_q;
  logic upd_valid, upd_ready;
  logic [CounterIndexWidth-1:0] upd_index;
  logic [NumMacs-1:0] cnt_end_take;

  assign cnt_dec_push = merge.valid && merge.hit;

  omp_fifo #(
      .Width($bits(cnt_evt_t)),
      .Depth(CountQueueDepth)
  ) u_cnt_dec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (cnt_dec_push),
      .in_ready_o (cnt_dec_ready),
      .in_data_i  (dec_evt),
      .out_valid_o(cnt_dec_valid),
      .out_ready_i(cnt_dec_pop),
      .out_data_o (cnt_dec),
      .count_o    (cnt_dec_count)
  );

  always_comb begin
    upd_valid    = 1'b0;
    upd_index    = '0;
    cnt_end_take = '0;
    cnt_dec_pop  = 1'b0;
    if (cnt_end_q[MacExpress]) begin
      upd_valid = 1'b1;
      upd_index = {cnt_end_handle_q[MacExpress], CntSduDiscard};
      cnt_end_take[MacExpress] = upd_ready;
    end else if (cnt_end_q[MacPreempt]) begin
      upd_valid = 1'b1;
      upd_index = {cnt_end_handle_q[MacPreempt], CntSduDiscard};
      cnt_end_take[MacPreempt] = upd_ready;
    end else if (cnt_dec_valid) begin
      upd_valid   = 1'b1;
      upd_index   = {cnt_dec.handle, cnt_match_done_q ? cnt_dec.kind : CntMatching};
      cnt_dec_pop = upd_ready && cnt_match_done_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_end_q        <= '0;
      cnt_end_handle_q <= '0;
      cnt_match_done_q <= 1'b0;
    end else begin
      for (int unsigned m = 0; m < NumMacs; m++) begin
        if (over_q[m]) begin
          cnt_end_q[m]        <= 1'b1;
          cnt_end_handle_q[m] <= over_handle_q[m];
        end else if (cnt_end_take[m]) begin
          cnt_end_q[m] <= 1'b0;
        end
      end
      if (cnt_dec_valid && upd_ready && cnt_end_take == '0) begin
        cnt_match_done_q <= !cnt_match_done_q;
      end
    end
  end

  omp_cnt_ram #(
      .Count     (CounterCount),
      .AddWidth  (1),
      .QueueDepth(4)
  ) u_counters (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .upd_valid_i(upd_valid),
      .upd_ready_o(upd_ready),
      .upd_index_i(upd_index),
      .upd_add_i  (1'b1),
      .reg_valid_i(tbl_req_i.valid && tbl_counter),
      .reg_clear_i(tbl_req_i.write),
      .reg_index_i(CounterIndexWidth'(tbl_req_i.addr - 14'(CounterBase))),
      .reg_ready_o(cnt_ready),
      .reg_rdata_o(cnt_rdata)
  );

  // Fill levels are not needed, the assertions check each push against its ready
  logic unused_counts;
  assign unused_counts = ^{pend_count, verdict_count, commit_count, cnt_dec_count};

`ifndef SYNTHESIS
  // verilog_format: off
  initial assert (SgLookupLatency == FrerDecideLatency);
  initial assert (NumStreams == 2 ** StreamWidth);
  initial assert (StatusBase >= FilterBase + NumStreams && CounterBase >= StatusBase + NumStreams);

  // Fixed answer times
  gate_answer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sg_result_i.valid == $past(lookup, AnswerLatency));
  recovery_answer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frer_rsp_i.valid == $past(recover, AnswerLatency));
  recovery_count_with_answer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frer_count_o |-> frer_rsp_i.valid);
  recovery_answer_mac_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frer_rsp_i.valid |-> frer_rsp_i.mac == merge.mac);
  end_not_with_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(frer_req_o.valid && frer_end_o.valid));

  // Queues
  for (genvar m = 0; m < NumMacs; m++) begin : g_queue_a
    pend_no_overflow_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pend_push[m] |-> pend_ready[m]);
    end_has_decision_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) end_i[m].valid |-> pend_valid[m]);
    recovery_end_drained_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        end_i[m].valid && pend_out[m].recov_end |-> !rend_q[m].valid || rend_send[m]);
    counter_end_drained_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        over_q[m] |-> !cnt_end_q[m] || cnt_end_take[m]);
    end_flags_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        end_i[m].valid |-> !(end_i[m].good && end_i[m].oversize));
  end
  verdict_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_push |-> verdict_ready);
  commit_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_push |-> commit_ready);
  commit_has_verdict_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_in |-> verdict_valid);
  counter_queue_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_dec_push |-> cnt_dec_ready);
  decision_one_mac_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({dec_o[1].valid, dec_o[0].valid}));
  table_answer_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(local_rsp_q.ready && cnt_ready));
  // verilog_format: on
`endif

endmodule
