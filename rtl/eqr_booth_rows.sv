// Booth partial product rows

module eqr_booth_rows
  import eqr_pkg::*;
#(
    parameter  int OPERAND_W = 16,
    parameter  int DIGITS    = 8,
    localparam int ROW_W     = OPERAND_W + 1
) (
    input  logic signed  [OPERAND_W-1:0]            operand_i,
    input  booth_digit_t [   DIGITS-1:0]            digits_i,
    output logic         [   DIGITS-1:0][ROW_W-1:0] rows_o
);

  // Select and invert each row.
  // The rows leave unplaced and not yet incremented. Hierarchical synthesis keeps this module, so
  // the adder tree must see the sign extension, the zeros below each row and the plus-one of a
  // negative row in its own module to optimize them.
  always_comb begin
    logic signed [ROW_W-1:0] magnitude;
    for (int digit = 0; digit < DIGITS; digit++) begin
      if (digits_i[digit].two) begin
        magnitude = ROW_W'(operand_i) <<< 1;
      end else if (digits_i[digit].one) begin
        magnitude = ROW_W'(operand_i);
      end else begin
        magnitude = '0;
      end
      if (digits_i[digit].negative) begin
        magnitude = ~magnitude;
      end
      rows_o[digit] = magnitude;
    end
  end

endmodule
