// Discriminator tone lane

module eqr_disc_lane
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cfg_disc_t  cfg_disc_i,
    input integ_res_t integ_lane_res_s8_i,

    output result_t lane_disc_result_s12_o,
    output logic    lane_disc_busy_o
);

  localparam int X_W = Z_W + 1;
  localparam int ROT_PROD_W = COEF_W + X_W;
  localparam int ROT_W = ROT_PROD_W + 1;
  localparam int ROT_SHIFT = 14;
  localparam int BND_PROD_W = COEF_W + UV_W;
  localparam int BND_W = BND_PROD_W + 1;
  localparam int BND_SHIFT = 15;
  localparam int SQUARE_W = 2 * UV_W;
  localparam int BOUNDARIES = 3;
  localparam int LEVELS = 3;
  localparam int DIGITS = COEF_W / 2;

  localparam logic [SHIFT_W-1:0] SHIFT_LIMIT = ACC_W[SHIFT_W-1:0];
  localparam logic signed [X_W-1:0] Z_MAX = X_W'((1 <<< (Z_W - 1)) - 1);
  localparam logic signed [X_W-1:0] Z_MIN = -Z_MAX - X_W'(1);
  localparam logic signed [UV_W-1:0] UV_MAX = {1'b0, {(UV_W - 1) {1'b1}}};
  localparam logic signed [UV_W-1:0] UV_MIN = -UV_MAX - UV_W'(1);

  // Sign offsets of the Booth rows
  localparam logic [ROT_W-1:0] ROTATION_BIAS = ROT_W'(64'(1) << (ROT_SHIFT - 1))
      - ROT_W'(2 * row_offsets(
      X_W + 1
  ));
  localparam logic [BND_W-1:0] BOUNDARY_BIAS = BND_W'(64'(1) << (BND_SHIFT - 1))
      - BND_W'(2 * row_offsets(
      UV_W + 1
  )) - BND_W'(64'(1) << (BND_SHIFT + UV_W - 1));

  // Sign offsets of the two squares, -2 (2^39 - 2^20) modulo 2^40
  localparam logic [SQUARE_W-1:0] SQUARE_BIAS = SQUARE_W'(64'(1) << (UV_W + 1));

  // Boundary and level order
  localparam int B01 = 0;
  localparam int B02 = 1;
  localparam int B12 = 2;
  localparam int LEVEL_GUARD = 0;
  localparam int LEVEL_LO = 1;
  localparam int LEVEL_HI = 2;

  // Result identity carried down the lane
  typedef struct packed {
    logic              early;
    logic              early_state;
    logic [KIDX_W-1:0] index;
    logic [SHOT_W-1:0] shot;
    sflags_t           sflags;
    cplx_out_t         iq;
  } carry_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] floor_value;
    logic                    round_up;
  } rounded_t;

  typedef struct packed {
    logic signed [X_W-1:0] value;
    logic                  clipped;
  } centred_t;

  typedef struct packed {
    logic signed [UV_W-1:0] value;
    logic                   clipped;
  } rotated_t;

  // Radix-4 Booth digits of a calibration coefficient
  typedef booth_digit_t [DIGITS-1:0] booth_coef_t;

  // Local calibration signals
  booth_coef_t rot_re_digits;
  booth_coef_t rot_im_digits;
  booth_coef_t normal_a_digits[BOUNDARIES];
  booth_coef_t normal_b_digits[BOUNDARIES];
  booth_coef_t rot_re_digits_s9;
  booth_coef_t rot_im_digits_s9;
  booth_coef_t rot_im_negated_s9;
  booth_coef_t [BOUNDARIES-1:0] normal_a_digits_s10;
  booth_coef_t [BOUNDARIES-1:0] normal_b_digits_s10;
  logic signed [BOUNDARIES-1:0][UV_W-1:0] offset_e_s10;
  logic signed [COEF_W-1:0] normal_a[BOUNDARIES];
  logic signed [COEF_W-1:0] normal_b[BOUNDARIES];
  logic signed [UV_W-1:0] offset_e[BOUNDARIES];

  // Stage 9 signals
  cplx_acc_t sum_s8;
  logic valid_s9;
  carry_t carry_s8;
  carry_t carry_s9;
  centred_t centred_re_s8;
  centred_t centred_im_s8;
  logic signed [X_W-1:0] x_s9;
  logic signed [X_W-1:0] y_s9;
  logic clip_s9;

  // Stage 10 signals
  logic valid_s10;
  carry_t carry_s10;
  // The low bits are dropped by the rounding shift
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROT_W-1:0] rotation_u_s9;
  logic [ROT_W-1:0] rotation_v_s9;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DIGITS-1:0][X_W:0] rot_re_x_rows_s9;
  logic [DIGITS-1:0][X_W:0] rot_im_y_rows_s9;
  logic [DIGITS-1:0][X_W:0] rot_re_y_rows_s9;
  logic [DIGITS-1:0][X_W:0] rot_im_x_rows_s9;
  rotated_t rotated_u_s9;
  rotated_t rotated_v_s9;
  logic signed [UV_W-1:0] radius_u_s10;
  logic signed [UV_W-1:0] radius_v_s10;
  logic signed [BOUNDARIES-1:0][UV_W-1:0] boundary_u_s10;
  logic signed [BOUNDARIES-1:0][UV_W-1:0] boundary_v_s10;
  logic clip_s10;

  // Stage 11 signals
  logic valid_s11;
  carry_t carry_s11;
  // The low bits are dropped by the rounding shift
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BND_W-1:0] boundary_sum_s10[BOUNDARIES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BOUNDARIES-1:0][DIGITS-1:0][UV_W:0] normal_a_rows_s10;
  logic [BOUNDARIES-1:0][DIGITS-1:0][UV_W:0] normal_b_rows_s10;
  logic [SQUARE_W-1:0] square_sum_s10;
  logic signed [S_W-1:0] distance_s11[BOUNDARIES];
  logic [SQUARE_W-1:0] square_sum_s11;
  logic outlier_s11;
  logic clip_s11;

  // Decision signals
  logic [LEVELS-1:0] at_least_s11[BOUNDARIES];
  logic [LEVELS-1:0] margin_ok_s11;
  logic [LEVELS-1:0] none_ok_s11;
  logic [MARGIN_W:0] level_negated_s11[LEVELS];
  logic [MARGIN_W-1:0] magnitude_s11[BOUNDARIES];
  state_e region_s11;
  state_e state_s11;
  logic [1:0] confidence_s11;
  flags_t flags_s11;

  // Round half up by a variable shift, as floor plus the first dropped bit
  function automatic rounded_t round_shift(input logic signed [ACC_W-1:0] value,
                                           input logic [SHIFT_W-1:0] shift);
    logic [SHIFT_W-1:0] limited;
    rounded_t result;
    limited = (shift > SHIFT_LIMIT) ? SHIFT_LIMIT : shift;
    result.floor_value = value >>> limited;
    result.round_up = (limited != '0) && value[limited-SHIFT_W'(1'b1)];
    return result;
  endfunction

  // Output rounding by the fixed OUT_SHIFT
  function automatic logic signed [OUT_W-1:0] round_output(input logic signed [ACC_W-1:0] value);
    logic signed [OUT_W-1:0] floor_value;
    floor_value = OUT_W'($signed(value[ACC_W-1:OUT_SHIFT]));
    return floor_value + $signed(OUT_W'(value[OUT_SHIFT-1]));
  endfunction

  // Saturate to Z_W bits and subtract the centre in one carry chain.
  // A floor of Z_MIN - 1 that rounds up lands on Z_MIN, so it must not count as clipped.
  function automatic centred_t centre_point(input rounded_t point,
                                            input logic signed [Z_W-1:0] centre);
    logic fits;
    logic low_ones;
    logic at_max;
    logic below_min;
    centred_t result;
    fits = (&point.floor_value[ACC_W-1:Z_W-1]) || !(|point.floor_value[ACC_W-1:Z_W-1]);
    low_ones = !point.floor_value[Z_W-1] && (&point.floor_value[Z_W-2:0]);
    at_max = fits && low_ones;
    below_min = (&point.floor_value[ACC_W-1:Z_W]) && low_ones;
    result.clipped = (!fits && !(below_min && point.round_up)) || (at_max && point.round_up);
    if (result.clipped) begin
      result.value = (point.floor_value[ACC_W-1] ? Z_MIN : Z_MAX) - X_W'(centre);
    end else begin
      result.value = $signed(point.floor_value[X_W-1:0]) + $signed(X_W'(point.round_up)) -
          X_W'(centre);
    end
    return result;
  endfunction

  // Drop the rounding bits and saturate to UV_W bits
  function automatic rotated_t clip_rotated(input logic signed [ROT_W-ROT_SHIFT-1:0] shifted);
    rotated_t result;
    result.clipped = !((&shifted[ROT_W-ROT_SHIFT-1:UV_W-1]) || !(|shifted[ROT_W-ROT_SHIFT-1:UV_W-1]));
    if (result.clipped) begin
      result.value = shifted[ROT_W-ROT_SHIFT-1] ? UV_MIN : UV_MAX;
    end else begin
      result.value = $signed(shifted[UV_W-1:0]);
    end
    return result;
  endfunction

  // Is the magnitude m + negative at least the level, given the level's negation one bit wider.
  // This is the carry out of m - level + negative, so one carry chain decides it.
  function automatic logic magnitude_at_least(input logic [MARGIN_W-1:0] magnitude,
                                              input logic negative,
                                              input logic [MARGIN_W:0] level_negated);
    logic [MARGIN_W+1:0] sum;
    sum = {2'b0, magnitude} + {1'b0, level_negated} + (MARGIN_W + 2)'(negative);
    return sum[MARGIN_W+1];
  endfunction

  // Negate every nonzero digit
  function automatic booth_coef_t booth_negate(input booth_coef_t digits);
    booth_coef_t result;
    for (int digit = 0; digit < DIGITS; digit++) begin
      result[digit].one = digits[digit].one;
      result[digit].two = digits[digit].two;
      result[digit].negative = (digits[digit].one || digits[digit].two) && !digits[digit].negative;
    end
    return result;
  endfunction

  // Sum of the sign weights of one product's rows
  function automatic logic [63:0] row_offsets(input int row_w);
    logic [63:0] result;
    result = '0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      result = result + (64'(1) << (row_w - 1 + 2 * digit));
    end
    return result;
  endfunction

  // Collect the plus-one of each negative row
  function automatic logic [BND_W-1:0] booth_correction(input booth_coef_t digits);
    logic [BND_W-1:0] result;
    result = '0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      result[2*digit] = digits[digit].negative;
    end
    return result;
  endfunction

  // Place a rotation row at its digit position.
  // The sign bit is inverted instead of extended, and the bias takes back its weight.
  function automatic logic [ROT_W-1:0] rotation_row(input logic [X_W:0] row, input int position);
    return ROT_W'({!row[X_W], row[X_W-1:0]}) << (2 * position);
  endfunction

  // Place a boundary row at its digit position, sign bit inverted
  function automatic logic [BND_W-1:0] boundary_row(input logic [UV_W:0] row, input int position);
    return BND_W'({!row[UV_W], row[UV_W-1:0]}) << (2 * position);
  endfunction

  // Square of a signed value as AND terms.
  // The terms with the sign bit are negative, so they enter inverted and the bias takes back
  // their weight.
  function automatic logic [SQUARE_W-1:0] square(input logic signed [UV_W-1:0] value);
    logic [SQUARE_W-1:0] result;
    logic [UV_W-2:0] low;
    logic [UV_W-2:0] sign_terms;
    logic [UV_W-2:0] cross_terms;
    low = value[UV_W-2:0];
    sign_terms = ~(low &{(UV_W - 1) {value[UV_W-1]}});
    result = (SQUARE_W'(value[UV_W-1]) << (2 * UV_W - 2)) + (SQUARE_W'(sign_terms) << UV_W);
    for (int bit_index = 0; bit_index < UV_W - 1; bit_index++) begin
      cross_terms = (low >> (bit_index + 1)) & {(UV_W - 1) {value[bit_index]}};
      result = result + (SQUARE_W'(value[bit_index]) << (2 * bit_index))
          + (SQUARE_W'(cross_terms) << (2 * bit_index + 2));
    end
    return result;
  endfunction

  // Boundary calibration in array form
  assign normal_a[B01] = cfg_disc_i.a01;
  assign normal_b[B01] = cfg_disc_i.b01;
  assign offset_e[B01] = cfg_disc_i.e01;
  assign normal_a[B02] = cfg_disc_i.a02;
  assign normal_b[B02] = cfg_disc_i.b02;
  assign offset_e[B02] = cfg_disc_i.e02;
  assign normal_a[B12] = cfg_disc_i.a12;
  assign normal_b[B12] = cfg_disc_i.b12;
  assign offset_e[B12] = cfg_disc_i.e12;

  // Booth digits of the calibration
  eqr_booth_encoder #(
      .WIDTH(COEF_W)
  ) u_rot_re_encoder (
      .value_i (cfg_disc_i.rot_re),
      .digits_o(rot_re_digits)
  );

  eqr_booth_encoder #(
      .WIDTH(COEF_W)
  ) u_rot_im_encoder (
      .value_i (cfg_disc_i.rot_im),
      .digits_o(rot_im_digits)
  );

  for (genvar boundary = 0; boundary < BOUNDARIES; boundary++) begin : g_digits
    eqr_booth_encoder #(
        .WIDTH(COEF_W)
    ) u_normal_a_encoder (
        .value_i (normal_a[boundary]),
        .digits_o(normal_a_digits[boundary])
    );

    eqr_booth_encoder #(
        .WIDTH(COEF_W)
    ) u_normal_b_encoder (
        .value_i (normal_b[boundary]),
        .digits_o(normal_b_digits[boundary])
    );
  end

  // Register the product calibration in the lane.
  // The copy lags the active bank by one cycle. The bank only swaps while the whole datapath is
  // idle, and a new result needs several more cycles to reach stage 8, so no result sees the lag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_re_digits_s9    <= '0;
      rot_im_digits_s9    <= '0;
      normal_a_digits_s10 <= '0;
      normal_b_digits_s10 <= '0;
      offset_e_s10        <= '0;
    end else begin
      rot_re_digits_s9 <= rot_re_digits;
      rot_im_digits_s9 <= rot_im_digits;
      for (int boundary = 0; boundary < BOUNDARIES; boundary++) begin
        normal_a_digits_s10[boundary] <= normal_a_digits[boundary];
        normal_b_digits_s10[boundary] <= normal_b_digits[boundary];
        offset_e_s10[boundary] <= offset_e[boundary];
      end
    end
  end

  // Carry the result identity
  assign sum_s8 = integ_lane_res_s8_i.sum;
  assign carry_s8.early = integ_lane_res_s8_i.early;
  assign carry_s8.early_state = integ_lane_res_s8_i.early_state;
  assign carry_s8.index = integ_lane_res_s8_i.index;
  assign carry_s8.shot = integ_lane_res_s8_i.shot;
  assign carry_s8.sflags = integ_lane_res_s8_i.sflags;

  // Round the integrated IQ, exact in OUT_W bits for any sum
  assign carry_s8.iq.re = round_output(sum_s8.re);
  assign carry_s8.iq.im = round_output(sum_s8.im);

  // Discriminator point, centred
  assign centred_re_s8 = centre_point(
      round_shift(sum_s8.re, cfg_disc_i.shift), cfg_disc_i.centre_i
  );
  assign centred_im_s8 = centre_point(
      round_shift(sum_s8.im, cfg_disc_i.shift), cfg_disc_i.centre_q
  );

  // Stage 9 register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s9 <= 1'b0;
    end else begin
      valid_s9 <= integ_lane_res_s8_i.valid;
    end
  end

  // Load the stage registers on every cycle.
  // Only the result register must hold its value, and it loads on a valid result only.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_s9 <= '0;
      x_s9     <= '0;
      y_s9     <= '0;
      clip_s9  <= 1'b0;
    end else begin
      carry_s9 <= carry_s8;
      x_s9     <= centred_re_s8.value;
      y_s9     <= centred_im_s8.value;
      clip_s9  <= centred_re_s8.clipped || centred_im_s8.clipped;
    end
  end

  assign rot_im_negated_s9 = booth_negate(rot_im_digits_s9);

  // Form the rotation rows
  eqr_booth_rows #(
      .OPERAND_W(X_W),
      .DIGITS   (DIGITS)
  ) u_rot_re_x (
      .operand_i(x_s9),
      .digits_i (rot_re_digits_s9),
      .rows_o   (rot_re_x_rows_s9)
  );

  eqr_booth_rows #(
      .OPERAND_W(X_W),
      .DIGITS   (DIGITS)
  ) u_rot_im_y (
      .operand_i(y_s9),
      .digits_i (rot_im_negated_s9),
      .rows_o   (rot_im_y_rows_s9)
  );

  eqr_booth_rows #(
      .OPERAND_W(X_W),
      .DIGITS   (DIGITS)
  ) u_rot_re_y (
      .operand_i(y_s9),
      .digits_i (rot_re_digits_s9),
      .rows_o   (rot_re_y_rows_s9)
  );

  eqr_booth_rows #(
      .OPERAND_W(X_W),
      .DIGITS   (DIGITS)
  ) u_rot_im_x (
      .operand_i(x_s9),
      .digits_i (rot_im_digits_s9),
      .rows_o   (rot_im_x_rows_s9)
  );

  // Rotate and scale in one adder tree, Booth rows, row corrections and bias together
  always_comb begin
    rotation_u_s9 = ROTATION_BIAS + ROT_W'(booth_correction(rot_re_digits_s9)) +
        ROT_W'(booth_correction(rot_im_negated_s9));
    rotation_v_s9 = ROTATION_BIAS + ROT_W'(booth_correction(rot_re_digits_s9)) +
        ROT_W'(booth_correction(rot_im_digits_s9));
    for (int digit = 0; digit < DIGITS; digit++) begin
      rotation_u_s9 = rotation_u_s9 + rotation_row(rot_re_x_rows_s9[digit], digit) +
          rotation_row(rot_im_y_rows_s9[digit], digit);
      rotation_v_s9 = rotation_v_s9 + rotation_row(rot_re_y_rows_s9[digit], digit) +
          rotation_row(rot_im_x_rows_s9[digit], digit);
    end
  end

  assign rotated_u_s9 = clip_rotated($signed(rotation_u_s9[ROT_W-1:ROT_SHIFT]));
  assign rotated_v_s9 = clip_rotated($signed(rotation_v_s9[ROT_W-1:ROT_SHIFT]));

  // Stage 10 register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s10 <= 1'b0;
    end else begin
      valid_s10 <= valid_s9;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_s10    <= '0;
      radius_u_s10 <= '0;
      radius_v_s10 <= '0;
      clip_s10     <= 1'b0;
    end else begin
      carry_s10    <= carry_s9;
      radius_u_s10 <= rotated_u_s9.value;
      radius_v_s10 <= rotated_v_s9.value;
      clip_s10     <= clip_s9 || rotated_u_s9.clipped || rotated_v_s9.clipped;
    end
  end

  // Replicate u and v per boundary.
  // One copy would drive over 300 loads. The keep attribute stops synthesis from merging the
  // copies.
  for (genvar boundary = 0; boundary < BOUNDARIES; boundary++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        boundary_u_s10[boundary] <= '0;
        boundary_v_s10[boundary] <= '0;
      end else begin
        boundary_u_s10[boundary] <= rotated_u_s9.value;
        boundary_v_s10[boundary] <= rotated_v_s9.value;
      end
    end
  end

  // Form the boundary rows
  for (genvar boundary = 0; boundary < BOUNDARIES; boundary++) begin : g_boundary
    eqr_booth_rows #(
        .OPERAND_W(UV_W),
        .DIGITS   (DIGITS)
    ) u_normal_a_u (
        .operand_i(boundary_u_s10[boundary]),
        .digits_i (normal_a_digits_s10[boundary]),
        .rows_o   (normal_a_rows_s10[boundary])
    );

    eqr_booth_rows #(
        .OPERAND_W(UV_W),
        .DIGITS   (DIGITS)
    ) u_normal_b_v (
        .operand_i(boundary_v_s10[boundary]),
        .digits_i (normal_b_digits_s10[boundary]),
        .rows_o   (normal_b_rows_s10[boundary])
    );
  end

  // Signed distances, Booth rows of both products, row corrections, offset and bias in one
  // adder tree. The offset's sign bit is inverted like a row's.
  always_comb begin
    for (int boundary = 0; boundary < BOUNDARIES; boundary++) begin
      boundary_sum_s10[boundary] = BOUNDARY_BIAS + booth_correction(normal_a_digits_s10[boundary]) +
          booth_correction(normal_b_digits_s10[boundary]) + (
          BND_W'({!offset_e_s10[boundary][UV_W-1], offset_e_s10[boundary][UV_W-2:0]}) << BND_SHIFT);
      for (int digit = 0; digit < DIGITS; digit++) begin
        boundary_sum_s10[boundary] = boundary_sum_s10[boundary] +
            boundary_row(normal_a_rows_s10[boundary][digit], digit) +
            boundary_row(normal_b_rows_s10[boundary][digit], digit);
      end
    end
  end

  // Sum of the radius squares in one adder tree, compared with the radius in stage 11
  assign square_sum_s10 = SQUARE_BIAS + square(radius_u_s10) + square(radius_v_s10);

  // Stage 11 register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s11 <= 1'b0;
    end else begin
      valid_s11 <= valid_s10;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_s11      <= '0;
      square_sum_s11 <= '0;
      clip_s11       <= 1'b0;
      for (int boundary = 0; boundary < BOUNDARIES; boundary++) begin
        distance_s11[boundary] <= '0;
      end
    end else begin
      carry_s11      <= carry_s10;
      square_sum_s11 <= square_sum_s10;
      clip_s11       <= clip_s10;
      for (int boundary = 0; boundary < BOUNDARIES; boundary++) begin
        distance_s11[boundary] <= $signed(boundary_sum_s10[boundary][BND_W-1:BND_SHIFT]);
      end
    end
  end

  // Radius test
  assign outlier_s11 = square_sum_s11 > cfg_disc_i.radius2;

  // Negate each level once for the three boundaries, one bit wider than a margin
  always_comb begin
    // Form -(guard + allowance) as ~guard - (allowance - 1) in one adder. The level can pass 21
    // bits and is never 0, so a NONE result, whose margin is 0, never meets it.
    level_negated_s11[LEVEL_GUARD] = ~{1'b0, cfg_disc_i.guard} -
        (MARGIN_W + 1)'(DISC_ROUNDING_ALLOWANCE - 1);
    none_ok_s11[LEVEL_GUARD] = 1'b0;

    // A confidence level of 0 has no carry out this way, so the zero test meets it instead
    level_negated_s11[LEVEL_LO] = {1'b1, -cfg_disc_i.conf_lo};
    level_negated_s11[LEVEL_HI] = {1'b1, -cfg_disc_i.conf_hi};
    none_ok_s11[LEVEL_LO] = (cfg_disc_i.conf_lo == '0);
    none_ok_s11[LEVEL_HI] = (cfg_disc_i.conf_hi == '0);
  end

  // Take |s| - 1 of a negative distance as its inverse
  always_comb begin
    for (int boundary = 0; boundary < BOUNDARIES; boundary++) begin
      magnitude_s11[boundary] = distance_s11[boundary][MARGIN_W-1:0]
          ^ {MARGIN_W{distance_s11[boundary][S_W-1]}};
    end
  end

  always_comb begin
    for (int boundary = 0; boundary < BOUNDARIES; boundary++) begin
      for (int level = 0; level < LEVELS; level++) begin
        at_least_s11[boundary][level] = none_ok_s11[level] || magnitude_at_least(
            magnitude_s11[boundary], distance_s11[boundary][S_W-1], level_negated_s11[level]);
      end
    end
  end

  // Pick the region by the first matching row
  always_comb begin
    if (distance_s11[B01][S_W-1] && distance_s11[B02][S_W-1]) begin
      region_s11 = STATE_0;
      margin_ok_s11 = at_least_s11[B01] & at_least_s11[B02];
    end else if (!distance_s11[B01][S_W-1] && distance_s11[B12][S_W-1]) begin
      region_s11 = STATE_1;
      margin_ok_s11 = at_least_s11[B01] & at_least_s11[B12];
    end else if (!distance_s11[B02][S_W-1] && !distance_s11[B12][S_W-1]) begin
      region_s11 = STATE_LEAK;
      margin_ok_s11 = at_least_s11[B02] & at_least_s11[B12];
    end else begin
      region_s11 = STATE_NONE;
      margin_ok_s11 = none_ok_s11;
    end
  end

  // State, confidence and flags
  always_comb begin
    flags_s11 = '0;
    flags_s11.overrange = carry_s11.sflags.overrange;
    flags_s11.gap = carry_s11.sflags.gap;
    flags_s11.timebase = carry_s11.sflags.timebase;
    if (carry_s11.early) begin
      state_s11 = carry_s11.early_state ? STATE_1 : STATE_0;
      confidence_s11 = 2'd3;
      flags_s11.early = 1'b1;
    end else begin
      state_s11 = region_s11;
      flags_s11.guard = !margin_ok_s11[LEVEL_GUARD];
      if (flags_s11.guard) begin
        confidence_s11 = 2'd0;
      end else if (margin_ok_s11[LEVEL_HI]) begin
        confidence_s11 = 2'd3;
      end else if (margin_ok_s11[LEVEL_LO]) begin
        confidence_s11 = 2'd2;
      end else begin
        confidence_s11 = 2'd1;
      end
      flags_s11.outlier   = outlier_s11;
      flags_s11.saturated = clip_s11;
    end
  end

  // Stage 12 result register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_disc_result_s12_o.valid <= 1'b0;
    end else begin
      lane_disc_result_s12_o.valid <= valid_s11;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_disc_result_s12_o.shot       <= '0;
      lane_disc_result_s12_o.state      <= STATE_0;
      lane_disc_result_s12_o.confidence <= '0;
      lane_disc_result_s12_o.flags      <= '0;
      lane_disc_result_s12_o.index      <= '0;
      lane_disc_result_s12_o.iq         <= '0;
    end else if (valid_s11) begin
      lane_disc_result_s12_o.shot       <= carry_s11.shot;
      lane_disc_result_s12_o.state      <= state_s11;
      lane_disc_result_s12_o.confidence <= confidence_s11;
      lane_disc_result_s12_o.flags      <= flags_s11;
      lane_disc_result_s12_o.index      <= carry_s11.index;
      lane_disc_result_s12_o.iq         <= carry_s11.iq;
    end
  end

  assign lane_disc_busy_o = valid_s9 || valid_s10 || valid_s11 || lane_disc_result_s12_o.valid;

endmodule
