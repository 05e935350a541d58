#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "lsu_model.h"

namespace lsum {

// Memory port and operand port rules of the load-store unit, checked on the transfers that a
// testbench sees at the block's ports. The checker follows the tags itself and keeps what it
// needs of each instruction's plan.
class PortRules {
 public:
  std::function<void(const std::string &)> fail;

  // core side
  void accept(uint64_t cycle, unsigned tag, const Plan &plan, const std::string &name);
  void kill(uint64_t cycle, unsigned tag);
  void completion_offered(uint64_t cycle, unsigned tag);
  void reset();
  void finish();

  // faults as the block learns of them
  void translation_fault(uint64_t cycle, unsigned tag, unsigned k);
  void pmp_denied(uint64_t cycle, uint64_t pa, unsigned count, bool store);

  // memory port: a request in the cycle it is first offered and in the cycle it is taken
  void memory_offer(uint64_t cycle, bool store, uint64_t line, uint64_t be);
  void memory_taken(bool store, unsigned lid);
  void memory_response(uint64_t cycle, unsigned lid, bool err);

  // operand port
  void operand_offer(uint64_t cycle, unsigned tag, unsigned kind, unsigned vreg);
  void operand_taken(unsigned tag, unsigned kind, unsigned vreg);
  void operand_answered();

  unsigned late_requests() const { return late_requests_; }

 private:
  struct Reported {
    unsigned k = 0;
    uint64_t cycle = 0;
    Source source = Source::None;
  };
  struct PartRef {
    unsigned k = 0;
    uint64_t bytes = 0;
    unsigned id = 0;
  };
  struct Slot {
    std::string name;
    Instr instr;
    OperandNeeds needs;
    uint64_t order = 0;
    uint64_t accept_cycle = 0;
    bool killed = false;
    uint64_t kill_cycle = 0;
    bool completed = false;
    uint64_t completion_cycle = 0;
    std::vector<Reported> faults;

    // parts of translated fields by line, in field order
    std::unordered_map<uint64_t, std::vector<PartRef>> parts;
    std::vector<bool> requested;

    bool mask_taken = false;
    unsigned rows_asked = 0;
    unsigned index_asked = 0;
    unsigned outstanding = 0;
    bool operand_offered = false;
  };
  struct Fit {
    std::shared_ptr<Slot> slot;
    bool whole = false;
    unsigned low = 0;
    unsigned high = 0;
    std::vector<unsigned> taken;
    const Reported *broken = nullptr;
  };
  struct Load {
    std::shared_ptr<Slot> slot;
    unsigned low = 0;
  };

  Fit fit(const std::shared_ptr<Slot> &s, uint64_t line, uint64_t be, bool unrequested) const;
  const Reported *broken(const Slot &s, unsigned high, uint64_t cycle) const;
  std::string missing(const Slot &s) const;
  void report(const std::string &msg);

  std::array<std::shared_ptr<Slot>, 4> holder_;
  std::deque<std::shared_ptr<Slot>> answers_;
  std::array<Load, 32> loads_;
  Fit offer_;
  uint64_t order_ = 0;
  unsigned late_requests_ = 0;
};

}  // namespace lsum
