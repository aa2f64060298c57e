/* Eder-QRS model readout windows */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_model.h"

#define ALL_IQ_TOL 0x7FFFFFFF
#define BIT_TRUE_TOL 0

static const uint64_t FIELD_STATE = 3ull << 24;
static const uint64_t FIELD_CONF = 3ull << 26;
static const uint64_t FIELD_CYCLE = 0x1FFull << 39;

static uint64_t flag_field(unsigned flags) { return (uint64_t)(flags & 0x7FF) << 28; }

struct window *eqr_window_at(int index) { return &eqr_m.windows[index % WINDOW_LIST]; }

static int tone_count(unsigned tones) {
  int count = 0;
  for (int t = 0; t < NUM_TONES; t++) count += (tones >> t) & 1;
  return count;
}

/* Walk the live windows in arm order */
#define FOR_WINDOWS(var)                                                          \
  for (int var##_i = 0, var = eqr_m.win_head; var##_i < eqr_m.win_count;          \
       var##_i++, var = (eqr_m.win_head + var##_i) % WINDOW_LIST)

static int64_t queue_last_left;
static int64_t builder_free;
static int64_t datapath_until;

void eqr_windows_reset(void) {
  memset(eqr_m.windows, 0, sizeof(eqr_m.windows));
  queue_last_left = -1;
  builder_free = 0;
  datapath_until = -1;
  eqr_m.win_head = 0;
  eqr_m.win_count = 0;
  eqr_m.open_window = -1;
  eqr_m.prev_end_valid = 0;
  eqr_m.free_end_valid = 0;
  eqr_m.free_watching = 0;
  eqr_m.free_busy_until = -1000;
  eqr_m.pending_count = 0;
  eqr_m.null_waiting = 0;
}

/* Last sample of the newest armed window that is not null */
static int previous_end(int64_t *end) {
  for (int i = eqr_m.win_count - 1; i >= 0; i--) {
    struct window *w = eqr_window_at(eqr_m.win_head + i);
    if (w->arm_tick <= eqr_m.last_jump_tick) break;
    if (w->status != WIN_NULL) {
      *end = w->n0 + 4 * (int64_t)w->length - 1;
      return 1;
    }
  }
  *end = eqr_m.prev_end;
  return eqr_m.prev_end_valid;
}

static void record_fields(struct window *w, int tone, uint64_t *beat0, uint64_t *beat1) {
  const struct result *r = &w->tone[tone].res;
  *beat0 = 1ull | ((uint64_t)tone << 4) | ((uint64_t)w->shot << 8) |
           ((uint64_t)(r->state & 3) << 24) | ((uint64_t)(r->conf & 3) << 26) |
           flag_field(r->flags) | ((uint64_t)(r->cycle & 0x1FF) << 39);
  *beat1 = (uint64_t)(uint32_t)r->iq_i | ((uint64_t)(uint32_t)r->iq_q << 32);
}

int eqr_window_record(int index, int tone, uint64_t *beat0, uint64_t *beat1, uint64_t *mask0,
                      int *iq_tol, int *ideal_kind, double *ideal_i, double *ideal_q) {
  struct window *w = eqr_window_at(index);
  const struct result *r = &w->tone[tone].res;
  if (!r->valid) return 0;
  record_fields(w, tone, beat0, beat1);
  *mask0 = r->mask0;
  *iq_tol = r->iq_tol;
  *ideal_kind = r->ideal_kind;
  *ideal_i = r->ideal_i;
  *ideal_q = r->ideal_q;
  return 1;
}

static void pending_add(int64_t tick, int index, int tone) {
  if (eqr_m.pending_count >= PENDING_LIST) {
    fprintf(stderr, "model: result pipeline list overflow\n");
    return;
  }
  struct pending *p = &eqr_m.pending[eqr_m.pending_count++];
  p->tick = tick;
  p->window = index;
  p->tone = tone;
}

/* Result statistics and the host events it causes */
static void account_result(struct window *w, int tone, int64_t slot_tick) {
  struct result *r = &w->tone[tone].res;
  eqr_m.records_predicted++;

  if (r->flags & FLAG_EARLY) {
    if (eqr_m.early_count == eqr_m.early_alloc) {
      eqr_m.early_alloc = eqr_m.early_alloc ? 2 * eqr_m.early_alloc : 1024;
      eqr_m.early_cycles = realloc(eqr_m.early_cycles, sizeof(int) * eqr_m.early_alloc);
    }
    eqr_m.early_cycles[eqr_m.early_count++] = r->cycle;
  }
  if (r->state_checked) eqr_m.records_state_checked++;

  if (w->status == WIN_NULL) return;
  unsigned uncertain = (unsigned)(~(r->mask0 >> 28)) & 0x7FF;
  if (uncertain & FLAG_OUTLIER)
    eqr_counter_uncertain(ERR_OUTLIER);
  else if (r->flags & FLAG_OUTLIER)
    eqr_event(slot_tick, ERR_OUTLIER, 1, IRQ_ERROR);
  if (uncertain & FLAG_GUARD)
    eqr_counter_uncertain(ERR_GUARD);
  else if (r->flags & FLAG_GUARD)
    eqr_event(slot_tick, ERR_GUARD, 1, IRQ_ERROR);
}

/* Timestamp of the ADC cycle that carries the first sample */
static int64_t first_adc_cycle(const struct window *w) { return w->n0 >> 2; }

/* A null window leaves the window queue at the head, 3 cycles after its MEASURE at the earliest */
static int64_t retire_tick(const struct window *w, int64_t null_tick) {
  return w->arm_tick + 3 > null_tick ? w->arm_tick + 3 : null_tick;
}

/* Retire a window with zero IQ and its cause */
static void make_null(int index, unsigned cause) {
  struct window *w = eqr_window_at(index);
  if (eqr_m.open_window == index) eqr_m.open_window = -1;
  w->status = WIN_NULL;
  w->null_cause = cause;
  w->paced_by_sample = cause == FLAG_COLLISION;

  /* An abort or stop discard reaches the window queue through a register, so the queue sees an ABORTED
     window as null only from the second cycle after the one in which the flush takes effect */
  if (w->paced_by_sample)
    w->queue_ready = eqr_m.tick + (first_adc_cycle(w) + 1 - eqr_m.ts);
  else
    w->queue_ready = retire_tick(w, eqr_m.tick + (cause == FLAG_ABORTED ? 2 : 1));

  w->null_waiting = 1;
  eqr_m.null_waiting++;
  for (int t = 0; t < NUM_TONES; t++) {
    if (!((w->tones >> t) & 1)) continue;
    struct result *r = &w->tone[t].res;
    memset(r, 0, sizeof(*r));
    r->valid = 1;
    r->state = STATE_NONE;
    r->flags = cause;
    r->mask0 = ~0ull;
    r->iq_tol = BIT_TRUE_TOL;
    r->ideal_kind = EQR_IDEAL_NULL;
    w->tone[t].done = 1;
    account_result(w, t, eqr_m.tick + 1);
  }
}

int eqr_window_arm(int64_t trig_time, int offset, int length, unsigned tones, int capture,
                   uint16_t shot) {
  if (eqr_m.win_count >= WINDOW_LIST) {
    fprintf(stderr, "model: window list overflow\n");
    return -1;
  }
  int index = (eqr_m.win_head + eqr_m.win_count) % WINDOW_LIST;
  struct window *w = eqr_window_at(index);
  int64_t end;
  int has_end = previous_end(&end);

  memset(w, 0, sizeof(*w));
  w->used = 1;
  w->shot = shot;
  w->tones = tones;
  w->length = length;
  w->capture = capture;
  w->trig_time = trig_time;
  w->arm_tick = eqr_m.tick;
  w->n0 = 4 * (trig_time + (eqr_m.active.delay & 0xFF)) + offset + ((eqr_m.active.delay >> 8) & 3);
  w->status = WIN_QUEUED;
  w->null_tick = -1;
  w->last_start = -1;
  w->queue_ready = INT64_MAX;
  w->queue_left = -1;
  w->results_left = tone_count(tones);
  eqr_m.win_count++;

  if (has_end && w->n0 <= end) {
    make_null(index, FLAG_COLLISION);
  } else if (eqr_m.free_end_valid && w->n0 <= eqr_m.free_end) {
    fprintf(stderr, "model: window of shot %u starts inside a window whose outcome at a jump is free, so its "
            "COLLISION is not followed\n", shot);
    eqr_counter_uncertain(ERR_COLLISION);
  }
  return index;
}

/* A jump in this cycle or the one before retires the queued windows no later than a discard from this cycle
   would make them null */
static int jump_discard_due(void) {
  for (int i = 0; i < 2; i++)
    if (eqr_m.tick >= eqr_m.jump_ticks[i] && eqr_m.tick < eqr_m.jump_ticks[i] + 2) return 1;
  return 0;
}

void eqr_window_discard(int index, unsigned cause) {
  struct window *w = eqr_window_at(index);

  /* Leave the window queued, so that the jump retires it as TIMEBASE. Only a window armed from the jump cycle
     on is still queued here. */
  if (w->status == WIN_QUEUED) {
    if (!jump_discard_due()) make_null(index, cause);
    return;
  }

  /* Release a queued COLLISION window with the discarded windows, as it would otherwise hold the queue
     head until its own first sample */
  if (w->status == WIN_NULL && w->null_cause == FLAG_COLLISION && w->queue_left < 0) {
    int64_t released = retire_tick(w, eqr_m.tick + 2);
    if (released < w->queue_ready) {
      w->queue_ready = released;
      w->paced_by_sample = 0;
    }
  }
}

/* A window armed before a jump and retired by it whose first sample is in the jump cycle or one of the two
   after it may open flagged TIMEBASE instead. The null record stays the prediction and the opened form is
   accepted as well, with the fields that the model does not follow on a TIMEBASE result left out. The
   counters that an opened window would move, and STATUS.busy up to its last result, are left unchecked. */
static void free_outcome(int index, int64_t first_tick) {
  struct window *w = eqr_window_at(index);

  /* Compare on the new timebase, on which the samples left to a window open across the jump follow on from
     this cycle. Its own first sample is on the old one and says nothing about when it ends. */
  if (eqr_m.open_window >= 0) {
    const struct window *open = eqr_window_at(eqr_m.open_window);
    int64_t open_last = 4 * eqr_m.ts + 4 * (int64_t)open->length - open->pos - 1;
    if (open_last >= w->n0) return;
  }

  uint64_t mask = 0xFull | (0x7ull << 4) | (0xFFFFull << 8) | (0xFFFFull << 48) |
                  flag_field(FLAG_TIMEBASE | FLAG_COLLISION | FLAG_ABORTED | FLAG_LOST | FLAG_LINK_CRC);
  for (int t = 0; t < NUM_TONES; t++) {
    if (!((w->tones >> t) & 1)) continue;
    struct result *r = &w->tone[t].res;
    int early_en = (eqr_m.active.tone[t].integ >> 16) & 1;
    r->alt_valid = 1;
    r->alt_beat0 = 1ull | ((uint64_t)t << 4) | ((uint64_t)w->shot << 8) | flag_field(FLAG_TIMEBASE) |
                   ((uint64_t)(w->length - 1) << 39);
    r->alt_mask0 = mask | (early_en ? 0 : FIELD_CYCLE | flag_field(FLAG_EARLY));
  }
  eqr_counter_uncertain(ERR_OUTLIER);
  eqr_counter_uncertain(ERR_GUARD);
  if (w->capture)
    fprintf(stderr, "model: capture of shot %u, whose outcome at a jump is free, is not followed\n", w->shot);

  int64_t busy_until = first_tick + w->length + RESULT_LATENCY;
  if (busy_until > eqr_m.free_busy_until) eqr_m.free_busy_until = busy_until;
  eqr_m.free_end = w->n0 + 4 * (int64_t)w->length - 1;
  eqr_m.free_end_valid = 1;
  w->free_watch = 1;
  eqr_m.free_watching++;
}

/* Called in the jump cycle with detected set, and again in the second cycle after it */
void eqr_windows_timebase(int detected) {
  int64_t discard = eqr_m.tick + (detected ? 2 : 0);
  if (detected) eqr_m.free_end_valid = 0;
  FOR_WINDOWS(index) {
    struct window *w = eqr_window_at(index);

    /* A null window still queued leaves with the retired windows in the discard cycle, unless its own rule
       lets it go sooner. A COLLISION window whose first sample was on the port before the jump leaves in
       the jump cycle, and one whose first sample has not come keeps no claim to it. */
    if (w->queue_left < 0 && w->status == WIN_NULL && !w->jump_retired) {
      int64_t retired = retire_tick(w, discard);
      int own_first = !w->paced_by_sample || w->queue_ready <= eqr_m.tick;
      if (!own_first || retired < w->queue_ready) {
        w->queue_ready = retired;
        w->paced_by_sample = 0;
      }
    }
    if (w->status == WIN_QUEUED) {
      make_null(index, FLAG_TIMEBASE);
      int64_t first_tick = eqr_m.tick + first_adc_cycle(w) - eqr_m.ts;

      /* Only a window armed before the jump may open instead. One armed from the jump cycle to the discard
         cycle is always a TIMEBASE null window. */
      if (detected && first_tick >= eqr_m.tick && first_tick <= eqr_m.tick + 2) free_outcome(index, first_tick);

      /* Windows the jump retires are null in the queue only from the second cycle after the jump, so the
         head leaves then and a MEASURE stalled on the full queue in that cycle never gets an entry */
      if (detected) {
        w->queue_ready = retire_tick(w, eqr_m.tick + 2);
        w->jump_retired = 1;
      }
    }
    if (w->status == WIN_OPEN) w->run_flags |= FLAG_TIMEBASE;
  }
  eqr_m.prev_end_valid = 0;
}

/* Window queue entries taken, counting one that leaves in this cycle */
int eqr_windows_queued(void) {
  int count = 0;
  FOR_WINDOWS(index) {
    struct window *w = eqr_window_at(index);
    if (w->queue_left < 0 || w->queue_left >= eqr_m.tick) count++;
  }
  return count;
}

static int opened(const struct window *w) { return w->status == WIN_OPEN || w->status == WIN_CLOSED; }

/* Let the head of the window queue leave, and with it the window behind when both first samples are in one
   ADC cycle and one of the two opened. Any other window behind reaches the head in the next cycle, so of two
   COLLISION windows of one ADC cycle the second leaves a cycle after the first. */
static void window_queue_tick(void) {
  const struct window *leader = 0;
  FOR_WINDOWS(index) {
    struct window *w = eqr_window_at(index);
    if (w->queue_left >= 0) continue;

    /* Pair with the head that left in this cycle */
    if (leader) {
      if (leader->paced_by_sample && w->paced_by_sample && (opened(leader) || opened(w)) &&
          first_adc_cycle(w) == first_adc_cycle(leader) && eqr_m.tick >= w->queue_ready && eqr_m.tick > w->arm_tick)
        w->queue_left = eqr_m.tick;
      return;
    }

    /* Head leaves */
    int64_t head_since = w->arm_tick + 1 > queue_last_left + 1 ? w->arm_tick + 1 : queue_last_left + 1;
    if (eqr_m.tick < head_since || eqr_m.tick < w->queue_ready) return;
    w->queue_left = eqr_m.tick;
    queue_last_left = eqr_m.tick;
    leader = w;
  }
}

/* A window counts from the cycle after its MEASURE, a null one while queued and an opened one up to E */
int eqr_datapath_busy(void) {
  if (eqr_m.tick <= datapath_until) return 1;
  FOR_WINDOWS(index) {
    struct window *w = eqr_window_at(index);
    if (w->arm_tick >= eqr_m.tick) continue;
    if (w->status == WIN_QUEUED || w->status == WIN_OPEN) return 1;
    if (w->status == WIN_NULL && (w->queue_left < 0 || w->queue_left >= eqr_m.tick)) return 1;
  }
  return 0;
}

/* A shot stays armed until 4 cycles after the start of its last record */
static int shot_armed(const struct window *w) {
  return w->started < tone_count(w->tones) || eqr_m.tick < w->last_start + 4;
}

int eqr_shots_armed(void) {
  int count = 0;
  FOR_WINDOWS(index) {
    if (shot_armed(eqr_window_at(index))) count++;
  }
  return count;
}

/* Margin log */
struct margin_entry {
  unsigned shot;
  int tone;
  int64_t margin;
  unsigned boundaries;
};

static struct margin_entry *margin_log;
static int margin_count, margin_capacity;

void eqr_margin_log_clear(void) { margin_count = 0; }

static void margin_log_add(unsigned shot, int tone, int64_t margin, unsigned boundaries) {
  if (margin_count == margin_capacity) {
    int capacity = margin_capacity ? 2 * margin_capacity : 4096;
    struct margin_entry *grown = realloc(margin_log, (size_t)capacity * sizeof *grown);
    if (!grown) {
      fprintf(stderr, "model: no memory for the margin log\n");
      exit(1);
    }
    margin_log = grown;
    margin_capacity = capacity;
  }
  margin_log[margin_count++] = (struct margin_entry){shot, tone, margin, boundaries};
}

int eqr_model_margin(int index, unsigned *shot, int *tone, int64_t *margin, unsigned *boundaries) {
  if (index < 0 || index >= margin_count) return 0;
  *shot = margin_log[index].shot;
  *tone = margin_log[index].tone;
  *margin = margin_log[index].margin;
  *boundaries = margin_log[index].boundaries;
  return 1;
}

/* Masks for a result whose arithmetic the model cannot follow */
static void blind_result(struct result *r, int early_possible) {
  r->mask0 &= ~(FIELD_STATE | FIELD_CONF | flag_field(FLAG_SATURATED | FLAG_OUTLIER | FLAG_GUARD));
  if (early_possible)
    r->mask0 &= ~(FIELD_CYCLE | flag_field(FLAG_EARLY | FLAG_OVERRANGE | FLAG_GAP));
  r->iq_tol = ALL_IQ_TOL;
  r->ideal_kind = EQR_IDEAL_UNKNOWN;
  r->state_checked = 0;
}

static void finish_result(int index, int tone, int cycle, int early_state) {
  struct window *w = eqr_window_at(index);
  struct window_tone *wt = &w->tone[tone];
  struct result *r = &wt->res;
  const struct tone_cal *tc = &eqr_m.active.tone[tone];
  int out_shift = eqr_out_shift();
  int discriminated = 0;
  int64_t margin = 0;
  unsigned boundaries = 0;

  memset(r, 0, sizeof(*r));
  r->valid = 1;
  r->cycle = cycle;
  r->iq_i = (int32_t)eqr_rnd(wt->s_re, out_shift);
  r->iq_q = (int32_t)eqr_rnd(wt->s_im, out_shift);
  r->flags = w->run_flags & (FLAG_OVERRANGE | FLAG_GAP | FLAG_TIMEBASE);
  r->mask0 = ~0ull;
  r->iq_tol = BIT_TRUE_TOL;
  r->ideal_kind = EQR_IDEAL_KNOWN;
  r->ideal_i = ldexp(wt->s_ideal_re, -out_shift);
  r->ideal_q = ldexp(wt->s_ideal_im, -out_shift);

  if (early_state >= 0) {
    r->state = early_state;
    r->conf = 3;
    r->flags |= FLAG_EARLY;
    r->slot_state = early_state;
    r->slot_flags = r->flags;
  } else {
    struct disc_cal dc;
    struct disc_out out;
    eqr_disc_decode(tc, &dc);
    eqr_discriminate(&dc, wt->s_re, wt->s_im, &out);

    /* Take the double-precision state outside the guard band and the bit-true one inside it */
    int guarded = (out.fixed_flags & FLAG_GUARD) != 0;
    r->state = guarded ? out.fixed_state : out.state;
    r->conf = out.fixed_conf;
    r->flags |= out.fixed_flags;
    r->state_checked = !guarded;
    r->slot_state = out.fixed_state;
    r->slot_flags = r->flags;
    discriminated = 1;
    margin = out.fixed_margin;
    boundaries = out.fixed_boundaries;

    /* Count the states that the rounding allowance fails to cover */
    if (!guarded && out.fixed_state != out.state) eqr_m.model_disagreements++;
    if (r->slot_state != r->state) r->slot_uncertain = 1;
  }

  /* Bit-true result against the ideal one */
  unsigned excluded = FLAG_OVERRANGE | FLAG_SATURATED | FLAG_TIMEBASE;
  if (!(r->flags & excluded) && !w->kernel_unknown) {
    double dev = fmax(fabs(floor(r->ideal_i + 0.5) - r->iq_i), fabs(floor(r->ideal_q + 0.5) - r->iq_q));
    if (dev > eqr_m.max_dev_ideal) eqr_m.max_dev_ideal = dev;
  }

  int early_possible = (tc->integ >> 16) & 1;
  if (r->flags & FLAG_TIMEBASE) {
    blind_result(r, early_possible);
    r->slot_uncertain = 1;
  }
  if (w->kernel_unknown) {
    blind_result(r, early_possible);
    r->mask0 &= ~flag_field(FLAG_EARLY);
    r->slot_uncertain = 1;
  }

  if (discriminated && (r->mask0 & flag_field(FLAG_GUARD))) margin_log_add(w->shot, tone, margin, boundaries);

  wt->done = 1;
  wt->slot_tick = eqr_m.tick + RESULT_LATENCY;
  w->results_left--;
  pending_add(wt->slot_tick, index, tone);
  account_result(w, tone, wt->slot_tick);
}

/* One window cycle is complete on this tick */
static void finish_cycle(int index, int cycle) {
  struct window *w = eqr_window_at(index);
  for (int t = 0; t < NUM_TONES; t++) {
    struct window_tone *wt = &w->tone[t];
    if (!((w->tones >> t) & 1) || wt->done) continue;

    const struct tone_cal *tc = &eqr_m.active.tone[t];
    int bank = eqr_m.table_sel[t];
    uint64_t entry = eqr_m.table[t][bank][cycle];
    if (!eqr_m.table_known[t][bank][cycle]) w->kernel_unknown = 1;
    int64_t w_re = eqr_sext(entry & 0xFFFF, 16);
    int64_t w_im = eqr_sext((entry >> 16) & 0xFFFF, 16);
    int lo = (int)eqr_sext((entry >> 32) & 0xFFFF, 16);
    int hi = (int)eqr_sext((entry >> 48) & 0xFFFF, 16);

    int64_t d_re = eqr_rnd(wt->d_re, D_SHIFT);
    int64_t d_im = eqr_rnd(wt->d_im, D_SHIFT);
    wt->s_re += w_re * d_re - w_im * d_im;
    wt->s_im += w_re * d_im + w_im * d_re;
    if (eqr_sat(wt->s_re, eqr_acc_w()) != wt->s_re || eqr_sat(wt->s_im, eqr_acc_w()) != wt->s_im)
      fprintf(stderr, "model: integrated sum of tone %d exceeds ACC_W\n", t);
    wt->s_ideal_re += (double)w_re * wt->d_ideal_re - (double)w_im * wt->d_ideal_im;
    wt->s_ideal_im += (double)w_re * wt->d_ideal_im + (double)w_im * wt->d_ideal_re;
    wt->d_re = wt->d_im = 0;
    wt->d_ideal_re = wt->d_ideal_im = 0;

    int early_en = (tc->integ >> 16) & 1;
    int min_length = (int)(tc->integ & 0x3FF);
    int thr_shift = (int)((tc->integ >> 10) & 63);
    if (min_length < 1) min_length = 1;
    int decided = -1;
    if (early_en && cycle >= min_length - 1 && cycle < w->length - 1)
      decided = eqr_early_compare(wt->s_re, lo, hi, thr_shift);

    if (decided >= 0)
      finish_result(index, t, cycle, decided);
    else if (cycle == w->length - 1)
      finish_result(index, t, cycle, -1);
  }
}

static void feed_sample(int index, int64_t n, int corr_i, int corr_q, double ideal_i, double ideal_q,
                        int missing, int overrange) {
  struct window *w = eqr_window_at(index);
  int cycle = (int)(w->pos / 4);

  for (int t = 0; t < NUM_TONES; t++) {
    struct window_tone *wt = &w->tone[t];
    if (!((w->tones >> t) & 1) || wt->done) continue;

    const struct tone_cal *tc = &eqr_m.active.tone[t];
    uint32_t phi = (uint32_t)((uint64_t)tc->freq * (uint64_t)n + tc->phase);
    int sin_v, cos_v;
    eqr_nco(phi, &sin_v, &cos_v);
    wt->d_re += (int64_t)corr_i * cos_v + (int64_t)corr_q * sin_v;
    wt->d_im += (int64_t)corr_q * cos_v - (int64_t)corr_i * sin_v;

    double angle = 2.0 * EQR_PI * ldexp((double)phi, -32);
    double cos_i = cos(angle);
    double sin_i = sin(angle);
    wt->d_ideal_re += ideal_i * cos_i + ideal_q * sin_i;
    wt->d_ideal_im += ideal_q * cos_i - ideal_i * sin_i;
  }

  if (missing) w->run_flags |= FLAG_GAP;
  if (overrange) w->run_flags |= FLAG_OVERRANGE;
  w->pos++;

  if (w->pos % 4 == 0) finish_cycle(index, cycle);
  if (w->pos == 4 * (int64_t)w->length) {
    /* Window flags count once, over all samples, when the last one leaves stage 4 */
    if (w->run_flags & FLAG_OVERRANGE) eqr_event(eqr_m.tick + 4, ERR_OVERRANGE, 1, IRQ_ERROR);
    if (w->run_flags & FLAG_GAP) eqr_event(eqr_m.tick + 4, ERR_GAP, 1, IRQ_ERROR);
    w->status = WIN_CLOSED;

    /* Keep the datapath busy up to the later of c + 8 and the last result in the slots */
    int64_t end = eqr_m.tick + 8;
    for (int t = 0; t < NUM_TONES; t++)
      if (((w->tones >> t) & 1) && w->tone[t].slot_tick > end) end = w->tone[t].slot_tick;
    if (end > datapath_until) datapath_until = end;

    /* A window that was running at a timebase jump leaves no end behind it */
    if (w->arm_tick > eqr_m.last_jump_tick) {
      eqr_m.prev_end = w->n0 + 4 * (int64_t)w->length - 1;
      eqr_m.prev_end_valid = 1;
    }
    eqr_m.open_window = -1;
  }
}

/* Oldest queued window, if any */
static int next_queued(void) {
  FOR_WINDOWS(index) {
    if (eqr_window_at(index)->status == WIN_QUEUED) return index;
  }
  return -1;
}

/* Leave OVERRANGE and GAP unchecked when a window of free outcome would have counted them */
static void watch_free(int adc_valid, const int *overrange) {
  FOR_WINDOWS(index) {
    struct window *w = eqr_window_at(index);
    if (!w->free_watch) continue;
    int64_t last = w->n0 + 4 * (int64_t)w->length - 1;
    for (int j = 0; j < LANES; j++) {
      int64_t n = 4 * eqr_m.ts + j;
      if (n < w->n0 || n > last) continue;
      if (!adc_valid) w->free_flags |= FLAG_GAP;
      if (overrange[j]) w->free_flags |= FLAG_OVERRANGE;
      if (n < last) continue;
      if (w->free_flags & FLAG_OVERRANGE) eqr_counter_uncertain(ERR_OVERRANGE);
      if (w->free_flags & FLAG_GAP) eqr_counter_uncertain(ERR_GAP);
      w->free_watch = 0;
      eqr_m.free_watching--;
    }
  }
}

void eqr_adc_cycle(int adc_valid, const int *adc_i, const int *adc_q, int adc_ovr) {
  int corr_i[LANES], corr_q[LANES], overrange[LANES];
  double ideal_i[LANES], ideal_q[LANES];

  for (int j = 0; j < LANES; j++) {
    int clipped = 0;
    eqr_correct(&eqr_m.active, (int)eqr_sext((uint64_t)adc_i[j], 12),
                (int)eqr_sext((uint64_t)adc_q[j], 12), &corr_i[j], &corr_q[j], &clipped,
                &ideal_i[j], &ideal_q[j]);
    overrange[j] = adc_valid && (((adc_ovr >> j) & 1) || clipped);
    if (!adc_valid) {
      corr_i[j] = corr_q[j] = 0;
      ideal_i[j] = ideal_q[j] = 0;
    }
  }

  if (eqr_m.free_watching) watch_free(adc_valid, overrange);

  for (int j = 0; j < LANES; j++) {
    int64_t n = 4 * eqr_m.ts + j;

    /* Retire a window whose first sample comes while another is open. Only a window open across a jump
       can cause this, because every other overlap is judged COLLISION at the MEASURE. */
    if (eqr_m.open_window >= 0) {
      int index = next_queued();
      if (index >= 0 && eqr_window_at(index)->n0 <= n) make_null(index, FLAG_COLLISION);
    }

    if (eqr_m.open_window < 0) {
      int index = next_queued();
      if (index >= 0 && eqr_window_at(index)->n0 <= n) {
        struct window *w = eqr_window_at(index);
        if (w->n0 < n) fprintf(stderr, "model: window of shot %u opens late\n", w->shot);
        w->status = WIN_OPEN;
        w->open_tick = eqr_m.tick;
        w->queue_ready = eqr_m.tick + 1;
        w->paced_by_sample = 1;
        if (eqr_m.last_jump_tick >= 0 && eqr_m.tick - eqr_m.last_jump_tick <= 8)
          w->run_flags |= FLAG_TIMEBASE;
        eqr_m.open_window = index;
        eqr_capture_open(index);
      }
    }

    if (eqr_m.open_window >= 0) {
      eqr_capture_sample(eqr_m.open_window, eqr_window_at(eqr_m.open_window)->pos, adc_i[j],
                         adc_q[j], adc_valid && ((adc_ovr >> j) & 1), !adc_valid);
      feed_sample(eqr_m.open_window, n, corr_i[j], corr_q[j], ideal_i[j], ideal_q[j], !adc_valid,
                  overrange[j]);
    }
  }
}

/* Start the next record, in shot and tone order, from the cycle after its result reached the slots */
static void build_records(void) {
  if (eqr_m.tick < builder_free) return;
  FOR_WINDOWS(index) {
    struct window *w = eqr_window_at(index);
    if (w->started >= tone_count(w->tones)) continue;

    int position = 0;
    int tone = 0;
    for (int t = 0; t < NUM_TONES; t++) {
      if (!((w->tones >> t) & 1)) continue;
      if (position++ == w->started) {
        tone = t;
        break;
      }
    }
    int64_t reached = -1;
    if (w->null_tick >= 0)
      reached = w->null_tick;
    else if (w->status != WIN_NULL && w->tone[tone].done)
      reached = w->tone[tone].slot_tick;
    if (reached < 0 || eqr_m.tick <= reached) return;
    w->started++;
    w->last_start = eqr_m.tick;
    eqr_m.record_starts[eqr_m.records_started++ % RECORD_START_RING] = eqr_m.tick;
    builder_free = eqr_m.tick + 2;
    return;
  }
}

/* Deliver results that reach the slots on this tick */
void eqr_windows_tick(void) {
  window_queue_tick();

  for (int i = 0; i < eqr_m.pending_count;) {
    struct pending *p = &eqr_m.pending[i];
    if (p->tick > eqr_m.tick) {
      i++;
      continue;
    }
    struct window *w = eqr_window_at(p->window);
    struct result *r = &w->tone[p->tone].res;
    eqr_seq_slot_write(p->tone, w->shot, r->slot_state, r->slot_flags, r->slot_uncertain);
    w->delivered++;
    eqr_m.pending[i] = eqr_m.pending[--eqr_m.pending_count];
  }

  /* Write null results in the cycle after their window left the queue */
  if (eqr_m.null_waiting) {
    FOR_WINDOWS(index) {
      struct window *w = eqr_window_at(index);
      if (!w->null_waiting || w->queue_left < 0 || eqr_m.tick <= w->queue_left) continue;
      for (int t = 0; t < NUM_TONES; t++)
        if ((w->tones >> t) & 1) eqr_seq_slot_write(t, w->shot, STATE_NONE, w->null_cause, 0);
      w->delivered = tone_count(w->tones);
      w->null_tick = eqr_m.tick;
      if (w->null_cause == FLAG_COLLISION) eqr_event(eqr_m.tick, ERR_COLLISION, 1, IRQ_ERROR);
      w->null_waiting = 0;
      eqr_m.null_waiting--;
    }
  }

  build_records();

  /* Drop windows that are finished and fully sent */
  while (eqr_m.win_count > 0) {
    struct window *w = eqr_window_at(eqr_m.win_head);
    if (w->status == WIN_QUEUED || w->status == WIN_OPEN || w->queue_left < 0) break;
    if (w->delivered < tone_count(w->tones) || w->popped < tone_count(w->tones) || shot_armed(w) || w->free_watch)
      break;
    eqr_m.win_head = (eqr_m.win_head + 1) % WINDOW_LIST;
    eqr_m.win_count--;
  }
}
