/* ============================================================================
 * fr_cal_bench.c
 * Scene, engine driver and numerics of the engine targets
 * ============================================================================
 */
#include "fr_cal_bench.h"

#include <math.h>
#include <stdio.h>
#include <string.h>
#include <time.h>

#include "fr_regs.h"

#define DESIGN_PASSES 4
#define SCENE_STREAM  0xCA15CE0000ull

/* 1.5 Q(3.82) is 1e-4 */
#define Q_TARGET      3.82

/* ----------------------------------------------------------------------------
 * Equalizer of the loss target
 * ------------------------------------------------------------------------- */
/* MMSE taps with the DFE taking lag 1. Symbols of mean square 5 make this
 * least squares on the combined response, with 16 sigma^2 / 5 added on the
 * diagonal for the noise. */
static void design(const fr_channel *channel, double sigma, double *tap, double *h1) {
  double matrix[FR_FFE_TAPS][FR_FFE_TAPS + 1];
  int first = -BENCH_CURSOR - channel->pulse_main;
  int last = FR_FFE_TAPS - 1 + FR_PULSE_TAPS - 1 - BENCH_CURSOR - channel->pulse_main;
  double lag_one = 0.0;

  memset(matrix, 0, sizeof matrix);
  for (int k = 0; k < FR_FFE_TAPS; k++) matrix[k][k] = 16.0 * sigma * sigma / 5.0;
  for (int lag = first; lag <= last; lag++) {
    double row[FR_FFE_TAPS];
    if (lag == 1) continue;
    for (int k = 0; k < FR_FFE_TAPS; k++) {
      int j = lag - k + BENCH_CURSOR + channel->pulse_main;
      row[k] = (j >= 0 && j < FR_PULSE_TAPS) ? 4.0 * channel->pulse[j] : 0.0;
    }
    for (int a = 0; a < FR_FFE_TAPS; a++) {
      for (int b = 0; b < FR_FFE_TAPS; b++) matrix[a][b] += row[a] * row[b];
      if (lag == 0) matrix[a][FR_FFE_TAPS] += row[a] * FR_LEVEL_UNIT;
    }
  }
  fr_solve_taps(matrix, tap);

  for (int k = 0; k < FR_FFE_TAPS; k++) {
    int j = 1 - k + BENCH_CURSOR + channel->pulse_main;
    if (j >= 0 && j < FR_PULSE_TAPS) lag_one += 4.0 * tap[k] * channel->pulse[j];
  }
  *h1 = lag_one / FR_LEVEL_UNIT;
}

static double pulse_power(const fr_channel *channel) {
  double power = 0.0;

  for (int j = 0; j < FR_PULSE_TAPS; j++) power += channel->pulse[j] * channel->pulse[j];
  return power;
}

/* SNR at which noise alone gives a SER of 1e-4 after the FFE */
static double predicted_snr(const fr_channel *channel, const double *tap) {
  double noise_gain = 0.0;

  for (int k = 0; k < FR_FFE_TAPS; k++) noise_gain += 16.0 * tap[k] * tap[k];
  return 10.0 * log10(5.0 * pulse_power(channel) * Q_TARGET * Q_TARGET * noise_gain /
                      (FR_LEVEL_UNIT * FR_LEVEL_UNIT));
}

static void equalizer(bench_scene *scene) {
  const fr_channel *channel = &scene->channel;
  double tap[FR_FFE_TAPS];
  double h1;
  double largest = 0.0;
  fr_fix_set *fix = &scene->fix;
  double design_snr;
  int shift = 0;

  memset(tap, 0, sizeof tap);
  design(channel, 0.0, tap, &h1);
  for (int pass = 0; pass < DESIGN_PASSES; pass++) {
    design_snr = predicted_snr(channel, tap);
    design(channel, sqrt(5.0 * pulse_power(channel) / pow(10.0, design_snr / 10.0)), tap, &h1);
  }

  memset(fix, 0, sizeof *fix);
  for (int k = 0; k < FR_FFE_TAPS; k++) largest = fmax(largest, fabs(tap[k]));
  while (shift < 15 && largest * (1 << (shift + 1)) < 127.5) shift++;
  for (int k = 0; k < FR_FFE_TAPS; k++) fix->tap[k] = (int)lround(tap[k] * (1 << shift));
  fix->shift = shift;
  fix->cursor = BENCH_CURSOR;
  fix->h1 = (int)fmin(127.0, fmax(-128.0, (double)lround(h1 * 128.0)));
  fix->agc = 128;
  fix->thresh[0] = -BENCH_THRESHOLD;
  fix->thresh[2] = BENCH_THRESHOLD;
}

/* Trims that undo the drawn gain and offset, as software would set them */
static void trims(bench_scene *scene) {
  for (int g = 0; g < BENCH_GROUPS; g++) {
    scene->fix.order[g] = scene->order[g];
    scene->fix.trim_gain[g] = (int)lround(128.0 / scene->gain[g]);
    scene->fix.trim_offset[g] = (int)lround(4.0 * scene->offset[g]);
  }
}

static void encode(const fr_fix_set *fix, fr_dp_regs *regs) {
  fr_dp_regs_reset(regs, BENCH_GROUPS);
  regs->order = bench_order_word(fix->order);
  for (int g = 0; g < BENCH_GROUPS; g++)
    regs->trim[g] = ((uint32_t)fix->trim_gain[g] << FR_TRIM_GAIN_SHIFT) |
                    (((uint32_t)fix->trim_offset[g] & 0xFFu) << FR_TRIM_OFFSET_SHIFT);
  regs->tap_lo = 0;
  regs->tap_hi = 0;
  for (int k = 0; k < FR_FFE_TAPS; k++) {
    uint32_t field = ((uint32_t)fix->tap[k] & 0xFFu) << FR_FFE_TAP_SHIFT(k);
    if (k < 4)
      regs->tap_lo |= field;
    else
      regs->tap_hi |= field;
  }
  regs->ffe_ctrl = ((uint32_t)fix->shift << FR_FFE_CTRL_SHIFT_SHIFT) |
                   ((uint32_t)fix->cursor << FR_FFE_CTRL_CURSOR_SHIFT);
  regs->dfe = (uint32_t)fix->h1 & FR_DFE_H1_MASK;
  regs->thresh = 0;
  for (int j = 0; j < 3; j++) regs->thresh |= ((uint32_t)fix->thresh[j] & 0xFFu) << FR_THRESH_SHIFT(j);
  regs->agc = (uint32_t)fix->agc;
}

/* ----------------------------------------------------------------------------
 * Scene
 * ------------------------------------------------------------------------- */
uint32_t bench_order_word(const int *order) {
  uint32_t word = 0;

  for (int g = 0; g < BENCH_GROUPS; g++) word |= (uint32_t)order[g] << FR_CAL_ORDER_SHIFT(g);
  return word;
}

int bench_scene_load(bench_scene *scene, const char *path, int seed, double snr_db) {
  fr_random random;
  fr_fix_set check;
  fr_channel *channel = &scene->channel;

  memset(scene, 0, sizeof *scene);
  scene->seed = seed;
  fr_channel_init(channel, BENCH_SYMBOLS, BENCH_GROUPS, (uint32_t)seed);
  if (fr_scenario_load(channel, path)) {
    printf("cannot load %s\n", path);
    return 1;
  }
  if (!isnan(snr_db)) fr_channel_key(channel, "snr_db", -1, snr_db);

  /* interleave, mismatch and skews of the seed */
  fr_random_seed(&random, SCENE_STREAM + (uint64_t)seed);
  for (int g = 0; g < BENCH_GROUPS; g++) scene->order[g] = g;
  for (int g = BENCH_GROUPS - 1; g > 0; g--) {
    int other = (int)(fr_random_next(&random) % (uint64_t)(g + 1));
    int held = scene->order[g];
    scene->order[g] = scene->order[other];
    scene->order[other] = held;
  }
  for (int g = 0; g < BENCH_GROUPS; g++) {
    scene->gain[g] = 1.0 + BENCH_GAIN * (2.0 * fr_random_uniform(&random) - 1.0);
    scene->offset[g] = BENCH_OFFSET * (2.0 * fr_random_uniform(&random) - 1.0);
    scene->drawn_skew[g] = BENCH_SKEW * (2.0 * fr_random_uniform(&random) - 1.0);
    fr_channel_key(channel, "afe_order", g, scene->order[g]);
    fr_channel_key(channel, "adc_gain", g, scene->gain[g]);
    fr_channel_key(channel, "adc_offset", g, scene->offset[g]);
  }

  /* receiver and its lock phase, with no skew */
  equalizer(scene);
  trims(scene);
  encode(&scene->fix, &scene->regs);
  fr_fix_set_decode(&check, &scene->regs, BENCH_GROUPS);
  if (memcmp(&check, &scene->fix, sizeof check)) {
    printf("receiver settings do not encode\n");
    return 1;
  }
  scene->lock_phase = fr_true_phase(channel, &scene->regs);
  if (isnan(scene->lock_phase)) {
    printf("no lock phase on %s\n", path);
    return 1;
  }
  bench_scene_skew(scene, NULL, 0.0);
  return 0;
}

void bench_scene_skew(bench_scene *scene, const double *skew, double phase_offset) {
  double mean = 0.0;

  for (int g = 0; g < BENCH_GROUPS; g++) {
    scene->skew[g] = skew ? skew[g] : 0.0;
    mean += scene->skew[g] / BENCH_GROUPS;
    fr_channel_key(&scene->channel, "adc_skew", g, scene->skew[g]);
  }
  fr_channel_key(&scene->channel, "delay", -1, scene->lock_phase + phase_offset - mean);
}

/* ----------------------------------------------------------------------------
 * Engine on the channel
 * ------------------------------------------------------------------------- */
static void drive_step(bench_drive *drive, int rst_n) {
  fr_channel_skew_code(drive->channel, drive->code_before);
  fr_channel_step(drive->channel, 0);
  fr_cal_model_edge(drive->engine, rst_n, drive->channel->sample, NULL);
  memcpy(drive->code_before, drive->code, sizeof drive->code);
  for (int g = 0; g < BENCH_GROUPS; g++) drive->code[g] = fr_cal_model_code(drive->engine, g);
}

int bench_drive_write(bench_drive *drive, uint32_t addr, uint32_t data) {
  int error = fr_cal_model_write(drive->engine, addr, data);

  drive_step(drive, 1);
  drive->clock++;
  drive->errors += error;
  return error;
}

int bench_drive_start(bench_drive *drive, fr_channel *channel, const int *order, const uint32_t *setting,
                      int count, uint32_t ctrl) {
  memset(drive, 0, sizeof *drive);
  drive->channel = channel;
  drive->engine = fr_cal_model_new(BENCH_SYMBOLS, BENCH_GROUPS);
  if (!drive->engine) return 1;

  /* rst_n low for two edges, then the two edges of its synchronizer */
  for (int i = 0; i < 2; i++) drive_step(drive, 0);
  for (int i = 0; i < 2; i++) drive_step(drive, 1);
  if (!fr_cal_model_ready(drive->engine)) drive->errors++;

  bench_drive_write(drive, FR_CAL_ORDER, bench_order_word(order));
  for (int i = 0; i < count; i++) bench_drive_write(drive, setting[2 * i], setting[2 * i + 1]);
  bench_drive_write(drive, FR_CAL_CTRL, ctrl);
  drive->clock = 0;
  return drive->errors;
}

void bench_drive_edge(bench_drive *drive) {
  drive_step(drive, 1);
  drive->clock++;
}

void bench_drive_free(bench_drive *drive) {
  fr_cal_model_free(drive->engine);
  drive->engine = NULL;
}

void bench_residuals(const fr_channel *channel, double *residual) {
  double mean = 0.0;

  for (int g = 0; g < BENCH_GROUPS; g++) mean += fr_channel_instant(channel, g) / BENCH_GROUPS;
  for (int g = 0; g < BENCH_GROUPS; g++) residual[g] = fr_channel_instant(channel, g) - mean;
}

/* ----------------------------------------------------------------------------
 * Eigenvalues
 * ------------------------------------------------------------------------- */
/* Reduction to Hessenberg form by stabilized elimination, then single-shift
 * complex QR with Wilkinson shifts on the active block */
int bench_eigenvalues(int n, const double matrix[BENCH_GROUPS][BENCH_GROUPS], double complex *value) {
  double complex h[BENCH_GROUPS][BENCH_GROUPS];
  double complex c[BENCH_GROUPS];
  double complex s[BENCH_GROUPS];
  int high = n - 1;
  int iterations = 0;

  for (int i = 0; i < n; i++)
    for (int j = 0; j < n; j++) h[i][j] = matrix[i][j];

  /* Hessenberg form */
  for (int m = 1; m < n - 1; m++) {
    int pivot = m;
    for (int i = m + 1; i < n; i++)
      if (cabs(h[i][m - 1]) > cabs(h[pivot][m - 1])) pivot = i;
    if (pivot != m) {
      for (int j = 0; j < n; j++) {
        double complex held = h[pivot][j];
        h[pivot][j] = h[m][j];
        h[m][j] = held;
      }
      for (int i = 0; i < n; i++) {
        double complex held = h[i][pivot];
        h[i][pivot] = h[i][m];
        h[i][m] = held;
      }
    }
    if (h[m][m - 1] == 0.0) continue;
    for (int i = m + 1; i < n; i++) {
      double complex factor = h[i][m - 1] / h[m][m - 1];
      if (factor == 0.0) continue;
      for (int j = 0; j < n; j++) h[i][j] -= factor * h[m][j];
      for (int j = 0; j < n; j++) h[j][m] += factor * h[j][i];
    }
  }
  for (int i = 2; i < n; i++)
    for (int j = 0; j < i - 1; j++) h[i][j] = 0.0;

  /* QR on the trailing unreduced block */
  while (high >= 0) {
    int low = high;
    double complex shift;

    while (low > 0) {
      double scale = cabs(h[low][low]) + cabs(h[low - 1][low - 1]);
      if (scale == 0.0) scale = 1.0;
      if (cabs(h[low][low - 1]) <= 1e-15 * scale) break;
      low--;
    }
    if (low == high) {
      value[high] = h[high][high];
      high--;
      iterations = 0;
      continue;
    }
    if (low > 0) h[low][low - 1] = 0.0;
    if (++iterations > 300) return 1;

    /* eigenvalue of the trailing 2 x 2 nearer its last diagonal entry */
    {
      double complex a = h[high - 1][high - 1];
      double complex b = h[high - 1][high];
      double complex d = h[high][high];
      double complex e = h[high][high - 1];
      double complex half = 0.5 * (a - d);
      double complex root = csqrt(half * half + b * e);
      double complex one = d - b * e / (half + root);
      double complex other = d - b * e / (half - root);
      if (half + root == 0.0)
        shift = other;
      else if (half - root == 0.0)
        shift = one;
      else
        shift = cabs(one - d) < cabs(other - d) ? one : other;
      if (iterations % 20 == 0) shift = d + cabs(e);
    }

    for (int i = low; i <= high; i++) h[i][i] -= shift;
    for (int k = low; k < high; k++) {
      double complex x = h[k][k];
      double complex y = h[k + 1][k];
      double r = sqrt(creal(x * conj(x)) + creal(y * conj(y)));
      c[k] = r == 0.0 ? 1.0 : x / r;
      s[k] = r == 0.0 ? 0.0 : y / r;
      for (int j = k; j <= high; j++) {
        double complex top = h[k][j];
        double complex bottom = h[k + 1][j];
        h[k][j] = conj(c[k]) * top + conj(s[k]) * bottom;
        h[k + 1][j] = -s[k] * top + c[k] * bottom;
      }
    }
    for (int k = low; k < high; k++) {
      int last = k + 2 < high ? k + 2 : high;
      for (int i = low; i <= last; i++) {
        double complex left = h[i][k];
        double complex right = h[i][k + 1];
        h[i][k] = left * c[k] + right * s[k];
        h[i][k + 1] = -left * conj(s[k]) + right * conj(c[k]);
      }
    }
    for (int i = low; i <= high; i++) h[i][i] += shift;
  }
  return 0;
}

/* ----------------------------------------------------------------------------
 * Singular values
 * ------------------------------------------------------------------------- */
/* Cyclic Jacobi on the transpose of the matrix times the matrix */
void bench_singular_values(int n, const double matrix[BENCH_GROUPS][BENCH_GROUPS], double *value) {
  double a[BENCH_GROUPS][BENCH_GROUPS];

  for (int i = 0; i < n; i++)
    for (int j = 0; j < n; j++) {
      a[i][j] = 0.0;
      for (int k = 0; k < n; k++) a[i][j] += matrix[k][i] * matrix[k][j];
    }

  for (int sweep = 0; sweep < 100; sweep++) {
    double off = 0.0;
    for (int p = 0; p < n; p++)
      for (int q = p + 1; q < n; q++) off += a[p][q] * a[p][q];
    if (off < 1e-30) break;

    for (int p = 0; p < n; p++) {
      for (int q = p + 1; q < n; q++) {
        double theta;
        double t;
        double cosine;
        double sine;
        if (fabs(a[p][q]) < 1e-300) continue;
        theta = (a[q][q] - a[p][p]) / (2.0 * a[p][q]);
        t = (theta >= 0.0 ? 1.0 : -1.0) / (fabs(theta) + sqrt(theta * theta + 1.0));
        cosine = 1.0 / sqrt(t * t + 1.0);
        sine = t * cosine;
        for (int k = 0; k < n; k++) {
          double kp = a[k][p];
          double kq = a[k][q];
          a[k][p] = cosine * kp - sine * kq;
          a[k][q] = sine * kp + cosine * kq;
        }
        for (int k = 0; k < n; k++) {
          double pk = a[p][k];
          double qk = a[q][k];
          a[p][k] = cosine * pk - sine * qk;
          a[q][k] = sine * pk + cosine * qk;
        }
      }
    }
  }

  for (int i = 0; i < n; i++) value[i] = sqrt(fabs(a[i][i]));
  for (int i = 0; i < n; i++)
    for (int j = i + 1; j < n; j++)
      if (value[j] > value[i]) {
        double held = value[i];
        value[i] = value[j];
        value[j] = held;
      }
}

double bench_seconds(void) {
  return (double)clock() / CLOCKS_PER_SEC;
}
