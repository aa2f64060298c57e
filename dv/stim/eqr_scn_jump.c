/* Eder-QRS peer frames around a timebase jump */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_scn_lib.h"

#define EXPECTED_REG 2
#define PATH_OFFSET 8
#define PEER_TIMEOUT 200
#define HOLD_UNTIL 0xFFFFFu

/* Every run starts with a jump to its own mark, so that its stamps are known */
#define JUMP_BASE 0x44000000LL
#define JUMP_STRIDE 0x100000LL
#define JUMP_FORWARD 0x40000LL
#define JUMP_BACKWARD 0x80000LL
#define JUMP_AT 40
#define START_AT 10
#define RESTART_AT 40
#define LATE_FRAME 100
#define LATE_FRAME_OTHER 110

/* Frames on a port from 4 cycles before the jump cycle J to 4 after it */
#define FIRST_REL (-4)
#define LAST_REL 4
#define SPAN (LAST_REL - FIRST_REL + 1)
#define MAX_RUNS 16
#define MAX_FRAMES 512
#define MAX_CODES 64

enum { PATH_CLEAR, PATH_EXCITED, PATH_FLAGGED, PATH_TIMEOUT };

struct planned_frame {
  int64_t ts;
  int port;
  int data;
  int run;
  int rel;
  int seen;
};

struct jump_run {
  int64_t mark;
  int64_t last_old;
  int64_t new_mark;
  int jump_seen;
  char label[96];
};

static struct planned_frame frames[MAX_FRAMES];
static int frame_count;
static struct jump_run runs[MAX_RUNS];
static int run_count;
static int64_t previous_ts;
static int expected_codes[MAX_CODES];
static int expected_code_count;
static int64_t timeline;
static int other_port;

/* CRC-8, polynomial 0x2F, MSB first, initial 0xFF */
static int crc8(unsigned byte) {
  unsigned crc = 0xFF;
  for (int bit = 7; bit >= 0; bit--) {
    unsigned feedback = ((crc >> 7) ^ (byte >> bit)) & 1;
    crc = (crc << 1) & 0xFF;
    if (feedback) crc ^= 0x2F;
  }
  return (int)crc;
}

static int frame_word(int seq, int state, int flagged) {
  unsigned upper = (unsigned)(seq & 15) << 4 | (unsigned)(state & 3) << 2 | (unsigned)(flagged & 1) << 1;
  return (int)(upper << 8 | (unsigned)crc8(upper));
}

static uint64_t ins_wait_peer(int port, int reg, uint32_t timeout, int timeout_target) {
  return EQR_F_OP(EQR_OP_WAIT) | EQR_F_PEER_MODE(1) | EQR_F_PEER(port) | EQR_F_REG(reg) |
         EQR_F_TIMEOUT_TARGET(timeout_target) | EQR_F_T(timeout);
}

static uint64_t ins_send_value(int state) {
  return EQR_F_OP(EQR_OP_SEND) | EQR_F_SEND_IMMEDIATE(1) | EQR_F_SEND_STATE(state);
}

static void expect_counter(int index, uint32_t value) { expect_reg(EQR_ERR(index), value, 0xFFFFFFFFu); }

static void expect_status(uint32_t state, uint32_t cause, unsigned pc) {
  expect_reg(EQR_STATUS, state | cause << EQR_STATUS_CAUSE_SHIFT | (uint32_t)pc << EQR_STATUS_PC_SHIFT,
             EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT |
                 EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
}

/* Host operations on a known timeline */
static void idle_until(int64_t ts) {
  if (ts <= timeline) {
    fprintf(stderr, "jump: schedule behind by %lld cycles\n", (long long)(timeline - ts));
    exit(1);
  }
  idle((int)(ts - timeline));
  timeline = ts;
}

static void timed_write(uint32_t addr, uint32_t data) {
  write_reg(addr, data);
  timeline += 2;
}

static void timed_status(uint32_t state, uint32_t cause, unsigned pc) {
  expect_status(state, cause, pc);
  timeline += 2;
}

/* STATUS shows the run only from the second cycle after the START write, so wait before polling */
static void start_program(void) {
  timed_write(EQR_CTRL, EQR_CTRL_START);
  idle(4);
  timeline += 4;
}

static void jump_to(int64_t ts) {
  jump_timebase((uint32_t)ts);
  timeline = ts;
}

/* Runs and their frames */
static void plan_open(void) {
  frame_count = 0;
  run_count = 0;
  previous_ts = -1;
  expected_code_count = 0;
  other_port = EQR_NUM_PEERS > 1 ? EQR_NUM_PEERS - 1 : -1;
}

static int run_open(int backward) {
  if (run_count >= MAX_RUNS) {
    fprintf(stderr, "jump: too many runs\n");
    exit(1);
  }
  struct jump_run *entry = &runs[run_count];
  entry->mark = JUMP_BASE + JUMP_STRIDE * run_count;
  entry->last_old = entry->mark + JUMP_AT - 1;
  entry->new_mark = backward ? entry->mark - JUMP_BACKWARD : entry->mark + JUMP_FORWARD;
  entry->jump_seen = 0;
  snprintf(entry->label, sizeof entry->label, "%s jump", backward ? "backward" : "forward");
  return run_count++;
}

static void add_frame(int run, int port, int rel, int data) {
  if (frame_count >= MAX_FRAMES) {
    fprintf(stderr, "jump: frame list full\n");
    exit(1);
  }
  const struct jump_run *entry = &runs[run];
  int64_t ts = rel < 0 ? entry->last_old + 1 + rel : entry->new_mark + rel;
  frames[frame_count++] = (struct planned_frame){ts, port, data, run, rel, 0};
}

/* Puts the planned frames on their ports and notes each jump it sees */
static void play_frames(int64_t ts, int *rx_valid, int *rx_data) {
  for (int run = 0; run < run_count; run++)
    if (previous_ts == runs[run].last_old && ts == runs[run].new_mark) runs[run].jump_seen = 1;
  previous_ts = ts;
  for (int index = 0; index < frame_count; index++) {
    struct planned_frame *entry = &frames[index];
    if (entry->ts != ts) continue;
    rx_valid[entry->port] = 1;
    rx_data[entry->port] = entry->data;
    entry->seen = 1;
  }
}

/* Every run reached its jump, and every frame went on its port in its cycle */
static void check_reached(void) {
  for (int run = 0; run < run_count; run++) {
    int placed = 0, planned = 0, first = LAST_REL + 1, last = FIRST_REL - 1;
    for (int index = 0; index < frame_count; index++) {
      const struct planned_frame *entry = &frames[index];
      if (entry->run != run) continue;
      planned++;
      if (!entry->seen) continue;
      placed++;
      if (entry->rel >= FIRST_REL && entry->rel <= LAST_REL) {
        if (entry->rel < first) first = entry->rel;
        if (entry->rel > last) last = entry->rel;
      }
    }
    report("run %d, %s: jump from ts 0x%llx to 0x%llx %s, %d of %d frames placed, J%+d to J%+d", run,
           runs[run].label, (long long)runs[run].last_old, (long long)runs[run].new_mark,
           runs[run].jump_seen ? "seen" : "missed", placed, planned, first, last);
    checkf(runs[run].jump_seen, "run %d: the jump came in the planned cycle", run);
    checkf(placed == planned, "run %d: %d of %d frames went on their ports", run, placed, planned);
  }
}

static int path_code(int run, int block, int path) { return 0x80 | (run & 7) << 4 | (block & 3) << 2 | path; }

/* Path triggers in the order they left, against the list the spec gives */
static void check_paths(void) {
  int seen_codes[MAX_CODES];
  int count = 0;
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *seen = seen_trigger_at(index);
    if (seen->channel != CONDITIONAL_CHANNEL) continue;
    if (count < MAX_CODES) seen_codes[count] = seen->waveform;
    count++;
  }
  int mismatches = 0;
  for (int index = 0; index < count && index < expected_code_count; index++) {
    if (seen_codes[index] == expected_codes[index]) continue;
    report("path trigger %d: run %d block %d path %d, expected run %d block %d path %d", index,
           (seen_codes[index] >> 4) & 7, (seen_codes[index] >> 2) & 3, seen_codes[index] & 3,
           (expected_codes[index] >> 4) & 7, (expected_codes[index] >> 2) & 3, expected_codes[index] & 3);
    mismatches++;
  }
  checkf(count == expected_code_count, "%d path triggers left, expected %d", count, expected_code_count);
  checkf(mismatches == 0, "%d path triggers took the wrong path", mismatches);
}

/* One peer WAIT and its four paths, 11 words from base, then on to base + 11.
   The timeout path runs a BRANCH first so that FLAGACC is clear for the next block. */
static int wait_block(uint64_t *words, int base, int port, int expected, int run, int block) {
  words[base + 0] = ins_set(EXPECTED_REG, expected & 15);
  words[base + 1] = ins_wait_peer(port, EXPECTED_REG, PEER_TIMEOUT, base + 9);
  words[base + 2] = ins_branch(1, 1, 0, EQR_POLICY_DEFAULT, base + 7, base + 5);
  words[base + 3] = ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(run, block, PATH_CLEAR), 0);
  words[base + 4] = ins_jump(base + 11);
  words[base + 5] = ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(run, block, PATH_EXCITED), 1);
  words[base + 6] = ins_jump(base + 11);
  words[base + 7] = ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(run, block, PATH_FLAGGED), 2);
  words[base + 8] = ins_jump(base + 11);
  words[base + 9] = ins_branch(0, 0, 0, EQR_POLICY_DEFAULT, base + 10, base + 10);
  words[base + 10] = ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(run, block, PATH_TIMEOUT), 3);
  return base + 11;
}

static void expect_path(int run, int block, int path) {
  if (expected_code_count < MAX_CODES) expected_codes[expected_code_count++] = path_code(run, block, path);
}

/* Without peer ports the jump still counts, and a peer WAIT is a program error */
static void build_without_peers(void) {
  note("no peer ports: PEER_ENABLE reads 0 and a peer WAIT aborts PROGRAM");
  write_reg(EQR_PEER_ENABLE, 0x7F);
  expect_reg(EQR_PEER_ENABLE, 0, 0xFFFFFFFFu);
  uint64_t program[] = {
      ins_set(EXPECTED_REG, 0),
      ins_wait_peer(0, EXPECTED_REG, PEER_TIMEOUT, 2),
      ins_halt(),
  };
  load_program(program, 3);
  write_reg(EQR_START_PC, 0);
  jump_to(JUMP_BASE);
  idle_until(JUMP_BASE + START_AT);
  start_program();
  wait_halt(2000, EQR_STATE_ABORTED);
  expect_status(EQR_STATE_ABORTED, EQR_ABORT_PROGRAM, 1);
  expect_counter(EQR_ERR_TIMEBASE, 1);
  expect_counter(EQR_ERR_ABORTED, 1);
  expected_records = 0;
}

/* A WAIT on port 0 runs across the jump. The frame it expects is on the port at J + k, with older
   frames before it and newer ones after it, one per cycle from J - 4 to J + 4. */
#define ACROSS_WAIT_PC 1
#define ACROSS_SEND_PC 5
#define ACROSS_TRIG_PC 6
#define ACROSS_HALT_PC 7
#define ACROSS_EXPECTED 8

struct across_outcome {
  uint32_t state;
  uint32_t cause;
  unsigned pc;
};

static int across_lates;
static int across_aborts;

/* The outcome the spec gives for the expected frame on the port at J + k */
static struct across_outcome across_expected(int k, int backward) {
  /* Visible at J + k + 2, past the emptying, so the WAIT is still waiting when the abort takes effect */
  if (k >= 0) return (struct across_outcome){EQR_STATE_ABORTED, EQR_ABORT_TIMEBASE, ACROSS_WAIT_PC};

  /* The WAIT completes at J + k + 2 with its joined BRANCH, then SEND, TRIG and HALT follow one a cycle */
  int send_at = k + 3;
  int trig_at = k + 4;
  int halt_at = k + 5;
  if (send_at == 2) return (struct across_outcome){EQR_STATE_ABORTED, EQR_ABORT_TIMEBASE, ACROSS_SEND_PC};

  /* RTIME is on the old timebase when the WAIT completed before J */
  int rtime_old = k + 2 < 0;
  if (rtime_old && !backward) return (struct across_outcome){EQR_STATE_ABORTED, EQR_ABORT_LATE, ACROSS_TRIG_PC};
  if (trig_at == 2) return (struct across_outcome){EQR_STATE_ABORTED, EQR_ABORT_TIMEBASE, ACROSS_TRIG_PC};
  if (halt_at == 2) return (struct across_outcome){EQR_STATE_ABORTED, EQR_ABORT_TIMEBASE, ACROSS_HALT_PC};
  return (struct across_outcome){EQR_STATE_HALTED, EQR_ABORT_NONE, 0};
}

static void build_jump_wait_frames(void) {
  default_stim(EQR_NUM_TONES, 64);
  stim.noise_sigma = 0.0;
  plan_open();
  if (EQR_NUM_PEERS == 0) {
    build_without_peers();
    return;
  }
  stim.peers = play_frames;

  uint64_t program[] = {
      ins_set(EXPECTED_REG, ACROSS_EXPECTED),
      ins_wait_peer(0, EXPECTED_REG, PEER_TIMEOUT, 11),
      ins_branch(1, 1, 0, EQR_POLICY_DEFAULT, 9, 5),
      ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(0, 0, PATH_CLEAR), 0),
      ins_halt(),
      ins_send_value(1),
      ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(0, 0, PATH_EXCITED), 1),
      ins_halt(),
      ins_halt(),
      ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(0, 0, PATH_FLAGGED), 2),
      ins_halt(),
      ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(0, 0, PATH_TIMEOUT), 3),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  write_reg(EQR_START_PC, 0);
  uint32_t enabled = 1u | (other_port >= 0 ? 1u << other_port : 0u);
  write_reg(EQR_PEER_ENABLE, enabled);

  note("WAIT on port 0 across a jump, its frame on the port from J - 4 to J + 3, forward and backward");
  across_lates = 0;
  across_aborts = 0;
  for (int backward = 0; backward < 2; backward++) {
    for (int k = FIRST_REL; k < LAST_REL; k++) {
      int run = run_open(backward);
      const struct jump_run *entry = &runs[run];

      /* Older frames up to 7 behind, the expected one at J + k, newer ones after it. From J + 3
         the sequence skips 5 numbers, which only a new base takes without a loss. */
      for (int rel = FIRST_REL; rel <= LAST_REL; rel++) {
        int seq = ACROSS_EXPECTED + rel - k + (rel >= 3 ? 5 : 0);
        add_frame(run, 0, rel, frame_word(seq, rel == k ? 1 : 0, 0));
        if (other_port >= 0) add_frame(run, other_port, rel, frame_word(3 * run + rel + (rel >= 3 ? 7 : 0), 2, 0));
      }

      jump_to(entry->mark);
      idle_until(entry->mark + START_AT);
      timed_write(EQR_CTRL, EQR_CTRL_START);
      idle_until(entry->mark + JUMP_AT);
      jump_to(entry->new_mark);

      struct across_outcome outcome = across_expected(k, backward);
      if (outcome.state == EQR_STATE_HALTED)
        snprintf(runs[run].label, sizeof runs[run].label, "%s jump, expected frame at J%+d, halted",
                 backward ? "backward" : "forward", k);
      else
        snprintf(runs[run].label, sizeof runs[run].label, "%s jump, expected frame at J%+d, aborted cause %u at PC %u",
                 backward ? "backward" : "forward", k, outcome.cause, outcome.pc);
      wait_halt(2000, outcome.state);
      if (outcome.state == EQR_STATE_ABORTED) {
        expect_status(outcome.state, outcome.cause, outcome.pc);
        across_aborts++;
        across_lates += outcome.cause == EQR_ABORT_LATE;
      } else {
        expect_reg(EQR_STATUS, outcome.state, EQR_STATUS_STATE_MASK);
      }
      drain(2000);
    }
  }

  note("reading the counters: one timebase error per jump, no frame lost");
  expect_counter(EQR_ERR_TIMEBASE, (uint32_t)(2 * run_count));
  expect_counter(EQR_ERR_ABORTED, (uint32_t)across_aborts);
  expect_counter(EQR_ERR_LATE, (uint32_t)across_lates);
  expect_counter(EQR_ERR_CRC, 0);
  expect_counter(EQR_ERR_LOST_FRAMES, 0);
  expect_counter(EQR_ERR_QUEUE_OVERFLOW, 0);
  expected_records = 0;
}

static void finish_jump_wait_frames(void) {
  if (EQR_NUM_PEERS == 0) return;
  check_reached();
  report("%d runs, %d aborted (%d LATE), every path trigger discarded", run_count, across_aborts, across_lates);
  check_paths();
}

/* No peer WAIT across the jump: the sequencer is halted, or stalled in a WAITUNTIL. Four frames queued
   before a backward jump would be newer than the frame that the program expects after its restart. */
#define IDLE_HOLD_PC 1
#define IDLE_RESTART_PC 16
#define IDLE_RUNS 4

static void build_jump_idle_frames(void) {
  default_stim(EQR_NUM_TONES, 64);
  stim.noise_sigma = 0.0;
  plan_open();
  if (EQR_NUM_PEERS == 0) {
    build_without_peers();
    return;
  }
  stim.peers = play_frames;

  /* The holding program at 0 and the restart program at 16 */
  static uint64_t words[64];
  memset(words, 0, sizeof words);
  words[0] = ins_setref(BASE_NOW, 0);
  words[1] = ins_waituntil(HOLD_UNTIL);
  words[2] = ins_halt();
  uint32_t enabled = 1u | (other_port >= 0 ? 1u << other_port : 0u);
  write_reg(EQR_PEER_ENABLE, enabled);

  note("frames from J - 4 to J + 4 on the ports with no peer WAIT running, then a restart");
  int aborts = 0;
  for (int index = 0; index < IDLE_RUNS; index++) {
    int holding = index >= 2;
    int backward = !(index & 1);
    int run = run_open(backward);
    const struct jump_run *entry = &runs[run];
    snprintf(runs[run].label, sizeof runs[run].label, "%s jump, sequencer %s", backward ? "backward" : "forward",
             holding ? "in a WAITUNTIL" : "halted");
    int expected = 5 + 3 * run;
    int expected_other = 11 + 5 * run;

    /* Stale frames run 1 to 4 ahead of the expected number. The first frame after the emptying
       starts a new base 2 behind it, and the peer's frame after the restart follows on. */
    for (int rel = FIRST_REL; rel <= LAST_REL; rel++) {
      int seq = rel < 3 ? expected + 5 + rel : expected - 5 + rel;
      add_frame(run, 0, rel, frame_word(seq, 2, 0));
      if (other_port >= 0) {
        int seq_other = rel < 3 ? expected_other + 5 + rel : expected_other - 5 + rel;
        add_frame(run, other_port, rel, frame_word(seq_other, 1, 0));
      }
    }
    add_frame(run, 0, LATE_FRAME, frame_word(expected, 1, 0));
    if (other_port >= 0) add_frame(run, other_port, LATE_FRAME_OTHER, frame_word(expected_other, 0, 0));

    int pc = wait_block(words, IDLE_RESTART_PC, 0, expected, run, 0);
    expect_path(run, 0, PATH_EXCITED);
    if (other_port >= 0) {
      pc = wait_block(words, pc, other_port, expected_other, run, 1);
      expect_path(run, 1, PATH_CLEAR);
    }
    words[pc++] = ins_halt();
    load_program(words, pc);

    jump_to(entry->mark);
    if (holding) {
      idle_until(entry->mark + START_AT - 2);
      timed_write(EQR_START_PC, 0);
      timed_write(EQR_CTRL, EQR_CTRL_START);
    }
    idle_until(entry->mark + JUMP_AT);
    jump_to(entry->new_mark);

    idle_until(entry->new_mark + RESTART_AT);
    if (holding) {
      timed_status(EQR_STATE_ABORTED, EQR_ABORT_TIMEBASE, IDLE_HOLD_PC);
      aborts++;
    }
    timed_write(EQR_START_PC, IDLE_RESTART_PC);
    start_program();
    wait_halt(3000, EQR_STATE_HALTED);
    drain(2000);
  }

  note("reading the counters");
  expect_counter(EQR_ERR_TIMEBASE, (uint32_t)(2 * run_count));
  expect_counter(EQR_ERR_ABORTED, (uint32_t)aborts);
  expect_counter(EQR_ERR_CRC, 0);
  expect_counter(EQR_ERR_LOST_FRAMES, 0);
  expect_counter(EQR_ERR_QUEUE_OVERFLOW, 0);
  expected_records = 0;
}

static void finish_jump_idle_frames(void) {
  if (EQR_NUM_PEERS == 0) return;
  check_reached();
  check_paths();
}

/* The START write completes at J + 1, so the program starts on the new timebase and its first WAIT
   sees the frames after the emptying. TREF is the stamp of J + 2, so a frame on the port at J + 2
   would pass the earliest check if it were kept. */
static int start_crc_errors;
static int start_lost;

static void build_jump_start_frames(void) {
  default_stim(EQR_NUM_TONES, 64);
  stim.noise_sigma = 0.0;
  plan_open();
  if (EQR_NUM_PEERS == 0) {
    build_without_peers();
    return;
  }
  stim.peers = play_frames;
  uint32_t enabled = 1u | (other_port >= 0 ? 1u << other_port : 0u);
  write_reg(EQR_PEER_ENABLE, enabled);
  write_reg(EQR_START_PC, 0);

  note("CTRL.START completes at J + 1, with frames on the ports from J - 4 to J + 4");
  start_crc_errors = 0;
  start_lost = 0;
  static uint64_t words[64];
  for (int backward = 0; backward < 2; backward++) {
    int run = run_open(backward);
    const struct jump_run *entry = &runs[run];
    snprintf(runs[run].label, sizeof runs[run].label, "%s jump, START write completing at J+1",
             backward ? "backward" : "forward");
    int base = 9 + 4 * run;
    int base_other = 2 + 7 * run;

    /* Port 0: a CRC error at J - 2, so J - 1 counts one lost frame and carries marks that the
       emptying throws away. J + 2 and J + 3 both carry the number the first WAIT expects, the
       first excited and the second not; J + 4 follows J + 3. */
    for (int rel = FIRST_REL; rel <= LAST_REL; rel++) {
      int seq = rel <= 2 ? base - 2 + rel : base + rel - 3;
      int state = rel == 2 ? 1 : rel == 4 ? 1 : 0;
      int data = frame_word(seq, state, 0);
      if (rel == -2) data ^= 0x01;
      add_frame(run, 0, rel, data);
      if (other_port >= 0) {
        int seq_other = rel <= 2 ? base_other - 10 + rel : base_other + rel - 3;
        add_frame(run, other_port, rel, frame_word(seq_other, rel <= 2 ? 1 : 2, 0));
      }
    }
    start_crc_errors++;
    start_lost++;

    int pc = wait_block(words, 0, 0, base, run, 0);
    expect_path(run, 0, PATH_CLEAR);
    pc = wait_block(words, pc, 0, base + 1, run, 1);
    expect_path(run, 1, PATH_EXCITED);
    if (other_port >= 0) {
      pc = wait_block(words, pc, other_port, base_other, run, 2);
      expect_path(run, 2, PATH_CLEAR);
    }
    words[pc++] = ins_halt();
    load_program(words, pc);

    jump_to(entry->mark);
    idle_until(entry->mark + JUMP_AT);
    jump_to(entry->new_mark);
    start_program();
    wait_halt(3000, EQR_STATE_HALTED);
    expect_reg(EQR_STATUS, EQR_STATE_HALTED, EQR_STATUS_STATE_MASK);
    drain(2000);
  }

  note("reading the counters");
  expect_counter(EQR_ERR_TIMEBASE, (uint32_t)(2 * run_count));
  expect_counter(EQR_ERR_ABORTED, 0);
  expect_counter(EQR_ERR_CRC, (uint32_t)start_crc_errors);
  expect_counter(EQR_ERR_LOST_FRAMES, (uint32_t)start_lost);
  expect_counter(EQR_ERR_QUEUE_OVERFLOW, 0);
  expected_records = 0;
}

static void finish_jump_start_frames(void) {
  if (EQR_NUM_PEERS == 0) return;
  check_reached();
  check_paths();
}


const struct scenario eqr_jump_scenarios[] = {
    {"jump_wait_frames", build_jump_wait_frames, finish_jump_wait_frames},
    {"jump_idle_frames", build_jump_idle_frames, finish_jump_idle_frames},
    {"jump_start_frames", build_jump_start_frames, finish_jump_start_frames},
};

const int eqr_jump_scenario_count = (int)(sizeof eqr_jump_scenarios / sizeof eqr_jump_scenarios[0]);
