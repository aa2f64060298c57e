/* Eder-QRS program aborts against a timebase jump */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_scn_lib.h"

/* A long cable delay keeps every window queued well past the abort and the jump */
#define ORDER_DELAY 150
#define ORDER_PULSE 48
#define ORDER_KERNEL 64
#define ORDER_LENGTH 32
#define ORDER_JUMP 40
#define ORDER_SETTLE 10
#define ORDER_SWAP_AT 6
#define ORDER_BASE 0x60000000LL
#define ORDER_STRIDE 0x00400000LL
#define ORDER_BACK 0x100000LL
#define ORDER_FORWARD 64LL
#define ORDER_ANCHOR_T 900
#define ORDER_ANCHOR_CODE 0x3C
#define ORDER_FIELD_T 800
#define ORDER_EARLY_T 200
#define ORDER_FIRST_T 240
#define ORDER_STRIDE_T 40
#define ORDER_INSIDE 10
#define ORDER_HEAD_EARLY 7
#define ORDER_FILLER_REG 7
#define ORDER_RUNS 96
#define ORDER_WINDOWS 5
#define ORDER_WORDS 24
#define ORDER_DRAIN 30000

enum abort_kind {
  ABORT_OPCODE,
  ABORT_MEASURE_FIELD,
  ABORT_TRIG_LATE,
  ABORT_MEASURE_LATE,
  ABORT_TRIG_ORDER,
  ABORT_MEASURE_ORDER,
  ABORT_TIMEBASE
};

enum null_kind { NULL_ABORTED, NULL_TIMEBASE, NULL_COLLISION };

static const char *const abort_names[] = {"bad opcode",         "MEASURE with no tones", "late TRIG",
                                          "late MEASURE",       "TRIG on a taken time",  "MEASURE on a taken time",
                                          "TIMEBASE abort"};
static const uint32_t abort_causes[] = {EQR_ABORT_PROGRAM, EQR_ABORT_PROGRAM, EQR_ABORT_LATE,    EQR_ABORT_LATE,
                                        EQR_ABORT_ORDER,   EQR_ABORT_ORDER,   EQR_ABORT_TIMEBASE};
static const char *const null_names[] = {"ABORTED", "TIMEBASE", "COLLISION"};
static const unsigned null_flags[] = {EQR_FLAG_ABORTED, EQR_FLAG_TIMEBASE, EQR_FLAG_COLLISION};

/* Cycles are counted from the TREF of the run's program, whatever the timestamps after the jump */
struct order_window {
  const char *role;
  int exec;
  int t;
  int kept;
  int kind;
  int null_at;
  int leave;
  int64_t n0;
  int64_t end;
  unsigned shot;
};

struct order_run {
  char line[240];
  int delta;
  int abort;
  int at;
  int jump;
  int forward;
  int64_t tref;
  int64_t jump_to;
  int count;
  struct order_window window[ORDER_WINDOWS];
  int abort_pc;
  int last_leave;
  int cursor;
  int word_count;
  uint64_t words[ORDER_WORDS];
};

static struct order_run order_runs[ORDER_RUNS];
static int order_run_count;
static unsigned next_shot;
static int jumps_made;
static int lates;
static int orders;
static int collisions;

static void order_fail(const char *what) {
  fprintf(stderr, "order abort: run %d: %s\n", order_run_count - 1, what);
  exit(1);
}

/* Calibration with the long cable delay, every tone enabled */
static void order_setup(void) {
  calibrate_every_tone(ORDER_PULSE, ORDER_KERNEL);
  stim.delay_cycles = ORDER_DELAY;
  stim.delay_samples = 0;
  note("loading calibration and kernels");
  write_front();
  write_tone_calibration(EQR_NUM_TONES, ORDER_KERNEL);
  swap_shadow_bank();
  clear_interrupts();
  write_reg(EQR_NEXT_SHOT, 0);
  order_run_count = 0;
  next_shot = 0;
  jumps_made = 0;
  lates = 0;
  orders = 0;
  collisions = 0;
}

/* The abort takes effect in J + delta, or with the jump's own abort in J + 2 */
static struct order_run *order_open(int delta, int abort) {
  if (order_run_count >= ORDER_RUNS) {
    fprintf(stderr, "order abort: too many runs\n");
    exit(1);
  }
  struct order_run *run = &order_runs[order_run_count++];
  memset(run, 0, sizeof *run);
  run->abort = abort;
  run->jump = ORDER_JUMP;
  run->delta = abort == ABORT_TIMEBASE ? 2 : delta;
  run->at = run->jump + run->delta;

  /* From the jump cycle on, a time taken from TREF is late only on a timebase that went forward */
  int late = abort == ABORT_TRIG_LATE || abort == ABORT_MEASURE_LATE;
  run->forward = (order_run_count & 1) || (late && run->delta >= 0);

  /* The first instruction, a TRIG that an ORDER abort can meet, executes in cycle 2 */
  run->words[run->word_count++] = ins_trig(BASE_TREF, ORDER_ANCHOR_T, MARKER_CHANNEL, ORDER_ANCHOR_CODE, 0);
  run->cursor = 3;
  return run;
}

static void order_emit(struct order_run *run, uint64_t word) {
  if (run->word_count >= ORDER_WORDS) order_fail("program too long");
  run->words[run->word_count++] = word;
}

/* Fill up to the target cycle. A WAITUNTIL must finish before the jump changes the stamps it compares. */
static void order_pad(struct order_run *run, int target) {
  if (target < run->cursor) order_fail("instruction cycle already passed");
  int until = target - 1 < run->jump - 1 ? target - 1 : run->jump - 1;
  if (until > run->cursor) {
    order_emit(run, ins_waituntil((uint32_t)until));
    run->cursor = until + 1;
  }
  for (; run->cursor < target; run->cursor++) order_emit(run, ins_set(ORDER_FILLER_REG, run->cursor));
}

/* A window armed by a MEASURE in the given cycle, with its readout trigger at TREF + t */
static void order_window(struct order_run *run, const char *role, int exec, int t) {
  if (run->count >= ORDER_WINDOWS) order_fail("too many windows");
  if (t < exec + 2) order_fail("readout time too close to its MEASURE");
  order_pad(run, exec);
  struct order_window *window = &run->window[run->count++];
  memset(window, 0, sizeof *window);
  window->role = role;
  window->exec = exec;
  window->t = t;
  window->n0 = 4 * ((int64_t)t + ORDER_DELAY);
  window->end = window->n0 + 4 * ORDER_LENGTH - 1;
  if ((window->n0 >> 2) <= run->jump + 2) order_fail("first sample too close to the jump");
  order_emit(run, ins_measure(BASE_TREF, (uint32_t)t, 0, run->count - 1, all_tones(EQR_NUM_TONES), ORDER_LENGTH));
  run->cursor++;
}

/* Causes and cycles from the interface specification, sections Null windows, Timebase jumps and Abort and
   stop. A trigger leaves the queue in the cycle before its time, so the abort in A keeps a window whose
   trigger time is at most A and the jump keeps one whose time is at most J. Every other window is
   discarded. A discard makes its windows null in A + 2 and the jump makes queued windows null in J + 2,
   and a window keeps the cause it gets first, TIMEBASE when both come in one cycle. A window of a MEASURE
   from J to J + 2 is TIMEBASE and is never judged COLLISION. A window judged COLLISION keeps it and leaves
   with the first of the two. A null window leaves at the head, 3 cycles after its MEASURE at the
   earliest and one per cycle. */
static void order_classify(struct order_run *run) {
  int64_t previous_end = INT64_MIN;
  int previous_leave = -1000;
  int keep_limit = run->at < run->jump ? run->at : run->jump;
  int discard_null = run->at + 2 < run->jump + 2 ? run->at + 2 : run->jump + 2;
  for (int index = 0; index < run->count; index++) {
    struct order_window *window = &run->window[index];
    window->kept = window->t <= keep_limit;
    int after_jump = window->exec >= run->jump;
    int collide = !after_jump && window->n0 <= previous_end;
    if (!collide && !after_jump) previous_end = window->end;
    if (after_jump) {
      window->kind = NULL_TIMEBASE;
      window->null_at = run->jump + 2;
    } else if (collide) {
      window->kind = NULL_COLLISION;
      window->null_at = window->kept ? run->jump + 2 : discard_null;
      collisions++;
    } else if (!window->kept && run->at < run->jump) {
      window->kind = NULL_ABORTED;
      window->null_at = run->at + 2;
    } else {
      window->kind = NULL_TIMEBASE;
      window->null_at = run->jump + 2;
    }
    window->leave = later_cycle(later_cycle(window->null_at, window->exec + 3), previous_leave + 1);
    previous_leave = window->leave;
    window->shot = next_shot++ & 0xFFFF;
  }
  run->last_leave = previous_leave;
}

/* The aborting instruction in cycle A, or the MEASURE in the cycle of the jump's own abort */
static void order_abort(struct order_run *run, int stalled) {
  int tones = all_tones(EQR_NUM_TONES);
  if (run->abort == ABORT_TIMEBASE) {
    if (!stalled) {
      order_window(run, "J+2", run->at, ORDER_FIRST_T + ORDER_STRIDE_T * 3);
      run->abort_pc = run->word_count - 1;
    } else {
      order_pad(run, run->at);
      run->abort_pc = run->word_count;
      order_emit(run, ins_measure(BASE_TREF, ORDER_FIRST_T + ORDER_STRIDE_T * 3, 0, 5, tones, ORDER_LENGTH));
    }
  } else {
    order_pad(run, run->at);
    run->abort_pc = run->word_count;
    switch (run->abort) {
      case ABORT_OPCODE:
        order_emit(run, EQR_F_OP(15));
        break;
      case ABORT_MEASURE_FIELD:
        order_emit(run, ins_measure(BASE_TREF, ORDER_FIELD_T, 0, 5, 0, ORDER_LENGTH));
        break;
      case ABORT_TRIG_LATE:
        order_emit(run, ins_trig(BASE_TREF, 0, MARKER_CHANNEL, ORDER_ANCHOR_CODE + 1, 0));
        break;
      case ABORT_MEASURE_LATE:
        order_emit(run, ins_measure(BASE_TREF, (uint32_t)(run->at + 1), 0, 5, tones, ORDER_LENGTH));
        break;
      case ABORT_TRIG_ORDER:
        order_emit(run, ins_trig(BASE_TREF, ORDER_ANCHOR_T, MARKER_CHANNEL, ORDER_ANCHOR_CODE + 2, 0));
        break;
      default:
        order_emit(run, ins_measure(BASE_TREF, ORDER_ANCHOR_T, 0, 5, tones, ORDER_LENGTH));
        break;
    }
    lates += abort_causes[run->abort] == EQR_ABORT_LATE;
    orders += abort_causes[run->abort] == EQR_ABORT_ORDER;
  }
  order_emit(run, ins_halt());
}

/* Describe the run and the hand-worked outcome of every window */
static void order_describe(struct order_run *run, const char *layout) {
  int length = snprintf(run->line, sizeof run->line, "run %d: %s in J%+d, %s jump, %s:", order_run_count - 1,
                        abort_names[run->abort], run->delta, run->forward ? "forward" : "backward", layout);
  for (int index = 0; index < run->count && length < (int)sizeof run->line; index++) {
    const struct order_window *window = &run->window[index];
    length += snprintf(run->line + length, sizeof run->line - (size_t)length, " %s %s out J%+d", window->role,
                       null_names[window->kind], window->leave - run->jump);
  }
}

/* Load, start at the run's own mark, swap behind the windows, jump, and read STATUS after the last leaves */
static void order_execute(struct order_run *run, const char *layout) {
  int number = order_run_count - 1;
  order_classify(run);
  order_describe(run, layout);
  note(run->line);
  load_program(run->words, run->word_count);

  run->tref = timeline_start(ORDER_BASE + ORDER_STRIDE * number, ORDER_SETTLE);
  jumps_made++;

  run->jump_to = run->tref + run->jump + (run->forward ? ORDER_FORWARD : -ORDER_BACK);
  jump_timebase_after((uint32_t)run->jump_to, run->jump - timeline_now());
  jumps_made++;

  /* The swap waits for the windows, so it applies in the cycle after the last one leaves the queue */
  timeline_until(later_cycle(ORDER_SWAP_AT, run->window[0].exec + 1));
  timeline_write(EQR_CTRL, EQR_CTRL_SWAP);

  /* Read in the cycle after the swap, which shows busy clear with the swap still pending */
  timeline_until(run->last_leave + 1);
  timeline_expect(EQR_STATUS,
                  EQR_STATE_ABORTED | EQR_STATUS_SWAP_PENDING | abort_causes[run->abort] << EQR_STATUS_CAUSE_SHIFT |
                      (uint32_t)run->abort_pc << EQR_STATUS_PC_SHIFT,
                  EQR_STATUS_STATE_MASK | EQR_STATUS_SWAP_PENDING | EQR_STATUS_BUSY |
                      EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT | EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
  idle(4);
  drain(ORDER_DRAIN);
}

/* Head of the queue for the sweep */
enum head_layout { HEAD_DISCARDED, HEAD_KEPT, HEAD_KEPT_QUEUED };

static const char *const head_names[] = {"head discarded", "head kept", "head kept and one queued behind it"};

static void sweep_run(int delta, int layout, int count, int abort) {
  struct order_run *run = order_open(delta, abort);
  int keep_limit = run->at < run->jump ? run->at : run->jump;

  /* Odd deltas put the head's trigger on the edge of the discard */
  if (layout == HEAD_DISCARDED)
    order_window(run, "Q0", 3, delta & 1 ? run->at + 1 : ORDER_EARLY_T);
  else
    order_window(run, "H", 3, delta & 1 ? keep_limit : keep_limit - ORDER_HEAD_EARLY);
  if (layout == HEAD_KEPT_QUEUED) order_window(run, "Q1", 4, ORDER_EARLY_T);

  static const char *const stages[4] = {"", "A-1", "A-2", "A-3"};
  for (int stage = layout == HEAD_KEPT_QUEUED ? 2 : 3; stage >= 1 && run->count < count; stage--)
    order_window(run, stages[stage], run->at - stage, ORDER_FIRST_T + ORDER_STRIDE_T * (3 - stage));
  order_abort(run, 0);
  order_execute(run, head_names[layout]);
}

/* COLLISION windows among the discarded ones */
enum collision_layout { COLLIDE_SECOND, COLLIDE_LAST, COLLIDE_BEHIND_KEPT };

static const char *const collision_names[] = {"C inside the head", "C last, inside the window before it",
                                              "C inside a kept head"};

static void collision_run(int delta, int layout, int abort) {
  struct order_run *run = order_open(delta, abort);
  int keep_limit = run->at < run->jump ? run->at : run->jump;
  int a = run->at;
  switch (layout) {
    case COLLIDE_SECOND:
      order_window(run, "Q0", 3, ORDER_EARLY_T);
      order_window(run, "C", a - 3, ORDER_EARLY_T + ORDER_INSIDE);
      order_window(run, "A-2", a - 2, ORDER_FIRST_T);
      order_window(run, "A-1", a - 1, ORDER_FIRST_T + ORDER_STRIDE_T);
      break;
    case COLLIDE_LAST:
      order_window(run, "Q0", 3, ORDER_EARLY_T);
      order_window(run, "A-3", a - 3, ORDER_FIRST_T);
      order_window(run, "A-2", a - 2, ORDER_FIRST_T + ORDER_STRIDE_T);
      order_window(run, "C", a - 1, ORDER_FIRST_T + ORDER_STRIDE_T + ORDER_INSIDE);
      break;
    default:
      order_window(run, "H", 3, keep_limit - ORDER_HEAD_EARLY);
      order_window(run, "C", 4, keep_limit - ORDER_HEAD_EARLY + ORDER_INSIDE);
      order_window(run, "A-2", a - 2, ORDER_FIRST_T);
      order_window(run, "A-1", a - 1, ORDER_FIRST_T + ORDER_STRIDE_T);
      break;
  }
  order_abort(run, 0);
  order_execute(run, collision_names[layout]);
}

/* The jump's own TIMEBASE abort in J + 2, with MEASUREs in J - 1 to J + 2. With a window queued ahead of
   them the queue is full in J + 2, so that MEASURE stalls and the abort discards it. */
enum timebase_layout { TIMEBASE_ARMED, TIMEBASE_STALLED, TIMEBASE_KEPT };

static const char *const timebase_names[] = {"MEASUREs from J-1 to J+2", "Q0, MEASUREs from J-1 to J+1, J+2 stalled",
                                             "head kept, MEASUREs from J to J+2"};

static void timebase_run(int layout) {
  struct order_run *run = order_open(2, ABORT_TIMEBASE);
  int jump = run->jump;
  if (layout == TIMEBASE_STALLED) order_window(run, "Q0", 3, ORDER_EARLY_T);
  if (layout == TIMEBASE_KEPT) order_window(run, "H", 3, jump);
  if (layout != TIMEBASE_KEPT) order_window(run, "J-1", jump - 1, ORDER_FIRST_T);
  order_window(run, "J", jump, ORDER_FIRST_T + ORDER_STRIDE_T);
  order_window(run, "J+1", jump + 1, ORDER_FIRST_T + 2 * ORDER_STRIDE_T);
  order_abort(run, layout == TIMEBASE_STALLED);
  order_execute(run, timebase_names[layout]);
}

/* Abort kinds of the sweep in turn. A MEASURE that finds the window queue full stalls before it checks
   ORDER, so with four windows queued the ORDER abort comes from a TRIG. */
static int sweep_abort(int index, int count) {
  int abort = index % 6;
  if (abort == ABORT_MEASURE_ORDER && count == 4) abort = ABORT_TRIG_ORDER;
  return abort;
}

static void build_null_order_abort_jump(void) {
  order_setup();
  int index = 0;
  for (int delta = -5; delta <= 2; delta++) {
    for (int layout = HEAD_DISCARDED; layout <= HEAD_KEPT_QUEUED; layout++) {
      for (int count = layout == HEAD_KEPT_QUEUED ? 4 : 1; count <= 4; count++)
        sweep_run(delta, layout, count, sweep_abort(index++, count));
    }
  }
  collision_run(-3, COLLIDE_SECOND, ABORT_OPCODE);
  collision_run(-1, COLLIDE_LAST, ABORT_TRIG_LATE);
  collision_run(0, COLLIDE_LAST, ABORT_TRIG_ORDER);
  collision_run(1, COLLIDE_SECOND, ABORT_MEASURE_FIELD);
  collision_run(-2, COLLIDE_BEHIND_KEPT, ABORT_MEASURE_LATE);
  collision_run(2, COLLIDE_BEHIND_KEPT, ABORT_TRIG_ORDER);
  collision_run(2, COLLIDE_LAST, ABORT_OPCODE);
  for (int layout = TIMEBASE_ARMED; layout <= TIMEBASE_KEPT; layout++) timebase_run(layout);

  /* Every run ends in exactly one abort */
  int records = 0;
  for (int number = 0; number < order_run_count; number++)
    records += order_runs[number].count * bit_count(all_tones(EQR_NUM_TONES));
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), (uint32_t)order_run_count, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_LATE), (uint32_t)lates, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_ORDER), (uint32_t)orders, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_TIMEBASE), (uint32_t)jumps_made, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_COLLISION), (uint32_t)collisions, 0xFFFFFFFFu);
  expect_reg(EQR_NEXT_SHOT, next_shot & 0xFFFFu, 0xFFFFFFFFu);
  expected_records = records;
}

/* Check every record of a window against its hand-worked cause */
static int order_check_window(int number, const struct order_run *run, const struct order_window *window) {
  const struct seen_record *list[EQR_STIM_TONES];
  int mask = all_tones(EQR_NUM_TONES);
  int count = records_of_shot(window->shot, list, EQR_STIM_TONES);
  int want = bit_count(mask);
  unsigned cause = null_flags[window->kind];
  if (count != want) {
    checkf(0, "run %d: %s shot %u has %d records, expected %d", number, window->role, window->shot, count, want);
    return 0;
  }
  for (int index = 0; index < count; index++) {
    uint64_t beat0 = list[index]->beat0;
    unsigned flags = REC_FLAGS(beat0);
    int tone = REC_TONE(beat0);
    int good = ((mask >> tone) & 1) && flags == cause && REC_STATE(beat0) == STATE_NONE && REC_CONF(beat0) == 0 &&
               REC_CYCLE(beat0) == 0 && list[index]->beat1 == 0;
    if (!good) {
      checkf(0, "run %d (%s in J%+d): %s shot %u tone %d has flags 0x%03x, state %d, cycle %d, expected %s 0x%03x",
             number, abort_names[run->abort], run->delta, window->role, window->shot, tone, flags, REC_STATE(beat0),
             REC_CYCLE(beat0), null_names[window->kind], cause);
      return 0;
    }
  }
  return 1;
}

static void finish_null_order_abort_jump(void) {
  int kept = 0;
  int windows = 0;
  int passed = 0;
  int by_kind[8][3];
  memset(by_kind, 0, sizeof by_kind);
  for (int number = 0; number < order_run_count; number++) {
    const struct order_run *run = &order_runs[number];
    for (int index = 0; index < run->count; index++) {
      const struct order_window *window = &run->window[index];
      windows++;
      passed += order_check_window(number, run, window);
      if (run->delta >= -5 && run->delta <= 2) by_kind[run->delta + 5][window->kind]++;
      if (!window->kept) continue;

      /* A kept readout trigger is on the port in its own cycle, or in J when it moved out just before it */
      kept++;
      int64_t stamp = window->t < run->jump ? run->tref + window->t : run->jump_to;
      int found = 0;
      for (int trigger = 0; trigger < seen_trigger_count(); trigger++) {
        const struct eqr_stim_trigger_seen *entry = seen_trigger_at(trigger);
        found += entry->channel == READOUT_CHANNEL && entry->ts == stamp;
      }
      checkf(found == 1, "run %d: readout trigger of %s seen %d times at ts %lld", number, window->role, found,
             (long long)stamp);
    }
  }
  int readouts = seen_triggers_on(READOUT_CHANNEL, -1, 0);
  checkf(readouts == kept, "%d readout triggers left, expected %d of kept windows", readouts, kept);
  int markers = seen_triggers_on(MARKER_CHANNEL, -1, 0);
  checkf(markers == 0, "%d marker triggers left, expected none", markers);
  report("%d runs, %d windows, %d with the hand-worked cause on every tone", order_run_count, windows, passed);
  for (int delta = -5; delta <= 2; delta++)
    report("abort or jump abort in J%+d: %d ABORTED, %d TIMEBASE, %d COLLISION windows", delta,
           by_kind[delta + 5][NULL_ABORTED], by_kind[delta + 5][NULL_TIMEBASE], by_kind[delta + 5][NULL_COLLISION]);
}

const struct scenario eqr_order_abort_scenarios[] = {
    {"null_order_abort_jump", build_null_order_abort_jump, finish_null_order_abort_jump},
};

const int eqr_order_abort_scenario_count =
    (int)(sizeof eqr_order_abort_scenarios / sizeof eqr_order_abort_scenarios[0]);
