// Unit-test driver: runs every registered case, reports failures, prints the summary line.
#include <cstdio>
#include <cstring>

#include "od_ref_test.h"

namespace odt {

namespace {
int g_fail_checks = 0;
}

std::vector<Case>& registry() {
  static std::vector<Case> r;
  return r;
}

void fail_check(const char* file, int line, const std::string& msg) {
  ++g_fail_checks;
  std::printf("  FAIL %s:%d: %s\n", file, line, msg.c_str());
}

od_ref::Config npu_cfg() {
  od_ref::Config c;  // defaults are the npu-control memory map of od_pkg
  return c;
}

const od_ref::Retire& Rig::exec2(uint32_t insn, uint32_t a, uint32_t b2) {
  m.set_gpr(1, a);
  m.set_gpr(2, b2);
  op(insn);
  return m.step(0);
}

Res run_alu(uint32_t insn, uint32_t a, uint32_t b) {
  Rig t;
  t.exec2(insn, a, b);
  return {t.m.gpr(3), ((t.m.csr(0x801) >> 3) & 1u) != 0};
}

}  // namespace odt

int main(int argc, char** argv) {
  const char* filter = (argc > 1) ? argv[1] : nullptr;
  int passed = 0;
  int failed = 0;
  for (const auto& c : odt::registry()) {
    if (filter && std::strstr(c.name, filter) == nullptr) continue;
    const int before = odt::g_fail_checks;
    c.fn();
    if (odt::g_fail_checks == before) {
      ++passed;
    } else {
      ++failed;
      std::printf("FAILED %s\n", c.name);
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
