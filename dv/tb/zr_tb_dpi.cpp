// Testbench DPI-C glue: reference model, channel and symbol scoring

#include <dlfcn.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>
#include <unistd.h>

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <deque>
#include <string>
#include <vector>

#include "svdpi.h"
#include "zr_channel.h"
#include "zr_model.h"
#include "zr_regs.h"

namespace {

// Bit access on DPI packed vectors
int get_bits(const svBitVecVal *vec, int lsb, int width) {
  int value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((vec[bit / 32] >> (bit % 32)) & 1u) value |= 1 << i;
  }
  return value;
}

void put_bits(svBitVecVal *vec, int lsb, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u)
      vec[bit / 32] |= mask;
    else
      vec[bit / 32] &= ~mask;
  }
}

// Clear the samples of a beat vector above the lanes in use. Verilator hands
// an output vector over uninitialized and copies every word of it back, so
// each word must be written here.
void clear_unused(svBitVecVal *vec, int lanes) {
  for (int s = 2 * lanes; s < ZR_CHAN_MAX_SMPS; s++) put_bits(vec, 8 * s, 8, 0);
}

int sign_extend(int value, int width) {
  int sign = 1 << (width - 1);
  return (value ^ sign) - sign;
}

// Look up one symbol of a shared library, failing loudly
void *need_symbol(void *lib, const char *name) {
  void *sym = dlsym(lib, name);
  if (!sym) fprintf(stderr, "ERROR: symbol %s missing: %s\n", name, dlerror());
  return sym;
}

// Reference model, loaded at run time so that tests without it still build
struct Model {
  void *lib = nullptr;
  zr_model *model = nullptr;
  int lanes = 0;
  zr_model *(*fn_new)(int, const int *, const int *) = nullptr;
  void (*fn_free)(zr_model *) = nullptr;
  void (*fn_reset)(zr_model *) = nullptr;
  int (*fn_apb)(zr_model *, int, uint32_t, uint32_t, uint32_t, uint32_t *) = nullptr;
  void (*fn_step)(zr_model *, const int8_t[4][ZR_MAX_SMPS], zr_model_out *) = nullptr;
  zr_model_out out;
};
Model model;

// Channel and ADC, loaded the same way
struct Channel {
  void *lib = nullptr;
  zr_chan *chan = nullptr;
  zr_chan *(*fn_open)(const char *, const char *, const char *, int) = nullptr;
  void (*fn_free)(zr_chan *) = nullptr;
  void (*fn_beat)(zr_chan *, double, int8_t[4][ZR_CHAN_MAX_SMPS]) = nullptr;
  void (*fn_set_los)(zr_chan *, int) = nullptr;
  int (*fn_set_switch)(zr_chan *, int, int64_t) = nullptr;
  double (*fn_tx_pos)(const zr_chan *) = nullptr;
  int (*fn_tx)(const zr_chan *, int64_t, int, int *, int *) = nullptr;
  double (*fn_scale)(const zr_chan *) = nullptr;
  double snr_db = 0.0;
};
Channel chan;

// Noise source for tests that need no channel
uint64_t noise_state = 1;

uint32_t noise_next() {
  noise_state ^= noise_state << 13;
  noise_state ^= noise_state >> 7;
  noise_state ^= noise_state << 17;
  return uint32_t(noise_state >> 16);
}

// Equalized symbols kept for scoring. A symbol rebuilt from the FEC port
// keeps the format that zr_dmap applied to it (-1 at the zr_dmap input) and
// whether an LLR it was rebuilt from was saturated.
struct Scored {
  int64_t index;
  double z[2][2];
  int fmt = -1;
  bool clipped = false;
};

// Symbols that score_symbols takes
enum ScoreSet { kScoreAll, kScoreQam, kScoreQpsk };
std::deque<Scored> scored;
std::deque<Scored> fec_scored;
std::vector<double> beat_tx_pos;
const size_t kScoreKeep = 1 << 16;

// Register table from the C header
struct RegInfo {
  const char *name;
  uint32_t addr;
  int access;
  int flags;
  uint32_t reset;
  uint32_t bits;
};
int reg_lanes = 8;
std::vector<RegInfo> reg_table;

// Exit status of the run. The main loop of a --binary build returns 0 after
// $finish, so a failed run leaves through _exit once the final blocks and the
// coverage file are done.
int exit_status = 0;

void apply_exit_status() {
  if (exit_status == 0) return;
  fflush(nullptr);
  _exit(exit_status);
}

void build_reg_table() {
  int lanes = reg_lanes;
  reg_table.clear();
#define ZR_TB_REG(name, addr, access, flags, reset, bits) \
  reg_table.push_back(RegInfo{#name, addr, access, flags, reset, bits});
  ZR_REG_LIST(ZR_TB_REG, lanes)
#undef ZR_TB_REG
}

}  // namespace

extern "C" {

// Set the status with which the binary exits
void tb_exit_status(int status) {
  static bool registered = false;
  exit_status = status;
  if (!registered) std::atexit(apply_exit_status);
  registered = true;
}

// Register table access for the APB tests
int tb_reg_count(int lanes) {
  reg_lanes = lanes;
  build_reg_table();
  return int(reg_table.size());
}
const char *tb_reg_name(int i) { return reg_table[size_t(i)].name; }
int tb_reg_addr(int i) { return int(reg_table[size_t(i)].addr); }
int tb_reg_access(int i) { return reg_table[size_t(i)].access; }
int tb_reg_flags(int i) { return reg_table[size_t(i)].flags; }
int tb_reg_reset(int i) { return int(reg_table[size_t(i)].reset); }
int tb_reg_bits(int i) { return int(reg_table[size_t(i)].bits); }

// Load the model library and create a model with the tap-width table
int tb_model_open(const char *path, int lanes, const svBitVecVal *bw, const svBitVecVal *d) {
  model.lib = dlopen(path, RTLD_NOW | RTLD_LOCAL);
  if (!model.lib) {
    fprintf(stderr, "ERROR: cannot load the reference model %s: %s\n", path, dlerror());
    return -1;
  }
  model.fn_new = (zr_model * (*)(int, const int *, const int *)) need_symbol(model.lib, "zr_model_new");
  model.fn_free = (void (*)(zr_model *))need_symbol(model.lib, "zr_model_free");
  model.fn_reset = (void (*)(zr_model *))need_symbol(model.lib, "zr_model_reset");
  model.fn_apb = (int (*)(zr_model *, int, uint32_t, uint32_t, uint32_t, uint32_t *))need_symbol(
      model.lib, "zr_model_apb");
  model.fn_step = (void (*)(zr_model *, const int8_t[4][ZR_MAX_SMPS], zr_model_out *))need_symbol(
      model.lib, "zr_model_step");
  if (!model.fn_new || !model.fn_free || !model.fn_reset || !model.fn_apb || !model.fn_step)
    return -1;

  int bw_table[ZR_NCOEF];
  int d_table[ZR_NCOEF];
  for (int c = 0; c < ZR_NCOEF; c++) {
    bw_table[c] = get_bits(bw, 4 * c, 4);
    d_table[c] = get_bits(d, 4 * c, 4);
  }
  model.model = model.fn_new(lanes, bw_table, d_table);
  if (!model.model) {
    fprintf(stderr, "ERROR: zr_model_new(%d) failed\n", lanes);
    return -1;
  }
  model.lanes = lanes;
  return 0;
}

void tb_model_reset() {
  if (model.model) model.fn_reset(model.model);
}

// One APB transfer completing at the next edge; returns PSLVERR
int tb_model_apb(int write, int addr, int wdata, int strb, int *rdata) {
  uint32_t data = 0;
  int err = model.fn_apb(model.model, write, uint32_t(addr), uint32_t(wdata), uint32_t(strb), &data);
  *rdata = int(data);
  return err;
}

// One rising edge; the expected outputs come back packed like the DUT ports
void tb_model_step(const svBitVecVal *xi, const svBitVecVal *xq, const svBitVecVal *yi,
                   const svBitVecVal *yq, svBit *fec_vld, svBitVecVal *fec_idx,
                   svBitVecVal *x_hard, svBitVecVal *x_llr, svBitVecVal *y_hard,
                   svBitVecVal *y_llr, int *syn_phase, svBit *syn_stb, svBit *irq,
                   svBitVecVal *taps, int *taps_ep) {
  int8_t adc[4][ZR_MAX_SMPS];
  const svBitVecVal *lanes_in[4] = {xi, xq, yi, yq};
  memset(adc, 0, sizeof adc);
  for (int c = 0; c < 4; c++)
    for (int s = 0; s < 2 * model.lanes; s++) adc[c][s] = int8_t(get_bits(lanes_in[c], 8 * s, 8));

  zr_model_out &out = model.out;
  memset(&out, 0, sizeof out);
  model.fn_step(model.model, adc, &out);

  *fec_vld = out.fec_vld ? 1 : 0;
  put_bits(fec_idx, 0, 32, uint32_t(out.fec_idx));
  put_bits(fec_idx, 32, 32, uint32_t(out.fec_idx >> 32));
  svBitVecVal *hard[2] = {x_hard, y_hard};
  svBitVecVal *llr[2] = {x_llr, y_llr};
  for (int p = 0; p < 2; p++) {
    for (int j = 0; j < ZR_MAX_LANES; j++) {
      put_bits(hard[p], 4 * j, 4, uint32_t(out.hard[p][j]));
      for (int i = 0; i < 4; i++) put_bits(llr[p], 24 * j + 6 * i, 6, uint32_t(out.llr[p][j][i]));
    }
  }
  *syn_phase = out.syn_phase;
  *syn_stb = out.syn_stb ? 1 : 0;
  *irq = out.irq ? 1 : 0;
  for (int c = 0; c < ZR_NCOEF; c++) {
    put_bits(taps, 32 * c, 16, uint16_t(out.taps[c][0]));
    put_bits(taps, 32 * c + 16, 16, uint16_t(out.taps[c][1]));
  }
  *taps_ep = out.taps_ep;
}

// Open a named channel of the set file through the channel library
int tb_chan_open(const char *lib_path, const char *set_path, const char *name,
                 const char *overrides, int lanes) {
  chan.lib = dlopen(lib_path, RTLD_NOW | RTLD_LOCAL);
  if (!chan.lib) {
    fprintf(stderr, "ERROR: cannot load the channel model %s: %s\n", lib_path, dlerror());
    return -1;
  }
  chan.fn_open = (zr_chan * (*)(const char *, const char *, const char *, int))
      need_symbol(chan.lib, "zr_chan_open");
  chan.fn_free = (void (*)(zr_chan *))need_symbol(chan.lib, "zr_chan_free");
  chan.fn_beat = (void (*)(zr_chan *, double, int8_t[4][ZR_CHAN_MAX_SMPS]))need_symbol(
      chan.lib, "zr_chan_beat");
  chan.fn_set_los = (void (*)(zr_chan *, int))need_symbol(chan.lib, "zr_chan_set_los");
  chan.fn_set_switch = (int (*)(zr_chan *, int, int64_t))need_symbol(chan.lib, "zr_chan_set_switch");
  chan.fn_tx_pos = (double (*)(const zr_chan *))need_symbol(chan.lib, "zr_chan_tx_pos");
  chan.fn_tx = (int (*)(const zr_chan *, int64_t, int, int *, int *))need_symbol(chan.lib, "zr_chan_tx");
  chan.fn_scale = (double (*)(const zr_chan *))need_symbol(chan.lib, "zr_chan_scale");
  if (!chan.fn_open || !chan.fn_free || !chan.fn_beat || !chan.fn_set_los || !chan.fn_set_switch ||
      !chan.fn_tx_pos || !chan.fn_tx || !chan.fn_scale)
    return -1;
  chan.chan = chan.fn_open(set_path, name, overrides, lanes);
  if (!chan.chan) {
    fprintf(stderr, "ERROR: channel %s not opened from %s\n", name, set_path);
    return -1;
  }

  // keep the channel's Es/N0 for the outcome checks, overrides applied
  auto fn_find = (int (*)(const char *, const char *, zr_chan_cfg *))need_symbol(
      chan.lib, "zr_chan_set_find");
  auto fn_cfg_set = (int (*)(zr_chan_cfg *, const char *, const char *))need_symbol(
      chan.lib, "zr_chan_cfg_set");
  zr_chan_cfg cfg;
  if (!fn_find || !fn_cfg_set || fn_find(set_path, name, &cfg) != 0) return -1;
  std::string words = overrides ? overrides : "";
  size_t pos = 0;
  while (pos < words.size()) {
    size_t end = words.find(' ', pos);
    if (end == std::string::npos) end = words.size();
    std::string word = words.substr(pos, end - pos);
    size_t eq = word.find('=');
    if (eq != std::string::npos)
      fn_cfg_set(&cfg, word.substr(0, eq).c_str(), word.substr(eq + 1).c_str());
    pos = end + 1;
  }
  chan.snr_db = cfg.snr_db;
  return 0;
}

double tb_chan_snr_db() { return chan.snr_db; }

// Next beat of the channel at the synthesizer's unwrapped phase
void tb_chan_beat(double phase_samples, int lanes, svBitVecVal *xi, svBitVecVal *xq,
                  svBitVecVal *yi, svBitVecVal *yq, double *tx_pos) {
  int8_t adc[4][ZR_CHAN_MAX_SMPS];
  svBitVecVal *lanes_out[4] = {xi, xq, yi, yq};
  chan.fn_beat(chan.chan, phase_samples, adc);
  for (int c = 0; c < 4; c++) {
    for (int s = 0; s < 2 * lanes; s++) put_bits(lanes_out[c], 8 * s, 8, uint8_t(adc[c][s]));
    clear_unused(lanes_out[c], lanes);
  }
  *tx_pos = chan.fn_tx_pos(chan.chan);
}

void tb_chan_set_los(int los) { chan.fn_set_los(chan.chan, los); }

int tb_chan_set_switch(int fmt, long long k) { return chan.fn_set_switch(chan.chan, fmt, k); }

// Uniform random samples
void tb_noise_seed(int seed) {
  noise_state = 0x9e3779b97f4a7c15ull ^ uint64_t(uint32_t(seed)) * 0x2545f4914f6cdd1dull;
  if (!noise_state) noise_state = 1;
}

void tb_noise_beat(int lanes, int amplitude, svBitVecVal *xi, svBitVecVal *xq, svBitVecVal *yi,
                   svBitVecVal *yq) {
  svBitVecVal *lanes_out[4] = {xi, xq, yi, yq};
  for (int c = 0; c < 4; c++) {
    for (int s = 0; s < 2 * lanes; s++) {
      int value = int(noise_next() % uint32_t(2 * amplitude + 1)) - amplitude;
      put_bits(lanes_out[c], 8 * s, 8, uint8_t(value));
    }
    clear_unused(lanes_out[c], lanes);
  }
}

// Remember where input beat b sat on the transmitter's symbol grid
void tb_score_beat(long long beat, double tx_pos) {
  if (beat < 0) return;
  if (size_t(beat) >= beat_tx_pos.size()) beat_tx_pos.resize(size_t(beat) + 1, NAN);
  beat_tx_pos[size_t(beat)] = tx_pos;
}

// Keep one equalized beat (carrier-recovered Q2.9 symbols) for scoring
void tb_score_symbols(long long index, int lanes, const svBitVecVal *xi, const svBitVecVal *xq,
                      const svBitVecVal *yi, const svBitVecVal *yq) {
  for (int j = 0; j < lanes; j++) {
    Scored s;
    s.index = index + j;
    s.z[0][0] = sign_extend(get_bits(xi, 12 * j, 12), 12) / 512.0;
    s.z[0][1] = sign_extend(get_bits(xq, 12 * j, 12), 12) / 512.0;
    s.z[1][0] = sign_extend(get_bits(yi, 12 * j, 12), 12) / 512.0;
    s.z[1][1] = sign_extend(get_bits(yq, 12 * j, 12), 12) / 512.0;
    scored.push_back(s);
  }
  while (scored.size() > kScoreKeep) scored.pop_front();
}

void tb_score_clear() { scored.clear(); }

}  // extern "C"

namespace {

/*
 * Output SNR over the last count symbols, in dB, per polarization. The
 * symbols are matched to the transmitted ones after resolving the delay,
 * the polarization order and the quadrant, which the block leaves open. The
 * quadrant is chosen per block of 64 symbols, so a cycle slip costs only its
 * own block, and the number of quadrant changes is returned as slips. Blocks
 * without a scored symbol keep the quadrant of the block before. The gain is
 * the real least-squares amplitude against the nominal levels. With
 * kScoreQam or kScoreQpsk, a symbol is taken only when both polarizations
 * were sent in that format and, for a symbol of the FEC port, zr_dmap
 * demapped it in that format. used and clipped count the symbols taken and
 * those among them with a saturated LLR, at the best delay. Returns 0, or -1
 * when nothing could be matched.
 */
int score_symbols(const std::deque<Scored> &scored, ScoreSet set, int count, int lanes,
                  double *snr_x, double *snr_y, int *delay, int *swap, int *slips_x, int *slips_y,
                  double *gain_x, double *gain_y, int *used_best, int *clipped_best) {
  const int kBlock = 64;
  *snr_x = *snr_y = -99.0;
  *gain_x = *gain_y = 0.0;
  *delay = *swap = *slips_x = *slips_y = 0;
  *used_best = *clipped_best = 0;
  if (!chan.chan || scored.size() < size_t(count) || count <= 0) return -1;
  size_t first = scored.size() - size_t(count);
  size_t blocks = (size_t(count) + kBlock - 1) / kBlock;
  double best_total = 1e300;

  for (int shift = -16; shift <= 16; shift++) {
    // err[block][out_pol][tx_pol][quadrant]
    std::vector<double> err(blocks * 16, 0.0);
    std::vector<double> corr(blocks * 16, 0.0);
    std::vector<int> filled(blocks, 0);
    double pow[2][2] = {};
    size_t used = 0;
    size_t clipped = 0;
    for (size_t i = first; i < scored.size(); i++) {
      const Scored &s = scored[i];
      size_t block = (i - first) / kBlock;
      int64_t beat = s.index / lanes;
      int lane = int(s.index % lanes);
      if (beat >= int64_t(beat_tx_pos.size()) || std::isnan(beat_tx_pos[size_t(beat)])) continue;
      int64_t k = int64_t(std::llround(beat_tx_pos[size_t(beat)] + lane)) + shift;
      int tx[2][2];
      int fmt[2];
      fmt[0] = chan.fn_tx(chan.chan, k, 0, &tx[0][0], &tx[0][1]);
      fmt[1] = chan.fn_tx(chan.chan, k, 1, &tx[1][0], &tx[1][1]);
      if (fmt[0] < 0 || fmt[1] < 0) continue;
      bool qpsk = fmt[0] == ZR_CHAN_QPSK && fmt[1] == ZR_CHAN_QPSK;
      bool qam = fmt[0] != ZR_CHAN_QPSK && fmt[1] != ZR_CHAN_QPSK;
      if (set == kScoreQam && (!qam || s.fmt == ZR_CHAN_QPSK)) continue;
      if (set == kScoreQpsk && (!qpsk || (s.fmt >= 0 && s.fmt != ZR_CHAN_QPSK))) continue;
      used++;
      if (s.clipped) clipped++;
      filled[block]++;
      for (int out_pol = 0; out_pol < 2; out_pol++)
        for (int tx_pol = 0; tx_pol < 2; tx_pol++) {
          double level = (fmt[tx_pol] == ZR_CHAN_QPSK) ? 0.559 : 0.25;
          double ti = level * tx[tx_pol][0];
          double tq = level * tx[tx_pol][1];
          pow[out_pol][tx_pol] += ti * ti + tq * tq;
          double zi = s.z[out_pol][0];
          double zq = s.z[out_pol][1];
          for (int q = 0; q < 4; q++) {
            // rotate the output by a quarter turn per step back onto the transmitter
            err[block * 16 + size_t(out_pol * 8 + tx_pol * 4 + q)] +=
                (zi - ti) * (zi - ti) + (zq - tq) * (zq - tq);
            corr[block * 16 + size_t(out_pol * 8 + tx_pol * 4 + q)] += zi * ti + zq * tq;
            double t = zi;
            zi = zq;
            zq = -t;
          }
        }
    }
    if (used == 0) continue;
    for (int sw = 0; sw < 2; sw++) {
      double e[2] = {0, 0};
      double c[2] = {0, 0};
      int changes[2] = {0, 0};
      for (int out_pol = 0; out_pol < 2; out_pol++) {
        int tx_pol = out_pol ^ sw;
        int last_q = -1;
        for (size_t b = 0; b < blocks; b++) {
          if (!filled[b]) continue;
          const double *row = &err[b * 16 + size_t(out_pol * 8 + tx_pol * 4)];
          int q_best = 0;
          for (int q = 1; q < 4; q++)
            if (row[q] < row[q_best]) q_best = q;
          if (last_q >= 0 && q_best != last_q) changes[out_pol]++;
          last_q = q_best;
          e[out_pol] += row[q_best];
          c[out_pol] += corr[b * 16 + size_t(out_pol * 8 + tx_pol * 4 + q_best)];
        }
      }
      if (e[0] + e[1] < best_total) {
        best_total = e[0] + e[1];
        *delay = shift;
        *swap = sw;
        *slips_x = changes[0];
        *slips_y = changes[1];
        *snr_x = 10.0 * std::log10(pow[0][sw] / std::max(e[0], 1e-30));
        *snr_y = 10.0 * std::log10(pow[1][1 ^ sw] / std::max(e[1], 1e-30));
        *gain_x = c[0] / std::max(pow[0][sw], 1e-30);
        *gain_y = c[1] / std::max(pow[1][1 ^ sw], 1e-30);
        *used_best = int(used);
        *clipped_best = int(clipped);
      }
    }
  }
  return (best_total >= 1e300) ? -1 : 0;
}

}  // namespace

extern "C" {

int tb_score_snr(int count, int lanes, double *snr_x, double *snr_y, int *delay, int *swap,
                 int *slips_x, int *slips_y) {
  double gain_x;
  double gain_y;
  int used;
  int clipped;
  return score_symbols(scored, kScoreAll, count, lanes, snr_x, snr_y, delay, swap, slips_x,
                       slips_y, &gain_x, &gain_y, &used, &clipped);
}

/*
 * Keep one FEC beat as symbols rebuilt from the port, each lane with the
 * format and the LLR scale S that zr_dmap applied to it. A 16QAM axis takes
 * its sign from the hard sign bit and its magnitude from the amplitude LLR,
 * which is floor((Lam S + 1024) / 2048) with Lam = 4 |X| - 1024, so the
 * middle of its interval is |X| = 512 LLR / S + 256. At the reset scale (S =
 * 32) that is within 8 LSB up to |x| = 1.45, where the LLR saturates. A QPSK
 * axis has only its sign LLR, with Lam = 9 X, so X = 2048 LLR / (9 S). At S =
 * 13 that is within 9 LSB up to |x| = 1.06, and at the scale the monitor
 * estimates for 18 dB (about 32) the LLR saturates below the QPSK level, so
 * a saturated LLR marks the symbol as clipped.
 */
void tb_fec_beat(long long index, int lanes, const svBitVecVal *scales, const svBitVecVal *fmts,
                 const svBitVecVal *x_hard, const svBitVecVal *x_llr, const svBitVecVal *y_hard,
                 const svBitVecVal *y_llr) {
  const svBitVecVal *hard[2] = {x_hard, y_hard};
  const svBitVecVal *llr[2] = {x_llr, y_llr};
  for (int j = 0; j < lanes; j++) {
    Scored s;
    s.index = index + j;
    s.fmt = get_bits(fmts, j, 1) ? ZR_CHAN_16QAM : ZR_CHAN_QPSK;
    double scale = std::max(get_bits(scales, 8 * j, 8), 1);
    for (int p = 0; p < 2; p++) {
      int bits = get_bits(hard[p], 4 * j, 4);
      for (int axis = 0; axis < 2; axis++) {
        if (s.fmt == ZR_CHAN_QPSK) {
          int sign = sign_extend(get_bits(llr[p], 24 * j + 6 * (2 * axis), 6), 6);
          s.z[p][axis] = 4.0 * sign / (9.0 * scale);
          if (sign >= 31 || sign <= -31) s.clipped = true;
          continue;
        }
        int amp = sign_extend(get_bits(llr[p], 24 * j + 6 * (2 * axis + 1), 6), 6);
        double mag = (512.0 * amp / scale + 256.0) / 512.0;
        if (mag < 0.0) mag = 0.0;
        s.z[p][axis] = ((bits >> (2 * axis)) & 1) ? -mag : mag;
      }
    }
    fec_scored.push_back(s);
  }
  while (fec_scored.size() > kScoreKeep) fec_scored.pop_front();
}

// Output SNR of the FEC port over the last count symbols, of the 16QAM
// symbols (qpsk 0) or of the QPSK symbols (qpsk 1)
int tb_fec_snr(int count, int lanes, int qpsk, double *snr_x, double *snr_y, int *delay,
               int *swap, int *changes_x, int *changes_y, double *gain_x, double *gain_y,
               int *used, int *clipped) {
  return score_symbols(fec_scored, qpsk ? kScoreQpsk : kScoreQam, count, lanes, snr_x, snr_y,
                       delay, swap, changes_x, changes_y, gain_x, gain_y, used, clipped);
}

}  // extern "C"
