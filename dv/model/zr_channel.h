/* Zaratite-DSP channel and ADC model */
#ifndef ZR_CHANNEL_H
#define ZR_CHANNEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define ZR_CHAN_MAX_LANES 52
#define ZR_CHAN_MAX_SMPS (2 * ZR_CHAN_MAX_LANES)
#define ZR_CHAN_NAME_LEN 32
#define ZR_CHAN_MAX_SET 64

/* Symbol history kept for zr_chan_tx(), per polarization */
#define ZR_CHAN_HIST 65536

#define ZR_CHAN_QPSK 0
#define ZR_CHAN_16QAM 1

/* An snr_db at or above this value adds no noise */
#define ZR_CHAN_NO_NOISE 200.0

typedef struct {
  char name[ZR_CHAN_NAME_LEN];
  int fmt;              /* format from the first symbol on */
  int fmt2;             /* format from switch_sym on */
  int64_t switch_sym;   /* -1: never switch */
  double snr_db;        /* Es/N0 per polarization */
  double km;            /* SSMF length, 17 ps/nm/km at 1550 nm */
  double rot_hz;        /* Jones rotation angle advances 2 pi rot_hz rad/s */
  double sop_deg;       /* Jones rotation angle at time 0 */
  double dgd_ps;
  double foffset_hz;    /* carrier minus local oscillator */
  double linewidth_hz;  /* combined, Wiener phase noise */
  double skew_ps[2];    /* Q sampled this much after I, per polarization */
  double ppm;           /* transmitter symbol clock above the receiver's */
  double baud;
  double rolloff;
  double adc_rms;       /* rms per component at the ADC, signal and noise, LSB */
  double los_rms;       /* rms per component while the signal is lost, LSB */
  uint64_t seed;
  double iq_gain_db[2];   /* I above Q, per polarization */
  double iq_phase_deg[2]; /* Q axis turned toward I, per polarization */
} zr_chan_cfg;

typedef struct zr_chan zr_chan;

/* Defaults: 16QAM, no impairment, no noise, 25 GBd, roll-off 0.1, 40 LSB */
void zr_chan_cfg_default(zr_chan_cfg *cfg);
int zr_chan_cfg_size(void);

/*
 * Set one field from text, with the names and units of the channel set file.
 * Returns 0, or -1 for an unknown key or a value that does not parse.
 */
int zr_chan_cfg_set(zr_chan_cfg *cfg, const char *key, const char *value);

/*
 * Read the channel set file into cfg[0 .. max-1]. A line may end before the
 * last columns of the header, which then keep their defaults. Returns the number of
 * channels, or -1 after printing the file name and line that failed.
 */
int zr_chan_set_load(const char *path, zr_chan_cfg *cfg, int max);

/* Find one channel by name. Returns 0, or -1 if the file or name is bad. */
int zr_chan_set_find(const char *path, const char *name, zr_chan_cfg *cfg);

zr_chan *zr_chan_new(const zr_chan_cfg *cfg, int lanes);

/*
 * Open a named channel of the set, with overrides given as text of the form
 * "key=value key=value" (may be empty or NULL). Returns NULL on an error.
 */
zr_chan *zr_chan_open(const char *path, const char *name, const char *overrides,
                      int lanes);

void zr_chan_free(zr_chan *ch);

/*
 * Produce the next beat: adc[lane][s] for lanes XI, XQ, YI, YQ and
 * s < 2 * lanes, the rest zero. Sample s of beat b is taken at receiver time
 * (2 * lanes * b + s + phase_samples) sample periods. The phase must be the
 * unwrapped synthesizer phase: a jump of one sample repeats or skips one.
 * Over DPI-C the array is "output byte adc[4][104]".
 */
void zr_chan_beat(zr_chan *ch, double phase_samples,
                  int8_t adc[4][ZR_CHAN_MAX_SMPS]);

/* Advance by whole beats without computing samples (start mid-stream) */
void zr_chan_skip(zr_chan *ch, int64_t beats);

/* Loss of signal: 1 removes the optical input, 0 brings it back */
void zr_chan_set_los(zr_chan *ch, int los);

/*
 * Change the format from transmitted symbol index k on. Returns 0, or -1 if
 * symbol k has already been generated.
 */
int zr_chan_set_switch(zr_chan *ch, int fmt, int64_t k);

/* Beats produced or skipped so far */
int64_t zr_chan_beats(const zr_chan *ch);

/*
 * Position of sample 0 of the last beat on the transmitter's symbol grid:
 * symbol k is centred at position k. Symbol j of the beat sits near
 * zr_chan_tx_pos() + j * (1 + ppm * 1e-6).
 */
double zr_chan_tx_pos(const zr_chan *ch);

/*
 * Transmitted symbol k of polarization pol (0 = X, 1 = Y) as integer levels
 * (16QAM: -3, -1, 1, 3; QPSK: -1, 1). Returns its format, or -1 when k is
 * outside the kept history.
 */
int zr_chan_tx(const zr_chan *ch, int64_t k, int pol, int *level_i,
               int *level_q);

/*
 * Hard bits of transmitted symbol k after a turn of quarter_turns * 90
 * degrees, in the bit order of the FEC port: bit 0 and 2 are 1 when the real
 * and imaginary parts are negative, bit 1 and 3 are 1 on the inner 16QAM
 * levels (0 for QPSK). Returns -1 when k is outside the kept history.
 */
int zr_chan_tx_hard(const zr_chan *ch, int64_t k, int pol, int quarter_turns);

/* Analog scale: ADC LSB per unit of the normalized field (power 1 per pol) */
double zr_chan_scale(const zr_chan *ch);

#ifdef __cplusplus
}
#endif

#endif
