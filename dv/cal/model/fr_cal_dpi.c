/* ============================================================================
 * fr_cal_dpi.c
 * DPI-C entry points of the calibration engine model
 * ============================================================================
 */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "fr_cal_model.h"

#define MAX_SYMBOLS 128

/* The model with the ADC word that the next edge captures */
typedef struct {
  fr_cal_model *model;
  int           per_group;
  int           groups;
  int           word[MAX_SYMBOLS];
} cal_handle;

static fr_cal_apb_in bus_inputs(int psel, int penable, int pwrite, int paddr, int pwdata,
                                int pstrb) {
  fr_cal_apb_in apb;
  apb.psel = psel & 1;
  apb.penable = penable & 1;
  apb.pwrite = pwrite & 1;
  apb.paddr = (uint32_t)paddr;
  apb.pwdata = (uint32_t)pwdata;
  apb.pstrb = (uint32_t)pstrb & 0xFu;
  return apb;
}

/* ----------------------------------------------------------------------------
 * Instance
 * ------------------------------------------------------------------------- */
void *fr_cal_new(int symbols, int groups) {
  cal_handle *handle;
  fr_cal_model *model = fr_cal_model_new(symbols, groups);

  if (!model) return NULL;
  handle = (cal_handle *)calloc(1, sizeof *handle);
  if (!handle) {
    fr_cal_model_free(model);
    return NULL;
  }
  handle->model = model;
  handle->groups = groups;
  handle->per_group = symbols / groups;
  return handle;
}

void fr_cal_free(void *m) {
  cal_handle *handle = (cal_handle *)m;
  if (!handle) return;
  fr_cal_model_free(handle->model);
  free(handle);
}

void fr_cal_reset(void *m) {
  fr_cal_model_reset(((cal_handle *)m)->model);
}

/* ----------------------------------------------------------------------------
 * Edge and bus
 * ------------------------------------------------------------------------- */
void fr_cal_sample(void *m, int group, int index, int value) {
  cal_handle *handle = (cal_handle *)m;
  if (group < 0 || group >= handle->groups || index < 0 || index >= handle->per_group) return;
  handle->word[group * handle->per_group + index] = value;
}

void fr_cal_edge(void *m, int rst_n, int psel, int penable, int pwrite, int paddr, int pwdata,
                 int pstrb) {
  cal_handle *handle = (cal_handle *)m;
  fr_cal_apb_in apb = bus_inputs(psel, penable, pwrite, paddr, pwdata, pstrb);
  fr_cal_model_edge(handle->model, rst_n & 1, handle->word, &apb);
}

int fr_cal_respond(void *m, int psel, int penable, int pwrite, int paddr, int pwdata, int pstrb,
                   int *prdata, int *pslverr) {
  cal_handle *handle = (cal_handle *)m;
  fr_cal_apb_in apb = bus_inputs(psel, penable, pwrite, paddr, pwdata, pstrb);
  uint32_t data;
  int ready = fr_cal_model_respond(handle->model, &apb, &data, pslverr);
  *prdata = (int)data;
  return ready;
}

/* ----------------------------------------------------------------------------
 * State after the last edge
 * ------------------------------------------------------------------------- */
int fr_cal_code(void *m, int group) {
  return fr_cal_model_code(((cal_handle *)m)->model, group);
}

int fr_cal_peek(void *m, int addr) {
  int error;
  return (int)fr_cal_model_peek(((cal_handle *)m)->model, (uint32_t)addr, &error);
}

int fr_cal_peek_error(void *m, int addr) {
  int error;
  fr_cal_model_peek(((cal_handle *)m)->model, (uint32_t)addr, &error);
  return error;
}

int fr_cal_phase(void *m) {
  return fr_cal_model_phase(((cal_handle *)m)->model);
}

int fr_cal_updates(void *m) {
  return fr_cal_model_updates(((cal_handle *)m)->model);
}

int fr_cal_thresh(void *m, int group) {
  return fr_cal_model_thresh(((cal_handle *)m)->model, group);
}

int fr_cal_ready(void *m) {
  return fr_cal_model_ready(((cal_handle *)m)->model);
}

int fr_cal_dp_in_reset(void *m) {
  return fr_cal_model_dp_in_reset(((cal_handle *)m)->model);
}

int fr_cal_counter(void *m, int which) {
  return (int)fr_cal_model_counter(((cal_handle *)m)->model, which);
}

int fr_cal_last_count(void *m, int position) {
  return (int)fr_cal_model_last_count(((cal_handle *)m)->model, position);
}

int fr_cal_last_diff(void *m, int position) {
  return (int)fr_cal_model_last_diff(((cal_handle *)m)->model, position);
}

int fr_cal_block_count(void *m, int position) {
  return (int)fr_cal_model_block_count(((cal_handle *)m)->model, position);
}

/* Bits of the last edge's decide: 0 decided, 1 skipped, 2 frozen, 3 updated,
 * 4 tracking, 5 block start, and the saturations from bit 8 */
int fr_cal_event_bits(void *m) {
  const fr_cal_event *event = fr_cal_model_event(((cal_handle *)m)->model);
  return event->decided | event->skipped << 1 | event->frozen << 2 | event->updated << 3 |
         event->tracking << 4 | event->block_start << 5 | event->saturations << 8;
}
