// Column code reference for the column decoder testbenches

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define ROWS 256
#define EXT 255
#define NSYN 32
#define MAXERA 32
#define POLY_LEN 64

static uint8_t gexp[512];
static int glog[256];
static int ready;
static uint64_t rng_state = 1;

// current block and column
static int blk_eps;
static int blk_erase[MAXERA];
static int blk_map[ROWS];
static int blk_flags_en;
static int blk_flag_limit;
static int col_flag[ROWS];
static int col_eps;
static int col_erase[ROWS];
static int col_dropped;
static uint8_t col_sent[ROWS];
static uint8_t col_recv[ROWS];
static uint8_t col_syn[NSYN];
static int col_nerr;
static int col_decodable;

// reference decode of the current column
static int ref_len;
static int ref_deg;
static uint8_t ref_lambda[POLY_LEN];
static uint8_t ref_omega[NSYN];
static int ref_ok;
static int ref_reason;
static int ref_ncorr;
static int ref_row[40];
static uint8_t ref_val[40];
static uint8_t key_scale = 1;

// field
static void gf_init(void) {
  int x = 1;
  for (int i = 0; i < 255; i++) {
    gexp[i] = (uint8_t)x;
    gexp[i + 255] = (uint8_t)x;
    glog[x] = i;
    x <<= 1;
    if (x & 0x100) x ^= 0x11d;
  }
  glog[0] = -1;
  ready = 1;
}

static uint8_t gmul(uint8_t a, uint8_t b) {
  if (a == 0 || b == 0) return 0;
  return gexp[glog[a] + glog[b]];
}

static uint8_t ginv(uint8_t a) {
  if (a == 0) return 0;
  return gexp[(255 - glog[a]) % 255];
}

static uint8_t gpow(int e) {
  e %= 255;
  if (e < 0) e += 255;
  return gexp[e];
}

static uint8_t row_loc(int row) { return row == EXT ? 0 : gpow(254 - row); }

static uint8_t poly_eval(const uint8_t *p, int n, uint8_t x) {
  uint8_t acc = 0;
  for (int i = n - 1; i >= 0; i--) acc = gmul(acc, x) ^ p[i];
  return acc;
}

// random source
static uint64_t rnd64(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static int rnd(int n) { return (int)(rnd64() % (uint64_t)n); }

static uint8_t rnd_nz(void) { return (uint8_t)(1 + rnd(255)); }

void cd_seed(int seed) {
  if (!ready) gf_init();
  rng_state = 0x9e3779b97f4a7c15ull ^ ((uint64_t)(uint32_t)seed * 0x100000001b3ull);
  if (rng_state == 0) rng_state = 1;
  for (int i = 0; i < 8; i++) rnd64();
}

int cd_rand(int n) {
  if (!ready) gf_init();
  return n <= 0 ? 0 : rnd(n);
}

// systematic encoder, row r carries the coefficient of x^(254-r)
static void encode(uint8_t *col) {
  uint8_t gen[32];
  uint8_t rem[31];
  memset(gen, 0, sizeof gen);
  gen[0] = 1;
  for (int j = 1; j <= 31; j++) {
    uint8_t root = gpow(j);
    for (int i = j; i >= 1; i--) gen[i] = gen[i - 1] ^ gmul(gen[i], root);
    gen[0] = gmul(gen[0], root);
  }
  memset(rem, 0, sizeof rem);
  for (int r = 0; r < 224; r++) {
    uint8_t fb = col[r] ^ rem[30];
    for (int i = 30; i >= 1; i--) rem[i] = rem[i - 1] ^ gmul(fb, gen[i]);
    rem[0] = gmul(fb, gen[0]);
  }
  for (int i = 0; i < 31; i++) col[254 - i] = rem[i];
  uint8_t ext = 0;
  for (int r = 0; r < 255; r++) ext ^= col[r];
  col[EXT] = ext;
}

static void syndromes(const uint8_t *col, uint8_t *syn) {
  for (int j = 0; j < NSYN; j++) {
    uint8_t acc = 0;
    for (int r = 0; r < 255; r++) acc ^= gmul(col[r], gpow(j * (254 - r)));
    if (j == 0) acc ^= col[EXT];
    syn[j] = acc;
  }
}

// classic Berlekamp-Massey with erasures, Chien over rows 0..254, Forney
static void ref_decode(void) {
  uint8_t lam[POLY_LEN], bpol[POLY_LEN], tmp[POLY_LEN];
  int len, shift;
  uint8_t bdisc;
  memset(lam, 0, sizeof lam);
  lam[0] = 1;
  for (int k = 0; k < col_eps; k++) {
    uint8_t x = row_loc(col_erase[k]);
    for (int i = POLY_LEN - 1; i >= 1; i--) lam[i] ^= gmul(x, lam[i - 1]);
  }
  memcpy(bpol, lam, sizeof lam);
  len = col_eps;
  shift = 1;
  bdisc = 1;
  for (int r = col_eps; r < NSYN; r++) {
    uint8_t d = 0;
    for (int i = 0; i <= r; i++) d ^= gmul(lam[i], col_syn[r - i]);
    if (d == 0) {
      shift++;
      continue;
    }
    uint8_t coef = gmul(d, ginv(bdisc));
    memcpy(tmp, lam, sizeof lam);
    for (int i = POLY_LEN - 1; i >= shift; i--) lam[i] ^= gmul(coef, bpol[i - shift]);
    if (2 * len <= r + col_eps) {
      len = r + 1 + col_eps - len;
      memcpy(bpol, tmp, sizeof tmp);
      bdisc = d;
      shift = 1;
    } else {
      shift++;
    }
  }
  for (int i = NSYN + 1; i < POLY_LEN; i++) {
    if (lam[i] != 0) {
      fprintf(stderr, "coldec_ref: locator degree above 32\n");
      abort();
    }
  }
  memcpy(ref_lambda, lam, sizeof lam);
  ref_len = len;
  ref_deg = 0;
  for (int i = 0; i <= NSYN; i++)
    if (lam[i]) ref_deg = i;
  for (int k = 0; k < NSYN; k++) {
    uint8_t acc = 0;
    for (int i = 0; i <= k; i++) acc ^= gmul(lam[i], col_syn[k - i]);
    ref_omega[k] = acc;
  }

  // roots and values
  uint8_t deriv[NSYN + 1];
  memset(deriv, 0, sizeof deriv);
  for (int k = 1; k <= NSYN; k += 2) deriv[k - 1] = lam[k];
  int nroots = 0;
  int nval = 0;
  uint8_t resid = col_syn[0];
  int rows[40];
  uint8_t vals[40];
  for (int r = 0; r < 255; r++) {
    uint8_t xinv = gpow(r + 1);
    if (poly_eval(lam, NSYN + 1, xinv) != 0) continue;
    nroots++;
    uint8_t den = poly_eval(deriv, NSYN + 1, xinv);
    uint8_t num = gmul(row_loc(r), poly_eval(ref_omega, NSYN, xinv));
    uint8_t val = den ? gmul(num, ginv(den)) : 0;
    resid ^= val;
    if (val != 0) {
      rows[nval] = r;
      vals[nval] = val;
      nval++;
    }
  }
  ref_reason = 0;
  if (2 * (len - col_eps) + col_eps > NSYN)
    ref_reason = 1;
  else if (len - ref_deg > 1 || ref_deg > len)
    ref_reason = 2;
  else if (nroots != ref_deg)
    ref_reason = 3;
  else if (len == ref_deg && resid != 0)
    ref_reason = 4;
  ref_ok = ref_reason == 0;
  ref_ncorr = 0;
  if (ref_ok) {
    for (int i = 0; i < nval; i++) {
      ref_row[i] = rows[i];
      ref_val[i] = vals[i];
    }
    ref_ncorr = nval;
    if (len - ref_deg == 1 && resid != 0) {
      ref_row[ref_ncorr] = EXT;
      ref_val[ref_ncorr] = resid;
      ref_ncorr++;
    }
  }
}

// block erasure set: mode 0 none, 1 random count, 2 four tracks, 3 exact count given by arg
int cd_new_block(int mode, int arg) {
  int mark[ROWS];
  int eps = 0;
  if (!ready) gf_init();
  memset(mark, 0, sizeof mark);
  if (mode == 1) {
    eps = rnd(MAXERA + 1);
  } else if (mode == 2) {
    int tracks = 0;
    while (tracks < 4) {
      int t = rnd(32);
      if (mark[t]) continue;
      for (int r = t; r < ROWS; r += 32) mark[r] = 1;
      tracks++;
    }
  } else if (mode == 3) {
    eps = arg;
  }
  if (mode != 2) {
    int n = 0;
    // row 255 is erased now and then
    if (eps > 0 && rnd(4) == 0) {
      mark[EXT] = 1;
      n = 1;
    }
    while (n < eps) {
      int r = rnd(ROWS);
      if (mark[r]) continue;
      mark[r] = 1;
      n++;
    }
  }
  blk_eps = 0;
  for (int r = 0; r < ROWS; r++) {
    blk_map[r] = mark[r];
    if (mark[r]) blk_erase[blk_eps++] = r;
  }
  return blk_eps;
}

// byte flag rule of the block
void cd_set_flag_rule(int flags_en, int flag_limit) {
  blk_flags_en = flags_en;
  blk_flag_limit = flag_limit;
}

// erasures of the column from E and its flags: E with F when enabled and within the limit
static void choose_erasures(void) {
  int union_count = 0;
  int outside = 0;
  int use_union;
  for (int r = 0; r < ROWS; r++) {
    if (blk_map[r] || col_flag[r]) union_count++;
    if (col_flag[r] && !blk_map[r]) outside = 1;
  }
  use_union = blk_flags_en && union_count <= blk_flag_limit;
  col_eps = 0;
  for (int r = 0; r < ROWS; r++) {
    if (blk_map[r] || (use_union && col_flag[r])) col_erase[col_eps++] = r;
  }
  col_dropped = blk_flags_en && outside && !use_union;
}

int cd_eps(void) { return blk_eps; }
int cd_erase_row(int k) { return k < blk_eps ? blk_erase[k] : 0; }
int cd_col_eps(void) { return col_eps; }
int cd_col_dropped(void) { return col_dropped; }
int cd_col_flag(int row) { return col_flag[row]; }
int cd_col_erase_row(int k) { return k < col_eps ? col_erase[k] : 0; }

// column with errors: kind 0 decodable, 1 at capacity, 2 just beyond, 3 far beyond, 4 clean,
// 5 erasures only wrong, 7 one error. Rows of the column's erasures carry random bytes, and a
// flagged row left out of them is wrong half the time, on top of the kind's errors.
static int make_column(int kind) {
  int hit[ROWS];
  int erased[ROWS];
  int cap, nerr;
  for (int r = 0; r < 224; r++) col_sent[r] = (uint8_t)rnd(256);
  encode(col_sent);
  syndromes(col_sent, col_syn);
  for (int j = 0; j < NSYN; j++) {
    if (col_syn[j] != 0) {
      fprintf(stderr, "coldec_ref: encoder produced a nonzero syndrome\n");
      abort();
    }
  }
  memcpy(col_recv, col_sent, sizeof col_sent);
  memset(hit, 0, sizeof hit);
  memset(erased, 0, sizeof erased);
  for (int k = 0; k < col_eps; k++) erased[col_erase[k]] = 1;

  // erased rows carry random bytes, right about half the time
  for (int k = 0; k < col_eps; k++) {
    int r = col_erase[k];
    if (kind == 5 || rnd(2)) col_recv[r] = col_sent[r] ^ rnd_nz();
  }
  col_nerr = 0;
  for (int r = 0; r < ROWS; r++) {
    if (col_flag[r] && !erased[r] && rnd(2)) {
      hit[r] = 1;
      col_recv[r] ^= rnd_nz();
      col_nerr++;
    }
  }
  cap = (NSYN - col_eps) / 2;
  switch (kind) {
    case 0: nerr = rnd(cap + 1); break;
    case 1: nerr = cap; break;
    case 2: nerr = cap + 1 + rnd(3); break;
    case 3: nerr = cap + 4 + rnd(60); break;
    case 7: nerr = 1; break;
    default: nerr = 0; break;
  }
  if (nerr > ROWS - col_eps) nerr = ROWS - col_eps;
  while (col_nerr < nerr) {
    // the extension row takes an error now and then
    int r = (rnd(16) == 0) ? EXT : rnd(ROWS);
    if (hit[r] || erased[r]) continue;
    hit[r] = 1;
    col_recv[r] ^= rnd_nz();
    col_nerr++;
  }
  col_decodable = 2 * col_nerr + col_eps <= NSYN;
  syndromes(col_recv, col_syn);
  ref_decode();
  return col_decodable;
}

// column without flags
int cd_new_column(int kind) {
  if (!ready) gf_init();
  memset(col_flag, 0, sizeof col_flag);
  choose_erasures();
  return make_column(kind);
}

// column with flags: union_size rows in E and F together, inside rows of E flagged as well,
// and row 255 flagged when ext is set
int cd_flag_column(int kind, int union_size, int inside, int ext) {
  int outside;
  if (!ready) gf_init();
  memset(col_flag, 0, sizeof col_flag);
  if (inside > blk_eps) inside = blk_eps;
  while (inside > 0) {
    int r = blk_erase[rnd(blk_eps)];
    if (col_flag[r]) continue;
    col_flag[r] = 1;
    inside--;
  }
  outside = union_size - blk_eps;
  if (outside < 0) outside = 0;
  if (outside > ROWS - blk_eps) outside = ROWS - blk_eps;
  if (ext) {
    if (!blk_map[EXT] && outside > 0) outside--;
    col_flag[EXT] = 1;
  }
  while (outside > 0) {
    int r = rnd(ROWS);
    if (blk_map[r] || col_flag[r]) continue;
    col_flag[r] = 1;
    outside--;
  }
  choose_erasures();
  return make_column(kind);
}

// column from raw random syndromes
void cd_random_syndromes(void) {
  memset(col_flag, 0, sizeof col_flag);
  choose_erasures();
  for (int j = 0; j < NSYN; j++) col_syn[j] = (uint8_t)rnd(256);
  memset(col_sent, 0, sizeof col_sent);
  memset(col_recv, 0, sizeof col_recv);
  col_decodable = 0;
  col_nerr = 99;
  ref_decode();
}

int cd_syn(int j) { return col_syn[j]; }
int cd_decodable(void) { return col_decodable; }
int cd_nerr(void) { return col_nerr; }

// injected error of a row, zero when the row is right
int cd_error(int row) { return col_recv[row] ^ col_sent[row]; }

int cd_ref_len(void) { return ref_len; }
int cd_ref_deg(void) { return ref_deg; }
int cd_ref_lambda(int k) { return ref_lambda[k]; }
int cd_ref_omega(int k) { return ref_omega[k]; }
int cd_ref_ok(void) { return ref_ok; }
int cd_ref_reason(void) { return ref_reason; }
int cd_ref_ncorr(void) { return ref_ncorr; }
int cd_ref_row(int i) { return ref_row[i]; }
int cd_ref_val(int i) { return ref_val[i]; }

// key equation result as a solver could give it, scaled by a random nonzero constant
void cd_key_new_scale(void) { key_scale = rnd_nz(); }
int cd_key_lambda(int k) { return gmul(ref_lambda[k], key_scale); }
int cd_key_omega(int k) { return gmul(ref_omega[k], key_scale); }

#ifdef __cplusplus
}
#endif
