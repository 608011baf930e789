// Top-level tests of the full register map
#include <algorithm>
#include <set>
#include <string>
#include <vector>

#include "probes.h"

namespace tb {

namespace {

constexpr uint64_t kCsrLine = 0x78000000ull >> 6;

enum Access { RW, RO, W1C };

struct Register {
  uint16_t addr;
  const char* name;
  uint32_t reset;
  uint32_t mask;
  Access access;
};

const Register kRegisters[] = {
    {TCB_VERSION, "VERSION", TCB_VERSION_VALUE, 0, RO},
    {TCB_CTRL, "CTRL", 0, TCB_CTRL_DRAIN | TCB_CTRL_IRQ_EN, RW},
    {TCB_STATUS, "STATUS", TCB_STATUS_RESET, 0, RO},
    {TCB_STREAM_ERR_LO, "STREAM_ERR_LO", 0, 0, W1C},
    {TCB_STREAM_ERR_HI, "STREAM_ERR_HI", 0, 0, W1C},
    {TCB_ORDERED_LO, "ORDERED_LO", 0, 0, RO},
    {TCB_ORDERED_HI, "ORDERED_HI", 0, 0, RO},
    {TCB_WINDOW, "WINDOW", TCB_WINDOW_RESET, TCB_WINDOW_MASK, RW},
    {TCB_TIMEOUT, "TIMEOUT", TCB_TIMEOUT_RESET, TCB_TIMEOUT_MASK, RW},
    {TCB_BACKOFF, "BACKOFF", TCB_BACKOFF_RESET, TCB_BACKOFF_MASK, RW},
    {TCB_LOSS_THRESHOLD, "LOSS_THRESHOLD", TCB_LOSS_THRESHOLD_RESET, TCB_LOSS_THRESHOLD_MASK, RW},
    {TCB_CREDIT_RESERVE, "CREDIT_RESERVE", TCB_CREDIT_RESERVE_RESET, TCB_CREDIT_RESERVE_MASK, RW},
    {TCB_ERR_TYPE, "ERR_TYPE", 0, 0, W1C},
    {TCB_ERR_STREAM, "ERR_STREAM", 0, 0, RO},
    {TCB_ERR_ID, "ERR_ID", 0, 0, RO},
    {TCB_ERR_ADDR_LO, "ERR_ADDR_LO", 0, 0, RO},
    {TCB_ERR_ADDR_HI, "ERR_ADDR_HI", 0, 0, RO},
    {TCB_RESV_WR, "RESV_WR", TCB_RESV_RESET, 0xffffffffu, RW},
    {TCB_RESV_RD, "RESV_RD", TCB_RESV_RESET, 0xffffffffu, RW},
    {TCB_SLOT_TABLE_LO, "SLOT_TABLE_LO", 0, 0xbfbfbfbfu, RW},
    {TCB_SLOT_TABLE_HI, "SLOT_TABLE_HI", 0, 0xbfbfbfbfu, RW},
    {TCB_CNT_COMMITS, "CNT_COMMITS", 0, 0, RO},
    {TCB_CNT_WRITEBACKS, "CNT_WRITEBACKS", 0, 0, RO},
    {TCB_CNT_SNOOPS, "CNT_SNOOPS", 0, 0, RO},
    {TCB_CNT_LOSSES, "CNT_LOSSES", 0, 0, RO},
    {TCB_CNT_REPLAYS, "CNT_REPLAYS", 0, 0, RO},
    {TCB_CNT_RETRIES, "CNT_RETRIES", 0, 0, RO},
    {TCB_CNT_TIMEOUTS, "CNT_TIMEOUTS", 0, 0, RO},
    {TCB_CNT_ERRORS, "CNT_ERRORS", 0, 0, RO},
    {TCB_CNT_ORDERED, "CNT_ORDERED", 0, 0, RO},
};

// Write a line whose acquire the home answers with Error, and wait for its B
AxiWrite* write_failing_line(Env& env, int id, uint64_t line, uint64_t addr) {
  env.home.acquire_hook = [line](const RequestInfo& r, Decision& d) {
    if (r.line != line) return false;
    d.answer = Answer::ERROR;
    return true;
  };
  AxiWrite* w = env.axi.write(id, addr, 1, 4, BURST_INCR, 0, STROBE_FULL);
  bool answered = wait_b(env, w, 20000);
  env.home.acquire_hook = nullptr;
  return answered ? w : nullptr;
}

bool mapped(uint16_t addr) {
  for (const Register& r : kRegisters)
    if (r.addr == addr) return true;
  return (addr >= 0x400 && addr <= 0x4FC) || (addr >= 0x600 && addr <= 0x6FC);
}

uint32_t ring_readback(uint32_t written) {
  uint32_t size = std::min<uint32_t>((written & TCB_RING_CTX_SIZE_MASK) >> TCB_RING_CTX_SIZE_SHIFT, 8);
  return (written & TCB_RING_CTX_BASE_MASK) | (size << TCB_RING_CTX_SIZE_SHIFT);
}

void check_resets(Env& env, const char* when) {
  char what[96];
  for (const Register& r : kRegisters) {
    snprintf(what, sizeof what, "%s %s", r.name, when);
    expect_csr(env, r.addr, r.reset, what);
  }
  for (int id = 0; id < 256; id += 4) {
    uint32_t want = 0;
    for (int k = 0; k < 4; ++k) want |= TCB_STREAM_MAP_RESET(id + k) << TCB_STREAM_MAP_SHIFT(id + k);
    snprintf(what, sizeof what, "STREAM_MAP word of ID %d %s", id, when);
    expect_csr(env, uint16_t(TCB_STREAM_MAP(id)), want, what);
  }
  for (int s = 0; s < 64; ++s) {
    snprintf(what, sizeof what, "RING_CTX(%d) %s", s, when);
    expect_csr(env, uint16_t(TCB_RING_CTX(s)), TCB_RING_CTX_RESET(s), what);
  }
}

// Walking ones, all ones and zero, then the reset value back
void walk_field(Env& env, uint16_t addr, const char* name, uint32_t mask, uint32_t reset, bool ring) {
  std::vector<uint32_t> patterns = {0xffffffffu, 0u, 0xa5a5a5a5u, 0x5a5a5a5au};
  for (int b = 0; b < 32; ++b) patterns.push_back(1u << b);
  for (uint32_t p : patterns) {
    env.csr_write(addr, p);
    uint32_t want = ring ? ring_readback(p) : p & mask;
    uint32_t got = env.csr_read(addr);
    if (got != want) fail("%s written 0x%08x reads 0x%08x, expected 0x%08x", name, p, got, want);
  }

  // A byte without its strobe is not written
  env.csr_write(addr, reset);
  for (int byte = 0; byte < 4; ++byte) {
    env.csr_write(addr, ~reset, uint8_t(1u << byte));
    uint32_t lane = 0xffu << (8 * byte);
    uint32_t written = (reset & ~lane) | (~reset & lane);
    uint32_t want = ring ? ring_readback(written) : written & mask;
    uint32_t got = env.csr_read(addr);
    if (got != want)
      fail("%s written 0x%08x with strobe of byte %d reads 0x%08x, expected 0x%08x", name, ~reset, byte, got, want);
    env.csr_write(addr, reset);
  }
  env.csr_write(addr, 0x12345678u, 0);
  uint32_t got = env.csr_read(addr);
  if (got != (ring ? ring_readback(reset) : reset & mask))
    fail("%s changed on a write with no strobe set (reads 0x%08x)", name, got);
}

}  // namespace

// Every reset value, every read-write field, unmapped offsets and writes to
// read-only and write-1-to-clear registers

TB_TEST(csr_full_map, 600000) {
  env.reset(4);

  info("reset values");
  check_resets(env, "after reset");

  info("read-write fields");
  for (const Register& r : kRegisters)
    if (r.access == RW) walk_field(env, r.addr, r.name, r.mask, r.reset, false);
  for (int id = 0; id < 256; id += 4) {
    uint32_t reset = 0;
    for (int k = 0; k < 4; ++k) reset |= TCB_STREAM_MAP_RESET(id + k) << TCB_STREAM_MAP_SHIFT(id + k);
    char name[48];
    snprintf(name, sizeof name, "STREAM_MAP word of ID %d", id);
    walk_field(env, uint16_t(TCB_STREAM_MAP(id)), name, 0x3f3f3f3fu, reset, false);
  }
  for (int s = 0; s < 64; ++s) {
    char name[32];
    snprintf(name, sizeof name, "RING_CTX(%d)", s);
    walk_field(env, uint16_t(TCB_RING_CTX(s)), name, 0, TCB_RING_CTX_RESET(s), true);
  }
  expect_csr(env, TCB_ERR_TYPE, 0, "idle context writes are not logged");

  info("PADDR bits 1:0");
  for (uint16_t low = 1; low < 4; ++low) {
    expect_csr(env, uint16_t(TCB_VERSION | low), TCB_VERSION_VALUE, "VERSION with PADDR bits 1:0 set");
    env.csr_write(uint16_t(TCB_WINDOW | low), 0x77);
    expect_csr(env, TCB_WINDOW, 0x77, "WINDOW written with PADDR bits 1:0 set");
  }
  env.csr_write(TCB_WINDOW, TCB_WINDOW_RESET);

  info("read-only registers");
  for (const Register& r : kRegisters) {
    if (r.access != RO) continue;
    env.csr_write(r.addr, ~r.reset);
    char what[64];
    snprintf(what, sizeof what, "%s ignores a write", r.name);
    expect_csr(env, r.addr, r.reset, what);
  }

  info("unmapped offsets");
  int holes = 0;
  for (uint16_t addr = 0; addr < 0x1000; addr += 4) {
    if (mapped(addr)) continue;
    ++holes;
    env.csr_write(addr, 0xffffffffu);
    uint32_t got = env.csr_read(addr);
    if (got != 0) fail("unmapped offset 0x%03x reads 0x%08x after a write of ones", addr, got);
    if (Log::failed) break;
  }
  info("%d unmapped offsets read zero", holes);
  check_resets(env, "after the writes to read-only and unmapped offsets");

  info("write-1-to-clear registers");
  env.ref.faults_expected = true;
  const int ids[] = {3, 35};
  for (int n = 0; n < 2 && !Log::failed; ++n) {
    int id = ids[n];
    int stream = env.ref.stream_of(id);
    uint16_t err_reg = stream < 32 ? TCB_STREAM_ERR_LO : TCB_STREAM_ERR_HI;
    uint32_t err_bit = 1u << (stream % 32);
    uint64_t line = kCsrLine + 16 * n;
    uint64_t addr = line * 64 + 0x10;
    AxiWrite* w = write_failing_line(env, id, line, addr);
    if (!w) break;
    expect(w->bresp == RESP_SLVERR, "the write whose acquire got Error is answered SLVERR");
    expect_csr(env, err_reg, err_bit, "the stream's error bit is set");
    expect_csr(env, TCB_ERR_TYPE, TCB_ERR_VALID | TCB_ERR_FABRIC, "a fabric error is logged");
    expect_csr(env, TCB_ERR_STREAM, uint32_t(stream), "ERR_STREAM of the fabric error");
    expect_csr(env, TCB_ERR_ID, uint32_t(id), "ERR_ID of the fabric error");
    expect_csr(env, TCB_ERR_ADDR_LO, uint32_t(line * 64), "ERR_ADDR_LO holds the line address");
    expect_csr(env, TCB_ERR_ADDR_HI, uint32_t((line * 64) >> 32), "ERR_ADDR_HI holds the line address");

    // Zeros, other bits and a write without strobes leave the bit set
    env.csr_write(err_reg, 0);
    env.csr_write(err_reg, ~err_bit);
    env.csr_write(err_reg, err_bit, 0);
    expect_csr(env, err_reg, err_bit, "the error bit survives writes of zero, of other bits and without strobes");
    env.clear_stream_errors(stream < 32 ? err_bit : uint64_t(err_bit) << 32);
    expect_csr(env, err_reg, 0, "writing 1 clears the error bit");

    // ERR_TYPE: type bits are read-only and VALID needs its byte strobe
    env.csr_write(TCB_ERR_TYPE, TCB_ERR_TYPE_MASK);
    env.csr_write(TCB_ERR_TYPE, 0);
    env.csr_write(TCB_ERR_TYPE, TCB_ERR_VALID, 0x7);
    expect_csr(env, TCB_ERR_TYPE, TCB_ERR_VALID | TCB_ERR_FABRIC, "the log survives writes without bit 31 or its strobe");
    env.csr_write(TCB_ERR_STREAM, 0);
    expect_csr(env, TCB_ERR_STREAM, uint32_t(stream), "ERR_STREAM ignores a write");
    env.csr_write(TCB_CTRL, TCB_CTRL_IRQ_EN);
    env.run(1);
    expect(env.last_out.irq, "irq is high with IRQ_EN and a logged error");
    env.csr_write(TCB_ERR_TYPE, TCB_ERR_VALID, 0x8);
    env.run(1);
    expect(!env.last_out.irq, "irq falls after the log is cleared");
    env.csr_write(TCB_CTRL, 0);
    expect_csr(env, TCB_ERR_TYPE, 0, "ERR_TYPE clears");
    expect_csr(env, TCB_ERR_STREAM, 0, "clearing zeroes ERR_STREAM");
    expect_csr(env, TCB_ERR_ID, 0, "clearing zeroes ERR_ID");
    expect_csr(env, TCB_ERR_ADDR_LO, 0, "clearing zeroes ERR_ADDR_LO");
    expect_csr(env, TCB_ERR_ADDR_HI, 0, "clearing zeroes ERR_ADDR_HI");
  }

  // Counters that have moved ignore writes too
  info("counters after traffic");
  for (int k = 0; k < 8; ++k) env.axi.write_lines(k, (kCsrLine + 64 + k) * 64, 2);
  env.wait_axi_idle(20000);
  env.run_until([&] { return (env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE) != 0; }, 5000, "STATUS.IDLE");
  const uint16_t counters[] = {TCB_CNT_COMMITS, TCB_CNT_WRITEBACKS, TCB_CNT_ERRORS};
  for (uint16_t a : counters) {
    uint32_t before = env.csr_read(a);
    env.csr_write(a, ~before);
    uint32_t after = env.csr_read(a);
    if (after != before)
      fail("read-only offset 0x%03x changed from 0x%08x to 0x%08x on a write", a, before, after);
  }
  expect_csr(env, TCB_CNT_ERRORS, 2, "CNT_ERRORS counts the two fabric errors");
  env.finish();
}

// APB accesses cut by reset in their setup or access phase are not performed,
// PRDATA reads zero from the first cycle after reset until the first read
// completes, and an access set up in the first cycle after reset works

TB_TEST(apb_reset_overlap, 200000) {
  env.reset(4);
  env.run(2);
  std::set<bool> pready_first;
  std::string pready_low;
  int prdata_held = 0;
  int rounds = 0;
  std::vector<std::string> misses;
  auto miss = [&misses](const char* fmt, auto... values) {
    char text[256];
    snprintf(text, sizeof text, fmt, values...);
    info("%s", text);
    misses.push_back(text);
  };

  for (int round = 0; round < 16; ++round) {
    bool cut_write = round & 1;
    bool cut_in_access = round & 2;
    int length = round & 4 ? int(env.rng.range(2, 5)) : 1;
    bool first_write = round & 8;
    const char* what = cut_write ? "write" : "read";
    const char* phase = cut_in_access ? "access" : "setup";

    // Leave a value in WINDOW and in the read data register
    uint32_t marker = uint32_t(env.rng.range(17, TCB_WINDOW_MASK));
    env.csr_write(TCB_WINDOW, marker);
    expect_csr(env, TCB_WINDOW, marker, "WINDOW before the reset");

    // Script the cut access, counted from the first cycle with rst_n low
    Cycle reset_at = Log::cycle + (cut_in_access ? (cut_write ? 1 : 2) : 0);
    Cycle setup_at = cut_in_access ? Cycle(Log::cycle) : reset_at;
    Cycle first = reset_at + Cycle(length);
    uint32_t written = marker ^ 0x5a5au;
    if (written == TCB_WINDOW_RESET) written ^= 1;
    env.apb.direct = [=](BridgeIn& in) {
      if (Log::cycle < setup_at || Log::cycle >= first) return false;
      in.psel = true;
      in.penable = Log::cycle > setup_at;
      in.pwrite = cut_write;
      in.paddr = TCB_WINDOW;
      in.pwdata = cut_write ? written : 0;
      in.pstrb = cut_write ? 0xf : 0;
      return true;
    };

    // Watch PREADY in reset and PRDATA until the first read after it completes
    bool reading = true;
    bool read_waited = false;
    bool pready_now = false;
    int ready_in_reset = 0, prdata_bad = 0;
    uint32_t prdata_seen = 0;
    auto previous = env.monitor;
    env.monitor = [&, previous](const BridgeIn& in, const BridgeOut& out) {
      if (previous) previous(in, out);
      Cycle now = Log::cycle;
      if (now == reset_at - 1) read_waited = !out.pready;
      if (now == reset_at) prdata_held += out.prdata != 0;
      if (!in.rst_n) ready_in_reset += out.pready;
      if (now == first) {
        pready_first.insert(out.pready);
        pready_now = out.pready;
      }
      if (now < first || !reading) return;
      if (in.psel && in.penable && !in.pwrite && out.pready) {
        reading = false;
        return;
      }
      if (out.prdata != 0 && prdata_bad++ == 0) prdata_seen = out.prdata;
    };
    while (Log::cycle < reset_at) env.step();
    env.reset(length);
    env.apb.direct = nullptr;

    // An access set up in the first cycle after reset
    uint32_t backoff = uint32_t(env.rng.range(TCB_BACKOFF_RESET + 1, TCB_BACKOFF_MASK));
    ApbOp* op = first_write ? env.apb.write(TCB_BACKOFF, backoff) : env.apb.read(TCB_WINDOW);
    env.run_until([op] { return op->done; }, 100, "the APB access set up in the first cycle after reset");
    Cycle want_done = first + (first_write ? 1 : 2);
    if (op->done_cycle != want_done)
      miss("round %d: %s set up in the first cycle after reset (cycle %llu) completed at cycle %llu, expected %llu",
           round, first_write ? "write" : "read", (unsigned long long)first, (unsigned long long)op->done_cycle,
           (unsigned long long)want_done);
    uint32_t window = first_write ? env.csr_read(TCB_WINDOW) : op->rdata;
    uint32_t backoff_now = env.csr_read(TCB_BACKOFF);
    env.monitor = previous;
    ++rounds;
    if (!pready_now) pready_low += (pready_low.empty() ? "" : " ") + std::to_string(round);
    info("round %d: %s cut in its %s phase by a %d-cycle reset; first access after reset a %s; WINDOW 0x%x, BACKOFF "
         "0x%x, PREADY %d in the first cycle",
         round, what, phase, length, first_write ? "write" : "read", window, backoff_now, int(pready_now));

    // The cut access left the reset values, the new one took effect
    if (window != TCB_WINDOW_RESET)
      miss("round %d: WINDOW reads 0x%x after a %s cut in its %s phase by reset, expected the reset value 0x%x", round,
           window, what, phase, TCB_WINDOW_RESET);
    uint32_t want_backoff = first_write ? backoff : TCB_BACKOFF_RESET;
    if (backoff_now != want_backoff)
      miss("round %d: BACKOFF reads 0x%x after reset, expected 0x%x", round, backoff_now, want_backoff);
    if (ready_in_reset) miss("round %d: PREADY high in %d cycle(s) with rst_n low", round, ready_in_reset);
    if (prdata_bad)
      miss("round %d: PRDATA nonzero (0x%08x first) in %d cycle(s) between reset and the completion of the first "
           "read, from cycle %llu",
           round, prdata_seen, prdata_bad, (unsigned long long)first);
    if (!cut_write && cut_in_access && !read_waited)
      miss("round %d: the read completed in its first access cycle, before the reset", round);
  }

  // Log a fabric error with IRQ_EN set, then reset for one cycle. The environment
  // checks that irq is low from the first reset cycle on.
  info("reset with irq high");
  env.ref.faults_expected = true;
  uint64_t error_line = kCsrLine + 64;
  if (!write_failing_line(env, 3, error_line, error_line * 64)) return;
  env.csr_write(TCB_CTRL, TCB_CTRL_IRQ_EN);
  env.run(1);
  if (!env.last_out.irq) miss("irq low with IRQ_EN and a logged error before the reset");
  env.reset(1);
  env.run(1);
  if (env.last_out.irq) miss("irq high in the first cycle after reset");
  expect_csr(env, TCB_ERR_TYPE, 0, "ERR_TYPE cleared by the reset");

  if (pready_first.size() != 1)
    miss("PREADY in the first cycle after reset depends on the access cut by the reset, low after rounds %s only",
         pready_low.c_str());
  printf("measure: apb_reset_overlap: %d accesses cut by reset, %zu failing checks, PREADY %s in the first cycle after "
         "reset, PRDATA nonzero in the first reset cycle in %d\n",
         rounds, misses.size(),
         pready_first.size() == 1 ? (*pready_first.begin() ? "high" : "low") : "both high and low", prdata_held);
  if (!misses.empty()) fail("%zu failing check(s), first: %s", misses.size(), misses.front().c_str());
  env.finish();
}

}  // namespace tb
