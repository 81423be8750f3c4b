// zr_cordic unit testbench

#include <cmath>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>

#include "Vzr_cordic.h"
#include "back_ref.h"
#include "verilated.h"

static const uint64_t kWatchdog = 200000;
static const int kInW = 27;
static const int kLatency = 17;
static const int kBound = 2;

struct Vector {
  int64_t x, y;
  int tag;
};

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::randReset(2);
  std::unique_ptr<Vzr_cordic> top(new Vzr_cordic);
  uint64_t cycle = 0;
  auto clock = [&]() {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    if (++cycle > kWatchdog) {
      std::printf("cordic: watchdog expired\nTEST FAIL\n");
      std::exit(1);
    }
  };

  // vectors: random angles at log-uniform magnitudes, then axes and the half-turn boundary
  std::mt19937_64 rng(5);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::deque<Vector> vectors;
  const double limit = std::ldexp(1.0, kInW - 1) - 1.0;
  for (int i = 0; i < 60000; i++) {
    const double mag = std::ldexp(1.0, 12) * std::pow(2.0, unit(rng) * 14.0);
    const double ang = unit(rng) * 2.0 * M_PI;
    double x = std::round(mag * std::cos(ang)), y = std::round(mag * std::sin(ang));
    x = std::max(-limit, std::min(limit, x));
    y = std::max(-limit, std::min(limit, y));
    vectors.push_back({int64_t(x), int64_t(y), int(rng() & 31)});
  }
  for (int64_t m : {int64_t(4096), int64_t(1) << 20, (int64_t(1) << 26) - 1}) {
    const int64_t edge[][2] = {{m, 0}, {0, m}, {-m, 0}, {0, -m}, {m, m}, {-m, m}, {-m, -m},
                               {m, -m}, {-m, 1}, {-m, -1}};
    for (auto &v : edge) vectors.push_back({v[0], v[1], 3});
  }
  vectors.push_back({-(int64_t(1) << 26), -(int64_t(1) << 26), 1});

  top->rst_n = 0;
  top->cordic_flush = 0;
  top->cordic_in_vld = 0;
  for (int i = 0; i < 3; i++) clock();
  top->rst_n = 1;

  std::printf("cordic: %zu vectors through the pipeline\n", vectors.size());
  std::deque<Vector> flight;
  int exact_errors = 0, bound_errors = 0, tag_errors = 0, checked = 0;
  int worst = 0;
  size_t next = 0;
  while (checked < int(vectors.size())) {
    if (next < vectors.size()) {
      const Vector &v = vectors[next++];
      top->cordic_in_vld = 1;
      top->cordic_in_x = uint32_t(v.x) & ((1u << kInW) - 1);
      top->cordic_in_y = uint32_t(v.y) & ((1u << kInW) - 1);
      top->cordic_in_tag = v.tag;
      flight.push_back(v);
    } else {
      top->cordic_in_vld = 0;
    }
    clock();
    if (!top->cordic_out_vld) continue;
    const Vector v = flight.front();
    flight.pop_front();
    checked++;
    const int got = top->cordic_out_angle;
    if (got != backref::cordic(v.x, v.y)) {
      if (exact_errors++ < 5)
        std::printf("cordic: (%lld, %lld) gives %d, reference %d\n", (long long)v.x, (long long)v.y, got,
                    backref::cordic(v.x, v.y));
    }
    if (int(top->cordic_out_tag) != v.tag) tag_errors++;
    const double ideal = std::atan2(double(v.y), double(v.x)) / (2.0 * M_PI) * 65536.0;
    double diff = double(int16_t(got)) - ideal;
    diff -= 65536.0 * std::floor(diff / 65536.0 + 0.5);
    const int err = int(std::fabs(std::round(diff)));
    if (std::fabs(diff) > kBound + 0.5) {
      if (bound_errors++ < 5)
        std::printf("cordic: (%lld, %lld) gives %d, ideal %.2f\n", (long long)v.x, (long long)v.y,
                    int16_t(got), ideal);
    }
    if (err > worst) worst = err;
    if (checked % 20000 == 0) std::printf("cordic: %d vectors checked\n", checked);
  }
  std::printf("cordic: bit-exact mismatches %d, tag mismatches %d\n", exact_errors, tag_errors);
  std::printf("cordic: worst error %d LSB of 2^-16 turn against atan2 (bound %d)\n", worst, kBound);

  // a flush drops every result in flight
  for (int i = 0; i < 5; i++) {
    top->cordic_in_vld = 1;
    clock();
  }
  top->cordic_in_vld = 0;
  top->cordic_flush = 1;
  clock();
  top->cordic_flush = 0;
  int leaked = 0;
  for (int i = 0; i < kLatency + 3; i++) {
    clock();
    leaked += top->cordic_out_vld;
  }
  std::printf("cordic: %d results left the pipeline after a flush\n", leaked);

  top->final();
  if (exact_errors || bound_errors || tag_errors || leaked) {
    std::printf("TEST FAIL\n");
    return 1;
  }
  std::printf("TEST PASS\n");
  return 0;
}
