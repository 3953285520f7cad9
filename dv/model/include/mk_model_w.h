// Write path reference model

#ifndef MK_MODEL_W_H
#define MK_MODEL_W_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Sector and code sizes
#define MKW_Z 256
#define MKW_NB_MAX 152
#define MKW_MB_MAX 24
#define MKW_LAYER_BLOCKS_MAX 64
#define MKW_NNZ_MAX 768
#define MKW_USER_BYTES 4096
#define MKW_DATA_BEATS 512
#define MKW_PAYLOAD_BITS 32800
#define MKW_CODEWORD_MAX (MKW_NB_MAX * MKW_Z)

// Code lists as loaded over APB
typedef struct {
  int mb;
  int nb;
  int k;
  int x;
  int m;
  int dec_count;
  int enc_count;
  uint32_t dec[MKW_NNZ_MAX];
  uint32_t enc[MKW_NNZ_MAX];
} mkw_code_t;

// Read <dir>/<name>_dec.hex, _enc.hex and .txt, return 0 on success
int mkw_code_read(mkw_code_t *code, const char *dir, const char *name);

// Loader checks in order, return 0 when all hold, else the first failing number
int mkw_code_check(mkw_code_t *code);

// Code list checksum over the information blocks of one list
uint32_t mkw_checksum_dec(const mkw_code_t *code);
uint32_t mkw_checksum_enc(const mkw_code_t *code);

// Shortened and transmitted lengths
int mkw_shortened_bits(const mkw_code_t *code);
int mkw_transmitted_bits(const mkw_code_t *code);

// CRC-32 of IEEE 802.3 over bytes
uint32_t mkw_crc32(const uint8_t *data, size_t count);

// Scrambler, one bit per byte, seed 0 taken as 0xFFFF
void mkw_scramble(uint16_t seed, uint8_t *bits, int count);

// Payload bits from 4,096 user bytes (data then CRC), one bit per byte
void mkw_payload(const uint8_t *user, uint8_t *payload);

// Systematic encoder from the encoder list, codeword bits one per byte.
// mkw_code_check must have passed, because it sets x and m.
void mkw_encode(const mkw_code_t *code, const uint8_t *info, uint8_t *codeword);

// Transmitted bits of a sector from user bytes and the scrambler seed
int mkw_sector_bits(const mkw_code_t *code, const uint8_t *user, uint16_t seed, uint8_t *bits);

// Seeded generator for payloads
typedef struct {
  uint64_t state;
} mkw_rng_t;

void mkw_rng_seed(mkw_rng_t *rng, uint64_t seed);
uint64_t mkw_rng_next(mkw_rng_t *rng);

// Zone fields the write path uses
typedef struct {
  uint32_t ratio;
  int pre_len;
  int sm1_len;
  uint32_t sm1_pattern;
  int gap_len;
  int sm2_en;
  int sm2_len;
  uint32_t sm2_pattern;
  int pad_len;
  uint32_t pad_pattern;
  uint8_t precomp[16];
  uint16_t seed;
} mkw_zone_t;

// Fields from a set's rows, row r word w holding row bits 32w+31 to 32w
void mkw_zone_from_rows(mkw_zone_t *zone, const uint32_t rows[32][4]);

// Write gate at the pins, f is the first low cycle or MKW_NEVER
#define MKW_NEVER INT64_MAX
#define MKW_GATES_MAX 64
#define MKW_BEATS_MAX (MKW_GATES_MAX * 1024)

typedef struct {
  int64_t t;
  int64_t f;
  int accepted;
  uint16_t tag;
  mkw_zone_t zone;
  const mkw_code_t *code;
} mkw_gate_t;

// Write-stream transfer (TVALID and TREADY high) at a pin cycle
typedef struct {
  int64_t cycle;
  uint64_t data;
  uint16_t user;
  int last;
} mkw_beat_t;

// Write status entry fields
#define MKW_ST_UNDERRUN (1u << 16)
#define MKW_ST_EARLY_END (1u << 17)
#define MKW_ST_LENGTH (1u << 18)
#define MKW_ST_TAG_MISMATCH (1u << 19)
#define MKW_ST_REFUSED (1u << 20)
#define MKW_ST_DROPPED (1u << 21)

// Gates the write path queues, and dropped gates that can wait for their packets
#define MKW_QUEUE_GATES 8
#define MKW_DROPS_MAX 255

// One gate's outcome
typedef struct {
  int dropped;
  int lost;
  int first_beat;
  int beat_count;
  int complete;
  int64_t last_beat_cycle;
  int64_t t0;
  int64_t t_last;
  int64_t end;
  int64_t push;
  uint32_t status;
  int64_t due[MKW_DATA_BEATS];
  int pushed[MKW_DATA_BEATS];
  int taken[MKW_DATA_BEATS];
  int header_bits;
  int sector_bits;
  int cycles;
  uint8_t *count;
  uint8_t *bits;
  uint32_t *precomp;
  uint8_t *codeword;
} mkw_sector_t;

// Expected pins in one cycle
typedef struct {
  int enable;
  int count;
  uint32_t bits;
  uint32_t precomp;
} mkw_pins_t;

typedef struct {
  mkw_code_t code;
  int gate_count;
  mkw_gate_t gate[MKW_GATES_MAX];
  int beat_count;
  mkw_beat_t beat[MKW_BEATS_MAX];
  mkw_sector_t sector[MKW_GATES_MAX];
} mkw_run_t;

// Bit-rate helpers
uint32_t mkw_ratio_clamped(uint32_t ratio);
int64_t mkw_bit_cycle(uint32_t ratio, int64_t bit);

// Header length and the pin cycle in which a data word is due
int mkw_header_bits(const mkw_zone_t *zone);
int64_t mkw_word_due(const mkw_gate_t *gate, int word);

// Evaluate every gate, return the number of stream rule violations found
int mkw_run(mkw_run_t *run, char *message, int length);
void mkw_run_free(mkw_run_t *run);

// Expected pins and TREADY in a pin cycle, after mkw_run
void mkw_pins_at(const mkw_run_t *run, int64_t cycle, mkw_pins_t *pins);
int mkw_tready_at(const mkw_run_t *run, int64_t cycle);

#ifdef __cplusplus
}
#endif

#endif
