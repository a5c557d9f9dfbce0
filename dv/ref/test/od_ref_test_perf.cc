// Throughput of the model: a hardware loop over a FIR-like body (dual load, MAC, SIMD,
// address-register load, integer ALU, compare, predicated instruction, RVC) must step at least
// two million instructions per second on one core.
#include <chrono>
#include <ctime>

#include "od_ref_test.h"

using namespace odt;
using namespace odt::dsp;

TEST_CASE(perf_steps_per_second) {
  Rig t;
  const uint32_t iterations = 500000;
  t.m.set_gpr(4, iterations);
  t.m.set_csr(0x810, 0x00020000u);  // a0 in X DTCM, m0 = 4, modulo over 256 bytes
  t.m.set_csr(0x818, 4);
  t.m.set_csr(0x820, 0x00020000u);
  t.m.set_csr(0x828, 256);
  t.m.set_csr(0x811, 0x00030000u);  // a1 in Y DTCM, m1 = 4, linear wrap by modulo
  t.m.set_csr(0x819, 4);
  t.m.set_csr(0x821, 0x00030000u);
  t.m.set_csr(0x829, 256);
  t.m.set_csr(0x812, 0x00020100u);
  t.op(lpsetup(0, 4, 34));             // 0: body [4, 34)
  t.op(dload(10, 11, 0, 1));           // 4
  t.op(mac(MACS, 0, 10, 11, true));    // 8
  t.op(simd(0, 2, 12, 10, 11));        // 12
  t.op(arld(LW, 13, 2, IDXI, 1));      // 16
  t.op(rv::addi(14, 14, 1));           // 20
  t.op(cmp(1, 2, 14, 4));              // 24
  t.op(simd(0, 0, 15, 12, 13, PS(1))); // 28
  t.c(0x0285);                         // 32: c.addi x5, 1 (last, ends at 34)
  t.c(0x0001);                         // 34
  const uint64_t n = 1 + 8ull * iterations;
  // Processor time of this process, not wall-clock time: the check is of the model's speed,
  // not of the load that other jobs put on the machine.
  const std::clock_t t0 = std::clock();
  for (uint64_t k = 0; k < n; ++k) t.m.step(0);
  const std::clock_t t1 = std::clock();
  const double s = static_cast<double>(t1 - t0) / CLOCKS_PER_SEC;
  const double rate = static_cast<double>(n) / s;
  std::printf("  perf: %.1f million instructions per second\n", rate / 1e6);
  CHECK_EQ(t.m.pc(), 34u);
  CHECK_EQ(t.m.gpr(5), iterations);
  CHECK_EQ(t.m.gpr(14), iterations);
  CHECK(rate >= 2.0e6);
}
