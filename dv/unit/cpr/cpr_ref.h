// zr_cpr as its chapter gives it
#ifndef CPR_REF_H
#define CPR_REF_H

#include <deque>
#include <vector>

#include "back_ref.h"

namespace backref {

struct CprOut {
  Beat beat;
  int slip_cnt = 0;
};

class CprRef {
 public:
  static const int kGroup = 4;
  static const int kWinHalf = ZR_CPR_WIN_HALF;
  static const int kMask = 0xf;
  static const int kErrMax = 31;
  static const int kRefShift = 5;
  static const int kRateShift = 7;
  static const int kSlipHold = 64;
  static const int kTests = 32;

  explicit CprRef(int lanes)
      : lanes_(lanes), groups_(lanes / kGroup), ahead_((4 * kWinHalf + lanes - 1) / lanes) {
    for (int t = 0; t <= kTests; t++) {
      int c, s;
      sincos().lookup(8 * t, c, s);
      coef_[t] = (c + 64) >> 7;
    }
    reset();
  }

  int latency() const { return ahead_ + 11; }

  void reset() {
    fmt_ = ZR_RST_FMT;
    en_ = ZR_RST_CPR_EN;
    thr_ = ZR_RST_SLIP_THR;
    for (int p = 0; p < 2; p++) {
      last_[p] = 0;
      quad_[p] = 0;
      ref_[p] = 0;
      rate_[p] = 0;
      shift_[p] = 0;
      hold_[p] = kSlipHold;
      steps_[p] = 0;
      pend_[p] = 0;
      pend_vld_[p] = false;
      first_[p] = true;
    }
    base_ = 0;
    slip_idx_ = 0;
    held_.assign(2 * ahead_ + 1, Held(lanes_, groups_));
    out_.assign(latency() - ahead_ - 1, CprOut{Beat(lanes_), 0});
    shown_idx_.assign(latency() - ahead_ - 1, 0);
  }

  CprOut step(const Beat &in, int csr_fmt, int csr_en, int csr_thr) {
    Held next(lanes_, groups_);
    next.beat = in;
    for (int j = 0; j < lanes_; j++) {
      const bool fresh = in.sb.cmt && j >= in.sb.off;
      next.fmt[j] = fresh ? csr_fmt : fmt_;
      next.en[j] = fresh ? csr_en : en_;
    }
    // the threshold switches at the first group that starts at or after the commit symbol
    for (int g = 0; g < groups_; g++) next.thr[g] = in.sb.cmt && kGroup * g >= in.sb.off ? csr_thr : thr_;
    if (in.sb.cmt) {
      fmt_ = csr_fmt;
      en_ = csr_en;
      thr_ = csr_thr;
    }
    sums(next);
    held_.pop_front();
    held_.push_back(next);

    out_.push_back(finish());
    CprOut shown = out_.front();
    out_.pop_front();
    if (shown.slip_cnt) slip_idx_ = shown_idx_.front();
    shown_idx_.pop_front();
    return shown;
  }

  uint64_t slip_idx() const { return slip_idx_; }

  // steps of the shift of polarization p since reset, counted or not
  int steps(int p) const { return steps_[p]; }

  // start the count of valid beats elsewhere than 0, as a poke of the RTL does
  void set_base(uint64_t base) { base_ = base; }

  // distance of one symbol at one test phase
  int distance(int a, int b, int fmt, int t) const {
    const int ar = int(sat((int64_t(a) + 4) >> 3, 9)), br = int(sat((int64_t(b) + 4) >> 3, 9));
    const int u = (ar * coef_[t] + br * coef_[kTests - t] + 64) >> 7;
    const int v = (br * coef_[t] - ar * coef_[kTests - t] + 64) >> 7;
    const int eu = slice(u, fmt), ev = slice(v, fmt);
    return eu * eu + ev * ev;
  }

  static int slice(int v, int fmt) {
    int e;
    if (fmt) {
      if (v >= 64)
        e = v - 48;
      else if (v < -64)
        e = v + 48;
      else
        e = (((v % 32) + 32) % 32) - 16;
    } else {
      e = v >= 0 ? v - 36 : v + 36;
    }
    return e > kErrMax ? kErrMax : (e < -kErrMax ? -kErrMax : e);
  }

 private:
  struct Held {
    Beat beat;
    std::vector<int> fmt, en;
    std::vector<int> thr;
    std::vector<int> sums[2];
    Held(int lanes = 0, int groups = 0) : beat(lanes), fmt(lanes, 1), en(lanes, 1), thr(groups, 40) {
      for (auto &pol : sums) pol.assign(groups * kTests, 0);
    }
  };

  void sums(Held &h) const {
    for (int p = 0; p < 2; p++)
      for (int g = 0; g < groups_; g++)
        for (int t = 0; t < kTests; t++) {
          int sum = 0;
          if (h.beat.sb.vld)
            for (int pos = 0; pos < kGroup; pos++) {
              if (!((kMask >> pos) & 1)) continue;
              const int j = g * kGroup + pos;
              sum += distance(h.beat.z[p][0][j], h.beat.z[p][1][j], h.fmt[j], t);
            }
          h.sums[p][g * kTests + t] = sum;
        }
  }

  static int wrap7(int v) { return ((v % 128) + 128 + 64) % 128 - 64; }

  // estimate, unwrap and correct the middle beat now that its window is complete
  CprOut finish() {
    CprOut out{Beat(lanes_), 0};
    const Held &mid = held_[ahead_];
    out.beat.sb = mid.beat.sb;
    const bool vld = mid.beat.sb.vld;
    int last_group = 0;
    std::vector<int> theta[2];
    for (int p = 0; p < 2; p++) {
      theta[p].assign(groups_, 0);
      if (mid.beat.sb.reacq) first_[p] = true;
      int resid = 0;
      if (vld) {
        std::vector<int> best(groups_, 0);
        for (int g = 0; g < groups_; g++) {
          long best_metric = -1;
          for (int t = 0; t < kTests; t++) {
            long metric = 0;
            for (int w = -kWinHalf; w <= kWinHalf; w++) {
              const int pos = g + w + ahead_ * groups_;
              const Held &h = held_[pos / groups_];
              if (h.beat.sb.vld) metric += h.sums[p][(pos % groups_) * kTests + t];
            }
            if (best_metric < 0 || metric < best_metric) {
              best_metric = metric;
              best[g] = t;
            }
          }
        }
        if (first_[p]) {
          ref_[p] = best[0] << kRefShift;
          rate_[p] = 0;
          shift_[p] = 0;
          hold_[p] = kSlipHold;
          pend_vld_[p] = false;
        }
        const int rint = ((ref_[p] + (1 << (kRefShift - 1))) >> kRefShift) & 127;
        for (int g = 0; g < groups_; g++) {
          if (first_[p]) {
            quad_[p] = 0;
            theta[p][g] = best[g];
            last_[p] = best[g];
            first_[p] = false;
            continue;
          }
          const int delta = best[g] - last_[p];
          quad_[p] = (quad_[p] + (delta >= 16 ? -1 : (delta <= -17 ? 1 : 0))) & 3;
          last_[p] = best[g];
          theta[p][g] = 32 * quad_[p] + best[g];
          hold_[p] = hold_[p] < kSlipHold ? hold_[p] + 1 : kSlipHold;
          int dev = wrap7(theta[p][g] - rint - 32 * shift_[p]);
          if (2 * std::abs(dev) >= mid.thr[g]) {
            const int dir = dev < 0 ? -1 : 1;
            shift_[p] = (shift_[p] + dir) & 3;
            dev = wrap7(dev - 32 * dir);
            // only the first step of an event counts
            if (hold_[p] == kSlipHold) {
              out.slip_cnt++;
              last_group = std::max(last_group, g);
            }
            hold_[p] = 0;
            steps_[p]++;
          }
          resid += dev;
        }
      }
      // the reference takes the groups of the previous beat one cycle later
      if (pend_vld_[p]) {
        ref_[p] = (ref_[p] + ((groups_ * rate_[p]) >> kRateShift) + pend_[p]) & ((128 << kRefShift) - 1);
        rate_[p] = ((rate_[p] + pend_[p]) % (1 << 20) + 3 * (1 << 19)) % (1 << 20) - (1 << 19);
      }
      pend_vld_[p] = vld;
      pend_[p] = resid;
    }
    const uint64_t index = base_ + uint64_t(last_group) * kGroup;
    if (vld) base_ += lanes_;
    shown_idx_.push_back(index);
    for (int p = 0; p < 2; p++)
      for (int j = 0; j < lanes_; j++) {
        const int k = mid.en[j] ? 8 * theta[p][j / kGroup] : 0;
        derotate(mid.beat.z[p][0][j], mid.beat.z[p][1][j], k, out.beat.z[p][0][j], out.beat.z[p][1][j]);
      }
    return out;
  }

  int lanes_, groups_, ahead_;
  int coef_[kTests + 1];
  int fmt_, en_, thr_;
  int last_[2], quad_[2], ref_[2], rate_[2], shift_[2], hold_[2], steps_[2], pend_[2];
  bool pend_vld_[2];
  bool first_[2];
  uint64_t base_, slip_idx_;
  std::deque<Held> held_;
  std::deque<CprOut> out_;
  std::deque<uint64_t> shown_idx_;
};

}  // namespace backref

#endif
