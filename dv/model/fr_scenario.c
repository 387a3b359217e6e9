/* ============================================================================
 * fr_scenario.c
 * Scenario file and key parser
 * ============================================================================
 */
#include <ctype.h>
#include <errno.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fr_core.h"

#define LINE_LENGTH 1024
#define NAME_LENGTH 64

/* ----------------------------------------------------------------------------
 * Keys
 * ------------------------------------------------------------------------- */
static int split_key(const char *key, char *name, int *index) {
  const char *open = strchr(key, '[');
  size_t length = open ? (size_t)(open - key) : strlen(key);
  char *end;

  if (length == 0 || length >= NAME_LENGTH) return -1;
  memcpy(name, key, length);
  name[length] = '\0';
  *index = -1;
  if (!open) return 0;

  errno = 0;
  long value = strtol(open + 1, &end, 10);
  if (errno || end == open + 1 || strcmp(end, "]") || value < 0 || value > 1000) return -1;
  *index = (int)value;
  return 0;
}

int fr_scenario_set(fr_channel *channel, const char *key, double value) {
  char name[NAME_LENGTH];
  int index;

  if (split_key(key, name, &index)) return -1;
  if (fr_channel_array_key(name) && index < 0) return -1;
  return fr_channel_key(channel, name, index, value) == 0 ? 0 : -1;
}

/* ----------------------------------------------------------------------------
 * Files
 * ------------------------------------------------------------------------- */
static char *trim(char *text) {
  char *end;

  while (isspace((unsigned char)*text)) text++;
  end = text + strlen(text);
  while (end > text && isspace((unsigned char)end[-1])) *--end = '\0';
  return text;
}

static int parse_line(fr_channel *channel, char *line) {
  char name[NAME_LENGTH];
  char *equals = strchr(line, '=');
  char *key;
  char *item;
  char *next;
  int index;
  int count = 0;

  if (!equals) return -1;
  *equals = '\0';
  key = trim(line);
  if (split_key(key, name, &index)) return -1;
  if (fr_channel_array_key(name) && index < 0) fr_channel_key(channel, name, -2, 0.0);

  for (item = equals + 1; item; item = next) {
    char *comma = strchr(item, ',');
    char *text;
    char *end;
    double value;

    next = NULL;
    if (comma) {
      *comma = '\0';
      next = comma + 1;
    }
    text = trim(item);
    errno = 0;
    value = strtod(text, &end);
    if (errno || end == text || *trim(end) != '\0') return -1;

    if (fr_channel_array_key(name) && index < 0) {
      if (fr_channel_key(channel, name, count, value)) return -1;
    } else {
      if (count > 0 || fr_channel_key(channel, name, index, value)) return -1;
    }
    count++;
  }
  return count > 0 ? 0 : -1;
}

int fr_scenario_load(fr_channel *channel, const char *path) {
  FILE *file = fopen(path, "r");
  char line[LINE_LENGTH];
  int number = 0;
  int seen = 0;

  if (!file) {
    fprintf(stderr, "fr_model: cannot open %s\n", path);
    return -1;
  }

  while (fgets(line, sizeof line, file)) {
    char *hash = strchr(line, '#');
    char *text;

    number++;
    if (hash) *hash = '\0';
    text = trim(line);
    if (*text == '\0') continue;
    if (parse_line(channel, text)) {
      fprintf(stderr, "fr_model: %s:%d: bad or unknown key\n", path, number);
      fclose(file);
      return -1;
    }
  }
  fclose(file);

  /* interleave order */
  for (int g = 0; g < channel->groups; g++) seen |= 1 << channel->afe_order[g];
  if (seen != (1 << channel->groups) - 1) {
    fprintf(stderr, "fr_model: %s: afe_order is not a permutation\n", path);
    return -1;
  }
  return 0;
}
