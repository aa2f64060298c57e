/* Eder-QRS model sequencer */
#include <stdio.h>
#include <string.h>

#include "eqr_model.h"

/* Instruction fields */
#define OP(x) BITS_OF(x, 63, 59)
#define F_BASE(x) BITS_OF(x, 57, 56)
#define F_CHANNEL(x) BITS_OF(x, 55, 52)
#define F_WAVEFORM(x) BITS_OF(x, 51, 44)
#define F_OFFSET(x) BITS_OF(x, 43, 42)
#define F_REG(x) BITS_OF(x, 41, 39)
#define F_CAPTURE(x) BITS_OF(x, 38, 38)
#define F_TONES(x) BITS_OF(x, 37, 30)
#define F_LENGTH(x) BITS_OF(x, 29, 20)
#define F_T(x) BITS_OF(x, 19, 0)
#define F_TARGET(x) BITS_OF(x, 9, 0)
#define F_IMM(x) BITS_OF(x, 15, 0)
#define F_CODE(x) BITS_OF(x, 7, 0)
#define F_PEER_MODE(x) BITS_OF(x, 58, 58)
#define F_EARLIEST(x) BITS_OF(x, 57, 46)
#define F_PEER(x) BITS_OF(x, 44, 42)
#define F_TIMEOUT_TARGET(x) BITS_OF(x, 29, 20)
#define F_VALUE(x) BITS_OF(x, 55, 48)
#define F_MASK(x) BITS_OF(x, 47, 40)
#define F_PARITY(x) BITS_OF(x, 39, 39)
#define F_LEAK(x) BITS_OF(x, 38, 38)
#define F_LIMIT(x) BITS_OF(x, 37, 34)
#define F_COUNTER(x) BITS_OF(x, 33, 32)
#define F_POLICY(x) BITS_OF(x, 31, 30)
#define F_REPEAT_TARGET(x) BITS_OF(x, 29, 20)
#define F_POLICY_TARGET(x) BITS_OF(x, 19, 10)
#define F_TAKEN_TARGET(x) BITS_OF(x, 9, 0)

enum { OP_HALT, OP_TRIG, OP_MEASURE, OP_WAIT, OP_BRANCH, OP_SEND, OP_SETREF, OP_WAITUNTIL,
       OP_JUMP, OP_LOOP, OP_SET, OP_IRQ };

#define NEXT_PC(pc) (((pc) + 1) % PROG_DEPTH)

void eqr_seq_reset(void) {
  eqr_m.seq_state = SEQ_HALTED;
  eqr_m.cause = CAUSE_NONE;
  eqr_m.pc = 0;
  eqr_m.abort_pc = 0;
  eqr_m.exec_tick = 0;
  eqr_m.wait_started = 0;
  eqr_m.wait_hold_until = -1;
  eqr_m.watch_peer = -1;
  eqr_m.stop_tick = -1;
  eqr_m.halt_tick = -1;
  eqr_m.tref_load_tick = -1;
  eqr_m.run_tick = 0;
  memset(eqr_m.reg, 0, sizeof(eqr_m.reg));
  memset(eqr_m.rep, 0, sizeof(eqr_m.rep));
  eqr_m.tref = eqr_m.rtime = 0;
  eqr_m.bits = eqr_m.leak = 0;
  eqr_m.flagacc = 0;
  memset(eqr_m.last_state, 0, sizeof(eqr_m.last_state));
  memset(eqr_m.last_flagged, 0, sizeof(eqr_m.last_flagged));
  eqr_m.next_shot = 0;
  eqr_m.last_measure_tick = -100;
  eqr_m.last_irq_tick = -100;
  memset(eqr_m.slots, 0, sizeof(eqr_m.slots));
  eqr_m.trig_count = 0;
  eqr_m.trig_out_count = 0;
}

/* Trigger queue and output list */
static int time_taken(int64_t time) {
  for (int i = 0; i < eqr_m.trig_count; i++)
    if (eqr_m.trig_queue[i].time == time) return 1;
  return 0;
}

static void schedule(int64_t time, int channel, int waveform, int offset, int window) {
  struct trigger entry = {time, channel, waveform, offset, window, 0};
  eqr_m.trig_queue[eqr_m.trig_count++] = entry;
  if (eqr_m.trig_out_count < TRIG_OUT_LIST)
    eqr_m.trig_out[eqr_m.trig_out_count++] = entry;
  else
    fprintf(stderr, "model: trigger output list overflow\n");
}

static void remove_out(int64_t time) {
  for (int i = 0; i < eqr_m.trig_out_count; i++) {
    if (eqr_m.trig_out[i].time != time) continue;
    memmove(&eqr_m.trig_out[i], &eqr_m.trig_out[i + 1],
            sizeof(struct trigger) * (size_t)(eqr_m.trig_out_count - i - 1));
    eqr_m.trig_out_count--;
    return;
  }
}

/* Drop queued triggers from first_time on, with their windows */
static void discard_triggers(int64_t first_time, int all) {
  int kept = 0;
  for (int i = 0; i < eqr_m.trig_count; i++) {
    struct trigger *entry = &eqr_m.trig_queue[i];
    if (!all && entry->time < first_time) {
      eqr_m.trig_queue[kept++] = *entry;
      continue;
    }
    if (!entry->stranded) remove_out(entry->time);
    if (entry->window >= 0) eqr_window_discard(entry->window, FLAG_ABORTED);
  }
  eqr_m.trig_count = kept;
}

void eqr_trig_issue(void) {
  int kept = 0;
  for (int i = 0; i < eqr_m.trig_count; i++) {
    struct trigger *entry = &eqr_m.trig_queue[i];
    if (entry->time > eqr_m.ts || entry->stranded) eqr_m.trig_queue[kept++] = *entry;
  }
  eqr_m.trig_count = kept;
}

/* Abort, stop and start */
static void abort_at(int cause, unsigned pc) {
  eqr_m.seq_state = SEQ_ABORTED;
  eqr_m.cause = cause;
  eqr_m.abort_pc = pc;
  eqr_m.wait_started = 0;
  eqr_m.watch_peer = -1;
  eqr_event(eqr_m.tick, -1, 0, IRQ_ABORT);
  eqr_event(eqr_m.tick + 1, ERR_ABORTED, 1, IRQ_ERROR);
  if (cause == CAUSE_LATE) eqr_event(eqr_m.tick + 1, ERR_LATE, 1, IRQ_ERROR);
  if (cause == CAUSE_ORDER) eqr_event(eqr_m.tick + 1, ERR_ORDER, 1, IRQ_ERROR);
  discard_triggers(eqr_m.ts + 1, 0);
}

static void abort_program(int cause) { abort_at(cause, eqr_m.pc); }

/* A WAIT holds the execute stage until its successor enters it */
static unsigned stage_pc(void) {
  if (eqr_m.tick < eqr_m.exec_tick && eqr_m.tick < eqr_m.wait_hold_until) return eqr_m.wait_hold_pc;
  return eqr_m.pc;
}

static void hold_wait(unsigned wait_pc, int64_t successor_tick) {
  eqr_m.wait_hold_pc = wait_pc;
  eqr_m.wait_hold_until = successor_tick;
}

void eqr_seq_start(int64_t tick) {
  if (eqr_m.seq_state == SEQ_RUNNING) return;

  /* STATUS shows the run from the cycle after the write */
  eqr_m.prestart_status = eqr_status_fields();
  eqr_m.prestart_certain = eqr_status_known();
  eqr_m.start_effect_tick = tick + 1;
  eqr_m.first_exec_tick = tick + 3;
  eqr_m.seq_state = SEQ_RUNNING;
  eqr_m.cause = CAUSE_NONE;
  eqr_m.pc = eqr_m.start_pc & (PROG_DEPTH - 1);
  eqr_m.exec_tick = tick + 3;
  eqr_m.tref_load_tick = tick + 1;
  eqr_m.run_tick = tick + 2;
  eqr_m.wait_started = 0;
  eqr_m.wait_hold_until = -1;
  eqr_m.watch_peer = -1;
  eqr_m.stop_tick = -1;
  memset(eqr_m.reg, 0, sizeof(eqr_m.reg));
  memset(eqr_m.rep, 0, sizeof(eqr_m.rep));
  eqr_m.bits = eqr_m.leak = 0;
  eqr_m.flagacc = 0;
  memset(eqr_m.last_state, 0, sizeof(eqr_m.last_state));
  memset(eqr_m.last_flagged, 0, sizeof(eqr_m.last_flagged));
  eqr_m.tref = eqr_m.rtime = eqr_m.ts;
}

void eqr_seq_stop(int64_t tick) {
  if (eqr_m.seq_state != SEQ_RUNNING) return;
  eqr_m.stop_tick = tick + 1;
}

/* Result slots */
void eqr_seq_slot_write(int tone, uint16_t shot, int state, unsigned flags, int uncertain) {
  struct slot *s = &eqr_m.slots[tone][shot % SLOTS];
  if (s->id != shot) return;
  s->valid = 1;
  s->state = state;
  s->flags = flags;
  s->uncertain = uncertain;
}

static int64_t trig_time(uint64_t inst) {
  int64_t base = (F_BASE(inst) == 1) ? eqr_m.rtime : eqr_m.tref;
  return (int64_t)(((uint64_t)base + F_T(inst)) & TS_MASK);
}

static int tone_count(unsigned tones) {
  int count = 0;
  for (int t = 0; t < 8; t++) count += (tones >> t) & 1;
  return count;
}

static void advance(unsigned next_pc, int64_t next_tick) {
  eqr_m.pc = next_pc;
  eqr_m.exec_tick = next_tick;
}

/* Outcome of a trigger request: 0 stall, 1 scheduled, -1 aborted */
static int request_trigger(uint64_t inst, int extra_stall) {
  int64_t time = trig_time(inst);
  int64_t now = eqr_m.ts;
  if (eqr_m.trig_count >= TRIG_QUEUE_DEPTH || extra_stall) {
    if (time < now + 2) {
      abort_program(CAUSE_LATE);
      return -1;
    }
    return 0;
  }
  if (time < now + 2) {
    abort_program(CAUSE_LATE);
    return -1;
  }
  if (time_taken(time)) {
    abort_program(CAUSE_ORDER);
    return -1;
  }
  return 1;
}

static int measure_valid(uint64_t inst) {
  unsigned tones = F_TONES(inst);
  unsigned length = F_LENGTH(inst);
  return tones != 0 && (tones >> NUM_TONES) == 0 && length >= 32 && length <= MAX_WINDOW;
}

static void measure_arm(uint64_t inst) {
  unsigned tones = F_TONES(inst);
  uint16_t shot = eqr_m.next_shot;
  int64_t time = trig_time(inst);

  eqr_m.reg[F_REG(inst)] = shot;
  eqr_m.next_shot = (uint16_t)(shot + 1);
  eqr_m.last_measure_tick = eqr_m.tick;
  eqr_m.record_credits_used += tone_count(tones);
  /* Every tone's slot takes the id; a tone the shot does not measure is settled as NONE, flagged */
  for (int t = 0; t < NUM_TONES; t++) {
    struct slot *s = &eqr_m.slots[t][shot % SLOTS];
    s->id = shot;
    s->valid = !((tones >> t) & 1);
    s->state = STATE_NONE;
    s->flags = FLAG_LOST;
    s->uncertain = 0;
  }

  int window = eqr_window_arm(time, (int)F_OFFSET(inst), (int)F_LENGTH(inst), tones,
                              (int)F_CAPTURE(inst), shot);
  schedule(time, (int)F_CHANNEL(inst), (int)F_WAVEFORM(inst), (int)F_OFFSET(inst), window);
}

static void do_measure(uint64_t inst) {
  if (!measure_valid(inst)) {
    abort_program(CAUSE_PROGRAM);
    return;
  }
  int needed = tone_count(F_TONES(inst));
  int stall = eqr_windows_queued() >= WINDOW_QUEUE_DEPTH ||
              RECORD_CREDITS - eqr_m.record_credits_used < needed ||
              eqr_shots_armed() >= ARMED_SHOTS_MAX;
  int outcome = request_trigger(inst, stall);
  if (outcome == 0) {
    eqr_m.measure_stalls++;
    eqr_m.exec_tick = eqr_m.tick + 1;
    return;
  }
  if (outcome < 0) return;
  measure_arm(inst);
  advance(NEXT_PC(eqr_m.pc), eqr_m.tick + 1);
}

/* BRANCH; after_wait gives the tick the WAIT started, or -1 */
static void do_branch(uint64_t inst, int64_t wait_start) {
  unsigned counter = F_COUNTER(inst);
  unsigned next = NEXT_PC(eqr_m.pc);
  int aborted = 0;

  if (eqr_m.flagacc) {
    unsigned policy = F_POLICY(inst);
    int repeat = (policy == 2 || policy == 3) && eqr_m.rep[counter] < F_LIMIT(inst);
    if (repeat) {
      eqr_m.rep[counter] = (eqr_m.rep[counter] + 1) & 15;
      next = F_REPEAT_TARGET(inst);
    } else {
      eqr_m.rep[counter] = 0;
      if (policy == 0 || policy == 2)
        next = F_POLICY_TARGET(inst);
      else
        aborted = 1;
    }
  } else {
    unsigned source = F_LEAK(inst) ? eqr_m.leak : eqr_m.bits;
    unsigned masked = source & F_MASK(inst);
    int taken;
    if (F_PARITY(inst))
      taken = (__builtin_popcount(masked) & 1) == (int)(F_VALUE(inst) & 1);
    else
      taken = masked == (F_VALUE(inst) & F_MASK(inst));
    eqr_m.rep[counter] = 0;
    if (taken) next = F_TAKEN_TARGET(inst);
  }

  eqr_m.bits = eqr_m.leak = 0;
  eqr_m.flagacc = 0;
  if (aborted) {
    abort_program(CAUSE_FLAGGED);
    return;
  }

  int64_t next_tick;
  if (wait_start >= 0) {
    next_tick = eqr_m.tick + 1;
    if (next_tick < wait_start + 5) next_tick = wait_start + 5;
  } else {
    next_tick = eqr_m.tick + (next != NEXT_PC(eqr_m.pc) ? 2 : 1);
  }
  advance(next, next_tick);
}

/* Set RTIME no earlier than the cycle 4 cycles after the WAIT started */
static void set_rtime(void) {
  int64_t ahead = eqr_m.wait_start_tick + 4 - eqr_m.tick;
  if (ahead < 0) ahead = 0;
  eqr_m.rtime = (int64_t)(((uint64_t)eqr_m.ts + (uint64_t)ahead) & TS_MASK);
}

/* WAIT on tones: 1 when complete */
static int wait_tones(uint64_t inst) {
  unsigned tones = F_TONES(inst);
  uint16_t shot = eqr_m.reg[F_REG(inst)];
  unsigned bits = 0, leak = 0;
  int flagged = 0, uncertain = 0;

  for (int t = 0; t < NUM_TONES; t++) {
    if (!((tones >> t) & 1)) continue;
    struct slot *s = &eqr_m.slots[t][shot % SLOTS];
    if (s->id == shot && !s->valid) return 0;
  }

  for (int t = 0; t < NUM_TONES; t++) {
    if (!((tones >> t) & 1)) continue;
    struct slot *s = &eqr_m.slots[t][shot % SLOTS];
    int state, tone_flagged;
    if (s->id != shot) {
      state = STATE_NONE;
      tone_flagged = 1;
    } else {
      state = s->state;
      tone_flagged = (s->flags & FLAG_ERRORS) != 0;
      uncertain |= s->uncertain;
    }
    if (state == STATE_1) bits |= 1u << t;
    if (state == STATE_LEAK) leak |= 1u << t;
    flagged |= tone_flagged;
    eqr_m.last_state[t] = state;
    eqr_m.last_flagged[t] = tone_flagged;
  }

  if (uncertain) eqr_m.uncertain_branches++;
  eqr_m.bits = bits;
  eqr_m.leak = leak;
  eqr_m.flagacc |= flagged;
  set_rtime();
  return 1;
}

/* WAIT on a peer: looks at one frame per cycle */
static int wait_peer(uint64_t inst) {
  int peer = (int)F_PEER(inst);
  struct rx_port *port = eqr_link_port(peer);
  if (port->count == 0 || port->queue[0].visible_tick > eqr_m.tick) return 0;

  struct rx_entry *head = &port->queue[0];
  int64_t earliest = (int64_t)(((uint64_t)eqr_m.tref + F_EARLIEST(inst)) & TS_MASK);
  int expected = eqr_m.reg[F_REG(inst)] & 15;
  int ahead = (head->seq - expected) & 15;

  if (head->arrival < earliest || ahead >= 9) {
    eqr_link_pop(peer);
    return 0;
  }

  eqr_m.bits = head->state == STATE_1 ? 1 : 0;
  eqr_m.leak = head->state == STATE_LEAK ? 1 : 0;
  eqr_m.flagacc |= head->flagged || head->marks || ahead != 0;
  set_rtime();
  eqr_link_pop(peer);
  return 1;
}

static int peer_usable(int peer) { return peer < NUM_PEERS && ((eqr_m.peer_enable >> peer) & 1); }

/* Keep checking the peer's enable after the WAIT until its successor executes */
static void watch_peer(uint64_t inst, unsigned wait_pc, const unsigned *rep) {
  if (!F_PEER_MODE(inst) || eqr_m.seq_state != SEQ_RUNNING || eqr_m.exec_tick <= eqr_m.tick + 1) return;
  eqr_m.watch_peer = (int)F_PEER(inst);
  eqr_m.watch_pc = wait_pc;
  eqr_m.watch_until = eqr_m.exec_tick;
  memcpy(eqr_m.watch_rep, rep, sizeof(eqr_m.watch_rep));
}

static void do_wait(uint64_t inst) {
  int bad;
  if (F_PEER_MODE(inst))
    bad = !peer_usable((int)F_PEER(inst));
  else
    bad = !eqr_m.wait_started && (F_TONES(inst) >> NUM_TONES) != 0;
  if (bad) {
    abort_program(CAUSE_PROGRAM);
    return;
  }
  if (!eqr_m.wait_started) {
    eqr_m.wait_started = 1;
    eqr_m.wait_start_tick = eqr_m.tick;
  }

  int complete = F_PEER_MODE(inst) ? wait_peer(inst) : wait_tones(inst);
  int64_t start = eqr_m.wait_start_tick;
  unsigned wait_pc = eqr_m.pc;

  if (complete) {
    eqr_m.wait_started = 0;
    unsigned next = NEXT_PC(wait_pc);

    /* The word after the WAIT is decoded from a register only from the WAIT's second cycle on, so a
       WAIT that completes at once leaves its BRANCH to run as an ordinary instruction */
    if (OP(eqr_m.prog[next]) == OP_BRANCH && eqr_m.tick > start) {
      unsigned rep[4];
      memcpy(rep, eqr_m.rep, sizeof(rep));
      eqr_m.watch_bits = eqr_m.bits;
      eqr_m.watch_leak = eqr_m.leak;
      eqr_m.watch_flagacc = eqr_m.flagacc;
      eqr_m.pc = next;
      do_branch(eqr_m.prog[next], start);
      if (eqr_m.seq_state == SEQ_RUNNING) hold_wait(wait_pc, eqr_m.exec_tick);
      watch_peer(inst, wait_pc, rep);
    } else {
      advance(next, eqr_m.tick + 1);
    }
    return;
  }

  if (eqr_m.tick >= start + (int64_t)F_T(inst)) {
    eqr_m.wait_started = 0;
    eqr_m.timeouts++;

    /* Clear the bits and flag the path, so that a BRANCH there takes its policy; LAST is kept */
    eqr_m.bits = eqr_m.leak = 0;
    eqr_m.flagacc = 1;
    eqr_m.rtime = (int64_t)(((uint64_t)eqr_m.ts + 1) & TS_MASK);

    /* The peer's enable was checked in this cycle already, and the span ends at the timeout */
    advance(F_TIMEOUT_TARGET(inst), start + (int64_t)F_T(inst) + 2);
    return;
  }
  eqr_m.exec_tick = eqr_m.tick + 1;
}

static void execute(void) {
  unsigned pc = eqr_m.pc;
  uint64_t inst = eqr_m.prog[pc];
  int64_t now = eqr_m.ts;
  unsigned reg = F_REG(inst);

  if (!eqr_m.prog_known[pc]) fprintf(stderr, "model: program entry %u executed unwritten\n", pc);

  switch (OP(inst)) {
    case OP_HALT:
      eqr_m.seq_state = SEQ_HALTED;
      eqr_m.halt_tick = eqr_m.tick;
      break;

    case OP_TRIG: {
      int outcome = request_trigger(inst, 0);
      if (outcome == 0) {
        eqr_m.exec_tick = eqr_m.tick + 1;
      } else if (outcome > 0) {
        schedule(trig_time(inst), (int)F_CHANNEL(inst), (int)F_WAVEFORM(inst), (int)F_OFFSET(inst),
                 -1);
        advance(NEXT_PC(pc), eqr_m.tick + 1);
      }
      break;
    }

    case OP_MEASURE:
      do_measure(inst);
      break;

    case OP_WAIT:
      do_wait(inst);
      break;

    case OP_BRANCH:
      do_branch(inst, -1);
      break;

    case OP_SEND: {
      int state, flagged;
      if (BITS_OF(inst, 8, 8)) {
        state = (int)BITS_OF(inst, 5, 4);
        flagged = (int)BITS_OF(inst, 6, 6);
      } else {
        int tone = (int)BITS_OF(inst, 2, 0);
        if (tone >= NUM_TONES) {
          abort_program(CAUSE_PROGRAM);
          break;
        }
        state = eqr_m.last_state[tone];
        flagged = eqr_m.last_flagged[tone];
      }
      eqr_link_send(state, flagged);
      advance(NEXT_PC(pc), eqr_m.tick + 1);
      break;
    }

    case OP_SETREF: {
      unsigned base = F_BASE(inst);
      int64_t origin = base == 0 ? eqr_m.tref : base == 1 ? eqr_m.rtime : now;
      eqr_m.tref = (int64_t)(((uint64_t)origin + F_T(inst)) & TS_MASK);
      advance(NEXT_PC(pc), eqr_m.tick + 1);
      break;
    }

    case OP_WAITUNTIL:
      if (now >= (int64_t)(((uint64_t)eqr_m.tref + F_T(inst)) & TS_MASK))
        advance(NEXT_PC(pc), eqr_m.tick + 1);
      else
        eqr_m.exec_tick = eqr_m.tick + 1;
      break;

    case OP_JUMP:
      advance(F_TARGET(inst), eqr_m.tick + 2);
      break;

    case OP_LOOP:
      eqr_m.reg[reg] = (uint16_t)(eqr_m.reg[reg] - 1);
      if (eqr_m.reg[reg] != 0)
        advance(F_TARGET(inst), eqr_m.tick + 2);
      else
        advance(NEXT_PC(pc), eqr_m.tick + 1);
      break;

    case OP_SET:
      eqr_m.reg[reg] = (uint16_t)F_IMM(inst);
      advance(NEXT_PC(pc), eqr_m.tick + 1);
      break;

    case OP_IRQ:
      eqr_m.irq_code = F_CODE(inst);
      eqr_m.last_irq_tick = eqr_m.tick;
      eqr_event(eqr_m.tick, -1, 0, IRQ_SOFT);
      advance(NEXT_PC(pc), eqr_m.tick + 1);
      break;

    default:
      abort_program(CAUSE_PROGRAM);
      break;
  }
}

/* Jump discard and abort, after the instruction of this cycle */
static void timebase_abort(unsigned pc) {
  eqr_windows_timebase(0);
  discard_triggers(0, 1);

  /* In the cycle after the START write the program is not running yet, so it starts as usual. A HALT
     in this cycle loses to the abort, which records the HALT's address */
  int halting = eqr_m.seq_state == SEQ_HALTED && eqr_m.halt_tick == eqr_m.tick;
  if ((eqr_m.seq_state == SEQ_RUNNING || halting) && eqr_m.tick >= eqr_m.run_tick) {
    eqr_m.halt_tick = -1;
    abort_at(CAUSE_TIMEBASE, pc);
  }
}

void eqr_seq_cycle(void) {
  if (eqr_m.tick == eqr_m.tref_load_tick) {
    eqr_m.tref = eqr_m.rtime = eqr_m.ts;
    eqr_m.tref_load_tick = -1;
  }

  /* A peer disabled after its WAIT ended but before the successor executes still aborts the WAIT, and the
     pending BRANCH leaves no trace */
  if (eqr_m.watch_peer >= 0 && (eqr_m.seq_state != SEQ_RUNNING || eqr_m.tick >= eqr_m.watch_until))
    eqr_m.watch_peer = -1;
  if (eqr_m.watch_peer >= 0 && !peer_usable(eqr_m.watch_peer)) {
    eqr_m.bits = eqr_m.watch_bits;
    eqr_m.leak = eqr_m.watch_leak;
    eqr_m.flagacc = eqr_m.watch_flagacc;
    memcpy(eqr_m.rep, eqr_m.watch_rep, sizeof(eqr_m.rep));
    abort_at(CAUSE_PROGRAM, eqr_m.watch_pc);
  }

  unsigned pc = stage_pc();

  /* STATUS PC while running, known before the first instruction and on a WAITUNTIL */
  eqr_m.status_pc = pc;
  eqr_m.status_pc_certain =
      eqr_m.tick < eqr_m.first_exec_tick ||
      (eqr_m.tick >= eqr_m.exec_tick && pc == eqr_m.pc && OP(eqr_m.prog[pc]) == OP_WAITUNTIL);
  if (eqr_m.seq_state == SEQ_RUNNING && eqr_m.tick >= eqr_m.exec_tick) execute();

  /* Apply a jump two cycles late, after this cycle's instruction */
  if (eqr_m.tick == eqr_m.jump_ticks[0] + 2 || eqr_m.tick == eqr_m.jump_ticks[1] + 2) timebase_abort(pc);

  /* Raise HALT only once no abort has taken its place */
  if (eqr_m.halt_tick == eqr_m.tick) {
    eqr_m.halt_tick = -1;
    eqr_event(eqr_m.tick, -1, 0, IRQ_HALT);
  }

  /* The stop acts after this cycle's instruction, so an abort or HALT in the same cycle wins */
  if (eqr_m.tick == eqr_m.stop_tick) {
    eqr_m.stop_tick = -1;
    if (eqr_m.seq_state == SEQ_RUNNING) {
      eqr_m.seq_state = SEQ_STOPPED;
      eqr_m.pc = pc;
      eqr_m.wait_started = 0;
      eqr_event(eqr_m.tick, -1, 0, IRQ_STOPPED);
      discard_triggers(eqr_m.ts + 1, 0);
    }
  }
}

/* Timebase jump, detected 2 cycles before the discard */
void eqr_seq_jump(int64_t previous_ts) {
  int64_t leaving = (int64_t)(((uint64_t)previous_ts + 1) & TS_MASK);
  int kept = 0;
  int passed = 0;

  /* Let the trigger in the output register go */
  for (int i = 0; i < eqr_m.trig_count; i++)
    if (eqr_m.trig_queue[i].time != leaving) eqr_m.trig_queue[kept++] = eqr_m.trig_queue[i];
  eqr_m.trig_count = kept;

  /* A trigger the new timebase has already passed never leaves and holds the queue head until the
     discard, so no trigger behind it leaves either. Every entry keeps its place until then */
  for (int i = 0; i < eqr_m.trig_count; i++)
    if (eqr_m.trig_queue[i].time <= eqr_m.ts) passed = 1;
  for (int i = 0; i < eqr_m.trig_count && passed; i++) {
    struct trigger *entry = &eqr_m.trig_queue[i];
    if (entry->stranded) continue;
    entry->stranded = 1;
    remove_out(entry->time);
  }

  /* The output register is on the port in the jump cycle, whatever its new timestamp */
  for (int i = 0; i < eqr_m.trig_out_count; i++)
    if (eqr_m.trig_out[i].time == leaving) eqr_m.trig_out[i].time = eqr_m.ts;
}
