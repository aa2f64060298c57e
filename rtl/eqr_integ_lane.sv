// Integrator tone lane

module eqr_integ_lane
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cfg_integ_t cfg_integ_i,

    // Stage 6 weight, data and window cycle
    input logic    [      63:0] integ_lane_weight_s6_i,
    input cplx_d_t              demod_lane_data_s6_i,
    input logic                 demod_lane_valid_s6_i,
    input logic                 demod_lane_last_s6_i,
    input logic    [KIDX_W-1:0] demod_lane_index_s6_i,

    // Stage 7 window cycle
    input logic integ_lane_valid_s7_i,
    input logic integ_lane_enable_s7_i,
    input logic integ_lane_first_s7_i,
    input logic integ_lane_last_s7_i,

    // Stage 8 result
    output logic      lane_integ_valid_s8_o,
    output logic      lane_integ_early_s8_o,
    output logic      lane_integ_state_s8_o,
    output cplx_acc_t lane_integ_sum_s8_o
);

  localparam int TERM_W = W_W + D_W;
  localparam int THRX_W = ACC_W + 1;
  localparam int WIDE_W = THR_W + ACC_W;
  localparam int CMP_W = ACC_W + 2;
  localparam logic signed [THRX_W-1:0] THRX_MAX = {1'b0, {(THRX_W - 1) {1'b1}}};
  localparam logic [SHIFT_W-1:0] SHIFT_LIMIT = ACC_W[SHIFT_W-1:0];
  localparam logic signed [THRX_W-1:0] THRX_MIN = -THRX_MAX - THRX_W'(1);

  typedef struct packed {
    logic signed [THR_W-1:0] hi;
    logic signed [THR_W-1:0] lo;
    logic signed [W_W-1:0]   weight_im;
    logic signed [W_W-1:0]   weight_re;
  } kernel_entry_t;

  kernel_entry_t kernel_s6;
  logic eligible_s6;
  logic signed [TERM_W-1:0] term_rr_s6;
  logic signed [TERM_W-1:0] term_ii_s6;
  logic signed [TERM_W-1:0] term_ri_s6;
  logic signed [TERM_W-1:0] term_ir_s6;

  logic signed [PROD_W-1:0] product_re_s7;
  logic signed [PROD_W-1:0] product_im_s7;
  logic signed [THRX_W-1:0] threshold_hi_s7;
  logic signed [THRX_W-1:0] threshold_lo_s7;
  logic eligible_s7;

  logic signed [ACC_W-1:0] base_re_s7;
  logic signed [ACC_W-1:0] base_im_s7;
  logic signed [CMP_W-1:0] above_hi_diff_s7;
  logic signed [CMP_W-1:0] below_lo_diff_s7;
  logic above_hi_s7;
  logic below_lo_s7;
  logic lane_active_s7;
  logic early_hit_s7;
  logic result_fire_s7;

  logic decided_q;
  cplx_acc_t accum_q;

  // Scale a threshold by 2^shift and clip it just outside the accumulator range.
  // A clipped threshold compares with any sum exactly as the true one would.
  function automatic logic signed [THRX_W-1:0] scale_threshold(input logic signed [THR_W-1:0] value,
                                                               input logic [SHIFT_W-1:0] shift);
    logic [SHIFT_W-1:0] limited;
    logic signed [WIDE_W-1:0] wide;
    logic [WIDE_W-THRX_W:0] upper;
    logic signed [THRX_W-1:0] result;
    limited = (shift > SHIFT_LIMIT) ? SHIFT_LIMIT : shift;
    wide = WIDE_W'(value) <<< limited;
    upper = wide[WIDE_W-1:THRX_W-1];
    if ((&upper) || !(|upper)) begin
      result = $signed(wide[THRX_W-1:0]);
    end else begin
      result = value[THR_W-1] ? THRX_MIN : THRX_MAX;
    end
    return result;
  endfunction

  assign kernel_s6 = integ_lane_weight_s6_i;

  // Early decision allowed from min_length - 1 up to the second last cycle
  assign eligible_s6 = cfg_integ_i.early_en && !demod_lane_last_s6_i
      && ((LEN_W'(demod_lane_index_s6_i) + LEN_W'(1'b1)) >= cfg_integ_i.min_length);

  // Weight products at operand width. Their sums fit PROD_W bits because the demodulator keeps
  // every D component within 370727. A component beyond that limit can wrap the product.
  assign term_rr_s6 = kernel_s6.weight_re * demod_lane_data_s6_i.re;
  assign term_ii_s6 = kernel_s6.weight_im * demod_lane_data_s6_i.im;
  assign term_ri_s6 = kernel_s6.weight_re * demod_lane_data_s6_i.im;
  assign term_ir_s6 = kernel_s6.weight_im * demod_lane_data_s6_i.re;

  // Stage 7 weighted product and scaled thresholds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_re_s7   <= '0;
      product_im_s7   <= '0;
      threshold_hi_s7 <= '0;
      threshold_lo_s7 <= '0;
      eligible_s7     <= 1'b0;
    end else if (demod_lane_valid_s6_i) begin
      product_re_s7 <= PROD_W'(term_rr_s6) - PROD_W'(term_ii_s6);
      product_im_s7 <= PROD_W'(term_ri_s6) + PROD_W'(term_ir_s6);
      threshold_hi_s7 <= scale_threshold(kernel_s6.hi, cfg_integ_i.thr_shift);
      threshold_lo_s7 <= scale_threshold(kernel_s6.lo, cfg_integ_i.thr_shift);
      eligible_s7 <= eligible_s6;
    end
  end

  // Restart the sum on the first cycle
  assign base_re_s7 = integ_lane_first_s7_i ? ACC_W'(0) : accum_q.re;
  assign base_im_s7 = integ_lane_first_s7_i ? ACC_W'(0) : accum_q.im;

  // Compare the new sum without waiting for it, one carry chain each
  assign above_hi_diff_s7 = CMP_W'(base_re_s7) + CMP_W'(product_re_s7) - CMP_W'(threshold_hi_s7);
  assign below_lo_diff_s7 = CMP_W'(base_re_s7) + CMP_W'(product_re_s7) + CMP_W'(~threshold_lo_s7);
  assign above_hi_s7 = !above_hi_diff_s7[CMP_W-1];
  assign below_lo_s7 = below_lo_diff_s7[CMP_W-1];

  // Decide this cycle or at the window end
  assign lane_active_s7 = integ_lane_valid_s7_i && integ_lane_enable_s7_i
      && (integ_lane_first_s7_i || !decided_q);
  assign early_hit_s7 = eligible_s7 && (above_hi_s7 || below_lo_s7);
  assign result_fire_s7 = lane_active_s7 && (early_hit_s7 || integ_lane_last_s7_i);

  // Stage 8 accumulator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accum_q <= '0;
    end else if (lane_active_s7) begin
      accum_q.re <= base_re_s7 + ACC_W'(product_re_s7);
      accum_q.im <= base_im_s7 + ACC_W'(product_im_s7);
    end
  end

  // Hold off the rest of the window after an early decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q <= 1'b0;
    end else if (integ_lane_valid_s7_i) begin
      decided_q <= (lane_active_s7 && early_hit_s7) || (decided_q && !integ_lane_first_s7_i);
    end
  end

  // Stage 8 result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_integ_valid_s8_o <= 1'b0;
    end else begin
      lane_integ_valid_s8_o <= result_fire_s7;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_integ_early_s8_o <= 1'b0;
      lane_integ_state_s8_o <= 1'b0;
    end else if (result_fire_s7) begin
      lane_integ_early_s8_o <= early_hit_s7;
      lane_integ_state_s8_o <= early_hit_s7 && above_hi_s7;
    end
  end

  assign lane_integ_sum_s8_o = accum_q;

endmodule
