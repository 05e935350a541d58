#include <cinttypes>
#include <cstdio>
#include <fstream>
#include <sstream>

#include "sys_world.h"

namespace lsys {

namespace {

bool parse_hex(const std::string &text, uint8_t *out, size_t count) {
  if (text.size() != 2 * count) return false;
  for (size_t i = 0; i < count; ++i) out[i] = uint8_t(std::stoul(text.substr(2 * i, 2), nullptr, 16));
  return true;
}

struct Case {
  lsum::Instr in;
  lsum::Operands ops;
  unsigned kind = 0;  // plain, whole-register or mask
  cvtm::Priv priv = cvtm::Priv::S;
  bool sum = false;
  bool trapped = false;
  unsigned cause = 0, vstart = 0, vl = 0;
  uint64_t tval = 0;
  lsum::Group result{};
  unsigned rows = 0;
};

// The active bytes are worked out here rather than taken from the model, so that the
// comparison with the simulator stays independent of it.
void compare(System &s, const Case &c, Insn *x, unsigned number) {
  const lsum::Instr &in = c.in;
  std::string head = "spike case " + std::to_string(number) + " (" + in.text() + ")";
  lsum::Record want;
  bool trim = !c.trapped && in.fof && c.vl < in.evl;
  if (c.trapped) {
    want.outcome = lsum::Trap;
    want.cause = uint8_t(c.cause);
    want.tval = c.tval;
    want.idx = c.vstart;
  } else if (trim) {
    want.outcome = lsum::Trim;
    want.idx = c.vl;
  }
  const lsum::Record &seen = x->record;
  bool same = seen.outcome == want.outcome && seen.idx == want.idx &&
              (trim || (seen.cause == want.cause && seen.tval == want.tval));
  if (!x->retired) {
    s.fail(head + ": no completion record");
    return;
  }
  if (!same) s.fail(head + ": record " + seen.text() + ", the simulator gives " + want.text());
  if (in.store) return;

  unsigned size = 1u << in.eew, emul = 1u << in.emul;
  unsigned stop = c.trapped ? c.vstart : trim ? c.vl : in.evl;
  bool mask_form = c.kind == 2;
  std::array<int, lsum::kGroupBytes> role{};  // 0 outside the body, 1 compared body, 2 body past the fault
  for (unsigned i = in.vstart; i < in.evl; ++i) {
    if (in.masked && !c.ops.mask_bit(i)) continue;
    for (unsigned f = 0; f < in.nf; ++f) {
      unsigned at = (f * emul + (i * size) / 64) * 64 + (i * size) % 64;
      for (unsigned b = 0; b < size; ++b) role[at + b] = i < stop ? 1 : 2;
    }
  }
  unsigned bad = 0;
  std::string first;
  for (unsigned b = 0; b < lsum::kGroupBytes; ++b) {
    if (role[b] == 2 || (role[b] == 0 && mask_form)) continue;
    uint8_t got = x->regs[b / 64][b % 64], want_byte = c.result[b / 64][b % 64];
    if (got != want_byte && bad++ == 0) {
      char buf[96];
      std::snprintf(buf, sizeof buf, "row %u byte %u is 0x%02x, the simulator gives 0x%02x", b / 64, b % 64, got,
                    want_byte);
      first = buf;
    }
  }
  if (bad) s.fail(head + ": " + std::to_string(bad) + " register bytes differ, first " + first);
}

}  // namespace

bool replay_file(const std::string &path) {
  System s(1, "replay " + path);
  std::ifstream file(path);
  if (!file) {
    std::printf("replay: cannot read %s\n", path.c_str());
    return false;
  }

  cvtm::Context ctx;
  Case c;
  bool started = false;
  unsigned number = 0, line_number = 0, compared_bytes = 0, traps = 0, trims = 0;
  std::set<uint64_t> table_frames;
  std::vector<std::pair<uint64_t, std::array<uint8_t, 64>>> finals;
  std::string line;
  while (std::getline(file, line)) {
    ++line_number;
    std::istringstream words(line);
    std::string key;
    words >> key;
    bool ok = true;
    if (key == "ctx") {
      std::string mode, word;
      words >> mode >> word >> ctx.asid >> word >> std::hex >> ctx.root;
      ctx.mode = cvtm::Mode::Sv39;
      ok = mode == "sv39" && !words.fail();
    } else if (key == "region") {
      uint64_t va = 0;
      unsigned pages = 0;
      words >> std::hex >> va >> std::dec >> pages;
      for (unsigned i = 0; i < pages; ++i) s.leaf_of[(va >> 12) + i] = 0;
      ok = !words.fail();
    } else if (key == "deny") {
      uint64_t pa = 0, bytes = 0;
      words >> std::hex >> pa >> std::dec >> bytes;
      s.env.pmp_deny.push_back({pa, pa + bytes});
      ok = !words.fail();
    } else if (key == "pte") {
      uint64_t addr = 0, value = 0;
      words >> std::hex >> addr >> value;

      // the file lists only nonzero entries, so each table is cleared before its first one
      if (table_frames.insert(addr >> 12).second)
        for (uint64_t at = addr & ~0xfffull; at < (addr | 0xfff); at += 8) s.tables.write(at, 0);
      s.tables.write(addr, value);
      ok = !words.fail();
    } else if (key == "data" || key == "final") {
      uint64_t pa = 0;
      std::string text;
      words >> std::hex >> pa >> text;
      std::array<uint8_t, 64> bytes{};
      ok = parse_hex(text, bytes.data(), 64);
      if (key == "final") {
        finals.push_back({pa, bytes});
      } else {
        for (unsigned i = 0; i < 64; ++i) {
          s.mem.set_byte(pa + i, bytes[i]);
          s.expect.settle(pa + i, bytes[i]);
        }
      }
    } else if (key == "insn") {
      c = Case();
      std::map<std::string, uint64_t> f;
      std::string name;
      uint64_t value;
      while (words >> name >> std::hex >> value) f[name] = value;
      size_t given = f.size();
      c.kind = unsigned(f["kind"]);
      c.in.form = lsum::Form(f["form"]);
      c.in.store = f["store"];
      c.in.fof = f["fof"];
      c.in.nf = unsigned(f["nf"]);
      c.in.eew = unsigned(f["eew"]);
      c.in.idx_eew = unsigned(f["idx_eew"]);
      c.in.emul = unsigned(f["emul"]);
      c.in.idx_emul = unsigned(f["idx_emul"]);
      c.in.masked = f["masked"];
      c.in.evl = unsigned(f["evl"]);
      c.in.vstart = unsigned(f["vstart"]);
      c.in.base = f["base"];
      c.in.stride = f["stride"];
      c.priv = f["priv"] ? cvtm::Priv::S : cvtm::Priv::U;
      c.sum = f["sum"];
      ok = given == 16 && f.size() == 16 && f["priv"] <= 1;
    } else if (key == "mask") {
      std::string text;
      words >> text;
      ok = parse_hex(text, c.ops.mask.data(), 64);
    } else if (key == "index" || key == "source" || key == "result") {
      unsigned row = 8;
      std::string text;
      words >> row >> text;
      lsum::Group &g = key == "index" ? c.ops.index : key == "source" ? c.ops.data : c.result;
      ok = row < 8 && parse_hex(text, g[row].data(), 64);
      if (ok && key == "result" && ++c.rows == 8) {
        if (!started) {
          s.reset();
          started = true;
        }

        // a change of privilege or SUM is a context write between instructions
        if (ctx.priv != c.priv || ctx.sum != c.sum) {
          ctx.priv = c.priv;
          ctx.sum = c.sum;
          s.context(ctx);
          s.refresh_env();
        }
        c.ops.old = c.ops.data;
        Insn *x = s.issue(c.in, c.ops);
        s.drain();
        compare(s, c, x, ++number);
      }
    } else if (key == "spike") {
      std::string word;
      words >> word >> c.trapped >> word >> c.cause >> word >> std::hex >> c.tval >> std::dec >> word >> c.vstart >>
          word >> c.vl;
      ok = !words.fail();
      if (c.trapped) ++traps;
      if (!c.trapped && c.in.fof && c.vl < c.in.evl) ++trims;
    } else if (!key.empty() && key[0] != '#') {
      ok = false;
    }
    if (!ok) {
      s.fail(path + ":" + std::to_string(line_number) + ": cannot read the line");
      break;
    }
  }

  for (const auto &[pa, bytes] : finals) {
    for (unsigned i = 0; i < 64; ++i) {
      ++compared_bytes;
      if (s.mem.byte(pa + i) != bytes[i]) {
        s.fail("memory at " + hex(pa + i) + " holds " + hex(s.mem.byte(pa + i)) + ", the simulator leaves " +
               hex(bytes[i]));
        break;
      }
    }
  }
  if (!number || finals.empty()) s.fail(path + ": no instruction or no final memory");
  std::printf("replay: %u instructions, %u traps, %u trims and %u memory bytes compared with the simulator\n", number,
              traps, trims, compared_bytes);
  return s.finish();
}

}  // namespace lsys
