// Gate list page of the register block: admin values, status and ConfigChangeError
module omp_regs_gcl
  import omp_pkg::*;
#(
    parameter int unsigned IndexWidth = 6,
    parameter int unsigned DataWidth  = 32
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           write_i,
    input  logic          [IndexWidth-1:0] index_i,
    input  logic          [ DataWidth-1:0] wdata_i,
    output logic          [ DataWidth-1:0] rdata_o,
    output logic                           hit_o,
    output omp_gcl_ctrl_t                  ctrl_o,
    input  omp_gcl_info_t                  info_i,
    input  logic                           config_error_i
);

  localparam int unsigned NumSubLists = 16;

  // Word indices
  localparam logic [IndexWidth-1:0] IdxGclCtrl = 6'h00;
  localparam logic [IndexWidth-1:0] IdxConfigChange = 6'h01;
  localparam logic [IndexWidth-1:0] IdxAdminListLen = 6'h02;
  localparam logic [IndexWidth-1:0] IdxAdminCycleTime = 6'h03;
  localparam logic [IndexWidth-1:0] IdxAdminCycleExt = 6'h04;
  localparam logic [IndexWidth-1:0] IdxAdminBaseNs = 6'h05;
  localparam logic [IndexWidth-1:0] IdxAdminBaseSecLo = 6'h06;
  localparam logic [IndexWidth-1:0] IdxAdminBaseSecHi = 6'h07;
  localparam logic [IndexWidth-1:0] IdxEgressLatency = 6'h08;
  localparam logic [IndexWidth-1:0] IdxStepThreshold = 6'h09;
  localparam logic [IndexWidth-1:0] IdxAdminSubLen = 6'h10;
  localparam logic [IndexWidth-1:0] IdxGclStatus = 6'h20;
  localparam logic [IndexWidth-1:0] IdxOperListLen = 6'h21;
  localparam logic [IndexWidth-1:0] IdxOperCycleTime = 6'h22;
  localparam logic [IndexWidth-1:0] IdxOperCycleExt = 6'h23;
  localparam logic [IndexWidth-1:0] IdxOperBaseNs = 6'h24;
  localparam logic [IndexWidth-1:0] IdxOperBaseSecLo = 6'h25;
  localparam logic [IndexWidth-1:0] IdxOperBaseSecHi = 6'h26;
  localparam logic [IndexWidth-1:0] IdxCctNs = 6'h27;
  localparam logic [IndexWidth-1:0] IdxCctSecLo = 6'h28;
  localparam logic [IndexWidth-1:0] IdxCctSecHi = 6'h29;
  localparam logic [IndexWidth-1:0] IdxTickGranularity = 6'h2A;
  localparam logic [IndexWidth-1:0] IdxConfigChangeError = 6'h2C;
  localparam logic [IndexWidth-1:0] IdxOperSubLen = 6'h30;

  // Register layout and reset values
  typedef struct packed {
    logic [15:0] reserved1;
    logic [7:0]  gate_states;
    logic [6:0]  reserved0;
    logic        gate_enabled;
  } gcl_ctrl_reg_t;

  localparam logic [DataWidth-1:0] GclCtrlMask = 32'h0000_FF01;
  localparam gcl_ctrl_reg_t GclCtrlReset = 32'h0000_FF00;
  localparam logic [31:0] StepThresholdReset = 32'(StepThresholdResetNs);
  localparam logic [DataWidth-1:0] TickGranularityValue = 32'd10;

  gcl_ctrl_reg_t                                  gcl_ctrl_q;
  logic                                           config_change_q;
  logic          [            9:0]                admin_list_len_q;
  logic          [           31:0]                admin_cycle_time_q;
  logic          [           31:0]                admin_cycle_ext_q;
  logic          [           31:0]                admin_base_ns_q;
  logic          [           31:0]                admin_base_sec_lo_q;
  logic          [           15:0]                admin_base_sec_hi_q;
  logic          [           10:0]                egress_latency_q;
  logic          [           31:0]                step_threshold_q;
  logic          [NumSubLists-1:0][          5:0] admin_sub_len_q;
  logic                                           config_error_clear;
  logic          [            0:0][DataWidth-1:0] config_error_count;

  // Admin registers and the config change request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gcl_ctrl_q          <= GclCtrlReset;
      config_change_q     <= 1'b0;
      admin_list_len_q    <= '0;
      admin_cycle_time_q  <= '0;
      admin_cycle_ext_q   <= '0;
      admin_base_ns_q     <= '0;
      admin_base_sec_lo_q <= '0;
      admin_base_sec_hi_q <= '0;
      egress_latency_q    <= '0;
      step_threshold_q    <= StepThresholdReset;
      admin_sub_len_q     <= '0;
    end else begin
      config_change_q <= write_i && index_i == IdxConfigChange && wdata_i[0];
      if (write_i) begin
        case (index_i)
          IdxGclCtrl: gcl_ctrl_q <= gcl_ctrl_reg_t'(wdata_i & GclCtrlMask);
          IdxAdminListLen: admin_list_len_q <= wdata_i[9:0];
          IdxAdminCycleTime: admin_cycle_time_q <= wdata_i;
          IdxAdminCycleExt: admin_cycle_ext_q <= wdata_i;
          IdxAdminBaseNs: admin_base_ns_q <= wdata_i;
          IdxAdminBaseSecLo: admin_base_sec_lo_q <= wdata_i;
          IdxAdminBaseSecHi: admin_base_sec_hi_q <= wdata_i[15:0];
          IdxEgressLatency: egress_latency_q <= wdata_i[10:0];
          IdxStepThreshold: step_threshold_q <= wdata_i;
          default: ;
        endcase
        for (int unsigned k = 0; k < NumSubLists; k++) begin
          if (index_i == IdxAdminSubLen + IndexWidth'(k)) begin
            admin_sub_len_q[k] <= wdata_i[5:0];
          end
        end
      end
    end
  end

  assign config_error_clear = write_i && index_i == IdxConfigChangeError;

  omp_regs_counters #(
      .Count(1),
      .Width(DataWidth)
  ) u_counters (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(config_error_i),
      .clear_i(config_error_clear),
      .value_o(config_error_count)
  );

  always_comb begin
    rdata_o = '0;
    hit_o   = 1'b1;
    case (index_i) inside
      IdxGclCtrl: rdata_o = gcl_ctrl_q;
      IdxConfigChange: rdata_o = '0;
      IdxAdminListLen: rdata_o = DataWidth'(admin_list_len_q);
      IdxAdminCycleTime: rdata_o = admin_cycle_time_q;
      IdxAdminCycleExt: rdata_o = admin_cycle_ext_q;
      IdxAdminBaseNs: rdata_o = admin_base_ns_q;
      IdxAdminBaseSecLo: rdata_o = admin_base_sec_lo_q;
      IdxAdminBaseSecHi: rdata_o = DataWidth'(admin_base_sec_hi_q);
      IdxEgressLatency: rdata_o = DataWidth'(egress_latency_q);
      IdxStepThreshold: rdata_o = step_threshold_q;
      [IdxAdminSubLen : IdxAdminSubLen + 15]: rdata_o = DataWidth'(admin_sub_len_q[index_i[3:0]]);
      IdxGclStatus: begin
        rdata_o = {
          16'b0,
          info_i.oper_gate_states,
          5'b0,
          info_i.restarting,
          info_i.busy,
          info_i.config_pending
        };
      end
      IdxOperListLen: rdata_o = DataWidth'(info_i.oper_list_len);
      IdxOperCycleTime: rdata_o = info_i.oper_cycle_time;
      IdxOperCycleExt: rdata_o = info_i.oper_cycle_ext;
      IdxOperBaseNs: rdata_o = info_i.oper_base_time.ns;
      IdxOperBaseSecLo: rdata_o = info_i.oper_base_time.sec[31:0];
      IdxOperBaseSecHi: rdata_o = DataWidth'(info_i.oper_base_time.sec[47:32]);
      IdxCctNs: rdata_o = info_i.config_change_time.ns;
      IdxCctSecLo: rdata_o = info_i.config_change_time.sec[31:0];
      IdxCctSecHi: rdata_o = DataWidth'(info_i.config_change_time.sec[47:32]);
      IdxTickGranularity: rdata_o = TickGranularityValue;
      IdxConfigChangeError: rdata_o = config_error_count[0];
      [IdxOperSubLen : IdxOperSubLen + 15]: rdata_o = DataWidth'(info_i.oper_sub_len[index_i[3:0]]);
      default: hit_o = 1'b0;
    endcase
  end

  always_comb begin
    ctrl_o                     = '0;
    ctrl_o.gate_enable         = gcl_ctrl_q.gate_enabled;
    ctrl_o.admin_gate_states   = gcl_ctrl_q.gate_states;
    ctrl_o.admin_list_len      = admin_list_len_q;
    ctrl_o.admin_sub_len       = admin_sub_len_q;
    ctrl_o.admin_base_time.sec = {admin_base_sec_hi_q, admin_base_sec_lo_q};
    ctrl_o.admin_base_time.ns  = admin_base_ns_q;
    ctrl_o.admin_cycle_time    = admin_cycle_time_q;
    ctrl_o.admin_cycle_ext     = admin_cycle_ext_q;
    ctrl_o.config_change       = config_change_q;
    ctrl_o.egress_latency      = egress_latency_q;
    ctrl_o.step_threshold      = step_threshold_q;
  end

`ifndef SYNTHESIS
  // verilog_format: off
  config_change_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_o.config_change |=> !ctrl_o.config_change);
  config_change_from_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_o.config_change |-> $past(write_i && index_i == IdxConfigChange && wdata_i[0]));
  // verilog_format: on
`endif

endmodule
