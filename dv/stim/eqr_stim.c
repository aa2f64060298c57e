/* Eder-QRS feedline and converter model */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_scenarios.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define SHOT_SLOTS 32
#define WINDOW_HISTORY 64
#define ADC_MAX 2047
#define ADC_MIN (-2048)
#define SYNC_PERIOD 4096

struct shot {
  int active;
  int64_t first_sample;
  int64_t end_sample;
  int state[EQR_STIM_TONES];
  int64_t decay_sample[EQR_STIM_TONES];
  int64_t burst_start;
  int burst_length;
  int64_t gap_cycle;
  int gap_length;
};

static struct eqr_stim_config config;
static uint64_t rng;
static int have_spare;
static double spare;

static int64_t ts_next;
static int sync_next;
static int64_t jump_stamp;
static int jump_countdown;
static int64_t cycle_count;

static struct shot shots[SHOT_SLOTS];
static int64_t window_last_cycle[WINDOW_HISTORY];
static int window_count;

static struct eqr_stim_shot *history;
static int history_count;
static int history_capacity;
static struct eqr_stim_trigger_seen *trigger_log;
static int trigger_count;
static int trigger_capacity;
static struct eqr_stim_port_frame_seen *port_log;
static int port_count;
static int port_capacity;

static int latencies[EQR_STIM_MAX_LATENCIES];
static int latency_count;
static int count_shots;
static int count_saturated;
static int count_gapped;
static int count_decayed;

/* Draw from the generator */
static uint64_t next_u64(void) {
  rng ^= rng >> 12;
  rng ^= rng << 25;
  rng ^= rng >> 27;
  return rng * 0x2545F4914F6CDD1Dull;
}

static double uniform(void) { return (double)(next_u64() >> 11) * (1.0 / 9007199254740992.0); }

static int uniform_int(int low, int high) {
  return low + (int)(next_u64() % (uint64_t)(high - low + 1));
}

/* Box-Muller, keeping the second value for the next call */
static double gaussian(void) {
  if (have_spare) {
    have_spare = 0;
    return spare;
  }
  double u1 = uniform();
  double u2 = uniform();
  if (u1 < 1e-300) u1 = 1e-300;
  double radius = sqrt(-2.0 * log(u1));
  spare = radius * sin(2.0 * M_PI * u2);
  have_spare = 1;
  return radius * cos(2.0 * M_PI * u2);
}

void eqr_stim_open(const struct eqr_stim_config *settings, uint64_t seed) {
  config = *settings;
  rng = seed * 0x9E3779B97F4A7C15ull + 0x632BE59BD9B4E019ull;
  if (rng == 0) rng = 1;
  have_spare = 0;
  ts_next = config.ts_start;
  sync_next = 1;
  jump_countdown = 0;
  cycle_count = 0;
  memset(shots, 0, sizeof shots);
  window_count = 0;
  latency_count = 0;
  count_shots = 0;
  count_saturated = 0;
  count_gapped = 0;
  count_decayed = 0;
  history_count = 0;
  trigger_count = 0;
  port_count = 0;
}

/* Grow a log by one entry */
static void *grow(void *list, int count, int *capacity, size_t size) {
  if (count < *capacity) return list;
  *capacity = *capacity ? 2 * *capacity : 1024;
  list = realloc(list, (size_t)*capacity * size);
  if (!list) {
    fprintf(stderr, "feedline: out of memory\n");
    exit(1);
  }
  return list;
}

int eqr_stim_shot_count(void) { return history_count; }

const struct eqr_stim_shot *eqr_stim_shot_at(int index) {
  return index >= 0 && index < history_count ? &history[index] : 0;
}

int eqr_stim_trigger_count(void) { return trigger_count; }

const struct eqr_stim_trigger_seen *eqr_stim_trigger_at(int index) {
  return index >= 0 && index < trigger_count ? &trigger_log[index] : 0;
}

/* Peer links: the bench delays each peer's sends by its port's cycles and reports what reached the port */
int eqr_stim_peer_delay(int port) { return port >= 0 && port < EQR_STIM_PORTS ? config.peer_delay[port] : 0; }

void eqr_stim_port_frame(int64_t ts, int port, int data) {
  port_log = grow(port_log, port_count, &port_capacity, sizeof *port_log);
  port_log[port_count++] = (struct eqr_stim_port_frame_seen){ts, port, data & 0xFFFF};
}

int eqr_stim_port_frame_count(void) { return port_count; }

const struct eqr_stim_port_frame_seen *eqr_stim_port_frame_at(int index) {
  return index >= 0 && index < port_count ? &port_log[index] : 0;
}

void eqr_stim_jump(int64_t ts) {
  ts_next = ts;
  sync_next = 1;
}

/* Jump in the cycle that starts the given number of cycles after this one */
void eqr_stim_jump_after(int64_t ts, int cycles) {
  if (cycles <= 0) {
    eqr_stim_jump(ts);
    return;
  }
  jump_stamp = ts;
  jump_countdown = cycles;
}

int eqr_stim_latencies(int *values, int capacity) {
  int count = latency_count < capacity ? latency_count : capacity;
  memcpy(values, latencies, (size_t)count * sizeof *values);
  return count;
}

void eqr_stim_counts(int *shots_out, int *saturated, int *gapped, int *decayed) {
  *shots_out = count_shots;
  *saturated = count_saturated;
  *gapped = count_gapped;
  *decayed = count_decayed;
}

/* Start a resonator response after the cable delay */
static void start_shot(int64_t ts, int offset) {
  struct shot *slot = 0;
  for (int index = 0; index < SHOT_SLOTS; index++) {
    if (!shots[index].active) {
      slot = &shots[index];
      break;
    }
  }
  if (!slot) return;

  memset(slot, 0, sizeof *slot);
  slot->active = 1;
  slot->first_sample = 4 * (ts + config.delay_cycles) + offset + config.delay_samples;
  slot->end_sample = slot->first_sample + 4 * (int64_t)config.pulse_cycles;
  slot->gap_cycle = -1;
  slot->burst_start = -1;
  count_shots++;

  /* Draw the state of each tone */
  for (int tone = 0; tone < config.tones; tone++) {
    double draw = uniform();
    slot->state[tone] = draw < config.p_excited ? 1 : draw < config.p_excited + config.p_leak ? 2 : 0;
    slot->decay_sample[tone] = -1;
    if (slot->state[tone] == 1 && uniform() < config.p_decay) {
      slot->decay_sample[tone] = slot->first_sample + (int64_t)(uniform() * 4.0 * config.pulse_cycles);
      count_decayed++;
    }
  }

  /* Place a saturation burst, on listed shots at a fixed place */
  int forced_burst = count_shots <= 64 && ((config.burst_shots >> (count_shots - 1)) & 1);
  if (forced_burst || uniform() < config.saturation_fraction) {
    slot->burst_length = uniform_int(4, 24);
    slot->burst_start = slot->first_sample + uniform_int(0, 4 * config.pulse_cycles - 1);
    if (forced_burst && config.burst_at >= 0) slot->burst_start = slot->first_sample + config.burst_at;
    count_saturated++;
  }

  /* Place a valid gap, a quarter of them on the last window cycle */
  int forced_gap = count_shots <= 64 && ((config.gap_shots >> (count_shots - 1)) & 1);
  if (forced_gap || uniform() < config.gap_fraction) {
    int64_t first_cycle = slot->first_sample / 4;
    int64_t last_cycle = (slot->end_sample - 1) / 4;
    slot->gap_length = uniform_int(1, 3);
    if (forced_gap && config.gap_at == EQR_STIM_AT_LAST) {
      slot->gap_cycle = last_cycle;
      slot->gap_length = 1;
    } else if (forced_gap && config.gap_at >= 0) {
      slot->gap_cycle = first_cycle + config.gap_at;
      slot->gap_length = 1;
    } else if (uniform() < 0.25) {
      slot->gap_cycle = last_cycle;
      slot->gap_length = 1;
    } else {
      slot->gap_cycle = first_cycle + uniform_int(0, (int)(last_cycle - first_cycle));
    }
    count_gapped++;
  }

  /* Keep the shot for the scenario checks */
  history = grow(history, history_count, &history_capacity, sizeof *history);
  struct eqr_stim_shot *kept = &history[history_count++];
  memset(kept, 0, sizeof *kept);
  kept->trigger_ts = ts;
  kept->first_cycle = slot->first_sample / 4;
  kept->last_cycle = (slot->end_sample - 1) / 4;
  for (int tone = 0; tone < config.tones; tone++) {
    kept->state[tone] = slot->state[tone];
    if (slot->decay_sample[tone] >= 0) kept->decayed |= 1 << tone;
  }
  kept->burst = slot->burst_start >= 0;
  kept->gap = slot->gap_cycle >= 0;

  window_last_cycle[window_count % WINDOW_HISTORY] = (slot->end_sample - 1) / 4;
  window_count++;
}

/* Measure the feedback latency against the last window that has ended */
static void measure_latency(int64_t ts) {
  for (int back = 0; back < WINDOW_HISTORY && back < window_count; back++) {
    int64_t last = window_last_cycle[(window_count - 1 - back) % WINDOW_HISTORY];
    if (last < ts) {
      if (latency_count < EQR_STIM_MAX_LATENCIES) latencies[latency_count++] = (int)(ts - last);
      return;
    }
  }
}

void eqr_stim_trigger(int64_t ts, int channel, int waveform, int offset) {
  trigger_log = grow(trigger_log, trigger_count, &trigger_capacity, sizeof *trigger_log);
  trigger_log[trigger_count++] = (struct eqr_stim_trigger_seen){ts, channel, waveform, offset};
  if (channel == config.readout_channel) start_shot(ts, offset);
  if (channel == config.feedback_channel) measure_latency(ts);
}

/* Sum the resonator responses at one sample */
static void response(int64_t sample, double *re, double *im) {
  *re = 0.0;
  *im = 0.0;
  for (int index = 0; index < SHOT_SLOTS; index++) {
    const struct shot *slot = &shots[index];
    if (!slot->active || sample < slot->first_sample || sample >= slot->end_sample) continue;
    for (int tone = 0; tone < config.tones; tone++) {
      int state = slot->state[tone];
      if (state == 1 && slot->decay_sample[tone] >= 0 && sample >= slot->decay_sample[tone]) state = 0;
      double amplitude = config.amplitude[tone];
      double angle = config.phase[tone];
      if (state == 1) angle += M_PI;
      if (state == 2) {
        angle += M_PI / 2.0;
        amplitude *= config.leak_scale;
      }
      uint32_t carrier = (uint32_t)((uint64_t)config.freq[tone] * (uint64_t)sample);
      angle += 2.0 * M_PI * (double)carrier / 4294967296.0;
      *re += amplitude * cos(angle);
      *im += amplitude * sin(angle);
    }
  }
}

static int quantize(double value, int *clipped) {
  long rounded = lround(value);
  if (rounded > ADC_MAX) {
    *clipped = 1;
    return ADC_MAX;
  }
  if (rounded < ADC_MIN) {
    *clipped = 1;
    return ADC_MIN;
  }
  return (int)rounded;
}

void eqr_stim_cycle(int64_t *ts, int *sync, int *adc_valid, int *adc_i, int *adc_q, int *adc_ovr,
                    int *rx_valid, int *rx_data) {
  int64_t stamp = ts_next;
  *ts = stamp;
  *sync = sync_next || (cycle_count % SYNC_PERIOD) == SYNC_PERIOD - 1;
  sync_next = 0;
  cycle_count++;

  /* Find a valid gap in this cycle */
  int valid = 1;
  for (int index = 0; index < SHOT_SLOTS; index++) {
    const struct shot *slot = &shots[index];
    if (slot->active && slot->gap_cycle >= 0 && stamp >= slot->gap_cycle &&
        stamp < slot->gap_cycle + slot->gap_length)
      valid = 0;
  }
  *adc_valid = valid;

  /* Generate the four lanes */
  int overrange = 0;
  for (int lane = 0; lane < EQR_STIM_LANES; lane++) {
    int64_t sample = 4 * stamp + lane;
    double re, im;
    response(sample, &re, &im);
    double front_i = re;
    double front_q = config.imbalance_gain * (im * cos(config.imbalance_phase) + re * sin(config.imbalance_phase));
    front_i += config.dc_i + config.noise_sigma * gaussian();
    front_q += config.dc_q + config.noise_sigma * gaussian();

    int clipped = 0;
    int value_i = quantize(front_i, &clipped);
    int value_q = quantize(front_q, &clipped);

    for (int index = 0; index < SHOT_SLOTS; index++) {
      const struct shot *slot = &shots[index];
      if (slot->active && slot->burst_start >= 0 && sample >= slot->burst_start &&
          sample < slot->burst_start + slot->burst_length) {
        value_i = (next_u64() & 1) ? ADC_MAX : ADC_MIN;
        value_q = (next_u64() & 1) ? ADC_MAX : ADC_MIN;
        clipped = 1;
      }
    }

    /* Put garbage on lanes that are not valid, to show they are ignored */
    if (!valid) {
      value_i = uniform_int(ADC_MIN, ADC_MAX);
      value_q = uniform_int(ADC_MIN, ADC_MAX);
      clipped = 0;
    }

    adc_i[lane] = value_i;
    adc_q[lane] = value_q;
    if (clipped) overrange |= 1 << lane;
  }
  *adc_ovr = overrange;

  /* Retire responses that have ended */
  for (int index = 0; index < SHOT_SLOTS; index++) {
    struct shot *slot = &shots[index];
    if (slot->active && 4 * stamp >= slot->end_sample && stamp >= slot->gap_cycle + slot->gap_length)
      slot->active = 0;
  }

  /* Play the peers, or keep their ports quiet */
  for (int port = 0; port < EQR_STIM_PORTS; port++) {
    rx_valid[port] = 0;
    rx_data[port] = 0;
  }
  if (config.peers) config.peers(stamp, rx_valid, rx_data);

  ts_next = stamp + 1;
  if (jump_countdown > 0 && --jump_countdown == 0) eqr_stim_jump(jump_stamp);
}
