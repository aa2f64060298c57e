/* Eder-QRS window queue flush scenarios */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_scn_lib.h"

/* A long cable delay keeps windows queued well after their readout triggers have left */
#define FLUSH_DELAY 150
#define FLUSH_SAMPLES 1
#define FLUSH_PULSE 48
#define FLUSH_LONGEST 64
#define FLUSH_FIRST 12
#define FOLLOW_PC 64
#define MAX_MAIN 6
#define MAX_REFILL 4
#define MAX_PLANS 64
#define MAX_WORDS 64
#define ORDER_TIME 900
#define ORDER_MARK 0x3C
#define WAIT_TIMEOUT 1000
#define FAIL_CODE 0x7D
#define STALL_MARGIN 6
#define REFILL_GAP 3
#define FILLER_REG 7
#define NEVER (1 << 28)
#define TS_START 0xF0000000LL
#define JUMP_BASE 0xE0000000LL
#define JUMP_STRIDE 0x01000000LL

enum flush_kind { FLUSH_PROGRAM, FLUSH_LATE, FLUSH_ORDER, FLUSH_STOP, FLUSH_JUMP, FLUSH_JUMP_HALTED };
enum follow_kind { FOLLOW_WATCH, FOLLOW_REFILL, FOLLOW_REFLUSH };
enum window_kind { KIND_UNARMED, KIND_REAL, KIND_TIMED, KIND_ABORTED, KIND_TIMEBASE, KIND_COLLISION };

static const char *const kind_names[] = {"unarmed", "real", "real TIMEBASE", "ABORTED", "TIMEBASE", "COLLISION"};
static const char *const flush_names[] = {"PROGRAM abort", "LATE abort", "ORDER abort",
                                          "host stop",     "jump",       "jump while halted"};
static const char *const follow_names[] = {"WAIT on each shot", "refill", "refill and second flush"};

/* Times are cycles after the TREF of the first program, whatever the timestamps after a jump */
struct window_plan {
  int t;
  int offset;
  int length;
  int mask;
  int arm;
  int exec;
  int64_t n0;
  int64_t end;
  int first;
  int last;
  int leave;
  int kind;
  int collide;
  int left;
  unsigned shot;
};

struct flush_plan {
  char title[160];
  char line[400];
  int kind;
  int at;
  int follow;
  int refill_wanted;
  int refill_collide;
  int reflush_delta;
  int count;
  struct window_plan main[MAX_MAIN];
  int refills;
  struct window_plan extra[MAX_REFILL];
  int cursor;
  int restart;
  int reflush_at;
  int occupancy;
  int phase;
  int armed;
  int survivors;
  int discarded;
  unsigned first_shot;
  uint32_t final_state;
  uint32_t final_cause;
  int final_pc;
  int64_t jump_to;
};

static struct flush_plan plans[MAX_PLANS];
static int plan_count;
static unsigned next_shot;
static int windows_armed;
static int jumps_made;
static int aborts;
static int lates;
static int orders;
static int collisions;
static int collisions_released;
static int readouts_left;
static int scenario_tones;
static int occupancy_seen[5];
static int phase_seen[5][4];

/* Setup shared by the scenarios */
static void load_calibration_delay(int delay_cycles, int delay_samples) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, FLUSH_LONGEST, 0, 0, 1, 0};
  default_stim(tones, FLUSH_PULSE);
  stim.ts_start = TS_START;
  stim.delay_cycles = delay_cycles;
  stim.delay_samples = delay_samples;
  stim.p_decay = 0.0;
  derive_calibration(&shape);
  note("loading calibration and kernels");
  write_front();
  for (int tone = 0; tone < tones; tone++) {
    write_tone_registers(tone);
    for (int index = 0; index < FLUSH_LONGEST; index++)
      write_word(EQR_KERNEL(tone, index), kernel_word(&cal[tone], index));
  }
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  idle(8);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
  write_reg(EQR_NEXT_SHOT, 0);
  scenario_tones = tones;
  plan_count = 0;
  next_shot = 0;
  windows_armed = 0;
  jumps_made = 0;
  aborts = 0;
  lates = 0;
  orders = 0;
  collisions = 0;
  collisions_released = 0;
  readouts_left = 0;
  memset(occupancy_seen, 0, sizeof occupancy_seen);
  memset(phase_seen, 0, sizeof phase_seen);
}

static void load_calibration(void) { load_calibration_delay(FLUSH_DELAY, FLUSH_SAMPLES); }

static void fail_plan(const struct flush_plan *plan, const char *what) {
  fprintf(stderr, "flush: %s: %s\n", plan->title, what);
  exit(1);
}

/* Tone masks that differ from window to window, so that a window taken for another shows */
static int mask_variant(int index) {
  static const int patterns[4] = {0xFF, 0x0F, 0xF0, 0x5A};
  int mask = patterns[index & 3] & all_tones(scenario_tones);
  return mask ? mask : all_tones(scenario_tones);
}

static int popcount(int mask) {
  int count = 0;
  for (; mask; mask &= mask - 1) count++;
  return count;
}

static void place(struct window_plan *window) {
  window->n0 = 4 * (int64_t)(window->t + FLUSH_DELAY) + window->offset + FLUSH_SAMPLES;
  window->end = window->n0 + 4 * (int64_t)window->length - 1;
  window->first = (int)(window->n0 >> 2);
  window->last = (int)(window->end >> 2);
}

/* Earliest readout time whose window starts after the given last sample */
static int time_after(int64_t end, int offset) {
  int64_t limit = end - offset - FLUSH_SAMPLES;
  int64_t floor4 = limit >= 0 ? limit / 4 : -((-limit + 3) / 4);
  return (int)(floor4 - FLUSH_DELAY + 1);
}

/* Window queue entries taken in cycle c, counting one that leaves in c */
static int taken(const struct window_plan *const *list, int count, int cycle) {
  int entries = 0;
  for (int index = 0; index < count; index++)
    if (list[index]->exec < cycle && list[index]->leave >= cycle) entries++;
  return entries;
}

static int free_cycle(const struct window_plan *const *list, int count, int cycle) {
  while (taken(list, count, cycle) >= 4) cycle++;
  return cycle;
}

/* First program: MEASUREs in order, then the flush */
static void plan_begin(struct flush_plan *plan, int kind, int at) {
  memset(plan, 0, sizeof *plan);
  plan->kind = kind;
  plan->at = at;
  plan->cursor = kind == FLUSH_ORDER ? 3 : 2;
}

/* Cycles in which the windows armed so far leave the queue once a jump has retired them */
static void leaves_after_jump(const struct flush_plan *plan, struct window_plan *copies) {
  int previous = -1000;
  for (int index = 0; index < plan->count; index++) {
    struct window_plan *window = &copies[index];
    *window = plan->main[index];
    int ready;
    int retired = plan->at + (window->exec >= plan->at ? 3 : 2);
    if (window->first <= plan->at - 1)
      ready = window->first + 1;
    else
      ready = window->exec + 3 > retired ? window->exec + 3 : retired;
    int leave = window->exec + 1;
    if (previous + 1 > leave) leave = previous + 1;
    if (ready > leave) leave = ready;
    window->leave = leave;
    previous = leave;
  }
}

/* Cycle in which the next MEASURE would execute. The program runs on for two cycles after a jump, but the
   windows the jump retires leave from the second of them on, so only a window that opened before the jump
   can free an entry in time. */
static int predict_exec(const struct flush_plan *plan, int arm) {
  const struct window_plan *list[MAX_MAIN];
  struct window_plan copies[MAX_MAIN];
  int jump = (plan->kind == FLUSH_JUMP || plan->kind == FLUSH_JUMP_HALTED) && plan->at >= 0;
  int cycle = plan->cursor;
  if (arm > cycle) cycle = arm;
  for (int index = 0; index < plan->count; index++) list[index] = &plan->main[index];
  for (; !jump || cycle < plan->at; cycle++)
    if (taken(list, plan->count, cycle) < 4) return cycle;
  leaves_after_jump(plan, copies);
  for (int index = 0; index < plan->count; index++) list[index] = &copies[index];
  for (; cycle <= plan->at + 2; cycle++)
    if (taken(list, plan->count, cycle) < 4) return cycle;
  return NEVER;
}

static struct window_plan *add_window(struct flush_plan *plan, int t, int offset, int length, int mask, int arm) {
  if (plan->count >= MAX_MAIN) fail_plan(plan, "too many windows");
  if (arm >= 0 && arm < plan->cursor) fail_plan(plan, "arm cycle already passed");
  int exec = predict_exec(plan, arm);
  struct window_plan *window = &plan->main[plan->count++];
  memset(window, 0, sizeof *window);
  window->t = t;
  window->offset = offset;
  window->length = length;
  window->mask = mask;
  window->arm = arm;
  window->exec = exec;
  place(window);
  window->leave = window->first + 1;
  if (exec < NEVER && t < exec + 2) fail_plan(plan, "readout time too close to its MEASURE");
  plan->cursor = exec + 1;
  return window;
}

/* A window back to back after the previous one, or later */
static struct window_plan *chain_window(struct flush_plan *plan, int earliest, int offset, int length, int mask,
                                        int arm) {
  const struct window_plan *previous = plan->count ? &plan->main[plan->count - 1] : 0;
  int t = previous ? time_after(previous->end, offset) : earliest;
  if (t < earliest) t = earliest;
  int exec = predict_exec(plan, arm);
  if (exec < NEVER && t < exec + 3) t = exec + 3;
  return add_window(plan, t, offset, length, mask, arm);
}

/* Work out what the flush leaves, the cycles entries leave and the follow-up program */
static void classify(struct flush_plan *plan) {
  int jump = plan->kind == FLUSH_JUMP || plan->kind == FLUSH_JUMP_HALTED;
  int cutoff = plan->kind == FLUSH_STOP ? plan->at : plan->kind == FLUSH_JUMP ? plan->at + 2 : plan->at - 1;
  if (plan->kind == FLUSH_JUMP_HALTED) cutoff = 1 << 30;
  int64_t previous_end = INT64_MIN;
  int previous_leave = -1000;

  plan->occupancy = 0;
  for (int index = 0; index < plan->count; index++) {
    const struct window_plan *window = &plan->main[index];
    if (window->exec < plan->at && window->first + 1 >= plan->at) plan->occupancy++;
  }

  for (int index = 0; index < plan->count; index++) {
    struct window_plan *window = &plan->main[index];
    if (window->exec > cutoff) {
      window->kind = KIND_UNARMED;
      continue;
    }
    plan->armed++;
    window->collide = window->n0 <= previous_end;
    if (!window->collide) previous_end = window->end;
    int ready;
    if (!jump) {
      window->left = window->t <= plan->at;
      if (window->collide) {
        window->kind = KIND_COLLISION;
        ready = window->first + 1;

        /* A COLLISION window whose trigger the flush discards leaves with the discarded windows */
        int released = window->exec + 3 > plan->at + 2 ? window->exec + 3 : plan->at + 2;
        if (!window->left && released < ready) {
          ready = released;
          collisions_released++;
        }
      } else if (window->left) {
        window->kind = KIND_REAL;
        ready = window->first + 1;
      } else {
        /* A discarded window is null in the queue from the second cycle after the flush */
        window->kind = KIND_ABORTED;
        ready = window->exec + 3 > plan->at + 2 ? window->exec + 3 : plan->at + 2;
      }
    } else {
      window->left = window->t <= plan->at;
      int retired = window->exec >= plan->at ? plan->at + 3 : plan->at + 2;
      int retire_ready = window->exec + 3 > retired ? window->exec + 3 : retired;
      if (window->first <= plan->at - 1 && !window->collide) {
        window->kind = window->last >= plan->at ? KIND_TIMED : KIND_REAL;
        ready = window->first + 1;
      } else if (window->collide) {
        /* A COLLISION window is null already, so the jump frees it from the cycle after the jump */
        int freed = window->exec >= plan->at ? plan->at + 3 : plan->at + 1;
        window->kind = KIND_COLLISION;
        ready = window->first + 1 < plan->at ? window->first + 1 : window->exec + 3 > freed ? window->exec + 3 : freed;
      } else {
        window->kind = KIND_TIMEBASE;
        ready = retire_ready;
      }
    }
    int leave = window->exec + 1;
    if (previous_leave + 1 > leave) leave = previous_leave + 1;
    if (ready > leave) leave = ready;
    window->leave = leave;
    previous_leave = leave;
    if (window->kind == KIND_REAL || window->kind == KIND_TIMED) plan->survivors++;
    if (window->kind == KIND_ABORTED || window->kind == KIND_TIMEBASE) plan->discarded++;
  }
}

/* Refill windows of the follow-up program */
static void plan_follow(struct flush_plan *plan) {
  int jump = plan->kind == FLUSH_JUMP || plan->kind == FLUSH_JUMP_HALTED;
  if (plan->kind == FLUSH_STOP)
    plan->restart = plan->at >= 4 ? plan->at + 1 : plan->at + 3;
  else if (jump)
    plan->restart = plan->at + 3;
  else
    plan->restart = plan->at + 1 > 3 ? plan->at + 1 : 3;
  int tref = plan->restart + 1;
  int cursor = plan->restart + 3;

  /* Last window that the next one is judged against; a jump forgets every earlier one */
  int64_t previous_end = INT64_MIN;
  const struct window_plan *survivor = 0;
  if (!jump) {
    for (int index = 0; index < plan->count; index++) {
      const struct window_plan *window = &plan->main[index];
      if (window->kind == KIND_REAL) {
        previous_end = window->end;
        survivor = window;
      }
    }
  }

  const struct window_plan *list[MAX_MAIN + MAX_REFILL];
  int listed = 0;
  for (int index = 0; index < plan->count; index++)
    if (plan->main[index].kind != KIND_UNARMED) list[listed++] = &plan->main[index];

  int wanted = plan->refill_wanted;
  if (plan->armed + wanted > 8) wanted = 8 - plan->armed;
  if (plan->follow == FOLLOW_WATCH) wanted = 0;
  plan->refills = 0;
  for (int index = 0; index < wanted; index++) {
    struct window_plan *window = &plan->extra[plan->refills];
    memset(window, 0, sizeof *window);
    int setref = cursor;
    if (plan->follow == FOLLOW_REFILL) cursor++;
    int exec = free_cycle(list, listed, cursor);
    window->exec = exec;
    window->offset = 0;
    window->length = 32 + 8 * (index & 1);
    window->mask = mask_variant(index + 1);
    int t = exec + STALL_MARGIN;
    if (previous_end != INT64_MIN) {
      int after = time_after(previous_end, 0) + (index ? REFILL_GAP : 0);
      if (after > t) t = after;
    }
    if (index == 0 && plan->refill_collide && survivor) {
      int inside = survivor->t + 2;
      if (inside >= exec + STALL_MARGIN && inside + 2 < survivor->t + survivor->length) t = inside;
    }
    window->t = t;
    window->arm = t - (plan->follow == FOLLOW_REFILL ? setref : tref);
    place(window);
    window->collide = window->n0 <= previous_end;
    window->kind = window->collide ? KIND_COLLISION : KIND_REAL;
    if (!window->collide) previous_end = window->end;
    int leave = window->first + 1;
    if (listed && list[listed - 1]->leave + 1 > leave) leave = list[listed - 1]->leave + 1;
    window->leave = leave;
    list[listed++] = window;
    plan->refills++;
    cursor = exec + 1;
  }

  /* Second flush */
  if (plan->follow == FOLLOW_REFLUSH) {
    int anchor = -1;
    for (int index = 1; index < plan->count && anchor < 0; index++)
      if (plan->main[index].kind == KIND_ABORTED && plan->main[index - 1].kind == KIND_REAL &&
          plan->main[index].leave >= cursor)
        anchor = plan->main[index].leave;
    if (anchor < 0 && survivor && survivor->first >= cursor) anchor = survivor->first;
    if (anchor < 0 && plan->refills) anchor = plan->extra[0].t;
    if (anchor < 0) anchor = cursor;
    int at = anchor + plan->reflush_delta;
    if (at < cursor) at = cursor;
    plan->reflush_at = at;
    for (int index = 0; index < plan->refills; index++) {
      struct window_plan *window = &plan->extra[index];
      window->left = window->t <= at;
      if (window->kind == KIND_REAL && !window->left) window->kind = KIND_ABORTED;
    }
    plan->final_state = EQR_STATE_ABORTED;
    plan->final_cause = EQR_ABORT_PROGRAM;
  } else {
    for (int index = 0; index < plan->refills; index++) plan->extra[index].left = 1;
    plan->final_state = EQR_STATE_HALTED;
    plan->final_cause = EQR_ABORT_NONE;
  }
}

/* Program assembly */
static int emit_first(const struct flush_plan *plan, uint64_t *words) {
  int count = 0;
  int cursor = 2;
  if (plan->kind == FLUSH_ORDER) {
    words[count++] = ins_trig(BASE_TREF, ORDER_TIME, MARKER_CHANNEL, ORDER_MARK, 0);
    cursor++;
  }
  for (int index = 0; index < plan->count; index++) {
    const struct window_plan *window = &plan->main[index];
    if (window->arm > cursor) words[count++] = ins_waituntil((uint32_t)(window->arm - 1));
    words[count++] = ins_measure(BASE_TREF, (uint32_t)window->t, window->offset, 0, window->mask, window->length);
    cursor = window->exec + 1;
  }
  switch (plan->kind) {
    case FLUSH_PROGRAM:
    case FLUSH_LATE:
    case FLUSH_ORDER:
      if (plan->at < cursor) fail_plan(plan, "flush before the last MEASURE");
      if (plan->at > cursor) words[count++] = ins_waituntil((uint32_t)(plan->at - 1));
      if (plan->kind == FLUSH_PROGRAM) words[count++] = EQR_F_OP(15);
      if (plan->kind == FLUSH_LATE) words[count++] = ins_trig(BASE_TREF, 0, MARKER_CHANNEL, ORDER_MARK + 1, 0);
      if (plan->kind == FLUSH_ORDER)
        words[count++] = ins_trig(BASE_TREF, ORDER_TIME, MARKER_CHANNEL, ORDER_MARK + 2, 0);
      words[count++] = ins_halt();
      break;
    case FLUSH_STOP:
    case FLUSH_JUMP:
      words[count] = ins_jump(count);
      count++;
      break;
    default:
      words[count++] = ins_halt();
      break;
  }
  return count;
}

static int marker_clear(const struct flush_plan *plan, int time) {
  for (int index = 0; index < plan->refills; index++) {
    int distance = time - plan->extra[index].t;
    if (distance > -4 && distance < 4) return 0;
  }
  return 1;
}

static int mark_code(int run, int index) { return 0x80 | ((run * 8 + index) & 0x7F); }

static int emit_follow(struct flush_plan *plan, int run, uint64_t *words) {
  int count = 0;
  int tref = plan->restart + 1;

  if (plan->follow == FOLLOW_WATCH) {
    int order[MAX_MAIN];
    int ordered = 0;
    for (int pass = 0; pass < 2; pass++) {
      for (int index = 0; index < plan->count; index++) {
        int kind = plan->main[index].kind;
        int null = kind == KIND_ABORTED || kind == KIND_TIMEBASE || kind == KIND_COLLISION;
        if (kind != KIND_UNARMED && null == !pass) order[ordered++] = index;
      }
    }
    for (int index = 0; index < plan->count; index++)
      if (plan->main[index].kind != KIND_UNARMED) words[count++] = ins_set(index, (int)plan->main[index].shot);
    int fail = count + 2 * ordered + 1;
    for (int index = 0; index < ordered; index++) {
      const struct window_plan *window = &plan->main[order[index]];
      words[count++] = ins_wait(order[index], window->mask, WAIT_TIMEOUT, FOLLOW_PC + fail);
      words[count++] = ins_trig(BASE_RTIME, 3, MARKER_CHANNEL, mark_code(run, index), 0);
    }
    words[count++] = ins_halt();
    words[count++] = ins_irq(FAIL_CODE);
    words[count++] = ins_halt();
    return count;
  }

  if (plan->follow == FOLLOW_REFILL) {
    for (int index = 0; index < plan->refills; index++) {
      const struct window_plan *window = &plan->extra[index];
      words[count++] = ins_setref(BASE_NOW, 0);
      words[count++] = ins_measure(BASE_TREF, (uint32_t)window->arm, window->offset, 6, window->mask, window->length);
    }

    /* Place the marker clear of every readout time, so that it never meets one */
    int last_exec = plan->refills ? plan->extra[plan->refills - 1].exec : plan->restart + 2;
    int mark = 3;
    while (!marker_clear(plan, last_exec + 1 + mark)) mark++;
    words[count++] = ins_setref(BASE_NOW, 0);
    words[count++] = ins_trig(BASE_TREF, (uint32_t)mark, MARKER_CHANNEL, mark_code(run, 7), 0);
    words[count++] = ins_halt();
    return count;
  }

  for (int index = 0; index < plan->refills; index++) {
    const struct window_plan *window = &plan->extra[index];
    words[count++] = ins_measure(BASE_RTIME, (uint32_t)window->arm, window->offset, 6, window->mask, window->length);
  }
  int cursor = plan->refills ? plan->extra[plan->refills - 1].exec + 1 : plan->restart + 3;
  if (plan->reflush_at > cursor) words[count++] = ins_waituntil((uint32_t)(plan->reflush_at - 1 - tref));
  plan->final_pc = FOLLOW_PC + count;
  words[count++] = EQR_F_OP(15);
  words[count++] = ins_halt();
  return count;
}

/* Host operations on a known timeline, counted in cycles after the first TREF */
static int host;

static void host_until(int cycle) {
  if (cycle < host) {
    fprintf(stderr, "flush: host schedule behind by %d cycles\n", host - cycle);
    exit(1);
  }
  if (cycle > host) idle(cycle - host);
  host = cycle;
}

static void host_write(uint32_t addr, uint32_t data) {
  write_reg(addr, data);
  host += 2;
}

static void host_expect_state(uint32_t state, uint32_t cause) {
  expect_state(state, cause);
  host += 2;
}

/* Set the timebase to a mark and start at PC 0, returning the stamp of the first TREF */
static int64_t start_at_mark(int64_t mark, int settle) {
  jump_timebase((uint32_t)mark);
  idle(settle);
  write_reg(EQR_START_PC, 0);
  write_reg(EQR_CTRL, EQR_CTRL_START);
  host = 0;
  return mark + settle + 4;
}

static const char *relation(const struct flush_plan *plan) {
  static char text[96];
  const struct window_plan *head = 0;
  for (int index = 0; index < plan->count && !head; index++)
    if (plan->main[index].exec < plan->at && plan->main[index].first + 1 >= plan->at) head = &plan->main[index];
  if (!head) {
    snprintf(text, sizeof text, "queue empty");
    return text;
  }
  snprintf(text, sizeof text, "head opens %d cycles after the flush", head->first - plan->at);
  return text;
}

/* Run one plan: first program, flush, follow-up program, drain */
static void run_plan(struct flush_plan *plan) {
  int run = plan_count - 1;
  classify(plan);
  plan_follow(plan);

  plan->first_shot = next_shot;
  plan->phase = windows_armed & 3;
  for (int index = 0; index < plan->count; index++)
    if (plan->main[index].kind != KIND_UNARMED) plan->main[index].shot = (next_shot++) & 0xFFFF;
  for (int index = 0; index < plan->refills; index++) plan->extra[index].shot = (next_shot++) & 0xFFFF;
  windows_armed += plan->armed + plan->refills;
  if (plan->occupancy <= 4) {
    occupancy_seen[plan->occupancy]++;
    phase_seen[plan->occupancy][plan->phase]++;
  }

  for (int index = 0; index < plan->count; index++) {
    const struct window_plan *window = &plan->main[index];
    if (window->kind == KIND_COLLISION) collisions++;
    if (window->kind != KIND_UNARMED && window->left) readouts_left++;
  }
  for (int index = 0; index < plan->refills; index++) {
    if (plan->extra[index].kind == KIND_COLLISION) collisions++;
    if (plan->extra[index].left) readouts_left++;
  }
  if (plan->kind == FLUSH_PROGRAM || plan->kind == FLUSH_LATE || plan->kind == FLUSH_ORDER ||
      plan->kind == FLUSH_JUMP)
    aborts++;
  if (plan->follow == FOLLOW_REFLUSH) aborts++;
  lates += plan->kind == FLUSH_LATE;
  orders += plan->kind == FLUSH_ORDER;

  uint64_t first[MAX_WORDS];
  uint64_t follow[MAX_WORDS];
  int first_count = emit_first(plan, first);
  int follow_count = emit_follow(plan, run, follow);
  if (first_count > FOLLOW_PC || follow_count > MAX_WORDS) fail_plan(plan, "program too long");

  snprintf(plan->line, sizeof plan->line,
           "run %d: %s, %s at +%d, %d armed (%d left, %d discarded), occupancy %d, phase %d, %s, %s", run,
           plan->title, flush_names[plan->kind], plan->at, plan->armed, plan->survivors, plan->discarded,
           plan->occupancy, plan->phase, relation(plan), follow_names[plan->follow]);
  note(plan->line);

  load_program(first, first_count);
  for (int index = 0; index < follow_count; index++) write_word(EQR_PROG(FOLLOW_PC + index), follow[index]);
  write_reg(EQR_START_PC, 0);
  write_reg(EQR_CTRL, EQR_CTRL_START);
  host = 0;

  /* Restart as soon as the flush allows, so that the follow-up program sees the queue it left */
  int early = plan->kind == FLUSH_STOP ? plan->at >= 4 : plan->kind >= FLUSH_JUMP ? plan->at >= 2 : 1;
  if (early) host_write(EQR_START_PC, FOLLOW_PC);
  if (plan->kind == FLUSH_STOP) {
    host_until(plan->at - 2);
    host_write(EQR_CTRL, EQR_CTRL_STOP);
  }
  if (plan->kind == FLUSH_JUMP || plan->kind == FLUSH_JUMP_HALTED) {
    host_until(plan->at);
    plan->jump_to = JUMP_BASE - JUMP_STRIDE * jumps_made++;
    jump_timebase((uint32_t)plan->jump_to);
  }
  if (!early) host_write(EQR_START_PC, FOLLOW_PC);
  host_until(plan->restart - 1);
  host_write(EQR_CTRL, EQR_CTRL_START);

  idle(4);
  wait_halt(30000, plan->final_state);
  if (plan->final_state == EQR_STATE_ABORTED)
    expect_reg(EQR_STATUS,
               EQR_STATE_ABORTED | plan->final_cause << EQR_STATUS_CAUSE_SHIFT |
                   (uint32_t)plan->final_pc << EQR_STATUS_PC_SHIFT,
               EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT |
                   EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
  drain(30000);
}

static struct flush_plan *new_plan(int kind, int at, int follow) {
  if (plan_count >= MAX_PLANS) {
    fprintf(stderr, "flush: too many runs\n");
    exit(1);
  }
  struct flush_plan *plan = &plans[plan_count++];
  plan_begin(plan, kind, at);
  plan->follow = follow;
  plan->refill_wanted = 1 + plan_count % 4;
  plan->refill_collide = plan_count & 1;
  plan->reflush_delta = plan_count % 3 - 1;
  return plan;
}

static void finish_counters(void) {
  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), (uint32_t)aborts, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_LATE), (uint32_t)lates, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_ORDER), (uint32_t)orders, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_TIMEBASE), (uint32_t)jumps_made, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_COLLISION), (uint32_t)collisions, 0xFFFFFFFFu);
  expect_reg(EQR_NEXT_SHOT, next_shot & 0xFFFFu, 0xFFFFFFFFu);
  int records = 0;
  for (int run = 0; run < plan_count; run++) {
    const struct flush_plan *plan = &plans[run];
    for (int index = 0; index < plan->count; index++)
      if (plan->main[index].kind != KIND_UNARMED) records += popcount(plan->main[index].mask);
    for (int index = 0; index < plan->refills; index++) records += popcount(plan->extra[index].mask);
  }
  expected_records = records;
}

/* Scenario checks on the records */
static void check_window(int run, const char *role, const struct window_plan *window) {
  const struct seen_record *list[EQR_STIM_TONES];
  int count = records_of_shot(window->shot, list, EQR_STIM_TONES);
  int want = popcount(window->mask);
  checkf(count == want, "run %d: %s shot %u has %d records, expected %d", run, role, window->shot, count, want);
  const unsigned nulls = EQR_FLAG_COLLISION | EQR_FLAG_ABORTED | EQR_FLAG_TIMEBASE;
  for (int index = 0; index < count && index < EQR_STIM_TONES; index++) {
    uint64_t beat0 = list[index]->beat0;
    unsigned flags = REC_FLAGS(beat0);
    int tone = REC_TONE(beat0);
    int good = (window->mask >> tone) & 1;
    switch (window->kind) {
      case KIND_REAL:
        good = good && (flags & nulls) == 0 && REC_CYCLE(beat0) == window->length - 1;
        break;
      case KIND_TIMED:
        good = good && (flags & nulls) == EQR_FLAG_TIMEBASE && REC_CYCLE(beat0) == window->length - 1;
        break;
      default: {
        unsigned cause = window->kind == KIND_ABORTED    ? EQR_FLAG_ABORTED
                         : window->kind == KIND_TIMEBASE ? EQR_FLAG_TIMEBASE
                                                         : EQR_FLAG_COLLISION;
        good = good && flags == cause && REC_STATE(beat0) == STATE_NONE && REC_CONF(beat0) == 0 &&
               REC_CYCLE(beat0) == 0 && list[index]->beat1 == 0;
        break;
      }
    }
    if (!good) {
      checkf(0, "run %d: %s shot %u tone %d is not %s: flags 0x%03x, cycle %d, length %d", run, role, window->shot,
             tone, kind_names[window->kind], flags, REC_CYCLE(beat0), window->length);
      return;
    }
  }
}

/* Check the records of a window that has no flush plan */
static void check_records(int run, const char *role, unsigned shot, int mask, int kind, int length) {
  struct window_plan copy;
  memset(&copy, 0, sizeof copy);
  copy.shot = shot;
  copy.mask = mask;
  copy.kind = kind;
  copy.length = length;
  check_window(run, role, &copy);
}

/* Check the counters and set the record count at the end of a jump or null rule scenario */
static void check_closing_counters(int collision_count, int timebase_count, int records) {
  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  expect_reg(EQR_ERR(EQR_ERR_COLLISION), (uint32_t)collision_count, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), (uint32_t)aborts, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_TIMEBASE), (uint32_t)timebase_count, 0xFFFFFFFFu);
  expect_reg(EQR_NEXT_SHOT, next_shot & 0xFFFFu, 0xFFFFFFFFu);
  expected_records = records;
}

static void finish_flush(void) {
  for (int run = 0; run < plan_count; run++) {
    const struct flush_plan *plan = &plans[run];
    for (int index = 0; index < plan->count; index++)
      if (plan->main[index].kind != KIND_UNARMED) check_window(run, "flushed", &plan->main[index]);
    for (int index = 0; index < plan->refills; index++) check_window(run, "refill", &plan->extra[index]);
  }

  /* Records leave in shot order, and in tone order within a shot */
  for (int index = 1; index < seen_record_count(); index++) {
    uint64_t before = seen_record_at(index - 1)->beat0;
    uint64_t after = seen_record_at(index)->beat0;
    unsigned step = (REC_SHOT(after) - REC_SHOT(before)) & 0xFFFF;
    int ordered = step == 1 || (step == 0 && REC_TONE(after) > REC_TONE(before));
    if (!ordered) {
      checkf(0, "record %d (shot %u tone %d) follows shot %u tone %d", index, REC_SHOT(after), REC_TONE(after),
             REC_SHOT(before), REC_TONE(before));
      break;
    }
  }

  int readouts = seen_triggers_on(READOUT_CHANNEL, -1, 0);
  checkf(readouts == readouts_left, "%d readout triggers left, expected %d", readouts, readouts_left);
  report("COLLISION windows released by a flush before their first sample: %d", collisions_released);
  report("flush occupancy reached: 0 in %d runs, 1 in %d, 2 in %d, 3 in %d, 4 in %d", occupancy_seen[0],
         occupancy_seen[1], occupancy_seen[2], occupancy_seen[3], occupancy_seen[4]);
  for (int occupancy = 1; occupancy <= 4; occupancy++)
    report("occupancy %d by windows armed before, mod 4: %d %d %d %d", occupancy, phase_seen[occupancy][0],
           phase_seen[occupancy][1], phase_seen[occupancy][2], phase_seen[occupancy][3]);
}

/* Flush around the opening of the head window: k windows, the first s of them with their readout
   triggers gone. The last of those is on the port in the flush cycle when delta is odd, and the first
   discarded trigger always moves to the output register in the flush cycle. */
static const int open_kinds[4] = {FLUSH_PROGRAM, FLUSH_STOP, FLUSH_LATE, FLUSH_ORDER};

static void build_window_flush_open(void) {
  load_calibration();
  for (int count = 1; count <= 4; count++) {
    for (int left = 1; left <= count; left++) {
      for (int delta = -1; delta <= 2; delta++) {
        int kind = open_kinds[(delta + 1 + count) & 3];
        struct flush_plan *plan = new_plan(kind, -1, (count + left + delta + 3) % 3);
        snprintf(plan->title, sizeof plan->title, "%d windows, %d triggers gone, flush at F%+d", count, left, delta);
        struct window_plan *head = add_window(plan, FLUSH_FIRST, (left + count) & 3, 32 + 4 * (count & 3),
                                              mask_variant(left), -1);
        plan->at = head->first + delta;
        for (int index = 1; index < count; index++) {
          int offset = (index + left + count) & 3;
          int length = 32 + 4 * ((index + count) & 3);
          int earliest = index == left ? plan->at + 1 : 0;
          struct window_plan *window = chain_window(plan, earliest, offset, length, mask_variant(index + left), -1);
          if (index == left - 1 && (delta & 1) && window->t < plan->at) {
            plan->count--;
            plan->cursor = window->exec;
            add_window(plan, plan->at, offset, length, mask_variant(index + left), -1);
          }
        }
        for (int index = 0; index < count; index++) {
          int gone = plan->main[index].t <= plan->at;
          if (gone != (index < left)) fail_plan(plan, "survivor layout");
        }
        run_plan(plan);
      }
    }
  }
  finish_counters();
}

/* Flush around the close of an open window, with 1 to 4 windows queued behind it. Window 1 starts
   back to back after it when its trigger is gone, so the flush also meets window 1 opening. */
static void build_window_flush_close(void) {
  load_calibration();
  static const int close_kinds[3] = {FLUSH_STOP, FLUSH_PROGRAM, FLUSH_ORDER};
  int combination = 0;
  for (int queued = 1; queued <= 4; queued++) {
    for (int left = 0; left <= queued; left++) {
      for (int delta = -1; delta <= 1; delta++) {
        int kind = close_kinds[(combination + delta + 1) % 3];
        struct flush_plan *plan = new_plan(kind, -1, (combination + delta + 1) % 3);
        combination++;
        snprintf(plan->title, sizeof plan->title, "flush at E%+d of an open window, %d queued, %d triggers gone", delta,
                 queued, left);
        struct window_plan *open = add_window(plan, FLUSH_FIRST, 1, 48, mask_variant(queued), -1);
        plan->at = open->last + delta;
        for (int index = 1; index <= queued; index++) {
          int offset = (index + left) & 3;
          if (index == 1 && left > 0) offset = 1 + (delta & 1) * 2;
          int length = 32 + 4 * ((index + left) % 3);
          int earliest = index == left + 1 ? plan->at + 1 : 0;
          chain_window(plan, earliest, offset, length, mask_variant(index + queued + left), -1);
        }
        int fits = 1;
        for (int index = 1; index <= queued; index++) {
          int gone = plan->main[index].t <= plan->at;
          if (gone != (index <= left)) fits = 0;
        }
        if (!fits) fail_plan(plan, "survivor layout");
        run_plan(plan);
      }
    }
  }
  finish_counters();
}

/* Flush next to a MEASURE: in its cycle (stop), one and two cycles after it, with every trigger still
   queued or with the first window's trigger gone */
struct arm_case {
  int kind;
  int delta;
};

static const struct arm_case arm_cases[] = {
    {FLUSH_STOP, 0}, {FLUSH_STOP, 1}, {FLUSH_STOP, 2}, {FLUSH_PROGRAM, 1}, {FLUSH_PROGRAM, 2}, {FLUSH_LATE, 1},
};

#define ARM_CASES ((int)(sizeof arm_cases / sizeof arm_cases[0]))

static void build_window_flush_arm(void) {
  load_calibration();
  for (int gone = 0; gone <= 1; gone++) {
    for (int count = 1; count <= 4; count++) {
      for (int item = 0; item < ARM_CASES; item++) {
        const struct arm_case *entry = &arm_cases[item];
        struct flush_plan *plan = new_plan(entry->kind, -1, (count + item + gone) % 3);
        snprintf(plan->title, sizeof plan->title, "%d windows, last MEASURE %d cycles before the flush%s", count,
                 entry->delta, gone ? ", first trigger gone" : "");
        if (gone) {
          add_window(plan, 4, 2, 32, mask_variant(count), -1);
          for (int index = 1; index < count; index++)
            chain_window(plan, 40 + 8 * index, (index + count) & 3, 32 + 8 * (index & 1), mask_variant(index + count),
                         index == 1 ? 8 : -1);
        } else {
          for (int index = 0; index < count; index++)
            chain_window(plan, 40, (index + count) & 3, 32 + 8 * (index & 1), mask_variant(index + count), -1);
        }
        plan->at = plan->main[plan->count - 1].exec + entry->delta;
        run_plan(plan);
      }
    }
  }
  finish_counters();
}

/* Timebase jumps: against the MEASUREs, against the head opening and against an open window closing.
   Every jump goes backwards, so that a MEASURE in the two cycles after it still finds its time ahead. */
static void build_window_flush_jump(void) {
  load_calibration();
  for (int count = 1; count <= 4; count++) {
    for (int lag = -1; lag <= 3; lag++) {
      int last = count + 1;
      if (last - lag < 0) continue;
      struct flush_plan *plan = new_plan(FLUSH_JUMP, last - lag, (count + lag + 3) % 3);
      snprintf(plan->title, sizeof plan->title, "%d windows, last MEASURE at J%+d", count, lag);
      for (int index = 0; index < count; index++)
        chain_window(plan, 40, (index + count) & 3, 32 + 8 * (index & 1), mask_variant(index + count), -1);
      run_plan(plan);
    }
  }
  for (int count = 1; count <= 4; count++) {
    for (int delta = -1; delta <= 2; delta++) {
      int kind = (count + delta) & 1 ? FLUSH_JUMP_HALTED : FLUSH_JUMP;
      struct flush_plan *plan = new_plan(kind, -1, (count + delta + 4) % 3);
      snprintf(plan->title, sizeof plan->title, "%d windows, jump at F%+d", count, delta);
      for (int index = 0; index < count; index++)
        chain_window(plan, FLUSH_FIRST, (index + delta + 1) & 3, 32 + 4 * (index & 3), mask_variant(index + delta), -1);
      plan->at = plan->main[0].first + delta;
      run_plan(plan);
    }
  }
  for (int queued = 1; queued <= 3; queued++) {
    for (int delta = -1; delta <= 1; delta++) {
      struct flush_plan *plan = new_plan(FLUSH_JUMP, -1, (queued + delta + 1) % 3);
      snprintf(plan->title, sizeof plan->title, "jump at E%+d of an open window, %d queued", delta, queued);
      struct window_plan *open = add_window(plan, FLUSH_FIRST, 1, 48, mask_variant(queued), -1);
      for (int index = 1; index <= queued; index++)
        chain_window(plan, 0, (index + 1) & 3, 32 + 4 * (index & 1), mask_variant(index), -1);
      plan->at = open->last + delta;
      run_plan(plan);
    }
  }
  finish_counters();
}

/* A fifth MEASURE stalled on the full queue when a jump retires the four windows in it. The head leaves in
   the second cycle after the jump, in which the MEASURE still finds every entry taken, so the TIMEBASE abort
   discards it before it arms anything. */
static void build_window_flush_jump_stall(void) {
  load_calibration();
  for (int jump = 4; jump <= 9; jump++) {
    struct flush_plan *plan = new_plan(FLUSH_JUMP, jump, (jump + 1) % 3);
    snprintf(plan->title, sizeof plan->title, "4 windows and a fifth MEASURE stalled on the full queue");
    for (int index = 0; index < 5; index++)
      chain_window(plan, 40, (index + jump) & 3, 32 + 8 * (index & 1), mask_variant(index + jump), -1);
    run_plan(plan);
  }
  finish_counters();
}

/* COLLISION windows in the queue at a flush: one inside a long open window at the head, and one armed
   behind a window whose trigger the flush discards while its own trigger has already left */
static void build_window_flush_collision(void) {
  load_calibration();
  static const int inside_kinds[3] = {FLUSH_PROGRAM, FLUSH_STOP, FLUSH_JUMP};
  for (int item = 0; item < 3; item++) {
    for (int delta = 0; delta <= 2; delta++) {
      struct flush_plan *plan = new_plan(inside_kinds[item], -1, (item + delta) % 3);
      snprintf(plan->title, sizeof plan->title, "COLLISION window at the head, flush at F%+d of it", delta - 1);
      struct window_plan *open = add_window(plan, FLUSH_FIRST, 0, 64, mask_variant(item), -1);
      struct window_plan *inside = add_window(plan, FLUSH_FIRST + 20, 1, 32, mask_variant(item + 1), -1);
      plan->at = inside->first + delta - 1;
      add_window(plan, time_after(open->end, 0), 0, 32, mask_variant(item + 2), -1);
      chain_window(plan, plan->at + 1, 2, 36, mask_variant(item + 3), -1);
      run_plan(plan);
    }
  }
  static const int behind_at[3] = {80, 110, 139};
  for (int item = 0; item < 3; item++) {
    for (int stop = 0; stop <= 1; stop++) {
      struct flush_plan *plan = new_plan(stop ? FLUSH_STOP : FLUSH_PROGRAM, behind_at[item], (item + stop) % 3);
      snprintf(plan->title, sizeof plan->title, "COLLISION window with its trigger gone behind a discarded one");
      add_window(plan, FLUSH_FIRST, 0, 32, mask_variant(item), -1);
      add_window(plan, 140, 1, 32, mask_variant(item + 1), -1);
      add_window(plan, 80, 2, 32, mask_variant(item + 2), -1);
      add_window(plan, 200, 3, 32, mask_variant(item + 3), -1);
      run_plan(plan);
    }
  }
  finish_counters();
}

/* COLLISION windows whose triggers a flush discards: one inside the head, and one inside the next window,
   which becomes ABORTED. The head's trigger has left unless the flush comes 8 cycles after the first TREF.
   Both COLLISION windows leave with the discarded windows, one per cycle after the head, and never wait for
   their own first samples. */
static void build_window_flush_discard(void) {
  load_calibration();
  static const int discard_kinds[4] = {FLUSH_PROGRAM, FLUSH_STOP, FLUSH_LATE, FLUSH_ORDER};
  static const int discard_at[3] = {8, 20, 35};
  for (int item = 0; item < 4; item++) {
    for (int index = 0; index < 3; index++) {
      struct flush_plan *plan = new_plan(discard_kinds[item], discard_at[index], (item + index) % 3);
      snprintf(plan->title, sizeof plan->title, "COLLISION windows with their triggers discarded");
      struct window_plan *head = add_window(plan, FLUSH_FIRST, 0, 64, mask_variant(item), -1);
      add_window(plan, FLUSH_FIRST + 24, 1, 32, mask_variant(item + 1), -1);
      struct window_plan *next = add_window(plan, time_after(head->end, 0), 2, 32, mask_variant(item + 2), -1);
      add_window(plan, next->t + 8, 3, 32, mask_variant(item + 3), -1);
      run_plan(plan);
    }
  }
  finish_counters();
}

/* Restart into the count of eight armed shots after a flush. The flushed windows leave the window queue as
   ABORTED null windows from the second cycle after the flush, one per cycle, and their records start as the record
   builder allows. The restarted program arms shots until a MEASURE finds eight armed. That MEASURE executes
   in the fourth cycle after the start of the last record of the flushed shot that frees it, so a head that
   leaves a cycle late moves the marker behind it by a cycle. The cable delay is 0, so a window starts in
   the ADC cycle of its readout trigger. With one tone the flushed shots leave the count every other cycle,
   and refills held clear of those cycles reach eight armed only after the last has left, so the scenario is
   built with two or more tones. */
#if EQR_NUM_TONES >= 2
#define ARMED_FLUSH_AT 16
#define ARMED_RESTART_PC 32
#define ARMED_OLD_T 200
#define ARMED_OLD_STRIDE 40
#define ARMED_LONG 64
#define ARMED_SHORT 32
#define ARMED_NEW_MAX 12
#define ARMED_SHOTS 8
#define ARMED_QUEUE 4
#define ARMED_STALL_MARGIN 6
#define ARMED_ANCHOR_T 4
#define ARMED_ANCHOR_MARK 0x40
#define ARMED_MARK 0x60
#define ARMED_MARK_T 3
#define ARMED_RUNS 8

struct armed_run {
  int kind;
  int flushed;
  int records;
  int mask;
  int old_arm[ARMED_QUEUE];
  int old_leave[ARMED_QUEUE];
  int old_release[ARMED_QUEUE];
  int news;
  int new_exec[ARMED_NEW_MAX];
  int new_first[ARMED_NEW_MAX];
  int new_leave[ARMED_NEW_MAX];
  int filler[ARMED_NEW_MAX];
  int stall_from;
  int freed_by;
  unsigned first_shot;
};

static struct armed_run armed_runs[ARMED_RUNS];
static int armed_run_count;
static int armed_skipped;

/* Shots armed in a cycle: flushed shots until their release, and refills from the cycle after their MEASURE */
static int armed_in(const struct armed_run *run, int cycle, int news) {
  int count = 0;
  for (int index = 0; index < run->flushed; index++) count += run->old_release[index] > cycle;
  for (int index = 0; index < news; index++) count += run->new_exec[index] < cycle;
  return count;
}

static int released_in(const struct armed_run *run, int cycle) {
  int count = 0;
  for (int index = 0; index < run->flushed; index++) count += run->old_release[index] == cycle;
  return count;
}

/* Window queue entries taken in a cycle, counting one that leaves in it */
static int queued_in(const struct armed_run *run, int cycle, int news) {
  int count = 0;
  for (int index = 0; index < run->flushed; index++)
    count += run->old_arm[index] < cycle && run->old_leave[index] >= cycle;
  for (int index = 0; index < news; index++)
    count += run->new_exec[index] < cycle && run->new_leave[index] >= cycle;
  return count;
}

/* Plan one run in cycles after the first TREF. Returns 0 when no flushed shot frees the stalled MEASURE. */
static int plan_armed(struct armed_run *run, int kind, int flushed) {
  memset(run, 0, sizeof *run);
  run->kind = kind;
  run->flushed = flushed;
  run->mask = all_tones(scenario_tones);
  run->records = popcount(run->mask);
  int flush = ARMED_FLUSH_AT;

  /* Leave the queue from the second cycle after the flush */
  int previous = -1000;
  for (int index = 0; index < flushed; index++) {
    int arm = 3 + index;
    int leave = flush + 2;
    if (arm + 3 > leave) leave = arm + 3;
    if (previous + 1 > leave) leave = previous + 1;
    run->old_arm[index] = arm;
    run->old_leave[index] = leave;
    previous = leave;
  }

  /* Start records from the second cycle after the window leaves */
  int builder = 0;
  for (int index = 0; index < flushed; index++) {
    int start = 0;
    for (int record = 0; record < run->records; record++) {
      start = run->old_leave[index] + 2;
      if (builder > start) start = builder;
      builder = start + 2;
    }
    run->old_release[index] = start + 4;
  }

  /* Refill from the first instruction after the restart */
  int cycle = flush + 4;
  for (int index = 0; index < ARMED_NEW_MAX; index++) {
    int tried = cycle;
    int last_release = 0;
    for (int shot = 0; shot < flushed; shot++)
      if (run->old_release[shot] > last_release) last_release = run->old_release[shot];
    while (queued_in(run, cycle, index) >= ARMED_QUEUE || armed_in(run, cycle, index) >= ARMED_SHOTS) {
      if (cycle > last_release) return 0;
      cycle++;
    }
    run->new_exec[index] = cycle;
    int previous_leave = index ? run->new_leave[index - 1] : 0;

    /* Hold a MEASURE back by a cycle where a flushed shot released a cycle later would stall it, so that
       such a design shows in the marker rather than in a LATE abort */
    if (cycle == tried && !run->filler[index] &&
        armed_in(run, cycle, index) + released_in(run, cycle) >= ARMED_SHOTS) {
      run->filler[index] = 1;
      cycle++;
      index--;
      continue;
    }
    if (cycle == tried) {
      run->new_first[index] = cycle + 2;
      run->new_leave[index] = run->new_first[index] + 1 > previous_leave + 1 ? run->new_first[index] + 1
                                                                             : previous_leave + 1;
      cycle++;
      continue;
    }

    /* Check the stall comes from the count alone and ends at a flushed shot's release */
    for (int stalled = tried; stalled < cycle; stalled++)
      if (queued_in(run, stalled, index) >= ARMED_QUEUE) return 0;
    run->freed_by = -1;
    for (int shot = 0; shot < flushed; shot++)
      if (run->old_release[shot] == cycle) run->freed_by = shot;
    if (run->freed_by < 0) return 0;
    run->stall_from = tried;
    run->news = index + 1;
    run->new_first[index] = cycle + ARMED_STALL_MARGIN;
    run->new_leave[index] = run->new_first[index] + 1;
    if (run->new_first[index] > run->new_first[0] + ARMED_LONG - 1) return 0;
    return 1;
  }
  return 0;
}

static void fail_armed(const char *what) {
  fprintf(stderr, "flush: armed restart: %s\n", what);
  exit(1);
}

static void run_armed(struct armed_run *run, int number) {
  static char line[ARMED_RUNS][200];
  int flush = ARMED_FLUSH_AT;
  int tref = flush + 2;
  uint64_t first[16];
  uint64_t follow[2 * ARMED_NEW_MAX + 3];
  int count = 0;

  /* Build the first program */
  first[count++] = ins_trig(BASE_TREF, ARMED_ANCHOR_T, MARKER_CHANNEL, ARMED_ANCHOR_MARK + number, 0);
  for (int index = 0; index < run->flushed; index++)
    first[count++] = ins_measure(BASE_TREF, (uint32_t)(ARMED_OLD_T + ARMED_OLD_STRIDE * index), 0, index, run->mask,
                                 ARMED_SHORT);
  first[count++] = ins_waituntil((uint32_t)(flush - 1));
  if (run->kind == FLUSH_PROGRAM) {
    first[count++] = EQR_F_OP(15);
    first[count++] = ins_halt();
  } else {
    first[count] = ins_jump(count);
    count++;
  }
  if (count > ARMED_RESTART_PC) fail_armed("first program too long");

  /* Build the restarted program */
  int words = 0;
  for (int index = 0; index < run->news; index++) {
    if (run->filler[index]) follow[words++] = ins_set(FILLER_REG, index);
    follow[words++] = ins_measure(BASE_TREF, (uint32_t)(run->new_first[index] - tref), 0, 0, run->mask,
                                  index ? ARMED_SHORT : ARMED_LONG);
  }
  follow[words++] = ins_setref(BASE_NOW, 0);
  follow[words++] = ins_trig(BASE_TREF, ARMED_MARK_T, MARKER_CHANNEL, ARMED_MARK + number, 0);
  follow[words++] = ins_halt();

  run->first_shot = next_shot;
  next_shot += (unsigned)(run->flushed + run->news);
  collisions += run->news - 1;
  aborts += run->kind == FLUSH_PROGRAM;

  int stalled = run->news - 1;
  snprintf(line[number], sizeof line[number],
           "run %d: %s with %d windows queued, MEASURE %d of the restart stalls from +%d and executes at +%d, "
           "freed by flushed shot %d",
           number, flush_names[run->kind], run->flushed, stalled + 1, run->stall_from, run->new_exec[stalled],
           run->freed_by);
  note(line[number]);

  load_program(first, count);
  for (int index = 0; index < words; index++) write_word(EQR_PROG(ARMED_RESTART_PC + index), follow[index]);
  write_reg(EQR_START_PC, 0);
  write_reg(EQR_CTRL, EQR_CTRL_START);
  host = 0;

  /* Flush, then restart in the next access */
  host_write(EQR_START_PC, ARMED_RESTART_PC);
  if (run->kind == FLUSH_STOP) {
    host_until(flush - 2);
    host_write(EQR_CTRL, EQR_CTRL_STOP);
  }
  host_until(flush);
  host_write(EQR_CTRL, EQR_CTRL_START);

  idle(4);
  wait_halt(30000, EQR_STATE_HALTED);
  drain(30000);
}

static void build_window_flush_armed(void) {
  load_calibration_delay(0, 0);
  armed_run_count = 0;
  armed_skipped = 0;
  static const int kinds[2] = {FLUSH_PROGRAM, FLUSH_STOP};
  for (int flushed = 1; flushed <= ARMED_QUEUE; flushed++) {
    for (int item = 0; item < 2; item++) {
      struct armed_run *run = &armed_runs[armed_run_count];
      if (!plan_armed(run, kinds[item], flushed)) {
        armed_skipped++;
        continue;
      }
      run_armed(run, armed_run_count);
      armed_run_count++;
    }
  }
  if (armed_run_count == 0) fail_armed("no run reaches a MEASURE freed by a flushed shot");

  expect_reg(EQR_ERR(EQR_ERR_ABORTED), (uint32_t)aborts, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_COLLISION), (uint32_t)collisions, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_LATE), 0, 0xFFFFFFFFu);
  expect_reg(EQR_NEXT_SHOT, next_shot & 0xFFFFu, 0xFFFFFFFFu);
  int records = 0;
  for (int number = 0; number < armed_run_count; number++)
    records += (armed_runs[number].flushed + armed_runs[number].news) * armed_runs[number].records;
  expected_records = records;
}

#endif

/* Check the records of one shot against its kind */
static void check_shot(int number, unsigned shot, int mask, int kind, int length) {
  struct window_plan window;
  memset(&window, 0, sizeof window);
  window.shot = shot & 0xFFFF;
  window.mask = mask;
  window.kind = kind;
  window.length = length;
  const char *role = kind == KIND_REAL       ? "real"
                     : kind == KIND_ABORTED  ? "flushed"
                     : kind == KIND_TIMEBASE ? "jumped"
                                             : "COLLISION";
  check_window(number, role, &window);
}

#if EQR_NUM_TONES >= 2
static void finish_window_flush_armed(void) {
  report("armed restart: %d runs, %d layouts without a MEASURE freed by a flushed shot", armed_run_count,
         armed_skipped);
  for (int number = 0; number < armed_run_count; number++) {
    const struct armed_run *run = &armed_runs[number];
    int64_t anchor = -1;
    int64_t marker = -1;
    int anchors = seen_triggers_on(MARKER_CHANNEL, ARMED_ANCHOR_MARK + number, &anchor);
    int markers = seen_triggers_on(MARKER_CHANNEL, ARMED_MARK + number, &marker);
    if (anchors != 1) {
      checkf(0, "run %d: %d anchor markers seen, expected 1", number, anchors);
      continue;
    }

    /* Check the marker from the SETREF in the cycle after the freed MEASURE */
    int64_t tref = anchor - ARMED_ANCHOR_T;
    int64_t expected = tref + run->new_exec[run->news - 1] + 1 + ARMED_MARK_T;
    checkf(markers == 1 && marker == expected,
           "run %d: marker at ts %lld (+%lld), expected %lld (+%lld), freed by flushed shot %d", number,
           (long long)marker, (long long)(marker - tref), (long long)expected, (long long)(expected - tref),
           run->freed_by);

    for (int index = 0; index < run->flushed; index++)
      check_shot(number, run->first_shot + (unsigned)index, run->mask, KIND_ABORTED, ARMED_SHORT);
    for (int index = 0; index < run->news; index++)
      check_shot(number, run->first_shot + (unsigned)(run->flushed + index), run->mask,
                       index ? KIND_COLLISION : KIND_REAL, index ? ARMED_SHORT : ARMED_LONG);
  }
}
#endif

/* A COLLISION window whose readout trigger a flush discards 1 to 3 cycles after its MEASURE. It was judged
   COLLISION when armed, so it keeps that cause, and the real window ahead of it keeps its trigger. */
#define NEXT_REAL_T 3
#define NEXT_INSIDE_T 20
#define NEXT_SHORT 32
#define NEXT_RUNS 4

struct next_run {
  int kind;
  int distance;
  unsigned shot;
};

static const struct next_run next_cases[NEXT_RUNS] = {
    {FLUSH_PROGRAM, 1, 0}, {FLUSH_PROGRAM, 2, 0}, {FLUSH_PROGRAM, 3, 0}, {FLUSH_LATE, 1, 0}};
static struct next_run next_runs[NEXT_RUNS];

static void build_collision_flush_next(void) {
  load_calibration_delay(6, 1);
  int mask = all_tones(scenario_tones);
  for (int number = 0; number < NEXT_RUNS; number++) {
    struct next_run *run = &next_runs[number];
    *run = next_cases[number];
    run->shot = next_shot;
    next_shot += 2;
    collisions++;
    aborts++;
    lates += run->kind == FLUSH_LATE;

    /* Build the program */
    uint64_t words[12];
    int count = 0;
    words[count++] = ins_setref(BASE_NOW, 0);
    words[count++] = ins_measure(BASE_TREF, NEXT_REAL_T, 0, 0, mask, FLUSH_LONGEST);
    words[count++] = ins_measure(BASE_TREF, NEXT_INSIDE_T, 0, 1, mask, NEXT_SHORT);
    for (int filler = 1; filler < run->distance; filler++) words[count++] = ins_set(FILLER_REG, filler);
    words[count++] = run->kind == FLUSH_LATE ? ins_trig(BASE_TREF, 0, MARKER_CHANNEL, ORDER_MARK, 0) : EQR_F_OP(15);
    words[count++] = ins_halt();

    static char line[NEXT_RUNS][120];
    snprintf(line[number], sizeof line[number], "run %d: %s %d cycle%s after the MEASURE of a COLLISION window",
             number, flush_names[run->kind], run->distance, run->distance == 1 ? "" : "s");
    note(line[number]);
    load_program(words, count);
    write_reg(EQR_START_PC, 0);
    run_to_halt(30000, EQR_STATE_ABORTED);
    expect_state(EQR_STATE_ABORTED, run->kind == FLUSH_LATE ? EQR_ABORT_LATE : EQR_ABORT_PROGRAM);
    drain(30000);
  }

  expect_reg(EQR_ERR(EQR_ERR_COLLISION), (uint32_t)collisions, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), (uint32_t)aborts, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_LATE), (uint32_t)lates, 0xFFFFFFFFu);
  expect_reg(EQR_NEXT_SHOT, next_shot & 0xFFFFu, 0xFFFFFFFFu);
  expected_records = 2 * NEXT_RUNS * popcount(mask);
}

static void finish_collision_flush_next(void) {
  int mask = all_tones(scenario_tones);
  for (int number = 0; number < NEXT_RUNS; number++) {
    check_shot(number, next_runs[number].shot, mask, KIND_REAL, FLUSH_LONGEST);
    check_shot(number, next_runs[number].shot + 1, mask, KIND_COLLISION, NEXT_SHORT);
  }
}

/* COLLISION windows armed around a timebase jump, against a long real window armed first. The real window
   is still queued at the jump, so the jump retires it. */
#define JUMP_AT 12
#define JUMP_REAL_T 24
#define JUMP_INSIDE_T 40
#define JUMP_RUNS 3

struct jump_run {
  int distance;
  int kind;
  unsigned shot;
  int64_t jump_to;
};

static struct jump_run jump_runs[JUMP_RUNS];

static void build_collision_at_jump(void) {
  load_calibration_delay(6, 1);
  int mask = all_tones(scenario_tones);
  for (int number = 0; number < JUMP_RUNS; number++) {
    struct jump_run *run = &jump_runs[number];
    run->distance = 2 - number;
    run->shot = next_shot;
    next_shot += 2;

    /* Judge the window against the real one unless its MEASURE sees the jump already */
    run->kind = run->distance > 0 ? KIND_COLLISION : KIND_TIMEBASE;
    collisions += run->kind == KIND_COLLISION;

    /* Build the program */
    uint64_t words[12];
    int count = 0;
    words[count++] = ins_measure(BASE_TREF, JUMP_REAL_T, 0, 0, mask, FLUSH_LONGEST);
    words[count++] = ins_waituntil((uint32_t)(JUMP_AT - run->distance - 1));
    words[count++] = ins_measure(BASE_TREF, JUMP_INSIDE_T, 0, 1, mask, NEXT_SHORT);
    words[count] = ins_jump(count);
    count++;

    static char line[JUMP_RUNS][100];
    snprintf(line[number], sizeof line[number], "run %d: MEASURE of a COLLISION window %d cycle%s before a jump",
             number, run->distance, run->distance == 1 ? "" : "s");
    note(line[number]);
    load_program(words, count);
    write_reg(EQR_START_PC, 0);
    write_reg(EQR_CTRL, EQR_CTRL_START);
    host = 0;

    /* Jump backwards, so that every trigger time stays ahead */
    host_until(JUMP_AT);
    run->jump_to = JUMP_BASE - JUMP_STRIDE * jumps_made++;
    jump_timebase((uint32_t)run->jump_to);
    aborts++;
    idle(4);
    wait_halt(30000, EQR_STATE_ABORTED);
    expect_reg(EQR_STATUS,
               EQR_STATE_ABORTED | EQR_ABORT_TIMEBASE << EQR_STATUS_CAUSE_SHIFT | 3u << EQR_STATUS_PC_SHIFT,
               EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT |
                   EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
    drain(30000);
  }

  expect_reg(EQR_ERR(EQR_ERR_COLLISION), (uint32_t)collisions, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), (uint32_t)aborts, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_TIMEBASE), (uint32_t)jumps_made, 0xFFFFFFFFu);
  expect_reg(EQR_NEXT_SHOT, next_shot & 0xFFFFu, 0xFFFFFFFFu);
  expected_records = 2 * JUMP_RUNS * popcount(mask);
}

static void finish_collision_at_jump(void) {
  int mask = all_tones(scenario_tones);
  for (int number = 0; number < JUMP_RUNS; number++) {
    check_shot(number, jump_runs[number].shot, mask, KIND_TIMEBASE, FLUSH_LONGEST);
    check_shot(number, jump_runs[number].shot + 1, mask, jump_runs[number].kind, NEXT_SHORT);
  }
}

/* A MEASURE in the cycle in which a host stop or a TIMEBASE abort takes effect, inside a window that the same
   flush retires. The MEASURE still executes. A stop reaches the window queue through a register, so the
   MEASURE finds that window not yet null. */
#define SAME_AT 12
#define SAME_PARTNER_T 24
#define SAME_INSIDE_T 40
#define SAME_RUNS 2

struct same_run {
  int kind;
  int partner_kind;
  int new_kind;
  unsigned shot;
  int64_t jump_to;
};

static struct same_run same_runs[SAME_RUNS];

static void build_collision_flush_same(void) {
  load_calibration_delay(6, 1);
  int mask = all_tones(scenario_tones);
  static const int kinds[SAME_RUNS] = {FLUSH_STOP, FLUSH_JUMP};
  for (int number = 0; number < SAME_RUNS; number++) {
    struct same_run *run = &same_runs[number];
    run->kind = kinds[number];
    run->shot = next_shot;
    next_shot += 2;
    int stop = run->kind == FLUSH_STOP;
    run->partner_kind = stop ? KIND_ABORTED : KIND_TIMEBASE;

    /* The jump retires its windows in the cycle of the abort, so the MEASURE of that cycle finds its partner
       null already and its own window is retired with the rest */
    run->new_kind = stop ? KIND_COLLISION : KIND_TIMEBASE;
    collisions += run->new_kind == KIND_COLLISION;
    aborts += !stop;

    /* Build the program, with the partner MEASURE in the cycle before the flush */
    uint64_t words[12];
    int count = 0;
    words[count++] = ins_waituntil((uint32_t)(SAME_AT - 3));
    words[count++] = ins_set(FILLER_REG, number);
    words[count++] = ins_measure(BASE_TREF, SAME_PARTNER_T, 0, 0, mask, FLUSH_LONGEST);
    words[count++] = ins_measure(BASE_TREF, SAME_INSIDE_T, 0, 1, mask, NEXT_SHORT);
    words[count] = ins_jump(count);
    count++;

    static char line[SAME_RUNS][100];
    snprintf(line[number], sizeof line[number], "run %d: %s in the cycle of a MEASURE inside a flushed window",
             number, stop ? "host stop" : "TIMEBASE abort");
    note(line[number]);
    load_program(words, count);
    write_reg(EQR_START_PC, 0);
    write_reg(EQR_CTRL, EQR_CTRL_START);
    host = 0;

    /* Flush in the cycle of the second MEASURE */
    if (stop) {
      host_until(SAME_AT - 2);
      host_write(EQR_CTRL, EQR_CTRL_STOP);
    } else {
      host_until(SAME_AT - 2);
      run->jump_to = JUMP_BASE - JUMP_STRIDE * jumps_made++;
      jump_timebase((uint32_t)run->jump_to);
    }
    idle(4);
    wait_halt(30000, stop ? EQR_STATE_STOPPED : EQR_STATE_ABORTED);
    expect_reg(EQR_STATUS,
               (stop ? EQR_STATE_STOPPED : EQR_STATE_ABORTED | EQR_ABORT_TIMEBASE << EQR_STATUS_CAUSE_SHIFT) |
                   3u << EQR_STATUS_PC_SHIFT,
               EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT |
                   EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
    drain(30000);
  }

  expect_reg(EQR_ERR(EQR_ERR_COLLISION), (uint32_t)collisions, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), (uint32_t)aborts, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_TIMEBASE), (uint32_t)jumps_made, 0xFFFFFFFFu);
  expect_reg(EQR_NEXT_SHOT, next_shot & 0xFFFFu, 0xFFFFFFFFu);
  expected_records = 2 * SAME_RUNS * popcount(mask);
}

static void finish_collision_flush_same(void) {
  int mask = all_tones(scenario_tones);
  for (int number = 0; number < SAME_RUNS; number++) {
    check_shot(number, same_runs[number].shot, mask, same_runs[number].partner_kind, FLUSH_LONGEST);
    check_shot(number, same_runs[number].shot + 1, mask, same_runs[number].new_kind, NEXT_SHORT);
  }
}

/* A window W armed after a flush that discarded the trigger of a COLLISION window C. C was judged inside
   the long window A, and both triggers are discarded, so C leaves with the discarded windows and W opens on
   its own first sample. The cable delay is 0. */
#define DISCARD_LEAD 20
#define DISCARD_A_T 2000
#define DISCARD_A_LENGTH (EQR_MAX_WINDOW < 256 ? EQR_MAX_WINDOW : 256)
#define DISCARD_C_T (DISCARD_A_T + DISCARD_A_LENGTH / 2)
#define DISCARD_SHORT 32
#define DISCARD_STALL_T 1000
#define DISCARD_STOP_AT 12
#define DISCARD_SETTLE 40
#define DISCARD_RESTART_PC 32
#define DISCARD_W_LEAD 60
#define DISCARD_TIMEOUT 3000
#define DISCARD_MARK 0x50
#define DISCARD_HALT_LIMIT 8000

static unsigned discard_shot;

/* Expect the datapath idle and NEXT_SHOT writable once every window has left */
static void expect_idle_datapath(unsigned next) {
  idle(DISCARD_SETTLE);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_BUSY);
  expect_write_ok(EQR_NEXT_SHOT, next & 0xFFFFu);
  expect_reg(EQR_NEXT_SHOT, next & 0xFFFFu, 0xFFFFFFFFu);
}

static void build_collision_discard(int kind) {
  load_calibration_delay(0, 0);
  int mask = all_tones(scenario_tones);
  discard_shot = next_shot;
  next_shot += 3;
  collisions++;
  aborts += kind != FLUSH_STOP;
  lates += kind == FLUSH_LATE;

  /* Arm A and C, then abort or stall */
  uint64_t first[8];
  int count = 0;
  first[count++] = ins_setref(BASE_NOW, DISCARD_LEAD);
  first[count++] = ins_measure(BASE_TREF, DISCARD_A_T, 0, 0, mask, DISCARD_A_LENGTH);
  first[count++] = ins_measure(BASE_TREF, DISCARD_C_T, 0, 1, mask, DISCARD_SHORT);
  if (kind == FLUSH_STOP) {
    first[count++] = ins_waituntil(DISCARD_STALL_T);
  } else {
    first[count++] = ins_setref(BASE_NOW, 0);
    first[count++] = kind == FLUSH_LATE ? ins_trig(BASE_TREF, 0, MARKER_CHANNEL, ORDER_MARK, 0) : EQR_F_OP(15);
  }
  first[count++] = ins_halt();

  /* Arm W and wait on it */
  uint64_t second[8];
  int words = 0;
  second[words++] = ins_setref(BASE_NOW, DISCARD_W_LEAD);
  second[words++] = ins_measure(BASE_TREF, 0, 0, 2, mask, DISCARD_SHORT);
  second[words++] = ins_wait(2, mask, DISCARD_TIMEOUT, DISCARD_RESTART_PC + 5);
  second[words++] = ins_trig(BASE_RTIME, 3, MARKER_CHANNEL, DISCARD_MARK, 0);
  second[words++] = ins_halt();
  second[words++] = ins_irq(FAIL_CODE);
  second[words++] = ins_halt();

  static char line[120];
  snprintf(line, sizeof line, "%s with a COLLISION window queued behind the window it collides with",
           flush_names[kind]);
  note(line);
  load_program(first, count);
  for (int index = 0; index < words; index++) write_word(EQR_PROG(DISCARD_RESTART_PC + index), second[index]);
  write_reg(EQR_START_PC, 0);
  write_reg(EQR_CTRL, EQR_CTRL_START);
  host = 0;

  /* Stop the program in its WAITUNTIL */
  if (kind == FLUSH_STOP) {
    host_until(DISCARD_STOP_AT - 2);
    host_write(EQR_CTRL, EQR_CTRL_STOP);
  }
  idle(4);
  wait_halt(DISCARD_HALT_LIMIT, kind == FLUSH_STOP ? EQR_STATE_STOPPED : EQR_STATE_ABORTED);
  expect_state(kind == FLUSH_STOP ? EQR_STATE_STOPPED : EQR_STATE_ABORTED,
               kind == FLUSH_LATE ? EQR_ABORT_LATE : kind == FLUSH_PROGRAM ? EQR_ABORT_PROGRAM : EQR_ABORT_NONE);

  /* Restart once A and C have left */
  expect_idle_datapath(next_shot - 1);
  write_reg(EQR_START_PC, DISCARD_RESTART_PC);
  write_reg(EQR_CTRL, EQR_CTRL_START);
  idle(4);
  wait_halt(DISCARD_HALT_LIMIT, EQR_STATE_HALTED);
  expect_idle_datapath(next_shot);
  drain(30000);

  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  expect_reg(EQR_ERR(EQR_ERR_COLLISION), (uint32_t)collisions, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), (uint32_t)aborts, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_LATE), (uint32_t)lates, 0xFFFFFFFFu);
  expected_records = 3 * popcount(mask);
}

static void build_collision_discard_late(void) { build_collision_discard(FLUSH_LATE); }
static void build_collision_discard_program(void) { build_collision_discard(FLUSH_PROGRAM); }
static void build_collision_discard_stop(void) { build_collision_discard(FLUSH_STOP); }

static void finish_collision_discard(void) {
  int mask = all_tones(scenario_tones);
  check_shot(0, discard_shot, mask, KIND_ABORTED, DISCARD_A_LENGTH);
  check_shot(0, discard_shot + 1, mask, KIND_COLLISION, DISCARD_SHORT);
  check_shot(0, discard_shot + 2, mask, KIND_REAL, DISCARD_SHORT);

  /* Only W's readout trigger leaves, and the WAIT on W completes when its last result reaches the slots */
  int64_t readout = -1;
  int64_t marker = -1;
  int readouts = seen_triggers_on(READOUT_CHANNEL, -1, &readout);
  int markers = seen_triggers_on(MARKER_CHANNEL, DISCARD_MARK, &marker);
  checkf(readouts == 1, "%d readout triggers left, expected 1", readouts);
  int64_t expected = readout + DISCARD_SHORT - 1 + RESULT_DELAY + 3;
  checkf(markers == 1 && marker == expected, "%d markers, first at ts %lld, expected one at %lld (W starts at %lld)",
         markers, (long long)marker, (long long)expected, (long long)readout);
}

/* Windows queued behind a real window A whose readout trigger has left, with a long cable delay: C inside A,
   B after A and D inside B. The flush discards the triggers of C, B and D, so all three become null and leave
   one per cycle behind A, from the cycle after A leaves. Each run waits on one of them, and the TRIG at
   RTIME + 3 shows the cycle in which its null result reaches the slots. A window W armed afterwards opens. */
#define ORDER_DELAY 150
#define ORDER_A_T 10
#define ORDER_A_LENGTH 64
#define ORDER_C_T 40
#define ORDER_B_T 80
#define ORDER_D_T 90
#define ORDER_FLUSH_AT 20
#define ORDER_W_LEAD 10
#define ORDER_WAIT_TIMEOUT 1000
#define ORDER_MARK_NULL 0x58
#define ORDER_MARK_W 0x68
#define ORDER_WINDOWS 4
#define ORDER_RUNS 9

struct order_run {
  int kind;
  int target;
  unsigned shot;
};

static struct order_run order_runs[ORDER_RUNS];
static const int order_kinds[ORDER_WINDOWS] = {KIND_REAL, KIND_COLLISION, KIND_ABORTED, KIND_COLLISION};
static const int order_lengths[ORDER_WINDOWS] = {ORDER_A_LENGTH, DISCARD_SHORT, DISCARD_SHORT, DISCARD_SHORT};

static void build_collision_discard_order(void) {
  load_calibration_delay(ORDER_DELAY, 0);
  int mask = all_tones(scenario_tones);
  static const int kinds[3] = {FLUSH_PROGRAM, FLUSH_LATE, FLUSH_STOP};
  static const int times[ORDER_WINDOWS] = {ORDER_A_T, ORDER_C_T, ORDER_B_T, ORDER_D_T};
  for (int number = 0; number < ORDER_RUNS; number++) {
    struct order_run *run = &order_runs[number];
    run->kind = kinds[number % 3];
    run->target = 1 + number / 3;
    run->shot = next_shot;
    next_shot += ORDER_WINDOWS + 1;
    collisions += 2;
    aborts += run->kind != FLUSH_STOP;
    lates += run->kind == FLUSH_LATE;

    /* Arm A, C, B and D, then flush while A's trigger has left and the others are queued */
    uint64_t first[12];
    int count = 0;
    for (int index = 0; index < ORDER_WINDOWS; index++)
      first[count++] = ins_measure(BASE_TREF, (uint32_t)times[index], 0, index, mask, order_lengths[index]);
    if (run->kind == FLUSH_STOP) {
      first[count++] = ins_waituntil(DISCARD_STALL_T);
    } else {
      first[count++] = ins_waituntil(ORDER_FLUSH_AT - 1);
      first[count++] =
          run->kind == FLUSH_LATE ? ins_trig(BASE_TREF, 0, MARKER_CHANNEL, ORDER_MARK, 0) : EQR_F_OP(15);
    }
    first[count++] = ins_halt();

    /* Wait on the target's null result, then arm W and wait on it */
    uint64_t second[12];
    int words = 0;
    int fail = 8;
    second[words++] = ins_set(4, (int)((run->shot + (unsigned)run->target) & 0xFFFF));
    second[words++] = ins_wait(4, mask, ORDER_WAIT_TIMEOUT, DISCARD_RESTART_PC + fail);
    second[words++] = ins_trig(BASE_RTIME, 3, MARKER_CHANNEL, ORDER_MARK_NULL + number, 0);
    second[words++] = ins_setref(BASE_NOW, ORDER_W_LEAD);
    second[words++] = ins_measure(BASE_TREF, 0, 0, 5, mask, DISCARD_SHORT);
    second[words++] = ins_wait(5, mask, ORDER_WAIT_TIMEOUT, DISCARD_RESTART_PC + fail);
    second[words++] = ins_trig(BASE_RTIME, 3, MARKER_CHANNEL, ORDER_MARK_W + number, 0);
    second[words++] = ins_halt();
    second[words++] = ins_irq(FAIL_CODE);
    second[words++] = ins_halt();

    static char line[ORDER_RUNS][120];
    static const char *const targets[ORDER_WINDOWS] = {"A", "C (COLLISION)", "B (ABORTED)", "D (COLLISION)"};
    snprintf(line[number], sizeof line[number], "run %d: %s, WAIT on %s behind the real head", number,
             flush_names[run->kind], targets[run->target]);
    note(line[number]);
    load_program(first, count);
    for (int index = 0; index < words; index++) write_word(EQR_PROG(DISCARD_RESTART_PC + index), second[index]);
    write_reg(EQR_START_PC, 0);
    write_reg(EQR_CTRL, EQR_CTRL_START);
    host = 0;

    /* Flush, then restart in the next access */
    host_write(EQR_START_PC, DISCARD_RESTART_PC);
    if (run->kind == FLUSH_STOP) {
      host_until(ORDER_FLUSH_AT - 2);
      host_write(EQR_CTRL, EQR_CTRL_STOP);
    }
    host_until(ORDER_FLUSH_AT);
    host_write(EQR_CTRL, EQR_CTRL_START);
    idle(4);
    wait_halt(DISCARD_HALT_LIMIT, EQR_STATE_HALTED);
    expect_idle_datapath(next_shot);
    drain(30000);
  }

  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  expect_reg(EQR_ERR(EQR_ERR_COLLISION), (uint32_t)collisions, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), (uint32_t)aborts, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_LATE), (uint32_t)lates, 0xFFFFFFFFu);
  expected_records = ORDER_RUNS * (ORDER_WINDOWS + 1) * popcount(mask);
}

/* Readout trigger of a run, counted over the whole scenario */
static int64_t readout_at(int position) {
  int seen = 0;
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *entry = seen_trigger_at(index);
    if (entry->channel != READOUT_CHANNEL) continue;
    if (seen++ == position) return entry->ts;
  }
  return -1;
}

static void finish_collision_discard_order(void) {
  int mask = all_tones(scenario_tones);
  int readouts = seen_triggers_on(READOUT_CHANNEL, -1, 0);
  checkf(readouts == 2 * ORDER_RUNS, "%d readout triggers left, expected %d", readouts, 2 * ORDER_RUNS);
  for (int number = 0; number < ORDER_RUNS; number++) {
    const struct order_run *run = &order_runs[number];
    for (int index = 0; index < ORDER_WINDOWS; index++)
      check_shot(number, run->shot + (unsigned)index, mask, order_kinds[index], order_lengths[index]);
    check_shot(number, run->shot + ORDER_WINDOWS, mask, KIND_REAL, DISCARD_SHORT);

    /* A leaves in F + 1, and the target's null result reaches the slots in the cycle after its turn */
    int64_t head = readout_at(2 * number);
    int64_t armed_after = readout_at(2 * number + 1);
    int64_t marker = -1;
    int markers = seen_triggers_on(MARKER_CHANNEL, ORDER_MARK_NULL + number, &marker);
    int64_t expected = head + ORDER_DELAY + 1 + run->target + 1 + 3;
    checkf(markers == 1 && marker == expected,
           "run %d: null result marker of window %d at ts %lld (%d seen), expected %lld, A starts at %lld", number,
           run->target, (long long)marker, markers, (long long)expected, (long long)(head + ORDER_DELAY));

    /* W opens on its first sample */
    markers = seen_triggers_on(MARKER_CHANNEL, ORDER_MARK_W + number, &marker);
    expected = armed_after + ORDER_DELAY + DISCARD_SHORT - 1 + RESULT_DELAY + 3;
    checkf(markers == 1 && marker == expected, "run %d: W marker at ts %lld (%d seen), expected %lld", number,
           (long long)marker, markers, (long long)expected);
  }
}

/* A timebase jump from 2 cycles before to 2 cycles after the first and the last ADC cycle of window A, with
   1 to 3 windows queued behind it. A's first sample is on lane 1, 2 or 3, so a jump inside A falls between
   the samples of one window cycle. When more than one window is queued, the last one's readout trigger is
   still in the trigger queue at the jump. The program runs at the jump in even runs and has halted in odd
   ones, and the restarted program waits on every shot with a TRIG at RTIME + 3. */
static void build_jump_inside_open(void) {
  load_calibration();
  int combination = 0;
  for (int edge = 0; edge <= 1; edge++) {
    for (int queued = 1; queued <= 3; queued++) {
      for (int delta = -2; delta <= 2; delta++) {
        int kind = combination & 1 ? FLUSH_JUMP_HALTED : FLUSH_JUMP;
        struct flush_plan *plan = new_plan(kind, -1, FOLLOW_WATCH);
        snprintf(plan->title, sizeof plan->title, "jump at %c%+d of window A, %d queued behind it", edge ? 'E' : 'F',
                 delta, queued);
        struct window_plan *open =
            add_window(plan, FLUSH_FIRST, combination % 3, 40 + 8 * (combination % 3), mask_variant(combination), -1);
        plan->at = (edge ? open->last : open->first) + delta;
        for (int index = 1; index <= queued; index++) {
          int earliest = index > 1 && index == queued ? plan->at + 1 : 0;
          chain_window(plan, earliest, (index + combination) & 3, 32 + 4 * (index & 1),
                       mask_variant(combination + index), -1);
        }
        run_plan(plan);
        combination++;
      }
    }
  }
  finish_counters();
}

/* Window W armed after a timebase jump, with window A armed before it. The cable delay is 1 cycle and 2
   samples, so window cycles span two ADC cycles. In the first group the jump comes 1 cycle before to 3 cycles
   after A's first ADC cycle, and W starts inside A, on A's last sample or on the sample after it. In the
   second group the jump comes as late as lets W start at its earliest 5 samples before A's last sample, on
   it or after it. W2 starts 3 cycles after W. The restarted program waits on W, W2 and A in turn, and its
   BRANCH sends a clean or a flagged marker. The program is halted at the jump with START completing in the
   next cycle, or running with START completing in the cycle after its TIMEBASE abort. */
#define AFTER_DELAY 1
#define AFTER_SAMPLES 2
#define AFTER_A_T 20
#define AFTER_LONG FLUSH_LONGEST
#define AFTER_SHORT 32
#define AFTER_RESTART_PC 16
#define AFTER_INSIDE_T 6
#define AFTER_EARLIEST_T 4
#define AFTER_BEHIND 3
#define AFTER_WINDOWS 3
#define AFTER_BLOCK 5
#define AFTER_RUNS 48
#define AFTER_HALT_LIMIT 8000
#define HOLD_TIME 0xFFFFFu

enum after_place { PLACE_INSIDE, PLACE_ON_LAST, PLACE_AFTER_LAST, PLACE_EARLIEST };

static const char *const place_names[] = {"inside A", "on A's last sample", "on the sample after A's last",
                                          "at its earliest"};

/* Times in host cycles from the first TREF of the run, samples in quarter cycles of the same count */
struct after_window {
  int t;
  int offset;
  int length;
  int64_t n0;
  int64_t end;
  int first;
  int last;
  int kind;
  unsigned shot;
};

struct after_run {
  int halted;
  int place;
  int jump;
  int restart;
  int mask;
  struct after_window window[AFTER_WINDOWS];
};

static struct after_run after_runs[AFTER_RUNS];
static int after_run_count;

static void after_place(struct after_window *window, int trigger) {
  window->n0 = 4 * (int64_t)(trigger + AFTER_DELAY) + window->offset + AFTER_SAMPLES;
  window->end = window->n0 + 4 * (int64_t)window->length - 1;
  window->first = (int)(window->n0 >> 2);
  window->last = (int)(window->end >> 2);
}

/* Trigger cycle and offset that put a window's first sample on the given one */
static int after_target(struct after_window *window, int64_t sample) {
  int64_t base = sample - AFTER_SAMPLES - 4 * AFTER_DELAY;
  window->offset = (int)(base & 3);
  return (int)(base >> 2);
}

/* Outcome of each window, from the rules of the interface specification */
static void after_classify(struct after_run *run) {
  struct after_window *open = &run->window[0];
  int opened = open->first <= run->jump - 1;
  if (!opened)
    open->kind = KIND_TIMEBASE;
  else
    open->kind = open->last >= run->jump ? KIND_TIMED : KIND_REAL;

  /* The jump forgets A's end, so only the rule for a window open across the jump can catch W. W2 is judged
     at its MEASURE, when W is not yet null even if A's rule retires it later, so W's end counts. */
  int64_t previous_end = INT64_MIN;
  for (int index = 1; index < AFTER_WINDOWS; index++) {
    struct after_window *window = &run->window[index];
    int judged = window->n0 <= previous_end;
    if (!judged) previous_end = window->end;
    if (judged || (opened && window->n0 <= open->end))
      window->kind = KIND_COLLISION;
    else
      window->kind = window->first - run->jump <= 8 ? KIND_TIMED : KIND_REAL;
  }
}

static void after_plan(struct after_run *run, int halted, int place, int jump_delta, int sample_delta) {
  memset(run, 0, sizeof *run);
  run->halted = halted;
  run->place = place;
  run->mask = mask_variant(after_run_count);
  struct after_window *open = &run->window[0];
  struct after_window *window = &run->window[1];
  struct after_window *behind = &run->window[2];
  open->t = AFTER_A_T;
  open->offset = after_run_count & 3;
  open->length = AFTER_LONG;
  after_place(open, open->t);
  window->length = AFTER_SHORT;
  behind->length = AFTER_SHORT;
  int lag = halted ? 1 : 3;

  int trigger;
  if (place == PLACE_EARLIEST) {
    /* Pick the jump that puts W's earliest readout time on the target sample */
    trigger = after_target(window, open->end + sample_delta);
    window->t = AFTER_EARLIEST_T + (after_run_count & 1);
    run->jump = trigger - window->t - lag - 1;
  } else {
    run->jump = open->first + jump_delta;
    int tref = run->jump + lag + 1;
    if (place == PLACE_INSIDE) {
      window->offset = (after_run_count + 1) & 3;
      trigger = tref + AFTER_INSIDE_T;
    } else {
      trigger = after_target(window, open->end + (place == PLACE_AFTER_LAST));
    }
    window->t = trigger - tref;
  }
  run->restart = run->jump + lag;
  after_place(window, trigger);
  behind->t = window->t + AFTER_BEHIND;
  behind->offset = (window->offset + 2) & 3;
  after_place(behind, trigger + AFTER_BEHIND);
  if (window->t < AFTER_EARLIEST_T || run->jump < 4) {
    fprintf(stderr, "flush: jump and arm: W cannot be placed\n");
    exit(1);
  }
  after_classify(run);
}

static int after_code(int run, int index) { return (run << 2 | index) & 0xFF; }

/* WAIT on one shot and a marker on the clean or the flagged path */
static int after_block(uint64_t *words, int at, int reg, int mask, int code, int fail) {
  int pc = AFTER_RESTART_PC + at;
  words[at + 0] = ins_wait(reg, mask, WAIT_TIMEOUT, fail);
  words[at + 1] = ins_branch(0, 0, 0, EQR_POLICY_DEFAULT, pc + 4, pc + 2);
  words[at + 2] = ins_trig(BASE_RTIME, 3, MARKER_CHANNEL, code, 0);
  words[at + 3] = ins_jump(pc + 5);
  words[at + 4] = ins_trig(BASE_RTIME, 3, CONDITIONAL_CHANNEL, code, 0);
  return at + AFTER_BLOCK;
}

/* Wait on the window armed second, the one behind it and A, then halt */
static int after_waits(uint64_t *words, int at, int number, int mask, int fail) {
  at = after_block(words, at, 1, mask, after_code(number, 1), fail);
  at = after_block(words, at, 2, mask, after_code(number, 2), fail);
  at = after_block(words, at, 0, mask, after_code(number, 0), fail);
  words[at++] = ins_halt();
  words[at++] = ins_irq(FAIL_CODE);
  words[at++] = ins_halt();
  return at;
}

static void after_load(const char *line, const uint64_t *first, int count, const uint64_t *words, int at) {
  note(line);
  load_program(first, count);
  for (int index = 0; index < at; index++) write_word(EQR_PROG(AFTER_RESTART_PC + index), words[index]);
}

/* Expect the halt that follows the last WAIT, then collect the records */
static void after_close(int fail) {
  idle(4);
  wait_halt(AFTER_HALT_LIMIT, EQR_STATE_HALTED);
  expect_reg(EQR_STATUS, EQR_STATE_HALTED | (uint32_t)(fail - 1) << EQR_STATUS_PC_SHIFT,
             EQR_STATUS_STATE_MASK | EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
  drain(30000);
}

static void after_execute(struct after_run *run, int number) {
  struct after_window *open = &run->window[0];
  struct after_window *window = &run->window[1];
  struct after_window *behind = &run->window[2];
  for (int index = 0; index < AFTER_WINDOWS; index++) {
    run->window[index].shot = next_shot++ & 0xFFFF;
    if (run->window[index].kind == KIND_COLLISION) collisions++;
  }
  aborts += !run->halted;

  uint64_t first[3];
  int count = 0;
  first[count++] = ins_measure(BASE_TREF, (uint32_t)open->t, open->offset, 0, run->mask, open->length);
  if (!run->halted) first[count++] = ins_waituntil(HOLD_TIME);
  first[count++] = ins_halt();

  /* Arm W and W2, then wait on W, W2 and A */
  uint64_t words[3 + AFTER_WINDOWS * AFTER_BLOCK + 3];
  int fail = AFTER_RESTART_PC + 3 + AFTER_WINDOWS * AFTER_BLOCK + 1;
  int at = 0;
  words[at++] = ins_measure(BASE_TREF, (uint32_t)window->t, window->offset, 1, run->mask, window->length);
  words[at++] = ins_measure(BASE_TREF, (uint32_t)behind->t, behind->offset, 2, run->mask, behind->length);
  words[at++] = ins_set(0, (int)open->shot);
  at = after_waits(words, at, number, run->mask, fail);

  static char line[AFTER_RUNS][200];
  snprintf(line[number], sizeof line[number],
           "run %d: program %s, jump at F%+d and E%+d of A, W armed after it %s (%s), W2 %s, A %s", number,
           run->halted ? "halted" : "running", run->jump - open->first, run->jump - open->last,
           place_names[run->place], kind_names[window->kind], kind_names[behind->kind], kind_names[open->kind]);
  after_load(line[number], first, count, words, at);
  write_reg(EQR_START_PC, 0);
  write_reg(EQR_CTRL, EQR_CTRL_START);
  host = 0;

  /* Jump, then restart so that the START write completes in run->restart */
  host_write(EQR_START_PC, AFTER_RESTART_PC);
  host_until(run->jump);
  jump_timebase((uint32_t)(JUMP_BASE - JUMP_STRIDE * jumps_made++));
  host_until(run->restart - 1);
  host_write(EQR_CTRL, EQR_CTRL_START);
  after_close(fail);
}

static void build_jump_arm_inside_open(void) {
  load_calibration_delay(AFTER_DELAY, AFTER_SAMPLES);
  after_run_count = 0;
  for (int halted = 0; halted <= 1; halted++) {
    for (int delta = -1; delta <= 3; delta++) {
      for (int place = PLACE_INSIDE; place <= PLACE_AFTER_LAST; place++) {
        struct after_run *run = &after_runs[after_run_count];
        after_plan(run, halted, place, delta, 0);
        after_execute(run, after_run_count++);
      }
    }
    static const int sample_deltas[4] = {-5, -1, 0, 1};
    for (int item = 0; item < 4; item++) {
      struct after_run *run = &after_runs[after_run_count];
      after_plan(run, halted, PLACE_EARLIEST, 0, sample_deltas[item]);
      after_execute(run, after_run_count++);
    }
  }

  int records = 0;
  for (int number = 0; number < after_run_count; number++)
    records += AFTER_WINDOWS * popcount(after_runs[number].mask);
  check_closing_counters(collisions, jumps_made, records);
}

/* Marker of one WAIT: 1 clean, 2 flagged, 0 when none or more than one left */
static int after_marker(int number, int index, int64_t *ts) {
  int64_t clean_ts = -1, flagged_ts = -1;
  int clean = seen_triggers_on(MARKER_CHANNEL, after_code(number, index), &clean_ts);
  int flagged = seen_triggers_on(CONDITIONAL_CHANNEL, after_code(number, index), &flagged_ts);
  if (clean + flagged != 1) return 0;
  *ts = clean ? clean_ts : flagged_ts;
  return clean ? 1 : 2;
}

/* Check a window's records and the path of its WAIT. A null or TIMEBASE result takes the flagged path. */
static void check_after_window(int number, int index, const char *role, const struct after_window *window, int mask) {
  check_records(number, role, window->shot, mask, window->kind, window->length);
  int64_t ts = -1;
  int path = after_marker(number, index, &ts);
  int must_flag = window->kind != KIND_REAL;
  checkf(path != 0 && (!must_flag || path == 2), "run %d: WAIT on %s took %s, expected %s", number, role,
         path == 0 ? "no single path" : path == 1 ? "the clean path" : "the flagged path",
         must_flag ? "the flagged path" : "one path");
}

static void finish_jump_arm_inside_open(void) {
  static const char *const roles[AFTER_WINDOWS] = {"A", "W", "W2"};
  int readouts = seen_triggers_on(READOUT_CHANNEL, -1, 0);
  checkf(readouts == AFTER_WINDOWS * after_run_count, "%d readout triggers left, expected %d", readouts,
         AFTER_WINDOWS * after_run_count);
  int collided = 0;
  for (int number = 0; number < after_run_count; number++) {
    const struct after_run *run = &after_runs[number];
    for (int index = 0; index < AFTER_WINDOWS; index++)
      check_after_window(number, index, roles[index], &run->window[index], run->mask);

    /* The WAIT on W starts 5 cycles after TREF. A COLLISION result reaches the slots in F + 2 and any other
       in the cycle 12 after W's last ADC cycle. */
    const struct after_window *window = &run->window[1];
    int64_t readout = readouts == AFTER_WINDOWS * after_run_count ? readout_at(AFTER_WINDOWS * number + 1) : -1;
    int64_t ts = -1;
    if (readout < 0 || !after_marker(number, 1, &ts)) continue;
    int64_t first = readout + (window->first - (window->t + run->restart + 1));
    int64_t last = first + (window->last - window->first);
    int64_t done = window->kind == KIND_COLLISION ? first + 2 : last + RESULT_DELAY;
    int64_t start = readout - window->t + 5;
    int64_t rtime = done > start + 4 ? done : start + 4;
    collided += window->kind == KIND_COLLISION;
    checkf(ts == rtime + 3, "run %d: marker of the WAIT on W at ts %lld, expected %lld (W starts at %lld, %s)", number,
           (long long)ts, (long long)(rtime + 3), (long long)first, kind_names[window->kind]);
  }
  report("%d runs, W a COLLISION null window in %d", after_run_count, collided);
}

/* Window B queued behind an open window A when the timebase jumps to a stamp that puts B's first sample k
   cycles after the jump cycle, with k from 0 to 3, and window C queued behind B. B was not judged COLLISION
   at its MEASURE, and A is still open when B's first sample comes, so B cannot open. The scenario expects B
   to retire as a TIMEBASE null window with C, which is what the model predicts. The timebase is first set to
   a known stamp, so that the stamp of B's first ADC cycle is known. */
#define QUEUED_BASE 0xC0000000LL
#define QUEUED_STRIDE 0x00100000LL
#define QUEUED_SETTLE 10
#define QUEUED_INTO_A 10
#define QUEUED_CASES 4
#define QUEUED_RUNS (2 * QUEUED_CASES)

struct queued_run {
  int halted;
  int lead;
  int jump;
  int mask;
  int64_t tref;
  int64_t jump_to;
  struct after_window window[AFTER_WINDOWS];
};

static struct queued_run queued_runs[QUEUED_RUNS];

static void build_jump_queued_inside_open(void) {
  load_calibration_delay(AFTER_DELAY, AFTER_SAMPLES);
  int jumps = 0;
  for (int number = 0; number < QUEUED_RUNS; number++) {
    struct queued_run *run = &queued_runs[number];
    memset(run, 0, sizeof *run);
    run->halted = number >= QUEUED_CASES;
    run->lead = number % QUEUED_CASES;
    run->mask = mask_variant(number);

    /* A long, B right after A and C after B, all armed before the jump */
    struct after_window *open = &run->window[0];
    struct after_window *queued = &run->window[1];
    struct after_window *behind = &run->window[2];
    open->t = AFTER_A_T;
    open->offset = (number + 1) & 3;
    open->length = AFTER_LONG;
    after_place(open, open->t);
    queued->length = AFTER_SHORT;
    queued->t = after_target(queued, open->end + 1);
    after_place(queued, queued->t);
    behind->length = AFTER_SHORT;
    behind->t = after_target(behind, queued->end + 1);
    after_place(behind, behind->t);
    run->jump = open->first + QUEUED_INTO_A;
    open->kind = KIND_TIMED;
    queued->kind = KIND_TIMEBASE;
    behind->kind = KIND_TIMEBASE;
    for (int index = 0; index < AFTER_WINDOWS; index++) run->window[index].shot = next_shot++ & 0xFFFF;
    aborts += !run->halted;

    uint64_t first[6];
    int count = 0;
    for (int index = 0; index < AFTER_WINDOWS; index++) {
      const struct after_window *window = &run->window[index];
      first[count++] = ins_measure(BASE_TREF, (uint32_t)window->t, window->offset, index, run->mask, window->length);
    }
    if (!run->halted) first[count++] = ins_waituntil(HOLD_TIME);
    first[count++] = ins_halt();

    /* Wait on B, C and A */
    uint64_t words[3 + AFTER_WINDOWS * AFTER_BLOCK + 3];
    int fail = AFTER_RESTART_PC + 3 + AFTER_WINDOWS * AFTER_BLOCK + 1;
    int at = 0;
    for (int index = 0; index < AFTER_WINDOWS; index++) words[at++] = ins_set(index, (int)run->window[index].shot);
    at = after_waits(words, at, number, run->mask, fail);

    static char line[QUEUED_RUNS][160];
    snprintf(line[number], sizeof line[number],
             "run %d: program %s, jump at F%+d of A to the stamp of B's first ADC cycle less %d", number,
             run->halted ? "halted" : "running", QUEUED_INTO_A, run->lead);
    after_load(line[number], first, count, words, at);

    /* Set the timebase, then start, so that the stamp of TREF is known */
    run->tref = start_at_mark(QUEUED_BASE + QUEUED_STRIDE * number, QUEUED_SETTLE);
    jumps++;
    host_write(EQR_START_PC, AFTER_RESTART_PC);

    /* Jump forward, so that B's first ADC cycle comes lead cycles after the jump cycle */
    host_until(run->jump);
    run->jump_to = run->tref + queued->first - run->lead;
    jump_timebase((uint32_t)run->jump_to);
    jumps++;
    host_until(run->jump + 3);
    host_write(EQR_CTRL, EQR_CTRL_START);
    after_close(fail);
  }

  int records = 0;
  for (int number = 0; number < QUEUED_RUNS; number++) records += AFTER_WINDOWS * popcount(queued_runs[number].mask);
  check_closing_counters(0, jumps, records);
}

static void finish_jump_queued_inside_open(void) {
  static const char *const roles[AFTER_WINDOWS] = {"A", "B", "C"};
  for (int number = 0; number < QUEUED_RUNS; number++) {
    const struct queued_run *run = &queued_runs[number];

    /* A's readout trigger on its stamp confirms the TREF that placed the jump */
    int at_stamp = 0;
    int64_t readout = run->tref + run->window[0].t;
    for (int index = 0; index < seen_trigger_count(); index++) {
      const struct eqr_stim_trigger_seen *entry = seen_trigger_at(index);
      at_stamp += entry->channel == READOUT_CHANNEL && entry->ts == readout;
    }
    checkf(at_stamp == 1, "run %d: %d readout triggers at ts %lld, expected A's alone", number, at_stamp,
           (long long)readout);
    for (int index = 0; index < AFTER_WINDOWS; index++)
      check_after_window(number, index, roles[index], &run->window[index], run->mask);
  }
}

/* Null window causes around jumps and discards. Each run first sets the timebase to its own mark, so that its
   stamps are known, and counts host cycles from the TREF of its first program. Each WAIT on a window is
   followed by a TRIG at RTIME + 3, so a null result that comes while its WAIT runs shows the cycle in which
   its window left the queue. Expected causes and cycles are worked out below from the interface
   specification. */
#define RULE_BASE 0xA0000000LL
#define RULE_STRIDE 0x00400000LL
#define RULE_SETTLE 10
#define RULE_FOLLOW_PC 16
#define RULE_RESTART_PC 32
#define RULE_TIMEOUT 4000
#define RULE_HOLD 0xFFFFFu
#define RULE_HALT_LIMIT 12000
#define RULE_WINDOWS 6
#define RULE_RUNS 8
#define RULE_WORDS 24
#define RULE_SHORT 32
#define RULE_LONG 64
#define RULE_LONG_BACK 1000000LL
#define RULE_SHORT_FORWARD 64LL
#define RULE_FAR_BACK 0x100000LL

struct rule_window {
  const char *role;
  int kind;
  int length;
  int64_t result;
  unsigned shot;
};

struct rule_run {
  char line[200];
  int mask;
  int64_t tref;
  int jump;
  int64_t jump_to;
  int count;
  struct rule_window window[RULE_WINDOWS];
  int waits;
  int waited[RULE_WINDOWS];
  int64_t marker[RULE_WINDOWS];
};

static struct rule_run rule_runs[RULE_RUNS];
static int rule_run_count;
static int rule_delay;
static int rule_samples;

static void rule_setup(int delay, int samples) {
  load_calibration_delay(delay, samples);
  rule_delay = delay;
  rule_samples = samples;
  rule_run_count = 0;
}

static struct rule_run *rule_open(void) {
  if (rule_run_count >= RULE_RUNS) {
    fprintf(stderr, "flush: too many null rule runs\n");
    exit(1);
  }
  struct rule_run *run = &rule_runs[rule_run_count++];
  memset(run, 0, sizeof *run);
  run->mask = mask_variant(rule_run_count);
  run->jump = -1;
  return run;
}

/* Windows are added in the order their MEASUREs execute, which is the order of their shot ids */
static int rule_add(struct rule_run *run, const char *role, int kind, int length) {
  struct rule_window *window = &run->window[run->count];
  window->role = role;
  window->kind = kind;
  window->length = length;
  window->result = -1;
  window->shot = next_shot++ & 0xFFFF;
  if (kind == KIND_COLLISION) collisions++;
  return run->count++;
}

static int64_t rule_first_sample(int64_t trigger, int offset) {
  return 4 * (trigger + rule_delay) + offset + rule_samples;
}

/* Cycle in which the results of a window that opens reach the slots */
static int64_t rule_opened_result(int64_t trigger, int offset, int length) {
  return ((rule_first_sample(trigger, offset) + 4 * (int64_t)length - 1) >> 2) + RESULT_DELAY;
}

static int64_t rule_stamp(const struct rule_run *run, int64_t cycle) {
  if (run->jump >= 0 && cycle >= run->jump) return run->jump_to + cycle - run->jump;
  return run->tref + cycle;
}

static int rule_code(int number, int index) { return 0x80 | ((number * RULE_WINDOWS + index) & 0x7F); }

/* WAIT on one window and a marker at RTIME + 3. The WAIT starts in *start and completes when the results are
   in the slots, RTIME is at least 4 cycles after its start, and the next WAIT starts 2 cycles after it
   completes. */
static void rule_wait(struct rule_run *run, uint64_t *words, int *count, int index, int reg, int fail,
                      int64_t *start) {
  const struct rule_window *window = &run->window[index];
  if (window->result < 0) {
    fprintf(stderr, "flush: null rule run %d waits on %s before its result is known\n", rule_run_count - 1,
            window->role);
    exit(1);
  }
  words[(*count)++] = ins_wait(reg, run->mask, RULE_TIMEOUT, fail);
  words[(*count)++] = ins_trig(BASE_RTIME, 3, MARKER_CHANNEL, rule_code(rule_run_count - 1, index), 0);
  int64_t done = window->result > *start ? window->result : *start;
  int64_t rtime = done > *start + 4 ? done : *start + 4;
  run->waited[run->waits] = index;
  run->marker[run->waits++] = rtime + 3;
  *start = done + 2;
}

static void rule_end(uint64_t *words, int *count) {
  words[(*count)++] = ins_halt();
  words[(*count)++] = ins_irq(FAIL_CODE);
  words[(*count)++] = ins_halt();
}

/* Load the programs, set the mark and start the first program, whose TREF is host cycle 0 */
static void rule_start(struct rule_run *run, const uint64_t *first, int first_count, const uint64_t *follow,
                       int follow_count, const uint64_t *restart, int restart_count) {
  int number = rule_run_count - 1;
  note(run->line);
  load_program(first, first_count);
  for (int index = 0; index < follow_count; index++) write_word(EQR_PROG(RULE_FOLLOW_PC + index), follow[index]);
  for (int index = 0; index < restart_count; index++) write_word(EQR_PROG(RULE_RESTART_PC + index), restart[index]);
  run->tref = start_at_mark(RULE_BASE + RULE_STRIDE * number, RULE_SETTLE);
  jumps_made++;
}

/* Jump the timebase in the given cycle, which may fall inside the host access that follows */
static void rule_jump(struct rule_run *run, int cycle, int64_t stamp) {
  if (cycle < host) {
    fprintf(stderr, "flush: null rule jump in cycle %d is behind the host at %d\n", cycle, host);
    exit(1);
  }
  run->jump = cycle;
  run->jump_to = stamp;
  jumps_made++;
  jump_timebase_after((uint32_t)stamp, cycle - host);
}

/* STATUS shows the run from the second cycle after the START write, so wait before polling */
static void rule_close(void) {
  idle(4);
  wait_halt(RULE_HALT_LIMIT, EQR_STATE_HALTED);
  drain(30000);
}

/* Restart so that the START write completes in the given cycle, then close the run */
static void rule_restart(int restart_at) {
  host_until(restart_at - 1);
  host_write(EQR_CTRL, EQR_CTRL_START);
  rule_close();
}

static void rule_counters(void) {
  int records = 0;
  for (int number = 0; number < rule_run_count; number++)
    records += rule_runs[number].count * popcount(rule_runs[number].mask);
  check_closing_counters(collisions, jumps_made, records);
}

static void finish_null_rules(void) {
  for (int number = 0; number < rule_run_count; number++) {
    const struct rule_run *run = &rule_runs[number];
    for (int index = 0; index < run->count; index++) {
      const struct rule_window *window = &run->window[index];
      check_records(number, window->role, window->shot, run->mask, window->kind, window->length);
    }
    for (int wait = 0; wait < run->waits; wait++) {
      int index = run->waited[wait];
      int64_t seen = -1;
      int markers = seen_triggers_on(MARKER_CHANNEL, rule_code(number, index), &seen);
      int64_t expected = rule_stamp(run, run->marker[wait]);
      checkf(markers == 1 && seen == expected, "run %d: marker of the WAIT on %s at ts %lld (%d seen), expected %lld",
             number, run->window[index].role, (long long)seen, markers, (long long)expected);
    }
  }
}

/* Window W0 runs to its end before a backward jump of 1,000,000 cycles in J. In the first run the program
   runs across the jump and a MEASURE in J + 1 arms X, which the jump retires as a TIMEBASE null window. In
   the second the program is halted at the jump, is started again to arm X, and a host stop discards X. A
   restarted program then arms Y1, Y2 right behind it, and Y3 inside Y2. No window is judged against W0,
   so Y1 and Y2 open and only Y3 is a COLLISION null window. */
#define FORGET_JUMP 100
#define FORGET_W0_T 10
#define FORGET_X_T 300
#define FORGET_Y1_T 20
#define FORGET_Y2_T 52
#define FORGET_Y3_T 60

static void forget_restart(struct rule_run *run, uint64_t *words, int *count, int x, int restart) {
  int first = restart + 1;
  int y1 = rule_add(run, "Y1", KIND_REAL, RULE_SHORT);
  int y2 = rule_add(run, "Y2", KIND_REAL, RULE_SHORT);
  int y3 = rule_add(run, "Y3", KIND_COLLISION, RULE_SHORT);
  run->window[y1].result = rule_opened_result(first + FORGET_Y1_T, 0, RULE_SHORT);
  run->window[y2].result = rule_opened_result(first + FORGET_Y2_T, 0, RULE_SHORT);

  /* Y3 leaves in F + 1, as Y2 ahead of it has opened by then */
  run->window[y3].result = (rule_first_sample(first + FORGET_Y3_T, 0) >> 2) + 2;
  words[(*count)++] = ins_measure(BASE_TREF, FORGET_Y1_T, 0, 2, run->mask, RULE_SHORT);
  words[(*count)++] = ins_measure(BASE_TREF, FORGET_Y2_T, 0, 3, run->mask, RULE_SHORT);
  words[(*count)++] = ins_measure(BASE_TREF, FORGET_Y3_T, 0, 4, run->mask, RULE_SHORT);
  words[(*count)++] = ins_set(1, (int)run->window[x].shot);
  int fail = RULE_RESTART_PC + *count + 8 + 1;
  int64_t start = restart + 3 + 4;
  rule_wait(run, words, count, y3, 4, fail, &start);
  rule_wait(run, words, count, x, 1, fail, &start);
  rule_wait(run, words, count, y1, 2, fail, &start);
  rule_wait(run, words, count, y2, 3, fail, &start);
  rule_end(words, count);
}

static void build_null_rule_jump_forget(void) {
  rule_setup(0, 0);
  for (int stopped = 0; stopped <= 1; stopped++) {
    struct rule_run *run = rule_open();
    snprintf(run->line, sizeof run->line, "run %d: jump back by %lld after W0, X %s, then Y1 to Y3", rule_run_count - 1,
             RULE_LONG_BACK, stopped ? "armed after it and discarded by a stop" : "armed in J + 1");
    uint64_t first[RULE_WORDS], follow[RULE_WORDS], restart[RULE_WORDS];
    int first_count = 0, follow_count = 0, restart_count = 0;

    /* Arm W0 and wait on it from cycle 3 */
    int w0 = rule_add(run, "W0", KIND_REAL, RULE_SHORT);
    run->window[w0].result = rule_opened_result(FORGET_W0_T, 0, RULE_SHORT);
    first[first_count++] = ins_measure(BASE_TREF, FORGET_W0_T, 0, 0, run->mask, RULE_SHORT);
    int64_t start = 3;
    int fail = stopped ? 4 : 8;
    rule_wait(run, first, &first_count, w0, 0, fail, &start);

    int x;
    int restart_at;
    if (!stopped) {
      /* Arm X in J + 1 and loop until the TIMEBASE abort in J + 2 */
      first[first_count++] = ins_waituntil(FORGET_JUMP - 2);
      first[first_count++] = ins_set(FILLER_REG, 1);
      first[first_count++] = ins_set(FILLER_REG, 2);
      x = rule_add(run, "X", KIND_TIMEBASE, RULE_SHORT);
      first[first_count++] = ins_measure(BASE_TREF, FORGET_X_T, 0, 1, run->mask, RULE_SHORT);
      first[first_count] = ins_jump(first_count);
      first_count++;
      first[first_count++] = ins_irq(FAIL_CODE);
      first[first_count++] = ins_halt();
      aborts++;

      /* X is null from the discard in J + 2 and leaves 3 cycles after its MEASURE */
      run->window[x].result = FORGET_JUMP + 1 + 3 + 1;
      restart_at = FORGET_JUMP + 7;
    } else {
      rule_end(first, &first_count);

      /* X is armed by a program started after the jump and discarded by a stop in J + 20 */
      x = rule_add(run, "X", KIND_ABORTED, RULE_SHORT);
      follow[follow_count++] = ins_measure(BASE_TREF, FORGET_X_T, 0, 1, run->mask, RULE_SHORT);
      follow[follow_count++] = ins_waituntil(RULE_HOLD);
      follow[follow_count++] = ins_halt();
      run->window[x].result = FORGET_JUMP + 20 + 2 + 1;
      restart_at = FORGET_JUMP + 25;
    }
    forget_restart(run, restart, &restart_count, x, restart_at);
    rule_start(run, first, first_count, follow, follow_count, restart, restart_count);

    /* Jump back, and restart once the program has stopped */
    host_write(EQR_START_PC, stopped ? RULE_FOLLOW_PC : RULE_RESTART_PC);
    host_until(FORGET_JUMP);
    rule_jump(run, FORGET_JUMP, run->tref + FORGET_JUMP - RULE_LONG_BACK);
    if (!stopped) {
      host_until(FORGET_JUMP + 3);
      host_expect_state(EQR_STATE_ABORTED, EQR_ABORT_TIMEBASE);
    } else {
      host_until(FORGET_JUMP + 3);
      host_write(EQR_CTRL, EQR_CTRL_START);
      host_write(EQR_START_PC, RULE_RESTART_PC);
      host_until(FORGET_JUMP + 18);
      host_write(EQR_CTRL, EQR_CTRL_STOP);
      host_until(FORGET_JUMP + 22);
      host_expect_state(EQR_STATE_STOPPED, EQR_ABORT_NONE);
    }
    rule_restart(restart_at);
  }
  rule_counters();
}

/* Window W0 of 64 cycles opens in cycle 10 with its last sample in lane 1 of cycle 74, and the timestamp
   jumps forward by 64 in J. In the first runs the program runs across the jump and one MEASURE in J, J + 1
   or J + 2 arms X with its first sample 2 cycles later, inside W0. X is a TIMEBASE null window and leaves 3
   cycles after its MEASURE. The last of them has no W0, so nothing is open when X's first sample comes.
   In the other runs the program is halted at J = 20, its START write completes in J + 1, and a MEASURE in
   J + 4 arms W with its first sample inside W0, on W0's last sample or on the sample after it. W is a
   COLLISION null window in the first two, leaving in F + 1, and opens right behind W0 in the third. V is
   armed after W, clear of both. */
#define OPEN_W0_T 10
#define OPEN_W0_OFFSET 2
#define OPEN_RUNNING_JUMP 30
#define OPEN_HALTED_JUMP 20
#define OPEN_INSIDE 40
#define OPEN_V_CYCLE 110

static void build_null_rule_jump_open(void) {
  rule_setup(0, 0);
  int64_t w0_last = (4 * OPEN_W0_T + OPEN_W0_OFFSET + 4 * RULE_LONG - 1);

  /* MEASUREs from the jump cycle to the discard cycle */
  for (int item = 0; item <= 3; item++) {
    int lag = item < 3 ? item : 0;
    int with_w0 = item < 3;
    int jump = OPEN_RUNNING_JUMP;
    struct rule_run *run = rule_open();
    snprintf(run->line, sizeof run->line, "run %d: MEASURE in J%+d with its first sample in J%+d, %s",
             rule_run_count - 1, lag, lag + 2, with_w0 ? "inside W0 open across the jump" : "nothing open");
    uint64_t first[RULE_WORDS], restart[RULE_WORDS];
    int first_count = 0, restart_count = 0;
    int w0 = -1;
    if (with_w0) {
      w0 = rule_add(run, "W0", KIND_TIMED, RULE_LONG);
      run->window[w0].result = rule_opened_result(OPEN_W0_T, OPEN_W0_OFFSET, RULE_LONG);
      first[first_count++] = ins_measure(BASE_TREF, OPEN_W0_T, OPEN_W0_OFFSET, 0, run->mask, RULE_LONG);
    }
    first[first_count++] = ins_waituntil((uint32_t)(jump - 3));
    for (int filler = 0; filler < lag + 2; filler++) first[first_count++] = ins_set(FILLER_REG, filler);
    int x = rule_add(run, "X", KIND_TIMEBASE, RULE_SHORT);
    run->window[x].result = jump + lag + 3 + 1;
    uint32_t x_time = (uint32_t)(jump + lag + 2 + RULE_SHORT_FORWARD);
    first[first_count++] = ins_measure(BASE_TREF, x_time, 0, 1, run->mask, RULE_SHORT);
    first[first_count] = ins_jump(first_count);
    first_count++;
    aborts++;

    /* Restart in J + 6 and wait on X, then on W0 */
    int restart_at = jump + 6;
    int64_t start = restart_at + 3;
    if (with_w0) {
      restart[restart_count++] = ins_set(0, (int)run->window[w0].shot);
      start++;
    }
    restart[restart_count++] = ins_set(1, (int)run->window[x].shot);
    start++;
    int fail = RULE_RESTART_PC + restart_count + 2 * (with_w0 ? 2 : 1) + 1;
    rule_wait(run, restart, &restart_count, x, 1, fail, &start);
    if (with_w0) rule_wait(run, restart, &restart_count, w0, 0, fail, &start);
    rule_end(restart, &restart_count);

    rule_start(run, first, first_count, 0, 0, restart, restart_count);
    host_write(EQR_START_PC, RULE_RESTART_PC);
    host_until(jump);
    rule_jump(run, jump, run->tref + jump + RULE_SHORT_FORWARD);
    host_until(jump + 3);
    host_expect_state(EQR_STATE_ABORTED, EQR_ABORT_TIMEBASE);
    rule_restart(restart_at);
  }

  /* MEASUREs after the discard cycle of a jump that found the program halted */
  static const char *const places[3] = {"inside W0", "on W0's last sample", "on the sample after W0's last"};
  for (int place = 0; place < 3; place++) {
    int jump = OPEN_HALTED_JUMP;
    struct rule_run *run = rule_open();
    snprintf(run->line, sizeof run->line, "run %d: program halted at the jump, W armed in J + 4 %s",
             rule_run_count - 1, places[place]);
    uint64_t first[RULE_WORDS], restart[RULE_WORDS];
    int first_count = 0, restart_count = 0;
    int w0 = rule_add(run, "W0", KIND_TIMED, RULE_LONG);
    run->window[w0].result = rule_opened_result(OPEN_W0_T, OPEN_W0_OFFSET, RULE_LONG);
    first[first_count++] = ins_measure(BASE_TREF, OPEN_W0_T, OPEN_W0_OFFSET, 0, run->mask, RULE_LONG);
    first[first_count++] = ins_halt();

    /* The restarted program's TREF is the stamp of J + 2 */
    int restart_at = jump + 1;
    int tref = restart_at + 1;
    int64_t sample = place == 0 ? 4 * OPEN_INSIDE : w0_last + (place == 2);
    int w_cycle = (int)(sample >> 2);
    int w_offset = (int)(sample & 3);
    int w = rule_add(run, "W", place < 2 ? KIND_COLLISION : KIND_REAL, RULE_SHORT);
    run->window[w].result =
        place < 2 ? w_cycle + 2 : rule_opened_result(w_cycle, w_offset, RULE_SHORT);
    int v = rule_add(run, "V", KIND_REAL, RULE_SHORT);
    run->window[v].result = rule_opened_result(OPEN_V_CYCLE, 0, RULE_SHORT);
    restart[restart_count++] = ins_measure(BASE_TREF, (uint32_t)(w_cycle - tref), w_offset, 1, run->mask, RULE_SHORT);
    restart[restart_count++] = ins_measure(BASE_TREF, (uint32_t)(OPEN_V_CYCLE - tref), 0, 2, run->mask, RULE_SHORT);
    restart[restart_count++] = ins_set(0, (int)run->window[w0].shot);
    int64_t start = restart_at + 3 + 3;
    int fail = RULE_RESTART_PC + restart_count + 6 + 1;
    rule_wait(run, restart, &restart_count, w, 1, fail, &start);
    rule_wait(run, restart, &restart_count, w0, 0, fail, &start);
    rule_wait(run, restart, &restart_count, v, 2, fail, &start);
    rule_end(restart, &restart_count);

    rule_start(run, first, first_count, 0, 0, restart, restart_count);
    host_write(EQR_START_PC, RULE_RESTART_PC);
    host_until(jump);
    rule_jump(run, jump, run->tref + jump + RULE_SHORT_FORWARD);
    host_write(EQR_CTRL, EQR_CTRL_START);
    rule_close();
  }
  rule_counters();
}

/* Window B is judged COLLISION at its MEASURE against window A armed ahead of it, whose first sample is
   later. The cable delay is 2 samples, so A's readout at 1000 puts its first sample in lane 2 of cycle
   1000. B starts in cycle 500, or in lane 3 of cycle 999, so that its F + 1 comes while A is queued. It
   leaves in the cycle after A leaves. In the third run B starts in lane 1 of cycle 1000, so the two leave
   together when A opens. C opens after A. */
#define HEAD_SAMPLES 2
#define HEAD_A_T 1000
#define HEAD_C_T 1100

struct head_case {
  int b_t;
  int b_offset;
};

static const struct head_case head_cases[3] = {{500, 0}, {999, 1}, {999, 3}};

static void build_null_rule_collision_head(void) {
  rule_setup(0, HEAD_SAMPLES);
  for (int item = 0; item < 3; item++) {
    const struct head_case *entry = &head_cases[item];
    int64_t a_first = rule_first_sample(HEAD_A_T, 0);
    int64_t b_first = rule_first_sample(entry->b_t, entry->b_offset);
    struct rule_run *run = rule_open();
    snprintf(run->line, sizeof run->line, "run %d: B starts in lane %d of cycle %d behind A in lane %d of cycle %d",
             rule_run_count - 1, (int)(b_first & 3), (int)(b_first >> 2), (int)(a_first & 3), (int)(a_first >> 2));
    uint64_t first[RULE_WORDS];
    int first_count = 0;
    int a = rule_add(run, "A", KIND_REAL, RULE_SHORT);
    int b = rule_add(run, "B", KIND_COLLISION, RULE_SHORT);
    int c = rule_add(run, "C", KIND_REAL, RULE_SHORT);
    run->window[a].result = rule_opened_result(HEAD_A_T, 0, RULE_SHORT);
    int together = b_first >> 2 == a_first >> 2;
    run->window[b].result = (a_first >> 2) + 1 + (together ? 0 : 1) + 1;
    run->window[c].result = rule_opened_result(HEAD_C_T, 0, RULE_SHORT);
    first[first_count++] = ins_measure(BASE_TREF, HEAD_A_T, 0, 0, run->mask, RULE_SHORT);
    first[first_count++] = ins_measure(BASE_TREF, (uint32_t)entry->b_t, entry->b_offset, 1, run->mask, RULE_SHORT);
    first[first_count++] = ins_measure(BASE_TREF, HEAD_C_T, 0, 2, run->mask, RULE_SHORT);
    int64_t start = 2 + 3;
    int fail = first_count + 6 + 1;
    rule_wait(run, first, &first_count, b, 1, fail, &start);
    rule_wait(run, first, &first_count, a, 0, fail, &start);
    rule_wait(run, first, &first_count, c, 2, fail, &start);
    rule_end(first, &first_count);
    rule_start(run, first, first_count, 0, 0, 0, 0);
    rule_close();
  }
  rule_counters();
}

/* A host stop takes effect in S, from J - 3 to J + 1 around a backward jump in J, with four windows queued.
   Some runs arm the last windows in S or in J and J + 1. The stop's discard makes a window null in S + 2
   and the jump's in J + 2, and a window keeps the cause it gets first, so the windows are ABORTED when S is
   before J and TIMEBASE otherwise. The stop aborts nothing, and the jump finds the program stopped. The
   runs with a MEASURE in S = J - 1 form a scenario of their own. */
#define STOP_JUMP 40
#define STOP_FIRST_T 400
#define STOP_STRIDE_T 40

struct stop_case {
  int lag;
  int before;
  int from;
};

/* Stop cycle, windows armed early, and the cycle of the first later MEASURE, all relative to J */
static const struct stop_case stop_cases[] = {{-1, 4, 0}, {0, 4, 0},   {1, 4, 0},  {0, 3, 0},
                                              {1, 2, 0},  {-2, 3, -2}, {-3, 3, -3}};
static const struct stop_case stop_arm_cases[] = {{-1, 3, -1}, {-1, 2, -2}};

static void stop_jump_runs(const struct stop_case *cases, int count) {
  rule_setup(0, 0);
  for (int item = 0; item < count; item++) {
    const struct stop_case *entry = &cases[item];
    int jump = STOP_JUMP;
    int stop = jump + entry->lag;
    struct rule_run *run = rule_open();
    snprintf(run->line, sizeof run->line, "run %d: host stop in J%+d, %d windows armed early, %d from J%+d",
             rule_run_count - 1, entry->lag, entry->before, 4 - entry->before, entry->from);
    uint64_t first[RULE_WORDS], restart[RULE_WORDS];
    int first_count = 0, restart_count = 0;
    int kind = entry->lag < 0 ? KIND_ABORTED : KIND_TIMEBASE;
    int64_t null_at = entry->lag < 0 ? stop + 2 : jump + 2;
    int64_t previous = -1000;
    for (int index = 0; index < 4; index++) {
      int late = index >= entry->before;
      int arm = late ? jump + entry->from + index - entry->before : 2 + index;
      if (late && index == entry->before) first[first_count++] = ins_waituntil((uint32_t)(arm - 1));
      static const char *const roles[4] = {"first", "second", "third", "fourth"};
      int window = rule_add(run, roles[index], kind, RULE_SHORT);
      first[first_count++] =
          ins_measure(BASE_TREF, (uint32_t)(STOP_FIRST_T + STOP_STRIDE_T * index), 0, index, run->mask, RULE_SHORT);

      /* Null from its cause, then out at the head one per cycle, 3 cycles after its MEASURE at the earliest */
      int64_t leave = null_at;
      if (leave < arm + 3) leave = arm + 3;
      if (leave < previous + 1) leave = previous + 1;
      previous = leave;
      run->window[window].result = leave + 1;
    }
    first[first_count] = ins_jump(first_count);
    first_count++;

    int restart_at = jump + 9;
    for (int index = 0; index < 4; index++) restart[restart_count++] = ins_set(index, (int)run->window[index].shot);
    int64_t start = restart_at + 3 + 4;
    int fail = RULE_RESTART_PC + restart_count + 8 + 1;
    for (int index = 0; index < 4; index++) rule_wait(run, restart, &restart_count, index, index, fail, &start);
    rule_end(restart, &restart_count);

    rule_start(run, first, first_count, 0, 0, restart, restart_count);
    host_write(EQR_START_PC, RULE_RESTART_PC);
    host_until(stop - 2);
    rule_jump(run, jump, run->tref + jump - RULE_FAR_BACK);
    host_write(EQR_CTRL, EQR_CTRL_STOP);
    host_until(jump + 4);
    host_expect_state(EQR_STATE_STOPPED, EQR_ABORT_NONE);
    rule_restart(restart_at);
  }
  rule_counters();
}

static void build_null_rule_stop_jump(void) {
  stop_jump_runs(stop_cases, (int)(sizeof stop_cases / sizeof stop_cases[0]));
}

static void build_null_rule_stop_arm_jump(void) {
  stop_jump_runs(stop_arm_cases, (int)(sizeof stop_arm_cases / sizeof stop_arm_cases[0]));
}

/* A host stop in cycle 20 discards the trigger of a window C judged COLLISION at its MEASURE. The cable
   delay of 150 cycles keeps H, whose trigger has left, queued at the head up to cycle 161, so the windows
   behind it leave one per cycle from 162 and a WAIT started early sees their null results arrive. C keeps
   COLLISION and leaves with the discarded window A, in the first cycle in which it is at the head. C is
   inside A in the first two runs, which wait on C or on A first, and inside H in the third. */
#define CAUSE_DELAY 150
#define CAUSE_STOP 20
#define CAUSE_H_T 10
#define CAUSE_A_T 50
#define CAUSE_C_INSIDE_A_T 60
#define CAUSE_C_INSIDE_H_T 30

/* Arm a window behind H. The windows behind H leave one per cycle after it, in the order of their MEASUREs. */
static int cause_add(struct rule_run *run, uint64_t *words, int *count, const char *role, int kind, int t,
                     int length, int64_t head_left) {
  int index = rule_add(run, role, kind, length);
  words[(*count)++] = ins_measure(BASE_TREF, (uint32_t)t, 0, index, run->mask, length);
  run->window[index].result = head_left + index + 1;
  return index;
}

static void build_null_rule_stop_collision(void) {
  rule_setup(CAUSE_DELAY, 0);
  for (int item = 0; item < 3; item++) {
    int inside_h = item == 2;
    struct rule_run *run = rule_open();
    snprintf(run->line, sizeof run->line,
             "run %d: host stop discards C, a COLLISION window inside %s, WAIT on %s first", rule_run_count - 1,
             inside_h ? "H" : "A", item == 1 ? "A" : "C");
    uint64_t first[RULE_WORDS], restart[RULE_WORDS];
    int first_count = 0, restart_count = 0;
    int h = rule_add(run, "H", KIND_REAL, RULE_SHORT);
    run->window[h].result = rule_opened_result(CAUSE_H_T, 0, RULE_SHORT);
    first[first_count++] = ins_measure(BASE_TREF, CAUSE_H_T, 0, 0, run->mask, RULE_SHORT);
    int64_t head_left = CAUSE_H_T + CAUSE_DELAY + 1;
    int a, c;
    if (inside_h) {
      c = cause_add(run, first, &first_count, "C", KIND_COLLISION, CAUSE_C_INSIDE_H_T, RULE_SHORT, head_left);
      a = cause_add(run, first, &first_count, "A", KIND_ABORTED, CAUSE_A_T, RULE_LONG, head_left);
    } else {
      a = cause_add(run, first, &first_count, "A", KIND_ABORTED, CAUSE_A_T, RULE_LONG, head_left);
      c = cause_add(run, first, &first_count, "C", KIND_COLLISION, CAUSE_C_INSIDE_A_T, RULE_SHORT, head_left);
    }
    first[first_count++] = ins_waituntil(RULE_HOLD);
    first[first_count++] = ins_halt();

    int restart_at = CAUSE_STOP + 3;
    for (int index = 0; index < 3; index++) restart[restart_count++] = ins_set(index, (int)run->window[index].shot);
    int64_t start = restart_at + 3 + 3;
    int fail = RULE_RESTART_PC + restart_count + 6 + 1;
    int first_wait = item == 1 ? a : c;
    int second_wait = item == 1 ? c : a;
    rule_wait(run, restart, &restart_count, first_wait, first_wait, fail, &start);
    rule_wait(run, restart, &restart_count, second_wait, second_wait, fail, &start);
    rule_wait(run, restart, &restart_count, h, h, fail, &start);
    rule_end(restart, &restart_count);

    rule_start(run, first, first_count, 0, 0, restart, restart_count);
    host_write(EQR_START_PC, RULE_RESTART_PC);
    host_until(CAUSE_STOP - 2);
    host_write(EQR_CTRL, EQR_CTRL_STOP);
    rule_restart(restart_at);
  }
  rule_counters();
}

const struct scenario eqr_flush_scenarios[] = {
    {"window_flush_open", build_window_flush_open, finish_flush},
    {"window_flush_close", build_window_flush_close, finish_flush},
    {"window_flush_arm", build_window_flush_arm, finish_flush},
    {"window_flush_jump", build_window_flush_jump, finish_flush},
    {"window_flush_collision", build_window_flush_collision, finish_flush},
    {"window_flush_jump_stall", build_window_flush_jump_stall, finish_flush},
    {"window_flush_discard", build_window_flush_discard, finish_flush},
#if EQR_NUM_TONES >= 2
    {"window_flush_armed", build_window_flush_armed, finish_window_flush_armed},
#endif
    {"collision_flush_next", build_collision_flush_next, finish_collision_flush_next},
    {"collision_at_jump", build_collision_at_jump, finish_collision_at_jump},
    {"collision_flush_same", build_collision_flush_same, finish_collision_flush_same},
    {"collision_discard_late", build_collision_discard_late, finish_collision_discard},
    {"collision_discard_program", build_collision_discard_program, finish_collision_discard},
    {"collision_discard_stop", build_collision_discard_stop, finish_collision_discard},
    {"collision_discard_order", build_collision_discard_order, finish_collision_discard_order},
    {"jump_inside_open", build_jump_inside_open, finish_flush},
    {"jump_arm_inside_open", build_jump_arm_inside_open, finish_jump_arm_inside_open},
    {"jump_queued_inside_open", build_jump_queued_inside_open, finish_jump_queued_inside_open},
    {"null_rule_jump_forget", build_null_rule_jump_forget, finish_null_rules},
    {"null_rule_jump_open", build_null_rule_jump_open, finish_null_rules},
    {"null_rule_collision_head", build_null_rule_collision_head, finish_null_rules},
    {"null_rule_stop_jump", build_null_rule_stop_jump, finish_null_rules},
    {"null_rule_stop_arm_jump", build_null_rule_stop_arm_jump, finish_null_rules},
    {"null_rule_stop_collision", build_null_rule_stop_collision, finish_null_rules},
};

const int eqr_flush_scenario_count = (int)(sizeof eqr_flush_scenarios / sizeof eqr_flush_scenarios[0]);
