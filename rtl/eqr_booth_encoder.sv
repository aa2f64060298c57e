// Radix-4 Booth encoder

module eqr_booth_encoder
  import eqr_pkg::*;
#(
    parameter  int WIDTH  = 16,
    localparam int DIGITS = WIDTH / 2
) (
    input  logic         [ WIDTH-1:0] value_i,
    output booth_digit_t [DIGITS-1:0] digits_o
);

  logic [WIDTH:0] bits;
  logic [DIGITS-1:0][2:0] triples;

  assign bits = {value_i, 1'b0};

  // Encode each overlapping triple
  always_comb begin
    for (int digit = 0; digit < DIGITS; digit++) begin
      triples[digit] = bits[2*digit+:3];
      digits_o[digit].one = triples[digit][1] ^ triples[digit][0];
      digits_o[digit].two = (triples[digit] == 3'b100) || (triples[digit] == 3'b011);
      digits_o[digit].negative = triples[digit][2] && !(triples[digit][1] && triples[digit][0]);
    end
  end

endmodule
