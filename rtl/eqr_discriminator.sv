// Discriminator

module eqr_discriminator
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Active calibration
    input cfg_disc_t [MAX_TONES-1:0] cfg_disc_i,

    // From the integrator at stage 8
    input integ_res_t [MAX_TONES-1:0] integ_disc_res_s8_i,

    // Results at stage 12
    output result_t  [MAX_TONES-1:0] disc_result_s12_o,
    output logic                     disc_busy_o,
    output err_inc_t                 disc_err_o
);

  result_t [NUM_TONES-1:0] lane_result_s12;
  logic [NUM_TONES-1:0] lane_busy;
  logic unused_inputs;

  // Tone lanes
  for (genvar tone = 0; tone < NUM_TONES; tone++) begin : g_lane
    eqr_disc_lane u_lane (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .cfg_disc_i            (cfg_disc_i[tone]),
        .integ_lane_res_s8_i   (integ_disc_res_s8_i[tone]),
        .lane_disc_result_s12_o(lane_result_s12[tone]),
        .lane_disc_busy_o      (lane_busy[tone])
    );
  end

  // Results of built tones only
  always_comb begin
    disc_result_s12_o = '0;
    for (int tone = 0; tone < NUM_TONES; tone++) begin
      disc_result_s12_o[tone] = lane_result_s12[tone];
    end
  end

  // Count outliers and guard hits of this cycle
  always_comb begin
    disc_err_o = '0;
    for (int tone = 0; tone < NUM_TONES; tone++) begin
      disc_err_o.outlier = disc_err_o.outlier
          + ERR_INC_W'(lane_result_s12[tone].valid && lane_result_s12[tone].flags.outlier);
      disc_err_o.guard = disc_err_o.guard
          + ERR_INC_W'(lane_result_s12[tone].valid && lane_result_s12[tone].flags.guard);
    end
  end

  assign disc_busy_o   = |lane_busy;

  // Tones above the build are not used
  assign unused_inputs = ^{cfg_disc_i, integ_disc_res_s8_i};

endmodule
