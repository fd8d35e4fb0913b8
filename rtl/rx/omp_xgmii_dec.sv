// XGMII receive decoder of the MAC merge sublayer
//
// Every word taken on a clock enable is registered, then decoded into at most
// one record: the start of an mPacket once its delimiter is known, a data
// word, the end with the data bytes ahead of /T/, or an error. A start word
// with a control character in its own lanes also flags a refused mPacket, on
// its own or beside the error of the mPacket it cut. The decoder also feeds
// the parser taps straight from the decoded words, so the header reaches the
// parser two cycles after the wire.
module omp_xgmii_dec
  import omp_pkg::*;
#(
    parameter type xgmii_t = omp_xgmii_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  xgmii_t                         xgmii_i,
    input  logic                           ce_i,
    // Record kind, at most one per cycle
    output logic                           start_o,
    output logic                           data_o,
    output logic                           end_o,
    output logic                           error_o,
    // Start fields
    output logic                           express_o,
    output logic                           first_o,
    output logic                           cont_o,
    output logic                           verify_o,
    output logic                           respond_o,
    output logic        [        1:0]      frame_num_o,
    output logic        [        1:0]      frag_count_o,
    output logic                           count_valid_o,
    output logic        [        1:0]      tap_id_o,
    // Data and end fields
    output logic        [       31:0]      word_o,
    output logic        [        1:0]      end_bytes_o,
    // Error fields
    output logic                           bad_preamble_o,
    output logic                           smd_error_o,
    output logic                           code_error_o,
    output logic                           started_o,
    // Start word refused for a control character in lanes 1 to 3
    output logic                           refused_o,
    output logic                           refused_term_o,
    // Parser taps, abort is added by the caller
    output omp_rx_tap_t [NumMacs-1:0]      tap_o,
    output logic        [NumMacs-1:0][1:0] tap_current_o
);

  localparam int unsigned Lanes = 4;
  localparam logic [7:0] PreambleByte = 8'h55;

  typedef enum logic [1:0] {
    StIdle,
    StPreamble,
    StData
  } state_e;

  // Input register
  logic        in_valid_q;
  logic [31:0] in_data_q;
  logic [ 3:0] in_ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_data_q  <= '0;
      in_ctrl_q  <= '0;
    end else begin
      in_valid_q <= ce_i;
      if (ce_i) begin
        in_data_q <= xgmii_i.data;
        in_ctrl_q <= xgmii_i.ctrl;
      end
    end
  end

  // Lanes of the word
  logic [Lanes-1:0][7:0] lane;
  logic                  start_word;
  logic                  any_ctrl;
  logic [      1:0]      ctrl_lane;
  logic [      1:0]      ctrl_lane_lead;
  logic                  ctrl_is_term;
  logic                  lead_bad;
  logic                  lead_ctrl;
  logic                  lead_term;

  always_comb begin
    for (int unsigned n = 0; n < Lanes; n++) begin
      lane[n] = in_data_q[8*n+:8];
    end
    start_word = in_ctrl_q[0] && lane[0] == XgmiiStart;
    any_ctrl   = in_ctrl_q != '0;
    ctrl_lane  = 2'd0;
    for (int n = Lanes - 1; n >= 0; n--) begin
      if (in_ctrl_q[n]) begin
        ctrl_lane = 2'(n);
      end
    end
    ctrl_lane_lead = 2'd1;
    for (int n = Lanes - 1; n >= 1; n--) begin
      if (in_ctrl_q[n]) begin
        ctrl_lane_lead = 2'(n);
      end
    end
    ctrl_is_term = lane[ctrl_lane] == XgmiiTerminate;
    lead_ctrl = in_ctrl_q[3:1] != '0;
    lead_term = lane[ctrl_lane_lead] == XgmiiTerminate;
    lead_bad = lane[1] != PreambleByte || lane[2] != PreambleByte || lane[3] != PreambleByte;
  end

  // Delimiter of the second word
  logic       delim_normal;
  logic       delim_cont;
  logic       delim_known;
  logic       is_sfd;
  logic       is_verify;
  logic       is_respond;
  logic       is_first;
  logic [1:0] smd_s_num;
  logic       is_cont;
  logic [1:0] smd_c_num;
  logic       count_valid;
  logic [1:0] frag_count;

  always_comb begin
    is_first    = 1'b0;
    smd_s_num   = '0;
    is_cont     = 1'b0;
    smd_c_num   = '0;
    count_valid = 1'b0;
    frag_count  = '0;
    for (int unsigned n = 0; n < 4; n++) begin
      if (lane[3] == SmdS[n]) begin
        is_first  = 1'b1;
        smd_s_num = 2'(n);
      end
      if (lane[2] == SmdC[n]) begin
        is_cont   = 1'b1;
        smd_c_num = 2'(n);
      end
      if (lane[3] == FragCount[n]) begin
        count_valid = 1'b1;
        frag_count  = 2'(n);
      end
    end
    is_sfd       = lane[3] == Sfd;
    is_verify    = lane[3] == SmdV;
    is_respond   = lane[3] == SmdR;
    delim_normal = lane[2] == PreambleByte;
    delim_cont   = !delim_normal && is_cont;
    delim_known  = delim_cont || (delim_normal && (is_sfd || is_verify || is_respond || is_first));
  end

  // Decoder state
  state_e                    state_q;
  logic                      lead_bad_q;
  logic                      frame_q;
  logic                      mac_q;
  logic                      first_pending_q;
  logic   [NumMacs-1:0][1:0] tap_id_q;
  logic   [NumMacs-1:0][1:0] tap_current_q;

  // Record of this word
  state_e                    state_d;
  logic                      start_d;
  logic                      data_d;
  logic                      end_d;
  logic                      error_d;
  logic                      bad_preamble_d;
  logic                      smd_error_d;
  logic                      code_error_d;
  logic                      started_d;
  logic                      refused_d;
  logic                      refused_term_d;
  logic                      new_frame;
  logic                      new_mac;

  always_comb begin
    state_d        = state_q;
    start_d        = 1'b0;
    data_d         = 1'b0;
    end_d          = 1'b0;
    error_d        = 1'b0;
    bad_preamble_d = 1'b0;
    smd_error_d    = 1'b0;
    code_error_d   = 1'b0;
    started_d      = state_q == StData;
    refused_d      = 1'b0;
    refused_term_d = 1'b0;
    new_frame      = delim_cont || (delim_normal && (is_sfd || is_first));
    new_mac        = delim_cont || is_first;

    if (in_valid_q && start_word) begin
      // A start inside an mPacket ends it with a code error, whatever the
      // start word carries. A control character in the start word's own lanes
      // refuses the new mPacket as well, so one word can fault two mPackets.
      if (state_q != StIdle) begin
        error_d      = 1'b1;
        code_error_d = 1'b1;
      end
      state_d = StPreamble;
      if (lead_ctrl) begin
        state_d        = StIdle;
        refused_d      = 1'b1;
        refused_term_d = lead_term;
      end
    end else if (in_valid_q) begin
      case (state_q)
        StPreamble: begin
          state_d = StIdle;
          if (any_ctrl && !ctrl_is_term) begin
            error_d      = 1'b1;
            code_error_d = 1'b1;
          end else if (any_ctrl || lead_bad_q || lane[0] != PreambleByte ||
                       lane[1] != PreambleByte) begin
            error_d        = 1'b1;
            bad_preamble_d = 1'b1;
          end else if (!delim_known) begin
            error_d     = 1'b1;
            smd_error_d = 1'b1;
          end else begin
            start_d = 1'b1;
            state_d = StData;
          end
        end

        StData: begin
          if (!any_ctrl) begin
            data_d = 1'b1;
          end else if (ctrl_is_term) begin
            end_d   = 1'b1;
            state_d = StIdle;
          end else begin
            error_d      = 1'b1;
            code_error_d = 1'b1;
            state_d      = StIdle;
          end
        end

        default: ;
      endcase
    end
  end

  // Taps of frame mPackets, including the bytes ahead of /T/
  logic tap_valid;
  logic tap_first;

  assign tap_valid = frame_q && (data_d || (end_d && ctrl_lane != 2'd0));
  assign tap_first = tap_valid && first_pending_q;

  always_comb begin
    for (int unsigned m = 0; m < NumMacs; m++) begin
      tap_current_o[m] = tap_current_q[m];
      if (tap_first && mac_q == 1'(m)) begin
        tap_current_o[m] = tap_id_q[m];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StIdle;
      lead_bad_q      <= 1'b0;
      frame_q         <= 1'b0;
      mac_q           <= 1'b0;
      first_pending_q <= 1'b0;
      tap_id_q        <= '0;
      tap_current_q   <= '0;
    end else begin
      state_q <= state_d;
      if (in_valid_q && start_word) begin
        lead_bad_q <= lead_bad;
      end
      if (start_d) begin
        frame_q         <= new_frame;
        mac_q           <= new_mac;
        first_pending_q <= delim_normal && (is_sfd || is_first);
        if (delim_normal && (is_sfd || is_first)) begin
          tap_id_q[new_mac] <= tap_id_q[new_mac] + 2'd1;
        end
      end
      if (end_d || error_d) begin
        frame_q <= 1'b0;
      end
      if (tap_first) begin
        first_pending_q <= 1'b0;
      end
      tap_current_q <= tap_current_o;
    end
  end

  // Output records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_o        <= 1'b0;
      data_o         <= 1'b0;
      end_o          <= 1'b0;
      error_o        <= 1'b0;
      express_o      <= 1'b0;
      first_o        <= 1'b0;
      cont_o         <= 1'b0;
      verify_o       <= 1'b0;
      respond_o      <= 1'b0;
      frame_num_o    <= '0;
      frag_count_o   <= '0;
      count_valid_o  <= 1'b0;
      tap_id_o       <= '0;
      word_o         <= '0;
      end_bytes_o    <= '0;
      bad_preamble_o <= 1'b0;
      smd_error_o    <= 1'b0;
      code_error_o   <= 1'b0;
      started_o      <= 1'b0;
      refused_o      <= 1'b0;
      refused_term_o <= 1'b0;
      tap_o          <= '0;
    end else begin
      start_o        <= start_d;
      data_o         <= data_d;
      end_o          <= end_d;
      error_o        <= error_d;
      bad_preamble_o <= bad_preamble_d;
      smd_error_o    <= smd_error_d;
      code_error_o   <= code_error_d;
      started_o      <= started_d;
      refused_o      <= refused_d;
      refused_term_o <= refused_term_d;
      if (start_d) begin
        express_o     <= delim_normal && is_sfd;
        first_o       <= delim_normal && is_first;
        cont_o        <= delim_cont;
        verify_o      <= delim_normal && is_verify;
        respond_o     <= delim_normal && is_respond;
        frame_num_o   <= delim_cont ? smd_c_num : smd_s_num;
        frag_count_o  <= frag_count;
        count_valid_o <= count_valid;
        tap_id_o      <= tap_id_q[new_mac] + 2'd1;
      end
      if (data_d || end_d) begin
        word_o      <= in_data_q;
        end_bytes_o <= ctrl_lane;
      end
      for (int unsigned m = 0; m < NumMacs; m++) begin
        tap_o[m].valid <= tap_valid && mac_q == 1'(m);
        tap_o[m].first <= tap_first && mac_q == 1'(m);
        tap_o[m].abort <= 1'b0;
        if (tap_valid && mac_q == 1'(m)) begin
          tap_o[m].data <= in_data_q;
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic [3:0] record_kinds;

  assign record_kinds = {start_o, data_o, end_o, error_o};

  one_record_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(record_kinds));
  start_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_o |-> $onehot(
      {express_o, first_o, cont_o, verify_o, respond_o}
  ));
  record_on_enable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_kinds != '0 |-> $past(ce_i, 2));
  one_tap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(tap_o[0].valid && tap_o[1].valid));
  tap_first_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!tap_o[0].first || tap_o[0].valid) && (!tap_o[1].first || tap_o[1].valid));
  record_gap_after_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_o |=> record_kinds == '0);
  refused_alone_or_cut_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refused_o |-> !start_o && !data_o && !end_o &&
      (!error_o || (code_error_o && !bad_preamble_o && !smd_error_o)));
  refused_on_enable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refused_o |-> $past(ce_i, 2));
`endif

endmodule
