/* ============================================================================
 * fr_model_dpi.c
 * DPI-C entry points of the reference model
 * ============================================================================
 */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "fr_core.h"
#include "fr_model.h"

/* ----------------------------------------------------------------------------
 * Instance and scenario
 * ------------------------------------------------------------------------- */
void *fr_model_new(int symbols, int groups, int seed) {
  fr_model *model;

  if (groups < 1 || groups > FR_MAX_GROUPS || symbols < groups || symbols > FR_MAX_SYMBOLS ||
      symbols % groups != 0) {
    fprintf(stderr, "fr_model: unsupported size of %d symbols in %d groups\n", symbols, groups);
    return NULL;
  }

  model = (fr_model *)calloc(1, sizeof *model);
  if (!model) return NULL;
  fr_channel_init(&model->channel, symbols, groups, (uint32_t)seed);
  fr_rxm_init(&model->rx, symbols, groups);
  return model;
}

int fr_model_load(void *m, const char *path) {
  return fr_scenario_load(&((fr_model *)m)->channel, path);
}

int fr_model_set(void *m, const char *key, double value) {
  return fr_scenario_set(&((fr_model *)m)->channel, key, value);
}

/* ----------------------------------------------------------------------------
 * AFE
 * ------------------------------------------------------------------------- */
void fr_afe_step(void *m, int code) {
  fr_channel_step(&((fr_model *)m)->channel, code);
}

int fr_afe_sample(void *m, int group, int index) {
  fr_channel *channel = &((fr_model *)m)->channel;
  int per_group = channel->symbols / channel->groups;

  if (group < 0 || group >= channel->groups || index < 0 || index >= per_group) return 0;
  return channel->sample[group * per_group + index];
}

long long fr_afe_symbol(void *m, int slot) {
  fr_channel *channel = &((fr_model *)m)->channel;

  if (slot < 0 || slot >= channel->symbols) return -1;
  return (long long)channel->slot_symbol[slot];
}

long long fr_afe_lost(void *m) {
  return (long long)((fr_model *)m)->channel.backward_slips;
}

/* ----------------------------------------------------------------------------
 * Skew trim
 * ------------------------------------------------------------------------- */
void fr_afe_skew_code(void *m, int group, int code) {
  fr_channel *channel = &((fr_model *)m)->channel;
  int codes[FR_MAX_GROUPS];

  if (group < 0 || group >= channel->groups) return;
  for (int g = 0; g < channel->groups; g++) codes[g] = channel->skew_pending[g];
  codes[group] = code;
  fr_channel_skew_code(channel, codes);
}

int fr_afe_skew_applied(void *m, int group) {
  fr_channel *channel = &((fr_model *)m)->channel;

  if (group < 0 || group >= channel->groups) return 0;
  return fr_channel_skew_applied(channel, group);
}

double fr_afe_instant(void *m, int group) {
  fr_channel *channel = &((fr_model *)m)->channel;

  if (group < 0 || group >= channel->groups) return NAN;
  return fr_channel_instant(channel, group);
}

/* ----------------------------------------------------------------------------
 * Sampling phase
 * ------------------------------------------------------------------------- */
static double wrap(double phase) {
  return phase - floor(phase + 0.5);
}

double fr_model_true_phase(void *m) {
  fr_model *model = (fr_model *)m;

  model->true_phase = fr_true_phase(&model->channel, &model->rx.active);
  model->true_phase_known = 1;
  return model->true_phase;
}

static double true_phase(fr_model *model) {
  if (!model->true_phase_known) fr_model_true_phase(model);
  return model->true_phase;
}

double fr_afe_phase_error(void *m) {
  fr_model *model = (fr_model *)m;
  fr_channel *channel = &model->channel;
  double sum = 0.0;

  for (int slot = 0; slot < channel->symbols; slot++) sum += channel->slot_phase[slot];
  return wrap(sum / channel->symbols - true_phase(model));
}

double fr_afe_slot_phase_error(void *m, int slot) {
  fr_model *model = (fr_model *)m;

  if (slot < 0 || slot >= model->channel.symbols) return NAN;
  return wrap(model->channel.slot_phase[slot] - true_phase(model));
}

/* ----------------------------------------------------------------------------
 * Reference receiver
 * ------------------------------------------------------------------------- */
void fr_rx_reset(void *m) {
  fr_model *model = (fr_model *)m;

  fr_rxm_reset(&model->rx);
  fr_channel_restart(&model->channel);
  model->rx.edge++;
}

int fr_rx_apb(void *m, int write, int addr, int wdata, int strb, int *rdata) {
  uint32_t data;
  int error = fr_rxm_apb(&((fr_model *)m)->rx, write, (uint32_t)addr, (uint32_t)wdata, (uint32_t)strb, &data);

  *rdata = (int)data;
  return error;
}

void fr_rx_edge(void *m) {
  fr_model *model = (fr_model *)m;

  fr_rxm_edge(&model->rx, model->channel.sample, model->channel.sample_symbol);
}

int fr_rx_valid(void *m) {
  return ((fr_model *)m)->rx.rx_valid;
}

int fr_rx_data(void *m, int chunk) {
  fr_rx_model *rx = &((fr_model *)m)->rx;

  if (chunk < 0 || chunk >= 2 * rx->symbols / 32 + (2 * rx->symbols % 32 != 0)) return 0;
  return (int)rx->rx_data[chunk];
}

long long fr_rx_symbol(void *m, int slot) {
  fr_rx_model *rx = &((fr_model *)m)->rx;

  if (slot < 0 || slot >= rx->symbols || !rx->rx_valid) return -1;
  return (long long)rx->rx_symbol[slot];
}

int fr_rx_code(void *m) {
  return ((fr_model *)m)->rx.pi_code;
}

int fr_rx_pready(void *m) {
  return fr_rxm_pready(&((fr_model *)m)->rx);
}

int fr_rx_apb_wait(void *m, int write, int addr) {
  return fr_rxm_apb_wait(&((fr_model *)m)->rx, write, (uint32_t)addr);
}

/* One field of the loop update at the last edge, in the order of
 * fr_loop_trace, or 0 for a field that does not exist */
int fr_rx_loop_trace(void *m, int field) {
  const fr_loop_trace *trace = &((fr_model *)m)->rx.loop_trace;
  const int fields[] = {trace->update, trace->valid, trace->nrz, trace->open, trace->held,
                        trace->ended, trace->run, trace->sign, trace->vote, trace->switching};

  if (field < 0 || field >= (int)(sizeof fields / sizeof fields[0])) return 0;
  return fields[field];
}
