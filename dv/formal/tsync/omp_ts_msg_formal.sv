// Frame builder proof: free requests of the three sources, free ready, free resets
module omp_ts_msg_formal
  import omp_pkg::*;
  import omp_ts_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_i,
    input logic            [NumMsgSrc-1:0]  valid_i,
    input omp_ts_msg_e     [NumMsgSrc-1:0]  kind_i,
    input logic            [NumMsgSrc-1:0][15:0] seq_id_i,
    input logic                             ready_i,
    input logic            [NumClasses-1:0] room_i
);

  // Reset in the first cycle, and later whenever rst_i asks
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q && !rst_i;

  // Requests change freely, held or not. Only valid, the type and the
  // sequenceId are free: the other fields are copied into words that no
  // decision of the builder reads.
  omp_ts_msg_req_t [NumMsgSrc-1:0] req;

  always_comb begin
    for (int unsigned s = 0; s < NumMsgSrc; s++) begin
      req[s]        = '0;
      req[s].valid  = valid_i[s];
      req[s].kind   = kind_i[s];
      req[s].seq_id = seq_id_i[s];
    end
  end

  (* anyconst *) omp_ts_ctrl_t      ctrl;
  (* anyconst *) omp_ts_port_ctrl_t port_ctrl;

  logic               [NumMsgSrc-1:0] ack;
  omp_fab_tx_req_t                    msg;
  omp_fab_tx_rsp_t                    rsp;
  omp_ts_tx_msg_evt_t                 evt;

  assign rsp.ready = ready_i;
  assign rsp.room  = room_i;

  omp_ts_msg_tx #(
      .PortIndex(1)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .ctrl_i     (ctrl),
      .port_ctrl_i(port_ctrl),
      .req_i      (req),
      .ack_o      (ack),
      .msg_o      (msg),
      .msg_i      (rsp),
      .evt_o      (evt)
  );

  // Requesters ask only for the five messages the core sends
  for (genvar s = 0; s < NumMsgSrc; s++) begin : g_kind
    assume_kind_sent_a :
    assume property (@(posedge clk_i) !valid_i[s] || kind_i[s] == MsgSync
        || kind_i[s] == MsgFollowUp || kind_i[s] == MsgPdelayReq
        || kind_i[s] == MsgPdelayResp || kind_i[s] == MsgPdelayRespFollowUp);
  end

  // Invariants for the induction: the checker's view of the open frame
  // matches the builder's word counter and its copy of the message
  logic [4:0] word_index;

  assign word_index = u_dut.index_q - 1'b1;

  open_frame_a :
  assert property (@(posedge clk_i) !rst_n
      || (u_dut.u_msg_check.open_q == (u_dut.valid_q && !u_dut.first_q)
      && (!u_dut.u_msg_check.taken_q || (u_dut.valid_q && u_dut.first_q))));
  message_copy_a :
  assert property (@(posedge clk_i) !rst_n || !u_dut.valid_q
      || (u_dut.u_msg_check.kind_q == u_dut.msg_q.kind
      && u_dut.u_msg_check.seq_id_q == u_dut.msg_q.seq_id
      && u_dut.len_q == u_dut.u_msg_check.frame_length(u_dut.msg_q.kind)));
  word_count_a :
  assert property (@(posedge clk_i) !rst_n || !u_dut.valid_q
      || ((u_dut.first_q ? u_dut.index_q == 5'd1 : 5'(u_dut.u_msg_check.words_q) == word_index
          && u_dut.u_msg_check.len_q == u_dut.len_q)
      && u_dut.last_q == (word_index == 5'((u_dut.len_q - 1'b1) >> 2))
      && u_dut.bytes_q == (u_dut.last_q ? 3'(u_dut.len_q[1:0] == 2'd0 ? 3'd4 : 3'(u_dut.len_q[1:0]))
          : 3'd4)));

  for (genvar s = 0; s < NumMsgSrc; s++) begin : g_wait
    wait_within_frame_a :
    assert property (@(posedge clk_i) !rst_n
        || (u_dut.valid_q ? u_dut.u_msg_check.wait_q[s] <= 5'(word_index) + 5'd1
            : u_dut.u_msg_check.wait_q[s] <= 5'(u_dut.u_msg_check.TakeBound)));
  end

  // Reachability: a Follow_Up ends after a stall, a frame is cut by a
  // reset, and the initiator waits out a whole Follow_Up
  logic stalled_q;
  logic open_q;
  logic cut_q;

  always_ff @(posedge clk_i) begin
    stalled_q <= rst_n && msg.valid && !ready_i && (stalled_q || !msg.first);
    open_q    <= u_dut.u_msg_check.open_q;
    if (init_q) begin
      cut_q <= 1'b0;
    end else if (rst_i && open_q) begin
      cut_q <= 1'b1;
    end else if (msg.valid && msg.first) begin
      cut_q <= 1'b0;
    end
  end

  cover_follow_up_after_stall_c :
  cover property (@(posedge clk_i) rst_n && stalled_q && msg.valid && ready_i && msg.last
      && u_dut.u_msg_check.kind_q == MsgFollowUp);
  cover_frame_after_cut_c :
  cover property (@(posedge clk_i) rst_n && cut_q && msg.valid && msg.first);
  cover_longest_wait_c :
  cover property (@(posedge clk_i) rst_n && ack[SrcInitiator]
      && u_dut.u_msg_check.wait_q[SrcInitiator] == 5'(u_dut.u_msg_check.TakeBound - 1));

endmodule
