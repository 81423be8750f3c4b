// Port access and stimulus helpers for the carrier unit testbenches
#ifndef TB_UTIL_H
#define TB_UTIL_H

#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <random>
#include <type_traits>

#include "verilated.h"

namespace tbutil {

template <typename T>
static typename std::enable_if<std::is_integral<T>::value>::type put(T &dest, int lsb, int width,
                                                                      uint64_t value) {
  const uint64_t mask = (width >= 64) ? ~uint64_t(0) : ((uint64_t(1) << width) - 1);
  uint64_t word = uint64_t(dest);
  word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
  dest = T(word);
}

template <std::size_t N>
static void put(VlWide<N> &dest, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    const uint32_t one = uint32_t((value >> i) & 1);
    dest[bit / 32] = (dest[bit / 32] & ~(1u << (bit % 32))) | (one << (bit % 32));
  }
}

template <typename T>
static typename std::enable_if<std::is_integral<T>::value, uint64_t>::type get(const T &src,
                                                                               int lsb,
                                                                               int width) {
  const uint64_t mask = (width >= 64) ? ~uint64_t(0) : ((uint64_t(1) << width) - 1);
  return (uint64_t(src) >> lsb) & mask;
}

template <std::size_t N>
static uint64_t get(const VlWide<N> &src, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    value |= uint64_t((src[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

static inline int sext(uint64_t value, int bits) {
  const uint64_t sign = uint64_t(1) << (bits - 1);
  value &= (sign << 1) - 1;
  return int(int64_t(value ^ sign) - int64_t(sign));
}

// symbol source with a carrier offset, quantized to Q2.9
struct Source {
  std::mt19937 rng;
  int fmt = 1;          // 0 QPSK, 1 16QAM
  double freq = 0.0;    // turns per symbol
  double phase = 0.0;   // turns
  double noise = 0.0;   // standard deviation per axis
  explicit Source(uint32_t seed) : rng(seed) {}

  std::complex<double> symbol() {
    if (fmt == 0) {
      const double level = 0.559;
      return {(rng() & 1) ? level : -level, (rng() & 1) ? level : -level};
    }
    static const double levels[4] = {-0.75, -0.25, 0.25, 0.75};
    return {levels[rng() & 3], levels[rng() & 3]};
  }

  static int quantize(double value) {
    long q = std::lround(std::floor(value * 512.0 + 0.5));
    return int(q > 2047 ? 2047 : (q < -2048 ? -2048 : q));
  }

  // next received sample; tx gets the clean symbol
  void next(std::complex<double> &tx, int &re, int &im) {
    std::normal_distribution<double> gauss(0.0, 1.0);
    tx = symbol();
    std::complex<double> rx = tx * std::polar(1.0, 2.0 * M_PI * phase);
    phase += freq;
    phase -= std::floor(phase);
    if (noise > 0.0) rx += std::complex<double>(noise * gauss(rng), noise * gauss(rng));
    re = quantize(rx.real());
    im = quantize(rx.imag());
  }
};

static inline double wrap_turn(double turn) { return turn - std::floor(turn + 0.5); }

}  // namespace tbutil

#endif
