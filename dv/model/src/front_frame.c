// Framing model

#include <string.h>

#include "mk_model_front.h"

#define POSITION_MAX 65535

void front_frame_zone(front_frame_zone_t *zone, const front_row_t *row2, const front_row_t *row3) {
  zone->pre_len = (int)front_row_field(row2, 0, 12);
  zone->sm1_len = (int)front_row_field(row2, 16, 6);
  zone->gap_len = (int)front_row_field(row2, 24, 8);
  zone->sm1_pattern = front_row_field(row2, 32, 32);
  zone->pad_len = (int)front_row_field(row2, 64, 8);
  zone->pad_pattern = (int)front_row_field(row2, 80, 16);
  zone->sm2_len = (int)front_row_field(row3, 0, 6);
  zone->sm2_en = (int)front_row_field(row3, 7, 1);
  zone->sm2_pattern = front_row_field(row3, 32, 32);
  zone->sync_start = (int)front_row_field(row3, 64, 16);
  zone->sync_len = (int)front_row_field(row3, 80, 16);
  zone->sync_margin = (int)front_row_field(row3, 96, 8);
  zone->sm1_tol = (int)front_row_field(row3, 104, 4);
  zone->sm2_tol = (int)front_row_field(row3, 108, 4);
  zone->qual_breaks = (int)front_row_field(row3, 112, 4);
  zone->qual_ext = (int)front_row_field(row3, 120, 5);
}

void front_frame_reset(front_frame_t *frame) {
  memset(frame, 0, sizeof(*frame));
}

// Keep both rows, and rebuild the next fields from them
void front_frame_row(front_frame_t *frame, int index, const front_row_t *row) {
  if (index == FRONT_ROW_FRAME || index == FRONT_ROW_MARKS) {
    frame->rows[index - FRONT_ROW_FRAME] = *row;
    front_frame_zone(&frame->next, &frame->rows[0], &frame->rows[1]);
  }
}

static int stream_bit(const front_frame_t *frame, int index) {
  return index < 0 ? -1 : frame->bit[index % FRONT_HISTORY];
}

// Bits before the first beat after reset read as 0 in the preamble test
static int breaks_preamble(const front_frame_t *frame, int index) {
  int before = index < 2 ? 0 : frame->bit[(index - 2) % FRONT_HISTORY];

  return before == frame->bit[index % FRONT_HISTORY];
}

// Mismatches of a mark against the bits ending at stream index end
static int mismatches(const front_frame_t *frame, int end, int length, uint32_t pattern) {
  int count = 0;

  for (int i = 0; i < length; i++) {
    int bit = stream_bit(frame, end - length + 1 + i);

    if (bit != (int)((pattern >> (i % 32)) & 1)) {
      count++;
    }
  }
  return count;
}

static void add_event(front_frame_t *frame, front_event_t events[2], int *count, int kind) {
  events[*count].kind = kind;
  events[*count].tag = frame->tag;
  events[*count].record = frame->record;
  (*count)++;
}

// Take a candidate or its replacement, and restart the codeword beats from it
static void take_candidate(front_frame_t *frame, int mark, int position, int count) {
  const front_frame_zone_t *zone = &frame->current;

  frame->candidate_mark = mark;
  frame->candidate_position = position;
  frame->candidate_mismatches = count;
  frame->codeword_start = position + 1;
  if (mark == 1) {
    frame->codeword_start += zone->gap_len + (zone->sm2_en ? zone->sm2_len : 0);
  }
  frame->codeword_beat = 0;
  frame->info.found = 1;
  frame->info.mark = mark;
  frame->info.position = position;
  frame->info.mismatches = count;
}

// Close a truncated sector toward the line detector with a stop beat, led by a start beat
// when no codeword beat of the gate has left
static int close_sector(front_frame_t *frame, front_cw_beat_t out[2]) {
  int count = 0;

  memset(out, 0, 2 * sizeof(out[0]));
  if (!frame->codeword_sent) {
    out[count].first = 1;
    out[count].closing = 1;
    out[count].delay = count + 1;
    count++;
  }
  out[count].last = 1;
  out[count].closing = 1;
  out[count].delay = count + 1;
  count++;
  frame->info.closing = count;
  return count;
}

int front_frame_beat(front_frame_t *frame, const front_eq_beat_t *in, int code_mb,
                     front_cw_beat_t out[2], int *emitted, front_event_t events[2]) {
  const front_frame_zone_t *zone;
  int event_count = 0;
  int best_position[3] = {-1, -1, -1};
  int best_count[3] = {0, 0, 0};
  int tie[3] = {0, 0, 0};
  int qualify = 0;
  int base = frame->stream;

  *emitted = 0;

  // Keep the stream bits and samples
  for (int lane = 0; lane < FRONT_LANES; lane++) {
    int index = (base + lane) % FRONT_HISTORY;

    frame->bit[index] = (uint8_t)((in->bits >> lane) & 1);
    frame->y[index] = in->y[lane];
    for (int reader = 0; reader < FRONT_READERS; reader++) {
      frame->x[index][reader] = in->x[reader][lane];
    }
    frame->erase[index] = (in->erase >> lane) & 1;
  }
  frame->stream += FRONT_LANES;

  // Open a gate at its start marker
  if (in->mark.start) {
    frame->current = frame->next;
    frame->active = 1;
    frame->tag = in->mark.tag;
    frame->record = in->mark.record;
    frame->position = 0;
    frame->beat = 0;
    frame->breaks = 0;
    frame->qualified = 0;
    frame->searching = 1;
    frame->candidate = 0;
    frame->done = 0;
    frame->codeword_sent = 0;
    frame->codeword_beats = 4100 + 32 * code_mb + 1;
    memset(&frame->info, 0, sizeof(frame->info));
    frame->info.qualified_beat = -1;
  }
  zone = &frame->current;

  // End the gate at its stop marker
  if (in->mark.stop) {
    if (frame->active && !frame->candidate && frame->searching) {
      add_event(frame, events, &event_count, FRONT_EVENT_NOSYNC);
    } else if (frame->active && frame->candidate && !frame->done) {
      add_event(frame, events, &event_count, FRONT_EVENT_TRUNC);
      *emitted = close_sector(frame, out);
    }
    frame->active = 0;
    return event_count;
  }
  if (!frame->active) {
    return event_count;
  }
  if (in->bits_known != 0xff) {
    frame->info.unknown_bits++;
  }

  // End the search at the first beat whose lane 0 lies beyond both windows
  if (frame->searching && !frame->candidate) {
    int last = zone->sync_start + zone->sync_len - 1;

    if (zone->sm2_en) {
      last += zone->gap_len + zone->sm2_len;
    }
    if ((frame->position > POSITION_MAX ? POSITION_MAX : frame->position) > last) {
      frame->searching = 0;
      add_event(frame, events, &event_count, FRONT_EVENT_NOSYNC);
    }
  }

  // Qualify the preamble and search each lane
  for (int lane = 0; lane < FRONT_LANES; lane++) {
    int index = base + lane;
    int unsaturated = frame->position + lane;
    int position = unsaturated > POSITION_MAX ? POSITION_MAX : unsaturated;
    int window = 32 + zone->qual_ext;

    // Count the breaks of the window that ends here, inside the gate only
    frame->broken[index % FRONT_HISTORY] = (uint8_t)breaks_preamble(frame, index);
    frame->breaks += frame->broken[index % FRONT_HISTORY];
    if (unsaturated >= window) {
      frame->breaks -= frame->broken[(index - window) % FRONT_HISTORY];
    }
    if (unsaturated >= window - 1 && frame->breaks <= zone->qual_breaks && !frame->qualified) {
      qualify = 1;
    }
    if (!frame->qualified || !frame->searching) {
      continue;
    }
    for (int mark = 1; mark <= 2; mark++) {
      int length = mark == 1 ? zone->sm1_len : zone->sm2_len;
      int tolerance = mark == 1 ? zone->sm1_tol : zone->sm2_tol;
      uint32_t pattern = mark == 1 ? zone->sm1_pattern : zone->sm2_pattern;
      int open = zone->sync_start + (mark == 2 ? zone->gap_len + zone->sm2_len : 0);
      int count;

      if (mark == 2 && !zone->sm2_en) {
        continue;
      }
      if (position < open || position >= open + zone->sync_len) {
        continue;
      }
      if (frame->candidate && (mark != frame->candidate_mark ||
                               unsaturated <= frame->candidate_position ||
                               unsaturated > frame->span_end)) {
        continue;
      }
      count = mismatches(frame, index, length, pattern);
      if (count <= tolerance && (best_position[mark] < 0 || count < best_count[mark])) {
        best_position[mark] = unsaturated;
        best_count[mark] = count;
        tie[mark] = 0;
      } else if (count <= tolerance && count == best_count[mark]) {
        tie[mark] = 1;
      }
    }
  }

  // Take the first match or a better one within the tentative span
  if (frame->searching && !frame->candidate) {
    int mark = best_position[1] >= 0 ? 1 : (best_position[2] >= 0 ? 2 : 0);

    if (mark) {
      int length = mark == 1 ? zone->sm1_len : zone->sm2_len;

      take_candidate(frame, mark, best_position[mark], best_count[mark]);
      frame->info.rival = mark == 1 && best_position[2] >= 0;
      frame->info.tie = tie[mark];
      frame->candidate = 1;
      frame->span_end = best_position[mark] + zone->sync_margin + length;
      add_event(frame, events, &event_count, FRONT_EVENT_SYNC);
    }
  } else if (frame->searching) {
    int mark = frame->candidate_mark;

    if (best_position[mark] >= 0 && best_count[mark] < frame->candidate_mismatches) {
      take_candidate(frame, mark, best_position[mark], best_count[mark]);
      frame->info.replaced++;
    }
  }

  // Stop searching past the tentative span
  if (frame->searching && frame->candidate &&
      frame->position + FRONT_LANES - 1 >= frame->span_end) {
    frame->searching = 0;
  }

  // Emit the codeword beat whose last bit is in this beat
  if (frame->candidate && !frame->done) {
    int first = frame->codeword_start + FRONT_LANES * frame->codeword_beat;
    int end = first + FRONT_LANES - 1;

    if (end >= frame->position && end < frame->position + FRONT_LANES) {
      memset(out, 0, sizeof(out[0]));
      out->first = frame->codeword_beat == 0;
      out->last = frame->codeword_beat == frame->codeword_beats - 1;
      for (int lane = 0; lane < FRONT_LANES; lane++) {
        int index = (base + first + lane - frame->position) % FRONT_HISTORY;

        out->y[lane] = frame->y[index];
        for (int reader = 0; reader < FRONT_READERS; reader++) {
          out->x[reader][lane] = frame->x[index][reader];
        }
        out->erase |= frame->erase[index] << lane;
      }
      *emitted = 1;
      frame->codeword_sent = 1;
      frame->codeword_beat++;
      if (out->last) {
        frame->done = 1;
        add_event(frame, events, &event_count, FRONT_EVENT_DONE);
      }
    }
  }

  if (qualify) {
    frame->qualified = 1;
    frame->info.qualified_beat = frame->beat + 1;
  }
  frame->position += FRONT_LANES;
  frame->beat++;
  return event_count;
}
