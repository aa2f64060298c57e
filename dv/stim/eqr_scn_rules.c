/* Eder-QRS jump, peer and status rule scenarios */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_scn_lib.h"

#define RULE_DELAY 6
#define RULE_SAMPLES 1
#define RULE_KERNEL 64
#define RULE_SHORT 32
#define HOLD_TIME 0xFFFFFu
#define TS_START 0xF0000000LL
#define JUMP_BASE 0xE0000000LL
#define JUMP_STRIDE 0x01000000LL
#define HALT_LIMIT 30000
#define ALL_BITS 0xFFFFFFFFu

/* Host operations on a timeline counted in cycles from the cycle after a START write */
static int host;

static void host_until(int cycle) {
  if (cycle < host) {
    fprintf(stderr, "rules: host schedule behind by %d cycles\n", host - cycle);
    exit(1);
  }
  if (cycle > host) idle(cycle - host);
  host = cycle;
}

static void host_write(uint32_t addr, uint32_t data) {
  write_reg(addr, data);
  host += 2;
}

static void host_expect(uint32_t addr, uint32_t value, uint32_t mask) {
  expect_reg(addr, value, mask);
  host += 2;
}

static void start_program(unsigned pc) {
  write_reg(EQR_START_PC, pc);
  write_reg(EQR_CTRL, EQR_CTRL_START);
  host = 0;
}

static int jumps_made;

static void jump_back(void) {
  jump_timebase((uint32_t)(JUMP_BASE - JUMP_STRIDE * jumps_made));
  jumps_made++;
}

static void expect_abort(uint32_t cause, unsigned pc) {
  expect_reg(EQR_STATUS, EQR_STATE_ABORTED | cause << EQR_STATUS_CAUSE_SHIFT | pc << EQR_STATUS_PC_SHIFT,
             EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT |
                 EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
}

static int popcount(int mask) {
  int count = 0;
  for (; mask; mask >>= 1) count += mask & 1;
  return count;
}

/* Calibration for windows of up to RULE_KERNEL cycles on every tone */
static void load_calibration_delay(int delay_cycles, int delay_samples) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, RULE_KERNEL, 0, 0, 1, 0};
  default_stim(tones, 48);
  stim.ts_start = TS_START;
  stim.delay_cycles = delay_cycles;
  stim.delay_samples = delay_samples;
  stim.noise_sigma = 20.0;
  stim.p_decay = 0.0;
  derive_calibration(&shape);
  note("loading calibration and kernels");
  write_front();
  for (int tone = 0; tone < tones; tone++) {
    write_tone_registers(tone);
    for (int index = 0; index < RULE_KERNEL; index++) write_word(EQR_KERNEL(tone, index), kernel_word(&cal[tone], index));
  }
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  idle(8);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
  write_reg(EQR_NEXT_SHOT, 0);
  jumps_made = 0;
}

static void load_calibration(void) { load_calibration_delay(RULE_DELAY, RULE_SAMPLES); }

/* Record kinds that the finish checks */
enum shot_kind { SHOT_REAL, SHOT_JUMPED_OPEN, SHOT_COLLISION };

static const char *const shot_names[] = {"a real window", "an open window flagged TIMEBASE",
                                         "a COLLISION null window"};

static void check_shot(const char *run, unsigned shot, int kind, int length) {
  const struct seen_record *list[EQR_STIM_TONES];
  int mask = all_tones(EQR_NUM_TONES);
  int count = records_of_shot(shot & 0xFFFF, list, EQR_STIM_TONES);
  checkf(count == popcount(mask), "%s: shot %u has %d records, expected %d", run, shot, count, popcount(mask));
  const unsigned causes = EQR_FLAG_COLLISION | EQR_FLAG_ABORTED | EQR_FLAG_TIMEBASE;
  for (int index = 0; index < count && index < EQR_STIM_TONES; index++) {
    uint64_t beat0 = list[index]->beat0;
    unsigned flags = REC_FLAGS(beat0);
    int good;
    if (kind == SHOT_REAL)
      good = (flags & causes) == 0 && REC_CYCLE(beat0) == length - 1;
    else if (kind == SHOT_JUMPED_OPEN)
      good = (flags & causes) == EQR_FLAG_TIMEBASE && REC_CYCLE(beat0) == length - 1;
    else
      good = flags == EQR_FLAG_COLLISION && REC_STATE(beat0) == STATE_NONE && REC_CONF(beat0) == 0 &&
             REC_CYCLE(beat0) == 0 && list[index]->beat1 == 0;
    if (!good) {
      checkf(0, "%s: shot %u tone %d is not %s: flags 0x%03x, cycle %d", run, shot, REC_TONE(beat0),
             shot_names[kind], flags, REC_CYCLE(beat0));
      return;
    }
  }
}

/* COLLISION window C queued at the head behind an open window A when the timebase jumps. Host time 0 is
   TREF. A's first sample is in cycle 30, C's in F = 50. C leaves with the windows the jump retires in
   J + 2, or in F + 1 when its first sample was on the port before the jump, so the COLLISION counter
   returns the count from 3 cycles after it leaves. */
#define LEAVE_LONG (EQR_MAX_WINDOW < 128 ? EQR_MAX_WINDOW : 128)
#define LEAVE_A_T 24
#define LEAVE_C_T 44
#define LEAVE_C_FIRST (LEAVE_C_T + RULE_DELAY)
#define LEAVE_READS 4
#define LEAVE_JUMPS 4

static const int leave_jumps[LEAVE_JUMPS] = {36, LEAVE_C_FIRST - 1, LEAVE_C_FIRST, LEAVE_C_FIRST + 1};
static int leave_runs;

static void build_collision_jump_leave(void) {
  load_calibration();
  int mask = all_tones(EQR_NUM_TONES);
  uint64_t program[] = {
      ins_measure(BASE_TREF, LEAVE_A_T, 0, 0, mask, LEAVE_LONG),
      ins_measure(BASE_TREF, LEAVE_C_T, 0, 1, mask, RULE_SHORT),
      ins_waituntil(HOLD_TIME),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));

  uint32_t counted = 0;
  leave_runs = 0;
  for (int position = 0; position < LEAVE_JUMPS; position++) {
    for (int gap = 0; gap <= 1; gap++) {
      int jump = leave_jumps[position];
      int leave = jump >= LEAVE_C_FIRST + 1 ? LEAVE_C_FIRST + 1 : jump + 2;
      static char line[LEAVE_JUMPS * 2][120];
      snprintf(line[leave_runs], sizeof line[leave_runs],
               "run %d: jump %d cycles before C's first ADC cycle, C leaves %d cycles after the jump", leave_runs,
               LEAVE_C_FIRST - jump, leave - jump);
      note(line[leave_runs]);
      start_program(0);

      /* Read the counter on every other access phase from J + 1 + gap */
      host_until(jump);
      jump_back();
      if (gap) {
        idle(1);
        host++;
      }
      for (int read = 0; read < LEAVE_READS; read++) {
        int access = host + 1;
        host_expect(EQR_ERR(EQR_ERR_COLLISION), counted + (access >= leave + 3), ALL_BITS);
      }
      counted++;
      wait_halt(HALT_LIMIT, EQR_STATE_ABORTED);
      expect_abort(EQR_ABORT_TIMEBASE, 2);
      drain(HALT_LIMIT);
      leave_runs++;
    }
  }
  expect_reg(EQR_ERR(EQR_ERR_COLLISION), counted, ALL_BITS);
  expect_reg(EQR_ERR(EQR_ERR_TIMEBASE), (uint32_t)jumps_made, ALL_BITS);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), (uint32_t)jumps_made, ALL_BITS);
  expected_records = 2 * leave_runs * popcount(mask);
}

static void finish_collision_jump_leave(void) {
  for (int run = 0; run < leave_runs; run++) {
    char name[32];
    snprintf(name, sizeof name, "run %d", run);
    check_shot(name, (unsigned)(2 * run), SHOT_JUMPED_OPEN, LEAVE_LONG);
    check_shot(name, (unsigned)(2 * run + 1), SHOT_COLLISION, RULE_SHORT);
  }
}

/* A peer WAIT with t = 10 and no frame starts in S = 3 and times out in S + 10. PEER_ENABLE reads 0 from
   the cycle after the write that clears it. A bit that reads 0 up to the timeout cycle aborts the WAIT, and
   a later one lets the timeout path run, which a TRIG at RTIME + 3 shows. */
#define PEER_WAIT_START 3
#define PEER_TIMEOUT 10
#define PEER_EXPECT_REG 2
#define PEER_RUNS 4
#define PEER_MARK 0x73

static const int peer_zero_at[PEER_RUNS] = {PEER_TIMEOUT - 1, PEER_TIMEOUT, PEER_TIMEOUT + 1, PEER_TIMEOUT + 2};
static int peer_paths;

static void build_peer_disable_timeout(void) {
  default_stim(1, 64);
  peer_paths = 0;
  expected_records = 0;
  if (EQR_NUM_PEERS == 0) {
    note("no peer ports: PEER_ENABLE reads 0");
    write_reg(EQR_PEER_ENABLE, 1);
    expect_reg(EQR_PEER_ENABLE, 0, ALL_BITS);
    return;
  }
  uint64_t program[] = {
      ins_set(PEER_EXPECT_REG, 0),
      EQR_F_OP(EQR_OP_WAIT) | EQR_F_PEER_MODE(1) | EQR_F_PEER(0) | EQR_F_REG(PEER_EXPECT_REG) |
          EQR_F_TIMEOUT_TARGET(4) | EQR_F_T(PEER_TIMEOUT),
      ins_branch(0, 0, 0, EQR_POLICY_DEFAULT, 3, 3),
      ins_halt(),
      ins_trig(BASE_RTIME, 3, MARKER_CHANNEL, PEER_MARK, 0),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));

  int aborts = 0;
  for (int run = 0; run < PEER_RUNS; run++) {
    int zero_at = peer_zero_at[run];
    int aborted = zero_at <= PEER_TIMEOUT;
    static char line[PEER_RUNS][100];
    snprintf(line[run], sizeof line[run], "run %d: PEER_ENABLE reads 0 %d cycles after the WAIT starts, t = %d", run,
             zero_at, PEER_TIMEOUT);
    note(line[run]);
    write_reg(EQR_PEER_ENABLE, 1);
    start_program(0);
    host_until(PEER_WAIT_START + zero_at - 2);
    host_write(EQR_PEER_ENABLE, 0);
    if (aborted) {
      wait_halt(HALT_LIMIT, EQR_STATE_ABORTED);
      expect_abort(EQR_ABORT_PROGRAM, 1);
      aborts++;
    } else {
      wait_halt(HALT_LIMIT, EQR_STATE_HALTED);
      expect_reg(EQR_STATUS, EQR_STATE_HALTED | 5u << EQR_STATUS_PC_SHIFT,
                 EQR_STATUS_STATE_MASK | EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
      peer_paths++;
    }
    drain(HALT_LIMIT);
  }
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), (uint32_t)aborts, ALL_BITS);
}

static void finish_peer_disable_timeout(void) {
  int64_t first = -1;
  int marks = seen_triggers_on(MARKER_CHANNEL, PEER_MARK, &first);
  checkf(marks == peer_paths, "%d timeout paths ran, expected %d", marks, peer_paths);
}

/* STATUS on every access phase around a HALT, and reads of CTRL. A program of SETs runs from START_PC,
   the HALT executes in cycle E and STATUS returns its address from E + 2. */
#define STATUS_RUNS 3
#define STATUS_READS 6

static void build_status_after_halt(void) {
  default_stim(1, 64);
  expected_records = 0;
  uint64_t short_run[] = {ins_set(1, 1), ins_set(2, 2), ins_halt()};
  uint64_t long_run[] = {ins_set(1, 3), ins_set(2, 4), ins_set(3, 5), ins_set(4, 6), ins_halt()};
  load_program(short_run, 3);
  for (int index = 0; index < 5; index++) write_word(EQR_PROG(8 + index), long_run[index]);

  note("after reset: STATUS and CTRL read 0");
  expect_reg(EQR_STATUS, 0, ALL_BITS);
  expect_reg(EQR_CTRL, 0, ALL_BITS);

  static const struct {
    unsigned pc;
    unsigned halt_pc;
    int gap;
  } runs[STATUS_RUNS] = {{0, 2, 0}, {0, 2, 1}, {8, 12, 0}};
  uint32_t before = 0;
  const uint32_t running_mask = ALL_BITS & ~(EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
  for (int run = 0; run < STATUS_RUNS; run++) {
    static char line[STATUS_RUNS][100];
    snprintf(line[run], sizeof line[run], "run %d: START at PC %u, HALT at %u, STATUS from W + %d", run,
             runs[run].pc, runs[run].halt_pc, 2 + runs[run].gap);
    note(line[run]);
    write_reg(EQR_START_PC, runs[run].pc);
    write_reg(EQR_CTRL, EQR_CTRL_START);

    /* Host time 0 is W + 1, the HALT executes at W + 3 + its distance from START_PC */
    host = 0;
    int halt_at = 2 + (int)(runs[run].halt_pc - runs[run].pc) + 1;
    uint32_t halted = EQR_STATE_HALTED | runs[run].halt_pc << EQR_STATUS_PC_SHIFT;
    if (runs[run].gap) {
      idle(1);
      host++;
    }
    for (int read = 0; read < STATUS_READS; read++) {
      int access = host + 2;
      if (access < 3)
        host_expect(EQR_STATUS, before, ALL_BITS);
      else if (access < halt_at + 2)
        host_expect(EQR_STATUS, EQR_STATE_RUNNING, running_mask);
      else
        host_expect(EQR_STATUS, halted, ALL_BITS);
    }
    expect_reg(EQR_CTRL, 0, ALL_BITS);
    expect_reg(EQR_STATUS, halted, ALL_BITS);
    before = halted;
  }
}

/* Window A of MAX_WINDOW cycles opens in cycle 30 and is open when the timebase jumps in cycle 40. A program
   restarted on the new timebase arms window W, with TREF at host cycle 48, inside A, on A's last sample
   and on the sample after it. Only the last opens. A WAIT on W after its result is in shows the flagged
   or clean path, and a window X armed after A ends opens with a real result. */
#define OPEN_A_T 24
#define OPEN_A_FIRST (OPEN_A_T + RULE_DELAY)
#define OPEN_JUMP 40
#define OPEN_RESTART_PC 16
#define OPEN_TREF 48
#define OPEN_RUNS 3
#define OPEN_WAIT_AFTER 60
#define OPEN_X_AFTER 100
#define OPEN_X_PAST_A 40
#define OPEN_FLAGGED 0x71
#define OPEN_CLEAN 0x72
#define OPEN_TIMEOUT 0x73

struct open_run {
  int t;
  int offset;
  int collides;
  unsigned shot;
};

static struct open_run open_runs[OPEN_RUNS];

static void build_window_after_jump_open(void) {
  load_calibration();
  int mask = all_tones(EQR_NUM_TONES);
  int length = EQR_MAX_WINDOW;

  /* A's last sample is lane 0 of cycle 30 + L, so W with offset 3 at t = L - 25 starts on it */
  static const char *const names[OPEN_RUNS] = {"inside A", "on A's last sample", "on the sample after A's last"};
  const int t[OPEN_RUNS] = {16, length - 25, length - 24};
  const int offset[OPEN_RUNS] = {0, 3, 0};

  uint64_t first[] = {
      ins_measure(BASE_TREF, OPEN_A_T, 0, 0, mask, length),
      ins_waituntil(HOLD_TIME),
      ins_halt(),
  };
  load_program(first, (int)(sizeof first / sizeof first[0]));

  unsigned shot = 0;
  for (int run = 0; run < OPEN_RUNS; run++) {
    struct open_run *entry = &open_runs[run];
    entry->t = t[run];
    entry->offset = offset[run];
    entry->collides = run < 2;
    entry->shot = shot + 1;
    shot += 3;

    /* X starts after A's last sample, so nothing holds it */
    int x_t = entry->t + OPEN_X_AFTER;
    if (x_t < length + OPEN_X_PAST_A) x_t = length + OPEN_X_PAST_A;

    uint64_t restart[] = {
        ins_measure(BASE_TREF, (uint32_t)entry->t, entry->offset, 1, mask, RULE_SHORT),
        ins_waituntil((uint32_t)(entry->t + OPEN_WAIT_AFTER)),
        ins_wait(1, mask, 200, OPEN_RESTART_PC + 9),
        ins_branch(0, 0, 0, EQR_POLICY_DEFAULT, OPEN_RESTART_PC + 6, OPEN_RESTART_PC + 4),
        ins_trig(BASE_RTIME, 3, MARKER_CHANNEL, OPEN_CLEAN, 0),
        ins_jump(OPEN_RESTART_PC + 7),
        ins_trig(BASE_RTIME, 3, MARKER_CHANNEL, OPEN_FLAGGED, 0),
        ins_measure(BASE_TREF, (uint32_t)x_t, 0, 2, mask, RULE_SHORT),
        ins_halt(),
        ins_trig(BASE_RTIME, 3, MARKER_CHANNEL, OPEN_TIMEOUT, 0),
        ins_halt(),
    };
    for (int index = 0; index < (int)(sizeof restart / sizeof restart[0]); index++)
      write_word(EQR_PROG(OPEN_RESTART_PC + index), restart[index]);

    static char line[OPEN_RUNS][100];
    snprintf(line[run], sizeof line[run], "run %d: W armed after the jump %s", run, names[run]);
    note(line[run]);
    start_program(0);
    host_until(OPEN_JUMP);
    jump_back();
    host_until(OPEN_TREF - 4);
    host_write(EQR_START_PC, OPEN_RESTART_PC);
    host_write(EQR_CTRL, EQR_CTRL_START);
    idle(2);
    wait_halt(HALT_LIMIT, EQR_STATE_HALTED);
    expect_reg(EQR_STATUS, EQR_STATE_HALTED | (OPEN_RESTART_PC + 8u) << EQR_STATUS_PC_SHIFT,
               EQR_STATUS_STATE_MASK | EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
    drain(HALT_LIMIT);
  }
  expect_reg(EQR_ERR(EQR_ERR_COLLISION), 2, ALL_BITS);
  expect_reg(EQR_ERR(EQR_ERR_TIMEBASE), OPEN_RUNS, ALL_BITS);
  expected_records = 3 * OPEN_RUNS * popcount(mask);
}

static void finish_window_after_jump_open(void) {
  for (int run = 0; run < OPEN_RUNS; run++) {
    const struct open_run *entry = &open_runs[run];
    char name[32];
    snprintf(name, sizeof name, "run %d", run);
    check_shot(name, entry->shot - 1, SHOT_JUMPED_OPEN, EQR_MAX_WINDOW);
    check_shot(name, entry->shot, entry->collides ? SHOT_COLLISION : SHOT_REAL, RULE_SHORT);
    check_shot(name, entry->shot + 1, SHOT_REAL, RULE_SHORT);
  }
  int64_t first = -1;
  int flagged = seen_triggers_on(MARKER_CHANNEL, OPEN_FLAGGED, &first);
  int timeouts = seen_triggers_on(MARKER_CHANNEL, OPEN_TIMEOUT, &first);
  checkf(flagged >= 2 && timeouts == 0, "WAIT on W: %d flagged paths, %d timeouts, expected at least 2 and 0",
         flagged, timeouts);
}

/* With DELAY 0, window V is armed a cycles from the jump cycle J with its first sample f cycles after J.
   The timebase is first set to a known value, so that TREF and the stamp of the forward jump are known.
   When V is armed before the jump and f is 0 to 2, the window may open flagged TIMEBASE or retire as a
   TIMEBASE null window, and either is accepted. Armed in the jump cycle or later, or with f = 3, it is a
   null window. A restarted program waits on V, which takes the flagged
   path in both outcomes, and arms a real window. */
#define FREE_BASE 0xD0000000LL
#define FREE_STRIDE 0x00100000LL
#define FREE_SETTLE 10
#define FREE_JUMP 20
#define FREE_SHIFT 1000
#define FREE_RESTART 60
#define FREE_RESTART_PC 8
#define FREE_REAL_T 40
#define FREE_RUNS 6
#define FREE_CLEAN 0x74
#define FREE_FLAGGED 0x75
#define FREE_TIMEOUT 0x76

struct free_run {
  int arm;
  int first;
  unsigned shot;
};

static const struct free_run free_cases[FREE_RUNS] = {{-3, 0, 0}, {-2, 1, 0}, {-1, 2, 0}, {0, 2, 0}, {-3, 3, 0}, {1, 3, 0}};
static struct free_run free_runs[FREE_RUNS];

static void build_jump_window_free(void) {
  load_calibration_delay(0, 0);
  int mask = all_tones(EQR_NUM_TONES);
  unsigned shot = 0;
  int jumps = 0;
  for (int run = 0; run < FREE_RUNS; run++) {
    struct free_run *entry = &free_runs[run];
    *entry = free_cases[run];
    entry->shot = shot;
    shot += 2;

    uint64_t first[] = {
        ins_waituntil((uint32_t)(FREE_JUMP + entry->arm - 1)),
        ins_measure(BASE_TREF, (uint32_t)(FREE_JUMP + entry->first + FREE_SHIFT), 0, 0, mask, RULE_SHORT),
        ins_waituntil(HOLD_TIME),
        ins_halt(),
    };
    uint64_t restart[] = {
        ins_set(0, (int)entry->shot),
        ins_wait(0, mask, 100, FREE_RESTART_PC + 8),
        ins_branch(0, 0, 0, EQR_POLICY_DEFAULT, FREE_RESTART_PC + 5, FREE_RESTART_PC + 3),
        ins_trig(BASE_RTIME, 3, MARKER_CHANNEL, FREE_CLEAN, 0),
        ins_jump(FREE_RESTART_PC + 6),
        ins_trig(BASE_RTIME, 3, MARKER_CHANNEL, FREE_FLAGGED, 0),
        ins_measure(BASE_TREF, FREE_REAL_T, 0, 1, mask, RULE_SHORT),
        ins_halt(),
        ins_trig(BASE_RTIME, 3, MARKER_CHANNEL, FREE_TIMEOUT, 0),
        ins_halt(),
    };
    load_program(first, (int)(sizeof first / sizeof first[0]));
    for (int index = 0; index < (int)(sizeof restart / sizeof restart[0]); index++)
      write_word(EQR_PROG(FREE_RESTART_PC + index), restart[index]);

    static char line[FREE_RUNS][100];
    snprintf(line[run], sizeof line[run], "run %d: MEASURE %d cycles after the jump, first sample %d cycles after it",
             run, entry->arm, entry->first);
    note(line[run]);

    /* Set the timebase, then start, so that TREF is base + FREE_SETTLE + 4 */
    int64_t base = FREE_BASE + FREE_STRIDE * run;
    jump_timebase((uint32_t)base);
    jumps++;
    idle(FREE_SETTLE);
    int64_t tref = base + FREE_SETTLE + 4;
    start_program(0);
    host_until(FREE_JUMP);
    jump_timebase((uint32_t)(tref + FREE_JUMP + FREE_SHIFT));
    jumps++;
    idle(4);
    host += 4;
    wait_halt(HALT_LIMIT, EQR_STATE_ABORTED);
    expect_abort(EQR_ABORT_TIMEBASE, 2);

    note("restart: WAIT on V and a real window");
    write_reg(EQR_START_PC, FREE_RESTART_PC);
    idle(FREE_RESTART);
    write_reg(EQR_CTRL, EQR_CTRL_START);
    idle(2);
    wait_halt(HALT_LIMIT, EQR_STATE_HALTED);
    expect_reg(EQR_STATUS, EQR_STATE_HALTED | (FREE_RESTART_PC + 7u) << EQR_STATUS_PC_SHIFT,
               EQR_STATUS_STATE_MASK | EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
    drain(HALT_LIMIT);
  }
  expect_reg(EQR_ERR(EQR_ERR_TIMEBASE), (uint32_t)jumps, ALL_BITS);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), FREE_RUNS, ALL_BITS);
  expect_reg(EQR_ERR(EQR_ERR_COLLISION), 0, ALL_BITS);
  expected_records = 2 * FREE_RUNS * popcount(mask);
}

static void finish_jump_window_free(void) {
  const unsigned causes = EQR_FLAG_COLLISION | EQR_FLAG_ABORTED | EQR_FLAG_TIMEBASE;
  int opened_runs = 0;
  int free_count = 0;
  for (int run = 0; run < FREE_RUNS; run++) {
    const struct free_run *entry = &free_runs[run];
    char name[32];
    snprintf(name, sizeof name, "run %d", run);
    check_shot(name, entry->shot + 1, SHOT_REAL, RULE_SHORT);

    /* Every tone of V takes the same form */
    const struct seen_record *list[EQR_STIM_TONES];
    int count = records_of_shot(entry->shot, list, EQR_STIM_TONES);
    int opened = 0, nulls = 0;
    for (int index = 0; index < count && index < EQR_STIM_TONES; index++) {
      uint64_t beat0 = list[index]->beat0;
      unsigned flags = REC_FLAGS(beat0);
      if (flags == EQR_FLAG_TIMEBASE && REC_STATE(beat0) == STATE_NONE && REC_CYCLE(beat0) == 0 &&
          list[index]->beat1 == 0)
        nulls++;
      else if ((flags & causes) == EQR_FLAG_TIMEBASE && REC_CYCLE(beat0) == RULE_SHORT - 1)
        opened++;
    }
    int may_open = entry->arm < 0 && entry->first <= 2;
    checkf(count == popcount(all_tones(EQR_NUM_TONES)) && (nulls == count || (may_open && opened == count)),
           "run %d: V has %d records, %d null and %d opened, %s", run, count, nulls, opened,
           may_open ? "expected all of one form" : "expected all null");
    report("run %d: first sample %d cycles after the jump, window %s", run, entry->first,
           opened == count ? "opened flagged TIMEBASE" : "retired as a TIMEBASE null window");
    opened_runs += opened == count;
    free_count += may_open;
  }
  report("%d of %d windows of free outcome opened", opened_runs, free_count);
  int64_t first = -1;
  int flagged = seen_triggers_on(MARKER_CHANNEL, FREE_FLAGGED, &first);
  int others = seen_triggers_on(MARKER_CHANNEL, FREE_CLEAN, &first) + seen_triggers_on(MARKER_CHANNEL, FREE_TIMEOUT, &first);
  checkf(flagged == FREE_RUNS && others == 0, "WAIT on V: %d flagged paths and %d others, expected %d and 0", flagged,
         others, FREE_RUNS);
}

/* START is written in W and its program is a HALT, which executes in W + 3. STATUS shows the program
   running in W + 2 and W + 3, so a program access or NEXT_SHOT write fails when its setup or access
   phase is one of them. The earliest access phase after the START write is W + 2. */
#define BUS_WORD 8
#define BUS_FIRST 2
#define BUS_LAST 6

static void build_bus_around_start(void) {
  default_stim(1, 64);
  expected_records = 0;
  uint64_t program[] = {ins_halt()};
  load_program(program, 1);
  write_word(EQR_PROG(BUS_WORD), 0x1111111122222222ull);
  write_reg(EQR_START_PC, 0);

  static const char *const names[3] = {"NEXT_SHOT write", "program write", "program read"};
  uint32_t next_shot = 0;
  uint32_t high = 0x11111111u;
  for (int kind = 0; kind < 3; kind++) {
    for (int access = BUS_FIRST; access <= BUS_LAST; access++) {
      int fails = access <= 4;
      static char line[3 * (BUS_LAST - BUS_FIRST + 1)][80];
      char *text = line[kind * (BUS_LAST - BUS_FIRST + 1) + access - BUS_FIRST];
      snprintf(text, 80, "%s with its access phase at W + %d", names[kind], access);
      note(text);
      write_reg(EQR_CTRL, EQR_CTRL_START);
      idle(access - BUS_FIRST);
      uint32_t data = 0x100u * (uint32_t)kind + (uint32_t)access;
      if (kind == 0) {
        if (fails) {
          expect_error_write(EQR_NEXT_SHOT, data);
        } else {
          expect_write_ok(EQR_NEXT_SHOT, data);
          next_shot = data;
        }
      } else if (kind == 1) {
        if (fails) {
          expect_error_write(EQR_PROG(BUS_WORD) + 4, data);
        } else {
          expect_write_ok(EQR_PROG(BUS_WORD) + 4, data);
          high = data;
        }
      } else if (fails) {
        expect_error_read(EQR_PROG(BUS_WORD) + 4);
      } else {
        expect_reg(EQR_PROG(BUS_WORD) + 4, high, ALL_BITS);
      }
      idle(6);
      expect_reg(EQR_STATUS, EQR_STATE_HALTED, ALL_BITS);
    }
  }
  expect_reg(EQR_NEXT_SHOT, next_shot, ALL_BITS);
  expect_reg(EQR_PROG(BUS_WORD), 0x22222222u, ALL_BITS);
  expect_reg(EQR_PROG(BUS_WORD) + 4, high, ALL_BITS);
}

const struct scenario eqr_rule_scenarios[] = {
    {"collision_jump_leave", build_collision_jump_leave, finish_collision_jump_leave},
    {"peer_disable_timeout", build_peer_disable_timeout, finish_peer_disable_timeout},
    {"status_after_halt", build_status_after_halt, 0},
    {"window_after_jump_open", build_window_after_jump_open, finish_window_after_jump_open},
    {"jump_window_free", build_jump_window_free, finish_jump_window_free},
    {"bus_around_start", build_bus_around_start, 0},
};

const int eqr_rule_scenario_count = (int)(sizeof eqr_rule_scenarios / sizeof eqr_rule_scenarios[0]);
