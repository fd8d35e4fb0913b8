// Signed multiplier from 16x16 partial products
//
// Each operand is taken as a number of 16-bit limbs, the top limb signed. We
// form one partial product a cycle, column by column, into a 36-bit column
// sum that drops its low limb into the product whenever a new column starts,
// so no add is wider than 36 bits. The answer is the product, or the product
// over 2^41 rounded down, a fixed number of cycles after start.
module omp_ts_mul
  import omp_ts_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  omp_ts_interval_t       a_i,
    input  omp_ts_interval_t       b_i,
    input  logic             [1:0] a_limbs_i,
    input  logic             [1:0] b_limbs_i,
    input  logic                   scaled_i,
    output logic                   done_o,
    output omp_ts_interval_t       product_o
);

  localparam int unsigned LimbWidth = 16;
  localparam int unsigned LimbIndexWidth = 2;
  localparam int unsigned ColumnWidth = 3;
  localparam int unsigned ProductLimbs = 7;
  localparam int unsigned PartialWidth = 2 * (LimbWidth + 1);
  localparam int unsigned SumWidth = 36;
  localparam int unsigned ValueWidth = $bits(omp_ts_interval_t);
  localparam int unsigned RateShift = 41;

  typedef logic [LimbIndexWidth-1:0] limb_index_t;
  typedef logic [ColumnWidth-1:0] column_t;
  typedef logic signed [LimbWidth:0] limb_t;

  // Operands, held through the product
  omp_ts_interval_t a_q;
  omp_ts_interval_t b_q;
  limb_index_t      a_last_q;
  limb_index_t      b_last_q;
  logic             scaled_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      a_q      <= a_i;
      b_q      <= b_i;
      a_last_q <= a_limbs_i;
      b_last_q <= b_limbs_i;
      scaled_q <= scaled_i;
    end
  end

  // Partial product order: column by column, a's limb rising in each
  logic        issue_q;
  column_t     column_q;
  limb_index_t a_index_q;
  limb_index_t b_index;
  column_t     last_column;
  limb_index_t first_in_column;
  column_t     final_in_column;
  limb_index_t next_first;
  logic        column_end;
  logic        product_end;

  function automatic limb_index_t first_a_index(input column_t column, input limb_index_t b_last);
    return (column > column_t'(b_last)) ? limb_index_t'(column - column_t'(b_last)) : '0;
  endfunction

  assign last_column     = column_t'(a_last_q) + column_t'(b_last_q);
  assign first_in_column = first_a_index(column_q, b_last_q);
  assign final_in_column = (column_q < column_t'(a_last_q)) ? column_q : column_t'(a_last_q);
  assign next_first      = first_a_index(column_q + 1'b1, b_last_q);
  assign column_end      = column_t'(a_index_q) == final_in_column;
  assign product_end     = column_end && column_q == last_column;
  assign b_index         = limb_index_t'(column_q - column_t'(a_index_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q   <= 1'b0;
      column_q  <= '0;
      a_index_q <= '0;
    end else if (start_i) begin
      issue_q   <= 1'b1;
      column_q  <= '0;
      a_index_q <= '0;
    end else if (issue_q) begin
      if (product_end) begin
        issue_q <= 1'b0;
      end
      if (column_end) begin
        column_q  <= column_q + 1'b1;
        a_index_q <= next_first;
      end else begin
        a_index_q <= a_index_q + 1'b1;
      end
    end
  end

  // Limb select
  function automatic limb_t select_limb(input omp_ts_interval_t value, input limb_index_t index,
                                        input limb_index_t last);
    logic [LimbWidth-1:0] limb;
    limb = value[index*LimbWidth+:LimbWidth];
    return {(index == last) && limb[LimbWidth-1], limb};
  endfunction

  logic    valid1_q;
  logic    first1_q;
  logic    end1_q;
  column_t column1_q;
  limb_t   a_limb1_q;
  limb_t   b_limb1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= issue_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_q) begin
      first1_q  <= a_index_q == first_in_column;
      end1_q    <= product_end;
      column1_q <= column_q;
      a_limb1_q <= select_limb(a_q, a_index_q, a_last_q);
      b_limb1_q <= select_limb(b_q, b_index, b_last_q);
    end
  end

  // Multiply
  logic                           valid2_q;
  logic                           first2_q;
  logic                           end2_q;
  column_t                        column2_q;
  logic signed [PartialWidth-1:0] partial2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      first2_q   <= first1_q;
      end2_q     <= end1_q;
      column2_q  <= column1_q;
      partial2_q <= a_limb1_q * b_limb1_q;
    end
  end

  // Column sums
  logic                                                    finish_q;
  logic                                                    done_q;
  column_t                                                 final_column_q;
  logic signed [              SumWidth-1:0]                sum_q;
  logic signed [              SumWidth-1:0]                sum_base;
  logic        [          ProductLimbs-1:0][LimbWidth-1:0] product_q;
  // The scaled answer ends below the top limb's last bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ProductLimbs*LimbWidth-1:0]                product_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    if (!first2_q) begin
      sum_base = sum_q;
    end else if (column2_q == '0) begin
      sum_base = '0;
    end else begin
      sum_base = sum_q >>> LimbWidth;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      finish_q <= valid2_q && end2_q;
      done_q   <= finish_q;
    end
  end

  // The top limb takes the rest of the column sum, and every limb above it
  // the sign. The whole product fits its limbs, so the rest fits 16 bits.
  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      sum_q <= sum_base + SumWidth'(partial2_q);
      if (first2_q && column2_q != '0) begin
        product_q[column2_q-1'b1] <= sum_q[LimbWidth-1:0];
      end
      if (end2_q) begin
        final_column_q <= column2_q;
      end
    end
    if (finish_q) begin
      for (int unsigned limb = 0; limb < ProductLimbs; limb++) begin
        if (column_t'(limb) == final_column_q) begin
          product_q[limb] <= sum_q[LimbWidth-1:0];
        end else if ({1'b0, column_t'(limb)} == {1'b0, final_column_q} + 1'b1) begin
          product_q[limb] <= sum_q[2*LimbWidth-1:LimbWidth];
        end else if (column_t'(limb) > final_column_q) begin
          product_q[limb] <= {LimbWidth{sum_q[2*LimbWidth-1]}};
        end
      end
    end
  end

  assign product_bits = product_q;
  assign done_o = done_q;
  assign product_o    = scaled_q ? product_bits[ValueWidth+RateShift-1:RateShift] :
      product_bits[ValueWidth-1:0];

`ifndef SYNTHESIS
  // verilog_format: off
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> !issue_q && !valid1_q && !valid2_q && !finish_q);
  top_limb_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish_q |-> sum_q[SumWidth-1:2*LimbWidth-1] == '0 || &sum_q[SumWidth-1:2*LimbWidth-1]);
  // verilog_format: on
`endif

endmodule
