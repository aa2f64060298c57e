// Tone demodulator

module eqr_demod
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Active calibration
    // Tones at or above NUM_TONES have no NCO, so their calibration is left unused
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_nco_t [MAX_TONES-1:0] cfg_nco_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // From the front
    // One copy of the lanes and of the product load flags per tone
    input logic       [     TS_W-1:0] acq_demod_ts_s1_i,
    input cs_lanes_t  [NUM_TONES-1:0] acq_demod_lanes_s4_i,
    input prod_load_t [NUM_TONES-1:0] acq_demod_load_s4_i,
    input acq_ctrl_t                  acq_demod_ctrl_s4_i,

    // One value per window cycle and tone at stage 6
    output wcyc_t                   demod_integ_wcyc_s6_o,
    output cplx_d_t [MAX_TONES-1:0] demod_integ_data_s6_o,
    output logic                    demod_busy_o
);

  // Register stage 5 control
  // The low lane mask is read from its replicated copies
  /* verilator lint_off UNUSEDSIGNAL */
  acq_ctrl_t demod_ctrl_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lanes_active_s4;
  logic demod_lanes_active_s5;

  assign lanes_active_s4 = |(acq_demod_ctrl_s4_i.lo_mask | acq_demod_ctrl_s4_i.hi_mask);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demod_ctrl_s5         <= '0;
      demod_lanes_active_s5 <= 1'b0;
    end else begin
      demod_ctrl_s5         <= acq_demod_ctrl_s4_i;
      demod_lanes_active_s5 <= lanes_active_s4;
    end
  end

  // Replicate the lane masks per tone and sum term
  // One copy per term drove close to 300 mask gates of the eight tones. The keep attribute stops
  // synthesis from merging the copies.
  logic [NUM_TONES-1:0][MIX_TERMS-1:0][LANES-1:0] demod_lo_mask_s5;
  logic [NUM_TONES-1:0][MIX_TERMS-1:0][LANES-1:0] demod_hi_mask_s5;

  for (genvar tone = 0; tone < NUM_TONES; tone++) begin : g_mask
    for (genvar term = 0; term < MIX_TERMS; term++) begin : g_term
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          demod_lo_mask_s5[tone][term] <= '0;
          demod_hi_mask_s5[tone][term] <= '0;
        end else begin
          demod_lo_mask_s5[tone][term] <= acq_demod_ctrl_s4_i.lo_mask;
          demod_hi_mask_s5[tone][term] <= acq_demod_ctrl_s4_i.hi_mask;
        end
      end
    end
  end

  // Merge carried flags
  logic demod_carry_valid_s6;
  sflags_t demod_carry_flags_s6;
  wcyc_t demod_wcyc_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demod_carry_valid_s6 <= 1'b0;
      demod_carry_flags_s6 <= '0;
      demod_wcyc_s6        <= '0;
    end else begin
      demod_carry_valid_s6 <= |demod_ctrl_s5.hi_mask;
      demod_carry_flags_s6 <= (|demod_ctrl_s5.hi_mask) ? demod_ctrl_s5.hi_flags : '0;
      demod_wcyc_s6.meta   <= demod_ctrl_s5.meta;
      demod_wcyc_s6.sflags <= demod_carry_flags_s6 | demod_ctrl_s5.lo_flags;
    end
  end

  // Replicate the tone enables
  // Shared output and carry enables would reach 320 and 624 register bits of the eight tones, so
  // each tone takes its own copies. The keep attribute stops synthesis from merging them.
  logic [NUM_TONES-1:0] demod_tone_valid_s5;
  logic [NUM_TONES-1:0] demod_tone_active_s5;
  logic [NUM_TONES-1:0] demod_tone_carry_valid_s6;
  logic [NUM_TONES-1:0] tone_carry_load;

  for (genvar tone = 0; tone < NUM_TONES; tone++) begin : g_enable
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        demod_tone_valid_s5[tone]       <= 1'b0;
        demod_tone_active_s5[tone]      <= 1'b0;
        demod_tone_carry_valid_s6[tone] <= 1'b0;
      end else begin
        demod_tone_valid_s5[tone]       <= acq_demod_ctrl_s4_i.meta.valid;
        demod_tone_active_s5[tone]      <= lanes_active_s4;
        demod_tone_carry_valid_s6[tone] <= |demod_hi_mask_s5[tone][0];
      end
    end

    assign tone_carry_load[tone] = demod_tone_active_s5[tone] | demod_tone_carry_valid_s6[tone];
  end

  // Demodulate each tone
  cplx_d_t [NUM_TONES-1:0] tone_demod_data_s6;

  for (genvar tone = 0; tone < NUM_TONES; tone++) begin : g_tone
    eqr_demod_tone u_tone (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .cfg_nco_i                 (cfg_nco_i[tone]),
        .acq_tone_ts_s1_i          (acq_demod_ts_s1_i),
        .acq_tone_lanes_s4_i       (acq_demod_lanes_s4_i[tone]),
        .acq_tone_load_s4_i        (acq_demod_load_s4_i[tone]),
        .demod_tone_lo_mask_s5_i   (demod_lo_mask_s5[tone]),
        .demod_tone_hi_mask_s5_i   (demod_hi_mask_s5[tone]),
        .demod_tone_valid_s5_i     (demod_tone_valid_s5[tone]),
        .demod_tone_carry_load_s5_i(tone_carry_load[tone]),
        .tone_demod_data_s6_o      (tone_demod_data_s6[tone])
    );
  end

  // Drive outputs
  for (genvar tone = 0; tone < MAX_TONES; tone++) begin : g_output
    if (tone < NUM_TONES) begin : g_active
      assign demod_integ_data_s6_o[tone] = tone_demod_data_s6[tone];
    end else begin : g_idle
      assign demod_integ_data_s6_o[tone] = '0;
    end
  end

  assign demod_integ_wcyc_s6_o = demod_wcyc_s6;
  assign demod_busy_o = demod_lanes_active_s5 | demod_ctrl_s5.meta.valid
                      | demod_carry_valid_s6 | demod_wcyc_s6.meta.valid;

endmodule
