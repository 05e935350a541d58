#include <array>
#include <cstdio>
#include <string>

#include "lsu_model.h"
#include "lsu_rules.h"

using namespace lsum;

namespace {

int failures = 0;

void expect(bool ok, const std::string &what) {
  if (!ok) {
    std::printf("FAIL %s\n", what.c_str());
    ++failures;
  }
}

Env flat() {
  Env env;
  env.map(0x10000, 0x80000, 64);
  return env;
}

void unit_stride() {
  Env env = flat();
  Operands ops;
  Instr in;
  in.eew = 2;
  in.evl = 16;
  in.base = 0x10ffc;
  Plan p = plan(in, ops, env);
  expect(p.fields.size() == 16, "unit: 16 active fields");
  expect(p.record.outcome == Complete, "unit: completes");
  expect(p.sent.size() == 2 && p.sent[0] == 0 && p.sent[1] == 1, "unit: leaders of two pages");
  expect(p.fields[1].row_byte == 4 && p.fields[1].parts[0].pa == 0x81000, "unit: field 1 address");
}

void page_leaders() {
  Env env;
  env.map(0x1000, 0x9000, 3);
  Operands ops;
  Instr in;
  in.eew = 3;
  in.emul = 3;
  in.evl = 64;
  in.base = 0x1ffc;
  Plan p = plan(in, ops, env);
  expect(p.sent.size() == 1 && p.sent[0] == 0, "leaders: field 0 leads both pages");
  in.masked = true;
  ops.mask.fill(0xff);
  ops.mask[0] = 0xfe;
  p = plan(in, ops, env);
  expect(p.sent.size() == 1 && p.sent[0] == 1, "leaders: field 1 leads the upper page, the lower has none");
  in.evl = 512;
  in.eew = 0;
  in.masked = false;
  in.base = 0x1f00;
  p = plan(in, ops, env);
  expect(p.sent.size() == 2 && p.sent[1] == 0x100, "leaders: byte run over two pages");
}

void strided_negative() {
  Env env = flat();
  Operands ops;
  Instr in;
  in.form = Form::Strided;
  in.eew = 3;
  in.evl = 4;
  in.base = 0x12000;
  in.stride = uint64_t(-24);
  Plan p = plan(in, ops, env);
  expect(p.fields[3].va == 0x12000 - 72, "strided: negative stride");
  in.stride = 0;
  p = plan(in, ops, env);
  expect(p.fields[3].va == 0x12000, "strided: zero stride");
}

void indexed_zero_extend() {
  Env env = flat();
  env.map(0x10000 + 0xff00, 0x90000 + 0xff00);
  Operands ops;
  ops.index[0][0] = 0x00;
  ops.index[0][1] = 0xff;
  Instr in;
  in.form = Form::IdxOrd;
  in.eew = 0;
  in.idx_eew = 1;
  in.evl = 1;
  in.base = 0x10000;
  Plan p = plan(in, ops, env);
  expect(p.fields[0].va == 0x1ff00, "indexed: index zero-extended");
}

void segment_fault() {
  Env env = flat();
  env.fault_page(0x11000, LoadPage, StorePage);
  Operands ops;
  Instr in;
  in.nf = 3;
  in.eew = 3;
  in.evl = 100;
  in.base = 0x10ff0;
  in.fof = true;
  Plan p = plan(in, ops, env);
  // field 2 at 0x11000 is the first on the faulting page, in segment 0
  expect(p.fault.k == 2 && p.record.outcome == Trap && p.record.idx == 0, "segment: fof fault in segment 0 traps");
  in.base = 0x10fd0;
  p = plan(in, ops, env);
  expect(p.fault.k == 6 && p.record.outcome == Trim && p.record.idx == 2 && p.record.tval == 0x11000,
         "segment: fof fault in segment 2 trims to 2");
}

void wrap_and_pmp() {
  Env env;
  env.map(0xfffffffffffff000ull, 0x70000);
  Operands ops;
  Instr in;
  in.form = Form::Strided;
  in.store = true;
  in.eew = 2;
  in.evl = 4;
  in.base = 0xfffffffffffffff0ull;
  in.stride = 7;
  Plan p = plan(in, ops, env);
  expect(p.fault.source == Source::Wrap && p.fault.k == 2 && p.record.cause == StoreMisaligned,
         "wrap: field 2 wraps");
  expect(p.sent.size() == 2, "wrap: nothing sent from the wrapping field");

  env.pmp_deny.push_back({0x70fc0, 0x70fc1});
  in.base = 0xffffffffffffffbcull;
  in.stride = 0;
  in.evl = 1;
  in.eew = 3;
  p = plan(in, ops, env);
  expect(p.fault.source == Source::Pmp && p.fault.part == 1 && p.record.tval == 0xffffffffffffffc0ull,
         "pmp: second part denied reports the line boundary");
}

void response_error() {
  Env env = flat();
  env.error_lines.insert(0x80040 / 64);
  env.pmp_deny.push_back({0x80060, 0x80061});
  Operands ops;
  Instr in;
  in.eew = 3;
  in.evl = 16;
  in.base = 0x10004;
  Plan p = plan(in, ops, env);
  // field 7 (0x1003c..0x10043) has its second part in the error line
  expect(p.fault.source == Source::Response && p.fault.k == 7 && p.fault.part == 1 && p.record.tval == 0x10040,
         "response: lowest field part in the error line");
}

void load_bytes() {
  Env env = flat();
  env.error_lines.insert(0x80080 / 64);
  Memory mem(3);
  Operands ops;
  Instr in;
  in.nf = 2;
  in.eew = 2;
  in.emul = 1;
  in.evl = 32;
  in.base = 0x10040;
  Plan p = plan(in, ops, env);
  // segment 8 starts the error line, so field 16 faults and both rows of field 1 hold segments 0 to 31
  std::array<Expect, kGroupBytes> e = load_expect(p, mem);
  expect(p.fault.k == 16 && p.record.idx == 8, "load bytes: field 16 reads the error line");
  expect(e[7 * 4].kind == Expect::Value && e[7 * 4].values.front() == mem.value(0x80078),
         "load bytes: segment 7 field 0 holds its own value");
  expect(e[128 + 7 * 4].kind == Expect::Value, "load bytes: segment 7 field 1 is below the fault");
  expect(e[8 * 4].kind == Expect::Keep && e[8 * 4].early.empty(), "load bytes: the faulting field is kept");
  expect(e[128 + 8 * 4].kind == Expect::Keep && e[128 + 8 * 4].early.empty(),
         "load bytes: a field in the error line is kept");
  expect(e[16 * 4].kind == Expect::Keep && e[16 * 4].early.size() == 1 && e[16 * 4].early.front() == mem.value(0x800c0),
         "load bytes: a clean field above the error may hold its own value in a row written early");
  expect(e[4 * 64].kind == Expect::Keep && e[4 * 64].early.empty(), "load bytes: a byte outside the body is kept");
  expect(field_at(p, 128 + 9 * 4 + 3)->k == 19, "load bytes: field of a group byte");

  env.error_lines.clear();
  env.fault_page(0x11000, LoadPage, StorePage);
  in.base = 0x10f80;
  p = plan(in, ops, env);
  e = load_expect(p, mem);
  expect(p.fault.k == 32 && p.fault.source == Source::Translation, "load bytes: page fault at segment 16");
  expect(e[16 * 4].kind == Expect::Keep && e[16 * 4].early.empty() && e[31 * 4].early.empty(),
         "load bytes: every field above a translation fault is kept");
}

void dirty_pages() {
  Env env;
  env.map(0x20000, 0x60000, 8, false);
  env.fault_page(0x25000, LoadPage, StorePage);
  env.pmp_deny.push_back({0x62ff8, 0x63000});
  Operands ops;
  Instr in;
  in.form = Form::Strided;
  in.store = true;
  in.eew = 3;
  in.evl = 8;
  in.base = 0x20ff8;
  in.stride = 0x1000;
  Plan p = plan(in, ops, env);
  // field 2 on page 0x22000 is denied, fields 3 and 4 may still have set D, field 5 faults in translation
  expect(p.fault.source == Source::Pmp && p.fault.k == 2, "dirty: PMP deny at field 2");
  expect(p.d_required.size() == 2 && p.d_required.count(0x20) && p.d_required.count(0x21) && p.d_required.count(0x22) == 0,
         "dirty: pages of fields 0 and 1 must be dirty");
  expect(p.d_allowed.count(0x22) && p.d_allowed.count(0x24) && !p.d_allowed.count(0x25) && !p.d_allowed.count(0x26),
         "dirty: pages up to the translation fault may be dirty");

  Env top;
  top.map(0xfffffffffffff000ull, 0x70000, 1, false);
  top.map(0, 0x71000, 1, false);
  Instr wrap = in;
  wrap.form = Form::Strided;
  wrap.base = 0xfffffffffffffff0ull;
  wrap.stride = 0x6;
  wrap.evl = 4;
  p = plan(wrap, ops, top);
  expect(p.fault.source == Source::Wrap && p.fault.k == 2 && p.d_allowed.count(0) == 0,
         "dirty: nothing at or above a wrapping field");
}

// the port rules on hand-made transfers
void port_rules() {
  Env env = flat();
  env.error_lines.insert(0x800c0 / 64);
  Operands ops;
  Instr in;
  in.eew = 1;
  in.emul = 3;
  in.evl = 256;
  in.base = 0x10000;
  std::vector<std::string> seen;
  PortRules rules;
  rules.fail = [&](const std::string &m) { seen.push_back(m); };

  // eight lines, each answered in the cycle after it is taken, the fourth with an error
  rules.accept(1, 0, plan(in, ops, env), "load");
  for (unsigned n = 0; n < 8; ++n) {
    if (n >= 1) rules.memory_response(10 + n, n - 1, n == 4);
    rules.memory_offer(10 + n, false, 0x80000 / 64 + n, ~0ull);
    rules.memory_taken(false, n);
  }
  expect(rules.late_requests() == 3 && seen.size() == 3, "rules: lines 5 to 7 follow the error on line 3");
  expect(!seen.empty() && seen.front().find("fields 160 to 191") != std::string::npos &&
             seen.front().find("field 96 reported in cycle 14") != std::string::npos,
         "rules: the first late request names its fields and the error");

  // a PMP deny of one part forbids higher fields from the cycle of the answer
  seen.clear();
  rules.reset();
  Instr st = in;
  st.form = Form::Strided;
  st.eew = 3;
  st.emul = 0;
  st.evl = 4;
  st.stride = 0x100;
  rules.accept(1, 0, plan(st, ops, env), "strided load");
  rules.memory_offer(5, false, 0x80000 / 64, 0xff);
  rules.memory_taken(false, 0);
  rules.pmp_denied(6, 0x80100, 8, false);
  rules.memory_offer(6, false, 0x80200 / 64, 0xff);
  expect(seen.size() == 1, "rules: a request in the cycle of a PMP deny below it");
  rules.pmp_denied(7, 0x80300, 8, true);
  rules.memory_taken(false, 1);
  expect(seen.size() == 1, "rules: a store's deny leaves a load alone");

  // a store whose rows stop at row 1, then a new instruction on its tag
  seen.clear();
  rules.reset();
  Instr seg;
  seg.store = true;
  seg.nf = 6;
  seg.emul = 0;
  seg.masked = true;
  seg.evl = 2;
  rules.accept(1, 0, plan(seg, ops, env), "store");
  rules.operand_taken(0, 0, 0);
  rules.operand_taken(0, 2, 0);
  rules.operand_taken(0, 2, 2);
  for (unsigned n = 0; n < 3; ++n) rules.operand_answered();
  rules.completion_offered(20, 0);
  rules.accept(30, 0, plan(in, ops, env), "next");
  expect(seen.size() == 2 && seen[0].find("row 2 of store requested before store data row 1") != std::string::npos &&
             seen[1].find("requested 2 of its 6 store data rows") != std::string::npos,
         "rules: rows out of order and a tag given before the last row");

  // a killed store owes nothing, but its outstanding data holds the tag
  seen.clear();
  rules.accept(40, 1, plan(seg, ops, env), "killed store");
  rules.operand_taken(1, 0, 0);
  rules.kill(42, 1);
  rules.accept(43, 1, plan(in, ops, env), "after kill");
  expect(seen.size() == 1 && seen[0].find("1 operand registers") != std::string::npos,
         "rules: a tag given while a killed store's mask is outstanding");

  // an index register asked for again is a tval refetch only once a fault is reported
  seen.clear();
  rules.reset();
  Instr gather = in;
  gather.form = Form::IdxUnord;
  gather.idx_emul = 2;
  gather.evl = 16;
  rules.accept(1, 2, plan(gather, ops, env), "gather");
  rules.operand_offer(2, 2, 1, 1);
  rules.operand_taken(2, 1, 1);
  rules.operand_offer(3, 2, 1, 0);
  rules.operand_taken(2, 1, 0);
  rules.operand_offer(4, 2, 1, 0);
  rules.operand_taken(2, 1, 0);
  rules.translation_fault(5, 2, 3);
  rules.operand_offer(5, 2, 1, 1);
  rules.operand_taken(2, 1, 1);
  for (unsigned n = 0; n < 4; ++n) rules.operand_answered();
  rules.finish();
  expect(seen.size() == 3 && seen[0].find("index register 1 of gather requested before index register 0") == 0 &&
             seen[1].find("requested again in cycle 4 with no fault") != std::string::npos &&
             seen[2].find("requested 2 of its 4 index registers") != std::string::npos,
         "rules: index order, a refetch before any fault, and a short index group");

  // a retired gather may end the run owing index registers, but its tag is not given again until it owes none
  seen.clear();
  std::vector<std::string> notes;
  rules.note = [&](const std::string &m) { notes.push_back(m); };
  rules.reset();
  rules.accept(1, 3, plan(gather, ops, env), "retired gather");
  rules.operand_taken(3, 1, 0);
  rules.operand_answered();
  rules.translation_fault(4, 3, 0);
  rules.completion_offered(6, 3);
  rules.finish();
  expect(seen.empty() && notes.size() == 1 && notes[0].find("requested 1 of its 4 index registers") != std::string::npos,
         "rules: a retired gather whose tag is not given again ends owing index registers");
  rules.accept(9, 3, plan(in, ops, env), "next");
  expect(seen.size() == 1 && seen[0].find("after retired gather requested 1 of its 4 index registers") !=
                                 std::string::npos,
         "rules: the retired gather's tag given again before its index registers");
}

}  // namespace

int main() {
  unit_stride();
  page_leaders();
  strided_negative();
  indexed_zero_extend();
  segment_fault();
  wrap_and_pmp();
  response_error();
  load_bytes();
  dirty_pages();
  port_rules();
  std::printf("%s model_check\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
