module omp_ts_stamp_add
  import omp_pkg::*;
  import omp_ts_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  omp_ts_now_t        now_i,
    input  logic signed [39:0] adjust_i,
    output logic               valid_o,
    output omp_ts_now_t        stamp_o
);
  // STUB: body to come
  assign valid_o = 1'b0;
  assign stamp_o = '0;
endmodule
