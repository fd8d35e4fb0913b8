// Receive classifier: stream identification, filters, gates and recovery
//
// The parsed headers of both MACs take turns at the stream CAM, express
// first, and the frame's MAC, PCP, sequence number and arrival time travel
// beside the search. The filter stage reads the hit's stream filter, asks the
// stream gate and the recovery function at once and registers the decision
// for the ingress buffer, which answers with the frame's end. Recovery counts
// a decision only when the gate's answer passed the frame.
module omp_ing_cls
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  omp_time_t                      ptp_time_i,
    input  logic                           time_step_i,
    input  omp_rx_tap_t      [NumMacs-1:0] tap_i,
    input  omp_hdr_t         [NumMacs-1:0] hdr_i,
    output omp_ing_dec_t     [NumMacs-1:0] dec_o,
    input  omp_ing_end_t     [NumMacs-1:0] end_i,
    output omp_ing_verdict_t               verdict_o,
    output omp_cc_req_t                    cc_req_o,
    input  omp_cc_rsp_t                    cc_rsp_i,
    input  omp_tbl_req_t                   cam_tbl_req_i,
    output omp_tbl_rsp_t                   cam_tbl_rsp_o,
    input  omp_tbl_req_t                   filter_tbl_req_i,
    output omp_tbl_rsp_t                   filter_tbl_rsp_o,
    input  omp_tbl_req_t                   sg_tbl_req_i,
    output omp_tbl_rsp_t                   sg_tbl_rsp_o,
    input  omp_tbl_req_t                   frer_tbl_req_i,
    output omp_tbl_rsp_t                   frer_tbl_rsp_o,
    output omp_cls_evt_t                   evt_o
);

  // Cycles from a header to its registered decision: the key waits at most
  // one cycle, then the CAM, the filter read, the gate and recovery answers
  // and the merge register
  localparam int unsigned DecisionLatency = 1 + CamLatency + 1 + SgLookupLatency + 1;
  localparam int unsigned HeaderToDecision = 9;

  // Frame information carried beside the CAM search
  typedef struct packed {
    logic                valid;
    logic [MacWidth-1:0] mac;
    logic [TcWidth-1:0]  pcp;
    logic                seq_valid;
    logic [SeqWidth-1:0] seq;
  } info_t;

  // Arrival time per MAC: the time of its latest first tap word. The header
  // of that frame comes a few words later, and the next first word no sooner
  // than a minimum frame after, so the value holds until the lookup.
  omp_time_t [NumMacs-1:0] arrival_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NumMacs; m++) begin
        if (tap_i[m].valid && tap_i[m].first) begin
          arrival_q[m] <= ptp_time_i;
        end
      end
    end
  end

  // Key arbiter. Headers of one MAC are a frame apart, so a preemptable
  // header that loses to an express one goes in the next cycle.
  omp_hdr_t held_q;
  omp_hdr_t key_hdr;
  logic [MacWidth-1:0] key_mac;
  omp_cam_key_t key;
  info_t key_info;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= '0;
      if (hdr_i[MacExpress].valid && hdr_i[MacPreempt].valid) begin
        held_q <= hdr_i[MacPreempt];
      end
    end
  end

  always_comb begin
    key_hdr = hdr_i[MacPreempt];
    key_mac = MacWidth'(MacPreempt);
    if (held_q.valid) begin
      key_hdr = held_q;
    end else if (hdr_i[MacExpress].valid) begin
      key_hdr = hdr_i[MacExpress];
      key_mac = MacWidth'(MacExpress);
    end
  end

  assign key.valid          = key_hdr.valid;
  assign key.da             = key_hdr.da;
  assign key.vlan_valid     = key_hdr.vlan_valid;
  assign key.vid            = key_hdr.vid;
  assign key_info.valid     = key_hdr.valid;
  assign key_info.mac       = key_mac;
  assign key_info.pcp       = key_hdr.pcp;
  assign key_info.seq_valid = key_hdr.rtag_valid;
  assign key_info.seq       = key_hdr.seq;

  // Stream identification, with the frame information alongside
  omp_cam_res_t cam_res;
  info_t [CamLatency-1:0] info_q;

  omp_stream_cam #(
      .CFG(CFG)
  ) u_cam (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .key_i    (key),
      .res_o    (cam_res),
      .tbl_req_i(cam_tbl_req_i),
      .tbl_rsp_o(cam_tbl_rsp_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_q <= '0;
    end else begin
      info_q[0] <= key_info;
      for (int unsigned i = 1; i < CamLatency; i++) begin
        info_q[i] <= info_q[i-1];
      end
    end
  end

  // Filters, merge and ends
  omp_sg_lookup_t sg_lookup;
  omp_sg_result_t sg_result;
  omp_frer_req_t  frer_req;
  omp_frer_rsp_t frer_rsp, frer_commit;
  omp_frer_end_t frer_end;
  logic frer_count;
  omp_sg_evt_t sg_evt;
  logic blocked;
  info_t frame;

  assign frame = info_q[CamLatency-1];

  omp_ing_filter #(
      .CFG(CFG)
  ) u_filter (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cam_res_i        (cam_res),
      .frame_mac_i      (frame.mac),
      .frame_pcp_i      (frame.pcp),
      .frame_seq_valid_i(frame.seq_valid),
      .frame_seq_i      (frame.seq),
      .frame_arrival_i  (arrival_q[frame.mac]),
      .sg_lookup_o      (sg_lookup),
      .sg_result_i      (sg_result),
      .frer_req_o       (frer_req),
      .frer_rsp_i       (frer_rsp),
      .frer_count_o     (frer_count),
      .frer_end_o       (frer_end),
      .frer_commit_i    (frer_commit),
      .dec_o            (dec_o),
      .end_i            (end_i),
      .verdict_o        (verdict_o),
      .tbl_req_i        (filter_tbl_req_i),
      .tbl_rsp_o        (filter_tbl_rsp_o),
      .blocked_o        (blocked)
  );

  // Stream gates
  omp_stream_gate #(
      .CFG(CFG)
  ) u_gate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ptp_time_i (ptp_time_i),
      .time_step_i(time_step_i),
      .lookup_i   (sg_lookup),
      .result_o   (sg_result),
      .cc_req_o   (cc_req_o),
      .cc_rsp_i   (cc_rsp_i),
      .tbl_req_i  (sg_tbl_req_i),
      .tbl_rsp_o  (sg_tbl_rsp_o),
      .evt_o      (sg_evt)
  );

  // Sequence recovery
  omp_frer_rcv #(
      .CFG(CFG)
  ) u_frer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (frer_req),
      .rsp_o      (frer_rsp),
      .rsp_count_i(frer_count),
      .end_i      (frer_end),
      .commit_o   (frer_commit),
      .tbl_req_i  (frer_tbl_req_i),
      .tbl_rsp_o  (frer_tbl_rsp_o)
  );

  assign evt_o.sg_config_changed = sg_evt.config_changed;
  assign evt_o.sg_config_error   = sg_evt.config_error;
  assign evt_o.stream_blocked    = blocked;

`ifndef SYNTHESIS
  // verilog_format: off
  initial assert (DecisionLatency <= HeaderToDecision);

  // A key waits at most one cycle, and only a preemptable one
  key_wait_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hdr_i[MacExpress].valid && hdr_i[MacPreempt].valid
      |=> !(hdr_i[MacExpress].valid && hdr_i[MacPreempt].valid));
  held_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q.valid |-> !hdr_i[MacExpress].valid && !hdr_i[MacPreempt].valid);
  cam_answer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cam_res.valid == frame.valid);

  // Arrival time held from the header to its filter read
  for (genvar m = 0; m < NumMacs; m++) begin : g_hdr_a
    arrival_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hdr_i[m].valid |=> !(tap_i[m].valid && tap_i[m].first) [* CamLatency + 1]);

    // Every header gets its decision within the budget
    decision_in_budget_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hdr_i[m].valid |-> ##[1:HeaderToDecision] dec_o[m].valid);
  end
  // verilog_format: on
`endif

endmodule
