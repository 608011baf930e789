// Atomic operations of the device and the CPU agents
#include "atomics.h"

#include <algorithm>

namespace tb {

uint64_t line_field(const Line& l, int offset, int bytes) {
  uint64_t v = 0;
  for (int b = 0; b < bytes && b < 8; ++b) v |= uint64_t(l[offset + b]) << (8 * b);
  return v;
}

void set_line_field(Line& l, int offset, int bytes, uint64_t value) {
  for (int b = 0; b < bytes && b < 8; ++b) l[offset + b] = uint8_t(value >> (8 * b));
}

const char* atomic_name(int opcode) {
  static const char* names[] = {"none", "fetch-add", "swap", "compare-and-swap"};
  return opcode >= 0 && opcode < 4 ? names[opcode] : "reserved atomic";
}

int atomic_size(int opcode, int bytes) {
  int window = opcode == ATOP_CAS ? 2 * bytes : bytes;
  int size = 0;
  while ((1 << size) < window) ++size;
  return size;
}

Mask atomic_location(int offset, int bytes) {
  Mask m = 0;
  for (int b = offset; b < offset + bytes && b < kLineBytes; ++b) m |= bit(b);
  return m;
}

Line atomic_wdata(int opcode, int offset, int bytes, uint64_t operand_lo, uint64_t operand_hi, uint64_t compare_lo,
                  uint64_t compare_hi) {
  Line w{};
  auto put = [&](int at, uint64_t lo, uint64_t hi) {
    set_line_field(w, at, std::min(bytes, 8), lo);
    if (bytes > 8) set_line_field(w, at + 8, bytes - 8, hi);
  };
  if (opcode == ATOP_CAS) {
    put(offset, compare_lo, compare_hi);
    put(offset + bytes, operand_lo, operand_hi);
  } else {
    put(offset, operand_lo, operand_hi);
  }
  return w;
}

Line atomic_apply(int opcode, int offset, int bytes, const Line& wdata, const Line& old) {
  Line out = old;
  switch (opcode) {
    case ATOP_ADD:
      set_line_field(out, offset, bytes, line_field(old, offset, bytes) + line_field(wdata, offset, bytes));
      break;
    case ATOP_SWAP:
      for (int b = 0; b < bytes; ++b) out[offset + b] = wdata[offset + b];
      break;
    case ATOP_CAS: {
      bool equal = true;
      for (int b = 0; b < bytes; ++b) equal &= old[offset + b] == wdata[offset + b];
      if (equal)
        for (int b = 0; b < bytes; ++b) out[offset + b] = wdata[offset + bytes + b];
      break;
    }
    default:
      break;
  }
  return out;
}

AxiWrite* device_atomic(Env& env, int id, uint64_t addr, int opcode, int bytes, const Line& wdata, uint8_t user) {
  int size = atomic_size(opcode, bytes);
  uint8_t flags = uint8_t((user & 0x0f) | ((opcode & 7) << kUserAtopShift));
  AxiWrite* w = env.axi.write(id, addr, 0, size, BURST_INCR, flags, STROBE_FULL);

  // Put the operand window in its lanes; the other lanes keep random bytes
  int offset = int(addr & 63);
  int window = 1 << size;
  for (int b = offset; b < offset + window && b < kLineBytes; ++b) w->beats[0].data[b] = wdata[b];
  if (!w->spec.refused) {
    w->spec.ops[0].data = w->beats[0].data;
    w->spec.ops[0].mask = atomic_location(offset, bytes);
  }
  return w;
}

std::shared_ptr<CpuAtomicResult> cpu_atomic(Env& env, int cpu, uint64_t addr, int opcode, int bytes,
                                            const Line& wdata) {
  auto result = std::make_shared<CpuAtomicResult>();
  int offset = int(addr & 63);
  CpuOp op;
  op.kind = CpuOp::ATOMIC;
  op.line = line_of(addr);
  op.mask = atomic_location(offset, bytes);
  op.update = [result, opcode, offset, bytes, wdata](const Line& old) {
    result->old = old;
    return atomic_apply(opcode, offset, bytes, wdata, old);
  };
  op.on_done = [result](const Line& now) {
    result->now = now;
    result->done = true;
  };
  env.home.cpu_op(cpu, op);
  return result;
}

// CPU agent: the data of a store, or the result of an atomic on the cached line

Line Home::store_data(int cpu, const CpuOp& op, const Line& current) {
  if (op.kind != CpuOp::ATOMIC) return gen_.fresh(op.line, op.mask);

  // Check the old value against the reference before the atomic changes it
  char agent[32];
  snprintf(agent, sizeof agent, "cpu%d atomic", cpu);
  ref_.observe(agent, op.line, current);
  return op.update(current);
}

// Reference model: atomics execute once, in the line's allocation order

void RefModel::setup_atomic(OpRecord& o, const BurstSpec& spec) {
  int opcode = (spec.user >> kUserAtopShift) & 7;
  if (!opcode) return;
  o.atop = opcode;
  o.atomic_offset = int(spec.addr & 63);
  o.atomic_bytes = opcode == ATOP_CAS ? (1 << spec.size) / 2 : 1 << spec.size;
  // Ordered like a non-relaxed write, whatever AWUSER bit 0 says
  o.relaxed = false;
}

Line RefModel::apply_op(const OpRecord& o, const Line& cur) const {
  if (!o.atop) return merge(cur, o.data, o.mask);
  return atomic_apply(o.atop, o.atomic_offset, o.atomic_bytes, o.data, cur);
}

void RefModel::note_atomic_olds(const Line& base, const std::vector<std::vector<uint64_t>>& matches) {
  // Every prefix that gives the value names an old value the atomic may have seen
  std::vector<uint64_t> touched;
  for (const auto& m : matches) {
    Line cur = base;
    for (uint64_t uid : m) {
      OpRecord& o = ops_[uid];
      if (o.atop) {
        Mask location = atomic_location(o.atomic_offset, o.atomic_bytes);
        bool known = false;
        for (const Line& l : o.atomic_old) known |= equal_under(l, cur, location);
        if (!known) o.atomic_old.push_back(cur);
        touched.push_back(uid);
      }
      cur = apply_op(o, cur);
    }
  }
  for (uint64_t uid : touched) check_atomic(ops_[uid]);
}

void RefModel::check_atomic(OpRecord& o) {
  if (!o.atomic_r || o.atomic_checked || o.atomic_old.empty()) return;
  Mask location = atomic_location(o.atomic_offset, o.atomic_bytes);
  for (const Line& l : o.atomic_old)
    if (equal_under(l, o.atomic_rdata, location)) {
      o.atomic_checked = true;
      return;
    }
  if (o.applied && o.atomic_old.size() == 1)
    fail("ref: %s %s on line 0x%llx offset %d returned old value%s", atomic_name(o.atop),
         o.atomic_bytes > 8 ? "(16 bytes)" : "", (unsigned long long)o.line, o.atomic_offset,
         diff_lines(merge(o.atomic_old[0], o.atomic_rdata, location), o.atomic_old[0]).c_str());
}

void RefModel::atomic_returned(uint64_t burst_uid, int resp, const Line& rdata) {
  const BurstRecord& b = bursts_[burst_uid];
  if (b.refused) return;
  if (b.ops.size() != 1) {
    fail("ref: atomic on ID 0x%02x has %zu line ops", b.id, b.ops.size());
    return;
  }
  OpRecord& o = ops_[b.ops[0]];
  if (resp != RESP_OKAY) {
    if (!o.must_fail && !o.may_fail)
      fail("ref: %s on ID 0x%02x line 0x%llx answered SLVERR on R, but nothing made it fail", atomic_name(o.atop),
           b.id, (unsigned long long)o.line);
    return;
  }
  if (o.must_fail) {
    fail("ref: %s on ID 0x%02x line 0x%llx answered OKAY on R, but it must fail", atomic_name(o.atop), b.id,
         (unsigned long long)o.line);
    return;
  }
  Mask location = atomic_location(o.atomic_offset, o.atomic_bytes);
  for (int lane = 0; lane < kLineBytes; ++lane)
    if (!(location & bit(lane)) && rdata[lane]) {
      fail("ref: %s on ID 0x%02x returns 0x%02x in RDATA lane %d, outside its location (lanes %d to %d)",
           atomic_name(o.atop), b.id, rdata[lane], lane, o.atomic_offset, o.atomic_offset + o.atomic_bytes - 1);
      return;
    }
  o.atomic_r = true;
  o.atomic_rdata = rdata;
  check_atomic(o);
}

void RefModel::check_atomics_final() {
  for (const OpRecord& o : ops_) {
    if (!o.atop || !o.atomic_r || o.atomic_checked || o.abandoned) continue;
    Mask location = atomic_location(o.atomic_offset, o.atomic_bytes);
    if (o.atomic_old.empty())
      fail("ref: %s on line 0x%llx answered R OKAY but never became visible", atomic_name(o.atop),
           (unsigned long long)o.line);
    else
      fail("ref: %s on line 0x%llx returned an old value the line never held before it:%s", atomic_name(o.atop),
           (unsigned long long)o.line,
           diff_lines(merge(o.atomic_old[0], o.atomic_rdata, location), o.atomic_old[0]).c_str());
  }
}

}  // namespace tb
