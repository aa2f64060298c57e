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

  logic [NUM_TONES-1:0] lane_busy;
  logic unused_inputs;

  // Tone lanes
  for (genvar tone = 0; tone < NUM_TONES; tone++) begin : g_lane
    eqr_disc_lane u_lane (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .cfg_disc_i            (cfg_disc_i[tone]),
        .integ_lane_res_s8_i   (integ_disc_res_s8_i[tone]),
        .lane_disc_result_s12_o(disc_result_s12_o[tone]),
        .lane_disc_busy_o      (lane_busy[tone])
    );
  end

  // No results from tones above the build
  for (genvar tone = NUM_TONES; tone < MAX_TONES; tone++) begin : g_absent
    assign disc_result_s12_o[tone] = '0;
  end

  // Count outliers and guard hits of this cycle
  always_comb begin
    disc_err_o = '0;
    for (int tone = 0; tone < NUM_TONES; tone++) begin
      disc_err_o.outlier = disc_err_o.outlier
          + ERR_INC_W'(disc_result_s12_o[tone].valid && disc_result_s12_o[tone].flags.outlier);
      disc_err_o.guard = disc_err_o.guard
          + ERR_INC_W'(disc_result_s12_o[tone].valid && disc_result_s12_o[tone].flags.guard);
    end
  end

  assign disc_busy_o   = |lane_busy;

  // Tones above the build are not used
  assign unused_inputs = ^{cfg_disc_i, integ_disc_res_s8_i};

endmodule
