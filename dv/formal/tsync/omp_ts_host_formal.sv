// Free host of the core's reset proofs: APB writes and reads of CTRL,
// LOCAL_INC_FRAC, LOCAL_INC_NS, TRIM, SET_NS and TIME_CMD at will
module omp_ts_host_formal
  import omp_pkg::*;
(
    input  logic                clk_i,
    input  logic                init_i,
    input  logic                access_i,
    input  logic                write_i,
    input  logic         [ 2:0] register_i,
    input  logic         [31:0] wdata_i,
    output omp_apb_req_t        apb_req_o,
    input  omp_apb_rsp_t        apb_rsp_i
);

  function automatic logic [15:0] register_address(input logic [2:0] register);
    case (register)
      3'd0:    return 16'h0008;
      3'd1:    return 16'h0040;
      3'd2:    return 16'h0044;
      3'd3:    return 16'h0058;
      3'd4:    return 16'h0090;
      default: return 16'h0098;
    endcase
  endfunction

  logic setup_q;
  logic access_q;

  always_ff @(posedge clk_i) begin
    if (init_i) begin
      setup_q          <= 1'b0;
      access_q         <= 1'b0;
      apb_req_o.pwrite <= 1'b0;
      apb_req_o.paddr  <= '0;
      apb_req_o.pwdata <= '0;
    end else if (setup_q) begin
      setup_q  <= 1'b0;
      access_q <= 1'b1;
    end else if (access_q) begin
      access_q <= !apb_rsp_i.pready;
    end else if (access_i) begin
      setup_q          <= 1'b1;
      apb_req_o.pwrite <= write_i;
      apb_req_o.paddr  <= register_address(register_i);
      apb_req_o.pwdata <= wdata_i;
    end
  end

  assign apb_req_o.psel    = setup_q || access_q;
  assign apb_req_o.penable = access_q;
  assign apb_req_o.pstrb   = 4'hF;
  assign apb_req_o.pprot   = '0;

endmodule
