// Phase-coherent NCO

module eqr_nco
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cfg_nco_t cfg_nco_i,

    // Only T mod 2^30 reaches the phase, so the upper timestamp bits are left unused
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [TS_W-1:0] acq_nco_ts_s1_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [LANES-1:0][NCO_W-1:0] nco_demod_cos_s4_o,
    output logic [LANES-1:0][NCO_W-1:0] nco_demod_sin_s4_o
);

  // The pipeline is five registers deep and its output must line up with stage 4,
  // so the phase is computed for the timestamp two cycles after acq_nco_ts_s1_i.
  localparam int DEPTH = 5;
  localparam int LOOKAHEAD = DEPTH - 3;

  localparam int TS_MOD_W = PHASE_W - 2;
  localparam int TS_SPLIT = 15;
  localparam int TS_HIGH_W = TS_MOD_W - TS_SPLIT;
  localparam int ADDR_W = 8;
  localparam int OFFSET_W = PHASE_W - 2 - ADDR_W;
  localparam int ANGLE_W = OFFSET_W + 17;
  localparam int ANGLE_SHIFT = 13;
  localparam int ERROR_W = 25;
  localparam int CORR_PROD_W = NCO_W + ERROR_W;
  localparam int CORR_SHIFT = 32;
  localparam int CORR_W = 9;
  localparam int SUM_W = NCO_W + 1;

  // 2 pi in Q3.13, so that the angle error comes out in units of 2^-32 radian
  localparam logic signed [ANGLE_W-1:0] TWO_PI = ANGLE_W'(51472);
  localparam logic signed [ANGLE_W-1:0] ANGLE_HALF = ANGLE_W'(1 << (ANGLE_SHIFT - 1));
  localparam logic signed [CORR_PROD_W-1:0] CORR_HALF = CORR_PROD_W'(64'd1 << (CORR_SHIFT - 1));
  localparam logic signed [SUM_W-1:0] PEAK = SUM_W'(32767);
  localparam logic signed [SUM_W-1:0] NEG_PEAK = -PEAK;

  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [NCO_W-1:0] nco_t;
  typedef logic signed [ERROR_W-1:0] error_t;
  typedef logic signed [CORR_W-1:0] corr_t;

  // Limit to +-32767
  function automatic nco_t limit(input logic signed [SUM_W-1:0] value);
    nco_t result;
    if (value > PEAK) begin
      result = PEAK[NCO_W-1:0];
    end else if (value < NEG_PEAK) begin
      result = NEG_PEAK[NCO_W-1:0];
    end else begin
      result = value[NCO_W-1:0];
    end
    return result;
  endfunction

  // Multiply F by T mod 2^30
  logic [TS_MOD_W-1:0] nco_prod_low_s0;
  logic [TS_SPLIT-1:0] nco_prod_high_s0;
  phase_t [LANES-1:0] nco_lane_term_s0;
  logic [TS_MOD_W-1:0] ts_low_product;
  logic [TS_SPLIT-1:0] ts_high_product;
  phase_t [LANES-1:0] lane_term;

  // Split T mod 2^30 so that each multiplier stays within 32x16
  assign ts_low_product  = cfg_nco_i.freq[TS_MOD_W-1:0] * TS_MOD_W'(acq_nco_ts_s1_i[TS_SPLIT-1:0]);
  assign ts_high_product = cfg_nco_i.freq[TS_SPLIT-1:0] * acq_nco_ts_s1_i[TS_MOD_W-1:TS_SPLIT];

  // Fold P, the lookahead and the lane index into one term per lane
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_term[lane] = cfg_nco_i.phase + cfg_nco_i.freq * phase_t'(LANES * LOOKAHEAD + lane);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_prod_low_s0  <= '0;
      nco_prod_high_s0 <= '0;
      nco_lane_term_s0 <= '0;
    end else begin
      nco_prod_low_s0  <= ts_low_product;
      nco_prod_high_s0 <= ts_high_product;
      nco_lane_term_s0 <= lane_term;
    end
  end

  // Add lane terms
  phase_t [LANES-1:0] nco_phase_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_phase_s1 <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        nco_phase_s1[lane] <= {nco_prod_low_s0, 2'b00}
                            + {nco_prod_high_s0, TS_HIGH_W'(0), 2'b00}
                            + nco_lane_term_s0[lane];
      end
    end
  end

  // Look up table and angle error
  logic [LANES-1:0][1:0] nco_quadrant_s2;
  nco_t [LANES-1:0] nco_sin_base_s2;
  nco_t [LANES-1:0] nco_cos_base_s2;
  error_t [LANES-1:0] nco_error_s2;
  nco_t [LANES-1:0] sin_table;
  nco_t [LANES-1:0] cos_table;
  error_t [LANES-1:0] angle_error;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_table
    logic [ADDR_W-1:0] address;
    logic signed [ANGLE_W-1:0] offset;
    logic signed [ANGLE_W-1:0] angle;

    assign address = nco_phase_s1[lane][PHASE_W-3-:ADDR_W];

    eqr_nco_table u_sin_table (
        .nco_table_addr_i (address),
        .table_nco_value_o(sin_table[lane])
    );

    eqr_nco_table u_cos_table (
        .nco_table_addr_i (~address),
        .table_nco_value_o(cos_table[lane])
    );

    // Invert bit 21 to subtract 2^21, giving the signed offset from the bin centre
    assign offset = ANGLE_W'($signed(
        {~nco_phase_s1[lane][OFFSET_W-1], nco_phase_s1[lane][OFFSET_W-2:0]}
    ));
    assign angle = offset * TWO_PI + ANGLE_HALF;
    assign angle_error[lane] = ERROR_W'(angle >>> ANGLE_SHIFT);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_quadrant_s2 <= '0;
      nco_sin_base_s2 <= '0;
      nco_cos_base_s2 <= '0;
      nco_error_s2    <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        nco_quadrant_s2[lane] <= nco_phase_s1[lane][PHASE_W-1-:2];
      end
      nco_sin_base_s2 <= sin_table;
      nco_cos_base_s2 <= cos_table;
      nco_error_s2    <= angle_error;
    end
  end

  // Form correction terms
  logic [LANES-1:0][1:0] nco_quadrant_s3;
  nco_t [LANES-1:0] nco_sin_base_s3;
  nco_t [LANES-1:0] nco_cos_base_s3;
  corr_t [LANES-1:0] nco_sin_corr_s3;
  corr_t [LANES-1:0] nco_cos_corr_s3;
  corr_t [LANES-1:0] sin_corr;
  corr_t [LANES-1:0] cos_corr;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_correction
    logic signed [CORR_PROD_W-1:0] sin_base;
    logic signed [CORR_PROD_W-1:0] cos_base;
    logic signed [CORR_PROD_W-1:0] error;
    logic signed [CORR_PROD_W-1:0] sin_product;
    logic signed [CORR_PROD_W-1:0] cos_product;

    assign sin_base = CORR_PROD_W'($signed(nco_sin_base_s2[lane]));
    assign cos_base = CORR_PROD_W'($signed(nco_cos_base_s2[lane]));
    assign error = CORR_PROD_W'(nco_error_s2[lane]);

    // Add the rounding constant inside the product tree to keep one carry chain
    assign sin_product = cos_base * error + CORR_HALF;
    assign cos_product = sin_base * error + CORR_HALF;
    assign sin_corr[lane] = CORR_W'(sin_product >>> CORR_SHIFT);
    assign cos_corr[lane] = CORR_W'(cos_product >>> CORR_SHIFT);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_quadrant_s3 <= '0;
      nco_sin_base_s3 <= '0;
      nco_cos_base_s3 <= '0;
      nco_sin_corr_s3 <= '0;
      nco_cos_corr_s3 <= '0;
    end else begin
      nco_quadrant_s3 <= nco_quadrant_s2;
      nco_sin_base_s3 <= nco_sin_base_s2;
      nco_cos_base_s3 <= nco_cos_base_s2;
      nco_sin_corr_s3 <= sin_corr;
      nco_cos_corr_s3 <= cos_corr;
    end
  end

  // Correct, limit and map quadrant
  nco_t [LANES-1:0] sin_value;
  nco_t [LANES-1:0] cos_value;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_quadrant
    logic signed [SUM_W-1:0] sin_base;
    logic signed [SUM_W-1:0] cos_base;
    logic signed [SUM_W-1:0] sin_corr_wide;
    logic signed [SUM_W-1:0] cos_corr_wide;
    nco_t sin_pos;
    nco_t sin_neg;
    nco_t cos_pos;
    nco_t cos_neg;

    assign sin_base = SUM_W'($signed(nco_sin_base_s3[lane]));
    assign cos_base = SUM_W'($signed(nco_cos_base_s3[lane]));
    assign sin_corr_wide = SUM_W'(nco_sin_corr_s3[lane]);
    assign cos_corr_wide = SUM_W'(nco_cos_corr_s3[lane]);

    // Form both signs before the limit, which is symmetric
    assign sin_pos = limit(sin_base + sin_corr_wide);
    assign sin_neg = limit(-sin_base - sin_corr_wide);
    assign cos_pos = limit(cos_base - cos_corr_wide);
    assign cos_neg = limit(cos_corr_wide - cos_base);

    always_comb begin
      unique case (nco_quadrant_s3[lane])
        2'd0: begin
          sin_value[lane] = sin_pos;
          cos_value[lane] = cos_pos;
        end
        2'd1: begin
          sin_value[lane] = cos_pos;
          cos_value[lane] = sin_neg;
        end
        2'd2: begin
          sin_value[lane] = sin_neg;
          cos_value[lane] = cos_neg;
        end
        2'd3: begin
          sin_value[lane] = cos_neg;
          cos_value[lane] = sin_pos;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_demod_sin_s4_o <= '0;
      nco_demod_cos_s4_o <= '0;
    end else begin
      nco_demod_sin_s4_o <= sin_value;
      nco_demod_cos_s4_o <= cos_value;
    end
  end

endmodule
