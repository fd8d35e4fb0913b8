// Synchronous FIFO in flops with valid/ready on both sides
//
// With RegisteredOut set the head word is also held in a register of its
// own, loaded with the word that the next cycle shows. The output then comes
// straight from a flop instead of the read mux, at the same cycle timing.
module omp_fifo #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 4,
    parameter bit RegisteredOut = 1'b0,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  logic [     Width-1:0] in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output logic [     Width-1:0] out_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic [Width-1:0] mem_q[Depth];
  logic [PtrWidth-1:0] wr_ptr_q, rd_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic push, pop;

  assign in_ready_o  = count_q != CountWidth'(Depth);
  assign out_valid_o = count_q != '0;
  assign count_o     = count_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // Head word. After a pop the head is the next entry, or the word pushed
  // now when only one was held. Without a pop it is the word pushed into an
  // empty FIFO, or the head as it stands.
  if (RegisteredOut) begin : g_head
    logic [Width-1:0] head_q;
    logic [Width-1:0] head_d;

    always_comb begin
      if (pop) begin
        head_d = (count_q == CountWidth'(1)) ? in_data_i : mem_q[next_ptr(rd_ptr_q)];
      end else begin
        head_d = (count_q == '0) ? in_data_i : head_q;
      end
    end

    always_ff @(posedge clk_i) begin
      head_q <= head_d;
    end

    assign out_data_o = head_q;
  end else begin : g_head_mux
    assign out_data_o = mem_q[rd_ptr_q];
  end

`ifndef SYNTHESIS
  count_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth));
  pointers_agree_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (count_q == '0 || count_q == CountWidth'(Depth)) |-> wr_ptr_q == rd_ptr_q);
  data_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(out_data_o));
  head_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> out_data_o == mem_q[rd_ptr_q]);
`endif

endmodule
