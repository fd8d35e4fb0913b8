// Job queue of the arithmetic unit
//
// Every requester has one place. An age matrix records the order in which
// the places took their jobs, and whenever the sequencer can take a job we
// grant the oldest urgent job, else the oldest job. Jobs that arrived in the
// same cycle go in requester order.
module omp_ts_arith_queue #(
    parameter int unsigned NumReq = 4
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [NumReq-1:0] valid_i,
    input  logic [NumReq-1:0] urgent_i,
    input  logic [NumReq-1:0] answer_i,
    input  logic              enable_i,
    output logic              grant_valid_o,
    output logic [NumReq-1:0] grant_o,
    output logic [NumReq-1:0] held_o,
    output logic [NumReq-1:0] waiting_o
);

  localparam int unsigned NumPairs = NumReq * (NumReq - 1) / 2;

  // Age matrix bit of the pair (low, high), low below high, set while the
  // lower place is the older
  function automatic int unsigned pair_index(input int unsigned low, input int unsigned high);
    return low * NumReq - low * (low + 1) / 2 + high - low - 1;
  endfunction

  logic [  NumReq-1:0] held_q;
  logic [  NumReq-1:0] waiting_q;
  logic [  NumReq-1:0] urgent_q;
  logic [NumPairs-1:0] older_q;
  logic [  NumReq-1:0] grant_q;
  logic                grant_valid_q;

  logic [  NumReq-1:0] arrive;
  logic [  NumReq-1:0] candidate;
  logic [  NumReq-1:0] oldest;
  logic [  NumReq-1:0] grant;
  logic                any_urgent;

  assign arrive = valid_i & ~held_q;

  // Arbitration
  assign any_urgent = |(waiting_q & urgent_q);
  assign candidate = waiting_q & (urgent_q | {NumReq{!any_urgent}});

  always_comb begin
    for (int unsigned place = 0; place < NumReq; place++) begin
      oldest[place] = candidate[place];
      for (int unsigned other = 0; other < NumReq; other++) begin
        if (other < place) begin
          if (candidate[other] && older_q[pair_index(other, place)]) begin
            oldest[place] = 1'b0;
          end
        end else if (other > place) begin
          if (candidate[other] && !older_q[pair_index(place, other)]) begin
            oldest[place] = 1'b0;
          end
        end
      end
    end
  end

  assign grant = enable_i ? oldest : '0;

  // Places
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      waiting_q     <= '0;
      urgent_q      <= '0;
      grant_q       <= '0;
      grant_valid_q <= 1'b0;
    end else begin
      held_q        <= (held_q | arrive) & ~answer_i;
      waiting_q     <= (waiting_q | arrive) & ~grant;
      urgent_q      <= (urgent_q & ~arrive) | (urgent_i & arrive);
      grant_q       <= grant;
      grant_valid_q <= |grant;
    end
  end

  // Ages. A new job is younger than every job present, and of two new jobs
  // the lower place is the older.
  for (genvar low = 0; low < NumReq; low++) begin : g_low
    for (genvar high = low + 1; high < NumReq; high++) begin : g_high
      localparam int unsigned Pair = pair_index(low, high);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          older_q[Pair] <= 1'b0;
        end else if (arrive[high]) begin
          older_q[Pair] <= 1'b1;
        end else if (arrive[low]) begin
          older_q[Pair] <= 1'b0;
        end
      end
    end
  end

  assign grant_valid_o = grant_valid_q;
  assign grant_o       = grant_q;
  assign held_o        = held_q;
  assign waiting_o     = waiting_q;

`ifndef SYNTHESIS
  // Arrival order kept apart from the age matrix
  longint unsigned now;
  longint unsigned arrival  [NumReq];
  logic            order_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now <= 0;
    end else begin
      now <= now + 1;
      for (int unsigned place = 0; place < NumReq; place++) begin
        if (arrive[place]) begin
          arrival[place] <= now;
        end
      end
    end
  end

  always_comb begin
    order_ok = 1'b1;
    for (int unsigned place = 0; place < NumReq; place++) begin
      for (int unsigned other = 0; other < NumReq; other++) begin
        if (grant[place] && other != place && candidate[other] &&
            (arrival[other] < arrival[place] || (arrival[other] == arrival[place] && other < place))) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  grant_onehot_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) $onehot0(grant_q));
  waiting_held_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) (waiting_q & ~held_q) == '0);
  answer_held_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) (answer_i & ~held_q) == '0);
  answer_not_waiting_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) (answer_i & waiting_q) == '0);
  one_grant_when_enabled_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) enable_i && candidate != '0 |-> $onehot(
      grant
  ));
  urgent_first_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) (grant & ~urgent_q) != '0 |-> !any_urgent);
  arrival_order_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) order_ok);
`endif

endmodule
