// zr_mon unit testbench against a reference of the zr_mon chapter

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <vector>

#include "Vzr_mon.h"
#include "tb_util.h"
#include "verilated.h"
#include "zr_params_gen.h"

using tbutil::get;
using tbutil::put;

static const int L = ZR_TB_LANES;
static const int kCycles = 60000;
static const int kTreeStage = 8;
static const int kCsrToMimo = ZR_LAT_FE + ZR_LAT_TR + ZR_LAT_WIN + ZR_LAT_MIMO;
// cycles from a restart on csr_sb to its early action, one before zr_upd writes it
static const int kEarly = ZR_LAT_FE + ZR_LAT_TR + ZR_LAT_WIN - ZR_LAT_DIST - 2;

struct Settings {
  int blk = ZR_RST_MON_BLK;
  int los_en = ZR_RST_MON_LOS_EN;
  int sing_en = ZR_RST_MON_SING_EN;
  int lock_n = ZR_RST_MON_LOCK_N;
  int unlock_n = ZR_RST_MON_UNLOCK_N;
  int los_lo = ZR_RST_MON_LOS_LO;
  int los_hi = ZR_RST_MON_LOS_HI;
  int los_on = ZR_RST_MON_LOS_ON;
  int los_off = ZR_RST_MON_LOS_OFF;
  int eq_thr = ZR_RST_MON_EQ_THR;
  int slip_max = ZR_RST_MON_SLIP_MAX;
  int tr_thr = ZR_RST_MON_TR_THR;
  int sing_thr = ZR_RST_MON_SING_THR;
  int sing_hold = ZR_RST_MON_SING_HOLD;
  int llr_gain = ZR_RST_MON_LLR_GAIN;
};

struct Beat {
  bool vld = false;
  bool cmt = false;
  int off = 0;
  bool reacq = false;
  bool pre = false;
};

struct Input {
  Beat csr_sb;
  int fe_pow = 0;
  Beat fe;
  int tr_fine = 0;
  bool tr_sat = false;
  Beat tr;
  int mimo[4][64];
  Beat mimo_sb;
  int cpr[4][64];
  Beat cpr_sb;
  int slips = 0;
  int fmt = 1;
  Settings csr;
};

struct Output {
  int llr_scale, llr_scale_cmt, los, sing_req, snr_x, snr_y;
  uint32_t err_x, err_y, sig_x, sig_y;
  int tr_act, blk_slips, snr_seq, eq_lock, car_lock, tim_lock, sing_hold, snr_stb;
};

// Lock hysteresis of the chapter
struct Lock {
  int lock = 0;
  int run = 0;
  void clear() { lock = 0, run = 0; }
  void eval(bool good, int lock_n, int unlock_n) {
    const bool toward = lock ? !good : good;
    const int need = std::max(1, lock ? unlock_n : lock_n);
    if (!toward) {
      run = 0;
    } else if (run + 1 >= need) {
      lock = !lock;
      run = 0;
    } else {
      run++;
    }
  }
};

// Block counter of the chapter
struct Block {
  int count = 0;
  int shift = 6;
  // returns true for the last beat, sets first
  bool step(bool take, bool restart, bool discard, int blk, bool &first) {
    first = take && (restart || count == 0);
    const int sh = first ? std::max(blk, 6) : shift;
    const int next = first ? 1 : count + 1;
    const bool last = take && !discard && next == (1 << sh);
    if (discard) {
      count = 0;
    } else if (take) {
      count = last ? 0 : next;
      if (first) shift = sh;
    }
    cur_shift = sh;
    return last;
  }
  int cur_shift = 6;
};

static int clz32(uint32_t v) {
  int n = 0;
  while (!(v & 0x80000000u)) v <<= 1, n++;
  return n;
}

static uint32_t sat32(uint64_t v) { return v > 0xFFFFFFFFull ? 0xFFFFFFFFu : uint32_t(v); }

static int snr_of(uint32_t pe, uint32_t ps) {
  if (pe == 0) return 65535;
  const int n = clz32(pe);
  const uint64_t en = uint64_t(pe) << n;
  uint64_t r = (uint64_t(1) << 47) / en;
  if (r > 65535) r = 65535;
  const uint64_t p = uint64_t(ps) * r;
  const uint64_t v = (p + (uint64_t(1) << (40 - n))) >> (41 - n);
  return int(std::min<uint64_t>(v, 65535));
}

static int bitlength(uint64_t v) {
  int n = 0;
  while (v) v >>= 1, n++;
  return n;
}

class Model {
 public:
  void reset() { *this = Model(); }
  long early_restarts_ = 0;

  Output out() const {
    Output o;
    o.llr_scale = scale_;
    o.llr_scale_cmt = scale_cmt_;
    o.los = los_;
    o.sing_req = sing_req_;
    o.snr_x = snr_[0];
    o.snr_y = snr_[1];
    o.err_x = pe_[0];
    o.err_y = pe_[1];
    o.sig_x = ps_[0];
    o.sig_y = ps_[1];
    o.tr_act = tr_act_;
    o.blk_slips = blk_slips_;
    o.snr_seq = seq_;
    o.eq_lock = eq_.lock;
    o.car_lock = car_.lock;
    o.tim_lock = tim_.lock;
    o.sing_hold = hold_ > 0;
    o.snr_stb = stb_;
    return o;
  }

  // advance by the edge that ends cycle t, with the inputs of cycle t
  void edge(const Input &in) {
    const long t = cycle_;
    const Settings act = act_;

    // take the settings and the format as the commit marker passes
    int lane_fmt[64];
    for (int j = 0; j < L; j++)
      lane_fmt[j] = (in.cpr_sb.cmt && j >= in.cpr_sb.off) ? in.fmt : fmt_;
    if (in.cpr_sb.cmt) fmt_ = in.fmt;
    if (in.cpr_sb.vld && in.cpr_sb.cmt) act_ = in.csr;

    // LLR scale of the SNR shown now, at the gain of the next cycle and at the committed gain,
    // which zr_mon_snr registers
    const int gain_cmt = gain_cmt_;
    gain_cmt_ = in.csr.llr_gain;
    estimated_ = estimated_ || stb_;
    if (estimated_) {
      const int gain_next = (in.cpr_sb.vld && in.cpr_sb.cmt) ? gain_cmt : act.llr_gain;
      scale_ = scale_of(gain_next);
      scale_cmt_ = scale_of(gain_cmt);
    }

    // restarts on the input sideband, bit k from k cycles ago
    early_ = early_ << 1 |
             uint32_t(in.csr_sb.vld && (in.csr_sb.reacq || (in.csr_sb.cmt && in.csr_sb.pre)));

    // scheduled outputs
    stb_ = 0;
    sing_req_ = 0;
    auto due = snr_due_.find(t);
    if (due != snr_due_.end()) {
      snr_[0] = due->second.snr[0];
      snr_[1] = due->second.snr[1];
      seq_ = (seq_ + 1) & 0xFFFF;
      stb_ = 1;
      snr_due_.erase(due);
    }

    // loss of signal
    if (!act.los_en) {
      los_ = 0, los_run_ = 0;
    } else if (in.fe.vld) {
      const bool low = in.fe_pow < act.los_lo * L;
      const bool high = in.fe_pow > act.los_hi * L;
      const bool toward = los_ ? high : low;
      const int need = std::max(1, los_ ? act.los_off : act.los_on);
      if (!toward) {
        los_run_ = 0;
      } else if (los_run_ + 1 >= need) {
        los_ = !los_, los_run_ = 0;
      } else {
        los_run_++;
      }
    }

    cpr_edge(in, lane_fmt, act, t);
    tim_edge(in, act, t);
    sing_edge(in, act, t);
    cycle_++;
  }

 private:
  struct CprSum {
    bool vld = false, restart = false;
    uint64_t e[2] = {0, 0}, d[2] = {0, 0};
    int slips = 0;
  };
  struct SnrDue {
    int snr[2];
  };
  struct MimoSum {
    bool vld = false, restart = false;
    int64_t cr = 0, ci = 0, px = 0, py = 0;
  };
  struct SingEval {
    int64_t cr, ci, px, py;
    int en, thr;
  };

  int scale_of(int gain) const {
    const long v = (long(gain) * (snr_[0] + snr_[1]) + (1 << 14)) >> 15;
    return int(std::min<long>(v, 255));
  }

  static int decide(int v, int fmt) {
    if (!fmt) return v < 0 ? -288 : 288;
    if (v >= 256) return 384;
    if (v >= 0) return 128;
    if (v > -256) return -128;
    return -384;
  }

  void cpr_edge(const Input &in, const int *lane_fmt, const Settings &act, long t) {
    CprSum s;
    s.vld = in.cpr_sb.vld;
    s.restart = in.cpr_sb.vld && in.cpr_sb.reacq;
    s.slips = in.cpr_sb.vld ? in.slips : 0;
    for (int p = 0; p < 2; p++) {
      for (int j = 0; j < L; j++) {
        const int vi = in.cpr[2 * p][j], vq = in.cpr[2 * p + 1][j];
        const int di = decide(vi, lane_fmt[j]), dq = decide(vq, lane_fmt[j]);
        s.e[p] += uint64_t((vi - di) * (vi - di)) + uint64_t((vq - dq) * (vq - dq));
        s.d[p] += uint64_t(di * di) + uint64_t(dq * dq);
      }
    }
    cpr_hist_[t] = s;
    cpr_hist_.erase(t - 2 * kTreeStage);

    // results of the previous edges
    if (cpr_done_ == t) {
      for (int p = 0; p < 2; p++) {
        pe_[p] = sat32(cpr_tot_e_[p] >> cpr_shift_);
        ps_[p] = sat32(cpr_tot_d_[p] >> cpr_shift_);
      }
      blk_slips_ = std::min(cpr_tot_slips_, 65535);
      SnrDue d;
      d.snr[0] = snr_of(pe_[0], ps_[0]);
      d.snr[1] = snr_of(pe_[1], ps_[1]);
      snr_due_[t + 14] = d;
      cpr_eval_ = t + 1;
    }

    // block stage
    CprSum b;
    auto it = cpr_hist_.find(t - kTreeStage);
    if (it != cpr_hist_.end()) b = it->second;
    if (b.restart) {
      eq_.clear();
      car_.clear();
      cpr_eval_ = -1;
    }
    if (cpr_eval_ == t) {
      bool eq_good = true;
      for (int p = 0; p < 2; p++)
        eq_good = eq_good && (uint64_t(pe_[p]) << 8) < uint64_t(ps_[p]) * cpr_eval_eq_thr_;
      eq_.eval(eq_good, act.lock_n, act.unlock_n);
      car_.eval(cpr_eval_slips_ <= cpr_eval_slip_max_, act.lock_n, act.unlock_n);
      cpr_eval_ = -1;
    }
    if (cpr_done_ == t) {
      cpr_eval_eq_thr_ = cpr_eq_thr_;
      cpr_eval_slip_max_ = cpr_slip_max_;
      cpr_eval_slips_ = cpr_tot_slips_;
      if (b.restart) cpr_eval_ = -1;
    }
    bool first;
    const bool last = cpr_block_.step(b.vld, b.restart, false, act.blk, first);
    if (b.vld) {
      for (int p = 0; p < 2; p++) {
        cpr_acc_e_[p] = (first ? 0 : cpr_acc_e_[p]) + b.e[p];
        cpr_acc_d_[p] = (first ? 0 : cpr_acc_d_[p]) + b.d[p];
      }
      cpr_acc_slips_ = (first ? 0 : cpr_acc_slips_) + b.slips;
      if (first) {
        cpr_blk_eq_thr_ = act.eq_thr;
        cpr_blk_slip_max_ = act.slip_max;
      }
    }
    if (last) {
      for (int p = 0; p < 2; p++) cpr_tot_e_[p] = cpr_acc_e_[p], cpr_tot_d_[p] = cpr_acc_d_[p];
      cpr_tot_slips_ = cpr_acc_slips_;
      cpr_shift_ = cpr_block_.cur_shift;
      cpr_eq_thr_ = cpr_blk_eq_thr_;
      cpr_slip_max_ = cpr_blk_slip_max_;
      cpr_done_ = t + 1;
    }
  }

  void tim_edge(const Input &in, const Settings &act, long t) {
    // block stage for the term of the previous cycle
    if (tim_done_ == t) {
      const uint64_t mean = tim_tot_ >> tim_shift_;
      tr_act_ = int(std::min<uint64_t>(mean, 65535));
      if (tim_stage_.restart) {
        tim_.clear();
      } else {
        tim_.eval(tr_act_ <= tim_thr_ && !tim_sat_tot_, act.lock_n, act.unlock_n);
      }
    } else if (tim_stage_.restart) {
      tim_.clear();
    }
    bool first;
    const bool last =
        tim_block_.step(tim_stage_.vld, tim_stage_.restart, false, act.blk, first);
    if (tim_stage_.vld) {
      tim_acc_ = (first ? 0 : tim_acc_) + tim_term_;
      tim_sat_ = (first ? false : tim_sat_) || tim_stage_sat_;
      if (first) tim_blk_thr_ = act.tr_thr;
    }
    if (last) {
      tim_tot_ = tim_acc_;
      tim_sat_tot_ = tim_sat_;
      tim_shift_ = tim_block_.cur_shift;
      tim_thr_ = tim_blk_thr_;
      tim_done_ = t + 1;
    }

    // term of this cycle's beat
    tim_stage_.vld = in.tr.vld;
    tim_stage_.restart = in.tr.vld && in.tr.reacq;
    tim_stage_sat_ = in.tr.vld && in.tr_sat;
    tim_term_ = 0;
    if (in.tr.vld) {
      const int mu = tbutil::sext(uint64_t(in.tr_fine), 16);
      if (!tim_stage_.restart && tim_hist_ == 2) tim_term_ = std::abs(mu - 2 * mu1_ + mu2_);
      mu2_ = tim_stage_.restart ? mu : mu1_;
      mu1_ = mu;
      tim_hist_ = tim_stage_.restart ? 1 : std::min(tim_hist_ + 1, 2);
    }
  }

  void sing_edge(const Input &in, const Settings &act, long t) {
    MimoSum s;
    s.vld = in.mimo_sb.vld;
    s.restart = in.mimo_sb.vld && (in.mimo_sb.reacq || (in.mimo_sb.cmt && in.mimo_sb.pre));
    for (int j = 0; j < L; j++) {
      const int64_t xi = in.mimo[0][j], xq = in.mimo[1][j], yi = in.mimo[2][j],
                    yq = in.mimo[3][j];
      s.cr += xi * yi + xq * yq;
      s.ci += xq * yi - xi * yq;
      s.px += xi * xi + xq * xq;
      s.py += yi * yi + yq * yq;
    }
    mimo_hist_[t] = s;
    mimo_hist_.erase(t - 2 * kTreeStage);

    MimoSum b;
    auto it = mimo_hist_.find(t - kTreeStage);
    if (it != mimo_hist_.end()) b = it->second;

    // a restart on csr_sb acts here kEarly cycles later, one cycle before zr_upd writes it
    if ((early_ >> kEarly) & 1) {
      early_restarts_ += !b.restart;
      b.restart = true;
    }

    // a restart drops every evaluation in flight
    if (b.restart) sing_evals_.clear();
    bool declare = false;
    auto ev = sing_evals_.find(t);
    if (ev != sing_evals_.end()) {
      const SingEval &e = ev->second;
      const int sh = std::max(0, bitlength(uint64_t(e.px | e.py)) - 16);
      const int64_t cr = e.cr >> sh, ci = e.ci >> sh, px = e.px >> sh, py = e.py >> sh;
      const bool singular = 256 * (cr * cr + ci * ci) > int64_t(e.thr) * px * py;
      declare = singular && e.en;
      sing_evals_.erase(ev);
    }
    sing_req_ = declare;
    const bool discard = b.restart || declare;
    const bool take = b.vld && hold_ == 0 && !discard;
    if (discard) {
      hold_ = act.sing_hold;
    } else if (b.vld && hold_ > 0) {
      hold_--;
    }
    bool first;
    const bool last = sing_block_.step(take, false, discard, act.blk, first);
    if (take) {
      sing_acc_[0] = (first ? 0 : sing_acc_[0]) + b.cr;
      sing_acc_[1] = (first ? 0 : sing_acc_[1]) + b.ci;
      sing_acc_[2] = (first ? 0 : sing_acc_[2]) + b.px;
      sing_acc_[3] = (first ? 0 : sing_acc_[3]) + b.py;
      if (first) sing_blk_en_ = act.sing_en, sing_blk_thr_ = act.sing_thr;
    }
    if (last) {
      SingEval e{sing_acc_[0], sing_acc_[1], sing_acc_[2], sing_acc_[3], sing_blk_en_,
                 sing_blk_thr_};
      sing_evals_[t + 4] = e;
    }
  }

  long cycle_ = 0;
  Settings act_;
  int fmt_ = ZR_RST_FMT;
  uint32_t early_ = 0;
  bool estimated_ = false;
  int gain_cmt_ = ZR_RST_MON_LLR_GAIN;

  // outputs
  int scale_ = ZR_RST_LLR_SCALE, scale_cmt_ = ZR_RST_LLR_SCALE, los_ = 0, sing_req_ = 0, snr_[2] = {0, 0};
  uint32_t pe_[2] = {0, 0}, ps_[2] = {0, 0};
  int tr_act_ = 0, blk_slips_ = 0, seq_ = 0, stb_ = 0;
  Lock eq_, car_, tim_;
  int hold_ = ZR_RST_MON_SING_HOLD;

  int los_run_ = 0;

  // SNR stream
  std::map<long, CprSum> cpr_hist_;
  Block cpr_block_;
  uint64_t cpr_acc_e_[2] = {0, 0}, cpr_acc_d_[2] = {0, 0};
  int cpr_acc_slips_ = 0;
  int cpr_blk_eq_thr_ = ZR_RST_MON_EQ_THR, cpr_blk_slip_max_ = ZR_RST_MON_SLIP_MAX;
  uint64_t cpr_tot_e_[2] = {0, 0}, cpr_tot_d_[2] = {0, 0};
  int cpr_tot_slips_ = 0, cpr_shift_ = 0, cpr_eq_thr_ = 0, cpr_slip_max_ = 0;
  long cpr_done_ = -1, cpr_eval_ = -1;
  int cpr_eval_eq_thr_ = 0, cpr_eval_slip_max_ = 0, cpr_eval_slips_ = 0;
  std::map<long, SnrDue> snr_due_;

  // timing stream
  struct TimStage {
    bool vld = false, restart = false;
  } tim_stage_;
  bool tim_stage_sat_ = false;
  int tim_term_ = 0, mu1_ = 0, mu2_ = 0, tim_hist_ = 0;
  Block tim_block_;
  uint64_t tim_acc_ = 0, tim_tot_ = 0;
  bool tim_sat_ = false, tim_sat_tot_ = false;
  int tim_blk_thr_ = ZR_RST_MON_TR_THR, tim_thr_ = 0, tim_shift_ = 0;
  long tim_done_ = -1;

  // singularity stream
  std::map<long, MimoSum> mimo_hist_;
  Block sing_block_;
  int64_t sing_acc_[4] = {0, 0, 0, 0};
  int sing_blk_en_ = ZR_RST_MON_SING_EN, sing_blk_thr_ = ZR_RST_MON_SING_THR;
  std::map<long, SingEval> sing_evals_;
};

// stimulus
class Stimulus {
 public:
  explicit Stimulus(unsigned seed) : rng_(seed) {}

  int uni(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(double p) { return std::bernoulli_distribution(p)(rng_); }
  double gauss() { return std::normal_distribution<double>(0.0, 1.0)(rng_); }

  int clamp12(double v) { return std::max(-2048, std::min(2047, int(std::lround(v)))); }

  int level(int fmt) {
    if (!fmt) return chance(0.5) ? 288 : -288;
    static const int lv[4] = {-384, -128, 128, 384};
    return lv[uni(0, 3)];
  }

  Beat beat(double gap, double reacq) {
    Beat b;
    b.vld = !chance(gap);
    b.reacq = b.vld && (chance(reacq) || reacq_run_ > 0);
    return b;
  }

  // fixed settings, correlated outputs and no restarts but those on csr_sb
  bool directed = false;

  void next(Input &in, long t) {
    // change the regime now and then
    if (directed) {
      noise_ = 20.0;
      correlated_ = true;
      power_mode_ = 0;
      reacq_run_ = 0;
      in.csr = Settings();
      in.csr.blk = 6;
      in.csr.sing_hold = 40;
    } else {
      if (t % 3000 == 0) {
        noise_ = 5.0 + uni(0, 120);
        correlated_ = chance(0.5);
        power_mode_ = uni(0, 3);
      }
      if (reacq_run_ > 0) reacq_run_--;
      if (chance(0.0005)) reacq_run_ = uni(1, 80);
      if (t % 700 == 0) randomize(in.csr);
    }

    // input sideband with restarts of both kinds, which reach only the request
    in.csr_sb = Beat();
    in.csr_sb.vld = directed || !chance(0.05);
    if (!directed && in.csr_sb.vld && chance(0.004)) {
      in.csr_sb.reacq = chance(0.5);
      in.csr_sb.cmt = !in.csr_sb.reacq;
      in.csr_sb.pre = in.csr_sb.cmt && chance(0.7);
      in.csr_sb.off = in.csr_sb.cmt ? uni(0, L - 1) : 0;
    }

    // symbols after carrier recovery
    in.cpr_sb = beat(directed ? 0.0 : 0.08, directed ? 0.0 : 0.0005);
    if (!directed && cmt_wait_-- <= 0) {
      cmt_wait_ = uni(200, 2000);
      in.cpr_sb.cmt = in.cpr_sb.vld;
      in.cpr_sb.off = uni(0, L - 1);
      if (in.cpr_sb.cmt) in.cpr_sb.reacq = false;
      if (chance(0.5)) in.fmt = !in.fmt;
    } else {
      in.cpr_sb.cmt = false;
    }
    for (int p = 0; p < 2; p++) {
      for (int j = 0; j < L; j++) {
        in.cpr[2 * p][j] = clamp12(level(in.fmt) + noise_ * gauss());
        in.cpr[2 * p + 1][j] = clamp12(level(in.fmt) + noise_ * gauss());
      }
    }
    in.slips = chance(0.01) ? uni(1, 3) : 0;

    // equalizer outputs, the two polarizations alike or independent
    in.mimo_sb = beat(directed ? 0.02 : 0.08, directed ? 0.0 : 0.0005);
    in.mimo_sb.cmt = in.mimo_sb.vld && !in.mimo_sb.reacq && !directed && chance(0.0008);
    in.mimo_sb.pre = in.mimo_sb.cmt && chance(0.5);
    in.mimo_sb.off = in.mimo_sb.cmt ? uni(0, L - 1) : 0;
    for (int j = 0; j < L; j++) {
      const int xi = clamp12(level(1) + noise_ * gauss());
      const int xq = clamp12(level(1) + noise_ * gauss());
      in.mimo[0][j] = xi;
      in.mimo[1][j] = xq;
      if (correlated_) {
        in.mimo[2][j] = clamp12(0.7 * xi - 0.3 * xq + 20 * gauss());
        in.mimo[3][j] = clamp12(0.3 * xi + 0.7 * xq + 20 * gauss());
      } else {
        in.mimo[2][j] = clamp12(level(1) + noise_ * gauss());
        in.mimo[3][j] = clamp12(level(1) + noise_ * gauss());
      }
    }

    // fine phase with drift and jitter
    in.tr = beat(0.08, 0.0005);
    drift_ += chance(0.001) ? uni(-40, 40) : 0;
    mu_ += drift_ + int(std::lround(gauss() * (noise_ * 4)));
    if (mu_ > 16384 || mu_ < -16384) mu_ = uni(-16384, 16384);
    in.tr_fine = mu_ & 0xFFFF;
    in.tr_sat = chance(0.002);

    // beat power through both thresholds
    in.fe = beat(0.08, 0.0);
    const int lo = in.csr.los_lo * L, hi = in.csr.los_hi * L;
    switch (power_mode_) {
      case 0:
        in.fe_pow = uni(hi + 1, hi + 4000);
        break;
      case 1:
        in.fe_pow = uni(0, std::max(0, lo - 1));
        break;
      case 2:
        in.fe_pow = uni(std::max(0, lo - 50), hi + 50);
        break;
      default:
        in.fe_pow = ((t / 60) & 1) ? uni(0, lo + 10) : uni(hi - 10, hi + 500);
        break;
    }
    in.fe_pow = std::max(0, std::min(in.fe_pow, (1 << 24) - 1));
  }

 private:
  void randomize(Settings &s) {
    s.blk = uni(0, 8);
    s.los_en = !chance(0.1);
    s.sing_en = !chance(0.1);
    s.lock_n = uni(0, 4);
    s.unlock_n = uni(0, 4);
    s.los_lo = uni(20, 200);
    s.los_hi = s.los_lo + uni(0, 200);
    s.los_on = uni(0, 40);
    s.los_off = uni(0, 40);
    s.eq_thr = uni(0, 255);
    s.slip_max = uni(0, 3);
    s.tr_thr = uni(0, 3000);
    s.sing_thr = uni(150, 255);
    s.sing_hold = uni(0, 300);
    s.llr_gain = uni(0, 255);
  }

  std::mt19937 rng_;
  double noise_ = 30.0;
  bool correlated_ = false;
  int power_mode_ = 0;
  int reacq_run_ = 0;
  int cmt_wait_ = 300;
  int mu_ = 0;
  int drift_ = 3;
};

class Bench {
 public:
  Bench() : top_(new Vzr_mon) {}
  ~Bench() { top_->final(); }

  void drive(const Input &in) {
    top_->csr_sb = sb(in.csr_sb);
    top_->fe_pow = in.fe_pow;
    top_->fe_sb = sb(in.fe);
    top_->tr_fine = in.tr_fine;
    top_->tr_sat = in.tr_sat;
    top_->tr_sb = sb(in.tr);
    top_->mimo_sb = sb(in.mimo_sb);
    top_->cpr_sb = sb(in.cpr_sb);
    top_->cpr_slip_cnt = in.slips;
    top_->csr_fmt = in.fmt;
    for (int j = 0; j < L; j++) {
      put(top_->mimo_xi, 12 * j, 12, uint64_t(in.mimo[0][j]));
      put(top_->mimo_xq, 12 * j, 12, uint64_t(in.mimo[1][j]));
      put(top_->mimo_yi, 12 * j, 12, uint64_t(in.mimo[2][j]));
      put(top_->mimo_yq, 12 * j, 12, uint64_t(in.mimo[3][j]));
      put(top_->cpr_xi, 12 * j, 12, uint64_t(in.cpr[0][j]));
      put(top_->cpr_xq, 12 * j, 12, uint64_t(in.cpr[1][j]));
      put(top_->cpr_yi, 12 * j, 12, uint64_t(in.cpr[2][j]));
      put(top_->cpr_yq, 12 * j, 12, uint64_t(in.cpr[3][j]));
    }
    const Settings &s = in.csr;
    top_->csr_mon_blk = s.blk;
    top_->csr_mon_los_en = s.los_en;
    top_->csr_mon_sing_en = s.sing_en;
    top_->csr_mon_lock_n = s.lock_n;
    top_->csr_mon_unlock_n = s.unlock_n;
    top_->csr_mon_los_lo = s.los_lo;
    top_->csr_mon_los_hi = s.los_hi;
    top_->csr_mon_los_on = s.los_on;
    top_->csr_mon_los_off = s.los_off;
    top_->csr_mon_eq_thr = s.eq_thr;
    top_->csr_mon_slip_max = s.slip_max;
    top_->csr_mon_tr_thr = s.tr_thr;
    top_->csr_mon_sing_thr = s.sing_thr;
    top_->csr_mon_sing_hold = s.sing_hold;
    top_->csr_mon_llr_gain = s.llr_gain;
    top_->eval();
  }

  Output sample() {
    Output o;
    o.llr_scale = top_->mon_llr_scale;
    o.llr_scale_cmt = top_->mon_llr_scale_cmt;
    o.los = top_->mon_los;
    o.sing_req = top_->mon_sing_req;
    o.snr_x = top_->mon_snr_x;
    o.snr_y = top_->mon_snr_y;
    o.err_x = top_->mon_err_pow_x;
    o.err_y = top_->mon_err_pow_y;
    o.sig_x = top_->mon_sig_pow_x;
    o.sig_y = top_->mon_sig_pow_y;
    o.tr_act = top_->mon_tr_act;
    o.blk_slips = top_->mon_blk_slips;
    o.snr_seq = top_->mon_snr_seq;
    o.eq_lock = top_->mon_eq_lock;
    o.car_lock = top_->mon_car_lock;
    o.tim_lock = top_->mon_tim_lock;
    o.sing_hold = top_->mon_sing_hold;
    o.snr_stb = top_->mon_snr_stb;
    return o;
  }

  void clock() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
  }

  void reset(bool on) {
    top_->rst_n = on ? 0 : 1;
    top_->eval();
  }

 private:
  static uint32_t sb(const Beat &b) {
    uint32_t v = 0;
    v |= uint32_t(b.vld) << ZR_SB_VLD;
    v |= uint32_t(b.cmt) << ZR_SB_CMT;
    v |= uint32_t(b.off) << ZR_SB_OFF_LSB;
    v |= uint32_t(b.reacq) << ZR_SB_REACQ;
    v |= uint32_t(b.pre) << ZR_SB_PRE;
    return v;
  }
  std::unique_ptr<Vzr_mon> top_;
};

#define CHECK_FIELD(name)                                                                  \
  if (got.name != want.name) {                                                             \
    if (errors < 20)                                                                       \
      std::printf("mon: cycle %ld %s is %lld, expected %lld\n", t, #name,                  \
                  (long long)got.name, (long long)want.name);                              \
    errors++;                                                                              \
  }

// One cycle of the bench and the reference, compared before the edge
struct Run {
  Bench bench;
  Model model;
  long errors = 0;
  long stbs = 0, declares = 0, los_edges = 0, locks = 0, gain_commits = 0, early = 0;
  int last_los = 0, last_lock = 0;

  void reset() {
    early += model.early_restarts_;
    bench.reset(true);
    for (int i = 0; i < 3; i++) bench.clock();
    bench.reset(false);
    model.reset();
  }

  Output step(const Input &in, long t) {
    bench.drive(in);
    const Output got = bench.sample();
    const Output want = model.out();
    CHECK_FIELD(llr_scale);
    CHECK_FIELD(llr_scale_cmt);
    CHECK_FIELD(los);
    CHECK_FIELD(sing_req);
    CHECK_FIELD(snr_x);
    CHECK_FIELD(snr_y);
    CHECK_FIELD(err_x);
    CHECK_FIELD(err_y);
    CHECK_FIELD(sig_x);
    CHECK_FIELD(sig_y);
    CHECK_FIELD(tr_act);
    CHECK_FIELD(blk_slips);
    CHECK_FIELD(snr_seq);
    CHECK_FIELD(eq_lock);
    CHECK_FIELD(car_lock);
    CHECK_FIELD(tim_lock);
    CHECK_FIELD(sing_hold);
    CHECK_FIELD(snr_stb);
    stbs += want.snr_stb;
    declares += want.sing_req;
    los_edges += (want.los && !last_los);
    last_los = want.los;
    const int lock = want.eq_lock | (want.car_lock << 1) | (want.tim_lock << 2);
    locks += (lock != last_lock);
    last_lock = lock;
    gain_commits += in.cpr_sb.vld && in.cpr_sb.cmt && want.llr_scale != want.llr_scale_cmt;
    model.edge(in);
    bench.clock();
    return want;
  }
};

// Place a restart on csr_sb at each offset k from a request in cycle r (the
// restart in cycle r - k, its beat on mimo_* kCsrToMimo cycles later as at
// the top level), with the request found by running a copy of the reference
// ahead. Offsets above kEarly must drop the request.
static long directed_early(Run &run, long &t) {
  Stimulus stim(0xea71 + L);
  stim.directed = true;
  Input in;
  long wrong = 0;
  run.reset();

  // commit the directed settings, then wait out the hold-off of reset
  stim.next(in, t);
  in.cpr_sb.cmt = in.cpr_sb.vld = true;
  run.step(in, t++);
  for (int k = 30; k >= -2; k--) {
    long request = -1;
    {
      Model ahead = run.model;
      Stimulus ahead_stim = stim;
      Input ahead_in = in;
      for (long u = t; u < t + 10000 && request < 0; u++) {
        ahead_stim.next(ahead_in, u);
        ahead.edge(ahead_in);
        if (ahead.out().sing_req && u + 1 - k > t + 1 && u + 1 - 30 > t) request = u + 1;
      }
    }
    if (request < 0) {
      std::printf("mon: no request found ahead of cycle %ld\n", t);
      return wrong + 1;
    }
    int seen = 0;
    Beat event;
    event.vld = true;
    event.reacq = k & 1;
    event.cmt = event.pre = !event.reacq;
    event.off = event.cmt ? (k + 3) % L : 0;
    const long csr_cycle = request - k, mimo_cycle = csr_cycle + kCsrToMimo;
    for (; t <= std::max(request, mimo_cycle) + 40; t++) {
      stim.next(in, t);
      if (t == csr_cycle) in.csr_sb = event;
      if (t == mimo_cycle) in.mimo_sb = event;
      const Output want = run.step(in, t);
      if (t == request) seen = want.sing_req;
    }
    const bool expect_drop = k > kEarly;
    std::printf("mon: %s on csr_sb %d cycles %s the request in cycle %ld: %s\n",
                (k & 1) ? "reacquisition" : "preload commit", std::abs(k),
                k >= 0 ? "before" : "after", request, seen ? "requested" : "dropped");
    if (seen == expect_drop) {
      std::printf("mon: offset %d should have %s the request\n", k,
                  expect_drop ? "dropped" : "kept");
      wrong++;
    }
  }
  return wrong;
}

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Run run;
  Stimulus stim(0x5eed + L);
  Input in;
  long t = 0;

  std::printf("mon: %d lanes, %d cycles, reset in the middle\n", L, kCycles);
  run.reset();
  for (t = 0; t < kCycles; t++) {
    // reset alone in mid-traffic
    if (t == kCycles / 2) {
      std::printf("mon: reset at cycle %ld\n", t);
      run.reset();
    }
    stim.next(in, t);
    run.step(in, t);
    if (t % 10000 == 0) std::printf("mon: cycle %ld, %ld errors so far\n", t, run.errors);
  }
  run.early += run.model.early_restarts_;
  run.model.early_restarts_ = 0;
  const long random_early = run.early;

  std::printf("mon: restarts on csr_sb around requests\n");
  const long misplaced = directed_early(run, t);
  std::printf("mon: %ld SNR estimates, %ld singularities, %ld early restarts in the random phase, "
              "%ld loss-of-signal events, %ld lock changes, %ld gain commits\n",
              run.stbs, run.declares, random_early, run.los_edges, run.locks,
              run.gain_commits);
  long errors = run.errors + misplaced;
  // the run must reach every kind of event
  if (run.stbs < 50 || run.declares < 3 || run.los_edges < 3 || run.locks < 10 ||
      run.gain_commits < 10 || random_early < 10) {
    std::printf("mon: the stimulus missed a kind of event\n");
    errors++;
  }
  std::printf("mon: %ld errors\n", errors);
  std::printf(errors ? "TEST FAIL mon\n" : "TEST PASS mon\n");
  return errors != 0;
}
