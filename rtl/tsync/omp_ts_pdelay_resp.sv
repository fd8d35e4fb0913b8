// Peer delay responder of one port
//
// A Pdelay_Req opens the Pdelay_Resp slot and asks for a Pdelay_Resp with the
// request's ingress time. The response's egress time then goes out in the
// Pdelay_Resp_Follow_Up. A newer Pdelay_Req replaces whatever is in progress,
// including a request still waiting at the frame builder.
module omp_ts_pdelay_resp
  import omp_pkg::*;
  import omp_ts_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  enable_i,
    input  logic                  restart_i,
    input  logic                  tick_i,
    input  logic            [7:0] egress_timeout_i,
    input  omp_ts_rx_msg_t        msg_i,
    output omp_ts_slot_t          slot_o,
    input  omp_ts_egress_t        egress_i,
    output omp_ts_msg_req_t       req_o,
    input  logic                  ack_i,
    output logic                  egress_timeout_o
);

  localparam logic signed [7:0] LogIntervalNone = 8'sh7F;

  typedef enum logic [1:0] {
    RespIdle,
    RespWaitResp,
    RespWaitStamp,
    RespWaitFollowUp
  } resp_state_e;

  resp_state_e            state_q;
  logic            [15:0] seq_q;
  omp_ts_port_id_t        requesting_q;
  omp_ts_stamp_t          time_q;
  logic            [ 7:0] ticks_q;

  logic                   request;
  logic                   stamp_back;
  logic                   timed_out;

  assign request = enable_i && msg_i.valid && msg_i.kind == MsgPdelayReq;
  assign stamp_back = state_q == RespWaitStamp && egress_i.valid;
  assign timed_out  = state_q == RespWaitStamp && !egress_i.valid && tick_i &&
      ticks_q + 8'd1 >= egress_timeout_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RespIdle;
      ticks_q <= '0;
    end else if (restart_i || !enable_i) begin
      state_q <= RespIdle;
      ticks_q <= '0;
    end else if (request) begin
      state_q <= RespWaitResp;
      ticks_q <= '0;
    end else begin
      unique case (state_q)
        RespWaitResp: begin
          if (ack_i) begin
            state_q <= RespWaitStamp;
          end
        end
        RespWaitStamp: begin
          if (stamp_back) begin
            state_q <= RespWaitFollowUp;
          end else if (timed_out) begin
            state_q <= RespIdle;
          end else if (tick_i) begin
            ticks_q <= ticks_q + 8'd1;
          end
        end
        RespWaitFollowUp: begin
          if (ack_i) begin
            state_q <= RespIdle;
          end
        end
        default: ;
      endcase
    end
  end

  // Request fields: t2 first, then t3 of our own Pdelay_Resp
  always_ff @(posedge clk_i) begin
    if (request) begin
      seq_q        <= msg_i.seq_id;
      requesting_q <= msg_i.source;
      time_q       <= msg_i.ingress_local;
    end else if (stamp_back) begin
      time_q <= egress_i.local_time;
    end
  end

  always_comb begin
    req_o               = '0;
    req_o.valid         = state_q == RespWaitResp || state_q == RespWaitFollowUp;
    req_o.kind          = state_q == RespWaitFollowUp ? MsgPdelayRespFollowUp : MsgPdelayResp;
    req_o.seq_id        = seq_q;
    req_o.correction    = omp_ts_interval_t'(time_q.frac);
    req_o.log_interval  = LogIntervalNone;
    req_o.body_time.sec = time_q.sec;
    req_o.body_time.ns  = 32'(time_q.ns);
    req_o.requesting    = requesting_q;
  end

  // The slot is open from the request until the stamp or the time-out
  assign slot_o.valid = state_q == RespWaitResp || state_q == RespWaitStamp;
  assign slot_o.seq_id = seq_q;

  assign egress_timeout_o = enable_i && !restart_i && !request && timed_out;

  logic unused_inputs;
  assign unused_inputs = ^{
    msg_i.two_step,
    msg_i.correction,
    msg_i.log_interval,
    msg_i.body_time,
    msg_i.requesting,
    msg_i.tlv_valid,
    msg_i.rate_offset,
    msg_i.tlv_rest,
    msg_i.ingress_sync,
    msg_i.ingress_steps,
    egress_i.sync_time,
    egress_i.steps
  };

`ifndef SYNTHESIS
  held_until_ack_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      req_o.valid && !ack_i && !request && !restart_i && enable_i |=> req_o.valid && $stable(
      req_o
  ));
  slot_while_awaited_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      state_q == RespWaitStamp |-> slot_o.valid);
  follow_up_after_stamp_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) state_q == RespWaitFollowUp |-> $past(
      state_q
  ) == RespWaitFollowUp || $past(
      stamp_back
  ));
`endif

endmodule
