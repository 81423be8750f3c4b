// Reference arithmetic of the carrier units, written from the unit chapters
#ifndef BACK_REF_H
#define BACK_REF_H

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <algorithm>
#include <deque>
#include <vector>

#include "zr_params_gen.h"

namespace backref {

static inline int64_t sat(int64_t value, int bits) {
  const int64_t hi = (int64_t(1) << (bits - 1)) - 1;
  const int64_t lo = -(int64_t(1) << (bits - 1));
  return value > hi ? hi : (value < lo ? lo : value);
}

static inline int64_t sext(uint64_t value, int bits) {
  const uint64_t sign = uint64_t(1) << (bits - 1);
  value &= (sign << 1) - 1;
  return int64_t(value ^ sign) - int64_t(sign);
}

// first-quadrant table, Q1.14
struct SinCos {
  int tc[256];
  int ts[256];
  SinCos() {
    for (int u = 0; u < 256; u++) {
      tc[u] = int(std::floor(16384.0 * std::cos(2.0 * M_PI * u / 1024.0) + 0.5));
      ts[u] = int(std::floor(16384.0 * std::sin(2.0 * M_PI * u / 1024.0) + 0.5));
    }
  }
  void lookup(int k, int &c, int &s) const {
    const int u = k & 255;
    switch ((k >> 8) & 3) {
      case 0: c = tc[u]; s = ts[u]; break;
      case 1: c = -ts[u]; s = tc[u]; break;
      case 2: c = -tc[u]; s = -ts[u]; break;
      default: c = ts[u]; s = -tc[u]; break;
    }
  }
};

static const SinCos &sincos() {
  static SinCos table;
  return table;
}

// rotate a + jb by -k/1024 turn
static inline void derotate(int a, int b, int k, int &re, int &im) {
  int c, s;
  sincos().lookup(k, c, s);
  re = int(sat((int64_t(a) * c + int64_t(b) * s + 8192) >> 14, 12));
  im = int(sat((int64_t(b) * c - int64_t(a) * s + 8192) >> 14, 12));
}

static const int kAtan[16] = {131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
                              652,    326,   163,   81,    41,    20,   10,   5};

// vectoring CORDIC, returns the 16-bit angle pattern in 2^-16 turn
static inline int cordic(int64_t x, int64_t y) {
  int64_t cx = 16 * x, cy = 16 * y;
  uint32_t z = 0;
  if (x < 0) {
    cx = -cx;
    cy = -cy;
    z = 1u << 19;
  }
  for (int i = 0; i < 16; i++) {
    int64_t nx, ny;
    if (cy < 0) {
      nx = cx - (cy >> i);
      ny = cy + (cx >> i);
      z -= kAtan[i];
    } else {
      nx = cx + (cy >> i);
      ny = cy - (cx >> i);
      z += kAtan[i];
    }
    cx = nx;
    cy = ny;
    z &= 0xfffff;
  }
  return int(((z + 8) & 0xfffff) >> 4);
}

struct Sideband {
  int vld = 0, cmt = 0, off = 0, scmt = 0, soff = 0, reacq = 0, pre = 0;
};

// the sideband word of the ports
inline uint32_t pack(const Sideband &sb) {
  return uint32_t(sb.vld) | (uint32_t(sb.cmt) << 1) | (uint32_t(sb.off) << 2) |
         (uint32_t(sb.scmt) << 8) | (uint32_t(sb.soff) << 9) | (uint32_t(sb.reacq) << 16) |
         (uint32_t(sb.pre) << 17);
}

// what zr_foe sees of err_sb and err_rde in one cycle
struct ErrPort {
  int vld = 0, reacq = 0, rde = 0;
};

// one beat: z[pol][0 re, 1 im][lane]
struct Beat {
  Sideband sb;
  std::vector<int> z[2][2];
  explicit Beat(int lanes = 0) {
    for (auto &pol : z)
      for (auto &part : pol) part.assign(lanes, 0);
  }
};

// zr_foe as the chapter gives it
class FoeRef {
 public:
  // cycles from the last beat of a block on mimo_* to the edge that updates F
  static constexpr int kUpdateEdge = 31;

  explicit FoeRef(int lanes) : lanes_(lanes) { reset(); }

  void reset() {
    en_ = ZR_RST_FOE_EN;
    avg_ = ZR_RST_FOE_AVG;
    alpha_ = ZR_RST_FOE_ALPHA;
    fmt_ = ZR_RST_FMT;
    load_next_ = false;
    base_ = 0;
    freq_ = 0;
    gear_ = 0;
    gear_count_ = 0;
    fine_ = false;
    blk_fine_ = false;
    armed_ = true;
    reacq_seen_ = 0;
    count_ = 0;
    acc_re_ = acc_im_ = 0;
    pending_.clear();
    out_.assign(6, Beat(lanes_));
    now_ = 0;
  }

  // one cycle; returns the beat visible on foe_* in the next cycle
  const Beat &step(const Beat &in, int csr_en, int csr_avg, int csr_alpha, int csr_fmt = ZR_RST_FMT,
                   const ErrPort &err = ErrPort()) {
    const Sideband &sb = in.sb;

    // first valid RDE beat on err_* after a CMA beat
    bool regear = armed_ && err.vld && err.rde && !err.reacq && reacq_seen_ == 0;
    if (err.vld) armed_ = !err.rde;
    reacq_seen_ = ((reacq_seen_ << 1) | sb.reacq) & ((1 << (ZR_LAT_ERR - 1)) - 1);

    // format per lane, switched at the commit offset
    std::vector<int> fmt(lanes_);
    for (int j = 0; j < lanes_; j++) fmt[j] = sb.cmt && j >= sb.off ? csr_fmt : fmt_;
    if (sb.cmt) fmt_ = csr_fmt;

    const bool load = (sb.scmt && sb.soff == 0) || load_next_;
    load_next_ = sb.scmt && sb.soff != 0;
    if (load) {
      // turning the estimator on again restarts the gear as a regear does
      if (csr_en && !en_) regear = true;
      en_ = csr_en;
      avg_ = csr_avg;
      alpha_ = csr_alpha;
    }

    // derotate with this cycle's NCO
    const uint32_t mask = 0xffffff;
    const int64_t s = int64_t(freq_) >> 10;
    Beat out(lanes_);
    out.sb = sb;
    for (int j = 0; j < lanes_; j++) {
      uint32_t phase = sb.reacq ? 0 : uint32_t((base_ + s * j) & mask);
      int k = int(((phase + (1u << 13)) & mask) >> 14);
      for (int p = 0; p < 2; p++)
        derotate(in.z[p][0][j], in.z[p][1][j], k, out.z[p][0][j], out.z[p][1][j]);
    }
    out_.push_back(out);
    out_.pop_front();

    // estimator on the input beat
    if (sb.reacq || load || regear) count_ = 0;
    if (sb.reacq || regear) fine_ = false;
    if (sb.vld) {
      int64_t sre, sim;
      beat_sum(in, fmt, fine_ ? lag() : 1, sre, sim);
      if (count_ != 0 && blk_fine_ != fine_) count_ = 0;
      if (count_ == 0) blk_fine_ = fine_;
      if (count_ == 0) acc_re_ = acc_im_ = 0;
      acc_re_ += sre;
      acc_im_ += sim;
      count_++;
      if (count_ == (1 << avg_)) {
        count_ = 0;
        Update u;
        u.edge = now_ + kUpdateEdge;
        u.theta = int(sext(cordic(acc_re_ >> avg_, acc_im_ >> avg_), 16));
        u.alpha = alpha_;
        u.en = en_;
        u.fine = blk_fine_;
        pending_.push_back(u);
      }
    }

    // edge at the end of this cycle
    if (sb.reacq) {
      base_ = 0;
      freq_ = 0;
      gear_ = 0;
      gear_count_ = 0;
      // keep only the update of the reacquisition beat itself
      std::deque<Update> keep;
      for (auto &u : pending_)
        if (u.edge == now_ + kUpdateEdge) keep.push_back(u);
      pending_ = keep;
    } else if (regear) {
      if (sb.vld) base_ = uint32_t((base_ + s * lanes_) & mask);
      gear_ = 0;
      gear_count_ = 0;
      std::deque<Update> keep;
      for (auto &u : pending_)
        if (u.edge == now_ + kUpdateEdge) keep.push_back(u);
      pending_ = keep;
    } else {
      if (sb.vld) base_ = uint32_t((base_ + s * lanes_) & mask);
      while (!pending_.empty() && pending_.front().edge == now_) {
        const Update u = pending_.front();
        pending_.pop_front();
        if (u.en) {
          const int alpha = std::min(u.alpha, gear_);
          const int shift = u.fine ? lag_shift() : 0;
          const int32_t diff =
              int32_t(uint32_t(u.theta) * 65536u - (uint32_t(freq_) << shift));
          freq_ = int32_t(uint32_t(freq_) + uint32_t(diff >> (alpha + shift)));
          if (gear_ < 15 && ++gear_count_ == (1 << gear_)) {
            gear_++;
            gear_count_ = 0;
            if (gear_ == 3) fine_ = true;
          }
        }
      }
    }
    now_++;
    return out_.front();
  }

  int freq_port() const { return (freq_ >> 16) & 0xffff; }
  int32_t freq() const { return freq_; }
  bool fine() const { return fine_; }
  int lag_shift() const { return lanes_ >= 8 ? 2 : 1; }
  int lag() const { return 1 << lag_shift(); }

  // a 16QAM symbol of the middle ring leaves its pairs out
  static bool ring_kept(int64_t a, int64_t b, int fmt) {
    const int64_t power = a * a + b * b;
    return fmt != ZR_FMT_16QAM || power < 98304 || power >= 229376;
  }

  // pairs (i, i + lag) of both polarizations
  void beat_sum(const Beat &in, const std::vector<int> &fmt, int lag, int64_t &sre,
                int64_t &sim) const {
    sre = sim = 0;
    for (int p = 0; p < 2; p++) {
      for (int i = 0; i + lag < lanes_; i++) {
        int64_t qa[2], qb[2];
        if (!ring_kept(in.z[p][0][i], in.z[p][1][i], fmt[i]) ||
            !ring_kept(in.z[p][0][i + lag], in.z[p][1][i + lag], fmt[i + lag]))
          continue;
        for (int m = 0; m < 2; m++) {
          const int64_t a = in.z[p][0][i + m * lag], b = in.z[p][1][i + m * lag];
          const int64_t sq_re = sat((a * a - b * b + 32) >> 6, 16);
          const int64_t sq_im = sat((2 * a * b + 32) >> 6, 16);
          qa[m] = sat((sq_re * sq_re - sq_im * sq_im + 2048) >> 12, 16);
          qb[m] = sat((2 * sq_re * sq_im + 2048) >> 12, 16);
        }
        sre += sat((qa[1] * qa[0] + qb[1] * qb[0] + 512) >> 10, 20);
        sim += sat((qb[1] * qa[0] - qa[1] * qb[0] + 512) >> 10, 20);
      }
    }
  }

 private:
  struct Update {
    int64_t edge;
    int theta, alpha, en;
    bool fine;
  };
  int lanes_;
  int en_, avg_, alpha_, fmt_;
  bool load_next_;
  uint32_t base_;
  int32_t freq_;
  int gear_, gear_count_;
  bool fine_, blk_fine_;
  bool armed_;
  int reacq_seen_;
  int count_;
  int64_t acc_re_, acc_im_;
  std::deque<Update> pending_;
  std::deque<Beat> out_;
  int64_t now_;
};

}  // namespace backref

#endif
