// Open time of every gate for the gate view
//
// Each class has a FIFO of finished open runs (run index and end time) that
// the enqueue side pushes. A run is matched to the gate view by its run
// index, which both sides count the same way, and the current run's end, or
// the walker's position for the open run at the tail, is turned into the
// nanoseconds left after the view time. Every value is computed from a
// snapshot five cycles old against a view time that allows for the age, so
// it can only understate while time runs evenly. During a catch-up after an
// uneven time sample every open time reads 0.
module omp_gcl_sched_open
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg,
    parameter int unsigned SecWidth = 8,
    parameter int unsigned RunSecWidth = 4,
    parameter int unsigned NsWidth = 30,
    parameter int unsigned RunIdxWidth = 11,
    parameter int unsigned OffsetNs = 7,
    localparam int unsigned RunCountWidth = $clog2(CFG.run_fifo_depth + 1),
    localparam int unsigned RunPtrWidth = $clog2(CFG.run_fifo_depth) + 1
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      gate_enable_i,
    input  logic                                      flush_i,
    input  logic                                      view_zero_i,
    input  logic                                      catch_up_i,
    input  logic                                      rewind_i,
    input  logic [ NumClasses-1:0][  RunPtrWidth-1:0] rewind_ptr_i,
    output logic [ NumClasses-1:0][  RunPtrWidth-1:0] run_wr_ptr_o,
    input  logic [ NumClasses-1:0]                    push_i,
    input  logic [ NumClasses-1:0][  RunIdxWidth-1:0] push_idx_i,
    input  logic [RunSecWidth-1:0]                    push_sec_i,
    input  logic [    NsWidth-1:0]                    push_ns_i,
    output logic [ NumClasses-1:0][RunCountWidth-1:0] run_count_o,
    input  logic [ NumClasses-1:0]                    tail_open_i,
    input  logic [ NumClasses-1:0][  RunIdxWidth-1:0] tail_idx_i,
    input  logic [   SecWidth-1:0]                    pos_sec_i,
    input  logic [    NsWidth-1:0]                    pos_ns_i,
    input  logic                                      cap_valid_i,
    input  logic                                      cap_first_i,
    input  logic [   SecWidth-1:0]                    cap_sec_i,
    input  logic [    NsWidth-1:0]                    cap_ns_i,
    input  logic [           31:0]                    min_run_i,
    input  logic                                      limit_valid_i,
    input  logic [   SecWidth-1:0]                    limit_sec_i,
    input  logic [    NsWidth-1:0]                    limit_ns_i,
    input  logic [ NumClasses-1:0]                    applied_gates_i,
    input  logic [ NumClasses-1:0]                    run_opens_i,
    input  logic [ NumClasses-1:0][  RunIdxWidth-1:0] run_idx_i,
    input  logic [ NumClasses-1:0]                    view_open_d_i,
    input  logic                                      view_list_d_i,
    output logic [ NumClasses-1:0][             31:0] open_ns_o
);

  localparam int unsigned RunDepth = CFG.run_fifo_depth;
  localparam int unsigned DiffStages = 2;

  typedef logic [RunIdxWidth-1:0] run_idx_t;

  typedef struct packed {
    run_idx_t               idx;
    logic [RunSecWidth-1:0] sec;
    logic [NsWidth-1:0]     ns;
  } run_t;

  // Run FIFOs
  run_t [NumClasses-1:0] push_run;
  run_t [NumClasses-1:0] head_run;
  logic [NumClasses-1:0] head_valid;
  logic [NumClasses-1:0] pop;
  logic [NumClasses-1:0] push_ready;

  for (genvar c = 0; c < NumClasses; c++) begin : g_fifo
    run_idx_t age;

    assign push_run[c] = '{idx: push_idx_i[c], sec: push_sec_i, ns: push_ns_i};

    // A run leaves once a later run is in force or its own gate has closed
    assign age = run_idx_i[c] - head_run[c].idx;
    assign pop[c] = head_valid[c] &&
        ((age != '0 && !age[RunIdxWidth-1]) || (age == '0 && !applied_gates_i[c]));

    omp_gcl_sched_runs #(
        .Width($bits(run_t)),
        .Depth(RunDepth)
    ) u_runs (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (flush_i),
        .rewind_i    (rewind_i),
        .rewind_ptr_i(rewind_ptr_i[c]),
        .in_valid_i  (push_i[c]),
        .in_ready_o  (push_ready[c]),
        .in_data_i   (push_run[c]),
        .out_valid_o (head_valid[c]),
        .out_ready_i (pop[c]),
        .out_data_o  (head_run[c]),
        .count_o     (run_count_o[c]),
        .wr_ptr_o    (run_wr_ptr_o[c])
    );
  end

  // Snapshot
  logic                      snapshot_valid_q[DiffStages+2];
  logic     [NumClasses-1:0] head_valid_q    [DiffStages+2];
  run_idx_t                  head_idx_q      [DiffStages+2] [NumClasses];
  logic     [NumClasses-1:0] tail_open_q     [DiffStages+2];
  run_idx_t                  tail_idx_q      [DiffStages+2] [NumClasses];
  logic                      cap_valid_q     [DiffStages+1];
  logic                      cap_first_q     [DiffStages+1];
  run_t     [NumClasses-1:0] head_end_q;
  logic     [  SecWidth-1:0] pos_sec_q;
  logic     [   NsWidth-1:0] pos_ns_q;
  logic     [  SecWidth-1:0] cap_sec_q;
  logic     [   NsWidth-1:0] cap_ns_q;
  logic     [  SecWidth-1:0] limit_sec_q;
  logic     [   NsWidth-1:0] limit_ns_q;

  // Snapshots wait two cycles after a flush, so that the walker's position
  // has moved to its restart point.
  logic     [           1:0] flush_recent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_recent_q <= '0;
    end else begin
      flush_recent_q <= {flush_recent_q[0], flush_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < DiffStages + 2; s++) begin
        snapshot_valid_q[s] <= 1'b0;
        head_valid_q[s] <= '0;
        tail_open_q[s] <= '0;
        for (int unsigned c = 0; c < NumClasses; c++) begin
          head_idx_q[s][c] <= '0;
          tail_idx_q[s][c] <= '0;
        end
      end
      for (int unsigned s = 0; s < DiffStages + 1; s++) begin
        cap_valid_q[s] <= 1'b0;
        cap_first_q[s] <= 1'b0;
      end
    end else begin
      snapshot_valid_q[0] <= limit_valid_i && !flush_i && flush_recent_q == '0;
      head_valid_q[0] <= head_valid;
      tail_open_q[0] <= tail_open_i;
      cap_valid_q[0] <= cap_valid_i;
      cap_first_q[0] <= cap_first_i;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        head_idx_q[0][c] <= head_run[c].idx;
        tail_idx_q[0][c] <= tail_idx_i[c];
      end
      for (int unsigned s = 1; s < DiffStages + 2; s++) begin
        snapshot_valid_q[s] <= snapshot_valid_q[s-1] && !flush_i;
        head_valid_q[s] <= head_valid_q[s-1];
        tail_open_q[s] <= tail_open_q[s-1];
        for (int unsigned c = 0; c < NumClasses; c++) begin
          head_idx_q[s][c] <= head_idx_q[s-1][c];
          tail_idx_q[s][c] <= tail_idx_q[s-1][c];
        end
      end
      for (int unsigned s = 1; s < DiffStages + 1; s++) begin
        cap_valid_q[s] <= cap_valid_q[s-1];
        cap_first_q[s] <= cap_first_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    head_end_q  <= head_run;
    pos_sec_q   <= pos_sec_i;
    pos_ns_q    <= pos_ns_i;
    cap_sec_q   <= cap_sec_i;
    cap_ns_q    <= cap_ns_i;
    limit_sec_q <= limit_sec_i;
    limit_ns_q  <= limit_ns_i;
  end

  // Time left, per run end and for the walker's position and the cap
  logic [NumClasses-1:0][31:0] head_left;
  logic [          31:0]       pos_left;
  logic [          31:0]       cap_left;

  for (genvar c = 0; c < NumClasses; c++) begin : g_head_left
    omp_gcl_sched_diff #(
        .SecWidth(RunSecWidth),
        .NsWidth (NsWidth),
        .OffsetNs(OffsetNs)
    ) u_diff (
        .clk_i     (clk_i),
        .end_sec_i (head_end_q[c].sec),
        .end_ns_i  (head_end_q[c].ns),
        .base_sec_i(limit_sec_q[RunSecWidth-1:0]),
        .base_ns_i (limit_ns_q),
        .diff_o    (head_left[c])
    );
  end

  omp_gcl_sched_diff #(
      .SecWidth(SecWidth),
      .NsWidth (NsWidth),
      .OffsetNs(OffsetNs)
  ) u_pos_left (
      .clk_i     (clk_i),
      .end_sec_i (pos_sec_q),
      .end_ns_i  (pos_ns_q),
      .base_sec_i(limit_sec_q),
      .base_ns_i (limit_ns_q),
      .diff_o    (pos_left)
  );

  omp_gcl_sched_diff #(
      .SecWidth(SecWidth),
      .NsWidth (NsWidth),
      .OffsetNs(OffsetNs)
  ) u_cap_left (
      .clk_i     (clk_i),
      .end_sec_i (cap_sec_q),
      .end_ns_i  (cap_ns_q),
      .base_sec_i(limit_sec_q),
      .base_ns_i (limit_ns_q),
      .diff_o    (cap_left)
  );

  // Cap. An open run at the tail may still turn out shorter than a minimum
  // frame, so its time reads 0 until it reaches one.
  logic [NumClasses-1:0][31:0] head_capped_q;
  logic [          31:0]       pos_capped_q;
  logic [          31:0]       admin_capped_q;
  logic                        cap_on;
  logic                        pos_usable;

  assign cap_on = cap_valid_q[DiffStages];
  assign pos_usable = pos_left >= min_run_i && (!cap_on || cap_left >= min_run_i);

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      head_capped_q[c] <= (cap_on && cap_left < head_left[c]) ? cap_left : head_left[c];
    end
    admin_capped_q <= cap_first_q[DiffStages] ? cap_left : '1;
    if (!pos_usable) begin
      pos_capped_q <= '0;
    end else if (cap_on && cap_left < pos_left) begin
      pos_capped_q <= cap_left;
    end else begin
      pos_capped_q <= pos_left;
    end
  end

  // Match against the run in force at the next edge
  localparam int unsigned Last = DiffStages + 1;

  logic [NumClasses-1:0][31:0] open_ns_d;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      run_idx_t idx_next;
      logic     head_match;
      logic     tail_match;
      idx_next = run_opens_i[c] ? run_idx_i[c] + 1'b1 : run_idx_i[c];
      head_match = snapshot_valid_q[Last] && !flush_i && head_valid_q[Last][c] && head_idx_q[Last][c] == idx_next;
      tail_match = snapshot_valid_q[Last] && !flush_i && tail_open_q[Last][c] && tail_idx_q[Last][c] == idx_next;
      if (!view_open_d_i[c]) begin
        open_ns_d[c] = '0;
      end else if (!gate_enable_i) begin
        open_ns_d[c] = '1;
      end else if (!view_list_d_i) begin
        open_ns_d[c] = admin_capped_q;
      end else if (head_match) begin
        open_ns_d[c] = head_capped_q[c];
      end else if (tail_match) begin
        open_ns_d[c] = pos_capped_q;
      end else begin
        open_ns_d[c] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_ns_o <= '1;
    end else if (view_zero_i) begin
      open_ns_o <= '0;
    end else begin
      // An open time from a sample before an uneven one may overstate, and
      // the view may show a state that the queue put on the wire at once, so
      // every open time reads 0 while the gates are enabled
      open_ns_o <= (catch_up_i && gate_enable_i) ? '0 : open_ns_d;
    end
  end

`ifndef SYNTHESIS
  localparam logic [NsWidth-1:0] NsLimit = NsWidth'(NsPerSecond);

  // Time inputs of the differences, judged in the cycles whose results a
  // snapshot can use. Outside them they are stale or never written storage.
  limit_normalized_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snapshot_valid_q[0] |-> limit_ns_q < NsLimit);
  pos_normalized_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snapshot_valid_q[0] |-> pos_ns_q < NsLimit);
  cap_normalized_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_valid_q[0] |-> cap_ns_q < NsLimit);

  for (genvar c = 0; c < NumClasses; c++) begin : g_check
    run_end_normalized_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        head_valid_q[0][c] |-> head_end_q[c].ns < NsLimit);
    push_has_room_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) push_i[c] |-> push_ready[c]);
    run_count_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        run_count_o[c] <= RunCountWidth'(RunDepth));
    closed_has_no_time_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rst_ni && !view_open_d_i[c] |=> open_ns_o[c] == '0);
    no_time_in_catch_up_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rst_ni && catch_up_i && gate_enable_i |=> open_ns_o[c] == '0);
  end
`endif

endmodule
