// Trace decoder self-test (dv/ref/od_trace_dec.h): hand-built packet streams, written with an
// encoder of the packet tables of doc/trace.rst (below, independent of the decoder's parser),
// over small programs built with the instruction encoders of od_ref_test.h. Each case checks
// the decoded sequence of items (retired PCs, traps, entries, halts, gaps) or the format error.
#include <cstdint>
#include <string>
#include <vector>

#include "../od_trace_dec.h"
#include "od_ref_test.h"

namespace {

using od_trc::Decoder;
using od_trc::Item;

// Packet encoder from the tables of doc/trace.rst
struct Enc {
  std::vector<uint8_t> b;
  uint32_t r = 0;

  void put(uint32_t v, unsigned n) {
    for (unsigned i = 0; i < n; ++i) b.push_back(static_cast<uint8_t>(v >> (8 * i)));
  }
  // smallest k with v >> 8k == u >> 8k; returns k, the field goes to f
  unsigned kof(uint32_t a, uint32_t& f) {
    const uint32_t v = a >> 1;
    const uint32_t u = r >> 1;
    unsigned k = 0;
    while (k < 4 && (v >> (8 * k)) != (u >> (8 * k))) ++k;
    f = v;
    r = a;
    return k;
  }
  void sync(uint32_t pc, bool m = true) {
    b.push_back(static_cast<uint8_t>(0x0C | (m ? 0x40 : 0)));
    put(pc, 4);
    r = pc;
  }
  void sync_ts(uint32_t pc, uint32_t ts) {
    b.push_back(0xCC);
    put(pc, 4);
    put(ts, 4);
    r = pc;
  }
  void lctx(unsigned idx, bool act = false, uint32_t s = 0, uint32_t e = 0, uint32_t c = 0) {
    b.push_back(0x4E);
    b.push_back(static_cast<uint8_t>(idx | (act ? 0x80 : 0)));
    if (act) {
      put(s, 4);
      put(e, 4);
      put(c, 4);
    }
  }
  void lpair() {
    lctx(0);
    lctx(1);
  }
  void bmap(const std::vector<int>& bits) {
    b.push_back(static_cast<uint8_t>(1 | ((bits.size() - 1) << 3)));
    uint32_t v = 0;
    for (size_t i = 0; i < bits.size(); ++i) v |= static_cast<uint32_t>(bits[i] ? 1 : 0) << i;
    put(v, static_cast<unsigned>((bits.size() + 7) / 8));
  }
  void itgt(uint32_t a) {
    uint32_t f;
    const unsigned k = kof(a, f);
    b.push_back(static_cast<uint8_t>(0x02 | (k << 4)));
    put(f, k);
  }
  void ret(uint32_t a, bool m) {
    uint32_t f;
    const unsigned k = kof(a, f);
    b.push_back(static_cast<uint8_t>(0x08 | (k << 4) | (m ? 0x80 : 0)));
    put(f, k);
  }
  void chain(unsigned id, uint32_t a) {
    uint32_t f;
    const unsigned k = kof(a, f);
    b.push_back(static_cast<uint8_t>(0x0A | (k << 4)));
    b.push_back(static_cast<uint8_t>(id));
    put(f, k);
  }
  void two(uint8_t type, bool o, unsigned by1, uint32_t a1, uint32_t a2) {
    uint32_t f1;
    uint32_t f2;
    const unsigned k1 = kof(a1, f1);
    const unsigned k2 = kof(a2, f2);
    b.push_back(static_cast<uint8_t>(type | (k1 << 4) | (o ? 0x80 : 0)));
    b.push_back(static_cast<uint8_t>(by1));
    b.push_back(static_cast<uint8_t>(k2));
    put(f1, k1);
    put(f2, k2);
  }
  void exc(unsigned cause, uint32_t mepc, uint32_t handler) {
    two(0x04, false, cause, mepc, handler);
  }
  void intr(unsigned id, uint32_t pc, uint32_t handler, bool o = false) {
    two(0x06, o, id, pc, handler);
  }
  void ext1(unsigned sub, unsigned by1, uint32_t a) {
    uint32_t f;
    const unsigned k = kof(a, f);
    b.push_back(static_cast<uint8_t>(0x0E | (sub << 4)));
    b.push_back(static_cast<uint8_t>(by1 | k));
    put(f, k);
  }
  void halt(uint32_t a) { ext1(1, 0, a); }
  void resume(uint32_t a, bool m) { ext1(2, m ? 0x80 : 0, a); }
  void off(uint32_t a) { ext1(3, 0, a); }
  void ovf(unsigned n) {
    b.push_back(0x0E);
    put(n, 2);
  }
  void ts(uint32_t d, unsigned m) {
    b.push_back(0x5E);
    b.push_back(static_cast<uint8_t>(m));
    put(d, m);
  }
  void pad_to_word() {
    while (b.size() % 8) b.push_back(0);
  }
};

struct Prog {
  std::vector<std::pair<uint32_t, uint32_t>> w;   // address, 32-bit word
  std::vector<std::pair<uint32_t, uint16_t>> h;   // address, 16-bit parcel
  void at(uint32_t a, uint32_t insn) { w.push_back({a, insn}); }
  void c(uint32_t a, uint16_t parcel) { h.push_back({a, parcel}); }
  // the image as words of a 4 KB ITCM at 0 (parcels merged into their words)
  void load(Decoder& d) const {
    std::vector<uint8_t> m(4096, 0);
    for (auto& x : w) {
      for (unsigned i = 0; i < 4; ++i) m[x.first + i] = static_cast<uint8_t>(x.second >> (8 * i));
    }
    for (auto& x : h) {
      m[x.first] = static_cast<uint8_t>(x.second);
      m[x.first + 1] = static_cast<uint8_t>(x.second >> 8);
    }
    d.add_region(0, 4096);
    for (uint32_t a = 0; a < 4096; a += 4) {
      d.write_word(a, m[a] | (m[a + 1] << 8) | (m[a + 2] << 16) |
                          (static_cast<uint32_t>(m[a + 3]) << 24));
    }
  }
};

// Expected item: kind, pc (aux checked when not ~0)
struct Ex {
  od_trc::Kind k;
  uint32_t pc;
  uint32_t aux = ~0u;
};

void check_items(const Decoder& d, const std::vector<Ex>& ex) {
  const auto& it = d.items();
  if (it.size() != ex.size()) {
    std::string s = "items:";
    for (auto& i : it) {
      char buf[48];
      std::snprintf(buf, sizeof(buf), " %u@%x", i.kind, i.pc);
      s += buf;
    }
    std::printf("  %s\n", s.c_str());
  }
  CHECK_EQ(it.size(), ex.size());
  for (size_t i = 0; i < it.size() && i < ex.size(); ++i) {
    CHECK_EQ(it[i].kind, ex[i].k);
    CHECK_EQ(it[i].pc, ex[i].pc);
    if (ex[i].aux != ~0u) CHECK_EQ(it[i].aux, ex[i].aux);
  }
}

void feed(Decoder& d, Enc& e) {
  e.pad_to_word();
  for (size_t i = 0; i < e.b.size(); i += 8) {
    uint64_t w = 0;
    for (unsigned j = 0; j < 8; ++j) w |= static_cast<uint64_t>(e.b[i + j]) << (8 * j);
    d.push_word(w);
  }
}

using namespace odt::rv;
using od_trc::IT_INSN;
using od_trc::IT_TRAP;
using od_trc::IT_INT;
using od_trc::IT_HALT;
using od_trc::IT_RESUME;
using od_trc::IT_OFF;
using od_trc::IT_SYNC;
using od_trc::IT_GAP;

// Branch loop, direct jump, indirect jump, RVC, exception entry and return to user mode
Prog prog_basic() {
  Prog p;
  p.at(0x00, addi(1, 0, 3));
  p.at(0x04, addi(1, 1, -1));
  p.at(0x08, b(-4, 0, 1, 1));       // bne x1, x0, 0x04
  p.at(0x0C, jal(0, 8));            // -> 0x14
  p.at(0x10, NOP);
  p.at(0x14, jalr(0, 5, 0));        // -> ITGT
  p.at(0x40, addi(2, 0, 1));
  p.c(0x44, 0x0001);                // c.nop
  p.c(0x46, 0x0001);
  p.at(0x48, ECALL);
  p.at(0x4C, NOP);
  p.c(0x50, 0xE119);                // c.bnez x10, +6 -> 0x56
  p.at(0x52, NOP);
  p.at(0x56, NOP);
  p.at(0x100, NOP);
  p.at(0x104, MRET);
  return p;
}

TEST_CASE(trace_dec_basic_walk) {
  Decoder d;
  prog_basic().load(d);
  Enc e;
  e.sync(0x00);
  e.lpair();
  e.bmap({1, 1, 0});
  e.itgt(0x40);
  e.exc(11, 0x48, 0x100);
  e.ret(0x4C, false);
  e.lpair();
  e.bmap({1});                      // c.bnez at 0x50 taken
  e.off(0x56);
  feed(d, e);
  Decoder::Insn in;
  CHECK(d.fetch(0x50, in));
  CHECK_EQ(in.cls, Decoder::C_BRANCH);
  CHECK_EQ(in.len, 2);
  const uint32_t tgt = in.target;
  CHECK(d.run());
  if (!d.error().empty()) std::printf("  %s\n", d.error().c_str());
  std::vector<Ex> ex = {{IT_SYNC, 0, 1}, {IT_INSN, 0},    {IT_INSN, 4},    {IT_INSN, 8},
                        {IT_INSN, 4},    {IT_INSN, 8},    {IT_INSN, 4},    {IT_INSN, 8},
                        {IT_INSN, 0xC},  {IT_INSN, 0x14, od_trc::IA_IND}, {IT_INSN, 0x40},
                        {IT_INSN, 0x44}, {IT_INSN, 0x46}, {IT_TRAP, 0x48, 11},
                        {IT_INSN, 0x100}, {IT_INSN, 0x104, od_trc::IA_RET}, {IT_INSN, 0x4C},
                        {IT_INSN, 0x50}};
  // the walk from the c.bnez target to the OFF PC 0x56
  CHECK_EQ(tgt, 0x56);
  ex.push_back({IT_OFF, 0x56});
  check_items(d, ex);
  // privilege: user after the RET
  CHECK_EQ(d.items().back().priv, 0);
  CHECK_EQ(d.items()[16].priv, 0);
  CHECK_EQ(d.items()[14].priv, 3);
}

// Address compression: k = 0 .. 4 against the reference address
TEST_CASE(trace_dec_address_fields) {
  Enc e;
  e.r = 0x00001234;
  uint32_t f;
  CHECK_EQ(e.kof(0x00001234, f), 0);
  CHECK_EQ(e.kof(0x00001250, f), 1);
  CHECK_EQ(f & 0xFF, 0x28);
  CHECK_EQ(e.kof(0x00011250, f), 2);
  CHECK_EQ(e.kof(0x01021250, f), 3);
  CHECK_EQ(e.kof(0x81021250, f), 4);
  // a program of indirect jumps; targets in each k class
  Prog p;
  p.at(0x0, jalr(0, 5, 0));
  p.at(0x80, jalr(0, 5, 0));
  p.at(0x800, jalr(0, 5, 0));
  p.at(0x804, jalr(0, 5, 0));
  Decoder d;
  p.load(d);
  Enc s;
  s.sync(0x0);
  s.lpair();
  s.itgt(0x80);    // k = 1
  s.itgt(0x80);    // k = 0: the jump to itself
  s.itgt(0x800);   // k = 2
  s.itgt(0x800);   // k = 0
  s.itgt(0x804);   // k = 1
  s.itgt(0x0);     // k = 2
  s.off(0x0);      // k = 0
  CHECK_EQ(s.b[9], 0x12);    // first ITGT: header k = 1
  CHECK_EQ(s.b[11], 0x02);   // second: k = 0
  CHECK_EQ(s.b[12], 0x22);   // third: k = 2
  feed(d, s);
  CHECK(d.run());
  if (!d.error().empty()) std::printf("  %s\n", d.error().c_str());
  check_items(d, {{IT_SYNC, 0}, {IT_INSN, 0}, {IT_INSN, 0x80}, {IT_INSN, 0x80},
                  {IT_INSN, 0x800}, {IT_INSN, 0x800}, {IT_INSN, 0x804}, {IT_OFF, 0}});
}

// Hardware loop: LPSETUPI, the LCTX pair that resolves the PC, an interrupt inside the body
// (the walk passes the interrupted PC once per iteration: the RET's LCTX pair decides), return
Prog prog_loop() {
  Prog p;
  p.at(0x00, odt::dsp::lpsetupi(0, 3, 12));   // start 0x04, end 0x0C
  p.at(0x04, NOP);
  p.at(0x08, NOP);
  p.at(0x0C, NOP);
  p.at(0x10, NOP);
  p.at(0x14, NOP);
  p.at(0x200, NOP);
  p.at(0x204, MRET);
  p.at(0x300, NOP);
  p.at(0x304, MRET);
  return p;
}

TEST_CASE(trace_dec_loop_interrupt) {
  Decoder d;
  prog_loop().load(d);
  Enc e;
  e.sync(0x00);
  e.lpair();
  e.lctx(0, true, 0x04, 0x0C, 3);   // after the setup (next traced cycle)
  e.lctx(1);
  e.intr(7, 0x04, 0x200);           // after two back edges: count 1
  e.lpair();
  e.ret(0x04, true);
  e.lctx(0, true, 0x04, 0x0C, 1);
  e.lctx(1);
  e.off(0x14);
  feed(d, e);
  CHECK(d.run());
  if (!d.error().empty()) std::printf("  %s\n", d.error().c_str());
  check_items(d, {{IT_SYNC, 0},      {IT_INSN, 0},     {IT_INSN, 4},     {IT_INSN, 8},
                  {IT_INSN, 4},      {IT_INSN, 8},     {IT_INT, 0x200, 7}, {IT_INSN, 0x200},
                  {IT_INSN, 0x204, od_trc::IA_RET}, {IT_INSN, 4}, {IT_INSN, 8},
                  {IT_INSN, 0xC},    {IT_INSN, 0x10},  {IT_OFF, 0x14}});
}

// An interrupt taken again at the return target of a RET, in a loop body without branches:
// the first traced cycle after the RET is that entry, whose LCTX pair shows cleared loops, so
// the returned-to context comes after the RET of the second entry. (a) The first entry is in
// the second pass: its lookahead goes past the second entry to that pair. (b) A loop setup
// inside the body after the interrupted PC: the second entry's walk is empty (the loop
// registers after the first RET are not known until its pair), it does not run on to the setup.
// (c) An entry right after that inner setup in the second pass: the walk passes the setup of
// the first pass, and the hinted pass is found at the setup (the outer loop's count).
// (d) Periodic SYNCs inside the handler and in the first traced cycle after the RET: the
// lookahead passes the first and takes the second one's pair
TEST_CASE(trace_dec_loop_reentry) {
  {
    Decoder d;
    prog_loop().load(d);
    Enc e;
    e.sync(0x00);
    e.lpair();
    e.lctx(0, true, 0x04, 0x0C, 3);
    e.lctx(1);
    e.intr(7, 0x04, 0x200);           // after one back edge: count 2
    e.lpair();
    e.ret(0x04, true);
    e.intr(5, 0x04, 0x300);           // taken at the return target
    e.lpair();
    e.ret(0x04, true);
    e.lctx(0, true, 0x04, 0x0C, 2);
    e.lctx(1);
    e.off(0x14);
    feed(d, e);
    CHECK(d.run());
    if (!d.error().empty()) std::printf("  %s\n", d.error().c_str());
    check_items(d, {{IT_SYNC, 0},      {IT_INSN, 0},     {IT_INSN, 4},     {IT_INSN, 8},
                    {IT_INT, 0x200, 7}, {IT_INSN, 0x200}, {IT_INSN, 0x204, od_trc::IA_RET},
                    {IT_INT, 0x300, 5}, {IT_INSN, 0x300}, {IT_INSN, 0x304, od_trc::IA_RET},
                    {IT_INSN, 4},      {IT_INSN, 8},     {IT_INSN, 4},     {IT_INSN, 8},
                    {IT_INSN, 0xC},    {IT_INSN, 0x10},  {IT_OFF, 0x14}});
  }
  {
    Prog p;
    p.at(0x00, odt::dsp::lpsetupi(1, 3, 0x14));   // loop 1: start 0x04, end 0x14
    p.at(0x04, NOP);
    p.at(0x08, odt::dsp::lpsetupi(0, 1, 8));      // loop 0: start 0x0C, end 0x10, count 1
    p.at(0x0C, NOP);
    p.at(0x10, NOP);
    p.at(0x14, NOP);
    p.at(0x18, NOP);
    p.at(0x200, NOP);
    p.at(0x204, MRET);
    p.at(0x300, NOP);
    p.at(0x304, MRET);
    Decoder d;
    p.load(d);
    Enc e;
    e.sync(0x00);
    e.lpair();
    e.lctx(0);
    e.lctx(1, true, 0x04, 0x14, 3);
    e.lctx(0, true, 0x0C, 0x10, 1);   // after the inner setup, pass 1
    e.lctx(1, true, 0x04, 0x14, 3);
    e.intr(7, 0x04, 0x200);           // pass 2
    e.lpair();
    e.ret(0x04, true);
    e.intr(5, 0x04, 0x300);
    e.lpair();
    e.ret(0x04, true);
    e.lctx(0);
    e.lctx(1, true, 0x04, 0x14, 2);
    e.lctx(0, true, 0x0C, 0x10, 1);   // pass 2
    e.lctx(1, true, 0x04, 0x14, 2);
    e.lctx(0, true, 0x0C, 0x10, 1);   // pass 3
    e.lctx(1, true, 0x04, 0x14, 1);
    e.off(0x18);
    feed(d, e);
    CHECK(d.run());
    if (!d.error().empty()) std::printf("  %s\n", d.error().c_str());
    check_items(d, {{IT_SYNC, 0},      {IT_INSN, 0},     {IT_INSN, 4},     {IT_INSN, 8},
                    {IT_INSN, 0xC},    {IT_INSN, 0x10},  {IT_INT, 0x200, 7}, {IT_INSN, 0x200},
                    {IT_INSN, 0x204, od_trc::IA_RET}, {IT_INT, 0x300, 5}, {IT_INSN, 0x300},
                    {IT_INSN, 0x304, od_trc::IA_RET}, {IT_INSN, 4},     {IT_INSN, 8},
                    {IT_INSN, 0xC},    {IT_INSN, 0x10},  {IT_INSN, 4},     {IT_INSN, 8},
                    {IT_INSN, 0xC},    {IT_INSN, 0x10},  {IT_INSN, 0x14},  {IT_OFF, 0x18}});
  }
  {
    Prog p;
    p.at(0x00, odt::dsp::lpsetupi(1, 3, 0x14));   // loop 1: start 0x04, end 0x14
    p.at(0x04, NOP);
    p.at(0x08, odt::dsp::lpsetupi(0, 1, 8));      // loop 0: start 0x0C, end 0x10, count 1
    p.at(0x0C, NOP);
    p.at(0x10, NOP);
    p.at(0x14, NOP);
    p.at(0x18, NOP);
    p.at(0x200, NOP);
    p.at(0x204, MRET);
    Decoder d;
    p.load(d);
    Enc e;
    e.sync(0x00);
    e.lpair();
    e.lctx(0);
    e.lctx(1, true, 0x04, 0x14, 3);
    e.lctx(0, true, 0x0C, 0x10, 1);   // after the inner setup, pass 1
    e.lctx(1, true, 0x04, 0x14, 3);
    e.intr(7, 0x0C, 0x200);           // right after the inner setup of pass 2
    e.lpair();
    e.ret(0x0C, true);
    e.lctx(0, true, 0x0C, 0x10, 1);
    e.lctx(1, true, 0x04, 0x14, 2);
    e.lctx(0, true, 0x0C, 0x10, 1);   // pass 3
    e.lctx(1, true, 0x04, 0x14, 1);
    e.off(0x18);
    feed(d, e);
    CHECK(d.run());
    if (!d.error().empty()) std::printf("  %s\n", d.error().c_str());
    check_items(d, {{IT_SYNC, 0},      {IT_INSN, 0},     {IT_INSN, 4},     {IT_INSN, 8},
                    {IT_INSN, 0xC},    {IT_INSN, 0x10},  {IT_INSN, 4},     {IT_INSN, 8},
                    {IT_INT, 0x200, 7}, {IT_INSN, 0x200},
                    {IT_INSN, 0x204, od_trc::IA_RET}, {IT_INSN, 0xC},   {IT_INSN, 0x10},
                    {IT_INSN, 4},      {IT_INSN, 8},     {IT_INSN, 0xC},   {IT_INSN, 0x10},
                    {IT_INSN, 0x14},   {IT_OFF, 0x18}});
  }
  {
    Decoder d;
    prog_loop().load(d);
    Enc e;
    e.sync(0x00);
    e.lpair();
    e.lctx(0, true, 0x04, 0x0C, 3);
    e.lctx(1);
    e.intr(7, 0x04, 0x200);           // pass 2
    e.lpair();
    e.sync(0x204);
    e.lpair();
    e.ret(0x04, true);
    e.sync(0x04);
    e.lctx(0, true, 0x04, 0x0C, 2);
    e.lctx(1);
    e.off(0x14);
    feed(d, e);
    CHECK(d.run());
    if (!d.error().empty()) std::printf("  %s\n", d.error().c_str());
    check_items(d, {{IT_SYNC, 0},      {IT_INSN, 0},     {IT_INSN, 4},     {IT_INSN, 8},
                    {IT_INT, 0x200, 7}, {IT_INSN, 0x200}, {IT_SYNC, 0x204, 0},
                    {IT_INSN, 0x204, od_trc::IA_RET}, {IT_SYNC, 4, 0}, {IT_INSN, 4},
                    {IT_INSN, 8},      {IT_INSN, 4},     {IT_INSN, 8},     {IT_INSN, 0xC},
                    {IT_INSN, 0x10},   {IT_OFF, 0x14}});
  }
}

// A periodic SYNC in the event of an interrupt entry (after the INT, at the handler) and a
// later entry, from inside that handler, into the same handler: the second INT walks from the
// SYNC's PC to its interrupted PC
TEST_CASE(trace_dec_sync_then_nested_entry) {
  Prog p;
  p.at(0x00, NOP);
  p.at(0x04, NOP);
  p.at(0x08, NOP);
  p.at(0x200, NOP);
  p.at(0x204, NOP);
  p.at(0x208, NOP);
  p.at(0x20C, MRET);
  Decoder d;
  p.load(d);
  Enc e;
  e.sync(0x00);
  e.lpair();
  e.intr(2, 0x04, 0x200);
  e.sync(0x200);
  e.lpair();
  e.intr(4, 0x208, 0x200);
  e.lpair();
  e.ret(0x208, true);
  e.lpair();
  e.ret(0x04, true);
  e.lpair();
  e.off(0x08);
  feed(d, e);
  CHECK(d.run());
  if (!d.error().empty()) std::printf("  %s\n", d.error().c_str());
  check_items(d, {{IT_SYNC, 0, 1},   {IT_INSN, 0},     {IT_INT, 0x200, 2}, {IT_SYNC, 0x200, 0},
                  {IT_INSN, 0x200},  {IT_INSN, 0x204}, {IT_INT, 0x200, 4}, {IT_INSN, 0x200},
                  {IT_INSN, 0x204},  {IT_INSN, 0x208}, {IT_INSN, 0x20C, od_trc::IA_RET},
                  {IT_INSN, 0x208},  {IT_INSN, 0x20C, od_trc::IA_RET}, {IT_INSN, 4},
                  {IT_OFF, 8}});
}

// A conditional branch as the last instruction of a loop body (doc/isa.rst, Loop semantics;
// doc/trace.rst, Decoder algorithm): its own outcome bit; taken goes to the target with the
// count unchanged, not taken goes on with the loop rule (the back edge, the count decrements)
TEST_CASE(trace_dec_loop_end_branch) {
  {
    // LPSETUPI 6, BEQ x10, x11 to the loop end, taken in pass 5: the loop is left with count 2
    Prog p;
    p.at(0x00, odt::dsp::lpsetupi(0, 6, 16));   // start 0x04, end 0x10
    p.at(0x04, NOP);
    p.at(0x08, NOP);
    p.at(0x0C, b(4, 11, 10, 0));                // beq x10, x11, 0x10
    p.at(0x10, NOP);
    p.at(0x14, NOP);
    Decoder d;
    p.load(d);
    Enc e;
    e.sync(0x00);
    e.lpair();
    e.lctx(0, true, 0x04, 0x10, 6);
    e.lctx(1);
    e.bmap({0, 0, 0, 0, 1});
    e.off(0x14);
    feed(d, e);
    CHECK(d.run());
    if (!d.error().empty()) std::printf("  %s\n", d.error().c_str());
    std::vector<Ex> ex = {{IT_SYNC, 0}, {IT_INSN, 0}};
    for (int i = 0; i < 5; ++i) {
      ex.push_back({IT_INSN, 4});
      ex.push_back({IT_INSN, 8});
      ex.push_back({IT_INSN, 0xC});
    }
    ex.push_back({IT_INSN, 0x10});
    ex.push_back({IT_OFF, 0x14});
    check_items(d, ex);
  }
  {
    // LPSETUPI 2, BNE to the loop start taken in pass 1 (the count kept), then two passes
    // not taken (back edge, then the fall-through)
    Prog p;
    p.at(0x00, odt::dsp::lpsetupi(0, 2, 12));   // start 0x04, end 0x0C
    p.at(0x04, NOP);
    p.at(0x08, b(-4, 0, 1, 1));                 // bne x1, x0, 0x04
    p.at(0x0C, NOP);
    p.at(0x10, NOP);
    Decoder d;
    p.load(d);
    Enc e;
    e.sync(0x00);
    e.lpair();
    e.lctx(0, true, 0x04, 0x0C, 2);
    e.lctx(1);
    e.bmap({1, 0, 0});
    e.off(0x10);
    feed(d, e);
    CHECK(d.run());
    if (!d.error().empty()) std::printf("  %s\n", d.error().c_str());
    check_items(d, {{IT_SYNC, 0}, {IT_INSN, 0}, {IT_INSN, 4}, {IT_INSN, 8}, {IT_INSN, 4},
                    {IT_INSN, 8}, {IT_INSN, 4}, {IT_INSN, 8}, {IT_INSN, 0xC}, {IT_OFF, 0x10}});
  }
}

// Tail chain into a second handler, overflow trap flag of INT, count 0 setup skips the body
TEST_CASE(trace_dec_chain_and_skip) {
  Prog p = prog_loop();
  p.at(0x00, odt::dsp::lpsetupi(1, 0, 12));   // count 0: next at 0x0C
  Decoder d;
  p.load(d);
  Enc e;
  e.sync(0x00);
  e.lpair();
  e.lpair();                 // after the setup: loop 1 inactive, p = end
  e.intr(3, 0x10, 0x200, true);
  e.lpair();
  e.chain(9, 0x300);
  e.lpair();
  e.ret(0x10, true);
  e.lpair();
  e.off(0x14);
  feed(d, e);
  CHECK(d.run());
  if (!d.error().empty()) std::printf("  %s\n", d.error().c_str());
  check_items(d, {{IT_SYNC, 0},   {IT_INSN, 0},   {IT_INSN, 0xC},   {IT_INT, 0x200, 0x83},
                  {IT_INSN, 0x200}, {IT_INSN, 0x204, od_trc::IA_CHAIN | 9}, {IT_INSN, 0x300},
                  {IT_INSN, 0x304, od_trc::IA_RET}, {IT_INSN, 0x10}, {IT_OFF, 0x14}});
}

// Overflow: gap, then the SYNC of the same event restarts the walk; a SYNC while synchronized
// checks the walk; timestamps
TEST_CASE(trace_dec_overflow_resync) {
  Decoder d;
  prog_basic().load(d);
  Enc e;
  e.sync_ts(0x00, 100);
  e.lpair();
  e.bmap({1});
  e.sync(0x04);              // periodic sync: after 0, 4, 8 (taken) the walk is at 4
  e.lpair();
  e.ts(5, 1);
  e.ovf(17);
  e.sync(0x40);
  e.lpair();
  e.off(0x48);
  feed(d, e);
  CHECK(d.run());
  if (!d.error().empty()) std::printf("  %s\n", d.error().c_str());
  check_items(d, {{IT_SYNC, 0, 1}, {IT_INSN, 0}, {IT_INSN, 4}, {IT_INSN, 8}, {IT_SYNC, 4, 0},
                  {IT_GAP, 0, 17}, {IT_SYNC, 0x40, 1}, {IT_INSN, 0x40}, {IT_INSN, 0x44},
                  {IT_INSN, 0x46}, {IT_OFF, 0x48}});
  CHECK_EQ(d.count_of(od_trc::P_OVF), 1);
  CHECK_EQ(d.timestamp(), 105);
}

// Debug halt and resume; packets before the first SYNC are ignored
TEST_CASE(trace_dec_halt_resume) {
  Decoder d;
  prog_loop().load(d);
  Enc e;
  e.itgt(0x204);             // before the first SYNC: ignored
  e.sync(0x04);
  e.lpair();
  e.halt(0x0C);
  e.resume(0x0C, true);
  e.lpair();
  e.off(0x14);
  feed(d, e);
  CHECK(d.run());
  check_items(d, {{IT_SYNC, 4}, {IT_INSN, 4}, {IT_INSN, 8}, {IT_HALT, 0xC}, {IT_RESUME, 0xC},
                  {IT_INSN, 0xC}, {IT_INSN, 0x10}, {IT_OFF, 0x14}});
}

// Wrapped RAM: the stream starts inside a packet; the decoder searches forward for a SYNC
TEST_CASE(trace_dec_wrap_search) {
  Decoder d;
  prog_loop().load(d);
  Enc e;
  e.b = {0x55, 0x13, 0x0C};  // tail of an older packet (0x0C: a SYNC header byte that fails)
  e.sync(0x04);
  e.lpair();
  e.off(0x10);
  feed(d, e);
  CHECK(d.run(0, true));
  CHECK_EQ(d.start_off(), 3);
  check_items(d, {{IT_SYNC, 4}, {IT_INSN, 4}, {IT_INSN, 8}, {IT_INSN, 0xC}, {IT_OFF, 0x10}});
}

// Format errors: unknown header, reserved EXT subtype, a walk that cannot reach the packet
TEST_CASE(trace_dec_format_errors) {
  {
    Decoder d;
    prog_basic().load(d);
    Enc e;
    e.sync(0);
    e.lpair();
    e.b.push_back(0x10);     // header [3:0] = 0000 with nonzero high bits
    feed(d, e);
    CHECK(!d.run());
    CHECK(d.error().find("unknown header") != std::string::npos);
  }
  {
    Decoder d;
    prog_basic().load(d);
    Enc e;
    e.sync(0);
    e.lpair();
    e.b.push_back(0x6E);     // EXT subtype 0110: reserved
    e.b.push_back(0x00);
    feed(d, e);
    CHECK(!d.run());
    CHECK(d.error().find("reserved EXT") != std::string::npos);
  }
  {
    Decoder d;
    prog_basic().load(d);
    Enc e;
    e.sync(0);
    e.lpair();
    e.itgt(0x40);            // the walk meets the BNE at 0x08 with no outcome bit
    feed(d, e);
    CHECK(!d.run());
    CHECK(d.error().find("conditional branch") != std::string::npos);
  }
  {
    Decoder d;
    prog_basic().load(d);
    Enc e;
    e.sync(0x40);
    e.lpair();
    e.itgt(0x00);            // the walk from 0x40 meets the ECALL at 0x48
    feed(d, e);
    CHECK(!d.run());
    CHECK(d.error().find("ECALL") != std::string::npos);
  }
  {
    Decoder d;
    prog_basic().load(d);
    Enc e;
    e.sync(0);
    e.lpair();
    e.bmap({1, 0});
    e.b.push_back(0x0E);     // truncated OVF
    d.push_word(0);
    for (auto x : e.b) d.push_byte(x);
    CHECK(!d.run());
  }
}

}  // namespace
