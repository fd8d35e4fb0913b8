// Testbench frames, wire records and CRC helpers
package omp_tb_pkg;

  localparam logic [15:0] TagEtherType = 16'h88B5;
  localparam logic [15:0] CTagEtherType = 16'h8100;

  // Register map, byte addresses. Per-class and per-sub-list registers add 4
  // for each index, list entries add 8.
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegVersion = 16'h0004;
  localparam logic [15:0] RegPortCtrl = 16'h0008;
  localparam logic [15:0] RegIrqStatus = 16'h0010;
  localparam logic [15:0] RegIrqEnable = 16'h0014;
  localparam logic [15:0] RegEqCtrl = 16'h0100;
  localparam logic [15:0] RegQPart = 16'h0120;
  localparam logic [15:0] RegQMaxSdu = 16'h0140;
  localparam logic [15:0] RegDropSdu = 16'h0180;
  localparam logic [15:0] RegDropRoom = 16'h01A0;
  localparam logic [15:0] RegDropError = 16'h01C0;
  localparam logic [15:0] RegCtError = 16'h01E0;
  localparam logic [15:0] RegSelCtrl = 16'h0200;
  localparam logic [15:0] RegAbandon = 16'h0210;
  localparam logic [15:0] RegMmCtrl = 16'h0300;
  localparam logic [15:0] RegMmStatus = 16'h0304;
  localparam logic [15:0] RegHoldAdvance = 16'h0308;
  localparam logic [15:0] RegReleaseAdvance = 16'h030C;
  localparam logic [15:0] RegTxExpress = 16'h0320;
  localparam logic [15:0] RegTxPreempt = 16'h0324;
  localparam logic [15:0] RegFragCountTx = 16'h0328;
  localparam logic [15:0] RegHoldCount = 16'h032C;
  localparam logic [15:0] RegUnderrun = 16'h0330;
  localparam logic [15:0] RegVerifySent = 16'h0334;
  localparam logic [15:0] RegTxOverrun = 16'h0340;
  localparam logic [15:0] RegGclCtrl = 16'h0400;
  localparam logic [15:0] RegGclConfigChange = 16'h0404;
  localparam logic [15:0] RegAdminListLen = 16'h0408;
  localparam logic [15:0] RegAdminCycleTime = 16'h040C;
  localparam logic [15:0] RegAdminCycleExt = 16'h0410;
  localparam logic [15:0] RegAdminBaseNs = 16'h0414;
  localparam logic [15:0] RegAdminBaseSecLo = 16'h0418;
  localparam logic [15:0] RegAdminBaseSecHi = 16'h041C;
  localparam logic [15:0] RegEgressLatency = 16'h0420;
  localparam logic [15:0] RegStepThreshold = 16'h0424;
  localparam logic [15:0] RegAdminSubLen = 16'h0440;
  localparam logic [15:0] RegGclStatus = 16'h0480;
  localparam logic [15:0] RegOperListLen = 16'h0484;
  localparam logic [15:0] RegOperCycleTime = 16'h0488;
  localparam logic [15:0] RegOperCycleExt = 16'h048C;
  localparam logic [15:0] RegOperBaseNs = 16'h0490;
  localparam logic [15:0] RegOperBaseSecLo = 16'h0494;
  localparam logic [15:0] RegOperBaseSecHi = 16'h0498;
  localparam logic [15:0] RegCctNs = 16'h049C;
  localparam logic [15:0] RegCctSecLo = 16'h04A0;
  localparam logic [15:0] RegCctSecHi = 16'h04A4;
  localparam logic [15:0] RegTickGranularity = 16'h04A8;
  localparam logic [15:0] RegConfigChangeError = 16'h04B0;
  localparam logic [15:0] RegOperSubLen = 16'h04C0;
  localparam logic [15:0] RegAdminList = 16'h8000;
  localparam logic [15:0] RegOperList = 16'hA000;

  // CRC-32 of IEEE 802.3, the value zlib's crc32 returns
  function automatic logic [31:0] crc32_update(input logic [31:0] state, input byte unsigned value);
    logic [31:0] crc;
    crc = state ^ {24'd0, value};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      crc = crc[0] ? ((crc >> 1) ^ 32'hEDB88320) : (crc >> 1);
    end
    return crc;
  endfunction

  function automatic logic [31:0] crc32_bytes(input byte unsigned bytes[$],
                                              input int unsigned first, input int unsigned count);
    logic [31:0] state;
    state = 32'hFFFFFFFF;
    for (int unsigned i = first; i < first + count; i++) begin
      state = crc32_update(state, bytes[i]);
    end
    return ~state;
  endfunction

  // Offset of the 0x88B5 tag's EtherType, or -1
  function automatic int tag_offset(input byte unsigned bytes[$]);
    int offset;
    offset = 12;
    if (bytes.size() >= 18 && {bytes[12], bytes[13]} == CTagEtherType) offset = 16;
    if (bytes.size() >= offset + 8 && {bytes[offset], bytes[offset+1]} == 16'hF1C1) offset += 6;
    if (bytes.size() < offset + 7) return -1;
    if ({bytes[offset], bytes[offset+1]} != TagEtherType) return -1;
    return offset;
  endfunction

  // Frame offered by the fabric
  class tb_frame;
    int unsigned id;
    int unsigned tc;
    byte unsigned data[$];
    bit ct_eligible;
    bit len_valid;
    bit error;
    bit seq_gen_valid;
    int unsigned seq_gen_idx;
    byte unsigned wire_data[$];
    int unsigned stall_after_words;
    int unsigned stall_cycles;
    // Idle cycles the fabric leaves before word i, for the first few words
    int unsigned word_gaps[$];

    // Scoreboard hints
    bit expect_drop;
    bit expect_error_coded;
    int unsigned send_seq;
    int unsigned first_accept_cycle;
    int unsigned last_accept_cycle;
    bit accepted;

    function new();
      len_valid = 1'b1;
    endfunction

    function int unsigned len();
      return data.size();
    endfunction

    function void write_tag(input int unsigned new_id, input int unsigned new_tc);
      int offset;
      id = new_id;
      tc = new_tc;
      offset = tag_offset(data);
      if (offset < 0) return;
      data[offset+2] = byte'(new_id >> 24);
      data[offset+3] = byte'(new_id >> 16);
      data[offset+4] = byte'(new_id >> 8);
      data[offset+5] = byte'(new_id);
      data[offset+6] = byte'(new_tc);
    endfunction

    function int unsigned words();
      return (data.size() + 3) / 4;
    endfunction
  endclass

  // Frame delivered by the wire monitor's link partner. data holds the frame
  // without FCS, padding included. start_cycle is the cycle the PCS took the
  // start word, present_cycle the first cycle it was on xgmii_tx_o.
  class wire_frame;
    int unsigned id;
    int unsigned tc;
    byte unsigned data[$];
    bit preemptable;
    int unsigned fragments;
    int unsigned start_cycle;
    int unsigned present_cycle;
    int unsigned end_cycle;
    longint start_ns;
    longint end_ns;
    bit fcs_ok;
    bit error_coded;
  endclass

  // One mPacket as seen on the wire
  typedef enum int unsigned {
    KindExpress,
    KindStart,
    KindContinue,
    KindVerify,
    KindRespond,
    KindUnknown
  } mpacket_kind_e;

  typedef struct {
    mpacket_kind_e kind;
    int unsigned frame_number;
    int unsigned frag_number;
    int unsigned id;
    int unsigned tc;
    int unsigned data_bytes;
    bit ends_with_fcs;
    bit error_coded;
    int unsigned start_cycle;
    int unsigned end_cycle;
    longint start_ns;
    longint end_ns;
  } mpacket_t;

  // Index of a code in a table of four, or -1
  function automatic int code_index(input byte unsigned value, input logic [7:0] table_of_four[4]);
    for (int i = 0; i < 4; i++) begin
      if (value == table_of_four[i]) return i;
    end
    return -1;
  endfunction

endpackage
