// Frame builder of one port
//
// Takes one message request at a time, the responder first, then the Sync
// unit, then the initiator, and sends it as a gPTP frame on the port's fabric
// transmit stream. The request is copied when it is acknowledged and the
// frame is built from the copy one 32-bit word per cycle, by a word counter
// that selects the fields of each word.
module omp_ts_msg_tx
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    // The builder has no sizes of its own
    /* verilator lint_off UNUSEDPARAM */
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned PortIndex = 0,
    parameter type msg_req_t = omp_fab_tx_req_t,
    parameter type msg_rsp_t = omp_fab_tx_rsp_t
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  omp_ts_ctrl_t                       ctrl_i,
    input  omp_ts_port_ctrl_t                  port_ctrl_i,
    input  omp_ts_msg_req_t    [NumMsgSrc-1:0] req_i,
    output logic               [NumMsgSrc-1:0] ack_o,
    output msg_req_t                           msg_o,
    input  msg_rsp_t                           msg_i,
    output omp_ts_tx_msg_evt_t                 evt_o
);

  localparam int unsigned WordBytes = 4;
  localparam int unsigned WordWidth = 8 * WordBytes;
  localparam int unsigned MaxWords = (EthHeaderBytes + LenFollowUp + WordBytes - 1) / WordBytes;
  localparam int unsigned IndexWidth = $clog2(MaxWords);
  localparam int unsigned BytesWidth = 3;
  localparam logic [15:0] PortNumber = 16'(PortIndex + 1);

  // Follow_Up information TLV header
  localparam logic [15:0] TlvTypeOrgExt = 16'h0003;
  localparam logic [15:0] TlvLengthFollowUp = 16'd28;
  localparam logic [23:0] OrgIdIeee8021 = 24'h0080C2;
  localparam logic [23:0] OrgSubTypeFollowUp = 24'h000001;

  // Header constants
  localparam logic [7:0] FlagsTwoStep = 8'h02;
  localparam logic [7:0] FlagsTimescale = 8'h08;
  localparam logic [7:0] ControlSync = 8'd0;
  localparam logic [7:0] ControlFollowUp = 8'd2;
  localparam logic [7:0] ControlOther = 8'd5;

  function automatic logic [15:0] message_length(omp_ts_msg_e kind);
    case (kind)
      MsgSync:     return 16'(LenSync);
      MsgFollowUp: return 16'(LenFollowUp);
      default:     return 16'(LenPdelay);
    endcase
  endfunction

  function automatic logic [LenWidth-1:0] frame_length(omp_ts_msg_e kind);
    return LenWidth'(EthHeaderBytes) + LenWidth'(message_length(kind));
  endfunction

  function automatic logic [IndexWidth-1:0] last_index(omp_ts_msg_e kind);
    return IndexWidth'((frame_length(kind) - 1'b1) >> 2);
  endfunction

  function automatic logic [BytesWidth-1:0] last_bytes(omp_ts_msg_e kind);
    logic [1:0] tail;
    tail = 2'(frame_length(kind));
    return tail == '0 ? BytesWidth'(WordBytes) : BytesWidth'(tail);
  endfunction

  // Word n in network order, byte 4n in bits 31:24
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WordWidth-1:0] frame_word(
      input logic [IndexWidth-1:0] index, input omp_ts_msg_req_t msg, input logic [47:0] mac,
      input logic [7:0] domain, input logic [63:0] clock_id);
    logic                             has_time;
    logic                             has_requester;
    logic                             follow_up;
    logic             [          7:0] flags;
    logic             [          7:0] control;
    logic             [WordWidth-1:0] word;
    omp_ts_tlv_rest_t                 tlv;
    tlv = msg.tlv_rest;
    has_time = msg.kind inside {MsgFollowUp, MsgPdelayResp, MsgPdelayRespFollowUp};
    has_requester = msg.kind inside {MsgPdelayResp, MsgPdelayRespFollowUp};
    follow_up = msg.kind == MsgFollowUp;
    flags = (msg.kind inside {MsgSync, MsgPdelayResp}) ? FlagsTwoStep : 8'h00;
    case (msg.kind)
      MsgSync:     control = ControlSync;
      MsgFollowUp: control = ControlFollowUp;
      default:     control = ControlOther;
    endcase

    word = '0;
    case (index)
      // Ethernet header
      5'd0: word = PtpDestMac[47:16];
      5'd1: word = {PtpDestMac[15:0], mac[47:32]};
      5'd2: word = mac[31:0];
      5'd3: word = {PtpEtherType, MajorSdoId, msg.kind, MinorVersionPtp, VersionPtp};
      // PTP header
      5'd4: word = {message_length(msg.kind), domain, 8'h00};
      5'd5: word = {flags, FlagsTimescale, msg.correction[63:48]};
      5'd6: word = msg.correction[47:16];
      5'd7: word = {msg.correction[15:0], 16'h0000};
      5'd8: word = {16'h0000, clock_id[63:48]};
      5'd9: word = clock_id[47:16];
      5'd10: word = {clock_id[15:0], PortNumber};
      5'd11: word = {msg.seq_id, control, msg.log_interval};
      // Body timestamp
      5'd12: word = has_time ? msg.body_time.sec[47:16] : '0;
      5'd13: word = has_time ? {msg.body_time.sec[15:0], msg.body_time.ns[31:16]} : '0;
      5'd14: begin
        if (follow_up) begin
          word = {msg.body_time.ns[15:0], TlvTypeOrgExt};
        end else if (has_requester) begin
          word = {msg.body_time.ns[15:0], msg.requesting.clock_id[63:48]};
        end
      end
      // Requesting port identity or TLV header
      5'd15: begin
        if (follow_up) begin
          word = {TlvLengthFollowUp, OrgIdIeee8021[23:8]};
        end else if (has_requester) begin
          word = msg.requesting.clock_id[47:16];
        end
      end
      5'd16: begin
        if (follow_up) begin
          word = {OrgIdIeee8021[7:0], OrgSubTypeFollowUp};
        end else if (has_requester) begin
          word = {msg.requesting.clock_id[15:0], msg.requesting.port_num};
        end
      end
      // Follow_Up information TLV
      5'd17: word = msg.rate_offset;
      5'd18: word = {tlv.gm_time_base, tlv.last_gm_phase_change[95:80]};
      5'd19: word = tlv.last_gm_phase_change[79:48];
      5'd20: word = tlv.last_gm_phase_change[47:16];
      5'd21: word = {tlv.last_gm_phase_change[15:0], tlv.last_gm_freq_change[31:16]};
      5'd22: word = {tlv.last_gm_freq_change[15:0], 16'h0000};
      default: word = '0;
    endcase
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The first byte on the wire goes in the low lane
  function automatic logic [WordWidth-1:0] wire_order(logic [WordWidth-1:0] word);
    logic [WordWidth-1:0] lanes;
    for (int b = 0; b < WordBytes; b++) begin
      lanes[8*b+:8] = word[WordWidth-8-8*b+:8];
    end
    return lanes;
  endfunction

  // Request selection, only between frames
  logic            valid_q;
  logic            take;
  omp_ts_msg_req_t chosen;

  always_comb begin
    ack_o  = '0;
    chosen = '0;
    if (!valid_q) begin
      for (int s = NumMsgSrc - 1; s >= 0; s--) begin
        if (req_i[s].valid) begin
          ack_o    = '0;
          ack_o[s] = 1'b1;
          chosen   = req_i[s];
        end
      end
    end
  end

  assign take = |ack_o;

  // Word stream. The settings in the frame are those of the cycle that takes
  // the request, so a host write never leaves a frame with two identities.
  omp_ts_msg_req_t                  msg_q;
  logic            [IndexWidth-1:0] index_q;
  logic                             first_q;
  logic                             last_q;
  logic            [BytesWidth-1:0] bytes_q;
  logic            [ WordWidth-1:0] data_q;
  logic            [   TcWidth-1:0] tc_q;
  logic            [  LenWidth-1:0] len_q;
  logic            [          47:0] mac_q;
  logic            [           7:0] domain_q;
  logic            [          63:0] clock_id_q;
  logic                             advance;
  logic                             frame_done;
  logic                             next_last;

  assign advance    = valid_q && msg_i.ready;
  assign frame_done = advance && last_q;
  assign next_last  = index_q == last_index(msg_q.kind);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      first_q <= 1'b0;
      last_q  <= 1'b0;
      index_q <= '0;
    end else if (take) begin
      valid_q <= 1'b1;
      first_q <= 1'b1;
      last_q  <= 1'b0;
      index_q <= IndexWidth'(1);
    end else if (advance) begin
      valid_q <= !last_q;
      first_q <= 1'b0;
      last_q  <= next_last;
      index_q <= index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      msg_q      <= chosen;
      data_q     <= wire_order(PtpDestMac[47:16]);
      bytes_q    <= BytesWidth'(WordBytes);
      tc_q       <= ctrl_i.ptp_tc;
      len_q      <= frame_length(chosen.kind);
      mac_q      <= port_ctrl_i.mac;
      domain_q   <= ctrl_i.domain;
      clock_id_q <= ctrl_i.clock_id;
    end else if (advance && !last_q) begin
      data_q  <= wire_order(frame_word(index_q, msg_q, mac_q, domain_q, clock_id_q));
      bytes_q <= next_last ? last_bytes(msg_q.kind) : BytesWidth'(WordBytes);
    end
  end

  always_comb begin
    msg_o           = '0;
    msg_o.valid     = valid_q;
    msg_o.data      = data_q;
    msg_o.bytes     = bytes_q;
    msg_o.first     = first_q;
    msg_o.last      = last_q;
    msg_o.tc        = tc_q;
    msg_o.len_valid = 1'b1;
    msg_o.len       = len_q;
  end

  // Events at the last word
  always_comb begin
    evt_o                     = '0;
    evt_o.sent_sync           = frame_done && msg_q.kind == MsgSync;
    evt_o.sent_follow_up      = frame_done && msg_q.kind == MsgFollowUp;
    evt_o.sent_pdelay_req     = frame_done && msg_q.kind == MsgPdelayReq;
    evt_o.sent_pdelay_resp    = frame_done && msg_q.kind == MsgPdelayResp;
    evt_o.sent_pdelay_resp_fu = frame_done && msg_q.kind == MsgPdelayRespFollowUp;
  end

  logic unused_inputs;
  assign unused_inputs = ^{
    ctrl_i.grandmaster,
    ctrl_i.log_sync_interval,
    ctrl_i.window,
    ctrl_i.allowed_lost,
    ctrl_i.egress_timeout,
    ctrl_i.delay_thresh,
    ctrl_i.rate_bound,
    port_ctrl_i.role,
    port_ctrl_i.speed,
    port_ctrl_i.rx_latency,
    port_ctrl_i.tx_latency,
    port_ctrl_i.log_pdelay_interval,
    msg_i.room
  };

`ifndef SYNTHESIS
  ack_onehot_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) $onehot0(ack_o));
  ack_between_frames_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) take |-> !msg_o.valid);
  ack_first_word_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) take |=> msg_o.valid && msg_o.first);
  logic stalled;
  assign stalled = msg_o.valid && !msg_i.ready;

  word_held_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) stalled |=> $stable(msg_o));
  frame_continues_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      msg_o.valid && msg_i.ready && !msg_o.last |=> msg_o.valid && !msg_o.first);
  frame_ends_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      msg_o.valid && msg_i.ready && msg_o.last |=> !msg_o.valid);
  kind_supported_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      take |-> chosen.kind inside {MsgSync, MsgFollowUp, MsgPdelayReq, MsgPdelayResp,
                                         MsgPdelayRespFollowUp});

  for (genvar s = 0; s < NumMsgSrc; s++) begin : g_ack_check
    ack_valid_a :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) ack_o[s] |-> req_i[s].valid);
  end
`endif

endmodule
