/* Zaratite-DSP reference model, shared types */
#ifndef ZR_MODEL_TYPES_H
#define ZR_MODEL_TYPES_H

#include <stdint.h>

#define ZR_MAX_LANES 52
#define ZR_MAX_SMPS (2 * ZR_MAX_LANES)
#define ZR_NCOEF 84

/* Beat sideband, as in zr_params.vh */
typedef struct {
  int vld;
  int cmt;
  int off;
  int scmt;
  int soff;
  int reacq;
  int pre;
} zr_sb;

#endif
