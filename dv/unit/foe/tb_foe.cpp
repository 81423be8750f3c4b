// zr_foe unit testbench

#include <algorithm>
#include <cstdio>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vzr_foe.h"
#include "back_ref.h"
#include "tb_util.h"
#include "verilated.h"

using backref::Beat;
using backref::FoeRef;
using tbutil::get;
using tbutil::put;
using tbutil::sext;

static const uint64_t kWatchdog = 400000;
static const int kSbW = 19;

struct Settings {
  int en = ZR_RST_FOE_EN, avg = ZR_RST_FOE_AVG, alpha = ZR_RST_FOE_ALPHA, fmt = ZR_RST_FMT;
};

class Bench {
 public:
  explicit Bench(int lanes) : lanes_(lanes), ref_(lanes), top_(new Vzr_foe) {}
  ~Bench() { top_->final(); }

  void reset() {
    top_->rst_n = 0;
    for (int i = 0; i < 4; i++) clock();
    top_->rst_n = 1;
    ref_.reset();
    tx_.clear();
  }

  // drive one beat, compare the outputs after the edge
  void beat(const Beat &in, const Settings &csr, const std::vector<std::complex<double>> *tx) {
    for (int j = 0; j < lanes_; j++) {
      put(top_->mimo_xi, 12 * j, 12, uint64_t(in.z[0][0][j]));
      put(top_->mimo_xq, 12 * j, 12, uint64_t(in.z[0][1][j]));
      put(top_->mimo_yi, 12 * j, 12, uint64_t(in.z[1][0][j]));
      put(top_->mimo_yq, 12 * j, 12, uint64_t(in.z[1][1][j]));
    }
    top_->mimo_sb = backref::pack(in.sb);
    top_->csr_foe_en = csr.en;
    top_->csr_foe_avg = csr.avg;
    top_->csr_foe_alpha = csr.alpha;
    top_->csr_fmt = csr.fmt;
    top_->err_sb = uint32_t(err.vld) | (uint32_t(err.reacq) << 16);
    top_->err_rde = err.rde;
    if (in.sb.vld) tx_.push_back(tx ? *tx : std::vector<std::complex<double>>());
    const Beat &expect = ref_.step(in, csr.en, csr.avg, csr.alpha, csr.fmt, err);
    clock();
    compare(expect);
  }

  int freq() const { return sext(top_->foe_freq, 16); }

  // err_sb and err_rde of the next beat
  backref::ErrPort err;
  int errors() const { return errors_; }

  // residual phase of the latest valid output beat, per lane of X
  std::vector<double> last_residual;

 private:
  void clock() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    if (++cycle_ > kWatchdog) {
      std::printf("foe: watchdog expired after %llu cycles\n", (unsigned long long)cycle_);
      std::printf("TEST FAIL\n");
      std::exit(1);
    }
  }

  void compare(const Beat &expect) {
    const uint32_t sb = top_->foe_sb;
    if (sb != backref::pack(expect.sb)) mismatch("sideband", 0, sb, backref::pack(expect.sb));
    if (freq() != sext(ref_.freq_port(), 16)) mismatch("foe_freq", 0, freq(), sext(ref_.freq_port(), 16));
    if (!expect.sb.vld) return;
    last_residual.assign(lanes_, 0.0);
    const std::vector<std::complex<double>> sent = tx_.front();
    tx_.pop_front();
    for (int j = 0; j < lanes_; j++) {
      const int got[4] = {sext(get(top_->foe_xi, 12 * j, 12), 12), sext(get(top_->foe_xq, 12 * j, 12), 12),
                          sext(get(top_->foe_yi, 12 * j, 12), 12), sext(get(top_->foe_yq, 12 * j, 12), 12)};
      const int want[4] = {expect.z[0][0][j], expect.z[0][1][j], expect.z[1][0][j], expect.z[1][1][j]};
      for (int part = 0; part < 4; part++)
        if (got[part] != want[part]) mismatch("data", j, got[part], want[part]);
      if (!sent.empty()) {
        const std::complex<double> out(got[0] / 512.0, got[1] / 512.0);
        last_residual[j] = std::arg(out * std::conj(sent[j])) / (2.0 * M_PI);
      }
    }
  }

  void mismatch(const char *what, int lane, long got, long want) {
    if (errors_ < 10)
      std::printf("foe: cycle %llu %s lane %d is %ld, reference %ld\n", (unsigned long long)cycle_, what,
                  lane, got, want);
    errors_++;
  }

  int lanes_;
  FoeRef ref_;
  std::unique_ptr<Vzr_foe> top_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  std::deque<std::vector<std::complex<double>>> tx_;
};

// build one beat from the source; the Y polarization gets its own symbols
static Beat make_beat(int lanes, tbutil::Source &src, bool vld, std::vector<std::complex<double>> &tx) {
  Beat beat(lanes);
  beat.sb.vld = vld;
  tx.assign(lanes, 0.0);
  const double start = src.phase;
  for (int p = 0; p < 2; p++) {
    src.phase = start;
    for (int j = 0; j < lanes; j++) {
      std::complex<double> sym;
      src.next(sym, beat.z[p][0][j], beat.z[p][1][j]);
      if (p == 0) tx[j] = sym;
    }
  }
  if (!vld) src.phase = start;
  return beat;
}

static int failures = 0;

static void verdict(const char *name, bool ok, const std::string &detail) {
  std::printf("foe: %-28s %s  %s\n", name, ok ? "pass" : "FAIL", detail.c_str());
  if (!ok) failures++;
}

// double-precision fourth-power sum of one beat
static std::complex<double> ideal_sum(int lanes, const Beat &beat, int fmt) {
  std::complex<double> sum = 0.0;
  for (int p = 0; p < 2; p++)
    for (int i = 0; i + 1 < lanes; i++) {
      const std::complex<double> z0(beat.z[p][0][i] / 512.0, beat.z[p][1][i] / 512.0);
      const std::complex<double> z1(beat.z[p][0][i + 1] / 512.0, beat.z[p][1][i + 1] / 512.0);
      // leave out the middle ring of 16QAM, between 0.375 and 0.875
      const bool middle0 = std::norm(z0) >= 0.375 && std::norm(z0) < 0.875;
      const bool middle1 = std::norm(z1) >= 0.375 && std::norm(z1) < 0.875;
      if (fmt && (middle0 || middle1)) continue;
      sum += std::pow(z1, 4) * std::conj(std::pow(z0, 4));
    }
  return sum;
}

// QPSK acquisition at the reset settings, and phase continuity of the NCO
static void test_acquire(int lanes, double ghz) {
  Bench bench(lanes);
  tbutil::Source src(1000 + int(ghz * 10 + 50));
  src.fmt = 0;
  src.freq = ghz / 25.0;
  src.phase = 0.1;
  bench.reset();
  Settings csr;
  csr.fmt = 0;
  std::vector<std::complex<double>> tx;
  for (int b = 0; b < 8; b++) {
    Beat idle = make_beat(lanes, src, false, tx);
    idle.sb.cmt = b == 0;
    bench.beat(idle, csr, nullptr);
  }
  // The gear makes the first 2^alpha updates a plain mean, so 768 blocks
  // settle clean QPSK whatever the reset alpha is.
  const int beats = 12 * (1 << (ZR_RST_FOE_AVG + 6)) + 1000;
  double worst_inner = 0.0, worst_edge = 0.0, mean = 0.0;
  double previous = 0.0;
  bool have_previous = false;
  std::vector<double> increments;
  std::vector<bool> at_edge;
  for (int b = 0; b < beats; b++) {
    Beat beat = make_beat(lanes, src, true, tx);
    bench.beat(beat, csr, &tx);
    if (b < beats - 300 || bench.last_residual.empty()) continue;
    for (int j = 0; j < lanes; j++) {
      const double r = bench.last_residual[j];
      if (have_previous) {
        increments.push_back(tbutil::wrap_turn(r - previous));
        at_edge.push_back(j == 0);
      }
      previous = r;
      have_previous = true;
    }
  }
  for (double inc : increments) mean += inc;
  mean /= std::max<size_t>(increments.size(), 1);
  for (size_t i = 0; i < increments.size(); i++) {
    const double dev = std::fabs(increments[i] - mean);
    if (at_edge[i])
      worst_edge = std::max(worst_edge, dev);
    else
      worst_inner = std::max(worst_inner, dev);
  }
  const double expect = ghz / 25.0 * 262144.0;
  const int got = bench.freq();
  char name[64], detail[200];
  std::snprintf(name, sizeof name, "acquire QPSK %+.1f GHz", ghz);
  std::snprintf(detail, sizeof detail, "foe_freq %d, ideal %.1f (%.0f kHz off)", got, expect,
                (got - expect) * 25e6 / 262144.0);
  verdict(name, std::fabs(got - expect) <= 4.0, detail);
  std::snprintf(name, sizeof name, "NCO continuity %+.1f GHz", ghz);
  std::snprintf(detail, sizeof detail, "step deviation %.5f turn inside beats, %.5f across beats",
                worst_inner, worst_edge);
  verdict(name, worst_inner < 0.003 && worst_edge < 0.003, detail);
  verdict("reference match", bench.errors() == 0, std::to_string(bench.errors()) + " mismatches");
}

// one block estimate against the double-precision estimator and the true offset
static void test_block(int lanes, int fmt, double ghz, int avg) {
  Bench bench(lanes);
  tbutil::Source src(2000 + fmt * 7 + int(ghz * 10 + 50));
  src.fmt = fmt;
  src.freq = ghz / 25.0;
  bench.reset();
  Settings csr;
  csr.avg = avg;
  csr.alpha = 0;
  csr.fmt = fmt;
  std::vector<std::complex<double>> tx;
  Beat first = make_beat(lanes, src, false, tx);
  first.sb.scmt = 1;
  first.sb.cmt = 1;
  bench.beat(first, csr, nullptr);
  const int block = 1 << avg;
  std::complex<double> sum = 0.0;
  for (int b = 0; b < 2 * block; b++) {
    Beat beat = make_beat(lanes, src, true, tx);
    if (b >= block) sum += ideal_sum(lanes, beat, fmt);
    bench.beat(beat, csr, &tx);
  }
  for (int b = 0; b < 40; b++) bench.beat(make_beat(lanes, src, false, tx), csr, nullptr);
  const double ideal = std::arg(sum) / (2.0 * M_PI) * 65536.0;
  const double truth = ghz / 25.0 * 262144.0;
  // self-noise of the fourth power: 0.12 turn at 64 pairs for 16QAM, none for clean QPSK
  const double pairs = double(block) * 2 * (lanes - 1);
  const double sigma = fmt ? 0.12 / 4.0 * std::sqrt(64.0 / pairs) * 262144.0 : 1.0;
  const int got = bench.freq();
  char name[64], detail[200];
  std::snprintf(name, sizeof name, "block %s %+.1f GHz", fmt ? "16QAM" : "QPSK", ghz);
  std::snprintf(detail, sizeof detail, "foe_freq %d, double estimator %.1f, true %.1f (sigma %.0f)", got,
                ideal, truth, sigma);
  verdict(name, std::fabs(got - ideal) <= 4.0 && std::fabs(ideal - truth) <= 5.0 * sigma, detail);
  verdict("reference match", bench.errors() == 0, std::to_string(bench.errors()) + " mismatches");
}

// hold with foe_en = 0, resume, then reacquire
static void test_hold_and_reacquire(int lanes) {
  Bench bench(lanes);
  tbutil::Source src(77);
  src.fmt = 0;
  src.freq = 2.0 / 25.0;
  bench.reset();
  Settings csr;
  csr.avg = 4;
  csr.alpha = 2;
  csr.fmt = 0;
  std::vector<std::complex<double>> tx;
  Beat start = make_beat(lanes, src, false, tx);
  start.sb.scmt = 1;
  start.sb.cmt = 1;
  bench.beat(start, csr, nullptr);
  for (int b = 0; b < 1000; b++) bench.beat(make_beat(lanes, src, true, tx), csr, &tx);

  // commit foe_en = 0 at a beat boundary
  csr.en = 0;
  Beat marked = make_beat(lanes, src, true, tx);
  marked.sb.scmt = 1;
  bench.beat(marked, csr, &tx);
  for (int b = 0; b < 40; b++) bench.beat(make_beat(lanes, src, true, tx), csr, &tx);
  const int held = bench.freq();
  src.freq = 0.5 / 25.0;
  bool stable = true;
  for (int b = 0; b < 500; b++) {
    bench.beat(make_beat(lanes, src, true, tx), csr, &tx);
    stable = stable && bench.freq() == held;
  }
  verdict("hold with foe_en 0", stable, "foe_freq held at " + std::to_string(held));

  // commit foe_en = 1 with a switch point inside the beat
  csr.en = 1;
  marked = make_beat(lanes, src, true, tx);
  marked.sb.scmt = 1;
  marked.sb.soff = 5;
  bench.beat(marked, csr, &tx);
  for (int b = 0; b < 3000; b++) bench.beat(make_beat(lanes, src, true, tx), csr, &tx);
  const double expect = 0.5 / 25.0 * 262144.0;
  verdict("resume with foe_en 1", std::fabs(bench.freq() - expect) <= 4.0,
          "foe_freq " + std::to_string(bench.freq()) + ", ideal " + std::to_string(expect));

  // reacquire: zero at once, first new estimate one block and 32 cycles later
  Beat reacq = make_beat(lanes, src, true, tx);
  reacq.sb.reacq = 1;
  bench.beat(reacq, csr, &tx);
  int first_change = -1;
  for (int b = 1; b < 80; b++) {
    if (first_change < 0 && bench.freq() != 0) first_change = b;
    bench.beat(make_beat(lanes, src, true, tx), csr, &tx);
  }
  const int expect_change = (1 << csr.avg) + backref::FoeRef::kUpdateEdge;
  verdict("reacquire clears the NCO", first_change == expect_change,
          "first nonzero foe_freq " + std::to_string(first_change) + " cycles after the reacq beat, expected " +
              std::to_string(expect_change));
  verdict("reference match", bench.errors() == 0, std::to_string(bench.errors()) + " mismatches");
}

// err_* of a mode ladder that switches to RDE after cma valid beats since a reacquisition
struct Ladder {
  std::deque<backref::Sideband> pipe;
  int count = 0, cma = 0;
  backref::ErrPort next(const backref::Sideband &sb) {
    pipe.push_back(sb);
    backref::ErrPort err;
    if (pipe.size() > ZR_LAT_ERR) {
      const backref::Sideband old = pipe.front();
      pipe.pop_front();
      if (old.vld && old.reacq) count = 0;
      err.vld = old.vld;
      err.reacq = old.reacq;
      err.rde = count >= cma;
      if (old.vld && count < 65535) count++;
    }
    return err;
  }
};

// the gear restarts at the first RDE beat after reset or reacquisition, and only there
static void test_regear(int lanes) {
  Bench bench(lanes);
  tbutil::Source src(555);
  src.fmt = 0;
  src.freq = 1.0 / 25.0;
  bench.reset();
  Settings csr;
  csr.fmt = 0;
  Ladder ladder;
  ladder.cma = 300;
  std::vector<std::complex<double>> tx;
  Beat start = make_beat(lanes, src, false, tx);
  start.sb.cmt = 1;
  bench.err = ladder.next(start.sb);
  bench.beat(start, csr, nullptr);

  // blocks of noise stand for the first CMA blocks, then clean QPSK
  const double expect = 1.0 / 25.0 * 262144.0;
  const int settle = 40 * (1 << ZR_RST_FOE_AVG);
  for (int b = 0; b < 300 + settle; b++) {
    src.noise = b < 120 ? 2.0 : 0.0;
    Beat beat = make_beat(lanes, src, true, tx);
    bench.err = ladder.next(beat.sb);
    bench.beat(beat, csr, &tx);
  }
  const int settled = bench.freq();
  verdict("regear at the RDE switch", std::fabs(settled - expect) <= 4.0,
          "foe_freq " + std::to_string(settled) + " after 40 blocks, ideal " + std::to_string(expect));

  // a ladder restart without reacquisition keeps the gear
  ladder.count = 0;
  int worst = 0;
  for (int b = 0; b < 300 + settle; b++) {
    Beat beat = make_beat(lanes, src, true, tx);
    bench.err = ladder.next(beat.sb);
    bench.beat(beat, csr, &tx);
    worst = std::max(worst, std::abs(bench.freq() - settled));
  }
  verdict("no regear without reacquisition", worst <= 2,
          "foe_freq moved by at most " + std::to_string(worst) + " LSB across a second RDE switch");

  // a reacquisition arms it again
  Beat reacq = make_beat(lanes, src, true, tx);
  reacq.sb.reacq = 1;
  bench.err = ladder.next(reacq.sb);
  bench.beat(reacq, csr, &tx);
  for (int b = 0; b < 300 + settle; b++) {
    src.noise = b < 120 ? 2.0 : 0.0;
    Beat beat = make_beat(lanes, src, true, tx);
    bench.err = ladder.next(beat.sb);
    bench.beat(beat, csr, &tx);
  }
  verdict("regear after reacquisition", std::fabs(bench.freq() - expect) <= 4.0,
          "foe_freq " + std::to_string(bench.freq()) + " after 40 blocks, ideal " + std::to_string(expect));
  verdict("reference match", bench.errors() == 0, std::to_string(bench.errors()) + " mismatches");
}

// random commits, reacquisitions and gaps against the reference
static void test_random(int lanes) {
  Bench bench(lanes);
  tbutil::Source src(4242);
  std::mt19937 rng(99);
  src.noise = 0.03;
  bench.reset();
  Settings csr;
  Ladder ladder;
  std::vector<std::complex<double>> tx;
  for (int b = 0; b < 6000; b++) {
    if (b % 500 == 0) {
      src.fmt = rng() & 1;
      src.freq = (double(rng() % 2001) - 1000.0) / 1000.0 * 0.08;
      ladder.cma = int(rng() % 3) * 40;
    }
    if (rng() % 700 == 0) ladder.count = 0;
    const bool vld = b > 5 && (b > 40 || rng() % 3 != 0);
    Beat beat = make_beat(lanes, src, vld, tx);
    if (vld && rng() % 97 == 0) {
      csr.en = (rng() % 4) != 0;
      csr.avg = rng() % 4;
      csr.alpha = rng() % 6;
      beat.sb.scmt = 1;
      beat.sb.soff = (rng() & 1) ? 0 : int(rng() % (2 * lanes));
    }
    if (vld && rng() % 89 == 0) {
      csr.fmt = rng() & 1;
      beat.sb.cmt = 1;
      beat.sb.off = int(rng() % lanes);
    }
    if (vld && rng() % 401 == 0) beat.sb.reacq = 1;
    if (!vld && rng() % 401 == 0) beat.sb.reacq = 1;
    bench.err = ladder.next(beat.sb);
    bench.beat(beat, csr, &tx);
  }
  verdict("random lockstep", bench.errors() == 0, std::to_string(bench.errors()) + " mismatches in 6000 beats");
}

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::randReset(2);
  Verilated::randSeed(11);
  const int lanes = ZR_TB_LANES;
  std::printf("foe: unit test at %d lanes\n", lanes);
  for (double ghz : {2.0, -2.0, 0.0}) test_acquire(lanes, ghz);
  for (int fmt = 0; fmt < 2; fmt++)
    for (double ghz : {2.0, -2.0, 0.0}) test_block(lanes, fmt, ghz, fmt ? 12 : 6);
  test_hold_and_reacquire(lanes);
  test_regear(lanes);
  test_random(lanes);
  if (failures) {
    std::printf("TEST FAIL (%d checks failed)\n", failures);
    return 1;
  }
  std::printf("TEST PASS\n");
  return 0;
}
