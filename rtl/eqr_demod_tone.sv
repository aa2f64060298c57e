// Mixer of one tone

module eqr_demod_tone
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cfg_nco_t cfg_nco_i,

    // Own copy of the lanes, with one load flag per product kind and lane group
    input logic       [TS_W-1:0] acq_tone_ts_s1_i,
    input cs_lanes_t             acq_tone_lanes_s4_i,
    input prod_load_t            acq_tone_load_s4_i,

    // Shared control, with one copy of each lane mask per product kind
    input logic [MIX_KINDS-1:0][LANES-1:0] demod_tone_lo_mask_s5_i,
    input logic [MIX_KINDS-1:0][LANES-1:0] demod_tone_hi_mask_s5_i,
    input logic                            demod_tone_valid_s5_i,
    input logic                            demod_tone_carry_load_s5_i,

    output cplx_d_t tone_demod_data_s6_o
);

  // Sum exactly. The eight products of a window cycle are each below 2^35 in magnitude, so their
  // sum with the rounding constant fits two bits above one product.
  localparam int SUM_W = MIX_W + 2;

  localparam int NCO_DIGITS = NCO_W / 2;

  localparam int KIND_I_COS = 0;
  localparam int KIND_Q_SIN = 1;
  localparam int KIND_Q_COS = 2;
  localparam int KIND_I_SIN = 3;

  typedef logic signed [MIX_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  typedef booth_digit_t [NCO_DIGITS-1:0] nco_digits_t;
  typedef logic [NCO_DIGITS-1:0][CS_W:0] nco_rows_t;

  localparam sum_t SUM_ZERO = '0;
  localparam sum_t SUM_HALF = SUM_W'(1 << (D_SHIFT - 1));

  // Exact partial sum of the carried lanes
  typedef struct packed {
    sum_t re;
    sum_t im;
  } cplx_sum_t;

  // Lane products
  typedef struct packed {
    prod_t i_cos;
    prod_t q_sin;
    prod_t q_cos;
    prod_t i_sin;
  } lane_prod_t;

  // Place the Booth rows of one product and sum them in one adder tree.
  // A negative row is inverted and its plus one is added at the row position.
  function automatic prod_t product(input nco_rows_t rows, input nco_digits_t digits);
    prod_t result;
    result = '0;
    for (int digit = 0; digit < NCO_DIGITS; digit++) begin
      result[2*digit] = digits[digit].negative;
    end
    for (int digit = 0; digit < NCO_DIGITS; digit++) begin
      result = result + (MIX_W'($signed(rows[digit])) <<< (2 * digit));
    end
    return result;
  endfunction

  // Pass a product to the sum tree when its lane belongs to the group
  function automatic sum_t masked(input logic select, input prod_t value);
    return select ? SUM_W'(value) : SUM_ZERO;
  endfunction

  // Compute the phase
  // The products of each sample read their own copy of the NCO outputs and their own encoders, so
  // every digit net feeds the rows of one product. One shared copy drove about 100 loads per bit.
  localparam int COPY_I = 0;
  localparam int COPY_Q = 1;

  logic [MIX_NCO_COPIES-1:0][LANES-1:0][NCO_W-1:0] nco_demod_cos_s4;
  logic [MIX_NCO_COPIES-1:0][LANES-1:0][NCO_W-1:0] nco_demod_sin_s4;

  eqr_nco #(
      .COPIES(MIX_NCO_COPIES)
  ) u_nco (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_nco_i         (cfg_nco_i),
      .acq_nco_ts_s1_i   (acq_tone_ts_s1_i),
      .nco_demod_cos_s4_o(nco_demod_cos_s4),
      .nco_demod_sin_s4_o(nco_demod_sin_s4)
  );

  // Encode every NCO copy
  nco_digits_t [MIX_NCO_COPIES-1:0][LANES-1:0] cos_digits;
  nco_digits_t [MIX_NCO_COPIES-1:0][LANES-1:0] sin_digits;

  for (genvar copy = 0; copy < MIX_NCO_COPIES; copy++) begin : g_copy
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      eqr_booth_encoder #(
          .WIDTH(NCO_W)
      ) u_cos_encoder (
          .value_i (nco_demod_cos_s4[copy][lane]),
          .digits_o(cos_digits[copy][lane])
      );

      eqr_booth_encoder #(
          .WIDTH(NCO_W)
      ) u_sin_encoder (
          .value_i (nco_demod_sin_s4[copy][lane]),
          .digits_o(sin_digits[copy][lane])
      );
    end
  end

  // Form the rows of each lane product
  nco_rows_t [LANES-1:0] i_cos_rows;
  nco_rows_t [LANES-1:0] q_sin_rows;
  nco_rows_t [LANES-1:0] q_cos_rows;
  nco_rows_t [LANES-1:0] i_sin_rows;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_rows
    eqr_booth_rows #(
        .OPERAND_W(CS_W),
        .DIGITS   (NCO_DIGITS)
    ) u_i_cos (
        .operand_i(acq_tone_lanes_s4_i.sample_i[lane]),
        .digits_i (cos_digits[COPY_I][lane]),
        .rows_o   (i_cos_rows[lane])
    );

    eqr_booth_rows #(
        .OPERAND_W(CS_W),
        .DIGITS   (NCO_DIGITS)
    ) u_q_sin (
        .operand_i(acq_tone_lanes_s4_i.sample_q[lane]),
        .digits_i (sin_digits[COPY_Q][lane]),
        .rows_o   (q_sin_rows[lane])
    );

    eqr_booth_rows #(
        .OPERAND_W(CS_W),
        .DIGITS   (NCO_DIGITS)
    ) u_q_cos (
        .operand_i(acq_tone_lanes_s4_i.sample_q[lane]),
        .digits_i (cos_digits[COPY_Q][lane]),
        .rows_o   (q_cos_rows[lane])
    );

    eqr_booth_rows #(
        .OPERAND_W(CS_W),
        .DIGITS   (NCO_DIGITS)
    ) u_i_sin (
        .operand_i(acq_tone_lanes_s4_i.sample_i[lane]),
        .digits_i (sin_digits[COPY_I][lane]),
        .rows_o   (i_sin_rows[lane])
    );
  end

  // Multiply each lane by its phase
  lane_prod_t [LANES-1:0] lane_prod;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_prod[lane].i_cos = product(i_cos_rows[lane], cos_digits[COPY_I][lane]);
      lane_prod[lane].q_sin = product(q_sin_rows[lane], sin_digits[COPY_Q][lane]);
      lane_prod[lane].q_cos = product(q_cos_rows[lane], cos_digits[COPY_Q][lane]);
      lane_prod[lane].i_sin = product(i_sin_rows[lane], sin_digits[COPY_I][lane]);
    end
  end

  // Load only cycles with window lanes to save power
  // Stage 5 holds the bare products. Their mix additions sit in the stage-6 tree, because products
  // and additions together miss the 12.5 ns stage.
  lane_prod_t [LANES-1:0] demod_prod_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demod_prod_s5 <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (acq_tone_load_s4_i[KIND_I_COS][lane/PROD_LOAD_LANES]) begin
          demod_prod_s5[lane].i_cos <= lane_prod[lane].i_cos;
        end
        if (acq_tone_load_s4_i[KIND_Q_SIN][lane/PROD_LOAD_LANES]) begin
          demod_prod_s5[lane].q_sin <= lane_prod[lane].q_sin;
        end
        if (acq_tone_load_s4_i[KIND_Q_COS][lane/PROD_LOAD_LANES]) begin
          demod_prod_s5[lane].q_cos <= lane_prod[lane].q_cos;
        end
        if (acq_tone_load_s4_i[KIND_I_SIN][lane/PROD_LOAD_LANES]) begin
          demod_prod_s5[lane].i_sin <= lane_prod[lane].i_sin;
        end
      end
    end
  end

  // Mask the products first so that each sum stays one adder tree
  sum_t [LANES-1:0] low_cos_re;
  sum_t [LANES-1:0] low_sin_re;
  sum_t [LANES-1:0] low_cos_im;
  sum_t [LANES-1:0] low_sin_im;
  sum_t [LANES-1:0] high_cos_re;
  sum_t [LANES-1:0] high_sin_re;
  sum_t [LANES-1:0] high_cos_im;
  sum_t [LANES-1:0] high_sin_im;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      low_cos_re[lane] =
          masked(demod_tone_lo_mask_s5_i[KIND_I_COS][lane], demod_prod_s5[lane].i_cos);
      low_sin_re[lane] =
          masked(demod_tone_lo_mask_s5_i[KIND_Q_SIN][lane], demod_prod_s5[lane].q_sin);
      low_cos_im[lane] =
          masked(demod_tone_lo_mask_s5_i[KIND_Q_COS][lane], demod_prod_s5[lane].q_cos);
      low_sin_im[lane] =
          masked(demod_tone_lo_mask_s5_i[KIND_I_SIN][lane], demod_prod_s5[lane].i_sin);
      high_cos_re[lane] =
          masked(demod_tone_hi_mask_s5_i[KIND_I_COS][lane], demod_prod_s5[lane].i_cos);
      high_sin_re[lane] =
          masked(demod_tone_hi_mask_s5_i[KIND_Q_SIN][lane], demod_prod_s5[lane].q_sin);
      high_cos_im[lane] =
          masked(demod_tone_hi_mask_s5_i[KIND_Q_COS][lane], demod_prod_s5[lane].q_cos);
      high_sin_im[lane] =
          masked(demod_tone_hi_mask_s5_i[KIND_I_SIN][lane], demod_prod_s5[lane].i_sin);
    end
  end

  // Mix and sum, re = I cos + Q sin and im = Q cos - I sin, and add the rounding constant
  cplx_sum_t demod_carry_s6;
  sum_t low_re;
  sum_t low_im;
  sum_t high_re;
  sum_t high_im;

  assign low_re = demod_carry_s6.re + SUM_HALF
      + low_cos_re[0] + low_cos_re[1] + low_cos_re[2] + low_cos_re[3]
      + low_sin_re[0] + low_sin_re[1] + low_sin_re[2] + low_sin_re[3];
  assign low_im = demod_carry_s6.im + SUM_HALF
      + low_cos_im[0] + low_cos_im[1] + low_cos_im[2] + low_cos_im[3]
      - low_sin_im[0] - low_sin_im[1] - low_sin_im[2] - low_sin_im[3];
  assign high_re = high_cos_re[0] + high_cos_re[1] + high_cos_re[2] + high_cos_re[3]
      + high_sin_re[0] + high_sin_re[1] + high_sin_re[2] + high_sin_re[3];
  assign high_im = high_cos_im[0] + high_cos_im[1] + high_cos_im[2] + high_cos_im[3]
      - high_sin_im[0] - high_sin_im[1] - high_sin_im[2] - high_sin_im[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_demod_data_s6_o <= '0;
    end else if (demod_tone_valid_s5_i) begin
      tone_demod_data_s6_o.re <= D_W'(low_re >>> D_SHIFT);
      tone_demod_data_s6_o.im <= D_W'(low_im >>> D_SHIFT);
    end
  end

  // Clear the carry once its lanes have been used
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demod_carry_s6 <= '0;
    end else if (demod_tone_carry_load_s5_i) begin
      demod_carry_s6.re <= high_re;
      demod_carry_s6.im <= high_im;
    end
  end

endmodule
