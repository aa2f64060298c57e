/* Eder-QRS queue release and abort address scenarios */
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "eqr_scn_lib.h"

#define SETTLED_LENGTH 32
#define SHOT_RECORDS 8
#define FILLER_REG 7
#define JUMP_TARGET 0x00100000u

static int scenario_tones;

/* Load the calibration and only the kernel entries a 32-cycle window uses */
static void load_calibration(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, SETTLED_LENGTH, 0, 0, 1, 0};
  default_stim(tones, SETTLED_LENGTH);
  stim.delay_samples = 0;
  stim.p_decay = 0.0;
  derive_calibration(&shape);
  note("loading calibration and kernels");
  write_front();
  for (int tone = 0; tone < tones; tone++) {
    write_tone_registers(tone);
    for (int index = 0; index < SETTLED_LENGTH; index++)
      write_word(EQR_KERNEL(tone, index), kernel_word(&cal[tone], index));
  }
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  idle(8);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
  scenario_tones = tones;
}

static void start_program(unsigned pc) {
  write_reg(EQR_START_PC, pc);
  write_reg(EQR_CTRL, EQR_CTRL_START);
}

static void expect_counter(int index, uint32_t value) { expect_reg(EQR_ERR(index), value, 0xFFFFFFFFu); }

static void expect_abort(uint32_t cause, unsigned pc) {
  expect_reg(EQR_STATUS, EQR_STATE_ABORTED | cause << EQR_STATUS_CAUSE_SHIFT | pc << EQR_STATUS_PC_SHIFT,
             EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT |
                 EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
}

static uint64_t ins_send_state(int state) {
  return EQR_F_OP(EQR_OP_SEND) | EQR_F_SEND_IMMEDIATE(1) | EQR_F_SEND_STATE(state);
}

static int64_t trigger_time(int channel, int waveform) {
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *entry = seen_trigger_at(index);
    if (entry->channel == channel && entry->waveform == waveform) return entry->ts;
  }
  return -1;
}

static int64_t readout_time(int occurrence) {
  int seen = 0;
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *entry = seen_trigger_at(index);
    if (entry->channel != READOUT_CHANNEL) continue;
    if (seen++ == occurrence) return entry->ts;
  }
  return -1;
}

static void check_null_shot(unsigned shot, unsigned cause) {
  const struct seen_record *list[SHOT_RECORDS];
  int count = records_of_shot(shot, list, SHOT_RECORDS);
  checkf(count == scenario_tones, "shot %u has %d records, expected %d", shot, count, scenario_tones);
  for (int index = 0; index < count && index < SHOT_RECORDS; index++) {
    uint64_t beat0 = list[index]->beat0;
    checkf(REC_STATE(beat0) == STATE_NONE && REC_FLAGS(beat0) == cause && list[index]->beat1 == 0,
           "shot %u tone %d is a null record with flags 0x%03x (flags 0x%03x)", shot, REC_TONE(beat0), cause,
           REC_FLAGS(beat0));
  }
}

/* Trigger queue: sixteen triggers 3 cycles apart, then a TRIG or MEASURE that finds the queue full */
#define QUEUE_DEPTH 16
#define QUEUE_FIRST 40
#define QUEUE_SPACING 3
#define QUEUE_MARK 0x78
#define QUEUE_TAIL 0x70
#define QUEUE_DRAIN 100
#define QUEUE_MARK_TIME 110

struct queue_run {
  int tail_time;
  int measure;
  int accepted;
  const char *title;
};

/* The first trigger is due at TREF + 40, leaves the queue at TREF + 39 and frees its entry for TREF + 40 */
static const struct queue_run queue_runs[] = {
    {300, 0, 1, "TRIG stalls on the full queue and takes the entry in the cycle of the first trigger"},
    {QUEUE_FIRST + 2, 0, 1, "stalled TRIG for 2 cycles after the first trigger is accepted"},
    {QUEUE_FIRST + 1, 0, 0, "stalled TRIG for 1 cycle after the first trigger aborts LATE"},
    {300, 1, 1, "MEASURE stalls on the full queue and takes the entry in the cycle of the first trigger"},
};

#define QUEUE_RUNS ((int)(sizeof queue_runs / sizeof queue_runs[0]))
#define QUEUE_TAIL_PC (QUEUE_DEPTH + 1)

static void build_trigger_queue_release(void) {
  load_calibration();
  int mask = all_tones(scenario_tones);
  int measures = 0;

  for (int run = 0; run < QUEUE_RUNS; run++) {
    const struct queue_run *entry = &queue_runs[run];
    uint64_t program[QUEUE_DEPTH + 8];
    int count = 0;
    program[count++] = ins_setref(BASE_NOW, 0);
    for (int slot = 0; slot < QUEUE_DEPTH; slot++)
      program[count++] = ins_trig(BASE_TREF, (uint32_t)(QUEUE_FIRST + QUEUE_SPACING * slot), MARKER_CHANNEL,
                                  32 * run + slot, slot & 3);
    if (entry->measure)
      program[count++] = ins_measure(BASE_TREF, (uint32_t)entry->tail_time, 0, 0, mask, SETTLED_LENGTH);
    else
      program[count++] = ins_trig(BASE_TREF, (uint32_t)entry->tail_time, CONDITIONAL_CHANNEL, QUEUE_TAIL + run, 0);
    program[count++] = ins_setref(BASE_NOW, 0);
    program[count++] = ins_waituntil(QUEUE_DRAIN + (entry->measure ? 300 : 0));
    program[count++] = ins_trig(BASE_TREF, QUEUE_MARK_TIME + (entry->measure ? 300 : 0), CONDITIONAL_CHANNEL,
                                QUEUE_MARK + run, 0);
    program[count++] = ins_halt();
    load_program(program, count);

    note(entry->title);
    start_program(0);
    idle(4);
    if (entry->accepted) {
      wait_halt(20000, EQR_STATE_HALTED);
    } else {
      wait_halt(20000, EQR_STATE_ABORTED);
      expect_abort(EQR_ABORT_LATE, QUEUE_TAIL_PC);
    }
    drain(20000);
    measures += entry->measure;
  }
  expect_counter(EQR_ERR_LATE, 1);
  expect_counter(EQR_ERR_ORDER, 0);
  expect_counter(EQR_ERR_ABORTED, 1);
  expected_records = measures * scenario_tones;
}

static void finish_trigger_queue_release(void) {
  for (int run = 0; run < QUEUE_RUNS; run++) {
    const struct queue_run *entry = &queue_runs[run];
    int64_t first = trigger_time(MARKER_CHANNEL, 32 * run);
    if (first < 0) {
      checkf(0, "run %d: first queued trigger never left", run);
      continue;
    }
    int64_t tref = first - QUEUE_FIRST;

    /* The queued triggers leave on time, or all but the first go with the LATE abort */
    int left = 0;
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) {
      int64_t seen = trigger_time(MARKER_CHANNEL, 32 * run + slot);
      if (seen < 0) continue;
      left++;
      checkf(seen == tref + QUEUE_FIRST + QUEUE_SPACING * slot, "run %d: queued trigger %d at TREF + %lld", run,
             slot, (long long)(seen - tref));
    }
    checkf(left == (entry->accepted ? QUEUE_DEPTH : 1), "run %d: %d queued triggers left", run, left);

    int64_t tail = entry->measure ? readout_time(0) : trigger_time(CONDITIONAL_CHANNEL, QUEUE_TAIL + run);
    int64_t mark = trigger_time(CONDITIONAL_CHANNEL, QUEUE_MARK + run);
    if (!entry->accepted) {
      checkf(tail < 0 && mark < 0, "run %d: the late TRIG and everything after it never leave", run);
      continue;
    }
    checkf(tail == tref + entry->tail_time, "run %d: stalled request leaves at TREF + %lld, expected + %d", run,
           (long long)(tail - tref), entry->tail_time);

    /* The SETREF after the stalled request runs one cycle after it, at TREF + 41 */
    int64_t want = tref + QUEUE_FIRST + 1 + QUEUE_MARK_TIME + (entry->measure ? 300 : 0);
    checkf(mark == want, "run %d: stalled request executes at TREF + %lld, expected + %d", run,
           (long long)(mark - tref - 1 - QUEUE_MARK_TIME - (entry->measure ? 300 : 0)), QUEUE_FIRST);
  }
}

/* Window queue: four queued windows, and a fifth MEASURE arriving around the oldest one's release */
#define WINDOW_LEAD 100
#define WINDOW_SPACING 40
#define WINDOW_MARK 0x60
#define WINDOW_MARK_TIME 20
#define WINDOW_ALONE (-100)

/* Arrival of the fifth MEASURE relative to the cycle F in which the oldest window's first sample is
   on the port, and the cycle it executes in */
struct window_run {
  int arrival;
  int execute;
  const char *title;
};

static const struct window_run window_runs[] = {
    {WINDOW_ALONE, 2, "fifth MEASURE stalls from its arrival until the oldest window's entry is free"},
    {0, 2, "fifth MEASURE arrives one cycle before the oldest window leaves the queue"},
    {1, 2, "fifth MEASURE arrives in the cycle the oldest window leaves the queue"},
    {2, 2, "fifth MEASURE arrives in the cycle after the oldest window left"},
    {3, 3, "fifth MEASURE arrives two cycles after the oldest window left"},
};

#define WINDOW_RUNS ((int)(sizeof window_runs / sizeof window_runs[0]))

static void build_window_queue_release(void) {
  load_calibration();
  int mask = all_tones(scenario_tones);

  for (int run = 0; run < WINDOW_RUNS; run++) {
    const struct window_run *entry = &window_runs[run];
    uint64_t program[16];
    int count = 0;
    program[count++] = ins_setref(BASE_NOW, WINDOW_LEAD);
    for (int window = 0; window < 4; window++)
      program[count++] = ins_measure(BASE_TREF, (uint32_t)(WINDOW_SPACING * window), 0, 0, mask, SETTLED_LENGTH);

    /* WAITUNTIL at TREF + t releases the MEASURE into TREF + t + 1, and F is TREF + D */
    if (entry->arrival != WINDOW_ALONE)
      program[count++] = ins_waituntil((uint32_t)(stim.delay_cycles + entry->arrival - 1));
    program[count++] = ins_measure(BASE_TREF, 4 * WINDOW_SPACING, 0, 0, mask, SETTLED_LENGTH);
    program[count++] = ins_setref(BASE_NOW, 0);
    program[count++] = ins_trig(BASE_TREF, WINDOW_MARK_TIME, CONDITIONAL_CHANNEL, WINDOW_MARK + run, 0);
    program[count++] = ins_waituntil(5 * WINDOW_SPACING);
    program[count++] = ins_halt();
    load_program(program, count);

    note(entry->title);
    start_program(0);
    idle(4);
    wait_halt(20000, EQR_STATE_HALTED);
    drain(20000);
  }
  expect_counter(EQR_ERR_COLLISION, 0);
  expect_counter(EQR_ERR_LATE, 0);
  expect_counter(EQR_ERR_ABORTED, 0);
  expected_records = 5 * WINDOW_RUNS * scenario_tones;
}

static void finish_window_queue_release(void) {
  for (int run = 0; run < WINDOW_RUNS; run++) {
    const struct window_run *entry = &window_runs[run];
    int64_t tref = readout_time(5 * run);
    int64_t mark = trigger_time(CONDITIONAL_CHANNEL, WINDOW_MARK + run);
    if (tref < 0 || mark < 0) {
      checkf(0, "run %d: readout or marker trigger missing", run);
      continue;
    }
    for (int window = 1; window < 5; window++)
      checkf(readout_time(5 * run + window) == tref + WINDOW_SPACING * window, "run %d: readout %d at TREF + %lld",
             run, window, (long long)(readout_time(5 * run + window) - tref));

    int64_t oldest_first = tref + stim.delay_cycles;
    int64_t executed = mark - WINDOW_MARK_TIME - 1;
    checkf(executed == oldest_first + entry->execute, "run %d: fifth MEASURE executes at F + %lld, expected F + %d",
           run, (long long)(executed - oldest_first), entry->execute);
  }
}

/* TIMEBASE abort address, with the jump placed against the program */
struct jump_run {
  int lead;
  unsigned pc;
  const char *title;
};

/* With idle(lead) between the START write and the jump, the abort falls on instruction lead */
static const struct jump_run straight_runs[] = {
    {0, 1, "abort on the first instruction"},
    {2, 3, "abort on a SEND, which is still sent"},
    {5, 8, "abort in the cycle after a JUMP"},
    {6, 8, "abort on the JUMP target"},
    {20, 9, "abort while WAITUNTIL stalls"},
};

#define STRAIGHT_RUNS ((int)(sizeof straight_runs / sizeof straight_runs[0]))

/* Slots count cycles from the first instruction, and the window is open from slot 16 to 47. The
   joined WAIT starts at slot 57 and completes at slot 59, and its successor is due at slot 62. The
   timed-out WAIT starts at slot 27, times out at slot 32 and leaves the execute stage at slot 33,
   and its timeout path is due at slot 34. */
#define JOINED_WAIT_UNTIL 46
#define JOINED_DONE 59
#define JOINED_LEADS 2
#define TIMEOUT_WAIT_UNTIL 16
#define TIMEOUT_CYCLES 5
#define TIMEOUT_HOLD 33
#define TIMEOUT_TARGET 9
#define MEASURE_LEAD 4
#define ORDER_LEAD 3

/* Discard run: slot 0 is 14 cycles after the first jump, and the second jump lands on slot 21 and
   moves the clock DISCARD_SKIP cycles ahead, so the discard falls on slot 23 */
#define DISCARD_BASE 0x00200000u
#define DISCARD_SKIP 10
#define DISCARD_SETTLE 8
#define DISCARD_SLOT0 (DISCARD_BASE + DISCARD_SETTLE + 6)
#define DISCARD_WAIT_UNTIL 20
#define DISCARD_JUMP_SLOT 21
#define DISCARD_LEAD 23
#define DISCARD_NEW (DISCARD_SLOT0 + DISCARD_JUMP_SLOT + DISCARD_SKIP)
#define DISCARD_ABORT_PC 6
#define DISCARD_MARK 0x48

/* Offsets from N, the new timestamp of the jump cycle, and whether the trigger leaves */
struct discard_trigger {
  int pc;
  int after_jump;
  int leaves;
};

static const struct discard_trigger discard_triggers[] = {
    {1, 1, 1},
    {2, 4, 0},
    {4, 2, 1},
    {5, 3, 0},
};

#define DISCARD_TRIGGERS ((int)(sizeof discard_triggers / sizeof discard_triggers[0]))

/* Start run: the jump lands on the setup cycle of the START write */
#define START_MARK 0x43
#define START_TRIG_TIME 20

static int jump_shots;
static int jump_count;
static int jump_aborts;

static void expect_jump_counters(void) {
  expect_counter(EQR_ERR_TIMEBASE, (uint32_t)jump_count);
  expect_counter(EQR_ERR_ABORTED, (uint32_t)jump_aborts);
}

static void jump_run(int lead, const char *title) {
  note(title);
  start_program(1);
  idle(lead);
  jump_timebase(JUMP_TARGET);
  idle(20);
  wait_halt(20000, EQR_STATE_ABORTED);
  jump_count++;
  jump_aborts++;
  expect_jump_counters();
}

static uint64_t discard_trig(int index) {
  uint32_t time = (uint32_t)(DISCARD_JUMP_SLOT + DISCARD_SKIP + discard_triggers[index].after_jump);
  return ins_trig(BASE_TREF, time, CONDITIONAL_CHANNEL, DISCARD_MARK + index, 0);
}

static void discard_run(void) {
  uint64_t program[] = {
      ins_setref(BASE_NOW, 0),
      discard_trig(0),
      discard_trig(1),
      ins_waituntil(DISCARD_WAIT_UNTIL),
      discard_trig(2),
      discard_trig(3),
      ins_set(FILLER_REG, 5),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));

  /* Set a known timebase while halted */
  note("triggers timed for the two cycles after a jump still leave");
  jump_timebase(DISCARD_BASE);
  idle(DISCARD_SETTLE);
  jump_count++;

  start_program(0);
  idle(DISCARD_LEAD);
  jump_timebase(DISCARD_NEW);
  idle(20);
  wait_halt(20000, EQR_STATE_ABORTED);
  jump_count++;
  jump_aborts++;
  expect_jump_counters();
  expect_abort(EQR_ABORT_TIMEBASE, DISCARD_ABORT_PC);
  drain(20000);
}

static void start_run(void) {
  uint64_t program[] = {
      ins_halt(),
      ins_trig(BASE_TREF, START_TRIG_TIME, CONDITIONAL_CHANNEL, START_MARK, 0),
      ins_send_state(1),
      ins_waituntil(2 * START_TRIG_TIME),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));

  /* The abort would fall on the first cycle after the START write, before the program runs */
  note("jump with the START write, program starts as usual on the new timebase");
  write_reg(EQR_START_PC, 1);
  jump_timebase(JUMP_TARGET);
  write_reg(EQR_CTRL, EQR_CTRL_START);
  idle(20);
  wait_halt(20000, EQR_STATE_HALTED);
  jump_count++;
  expect_jump_counters();
  drain(20000);
}

static void build_timebase_abort_pc(void) {
  load_calibration();
  int mask = all_tones(scenario_tones);
  jump_shots = 0;
  jump_count = 0;
  jump_aborts = 0;

  uint64_t straight[] = {
      ins_halt(),
      ins_set(FILLER_REG, 1),
      ins_set(FILLER_REG, 2),
      ins_send_state(1),
      ins_set(FILLER_REG, 3),
      ins_jump(8),
      ins_halt(),
      ins_halt(),
      ins_set(FILLER_REG, 4),
      ins_waituntil(200),
      ins_halt(),
  };
  load_program(straight, (int)(sizeof straight / sizeof straight[0]));
  for (int run = 0; run < STRAIGHT_RUNS; run++) {
    jump_run(straight_runs[run].lead, straight_runs[run].title);
    expect_abort(EQR_ABORT_TIMEBASE, straight_runs[run].pc);
    drain(20000);
  }

  /* TREF is slot 10 and the window's results reach the slots at slot 59 */
  uint64_t joined[] = {
      ins_halt(),
      ins_setref(BASE_NOW, 10),
      ins_measure(BASE_TREF, 0, 0, 0, mask, SETTLED_LENGTH),
      ins_waituntil(JOINED_WAIT_UNTIL),
      ins_wait(0, mask, 300, 9),
      ins_branch(0, 0, 0, EQR_POLICY_DEFAULT, 7, 7),
      ins_halt(),
      ins_trig(BASE_RTIME, 5, CONDITIONAL_CHANNEL, 0x40, 0),
      ins_halt(),
      ins_irq(0x7E),
      ins_halt(),
  };
  load_program(joined, (int)(sizeof joined / sizeof joined[0]));
  for (int lead = 0; lead < JOINED_LEADS; lead++) {
    jump_run(JOINED_DONE + 1 + lead,
             lead ? "abort two cycles after a joined WAIT completed" : "abort one cycle after a joined WAIT completed");
    expect_abort(EQR_ABORT_TIMEBASE, 4);
    drain(20000);
    jump_shots++;
  }

  /* The WAIT times out while the window is still open, so no result, real or null, can complete it */
  joined[3] = ins_waituntil(TIMEOUT_WAIT_UNTIL);
  joined[4] = ins_wait(0, mask, TIMEOUT_CYCLES, TIMEOUT_TARGET);
  load_program(joined, (int)(sizeof joined / sizeof joined[0]));
  jump_run(TIMEOUT_HOLD, "abort between a WAIT timeout and its timeout path records the timeout target");
  expect_abort(EQR_ABORT_TIMEBASE, TIMEOUT_TARGET);
  drain(20000);
  jump_shots++;

  uint64_t measure[] = {
      ins_halt(),
      ins_setref(BASE_NOW, 200),
      ins_set(FILLER_REG, 0),
      ins_set(FILLER_REG, 0),
      ins_set(FILLER_REG, 0),
      ins_measure(BASE_TREF, 0, 0, 0, mask, SETTLED_LENGTH),
      ins_halt(),
  };
  load_program(measure, (int)(sizeof measure / sizeof measure[0]));
  jump_run(MEASURE_LEAD, "abort on a MEASURE, whose window retires as TIMEBASE");
  expect_abort(EQR_ABORT_TIMEBASE, 5);
  drain(20000);
  jump_shots++;

  uint64_t order[] = {
      ins_halt(),
      ins_setref(BASE_NOW, 100),
      ins_trig(BASE_TREF, 50, MARKER_CHANNEL, 0x41, 0),
      ins_set(FILLER_REG, 0),
      ins_trig(BASE_TREF, 50, MARKER_CHANNEL, 0x42, 0),
      ins_halt(),
  };
  load_program(order, (int)(sizeof order / sizeof order[0]));
  jump_run(ORDER_LEAD, "a TRIG aborting for ORDER in the cycle the jump takes effect");
  expect_abort(EQR_ABORT_ORDER, 4);
  drain(20000);

  expect_counter(EQR_ERR_ORDER, 1);
  expect_counter(EQR_ERR_LATE, 0);

  discard_run();

  /* Run last, because its frame moves the link sequence number of every later frame */
  start_run();
  expect_counter(EQR_ERR_ORDER, 1);
  expect_counter(EQR_ERR_LATE, 0);
  expected_records = jump_shots * scenario_tones;
}

static void finish_timebase_abort_pc(void) {
  /* The shots of the joined WAIT completed before the jump, so they ran clean */
  for (unsigned shot = 0; shot < JOINED_LEADS; shot++) {
    const struct seen_record *list[SHOT_RECORDS];
    int count = records_of_shot(shot, list, SHOT_RECORDS);
    checkf(count == scenario_tones, "shot %u has %d records", shot, count);
    for (int index = 0; index < count && index < SHOT_RECORDS; index++)
      checkf(REC_CYCLE(list[index]->beat0) == SETTLED_LENGTH - 1 &&
                 (REC_FLAGS(list[index]->beat0) & (EQR_FLAG_TIMEBASE | EQR_FLAG_ABORTED)) == 0,
             "shot %u tone %d ran its window (flags 0x%03x)", shot, REC_TONE(list[index]->beat0),
             REC_FLAGS(list[index]->beat0));
  }
  /* The window of the timed-out WAIT was open at the jump and runs to its length */
  const struct seen_record *list[SHOT_RECORDS];
  int count = records_of_shot(JOINED_LEADS, list, SHOT_RECORDS);
  checkf(count == scenario_tones, "shot %d has %d records", JOINED_LEADS, count);
  for (int index = 0; index < count && index < SHOT_RECORDS; index++)
    checkf(REC_CYCLE(list[index]->beat0) == SETTLED_LENGTH - 1 && (REC_FLAGS(list[index]->beat0) & EQR_FLAG_TIMEBASE),
           "shot %d tone %d ran its window flagged TIMEBASE (flags 0x%03x)", JOINED_LEADS,
           REC_TONE(list[index]->beat0), REC_FLAGS(list[index]->beat0));
  check_null_shot(JOINED_LEADS + 1, EQR_FLAG_TIMEBASE);
  checkf(trigger_time(CONDITIONAL_CHANNEL, 0x40) < 0, "no dependent trigger leaves after a joined WAIT");
  checkf(seen_triggers_on(MARKER_CHANNEL, -1, 0) == 0, "no marker trigger leaves");

  /* Triggers due before the discard leave on the new timebase, later ones are gone */
  for (int index = 0; index < DISCARD_TRIGGERS; index++) {
    const struct discard_trigger *entry = &discard_triggers[index];
    int64_t seen = trigger_time(CONDITIONAL_CHANNEL, DISCARD_MARK + index);
    int64_t due = (int64_t)DISCARD_NEW + entry->after_jump;
    if (entry->leaves)
      checkf(seen == due, "trigger of PC %d due at N + %d left at N + %lld", entry->pc, entry->after_jump,
             (long long)(seen - DISCARD_NEW));
    else
      checkf(seen < 0, "trigger of PC %d due at N + %d is discarded", entry->pc, entry->after_jump);
  }

  /* TREF is the timestamp of the cycle after the START write, 2 cycles after the jump */
  int64_t started = trigger_time(CONDITIONAL_CHANNEL, START_MARK);
  checkf(started == (int64_t)JUMP_TARGET + 2 + START_TRIG_TIME,
         "program started on the new timebase, TRIG at TREF + %d left at jump + %lld", START_TRIG_TIME,
         (long long)(started - JUMP_TARGET));
}

/* WAIT whose result is already in the slots, or arrives 1 to 4 cycles after the WAIT starts */
#define FEEDBACK_MARK 0x50

struct wait_run {
  int wait_until;
  int taken;
  int offset;
  int trigger;
  const char *title;
};

/* The first instruction runs at slot 0, TREF is slot 10, the window's last sample is on the port at
   slot 47 and its results reach the slots at slot 59, so a WAIT starting at slot 11 + w has waited
   59 - 11 - w cycles; trigger gives the dependent trigger's slot, or -1 for a LATE abort */
static const struct wait_run wait_runs[] = {
    {60, 0, 3, -1, "WAIT done at once, BRANCH falls through, TRIG at RTIME + 3 is late"},
    {60, 0, 4, 75, "WAIT done at once, BRANCH falls through, TRIG at RTIME + 4"},
    {60, 1, 4, -1, "WAIT done at once, BRANCH taken, TRIG at RTIME + 4 is late"},
    {60, 1, 5, 76, "WAIT done at once, BRANCH taken, TRIG at RTIME + 5"},
    {47, 1, 6, 65, "WAIT done 1 cycle after its start, TRIG at RTIME + 6"},
    {46, 0, 4, -1, "WAIT done 2 cycles after its start, TRIG at RTIME + 4 is late"},
    {46, 0, 5, 64, "WAIT done 2 cycles after its start, TRIG at RTIME + 5"},
    {45, 1, 4, 63, "WAIT done 3 cycles after its start, TRIG at RTIME + 4"},
    {44, 0, 3, 62, "WAIT done 4 cycles after its start, TRIG at RTIME + 3"},
};

#define WAIT_RUNS ((int)(sizeof wait_runs / sizeof wait_runs[0]))
#define SLOT_TREF 10
#define SLOT_LAST_SAMPLE 47

static void build_wait_done_at_once(void) {
  load_calibration();
  int mask = all_tones(scenario_tones);
  int lates = 0;

  for (int run = 0; run < WAIT_RUNS; run++) {
    const struct wait_run *entry = &wait_runs[run];

    /* Mask 0 fixes the branch direction, and a flagged result takes the same path */
    uint64_t branch = entry->taken ? ins_branch(0, 0, 0, EQR_POLICY_DEFAULT, 6, 6)
                                   : ins_branch(1, 0, 1, EQR_POLICY_DEFAULT, 5, 6);
    uint64_t trigger = ins_trig(BASE_RTIME, (uint32_t)entry->offset, CONDITIONAL_CHANNEL, FEEDBACK_MARK + run, 0);
    uint64_t program[] = {
        ins_setref(BASE_NOW, SLOT_TREF),
        ins_measure(BASE_TREF, 0, 0, 0, mask, SETTLED_LENGTH),
        ins_waituntil((uint32_t)entry->wait_until),
        ins_wait(0, mask, 300, 8),
        branch,
        entry->taken ? ins_halt() : trigger,
        entry->taken ? trigger : ins_halt(),
        ins_halt(),
        ins_irq(0x7E),
        ins_halt(),
    };
    load_program(program, (int)(sizeof program / sizeof program[0]));

    note(entry->title);
    start_program(0);
    idle(4);
    if (entry->trigger < 0) {
      wait_halt(20000, EQR_STATE_ABORTED);
      expect_abort(EQR_ABORT_LATE, entry->taken ? 6u : 5u);
      lates++;
    } else {
      wait_halt(20000, EQR_STATE_HALTED);
    }
    drain(20000);
  }
  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  expect_counter(EQR_ERR_LATE, (uint32_t)lates);
  expected_records = WAIT_RUNS * scenario_tones;
}

static void finish_wait_done_at_once(void) {
  for (int run = 0; run < WAIT_RUNS; run++) {
    const struct wait_run *entry = &wait_runs[run];
    int64_t readout = readout_time(run);
    int64_t fired = trigger_time(CONDITIONAL_CHANNEL, FEEDBACK_MARK + run);
    if (readout < 0) {
      checkf(0, "run %d: readout trigger missing", run);
      continue;
    }
    int64_t slot_zero = readout - SLOT_TREF;
    if (entry->trigger < 0) {
      checkf(fired < 0, "run %d: the late TRIG never leaves", run);
      continue;
    }
    if (fired < 0) {
      checkf(0, "run %d: dependent trigger never left, expected at slot %d", run, entry->trigger);
      continue;
    }
    checkf(fired == slot_zero + entry->trigger, "run %d: dependent trigger at slot %lld, expected %d", run,
           (long long)(fired - slot_zero), entry->trigger);
    report("%s: %lld cycles after the window's last sample", entry->title,
             (long long)(fired - slot_zero - SLOT_LAST_SAMPLE));
  }
}

const struct scenario eqr_settled_scenarios[] = {
    {"trigger_queue_release", build_trigger_queue_release, finish_trigger_queue_release},
    {"window_queue_release", build_window_queue_release, finish_window_queue_release},
    {"timebase_abort_pc", build_timebase_abort_pc, finish_timebase_abort_pc},
    {"wait_done_at_once", build_wait_done_at_once, finish_wait_done_at_once},
};

const int eqr_settled_scenario_count = (int)(sizeof eqr_settled_scenarios / sizeof eqr_settled_scenarios[0]);
