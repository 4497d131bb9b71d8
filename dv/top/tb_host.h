// Host ring reader and report fields

#ifndef TB_HOST_H
#define TB_HOST_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "tb_bench.h"
#include "tb_check.h"
#include "tb_regs.h"

namespace tb {

using Words = std::array<uint32_t, 8>;

struct Report {
  uint16_t seq;
  int carrier;
  int sig;
  int ending;
  bool pair;
  uint16_t slot;
  int16_t timing;
  int16_t freq;
  int pw;
  int md;
  int m_code;
  uint32_t cpre;
  uint32_t cuw;
  uint32_t noise;
  uint32_t pos;
};

inline Report decode(const Words& w) {
  Report r;
  r.seq = static_cast<uint16_t>(w[0]);
  r.carrier = (w[0] >> 16) & 0xf;
  r.sig = (w[0] >> 20) & 0xf;
  r.ending = (w[0] >> 24) & 3;
  r.pair = (w[0] >> 26) & 1;
  r.slot = static_cast<uint16_t>(w[1]);
  r.timing = static_cast<int16_t>(w[1] >> 16);
  r.freq = static_cast<int16_t>(w[2]);
  r.pw = (w[2] >> 16) & 0x1f;
  r.md = (w[2] >> 21) & 0x1f;
  r.m_code = (w[2] >> 26) & 3;
  r.cpre = w[3];
  r.cuw = w[4];
  r.noise = w[5];
  r.pos = w[6] & 0x1fff;
  return r;
}

inline std::string describe(const Words& w) {
  Report r = decode(w);
  char buf[256];
  snprintf(buf, sizeof buf,
           "seq %u carrier %d sig %d %s slot %u timing %d freq %d pw %d md %d m %d cpre %u "
           "cuw %u noise %u pos %u%s",
           r.seq, r.carrier, r.sig, r.ending == 1 ? "PTI" : r.ending == 2 ? "MDP" : "bad-ending",
           r.slot, r.timing, r.freq, r.pw, r.md, r.m_code, r.cpre, r.cuw, r.noise, r.pos,
           r.pair ? " pair" : "");
  return buf;
}

// Bits that must read as zero; word 0 bit 26 is the pair flag, compared with the model
inline bool reserved_clear(const Words& w) {
  return (w[0] >> 27) == 0 && (w[2] >> 28) == 0 && (w[6] >> 13) == 0 && w[7] == 0;
}

inline Words slot_words(const Slot& s) {
  Words w;
  for (int i = 0; i < 8; ++i)
    w[i] = s[4 * i] | (s[4 * i + 1] << 8) | (s[4 * i + 2] << 16) |
           (static_cast<uint32_t>(s[4 * i + 3]) << 24);
  return w;
}

struct SeenReport {
  Words words;
  uint32_t slot;
  uint64_t read_cycle;
  uint64_t bresp_cycle;
};

// Software side of the report ring
template <class Dut>
class RingReader {
 public:
  explicit RingReader(Bench<Dut>& bench) : bench_(bench) {}

  std::vector<SeenReport> seen;
  uint64_t base = 0x12340000ull;
  uint32_t size = 16;
  uint32_t rd = 0;

  // Program the ring with the DMA stopped and poison every slot
  void setup(uint64_t ring_base, uint32_t ring_size) {
    base = ring_base;
    size = ring_size;
    rd = 0;
    bench_.write(reg::kRingBaseLo, static_cast<uint32_t>(base));
    bench_.write(reg::kRingBaseHi, static_cast<uint32_t>(base >> 32));
    bench_.write(reg::kRingSize, size);
    bench_.write(reg::kRingRd, 0);
    bench_.axi.set_ring(base, size);
    for (uint32_t i = 0; i < size; ++i) bench_.axi.poison(addr(i));
  }

  // Take the base and size that the block has accepted, keeping RING_RD, and poison the new
  // ring. The old ring must have been read up to RING_WR first.
  void adopt(uint64_t ring_base, uint32_t ring_size) {
    base = ring_base;
    size = ring_size;
    bench_.axi.set_ring(base, size);
    for (uint32_t i = 0; i < size; ++i) bench_.axi.poison(addr(i));
  }

  uint64_t addr(uint32_t slot) const { return base + uint64_t{kReportBytes} * slot; }

  // Read the slots up to RING_WR, or the first limit of them, check them, and hand them back
  int service(int limit = -1) {
    uint32_t wr = bench_.read(reg::kRingWr) & 0xffff;
    if (!expect(wr < size, "RING_WR %u outside a ring of %u", wr, size)) return 0;
    int count = 0;
    while (rd != wr && count != limit) {
      SeenReport r;
      r.slot = rd;
      r.words = slot_words(bench_.axi.read_slot(addr(rd)));
      r.read_cycle = bench_.now();
      r.bresp_cycle = bench_.axi.okay_cycle(addr(rd));
      check(r);
      seen.push_back(r);
      bench_.axi.poison(addr(rd));
      rd = (rd + 1) % size;
      ++count;
    }
    if (count) bench_.write(reg::kRingRd, rd);
    return count;
  }

 private:
  void check(const SeenReport& r) {
    bool poisoned = true;
    for (uint32_t w : r.words) poisoned = poisoned && w == 0xa5a5a5a5u;
    if (poisoned) {
      error("ring slot %u shown by RING_WR but never written with OKAY", r.slot);
      return;
    }
    expect(r.bresp_cycle != 0, "ring slot %u has no OKAY response", r.slot);
    expect(reserved_clear(r.words), "ring slot %u: reserved bits set: %s", r.slot,
           describe(r.words).c_str());
    Report d = decode(r.words);
    expect(d.ending == 1 || d.ending == 2, "ring slot %u: ending %d", r.slot, d.ending);
    if (!seen.empty()) {
      uint16_t prev = decode(seen.back().words).seq;
      uint16_t step = static_cast<uint16_t>(d.seq - prev);
      expect(step >= 1 && step < 0x8000, "ring slot %u: sequence %u after %u (stale or reordered)",
             r.slot, d.seq, prev);
    }
    info("report in slot %u: %s", r.slot, describe(r.words).c_str());
  }

  Bench<Dut>& bench_;
};

}  // namespace tb

#endif
