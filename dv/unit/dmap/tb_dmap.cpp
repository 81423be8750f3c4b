// zr_dmap unit testbench

#include <cmath>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vzr_dmap.h"
#include "Vzr_dmap___024root.h"
#include "tb_util.h"
#include "verilated.h"
#include "zr_params_gen.h"

using tbutil::get;
using tbutil::put;
using tbutil::sext;

static const uint64_t kWatchdog = 100000;
static const int kLatency = 3;

// behavioural max-log LLR of one axis, bit 0 sign and bit 1 amplitude
static void axis_ref(int value, int fmt, int scale, int llr[2], int hard[2]) {
  const double x = value / 512.0;
  const double qam[4] = {-0.75, -0.25, 0.25, 0.75};
  const double qpsk[2] = {-0.5625, 0.5625};
  double best[2][2] = {{1e9, 1e9}, {1e9, 1e9}};  // [bit][value]
  if (fmt) {
    for (double level : qam) {
      const double d = (x - level) * (x - level);
      const int sign = level < 0, amp = std::fabs(level) < 0.5;
      best[0][sign] = std::min(best[0][sign], d);
      best[1][amp] = std::min(best[1][amp], d);
    }
  } else {
    for (double level : qpsk) {
      const double d = (x - level) * (x - level);
      best[0][level < 0] = std::min(best[0][level < 0], d);
    }
  }
  for (int bit = 0; bit < 2; bit++) {
    if (!fmt && bit == 1) {
      llr[bit] = 0;
      continue;
    }
    const double v = std::floor(scale * (best[bit][1] - best[bit][0]) + 0.5);
    llr[bit] = int(v > 31 ? 31 : (v < -31 ? -31 : v));
  }
  hard[0] = value < 0;
  hard[1] = fmt && value > -256 && value < 256;
}

struct Input {
  std::vector<int> z[2][2];
  uint32_t sb = 0;
  int fmt[64];
  int scale[64];
};

class Bench {
 public:
  explicit Bench(int lanes) : lanes_(lanes), top_(new Vzr_dmap) {}
  ~Bench() { top_->final(); }

  void reset_on() {
    top_->rst_n = 0;
    top_->eval();
  }

  void reset() {
    reset_on();
    for (int i = 0; i < 3; i++) clock();
    top_->rst_n = 1;
    queue_.clear();
    fmt_ = ZR_RST_FMT;
    scale_ = ZR_RST_LLR_SCALE;
    auto_ = ZR_RST_LLR_AUTO;
    count_ = 0;
    vld_ = false;
  }

  // load both index halves while no beat is in the unit
  void preset_index(uint64_t index) {
    auto *root = top_->rootp;
    root->zr_dmap__DOT__count_low_q = uint32_t(index);
    root->zr_dmap__DOT__index_low_q = uint32_t(index);
    root->zr_dmap__DOT__count_high_q = uint32_t(index >> 32);
    root->zr_dmap__DOT__count_carry_q = 0;
    top_->eval();
    count_ = index;
  }

  // drive one beat and check the port after the edge
  void beat(std::vector<int> z[2][2], bool vld, int cmt, int off, int fmt, int scale) {
    beat(z, vld, cmt, off, fmt, scale, 0, ZR_RST_LLR_SCALE, ZR_RST_LLR_SCALE);
  }

  // the same with the estimated scale at the active and at the committed gain
  void beat(std::vector<int> z[2][2], bool vld, int cmt, int off, int fmt, int scale, int automatic,
            int mon, int mon_cmt) {
    Input in;
    for (int p = 0; p < 2; p++)
      for (int a = 0; a < 2; a++) {
        in.z[p][a] = z[p][a];
        for (int j = 0; j < lanes_; j++)
          put(p == 0 ? (a == 0 ? top_->cpr_xi : top_->cpr_xq) : (a == 0 ? top_->cpr_yi : top_->cpr_yq), 12 * j, 12,
              uint64_t(z[p][a][j]));
      }
    in.sb = uint32_t(vld) | (uint32_t(cmt) << 1) | (uint32_t(off) << 2);
    for (int j = 0; j < lanes_; j++) {
      const bool fresh = cmt && j >= off;
      in.fmt[j] = fresh ? fmt : fmt_;
      if (fresh)
        in.scale[j] = automatic ? mon_cmt : scale;
      else
        in.scale[j] = auto_ ? mon : scale_;
    }
    if (cmt) fmt_ = fmt, scale_ = scale, auto_ = automatic;
    top_->cpr_sb = in.sb;
    top_->csr_fmt = fmt;
    top_->csr_llr_scale = scale;
    top_->csr_llr_auto = automatic;
    top_->mon_llr_scale = mon;
    top_->mon_llr_scale_cmt = mon_cmt;
    queue_.push_back(in);
    clock();
    if (queue_.size() > size_t(kLatency)) queue_.pop_front();
    if (queue_.size() == size_t(kLatency)) check(queue_.front());
  }

  void clock() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    if (++cycle_ > kWatchdog) {
      std::printf("dmap: watchdog expired\nTEST FAIL\n");
      std::exit(1);
    }
  }

  int fec_vld() const { return top_->fec_vld; }
  uint64_t fec_idx() const { return top_->fec_idx; }
  int errors = 0;
  long llr_checked = 0;

 private:
  void check(const Input &in) {
    const bool vld = in.sb & 1;
    if (top_->dmap_sb != in.sb) fail("dmap_sb", top_->dmap_sb, in.sb);
    vld_ = vld_ || vld;
    if (top_->fec_vld != vld_) fail("fec_vld", top_->fec_vld, vld_);
    if (top_->fec_idx != count_) fail("fec_idx", long(top_->fec_idx), long(count_));
    if (vld) count_ += lanes_;
    if (!vld) return;
    for (int p = 0; p < 2; p++)
      for (int j = 0; j < lanes_; j++) {
        const uint64_t hard = get(p ? top_->fec_y_hard : top_->fec_x_hard, 4 * j, 4);
        for (int a = 0; a < 2; a++) {
          int llr[2], bits[2];
          axis_ref(in.z[p][a][j], in.fmt[j], in.scale[j], llr, bits);
          for (int b = 0; b < 2; b++) {
            const int i = 2 * a + b;
            const int got = sext(get(p ? top_->fec_y_llr : top_->fec_x_llr, 24 * j + 6 * i, 6), 6);
            if (got != llr[b]) fail("llr", got, llr[b], in.z[p][a][j], in.fmt[j], in.scale[j]);
            if (int((hard >> i) & 1) != bits[b]) fail("hard", (hard >> i) & 1, bits[b], in.z[p][a][j], in.fmt[j]);
            llr_checked++;
          }
        }
      }
  }

  void fail(const char *what, long got, long want, int value = 0, int fmt = 0, int scale = 0) {
    if (errors < 10)
      std::printf("dmap: cycle %llu %s is %ld, reference %ld (input %d, fmt %d, scale %d)\n",
                  (unsigned long long)cycle_, what, got, want, value, fmt, scale);
    errors++;
  }

  int lanes_;
  std::unique_ptr<Vzr_dmap> top_;
  std::deque<Input> queue_;
  uint64_t cycle_ = 0;
  int fmt_ = ZR_RST_FMT, scale_ = ZR_RST_LLR_SCALE, auto_ = ZR_RST_LLR_AUTO;
  uint64_t count_ = 0;
  bool vld_ = false;
};

static int failures = 0;

static void verdict(const std::string &name, bool ok, const std::string &detail) {
  std::printf("dmap: %-32s %s  %s\n", name.c_str(), ok ? "pass" : "FAIL", detail.c_str());
  if (!ok) failures++;
}

static void fill(std::vector<int> z[2][2], int lanes, int value) {
  for (int p = 0; p < 2; p++)
    for (int a = 0; a < 2; a++) z[p][a].assign(lanes, value);
}

// every input value at several scales in both formats
static void test_grid(int lanes) {
  Bench bench(lanes);
  bench.reset();
  std::vector<int> z[2][2];
  fill(z, lanes, 0);
  const int per_beat = 4 * lanes;
  for (int fmt = 0; fmt < 2; fmt++)
    for (int scale : {0, 1, 7, 16, 32, 45, 100, 255}) {
      for (int base = -2048; base < 2048; base += per_beat) {
        for (int k = 0; k < per_beat; k++) z[k / (2 * lanes)][(k / lanes) % 2][k % lanes] = std::min(base + k, 2047);
        bench.beat(z, true, base == -2048, 0, fmt, scale);
      }
      std::printf("dmap: grid %s scale %d done\n", fmt ? "16QAM" : "QPSK", scale);
    }
  for (int i = 0; i < kLatency; i++) bench.beat(z, false, 0, 0, 1, 32);
  verdict("LLR and hard bit grid", bench.errors == 0,
          std::to_string(bench.llr_checked) + " values checked, " + std::to_string(bench.errors) + " wrong");
}

// format and scale switch per lane on a marked beat
static void test_commit(int lanes) {
  Bench bench(lanes);
  bench.reset();
  std::mt19937 rng(8);
  std::vector<int> z[2][2];
  fill(z, lanes, 0);
  bench.beat(z, true, 1, 0, 0, 20);
  for (int off : {1, lanes / 2 + 1, lanes - 1, 0}) {
    for (int b = 0; b < 4; b++) {
      for (int p = 0; p < 2; p++)
        for (int a = 0; a < 2; a++)
          for (int j = 0; j < lanes; j++) z[p][a][j] = int(rng() % 1024) - 512;
      const int fmt = (off & 1) ^ (b == 1);
      bench.beat(z, true, b == 1, off, fmt, b == 1 ? 70 + off : 20);
    }
  }
  for (int i = 0; i < kLatency; i++) bench.beat(z, false, 0, 0, 0, 20);
  verdict("per-lane switch on the commit beat", bench.errors == 0, std::to_string(bench.errors) + " wrong");
}

// fec_vld and fec_idx after reset, with gaps, and after a reset in mid-traffic
static void test_port(int lanes) {
  Bench bench(lanes);
  bench.reset();
  std::vector<int> z[2][2];
  fill(z, lanes, 100);
  bool low_before = true;
  for (int b = 0; b < 6; b++) {
    bench.beat(z, false, 0, 0, 1, 32);
    low_before = low_before && !bench.fec_vld();
  }
  int rise = -1;
  for (int b = 0; b < 40; b++) {
    const bool vld = b < 10 || b % 3 != 0;
    bench.beat(z, vld, 0, 0, 1, 32);
    if (rise < 0 && bench.fec_vld()) rise = b;
  }
  verdict("fec_vld low until the first beat", low_before && rise == kLatency - 1,
          "rose " + std::to_string(rise + 1) + " cycles after the first valid beat entered");
  bench.reset_on();
  const bool dropped = !bench.fec_vld() && bench.fec_idx() == 0;
  bench.reset();
  for (int b = 0; b < 12; b++) bench.beat(z, true, 0, 0, 1, 32);
  verdict("fec_idx counts valid beats", bench.errors == 0 && dropped,
          std::string(dropped ? "cleared" : "not cleared") + " by reset in mid-traffic, " +
              std::to_string(bench.errors) + " wrong, last index " + std::to_string(bench.fec_idx()));
}

// estimated scale on commit beats, at every offset, against the override
static void test_gain(int lanes) {
  Bench bench(lanes);
  bench.reset();
  std::mt19937 rng(19);
  std::vector<int> z[2][2];
  fill(z, lanes, 0);
  int commits = 0;
  for (int round = 0; round < 4; round++) {
    for (int off = 0; off < lanes; off++) {
      for (int b = 0; b < 3; b++) {
        for (int p = 0; p < 2; p++)
          for (int a = 0; a < 2; a++)
            for (int j = 0; j < lanes; j++) z[p][a][j] = int(rng() % 1024) - 512;
        const bool cmt = b == 1;
        const int automatic = cmt ? (round == 3 ? int(rng() & 1) : int(round != 2)) : 1;
        const int mon = 8 + int(rng() % 120), mon_cmt = 130 + int(rng() % 120);
        bench.beat(z, true, cmt, off, 1, 20 + round, cmt ? automatic : 0, mon, mon_cmt);
        commits += cmt;
      }
    }
  }
  for (int i = 0; i < kLatency; i++) bench.beat(z, false, 0, 0, 1, 20);
  verdict("estimated scale per lane on commits", bench.errors == 0,
          std::to_string(commits) + " commit beats, " + std::to_string(bench.errors) + " wrong");
}

// carries of the low index half into the high half
static void test_carry(int lanes) {
  Bench bench(lanes);
  std::vector<int> z[2][2];
  fill(z, lanes, 50);
  long beats = 0;
  for (uint64_t start : {0x00000000FFFFFF00ull, 0x12345677FFFFFFF0ull, 0xFFFFFFFFFFFFFF80ull}) {
    // preset in the first cycle after reset, before the index checker is armed
    bench.reset();
    bench.preset_index(start);
    for (int b = 0; b < 400 / lanes + 8; b++, beats++) bench.beat(z, b % 5 != 2 || b > 40, 0, 0, 1, 32);
  }
  for (int i = 0; i < kLatency; i++) bench.beat(z, false, 0, 0, 1, 32);
  verdict("fec_idx across the half boundary", bench.errors == 0,
          std::to_string(beats) + " beats over three carries and the wrap, " + std::to_string(bench.errors) +
              " wrong");
}

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::randReset(2);
  const int lanes = ZR_TB_LANES;
  std::printf("dmap: unit test at %d lanes\n", lanes);
  test_grid(lanes);
  test_commit(lanes);
  test_port(lanes);
  test_gain(lanes);
  test_carry(lanes);
  if (failures) {
    std::printf("TEST FAIL (%d checks failed)\n", failures);
    return 1;
  }
  std::printf("TEST PASS\n");
  return 0;
}
