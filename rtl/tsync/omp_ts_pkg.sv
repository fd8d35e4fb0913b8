// Shared sizes, formats and interface types of the time synchronization core
package omp_ts_pkg;
  import omp_pkg::*;

  // Fixed limits
  localparam int unsigned MaxPorts = 8;
  localparam int unsigned PortWidth = 3;
  localparam int unsigned MaxWindow = 8;
  localparam int unsigned StepCountWidth = 8;

  // Sizes of one instance. tick_cycles is the interval tick, 2^-16 s of the
  // nominal clock rounded to whole cycles.
  typedef struct packed {
    int unsigned num_ports;
    int unsigned window_depth;
    int unsigned tick_cycles;
    int unsigned clock_period_ps;
  } omp_ts_cfg_t;

  localparam omp_ts_cfg_t OmpTsDefaultCfg = '{
      num_ports: 4,
      window_depth: 8,
      tick_cycles: 8134,
      clock_period_ps: 1876
  };

  // Arithmetic requesters: one peer delay unit per port, one Sync unit place
  // per port for its Master Follow_Up, one for the Slave port, one for the servo
  function automatic int unsigned num_requesters(int unsigned num_ports);
    return 2 * num_ports + 2;
  endfunction

  function automatic int unsigned req_pdelay(int unsigned port);
    return port;
  endfunction

  function automatic int unsigned req_master(int unsigned num_ports, int unsigned port);
    return num_ports + port;
  endfunction

  function automatic int unsigned req_slave(int unsigned num_ports);
    return 2 * num_ports;
  endfunction

  function automatic int unsigned req_servo(int unsigned num_ports);
    return 2 * num_ports + 1;
  endfunction

  // Clock time: seconds, nanoseconds below 10^9 and 2^-32 ns
  localparam int unsigned SecWidth = 48;
  localparam int unsigned NsWidth = 30;
  localparam int unsigned FracWidth = 32;
  localparam int unsigned StampFracWidth = 16;

  typedef struct packed {
    logic [SecWidth-1:0]  sec;
    logic [NsWidth-1:0]   ns;
    logic [FracWidth-1:0] frac;
  } omp_ts_clock_t;

  // Timestamp: the same with 2^-16 ns
  typedef struct packed {
    logic [SecWidth-1:0]       sec;
    logic [NsWidth-1:0]        ns;
    logic [StampFracWidth-1:0] frac;
  } omp_ts_stamp_t;

  // Increment per cycle: 4 bits of ns and 32 bits of 2^-32 ns
  localparam int unsigned IncWidth = 36;
  typedef logic [IncWidth-1:0] omp_ts_inc_t;

  // Phase of an XGMII word: 2 bits of ns and 16 bits of 2^-16 ns
  localparam int unsigned PhaseWidth = 18;
  typedef logic [PhaseWidth-1:0] omp_ts_phase_t;

  // Rate offset from 1 in units of 2^-41, as cumulativeScaledRateOffset
  localparam int unsigned RateWidth = 40;
  typedef logic signed [RateWidth-1:0] omp_ts_rate_t;

  // Time interval in units of 2^-16 ns, as correctionField
  typedef logic signed [63:0] omp_ts_interval_t;

  // Latency registers: ns with 16 fraction bits
  typedef logic [31:0] omp_ts_latency_t;

  // Both clocks at the edge that ends the current cycle, with the step count
  // of the synchronized clock
  typedef struct packed {
    omp_ts_stamp_t             local_time;
    omp_ts_stamp_t             sync_time;
    logic [StepCountWidth-1:0] steps;
  } omp_ts_now_t;

  // Host or servo step of the synchronized clock. A set loads value; a step
  // adds value, or takes it off when negative is set.
  typedef struct packed {
    logic          valid;
    logic          set;
    logic          negative;
    omp_ts_stamp_t value;
  } omp_ts_step_t;

  // A step's kind, decoded a cycle ahead of the accumulator
  typedef struct packed {
    logic set;
    logic add;
    logic negative;
  } omp_ts_step_mode_t;

  function automatic omp_ts_step_mode_t step_mode(logic valid, logic set, logic negative);
    return '{set: valid && set, add: valid && !set, negative: valid && !set && negative};
  endfunction

  // New rate of the synchronized clock: y and the increment it gives
  typedef struct packed {
    logic         valid;
    omp_ts_rate_t rate;
    omp_ts_inc_t  sync_inc;
  } omp_ts_rate_load_t;

  // Host write of the local increment
  typedef struct packed {
    logic        valid;
    omp_ts_inc_t inc;
  } omp_ts_inc_load_t;

  // Clock unit state read back by the registers and the servo
  typedef struct packed {
    omp_ts_inc_t               local_inc;
    omp_ts_inc_t               sync_inc;
    omp_ts_rate_t              rate;
    logic [StepCountWidth-1:0] steps;
  } omp_ts_clock_info_t;

  // Host trim of the synchronized clock's rate in grandmaster mode
  typedef struct packed {
    logic         valid;
    omp_ts_rate_t rate;
  } omp_ts_trim_t;

  // Port roles and mode
  typedef enum logic [1:0] {
    RoleDisabled = 2'd0,
    RoleMaster   = 2'd1,
    RoleSlave    = 2'd2,
    RolePassive  = 2'd3
  } omp_ts_role_e;

  // gPTP message types handled by the core
  typedef enum logic [3:0] {
    MsgSync               = 4'h0,
    MsgPdelayReq          = 4'h2,
    MsgPdelayResp         = 4'h3,
    MsgFollowUp           = 4'h8,
    MsgPdelayRespFollowUp = 4'hA,
    MsgAnnounce           = 4'hB,
    MsgSignaling          = 4'hC,
    MsgManagement         = 4'hD
  } omp_ts_msg_e;

  // Frame constants
  localparam logic [47:0] PtpDestMac = 48'h0180_C200_000E;
  localparam logic [15:0] PtpEtherType = 16'h88F7;
  localparam logic [3:0] MajorSdoId = 4'h1;
  localparam logic [3:0] VersionPtp = 4'h2;
  localparam logic [3:0] MinorVersionPtp = 4'h1;
  localparam int unsigned EthHeaderBytes = 14;
  localparam int unsigned PtpHeaderBytes = 34;

  // messageLength of each type, PTP header and body
  localparam int unsigned LenSync = 44;
  localparam int unsigned LenFollowUp = 76;
  localparam int unsigned LenPdelay = 54;

  // Port identity: clockIdentity and portNumber
  typedef struct packed {
    logic [63:0] clock_id;
    logic [15:0] port_num;
  } omp_ts_port_id_t;

  // PTP timestamp field of a message body
  typedef struct packed {
    logic [47:0] sec;
    logic [31:0] ns;
  } omp_ts_field_t;

  // Follow_Up information TLV fields after the rate offset, passed on as
  // received by a bridge
  typedef struct packed {
    logic [15:0] gm_time_base;
    logic [95:0] last_gm_phase_change;
    logic [31:0] last_gm_freq_change;
  } omp_ts_tlv_rest_t;

  // Received message record, released for one cycle after a good FCS
  typedef struct packed {
    logic                      valid;
    omp_ts_msg_e               kind;
    logic                      two_step;
    logic [15:0]               seq_id;
    omp_ts_port_id_t           source;
    omp_ts_interval_t          correction;
    logic signed [7:0]         log_interval;
    omp_ts_field_t             body_time;
    omp_ts_port_id_t           requesting;
    logic                      tlv_valid;
    logic signed [31:0]        rate_offset;
    omp_ts_tlv_rest_t          tlv_rest;
    omp_ts_stamp_t             ingress_local;
    omp_ts_stamp_t             ingress_sync;
    logic [StepCountWidth-1:0] ingress_steps;
  } omp_ts_rx_msg_t;

  // Receive tap events, one-cycle pulses
  typedef struct packed {
    logic fcs_error;
    logic short_frame;
    logic unknown_type;
    logic rx_sync;
    logic rx_follow_up;
    logic rx_pdelay_req;
    logic rx_pdelay_resp;
    logic rx_pdelay_resp_fu;
  } omp_ts_rx_evt_t;

  // Egress slots of a port, one per event message that the core sends
  localparam int unsigned NumSlots = 3;
  localparam int unsigned SlotSync = 0;
  localparam int unsigned SlotPdelayReq = 1;
  localparam int unsigned SlotPdelayResp = 2;

  typedef struct packed {
    logic        valid;
    logic [15:0] seq_id;
  } omp_ts_slot_t;

  // Egress timestamp returned to an open slot, one cycle
  typedef struct packed {
    logic                      valid;
    omp_ts_stamp_t             local_time;
    omp_ts_stamp_t             sync_time;
    logic [StepCountWidth-1:0] steps;
  } omp_ts_egress_t;

  // Transmit tap events
  typedef struct packed {
    logic stamped;
    logic unmatched;
  } omp_ts_tx_evt_t;

  // Message request to a port's frame builder, held until ack or withdrawn
  // by a change of the port's role or speed. The builder
  // adds the addresses, domain, clock identity and port number, the
  // requester everything else, logMessageInterval included.
  localparam int unsigned NumMsgSrc = 3;
  localparam int unsigned SrcResponder = 0;
  localparam int unsigned SrcSync = 1;
  localparam int unsigned SrcInitiator = 2;

  typedef struct packed {
    logic               valid;
    omp_ts_msg_e        kind;
    logic [15:0]        seq_id;
    omp_ts_interval_t   correction;
    logic signed [7:0]  log_interval;
    omp_ts_field_t      body_time;
    omp_ts_port_id_t    requesting;
    logic signed [31:0] rate_offset;
    omp_ts_tlv_rest_t   tlv_rest;
  } omp_ts_msg_req_t;

  typedef struct packed {logic [NumMsgSrc-1:0] ack;} omp_ts_msg_ack_t;

  typedef struct packed {
    logic sent_sync;
    logic sent_follow_up;
    logic sent_pdelay_req;
    logic sent_pdelay_resp;
    logic sent_pdelay_resp_fu;
  } omp_ts_tx_msg_evt_t;

  // Arithmetic job, held by its requester until the answer. Times go in as
  // timestamps and intervals as 2^-16 ns; rates are offsets in 2^-41.
  typedef enum logic [2:0] {
    JobRateRatio   = 3'd0,
    JobLinkDelay   = 3'd1,
    JobSyncReceipt = 3'd2,
    JobFollowUp    = 3'd3,
    JobServo       = 3'd4,
    JobIncrement   = 3'd5
  } omp_ts_job_e;

  // Jobs served first, in arrival order among themselves
  function automatic logic job_urgent(omp_ts_job_e kind);
    return kind == JobSyncReceipt || kind == JobFollowUp;
  endfunction

  localparam int unsigned NumJobValues = 4;

  typedef struct packed {
    logic                                valid;
    omp_ts_job_e                         kind;
    omp_ts_stamp_t [3:0]                 stamp;
    omp_ts_interval_t [NumJobValues-1:0] value;
  } omp_ts_job_req_t;

  // Answer for one cycle. error says a result or an operand was out of the
  // range the job type gives.
  typedef struct packed {
    logic                                valid;
    logic                                error;
    omp_ts_interval_t [NumJobValues-1:0] value;
    omp_ts_stamp_t                       stamp;
  } omp_ts_job_rsp_t;

  // Global settings
  typedef struct packed {
    logic               grandmaster;
    logic [7:0]         domain;
    logic [TcWidth-1:0] ptp_tc;
    logic [63:0]        clock_id;
    logic signed [7:0]  log_sync_interval;
    logic [3:0]         window;
    logic [3:0]         allowed_lost;
    logic [7:0]         egress_timeout;
    logic [31:0]        delay_thresh;
    logic [31:0]        rate_bound;
  } omp_ts_ctrl_t;

  // Port settings
  typedef struct packed {
    omp_ts_role_e      role;
    omp_speed_e        speed;
    logic [47:0]       mac;
    omp_ts_latency_t   rx_latency;
    omp_ts_latency_t   tx_latency;
    logic signed [7:0] log_pdelay_interval;
  } omp_ts_port_ctrl_t;

  // Peer delay results of a port
  typedef struct packed {
    logic               as_capable;
    logic               nrr_valid;
    logic signed [31:0] nrr;
    logic               delay_valid;
    logic signed [39:0] mean_link_delay;
    logic [15:0]        lost_count;
  } omp_ts_pdelay_info_t;

  // Peer delay events, one-cycle pulses
  typedef struct packed {
    logic no_match;
    logic lost;
    logic multiple;
    logic delay_high;
    logic nrr_range;
    logic egress_timeout;
    logic bad_correction;
    logic as_capable_change;
    logic exchange_done;
  } omp_ts_pd_evt_t;

  // Servo and Sync settings. Gains give y in 2^-41 per 2^-16 ns of offset
  // (or of offset sum), times 2^-16. Thresholds in 2^-16 ns, the step
  // threshold in ns.
  typedef struct packed {
    logic [31:0] kp;
    logic [31:0] ki;
    logic [31:0] step_thresh;
    logic [31:0] lock_thresh;
    logic [31:0] unlock_thresh;
    logic [7:0]  sync_timeout;
  } omp_ts_servo_ctrl_t;

  // Servo settings at reset, for the default sync interval of 2^-3 s. The
  // gains and the step threshold scale with the interval.
  localparam logic [31:0] ServoKpDefault = 32'd13_194;
  localparam logic [31:0] ServoKiDefault = 32'd5_278;
  localparam logic [31:0] StepThreshDefault = 32'd250_000;
  localparam logic [31:0] LockThreshDefault = 32'd65_536;
  localparam logic [31:0] UnlockThreshDefault = 32'd262_144;
  localparam logic [7:0] SyncTimeoutDefault = 8'd3;

  // Result of a Slave Sync and Follow_Up pair, one cycle. offset is the
  // synchronized time less the grandmaster time at the Sync's ingress; far
  // says it was out of the arithmetic's range, and only gm_time holds.
  typedef struct packed {
    logic                      valid;
    logic                      far;
    omp_ts_interval_t          offset;
    omp_ts_rate_t              rate_ratio;
    omp_ts_stamp_t             gm_time;
    omp_ts_stamp_t             ingress_sync;
    logic [StepCountWidth-1:0] steps;
  } omp_ts_sync_result_t;

  // Sync unit state
  typedef struct packed {
    logic                 holdover;
    logic                 slave_valid;
    logic [PortWidth-1:0] slave_port;
    omp_ts_rate_t         rate_ratio;
  } omp_ts_sync_info_t;

  // Sync unit events of a port, one-cycle pulses
  typedef struct packed {
    logic fu_no_match;
    logic fu_timeout;
    logic sync_timeout;
    logic egress_timeout;
    logic job_error;
  } omp_ts_sync_evt_t;

  // Servo state and events
  typedef struct packed {
    logic             locked;
    logic             holdover;
    omp_ts_interval_t offset;
  } omp_ts_servo_info_t;

  typedef struct packed {
    logic stepped;
    logic stale;
    logic lock_change;
    logic holdover_change;
  } omp_ts_servo_evt_t;

  // First Sync sequenceId of a Master port after a reset
  localparam logic [15:0] SyncSeqStart = 16'hFFF8;

  // Cycles from the transfer of the word with /T/ to the release of a
  // received record, and to the return of an egress timestamp. Both exact.
  localparam int unsigned RxReleaseCycles = 8;
  localparam int unsigned TxStampCycles = 8;

  // First Pdelay_Req sequenceId after a reset, close to the wrap so that
  // every run crosses it early
  localparam logic [15:0] PdelaySeqStart = 16'hFFF8;

  // Largest valid log interval and smallest
  localparam int LogIntervalMin = -16;
  localparam int LogIntervalMax = 3;

  // Interval ticks in a second, as a power of two. An interval of log L
  // lasts 2^(TickLog + L) ticks.
  localparam int unsigned TickLog = 16;

  function automatic logic log_interval_legal(logic signed [7:0] value);
    return int'(value) >= LogIntervalMin && int'(value) <= LogIntervalMax;
  endfunction

  // neighborRateRatio bound, 2^-12 (244 ppm) in 2^-41. Two oscillators at
  // +100 and -100 ppm are already 200.02 ppm apart, so a bound of exactly
  // 200 ppm would refuse the very links it is meant for.
  localparam logic [31:0] NrrBound = 32'd536_870_912;

endpackage
