/* Eder-QRS trigger queue scenarios */
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "eqr_scn_lib.h"

#define TRIGQ_LENGTH 32
#define TRIGQ_DEPTH 16
#define SHOT_RECORDS 8
#define FILLER_REG 7
#define TOP_TS (1LL << 48)

/* Channels of this file, apart from the readout channel */
#define EDGE_CHANNEL 4
#define ORDER_CHANNEL 5
#define SORT_CHANNEL 6
#define STALL_CHANNEL 7
#define DISCARD_CHANNEL 8
#define TOP_CHANNEL 9
#define MARK_CHANNEL 10
#define REQUEST_CHANNEL 11

/* Host timing of the bench: reset and release take 6 cycles, and every register access 2 */
#define BENCH_FIRST_OP 6
#define ACCESS_CYCLES 2

static int scenario_tones;

/* TRIG with a field check, because an oversized waveform would spill into the channel field */
static uint64_t trig(int base, uint32_t t, int channel, int waveform, int offset) {
  checkf(channel >= 0 && channel < 16 && waveform >= 0 && waveform < 256, "TRIG channel %d waveform %d fit their fields",
         channel, waveform);
  return ins_trig(base, t, channel, waveform, offset);
}

/* Load the calibration and only the kernel entries a 32-cycle window uses */
static void load_calibration(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, TRIGQ_LENGTH, 0, 0, 1, 0};
  default_stim(tones, TRIGQ_LENGTH);
  stim.p_decay = 0.0;
  derive_calibration(&shape);
  note("loading calibration and kernels");
  write_front();
  for (int tone = 0; tone < tones; tone++) {
    write_tone_registers(tone);
    for (int index = 0; index < TRIGQ_LENGTH; index++) write_word(EQR_KERNEL(tone, index), kernel_word(&cal[tone], index));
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

static void expect_status(uint32_t state, uint32_t cause, unsigned pc) {
  expect_reg(EQR_STATUS, state | cause << EQR_STATUS_CAUSE_SHIFT | pc << EQR_STATUS_PC_SHIFT,
             EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT |
                 EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
}

static void expect_abort(uint32_t cause, unsigned pc) { expect_status(EQR_STATE_ABORTED, cause, pc); }

static int64_t trigger_time(int channel, int waveform) {
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *entry = seen_trigger_at(index);
    if (entry->channel == channel && entry->waveform == waveform) return entry->ts;
  }
  return -1;
}

static int trigger_offset(int channel, int waveform) {
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *entry = seen_trigger_at(index);
    if (entry->channel == channel && entry->waveform == waveform) return entry->offset;
  }
  return -1;
}

static int triggers_of(int channel, int waveform) {
  int count = 0;
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *entry = seen_trigger_at(index);
    count += entry->channel == channel && entry->waveform == waveform;
  }
  return count;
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

static void check_run_shot(unsigned shot) {
  const struct seen_record *list[SHOT_RECORDS];
  int count = records_of_shot(shot, list, SHOT_RECORDS);
  checkf(count == scenario_tones, "shot %u has %d records, expected %d", shot, count, scenario_tones);
  for (int index = 0; index < count && index < SHOT_RECORDS; index++)
    checkf(REC_CYCLE(list[index]->beat0) == TRIGQ_LENGTH - 1 && !(REC_FLAGS(list[index]->beat0) & EQR_FLAG_ABORTED),
           "shot %u tone %d ran its window (flags 0x%03x)", shot, REC_TONE(list[index]->beat0),
           REC_FLAGS(list[index]->beat0));
}

/* Acceptance edge. SETREF at c0 sets TREF = c0, and RTIME is the cycle after the START write, c0 - 2.
   The request executes at c0 + 1, so TREF + 3 and RTIME + 5 are now + 2 */
#define EDGE_RTIME_LAG 2
#define EDGE_MARK_TIME 40
#define EDGE_MARK 0x80
#define EDGE_HOLD 100
#define EDGE_RUNS 16

static int edge_is_measure(int run) { return run >= 8; }
static int edge_base(int run) { return (run >> 1) & 3; }
static int edge_late(int run) { return run & 1; }

static void build_trigq_edges(void) {
  load_calibration();
  int mask = all_tones(scenario_tones);
  int measures = 0;

  for (int run = 0; run < EDGE_RUNS; run++) {
    int base = edge_base(run);
    uint32_t time = (uint32_t)(3 - edge_late(run) + (base == BASE_RTIME ? EDGE_RTIME_LAG : 0));
    uint64_t request = edge_is_measure(run) ? ins_measure(base, time, run & 3, 0, mask, TRIGQ_LENGTH)
                                            : trig(base, time, EDGE_CHANNEL, run, run & 3);
    uint64_t program[] = {
        ins_setref(BASE_NOW, 0),
        request,
        trig(BASE_TREF, EDGE_MARK_TIME, MARK_CHANNEL, EDGE_MARK + run, 0),
        ins_waituntil(EDGE_HOLD),
        ins_halt(),
    };
    load_program(program, (int)(sizeof program / sizeof program[0]));

    static char titles[EDGE_RUNS][96];
    snprintf(titles[run], sizeof titles[run], "%s with base %d at %s", edge_is_measure(run) ? "MEASURE" : "TRIG", base,
             edge_late(run) ? "now + 1 aborts LATE" : "now + 2 is accepted");
    note(titles[run]);
    start_program(0);
    idle(4);
    if (edge_late(run)) {
      wait_halt(20000, EQR_STATE_ABORTED);
      expect_abort(EQR_ABORT_LATE, 1);
    } else {
      wait_halt(20000, EQR_STATE_HALTED);
      measures += edge_is_measure(run);
    }
    drain(20000);
  }
  expect_counter(EQR_ERR_LATE, EDGE_RUNS / 2);
  expect_counter(EQR_ERR_ORDER, 0);
  expect_counter(EQR_ERR_ABORTED, EDGE_RUNS / 2);
  expect_reg(EQR_NEXT_SHOT, (uint32_t)measures, 0xFFFFFFFFu);
  expected_records = measures * scenario_tones;
}

static void finish_trigq_edges(void) {
  int readouts = 0;
  for (int run = 0; run < EDGE_RUNS; run++) {
    int64_t mark = trigger_time(MARK_CHANNEL, EDGE_MARK + run);
    int64_t edge = edge_is_measure(run) ? -1 : trigger_time(EDGE_CHANNEL, run);
    if (edge_late(run)) {
      checkf(mark < 0 && edge < 0, "run %d: nothing leaves after the LATE request", run);
      continue;
    }
    if (mark < 0) {
      checkf(0, "run %d: marker never left", run);
      continue;
    }
    int64_t tref = mark - EDGE_MARK_TIME;
    if (edge_is_measure(run)) {
      edge = readout_time(readouts++);
      check_run_shot((unsigned)(readouts - 1));
    }
    checkf(edge == tref + 3, "run %d: request accepted at now + 2 leaves at TREF + %lld, expected TREF + 3", run,
           (long long)(edge - tref));
    if (!edge_is_measure(run))
      checkf(trigger_offset(EDGE_CHANNEL, run) == (run & 3), "run %d: sample offset %d", run,
             trigger_offset(EDGE_CHANNEL, run));
  }
  checkf(seen_triggers_on(READOUT_CHANNEL, -1, 0) == readouts, "%d readout triggers, expected %d",
         seen_triggers_on(READOUT_CHANNEL, -1, 0), readouts);
}

/* ORDER against the head, a middle entry and the last. The queue holds TREF + 100 to 140 in steps of
   10, issued out of order, and the probes follow at PC 6 */
#define ORDER_ENTRIES 5
#define ORDER_PROBES 6
#define ORDER_HOLD 200

static const int order_queue[ORDER_ENTRIES] = {100, 120, 140, 110, 130};

struct order_run {
  int wait_until;
  int probes;
  int time[ORDER_PROBES];
  int measure;
  unsigned cause;
  const char *title;
};

/* A WAITUNTIL in front of the probes moves them to TREF + wait_until + 1 */
static const struct order_run order_runs[] = {
    {-1, 1, {100}, 0, EQR_ABORT_ORDER, "TRIG on the time of the queue head aborts ORDER"},
    {-1, 1, {120}, 0, EQR_ABORT_ORDER, "TRIG on the time of the middle entry aborts ORDER"},
    {-1, 1, {140}, 0, EQR_ABORT_ORDER, "TRIG on the time of the last entry aborts ORDER"},
    {-1, 1, {120}, 1, EQR_ABORT_ORDER, "MEASURE on the time of the middle entry aborts ORDER"},
    {-1, 6, {99, 101, 119, 121, 139, 141}, 0, 0, "TRIGs one cycle either side of the head, middle and last"},
    {98, 1, {100}, 0, EQR_ABORT_LATE, "TRIG at now + 1 on the time of the leaving head aborts LATE"},
    {97, 1, {100}, 0, EQR_ABORT_ORDER, "TRIG at now + 2 on the time of the head aborts ORDER"},
    {96, 2, {99, 101}, 0, 0, "TRIGs at now + 2 and now + 3 one cycle either side of the head"},
};

#define ORDER_RUNS ((int)(sizeof order_runs / sizeof order_runs[0]))

static int order_waveform(int run, int index) { return 16 * run + index; }

static void build_trigq_order(void) {
  load_calibration();
  int mask = all_tones(scenario_tones);
  int lates = 0;
  int orders = 0;

  for (int run = 0; run < ORDER_RUNS; run++) {
    const struct order_run *entry = &order_runs[run];
    uint64_t program[ORDER_ENTRIES + ORDER_PROBES + 8];
    int count = 0;
    program[count++] = ins_setref(BASE_NOW, 0);
    for (int index = 0; index < ORDER_ENTRIES; index++)
      program[count++] = trig(BASE_TREF, (uint32_t)order_queue[index], ORDER_CHANNEL, order_waveform(run, index),
                                  index & 3);
    if (entry->wait_until >= 0) program[count++] = ins_waituntil((uint32_t)entry->wait_until);
    int probe_pc = count;
    for (int probe = 0; probe < entry->probes; probe++) {
      uint32_t time = (uint32_t)entry->time[probe];
      program[count++] = entry->measure ? ins_measure(BASE_TREF, time, 0, 0, mask, TRIGQ_LENGTH)
                                        : trig(BASE_TREF, time, ORDER_CHANNEL, order_waveform(run, 8 + probe), 0);
    }
    program[count++] = ins_waituntil(ORDER_HOLD);
    program[count++] = ins_halt();
    load_program(program, count);

    note(entry->title);
    start_program(0);
    idle(4);
    if (entry->cause) {
      wait_halt(20000, EQR_STATE_ABORTED);
      expect_abort(entry->cause, (unsigned)probe_pc);
      lates += entry->cause == EQR_ABORT_LATE;
      orders += entry->cause == EQR_ABORT_ORDER;
    } else {
      wait_halt(20000, EQR_STATE_HALTED);
    }
    drain(20000);
  }
  expect_counter(EQR_ERR_LATE, (uint32_t)lates);
  expect_counter(EQR_ERR_ORDER, (uint32_t)orders);
  expect_counter(EQR_ERR_ABORTED, (uint32_t)(lates + orders));
  expect_reg(EQR_NEXT_SHOT, 0, 0xFFFFFFFFu);
  expected_records = 0;
}

static void finish_trigq_order(void) {
  for (int run = 0; run < ORDER_RUNS; run++) {
    const struct order_run *entry = &order_runs[run];
    int left = 0;
    for (int index = 0; index < ORDER_ENTRIES; index++) left += triggers_of(ORDER_CHANNEL, order_waveform(run, index));
    for (int probe = 0; probe < entry->probes; probe++)
      left += triggers_of(ORDER_CHANNEL, order_waveform(run, 8 + probe));
    if (entry->cause) {
      checkf(left == 0, "run %d: the abort discards every queued trigger, %d left", run, left);
      continue;
    }

    /* Every trigger leaves on its own time, so the queue was kept in time order */
    int64_t tref = trigger_time(ORDER_CHANNEL, order_waveform(run, 0)) - order_queue[0];
    for (int index = 1; index < ORDER_ENTRIES; index++) {
      int64_t seen = trigger_time(ORDER_CHANNEL, order_waveform(run, index));
      checkf(seen == tref + order_queue[index], "run %d: queued trigger %d at TREF + %lld, expected + %d", run, index,
             (long long)(seen - tref), order_queue[index]);
    }
    for (int probe = 0; probe < entry->probes; probe++) {
      int64_t seen = trigger_time(ORDER_CHANNEL, order_waveform(run, 8 + probe));
      checkf(seen == tref + entry->time[probe], "run %d: probe at TREF + %lld, expected + %d", run,
             (long long)(seen - tref), entry->time[probe]);
    }
    checkf(left == ORDER_ENTRIES + entry->probes, "run %d: %d triggers left, expected %d", run, left,
           ORDER_ENTRIES + entry->probes);
  }
  checkf(seen_triggers_on(READOUT_CHANNEL, -1, 0) == 0, "the MEASURE aborted for ORDER sends no readout");
}

/* Sorted insertion */
#define SORT_FIRST 60
#define SORT_SPACING 3
#define SORT_STALLED (SORT_FIRST + SORT_SPACING * 7 + 1)
#define SORT_MARK_TIME 130
#define SORT_MARK 0xF0
#define SORT_HOLD 200

/* Issue order of a full queue: alone, behind the last, in front of the head, between two, and so on */
static const int sort_scrambled[TRIGQ_DEPTH] = {8, 12, 2, 10, 0, 15, 5, 14, 1, 7, 13, 3, 11, 6, 9, 4};

/* Back-to-back run: the times in issue order, each TRIG executing at TREF + its PC */
#define STREAM_START_PC 3
#define STREAM_COUNT 10
static const int stream_extra[] = {30, 20};
static const int stream_tail[] = {17, 16, 18, 19};

#define STREAM_EXTRA ((int)(sizeof stream_extra / sizeof stream_extra[0]))
#define STREAM_TAIL ((int)(sizeof stream_tail / sizeof stream_tail[0]))
#define STREAM_HOLD 60

static int sort_time(int run, int index) {
  if (run == 0) return SORT_FIRST + SORT_SPACING * sort_scrambled[index];
  return SORT_FIRST + SORT_SPACING * (TRIGQ_DEPTH - 1 - index);
}

static void sort_full_run(int run) {
  uint64_t program[TRIGQ_DEPTH + 8];
  int count = 0;
  program[count++] = ins_setref(BASE_NOW, 0);
  for (int index = 0; index < TRIGQ_DEPTH; index++)
    program[count++] = trig(BASE_TREF, (uint32_t)sort_time(run, index), SORT_CHANNEL, 32 * run + index, index & 3);
  program[count++] = trig(BASE_TREF, SORT_STALLED, SORT_CHANNEL, 32 * run + TRIGQ_DEPTH, 1);
  program[count++] = ins_setref(BASE_NOW, 0);
  program[count++] = ins_waituntil(SORT_HOLD - 20);
  program[count++] = trig(BASE_TREF, SORT_HOLD, MARK_CHANNEL, SORT_MARK + run, 0);
  program[count++] = ins_halt();
  load_program(program, count);
  note(run == 0 ? "sixteen TRIGs out of time order, a seventeenth stalls and takes the freed entry"
                : "sixteen TRIGs in falling time order, a seventeenth stalls and takes the freed entry");
  start_program(0);
  idle(4);
  wait_halt(20000, EQR_STATE_HALTED);
  drain(20000);
}

static void sort_stream_run(void) {
  uint64_t program[STREAM_START_PC + STREAM_COUNT + STREAM_TAIL + 4];
  int count = 0;
  program[count++] = ins_setref(BASE_NOW, 0);
  for (int index = 0; index < STREAM_EXTRA; index++)
    program[count++] = trig(BASE_TREF, (uint32_t)stream_extra[index], SORT_CHANNEL, 0x80 + index, 0);
  for (int index = 0; index < STREAM_COUNT; index++) {
    int pc = count;
    program[count++] = trig(BASE_TREF, (uint32_t)(pc + 2), SORT_CHANNEL, 0x90 + index, index & 3);
  }
  for (int index = 0; index < STREAM_TAIL; index++)
    program[count++] = trig(BASE_TREF, (uint32_t)stream_tail[index], SORT_CHANNEL, 0xA0 + index, 0);
  program[count++] = ins_waituntil(STREAM_HOLD);
  program[count++] = ins_halt();
  load_program(program, count);
  note("a TRIG at now + 2 every cycle while the head leaves, then insertions in front of and behind the head");
  start_program(0);
  idle(4);
  wait_halt(20000, EQR_STATE_HALTED);
  drain(20000);
}

/* Consecutive run: a full queue of one trigger per cycle from TREF + 40, and three stalled TRIGs that
   take the entries freed at TREF + 40, 41 and 42 */
#define CHAIN_FIRST 40
#define CHAIN_STALLED 3
#define CHAIN_AFTER 20

static void sort_chain_run(void) {
  uint64_t program[TRIGQ_DEPTH + CHAIN_STALLED + 6];
  int count = 0;
  program[count++] = ins_setref(BASE_NOW, 0);
  for (int index = 0; index < TRIGQ_DEPTH; index++) {
    int slot = index & 1 ? index / 2 : TRIGQ_DEPTH - 1 - index / 2;
    program[count++] = trig(BASE_TREF, (uint32_t)(CHAIN_FIRST + slot), SORT_CHANNEL, 0xC0 + slot, slot & 3);
  }
  for (int index = 0; index < CHAIN_STALLED; index++)
    program[count++] = trig(BASE_TREF, (uint32_t)(CHAIN_FIRST + CHAIN_AFTER + index), SORT_CHANNEL, 0xD0 + index, 0);
  program[count++] = ins_setref(BASE_NOW, 0);
  program[count++] = ins_waituntil(SORT_HOLD - 20);
  program[count++] = trig(BASE_TREF, SORT_HOLD, MARK_CHANNEL, SORT_MARK + 2, 0);
  program[count++] = ins_halt();
  load_program(program, count);
  note("three TRIGs stalled on a full queue take the entries freed in three consecutive cycles");
  start_program(0);
  idle(4);
  wait_halt(20000, EQR_STATE_HALTED);
  drain(20000);
}

static void build_trigq_sorted(void) {
  load_calibration();
  sort_full_run(0);
  sort_full_run(1);
  sort_stream_run();
  sort_chain_run();
  expect_counter(EQR_ERR_LATE, 0);
  expect_counter(EQR_ERR_ORDER, 0);
  expect_counter(EQR_ERR_ABORTED, 0);
  expected_records = 0;
}

static void finish_trigq_sorted(void) {
  for (int run = 0; run < 2; run++) {
    int64_t first = trigger_time(SORT_CHANNEL, 32 * run + (run == 0 ? 4 : TRIGQ_DEPTH - 1));
    if (first < 0) {
      checkf(0, "run %d: head trigger never left", run);
      continue;
    }
    int64_t tref = first - SORT_FIRST;
    for (int index = 0; index < TRIGQ_DEPTH; index++) {
      int64_t seen = trigger_time(SORT_CHANNEL, 32 * run + index);
      checkf(seen == tref + sort_time(run, index), "run %d: trigger issued %d at TREF + %lld, expected + %d", run, index,
             (long long)(seen - tref), sort_time(run, index));
    }
    int64_t stalled = trigger_time(SORT_CHANNEL, 32 * run + TRIGQ_DEPTH);
    checkf(stalled == tref + SORT_STALLED, "run %d: stalled TRIG leaves at TREF + %lld, expected + %d", run,
           (long long)(stalled - tref), SORT_STALLED);

    /* The SETREF after the stalled TRIG runs in the cycle after it */
    int64_t mark = trigger_time(MARK_CHANNEL, SORT_MARK + run);
    checkf(mark - SORT_HOLD - 1 - tref == SORT_FIRST,
           "run %d: stalled TRIG executes at TREF + %lld, the cycle stamped with the head's time TREF + %d", run,
           (long long)(mark - SORT_HOLD - 1 - tref), SORT_FIRST);
  }

  int64_t tref = trigger_time(SORT_CHANNEL, 0x80) - stream_extra[0];
  for (int index = 1; index < STREAM_EXTRA; index++)
    checkf(trigger_time(SORT_CHANNEL, 0x80 + index) == tref + stream_extra[index], "stream run: early TRIG %d on time",
           index);
  for (int index = 0; index < STREAM_COUNT; index++) {
    int64_t seen = trigger_time(SORT_CHANNEL, 0x90 + index);
    int want = STREAM_START_PC + index + 2;
    checkf(seen == tref + want, "stream run: TRIG at now + 2 from PC %d at TREF + %lld, expected + %d",
           STREAM_START_PC + index, (long long)(seen - tref), want);
  }
  for (int index = 0; index < STREAM_TAIL; index++) {
    int64_t seen = trigger_time(SORT_CHANNEL, 0xA0 + index);
    checkf(seen == tref + stream_tail[index], "stream run: late insertion %d at TREF + %lld, expected + %d", index,
           (long long)(seen - tref), stream_tail[index]);
  }

  tref = trigger_time(SORT_CHANNEL, 0xC0) - CHAIN_FIRST;
  for (int slot = 1; slot < TRIGQ_DEPTH; slot++)
    checkf(trigger_time(SORT_CHANNEL, 0xC0 + slot) == tref + CHAIN_FIRST + slot, "chain run: queued trigger %d on time",
           slot);
  for (int index = 0; index < CHAIN_STALLED; index++)
    checkf(trigger_time(SORT_CHANNEL, 0xD0 + index) == tref + CHAIN_FIRST + CHAIN_AFTER + index,
           "chain run: stalled TRIG %d on time", index);

  /* The last stalled TRIG executes at TREF + 42 and the SETREF after it one cycle later */
  int64_t mark = trigger_time(MARK_CHANNEL, SORT_MARK + 2);
  checkf(mark - SORT_HOLD - 1 - tref == CHAIN_FIRST + CHAIN_STALLED - 1,
         "chain run: last stalled TRIG executes at TREF + %lld, expected + %d", (long long)(mark - SORT_HOLD - 1 - tref),
         CHAIN_FIRST + CHAIN_STALLED - 1);
}

/* ORDER against every position of a queue of fifteen, issued out of order */
#define SWEEP_ENTRIES (TRIGQ_DEPTH - 1)
#define SWEEP_FIRST 100
#define SWEEP_SPACING 5
#define SWEEP_PC (SWEEP_ENTRIES + 1)

static void build_trigq_order_sweep(void) {
  load_calibration();
  for (int position = 0; position < SWEEP_ENTRIES; position++) {
    uint64_t program[SWEEP_ENTRIES + 4];
    int count = 0;
    program[count++] = ins_setref(BASE_NOW, 0);
    for (int index = 0; index < TRIGQ_DEPTH; index++) {
      if (sort_scrambled[index] == SWEEP_ENTRIES) continue;
      int slot = sort_scrambled[index];
      program[count++] = trig(BASE_TREF, (uint32_t)(SWEEP_FIRST + SWEEP_SPACING * slot), ORDER_CHANNEL,
                                  16 * position + slot, 0);
    }
    program[count++] = trig(BASE_TREF, (uint32_t)(SWEEP_FIRST + SWEEP_SPACING * position), ORDER_CHANNEL,
                                16 * position + SWEEP_ENTRIES, 0);
    program[count++] = ins_halt();
    load_program(program, count);

    static char titles[SWEEP_ENTRIES][64];
    snprintf(titles[position], sizeof titles[position], "TRIG on the time of queue position %d aborts ORDER", position);
    note(titles[position]);
    start_program(0);
    idle(4);
    wait_halt(20000, EQR_STATE_ABORTED);
    expect_abort(EQR_ABORT_ORDER, SWEEP_PC);
    drain(20000);
  }
  expect_counter(EQR_ERR_ORDER, SWEEP_ENTRIES);
  expect_counter(EQR_ERR_LATE, 0);
  expect_counter(EQR_ERR_ABORTED, SWEEP_ENTRIES);
  expected_records = 0;
}

static void finish_trigq_order_sweep(void) {
  int left = 0;
  for (int index = 0; index < seen_trigger_count(); index++) left += seen_trigger_at(index)->channel == ORDER_CHANNEL;
  checkf(left == 0, "every abort discards the whole queue, %d triggers left", left);
}

/* Stalls on a full queue holding TREF + 40 to 55, one entry per cycle, issued out of order. The head
   leaves at E - 1 and frees its entry for E, where E = TREF + 40 */
#define STALL_FIRST 40
#define STALL_PC (TRIGQ_DEPTH + 1)
#define STALL_MARK 0xE0
#define STALL_MARK_TIME 70
#define STALL_HOLD 100

struct stall_run {
  int time;
  int measure;
  unsigned cause;
  int left;
  int execute;
  int stop_lead;
  const char *title;
};

/* left is the number of queued triggers that leave, execute the cycle the request is accepted in. A
   host stop with idle(stop_lead) after the START write takes effect at TREF + stop_lead, and an abort in
   that cycle wins over it, so the pair of stop runs shows the LATE abort of a request for E - 5 at
   exactly E - 6 while no entry frees */
static const struct stall_run stall_runs[] = {
    {STALL_FIRST + 1, 0, EQR_ABORT_LATE, 1, 0, 0, "stalled TRIG for E + 1, taken, aborts LATE at E as an entry frees"},
    {STALL_FIRST + 1, 1, EQR_ABORT_LATE, 1, 0, 0, "stalled MEASURE for E + 1 aborts LATE at E as an entry frees"},
    {STALL_FIRST + 2, 0, EQR_ABORT_ORDER, 1, 0, 0, "stalled TRIG for a taken E + 2 aborts ORDER at E"},
    {STALL_FIRST + 2, 1, EQR_ABORT_ORDER, 1, 0, 0, "stalled MEASURE for a taken E + 2 aborts ORDER at E"},
    {STALL_FIRST + 16, 0, 0, TRIGQ_DEPTH, STALL_FIRST, 0, "stalled TRIG for E + 16 is accepted at E behind the last"},
    {STALL_FIRST + 16, 1, 0, TRIGQ_DEPTH, STALL_FIRST, 0, "stalled MEASURE for E + 16 is accepted at E"},
    {STALL_FIRST, 0, EQR_ABORT_LATE, 0, 0, 0, "stalled TRIG for E aborts LATE at E - 1, discarding the leaving head"},
    {STALL_FIRST - 5, 0, EQR_ABORT_LATE, 0, 0, 0, "stalled TRIG for E - 5 aborts LATE with the queue still full"},
    {STALL_FIRST - 5, 0, 0, 0, 0, STALL_FIRST - 7, "host stop at E - 7 finds the TRIG for E - 5 still stalled"},
    {STALL_FIRST - 5, 0, EQR_ABORT_LATE, 0, 0, STALL_FIRST - 6, "host stop at E - 6 meets the LATE abort, which wins"},
    {STALL_FIRST - 5, 1, EQR_ABORT_LATE, 0, 0, STALL_FIRST - 6, "host stop at E - 6 meets the LATE abort of a MEASURE"},
};

#define STALL_RUNS ((int)(sizeof stall_runs / sizeof stall_runs[0]))

static int stall_slot(int index) { return index & 1 ? index / 2 : TRIGQ_DEPTH - 1 - index / 2; }

static void build_trigq_stall(void) {
  load_calibration();
  int mask = all_tones(scenario_tones);
  int lates = 0;
  int orders = 0;
  int measures = 0;

  for (int run = 0; run < STALL_RUNS; run++) {
    const struct stall_run *entry = &stall_runs[run];
    uint64_t program[TRIGQ_DEPTH + 8];
    int count = 0;
    program[count++] = ins_setref(BASE_NOW, 0);
    for (int index = 0; index < TRIGQ_DEPTH; index++)
      program[count++] = trig(BASE_TREF, (uint32_t)(STALL_FIRST + stall_slot(index)), STALL_CHANNEL,
                                  16 * run + stall_slot(index), index & 3);
    program[count++] = entry->measure ? ins_measure(BASE_TREF, (uint32_t)entry->time, 2, 0, mask, TRIGQ_LENGTH)
                                      : trig(BASE_TREF, (uint32_t)entry->time, REQUEST_CHANNEL, run, 2);
    program[count++] = ins_setref(BASE_NOW, 0);
    program[count++] = ins_waituntil(STALL_MARK_TIME - 10);
    program[count++] = trig(BASE_TREF, STALL_MARK_TIME, MARK_CHANNEL, STALL_MARK + run, 0);
    program[count++] = ins_waituntil(STALL_HOLD);
    program[count++] = ins_halt();
    load_program(program, count);

    note(entry->title);
    write_reg(EQR_IRQ_STATUS, 0x3Fu);
    start_program(0);
    if (entry->stop_lead) {
      idle(entry->stop_lead);
      write_reg(EQR_CTRL, EQR_CTRL_STOP);
      idle(20);
      expect_status(entry->cause ? EQR_STATE_ABORTED : EQR_STATE_STOPPED, entry->cause, STALL_PC);
      expect_reg(EQR_IRQ_STATUS, entry->cause ? EQR_IRQ_ABORT : EQR_IRQ_STOPPED, EQR_IRQ_ABORT | EQR_IRQ_STOPPED);
      lates += entry->cause == EQR_ABORT_LATE;
    } else if (entry->cause) {
      idle(4);
      wait_halt(20000, EQR_STATE_ABORTED);
      expect_abort(entry->cause, STALL_PC);
      lates += entry->cause == EQR_ABORT_LATE;
      orders += entry->cause == EQR_ABORT_ORDER;
    } else {
      idle(4);
      wait_halt(20000, EQR_STATE_HALTED);
      measures += entry->measure;
    }
    drain(20000);
  }
  expect_counter(EQR_ERR_LATE, (uint32_t)lates);
  expect_counter(EQR_ERR_ORDER, (uint32_t)orders);
  expect_counter(EQR_ERR_ABORTED, (uint32_t)(lates + orders));
  expect_reg(EQR_NEXT_SHOT, (uint32_t)measures, 0xFFFFFFFFu);
  expected_records = measures * scenario_tones;
}

static void finish_trigq_stall(void) {
  int readouts = 0;
  for (int run = 0; run < STALL_RUNS; run++) {
    const struct stall_run *entry = &stall_runs[run];
    int64_t first = trigger_time(STALL_CHANNEL, 16 * run);
    int left = 0;
    for (int slot = 0; slot < TRIGQ_DEPTH; slot++) left += triggers_of(STALL_CHANNEL, 16 * run + slot);
    checkf(left == entry->left, "run %d: %d queued triggers left, expected %d", run, left, entry->left);
    if (entry->left > 0) {
      /* The triggers that leave are the earliest, each on its own time */
      int64_t tref = first - STALL_FIRST;
      for (int slot = 0; slot < TRIGQ_DEPTH; slot++) {
        int64_t seen = trigger_time(STALL_CHANNEL, 16 * run + slot);
        if (slot < entry->left)
          checkf(first >= 0 && seen == tref + STALL_FIRST + slot, "run %d: queued trigger %d at TREF + %lld", run,
                 slot, (long long)(seen - tref));
      }
    }

    int64_t request = entry->measure ? -1 : trigger_time(REQUEST_CHANNEL, run);
    if (entry->measure && entry->cause == 0) {
      request = readout_time(readouts++);
      check_run_shot((unsigned)(readouts - 1));
    }
    int64_t mark = trigger_time(MARK_CHANNEL, STALL_MARK + run);
    if (entry->cause || entry->stop_lead) {
      checkf(request < 0 && mark < 0, "run %d: the aborted request and everything after it never leave", run);
      continue;
    }
    int64_t tref = first - STALL_FIRST;
    checkf(first >= 0 && request == tref + entry->time, "run %d: stalled request leaves at TREF + %lld, expected + %d",
           run, (long long)(request - tref), entry->time);
    checkf(first >= 0 && mark - STALL_MARK_TIME - 1 - tref == entry->execute,
           "run %d: stalled request executes at TREF + %lld, expected + %d", run,
           (long long)(mark - STALL_MARK_TIME - 1 - tref), entry->execute);
  }
  checkf(seen_triggers_on(READOUT_CHANNEL, -1, 0) == readouts, "only the accepted MEASURE sends a readout trigger");
}

/* Discard at a host stop, a program abort and a timebase jump. With idle(lead) after the START write,
   a stop or the effect of a jump falls on the cycle of instruction lead, counted from PC 0 */
#define STOP_LEAD 5
#define STOP_HOLD 60

/* Times after TREF, which instruction 0 sets to its own cycle c0. Z moves to the output register at
   c0 + 4 and leaves, A is the head moving out in the stop cycle, E is inserted in the stop cycle */
static const int stop_times[] = {5, 6, 30, 9};
#define STOP_TRIGGERS ((int)(sizeof stop_times / sizeof stop_times[0]))
static const int stop_pcs[] = {1, 2, 3, 5};

/* MEASURE run: shot 0 leaves before the stop, shot 1 is queued and shot 2 is armed in the stop cycle */
static const int stop_readouts[] = {5, 80, 120};

#define ABORT_FIRST 20
#define ABORT_PROBE 25
#define ABORT_PC (TRIGQ_DEPTH + 2)

/* Jump run. The halted block jumps to JUMP_BASE and starts k cycles later, so c0 has the timestamp
   JUMP_BASE + k + 6. The jump lands on J = c0 + lead - 2 and moves the clock JUMP_SKIP cycles ahead, so
   J has the timestamp N = T0 + lead - 2 + JUMP_SKIP */
#define JUMP_BASE 0x00300000u
#define JUMP_SETTLE 8
#define JUMP_LEAD 12
#define JUMP_SKIP 20
#define JUMP_T0 (JUMP_BASE + JUMP_SETTLE + 6)
#define JUMP_OFFSET (JUMP_LEAD - 2 + JUMP_SKIP)
#define JUMP_NEW (JUMP_T0 + JUMP_OFFSET)
#define JUMP_ABORT_PC 6

struct jump_trigger {
  int pc;
  int after_jump;
  int leaves;
};

/* Times are N + after_jump. PC 4, 5 and 6 execute at J, J + 1 and J + 2, each at now + 2 */
static const struct jump_trigger jump_triggers[] = {
    {1, 1, 1},
    {2, 9, 0},
    {4, 2, 1},
    {5, 3, 0},
    {6, 4, 0},
};

#define JUMP_TRIGGERS ((int)(sizeof jump_triggers / sizeof jump_triggers[0]))

static uint64_t jump_trig(int index) {
  return trig(BASE_TREF, (uint32_t)(JUMP_OFFSET + jump_triggers[index].after_jump), DISCARD_CHANNEL, 0x40 + index,
                  0);
}

static void build_trigq_discard(void) {
  load_calibration();
  int mask = all_tones(scenario_tones);

  note("host stop in the cycle the head moves out and a TRIG is inserted");
  uint64_t stop_program[] = {
      ins_setref(BASE_NOW, 0),
      trig(BASE_TREF, (uint32_t)stop_times[0], DISCARD_CHANNEL, 0, 0),
      trig(BASE_TREF, (uint32_t)stop_times[1], DISCARD_CHANNEL, 1, 0),
      trig(BASE_TREF, (uint32_t)stop_times[2], DISCARD_CHANNEL, 2, 0),
      ins_set(FILLER_REG, 1),
      trig(BASE_TREF, (uint32_t)stop_times[3], DISCARD_CHANNEL, 3, 0),
      ins_waituntil(STOP_HOLD),
      ins_halt(),
  };
  load_program(stop_program, (int)(sizeof stop_program / sizeof stop_program[0]));
  start_program(0);
  idle(STOP_LEAD);
  write_reg(EQR_CTRL, EQR_CTRL_STOP);
  idle(20);
  expect_status(EQR_STATE_STOPPED, 0, STOP_LEAD);
  expect_reg(EQR_IRQ_STATUS, EQR_IRQ_STOPPED, EQR_IRQ_STOPPED | EQR_IRQ_ABORT | EQR_IRQ_HALT);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
  drain(20000);

  note("host stop in the cycle a MEASURE arms, with a readout queued");
  uint64_t measure_program[] = {
      ins_setref(BASE_NOW, 0),
      ins_measure(BASE_TREF, (uint32_t)stop_readouts[0], 0, 0, mask, TRIGQ_LENGTH),
      ins_measure(BASE_TREF, (uint32_t)stop_readouts[1], 0, 1, mask, TRIGQ_LENGTH),
      ins_set(FILLER_REG, 1),
      ins_set(FILLER_REG, 2),
      ins_measure(BASE_TREF, (uint32_t)stop_readouts[2], 0, 2, mask, TRIGQ_LENGTH),
      ins_waituntil(STOP_HOLD * 3),
      ins_halt(),
  };
  load_program(measure_program, (int)(sizeof measure_program / sizeof measure_program[0]));
  start_program(0);
  idle(STOP_LEAD);
  write_reg(EQR_CTRL, EQR_CTRL_STOP);
  idle(20);
  expect_status(EQR_STATE_STOPPED, 0, STOP_LEAD);
  expect_reg(EQR_NEXT_SHOT, 3, 0xFFFFFFFFu);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
  drain(20000);

  note("ORDER abort with fifteen triggers queued and one in the output register");
  uint64_t abort_program[TRIGQ_DEPTH + 6];
  int count = 0;
  abort_program[count++] = ins_setref(BASE_NOW, 0);
  for (int index = 0; index < TRIGQ_DEPTH; index++)
    abort_program[count++] =
        trig(BASE_TREF, (uint32_t)(ABORT_FIRST + stall_slot(index)), DISCARD_CHANNEL, 0x20 + stall_slot(index), 0);
  abort_program[count++] = ins_waituntil(ABORT_FIRST - 1);
  abort_program[count++] = trig(BASE_TREF, ABORT_PROBE, DISCARD_CHANNEL, 0x30, 0);
  abort_program[count++] = ins_halt();
  load_program(abort_program, count);
  start_program(0);
  idle(4);
  wait_halt(20000, EQR_STATE_ABORTED);
  expect_abort(EQR_ABORT_ORDER, ABORT_PC);
  drain(20000);

  uint64_t jump_program[] = {
      ins_setref(BASE_NOW, 0),
      jump_trig(0),
      jump_trig(1),
      ins_waituntil(JUMP_LEAD - 3),
      jump_trig(2),
      jump_trig(3),
      jump_trig(4),
      ins_waituntil(STOP_HOLD),
      ins_halt(),
  };
  load_program(jump_program, (int)(sizeof jump_program / sizeof jump_program[0]));
  note("timebase jump with triggers timed for the two cycles after it, and one inserted in the abort cycle");
  jump_timebase(JUMP_BASE);
  idle(JUMP_SETTLE);
  start_program(0);
  idle(JUMP_LEAD);
  jump_timebase(JUMP_NEW);
  idle(20);
  wait_halt(20000, EQR_STATE_ABORTED);
  expect_abort(EQR_ABORT_TIMEBASE, JUMP_ABORT_PC);
  drain(20000);

  expect_counter(EQR_ERR_TIMEBASE, 2);
  expect_counter(EQR_ERR_ORDER, 1);
  expect_counter(EQR_ERR_LATE, 0);
  expect_counter(EQR_ERR_ABORTED, 2);
  expected_records = 3 * scenario_tones;
}

static void finish_trigq_discard(void) {
  /* Host stop: only the trigger already in the output register leaves */
  checkf(trigger_time(DISCARD_CHANNEL, 0) >= 0, "stop run: trigger in the output register leaves");
  for (int index = 1; index < STOP_TRIGGERS; index++)
    checkf(trigger_time(DISCARD_CHANNEL, index) < 0, "stop run: trigger of PC %d for TREF + %d is discarded",
           stop_pcs[index], stop_times[index]);

  /* Stop with readouts: shot 0 runs, shot 1 and the shot armed in the stop cycle are ABORTED */
  int readouts = seen_triggers_on(READOUT_CHANNEL, -1, 0);
  checkf(readouts == 1, "stop run: %d readout triggers left, expected 1", readouts);
  check_run_shot(0);
  check_null_shot(1, EQR_FLAG_ABORTED);
  check_null_shot(2, EQR_FLAG_ABORTED);

  /* ORDER abort: the head left before the abort, the fifteen behind it are discarded */
  int left = 0;
  for (int slot = 0; slot < TRIGQ_DEPTH; slot++) left += triggers_of(DISCARD_CHANNEL, 0x20 + slot);
  checkf(left == 1 && trigger_time(DISCARD_CHANNEL, 0x20) >= 0, "abort run: %d queued triggers left, expected the head",
         left);
  checkf(trigger_time(DISCARD_CHANNEL, 0x30) < 0, "abort run: the ORDER trigger never leaves");

  /* Jump: triggers due in the two cycles after the jump leave on the new timebase */
  for (int index = 0; index < JUMP_TRIGGERS; index++) {
    const struct jump_trigger *entry = &jump_triggers[index];
    int64_t seen = trigger_time(DISCARD_CHANNEL, 0x40 + index);
    int64_t due = (int64_t)JUMP_NEW + entry->after_jump;
    if (entry->leaves)
      checkf(seen == due, "jump run: trigger of PC %d due at N + %d left at N + %lld", entry->pc, entry->after_jump,
             (long long)(seen - JUMP_NEW));
    else
      checkf(seen < 0, "jump run: trigger of PC %d due at N + %d is discarded", entry->pc, entry->after_jump);
  }
}

/* Top of the timestamp range. The block leaves reset at the top and only writes precede the START
   write, so its cycle is known. WAITUNTIL puts PC 1 at 2^48 - 5, and the clock jumps low in the cycle
   after 2^48 - 1, so it never wraps */
#define TOP_TREF_AHEAD 64
#define TOP_WAIT (TOP_TREF_AHEAD - 6)
#define TOP_LOW 0x00400000u

static int top_late;

static void top_run(int late) {
  uint64_t accept[] = {
      ins_waituntil(TOP_WAIT),
      trig(BASE_TREF, TOP_WAIT + 3, TOP_CHANNEL, 0, 0),
      trig(BASE_RTIME, TOP_WAIT + 4, TOP_CHANNEL, 1, 1),
      trig(BASE_NOW, TOP_WAIT + 5, TOP_CHANNEL, 2, 2),
      ins_halt(),
  };
  uint64_t reject[] = {
      ins_waituntil(TOP_WAIT),
      trig(BASE_TREF, TOP_WAIT + 3, TOP_CHANNEL, 0, 0),
      trig(BASE_RTIME, TOP_WAIT + 4, TOP_CHANNEL, 1, 1),
      ins_set(FILLER_REG, 1),
      trig(3, TOP_WAIT + 5, TOP_CHANNEL, 3, 3),
      ins_halt(),
  };
  const uint64_t *program = late ? reject : accept;
  int words = late ? (int)(sizeof reject / sizeof reject[0]) : (int)(sizeof accept / sizeof accept[0]);

  /* Writes from the first operation on: the program, START_PC and START */
  int writes = 2 * words + 2;
  int64_t start_done = BENCH_FIRST_OP + ACCESS_CYCLES * writes - 1;
  default_stim(1, TRIGQ_LENGTH);
  stim.ts_start = TOP_TS - TOP_TREF_AHEAD - (start_done + 1);
  top_late = late;

  note(late ? "TRIG at now + 1 = 2^48 - 1 aborts LATE" : "TRIGs at now + 2 up to 2^48 - 1 are accepted");
  load_program(program, words);
  start_program(0);

  /* TREF is 2^48 - 64 in the cycle after the START write, and 2^48 comes 64 cycles later */
  expect_counter(EQR_ERR_TIMEBASE, 0);
  idle(TOP_TREF_AHEAD - ACCESS_CYCLES);
  jump_timebase(TOP_LOW);
  idle(20);
  if (late) {
    expect_abort(EQR_ABORT_LATE, 4);
  } else {
    expect_reg(EQR_STATUS, EQR_STATE_HALTED, EQR_STATUS_STATE_MASK);
  }
  expect_counter(EQR_ERR_TIMEBASE, 1);
  expect_counter(EQR_ERR_LATE, (uint32_t)late);
  drain(20000);
  expected_records = 0;
}

static void build_trigq_top_accept(void) { top_run(0); }
static void build_trigq_top_late(void) { top_run(1); }

static void finish_trigq_top(void) {
  static const int64_t due[] = {TOP_TS - 3, TOP_TS - 2, TOP_TS - 1, TOP_TS - 1};
  for (int index = 0; index < 4; index++) {
    int64_t seen = trigger_time(TOP_CHANNEL, index);
    int leaves = top_late ? index < 2 : index < 3;
    if (leaves)
      checkf(seen == due[index], "trigger %d at 2^48 - %lld, expected 2^48 - %lld", index, (long long)(TOP_TS - seen),
             (long long)(TOP_TS - due[index]));
    else
      checkf(seen < 0, "trigger %d never leaves", index);
  }
}

const struct scenario eqr_trigq_scenarios[] = {
    {"trigq_edges", build_trigq_edges, finish_trigq_edges},
    {"trigq_order", build_trigq_order, finish_trigq_order},
    {"trigq_order_sweep", build_trigq_order_sweep, finish_trigq_order_sweep},
    {"trigq_sorted", build_trigq_sorted, finish_trigq_sorted},
    {"trigq_stall", build_trigq_stall, finish_trigq_stall},
    {"trigq_discard", build_trigq_discard, finish_trigq_discard},
    {"trigq_top_accept", build_trigq_top_accept, finish_trigq_top},
    {"trigq_top_late", build_trigq_top_late, finish_trigq_top},
};

const int eqr_trigq_scenario_count = (int)(sizeof eqr_trigq_scenarios / sizeof eqr_trigq_scenarios[0]);
