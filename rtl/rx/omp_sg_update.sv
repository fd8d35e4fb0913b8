// Stream gate updater and the per-instance run state
//
// Every instance holds its next event (time, kind and list entry) in flops.
// A visit pointer takes one instance a cycle. When the event's time has come
// within SgLeadNs of the PTP time the event is applied: the state moves to the
// previous slot, the entry becomes current, and the two adders and a compare
// form the following event, whose entry is read from the list RAM. A pending
// config change is judged at each visit. Once it cuts off the next event, the
// first entry of the new list is fetched beside that event and the change
// takes its place, so a change that is dropped leaves the old list's event.
module omp_sg_update
  import omp_pkg::*;
  import omp_sg_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg,
    localparam int unsigned NumGates = CFG.num_stream_gates
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  omp_time_t                    lead_time_i,
    input  omp_sg_admin_t [NumGates-1:0] admin_i,
    input  logic          [NumGates-1:0] hold_i,
    input  omp_sg_cmd_t                  cmd_i,
    output logic                         ram_req_o,
    output omp_sg_addr_t                 ram_addr_o,
    input  omp_sg_entry_t                ram_rdata_i,
    output omp_sg_inst_t  [NumGates-1:0] inst_o,
    output logic                         changed_o
);

  localparam int unsigned GateWidth = StreamGateWidth;
  localparam logic [GateWidth-1:0] LastGate = GateWidth'(NumGates - 1);

  // Instance state
  logic                              run_q      [NumGates];
  logic                              pend_q     [NumGates];
  logic                              busy_q     [NumGates];
  logic                              sel_q      [NumGates];
  logic                              nxt_valid_q[NumGates];
  omp_sg_params_t                    oper_q     [NumGates];
  omp_sg_params_t                    pend_par_q [NumGates];
  omp_time_t                         cct_q      [NumGates];
  omp_time_t                         early_q    [NumGates];
  omp_sg_gate_t                      cur_q      [NumGates];
  omp_sg_gate_t                      prev_q     [NumGates];
  omp_time_t                         eff_q      [NumGates];
  omp_time_t                         nxt_time_q [NumGates];
  omp_sg_entry_t                     nxt_entry_q[NumGates];
  logic           [SgIndexWidth-1:0] nxt_index_q[NumGates];
  omp_sg_ev_e                        nxt_ev_q   [NumGates];
  omp_time_t                         cycle_q    [NumGates];
  logic                              chg_ready_q[NumGates];
  omp_sg_entry_t                     chg_entry_q[NumGates];

  // Visit and snapshot
  logic           [   GateWidth-1:0] visit_q;
  logic                              visit_ok;
  logic                              s1_valid_q;
  logic           [   GateWidth-1:0] s1_gate_q;
  omp_time_t                         s1_lead_q;
  omp_time_t                         s1_time_q;
  omp_time_t                         s1_thr_q;
  omp_sg_entry_t                     s1_entry_q;
  logic           [SgIndexWidth-1:0] s1_index_q;
  omp_sg_ev_e                        s1_ev_q;

  assign visit_ok = admin_i[visit_q].enable && !hold_i[visit_q] && !busy_q[visit_q]
      && (pend_q[visit_q] || (run_q[visit_q] && oper_q[visit_q].len != '0))
      && !(cmd_i.op != CmdNone && cmd_i.gate == visit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visit_q    <= '0;
      s1_valid_q <= 1'b0;
    end else begin
      visit_q    <= (visit_q == LastGate) ? '0 : visit_q + 1'b1;
      s1_valid_q <= visit_ok;
    end
  end

  // The event to judge: the fetched change, or the list's own next event
  always_ff @(posedge clk_i) begin
    if (visit_ok) begin
      s1_gate_q <= visit_q;
      s1_lead_q <= lead_time_i;
      s1_thr_q  <= (nxt_ev_q[visit_q] == EvCycleStart) ? early_q[visit_q] : cct_q[visit_q];
      if (chg_ready_q[visit_q]) begin
        s1_time_q  <= cct_q[visit_q];
        s1_entry_q <= chg_entry_q[visit_q];
        s1_index_q <= '0;
        s1_ev_q    <= EvChange;
      end else begin
        s1_time_q  <= nxt_time_q[visit_q];
        s1_entry_q <= nxt_entry_q[visit_q];
        s1_index_q <= nxt_index_q[visit_q];
        s1_ev_q    <= nxt_ev_q[visit_q];
      end
    end
  end

  // Compare halves: due is lead >= next, cut is next >= threshold
  logic                             s2_valid_q;
  logic          [   GateWidth-1:0] s2_gate_q;
  omp_time_t                        s2_time_q;
  omp_sg_entry_t                    s2_entry_q;
  logic          [SgIndexWidth-1:0] s2_index_q;
  omp_sg_ev_e                       s2_ev_q;
  omp_time_t                        s2_cycle_start_q;
  logic          [            31:0] s2_cycle_q;
  omp_time_t                        s2_new_cycle_q;
  logic s2_due_gt_q, s2_due_eq_q, s2_due_ge_q;
  logic s2_cut_gt_q, s2_cut_eq_q, s2_cut_ge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_gate_q   <= s1_gate_q;
      s2_time_q   <= s1_time_q;
      s2_entry_q  <= s1_entry_q;
      s2_index_q  <= s1_index_q;
      s2_ev_q     <= s1_ev_q;
      s2_due_gt_q <= s1_lead_q.sec > s1_time_q.sec;
      s2_due_eq_q <= s1_lead_q.sec == s1_time_q.sec;
      s2_due_ge_q <= s1_lead_q.ns >= s1_time_q.ns;
      s2_cut_gt_q <= s1_time_q.sec > s1_thr_q.sec;
      s2_cut_eq_q <= s1_time_q.sec == s1_thr_q.sec;
      s2_cut_ge_q <= s1_time_q.ns >= s1_thr_q.ns;
    end
  end

  // Cycle adder operands, a stage early. The instance is busy from the visit
  // on, so no command can change them before the act stage, and a change that
  // a disable drops in between never launches. The cycle start that the act
  // writes back has a flop of its own, to keep the 16 write ports off the
  // adder's input.
  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_cycle_start_q <= (s1_ev_q == EvEntry) ? cycle_q[s1_gate_q] : s1_time_q;
      s2_cycle_q <= (s1_ev_q == EvChange) ? pend_par_q[s1_gate_q].cycle : oper_q[s1_gate_q].cycle;
      if (s1_ev_q != EvEntry) begin
        s2_new_cycle_q <= s1_time_q;
      end
    end
  end

  // Act: fetch the change, or apply the event
  logic      [ GateWidth-1:0] act_gate;
  logic                       due;
  logic                       cut;
  logic                       change_ready;
  logic                       fetch;
  logic                       apply;
  logic                       apply_change;
  logic                       list_goes_on;
  logic                       launch;
  logic                       advance;
  logic      [SgLenWidth-1:0] act_len;
  logic                       act_sel;
  omp_time_t                  act_cycle_start;

  assign act_gate = s2_gate_q;
  assign due = s2_due_gt_q || (s2_due_eq_q && s2_due_ge_q);
  assign cut = s2_cut_gt_q || (s2_cut_eq_q && s2_cut_ge_q);
  assign change_ready = chg_ready_q[act_gate];
  assign fetch = s2_valid_q && pend_q[act_gate] && !change_ready
      && (!run_q[act_gate] || !nxt_valid_q[act_gate] || cut);
  assign apply = s2_valid_q && !fetch && (change_ready || nxt_valid_q[act_gate]) && due;
  assign apply_change = apply && change_ready;
  assign act_len = apply_change ? pend_par_q[act_gate].len : oper_q[act_gate].len;
  assign act_sel = apply_change ? !sel_q[act_gate] : sel_q[act_gate];
  assign list_goes_on = !apply_change || (pend_par_q[act_gate].len != '0);
  assign advance = apply && list_goes_on;
  assign launch = fetch || advance;
  assign act_cycle_start = s2_cycle_start_q;

  // Following event: entry end and cycle end, three stages
  logic                         add_valid;
  logic                         cycle_add_valid;
  omp_time_t                    entry_end;
  omp_time_t                    cycle_end;
  logic                         sb_valid_q      [3];
  logic                         sb_fetch_q      [3];
  logic      [   GateWidth-1:0] sb_gate_q       [3];
  logic      [SgIndexWidth-1:0] sb_index_q      [3];
  logic                         sb_last_q       [3];
  logic                         sb_sel_q        [3];

  omp_time_add u_entry_end (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (advance),
      .time_i    (s2_time_q),
      .interval_i(s2_entry_q.interval),
      .valid_o   (add_valid),
      .time_o    (entry_end)
  );

  omp_time_add u_cycle_end (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (advance),
      .time_i    (act_cycle_start),
      .interval_i(s2_cycle_q),
      .valid_o   (cycle_add_valid),
      .time_o    (cycle_end)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < 3; k++) begin
        sb_valid_q[k] <= 1'b0;
      end
    end else begin
      sb_valid_q[0] <= launch;
      sb_valid_q[1] <= sb_valid_q[0];
      sb_valid_q[2] <= sb_valid_q[1];
    end
  end

  always_ff @(posedge clk_i) begin
    sb_fetch_q[0] <= fetch;
    sb_gate_q[0]  <= act_gate;
    sb_index_q[0] <= s2_index_q;
    sb_last_q[0]  <= SgLenWidth'(s2_index_q) + 1'b1 >= act_len;
    sb_sel_q[0]   <= fetch ? !sel_q[act_gate] : act_sel;
    for (int k = 1; k < 3; k++) begin
      sb_fetch_q[k] <= sb_fetch_q[k-1];
      sb_gate_q[k]  <= sb_gate_q[k-1];
      sb_index_q[k] <= sb_index_q[k-1];
      sb_last_q[k]  <= sb_last_q[k-1];
      sb_sel_q[k]   <= sb_sel_q[k-1];
    end
  end

  // Entry end against cycle end, halves
  logic                         s6_valid_q;
  logic                         s6_fetch_q;
  logic      [   GateWidth-1:0] s6_gate_q;
  logic      [SgIndexWidth-1:0] s6_index_q;
  logic                         s6_last_q;
  logic                         s6_sel_q;
  omp_time_t                    s6_entry_end_q;
  omp_time_t                    s6_cycle_end_q;
  logic s6_sec_lt_q, s6_sec_eq_q, s6_ns_lt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= sb_valid_q[2];
    end
  end

  always_ff @(posedge clk_i) begin
    if (sb_valid_q[2]) begin
      s6_fetch_q     <= sb_fetch_q[2];
      s6_gate_q      <= sb_gate_q[2];
      s6_index_q     <= sb_index_q[2];
      s6_last_q      <= sb_last_q[2];
      s6_sel_q       <= sb_sel_q[2];
      s6_entry_end_q <= entry_end;
      s6_cycle_end_q <= cycle_end;
      s6_sec_lt_q    <= entry_end.sec < cycle_end.sec;
      s6_sec_eq_q    <= entry_end.sec == cycle_end.sec;
      s6_ns_lt_q     <= entry_end.ns < cycle_end.ns;
    end
  end

  // Choose the following event and read its entry
  logic                          next_in_cycle;
  logic       [SgIndexWidth-1:0] next_index;
  logic                          s7_valid_q;
  logic                          s7_fetch_q;
  logic       [   GateWidth-1:0] s7_gate_q;
  logic       [SgIndexWidth-1:0] s7_index_q;
  omp_sg_ev_e                    s7_ev_q;
  omp_time_t                     s7_time_q;

  assign next_in_cycle = !s6_last_q && (s6_sec_lt_q || (s6_sec_eq_q && s6_ns_lt_q));
  assign next_index = (s6_fetch_q || !next_in_cycle) ? '0 : s6_index_q + 1'b1;

  assign ram_req_o = s6_valid_q;
  assign ram_addr_o.bank = s6_sel_q ? BankRun1 : BankRun0;
  assign ram_addr_o.gate = s6_gate_q;
  assign ram_addr_o.index = next_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= s6_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid_q) begin
      s7_fetch_q <= s6_fetch_q;
      s7_gate_q  <= s6_gate_q;
      s7_index_q <= next_index;
      s7_ev_q    <= next_in_cycle ? EvEntry : EvCycleStart;
      s7_time_q  <= next_in_cycle ? s6_entry_end_q : s6_cycle_end_q;
    end
  end

  // Instance flops: visits, the act stage, the write-back, commands, disable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      changed_o <= 1'b0;
      for (int g = 0; g < NumGates; g++) begin
        run_q[g]       <= 1'b0;
        pend_q[g]      <= 1'b0;
        busy_q[g]      <= 1'b0;
        sel_q[g]       <= 1'b0;
        nxt_valid_q[g] <= 1'b0;
        chg_ready_q[g] <= 1'b0;
        oper_q[g]      <= '0;
        cct_q[g]       <= '0;
      end
    end else begin
      changed_o <= apply_change || (cmd_i.op == CmdSwap);

      if (visit_ok) begin
        busy_q[visit_q] <= 1'b1;
      end

      if (s2_valid_q && !launch) begin
        busy_q[act_gate] <= 1'b0;
      end
      if (apply) begin
        nxt_valid_q[act_gate] <= 1'b0;
        chg_ready_q[act_gate] <= 1'b0;
        if (apply_change) begin
          oper_q[act_gate] <= pend_par_q[act_gate];
          sel_q[act_gate]  <= !sel_q[act_gate];
          pend_q[act_gate] <= 1'b0;
          run_q[act_gate]  <= 1'b1;
        end
      end

      if (s7_valid_q) begin
        busy_q[s7_gate_q] <= 1'b0;
        if (s7_fetch_q) begin
          chg_ready_q[s7_gate_q] <= pend_q[s7_gate_q];
        end else if (run_q[s7_gate_q]) begin
          nxt_valid_q[s7_gate_q] <= 1'b1;
        end
      end

      case (cmd_i.op)
        CmdPend: begin
          pend_q[cmd_i.gate] <= 1'b1;
          cct_q[cmd_i.gate]  <= cmd_i.cct;
          if (!run_q[cmd_i.gate]) begin
            nxt_valid_q[cmd_i.gate] <= 1'b0;
          end
        end
        CmdSwap: begin
          oper_q[cmd_i.gate]      <= pend_par_q[cmd_i.gate];
          sel_q[cmd_i.gate]       <= !sel_q[cmd_i.gate];
          pend_q[cmd_i.gate]      <= 1'b0;
          run_q[cmd_i.gate]       <= 1'b1;
          nxt_valid_q[cmd_i.gate] <= 1'b0;
          chg_ready_q[cmd_i.gate] <= 1'b0;
        end
        // A staged event is judged against the pending change again
        CmdStage: begin
          nxt_valid_q[cmd_i.gate] <= 1'b1;
          chg_ready_q[cmd_i.gate] <= 1'b0;
        end
        CmdDrop: begin
          pend_q[cmd_i.gate]      <= 1'b0;
          chg_ready_q[cmd_i.gate] <= 1'b0;
        end
        // A pending change stays and is fetched again, now as a first list
        CmdStop: begin
          run_q[cmd_i.gate]       <= 1'b0;
          nxt_valid_q[cmd_i.gate] <= 1'b0;
          chg_ready_q[cmd_i.gate] <= 1'b0;
        end
        default: ;
      endcase

      for (int g = 0; g < NumGates; g++) begin
        if (!admin_i[g].enable) begin
          run_q[g]       <= 1'b0;
          pend_q[g]      <= 1'b0;
          nxt_valid_q[g] <= 1'b0;
          chg_ready_q[g] <= 1'b0;
        end
      end
    end
  end

  // Instance data without reset, written under the flags above
  always_ff @(posedge clk_i) begin
    if (apply) begin
      prev_q[act_gate]  <= (run_q[act_gate] && oper_q[act_gate].len != '0) ? cur_q[act_gate]
                                                                          : admin_i[act_gate].gate;
      cur_q[act_gate] <= s2_entry_q.gate;
      eff_q[act_gate] <= s2_time_q;
      if (s2_ev_q != EvEntry) begin
        cycle_q[act_gate] <= s2_new_cycle_q;
      end
    end

    if (s7_valid_q && s7_fetch_q) begin
      chg_entry_q[s7_gate_q] <= ram_rdata_i;
    end else if (s7_valid_q) begin
      nxt_time_q[s7_gate_q]  <= s7_time_q;
      nxt_entry_q[s7_gate_q] <= ram_rdata_i;
      nxt_index_q[s7_gate_q] <= s7_index_q;
      nxt_ev_q[s7_gate_q]    <= s7_ev_q;
    end

    case (cmd_i.op)
      CmdPend: begin
        pend_par_q[cmd_i.gate] <= cmd_i.params;
        early_q[cmd_i.gate]    <= cmd_i.cct_early;
      end
      // A swap in a restart keeps the state in force, now from CCT on
      CmdSwap: begin
        if (!run_q[cmd_i.gate] || oper_q[cmd_i.gate].len == '0) begin
          cur_q[cmd_i.gate] <= admin_i[cmd_i.gate].gate;
        end
        prev_q[cmd_i.gate] <= (run_q[cmd_i.gate] && oper_q[cmd_i.gate].len != '0)
            ? cur_q[cmd_i.gate] : admin_i[cmd_i.gate].gate;
        eff_q[cmd_i.gate] <= cct_q[cmd_i.gate];
      end
      CmdStage: begin
        nxt_time_q[cmd_i.gate]  <= cmd_i.at;
        nxt_entry_q[cmd_i.gate] <= cmd_i.entry;
        nxt_index_q[cmd_i.gate] <= cmd_i.index;
        nxt_ev_q[cmd_i.gate]    <= cmd_i.ev;
        cycle_q[cmd_i.gate]     <= cmd_i.cycle_start;
      end
      default: ;
    endcase
  end

  for (genvar g = 0; g < NumGates; g++) begin : g_status
    assign inst_o[g].run = run_q[g];
    assign inst_o[g].pend = pend_q[g];
    assign inst_o[g].busy = busy_q[g];
    assign inst_o[g].run_sel = sel_q[g];
    assign inst_o[g].oper = oper_q[g];
    assign inst_o[g].cct = cct_q[g];
    assign inst_o[g].cur = cur_q[g];
    assign inst_o[g].prev = prev_q[g];
    assign inst_o[g].eff = eff_q[g];
  end

`ifndef SYNTHESIS
  // verilog_format: off
  pipeline_shorter_than_round_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s7_valid_q |-> busy_q[s7_gate_q]);
  no_command_on_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_i.op != CmdNone |-> !busy_q[cmd_i.gate]);
  running_has_event_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && run_q[act_gate] && !pend_q[act_gate] |-> nxt_valid_q[act_gate]);
  add_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      add_valid == (sb_valid_q[2] && !sb_fetch_q[2]) && cycle_add_valid == add_valid);
  act_not_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q |-> cmd_i.op == CmdNone || cmd_i.gate != act_gate);
  pend_on_free_instance_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_i.op == CmdPend |-> !pend_q[cmd_i.gate] && !chg_ready_q[cmd_i.gate]);
  change_only_when_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && chg_ready_q[act_gate] |-> pend_q[act_gate]);
  stopped_has_no_event_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_i.op == CmdStop |=> !run_q[$past(cmd_i.gate)] && !nxt_valid_q[$past(cmd_i.gate)]);
  dropped_change_keeps_event_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_i.op == CmdDrop && run_q[cmd_i.gate] && oper_q[cmd_i.gate].len != '0
      |-> nxt_valid_q[cmd_i.gate]);
  cycle_start_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply |-> s2_cycle_start_q == ((s2_ev_q == EvEntry) ? cycle_q[act_gate] : s2_time_q));
  new_cycle_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply && s2_ev_q != EvEntry |-> s2_new_cycle_q == s2_time_q);
  cycle_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance
      |-> s2_cycle_q == (apply_change ? pend_par_q[act_gate].cycle : oper_q[act_gate].cycle));
  // verilog_format: on
`endif

endmodule
