/* ECC reference decoder */

#include <stdint.h>
#include <stdio.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define DATA_BITS 32
#define CHECK_BITS 8
#define BEAT_BITS 40
#define DEVICE_BITS 8
#define NUM_DEVICES 5
#define BEATS_PER_LINE 16
#define POISON_MULTIPLIER 0x9E3779B9u

enum { VERDICT_CLEAN = 0, VERDICT_CORRECTED = 1, VERDICT_UNCORR = 2, VERDICT_POISON = 3, MODEL_FAULT = -1 };

static uint32_t columns[BEAT_BITS];

/* The code is defined by its columns alone. The decoder below never looks a
   syndrome up in a table: it tries error patterns and keeps those that
   turn the received beat into a codeword. */
void ecc_model_set_column(int bit_index, int column) {
  if (bit_index >= 0 && bit_index < BEAT_BITS) {
    columns[bit_index] = (uint32_t)column & 0xFFu;
  }
}

int ecc_model_check_bits(int data) {
  uint32_t check = 0;
  for (int b = 0; b < DATA_BITS; b++) {
    if (((uint32_t)data >> b) & 1u) {
      check ^= columns[b];
    }
  }
  return (int)check;
}

static uint64_t get_bits(const svBitVecVal *vector, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((vector[bit / 32] >> (bit % 32)) & 1u) {
      value |= (uint64_t)1 << i;
    }
  }
  return value;
}

static void set_bits(svBitVecVal *vector, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u) {
      vector[bit / 32] |= mask;
    } else {
      vector[bit / 32] &= ~mask;
    }
  }
}

static int is_codeword(uint64_t beat) {
  uint32_t data = (uint32_t)(beat & 0xFFFFFFFFu);
  uint32_t check = (uint32_t)(beat >> DATA_BITS) & 0xFFu;
  return (uint32_t)ecc_model_check_bits((int)data) == check;
}

static uint32_t syndrome_of(uint64_t beat) {
  uint32_t data = (uint32_t)(beat & 0xFFFFFFFFu);
  uint32_t check = (uint32_t)(beat >> DATA_BITS) & 0xFFu;
  return (uint32_t)ecc_model_check_bits((int)data) ^ check;
}

typedef struct {
  int fail;      /* received beat is not a codeword */
  int single;    /* one flipped bit restores a codeword */
  int uncorr;    /* nothing restores it in normal mode */
  int device;    /* device of the fix */
  int fault;     /* the search found more than one fix */
  uint64_t fixed;
} beat_result_t;

static beat_result_t decode_beat(uint64_t beat, int mark_valid, int mark_device) {
  beat_result_t result = {0, 0, 0, 0, 0, beat};
  if (is_codeword(beat)) {
    return result;
  }
  result.fail = 1;
  int found = 0;
  if (!mark_valid) {
    /* Try every single-bit error */
    for (int b = 0; b < BEAT_BITS; b++) {
      uint64_t candidate = beat ^ ((uint64_t)1 << b);
      if (is_codeword(candidate)) {
        found++;
        result.fixed = candidate;
        result.device = b / DEVICE_BITS;
      }
    }
    result.single = (found == 1);
    result.uncorr = (found == 0);
    if (found == 0) {
      result.fixed = beat;
    }
  } else {
    /* Try every error value of the marked device */
    for (uint64_t value = 1; value < (1u << DEVICE_BITS); value++) {
      uint64_t candidate = beat ^ (value << (DEVICE_BITS * mark_device));
      if (is_codeword(candidate)) {
        found++;
        result.fixed = candidate;
      }
    }
    result.device = mark_device;
    if (found != 1) {
      result.fixed = beat;
    }
  }
  result.fault = (found > 1) || (mark_valid && found != 1);
  return result;
}

void ecc_model_decode(const svBitVecVal *beats, int mark_valid, int mark_device, svBitVecVal *data,
                      int *verdict, int *err_beat, int *err_syndrome, int *err_device) {
  int singles = 0;
  int uncorr = 0;
  int erased = 0;
  int fault = 0;
  int poison = 1;

  *err_beat = 0;
  *err_syndrome = 0;
  *err_device = 0;
  int first_found = 0;

  for (int k = 0; k < BEATS_PER_LINE; k++) {
    uint64_t beat = get_bits(beats, k * BEAT_BITS, BEAT_BITS);
    beat_result_t result = decode_beat(beat, mark_valid, mark_device);
    uint32_t word = (uint32_t)(result.fixed & 0xFFFFFFFFu);
    set_bits(data, k * DATA_BITS, DATA_BITS, word);

    if (result.fail && !first_found) {
      first_found = 1;
      *err_beat = k;
      *err_syndrome = (int)syndrome_of(beat);
      *err_device = (result.single || mark_valid) ? result.device : 0;
    }
    singles += result.single;
    uncorr |= result.uncorr;
    erased |= mark_valid && result.fail;
    fault |= result.fault;
    if (word != (uint32_t)(POISON_MULTIPLIER * (uint32_t)(k + 1))) {
      poison = 0;
    }
  }

  if (fault) {
    *verdict = MODEL_FAULT;
  } else if (poison) {
    *verdict = VERDICT_POISON;
  } else if (mark_valid) {
    *verdict = erased ? VERDICT_CORRECTED : VERDICT_CLEAN;
  } else if (uncorr || singles > 1) {
    *verdict = VERDICT_UNCORR;
  } else if (singles == 1) {
    *verdict = VERDICT_CORRECTED;
  } else {
    *verdict = VERDICT_CLEAN;
  }

  /* An uncorrectable line names no device */
  if (*verdict == VERDICT_UNCORR) {
    *err_device = 0;
  }
}

#ifdef __cplusplus
}
#endif
