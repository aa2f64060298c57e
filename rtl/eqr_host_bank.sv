// Shadow and active calibration bank

module eqr_host_bank
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shadow writes
    input logic                  apb_bank_write_valid_i,
    input logic [APB_ADDR_W-1:0] apb_write_addr_i,
    input logic [APB_DATA_W-1:0] apb_write_data_i,

    // Shadow reads
    input  logic [APB_ADDR_W-1:0] host_bank_read_addr_i,
    output logic [APB_DATA_W-1:0] bank_apb_rdata_o,
    output logic                  bank_apb_error_o,

    // Swap
    input logic host_bank_swap_i,

    // Active bank
    output cfg_front_t                 cfg_front_o,
    output cfg_nco_t   [MAX_TONES-1:0] cfg_nco_o,
    output cfg_integ_t [MAX_TONES-1:0] cfg_integ_o,
    output cfg_disc_t  [MAX_TONES-1:0] cfg_disc_o
);

  localparam int WORD_LSB = 2;
  localparam int FRONT_WORD_W = 2;
  localparam int TONE_WORD_W = 5;
  localparam int TONE_LSB = 7;
  localparam int TONE_REGION_BIT = 10;
  localparam int TONE_WORDS = 18;
  localparam int HALF_W = 16;

  // Front words
  localparam logic [FRONT_WORD_W-1:0] WORD_DC = 2'd0;
  localparam logic [FRONT_WORD_W-1:0] WORD_IQ_M0 = 2'd1;
  localparam logic [FRONT_WORD_W-1:0] WORD_IQ_M1 = 2'd2;
  localparam logic [FRONT_WORD_W-1:0] WORD_DELAY = 2'd3;

  // Tone words
  localparam logic [TONE_WORD_W-1:0] WORD_NCO_FREQ = 5'd0;
  localparam logic [TONE_WORD_W-1:0] WORD_NCO_PHASE = 5'd1;
  localparam logic [TONE_WORD_W-1:0] WORD_INTEG = 5'd2;
  localparam logic [TONE_WORD_W-1:0] WORD_DISC_SHIFT = 5'd3;
  localparam logic [TONE_WORD_W-1:0] WORD_CENTRE_I = 5'd4;
  localparam logic [TONE_WORD_W-1:0] WORD_CENTRE_Q = 5'd5;
  localparam logic [TONE_WORD_W-1:0] WORD_ROT = 5'd6;
  localparam logic [TONE_WORD_W-1:0] WORD_B01 = 5'd7;
  localparam logic [TONE_WORD_W-1:0] WORD_E01 = 5'd8;
  localparam logic [TONE_WORD_W-1:0] WORD_B02 = 5'd9;
  localparam logic [TONE_WORD_W-1:0] WORD_E02 = 5'd10;
  localparam logic [TONE_WORD_W-1:0] WORD_B12 = 5'd11;
  localparam logic [TONE_WORD_W-1:0] WORD_E12 = 5'd12;
  localparam logic [TONE_WORD_W-1:0] WORD_GUARD = 5'd13;
  localparam logic [TONE_WORD_W-1:0] WORD_CONF_LO = 5'd14;
  localparam logic [TONE_WORD_W-1:0] WORD_CONF_HI = 5'd15;
  localparam logic [TONE_WORD_W-1:0] WORD_RADIUS2_LO = 5'd16;
  localparam logic [TONE_WORD_W-1:0] WORD_RADIUS2_HI = 5'd17;

  localparam int RADIUS_HI_W = RADIUS_W - APB_DATA_W;
  localparam int INTEG_SHIFT_LSB = 10;
  localparam int INTEG_EARLY_BIT = 16;

  cfg_front_t                                    front_shadow_q;
  logic       [   MAX_TONES-1:0][APB_DATA_W-1:0] tone_rdata;
  logic       [  APB_DATA_W-1:0]                 front_rdata;
  logic                                          front_write;
  logic       [FRONT_WORD_W-1:0]                 write_front_word;
  logic       [ TONE_WORD_W-1:0]                 write_tone_word;
  logic       [      TONE_W-1:0]                 write_tone;
  logic       [FRONT_WORD_W-1:0]                 read_front_word;
  logic       [ TONE_WORD_W-1:0]                 read_tone_word;
  logic       [      TONE_W-1:0]                 read_tone;

  // Split addresses
  assign write_front_word = apb_write_addr_i[WORD_LSB+:FRONT_WORD_W];
  assign write_tone_word = apb_write_addr_i[WORD_LSB+:TONE_WORD_W];
  assign write_tone = apb_write_addr_i[TONE_LSB+:TONE_W];
  assign front_write = apb_bank_write_valid_i && !apb_write_addr_i[TONE_REGION_BIT];

  assign read_front_word = host_bank_read_addr_i[WORD_LSB+:FRONT_WORD_W];
  assign read_tone_word = host_bank_read_addr_i[WORD_LSB+:TONE_WORD_W];
  assign read_tone = host_bank_read_addr_i[TONE_LSB+:TONE_W];

  // Front shadow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_shadow_q <= '0;
    end else if (front_write) begin
      unique case (write_front_word)
        WORD_DC: begin
          front_shadow_q.dc_i <= $signed(apb_write_data_i[0+:ADC_W]);
          front_shadow_q.dc_q <= $signed(apb_write_data_i[HALF_W+:ADC_W]);
        end
        WORD_IQ_M0: begin
          front_shadow_q.m00 <= $signed(apb_write_data_i[0+:COEF_W]);
          front_shadow_q.m01 <= $signed(apb_write_data_i[HALF_W+:COEF_W]);
        end
        WORD_IQ_M1: begin
          front_shadow_q.m10 <= $signed(apb_write_data_i[0+:COEF_W]);
          front_shadow_q.m11 <= $signed(apb_write_data_i[HALF_W+:COEF_W]);
        end
        WORD_DELAY: begin
          front_shadow_q.delay_cycles  <= apb_write_data_i[0+:DELAY_W];
          front_shadow_q.delay_samples <= apb_write_data_i[DELAY_W+:2];
        end
      endcase
    end
  end

  // Front active
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_front_o <= '0;
    end else if (host_bank_swap_i) begin
      cfg_front_o <= front_shadow_q;
    end
  end

  // Read front
  always_comb begin
    front_rdata = '0;
    unique case (read_front_word)
      WORD_DC: begin
        front_rdata[0+:ADC_W] = $unsigned(front_shadow_q.dc_i);
        front_rdata[HALF_W+:ADC_W] = $unsigned(front_shadow_q.dc_q);
      end
      WORD_IQ_M0: front_rdata = {front_shadow_q.m01, front_shadow_q.m00};
      WORD_IQ_M1: front_rdata = {front_shadow_q.m11, front_shadow_q.m10};
      WORD_DELAY: begin
        front_rdata[0+:DELAY_W] = front_shadow_q.delay_cycles;
        front_rdata[DELAY_W+:2] = front_shadow_q.delay_samples;
      end
    endcase
  end

  // Per-tone banks
  for (genvar tone = 0; tone < MAX_TONES; tone++) begin : g_tone
    if (tone < NUM_TONES) begin : g_present
      localparam logic [TONE_W-1:0] TONE_INDEX = TONE_W'(tone);

      cfg_nco_t                    nco_shadow_q;
      cfg_integ_t                  integ_shadow_q;
      cfg_disc_t                   disc_shadow_q;
      cfg_nco_t                    nco_active_q;
      cfg_integ_t                  integ_active_q;
      cfg_disc_t                   disc_active_q;
      logic                        tone_write;
      logic       [APB_DATA_W-1:0] word_rdata;

      assign tone_write = apb_bank_write_valid_i && apb_write_addr_i[TONE_REGION_BIT] &&
          (write_tone == TONE_INDEX);

      // Tone shadow
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nco_shadow_q   <= '0;
          integ_shadow_q <= '0;
          disc_shadow_q  <= '0;
        end else if (tone_write) begin
          case (write_tone_word)
            WORD_NCO_FREQ:   nco_shadow_q.freq <= apb_write_data_i;
            WORD_NCO_PHASE:  nco_shadow_q.phase <= apb_write_data_i;
            WORD_INTEG: begin
              integ_shadow_q.min_length <= apb_write_data_i[0+:LEN_W];
              integ_shadow_q.thr_shift  <= apb_write_data_i[INTEG_SHIFT_LSB+:SHIFT_W];
              integ_shadow_q.early_en   <= apb_write_data_i[INTEG_EARLY_BIT];
            end
            WORD_DISC_SHIFT: disc_shadow_q.shift <= apb_write_data_i[0+:SHIFT_W];
            WORD_CENTRE_I:   disc_shadow_q.centre_i <= $signed(apb_write_data_i[0+:Z_W]);
            WORD_CENTRE_Q:   disc_shadow_q.centre_q <= $signed(apb_write_data_i[0+:Z_W]);
            WORD_ROT: begin
              disc_shadow_q.rot_re <= $signed(apb_write_data_i[0+:COEF_W]);
              disc_shadow_q.rot_im <= $signed(apb_write_data_i[HALF_W+:COEF_W]);
            end
            WORD_B01: begin
              disc_shadow_q.a01 <= $signed(apb_write_data_i[0+:COEF_W]);
              disc_shadow_q.b01 <= $signed(apb_write_data_i[HALF_W+:COEF_W]);
            end
            WORD_E01:        disc_shadow_q.e01 <= $signed(apb_write_data_i[0+:UV_W]);
            WORD_B02: begin
              disc_shadow_q.a02 <= $signed(apb_write_data_i[0+:COEF_W]);
              disc_shadow_q.b02 <= $signed(apb_write_data_i[HALF_W+:COEF_W]);
            end
            WORD_E02:        disc_shadow_q.e02 <= $signed(apb_write_data_i[0+:UV_W]);
            WORD_B12: begin
              disc_shadow_q.a12 <= $signed(apb_write_data_i[0+:COEF_W]);
              disc_shadow_q.b12 <= $signed(apb_write_data_i[HALF_W+:COEF_W]);
            end
            WORD_E12:        disc_shadow_q.e12 <= $signed(apb_write_data_i[0+:UV_W]);
            WORD_GUARD:      disc_shadow_q.guard <= apb_write_data_i[0+:MARGIN_W];
            WORD_CONF_LO:    disc_shadow_q.conf_lo <= apb_write_data_i[0+:MARGIN_W];
            WORD_CONF_HI:    disc_shadow_q.conf_hi <= apb_write_data_i[0+:MARGIN_W];
            WORD_RADIUS2_LO: disc_shadow_q.radius2[0+:APB_DATA_W] <= apb_write_data_i;
            WORD_RADIUS2_HI: begin
              disc_shadow_q.radius2[APB_DATA_W+:RADIUS_HI_W] <= apb_write_data_i[0+:RADIUS_HI_W];
            end
            default:         ;
          endcase
        end
      end

      // Tone active
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nco_active_q   <= '0;
          integ_active_q <= '0;
          disc_active_q  <= '0;
        end else if (host_bank_swap_i) begin
          nco_active_q   <= nco_shadow_q;
          integ_active_q <= integ_shadow_q;
          disc_active_q  <= disc_shadow_q;
        end
      end

      assign cfg_nco_o[tone]   = nco_active_q;
      assign cfg_integ_o[tone] = integ_active_q;
      assign cfg_disc_o[tone]  = disc_active_q;

      // Read tone word
      always_comb begin
        word_rdata = '0;
        case (read_tone_word)
          WORD_NCO_FREQ:   word_rdata = nco_shadow_q.freq;
          WORD_NCO_PHASE:  word_rdata = nco_shadow_q.phase;
          WORD_INTEG: begin
            word_rdata[0+:LEN_W] = integ_shadow_q.min_length;
            word_rdata[INTEG_SHIFT_LSB+:SHIFT_W] = integ_shadow_q.thr_shift;
            word_rdata[INTEG_EARLY_BIT] = integ_shadow_q.early_en;
          end
          WORD_DISC_SHIFT: word_rdata[0+:SHIFT_W] = disc_shadow_q.shift;
          WORD_CENTRE_I:   word_rdata[0+:Z_W] = $unsigned(disc_shadow_q.centre_i);
          WORD_CENTRE_Q:   word_rdata[0+:Z_W] = $unsigned(disc_shadow_q.centre_q);
          WORD_ROT:        word_rdata = {disc_shadow_q.rot_im, disc_shadow_q.rot_re};
          WORD_B01:        word_rdata = {disc_shadow_q.b01, disc_shadow_q.a01};
          WORD_E01:        word_rdata[0+:UV_W] = $unsigned(disc_shadow_q.e01);
          WORD_B02:        word_rdata = {disc_shadow_q.b02, disc_shadow_q.a02};
          WORD_E02:        word_rdata[0+:UV_W] = $unsigned(disc_shadow_q.e02);
          WORD_B12:        word_rdata = {disc_shadow_q.b12, disc_shadow_q.a12};
          WORD_E12:        word_rdata[0+:UV_W] = $unsigned(disc_shadow_q.e12);
          WORD_GUARD:      word_rdata[0+:MARGIN_W] = disc_shadow_q.guard;
          WORD_CONF_LO:    word_rdata[0+:MARGIN_W] = disc_shadow_q.conf_lo;
          WORD_CONF_HI:    word_rdata[0+:MARGIN_W] = disc_shadow_q.conf_hi;
          WORD_RADIUS2_LO: word_rdata = disc_shadow_q.radius2[0+:APB_DATA_W];
          WORD_RADIUS2_HI: begin
            word_rdata[0+:RADIUS_HI_W] = disc_shadow_q.radius2[APB_DATA_W+:RADIUS_HI_W];
          end
          default:         ;
        endcase
      end

      assign tone_rdata[tone] = word_rdata;
    end else begin : g_absent
      assign cfg_nco_o[tone]   = '0;
      assign cfg_integ_o[tone] = '0;
      assign cfg_disc_o[tone]  = '0;
      assign tone_rdata[tone]  = '0;
    end
  end

  // Select read data
  assign bank_apb_rdata_o = host_bank_read_addr_i[TONE_REGION_BIT] ?
      tone_rdata[read_tone] : front_rdata;

  // Flag unmapped tone words
  assign bank_apb_error_o = (int'(read_tone) >= NUM_TONES) || (int'(read_tone_word) >= TONE_WORDS);

endmodule
