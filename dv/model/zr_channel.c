/* Zaratite-DSP channel and ADC model */
#include "zr_channel.h"

#include <ctype.h>
#include <math.h>
#include <stddef.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define CHAN_PI 3.14159265358979323846
#define CHAN_C 299792458.0
#define CHAN_LAMBDA 1550e-9
#define CHAN_D_SSMF 17e-6
#define CHAN_TAB_OS 128
#define CHAN_TAIL 48
#define CHAN_PRE 256
#define CHAN_HIST_MASK (ZR_CHAN_HIST - 1)

typedef struct {
  uint64_t s[4];
  int have;
  double spare;
} chan_rng;

struct zr_chan {
  zr_chan_cfg cfg;
  int lanes;
  int64_t beat;
  int los;
  double scale;
  double sigma;
  double iq_gain[2][2];
  double iq_phase[2];
  double pn_step;
  double pn_phase;
  double tx_pos;

  /* pulse tables, complex interleaved, one per principal state */
  int span;
  double *tab[2];

  /* principal-state frame and rotation axis */
  double frame[2][2][2];
  double axis[3];

  /* symbol ring: levels, format and frame-rotated field */
  int8_t *level[2][2];
  int8_t *fmt;
  double *field;
  int64_t next_sym;
  int64_t switch_sym;
  int fmt2;

  chan_rng rng_sym;
  chan_rng rng_noise;
  chan_rng rng_pn;
};

/* Generate random numbers */
static uint64_t splitmix(uint64_t *x) {
  uint64_t z = (*x += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

static void rng_seed(chan_rng *r, uint64_t seed, uint64_t stream) {
  uint64_t x = seed ^ (stream * 0xd1b54a32d192ed03ULL);
  int i;
  for (i = 0; i < 4; i++) r->s[i] = splitmix(&x);
  r->have = 0;
  r->spare = 0.0;
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

static uint64_t rng_next(chan_rng *r) {
  uint64_t *s = r->s;
  uint64_t out = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return out;
}

static double rng_unit(chan_rng *r) {
  return (double)(rng_next(r) >> 11) * (1.0 / 9007199254740992.0);
}

/* Draw a normal deviate with Box-Muller, keeping the second for the next call */
static double rng_gauss(chan_rng *r) {
  double u1, u2, rad;
  if (r->have) {
    r->have = 0;
    return r->spare;
  }
  u1 = 1.0 - rng_unit(r);
  u2 = rng_unit(r);
  rad = sqrt(-2.0 * log(u1));
  r->spare = rad * sin(2.0 * CHAN_PI * u2);
  r->have = 1;
  return rad * cos(2.0 * CHAN_PI * u2);
}

/* Transform in place, radix 2, sign -1 forward and +1 inverse, no scaling */
static void fft(double *x, int n, int sign) {
  int i, j, len;
  for (i = 1, j = 0; i < n; i++) {
    int bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) {
      double tr = x[2 * i], ti = x[2 * i + 1];
      x[2 * i] = x[2 * j];
      x[2 * i + 1] = x[2 * j + 1];
      x[2 * j] = tr;
      x[2 * j + 1] = ti;
    }
  }
  for (len = 2; len <= n; len <<= 1) {
    double ang = sign * 2.0 * CHAN_PI / len;
    int half = len >> 1;
    for (i = 0; i < n; i += len) {
      int k;
      for (k = 0; k < half; k++) {
        double wr = cos(ang * k), wi = sin(ang * k);
        double *a = x + 2 * (i + k), *b = x + 2 * (i + k + half);
        double br = b[0] * wr - b[1] * wi, bi = b[0] * wi + b[1] * wr;
        b[0] = a[0] - br;
        b[1] = a[1] - bi;
        a[0] += br;
        a[1] += bi;
      }
    }
  }
}

/* Root-raised-cosine amplitude at frequency f in units of the baud rate */
static double rrc_amp(double f, double beta) {
  double af = fabs(f), lo = 0.5 * (1.0 - beta), hi = 0.5 * (1.0 + beta);
  if (af <= lo) return 1.0;
  if (af >= hi) return 0.0;
  return cos(CHAN_PI / (2.0 * beta) * (af - lo));
}

/*
 * Build the pulse of one principal state: RRC, dispersion and a delay of
 * delay_sym symbols, sampled CHAN_TAB_OS times per symbol over +-span.
 */
static double *pulse_table(const zr_chan_cfg *cfg, int span, double delay_sym) {
  int nsym = 1, n, m, len = 2 * span * CHAN_TAB_OS + 2;
  double *buf, *tab, energy = 0.0, norm;
  double cd = CHAN_PI * CHAN_D_SSMF * cfg->km * 1e3 * CHAN_LAMBDA * CHAN_LAMBDA / CHAN_C *
              cfg->baud * cfg->baud;

  while (nsym < 4 * span) nsym <<= 1;
  n = nsym * CHAN_TAB_OS;
  buf = (double *)calloc(2 * (size_t)n, sizeof(double));
  tab = (double *)calloc(2 * (size_t)len, sizeof(double));
  if (!buf || !tab) {
    free(buf);
    free(tab);
    return NULL;
  }

  /* Fill the spectrum, frequency in units of the baud rate */
  for (m = 0; m < n; m++) {
    int mm = (m < n / 2) ? m : m - n;
    double f = (double)mm / nsym;
    double amp = rrc_amp(f, cfg->rolloff);
    double ph = cd * f * f - 2.0 * CHAN_PI * f * delay_sym;
    buf[2 * m] = amp * cos(ph);
    buf[2 * m + 1] = amp * sin(ph);
  }
  fft(buf, n, +1);

  /* Cut out +-span symbols, centre at index span * CHAN_TAB_OS */
  for (m = 0; m < len; m++) {
    int t = m - span * CHAN_TAB_OS;
    int src = ((t % n) + n) % n;
    tab[2 * m] = buf[2 * src];
    tab[2 * m + 1] = buf[2 * src + 1];
  }
  for (m = 0; m < n; m++) energy += buf[2 * m] * buf[2 * m] + buf[2 * m + 1] * buf[2 * m + 1];
  free(buf);

  /* Scale to unit energy per symbol period */
  norm = 1.0 / sqrt(energy / CHAN_TAB_OS);
  for (m = 0; m < 2 * len; m++) tab[m] *= norm;
  return tab;
}

/* Make a random unitary frame from four normal deviates */
static void random_frame(double frame[2][2][2], chan_rng *r) {
  double q[4], norm = 0.0;
  int i;
  for (i = 0; i < 4; i++) {
    q[i] = rng_gauss(r);
    norm += q[i] * q[i];
  }
  norm = sqrt(norm);
  for (i = 0; i < 4; i++) q[i] /= norm;
  frame[0][0][0] = q[0];
  frame[0][0][1] = q[1];
  frame[0][1][0] = q[2];
  frame[0][1][1] = q[3];
  frame[1][0][0] = -q[2];
  frame[1][0][1] = q[3];
  frame[1][1][0] = q[0];
  frame[1][1][1] = -q[1];
}

void zr_chan_cfg_default(zr_chan_cfg *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  strcpy(cfg->name, "default");
  cfg->fmt = ZR_CHAN_16QAM;
  cfg->fmt2 = ZR_CHAN_16QAM;
  cfg->switch_sym = -1;
  cfg->snr_db = ZR_CHAN_NO_NOISE;
  cfg->baud = 25e9;
  cfg->rolloff = 0.1;
  cfg->adc_rms = 40.0;
  cfg->los_rms = 1.0;
  cfg->seed = 1;
}

int zr_chan_cfg_size(void) { return (int)sizeof(zr_chan_cfg); }

static int parse_double(const char *text, double *out) {
  char *end;
  if (!strcmp(text, "inf")) {
    *out = ZR_CHAN_NO_NOISE;
    return 0;
  }
  *out = strtod(text, &end);
  return (end == text || *end) ? -1 : 0;
}

static int parse_format(const char *text) {
  if (!strcmp(text, "16qam")) return ZR_CHAN_16QAM;
  if (!strcmp(text, "qpsk")) return ZR_CHAN_QPSK;
  return -1;
}

int zr_chan_cfg_set(zr_chan_cfg *cfg, const char *key, const char *value) {
  static const struct {
    const char *key;
    size_t offset;
  } reals[] = {
      {"snr_db", offsetof(zr_chan_cfg, snr_db)},
      {"km", offsetof(zr_chan_cfg, km)},
      {"rot_hz", offsetof(zr_chan_cfg, rot_hz)},
      {"sop_deg", offsetof(zr_chan_cfg, sop_deg)},
      {"dgd_ps", offsetof(zr_chan_cfg, dgd_ps)},
      {"foffset_hz", offsetof(zr_chan_cfg, foffset_hz)},
      {"linewidth_hz", offsetof(zr_chan_cfg, linewidth_hz)},
      {"skew_x_ps", offsetof(zr_chan_cfg, skew_ps)},
      {"skew_y_ps", offsetof(zr_chan_cfg, skew_ps) + sizeof(double)},
      {"ppm", offsetof(zr_chan_cfg, ppm)},
      {"baud", offsetof(zr_chan_cfg, baud)},
      {"rolloff", offsetof(zr_chan_cfg, rolloff)},
      {"adc_rms", offsetof(zr_chan_cfg, adc_rms)},
      {"los_rms", offsetof(zr_chan_cfg, los_rms)},
      {"iq_gain_x_db", offsetof(zr_chan_cfg, iq_gain_db)},
      {"iq_gain_y_db", offsetof(zr_chan_cfg, iq_gain_db) + sizeof(double)},
      {"iq_phase_x_deg", offsetof(zr_chan_cfg, iq_phase_deg)},
      {"iq_phase_y_deg", offsetof(zr_chan_cfg, iq_phase_deg) + sizeof(double)},
  };
  size_t i;
  double real;
  char *end;

  if (!strcmp(key, "name")) {
    if (strlen(value) >= ZR_CHAN_NAME_LEN) return -1;
    strcpy(cfg->name, value);
    return 0;
  }
  if (!strcmp(key, "format")) {
    const char *arrow = strchr(value, '>');
    char first[16];
    size_t len = arrow ? (size_t)(arrow - value) : strlen(value);
    if (len >= sizeof(first)) return -1;
    memcpy(first, value, len);
    first[len] = 0;
    cfg->fmt = parse_format(first);
    cfg->fmt2 = arrow ? parse_format(arrow + 1) : cfg->fmt;
    return (cfg->fmt < 0 || cfg->fmt2 < 0) ? -1 : 0;
  }
  if (!strcmp(key, "switch_sym")) {
    cfg->switch_sym = strtoll(value, &end, 10);
    return (end == value || *end) ? -1 : 0;
  }
  if (!strcmp(key, "seed")) {
    cfg->seed = strtoull(value, &end, 10);
    return (end == value || *end) ? -1 : 0;
  }
  if (!strcmp(key, "skew_ps")) {
    if (parse_double(value, &real)) return -1;
    cfg->skew_ps[0] = real;
    cfg->skew_ps[1] = -real;
    return 0;
  }
  if (!strcmp(key, "iq_gain_db") || !strcmp(key, "iq_phase_deg")) {
    double *pair = key[3] == 'g' ? cfg->iq_gain_db : cfg->iq_phase_deg;
    if (parse_double(value, &real)) return -1;
    pair[0] = pair[1] = real;
    return 0;
  }
  for (i = 0; i < sizeof(reals) / sizeof(reals[0]); i++) {
    if (!strcmp(key, reals[i].key)) {
      if (parse_double(value, &real)) return -1;
      *(double *)((char *)cfg + reals[i].offset) = real;
      return 0;
    }
  }
  return -1;
}

/* Split a line into words, dropping a comment. Returns the word count. */
static int split_words(char *line, char **words, int max) {
  int count = 0;
  char *p = strchr(line, '#');
  if (p) *p = 0;
  p = line;
  while (*p) {
    while (*p && isspace((unsigned char)*p)) p++;
    if (!*p) break;
    if (count == max) return -1;
    words[count++] = p;
    while (*p && !isspace((unsigned char)*p)) p++;
    if (*p) *p++ = 0;
  }
  return count;
}

int zr_chan_set_load(const char *path, zr_chan_cfg *cfg, int max) {
  char line[1024], *header[32], *words[32];
  char header_text[1024];
  int ncol = 0, count = 0, lineno = 0, i;
  FILE *file = fopen(path, "r");
  if (!file) {
    fprintf(stderr, "chan: cannot open %s\n", path);
    return -1;
  }
  while (fgets(line, sizeof(line), file)) {
    int n;
    lineno++;
    if (!ncol) {
      strcpy(header_text, line);
      ncol = split_words(header_text, header, 32);
      if (ncol < 0) goto bad;
      continue;
    }
    n = split_words(line, words, 32);
    if (n == 0) continue;
    if (n > ncol || count == max) goto bad;
    zr_chan_cfg_default(&cfg[count]);
    for (i = 0; i < n; i++)
      if (zr_chan_cfg_set(&cfg[count], header[i], words[i])) goto bad;
    count++;
  }
  fclose(file);
  if (!ncol) {
    fprintf(stderr, "chan: %s has no header line\n", path);
    return -1;
  }
  return count;
bad:
  fprintf(stderr, "chan: %s line %d does not parse\n", path, lineno);
  fclose(file);
  return -1;
}

int zr_chan_set_find(const char *path, const char *name, zr_chan_cfg *cfg) {
  zr_chan_cfg set[ZR_CHAN_MAX_SET];
  int n = zr_chan_set_load(path, set, ZR_CHAN_MAX_SET), i;
  for (i = 0; i < n; i++) {
    if (!strcmp(set[i].name, name)) {
      *cfg = set[i];
      return 0;
    }
  }
  if (n >= 0) fprintf(stderr, "chan: no channel %s in %s\n", name, path);
  return -1;
}

zr_chan *zr_chan_open(const char *path, const char *name, const char *overrides,
                      int lanes) {
  zr_chan_cfg cfg;
  char text[1024], *words[32];
  int n, i;
  if (zr_chan_set_find(path, name, &cfg)) return NULL;
  if (overrides) {
    if (strlen(overrides) >= sizeof(text)) return NULL;
    strcpy(text, overrides);
    n = split_words(text, words, 32);
    if (n < 0) return NULL;
    for (i = 0; i < n; i++) {
      char *eq = strchr(words[i], '=');
      if (!eq) return NULL;
      *eq = 0;
      if (zr_chan_cfg_set(&cfg, words[i], eq + 1)) {
        fprintf(stderr, "chan: bad override %s\n", words[i]);
        return NULL;
      }
    }
  }
  return zr_chan_new(&cfg, lanes);
}

/* Generate transmitted symbols up to and including index k */
static void gen_symbols(zr_chan *ch, int64_t k) {
  static const double norm[2] = {0.70710678118654752, 0.31622776601683794};
  while (ch->next_sym <= k) {
    int64_t idx = ch->next_sym;
    int slot = (int)(idx & CHAN_HIST_MASK);
    uint64_t bits = rng_next(&ch->rng_sym);
    int fmt = (ch->switch_sym >= 0 && idx >= ch->switch_sym) ? ch->fmt2 : ch->cfg.fmt;
    double a[2][2];
    int pol, comp;

    for (pol = 0; pol < 2; pol++) {
      for (comp = 0; comp < 2; comp++) {
        int two = (int)((bits >> (4 * pol + 2 * comp)) & 3);
        int lvl = (fmt == ZR_CHAN_16QAM) ? 2 * two - 3 : ((two & 2) ? 1 : -1);
        ch->level[pol][comp][slot] = (int8_t)lvl;
        a[pol][comp] = lvl * norm[fmt];
      }
    }
    ch->fmt[slot] = (int8_t)fmt;

    /* Rotate into the principal-state frame */
    for (pol = 0; pol < 2; pol++) {
      double(*row)[2] = ch->frame[pol];
      double *out = ch->field + 4 * (size_t)slot + 2 * pol;
      out[0] = row[0][0] * a[0][0] - row[0][1] * a[0][1] + row[1][0] * a[1][0] -
               row[1][1] * a[1][1];
      out[1] = row[0][0] * a[0][1] + row[0][1] * a[0][0] + row[1][0] * a[1][1] +
               row[1][1] * a[1][0];
    }
    ch->next_sym++;
  }
}

zr_chan *zr_chan_new(const zr_chan_cfg *cfg, int lanes) {
  zr_chan *ch;
  chan_rng frame_rng;
  double cd_sym, dgd_sym, snr, delay;
  int pol, comp;

  if (lanes < 1 || lanes > ZR_CHAN_MAX_LANES || cfg->baud <= 0.0 || cfg->rolloff <= 0.0 ||
      cfg->rolloff > 1.0 || (cfg->fmt != ZR_CHAN_QPSK && cfg->fmt != ZR_CHAN_16QAM) ||
      (cfg->fmt2 != ZR_CHAN_QPSK && cfg->fmt2 != ZR_CHAN_16QAM))
    return NULL;
  ch = (zr_chan *)calloc(1, sizeof(*ch));
  if (!ch) return NULL;
  ch->cfg = *cfg;
  ch->lanes = lanes;
  ch->switch_sym = cfg->switch_sym;
  ch->fmt2 = cfg->fmt2;

  /* Size the pulse from its dispersion and DGD spread */
  cd_sym = fabs(CHAN_D_SSMF * cfg->km * 1e3) * CHAN_LAMBDA * CHAN_LAMBDA / CHAN_C *
           (1.0 + cfg->rolloff) * cfg->baud * cfg->baud;
  dgd_sym = fabs(cfg->dgd_ps) * 1e-12 * cfg->baud;
  ch->span = CHAN_TAIL + (int)ceil(cd_sym + dgd_sym);

  rng_seed(&ch->rng_sym, cfg->seed, 1);
  rng_seed(&ch->rng_noise, cfg->seed, 2);
  rng_seed(&ch->rng_pn, cfg->seed, 3);
  rng_seed(&frame_rng, cfg->seed, 4);

  /* Pick the principal states, identity without DGD */
  if (cfg->dgd_ps != 0.0) {
    random_frame(ch->frame, &frame_rng);
  } else {
    memset(ch->frame, 0, sizeof(ch->frame));
    ch->frame[0][0][0] = 1.0;
    ch->frame[1][1][0] = 1.0;
  }
  ch->axis[0] = ch->axis[1] = ch->axis[2] = 1.0 / sqrt(3.0);

  delay = 0.5 * dgd_sym * (cfg->dgd_ps < 0.0 ? -1.0 : 1.0);
  ch->tab[0] = pulse_table(cfg, ch->span, -delay);
  ch->tab[1] = (cfg->dgd_ps != 0.0) ? pulse_table(cfg, ch->span, delay) : NULL;
  for (pol = 0; pol < 2; pol++)
    for (comp = 0; comp < 2; comp++) ch->level[pol][comp] = (int8_t *)malloc(ZR_CHAN_HIST);
  ch->fmt = (int8_t *)malloc(ZR_CHAN_HIST);
  ch->field = (double *)malloc(4 * sizeof(double) * ZR_CHAN_HIST);
  if (!ch->tab[0] || (cfg->dgd_ps != 0.0 && !ch->tab[1]) || !ch->fmt || !ch->field ||
      !ch->level[0][0] || !ch->level[0][1] || !ch->level[1][0] || !ch->level[1][1]) {
    zr_chan_free(ch);
    return NULL;
  }
  if (!ch->tab[1]) ch->tab[1] = ch->tab[0];

  /* Set noise, ADC scale and phase-noise step */
  snr = pow(10.0, cfg->snr_db / 10.0);
  ch->sigma = (cfg->snr_db >= ZR_CHAN_NO_NOISE) ? 0.0 : sqrt(1.0 / snr);
  ch->scale = cfg->adc_rms / sqrt(0.5 + ch->sigma * ch->sigma);
  for (int pol = 0; pol < 2; pol++) {
    ch->iq_gain[pol][0] = pow(10.0, cfg->iq_gain_db[pol] / 40.0);
    ch->iq_gain[pol][1] = pow(10.0, -cfg->iq_gain_db[pol] / 40.0);
    ch->iq_phase[pol] = cfg->iq_phase_deg[pol] * CHAN_PI / 180.0;
  }
  ch->pn_step = sqrt(2.0 * CHAN_PI * cfg->linewidth_hz / (2.0 * cfg->baud));

  ch->next_sym = -CHAN_PRE;
  gen_symbols(ch, 0);
  return ch;
}

void zr_chan_free(zr_chan *ch) {
  int pol, comp;
  if (!ch) return;
  if (ch->tab[1] != ch->tab[0]) free(ch->tab[1]);
  free(ch->tab[0]);
  for (pol = 0; pol < 2; pol++)
    for (comp = 0; comp < 2; comp++) free(ch->level[pol][comp]);
  free(ch->fmt);
  free(ch->field);
  free(ch);
}

/* Receiver time in sample periods to transmitter symbol position */
static double tx_position(const zr_chan *ch, double samples) {
  return 0.5 * samples * (1.0 + ch->cfg.ppm * 1e-6);
}

/* Fractional part of x, in [0, 1) */
static double frac(double x) { return x - floor(x); }

/*
 * Field of both polarizations at the receiver, at time t_smp sample
 * periods, with the laser phase noise pn.
 */
static void field_at(zr_chan *ch, double t_smp, double pn, double out[2][2]) {
  const zr_chan_cfg *cfg = &ch->cfg;
  double u = tx_position(ch, t_smp);
  double t_sec = t_smp / (2.0 * cfg->baud);
  int64_t kmin = (int64_t)ceil(u - ch->span), kmax = (int64_t)floor(u + ch->span);
  double pos = (u - (double)kmin + ch->span) * CHAN_TAB_OS;
  int base = (int)floor(pos);
  double fr = pos - base, acc[2][2] = {{0.0, 0.0}, {0.0, 0.0}}, fib[2][2];
  double ang, c, s, lo[2], rot[2][2][2];
  int64_t k;
  int p, q;

  gen_symbols(ch, kmax);

  /* Sum the principal-state pulses over the nearby symbols */
  for (k = kmin; k <= kmax && base >= 0; k++, base -= CHAN_TAB_OS) {
    const double *b = ch->field + 4 * (size_t)(k & CHAN_HIST_MASK);
    for (p = 0; p < 2; p++) {
      const double *g = ch->tab[p] + 2 * base;
      double gr, gi;
      gr = g[0] + fr * (g[2] - g[0]);
      gi = g[1] + fr * (g[3] - g[1]);
      acc[p][0] += gr * b[2 * p] - gi * b[2 * p + 1];
      acc[p][1] += gr * b[2 * p + 1] + gi * b[2 * p];
    }
  }

  /* Return from the principal-state frame (conjugate transpose) */
  for (p = 0; p < 2; p++) {
    fib[p][0] = 0.0;
    fib[p][1] = 0.0;
    for (q = 0; q < 2; q++) {
      double fr_ = ch->frame[q][p][0], fi_ = -ch->frame[q][p][1];
      fib[p][0] += fr_ * acc[q][0] - fi_ * acc[q][1];
      fib[p][1] += fr_ * acc[q][1] + fi_ * acc[q][0];
    }
  }

  /* Rotate the polarization about the fixed axis */
  ang = 2.0 * CHAN_PI * frac(cfg->rot_hz * t_sec) + cfg->sop_deg * CHAN_PI / 180.0;
  c = cos(ang);
  s = sin(ang);
  rot[0][0][0] = c;
  rot[0][0][1] = -s * ch->axis[0];
  rot[0][1][0] = -s * ch->axis[2];
  rot[0][1][1] = -s * ch->axis[1];
  rot[1][0][0] = s * ch->axis[2];
  rot[1][0][1] = -s * ch->axis[1];
  rot[1][1][0] = c;
  rot[1][1][1] = s * ch->axis[0];

  /* Mix down with the frequency offset and phase noise */
  ang = 2.0 * CHAN_PI * frac(cfg->foffset_hz * t_sec) + pn;
  lo[0] = cos(ang);
  lo[1] = sin(ang);
  for (p = 0; p < 2; p++) {
    double re = 0.0, im = 0.0;
    for (q = 0; q < 2; q++) {
      re += rot[p][q][0] * fib[q][0] - rot[p][q][1] * fib[q][1];
      im += rot[p][q][0] * fib[q][1] + rot[p][q][1] * fib[q][0];
    }
    out[p][0] = re * lo[0] - im * lo[1];
    out[p][1] = re * lo[1] + im * lo[0];
  }
}

static int8_t quantize(double v) {
  double r = floor(v + 0.5);
  if (r > 127.0) return 127;
  if (r < -128.0) return -128;
  return (int8_t)r;
}

static void run_beat(zr_chan *ch, double phase, int8_t adc[4][ZR_CHAN_MAX_SMPS], int compute) {
  const zr_chan_cfg *cfg = &ch->cfg;
  int smps = 2 * ch->lanes, s, pol;
  int64_t first = ch->beat * smps;
  double skew[2], end;

  for (pol = 0; pol < 2; pol++) skew[pol] = cfg->skew_ps[pol] * 1e-12 * 2.0 * cfg->baud;
  ch->tx_pos = tx_position(ch, (double)first + phase);

  /* Keep the symbol ring current even when nothing is computed */
  end = tx_position(ch, (double)(first + smps) + phase + fabs(skew[0]) + fabs(skew[1]));
  gen_symbols(ch, (int64_t)floor(end) + ch->span + 1);

  if (adc) memset(adc, 0, 4 * ZR_CHAN_MAX_SMPS);
  for (s = 0; s < smps; s++) {
    double noise[4], t = (double)(first + s) + phase, at_i[2][2], at_q[2][2];
    int lane;
    for (lane = 0; lane < 4; lane++) noise[lane] = rng_gauss(&ch->rng_noise);
    ch->pn_phase += ch->pn_step * rng_gauss(&ch->rng_pn);
    if (ch->pn_phase > CHAN_PI) ch->pn_phase -= 2.0 * CHAN_PI;
    if (ch->pn_phase < -CHAN_PI) ch->pn_phase += 2.0 * CHAN_PI;
    if (!compute) continue;

    if (ch->los) {
      for (lane = 0; lane < 4; lane++) adc[lane][s] = quantize(cfg->los_rms * noise[lane]);
      continue;
    }

    /* Sample I and Q of each polarization at their own instants */
    field_at(ch, t, ch->pn_phase, at_i);
    for (pol = 0; pol < 2; pol++) {
      double i, q, i_at_q;
      if (skew[pol] != 0.0) {
        field_at(ch, t + skew[pol], ch->pn_phase, at_q);
        q = at_q[pol][1];
        i_at_q = at_q[pol][0];
      } else {
        q = at_i[pol][1];
        i_at_q = at_i[pol][0];
      }
      i = at_i[pol][0] + ch->sigma * noise[2 * pol];
      q += ch->sigma * noise[2 * pol + 1];

      /* Unbalance the receiver's I and Q branches */
      if (ch->iq_phase[pol] != 0.0 || ch->iq_gain[pol][0] != 1.0) {
        i_at_q += ch->sigma * noise[2 * pol];
        q = ch->iq_gain[pol][1] * (cos(ch->iq_phase[pol]) * q + sin(ch->iq_phase[pol]) * i_at_q);
        i *= ch->iq_gain[pol][0];
      }
      adc[2 * pol][s] = quantize(ch->scale * i);
      adc[2 * pol + 1][s] = quantize(ch->scale * q);
    }
  }
  ch->beat++;
}

void zr_chan_beat(zr_chan *ch, double phase_samples, int8_t adc[4][ZR_CHAN_MAX_SMPS]) {
  run_beat(ch, phase_samples, adc, 1);
}

void zr_chan_skip(zr_chan *ch, int64_t beats) {
  while (beats-- > 0) run_beat(ch, 0.0, NULL, 0);
}

void zr_chan_set_los(zr_chan *ch, int los) { ch->los = los ? 1 : 0; }

int zr_chan_set_switch(zr_chan *ch, int fmt, int64_t k) {
  if (k < ch->next_sym || (fmt != ZR_CHAN_QPSK && fmt != ZR_CHAN_16QAM)) return -1;
  ch->switch_sym = k;
  ch->fmt2 = fmt;
  return 0;
}

int64_t zr_chan_beats(const zr_chan *ch) { return ch->beat; }

double zr_chan_tx_pos(const zr_chan *ch) { return ch->tx_pos; }

double zr_chan_scale(const zr_chan *ch) { return ch->scale; }

int zr_chan_tx(const zr_chan *ch, int64_t k, int pol, int *level_i, int *level_q) {
  int slot;
  if (k >= ch->next_sym || k < ch->next_sym - ZR_CHAN_HIST || k < -CHAN_PRE || pol < 0 ||
      pol > 1)
    return -1;
  slot = (int)(k & CHAN_HIST_MASK);
  *level_i = ch->level[pol][0][slot];
  *level_q = ch->level[pol][1][slot];
  return ch->fmt[slot];
}

int zr_chan_tx_hard(const zr_chan *ch, int64_t k, int pol, int quarter_turns) {
  int re, im, tmp, turn, fmt = zr_chan_tx(ch, k, pol, &re, &im);
  if (fmt < 0) return -1;

  /* Multiply by j once per quarter turn */
  for (turn = quarter_turns & 3; turn > 0; turn--) {
    tmp = re;
    re = -im;
    im = tmp;
  }
  if (fmt == ZR_CHAN_QPSK) return (re < 0) | (im < 0) << 2;
  return (re < 0) | (abs(re) == 1) << 1 | (im < 0) << 2 | (abs(im) == 1) << 3;
}

#ifdef ZR_CHAN_TEST_MAIN
#include <time.h>

static int failures;

static void check(int ok, const char *what) {
  printf("chan-unit: %-52s %s\n", what, ok ? "ok" : "FAILED");
  if (!ok) failures++;
}

static uint64_t hash_beat(uint64_t h, int8_t adc[4][ZR_CHAN_MAX_SMPS]) {
  const uint8_t *p = (const uint8_t *)adc;
  int i;
  for (i = 0; i < 4 * ZR_CHAN_MAX_SMPS; i++) h = (h ^ p[i]) * 0x100000001b3ULL;
  return h;
}

/* Measure rms per lane over a number of beats */
static void lane_rms(zr_chan *ch, int beats, double rms[4], double *clip) {
  int8_t adc[4][ZR_CHAN_MAX_SMPS];
  double sum[4] = {0, 0, 0, 0};
  long n = 0, clipped = 0;
  int b, lane, s;
  for (b = 0; b < beats; b++) {
    zr_chan_beat(ch, 0.0, adc);
    for (s = 0; s < 2 * ch->lanes; s++, n++) {
      for (lane = 0; lane < 4; lane++) {
        sum[lane] += adc[lane][s] * adc[lane][s];
        clipped += (adc[lane][s] == 127 || adc[lane][s] == -128);
      }
    }
  }
  for (lane = 0; lane < 4; lane++) rms[lane] = sqrt(sum[lane] / n);
  *clip = (double)clipped / (4.0 * n);
}

int main(int argc, char **argv) {
  const char *path = argc > 1 ? argv[1] : "dv/tests/cases/channels.txt";
  static const char *required[] = {"ideal", "cd-20km", "awgn-10", "awgn-12", "awgn-14",
                                   "awgn-16", "awgn-18", "conv", "conv-qpsk", "foe-p2g",
                                   "foe-m2g", "ppm-p100", "rot-fast"};
  zr_chan_cfg set[ZR_CHAN_MAX_SET];
  int8_t a[4][ZR_CHAN_MAX_SMPS], b[4][ZR_CHAN_MAX_SMPS];
  zr_chan *ch1, *ch2;
  int n, i, j, same, found, lane, beat, bad;
  uint64_t h1, h2;
  double rms[4], clip;
  clock_t start;

  /* Read the channel set */
  n = zr_chan_set_load(path, set, ZR_CHAN_MAX_SET);
  printf("chan-unit: %d channels in %s\n", n, path);
  check(n > 0, "channel set parses");
  for (bad = 0, i = 0; i < (int)(sizeof(required) / sizeof(required[0])); i++) {
    for (found = 0, j = 0; j < n; j++) found |= !strcmp(set[j].name, required[i]);
    if (!found) printf("chan-unit: missing channel %s\n", required[i]);
    bad |= !found;
  }
  check(!bad, "every required channel present");
  for (bad = 0, i = 0; i < n; i++)
    for (j = i + 1; j < n; j++) bad |= !strcmp(set[i].name, set[j].name);
  check(!bad, "channel names unique");

  /* Two instances must agree sample for sample */
  ch1 = zr_chan_open(path, "full", NULL, 8);
  ch2 = zr_chan_open(path, "full", NULL, 8);
  check(ch1 && ch2, "open full at 8 lanes");
  if (!ch1 || !ch2) return 1;
  h1 = h2 = 0xcbf29ce484222325ULL;
  for (beat = 0; beat < 300; beat++) {
    zr_chan_beat(ch1, 0.25 + 0.001 * beat, a);
    zr_chan_beat(ch2, 0.25 + 0.001 * beat, b);
    h1 = hash_beat(h1, a);
    h2 = hash_beat(h2, b);
  }
  printf("chan-unit: full, 300 beats, hash %016llx\n", (unsigned long long)h1);
  check(h1 == h2, "two instances give the same samples");
  zr_chan_free(ch2);

  /* A skipped start must join the continuous stream exactly */
  ch2 = zr_chan_open(path, "full", NULL, 8);
  zr_chan_skip(ch2, 300);
  for (same = 1, beat = 0; beat < 50; beat++) {
    zr_chan_beat(ch1, 0.6, a);
    zr_chan_beat(ch2, 0.6, b);
    same &= !memcmp(a, b, sizeof(a));
  }
  check(same && zr_chan_beats(ch1) == zr_chan_beats(ch2), "skip then run equals a continuous run");
  zr_chan_free(ch1);
  zr_chan_free(ch2);

  /* An override must change the samples */
  ch1 = zr_chan_open(path, "awgn-18", NULL, 4);
  ch2 = zr_chan_open(path, "awgn-18", "seed=9 skew_x_ps=1.5", 4);
  check(ch1 && ch2 && ch2->cfg.seed == 9 && ch2->cfg.skew_ps[0] == 1.5, "overrides apply");
  zr_chan_beat(ch1, 0.0, a);
  zr_chan_beat(ch2, 0.0, b);
  check(memcmp(a, b, sizeof(a)) != 0, "another seed gives other samples");
  check(zr_chan_open(path, "awgn-18", "bogus=1", 4) == NULL, "unknown override refused");
  check(zr_chan_open(path, "no-such", NULL, 4) == NULL, "unknown channel refused");
  zr_chan_free(ch1);
  zr_chan_free(ch2);

  /* Level at the ADC and loss of signal */
  ch1 = zr_chan_open(path, "conv", NULL, 8);
  lane_rms(ch1, 2000, rms, &clip);
  printf("chan-unit: conv rms %.2f %.2f %.2f %.2f LSB, clipped %.2e\n", rms[0], rms[1], rms[2],
         rms[3], clip);
  for (bad = 0, lane = 0; lane < 4; lane++) bad |= fabs(rms[lane] - 40.0) > 1.5;
  check(!bad, "rms within 1.5 LSB of 40");
  check(clip < 2e-3, "clipping below 0.2 percent");
  zr_chan_set_los(ch1, 1);
  lane_rms(ch1, 200, rms, &clip);
  printf("chan-unit: lost signal rms %.2f %.2f %.2f %.2f LSB\n", rms[0], rms[1], rms[2], rms[3]);
  for (bad = 0, lane = 0; lane < 4; lane++) bad |= fabs(rms[lane] - 1.0) > 0.3;
  check(!bad, "lost signal leaves the floor of 1 LSB rms");
  zr_chan_set_los(ch1, 0);
  lane_rms(ch1, 200, rms, &clip);
  for (bad = 0, lane = 0; lane < 4; lane++) bad |= fabs(rms[lane] - 40.0) > 3.0;
  check(!bad, "signal returns after the loss");
  zr_chan_free(ch1);

  /* Format switch and symbol history */
  ch1 = zr_chan_open(path, "conv-qpsk", "switch_sym=1000", 8);
  for (beat = 0; beat < 200; beat++) zr_chan_beat(ch1, 0.0, a);
  for (bad = 0, i = 0; i < 1500; i++) {
    int li, lq, fmt = zr_chan_tx(ch1, i, i & 1, &li, &lq);
    int want = i < 1000 ? ZR_CHAN_QPSK : ZR_CHAN_16QAM;
    bad |= fmt != want;
    bad |= want == ZR_CHAN_QPSK ? (abs(li) != 1 || abs(lq) != 1)
                                : (abs(li) != 1 && abs(li) != 3) || (abs(lq) != 1 && abs(lq) != 3);
  }
  check(!bad, "QPSK before symbol 1000, 16QAM after");
  check(zr_chan_set_switch(ch1, ZR_CHAN_QPSK, 10) == -1, "late switch refused");
  check(zr_chan_set_switch(ch1, ZR_CHAN_QPSK, 5000) == 0, "early switch accepted");
  check(zr_chan_tx(ch1, 1000000, 0, &i, &j) == -1, "future symbol refused");
  zr_chan_tx(ch1, 1200, 1, &i, &j);
  for (bad = 0, beat = 0; beat < 4; beat++) {
    int want = (i < 0) | (abs(i) == 1) << 1 | (j < 0) << 2 | (abs(j) == 1) << 3;
    bad |= zr_chan_tx_hard(ch1, 1200, 1, beat) != want;
    found = i;
    i = -j;
    j = found;
  }
  check(!bad, "hard bits of a turned symbol");
  printf("chan-unit: tx_pos after 200 beats of 8 lanes %.6f\n", zr_chan_tx_pos(ch1));
  check(fabs(zr_chan_tx_pos(ch1) - 199 * 8) < 1e-9, "tx_pos of beat 199 is symbol 1592");
  zr_chan_free(ch1);

  /* IQ imbalance: power ratio on X, correlation on Y */
  ch1 = zr_chan_open(path, "ideal", "iq_gain_x_db=2 iq_phase_y_deg=10", 8);
  {
    double pxi = 0.0, pxq = 0.0, pyi = 0.0, pyq = 0.0, cyiq = 0.0, ratio_db, rho;
    for (beat = 0; beat < 2000; beat++) {
      zr_chan_beat(ch1, 0.0, a);
      for (i = 0; i < 16; i++) {
        pxi += (double)a[0][i] * a[0][i];
        pxq += (double)a[1][i] * a[1][i];
        pyi += (double)a[2][i] * a[2][i];
        pyq += (double)a[3][i] * a[3][i];
        cyiq += (double)a[2][i] * a[3][i];
      }
    }
    ratio_db = 10.0 * log10(pxi / pxq);
    rho = cyiq / sqrt(pyi * pyq);
    printf("chan-unit: IQ power ratio on X %.2f dB, IQ correlation on Y %.3f\n", ratio_db, rho);
    check(fabs(ratio_db - 2.0) < 0.3, "IQ gain imbalance of 2 dB on X");
    check(fabs(rho - sin(10.0 * CHAN_PI / 180.0)) < 0.03, "IQ phase imbalance of 10 degrees on Y");
  }
  zr_chan_free(ch1);

  /* Clock offset moves the transmitter grid */
  ch1 = zr_chan_open(path, "ppm-p100", NULL, 52);
  zr_chan_skip(ch1, 999);
  zr_chan_beat(ch1, 0.0, a);
  printf("chan-unit: ppm-p100 tx_pos at beat 999 %.6f\n", zr_chan_tx_pos(ch1));
  check(fabs(zr_chan_tx_pos(ch1) - 999 * 52 * (1 + 100e-6)) < 1e-6, "100 ppm tx_pos");
  zr_chan_free(ch1);

  /* Time the full-size beat */
  ch1 = zr_chan_open(path, "full", NULL, 52);
  start = clock();
  for (beat = 0; beat < 500; beat++) zr_chan_beat(ch1, 0.0, a);
  printf("chan-unit: full at 52 lanes, %.1f us per beat\n",
         1e6 * (double)(clock() - start) / CLOCKS_PER_SEC / 500);
  zr_chan_free(ch1);

  if (failures) {
    printf("TEST FAIL: %d checks failed\n", failures);
    return 1;
  }
  printf("TEST PASS\n");
  return 0;
}
#endif
