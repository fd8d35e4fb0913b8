// Service of the arithmetic unit: each job answered once, to its place, exactly on time
//
// We follow every place from the load of its job to its answer. The answer
// must come exactly the job's service time after the load, and never to a
// place without a job in service.
module omp_ts_service_check
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter int unsigned NumReq = 4
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input omp_ts_job_req_t [NumReq-1:0] req_i,
    input omp_ts_job_rsp_t [NumReq-1:0] rsp_i,
    input logic                         load_i,
    input logic            [NumReq-1:0] grant_i
);

  // Cycles from the load to the answer. A job of an unknown type answers
  // with its error flag after two.
  localparam int unsigned CyclesRateRatio = 29;
  localparam int unsigned CyclesLinkDelay = 16;
  localparam int unsigned CyclesIncrement = 17;
  localparam int unsigned CyclesSyncReceipt = 36;
  localparam int unsigned CyclesFollowUp = 21;
  localparam int unsigned CyclesServo = 18;
  localparam int unsigned CyclesUnknown = 2;
  localparam int unsigned AgeWidth = 6;

  function automatic logic [AgeWidth-1:0] service_cycles(input omp_ts_job_e kind);
    case (kind)
      JobRateRatio:   return AgeWidth'(CyclesRateRatio);
      JobLinkDelay:   return AgeWidth'(CyclesLinkDelay);
      JobIncrement:   return AgeWidth'(CyclesIncrement);
      JobSyncReceipt: return AgeWidth'(CyclesSyncReceipt);
      JobFollowUp:    return AgeWidth'(CyclesFollowUp);
      JobServo:       return AgeWidth'(CyclesServo);
      default:        return AgeWidth'(CyclesUnknown);
    endcase
  endfunction

  logic        [NumReq-1:0]               answer;
  logic        [NumReq-1:0]               loaded;
  logic        [NumReq-1:0]               service_q;
  omp_ts_job_e [NumReq-1:0]               kind_q;
  logic        [NumReq-1:0][AgeWidth-1:0] age_q;

  for (genvar p = 0; p < NumReq; p++) begin : g_answer
    assign answer[p] = rsp_i[p].valid;
  end

  assign loaded = load_i ? grant_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      service_q <= '0;
      kind_q    <= '0;
      age_q     <= '0;
    end else begin
      service_q <= (service_q | loaded) & ~answer;
      for (int unsigned p = 0; p < NumReq; p++) begin
        if (loaded[p]) begin
          kind_q[p] <= req_i[p].kind;
          age_q[p]  <= AgeWidth'(1);
        end else if (service_q[p] && !(&age_q[p])) begin
          age_q[p] <= age_q[p] + 1'b1;
        end
      end
    end
  end

  logic [NumReq-1:0] due;

  always_comb begin
    for (int unsigned p = 0; p < NumReq; p++) begin
      due[p] = service_q[p] && age_q[p] == service_cycles(kind_q[p]);
    end
  end

`ifdef FORMAL
  answer_on_time_a :
  assert property (@(posedge clk_i) !rst_ni || answer == due);
`else
  // verilog_format: off
  answer_on_time_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) answer == due)
  else $error("answers %b where the service times give %b", answer, due);
  // verilog_format: on
`endif

endmodule
