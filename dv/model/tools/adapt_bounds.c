// Adaptation loop bounds

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_chan.h"
#include "mk_model_dadapt.h"
#include "mk_model_front.h"

// Equalizer case, as in the eq_lms test
#define EQ_CHANNEL_TAPS 5
#define EQ_CURSOR 2
#define EQ_AMPLITUDE 24.0
#define EQ_SIGMA 1.0
#define EQ_CENTRE_START 171
#define EQ_G1 38
#define EQ_G2 13
#define EQ_LEAD 16
#define EQ_WINDOW 4096
#define EQ_SET 2
#define EQ_JOINT_G1 30
#define EQ_JOINT_G2 8
static const double eq_channel[EQ_CHANNEL_TAPS] = {0.05, 0.25, 1.0, 0.6, 0.2};

// Detector case, as in the det_adapt test
#define DET_G1 32
#define DET_RHO 0.5
#define DET_SIGMA 3.0
#define DET_P1 32
#define DET_SET 4
#define DET_TAPS (DADAPT_CONDS * 3)

#define SEED_BITS 0xadb0a001u
#define SEED_NOISE 0xadb0b002u

static void fail(const char *text) {
  fprintf(stderr, "adapt_bounds: %s\n", text);
  exit(2);
}

static void set_bits(front_row_t *rows, int low, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    if ((value >> i) & 1) rows[bit / 128].word[(bit % 128) / 32] |= 1u << (bit % 32);
  }
}

// Solve the normal equations in place by Gaussian elimination with partial pivoting
static void solve(int n, double *matrix, double *vector) {
  for (int col = 0; col < n; col++) {
    int pivot = col;
    for (int row = col + 1; row < n; row++) {
      if (fabs(matrix[row * n + col]) > fabs(matrix[pivot * n + col])) pivot = row;
    }
    if (fabs(matrix[pivot * n + col]) < 1e-9) fail("singular normal equations");
    for (int k = 0; k < n; k++) {
      double swap = matrix[col * n + k];
      matrix[col * n + k] = matrix[pivot * n + k];
      matrix[pivot * n + k] = swap;
    }
    double swap = vector[col];
    vector[col] = vector[pivot];
    vector[pivot] = swap;
    for (int row = col + 1; row < n; row++) {
      double factor = matrix[row * n + col] / matrix[col * n + col];
      for (int k = col; k < n; k++) matrix[row * n + k] -= factor * matrix[col * n + k];
      vector[row] -= factor * vector[col];
    }
  }
  for (int row = n - 1; row >= 0; row--) {
    double sum = vector[row];
    for (int k = row + 1; k < n; k++) sum -= matrix[row * n + k] * vector[k];
    vector[row] = sum / matrix[row * n + row];
  }
}

static int run_eq(int mu_fir, int mu_target, int joint) {
  int adapt_beats = 1 << (27 - mu_fir);
  int gate_beats = adapt_beats + EQ_WINDOW;
  int beats = EQ_LEAD + gate_beats + 2;
  int bits = beats * FRONT_LANES;
  const char *name = joint ? "joint" : "eq";
  int g1 = joint ? EQ_JOINT_G1 : EQ_G1;
  int g2 = joint ? EQ_JOINT_G2 : EQ_G2;
  int regressors = joint ? FRONT_TAPS + 2 : FRONT_TAPS;
  printf("adapt_bounds: %s MU_FIR %d MU_TARGET %d, %d beats of adaptation, %d beats measured\n", name,
         mu_fir, mu_target, adapt_beats, EQ_WINDOW);

  // Draw the bits and the one reader's samples
  chan_rng_t bit_rng, noise_rng;
  chan_rng_seed(&bit_rng, SEED_BITS ^ (uint64_t)(mu_fir + 32 * joint));
  chan_rng_seed(&noise_rng, SEED_NOISE ^ (uint64_t)(mu_fir + 32 * joint));
  int *symbol = malloc(sizeof(int) * (size_t)(bits + 8));
  int *sample = malloc(sizeof(int) * (size_t)bits);
  if (symbol == NULL || sample == NULL) fail("out of memory");
  for (int k = 0; k < bits + 8; k++) symbol[k] = 2 * (int)chan_rng_bits(&bit_rng, 1) - 1;
  for (int n = 0; n < bits; n++) {
    double clean = 0.0;
    for (int i = 0; i < EQ_CHANNEL_TAPS; i++) {
      int k = n + EQ_CURSOR - i;
      clean += eq_channel[i] * (k >= 0 ? symbol[k] : 1);
    }
    double value = EQ_AMPLITUDE * clean + EQ_SIGMA * chan_rng_gauss(&noise_rng);
    int q = (int)floor(value + 0.5);
    sample[n] = q < -128 ? -128 : (q > 127 ? 127 : q);
  }

  // Broadcast rows 4 to 8: one centre tap, frozen target, the step under test
  front_row_t rows[5];
  memset(rows, 0, sizeof(rows));
  set_bits(rows, 12 * 8, 12, EQ_CENTRE_START);
  set_bits(&rows[3], 0, 8, (uint32_t)g1 & 0xff);
  set_bits(&rows[3], 8, 8, (uint32_t)g2 & 0xff);
  set_bits(&rows[4], 0, 4, (uint32_t)mu_fir);
  set_bits(&rows[4], 4, 4, (uint32_t)mu_target);
  set_bits(&rows[4], 9, 1, joint ? 0 : 1);
  set_bits(&rows[4], 10, 7, 127);
  set_bits(&rows[4], 17, 7, 127);
  static front_eq_t eq;
  front_eq_reset(&eq, 1);
  for (int k = 0; k < 5; k++) front_eq_row_from(&eq, FRONT_ROW_FIR + k, &rows[k], EQ_SET, 0);
  eq.adapt_enable = 1;

  // Run the gate and keep the slicer error of every bit of the window. The target in use before
  // a beat's call is the one its slicer uses, which the decisions confirm.
  int window_first = EQ_LEAD + adapt_beats;
  double energy_sum = 0.0;
  int past[2] = {-1, -1};
  int wrong = 0;
  int out_count = 0;
  int seen = 0;
  for (int b = 0; b < beats; b++) {
    int x[FRONT_READERS][FRONT_LANES];
    memset(x, 0, sizeof(x));
    for (int lane = 0; lane < FRONT_LANES; lane++) x[0][lane] = sample[b * FRONT_LANES + lane];
    front_mark_t mark;
    memset(&mark, 0, sizeof(mark));
    mark.start = b == EQ_LEAD;
    mark.stop = b == EQ_LEAD + gate_beats + 1;
    mark.set = EQ_SET;
    mark.record = 3;
    int slicer_g1 = eq.current.g1;
    int slicer_g2 = eq.current.g2;
    front_eq_beat_t out;
    front_energy_t energy[4];
    int energy_count = 0;
    if (!front_eq_beat(&eq, x, 0, &mark, &out, energy, &energy_count)) continue;
    int m = out_count++;
    int measured = m >= window_first && m < window_first + EQ_WINDOW;
    if (measured && (!out.y_known || !out.bits_known)) fail("an output beat depends on state before the gate");
    for (int lane = 0; lane < FRONT_LANES; lane++) {
      int k = 8 * m + lane;
      int decided = 2 * ((out.bits >> lane) & 1) - 1;
      if (measured) {
        int slice = 4 * out.y[lane] >= slicer_g1 * past[0] + slicer_g2 * past[1] ? 1 : -1;
        if (slice != decided) fail("a decision disagrees with the target in use");
        if (decided != symbol[k]) wrong++;
        double error = 4.0 * out.y[lane] - 64.0 * decided - slicer_g1 * past[0] - slicer_g2 * past[1];
        energy_sum += error * error;
        seen++;
      }
      past[1] = past[0];
      past[0] = decided;
    }
  }
  if (seen != EQ_WINDOW * FRONT_LANES) fail("the window is incomplete");

  // Least squares over the same bits with real taps, w = h / 64 in units of e, and with the
  // target's free taps when it adapts
  double normal[(FRONT_TAPS + 2) * (FRONT_TAPS + 2)];
  double right[FRONT_TAPS + 2];
  double row[FRONT_TAPS + 2];
  memset(normal, 0, sizeof(normal));
  memset(right, 0, sizeof(right));
  int first_bit = 8 * window_first;
  for (int k = first_bit; k < first_bit + seen; k++) {
    double wanted = joint ? 64.0 * symbol[k] : 64.0 * symbol[k] + g1 * symbol[k - 1] + g2 * symbol[k - 2];
    for (int i = 0; i < FRONT_TAPS; i++) row[i] = sample[k + 8 - i];
    row[FRONT_TAPS] = -symbol[k - 1];
    row[FRONT_TAPS + 1] = -symbol[k - 2];
    for (int i = 0; i < regressors; i++) {
      right[i] += row[i] * wanted;
      for (int j = 0; j < regressors; j++) normal[i * regressors + j] += row[i] * row[j];
    }
  }
  solve(regressors, normal, right);
  double minimum_sum = 0.0;
  for (int k = first_bit; k < first_bit + seen; k++) {
    double wanted = joint ? 64.0 * symbol[k] : 64.0 * symbol[k] + g1 * symbol[k - 1] + g2 * symbol[k - 2];
    double fitted = 0.0;
    for (int i = 0; i < FRONT_TAPS; i++) fitted += right[i] * sample[k + 8 - i];
    if (joint) fitted -= right[FRONT_TAPS] * symbol[k - 1] + right[FRONT_TAPS + 1] * symbol[k - 2];
    minimum_sum += (fitted - wanted) * (fitted - wanted);
  }
  double energy = energy_sum / seen;
  double minimum = minimum_sum / seen;

  // Bound from the misadjustment, the fit's own excess and the two roundings
  double power = EQ_AMPLITUDE * EQ_AMPLITUDE * 1.465 + EQ_SIGMA * EQ_SIGMA + 1.0 / 12.0;
  double mu = ldexp(1.0, -(33 - mu_fir));
  double misadjustment = mu * FRONT_TAPS * power / 2.0;
  double rounding = 16.0 / 12.0 + FRONT_TAPS * power / (12.0 * 4096.0);
  if (joint) {
    misadjustment += ldexp(1.0, -(25 - mu_target));
    rounding += 2.0 / 12.0;
  }
  double bound = (1.0 + 2.0 * misadjustment + (double)regressors / seen) * minimum + 2.0 * rounding;
  printf("adapt_bounds: %s MU_FIR %d, %d wrong decisions in the window\n", name, mu_fir, wrong);
  if (joint) {
    printf("adapt_bounds: %s MU_FIR %d, least-squares target [1, %.2f/64, %.2f/64], final [1, %d/64, %d/64]\n",
           name, mu_fir, right[FRONT_TAPS], right[FRONT_TAPS + 1], eq.current.g1, eq.current.g2);
  }
  printf("adapt_bounds: %s MU_FIR %d, error energy %.3f, least-squares minimum %.3f, ratio %.4f, "
         "misadjustment %.5f, bound %.3f\n",
         name, mu_fir, energy, minimum, energy / minimum, misadjustment, bound);
  free(symbol);
  free(sample);
  if (!(energy <= bound)) {
    printf("adapt_bounds: %s MU_FIR %d FAIL error energy %.3f above the bound %.3f\n", name, mu_fir,
           energy, bound);
    return 1;
  }
  printf("adapt_bounds: %s MU_FIR %d pass\n", name, mu_fir);
  return 0;
}

static int run_det(int mu_pred) {
  int adapt_beats = 1 << (27 - mu_pred);
  int window_beats = 1 << (29 - mu_pred);
  int beats = adapt_beats + window_beats + 1;
  printf("adapt_bounds: det MU_PRED %d, %d beats of adaptation, %d beats measured\n", mu_pred,
         adapt_beats, window_beats);

  // Rows 12 to 21 with the ideal predictor, row 7 with the target, row 23 with the steps
  dadapt_rows_t rows;
  memset(&rows, 0, sizeof(rows));
  for (int c = 0; c < DADAPT_CONDS; c++) {
    dadapt_cond_t cond;
    cond.p[0] = DET_P1;
    cond.p[1] = 0;
    cond.p[2] = 0;
    cond.bias = 0;
    cond.weight = 84;
    cond.offset = 0;
    dadapt_cond_set(&rows, c, &cond);
  }
  uint32_t target[4] = {DET_G1, 0, 0, 0};
  uint32_t ctrl[4] = {(uint32_t)mu_pred | (uint32_t)mu_pred << 4, 0, 0, 0};
  static dadapt_t st;
  dadapt_reset(&st);
  dadapt_row(&st, DADAPT_ROW_TARGET, target, DET_SET, 0);
  for (int r = 0; r < DADAPT_ROWS; r++) dadapt_row(&st, DADAPT_ROW_FIRST + r, &rows.word[4 * r], DET_SET, 0);
  dadapt_row(&st, DADAPT_ROW_CTRL, ctrl, DET_SET, 0);
  dadapt_mark(&st, DET_SET, &rows, target);

  // Send the sector and sample every working tap through the window
  chan_rng_t bit_rng, noise_rng;
  chan_rng_seed(&bit_rng, SEED_BITS ^ (uint64_t)(100 + mu_pred));
  chan_rng_seed(&noise_rng, SEED_NOISE ^ (uint64_t)(100 + mu_pred));
  static double sum[DET_TAPS];
  static double square[DET_TAPS];
  memset(sum, 0, sizeof(sum));
  memset(square, 0, sizeof(square));
  int previous = -1;
  double colour = 0.0;
  long samples = 0;
  for (int b = 0; b < beats; b++) {
    dadapt_beat_t beat;
    memset(&beat, 0, sizeof(beat));
    beat.start = b == 0;
    beat.stop = b == beats - 1;
    beat.record = 6;
    for (int lane = 0; lane < DADAPT_LANES; lane++) {
      int symbol = 2 * (int)chan_rng_bits(&bit_rng, 1) - 1;
      colour = DET_RHO * colour + DET_SIGMA * chan_rng_gauss(&noise_rng);
      double value = (64.0 * symbol + DET_G1 * previous) / 4.0 + colour;
      int q = (int)floor(value + 0.5);
      beat.y[lane] = q < -128 ? -128 : (q > 127 ? 127 : q);
      beat.llr[lane] = symbol > 0 ? -8 : 8;
      previous = symbol;
    }
    dadapt_beat(&st, &beat, 1);
    if (b < adapt_beats || beat.stop) continue;
    for (int c = 0; c < DADAPT_CONDS; c++) {
      for (int j = 0; j < 3; j++) {
        double value = st.a[c][j] / 256.0;
        sum[3 * c + j] += value;
        square[3 * c + j] += value * value;
      }
    }
    samples++;
  }
  if (!st.cap.valid) fail("the sector did not close");

  // Jitter of every tap about its own mean
  double mu = ldexp(1.0, -(29 - mu_pred));
  double sigma = sqrt(4096.0 * mu * 145.7 / 2.0);
  double pooled = 0.0;
  double largest = 0.0;
  int largest_tap = 0;
  double mean_p1 = 0.0;
  for (int t = 0; t < DET_TAPS; t++) {
    double mean = sum[t] / samples;
    double variance = square[t] / samples - mean * mean;
    if (variance < 0.0) variance = 0.0;
    pooled += variance;
    if (sqrt(variance) > largest) {
      largest = sqrt(variance);
      largest_tap = t;
    }
    if (t % 3 == 0) mean_p1 += mean / DADAPT_CONDS;
  }
  pooled = sqrt(pooled / DET_TAPS);
  printf("adapt_bounds: det MU_PRED %d, mean P1 %.2f over the conditions\n", mu_pred, mean_p1);
  printf("adapt_bounds: det MU_PRED %d, rms jitter %.3f LSB (bound %.3f), largest %.3f LSB on "
         "condition %d tap %d (bound %.3f), predicted %.3f\n",
         mu_pred, pooled, 1.25 * sigma, largest, largest_tap / 3, largest_tap % 3 + 1, 2.0 * sigma,
         sigma);
  int failed = 0;
  if (!(pooled <= 1.25 * sigma)) {
    printf("adapt_bounds: det MU_PRED %d FAIL rms jitter over all taps above the bound\n", mu_pred);
    failed = 1;
  }
  if (!(largest <= 2.0 * sigma)) {
    printf("adapt_bounds: det MU_PRED %d FAIL jitter of one tap above the bound\n", mu_pred);
    failed = 1;
  }
  if (!failed) printf("adapt_bounds: det MU_PRED %d pass\n", mu_pred);
  return failed;
}

int main(int argc, char **argv) {
  int joint = argc == 4 && !strcmp(argv[1], "joint");
  if (!(argc == 3 && (!strcmp(argv[1], "eq") || !strcmp(argv[1], "det"))) && !joint) {
    fprintf(stderr, "usage: adapt_bounds eq|det MU or adapt_bounds joint MU_FIR MU_TARGET\n");
    return 2;
  }
  int mu = atoi(argv[2]);
  int mu_target = joint ? atoi(argv[3]) : 12;
  if (mu < 1 || mu > 15 || mu_target < 1 || mu_target > 15) fail("a step must be 1 to 15");
  if (!strcmp(argv[1], "det")) return run_det(mu);
  return run_eq(mu, mu_target, joint);
}
