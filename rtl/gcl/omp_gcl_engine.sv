// Gate list engine
//
// The list RAM holds the admin and operational banks. The walker expands the
// operational list into flat events ahead of time, and the scheduler queues
// and applies them and tells selection how long each gate stays open. Config
// changes are checked, timed and handed to the walker by the control block,
// which also restarts the walker and flushes the scheduler on a time step.
module omp_gcl_engine
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  omp_gcl_ctrl_t                   ctrl_i,
    input  omp_speed_e                      speed_i,
    input  omp_time_t                       ptp_time_i,
    input  omp_tbl_req_t                    tbl_req_i,
    output omp_tbl_rsp_t                    tbl_rsp_o,
    output omp_cc_req_t                     cc_req_o,
    input  omp_cc_rsp_t                     cc_rsp_i,
    output omp_gate_view_t                  gate_o,
    output logic           [NumClasses-1:0] wire_gates_o,
    output omp_gcl_info_t                   info_o,
    output omp_gcl_evt_t                    evt_o
);

  localparam int unsigned SubCount = CFG.sub_list_count;
  localparam int unsigned Entries = CFG.main_list_depth + SubCount * CFG.sub_list_depth;
  localparam int unsigned AddrWidth = $clog2(Entries) + 1;
  localparam int unsigned SubSelWidth = $clog2(SubCount);
  localparam int unsigned SubTotalWidth = 32 + $clog2(CFG.sub_list_depth);

  // List RAM
  logic rd_req;
  logic [AddrWidth-1:0] rd_addr;
  omp_gcl_op_e rd_op;
  logic [NumClasses-1:0] rd_gates;
  logic [SubSelWidth-1:0] rd_sub;
  logic [7:0] rd_repeat;
  logic [31:0] rd_interval;
  logic check_start, check_done, check_ok;
  logic admin_hold;
  logic admin_lock;
  logic withdraw;
  logic swap;
  logic oper_bank;
  logic busy;
  logic [1:0][SubCount-1:0][SubTotalWidth-1:0] totals;
  logic [SubCount-1:0][SubTotalWidth-1:0] sub_total;
  logic [SubCount-1:0][SubTotalWidth-1:0] pend_total;
  logic [SubCount-1:0][SubTotalWidth-1:0] restart_total;
  logic [9:0] pend_list_len;
  logic [9:0] check_list_len;
  logic [SubCount-1:0][5:0] check_sub_len;
  logic [SubCount-1:0][5:0] pend_sub_len;

  omp_gcl_lists #(
      .CFG(CFG)
  ) u_lists (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tbl_req_i       (tbl_req_i),
      .tbl_rsp_o       (tbl_rsp_o),
      .admin_hold_i    (admin_hold),
      .admin_lock_i    (admin_lock),
      .withdraw_o      (withdraw),
      .rd_req_i        (rd_req),
      .rd_addr_i       (rd_addr),
      .rd_op_o         (rd_op),
      .rd_gates_o      (rd_gates),
      .rd_sub_o        (rd_sub),
      .rd_repeat_o     (rd_repeat),
      .rd_interval_o   (rd_interval),
      .check_start_i   (check_start),
      .check_list_len_i(check_list_len),
      .check_sub_len_i (check_sub_len),
      .check_done_o    (check_done),
      .check_ok_o      (check_ok),
      .swap_i          (swap),
      .oper_bank_o     (oper_bank),
      .busy_o          (busy),
      .sub_total_o     (totals)
  );

  // PTP time enters through a register, because the first arithmetic on it
  // in every part of the engine would otherwise share a stage with the
  // input delay. The lookaheads count this stage.
  omp_time_t ptp_time_q;

  always_ff @(posedge clk_i) begin
    ptp_time_q <= ptp_time_i;
  end

  // Time steps
  logic step;

  omp_gcl_step u_step (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ptp_time_i (ptp_time_q),
      .threshold_i(ctrl_i.step_threshold),
      .step_o     (step)
  );

  // Config change control
  logic pend_valid;
  omp_time_t pend_cct;
  logic [31:0] pend_cycle;
  logic walker_switch;
  logic cct_applied;
  logic cap_valid;
  logic cap_first;
  omp_time_t cap_time;
  logic running;
  logic [NumClasses-1:0] oper_gates;
  logic config_error, config_changed;
  logic walker_running;
  logic judged;
  logic resumed;
  logic applied;
  omp_time_t pend_limit;
  logic flush;
  logic restart;
  logic restart_run;
  logic restart_new;
  logic restart_hold;
  omp_time_t restart_start;
  logic [31:0] restart_target;
  logic restart_bank;
  logic [9:0] restart_list_len;
  logic [SubCount-1:0][5:0] restart_sub_len;
  logic [31:0] restart_cycle;
  logic restarting;
  logic restarting_next;
  logic restarted;

  omp_gcl_control #(
      .CFG(CFG)
  ) u_control (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctrl_i            (ctrl_i),
      .ptp_time_i        (ptp_time_q),
      .check_start_o     (check_start),
      .check_list_len_o  (check_list_len),
      .check_sub_len_o   (check_sub_len),
      .admin_hold_o      (admin_hold),
      .admin_lock_o      (admin_lock),
      .withdraw_i        (withdraw),
      .check_done_i      (check_done),
      .check_ok_i        (check_ok),
      .busy_i            (busy),
      .swap_o            (swap),
      .cc_req_o          (cc_req_o),
      .cc_rsp_i          (cc_rsp_i),
      .pend_valid_o      (pend_valid),
      .pend_cct_o        (pend_cct),
      .pend_cycle_o      (pend_cycle),
      .pend_list_len_o   (pend_list_len),
      .pend_sub_len_o    (pend_sub_len),
      .switch_i          (walker_switch),
      .cct_applied_i     (cct_applied),
      .cap_valid_o       (cap_valid),
      .cap_first_o       (cap_first),
      .cap_time_o        (cap_time),
      .running_o         (running),
      .oper_gates_i      (oper_gates),
      .info_o            (info_o),
      .config_error_o    (config_error),
      .config_changed_o  (config_changed),
      .step_i            (step),
      .walker_running_i  (walker_running),
      .oper_bank_i       (oper_bank),
      .judged_i          (judged),
      .resumed_i         (resumed),
      .applied_i         (applied),
      .pend_limit_o      (pend_limit),
      .flush_o           (flush),
      .restart_o         (restart),
      .restart_run_o     (restart_run),
      .restart_new_o     (restart_new),
      .restart_hold_o    (restart_hold),
      .restart_start_o   (restart_start),
      .restart_target_o  (restart_target),
      .restart_bank_o    (restart_bank),
      .restart_list_len_o(restart_list_len),
      .restart_sub_len_o (restart_sub_len),
      .restart_cycle_o   (restart_cycle),
      .restarting_o      (restarting),
      .restarting_next_o (restarting_next),
      .restarted_o       (restarted)
  );

  // Walker
  logic cut_req, cut_done, cut_hit, sched_idle;
  logic event_valid, event_ready;
  omp_gcl_event_t event_flat;
  omp_time_t walk_pos;

  omp_gcl_walker #(
      .CFG(CFG)
  ) u_walker (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ptp_time_i        (ptp_time_q),
      .speed_i           (speed_i),
      .egress_latency_i  (ctrl_i.egress_latency),
      .pend_valid_i      (pend_valid),
      .pend_cct_i        (pend_cct),
      .pend_cycle_i      (pend_cycle),
      .pend_list_len_i   (pend_list_len),
      .pend_sub_len_i    (pend_sub_len),
      .pend_limit_i      (pend_limit),
      .judged_o          (judged),
      .cut_req_o         (cut_req),
      .sched_idle_i      (sched_idle),
      .cut_done_i        (cut_done),
      .cut_hit_i         (cut_hit),
      .flush_i           (flush),
      .restart_i         (restart),
      .restart_run_i     (restart_run),
      .restart_new_i     (restart_new),
      .restart_hold_i    (restart_hold),
      .restart_start_i   (restart_start),
      .restart_target_i  (restart_target),
      .restart_bank_i    (restart_bank),
      .restart_list_len_i(restart_list_len),
      .restart_sub_len_i (restart_sub_len),
      .restart_cycle_i   (restart_cycle),
      .sub_total_i       (restart_total),
      .resumed_o         (resumed),
      .switch_o          (walker_switch),
      .running_o         (walker_running),
      .rd_req_o          (rd_req),
      .rd_addr_o         (rd_addr),
      .rd_op_i           (rd_op),
      .rd_gates_i        (rd_gates),
      .rd_sub_i          (rd_sub),
      .rd_repeat_i       (rd_repeat),
      .rd_interval_i     (rd_interval),
      .event_valid_o     (event_valid),
      .event_ready_i     (event_ready),
      .event_o           (event_flat),
      .walk_pos_o        (walk_pos)
  );

  // Totals of the operational list, and of the pending one from its check.
  // A restart into the pending list reads the latter.
  assign sub_total = totals[0];
  assign pend_total = totals[1];
  assign restart_total = restart_new ? pend_total : sub_total;

  // Scheduler
  logic [NumClasses-1:0] open;
  logic [NumClasses-1:0][31:0] open_ns;
  logic hold;

  omp_gcl_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ptp_time_i      (ptp_time_q),
      .speed_i         (speed_i),
      .egress_latency_i(ctrl_i.egress_latency),
      .gate_enable_i   (ctrl_i.gate_enable),
      .running_i       (running),
      .idle_gates_i    (ctrl_i.admin_gate_states),
      .flush_i         (flush),
      .view_zero_i     (restarting_next),
      .cut_req_i       (cut_req),
      .cut_limit_i     (pend_limit),
      .cut_done_o      (cut_done),
      .cut_hit_o       (cut_hit),
      .idle_o          (sched_idle),
      .applied_o       (applied),
      .event_valid_i   (event_valid),
      .event_ready_o   (event_ready),
      .event_i         (event_flat),
      .walk_pos_i      (walk_pos),
      .cap_valid_i     (cap_valid),
      .cap_first_i     (cap_first),
      .cap_time_i      (cap_time),
      .cct_applied_o   (cct_applied),
      .open_o          (open),
      .open_ns_o       (open_ns),
      .hold_o          (hold),
      .wire_gates_o    (wire_gates_o),
      .oper_gates_o    (oper_gates)
  );

  // Gate view. Open times read zero while the walker restarts, because the
  // queue behind them has been flushed. The scheduler clears them in its
  // output register, which keeps the restart state's fan-out off the
  // guard band adders of selection.
  assign gate_o.open = open;
  assign gate_o.open_ns = open_ns;
  assign gate_o.hold = hold;
  assign gate_o.restarting = restarting;
  assign gate_o.changed = cct_applied;
  assign gate_o.restarted = restarted;
  assign gate_o.oper_cycle_time = info_o.oper_cycle_time;

  assign evt_o.config_changed = config_changed;
  assign evt_o.config_error = config_error;
  assign evt_o.time_step = step;

`ifndef SYNTHESIS
  walker_bank_follows_swap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      swap |=> !rd_req || (rd_addr[AddrWidth-1] == oper_bank));
  open_ns_zero_in_restart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restarting |-> open_ns == '0);
  restart_begins_with_flush_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(restarting) |-> flush);
  cut_only_for_pending_change_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_req |-> info_o.config_pending && !restarting);
  running_list_has_walker_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running |-> walker_running);
  stopped_list_stops_walker_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(running) |-> !walker_running);
`endif

endmodule
