// Signed multiplier from 17x17 partial products
//
// Each operand is taken as a number of 16-bit limbs, the top limb signed
// unless b is marked unsigned. We form one partial product a cycle, column
// by column, into a 36-bit column sum that drops its low limb into the
// product whenever a new column starts, so no add is wider than 36 bits. A
// product of n partials leaves n + 2 cycles after its start, and the next
// product can start n cycles after the previous one.
module omp_ts_mul
  import omp_ts_pkg::*;
#(
    parameter int unsigned TagWidth = 2
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            start_i,
    input  omp_ts_interval_t                a_i,
    input  omp_ts_interval_t                b_i,
    input  logic             [         1:0] a_limbs_i,
    input  logic             [         1:0] b_limbs_i,
    input  logic                            b_unsigned_i,
    // product over 2^shift_i, with 0, 16 or 41
    input  logic             [         5:0] shift_i,
    input  logic             [TagWidth-1:0] tag_i,
    output logic                            ready_o,
    output logic                            done_next_o,
    output logic             [TagWidth-1:0] tag_next_o,
    output logic                            done_o,
    output logic             [TagWidth-1:0] tag_o,
    output omp_ts_interval_t                product_o
);

  localparam int unsigned LimbWidth = 16;
  localparam int unsigned LimbIndexWidth = 2;
  localparam int unsigned ColumnWidth = 3;
  localparam int unsigned ProductLimbs = 7;
  localparam int unsigned PartialWidth = 2 * (LimbWidth + 1);
  localparam int unsigned SumWidth = 36;
  localparam int unsigned ValueWidth = $bits(omp_ts_interval_t);
  localparam int unsigned LimbShift = 16;
  localparam int unsigned RateShift = 41;

  typedef logic [LimbIndexWidth-1:0] limb_index_t;
  typedef logic [ColumnWidth-1:0] column_t;
  typedef logic signed [LimbWidth:0] limb_t;

  // Operands, held while the later partials are formed
  omp_ts_interval_t                a_q;
  omp_ts_interval_t                b_q;
  limb_index_t                     a_last_q;
  limb_index_t                     b_last_q;
  logic                            b_unsigned_q;
  logic             [         5:0] shift_q;
  logic             [TagWidth-1:0] tag_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      a_q          <= a_i;
      b_q          <= b_i;
      a_last_q     <= a_limbs_i;
      b_last_q     <= b_limbs_i;
      b_unsigned_q <= b_unsigned_i;
      shift_q      <= shift_i;
      tag_q        <= tag_i;
    end
  end

  // Partial product order: column by column, a's limb rising in each. The
  // first partial is taken from the inputs in the start cycle.
  logic                            issue_q;
  column_t                         column_q;
  limb_index_t                     a_index_q;

  logic                            issuing;
  omp_ts_interval_t                a_value;
  omp_ts_interval_t                b_value;
  limb_index_t                     a_last;
  limb_index_t                     b_last;
  logic                            b_unsigned;
  logic             [         5:0] shift;
  logic             [TagWidth-1:0] tag;
  column_t                         column;
  limb_index_t                     a_index;
  limb_index_t                     b_index;
  column_t                         last_column;
  limb_index_t                     first_in_column;
  column_t                         final_in_column;
  limb_index_t                     next_first;
  logic                            column_end;
  logic                            product_end;

  function automatic limb_index_t first_a_index(input column_t at_column, input limb_index_t b_top);
    return (at_column > column_t'(b_top)) ? limb_index_t'(at_column - column_t'(b_top)) : '0;
  endfunction

  assign issuing         = start_i || issue_q;
  assign a_value         = start_i ? a_i : a_q;
  assign b_value         = start_i ? b_i : b_q;
  assign a_last          = start_i ? a_limbs_i : a_last_q;
  assign b_last          = start_i ? b_limbs_i : b_last_q;
  assign b_unsigned      = start_i ? b_unsigned_i : b_unsigned_q;
  assign shift           = start_i ? shift_i : shift_q;
  assign tag             = start_i ? tag_i : tag_q;
  assign column          = start_i ? '0 : column_q;
  assign a_index         = start_i ? '0 : a_index_q;

  assign last_column     = column_t'(a_last) + column_t'(b_last);
  assign first_in_column = first_a_index(column, b_last);
  assign final_in_column = (column < column_t'(a_last)) ? column : column_t'(a_last);
  assign next_first      = first_a_index(column + 1'b1, b_last);
  assign column_end      = column_t'(a_index) == final_in_column;
  assign product_end     = column_end && column == last_column;
  assign b_index         = limb_index_t'(column - column_t'(a_index));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q   <= 1'b0;
      column_q  <= '0;
      a_index_q <= '0;
    end else if (issuing) begin
      issue_q <= !product_end;
      if (column_end) begin
        column_q  <= column + 1'b1;
        a_index_q <= next_first;
      end else begin
        column_q  <= column;
        a_index_q <= a_index + 1'b1;
      end
    end
  end

  // Limb select
  function automatic limb_t select_limb(input omp_ts_interval_t value, input limb_index_t index,
                                        input limb_index_t last, input logic is_unsigned);
    logic [LimbWidth-1:0] limb;
    limb = value[index*LimbWidth+:LimbWidth];
    return {(index == last) && !is_unsigned && limb[LimbWidth-1], limb};
  endfunction

  logic                   valid1_q;
  logic                   first1_q;
  logic                   end1_q;
  column_t                column1_q;
  limb_t                  a_limb1_q;
  limb_t                  b_limb1_q;
  logic    [         5:0] shift1_q;
  logic    [TagWidth-1:0] tag1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= issuing;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issuing) begin
      first1_q  <= a_index == first_in_column;
      end1_q    <= product_end;
      column1_q <= column;
      a_limb1_q <= select_limb(a_value, a_index, a_last, 1'b0);
      b_limb1_q <= select_limb(b_value, b_index, b_last, b_unsigned);
      shift1_q  <= shift;
      tag1_q    <= tag;
    end
  end

  // Multiply
  logic                           valid2_q;
  logic                           first2_q;
  logic                           end2_q;
  column_t                        column2_q;
  logic signed [PartialWidth-1:0] partial2_q;
  logic        [             5:0] shift2_q;
  logic        [    TagWidth-1:0] tag2_q;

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
      shift2_q   <= shift1_q;
      tag2_q     <= tag1_q;
    end
  end

  // Column sums. A product that follows another starts its column 0 while
  // the other is read out, which only reads the sum and the dropped limbs.
  logic                                          finish_q;
  column_t                                       final_column_q;
  logic        [             5:0]                shift3_q;
  logic        [    TagWidth-1:0]                tag3_q;
  logic signed [    SumWidth-1:0]                sum_q;
  logic signed [    SumWidth-1:0]                sum_base;
  logic        [ProductLimbs-1:0][LimbWidth-1:0] product_q;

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
    end else begin
      finish_q <= valid2_q && end2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      sum_q <= sum_base + SumWidth'(partial2_q);
      if (first2_q && column2_q != '0) begin
        product_q[column2_q-1'b1] <= sum_q[LimbWidth-1:0];
      end
      if (end2_q) begin
        final_column_q <= column2_q;
        shift3_q       <= shift2_q;
        tag3_q         <= tag2_q;
      end
    end
  end

  // Read out: the dropped limbs, the last column sum in two limbs and the
  // sign above. The whole product fits its limbs, so the rest of the last
  // sum is a copy of the sign.
  logic [          ProductLimbs-1:0][LimbWidth-1:0] limbs;
  // The scaled answers end below the top limb's last bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductLimbs*LimbWidth-1:0]                product_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned limb = 0; limb < ProductLimbs; limb++) begin
      if (column_t'(limb) < final_column_q) begin
        limbs[limb] = product_q[limb];
      end else if (column_t'(limb) == final_column_q) begin
        limbs[limb] = sum_q[LimbWidth-1:0];
      end else if ({1'b0, column_t'(limb)} == {1'b0, final_column_q} + 1'b1) begin
        limbs[limb] = sum_q[2*LimbWidth-1:LimbWidth];
      end else begin
        limbs[limb] = {LimbWidth{sum_q[2*LimbWidth-1]}};
      end
    end
  end

  assign product_bits = limbs;

  always_comb begin
    case (shift3_q)
      6'(RateShift): product_o = product_bits[ValueWidth+RateShift-1:RateShift];
      6'(LimbShift): product_o = product_bits[ValueWidth+LimbShift-1:LimbShift];
      default:       product_o = product_bits[ValueWidth-1:0];
    endcase
  end

  assign ready_o     = !issue_q;
  assign done_next_o = valid2_q && end2_q;
  assign tag_next_o  = tag2_q;
  assign done_o      = finish_q;
  assign tag_o       = tag3_q;

`ifndef SYNTHESIS
  // verilog_format: off
  start_when_ready_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) start_i |-> !issue_q);
  known_shift_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      start_i |-> shift_i inside {6'd0, 6'(LimbShift), 6'(RateShift)});
  top_limb_fits_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      finish_q |-> sum_q[SumWidth-1:2*LimbWidth-1] == '0 || &sum_q[SumWidth-1:2*LimbWidth-1]);
  // verilog_format: on
`endif

endmodule
