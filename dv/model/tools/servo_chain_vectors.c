// Servo frame of a generated wedge read through the conditioning

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_front.h"
#include "mk_model_servo.h"

#define WORDS_MAX 20000
#define LINE_CHARS 512

static int8_t conditioned[WORDS_MAX][MKS_LANES];

static void fail(const char *text) {
  fprintf(stderr, "servo_chain_vectors: %s\n", text);
  exit(2);
}

static FILE *open_part(const char *prefix, const char *suffix) {
  char name[LINE_CHARS];
  snprintf(name, sizeof name, "%s%s", prefix, suffix);
  FILE *file = fopen(name, "r");
  if (file == NULL) fail("cannot open an input file");
  return file;
}

// Parse 32 hex digits into a zone row, word 0 holding bits 31:0
static int parse_row(const char *text, front_row_t *row) {
  if (strlen(text) < 32) return -1;
  for (int w = 0; w < 4; w++) {
    char part[9];
    memcpy(part, text + 8 * (3 - w), 8);
    part[8] = 0;
    char *end;
    row->word[w] = (uint32_t)strtoul(part, &end, 16);
    if (*end != 0) return -1;
  }
  return 0;
}

int main(int argc, char **argv) {
  if (argc != 6) {
    fprintf(stderr, "usage: servo_chain_vectors WEDGE_PREFIX ROW1_HEX TAG SET OUT\n"
                    "  conditions the wedge's ADC codes with zone row 1 (loops off), demodulates\n"
                    "  frame 0 and writes OUT: 'mark M' and the six words, word 1 counting from\n"
                    "  the gate's word 0\n");
    return 2;
  }
  front_row_t row1;
  if (parse_row(argv[2], &row1)) fail("bad row 1");
  uint16_t tag = (uint16_t)strtoul(argv[3], NULL, 0);
  int set = (int)strtol(argv[4], NULL, 0);

  // Condition every word of the wedge under row 1, both loops off
  front_cond_t cond;
  front_cond_reset(&cond);
  front_cond_row(&cond, FRONT_ROW_COND, &row1);
  if (front_row_field(&row1, 4, 1) || front_row_field(&row1, 36, 1)) fail("row 1 enables a loop");
  FILE *file = open_part(argv[1], ".samples");
  char line[LINE_CHARS];
  long words = 0;
  while (fgets(line, sizeof line, file)) {
    if (line[0] == '#') continue;
    char *end;
    uint64_t word = strtoull(line, &end, 16);
    if (end == line || words >= WORDS_MAX) fail("bad sample line");
    int adc[FRONT_LANES];
    int out[FRONT_LANES];
    for (int i = 0; i < FRONT_LANES; i++) {
      int byte = (int8_t)(uint8_t)(word >> (8 * i));
      if (byte % 4 != 0) fail("sample is not an ADC code");
      adc[i] = byte / 4;
    }
    front_mark_t mark = {0};
    mark.start = words == 0;
    int erase = 0;
    int erase_valid = 0;
    front_cond_word(&cond, adc, &mark, out, &erase, &erase_valid);
    for (int i = 0; i < FRONT_LANES; i++) conditioned[words][i] = (int8_t)out[i];
    words++;
  }
  fclose(file);

  // Take frame 0's gate and the servo rows
  file = open_part(argv[1], ".truth");
  long gate = -1;
  long stop = -1;
  while (fgets(line, sizeof line, file)) {
    int frame;
    if (line[0] == '#') continue;
    if (sscanf(line, "%d %ld %ld", &frame, &gate, &stop) != 3) fail("bad truth line");
    if (frame == 0) break;
  }
  fclose(file);
  if (gate < 0) fail("no frame 0 in the truth file");
  file = open_part(argv[1], ".zone");
  uint64_t rows[2][2];
  int count = 0;
  while (fgets(line, sizeof line, file)) {
    if (line[0] == '#') continue;
    line[strcspn(line, "\r\n")] = 0;
    front_row_t row;
    if (count < 2 && parse_row(line, &row) == 0) {
      rows[count][0] = (uint64_t)row.word[1] << 32 | row.word[0];
      rows[count][1] = (uint64_t)row.word[3] << 32 | row.word[2];
      count++;
    }
  }
  fclose(file);
  if (count != 2) fail("the zone file needs two rows");

  // Demodulate and write the frame
  mks_fields_t fields;
  mks_fields_unpack(&fields, rows[0], rows[1]);
  mks_input_t input = {(const int8_t(*)[MKS_LANES])conditioned, words, gate};
  mks_result_t result;
  mks_demod(&fields, &input, stop - gate, tag, set, 0, &result);
  if (result.kind != MKS_FRAME) fail("the model finds no whole frame");
  FILE *out = fopen(argv[5], "w");
  if (out == NULL) fail("cannot write the output");
  fprintf(out, "mark %d\nwords", result.mark);
  for (int w = 0; w < MKS_FRAME_WORDS; w++) fprintf(out, " %08x", result.word[w]);
  fprintf(out, "\n");
  fclose(out);
  printf("servo_chain_vectors: mark %d track %u sector %u pes %.4f qpes %.4f, written %s\n",
         result.mark, result.track, result.sector, result.pes / 16384.0, result.qpes / 16384.0,
         argv[5]);
  return 0;
}
