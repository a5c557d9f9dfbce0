// Unit test of od_alu, od_mul and od_div (through od_exec_tb) against exec_ref, the model written
// from doc/isa.rst. Directed corner operands and random operands on a fixed seed; the pipeline
// controls of od_mul and od_div are driven with random holds, kills, cancels and a reset in
// flight; registers start from random values. Prints failures and ends with the line
// "N passed, M failed". Usage: exec_test [seed]
#include <climits>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <vector>

#include "Vod_exec_tb.h"
#include "exec_ref.h"
#include "verilated.h"

namespace {

constexpr int kDivCycles = 34;      // od_pkg::DIV_CYCLES, from doc/exec.rst
constexpr int kMaxPrinted = 40;

class Bench {
 public:
  explicit Bench(uint32_t seed) : ctx_(new VerilatedContext), rng_(seed) {
    ctx_->randReset(2);
    ctx_->randSeed(static_cast<int>(seed));
    dut_.reset(new Vod_exec_tb(ctx_.get()));
    idle_inputs();
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    dut_->eval();
    cycle();
    cycle();
    dut_->rst_ni = 1;
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  void check(bool ok, const char *what, uint32_t a, uint32_t b, uint32_t got, uint32_t exp) {
    if (ok) {
      ++pass_;
      return;
    }
    ++fail_;
    if (printed_++ < kMaxPrinted) {
      std::printf("FAIL %s a=%08x b=%08x got=%08x exp=%08x\n", what, a, b, got, exp);
    }
  }

  uint32_t rnd() { return static_cast<uint32_t>(rng_()); }
  uint32_t below(uint32_t n) { return rnd() % n; }

  // Operand with structure: uniform, lane boundary values, or small magnitudes
  uint32_t operand() {
    static const uint32_t kLane16[] = {0x0000, 0x0001, 0x7FFF, 0x8000, 0x8001, 0xFFFF, 0x7FFE};
    static const uint32_t kLane8[] = {0x00, 0x01, 0x7F, 0x80, 0x81, 0xFF, 0x7E};
    switch (below(4)) {
      case 0: return rnd();
      case 1: return (kLane16[below(7)] << 16) | kLane16[below(7)];
      case 2: {
        uint32_t v = 0;
        for (int k = 0; k < 4; ++k) v |= kLane8[below(7)] << (8 * k);
        return v;
      }
      default: {
        uint32_t v = below(512);
        return below(2) ? v : (0u - v);
      }
    }
  }

  // --------------------------------------------------------------------------------------------
  // ALU: combinational, checked after eval
  // --------------------------------------------------------------------------------------------
  void alu_vector(int op, uint32_t a, uint32_t b) {
    dut_->alu_code_i = static_cast<uint8_t>(op);
    dut_->alu_a_i = a;
    dut_->alu_b_i = b;
    dut_->eval();
    exec_ref::AluResult exp = exec_ref::alu(op, a, b);
    char what[64];
    std::snprintf(what, sizeof what, "ALU %s result", exec_ref::alu_op_name(op));
    check(dut_->alu_code_ok_o && dut_->alu_result_o == exp.value, what, a, b,
          dut_->alu_result_o, exp.value);
    std::snprintf(what, sizeof what, "ALU %s cmp", exec_ref::alu_op_name(op));
    check(dut_->alu_cmp_o == exp.cmp, what, a, b, dut_->alu_cmp_o, exp.cmp);
    std::snprintf(what, sizeof what, "ALU %s sat", exec_ref::alu_op_name(op));
    check(dut_->alu_sat_o == exp.sat, what, a, b, dut_->alu_sat_o, exp.sat);
  }

  void test_alu() {
    static const uint32_t kCorner[] = {
        0x00000000, 0x00000001, 0xFFFFFFFF, 0x7FFFFFFF, 0x80000000, 0x80000001, 0x00007FFF,
        0x00008000, 0x0000FFFF, 0xFFFF0000, 0x7FFF7FFF, 0x80008000, 0x80007FFF, 0x7FFF8000,
        0x7F7F7F7F, 0x80808080, 0x7F807F80, 0x01010101, 0xFEFEFEFE, 0x12345678, 0xDEADBEEF,
        0x0000001F, 0x00000010, 0x0000000F, 0x00001010, 0x00000810, 0x00001F01, 0xFFFF1F1F,
        0x00003FFF, 0xFFFFC000, 0x0000007F, 0xFFFFFF80, 0x00000080, 0xFFFFFF7F};
    for (int op = 0; op < exec_ref::NUM_ALU_OPS; ++op) {
      for (uint32_t a : kCorner) {
        for (uint32_t b : kCorner) alu_vector(op, a, b);
      }
      for (int i = 0; i < 4000; ++i) alu_vector(op, operand(), operand());
      // every shift amount, clip/quantize width and bit-field length with structured a
      for (uint32_t n = 0; n < 32; ++n) {
        for (int i = 0; i < 24; ++i) {
          uint32_t a = i < 8 ? kCorner[below(sizeof kCorner / sizeof kCorner[0])] : operand();
          alu_vector(op, a, n | (rnd() & ~31u));
        }
      }
    }
    // rounding shifts and quantization around the lane limits: a = t * 2^n + f for t near the
    // 8-bit and 16-bit limits and f around the rounding point
    static const int64_t kLimit[] = {-32770, -32769, -32768, -32767, -130, -129, -128, -127, -1,
                                     0, 1, 126, 127, 128, 129, 32766, 32767, 32768, 32769};
    for (int op : {exec_ref::QNT8, exec_ref::QNT16, exec_ref::SRAR, exec_ref::SRA}) {
      for (uint32_t n = 0; n < 32; ++n) {
        int64_t half = n ? (1ll << (n - 1)) : 0;
        for (int64_t t : kLimit) {
          for (int64_t f : {int64_t{0}, half - 1, half, half + 1, 2 * half - 1}) {
            if (f < 0) continue;
            int64_t v = t * (1ll << n) + f;
            if (v < INT32_MIN || v > INT32_MAX) continue;
            alu_vector(op, static_cast<uint32_t>(v), n);
          }
        }
      }
    }
    // bit fields: every pos and len
    for (int op : {exec_ref::BFEXT, exec_ref::BFEXTU, exec_ref::BFINS}) {
      for (uint32_t pos = 0; pos < 32; ++pos) {
        for (uint32_t len = 0; len < 32; ++len) {
          for (int i = 0; i < 6; ++i) {
            uint32_t b = (rnd() & 0xFFFF0000u) | (rnd() & 0xE0E0u) | (pos << 8) | len;
            alu_vector(op, operand(), b);
          }
        }
      }
    }
  }

  // --------------------------------------------------------------------------------------------
  // Multiplier: random stream with holds, bubbles and E2 kills
  // --------------------------------------------------------------------------------------------
  void test_mul() {
    static const uint32_t kCorner[] = {0x00000000, 0x00000001, 0xFFFFFFFF, 0x7FFFFFFF,
                                       0x80000000, 0x80000001, 0x0000FFFF, 0xFFFF0000,
                                       0x55555555, 0xAAAAAAAA, 0x00010000, 0xFFFE0001};
    struct Op {
      int op;
      uint32_t a;
      uint32_t b;
    };
    std::vector<Op> ops;
    for (int op = 0; op < 4; ++op) {
      for (uint32_t a : kCorner) {
        for (uint32_t b : kCorner) ops.push_back({op, a, b});
      }
    }
    for (int i = 0; i < 40000; ++i) {
      ops.push_back({static_cast<int>(below(4)), below(3) ? rnd() : operand(), rnd()});
    }
    bool e2_valid = false;
    Op e2{0, 0, 0};
    size_t next = 0;
    while (next < ops.size() || e2_valid) {
      uint32_t mode = below(16);
      bool kill = mode == 0;
      bool hold = mode == 1 || mode == 2;      // E2 held: nothing moves
      bool bubble = mode == 3;                 // E1 held elsewhere: E2 drains
      bool e1_adv = kill || (!hold && !bubble);
      bool e2_adv = !hold;
      bool valid = !kill && next < ops.size() && below(8) != 0;
      Op cur = valid ? ops[next] : Op{static_cast<int>(below(4)), rnd(), rnd()};
      dut_->mul_valid_i = valid;
      dut_->mul_code_i = static_cast<uint8_t>(cur.op);
      dut_->mul_a_i = cur.a;
      dut_->mul_b_i = cur.b;
      dut_->mul_e1_adv_i = e1_adv;
      dut_->mul_e2_adv_i = e2_adv;
      dut_->mul_kill_e2_i = kill;
      dut_->eval();
      check(dut_->mul_valid_o == e2_valid, "MUL valid_o", e2.a, e2.b, dut_->mul_valid_o,
            e2_valid);
      if (e2_valid) {
        static const char *const kNames[] = {"MUL", "MULH", "MULHSU", "MULHU"};
        uint32_t exp = exec_ref::mul(e2.op, e2.a, e2.b);
        check(dut_->mul_result_o == exp, kNames[e2.op], e2.a, e2.b, dut_->mul_result_o, exp);
      }
      cycle();
      if (kill) {
        e2_valid = false;
      } else if (e1_adv) {
        e2_valid = valid;
        e2 = cur;
        if (valid) ++next;
      } else if (e2_adv) {
        e2_valid = false;
      }
    }
    idle_inputs();
  }

  // --------------------------------------------------------------------------------------------
  // Divider: one divide with an optional cancel in cycle cancel_at (1..kDivCycles, 0 = none)
  // and hold cycles after done. Operands change after the start cycle. Returns after the divide
  // left (or was cancelled); the divider is idle then.
  // --------------------------------------------------------------------------------------------
  void run_div(int op, uint32_t a, uint32_t b, int cancel_at, int hold) {
    static const char *const kNames[] = {"DIV", "DIVU", "REM", "REMU"};
    uint32_t exp = exec_ref::div(op, a, b);
    for (int c = 1;; ++c) {
      dut_->div_start_i = 1;
      dut_->div_code_i = static_cast<uint8_t>(c == 1 ? op : below(4));
      dut_->div_a_i = c == 1 ? a : rnd();
      dut_->div_b_i = c == 1 ? b : rnd();
      dut_->div_cancel_i = c == cancel_at;
      bool at_done = c >= kDivCycles;
      dut_->div_e1_adv_i = at_done && c == kDivCycles + hold;
      dut_->eval();
      check(dut_->div_done_o == at_done, "DIV done_o timing", a, b, dut_->div_done_o, c);
      check(dut_->div_busy_o == (c > 1), "DIV busy_o", a, b, dut_->div_busy_o, c);
      if (at_done) check(dut_->div_result_o == exp, kNames[op], a, b, dut_->div_result_o, exp);
      bool leave = dut_->div_e1_adv_i || dut_->div_cancel_i;
      cycle();
      if (leave) break;
    }
    dut_->div_start_i = 0;
    dut_->div_cancel_i = 0;
    dut_->div_e1_adv_i = 0;
    dut_->eval();
    check(!dut_->div_busy_o && !dut_->div_done_o, "DIV idle after leaving", a, b,
          dut_->div_busy_o, 0);
  }

  void test_div() {
    static const uint32_t kCorner[] = {0x00000000, 0x00000001, 0xFFFFFFFF, 0x7FFFFFFF,
                                       0x80000000, 0x80000001, 0x00000002, 0xFFFFFFFE,
                                       0x00000003, 0xFFFFFFFD, 0x0000FFFF, 0x00010000,
                                       0x12345678, 0xEDCBA988};
    for (int op = 0; op < 4; ++op) {
      for (uint32_t a : kCorner) {
        for (uint32_t b : kCorner) run_div(op, a, b, 0, static_cast<int>(below(3)));
      }
    }
    for (int i = 0; i < 6000; ++i) {
      uint32_t a = below(2) ? rnd() : operand();
      uint32_t b = below(4) == 0 ? below(16) : (below(2) ? rnd() : rnd() >> below(32));
      int op = static_cast<int>(below(4));
      uint32_t kind = below(8);
      if (kind == 0) {
        // cancelled at a random cycle, then restarted in the very next cycle
        run_div(op, a, b, 1 + static_cast<int>(below(kDivCycles)), 0);
        run_div(static_cast<int>(below(4)), rnd(), rnd() | 1u, 0, 0);
      } else {
        run_div(op, a, b, 0, kind == 1 ? static_cast<int>(below(4)) : 0);
      }
      // idle gaps between divides
      for (uint32_t g = below(3); g > 0; --g) cycle();
    }
    // reset while a divide runs
    dut_->div_start_i = 1;
    dut_->div_a_i = 100;
    dut_->div_b_i = 7;
    dut_->div_code_i = 0;
    for (int c = 0; c < 10; ++c) cycle();
    dut_->div_start_i = 0;
    dut_->rst_ni = 0;
    dut_->eval();
    cycle();
    dut_->rst_ni = 1;
    dut_->eval();
    check(!dut_->div_busy_o && !dut_->div_done_o, "DIV idle after reset", 0, 0,
          dut_->div_busy_o, 0);
    run_div(exec_ref::DIV, 0x80000000u, 0xFFFFFFFFu, 0, 0);
  }

  uint64_t passed() const { return pass_; }
  uint64_t failed() const { return fail_; }

 private:
  void idle_inputs() {
    dut_->alu_code_i = 0;
    dut_->alu_a_i = 0;
    dut_->alu_b_i = 0;
    dut_->mul_valid_i = 0;
    dut_->mul_code_i = 0;
    dut_->mul_a_i = 0;
    dut_->mul_b_i = 0;
    dut_->mul_e1_adv_i = 1;
    dut_->mul_e2_adv_i = 1;
    dut_->mul_kill_e2_i = 0;
    dut_->div_start_i = 0;
    dut_->div_code_i = 0;
    dut_->div_a_i = 0;
    dut_->div_b_i = 0;
    dut_->div_e1_adv_i = 0;
    dut_->div_cancel_i = 0;
  }

  // One clock cycle: rising edge with the inputs as set, then the low phase
  void cycle() {
    dut_->clk_i = 1;
    dut_->eval();
    ctx_->timeInc(1);
    dut_->clk_i = 0;
    dut_->eval();
    ctx_->timeInc(1);
  }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vod_exec_tb> dut_;
  std::mt19937 rng_;
  uint64_t pass_ = 0;
  uint64_t fail_ = 0;
  int printed_ = 0;
};

}  // namespace

int main(int argc, char **argv) {
  uint32_t seed = argc > 1 ? static_cast<uint32_t>(std::strtoul(argv[1], nullptr, 0)) : 1u;
  Bench bench(seed);
  bench.test_alu();
  std::printf("alu done: %llu passed, %llu failed\n",
              static_cast<unsigned long long>(bench.passed()),
              static_cast<unsigned long long>(bench.failed()));
  bench.test_mul();
  std::printf("mul done: %llu passed, %llu failed\n",
              static_cast<unsigned long long>(bench.passed()),
              static_cast<unsigned long long>(bench.failed()));
  bench.test_div();
  std::printf("%llu passed, %llu failed\n", static_cast<unsigned long long>(bench.passed()),
              static_cast<unsigned long long>(bench.failed()));
  return bench.failed() == 0 ? 0 : 1;
}
