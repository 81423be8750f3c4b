/* Zaratite-DSP reference model, top-level interface */
#ifndef ZR_MODEL_H
#define ZR_MODEL_H

#include "zr_model_types.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct zr_model zr_model;

/* Expected top-level outputs after one rising edge. */
typedef struct {
  int fec_vld;
  uint64_t fec_idx;
  int hard[2][ZR_MAX_LANES];          /* [pol][lane], 4 bits */
  int llr[2][ZR_MAX_LANES][4];        /* [pol][lane][bit], -31..31 */
  int syn_phase;
  int syn_stb;
  int irq;
  int16_t taps[ZR_NCOEF][2];          /* tap register, stored integer H, [re, im] */
  int taps_ep;
} zr_model_out;

/* Create a model; bw and d are the 84-entry tap-width table. */
zr_model *zr_model_new(int lanes, const int *bw, const int *d);
void zr_model_free(zr_model *m);

/* State right after rst_n is asserted. */
void zr_model_reset(zr_model *m);

/*
 * An APB transfer whose access phase completes at the rising edge that the
 * next zr_model_step() call models. Returns PSLVERR; *rdata gets PRDATA.
 */
int zr_model_apb(zr_model *m, int write, uint32_t addr, uint32_t wdata,
                 uint32_t strb, uint32_t *rdata);

/*
 * One rising edge with rst_n high: adc[lane][s] is the beat of 2L samples on
 * the ADC port before the edge (lanes XI, XQ, YI, YQ). *out gets the outputs
 * as they stand after the edge.
 */
void zr_model_step(zr_model *m, const int8_t adc[4][ZR_MAX_SMPS],
                   zr_model_out *out);

#ifdef __cplusplus
}
#endif

#endif
