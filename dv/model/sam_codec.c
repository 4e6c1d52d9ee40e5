// Encoders, syndromes and codeword solvers
#include <string.h>

#include "sam_model_int.h"

static uint8_t row_generator[3];
static uint8_t col_generator[32];
static int generators_ready = 0;
static int col_reason_last = SM_COL_OK;

// Build a generator with roots alpha^1..alpha^count, lowest coefficient first
static void build_generator(uint8_t *generator, int count) {
  int root;
  int k;

  memset(generator, 0, (size_t)(count + 1));
  generator[0] = 1;
  for (root = 1; root <= count; root++) {
    uint8_t value = field_pow(root);
    for (k = root; k >= 1; k--) {
      generator[k] = (uint8_t)(generator[k - 1] ^ field_mul(value, generator[k]));
    }
    generator[0] = field_mul(value, generator[0]);
  }
}

static void codec_setup(void) {
  sm_field_setup();
  if (generators_ready) {
    return;
  }
  build_generator(row_generator, 2);
  build_generator(col_generator, 31);
  generators_ready = 1;
}

// Divide data * x^count by the generator, highest degree first in and out
static void systematic_remainder(const uint8_t *data, int length, const uint8_t *generator, int count,
                                 uint8_t *parity) {
  uint8_t remainder[32];
  int index;
  int k;

  memset(remainder, 0, sizeof(remainder));
  for (index = 0; index < length; index++) {
    uint8_t feedback = (uint8_t)(data[index] ^ remainder[count - 1]);
    for (k = count - 1; k >= 1; k--) {
      remainder[k] = (uint8_t)(remainder[k - 1] ^ field_mul(feedback, generator[k]));
    }
    remainder[0] = field_mul(feedback, generator[0]);
  }
  for (k = 0; k < count; k++) {
    parity[k] = remainder[count - 1 - k];
  }
}

void sm_encode_block(uint8_t block[SM_ROWS][SM_COLS]) {
  uint8_t column[SM_ROWS];
  uint8_t parity[32];
  int row;
  int col;

  codec_setup();

  // C1 parity of the data rows
  for (row = 0; row < SM_DATA_ROWS; row++) {
    systematic_remainder(block[row], SM_DATA_COLS, row_generator, 2, parity);
    block[row][SM_DATA_COLS] = parity[0];
    block[row][SM_DATA_COLS + 1] = parity[1];
  }

  // C2 parity and extension of every column
  for (col = 0; col < SM_COLS; col++) {
    uint8_t extension = 0;
    for (row = 0; row < SM_DATA_ROWS; row++) {
      column[row] = block[row][col];
    }
    systematic_remainder(column, SM_DATA_ROWS, col_generator, 31, parity);
    for (row = SM_DATA_ROWS; row < SM_EXT_ROW; row++) {
      block[row][col] = parity[row - SM_DATA_ROWS];
    }
    for (row = 0; row < SM_EXT_ROW; row++) {
      extension ^= block[row][col];
    }
    block[SM_EXT_ROW][col] = extension;
  }
}

void sm_row_syndromes(const uint8_t *row, uint8_t *s1, uint8_t *s2) {
  uint8_t alpha1 = 2;
  uint8_t alpha2 = 4;
  uint8_t acc1 = 0;
  uint8_t acc2 = 0;
  int col;

  for (col = 0; col < SM_COLS; col++) {
    acc1 = (uint8_t)(field_mul(acc1, alpha1) ^ row[col]);
    acc2 = (uint8_t)(field_mul(acc2, alpha2) ^ row[col]);
  }
  *s1 = acc1;
  *s2 = acc2;
}

void sm_col_syndromes(const uint8_t block[SM_ROWS][SM_COLS], int col, uint8_t *syn) {
  uint8_t column[SM_ROWS];
  int row;

  for (row = 0; row < SM_ROWS; row++) {
    column[row] = block[row][col];
  }
  sm_syndromes_col(column, syn);
}

void sm_syndromes_row(const unsigned char *row, unsigned char *syn) {
  sm_field_setup();
  sm_row_syndromes(row, &syn[0], &syn[1]);
}

void sm_syndromes_col(const unsigned char *col, unsigned char *syn) {
  int j;
  int row;

  sm_field_setup();

  // S_0 over all 256 rows, Horner over rows 0..254 for the rest
  syn[0] = 0;
  for (row = 0; row < SM_ROWS; row++) {
    syn[0] ^= col[row];
  }
  for (j = 1; j < SM_CSYN; j++) {
    uint8_t step = field_pow(j);
    uint8_t acc = 0;
    for (row = 0; row < SM_EXT_ROW; row++) {
      acc = (uint8_t)(field_mul(acc, step) ^ col[row]);
    }
    syn[j] = acc;
  }
}

// Berlekamp-Massey with the erasure locator loaded first
static int key_equation(const uint8_t *syn, int eps, const uint8_t *erase_rows, uint8_t *lambda) {
  uint8_t previous[SM_CSYN + 1];
  uint8_t saved[SM_CSYN + 1];
  uint8_t last_discrepancy = 1;
  int length = eps;
  int shift = 1;
  int index;
  int k;

  // erasure locator over rows 0..254, row 255 adds length only
  memset(lambda, 0, SM_CSYN + 1);
  lambda[0] = 1;
  for (index = 0; index < eps; index++) {
    int row = erase_rows[index];
    uint8_t locator;
    if (row == SM_EXT_ROW) {
      continue;
    }
    locator = row_locator(row);
    for (k = SM_CSYN; k >= 1; k--) {
      lambda[k] ^= field_mul(locator, lambda[k - 1]);
    }
  }
  memcpy(previous, lambda, sizeof(previous));

  for (k = eps; k < SM_CSYN; k++) {
    uint8_t discrepancy = 0;
    uint8_t scale;
    for (index = 0; index <= length && index <= k; index++) {
      discrepancy ^= field_mul(lambda[index], syn[k - index]);
    }
    if (discrepancy == 0) {
      shift++;
      continue;
    }
    scale = field_div(discrepancy, last_discrepancy);
    memcpy(saved, lambda, sizeof(saved));
    for (index = shift; index <= SM_CSYN; index++) {
      lambda[index] ^= field_mul(scale, previous[index - shift]);
    }
    if (2 * length <= k + eps) {
      length = k + 1 + eps - length;
      memcpy(previous, saved, sizeof(previous));
      last_discrepancy = discrepancy;
      shift = 1;
    } else {
      shift++;
    }
  }
  return length;
}

static uint8_t poly_eval(const uint8_t *poly, int degree, uint8_t x) {
  uint8_t acc = 0;
  int k;
  for (k = degree; k >= 0; k--) {
    acc = (uint8_t)(field_mul(acc, x) ^ poly[k]);
  }
  return acc;
}

int sm_col_kes(const unsigned char *syn, int eps, const unsigned char *erase_rows, unsigned char *lambda,
               unsigned char *omega) {
  int length;
  int k;
  int index;

  sm_field_setup();
  if (eps < 0 || eps > SM_CSYN) {
    memset(lambda, 0, SM_CSYN + 1);
    memset(omega, 0, SM_CSYN);
    return -1;
  }
  length = key_equation(syn, eps, erase_rows, lambda);
  for (k = 0; k < SM_CSYN; k++) {
    uint8_t acc = 0;
    for (index = 0; index <= k; index++) {
      acc ^= field_mul(lambda[index], syn[k - index]);
    }
    omega[k] = acc;
  }
  return length;
}

int sm_col_decode(const unsigned char *syn, int eps, const unsigned char *erase_rows, unsigned char *err) {
  uint8_t lambda[SM_CSYN + 1];
  uint8_t omega[SM_CSYN];
  uint8_t derivative[SM_CSYN + 1];
  uint8_t residual;
  int length;
  int degree;
  int roots = 0;
  int row;
  int k;

  sm_field_setup();
  memset(err, 0, SM_ROWS);
  if (eps < 0 || eps > SM_CSYN) {
    col_reason_last = SM_COL_TOO_MANY;
    return 0;
  }
  length = sm_col_kes(syn, eps, erase_rows, lambda, omega);

  degree = 0;
  for (k = 0; k <= SM_CSYN; k++) {
    if (lambda[k] != 0) {
      degree = k;
    }
  }

  // capacity and length rules
  if (2 * (length - eps) + eps > SM_CSYN) {
    col_reason_last = SM_COL_TOO_MANY;
    return 0;
  }
  if (length - degree > 1) {
    col_reason_last = SM_COL_LENGTH;
    return 0;
  }

  // formal derivative keeps the odd terms
  memset(derivative, 0, sizeof(derivative));
  for (k = 1; k <= SM_CSYN; k += 2) {
    derivative[k - 1] = lambda[k];
  }

  // Chien search and Forney over rows 0..254
  for (row = 0; row < SM_EXT_ROW; row++) {
    uint8_t locator = row_locator(row);
    uint8_t inverse = field_div(1, locator);
    uint8_t slope;
    if (poly_eval(lambda, degree, inverse) != 0) {
      continue;
    }
    roots++;
    slope = poly_eval(derivative, SM_CSYN, inverse);
    if (slope == 0) {
      continue;
    }
    err[row] = field_mul(locator, field_div(poly_eval(omega, SM_CSYN - 1, inverse), slope));
  }
  if (roots != degree) {
    memset(err, 0, SM_ROWS);
    col_reason_last = SM_COL_ROOTS;
    return 0;
  }

  // extension row takes the S_0 residual
  residual = syn[0];
  for (row = 0; row < SM_EXT_ROW; row++) {
    residual ^= err[row];
  }
  if (length - degree == 1) {
    err[SM_EXT_ROW] = residual;
  } else if (residual != 0) {
    memset(err, 0, SM_ROWS);
    col_reason_last = SM_COL_RESIDUAL;
    return 0;
  }
  col_reason_last = SM_COL_OK;
  return 1;
}

int sm_col_reason(void) {
  return col_reason_last;
}

int sm_row_solve(int s1, int s2, int *col, int *value) {
  int power;

  sm_field_setup();
  *col = -1;
  *value = 0;
  if ((s1 & 0xff) == 0 || (s2 & 0xff) == 0) {
    return 0;
  }
  power = sm_log_table[field_div((uint8_t)s2, (uint8_t)s1)];
  if (power > 174) {
    return 0;
  }
  *col = 174 - power;
  *value = field_div(field_mul((uint8_t)s1, (uint8_t)s1), (uint8_t)s2);
  return 1;
}

int sm_row_solve1(int s1, int s2, int col, int *value) {
  uint8_t locator;
  uint8_t error;

  sm_field_setup();
  locator = col_locator(col);
  error = field_div((uint8_t)s1, locator);
  *value = error;
  return field_mul(error, field_mul(locator, locator)) == (uint8_t)s2;
}

int sm_row_solve2(int s1, int s2, int col_a, int col_b, int *value_a, int *value_b) {
  uint8_t locator_a;
  uint8_t locator_b;
  uint8_t error_a;
  uint8_t error_b;

  sm_field_setup();
  *value_a = 0;
  *value_b = 0;
  if (col_a == col_b) {
    return 0;
  }
  locator_a = col_locator(col_a);
  locator_b = col_locator(col_b);

  // e_b from S2 + X_a S1, then e_a from S1
  error_b = field_div((uint8_t)(s2 ^ field_mul(locator_a, (uint8_t)s1)),
                      field_mul(locator_b, (uint8_t)(locator_a ^ locator_b)));
  error_a = field_div((uint8_t)(s1 ^ field_mul(error_b, locator_b)), locator_a);
  *value_a = error_a;
  *value_b = error_b;
  return 1;
}

int sm_weight_ok(int value) {
  int ones = 0;
  int bit;
  for (bit = 0; bit < 8; bit++) {
    ones += (value >> bit) & 1;
  }
  return ones <= 2;
}
