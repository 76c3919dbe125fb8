// SGLs laid out block by block for the review, reset and performance tests
#pragma once

#include "tests.h"

namespace tb {

// Data blocks in walk order and how they are placed. A block of at most
// 4 KiB never crosses a host page, and `gap` bytes stay free behind each, so
// with a gap no two blocks touch and each is a host access of its own.
struct SglShape {
  std::vector<uint32_t> blocks;
  unsigned chain = 256;            // descriptors per segment, the last naming the next
  std::vector<unsigned> segments;  // data blocks per segment, in place of chain
  bool single = false;             // SGL1 is the only data block
  unsigned first_offset = 0;       // of the first segment in its page
  unsigned gap = 0;
  unsigned psdt = 1;
  bool last_as_segment = false;  // the final segment named by a Segment descriptor
  int bad_block = -1;            // data block whose descriptor gets the reserved type Fh
};

// Addresses and lengths the builder chose
struct SglPlace {
  std::vector<std::pair<uint64_t, uint32_t>> blocks;
  std::vector<std::pair<uint64_t, uint32_t>> segments;
};

inline bool is_sgl_segment(uint64_t a) { return a >= SGL_REGION && a < SGL_REGION + REGION_SIZE; }

inline SglShape even_blocks(size_t len, uint32_t size) {
  SglShape s;
  s.blocks.assign(len / size, size);
  if (len % size) s.blocks.push_back(len % size);
  return s;
}

inline SglShape page_blocks(size_t len) { return even_blocks(len, 4096); }

inline SglShape single_block(size_t len) {
  SglShape s;
  s.blocks = {(uint32_t)len};
  s.single = true;
  return s;
}

// Dword sizes from lo to hi bytes, the last cut to fit
inline SglShape random_blocks(size_t len, uint32_t lo, uint32_t hi) {
  SglShape s;
  for (size_t at = 0; at < len;) {
    uint32_t n = (uint32_t)std::min<size_t>(4 * urand(lo / 4, hi / 4), len - at);
    s.blocks.push_back(n);
    at += n;
  }
  return s;
}

// Page-sized blocks, but chunk `chunk` made of `count` equal blocks
inline SglShape tiny_chunk(size_t len, unsigned chunk, unsigned count) {
  SglShape s;
  for (size_t k = 0; k < len / 4096; k++) {
    if (k == chunk)
      s.blocks.insert(s.blocks.end(), count, 4096 / count);
    else
      s.blocks.push_back(4096);
  }
  return s;
}

// Nine blocks a chunk, so five records each
inline SglShape nine_per_chunk(size_t len) {
  SglShape s;
  for (size_t k = 0; k < len / 4096; k++) {
    s.blocks.insert(s.blocks.end(), 8, 452);
    s.blocks.push_back(480);
  }
  return s;
}

// Lays out the shape in host memory for a command of c.len bytes and fills
// SGL1 and PSDT. The reference model walks the result again at submission.
inline void lay_sgl(Env& env, Cmd& c, const SglShape& s, SglPlace* place) {
  struct Desc {
    uint64_t addr;
    uint32_t len;
    unsigned id;
  };
  c.sgl = true;
  c.pages.clear();
  c.list_pages.clear();
  c.pieces.clear();
  c.dw[0] = (c.dw[0] & ~0xc000u) | (s.psdt & 3) << 14;

  // Data blocks
  std::vector<Desc> data;
  uint64_t page = 0;
  size_t cursor = 0, at = 0;
  for (uint32_t n : s.blocks) {
    if (n > 4096) {
      size_t npages = (n + 4095) / 4096;
      page = env.alloc_run(DATA_REGION, npages);
      for (size_t i = 0; i < npages; i++) c.pages.push_back(page + 4096 * i);
      cursor = 4096 * npages;
    } else if (!page || cursor + n > 4096) {
      page = env.alloc_page(DATA_REGION);
      c.pages.push_back(page);
      cursor = 0;
    }
    uint64_t a = n > 4096 ? page : page + cursor;
    if (n <= 4096) cursor += n + s.gap;
    data.push_back({a, n, SGL_DATA << 4});
    if (at < c.len && n) c.pieces.push_back({a, std::min<size_t>(n, c.len - at), at});
    at += n;
  }
  if (at < c.len) fail("test bug: SGL shape describes %zu of %zu bytes", at, c.len);
  if (s.bad_block >= 0) data[s.bad_block].id = 0xf0;
  if (place)
    for (auto& d : data) place->blocks.push_back({d.addr, d.len});

  if (s.single) {
    c.dw[6] = (uint32_t)data[0].addr;
    c.dw[7] = (uint32_t)(data[0].addr >> 32);
    c.dw[8] = data[0].len;
    c.dw[9] = (uint32_t)data[0].id << 24;
    c.index_pieces();
    return;
  }

  // Segments, each but the last ending in a pointer to the next
  std::vector<std::vector<Desc>> segs;
  size_t k = 0;
  for (size_t g = 0; k < data.size(); g++) {
    size_t left = data.size() - k;
    size_t take = g < s.segments.size() ? s.segments[g] : left <= s.chain ? left : s.chain - 1;
    segs.emplace_back(data.begin() + k, data.begin() + k + std::min(take, left));
    k += take;
  }
  for (size_t g = 0; g + 1 < segs.size(); g++) segs[g].push_back({0, 0, 0});
  std::vector<uint64_t> at_addr;
  for (size_t g = 0; g < segs.size(); g++) {
    size_t bytes = 16 * segs[g].size();
    unsigned offset = g ? 0 : s.first_offset;
    size_t npages = (offset + bytes + 4095) / 4096;
    uint64_t first = env.alloc_run(SGL_REGION, npages);
    for (size_t i = 0; i < npages; i++) c.list_pages.push_back(first + 4096 * i);
    at_addr.push_back(first + offset);
  }
  auto pointer = [&](size_t g) {
    unsigned type = g + 1 == segs.size() && !s.last_as_segment ? SGL_LAST : SGL_SEGMENT;
    return Desc{at_addr[g], (uint32_t)(16 * segs[g].size()), type << 4};
  };
  for (size_t g = 0; g + 1 < segs.size(); g++) segs[g].back() = pointer(g + 1);
  for (size_t g = 0; g < segs.size(); g++) {
    for (size_t p = 0; p < segs[g].size(); p++) {
      uint64_t a = at_addr[g] + 16 * p;
      env.host.mem.wr64(a, segs[g][p].addr);
      env.host.mem.wr32(a + 8, segs[g][p].len);
      env.host.mem.wr32(a + 12, (uint32_t)segs[g][p].id << 24 | (uint32_t)urand(0, 0xffffff));
    }
    env.place_decoys(at_addr[g], at_addr[g] + 16 * segs[g].size());
    if (place) place->segments.push_back({at_addr[g], (uint32_t)(16 * segs[g].size())});
  }
  Desc sgl1 = pointer(0);
  c.dw[6] = (uint32_t)sgl1.addr;
  c.dw[7] = (uint32_t)(sgl1.addr >> 32);
  c.dw[8] = sgl1.len;
  c.dw[9] = (uint32_t)sgl1.id << 24;
  c.index_pieces();
}

// Read or write of nlb+1 blocks with the shape's SGL
inline CmdP sgl_rw(Env& env, bool write, unsigned nsid, uint64_t slba, unsigned nlb, const SglShape& s,
                   SglPlace* place = nullptr) {
  auto c = env.rw_cmd(write, nsid, slba, nlb);
  lay_sgl(env, *c, s, place);
  env.fill_host_data(*c);
  return c;
}

}  // namespace tb
