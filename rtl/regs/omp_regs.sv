// Register block behind the APB slave
//
// An access is decoded in its setup phase, read through a multiplexer per
// page and then one across pages, and answered after two wait states. Writes
// take effect in the first access cycle. Accesses to the list bank windows go
// to the gate list engine and wait for its answer. A page sees only its write
// strobe, word index and write data and returns its read word and a hit, so a
// unit adds a page, inline or as a module like the gate list page, without
// touching the others. A unit with tables of its own gets a window instead,
// and decodes the words inside it.
module omp_regs
  import omp_pkg::*;
#(
    // Every size the map needs is fixed by the map itself
    /* verilator lint_off UNUSEDPARAM */
    parameter omp_cfg_t CFG = OmpDefaultCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter type apb_req_t = omp_apb_req_t,
    parameter type apb_rsp_t = omp_apb_rsp_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  apb_req_t                       apb_req_i,
    output apb_rsp_t                       apb_rsp_o,
    output omp_eq_ctrl_t                   eq_ctrl_o,
    input  omp_eq_evt_t                    eq_evt_i,
    output omp_sel_ctrl_t                  sel_ctrl_o,
    input  omp_sel_evt_t                   sel_evt_i,
    output omp_mm_ctrl_t                   mm_ctrl_o,
    input  omp_mm_info_t                   mm_info_i,
    input  omp_mm_evt_t                    mm_evt_i,
    output omp_gcl_ctrl_t                  gcl_ctrl_o,
    input  omp_gcl_info_t                  gcl_info_i,
    input  omp_gcl_evt_t                   gcl_evt_i,
    input  omp_mmrx_evt_t                  mmrx_evt_i,
    output omp_ib_ctrl_t                   ib_ctrl_o,
    input  omp_ib_evt_t                    ib_evt_i,
    input  omp_cls_evt_t                   cls_evt_i,
    output omp_tbl_req_t  [NumWindows-1:0] tbl_o,
    input  omp_tbl_rsp_t  [NumWindows-1:0] tbl_i,
    output logic                           irq_o
);

  // Address layout: PADDR[15:8] page, PADDR[7:2] word in the page
  localparam int unsigned DataWidth = 32;
  localparam int unsigned PageWidth = 8;
  localparam int unsigned IndexWidth = 6;
  localparam int unsigned NumPages = 7;
  localparam int unsigned PageSelWidth = 3;
  localparam int unsigned TableAddrWidth = 14;
  localparam int unsigned WindowWidth = $clog2(NumWindows);
  localparam int unsigned AddrWidth = 16;

  // Table windows: base address and log2 of the size in bytes
  localparam logic [AddrWidth-1:0] WindowBase[NumWindows] = '{
      16'h8000,
      16'h2000,
      16'h3000,
      16'h4000,
      16'h5000,
      16'h6000
  };
  localparam int unsigned WindowBits[NumWindows] = '{14, 11, 12, 11, 12, 13};

  typedef enum logic [PageSelWidth-1:0] {
    PagePort     = 3'd0,
    PageQueue    = 3'd1,
    PageSelect   = 3'd2,
    PageMerge    = 3'd3,
    PageGateList = 3'd4,
    PageMergeRx  = 3'd5,
    PageIngress  = 3'd6
  } page_e;

  // Constant registers
  localparam logic [DataWidth-1:0] IdValue = 32'h4F4D_5054;
  localparam logic [DataWidth-1:0] VersionValue = 32'h0001_0000;

  // Port page
  localparam logic [IndexWidth-1:0] IdxId = 6'h00;
  localparam logic [IndexWidth-1:0] IdxVersion = 6'h01;
  localparam logic [IndexWidth-1:0] IdxPortCtrl = 6'h02;
  localparam logic [IndexWidth-1:0] IdxIrqStatus = 6'h04;
  localparam logic [IndexWidth-1:0] IdxIrqEnable = 6'h05;

  // Queue page
  localparam logic [IndexWidth-1:0] IdxEqCtrl = 6'h00;
  localparam logic [IndexWidth-1:0] IdxQueuePart = 6'h08;
  localparam logic [IndexWidth-1:0] IdxQueueMaxSdu = 6'h10;
  localparam logic [IndexWidth-1:0] IdxQueueCounters = 6'h20;

  // Select page
  localparam logic [IndexWidth-1:0] IdxSelCtrl = 6'h00;
  localparam logic [IndexWidth-1:0] IdxAbandon = 6'h04;

  // Merge page
  localparam logic [IndexWidth-1:0] IdxMmCtrl = 6'h00;
  localparam logic [IndexWidth-1:0] IdxMmStatus = 6'h01;
  localparam logic [IndexWidth-1:0] IdxHoldAdvance = 6'h02;
  localparam logic [IndexWidth-1:0] IdxReleaseAdvance = 6'h03;
  localparam logic [IndexWidth-1:0] IdxMergeCounters = 6'h08;
  localparam logic [IndexWidth-1:0] IdxTxOverrun = 6'h10;

  // Register layouts
  typedef struct packed {
    logic [29:0] reserved;
    logic [1:0]  speed;
  } port_ctrl_t;

  typedef struct packed {
    logic [24:0] reserved;
    logic        stream_blocked;
    logic        sg_config_error;
    logic        sg_config_changed;
    logic        tx_error;
    logic        verify_done;
    logic        config_error;
    logic        config_changed;
  } irq_bits_t;

  typedef struct packed {
    logic [7:0] reserved1;
    logic [7:0] ct_enable;
    logic [7:0] ct_threshold;
    logic [6:0] reserved0;
    logic       enable;
  } eq_ctrl_reg_t;

  typedef struct packed {
    logic [2:0]  reserved1;
    logic [12:0] size;
    logic [3:0]  reserved0;
    logic [11:0] base;
  } queue_part_t;

  typedef struct packed {
    logic [7:0] reserved2;
    logic [7:0] verify_time;
    logic [5:0] reserved1;
    logic [1:0] add_frag_size;
    logic [5:0] reserved0;
    logic       verify_disable;
    logic       preempt_enable;
  } mm_ctrl_reg_t;

  localparam logic [DataWidth-1:0] PortCtrlMask = 32'h0000_0003;
  localparam logic [DataWidth-1:0] IrqMask = 32'h0000_007F;
  localparam logic [DataWidth-1:0] EqCtrlMask = 32'h00FF_FF01;
  localparam logic [DataWidth-1:0] QueuePartMask = 32'h1FFF_0FFF;
  localparam logic [DataWidth-1:0] MmCtrlMask = 32'h00FF_0303;

  // Reset values
  localparam port_ctrl_t PortCtrlReset = 32'h0000_0002;
  localparam eq_ctrl_reg_t EqCtrlReset = 32'h0000_0801;
  localparam int unsigned QueueSizeReset = 512;
  localparam logic [10:0] MaxSduReset = 11'd1524;
  localparam mm_ctrl_reg_t MmCtrlReset = 32'h000A_0000;

  // Counter banks
  localparam int unsigned NumQueueCounters = 3 * NumClasses + 1;
  localparam int unsigned NumMergeCounters = 6;
  localparam int unsigned CtErrorCounter = 3 * NumClasses;

  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StSelect,
    StTable,
    StDone
  } state_e;

  state_e state_q;

  // Access decode
  logic [PageWidth-1:0] req_page;
  logic req_window;
  logic [WindowWidth-1:0] req_window_idx;
  logic [TableAddrWidth-1:0] req_word;
  logic req_to_table;
  logic [PageSelWidth-1:0] dec_page_q;
  logic dec_page_valid_q;
  logic [IndexWidth-1:0] dec_index_q;
  logic dec_window_q;
  logic [WindowWidth-1:0] dec_window_idx_q;
  logic dec_write_q;
  logic [DataWidth-1:0] dec_wdata_q;
  logic [TableAddrWidth-1:0] dec_word_q;
  omp_tbl_rsp_t table_rsp;

  // Access response
  logic pready_q;
  logic pslverr_q;
  logic [DataWidth-1:0] prdata_q;
  logic tbl_valid_q;
  logic [NumPages-1:0] write_page;
  logic [NumPages-1:0][DataWidth-1:0] page_rdata;
  logic [NumPages-1:0] page_hit;
  logic [NumPages-1:0][DataWidth-1:0] page_rdata_q;
  logic [NumPages-1:0] page_hit_q;
  logic selected_hit;
  logic [DataWidth-1:0] selected_rdata;

  // Port page
  port_ctrl_t port_ctrl_q;
  irq_bits_t irq_status_q;
  irq_bits_t irq_enable_q;
  irq_bits_t irq_set;
  irq_bits_t irq_clear;
  omp_verify_e verify_status_q;

  // Queue page
  eq_ctrl_reg_t eq_ctrl_q;
  queue_part_t [NumClasses-1:0] queue_part_q;
  logic [NumClasses-1:0][LenWidth-1:0] max_sdu_q;
  logic [NumQueueCounters-1:0] queue_events;
  logic [NumQueueCounters-1:0] queue_clear;
  logic [NumQueueCounters-1:0][DataWidth-1:0] queue_counts;

  // Select page
  logic [NumClasses-1:0] preemptable_q;
  logic abandon_clear;
  logic [0:0][DataWidth-1:0] abandon_count;

  // Merge page
  mm_ctrl_reg_t mm_ctrl_q;
  logic [NumMergeCounters-1:0] merge_events;
  logic [NumMergeCounters-1:0] merge_clear;
  logic [NumMergeCounters-1:0][DataWidth-1:0] merge_counts;
  logic [NumClasses-1:0] overrun_clear;
  logic [NumClasses-1:0][DataWidth-1:0] overrun_counts;

  // --------------------------------------------------------------------------
  // APB access

  assign req_page = apb_req_i.paddr[15:8];

  // Window decode, and the word address inside the window
  always_comb begin
    req_window     = 1'b0;
    req_window_idx = '0;
    req_word       = '0;
    for (int unsigned w = 0; w < NumWindows; w++) begin
      if (apb_req_i.paddr >> WindowBits[w] == WindowBase[w] >> WindowBits[w]) begin
        req_window = 1'b1;
        req_window_idx = WindowWidth'(w);
        req_word = TableAddrWidth'((17'(apb_req_i.paddr) & ((17'd1 << WindowBits[w]) - 1'b1)) >> 2);
      end
    end
  end

  // The operational list bank is read only, so its writes end here
  assign req_to_table = req_window && !(req_window_idx == WindowWidth'(WinGcl)
      && apb_req_i.paddr[13] && apb_req_i.pwrite);

  // Window answer. An index past the last window never reaches StTable, and
  // would end its access with PSLVERR.
  always_comb begin
    table_rsp       = '0;
    table_rsp.ready = 1'b1;
    table_rsp.error = 1'b1;
    for (int unsigned w = 0; w < NumWindows; w++) begin
      if (dec_window_idx_q == WindowWidth'(w)) begin
        table_rsp = tbl_i[w];
      end
    end
  end

  // An access found in the access phase, as after a reset in its middle,
  // starts like one in its setup phase.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
      prdata_q    <= '0;
      tbl_valid_q <= 1'b0;
    end else begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      case (state_q)
        StIdle: begin
          if (apb_req_i.psel) begin
            if (req_to_table) begin
              state_q     <= StTable;
              tbl_valid_q <= 1'b1;
            end else begin
              state_q <= StRead;
            end
          end
        end
        StRead: begin
          state_q <= StSelect;
        end
        StSelect: begin
          state_q   <= StDone;
          pready_q  <= 1'b1;
          pslverr_q <= !selected_hit;
          prdata_q  <= selected_rdata;
        end
        StTable: begin
          if (table_rsp.ready) begin
            state_q     <= StDone;
            tbl_valid_q <= 1'b0;
            pready_q    <= 1'b1;
            pslverr_q   <= table_rsp.error;
            prdata_q    <= table_rsp.rdata;
          end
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

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && apb_req_i.psel) begin
      dec_page_q       <= req_page[PageSelWidth-1:0];
      dec_page_valid_q <= req_page < PageWidth'(NumPages);
      dec_index_q      <= apb_req_i.paddr[7:2];
      dec_window_q     <= req_window;
      dec_window_idx_q <= req_window_idx;
      dec_write_q      <= apb_req_i.pwrite;
      dec_wdata_q      <= apb_req_i.pwdata;
      dec_word_q       <= req_word;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPages; p++) begin
      write_page[p] = state_q == StRead && dec_write_q && !dec_window_q && dec_page_valid_q &&
          dec_page_q == PageSelWidth'(p);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StRead) begin
      page_rdata_q <= page_rdata;
      page_hit_q   <= page_hit;
    end
  end

  // Page select. Operational bank writes are dropped without an error.
  always_comb begin
    selected_rdata = '0;
    selected_hit   = dec_window_q;
    for (int unsigned p = 0; p < NumPages; p++) begin
      if (dec_page_valid_q && dec_page_q == PageSelWidth'(p)) begin
        selected_rdata = page_rdata_q[p];
        selected_hit   = page_hit_q[p];
      end
    end
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = pready_q;
    apb_rsp_o.pslverr = pslverr_q;
    apb_rsp_o.prdata  = prdata_q;
  end

  // PSTRB and PPROT are ignored, and time steps are not counted
  logic unused_inputs;
  assign unused_inputs = ^{apb_req_i.pstrb, apb_req_i.pprot, gcl_evt_i.time_step};

  always_comb begin
    for (int unsigned w = 0; w < NumWindows; w++) begin
      tbl_o[w].valid = tbl_valid_q && dec_window_idx_q == WindowWidth'(w);
      tbl_o[w].write = dec_write_q;
      tbl_o[w].addr  = dec_word_q;
      tbl_o[w].wdata = dec_wdata_q;
    end
  end

  // --------------------------------------------------------------------------
  // Port page

  // VERIFY_DONE marks the verify status arriving at an end state
  always_comb begin
    irq_set = '0;
    irq_set.config_changed = gcl_evt_i.config_changed;
    irq_set.config_error = gcl_evt_i.config_error;
    irq_set.verify_done    = mm_info_i.verify_status != verify_status_q &&
        (mm_info_i.verify_status == VerifySucceeded || mm_info_i.verify_status == VerifyFailed);
    irq_set.tx_error = mm_evt_i.underrun || eq_evt_i.ct_error;
    irq_set.sg_config_changed = cls_evt_i.sg_config_changed;
    irq_set.sg_config_error = cls_evt_i.sg_config_error;
    irq_set.stream_blocked = cls_evt_i.stream_blocked;
    irq_clear = '0;
    if (write_page[PagePort] && dec_index_q == IdxIrqStatus) begin
      irq_clear = irq_bits_t'(dec_wdata_q & IrqMask);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_ctrl_q     <= PortCtrlReset;
      irq_status_q    <= '0;
      irq_enable_q    <= '0;
      verify_status_q <= VerifyInitial;
    end else begin
      verify_status_q <= mm_info_i.verify_status;
      irq_status_q    <= (irq_status_q & ~irq_clear) | irq_set;
      if (write_page[PagePort]) begin
        case (dec_index_q)
          IdxPortCtrl: port_ctrl_q <= port_ctrl_t'(dec_wdata_q & PortCtrlMask);
          IdxIrqEnable: irq_enable_q <= irq_bits_t'(dec_wdata_q & IrqMask);
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    page_rdata[PagePort] = '0;
    page_hit[PagePort]   = 1'b1;
    case (dec_index_q)
      IdxId: page_rdata[PagePort] = IdValue;
      IdxVersion: page_rdata[PagePort] = VersionValue;
      IdxPortCtrl: page_rdata[PagePort] = port_ctrl_q;
      IdxIrqStatus: page_rdata[PagePort] = irq_status_q;
      IdxIrqEnable: page_rdata[PagePort] = irq_enable_q;
      default: page_hit[PagePort] = 1'b0;
    endcase
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // --------------------------------------------------------------------------
  // Queue page

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_ctrl_q <= EqCtrlReset;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        queue_part_q[c]      <= '0;
        queue_part_q[c].base <= 12'(c * QueueSizeReset);
        queue_part_q[c].size <= 13'(QueueSizeReset);
        max_sdu_q[c]         <= MaxSduReset;
      end
    end else if (write_page[PageQueue]) begin
      if (dec_index_q == IdxEqCtrl) begin
        eq_ctrl_q <= eq_ctrl_reg_t'(dec_wdata_q & EqCtrlMask);
      end
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (dec_index_q == IdxQueuePart + IndexWidth'(c)) begin
          queue_part_q[c] <= queue_part_t'(dec_wdata_q & QueuePartMask);
        end
        if (dec_index_q == IdxQueueMaxSdu + IndexWidth'(c)) begin
          max_sdu_q[c] <= dec_wdata_q[LenWidth-1:0];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      queue_events[c]              = eq_evt_i.drop_sdu[c];
      queue_events[NumClasses+c]   = eq_evt_i.drop_room[c];
      queue_events[2*NumClasses+c] = eq_evt_i.drop_error[c];
    end
    queue_events[CtErrorCounter] = eq_evt_i.ct_error;
    for (int unsigned n = 0; n < NumQueueCounters; n++) begin
      queue_clear[n] = write_page[PageQueue] && dec_index_q == IdxQueueCounters + IndexWidth'(n);
    end
  end

  omp_regs_counters #(
      .Count(NumQueueCounters),
      .Width(DataWidth)
  ) u_queue_counters (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(queue_events),
      .clear_i(queue_clear),
      .value_o(queue_counts)
  );

  always_comb begin
    page_rdata[PageQueue] = '0;
    page_hit[PageQueue]   = 1'b1;
    case (dec_index_q) inside
      IdxEqCtrl: page_rdata[PageQueue] = eq_ctrl_q;
      [IdxQueuePart : IdxQueuePart + 7]: page_rdata[PageQueue] = queue_part_q[dec_index_q[2:0]];
      [IdxQueueMaxSdu : IdxQueueMaxSdu + 7]:
      page_rdata[PageQueue] = DataWidth'(max_sdu_q[dec_index_q[2:0]]);
      [IdxQueueCounters : IdxQueueCounters + IndexWidth'(NumQueueCounters - 1)]: ;
      default: page_hit[PageQueue] = 1'b0;
    endcase
    for (int unsigned n = 0; n < NumQueueCounters; n++) begin
      if (dec_index_q == IdxQueueCounters + IndexWidth'(n)) begin
        page_rdata[PageQueue] = queue_counts[n];
      end
    end
  end

  always_comb begin
    eq_ctrl_o              = '0;
    eq_ctrl_o.enable       = eq_ctrl_q.enable;
    eq_ctrl_o.ct_threshold = eq_ctrl_q.ct_threshold;
    // Only express classes cut through
    eq_ctrl_o.ct_enable    = eq_ctrl_q.ct_enable & ~preemptable_q;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      eq_ctrl_o.base[c]    = queue_part_q[c].base;
      eq_ctrl_o.size[c]    = queue_part_q[c].size;
      eq_ctrl_o.max_sdu[c] = max_sdu_q[c];
    end
  end

  // --------------------------------------------------------------------------
  // Select page

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preemptable_q <= '0;
    end else if (write_page[PageSelect] && dec_index_q == IdxSelCtrl) begin
      preemptable_q <= dec_wdata_q[NumClasses-1:0];
    end
  end

  assign abandon_clear = write_page[PageSelect] && dec_index_q == IdxAbandon;

  omp_regs_counters #(
      .Count(1),
      .Width(DataWidth)
  ) u_select_counters (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(sel_evt_i.abandon),
      .clear_i(abandon_clear),
      .value_o(abandon_count)
  );

  always_comb begin
    page_rdata[PageSelect] = '0;
    page_hit[PageSelect]   = 1'b1;
    case (dec_index_q)
      IdxSelCtrl: page_rdata[PageSelect] = DataWidth'(preemptable_q);
      IdxAbandon: page_rdata[PageSelect] = abandon_count[0];
      default: page_hit[PageSelect] = 1'b0;
    endcase
  end

  always_comb begin
    sel_ctrl_o               = '0;
    sel_ctrl_o.speed         = speed_of(port_ctrl_q.speed);
    sel_ctrl_o.preemptable   = preemptable_q;
    sel_ctrl_o.add_frag_size = mm_ctrl_q.add_frag_size;
  end

  // --------------------------------------------------------------------------
  // Merge page

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mm_ctrl_q <= MmCtrlReset;
    end else if (write_page[PageMerge] && dec_index_q == IdxMmCtrl) begin
      mm_ctrl_q <= mm_ctrl_reg_t'(dec_wdata_q & MmCtrlMask);
    end
  end

  always_comb begin
    merge_events = {
      mm_evt_i.verify_sent,
      mm_evt_i.underrun,
      mm_evt_i.hold,
      mm_evt_i.tx_fragment,
      mm_evt_i.tx_preempt,
      mm_evt_i.tx_express
    };
    for (int unsigned n = 0; n < NumMergeCounters; n++) begin
      merge_clear[n] = write_page[PageMerge] && dec_index_q == IdxMergeCounters + IndexWidth'(n);
    end
    for (int unsigned c = 0; c < NumClasses; c++) begin
      overrun_clear[c] = write_page[PageMerge] && dec_index_q == IdxTxOverrun + IndexWidth'(c);
    end
  end

  omp_regs_counters #(
      .Count(NumMergeCounters),
      .Width(DataWidth)
  ) u_merge_counters (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(merge_events),
      .clear_i(merge_clear),
      .value_o(merge_counts)
  );

  omp_regs_counters #(
      .Count(NumClasses),
      .Width(DataWidth)
  ) u_overrun_counters (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(mm_evt_i.overrun),
      .clear_i(overrun_clear),
      .value_o(overrun_counts)
  );

  always_comb begin
    page_rdata[PageMerge] = '0;
    page_hit[PageMerge]   = 1'b1;
    case (dec_index_q) inside
      IdxMmCtrl: page_rdata[PageMerge] = mm_ctrl_q;
      IdxMmStatus:
      page_rdata[PageMerge] = {27'b0, mm_info_i.preempt_active, 1'b0, mm_info_i.verify_status};
      IdxHoldAdvance: page_rdata[PageMerge] = DataWidth'(mm_info_i.hold_advance_ns);
      IdxReleaseAdvance: page_rdata[PageMerge] = DataWidth'(mm_info_i.release_advance_ns);
      [IdxMergeCounters : IdxMergeCounters + IndexWidth'(NumMergeCounters - 1)]: ;
      [IdxTxOverrun : IdxTxOverrun + IndexWidth'(NumClasses - 1)]:
      page_rdata[PageMerge] = overrun_counts[dec_index_q[2:0]];
      default: page_hit[PageMerge] = 1'b0;
    endcase
    for (int unsigned n = 0; n < NumMergeCounters; n++) begin
      if (dec_index_q == IdxMergeCounters + IndexWidth'(n)) begin
        page_rdata[PageMerge] = merge_counts[n];
      end
    end
  end

  always_comb begin
    mm_ctrl_o                = '0;
    mm_ctrl_o.speed          = speed_of(port_ctrl_q.speed);
    mm_ctrl_o.preempt_enable = mm_ctrl_q.preempt_enable;
    mm_ctrl_o.verify_disable = mm_ctrl_q.verify_disable;
    mm_ctrl_o.verify_time_ms = mm_ctrl_q.verify_time;
    mm_ctrl_o.add_frag_size  = mm_ctrl_q.add_frag_size;
  end

  // --------------------------------------------------------------------------
  // Gate list page

  omp_regs_gcl #(
      .IndexWidth(IndexWidth),
      .DataWidth (DataWidth)
  ) u_gcl_page (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (write_page[PageGateList]),
      .index_i       (dec_index_q),
      .wdata_i       (dec_wdata_q),
      .rdata_o       (page_rdata[PageGateList]),
      .hit_o         (page_hit[PageGateList]),
      .ctrl_o        (gcl_ctrl_o),
      .info_i        (gcl_info_i),
      .config_error_i(gcl_evt_i.config_error)
  );

  // --------------------------------------------------------------------------
  // Receive pages

  omp_regs_rx #(
      .IndexWidth(IndexWidth),
      .DataWidth (DataWidth)
  ) u_rx_pages (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .write_i   (write_page[PageIngress:PageMergeRx]),
      .index_i   (dec_index_q),
      .wdata_i   (dec_wdata_q),
      .rdata_o   (page_rdata[PageIngress:PageMergeRx]),
      .hit_o     (page_hit[PageIngress:PageMergeRx]),
      .mmrx_evt_i(mmrx_evt_i),
      .ib_ctrl_o (ib_ctrl_o),
      .ib_evt_i  (ib_evt_i)
  );

  // --------------------------------------------------------------------------
  // Helpers

  // SPEED 3 acts as 10 Gb/s
  function automatic omp_speed_e speed_of(logic [1:0] code);
    return (code == 2'd3) ? Speed10G : omp_speed_e'(code);
  endfunction

`ifndef SYNTHESIS
  // verilog_format: off
  // APB slave rules
  pready_in_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable);
  pslverr_with_pready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_rsp_o.pslverr |-> apb_rsp_o.pready);
  register_wait_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StIdle && apb_req_i.psel && !req_to_table |-> ##3 apb_rsp_o.pready);
  master_holds_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=>
      apb_req_i.psel && apb_req_i.penable && $stable(apb_req_i.paddr) &&
      $stable(apb_req_i.pwrite) && $stable(apb_req_i.pwdata));

  // Table handshakes
  table_index_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StTable |-> dec_window_idx_q < WindowWidth'(NumWindows));
  for (genvar w = 0; w < NumWindows; w++) begin : g_table_checks
    table_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tbl_o[w].valid && !tbl_i[w].ready |=> tbl_o[w].valid && $stable(tbl_o[w]));
    table_ready_with_valid_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tbl_i[w].ready |-> tbl_o[w].valid);
    table_one_transfer_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tbl_o[w].valid && tbl_i[w].ready |=> !tbl_o[w].valid);
    table_only_for_window_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tbl_o[w].valid |-> state_q == StTable && dec_window_q);
    // List RAMs are not cleared at reset, so only the windows held in flops
    // or behind valid bits must answer known data
    if (w != WinGcl && w != WinStreamGate) begin : g_known
      table_rdata_known_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          tbl_i[w].ready && !tbl_o[w].write |-> !$isunknown(tbl_i[w].rdata));
    end
  end

  // Control outputs
  irq_follows_status_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      irq_o == |(irq_status_q & irq_enable_q));
  speed_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sel_ctrl_o.speed inside {Speed1G, Speed2G5, Speed10G});
  // verilog_format: on
`endif

endmodule
