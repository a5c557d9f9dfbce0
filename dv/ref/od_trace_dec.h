// od_trace_dec: decoder of the instruction trace stream of doc/trace.rst, written from that page
// (packet format, compressed addresses, events and ordering, decoder algorithm). It takes the
// byte stream (64-bit words, byte 0 in bits [7:0]) and the program image, and rebuilds the
// sequence of traced instructions: every retired PC, the trapping instructions, the interrupt
// entries, returns, tail chains, halts, resumes, trace-off points and overflow gaps. The image
// walk follows doc/isa.rst for instruction lengths, branch, jump and loop-setup targets and the
// hardware-loop rule.
// Lookahead (not in the page's algorithm, see doc/known_issues.rst): a walk to a carried PC
// inside a hardware-loop body passes that PC once per iteration; the decoder then stops where
// the loop counts equal those of the LCTX pair that describes the same point later in the
// stream (after the matching RET for EXC and INT, after RESUME for HALT, the SYNC's own pair).
// For EXC and INT the search passes periodic SYNCs; when an INT follows the matching RET in
// the first traced cycle after it (an entry at the return target, whose pair shows cleared
// loops), the pair after that INT's own matching RET is taken; a SYNC before the pair, in the
// same event, is passed. A walk with a hint stops at a loop setup of loop i only when the other
// loop's count equals the hint's. After a RET or CHAIN whose pair has not come yet the loop
// registers are not known and no hint is used (the walk is empty: the event is in the first
// traced cycle after the MRET).
#ifndef OD_TRACE_DEC_H
#define OD_TRACE_DEC_H

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace od_trc {

// One decoded item, in program order
enum Kind : uint32_t {
  IT_INSN = 0,    // instruction retired at pc (aux: IA_* flags)
  IT_TRAP = 1,    // instruction at pc trapped (did not retire); aux = cause
  IT_INT = 2,     // interrupt entry before the instruction at pc (the handler's first);
                  // aux = source ID | (O << 7)
  IT_HALT = 3,    // core halted, next PC pc
  IT_RESUME = 4,  // core resumed at pc
  IT_OFF = 5,     // trace stopped; pc = first instruction not traced
  IT_SYNC = 6,    // synchronization at pc; aux = 1 when it starts a segment (after a gap)
  IT_GAP = 7,     // overflow: aux = lost packet count
};
constexpr uint32_t IA_RET = 1u << 8;     // the instruction is the MRET of a RET
constexpr uint32_t IA_CHAIN = 1u << 9;   // the MRET of a CHAIN ([6:0] the chained source)
constexpr uint32_t IA_IND = 1u << 10;    // indirect jump (ITGT)

struct Item {
  Kind kind;
  uint32_t pc;
  uint32_t aux;
  uint32_t priv;   // decoder's privilege (3 machine, 0 user) for IT_INSN and IT_TRAP
  uint32_t pkt;    // index of the packet that produced it
};

// One parsed packet
enum PType : uint32_t {
  P_PAD, P_BMAP, P_ITGT, P_EXC, P_INT, P_RET, P_CHAIN, P_SYNC, P_OVF, P_HALT, P_RESUME, P_OFF,
  P_LCTX, P_TS, P_NUM
};
struct Packet {
  PType type;
  uint32_t off;       // byte offset in the stream
  uint32_t len;       // bytes
  uint32_t nbits;     // BMAP
  uint32_t bits;      // BMAP outcome bits (bit i = outcome i)
  uint32_t k[2];      // address field sizes
  uint32_t f[2];      // address fields (raw low bytes of v)
  uint32_t a[2];      // decoded addresses (filled by the decoder)
  uint32_t cause;     // EXC cause, INT/CHAIN source ID
  uint32_t flag;      // INT O, RET/SYNC/RESUME P, SYNC T, LCTX A
  uint32_t pc;        // SYNC PC
  uint32_t ts;        // SYNC timestamp, TS delta
  uint32_t count;     // OVF count
  uint32_t lidx;      // LCTX loop index
  uint32_t lstart, lend, lcount;
};

const char* ptype_name(PType t);

class Decoder {
 public:
  // Memory: regions of the image (bytes), then its 32-bit words
  void add_region(uint32_t base, uint32_t bytes);
  void write_word(uint32_t addr, uint32_t w);
  void push_byte(uint8_t b) { bytes_.push_back(b); }
  void push_word(uint64_t w);
  void clear_stream();
  // Parses the stream from byte `start` (0, or the search start of a wrapped RAM) and decodes
  // it. search: the oldest bytes are not a packet boundary (a wrapped RAM): the first offset
  // from `start` with a SYNC header from which the rest parses is taken. Returns false on a
  // format error (error() says where and why); the items up to the error are kept.
  bool run(uint32_t start = 0, bool search = false);
  const std::vector<Item>& items() const { return items_; }
  const std::vector<Packet>& packets() const { return pkts_; }
  const std::string& error() const { return err_; }
  size_t stream_bytes() const { return bytes_.size(); }
  uint32_t start_off() const { return start_off_; }
  uint32_t count_of(PType t) const { return pcount_[t]; }
  uint32_t pad_bytes() const { return pad_bytes_; }
  uint64_t timestamp() const { return ts_; }

  // Instruction classes of the walk (public for the self-test)
  enum Cls { C_PLAIN, C_BRANCH, C_JUMP, C_IND, C_MRET, C_SETUP, C_LPCSR, C_BARRIER, C_NONE };
  struct Insn {
    Cls cls;
    uint32_t len;
    uint32_t target;   // branch/jump target, loop-setup end
    uint32_t loop;     // loop-setup loop index
    uint32_t count;    // LPSETUPI count
  };
  bool fetch(uint32_t pc, Insn& in) const;

 private:
  struct Region {
    uint32_t base;
    std::vector<uint8_t> mem;
  };
  struct Loop {
    uint32_t start, end, count;
  };
  struct State {
    bool pvalid;
    uint32_t p;
    std::deque<bool> q;
    Loop lp[2];
    uint32_t priv;
    int lw;            // pending loop-writer: -1 none, 0/1 loop setup of loop i, 2 CSR
    uint32_t lw_pc;    // its PC
    size_t nitems;
  };
  enum Stop { S_OK, S_BRANCH, S_IND, S_MRET, S_LW, S_BARRIER, S_NOIMG };

  bool parse(uint32_t start, bool stop_on_error);
  bool parse_one(uint32_t off, Packet& p, std::string& why) const;
  bool decode();
  bool fail(const std::string& why);
  uint32_t addr(uint32_t k, uint32_t field);
  Stop step();
  bool walk_to_stop(Stop want, const char* what);
  bool walk_to_pc(uint32_t target, const uint32_t* hint, const char* what);
  bool walk_to_pc_once(uint32_t target, const uint32_t* hint, std::string& why);
  void walk_bits();
  bool hint_after(size_t i, uint32_t out[2]) const;
  bool lctx_pair_from(size_t j, uint32_t out[2]) const;
  void report(Kind k, uint32_t pc, uint32_t aux);
  State save() const;
  void restore(const State& s);
  bool resolve_lw(uint32_t pc);
  bool just_synced() const;

  std::vector<Region> regions_;
  std::vector<uint8_t> bytes_;
  std::vector<Packet> pkts_;
  std::vector<Item> items_;
  std::string err_;
  uint32_t start_off_ = 0;
  uint32_t pcount_[P_NUM] = {};
  uint32_t pad_bytes_ = 0;
  // decoder state
  bool synced_ = false;
  bool pvalid_ = false;
  uint32_t p_ = 0;
  uint32_t r_ = 0;
  std::deque<bool> q_;
  Loop lp_[2] = {};
  uint32_t priv_ = 3;
  uint64_t ts_ = 0;
  int lw_ = -1;
  uint32_t lw_pc_ = 0;
  int group_lctx_ = 0;   // LCTX packets still belonging to a SYNC, INT or RESUME group
  size_t cur_ = 0;       // packet being decoded
};

}  // namespace od_trc

#endif
