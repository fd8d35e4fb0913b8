// Receive tap of a port
//
// The tap follows the frames on the receive XGMII, stamps the first data
// byte of each express frame, checks the FCS and picks the fields of the gPTP
// messages that the core handles straight out of the words. Each frame is
// judged the cycle after its last word and the verdict is delayed, so the
// record and the events come out exactly RxReleaseCycles after the transfer
// of the word with /T/. Fields that a message type does not carry read zero.
module omp_ts_rx_tap
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg,
    parameter type xgmii_t = omp_xgmii_t
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  omp_ts_ctrl_t      ctrl_i,
    input  omp_ts_port_ctrl_t port_ctrl_i,
    input  omp_ts_now_t       now_i,
    input  xgmii_t            xgmii_i,
    input  logic              ce_i,
    input  omp_ts_phase_t     phase_i,
    output omp_ts_rx_msg_t    msg_o,
    output omp_ts_rx_evt_t    evt_o
);

  localparam int unsigned IndexWidth = 15;
  localparam int unsigned LengthWidth = IndexWidth + 2;
  localparam logic [31:0] CrcInit = '1;
  localparam logic [31:0] CrcResidue = 32'hDEBB_20E3;
  localparam logic [LengthWidth-1:0] HeaderAndFcs = LengthWidth'(EthHeaderBytes + FcsBytes);
  // tlvType 3, lengthField 28, organizationId 00-80-C2, organizationSubType 1
  localparam logic [79:0] FollowUpTlvHeader = 80'h0003_001C_0080C2_000001;
  // Input register, frame summary, verdict and output
  localparam int unsigned FixedStages = 4;
  localparam int unsigned PadStages = RxReleaseCycles - FixedStages;

  function automatic logic handled_type(logic [3:0] kind);
    return kind inside {MsgSync, MsgPdelayReq, MsgPdelayResp, MsgFollowUp, MsgPdelayRespFollowUp};
  endfunction

  function automatic logic host_type(logic [3:0] kind);
    return kind inside {MsgAnnounce, MsgSignaling, MsgManagement};
  endfunction

  function automatic logic [15:0] type_length(logic [3:0] kind);
    case (kind)
      MsgSync: return 16'(LenSync);
      MsgFollowUp: return 16'(LenFollowUp);
      MsgPdelayReq, MsgPdelayResp, MsgPdelayRespFollowUp: return 16'(LenPdelay);
      default: return '0;
    endcase
  endfunction

  // Frame tracker
  logic                   first_next;
  logic                   word_valid;
  logic                   word_end;
  logic [ IndexWidth-1:0] word_index;
  logic [           31:0] word_data;
  logic [            2:0] word_bytes;
  logic                   frame_gptp;
  logic [            3:0] frame_type;
  logic                   end_valid;
  logic                   end_clean;
  logic [LengthWidth-1:0] end_length;

  omp_ts_frame_track #(
      .xgmii_t   (xgmii_t),
      .IndexWidth(IndexWidth)
  ) u_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .domain_i    (ctrl_i.domain),
      .xgmii_i     (xgmii_i),
      .ce_i        (ce_i),
      .first_next_o(first_next),
      .word_valid_o(word_valid),
      .word_end_o  (word_end),
      .word_index_o(word_index),
      .word_data_o (word_data),
      .word_bytes_o(word_bytes),
      .frame_gptp_o(frame_gptp),
      .frame_type_o(frame_type),
      .end_o       (end_valid),
      .end_clean_o (end_clean),
      .end_length_o(end_length)
  );

  // Ingress stamp
  logic        stamp_valid;
  omp_ts_now_t stamp;

  omp_ts_stamp_cap #(
      .Egress(1'b0)
  ) u_stamp (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .latency_i(port_ctrl_i.rx_latency),
      .now_i    (now_i),
      .phase_i  (phase_i),
      .capture_i(ce_i && first_next),
      .valid_o  (stamp_valid),
      .stamp_o  (stamp)
  );

  // FCS over the whole frame
  logic [31:0] crc_q;
  logic [31:0] crc_next;

  omp_crc32 u_crc (
      .crc_i  (word_index == '0 ? CrcInit : crc_q),
      .data_i (word_data),
      .bytes_i(word_bytes),
      .crc_o  (crc_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CrcInit;
    end else if (word_valid) begin
      crc_q <= crc_next;
    end
  end

  // Lengths, from word 4 on
  logic [           31:0] word_be;
  logic [           15:0] message_length;
  logic [LengthWidth-1:0] need_q;
  logic                   type_short_q;

  assign word_be        = {word_data[7:0], word_data[15:8], word_data[23:16], word_data[31:24]};
  assign message_length = word_be[31:16];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q       <= '0;
      type_short_q <= 1'b0;
    end else if (word_valid && word_index == IndexWidth'(4)) begin
      need_q       <= LengthWidth'(message_length) + HeaderAndFcs;
      type_short_q <= message_length < type_length(frame_type);
    end
  end

  // Message fields by word. The record is read from here and from the stamp
  // adder in place. The next frame reaches word 5, and its stamp comes out,
  // in the cycle after the release at the earliest.
  localparam int unsigned FirstFieldWord = 5;

  logic                    two_step_q;
  omp_ts_interval_t        correction_q;
  omp_ts_port_id_t         source_q;
  logic             [15:0] seq_id_q;
  logic             [ 7:0] log_interval_q;
  omp_ts_field_t           body_time_q;
  logic             [79:0] extra_q;
  logic             [31:0] rate_offset_q;
  omp_ts_tlv_rest_t        tlv_rest_q;

  always_ff @(posedge clk_i) begin
    if (word_valid) begin
      case (word_index)
        IndexWidth'(5): begin
          two_step_q          <= word_be[25];
          correction_q[63:48] <= word_be[15:0];
        end
        IndexWidth'(6):  correction_q[47:16] <= word_be;
        IndexWidth'(7):  correction_q[15:0] <= word_be[31:16];
        IndexWidth'(8):  source_q[79:64] <= word_be[15:0];
        IndexWidth'(9):  source_q[63:32] <= word_be;
        IndexWidth'(10): source_q[31:0] <= word_be;
        IndexWidth'(11): begin
          seq_id_q       <= word_be[31:16];
          log_interval_q <= word_be[7:0];
        end
        IndexWidth'(12): body_time_q[79:48] <= word_be;
        IndexWidth'(13): body_time_q[47:16] <= word_be;
        IndexWidth'(14): begin
          body_time_q[15:0] <= word_be[31:16];
          extra_q[79:64]    <= word_be[15:0];
        end
        IndexWidth'(15): extra_q[63:32] <= word_be;
        IndexWidth'(16): extra_q[31:0] <= word_be;
        IndexWidth'(17): rate_offset_q <= word_be;
        IndexWidth'(18): tlv_rest_q[143:112] <= word_be;
        IndexWidth'(19): tlv_rest_q[111:80] <= word_be;
        IndexWidth'(20): tlv_rest_q[79:48] <= word_be;
        IndexWidth'(21): tlv_rest_q[47:16] <= word_be;
        IndexWidth'(22): tlv_rest_q[15:0] <= word_be[31:16];
        default:         ;
      endcase
    end
  end

  // Verdict, the cycle after the last word
  typedef struct packed {
    logic           release_msg;
    logic [3:0]     kind;
    logic           tlv_valid;
    omp_ts_rx_evt_t evt;
  } verdict_t;

  verdict_t verdict;
  logic     fcs_ok;
  logic     too_short;

  always_comb begin
    fcs_ok            = end_clean && crc_q == CrcResidue;
    too_short         = end_length < need_q || type_short_q;

    verdict           = '0;
    verdict.kind      = frame_type;
    verdict.tlv_valid = frame_type == MsgFollowUp && extra_q == FollowUpTlvHeader;
    if (end_valid && frame_gptp) begin
      if (!fcs_ok) begin
        verdict.evt.fcs_error = 1'b1;
      end else if (too_short) begin
        verdict.evt.short_frame = 1'b1;
      end else if (!handled_type(frame_type)) begin
        verdict.evt.unknown_type = !host_type(frame_type);
      end else begin
        verdict.release_msg           = 1'b1;
        verdict.evt.rx_sync           = frame_type == MsgSync;
        verdict.evt.rx_follow_up      = frame_type == MsgFollowUp;
        verdict.evt.rx_pdelay_req     = frame_type == MsgPdelayReq;
        verdict.evt.rx_pdelay_resp    = frame_type == MsgPdelayResp;
        verdict.evt.rx_pdelay_resp_fu = frame_type == MsgPdelayRespFollowUp;
      end
    end
  end

  // Delay to the release
  verdict_t                 verdict_q;
  verdict_t [PadStages-1:0] pad_q;
  verdict_t                 out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_q <= '0;
      pad_q     <= '0;
      out_q     <= '0;
    end else begin
      verdict_q <= verdict;
      pad_q[0]  <= verdict_q;
      for (int unsigned s = 1; s < PadStages; s++) begin
        pad_q[s] <= pad_q[s-1];
      end
      out_q <= pad_q[PadStages-1];
    end
  end

  // Record
  logic carries_requesting;

  assign carries_requesting = out_q.kind == MsgPdelayResp || out_q.kind == MsgPdelayRespFollowUp;

  always_comb begin
    msg_o = '0;
    if (out_q.release_msg) begin
      msg_o.valid         = 1'b1;
      msg_o.kind          = omp_ts_msg_e'(out_q.kind);
      msg_o.two_step      = two_step_q;
      msg_o.seq_id        = seq_id_q;
      msg_o.source        = source_q;
      msg_o.correction    = correction_q;
      msg_o.log_interval  = log_interval_q;
      msg_o.body_time     = body_time_q;
      msg_o.ingress_local = stamp.local_time;
      msg_o.ingress_sync  = stamp.sync_time;
      msg_o.ingress_steps = stamp.steps;
      if (carries_requesting) begin
        msg_o.requesting = extra_q;
      end
      if (out_q.kind == MsgFollowUp) begin
        msg_o.tlv_valid   = out_q.tlv_valid;
        msg_o.rate_offset = rate_offset_q;
        msg_o.tlv_rest    = tlv_rest_q;
      end
    end
  end

  assign evt_o = out_q.evt;

  logic unused_inputs;
  assign unused_inputs = ^{
    CFG,
    ctrl_i.grandmaster,
    ctrl_i.ptp_tc,
    ctrl_i.clock_id,
    ctrl_i.log_sync_interval,
    ctrl_i.window,
    ctrl_i.allowed_lost,
    ctrl_i.egress_timeout,
    ctrl_i.delay_thresh,
    ctrl_i.rate_bound,
    port_ctrl_i.role,
    port_ctrl_i.speed,
    port_ctrl_i.mac,
    port_ctrl_i.log_pdelay_interval,
    port_ctrl_i.tx_latency,
    stamp_valid
  };

`ifndef SYNTHESIS
  logic [4:0] rx_kinds;

  assign rx_kinds = {
    evt_o.rx_sync,
    evt_o.rx_follow_up,
    evt_o.rx_pdelay_req,
    evt_o.rx_pdelay_resp,
    evt_o.rx_pdelay_resp_fu
  };

  initial begin
    assert (RxReleaseCycles >= FixedStages && RxReleaseCycles <= 8)
    else $fatal(1, "RxReleaseCycles must be %0d to 8 to keep the record stable", FixedStages);
  end

  one_event_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) $onehot0(evt_o));
  record_event_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) msg_o.valid == (rx_kinds != '0));
  release_latency_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) evt_o != '0 |-> $past(
      word_end, RxReleaseCycles - 1
  ));
  one_per_frame_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) evt_o != '0 |=> evt_o == '0);
  record_normalized_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) msg_o.valid |->
      32'(msg_o.ingress_local.ns) < NsPerSecond && 32'(msg_o.ingress_sync.ns) < NsPerSecond);
  stamp_stable_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) msg_o.valid |-> !stamp_valid);
  fields_stable_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) msg_o.valid |-> !$past(
      word_valid && word_index >= IndexWidth'(FirstFieldWord)
  ));
`endif

endmodule
