/* Mixed-setting windows in the reference model */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "zr_model_int.h"
#include "zr_regs.h"

#define MIX_BEFORE 16
#define MIX_AFTER 16
#define MIX_SYMS (MIX_BEFORE + MIX_AFTER + 1)
#define MIX_REGS 4
#define MIX_COMMITS 2
#define MIX_PASSES (MIX_COMMITS + 2)
#define MIX_SETTLE 60
#define MIX_WAIT 2000
#define NOISE_AMP 60

/* One commit scenario. Stage 0 holds before the first commit and stage k
 * after commit k. Every commit writes all registers of the case. */
typedef struct {
  const char *what;
  int regs;
  uint32_t addr[MIX_REGS];
  uint32_t value[MIX_COMMITS + 1][MIX_REGS];
  int commits;
  int off[MIX_COMMITS];
  int before_only;
  int tr_run;
  uint32_t settle_ctrl;
  uint32_t hold_ctrl;
} mix_case;

/* A model run with its noise source and window capture */
typedef struct {
  zr_model *m;
  int lanes;
  uint32_t noise;
  int64_t win_beats;
  int capture_commits;
  int64_t capture_symbol[MIX_COMMITS];
  int16_t (*windows)[MIX_SYMS][ZR_NCOMP][ZR_NTAPS];
  int (*seen)[MIX_SYMS];
  int failed;
} mix_run;

static int16_t windows[MIX_PASSES][MIX_COMMITS][MIX_SYMS][ZR_NCOMP][ZR_NTAPS];
static int seen[MIX_PASSES][MIX_COMMITS][MIX_SYMS];

static uint32_t next_noise(uint32_t *state) {
  uint32_t x = *state;
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  *state = x;
  return x;
}

/* Keep the windows of symbols S - 16 to S + 16 of every commit */
static void capture(mix_run *r) {
  zr_sb sb;
  zr_model_probe_sb(r->m, "win", &sb);
  if (!sb.vld) return;
  for (int k = 0; k < r->capture_commits; k++) {
    for (int j = 0; j < r->lanes; j++) {
      int64_t index = r->win_beats * r->lanes + j - r->capture_symbol[k] + MIX_BEFORE;
      if (index < 0 || index >= MIX_SYMS) continue;
      zr_model_probe_window(r->m, j, r->windows[k][index]);
      r->seen[k][index] = 1;
    }
  }
  r->win_beats++;
}

/* One rising edge with a fresh noise beat */
static void step(mix_run *r) {
  int8_t adc[ZR_NCOMP][ZR_MAX_SMPS];
  zr_model_out out;
  memset(adc, 0, sizeof(adc));
  for (int c = 0; c < ZR_NCOMP; c++)
    for (int s = 0; s < 2 * r->lanes; s++)
      adc[c][s] = (int8_t)((int)(next_noise(&r->noise) % (2 * NOISE_AMP + 1)) - NOISE_AMP);
  zr_model_step(r->m, adc, &out);
  capture(r);
}

static void run(mix_run *r, int cycles) {
  for (int i = 0; i < cycles; i++) step(r);
}

/* An APB transfer takes a setup and an access edge */
static uint32_t apb(mix_run *r, int write, uint32_t addr, uint32_t wdata) {
  uint32_t rdata = 0;
  step(r);
  if (zr_model_apb(r->m, write, addr, wdata, 0xf, &rdata)) {
    printf("ERROR: PSLVERR on %s of 0x%03x\n", write ? "write" : "read", addr);
    r->failed = 1;
  }
  step(r);
  return rdata;
}

/* Wait until the commit has left zr_dmap, then clear its interrupt */
static void wait_done(mix_run *r, const char *what) {
  for (int i = 0; i < MIX_WAIT; i++) {
    if (apb(r, 0, ZR_INT_STATUS, 0) & ZR_INT_CMT_DONE) {
      apb(r, 1, ZR_INT_STATUS, ZR_INT_CMT_DONE);
      return;
    }
  }
  printf("ERROR: %s did not complete\n", what);
  r->failed = 1;
}

static void arm_next(mix_run *r, const char *what) {
  apb(r, 1, ZR_CMT_CTRL, ZR_CMT_CTRL_ARM | ZR_CMT_CTRL_NEXT);
  wait_done(r, what);
}

/* Arm a commit at lane off, beats_ahead beats past a safe lead */
static int64_t arm_at(mix_run *r, int beats_ahead, int off) {
  int64_t index = apb(r, 0, ZR_INDEX_LO, 0);
  int64_t symbol = index + (int64_t)(12 + beats_ahead) * r->lanes + off;
  apb(r, 1, ZR_CMT_IDX_LO, (uint32_t)symbol);
  apb(r, 1, ZR_CMT_IDX_HI, (uint32_t)(symbol >> 32));
  apb(r, 1, ZR_CMT_CTRL, ZR_CMT_CTRL_ARM);
  return symbol;
}

static uint32_t tr_hold(void) {
  return (uint32_t)ZR_RST_TR_KP << ZR_TR_CTRL_KP_SHIFT | (uint32_t)ZR_RST_TR_KI << ZR_TR_CTRL_KI_SHIFT;
}

/* One pass from reset. Pass 0 steps through the stages at the commits, pass
 * 1 + t holds stage t throughout and commits the same symbols. */
static void mix_pass(mix_run *r, const mix_case *c, int pass, int64_t symbol[MIX_COMMITS]) {
  int early = pass == 0 ? 0 : pass - 1;
  zr_model_reset(r->m);
  r->noise = 0x2545f491u;
  r->win_beats = 0;
  r->capture_commits = 0;
  r->windows = windows[pass];
  r->seen = seen[pass];
  memset(seen[pass], 0, sizeof(seen[pass]));

  /* Settle the loops the same way in every pass */
  run(r, 4);
  apb(r, 1, ZR_FE_CTRL, c->settle_ctrl);
  arm_next(r, "settle settings");
  run(r, MIX_SETTLE);

  /* Hold the timing loop unless the case runs it */
  if (!c->tr_run) apb(r, 1, ZR_TR_CTRL, tr_hold());
  apb(r, 1, ZR_FE_CTRL, c->hold_ctrl);
  arm_next(r, "hold settings");

  /* Apply the stage that the pass starts with */
  for (int i = 0; i < c->regs; i++) apb(r, 1, c->addr[i], c->value[early][i]);
  arm_next(r, "early setting");
  run(r, 40);

  /* Commit each stage inside a beat, the second as soon as the bank unlocks */
  for (int k = 0; k < c->commits; k++) {
    int stage = pass == 0 ? k + 1 : early;
    for (int i = 0; i < c->regs; i++) apb(r, 1, c->addr[i], c->value[stage][i]);
    symbol[k] = arm_at(r, k == 0 ? 2 : 0, c->off[k]);
    r->capture_symbol[k] = symbol[k];
    r->capture_commits = k + 1;
    wait_done(r, "mixed-setting commit");
  }
  run(r, 8);
  r->capture_commits = 0;
}

/* Every symbol from S - 16 to S + 16 of every commit against a pass that held one stage */
static int mix_check(mix_run *r, const mix_case *c) {
  int64_t symbol[MIX_PASSES][MIX_COMMITS];
  int bad = 0;
  for (int pass = 0; pass < c->commits + 2; pass++) mix_pass(r, c, pass, symbol[pass]);

  for (int k = 0; k < c->commits; k++) {
    for (int pass = 1; pass < c->commits + 2; pass++) {
      if (symbol[pass][k] != symbol[0][k]) {
        printf("ERROR: %s: commit %d at symbol %lld in pass %d, %lld in pass 0\n", c->what, k,
               (long long)symbol[pass][k], pass, (long long)symbol[0][k]);
        return 1;
      }
    }
    int mixed = 0, checked = 0;
    for (int i = 0; i < MIX_SYMS; i++) {
      int rel = i - MIX_BEFORE;
      int ref = rel < 0 ? k + 1 : k + 2;
      if (c->before_only && rel >= 0) continue;
      checked++;
      if (!seen[0][k][i] || !seen[ref][k][i]) {
        printf("ERROR: %s: symbol %lld was not captured\n", c->what, (long long)(symbol[0][k] + rel));
        bad++;
        continue;
      }
      if (memcmp(windows[0][k][i], windows[ref][k][i], sizeof(windows[0][k][i]))) {
        mixed++;
        printf("  %s: symbol S%+d of commit %d differs from the %s-only pass\n", c->what, rel, k,
               rel < 0 ? "old" : "new");
      }
    }
    printf("%s: commit %d at symbol %lld (lane %lld), %d of %d symbols mix settings\n", c->what, k,
           (long long)symbol[0][k], (long long)(symbol[0][k] % r->lanes), mixed, checked);
    bad += mixed;
  }
  return bad;
}

static uint32_t ctrl_word(int dc_en, int gs_en, int gs_frz) {
  return (uint32_t)dc_en << ZR_FE_CTRL_DC_EN_SHIFT | (uint32_t)gs_en << ZR_FE_CTRL_GS_EN_SHIFT |
         (uint32_t)gs_frz << ZR_FE_CTRL_GS_FRZ_SHIFT | 4u << ZR_FE_CTRL_GS_BLK_SHIFT |
         11u << ZR_FE_CTRL_GS_STEP_SHIFT | (uint32_t)ZR_RST_GS_PWR << ZR_FE_CTRL_GS_PWR_SHIFT;
}

static uint32_t gain_word(int gain_i, int gain_q) {
  return (uint32_t)gain_q << ZR_FE_GAIN_Q_SHIFT | (uint32_t)gain_i << ZR_FE_GAIN_I_SHIFT;
}

static uint32_t skew_word(int skew_x, int skew_y) {
  return (uint32_t)(skew_x & 0x7f) << ZR_FE_SKEW_X_SHIFT | (uint32_t)(skew_y & 0x7f) << ZR_FE_SKEW_Y_SHIFT;
}

/* Start a case with one register */
static mix_case one(const char *what, uint32_t settle, uint32_t hold, int off, uint32_t addr,
                    uint32_t stage0, uint32_t stage1) {
  mix_case c;
  memset(&c, 0, sizeof(c));
  c.what = what;
  c.settle_ctrl = settle;
  c.hold_ctrl = hold;
  c.commits = 1;
  c.off[0] = c.off[1] = off;
  c.regs = 1;
  c.addr[0] = addr;
  c.value[0][0] = stage0;
  c.value[1][0] = c.value[2][0] = stage1;
  return c;
}

static void add(mix_case *c, uint32_t addr, uint32_t stage0, uint32_t stage1, uint32_t stage2) {
  c->addr[c->regs] = addr;
  c->value[0][c->regs] = stage0;
  c->value[1][c->regs] = stage1;
  c->value[2][c->regs] = stage2;
  c->regs++;
}

/* Every case of the top-level sets, in one list */
static int build_cases(int lanes, mix_case *list) {
  int n = 0;
  int mid = lanes / 2 + 1;
  uint32_t plain = ctrl_word(1, 0, 0), dc_off = ctrl_word(0, 0, 0);
  uint32_t gs_run = ctrl_word(1, 1, 0), gs_held = ctrl_word(1, 1, 1), off_held = ctrl_word(1, 0, 1);
  uint32_t one_gain = ZR_FE_GAIN_RESET;
  uint32_t tr_run = ZR_TR_CTRL_RESET, syn = ZR_TR_SYN_RESET;

  list[n++] = one("DC_EN off", plain, plain, mid, ZR_FE_CTRL, plain, dc_off);
  list[n++] = one("DC_EN on", plain, plain, mid, ZR_FE_CTRL, dc_off, plain);
  list[n++] = one("gain XI", plain, plain, mid, ZR_FE_GAIN_X, one_gain, gain_word(0x5000, 0x4000));
  list[n++] = one("gain XQ", plain, plain, mid, ZR_FE_GAIN_X, one_gain, gain_word(0x4000, 0x3000));
  list[n++] = one("gain YI", plain, plain, mid, ZR_FE_GAIN_Y, one_gain, gain_word(0x3000, 0x4000));
  list[n++] = one("gain YQ", plain, plain, mid, ZR_FE_GAIN_Y, one_gain, gain_word(0x4000, 0x5000));
  list[n] = one("gains with Gram-Schmidt", gs_run, gs_held, mid, ZR_FE_GAIN_X, one_gain,
                gain_word(0x4800, 0x3800));
  add(&list[n++], ZR_FE_GAIN_Y, one_gain, gain_word(0x3800, 0x4800), gain_word(0x3800, 0x4800));
  list[n++] = one("skew X delays Q", plain, plain, mid, ZR_FE_SKEW, 0, skew_word(20, 0));
  list[n++] = one("skew X delays I", plain, plain, mid, ZR_FE_SKEW, 0, skew_word(-20, 0));
  list[n++] = one("skew Y delays Q", plain, plain, mid, ZR_FE_SKEW, 0, skew_word(0, 20));
  list[n++] = one("skew Y delays I", plain, plain, mid, ZR_FE_SKEW, 0, skew_word(0, -20));
  list[n++] = one("skews change direction", plain, plain, mid, ZR_FE_SKEW, skew_word(20, -20),
                  skew_word(-20, 20));
  list[n++] = one("skews at the range ends", plain, plain, mid, ZR_FE_SKEW, skew_word(63, -64),
                  skew_word(-64, 63));
  list[n++] = one("GS_EN on, coefficients adapting", plain, plain, mid, ZR_FE_CTRL, plain, gs_run);
  list[n++] = one("GS_EN off, coefficients adapting", gs_run, gs_run, mid, ZR_FE_CTRL, gs_run, plain);
  list[n++] = one("GS_EN on, coefficients held", gs_run, off_held, mid, ZR_FE_CTRL, off_held, gs_held);

  /* loop settings of zr_fe */
  list[n] = one("GS_FRZ", gs_run, gs_run, mid, ZR_FE_CTRL, gs_run, gs_held);
  list[n++].before_only = 1;
  list[n] = one("GS_BLK", gs_run, gs_run, mid, ZR_FE_CTRL, gs_run,
                (gs_run & ~ZR_FE_CTRL_GS_BLK_MASK) | 2u << ZR_FE_CTRL_GS_BLK_SHIFT);
  list[n++].before_only = 1;
  list[n] = one("GS_STEP", gs_run, gs_run, mid, ZR_FE_CTRL, gs_run,
                (gs_run & ~ZR_FE_CTRL_GS_STEP_MASK) | 8u << ZR_FE_CTRL_GS_STEP_SHIFT);
  list[n++].before_only = 1;
  list[n] = one("GS_PWR", gs_run, gs_run, mid, ZR_FE_CTRL, gs_run,
                (gs_run & ~ZR_FE_CTRL_GS_PWR_MASK) | 300u << ZR_FE_CTRL_GS_PWR_SHIFT);
  list[n++].before_only = 1;
  list[n] = one("DC_SHIFT", gs_run, gs_run, mid, ZR_FE_CTRL, gs_run,
                gs_run | 3u << ZR_FE_CTRL_DC_SHIFT_SHIFT);
  list[n++].before_only = 1;

  /* timing loop running through the commit */
  int first_tr = n;
  list[n++] = one("TR_EN off", plain, plain, mid, ZR_TR_CTRL, tr_run, tr_hold());
  list[n++] = one("TR_EN on", plain, plain, mid, ZR_TR_CTRL, tr_hold(), tr_run);
  list[n++] = one("TR kp", plain, plain, mid, ZR_TR_CTRL, tr_run,
                  (tr_run & ~ZR_TR_CTRL_KP_MASK) | 3u << ZR_TR_CTRL_KP_SHIFT);
  list[n++] = one("TR ki", plain, plain, mid, ZR_TR_CTRL, tr_run,
                  (tr_run & ~ZR_TR_CTRL_KI_MASK) | 9u << ZR_TR_CTRL_KI_SHIFT);
  list[n++] = one("TR_SYN delay", plain, plain, mid, ZR_TR_SYN, syn,
                  (syn & ~ZR_TR_SYN_DLY_MASK) | 2u << ZR_TR_SYN_DLY_SHIFT);
  list[n++] = one("TR_SYN interval", plain, plain, mid, ZR_TR_SYN, syn,
                  (syn & ~ZR_TR_SYN_IVL_MASK) | 1u << ZR_TR_SYN_IVL_SHIFT);
  list[n++] = one("gain under a running timing loop", plain, plain, mid, ZR_FE_GAIN_X, one_gain,
                  gain_word(0x5000, 0x3000));
  list[n++] = one("skew under a running timing loop", plain, plain, mid, ZR_FE_SKEW, 0,
                  skew_word(-20, 20));
  for (int i = first_tr; i < n; i++) list[i].tr_run = list[i].before_only = 1;

  /* first and last symbol of a beat */
  for (int last = 0; last < 2; last++) {
    int off = last ? lanes - 1 : 0;
    list[n++] = one(last ? "DC_EN on the last symbol" : "DC_EN on the first symbol", plain, plain,
                    off, ZR_FE_CTRL, plain, dc_off);
    list[n] = one(last ? "gains on the last symbol" : "gains on the first symbol", plain, plain, off,
                  ZR_FE_GAIN_X, one_gain, gain_word(0x5000, 0x3000));
    add(&list[n++], ZR_FE_GAIN_Y, one_gain, gain_word(0x3000, 0x5000), gain_word(0x3000, 0x5000));
    list[n++] = one(last ? "skews on the last symbol" : "skews on the first symbol", plain, plain,
                    off, ZR_FE_SKEW, skew_word(-20, 20), skew_word(20, -20));
    list[n++] = one(last ? "GS_EN on the last symbol" : "GS_EN on the first symbol", plain,
                    off_held, off, ZR_FE_CTRL, off_held, gs_held);
    list[n] = one(last ? "every setting on the last symbol" : "every setting on the first symbol",
                  off_held, off_held, off, ZR_FE_CTRL, off_held, ctrl_word(0, 1, 1));
    add(&list[n], ZR_FE_GAIN_X, one_gain, gain_word(0x4c00, 0x3400), gain_word(0x4c00, 0x3400));
    add(&list[n], ZR_FE_GAIN_Y, one_gain, gain_word(0x3400, 0x4c00), gain_word(0x3400, 0x4c00));
    add(&list[n++], ZR_FE_SKEW, 0, skew_word(24, -24), skew_word(24, -24));
  }

  /* two commits back to back */
  list[n] = one("skew twice", plain, plain, mid, ZR_FE_SKEW, 0, skew_word(20, -20));
  list[n].commits = 2;
  list[n].off[1] = 1;
  list[n++].value[2][0] = skew_word(-20, 20);
  list[n] = one("DC_EN then gains", plain, plain, mid, ZR_FE_CTRL, plain, dc_off);
  list[n].commits = 2;
  list[n].off[1] = lanes - 1;
  add(&list[n++], ZR_FE_GAIN_X, one_gain, one_gain, gain_word(0x5000, 0x3000));
  list[n] = one("GS_EN on and off", plain, off_held, 0, ZR_FE_CTRL, off_held, gs_held);
  list[n].commits = 2;
  list[n].off[1] = mid;
  list[n++].value[2][0] = off_held;

  /* symbol-domain settings in the same commit */
  list[n] = one("gains with the LLR scale", plain, plain, mid, ZR_FE_GAIN_X, one_gain,
                gain_word(0x5000, 0x3000));
  add(&list[n++], ZR_DMAP_CTRL, ZR_DMAP_CTRL_RESET,
      (ZR_DMAP_CTRL_RESET & ~ZR_DMAP_CTRL_LLR_SCALE_MASK) | 0x18u,
      (ZR_DMAP_CTRL_RESET & ~ZR_DMAP_CTRL_LLR_SCALE_MASK) | 0x18u);
  list[n] = one("skews with the format", plain, plain, mid, ZR_FE_SKEW, 0, skew_word(20, -20));
  add(&list[n++], ZR_MODE, ZR_MODE_RESET, 0, 0);
  list[n] = one("DC_EN with the format on the first symbol", plain, plain, 0, ZR_FE_CTRL, plain,
                dc_off);
  add(&list[n++], ZR_MODE, 0, ZR_MODE_RESET, ZR_MODE_RESET);
  return n;
}

int main(int argc, char **argv) {
  int bad = 0, failed = 0, cases_run = 0;
  int bw[ZR_NCOEF], d[ZR_NCOEF];
  for (int c = 0; c < ZR_NCOEF; c++) {
    bw[c] = ZR_TAP_FRAC;
    d[c] = 0;
  }
  if (argc < 2) {
    fprintf(stderr, "usage: %s LANES...\n", argv[0]);
    return 2;
  }

  for (int a = 1; a < argc; a++) {
    mix_run r;
    mix_case list[64];
    memset(&r, 0, sizeof(r));
    r.lanes = atoi(argv[a]);
    r.m = zr_model_new(r.lanes, bw, d);
    if (!r.m) {
      printf("ERROR: no model at %d lanes\n", r.lanes);
      return 1;
    }
    int n = build_cases(r.lanes, list);
    printf("fe-mixed-model: %d cases at %d lanes\n", n, r.lanes);
    for (int i = 0; i < n; i++) {
      bad += mix_check(&r, &list[i]);
      cases_run++;
    }
    failed |= r.failed;
    zr_model_free(r.m);
  }

  printf("fe-mixed-model: %d cases, %d symbols mix settings\n", cases_run, bad);
  if (bad || failed) {
    printf("TEST FAIL: fe-mixed-model\n");
    return 1;
  }
  printf("TEST PASS: fe-mixed-model\n");
  return 0;
}
