// C2 syndrome accumulation
#include <stddef.h>

#include "sam_model_int.h"

// Only the causes decided by the stream are predicted here. A block that found no accumulator or
// overflowed its stage falls back too, but that depends on timing.
int sm_acc_predict(int enable_at_open, int duplicate, int dropped) {
  if (dropped) {
    return SM_ACC_DROPPED;
  }
  if (!enable_at_open) {
    return SM_ACC_DISABLED;
  }
  if (duplicate) {
    return SM_ACC_DUPLICATE;
  }
  return SM_ACC_YES;
}

void sm_acc_block(int handle, int enable_at_open, int duplicate) {
  sm_block *block = sm_block_get(handle);

  if (block == NULL) {
    return;
  }
  block->acc_noted = 1;
  block->acc_enable = enable_at_open != 0;
  block->acc_duplicate = duplicate != 0;
}

int sm_acc_fallback(int handle) {
  sm_block *block = sm_block_get(handle);

  if (block == NULL || !block->acc_noted) {
    return SM_ACC_DISABLED;
  }
  return sm_acc_predict(block->acc_enable, block->acc_duplicate, 0);
}

int sm_accumulated(int handle) {
  return sm_acc_fallback(handle) == SM_ACC_YES;
}
