// od_trace_dec: trace decoder of doc/trace.rst (see od_trace_dec.h), and its DPI-C layer for
// the bench (od_trc_dec_* functions, imported by dv/ref/od_ref_pkg.sv).
#include "od_trace_dec.h"

#include <cstdio>

namespace od_trc {

namespace {

constexpr uint32_t kStepLimit = 1u << 23;   // instructions of one walk

uint32_t sext(uint32_t v, unsigned bit) {
  const uint32_t m = 1u << bit;
  return (v ^ m) - m;
}

std::string hex(uint32_t v) {
  char b[16];
  std::snprintf(b, sizeof(b), "0x%08x", v);
  return b;
}

}  // namespace

const char* ptype_name(PType t) {
  static const char* const n[P_NUM] = {"PAD",  "BMAP", "ITGT",   "EXC", "INT",  "RET", "CHAIN",
                                       "SYNC", "OVF",  "HALT", "RESUME", "OFF", "LCTX", "TS"};
  return (t < P_NUM) ? n[t] : "?";
}

// ---------------------------------------------------------------------------------------------
// Image
// ---------------------------------------------------------------------------------------------
void Decoder::add_region(uint32_t base, uint32_t bytes) {
  regions_.push_back({base, std::vector<uint8_t>(bytes, 0)});
}

void Decoder::write_word(uint32_t addr, uint32_t w) {
  for (auto& r : regions_) {
    if (addr >= r.base && addr - r.base + 4u <= r.mem.size()) {
      for (unsigned i = 0; i < 4; ++i) {
        r.mem[addr - r.base + i] = static_cast<uint8_t>(w >> (8 * i));
      }
      return;
    }
  }
}

void Decoder::push_word(uint64_t w) {
  for (unsigned i = 0; i < 8; ++i) bytes_.push_back(static_cast<uint8_t>(w >> (8 * i)));
}

void Decoder::clear_stream() {
  bytes_.clear();
  pkts_.clear();
  items_.clear();
  err_.clear();
}

// Instruction at pc, classified for the walk (doc/isa.rst encodings; RISC-V C extension)
bool Decoder::fetch(uint32_t pc, Insn& in) const {
  const Region* rg = nullptr;
  for (const auto& r : regions_) {
    if (pc >= r.base && pc - r.base + 2u <= r.mem.size()) rg = &r;
  }
  if (rg == nullptr || (pc & 1u)) return false;
  const uint32_t o = pc - rg->base;
  const uint32_t h = rg->mem[o] | (static_cast<uint32_t>(rg->mem[o + 1]) << 8);
  in = {C_PLAIN, 2, 0, 0, 0};
  if ((h & 3u) != 3u) {
    const uint32_t f3 = h >> 13;
    const uint32_t q = h & 3u;
    if (q == 1u && (f3 == 5u || f3 == 1u)) {   // C.J, C.JAL
      const uint32_t imm = (((h >> 12) & 1u) << 11) | (((h >> 11) & 1u) << 4) |
                           (((h >> 9) & 3u) << 8) | (((h >> 8) & 1u) << 10) |
                           (((h >> 7) & 1u) << 6) | (((h >> 6) & 1u) << 7) |
                           (((h >> 3) & 7u) << 1) | (((h >> 2) & 1u) << 5);
      in.cls = C_JUMP;
      in.target = pc + sext(imm, 11);
    } else if (q == 1u && (f3 == 6u || f3 == 7u)) {   // C.BEQZ, C.BNEZ
      const uint32_t imm = (((h >> 12) & 1u) << 8) | (((h >> 10) & 3u) << 3) |
                           (((h >> 5) & 3u) << 6) | (((h >> 3) & 3u) << 1) |
                           (((h >> 2) & 1u) << 5);
      in.cls = C_BRANCH;
      in.target = pc + sext(imm, 8);
    } else if (q == 2u && f3 == 4u) {
      const uint32_t rs1 = (h >> 7) & 31u;
      const uint32_t rs2 = (h >> 2) & 31u;
      const bool b12 = (h >> 12) & 1u;
      if (rs2 == 0 && rs1 != 0) in.cls = C_IND;                 // C.JR, C.JALR
      else if (b12 && rs2 == 0 && rs1 == 0) in.cls = C_BARRIER; // C.EBREAK
    }
    return true;
  }
  if (o + 4u > rg->mem.size()) return false;
  const uint32_t w = h | (static_cast<uint32_t>(rg->mem[o + 2]) << 16) |
                     (static_cast<uint32_t>(rg->mem[o + 3]) << 24);
  in.len = 4;
  const uint32_t opc = w & 0x7Fu;
  const uint32_t f3 = (w >> 12) & 7u;
  switch (opc) {
    case 0x63u: {   // BRANCH
      const uint32_t imm = (((w >> 31) & 1u) << 12) | (((w >> 25) & 0x3Fu) << 5) |
                           (((w >> 8) & 0xFu) << 1) | (((w >> 7) & 1u) << 11);
      in.cls = C_BRANCH;
      in.target = pc + sext(imm, 12);
      break;
    }
    case 0x6Fu: {   // JAL
      const uint32_t imm = (((w >> 31) & 1u) << 20) | (((w >> 21) & 0x3FFu) << 1) |
                           (((w >> 20) & 1u) << 11) | (((w >> 12) & 0xFFu) << 12);
      in.cls = C_JUMP;
      in.target = pc + sext(imm, 20);
      break;
    }
    case 0x67u:     // JALR
      in.cls = C_IND;
      break;
    case 0x73u:     // SYSTEM
      if (w == 0x30200073u) {
        in.cls = C_MRET;
      } else if (w == 0x00000073u || w == 0x00100073u) {
        in.cls = C_BARRIER;   // ECALL, EBREAK: never retire (trap or halt)
      } else if (f3 != 0u && f3 != 4u) {
        const uint32_t csr = w >> 20;
        if (csr >= 0x802u && csr <= 0x807u) in.cls = C_LPCSR;
      }
      break;
    case 0x7Bu:     // custom-3
      if (f3 == 2u) {          // BRF
        in.cls = C_BRANCH;
        in.target = pc + sext(((w >> 15) & 0xFFFu) << 1, 12);
      } else if (f3 == 3u) {   // LPSETUP
        in.cls = C_SETUP;
        in.loop = (w >> 7) & 1u;
        in.target = pc + ((((w >> 20) & 0x7Fu) << 5) | (((w >> 8) & 0xFu) << 1));
      } else if (f3 == 4u) {   // LPSETUPI
        in.cls = C_SETUP;
        in.loop = (w >> 7) & 1u;
        in.count = (w >> 15) & 0x3FFu;
        in.target = pc + ((((w >> 25) & 3u) << 5) | (((w >> 8) & 0xFu) << 1));
      }
      break;
    default:
      break;
  }
  return true;
}

// ---------------------------------------------------------------------------------------------
// Packets
// ---------------------------------------------------------------------------------------------
bool Decoder::parse_one(uint32_t off, Packet& p, std::string& why) const {
  const size_t n = bytes_.size();
  auto have = [&](uint32_t len) { return off + len <= n; };
  auto b = [&](uint32_t i) { return static_cast<uint32_t>(bytes_[off + i]); };
  auto field = [&](uint32_t at, uint32_t k) {
    uint32_t v = 0;
    for (uint32_t i = 0; i < k; ++i) v |= b(at + i) << (8 * i);
    return v;
  };
  p = Packet{};
  p.off = off;
  const uint32_t h = b(0);
  if (h & 1u) {
    p.type = P_BMAP;
    if (h & 6u) { why = "BMAP header bits [2:1] not 0"; return false; }
    p.nbits = (h >> 3) + 1u;
    p.len = 1u + (p.nbits + 7u) / 8u;
    if (!have(p.len)) { why = "truncated BMAP"; return false; }
    p.bits = field(1, p.len - 1u);
    if (p.nbits < 32u && (p.bits >> p.nbits) != 0u) {
      why = "BMAP unused bits not 0";
      return false;
    }
    return true;
  }
  const uint32_t t = h & 0xFu;
  auto addr_fields = [&](uint32_t at, uint32_t cnt) {
    uint32_t pos = at;
    for (uint32_t i = 0; i < cnt; ++i) {
      if (p.k[i] > 4u) { why = "address size k above 4"; return false; }
      if (!have(pos + p.k[i])) { why = "truncated address"; return false; }
      p.f[i] = field(pos, p.k[i]);
      if (p.k[i] == 4u && (p.f[i] >> 31)) { why = "A(4) bit 31 not 0"; return false; }
      pos += p.k[i];
    }
    p.len = pos;
    return true;
  };
  switch (t) {
    case 0x0u:
      p.type = P_PAD;
      p.len = 1;
      if (h != 0u) { why = "unknown header " + hex(h); return false; }
      return true;
    case 0x2u:
      p.type = P_ITGT;
      if (h & 0x80u) { why = "ITGT bit 7 not 0"; return false; }
      p.k[0] = (h >> 4) & 7u;
      return addr_fields(1, 1);
    case 0x4u:
    case 0x6u:
      p.type = (t == 4u) ? P_EXC : P_INT;
      if (!have(3)) { why = "truncated EXC/INT"; return false; }
      p.k[0] = (h >> 4) & 7u;
      p.flag = (h >> 7) & 1u;
      if (t == 4u && p.flag) { why = "EXC bit 7 not 0"; return false; }
      p.cause = (t == 4u) ? (b(1) & 0x3Fu) : (b(1) & 0x7Fu);
      if ((t == 4u && (b(1) & 0xC0u)) || (t == 6u && (b(1) & 0x80u))) {
        why = "EXC/INT byte 1 reserved bits not 0";
        return false;
      }
      if (b(2) & 0xF8u) { why = "EXC/INT byte 2 reserved bits not 0"; return false; }
      p.k[1] = b(2) & 7u;
      return addr_fields(3, 2);
    case 0x8u:
      p.type = P_RET;
      p.k[0] = (h >> 4) & 7u;
      p.flag = (h >> 7) & 1u;
      return addr_fields(1, 1);
    case 0xAu:
      p.type = P_CHAIN;
      if (!have(2)) { why = "truncated CHAIN"; return false; }
      if ((h & 0x80u) || (b(1) & 0x80u)) { why = "CHAIN reserved bits not 0"; return false; }
      p.k[0] = (h >> 4) & 7u;
      p.cause = b(1) & 0x7Fu;
      return addr_fields(2, 1);
    case 0xCu:
      p.type = P_SYNC;
      if (h & 0x30u) { why = "SYNC bits [5:4] not 0"; return false; }
      p.flag = (h >> 6) & 1u;
      p.len = (h & 0x80u) ? 9u : 5u;
      if (!have(p.len)) { why = "truncated SYNC"; return false; }
      p.pc = field(1, 4);
      if (p.pc & 1u) { why = "SYNC PC bit 0 set"; return false; }
      if (h & 0x80u) p.ts = field(5, 4);
      return true;
    case 0xEu: {
      const uint32_t sub = h >> 4;
      if (!have(2)) { why = "truncated EXT"; return false; }
      const uint32_t b1 = b(1);
      switch (sub) {
        case 0u:
          p.type = P_OVF;
          p.len = 3;
          if (!have(3)) { why = "truncated OVF"; return false; }
          p.count = field(1, 2);
          return true;
        case 1u:
        case 3u:
          p.type = (sub == 1u) ? P_HALT : P_OFF;
          if (b1 & 0xF8u) { why = "HALT/OFF byte 1 reserved bits not 0"; return false; }
          p.k[0] = b1 & 7u;
          return addr_fields(2, 1);
        case 2u:
          p.type = P_RESUME;
          if (b1 & 0x78u) { why = "RESUME byte 1 reserved bits not 0"; return false; }
          p.k[0] = b1 & 7u;
          p.flag = (b1 >> 7) & 1u;
          return addr_fields(2, 1);
        case 4u:
          p.type = P_LCTX;
          if (b1 & 0x7Eu) { why = "LCTX byte 1 reserved bits not 0"; return false; }
          p.lidx = b1 & 1u;
          p.flag = (b1 >> 7) & 1u;
          p.len = p.flag ? 14u : 2u;
          if (!have(p.len)) { why = "truncated LCTX"; return false; }
          if (p.flag) {
            p.lstart = field(2, 4);
            p.lend = field(6, 4);
            p.lcount = field(10, 4);
          }
          return true;
        case 5u: {
          p.type = P_TS;
          const uint32_t m = b1 & 7u;
          if ((b1 & 0xF8u) || m < 1u || m > 4u) { why = "TS size not 1..4"; return false; }
          p.len = 2u + m;
          if (!have(p.len)) { why = "truncated TS"; return false; }
          p.ts = field(2, m);
          return true;
        }
        default:
          why = "reserved EXT subtype " + std::to_string(sub);
          return false;
      }
    }
    default:
      why = "unknown header " + hex(h);
      return false;
  }
}

bool Decoder::parse(uint32_t start, bool stop_on_error) {
  pkts_.clear();
  uint32_t off = start;
  while (off < bytes_.size()) {
    Packet p;
    std::string why;
    if (!parse_one(off, p, why)) {
      if (stop_on_error) {
        err_ = "format error at byte " + std::to_string(off) + ": " + why + "; bytes from " +
               std::to_string(off >= 24u ? off - 24u : 0u) + ":";
        for (uint32_t i = (off >= 24u ? off - 24u : 0u); i < off + 8u && i < bytes_.size(); ++i) {
          char b[4];
          std::snprintf(b, sizeof(b), " %02x", bytes_[i]);
          err_ += b;
        }
      }
      return false;
    }
    pkts_.push_back(p);
    off += p.len;
  }
  return true;
}

// ---------------------------------------------------------------------------------------------
// Decoding
// ---------------------------------------------------------------------------------------------
bool Decoder::fail(const std::string& why) {
  if (err_.empty()) {
    const Packet& p = pkts_[cur_];
    err_ = "packet " + std::to_string(cur_) + " (" + ptype_name(p.type) + " at byte " +
           std::to_string(p.off) + "): " + why;
  }
  return false;
}

uint32_t Decoder::addr(uint32_t k, uint32_t f) {
  const uint32_t u = r_ >> 1;
  uint32_t v;
  if (k >= 4u) {
    v = f & 0x7FFFFFFFu;
  } else {
    const uint32_t m = (k == 0u) ? 0u : ((1u << (8 * k)) - 1u);
    v = (u & ~m) | (f & m);
  }
  r_ = v << 1;
  return r_;
}

void Decoder::report(Kind k, uint32_t pc, uint32_t aux) {
  items_.push_back({k, pc, aux, priv_, static_cast<uint32_t>(cur_)});
}

Decoder::State Decoder::save() const {
  return {pvalid_, p_, q_, {lp_[0], lp_[1]}, priv_, lw_, lw_pc_, items_.size()};
}

void Decoder::restore(const State& s) {
  pvalid_ = s.pvalid;
  p_ = s.p;
  q_ = s.q;
  lp_[0] = s.lp[0];
  lp_[1] = s.lp[1];
  priv_ = s.priv;
  lw_ = s.lw;
  lw_pc_ = s.lw_pc;
  items_.resize(s.nitems);
}

// One walk step from p (doc/trace.rst, Decoder algorithm)
Decoder::Stop Decoder::step() {
  Insn in;
  if (!pvalid_ || !fetch(p_, in)) return S_NOIMG;
  switch (in.cls) {
    case C_BRANCH: {
      if (q_.empty()) return S_BRANCH;
      const bool taken = q_.front();
      q_.pop_front();
      report(IT_INSN, p_, 0);
      if (taken) {
        p_ = in.target;
        return S_OK;
      }
      break;   // not taken: next instruction and the loop rule
    }
    case C_JUMP:
      report(IT_INSN, p_, 0);
      p_ = in.target;
      return S_OK;
    case C_IND:
      return S_IND;
    case C_MRET:
      return S_MRET;
    case C_BARRIER:
      return S_BARRIER;
    case C_SETUP:
      report(IT_INSN, p_, 0);
      lw_ = static_cast<int>(in.loop);
      lw_pc_ = p_;
      pvalid_ = false;
      return S_LW;
    case C_LPCSR:
      report(IT_INSN, p_, 0);
      lw_ = 2;
      lw_pc_ = p_;
      p_ += in.len;
      return S_LW;
    default:
      report(IT_INSN, p_, 0);
      break;
  }
  // loop rule (doc/isa.rst, Loop semantics): loop 0 before loop 1
  const uint32_t end = p_ + in.len;
  uint32_t next = end;
  for (unsigned i = 0; i < 2; ++i) {
    if (lp_[i].count != 0u && lp_[i].end == end) {
      if (lp_[i].count > 1u) {
        lp_[i].count--;
        next = lp_[i].start;
        break;
      }
      lp_[i].count = 0u;
    }
  }
  p_ = next;
  return S_OK;
}

namespace {
const char* stop_name(int s) {
  static const char* const n[] = {"ok", "a conditional branch with no outcome bit",
                                  "an indirect jump", "an MRET", "a loop-writing instruction",
                                  "an ECALL/EBREAK", "an address outside the image"};
  return n[s];
}
}  // namespace

// Walk while outcome bits are queued (after a BMAP): stops right after the last one is used
void Decoder::walk_bits() {
  unsigned n = 0;
  // a step that stops changes nothing, except after a loop-writing instruction (reported)
  while (!q_.empty() && pvalid_ && lw_ < 0 && n < kStepLimit) {
    if (step() != S_OK) return;
    ++n;
  }
}

bool Decoder::walk_to_stop(Stop want, const char* what) {
  if (!pvalid_) return fail(std::string("PC unresolved at ") + what);
  for (uint32_t n = 0; n < kStepLimit; ++n) {
    const Stop s = step();
    if (s == S_OK) continue;
    if (s == want) {
      if (!q_.empty()) {
        return fail(std::string(what) + ": " + std::to_string(q_.size()) +
                    " outcome bits left at " + hex(p_));
      }
      return true;
    }
    return fail(std::string(what) + ": the walk stops at " + stop_name(s) + " at " + hex(p_));
  }
  return fail(std::string(what) + ": no stop within the step limit");
}

bool Decoder::walk_to_pc_once(uint32_t target, const uint32_t* hint, std::string& why) {
  for (uint32_t n = 0; n < kStepLimit; ++n) {
    if (pvalid_ && q_.empty() && p_ == target &&
        (hint == nullptr || (lp_[0].count == hint[0] && lp_[1].count == hint[1]))) {
      return true;
    }
    const Stop s = step();
    // with a hint, a stop at a loop setup of loop i is the hinted pass when the other loop's
    // count equals the hint's (loop i's registers come with a later pair); after a loop CSR
    // instruction the loop registers are not known: the hint is not met, the walk without it
    // decides
    if (s == S_LW && hint != nullptr &&
        (pvalid_ || lw_ < 0 || lw_ > 1 || lp_[1 - lw_].count != hint[1 - lw_])) {
      why = "a loop-writing instruction before the hinted pass";
      return false;
    }
    // a loop setup leaves p unresolved: the carried PC resolves it (its LCTX pair comes with
    // a later group); after a loop CSR instruction the walk goes on
    if (s == S_LW && !pvalid_) {
      p_ = target;
      pvalid_ = true;
      lw_ = -1;
      if (q_.empty()) return true;
    }
    if (s == S_LW) continue;
    if (s != S_OK) {
      why = std::string("the walk to ") + hex(target) + " stops at " + stop_name(s) + " at " +
            hex(p_) + " (" + std::to_string(q_.size()) + " outcome bits queued)";
      return false;
    }
  }
  why = "no arrival at " + hex(target) + " within the step limit";
  return false;
}

bool Decoder::walk_to_pc(uint32_t target, const uint32_t* hint, const char* what) {
  if (!pvalid_) return fail(std::string("PC unresolved at ") + what);
  std::string why;
  if (hint != nullptr) {
    const State s = save();
    if (walk_to_pc_once(target, hint, why)) return true;
    restore(s);
  }
  if (walk_to_pc_once(target, nullptr, why)) return true;
  return fail(std::string(what) + ": " + why);
}

// Loop counts of the LCTX pair starting at packet j (PAD, BMAP and TS may precede it, and a
// SYNC of the same event: its pair describes the same point)
bool Decoder::lctx_pair_from(size_t j, uint32_t out[2]) const {
  unsigned got = 0;
  for (; j < pkts_.size() && got < 2; ++j) {
    const Packet& p = pkts_[j];
    if (p.type == P_PAD || p.type == P_TS || p.type == P_BMAP) continue;
    if (p.type == P_SYNC && got == 0) continue;
    if (p.type != P_LCTX || p.lidx != got) return false;
    out[got++] = p.flag ? p.lcount : 0u;
  }
  return got == 2;
}

// The loop counts that describe the point of packet i later in the stream (see the header)
bool Decoder::hint_after(size_t i, uint32_t out[2]) const {
  const PType t = pkts_[i].type;
  if (t == P_SYNC) return lctx_pair_from(i + 1, out);
  int depth = 0;
  for (size_t j = i + 1; j < pkts_.size(); ++j) {
    const PType u = pkts_[j].type;
    // a gap or a stop hides the matching packet; a periodic SYNC inside a handler does not
    if (u == P_OVF || u == P_OFF) return false;
    if (t == P_HALT) {
      if (u == P_SYNC) return false;
      if (u == P_RESUME) return lctx_pair_from(j + 1, out);
      continue;
    }
    if (u == P_INT || u == P_EXC) depth++;
    if (u == P_RET) {
      if (depth == 0) {
        // the first traced cycle after a RET has an LCTX pair; an INT before it is an entry
        // in that cycle, at the return target, and its pair shows the entry's cleared loops:
        // the returned-to context is given after the RET that matches this INT (nothing of
        // that context retires in between)
        size_t x = j + 1;
        while (x < pkts_.size() && (pkts_[x].type == P_PAD || pkts_[x].type == P_TS ||
                                    pkts_[x].type == P_BMAP)) {
          ++x;
        }
        if (x < pkts_.size() && pkts_[x].type == P_INT) {
          j = x;
          continue;
        }
        return lctx_pair_from(j + 1, out);
      }
      depth--;
    }
  }
  return false;
}

// The packet before the current one is a SYNC, the last item (nothing walked since). Its LCTX
// pair has not come yet: an INT or RESUME after that pair is of a later event
bool Decoder::just_synced() const {
  return cur_ > 0 && pkts_[cur_ - 1].type == P_SYNC && !items_.empty() &&
         items_.back().kind == IT_SYNC;
}

// A carried PC resolves a PC left unresolved by a loop setup
bool Decoder::resolve_lw(uint32_t pc) {
  if (lw_ >= 0 && !pvalid_) {
    p_ = pc;
    pvalid_ = true;
  }
  lw_ = -1;
  return true;
}

bool Decoder::decode() {
  synced_ = false;
  pvalid_ = false;
  q_.clear();
  lw_ = -1;
  group_lctx_ = 0;
  priv_ = 3;
  ts_ = 0;
  bool halted = false;
  for (cur_ = 0; cur_ < pkts_.size(); ++cur_) {
    Packet& pk = pkts_[cur_];
    pcount_[pk.type]++;
    if (pk.type == P_PAD) {
      pad_bytes_++;
      continue;
    }
    if (pk.type == P_OVF) {
      if (synced_) report(IT_GAP, 0, pk.count);
      synced_ = false;
      continue;
    }
    if (!synced_ && pk.type != P_SYNC) continue;   // nothing before the first (next) SYNC
    uint32_t hint[2];
    // after a RET or CHAIN whose LCTX pair has not come yet (lw_ == 3) the loop registers are
    // not known: the packet is in the first traced cycle after the MRET, the walk is empty
    const bool has_hint =
        (pk.type == P_SYNC || pk.type == P_EXC || pk.type == P_INT || pk.type == P_HALT) &&
        lw_ != 3 && hint_after(cur_, hint);
    switch (pk.type) {
      case P_SYNC:
        if (!synced_ || halted) {
          synced_ = true;
          halted = false;
          p_ = pk.pc;
          pvalid_ = true;
          q_.clear();
          report(IT_SYNC, pk.pc, 1);
        } else {
          if (lw_ >= 0 && !pvalid_) resolve_lw(pk.pc);
          if (!walk_to_pc(pk.pc, has_hint ? hint : nullptr, "SYNC")) return false;
          report(IT_SYNC, pk.pc, 0);
        }
        r_ = pk.pc;
        lw_ = -1;
        priv_ = pk.flag ? 3u : 0u;
        if (pk.len == 9u) ts_ = pk.ts;
        group_lctx_ = 2;
        break;
      case P_BMAP:
        for (uint32_t i = 0; i < pk.nbits; ++i) q_.push_back(((pk.bits >> i) & 1u) != 0u);
        walk_bits();
        break;
      case P_ITGT:
        pk.a[0] = addr(pk.k[0], pk.f[0]);
        if (lw_ >= 0 && !pvalid_) return fail("ITGT while the PC is unresolved");
        lw_ = -1;
        if (!walk_to_stop(S_IND, "ITGT")) return false;
        report(IT_INSN, p_, IA_IND);
        p_ = pk.a[0];
        break;
      case P_RET:
      case P_CHAIN:
        pk.a[0] = addr(pk.k[0], pk.f[0]);
        if (lw_ >= 0 && !pvalid_) return fail("RET/CHAIN while the PC is unresolved");
        lw_ = -1;
        if (!walk_to_stop(S_MRET, ptype_name(pk.type))) return false;
        report(IT_INSN, p_, (pk.type == P_RET) ? IA_RET : (IA_CHAIN | pk.cause));
        p_ = pk.a[0];
        if (pk.type == P_RET) priv_ = pk.flag ? 3u : 0u;
        lw_ = 3;   // the LCTX pair of the returned-to (or chained) context follows
        lw_pc_ = p_;
        break;
      case P_EXC:
        pk.a[0] = addr(pk.k[0], pk.f[0]);
        pk.a[1] = addr(pk.k[1], pk.f[1]);
        resolve_lw(pk.a[0]);
        if (!walk_to_pc(pk.a[0], has_hint ? hint : nullptr, "EXC")) return false;
        report(IT_TRAP, pk.a[0], pk.cause);
        p_ = pk.a[1];
        priv_ = 3;
        break;
      case P_INT:
        pk.a[0] = addr(pk.k[0], pk.f[0]);
        pk.a[1] = addr(pk.k[1], pk.f[1]);
        resolve_lw(pk.a[0]);
        // INT comes before SYNC in an event (doc/trace.rst, Events and ordering); a stream with
        // the SYNC first at the handler's PC is accepted too: then there is nothing to walk
        if (!(just_synced() && p_ == pk.a[1] && p_ != pk.a[0]) &&
            !walk_to_pc(pk.a[0], has_hint ? hint : nullptr, "INT")) {
          return false;
        }
        priv_ = 3;
        report(IT_INT, pk.a[1], pk.cause | (pk.flag << 7));
        p_ = pk.a[1];
        group_lctx_ = 2;
        break;
      case P_HALT:
        pk.a[0] = addr(pk.k[0], pk.f[0]);
        resolve_lw(pk.a[0]);
        if (!walk_to_pc(pk.a[0], has_hint ? hint : nullptr, "HALT")) return false;
        report(IT_HALT, pk.a[0], 0);
        halted = true;
        break;
      case P_RESUME:
        pk.a[0] = addr(pk.k[0], pk.f[0]);
        // without HALT only as the first packet after a SYNC at the same PC (the SYNC of a
        // resume after a stopped trace, or a periodic one in the same event)
        if (!halted && !(just_synced() && p_ == pk.a[0])) return fail("RESUME without HALT");
        halted = false;
        p_ = pk.a[0];
        pvalid_ = true;
        lw_ = -1;
        q_.clear();
        priv_ = pk.flag ? 3u : 0u;
        report(IT_RESUME, p_, 0);
        group_lctx_ = 2;
        break;
      case P_OFF:
        pk.a[0] = addr(pk.k[0], pk.f[0]);
        resolve_lw(pk.a[0]);
        if (!halted && !walk_to_pc(pk.a[0], nullptr, "OFF")) return false;
        report(IT_OFF, pk.a[0], 0);
        synced_ = false;
        halted = false;
        break;
      case P_LCTX: {
        const uint32_t i = pk.lidx;
        const bool in_group = group_lctx_ > 0;
        if (in_group) {
          group_lctx_--;
        } else if (lw_ < 0) {
          if (!walk_to_stop(S_LW, "LCTX")) return false;
        }
        if (pk.flag) {
          lp_[i] = {pk.lstart, pk.lend, pk.lcount};
        } else {
          lp_[i].count = 0;
        }
        if (!in_group && i == 1u) {
          if (lw_ == 0 || lw_ == 1) {
            Insn in;
            const Loop& l = lp_[lw_];
            if (!fetch(lw_pc_, in)) return fail("loop setup outside the image");
            if (l.count != 0u && l.end != in.target) {
              return fail("LCTX end " + hex(l.end) + " differs from the setup's " +
                          hex(in.target));
            }
            p_ = (l.count == 0u) ? in.target : l.start;
            pvalid_ = true;
          }
          lw_ = -1;
        }
        break;
      }
      case P_TS:
        ts_ += pk.ts;
        break;
      default:
        break;
    }
  }
  return true;
}

bool Decoder::run(uint32_t start, bool search) {
  items_.clear();
  err_.clear();
  for (auto& c : pcount_) c = 0;
  pad_bytes_ = 0;
  start_off_ = start;
  if (search) {
    bool found = false;
    for (uint32_t o = start; o < bytes_.size(); ++o) {
      if ((bytes_[o] & 0x3Fu) != 0x0Cu) continue;
      // a SYNC is followed by LCTX for loop 0 and loop 1 (doc/trace.rst, SYNC)
      const uint32_t l0 = o + ((bytes_[o] & 0x80u) ? 9u : 5u);
      if (l0 + 1u >= bytes_.size() || (bytes_[l0] != 0x4Eu) || (bytes_[l0 + 1] & 0x7Fu) != 0u) {
        continue;
      }
      // the first SYNC from which the rest parses and decodes
      if (parse(o, false)) {
        items_.clear();
        err_.clear();
        for (auto& c : pcount_) c = 0;
        pad_bytes_ = 0;
        if (decode()) {
          start_off_ = o;
          found = true;
          break;
        }
      }
    }
    if (!found) {
      err_ = "no SYNC from which the stream decodes";
      return false;
    }
    return true;
  } else if (!parse(start, true)) {
    // decode what was parsed; the format error stays the verdict
    const std::string e = err_;
    decode();
    err_ = e;
    return false;
  }
  return decode();
}

}  // namespace od_trc

// ---------------------------------------------------------------------------------------------
// DPI-C layer
// ---------------------------------------------------------------------------------------------
namespace {
od_trc::Decoder* dec(void* h) { return static_cast<od_trc::Decoder*>(h); }
}  // namespace

extern "C" {

void* od_trc_dec_new() { return new od_trc::Decoder(); }
void od_trc_dec_free(void* h) { delete dec(h); }
void od_trc_dec_region(void* h, unsigned base, unsigned bytes) { dec(h)->add_region(base, bytes); }
void od_trc_dec_write_word(void* h, unsigned addr, unsigned w) { dec(h)->write_word(addr, w); }
void od_trc_dec_push_word(void* h, unsigned lo, unsigned hi) {
  dec(h)->push_word(static_cast<uint64_t>(lo) | (static_cast<uint64_t>(hi) << 32));
}
void od_trc_dec_push_byte(void* h, unsigned b) { dec(h)->push_byte(static_cast<uint8_t>(b)); }
void od_trc_dec_clear(void* h) { dec(h)->clear_stream(); }
unsigned od_trc_dec_run(void* h, unsigned start, unsigned search) {
  return dec(h)->run(start, search != 0u) ? 1u : 0u;
}
const char* od_trc_dec_error(void* h) {
  static std::string e;
  e = dec(h)->error();
  return e.c_str();
}
unsigned od_trc_dec_items(void* h) { return static_cast<unsigned>(dec(h)->items().size()); }
// item i: which 0 kind, 1 pc, 2 aux, 3 priv, 4 packet index
unsigned od_trc_dec_item(void* h, unsigned i, unsigned which) {
  const auto& it = dec(h)->items().at(i);
  switch (which) {
    case 0: return it.kind;
    case 1: return it.pc;
    case 2: return it.aux;
    case 3: return it.priv;
    default: return it.pkt;
  }
}
unsigned od_trc_dec_bytes(void* h) { return static_cast<unsigned>(dec(h)->stream_bytes()); }
unsigned od_trc_dec_count(void* h, unsigned type) {
  return (type < od_trc::P_NUM) ? dec(h)->count_of(static_cast<od_trc::PType>(type)) : 0u;
}
unsigned od_trc_dec_start(void* h) { return dec(h)->start_off(); }

}  // extern "C"
