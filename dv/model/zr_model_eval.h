/* Equalizer-only evaluation */
#ifndef ZR_MODEL_EVAL_H
#define ZR_MODEL_EVAL_H

#include "zr_model_int.h"

/* Inputs of the equalizer loop that do not depend on the tap table, as the
 * ports show them after one edge */
typedef struct {
  zr_smp_beat tr;
  zr_cfg cfg;
  zr_sb csr_sb;
  zr_tap_cmd cmd;
  int sing_req;
} zr_eval_rec;

void zr_model_probe_eq(const zr_model *m, zr_eval_rec *rec);
void zr_mimo_step_lanes(zr_mimo *u, const zr_win_beat *in, const zr_tap_bus *taps,
                        const uint8_t *active, zr_sym_beat *out);

size_t zr_eval_rec_size(void);
void zr_eval_capture(const zr_model *m, zr_eval_rec *rec);
int zr_eval_sing_count(const zr_eval_rec *rec, int count);
int zr_eval_run(int lanes, const int *bw, const int *d, const zr_eval_rec *rec, int count,
                const uint8_t *full, int full_len, int16_t *z, int64_t *beats, int max_beats,
                int32_t *tap_min, int32_t *tap_max, int64_t *sat);

#endif
