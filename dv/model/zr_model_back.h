/* Zaratite-DSP reference model, carrier recovery and demapping */
#ifndef ZR_MODEL_BACK_H
#define ZR_MODEL_BACK_H

#include "zr_model_types.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct zr_back zr_back;

/* Shadow values on the csr_* ports of zr_foe, zr_cpr and zr_dmap */
typedef struct {
  int fmt;
  int foe_en;
  int foe_avg;
  int foe_alpha;
  int cpr_en;
  int slip_thr;
  int llr_scale;
  int llr_auto;      /* csr_llr_auto */
  int mon_llr_scale; /* mon_llr_scale port in this cycle */
  int mon_llr_scale_cmt; /* mon_llr_scale_cmt port in this cycle */
  int err_rde;       /* err_rde port in this cycle */
  int err_vld;       /* vld and reacq of err_sb in this cycle */
  int err_reacq;
} zr_back_cfg;

/* What the three units show on their output ports in one cycle */
typedef struct {
  int fec_vld;
  uint64_t fec_idx;
  int hard[2][ZR_MAX_LANES];
  int llr[2][ZR_MAX_LANES][4];
  zr_sb dmap_sb;
  int foe_freq;     /* foe_freq port, as an unsigned 16-bit pattern */
  int slip_cnt;     /* cpr_slip_cnt port */
  uint64_t slip_idx; /* cpr_slip_idx port */
  int cpr_v[2][2][ZR_MAX_LANES]; /* cpr_* port, [pol][re, im][lane] */
  zr_sb cpr_sb;                  /* cpr_sb port */
} zr_back_out;

zr_back *zr_back_new(int lanes);
void zr_back_free(zr_back *b);

/* State right after reset. */
void zr_back_reset(zr_back *b);

/*
 * One clock cycle. z[pol][0 = re, 1 = im][lane] and sb are what zr_mimo
 * shows on mimo_* and mimo_sb in this cycle, cfg what zr_csr shows on the
 * csr_* ports. *out gets what the three units show on their output ports
 * in the next cycle, after the rising edge that ends this one.
 */
void zr_back_step(zr_back *b, const int z[2][2][ZR_MAX_LANES], const zr_sb *sb,
                  const zr_back_cfg *cfg, zr_back_out *out);

#ifdef __cplusplus
}
#endif

#endif
