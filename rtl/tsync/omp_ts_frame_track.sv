// Frame tracker of the time synchronization taps
//
// We register every transferred word and follow the framing. An express frame
// starts with /S/ in lane 0, six preamble bytes and the SFD, so its first data
// byte is lane 0 of the next word, and an mPacket with any other delimiter is
// skipped whole. A frame ends at its first control character other than /E/,
// cleanly only if that is /T/ with no /E/ ahead of it. The header is matched
// against a gPTP frame of the core's domain as it passes.
module omp_ts_frame_track
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter type xgmii_t = omp_xgmii_t,
    parameter int unsigned IndexWidth = 15
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic   [           7:0] domain_i,
    input  xgmii_t                  xgmii_i,
    input  logic                    ce_i,
    // The next word transferred carries the first data byte
    output logic                    first_next_o,
    // Words of a frame, the cycle after their transfer
    output logic                    word_valid_o,
    output logic                    word_end_o,
    output logic   [IndexWidth-1:0] word_index_o,
    output logic   [          31:0] word_data_o,
    output logic   [           2:0] word_bytes_o,
    // Header of the current frame, complete from word 4 on
    output logic                    frame_gptp_o,
    output logic   [           3:0] frame_type_o,
    // Summary, the cycle after the last word
    output logic                    end_o,
    output logic                    end_clean_o,
    output logic   [IndexWidth+1:0] end_length_o
);

  localparam int unsigned Lanes = 4;
  localparam logic [7:0] PreambleByte = 8'h55;
  localparam logic [IndexWidth-1:0] IndexMax = '1;

  typedef enum logic [1:0] {
    StIdle,
    StPreamble,
    StFrame,
    StSkip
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
  logic [     31:0]      word_be;
  logic [Lanes-1:0]      stop;
  logic [Lanes-1:0]      error;
  logic [Lanes-1:0]      term;
  logic                  any_stop;
  logic [      1:0]      stop_lane;
  logic                  stop_term;
  logic                  error_ahead;
  logic                  start_word;
  logic                  lead_ok;
  logic                  sfd_ok;

  always_comb begin
    for (int unsigned n = 0; n < Lanes; n++) begin
      lane[n]  = in_data_q[8*n+:8];
      stop[n]  = in_ctrl_q[n] && lane[n] != XgmiiError;
      error[n] = in_ctrl_q[n] && lane[n] == XgmiiError;
      term[n]  = lane[n] == XgmiiTerminate;
    end
    word_be   = {lane[0], lane[1], lane[2], lane[3]};

    any_stop  = stop != '0;
    stop_lane = 2'd0;
    stop_term = term[0];
    for (int n = Lanes - 1; n >= 0; n--) begin
      if (stop[n]) begin
        stop_lane = 2'(n);
        stop_term = term[n];
      end
    end

    error_ahead = 1'b0;
    for (int unsigned n = 0; n < Lanes; n++) begin
      if (error[n] && (!any_stop || 2'(n) < stop_lane)) begin
        error_ahead = 1'b1;
      end
    end

    start_word = in_ctrl_q[0] && lane[0] == XgmiiStart;
    lead_ok = in_ctrl_q[3:1] == '0 && lane[1] == PreambleByte && lane[2] == PreambleByte &&
        lane[3] == PreambleByte;
    sfd_ok = in_ctrl_q == '0 && lane[0] == PreambleByte && lane[1] == PreambleByte &&
        lane[2] == PreambleByte && lane[3] == Sfd;
  end

  // Framing
  state_e                  state_q;
  state_e                  state_d;
  logic   [IndexWidth-1:0] index_q;
  logic   [IndexWidth-1:0] index_d;
  logic                    error_q;
  logic                    error_d;
  logic                    await_q;
  logic                    await_d;
  logic                    sfd_accept;
  logic                    word_valid;
  logic                    word_end;

  always_comb begin
    state_d    = state_q;
    index_d    = index_q;
    error_d    = error_q;
    await_d    = await_q;
    sfd_accept = 1'b0;
    word_valid = 1'b0;
    word_end   = 1'b0;

    if (in_valid_q && state_q == StFrame) begin
      word_valid = 1'b1;
      await_d    = 1'b0;
      error_d    = error_q || error_ahead;
      if (any_stop) begin
        word_end = 1'b1;
        state_d  = StIdle;
      end else if (index_q != IndexMax) begin
        index_d = index_q + 1'b1;
      end
    end

    // A start word ends whatever was open, so a frame cut by it ends unclean
    if (in_valid_q && start_word) begin
      if (lead_ok) begin
        state_d = StPreamble;
      end else if (stop[3:1] != '0) begin
        state_d = StIdle;
      end else begin
        state_d = StSkip;
      end
    end else if (in_valid_q) begin
      case (state_q)
        StPreamble: begin
          if (in_ctrl_q != '0) begin
            state_d = any_stop ? StIdle : StSkip;
          end else if (sfd_ok) begin
            state_d    = StFrame;
            index_d    = '0;
            error_d    = 1'b0;
            await_d    = 1'b1;
            sfd_accept = 1'b1;
          end else begin
            state_d = StSkip;
          end
        end

        StSkip: begin
          if (any_stop) begin
            state_d = StIdle;
          end
        end

        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      index_q <= '0;
      error_q <= 1'b0;
      await_q <= 1'b0;
    end else begin
      state_q <= state_d;
      index_q <= index_d;
      error_q <= error_d;
      await_q <= await_d;
    end
  end

  assign first_next_o = sfd_accept || (await_q && !in_valid_q);
  assign word_valid_o = word_valid;
  assign word_end_o   = word_end;
  assign word_index_o = index_q;
  assign word_data_o  = in_data_q;
  assign word_bytes_o = word_end ? {1'b0, stop_lane} : 3'd4;

  // Header match. Word 4 must hold the domain byte in lane 2.
  logic       match_q;
  logic       gptp_q;
  logic [3:0] type_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= 1'b0;
      gptp_q  <= 1'b0;
      type_q  <= '0;
    end else if (word_valid) begin
      case (index_q)
        IndexWidth'(0): begin
          match_q <= word_be == PtpDestMac[47:16];
          gptp_q  <= 1'b0;
        end
        IndexWidth'(1): begin
          match_q <= match_q && word_be[31:16] == PtpDestMac[15:0];
        end
        IndexWidth'(3): begin
          match_q <= match_q && word_be[31:16] == PtpEtherType && word_be[15:12] == MajorSdoId &&
              word_be[3:0] == VersionPtp;
          type_q <= word_be[11:8];
        end
        IndexWidth'(4): begin
          gptp_q <= match_q && word_be[15:8] == domain_i && (!word_end || stop_lane == 2'd3);
        end
        default: ;
      endcase
    end
  end

  assign frame_gptp_o = gptp_q;
  assign frame_type_o = type_q;

  // Summary of the frame
  logic                  end_q;
  logic                  end_clean_q;
  logic [IndexWidth+1:0] end_length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q        <= 1'b0;
      end_clean_q  <= 1'b0;
      end_length_q <= '0;
    end else begin
      end_q <= word_end;
      if (word_end) begin
        end_clean_q  <= stop_term && !error_ahead && !error_q;
        end_length_q <= {index_q, stop_lane};
      end
    end
  end

  assign end_o        = end_q;
  assign end_clean_o  = end_clean_q;
  assign end_length_o = end_length_q;

`ifndef SYNTHESIS
  word_on_enable_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) word_valid_o |-> $past(ce_i));
  first_word_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      first_next_o && ce_i |=> word_valid_o && word_index_o == '0);
  end_bytes_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) word_end_o |-> word_bytes_o < 3'd4);
  end_after_word_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) end_o |-> $past(word_end_o));
  end_gap_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) end_o |-> !word_end_o);
`endif

endmodule
