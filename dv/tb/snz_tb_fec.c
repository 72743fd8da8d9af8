/* =============================================================================
 * snz_tb_fec.c
 * RS(64,62) flit code of FEC mode through DPI-C
 * ============================================================================= */

#include <zlib.h>
#include "svdpi.h"

#define FLIT_BYTES       256
#define CRC_BYTES        252
#define CODEWORDS        4
#define SYMBOLS          64
#define PARITY_LOW       58
#define PARITY_HIGH      59
#define FIELD_POLYNOMIAL 0x11d
#define FIELD_ORDER      255

#define STATUS_CLEAN         0u
#define STATUS_CORRECTED     1u
#define STATUS_UNCORRECTABLE 2u

#ifdef __cplusplus
extern "C" {
#endif

/* -----------------------------------------------------------------------------
 * GF(2^8) tables
 * ----------------------------------------------------------------------------- */
static unsigned char field_exp[2 * FIELD_ORDER];
static int           field_log[256];
static int           field_ready;

static void field_init(void) {
  unsigned int value = 1;

  if (field_ready) return;
  for (int i = 0; i < 256; i++) field_log[i] = -1;
  for (int i = 0; i < FIELD_ORDER; i++) {
    field_exp[i] = (unsigned char)value;
    field_exp[i + FIELD_ORDER] = (unsigned char)value;
    field_log[value] = i;
    value <<= 1;
    if (value & 0x100u) value ^= FIELD_POLYNOMIAL;
  }
  field_ready = 1;
}

static unsigned int field_mul(unsigned int a, unsigned int b) {
  if (a == 0 || b == 0) return 0;
  return field_exp[field_log[a] + field_log[b]];
}

static unsigned int field_div(unsigned int a, unsigned int b) {
  if (a == 0) return 0;
  return field_exp[field_log[a] - field_log[b] + FIELD_ORDER];
}

/* -----------------------------------------------------------------------------
 * Flit bytes and codewords
 * ----------------------------------------------------------------------------- */
/* Bit 8*b+k of the flit is bit k of byte b */
static void flit_unpack(const svBitVecVal* bits, unsigned char* bytes) {
  for (int i = 0; i < FLIT_BYTES; i++) {
    bytes[i] = (unsigned char)((bits[i / 4] >> (8 * (i % 4))) & 0xffu);
  }
}

static void flit_pack(const unsigned char* bytes, svBitVecVal* bits) {
  for (int w = 0; w < FLIT_BYTES / 4; w++) {
    bits[w] = (svBitVecVal)bytes[4 * w] | ((svBitVecVal)bytes[4 * w + 1] << 8) |
              ((svBitVecVal)bytes[4 * w + 2] << 16) | ((svBitVecVal)bytes[4 * w + 3] << 24);
  }
}

static void codeword_syndromes(const unsigned char* bytes, int codeword, unsigned int* s0,
                               unsigned int* s1) {
  unsigned int sum = 0;
  unsigned int weighted = 0;

  for (int j = 0; j < SYMBOLS; j++) {
    unsigned int symbol = bytes[4 * j + codeword];
    sum ^= symbol;
    weighted ^= field_mul(symbol, field_exp[j]);
  }
  *s0 = sum;
  *s1 = weighted;
}

/* -----------------------------------------------------------------------------
 * Encoder
 * ----------------------------------------------------------------------------- */
/* Bytes 232 to 239 and 252 to 255 of the input are ignored */
void snz_tb_fec_encode(const svBitVecVal* data, svBitVecVal* flit) {
  unsigned char bytes[FLIT_BYTES];
  unsigned int  crc;

  field_init();
  flit_unpack(data, bytes);

  /* CRC with the parity bytes zero */
  for (int c = 0; c < CODEWORDS; c++) {
    bytes[4 * PARITY_LOW + c] = 0;
    bytes[4 * PARITY_HIGH + c] = 0;
  }
  crc = (unsigned int)crc32(0L, bytes, CRC_BYTES);
  for (int i = 0; i < 4; i++) bytes[CRC_BYTES + i] = (unsigned char)(crc >> (8 * i));

  /* Parity last, over the CRC too */
  for (int c = 0; c < CODEWORDS; c++) {
    unsigned int s0;
    unsigned int s1;
    unsigned int low;
    codeword_syndromes(bytes, c, &s0, &s1);
    low = field_div(s1 ^ field_mul(s0, field_exp[PARITY_HIGH]),
                    field_exp[PARITY_LOW] ^ field_exp[PARITY_HIGH]);
    bytes[4 * PARITY_LOW + c] = (unsigned char)low;
    bytes[4 * PARITY_HIGH + c] = (unsigned char)(low ^ s0);
  }
  flit_pack(bytes, flit);
}

/* -----------------------------------------------------------------------------
 * Syndromes and decoder
 * ----------------------------------------------------------------------------- */
/* Byte 2c holds S0 of codeword c, byte 2c+1 its S1 */
void snz_tb_fec_syndromes(const svBitVecVal* flit, svBitVecVal* syndromes) {
  unsigned char bytes[FLIT_BYTES];

  field_init();
  flit_unpack(flit, bytes);
  syndromes[0] = 0;
  syndromes[1] = 0;
  for (int c = 0; c < CODEWORDS; c++) {
    unsigned int s0;
    unsigned int s1;
    codeword_syndromes(bytes, c, &s0, &s1);
    syndromes[c / 2] |= (svBitVecVal)(s0 | (s1 << 8)) << (16 * (c % 2));
  }
}

/* Status of codeword c in status bits 2c+1:2c, its corrected position in
 * positions bits 6c+5:6c (zero unless corrected) */
void snz_tb_fec_decode(const svBitVecVal* flit, svBitVecVal* corrected, svBitVecVal* status,
                       svBitVecVal* positions) {
  unsigned char bytes[FLIT_BYTES];

  field_init();
  flit_unpack(flit, bytes);
  status[0] = 0;
  positions[0] = 0;
  for (int c = 0; c < CODEWORDS; c++) {
    unsigned int s0;
    unsigned int s1;
    unsigned int verdict;
    codeword_syndromes(bytes, c, &s0, &s1);
    if (s0 == 0 && s1 == 0) {
      verdict = STATUS_CLEAN;
    } else if (s0 == 0 || s1 == 0) {
      verdict = STATUS_UNCORRECTABLE;
    } else {
      int j = (field_log[s1] - field_log[s0] + FIELD_ORDER) % FIELD_ORDER;
      if (j < SYMBOLS) {
        bytes[4 * j + c] ^= (unsigned char)s0;
        positions[0] |= (svBitVecVal)j << (6 * c);
        verdict = STATUS_CORRECTED;
      } else {
        verdict = STATUS_UNCORRECTABLE;
      }
    }
    status[0] |= (svBitVecVal)verdict << (2 * c);
  }
  flit_pack(bytes, corrected);
}

#ifdef __cplusplus
}
#endif
