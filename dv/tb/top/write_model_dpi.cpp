// Write path model calls for the top-level write tests

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <vector>

#include "mk_model_w.h"

namespace {

struct Observed {
  long long cycle;
  int enable;
  int count;
  unsigned bits;
  unsigned precomp;
  int tready;
};

mkw_code_t codes[8];
int code_count = 0;
int code_current = -1;
uint32_t zone_rows[16][32][4];
mkw_run_t *run = nullptr;
std::vector<Observed> observed;
size_t checked = 0;
int evaluated = 0;

mkw_run_t *the_run() {
  if (!run) {
    run = static_cast<mkw_run_t *>(calloc(1, sizeof(mkw_run_t)));
    if (!run) {
      fprintf(stderr, "write model: out of memory\n");
      exit(2);
    }
  }
  return run;
}

// Evaluate every gate seen so far
int evaluate() {
  static char message[512];
  mkw_run_t *r = the_run();
  mkw_run_free(r);
  int errors = mkw_run(r, message, sizeof message);
  evaluated = 1;
  if (errors) printf("write model: stream rule broken: %s\n", message);
  return errors;
}

}  // namespace

extern "C" {

int mkw_dpi_code(const char *dir, const char *name) {
  if (code_count >= 8) return -1;
  mkw_code_t *code = &codes[code_count];
  if (mkw_code_read(code, dir, name)) return -1;
  int check = mkw_code_check(code);
  code_current = code_count++;
  printf("write model: code %s has MB %d, K %d, x %d, m %d, loader check result %d\n", name,
         code->mb, code->k, code->x, code->m, check);
  return check;
}

// Forget every gate and transfer, as a reset of the channel does
void mkw_dpi_reset(void) {
  mkw_run_t *r = the_run();
  mkw_run_free(r);
  r->gate_count = 0;
  r->beat_count = 0;
  observed.clear();
  checked = 0;
  evaluated = 0;
  code_current = -1;
}

void mkw_dpi_zone(int set, int row, int word, int value) {
  zone_rows[set & 15][row & 31][word & 3] = static_cast<uint32_t>(value);
}

int mkw_dpi_gate(long long t, int set, int tag, int accepted) {
  mkw_run_t *r = the_run();
  if (r->gate_count >= MKW_GATES_MAX) return -1;
  mkw_gate_t *gate = &r->gate[r->gate_count];
  memset(gate, 0, sizeof *gate);
  gate->t = t;
  gate->f = MKW_NEVER;
  gate->accepted = accepted;
  gate->tag = static_cast<uint16_t>(tag);
  gate->code = code_current >= 0 ? &codes[code_current] : nullptr;
  mkw_zone_from_rows(&gate->zone, zone_rows[set & 15]);
  evaluated = 0;
  return r->gate_count++;
}

void mkw_dpi_fall(long long f) {
  mkw_run_t *r = the_run();
  if (r->gate_count > 0 && r->gate[r->gate_count - 1].f == MKW_NEVER) r->gate[r->gate_count - 1].f = f;
  evaluated = 0;
}

void mkw_dpi_beat(long long cycle, long long data, int user, int last) {
  mkw_run_t *r = the_run();
  if (r->beat_count >= MKW_BEATS_MAX) return;
  mkw_beat_t *beat = &r->beat[r->beat_count++];
  beat->cycle = cycle;
  beat->data = static_cast<uint64_t>(data);
  beat->user = static_cast<uint16_t>(user);
  beat->last = last;
  evaluated = 0;
}

void mkw_dpi_pins(long long cycle, int enable, int count, int bits, int precomp, int tready) {
  observed.push_back({cycle, enable, count, static_cast<unsigned>(bits) & 0xffu,
                      static_cast<unsigned>(precomp), tready});
}

// Compare every recorded cycle below upto, report the first mismatch
int mkw_dpi_check(long long upto, int with_tready) {
  if (evaluate()) return 1;
  const mkw_run_t *r = the_run();
  size_t first = checked;
  long long written = 0;
  for (; checked < observed.size() && observed[checked].cycle < upto; checked++) {
    const Observed &seen = observed[checked];
    mkw_pins_t expected;
    mkw_pins_at(r, seen.cycle, &expected);
    int tready = mkw_tready_at(r, seen.cycle);
    int same = seen.enable == expected.enable && seen.count == expected.count &&
               seen.bits == expected.bits && seen.precomp == expected.precomp;
    if (with_tready && seen.tready != tready) same = 0;
    written += expected.enable;
    if (same) continue;
    printf("write model: mismatch in cycle %lld\n", seen.cycle);
    for (size_t i = checked >= 12 ? checked - 12 : 0; i < checked; i++) {
      int transfer = 0;
      for (int b = 0; b < r->beat_count; b++)
        if (r->beat[b].cycle == observed[i].cycle) transfer = b + 1;
      printf("write model:   cycle %lld tready seen %d expected %d%s\n", observed[i].cycle,
             observed[i].tready, mkw_tready_at(r, observed[i].cycle), transfer ? ", transfer" : "");
    }
    printf("write model:   expected enable %d count %d bits 0x%02x precomp 0x%08x tready %d\n",
           expected.enable, expected.count, expected.bits, expected.precomp, tready);
    printf("write model:   seen     enable %d count %d bits 0x%02x precomp 0x%08x tready %d\n",
           seen.enable, seen.count, seen.bits, seen.precomp, seen.tready);
    for (int g = 0; g < r->gate_count; g++) {
      const mkw_sector_t *s = &r->sector[g];
      if (r->gate[g].accepted && seen.cycle >= s->t0 - 200 && seen.cycle <= s->t_last + 200)
        printf("write model:   gate %d tag 0x%04x: t %lld, T0 %lld, Tlast %lld, header %d bits, sector "
               "cycle %lld\n",
               g, r->gate[g].tag, static_cast<long long>(r->gate[g].t), static_cast<long long>(s->t0),
               static_cast<long long>(s->t_last), s->header_bits,
               static_cast<long long>(seen.cycle - s->t0));
    }
    checked++;
    return 1;
  }
  printf("write model: %zu cycles compared, %lld of them with write current%s\n", checked - first,
         written, with_tready ? ", TREADY included" : "");
  return 0;
}

// Outcome of gate g, valid after mkw_dpi_check
int mkw_dpi_outcome(int g, long long *t0, long long *t_last, long long *push, int *status,
                    int *header_bits) {
  if (!evaluated) evaluate();
  const mkw_run_t *r = the_run();
  if (g < 0 || g >= r->gate_count) return -1;
  const mkw_sector_t *s = &r->sector[g];
  *t0 = s->t0;
  *t_last = s->t_last;
  *push = s->push == MKW_NEVER ? -1 : s->push;
  *status = static_cast<int>(s->status);
  *header_bits = s->header_bits;
  return 0;
}

// Rising-edge cycle of gate g
long long mkw_dpi_gate_cycle(int g) {
  const mkw_run_t *r = the_run();
  if (g < 0 || g >= r->gate_count) return -1;
  return r->gate[g].t;
}

// Due cycle of word k of gate g from the zone and gate edge alone
long long mkw_dpi_due(int g, int k) {
  const mkw_run_t *r = the_run();
  if (g < 0 || g >= r->gate_count) return -1;
  return mkw_word_due(&r->gate[g], k);
}

int mkw_dpi_codeword_bits(void) {
  return code_current >= 0 ? MKW_PAYLOAD_BITS + MKW_Z * codes[code_current].mb : 0;
}

}
