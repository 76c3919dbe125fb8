// First end-to-end path
#include "tests.h"

namespace tb {

TB_TEST(smoke) {
  if (!co_await bringup(env, 1, 64)) co_return;
  for (int i = 0; i < 8; i++) {
    uint64_t lba = 64 * i;
    bool four_k = i & 1;
    unsigned nsid = four_k ? 2 : 1;
    unsigned nlb = four_k ? 0 : 7;
    for (bool write : {true, false}) {
      uint64_t msix = env.msix_count[1];
      auto c = env.submit(1, env.make_rw(write, nsid, lba, nlb));
      co_await env.wait_done(c);
      uint64_t t0 = env.now;
      co_await until([&env, msix, t0] { return env.msix_count[1] > msix || env.now - t0 > 500; });
      TB_CHECK(env.msix_count[1] == msix + 1, "CID %u: %llu MSI-X messages after its CQE", c->cid,
               (unsigned long long)(env.msix_count[1] - msix));
    }
  }
  co_await env.drain();
}

}  // namespace tb
