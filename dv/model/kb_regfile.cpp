#include "kb_regfile.h"

#include "kb_params.h"

namespace kb {

using namespace vh;

std::vector<RegSpec> register_map() {
  std::vector<RegSpec> r = {
      {REG_ID, "ID", REG_RO},
      {REG_BUILD, "BUILD", REG_RO},
      {REG_CTRL, "CTRL", REG_RW_CTRL},
      {REG_STATUS, "STATUS", REG_MONITOR},
      {REG_IRQ_STATUS, "IRQ_STATUS", REG_W1C},
      {REG_IRQ_ENABLE, "IRQ_ENABLE", REG_RW_ENABLE},
      {REG_MODE, "MODE", REG_SHADOW},
      {REG_CD, "CD", REG_SHADOW},
      {REG_FRAME, "FRAME", REG_SHADOW},
      {REG_TRAIN, "TRAIN", REG_SHADOW},
      {REG_IC_SKEW_INT, "IC_SKEW_INT", REG_SHADOW},
      {REG_IC_SKEW_FRAC, "IC_SKEW_FRAC", REG_SHADOW},
      {REG_IC_GAIN, "IC_GAIN", REG_SHADOW},
      {REG_TR_GAIN, "TR_GAIN", REG_SHADOW},
      {REG_EQ, "EQ", REG_SHADOW},
      {REG_EQ_CONS, "EQ_CONS", REG_SHADOW},
      {REG_FR, "FR", REG_SHADOW},
      {REG_CPR, "CPR", REG_SHADOW},
      {REG_LOSS, "LOSS", REG_SHADOW},
      {REG_TONE, "TONE", REG_SHADOW},
      {REG_SETTLE, "SETTLE", REG_SHADOW},
      {REG_TIMEOUT0, "TIMEOUT0", REG_SHADOW},
      {REG_TIMEOUT1, "TIMEOUT1", REG_SHADOW},
      {REG_TIMEOUT2, "TIMEOUT2", REG_SHADOW},
      {REG_TIMEOUT3, "TIMEOUT3", REG_SHADOW},
      {REG_FFT_SCALE0, "FFT_SCALE0", REG_SHADOW},
      {REG_FFT_SCALE1, "FFT_SCALE1", REG_SHADOW},
      {EQ_ADAPT_ADDR, "EQ_ADAPT", REG_SHADOW},
      {REG_TR_ACQ, "TR_ACQ", REG_SHADOW},
  };
  const uint32_t monitors[] = {REG_MON_CD,        REG_MON_TONE,      REG_MON_SYNTH, REG_MON_FARROW,
                               REG_MON_FO,        REG_MON_SNR,       REG_MON_DGD,   REG_MON_PILOT_ERR,
                               REG_MON_PILOT_CNT, REG_MON_SLIPS,     REG_MON_SAT,   REG_MON_ACQ,
                               MON_SLIPS_X_ADDR,  MON_SLIPS_Y_ADDR};
  for (uint32_t a : monitors) r.push_back({a, "MON", REG_MONITOR});
  return r;
}

std::vector<FieldSpec> shadow_fields(int syms) {
  const int64_t cd_max = syms == 32 ? 12000 : 5000;
  std::vector<FieldSpec> f = {
      {"FORMAT", REG_MODE, F_FORMAT_LSB, F_FORMAT_W, F_FORMAT_RST, F_FORMAT_MIN, F_FORMAT_MAX, false},
      {"TRACK_RDE", REG_MODE, F_TRACK_RDE_LSB, 1, 0, 0, 1, false},
      {"CD_PSNM", REG_CD, F_CD_PSNM_LSB, F_CD_PSNM_W, F_CD_PSNM_RST, -cd_max, cd_max, true},
      {"PILOT_K", REG_FRAME, F_PILOT_K_LSB, F_PILOT_K_W, F_PILOT_K_RST, F_PILOT_K_MIN, F_PILOT_K_MAX, false},
      {"SF_WORDS", REG_FRAME, F_SF_WORDS_LSB, F_SF_WORDS_W, F_SF_WORDS_RST, F_SF_WORDS_MIN, F_SF_WORDS_MAX, false},
      {"TRAIN_WORDS", REG_TRAIN, F_TRAIN_WORDS_LSB, F_TRAIN_WORDS_W, F_TRAIN_WORDS_RST, F_TRAIN_WORDS_MIN,
       F_TRAIN_WORDS_MAX, false},
      {"FS_MISS", REG_TRAIN, F_FS_MISS_LSB, F_FS_MISS_W, F_FS_MISS_RST, F_FS_MISS_MIN, F_FS_MISS_MAX, false},
      {"FS_HITS", REG_TRAIN, F_FS_HITS_LSB, F_FS_HITS_W, F_FS_HITS_RST, F_FS_HITS_MIN, F_FS_HITS_MAX, false},
      {"FS_THRESH", REG_TRAIN, F_FS_THRESH_LSB, F_FS_THRESH_W, F_FS_THRESH_RST, F_FS_THRESH_MIN, F_FS_THRESH_MAX,
       false},
      {"DC_SHIFT", REG_IC_GAIN, F_DC_SHIFT_LSB, F_IC_SHIFT_W, F_IC_SHIFT_RST, F_IC_SHIFT_MIN, F_IC_SHIFT_MAX, false},
      {"AGC_SHIFT", REG_IC_GAIN, F_AGC_SHIFT_LSB, F_IC_SHIFT_W, F_IC_SHIFT_RST, F_IC_SHIFT_MIN, F_IC_SHIFT_MAX, false},
      {"GS_SHIFT", REG_IC_GAIN, F_GS_SHIFT_LSB, F_IC_SHIFT_W, F_IC_SHIFT_RST, F_IC_SHIFT_MIN, F_IC_SHIFT_MAX, false},
      {"TR_KP", REG_TR_GAIN, F_TR_KP_LSB, F_TR_SHIFT_W, F_TR_KP_RST, F_TR_SHIFT_MIN, F_TR_KP_MAX, false},
      {"TR_KI", REG_TR_GAIN, F_TR_KI_LSB, F_TR_SHIFT_W, F_TR_KI_RST, F_TR_SHIFT_MIN, F_TR_SHIFT_MAX, false},
      {"SYN_KP", REG_TR_GAIN, F_SYN_KP_LSB, F_TR_SHIFT_W, F_SYN_KP_RST, F_TR_SHIFT_MIN, F_SYN_KP_MAX, false},
      {"SYN_KI", REG_TR_GAIN, F_SYN_KI_LSB, F_TR_SHIFT_W, F_SYN_KI_RST, F_TR_SHIFT_MIN, F_TR_SHIFT_MAX, false},
      {"TR_KP_ACQ", REG_TR_ACQ, F_TR_KP_ACQ_LSB, F_TR_SHIFT_W, F_TR_KP_ACQ_RST, F_TR_ACQ_SHIFT_MIN, F_TR_KP_MAX,
       false},
      {"TR_ACQ_EN", REG_TR_ACQ, F_TR_ACQ_EN_LSB, 1, F_TR_ACQ_EN_RST, 0, 1, false},
      {"SYN_KP_ACQ", REG_TR_ACQ, F_SYN_KP_ACQ_LSB, F_TR_SHIFT_W, F_SYN_KP_ACQ_RST, F_TR_ACQ_SHIFT_MIN, F_SYN_KP_MAX,
       false},
      {"SYN_KI_ACQ", REG_TR_ACQ, F_SYN_KI_ACQ_LSB, F_TR_SHIFT_W, F_SYN_KI_ACQ_RST, F_TR_ACQ_SHIFT_MIN,
       F_TR_SHIFT_MAX, false},
      {"EQ_TAPS", REG_EQ, F_EQ_TAPS_LSB, F_EQ_TAPS_W, F_EQ_TAPS_RST, F_EQ_TAPS_MIN, F_EQ_TAPS_MAX, false},
      {"MU", REG_EQ, F_MU_LSB, F_EQ_SHIFT_W, F_MU_RST, F_EQ_SHIFT_MIN, F_EQ_SHIFT_MAX, false},
      {"NU", REG_EQ, F_NU_LSB, F_EQ_SHIFT_W, uint32_t(syms > 32 ? F_NU_RST_S128 : F_NU_RST_S32), F_EQ_SHIFT_MIN,
       F_EQ_SHIFT_MAX, false},
      {"MU_DD", REG_EQ, F_MU_DD_LSB, F_EQ_SHIFT_W, F_MU_DD_RST, F_EQ_SHIFT_MIN, F_EQ_SHIFT_MAX, false},
      {"CONS_PERIOD", REG_EQ_CONS, F_CONS_PERIOD_LSB, F_CONS_PERIOD_W, F_CONS_PERIOD_RST, F_CONS_PERIOD_MIN,
       F_CONS_PERIOD_MAX, false},
      {"SING_COUNT", REG_EQ_CONS, F_SING_COUNT_LSB, F_SING_COUNT_W, F_SING_COUNT_RST, F_SING_COUNT_MIN,
       F_SING_COUNT_MAX, false},
      {"CMA_CONV", REG_EQ_CONS, F_CMA_CONV_LSB, F_CMA_CONV_W, F_CMA_CONV_RST, F_CMA_CONV_MIN, F_CMA_CONV_MAX,
       false},
      {"FINE_KP", REG_FR, F_FINE_KP_LSB, F_FR_SHIFT_W, F_FINE_KP_RST, F_FINE_KP_MIN, F_FR_SHIFT_MAX, false},
      {"FINE_KI", REG_FR, F_FINE_KI_LSB, F_FR_SHIFT_W, F_FINE_KI_RST, F_FINE_KI_MIN, F_FR_SHIFT_MAX, false},
      {"COARSE_AVG", REG_FR, F_COARSE_AVG_LSB, F_COARSE_AVG_W, F_COARSE_AVG_RST, F_COARSE_AVG_MIN,
       F_COARSE_AVG_MAX, false},
      {"LONG_LAG", REG_FR, F_LONG_LAG_LSB, F_LONG_LAG_W, F_LONG_LAG_RST, F_LONG_LAG_MIN, F_LONG_LAG_MAX, false},
      {"ANGLES", REG_CPR, F_ANGLES_LSB, F_ANGLES_W, F_ANGLES_RST, F_ANGLES_MIN, F_ANGLES_MAX, false},
      {"BPS_WIN", REG_CPR, F_BPS_WIN_LSB, F_BPS_WIN_W, F_BPS_WIN_RST, F_BPS_WIN_MIN, F_BPS_WIN_MAX, false},
      {"SLIP_M", REG_CPR, F_SLIP_M_LSB, F_SLIP_M_W, F_SLIP_M_RST, F_SLIP_M_MIN, F_SLIP_M_MAX, false},
      {"PHERR_BOUND", REG_LOSS, F_PHERR_BOUND_LSB, F_PHERR_BOUND_W, F_PHERR_BOUND_RST, F_PHERR_BOUND_MIN,
       F_PHERR_BOUND_MAX, false},
      {"PHERR_COUNT", REG_LOSS, F_PHERR_COUNT_LSB, F_PHERR_COUNT_W, F_PHERR_COUNT_RST, F_PHERR_COUNT_MIN,
       F_PHERR_COUNT_MAX, false},
      {"TONE_MIN", REG_TONE, F_TONE_MIN_LSB, F_TONE_MIN_W, F_TONE_MIN_RST, F_TONE_MIN_MIN, F_TONE_MIN_MAX, false},
      {"CD_SETTLE", REG_SETTLE, F_CD_SETTLE_LSB, F_SETTLE_W, F_CD_SETTLE_RST, F_SETTLE_MIN, F_SETTLE_MAX, false},
      {"SWITCH_SETTLE", REG_SETTLE, F_SWITCH_SETTLE_LSB, F_SETTLE_W, F_SWITCH_SETTLE_RST, F_SETTLE_MIN,
       F_SETTLE_MAX, false},
      {"FFT_FWD", REG_FFT_SCALE0, F_FFT_FWD_LSB, F_FFT_SCALE_W, F_FFT_FWD_RST, 0, 511, false},
      {"FFT_INV", REG_FFT_SCALE0, F_FFT_INV_LSB, F_FFT_SCALE_W, F_FFT_INV_RST, 0, 511, false},
      {"FFT_ERR", REG_FFT_SCALE1, F_FFT_ERR_LSB, F_FFT_SCALE_W, F_FFT_ERR_RST, 0, 511, false},
      {"FFT_CONS", REG_FFT_SCALE1, F_FFT_CONS_LSB, F_FFT_SCALE_W, F_FFT_CONS_RST, 0, 511, false},
      {"SCAN", REG_CD, CD_SCAN_BIT, 1, 0, 0, 1, false},
      {"SING_THRESH", EQ_ADAPT_ADDR, 0, 8, 32, 1, 255, false},
      {"CENTER_WIN", EQ_ADAPT_ADDR, 8, 6, 4, 1, 16, false},
  };
  const char* lanes[4] = {"XI", "XQ", "YI", "YQ"};
  for (int i = 0; i < 4; i++) {
    f.push_back({std::string("SKEW_INT_") + lanes[i], REG_IC_SKEW_INT, int(F_SKEW_INT_W * i), F_SKEW_INT_W, 0, 0,
                 (1 << F_SKEW_INT_W) - 1, false});
    f.push_back({std::string("SKEW_FRAC_") + lanes[i], REG_IC_SKEW_FRAC, int(F_SKEW_FRAC_W * i), F_SKEW_FRAC_W, 0, 0,
                 (1 << F_SKEW_FRAC_W) - 1, false});
  }
  const std::pair<const char*, std::pair<uint32_t, int>> timeouts[7] = {
      {"TO_CD", {REG_TIMEOUT0, F_TO_CD_LSB}},     {"TO_TIMING", {REG_TIMEOUT0, F_TO_TIMING_LSB}},
      {"TO_CMA", {REG_TIMEOUT1, F_TO_CMA_LSB}},   {"TO_FRAME", {REG_TIMEOUT1, F_TO_FRAME_LSB}},
      {"TO_FREQ", {REG_TIMEOUT2, F_TO_FREQ_LSB}}, {"TO_PHASE", {REG_TIMEOUT2, F_TO_PHASE_LSB}},
      {"TO_SWITCH", {REG_TIMEOUT3, F_TO_SWITCH_LSB}},
  };
  for (auto& t : timeouts)
    f.push_back({t.first, t.second.first, t.second.second, F_TIMEOUT_W, F_TIMEOUT_RST, F_TIMEOUT_MIN, F_TIMEOUT_MAX,
                 false});
  return f;
}

RegFile::RegFile(int syms_per_clk) : syms(syms_per_clk), fields_(shadow_fields(syms_per_clk)), regs_(register_map()) {
  reset();
}

void RegFile::reset() {
  ctrl_enable = 0;
  irq_enable = 0;
  staging.clear();
  for (const RegSpec& r : regs_)
    if (r.kind == REG_SHADOW) staging[r.addr] = 0;
  for (const FieldSpec& f : fields_) {
    uint32_t mask = f.width == 32 ? 0xffffffffu : ((1u << f.width) - 1);
    staging[f.addr] |= (f.reset & mask) << f.lsb;
  }
}

bool RegFile::mapped(uint32_t addr) const {
  for (const RegSpec& r : regs_)
    if (r.addr == addr) return true;
  return false;
}

uint32_t RegFile::field_mask(uint32_t addr) const {
  uint32_t m = 0;
  for (const FieldSpec& f : fields_)
    if (f.addr == addr) m |= ((f.width == 32 ? 0xffffffffu : ((1u << f.width) - 1)) << f.lsb);
  return m;
}

uint32_t RegFile::irq_enable_mask() const { return (1u << NUM_CAUSES) - 1; }

bool RegFile::in_range(uint32_t addr, uint32_t value) const {
  for (const FieldSpec& f : fields_) {
    if (f.addr != addr) continue;
    uint32_t mask = (1u << f.width) - 1;
    int64_t v = (value >> f.lsb) & mask;
    if (f.is_signed && (v >> (f.width - 1))) v -= int64_t(1) << f.width;
    if (f.name == "NU" && v == F_NU_OFF) continue;
    if (v < f.min || v > f.max) return false;
  }
  return true;
}

int64_t RegFile::field(const std::string& name) const {
  for (const FieldSpec& f : fields_) {
    if (f.name != name) continue;
    int64_t v = (read(f.addr) >> f.lsb) & ((1u << f.width) - 1);
    if (f.is_signed && (v >> (f.width - 1))) v -= int64_t(1) << f.width;
    return v;
  }
  return -1;
}

bool RegFile::commit_allowed() const {
  const int64_t nu = field("NU");
  if (field("SYN_KP") < field("TR_KP") - 4) return false;
  if (field("SYN_KI") < 2 * field("SYN_KP") - 2) return false;
  if (field("SYN_KP_ACQ") < field("TR_KP_ACQ") - 4) return false;
  if (field("SYN_KI_ACQ") < 2 * field("SYN_KP_ACQ") - 2) return false;
  if (nu == F_NU_OFF) return true;
  if (nu < field("MU") + 6) return false;
  if (field("TRACK_RDE") == 1) return true;
  return field("MU_DD") >= 8 && nu >= field("MU_DD") + (syms > 32 ? 8 : 7);
}

bool RegFile::known(uint32_t addr) const {
  if (addr == REG_ID || addr == REG_BUILD || addr == REG_CTRL || addr == REG_IRQ_ENABLE) return true;
  return staging.count(addr) != 0;
}

uint32_t RegFile::read(uint32_t addr) const {
  if (addr == REG_ID) return KB_ID_VALUE;
  if (addr == REG_BUILD) {
    const int log2_nfft = syms == 128 ? 9 : syms == 64 ? 8 : syms == 32 ? 7 : 6;
    const uint32_t cd_max = syms == 32 ? 12000 : 5000;
    return (uint32_t(syms) << BUILD_SYMS_LSB) | (uint32_t(log2_nfft) << BUILD_LOG2_NFFT_LSB) |
           (cd_max << BUILD_CD_MAX_LSB);
  }
  if (addr == REG_CTRL) return ctrl_enable << CTRL_ENABLE;
  if (addr == REG_IRQ_ENABLE) return irq_enable;
  auto it = staging.find(addr);
  return it == staging.end() ? 0 : it->second;
}

bool RegFile::write(uint32_t addr, uint32_t data, uint32_t strb) {
  uint32_t bytes = 0;
  for (int b = 0; b < 4; b++)
    if (strb & (1u << b)) bytes |= 0xffu << (8 * b);
  if (addr == REG_IRQ_ENABLE) {
    irq_enable = ((irq_enable & ~bytes) | (data & bytes)) & irq_enable_mask();
    return false;
  }
  if (addr == REG_CTRL) {
    if (bytes & (1u << CTRL_ENABLE)) ctrl_enable = (data >> CTRL_ENABLE) & 1;
    return false;
  }
  auto it = staging.find(addr);
  if (it == staging.end()) return addr != REG_IRQ_STATUS;
  uint32_t mask = field_mask(addr);
  uint32_t merged = ((it->second & ~bytes) | (data & bytes)) & mask;
  if (!in_range(addr, merged)) return true;
  it->second = merged;
  return false;
}

}  // namespace kb
