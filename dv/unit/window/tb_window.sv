// Window queue flush testbench

module tb_window;
  import eqr_pkg::*;

  localparam int CAUSE_COLLISION = 1;
  localparam int CAUSE_ABORTED = 2;
  localparam int CAUSE_TIMEBASE = 4;
  localparam int CASE_CYCLES = 300;
  localparam int NEVER = 1 << 30;

  // The counter adds a COLLISION window in the cycle after it leaves the queue. The front
  // registers the queue's pulse once on its way to the counter, so the pulse is due in the leave
  // cycle. The top-level scenario collision_jump_leave checks the counter's own cycle.
  localparam int COLLISION_AHEAD = 1;

  typedef struct {
    int at;
    int trigger;
    int offset;
    int length;
    int shot;
  } arm_t;

  typedef enum {
    ALONE,
    BEHIND,
    BEHIND_KEPT,
    INSIDE,
    RUN
  } layout_t;

  typedef struct {
    int cycle;
    int shot;
    int cause;
  } event_t;

  typedef struct {
    int shot;
    int leave;
    int last;
    bit collision;
  } life_t;

  logic clk;
  logic rst_n = 1'b0;
  logic [DELAY_W-1:0] delay_cycles = '0;
  logic [1:0] delay_samples = '0;
  win_desc_t win = '0;
  logic win_valid = 1'b0;
  logic win_ready;
  logic left_valid = 1'b0;
  logic [SHOT_W-1:0] left_shot = '0;
  logic flush = 1'b0;
  logic [TS_W-1:0] ts_s1 = '0;
  logic jump_s1 = 1'b0;
  logic jump_s2 = 1'b0;
  acq_ctrl_t ctrl_s1;
  cap_group_t cap_lo_s1;
  cap_group_t cap_hi_s1;
  null_evt_t null_event;
  logic collision;
  logic busy;

  eqr_acq_window u_window (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg_delay_cycles_i       (delay_cycles),
      .cfg_delay_samples_i      (delay_samples),
      .seq_acq_win_i            (win),
      .seq_acq_win_valid_i      (win_valid),
      .acq_seq_win_ready_o      (win_ready),
      .seq_acq_trig_left_valid_i(left_valid),
      .seq_acq_trig_left_shot_i (left_shot),
      .seq_acq_flush_i          (flush),
      .live_s1_i                (1'b1),
      .ts_s1_i                  (ts_s1),
      .tb_jump_s1_i             (jump_s1),
      .tb_jump_s2_i             (jump_s2),
      .win_ctrl_s1_o            (ctrl_s1),
      .win_cap_lo_s1_o          (cap_lo_s1),
      .win_cap_hi_s1_o          (cap_hi_s1),
      .acq_null_o               (null_event),
      .win_collision_o          (collision),
      .win_busy_o               (busy)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Case plan and what it produced
  arm_t arms[$];
  int left_at[$];
  int left_shots[$];
  int flush_at[$];
  int jump_at[$];
  event_t nulls[$];
  event_t opens[$];
  life_t lives[$];
  bit collision_log[1:CASE_CYCLES];
  bit busy_log[1:CASE_CYCLES];
  int checks = 0;
  int failures = 0;
  int case_start_failures = 0;
  string case_name;

  function automatic bit listed(int list[$], int value);
    foreach (list[i]) if (list[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  task automatic fail(string what);
    failures++;
    $display("window-test: FAIL %s: %s", case_name, what);
  endtask

  task automatic begin_case(string name, int cycles, int samples);
    case_name = name;
    case_start_failures = failures;
    $display("window-test: running %s", name);
    arms.delete();
    left_at.delete();
    left_shots.delete();
    flush_at.delete();
    jump_at.delete();
    nulls.delete();
    opens.delete();
    lives.delete();
    delay_cycles  = DELAY_W'(cycles);
    delay_samples = 2'(samples);
  endtask

  // Drive the plan, with the stage-1 timestamp equal to the cycle number
  task automatic run_case();
    rst_n     = 1'b0;
    win_valid = 1'b0;
    flush     = 1'b0;
    jump_s1   = 1'b0;
    jump_s2   = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 1; cycle <= CASE_CYCLES; cycle++) begin
      ts_s1 = TS_W'(cycle);
      win_valid = 1'b0;
      foreach (arms[i]) begin
        if (arms[i].at == cycle) begin
          win_valid     = 1'b1;
          win           = '0;
          win.time_ts   = TS_W'(arms[i].trigger);
          win.offset    = 2'(arms[i].offset);
          win.length    = LEN_W'(arms[i].length);
          win.tag.shot  = SHOT_W'(arms[i].shot);
          win.tag.tones = MAX_TONES'(1);
        end
      end
      left_valid = 1'b0;
      foreach (left_at[i]) begin
        if (left_at[i] == cycle) begin
          left_valid = 1'b1;
          left_shot  = SHOT_W'(left_shots[i]);
        end
      end
      flush   = listed(flush_at, cycle);
      jump_s2 = jump_s1;
      jump_s1 = listed(jump_at, cycle);

      // Log the outputs of this cycle
      #1;
      if (win_valid && !win_ready) fail($sformatf("arm in cycle %0d refused", cycle));
      if (null_event.valid) begin
        nulls.push_back('{cycle, int'(null_event.tag.shot), int'(null_event.cause)});
      end
      if (ctrl_s1.meta.valid && ctrl_s1.meta.first) begin
        opens.push_back('{cycle, int'(ctrl_s1.meta.tag.shot), 0});
      end
      if (cap_hi_s1.valid && cap_hi_s1.first) begin
        opens.push_back('{cycle, int'(cap_hi_s1.shot), 0});
      end
      collision_log[cycle] = collision;
      busy_log[cycle] = busy;
      @(posedge clk);
      #1;
    end
  endtask

  function automatic int arm_index(int shot);
    foreach (arms[i]) if (arms[i].shot == shot) return i;
    return -1;
  endfunction

  // Stage-1 cycle of the last sample of an armed window
  function automatic int last_cycle(int shot);
    arm_t arm = arms[arm_index(shot)];
    int   first = 4 * (arm.trigger + int'(delay_cycles)) + arm.offset + int'(delay_samples);
    return (first + 4 * arm.length - 1) / 4;
  endfunction

  // A null window leaves the queue in the cycle before its null event
  task automatic expect_null(int shot, int cause, int cycle);
    int found = -1;
    checks++;
    lives.push_back('{shot, cycle - 1, -1, cause == CAUSE_COLLISION});
    foreach (nulls[i]) begin
      if (nulls[i].shot == shot) begin
        if (found >= 0) fail($sformatf("shot %0d retired twice", shot));
        found = i;
      end
    end
    if (found < 0) begin
      fail($sformatf("shot %0d never retired", shot));
    end else if (nulls[found].cause != cause) begin
      fail($sformatf(
           "shot %0d retired with cause %03b, expected %03b", shot, nulls[found].cause, cause));
    end else if (nulls[found].cycle != cycle) begin
      fail($sformatf(
           "shot %0d null event in cycle %0d, expected %0d", shot, nulls[found].cycle, cycle));
    end
  endtask

  // Accept either of two null event cycles, and take the lifetime from the one seen
  task automatic expect_null_either(int shot, int cause, int cycle, int other);
    int seen = cycle;
    foreach (nulls[i]) if (nulls[i].shot == shot && nulls[i].cycle == other) seen = other;
    expect_null(shot, cause, seen);
  endtask

  // A window that opens leaves the queue in its first stage-1 cycle
  task automatic expect_open(int shot, int cycle);
    int found = -1;
    checks++;
    lives.push_back('{shot, cycle, last_cycle(shot), 1'b0});
    foreach (opens[i]) if (opens[i].shot == shot) found = i;
    if (found < 0) fail($sformatf("shot %0d never opened", shot));
    else if (opens[found].cycle != cycle) begin
      fail($sformatf("shot %0d opened in cycle %0d, expected %0d", shot, opens[found].cycle, cycle
           ));
    end
    foreach (nulls[i]) begin
      if (nulls[i].shot == shot) fail($sformatf("shot %0d also retired as null", shot));
    end
  endtask

  // Sample numbers of an armed window's first and last samples
  function automatic int first_sample(int shot);
    arm_t arm = arms[arm_index(shot)];
    return 4 * (arm.trigger + int'(delay_cycles)) + arm.offset + int'(delay_samples);
  endfunction

  function automatic int last_sample(int shot);
    return first_sample(shot) + 4 * arms[arm_index(shot)].length - 1;
  endfunction

  // Work out the exit of every window of a case with one flush and one jump
  // A flush in cycle f stands for an abort or a stop that took effect in f - 1. It discards the
  // windows of MEASUREs up to f - 1 whose triggers have not left, and makes them null in f + 1. A
  // jump seen at stage 1 in cycle j was on the port in j - 1. It reaches the windows of MEASUREs
  // up to its discard cycle j + 1, and makes them null in j + 1. Each window keeps the cause it
  // gets first, a tie goes to TIMEBASE, and a window leaves at the head one per cycle.
  task automatic expect_order(int flush_cycle, int jump_cycle);
    int newest_last = -1;
    int ahead_leave = 0;
    foreach (arms[i]) begin
      int measure = arms[i].at;
      int shot = arms[i].shot;
      int discard_null = NEVER;
      int jump_null = NEVER;
      int null_cycle;
      int leave;
      int cause;
      bit kept = 1'b0;
      bit collided;

      // Judge the window at its MEASURE, against no end from the jump cycle on
      collided = measure < jump_cycle - 1 && newest_last >= 0 && first_sample(shot) <= newest_last;
      if (!collided) newest_last = last_sample(shot);

      // Find the cycle in which each input makes the window null
      foreach (left_at[k]) if (left_shots[k] == shot && left_at[k] < flush_cycle) kept = 1'b1;
      if (!kept && measure < flush_cycle) discard_null = flush_cycle + 1;
      if (measure <= jump_cycle + 1) jump_null = jump_cycle + 1;
      null_cycle = (discard_null < jump_null) ? discard_null : jump_null;
      if (null_cycle == NEVER) fail($sformatf("case plan leaves shot %0d real", shot));

      // Take the first cause and the first cycle at the head
      if (collided) cause = CAUSE_COLLISION;
      else if (jump_null <= discard_null) cause = CAUSE_TIMEBASE;
      else cause = CAUSE_ABORTED;
      leave = measure + 3;
      if (null_cycle > leave) leave = null_cycle;
      if (ahead_leave + 1 > leave) leave = ahead_leave + 1;
      ahead_leave = leave;

      expect_null(shot, cause, leave + 1);
    end
  endtask

  function automatic string stage_name(int age);
    if (age < 0) return "not yet armed";
    if (age == 0) return "in its push cycle";
    if (age == 1) return "in arm stage a";
    if (age == 2) return "in arm stage b";
    return $sformatf("queued %0d cycles after its push", age);
  endfunction

  function automatic string layout_name(layout_t layout);
    case (layout)
      BEHIND: return "W behind A";
      BEHIND_KEPT: return "W behind kept A";
      INSIDE: return "W inside A";
      RUN: return "run of four";
      default: return "W alone";
    endcase
  endfunction

  function automatic string order_name(int lag);
    if (lag < 0) return $sformatf("%0d before the jump", -lag);
    if (lag > 0) return $sformatf("%0d after the jump", lag);
    return "with the jump";
  endfunction

  function automatic int pulse_cycle(life_t life);
    return life.leave + 1 - COLLISION_AHEAD;
  endfunction

  // Check COLLISION and busy against the lifetimes of the case
  task automatic check_status();
    bit want_collision[1:CASE_CYCLES];
    bit want_busy[1:CASE_CYCLES];
    int extra = 0;
    int first_extra = 0;
    int wrong = 0;
    int first_wrong = 0;

    // Build the expected waveforms
    want_collision = '{default: 1'b0};
    want_busy = '{default: 1'b0};
    foreach (arms[i]) begin
      bit known = 1'b0;
      foreach (lives[j]) if (lives[j].shot == arms[i].shot) known = 1'b1;
      if (!known)
        fail($sformatf("shot %0d has no expected exit, so busy cannot be checked", arms[i].shot));
    end
    foreach (lives[i]) begin
      int armed = arms[arm_index(lives[i].shot)].at;
      for (int cycle = armed + 1; cycle <= lives[i].leave; cycle++) want_busy[cycle] = 1'b1;
      for (int cycle = lives[i].leave; cycle <= lives[i].last; cycle++) want_busy[cycle] = 1'b1;
      if (lives[i].collision) want_collision[pulse_cycle(lives[i])] = 1'b1;
    end

    // Compare one pulse per COLLISION window
    foreach (lives[i]) begin
      if (lives[i].collision) begin
        checks++;
        if (!collision_log[pulse_cycle(lives[i])]) begin
          fail($sformatf(
               "no COLLISION pulse for shot %0d in cycle %0d", lives[i].shot, pulse_cycle(lives[i])
               ));
        end
      end
    end

    // Compare the quiet cycles of COLLISION
    checks++;
    for (int cycle = 1; cycle <= CASE_CYCLES; cycle++) begin
      if (collision_log[cycle] && !want_collision[cycle]) begin
        if (extra == 0) first_extra = cycle;
        extra++;
      end
    end
    if (extra != 0) begin
      fail($sformatf(
           "%0d COLLISION pulses with no COLLISION window due, first in cycle %0d",
           extra,
           first_extra
           ));
    end

    // Compare busy in every cycle
    checks++;
    for (int cycle = 1; cycle <= CASE_CYCLES; cycle++) begin
      if (busy_log[cycle] != want_busy[cycle]) begin
        if (wrong == 0) first_wrong = cycle;
        wrong++;
      end
    end
    if (wrong != 0) begin
      fail($sformatf(
           "busy wrong in %0d cycles, first in cycle %0d (%0b, expected %0b)",
           wrong,
           first_wrong,
           busy_log[first_wrong],
           want_busy[first_wrong]
           ));
    end
  endtask

  task automatic end_case();
    check_status();
    if (failures == case_start_failures) $display("window-test: %s passed", case_name);
  endtask

  // Meet W with a flush and a jump in every order
  task automatic run_order_cases();
    // W meets a flush from 4 cycles before a jump to 3 cycles after it. It is armed in every cycle
    // from 5 cycles before the earlier input up to the last one in which a MEASURE can execute,
    // which is before a stop takes effect and no later than the discard cycle of a jump. W stands
    // alone, behind A, behind A whose trigger has left, or inside A, or ends a run of four whose
    // second window is inside the first. Every window starts long after the case, so it leaves as
    // null.
    for (int lag = -4; lag <= 3; lag++) begin
      int jump_cycle = 100;
      int flush_cycle = jump_cycle + lag;
      int latest = (flush_cycle - 1 < jump_cycle + 1) ? flush_cycle - 1 : jump_cycle + 1;
      int earliest = ((flush_cycle < jump_cycle) ? flush_cycle : jump_cycle) - 5;
      for (int measure = earliest; measure <= latest; measure++) begin
        for (int index = 0; index <= int'(RUN); index++) begin
          layout_t layout = layout_t'(index);
          string   layout_text = layout_name(layout);
          string   order_text = order_name(lag);
          string   at_flush = stage_name(flush_cycle - measure);
          string   at_jump = stage_name(jump_cycle - measure);
          begin_case($sformatf(
                     "%s, flush %s, W %s at the flush and %s at the jump",
                     layout_text,
                     order_text,
                     at_flush,
                     at_jump
                     ), 0, 0);

          // Arm the windows ahead of W
          case (layout)
            BEHIND, INSIDE: arms.push_back('{measure - 1, 2000, 0, 64, 1});
            BEHIND_KEPT: begin
              arms.push_back('{measure - 1, 2000, 0, 64, 1});
              left_at.push_back(measure);
              left_shots.push_back(1);
            end
            RUN: begin
              arms.push_back('{measure - 3, 2000, 0, 64, 1});
              arms.push_back('{measure - 2, 2032, 1, 32, 2});
              arms.push_back('{measure - 1, 2100, 0, 32, 3});
            end
            default: ;
          endcase

          // Arm W and apply the flush and the jump
          arms.push_back('{measure, (layout == INSIDE) ? 2040 : 2200, 2, 32, 4});
          flush_at.push_back(flush_cycle);
          jump_at.push_back(jump_cycle);
          run_case();
          expect_order(flush_cycle, jump_cycle);
          end_case();
        end
      end
    end
  endtask

  initial begin
    // A discard makes A ABORTED and C, judged COLLISION, null at once. Each leaves in its turn
    // from the cycle after the flush, and its null event follows a cycle later. W then opens on
    // its first sample, because neither null window sets an end.
    begin_case("A and COLLISION C queued at the flush", 0, 0);
    arms.push_back('{10, 2000, 0, 256, 1});
    arms.push_back('{11, 2128, 0, 32, 2});
    flush_at.push_back(14);
    arms.push_back('{40, 100, 0, 32, 3});
    run_case();
    expect_null(1, CAUSE_ABORTED, 16);
    expect_null(2, CAUSE_COLLISION, 17);
    expect_open(3, 100);
    end_case();

    begin_case("A in the second arm stage and C in the first at the flush", 0, 0);
    arms.push_back('{10, 2000, 0, 256, 1});
    arms.push_back('{11, 2128, 0, 32, 2});
    flush_at.push_back(12);
    arms.push_back('{40, 100, 0, 32, 3});
    run_case();
    expect_null(1, CAUSE_ABORTED, 14);
    expect_null(2, CAUSE_COLLISION, 15);
    expect_open(3, 100);
    end_case();

    begin_case("C in the second arm stage at the flush", 0, 0);
    arms.push_back('{10, 2000, 0, 256, 1});
    arms.push_back('{11, 2128, 0, 32, 2});
    flush_at.push_back(13);
    arms.push_back('{40, 100, 0, 32, 3});
    run_case();
    expect_null(1, CAUSE_ABORTED, 15);
    expect_null(2, CAUSE_COLLISION, 16);
    expect_open(3, 100);
    end_case();

    // A jump wins over the discard, and C keeps its cause. The jump seen at stage 1 in cycle 14
    // retires the queue in cycle 15, the cycle in which the flush would, so both leave as above.
    begin_case("jump and flush in one cycle", 0, 0);
    arms.push_back('{10, 2000, 0, 256, 1});
    arms.push_back('{11, 2128, 0, 32, 2});
    flush_at.push_back(14);
    jump_at.push_back(14);
    arms.push_back('{40, 100, 0, 32, 3});
    run_case();
    expect_null(1, CAUSE_TIMEBASE, 16);
    expect_null(2, CAUSE_COLLISION, 17);
    expect_open(3, 100);
    end_case();

    // C's trigger left before the flush, so C keeps its entry up to its first sample
    begin_case("COLLISION C whose trigger left before the flush", 0, 0);
    arms.push_back('{10, 60, 0, 32, 1});
    arms.push_back('{11, 70, 0, 32, 2});
    left_at.push_back(20);
    left_shots.push_back(2);
    flush_at.push_back(25);
    arms.push_back('{30, 100, 0, 32, 3});
    run_case();
    expect_null(1, CAUSE_ABORTED, 27);
    expect_null(2, CAUSE_COLLISION, 71);
    expect_open(3, 100);
    end_case();

    // H's trigger left and H opens later. C shares the ADC cycle of H's first sample, but the flush
    // has made it null, so it leaves as a null head in the cycle after H.
    begin_case("kept H and discarded COLLISION C in one ADC cycle", 20, 1);
    arms.push_back('{10, 100, 3, 32, 1});
    arms.push_back('{11, 101, 0, 32, 2});
    left_at.push_back(100);
    left_shots.push_back(1);
    flush_at.push_back(101);
    run_case();
    expect_open(1, 121);
    expect_null(2, CAUSE_COLLISION, 123);
    end_case();

    begin_case("COLLISION head due in the flush cycle", 0, 0);
    arms.push_back('{10, 40, 0, 32, 1});
    arms.push_back('{11, 50, 0, 32, 2});
    left_at.push_back(39);
    left_shots.push_back(1);
    flush_at.push_back(50);
    run_case();
    expect_open(1, 40);
    expect_null(2, CAUSE_COLLISION, 51);
    end_case();

    // The flush keeps H, so W inside H collides with it
    begin_case("window armed after a flush that keeps H collides with H", 0, 0);
    arms.push_back('{10, 100, 0, 32, 1});
    left_at.push_back(30);
    left_shots.push_back(1);
    flush_at.push_back(31);
    arms.push_back('{40, 110, 0, 32, 2});
    run_case();
    expect_open(1, 100);
    expect_null(2, CAUSE_COLLISION, 111);
    end_case();

    // C never leaves ahead of H, and its end never counts, so W right after H opens
    begin_case("discarded COLLISION C behind kept H, W back to back after H", 0, 0);
    arms.push_back('{10, 100, 0, 32, 1});
    arms.push_back('{11, 120, 0, 32, 2});
    left_at.push_back(98);
    left_shots.push_back(1);
    flush_at.push_back(99);
    arms.push_back('{105, 132, 0, 32, 3});
    run_case();
    expect_open(1, 100);
    expect_null(2, CAUSE_COLLISION, 102);
    expect_open(3, 132);
    end_case();

    // H's trigger has left, and C inside H is COLLISION at its MEASURE in cycle 105. A flush from
    // cycle 106 on discards C, which then leaves right after H as a null head. A flush in cycle 105
    // stands for an abort in cycle 104, after which no MEASURE can execute, so whether it discards
    // C is not fixed. C then leaves either after H or in its own F + 1.
    for (int lag = 0; lag <= 3; lag++) begin
      begin_case($sformatf("COLLISION C behind kept H, flush at its MEASURE + %0d", lag), 20, 0);
      arms.push_back('{10, 100, 0, 32, 1});
      left_at.push_back(99);
      left_shots.push_back(1);
      arms.push_back('{105, 125, 0, 32, 2});
      flush_at.push_back(105 + lag);
      run_case();
      expect_open(1, 120);
      if (lag == 0) expect_null_either(2, CAUSE_COLLISION, 122, 146);
      else expect_null(2, CAUSE_COLLISION, 122);
      end_case();
    end

    run_order_cases();

    $display("window-test: %0d checks, %0d failed", checks, failures);
    if (failures == 0) $display("window-test: PASSED");
    else $display("window-test: FAILED");
    $finish;
  end

endmodule
