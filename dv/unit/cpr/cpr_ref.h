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
  static const int kWinHalf = 2;
  static const int kTests = 32;

  explicit CprRef(int lanes) : lanes_(lanes), sub_(lanes / 4), step_(lanes <= 8 ? 1 : 2) {
    for (int t = 0; t < kTests; t++) {
      int c, s;
      sincos().lookup(8 * t, c, s);
      ct_[t] = (c + 64) >> 7;
      st_[t] = (s + 64) >> 7;
    }
    reset();
  }

  void reset() {
    fmt_ = ZR_RST_FMT;
    en_ = ZR_RST_CPR_EN;
    thr_ = ZR_RST_SLIP_THR;
    load_next_ = false;
    for (int p = 0; p < 2; p++) {
      last_[p] = 0;
      quad_[p] = 0;
      first_[p] = true;
    }
    base_ = 0;
    slip_idx_ = 0;
    prev_ = Held(lanes_);
    mid_ = Held(lanes_);
    out_.assign(7, CprOut{Beat(lanes_), 0});
  }

  CprOut step(const Beat &in, int csr_fmt, int csr_en, int csr_thr) {
    Held next(lanes_);
    next.beat = in;
    for (int j = 0; j < lanes_; j++) {
      const bool fresh = in.sb.cmt && j >= in.sb.off;
      next.fmt[j] = fresh ? csr_fmt : fmt_;
      next.en[j] = fresh ? csr_en : en_;
    }
    if (in.sb.cmt) {
      fmt_ = csr_fmt;
      en_ = csr_en;
    }
    const bool load = (in.sb.scmt && in.sb.soff == 0) || load_next_;
    load_next_ = in.sb.scmt && in.sb.soff != 0;
    if (load) thr_ = csr_thr;
    next.thr = thr_;
    subsums(next);

    out_.push_back(finish(next));
    CprOut shown = out_.front();
    out_.pop_front();
    if (shown.slip_cnt) slip_idx_ = shown_idx_.front();
    shown_idx_.pop_front();

    prev_ = mid_;
    mid_ = next;
    return shown;
  }

  uint64_t slip_idx() const { return slip_idx_; }

  // distance of one symbol at one test phase
  int distance(int a, int b, int fmt, int t) const {
    const int u = int((int64_t(a) * ct_[t] + int64_t(b) * st_[t] + 512) >> 10);
    const int v = int((int64_t(b) * ct_[t] - int64_t(a) * st_[t] + 512) >> 10);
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
    return e > 31 ? 31 : (e < -31 ? -31 : e);
  }

 private:
  struct Held {
    Beat beat;
    std::vector<int> fmt, en;
    int thr = 32;
    int sums[2][4][kTests];
    explicit Held(int lanes = 0) : beat(lanes), fmt(lanes, 1), en(lanes, 1) {
      for (auto &pol : sums)
        for (auto &sub : pol)
          for (int &v : sub) v = 0;
    }
  };

  void subsums(Held &h) const {
    for (int p = 0; p < 2; p++)
      for (int n = 0; n < 4; n++)
        for (int t = 0; t < kTests; t++) {
          int sum = 0;
          if (h.beat.sb.vld)
            for (int pos = 0; pos < sub_; pos += step_) {
              const int j = n * sub_ + pos;
              sum += distance(h.beat.z[p][0][j], h.beat.z[p][1][j], h.fmt[j], t);
            }
          h.sums[p][n][t] = sum;
        }
  }

  // estimate, unwrap and correct the middle beat now that its successor is here
  CprOut finish(const Held &next) {
    CprOut out{Beat(lanes_), 0};
    const Held &mid = mid_;
    out.beat.sb = mid.beat.sb;
    const bool vld = mid.beat.sb.vld;
    int last_sub = 0;
    int theta[2][4];
    for (int p = 0; p < 2; p++) {
      if (mid.beat.sb.reacq) first_[p] = true;
      for (int n = 0; n < 4; n++) {
        int best = 0;
        long best_metric = -1;
        for (int t = 0; t < kTests; t++) {
          long metric = 0;
          for (int w = -kWinHalf; w <= kWinHalf; w++) {
            const int g = n + w;
            if (g < 0)
              metric += prev_.sums[p][g + 4][t];
            else if (g < 4)
              metric += mid.sums[p][g][t];
            else
              metric += next.sums[p][g - 4][t];
          }
          if (best_metric < 0 || metric < best_metric) {
            best_metric = metric;
            best = t;
          }
        }
        if (!vld) {
          theta[p][n] = 0;
          continue;
        }
        if (first_[p]) {
          quad_[p] = 0;
          first_[p] = false;
        } else {
          const int delta = best - last_[p];
          int carry = delta >= 16 ? -1 : (delta <= -17 ? 1 : 0);
          const int step = delta + 32 * carry;
          quad_[p] = (quad_[p] + carry) & 3;
          if (2 * std::abs(step) >= mid.thr) {
            out.slip_cnt++;
            last_sub = std::max(last_sub, n);
          }
        }
        last_[p] = best;
        theta[p][n] = 32 * quad_[p] + best;
      }
    }
    const uint64_t index = base_ + uint64_t(last_sub) * sub_;
    if (vld) base_ += lanes_;
    shown_idx_.push_back(index);
    for (int p = 0; p < 2; p++)
      for (int j = 0; j < lanes_; j++) {
        const int k = mid.en[j] ? 8 * theta[p][j / sub_] : 0;
        derotate(mid.beat.z[p][0][j], mid.beat.z[p][1][j], k, out.beat.z[p][0][j], out.beat.z[p][1][j]);
      }
    return out;
  }

  int lanes_, sub_, step_;
  int ct_[kTests], st_[kTests];
  int fmt_, en_, thr_;
  bool load_next_;
  int last_[2], quad_[2];
  bool first_[2];
  uint64_t base_, slip_idx_;
  Held prev_, mid_;
  std::deque<CprOut> out_;
  std::deque<uint64_t> shown_idx_ = std::deque<uint64_t>(7, 0);
};

}  // namespace backref

#endif
