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

    // Shared control, with one copy of each lane mask per term of the two sums.
    // The high group never holds lane 0, so that bit of the high masks is left unused.
    input logic [MIX_TERMS-1:0][LANES-1:0] demod_tone_lo_mask_s5_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [MIX_TERMS-1:0][LANES-1:0] demod_tone_hi_mask_s5_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            demod_tone_valid_s5_i,
    input logic                            demod_tone_carry_load_s5_i,

    output cplx_d_t tone_demod_data_s6_o
);

  // Sum exactly. Each mixed sample is below 2^36 in magnitude, so the sum of a window cycle with
  // the rounding constant fits two bits above one product. The partial sums of the three
  // products may wrap, which is harmless because only whole sums are used.
  localparam int SUM_W = MIX_W + 2;

  localparam int PROD_PAIR_COS = 0;
  localparam int PROD_I_SUM = 1;
  localparam int PROD_Q_DIFF = 2;

  localparam int TERM_RE_PAIR = 0;
  localparam int TERM_RE_Q = 1;
  localparam int TERM_IM_PAIR = 2;
  localparam int TERM_IM_I = 3;

  typedef logic signed [MIX_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  localparam sum_t SUM_ZERO = '0;
  localparam sum_t SUM_HALF = SUM_W'(1 << (D_SHIFT - 1));

  // Exact partial sum of the carried lanes
  typedef struct packed {
    sum_t re;
    sum_t im;
  } cplx_sum_t;

  // Lane products, (I + Q) cos, I (cos + sin) and Q (cos - sin)
  typedef struct packed {
    prod_t pair_cos;
    prod_t i_sum;
    prod_t q_diff;
  } lane_prod_t;

  // Pass a product to the sum tree when its lane belongs to the group
  function automatic sum_t masked(input logic select, input prod_t value);
    return select ? SUM_W'(value) : SUM_ZERO;
  endfunction

  // Compute the phase
  logic [LANES-1:0][NCO_W-1:0] nco_demod_cos_s4;
  logic [LANES-1:0][NCO_PAIR_W-1:0] nco_demod_sum_s4;
  logic [LANES-1:0][NCO_PAIR_W-1:0] nco_demod_diff_s4;

  eqr_nco u_nco (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_nco_i          (cfg_nco_i),
      .acq_nco_ts_s1_i    (acq_tone_ts_s1_i),
      .nco_demod_cos_s4_o (nco_demod_cos_s4),
      .nco_demod_sum_s4_o (nco_demod_sum_s4),
      .nco_demod_diff_s4_o(nco_demod_diff_s4)
  );

  // Multiply each lane by its phase
  // Each NCO value and each sample form feeds the rows of one product only.
  lane_prod_t [LANES-1:0] lane_prod;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_product
    eqr_booth_product #(
        .OPERAND_W   (CS_PAIR_W),
        .MULTIPLIER_W(NCO_W),
        .PRODUCT_W   (MIX_W)
    ) u_pair_cos (
        .operand_i   (acq_tone_lanes_s4_i.sample_pair[lane]),
        .multiplier_i(nco_demod_cos_s4[lane]),
        .product_o   (lane_prod[lane].pair_cos)
    );

    eqr_booth_product #(
        .OPERAND_W   (CS_W),
        .MULTIPLIER_W(NCO_PAIR_W),
        .PRODUCT_W   (MIX_W)
    ) u_i_sum (
        .operand_i   (acq_tone_lanes_s4_i.sample_i[lane]),
        .multiplier_i(nco_demod_sum_s4[lane]),
        .product_o   (lane_prod[lane].i_sum)
    );

    eqr_booth_product #(
        .OPERAND_W   (CS_W),
        .MULTIPLIER_W(NCO_PAIR_W),
        .PRODUCT_W   (MIX_W)
    ) u_q_diff (
        .operand_i   (acq_tone_lanes_s4_i.sample_q[lane]),
        .multiplier_i(nco_demod_diff_s4[lane]),
        .product_o   (lane_prod[lane].q_diff)
    );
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
        if (acq_tone_load_s4_i[PROD_PAIR_COS][lane/PROD_LOAD_LANES]) begin
          demod_prod_s5[lane].pair_cos <= lane_prod[lane].pair_cos;
        end
        if (acq_tone_load_s4_i[PROD_I_SUM][lane/PROD_LOAD_LANES]) begin
          demod_prod_s5[lane].i_sum <= lane_prod[lane].i_sum;
        end
        if (acq_tone_load_s4_i[PROD_Q_DIFF][lane/PROD_LOAD_LANES]) begin
          demod_prod_s5[lane].q_diff <= lane_prod[lane].q_diff;
        end
      end
    end
  end

  // Mask the products first so that each sum stays one adder tree
  sum_t [LANES-1:0] low_re_pair;
  sum_t [LANES-1:0] low_re_q;
  sum_t [LANES-1:0] low_im_pair;
  sum_t [LANES-1:0] low_im_i;
  sum_t [LANES-1:1] high_re_pair;
  sum_t [LANES-1:1] high_re_q;
  sum_t [LANES-1:1] high_im_pair;
  sum_t [LANES-1:1] high_im_i;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      low_re_pair[lane] =
          masked(demod_tone_lo_mask_s5_i[TERM_RE_PAIR][lane], demod_prod_s5[lane].pair_cos);
      low_re_q[lane] = masked(demod_tone_lo_mask_s5_i[TERM_RE_Q][lane], demod_prod_s5[lane].q_diff);
      low_im_pair[lane] =
          masked(demod_tone_lo_mask_s5_i[TERM_IM_PAIR][lane], demod_prod_s5[lane].pair_cos);
      low_im_i[lane] = masked(demod_tone_lo_mask_s5_i[TERM_IM_I][lane], demod_prod_s5[lane].i_sum);
    end
    for (int lane = 1; lane < LANES; lane++) begin
      high_re_pair[lane] =
          masked(demod_tone_hi_mask_s5_i[TERM_RE_PAIR][lane], demod_prod_s5[lane].pair_cos);
      high_re_q[lane] =
          masked(demod_tone_hi_mask_s5_i[TERM_RE_Q][lane], demod_prod_s5[lane].q_diff);
      high_im_pair[lane] =
          masked(demod_tone_hi_mask_s5_i[TERM_IM_PAIR][lane], demod_prod_s5[lane].pair_cos);
      high_im_i[lane] = masked(demod_tone_hi_mask_s5_i[TERM_IM_I][lane], demod_prod_s5[lane].i_sum);
    end
  end

  // Mix and sum, re = (I + Q) cos - Q (cos - sin) = I cos + Q sin and
  // im = (I + Q) cos - I (cos + sin) = Q cos - I sin, and add the rounding constant
  cplx_sum_t demod_carry_s6;
  sum_t low_re;
  sum_t low_im;
  sum_t high_re;
  sum_t high_im;

  assign low_re = demod_carry_s6.re + SUM_HALF
      + low_re_pair[0] + low_re_pair[1] + low_re_pair[2] + low_re_pair[3]
      - low_re_q[0] - low_re_q[1] - low_re_q[2] - low_re_q[3];
  assign low_im = demod_carry_s6.im + SUM_HALF
      + low_im_pair[0] + low_im_pair[1] + low_im_pair[2] + low_im_pair[3]
      - low_im_i[0] - low_im_i[1] - low_im_i[2] - low_im_i[3];
  assign high_re = high_re_pair[1] + high_re_pair[2] + high_re_pair[3]
      - high_re_q[1] - high_re_q[2] - high_re_q[3];
  assign high_im = high_im_pair[1] + high_im_pair[2] + high_im_pair[3]
      - high_im_i[1] - high_im_i[2] - high_im_i[3];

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
