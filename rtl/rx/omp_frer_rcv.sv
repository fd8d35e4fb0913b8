// IEEE 802.1CB sequence recovery functions with the vector recovery algorithm
//
// Every op (a decision, the repeated check at a good end, a sweeper visit or a
// software reset) takes the same two-stage pipeline. The read stage picks the
// function's state out of the flops and works out the distance to
// RecovSeqNum. The compute stage takes the state that the op before it wrote
// instead when both ops name the same function, then runs the algorithm and
// writes back, but only for a commit that passes, a sweeper visit or a reset.
// Ends go ahead of requests, which wait a cycle in a small queue, and the
// sweeper takes the slots left over. The discards a decision counts are held
// for a cycle and counted only when rsp_count_i comes with the answer, so a
// frame that its stream gate discards leaves no count.
module omp_frer_rcv
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  omp_frer_req_t req_i,
    output omp_frer_rsp_t rsp_o,
    input  logic          rsp_count_i,
    input  omp_frer_end_t end_i,
    output omp_frer_rsp_t commit_o,
    input  omp_tbl_req_t  tbl_req_i,
    output omp_tbl_rsp_t  tbl_rsp_o
);

  localparam int unsigned NumFunc = CFG.num_recovery;
  localparam int unsigned HistWidth = CFG.history_length;
  localparam int unsigned FuncWidth = (NumFunc > 1) ? $clog2(NumFunc) : 1;
  localparam int unsigned HistLenWidth = 6;
  localparam int unsigned TickWidth = 16;
  localparam int unsigned NumCounters = 7;
  localparam int unsigned SlotWidth = 3;
  localparam int unsigned MsWidth = (CFG.cycles_per_ms > 1) ? $clog2(CFG.cycles_per_ms) : 1;
  localparam int unsigned RoundsWidth = 2;
  localparam int unsigned ReqQueueDepth = 2;

  // Register window, word addresses
  localparam int unsigned RegWordWidth = 2;
  localparam int unsigned FuncFieldWidth = RecovWidth;
  localparam int unsigned CounterBase = 'h200;
  localparam int unsigned WindowWords = 'h400;
  localparam logic [RegWordWidth-1:0] RegCtrl = 2'd0;
  localparam logic [RegWordWidth-1:0] RegReset = 2'd1;
  localparam logic [RegWordWidth-1:0] RegState = 2'd2;
  localparam logic [RegWordWidth-1:0] RegHistory = 2'd3;
  localparam logic [SlotWidth-1:0] SlotUndecoded = 3'd7;

  // RCV_CTRL fields and reset values
  localparam logic [HistLenWidth-1:0] HistLenReset = 6'd32;
  localparam logic [SeqWidth-1:0] ResetSeqNum = '1;

  typedef enum logic [1:0] {
    OpDecide,
    OpCommit,
    OpSweep,
    OpReset
  } op_kind_e;

  typedef struct packed {
    logic                 valid;
    op_kind_e             kind;
    logic [MacWidth-1:0]  mac;
    logic [FuncWidth-1:0] func;
    logic                 seq_valid;
    logic [SeqWidth-1:0]  seq;
  } op_t;

  typedef struct packed {
    logic                 take_any;
    logic [SeqWidth-1:0]  recov_seq_num;
    logic [HistWidth-1:0] history;
    logic [TickWidth-1:0] remaining;
  } recovery_t;

  typedef struct packed {
    logic [HistLenWidth-1:0] history_length;
    logic                    take_no_sequence;
    logic [TickWidth-1:0]    reset_ms;
  } config_t;

  // Read stage output
  typedef struct packed {
    op_t                     op;
    recovery_t               state;
    logic [HistLenWidth-1:0] history_length;
    logic                    take_no_sequence;
    logic [TickWidth-1:0]    reset_ms;
    logic [SeqWidth-1:0]     distance;
    logic                    same_func;
    logic [SeqWidth-1:0]     distance_forward;
  } read_t;

  localparam recovery_t RecoveryReset = '{
      take_any: 1'b1,
      recov_seq_num: ResetSeqNum,
      history: '0,
      remaining: '0
  };

  localparam config_t ConfigReset = '{
      history_length: HistLenReset,
      take_no_sequence: 1'b0,
      reset_ms: '0
  };

  recovery_t [       NumFunc-1:0] state_q;
  config_t   [       NumFunc-1:0] config_q;
  read_t                          read_q;
  logic                           last_write_q;
  logic                           last_take_seq_q;
  recovery_t                      last_state_q;

  // Register window decode
  logic                           tbl_state_word;
  logic                           tbl_counter_word;
  logic      [FuncFieldWidth-1:0] tbl_func_field;
  logic      [  RegWordWidth-1:0] tbl_reg;
  logic      [     SlotWidth-1:0] tbl_slot;
  logic      [FuncFieldWidth-1:0] tbl_counter_func;
  logic                           tbl_local;
  logic                           tbl_counter;
  logic                           tbl_reset;
  logic      [     FuncWidth-1:0] tbl_func;
  logic                           local_ready_q;
  logic                           local_error_q;
  logic      [              31:0] local_rdata_q;
  logic                           local_go;

  assign tbl_state_word = 32'(tbl_req_i.addr) < NumFunc * (2 ** RegWordWidth);
  assign tbl_counter_word = 32'(tbl_req_i.addr) >= CounterBase && 32'(tbl_req_i.addr) < WindowWords;
  assign tbl_func_field = tbl_req_i.addr[RegWordWidth+:FuncFieldWidth];
  assign tbl_reg = tbl_req_i.addr[RegWordWidth-1:0];
  assign tbl_slot = tbl_req_i.addr[SlotWidth-1:0];
  assign tbl_counter_func = tbl_req_i.addr[SlotWidth+:FuncFieldWidth];
  assign tbl_counter = tbl_req_i.valid && tbl_counter_word && 32'(tbl_counter_func) < NumFunc
      && tbl_slot != SlotUndecoded;
  assign tbl_local = tbl_req_i.valid && !tbl_counter && !local_ready_q;
  assign tbl_reset = tbl_local && tbl_state_word && tbl_req_i.write && tbl_reg == RegReset
      && tbl_req_i.wdata[0];
  assign tbl_func = FuncWidth'(tbl_state_word ? tbl_func_field : tbl_counter_func);

  // Request queue: a request that meets an end, or finds others waiting,
  // queues behind them
  logic                                        end_go;
  logic                                        queue_push;
  logic                                        queue_ready;
  logic                                        queue_valid;
  logic                                        queue_pop;
  omp_frer_req_t                               queue_head;
  logic          [$clog2(ReqQueueDepth+1)-1:0] queue_count;

  assign end_go = end_i.valid && end_i.good;
  assign queue_push = req_i.valid && (end_go || queue_valid);

  omp_fifo #(
      .Width($bits(omp_frer_req_t)),
      .Depth(ReqQueueDepth)
  ) u_requests (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (queue_push),
      .in_ready_o (queue_ready),
      .in_data_i  (req_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  // Sweeper: a round over every function each millisecond tick
  logic [    MsWidth-1:0] tick_count_q;
  logic [RoundsWidth-1:0] rounds_q;
  logic [  FuncWidth-1:0] sweep_func_q;
  logic                   tick;
  logic                   sweep_room;
  logic                   sweep_go;
  logic                   round_done;

  assign tick = tick_count_q == MsWidth'(CFG.cycles_per_ms - 1);
  assign round_done = sweep_go && sweep_func_q == FuncWidth'(NumFunc - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
      rounds_q     <= '0;
      sweep_func_q <= '0;
    end else begin
      tick_count_q <= tick ? '0 : tick_count_q + 1'b1;
      if (tick && !round_done && rounds_q != '1) begin
        rounds_q <= rounds_q + 1'b1;
      end else if (round_done && !tick) begin
        rounds_q <= rounds_q - 1'b1;
      end
      if (sweep_go) begin
        sweep_func_q <= round_done ? '0 : sweep_func_q + 1'b1;
      end
    end
  end

  // Op into the read stage: end, then waiting request, then new request,
  // then software reset, then sweeper
  op_t op;

  always_comb begin
    op        = '0;
    queue_pop = 1'b0;
    local_go  = 1'b0;
    sweep_go  = 1'b0;
    if (end_go) begin
      op.valid     = 1'b1;
      op.kind      = OpCommit;
      op.mac       = end_i.mac;
      op.func      = FuncWidth'(end_i.func);
      op.seq_valid = end_i.seq_valid;
      op.seq       = end_i.seq;
    end else if (queue_valid) begin
      queue_pop    = 1'b1;
      op.valid     = 1'b1;
      op.kind      = OpDecide;
      op.mac       = queue_head.mac;
      op.func      = FuncWidth'(queue_head.func);
      op.seq_valid = queue_head.seq_valid;
      op.seq       = queue_head.seq;
    end else if (req_i.valid) begin
      op.valid     = 1'b1;
      op.kind      = OpDecide;
      op.mac       = req_i.mac;
      op.func      = FuncWidth'(req_i.func);
      op.seq_valid = req_i.seq_valid;
      op.seq       = req_i.seq;
    end else if (tbl_reset) begin
      op.valid = 1'b1;
      op.kind  = OpReset;
      op.func  = tbl_func;
    end else if (rounds_q != '0 && sweep_room) begin
      sweep_go = 1'b1;
      op.valid = 1'b1;
      op.kind  = OpSweep;
      op.func  = sweep_func_q;
    end
    local_go = tbl_local && (!tbl_reset || (op.valid && op.kind == OpReset));
  end

  // Compute stage. The forward select comes from flops only, so the write of
  // one op no longer runs through a wide mux into the read of the next.
  logic                        forward;
  recovery_t                   compute_in;
  logic      [   SeqWidth-1:0] compute_distance;
  logic                        compute_pass;
  logic                        compute_write;
  logic                        compute_take_seq;
  recovery_t                   compute_state;
  logic      [NumCounters-1:0] compute_count;
  logic      [  HistWidth-1:0] compute_lost_bits;

  assign forward = read_q.same_func && last_write_q;
  assign compute_in = forward ? last_state_q : read_q.state;
  assign compute_distance = (forward && last_take_seq_q) ? read_q.distance_forward
                                                          : read_q.distance;

  omp_frer_vector #(
      .HistWidth   (HistWidth),
      .TickWidth   (TickWidth),
      .HistLenWidth(HistLenWidth),
      .NumCounters (NumCounters)
  ) u_vector (
      .decide_i          (read_q.op.valid && read_q.op.kind == OpDecide),
      .commit_i          (read_q.op.valid && read_q.op.kind == OpCommit),
      .sweep_i           (read_q.op.valid && read_q.op.kind == OpSweep),
      .reset_i           (read_q.op.valid && read_q.op.kind == OpReset),
      .seq_valid_i       (read_q.op.seq_valid),
      .seq_i             (read_q.op.seq),
      .distance_i        (compute_distance),
      .take_any_i        (compute_in.take_any),
      .recov_seq_num_i   (compute_in.recov_seq_num),
      .history_i         (compute_in.history),
      .remaining_i       (compute_in.remaining),
      .history_length_i  (read_q.history_length),
      .take_no_sequence_i(read_q.take_no_sequence),
      .reset_ms_i        (read_q.reset_ms),
      .pass_o            (compute_pass),
      .write_o           (compute_write),
      .take_seq_o        (compute_take_seq),
      .take_any_o        (compute_state.take_any),
      .recov_seq_num_o   (compute_state.recov_seq_num),
      .history_o         (compute_state.history),
      .remaining_o       (compute_state.remaining),
      .count_o           (compute_count),
      .lost_bits_o       (compute_lost_bits)
  );

  // Read stage. When the compute stage writes this function now, its new
  // RecovSeqNum is either the old one, which the flops still hold, or its own
  // sequence number, so the distance to that one is kept beside the one
  // through the flops.
  config_t                    read_config;
  logic    [HistLenWidth-1:0] history_length;

  assign read_config = config_q[op.func];

  // HISTORY_LENGTH 0 acts as 1, and above the history width as the width
  always_comb begin
    if (read_config.history_length == '0) begin
      history_length = HistLenWidth'(1);
    end else if (32'(read_config.history_length) > HistWidth) begin
      history_length = HistLenWidth'(HistWidth);
    end else begin
      history_length = read_config.history_length;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q.op               <= op;
      read_q.state            <= state_q[op.func];
      read_q.history_length   <= history_length;
      read_q.take_no_sequence <= read_config.take_no_sequence;
      read_q.reset_ms         <= read_config.reset_ms;
      read_q.distance         <= op.seq - state_q[op.func].recov_seq_num;
      read_q.same_func        <= read_q.op.func == op.func;
      read_q.distance_forward <= op.seq - read_q.op.seq;
    end
  end

  // Write of the op now in the compute stage, for the op behind it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_write_q    <= 1'b0;
      last_take_seq_q <= 1'b0;
      last_state_q    <= RecoveryReset;
    end else begin
      last_write_q    <= compute_write;
      last_take_seq_q <= compute_take_seq;
      last_state_q    <= compute_state;
    end
  end

  // State write back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NumFunc{RecoveryReset}};
    end else if (compute_write) begin
      state_q[read_q.op.func] <= compute_state;
    end
  end

  // Decision and repeated check answers
  omp_frer_rsp_t rsp_q;
  omp_frer_rsp_t commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q    <= '0;
      commit_q <= '0;
    end else begin
      rsp_q.valid    <= read_q.op.valid && read_q.op.kind == OpDecide;
      rsp_q.mac      <= read_q.op.mac;
      rsp_q.pass     <= compute_pass;
      commit_q.valid <= read_q.op.valid && read_q.op.kind == OpCommit;
      commit_q.mac   <= read_q.op.mac;
      commit_q.pass  <= compute_pass;
    end
  end

  assign rsp_o    = rsp_q;
  assign commit_o = commit_q;

  // Counters
  logic        counter_ready;
  logic [31:0] counter_rdata;

  omp_frer_count #(
      .NumFunc    (NumFunc),
      .HistWidth  (HistWidth),
      .NumCounters(NumCounters)
  ) u_count (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .event_valid_i    (read_q.op.valid),
      .event_func_i     (read_q.op.func),
      .event_count_i    (compute_count),
      .event_lost_bits_i(compute_lost_bits),
      .event_held_i     (read_q.op.valid && read_q.op.kind == OpDecide),
      .keep_i           (rsp_count_i),
      .in_flight_i      (read_q.op.valid),
      .sweep_room_o     (sweep_room),
      .reg_valid_i      (tbl_counter),
      .reg_clear_i      (tbl_req_i.write),
      .reg_index_i      ({FuncWidth'(tbl_counter_func), tbl_slot}),
      .reg_ready_o      (counter_ready),
      .reg_rdata_o      (counter_rdata)
  );

  // Register window: configuration, software reset and state read back
  logic                    tbl_take_any;
  logic    [ SeqWidth-1:0] tbl_recov_seq_num;
  logic    [HistWidth-1:0] tbl_history;
  config_t                 tbl_config;

  assign tbl_take_any      = state_q[tbl_func].take_any;
  assign tbl_recov_seq_num = state_q[tbl_func].recov_seq_num;
  assign tbl_history       = state_q[tbl_func].history;
  assign tbl_config        = config_q[tbl_func];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_q      <= {NumFunc{ConfigReset}};
      local_ready_q <= 1'b0;
      local_error_q <= 1'b0;
      local_rdata_q <= '0;
    end else begin
      local_ready_q <= local_go;
      if (local_go) begin
        local_error_q <= !tbl_state_word;
        local_rdata_q <= '0;
        if (tbl_state_word) begin
          case (tbl_reg)
            RegCtrl: begin
              local_rdata_q[HistLenWidth-1:0] <= tbl_config.history_length;
              local_rdata_q[8]                <= tbl_config.take_no_sequence;
              local_rdata_q[31:16]            <= tbl_config.reset_ms;
              if (tbl_req_i.write) begin
                config_q[tbl_func].history_length   <= tbl_req_i.wdata[HistLenWidth-1:0];
                config_q[tbl_func].take_no_sequence <= tbl_req_i.wdata[8];
                config_q[tbl_func].reset_ms         <= tbl_req_i.wdata[31:16];
              end
            end
            RegState: begin
              local_rdata_q[31]   <= tbl_take_any;
              local_rdata_q[15:0] <= tbl_recov_seq_num;
            end
            RegHistory: begin
              local_rdata_q[HistWidth-1:0] <= tbl_history;
            end
            default: ;
          endcase
        end
      end
    end
  end

  always_comb begin
    tbl_rsp_o = '0;
    if (local_ready_q) begin
      tbl_rsp_o.ready = 1'b1;
      tbl_rsp_o.error = local_error_q;
      tbl_rsp_o.rdata = local_rdata_q;
    end else if (counter_ready) begin
      tbl_rsp_o.ready = 1'b1;
      tbl_rsp_o.rdata = counter_rdata;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  logic [SeqWidth-1:0] recov_step;

  assign recov_step = compute_state.recov_seq_num - compute_in.recov_seq_num;

  initial assert (HistWidth >= 1 && HistWidth <= 32);
  initial assert (NumFunc >= 1 && NumFunc <= 2 ** RecovWidth);
  initial assert (CFG.cycles_per_ms > 2 * NumFunc);

  queued_requests_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_valid |-> queue_head.valid && queue_count != '0);
  request_queue_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push |-> queue_ready);
  request_func_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.valid |-> 32'(req_i.func) < NumFunc);
  end_func_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_i.valid |-> 32'(end_i.func) < NumFunc);
  one_answer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rsp_o.valid && commit_o.valid));
  decision_never_writes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_q.op.valid && read_q.op.kind == OpDecide |-> !compute_write);
  failed_commit_never_writes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_q.op.valid && read_q.op.kind == OpCommit && !compute_pass |-> !compute_write);
  end_answered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_go |-> ##2 commit_o.valid);
  count_with_answer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_count_i |-> rsp_o.valid);
  request_answered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i.valid && !end_go && !queue_valid |-> ##2 rsp_o.valid);
  take_any_clears_history_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      compute_write && compute_state.take_any |-> compute_state.history == '0);
  recovery_never_moves_back_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      compute_write && !compute_in.take_any && !compute_state.take_any |-> !recov_step[SeqWidth-1]);
  sweep_rounds_not_lost_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick |-> rounds_q != '1);
  table_ready_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_rsp_o.ready |=> !tbl_rsp_o.ready);
  table_ready_with_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_rsp_o.ready |-> tbl_req_i.valid);
  // verilog_format: on
`endif

endmodule
