// zr_foe, zr_cpr and zr_dmap in lockstep with the back-end reference model

#include <complex>
#include <cstdio>
#include <memory>
#include <random>

#include "Vzr_back_chain.h"
#include "tb_util.h"
#include "verilated.h"
#include "zr_model_back.h"

using tbutil::get;
using tbutil::put;

static const uint64_t kWatchdog = 100000;
static const int kBeats = 12000;
static const int kHold = 24;

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::randReset(2);
  const int lanes = ZR_TB_LANES;
  std::unique_ptr<Vzr_back_chain> top(new Vzr_back_chain);
  zr_back *model = zr_back_new(lanes);
  std::printf("chain: zr_foe, zr_cpr and zr_dmap against the model at %d lanes\n", lanes);

  uint64_t cycle = 0;
  auto clock = [&]() {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    if (++cycle > kWatchdog) {
      std::printf("chain: watchdog expired\nTEST FAIL\n");
      std::exit(1);
    }
  };

  top->rst_n = 0;
  for (int i = 0; i < 4; i++) clock();
  top->rst_n = 1;
  zr_back_reset(model);

  std::mt19937 rng(21);
  std::normal_distribution<double> gauss(0.0, 1.0);
  tbutil::Source src(31);
  src.noise = 0.04;
  src.freq = 1.3 / 25.0;
  zr_back_cfg cfg = {1, 1, 4, 4, 1, 32, 32};
  // the wrapper ties the estimated scale to its reset value, 32, and LLR_AUTO to 0
  cfg.llr_auto = 0;
  cfg.mon_llr_scale = 32;
  cfg.mon_llr_scale_cmt = 32;
  int busy = 0, errors = 0, checked = 0, commits = 0;
  int z[2][2][ZR_MAX_LANES] = {};

  for (int b = 0; b < kBeats; b++) {
    zr_sb sb = {};
    sb.vld = b > 5 && (b > 60 || rng() % 4 != 0);

    // stage a commit: new shadow values now, markers a few beats later
    if (busy == 0 && sb.vld && rng() % 150 == 0) {
      cfg.fmt = rng() & 1;
      cfg.foe_en = rng() % 4 != 0;
      cfg.foe_avg = rng() % 5;
      cfg.foe_alpha = rng() % 6;
      cfg.cpr_en = rng() % 5 != 0;
      cfg.slip_thr = 8 + rng() % 60;
      cfg.llr_scale = rng() % 256;
      busy = 3 + kHold;
      commits++;
    }
    if (busy == kHold + 1) {
      sb.scmt = 1;
      sb.soff = (rng() & 1) ? 0 : int(rng() % (2 * lanes));
    }
    if (busy == kHold) {
      sb.cmt = 1;
      sb.off = rng() % lanes;
      src.fmt = cfg.fmt;
    }
    if (busy > 0 && sb.vld) busy--;
    if (sb.vld && rng() % 997 == 0) sb.reacq = 1;
    if (b % 3000 == 0) src.freq = (double(rng() % 4001) - 2000.0) / 1000.0 / 25.0;

    // drive the beat
    for (int p = 0; p < 2; p++) {
      const double start = src.phase;
      for (int j = 0; j < lanes; j++) {
        std::complex<double> sym;
        src.next(sym, z[p][0][j], z[p][1][j]);
      }
      if (p == 0) src.phase = start;
    }
    for (int j = 0; j < lanes; j++) {
      put(top->mimo_xi, 12 * j, 12, uint64_t(z[0][0][j]));
      put(top->mimo_xq, 12 * j, 12, uint64_t(z[0][1][j]));
      put(top->mimo_yi, 12 * j, 12, uint64_t(z[1][0][j]));
      put(top->mimo_yq, 12 * j, 12, uint64_t(z[1][1][j]));
    }
    top->mimo_sb = uint32_t(sb.vld) | (uint32_t(sb.cmt) << 1) | (uint32_t(sb.off) << 2) |
                   (uint32_t(sb.scmt) << 8) | (uint32_t(sb.soff) << 9) | (uint32_t(sb.reacq) << 16);
    top->csr_fmt = cfg.fmt;
    top->csr_foe_en = cfg.foe_en;
    top->csr_foe_avg = cfg.foe_avg;
    top->csr_foe_alpha = cfg.foe_alpha;
    top->csr_cpr_en = cfg.cpr_en;
    top->csr_slip_thr = cfg.slip_thr;
    top->csr_llr_scale = cfg.llr_scale;

    zr_back_out out;
    zr_back_step(model, z, &sb, &cfg, &out);
    clock();

    // compare every port
    auto check = [&](const char *what, long long got, long long want) {
      if (got == want) return;
      if (errors < 12) std::printf("chain: beat %d %s is %lld, model %lld\n", b, what, got, want);
      errors++;
    };
    const uint32_t dsb = top->dmap_sb;
    check("fec_vld", top->fec_vld, out.fec_vld);
    check("fec_idx", (long long)top->fec_idx, (long long)out.fec_idx);
    check("dmap_sb vld", dsb & 1, out.dmap_sb.vld);
    check("dmap_sb cmt", (dsb >> 1) & 1, out.dmap_sb.cmt);
    check("foe_freq", top->foe_freq, out.foe_freq);
    check("cpr_slip_cnt", top->cpr_slip_cnt, out.slip_cnt);
    check("cpr_slip_idx", (long long)top->cpr_slip_idx, (long long)out.slip_idx);
    if (out.dmap_sb.vld) {
      for (int p = 0; p < 2; p++)
        for (int j = 0; j < lanes; j++) {
          check("hard", (long long)get(p ? top->fec_y_hard : top->fec_x_hard, 4 * j, 4), out.hard[p][j]);
          for (int i = 0; i < 4; i++)
            check("llr", tbutil::sext(get(p ? top->fec_y_llr : top->fec_x_llr, 24 * j + 6 * i, 6), 6),
                  out.llr[p][j][i]);
        }
      checked++;
    }
    if ((b + 1) % 3000 == 0)
      std::printf("chain: %d beats, %d compared, %d commits, %d mismatches\n", b + 1, checked, commits, errors);
  }
  top->final();
  zr_back_free(model);
  if (errors || checked == 0) {
    std::printf("TEST FAIL\n");
    return 1;
  }
  std::printf("TEST PASS\n");
  return 0;
}
