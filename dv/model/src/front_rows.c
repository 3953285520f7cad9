// Zone rows of the model tools

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_front.h"

int front_row_parse(front_row_t *row, const char *hex) {
  char padded[33];
  if (strlen(hex) > 32) return -1;
  snprintf(padded, sizeof padded, "%32s", hex);
  for (int i = 0; i < 32; i++) if (padded[i] == ' ') padded[i] = '0';
  for (int w = 0; w < 4; w++) {
    char part[9];
    memcpy(part, padded + 24 - 8 * w, 8);
    part[8] = 0;
    row->word[w] = (uint32_t)strtoul(part, NULL, 16);
  }
  return 0;
}

int front_det_zone(det_param_t *param, const front_row_t *rows) {
  uint8_t vector[1280];
  front_frame_zone_t frame;
  memset(param, 0, sizeof(*param));
  param->g1 = front_row_signed(&rows[FRONT_ROW_TARGET], 0, 8);
  param->g2 = front_row_signed(&rows[FRONT_ROW_TARGET], 8, 8);
  param->head_known = (int)front_row_field(&rows[22], 0, 1);
  param->pad_known = (int)front_row_field(&rows[22], 1, 1);

  // Head: the last four bits of SM1, most recent in bit 0
  front_frame_zone(&frame, &rows[FRONT_ROW_FRAME], &rows[FRONT_ROW_MARKS]);
  if (frame.sm2_en || frame.gap_len) return -1;
  for (int i = 0; i < 4; i++) param->head |= (int)((frame.sm1_pattern >> (frame.sm1_len - 1 - i)) & 1) << i;
  param->pad = frame.pad_pattern & 0xff;

  // Conditions: three predictor taps, bias, weight and offset in 40 bits each
  for (int b = 0; b < 1280; b++) vector[b] = (uint8_t)front_row_field(&rows[12 + b / 128], b % 128, 1);
  for (int c = 0; c < DET_CONDITIONS; c++) {
    int field[6] = {0};
    const int width[6] = {7, 7, 7, 6, 8, 5};
    int low = 40 * c;
    for (int f = 0; f < 6; f++) {
      for (int i = 0; i < width[f]; i++) field[f] |= vector[low + i] << i;
      if (f < 4 && (field[f] >> (width[f] - 1))) field[f] -= 1 << width[f];
      low += width[f];
    }
    param->cond[c] = (det_cond_t){field[0], field[1], field[2], field[3], field[4], field[5]};
  }
  return 0;
}
