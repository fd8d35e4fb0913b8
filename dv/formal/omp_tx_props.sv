// Gate and express wait properties at the transmit interface
//
// We follow the words taken from xgmii_tx_o, name the class of every frame
// from its start code and the start commands of selection, and check that no
// frame byte is taken while its wire gate is low, and that an express start
// reaches the wire within the express wait allowance counted in clock
// enables. Under FORMAL the properties are single expressions, otherwise they
// are concurrent SVA for the simulator.
module omp_tx_props
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg,
    parameter type xgmii_t = omp_xgmii_t,
    parameter int unsigned ChannelFirstWordCycles = 3,
    parameter bit CheckGate = 1'b1,
    parameter bit CheckWait = 1'b1,
    parameter bit CheckSteps = 1'b0
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input omp_sel_cmd_t                  cmd_i,
    input logic                          preempt_active_i,
    input logic         [           1:0] add_frag_size_i,
    input logic                          express_chan_valid_i,
    input logic                          tx_ce_i,
    input xgmii_t                        xgmii_i,
    input logic         [NumClasses-1:0] wire_gates_i,
    input omp_time_t                     ptp_time_i
);

  localparam int unsigned WaitBytesMax = ExpressWaitBaseBytes + 3 * ExpressWaitStepBytes +
      GuardSlackBytes;
  localparam int unsigned WaitWidth = $clog2(WaitBytesMax / 4 + 2);
  localparam int unsigned SinceWidth = 4;
  localparam int unsigned CloseWindow = 12;

  typedef enum logic [1:0] {
    WireIdle,
    WirePreamble,
    WireFrame
  } wire_phase_e;

  typedef enum logic [1:0] {
    CodeNone,
    CodeSfd,
    CodeSmd,
    CodeVerify
  } start_code_e;

  // Classes of the latest start commands
  logic [TcWidth-1:0] express_tc_q;
  logic [TcWidth-1:0] preempt_tc_q;
  logic               last_preempt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      express_tc_q   <= '0;
      preempt_tc_q   <= '0;
      last_preempt_q <= 1'b0;
    end else begin
      if (cmd_i.emac_start) begin
        express_tc_q   <= cmd_i.emac_tc;
        last_preempt_q <= 1'b0;
      end
      if (cmd_i.pmac_start || cmd_i.pmac_resume) begin
        preempt_tc_q   <= cmd_i.pmac_tc;
        last_preempt_q <= 1'b1;
      end
    end
  end

  // Word taken by the PCS
  logic              start_word;
  logic              data_lanes;
  logic              end_word;
  logic        [7:0] lane2;
  logic        [7:0] lane3;
  start_code_e       start_code;

  assign start_word = xgmii_i.ctrl[0] && xgmii_i.data[7:0] == XgmiiStart;
  assign data_lanes = xgmii_i.ctrl != 4'hF;
  assign end_word   = xgmii_i.ctrl != 4'h0;
  assign lane2      = xgmii_i.data[23:16];
  assign lane3      = xgmii_i.data[31:24];

  // SMD-S and the frag counts share their codes, so SMD-C is told by lane 2
  always_comb begin
    start_code = CodeNone;
    if (xgmii_i.ctrl == 4'h0) begin
      if (lane2 == SmdC[0] || lane2 == SmdC[1] || lane2 == SmdC[2] || lane2 == SmdC[3]) begin
        start_code = CodeSmd;
      end else if (lane2 == 8'h55) begin
        if (lane3 == Sfd) begin
          start_code = CodeSfd;
        end else if (lane3 == SmdS[0] || lane3 == SmdS[1] || lane3 == SmdS[2] ||
                     lane3 == SmdS[3]) begin
          start_code = CodeSmd;
        end else if (lane3 == SmdV || lane3 == SmdR) begin
          start_code = CodeVerify;
        end
      end
    end
  end

  // Frame on the wire and its class
  wire_phase_e               phase_q;
  logic                      classed_q;
  logic        [TcWidth-1:0] class_q;
  logic                      express_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q         <= WireIdle;
      classed_q       <= 1'b0;
      class_q         <= '0;
      express_frame_q <= 1'b0;
    end else if (tx_ce_i) begin
      case (phase_q)
        WireIdle: begin
          if (start_word) begin
            phase_q <= WirePreamble;
          end
        end
        WirePreamble: begin
          phase_q         <= WireFrame;
          classed_q       <= start_code == CodeSfd || start_code == CodeSmd;
          express_frame_q <= start_code == CodeSfd && (preempt_active_i || !last_preempt_q);
          if (start_code == CodeSmd || (start_code == CodeSfd && !preempt_active_i &&
                                        last_preempt_q)) begin
            class_q <= preempt_tc_q;
          end else begin
            class_q <= express_tc_q;
          end
        end
        WireFrame: begin
          if (end_word) begin
            phase_q <= WireIdle;
          end
        end
        default: phase_q <= WireIdle;
      endcase
    end
  end

  logic frame_byte;
  logic gate_violation;

  assign frame_byte = tx_ce_i && phase_q == WireFrame && classed_q && data_lanes;
  assign gate_violation = frame_byte && !wire_gates_i[class_q];

  // Time steps. A frame on the wire at a step of ptp_time, or one whose start
  // was decided before the step could be seen, may meet its closed gate. The
  // start word of the latter comes at most 4 + W cycles after the first cycle
  // with the new time (W is 120 cycles at 1 Gb/s). So such frames, and every
  // frame that starts within StepExcuseCycles of an uneven time sample, are
  // left to the testbench, which knows the speed and the exact rule.
  localparam int unsigned StepExcuseCycles = 125;
  localparam int unsigned SinceStepWidth = 8;

  logic                      uneven_time;
  logic [SinceStepWidth-1:0] since_step_q;
  logic                      step_excused_q;

`ifndef FORMAL
  if (CheckSteps) begin : g_steps
    omp_time_t last_time_q;
    logic      time_seen_q;
    longint    time_delta;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        time_seen_q <= 1'b0;
      end else begin
        time_seen_q <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      last_time_q <= ptp_time_i;
    end

    assign time_delta = (longint'(ptp_time_i.sec) - longint'(last_time_q.sec)) * NsPerSecond +
        longint'(ptp_time_i.ns) - longint'(last_time_q.ns);
    assign uneven_time = time_seen_q && time_delta != 1 && time_delta != 2;
  end else begin : g_no_steps
    assign uneven_time = 1'b0;
  end
`else
  assign uneven_time = 1'b0;
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_step_q   <= '1;
      step_excused_q <= 1'b0;
    end else begin
      if (uneven_time) begin
        since_step_q <= '0;
      end else if (since_step_q != '1) begin
        since_step_q <= since_step_q + 1'b1;
      end
      if (tx_ce_i && phase_q == WireIdle && start_word) begin
        step_excused_q <= uneven_time || since_step_q <= SinceStepWidth'(StepExcuseCycles);
      end else if (uneven_time && phase_q != WireIdle) begin
        step_excused_q <= 1'b1;
      end
    end
  end

  // Express wait. The count runs over the clock enables after the command.
  // The express start word is the first start word taken after the command
  // whose preamble word carries the SFD, and it may be taken on the last
  // enable that the allowance gives. A wait is excused when the express
  // channel is silent past its first-word latency, because the queue side
  // then holds the start back.
  logic                 waiting_q;
  logic                 candidate_q;
  logic                 offered_q;
  logic                 excused_q;
  logic [WaitWidth-1:0] wait_ce_q;
  logic [WaitWidth-1:0] wait_limit;
  logic [          2:0] age_q;
  logic                 express_start;
  logic                 wait_overrun;

  assign wait_limit = WaitWidth'((express_wait_bytes(
      CFG.min_frame_bytes, CFG.frag_step_bytes, 32'(add_frag_size_i)
  ) + GuardSlackBytes) / 4);
  assign express_start = waiting_q && candidate_q && tx_ce_i && start_code == CodeSfd;
  assign wait_overrun = waiting_q && !excused_q && !candidate_q && tx_ce_i &&
      wait_ce_q >= wait_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q   <= 1'b0;
      candidate_q <= 1'b0;
      offered_q   <= 1'b0;
      excused_q   <= 1'b0;
      wait_ce_q   <= '0;
      age_q       <= '0;
    end else if (cmd_i.emac_start) begin
      waiting_q   <= 1'b1;
      candidate_q <= 1'b0;
      offered_q   <= 1'b0;
      excused_q   <= 1'b0;
      wait_ce_q   <= '0;
      age_q       <= 3'd1;
    end else if (waiting_q) begin
      if (age_q != 3'd7) begin
        age_q <= age_q + 3'd1;
      end
      if (express_chan_valid_i) begin
        offered_q <= 1'b1;
      end else if (!offered_q && age_q >= 3'(ChannelFirstWordCycles)) begin
        excused_q <= 1'b1;
      end
      if (tx_ce_i) begin
        if (wait_ce_q != '1) begin
          wait_ce_q <= wait_ce_q + 1'b1;
        end
        candidate_q <= start_word && !candidate_q;
        if (express_start) begin
          waiting_q <= 1'b0;
        end
      end
    end
  end

  // Frames ending just ahead of a gate close
  logic [NumClasses-1:0]                 gates_q;
  logic [NumClasses-1:0][SinceWidth-1:0] since_byte_q;
  logic [NumClasses-1:0]                 close_after_frame;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gates_q      <= '1;
      since_byte_q <= '1;
    end else begin
      gates_q <= wire_gates_i;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (frame_byte && class_q == TcWidth'(c)) begin
          since_byte_q[c] <= '0;
        end else if (since_byte_q[c] != '1) begin
          since_byte_q[c] <= since_byte_q[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_close
    assign close_after_frame[c] = gates_q[c] && !wire_gates_i[c] &&
        since_byte_q[c] < SinceWidth'(CloseWindow);
  end

  // Express start loaded while a preemptable fragment is on the wire, then cut
  logic during_fragment_q;
  logic cut_for_express_q;
  logic preempt_on_wire;

  assign preempt_on_wire = phase_q == WireFrame && classed_q && !express_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      during_fragment_q <= 1'b0;
      cut_for_express_q <= 1'b0;
    end else begin
      if (cmd_i.emac_start) begin
        during_fragment_q <= preempt_on_wire && preempt_active_i;
      end
      if (express_start && during_fragment_q) begin
        cut_for_express_q <= 1'b1;
      end
    end
  end

  logic resumed_after_cut;

  assign resumed_after_cut = cut_for_express_q && tx_ce_i && phase_q == WirePreamble &&
      start_code == CodeSmd && lane2 != 8'h55;

`ifdef FORMAL
  if (CheckGate) begin : g_gate_check
    gate_closed_a :
    assert property (@(posedge clk_i) !rst_ni || !gate_violation);
    start_code_known_a :
    assert property (@(posedge clk_i)
        !rst_ni || !(tx_ce_i && phase_q == WirePreamble && start_code == CodeNone));
  end
  if (CheckWait) begin : g_wait_check
    express_wait_a :
    assert property (@(posedge clk_i) !rst_ni || !wait_overrun);
    express_during_fragment_c :
    cover property (@(posedge clk_i) rst_ni && express_start && during_fragment_q);
  end
`else
  if (CheckGate) begin : g_gate_check
    gate_closed_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        frame_byte && !step_excused_q |-> wire_gates_i[class_q]);
  end
  start_code_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_ce_i && phase_q == WirePreamble |-> start_code != CodeNone);
  if (CheckWait) begin : g_wait_check
    express_wait_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        waiting_q && !excused_q && !candidate_q && tx_ce_i |-> wait_ce_q < wait_limit);
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_close_cover
    close_after_frame_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) close_after_frame[c]);
  end
  express_during_fragment_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) express_start && during_fragment_q);
  resumed_after_cut_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) resumed_after_cut);
`endif

endmodule
