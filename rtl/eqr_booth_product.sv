// Radix-4 Booth product

module eqr_booth_product
  import eqr_pkg::*;
#(
    parameter  int OPERAND_W    = 17,
    parameter  int MULTIPLIER_W = 20,
    parameter  int PRODUCT_W    = 37,
    localparam int DIGITS       = (MULTIPLIER_W + 1) / 2,
    localparam int ROW_W        = OPERAND_W + 1
) (
    input  logic signed [   OPERAND_W-1:0] operand_i,
    input  logic signed [MULTIPLIER_W-1:0] multiplier_i,
    output logic signed [   PRODUCT_W-1:0] product_o
);

  typedef logic [PRODUCT_W-1:0] product_t;

  // Sum the sign weights of all rows once
  function automatic product_t row_sign_offset();
    product_t offset;
    offset = '0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      offset = offset - (product_t'(1) << (ROW_W - 1 + 2 * digit));
    end
    return offset;
  endfunction

  localparam product_t ROW_SIGN_OFFSET = row_sign_offset();

  // Encode the multiplier
  logic [2*DIGITS-1:0] multiplier_even;
  booth_digit_t [DIGITS-1:0] digits;
  logic [DIGITS-1:0][ROW_W-1:0] rows;

  assign multiplier_even = (2 * DIGITS)'(multiplier_i);

  eqr_booth_encoder #(
      .WIDTH(2 * DIGITS)
  ) u_encoder (
      .value_i (multiplier_even),
      .digits_o(digits)
  );

  eqr_booth_rows #(
      .OPERAND_W(OPERAND_W),
      .DIGITS   (DIGITS)
  ) u_rows (
      .operand_i(operand_i),
      .digits_i (digits),
      .rows_o   (rows)
  );

  // Place the rows and sum them in one adder tree.
  // A negative row is inverted and its plus one is added at the row position. Each row enters
  // with its sign bit inverted and unextended, and one constant takes off the sign weights, so
  // the tree holds no sign-extension columns. The sum is exact modulo 2^PRODUCT_W.
  always_comb begin
    product_t negatives;
    product_t sum;
    negatives = '0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      negatives[2*digit] = digits[digit].negative;
    end
    sum = ROW_SIGN_OFFSET + negatives;
    for (int digit = 0; digit < DIGITS; digit++) begin
      sum = sum + (product_t'({~rows[digit][ROW_W-1], rows[digit][ROW_W-2:0]}) << (2 * digit));
    end
    product_o = sum;
  end

endmodule
