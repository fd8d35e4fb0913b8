// Shared sizes, constants and interface types of the Omphacite-TSN port
package omp_pkg;

  // Fixed by the standards
  localparam int unsigned NumClasses = 8;
  localparam int unsigned TcWidth = 3;
  localparam int unsigned NumMacs = 2;
  localparam int unsigned MacExpress = 0;
  localparam int unsigned MacPreempt = 1;
  localparam int unsigned LenWidth = 11;
  localparam int unsigned SeqWidth = 16;
  localparam int unsigned NsPerSecond = 1_000_000_000;

  // Sizes of one instance
  typedef struct packed {
    int unsigned main_list_depth;
    int unsigned sub_list_count;
    int unsigned sub_list_depth;
    int unsigned event_queue_depth;
    int unsigned run_fifo_depth;
    int unsigned egress_lines;
    int unsigned descriptors;
    int unsigned ingress_lines;
    int unsigned max_frame_bytes;
    int unsigned min_frame_bytes;
    int unsigned frag_step_bytes;
    int unsigned num_streams;
    int unsigned num_recovery;
    int unsigned history_length;
    int unsigned num_seq_gen;
    int unsigned num_stream_gates;
    int unsigned stream_gate_depth;
    int unsigned cycles_per_ms;
    int unsigned clock_period_ps;
  } omp_cfg_t;

  localparam omp_cfg_t OmpDefaultCfg = '{
      main_list_depth: 512,
      sub_list_count: 16,
      sub_list_depth: 32,
      event_queue_depth: 1024,
      run_fifo_depth: 32,
      egress_lines: 4096,
      descriptors: 512,
      ingress_lines: 1024,
      max_frame_bytes: 1528,
      min_frame_bytes: 60,
      frag_step_bytes: 64,
      num_streams: 128,
      num_recovery: 64,
      history_length: 32,
      num_seq_gen: 64,
      num_stream_gates: 16,
      stream_gate_depth: 16,
      cycles_per_ms: 533_333,
      clock_period_ps: 1876
  };

  // Schedule limits
  localparam int unsigned MinIntervalNs = 32;
  localparam int unsigned ConfigChangeMarginNs = 20_000;
  localparam int unsigned MaxEgressLatencyNs = 2047;
  localparam int unsigned StepThresholdResetNs = 1000;

  // Cycles from a start decision registered in selection to the earliest
  // start word on xgmii_tx_o. The gate view handed to selection leads the
  // wire by exactly this many cycles.
  localparam int unsigned TxDecisionToWire = 2;

  // Cycles from a PTP sample at the gate list engine's input to its gate view.
  // The scheduler's apply pipeline has this depth, and a time-step restart
  // takes it into its reference.
  localparam int unsigned GclApplyDepth = 6;

  // Guard band. A frame of L bytes takes 8 + max(L, 60) + 4 bytes on the
  // wire; selection adds GuardSlackBytes for the worst start delay, and for an
  // express frame started while the preemptable MAC is mid-frame the longest
  // piece that cannot be cut, ExpressWaitBaseBytes + 64 x addFragSize.
  localparam int unsigned PreambleBytes = 8;
  localparam int unsigned MinFrameBytes = 60;
  localparam int unsigned FcsBytes = 4;
  localparam int unsigned GuardSlackBytes = 28;
  localparam int unsigned ExpressWaitBaseBytes = 160;
  localparam int unsigned ExpressWaitStepBytes = 64;

  // Express wait allowance in bytes. The uncut piece grows byte for byte with
  // the minimum frame and the fragment step, so a proof that shrinks them
  // shrinks the allowance alike. It is the figure above at the default sizes.
  function automatic int unsigned express_wait_bytes(
      int unsigned min_frame_bytes, int unsigned frag_step_bytes, int unsigned frag_size);
    return ExpressWaitBaseBytes - MinFrameBytes - ExpressWaitStepBytes + min_frame_bytes +
        frag_step_bytes * (frag_size + 1);
  endfunction

  // Config change calculator ports, the gate list engine first
  localparam int unsigned NumCcPorts = 2;

  // Link speed
  typedef enum logic [1:0] {
    Speed1G  = 2'd0,
    Speed2G5 = 2'd1,
    Speed10G = 2'd2
  } omp_speed_e;

  // PTP time: seconds and nanoseconds below 10^9
  typedef struct packed {
    logic [47:0] sec;
    logic [31:0] ns;
  } omp_time_t;

  // APB4 slave port
  typedef struct packed {
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [15:0] paddr;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
    logic [2:0]  pprot;
  } omp_apb_req_t;

  typedef struct packed {
    logic [31:0] prdata;
    logic        pready;
    logic        pslverr;
  } omp_apb_rsp_t;

  // Fabric to port. Byte n of a word is data[8n+7:8n], first on the wire.
  // bytes counts the valid bytes (1 to 4) of the last word. Metadata is valid
  // with first. len excludes the FCS.
  typedef struct packed {
    logic                valid;
    logic [31:0]         data;
    logic [2:0]          bytes;
    logic                first;
    logic                last;
    logic                error;
    logic [TcWidth-1:0]  tc;
    logic                ct_eligible;
    logic                len_valid;
    logic [LenWidth-1:0] len;
    logic                seq_gen_valid;
    logic [5:0]          seq_gen_idx;
  } omp_fab_tx_req_t;

  typedef struct packed {
    logic                  ready;
    logic [NumClasses-1:0] room;
  } omp_fab_tx_rsp_t;

  // Port to fabric, same framing
  typedef struct packed {
    logic                valid;
    logic [31:0]         data;
    logic [2:0]          bytes;
    logic                first;
    logic                last;
    logic                error;
    logic                stream_valid;
    logic [6:0]          stream;
    logic [TcWidth-1:0]  prio;
    logic                seq_valid;
    logic [SeqWidth-1:0] seq;
    logic                preemptable;
  } omp_fab_rx_req_t;

  typedef struct packed {logic ready;} omp_fab_rx_rsp_t;

  // XGMII-style word, lane n is data[8n+7:8n] with control bit ctrl[n]
  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  ctrl;
  } omp_xgmii_t;

  localparam logic [7:0] XgmiiIdle = 8'h07;
  localparam logic [7:0] XgmiiStart = 8'hFB;
  localparam logic [7:0] XgmiiTerminate = 8'hFD;
  localparam logic [7:0] XgmiiError = 8'hFE;
  localparam omp_xgmii_t XgmiiIdleWord = '{data: {4{XgmiiIdle}}, ctrl: 4'hF};

  // Start delimiters of IEEE 802.3 clause 99
  localparam logic [7:0] Sfd = 8'hD5;
  localparam logic [7:0] SmdV = 8'h07;
  localparam logic [7:0] SmdR = 8'h19;
  localparam logic [7:0] SmdS[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
  localparam logic [7:0] SmdC[4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
  localparam logic [7:0] FragCount[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};

  // Queue head offered to selection, one per class
  typedef struct packed {
    logic                valid;
    logic [LenWidth-1:0] len;
    logic                cut_through;
  } omp_head_t;

  // Start of a new frame on one MAC's read channel
  typedef struct packed {
    logic               valid;
    logic [TcWidth-1:0] tc;
  } omp_start_t;

  // Read channel word, queue manager to MAC merge. len is valid with first:
  // the frame length without FCS, or for a cut-through frame the length its
  // guard band was worked out for.
  typedef struct packed {
    logic                valid;
    logic [31:0]         data;
    logic [2:0]          bytes;
    logic                first;
    logic                last;
    logic                error;
    logic [TcWidth-1:0]  tc;
    logic [LenWidth-1:0] len;
  } omp_chan_t;

  // Read channel control, MAC merge to queue manager. take pops the word on
  // offer. flush discards the rest of the frame in progress, including words
  // not yet written by the fabric.
  typedef struct packed {
    logic take;
    logic flush;
  } omp_chan_ctl_t;

  // Budget meaning no gate close ahead
  localparam logic [15:0] BudgetNone = 16'hFFFF;

  // Selection to MAC merge
  typedef struct packed {
    logic               emac_start;
    logic [TcWidth-1:0] emac_tc;
    logic               pmac_start;
    logic               pmac_resume;
    logic [TcWidth-1:0] pmac_tc;
    logic [15:0]        pmac_budget;
    logic               pmac_abandon;
  } omp_sel_cmd_t;

  // MAC merge to selection
  typedef struct packed {
    logic                emac_free;
    logic                pmac_free;
    logic                pmac_suspended;
    logic [TcWidth-1:0]  pmac_tc;
    logic [LenWidth-1:0] pmac_remaining;
    logic                preempt_active;
  } omp_mm_stat_t;

  // Gate schedule as it will stand at the egress interface TxDecisionToWire
  // cycles on. open_ns is how long each gate stays open from then.
  typedef struct packed {
    logic [NumClasses-1:0]       open;
    logic [NumClasses-1:0][31:0] open_ns;
    logic                        hold;
    logic                        restarting;
    logic                        changed;
    logic                        restarted;
    logic [31:0]                 oper_cycle_time;
  } omp_gate_view_t;

  // Register access to a unit's tables. valid is held until ready, which is
  // high for one cycle with rdata.
  typedef struct packed {
    logic        valid;
    logic        write;
    logic [13:0] addr;
    logic [31:0] wdata;
  } omp_tbl_req_t;

  typedef struct packed {
    logic        ready;
    logic        error;
    logic [31:0] rdata;
  } omp_tbl_rsp_t;

  // Table windows of the register map, one request port each
  localparam int unsigned NumWindows = 6;
  localparam int unsigned WinGcl = 0;
  localparam int unsigned WinFrerGen = 1;
  localparam int unsigned WinFrerRcv = 2;
  localparam int unsigned WinCam = 3;
  localparam int unsigned WinFilter = 4;
  localparam int unsigned WinStreamGate = 5;

  // Egress queue manager
  typedef struct packed {
    logic                                enable;
    logic [NumClasses-1:0][11:0]         base;
    logic [NumClasses-1:0][12:0]         size;
    logic [NumClasses-1:0][LenWidth-1:0] max_sdu;
    logic [NumClasses-1:0]               ct_enable;
    logic [7:0]                          ct_threshold;
  } omp_eq_ctrl_t;

  typedef struct packed {
    logic [NumClasses-1:0] drop_sdu;
    logic [NumClasses-1:0] drop_room;
    logic [NumClasses-1:0] drop_error;
    logic                  ct_error;
  } omp_eq_evt_t;

  // Transmission selection
  typedef struct packed {
    omp_speed_e            speed;
    logic [NumClasses-1:0] preemptable;
    logic [1:0]            add_frag_size;
  } omp_sel_ctrl_t;

  typedef struct packed {logic abandon;} omp_sel_evt_t;

  // MAC merge
  typedef enum logic [2:0] {
    VerifyInitial   = 3'd1,
    VerifyVerifying = 3'd2,
    VerifySucceeded = 3'd3,
    VerifyFailed    = 3'd4,
    VerifyDisabled  = 3'd5
  } omp_verify_e;

  typedef struct packed {
    omp_speed_e speed;
    logic       preempt_enable;
    logic       verify_disable;
    logic [7:0] verify_time_ms;
    logic [1:0] add_frag_size;
  } omp_mm_ctrl_t;

  typedef struct packed {
    omp_verify_e verify_status;
    logic        preempt_active;
    logic [15:0] hold_advance_ns;
    logic [15:0] release_advance_ns;
  } omp_mm_info_t;

  typedef struct packed {
    logic                  tx_express;
    logic                  tx_preempt;
    logic                  tx_fragment;
    logic                  hold;
    logic                  underrun;
    logic                  verify_sent;
    logic [NumClasses-1:0] overrun;
  } omp_mm_evt_t;

  // Gate list engine
  typedef struct packed {
    logic                  gate_enable;
    logic [NumClasses-1:0] admin_gate_states;
    logic [9:0]            admin_list_len;
    logic [15:0][5:0]      admin_sub_len;
    omp_time_t             admin_base_time;
    logic [31:0]           admin_cycle_time;
    logic [31:0]           admin_cycle_ext;
    logic                  config_change;
    logic [10:0]           egress_latency;
    logic [31:0]           step_threshold;
  } omp_gcl_ctrl_t;

  typedef struct packed {
    logic [NumClasses-1:0] oper_gate_states;
    logic [9:0]            oper_list_len;
    logic [15:0][5:0]      oper_sub_len;
    omp_time_t             oper_base_time;
    logic [31:0]           oper_cycle_time;
    logic [31:0]           oper_cycle_ext;
    logic                  config_pending;
    omp_time_t             config_change_time;
    logic                  busy;
    logic                  restarting;
  } omp_gcl_info_t;

  typedef struct packed {
    logic config_changed;
    logic config_error;
    logic time_step;
  } omp_gcl_evt_t;

  // Config change calculator. A request gives the base and cycle time and a
  // reference time. For a config change the answer is the first cycle
  // boundary at or after the reference; for a restart it is the last one at
  // or before it.
  typedef struct packed {
    logic        valid;
    logic        restart;
    omp_time_t   base;
    logic [31:0] cycle;
    omp_time_t   ref_time;
  } omp_cc_req_t;

  typedef struct packed {
    logic      ready;
    logic      error;
    omp_time_t cct;
  } omp_cc_rsp_t;

  // Gate list entry as held in a bank
  typedef enum logic [1:0] {
    OpSetGates    = 2'd0,
    OpSetHold     = 2'd1,
    OpSetRelease  = 2'd2,
    OpCallSubList = 2'd3
  } omp_gcl_op_e;

  // Received frame words, MAC merge receive to the ingress buffer. The wire
  // cannot be stalled, so there is no ready. The FCS is removed and error
  // comes only with last.
  typedef struct packed {
    logic        valid;
    logic [31:0] data;
    logic [2:0]  bytes;
    logic        first;
    logic        last;
    logic        error;
  } omp_rx_word_t;

  // Received frame bytes ahead of the CRC hold-back, for the parser. abort
  // says the frame in progress was discarded.
  typedef struct packed {
    logic        valid;
    logic [31:0] data;
    logic        first;
    logic        abort;
  } omp_rx_tap_t;

  // Parsed header of one MAC context, valid for one cycle when complete
  typedef struct packed {
    logic                valid;
    logic [47:0]         da;
    logic                vlan_valid;
    logic [11:0]         vid;
    logic [2:0]          pcp;
    logic                rtag_valid;
    logic [SeqWidth-1:0] seq;
  } omp_hdr_t;

  // MAC merge receive events, one-cycle pulses
  typedef struct packed {
    logic rx_express;
    logic rx_preempt;
    logic rx_fragment;
    logic assembly_ok;
    logic assembly_error;
    logic smd_error;
    logic fcs_error;
    logic mcrc_error;
    logic short_fragment;
    logic oversize;
    logic code_error;
    logic bad_preamble;
  } omp_mmrx_evt_t;

  // Ingress buffer
  typedef struct packed {
    logic       express_cut_through;
    logic [7:0] cut_threshold;
  } omp_ib_ctrl_t;

  typedef struct packed {
    logic [NumMacs-1:0] drop_room;
    logic [NumMacs-1:0] to_fabric;
  } omp_ib_evt_t;

  // Flat schedule event, walker to scheduler. at is when the event takes
  // effect at the egress interface before the egress latency is taken off.
  typedef struct packed {
    omp_time_t             at;
    logic [NumClasses-1:0] gates;
    omp_gcl_op_e           op;
    logic                  first;
    logic                  cct;
  } omp_gcl_event_t;

  // Stream identification, stream filters, stream gates and FRER. The
  // widths of handles and indices are those of the fabric metadata.
  localparam int unsigned StreamWidth = 7;
  localparam int unsigned SeqGenWidth = 6;
  localparam int unsigned RecovWidth = 6;
  localparam int unsigned StreamGateWidth = 4;
  localparam int unsigned IpvWidth = 3;
  localparam int unsigned MacWidth = 1;

  // Fixed latencies of the decision pipeline, in cycles from a request to
  // its answer. A recovery decision waits one more cycle when a frame end
  // enters the recovery pipeline in the same cycle.
  localparam int unsigned CamLatency = 4;
  localparam int unsigned SgLookupLatency = 2;
  localparam int unsigned FrerDecideLatency = 2;

  // Cycles from the R-tag's last byte taken at xgmii_rx_i to the registered
  // pass or discard decision, at most
  localparam int unsigned DecisionBudget = 12;

  // Shortest stream gate interval. It covers the longest delay from a
  // frame's arrival to its gate lookup (about 170 ns at 1 Gb/s) and one
  // round of the gate updater, so two changes never fall between the two.
  localparam int unsigned SgMinIntervalNs = 1000;

  // Stream identification key and result. vlan_valid says the frame has a C-tag.
  typedef struct packed {
    logic        valid;
    logic [47:0] da;
    logic        vlan_valid;
    logic [11:0] vid;
  } omp_cam_key_t;

  typedef struct packed {
    logic                   valid;
    logic                   hit;
    logic [StreamWidth-1:0] handle;
  } omp_cam_res_t;

  // Stream gate lookup of a frame that arrived at arrival
  typedef struct packed {
    logic                       valid;
    logic [StreamGateWidth-1:0] gate;
    omp_time_t                  arrival;
  } omp_sg_lookup_t;

  typedef struct packed {
    logic                valid;
    logic                open;
    logic                ipv_valid;
    logic [IpvWidth-1:0] ipv;
  } omp_sg_result_t;

  typedef struct packed {
    logic config_changed;
    logic config_error;
  } omp_sg_evt_t;

  // Recovery decision of a frame, and the frame's end for a decision that
  // passed. A good end is checked again and committed only if it still
  // passes; a bad end is dropped.
  typedef struct packed {
    logic                  valid;
    logic [MacWidth-1:0]   mac;
    logic [RecovWidth-1:0] func;
    logic                  seq_valid;
    logic [SeqWidth-1:0]   seq;
  } omp_frer_req_t;

  typedef struct packed {
    logic                  valid;
    logic [MacWidth-1:0]   mac;
    logic                  good;
    logic [RecovWidth-1:0] func;
    logic                  seq_valid;
    logic [SeqWidth-1:0]   seq;
  } omp_frer_end_t;

  typedef struct packed {
    logic                valid;
    logic [MacWidth-1:0] mac;
    logic                pass;
  } omp_frer_rsp_t;

  // Classifier decision for the frame open on one MAC. A frame longer than
  // max_sdu bytes (without FCS) is discarded at its end; 0 is no limit.
  typedef struct packed {
    logic                   valid;
    logic                   pass;
    logic                   cut_through;
    logic [LenWidth-1:0]    max_sdu;
    logic                   stream_valid;
    logic [StreamWidth-1:0] stream;
    logic [TcWidth-1:0]     prio;
    logic                   seq_valid;
    logic [SeqWidth-1:0]    seq;
  } omp_ing_dec_t;

  // Ingress buffer to classifier, one per decision in order: the frame ended
  // without error, within max_sdu and admitted (good), or longer than max_sdu
  typedef struct packed {
    logic valid;
    logic good;
    logic oversize;
  } omp_ing_end_t;

  // Classifier to ingress buffer, one per good end of the preemptable MAC in
  // order: the stored frame goes to the fabric or is dropped
  typedef struct packed {
    logic valid;
    logic pass;
  } omp_ing_verdict_t;

  typedef struct packed {
    logic sg_config_changed;
    logic sg_config_error;
    logic stream_blocked;
  } omp_cls_evt_t;

endpackage
