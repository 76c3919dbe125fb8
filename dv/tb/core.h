// Cycle scheduler, coroutine tasks and the failure log
#pragma once

#include <coroutine>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <optional>
#include <random>
#include <string>
#include <type_traits>
#include <utility>
#include <vector>

namespace tb {

// Failure log
struct Log {
  bool failed = false;
  int errors = 0;
  uint64_t cycle = 0;
  std::string first;
};
inline Log& log() {
  static Log l;
  return l;
}

inline void fail(const char* fmt, ...) {
  char buf[1024];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  Log& l = log();
  if (l.errors < 20) std::printf("ERROR @%llu: %s\n", (unsigned long long)l.cycle, buf);
  if (!l.failed) l.first = buf;
  l.failed = true;
  l.errors++;
}

inline void note(const char* fmt, ...) {
  char buf[1024];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  std::printf("@%llu: %s\n", (unsigned long long)log().cycle, buf);
}

#define TB_CHECK(cond, ...)               \
  do {                                    \
    if (!(cond)) ::tb::fail(__VA_ARGS__); \
  } while (0)

// Random source, one per test
inline std::mt19937_64& rng() {
  static std::mt19937_64 r(1);
  return r;
}
inline uint64_t urand(uint64_t lo, uint64_t hi) { return std::uniform_int_distribution<uint64_t>(lo, hi)(rng()); }
inline bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng()) < p; }

// Coroutine tasks
//
// A task starts suspended and runs when awaited or spawned. Waits are
// resumed by the scheduler once per cycle after the models have moved, so a
// wait whose condition is already true returns at once.
template <typename T = void>
class Task;

namespace detail {
struct PromiseBase {
  std::coroutine_handle<> continuation;
  struct FinalAwaiter {
    bool await_ready() noexcept { return false; }
    template <typename P>
    std::coroutine_handle<> await_suspend(std::coroutine_handle<P> h) noexcept {
      auto cont = h.promise().continuation;
      return cont ? cont : std::noop_coroutine();
    }
    void await_resume() noexcept {}
  };
  std::suspend_always initial_suspend() noexcept { return {}; }
  FinalAwaiter final_suspend() noexcept { return {}; }
  void unhandled_exception() { std::terminate(); }
};
}  // namespace detail

template <typename T>
class Task {
 public:
  struct promise_type : detail::PromiseBase {
    std::optional<T> value;
    Task get_return_object() { return Task(std::coroutine_handle<promise_type>::from_promise(*this)); }
    void return_value(T v) { value = std::move(v); }
  };
  using Handle = std::coroutine_handle<promise_type>;
  explicit Task(Handle h) : h_(h) {}
  Task(Task&& o) noexcept : h_(std::exchange(o.h_, {})) {}
  Task(const Task&) = delete;
  ~Task() {
    if (h_) h_.destroy();
  }
  bool await_ready() { return false; }
  std::coroutine_handle<> await_suspend(std::coroutine_handle<> cont) {
    h_.promise().continuation = cont;
    return h_;
  }
  T await_resume() { return std::move(*h_.promise().value); }
  bool done() const { return !h_ || h_.done(); }
  Handle h_;
};

template <>
class Task<void> {
 public:
  struct promise_type : detail::PromiseBase {
    Task get_return_object() { return Task(std::coroutine_handle<promise_type>::from_promise(*this)); }
    void return_void() {}
  };
  using Handle = std::coroutine_handle<promise_type>;
  explicit Task(Handle h) : h_(h) {}
  Task(Task&& o) noexcept : h_(std::exchange(o.h_, {})) {}
  Task(const Task&) = delete;
  ~Task() {
    if (h_) h_.destroy();
  }
  bool await_ready() { return false; }
  std::coroutine_handle<> await_suspend(std::coroutine_handle<> cont) {
    h_.promise().continuation = cont;
    return h_;
  }
  void await_resume() {}
  bool done() const { return !h_ || h_.done(); }
  Handle h_;
};

// Scheduler of waiting coroutines
class Sched {
 public:
  struct Waiter {
    std::function<bool()> pred;
    std::coroutine_handle<> h;
  };

  void wait(std::function<bool()> pred, std::coroutine_handle<> h) { waiters_.push_back({std::move(pred), h}); }

  void spawn(Task<> t) {
    roots_.push_back(std::make_unique<Task<>>(std::move(t)));
    roots_.back()->h_.resume();
  }

  void run() {
    std::vector<Waiter> now;
    now.swap(waiters_);
    for (size_t i = 0; i < now.size(); i++) {
      if (!log().failed && now[i].pred())
        now[i].h.resume();
      else
        waiters_.push_back(std::move(now[i]));
    }
  }

  // Drop every root task, used before a test ends or after a hard reset
  void clear() {
    waiters_.clear();
    roots_.clear();
  }

 private:
  std::vector<Waiter> waiters_;
  std::vector<std::unique_ptr<Task<>>> roots_;
};

inline Sched& sched() {
  static Sched s;
  return s;
}

struct Until {
  std::function<bool()> pred;
  bool await_ready() { return pred(); }
  void await_suspend(std::coroutine_handle<> h) { sched().wait(pred, h); }
  void await_resume() {}
};

// GCC 12 destroys twice the temporaries of a co_await expression that
// suspends, other than the awaited object itself. So a predicate must be
// trivially destructible (capture references and raw pointers), and an
// awaited task must be given named objects rather than temporaries.
template <typename F>
inline Until until(F pred) {
  static_assert(std::is_trivially_destructible_v<F>, "until() predicate must capture only pointers and references");
  return Until{std::function<bool()>(std::move(pred))};
}

inline Until cycles(uint64_t n) {
  uint64_t end = log().cycle + n;
  return Until{[end] { return log().cycle >= end; }};
}

}  // namespace tb
