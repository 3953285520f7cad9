// Timing recovery model tables and helpers

#include <math.h>

#include "mk_model_itrx.h"

int itrx_coef[ITRX_PHASES][ITRX_TAPS];
int itrx_sine[64];
int itrx_hann[64];
int itrx_atan[16];

static const double PI = 3.14159265358979323846;

// Windowed sinc weight at distance d
static double weight(double d) {
  double s = (fabs(d) < 1e-12) ? 1.0 : sin(PI * d) / (PI * d);
  return s * 0.5 * (1.0 + cos(PI * d / 3.0));
}

void itrx_tables_init(void) {
  // Interpolator coefficients, unit DC gain before rounding
  for (int r = 0; r < ITRX_PHASES; r++) {
    double sum = 0.0;
    for (int u = 0; u < ITRX_TAPS; u++) sum += weight(u - 2 - r / 32.0);
    for (int t = 0; t < ITRX_TAPS; t++)
      itrx_coef[r][t] = (int)floor(256.0 * weight(t - 2 - r / 32.0) / sum + 0.5);
  }

  // Estimator reference, window and arctangent
  for (int j = 0; j < 64; j++) {
    double h = sin(PI * j / 64.0);
    itrx_sine[j] = (int)floor(127.0 * sin(2.0 * PI * j / 64.0) + 0.5);
    itrx_hann[j] = (int)floor(255.0 * h * h + 0.5);
  }
  for (int k = 0; k < 16; k++)
    itrx_atan[k] = (int)floor(ldexp(atan(ldexp(1.0, -k)), 18) / (2.0 * PI) + 0.5);
}

long long itrx_floor_shift(long long value, int shift) {
  if (shift <= 0) return value;
  if (value >= 0) return value >> shift;
  return -((-value + (1LL << shift) - 1) >> shift);
}

// Add half an LSB and truncate
long long itrx_round_shift(long long value, int shift) {
  if (shift <= 0) return value;
  return itrx_floor_shift(value + (1LL << (shift - 1)), shift);
}

static unsigned field(const uint32_t word[4], int low, int width) {
  unsigned value = 0;
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    value |= ((word[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

static int signed_field(const uint32_t word[4], int low, int width) {
  int value = (int)field(word, low, width);
  return (value & (1 << (width - 1))) ? value - (1 << width) : value;
}

itrx_row_t itrx_row_decode(const uint32_t word[4]) {
  itrx_row_t row;
  row.ratio = field(word, 0, 24);
  row.pre_freq = field(word, 24, 24);
  row.kp = (int)field(word, 48, 5);
  row.ki = (int)field(word, 53, 5);
  row.handover = (int)field(word, 58, 7);
  row.tap = signed_field(word, 65, 8);
  row.threshold = (int)field(word, 73, 8);
  row.reader_delay = signed_field(word, 81, 8);
  row.kp_frac = (int)field(word, 89, 2);
  row.ki_frac = (int)field(word, 91, 2);
  row.both_readers = (int)field(word, 93, 1);
  row.kp_acq = (int)field(word, 94, 5);
  row.ki_acq = (int)field(word, 99, 5);
  row.kp_acq_frac = (int)field(word, 104, 2);
  row.ki_acq_frac = (int)field(word, 106, 2);
  row.acq_len = (int)field(word, 108, 8);
  row.weight0 = (int)field(word, 116, 3);
  row.weight1 = (int)field(word, 119, 3);
  return row;
}

// Wrap to a signed width
static long long wrap(long long value, int width) {
  long long mask = (1LL << width) - 1;
  value &= mask;
  return (value & (1LL << (width - 1))) ? value - (1LL << width) : value;
}

// Angle of (c, s) in turns, 18 bits
int itrx_cordic(long long c, long long s) {
  long long angle = 0;

  // Fold the left half plane
  if (c < 0) {
    c = -c;
    s = -s;
    angle = 1LL << 17;
  }
  c = wrap(c, 26);
  s = wrap(s, 26);

  // Rotate towards the axis
  for (int k = 0; k < 16; k++) {
    long long c_next;
    long long s_next;
    if (s >= 0) {
      c_next = c + itrx_floor_shift(s, k);
      s_next = s - itrx_floor_shift(c, k);
      angle += itrx_atan[k];
    } else {
      c_next = c - itrx_floor_shift(s, k);
      s_next = s + itrx_floor_shift(c, k);
      angle -= itrx_atan[k];
    }
    c = wrap(c_next, 26);
    s = wrap(s_next, 26);
  }
  return (int)(angle & ((1 << 18) - 1));
}
