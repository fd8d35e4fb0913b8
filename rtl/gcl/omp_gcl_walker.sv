// Gate list walker
//
// The walker expands the running list (calls and repeats) into flat events
// ahead of time, reading one entry every two cycles. Its loop keeps each event
// as a 32-bit offset from the cycle start, so one add and one compare against
// the cycle time close it, and the absolute time is added afterwards. Events
// wait at the head until they fall inside the horizon. A pending change is
// judged there too: the first old event at or after CCT, or the first old
// cycle start that the extension covers, flushes the walker, which then
// starts the new list at CCT. After a time step the walker is restarted from
// the entry in force, which the fast-forward finds.
module omp_gcl_walker
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg,
    localparam int unsigned MainDepth = CFG.main_list_depth,
    localparam int unsigned SubCount = CFG.sub_list_count,
    localparam int unsigned SubDepth = CFG.sub_list_depth,
    localparam int unsigned Entries = MainDepth + SubCount * SubDepth,
    localparam int unsigned EntryWidth = $clog2(Entries),
    localparam int unsigned AddrWidth = EntryWidth + 1,
    localparam int unsigned SubSelWidth = $clog2(SubCount),
    localparam int unsigned SubTotalWidth = 32 + $clog2(SubDepth)
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  omp_time_t                                           ptp_time_i,
    input  omp_speed_e                                          speed_i,
    input  logic           [           10:0]                    egress_latency_i,
    input  logic                                                pend_valid_i,
    input  omp_time_t                                           pend_cct_i,
    input  logic           [           31:0]                    pend_cycle_i,
    input  logic           [            9:0]                    pend_list_len_i,
    input  logic           [   SubCount-1:0][              5:0] pend_sub_len_i,
    input  omp_time_t                                           pend_limit_i,
    output logic                                                judged_o,
    output logic                                                cut_req_o,
    input  logic                                                sched_idle_i,
    input  logic                                                cut_done_i,
    input  logic                                                cut_hit_i,
    input  logic                                                flush_i,
    input  logic                                                restart_i,
    input  logic                                                restart_run_i,
    input  logic                                                restart_new_i,
    input  logic                                                restart_hold_i,
    input  omp_time_t                                           restart_start_i,
    input  logic           [           31:0]                    restart_target_i,
    input  logic                                                restart_bank_i,
    input  logic           [            9:0]                    restart_list_len_i,
    input  logic           [   SubCount-1:0][              5:0] restart_sub_len_i,
    input  logic           [           31:0]                    restart_cycle_i,
    input  logic           [   SubCount-1:0][SubTotalWidth-1:0] sub_total_i,
    output logic                                                resumed_o,
    output logic                                                switch_o,
    output logic                                                running_o,
    output logic                                                rd_req_o,
    output logic           [  AddrWidth-1:0]                    rd_addr_o,
    input  omp_gcl_op_e                                         rd_op_i,
    input  logic           [ NumClasses-1:0]                    rd_gates_i,
    input  logic           [SubSelWidth-1:0]                    rd_sub_i,
    input  logic           [            7:0]                    rd_repeat_i,
    input  logic           [           31:0]                    rd_interval_i,
    output logic                                                event_valid_o,
    input  logic                                                event_ready_i,
    output omp_gcl_event_t                                      event_o,
    output omp_time_t                                           walk_pos_o
);

  localparam int unsigned MainWidth = $clog2(MainDepth);
  localparam int unsigned SubIdxWidth = $clog2(SubDepth);
  localparam int unsigned LeafDepth = 4;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned AddStages = 3;

  // Horizon: one maximum frame with its overhead at the link speed, the egress
  // latency, and slack for the limit adder and the scheduler's lookahead
  localparam int unsigned GapBytes = 12;
  localparam int unsigned HorizonBytes = CFG.max_frame_bytes + PreambleBytes + GapBytes +
      GuardSlackBytes;
  localparam int unsigned Horizon10G = (HorizonBytes * 4 + 4) / 5;
  localparam int unsigned Horizon2G5 = (HorizonBytes * 16 + 4) / 5;
  localparam int unsigned Horizon1G = HorizonBytes * 8;
  localparam int unsigned HorizonSlackNs = 64;

  typedef struct packed {
    logic [NumClasses-1:0] gates;
    omp_gcl_op_e           op;
    logic [31:0]           interval;
    logic                  last;
  } leaf_t;

  typedef struct packed {
    logic [NumClasses-1:0] gates;
    omp_gcl_op_e           op;
    logic                  first;
    logic                  cct;
  } side_t;

  // Walker's own copy of the running list
  logic running_q;
  logic bank_q;
  logic [9:0] list_len_q;
  logic [SubCount-1:0][5:0] sub_len_q;
  logic [31:0] cycle_time_q;
  logic reached_q;

  // Pending change and switch. A new pending change first stops the handover
  // until the scheduler has looked for a queued old cycle start that the
  // extension covers. A hit there is cut from the queue, and the walker
  // switches at once, because everything it holds is later.
  typedef enum logic [1:0] {
    JudgeNone,
    JudgeDrain,
    JudgeAsk,
    JudgeDone
  } judge_state_e;

  judge_state_e judge_q;
  logic pend_seen;
  logic judging;
  logic pend_active;
  logic head_at_cct;
  logic head_covered;
  logic head_valid_q;
  logic cmp_ok_q;
  logic switch_now;
  logic halt_q;
  logic ff_done;
  logic restart_new_q;
  logic restart_hold_q;
  omp_time_t restart_start_q;

  assign pend_seen = judge_q == JudgeDone;
  assign judging = pend_valid_i && !reached_q && !pend_seen;
  assign pend_active = pend_valid_i && pend_seen && !reached_q;
  assign switch_now = pend_valid_i && !reached_q && !halt_q && (!running_q ||
      (pend_seen && head_valid_q && cmp_ok_q && (head_at_cct || head_covered)) ||
      ((judge_q == JudgeAsk) && cut_done_i && cut_hit_i));
  assign cut_req_o = (judge_q == JudgeDrain) && sched_idle_i && !flush_i;
  assign judged_o = pend_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      judge_q <= JudgeNone;
    end else if (!pend_valid_i) begin
      judge_q <= JudgeNone;
    end else if (flush_i) begin
      judge_q <= JudgeDone;
    end else begin
      case (judge_q)
        JudgeNone:  judge_q <= (running_q && !halt_q && !reached_q) ? JudgeDrain : JudgeDone;
        JudgeDrain: judge_q <= cut_req_o ? JudgeAsk : JudgeDrain;
        JudgeAsk:   judge_q <= cut_done_i ? JudgeDone : JudgeAsk;
        default:    judge_q <= JudgeDone;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      bank_q <= 1'b0;
      list_len_q <= '0;
      sub_len_q <= '0;
      cycle_time_q <= '0;
      reached_q <= 1'b0;
      halt_q <= 1'b0;
    end else begin
      if (flush_i) begin
        halt_q <= 1'b1;
      end else if (restart_i) begin
        bank_q <= restart_bank_i;
        list_len_q <= restart_list_len_i;
        sub_len_q <= restart_sub_len_i;
        cycle_time_q <= restart_cycle_i;
        if (!restart_run_i) begin
          running_q <= 1'b0;
          reached_q <= 1'b0;
          halt_q <= 1'b0;
        end
      end else if (ff_done) begin
        running_q <= 1'b1;
        reached_q <= restart_new_q;
        halt_q <= 1'b0;
      end else if (switch_now) begin
        running_q <= 1'b1;
        bank_q <= ~bank_q;
        list_len_q <= pend_list_len_i;
        sub_len_q <= pend_sub_len_i;
        cycle_time_q <= pend_cycle_i;
        reached_q <= 1'b1;
      end else if (!pend_valid_i) begin
        reached_q <= 1'b0;
      end
    end
  end

  assign switch_o  = switch_now;
  assign running_o = running_q;

  // Fetch
  typedef enum logic [1:0] {
    FetchIdle,
    FetchMain,
    FetchSub
  } fetch_state_e;

  fetch_state_e fetch_state_q;
  logic [MainWidth-1:0] main_index_q;
  logic [SubSelWidth-1:0] sub_sel_q;
  logic [SubIdxWidth-1:0] sub_index_q;
  logic [7:0] repeats_left_q;
  logic fetch_wait_q;
  logic fetch_req;
  logic [AddrWidth-1:0] fetch_addr;
  logic restart;
  logic cycle_cut;
  logic walk_clear;

  logic leaf_push, leaf_valid, leaf_pop, leaf_ready;
  leaf_t leaf_in, leaf_out;
  logic [$clog2(LeafDepth+1)-1:0] leaf_count;

  logic main_last, sub_last, pass_last;
  logic [5:0] sel_sub_len;

  assign restart = switch_now || cycle_cut;
  assign walk_clear = restart || flush_i || ff_done;
  assign sel_sub_len = sub_len_q[sub_sel_q];
  assign main_last = main_index_q == MainWidth'(list_len_q - 10'd1);
  assign sub_last = sub_index_q == SubIdxWidth'(sel_sub_len - 6'd1);
  assign pass_last = repeats_left_q == 8'd1;

  // The read is issued from registered state only, and a restart in the same
  // cycle simply drops its data, to keep the loop compare off the RAM pins.
  assign fetch_req = (fetch_state_q != FetchIdle) && !fetch_wait_q && (leaf_count < ($clog2(
      LeafDepth + 1
  ))'(LeafDepth));

  always_comb begin
    if (fetch_state_q == FetchSub) begin
      fetch_addr = {bank_q, EntryWidth'(MainDepth) + EntryWidth'({sub_sel_q, sub_index_q})};
    end else begin
      fetch_addr = {bank_q, EntryWidth'(main_index_q)};
    end
  end

  // Fast-forward after a restart, which has the RAM port while the fetch waits
  logic ff_req;
  logic ff_busy;
  logic [AddrWidth-1:0] ff_addr;
  logic ff_in_sub;
  logic [MainWidth-1:0] ff_main_index;
  logic [SubSelWidth-1:0] ff_sub_sel;
  logic [SubIdxWidth-1:0] ff_sub_index;
  logic [7:0] ff_repeats_left;
  logic [31:0] ff_offset;

  omp_gcl_ffwd #(
      .CFG(CFG)
  ) u_ffwd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (flush_i),
      .start_i       (restart_i && restart_run_i),
      .bank_i        (restart_bank_i),
      .list_len_i    (restart_list_len_i),
      .sub_len_i     (restart_sub_len_i),
      .sub_total_i   (sub_total_i),
      .target_i      (restart_target_i),
      .rd_req_o      (ff_req),
      .rd_addr_o     (ff_addr),
      .rd_op_i       (rd_op_i),
      .rd_sub_i      (rd_sub_i),
      .rd_repeat_i   (rd_repeat_i),
      .rd_interval_i (rd_interval_i),
      .busy_o        (ff_busy),
      .done_o        (ff_done),
      .in_sub_o      (ff_in_sub),
      .main_index_o  (ff_main_index),
      .sub_sel_o     (ff_sub_sel),
      .sub_index_o   (ff_sub_index),
      .repeats_left_o(ff_repeats_left),
      .offset_o      (ff_offset)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_new_q   <= 1'b0;
      restart_hold_q  <= 1'b0;
      restart_start_q <= '0;
    end else if (restart_i) begin
      restart_new_q   <= restart_new_i;
      restart_hold_q  <= restart_hold_i;
      restart_start_q <= restart_start_i;
    end
  end

  assign rd_req_o  = fetch_req || ff_req;
  assign rd_addr_o = ff_busy ? ff_addr : fetch_addr;
  assign resumed_o = ff_done;

  always_comb begin
    leaf_in.gates = rd_gates_i;
    leaf_in.op = rd_op_i;
    leaf_in.interval = rd_interval_i;
    if (fetch_state_q == FetchSub) begin
      leaf_in.last = sub_last && pass_last && main_last;
    end else begin
      leaf_in.last = main_last;
    end
  end

  assign leaf_push = fetch_wait_q && !walk_clear &&
      ((fetch_state_q == FetchSub) || (rd_op_i != OpCallSubList));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_state_q <= FetchIdle;
      main_index_q <= '0;
      sub_sel_q <= '0;
      sub_index_q <= '0;
      repeats_left_q <= '0;
      fetch_wait_q <= 1'b0;
    end else if (flush_i) begin
      fetch_state_q <= FetchIdle;
      fetch_wait_q  <= 1'b0;
    end else if (ff_done) begin
      fetch_state_q <= ff_in_sub ? FetchSub : FetchMain;
      main_index_q <= ff_main_index;
      sub_sel_q <= ff_sub_sel;
      sub_index_q <= ff_sub_index;
      repeats_left_q <= ff_repeats_left;
      fetch_wait_q <= 1'b0;
    end else if (restart) begin
      fetch_state_q <= FetchMain;
      main_index_q  <= '0;
      fetch_wait_q  <= 1'b0;
    end else begin
      fetch_wait_q <= fetch_req;
      if (fetch_wait_q) begin
        if (fetch_state_q == FetchMain) begin
          if (rd_op_i == OpCallSubList) begin
            fetch_state_q <= FetchSub;
            sub_sel_q <= rd_sub_i;
            sub_index_q <= '0;
            repeats_left_q <= rd_repeat_i;
          end else begin
            main_index_q <= main_last ? '0 : main_index_q + 1'b1;
          end
        end else if (sub_last) begin
          sub_index_q <= '0;
          if (pass_last) begin
            fetch_state_q <= FetchMain;
            main_index_q  <= main_last ? '0 : main_index_q + 1'b1;
          end else begin
            repeats_left_q <= repeats_left_q - 1'b1;
          end
        end else begin
          sub_index_q <= sub_index_q + 1'b1;
        end
      end
    end
  end

  omp_fifo #(
      .Width($bits(leaf_t)),
      .Depth(LeafDepth),
      .RegisteredOut(1'b1)
  ) u_leaf_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (walk_clear),
      .in_valid_i (leaf_push),
      .in_ready_o (leaf_ready),
      .in_data_i  (leaf_in),
      .out_valid_o(leaf_valid),
      .out_ready_i(leaf_pop),
      .out_data_o (leaf_out),
      .count_o    (leaf_count)
  );

  // Offset loop
  omp_time_t cycle_start_q;
  omp_time_t next_start_q;
  logic next_ok_q;
  logic launch_q;
  logic [AddStages-1:0] next_tag_q;
  logic next_add_valid;
  omp_time_t next_add_time;
  logic [31:0] offset_q;
  logic first_q, cct_q;
  logic check_q;
  logic [32:0] sum_q;
  logic check_last_q;
  logic cycle_end, wrap, new_cycle;
  logic issue;
  logic credit_ok;
  logic [AddStages-1:0] event_tag_q;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic [2:0] in_flight;
  logic hold_wrap_q;

  // After a restart into a cycle start that the extension covers, the entry
  // in force ends the cycle, so the old list shows its last state until CCT.
  assign cycle_end = (sum_q >= {1'b0, cycle_time_q}) || hold_wrap_q;
  assign wrap = check_q && (cycle_end || check_last_q);
  assign new_cycle = wrap && next_ok_q && !switch_now && !flush_i;
  assign cycle_cut = new_cycle && !check_last_q;

  always_comb begin
    in_flight = '0;
    for (int unsigned s = 0; s < AddStages; s++) begin
      in_flight = in_flight + 3'(event_tag_q[s]);
    end
  end

  assign credit_ok = (out_count + in_flight) < 3'(OutDepth);
  assign issue = running_q && !halt_q && !check_q && leaf_valid && credit_ok && !switch_now &&
      !flush_i;
  assign leaf_pop = issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_start_q <= '0;
      next_start_q <= '0;
      next_ok_q <= 1'b0;
      launch_q <= 1'b0;
      next_tag_q <= '0;
      offset_q <= '0;
      first_q <= 1'b0;
      cct_q <= 1'b0;
      check_q <= 1'b0;
      sum_q <= '0;
      check_last_q <= 1'b0;
      hold_wrap_q <= 1'b0;
    end else begin
      launch_q <= 1'b0;
      if (flush_i) begin
        next_ok_q <= 1'b0;
        next_tag_q <= '0;
        check_q <= 1'b0;
        hold_wrap_q <= 1'b0;
      end else if (ff_done) begin
        cycle_start_q <= restart_start_q;
        next_ok_q <= 1'b0;
        launch_q <= 1'b1;
        next_tag_q <= '0;
        offset_q <= restart_hold_q ? '0 : ff_offset;
        first_q <= restart_new_q || (!restart_hold_q && (ff_offset == '0));
        cct_q <= restart_new_q;
        check_q <= 1'b0;
        hold_wrap_q <= restart_hold_q;
      end else if (switch_now) begin
        cycle_start_q <= pend_cct_i;
        next_ok_q <= 1'b0;
        launch_q <= 1'b1;
        next_tag_q <= '0;
        offset_q <= '0;
        first_q <= 1'b1;
        cct_q <= 1'b1;
        check_q <= 1'b0;
        hold_wrap_q <= 1'b0;
      end else begin
        next_tag_q <= {next_tag_q[AddStages-2:0], launch_q};
        if (next_add_valid && next_tag_q[AddStages-1]) begin
          next_start_q <= next_add_time;
          next_ok_q <= 1'b1;
        end

        if (issue) begin
          sum_q <= {1'b0, offset_q} + {1'b0, leaf_out.interval};
          check_last_q <= leaf_out.last;
          check_q <= 1'b1;
          first_q <= 1'b0;
          cct_q <= 1'b0;
        end else if (check_q && !wrap) begin
          offset_q <= sum_q[31:0];
          check_q  <= 1'b0;
        end else if (new_cycle) begin
          cycle_start_q <= next_start_q;
          next_ok_q <= 1'b0;
          launch_q <= 1'b1;
          next_tag_q <= '0;
          offset_q <= '0;
          first_q <= 1'b1;
          check_q <= 1'b0;
          hold_wrap_q <= 1'b0;
        end
      end
    end
  end

  omp_time_add u_next_start (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (launch_q),
      .time_i    (cycle_start_q),
      .interval_i(cycle_time_q),
      .valid_o   (next_add_valid),
      .time_o    (next_add_time)
  );

  // Absolute event time
  side_t side_in;
  side_t [AddStages-1:0] side_q;
  logic event_add_valid;
  omp_time_t event_add_time;

  assign side_in.gates = leaf_out.gates;
  assign side_in.op = leaf_out.op;
  assign side_in.first = first_q;
  assign side_in.cct = cct_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_tag_q <= '0;
    end else if (switch_now || flush_i) begin
      event_tag_q <= '0;
    end else begin
      event_tag_q <= {event_tag_q[AddStages-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    side_q[0] <= side_in;
    for (int unsigned s = 1; s < AddStages; s++) begin
      side_q[s] <= side_q[s-1];
    end
  end

  omp_time_add u_event_time (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (issue),
      .time_i    (cycle_start_q),
      .interval_i(offset_q),
      .valid_o   (event_add_valid),
      .time_o    (event_add_time)
  );

  // Output queue and head
  omp_gcl_event_t out_in, out_head, head_q;
  logic out_push, out_ready, out_valid, out_pop;
  logic handover;
  logic head_write;

  assign out_in.at = event_add_time;
  assign out_in.gates = side_q[AddStages-1].gates;
  assign out_in.op = side_q[AddStages-1].op;
  assign out_in.first = side_q[AddStages-1].first;
  assign out_in.cct = side_q[AddStages-1].cct;
  assign out_push = event_add_valid && event_tag_q[AddStages-1] && !switch_now && !flush_i;

  omp_fifo #(
      .Width($bits(omp_gcl_event_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (switch_now || flush_i),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign out_pop = out_valid && (!head_valid_q || handover) && !switch_now && !flush_i;
  assign head_write = out_pop || handover || switch_now || flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (switch_now || flush_i) begin
      head_valid_q <= 1'b0;
    end else if (out_pop) begin
      head_valid_q <= 1'b1;
    end else if (handover) begin
      head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_pop) begin
      head_q <= out_head;
    end
  end

  // Horizon limit, three cycles behind the time so it errs early
  logic [31:0] horizon_q;
  logic limit_valid;
  omp_time_t limit_time;
  logic [31:0] frame_ns;

  always_comb begin
    case (speed_i)
      Speed1G:  frame_ns = Horizon1G;
      Speed2G5: frame_ns = Horizon2G5;
      default:  frame_ns = Horizon10G;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      horizon_q <= '0;
    end else begin
      horizon_q <= frame_ns + 32'(egress_latency_i) + HorizonSlackNs;
    end
  end

  omp_time_add u_limit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (1'b1),
      .time_i    (ptp_time_i),
      .interval_i(horizon_q),
      .valid_o   (limit_valid),
      .time_o    (limit_time)
  );

  // Head compares, seconds and nanoseconds apart, joined in the next cycle
  logic sec_lt_limit_q, sec_eq_limit_q, ns_le_limit_q, limit_ok_q;
  logic sec_gt_cct_q, sec_eq_cct_q, ns_ge_cct_q;
  logic sec_gt_ext_q, sec_eq_ext_q, ns_ge_ext_q;
  logic inside_horizon;
  logic head_before_cct;
  omp_time_t last_at_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_ok_q   <= 1'b0;
      limit_ok_q <= 1'b0;
    end else begin
      cmp_ok_q   <= head_valid_q && !head_write;
      limit_ok_q <= limit_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    sec_lt_limit_q <= head_q.at.sec < limit_time.sec;
    sec_eq_limit_q <= head_q.at.sec == limit_time.sec;
    ns_le_limit_q <= head_q.at.ns <= limit_time.ns;
    sec_gt_cct_q <= head_q.at.sec > pend_cct_i.sec;
    sec_eq_cct_q <= head_q.at.sec == pend_cct_i.sec;
    ns_ge_cct_q <= head_q.at.ns >= pend_cct_i.ns;
    sec_gt_ext_q <= head_q.at.sec > pend_limit_i.sec;
    sec_eq_ext_q <= head_q.at.sec == pend_limit_i.sec;
    ns_ge_ext_q <= head_q.at.ns >= pend_limit_i.ns;
  end

  assign inside_horizon = limit_ok_q && (sec_lt_limit_q || (sec_eq_limit_q && ns_le_limit_q));
  assign head_at_cct = sec_gt_cct_q || (sec_eq_cct_q && ns_ge_cct_q);
  assign head_covered = head_q.first && (sec_gt_ext_q || (sec_eq_ext_q && ns_ge_ext_q));
  assign head_before_cct = !pend_valid_i || reached_q ||
      (pend_seen && !head_at_cct && !head_covered);

  assign event_valid_o = head_valid_q && cmp_ok_q && inside_horizon && !judging &&
      !(pend_active && (head_at_cct || head_covered));
  assign event_o = head_q;
  assign handover = event_valid_o && event_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_at_q <= '0;
    end else if (flush_i) begin
      last_at_q <= ptp_time_i;
    end else if (handover) begin
      last_at_q <= head_q.at;
    end
  end

  // Conservative when the next event is not at the head yet
  assign walk_pos_o = (head_valid_q && cmp_ok_q && head_before_cct) ? head_q.at : last_at_q;

`ifndef SYNTHESIS
  logic handed_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_any_q <= 1'b0;
    end else if (flush_i) begin
      handed_any_q <= 1'b0;
    end else if (handover) begin
      handed_any_q <= 1'b1;
    end
  end

  function automatic logic time_before(omp_time_t a, omp_time_t b);
    return (a.sec < b.sec) || ((a.sec == b.sec) && (a.ns < b.ns));
  endfunction

  event_times_increase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handover && handed_any_q |-> time_before(
      last_at_q, event_o.at
  ));
  no_old_event_at_cct_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handover && pend_valid_i && !reached_q |-> time_before(
      event_o.at, pend_cct_i
  ));
  one_event_per_two_cycles_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handover |=> !handover);
  // An offer is withdrawn, never changed, for a switch, a flush or the
  // judgement of a new pending change
  event_valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_o && !event_ready_i && !switch_now && !flush_i |=> (event_valid_o && $stable(
      event_o
  )) || judging);
  no_handover_while_judging_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) judging |-> !handover);
  no_covered_old_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handover && pend_active |-> !head_covered);
  halted_walker_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_q |-> !issue && !fetch_req);
  restart_only_when_halted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_i |-> halt_q && !ff_busy);
  event_op_flat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_o |-> event_o.op != OpCallSubList);
  cct_event_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_valid_o && event_o.cct |-> event_o.first);
  leaf_push_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leaf_push |-> leaf_ready);
  out_push_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_ready);
  offset_inside_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> offset_q < cycle_time_q);
  adders_agree_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_tag_q[AddStages-1] |-> event_add_valid);
`endif

endmodule
