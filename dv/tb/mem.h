// Sparse byte memories and wide-signal helpers
#pragma once

#include <array>
#include <cstdint>
#include <cstring>
#include <unordered_map>
#include <vector>

#include "verilated.h"

namespace tb {

class SparseMem {
 public:
  uint8_t get(uint64_t a) const {
    auto it = pages_.find(a >> 12);
    return it == pages_.end() ? 0 : it->second[a & 4095];
  }
  void set(uint64_t a, uint8_t v) { page(a)[a & 4095] = v; }
  void read(uint64_t a, uint8_t* d, size_t n) const {
    for (size_t i = 0; i < n; i++) d[i] = get(a + i);
  }
  void write(uint64_t a, const uint8_t* d, size_t n) {
    for (size_t i = 0; i < n; i++) set(a + i, d[i]);
  }
  std::vector<uint8_t> read(uint64_t a, size_t n) const {
    std::vector<uint8_t> v(n);
    read(a, v.data(), n);
    return v;
  }
  uint32_t rd32(uint64_t a) const {
    uint32_t v = 0;
    for (int i = 3; i >= 0; i--) v = (v << 8) | get(a + i);
    return v;
  }
  uint64_t rd64(uint64_t a) const { return rd32(a) | (uint64_t)rd32(a + 4) << 32; }
  void wr32(uint64_t a, uint32_t v) {
    for (int i = 0; i < 4; i++) set(a + i, (v >> (8 * i)) & 0xff);
  }
  void wr64(uint64_t a, uint64_t v) {
    wr32(a, (uint32_t)v);
    wr32(a + 4, (uint32_t)(v >> 32));
  }
  void clear() { pages_.clear(); }

 private:
  std::array<uint8_t, 4096>& page(uint64_t a) {
    auto it = pages_.find(a >> 12);
    if (it == pages_.end()) {
      it = pages_.emplace(a >> 12, std::array<uint8_t, 4096>{}).first;
    }
    return it->second;
  }
  std::unordered_map<uint64_t, std::array<uint8_t, 4096>> pages_;
};

// One 256-bit beat as bytes
using Beat = std::array<uint8_t, 32>;

template <std::size_t W>
inline Beat beat_of(const VlWide<W>& w) {
  Beat b;
  for (int i = 0; i < 32; i++) b[i] = (w[i / 4] >> (8 * (i % 4))) & 0xff;
  return b;
}

template <std::size_t W>
inline void beat_to(VlWide<W>& w, const Beat& b) {
  for (int i = 0; i < 8; i++) {
    w[i] = b[4 * i] | b[4 * i + 1] << 8 | b[4 * i + 2] << 16 | (uint32_t)b[4 * i + 3] << 24;
  }
}

// Bit field of a wide word
template <std::size_t W>
inline uint64_t bits(const VlWide<W>& w, int lo, int n) {
  uint64_t v = 0;
  for (int i = 0; i < n; i++) {
    int b = lo + i;
    v |= (uint64_t)((w[b / 32] >> (b % 32)) & 1) << i;
  }
  return v;
}

// Flash content of a block that was never written
inline uint8_t flash_fill(int ns, uint64_t lba, unsigned byte) {
  uint64_t x = (uint64_t)ns * 0x9e3779b97f4a7c15ull ^ lba * 0xbf58476d1ce4e5b9ull ^ (byte / 8) * 0x94d049bb133111ebull;
  x ^= x >> 31;
  x *= 0xd6e8feb86659fd93ull;
  x ^= x >> 29;
  return (x >> (8 * (byte % 8))) & 0xff;
}

}  // namespace tb
