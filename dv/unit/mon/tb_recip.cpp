// zr_recip unit test against floor(2^POW / den)
#include <cstdint>
#include <cstdio>
#include <random>

#include "Vzr_recip.h"
#include "verilated.h"

static const int kQuoW = 32;
static const int kPow = 63;

static uint64_t reference(uint64_t den) {
  const unsigned __int128 top = (unsigned __int128)1 << kPow;
  const uint64_t full = (kQuoW == 64) ? ~0ull : ((1ull << kQuoW) - 1);
  if (den == 0) return full;
  unsigned __int128 q = top / den;
  return q > full ? full : (uint64_t)q;
}

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Vzr_recip dut;
  std::mt19937_64 rng(5);
  int errors = 0;
  int cases = 0;

  auto tick = [&]() {
    dut.clk = 0;
    dut.eval();
    dut.clk = 1;
    dut.eval();
  };

  // Reset clears quo, busy and done, which then stay 0 until a start
  auto check_idle = [&](const char *when, int cycle) {
    if (dut.busy || dut.done || dut.quo != 0) {
      if (errors++ < 10)
        std::printf("recip: %s, cycle %d: busy %d done %d quo %llu, expected all 0\n", when,
                    cycle, dut.busy, dut.done, (unsigned long long)dut.quo);
    }
  };

  // Run one quotient from a start in the current cycle
  auto run_one = [&](uint64_t den, const char *when) {
    dut.den = (uint32_t)den;
    dut.start = 1;
    tick();
    dut.start = 0;
    int cycles = 0;
    while (!dut.done && cycles < 40) {
      tick();
      ++cycles;
    }
    if (!dut.done || cycles != kQuoW / 2 || (uint64_t)dut.quo != reference(den)) {
      if (errors++ < 10)
        std::printf("recip: %s: den %llu done %d after %d cycles, quo %llu expected %llu\n",
                    when, (unsigned long long)den, dut.done, cycles,
                    (unsigned long long)dut.quo, (unsigned long long)reference(den));
    }
  };

  std::printf("recip: checking the outputs in and after reset\n");
  dut.rst_n = 0;
  dut.start = 0;
  dut.den = 0;
  tick();
  check_idle("in reset", 0);
  dut.rst_n = 1;
  for (int c = 0; c < 2 * kQuoW; ++c) {
    tick();
    check_idle("idle after reset", c + 1);
  }

  std::printf("recip: checking quotients and the cycle count\n");
  for (int n = 0; n < 20000; ++n) {
    uint64_t den;
    int pick = n % 4;
    if (pick == 0) den = rng() & 0xFFFFFFFFull;
    else if (pick == 1) den = (rng() & 0x7FFFFFFFull) | 0x80000000ull;
    else if (pick == 2) den = rng() & ((1ull << (rng() % 33)) - 1);
    else den = (1ull << 31) + (rng() % 5) - 2;
    dut.den = (uint32_t)den;
    dut.start = 1;
    tick();
    dut.start = 0;
    int cycles = 0;
    while (!dut.done && cycles < 40) {
      if (!dut.busy && cycles > 0) break;
      tick();
      ++cycles;
    }
    // done must rise exactly QUO_W / 2 + 1 cycles after the start cycle
    if (!dut.done || cycles != kQuoW / 2) {
      if (errors++ < 10) std::printf("recip: den %llu done after %d cycles\n",
                                     (unsigned long long)den, cycles);
    }
    uint64_t want = reference(den);
    if ((uint64_t)dut.quo != want) {
      if (errors++ < 10)
        std::printf("recip: den %llu quo %llu expected %llu\n", (unsigned long long)den,
                    (unsigned long long)dut.quo, (unsigned long long)want);
    }
    ++cases;
  }

  // restart while busy
  dut.den = 3;
  dut.start = 1;
  tick();
  dut.start = 0;
  tick();
  tick();
  dut.den = 0x90000000u;
  dut.start = 1;
  tick();
  dut.start = 0;
  for (int c = 0; c < kQuoW / 2; ++c) tick();
  if (!dut.done || (uint64_t)dut.quo != reference(0x90000000ull)) {
    ++errors;
    std::printf("recip: restart while busy gave %llu\n", (unsigned long long)dut.quo);
  }

  // Reset in mid-computation, then idle
  std::printf("recip: checking a reset while busy and a start right after reset\n");
  dut.den = 0x12345u;
  dut.start = 1;
  tick();
  dut.start = 0;
  for (int c = 0; c < 5; ++c) tick();
  dut.rst_n = 0;
  dut.eval();
  check_idle("in reset while busy", 0);
  tick();
  check_idle("in reset while busy", 1);
  dut.rst_n = 1;
  for (int c = 0; c < 2 * kQuoW; ++c) {
    tick();
    check_idle("idle after a reset while busy", c + 1);
  }

  // Start in the first cycle after reset ends
  dut.rst_n = 0;
  tick();
  dut.rst_n = 1;
  run_one(0x0F0F0F0Full, "start in the first cycle after reset");
  for (int c = 0; c < 2 * kQuoW; ++c) tick();
  if (dut.busy || dut.done || (uint64_t)dut.quo != reference(0x0F0F0F0Full)) {
    ++errors;
    std::printf("recip: quo %llu not held after done\n", (unsigned long long)dut.quo);
  }

  std::printf("recip: %d cases, %d errors\n", cases, errors);
  if (errors == 0) std::printf("TEST PASS recip\n");
  else std::printf("TEST FAIL recip\n");
  return errors != 0;
}
