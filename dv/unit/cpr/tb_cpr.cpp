// zr_cpr unit testbench

#include <algorithm>
#include <cstdio>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vzr_cpr.h"
#include "Vzr_cpr___024root.h"
#include "back_ref.h"
#include "cpr_ref.h"
#include "tb_util.h"
#include "verilated.h"

using backref::Beat;
using backref::CprOut;
using backref::CprRef;
using tbutil::get;
using tbutil::put;
using tbutil::sext;

static const uint64_t kWatchdog = 200000;

struct Settings {
  int fmt = ZR_RST_FMT, en = ZR_RST_CPR_EN, thr = ZR_RST_SLIP_THR;
};

// what a test remembers about each valid output beat
struct Seen {
  std::vector<std::complex<double>> tx;
  int out[2][2][64];
  int in[2][2][64];
  int slip_cnt;
  uint64_t slip_idx;
};

class Bench {
 public:
  explicit Bench(int lanes) : lanes_(lanes), ref_(lanes), top_(new Vzr_cpr) {}
  ~Bench() { top_->final(); }

  // hold rst_n low over the given number of rising edges
  void reset(int edges = 4) {
    top_->rst_n = 0;
    for (int i = 0; i < edges; i++) clock();
    top_->rst_n = 1;
    ref_.reset();
    pending_.clear();
    seen.clear();
  }

  void beat(const Beat &in, const Settings &csr, const std::vector<std::complex<double>> &tx) {
    for (int j = 0; j < lanes_; j++) {
      put(top_->foe_xi, 12 * j, 12, uint64_t(in.z[0][0][j]));
      put(top_->foe_xq, 12 * j, 12, uint64_t(in.z[0][1][j]));
      put(top_->foe_yi, 12 * j, 12, uint64_t(in.z[1][0][j]));
      put(top_->foe_yq, 12 * j, 12, uint64_t(in.z[1][1][j]));
    }
    top_->foe_sb = backref::pack(in.sb);
    top_->csr_fmt = csr.fmt;
    top_->csr_cpr_en = csr.en;
    top_->csr_slip_thr = csr.thr;
    if (in.sb.vld) pending_.push_back({tx, in});
    const CprOut expect = ref_.step(in, csr.fmt, csr.en, csr.thr);
    clock();
    compare(expect);
  }

  int errors() const { return errors_; }
  bool slip_quiet() const { return top_->cpr_slip_cnt == 0 && top_->cpr_slip_idx == 0; }
  int steps(int p) const { return ref_.steps(p); }
  std::vector<Seen> seen;

  // start the symbol count of both at base, which must be below 2^32
  void set_base(uint32_t base) {
    top_->rootp->zr_cpr__DOT__base_lo_q = base;
    ref_.set_base(base);
  }

 private:
  void clock() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    if (++cycle_ > kWatchdog) {
      std::printf("cpr: watchdog expired after %llu cycles\nTEST FAIL\n", (unsigned long long)cycle_);
      std::exit(1);
    }
  }

  void compare(const CprOut &expect) {
    const uint32_t sb = backref::pack(expect.beat.sb);
    if (top_->cpr_sb != sb) mismatch("sideband", 0, top_->cpr_sb, sb);
    if (int(top_->cpr_slip_cnt) != expect.slip_cnt) mismatch("slip_cnt", 0, top_->cpr_slip_cnt, expect.slip_cnt);
    if (top_->cpr_slip_idx != ref_.slip_idx())
      mismatch("slip_idx", 0, long(top_->cpr_slip_idx), long(ref_.slip_idx()));
    if (!expect.beat.sb.vld) return;
    Seen s;
    s.tx = pending_.front().first;
    const Beat in = pending_.front().second;
    pending_.pop_front();
    s.slip_cnt = top_->cpr_slip_cnt;
    s.slip_idx = top_->cpr_slip_idx;
    for (int j = 0; j < lanes_; j++) {
      const int got[4] = {sext(get(top_->cpr_xi, 12 * j, 12), 12), sext(get(top_->cpr_xq, 12 * j, 12), 12),
                          sext(get(top_->cpr_yi, 12 * j, 12), 12), sext(get(top_->cpr_yq, 12 * j, 12), 12)};
      for (int part = 0; part < 4; part++) {
        const int want = expect.beat.z[part / 2][part % 2][j];
        if (got[part] != want) mismatch("data", j, got[part], want);
        s.out[part / 2][part % 2][j] = got[part];
        s.in[part / 2][part % 2][j] = in.z[part / 2][part % 2][j];
      }
    }
    seen.push_back(s);
  }

  void mismatch(const char *what, int lane, long got, long want) {
    if (errors_ < 10)
      std::printf("cpr: cycle %llu %s lane %d is %ld, reference %ld\n", (unsigned long long)cycle_, what, lane,
                  got, want);
    errors_++;
  }

  int lanes_;
  CprRef ref_;
  std::unique_ptr<Vzr_cpr> top_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  std::deque<std::pair<std::vector<std::complex<double>>, Beat>> pending_;
};

// clean symbols of both polarizations at a phase that may move per symbol
struct Stream {
  tbutil::Source src;
  double ramp = 0.0;
  explicit Stream(uint32_t seed) : src(seed) {}
  Beat next(int lanes, bool vld, std::vector<std::complex<double>> &tx) {
    Beat beat(lanes);
    beat.sb.vld = vld;
    tx.assign(lanes, 0.0);
    const double start = src.phase;
    for (int p = 0; p < 2; p++) {
      src.phase = start;
      for (int j = 0; j < lanes; j++) {
        std::complex<double> sym;
        src.next(sym, beat.z[p][0][j], beat.z[p][1][j]);
        src.phase += ramp;
        if (p == 0) tx[j] = sym;
      }
    }
    if (!vld) src.phase = start;
    return beat;
  }
};

static int failures = 0;

static void verdict(const std::string &name, bool ok, const std::string &detail) {
  std::printf("cpr: %-34s %s  %s\n", name.c_str(), ok ? "pass" : "FAIL", detail.c_str());
  if (!ok) failures++;
}

// largest distance, in LSB, between the X output and the sent symbol turned by k quarter turns
static int worst_error(const Seen &s, int lanes, int quarter) {
  int worst = 0;
  const std::complex<double> turn = std::pow(std::complex<double>(0, 1), quarter);
  for (int j = 0; j < lanes; j++) {
    const std::complex<double> want = s.tx[j] * turn * 512.0;
    worst = std::max(worst, int(std::fabs(s.out[0][0][j] - want.real()) + 0.5));
    worst = std::max(worst, int(std::fabs(s.out[0][1][j] - want.imag()) + 0.5));
  }
  return worst;
}

// every test phase, from a fresh acquisition each
static void test_phases(int lanes, int fmt) {
  Bench bench(lanes);
  Stream stream(300 + fmt);
  stream.src.fmt = fmt;
  bench.reset();
  Settings csr;
  csr.fmt = fmt;
  csr.en = 1;
  std::vector<std::complex<double>> tx;
  Beat first = stream.next(lanes, false, tx);
  first.sb.cmt = 1;
  bench.beat(first, csr, tx);
  int bad_phases = 0, worst = 0;
  for (int t = 0; t < 32; t++) {
    stream.src.phase = t / 128.0;
    for (int b = 0; b < 2; b++) bench.beat(stream.next(lanes, false, tx), csr, tx);
    const size_t mark = bench.seen.size() + 2;
    for (int b = 0; b < 8; b++) {
      Beat beat = stream.next(lanes, true, tx);
      stream.src.phase = t / 128.0;
      beat.sb.reacq = b == 2;
      bench.beat(beat, csr, tx);
    }
    for (int b = 0; b < 24; b++) bench.beat(stream.next(lanes, false, tx), csr, tx);
    int phase_worst = 0;
    // the last beat of a segment has no successor in its window, so it is not scored
    for (size_t i = mark; i + 1 < bench.seen.size(); i++)
      phase_worst = std::max(phase_worst, worst_error(bench.seen[i], lanes, 0));
    worst = std::max(worst, phase_worst);
    if (phase_worst > 2) {
      bad_phases++;
      std::printf("cpr: test phase %d gives an error of %d LSB\n", t, phase_worst);
    }
  }
  verdict(std::string("test phases 0 to 31, ") + (fmt ? "16QAM" : "QPSK"), bad_phases == 0,
          std::to_string(bad_phases) + " phases wrong, worst error " + std::to_string(worst) + " LSB");
  verdict("reference match", bench.errors() == 0, std::to_string(bench.errors()) + " mismatches");
}

// a slow phase ramp across the quarter-turn boundary of the search
static void test_unwrap(int lanes) {
  Bench bench(lanes);
  Stream stream(400);
  stream.src.fmt = 0;
  stream.src.phase = 0.22;
  stream.ramp = 0.06 / (120.0 * lanes);
  bench.reset();
  Settings csr;
  csr.fmt = 0;
  std::vector<std::complex<double>> tx;
  Beat first = stream.next(lanes, false, tx);
  first.sb.cmt = 1;
  bench.beat(first, csr, tx);
  for (int b = 0; b < 130; b++) {
    Beat beat = stream.next(lanes, b >= 2 && b < 122, tx);
    beat.sb.reacq = b == 4;
    bench.beat(beat, csr, tx);
  }
  int slips = 0, worst = 0;
  for (size_t i = 2; i < bench.seen.size(); i++) {
    slips += bench.seen[i].slip_cnt;
    worst = std::max(worst, worst_error(bench.seen[i], lanes, 0));
  }
  char detail[160];
  std::snprintf(detail, sizeof detail, "ramp 0.22 to 0.28 turn, %d slips, worst error %d LSB",
                slips, worst);
  verdict("unwrap across a quarter turn", slips == 0 && worst <= 24, detail);
  verdict("reference match", bench.errors() == 0, std::to_string(bench.errors()) + " mismatches");
}

// clean QPSK, then 16QAM from symbol fmt_at, with a quarter turn ramp over kRampLen symbols from ramp_at
struct SlipRun {
  int slips = 0;
  int first_slip_beat = -1;
  uint64_t first_slip_idx = 0;
  int worst = 0;
  int errors = 0;
};

// The ramp must be longer than the window, or the search takes the short way round.
// A ramp that the search can follow leaves the slow reference by only about
// 17/128 turn, so the slip runs lower the threshold from 40 to 34.
static const int kWindow = 4 * (2 * backref::CprRef::kWinHalf + 1);
static const int kRampLen = kWindow + 12;
static const int kRampThr = 34;

// A departure of 0.19 turn at the rate of the slip ramp, which the search
// follows and which leaves the slow reference on the way out and back
static const double kReturnPeak = 0.19;
static const int kReturnRamp = kRampLen;
static const int kReturnStay = 32;
static const int kReturnAgain = 200;

static SlipRun run_slip(int lanes, int ramp_at, int fmt_at, int thr_at = -1, int thr_new = 0) {
  Bench bench(lanes);
  tbutil::Source src(800);
  bench.reset();
  Settings csr;
  csr.fmt = 0;
  csr.thr = kRampThr;
  std::vector<std::complex<double>> tx;
  Beat first(lanes);
  first.sb.cmt = 1;
  first.sb.scmt = 1;
  bench.beat(first, csr, tx);
  const int beats = 80 + 2 * kRampLen / lanes, ramp_len = kRampLen;
  double phase = 5.0 / 128.0;
  for (int b = 0; b < beats + 24; b++) {
    Beat beat(lanes);
    beat.sb.vld = b < beats;
    tx.assign(lanes, 0.0);
    for (int j = 0; j < lanes; j++) {
      const int k = b * lanes + j;
      if (k >= ramp_at && k < ramp_at + ramp_len) phase += 0.25 / ramp_len;
      src.fmt = k >= fmt_at ? 1 : 0;
      for (int p = 0; p < 2; p++) {
        std::complex<double> sym;
        src.phase = phase;
        src.next(sym, beat.z[p][0][j], beat.z[p][1][j]);
        if (p == 0) tx[j] = sym;
      }
    }
    if (beat.sb.vld && fmt_at >= b * lanes && fmt_at < (b + 1) * lanes) {
      beat.sb.cmt = 1;
      beat.sb.off = fmt_at - b * lanes;
      csr.fmt = 1;
    }
    if (beat.sb.vld && thr_at >= b * lanes && thr_at < (b + 1) * lanes) {
      beat.sb.cmt = 1;
      beat.sb.off = thr_at - b * lanes;
      csr.thr = thr_new;
    }
    bench.beat(beat, csr, tx);
  }
  SlipRun run;
  for (size_t i = 0; i < bench.seen.size(); i++) {
    const Seen &seen = bench.seen[i];
    if (seen.slip_cnt && run.first_slip_beat < 0) {
      run.first_slip_beat = int(i);
      run.first_slip_idx = seen.slip_idx;
    }
    run.slips += seen.slip_cnt;
    // the search lags a ramp, so only beats whose windows miss it are scored
    const int start = int(i) * lanes;
    if (start + lanes + kWindow <= ramp_at || start >= ramp_at + ramp_len + kWindow)
      run.worst = std::max(run.worst, worst_error(seen, lanes, 0));
  }
  run.errors = bench.errors();
  return run;
}

// a quarter turn over two windows leaves the slow reference and counts once per polarization
static void test_slip(int lanes) {
  const int ramp_at = 30 * lanes;
  const SlipRun run = run_slip(lanes, ramp_at, 1 << 30);
  char detail[200];
  std::snprintf(detail, sizeof detail, "%d slips, first at symbol %llu, ramp from %d, worst error %d LSB", run.slips,
                (unsigned long long)run.first_slip_idx, ramp_at, run.worst);
  verdict("slip on a quarter turn ramp", run.slips == 2 && run.first_slip_idx >= uint64_t(ramp_at) &&
                                             run.first_slip_idx < uint64_t(ramp_at + kRampLen + kWindow) && run.worst <= 2,
          detail);
  verdict("reference match", run.errors == 0, std::to_string(run.errors) + " mismatches");
}

// clean QPSK, the same on both polarizations, whose phase departs by
// kReturnPeak over kReturnRamp symbols from symbol 30 L, stays kReturnStay
// symbols and returns over kReturnRamp symbols. A second departure follows
// the first after again symbols when again is not 0.
struct ReturnRun {
  int slips = 0;
  int slip_beats = 0;
  uint64_t first_slip_idx = 0;
  uint64_t last_slip_idx = 0;
  int steps[2] = {0, 0};
  int errors = 0;
};

static ReturnRun run_return(int lanes, int again) {
  Bench bench(lanes);
  tbutil::Source src(810);
  bench.reset();
  Settings csr;
  csr.fmt = 0;
  csr.thr = kRampThr;
  std::vector<std::complex<double>> tx;
  Beat first(lanes);
  first.sb.cmt = 1;
  first.sb.scmt = 1;
  bench.beat(first, csr, tx);
  const int start = 30 * lanes, len = 2 * kReturnRamp + kReturnStay, events = again ? 2 : 1;
  const int end = start + events * len + (events - 1) * again;
  const int beats = (end + 160 + 4 * backref::CprRef::kSlipHold) / lanes;
  for (int b = 0; b < beats + 24; b++) {
    Beat beat(lanes);
    beat.sb.vld = b < beats;
    tx.assign(lanes, 0.0);
    for (int j = 0; j < lanes; j++) {
      const int k = b * lanes + j;
      double phase = 5.0 / 128.0;
      for (int e = 0; e < events; e++) {
        const int from = start + e * (len + again), to = from + len;
        if (k >= from && k < from + kReturnRamp)
          phase += kReturnPeak * (k - from) / kReturnRamp;
        else if (k >= from + kReturnRamp && k < to - kReturnRamp)
          phase += kReturnPeak;
        else if (k >= to - kReturnRamp && k < to)
          phase += kReturnPeak * (to - k) / kReturnRamp;
      }
      src.phase = phase;
      src.next(tx[j], beat.z[0][0][j], beat.z[0][1][j]);
      beat.z[1][0][j] = beat.z[0][0][j];
      beat.z[1][1][j] = beat.z[0][1][j];
    }
    bench.beat(beat, csr, tx);
  }
  ReturnRun run;
  for (const Seen &seen : bench.seen) {
    if (!seen.slip_cnt) continue;
    if (!run.slip_beats) run.first_slip_idx = seen.slip_idx;
    run.last_slip_idx = seen.slip_idx;
    run.slips += seen.slip_cnt;
    run.slip_beats++;
  }
  for (int p = 0; p < 2; p++) run.steps[p] = bench.steps(p);
  run.errors = bench.errors();
  return run;
}

// A departure that steps out and back within the hold counts one slip per
// polarization. A second departure after the hold counts again.
static void test_return(int lanes) {
  const int start = 30 * lanes, hold = 4 * backref::CprRef::kSlipHold;
  char detail[200];
  const ReturnRun one = run_return(lanes, 0);
  std::snprintf(detail, sizeof detail, "%d slips in %d beats at symbol %llu, %d and %d steps, departure from %d",
                one.slips, one.slip_beats, (unsigned long long)one.first_slip_idx, one.steps[0], one.steps[1],
                start);
  verdict("departure that returns", one.slips == 2 && one.slip_beats == 1 && one.steps[0] >= 2 &&
                                        one.steps[1] >= 2 && one.first_slip_idx >= uint64_t(start),
          detail);
  const ReturnRun two = run_return(lanes, kReturnAgain);
  std::snprintf(detail, sizeof detail, "%d slips in %d beats, at symbols %llu and %llu, %d and %d steps", two.slips,
                two.slip_beats, (unsigned long long)two.first_slip_idx, (unsigned long long)two.last_slip_idx,
                two.steps[0], two.steps[1]);
  verdict("two departures apart", two.slips == 4 && two.slip_beats == 2 &&
                                      two.last_slip_idx >= two.first_slip_idx + uint64_t(hold),
          detail);
  verdict("reference match", one.errors + two.errors == 0, std::to_string(one.errors + two.errors) + " mismatches");
}

// a QPSK to 16QAM commit on the first symbol of the group that slips
static void test_commit_on_slip(int lanes) {
  const int ramp_at = 30 * lanes;
  SlipRun run = run_slip(lanes, ramp_at, 1 << 30);
  int commit_at = run.first_slip_beat < 0 ? ramp_at + 32 : int(run.first_slip_idx);
  for (int round = 0; round < 4; round++) {
    run = run_slip(lanes, ramp_at, commit_at);
    if (run.first_slip_beat < 0 || run.first_slip_idx == uint64_t(commit_at)) break;
    commit_at = int(run.first_slip_idx);
  }
  char detail[200];
  std::snprintf(detail, sizeof detail, "commit at symbol %d, %d slips, first at symbol %llu, worst error %d LSB",
                commit_at, run.slips, (unsigned long long)run.first_slip_idx, run.worst);
  verdict("commit on the slip symbol", run.first_slip_idx == uint64_t(commit_at) && run.slips == 2 && run.worst <= 2,
          detail);
  verdict("reference match", run.errors == 0, std::to_string(run.errors) + " mismatches");
}

// A threshold commit that counts nothing from S on: the first group that
// starts at or after S takes it, and a group that starts before S keeps the old one.
static void test_thr_commit(int lanes) {
  const int ramp_at = 30 * lanes;
  const SlipRun scout = run_slip(lanes, ramp_at, 1 << 30);
  if (scout.first_slip_beat < 0) {
    verdict("slip threshold per group", false, "the scout run found no slip");
    return;
  }
  const int slip = int(scout.first_slip_idx);
  struct Case {
    int at;
    bool kept;
    const char *what;
  } cases[] = {{slip + 4, true, "S at the next group"},
               {slip + 1, true, "S inside the slip group"},
               {slip + 3, true, "S on the last lane of the slip group"},
               {slip, false, "S on the first lane of the slip group"}};
  for (const Case &c : cases) {
    const SlipRun run = run_slip(lanes, ramp_at, 1 << 30, c.at, 200);
    const bool kept = run.first_slip_beat >= 0 && run.first_slip_idx == uint64_t(slip);
    const bool ok = kept == c.kept && (c.kept || run.first_slip_beat < 0 ||
                                       run.first_slip_idx < uint64_t(c.at));
    char detail[200];
    std::snprintf(detail, sizeof detail, "%s, slip at symbol %d %s (first slip now at %lld, %d slips)", c.what,
                  slip, kept ? "kept" : "dropped", run.first_slip_beat < 0 ? -1LL : (long long)run.first_slip_idx,
                  run.slips);
    verdict("slip threshold per group", ok, detail);
    verdict("reference match", run.errors == 0, std::to_string(run.errors) + " mismatches");
  }
}

// a 3/16 turn step: the search takes the short way round, so the output turns and no slip is seen
static void note_spread_step(int lanes) {
  Bench bench(lanes);
  Stream stream(510);
  stream.src.fmt = 0;
  bench.reset();
  Settings csr;
  csr.fmt = 0;
  std::vector<std::complex<double>> tx;
  Beat first = stream.next(lanes, false, tx);
  first.sb.cmt = 1;
  first.sb.scmt = 1;
  bench.beat(first, csr, tx);
  for (int b = 0; b < 40; b++) {
    stream.src.phase = b < 20 ? 0.0 : 0.1875;
    bench.beat(stream.next(lanes, true, tx), csr, tx);
  }
  for (int b = 0; b < 24; b++) bench.beat(stream.next(lanes, false, tx), csr, tx);
  int slips = 0;
  for (auto &s : bench.seen) slips += s.slip_cnt;
  std::complex<double> turn = 0.0;
  for (int j = 0; j < lanes; j++)
    turn += std::complex<double>(bench.seen.back().out[0][0][j], bench.seen.back().out[0][1][j]) *
            std::conj(bench.seen.back().tx[j]);
  std::printf("cpr: note: after a 3/16 turn step the output is turned by %+.3f turn, %d slips counted\n",
              std::arg(turn) / (2.0 * M_PI), slips);
  verdict("reference match", bench.errors() == 0, std::to_string(bench.errors()) + " mismatches");
}

// format and enable switch per lane on a marked beat
static void test_commit(int lanes) {
  Bench bench(lanes);
  Stream stream(600);
  stream.src.fmt = 0;
  stream.src.phase = 5.0 / 128.0;
  bench.reset();
  Settings csr;
  csr.fmt = 0;
  std::vector<std::complex<double>> tx;
  Beat first = stream.next(lanes, false, tx);
  first.sb.cmt = 1;
  bench.beat(first, csr, tx);
  const int off = lanes / 2 + 1;
  for (int b = 0; b < 12; b++) {
    if (b == 6) stream.src.fmt = 1;
    Beat beat(lanes);
    beat.sb.vld = 1;
    tx.assign(lanes, 0.0);
    for (int p = 0; p < 2; p++)
      for (int j = 0; j < lanes; j++) {
        std::complex<double> sym;
        stream.src.fmt = (b > 5 || (b == 5 && j >= off)) ? 1 : 0;
        stream.src.phase = 5.0 / 128.0;
        stream.src.next(sym, beat.z[p][0][j], beat.z[p][1][j]);
        if (p == 0) tx[j] = sym;
      }
    if (b == 5) {
      beat.sb.cmt = 1;
      beat.sb.off = off;
      csr.fmt = 1;
    }
    if (b == 9) {
      beat.sb.cmt = 1;
      beat.sb.off = off;
      csr.en = 0;
    }
    bench.beat(beat, csr, tx);
  }
  for (int b = 0; b < 24; b++) bench.beat(stream.next(lanes, false, tx), csr, tx);
  int worst = 0, passed_wrong = 0;
  for (size_t b = 0; b < bench.seen.size(); b++) {
    const Seen &s = bench.seen[b];
    for (int j = 0; j < lanes; j++) {
      const bool bypass = b > 9 || (b == 9 && j >= off);
      if (bypass) {
        for (int p = 0; p < 2; p++)
          for (int part = 0; part < 2; part++) passed_wrong += s.out[p][part][j] != s.in[p][part][j];
      } else {
        const std::complex<double> want = s.tx[j] * 512.0;
        worst = std::max(worst, int(std::fabs(s.out[0][0][j] - want.real()) + 0.5));
        worst = std::max(worst, int(std::fabs(s.out[0][1][j] - want.imag()) + 0.5));
      }
    }
  }
  verdict("format switch at lane " + std::to_string(off), worst <= 2,
          "worst error " + std::to_string(worst) + " LSB across the QPSK to 16QAM commit");
  verdict("enable off from lane " + std::to_string(off), passed_wrong == 0,
          std::to_string(passed_wrong) + " bypassed samples changed");
  verdict("reference match", bench.errors() == 0, std::to_string(bench.errors()) + " mismatches");
}

// slips on both sides of the carry of the symbol count into its high half
static void test_index_carry(int lanes) {
  Bench bench(lanes);
  Stream stream(710);
  std::mt19937 rng(5);
  std::normal_distribution<double> walk(0.0, 0.004);
  stream.src.noise = 0.05;
  bench.reset();
  const uint64_t wrap = uint64_t(1) << 32;
  bench.set_base(uint32_t(wrap - 100 * uint64_t(lanes)));
  Settings csr;
  std::vector<std::complex<double>> tx;
  for (int b = 0; b < 240; b++) {
    const bool vld = b > 3 && (b == 4 || rng() % 5 != 0);
    stream.ramp = walk(rng) / lanes;
    Beat beat = stream.next(lanes, vld, tx);
    // A threshold of 0 steps on every group, and a reacquisition every 16
    // beats lets the first step after it count
    if (b == 4) {
      beat.sb.cmt = 1;
      csr.thr = 0;
    }
    if (vld && b % 16 == 8) beat.sb.reacq = 1;
    bench.beat(beat, csr, tx);
  }
  int below = 0, above = 0;
  for (auto &s : bench.seen) {
    if (!s.slip_cnt) continue;
    if (s.slip_idx < wrap)
      below++;
    else
      above++;
  }
  verdict("index across 2^32", bench.errors() == 0 && below > 0 && above > 0,
          std::to_string(bench.errors()) + " mismatches, " + std::to_string(below) + " slip beats below 2^32 and " +
              std::to_string(above) + " above");
}

// noise, phase noise, commits, reacquisitions and gaps against the reference
static void test_random(int lanes) {
  Bench bench(lanes);
  Stream stream(700);
  std::mt19937 rng(3);
  std::normal_distribution<double> walk(0.0, 0.004);
  stream.src.noise = 0.05;
  bench.reset();
  Settings csr;
  std::vector<std::complex<double>> tx;
  int slips = 0;
  for (int b = 0; b < 4000; b++) {
    const bool vld = b > 3 && (b > 30 || rng() % 3 != 0);
    stream.ramp = walk(rng) / lanes;
    Beat beat = stream.next(lanes, vld, tx);
    if (vld && rng() % 53 == 0) {
      csr.fmt = rng() & 1;
      csr.en = rng() % 5 != 0;
      csr.thr = rng() % 80;
      stream.src.fmt = csr.fmt;
      beat.sb.cmt = 1;
      beat.sb.off = rng() % lanes;
      beat.sb.scmt = rng() & 1;
      beat.sb.soff = (rng() & 1) ? 0 : rng() % (2 * lanes);
    }
    if (vld && rng() % 211 == 0) beat.sb.reacq = 1;
    bench.beat(beat, csr, tx);
  }
  for (auto &s : bench.seen) slips += s.slip_cnt;
  verdict("random lockstep", bench.errors() == 0,
          std::to_string(bench.errors()) + " mismatches in 4000 beats, " + std::to_string(slips) + " slips seen");
}

// A reset in mid-traffic at a steady phase of 0.19 turn, whose search
// estimate of 24 lies farther than the reset threshold from the reset
// reference. No slip and no slip index may show until the first symbol after
// the reset reaches the outputs. The shortest reset that the reset
// synchronizer of zr_top gives spans two rising edges, so resets of two to
// four edges are run. A longer reset empties the search pipeline first.
static void test_reset_traffic(int lanes) {
  Bench bench(lanes);
  Stream stream(900);
  stream.src.fmt = 0;
  Settings csr;
  csr.fmt = 0;
  std::vector<std::complex<double>> tx;
  bench.reset();
  for (int edges = 2; edges <= 4; edges++) {
    for (int b = 0; b < 40; b++) {
      stream.src.phase = 0.19;
      Beat beat = stream.next(lanes, b > 0, tx);
      beat.sb.cmt = b == 0;
      bench.beat(beat, csr, tx);
    }
    const int before = bench.errors();
    bench.reset(edges);
    int loud = 0, slips = 0;
    for (int b = 0; b < 64; b++) {
      stream.src.phase = 0.19;
      Beat beat = stream.next(lanes, b >= 8 && b < 40, tx);
      beat.sb.cmt = b == 0;
      bench.beat(beat, csr, tx);
      if (bench.seen.empty() && !bench.slip_quiet()) loud++;
    }
    for (const Seen &s : bench.seen) slips += s.slip_cnt;
    char detail[160];
    std::snprintf(detail, sizeof detail,
                  "%d edges in reset, %d beats with a slip or index before the first symbol, %d slips after it",
                  edges, loud, slips);
    verdict("reset in mid-traffic", loud == 0 && slips == 0, detail);
    verdict("reference match", bench.errors() == before,
            std::to_string(bench.errors() - before) + " mismatches");
  }
}

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::randReset(2);
  Verilated::randSeed(13);
  const int lanes = ZR_TB_LANES;
  std::printf("cpr: unit test at %d lanes\n", lanes);
  test_phases(lanes, 1);
  test_phases(lanes, 0);
  test_unwrap(lanes);
  test_slip(lanes);
  test_return(lanes);
  test_commit_on_slip(lanes);
  test_thr_commit(lanes);
  note_spread_step(lanes);
  test_commit(lanes);
  test_index_carry(lanes);
  test_random(lanes);
  test_reset_traffic(lanes);
  if (failures) {
    std::printf("TEST FAIL (%d checks failed)\n", failures);
    return 1;
  }
  std::printf("TEST PASS\n");
  return 0;
}
