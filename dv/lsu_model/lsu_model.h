#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

namespace lsum {

constexpr unsigned kRegBytes = 64;
constexpr unsigned kGroupRegs = 8;
constexpr unsigned kGroupBytes = kRegBytes * kGroupRegs;
constexpr unsigned kLineBytes = 64;
constexpr unsigned kPageBytes = 4096;

enum class Form : uint8_t { Unit = 0, Strided = 1, IdxUnord = 2, IdxOrd = 3 };

enum Outcome : uint8_t { Complete = 0, Trap = 1, Trim = 2, Flush = 3 };

enum Cause : uint8_t {
  CauseNone = 0,
  LoadMisaligned = 4,
  LoadAccess = 5,
  StoreMisaligned = 6,
  StoreAccess = 7,
  LoadPage = 13,
  StorePage = 15
};

// decoded instruction as the dispatcher sends it
struct Instr {
  Form form = Form::Unit;
  bool store = false;
  bool fof = false;
  bool masked = false;
  unsigned nf = 1;  // fields per segment, 1 to 8
  unsigned eew = 0;  // log2 bytes
  unsigned idx_eew = 0;
  unsigned emul = 0;  // log2 registers per field
  unsigned idx_emul = 0;
  unsigned evl = 0;  // segments
  unsigned vstart = 0;
  uint64_t base = 0;
  uint64_t stride = 0;

  unsigned size() const { return 1u << eew; }
  unsigned idx_size() const { return 1u << idx_eew; }
  bool indexed() const { return form == Form::IdxUnord || form == Form::IdxOrd; }
  bool line_path() const { return form == Form::Unit; }
  unsigned rows() const { return nf << emul; }
  bool legal(std::string *why = nullptr) const;
  std::string text() const;
};

using Reg = std::array<uint8_t, kRegBytes>;
using Group = std::array<Reg, kGroupRegs>;

struct Operands {
  Reg mask{};
  Group index{};
  Group data{};
  Group old{};

  bool mask_bit(unsigned i) const { return (mask[i / 8] >> (i % 8)) & 1; }
  uint64_t index_value(const Instr &in, unsigned i) const;
};

// translation of one 4 KiB virtual page, where a cause of zero means the access translates
struct Page {
  uint64_t ppn = 0;
  uint8_t load_cause = 0;
  uint8_t store_cause = 0;
  bool dirty = true;
};

struct Range {
  uint64_t lo = 0;  // first byte
  uint64_t hi = 0;  // one past the last byte
};

// the world an instruction runs in: page map, PMP map and load-error lines
class Env {
 public:
  std::map<uint64_t, Page> pages;
  std::vector<Range> pmp_deny;
  std::set<uint64_t> error_lines;

  struct Xlate {
    bool ok = false;
    uint8_t cause = 0;
    uint64_t pa = 0;
  };
  Xlate translate(uint64_t va, bool store) const;
  bool denied(uint64_t pa, unsigned bytes) const;
  bool error_line(uint64_t pa) const { return error_lines.count(pa / kLineBytes) != 0; }

  void map(uint64_t va, uint64_t pa, unsigned pages_count = 1, bool dirty = true);
  void fault_page(uint64_t va, uint8_t load_cause, uint8_t store_cause);
};

// sparse physical memory in which every byte holds a set of possible values, so a
// byte that may or may not have been written is carried forward
class Memory {
 public:
  explicit Memory(uint64_t salt = 0) : salt_(salt) {}
  uint8_t initial(uint64_t pa) const;
  std::vector<uint8_t> values(uint64_t pa) const;
  uint8_t value(uint64_t pa) const { return values(pa).front(); }
  bool exact(uint64_t pa) const { return values(pa).size() == 1; }
  void write(uint64_t pa, uint8_t v) { bytes_[pa] = {v}; }
  void write_maybe(uint64_t pa, uint8_t v);
  void settle(uint64_t pa, uint8_t v) { bytes_[pa] = {v}; }
  const std::unordered_map<uint64_t, std::vector<uint8_t>> &touched() const { return bytes_; }

 private:
  uint64_t salt_;
  std::unordered_map<uint64_t, std::vector<uint8_t>> bytes_;
};

// one field part: the bytes of a field within one line
struct Part {
  uint64_t va = 0;
  uint64_t pa = 0;
  unsigned skip = 0;  // field bytes before this part
  unsigned bytes = 0;
};

enum class Source : uint8_t { None, Wrap, Translation, Pmp, Response };

struct Fault {
  bool valid = false;
  Source source = Source::None;
  unsigned k = 0;
  unsigned part = 0;
  uint8_t cause = 0;
  uint64_t tval = 0;
};

struct Field {
  unsigned k = 0;
  unsigned seg = 0;
  unsigned f = 0;
  uint64_t va = 0;
  unsigned row = 0;
  unsigned row_byte = 0;
  bool wraps = false;
  bool translated = false;  // every page of it translates
  bool clean = false;  // translates, passes PMP and reads no error line
  std::vector<Part> parts;
};

// A kept byte above a response error may instead hold early, the value at its field's own
// address, when every response of its row was taken before the error response.
struct Expect {
  enum Kind : uint8_t { Keep, Value };
  Kind kind = Keep;
  std::vector<uint8_t> values;
  std::vector<uint8_t> early;
};

struct Record {
  Outcome outcome = Complete;
  uint8_t cause = 0;
  uint64_t tval = 0;
  unsigned idx = 0;
  bool operator==(const Record &o) const {
    return outcome == o.outcome && cause == o.cause && tval == o.tval && idx == o.idx;
  }
  std::string text() const;
};

struct MemWrite {
  uint64_t pa = 0;
  uint8_t value = 0;
  unsigned k = 0;
  bool maybe = false;
};

// what one instruction does, given its operands and the world
struct Plan {
  Instr instr;
  std::vector<Field> fields;  // active fields in field order
  Fault fault;
  Record record;
  unsigned stop_k = 0;  // fields below it are performed
  unsigned stop_seg = 0;

  // translation side
  std::vector<unsigned> sent;  // field indices the address generator sends, in order
  std::set<uint64_t> d_required;  // virtual pages whose D a store must leave set
  std::set<uint64_t> d_allowed;  // virtual pages whose D a store may set

  // stores, in field order
  std::vector<MemWrite> writes;
  std::set<uint64_t> write_bytes;  // every byte a store may write

  bool field_active(unsigned k) const;
  const Field *field(unsigned k) const;
};

Plan plan(const Instr &in, const Operands &ops, const Env &env);

// load result over the whole destination group, against memory at the load's place in program order
std::array<Expect, kGroupBytes> load_expect(const Plan &p, const Memory &mem);

// the field whose body holds a byte of the destination group, if any
const Field *field_at(const Plan &p, unsigned group_byte);

// rows that a load response of this line carries a whole part of, or none when the response
// holds a byte outside the plan's parts
unsigned response_rows(const Plan &p, uint64_t line, uint64_t be);

// store effect on memory in program order
void apply_store(const Plan &p, Memory &mem);

// registers that an instruction must request at the operand port, unless it is killed first
struct OperandNeeds {
  bool mask = false;
  unsigned data_rows = 0;
  unsigned index_regs = 0;
};
OperandNeeds operand_needs(const Instr &in);

uint64_t vpn(uint64_t va);

}  // namespace lsum
