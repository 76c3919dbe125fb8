// Test runner entry point
#include <cstring>

#include "tests.h"

namespace tb {
std::vector<TestDef>& registry() {
  static std::vector<TestDef> r;
  return r;
}
}  // namespace tb

using namespace tb;

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1, max_cycles = 0, scale = 1;
  int init = 2;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--test") && i + 1 < argc) {
      name = argv[++i];
    } else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) {
      seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (!std::strcmp(argv[i], "--max-cycles") && i + 1 < argc) {
      max_cycles = std::strtoull(argv[++i], nullptr, 0);
    } else if (!std::strcmp(argv[i], "--scale") && i + 1 < argc) {
      scale = std::strtoull(argv[++i], nullptr, 0);
    } else if (!std::strcmp(argv[i], "--init") && i + 1 < argc) {
      // 0 all zeros, 1 all ones, 2 random (the default)
      init = std::atoi(argv[++i]);
    } else if (!std::strcmp(argv[i], "--list")) {
      for (auto& t : registry()) std::printf("%s\n", t.name);
      return 0;
    }
  }
  const TestDef* def = nullptr;
  for (auto& t : registry())
    if (name == t.name) def = &t;
  if (!def) {
    std::printf("unknown test '%s'\n", name.c_str());
    return 2;
  }

  // Random initial state, seeded per test
  auto* ctx = new VerilatedContext;
  ctx->randReset(init);
  ctx->randSeed((int)(seed & 0x7fffffff));
  ctx->errorLimit(1000000);
  ctx->fatalOnError(false);
  rng().seed(seed * 0x9e3779b97f4a7c15ull + std::hash<std::string>()(def->stream ? def->stream : name));
  if (def->scale > 1) scale = def->scale;

  {
    Env env(ctx, name);
    default_namespaces(env);
    if (max_cycles) env.max_cycles = max_cycles;
    env.length_scale = scale ? scale : 1;
    if (!max_cycles) env.max_cycles *= env.length_scale;
    env.hard_reset(10);
    sched().spawn(env.fw_loop());
    sched().spawn(env.reaper());
    Task<> body = def->body(env);
    body.h_.resume();
    while (!body.done() && !log().failed) env.cycle();
    for (int i = 0; i < 20 && !log().failed; i++) env.cycle();
    std::printf("FIGURE cycles %" PRIu64 "\n", env.now);
    env.print_duty();
    env.rules.print();
    sched().clear();
  }

  if (log().failed) {
    std::printf("FAIL %s seed %" PRIu64 ": %s (%d errors)\n", name.c_str(), seed, log().first.c_str(), log().errors);
    return 1;
  }
  std::printf("PASS %s seed %" PRIu64 "\n", name.c_str(), seed);
  return 0;
}
