#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace kb {

struct FieldSpec {
  std::string name;
  uint32_t addr;
  int lsb;
  int width;
  uint32_t reset;
  int64_t min;
  int64_t max;
  bool is_signed;
};

// scan, tap centring and per-polarization slip registers
const uint32_t EQ_ADAPT_ADDR = 0x158;
const int CD_SCAN_BIT = 31;
const uint32_t MON_SLIPS_X_ADDR = 0x230;
const uint32_t MON_SLIPS_Y_ADDR = 0x234;

enum RegKind { REG_RO, REG_RW_CTRL, REG_W1C, REG_RW_ENABLE, REG_SHADOW, REG_MONITOR };

struct RegSpec {
  uint32_t addr;
  std::string name;
  RegKind kind;
};

std::vector<RegSpec> register_map();
std::vector<FieldSpec> shadow_fields(int syms);

// staging side of the register file as the host sees it
class RegFile {
 public:
  explicit RegFile(int syms);
  void reset();

  // expected PSLVERR of a write, and the register update it makes
  bool write(uint32_t addr, uint32_t data, uint32_t strb);
  bool known(uint32_t addr) const;
  uint32_t read(uint32_t addr) const;
  bool mapped(uint32_t addr) const;
  const std::vector<FieldSpec>& fields() const { return fields_; }
  uint32_t field_mask(uint32_t addr) const;
  bool in_range(uint32_t addr, uint32_t value) const;
  int64_t field(const std::string& name) const;
  // the loop-gain rules that a commit of the staging set must meet
  bool commit_allowed() const;
  uint32_t irq_enable_mask() const;

  int syms;
  uint32_t ctrl_enable = 0;
  uint32_t irq_enable = 0;
  std::map<uint32_t, uint32_t> staging;

 private:
  std::vector<FieldSpec> fields_;
  std::vector<RegSpec> regs_;
};

}  // namespace kb
