#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

class Vkb_rx;

namespace kb {

// open-loop check of one unit: the unit's model is fed the inputs that the
// probe observes at the unit boundary and its outputs are compared there
class UnitCompare {
 public:
  virtual ~UnitCompare() = default;
  virtual const char* unit() const = 0;
  // called once per clk rising edge, after the design has been evaluated
  virtual void sample(Vkb_rx* top, uint64_t cycle) = 0;
  virtual int64_t checked() const = 0;
  virtual int64_t mismatches() const = 0;
  virtual std::string summary() const = 0;
};

using CompareList = std::vector<std::unique_ptr<UnitCompare>>;

// front end (ic, tr, cd, eq, ea) and back end (fs, fr, cpr, dm) comparisons
void add_front_compares(CompareList& list, int syms);
void add_back_compares(CompareList& list, int syms);

}  // namespace kb
