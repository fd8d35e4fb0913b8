// Stream gate config changes and time-step restarts, one instance at a time
//
// A config change first drops a change still pending on the instance, which
// it replaces, then copies the admin list into the spare run bank and checks
// every entry on the way, asks the calculator for ConfigChangeTime and hands
// the change to the updater as pending. A restart holds the instance, asks
// the calculator for the cycle start at or before the reference (or ahead of
// a pending change's extension window), walks the operational list from there
// to the entry in force and stages that entry as the instance's next event,
// due at once. A restart that the calculator answers with an error stops the
// list instead, and is counted like a refusal.
module omp_sg_config
  import omp_pkg::*;
  import omp_sg_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg,
    localparam int unsigned NumGates = CFG.num_stream_gates
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic          [       NumGates-1:0] change_i,
    input  logic                                time_step_i,
    input  omp_sg_admin_t [       NumGates-1:0] admin_i,
    input  omp_sg_inst_t  [       NumGates-1:0] inst_i,
    input  omp_time_t                           margin_time_i,
    input  omp_time_t                           lead_time_i,
    output logic                                ram_req_o,
    output logic                                ram_we_o,
    output omp_sg_addr_t                        ram_addr_o,
    output omp_sg_entry_t                       ram_wdata_o,
    input  logic                                ram_gnt_i,
    input  omp_sg_entry_t                       ram_rdata_i,
    output omp_cc_req_t                         cc_req_o,
    input  omp_cc_rsp_t                         cc_rsp_i,
    output logic          [       NumGates-1:0] hold_o,
    output logic          [       NumGates-1:0] queued_o,
    output omp_sg_cmd_t                         cmd_o,
    output logic                                refused_o,
    output logic          [StreamGateWidth-1:0] refused_gate_o
);

  localparam int unsigned GateWidth = StreamGateWidth;
  localparam int unsigned SumWidth = 32 + SgIndexWidth;
  localparam int unsigned MaxLen = CFG.stream_gate_depth;
  localparam logic [31:0] MinInterval = 32'(SgMinIntervalNs);
  localparam logic [33:0] Billion = 34'(NsPerSecond);

  typedef enum logic [4:0] {
    StIdle,
    StCfgDrop,
    StCfgRead,
    StCfgData,
    StCfgCheck,
    StCfgWrite,
    StCfgCalc,
    StCfgEarly,
    StCfgInstall,
    StRefuse,
    StRsWait,
    StRsCompare,
    StRsDecide,
    StRsEarly,
    StRsLimit,
    StRsSwap,
    StRsCalc,
    StRsCycle,
    StRsCycleWait,
    StRsRead,
    StRsData,
    StRsAdd,
    StRsJudge,
    StRsStage,
    StRsStop
  } state_e;

  state_e                          state_q;
  logic           [  NumGates-1:0] change_q;
  logic           [  NumGates-1:0] restart_q;
  logic           [ GateWidth-1:0] gate_q;
  omp_sg_params_t                  par_q;
  logic           [SgLenWidth-1:0] index_q;
  logic           [  SumWidth-1:0] sum_q;
  logic           [  SumWidth-1:0] end_q;
  logic           [  SumWidth-1:0] piece_q;
  logic                            inside_q;
  logic                            bad_q;
  logic                            clamp_q;
  omp_sg_entry_t                   entry_q;
  omp_time_t                       ref_q;
  omp_time_t                       cct_q;
  logic signed    [          34:0] early_ns_q;
  logic           [          31:0] oper_ext_q;
  logic           [          31:0] cct_ns_q;
  logic                            add_cycle_q;
  logic                            add_entry_q;
  logic           [          47:0] early_sec_q;
  omp_time_t                       start_q;
  omp_time_t                       at_q;
  omp_time_t                       cycle_end_q;
  omp_time_t                       entry_end_q;
  logic ref_gt_q, ref_eq_q, ref_ge_q;
  logic before_end_sec_q, same_sec_q, before_end_ns_q;
  logic past_cycle_sec_q, cycle_sec_eq_q, past_cycle_ns_q;
  logic limit_sec_gt_q, limit_sec_eq_q, limit_ns_gt_q;

  // Requests waiting
  logic                 pick_restart;
  logic                 pick_change;
  logic [GateWidth-1:0] restart_gate;
  logic [GateWidth-1:0] change_gate;

  always_comb begin
    pick_restart = 1'b0;
    restart_gate = '0;
    pick_change  = 1'b0;
    change_gate  = '0;
    for (int g = NumGates - 1; g >= 0; g--) begin
      if (restart_q[g]) begin
        pick_restart = 1'b1;
        restart_gate = GateWidth'(g);
      end
      if (change_q[g]) begin
        pick_change = 1'b1;
        change_gate = GateWidth'(g);
      end
    end
  end

  // Shared adder for the cycle end and entry ends of a restart. The operand
  // select comes from flops set on entry to StRsCycle and StRsData rather than
  // from a decode of the state, which sat in front of the adder. The cycle
  // end needs no time select, because at_q still equals start_q in StRsCycle.
  logic             add_start;
  omp_time_t        add_time;
  logic      [31:0] add_interval;
  logic             add_done;
  omp_time_t        add_result;

  assign add_start = add_cycle_q || add_entry_q;
  assign add_time = at_q;
  assign add_interval = add_cycle_q ? par_q.cycle : ram_rdata_i.interval;

  omp_time_add u_add (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (add_start),
      .time_i    (add_time),
      .interval_i(add_interval),
      .valid_o   (add_done),
      .time_o    (add_result)
  );

  // List RAM
  logic spare_bank_sel;
  logic oper_bank_sel;
  logic in_force;
  logic ref_past_cct;
  logic entry_bad;

  assign spare_bank_sel = !inst_i[gate_q].run_sel;
  assign oper_bank_sel  = inst_i[gate_q].run_sel;

  always_comb begin
    ram_req_o        = 1'b0;
    ram_we_o         = 1'b0;
    ram_addr_o.gate  = gate_q;
    ram_addr_o.index = index_q[SgIndexWidth-1:0];
    ram_addr_o.bank  = BankAdmin;
    ram_wdata_o      = entry_q;
    case (state_q)
      StCfgRead: begin
        ram_req_o = !bad_q && (index_q != par_q.len);
      end
      StCfgWrite: begin
        ram_req_o       = !bad_q;
        ram_we_o        = 1'b1;
        ram_addr_o.bank = spare_bank_sel ? BankRun1 : BankRun0;
      end
      StRsRead: begin
        ram_req_o       = 1'b1;
        ram_addr_o.bank = oper_bank_sel ? BankRun1 : BankRun0;
      end
      default: ;
    endcase
  end

  assign entry_bad = (entry_q.interval < MinInterval)
      || (inside_q && (end_q > SumWidth'(par_q.cycle)) && (piece_q < SumWidth'(MinInterval)));
  assign ref_past_cct = inst_i[gate_q].pend && (ref_gt_q || (ref_eq_q && ref_ge_q));
  assign in_force = (index_q + 1'b1 >= par_q.len)
      || before_end_sec_q || (same_sec_q && before_end_ns_q)
      || past_cycle_sec_q || (cycle_sec_eq_q && past_cycle_ns_q);

  // Calculator
  assign cc_req_o.valid = (state_q == StCfgCalc) || (state_q == StRsCalc);
  assign cc_req_o.restart = (state_q == StRsCalc);
  assign cc_req_o.base = par_q.base;
  assign cc_req_o.cycle = par_q.cycle;
  assign cc_req_o.ref_time = clamp_q ? '{sec: early_sec_q, ns: early_ns_q[31:0]} : ref_q;

  // Seconds less one for a borrow. Each bit takes the zero test of the bits
  // below it on its own, because synthesis made the plain decrement a 48-stage
  // ripple chain.
  logic [47:0] early_sec_less;

  assign early_sec_less[0] = !early_sec_q[0];
  for (genvar b = 1; b < 48; b++) begin : g_sec_less
    assign early_sec_less[b] = early_sec_q[b] ^ ~|early_sec_q[b-1:0];
  end

  // Commands to the updater, when it has the instance idle
  logic instance_idle;

  assign instance_idle = !inst_i[gate_q].busy;

  always_comb begin
    cmd_o             = '0;
    cmd_o.op          = CmdNone;
    cmd_o.gate        = gate_q;
    cmd_o.params      = par_q;
    cmd_o.cct         = cct_q;
    cmd_o.cct_early   = '{sec: early_sec_q, ns: early_ns_q[31:0]};
    cmd_o.at          = at_q;
    cmd_o.entry       = entry_q;
    cmd_o.index       = index_q[SgIndexWidth-1:0];
    cmd_o.ev          = (index_q == '0) ? EvCycleStart : EvEntry;
    cmd_o.cycle_start = start_q;
    if (instance_idle && admin_i[gate_q].enable) begin
      case (state_q)
        StCfgDrop:    cmd_o.op = inst_i[gate_q].pend ? CmdDrop : CmdNone;
        StCfgInstall: cmd_o.op = CmdPend;
        StRsDecide:   cmd_o.op = ref_past_cct ? CmdSwap : CmdNone;
        StRsStage:    cmd_o.op = CmdStage;
        StRsStop:     cmd_o.op = inst_i[gate_q].run ? CmdStop : CmdNone;
        default:      ;
      endcase
    end
  end

  // Holds and queue status
  logic restarting;

  assign restarting = (state_q >= StRsWait);

  for (genvar g = 0; g < NumGates; g++) begin : g_hold
    assign hold_o[g] = restart_q[g] || (restarting && (gate_q == GateWidth'(g)));
    assign queued_o[g] = change_q[g] || (!restarting && (state_q != StIdle) && (gate_q == GateWidth'(g)));
  end

  // A stopped restart counts like a refusal
  assign refused_o = (state_q == StRefuse) || (cmd_o.op == CmdStop);
  assign refused_gate_o = gate_q;

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      change_q    <= '0;
      restart_q   <= '0;
      gate_q      <= '0;
      index_q     <= '0;
      bad_q       <= 1'b0;
      clamp_q     <= 1'b0;
      add_cycle_q <= 1'b0;
      add_entry_q <= 1'b0;
    end else begin
      add_cycle_q <= 1'b0;
      add_entry_q <= 1'b0;

      case (state_q)
        StIdle: begin
          clamp_q <= 1'b0;
          if (pick_restart) begin
            gate_q                  <= restart_gate;
            restart_q[restart_gate] <= 1'b0;
            state_q                 <= StRsWait;
          end else if (pick_change) begin
            gate_q <= change_gate;
            change_q[change_gate] <= 1'b0;
            index_q <= '0;
            bad_q                 <= (admin_i[change_gate].params.len > SgLenWidth'(MaxLen))
                || (admin_i[change_gate].params.cycle < MinInterval)
                || (admin_i[change_gate].params.base.ns >= NsPerSecond);
            state_q <= StCfgDrop;
          end
        end

        // The pending change leaves the spare bank before the copy overwrites
        // it. The updater may apply it first, and the new one then follows it.
        StCfgDrop: begin
          if (!inst_i[gate_q].pend || !admin_i[gate_q].enable || instance_idle) begin
            state_q <= StCfgRead;
          end
        end

        // Copy and check
        StCfgRead: begin
          if (bad_q) begin
            state_q <= StRefuse;
          end else if (index_q == par_q.len) begin
            state_q <= StCfgCalc;
          end else if (ram_gnt_i) begin
            state_q <= StCfgData;
          end
        end
        StCfgData: begin
          state_q <= StCfgCheck;
        end
        StCfgCheck: begin
          bad_q   <= entry_bad;
          state_q <= StCfgWrite;
        end
        StCfgWrite: begin
          if (bad_q) begin
            state_q <= StRefuse;
          end else if (ram_gnt_i) begin
            index_q <= index_q + 1'b1;
            state_q <= StCfgRead;
          end
        end

        // ConfigChangeTime, then the start of the extension window
        StCfgCalc: begin
          if (cc_rsp_i.ready) begin
            state_q <= cc_rsp_i.error ? StRefuse : inst_i[gate_q].run ? StCfgEarly : StCfgInstall;
          end
        end
        StCfgEarly: begin
          if (!early_ns_q[34]) begin
            state_q <= StCfgInstall;
          end
        end
        StCfgInstall: begin
          if (!admin_i[gate_q].enable || instance_idle) begin
            state_q <= StIdle;
          end
        end
        StRefuse: begin
          state_q <= StIdle;
        end

        // Restart
        StRsWait: begin
          if (instance_idle) begin
            state_q <= StRsCompare;
          end
        end
        StRsCompare: begin
          state_q <= StRsDecide;
        end
        StRsDecide: begin
          if (!admin_i[gate_q].enable) begin
            state_q <= StIdle;
          end else if (ref_past_cct) begin
            state_q <= StRsSwap;
          end else if (inst_i[gate_q].run && inst_i[gate_q].oper.len != '0) begin
            state_q <= inst_i[gate_q].pend ? StRsEarly : StRsCalc;
          end else begin
            state_q <= StIdle;
          end
        end
        StRsEarly: begin
          if (!early_ns_q[34]) begin
            state_q <= StRsLimit;
          end
        end
        StRsLimit: begin
          clamp_q <= limit_sec_gt_q || (limit_sec_eq_q && limit_ns_gt_q);
          state_q <= StRsCalc;
        end
        StRsSwap: begin
          state_q <= (inst_i[gate_q].oper.len != '0) ? StRsCalc : StIdle;
        end
        // An error after a further step belongs to the old reference, and
        // the restart that the step queued decides again
        StRsCalc: begin
          if (cc_rsp_i.ready) begin
            index_q <= '0;
            if (!cc_rsp_i.error) begin
              state_q     <= StRsCycle;
              add_cycle_q <= 1'b1;
            end else if (restart_q[gate_q] || time_step_i) begin
              state_q <= StIdle;
            end else begin
              state_q <= StRsStop;
            end
          end
        end
        StRsCycle: begin
          state_q <= StRsCycleWait;
        end
        StRsCycleWait: begin
          if (add_done) begin
            state_q <= StRsRead;
          end
        end
        StRsRead: begin
          if (ram_gnt_i) begin
            state_q     <= StRsData;
            add_entry_q <= 1'b1;
          end
        end
        StRsData: begin
          state_q <= StRsAdd;
        end
        StRsAdd: begin
          if (add_done) begin
            state_q <= StRsJudge;
          end
        end
        StRsJudge: begin
          if (in_force) begin
            state_q <= StRsStage;
          end else begin
            index_q <= index_q + 1'b1;
            state_q <= StRsRead;
          end
        end
        StRsStage, StRsStop: begin
          if (!admin_i[gate_q].enable || instance_idle) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase

      // New requests; a disabled instance drops its own
      for (int g = 0; g < NumGates; g++) begin
        if (change_i[g]) begin
          change_q[g] <= 1'b1;
        end
        // A change still in the queue or the check restarts too, so that a CCT
        // it gets against the old time is judged against the new one
        if (time_step_i && (inst_i[g].run || inst_i[g].pend || queued_o[g])) begin
          restart_q[g] <= 1'b1;
        end
        if (!admin_i[g].enable) begin
          change_q[g]  <= 1'b0;
          restart_q[g] <= 1'b0;
        end
      end
    end
  end

  // Data path
  always_ff @(posedge clk_i) begin
    case (state_q)
      StIdle: begin
        par_q <= admin_i[change_gate].params;
        sum_q <= '0;
      end
      // The extension is taken ahead of the calculator's answer. Nothing
      // changes the operational list between StCfgDrop and StCfgInstall.
      StCfgRead: begin
        ref_q      <= margin_time_i;
        oper_ext_q <= inst_i[gate_q].oper.ext;
      end
      StCfgData: begin
        entry_q  <= ram_rdata_i;
        end_q    <= sum_q + SumWidth'(ram_rdata_i.interval);
        piece_q  <= SumWidth'(par_q.cycle) - sum_q;
        inside_q <= sum_q < SumWidth'(par_q.cycle);
      end
      StCfgWrite: begin
        sum_q <= end_q;
      end
      StCfgCalc: begin
        cct_q <= cc_rsp_i.cct;
        early_sec_q <= cc_rsp_i.cct.sec;
        early_ns_q  <= inst_i[gate_q].run ? 35'(cc_rsp_i.cct.ns) - 35'(oper_ext_q)
                                          : 35'(cc_rsp_i.cct.ns);
      end
      StCfgEarly, StRsEarly: begin
        if (early_ns_q[34]) begin
          early_ns_q  <= early_ns_q + 35'(Billion);
          early_sec_q <= early_sec_less;
        end
        limit_sec_gt_q <= ref_q.sec > early_sec_q;
        limit_sec_eq_q <= ref_q.sec == early_sec_q;
        limit_ns_gt_q  <= ref_q.ns > early_ns_q[31:0];
      end
      StRsWait: begin
        ref_q <= lead_time_i;
      end
      // Taken once the instance is idle, because the updater may have landed
      // the pending change after the time step
      StRsCompare: begin
        par_q    <= inst_i[gate_q].oper;
        ref_gt_q <= ref_q.sec > inst_i[gate_q].cct.sec;
        ref_eq_q <= ref_q.sec == inst_i[gate_q].cct.sec;
        ref_ge_q <= ref_q.ns >= inst_i[gate_q].cct.ns;
        cct_ns_q <= inst_i[gate_q].cct.ns;
      end

      // A pending change skips the old cycle starts from CCT less the
      // extension on, so with the reference in that window we ask the
      // calculator for the cycle start before it and walk the extended cycle.
      // Adding the complement of the extension gives CCT less the extension
      // less 1 ns, the last time ahead of the window.
      StRsDecide: begin
        early_sec_q <= inst_i[gate_q].cct.sec;
        early_ns_q  <= 35'(cct_ns_q) + ~35'(par_q.ext);
      end
      StRsSwap: begin
        par_q <= inst_i[gate_q].oper;
      end
      StRsCalc: begin
        start_q <= cc_rsp_i.cct;
        at_q    <= cc_rsp_i.cct;
      end
      StRsCycleWait: begin
        cycle_end_q <= add_result;
      end
      StRsData: begin
        entry_q <= ram_rdata_i;
      end
      StRsAdd: begin
        entry_end_q      <= add_result;
        before_end_sec_q <= ref_q.sec < add_result.sec;
        same_sec_q       <= ref_q.sec == add_result.sec;
        before_end_ns_q  <= ref_q.ns < add_result.ns;
        past_cycle_sec_q <= add_result.sec > cycle_end_q.sec;
        cycle_sec_eq_q   <= add_result.sec == cycle_end_q.sec;
        past_cycle_ns_q  <= add_result.ns >= cycle_end_q.ns;
      end
      StRsJudge: begin
        if (!in_force) begin
          at_q <= entry_end_q;
        end
      end
      default: ;
    endcase
  end

`ifndef SYNTHESIS
  // verilog_format: off
  cc_valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cc_req_o.valid && !cc_rsp_i.ready |=> cc_req_o.valid && $stable(cc_req_o));
  cc_ready_only_when_asked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cc_rsp_i.ready |-> cc_req_o.valid);
  early_borrow_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {StCfgEarly, StRsEarly} |-> early_ns_q > -35'sd5_000_000_000);
  restart_on_oper_list_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {StRsEarly, StRsLimit} || state_q >= StRsCalc
      |-> par_q == inst_i[gate_q].oper);
  restart_ahead_of_extension_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StRsCycle && inst_i[gate_q].pend
      |-> start_q.sec < early_sec_q || (start_q.sec == early_sec_q && start_q.ns <= early_ns_q[31:0]));
  restart_walk_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StRsRead |-> index_q < par_q.len);
  copy_to_free_bank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_req_o && ram_we_o |-> !inst_i[gate_q].pend);
  restart_error_stops_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StRsCalc && cc_rsp_i.ready && cc_rsp_i.error
      |=> state_q == StRsStop || restart_q[gate_q] || !admin_i[gate_q].enable);
  add_select_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      add_cycle_q == (state_q == StRsCycle) && add_entry_q == (state_q == StRsData));
  cycle_start_in_at_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) add_cycle_q |-> at_q == start_q);
  oper_ext_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StCfgCalc |-> oper_ext_q == inst_i[gate_q].oper.ext);
  sec_less_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {StCfgEarly, StRsEarly} |-> early_sec_less == early_sec_q - 1'b1);
  cct_ns_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StRsDecide |-> cct_ns_q == inst_i[gate_q].cct.ns);
  copy_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_req_o && ram_we_o |-> index_q < SgLenWidth'(MaxLen));
  // verilog_format: on
`endif

endmodule
