// Egress queue manager: eight class queues in one single-port buffer
//
// The buffer alternates between a line write on even cycles and a line read
// on odd cycles, and the descriptor RAM follows the same split. Every class
// owns a ring of lines and a ring of descriptors, its head descriptor is held
// in flops for selection, and two read channels stream started frames to the
// express and preemptable MACs. Space is counted per class and given back in
// ring order, because a class never has more than one frame out on a channel.
module omp_eq_mgr
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg,
    parameter type fab_req_t = omp_fab_tx_req_t,
    parameter type fab_rsp_t = omp_fab_tx_rsp_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  omp_eq_ctrl_t                   ctrl_i,
    input  fab_req_t                       fab_req_i,
    input  logic                           fab_len_carry_i,
    output fab_rsp_t                       fab_rsp_o,
    output omp_head_t     [NumClasses-1:0] head_o,
    input  omp_start_t    [   NumMacs-1:0] start_i,
    output omp_chan_t     [   NumMacs-1:0] chan_o,
    input  omp_chan_ctl_t [   NumMacs-1:0] chan_ctl_i,
    output omp_eq_evt_t                    evt_o
);

  localparam int unsigned LineWidth = $clog2(CFG.egress_lines);
  localparam int unsigned SlotWidth = $clog2(CFG.descriptors);
  localparam int unsigned FillWidth = LineWidth + 1;
  localparam int unsigned SlotCountWidth = SlotWidth + 1;
  localparam int unsigned WordIdxWidth = LenWidth - 2;
  localparam int unsigned FrameLinesWidth = LenWidth - 2;
  localparam int unsigned LinesPerSlotLog2 = 3;
  localparam int unsigned PrefetchLines = 4;
  localparam int unsigned StartLines = 2;
  localparam int unsigned CutThroughMinLines = 2;

  // Descriptor as kept in RAM and in the head flops
  typedef struct packed {
    logic [LineWidth-1:0]    start;
    logic [LenWidth-1:0]     len;
    logic [WordIdxWidth-1:0] last_word;
    logic                    cut_through;
    logic                    complete;
    logic                    error;
    logic                    sdu_cut;
  } desc_t;

  // Line write with the descriptor write that goes with it
  typedef struct packed {
    logic                 line_we;
    logic [LineWidth-1:0] line;
    logic [63:0]          data;
    logic [TcWidth-1:0]   cls;
    logic                 first;
    logic                 last;
    desc_t                desc;
  } op_t;

  typedef struct packed {
    logic                       valid;
    logic [TcWidth-1:0]         cls;
    logic [FrameLinesWidth-1:0] lines;
  } rel_t;

  // Cycle phase: even cycles write, odd cycles read
  logic phase_q;
  logic even, odd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  assign even = !phase_q;
  assign odd  = phase_q;

  // Partition limits
  logic [NumClasses-1:0][LineWidth-1:0] line_first_q, line_last_q;
  logic [NumClasses-1:0][SlotWidth-1:0] slot_first_q, slot_last_q;
  logic [NumClasses-1:0][FillWidth-1:0] size_q, sdu_lines_q;
  logic [NumClasses-1:0][SlotCountWidth-1:0] slots_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_first_q <= '0;
      line_last_q  <= '0;
      slot_first_q <= '0;
      slot_last_q  <= '0;
      size_q       <= '0;
      sdu_lines_q  <= '0;
      slots_q      <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        line_first_q[c] <= ctrl_i.base[c];
        line_last_q[c] <= ctrl_i.base[c] + LineWidth'(ctrl_i.size[c]) - 1'b1;
        slot_first_q[c] <= SlotWidth'(ctrl_i.base[c] >> LinesPerSlotLog2);
        slot_last_q[c] <= SlotWidth'(ctrl_i.base[c] >> LinesPerSlotLog2)
            + SlotWidth'(ctrl_i.size[c] >> LinesPerSlotLog2) - 1'b1;
        size_q[c] <= ctrl_i.size[c];
        sdu_lines_q[c] <= (ctrl_i.max_sdu[c] == '0) ? FillWidth'((CFG.max_frame_bytes - FcsBytes + 7) / 8)
            : FillWidth'(ctrl_i.max_sdu[c][LenWidth-1:3]) + FillWidth'(ctrl_i.max_sdu[c][2:0] != '0);
        slots_q[c] <= SlotCountWidth'(ctrl_i.size[c] >> LinesPerSlotLog2);
      end
    end
  end

  // Run state. The queues start again only once both channels are idle, so
  // that a frame still being read is never overwritten in the new partitions.
  logic run_q;
  logic [NumMacs-1:0] chan_active, chan_finish, chan_free, flush_open;
  logic [NumMacs-1:0][TcWidth-1:0] chan_cls;
  rel_t [NumMacs-1:0] chan_rel;
  logic channels_idle;

  assign channels_idle = !(|chan_active) && !chan_rel[0].valid && !chan_rel[1].valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= ctrl_i.enable && (run_q || channels_idle);
    end
  end

  // Write side
  logic [NumClasses-1:0][FillWidth-1:0] free_q;
  logic [NumClasses-1:0][SlotCountWidth-1:0] slots_free_q;
  logic [NumClasses-1:0][LineWidth-1:0] tail_q;
  logic [NumClasses-1:0] slot_avail;
  logic admit, alloc_line, rewind, tail_we, error_drop;
  logic [LineWidth-1:0] alloc_addr, tail_new;
  logic [FrameLinesWidth-1:0] rewind_lines;
  logic [TcWidth-1:0] frame_cls;
  op_t op;
  logic op_valid, op_pop;
  logic fab_ready;
  omp_eq_evt_t write_evt;

  for (genvar c = 0; c < NumClasses; c++) begin : g_avail
    assign slot_avail[c] = slots_free_q[c] != '0;
  end

  omp_eq_write #(
      .CFG      (CFG),
      .fab_req_t(fab_req_t),
      .op_t     (op_t)
  ) u_write (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .max_sdu_i     (ctrl_i.max_sdu),
      .ct_enable_i   (ctrl_i.ct_enable),
      .run_i         (run_q),
      .fab_req_i     (fab_req_i),
      .len_carry_i   (fab_len_carry_i),
      .ready_o       (fab_ready),
      .free_lines_i  (free_q),
      .desc_avail_i  (slot_avail),
      .tail_i        (tail_q),
      .line_first_i  (line_first_q),
      .line_last_i   (line_last_q),
      .admit_o       (admit),
      .alloc_line_o  (alloc_line),
      .alloc_addr_o  (alloc_addr),
      .rewind_o      (rewind),
      .rewind_lines_o(rewind_lines),
      .tail_we_o     (tail_we),
      .tail_o        (tail_new),
      .frame_cls_o   (frame_cls),
      .error_drop_o  (error_drop),
      .op_o          (op),
      .op_valid_o    (op_valid),
      .op_pop_i      (op_pop),
      .evt_o         (write_evt)
  );

  // Even cycle: line write, descriptor push or close
  logic [NumClasses-1:0][SlotWidth-1:0] slot_wr_q, slot_rd_q;
  logic [NumClasses-1:0][SlotCountWidth-1:0] queued_q;
  logic open_q;
  logic [TcWidth-1:0] open_cls_q;
  logic [SlotWidth-1:0] open_slot_q;
  logic [FrameLinesWidth-1:0] open_lines_q;
  logic push, close, desc_we;
  logic [SlotWidth-1:0] desc_wr_slot;

  assign op_pop = even && op_valid && run_q;
  assign push = op_pop && ((op.first && op.desc.cut_through) || (op.last && !op.desc.cut_through));
  assign close = op_pop && op.last && op.desc.cut_through && !op.first;
  assign desc_we = push || close;
  assign desc_wr_slot = close ? open_slot_q : slot_wr_q[op.cls];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      open_cls_q   <= '0;
      open_slot_q  <= '0;
      open_lines_q <= '0;
    end else if (!run_q) begin
      open_q       <= 1'b0;
      open_lines_q <= '0;
    end else if (op_pop && op.desc.cut_through) begin
      if (op.last) begin
        open_q       <= 1'b0;
        open_lines_q <= '0;
      end else if (op.first) begin
        open_q       <= 1'b1;
        open_cls_q   <= op.cls;
        open_slot_q  <= slot_wr_q[op.cls];
        open_lines_q <= FrameLinesWidth'(1'b1);
      end else if (op.line_we) begin
        open_lines_q <= open_lines_q + 1'b1;
      end
    end
  end

  // Odd cycle: head refill from the descriptor RAM
  logic [NumClasses-1:0] head_valid_q;
  desc_t [NumClasses-1:0] head_q;
  logic [NumClasses-1:0] refill_need;
  logic refill;
  logic [TcWidth-1:0] refill_cls;
  logic refill_pend_q;
  logic [TcWidth-1:0] refill_cls_q;
  desc_t desc_rdata, refill_desc;

  always_comb begin
    refill_cls = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      refill_need[c] = run_q && !head_valid_q[c] && queued_q[c] != '0;
      if (refill_need[c]) begin
        refill_cls = TcWidth'(c);
      end
    end
  end

  assign refill = odd && (|refill_need);

  // A descriptor pushed into an empty queue goes straight to the head flops,
  // which saves the read back from the descriptor RAM
  logic [NumClasses-1:0] bypass;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      bypass[c] = push && op.cls == TcWidth'(c) && !head_valid_q[c] && queued_q[c] == '0
          && !(refill_pend_q && refill_cls_q == TcWidth'(c));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_pend_q <= 1'b0;
      refill_cls_q  <= '0;
    end else begin
      refill_pend_q <= refill;
      refill_cls_q  <= refill_cls;
    end
  end

  // A close in the capture cycle is newer than what the RAM returned
  always_comb begin
    refill_desc = desc_rdata;
    if (!desc_rdata.complete && close && op.cls == refill_cls_q) begin
      refill_desc = op.desc;
    end
  end

  omp_ram_sp #(
      .Depth(CFG.descriptors),
      .Width($bits(desc_t))
  ) u_desc_ram (
      .clk_i  (clk_i),
      .req_i  (desc_we || refill),
      .we_i   (even),
      .addr_i (even ? desc_wr_slot : slot_rd_q[refill_cls]),
      .wdata_i(op.desc),
      .rdata_o(desc_rdata)
  );

  // Pops by selection
  logic [NumClasses-1:0] pop;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      pop[c] = 1'b0;
      for (int unsigned m = 0; m < NumMacs; m++) begin
        pop[c] = pop[c] || (start_i[m].valid && start_i[m].tc == TcWidth'(c));
      end
    end
  end

  // Releases, at most one per class in a cycle
  logic flushed_open_q;
  logic [TcWidth-1:0] flushed_cls_q;
  rel_t open_rel_q;
  logic [NumClasses-1:0] busy_head, busy_discard, discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed_open_q <= 1'b0;
      flushed_cls_q  <= '0;
      open_rel_q     <= '0;
    end else begin
      open_rel_q.valid <= 1'b0;
      open_rel_q.cls   <= flushed_cls_q;
      open_rel_q.lines <= (op.desc.last_word >> 1) + 1'b1;
      if (!run_q) begin
        flushed_open_q <= 1'b0;
      end else if (|flush_open) begin
        flushed_open_q   <= !close;
        flushed_cls_q    <= flush_open[0] ? chan_cls[0] : chan_cls[1];
        open_rel_q.valid <= close;
        open_rel_q.cls   <= flush_open[0] ? chan_cls[0] : chan_cls[1];
      end else if (flushed_open_q && close) begin
        flushed_open_q   <= 1'b0;
        open_rel_q.valid <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      busy_head[c] = 1'b0;
      busy_discard[c] = (flushed_open_q && flushed_cls_q == TcWidth'(c))
          || (open_rel_q.valid && open_rel_q.cls == TcWidth'(c))
          || (error_drop && frame_cls == TcWidth'(c)) || (rewind && frame_cls == TcWidth'(c));
      for (int unsigned m = 0; m < NumMacs; m++) begin
        if (chan_active[m] && chan_cls[m] == TcWidth'(c)) begin
          busy_head[c] = busy_head[c] || !chan_finish[m];
          busy_discard[c] = 1'b1;
        end
        if ((chan_rel[m].valid || flush_open[m]) && chan_cls[m] == TcWidth'(c)) begin
          busy_discard[c] = 1'b1;
        end
      end
      // A cut-through frame that failed before it was started is never offered
      discard[c] = run_q && head_valid_q[c] && head_q[c].complete && head_q[c].error
          && !busy_discard[c] && !pop[c];
    end
  end

  // Per-class space and rings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '0;
      slots_free_q <= '0;
      tail_q       <= '0;
      slot_wr_q    <= '0;
      slot_rd_q    <= '0;
      queued_q     <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        logic [FillWidth-1:0] rel_lines;
        logic rel_slot;
        logic mine, pushed, loaded;

        rel_lines = '0;
        rel_slot  = 1'b0;
        for (int unsigned m = 0; m < NumMacs; m++) begin
          if (chan_rel[m].valid && chan_rel[m].cls == TcWidth'(c)) begin
            rel_lines = rel_lines | FillWidth'(chan_rel[m].lines);
            rel_slot  = 1'b1;
          end
        end
        if (open_rel_q.valid && open_rel_q.cls == TcWidth'(c)) begin
          rel_lines = rel_lines | FillWidth'(open_rel_q.lines);
          rel_slot  = 1'b1;
        end
        if (discard[c]) begin
          rel_lines = rel_lines | FillWidth'(head_q[c].last_word >> 1) + 1'b1;
          rel_slot  = 1'b1;
        end

        mine   = frame_cls == TcWidth'(c);
        pushed = push && op.cls == TcWidth'(c) && !bypass[c];
        loaded = refill && refill_cls == TcWidth'(c);

        // Stopped queues follow the partition registers directly, because
        // the limits derived from them are a cycle late when run rises
        if (!run_q) begin
          free_q[c]       <= ctrl_i.size[c];
          slots_free_q[c] <= SlotCountWidth'(ctrl_i.size[c] >> LinesPerSlotLog2);
          tail_q[c]       <= ctrl_i.base[c];
          slot_wr_q[c]    <= SlotWidth'(ctrl_i.base[c] >> LinesPerSlotLog2);
          slot_rd_q[c]    <= SlotWidth'(ctrl_i.base[c] >> LinesPerSlotLog2);
          queued_q[c]     <= '0;
        end else begin
          free_q[c] <= free_q[c] - FillWidth'(alloc_line && mine)
              + (rewind && mine ? FillWidth'(rewind_lines) : '0) + rel_lines;
          slots_free_q[c] <= slots_free_q[c] - SlotCountWidth'(admit && mine)
              + SlotCountWidth'(rewind && mine) + SlotCountWidth'(rel_slot);
          if (tail_we && mine) begin
            tail_q[c] <= tail_new;
          end
          if (pushed || bypass[c]) begin
            slot_wr_q[c] <= (slot_wr_q[c] == slot_last_q[c]) ? slot_first_q[c]
                                                             : slot_wr_q[c] + 1'b1;
          end
          if (loaded || bypass[c]) begin
            slot_rd_q[c] <= (slot_rd_q[c] == slot_last_q[c]) ? slot_first_q[c]
                                                             : slot_rd_q[c] + 1'b1;
          end
          queued_q[c] <= queued_q[c] + SlotCountWidth'(pushed) - SlotCountWidth'(loaded);
        end
      end
    end
  end

  // Head descriptors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      head_q       <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (!run_q || pop[c] || discard[c]) begin
          head_valid_q[c] <= 1'b0;
        end else if (bypass[c]) begin
          head_valid_q[c] <= 1'b1;
          head_q[c]       <= op.desc;
        end else if (refill_pend_q && refill_cls_q == TcWidth'(c)) begin
          head_valid_q[c] <= 1'b1;
          head_q[c]       <= refill_desc;
        end else if (close && op.cls == TcWidth'(c) && head_valid_q[c] && !head_q[c].complete) begin
          head_q[c] <= op.desc;
        end
      end
    end
  end

  // Offer to selection, registered. It falls with ENABLE, in the cycle that
  // run_q falls, and selection withdraws a start whose head has gone.
  logic thr_met;
  omp_head_t [NumClasses-1:0] head_q_out;

  // An open frame's reader stays a line behind its writer, so we wait for
  // the second line whatever the threshold. The first word is then readable
  // as soon as the frame starts, as it is for a whole frame.
  assign thr_met = {open_lines_q, 1'b0} >= (FrameLinesWidth + 1)'(ctrl_i.ct_threshold)
      && open_lines_q >= FrameLinesWidth'(CutThroughMinLines);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q_out <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (bypass[c]) begin
          // A whole frame is offered at once, an open one from the next cycle
          head_q_out[c].valid <= ctrl_i.enable && !busy_head[c] && op.desc.complete
              && !op.desc.error;
          head_q_out[c].len <= op.desc.len;
          head_q_out[c].cut_through <= op.desc.cut_through;
        end else begin
          head_q_out[c].valid <= run_q && ctrl_i.enable && head_valid_q[c] && !pop[c] && !discard[c]
              && !busy_head[c]
              && (head_q[c].complete ? !head_q[c].error : (head_q[c].cut_through && thr_met));
          head_q_out[c].len <= head_q[c].len;
          head_q_out[c].cut_through <= head_q[c].cut_through;
        end
      end
    end
  end

  assign head_o = head_q_out;

  // Room for a Q_MAX_SDU frame
  logic [NumClasses-1:0] room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        room_q[c] <= run_q && free_q[c] >= sdu_lines_q[c] && slots_free_q[c] != '0;
      end
    end
  end

  always_comb begin
    fab_rsp_o       = '0;
    fab_rsp_o.ready = fab_ready;
    fab_rsp_o.room  = room_q;
  end

  // Read channels
  logic [NumMacs-1:0] want, grant, chan_ct_error;
  logic [NumMacs-1:0][LineWidth-1:0] read_addr;
  logic [63:0] line_rdata;

  for (genvar m = 0; m < NumMacs; m++) begin : g_chan
    omp_eq_chan #(
        .CFG          (CFG),
        .desc_t       (desc_t),
        .rel_t        (rel_t),
        .PrefetchLines(PrefetchLines),
        .StartLines   (StartLines)
    ) u_chan (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .start_i      (start_i[m].valid),
        .start_cls_i  (start_i[m].tc),
        .start_desc_i (head_q[start_i[m].tc]),
        .start_first_i(line_first_q[start_i[m].tc]),
        .start_last_i (line_last_q[start_i[m].tc]),
        .close_i      (close),
        .close_cls_i  (op.cls),
        .close_desc_i (op.desc),
        .open_lines_i (open_lines_q),
        .want_o       (want[m]),
        .addr_o       (read_addr[m]),
        .grant_i      (grant[m]),
        .rdata_i      (line_rdata),
        .chan_o       (chan_o[m]),
        .ctl_i        (chan_ctl_i[m]),
        .active_o     (chan_active[m]),
        .cls_o        (chan_cls[m]),
        .finish_o     (chan_finish[m]),
        .free_o       (chan_free[m]),
        .release_o    (chan_rel[m]),
        .flush_open_o (flush_open[m]),
        .ct_error_o   (chan_ct_error[m])
    );
  end

  // Read slot: express first. The preemptable MAC drains its channel into its
  // lookahead as fast as words come, so channel fill levels say nothing about
  // need, and comparing them starved express frames on the wire. An express
  // frame that waits for a preemptable piece takes only StartLines slots from
  // it, which the lookahead covers.
  always_comb begin
    grant = '0;
    if (odd) begin
      if (want[MacExpress]) begin
        grant[MacExpress] = 1'b1;
      end else if (want[MacPreempt]) begin
        grant[MacPreempt] = 1'b1;
      end
    end
  end

  omp_ram_sp #(
      .Depth(CFG.egress_lines),
      .Width(64)
  ) u_line_ram (
      .clk_i(clk_i),
      .req_i((op_pop && op.line_we) || (|grant)),
      .we_i(even),
      .addr_i(even ? op.line : (grant[MacExpress] ? read_addr[MacExpress] : read_addr[MacPreempt])),
      .wdata_i(op.data),
      .rdata_o(line_rdata)
  );

  // Events
  logic [NumClasses-1:0] discard_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_error_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        discard_error_q[c] <= discard[c] && !head_q[c].sdu_cut;
      end
    end
  end

  always_comb begin
    evt_o            = write_evt;
    evt_o.drop_error = write_evt.drop_error | discard_error_q;
    evt_o.ct_error   = |chan_ct_error;
  end

`ifndef SYNTHESIS
  // Selection rules
  for (genvar m = 0; m < NumMacs; m++) begin : g_start_sva
    start_on_valid_head_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        start_i[m].valid |-> head_o[start_i[m].tc].valid);
    start_on_running_queue_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) start_i[m].valid |-> run_q);
    start_on_free_channel_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) start_i[m].valid |-> chan_free[m]);
  end
  one_start_per_class_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(start_i[0].valid && start_i[1].valid && start_i[0].tc == start_i[1].tc));

  // A store-and-forward frame never runs dry. The express MAC flushes its
  // channel only on an underrun.
  logic express_saf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      express_saf_q <= 1'b0;
    end else if (start_i[MacExpress].valid) begin
      express_saf_q <= !head_q[start_i[MacExpress].tc].cut_through;
    end
  end

  store_and_forward_never_dry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chan_ctl_i[MacExpress].flush |-> !express_saf_q);

  // Head offer holds until taken, except that a cut-through length may only
  // shrink and a failed cut-through frame or a stop withdraws it
  for (genvar c = 0; c < NumClasses; c++) begin : g_head_sva
    logic withdraw;
    logic held_q;
    logic withdraw_q;
    logic [LenWidth-1:0] len_q;
    logic cut_through_q;

    assign withdraw = !run_q || !ctrl_i.enable
        || (head_valid_q[c] && head_q[c].complete && head_q[c].error);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q        <= 1'b0;
        withdraw_q    <= 1'b0;
        len_q         <= '0;
        cut_through_q <= 1'b0;
      end else begin
        held_q        <= head_o[c].valid && !pop[c];
        withdraw_q    <= withdraw;
        len_q         <= head_o[c].len;
        cut_through_q <= head_o[c].cut_through;
      end
    end

    head_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_q && !withdraw_q |-> head_o[c].valid);
    head_stable_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_q && head_o[c].valid |-> head_o[c].cut_through == cut_through_q
            && head_o[c].len <= len_q && (cut_through_q || head_o[c].len == len_q));
    space_bounded_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        run_q |-> free_q[c] <= size_q[c] && slots_free_q[c] <= slots_q[c]);
    queued_bounded_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) queued_q[c] <= slots_q[c]);
    tail_in_partition_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        run_q && size_q[c] != '0 && line_first_q[c] <= line_last_q[c]
        |-> tail_q[c] >= line_first_q[c] && tail_q[c] <= line_last_q[c]);
    slots_in_partition_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        run_q && slots_q[c] != '0 && slot_first_q[c] <= slot_last_q[c]
        |-> slot_wr_q[c] >= slot_first_q[c] && slot_wr_q[c] <= slot_last_q[c]
            && slot_rd_q[c] >= slot_first_q[c] && slot_rd_q[c] <= slot_last_q[c]);
    open_head_is_open_frame_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        run_q && head_valid_q[c] && !head_q[c].complete |-> open_q && open_cls_q == TcWidth'(unsigned'(c)));
  end

  // Buffer port use
  refill_into_empty_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refill_pend_q && run_q |-> !head_valid_q[refill_cls_q]);
  one_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));
  evt_ct_error_single_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&chan_ct_error));

  // Shadow of written lines: a line is cleared when it is given to a frame
  // and set when written, and every read must find it set
  logic line_written_q[CFG.egress_lines];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < CFG.egress_lines; i++) begin
        line_written_q[i] <= 1'b0;
      end
    end else begin
      if (op_pop && op.line_we) begin
        line_written_q[op.line] <= 1'b1;
      end
      if (alloc_line) begin
        line_written_q[alloc_addr] <= 1'b0;
      end
    end
  end

  for (genvar m = 0; m < NumMacs; m++) begin : g_read_sva
    read_after_write_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant[m] |-> line_written_q[read_addr[m]]);
  end
`endif

endmodule
