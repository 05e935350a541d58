#include <fstream>
#include <sstream>

#include "tb_directed.h"

namespace tb {

using namespace cvtm;

namespace {

struct Expect {
  bool given = false;
  Outcome outcome = Outcome::Complete;
  unsigned cause = 0;
  uint64_t tval = 0;
  unsigned idx = 0;
};

bool parse_ctx(std::istringstream &in, Context &c, std::string &err) {
  std::string key, val;
  while (in >> key >> val) {
    if (key == "mode") {
      if (val == "sv39") {
        c.mode = Mode::Sv39;
      } else if (val == "sv48") {
        c.mode = Mode::Sv48;
      } else if (val == "bare") {
        c.mode = Mode::Bare;
      } else {
        err = "bad mode " + val;
        return false;
      }
    } else if (key == "asid") {
      c.asid = uint16_t(std::stoul(val, nullptr, 0));
    } else if (key == "root") {
      c.root = std::stoull(val, nullptr, 0);
    } else if (key == "priv") {
      c.priv = val == "U" ? Priv::U : val == "S" ? Priv::S : Priv::M;
    } else if (key == "sum") {
      c.sum = val == "1";
    } else if (key == "mxr") {
      c.mxr = val == "1";
    } else {
      err = "bad context field " + key;
      return false;
    }
  }
  return true;
}

}  // namespace

bool replay_file(const std::string &path, bool hw_ad, uint64_t seed) {
  std::ifstream file(path);
  if (!file) {
    std::printf("FAIL replay: cannot open %s\n", path.c_str());
    return false;
  }
  Harness h(seed, hw_ad, "replay");
  h.lat_min = 1;
  h.lat_max = 20;
  h.mem_random_order = true;

  std::string line;
  int lineno = 0;
  bool tables_changed = false;
  const Insn *last = nullptr;
  int last_line = 0;
  unsigned insns = 0, compared = 0, mismatches = 0;
  Context ctx;
  InsnPrediction predicted;

  auto compare = [&](const Expect &e) {
    if (!last) return;
    ++compared;
    const FaultRecord *r = h.record(last);
    std::ostringstream want;
    want << outcome_name(e.outcome) << " cause " << e.cause << " tval " << hexs(e.tval) << " idx "
         << e.idx;
    if (!r) {
      h.fail(path + ":" + std::to_string(last_line) + ": no record, expected " + want.str());
      ++mismatches;
      return;
    }
    // an ISA simulator reports no cause or tval for a trim, so those are compared only when given
    bool fields = e.outcome == Outcome::Trap || (e.outcome == Outcome::Trim && e.cause != 0);
    bool same = r->outcome == e.outcome && r->idx == e.idx &&
                (!fields || (r->cause == e.cause && r->tval == e.tval));
    if (!same) {
      h.fail(path + ":" + std::to_string(last_line) + ": design gave " + r->str() +
             ", case expects " + want.str());
      ++mismatches;
    }
    bool model_same = predicted.outcome == e.outcome && predicted.idx == e.idx &&
                      (!fields || (predicted.cause == e.cause && predicted.tval == e.tval));
    if (!model_same)
      std::printf("  note %s:%d: the model predicts %s cause %u tval %s idx %u, the case %s\n",
                  path.c_str(), last_line, outcome_name(predicted.outcome), predicted.cause,
                  hexs(predicted.tval).c_str(), predicted.idx, want.str().c_str());
  };

  while (std::getline(file, line) && !h.failed()) {
    ++lineno;
    auto hash = line.find('#');
    if (hash != std::string::npos) line.resize(hash);
    std::istringstream in(line);
    std::string word;
    if (!(in >> word)) continue;
    std::string err;
    if (word == "ctx") {
      Context c;
      if (!parse_ctx(in, c, err)) {
        h.fail(path + ":" + std::to_string(lineno) + ": " + err);
        break;
      }
      ctx = c;
      set_context(h, c);
    } else if (word == "mem") {
      std::string a, v;
      in >> a >> v;
      h.tables.write(std::stoull(a, nullptr, 0), std::stoull(v, nullptr, 0));
      tables_changed = true;
    } else if (word == "insn") {
      if (tables_changed && insns) do_fence(h, Fence());
      tables_changed = false;
      Insn insn;
      std::string kind, key, val;
      in >> kind;
      insn.store = kind == "store";
      while (in >> key) {
        if (key == "fof") {
          in >> val;
          insn.fof = val == "1";
        } else if (key == "size") {
          in >> val;
          unsigned bytes = unsigned(std::stoul(val));
          insn.size = bytes == 8 ? 3 : bytes == 4 ? 2 : bytes == 2 ? 1 : 0;
        } else if (key == "addrs") {
          unsigned idx = 0;
          while (in >> val) insn.elems.push_back({idx++, std::stoull(val, nullptr, 0)});
        }
      }
      predicted = h.model->predict(ctx, insn.store, insn.fof, insn.size, insn.elems);
      last = h.send(insn);
      last_line = lineno;
      ++insns;
      wait_record(h, last);
    } else if (word == "expect") {
      Expect e;
      e.given = true;
      std::string kind, key, val;
      in >> kind;
      e.outcome = kind == "trap" ? Outcome::Trap : kind == "trim" ? Outcome::Trim : Outcome::Complete;
      while (in >> key >> val) {
        if (key == "cause") e.cause = unsigned(std::stoul(val, nullptr, 0));
        if (key == "tval") e.tval = std::stoull(val, nullptr, 0);
        if (key == "idx") e.idx = unsigned(std::stoul(val, nullptr, 0));
      }
      compare(e);
    } else {
      h.fail(path + ":" + std::to_string(lineno) + ": unknown line");
    }
  }
  std::printf("replay %s: %u instructions, %u compared, %u mismatches\n", path.c_str(), insns,
              compared, mismatches);
  bool pass = finish(h, "replay");
  std::printf("%s replay %s\n", pass ? "PASS" : "FAIL", path.c_str());
  return pass;
}

}  // namespace tb
