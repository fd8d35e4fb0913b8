// Top-level testbench of omp_tsn_port
module tb_top;
  import omp_pkg::*;
  import omp_tb_pkg::*;

  localparam real ClockPeriodNs = 1.876;
  localparam int unsigned ClockPeriodPs = 1876;
  localparam int unsigned LibraryMaxBytes = 131072;
  localparam int unsigned LibraryMaxTemplates = 128;
  localparam int unsigned CeDenominator = 533000;

  // Clock, cycle count, reset
  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned watchdog_cycles = 4_000_000;
  int unsigned tb_error_count;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriodNs / 2.0) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle >= watchdog_cycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  function automatic void tb_fail(input string message);
    tb_error_count++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // Time base
  // The tasks post requests by count so that only the clocked block writes
  // the time itself.
  longint time_ns_count;
  int unsigned time_ps_frac;
  int unsigned time_set_requests;
  int unsigned time_set_applied;
  longint time_set_value;
  int unsigned time_step_requests;
  int unsigned time_step_applied;
  longint time_step_value;
  omp_time_t ptp_time;

  // Seconds added to the count on the port. The count alone spans 292 years,
  // so a step to another epoch moves these instead.
  longint time_epoch_sec;
  int unsigned epoch_step_requests;
  int unsigned epoch_step_applied;
  longint epoch_step_value;

  function automatic omp_time_t ns_to_time(input longint t_ns);
    omp_time_t value;
    value.sec = 48'(t_ns / NsPerSecond);
    value.ns  = 32'(t_ns % NsPerSecond);
    return value;
  endfunction

  always @(posedge clk) begin
    longint next_ns;
    int unsigned next_frac;
    next_frac = time_ps_frac + ClockPeriodPs;
    next_ns   = time_ns_count + longint'(next_frac) / 1000;
    next_frac = next_frac % 1000;
    if (time_set_requests != time_set_applied) begin
      next_ns   = time_set_value;
      next_frac = 0;
      time_set_applied <= time_set_requests;
    end
    if (time_step_requests != time_step_applied) begin
      next_ns = next_ns + time_step_value;
      time_step_applied <= time_step_requests;
    end
    if (epoch_step_requests != epoch_step_applied) begin
      time_epoch_sec <= time_epoch_sec + epoch_step_value;
      epoch_step_applied <= epoch_step_requests;
    end
    time_ps_frac  <= next_frac;
    time_ns_count <= next_ns;
  end

  assign ptp_time = {48'(time_ns_count / NsPerSecond) + 48'(time_epoch_sec),
                     32'(time_ns_count % NsPerSecond)};

  function automatic longint now_ns();
    return time_ns_count;
  endfunction

  task automatic set_time(input longint t_ns);
    time_set_value = t_ns;
    time_set_requests++;
    @(posedge clk);
    #0;
  endtask

  task automatic time_step(input longint delta_ns);
    time_step_value = delta_ns;
    time_step_requests++;
    @(posedge clk);
    #0;
  endtask

  task automatic epoch_step(input longint delta_sec);
    epoch_step_value = delta_sec;
    epoch_step_requests++;
    @(posedge clk);
    #0;
  endtask

  // Port time of a count value in the current epoch
  function automatic omp_time_t epoch_time(input longint t_ns);
    omp_time_t value;
    value = ns_to_time(t_ns);
    value.sec += 48'(time_epoch_sec);
    return value;
  endfunction

  // PCS clock enable
  omp_speed_e pcs_speed = Speed10G;
  int unsigned ce_accumulator;
  logic tx_ce;

  function automatic int unsigned ce_step(input omp_speed_e speed);
    case (speed)
      Speed1G:  return 31_250;
      Speed2G5: return 78_125;
      default:  return 312_500;
    endcase
  endfunction

  function automatic int unsigned ce_period_cycles(input omp_speed_e speed);
    return (CeDenominator + ce_step(speed) - 1) / ce_step(speed);
  endfunction

  always @(posedge clk) begin
    int unsigned sum;
    sum = ce_accumulator + ce_step(pcs_speed);
    if (sum >= CeDenominator) begin
      ce_accumulator <= sum - CeDenominator;
      tx_ce <= 1'b1;
    end else begin
      ce_accumulator <= sum;
      tx_ce <= 1'b0;
    end
  end

  task automatic set_pcs_speed(input omp_speed_e s);
    pcs_speed = s;
  endtask

  // Device under test
  omp_apb_req_t apb_req;
  omp_apb_rsp_t apb_rsp;
  omp_fab_tx_req_t fab_req;
  omp_fab_tx_rsp_t fab_rsp;
  omp_fab_rx_req_t fab_rx_req;
  omp_fab_rx_rsp_t fab_rx_rsp;
  omp_xgmii_t xgmii_tx;
  omp_xgmii_t xgmii_rx;
  logic rx_ce;
  logic [NumClasses-1:0] tx_gate_state;
  logic irq;

  // Link partner and fabric on the receive side
  omp_xgmii_rx_source u_rx_source (
      .clk      (clk),
      .rst_n    (rst_n),
      .loop_word(xgmii_tx),
      .loop_ce  (tx_ce),
      .xgmii    (xgmii_rx),
      .ce       (rx_ce)
  );

  omp_fab_rx_sink u_rx_sink (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (fab_rx_req),
      .rsp  (fab_rx_rsp)
  );

  omp_tsn_port u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_req_i      (apb_req),
      .apb_rsp_o      (apb_rsp),
      .ptp_time_i     (ptp_time),
      .fab_tx_req_i   (fab_req),
      .fab_tx_rsp_o   (fab_rsp),
      .fab_rx_req_o   (fab_rx_req),
      .fab_rx_rsp_i   (fab_rx_rsp),
      .xgmii_tx_o     (xgmii_tx),
      .tx_ce_i        (tx_ce),
      .tx_gate_state_o(tx_gate_state),
      .xgmii_rx_i     (xgmii_rx),
      .rx_ce_i        (rx_ce),
      .irq_o          (irq)
  );

  // APB master
  localparam int unsigned ApbTimeoutCycles = 10_000;
  bit apb_busy;

  initial apb_req = '0;

  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic slverr);
    int unsigned waited;
    while (apb_busy) @(posedge clk);
    apb_busy = 1'b1;
    @(posedge clk);
    apb_req <= '{
        psel: 1'b1,
        penable: 1'b0,
        pwrite: write,
        paddr: addr,
        pwdata: wdata,
        pstrb: 4'hF,
        pprot: 3'd0
    };
    @(posedge clk);
    apb_req.penable <= 1'b1;
    waited = 0;
    forever begin
      @(posedge clk);
      if (apb_rsp.pready) break;
      waited++;
      if (waited > ApbTimeoutCycles) begin
        $fatal(1, "APB access to 0x%04h got no PREADY in %0d cycles", addr, waited);
      end
    end
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    apb_req <= '0;
    apb_busy = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] unused_rdata;
    logic slverr;
    apb_access(1'b1, addr, data, unused_rdata, slverr);
    if (slverr) tb_fail($sformatf("APB write to 0x%04h answered PSLVERR", addr));
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data, output logic slverr);
    apb_access(1'b0, addr, 32'd0, data, slverr);
  endtask

  // Read that fails the test on PSLVERR
  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    logic slverr;
    apb_read(addr, data, slverr);
    if (slverr) tb_fail($sformatf("APB read of 0x%04h answered PSLVERR", addr));
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] expected,
                            input string name);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected) begin
      tb_fail($sformatf("%s (0x%04h) reads 0x%08h, expected 0x%08h", name, addr, data, expected));
    end
  endtask

  // Frame library
  logic [7:0] library_bytes[LibraryMaxBytes];
  logic [31:0] library_index[3*LibraryMaxTemplates+2];
  int unsigned library_templates;
  int unsigned next_frame_id = 1;

  task automatic load_library();
    string prefix;
    int unsigned total;
    if (!$value$plusargs("FRAMES=%s", prefix)) begin
      library_templates = 0;
      $display("frame library: none given, frames are built in the testbench");
      return;
    end
    $readmemh({prefix, "_index.hex"}, library_index);
    library_templates = library_index[0];
    total = library_index[1];
    if (library_templates == 0 || library_templates > LibraryMaxTemplates ||
        total > LibraryMaxBytes) begin
      $fatal(1, "frame library %s is malformed", prefix);
    end
    $readmemh({prefix, ".hex"}, library_bytes, 0, total - 1);
    $display("frame library: %0d templates, %0d bytes", library_templates, total);
  endtask

  // Header of a frame built here when no library is loaded
  function automatic void build_fallback(ref byte unsigned data[$], input int unsigned len);
    byte unsigned header[$];
    header = '{8'h02, 8'h00, 8'h00, 8'h00, 8'h00, 8'h01, 8'h02, 8'h00, 8'h00, 8'h00, 8'h00, 8'h02};
    header.push_back(TagEtherType[15:8]);
    header.push_back(TagEtherType[7:0]);
    data = header;
    while (data.size() < len) data.push_back(byte'($urandom));
  endfunction

  function automatic tb_frame make_frame(input int unsigned tc, input int unsigned len);
    tb_frame frame;
    int unsigned pick;
    int unsigned offset;
    int unsigned size;
    int unsigned header;
    frame = new();
    if (len < 20) len = 20;
    if (library_templates == 0) begin
      build_fallback(frame.data, len);
    end else begin
      // Pick a template whose header and length fit
      for (int tries = 0; tries < 1000; tries++) begin
        pick   = $urandom_range(library_templates - 1);
        offset = library_index[2+3*pick];
        size   = library_index[3+3*pick];
        header = library_index[4+3*pick];
        if (size >= len && header + 7 <= len) break;
      end
      if (size < len || header + 7 > len) begin
        $fatal(1, "frame library has no template for %0d bytes", len);
      end
      for (int unsigned i = 0; i < len; i++) frame.data.push_back(library_bytes[offset+i]);
    end
    frame.write_tag(next_frame_id, tc);
    next_frame_id++;
    return frame;
  endfunction

  // Scoreboard
  tb_frame frame_by_id[int unsigned];
  tb_frame expected[int unsigned];
  wire_frame seen[$];
  int unsigned send_counter;
  int unsigned last_delivered_seq[NumClasses];
  bit last_delivered_valid[NumClasses];
  int unsigned unexpected_frames;

  // Fabric driver
  tb_frame fab_queue[$];
  tb_frame fab_current;
  int unsigned fabric_gap_percent;
  int unsigned fabric_frame_gap_max;
  int unsigned fab_abort_requests;
  int unsigned fab_abort_applied;
  logic [NumClasses-1:0] fab_room;
  int unsigned fab_words_accepted;
  int unsigned fab_stall_run;
  int unsigned fab_stall_max;

  assign fab_room = fab_rsp.room;

  task automatic send_frame(input tb_frame f);
    f.send_seq = send_counter++;
    f.accepted = 1'b0;
    frame_by_id[f.id] = f;
    if (!f.expect_drop) expected[f.id] = f;
    fab_queue.push_back(f);
  endtask

  function automatic logic [31:0] frame_word(input tb_frame f, input int unsigned index);
    logic [31:0] word;
    word = '0;
    for (int unsigned lane = 0; lane < 4; lane++) begin
      if (4 * index + lane < f.data.size()) word[8*lane+:8] = f.data[4*index+lane];
    end
    return word;
  endfunction

  function automatic omp_fab_tx_req_t frame_beat(input tb_frame f, input int unsigned index);
    omp_fab_tx_req_t beat;
    int unsigned count;
    beat       = '0;
    count      = f.words();
    beat.valid = 1'b1;
    beat.data  = frame_word(f, index);
    beat.first = (index == 0);
    beat.last  = (index == count - 1);
    beat.bytes = beat.last ? 3'(f.data.size() - 4 * (count - 1)) : 3'd4;
    beat.error = beat.last && f.error;
    if (index == 0) begin
      beat.tc            = TcWidth'(f.tc);
      beat.ct_eligible   = f.ct_eligible;
      beat.len_valid     = f.len_valid;
      beat.len           = f.len_valid ? LenWidth'(f.data.size()) : '0;
      beat.seq_gen_valid = f.seq_gen_valid;
      beat.seq_gen_idx   = 6'(f.seq_gen_idx);
    end
    return beat;
  endfunction

  initial begin : fabric_driver
    int unsigned word_index;
    int unsigned stall_left;
    int unsigned gap_left;
    bit stalled_once;
    bit aborted;
    fab_req = '0;
    fab_current = null;
    word_index = 0;
    stall_left = 0;
    gap_left = 0;
    forever begin
      @(posedge clk);

      // Longest run of a word held back by ready
      if (fab_req.valid && !fab_rsp.ready && rst_n) begin
        fab_stall_run++;
        if (fab_stall_run > fab_stall_max) fab_stall_max = fab_stall_run;
      end else begin
        fab_stall_run = 0;
      end

      // Word taken at this edge
      if (fab_req.valid && fab_rsp.ready && rst_n && fab_current != null) begin
        fab_words_accepted++;
        if (word_index == 0) fab_current.first_accept_cycle = cycle;
        word_index++;
        if (word_index == fab_current.words()) begin
          fab_current.last_accept_cycle = cycle;
          fab_current.accepted = 1'b1;
          fab_current = null;
          gap_left = fabric_frame_gap_max == 0 ? 0 : $urandom_range(fabric_frame_gap_max);
        end else if (fab_current.stall_cycles != 0 && !stalled_once &&
                     word_index == fab_current.stall_after_words) begin
          stall_left   = fab_current.stall_cycles;
          stalled_once = 1'b1;
        end
        if (fab_current != null && word_index < fab_current.word_gaps.size())
          stall_left += fab_current.word_gaps[word_index];
      end

      // Frame dropped by a reset, and with it the word on offer
      aborted = fab_abort_requests != fab_abort_applied;
      if (aborted) begin
        fab_abort_applied = fab_abort_requests;
        fab_current = null;
        stall_left = 0;
        gap_left = 0;
      end

      // Next word
      if (fab_current == null && gap_left == 0 && fab_queue.size() != 0) begin
        fab_current  = fab_queue.pop_front();
        word_index   = 0;
        stalled_once = 1'b0;
      end
      if (fab_current == null) begin
        if (gap_left != 0) gap_left--;
        fab_req <= '0;
      end else if (stall_left != 0) begin
        stall_left--;
        fab_req <= '0;
      end else if (fab_req.valid && !fab_rsp.ready && !aborted) begin
        // Hold the word on offer
      end else if (word_index != 0 && fabric_gap_percent != 0 && $urandom_range(
              99
          ) < fabric_gap_percent) begin
        fab_req <= '0;
      end else begin
        fab_req <= frame_beat(fab_current, word_index);
      end
    end
  end

  function automatic bit fabric_idle();
    return fab_queue.size() == 0 && fab_current == null;
  endfunction

  task automatic wait_all_sent(input int unsigned timeout_cycles);
    int unsigned waited;
    waited = 0;
    while (!fabric_idle() || expected.num() != 0) begin
      @(posedge clk);
      waited++;
      if (waited >= timeout_cycles) begin
        tb_fail($sformatf(
                "wait_all_sent: %0d frames queued, %0d expected on the wire after %0d cycles",
                fab_queue.size() + (fab_current != null),
                expected.num(),
                waited
                ));
        return;
      end
    end
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Delivered frame against the frames sent
  function automatic void score_frame(input wire_frame w);
    tb_frame f;
    int unsigned compare_len;
    byte unsigned want[$];
    seen.push_back(w);
    if (!expected.exists(w.id)) begin
      unexpected_frames++;
      if (frame_by_id.exists(w.id) && frame_by_id[w.id].expect_drop) begin
        tb_fail($sformatf("frame %0d was to be dropped but left on the wire", w.id));
      end else begin
        tb_fail($sformatf(
                "unexpected frame id %0d on the wire (tc %0d, %0d bytes)", w.id, w.tc, w.data.size()
                ));
      end
      return;
    end
    f = expected[w.id];
    expected.delete(w.id);
    if (w.error_coded != f.expect_error_coded) begin
      tb_fail($sformatf(
              "frame %0d: error-coded %0b, expected %0b (class %0d, %0d bytes, %0d on the wire, words taken at %0d to %0d, start at %0d)",
              w.id,
              w.error_coded,
              f.expect_error_coded,
              f.tc,
              f.len(),
              w.data.size(),
              f.first_accept_cycle,
              f.last_accept_cycle,
              w.start_cycle
              ));
    end
    // A frame that gets an R-tag is checked against its expected wire bytes
    if (f.wire_data.size() != 0) want = f.wire_data;
    else want = f.data;
    if (!w.error_coded) begin
      if (!w.fcs_ok) tb_fail($sformatf("frame %0d: bad FCS", w.id));
      if (w.data.size() != (want.size() < MinFrameBytes ? MinFrameBytes : want.size())) begin
        tb_fail($sformatf(
                "frame %0d: %0d bytes on the wire, sent %0d", w.id, w.data.size(), want.size()));
      end
    end
    compare_len = w.data.size() < want.size() ? w.data.size() : want.size();
    for (int unsigned i = 0; i < compare_len; i++) begin
      if (w.data[i] != want[i]) begin
        tb_fail($sformatf("frame %0d: byte %0d is 0x%02h, sent 0x%02h", w.id, i, w.data[i], want[i]
                ));
        break;
      end
    end
    if (last_delivered_valid[f.tc] && f.send_seq < last_delivered_seq[f.tc]) begin
      tb_fail($sformatf("frame %0d of class %0d left out of order", w.id, f.tc));
    end
    last_delivered_valid[f.tc] = 1'b1;
    last_delivered_seq[f.tc]   = f.send_seq;
  endfunction

  // Wire monitor and link partner
  int unsigned mon_add_frag_size;
  int unsigned mon_errors;
  int unsigned partner_discards;
  int unsigned verify_seen;
  int unsigned respond_seen;
  int unsigned truncated_packets;
  int unsigned gate_violations;
  int unsigned gap_count;
  longint unsigned gap_byte_sum;
  int unsigned gap_min = 1000;
  mpacket_t mpackets[$];
  bit keep_mpackets = 1'b1;
  int unsigned mpacket_count;
  int mon_log_fd;
  int mon_frame_fd;

  typedef struct {
    int unsigned cycle;
    longint ns;
    logic [7:0] gates;
  } gate_change_t;
  gate_change_t gate_log[$];

  // Start of the latest mPacket, known once its delimiter is seen
  event wire_start_ev;
  mpacket_kind_e wire_start_kind;
  int unsigned wire_start_cycle;

  bit mon_in_packet;
  bit mon_error_code;
  bit mon_after_end;
  int unsigned mon_gap;
  byte unsigned mon_raw[$];
  logic [7:0] mon_word_gates[$];
  bit mon_word_has_lanes[$];
  bit mon_word_carries[$];
  logic [7:0] mon_start_gates;
  int unsigned mon_start_cycle;
  longint mon_start_ns;

  // First cycle each start word is on the bus, taken or not
  bit sof_on_bus;
  int unsigned sof_first_cycle;
  int unsigned mon_start_present_cycle;

  int unsigned pmac_present_cycle;
  bit pmac_open;
  byte unsigned pmac_data[$];
  int unsigned pmac_frame_number;
  int unsigned pmac_next_frag;
  int unsigned pmac_fragments;
  int unsigned pmac_start_cycle;
  longint pmac_start_ns;
  int unsigned pmac_tc;
  int unsigned pmac_id;
  bit smd_seen;
  int unsigned smd_last;

  function automatic void mon_fail(input string message);
    mon_errors++;
    tb_fail({"wire: ", message});
  endfunction

  function automatic string bytes_hex(input byte unsigned bytes[$], input int unsigned first);
    string text;
    text = "";
    for (int unsigned i = first; i < bytes.size(); i++) text = {text, $sformatf("%02h", bytes[i])};
    return text;
  endfunction

  function automatic logic [31:0] trailer_word(input byte unsigned bytes[$]);
    int unsigned n;
    n = bytes.size();
    return {bytes[n-1], bytes[n-2], bytes[n-3], bytes[n-4]};
  endfunction

  // Class and id from the tag of a frame's bytes
  function automatic void read_tag(input byte unsigned bytes[$], output int unsigned id,
                                   output int unsigned tc, output bit found);
    int offset;
    offset = tag_offset(bytes);
    found  = offset >= 0;
    id     = 0;
    tc     = 0;
    if (!found) return;
    id = {bytes[offset+2], bytes[offset+3], bytes[offset+4], bytes[offset+5]};
    tc = 32'(bytes[offset+6][2:0]);
  endfunction

  // Words of an mPacket, from its start word on, that the PCS took while
  // their gate was closed. A test that sets gate_judged_by_test judges these
  // itself, because a time step lets some frames meet their closed gate.
  typedef struct {
    int unsigned tc;
    int unsigned present_cycle;
    int unsigned start_cycle;
    int unsigned words;
  } gate_closed_t;
  bit gate_judged_by_test;
  gate_closed_t gate_closed_log[$];

  function automatic void check_gates(input int unsigned tc, input string what);
    int unsigned closed;
    int unsigned closed_mpacket;
    closed = 0;
    closed_mpacket = 0;
    for (int unsigned i = 0; i < mon_word_gates.size(); i++) begin
      if (mon_word_carries[i] && !mon_word_gates[i][tc]) closed++;
      if (mon_word_has_lanes[i] && !mon_word_gates[i][tc]) closed_mpacket++;
    end
    // TX_OVERRUN counts the start word too, with its preamble bytes
    if (!mon_start_gates[tc]) closed_mpacket++;
    if (gate_judged_by_test && closed_mpacket != 0) begin
      gate_closed_log.push_back('{
          tc: tc,
          present_cycle: mon_start_present_cycle,
          start_cycle: mon_start_cycle,
          words: closed_mpacket
      });
      return;
    end
    if (closed == 0 || gate_judged_by_test) return;
    gate_violations++;
    tb_fail($sformatf("gate: byte of class %0d (%s) presented with its gate closed", tc, what));
  endfunction

  function automatic void deliver(input byte unsigned frame_bytes[$], input bit preemptable,
                                  input int unsigned fragments, input int unsigned start_cycle,
                                  input longint start_ns, input bit fcs_ok, input bit error_coded);
    wire_frame w;
    bit found;
    w = new();
    read_tag(frame_bytes, w.id, w.tc, found);
    w.data          = frame_bytes;
    w.preemptable   = preemptable;
    w.fragments     = fragments;
    w.start_cycle   = start_cycle;
    w.present_cycle = fragments > 1 ? pmac_present_cycle : mon_start_present_cycle;
    w.end_cycle     = cycle;
    w.start_ns      = start_ns;
    w.end_ns        = now_ns();
    w.fcs_ok        = fcs_ok;
    w.error_coded   = error_coded;
    if (!found) begin
      mon_fail($sformatf("frame without a test tag (%0d bytes)", frame_bytes.size()));
      return;
    end
    if (fcs_ok && !error_coded && mon_frame_fd != 0) begin
      $fdisplay(mon_frame_fd, "F %0d %0d %0d %0d %s", w.id, w.tc, preemptable, fragments,
                bytes_hex(frame_bytes, 0));
    end
    score_frame(w);
  endfunction

  // Check a fragment that ends with an mCRC
  function automatic void check_cut(input int unsigned data_bytes);
    int unsigned minimum;
    minimum = 64 * (1 + mon_add_frag_size) - 4;
    if (data_bytes % 4 != 0 || data_bytes < minimum) begin
      mon_fail($sformatf(
               "fragment cut after %0d bytes (minimum %0d, multiple of 4)", data_bytes, minimum));
    end
  endfunction

  function automatic void pmac_discard(input string reason);
    if (!pmac_open) return;
    partner_discards++;
    $display("cycle %0d: partner discards frame %0d (%s)", cycle, pmac_id, reason);
    pmac_open = 1'b0;
    pmac_data.delete();
  endfunction

  // One mPacket, from the byte after /S/ to the byte before /T/ or /E/
  function automatic void end_mpacket(input bit error_coded);
    mpacket_t packet;
    byte unsigned body[$];
    byte unsigned whole[$];
    int smd_index;
    int frag_index;
    logic [31:0] crc;
    logic [31:0] trailer;
    bit found;
    int unsigned id;
    int unsigned tc;
    bit preamble_ok;
    string kind_text;

    packet.frame_number = 0;
    packet.frag_number = 0;
    packet.id = 0;
    packet.tc = 0;
    packet.data_bytes = 0;
    packet.ends_with_fcs = 1'b0;
    packet.start_cycle = mon_start_cycle;
    packet.start_ns = mon_start_ns;
    packet.end_cycle = cycle;
    packet.end_ns = now_ns();
    packet.error_coded = error_coded;
    packet.kind = KindUnknown;
    mpacket_count++;

    if (mon_raw.size() < 7) begin
      mon_fail($sformatf("mPacket of %0d bytes", mon_raw.size()));
      return;
    end
    for (int unsigned i = 7; i < mon_raw.size(); i++) body.push_back(mon_raw[i]);
    packet.data_bytes = body.size() >= 4 ? body.size() - 4 : 0;

    preamble_ok = 1'b1;
    for (int unsigned i = 0; i < 5; i++) if (mon_raw[i] != 8'h55) preamble_ok = 1'b0;
    smd_index  = code_index(mon_raw[6], SmdS);
    frag_index = code_index(mon_raw[6], FragCount);
    kind_text  = "?";
    if (!preamble_ok) begin
      mon_fail("preamble bytes are not 0x55");
    end else if (mon_raw[5] == 8'h55 && mon_raw[6] == Sfd) begin
      packet.kind = KindExpress;
      kind_text   = "E";
    end else if (mon_raw[5] == 8'h55 && mon_raw[6] == SmdV) begin
      packet.kind = KindVerify;
      kind_text   = "V";
    end else if (mon_raw[5] == 8'h55 && mon_raw[6] == SmdR) begin
      packet.kind = KindRespond;
      kind_text   = "R";
    end else if (mon_raw[5] == 8'h55 && smd_index >= 0) begin
      packet.kind = KindStart;
      packet.frame_number = smd_index;
      kind_text = "S";
    end else if (code_index(mon_raw[5], SmdC) >= 0 && frag_index >= 0) begin
      packet.kind = KindContinue;
      packet.frame_number = code_index(mon_raw[5], SmdC);
      packet.frag_number = frag_index;
      kind_text = "C";
    end else begin
      mon_fail($sformatf("unknown delimiter %02h %02h", mon_raw[5], mon_raw[6]));
    end
    if (mon_log_fd != 0) begin
      $fdisplay(mon_log_fd, "M %0d %s %s %s", mon_start_cycle, kind_text, error_coded ? "E" : "T",
                bytes_hex(mon_raw, 0));
    end

    if (!error_coded && body.size() < 4 && packet.kind != KindUnknown) begin
      mon_fail("mPacket too short for its CRC");
      packet.kind = KindUnknown;
    end
    if (body.size() >= 4) trailer = trailer_word(body);

    case (packet.kind)
      KindExpress: begin
        if (error_coded) begin
          read_tag(body, id, tc, found);
          if (found) check_gates(tc, "express");
          deliver(body, 1'b0, 1, mon_start_cycle, mon_start_ns, 1'b0, 1'b1);
        end else begin
          body = body[0:body.size()-5];
          crc  = crc32_bytes(body, 0, body.size());
          read_tag(body, id, tc, found);
          packet.id = id;
          packet.tc = tc;
          packet.ends_with_fcs = 1'b1;
          if (found) check_gates(tc, "express");
          if (crc != trailer) mon_fail($sformatf("express frame %0d: bad FCS", id));
          if (body.size() < MinFrameBytes) mon_fail($sformatf("express frame %0d is short", id));
          deliver(body, 1'b0, 1, mon_start_cycle, mon_start_ns, crc == trailer, 1'b0);
        end
      end

      KindStart: begin
        pmac_discard("new SMD-S");
        if (smd_seen && packet.frame_number != (smd_last + 1) % 4) begin
          mon_fail($sformatf("SMD-S frame count %0d follows %0d", packet.frame_number, smd_last));
        end
        smd_seen = 1'b1;
        smd_last = packet.frame_number;
        if (error_coded) begin
          read_tag(body, id, tc, found);
          if (found) check_gates(tc, "preemptable");
        end else begin
          body = body[0:body.size()-5];
          crc  = crc32_bytes(body, 0, body.size());
          read_tag(body, id, tc, found);
          packet.id = id;
          packet.tc = tc;
          if (found) check_gates(tc, "preemptable");
          if (crc == trailer) begin
            packet.ends_with_fcs = 1'b1;
            if (body.size() < MinFrameBytes)
              mon_fail($sformatf("preemptable frame %0d is short", id));
            deliver(body, 1'b1, 1, mon_start_cycle, mon_start_ns, 1'b1, 1'b0);
          end else if ((crc ^ 32'hFFFF0000) == trailer) begin
            check_cut(body.size());
            pmac_open = 1'b1;
            pmac_data = body;
            pmac_frame_number = packet.frame_number;
            pmac_next_frag = 0;
            pmac_fragments = 1;
            pmac_start_cycle = mon_start_cycle;
            pmac_present_cycle = mon_start_present_cycle;
            pmac_start_ns = mon_start_ns;
            pmac_tc = tc;
            pmac_id = id;
          end else begin
            mon_fail($sformatf("first fragment of frame %0d: neither FCS nor mCRC", id));
          end
        end
      end

      KindContinue: begin
        packet.id = pmac_id;
        packet.tc = pmac_tc;
        if (!pmac_open) begin
          mon_fail("continuation fragment without an open frame");
        end else if (packet.frame_number != pmac_frame_number ||
                     packet.frag_number != pmac_next_frag) begin
          mon_fail($sformatf(
                   "continuation SMD-C %0d frag %0d, expected %0d frag %0d",
                   packet.frame_number,
                   packet.frag_number,
                   pmac_frame_number,
                   pmac_next_frag
                   ));
          pmac_discard("fragment out of sequence");
        end else begin
          check_gates(pmac_tc, "continuation");
          if (error_coded) begin
            pmac_discard("error-coded fragment");
          end else begin
            body  = body[0:body.size()-5];
            whole = pmac_data;
            foreach (body[i]) whole.push_back(body[i]);
            crc = crc32_bytes(whole, 0, whole.size());
            pmac_fragments++;
            if (crc == trailer) begin
              packet.ends_with_fcs = 1'b1;
              if (body.size() < MinFrameBytes) begin
                mon_fail($sformatf("last fragment of frame %0d has %0d bytes", pmac_id, body.size()
                         ));
              end
              pmac_open = 1'b0;
              deliver(whole, 1'b1, pmac_fragments, pmac_start_cycle, pmac_start_ns, 1'b1, 1'b0);
              pmac_data.delete();
            end else if ((crc ^ 32'hFFFF0000) == trailer) begin
              check_cut(body.size());
              pmac_data = whole;
              pmac_next_frag = (pmac_next_frag + 1) % 4;
            end else begin
              mon_fail($sformatf("continuation of frame %0d: neither FCS nor mCRC", pmac_id));
              pmac_discard("bad CRC");
            end
          end
        end
      end

      KindVerify, KindRespond: begin
        if (packet.kind == KindVerify) verify_seen++;
        else respond_seen++;
        if (error_coded || body.size() != MinFrameBytes + 4) begin
          mon_fail($sformatf("verify or respond mPacket of %0d bytes", body.size()));
        end else begin
          body = body[0:body.size()-5];
          foreach (body[i]) if (body[i] != 0) mon_fail("verify or respond data is not zero");
          crc = crc32_bytes(body, 0, body.size());
          if ((crc ^ 32'hFFFF0000) != trailer) mon_fail("verify or respond mCRC is wrong");
        end
      end

      default: ;
    endcase
    if (keep_mpackets) mpackets.push_back(packet);
  endfunction

  // Lanes of one word taken by the PCS
  function automatic void monitor_word(input omp_xgmii_t word, input logic [7:0] gates);
    int unsigned data_lanes;

    // Gate states of words that carry frame bytes, checked once the class is known
    if (mon_in_packet) begin
      data_lanes = 0;
      for (int unsigned lane = 0; lane < 4; lane++) begin
        if (!word.ctrl[lane] || word.data[8*lane+:8] == XgmiiError) data_lanes++;
      end
      mon_word_gates.push_back(gates);
      mon_word_has_lanes.push_back(data_lanes != 0);
      mon_word_carries.push_back(data_lanes != 0 && mon_raw.size() + data_lanes > 7);
    end

    for (int unsigned lane = 0; lane < 4; lane++) begin
      logic [7:0] value;
      logic control;
      value   = word.data[8*lane+:8];
      control = word.ctrl[lane];
      if (!mon_in_packet) begin
        if (control && value == XgmiiStart) begin
          if (lane != 0) mon_fail("/S/ outside lane 0");
          if (mon_after_end) begin
            gap_count++;
            gap_byte_sum += 64'(mon_gap);
            if (mon_gap < gap_min) gap_min = mon_gap;
            if (mon_gap < 9) mon_fail($sformatf("gap of %0d bytes", mon_gap));
          end
          mon_in_packet  = 1'b1;
          mon_error_code = 1'b0;
          mon_raw.delete();
          mon_word_gates.delete();
          mon_word_has_lanes.delete();
          mon_word_carries.delete();
          mon_start_gates = gates;
          mon_start_cycle = cycle;
          mon_start_present_cycle = sof_first_cycle;
          mon_start_ns = now_ns();
        end else if (control && value == XgmiiIdle) begin
          mon_gap++;
        end else begin
          mon_fail($sformatf(
                   "lane %0d carries %0s 0x%02h between frames",
                   lane,
                   control ? "control" : "data",
                   value
                   ));
        end
      end else if (control) begin
        if (value == XgmiiTerminate) begin
          mon_in_packet = 1'b0;
          mon_after_end = 1'b1;
          mon_gap = 1;
          end_mpacket(mon_error_code);
        end else if (value == XgmiiError) begin
          mon_error_code = 1'b1;
        end else if (value == XgmiiIdle) begin
          // The PCS discards a frame that ends without /T/
          truncated_packets++;
          mon_in_packet = 1'b0;
          mon_after_end = 1'b0;
          mon_fail("frame ended by idle without /T/");
        end else begin
          mon_fail($sformatf("control 0x%02h inside a frame", value));
        end
      end else if (mon_error_code) begin
        mon_fail("data after /E/");
      end else begin
        mon_raw.push_back(value);
      end
    end

    // Delimiter known after the second word
    if (mon_in_packet && mon_word_gates.size() == 1 && mon_raw.size() >= 7) begin
      if (mon_raw[5] == 8'h55 && mon_raw[6] == Sfd) wire_start_kind = KindExpress;
      else if (mon_raw[5] == 8'h55 && code_index(mon_raw[6], SmdS) >= 0)
        wire_start_kind = KindStart;
      else if (code_index(mon_raw[5], SmdC) >= 0) wire_start_kind = KindContinue;
      else wire_start_kind = KindUnknown;
      wire_start_cycle = mon_start_cycle;
      ->wire_start_ev;
    end
  endfunction

  always @(posedge clk) begin
    if (xgmii_tx.ctrl[0] && xgmii_tx.data[7:0] == XgmiiStart) begin
      if (!sof_on_bus) sof_first_cycle = cycle;
      sof_on_bus = 1'b1;
    end else begin
      sof_on_bus = 1'b0;
    end
    if (!rst_n) begin
      // A reset ends the frame on the wire, which the PCS then discards
      if (mon_in_packet) truncated_packets++;
      mon_in_packet = 1'b0;
      mon_after_end = 1'b0;
      smd_seen = 1'b0;
      pmac_open = 1'b0;
      pmac_data.delete();
    end else if (tx_ce) begin
      monitor_word(xgmii_tx, tx_gate_state);
    end
  end

  // Gate changes
  logic [7:0] gate_previous;
  always @(posedge clk) begin
    if (tx_gate_state !== gate_previous) begin
      gate_log.push_back('{cycle: cycle, ns: now_ns(), gates: tx_gate_state});
    end
    gate_previous <= tx_gate_state;
  end

  // Measurements
  function automatic void measure(input string name, input longint value, input longint limit);
    $display("MEASURE %s %0d %0d", name, value, limit);
    if (value > limit) tb_fail($sformatf("%s is %0d, limit %0d", name, value, limit));
  endfunction

  // Reset, ending with rst_n rising just after a falling clock edge
  task automatic apply_reset(input int unsigned low_cycles);
    rst_n = 1'b0;
    fab_queue.delete();
    expected.delete();
    fab_abort_requests++;
    repeat (low_cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic open_logs();
    string folder;
    if (!$value$plusargs("LOGDIR=%s", folder)) folder = ".";
    mon_log_fd   = $fopen({folder, "/mpackets.txt"}, "w");
    mon_frame_fd = $fopen({folder, "/frames.txt"}, "w");
    if (mon_log_fd == 0 || mon_frame_fd == 0) $fatal(1, "cannot open the logs in %s", folder);
  endtask

  // Common checks at the end of every test
  task automatic end_of_test_checks();
    logic [31:0] value;
    if (!fabric_idle())
      tb_fail($sformatf(
              "%0d frames never taken by the fabric port", fab_queue.size() + (fab_current != null)
              ));
    if (expected.num() != 0) begin
      int count;
      count = 0;
      foreach (expected[id]) begin
        if (count++ < 8)
          tb_fail($sformatf("frame %0d of class %0d never left", id, expected[id].tc));
      end
    end
    if (gate_violations != 0) tb_fail($sformatf("%0d gate violations", gate_violations));
    for (int unsigned c = 0; c < NumClasses; c++) begin
      reg_read(RegTxOverrun + 16'(4 * c), value);
      if (value != 0) tb_fail($sformatf("TX_OVERRUN[%0d] is %0d", c, value));
    end
    // Counters that explain lost frames
    for (int unsigned c = 0; c < NumClasses; c++) begin
      logic [31:0] sdu;
      logic [31:0] room;
      logic [31:0] error;
      reg_read(RegDropSdu + 16'(4 * c), sdu);
      reg_read(RegDropRoom + 16'(4 * c), room);
      reg_read(RegDropError + 16'(4 * c), error);
      if (sdu != 0 || room != 0 || error != 0) begin
        $display("counters: class %0d DROP_SDU %0d DROP_ROOM %0d DROP_ERROR %0d", c, sdu, room,
                 error);
      end
    end
    reg_read(RegUnderrun, value);
    if (value != 0) $display("counters: UNDERRUN %0d", value);
    reg_read(RegCtError, value);
    if (value != 0) $display("counters: CT_ERROR %0d", value);
    reg_read(RegAbandon, value);
    if (value != 0) $display("counters: ABANDON %0d", value);
    if (gap_count != 0) begin
      $display("wire: %0d gaps, mean %0.2f bytes, shortest %0d", gap_count,
               real'(gap_byte_sum) / gap_count, gap_min);
    end
    $display("wire: %0d mPackets, %0d frames delivered, %0d partner discards, %0d truncated",
             mpacket_count, seen.size(), partner_discards, truncated_packets);
  endtask

  // Tests
  `include "tests_tx.svh"
  `include "tests_gcl.svh"
  `include "tests_cc.svh"
  `include "tests_rx.svh"
  `include "tests_cls.svh"
  `include "tests_frer.svh"
  `include "tests_sys.svh"
  `include "tests_regs.svh"

  initial begin : main
    string test_name;
    bit found;
    rst_n = 1'b0;
    load_library();
    open_logs();
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST=<name> given");
    repeat (10) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    $display("running %s", test_name);
    run_tx_test(test_name, found);
    if (!found) run_gcl_test(test_name, found);
    if (!found) run_cc_test(test_name, found);
    if (!found) run_rx_test(test_name, found);
    if (!found) run_cls_test(test_name, found);
    if (!found) run_frer_test(test_name, found);
    if (!found) run_sys_test(test_name, found);
    if (!found) run_regs_test(test_name, found);
    if (!found) $fatal(1, "unknown test %s", test_name);

    end_of_test_checks();
    $fclose(mon_log_fd);
    $fclose(mon_frame_fd);
    if (tb_error_count != 0) $fatal(1, "%s: %0d errors", test_name, tb_error_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
