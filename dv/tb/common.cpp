// Testbench common helpers
#include "common.h"

#include <cstdlib>

namespace tb {

Cycle Log::cycle = 0;
int Log::verbose = 0;
bool Log::failed = false;
std::string Log::reason;
std::string Log::test = "tb";

const char* acq_name(int op) {
  static const char* names[] = {"ReadShared", "ReadUnique", "ClaimUnique", "ReadNoSnoop"};
  return op >= 0 && op < 4 ? names[op] : "acquire?";
}

const char* rel_name(int op) {
  static const char* names[] = {"WriteBack", "CleanEvict", "WriteNoSnoop", "release3"};
  return op >= 0 && op < 4 ? names[op] : "release?";
}

const char* rsp_name(int op) {
  static const char* names[] = {"Grant", "WbAck", "NsComp", "Retry", "Error"};
  return op >= 0 && op < 5 ? names[op] : "response?";
}

void fail(const char* fmt, ...) {
  char buffer[2048];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  static int printed = 0;
  if (printed++ < 20) printf("[%8llu] ERROR: %s\n", (unsigned long long)Log::cycle, buffer);
  fflush(stdout);
  if (!Log::failed) {
    Log::failed = true;
    Log::reason = buffer;
  }
}

void info(const char* fmt, ...) {
  char buffer[2048];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  printf("[%8llu] %s: %s\n", (unsigned long long)Log::cycle, Log::test.c_str(), buffer);
  fflush(stdout);
}

void debug(int level, const char* fmt, ...) {
  if (Log::verbose < level) return;
  char buffer[2048];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  printf("[%8llu]   %s\n", (unsigned long long)Log::cycle, buffer);
}

int popcount(Mask m) { return __builtin_popcountll(m); }

Line merge(const Line& base, const Line& data, Mask mask) {
  Line out = base;
  for (int b = 0; b < kLineBytes; ++b)
    if (mask & bit(b)) out[b] = data[b];
  return out;
}

bool equal_under(const Line& a, const Line& b, Mask mask) {
  for (int b2 = 0; b2 < kLineBytes; ++b2)
    if ((mask & bit(b2)) && a[b2] != b[b2]) return false;
  return true;
}

std::string hex_line(const Line& l) {
  std::string s;
  char buffer[4];
  for (int b = kLineBytes - 1; b >= 0; --b) {
    snprintf(buffer, sizeof buffer, "%02x", l[b]);
    s += buffer;
    if (b % 8 == 0 && b) s += '_';
  }
  return s;
}

std::string diff_lines(const Line& got, const Line& want) {
  std::string s;
  char buffer[32];
  int shown = 0;
  for (int b = 0; b < kLineBytes; ++b) {
    if (got[b] == want[b]) continue;
    if (shown++ < 8) {
      snprintf(buffer, sizeof buffer, " b%d:%02x/%02x", b, got[b], want[b]);
      s += buffer;
    }
  }
  if (shown > 8) s += " ...";
  snprintf(buffer, sizeof buffer, " (%d bytes differ)", shown);
  return s + buffer;
}

uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

Line initial_line(uint64_t line) {
  Line l;
  for (int w = 0; w < 8; ++w) {
    uint64_t v = mix64(line * 8 + w + 0x1234);
    for (int b = 0; b < 8; ++b) l[w * 8 + b] = uint8_t(v >> (8 * b));
  }
  return l;
}

Line DataGen::fresh(uint64_t line, Mask mask) {
  auto it = last_.find(line);
  if (it == last_.end()) it = last_.emplace(line, initial_line(line)).first;
  Line out{};
  for (int b = 0; b < kLineBytes; ++b) {
    uint8_t v = uint8_t(rng_.next());
    if (mask & bit(b)) {
      if (v == it->second[b]) v = uint8_t(v + 1 + (rng_.next() % 255));
      it->second[b] = v;
    }
    out[b] = v;
  }
  return out;
}

}  // namespace tb
