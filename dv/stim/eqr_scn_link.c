/* Eder-QRS result link scenarios */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_scn_lib.h"

#define LINK_LENGTH 64
#define SHOT_PERIOD 400
#define PEER_TIMEOUT 100
#define TONE_TIMEOUT 2000
#define FIRST_REF 48
#define EXPECTED_REG 2
#define PEER_EVENTS 4096
#define FRAMES_IN_FLIGHT 256
#define MAX_SHOTS 40
#define MAX_WAITS 2
#define WAIT_BLOCK 10
#define FAIL_CODE 0x7E
/* A WAIT that completes at once is followed 5 cycles after it started, so RTIME + 3 would be late */
#define PATH_OFFSET 8
#define RX_BURST 10

enum { PATH_CLEAR, PATH_EXCITED, PATH_FLAGGED, PATH_TIMEOUT };

/* A frame a peer sends, timed from one of the design's readout triggers */
struct peer_event {
  int shot;
  int delay;
  int port;
  int data;
};

struct peer_frame {
  int64_t cycle;
  int port;
  int data;
};

struct link_wait {
  int port;
  int expected;
  int path;
};

struct link_shot {
  int waits;
  struct link_wait wait[MAX_WAITS];
};

static struct peer_event events[PEER_EVENTS];
static int event_count;
static int event_next;
static struct peer_frame flying[FRAMES_IN_FLIGHT];
static int flying_count;
static int64_t peer_cycle;
static int readouts_seen;
static int triggers_read;
static int peer_seq[EQR_STIM_PORTS];
static int chatter_port;
static int chatter_period;
static int chatter_sent;
static int corrupted_sent;

static struct link_shot plan[MAX_SHOTS];
static int plan_shots;
static int plan_first;
static int shot_period = SHOT_PERIOD;
static int window_length = LINK_LENGTH;
static int expected_codes[4096];
static int expected_code_count;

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

/* Peer side */
static void peer_open(void) {
  shot_period = SHOT_PERIOD;
  window_length = LINK_LENGTH;
  expected_code_count = 0;
  event_count = 0;
  event_next = 0;
  flying_count = 0;
  peer_cycle = 0;
  readouts_seen = 0;
  triggers_read = 0;
  memset(peer_seq, 0, sizeof peer_seq);
  chatter_port = -1;
  chatter_period = 0;
  chatter_sent = 0;
  corrupted_sent = 0;
}

static void add_event(int shot, int delay, int port, int data) {
  if (event_count >= PEER_EVENTS) {
    fprintf(stderr, "link: peer event list full\n");
    exit(1);
  }
  events[event_count++] = (struct peer_event){shot, delay, port, data};
}

/* Send the port's next frame; returns its sequence number */
static int peer_send(int shot, int delay, int port, int state, int flagged) {
  int seq = peer_seq[port];
  peer_seq[port] = (seq + 1) & 15;
  add_event(shot, delay, port, frame_word(seq, state, flagged));
  return seq;
}

/* Send the next frame with one CRC bit inverted */
static int peer_send_corrupt(int shot, int delay, int port, int state) {
  int seq = peer_seq[port];
  peer_seq[port] = (seq + 1) & 15;
  add_event(shot, delay, port, frame_word(seq, state, 0) ^ 0x10);
  corrupted_sent++;
  return seq;
}

/* A frame the peer counts but never puts on the wire */
static int peer_lose(int port) {
  int seq = peer_seq[port];
  peer_seq[port] = (seq + 1) & 15;
  return seq;
}

static int by_shot(const void *left, const void *right) {
  const struct peer_event *a = left;
  const struct peer_event *b = right;
  if (a->shot != b->shot) return (a->shot > b->shot) - (a->shot < b->shot);
  return (a->delay > b->delay) - (a->delay < b->delay);
}

static void launch(int64_t cycle, int port, int data) {
  if (flying_count >= FRAMES_IN_FLIGHT) {
    fprintf(stderr, "link: too many frames in flight\n");
    exit(1);
  }
  flying[flying_count++] = (struct peer_frame){cycle, port, data};
}

/* Called once per cycle from the feedline model */
static void play_peers(int64_t ts, int *rx_valid, int *rx_data) {
  (void)ts;

  /* Time new frames from readout triggers seen last cycle */
  while (triggers_read < eqr_stim_trigger_count()) {
    const struct eqr_stim_trigger_seen *seen = eqr_stim_trigger_at(triggers_read++);
    if (seen->channel != READOUT_CHANNEL) continue;
    int shot = readouts_seen++;
    while (event_next < event_count && events[event_next].shot < shot) event_next++;
    for (; event_next < event_count && events[event_next].shot == shot; event_next++)
      launch(peer_cycle + events[event_next].delay - 1, events[event_next].port, events[event_next].data);
  }

  /* Free-running peer */
  if (chatter_port >= 0 && peer_cycle % chatter_period == 0) {
    int seq = peer_seq[chatter_port];
    peer_seq[chatter_port] = (seq + 1) & 15;
    launch(peer_cycle, chatter_port, frame_word(seq, chatter_sent % 3, 0));
    chatter_sent++;
  }

  /* Put due frames on their ports, one per port and cycle */
  for (int index = 0; index < flying_count;) {
    struct peer_frame *frame = &flying[index];
    if (frame->cycle > peer_cycle) {
      index++;
      continue;
    }
    if (rx_valid[frame->port]) {
      frame->cycle = peer_cycle + 1;
      index++;
      continue;
    }
    rx_valid[frame->port] = 1;
    rx_data[frame->port] = frame->data;
    flying[index] = flying[--flying_count];
  }
  peer_cycle++;
}

/* Program side */
static uint64_t ins_wait_peer(int port, int reg, uint32_t earliest, uint32_t timeout, int timeout_target) {
  return EQR_F_OP(EQR_OP_WAIT) | EQR_F_PEER_MODE(1) | EQR_F_EARLIEST(earliest) | EQR_F_PEER(port) |
         EQR_F_REG(reg) | EQR_F_TIMEOUT_TARGET(timeout_target) | EQR_F_T(timeout);
}

static uint64_t ins_send_last(int tone) { return EQR_F_OP(EQR_OP_SEND) | EQR_F_SEND_TONE(tone); }

static uint64_t ins_send_value(int state, int flagged) {
  return EQR_F_OP(EQR_OP_SEND) | EQR_F_SEND_IMMEDIATE(1) | EQR_F_SEND_STATE(state) |
         EQR_F_SEND_FLAGGED(flagged);
}

static int path_code(int shot, int wait, int path) { return (shot & 31) << 3 | wait << 2 | path; }

static int path_expected(int state, int flagged) {
  if (flagged) return PATH_FLAGGED;
  return state == 1 ? PATH_EXCITED : PATH_CLEAR;
}

static void plan_open(int first) {
  memset(plan, 0, sizeof plan);
  plan_shots = 0;
  plan_first = first;
}

/* Expect the path triggers of the first shots of the plan, in order.
   A timeout sets FLAGACC and its path has no BRANCH to clear it, so the next
   peer wait of the same shot that completes takes the flagged path. */
static void expect_plan(int shots) {
  for (int shot = 0; shot < shots; shot++) {
    int flag_carried = 0;
    for (int wait = 0; wait < plan[shot].waits; wait++) {
      int path = plan[shot].wait[wait].path;
      if (path == PATH_TIMEOUT) {
        flag_carried = 1;
      } else if (flag_carried) {
        path = PATH_FLAGGED;
        flag_carried = 0;
      }
      expected_codes[expected_code_count++] = path_code(plan_first + shot, wait, path);
    }
  }
}

static void plan_wait(int shot, int port, int expected, int path) {
  struct link_shot *entry = &plan[shot];
  entry->wait[entry->waits++] = (struct link_wait){port, expected & 15, path};
  if (shot + 1 > plan_shots) plan_shots = shot + 1;
}

/* One readout per shot on a fixed period, then the peer waits of the plan */
static int link_program(uint64_t *words, int capacity, int tones, int send_last, int loops) {
  int pc = 0;
  int fail = 0;
  words[pc++] = ins_set(1, loops);
  words[pc++] = ins_setref(BASE_NOW, FIRST_REF);
  int body = pc;
  for (int shot = 0; shot < plan_shots; shot++) {
    const struct link_shot *entry = &plan[shot];
    if (pc + 5 + WAIT_BLOCK * entry->waits + 3 > capacity) {
      fprintf(stderr, "link: program too long\n");
      exit(1);
    }
    words[pc++] = ins_measure(BASE_TREF, 0, 0, 0, all_tones(tones), window_length);
    words[pc++] = ins_wait(0, all_tones(tones), TONE_TIMEOUT, 0x3FF);
    words[pc] = ins_branch(0, 0, 0, EQR_POLICY_DEFAULT, pc + 1, pc + 1);
    pc++;
    words[pc++] = send_last ? ins_send_last(0) : ins_send_value(shot % 3, shot % 5 == 4);
    for (int wait = 0; wait < entry->waits; wait++) {
      int base = pc;
      int code = plan_first + shot;
      words[base + 0] = ins_set(EXPECTED_REG, entry->wait[wait].expected);
      words[base + 1] = ins_wait_peer(entry->wait[wait].port, EXPECTED_REG, 0, PEER_TIMEOUT, base + 9);
      words[base + 2] = ins_branch(1, 1, 0, EQR_POLICY_DEFAULT, base + 7, base + 5);
      words[base + 3] = ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(code, wait, PATH_CLEAR), 0);
      words[base + 4] = ins_jump(base + WAIT_BLOCK);
      words[base + 5] = ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(code, wait, PATH_EXCITED), 1);
      words[base + 6] = ins_jump(base + WAIT_BLOCK);
      words[base + 7] = ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(code, wait, PATH_FLAGGED), 2);
      words[base + 8] = ins_jump(base + WAIT_BLOCK);
      words[base + 9] = ins_trig(BASE_TREF, (uint32_t)(shot_period - 40 - 8 * wait), CONDITIONAL_CHANNEL,
                                 path_code(code, wait, PATH_TIMEOUT), 3);
      pc += WAIT_BLOCK;
    }
    words[pc++] = ins_setref(BASE_TREF, (uint32_t)shot_period);
  }
  words[pc++] = ins_loop(1, body);
  words[pc++] = ins_halt();
  fail = pc;
  words[pc++] = ins_irq(FAIL_CODE);
  words[pc++] = ins_halt();

  /* Point the tone timeouts at the failure exit */
  for (int index = 0; index < fail; index++)
    if ((words[index] >> 59) == EQR_OP_WAIT && !((words[index] >> 58) & 1) && ((words[index] >> 20) & 0x3FF) == 0x3FF)
      words[index] = (words[index] & ~(0x3FFull << 20)) | EQR_F_TIMEOUT_TARGET(fail);
  return pc;
}

static void load_link_program(int tones, int send_last, int loops) {
  static uint64_t words[1024];
  int count = link_program(words, 1024, tones, send_last, loops);
  load_program(words, count);
  write_reg(EQR_START_PC, 0);
}

static void arm_peers(void) {
  qsort(events, (size_t)event_count, sizeof events[0], by_shot);
  stim.peers = play_peers;
}

/* Compare the path triggers with the expected list, shot by shot */
static void check_paths(void) {
  static int seen_codes[4096];
  int index = 0;
  int mismatches = 0;
  for (int at = 0; at < seen_trigger_count() && index < 4096; at++) {
    const struct eqr_stim_trigger_seen *seen = seen_trigger_at(at);
    if (seen->channel == CONDITIONAL_CHANNEL) seen_codes[index++] = seen->waveform;
  }

  /* A timeout path triggers late in its shot, so put each shot's waits back in program order */
  for (int at = 1; at < index; at++) {
    int previous = seen_codes[at - 1], current = seen_codes[at];
    if (previous >> 3 == current >> 3 && (previous & 4) > (current & 4)) {
      seen_codes[at - 1] = current;
      seen_codes[at] = previous;
    }
  }

  for (int at = 0; at < index && at < expected_code_count; at++) {
    if (seen_codes[at] == expected_codes[at]) continue;
    if (mismatches < 10)
      report("peer wait %d (shot code %d, wait %d) took path %d, expected path %d", at, expected_codes[at] >> 3,
             (expected_codes[at] >> 2) & 1, seen_codes[at] & 3, expected_codes[at] & 3);
    mismatches++;
  }
  checkf(index == expected_code_count, "%d peer waits resolved, expected %d", index, expected_code_count);
  checkf(mismatches == 0, "%d peer waits took the wrong path", mismatches);
}

static int count_path(int path) {
  int count = 0;
  for (int at = 0; at < seen_trigger_count(); at++) {
    const struct eqr_stim_trigger_seen *seen = seen_trigger_at(at);
    if (seen->channel == CONDITIONAL_CHANNEL && (seen->waveform & 3) == path) count++;
  }
  return count;
}

/* With no peer ports a peer WAIT is a program error */
static void build_no_peers(void) {
  default_stim(EQR_NUM_TONES, LINK_LENGTH);
  note("no peer ports: PEER_ENABLE stays 0 and a peer WAIT aborts PROGRAM");
  write_reg(EQR_PEER_ENABLE, 0x7F);
  expect_reg(EQR_PEER_ENABLE, 0, 0xFFFFFFFFu);
  uint64_t program[] = {
      ins_send_value(1, 0),
      ins_set(EXPECTED_REG, 0),
      ins_wait_peer(0, EXPECTED_REG, 0, PEER_TIMEOUT, 4),
      ins_halt(),
      ins_halt(),
  };
  load_program(program, 5);
  write_reg(EQR_START_PC, 0);
  run_to_halt(2000, EQR_STATE_ABORTED);
  expect_state(EQR_STATE_ABORTED, EQR_ABORT_PROGRAM);
  expect_reg(EQR_STATUS, 2u << EQR_STATUS_PC_SHIFT, EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), 1, 0xFFFFFFFFu);
  expected_records = 0;
}

/* Corrupted, lost, late, early, newer, flagged and overflowing frames on two peers */
static void build_link_exchange(void) {
  if (EQR_NUM_PEERS == 0) {
    build_no_peers();
    return;
  }
  int tones = EQR_NUM_TONES;
  int port_a = 0;
  int port_b = EQR_NUM_PEERS > 1 ? EQR_NUM_PEERS - 1 : -1;
  int port_off = EQR_NUM_PEERS > 2 ? 1 : -1;
  int shots = 16;
  struct profile shape = {tones, LINK_LENGTH, 0, 0, 1, 0};
  default_stim(tones, LINK_LENGTH);
  stim.p_decay = 0.0;
  peer_open();
  plan_open(0);
  peer_seq[port_a] = 5;
  if (port_b >= 0) peer_seq[port_b] = 12;
  if (port_off >= 0) peer_seq[port_off] = 3;

  int crc_errors = 0, lost = 0, overflows = 0;
  for (int shot = 0; shot < shots; shot++) {
    int delay_a = 30 + 9 * (shot % 7);
    int delay_b = 40 + 11 * (shot % 5);
    int state = (shot * 7 + 1) % 3;
    int seq;

    /* Port A */
    switch (shot) {
      case 2:
        seq = peer_send_corrupt(shot, delay_a, port_a, state);
        plan_wait(shot, port_a, seq, PATH_TIMEOUT);
        crc_errors++;
        break;
      case 3:
        seq = peer_send(shot, delay_a, port_a, state, 0);
        plan_wait(shot, port_a, seq, PATH_FLAGGED);
        lost++;
        break;
      case 4:
        seq = peer_lose(port_a);
        plan_wait(shot, port_a, seq, PATH_TIMEOUT);
        break;
      case 5:
        seq = peer_send(shot, delay_a, port_a, state, 0);
        plan_wait(shot, port_a, seq, PATH_FLAGGED);
        lost++;
        break;
      case 6:
        /* Arrives after the next shot's earliest time, with a good CRC and the next sequence number */
        seq = peer_send(shot + 1, 5, port_a, 1, 0);
        plan_wait(shot, port_a, seq, PATH_TIMEOUT);
        break;
      case 8:
        seq = peer_send(shot, delay_a, port_a, state, 0);
        plan_wait(shot, port_a, seq - 2, PATH_FLAGGED);
        break;
      case 10:
        /* Sent before this shot's earliest time, so the frame after it is newer than expected */
        seq = peer_send(shot - 1, SHOT_PERIOD - 6, port_a, 1, 0);
        peer_send(shot, delay_a, port_a, state, 0);
        plan_wait(shot, port_a, seq, PATH_FLAGGED);
        break;
      case 12:
        seq = peer_send(shot, delay_a, port_a, state, 1);
        plan_wait(shot, port_a, seq, PATH_FLAGGED);
        break;
      default:
        seq = peer_send(shot, delay_a, port_a, state, 0);
        plan_wait(shot, port_a, seq, path_expected(state, 0));
        break;
    }

    /* Port B, back to back with port A, and a burst of ten that overfills its queue */
    if (port_b >= 0) {
      int state_b = (shot + 2) % 3;
      if (shot == 1 || shot == 11) delay_b = delay_a + (shot == 11);
      if (shot == 13) {
        int first = 0;
        for (int burst = 0; burst < RX_BURST; burst++) {
          int sent = peer_send(shot, 10 + burst, port_b, burst % 3, 0);
          if (burst == 0) first = sent;
        }
        overflows += RX_BURST - 8;
        plan_wait(shot, port_b, first + 7, path_expected(7 % 3, 0));
      } else {
        seq = peer_send(shot, delay_b, port_b, state_b, 0);
        plan_wait(shot, port_b, seq, shot == 14 ? PATH_FLAGGED : path_expected(state_b, 0));
      }
    }

    /* A disabled port carries traffic that must be ignored */
    if (port_off >= 0) peer_send(shot, delay_a, port_off, 1, 0);
  }
  expect_plan(shots);
  arm_peers();

  uint32_t enabled = (1u << port_a) | (port_b >= 0 ? 1u << port_b : 0);
  configure(&shape);
  write_reg(EQR_PEER_ENABLE, enabled);
  expect_reg(EQR_PEER_ENABLE, enabled, 0xFFFFFFFFu);
  load_link_program(tones, 1, 1);
  note("running 16 shots against the peers");
  run_to_halt(40000, EQR_STATE_HALTED);
  drain(20000);
  expect_reg(EQR_ERR(EQR_ERR_CRC), (uint32_t)crc_errors, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_LOST_FRAMES), (uint32_t)lost, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_QUEUE_OVERFLOW), (uint32_t)overflows, 0xFFFFFFFFu);
  expected_records = shots * tones;
}

static void report_paths(void) {
  report("%d peer waits: %d clear, %d excited, %d flagged, %d timed out; %d corrupted frames sent",
         expected_code_count, count_path(PATH_CLEAR), count_path(PATH_EXCITED), count_path(PATH_FLAGGED),
         count_path(PATH_TIMEOUT), corrupted_sent);
}

static void finish_link_exchange(void) {
  if (EQR_NUM_PEERS == 0) {
    checkf(count_path(PATH_TIMEOUT) + count_path(PATH_CLEAR) + count_path(PATH_FLAGGED) == 0,
           "no peer wait resolved without peers");
    return;
  }
  check_paths();
  report_paths();
}

/* The peer is at sequence 10 when the block is reset in mid-traffic */
static void build_link_reset(void) {
  if (EQR_NUM_PEERS == 0) {
    build_no_peers();
    return;
  }
  int tones = EQR_NUM_TONES;
  int port_a = 0;
  int port_chatter = EQR_NUM_PEERS > 1 ? 1 : -1;
  int before = 8, after = 6;
  default_stim(tones, LINK_LENGTH);
  peer_open();
  peer_seq[port_a] = 2;

  /* First run: 12 shots planned, the reset lands after the eighth */
  plan_open(0);
  for (int shot = 0; shot < 12; shot++) {
    int state = shot % 3;
    int seq = (2 + shot) & 15;
    if (shot < before) peer_send(shot, 30 + 7 * shot, port_a, state, 0);
    plan_wait(shot, port_a, seq, path_expected(state, 0));
  }
  expect_plan(before);
  uint32_t enabled = 1u | (port_chatter >= 0 ? 1u << port_chatter : 0);
  write_reg(EQR_PEER_ENABLE, enabled);
  load_link_program(tones, 0, 1);
  if (port_chatter >= 0) {
    chatter_port = port_chatter;
    chatter_period = 13;
  }
  note("first run, reset after eight shots with the peer at sequence 10");
  write_reg(EQR_CTRL, EQR_CTRL_START);
  idle(FIRST_REF + 3 + 7 * SHOT_PERIOD + 200);
  reset(3);
  expect_cleared();

  /* Second run: the sequence carries on from 10 */
  peer_seq[port_a] = 2 + before;
  plan_open(16);
  for (int shot = 0; shot < after; shot++) {
    int state = (shot + 1) % 3;
    int seq = peer_send(before + shot, 30 + 5 * shot, port_a, state, 0);
    plan_wait(shot, port_a, seq, path_expected(state, 0));
  }
  expect_plan(after);
  arm_peers();
  note("second run after the reset, expecting sequence 10 onwards");
  write_reg(EQR_PEER_ENABLE, enabled);
  load_link_program(tones, 0, 1);
  run_to_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  expect_reg(EQR_ERR(EQR_ERR_LOST_FRAMES), 0, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_CRC), 0, 0xFFFFFFFFu);
  expected_records = (before + after) * tones;
}

static void finish_link_reset(void) {
  if (EQR_NUM_PEERS == 0) return;
  check_paths();
  checkf(count_path(PATH_TIMEOUT) == 0, "no peer wait timed out (%d did)", count_path(PATH_TIMEOUT));
  checkf(count_path(PATH_FLAGGED) == 0, "no peer result flagged (%d were)", count_path(PATH_FLAGGED));
  report_paths();
  report("free-running peer sent %d frames", chatter_sent);
}

/* A port enabled while the program runs takes its first frame as the base */
static void build_link_enable(void) {
  if (EQR_NUM_PEERS == 0) {
    build_no_peers();
    return;
  }
  int tones = EQR_NUM_TONES;
  int port = EQR_NUM_PEERS - 1;
  int shots = 6, enable_at = 2;
  default_stim(tones, LINK_LENGTH);
  peer_open();
  peer_seq[port] = 9;
  plan_open(0);
  for (int shot = 0; shot < shots; shot++) {
    int state = (shot + 2) % 3;
    int seq = peer_send(shot, 40 + 3 * shot, port, state, 0);
    if (shot >= enable_at) plan_wait(shot, port, seq, path_expected(state, 0));
  }
  plan_shots = shots;
  expect_plan(shots);
  arm_peers();
  write_reg(EQR_PEER_ENABLE, 0);
  load_link_program(tones, 0, 1);
  note("frames on a disabled port, then the port is enabled between shots");
  write_reg(EQR_CTRL, EQR_CTRL_START);
  idle(FIRST_REF + 3 + (enable_at - 1) * SHOT_PERIOD + 200);
  write_reg(EQR_PEER_ENABLE, 1u << port);
  wait_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  expect_reg(EQR_ERR(EQR_ERR_LOST_FRAMES), 0, 0xFFFFFFFFu);
  expected_records = shots * tones;
}

static void finish_link_enable(void) {
  if (EQR_NUM_PEERS == 0) return;
  check_paths();
  checkf(count_path(PATH_TIMEOUT) + count_path(PATH_FLAGGED) == 0, "every wait after the enable is clean");
  report_paths();
}

/* Frames queued before a backward timebase jump are never consumed after it */
static void build_link_jump(void) {
  if (EQR_NUM_PEERS == 0) {
    build_no_peers();
    return;
  }
  int tones = EQR_NUM_TONES;
  int port = 0;
  default_stim(tones, LINK_LENGTH);
  peer_open();
  peer_seq[port] = 4;

  plan_open(0);
  int stale = 0;
  for (int shot = 0; shot < 3; shot++) {
    int state = shot % 3;
    int seq = peer_send(shot, 35, port, state, 0);
    plan_wait(shot, port, seq, path_expected(state, 0));
    if (shot == 2) {
      stale = peer_send(shot, 150, port, 1, 0);
      peer_send(shot, 151, port, 1, 0);
      peer_send(shot, 152, port, 1, 0);
    }
  }
  expect_plan(3);
  write_reg(EQR_PEER_ENABLE, 1u << port);
  load_link_program(tones, 0, 1);
  note("three shots, leaving three frames queued");
  run_to_halt(20000, EQR_STATE_HALTED);
  drain(20000);

  note("backward timebase jump with frames queued");
  jump_timebase(5000);
  idle(40);
  expect_reg(EQR_ERR(EQR_ERR_TIMEBASE), 1, 0xFFFFFFFFu);

  /* The oldest stale frame would match the first expected sequence number */
  plan_open(8);
  for (int shot = 0; shot < 3; shot++) {
    int state = (shot + 1) % 3;
    int seq = peer_send(3 + shot, 35, port, state, 0);
    plan_wait(shot, port, shot == 0 ? stale : seq, shot == 0 ? PATH_FLAGGED : path_expected(state, 0));
  }
  expect_plan(3);
  arm_peers();
  load_link_program(tones, 0, 1);
  note("three shots on the new timebase");
  run_to_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  expect_reg(EQR_ERR(EQR_ERR_LOST_FRAMES), 0, 0xFFFFFFFFu);
  expected_records = 6 * tones;
}

static void finish_link_jump(void) {
  if (EQR_NUM_PEERS == 0) return;
  check_paths();
  report_paths();
}

/* Long run with saturation bursts, valid gaps, corrupted frames and sink stalls */
static uint64_t mix_state;

static double mix_uniform(void) {
  mix_state ^= mix_state << 13;
  mix_state ^= mix_state >> 7;
  mix_state ^= mix_state << 17;
  return (double)(mix_state >> 11) * (1.0 / 9007199254740992.0);
}

static int mix_shots;
static int mix_peer_flagged;

static void build_fault_mix(void) {
  int tones = EQR_NUM_TONES;
  int length = EQR_MAX_WINDOW < 128 ? EQR_MAX_WINDOW : 128;
  int ports = EQR_NUM_PEERS > 1 ? 2 : EQR_NUM_PEERS;
  int loops = 125;
  struct profile shape = {tones, length, 1, 0x55 & all_tones(tones), 24, 0};
  default_stim(tones, length);
  stim.noise_sigma = 80.0;
  stim.saturation_fraction = 0.01;
  stim.gap_fraction = 0.001;
  peer_open();
  window_length = length;
  shot_period = length + 120 + ports * (PEER_TIMEOUT + 40);
  mix_state = 0x5DEECE66Dull;
  mix_shots = 16 * loops;
  mix_peer_flagged = 0;

  /* Peer frames for every shot; the plan covers one pass of the loop */
  int owed[2] = {0, 0};
  plan_open(0);
  for (int shot = 0; shot < mix_shots; shot++) {
    int flag_carried = 0;
    for (int wait = 0; wait < ports; wait++) {
      int port = wait == 0 ? 0 : EQR_NUM_PEERS - 1;
      int state = (int)(mix_uniform() * 3.0);
      int flagged = mix_uniform() < 0.01;
      int path;
      int seq;
      if (mix_uniform() < 1e-3) {
        seq = peer_send_corrupt(shot, 30 + 20 * wait, port, state);
        owed[wait] = 1;
        path = PATH_TIMEOUT;
      } else {
        seq = peer_send(shot, 30 + 20 * wait, port, state, flagged);
        path = flagged || owed[wait] || flag_carried ? PATH_FLAGGED : path_expected(state, 0);
        mix_peer_flagged += flagged;
        owed[wait] = 0;
      }

      /* A timeout leaves FLAGACC set for the next wait of the shot */
      flag_carried = path == PATH_TIMEOUT;
      if (shot < 16) plan_wait(shot, port, seq, path);
      expected_codes[expected_code_count++] = path_code(shot % 16, wait, path);
    }
  }
  plan_shots = 16;
  arm_peers();

  configure(&shape);
  if (ports > 0) write_reg(EQR_PEER_ENABLE, 1u | 1u << (EQR_NUM_PEERS - 1));
  load_link_program(tones, 1, loops);
  sink(85);
  note("running 2000 shots with the fault mix");
  run_to_halt(mix_shots * shot_period + 20000, EQR_STATE_HALTED);
  sink(100);
  drain(40000);
  read_reg(EQR_ERR(EQR_ERR_OVERRANGE));
  read_reg(EQR_ERR(EQR_ERR_GAP));
  expect_reg(EQR_ERR(EQR_ERR_CRC), (uint32_t)corrupted_sent, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), 0, 0xFFFFFFFFu);
  expected_records = mix_shots * tones;
  cycle_limit = mix_shots * shot_period + 200000;
}

static void finish_fault_mix(void) {
  int shots, saturated, gapped, decayed;
  eqr_stim_counts(&shots, &saturated, &gapped, &decayed);
  unsigned flag_counts[11] = {0};
  int unchecked = 0, guarded = 0, mismatched = 0, guard_differs = 0;
  uint64_t state_field = 3ull << EQR_REC_STATE_SHIFT;
  for (int index = 0; index < seen_record_count(); index++) {
    const struct seen_record *entry = seen_record_at(index);
    unsigned flags = REC_FLAGS(entry->beat0);
    for (int bit = 0; bit < 11; bit++) flag_counts[bit] += (flags >> bit) & 1;
    unsigned compared = REC_FLAGS(entry->mask0);
    guard_differs += ((flags ^ REC_FLAGS(entry->expect0)) & compared & EQR_FLAG_GUARD) != 0;

    /* A result the model cannot follow has its state masked */
    if (!(entry->mask0 & state_field)) {
      unchecked++;
      continue;
    }
    if (REC_FLAGS(entry->expect0) & EQR_FLAG_GUARD) guarded++;
    if ((entry->beat0 ^ entry->expect0) & state_field) mismatched++;
  }
  report("faults injected: %d shots, %d saturation bursts, %d valid gaps, %d corrupted frames, "
         "%d peer frames flagged by the peer, sink ready 85 percent",
         shots, saturated, gapped, corrupted_sent, mix_peer_flagged);
  report("flags seen: OVERRANGE %u, GAP %u, TIMEBASE %u, SATURATED %u, OUTLIER %u, GUARD %u, "
         "COLLISION %u, ABORTED %u, EARLY %u",
         flag_counts[0], flag_counts[1], flag_counts[2], flag_counts[3], flag_counts[4], flag_counts[5],
         flag_counts[6], flag_counts[7], flag_counts[10]);
  report("%d records with GUARD expected, %d GUARD flags differ, %d records the model cannot follow, "
         "%d state mismatches",
         guarded, guard_differs, unchecked, mismatched);
  checkf(shots == mix_shots, "%d readouts played, expected %d", shots, mix_shots);
  checkf(mismatched == 0, "%d state mismatches against the model", mismatched);
  checkf(guard_differs == 0, "%d GUARD flags differ from the model", guard_differs);
  checkf(saturated > 0 && flag_counts[0] > 0, "saturation bursts were injected and flagged");
  if (EQR_NUM_PEERS > 0) {
    check_paths();
    report_paths();
  }
}

const struct scenario eqr_link_scenarios[] = {
    {"link_exchange", build_link_exchange, finish_link_exchange},
    {"link_reset", build_link_reset, finish_link_reset},
    {"link_enable", build_link_enable, finish_link_enable},
    {"link_jump", build_link_jump, finish_link_jump},
    {"fault_mix", build_fault_mix, finish_fault_mix},
};

const int eqr_link_scenario_count = (int)(sizeof eqr_link_scenarios / sizeof eqr_link_scenarios[0]);
