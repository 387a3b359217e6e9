/* ============================================================================
 * fr_model_dpi.c
 * DPI-C entry points of the reference model
 * ============================================================================
 */
#include <stdio.h>
#include <stdlib.h>

#include "fr_core.h"
#include "fr_model.h"

typedef struct {
  fr_channel  channel;
  fr_rx_model rx;
} fr_model;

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

/* ----------------------------------------------------------------------------
 * Reference receiver
 * ------------------------------------------------------------------------- */
void fr_rx_reset(void *m) {
  fr_rx_model *rx = &((fr_model *)m)->rx;

  fr_rxm_reset(rx);
  rx->edge++;
}

int fr_rx_apb(void *m, int write, int addr, int wdata, int strb, int *rdata) {
  uint32_t data;
  int error = fr_rxm_apb(&((fr_model *)m)->rx, write, (uint32_t)addr, (uint32_t)wdata, (uint32_t)strb, &data);

  *rdata = (int)data;
  return error;
}

void fr_rx_edge(void *m) {
  fr_model *model = (fr_model *)m;

  fr_rxm_edge(&model->rx, model->channel.sample);
}

int fr_rx_valid(void *m) {
  return ((fr_model *)m)->rx.rx_valid;
}

int fr_rx_data(void *m, int chunk) {
  fr_rx_model *rx = &((fr_model *)m)->rx;

  if (chunk < 0 || chunk >= 2 * rx->symbols / 32 + (2 * rx->symbols % 32 != 0)) return 0;
  return (int)rx->rx_data[chunk];
}

int fr_rx_code(void *m) {
  return ((fr_model *)m)->rx.pi_code;
}

int fr_rx_pready(void *m) {
  return fr_rxm_pready(&((fr_model *)m)->rx);
}
