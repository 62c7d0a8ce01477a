#include "bnq_model_int.h"

/* Clamps of the loop frequency counted by the carrier recovery reference. Its handle points at the
   reference stream, whose first member is the model engine with the saturation totals. */
long long bnq_ref_cpr_loop_clamps(void *h) {
  const bnq_eng *e = (const bnq_eng *)h;
  return (long long)e->sat[SP_LOOP];
}
