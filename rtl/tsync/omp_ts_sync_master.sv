// Master side of the Sync unit for one port
//
// Every Sync we send opens the port's Sync slot and starts an exchange that
// ends with its Follow_Up. A grandmaster writes the Follow_Up straight from
// the Sync's egress time. A bridge waits for the egress time and for the
// Slave port's receipt answer of the Sync that triggered ours, then has the
// arithmetic unit carry the correctionField across the bridge. A newer
// trigger, a role change or a missing egress time abandons the exchange.
module omp_ts_sync_master
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    // The exchange has no sizes of its own
    /* verilator lint_off UNUSEDPARAM */
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  omp_ts_ctrl_t               ctrl_i,
    input  omp_ts_port_ctrl_t          port_ctrl_i,
    input  omp_ts_pdelay_info_t        pdelay_info_i,
    input  logic signed         [31:0] rate_offset_i,
    input  logic                       tick_i,
    input  logic                       trigger_i,
    input  logic                       abandon_i,
    input  logic                       receipt_valid_i,
    input  omp_ts_msg_req_t            receipt_follow_up_i,
    input  omp_ts_job_req_t            receipt_job_i,
    output omp_ts_slot_t               slot_o,
    input  omp_ts_egress_t             egress_i,
    output omp_ts_msg_req_t            msg_req_o,
    input  logic                       msg_ack_i,
    output omp_ts_job_req_t            job_o,
    input  omp_ts_job_rsp_t            job_i,
    output omp_ts_sync_evt_t           evt_o
);

  localparam int unsigned SettleWidth = $clog2(TxStampCycles + 1);
  localparam logic [SettleWidth-1:0] SlotSettled = SettleWidth'(TxStampCycles);
  localparam int unsigned TimeoutWidth = $bits(ctrl_i.egress_timeout);
  localparam int unsigned FieldNsWidth = $bits(omp_ts_field_t) - SecWidth;

  typedef enum logic [2:0] {
    MasterIdle   = 3'd0,
    MasterStamp  = 3'd1,  // Sync asked for or sent, slot open
    MasterAnswer = 3'd2,  // stamp in, receipt answer awaited
    MasterPlace  = 3'd3,  // both in, job place still busy
    MasterJob    = 3'd4   // Follow_Up job in flight
  } state_e;

  // Role and mode
  logic active;
  logic active_q;
  logic grandmaster_q;
  logic changed;

  assign active  = port_ctrl_i.role == RoleMaster && pdelay_info_i.as_capable;
  assign changed = active != active_q || ctrl_i.grandmaster != grandmaster_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      grandmaster_q <= 1'b0;
    end else begin
      active_q      <= active;
      grandmaster_q <= ctrl_i.grandmaster;
    end
  end

  // Exchange control
  state_e                             state_q;
  state_e                             state_d;
  omp_ts_msg_req_t                    req_q;
  logic            [            15:0] seq_q;
  logic            [            15:0] exchange_seq_q;
  logic                               answer_q;
  logic                               answer_d;
  logic                               pending_q;
  logic                               pending_d;
  logic            [TimeoutWidth-1:0] ticks_q;
  logic            [ SettleWidth-1:0] settle_q;
  omp_ts_stamp_t                      egress_local_q;

  logic                               drop;
  logic                               start;
  logic                               req_free;
  logic                               sync_unsent;
  logic                               egress_ok;
  logic                               expired;
  logic                               job_done;
  logic                               open_sync;
  logic                               restart;
  logic                               send_follow_up;
  logic                               issue;
  logic                               timeout_event;
  logic                               error_event;

  assign drop        = changed || abandon_i;
  assign start       = active && (trigger_i || pending_q);
  assign req_free    = !req_q.valid || msg_ack_i;
  assign sync_unsent = state_q == MasterStamp && req_q.valid;
  assign expired     = tick_i && ticks_q >= ctrl_i.egress_timeout - 1'b1;
  assign job_done    = job_o.valid && job_i.valid;

  // The tap matches a stamp against the slot as it stood TxStampCycles
  // before the return, so a stamp in the first cycles after the slot opens
  // belongs to the Sync before and is ignored.
  assign egress_ok   = egress_i.valid && settle_q == SlotSettled && !req_q.valid;

  always_comb begin
    state_d        = state_q;
    answer_d       = answer_q;
    pending_d      = pending_q;
    open_sync      = 1'b0;
    restart        = 1'b0;
    send_follow_up = 1'b0;
    issue          = 1'b0;
    timeout_event  = 1'b0;
    error_event    = 1'b0;

    if (drop) begin
      state_d   = MasterIdle;
      pending_d = 1'b0;
    end else if (start) begin
      answer_d  = 1'b0;
      pending_d = 1'b0;
      // A Sync still at the builder leaves after the new trigger, so it
      // serves that trigger. A Follow_Up there cannot be withdrawn, and the
      // new Sync waits for it.
      if (sync_unsent) begin
        restart = 1'b1;
      end else if (req_free) begin
        state_d   = MasterStamp;
        open_sync = 1'b1;
      end else begin
        state_d   = MasterIdle;
        pending_d = 1'b1;
      end
    end else begin
      case (state_q)
        MasterStamp: begin
          if (egress_ok) begin
            if (ctrl_i.grandmaster) begin
              state_d        = MasterIdle;
              send_follow_up = 1'b1;
            end else if (!(answer_q || receipt_valid_i)) begin
              state_d = MasterAnswer;
            end else if (job_o.valid) begin
              state_d = MasterPlace;
            end else begin
              state_d = MasterJob;
              issue   = 1'b1;
            end
          end else if (expired) begin
            state_d       = MasterIdle;
            timeout_event = 1'b1;
          end else if (receipt_valid_i) begin
            answer_d = 1'b1;
          end
        end
        MasterAnswer: begin
          if (receipt_valid_i) begin
            if (job_o.valid) begin
              state_d = MasterPlace;
            end else begin
              state_d = MasterJob;
              issue   = 1'b1;
            end
          end
        end
        MasterPlace: begin
          if (!job_o.valid) begin
            state_d = MasterJob;
            issue   = 1'b1;
          end
        end
        MasterJob: begin
          if (job_done) begin
            state_d = MasterIdle;
            if (job_i.error) begin
              error_event = 1'b1;
            end else begin
              send_follow_up = 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= MasterIdle;
      answer_q       <= 1'b0;
      pending_q      <= 1'b0;
      seq_q          <= SyncSeqStart;
      exchange_seq_q <= '0;
      ticks_q        <= '0;
      settle_q       <= '0;
    end else begin
      state_q   <= state_d;
      answer_q  <= answer_d;
      pending_q <= pending_d;

      if (open_sync) begin
        seq_q          <= seq_q + 1'b1;
        exchange_seq_q <= seq_q;
        settle_q       <= '0;
      end else if (settle_q != SlotSettled) begin
        settle_q <= settle_q + 1'b1;
      end

      // A Sync reused by a newer trigger is the frame that goes out, so its
      // time-out keeps counting from its own request.
      if (open_sync) begin
        ticks_q <= '0;
      end else if (tick_i && state_q == MasterStamp) begin
        ticks_q <= ticks_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == MasterStamp && egress_ok) begin
      egress_local_q <= egress_i.local_time;
    end
  end

  // Egress slot
  assign slot_o.valid  = state_q == MasterStamp;
  assign slot_o.seq_id = exchange_seq_q;

  // Message requests, held until taken
  omp_ts_msg_req_t sync_msg;
  omp_ts_msg_req_t follow_up_msg;

  always_comb begin
    sync_msg              = '0;
    sync_msg.valid        = 1'b1;
    sync_msg.kind         = MsgSync;
    sync_msg.seq_id       = seq_q;
    sync_msg.log_interval = ctrl_i.log_sync_interval;

    if (ctrl_i.grandmaster) begin
      follow_up_msg               = '0;
      follow_up_msg.body_time.sec = egress_i.sync_time.sec;
      follow_up_msg.body_time.ns  = FieldNsWidth'(egress_i.sync_time.ns);
      follow_up_msg.correction    = omp_ts_interval_t'(egress_i.sync_time.frac);
      follow_up_msg.rate_offset   = rate_offset_i;
    end else begin
      follow_up_msg            = receipt_follow_up_i;
      follow_up_msg.correction = job_i.value[0];
    end
    follow_up_msg.valid        = 1'b1;
    follow_up_msg.kind         = MsgFollowUp;
    follow_up_msg.seq_id       = exchange_seq_q;
    follow_up_msg.log_interval = ctrl_i.log_sync_interval;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else if (open_sync) begin
      req_q <= sync_msg;
    end else if (send_follow_up) begin
      req_q <= follow_up_msg;
    end else if (msg_ack_i) begin
      req_q.valid <= 1'b0;
    end
  end

  assign msg_req_o = req_q;

  // Follow_Up job, one at a time. The job in flight belongs to the exchange
  // only in MasterJob. An abandoned job stays in its place until its answer,
  // which no state then takes.
  omp_ts_job_req_t follow_up_job;

  always_comb begin
    follow_up_job          = receipt_job_i;
    follow_up_job.valid    = 1'b1;
    follow_up_job.kind     = JobFollowUp;
    follow_up_job.stamp[0] = state_q == MasterStamp ? egress_i.local_time : egress_local_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_o <= '0;
    end else if (issue) begin
      job_o <= follow_up_job;
    end else if (job_done) begin
      job_o.valid <= 1'b0;
    end
  end

  // Events
  omp_ts_sync_evt_t evt_d;

  always_comb begin
    evt_d                = '0;
    evt_d.egress_timeout = timeout_event;
    evt_d.job_error      = error_event;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o <= '0;
    end else begin
      evt_o <= evt_d;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{
    ctrl_i.domain,
    ctrl_i.ptp_tc,
    ctrl_i.clock_id,
    ctrl_i.window,
    ctrl_i.allowed_lost,
    ctrl_i.delay_thresh,
    ctrl_i.rate_bound,
    port_ctrl_i.speed,
    port_ctrl_i.mac,
    port_ctrl_i.rx_latency,
    port_ctrl_i.tx_latency,
    port_ctrl_i.log_pdelay_interval,
    pdelay_info_i.nrr_valid,
    pdelay_info_i.nrr,
    pdelay_info_i.delay_valid,
    pdelay_info_i.mean_link_delay,
    pdelay_info_i.lost_count,
    egress_i.steps,
    job_i.stamp,
    job_i.value[NumJobValues-1:1]
  };

`ifndef SYNTHESIS
  // Slot of each returned stamp, TxStampCycles back, and what the exchange
  // has seen
  omp_ts_slot_t [TxStampCycles-1:0] slot_history_q;
  logic                             stamp_seen_q;
  logic                             answer_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_history_q <= '0;
      stamp_seen_q   <= 1'b0;
      answer_seen_q  <= 1'b0;
    end else begin
      slot_history_q <= {slot_history_q[TxStampCycles-2:0], slot_o};
      if (open_sync || restart || drop) begin
        stamp_seen_q  <= 1'b0;
        answer_seen_q <= 1'b0;
      end else begin
        if (state_q == MasterStamp && egress_ok) begin
          stamp_seen_q <= 1'b1;
        end
        if (state_q inside {MasterStamp, MasterAnswer} && receipt_valid_i) begin
          answer_seen_q <= 1'b1;
        end
      end
    end
  end

  // verilog_format: off
  request_held_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      msg_req_o.valid && !msg_ack_i |=> msg_req_o.valid && $stable(msg_req_o));
  request_free_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      (open_sync || send_follow_up) |-> req_free);
  job_held_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      job_o.valid && !job_i.valid |=> job_o.valid && $stable(job_o));
  answer_in_flight_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) job_i.valid |-> job_o.valid);
  one_job_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) issue |-> !job_o.valid);
  slot_awaited_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      slot_o.valid == (state_q == MasterStamp));
  slot_kept_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      slot_o.valid && !open_sync |=> !slot_o.valid || $stable(slot_o.seq_id));
  own_stamp_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      state_q == MasterStamp && egress_ok |->
      slot_history_q[TxStampCycles-1] == slot_o);
  follow_up_after_stamp_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      send_follow_up |-> (ctrl_i.grandmaster ? state_q == MasterStamp && egress_ok :
                          stamp_seen_q && answer_seen_q && state_q == MasterJob && job_done));
  timeout_set_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) ctrl_i.egress_timeout != '0);
  job_of_exchange_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) state_q == MasterJob |-> job_o.valid);
  exchange_needs_role_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      state_q != MasterIdle |-> active_q);
  // verilog_format: on
`endif

endmodule
