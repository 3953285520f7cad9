// Timing recovery acquisition sweep

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_itr.h"

#define ACQ_TARGET 0.04
#define ACQ_GATES 32

static const double acq_ratios[] = {1.02, 1.2, 1.35, 1.5, 1.8, 2.1, 2.4};
static const double acq_offsets[] = {0.003, -0.003};

static void usage(void) {
  fprintf(stderr,
          "usage: itr_acq [--est adc|interp] [--windows 2|3|6] [--delay N] [--kp N] [--ki N]\n"
          "               [--kp-frac N] [--ki-frac N] [--kp-exp X] [--ki-exp X]\n"
          "               [--phase-latency N] [--phase-windows N] [--freq-latency N]\n"
          "               [--handover N] [--span N] [--snr DB] [--pw50 BITS] [--jitter BITS]\n"
          "               [--seed-base N] [--gates N] [--report-only]\n"
          "               [--only low|high] [--band low|high KP KP_FRAC KI KI_FRAC]\n"
          "               [--acq low|high KP KP_FRAC KI KI_FRAC BITS]\n");
  exit(2);
}

int main(int argc, char **argv) {
  itr_loop_t loop;
  itr_chan_t base;
  int span = 1024;
  int report_only = 0;
  int auto_gain = 1;
  int kp = 11, kp_frac = 0, ki = 19, ki_frac = 0;
  double kp_exp = 0.0, ki_exp = 0.0;
  long seed_base = 0;
  int gates = ACQ_GATES;
  int failures = 0;
  int only_band = -1;
  // Tracking and acquisition gains by band (below 1.35, 1.35 and up)
  int band_gain[2][4] = {{12, 1, 21, 3}, {12, 2, 20, 2}};
  int acq_gain[2][5] = {{12, 3, 19, 3, 128}, {11, 2, 19, 3, 256}};
  // Frequency re-estimate gain by band, an exponent of 0 leaves it out
  int reest_gain[2][2] = {{0, 0}, {0, 0}};
  int gates_over = 0;
  double worst = 0.0;
  double all_square = 0.0;
  long all_count = 0;

  itr_loop_default(&loop);
  itr_chan_default(&base);

  // Read options
  for (int i = 1; i < argc; i++) {
    const char *arg = argv[i];
    const char *value = (i + 1 < argc) ? argv[i + 1] : NULL;
    if (!strcmp(arg, "--report-only")) {
      report_only = 1;
      continue;
    }
    if (!value) usage();
    if (!strcmp(arg, "--band") || !strcmp(arg, "--acq") || !strcmp(arg, "--reest")) {
      int acq = !strcmp(arg, "--acq");
      int reest = !strcmp(arg, "--reest");
      int fields = acq ? 5 : reest ? 2 : 4;
      int band = !strcmp(value, "high");
      if (i + 1 + fields >= argc) usage();
      for (int f = 0; f < fields; f++) {
        int v = atoi(argv[i + 2 + f]);
        if (acq) acq_gain[band][f] = v;
        else if (reest) reest_gain[band][f] = v;
        else band_gain[band][f] = v;
      }
      i += 1 + fields;
      continue;
    }
    i++;
    if (!strcmp(arg, "--est")) {
      if (!strcmp(value, "adc")) loop.est = ITR_EST_ADC;
      else if (!strcmp(value, "interp")) loop.est = ITR_EST_INTERP;
      else usage();
    } else if (!strcmp(arg, "--kp")) {
      kp = atoi(value);
      auto_gain = 0;
    } else if (!strcmp(arg, "--ki")) {
      ki = atoi(value);
      auto_gain = 0;
    } else if (!strcmp(arg, "--kp-frac")) {
      kp_frac = atoi(value);
      auto_gain = 0;
    } else if (!strcmp(arg, "--ki-frac")) {
      ki_frac = atoi(value);
      auto_gain = 0;
    } else if (!strcmp(arg, "--kp-exp")) {
      kp_exp = atof(value);
      auto_gain = 0;
    } else if (!strcmp(arg, "--ki-exp")) {
      ki_exp = atof(value);
      auto_gain = 0;
    }
    else if (!strcmp(arg, "--phase-latency")) loop.phase_latency = atoi(value);
    else if (!strcmp(arg, "--phase-windows")) loop.phase_windows = atoi(value);
    else if (!strcmp(arg, "--freq-latency")) loop.freq_latency = atoi(value);
    else if (!strcmp(arg, "--handover")) loop.handover = atoi(value);
    else if (!strcmp(arg, "--span")) span = atoi(value);
    else if (!strcmp(arg, "--delay")) loop.delay = atoi(value);
    else if (!strcmp(arg, "--windows")) {
      // Earlier fits end their last window with the CORDIC two cycles sooner
      loop.windows = atoi(value);
      if (loop.windows != 6) loop.est_latency = 20;
    }
    else if (!strcmp(arg, "--seed-base")) seed_base = atol(value);
    else if (!strcmp(arg, "--gates")) gates = atoi(value);
    else if (!strcmp(arg, "--only")) only_band = !strcmp(value, "high");
    else if (!strcmp(arg, "--snr")) base.snr_db = atof(value);
    else if (!strcmp(arg, "--pw50")) base.pw50 = atof(value);
    else if (!strcmp(arg, "--jitter")) base.jitter = atof(value);
    else usage();
  }
  base.bits = 96 + span + 64;
  loop.kp_gain = kp_exp > 0.0 ? pow(2.0, -kp_exp) : itr_gain(kp, kp_frac);
  loop.ki_gain = ki_exp > 0.0 ? pow(2.0, -ki_exp) : itr_gain(ki, ki_frac);
  if (gates < 1) usage();

  printf("itr_acq: estimator %s, %d windows, delay %d, gains %s, handover %d, bits 96 to %d\n",
         loop.est == ITR_EST_ADC ? "adc" : "interp", loop.windows, loop.delay,
         auto_gain ? "by ratio" : "fixed", loop.handover, 96 + span - 1);
  printf("itr_acq: phase into mu %d cycles after the window, %d windows before it offset, "
         "frequency %d cycles\n", loop.phase_latency, loop.phase_windows, loop.freq_latency);
  if (auto_gain && (reest_gain[0][0] || reest_gain[1][0]))
    printf("itr_acq: frequency re-estimate gains %d.%d below 1.35 and %d.%d from 1.35 (0 is off)\n",
           reest_gain[0][0], reest_gain[0][1], reest_gain[1][0], reest_gain[1][1]);
  if (!auto_gain)
    printf("itr_acq: phase gain 2^%.3f, frequency gain 2^%.3f\n", log2(loop.kp_gain),
           log2(loop.ki_gain));
  printf("itr_acq: PW50 %.2f bits, SNR %.1f dB, jitter %.3f bits, asymmetry %.2f, %d gates per point, "
         "seed base %ld\n",
         base.pw50, base.snr_db, base.jitter, base.asym, gates, seed_base);
  printf("itr_acq: each gate is judged on its own rms, the pooled rms is shown for reference\n");
  printf("%6s %7s %11s %6s %11s %9s %8s %6s\n", "ratio", "offset", "worst gate", "over", "pooled",
         "peak", "step", "result");

  // Sweep ratio and offset, one channel seed per gate
  for (size_t r = 0; r < sizeof(acq_ratios) / sizeof(acq_ratios[0]); r++) {
    if (only_band >= 0 && (acq_ratios[r] >= 1.35) != only_band) continue;
    for (size_t o = 0; o < sizeof(acq_offsets) / sizeof(acq_offsets[0]); o++) {
      double square = 0.0;
      double gate_worst = 0.0;
      double peak = 0.0;
      int count = 0;
      int over = 0;
      int step_max = 0;
      int ok;
      for (int s = 0; s < gates; s++) {
        itr_chan_t chan = base;
        itr_result_t res;
        chan.ratio = acq_ratios[r];
        chan.offset = acq_offsets[o];
        chan.phase = (s + 0.5) / gates;
        chan.pattern = s % 4;
        chan.seed = (uint64_t)(seed_base + 100000 + 1000 * lround(100.0 * acq_ratios[r]) + 100 * o + s);
        if (auto_gain) {
          int band = acq_ratios[r] >= 1.35;
          loop.kp_gain = itr_gain(band_gain[band][0], band_gain[band][1]);
          loop.ki_gain = itr_gain(band_gain[band][2], band_gain[band][3]);
          loop.kp_acq_gain = itr_gain(acq_gain[band][0], acq_gain[band][1]);
          loop.ki_acq_gain = itr_gain(acq_gain[band][2], acq_gain[band][3]);
          loop.acq_bits = acq_gain[band][4];
          loop.reest_gain = reest_gain[band][0] ? itr_gain(reest_gain[band][0], reest_gain[band][1]) : 0.0;
        } else {
          loop.acq_bits = 0;
          loop.reest_gain = 0.0;
        }
        itr_double_run(&chan, &loop, 96, span, &res);
        square += res.rms * res.rms * res.count;
        count += res.count;
        if (res.rms > gate_worst) gate_worst = res.rms;
        if (res.rms >= ACQ_TARGET) over++;
        if (res.peak > peak) peak = res.peak;
        if (res.step_bit > step_max) step_max = res.step_bit;
        if (res.overflow) {
          printf("itr_acq: more than eight instants in a cycle at ratio %.2f\n", chan.ratio);
          failures++;
        }
      }
      all_square += square;
      all_count += count;
      square = count ? square / count : 1.0;
      ok = over == 0;
      if (!ok) failures++;
      gates_over += over;
      if (gate_worst > worst) worst = gate_worst;
      printf("%6.2f %+6.1f%% %10.2f%% %3d/%-2d %10.2f%% %8.2f%% %8d %6s\n", acq_ratios[r],
             100.0 * acq_offsets[o], 100.0 * gate_worst, over, gates, 100.0 * sqrt(square),
             100.0 * peak, step_max, ok ? "pass" : "FAIL");
      fflush(stdout);
    }
  }

  printf("itr_acq: worst gate rms %.2f%% of a bit, target %.0f%% per gate, %d gate(s) over it, "
         "%d point(s) missed\n",
         100.0 * worst, 100.0 * ACQ_TARGET, gates_over, failures);
  printf("itr_acq: pooled rms of every gate %.3f%%\n", 100.0 * sqrt(all_count ? all_square / all_count : 1.0));
  if (report_only) return 0;
  return failures ? 1 : 0;
}
