// Discriminator netlist testbench

`timescale 1ns / 1ps

module eqr_discriminator_netlist_tb;
  import eqr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int KNOWN_CYCLES = 32;
  localparam int CALIBRATIONS = 6;
  localparam int RESULTS_PER_CALIBRATION = 400;
  localparam int RUN_CYCLES = 1024;
  localparam int LATENCY = STAGE_RESULT - STAGE_INTEG;
  localparam int ALLOWANCE = 6;
  localparam longint Z_MAX = (64'sd1 <<< (Z_W - 1)) - 1;
  localparam longint UV_MAX = (64'sd1 <<< (UV_W - 1)) - 1;

  logic                        clk;
  logic                        rst_n;
  cfg_disc_t   [MAX_TONES-1:0] cfg;
  integ_res_t  [MAX_TONES-1:0] sums;
  result_t     [MAX_TONES-1:0] result;
  logic                        busy;
  err_inc_t                    errors;

  int                          failures;
  int                          checks;
  int                          stimulus_failures;
  int                          stimulus_checks;
  int unsigned                 random_state;

  // Inputs and expected outputs of one run, by cycle
  integ_res_t                  plan_sum          [RUN_CYCLES] [NUM_TONES];
  bit                          expect_valid      [RUN_CYCLES] [NUM_TONES];
  result_t                     expect_result     [RUN_CYCLES] [NUM_TONES];

  // Outcomes seen over the whole test
  int                          state_count       [         4];
  int                          guard_count;
  int                          outlier_count;
  int                          saturated_count;
  int                          early_count;
  int                          confidence_count  [         4];
  int                          band_count;

  // Margin of the last result that the model discriminated
  longint                      model_margin;

  eqr_discriminator u_discriminator (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_disc_i         (cfg),
      .integ_disc_res_s8_i(sums),
      .disc_result_s12_o  (result),
      .disc_busy_o        (busy),
      .disc_err_o         (errors)
  );

  initial begin
    clk = 1'b0;
    forever #6.25 clk = !clk;
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("netlist: eqr_discriminator FAIL at %0t: %s", $time, what);
    end
  endtask

  // Count a check of the stimulus apart from the design checks
  task automatic check_stimulus(input bit condition, input string what);
    stimulus_checks++;
    if (!condition) begin
      stimulus_failures++;
      $display("netlist: eqr_discriminator STIMULUS FAIL at %0t: %s", $time, what);
    end
  endtask

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  // Uniform in -limit .. limit
  function automatic longint random_signed(input longint limit);
    longint draw;
    draw = {next_random(), next_random()};
    if (draw < 0) draw = -draw;
    return (draw % (2 * limit + 1)) - limit;
  endfunction

  // Round half up of x / 2^shift, with an arithmetic shift
  function automatic logic signed [127:0] round_shift(input logic signed [127:0] value,
                                                      input int shift);
    logic signed [127:0] half;
    if (shift == 0) return value;
    half = 128'sd1 <<< (shift - 1);
    return (value + half) >>> shift;
  endfunction

  function automatic bit clips(input logic signed [127:0] value, input longint limit);
    return value > 128'(limit) || value < -128'(limit) - 1;
  endfunction

  function automatic longint saturate(input logic signed [127:0] value, input longint limit);
    if (value > 128'(limit)) return limit;
    if (value < -128'(limit) - 1) return -limit - 1;
    return longint'(value);
  endfunction

  function automatic longint magnitude(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic longint smaller(input longint first, input longint second);
    return (first < second) ? first : second;
  endfunction

  // Reference discrimination of one result, from the Discrimination section
  function automatic result_t discriminate(input integ_res_t sum_in, input cfg_disc_t lane_cfg);
    result_t             expected;
    flags_t              flags;
    cplx_acc_t           total;
    cplx_out_t           iq;
    logic signed [127:0] sum_re;
    logic signed [127:0] sum_im;
    longint              z_re;
    longint              z_im;
    longint              x;
    longint              y;
    longint              u;
    longint              v;
    longint              s01;
    longint              s02;
    longint              s12;
    longint              margin;
    logic        [127:0] radius;
    logic signed [127:0] scaled_re;
    logic signed [127:0] scaled_im;
    logic signed [127:0] rotated_u;
    logic signed [127:0] rotated_v;
    bit                  clipped;
    state_e              state;

    total = sum_in.sum;
    sum_re = 128'(total.re);
    sum_im = 128'(total.im);
    iq.re = OUT_W'(round_shift(sum_re, OUT_SHIFT));
    iq.im = OUT_W'(round_shift(sum_im, OUT_SHIFT));

    flags = '0;
    flags.overrange = sum_in.sflags.overrange;
    flags.gap = sum_in.sflags.gap;
    flags.timebase = sum_in.sflags.timebase;

    expected = '0;
    expected.valid = 1'b1;
    expected.shot = sum_in.shot;
    expected.index = sum_in.index;
    expected.iq = iq;

    // An early result keeps its decided state
    if (sum_in.early) begin
      flags.early = 1'b1;
      expected.state = state_e'(sum_in.early_state ? STATE_1 : STATE_0);
      expected.confidence = 2'd3;
      expected.flags = flags;
      return expected;
    end

    // Scale, centre and rotate
    scaled_re = round_shift(sum_re, int'(lane_cfg.shift));
    scaled_im = round_shift(sum_im, int'(lane_cfg.shift));
    clipped = clips(scaled_re, Z_MAX) || clips(scaled_im, Z_MAX);
    z_re = saturate(scaled_re, Z_MAX);
    z_im = saturate(scaled_im, Z_MAX);
    x = z_re - longint'(lane_cfg.centre_i);
    y = z_im - longint'(lane_cfg.centre_q);
    rotated_u =
        round_shift(128'(longint'(lane_cfg.rot_re) * x - longint'(lane_cfg.rot_im) * y), 14);
    rotated_v =
        round_shift(128'(longint'(lane_cfg.rot_re) * y + longint'(lane_cfg.rot_im) * x), 14);
    clipped = clipped || clips(rotated_u, UV_MAX) || clips(rotated_v, UV_MAX);
    u = saturate(rotated_u, UV_MAX);
    v = saturate(rotated_v, UV_MAX);

    // Boundaries
    s01 = longint'(round_shift(128'(longint'(lane_cfg.a01) * u + longint'(lane_cfg.b01) * v), 15)) +
        longint'(lane_cfg.e01);
    s02 = longint'(round_shift(128'(longint'(lane_cfg.a02) * u + longint'(lane_cfg.b02) * v), 15)) +
        longint'(lane_cfg.e02);
    s12 = longint'(round_shift(128'(longint'(lane_cfg.a12) * u + longint'(lane_cfg.b12) * v), 15)) +
        longint'(lane_cfg.e12);

    // State rows in order
    if (s01 < 0 && s02 < 0) begin
      state  = STATE_0;
      margin = smaller(magnitude(s01), magnitude(s02));
    end else if (s01 >= 0 && s12 < 0) begin
      state  = STATE_1;
      margin = smaller(magnitude(s01), magnitude(s12));
    end else if (s02 >= 0 && s12 >= 0) begin
      state  = STATE_LEAK;
      margin = smaller(magnitude(s02), magnitude(s12));
    end else begin
      state  = STATE_NONE;
      margin = 0;
    end

    flags.guard = (state == STATE_NONE) || (margin < longint'(lane_cfg.guard) + ALLOWANCE);
    radius = 128'(u * u) + 128'(v * v);
    flags.outlier = radius > 128'(lane_cfg.radius2);
    flags.saturated = clipped;
    if (flags.guard) expected.confidence = 2'd0;
    else if (margin >= longint'(lane_cfg.conf_hi)) expected.confidence = 2'd3;
    else if (margin >= longint'(lane_cfg.conf_lo)) expected.confidence = 2'd2;
    else expected.confidence = 2'd1;
    expected.state = state;
    expected.flags = flags;
    model_margin   = margin;

    return expected;
  endfunction

  // Calibrations: a plain three-state one, then random ones
  function automatic cfg_disc_t calibration(input int index);
    cfg_disc_t lane_cfg;
    if (index == 0) begin
      lane_cfg.shift = SHIFT_W'(20);
      lane_cfg.centre_i = '0;
      lane_cfg.centre_q = '0;
      lane_cfg.rot_re = 16'sd16384;
      lane_cfg.rot_im = 16'sd0;

      // Boundaries along 0, 120 and 240 degrees through the centre
      lane_cfg.a01 = 16'sd32767;
      lane_cfg.b01 = 16'sd0;
      lane_cfg.e01 = '0;
      lane_cfg.a02 = -16'sd16384;
      lane_cfg.b02 = 16'sd28378;
      lane_cfg.e02 = '0;
      lane_cfg.a12 = -16'sd16384;
      lane_cfg.b12 = -16'sd28378;
      lane_cfg.e12 = '0;
      lane_cfg.guard = MARGIN_W'(200);
      lane_cfg.conf_lo = MARGIN_W'(2000);
      lane_cfg.conf_hi = MARGIN_W'(20000);
      lane_cfg.radius2 = RADIUS_W'(64'd10_000_000_000);
    end else begin
      lane_cfg.shift = SHIFT_W'((index == 3) ? 0 : (index == 4) ? 63 : 14 + next_random() % 14);
      lane_cfg.centre_i = Z_W'(random_signed(20000));
      lane_cfg.centre_q = Z_W'(random_signed(20000));
      lane_cfg.rot_re = COEF_W'(next_random());
      lane_cfg.rot_im = COEF_W'(next_random());
      lane_cfg.a01 = COEF_W'(next_random());
      lane_cfg.b01 = COEF_W'(next_random());
      lane_cfg.e01 = UV_W'(random_signed(40000));
      lane_cfg.a02 = COEF_W'(next_random());
      lane_cfg.b02 = COEF_W'(next_random());
      lane_cfg.e02 = UV_W'(random_signed(40000));
      lane_cfg.a12 = COEF_W'(next_random());
      lane_cfg.b12 = COEF_W'(next_random());
      lane_cfg.e12 = UV_W'(random_signed(40000));
      lane_cfg.guard = MARGIN_W'(next_random() % 3000);
      lane_cfg.conf_lo = MARGIN_W'(next_random() % 20000);
      lane_cfg.conf_hi = MARGIN_W'(20000 + next_random() % 100000);
      lane_cfg.radius2 = RADIUS_W'({next_random(), next_random()} >> (24 + next_random() % 8));
      if (index == 5) lane_cfg.guard = {MARGIN_W{1'b1}};
    end
    return lane_cfg;
  endfunction

  // Integrated sum whose scaled value lands near the state points, or anywhere
  function automatic integ_res_t random_sum(input int shot, input cfg_disc_t lane_cfg);
    integ_res_t          sum_in;
    cplx_acc_t           total;
    logic signed [127:0] target;
    logic signed [127:0] limit;
    limit = (128'sd1 <<< (ACC_W - 1)) - 1;
    for (int part = 0; part < 2; part++) begin
      logic signed [127:0] value;
      if (next_random() % 4 == 0) begin
        value = 128'(random_signed(limit > 128'(64'h3FFF_FFFF_FFFF_FFFF) ? 64'h3FFF_FFFF_FFFF_FFFF :
                                   longint'(limit)));
      end else begin
        target = 128'(random_signed(40000));
        value = (target <<< lane_cfg.shift) +
            128'(random_signed(longint'(1) <<< (lane_cfg.shift % 40)));
      end
      if (value > limit) value = limit;
      if (value < -limit - 1) value = -limit - 1;
      if (part == 0) total.re = ACC_W'(value);
      else total.im = ACC_W'(value);
    end
    sum_in.valid = 1'b1;
    sum_in.early = next_random() % 6 == 0;
    sum_in.early_state = 1'(next_random());
    sum_in.index = KIDX_W'(next_random());
    sum_in.shot = SHOT_W'(shot);
    sum_in.sflags = (next_random() % 5 == 0) ? sflags_t'(next_random()) : '0;
    sum_in.sum = total;
    return sum_in;
  endfunction

  // Check every control output for unknown bits
  task automatic check_known(input string when);
    for (int tone = 0; tone < MAX_TONES; tone++) begin
      result_t lane;
      lane = result[tone];
      check(!$isunknown(lane.valid), $sformatf("disc_result_s12_o[%0d] valid unknown %s", tone, when
            ));
    end
    check(!$isunknown(busy), {"disc_busy_o unknown ", when});
    check(!$isunknown(errors), {"disc_err_o unknown ", when});
  endtask

  task automatic check_cycle(input int cycle);
    string    where;
    int       outliers;
    int       guards;
    err_inc_t others;
    where = $sformatf("in run cycle %0d", cycle);
    check_known(where);
    outliers = 0;
    guards   = 0;
    for (int tone = 0; tone < MAX_TONES; tone++) begin
      result_t lane;
      result_t expected;
      lane = result[tone];
      if (tone >= NUM_TONES) begin
        check(lane === '0, $sformatf("absent tone %0d drives %h %s", tone, lane, where));
      end else begin
        check(
            lane.valid === expect_valid[cycle][tone], $sformatf(
            "tone %0d valid %b, expected %b %s", tone, lane.valid, expect_valid[cycle][tone], where
            ));
        if (expect_valid[cycle][tone]) begin
          expected = expect_result[cycle][tone];
          outliers += int'(expected.flags.outlier);
          guards += int'(expected.flags.guard);
          check(lane === expected, $sformatf(
                "tone %0d result %h, expected %h (state %0d conf %0d flags %b, expected %0d %0d %b) %s",
                tone,
                lane,
                expected,
                lane.state,
                lane.confidence,
                lane.flags,
                expected.state,
                expected.confidence,
                expected.flags,
                where
                ));
        end
      end
    end

    // Error increments of this cycle's results
    check(int'(errors.outlier) == outliers && int'(errors.guard) == guards, $sformatf(
          "outlier %0d guard %0d counted, expected %0d %0d %s",
          errors.outlier,
          errors.guard,
          outliers,
          guards,
          where
          ));
    others = errors;
    others.outlier = '0;
    others.guard = '0;
    check(others === '0, $sformatf("disc_err_o %h counts another unit's event %s", errors, where));
  endtask

  // One calibration: results in bursts, back to back and with gaps
  task automatic run_calibration(input int index);
    cfg_disc_t lane_cfg;
    int        cycle;
    int        placed;
    lane_cfg = calibration(index);
    @(negedge clk);
    for (int tone = 0; tone < MAX_TONES; tone++) cfg[tone] = lane_cfg;
    repeat (4) @(negedge clk);

    for (int slot = 0; slot < RUN_CYCLES; slot++) begin
      for (int tone = 0; tone < NUM_TONES; tone++) begin
        plan_sum[slot][tone] = '0;
        expect_valid[slot][tone] = 1'b0;
      end
    end
    cycle  = 2;
    placed = 0;
    while (placed < RESULTS_PER_CALIBRATION && cycle < RUN_CYCLES - 16) begin
      for (int tone = 0; tone < NUM_TONES; tone++) begin
        if (next_random() % 8 != 0) begin
          integ_res_t sum_in;
          result_t    expected;
          bit         found;
          sum_in = random_sum(16'h5000 + 1000 * index + placed, lane_cfg);
          // Look for a margin within the rounding allowance above the guard
          found  = placed % 8 != 0;
          for (int attempt = 0; attempt < 200 && !found; attempt++) begin
            expected = discriminate(sum_in, lane_cfg);
            found = !sum_in.early && expected.state != STATE_NONE &&
                model_margin >= longint'(lane_cfg.guard) &&
                model_margin < longint'(lane_cfg.guard) + ALLOWANCE;
            if (found) band_count++;
            else sum_in = random_sum(16'h5000 + 1000 * index + placed, lane_cfg);
          end
          expected = discriminate(sum_in, lane_cfg);
          plan_sum[cycle][tone] = sum_in;
          expect_valid[cycle+LATENCY][tone] = 1'b1;
          expect_result[cycle+LATENCY][tone] = expected;
          placed++;

          // Count what came up
          if (expected.flags.early) begin
            early_count++;
          end else begin
            state_count[expected.state]++;
            confidence_count[expected.confidence]++;
            guard_count += int'(expected.flags.guard);
            outlier_count += int'(expected.flags.outlier);
            saturated_count += int'(expected.flags.saturated);
          end
        end
      end
      cycle += (next_random() % 3 == 0) ? 1 + next_random() % 4 : 1;
    end

    for (int slot = 0; slot < cycle + 2 * LATENCY; slot++) begin
      @(negedge clk);
      check_cycle(slot);
      for (int tone = 0; tone < MAX_TONES; tone++) begin
        sums[tone] = (tone < NUM_TONES) ? plan_sum[slot][tone] : '0;
      end
      if (slot > cycle + LATENCY + 2) check(busy === 1'b0, "disc_busy_o high with no result due");
    end
  endtask

  initial begin
    failures = 0;
    checks = 0;
    stimulus_failures = 0;
    stimulus_checks = 0;
    random_state = 32'h7A5C_0913;
    guard_count = 0;
    outlier_count = 0;
    saturated_count = 0;
    early_count = 0;
    band_count = 0;
    for (int index = 0; index < 4; index++) begin
      state_count[index] = 0;
      confidence_count[index] = 0;
    end

    // Hold reset with every input and register at X
    $display("netlist: eqr_discriminator reset from X, %0d tones", NUM_TONES);
    rst_n = 1'b0;
    cfg   = 'x;
    sums  = 'x;
    repeat (RESET_CYCLES) @(negedge clk);
    check_known("in reset");

    // Leave reset with no results coming
    rst_n = 1'b1;
    sums  = '0;
    for (int cycle = 0; cycle < KNOWN_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("in cycle %0d after reset", cycle));
      check(result[0].valid === 1'b0, $sformatf("result in cycle %0d after reset", cycle));
    end
    $display(
        "netlist: eqr_discriminator control outputs checked for %0d cycles after reset, %0d failures",
        KNOWN_CYCLES, failures);

    for (int index = 0; index < CALIBRATIONS; index++) begin
      $display("netlist: eqr_discriminator calibration %0d, %0d results", index,
               RESULTS_PER_CALIBRATION);
      run_calibration(index);
    end

    // Every state, confidence and flag came up
    $display(
        "netlist: eqr_discriminator states %0d %0d %0d %0d, %0d guard, %0d outlier, %0d saturated, %0d early",
        state_count[0], state_count[1], state_count[2], state_count[3], guard_count, outlier_count,
        saturated_count, early_count);
    for (int index = 0; index < 4; index++) begin
      check_stimulus(state_count[index] > 0, $sformatf("no result in state %0d", index));
      check_stimulus(confidence_count[index] > 0, $sformatf("no result with confidence %0d", index
                     ));
    end
    check_stimulus(guard_count > 0 && outlier_count > 0 && saturated_count > 0 && early_count > 0,
                   "a flag never came up");
    check_stimulus(band_count > 0, "no margin within the rounding allowance above the guard");
    $display("netlist: eqr_discriminator %0d margins within the rounding allowance above the guard",
             band_count);

    if (failures == 0 && stimulus_failures == 0) begin
      $display("netlist: eqr_discriminator PASSED, %0d design checks, %0d stimulus checks", checks,
               stimulus_checks);
    end else begin
      $display(
          "netlist: eqr_discriminator FAILED, %0d of %0d design checks, %0d of %0d stimulus checks",
          failures, checks, stimulus_failures, stimulus_checks);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #10ms;
    $display("netlist: eqr_discriminator FAILED, watchdog expired");
    $finish;
  end

endmodule
