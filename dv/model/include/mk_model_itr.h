// Timing recovery double-precision loop model

#ifndef MK_MODEL_ITR_H
#define MK_MODEL_ITR_H

#include <stdint.h>

// Read-back channel seen by one reader
typedef struct {
  double ratio;      // nominal ADC samples per bit
  double offset;     // bit-rate offset, +0.003 means bits 0.3% faster
  double pw50;       // Lorentzian PW50 in bits
  double jitter;     // rms transition jitter in bits
  double snr_db;     // isolated transition peak over electronics noise rms
  double asym;       // MR asymmetry, y + asym * y^2
  double phase;      // first bit centre after the gate, in bits (0 to 1)
  int pattern;       // preamble pattern phase at the gate (0 to 3)
  int pre_bits;      // preamble bits from the gate
  int bits;          // bits from the gate
  uint64_t seed;
} itr_chan_t;

// Acquisition estimator source
typedef enum {
  ITR_EST_ADC = 0,   // raw samples ahead of the delay line, one combined step
  ITR_EST_INTERP = 1 // interpolator output, first step after window A
} itr_est_e;

// Loop structure and latencies in cycles
typedef struct {
  itr_est_e est;
  int delay;          // cycles from estimator input to the NCO window
  int windows;        // estimator windows, 2 (bits 0 and 32), 3 (also bit 64) or 6 (bits 0 to 95)
  int est_latency;    // last estimator word to frequency load, less one (ADC source)
  int step_latency;   // frequency load to phase step
  int interp_latency; // NCO cycle to interpolator output
  int review_latency; // interpolator output to NCO step (interpolator source)
  int phase_latency;  // NCO cycle of the instants to the NCO cycle that
                      // takes their phase correction into mu
  int phase_windows;  // windows before that cycle's next one whose laid
                      // instants also take it, without changing their count
  int freq_latency;   // same for the frequency correction
  int handover;       // bit count that starts tracking
  double kp_gain;     // phase gain in samples per error unit
  double ki_gain;     // frequency gain in samples per bit per error unit
  int acq_bits;       // bits after the step that run with the acquisition gains
  double kp_acq_gain; // phase gain during those bits
  double ki_acq_gain; // frequency gain during those bits
  double reest_gain;  // gain on the summed error of those bits, added to the frequency once
  int tap;            // outer taps of the short equalizer, Q1.6
  int threshold;      // slicer threshold on the short equalizer output
  int phases;         // interpolator phases, 0 for the exact fraction
} itr_loop_t;

// Results of one sector
typedef struct {
  double rms;        // rms timing error over the measured bits, in bits
  double peak;       // largest absolute error over the measured bits
  int count;         // instants measured
  double freq_error; // residual period error after the step, relative
  int step_bit;      // bit count at which the combined step took effect
  int overflow;      // cycles with more than 8 instants (never expected)
} itr_result_t;

void itr_loop_default(itr_loop_t *loop);

// Gain (4 + fraction) / 4 * 2^-shift, as the zone fields give it
double itr_gain(int shift, int fraction);
void itr_chan_default(itr_chan_t *chan);

// Interpolator coefficient for tap 0 to 5 at fraction frac (0 to 1)
double itr_interp_coef(double frac, int tap);

// Conditioned 8-bit samples for a channel, samples before the gate included
// (sample n of the gate at index n + ITR_LEAD); returns the sample count
#define ITR_LEAD 64
int itr_chan_samples(const itr_chan_t *chan, int *samples, int max_samples,
                     double *bit_centre, int max_bits);

// Run the double-precision loop over one channel; measure bits first to
// first + span - 1
void itr_double_run(const itr_chan_t *chan, const itr_loop_t *loop, int first, int span,
                    itr_result_t *result);

#endif
