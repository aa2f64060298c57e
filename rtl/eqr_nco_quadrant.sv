// NCO limit, quadrant and pre-adds of one lane

module eqr_nco_quadrant
  import eqr_pkg::*;
(
    input  logic        [              1:0] quadrant_i,
    input  logic signed [NCO_ROUNDED_W-1:0] sin_rounded_i,
    input  logic signed [NCO_ROUNDED_W-1:0] cos_rounded_i,
    output logic        [        NCO_W-1:0] cos_o,
    output logic signed [   NCO_PAIR_W-1:0] sum_o,
    output logic signed [   NCO_PAIR_W-1:0] diff_o
);

  localparam logic [NCO_W-1:0] PEAK = NCO_W'((1 << (NCO_W - 1)) - 1);
  localparam logic signed [NCO_ROUNDED_W-1:0] PEAK_ROUNDED = NCO_ROUNDED_W'(PEAK);

  typedef logic [NCO_W-1:0] nco_t;
  typedef logic signed [NCO_PAIR_W-1:0] pair_t;

  // Limit to 2^19 - 1
  function automatic nco_t limit(input logic signed [NCO_ROUNDED_W-1:0] value);
    nco_t result;
    if (value > PEAK_ROUNDED) begin
      result = PEAK;
    end else begin
      result = value[NCO_W-1:0];
    end
    return result;
  endfunction

  // Every output is plus or minus s, c, or their sum or difference, so each is one adder whose
  // negations enter as inverted operands and carry-in bits.
  function automatic nco_t signed_value(input nco_t value, input logic negative);
    return (value ^ {NCO_W{negative}}) + NCO_W'(negative);
  endfunction

  function automatic pair_t signed_term(input nco_t value, input logic negative);
    return {1'b0, value} ^ {NCO_PAIR_W{negative}};
  endfunction

  nco_t sin_pos;
  nco_t cos_pos;
  logic quadrant_odd;
  logic quadrant_high;
  logic sign_change;

  assign sin_pos = limit(sin_rounded_i);
  assign cos_pos = limit(cos_rounded_i);
  assign quadrant_odd = quadrant_i[0];
  assign quadrant_high = quadrant_i[1];
  assign sign_change = quadrant_odd ^ quadrant_high;

  // Take cos as c, -s, -c, s in quadrants 0 to 3
  assign cos_o = signed_value(quadrant_odd ? sin_pos : cos_pos, sign_change);

  // Take cos + sin as c + s, c - s, -c - s, -c + s and cos - sin as c - s, -c - s, -c + s, c + s
  assign sum_o = signed_term(
      cos_pos, quadrant_high
  ) + signed_term(
      sin_pos, sign_change
  ) + pair_t'(quadrant_high) + pair_t'(sign_change);
  assign diff_o = signed_term(
      cos_pos, sign_change
  ) + signed_term(
      sin_pos, !quadrant_high
  ) + pair_t'(sign_change) + pair_t'(!quadrant_high);

endmodule
