// Register block of the time synchronization core
//
// An access is decoded in its setup phase into one page, the global page, the
// clock registers or a port's page. In the first access cycle every page
// reads and checks the word, and the selected one takes a write. The next
// cycle picks the selected page's answer, and PREADY follows after two wait
// states, as in the port's register block.
module omp_ts_regs
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg,
    parameter type apb_req_t = omp_apb_req_t,
    parameter type apb_rsp_t = omp_apb_rsp_t
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    time_rst_ni,
    input  apb_req_t                                apb_req_i,
    output apb_rsp_t                                apb_rsp_o,
    output omp_ts_ctrl_t                            ctrl_o,
    output omp_ts_port_ctrl_t   [CFG.num_ports-1:0] port_ctrl_o,
    output omp_ts_inc_load_t                        inc_load_o,
    output omp_ts_trim_t                            trim_o,
    output omp_ts_step_t                            host_step_o,
    input  omp_ts_now_t                             now_i,
    input  omp_ts_clock_info_t                      clock_info_i,
    input  omp_ts_pdelay_info_t [CFG.num_ports-1:0] pdelay_info_i,
    input  omp_ts_pd_evt_t      [CFG.num_ports-1:0] pd_evt_i,
    input  omp_ts_rx_evt_t      [CFG.num_ports-1:0] rx_evt_i,
    input  omp_ts_tx_evt_t      [CFG.num_ports-1:0] tx_evt_i,
    input  omp_ts_tx_msg_evt_t  [CFG.num_ports-1:0] tx_msg_evt_i,
    output omp_ts_servo_ctrl_t                      servo_ctrl_o,
    input  omp_ts_sync_info_t                       sync_info_i,
    input  omp_ts_sync_evt_t    [CFG.num_ports-1:0] sync_evt_i,
    input  omp_ts_servo_info_t                      servo_info_i,
    input  omp_ts_servo_evt_t                       servo_evt_i,
    output logic                                    irq_o
);

  // Address layout: PADDR[15:8] page, PADDR[7:2] word in the page
  localparam int unsigned DataWidth = 32;
  localparam int unsigned PageWidth = 8;
  localparam int unsigned IndexWidth = 6;
  localparam int unsigned NumPorts = CFG.num_ports;

  // Pages in select order. Page 0 of the address map holds both the global
  // registers and, in words 0x10 to 0x27, the clock registers.
  localparam int unsigned PageGlobal = 0;
  localparam int unsigned PageClock = 1;
  localparam int unsigned PagePortBase = 2;
  localparam int unsigned NumPages = PagePortBase + NumPorts;
  localparam logic [IndexWidth-1:0] IdxClockFirst = 6'h10;
  localparam logic [IndexWidth-1:0] IdxClockLast = 6'h27;

  typedef enum logic [1:0] {
    StIdle,
    StRead,
    StSelect,
    StDone
  } state_e;

  state_e state_q;

  // Setup phase decode
  logic [PageWidth-1:0] req_page;
  logic [IndexWidth-1:0] req_index;
  logic [NumPages-1:0] req_select;
  logic [NumPages-1:0] dec_select_q;
  logic [IndexWidth-1:0] dec_index_q;
  logic dec_write_q;
  logic [DataWidth-1:0] dec_wdata_q;

  // Page answers
  logic [NumPages-1:0] page_write;
  logic [NumPages-1:0] page_read;
  logic [NumPages-1:0][DataWidth-1:0] page_rdata;
  logic [NumPages-1:0] page_hit;
  logic [NumPages-1:0] page_error;
  logic [NumPages-1:0][DataWidth-1:0] page_rdata_q;
  logic [NumPages-1:0] page_ok_q;
  logic [DataWidth-1:0] selected_rdata;
  logic selected_ok;

  // Access response
  logic pready_q;
  logic pslverr_q;
  logic [DataWidth-1:0] prdata_q;

  // Cross-page state
  logic [NumPorts-1:0] port_slave;
  logic [NumPorts-1:0] as_capable_change;
  logic [NumPorts-1:0] sync_timeout;

  // --------------------------------------------------------------------------
  // APB access

  assign req_page  = apb_req_i.paddr[15:8];
  assign req_index = apb_req_i.paddr[7:2];

  always_comb begin
    req_select = '0;
    if (req_page == '0) begin
      req_select[PageGlobal] = req_index < IdxClockFirst || req_index > IdxClockLast;
      req_select[PageClock]  = req_index >= IdxClockFirst && req_index <= IdxClockLast;
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      req_select[PagePortBase+p] = req_page == PageWidth'(p + 1);
    end
  end

  // An access found in the access phase, as after a reset in its middle,
  // starts like one in its setup phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      case (state_q)
        StIdle: begin
          if (apb_req_i.psel) begin
            state_q <= StRead;
          end
        end
        StRead: begin
          state_q <= StSelect;
        end
        StSelect: begin
          state_q   <= StDone;
          pready_q  <= 1'b1;
          pslverr_q <= !selected_ok;
          prdata_q  <= selected_ok ? selected_rdata : '0;
        end
        StDone: begin
          state_q <= StIdle;
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_select_q <= '0;
    end else if (state_q == StIdle && apb_req_i.psel) begin
      dec_select_q <= req_select;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && apb_req_i.psel) begin
      dec_index_q <= req_index;
      dec_write_q <= apb_req_i.pwrite;
      dec_wdata_q <= apb_req_i.pwdata;
    end
  end

  always_comb begin
    for (int unsigned n = 0; n < NumPages; n++) begin
      page_write[n] = state_q == StRead && dec_write_q && dec_select_q[n];
      page_read[n]  = state_q == StRead && !dec_write_q && dec_select_q[n];
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StRead) begin
      for (int unsigned n = 0; n < NumPages; n++) begin
        page_rdata_q[n] <= dec_select_q[n] ? page_rdata[n] : '0;
        page_ok_q[n]    <= dec_select_q[n] && page_hit[n] && !page_error[n];
      end
    end
  end

  // Page select, an OR of the one selected page
  always_comb begin
    selected_rdata = '0;
    for (int unsigned n = 0; n < NumPages; n++) begin
      selected_rdata = selected_rdata | page_rdata_q[n];
    end
    selected_ok = |page_ok_q;
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = pready_q;
    apb_rsp_o.pslverr = pslverr_q;
    apb_rsp_o.prdata  = prdata_q;
  end

  logic unused_inputs;
  assign unused_inputs = ^{apb_req_i.penable, apb_req_i.pstrb, apb_req_i.pprot};

  // --------------------------------------------------------------------------
  // Pages

  for (genvar p = 0; p < NumPorts; p++) begin : g_cross
    assign port_slave[p]        = port_ctrl_o[p].role == RoleSlave;
    assign as_capable_change[p] = pd_evt_i[p].as_capable_change;
    assign sync_timeout[p]      = sync_evt_i[p].sync_timeout;
  end

  omp_ts_regs_global #(
      .CFG       (CFG),
      .IndexWidth(IndexWidth),
      .DataWidth (DataWidth)
  ) u_global (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .write_i            (page_write[PageGlobal]),
      .read_i             (page_read[PageGlobal]),
      .index_i            (dec_index_q),
      .wdata_i            (dec_wdata_q),
      .rdata_o            (page_rdata[PageGlobal]),
      .hit_o              (page_hit[PageGlobal]),
      .error_o            (page_error[PageGlobal]),
      .ctrl_o             (ctrl_o),
      .servo_ctrl_o       (servo_ctrl_o),
      .sync_info_i        (sync_info_i),
      .servo_info_i       (servo_info_i),
      .servo_evt_i        (servo_evt_i),
      .as_capable_change_i(as_capable_change),
      .sync_timeout_i     (|sync_timeout),
      .irq_o              (irq_o)
  );

  omp_ts_regs_clock #(
      .IndexWidth(IndexWidth),
      .DataWidth (DataWidth)
  ) u_clock (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .time_rst_ni  (time_rst_ni),
      .write_i      (page_write[PageClock]),
      .read_i       (page_read[PageClock]),
      .index_i      (dec_index_q),
      .wdata_i      (dec_wdata_q),
      .rdata_o      (page_rdata[PageClock]),
      .hit_o        (page_hit[PageClock]),
      .error_o      (page_error[PageClock]),
      .grandmaster_i(ctrl_o.grandmaster),
      .rate_bound_i (ctrl_o.rate_bound),
      .now_i        (now_i),
      .clock_info_i (clock_info_i),
      .inc_load_o   (inc_load_o),
      .trim_o       (trim_o),
      .host_step_o  (host_step_o)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic other_slave;

    assign other_slave = |(port_slave & ~(NumPorts'(1) << p));

    omp_ts_regs_port #(
        .IndexWidth(IndexWidth),
        .DataWidth (DataWidth)
    ) u_port (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .write_i      (page_write[PagePortBase+p]),
        .read_i       (page_read[PagePortBase+p]),
        .index_i      (dec_index_q),
        .wdata_i      (dec_wdata_q),
        .rdata_o      (page_rdata[PagePortBase+p]),
        .hit_o        (page_hit[PagePortBase+p]),
        .error_o      (page_error[PagePortBase+p]),
        .other_slave_i(other_slave),
        .port_ctrl_o  (port_ctrl_o[p]),
        .pdelay_info_i(pdelay_info_i[p]),
        .pd_evt_i     (pd_evt_i[p]),
        .rx_evt_i     (rx_evt_i[p]),
        .tx_evt_i     (tx_evt_i[p]),
        .tx_msg_evt_i (tx_msg_evt_i[p]),
        .sync_evt_i   (sync_evt_i[p])
    );
  end

`ifndef SYNTHESIS
  // verilog_format: off
  // APB slave rules
  pready_in_access_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable);
  pslverr_with_pready_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      apb_rsp_o.pslverr |-> apb_rsp_o.pready);
  rdata_zero_on_error_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      apb_rsp_o.pslverr |-> apb_rsp_o.prdata == '0);
  two_wait_states_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      state_q == StIdle && apb_req_i.psel |-> ##3 apb_rsp_o.pready);
  pready_one_cycle_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      apb_rsp_o.pready |=> !apb_rsp_o.pready);
  master_holds_access_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=>
      apb_req_i.psel && apb_req_i.penable && $stable(apb_req_i.paddr) &&
      $stable(apb_req_i.pwrite) && $stable(apb_req_i.pwdata));

  // Decode
  one_page_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      $onehot0(dec_select_q));
  one_answer_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      state_q == StSelect |-> $onehot0(page_ok_q));

  // Control outputs
  one_slave_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      $onehot0(port_slave));
  strobes_one_cycle_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      inc_load_o.valid || trim_o.valid || host_step_o.valid |=>
      !inc_load_o.valid && !trim_o.valid && !host_step_o.valid);
  strobes_after_write_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      inc_load_o.valid || trim_o.valid || host_step_o.valid |->
      $past(page_write[PageClock]) && state_q == StSelect);
  trim_in_grandmaster_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      trim_o.valid || host_step_o.valid |-> ctrl_o.grandmaster);
  // verilog_format: on
`endif

endmodule
