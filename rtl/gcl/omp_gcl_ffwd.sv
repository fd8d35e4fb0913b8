// Fast-forward of the gate list walker after a restart
//
// We find the flat entry in force at a target offset from a cycle start,
// which is the last entry that starts at or before it. Main entries are read
// one at a time, and a call skips its whole passes in at most eight steps by
// trying the sub-list total times 128, 64 and so on down to one against the
// time left, so no multiply is needed. Only the pass that holds the target is
// read entry by entry.
module omp_gcl_ffwd
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg,
    localparam int unsigned MainDepth = CFG.main_list_depth,
    localparam int unsigned SubCount = CFG.sub_list_count,
    localparam int unsigned SubDepth = CFG.sub_list_depth,
    localparam int unsigned Entries = MainDepth + SubCount * SubDepth,
    localparam int unsigned EntryWidth = $clog2(Entries),
    localparam int unsigned AddrWidth = EntryWidth + 1,
    localparam int unsigned MainWidth = $clog2(MainDepth),
    localparam int unsigned SubSelWidth = $clog2(SubCount),
    localparam int unsigned SubIdxWidth = $clog2(SubDepth),
    localparam int unsigned SubTotalWidth = 32 + SubIdxWidth
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             abort_i,
    input  logic                                             start_i,
    input  logic                                             bank_i,
    input  logic        [            9:0]                    list_len_i,
    input  logic        [   SubCount-1:0][              5:0] sub_len_i,
    input  logic        [   SubCount-1:0][SubTotalWidth-1:0] sub_total_i,
    input  logic        [           31:0]                    target_i,
    output logic                                             rd_req_o,
    output logic        [  AddrWidth-1:0]                    rd_addr_o,
    input  omp_gcl_op_e                                      rd_op_i,
    input  logic        [SubSelWidth-1:0]                    rd_sub_i,
    input  logic        [            7:0]                    rd_repeat_i,
    input  logic        [           31:0]                    rd_interval_i,
    output logic                                             busy_o,
    output logic                                             done_o,
    output logic                                             in_sub_o,
    output logic        [  MainWidth-1:0]                    main_index_o,
    output logic        [SubSelWidth-1:0]                    sub_sel_o,
    output logic        [SubIdxWidth-1:0]                    sub_index_o,
    output logic        [            7:0]                    repeats_left_o,
    output logic        [           31:0]                    offset_o
);

  localparam int unsigned RepeatBits = 8;
  localparam int unsigned ShiftWidth = SubTotalWidth + RepeatBits - 1;

  typedef enum logic [2:0] {
    FfIdle,
    FfRead,
    FfWait,
    FfEval,
    FfPass,
    FfFinish
  } ffwd_state_e;

  ffwd_state_e state_q;
  logic bank_q;
  logic [9:0] list_len_q;
  logic [SubCount-1:0][5:0] sub_len_q;
  logic [31:0] target_q;
  logic [31:0] left_q;
  logic in_sub_q;
  logic [MainWidth-1:0] main_index_q;
  logic [SubSelWidth-1:0] sub_sel_q;
  logic [SubIdxWidth-1:0] sub_index_q;
  logic [7:0] repeats_q;
  logic [8:0] skip_left_q;
  logic [8:0] step_passes_q;
  logic [ShiftWidth-1:0] step_time_q;
  logic [2:0] step_q;

  // Entry as read, registered before it is judged
  omp_gcl_op_e op_q;
  logic [SubSelWidth-1:0] sub_q;
  logic [7:0] repeat_q;
  logic [31:0] interval_q;

  logic main_last, sub_last, pass_last;
  logic [32:0] after_entry;
  logic entry_holds;
  logic [32:0] after_step;
  logic step_fits;
  logic [7:0] repeats_next;
  logic passes_done;

  assign main_last = main_index_q == MainWidth'(list_len_q - 10'd1);
  assign sub_last = sub_index_q == SubIdxWidth'(sub_len_q[sub_sel_q] - 6'd1);
  assign pass_last = repeats_q == 8'd1;

  // The entry holds the target when it ends after it
  assign after_entry = {1'b0, left_q} - {1'b0, interval_q};
  assign entry_holds = after_entry[32];

  assign after_step = {1'b0, left_q} - {1'b0, step_time_q[31:0]};
  assign step_fits = (step_time_q[ShiftWidth-1:32] == '0) && !after_step[32] &&
      (skip_left_q >= step_passes_q);
  assign repeats_next = step_fits ? repeats_q - step_passes_q[7:0] : repeats_q;

  // repeats_next == 0 by compares, to keep the subtract off the index path
  assign passes_done = step_fits ? repeats_q == step_passes_q[7:0] : repeats_q == '0;

  assign rd_req_o = state_q == FfRead;

  always_comb begin
    if (in_sub_q) begin
      rd_addr_o = {bank_q, EntryWidth'(MainDepth) + EntryWidth'({sub_sel_q, sub_index_q})};
    end else begin
      rd_addr_o = {bank_q, EntryWidth'(main_index_q)};
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == FfWait) begin
      op_q       <= rd_op_i;
      sub_q      <= rd_sub_i;
      repeat_q   <= rd_repeat_i;
      interval_q <= rd_interval_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FfIdle;
      bank_q <= 1'b0;
      list_len_q <= '0;
      sub_len_q <= '0;
      target_q <= '0;
      left_q <= '0;
      in_sub_q <= 1'b0;
      main_index_q <= '0;
      sub_sel_q <= '0;
      sub_index_q <= '0;
      repeats_q <= '0;
      skip_left_q <= '0;
      step_passes_q <= '0;
      step_time_q <= '0;
      step_q <= '0;
      done_o <= 1'b0;
      offset_o <= '0;
    end else begin
      done_o <= 1'b0;
      if (abort_i) begin
        state_q <= FfIdle;
      end else begin
        case (state_q)
          FfIdle: begin
            if (start_i) begin
              bank_q <= bank_i;
              list_len_q <= list_len_i;
              sub_len_q <= sub_len_i;
              target_q <= target_i;
              left_q <= target_i;
              in_sub_q <= 1'b0;
              main_index_q <= '0;
              state_q <= FfRead;
            end
          end
          FfRead:  state_q <= FfWait;
          FfWait:  state_q <= FfEval;
          FfEval: begin
            if (!in_sub_q && (op_q == OpCallSubList)) begin
              // Whole passes first, the last one kept when the call ends the list
              sub_sel_q <= sub_q;
              sub_index_q <= '0;
              repeats_q <= repeat_q;
              skip_left_q <= {1'b0, repeat_q} - 9'(main_last);
              step_passes_q <= 9'd1 << (RepeatBits - 1);
              step_time_q <= ShiftWidth'(sub_total_i[sub_q]) << (RepeatBits - 1);
              step_q <= 3'(RepeatBits - 1);
              state_q <= FfPass;
            end else if (entry_holds || (main_last && (!in_sub_q || (sub_last && pass_last)))) begin
              state_q <= FfFinish;
            end else begin
              left_q  <= after_entry[31:0];
              state_q <= FfRead;
              if (!in_sub_q) begin
                main_index_q <= main_index_q + 1'b1;
              end else if (!sub_last) begin
                sub_index_q <= sub_index_q + 1'b1;
              end else begin
                sub_index_q <= '0;
                if (pass_last) begin
                  in_sub_q <= 1'b0;
                  main_index_q <= main_index_q + 1'b1;
                end else begin
                  repeats_q <= repeats_q - 1'b1;
                end
              end
            end
          end
          FfPass: begin
            if (step_fits) begin
              left_q <= after_step[31:0];
              skip_left_q <= skip_left_q - step_passes_q;
            end
            repeats_q <= repeats_next;
            step_passes_q <= step_passes_q >> 1;
            step_time_q <= step_time_q >> 1;
            step_q <= step_q - 1'b1;
            if (step_q == '0) begin
              state_q <= FfRead;
              if (passes_done) begin
                main_index_q <= main_index_q + 1'b1;
              end else begin
                in_sub_q <= 1'b1;
              end
            end
          end
          FfFinish: begin
            offset_o <= target_q - left_q;
            done_o   <= 1'b1;
            state_q  <= FfIdle;
          end
          default: state_q <= FfIdle;
        endcase
      end
    end
  end

  assign busy_o = state_q != FfIdle;
  assign in_sub_o = in_sub_q;
  assign main_index_o = main_index_q;
  assign sub_sel_o = sub_sel_q;
  assign sub_index_o = sub_index_q;
  assign repeats_left_o = repeats_q;

`ifndef SYNTHESIS
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == FfIdle || abort_i);
  main_index_in_list_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == FfRead && !in_sub_q |-> 10'(main_index_q) < list_len_q);
  passes_left_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == FfRead && in_sub_q |-> repeats_q != '0);
  offset_not_past_target_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == FfFinish |-> left_q <= target_q);
`endif

endmodule
