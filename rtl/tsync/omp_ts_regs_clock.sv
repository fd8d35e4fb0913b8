// Clock registers: increments, rate, trim, time capture and host steps
module omp_ts_regs_clock
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter int unsigned IndexWidth = 6,
    parameter int unsigned DataWidth  = 32
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                time_rst_ni,
    input  logic                                write_i,
    input  logic                                read_i,
    input  logic               [IndexWidth-1:0] index_i,
    input  logic               [ DataWidth-1:0] wdata_i,
    output logic               [ DataWidth-1:0] rdata_o,
    output logic                                hit_o,
    output logic                                error_o,
    input  logic                                grandmaster_i,
    input  logic               [ DataWidth-1:0] rate_bound_i,
    input  omp_ts_now_t                         now_i,
    input  omp_ts_clock_info_t                  clock_info_i,
    output omp_ts_inc_load_t                    inc_load_o,
    output omp_ts_trim_t                        trim_o,
    output omp_ts_step_t                        host_step_o
);

  // Word indices
  localparam logic [IndexWidth-1:0] IdxLocalIncFrac = 6'h10;
  localparam logic [IndexWidth-1:0] IdxLocalIncNs = 6'h11;
  localparam logic [IndexWidth-1:0] IdxSyncIncFrac = 6'h12;
  localparam logic [IndexWidth-1:0] IdxSyncIncNs = 6'h13;
  localparam logic [IndexWidth-1:0] IdxRateLo = 6'h14;
  localparam logic [IndexWidth-1:0] IdxRateHi = 6'h15;
  localparam logic [IndexWidth-1:0] IdxTrim = 6'h16;
  localparam logic [IndexWidth-1:0] IdxStepCount = 6'h17;
  localparam logic [IndexWidth-1:0] IdxTimeCapture = 6'h18;
  localparam logic [IndexWidth-1:0] IdxCapLocalSecHi = 6'h19;
  localparam logic [IndexWidth-1:0] IdxCapLocalSecLo = 6'h1A;
  localparam logic [IndexWidth-1:0] IdxCapLocalNs = 6'h1B;
  localparam logic [IndexWidth-1:0] IdxCapLocalFrac = 6'h1C;
  localparam logic [IndexWidth-1:0] IdxCapSyncSecHi = 6'h1D;
  localparam logic [IndexWidth-1:0] IdxCapSyncSecLo = 6'h1E;
  localparam logic [IndexWidth-1:0] IdxCapSyncNs = 6'h1F;
  localparam logic [IndexWidth-1:0] IdxCapSyncFrac = 6'h20;
  localparam logic [IndexWidth-1:0] IdxCapSteps = 6'h21;
  localparam logic [IndexWidth-1:0] IdxSetSecHi = 6'h22;
  localparam logic [IndexWidth-1:0] IdxSetSecLo = 6'h23;
  localparam logic [IndexWidth-1:0] IdxSetNs = 6'h24;
  localparam logic [IndexWidth-1:0] IdxSetFrac = 6'h25;
  localparam logic [IndexWidth-1:0] IdxTimeCmd = 6'h26;

  localparam int unsigned IncFracWidth = 32;
  localparam int unsigned IncNsWidth = IncWidth - IncFracWidth;
  localparam int unsigned RateHiWidth = RateWidth - DataWidth;
  localparam int unsigned SecHiWidth = SecWidth - DataWidth;

  typedef enum logic [DataWidth-1:0] {
    CmdSet          = 32'd1,
    CmdStepForward  = 32'd2,
    CmdStepBackward = 32'd3
  } time_cmd_e;

  // Staging
  logic [IncFracWidth-1:0] inc_frac_q;
  logic inc_frac_staged_q;
  omp_ts_stamp_t set_time_q;
  logic [DataWidth-1:0] trim_value_q;

  // Capture
  omp_ts_now_t capture_q;

  // High halves latched by a read of the low half
  logic [IncNsWidth-1:0] sync_inc_hi_q;
  logic sync_inc_latched_q;
  logic [RateHiWidth-1:0] rate_hi_q;
  logic rate_latched_q;

  // Strobes
  omp_ts_inc_load_t inc_load_q;
  omp_ts_trim_t trim_q;
  omp_ts_step_t host_step_q;

  // The trim check compares against both bounds, so the negative one is kept
  // ready rather than negating the write data in the access
  logic signed [DataWidth:0] trim_write;
  logic signed [DataWidth:0] bound_negative_q;
  logic trim_refused;

  logic refused;
  logic write_ok;
  logic read_ok;
  logic time_cmd_legal;
  logic staged_ns_legal;

  // Value checks
  always_ff @(posedge clk_i) begin
    bound_negative_q <= -signed'({1'b0, rate_bound_i});
  end

  assign trim_write = signed'({wdata_i[DataWidth-1], wdata_i});
  assign trim_refused = trim_write < 0 ? trim_write < bound_negative_q :
      trim_write > signed'({1'b0, rate_bound_i});
  assign time_cmd_legal = wdata_i inside {CmdSet, CmdStepForward, CmdStepBackward};
  assign staged_ns_legal = set_time_q.ns < NsWidth'(NsPerSecond);

  always_comb begin
    case (index_i)
      IdxTrim: refused = !grandmaster_i || trim_refused;
      IdxSetNs: refused = wdata_i[NsWidth-1:0] >= NsWidth'(NsPerSecond);
      IdxTimeCmd: refused = !grandmaster_i || !time_cmd_legal || !staged_ns_legal;
      default: refused = 1'b0;
    endcase
  end

  // Nothing here may be touched while the clock unit is in reset. We take
  // that reset without a synchronizer of our own, so the first access after
  // its release is exact to the edge. It changes just after an edge, or
  // together with our own reset, so a write takes effect whole or not at all.
  // A time command is still refused while the staged nanoseconds are out of
  // range, which no access or reset can bring about.
  assign write_ok = write_i && time_rst_ni && !refused;
  assign read_ok  = read_i && time_rst_ni;
  assign error_o  = (write_i || read_i) && (!time_rst_ni || (write_i && refused));

  // Staging and capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_frac_q        <= '0;
      inc_frac_staged_q <= 1'b0;
      set_time_q        <= '0;
      trim_value_q      <= '0;
      capture_q         <= '0;
    end else if (write_ok) begin
      case (index_i)
        IdxLocalIncFrac: begin
          inc_frac_q        <= wdata_i;
          inc_frac_staged_q <= 1'b1;
        end
        IdxLocalIncNs: inc_frac_staged_q <= 1'b0;
        IdxTrim: trim_value_q <= wdata_i;
        IdxTimeCapture: capture_q <= now_i;
        IdxSetSecHi: set_time_q.sec[SecWidth-1:DataWidth] <= wdata_i[SecHiWidth-1:0];
        IdxSetSecLo: set_time_q.sec[DataWidth-1:0] <= wdata_i;
        IdxSetNs: set_time_q.ns <= wdata_i[NsWidth-1:0];
        IdxSetFrac: set_time_q.frac <= wdata_i[StampFracWidth-1:0];
        default: ;
      endcase
    end
  end

  // Latches of the high halves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_inc_hi_q      <= '0;
      sync_inc_latched_q <= 1'b0;
      rate_hi_q          <= '0;
      rate_latched_q     <= 1'b0;
    end else if (read_ok) begin
      case (index_i)
        IdxSyncIncFrac: begin
          sync_inc_hi_q      <= clock_info_i.sync_inc[IncWidth-1:IncFracWidth];
          sync_inc_latched_q <= 1'b1;
        end
        IdxSyncIncNs: sync_inc_latched_q <= 1'b0;
        IdxRateLo: begin
          rate_hi_q      <= clock_info_i.rate[RateWidth-1:DataWidth];
          rate_latched_q <= 1'b1;
        end
        IdxRateHi:    rate_latched_q <= 1'b0;
        default:      ;
      endcase
    end
  end

  // Strobes to the clock unit and the servo, one cycle after the write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_load_q  <= '0;
      trim_q      <= '0;
      host_step_q <= '0;
    end else begin
      inc_load_q.valid  <= write_ok && index_i == IdxLocalIncNs;
      trim_q.valid      <= write_ok && index_i == IdxTrim;
      host_step_q.valid <= write_ok && index_i == IdxTimeCmd;
      if (write_ok && index_i == IdxLocalIncNs) begin
        inc_load_q.inc <= {
          wdata_i[IncNsWidth-1:0],
          inc_frac_staged_q ? inc_frac_q : clock_info_i.local_inc[IncFracWidth-1:0]
        };
      end
      if (write_ok && index_i == IdxTrim) begin
        trim_q.rate <= RateWidth'(signed'(wdata_i));
      end
      if (write_ok && index_i == IdxTimeCmd) begin
        host_step_q.set      <= wdata_i == CmdSet;
        host_step_q.negative <= wdata_i == CmdStepBackward;
        host_step_q.value    <= set_time_q;
      end
    end
  end

  assign inc_load_o  = inc_load_q;
  assign trim_o      = trim_q;
  assign host_step_o = host_step_q;

  // Read
  always_comb begin
    rdata_o = '0;
    hit_o   = 1'b1;
    case (index_i)
      IdxLocalIncFrac: rdata_o = clock_info_i.local_inc[IncFracWidth-1:0];
      IdxLocalIncNs: rdata_o = DataWidth'(clock_info_i.local_inc[IncWidth-1:IncFracWidth]);
      IdxSyncIncFrac: rdata_o = clock_info_i.sync_inc[IncFracWidth-1:0];
      IdxSyncIncNs:
      rdata_o = DataWidth'(sync_inc_latched_q ? sync_inc_hi_q :
                                                clock_info_i.sync_inc[IncWidth-1:IncFracWidth]);
      IdxRateLo: rdata_o = clock_info_i.rate[DataWidth-1:0];
      IdxRateHi:
      rdata_o = DataWidth'(rate_latched_q ? rate_hi_q : clock_info_i.rate[RateWidth-1:DataWidth]);
      IdxTrim: rdata_o = trim_value_q;
      IdxStepCount: rdata_o = DataWidth'(clock_info_i.steps);
      IdxTimeCapture: ;
      IdxCapLocalSecHi: rdata_o = DataWidth'(capture_q.local_time.sec[SecWidth-1:DataWidth]);
      IdxCapLocalSecLo: rdata_o = capture_q.local_time.sec[DataWidth-1:0];
      IdxCapLocalNs: rdata_o = DataWidth'(capture_q.local_time.ns);
      IdxCapLocalFrac: rdata_o = DataWidth'(capture_q.local_time.frac);
      IdxCapSyncSecHi: rdata_o = DataWidth'(capture_q.sync_time.sec[SecWidth-1:DataWidth]);
      IdxCapSyncSecLo: rdata_o = capture_q.sync_time.sec[DataWidth-1:0];
      IdxCapSyncNs: rdata_o = DataWidth'(capture_q.sync_time.ns);
      IdxCapSyncFrac: rdata_o = DataWidth'(capture_q.sync_time.frac);
      IdxCapSteps: rdata_o = DataWidth'(capture_q.steps);
      IdxSetSecHi: rdata_o = DataWidth'(set_time_q.sec[SecWidth-1:DataWidth]);
      IdxSetSecLo: rdata_o = set_time_q.sec[DataWidth-1:0];
      IdxSetNs: rdata_o = DataWidth'(set_time_q.ns);
      IdxSetFrac: rdata_o = DataWidth'(set_time_q.frac);
      IdxTimeCmd: ;
      default: hit_o = 1'b0;
    endcase
  end

`ifndef SYNTHESIS
  // verilog_format: off
  no_access_in_clock_reset_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      !time_rst_ni |=> !inc_load_o.valid && !trim_o.valid && !host_step_o.valid);
  trim_within_bound_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      trim_o.valid |-> (trim_o.rate < 0 ? -trim_o.rate : trim_o.rate) <= RateWidth'($past(rate_bound_i)));
  staged_ns_legal_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      set_time_q.ns < NsWidth'(NsPerSecond));
  step_ns_legal_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      host_step_o.valid |-> host_step_o.value.ns < NsWidth'(NsPerSecond));
  step_kind_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      host_step_o.valid |-> !(host_step_o.set && host_step_o.negative));
  // verilog_format: on
`endif

endmodule
