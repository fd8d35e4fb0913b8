// Transmit tap of a port
//
// The tap follows the frames on the transmit XGMII with the same tracker as
// the receive tap and stamps the first data byte of each express frame. A
// Sync, Pdelay_Req or Pdelay_Resp of the core's domain that ends clean is
// matched against its egress slot as the slot stood in the cycle of the /T/
// transfer. A match returns the stamp exactly TxStampCycles after that
// transfer, and a miss is counted in the same cycle.
module omp_ts_tx_tap
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg,
    parameter type xgmii_t = omp_xgmii_t
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  omp_ts_ctrl_t                     ctrl_i,
    input  omp_ts_port_ctrl_t                port_ctrl_i,
    input  omp_ts_now_t                      now_i,
    input  xgmii_t                           xgmii_i,
    input  logic                             ce_i,
    input  omp_ts_phase_t                    phase_i,
    input  omp_ts_slot_t      [NumSlots-1:0] slot_i,
    output omp_ts_egress_t    [NumSlots-1:0] egress_o,
    output omp_ts_tx_evt_t                   evt_o
);

  localparam int unsigned IndexWidth = 15;
  localparam int unsigned LengthWidth = IndexWidth + 2;
  localparam logic [IndexWidth-1:0] SeqIdWord = IndexWidth'(11);
  // Input register, frame summary, verdict and output
  localparam int unsigned FixedStages = 4;
  localparam int unsigned PadStages = TxStampCycles - FixedStages;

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

  // Egress stamp
  logic        stamp_valid;
  omp_ts_now_t stamp;

  omp_ts_stamp_cap #(
      .Egress(1'b1)
  ) u_stamp (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .latency_i(port_ctrl_i.tx_latency),
      .now_i    (now_i),
      .phase_i  (phase_i),
      .capture_i(ce_i && first_next),
      .valid_o  (stamp_valid),
      .stamp_o  (stamp)
  );

  // sequenceId, which may sit in the last word itself
  logic        seq_word;
  logic [15:0] seq_id;
  logic        seq_seen;
  logic [15:0] seq_id_q;
  logic        seq_seen_q;

  assign seq_word = word_valid && word_index == SeqIdWord && word_bytes >= 3'd2;
  assign seq_id   = seq_word ? {word_data[7:0], word_data[15:8]} : seq_id_q;
  assign seq_seen = seq_word || (seq_seen_q && word_index != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_id_q   <= '0;
      seq_seen_q <= 1'b0;
    end else if (word_valid) begin
      seq_id_q   <= seq_id;
      seq_seen_q <= seq_seen;
    end
  end

  // Slots as they stood in the cycle of the last word's transfer
  omp_ts_slot_t [NumSlots-1:0] slot_q;
  logic         [NumSlots-1:0] hit_q;
  logic                        seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      hit_q  <= '0;
      seen_q <= 1'b0;
    end else begin
      slot_q <= slot_i;
      if (word_end) begin
        for (int unsigned k = 0; k < NumSlots; k++) begin
          hit_q[k] <= slot_q[k].valid && slot_q[k].seq_id == seq_id;
        end
        seen_q <= seq_seen;
      end
    end
  end

  // Verdict, the cycle after the last word
  typedef struct packed {
    logic [NumSlots-1:0] slot_valid;
    logic [15:0]         seq_id;
    omp_ts_tx_evt_t      evt;
  } verdict_t;

  verdict_t                verdict;
  logic                    event_msg;
  logic     [NumSlots-1:0] slot_sel;

  always_comb begin
    slot_sel = '0;
    case (frame_type)
      MsgSync: slot_sel[SlotSync] = 1'b1;
      MsgPdelayReq: slot_sel[SlotPdelayReq] = 1'b1;
      MsgPdelayResp: slot_sel[SlotPdelayResp] = 1'b1;
      default: ;
    endcase
    event_msg = end_valid && end_clean && frame_gptp && seen_q && slot_sel != '0;

    verdict   = '0;
    if (event_msg) begin
      verdict.seq_id        = seq_id_q;
      verdict.slot_valid    = slot_sel & hit_q;
      verdict.evt.stamped   = (slot_sel & hit_q) != '0;
      verdict.evt.unmatched = (slot_sel & hit_q) == '0;
    end
  end

  // Delay to the return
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

  // The slot is judged again at the return. Its owner may have given up on
  // this frame and opened it for the next sequenceId in the meantime, and
  // that exchange must not take this frame's stamp.
  logic [NumSlots-1:0] still_open;
  logic [NumSlots-1:0] returned;

  always_comb begin
    for (int unsigned k = 0; k < NumSlots; k++) begin
      still_open[k] = slot_i[k].valid && slot_i[k].seq_id == out_q.seq_id;
    end
  end

  assign returned = out_q.slot_valid & still_open;

  // Egress stamps, read from the adder in place. The next frame's stamp comes
  // out in the cycle after the return at the earliest.
  always_comb begin
    for (int unsigned k = 0; k < NumSlots; k++) begin
      egress_o[k] = '0;
      if (returned[k]) begin
        egress_o[k].valid      = 1'b1;
        egress_o[k].local_time = stamp.local_time;
        egress_o[k].sync_time  = stamp.sync_time;
        egress_o[k].steps      = stamp.steps;
      end
    end
  end

  assign evt_o.stamped   = returned != '0;
  assign evt_o.unmatched = out_q.evt.unmatched || (out_q.evt.stamped && returned == '0);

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
    port_ctrl_i.rx_latency,
    word_data[31:16],
    end_length,
    stamp_valid
  };

`ifndef SYNTHESIS
  initial begin
    assert (TxStampCycles >= FixedStages && TxStampCycles <= 8)
    else $fatal(1, "TxStampCycles must be %0d to 8 to keep the stamp stable", FixedStages);
  end

  one_return_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) $onehot0(out_q.slot_valid));
  return_event_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      evt_o.stamped == (returned != '0) && !(evt_o.stamped && evt_o.unmatched));
  for (genvar k = 0; k < NumSlots; k++) begin : g_slot_check
    return_open_slot_a :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
        returned[k] |-> slot_i[k].valid && slot_i[k].seq_id == out_q.seq_id);
    match_at_end_a :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) out_q.slot_valid[k] |-> $past(
        slot_i[k].valid, TxStampCycles
    ));
  end
  return_latency_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) evt_o != '0 |-> $past(
      word_end, TxStampCycles - 1
  ));
  one_per_frame_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) evt_o != '0 |=> evt_o == '0);
  return_normalized_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) evt_o.stamped |->
      32'(stamp.local_time.ns) < NsPerSecond && 32'(stamp.sync_time.ns) < NsPerSecond);
  stamp_stable_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) evt_o.stamped |-> !stamp_valid);
`endif

endmodule
