// Reference model of stream identification, stream filters, stream gates and FRER
package omp_cls_ref_pkg;
  import omp_pkg::*;

  localparam int unsigned NumStreams = 128;
  localparam int unsigned NumGates = 16;
  localparam int unsigned GateDepth = 16;
  localparam int unsigned NumRecovery = 64;
  localparam int unsigned NumSeqGen = 64;
  localparam logic [15:0] CTagType = 16'h8100;
  localparam logic [15:0] RTagType = 16'hF1C1;

  // Register windows
  localparam logic [15:0] BaseFrerGen = 16'h2000;
  localparam logic [15:0] BaseFrerRcv = 16'h3000;
  localparam logic [15:0] BaseCam = 16'h4000;
  localparam logic [15:0] BaseFilter = 16'h5000;
  localparam logic [15:0] BaseStreamGate = 16'h6000;

  localparam int unsigned IrqSgChanged = 4;
  localparam int unsigned IrqSgError = 5;
  localparam int unsigned IrqStreamBlocked = 6;

  // Stream counters in register order
  localparam int unsigned StreamMatching = 0;
  localparam int unsigned StreamPassing = 1;
  localparam int unsigned StreamNotPassing = 2;
  localparam int unsigned StreamSduDiscard = 3;
  localparam int unsigned NumStreamCounters = 4;

  // Recovery counters in register order
  localparam int unsigned RcvPassed = 0;
  localparam int unsigned RcvDiscarded = 1;
  localparam int unsigned RcvOutOfOrder = 2;
  localparam int unsigned RcvRogue = 3;
  localparam int unsigned RcvLost = 4;
  localparam int unsigned RcvTagless = 5;
  localparam int unsigned RcvResets = 6;
  localparam int unsigned NumRcvCounters = 7;

  // Register addresses

  function automatic logic [15:0] cam_addr(input int unsigned index, input int unsigned word);
    return BaseCam + 16'(16 * index + 4 * word);
  endfunction

  function automatic logic [15:0] filter_addr(input int unsigned handle);
    return BaseFilter + 16'h0200 + 16'(4 * handle);
  endfunction

  function automatic logic [15:0] stream_status_addr(input int unsigned handle);
    return BaseFilter + 16'h0400 + 16'(4 * handle);
  endfunction

  function automatic logic [15:0] stream_counter_addr(input int unsigned handle,
                                                      input int unsigned counter);
    return BaseFilter + 16'h0800 + 16'(16 * handle + 4 * counter);
  endfunction

  function automatic logic [15:0] sg_addr(input int unsigned gate, input int unsigned offset);
    return BaseStreamGate + 16'(32'h80 * gate + offset);
  endfunction

  function automatic logic [15:0] sg_admin_entry_addr(
      input int unsigned gate, input int unsigned entry, input int unsigned word);
    return BaseStreamGate + 16'h0800 + 16'(32'h80 * gate + 8 * entry + 4 * word);
  endfunction

  function automatic logic [15:0] sg_oper_entry_addr(
      input int unsigned gate, input int unsigned entry, input int unsigned word);
    return BaseStreamGate + 16'h1000 + 16'(32'h80 * gate + 8 * entry + 4 * word);
  endfunction

  function automatic logic [15:0] rcv_addr(input int unsigned func, input int unsigned offset);
    return BaseFrerRcv + 16'(16 * func + offset);
  endfunction

  function automatic logic [15:0] rcv_counter_addr(input int unsigned func,
                                                   input int unsigned counter);
    return BaseFrerRcv + 16'h0800 + 16'(32 * func + 4 * counter);
  endfunction

  function automatic logic [15:0] seq_gen_addr(input int unsigned func);
    return BaseFrerGen + 16'(4 * func);
  endfunction

  localparam int unsigned SgCtrl = 'h00;
  localparam int unsigned SgConfigChange = 'h04;
  localparam int unsigned SgAdminListLen = 'h08;
  localparam int unsigned SgAdminCycleTime = 'h0C;
  localparam int unsigned SgAdminCycleExt = 'h10;
  localparam int unsigned SgAdminBaseNs = 'h14;
  localparam int unsigned SgAdminBaseSecLo = 'h18;
  localparam int unsigned SgAdminBaseSecHi = 'h1C;
  localparam int unsigned SgStatus = 'h20;
  localparam int unsigned SgOperListLen = 'h24;
  localparam int unsigned SgCctNs = 'h3C;
  localparam int unsigned SgCctSecLo = 'h40;
  localparam int unsigned SgCctSecHi = 'h44;
  localparam int unsigned SgConfigChangeError = 'h48;

  localparam int unsigned RcvCtrl = 0;
  localparam int unsigned RcvReset = 4;
  localparam int unsigned RcvState = 8;
  localparam int unsigned RcvHistory = 12;

  function automatic string stream_counter_name(input int unsigned counter);
    case (counter)
      StreamMatching:   return "STREAM_MATCHING";
      StreamPassing:    return "STREAM_PASSING";
      StreamNotPassing: return "STREAM_NOT_PASSING";
      default:          return "STREAM_SDU_DISCARD";
    endcase
  endfunction

  function automatic string rcv_counter_name(input int unsigned counter);
    case (counter)
      RcvPassed:     return "PASSED";
      RcvDiscarded:  return "DISCARDED";
      RcvOutOfOrder: return "OUT_OF_ORDER";
      RcvRogue:      return "ROGUE";
      RcvLost:       return "LOST";
      RcvTagless:    return "TAGLESS";
      default:       return "RESETS";
    endcase
  endfunction

  // Frame header as the classifier sees it
  typedef struct {
    logic [47:0] da;
    bit vlan_valid;
    logic [11:0] vid;
    logic [2:0] pcp;
    bit rtag_valid;
    logic [15:0] seq;
  } cls_hdr_t;

  function automatic cls_hdr_t parse_header(input byte unsigned data[$]);
    cls_hdr_t header;
    int unsigned offset;
    header = '{default: 0};
    for (int i = 0; i < 6; i++) header.da = {header.da[39:0], data[i]};
    offset = 12;
    if ({data[12], data[13]} == CTagType) begin
      header.vlan_valid = 1'b1;
      header.pcp = data[14][7:5];
      header.vid = {data[14][3:0], data[15]};
      offset = 16;
    end
    if ({data[offset], data[offset+1]} == RTagType) begin
      header.rtag_valid = 1'b1;
      header.seq = {data[offset+4], data[offset+5]};
    end
    return header;
  endfunction

  // R-tag after the source address, or after a C-tag
  function automatic void insert_rtag(ref byte unsigned data[$], input logic [15:0] seq);
    int unsigned offset;
    byte unsigned tag[6];
    offset = {data[12], data[13]} == CTagType ? 16 : 12;
    tag = '{RTagType[15:8], RTagType[7:0], 8'h00, 8'h00, seq[15:8], seq[7:0]};
    for (int i = 5; i >= 0; i--) data.insert(offset, tag[i]);
  endfunction

  // Stream identification entry
  typedef struct {
    bit valid;
    logic [47:0] da;
    bit vlan_valid;
    logic [11:0] vid;
  } cam_entry_t;

  // A CAM word write and the cycle in which it completes
  typedef struct {
    longint unsigned cycle;
    int unsigned index;
    int unsigned word;
    logic [31:0] value;
  } cam_write_t;

  function automatic cam_entry_t cam_apply(input cam_entry_t entry, input int unsigned word,
                                           input logic [31:0] value);
    case (word)
      0: entry.da[47:16] = value;
      1: entry.da[15:0] = value[15:0];
      2: begin
        entry.vid = value[11:0];
        entry.vlan_valid = value[12];
        entry.valid = value[31];
      end
      default: ;
    endcase
    return entry;
  endfunction

  // Stream filter
  typedef struct {
    int unsigned max_sdu;
    bit block_oversize;
    bit cut_through;
    int unsigned gate;
    bit gate_enable;
    int unsigned recov;
    bit recov_enable;
  } filter_t;

  function automatic logic [31:0] filter_word(input filter_t f);
    logic [31:0] word;
    word = '0;
    word[10:0] = 11'(f.max_sdu);
    word[11] = f.block_oversize;
    word[12] = f.cut_through;
    word[19:16] = 4'(f.gate);
    word[20] = f.gate_enable;
    word[29:24] = 6'(f.recov);
    word[30] = f.recov_enable;
    return word;
  endfunction

  // Stream gate list entry
  typedef struct {
    bit open;
    bit ipv_valid;
    logic [2:0] ipv;
    longint interval;
  } sg_entry_t;

  // Gate state and IPV
  typedef struct packed {
    bit open;
    bit ipv_valid;
    logic [2:0] ipv;
  } sg_state_t;

  localparam sg_state_t SgResetAdmin = '{open: 1'b1, ipv_valid: 1'b0, ipv: 3'd0};

  // The gate lookup is issued this many cycles after the key enters the CAM
  localparam int unsigned KeyToLookupCycles = 5;

  // SG_CTRL from the end of the cycle in which its write takes effect
  typedef struct {
    longint cycle;
    bit enabled;
    sg_state_t admin;
    bit cir_enable;
  } sg_ctrl_t;

  function automatic logic [31:0] sg_ctrl_word(input sg_ctrl_t ctrl);
    logic [31:0] word;
    word = '0;
    word[0] = ctrl.enabled;
    word[1] = ctrl.admin.open;
    word[6:4] = ctrl.admin.ipv;
    word[7] = ctrl.admin.ipv_valid;
    word[8] = ctrl.cir_enable;
    return word;
  endfunction

  // One stretch of a gate's history: the admin state before any list, or
  // a list running from its CCT
  class sg_epoch;
    bit has_list;
    sg_state_t admin;
    longint start_ns;
    longint base_ns;
    longint cycle_ns;
    longint ext_ns;
    sg_entry_t entries[$];

    // Pending changes replaced while this list ran: the time of each
    // replacement and the CCT it withdrew
    longint replaced_at[$];
    longint replaced_cct[$];

    // State in force at an offset inside a cycle
    function sg_state_t at_offset(input longint offset);
      longint begin_ns;
      sg_state_t state;
      begin_ns = 0;
      state = '{open: entries[0].open, ipv_valid: entries[0].ipv_valid, ipv: entries[0].ipv};
      foreach (entries[i]) begin
        if (begin_ns > offset) break;
        state = '{open: entries[i].open, ipv_valid: entries[i].ipv_valid, ipv: entries[i].ipv};
        begin_ns += entries[i].interval;
      end
      return state;
    endfunction

    // Cycle start on the grid at or before t, also before the base
    function longint floor_start(input longint t);
      longint k;
      k = (t - base_ns) / cycle_ns;
      if (base_ns + k * cycle_ns > t) k--;
      return base_ns + k * cycle_ns;
    endfunction

    // State at t, given the start of the next epoch (or -1)
    function sg_state_t state_at(input longint t, input longint next_start);
      longint start;
      if (!has_list) return admin;
      start = floor_start(t);
      // Before a replacement the withdrawn CCT set the extension window, and
      // after it the old list is back on its grid
      foreach (replaced_at[i]) begin
        if (t < replaced_at[i]) begin
          next_start = replaced_cct[i];
          break;
        end
      end
      // Starts inside the extension window before the next CCT are skipped,
      // and the cycle before them runs on to the CCT
      if (next_start >= 0) begin
        while (start >= next_start - ext_ns && start < next_start && start > start_ns)
        start -= cycle_ns;
      end
      if (t - start >= cycle_ns) return at_offset(cycle_ns - 1);
      return at_offset(t - start);
    endfunction
  endclass

  class sg_model;
    bit enabled;
    sg_state_t admin;
    bit cir_enable;
    bit cir;
    sg_epoch epochs[$];
    sg_ctrl_t ctrl_writes[$];

    function new();
      sg_epoch first;
      enabled = 1'b0;
      admin = SgResetAdmin;
      cir_enable = 1'b0;
      cir = 1'b0;
      first = new();
      first.has_list = 1'b0;
      first.admin = admin;
      first.start_ns = -64'sd1 <<< 62;
      epochs.push_back(first);
    endfunction

    // SG_CTRL for the latest values written
    function logic [31:0] ctrl_word();
      return sg_ctrl_word('{cycle: 0, enabled: enabled, admin: admin, cir_enable: cir_enable});
    endfunction

    // SG_CTRL as a lookup in the given cycle sees it, every field old or
    // every field new. A negative cycle asks for the latest values.
    function sg_ctrl_t ctrl_at(input longint lookup_cycle);
      sg_ctrl_t ctrl;
      ctrl = '{cycle: 0, enabled: 1'b0, admin: SgResetAdmin, cir_enable: 1'b0};
      foreach (ctrl_writes[i]) begin
        if (lookup_cycle < 0 || ctrl_writes[i].cycle < lookup_cycle) ctrl = ctrl_writes[i];
      end
      return ctrl;
    endfunction

    // SG_CTRL written at time now, taking effect at the end of the given
    // cycle. Clearing GATE_ENABLED stops the list and withdraws a pending
    // change, and a gate without a list answers its admin state.
    function void set_admin(input bit gate_enabled, input sg_state_t state, input bit cir_on,
                            input longint now, input longint cycle);
      sg_epoch epoch;
      enabled = gate_enabled;
      admin = state;
      cir_enable = cir_on;
      ctrl_writes.push_back('{cycle: cycle, enabled: gate_enabled, admin: state,
                              cir_enable: cir_on});
      if (!gate_enabled) begin
        while (epochs.size() > 1 && epochs[$].start_ns > now) void'(epochs.pop_back());
      end
      if (!gate_enabled || !epochs[$].has_list) begin
        epoch = new();
        epoch.has_list = 1'b0;
        epoch.admin = state;
        epoch.start_ns = now;
        epochs.push_back(epoch);
      end
    endfunction

    // A list that becomes operational at cct
    function void add_list(input longint cct, input longint base, input longint cycle_time,
                           input longint extension, input sg_entry_t entries[$]);
      sg_epoch epoch;
      epoch = new();
      epoch.has_list = 1'b1;
      epoch.start_ns = cct;
      epoch.base_ns = base;
      epoch.cycle_ns = cycle_time;
      epoch.ext_ns = extension;
      epoch.entries = entries;
      epochs.push_back(epoch);
    endfunction

    // A ConfigChange while one is pending replaces it, so the pending list
    // never becomes operational
    function void cancel_pending(input longint request_ns);
      longint withdrawn;
      withdrawn = -1;
      while (epochs.size() > 1 && epochs[$].has_list && epochs[$].start_ns > request_ns) begin
        withdrawn = epochs[$].start_ns;
        void'(epochs.pop_back());
      end
      if (withdrawn >= 0) begin
        epochs[$].replaced_at.push_back(request_ns);
        epochs[$].replaced_cct.push_back(withdrawn);
      end
    endfunction

    // A restart that the calculator refused: the admin state from at_ns on,
    // while a change still pending starts at its CCT
    function void stop(input longint at_ns);
      sg_epoch epoch;
      int index;
      epoch = new();
      epoch.has_list = 1'b0;
      epoch.admin = admin;
      epoch.start_ns = at_ns;
      index = epochs.size();
      while (index > 0 && epochs[index-1].start_ns > at_ns) index--;
      epochs.insert(index, epoch);
    endfunction

    function int epoch_index(input longint t);
      int index;
      index = 0;
      foreach (epochs[i]) if (epochs[i].start_ns <= t) index = i;
      return index;
    endfunction

    // State for a frame that arrived at t and is looked up in the given
    // cycle (negative for the latest SG_CTRL). A disabled gate, and one
    // without a list, answers the admin state of the lookup's cycle.
    function sg_state_t state_at(input longint t, input longint lookup_cycle = -1);
      int index;
      sg_ctrl_t ctrl;
      ctrl = ctrl_at(lookup_cycle);
      index = epoch_index(t);
      if (!ctrl.enabled || !epochs[index].has_list) return ctrl.admin;
      return epochs[index].state_at(t, index + 1 < epochs.size() ? epochs[index+1].start_ns : -1);
    endfunction
  endclass

  // Config change calculator: first cycle boundary at or after the reference
  function automatic longint config_change_time(input longint base, input longint cycle_time,
                                                input longint reference);
    longint r;
    if (base >= reference) return base;
    r = (reference - base) % cycle_time;
    return r == 0 ? reference : reference + cycle_time - r;
  endfunction

  // Vector recovery function of IEEE 802.1CB
  class frer_func;
    int unsigned history_length;
    bit take_no_sequence;
    int unsigned reset_ms;
    bit take_any;
    logic [15:0] recov_seq;
    logic [31:0] history;
    longint unsigned count[NumRcvCounters];

    // Slack for PASSED in the counter check. It stays 0, because tagless
    // frames taken by TAKE_NO_SEQUENCE are now counted in PASSED exactly.
    longint unsigned tagless_passed;

    // Sweeper visits left before a reset, reloaded by a committed pass
    int unsigned remaining;

    function new();
      history_length = 32;
      take_no_sequence = 1'b0;
      reset_ms = 0;
      clear();
    endfunction

    function void clear();
      take_any  = 1'b1;
      recov_seq = 16'hFFFF;
      history   = '0;
      remaining = 0;
      foreach (count[i]) count[i] = 0;
      tagless_passed = 0;
    endfunction

    function logic [31:0] ctrl_word();
      return {16'(reset_ms), 7'd0, take_no_sequence, 2'd0, 6'(history_length)};
    endfunction

    function int unsigned length();
      if (history_length == 0) return 1;
      if (history_length > 32) return 32;
      return history_length;
    endfunction

    function void sequence_reset();
      take_any  = 1'b1;
      recov_seq = 16'hFFFF;
      history   = '0;
      count[RcvResets]++;
    endfunction

    // One visit of the millisecond sweeper
    function void sweep_visit();
      if (reset_ms == 0 || take_any) return;
      if (remaining > 1) remaining--;
      else sequence_reset();
    endfunction

    // The algorithm on the committed state. With commit set, a pass is
    // written with its counters; discards are counted when count_discard is set.
    function bit recover(input logic [15:0] seq, input bit commit, input bit count_discard);
      int d;
      int unsigned h;
      logic [31:0] shifted;
      h = length();
      if (take_any) begin
        if (commit) begin
          take_any  = 1'b0;
          recov_seq = seq;
          history   = 32'd1;
          remaining = reset_ms;
          count[RcvPassed]++;
        end
        return 1'b1;
      end
      d = int'(shortint'(seq - recov_seq));
      if (d >= int'(h) || d <= -int'(h)) begin
        if (count_discard) count[RcvRogue]++;
        return 1'b0;
      end
      if (d <= 0) begin
        if (history[-d]) begin
          if (count_discard) count[RcvDiscarded]++;
          return 1'b0;
        end
        if (commit) begin
          history[-d] = 1'b1;
          remaining = reset_ms;
          count[RcvOutOfOrder]++;
          count[RcvPassed]++;
        end
        return 1'b1;
      end
      if (commit) begin
        // Bits shifted out of the window unset are lost
        for (int i = 0; i < d; i++) if (!history[h-1-i]) count[RcvLost]++;
        shifted = history << d;
        if (h < 32) shifted &= (32'd1 << h) - 1;
        history   = shifted | 32'd1;
        recov_seq = seq;
        remaining = reset_ms;
        if (d != 1) count[RcvOutOfOrder]++;
        count[RcvPassed]++;
      end
      return 1'b1;
    endfunction
  endclass

  // One received frame through the classifier
  class cls_frame;
    byte unsigned data[$];
    bit preemptable;
    bit good;
    string label;
    longint unsigned arrival_cycle;
    longint arrival_ns;
    longint header_cycle;
    longint key_cycle;

    // Decision
    bit decided;
    bit hit;
    int unsigned handle;
    bit pass;
    bit stream_valid;
    logic [6:0] stream;
    logic [2:0] prio;
    bit seq_valid;
    logic [15:0] seq;
    bit recov_pending;
    int unsigned recov;

    // Outcome
    bit delivered;
  endclass

  class cls_model;
    cam_entry_t cam[NumStreams];
    cam_write_t cam_writes[$];
    filter_t filter[NumStreams];
    bit blocked[NumStreams];
    longint unsigned stream_count_min[NumStreams][NumStreamCounters];
    longint unsigned stream_count_max[NumStreams][NumStreamCounters];
    sg_model gates[NumGates];
    frer_func frer[NumRecovery];
    logic [15:0] gen_seq[NumSeqGen];
    bit irq_blocked;

    function new();
      foreach (gates[g]) gates[g] = new();
      foreach (frer[f]) frer[f] = new();
      clear();
    endfunction

    // State after reset, lists of the gates aside
    function void clear();
      foreach (cam[i]) cam[i] = '{default: 0};
      cam_writes.delete();
      foreach (filter[i]) filter[i] = '{default: 0};
      foreach (blocked[i]) blocked[i] = 1'b0;
      foreach (stream_count_min[i, c]) stream_count_min[i][c] = 0;
      foreach (stream_count_max[i, c]) stream_count_max[i][c] = 0;
      foreach (gates[g]) gates[g] = new();
      foreach (frer[f]) begin
        frer[f] = new();
      end
      foreach (gen_seq[f]) gen_seq[f] = '0;
      irq_blocked = 1'b0;
    endfunction

    function void count_stream(input int unsigned handle, input int unsigned counter,
                               input bit maybe);
      if (!maybe) stream_count_min[handle][counter]++;
      stream_count_max[handle][counter]++;
    endfunction

    // A CAM word write that completes in the given cycle
    function void cam_write(input int unsigned index, input int unsigned word,
                            input logic [31:0] value, input longint unsigned cycle);
      cam_writes.push_back('{cycle: cycle, index: index, word: word, value: value});
    endfunction

    // A key that enters the CAM in a write's cycle or later sees the new word
    function int lookup_at(input cls_hdr_t header, input longint key_cycle);
      cam_entry_t table_now[NumStreams];
      table_now = cam;
      foreach (cam_writes[i]) begin
        int unsigned index;
        index = cam_writes[i].index;
        if (longint'(cam_writes[i].cycle) <= key_cycle)
          table_now[index] = cam_apply(table_now[index], cam_writes[i].word, cam_writes[i].value);
      end
      for (int i = 0; i < NumStreams; i++) begin
        if (table_now[i].valid && table_now[i].da == header.da &&
            (table_now[i].vlan_valid ? header.vlan_valid && table_now[i].vid == header.vid :
                                       !header.vlan_valid))
          return i;
      end
      return -1;
    endfunction

    // Stream gate and filter for a hit at time t, without FRER
    function void filter_decision(input cls_frame frame, input int unsigned handle, input longint t,
                                  input bit maybe, output bit pass, output bit to_recovery,
                                  output logic [2:0] prio);
      filter_t   f;
      sg_state_t state;
      sg_ctrl_t  ctrl;
      longint    lookup_cycle;
      f = filter[handle];
      lookup_cycle = frame.key_cycle + KeyToLookupCycles;
      to_recovery = 1'b0;
      prio = parse_header(frame.data).pcp;
      if (blocked[handle]) begin
        count_stream(handle, StreamSduDiscard, maybe);
        pass = 1'b0;
        return;
      end
      if (f.gate_enable) begin
        ctrl  = gates[f.gate].ctrl_at(lookup_cycle);
        state = gates[f.gate].state_at(t, lookup_cycle);
        if (state.ipv_valid) prio = state.ipv;
        if (!state.open || gates[f.gate].cir) begin
          count_stream(handle, StreamNotPassing, maybe);
          if (ctrl.cir_enable && !maybe) gates[f.gate].cir = 1'b1;
          pass = 1'b0;
          return;
        end
      end
      count_stream(handle, StreamPassing, maybe);
      pass = 1'b1;
      to_recovery = f.recov_enable;
    endfunction

    // Decision at the header, in wire order: the CAM as the frame's key saw
    // it, and its gate at its arrival time
    function void decide(input cls_frame frame);
      cls_hdr_t header;
      int match;
      bit pass;
      bit to_recovery;
      filter_t f;
      header = parse_header(frame.data);
      frame.decided = 1'b1;
      frame.seq_valid = header.rtag_valid;
      frame.seq = header.rtag_valid ? header.seq : '0;
      frame.prio = header.pcp;
      frame.recov_pending = 1'b0;
      match = lookup_at(header, frame.key_cycle);
      frame.hit = match >= 0;
      frame.stream_valid = frame.hit;
      frame.stream = frame.hit ? 7'(match) : '0;
      frame.handle = frame.hit ? match : 0;
      frame.pass = 1'b1;
      if (!frame.hit) return;
      count_stream(match, StreamMatching, 1'b0);
      f = filter[match];
      filter_decision(frame, match, frame.arrival_ns, 1'b0, pass, to_recovery, frame.prio);
      frame.pass = pass;
      if (to_recovery) begin
        frame.recov = f.recov;
        if (!header.rtag_valid) begin
          frer[frame.recov].count[RcvTagless]++;
          frame.pass = frer[frame.recov].take_no_sequence;
          frame.recov_pending = frame.pass;
        end else begin
          frame.pass = frer[frame.recov].recover(header.seq, 1'b0, 1'b1);
          frame.recov_pending = frame.pass;
        end
      end
    endfunction

    // The frame's end, in wire order
    function void finish(input cls_frame frame);
      bit oversize;
      frame.delivered = frame.pass && frame.good;
      if (!frame.hit) return;
      oversize = filter[frame.handle].max_sdu != 0 &&
          frame.data.size() > filter[frame.handle].max_sdu;
      if (frame.good && oversize) begin
        count_stream(frame.handle, StreamSduDiscard, 1'b0);
        if (filter[frame.handle].block_oversize) begin
          blocked[frame.handle] = 1'b1;
          irq_blocked = 1'b1;
        end
        frame.delivered = 1'b0;
        return;
      end
      if (frame.recov_pending && frame.good) begin
        // A tagless frame taken by TAKE_NO_SEQUENCE counts as passed and
        // reloads the reset timer only. Otherwise the check is repeated on the
        // committed state, written if it passes and counted once if not.
        if (!frame.seq_valid) begin
          frer[frame.recov].count[RcvPassed]++;
          frer[frame.recov].remaining = frer[frame.recov].reset_ms;
        end else if (!frer[frame.recov].recover(frame.seq, 1'b1, 1'b1)) begin
          if (frame.preemptable) frame.delivered = 1'b0;
        end
      end
    endfunction

    // Transmit: the wire bytes of a fabric frame
    function void generate_rtag(ref byte unsigned data[$], input int unsigned func);
      insert_rtag(data, gen_seq[func]);
      gen_seq[func]++;
    endfunction
  endclass

endpackage
