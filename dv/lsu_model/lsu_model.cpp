#include "lsu_model.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

namespace lsum {

namespace {

uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

const char *form_name(Form f) {
  switch (f) {
    case Form::Unit: return "unit";
    case Form::Strided: return "strided";
    case Form::IdxUnord: return "idx-unord";
    case Form::IdxOrd: return "idx-ord";
  }
  return "?";
}

}  // namespace

uint64_t vpn(uint64_t va) { return va / kPageBytes; }

bool Instr::legal(std::string *why) const {
  auto bad = [&](const char *w) {
    if (why) *why = w;
    return false;
  };
  if (nf < 1 || nf > 8) return bad("nf out of range");
  if (nf * (1u << emul) > 8) return bad("nf x emul above 8");
  if (evl * nf > 512) return bad("evl x nf above 512");
  if (evl > (1u << emul) * kRegBytes / size()) return bad("evl above the field group");
  if (indexed() && evl > (1u << idx_emul) * kRegBytes / idx_size()) return bad("evl above the index group");
  if (fof && (store || form != Form::Unit)) return bad("fof on a form other than a unit-stride load");
  if (vstart >= 512) return bad("vstart above 511");
  return true;
}

std::string Instr::text() const {
  char buf[256];
  std::snprintf(buf, sizeof buf,
                "%s %s%s nf %u eew %u idx_eew %u emul %u idx_emul %u%s evl %u vstart %u base 0x%" PRIx64
                " stride 0x%" PRIx64,
                store ? "store" : "load", form_name(form), fof ? " fof" : "", nf, eew, idx_eew, emul, idx_emul,
                masked ? " masked" : "", evl, vstart, base, stride);
  return buf;
}

std::string Record::text() const {
  static const char *names[] = {"complete", "trap", "trim", "flush"};
  char buf[128];
  std::snprintf(buf, sizeof buf, "%s cause %u tval 0x%" PRIx64 " idx %u", names[outcome & 3], cause, tval, idx);
  return buf;
}

uint64_t Operands::index_value(const Instr &in, unsigned i) const {
  unsigned bytes = in.idx_size();
  unsigned at = i * bytes;
  uint64_t v = 0;
  for (unsigned b = 0; b < bytes; ++b) v |= uint64_t(index[(at + b) / kRegBytes][(at + b) % kRegBytes]) << (8 * b);
  return v;
}

// world

Env::Xlate Env::translate(uint64_t va, bool store) const {
  Xlate x;
  auto it = pages.find(vpn(va));
  if (it == pages.end()) {
    x.cause = store ? StorePage : LoadPage;
    return x;
  }
  uint8_t cause = store ? it->second.store_cause : it->second.load_cause;
  if (cause) {
    x.cause = cause;
    return x;
  }
  x.ok = true;
  x.pa = (it->second.ppn * kPageBytes) | (va % kPageBytes);
  return x;
}

bool Env::denied(uint64_t pa, unsigned bytes) const {
  for (const auto &r : pmp_deny)
    if (pa < r.hi && pa + bytes > r.lo) return true;
  return false;
}

void Env::map(uint64_t va, uint64_t pa, unsigned pages_count, bool dirty) {
  for (unsigned n = 0; n < pages_count; ++n) {
    Page p;
    p.ppn = vpn(pa) + n;
    p.dirty = dirty;
    pages[vpn(va) + n] = p;
  }
}

void Env::fault_page(uint64_t va, uint8_t load_cause, uint8_t store_cause) {
  Page &p = pages[vpn(va)];
  p.load_cause = load_cause;
  p.store_cause = store_cause;
}

// memory

uint8_t Memory::initial(uint64_t pa) const { return uint8_t(mix(pa ^ (salt_ << 1)) & 0xff); }

std::vector<uint8_t> Memory::values(uint64_t pa) const {
  auto it = bytes_.find(pa);
  if (it == bytes_.end()) return {initial(pa)};
  return it->second;
}

void Memory::write_maybe(uint64_t pa, uint8_t v) {
  std::vector<uint8_t> vals = values(pa);
  if (std::find(vals.begin(), vals.end(), v) == vals.end()) vals.push_back(v);
  bytes_[pa] = vals;
}

// plan

bool Plan::field_active(unsigned k) const { return field(k) != nullptr; }

const Field *Plan::field(unsigned k) const {
  auto it = std::lower_bound(fields.begin(), fields.end(), k,
                             [](const Field &f, unsigned key) { return f.k < key; });
  return it != fields.end() && it->k == k ? &*it : nullptr;
}

namespace {

uint64_t field_address(const Instr &in, const Operands &ops, unsigned i, unsigned f) {
  uint64_t s = in.size();
  switch (in.form) {
    case Form::Unit: return in.base + uint64_t(i * in.nf + f) * s;
    case Form::Strided: return in.base + uint64_t(i) * in.stride + f * s;
    default: return in.base + ops.index_value(in, i) + f * s;
  }
}

// the first fault of one field, parts in order
Fault field_fault(const Instr &in, const Env &env, Field &fd) {
  Fault ft;
  ft.k = fd.k;
  uint8_t misaligned = in.store ? StoreMisaligned : LoadMisaligned;
  uint8_t access = in.store ? StoreAccess : LoadAccess;
  if (fd.wraps) {
    ft.valid = true;
    ft.source = Source::Wrap;
    ft.cause = misaligned;
    ft.tval = fd.va;
    return ft;
  }

  // translation squashes the whole field, so both parts come before the PMP check
  for (unsigned n = 0; n < fd.parts.size(); ++n) {
    Env::Xlate x = env.translate(fd.parts[n].va, in.store);
    if (!x.ok) {
      ft.valid = true;
      ft.source = Source::Translation;
      ft.part = n;
      ft.cause = x.cause;
      ft.tval = fd.parts[n].va;
      return ft;
    }
    fd.parts[n].pa = x.pa;
  }
  fd.translated = true;

  for (unsigned n = 0; n < fd.parts.size(); ++n) {
    const Part &pt = fd.parts[n];
    bool deny = env.denied(pt.pa, pt.bytes);
    bool err = !in.store && env.error_line(pt.pa);
    if (deny || err) {
      ft.valid = true;
      ft.source = deny ? Source::Pmp : Source::Response;
      ft.part = n;
      ft.cause = deny ? access : uint8_t(LoadAccess);
      ft.tval = pt.va;
      return ft;
    }
  }
  fd.clean = true;
  return ft;
}

}  // namespace

Plan plan(const Instr &in, const Operands &ops, const Env &env) {
  Plan p;
  p.instr = in;
  unsigned s = in.size();

  for (unsigned i = in.vstart; i < in.evl; ++i) {
    if (in.masked && !ops.mask_bit(i)) continue;
    for (unsigned f = 0; f < in.nf; ++f) {
      Field fd;
      fd.k = i * in.nf + f;
      fd.seg = i;
      fd.f = f;
      fd.va = field_address(in, ops, i, f);
      fd.row = f * (1u << in.emul) + (i * s) / kRegBytes;
      fd.row_byte = (i * s) % kRegBytes;
      fd.wraps = fd.va > UINT64_MAX - (s - 1);
      if (!fd.wraps) {
        unsigned first = std::min<unsigned>(s, kLineBytes - unsigned(fd.va % kLineBytes));
        fd.parts.push_back({fd.va, 0, 0, first});
        if (first < s) fd.parts.push_back({fd.va + first, 0, first, s - first});
      }
      p.fields.push_back(fd);
    }
  }

  // lowest fault over every source
  for (Field &fd : p.fields) {
    Fault ft = field_fault(in, env, fd);
    if (ft.valid && !p.fault.valid) p.fault = ft;
  }
  p.stop_k = p.fault.valid ? p.fault.k : in.evl * in.nf;
  p.stop_seg = p.fault.valid ? p.fault.k / in.nf : in.evl;
  if (p.fault.valid) {
    p.record.outcome = in.fof && p.stop_seg > 0 ? Trim : Trap;
    p.record.cause = p.fault.cause;
    p.record.tval = p.fault.tval;
    p.record.idx = p.stop_seg;
  }

  // fields sent to translation: every active one, or the page leaders, below a wrapping field
  std::set<uint64_t> led;
  for (const Field &fd : p.fields) {
    if (fd.wraps) break;
    if (!in.line_path()) {
      p.sent.push_back(fd.k);
      continue;
    }
    bool leads = false;
    for (const Part &pt : fd.parts) {
      for (uint64_t page : {vpn(pt.va), vpn(pt.va + pt.bytes - 1)})
        if (led.insert(page).second) leads = true;
    }
    if (leads) p.sent.push_back(fd.k);
  }

  if (!in.store) return p;

  // stores: bytes written and the pages whose D may change
  bool stop_more = false;
  for (const Field &fd : p.fields) {
    if (fd.k < p.stop_k) {
      for (const Part &pt : fd.parts) {
        p.d_required.insert(vpn(pt.va));
        for (unsigned b = 0; b < pt.bytes; ++b) {
          uint8_t v = ops.data[fd.row][fd.row_byte + pt.skip + b];
          p.writes.push_back({pt.pa + b, v, fd.k, false});
        }
      }
      continue;
    }
    if (stop_more || fd.wraps) break;
    bool pmp_stop = p.fault.source == Source::Pmp;
    bool xlate_part2 = p.fault.source == Source::Translation && p.fault.part == 1 && fd.k == p.fault.k;
    if (!pmp_stop && !xlate_part2) break;

    // translation may have released fields above a PMP deny, and a straddling first part
    for (unsigned n = 0; n < fd.parts.size(); ++n) {
      Env::Xlate x = env.translate(fd.parts[n].va, true);
      if (!x.ok) {
        stop_more = true;
        break;
      }
      p.d_allowed.insert(vpn(fd.parts[n].va));
    }
    if (xlate_part2) break;
  }
  for (uint64_t page : p.d_required) p.d_allowed.insert(page);

  // a first part sent before its second part was denied may be written
  if (p.fault.source == Source::Pmp && p.fault.part == 1) {
    const Field *fd = p.field(p.fault.k);
    const Part &pt = fd->parts[0];
    for (unsigned b = 0; b < pt.bytes; ++b)
      p.writes.push_back({pt.pa + b, ops.data[fd->row][fd->row_byte + b], fd->k, true});
  }
  for (const MemWrite &w : p.writes) p.write_bytes.insert(w.pa);
  return p;
}

std::array<Expect, kGroupBytes> load_expect(const Plan &p, const Memory &mem) {
  std::array<Expect, kGroupBytes> e;
  bool response = p.fault.valid && p.fault.source == Source::Response;
  for (const Field &fd : p.fields) {
    unsigned at = fd.row * kRegBytes + fd.row_byte;
    bool below = fd.k < p.stop_k;
    if (!below && !(response && fd.clean)) continue;
    for (const Part &pt : fd.parts) {
      for (unsigned b = 0; b < pt.bytes; ++b) {
        Expect &x = e[at + pt.skip + b];
        if (below) {
          x.kind = Expect::Value;
          x.values = mem.values(pt.pa + b);
        } else {
          x.early = mem.values(pt.pa + b);
        }
      }
    }
  }
  return e;
}

const Field *field_at(const Plan &p, unsigned group_byte) {
  unsigned s = p.instr.size();
  for (const Field &fd : p.fields) {
    unsigned at = fd.row * kRegBytes + fd.row_byte;
    if (group_byte >= at && group_byte < at + s) return &fd;
  }
  return nullptr;
}

unsigned response_rows(const Plan &p, uint64_t line, uint64_t be) {
  uint64_t own = 0;
  unsigned rows = 0;
  for (const Field &fd : p.fields) {
    if (!fd.translated) continue;
    for (const Part &pt : fd.parts) {
      if (pt.pa / kLineBytes != line) continue;
      uint64_t bytes = ((1ull << pt.bytes) - 1) << (pt.pa % kLineBytes);
      own |= bytes;
      if ((be & bytes) == bytes) rows |= 1u << fd.row;
    }
  }
  return (be & ~own) == 0 ? rows : 0;
}

void apply_store(const Plan &p, Memory &mem) {
  for (const MemWrite &w : p.writes) {
    if (w.maybe) {
      mem.write_maybe(w.pa, w.value);
    } else {
      mem.write(w.pa, w.value);
    }
  }
}

OperandNeeds operand_needs(const Instr &in) {
  OperandNeeds n;
  n.mask = in.masked;
  n.data_rows = in.store ? in.rows() : 0;
  n.index_regs = in.indexed() ? 1u << in.idx_emul : 0;
  return n;
}

}  // namespace lsum
