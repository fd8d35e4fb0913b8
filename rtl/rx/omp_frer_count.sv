// Counters of the recovery functions
//
// The compute stage hands over one event per op with a bit for each counter
// it counts, at most three. We count the LOST bits in a stage of their own,
// queue the events, and feed the counter bank one counter a cycle. A held
// event (a decision's) is queued only when keep_i comes in the cycle after
// it, because only then is it known that the frame reached recovery. The
// sweeper asks for room first, so only frame events can fill the queue.
module omp_frer_count #(
    parameter int unsigned NumFunc = 64,
    parameter int unsigned HistWidth = 32,
    parameter int unsigned NumCounters = 7,
    parameter int unsigned EventDepth = 8,
    parameter int unsigned FrameReserve = 4,
    localparam int unsigned FuncWidth = (NumFunc > 1) ? $clog2(NumFunc) : 1,
    localparam int unsigned SlotWidth = 3,
    localparam int unsigned IndexWidth = FuncWidth + SlotWidth
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   event_valid_i,
    input  logic [  FuncWidth-1:0] event_func_i,
    input  logic [NumCounters-1:0] event_count_i,
    input  logic [  HistWidth-1:0] event_lost_bits_i,
    input  logic                   event_held_i,
    input  logic                   keep_i,
    input  logic                   in_flight_i,
    output logic                   sweep_room_o,
    input  logic                   reg_valid_i,
    input  logic                   reg_clear_i,
    input  logic [ IndexWidth-1:0] reg_index_i,
    output logic                   reg_ready_o,
    output logic [           31:0] reg_rdata_o
);

  localparam int unsigned CntLost = 4;
  localparam int unsigned LostWidth = (HistWidth > 2) ? $clog2(HistWidth) : 1;
  localparam int unsigned DepthWidth = $clog2(EventDepth + 1);
  localparam int unsigned SweepLimit = EventDepth - FrameReserve;
  localparam int unsigned BankQueueDepth = 4;

  typedef struct packed {
    logic [FuncWidth-1:0]   func;
    logic [NumCounters-1:0] count;
    logic [LostWidth-1:0]   lost;
  } event_t;

  typedef struct packed {
    logic                   valid;
    logic                   held;
    logic [FuncWidth-1:0]   func;
    logic [NumCounters-1:0] count;
    logic [HistWidth-1:0]   lost_bits;
  } stage_t;

  stage_t               stage_q;
  event_t               stage_event;
  logic   [LostWidth:0] lost_total;
  logic                 push;
  logic                 push_ready;

  // LOST popcount stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q.valid     <= event_valid_i && event_count_i != '0;
      stage_q.held      <= event_held_i;
      stage_q.func      <= event_func_i;
      stage_q.count     <= event_count_i;
      stage_q.lost_bits <= event_count_i[CntLost] ? event_lost_bits_i : '0;
    end
  end

  always_comb begin
    lost_total = '0;
    for (int unsigned k = 0; k < HistWidth; k++) begin
      lost_total = lost_total + (LostWidth + 1)'(stage_q.lost_bits[k]);
    end
  end

  always_comb begin
    stage_event.func           = stage_q.func;
    stage_event.count          = stage_q.count;
    stage_event.count[CntLost] = lost_total != '0;
    stage_event.lost           = LostWidth'(lost_total);
  end

  assign push = stage_q.valid && stage_event.count != '0 && (!stage_q.held || keep_i);

  // Event queue
  event_t                  head;
  logic                    head_valid;
  logic                    pop;
  logic   [DepthWidth-1:0] queued;

  omp_fifo #(
      .Width($bits(event_t)),
      .Depth(EventDepth)
  ) u_events (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (stage_event),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .count_o    (queued)
  );

  // A sweep entering now lands in the queue three cycles later, behind
  // whatever is queued or in flight
  assign sweep_room_o = 32'(queued) + 32'(stage_q.valid) + 32'(in_flight_i) < SweepLimit;

  // One counter a cycle, lowest slot first
  logic [NumCounters-1:0] done_q;
  logic [NumCounters-1:0] left, pick, rest;
  logic [SlotWidth-1:0] slot;
  logic                 upd_ready;
  logic                 fire;

  assign left = head.count & ~done_q;
  assign pick = left & (~left + 1'b1);
  assign rest = left & ~pick;

  always_comb begin
    slot = '0;
    for (int unsigned c = 0; c < NumCounters; c++) begin
      if (pick[c]) begin
        slot = SlotWidth'(c);
      end
    end
  end

  assign fire = head_valid && upd_ready;
  assign pop  = fire && rest == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else if (pop) begin
      done_q <= '0;
    end else if (fire) begin
      done_q <= done_q | pick;
    end
  end

  omp_cnt_ram #(
      .Count     (NumFunc * (2 ** SlotWidth)),
      .AddWidth  (LostWidth),
      .QueueDepth(BankQueueDepth)
  ) u_bank (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .upd_valid_i(head_valid),
      .upd_ready_o(upd_ready),
      .upd_index_i({head.func, slot}),
      .upd_add_i  (slot == SlotWidth'(CntLost) ? head.lost : LostWidth'(1)),
      .reg_valid_i(reg_valid_i),
      .reg_clear_i(reg_clear_i),
      .reg_index_i(reg_index_i),
      .reg_ready_o(reg_ready_o),
      .reg_rdata_o(reg_rdata_o)
  );

`ifndef SYNTHESIS
  // verilog_format: off
  initial assert (SweepLimit >= 2);

  keep_only_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keep_i |-> stage_q.held);
  event_queue_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> push_ready);
  head_has_counts_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid |-> left != '0);
  at_most_three_counts_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_q.valid |-> $countones(stage_q.count) <= 3);
  lost_within_window_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_q.valid |-> lost_total < (LostWidth + 1)'(HistWidth));
  // verilog_format: on
`endif

endmodule
