// IEEE 802.1Qci stream gates
//
// Each instance runs its own gate list from a shared single-port list RAM.
// The updater applies every instance's events slightly ahead of the PTP time
// and keeps the previous state beside the current one, so a lookup answers
// the state that was in force at the frame's arrival in two cycles. Config
// changes and time-step restarts go one instance at a time through the
// sequencer and the shared config change calculator.
module omp_stream_gate
  import omp_pkg::*;
  import omp_sg_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  omp_time_t      ptp_time_i,
    input  logic           time_step_i,
    input  omp_sg_lookup_t lookup_i,
    output omp_sg_result_t result_o,
    output omp_cc_req_t    cc_req_o,
    input  omp_cc_rsp_t    cc_rsp_i,
    input  omp_tbl_req_t   tbl_req_i,
    output omp_tbl_rsp_t   tbl_rsp_o,
    output omp_sg_evt_t    evt_o
);

  localparam int unsigned NumGates = CFG.num_stream_gates;
  localparam int unsigned GateWidth = StreamGateWidth;
  localparam int unsigned RamDepth = 2 ** (SgBankWidth + GateWidth + SgIndexWidth);
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned EntryWidth = $bits(omp_sg_entry_t);
  localparam int unsigned WordWidth = 5;
  localparam int unsigned CounterWidth = 32;

  // Window layout in words: registers, admin lists, operational lists
  localparam logic [1:0] RegionRegs = 2'd0;
  localparam logic [1:0] RegionAdmin = 2'd1;
  localparam logic [1:0] RegionOper = 2'd2;

  typedef enum logic [WordWidth-1:0] {
    WordCtrl         = 5'h00,
    WordConfigChange = 5'h01,
    WordAdminLen     = 5'h02,
    WordAdminCycle   = 5'h03,
    WordAdminExt     = 5'h04,
    WordAdminBaseNs  = 5'h05,
    WordAdminSecLo   = 5'h06,
    WordAdminSecHi   = 5'h07,
    WordStatus       = 5'h08,
    WordOperLen      = 5'h09,
    WordOperCycle    = 5'h0A,
    WordOperExt      = 5'h0B,
    WordOperBaseNs   = 5'h0C,
    WordOperSecLo    = 5'h0D,
    WordOperSecHi    = 5'h0E,
    WordCctNs        = 5'h0F,
    WordCctSecLo     = 5'h10,
    WordCctSecHi     = 5'h11,
    WordChangeError  = 5'h12
  } word_e;

  localparam int unsigned BitEnable = 0;
  localparam int unsigned BitOpen = 1;
  localparam int unsigned IpvLsb = 4;
  localparam int unsigned BitIpvValid = 7;
  localparam int unsigned BitCir = 8;

  // Time references
  omp_time_t now_q;
  omp_time_t lead_time;
  omp_time_t margin_time;
  logic      lead_valid;
  logic      margin_valid;
  logic      unused_valid;

  always_ff @(posedge clk_i) begin
    now_q <= ptp_time_i;
  end

  omp_time_add u_lead (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (1'b1),
      .time_i    (now_q),
      .interval_i(32'(SgLeadNs)),
      .valid_o   (lead_valid),
      .time_o    (lead_time)
  );

  omp_time_add u_margin (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (1'b1),
      .time_i    (now_q),
      .interval_i(32'(ConfigChangeMarginNs)),
      .valid_o   (margin_valid),
      .time_o    (margin_time)
  );

  // Both adders run every cycle
  assign unused_valid = lead_valid ^ margin_valid;

  // Registers
  omp_sg_admin_t [    NumGates-1:0] admin_q;
  logic          [    NumGates-1:0] cir_q;
  omp_sg_inst_t  [    NumGates-1:0] inst;
  logic          [    NumGates-1:0] queued;
  logic          [    NumGates-1:0] hold;
  logic          [    NumGates-1:0] change_req;
  omp_sg_cmd_t                      cmd;
  logic                             refused;
  logic          [   GateWidth-1:0] refused_gate;
  logic                             changed;

  // List RAM and its users: the updater first, then software, then the sequencer
  logic                             ram_req;
  logic                             ram_we;
  logic          [RamAddrWidth-1:0] ram_addr;
  omp_sg_entry_t                    ram_wdata;
  omp_sg_entry_t                    ram_rdata;
  logic          [  EntryWidth-1:0] ram_rdata_bits;

  logic                             upd_req;
  omp_sg_addr_t                     upd_addr;
  logic                             tbl_ram_req;
  logic                             tbl_ram_we;
  omp_sg_addr_t                     tbl_ram_addr;
  logic                             tbl_ram_gnt;
  logic                             seq_req;
  logic                             seq_we;
  omp_sg_addr_t                     seq_addr;
  omp_sg_entry_t                    seq_wdata;
  logic                             seq_gnt;
  omp_sg_entry_t                    tbl_wbuf_q;

  assign tbl_ram_gnt = tbl_ram_req && !upd_req;
  assign seq_gnt = seq_req && !upd_req && !tbl_ram_req;

  always_comb begin
    ram_req   = upd_req || tbl_ram_req || seq_req;
    ram_we    = 1'b0;
    ram_addr  = upd_addr;
    ram_wdata = seq_wdata;
    if (!upd_req && tbl_ram_req) begin
      ram_we    = tbl_ram_we;
      ram_addr  = tbl_ram_addr;
      ram_wdata = tbl_wbuf_q;
    end else if (!upd_req) begin
      ram_we   = seq_we;
      ram_addr = seq_addr;
    end
  end

  omp_ram_sp #(
      .Depth(RamDepth),
      .Width(EntryWidth)
  ) u_lists (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata_bits)
  );

  assign ram_rdata = ram_rdata_bits;

  omp_sg_update #(
      .CFG(CFG)
  ) u_update (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .lead_time_i(lead_time),
      .admin_i    (admin_q),
      .hold_i     (hold),
      .cmd_i      (cmd),
      .ram_req_o  (upd_req),
      .ram_addr_o (upd_addr),
      .ram_rdata_i(ram_rdata),
      .inst_o     (inst),
      .changed_o  (changed)
  );

  omp_sg_config #(
      .CFG(CFG)
  ) u_config (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .change_i      (change_req),
      .time_step_i   (time_step_i),
      .admin_i       (admin_q),
      .inst_i        (inst),
      .margin_time_i (margin_time),
      .lead_time_i   (lead_time),
      .ram_req_o     (seq_req),
      .ram_we_o      (seq_we),
      .ram_addr_o    (seq_addr),
      .ram_wdata_o   (seq_wdata),
      .ram_gnt_i     (seq_gnt),
      .ram_rdata_i   (ram_rdata),
      .cc_req_o      (cc_req_o),
      .cc_rsp_i      (cc_rsp_i),
      .hold_o        (hold),
      .queued_o      (queued),
      .cmd_o         (cmd),
      .refused_o     (refused),
      .refused_gate_o(refused_gate)
  );

  // Lookups: snapshot and compare halves, then the answer
  logic                         la_valid_q;
  logic         [GateWidth-1:0] la_gate_q;
  logic                         la_listed_q;
  omp_sg_gate_t                 la_admin_q;
  omp_sg_gate_t                 la_cur_q;
  omp_sg_gate_t                 la_prev_q;
  logic                         la_cir_enable_q;
  logic la_sec_gt_q, la_sec_eq_q, la_ns_ge_q;
  omp_sg_gate_t answer;
  logic         answer_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      la_valid_q <= 1'b0;
    end else begin
      la_valid_q <= lookup_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_i.valid) begin
      la_gate_q <= lookup_i.gate;
      la_listed_q <= admin_q[lookup_i.gate].enable && inst[lookup_i.gate].run;
      la_admin_q <= admin_q[lookup_i.gate].gate;
      la_cur_q    <= (inst[lookup_i.gate].oper.len == '0) ? admin_q[lookup_i.gate].gate
                                                              : inst[lookup_i.gate].cur;
      la_prev_q <= inst[lookup_i.gate].prev;
      // Taken with the rest of SG_CTRL, so that a frame judged on the old
      // admin state never sets its flag under a new enable
      la_cir_enable_q <= admin_q[lookup_i.gate].cir_enable;
      la_sec_gt_q <= lookup_i.arrival.sec > inst[lookup_i.gate].eff.sec;
      la_sec_eq_q <= lookup_i.arrival.sec == inst[lookup_i.gate].eff.sec;
      la_ns_ge_q <= lookup_i.arrival.ns >= inst[lookup_i.gate].eff.ns;
    end
  end

  assign answer = !la_listed_q ? la_admin_q
      : (la_sec_gt_q || (la_sec_eq_q && la_ns_ge_q)) ? la_cur_q : la_prev_q;
  assign answer_open = answer.open && !cir_q[la_gate_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_o <= '0;
    end else begin
      result_o.valid     <= la_valid_q;
      result_o.open      <= la_valid_q && answer_open;
      result_o.ipv_valid <= la_valid_q && answer.ipv_valid;
      result_o.ipv       <= la_valid_q ? answer.ipv : '0;
    end
  end

  // Table access decode
  logic [             1:0] tbl_region;
  logic [   GateWidth-1:0] tbl_gate;
  logic [   WordWidth-1:0] tbl_word;
  logic [SgIndexWidth-1:0] tbl_entry;
  logic                    tbl_high_word;
  logic                    tbl_gate_ok;
  logic                    tbl_is_reg;
  logic                    tbl_is_list;
  logic                    tbl_reg_ok;

  assign tbl_region = tbl_req_i.addr[10:9];
  assign tbl_gate = tbl_req_i.addr[8:5];
  assign tbl_word = tbl_req_i.addr[4:0];
  assign tbl_entry = tbl_req_i.addr[4:1];
  assign tbl_high_word = tbl_req_i.addr[0];
  assign tbl_gate_ok = (tbl_req_i.addr[13:11] == '0) && (32'(tbl_gate) < NumGates);
  assign tbl_is_reg = tbl_gate_ok && (tbl_region == RegionRegs);
  assign tbl_is_list = tbl_gate_ok && ((tbl_region == RegionAdmin) || (tbl_region == RegionOper));
  assign tbl_reg_ok = tbl_is_reg && (tbl_word <= WordChangeError);

  // Table access control. A list write is a read-modify-write of the entry.
  typedef enum logic [1:0] {
    TblIdle,
    TblMerge,
    TblWrite
  } tbl_state_e;

  tbl_state_e        tbl_state_q;
  logic              tbl_ready_q;
  logic              tbl_error_q;
  logic              tbl_list_read_q;
  logic              tbl_high_q;
  logic       [31:0] tbl_rdata_q;
  logic              tbl_want;
  logic              tbl_reg_access;
  logic              tbl_list_done;
  logic              tbl_list_write;
  logic       [31:0] reg_rdata;

  assign tbl_want = tbl_req_i.valid && !tbl_ready_q;
  assign tbl_reg_access = tbl_want && (tbl_state_q == TblIdle) && !tbl_is_list;
  assign tbl_list_write = tbl_req_i.write && (tbl_region == RegionAdmin);

  always_comb begin
    tbl_ram_req = 1'b0;
    tbl_ram_we = 1'b0;
    tbl_ram_addr.bank = (tbl_region == RegionAdmin) ? BankAdmin
        : inst[tbl_gate].run_sel ? BankRun1 : BankRun0;
    tbl_ram_addr.gate = tbl_gate;
    tbl_ram_addr.index = tbl_entry;
    case (tbl_state_q)
      TblIdle: begin
        tbl_ram_req = tbl_want && tbl_is_list && !(tbl_req_i.write && !tbl_list_write);
      end
      TblWrite: begin
        tbl_ram_req = 1'b1;
        tbl_ram_we  = 1'b1;
      end
      default: ;
    endcase
  end

  assign tbl_list_done = (tbl_state_q == TblIdle && tbl_ram_gnt && !tbl_req_i.write)
      || (tbl_state_q == TblWrite && tbl_ram_gnt)
      || (tbl_state_q == TblIdle && tbl_want && tbl_is_list && tbl_req_i.write && !tbl_list_write);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_state_q     <= TblIdle;
      tbl_ready_q     <= 1'b0;
      tbl_error_q     <= 1'b0;
      tbl_list_read_q <= 1'b0;
    end else begin
      tbl_ready_q     <= tbl_reg_access || tbl_list_done;
      tbl_error_q     <= tbl_reg_access && !tbl_reg_ok;
      tbl_list_read_q <= tbl_state_q == TblIdle && tbl_ram_gnt && !tbl_req_i.write;
      case (tbl_state_q)
        TblIdle: begin
          if (tbl_ram_gnt && tbl_req_i.write) begin
            tbl_state_q <= TblMerge;
          end
        end
        TblMerge: tbl_state_q <= TblWrite;
        TblWrite: begin
          if (tbl_ram_gnt) begin
            tbl_state_q <= TblIdle;
          end
        end
        default:  tbl_state_q <= TblIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbl_want && tbl_state_q == TblIdle) begin
      tbl_high_q  <= tbl_high_word;
      tbl_rdata_q <= reg_rdata;
    end
    if (tbl_state_q == TblMerge) begin
      tbl_wbuf_q <= ram_rdata;
      if (tbl_high_word) begin
        tbl_wbuf_q.interval <= tbl_req_i.wdata;
      end else begin
        tbl_wbuf_q.gate.open      <= tbl_req_i.wdata[0];
        tbl_wbuf_q.gate.ipv       <= tbl_req_i.wdata[IpvLsb+:IpvWidth];
        tbl_wbuf_q.gate.ipv_valid <= tbl_req_i.wdata[BitIpvValid];
      end
    end
  end

  function automatic logic [31:0] gate_word(omp_sg_gate_t gate);
    logic [31:0] word;
    word                   = '0;
    word[0]                = gate.open;
    word[IpvLsb+:IpvWidth] = gate.ipv;
    word[BitIpvValid]      = gate.ipv_valid;
    return word;
  endfunction

  assign tbl_rsp_o.ready = tbl_ready_q;
  assign tbl_rsp_o.error = tbl_error_q;
  assign tbl_rsp_o.rdata = !tbl_list_read_q ? tbl_rdata_q
      : tbl_high_q ? ram_rdata.interval : gate_word(
      ram_rdata.gate
  );

  // Refusal counters, one per instance and cleared by its own word
  logic                                  reg_write;
  logic [NumGates-1:0]                   refusal;
  logic [NumGates-1:0]                   error_clear;
  logic [NumGates-1:0][CounterWidth-1:0] change_errors;

  assign reg_write = tbl_reg_access && tbl_reg_ok && tbl_req_i.write;

  for (genvar g = 0; g < NumGates; g++) begin : g_refusal
    assign refusal[g] = refused && (refused_gate == GateWidth'(g));
    assign error_clear[g] = reg_write && (tbl_word == WordChangeError)
        && (tbl_gate == GateWidth'(g));
  end

  omp_regs_counters #(
      .Count(NumGates),
      .Width(CounterWidth)
  ) u_change_errors (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(refusal),
      .clear_i(error_clear),
      .value_o(change_errors)
  );

  // Register read
  omp_sg_gate_t oper_gate;

  assign oper_gate = (admin_q[tbl_gate].enable && inst[tbl_gate].run
      && inst[tbl_gate].oper.len != '0) ? inst[tbl_gate].cur : admin_q[tbl_gate].gate;

  always_comb begin
    reg_rdata = '0;
    case (tbl_word)
      WordCtrl: begin
        reg_rdata[BitEnable]        = admin_q[tbl_gate].enable;
        reg_rdata[BitOpen]          = admin_q[tbl_gate].gate.open;
        reg_rdata[IpvLsb+:IpvWidth] = admin_q[tbl_gate].gate.ipv;
        reg_rdata[BitIpvValid]      = admin_q[tbl_gate].gate.ipv_valid;
        reg_rdata[BitCir]           = admin_q[tbl_gate].cir_enable;
      end
      WordAdminLen:    reg_rdata = 32'(admin_q[tbl_gate].params.len);
      WordAdminCycle:  reg_rdata = admin_q[tbl_gate].params.cycle;
      WordAdminExt:    reg_rdata = admin_q[tbl_gate].params.ext;
      WordAdminBaseNs: reg_rdata = admin_q[tbl_gate].params.base.ns;
      WordAdminSecLo:  reg_rdata = admin_q[tbl_gate].params.base.sec[31:0];
      WordAdminSecHi:  reg_rdata = 32'(admin_q[tbl_gate].params.base.sec[47:32]);
      WordStatus: begin
        reg_rdata[0]                = inst[tbl_gate].pend || queued[tbl_gate];
        reg_rdata[BitOpen]          = oper_gate.open;
        reg_rdata[IpvLsb+:IpvWidth] = oper_gate.ipv;
        reg_rdata[BitIpvValid]      = oper_gate.ipv_valid;
        reg_rdata[BitCir]           = cir_q[tbl_gate];
      end
      WordOperLen:     reg_rdata = 32'(inst[tbl_gate].oper.len);
      WordOperCycle:   reg_rdata = inst[tbl_gate].oper.cycle;
      WordOperExt:     reg_rdata = inst[tbl_gate].oper.ext;
      WordOperBaseNs:  reg_rdata = inst[tbl_gate].oper.base.ns;
      WordOperSecLo:   reg_rdata = inst[tbl_gate].oper.base.sec[31:0];
      WordOperSecHi:   reg_rdata = 32'(inst[tbl_gate].oper.base.sec[47:32]);
      WordCctNs:       reg_rdata = inst[tbl_gate].cct.ns;
      WordCctSecLo:    reg_rdata = inst[tbl_gate].cct.sec[31:0];
      WordCctSecHi:    reg_rdata = 32'(inst[tbl_gate].cct.sec[47:32]);
      WordChangeError: reg_rdata = change_errors[tbl_gate];
      default:         reg_rdata = '0;
    endcase
  end

  // Register write and closed-invalid flags
  logic cir_set;

  assign cir_set = la_valid_q && !answer_open && la_cir_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 0; g < NumGates; g++) begin
        admin_q[g]           <= '0;
        admin_q[g].gate.open <= 1'b1;
      end
      cir_q      <= '0;
      change_req <= '0;
      evt_o      <= '0;
    end else begin
      change_req <= '0;
      if (reg_write) begin
        case (tbl_word)
          WordCtrl: begin
            admin_q[tbl_gate].enable         <= tbl_req_i.wdata[BitEnable];
            admin_q[tbl_gate].gate.open      <= tbl_req_i.wdata[BitOpen];
            admin_q[tbl_gate].gate.ipv       <= tbl_req_i.wdata[IpvLsb+:IpvWidth];
            admin_q[tbl_gate].gate.ipv_valid <= tbl_req_i.wdata[BitIpvValid];
            admin_q[tbl_gate].cir_enable     <= tbl_req_i.wdata[BitCir];
          end
          WordConfigChange: change_req[tbl_gate] <= tbl_req_i.wdata[0];
          WordAdminLen:    admin_q[tbl_gate].params.len <= tbl_req_i.wdata[SgLenWidth-1:0];
          WordAdminCycle:  admin_q[tbl_gate].params.cycle <= tbl_req_i.wdata;
          WordAdminExt:    admin_q[tbl_gate].params.ext <= tbl_req_i.wdata;
          WordAdminBaseNs: admin_q[tbl_gate].params.base.ns <= tbl_req_i.wdata;
          WordAdminSecLo:  admin_q[tbl_gate].params.base.sec[31:0] <= tbl_req_i.wdata;
          WordAdminSecHi:  admin_q[tbl_gate].params.base.sec[47:32] <= tbl_req_i.wdata[15:0];
          WordStatus: begin
            if (tbl_req_i.wdata[BitCir]) begin
              cir_q[tbl_gate] <= 1'b0;
            end
          end
          default: ;
        endcase
      end

      // A lookup's flag wins over a clear in the same cycle
      if (cir_set) begin
        cir_q[la_gate_q] <= 1'b1;
      end

      evt_o.config_changed <= changed;
      evt_o.config_error   <= refused;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  tbl_ready_with_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_rsp_o.ready |-> tbl_req_i.valid);
  tbl_ready_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_rsp_o.ready |=> !tbl_rsp_o.ready);
  tbl_valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tbl_req_i.valid && !tbl_rsp_o.ready |=> tbl_req_i.valid && $stable(tbl_req_i));
  ram_single_user_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0({upd_req, tbl_ram_gnt, seq_gnt}));
  lookup_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_i.valid |-> ##SgLookupLatency result_o.valid);
  result_only_after_lookup_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_o.valid |-> $past(lookup_i.valid, SgLookupLatency));
  cc_valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cc_req_o.valid && !cc_rsp_i.ready |=> cc_req_o.valid && $stable(cc_req_o));
  // verilog_format: on
`endif

endmodule
