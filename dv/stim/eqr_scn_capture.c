/* Eder-QRS capture and stream share scenarios */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_scn_lib.h"

#define HEADER_LOG 4096
#define ROWS_PER_PACKET 16
#define MID_LENGTH (EQR_MAX_WINDOW < 128 ? EQR_MAX_WINDOW : 128)

struct capture_header {
  unsigned shot;
  int first_row;
  int beats;
  int last;
};

static struct capture_header headers[HEADER_LOG];
static int header_count;
static int packet_is_last;

/* Records that became whole in the record FIFO during a capture packet, by beats of it already taken */
#define PACKET_BEATS (1 + 2 * ROWS_PER_PACKET)
static int whole_at_phase[PACKET_BEATS + 1];
static int capture_ends;
static int capture_ends_waiting;

/* Ends of capture packets that another packet of the same window follows, by cycles since the oldest
   record not yet taken by the sink was started */
#define EDGE_AGES 8
static int ends_at_age[EDGE_AGES];

/* Expected capture outcome per shot: 1 sent, 0 dropped */
static int capture_shots;
static int capture_kept[16];
static int capture_length;

void eqr_scn_capture_header(uint64_t beat) {
  packet_is_last = (int)(beat >> 7) & 1;
  if (header_count >= HEADER_LOG) return;
  headers[header_count++] = (struct capture_header){
      (unsigned)(beat >> 8) & 0xFFFFu, (int)(beat >> 24) & 0x1FF, (int)((beat >> 33) & 0x3F) + 1,
      (int)(beat >> 7) & 1};
}

void capture_log_clear(void) { header_count = 0; }

void eqr_scn_record_whole(int phase) {
  if (phase >= 1 && phase <= PACKET_BEATS) whole_at_phase[phase]++;
}

void eqr_scn_capture_end(int record_waiting) {
  int age = eqr_model_record_age();
  capture_ends++;
  capture_ends_waiting += record_waiting != 0;
  if (!packet_is_last && age >= 0 && age < EDGE_AGES) ends_at_age[age]++;
}

/* Packets seen for a shot since the log was cleared */
int capture_packets_of(unsigned shot) {
  int count = 0;
  for (int index = 0; index < header_count; index++) count += headers[index].shot == shot;
  return count;
}

static void capture_open(int length) {
  header_count = 0;
  capture_shots = 0;
  capture_length = length;
  memset(capture_kept, 0, sizeof capture_kept);
}

static uint64_t ins_measure_capture(uint32_t t, int offset, int reg, int tones, int length) {
  return ins_measure(BASE_TREF, t, offset, reg, tones, length) | EQR_F_CAPTURE(1);
}

/* Cable delay of 6 cycles and 1 sample, swapped in on its own */
static void set_delay(void) {
  write_reg(EQR_DELAY, 6u | 1u << 8);
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  idle(8);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
}

/* Check the packet headers of every shot against the expected outcome */
static void check_captures(void) {
  int packets = (capture_length + ROWS_PER_PACKET - 1) / ROWS_PER_PACKET;
  int seen_per_shot[16] = {0};
  int bad = 0;
  for (int index = 0; index < header_count; index++) {
    const struct capture_header *entry = &headers[index];
    if (entry->shot >= 16) {
      bad++;
      continue;
    }
    int packet = seen_per_shot[entry->shot]++;
    int rows = capture_length - packet * ROWS_PER_PACKET;
    if (rows > ROWS_PER_PACKET) rows = ROWS_PER_PACKET;
    if (entry->first_row != packet * ROWS_PER_PACKET || entry->beats != 2 * rows ||
        entry->last != (packet == packets - 1)) {
      if (bad < 8)
        report("shot %u packet %d: first row %d, %d beats, last %d; expected row %d, %d beats, last %d",
               entry->shot, packet, entry->first_row, entry->beats, entry->last, packet * ROWS_PER_PACKET,
               2 * rows, packet == packets - 1);
      bad++;
    }
  }
  checkf(bad == 0, "%d capture packet headers out of place", bad);
  for (int shot = 0; shot < capture_shots; shot++)
    checkf(seen_per_shot[shot] == (capture_kept[shot] ? packets : 0), "shot %d: %d capture packets, expected %d",
           shot, seen_per_shot[shot], capture_kept[shot] ? packets : 0);
  report("%d capture packets of %d rows per window seen", header_count, capture_length);
}

/* Full-length windows starting on every sample of a cycle */
static void build_capture_unaligned(void) {
  int tones = EQR_NUM_TONES;
  int length = EQR_MAX_WINDOW;
  int period = 4 * length + 200;
  default_stim(tones, length);
  capture_open(length);
  set_delay();

  uint64_t program[24];
  int pc = 0;
  program[pc++] = ins_setref(BASE_NOW, 48);
  for (int offset = 0; offset < 4; offset++) {
    program[pc++] = ins_measure_capture(0, offset, 0, all_tones(tones), length);
    int wait_at = pc;
    program[pc++] = ins_wait(0, all_tones(tones), (uint32_t)(2 * period), wait_at + 2);
    program[pc] = ins_branch(0, 0, 0, EQR_POLICY_DEFAULT, pc + 1, pc + 1);
    pc++;
    program[pc++] = ins_setref(BASE_TREF, (uint32_t)period);
    capture_kept[capture_shots++] = 1;
  }
  program[pc++] = ins_halt();
  load_program(program, pc);
  write_reg(EQR_START_PC, 0);
  note("four windows of MAX_WINDOW cycles, first sample 1, 2, 3 and 0 modulo 4");
  run_to_halt(8 * period, EQR_STATE_HALTED);
  drain(4 * period);
  expect_reg(EQR_ERR(EQR_ERR_CAPTURE_DROP), 0, 0xFFFFFFFFu);
  expected_records = 4 * tones;
}

/* Sink stalled: captures drop, records wait in the FIFO */
static void build_capture_stall(void) {
  int tones = EQR_NUM_TONES;
  int length = MID_LENGTH;
  int stalled_shots = 6;
  default_stim(tones, length);
  capture_open(length);
  set_delay();

  uint64_t program[] = {
      ins_set(1, stalled_shots),
      ins_setref(BASE_NOW, 48),
      ins_measure_capture(0, 1, 0, all_tones(tones), length),
      ins_setref(BASE_TREF, (uint32_t)(length + 100)),
      ins_loop(1, 2),
      ins_halt(),
  };
  load_program(program, 6);
  write_reg(EQR_START_PC, 0);
  sink(0);
  note("six captures with the sink stalled");
  run_to_halt(10 * (length + 100) + 2000, EQR_STATE_HALTED);
  idle(stalled_shots * (length + 100) + 400);
  expect_reg(EQR_ERR(EQR_ERR_CAPTURE_DROP), (uint32_t)(stalled_shots - 1), 0xFFFFFFFFu);
  capture_kept[capture_shots++] = 1;
  for (int shot = 1; shot < stalled_shots; shot++) capture_kept[capture_shots++] = 0;

  note("sink released, then two captures far apart");
  sink(100);
  drain(20000);
  uint64_t spaced[] = {
      ins_set(1, 2),
      ins_setref(BASE_NOW, 48),
      ins_measure_capture(0, 2, 0, all_tones(tones), length),
      ins_setref(BASE_TREF, (uint32_t)(4 * length + 200)),
      ins_loop(1, 2),
      ins_halt(),
  };
  load_program(spaced, 6);
  run_to_halt(20 * length + 2000, EQR_STATE_HALTED);
  drain(20000);
  capture_kept[capture_shots++] = 1;
  capture_kept[capture_shots++] = 1;
  expect_reg(EQR_ERR(EQR_ERR_CAPTURE_DROP), (uint32_t)(stalled_shots - 1), 0xFFFFFFFFu);
  expected_records = (stalled_shots + 2) * tones;
}

/* Two windows back to back: the second finds the buffer busy */
static void build_capture_back_to_back(void) {
  int tones = EQR_NUM_TONES;
  int length = MID_LENGTH;
  default_stim(tones, length);
  capture_open(length);
  set_delay();

  uint64_t program[] = {
      ins_setref(BASE_NOW, 48),
      ins_measure_capture(0, 3, 0, all_tones(tones), length),
      ins_setref(BASE_TREF, (uint32_t)length),
      ins_measure_capture(0, 3, 1, all_tones(tones), length),
      ins_setref(BASE_TREF, (uint32_t)(4 * length + 300)),
      ins_measure_capture(0, 3, 2, all_tones(tones), length),
      ins_wait(2, all_tones(tones), (uint32_t)(8 * length), 7),
      ins_halt(),
  };
  load_program(program, 8);
  write_reg(EQR_START_PC, 0);
  note("back-to-back captures, then one after the buffer is free");
  run_to_halt(20 * length + 2000, EQR_STATE_HALTED);
  drain(20000);
  expect_reg(EQR_ERR(EQR_ERR_CAPTURE_DROP), 1, 0xFFFFFFFFu);
  capture_kept[capture_shots++] = 1;
  capture_kept[capture_shots++] = 0;
  capture_kept[capture_shots++] = 1;
  expected_records = 3 * tones;
}

static void finish_capture(void) { check_captures(); }

/* Captures with kernels and calibration written, so that the model follows every record. Even tones get a
   wide guard and odd tones a small radius, so that GUARD and OUTLIER are frequent and irq_o follows ERROR. A
   build with one tone gets both on tone 0. */
#define CALIBRATED_GUARD_SCALE 8
#define CALIBRATED_RADIUS_DIVISOR 4
#define CALIBRATED_BURSTS 0x22u
#define CALIBRATED_GAPS 0x104u
#define CALIBRATED_STALLED 4
#define CALIBRATED_READS 6

static void read_error_state(void) {
  read_reg(EQR_ERR(EQR_ERR_OUTLIER));
  read_reg(EQR_ERR(EQR_ERR_GUARD));
  read_reg(EQR_IRQ_STATUS);
}

static void build_capture_calibrated(void) {
  int tones = EQR_NUM_TONES;
  int length = MID_LENGTH;
  int mask = all_tones(tones);
  int period = 4 * length + 200;
  struct profile shape = {tones, length, 0, 0, 1, 0};
  default_stim(tones, length);
  stim.burst_shots = CALIBRATED_BURSTS;
  stim.gap_shots = CALIBRATED_GAPS;
  capture_open(length);
  configure(&shape);

  /* Tighten the guard and the radius in a second swap, which leaves the tables in place */
  note("wide guard on even tones, small radius on odd tones");
  for (int tone = 0; tone < tones; tone++) {
    if ((tone & 1) || tones == 1) {
      uint64_t radius2 = cal[tone].radius2 / CALIBRATED_RADIUS_DIVISOR;
      write_reg(EQR_RADIUS2_LO(tone), (uint32_t)radius2);
      write_reg(EQR_RADIUS2_HI(tone), (uint32_t)(radius2 >> 32) & 0xFFu);
    }
    if (!(tone & 1)) write_reg(EQR_GUARD(tone), CALIBRATED_GUARD_SCALE * cal[tone].guard);
  }
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  idle(8);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
  write_reg(EQR_IRQ_ENABLE, EQR_IRQ_ERROR | EQR_IRQ_HALT);

  /* Run four unaligned windows and read the counters while they run */
  uint64_t program[24];
  int pc = 0;
  program[pc++] = ins_setref(BASE_NOW, 48);
  for (int offset = 0; offset < 4; offset++) {
    program[pc++] = ins_measure_capture(0, offset, 0, mask, length);
    int wait_at = pc;
    program[pc++] = ins_wait(0, mask, (uint32_t)(2 * period), wait_at + 2);
    program[pc] = ins_branch(0, 0, 0, EQR_POLICY_DEFAULT, pc + 1, pc + 1);
    pc++;
    program[pc++] = ins_setref(BASE_TREF, (uint32_t)period);
    capture_kept[capture_shots++] = 1;
  }
  program[pc++] = ins_halt();
  load_program(program, pc);
  write_reg(EQR_START_PC, 0);
  note("four captured windows, first sample 1, 2, 3 and 0 modulo 4");
  write_reg(EQR_CTRL, EQR_CTRL_START);
  for (int read = 0; read < CALIBRATED_READS; read++) {
    idle(period / 2);
    read_error_state();

    /* Clear ERROR while results keep coming, so that irq_o falls and rises again */
    if (read == CALIBRATED_READS / 2) write_reg(EQR_IRQ_STATUS, EQR_IRQ_ERROR);
  }
  wait_halt(8 * period, EQR_STATE_HALTED);
  drain(4 * period);
  read_error_state();

  note("OUTLIER counter cleared, HALT and ERROR cleared");
  write_reg(EQR_ERR(EQR_ERR_OUTLIER), 1);
  write_reg(EQR_IRQ_STATUS, EQR_IRQ_ERROR | EQR_IRQ_HALT);
  read_error_state();

  /* Stall the sink, so that all captures after the first drop */
  uint64_t stalled[] = {
      ins_set(1, CALIBRATED_STALLED),
      ins_setref(BASE_NOW, 48),
      ins_measure_capture(0, 1, 0, mask, length),
      ins_setref(BASE_TREF, (uint32_t)(length + 100)),
      ins_loop(1, 2),
      ins_halt(),
  };
  load_program(stalled, 6);
  sink(0);
  note("four captures with the sink stalled");
  write_reg(EQR_CTRL, EQR_CTRL_START);
  idle(CALIBRATED_STALLED * (length + 100) / 2);
  read_error_state();
  wait_halt(10 * (length + 100) + 2000, EQR_STATE_HALTED);
  idle(CALIBRATED_STALLED * (length + 100) + 400);
  read_reg(EQR_ERR(EQR_ERR_CAPTURE_DROP));
  read_error_state();
  capture_kept[capture_shots++] = 1;
  for (int shot = 1; shot < CALIBRATED_STALLED; shot++) capture_kept[capture_shots++] = 0;
  sink(100);
  drain(20000);

  /* Back-to-back captures, then one after the buffer is free */
  uint64_t paired[] = {
      ins_setref(BASE_NOW, 48),
      ins_measure_capture(0, 3, 0, mask, length),
      ins_setref(BASE_TREF, (uint32_t)length),
      ins_measure_capture(0, 3, 1, mask, length),
      ins_setref(BASE_TREF, (uint32_t)(4 * length + 300)),
      ins_measure_capture(0, 3, 2, mask, length),
      ins_wait(2, mask, (uint32_t)(8 * length), 7),
      ins_halt(),
  };
  load_program(paired, 8);
  note("back-to-back captures, then one after the buffer is free");
  run_to_halt(20 * length + 2000, EQR_STATE_HALTED);
  drain(20000);
  capture_kept[capture_shots++] = 1;
  capture_kept[capture_shots++] = 0;
  capture_kept[capture_shots++] = 1;
  read_reg(EQR_ERR(EQR_ERR_CAPTURE_DROP));
  read_reg(EQR_ERR(EQR_ERR_OVERRANGE));
  read_reg(EQR_ERR(EQR_ERR_GAP));
  read_error_state();
  write_reg(EQR_IRQ_ENABLE, 0);

  expected_records = capture_shots * tones;
  irq_unchecked_limit = 0;
}

static void finish_capture_calibrated(void) {
  check_captures();

  /* Every real record is followed, and both error flags that raise ERROR occur */
  int followed = 0;
  int unknown = 0;
  int outliers = 0;
  int guarded = 0;
  for (int index = 0; index < seen_record_count(); index++) {
    const struct seen_record *entry = seen_record_at(index);
    unsigned flags = REC_FLAGS(entry->beat0);
    outliers += (flags & EQR_FLAG_OUTLIER) != 0;
    guarded += (flags & EQR_FLAG_GUARD) != 0;
    if (entry->ideal_kind == EQR_IDEAL_UNKNOWN)
      unknown++;
    else if (entry->ideal_kind == EQR_IDEAL_KNOWN)
      followed++;
  }
  report("%d records followed by the model, %d not followed, %d with OUTLIER, %d with GUARD", followed, unknown,
         outliers, guarded);
  checkf(unknown == 0, "%d records the model does not follow", unknown);
  checkf(followed == seen_record_count(), "%d of %d records followed", followed, seen_record_count());
  checkf(outliers > 0 && guarded > 0, "OUTLIER on %d records and GUARD on %d, both wanted", outliers, guarded);
}

/* Minimum windows back to back on every tone while the sink stalls */
static void build_stream_share(void) {
  int tones = EQR_NUM_TONES;
  int shots = 300;
  struct profile shape = {tones, 32, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  capture_open(32);
  backpressure_program(&shape, shots, 32);
  sink(70);
  note("300 windows of 32 cycles back to back, sink ready 70 percent");
  run_to_halt(shots * 32 + 20000, EQR_STATE_HALTED);
  expect_reg(EQR_ERR(EQR_ERR_LATE), 0, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), 0, 0xFFFFFFFFu);
  expect_reg(EQR_NEXT_SHOT, (uint32_t)shots, 0xFFFFu);
  sink(100);
  drain(20000);
  expected_records = shots * tones;
}

static void finish_stream_share(void) {
  int64_t first = 0, last = 0;
  int count = seen_triggers_on(READOUT_CHANNEL, -1, &first);
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *entry = seen_trigger_at(index);
    if (entry->channel == READOUT_CHANNEL) last = entry->ts;
  }
  checkf(count == 300, "%d readout triggers, expected 300", count);
  checkf(count < 2 || last - first == 32 * (count - 1), "readouts every 32 cycles without a stall (%lld cycles)",
         (long long)(last - first));
  checkf(header_count == 0, "no capture packets (%d seen)", header_count);
}

/* Per alignment, a capture window and three short windows without capture. The short windows start one
   cycle later at each alignment while the capture window stays, so the first record of a short window comes
   at every point of a capture packet, up to its last beat. */
#define ORDER_CAPTURE_LENGTH 64
#define ORDER_SHORT_WINDOWS 3
#define ORDER_ALIGNMENTS 50
#define ORDER_MIN_WAITING 40

static int order_windows;

static void stream_round(int loops, int period, int ready) {
  int tones = EQR_NUM_TONES;
  uint64_t program[2 + ORDER_ALIGNMENTS * (ORDER_SHORT_WINDOWS + 2) + 2];
  int pc = 0;

  program[pc++] = ins_set(1, loops);
  program[pc++] = ins_setref(BASE_NOW, 48);
  for (int align = 0; align < ORDER_ALIGNMENTS; align++) {
    program[pc++] = ins_measure_capture(0, align & 3, 0, all_tones(tones), ORDER_CAPTURE_LENGTH);
    for (int window = 0; window < ORDER_SHORT_WINDOWS; window++) {
      uint32_t t = (uint32_t)(ORDER_CAPTURE_LENGTH + 2 + align + 40 * window);
      program[pc++] = ins_measure(BASE_TREF, t, (align + window + 1) & 3, 0, all_tones(tones),
                                  32 + ((align + window) & 3));
    }
    program[pc++] = ins_setref(BASE_TREF, (uint32_t)period);
  }
  program[pc++] = ins_loop(1, 2);
  program[pc++] = ins_halt();
  load_program(program, pc);
  write_reg(EQR_START_PC, 0);

  sink(ready);
  run_to_halt(loops * ORDER_ALIGNMENTS * (period + 20) + 4000, EQR_STATE_HALTED);
  sink(100);
  drain(20000);
  read_reg(EQR_ERR(EQR_ERR_CAPTURE_DROP));
  order_windows += loops * ORDER_ALIGNMENTS * (1 + ORDER_SHORT_WINDOWS);
}

static void order_open(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, ORDER_CAPTURE_LENGTH, 0, 0, 1, 0};
  default_stim(tones, ORDER_CAPTURE_LENGTH);
  configure(&shape);
  capture_open(ORDER_CAPTURE_LENGTH);
  memset(whole_at_phase, 0, sizeof whole_at_phase);
  memset(ends_at_age, 0, sizeof ends_at_age);
  packet_is_last = 0;
  capture_ends = 0;
  capture_ends_waiting = 0;
  order_windows = 0;
}

/* Run more rounds on a build with fewer tones, which has fewer records per window */
static int order_scale(void) { return (8 + EQR_NUM_TONES - 1) / EQR_NUM_TONES; }

static void build_stream_record_first(void) {
  int scale = order_scale();
  order_open();
  note("sink always ready");
  stream_round(scale, 280, 100);
  note("sink ready 75 percent");
  stream_round(2 * scale, 360, 75);
  note("sink ready 50 percent");
  stream_round(scale, 480, 50);
  expected_records = order_windows * EQR_NUM_TONES;
}

static void finish_stream_record_first(void) {
  int missing = 0;
  for (int phase = 1; phase < PACKET_BEATS; phase++) {
    if (whole_at_phase[phase] == 0) {
      report("no record became whole in the FIFO with %d beats of a capture packet taken", phase);
      missing++;
    }
  }
  checkf(missing == 0, "records became whole in the FIFO at every beat of a capture packet (%d beats missed)",
         missing);
  checkf(capture_ends_waiting >= ORDER_MIN_WAITING, "%d of %d capture packets ended with a record waiting, at least %d wanted",
         capture_ends_waiting, capture_ends, ORDER_MIN_WAITING);
  report("%d capture packets seen, %d ended with a record waiting", header_count, capture_ends_waiting);
}

/* The same sweep with the sink ready in nearly every cycle, so that the first record of a window starts
   a few cycles before the last beat of a capture packet that another packet of its window follows. Step
   the sink through twelve levels, because on eight tones each age comes only a few times per round and
   the stalls of one seed can miss an age. */
#define EDGE_READY_TOP 100
#define EDGE_READY_BOTTOM 89
#define EDGE_PERIOD 300

static void build_stream_record_edge(void) {
  int scale = order_scale();
  int rounds = 0;
  order_open();
  for (int ready = EDGE_READY_TOP; ready >= EDGE_READY_BOTTOM; ready--) {
    note(ready == EDGE_READY_TOP ? "sink always ready" : "sink ready in nearly every cycle");
    stream_round(scale, EDGE_PERIOD, ready);
    rounds++;
  }
  expected_records = order_windows * EQR_NUM_TONES;

  /* Raise the cycle limit for the rounds of a one-tone build */
  int limit = rounds * (scale * ORDER_ALIGNMENTS * (EDGE_PERIOD + 20) + 24000) + 400000;
  if (limit > cycle_limit) cycle_limit = limit;
}

static void finish_stream_record_edge(void) {
  for (int age = 0; age < EDGE_AGES; age++)
    report("%d capture packets ended %d cycles after the start of the oldest record not yet sent, with a packet "
           "of the same window behind",
           ends_at_age[age], age);
  int missing = 0;
  for (int age = 1; age <= 5; age++) missing += ends_at_age[age] == 0;
  checkf(missing == 0, "capture packets ended 1 to 5 cycles after a record started (%d of those missed)", missing);
}

const struct scenario eqr_capture_scenarios[] = {
    {"capture_unaligned", build_capture_unaligned, finish_capture},
    {"capture_stall", build_capture_stall, finish_capture},
    {"capture_back_to_back", build_capture_back_to_back, finish_capture},
    {"capture_calibrated", build_capture_calibrated, finish_capture_calibrated},
    {"stream_share", build_stream_share, finish_stream_share},
    {"stream_record_first", build_stream_record_first, finish_stream_record_first},
    {"stream_record_edge", build_stream_record_edge, finish_stream_record_edge},
};

const int eqr_capture_scenario_count = (int)(sizeof eqr_capture_scenarios / sizeof eqr_capture_scenarios[0]);
