// Bit-exact layered min-sum decoder

#include <limits.h>
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_ldpc.h"

#define LDPC_NONE (-1L)

static int saturate(int value, int limit) {
  if (value > limit) return limit;
  if (value < -limit) return -limit;
  return value;
}

// Scale, round half up and saturate a real LLR to the 6-bit channel format
int ldpc_quantize_llr(double llr, double scale) {
  double value = floor(llr * scale + 0.5);
  if (value > LDPC_LLR_MAX) return LDPC_LLR_MAX;
  if (value < -LDPC_LLR_MAX) return -LDPC_LLR_MAX;
  return (int)value;
}

// Load channel LLRs as APP values, shortened bits as known zeros
void ldpc_fixed_load(const ldpc_code_t *code, ldpc_fixed_state_t *state, const int *llr) {
  int info = ldpc_info_bits(code);
  int payload = ldpc_payload_bits(code);
  for (int j = 0; j < code->nb * code->z; j++) state->app[j] = (j >= payload && j < info) ? LDPC_APP_MAX : llr[j];
}

// APP write through the load path: shortened lanes are forced to +127
void ldpc_fixed_write_app(const ldpc_code_t *code, ldpc_fixed_state_t *state, const int *app) {
  ldpc_fixed_load(code, state, app);
}

ldpc_fixed_state_t *ldpc_fixed_state_new(void) { return calloc(1, sizeof(ldpc_fixed_state_t)); }

void ldpc_fixed_state_free(ldpc_fixed_state_t *state) { free(state); }

// Run the values of the sequential layered schedule up to the stopping layer
static void decode_values(const ldpc_code_t *code, int limit, ldpc_fixed_state_t *store, int resume,
                          ldpc_fixed_result_t *result) {
  int z = code->z;
  int info = ldpc_info_bits(code);
  int payload = ldpc_payload_bits(code);
  int *app = store->app;
  int run = 0;

  if (!resume) memset(store->kept, 0, sizeof(store->kept));
  for (int iteration = 1; iteration <= limit; iteration++) {
    for (int r = 0; r < code->mb; r++) {
      int first = code->layer_start[r];
      int degree = code->layer_start[r + 1] - first;
      int satisfied = 1;
      int flipped = 0;
      for (int i = 0; i < z; i++) {
        int q[LDPC_NNZ_MAX];
        int hard[LDPC_NNZ_MAX];
        int bit[LDPC_NNZ_MAX];
        int sign[LDPC_NNZ_MAX];
        int min1 = LDPC_MAGNITUDE_MAX;
        int min2 = LDPC_MAGNITUDE_MAX;
        int index = 0;
        int total = 0;
        int check = 0;

        // Subtract the kept message and search the minima
        for (int k = 0; k < degree; k++) {
          int b = first + k;
          int old = 0;
          bit[k] = code->column[b] * z + (i + code->shift[b]) % z;
          int p = app[bit[k]];
          hard[k] = p < 0;
          if (store->kept[r]) {
            int magnitude = k == store->index[r][i] ? store->n2[r][i] : store->n1[r][i];
            old = (store->total[r][i] ^ store->sign[b][i]) ? -magnitude : magnitude;
          }
          q[k] = p - old;
          sign[k] = q[k] < 0;
          int magnitude = abs(q[k]) < LDPC_MAGNITUDE_MAX ? abs(q[k]) : LDPC_MAGNITUDE_MAX;
          if (magnitude < min1) {
            min2 = min1;
            min1 = magnitude;
            index = k;
          } else if (magnitude < min2) {
            min2 = magnitude;
          }
          total ^= sign[k];
        }

        // Normalize by 0.75, add the new message, write back and check
        int n1 = (3 * min1 + 2) >> 2;
        int n2 = (3 * min2 + 2) >> 2;
        for (int k = 0; k < degree; k++) {
          int b = first + k;
          int magnitude = k == index ? n2 : n1;
          int message = (total ^ sign[k]) ? -magnitude : magnitude;
          int updated = saturate(q[k] + message, LDPC_APP_MAX);
          if (bit[k] >= payload && bit[k] < info) updated = LDPC_APP_MAX;
          if ((updated < 0) != hard[k]) flipped = 1;
          check ^= updated < 0;
          app[bit[k]] = updated;
          store->sign[b][i] = (uint8_t)sign[k];
        }
        if (check) satisfied = 0;

        // Keep the layer's messages
        store->n1[r][i] = (uint8_t)n1;
        store->n2[r][i] = (uint8_t)n2;
        store->index[r][i] = (uint8_t)index;
        store->total[r][i] = (uint8_t)total;
      }
      store->kept[r] = 1;

      // Run count of satisfied layers
      run = !satisfied ? 0 : flipped ? 1 : run + 1;
      result->iterations = iteration;
      result->stop_layer = r;
      result->converged = run >= code->mb;
      if (result->converged) return;
    }
  }
}

// Place every read at its earliest cycle under the pipeline rules
static void schedule(const ldpc_code_t *code, const ldpc_fixed_cfg_t *cfg, int limit, ldpc_fixed_result_t *result) {
  long abort_cycle = cfg->abort_cycle;
  long last_write[LDPC_NB_MAX];
  long previous_read = 0;
  long previous_layer_last = LDPC_NONE;
  int previous_layer_degree = 0;
  long last_write_made = LDPC_NONE;
  long cutoff = abort_cycle > 0 ? abort_cycle : LONG_MAX;
  long first_end = LDPC_NONE;

  for (int c = 0; c < LDPC_NB_MAX; c++) last_write[c] = LDPC_NONE;
  for (int iteration = 1; iteration <= limit; iteration++) {
    for (int r = 0; r < code->mb; r++) {
      int first = code->layer_start[r];
      int degree = code->layer_start[r + 1] - first;
      long times[LDPC_NNZ_MAX] = {0};

      // Read the blocks of the layer
      for (int k = 0; k < degree; k++) {
        int column = code->column[first + k];
        long earliest = previous_read + 1;
        if (last_write[column] > earliest) earliest = last_write[column];
        if (k == degree - 1 && previous_layer_last != LDPC_NONE &&
            previous_layer_last + previous_layer_degree > earliest) {
          earliest = previous_layer_last + previous_layer_degree;
        }

        // Begin no layer after a stop or an abort
        if (k == 0 && earliest > cutoff) goto finished;
        if (k == 0 && result->layer_begins < cfg->layer_begin_max) cfg->layer_begin[result->layer_begins++] = earliest;
        result->stall_cycles += earliest - (previous_read + 1);
        result->bypass_reads += earliest == last_write[column];
        result->reads++;
        times[k] = earliest;
        previous_read = earliest;
      }

      // Write back in read order
      long layer_last = times[degree - 1];
      for (int k = 0; k < degree; k++) last_write[code->column[first + k]] = layer_last + LDPC_PIPE_WRITE + k;
      last_write_made = layer_last + LDPC_PIPE_WRITE + degree - 1;
      previous_layer_last = layer_last;
      previous_layer_degree = degree;

      // Take the stop decision at the stopping layer
      if (iteration == result->iterations && r == result->stop_layer) {
        long decide = layer_last + LDPC_PIPE_DECIDE + degree;
        if (decide < cutoff) cutoff = decide;
      }
      if (r == code->mb - 1) {
        if (iteration == 1) {
          first_end = layer_last;
        } else {
          result->iteration_cycles = (double)(layer_last - first_end) / (iteration - 1);
        }
      }
    }
  }

finished:
  if (abort_cycle > 0) {
    long answer = abort_cycle + 2;
    if (last_write_made != LDPC_NONE && last_write_made + 2 > answer) answer = last_write_made + 2;
    result->aborted = 1;
    result->abort_done_cycle = answer;
    result->done_cycle = LDPC_NONE;
  } else {
    result->done_cycle = last_write_made + 2;
    result->abort_done_cycle = LDPC_NONE;
  }
}

ldpc_fixed_result_t ldpc_fixed_run(const ldpc_code_t *code, const ldpc_fixed_cfg_t *cfg,
                                   ldpc_fixed_state_t *state, int resume, uint8_t *decision) {
  ldpc_fixed_result_t result;
  int limit = cfg->limit < 1 ? 1 : cfg->limit;

  memset(&result, 0, sizeof(result));
  decode_values(code, limit, state, resume, &result);
  schedule(code, cfg, limit, &result);
  if (decision) {
    for (int j = 0; j < code->nb * code->z; j++) decision[j] = state->app[j] < 0;
  }
  return result;
}

ldpc_fixed_result_t ldpc_decode_fixed(const ldpc_code_t *code, const ldpc_fixed_cfg_t *cfg,
                                      const int *llr, uint8_t *decision) {
  ldpc_fixed_state_t *state = ldpc_fixed_state_new();
  ldpc_fixed_result_t result;

  ldpc_fixed_load(code, state, llr);
  result = ldpc_fixed_run(code, cfg, state, 0, decision);
  ldpc_fixed_state_free(state);
  return result;
}
