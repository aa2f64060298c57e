/* Eder-QRS host stop against timebase jump */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_scn_lib.h"

#define ORDER_JUMP 48
#define ORDER_TS_START 0xF0000000LL
#define ORDER_BASE 0xB0000000LL
#define ORDER_STRIDE 0x00400000LL
#define ORDER_BACK 0x100000LL
#define ORDER_SETTLE 10
#define ORDER_KERNEL 64
#define ORDER_PULSE 48
#define ORDER_LENGTH 32
#define ORDER_WINDOWS 4
#define ORDER_WORDS 32
#define ORDER_SPANS 24
#define ORDER_RUNS 72
#define ORDER_RESTART_PC 48
#define ORDER_FIRST_CYCLE 2
#define ORDER_FAR_T 400
#define ORDER_FAR_STRIDE 40
#define ORDER_HEAD_T 4
#define ORDER_HELD_DELAY 150
#define ORDER_FILLERS 7
#define ORDER_FILLER_REG 7
#define ORDER_PROBE_REG 1
#define ORDER_TIMEOUT 4000
#define ORDER_FAIL_CODE 0x7D
#define ORDER_HALT_LIMIT 12000
#define ORDER_DRAIN_LIMIT 30000
#define ORDER_FOREVER 0x7FFFFFFF

/* One run: the stop takes effect in S = J + delta. Letters of arms, one per window in MEASURE order:
     E  early MEASURE, readout trigger far ahead
     k  MEASURE in S - k (k = 0 to 3), readout trigger far ahead
     H  early MEASURE, readout trigger long gone by the stop
     K  MEASURE in S - 2, readout trigger for S, so it is in the output register when the stop takes effect
     V  MEASURE in S - 3, readout trigger for S + 1, so it moves to the output register in the stop cycle
   The causes (A ABORTED, T TIMEBASE) and the readout triggers that leave are worked out by hand from the
   interface specification. The restart is B, before the jump so that the TIMEBASE abort records how far a
   WAIT got, or A, after the jump with a marker per WAIT. */
struct order_case {
  int delta;
  const char *arms;
  const char *causes;
  int readouts;
  char restart;
  int read_state;
};

/* Cable delay 0. A stop that takes effect before J makes every window ABORTED in S + 2, before the jump's
   discard in J + 2. From S = J on the jump's discard is first or in the same cycle, so every window is
   TIMEBASE. The MEASUREs in J, J + 1 and J + 2 give TIMEBASE windows whatever the stop does. */
static const struct order_case short_cases[] = {
    {-5, "EEEE", "AAAA", 0, 'B', 0}, {-5, "EEE0", "AAAA", 0, 'B', 0}, {-5, "EE10", "AAAA", 0, 'B', 0},
    {-5, "E210", "AAAA", 0, 'B', 0}, {-5, "3210", "AAAA", 0, 'B', 0}, {-5, "EE31", "AAAA", 0, 'B', 0},
    {-5, "0", "A", 0, 'B', 0},

    {-4, "EEEE", "AAAA", 0, 'B', 0}, {-4, "EEE0", "AAAA", 0, 'B', 0}, {-4, "EE10", "AAAA", 0, 'B', 0},
    {-4, "E210", "AAAA", 0, 'B', 0}, {-4, "3210", "AAAA", 0, 'B', 0}, {-4, "EE31", "AAAA", 0, 'B', 0},
    {-4, "0", "A", 0, 'B', 0},

    {-3, "EEEE", "AAAA", 0, 'B', 0}, {-3, "EEE0", "AAAA", 0, 'B', 0}, {-3, "EE10", "AAAA", 0, 'B', 0},
    {-3, "E210", "AAAA", 0, 'B', 0}, {-3, "3210", "AAAA", 0, 'B', 0}, {-3, "EE31", "AAAA", 0, 'B', 0},
    {-3, "0", "A", 0, 'B', 0},

    {-2, "EEEE", "AAAA", 0, 'A', 0}, {-2, "EEE0", "AAAA", 0, 'A', 0}, {-2, "EE10", "AAAA", 0, 'A', 0},
    {-2, "E210", "AAAA", 0, 'A', 0}, {-2, "3210", "AAAA", 0, 'A', 0}, {-2, "EE31", "AAAA", 0, 'A', 0},
    {-2, "0", "A", 0, 'A', 0},

    {-1, "EEEE", "AAAA", 0, 'A', 0}, {-1, "EEE0", "AAAA", 0, 'A', 0}, {-1, "EE10", "AAAA", 0, 'A', 0},
    {-1, "E210", "AAAA", 0, 'A', 0}, {-1, "3210", "AAAA", 0, 'A', 0}, {-1, "EE31", "AAAA", 0, 'A', 0},
    {-1, "0", "A", 0, 'A', 0},

    {0, "EEEE", "TTTT", 0, 'A', 0},  {0, "EEE0", "TTTT", 0, 'A', 0},  {0, "EE10", "TTTT", 0, 'A', 0},
    {0, "E210", "TTTT", 0, 'A', 0},  {0, "3210", "TTTT", 0, 'A', 0},  {0, "EE31", "TTTT", 0, 'A', 0},
    {0, "0", "T", 0, 'A', 0},

    {1, "EEEE", "TTTT", 0, 'A', 0},  {1, "EEE0", "TTTT", 0, 'A', 0},  {1, "EE10", "TTTT", 0, 'A', 0},
    {1, "E210", "TTTT", 0, 'A', 0},  {1, "3210", "TTTT", 0, 'A', 0},  {1, "EE31", "TTTT", 0, 'A', 0},
    {1, "0", "T", 0, 'A', 0},

    {2, "EEEE", "TTTT", 0, 'A', 1},  {2, "EEE0", "TTTT", 0, 'A', 0},  {2, "EE10", "TTTT", 0, 'A', 0},
    {2, "E210", "TTTT", 0, 'A', 0},  {2, "3210", "TTTT", 0, 'A', 0},  {2, "EE31", "TTTT", 0, 'A', 0},
    {2, "0", "T", 0, 'A', 0},
};

/* Cable delay 150 cycles. H, and K while its trigger leaves before the jump, stay queued with their
   triggers gone, so the stop does not discard them and the jump makes them TIMEBASE. The windows behind
   them that the stop makes ABORTED keep that cause, although they leave after the jump's discard. K's
   trigger for J + 1 never leaves, because the timestamp on the port has gone back by then. */
static const struct order_case held_cases[] = {
    {-4, "HK10", "TTAA", 2, 'A', 1}, {-3, "HV10", "TAAA", 1, 'A', 1}, {-2, "HV10", "TAAA", 1, 'A', 0},
    {-1, "HK10", "TTAA", 2, 'A', 0}, {0, "HK10", "TTTT", 2, 'A', 0},  {0, "HV10", "TTTT", 1, 'A', 0},
    {1, "HK10", "TTTT", 1, 'A', 0},  {2, "HV10", "TTTT", 1, 'A', 0},
};

/* Cycles in which an instruction of the first program is in the execute stage */
struct order_span {
  int address;
  int from;
  int to;
};

struct order_run {
  char line[240];
  const struct order_case *entry;
  int held;
  int stop;
  int mask;
  int count;
  int arm[ORDER_WINDOWS];
  int trigger[ORDER_WINDOWS];
  unsigned cause[ORDER_WINDOWS];
  int arrival[ORDER_WINDOWS];
  unsigned shot[ORDER_WINDOWS];
  int target;
  int probe_start;
  int exact;
  int64_t tref;
  int64_t jump_to;
  int markers;
  int marker_window[ORDER_WINDOWS];
  int64_t marker_at[ORDER_WINDOWS];
  int status_pc;
};

static struct order_run order_runs[ORDER_RUNS];
static int order_run_count;
static struct order_span spans[ORDER_SPANS];
static int span_count;
static int order_tones;
static int order_aborts;
static int order_readouts;
static unsigned order_next_shot;

static void order_fail(const struct order_run *run, const char *what) {
  fprintf(stderr, "order: run %d (S = J%+d, %s): %s\n", (int)(run - order_runs), run->entry->delta, run->entry->arms,
          what);
  exit(1);
}

/* Read STATUS on the host timeline */
static void expect_status(uint32_t state, uint32_t cause, int pc) {
  timeline_expect(EQR_STATUS, state | cause << EQR_STATUS_CAUSE_SHIFT | (uint32_t)pc << EQR_STATUS_PC_SHIFT,
                  EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT |
                      EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
}

/* Load the calibration with the given cable delay and swap it in */
static void order_front(int delay) {
  stim.delay_cycles = delay;
  stim.delay_samples = 0;
  write_front();
  swap_shadow_bank();
  expect_reg(EQR_DELAY, (uint32_t)delay, 0xFFFFFFFFu);
  clear_interrupts();
}

static void order_setup(void) {
  calibrate_every_tone(ORDER_PULSE, ORDER_KERNEL);
  stim.ts_start = ORDER_TS_START;
  note("loading calibration and kernels, cable delay 0");
  write_tone_calibration(EQR_NUM_TONES, ORDER_KERNEL);
  order_front(0);
  order_tones = EQR_NUM_TONES;
  order_run_count = 0;
  order_aborts = 0;
  order_readouts = 0;
  order_next_shot = 0;
}

/* Tone masks that differ from run to run */
static int order_mask(int index) {
  static const int patterns[4] = {0xFF, 0x0F, 0xF0, 0x5A};
  int mask = patterns[index & 3] & all_tones(order_tones);
  return mask ? mask : all_tones(order_tones);
}

static int64_t order_stamp(const struct order_run *run, int cycle) {
  return cycle >= ORDER_JUMP ? run->jump_to + cycle - ORDER_JUMP : run->tref + cycle;
}

/* Place each window's MEASURE and readout trigger from its letter */
static void place_windows(struct order_run *run) {
  int early = ORDER_FIRST_CYCLE;
  for (int index = 0; index < run->count; index++) {
    char letter = run->entry->arms[index];
    int far = ORDER_FAR_T + ORDER_FAR_STRIDE * index;
    switch (letter) {
      case 'E':
        run->arm[index] = early++;
        run->trigger[index] = far;
        break;
      case 'H':
        run->arm[index] = early++;
        run->trigger[index] = ORDER_HEAD_T;
        break;
      case 'K':
        run->arm[index] = run->stop - 2;
        run->trigger[index] = run->stop;
        break;
      case 'V':
        run->arm[index] = run->stop - 3;
        run->trigger[index] = run->stop + 1;
        break;
      default:
        if (letter < '0' || letter > '3') order_fail(run, "unknown MEASURE letter");
        run->arm[index] = run->stop - (letter - '0');
        run->trigger[index] = far;
        break;
    }
    if (index > 0 && run->arm[index] <= run->arm[index - 1]) order_fail(run, "MEASUREs out of order");
    if (run->trigger[index] < run->arm[index] + 2) order_fail(run, "readout trigger too close to its MEASURE");
    char cause = run->entry->causes[index];
    if (cause != 'A' && cause != 'T') order_fail(run, "unknown cause letter");
    run->cause[index] = cause == 'A' ? EQR_FLAG_ABORTED : EQR_FLAG_TIMEBASE;
  }
  if ((int)strlen(run->entry->causes) != run->count) order_fail(run, "one cause per window");
}

/* A null window leaves the queue from the cycle that makes it null (S + 2 for the stop, J + 2 for the jump),
   no sooner than 3 cycles after its MEASURE and one cycle after the window ahead of it. Its result is in
   the slots in the next cycle. */
static void work_out_arrivals(struct order_run *run) {
  int previous = -ORDER_FOREVER;
  for (int index = 0; index < run->count; index++) {
    int null_cycle = run->cause[index] == EQR_FLAG_ABORTED ? run->stop + 2 : ORDER_JUMP + 2;
    int leave = later_cycle(null_cycle, later_cycle(run->arm[index] + 3, previous + 1));
    run->arrival[index] = leave + 1;
    previous = leave;
  }
}

/* Choose the window whose result the first WAIT watches: the first to arrive after the WAIT starts, or the
   last window when all of them are in before it */
static void choose_target(struct order_run *run) {
  run->target = run->count - 1;
  run->exact = 0;
  for (int index = 0; index < run->count; index++) {
    if (run->arrival[index] > run->probe_start) {
      run->target = index;
      run->exact = run->entry->restart == 'A' || run->arrival[index] <= ORDER_JUMP + 1;
      break;
    }
  }
}

static void add_span(int address, int from, int to) {
  if (span_count >= ORDER_SPANS) {
    fprintf(stderr, "order: too many program spans\n");
    exit(1);
  }
  spans[span_count++] = (struct order_span){address, from, to};
}

static int address_at(const struct order_run *run, int cycle) {
  for (int index = 0; index < span_count; index++)
    if (spans[index].from <= cycle && cycle <= spans[index].to) return spans[index].address;
  order_fail(run, "no instruction in the execute stage");
  return -1;
}

/* MEASUREs on their cycles, then a loop. WAITUNTIL compares with the timestamp, which goes back in J, so
   the cycles from J on are reached with SETs. */
static int first_program(struct order_run *run, uint64_t *words) {
  int count = 0;
  int cycle = ORDER_FIRST_CYCLE;
  span_count = 0;
  for (int index = 0; index < run->count; index++) {
    int arm = run->arm[index];
    if (arm > cycle) {
      int until = arm - 1 < ORDER_JUMP - 1 ? arm - 1 : ORDER_JUMP - 1;
      if (until >= cycle) {
        add_span(count, cycle, until);
        words[count++] = ins_waituntil((uint32_t)until);
        cycle = until + 1;
      }
      while (cycle < arm) {
        add_span(count, cycle, cycle);
        words[count++] = ins_set(ORDER_FILLER_REG, cycle & 0xFF);
        cycle++;
      }
    }
    if (arm != cycle) order_fail(run, "MEASURE cannot be placed on its cycle");
    add_span(count, cycle, cycle);
    words[count++] = ins_measure(BASE_TREF, (uint32_t)run->trigger[index], 0, index, run->mask, ORDER_LENGTH);
    cycle++;
  }
  add_span(count, cycle, ORDER_FOREVER);
  words[count] = ins_jump(count);
  count++;
  return count;
}

static int marker_code(int number, int probe) { return 0x80 | ((number * ORDER_WINDOWS + probe) & 0x7F); }

/* Restart before the jump: one WAIT on the target, then SETs one per cycle into a loop. The TIMEBASE abort
   in J + 2 records the WAIT while it waits, or the SET that its completion has reached. */
static int probe_before(struct order_run *run, uint64_t *words) {
  int count = 0;
  int fail = ORDER_RESTART_PC + ORDER_FILLERS + 2;
  words[count++] = ins_wait(0, run->mask, ORDER_TIMEOUT, fail);
  for (int filler = 0; filler < ORDER_FILLERS; filler++) words[count++] = ins_set(ORDER_FILLER_REG, filler);
  words[count] = ins_jump(ORDER_RESTART_PC + count);
  count++;
  words[count++] = ins_irq(ORDER_FAIL_CODE);
  words[count++] = ins_halt();
  int done = later_cycle(run->arrival[run->target], run->probe_start);
  int offset = ORDER_JUMP + 2 - done;
  if (offset < 0) offset = 0;
  if (offset > ORDER_FILLERS + 1) offset = ORDER_FILLERS + 1;
  run->status_pc = ORDER_RESTART_PC + offset;
  return count;
}

/* Restart after the jump: a WAIT on each window, the target first. SETREF takes the stamp of the cycle
   after the WAIT completes, so the marker at TREF + 3 shows that cycle also when it is sooner than RTIME. */
static int probe_after(struct order_run *run, int number, uint64_t *words) {
  int count = 0;
  int cycle = run->probe_start;
  int fail = ORDER_RESTART_PC + 4 * run->count + 1;
  for (int probe = 0; probe < run->count; probe++) {
    int index = probe == 0 ? run->target : probe <= run->target ? probe - 1 : probe;
    int reg = 0;
    if (index != run->target) {
      reg = ORDER_PROBE_REG;
      words[count++] = ins_set(reg, (int)run->shot[index]);
      cycle++;
    }
    words[count++] = ins_wait(reg, run->mask, ORDER_TIMEOUT, fail);
    words[count++] = ins_setref(BASE_NOW, 0);
    words[count++] = ins_trig(BASE_TREF, 3, MARKER_CHANNEL, marker_code(number, probe), 0);
    int done = later_cycle(run->arrival[index], cycle);
    run->marker_window[run->markers] = index;
    run->marker_at[run->markers++] = order_stamp(run, done + 4);
    cycle = done + 3;
  }
  while (count < fail - ORDER_RESTART_PC) words[count++] = ins_halt();
  words[count++] = ins_irq(ORDER_FAIL_CODE);
  words[count++] = ins_halt();
  return count;
}

static void describe(struct order_run *run, int number) {
  char *text = run->line;
  size_t room = sizeof run->line;
  int used = snprintf(text, room, "run %d: cable delay %d, stop in J%+d, MEASUREs in", number,
                      run->held ? ORDER_HELD_DELAY : 0, run->entry->delta);
  for (int index = 0; index < run->count && used < (int)room; index++)
    used += snprintf(text + used, room - (size_t)used, " J%+d", run->arm[index] - ORDER_JUMP);
  if (used < (int)room)
    used += snprintf(text + used, room - (size_t)used, ", causes %s, results in", run->entry->causes);
  for (int index = 0; index < run->count && used < (int)room; index++)
    used += snprintf(text + used, room - (size_t)used, " J%+d", run->arrival[index] - ORDER_JUMP);
  if (used < (int)room)
    snprintf(text + used, room - (size_t)used, ", restart %s the jump, window %d watched %s",
             run->entry->restart == 'B' ? "before" : "after", run->target, run->exact ? "exactly" : "as a bound");
}

static void order_execute(const struct order_case *entry, int held) {
  if (order_run_count >= ORDER_RUNS) {
    fprintf(stderr, "order: too many runs\n");
    exit(1);
  }
  int number = order_run_count++;
  struct order_run *run = &order_runs[number];
  memset(run, 0, sizeof *run);
  run->entry = entry;
  run->held = held;
  run->stop = ORDER_JUMP + entry->delta;
  run->mask = order_mask(number);
  run->count = (int)strlen(entry->arms);
  if (run->count < 1 || run->count > ORDER_WINDOWS) order_fail(run, "one to four windows");
  if (entry->restart == 'B' && entry->delta > -3) order_fail(run, "a restart before the jump needs S <= J - 3");
  place_windows(run);
  work_out_arrivals(run);

  /* The restarted program's first instruction executes 3 cycles after its START write completes */
  int start_done;
  if (entry->restart == 'B')
    start_done = run->stop + 1;
  else if (entry->delta == 2)
    start_done = ORDER_JUMP + (entry->read_state ? 6 : 3);
  else
    start_done = later_cycle(run->stop, ORDER_JUMP) + 1;
  run->probe_start = start_done + 3;
  choose_target(run);
  run->tref = ORDER_BASE + ORDER_STRIDE * number + ORDER_SETTLE + 4;
  run->jump_to = run->tref + ORDER_JUMP - ORDER_BACK;

  /* The target takes shot id 0, which is in r0 after START */
  unsigned first_shot = (0x10000u - (unsigned)run->target) & 0xFFFFu;
  for (int index = 0; index < run->count; index++) run->shot[index] = (first_shot + (unsigned)index) & 0xFFFFu;
  order_next_shot = (first_shot + (unsigned)run->count) & 0xFFFFu;
  order_readouts += entry->readouts;
  if (entry->restart == 'B' || entry->delta == 2) order_aborts++;

  uint64_t first[ORDER_WORDS], restart[ORDER_WORDS];
  int first_count = first_program(run, first);
  int restart_count = entry->restart == 'B' ? probe_before(run, restart) : probe_after(run, number, restart);
  if (first_count > ORDER_RESTART_PC || restart_count > ORDER_WORDS) order_fail(run, "program too long");
  describe(run, number);
  note(run->line);

  write_reg(EQR_NEXT_SHOT, first_shot);
  load_program(first, first_count);
  for (int index = 0; index < restart_count; index++)
    write_word(EQR_PROG(ORDER_RESTART_PC + index), restart[index]);

  /* Set the timebase to the run's mark and start, so that the program's TREF is host cycle 0 */
  timeline_start(ORDER_BASE + ORDER_STRIDE * number, ORDER_SETTLE);
  timeline_write(EQR_START_PC, ORDER_RESTART_PC);

  /* Jump back in J and stop so that the stop takes effect in S. The jump may land inside a later access. */
  if (ORDER_JUMP <= run->stop - 2) {
    timeline_until(ORDER_JUMP);
    jump_timebase_after((uint32_t)run->jump_to, 0);
    timeline_until(run->stop - 2);
  } else {
    timeline_until(run->stop - 2);
    jump_timebase_after((uint32_t)run->jump_to, ORDER_JUMP - timeline_now());
  }
  timeline_write(EQR_CTRL, EQR_CTRL_STOP);

  if (entry->restart == 'B') {
    timeline_write(EQR_CTRL, EQR_CTRL_START);
    timeline_until(ORDER_JUMP + 3);
    expect_status(EQR_STATE_ABORTED, EQR_ABORT_TIMEBASE, run->status_pc);
    wait_halt(ORDER_HALT_LIMIT, EQR_STATE_ABORTED);
  } else {
    if (entry->read_state && entry->delta == 2) {
      timeline_until(ORDER_JUMP + 3);
      expect_status(EQR_STATE_ABORTED, EQR_ABORT_TIMEBASE, address_at(run, ORDER_JUMP + 2));
    } else if (entry->read_state) {
      timeline_until(run->stop + 1);
      expect_status(EQR_STATE_STOPPED, EQR_ABORT_NONE, address_at(run, run->stop));
    }
    timeline_until(start_done - 1);
    timeline_write(EQR_CTRL, EQR_CTRL_START);
    idle(4);
    wait_halt(ORDER_HALT_LIMIT, EQR_STATE_HALTED);
  }
  drain(ORDER_DRAIN_LIMIT);

  /* The abort wins over a stop in the same cycle, and only the restart after the jump halts */
  uint32_t irq = 0;
  if (entry->delta <= 1) irq |= EQR_IRQ_STOPPED;
  if (entry->restart == 'B' || entry->delta == 2) irq |= EQR_IRQ_ABORT;
  if (entry->restart == 'A') irq |= EQR_IRQ_HALT;
  expect_reg(EQR_IRQ_STATUS, irq, EQR_IRQ_HALT | EQR_IRQ_ABORT | EQR_IRQ_SOFT | EQR_IRQ_STOPPED);
  clear_interrupts();
}

static void build_null_order_stop_jump(void) {
  order_setup();
  for (size_t item = 0; item < sizeof short_cases / sizeof short_cases[0]; item++) order_execute(&short_cases[item], 0);

  note("loading cable delay 150");
  order_front(ORDER_HELD_DELAY);
  for (size_t item = 0; item < sizeof held_cases / sizeof held_cases[0]; item++) order_execute(&held_cases[item], 1);

  int records = 0;
  for (int number = 0; number < order_run_count; number++)
    records += order_runs[number].count * bit_count(order_runs[number].mask);
  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  expect_reg(EQR_ERR(EQR_ERR_COLLISION), 0, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_LATE), 0, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_ORDER), 0, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), (uint32_t)order_aborts, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_TIMEBASE), (uint32_t)(2 * order_run_count), 0xFFFFFFFFu);
  expect_reg(EQR_NEXT_SHOT, order_next_shot, 0xFFFFFFFFu);
  expected_records = records;
}

/* Check one window's records, which come in shot order and tone order within a shot */
static void check_window(int number, int index, int *position) {
  const struct order_run *run = &order_runs[number];
  unsigned cause = run->cause[index];
  const struct seen_record *wrong = 0;
  int wrong_tone = -1;
  for (int tone = 0; tone < EQR_STIM_TONES; tone++) {
    if (!((run->mask >> tone) & 1)) continue;
    const struct seen_record *entry = seen_record_at((*position)++);
    if (!entry) {
      checkf(0, "run %d: window %d shot %u tone %d has no record", number, index, run->shot[index], tone);
      return;
    }
    uint64_t beat0 = entry->beat0;
    int good = REC_SHOT(beat0) == run->shot[index] && REC_TONE(beat0) == tone && REC_FLAGS(beat0) == cause &&
               REC_STATE(beat0) == STATE_NONE && REC_CONF(beat0) == 0 && REC_CYCLE(beat0) == 0 && entry->beat1 == 0;
    if (!good && !wrong) {
      wrong = entry;
      wrong_tone = tone;
    }
  }
  if (!wrong) {
    checkf(1, "run %d window %d", number, index);
    return;
  }
  uint64_t beat0 = wrong->beat0;
  checkf(0,
         "run %d (stop in J%+d, %s): window %d, expected shot %u tone %d %s, seen shot %u tone %d flags 0x%03x "
         "state %d confidence %d cycle %d IQ %d %d",
         number, run->entry->delta, run->entry->arms, index, run->shot[index], wrong_tone,
         cause == EQR_FLAG_ABORTED ? "ABORTED" : "TIMEBASE", REC_SHOT(beat0), REC_TONE(beat0), REC_FLAGS(beat0),
         REC_STATE(beat0), REC_CONF(beat0), REC_CYCLE(beat0), REC_I(wrong->beat1), REC_Q(wrong->beat1));
}

static void finish_null_order_stop_jump(void) {
  int position = 0;
  for (int number = 0; number < order_run_count; number++)
    for (int index = 0; index < order_runs[number].count; index++) check_window(number, index, &position);

  /* Markers in order: each stamp shows the cycle after the WAIT completed */
  int marker = 0;
  int exact = 0;
  int total = seen_trigger_count();
  for (int number = 0; number < order_run_count; number++) {
    const struct order_run *run = &order_runs[number];
    exact += run->exact;
    for (int probe = 0; probe < run->markers; probe++) {
      const struct eqr_stim_trigger_seen *seen = 0;
      while (marker < total && !seen) {
        const struct eqr_stim_trigger_seen *candidate = seen_trigger_at(marker++);
        if (candidate->channel == MARKER_CHANNEL) seen = candidate;
      }
      int index = run->marker_window[probe];
      if (!seen) {
        checkf(0, "run %d: no marker for the WAIT on window %d", number, index);
        return;
      }
      checkf(seen->ts == run->marker_at[probe] && seen->waveform == marker_code(number, probe),
             "run %d (stop in J%+d, %s): marker of the WAIT on window %d at ts %lld code 0x%02x, expected ts %lld "
             "(result in J%+d) code 0x%02x",
             number, run->entry->delta, run->entry->arms, index, (long long)seen->ts, seen->waveform,
             (long long)run->marker_at[probe], run->arrival[index] - ORDER_JUMP, marker_code(number, probe));
    }
  }
  int markers = seen_triggers_on(MARKER_CHANNEL, -1, 0);
  int expected_markers = 0;
  for (int number = 0; number < order_run_count; number++) expected_markers += order_runs[number].markers;
  checkf(markers == expected_markers, "%d markers seen, expected %d", markers, expected_markers);
  int readouts = seen_triggers_on(READOUT_CHANNEL, -1, 0);
  checkf(readouts == order_readouts, "%d readout triggers left, expected %d", readouts, order_readouts);
  report("%d runs, %d with the cycle of one window's result watched exactly, the rest as a bound", order_run_count,
         exact);
}

const struct scenario eqr_order_scenarios[] = {
    {"null_order_stop_jump", build_null_order_stop_jump, finish_null_order_stop_jump},
};

const int eqr_order_scenario_count = (int)(sizeof eqr_order_scenarios / sizeof eqr_order_scenarios[0]);
