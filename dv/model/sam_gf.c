// GF(2^8) tables and random source
#include "sam_model_int.h"

uint8_t sm_exp_table[512];
int sm_log_table[256];

static int field_ready = 0;
static uint64_t random_state = 0x5eed5eed5eed5eedULL;

void sm_field_setup(void) {
  int value = 1;
  int power;

  if (field_ready) {
    return;
  }

  // build exp and log over 0x11D, exp doubled to skip a modulo
  for (power = 0; power < 255; power++) {
    sm_exp_table[power] = (uint8_t)value;
    sm_exp_table[power + 255] = (uint8_t)value;
    sm_log_table[value] = power;
    value <<= 1;
    if (value & 0x100) {
      value ^= 0x11d;
    }
  }
  sm_exp_table[510] = sm_exp_table[0];
  sm_exp_table[511] = sm_exp_table[1];
  sm_log_table[0] = -1;
  field_ready = 1;
}

int sm_gf_mul(int a, int b) {
  sm_field_setup();
  return field_mul((uint8_t)a, (uint8_t)b);
}

int sm_gf_inv(int a) {
  sm_field_setup();
  return field_div(1, (uint8_t)a);
}

int sm_gf_exp(int power) {
  sm_field_setup();
  return field_pow(power);
}

int sm_gf_log(int a) {
  sm_field_setup();
  return sm_log_table[a & 0xff];
}

// splitmix64
uint64_t sm_random_mix(uint64_t value) {
  value += 0x9e3779b97f4a7c15ULL;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ULL;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebULL;
  return value ^ (value >> 31);
}

uint64_t sm_random(void) {
  random_state += 0x9e3779b97f4a7c15ULL;
  return sm_random_mix(random_state);
}

int sm_random_below(int limit) {
  if (limit <= 1) {
    return 0;
  }
  return (int)(sm_random() % (uint64_t)limit);
}

void sm_random_seed(uint64_t seed) {
  random_state = sm_random_mix(seed ^ 0x5a3a71d4ULL);
}
