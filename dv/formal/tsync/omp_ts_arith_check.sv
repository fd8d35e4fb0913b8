// Job queue of the arithmetic unit: one job granted at a time, urgent jobs first, then arrival order
//
// We keep our own view of every place from the requester's side. A job
// arrives when valid rises on a place without a job, is granted once and
// leaves with its answer. Of two jobs we remember which arrived first, and
// jobs of the same cycle are even. The queue decides in the cycle before
// grant_valid_o, so a grant is judged against the jobs that were waiting
// then, which are those that did not arrive in the cycle before.
module omp_ts_arith_check #(
    parameter int unsigned NumReq = 4
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NumReq-1:0] valid_i,
    input logic [NumReq-1:0] urgent_i,
    input logic [NumReq-1:0] answer_i,
    input logic              enable_i,
    input logic              grant_valid_i,
    input logic [NumReq-1:0] grant_i,
    input logic [NumReq-1:0] held_i,
    input logic [NumReq-1:0] waiting_i
);

  // Places
  logic [NumReq-1:0] job_q;
  logic [NumReq-1:0] granted_q;
  logic [NumReq-1:0] urgent_q;
  logic [NumReq-1:0] new_q;
  logic              enable_q;
  logic [NumReq-1:0] arrive;
  logic [NumReq-1:0] loaded;

  assign arrive = valid_i & ~job_q;
  assign loaded = grant_valid_i ? grant_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q     <= '0;
      granted_q <= '0;
      urgent_q  <= '0;
      new_q     <= '0;
      enable_q  <= 1'b0;
    end else begin
      job_q     <= (job_q | arrive) & ~answer_i;
      granted_q <= (granted_q | loaded) & ~answer_i;
      urgent_q  <= (urgent_q & ~arrive) | (urgent_i & arrive);
      new_q     <= arrive;
      enable_q  <= enable_i;
    end
  end

  // Arrival order: before_q[p][q] while the job of p arrived before that of q
  logic [NumReq-1:0][NumReq-1:0] before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      before_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumReq; p++) begin
        for (int unsigned q = 0; q < NumReq; q++) begin
          if (arrive[q]) begin
            before_q[p][q] <= job_q[p] && !answer_i[p];
          end else if (arrive[p] || answer_i[p]) begin
            before_q[p][q] <= 1'b0;
          end
        end
      end
    end
  end

  // Jobs that the queue could choose from in the cycle before
  logic [NumReq-1:0] eligible;

  assign eligible = job_q & ~granted_q & ~new_q;

  function automatic logic goes_first(input logic [NumReq-1:0][NumReq-1:0] order,
                                      input logic [NumReq-1:0] urgent, input int unsigned p,
                                      input int unsigned q);
    if (urgent[p] != urgent[q]) begin
      return urgent[p];
    end
    return order[p][q] || (!order[q][p] && p < q);
  endfunction

  logic [NumReq-1:0] granted_waiting;
  logic [NumReq-1:0] granted_first;
  logic              one_grant;
  logic              grant_when_enabled;
  logic              places_shown;

  always_comb begin
    for (int unsigned p = 0; p < NumReq; p++) begin
      granted_waiting[p] = !loaded[p] || eligible[p];
      granted_first[p]   = 1'b1;
      for (int unsigned q = 0; q < NumReq; q++) begin
        if (loaded[p] && q != p && eligible[q] && goes_first(before_q, urgent_q, q, p)) begin
          granted_first[p] = 1'b0;
        end
      end
    end
  end

  assign one_grant = (loaded & (loaded - 1'b1)) == '0;
  assign grant_when_enabled = !enable_q || eligible == '0 || loaded != '0;
  assign places_shown = held_i == job_q && waiting_i == (job_q & ~granted_q & ~loaded);

  // The sequencer answers only a job that it was granted. The proof assumes
  // this of its free sequencer, so only the simulator checks it.
  logic answer_granted;

  assign answer_granted = (answer_i & ~granted_q) == '0 && (answer_i & (answer_i - 1'b1)) == '0;

`ifdef FORMAL
  granted_waiting_a :
  assert property (@(posedge clk_i) !rst_ni || granted_waiting == '1);
  granted_first_a :
  assert property (@(posedge clk_i) !rst_ni || granted_first == '1);
  one_grant_a :
  assert property (@(posedge clk_i) !rst_ni || one_grant);
  grant_when_enabled_a :
  assert property (@(posedge clk_i) !rst_ni || grant_when_enabled);
  places_shown_a :
  assert property (@(posedge clk_i) !rst_ni || places_shown);
`else
  // verilog_format: off
  granted_waiting_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) granted_waiting == '1)
  else $error("job granted again, or before it was waiting (places %b)", loaded);
  granted_first_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) granted_first == '1)
  else $error("place %b granted ahead of an urgent or older job (waiting %b)", loaded, eligible);
  one_grant_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) one_grant)
  else $error("two places granted at once (%b)", loaded);
  grant_when_enabled_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) grant_when_enabled)
  else $error("no grant with the sequencer free and jobs waiting (%b)", eligible);
  places_shown_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) places_shown)
  else $error("held %b or waiting %b does not match the jobs %b", held_i, waiting_i, job_q);
  answer_granted_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) answer_granted)
  else $error("answer %b to a place without a granted job", answer_i);
  // verilog_format: on
`endif

endmodule
