// Testbench common types
#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdarg>
#include <string>
#include <vector>
#include <random>
#include <unordered_map>

namespace tb {

using Line = std::array<uint8_t, 64>;
using Mask = uint64_t;
using Cycle = uint64_t;

constexpr int kLineBytes = 64;
constexpr Mask kFullMask = ~0ull;
constexpr uint64_t kNever = ~0ull;

// Encodings from rtl/tcb_defines.vh
enum AcqOp { ACQ_READ_SHARED = 0, ACQ_READ_UNIQUE = 1, ACQ_CLAIM_UNIQUE = 2, ACQ_READ_NO_SNOOP = 3 };
enum RelOp { REL_WRITE_BACK = 0, REL_CLEAN_EVICT = 1, REL_WRITE_NO_SNOOP = 2 };
enum RspOp { RSP_GRANT = 0, RSP_WB_ACK = 1, RSP_NS_COMP = 2, RSP_RETRY = 3, RSP_ERROR = 4 };
enum SnpRspOp { SNPRSP_I = 0, SNPRSP_DATA = 1 };
enum DatKind { DAT_WRITE_BACK = 0, DAT_WRITE_NO_SNOOP = 1, DAT_SNOOP = 2 };
enum Burst { BURST_FIXED = 0, BURST_INCR = 1, BURST_WRAP = 2 };
enum Resp { RESP_OKAY = 0, RESP_EXOKAY = 1, RESP_SLVERR = 2, RESP_DECERR = 3 };
enum UserBits { USER_RELAXED = 1, USER_NOSNOOP = 2 };
constexpr int kUserClassShift = 2;
constexpr int kUserAtopShift = 4;
constexpr int kReadTxnBase = 128;
constexpr int kSnpCredits = 8;
constexpr int kRspCredits = 16;
constexpr int kDatInCredits = 8;

const char* acq_name(int op);
const char* rel_name(int op);
const char* rsp_name(int op);

// Random numbers
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : gen_(seed) {}
  void seed(uint64_t s) { gen_.seed(s); }
  uint64_t next() { return gen_(); }
  // Uniform in [lo, hi]
  uint64_t range(uint64_t lo, uint64_t hi) {
    if (hi <= lo) return lo;
    return lo + gen_() % (hi - lo + 1);
  }
  bool chance(double p) {
    if (p <= 0.0) return false;
    if (p >= 1.0) return true;
    return (gen_() >> 11) * (1.0 / 9007199254740992.0) < p;
  }
  template <typename T>
  const T& pick(const std::vector<T>& v) { return v[range(0, v.size() - 1)]; }

 private:
  std::mt19937_64 gen_;
};

// Latency range in cycles
struct Range {
  uint64_t lo = 0;
  uint64_t hi = 0;
  uint64_t draw(Rng& rng) const { return rng.range(lo, hi); }
};

// Failure and logging
struct Log {
  static Cycle cycle;
  static int verbose;
  static bool failed;
  static std::string reason;
  static std::string test;
};

void fail(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
void info(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
void debug(int level, const char* fmt, ...) __attribute__((format(printf, 2, 3)));

// Line helpers
inline uint64_t line_of(uint64_t byte_addr) { return byte_addr >> 6; }
inline Mask bit(int b) { return 1ull << b; }
int popcount(Mask m);
Line merge(const Line& base, const Line& data, Mask mask);
bool equal_under(const Line& a, const Line& b, Mask mask);
std::string hex_line(const Line& l);
std::string diff_lines(const Line& got, const Line& want);
Line initial_line(uint64_t line);
uint64_t mix64(uint64_t x);

// Fresh byte values, different from the last value given to the same byte
class DataGen {
 public:
  explicit DataGen(Rng& rng) : rng_(rng) {}
  Line fresh(uint64_t line, Mask mask);

 private:
  Rng& rng_;
  std::unordered_map<uint64_t, Line> last_;
};

}  // namespace tb
