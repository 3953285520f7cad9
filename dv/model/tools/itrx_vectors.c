// Timing recovery comparison vectors

#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_itrx.h"

#define CYCLES_MAX 20000
#define CASE_GATES 32
#define ROW_LEAD 38
#define ROWS 32

// Named seed of the erasure flags
#define SEED_ERASE_FLAGS 0x1d2c3b4au

// One generated channel case
typedef struct {
  char prefix[512];
  char fields[256];
  long long abort_at;
  int cycles;
  int gates;
  int gate_cycle[CASE_GATES];
  int stop_cycle[CASE_GATES];
  uint32_t row[CASE_GATES][4];
  uint64_t (*data)[ITRX_READERS];
} case_t;

static uint32_t erase_state = SEED_ERASE_FLAGS;

static void usage(void) {
  fprintf(stderr,
          "usage: itrx_vectors --readers N --out FILE [--skip-model-checks] [--reset-cycles N]\n"
          "                    [--erase-head WORDS] [--field LOW:WIDTH:VALUE]...\n"
          "                    [--trace] PREFIX[@ABORT]...\n"
          "  PREFIX names the .samples and .zone files of dv/gen/channel.py, or is\n"
          "  noise:SEED:GATES[:GAP] for random samples and random zone fields with the\n"
          "  recommended gains and gaps of GAP (default 1) to 40 cycles after each stop,\n"
          "  or widenoise:SEED:GATES[:GAP] with gains of 6 to 14 and 10 to 22,\n"
          "  or lownoise:SEED:GATES[:GAP] with gains of 0 to 5 and 0 to 9,\n"
          "  or weightnoise:SEED:GATES[:GAP] with the recommended gains, both readers on three\n"
          "  gates in four and drawn reader weights\n"
          "  --field LOW:WIDTH:VALUE sets a row 0 field of every channel case's gates, and\n"
          "  PREFIX,GATE:LOW:WIDTH:VALUE,... sets one in one gate of that case afterwards\n"
          "  @ABORT resets the block at that case cycle and ends the case there\n"
          "  --erase-head flags every sample of reader 0 in the first WORDS words of each gate\n");
  exit(2);
}

static void parse_row(const char *text, uint32_t row[4]) {
  char digits[33];
  size_t length = strlen(text);
  memset(digits, '0', 32);
  digits[32] = 0;
  if (length > 32) length = 32;
  memcpy(digits + 32 - length, text, length);
  for (int w = 0; w < 4; w++) {
    char chunk[9];
    memcpy(chunk, digits + 8 * (3 - w), 8);
    chunk[8] = 0;
    row[w] = (uint32_t)strtoul(chunk, NULL, 16);
  }
}

// Read the sample and zone files of one case
static void load_case(case_t *item, int readers) {
  char name[sizeof item->prefix + 16];
  char line[4096];
  FILE *file;
  int rows = 0;

  snprintf(name, sizeof name, "%.500s.samples", item->prefix);
  file = fopen(name, "r");
  if (file == NULL) {
    fprintf(stderr, "itrx_vectors: cannot open %s\n", name);
    exit(2);
  }
  item->data = calloc(CYCLES_MAX, sizeof *item->data);
  item->cycles = 0;
  item->gates = 0;
  while (fgets(line, sizeof line, file)) {
    int n;
    if (line[0] == '#') {
      if (sscanf(line, "# cycles %d readers %d gate %d stop %d", &n, &n, &item->gate_cycle[0],
                 &item->stop_cycle[0]) == 4)
        item->gates = 1;
      else if (item->gates == 1 && sscanf(line, "# next gate %d stop %d", &item->gate_cycle[1],
                                          &item->stop_cycle[1]) == 2)
        item->gates = 2;
      continue;
    }
    if (item->cycles >= CYCLES_MAX) {
      fprintf(stderr, "itrx_vectors: %s is longer than %d cycles\n", name, CYCLES_MAX);
      exit(2);
    }
    n = sscanf(line, "%" SCNx64 " %" SCNx64, &item->data[item->cycles][0],
               &item->data[item->cycles][1]);
    if (n < readers) {
      fprintf(stderr, "itrx_vectors: %s line %d has %d readers\n", name, item->cycles + 1, n);
      exit(2);
    }
    if (n < 2) item->data[item->cycles][1] = 0;
    item->cycles++;
  }
  fclose(file);
  if (item->gates == 0) {
    fprintf(stderr, "itrx_vectors: no gate line in %s\n", name);
    exit(2);
  }

  snprintf(name, sizeof name, "%.500s.zone", item->prefix);
  file = fopen(name, "r");
  if (file == NULL) {
    fprintf(stderr, "itrx_vectors: cannot open %s\n", name);
    exit(2);
  }
  while (fgets(line, sizeof line, file)) {
    char text[64];
    if (line[0] == '#' || sscanf(line, "%63s", text) != 1) continue;
    if (rows < CASE_GATES) parse_row(text, item->row[rows]);
    rows++;
  }
  fclose(file);
  if (rows != item->gates) {
    fprintf(stderr, "itrx_vectors: %s has %d rows for %d gates\n", name, rows, item->gates);
    exit(2);
  }
  if (item->gate_cycle[0] < 1) {
    fprintf(stderr, "itrx_vectors: the first gate of %s leaves no cycle for its rows\n",
            item->prefix);
    exit(2);
  }
  for (int g = 1; g < item->gates; g++) {
    if (item->gate_cycle[g] - ROW_LEAD <= item->gate_cycle[g - 1]) {
      fprintf(stderr, "itrx_vectors: gate %d of %s leaves no time for its rows\n", g,
              item->prefix);
      exit(2);
    }
  }
}

// Draw from a 64-bit xorshift generator
static uint64_t draw(uint64_t *state) {
  *state ^= *state << 13;
  *state ^= *state >> 7;
  *state ^= *state << 17;
  return *state;
}

static long long draw_range(uint64_t *state, long long low, long long high) {
  return low + (long long)(draw(state) % (uint64_t)(high - low + 1));
}

// Random full-scale samples and random zone fields, gates of random length and spacing
// Loop gain ranges of the random cases
enum { GAINS_RECOMMENDED, GAINS_WIDE, GAINS_LOW, GAINS_WEIGHTS };

static long long draw_gain(uint64_t *state, int gains, int integral) {
  if (gains == GAINS_WIDE) return integral ? draw_range(state, 10, 22) : draw_range(state, 6, 14);
  if (gains == GAINS_LOW) return integral ? draw_range(state, 0, 9) : draw_range(state, 0, 5);
  return integral ? draw_range(state, 18, 20) : draw_range(state, 10, 12);
}

static void noise_case(case_t *item, uint64_t seed, int gates, int gains, int min_gap) {
  uint64_t state = seed * 0x9e3779b97f4a7c15ull + 1;
  uint64_t acq_state = seed * 0x9e3779b97f4a7c15ull + 2;
  uint64_t weight_state = seed * 0x9e3779b97f4a7c15ull + 3;
  int cycle = ROW_LEAD + 2;
  item->data = calloc(CYCLES_MAX, sizeof *item->data);
  item->gates = gates;
  for (int g = 0; g < gates; g++) {
    uint64_t ratio = (uint64_t)draw_range(&state, 4278190, 10066330);
    uint64_t pre_freq = ((1ull << 46) / (4 * ratio) + 1) / 2;
    uint32_t word[4] = {0, 0, 0, 0};
    uint64_t low;
    uint64_t high;
    int length = (int)draw_range(&state, 64, 400);
    int gap = (int)draw_range(&state, min_gap, 40);
    uint64_t handover = (uint64_t)draw_range(&state, 0, 127);

    // Pack row 0
    low = ratio | (pre_freq << 24) |
          ((uint64_t)draw_gain(&state, gains, 0) << 48) |
          ((uint64_t)draw_gain(&state, gains, 1) << 53) |
          (handover << 58);
    high = (handover >> 6) |
           ((uint64_t)(draw_range(&state, -64, 63) & 0xff) << 1) |
           ((uint64_t)draw_range(&state, 0, 60) << 9) |
           ((uint64_t)(draw_range(&state, -128, 127) & 0xff) << 17);

    // Gain mantissas
    high |= ((uint64_t)draw_range(&state, 0, 3) << 25) | ((uint64_t)draw_range(&state, 0, 3) << 27);

    // Both readers in the estimator and the loop on about half of the gates
    high |= (uint64_t)draw_range(&state, 0, 1) << 29;

    // Acquisition gains from a generator of their own, so the other fields keep their draws.
    // A quarter of the gates have ACQ_LEN 0, and the others end the span inside or after the gate.
    high |= (uint64_t)draw_gain(&acq_state, gains, 0) << 30;
    high |= (uint64_t)draw_gain(&acq_state, gains, 1) << 35;
    high |= (uint64_t)draw_range(&acq_state, 0, 3) << 40;
    high |= (uint64_t)draw_range(&acq_state, 0, 3) << 42;
    if (draw_range(&acq_state, 0, 3) != 0) high |= (uint64_t)draw_range(&acq_state, 1, 255) << 44;

    // Reader weights from a third generator: both readers on three gates in four, and on those a
    // quarter summing the terms (both weights 0) and the rest a drawn weight of 0 to 7 each
    if (gains == GAINS_WEIGHTS && draw_range(&weight_state, 0, 3) != 0) {
      high |= 1ull << 29;
      if (draw_range(&weight_state, 0, 3) != 0) {
        high |= (uint64_t)draw_range(&weight_state, 0, 7) << 52;
        high |= (uint64_t)draw_range(&weight_state, 0, 7) << 55;
      }
    }
    word[0] = (uint32_t)low;
    word[1] = (uint32_t)(low >> 32);
    word[2] = (uint32_t)high;
    word[3] = (uint32_t)(high >> 32);
    memcpy(item->row[g], word, sizeof word);
    item->gate_cycle[g] = cycle;
    item->stop_cycle[g] = cycle + length;
    cycle += length + gap;
    if (cycle - item->gate_cycle[g] < 64) cycle = item->gate_cycle[g] + 64;
  }
  item->cycles = cycle + 60;
  for (int c = 0; c < item->cycles; c++)
    for (int r = 0; r < ITRX_READERS; r++) item->data[c][r] = draw(&state);
}

// Set a field of a row, LOW and WIDTH in bits
static void set_field(uint32_t row[4], int low, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    int bit = low + b;
    row[bit / 32] &= ~(1u << (bit % 32));
    row[bit / 32] |= (uint32_t)((value >> b) & 1) << (bit % 32);
  }
}

static uint8_t erase_flags(void) {
  uint8_t flags = 0;
  for (int lane = 0; lane < ITRX_LANES; lane++) {
    erase_state = erase_state * 1664525u + 1013904223u;
    if ((erase_state >> 27) == 0) flags |= (uint8_t)(1u << lane);
  }
  return flags;
}

// Filler for the rows that timing recovery ignores
static void filler_row(int index, uint32_t row[4]) {
  for (int w = 0; w < 4; w++) row[w] = 0xdeadbeefu ^ (uint32_t)(index * 0x01010101u + w);
}

static void write_cycle(FILE *out, const itrx_in_t *in, const itrx_t *model) {
  const itrx_out_t *o = &model->out;
  fprintf(out, "%d %d %d %x %04x %02x %d %x %02x %08x%08x%08x%08x %016" PRIx64 " %016" PRIx64
               " %02x %02x",
          in->rst_n, in->start, in->stop, in->set, in->tag, in->record, in->zrow_valid,
          in->zrow_set, in->zrow_index, in->zrow_word[3], in->zrow_word[2],
          in->zrow_word[1], in->zrow_word[0], in->data[0], in->data[1], in->erase[0],
          in->erase[1]);
  fprintf(out,
          "  %d %02x %02x %02x %02x %016" PRIx64 " %016" PRIx64 " %02x %02x %d %d %u %u %x %04x %02x\n",
          o->valid, o->data_known[0], o->data_known[1], o->erase_known[0], o->erase_known[1],
          o->data[0], o->data[1], o->erase[0], o->erase[1], o->start, o->stop, o->start_lane,
          o->stop_lane, o->set, o->tag, o->record);
}

int main(int argc, char **argv) {
  int readers = 0;
  const char *out_name = NULL;
  case_t cases[16];
  int case_count = 0;
  int model_checks = 1;
  int trace = 0;
  int reset_cycles = 4;
  int erase_head = 0;
  FILE *out;
  itrx_t *model = calloc(1, sizeof *model);
  itrx_in_t in;
  long long beats = 0;
  long long known = 0;
  long long last_reported = 0;
  int failures = 0;
  long long spans[3] = {0, 0, 0};
  int fields[8][3];
  int field_count = 0;

  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--readers") && i + 1 < argc) {
      readers = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--out") && i + 1 < argc) {
      out_name = argv[++i];
    } else if (!strcmp(argv[i], "--skip-model-checks")) {
      model_checks = 0;
    } else if (!strcmp(argv[i], "--erase-head") && i + 1 < argc) {
      erase_head = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--reset-cycles") && i + 1 < argc) {
      reset_cycles = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--field") && i + 1 < argc && field_count < 8) {
      int *f = fields[field_count++];
      if (sscanf(argv[++i], "%d:%d:%d", &f[0], &f[1], &f[2]) != 3 || f[0] < 0 || f[1] < 1 ||
          f[0] + f[1] > 128)
        usage();
    } else if (!strcmp(argv[i], "--trace")) {
      trace = 1;
    } else if (argv[i][0] != '-' && case_count < 16) {
      case_t *item = &cases[case_count++];
      char *at;
      memset(item, 0, sizeof *item);
      snprintf(item->prefix, sizeof item->prefix, "%s", argv[i]);
      item->abort_at = -1;
      char *comma = strchr(item->prefix, ',');
      if (comma != NULL) {
        snprintf(item->fields, sizeof item->fields, "%s", comma + 1);
        *comma = 0;
      }
      at = strchr(item->prefix, '@');
      if (at != NULL) {
        *at = 0;
        item->abort_at = atoll(at + 1);
      }
    } else {
      usage();
    }
  }
  if ((readers != 1 && readers != 2) || out_name == NULL || case_count == 0 || reset_cycles < 1)
    usage();

  out = fopen(out_name, "w");
  if (out == NULL) {
    fprintf(stderr, "itrx_vectors: cannot write %s\n", out_name);
    return 2;
  }
  fprintf(out, "# generated by itrx_vectors from the timing recovery model, readers %d\n", readers);
  itrx_init(model, readers);

  for (int k = 0; k < case_count; k++) {
    case_t *item = &cases[k];
    long long first_gate = model->gate_count;
    long long end;
    unsigned long long noise_seed;
    int noise_gates;
    int min_gap = 1;
    int gains = GAINS_RECOMMENDED;
    int skip = 0;

    // Pick the gain range from the prefix
    if (!strncmp(item->prefix, "widenoise:", 10)) {
      gains = GAINS_WIDE;
      skip = 4;
    } else if (!strncmp(item->prefix, "lownoise:", 9)) {
      gains = GAINS_LOW;
      skip = 3;
    } else if (!strncmp(item->prefix, "weightnoise:", 12)) {
      gains = GAINS_WEIGHTS;
      skip = 6;
    }
    if (sscanf(item->prefix + skip, "noise:%llu:%d:%d", &noise_seed, &noise_gates, &min_gap) >=
            2 &&
        noise_gates > 0 && noise_gates <= CASE_GATES && min_gap >= 1 && min_gap <= 40)
      noise_case(item, noise_seed, noise_gates, gains, min_gap);
    else {
      load_case(item, readers);
      for (int g = 0; g < item->gates; g++)
        for (int f = 0; f < field_count; f++)
          set_field(item->row[g], fields[f][0], fields[f][1], (uint64_t)fields[f][2]);

      // Then the fields of single gates that the case names
      for (char *text = item->fields; *text;) {
        int gate, low, width, value, length = 0;
        if (sscanf(text, "%d:%d:%d:%d%n", &gate, &low, &width, &value, &length) != 4 || gate < 0 ||
            gate >= item->gates || low < 0 || width < 1 || low + width > 128)
          usage();
        set_field(item->row[gate], low, width, (uint64_t)value);
        text += length;
        if (*text == ',') text++;
      }
    }
    printf("itrx_vectors: case %s, %d cycles, %d gate(s)%s%s\n", item->prefix, item->cycles,
           item->gates, item->abort_at >= 0 ? ", reset inside the first gate" : "",
           item->gate_cycle[0] < ROW_LEAD ? ", rows from the first cycle after reset" : "");

    // Reset ahead of every case
    memset(&in, 0, sizeof in);
    for (int i = 0; i < reset_cycles; i++) {
      itrx_step(model, &in);
      write_cycle(out, &in, model);
    }

    end = item->abort_at >= 0 ? item->abort_at : item->cycles;
    for (int cycle = 0; cycle < end; cycle++) {
      memset(&in, 0, sizeof in);
      in.rst_n = 1;
      for (int r = 0; r < ITRX_READERS; r++) {
        in.data[r] = (r < readers) ? item->data[cycle][r] : 0;
        in.erase[r] = erase_flags();
        if (r >= readers) in.erase[r] = 0;
      }

      // Erase whole words at the head of each gate, as an asperity does
      for (int g = 0; g < item->gates; g++) {
        if (cycle >= item->gate_cycle[g] && cycle < item->gate_cycle[g] + erase_head) in.erase[0] = 0xff;
      }

      // Broadcast each gate's rows ahead of its first word
      for (int g = 0; g < item->gates; g++) {
        int from = item->gate_cycle[g] > ROW_LEAD ? item->gate_cycle[g] - ROW_LEAD : 0;
        if (cycle >= from && cycle < from + ROWS) {
          in.zrow_valid = 1;
          in.zrow_index = (unsigned)(cycle - from);
          in.zrow_set = (unsigned)(3 + g);
          if (cycle == from) memcpy(in.zrow_word, item->row[g], sizeof in.zrow_word);
          else filler_row(cycle - from, in.zrow_word);
        }
      }

      // Mark the gates
      for (int g = 0; g < item->gates; g++) {
        if (cycle == item->gate_cycle[g]) {
          in.start = 1;
          in.set = (unsigned)(3 + g);
          in.tag = (unsigned)(0x5a3c + 16 * k + g) & 0xffff;
          in.record = (unsigned)(5 + k + g) & 31;
        }
        if (cycle == item->stop_cycle[g]) in.stop = 1;
      }

      itrx_step(model, &in);
      write_cycle(out, &in, model);
      if (trace)
        printf("itrx_vectors: cycle %lld next mu %lld bit %lld period %lld phase %lld freq %lld "
               "level %d\n",
               model->cycle - 1, model->mu, model->bit_count, model->period, model->phase,
               model->freq, model->level);
      if (trace && model->out.valid)
        printf("itrx_vectors: cycle %lld beat windows %lld to %lld\n", model->cycle - 1,
               model->out.window[0], model->out.window[ITRX_LANES - 1]);
      if (model->out.valid) {
        beats++;
        for (int r = 0; r < readers; r++)
          for (int lane = 0; lane < ITRX_LANES; lane++)
            known += (model->out.data_known[r] >> lane) & 1;
      }
    }

    // Report the gates of the case
    for (long long g = first_gate; g < model->gate_count; g++) {
      const itrx_gate_t *gate = &model->gates[g % ITRX_GATES];
      int complete = item->abort_at < 0;
      const char *span = gate->acq_windows == 0 ? "none" : (gate->acq_last ? "past the stop" : "inside");
      printf("itrx_vectors: gate %lld ratio %.6f issue g+%lld stop g+%lld step bit %lld F %lld "
             "step %lld terms %lld elastic %lld to %lld windows 0x%02x ACQ_LEN %d acquisition "
             "windows %lld (%s)%s%s\n",
             g, gate->row.ratio / 4194304.0, gate->issue >= 0 ? gate->issue - gate->nco_start : -1,
             gate->nco_stop < (1LL << 62) ? gate->nco_stop - gate->nco_start : -1, gate->step_bit, gate->freq, gate->step, gate->terms, gate->level_min,
             gate->level_max, gate->window_mask, gate->row.acq_len, gate->acq_windows, span,
             gate->freq_dropped ? ", frequency dropped" : "", gate->step_dropped ? ", step dropped" : "");
      spans[gate->acq_windows == 0 ? 0 : (gate->acq_last ? 2 : 1)]++;
      if (complete && model_checks && (gate->issue < 0 || gate->step_bit < 0 || gate->terms == 0)) {
        printf("itrx_vectors: FAIL gate %lld never reached tracking\n", g);
        failures++;
      }
    }
    last_reported = model->gate_count;
  }

  // Trail a reset so the testbench ends in a known state
  memset(&in, 0, sizeof in);
  for (int i = 0; i < reset_cycles; i++) {
    itrx_step(model, &in);
    write_cycle(out, &in, model);
  }
  fclose(out);

  printf("itrx_vectors: %lld cycles, %lld beats, %lld known baud samples, %lld gates\n",
         model->cycle, beats, known, last_reported);
  printf("itrx_vectors: windows of 0 to 8 instants:");
  for (int n = 0; n <= ITRX_LANES; n++) printf(" %lld", model->window_sizes[n]);
  printf(", phase clamped at zero %lld times, period clamped %lld times, frequency saturated "
         "%lld times, phase saturated %lld times, elastic level 15 in %lld cycles\n",
         model->mu_clamped, model->period_clamped, model->freq_saturated, model->phase_saturated,
         model->full_levels);
  printf("itrx_vectors: laid instants with the interpolator base clamped at %d: %lld of reader 0",
         ITRX_BASE_MAX, model->base_clamped[0]);
  if (readers == 2) printf(", %lld of reader 1", model->base_clamped[1]);
  printf("\n");
  printf("itrx_vectors: acquisition spans: none %lld, ending inside the gate %lld, past the stop %lld\n",
         spans[0], spans[1], spans[2]);
  printf("itrx_vectors: baud samples into the short path as the weighted stream: %lld\n",
         model->combined_samples);
  if (model->overflow) {
    printf("itrx_vectors: FAIL elastic buffer overflowed %d times\n", model->overflow);
    failures++;
  }
  if (model->unknown_tracked) {
    printf("itrx_vectors: FAIL %d tracked samples were unknown\n", model->unknown_tracked);
    failures++;
  }
  if (failures) return 1;
  printf("itrx_vectors: wrote %s\n", out_name);
  return 0;
}
