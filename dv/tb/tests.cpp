#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <complex>
#include <cstdint>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <random>
#include <stdexcept>

#include "Vkb_rx___024root.h"
#include "bench.h"
#include "slips.h"
#include "verilated_syms.h"

namespace kb {

using namespace vh;

typedef std::function<int(int, char**, const Options&)> TestFn;

static std::string hex(uint32_t v) {
  char buf[16];
  std::snprintf(buf, sizeof buf, "0x%08x", v);
  return buf;
}

static std::string reg_text(uint32_t addr) {
  char buf[16];
  std::snprintf(buf, sizeof buf, "0x%03x", addr);
  return buf;
}

// monitor accuracy
static const double kFoAccuracyHz = 10e6;
static const double kSnrAccuracyDb = 1.0;
static const double kDgdAccuracySymbols = 0.125;

// accuracy of the blind scan, half of 256 ps/nm at the small build and 16 at the large
static const double kCdScanAccuracy = KB_SYMS == 32 ? 128 : 8;

// MON_CD after a blind scan, as the monitor table states it for the small build
static const double kMonCdScanAccuracy = 600;

static Setup case_for(const Options& opt) { return load_case(opt.case_file, KB_SYMS, opt.seed); }

static void expect_read(Bench& b, uint32_t addr, uint32_t expected, const char* what) {
  ApbResult r = b.sim.apb(false, addr);
  if (r.slverr) b.sim.error(std::string(what) + ": PSLVERR on read of " + reg_text(addr));
  if (r.wait_states) b.sim.error(std::string(what) + ": wait states on read of " + reg_text(addr));
  if (r.rdata != expected)
    b.sim.error(std::string(what) + ": " + reg_text(addr) + " read " + hex(r.rdata) + ", expected " + hex(expected));
}

static bool irq_within(Bench& b, bool level, int pclk_cycles) {
  for (int i = 0; i < pclk_cycles; i++) {
    if (bool(b.top_irq()) == level) return true;
    b.sim.run_pclk(1);
  }
  return bool(b.top_irq()) == level;
}

static uint32_t wait_cause(Bench& b, int cause, int reads) {
  uint32_t st = 0;
  for (int i = 0; i < reads; i++) {
    st = b.sim.read(REG_IRQ_STATUS);
    if ((st >> cause) & 1) break;
  }
  return st;
}

// register file

static int apb_reset(int argc, char** argv, const Options& opt) {
  Bench b(argc, argv, opt, case_for(opt));
  b.sim.set_adc(false);
  b.sim.core_reset(true);
  b.sim.reg_reset(true);
  b.sim.run_clk(40);

  // access in the first pclk cycle after each reset ends
  b.sim.reg_reset(false);
  expect_read(b, REG_ID, KB_ID_VALUE, "first cycle after presetn");
  b.sim.run_clk(7);
  b.sim.core_reset(false);
  expect_read(b, REG_ID, KB_ID_VALUE, "first cycle after rst_n");
  b.sim.run_clk(64);

  for (const RegSpec& r : register_map()) {
    if (r.kind == REG_MONITOR) continue;
    ApbResult res = b.sim.apb(false, r.addr);
    if (res.slverr) b.sim.error("PSLVERR on read of " + r.name);
    if (res.wait_states) b.sim.error("wait states on read of " + r.name);
    uint32_t expected = r.kind == REG_W1C ? 0 : b.regs.read(r.addr);
    if (res.rdata != expected)
      b.sim.error(r.name + " reset value " + hex(res.rdata) + ", expected " + hex(expected));
  }
  uint32_t st = b.sim.read(REG_STATUS);
  if ((st >> STATUS_TRACKING) & 1) b.sim.error("STATUS.TRACKING set out of reset");
  int seq = (st >> STATUS_SEQ_LSB) & ((1 << STATUS_SEQ_W) - 1);
  if (seq != SEQ_IDLE) b.sim.error("sequencer not idle with CTRL.ENABLE low, STATUS " + hex(st));
  if (b.top_irq()) b.sim.error("irq high out of reset");
  if (b.sim.llr_words()) b.sim.error("llr words out of reset with acquisition disabled");

  // register reset alone, with the core running
  b.sim.write(REG_IRQ_ENABLE, 0x3);
  b.sim.write(REG_MODE, 1);
  b.sim.reg_reset(true);
  b.sim.run_pclk(6);
  b.sim.reg_reset(false);
  expect_read(b, REG_MODE, F_FORMAT_RST, "first cycle after presetn, MODE");
  expect_read(b, REG_IRQ_ENABLE, 0, "IRQ_ENABLE after presetn");
  expect_read(b, REG_IRQ_STATUS, 0, "IRQ_STATUS after presetn");
  return b.sim.finish(opt.test);
}

static int apb_rw(int argc, char** argv, const Options& opt) {
  Bench b(argc, argv, opt, case_for(opt));
  b.sim.set_adc(false);
  b.power_on();
  std::mt19937_64 rng(opt.seed);
  const std::vector<FieldSpec>& fields = b.regs.fields();

  auto random_word = [&](uint32_t addr) {
    uint32_t v = 0;
    for (const FieldSpec& f : fields) {
      if (f.addr != addr) continue;
      std::uniform_int_distribution<int64_t> d(f.min, f.max);
      v |= (uint32_t(d(rng)) & ((1u << f.width) - 1)) << f.lsb;
    }
    return v;
  };
  auto check = [&](uint32_t addr, const char* what) {
    ApbResult r = b.sim.apb(false, addr);
    if (r.slverr || r.rdata != b.regs.read(addr))
      b.sim.error(std::string(what) + ": " + reg_text(addr) + " read " + hex(r.rdata) + ", model " +
                  hex(b.regs.read(addr)));
  };
  auto write = [&](uint32_t addr, uint32_t data, uint32_t strb, const char* what) {
    bool expect = b.regs.write(addr, data, strb);
    ApbResult r = b.sim.apb(true, addr, data, strb, uint32_t(rng() & 7));
    if (r.slverr != expect)
      b.sim.error(std::string(what) + ": write " + hex(data) + " strb " + std::to_string(strb) + " to " +
                  reg_text(addr) + (expect ? " expected PSLVERR" : " gave PSLVERR"));
    if (r.wait_states) b.sim.error(std::string(what) + ": wait states on write");
  };

  std::vector<uint32_t> shadow;
  for (const RegSpec& r : register_map())
    if (r.kind == REG_SHADOW) shadow.push_back(r.addr);

  // in-range values, reserved bits set
  for (int pass = 0; pass < 12; pass++)
    for (uint32_t addr : shadow) {
      uint32_t v = random_word(addr) | (~b.regs.field_mask(addr) & uint32_t(rng()));
      write(addr, v, 0xf, "random in-range write");
      check(addr, "read back");
    }

  // every field at its limits and one step outside
  for (const FieldSpec& f : fields) {
    uint32_t full = (1u << f.width) - 1;
    int64_t lo_full = f.is_signed ? -(int64_t(1) << (f.width - 1)) : 0;
    int64_t hi_full = f.is_signed ? (int64_t(1) << (f.width - 1)) - 1 : full;
    std::vector<int64_t> values = {f.min, f.max};
    if (f.name == "NU") values.push_back(F_NU_OFF);
    if (f.min > lo_full) values.push_back(f.min - 1);
    if (f.max < hi_full) values.push_back(f.max + 1);
    if (f.max < hi_full) values.push_back(hi_full);
    for (int64_t v : values) {
      uint32_t base = b.regs.read(f.addr) & ~(full << f.lsb);
      write(f.addr, base | ((uint32_t(v) & full) << f.lsb), 0xf, ("limit of " + f.name).c_str());
      check(f.addr, ("after limit write of " + f.name).c_str());
    }
  }

  // byte strobes
  for (int pass = 0; pass < 4; pass++)
    for (uint32_t addr : shadow)
      for (uint32_t strb = 0; strb < 16; strb++) {
        write(addr, random_word(addr), strb, "strobed write");
        check(addr, "read back after strobed write");
      }

  // read-only and unmapped addresses
  for (const RegSpec& reg : register_map()) {
    if (reg.kind != REG_RO && reg.kind != REG_MONITOR) continue;
    uint32_t before = b.sim.read(reg.addr);
    ApbResult r = b.sim.apb(true, reg.addr, ~before, uint32_t(rng() & 15));
    if (!r.slverr) b.sim.error("no PSLVERR on write to read-only " + reg_text(reg.addr));
    if (reg.kind == REG_RO && b.sim.read(reg.addr) != before)
      b.sim.error("write changed read-only " + reg_text(reg.addr));
  }
  const uint32_t unmapped[] = {0x018, 0x0fc, 0x13c, 0x160, 0x1fc, 0x3fc, 0xffc, 0x001, 0x102, 0x107, 0x20d};
  for (uint32_t addr : unmapped) {
    ApbResult w = b.sim.apb(true, addr, 0xffffffff);
    ApbResult r = b.sim.apb(false, addr);
    if (!w.slverr || !r.slverr) b.sim.error("no PSLVERR on access to unmapped " + reg_text(addr));
    if (r.rdata != 0) b.sim.error("unmapped " + reg_text(addr) + " reads " + hex(r.rdata));
  }
  for (uint32_t addr : {0x101u, 0x122u, 0x153u}) {
    uint32_t before = b.regs.read(addr & ~3u);
    b.sim.apb(true, addr, 0);
    if (b.sim.read(addr & ~3u) != before) b.sim.error("misaligned write to " + reg_text(addr) + " changed a register");
  }
  for (uint32_t addr : shadow) check(addr, "final read back");
  return b.sim.finish(opt.test);
}

static int apb_commit(int argc, char** argv, const Options& opt) {
  Bench b(argc, argv, opt, case_for(opt));
  b.sim.set_adc(false);
  b.power_on();

  b.regs.write(REG_MODE, FMT_QAM16, 0xf);
  b.sim.write(REG_MODE, FMT_QAM16);
  b.regs.write(REG_FRAME, (64u << F_SF_WORDS_LSB) | 64u, 0xf);
  b.sim.write(REG_FRAME, (64u << F_SF_WORDS_LSB) | 64u);

  // back-to-back commits: the second finds the first in flight
  ApbResult first = b.sim.apb(true, REG_CTRL, 1u << CTRL_COMMIT);
  ApbResult second = b.sim.apb(true, REG_CTRL, (1u << CTRL_COMMIT) | (1u << CTRL_ENABLE));
  ApbResult st = b.sim.apb(false, REG_STATUS);
  if (first.slverr) b.sim.error("first commit refused");
  if (!second.slverr) b.sim.error("commit while one is in flight not refused with PSLVERR");
  if (b.sim.read(REG_CTRL) != 0) b.sim.error("refused CTRL write still set ENABLE");
  if (!((st.rdata >> STATUS_COMMIT_BUSY) & 1))
    b.sim.note("STATUS.COMMIT_BUSY already clear two transfers after the commit");

  int reads = 0;
  while ((b.sim.read(REG_STATUS) >> STATUS_COMMIT_BUSY) & 1) {
    if (++reads > 400) {
      b.sim.error("STATUS.COMMIT_BUSY never cleared");
      break;
    }
  }
  b.sim.note("commit round trip took " + std::to_string(reads) + " further STATUS reads");
  uint32_t cause = wait_cause(b, CAUSE_COMMIT, 8);
  if (!((cause >> CAUSE_COMMIT) & 1)) b.sim.error("COMMIT cause not set after the commit completed");
  expect_read(b, REG_CTRL, 0, "CTRL after commit");
  if (!((b.sim.read(REG_STATUS) >> STATUS_CFG_VALID) & 1)) b.sim.error("STATUS.CFG_VALID low after a commit");
  expect_read(b, REG_MODE, FMT_QAM16, "staging after commit");

  // a staging write during a commit is allowed and not part of it
  b.sim.write(REG_IRQ_STATUS, 1u << CAUSE_COMMIT);
  ApbResult c = b.sim.apb(true, REG_CTRL, 1u << CTRL_COMMIT);
  ApbResult w = b.sim.apb(true, REG_MODE, FMT_QAM64);
  if (c.slverr) b.sim.error("commit after completion refused");
  if (w.slverr) b.sim.error("staging write during a commit refused");
  b.regs.write(REG_MODE, FMT_QAM64, 0xf);
  for (int i = 0; i < 400 && ((b.sim.read(REG_STATUS) >> STATUS_COMMIT_BUSY) & 1); i++) {
  }
  expect_read(b, REG_MODE, FMT_QAM64, "staging after a write during commit");
  b.sim.write(REG_IRQ_STATUS, 1u << CAUSE_COMMIT);

  // commit with the core in reset completes once the core is back
  b.sim.core_reset(true);
  b.sim.run_clk(8);
  ApbResult in_reset = b.sim.apb(true, REG_CTRL, 1u << CTRL_COMMIT);
  b.sim.run_clk(16);
  b.sim.core_reset(false);
  expect_read(b, REG_ID, KB_ID_VALUE, "first cycle after rst_n during commit");
  bool cleared = false;
  for (int i = 0; i < 400 && !cleared; i++) cleared = !((b.sim.read(REG_STATUS) >> STATUS_COMMIT_BUSY) & 1);
  if (!cleared) b.sim.error("COMMIT_BUSY stuck after a core reset");
  bool valid = false;
  for (int i = 0; i < 100 && !valid; i++) valid = (b.sim.read(REG_STATUS) >> STATUS_CFG_VALID) & 1;
  if (!valid) b.sim.error("STATUS.CFG_VALID not set again after a core reset");
  if (in_reset.slverr) b.sim.error("commit during a core reset refused");
  uint32_t irq = wait_cause(b, CAUSE_COMMIT, 40);
  if (!((irq >> CAUSE_COMMIT) & 1)) b.sim.error("commit written during a core reset never completed");
  return b.sim.finish(opt.test);
}

static int apb_irq(int argc, char** argv, const Options& opt) {
  Bench b(argc, argv, opt, case_for(opt));
  b.sim.set_adc(false);
  b.power_on();
  const uint32_t all = (1u << NUM_CAUSES) - 1;

  expect_read(b, REG_IRQ_STATUS, 0, "IRQ_STATUS out of reset");
  b.sim.write(REG_IRQ_ENABLE, 0xffffffff);
  expect_read(b, REG_IRQ_ENABLE, all, "IRQ_ENABLE all ones");
  b.sim.run_clk(200);
  if (b.top_irq()) b.sim.error("irq high with no cause");

  // commit cause behind its enable
  b.sim.write(REG_IRQ_ENABLE, 0);
  b.commit();
  uint32_t st = wait_cause(b, CAUSE_COMMIT, 8);
  if (st != (1u << CAUSE_COMMIT)) b.sim.error("IRQ_STATUS " + hex(st) + " after one commit");
  b.sim.run_pclk(4);
  if (b.top_irq()) b.sim.error("irq high with its cause disabled");
  b.sim.write(REG_IRQ_ENABLE, 1u << CAUSE_COMMIT);
  if (!irq_within(b, true, 4)) b.sim.error("irq not raised when the pending cause was enabled");

  // write one to clear, with strobes and zeros that must not clear
  b.sim.write(REG_IRQ_STATUS, 0);
  b.sim.write(REG_IRQ_STATUS, all, 0xe);
  expect_read(b, REG_IRQ_STATUS, 1u << CAUSE_COMMIT, "W1C with zero data or byte 0 not strobed");
  if (!b.top_irq()) b.sim.error("irq dropped without a clear");
  b.sim.write(REG_IRQ_STATUS, 1u << CAUSE_COMMIT);
  expect_read(b, REG_IRQ_STATUS, 0, "after W1C");
  if (!irq_within(b, false, 4)) b.sim.error("irq still high after the cause was cleared");

  // enable off then on again
  b.commit();
  wait_cause(b, CAUSE_COMMIT, 8);
  if (!irq_within(b, true, 4)) b.sim.error("irq not raised by an enabled cause");
  b.sim.write(REG_IRQ_ENABLE, 0);
  if (!irq_within(b, false, 4)) b.sim.error("irq high after its enable was cleared");
  expect_read(b, REG_IRQ_STATUS, 1u << CAUSE_COMMIT, "cause kept while disabled");
  b.sim.write(REG_IRQ_STATUS, all);
  expect_read(b, REG_IRQ_STATUS, 0, "after clearing all");

  // a reset alone creates no event
  b.sim.write(REG_IRQ_ENABLE, all);
  b.sim.core_reset(true);
  b.sim.run_clk(20);
  b.sim.core_reset(false);
  b.sim.run_clk(400);
  uint32_t after = b.sim.read(REG_IRQ_STATUS);
  if (after) b.sim.error("core reset alone set IRQ_STATUS " + hex(after));
  return b.sim.finish(opt.test);
}

// traffic

// MON_ACQ may count the entry one snapshot after STATUS shows tracking (interface chapter, Snapshot)
static bool mon_acq_entered(Bench& b) {
  if (b.sim.read(REG_MON_ACQ) & 0xffff) return true;
  b.sim.run_clk(16);
  return (b.sim.read(REG_MON_ACQ) & 0xffff) != 0;
}

static bool bring_up(Bench& b, const char* phase, int64_t* acq) {
  b.power_on();
  b.sim.write(REG_IRQ_ENABLE, (1u << NUM_CAUSES) - 1);
  if (!b.program()) return false;
  b.enable();
  int64_t taken = 0;
  if (!b.wait_tracking(b.setup.acq_symbols, &taken)) {
    b.sim.error(std::string(phase) + ": no tracking within " + std::to_string(b.setup.acq_symbols) + " symbols");
    return false;
  }
  b.sim.note(std::string(phase) + ": tracking after " + std::to_string(taken) + " symbols");
  if (acq) *acq = taken;

  // pilot counts from here on belong to tracking only
  if (!mon_acq_entered(b)) b.sim.error(std::string(phase) + ": MON_ACQ counts no entry into tracking");
  b.sim.write(REG_CTRL, (1u << CTRL_ENABLE) | (1u << CTRL_MON_CLEAR));

  // status polling runs every 128 clocks behind a snapshot of a few cycles
  if (b.sim.llr_words() && b.dec.first_word_cycle + 400 < b.sim.clk_cycles() - 128)
    b.sim.error(std::string(phase) + ": llr words " + std::to_string(b.sim.clk_cycles() - b.dec.first_word_cycle) +
                " clocks before tracking was seen");
  return true;
}

static bool measure(Bench& b, const char* phase, int frames, bool check_ber) {
  b.dec.clear_stats();
  const int64_t budget = int64_t(frames + 3) * b.setup.frame.sf_symbols();
  if (!b.wait_frames(frames, budget)) {
    b.sim.error(std::string(phase) + ": fewer than " + std::to_string(frames) + " decoded superframes");
    b.check_stream(phase, false);
    return false;
  }
  return b.check_stream(phase, check_ber);
}

static void print_monitors(Bench& b) {
  const std::pair<uint32_t, const char*> mons[] = {
      {REG_MON_CD, "MON_CD"},       {REG_MON_TONE, "MON_TONE"},   {REG_MON_SYNTH, "MON_SYNTH"},
      {REG_MON_FARROW, "MON_FARROW"}, {REG_MON_FO, "MON_FO"},       {REG_MON_SNR, "MON_SNR"},
      {REG_MON_DGD, "MON_DGD"},     {REG_MON_PILOT_ERR, "MON_PILOT_ERR"}, {REG_MON_PILOT_CNT, "MON_PILOT_CNT"},
      {REG_MON_SLIPS, "MON_SLIPS"}, {REG_MON_SAT, "MON_SAT"},     {REG_MON_ACQ, "MON_ACQ"},
  };
  for (auto& m : mons) b.sim.note(std::string(m.second) + " = " + hex(b.sim.read(m.first)));
  b.sim.note("STATUS = " + hex(b.sim.read(REG_STATUS)) + ", IRQ_STATUS = " + hex(b.sim.read(REG_IRQ_STATUS)) +
             ", synth_word = " + std::to_string(b.sim.synth_word()));
}

// what the status and monitors must show in tracking on a given channel
static void check_tracking_status(Bench& b, const char* phase) {
  const ChannelConfig& c = b.setup.channel;
  const std::string p = std::string(phase) + ": ";
  const uint32_t st = b.sim.read(REG_STATUS);
  if (!((st >> STATUS_TRACKING) & 1)) b.sim.error(p + "STATUS.TRACKING low");
  for (int bit : {STATUS_TR_LOCK, STATUS_EA_CONV, STATUS_FS_LOCK, STATUS_FR_LOCK, STATUS_CPR_LOCK})
    if (!((st >> bit) & 1)) b.sim.error(p + "lock flag " + std::to_string(bit) + " low, STATUS " + hex(st));
  const bool inverted = c.invert;
  const bool cd_neg = (st >> STATUS_CD_NEG) & 1;
  if (b.setup.cd_unknown && cd_neg) b.sim.error(p + "STATUS.CD_NEG set after a blind scan");
  if (!b.setup.cd_unknown && cd_neg != (inverted && std::lround(c.cd_psnm) != 0))
    b.sim.error(p + "STATUS.CD_NEG " + std::to_string(cd_neg) + " for an " +
                (inverted ? "inverted" : "upright") + " front end");
  const bool conj_y = inverted || c.invert_y;
  if (((st >> STATUS_FS_CONJ_X) & 1) != inverted || ((st >> STATUS_FS_CONJ_Y) & 1) != conj_y)
    b.sim.error(p + "FS_CONJ flags do not match the front end, STATUS " + hex(st));
  const uint32_t mode = (st >> STATUS_EA_MODE_LSB) & 3;
  const bool rde = b.setup.fields.count("TRACK_RDE") && b.setup.fields.at("TRACK_RDE");
  if (mode != (rde ? uint32_t(EA_MODE_RDE) : uint32_t(EA_MODE_DD)))
    b.sim.error(p + "STATUS.EA_MODE " + std::to_string(mode) + " in tracking");

  const int32_t mon_cd = int32_t(b.sim.read(REG_MON_CD));
  const long cd = std::lround(c.cd_psnm);
  if (!b.setup.cd_unknown && mon_cd != (cd_neg ? -cd : cd)) b.sim.error(p + "MON_CD " + std::to_string(mon_cd));

  // the synthesizer must take out the whole clock offset
  // The proportional path passes the timing jitter into every word, so the mean of up to 256 words
  // taken in tracking is checked against the offset, and MON_SYNTH must be one of the recent words.
  // Words from before tracking are left out, and at least 16 are awaited.
  const double ppm = std::ldexp(1.0, 32) * 1e-6;
  const double expected = -c.sco_ppm / (1 + c.sco_ppm * 1e-6) * ppm;
  while (b.sim.synth_updates() - std::min(b.tracking_update, b.sim.synth_updates()) < 16) b.sim.run_clk(16);
  const int32_t word = b.sim.synth_word();
  const double mean = b.sim.synth_mean(b.tracking_update);
  const int32_t mon_synth = int32_t(b.sim.read(REG_MON_SYNTH));
  b.sim.note(p + "synth_word " + std::to_string(word) + ", mean " + std::to_string(std::lround(mean)) +
             ", expected " + std::to_string(std::lround(expected)));
  if (std::fabs(mean - expected) > ppm) b.sim.error(p + "mean synth_word more than 1 ppm from the clock offset");
  if (!b.sim.synth_recent(mon_synth, 16))
    b.sim.error(p + "MON_SYNTH " + std::to_string(mon_synth) + " is none of the last 16 synthesizer words");

  // pilot errors counted by the demapper against QPSK theory
  const double cnt = b.sim.read(REG_MON_PILOT_CNT);
  const double err = b.sim.read(REG_MON_PILOT_ERR);
  const double bound = theory_ber(FMT_QPSK, c.esn0_db - b.setup.penalty_db);
  b.sim.note(p + "pilot errors " + std::to_string(long(err)) + " of " + std::to_string(long(cnt)));
  if (cnt == 0) b.sim.error(p + "MON_PILOT_CNT is zero in tracking");

  // pilot noise estimate against the channel, and the llr scale it sets
  const uint32_t mon_snr = b.sim.read(REG_MON_SNR) & 0xffff;
  const double est_db = mon_snr ? 10 * std::log10(65536.0 / mon_snr) : 99;
  b.sim.note(p + "MON_SNR " + std::to_string(mon_snr) + ", Es/N0 estimate " + std::to_string(est_db) + " dB");
  if (c.esn0_db <= 20 && (est_db > c.esn0_db + 0.5 || est_db < c.esn0_db - b.setup.penalty_db - 1.0))
    b.sim.error(p + "pilot Es/N0 estimate outside the channel Es/N0 plus 0.5 dB and less " +
                std::to_string(b.setup.penalty_db + 1.0) + " dB");
  if (b.setup.frame.format == FMT_QPSK && b.dec.bits > 0 && mon_snr) {
    // each word is scaled by its own dm_snr, which still falls for some
    // superframes after tracking is entered, and the payload noise is taken
    // as the last estimate
    const double measured = b.dec.signed_llr_sum / b.dec.bits;
    const double expected = b.dec.expected_llr_mean(mon_snr / 65536.0);
    b.sim.note(p + "mean llr toward the sent bit " + std::to_string(measured) + ", model " + std::to_string(expected));
    if (std::fabs(measured - expected) > 0.1 * expected) b.sim.error(p + "llr scale more than 10 % off the model");
  }
  if (err > bound * cnt + 4 * std::sqrt(bound * cnt) + 2) b.sim.error(p + "pilot error ratio above its bound");
}

static int acq_qpsk(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  b.sim.set_watchdog((s.acq_symbols + int64_t(s.frames + 6) * s.frame.sf_symbols()) / KB_SYMS + 20000);
  if (bring_up(b, "cold start", nullptr)) {
    measure(b, "tracking", s.frames, true);
    print_monitors(b);
    check_tracking_status(b, "tracking");
    uint32_t irq = b.sim.read(REG_IRQ_STATUS);
    if (!((irq >> CAUSE_LOCK) & 1)) b.sim.error("LOCK cause not set on reaching tracking");
    if (irq & (1u << CAUSE_UNDERRUN)) b.sim.error("UNDERRUN cause set with the ADC running every clock");
  }
  return b.sim.finish(opt.test);
}

// bring-up ladder and corner runs

static const int kLockFlags[] = {STATUS_TR_LOCK, STATUS_EA_CONV, STATUS_FS_LOCK, STATUS_FR_LOCK, STATUS_CPR_LOCK};

static bool frames_consecutive(Bench& b, const char* phase) {
  for (size_t i = 1; i < b.dec.frames.size(); i++)
    if (b.dec.frames[i].index != b.dec.frames[i - 1].index + 1) {
      b.sim.error(std::string(phase) + ": superframe " + std::to_string(b.dec.frames[i - 1].index + 1) +
                  " not decoded");
      return false;
    }
  return true;
}

static bool within_frames(const FrameResult& f, double ber) {
  const double n = double(f.bits);
  return f.errors <= ber * n + 4 * std::sqrt(ber * n) + 2;
}

// like measure, with STATUS polled so that a lock flag that drops for a
// moment between two superframes is seen
static bool measure_locked(Bench& b, const char* phase, int frames, bool check_ber, bool from_lock = false) {
  if (!from_lock) b.dec.clear_stats();
  const std::string p = std::string(phase) + ": ";
  const int64_t budget = int64_t(frames + 3) * b.setup.frame.sf_symbols();
  const uint64_t start = b.sim.clk_cycles();
  bool held = true;
  while (b.dec.frames.size() < size_t(frames)) {
    if (int64_t(b.sim.clk_cycles() - start) * KB_SYMS > budget) {
      b.sim.error(p + "fewer than " + std::to_string(frames) + " decoded superframes");
      b.check_stream(phase, false);
      return false;
    }
    b.sim.run_clk(128);
    const uint32_t st = b.sim.read(REG_STATUS);
    bool all = (st >> STATUS_TRACKING) & 1;
    for (int bit : kLockFlags) all = all && ((st >> bit) & 1);
    if (!all && held) {
      b.sim.error(p + "tracking or a lock flag dropped, STATUS " + hex(st));
      held = false;
    }
  }
  const uint32_t irq = b.sim.read(REG_IRQ_STATUS);
  if ((irq >> CAUSE_LOSS) & 1) b.sim.error(p + "LOSS cause raised while tracking");
  bool ok = frames_consecutive(b, phase) && held;
  return b.check_stream(phase, check_ber) && ok;
}

static void check_pilot_errors(Bench& b, const char* phase) {
  if (b.setup.channel.esn0_db < 20) return;
  const uint32_t err = b.sim.read(REG_MON_PILOT_ERR);
  if (err) b.sim.error(std::string(phase) + ": " + std::to_string(err) + " pilot bit errors above 20 dB");
}

static int ladder(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  b.sim.set_watchdog((s.acq_symbols + int64_t(s.frames + 6) * s.frame.sf_symbols()) / KB_SYMS + 20000);
  if (!bring_up(b, "cold start", nullptr)) return b.sim.finish(opt.test);

  // every superframe since the first llr word counts
  measure_locked(b, "tracking", s.frames, true, true);
  print_monitors(b);
  check_tracking_status(b, "tracking");
  check_pilot_errors(b, "tracking");
  return b.sim.finish(opt.test);
}

// a ladder run at the case's equalizer span, with the DGD monitor against the channel
static int span_dgd(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  b.sim.set_watchdog((s.acq_symbols + int64_t(s.frames + 6) * s.frame.sf_symbols()) / KB_SYMS + 20000);
  if (!bring_up(b, "cold start", nullptr)) return b.sim.finish(opt.test);
  measure_locked(b, "tracking", s.frames, true, true);
  print_monitors(b);
  check_tracking_status(b, "tracking");
  check_pilot_errors(b, "tracking");
  const double dgd = (b.sim.read(REG_MON_DGD) & 0xffff) / 256.0;
  b.sim.note("MON_DGD " + std::to_string(dgd) + " T, channel " + std::to_string(s.channel.dgd_symbols) + " T");
  if (std::fabs(dgd - s.channel.dgd_symbols) > kDgdAccuracySymbols) b.sim.error("MON_DGD outside its accuracy");
  return b.sim.finish(opt.test);
}

// no loss of lock and no slip left uncorrected while the SOP turns
static int sop_track(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  b.sim.set_watchdog((s.acq_symbols + int64_t(s.frames + 6) * s.frame.sf_symbols()) / KB_SYMS + 20000);
  if (!bring_up(b, "cold start", nullptr)) return b.sim.finish(opt.test);
  b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);
  measure_locked(b, "rotating", s.frames, true);
  for (auto& f : b.dec.frames)
    if (double(f.errors) / f.bits > 0.1)
      b.sim.error("superframe " + std::to_string(f.index) + " has " + std::to_string(f.errors) +
                  " bit errors, an uncorrected slip");
  b.sim.note("IRQ_STATUS " + hex(b.sim.read(REG_IRQ_STATUS)) + " after the rotating run");
  check_tracking_status(b, "rotating");
  return b.sim.finish(opt.test);
}

// adaptation loop delay, measured on the data at the probe of kb_ea

// read-only view of the adaptation probe, looked up by scope so that module inlining does not matter
class EaProbe {
 public:
  explicit EaProbe(Vkb_rx* top) : scope_(top->contextp()->scopeFind("TOP.kb_rx.u_ea.u_probe_ea")) {}
  bool found() const { return scope_ != nullptr; }

  // signed field of a probe signal
  int64_t get(const char* name, int lsb = 0, int width = 64) const {
    const VerilatedVar* var = scope_->varFind(name);
    if (!var) throw std::runtime_error(std::string("no probe signal ") + name);
    const uint8_t* bytes = static_cast<const uint8_t*>(var->datap());
    const int total = int(var->entBits());
    width = std::min(width, total - lsb);
    uint64_t value = 0;
    for (int bit = 0; bit < width; bit++) {
      const int pos = lsb + bit;
      value |= uint64_t((bytes[pos / 8] >> (pos % 8)) & 1) << bit;
    }
    if (width < 64 && ((value >> (width - 1)) & 1)) value |= ~uint64_t(0) << width;
    return int64_t(value);
  }
  uint64_t flag(const char* name) const { return uint64_t(get(name, 0, 64)) & 1; }

 private:
  const VerilatedScope* scope_;
};

struct LoopClock {
  bool eq = false, dd = false, err = false, spec = false, grad = false, apply = false;
  int mode = 0;
  std::vector<int64_t> eq_words, dd_words, err_words;
  int64_t spec0[4] = {0, 0, 0, 0};
  int64_t grad0[2] = {0, 0};
  int64_t w0[2] = {0, 0};
};

static LoopClock sample_loop(const EaProbe& p) {
  LoopClock c;
  c.mode = int(p.get("mode", 0, 2) & 3);
  c.eq = p.flag("eq_valid");
  c.dd = p.flag("dd_valid");
  c.err = p.flag("err_valid");
  c.spec = p.flag("spec_valid");
  c.grad = p.flag("grad_valid");
  c.apply = p.flag("apply_valid");
  for (const char* pol : {"eq_x", "eq_y"})
    for (int i = 0; i < 2 * KB_SYMS; i++) c.eq_words.push_back(p.get(pol, 12 * i, 12));
  for (const char* pol : {"dd_x", "dd_y"})
    for (int i = 0; i < 2 * KB_SYMS; i++) c.dd_words.push_back(p.get(pol, 12 * i, 12));
  for (const char* pol : {"err_x", "err_y"})
    for (int i = 0; i < 2 * KB_SYMS; i++) c.err_words.push_back(p.get(pol, 16 * i, 16));
  c.spec0[0] = p.get("spec_x0", 0, 16);
  c.spec0[1] = p.get("spec_x0", 16, 16);
  c.spec0[2] = p.get("spec_y0", 0, 16);
  c.spec0[3] = p.get("spec_y0", 16, 16);
  c.grad0[0] = p.get("grad0", 0, 24);
  c.grad0[1] = p.get("grad0", 24, 24);
  c.w0[0] = p.get("w0_re", 0, 24);
  c.w0[1] = p.get("w0_im", 0, 24);
  return c;
}

// the lag with the most hits, and its share of the tries
static int best_lag(const std::vector<double>& hits, const std::vector<double>& tries, double* share) {
  int best = -1;
  double top = -1;
  for (size_t lag = 0; lag < hits.size(); lag++) {
    if (tries[lag] == 0) continue;
    const double s = hits[lag] / tries[lag];
    if (s > top) top = s, best = int(lag);
  }
  *share = top;
  return best;
}

// Each stage from the equalizer output to the W register is located by its data: the decision
// return by correlation, the DD error as d - y, the error transform by its DC bin, the gradient
// as an exact product with a Gaussian integer, and the W step as the rounded scaled gradient.
static int dd_loop(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  b.sim.set_watchdog((s.acq_symbols + int64_t(s.frames + 6) * s.frame.sf_symbols()) / KB_SYMS + 20000);
  EaProbe probe(b.sim.top());
  if (!probe.found()) {
    b.sim.error("adaptation probe not bound in kb_rx.u_ea");
    return b.sim.finish(opt.test);
  }
  if (!bring_up(b, "cold start", nullptr)) return b.sim.finish(opt.test);

  const int kClocks = 3000;
  const int kMaxLag = 80;
  std::vector<LoopClock> h;
  h.reserve(kClocks);
  for (int n = 0; n < kClocks; n++) {
    b.sim.run_clk(1);
    h.push_back(sample_loop(probe));
  }
  const int mode = h.back().mode;
  if (mode != EA_MODE_DD) b.sim.error("adaptation not in DD mode, mode " + std::to_string(mode));
  for (auto& c : h)
    if (c.mode != mode) {
      b.sim.error("adaptation mode changed during the measurement");
      break;
    }
  const int words = 4 * KB_SYMS;

  // decision return, correlation of the decisions with earlier equalizer words
  std::vector<double> corr(kMaxLag, 0), tries(kMaxLag, 0);
  for (int t = kMaxLag; t < kClocks; t++) {
    if (!h[t].dd) continue;
    for (int lag = 1; lag < kMaxLag; lag++) {
      const LoopClock& e = h[t - lag];
      if (!e.eq) continue;
      double dot = 0, dd_pow = 0, eq_pow = 0;
      for (int i = 0; i < words; i++) {
        dot += double(h[t].dd_words[i]) * e.eq_words[i];
        dd_pow += double(h[t].dd_words[i]) * h[t].dd_words[i];
        eq_pow += double(e.eq_words[i]) * e.eq_words[i];
      }
      if (dd_pow > 0 && eq_pow > 0) corr[lag] += dot / std::sqrt(dd_pow * eq_pow);
      tries[lag]++;
    }
  }
  double ret_corr = 0;
  const int ret = best_lag(corr, tries, &ret_corr);
  double next_corr = 0;
  for (int lag = 1; lag < kMaxLag; lag++)
    if (lag != ret && tries[lag] > 0) next_corr = std::max(next_corr, corr[lag] / tries[lag]);

  // DD error, e = (d - y) << 2 against the decision word a few clocks earlier
  const int kStageLag = 40;
  std::vector<double> hit(kStageLag, 0), tried(kStageLag, 0);
  for (int t = kMaxLag + kStageLag; t < kClocks && ret > 0; t++) {
    if (!h[t].err) continue;
    for (int lag = 0; lag < 8; lag++) {
      const LoopClock& d = h[t - lag];
      const LoopClock& y = h[t - lag - ret];
      if (!d.dd || !y.eq) continue;
      bool same = true;
      for (int i = 0; i < words && same; i++) {
        const int64_t e = (d.dd_words[i] - y.eq_words[i]) * 4;
        same = e == h[t].err_words[i];
      }
      tried[lag]++;
      if (same) hit[lag]++;
    }
  }
  double err_share = 0;
  const int err_lag = best_lag(hit, tried, &err_share);

  // error transform, the DC bin is the scaled sum of the block
  std::fill(hit.begin(), hit.end(), 0);
  std::fill(tried.begin(), tried.end(), 0);
  const int halvings = 3;
  for (int t = kStageLag; t < kClocks; t++) {
    if (!h[t].spec) continue;
    for (int lag = 1; lag < kStageLag; lag++) {
      const LoopClock& e = h[t - lag];
      if (!e.err) continue;
      bool near = true;
      for (int part = 0; part < 4 && near; part++) {
        int64_t sum = 0;
        for (int i = 0; i < KB_SYMS; i++) sum += e.err_words[(part / 2) * 2 * KB_SYMS + 2 * i + part % 2];
        near = std::llabs(h[t].spec0[part] - (sum >> halvings)) <= 4;
      }
      tried[lag]++;
      if (near) hit[lag]++;
    }
  }
  double etx_share = 0;
  const int etx_lag = best_lag(hit, tried, &etx_share);

  // gradient, G = E conj(X) with X an 8-bit Gaussian integer
  std::fill(hit.begin(), hit.end(), 0);
  std::fill(tried.begin(), tried.end(), 0);
  for (int t = kStageLag; t < kClocks; t++) {
    if (!h[t].grad) continue;
    for (int lag = 0; lag < 8; lag++) {
      const LoopClock& e = h[t - lag];
      if (!e.spec) continue;
      const std::complex<double> ev(double(e.spec0[0]), double(e.spec0[1]));
      if (std::abs(ev) < 8) continue;
      const std::complex<double> x = std::conj(std::complex<double>(double(h[t].grad0[0]), double(h[t].grad0[1])) / ev);
      tried[lag]++;
      if (std::fabs(x.real() - std::round(x.real())) < 1e-6 && std::fabs(x.imag() - std::round(x.imag())) < 1e-6 &&
          std::fabs(x.real()) <= 128 && std::fabs(x.imag()) <= 128)
        hit[lag]++;
    }
  }
  double grad_share = 0;
  const int grad_lag = best_lag(hit, tried, &grad_share);

  // W step, round(G 2^-(MU_DD - 6)) half up, seen on the register a clock or more later
  // The first 2,048 DD blocks run at the entry step, which the window can still overlap, so a step
  // at either shift counts.
  std::fill(hit.begin(), hit.end(), 0);
  std::fill(tried.begin(), tried.end(), 0);
  const int mu_dd = int(probe.get("mu_dd", 0, 5) & 31);
  const int entry_mu = mu_dd >= 10 ? mu_dd - 2 : std::min(mu_dd, 8);
  const int shifts[2] = {mu_dd - 6, entry_mu - 6};
  const bool rate = (probe.get("nu", 0, 5) & 31) != 0;
  for (int t = kStageLag; t + 1 < kClocks && !rate; t++) {
    for (int lag = 1; lag < 8; lag++) {
      const LoopClock& g = h[t - lag];
      if (!g.grad || h[t - 1].apply) continue;
      bool same = false;
      for (int shift : shifts) {
        bool all = true;
        for (int part = 0; part < 2; part++) {
          const int64_t scaled = (g.grad0[part] * 2) >> shift;
          const int64_t step = (scaled >> 1) + (scaled & 1);
          all = all && (h[t].w0[part] - h[t - 1].w0[part] == step);
        }
        same = same || all;
      }
      tried[lag]++;
      if (same) hit[lag]++;
    }
  }
  double w_share = 0;
  const int w_lag = best_lag(hit, tried, &w_share);

  char line[400];
  std::snprintf(line, sizeof line,
                "decision return %d clocks (correlation %.3f, next best %.3f), DD error %d (%.3f of blocks), "
                "error transform %d (%.3f), gradient %d (%.3f), W register %d (%.3f)",
                ret, ret_corr, next_corr, err_lag, err_share, etx_lag, etx_share, grad_lag, grad_share, w_lag, w_share);
  b.sim.note(line);
  const double kShareMin = 0.9;
  if (ret_corr < 0.5 || next_corr > 0.5 * ret_corr) b.sim.error("decision return not found by correlation");
  if (err_share < kShareMin || etx_share < kShareMin || grad_share < kShareMin || w_share < kShareMin)
    b.sim.error("a stage of the adaptation path was not located in its data");
  if (rate) b.sim.error("the W step is only located with NU = 0");

  // the equalizer latency is the unit's own figure, measured by ea_ctl
  const int kEqLatency = KB_SYMS == 32 ? 15 : 19;
  const int kBudget = 46;
  const int unit_share = err_lag + etx_lag + grad_lag + w_lag;
  const int loop = kEqLatency + ret + unit_share;
  std::snprintf(line, sizeof line,
                "equalizer word to W update %d clocks (decision return %d, adaptation %d), DD loop %d clocks "
                "with the equalizer's %d, budget %d",
                ret + unit_share, ret, unit_share, loop, kEqLatency, kBudget);
  b.sim.note(line);
  if (loop > kBudget) b.sim.error("DD loop over its budget");
  return b.sim.finish(opt.test);
}

// adaptation at the largest gains: the equalizer output and the input spectrum level are
// reported through acquisition, then tracking is measured as on the ladder
static int ea_stable(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  b.sim.set_watchdog((s.acq_symbols + int64_t(s.frames + 6) * s.frame.sf_symbols()) / KB_SYMS + 20000);
  EaProbe probe(b.sim.top());
  const VerilatedScope* front = b.sim.top()->contextp()->scopeFind("TOP.kb_rx.u_probe_front");
  const VerilatedVar* cd_x = front ? front->varFind("cd_x") : nullptr;
  if (!probe.found() || !cd_x) {
    b.sim.error("adaptation or front probe not bound in kb_rx");
    return b.sim.finish(opt.test);
  }

  // one clock of the equalizer output and input spectrum, as mean power per word
  auto report = [&](const char* phase) {
    const LoopClock c = sample_loop(probe);
    double out = 0, cost = 0;
    for (int i = 0; i < 2 * KB_SYMS; i++) {
      const double re = c.eq_words[2 * i] / 512.0, im = c.eq_words[2 * i + 1] / 512.0;
      out += (re * re + im * im) / (2 * KB_SYMS);
      cost += std::pow(re * re + im * im - 1, 2) / (2 * KB_SYMS);
    }
    const uint32_t* words = static_cast<const uint32_t*>(cd_x->datap());
    double in = 0;
    for (int k = 0; k < 4 * KB_SYMS; k++) {
      const double re = int16_t(words[k] & 0xffff) / 1024.0, im = int16_t(words[k] >> 16) / 1024.0;
      in += (re * re + im * im) / (4 * KB_SYMS);
    }
    const double w0 = std::hypot(double(c.w0[0]), double(c.w0[1])) / double(1 << 21);
    const double angle = std::atan2(double(c.w0[1]), double(c.w0[0]));
    char line[240];
    std::snprintf(line, sizeof line,
                  "%s: mode %d, output power %.3f, CMA cost %.4f, input bin power %.3f, Wxx(0) %.4f at %.3f rad",
                  phase, c.mode, out, cost, in, w0, angle);
    b.sim.note(line);
  };

  b.power_on();
  b.sim.write(REG_IRQ_ENABLE, (1u << NUM_CAUSES) - 1);
  if (!b.program()) return b.sim.finish(opt.test);
  b.enable();
  const uint64_t start = b.sim.clk_cycles();
  bool tracking = false;
  while (!tracking && int64_t(b.sim.clk_cycles() - start) * KB_SYMS < s.acq_symbols) {
    b.sim.run_clk(512);
    report("acquiring");
    tracking = (b.status() >> STATUS_TRACKING) & 1;
  }
  if (!tracking) {
    b.sim.error("cold start: no tracking within " + std::to_string(s.acq_symbols) + " symbols");
    return b.sim.finish(opt.test);
  }
  b.sim.write(REG_CTRL, (1u << CTRL_ENABLE) | (1u << CTRL_MON_CLEAR));
  measure_locked(b, "tracking", s.frames, true, true);
  report("tracking");
  print_monitors(b);
  check_tracking_status(b, "tracking");
  return b.sim.finish(opt.test);
}

// resets in mid-traffic

enum ResetKind { RESET_CORE = 1, RESET_REG = 2, RESET_BOTH = 3 };

// holds a write in its access phase and expects pready low on every pclk
// edge, then drops the transfer without completing it
static void probe_apb_refused(Bench& b, const std::string& phase) {
  Vkb_rx* top = b.sim.top();
  top->psel = 1;
  top->penable = 0;
  top->pwrite = 1;
  top->paddr = REG_MODE;
  top->pwdata = FMT_QAM64;
  top->pstrb = 0xf;
  top->eval();
  bool accepted = false;
  for (int i = 0; i < 6; i++) {
    b.sim.run_pclk(1);
    if (i == 0) {
      top->penable = 1;
      top->eval();
    } else if (top->pready) {
      accepted = true;
    }
  }
  top->psel = 0;
  top->penable = 0;
  top->pwrite = 0;
  top->eval();
  if (accepted) b.sim.error(phase + ": pready high while presetn is low");
}

// core reset held with gaps in the adc stream, which must raise no underrun
static void hold_core_reset(Bench& b) {
  for (int i = 0; i < 4; i++) {
    b.sim.run_clk(3);
    b.sim.drop_adc_words(2);
    b.sim.run_clk(2);
  }
}

static void assert_resets(Bench& b, int kind, const std::string& phase) {
  b.sim.run_clk(37);
  b.sim.step();
  const uint64_t llr_before = b.sim.llr_words();
  if (kind & RESET_CORE) b.sim.core_reset(true);
  if (kind & RESET_REG) b.sim.reg_reset(true);
  b.sim.run_pclk(1);
  if (kind & RESET_REG) probe_apb_refused(b, phase);
  if (kind & RESET_CORE) {
    hold_core_reset(b);
    if (b.sim.llr_words() != llr_before) b.sim.error(phase + ": llr words during the core reset");
  }
  b.sim.run_pclk(2);

  // access in the first pclk cycle after each release
  if (kind & RESET_REG) {
    b.sim.reg_reset(false);
    expect_read(b, REG_ID, KB_ID_VALUE, (phase + ", first cycle after presetn").c_str());
    const uint32_t enable = kind == RESET_BOTH ? 0 : b.regs.ctrl_enable;
    b.regs.reset();
    b.regs.ctrl_enable = enable;
    expect_read(b, REG_MODE, b.regs.read(REG_MODE), (phase + ", MODE after presetn").c_str());
  }
  if (kind & RESET_CORE) {
    b.sim.run_clk(5);
    b.sim.core_reset(false);
    expect_read(b, REG_ID, KB_ID_VALUE, (phase + ", first cycle after rst_n").c_str());
  }
}

static int reset_traffic(int argc, char** argv, const Options& opt, int kind, bool in_tracking) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  b.sim.set_watchdog(3 * (s.acq_symbols + int64_t(2 * s.frames + 8) * s.frame.sf_symbols()) / KB_SYMS + 20000);
  const std::string name = std::string(kind == RESET_CORE ? "core" : kind == RESET_REG ? "register" : "both") +
                           " reset in " + (in_tracking ? "tracking" : "acquisition");
  const uint32_t all = (1u << NUM_CAUSES) - 1;

  if (in_tracking) {
    if (!bring_up(b, "cold start", nullptr)) return b.sim.finish(opt.test);
    if (!measure(b, "before reset", s.frames, true)) return b.sim.finish(opt.test);
  } else {
    b.power_on();
    b.sim.write(REG_IRQ_ENABLE, all);
    b.program();
    b.enable();
    int seq = SEQ_IDLE;
    for (int i = 0; i < 200 && (seq < SEQ_TIMING || seq == SEQ_TRACK); i++) {
      b.sim.run_clk(64);
      seq = (b.status() >> STATUS_SEQ_LSB) & ((1 << STATUS_SEQ_W) - 1);
    }
    if (seq < SEQ_CD_POS || seq == SEQ_TRACK) b.sim.note("sequencer " + b.seq_name(seq) + " at the reset");
  }
  b.sim.write(REG_IRQ_STATUS, all);
  b.dec.clear_stats();
  const uint32_t cd_before = b.sim.read(REG_MON_CD);

  assert_resets(b, kind, name);
  b.sim.run_clk(200);
  uint32_t irq = b.sim.read(REG_IRQ_STATUS);
  const uint32_t quiet = in_tracking ? all : (1u << CAUSE_UNDERRUN) | (1u << CAUSE_LOSS);
  if (irq & quiet) b.sim.error(name + ": IRQ_STATUS " + hex(irq) + " after the reset");

  if (kind == RESET_REG) {
    // the core keeps its active set and its sequencer
    if (in_tracking && b.sim.read(REG_MON_CD) != cd_before) b.sim.error(name + ": MON_CD changed by the register reset");
    expect_read(b, REG_CTRL, 1u << CTRL_ENABLE, (name + ", CTRL.ENABLE kept").c_str());
    if (in_tracking) {
      if (!b.wait_frames(s.frames, int64_t(s.frames + 3) * s.frame.sf_symbols()))
        b.sim.error(name + ": llr output stopped");
      b.check_stream(name.c_str(), true);
      frames_consecutive(b, name.c_str());
      if (!((b.sim.read(REG_STATUS) >> STATUS_TRACKING) & 1)) b.sim.error(name + ": tracking lost");
      return b.sim.finish(opt.test);
    }
  } else if (kind == RESET_CORE) {
    for (const RegSpec& r : register_map())
      if (r.kind == REG_SHADOW) expect_read(b, r.addr, b.regs.read(r.addr), (name + ", staging kept").c_str());
    expect_read(b, REG_CTRL, 1u << CTRL_ENABLE, (name + ", CTRL.ENABLE kept").c_str());
  } else {
    expect_read(b, REG_CTRL, 0, (name + ", CTRL.ENABLE cleared").c_str());
    bool valid = false;
    for (int i = 0; i < 400 && !valid; i++) valid = (b.sim.read(REG_STATUS) >> STATUS_CFG_VALID) & 1;
    if (!valid) b.sim.error(name + ": CFG_VALID not set after the resets");
    b.sim.write(REG_IRQ_ENABLE, all);
    b.program();
    b.enable();
  }

  // acquisition resumes or starts again without help
  b.dec.forget_alignment();
  b.last_seq = -1;
  int64_t taken = 0;
  if (!b.wait_tracking(s.acq_symbols, &taken)) {
    b.sim.error(name + ": no tracking within " + std::to_string(s.acq_symbols) + " symbols after the reset");
    return b.sim.finish(opt.test);
  }
  b.sim.note(name + ": tracking after " + std::to_string(taken) + " symbols");
  b.sim.write(REG_CTRL, (1u << CTRL_ENABLE) | (1u << CTRL_MON_CLEAR));
  measure_locked(b, (name + ", after").c_str(), s.frames, true);
  check_tracking_status(b, (name + ", after").c_str());
  return b.sim.finish(opt.test);
}

static int reset_ports(int argc, char** argv, const Options& opt) {
  Bench b(argc, argv, opt, case_for(opt));
  Vkb_rx* top = b.sim.top();
  b.power_on();
  b.program();
  b.enable();
  b.sim.run_clk(300);

  // a write whose access phase spans presetn and its release
  b.sim.reg_reset(true);
  b.sim.run_pclk(1);
  top->psel = 1;
  top->penable = 0;
  top->pwrite = 1;
  top->paddr = REG_MODE;
  top->pwdata = FMT_QAM64;
  top->pstrb = 0xf;
  top->eval();
  b.sim.run_pclk(1);
  top->penable = 1;
  top->eval();
  for (int i = 0; i < 4; i++) {
    b.sim.run_pclk(1);
    if (top->pready) b.sim.error("pready high while presetn is low");
  }
  b.sim.reg_reset(false);
  if (top->pready) b.sim.error("pready high in the first pclk cycle after presetn");
  b.sim.run_pclk(1);
  if (!top->pready) b.sim.error("pready low in the second pclk cycle after presetn");
  if (top->pslverr) b.sim.error("PSLVERR on the write that spans the register reset");
  b.sim.run_pclk(1);
  top->psel = 0;
  top->penable = 0;
  top->pwrite = 0;
  top->eval();
  b.regs.reset();
  b.regs.ctrl_enable = 1;
  b.regs.write(REG_MODE, FMT_QAM64, 0xf);
  expect_read(b, REG_MODE, FMT_QAM64, "write completed on the reset register file");
  expect_read(b, REG_CTRL, 1u << CTRL_ENABLE, "CTRL.ENABLE kept over the register reset");

  // both resets, then presetn released first with the core still down
  b.sim.reg_reset(true);
  b.sim.core_reset(true);
  b.sim.run_pclk(1);
  probe_apb_refused(b, "both resets");
  b.sim.reg_reset(false);
  expect_read(b, REG_ID, KB_ID_VALUE, "first cycle after presetn, core still in reset");
  b.regs.reset();
  expect_read(b, REG_MODE, b.regs.read(REG_MODE), "staging after both resets");

  // the port serves accesses without wait states while the core alone is in reset
  hold_core_reset(b);
  expect_read(b, REG_ID, KB_ID_VALUE, "during the core reset");
  b.sim.core_reset(false);
  expect_read(b, REG_ID, KB_ID_VALUE, "first cycle after rst_n");

  // adc words and gaps during the core reset change nothing
  b.sim.write(REG_IRQ_ENABLE, (1u << NUM_CAUSES) - 1);
  b.program();
  b.enable();
  b.sim.run_clk(400);
  const uint32_t irq = b.sim.read(REG_IRQ_STATUS);
  if ((irq >> CAUSE_UNDERRUN) & 1) b.sim.error("UNDERRUN from adc gaps during the core reset");
  if (b.sim.llr_words()) b.sim.error("llr words without tracking");
  return b.sim.finish(opt.test);
}

// counters after reset, read-only access and the snapshot after a register reset
static int reg_monitors(int argc, char** argv, const Options& opt) {
  Bench b(argc, argv, opt, case_for(opt));
  b.sim.set_adc(false);
  b.power_on();
  b.sim.run_clk(64);
  const uint32_t zero_after_reset[] = {REG_MON_CD,    REG_MON_SYNTH, REG_MON_FO,    REG_MON_PILOT_ERR,
                                       REG_MON_PILOT_CNT, REG_MON_SLIPS, REG_MON_SAT, REG_MON_ACQ,
                                       MON_SLIPS_X_ADDR,  MON_SLIPS_Y_ADDR};
  for (uint32_t addr : zero_after_reset) expect_read(b, addr, 0, "monitor with the core idle after reset");
  for (uint32_t addr : {REG_MON_DGD, REG_MON_SNR, REG_MON_TONE}) {
    const uint32_t v = b.sim.read(addr);
    if (v >> 16) b.sim.error(reg_text(addr) + " has bits above 15 set, " + hex(v));
  }
  for (const RegSpec& r : register_map()) {
    if (r.kind != REG_MONITOR) continue;
    const uint32_t before = b.sim.read(r.addr);
    ApbResult w = b.sim.apb(true, r.addr, ~before);
    if (!w.slverr) b.sim.error("no PSLVERR on a write to monitor " + reg_text(r.addr));
  }

  // a register reset alone clears the copies until the next snapshot
  b.regs.write(REG_CD, 1500, 0xf);
  b.sim.write(REG_CD, 1500);
  b.commit();
  b.sim.run_clk(64);
  expect_read(b, REG_MON_CD, 1500, "MON_CD of the committed set");
  b.sim.reg_reset(true);
  b.sim.run_pclk(2);
  b.sim.reg_reset(false);
  b.regs.reset();
  uint32_t cd = b.sim.read(REG_MON_CD);
  if (cd != 0 && cd != 1500) b.sim.error("MON_CD " + hex(cd) + " after a register reset");
  for (int i = 0; i < 16 && cd != 1500; i++) cd = b.sim.read(REG_MON_CD);
  if (cd != 1500) b.sim.error("no snapshot 16 reads after a register reset, MON_CD " + hex(cd));
  return b.sim.finish(opt.test);
}

// resets alone after one and two commits, during a commit and with an
// event in flight, with the core idle so that MON_CD shows the active CD_PSNM
static int reset_dr5(int argc, char** argv, const Options& opt) {
  Bench b(argc, argv, opt, case_for(opt));
  b.sim.set_adc(false);
  b.power_on();
  const uint32_t all = (1u << NUM_CAUSES) - 1;
  const uint32_t cd_mask = (1u << F_CD_PSNM_W) - 1;
  int32_t active = 0;

  auto commit_cd = [&](int32_t cd) {
    b.regs.write(REG_CD, uint32_t(cd) & cd_mask, 0xf);
    b.sim.write(REG_CD, uint32_t(cd) & cd_mask);
    b.commit();
    active = cd;
  };
  auto mon_cd = [&]() {
    b.sim.run_clk(64);
    return int32_t(b.sim.read(REG_MON_CD));
  };
  auto settle = [&](const std::string& what) {
    bool busy = true;
    for (int i = 0; i < 400 && busy; i++) busy = (b.sim.read(REG_STATUS) >> STATUS_COMMIT_BUSY) & 1;
    if (busy) b.sim.error(what + ": COMMIT_BUSY stuck");
  };

  for (int kind : {RESET_CORE, RESET_REG}) {
    const std::string side = kind == RESET_CORE ? "core reset" : "register reset";
    for (int commits = 1; commits <= 2; commits++) {
      const std::string what = side + " after " + std::to_string(commits) + " commit" + (commits > 1 ? "s" : "");
      for (int c = 0; c < commits; c++) commit_cd(1000 * (c + 1) + 100 * kind);
      b.sim.write(REG_IRQ_STATUS, all);
      b.sim.write(REG_IRQ_ENABLE, all);
      b.regs.irq_enable = all;
      assert_resets(b, kind, what);
      if (kind == RESET_CORE) settle(what);
      b.sim.run_clk(200);
      if (uint32_t irq = b.sim.read(REG_IRQ_STATUS)) b.sim.error(what + ": IRQ_STATUS " + hex(irq));
      int32_t cd = mon_cd();
      if (cd != active) b.sim.error(what + ": MON_CD " + std::to_string(cd) + ", active set " + std::to_string(active));
      for (const RegSpec& r : register_map())
        if (r.kind == REG_SHADOW) expect_read(b, r.addr, b.regs.read(r.addr), (what + ", staging").c_str());
      if (kind == RESET_REG) b.regs.irq_enable = 0;
      b.regs.ctrl_enable = 0;
      expect_read(b, REG_IRQ_ENABLE, b.regs.irq_enable, (what + ", IRQ_ENABLE").c_str());
    }

    // a commit in flight: whole or not at all
    const std::string what = side + " during a commit";
    const int32_t old_cd = active;
    const int32_t new_cd = -3000 - 100 * kind;
    b.regs.write(REG_CD, uint32_t(new_cd) & cd_mask, 0xf);
    b.sim.write(REG_CD, uint32_t(new_cd) & cd_mask);
    b.sim.write(REG_IRQ_STATUS, all);
    b.sim.apb(true, REG_CTRL, 1u << CTRL_COMMIT);
    if (kind & RESET_CORE) b.sim.core_reset(true);
    if (kind & RESET_REG) b.sim.reg_reset(true);
    b.sim.run_pclk(4);
    if (kind & RESET_REG) {
      b.sim.reg_reset(false);
      expect_read(b, REG_ID, KB_ID_VALUE, (what + ", first cycle after presetn").c_str());
      b.regs.reset();
      b.regs.irq_enable = 0;
    } else {
      b.sim.core_reset(false);
      expect_read(b, REG_ID, KB_ID_VALUE, (what + ", first cycle after rst_n").c_str());
    }
    settle(what);
    const int32_t cd = mon_cd();
    if (kind == RESET_CORE && cd != new_cd)
      b.sim.error(what + ": MON_CD " + std::to_string(cd) + ", the commit was not sent again");
    if (kind == RESET_REG && cd != old_cd && cd != new_cd)
      b.sim.error(what + ": MON_CD " + std::to_string(cd) + " is neither the old nor the new set");
    uint32_t irq = b.sim.read(REG_IRQ_STATUS) & ~(1u << CAUSE_COMMIT);
    if (irq) b.sim.error(what + ": IRQ_STATUS " + hex(irq));
    active = cd;

    // an underrun event still crossing when the reset comes
    const std::string pending = side + " with an event pending";
    b.sim.write(REG_IRQ_STATUS, all);
    b.enable();
    b.sim.run_clk(16);
    b.sim.set_adc(true);
    b.sim.run_clk(8);
    b.sim.set_adc(false);
    b.sim.run_clk(1);
    if (kind & RESET_CORE) b.sim.core_reset(true);
    if (kind & RESET_REG) b.sim.reg_reset(true);
    b.sim.run_pclk(3);
    if (kind & RESET_REG) {
      b.sim.reg_reset(false);
      expect_read(b, REG_IRQ_STATUS, 0, (pending + ", IRQ_STATUS in the first cycle").c_str());
      b.regs.reset();
    } else {
      b.sim.core_reset(false);
    }
    b.sim.run_clk(200);
    irq = b.sim.read(REG_IRQ_STATUS) & ~(1u << CAUSE_UNDERRUN);
    if (irq) b.sim.error(pending + ": IRQ_STATUS " + hex(irq));
    b.regs.ctrl_enable = 0;
    b.sim.write(REG_CTRL, 0);
    b.sim.write(REG_IRQ_STATUS, all);
  }
  return b.sim.finish(opt.test);
}

// register rules

static void set_field(RegFile& regs, const std::string& name, int64_t value) {
  for (const FieldSpec& f : regs.fields()) {
    if (f.name != name) continue;
    const uint32_t mask = ((1u << f.width) - 1) << f.lsb;
    regs.staging[f.addr] = (regs.staging[f.addr] & ~mask) | ((uint32_t(value) << f.lsb) & mask);
    return;
  }
  throw std::runtime_error("no field " + name);
}

static int reg_rules(int argc, char** argv, const Options& opt) {
  Bench b(argc, argv, opt, case_for(opt));
  b.sim.set_adc(false);
  b.power_on();
  b.sim.write(REG_IRQ_ENABLE, (1u << NUM_CAUSES) - 1);
  int32_t active = 0;

  struct Rule {
    const char* what;
    std::vector<std::pair<const char*, int>> fields;
  };
  const Rule rules[] = {
      {"SYN_KP one below TR_KP - 4", {{"TR_KP", 10}, {"SYN_KP", 5}, {"SYN_KI", 8}}},
      {"SYN_KP at TR_KP - 4", {{"TR_KP", 10}, {"SYN_KP", 6}, {"SYN_KI", 10}}},
      {"largest TR_KP that both rules allow", {{"TR_KP", 17}, {"SYN_KP", 13}, {"SYN_KI", 24}}},
      {"TR_KP at its maximum, SYN_KP one below TR_KP - 4", {{"TR_KP", 17}, {"SYN_KP", 12}, {"SYN_KI", 22}}},
      {"SYN_KI one below 2*SYN_KP - 2", {{"SYN_KP", 6}, {"SYN_KI", 9}}},
      {"SYN_KI at 2*SYN_KP - 2", {{"SYN_KP", 6}, {"SYN_KI", 10}}},
      {"SYN_KP at its maximum, SYN_KI one below 2*SYN_KP - 2", {{"SYN_KP", 13}, {"SYN_KI", 23}}},
      {"NU one below MU + 6", {{"MU", 12}, {"MU_DD", 10}, {"NU", 17}}},
      {"NU at MU + 6", {{"MU", 12}, {"MU_DD", 10}, {"NU", 18}}},
      {"NU off", {{"MU", 18}, {"NU", 0}}},
      {"NU off, MU_DD at its minimum", {{"MU", 7}, {"MU_DD", 7}, {"NU", 0}}},
      {"NU at its minimum, MU at its minimum", {{"MU", 7}, {"MU_DD", 8}, {"NU", 7}}},
      {"NU at MU + 6 and below the DD rule", {{"MU", 7}, {"MU_DD", 8}, {"NU", 13}}},
      {"NU at MU + 6 below the DD rule, RDE tracking", {{"MU", 7}, {"MU_DD", 8}, {"NU", 13}, {"TRACK_RDE", 1}}},
      {"NU at MU_DD + 6", {{"MU", 7}, {"MU_DD", 8}, {"NU", 14}}},
      {"NU at MU_DD + 7", {{"MU", 7}, {"MU_DD", 8}, {"NU", 15}}},
      {"NU at MU_DD + 8", {{"MU", 7}, {"MU_DD", 8}, {"NU", 16}}},
      {"MU_DD one below 8 with the rate term", {{"MU", 7}, {"MU_DD", 7}, {"NU", 24}}},
      {"MU_DD one below 8 with the rate term, RDE tracking", {{"MU", 7}, {"MU_DD", 7}, {"NU", 13}, {"TRACK_RDE", 1}}},
      {"NU at MU_DD + 7, MU_DD at 17", {{"MU", 7}, {"MU_DD", 17}, {"NU", 24}}},
      {"NU at MU_DD + 6, MU_DD at 18", {{"MU", 7}, {"MU_DD", 18}, {"NU", 24}}},
      {"MU raised past NU - 6", {{"MU", 19}, {"MU_DD", 8}, {"NU", 24}}},
  };

  int marker = 100;
  for (const Rule& rule : rules) {
    const std::string what = rule.what;
    b.regs.reset();
    for (auto& f : rule.fields) set_field(b.regs, f.first, f.second);
    marker += 100;
    set_field(b.regs, "CD_PSNM", marker);
    for (const RegSpec& r : register_map()) {
      if (r.kind != REG_SHADOW) continue;
      if (!b.sim.write(r.addr, b.regs.read(r.addr))) b.sim.error(what + ": PSLVERR on the staging write");
    }
    const bool allowed = b.regs.commit_allowed();
    b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);
    const uint32_t ctrl = (1u << CTRL_COMMIT) | (allowed ? 0 : (1u << CTRL_ENABLE) | (1u << CTRL_RESTART));
    ApbResult r = b.sim.apb(true, REG_CTRL, ctrl);
    if (r.slverr == allowed)
      b.sim.error(what + (allowed ? ": commit refused" : ": commit accepted, PSLVERR expected"));
    if (allowed) {
      bool busy = true;
      for (int i = 0; i < 400 && busy; i++) busy = (b.sim.read(REG_STATUS) >> STATUS_COMMIT_BUSY) & 1;
      active = marker;
    } else {
      if ((b.sim.read(REG_STATUS) >> STATUS_COMMIT_BUSY) & 1) b.sim.error(what + ": COMMIT_BUSY set by a refused commit");
      expect_read(b, REG_CTRL, 0, (what + ", CTRL after a refused commit").c_str());
    }
    b.sim.run_clk(200);
    const int32_t cd = int32_t(b.sim.read(REG_MON_CD));
    if (cd != active) b.sim.error(what + ": MON_CD " + std::to_string(cd) + ", committed " + std::to_string(active));
    const uint32_t irq = b.sim.read(REG_IRQ_STATUS);
    if (bool((irq >> CAUSE_COMMIT) & 1) != allowed) b.sim.error(what + ": COMMIT cause " + hex(irq));
    for (const RegSpec& reg : register_map())
      if (reg.kind == REG_SHADOW) expect_read(b, reg.addr, b.regs.read(reg.addr), (what + ", staging").c_str());
  }
  return b.sim.finish(opt.test);
}

// new fields: reset values, range ends and the scan bit beside CD_PSNM
static int reg_fields(int argc, char** argv, const Options& opt) {
  Bench b(argc, argv, opt, case_for(opt));
  b.sim.set_adc(false);
  b.power_on();
  expect_read(b, EQ_ADAPT_ADDR, b.regs.read(EQ_ADAPT_ADDR), "EQ_ADAPT reset value");
  expect_read(b, REG_CD, b.regs.read(REG_CD), "CD reset value");
  expect_read(b, REG_TR_ACQ, b.regs.read(REG_TR_ACQ), "TR_ACQ reset value");

  struct Probe {
    uint32_t addr;
    uint32_t data;
  };
  const int32_t cd_max = KB_SYMS == 32 ? 12000 : 5000;
  const uint32_t neg_max = uint32_t(-cd_max) & ((1u << F_CD_PSNM_W) - 1);
  const Probe probes[] = {
      {EQ_ADAPT_ADDR, 0x0000},   {EQ_ADAPT_ADDR, 0x0101}, {EQ_ADAPT_ADDR, 0x10ff}, {EQ_ADAPT_ADDR, 0x1101},
      {EQ_ADAPT_ADDR, 0x0001},   {EQ_ADAPT_ADDR, 0x3f80}, {EQ_ADAPT_ADDR, 0xffffc420},
      {REG_CD, 1u << CD_SCAN_BIT}, {REG_CD, (1u << CD_SCAN_BIT) | neg_max}, {REG_CD, 0x7fffffff},
      {REG_CD, 0x80000000u | 0x1ffff},
      {REG_TR_ACQ, 0x00000000}, {REG_TR_ACQ, 0x0d0d0011}, {REG_TR_ACQ, 0x180e0101}, {REG_TR_ACQ, 0x19010101},
      {REG_TR_ACQ, 0x01010012}, {REG_TR_ACQ, 0xffffffff}, {REG_TR_ACQ, 0x04010101},
  };
  for (const Probe& p : probes) {
    const bool refuse = b.regs.write(p.addr, p.data, 0xf);
    ApbResult r = b.sim.apb(true, p.addr, p.data);
    if (r.slverr != refuse)
      b.sim.error("write " + hex(p.data) + " to " + reg_text(p.addr) + (refuse ? " not refused" : " refused"));
    expect_read(b, p.addr, b.regs.read(p.addr), "read back");
  }

  // the scan bit and the new fields travel with a commit
  b.regs.write(REG_CD, 0, 0xf);
  b.sim.write(REG_CD, 0);
  if (!b.commit()) b.sim.error("commit of the new fields refused");
  return b.sim.finish(opt.test);
}

// acquisition target over fixed seeds

static int acq_target(int argc, char** argv, const Options& opt) {
  const int trials = std::max(opt.trials, 16);
  int failures = 0;
  std::vector<int64_t> times;
  for (int t = 0; t < trials; t++) {
    Options o = opt;
    o.seed = opt.seed + 1000 * t;
    Setup s = load_case(opt.case_file, KB_SYMS, o.seed);
    std::mt19937_64 rng(o.seed);
    std::uniform_real_distribution<double> u(-1, 1);
    s.channel.fo_hz = t == 0 ? 2.5e9 : t == 1 ? -2.5e9 : 2.5e9 * u(rng);
    Bench b(argc, argv, o, s);
    b.sim.set_watchdog((s.acq_symbols + int64_t(s.frames + 6) * s.frame.sf_symbols()) / KB_SYMS + 20000);
    int64_t taken = 0;
    bool tracked = false;
    bool ok = false;
    try {
      tracked = bring_up(b, "trial", &taken);
      ok = tracked && measure_locked(b, "trial tracking", s.frames, true);
    } catch (const Watchdog&) {
      ok = false;
    }
    // a check that logs an error without a return value fails the trial too
    ok = ok && !b.sim.failed();
    const std::string reached = tracked ? std::to_string(taken) + " symbols to tracking" : "no tracking";
    std::printf("trial %d seed %llu fo %+.3f GHz: %s, %s\n", t, (unsigned long long)o.seed, s.channel.fo_hz * 1e-9,
                ok ? "acquired" : tracked ? "FAILED after tracking" : "FAILED", reached.c_str());

    // status is polled every 128 clocks, so a step ends at most that much before the clock shown
    std::string steps;
    int previous = -1;
    for (const auto& change : b.seq_changes) {
      if (previous >= 0)
        steps += " " + b.seq_name(previous) + " " + std::to_string(int64_t(change.first - b.enable_cycle)) +
                 (change.second < previous ? " restart," : "");
      previous = change.second;
    }
    std::printf("trial %d step ends in clocks after enable:%s\n", t, steps.empty() ? " none" : steps.c_str());
    failures += !ok;
    times.push_back(tracked ? taken : INT64_MAX);
  }

  // a trial without tracking sorts above every other
  std::sort(times.begin(), times.end());
  auto text = [](int64_t v) { return v == INT64_MAX ? std::string("not acquired") : std::to_string(v); };
  const size_t half = times.size() / 2;
  const int64_t median = times.size() % 2 ? times[half]
                         : times[half] == INT64_MAX ? INT64_MAX
                                                    : (times[half - 1] + times[half]) / 2;
  std::printf("symbols to tracking over %d trials: worst %s, median %s\n", trials, text(times.back()).c_str(),
              text(median).c_str());
  const long untracked = std::count(times.begin(), times.end(), INT64_MAX);
  std::printf("%d of %d trials failed, %ld of them without reaching tracking\n", failures, trials, untracked);
  std::printf("%s %s\n", failures ? "FAIL" : "PASS", opt.test.c_str());
  return failures ? 1 : 0;
}

// fixed-point accuracy: one point of the BER sweep

static std::string plusarg_value(int argc, char** argv, const std::string& name) {
  const std::string key = "+" + name + "=";
  for (int i = 1; i < argc; i++)
    if (std::string(argv[i]).compare(0, key.size(), key) == 0) return argv[i] + key.size();
  return "";
}

// The DD entry step lasts 2,048 blocks, so its superframes are left out of the count, as in the model's sweep.
static const int kAwgnSkip = 16;

static int awgn(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  const std::string esn0 = plusarg_value(argc, argv, "esn0");
  const std::string frames = plusarg_value(argc, argv, "frames");
  const std::string skip_text = plusarg_value(argc, argv, "skip");
  if (!esn0.empty()) s.channel.esn0_db = std::atof(esn0.c_str());
  if (!frames.empty()) s.frames = std::atoi(frames.c_str());
  const int skip = skip_text.empty() ? kAwgnSkip : std::atoi(skip_text.c_str());
  Bench b(argc, argv, opt, s);
  b.sim.set_watchdog((s.acq_symbols + int64_t(skip + s.frames + 6) * s.frame.sf_symbols()) / KB_SYMS + 20000);
  const char* names[] = {"qpsk", "16qam", "64qam"};
  const std::string format = names[s.frame.format];

  // acquisition at the point's own Es/N0
  int64_t taken = 0;
  if (!bring_up(b, "cold start", &taken)) return b.sim.finish(opt.test);
  if (!b.wait_frames(skip, int64_t(skip + 3) * s.frame.sf_symbols())) {
    b.sim.error("fewer than " + std::to_string(skip) + " superframes decoded after tracking");
    return b.sim.finish(opt.test);
  }
  const bool held = measure_locked(b, "tracking", s.frames, false);
  print_monitors(b);
  check_tracking_status(b, "tracking");

  // one line per point for dv/py/awgn_sweep.py, with the count of every superframe
  std::string counts;
  for (const FrameResult& f : b.dec.frames)
    counts += (counts.empty() ? "" : ",") + std::to_string(f.errors) + "/" + std::to_string(f.bits);
  std::printf("awgn_point format %s esn0 %.3f seed %llu track %lld frames %zu bits %lld errors %lld held %d counts %s\n",
              format.c_str(), s.channel.esn0_db, (unsigned long long)opt.seed, (long long)taken, b.dec.frames.size(),
              (long long)b.dec.bits, (long long)b.dec.errors, held ? 1 : 0, counts.c_str());
  return b.sim.finish(opt.test);
}

// monitors against the channel

static int mon_slips(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  b.sim.set_watchdog((s.acq_symbols + int64_t(7 * s.frames + 24) * s.frame.sf_symbols()) / KB_SYMS + 20000);
  if (!bring_up(b, "cold start", nullptr)) return b.sim.finish(opt.test);
  if (!measure_locked(b, "before slips", s.frames, true)) return b.sim.finish(opt.test);
  if (b.sim.read(REG_MON_SLIPS)) b.sim.error("MON_SLIPS counts slips before any was injected");

  // halfway between two pilots in mid-superframe, so the step is never on a known symbol
  const std::vector<uint8_t> tags = superframe_tags(s.frame);
  std::vector<int> pilots;
  for (int i = 0; i < int(tags.size()); i++)
    if (tags[i] == TAG_PILOT) pilots.push_back(i);
  const int before = pilots[pilots.size() / 2];
  const int position = before + s.frame.pilot_k / 2;
  int next = position;
  while (next < int(tags.size()) && tags[next] == TAG_PAYLOAD) next++;
  const int exposed_mid = next - position;

  // the last two steps land a quarter symbol ahead of the peak of a pilot, which then reads
  // about 70 degrees off, at two places in the pilot grid so that the decision windows differ
  struct Step {
    int mask;
    int pilot;
    const char* name;
  };
  const int kMidway = -1;
  const int kNextSample = -2;

  // the first step goes in at the next sample the channel makes, which in seed 1 is inside a pilot
  const Step steps[] = {{1, kNextSample, "X at the next sample"},
                        {1, kMidway, "X"},
                        {2, kMidway, "Y"},
                        {3, kMidway, "X and Y in one sample"},
                        {1, before, "X on a pilot"},
                        {1, before + s.frame.pilot_k, "X on the next pilot"}};
  uint32_t expected[2] = {0, 0};
  for (const Step& step : steps) {
    const std::string what = std::string("slip on ") + step.name;
    const bool on_pilot = step.pilot >= 0;
    const bool next_sample = step.pilot == kNextSample;
    const int at = on_pilot ? step.pilot : position;
    const int exposed = on_pilot || next_sample ? s.frame.pilot_k : exposed_mid;
    b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);
    int64_t index = b.tx.superframe_of(b.ch.adc_symbol()) + (next_sample ? 0 : 2);
    if (next_sample) b.ch.inject_slip(step.mask);
    else
      while (!b.ch.inject_slip_at(index * s.frame.sf_symbols() + at, step.mask, on_pilot ? 1 : 0)) index++;
    expected[0] += step.mask & 1;
    expected[1] += step.mask >> 1;
    const std::string where = next_sample ? std::string("in superframe ") + std::to_string(index) + " or the next"
                                          : "at symbol " + std::to_string(at) + " of superframe " + std::to_string(index);
    b.sim.note(what + " " + where + ", up to " + std::to_string(exposed) + " payload symbols before the correction");
    measure_locked(b, what.c_str(), s.frames + 3, false);

    const uint32_t counts[3] = {b.sim.read(REG_MON_SLIPS), b.sim.read(MON_SLIPS_X_ADDR), b.sim.read(MON_SLIPS_Y_ADDR)};
    const uint32_t wanted[3] = {expected[0] + expected[1], expected[0], expected[1]};
    const char* names[3] = {"MON_SLIPS", "MON_SLIPS_X", "MON_SLIPS_Y"};
    for (int i = 0; i < 3; i++) {
      b.sim.note(what + ": " + names[i] + " " + std::to_string(counts[i]) + ", expected " + std::to_string(wanted[i]));
      if (counts[i] != wanted[i]) b.sim.error(what + ": " + names[i] + " " + std::to_string(counts[i]));
    }
    const uint32_t irq = b.sim.read(REG_IRQ_STATUS);
    if (!((irq >> CAUSE_SLIP) & 1)) b.sim.error(what + ": no SLIP cause");

    // a quarter turn of QPSK flips one bit of each symbol until the correction starts
    const int slipped = (step.mask & 1) + (step.mask >> 1);
    const double bound = theory_ber(b.setup.frame.format, s.channel.esn0_db - s.penalty_db);
    bool seen = false;
    for (const FrameResult& f : b.dec.frames) {
      if (f.index != index && !(next_sample && f.index == index + 1)) {
        if (!within_frames(f, bound))
          b.sim.error(what + ": superframe " + std::to_string(f.index) + " has " + std::to_string(f.errors) +
                      " bit errors");
        continue;
      }
      seen = true;
      b.sim.note(what + ": slipped superframe has " + std::to_string(f.errors) + " bit errors");
      if (f.errors > slipped * exposed + 4 * std::sqrt(bound * f.bits) + 2)
        b.sim.error(what + ": slipped superframe has " + std::to_string(f.errors) + " bit errors, more than " +
                    std::to_string(slipped * exposed) + " symbols before the correction");
    }
    if (!seen) b.sim.error(what + ": superframe " + std::to_string(index) + " with the slip was not decoded");
  }
  return b.sim.finish(opt.test);
}

// slip after the last pilot, found and corrected at the next training
static int slip_last_pilot(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  b.sim.set_watchdog((s.acq_symbols + int64_t(2 * s.frames + 12) * s.frame.sf_symbols()) / KB_SYMS + 20000);
  if (!bring_up(b, "cold start", nullptr)) return b.sim.finish(opt.test);
  if (!measure_locked(b, "before the slip", s.frames, true)) return b.sim.finish(opt.test);
  if (b.sim.read(REG_MON_SLIPS)) b.sim.error("MON_SLIPS counts slips before any was injected");
  b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);

  const std::vector<uint8_t> tags = superframe_tags(s.frame);
  int last_pilot = -1;
  for (int i = 0; i < int(tags.size()); i++)
    if (tags[i] == TAG_PILOT) last_pilot = i;
  const int first = last_pilot + 2;
  const int hit = int(tags.size()) - first;
  int64_t index = b.tx.superframe_of(b.ch.adc_symbol()) + 2;
  while (!b.ch.inject_slip_at(index * s.frame.sf_symbols() + first, 1)) index++;
  b.sim.note("slip on X from symbol " + std::to_string(first) + " of superframe " + std::to_string(index) + ", " +
             std::to_string(hit) + " payload symbols before the next training");

  measure_locked(b, "after the slip", s.frames + 3, false);
  const uint32_t counts[3] = {b.sim.read(REG_MON_SLIPS), b.sim.read(MON_SLIPS_X_ADDR), b.sim.read(MON_SLIPS_Y_ADDR)};
  const uint32_t wanted[3] = {1, 1, 0};
  const char* names[3] = {"MON_SLIPS", "MON_SLIPS_X", "MON_SLIPS_Y"};
  for (int i = 0; i < 3; i++) {
    b.sim.note(std::string(names[i]) + " " + std::to_string(counts[i]) + ", expected " + std::to_string(wanted[i]));
    if (counts[i] != wanted[i]) b.sim.error(std::string(names[i]) + " " + std::to_string(counts[i]));
  }
  if (!((b.sim.read(REG_IRQ_STATUS) >> CAUSE_SLIP) & 1)) b.sim.error("no SLIP cause");

  // a quarter turn of QPSK flips one bit of every symbol it reaches
  const double bound = theory_ber(b.setup.frame.format, s.channel.esn0_db - s.penalty_db);
  bool seen = false;
  for (const FrameResult& f : b.dec.frames) {
    b.sim.note("superframe " + std::to_string(f.index) + ": " + std::to_string(f.errors) + " bit errors");
    if (f.index == index) {
      seen = true;
      if (f.errors > hit + 4 * std::sqrt(bound * f.bits) + 2)
        b.sim.error("superframe " + std::to_string(f.index) + " has " + std::to_string(f.errors) +
                    " bit errors, more than the " + std::to_string(hit) + " symbols after the last pilot");
    } else if (f.index > index && !within_frames(f, bound)) {
      b.sim.error("superframe " + std::to_string(f.index) + " has " + std::to_string(f.errors) +
                  " bit errors after the correction");
    }
  }
  if (!seen) b.sim.error("superframe " + std::to_string(index) + " with the slip was not decoded");
  return b.sim.finish(opt.test);
}

static const char* sweep_unit(const std::string& param) {
  return param == "fo_hz"         ? "Hz"
         : param == "esn0_db"     ? "dB"
         : param == "dgd_symbols" ? "T"
         : param == "sco_ppm"     ? "ppm"
                                  : "ps/nm";
}

// bring_up for a blind scan, logging the last tone of every candidate that MON_CD shows
static bool scan_bring_up(Bench& b, const std::string& phase, double channel_psnm, int32_t* scan_cd) {
  b.power_on();
  b.sim.write(REG_IRQ_ENABLE, (1u << NUM_CAUSES) - 1);
  if (!b.program()) return false;
  b.enable();
  const uint64_t start = b.sim.clk_cycles();

  // the mean leaves out the first 256 clocks of a candidate, which cover cd_ready and the tone average
  struct Candidate {
    int32_t psnm;
    uint64_t first;
    uint32_t last;
    double sum;
    int count;
  };
  std::vector<Candidate> tones;
  bool scanning = false;
  while (int64_t(b.sim.clk_cycles() - start) * KB_SYMS < b.setup.acq_symbols) {
    const uint32_t st = b.sim.read(REG_STATUS);
    const int seq = (st >> STATUS_SEQ_LSB) & ((1 << STATUS_SEQ_W) - 1);
    if (seq == SEQ_CD_POS) {
      scanning = true;
      const int32_t cd = int32_t(b.sim.read(REG_MON_CD));
      const uint32_t tone = b.sim.read(REG_MON_TONE) & 0xffff;
      if (tones.empty() || tones.back().psnm != cd) tones.push_back({cd, b.sim.clk_cycles(), 0, 0, 0});
      Candidate& c = tones.back();
      c.last = tone;
      if (b.sim.clk_cycles() - c.first >= 256) {
        c.sum += tone;
        c.count++;
      }
    } else if (scanning) {
      break;
    }
  }
  std::string text = phase + ": last and mean tone of each scan candidate:";
  const size_t fine = tones.size() > 17 ? tones.size() - 17 : 0;
  size_t best = 0;
  size_t best_mean = fine;
  auto mean = [](const Candidate& c) { return c.count ? c.sum / c.count : 0.0; };
  for (size_t i = 0; i < tones.size(); i++) {
    text += " " + std::to_string(tones[i].psnm) + "=" + std::to_string(tones[i].last) + "/" +
            std::to_string(long(mean(tones[i])));
    if (tones[i].last > tones[best].last) best = i;
    if (i >= fine && mean(tones[i]) > mean(tones[best_mean])) best_mean = i;
  }
  b.sim.note(text);
  if (!tones.empty())
    b.sim.note(phase + ": largest last tone at " + std::to_string(tones[best].psnm) +
               " ps/nm, largest mean tone of the fine pass at " + std::to_string(tones[best_mean].psnm) +
               " ps/nm, channel " + std::to_string(long(channel_psnm)));

  const int64_t spent = int64_t(b.sim.clk_cycles() - start) * KB_SYMS;
  int64_t taken = 0;
  if (!b.wait_tracking(b.setup.acq_symbols - spent, &taken)) {
    b.sim.error(phase + ": no tracking within " + std::to_string(b.setup.acq_symbols) + " symbols");
    return false;
  }
  b.sim.note(phase + ": tracking after " + std::to_string(spent + taken) + " symbols");
  if (!mon_acq_entered(b)) b.sim.error(phase + ": MON_ACQ counts no entry into tracking");

  // a later loss of lock starts a new scan, and MON_CD then follows its candidates
  *scan_cd = int32_t(b.sim.read(REG_MON_CD));
  return true;
}

// the old count can still be read for a few snapshots after the clear
static void check_pilot_clear(Bench& b, const std::string& phase) {
  const uint32_t before = b.sim.read(REG_MON_PILOT_CNT);
  if (before == 0) {
    b.sim.error(phase + "MON_PILOT_CNT zero before MON_CLEAR, so the clear cannot be seen");
    return;
  }
  const uint64_t start = b.sim.clk_cycles();
  b.sim.write(REG_CTRL, (1u << CTRL_ENABLE) | (1u << CTRL_MON_CLEAR));
  uint32_t cnt = before;
  for (int i = 0; i < 16 && cnt >= before; i++) cnt = b.sim.read(REG_MON_PILOT_CNT);
  const uint32_t err = b.sim.read(REG_MON_PILOT_ERR);
  const uint32_t acq = b.sim.read(REG_MON_ACQ);

  // no clock word holds more than ceil(S/K) pilots on each polarization
  const int pilots = (KB_SYMS + b.setup.frame.pilot_k - 1) / b.setup.frame.pilot_k;
  const double most = 4.0 * pilots * double(b.sim.clk_cycles() - start);
  b.sim.note(phase + "MON_PILOT_CNT " + std::to_string(before) + " before MON_CLEAR, " + std::to_string(cnt) +
             " after, MON_PILOT_ERR " + std::to_string(err) + ", at most " + std::to_string(long(most)) +
             " pilot bits since the write, MON_ACQ " + hex(acq));
  if (cnt >= before || cnt > most) b.sim.error(phase + "MON_CLEAR did not clear MON_PILOT_CNT");
  if (err > most) b.sim.error(phase + "MON_CLEAR did not clear MON_PILOT_ERR");
  if (acq) b.sim.error(phase + "MON_ACQ " + hex(acq) + " after MON_CLEAR in held tracking");
}

// after the clear both counters must count again, the bits at the pilot rate of the
// framing and the errors at the payload error ratio of the same superframes
static bool check_pilot_recount(Bench& b, const std::string& phase, std::string* figures) {
  const FrameConfig& f = b.setup.frame;
  b.dec.clear_stats();
  const uint64_t start = b.sim.clk_cycles();
  const double cnt_start = b.sim.read(REG_MON_PILOT_CNT);
  const double err_start = b.sim.read(REG_MON_PILOT_ERR);
  b.sim.run_clk(uint64_t(b.setup.frames) * f.sf_words);
  const double cnt = b.sim.read(REG_MON_PILOT_CNT) - cnt_start;
  const double err = b.sim.read(REG_MON_PILOT_ERR) - err_start;
  const double framed = double(b.sim.clk_cycles() - start) / f.sf_words * 4.0 * f.pilots();

  // one superframe of pilots covers where the reads fall in the pilot grid and the snapshot age
  const double slack = 4.0 * f.pilots();
  const double truth = b.dec.ber();
  const double sigma = std::sqrt(truth * (1 - truth) * (1 / std::max(cnt, 1.0) + 1.0 / std::max<int64_t>(b.dec.bits, 1)));
  char text[200];
  std::snprintf(text, sizeof text, "after the clear %.0f pilot bits (framing %.0f), %.0f errors, ratio %.3e, payload %.3e",
                cnt, framed, err, err / std::max(cnt, 1.0), truth);
  b.sim.note(phase + text);
  *figures += std::string(", ") + text;
  bool ok = true;
  if (std::fabs(cnt - framed) > slack) {
    b.sim.error(phase + "MON_PILOT_CNT after MON_CLEAR does not count the pilot bits of the framing");
    ok = false;
  }
  if (b.dec.bits == 0 || cnt == 0 || std::fabs(err / cnt - truth) > 4 * sigma + 2 / cnt) {
    b.sim.error(phase + "pilot error ratio after MON_CLEAR outside the binomial bound of the payload ratio");
    ok = false;
  }
  return ok;
}

// bring_up that also checks that MON_CD shows the value of each dispersion trial
static bool trial_bring_up(Bench& b, const std::string& phase) {
  b.power_on();
  b.sim.write(REG_IRQ_ENABLE, (1u << NUM_CAUSES) - 1);
  if (!b.program()) return false;
  b.enable();
  const long programmed = std::lround(b.setup.channel.cd_psnm);
  const uint64_t start = b.sim.clk_cycles();
  int previous = -1;
  int checked = 0;
  int wrong = 0;
  bool tracking = false;
  while (!tracking && int64_t(b.sim.clk_cycles() - start) * KB_SYMS < b.setup.acq_symbols) {
    b.sim.run_clk(64);
    const uint32_t first = b.status();
    const int32_t cd = int32_t(b.sim.read(REG_MON_CD));
    const uint32_t second = b.sim.read(REG_STATUS);
    const int seq = (first >> STATUS_SEQ_LSB) & ((1 << STATUS_SEQ_W) - 1);
    const bool same = seq == int((second >> STATUS_SEQ_LSB) & ((1 << STATUS_SEQ_W) - 1));
    tracking = (first >> STATUS_TRACKING) & 1;

    // a snapshot may be taken in the clock of the state change, so the first poll of a trial is not judged
    if (same && seq == previous && (seq == SEQ_CD_POS || seq == SEQ_CD_NEG)) {
      const long trial = seq == SEQ_CD_POS ? programmed : -programmed;
      checked++;
      if (cd != trial && wrong++ < 4)
        b.sim.error(phase + ": MON_CD " + std::to_string(cd) + " in " + b.seq_name(seq) + ", trial " +
                    std::to_string(trial));
    }
    previous = seq;
  }
  b.sim.note(phase + ": MON_CD checked on " + std::to_string(checked) + " polls of the dispersion trials, " +
             std::to_string(wrong) + " wrong");
  if (!checked) b.sim.error(phase + ": no poll fell inside a dispersion trial, so MON_CD was not checked there");
  if (!tracking) {
    b.sim.error(phase + ": no tracking within " + std::to_string(b.setup.acq_symbols) + " symbols");
    return false;
  }
  b.sim.note(phase + ": tracking after " + std::to_string(int64_t(b.sim.clk_cycles() - start) * KB_SYMS) +
             " symbols");
  if (!mon_acq_entered(b)) b.sim.error(phase + ": MON_ACQ counts no entry into tracking");
  return true;
}

// tracking, every lock, no LOSS cause and no restart since the clear after bring-up
static bool tracking_held(Bench& b) {
  const uint32_t st = b.sim.read(REG_STATUS);
  bool held = (st >> STATUS_TRACKING) & 1;
  for (int bit : kLockFlags) held = held && ((st >> bit) & 1);
  const uint32_t irq = b.sim.read(REG_IRQ_STATUS);
  const uint32_t restarts = b.sim.read(REG_MON_ACQ) >> MON_ACQ_RESTART_LSB;
  b.sim.note("at the monitor read STATUS " + hex(st) + ", IRQ_STATUS " + hex(irq) + ", " + std::to_string(restarts) +
             " restarts since tracking was reached");
  return held && !((irq >> CAUSE_LOSS) & 1) && restarts == 0;
}

// the monitor of the test against the channel, with its figures for the summary
static bool judge_monitor(Bench& b, const std::string& test, const std::string& p, int32_t scan_cd,
                          std::string* figures) {
  const ChannelConfig& c = b.setup.channel;
  char text[200];
  bool ok = true;
  if (test == "mon_fo") {
    // the frame synchronizer conjugates an inverted stream ahead of frequency recovery,
    // so the signal there turns with the carrier offset of the transmitter either way
    const double khz = double(int32_t(b.sim.read(REG_MON_FO)));
    const double expected = c.fo_hz * 1e-3;
    std::snprintf(text, sizeof text, "MON_FO %.0f kHz, channel %.0f kHz, error %.0f kHz, limit %.0f kHz", khz,
                  expected, khz - expected, kFoAccuracyHz * 1e-3);
    ok = std::fabs(khz - expected) <= kFoAccuracyHz * 1e-3;
  } else if (test == "mon_snr") {
    const uint32_t snr = b.sim.read(REG_MON_SNR) & 0xffff;
    const double est = snr ? 10 * std::log10(65536.0 / snr) : 99;
    std::snprintf(text, sizeof text, "MON_SNR %u, Es/N0 %.2f dB, channel %.2f dB, error %+.2f dB, limit %.1f dB", snr,
                  est, c.esn0_db, est - c.esn0_db, kSnrAccuracyDb);
    ok = std::fabs(est - c.esn0_db) <= kSnrAccuracyDb;
  } else if (test == "mon_ber") {
    // the payload of a QPSK link is decided like the pilots, so its error ratio is the true one
    const double err = b.sim.read(REG_MON_PILOT_ERR);
    const double cnt = b.sim.read(REG_MON_PILOT_CNT);
    const double truth = b.dec.ber();
    const double sigma = std::sqrt(truth * (1 - truth) * (1 / std::max(cnt, 1.0) + 1.0 / std::max<int64_t>(b.dec.bits, 1)));
    const double limit = 4 * sigma + 2 / std::max(cnt, 1.0);
    std::snprintf(text, sizeof text, "pilot errors %.0f of %.0f, ratio %.3e, payload %.3e over %lld bits, limit %.2e",
                  err, cnt, err / std::max(cnt, 1.0), truth, (long long)b.dec.bits, limit);
    ok = cnt > 0 && b.dec.bits > 0 && std::fabs(err / cnt - truth) <= limit;
  } else if (test == "mon_dgd") {
    const uint32_t dgd = b.sim.read(REG_MON_DGD) & 0xffff;
    const double expected = c.dgd_symbols * 256;
    std::snprintf(text, sizeof text, "MON_DGD %u (%.3f T), channel %.0f, error %+.0f, limit %.0f", dgd, dgd / 256.0,
                  expected, dgd - expected, kDgdAccuracySymbols * 256);
    ok = std::fabs(dgd - expected) <= kDgdAccuracySymbols * 256;
  } else if (test == "mon_cd") {
    const int32_t cd = int32_t(b.sim.read(REG_MON_CD));
    const bool neg = (b.sim.read(REG_STATUS) >> STATUS_CD_NEG) & 1;
    const long expected = (c.invert ? -1 : 1) * std::lround(c.cd_psnm);
    std::snprintf(text, sizeof text, "MON_CD %d ps/nm, CD_NEG %d, expected %ld ps/nm and CD_NEG %d", cd, neg, expected,
                  int(c.invert));
    ok = cd == expected && neg == c.invert;
  } else if (test == "cd_scan") {
    const int32_t cd = int32_t(b.sim.read(REG_MON_CD));
    const bool neg = (b.sim.read(REG_STATUS) >> STATUS_CD_NEG) & 1;
    const double expected = (c.invert ? -1 : 1) * c.cd_psnm;
    std::snprintf(text, sizeof text, "MON_CD %d ps/nm on entering tracking, %d now%s, channel %.0f, limit %.0f", scan_cd,
                  cd, neg ? ", CD_NEG" : "", expected, kCdScanAccuracy);
    ok = std::fabs(scan_cd - expected) <= kCdScanAccuracy;
    if (cd != scan_cd) b.sim.error(p + "MON_CD changed in tracking");
  } else if (test == "mon_synth") {
    // mean of 64 reads over 4096 clocks, as the word itself carries the timing jitter
    const double ppm = std::ldexp(1.0, 32) * 1e-6;
    const double expected = -c.sco_ppm / (1 + c.sco_ppm * 1e-6) * ppm;
    double synth = 0;
    for (int i = 0; i < 64; i++) {
      b.sim.run_clk(64);
      synth += int32_t(b.sim.read(REG_MON_SYNTH)) / 64.0;
    }
    std::snprintf(text, sizeof text, "MON_SYNTH mean %.0f, word for the clock offset %ld, error %+.2f ppm, limit 1 ppm",
                  synth, std::lround(expected), (synth - expected) / ppm);
    ok = std::fabs(synth - expected) <= ppm;
  } else {
    throw std::runtime_error("no monitor check for " + test);
  }
  b.sim.note(p + text);
  *figures = text;
  if (!ok) b.sim.error(p + "monitor outside its accuracy");
  return ok;
}

// one cold start per value of the case's sweep, each checked by its monitor
static int mon_sweep(int argc, char** argv, const Options& opt) {
  const Setup base = case_for(opt);
  int failures = 0;
  std::vector<std::string> summary;
  for (size_t t = 0; t < base.sweep_values.size(); t++) {
    Setup s = base;
    const double v = base.sweep_values[t];
    if (base.sweep == "fo_hz") s.channel.fo_hz = v;
    else if (base.sweep == "esn0_db") s.channel.esn0_db = v;
    else if (base.sweep == "dgd_symbols") s.channel.dgd_symbols = v;
    else if (base.sweep == "cd_psnm") s.channel.cd_psnm = v;
    else if (base.sweep == "sco_ppm") s.channel.sco_ppm = v;
    else throw std::runtime_error("no sweep of " + base.sweep);
    Options o = opt;
    o.seed = opt.seed + 1000 * t;
    s.channel.seed = o.seed;
    Bench b(argc, argv, o, s);
    const int extra = opt.test == "mon_ber" ? s.frames + 4 : 0;
    b.sim.set_watchdog((s.acq_symbols + int64_t(s.frames + extra + 6) * s.frame.sf_symbols()) / KB_SYMS + 20000);
    char label[96];
    std::snprintf(label, sizeof label, "%s %g %s", base.sweep.c_str(), v, sweep_unit(base.sweep));
    const std::string p = std::string(label) + ": ";
    bool ok = false;
    std::string verdict;
    std::string figures;
    int32_t scan_cd = 0;
    try {
      const bool tracked =
          opt.test == "cd_scan"  ? scan_bring_up(b, label, (s.channel.invert ? -1 : 1) * s.channel.cd_psnm, &scan_cd)
          : opt.test == "mon_cd" ? trial_bring_up(b, label)
                                 : bring_up(b, label, nullptr);
      verdict = "not acquired, last state " + b.seq_name(b.last_seq);
      if (tracked) {
        b.sim.write(REG_CTRL, (1u << CTRL_ENABLE) | (1u << CTRL_MON_CLEAR));
        const bool measured = measure_locked(b, label, s.frames, base.sweep != "esn0_db");
        ok = measured;
        print_monitors(b);

        // a monitor read after a loss of lock is not compared
        if (!tracking_held(b)) {
          verdict = "tracking not held";
          b.sim.error(p + "tracking was not held after it was reached, so the monitor is not judged");
          ok = false;
        } else {
          check_tracking_status(b, label);
          const bool within = judge_monitor(b, opt.test, p, scan_cd, &figures);
          verdict = within ? "within accuracy" : "outside accuracy";
          if (!measured) verdict += ", stream or BER check failed";
          if (opt.test == "mon_ber") {
            check_pilot_clear(b, p);
            if (!check_pilot_recount(b, p, &figures)) verdict += ", recount failed";
          }
        }
      }
    } catch (const Watchdog&) {
      verdict = "watchdog";
      ok = false;
    }
    ok = b.sim.finish(label) == 0 && ok;
    failures += !ok;
    summary.push_back(std::string(label) + ": " + (ok ? "pass" : "FAIL") + ", " + verdict +
                      (figures.empty() ? "" : ", " + figures));
  }
  for (const std::string& line : summary) std::printf("point %s\n", line.c_str());
  std::printf("%s %s\n", failures ? "FAIL" : "PASS", opt.test.c_str());
  return failures ? 1 : 0;
}

// dispersion sign trial and blind-scan accuracy at the end of the dispersion step

// below about this dispersion an inverted front end may keep the programmed sign (known issues)
static const double kInvertSignFloorPsnm = 1000;

struct CdStep {
  bool ended = false;
  bool negative_trial = false;
  int state = -1;
  uint32_t status = 0;
  uint32_t irq = 0;
  int32_t mon_cd = 0;
  uint32_t restarts = 0;
  uint64_t clocks = 0;
};

// cold start and poll STATUS until the sequencer has left the dispersion step
static CdStep run_cd_step(Bench& b, uint64_t budget_clocks) {
  CdStep step;
  b.power_on();
  b.sim.write(REG_IRQ_ENABLE, (1u << NUM_CAUSES) - 1);
  if (!b.program()) return step;
  b.enable();
  const uint64_t start = b.sim.clk_cycles();
  bool entered = false;
  while (b.sim.clk_cycles() - start < budget_clocks) {
    b.sim.run_clk(64);
    const uint32_t st = b.status();
    const int seq = (st >> STATUS_SEQ_LSB) & ((1 << STATUS_SEQ_W) - 1);
    if (seq == SEQ_CD_POS || seq == SEQ_CD_NEG) entered = true;
    if (seq == SEQ_CD_NEG) step.negative_trial = true;
    if (entered && seq > SEQ_CD_NEG) {
      step.ended = true;
      step.state = seq;
      break;
    }
  }
  step.clocks = b.sim.clk_cycles() - start;
  if (!step.ended) return step;

  // every read after the exit sees the chosen value, and the cause may still be crossing
  b.sim.run_clk(64);
  step.status = b.sim.read(REG_STATUS);
  step.mon_cd = int32_t(b.sim.read(REG_MON_CD));
  step.restarts = b.sim.read(REG_MON_ACQ) >> MON_ACQ_RESTART_LSB;
  b.sim.run_clk(64);
  step.irq = b.sim.read(REG_IRQ_STATUS);
  return step;
}

static std::string step_text(const CdStep& step) {
  char text[160];
  std::snprintf(text, sizeof text, "state %d after %llu clocks, CD_NEG %u, CD_NEG cause %u, MON_CD %d", step.state,
                (unsigned long long)step.clocks, (step.status >> STATUS_CD_NEG) & 1, (step.irq >> CAUSE_CD_NEG) & 1,
                step.mon_cd);
  return text;
}

enum class SignRule { programmed, negative, either };

// The programmed sign compensates an upright link exactly and the negative one an inverted link,
// and only below the floor may an inverted link keep the programmed sign.
static SignRule sign_rule(const ChannelConfig& c) {
  const long programmed = std::lround(c.cd_psnm);
  if (!c.invert || programmed == 0) return SignRule::programmed;
  return std::fabs(c.cd_psnm) < kInvertSignFloorPsnm ? SignRule::either : SignRule::negative;
}

static const char* rule_text(SignRule rule) {
  return rule == SignRule::either ? "either sign allowed" : rule == SignRule::negative ? "expected negative sign" :
                                                                                      "expected programmed sign";
}

// STATUS.CD_NEG against the rule, and the CD_NEG cause and MON_CD against STATUS.CD_NEG
static bool check_sign(Bench& b, const std::string& p, uint32_t status, uint32_t irq, int32_t mon_cd) {
  const long programmed = std::lround(b.setup.channel.cd_psnm);
  const SignRule rule = sign_rule(b.setup.channel);
  const bool neg = (status >> STATUS_CD_NEG) & 1;
  const bool cause = (irq >> CAUSE_CD_NEG) & 1;
  bool ok = true;
  if (rule != SignRule::either && neg != (rule == SignRule::negative)) {
    b.sim.error(p + "STATUS.CD_NEG " + std::to_string(neg) + ", " + rule_text(rule));
    ok = false;
  }
  if (cause != neg) {
    b.sim.error(p + "CD_NEG cause " + std::to_string(cause) + " against STATUS.CD_NEG");
    ok = false;
  }
  if (mon_cd != (neg ? -programmed : programmed)) {
    b.sim.error(p + "MON_CD " + std::to_string(mon_cd) + " against STATUS.CD_NEG " + std::to_string(neg));
    ok = false;
  }
  return ok;
}

// a poll since seq_changes[since] that showed a trial or a scan candidate
static bool saw_dispersion_step(const Bench& b, size_t since) {
  for (size_t i = since; i < b.seq_changes.size(); i++)
    if (b.seq_changes[i].second == SEQ_CD_POS || b.seq_changes[i].second == SEQ_CD_NEG) return true;
  return false;
}

// sign in use in tracking, with the CD_NEG cause raised since IRQ_STATUS was last cleared
static bool check_sign_in_use(Bench& b, const std::string& label, const std::string& phase, std::string* text) {
  const uint32_t st = b.sim.read(REG_STATUS);
  const uint32_t irq = b.sim.read(REG_IRQ_STATUS);
  const int32_t mon_cd = int32_t(b.sim.read(REG_MON_CD));
  char line[160];
  std::snprintf(line, sizeof line, "%s CD_NEG %d, CD_NEG cause %d, MON_CD %d", phase.c_str(),
                int((st >> STATUS_CD_NEG) & 1), int((irq >> CAUSE_CD_NEG) & 1), mon_cd);
  if (!text->empty()) *text += "; ";
  *text += line;
  return check_sign(b, (label.empty() ? "" : label + ", ") + phase + ": ", st, irq, mon_cd);
}

// the link's offsets drawn per run where the case asks for it
static void draw_offsets(Setup& s, uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::uniform_real_distribution<double> u(-1, 1);
  if (s.fo_draw_hz > 0) s.channel.fo_hz = s.fo_draw_hz * u(rng);
  if (s.sco_draw_sign && (rng() & 1)) s.channel.sco_ppm = -s.channel.sco_ppm;

  // draw the sampling phase last to keep the earlier draws of every seed
  if (s.sample_phase_draw) s.channel.sample_phase = std::uniform_real_distribution<double>(0, 1)(rng);
}

static int cd_sign(int argc, char** argv, const Options& opt) {
  const Setup base = case_for(opt);
  if (base.sweep != "cd_psnm") throw std::runtime_error("cd_sign needs a sweep of cd_psnm");
  const std::vector<double> levels = base.adc_levels.empty() ? std::vector<double>{base.channel.adc_rms} : base.adc_levels;
  const int settle = base.fields.count("CD_SETTLE") ? int(base.fields.at("CD_SETTLE")) : int(F_CD_SETTLE_RST);
  const uint64_t budget = 8 * (200 + 64 * uint64_t(settle)) + 2048;
  int failures = 0;
  int runs = 0;
  std::vector<std::string> summary;
  for (double level : levels)
    for (double cd : base.sweep_values) {
      Setup s = base;
      Options o = opt;
      o.seed = opt.seed + 1000 * runs++;
      s.channel.seed = o.seed;
      s.channel.adc_rms = level;
      s.channel.cd_psnm = cd;
      draw_offsets(s, o.seed);
      char label[160];
      std::snprintf(label, sizeof label, "%s %g LSB rms, %+.0f ps/nm, fo %+.3f GHz, %+.0f ppm",
                    s.channel.invert ? "inverted" : "upright", level, cd, s.channel.fo_hz * 1e-9, s.channel.sco_ppm);
      const std::string p = std::string(label) + ": ";
      Bench b(argc, argv, o, s);
      b.sim.set_watchdog(budget + 20000);
      const long programmed = std::lround(cd);
      const SignRule rule = sign_rule(s.channel);
      std::string verdict;
      try {
        const CdStep step = run_cd_step(b, budget);
        if (!step.ended) {
          b.sim.error(p + "dispersion step not ended within " + std::to_string(budget) + " clocks");
          verdict = "step not ended";
        } else {
          verdict = step_text(step) + ", " + rule_text(rule);
          check_sign(b, p, step.status, step.irq, step.mon_cd);
          if (!step.negative_trial && programmed != 0) b.sim.error(p + "no poll saw the negative trial");
          if (step.restarts || ((step.irq >> CAUSE_TIMEOUT) & 1))
            b.sim.error(p + "the sequence restarted during the step, MON_ACQ restarts " + std::to_string(step.restarts));
        }
      } catch (const Watchdog&) {
        verdict = "watchdog";
        b.sim.error(p + "watchdog");
      }
      const bool ok = b.sim.finish(label) == 0;
      failures += !ok;
      summary.push_back(std::string(label) + ": " + (ok ? "pass" : "FAIL") + ", " + verdict);
    }
  for (const std::string& line : summary) std::printf("point %s\n", line.c_str());
  std::printf("%d of %d runs failed\n", failures, runs);
  std::printf("%s %s\n", failures ? "FAIL" : "PASS", opt.test.c_str());
  return failures ? 1 : 0;
}

static const int kSignRestartSeeds = 3;
static const int kSignRestarts = 3;

// A restart keeps the settled AGC, and only a core reset runs the gear again, so both are tried.
static int cd_sign_restart(int argc, char** argv, const Options& opt) {
  const int seeds = std::max(opt.trials, kSignRestartSeeds);
  int failures = 0;
  std::vector<std::string> summary;
  for (int t = 0; t < seeds; t++) {
    Options o = opt;
    o.seed = opt.seed + t;
    Setup s = load_case(opt.case_file, KB_SYMS, o.seed);
    Bench b(argc, argv, o, s);
    const int64_t acq_clocks = (s.acq_symbols + 8 * s.frame.sf_symbols()) / KB_SYMS;
    b.sim.set_watchdog((kSignRestarts + 2) * acq_clocks + 20000);
    const std::string label = "seed " + std::to_string(o.seed);
    std::string signs;
    int wrong = 0;
    int acquisitions = 0;
    try {
      if (bring_up(b, (label + ", cold start").c_str(), nullptr)) {
        acquisitions++;
        wrong += !check_sign_in_use(b, label, "cold start", &signs);
        for (int r = 1; r <= kSignRestarts + 1; r++) {
          const bool core = r > kSignRestarts;
          const std::string step = core ? "core reset" : "restart " + std::to_string(r);
          const std::string phase = label + ", " + step;
          b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);
          const size_t changes = b.seq_changes.size();
          if (core) {
            b.sim.run_clk(37);
            b.sim.step();
            b.sim.core_reset(true);
            b.sim.run_clk(16);
            b.sim.core_reset(false);
          } else {
            b.sim.write(REG_CTRL, (1u << CTRL_ENABLE) | (1u << CTRL_RESTART));
          }
          // after a core reset the register side shows the last snapshot until a new one arrives
          bool left = false;
          for (int i = 0; i < 16 && !left; i++) {
            b.sim.run_clk(128);
            left = !((b.status() >> STATUS_TRACKING) & 1);
          }
          if (!left) {
            b.sim.error(phase + ": STATUS.TRACKING still set 2,048 clocks later");
            break;
          }
          b.dec.forget_alignment();
          int64_t taken = 0;
          if (!b.wait_tracking(s.acq_symbols, &taken)) {
            b.sim.error(phase + ": no tracking within " + std::to_string(s.acq_symbols) + " symbols");
            break;
          }
          acquisitions++;
          b.sim.note(phase + ": tracking after " + std::to_string(taken) + " symbols");

          // the dispersion step lasts far longer than the 128-clock poll of wait_tracking
          if (!saw_dispersion_step(b, changes)) b.sim.error(phase + ": no poll saw the dispersion step");
          wrong += !check_sign_in_use(b, label, step, &signs);
        }
      }
    } catch (const Watchdog&) {
      b.sim.error(label + ": watchdog");
    }
    const bool ok = b.sim.finish(label) == 0;
    failures += !ok;
    char head[96];
    std::snprintf(head, sizeof head, "%s: %s, %d of %d acquisitions with the wrong sign", label.c_str(),
                  ok ? "pass" : "FAIL", wrong, acquisitions);
    summary.push_back(std::string(head) + (signs.empty() ? "" : "; " + signs));
  }
  for (const std::string& line : summary) std::printf("point %s\n", line.c_str());
  std::printf("%d of %d seeds failed\n", failures, seeds);
  std::printf("%s %s\n", failures ? "FAIL" : "PASS", opt.test.c_str());
  return failures ? 1 : 0;
}

// what a blind-scan accuracy test adds to the checks of the scan step
struct ScanTest {
  double limit;
  bool draw_front_end;
  // the monitor statement also needs the frames of tracking decoded and MON_CD held through them
  bool monitor;
};

// MON_CD after a blind scan against the channel, over dispersion values drawn from the seed
static int scan_accuracy(int argc, char** argv, const Options& opt, const ScanTest& test) {
  const Setup base = case_for(opt);
  if (!base.cd_unknown || base.draws <= 0 || base.cd_draw_psnm <= 0)
    throw std::runtime_error(opt.test + " needs cd_unknown, draws and cd_draw_psnm");
  const int settle = base.fields.count("CD_SETTLE") ? int(base.fields.at("CD_SETTLE")) : int(F_CD_SETTLE_RST);

  // candidates and cd_ready delay of the build, from the scan durations of the interface chapter
  const uint64_t candidates = KB_SYMS == 32 ? 30 : 98;
  const uint64_t ready = KB_SYMS == 32 ? 158 : 542;
  const uint64_t budget = candidates * (ready + 64 * uint64_t(settle) + 1) + 4096;

  // the front end is drawn after the value, so that a test without it keeps the values of its seed
  std::mt19937_64 draw(opt.seed);
  std::uniform_real_distribution<double> u(-1, 1);
  std::vector<double> values;
  std::vector<bool> inverted;
  for (int t = 0; t < base.draws; t++) {
    values.push_back(std::round(base.cd_draw_psnm * u(draw)));
    inverted.push_back(test.draw_front_end ? bool(draw() & 1) : base.channel.invert);
  }

  // +draw=N runs draw N alone, so that the draws can be split over several simulations
  const std::string only = plusarg_value(argc, argv, "draw");
  const int first = only.empty() ? 0 : std::atoi(only.c_str());
  const int last = only.empty() ? base.draws - 1 : first;
  if (first < 0 || last >= base.draws) throw std::runtime_error("no draw " + only);
  int failures = 0;
  double worst = 0;
  double worst_by_front[2] = {0, 0};
  int judged_by_front[2] = {0, 0};
  std::vector<std::string> summary;
  for (int t = first; t <= last; t++) {
    Setup s = base;
    Options o = opt;
    o.seed = opt.seed + 1000 * t;
    s.channel.seed = o.seed;
    s.channel.cd_psnm = values[t];
    s.channel.invert = inverted[t];
    draw_offsets(s, o.seed);
    const double expected = (s.channel.invert ? -1 : 1) * s.channel.cd_psnm;
    char label[128];
    if (test.draw_front_end)
      std::snprintf(label, sizeof label, "seed %llu draw %d, %s, line %+.0f ps/nm, ADC %+.0f ps/nm, phase %.3f T",
                    (unsigned long long)opt.seed, t, s.channel.invert ? "inverted" : "upright", s.channel.cd_psnm,
                    expected, s.channel.sample_phase);
    else
      std::snprintf(label, sizeof label, "draw %d, %+.0f ps/nm", t, s.channel.cd_psnm);
    const std::string p = std::string(label) + ": ";
    Bench b(argc, argv, o, s);
    const int64_t frame_clocks = test.monitor ? int64_t(s.frames + 6) * s.frame.sf_symbols() / KB_SYMS : 0;
    b.sim.set_watchdog(budget + s.acq_symbols / KB_SYMS + frame_clocks + 20000);
    std::string verdict;
    try {
      const CdStep step = run_cd_step(b, budget);
      if (!step.ended) {
        b.sim.error(p + "scan not ended within " + std::to_string(budget) + " clocks");
        verdict = "scan not ended";
      } else {
        verdict = step_text(step);
        if (step.state != SEQ_TIMING) b.sim.error(p + "the scan did not go on to timing");
        if (step.negative_trial) b.sim.error(p + "state 3 seen in scan mode");
        if ((step.status >> STATUS_CD_NEG) & 1) b.sim.error(p + "STATUS.CD_NEG set after a blind scan");
        if ((step.irq >> CAUSE_CD_NEG) & 1) b.sim.error(p + "CD_NEG cause raised in scan mode");
        if (step.restarts || ((step.irq >> CAUSE_TIMEOUT) & 1))
          b.sim.error(p + "the scan failed and restarted, MON_ACQ restarts " + std::to_string(step.restarts));

        // the accuracy holds in tracking, where the scan result stays in use
        const size_t changes = b.seq_changes.size();
        int64_t taken = 0;
        if (!b.wait_tracking(s.acq_symbols, &taken)) {
          b.sim.error(p + "no tracking within " + std::to_string(s.acq_symbols) +
                      " symbols after the scan, so MON_CD is not judged");
          verdict += ", not acquired";
        } else {
          const int32_t tracked = int32_t(b.sim.read(REG_MON_CD));
          const uint32_t restarts = b.sim.read(REG_MON_ACQ) >> MON_ACQ_RESTART_LSB;
          const double error = tracked - expected;
          worst = std::max(worst, std::fabs(error));
          worst_by_front[s.channel.invert] = std::max(worst_by_front[s.channel.invert], std::fabs(error));
          judged_by_front[s.channel.invert]++;
          char text[200];
          std::snprintf(text, sizeof text,
                        ", tracking after %lld symbols (%llu clocks from enable) with MON_CD %d, channel %.0f, "
                        "error %+.0f, limit %.0f ps/nm",
                        (long long)taken, (unsigned long long)(b.sim.clk_cycles() - b.enable_cycle), tracked,
                        expected, error, test.limit);
          verdict += text;
          if (!test.monitor) {
            if (tracked != step.mon_cd && restarts == 0)
              b.sim.error(p + "MON_CD changed between the end of the scan and tracking");
          } else {
            // a restart to state 2 runs a new scan, whose result is not the one judged here
            if (saw_dispersion_step(b, changes))
              b.sim.error(p + "a new scan ran before tracking, MON_ACQ restarts " + std::to_string(restarts));
            if (tracked != step.mon_cd) b.sim.error(p + "MON_CD changed between the end of the scan and tracking");

            const bool measured = measure_locked(b, label, s.frames, true);
            const uint32_t st = b.sim.read(REG_STATUS);
            const uint32_t irq = b.sim.read(REG_IRQ_STATUS);
            const int32_t held = int32_t(b.sim.read(REG_MON_CD));
            if ((st >> STATUS_CD_NEG) & 1) b.sim.error(p + "STATUS.CD_NEG set in tracking after a blind scan");
            if ((irq >> CAUSE_CD_NEG) & 1) b.sim.error(p + "CD_NEG cause raised in tracking after a blind scan");
            if (held != step.mon_cd) b.sim.error(p + "MON_CD changed in tracking, now " + std::to_string(held));
            std::snprintf(text, sizeof text, ", ber %.3e over %lld bits in %zu frames (bound %.3e), %s",
                          b.dec.ber(), (long long)b.dec.bits, b.dec.frames.size(),
                          theory_ber(s.frame.format, s.channel.esn0_db - s.penalty_db),
                          measured ? "frames decoded" : "stream or BER check failed");
            verdict += text;
          }
          verdict += std::fabs(error) > test.limit ? ", outside accuracy" : ", within accuracy";
          if (std::fabs(error) > test.limit) b.sim.error(p + "MON_CD outside the scan accuracy");
        }
      }
    } catch (const Watchdog&) {
      verdict = "watchdog";
      b.sim.error(p + "watchdog");
    }
    const bool ok = b.sim.finish(label) == 0;
    failures += !ok;
    summary.push_back(std::string(label) + ": " + (ok ? "pass" : "FAIL") + ", " + verdict);
  }
  for (const std::string& line : summary) std::printf("point %s\n", line.c_str());
  std::printf("%d of %d scans failed, largest error %.0f ps/nm\n", failures, last - first + 1, worst);
  if (test.draw_front_end)
    std::printf("largest error upright %.0f ps/nm over %d draws, inverted %.0f ps/nm over %d draws\n",
                worst_by_front[0], judged_by_front[0], worst_by_front[1], judged_by_front[1]);
  std::printf("%s %s\n", failures ? "FAIL" : "PASS", opt.test.c_str());
  return failures ? 1 : 0;
}

static int cd_scan_acc(int argc, char** argv, const Options& opt) {
  return scan_accuracy(argc, argv, opt, {kCdScanAccuracy, false, false});
}

static int mon_cd_scan(int argc, char** argv, const Options& opt) {
  return scan_accuracy(argc, argv, opt, {kMonCdScanAccuracy, true, true});
}

static int reset_core(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  b.sim.set_watchdog(3 * (s.acq_symbols + int64_t(s.frames + 6) * s.frame.sf_symbols()) / KB_SYMS + 20000);
  if (!bring_up(b, "cold start", nullptr)) return b.sim.finish(opt.test);
  if (!measure(b, "before reset", s.frames, true)) return b.sim.finish(opt.test);
  b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);

  // reset in mid-superframe, off the clock edge
  b.sim.run_clk(37);
  b.sim.step();
  b.sim.core_reset(true);
  b.sim.run_clk(16);
  b.sim.core_reset(false);
  expect_read(b, REG_ID, KB_ID_VALUE, "first cycle after rst_n");
  b.sim.run_clk(200);
  if (uint32_t cause = b.sim.read(REG_IRQ_STATUS)) b.sim.error("core reset alone set IRQ_STATUS " + hex(cause));
  uint32_t st = b.sim.read(REG_STATUS);
  if ((st >> STATUS_TRACKING) & 1) b.sim.note("STATUS still shows tracking just after the core reset");
  for (const RegSpec& r : register_map())
    if (r.kind == REG_SHADOW) expect_read(b, r.addr, b.regs.read(r.addr), "staging kept over core reset");

  // the committed set comes back by itself
  b.dec.forget_alignment();
  b.last_seq = -1;
  int64_t taken = 0;
  if (!b.wait_tracking(s.acq_symbols, &taken)) {
    b.sim.error("no re-acquisition after the core reset");
    return b.sim.finish(opt.test);
  }
  b.sim.note("re-acquired after " + std::to_string(taken) + " symbols");
  if ((b.sim.read(REG_MON_ACQ) & 0xffff) != 1) b.sim.error("MON_ACQ not cleared by the core reset");
  b.sim.write(REG_CTRL, (1u << CTRL_ENABLE) | (1u << CTRL_MON_CLEAR));
  measure(b, "after core reset", s.frames, true);
  check_tracking_status(b, "after core reset");
  return b.sim.finish(opt.test);
}

static int reset_reg(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  b.sim.set_watchdog((s.acq_symbols + int64_t(3 * s.frames + 10) * s.frame.sf_symbols()) / KB_SYMS + 20000);
  if (!bring_up(b, "cold start", nullptr)) return b.sim.finish(opt.test);
  if (!measure(b, "before reset", s.frames, true)) return b.sim.finish(opt.test);
  b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);

  b.dec.clear_stats();
  const uint64_t words_before = b.sim.llr_words();
  b.sim.run_pclk(3);
  b.sim.reg_reset(true);
  b.sim.run_pclk(6);
  b.sim.reg_reset(false);
  expect_read(b, REG_ID, KB_ID_VALUE, "first cycle after presetn");
  // a register-side reset alone leaves CTRL.ENABLE set, so the re-commit below must keep it
  b.regs.reset();
  b.regs.ctrl_enable = 1;
  for (const RegSpec& r : register_map())
    if (r.kind == REG_SHADOW) expect_read(b, r.addr, b.regs.read(r.addr), "staging default after presetn");
  expect_read(b, REG_IRQ_STATUS, 0, "no event from the register reset");

  // the core keeps tracking on its active set
  if (!b.wait_frames(s.frames, int64_t(s.frames + 3) * s.frame.sf_symbols()))
    b.sim.error("llr output stopped after the register reset");
  if (!((b.sim.read(REG_STATUS) >> STATUS_TRACKING) & 1)) b.sim.error("tracking lost after the register reset");
  if (b.sim.llr_words() == words_before) b.sim.error("no llr words after the register reset");
  b.check_stream("over register reset", true);
  for (size_t i = 1; i < b.dec.frames.size(); i++)
    if (b.dec.frames[i].index != b.dec.frames[i - 1].index + 1) b.sim.error("superframe skipped over register reset");

  // the register side works again: the same set re-committed leaves tracking alone
  b.dec.clear_stats();
  b.program();
  if (!b.wait_frames(s.frames, int64_t(s.frames + 3) * s.frame.sf_symbols()))
    b.sim.error("llr output stopped after re-commit");
  b.check_stream("after re-commit", true);
  if ((b.sim.read(REG_IRQ_STATUS) >> CAUSE_LOSS) & 1) b.sim.error("LOSS cause set after the register reset");
  return b.sim.finish(opt.test);
}

static int underrun(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  b.sim.set_watchdog(2 * (s.acq_symbols + int64_t(s.frames + 6) * s.frame.sf_symbols()) / KB_SYMS + 20000);
  if (!bring_up(b, "cold start", nullptr)) return b.sim.finish(opt.test);
  std::string sign;
  check_sign_in_use(b, "", "cold start", &sign);
  b.sim.note(sign);
  if (!measure(b, "before underrun", s.frames, true)) return b.sim.finish(opt.test);
  b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);
  if (!irq_within(b, false, 4)) b.sim.error("irq high after clearing every cause");

  b.sim.run_clk(50);
  const uint64_t drop_cycle = b.sim.clk_cycles();
  b.sim.drop_adc_words(1);
  const uint32_t restarts = b.sim.read(REG_MON_ACQ) >> 16;
  uint32_t irq = wait_cause(b, CAUSE_UNDERRUN, 64);
  if (!((irq >> CAUSE_UNDERRUN) & 1)) b.sim.error("UNDERRUN cause not raised");
  irq = wait_cause(b, CAUSE_LOSS, 8);
  if (!((irq >> CAUSE_LOSS) & 1)) b.sim.error("LOSS cause not raised by an underrun in tracking");
  // the count travels in the status snapshot, which can trail the cause by one snapshot
  uint32_t restarts_after = restarts;
  for (int i = 0; i < 8 && restarts_after == restarts; i++) restarts_after = b.sim.read(REG_MON_ACQ) >> 16;
  if (restarts_after != restarts + 1)
    b.sim.error("MON_ACQ restarts went from " + std::to_string(restarts) + " to " + std::to_string(restarts_after) +
                " on the underrun");
  if (!irq_within(b, true, 8)) b.sim.error("irq not raised by UNDERRUN");

  // output stops, and restarts only in tracking
  b.sim.run_clk(512);
  const uint64_t last_old = b.sim.last_llr_cycle();
  b.sim.note("last llr word " + std::to_string(int64_t(last_old) - int64_t(drop_cycle)) + " clocks after the drop");
  // adc_valid is low in clock drop_cycle + 1, and the last word may come three clocks after it
  if (int64_t(last_old) > int64_t(drop_cycle) + 4)
    b.sim.error("llr word " + std::to_string(int64_t(last_old) - int64_t(drop_cycle) - 1) +
                " clocks after the clock without adc_valid, limit 3");
  uint32_t st = b.status();
  if ((st >> STATUS_TRACKING) & 1) b.sim.error("still tracking 512 clocks after the underrun");
  b.sim.write(REG_IRQ_STATUS, 1u << CAUSE_UNDERRUN);
  b.sim.run_clk(64);
  b.sim.mark_llr();
  b.dec.forget_alignment();
  int64_t taken = 0;
  if (!b.wait_tracking(s.acq_symbols, &taken)) {
    b.sim.error("no re-acquisition after the underrun");
    return b.sim.finish(opt.test);
  }
  // a word before the last status read without tracking came while re-acquiring
  const uint64_t first_new = b.sim.first_llr_after_mark();
  if (first_new && first_new < b.last_not_tracking)
    b.sim.error("llr words while re-acquiring, the first at clock " + std::to_string(first_new));
  b.sim.note("re-acquired after " + std::to_string(taken) + " symbols");
  b.sim.write(REG_CTRL, (1u << CTRL_ENABLE) | (1u << CTRL_MON_CLEAR));
  measure(b, "after underrun", s.frames, true);
  check_tracking_status(b, "after underrun");
  return b.sim.finish(opt.test);
}

static int track_observe(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  b.sim.set_watchdog((s.acq_symbols + int64_t(s.frames + 6) * s.frame.sf_symbols()) / KB_SYMS + 20000);
  if (!bring_up(b, "cold start", nullptr)) return b.sim.finish(opt.test);
  if (SnrTrace* trace = b.sim.snr_trace()) trace->report("acquisition");
  if (!measure(b, "tracking", s.frames, true)) return b.sim.finish(opt.test);
  if (SnrTrace* trace = b.sim.snr_trace()) trace->report("tracking");
  print_monitors(b);
  check_tracking_status(b, "tracking");
  if (b.sim.read(REG_MON_SLIPS) != 0) b.sim.error("MON_SLIPS counts slips in a clean link");
  const uint32_t before = b.sim.read(REG_MON_PILOT_CNT);
  b.sim.write(REG_CTRL, (1u << CTRL_ENABLE) | (1u << CTRL_MON_CLEAR));

  // the clear acts by pclk edge 2 plus six clk edges, and a snapshot can be eight cycles of each clock old
  b.sim.run_pclk(2 + 8);
  b.sim.run_clk(6 + 8);
  const uint32_t after = b.sim.read(REG_MON_PILOT_CNT);
  b.sim.note("MON_PILOT_CNT " + std::to_string(before) + " before MON_CLEAR, " + std::to_string(after) + " after");
  if (after >= before || after > 1000) b.sim.error("MON_CLEAR did not clear MON_PILOT_CNT");
  if (!((b.sim.read(REG_STATUS) >> STATUS_TRACKING) & 1)) b.sim.error("MON_CLEAR disturbed tracking");

  // phase continuity across lanes and clock words: no lane may stand out
  double total = 0;
  int64_t total_bits = 0;
  for (int l = 0; l < KB_SYMS; l++) {
    total += b.dec.lane_errors[l];
    total_bits += b.dec.lane_bits[l];
  }
  const double mean = total / KB_SYMS;
  for (int l = 0; l < KB_SYMS; l++) {
    double bound = mean + 5 * std::sqrt(mean + 1) + 2;
    if (b.dec.lane_errors[l] > bound)
      b.sim.error("lane " + std::to_string(l) + " has " + std::to_string(b.dec.lane_errors[l]) +
                  " bit errors against a mean of " + std::to_string(mean));
  }

  // output power held: mean llr magnitude steady from superframe to superframe
  double sum = 0;
  for (auto& f : b.dec.frames) sum += f.mean_abs_llr;
  const double avg = sum / b.dec.frames.size();
  for (auto& f : b.dec.frames)
    if (std::fabs(f.mean_abs_llr - avg) > 0.1 * avg)
      b.sim.error("mean |llr| of superframe " + std::to_string(f.index) + " is " + std::to_string(f.mean_abs_llr) +
                  " against an average of " + std::to_string(avg));
  if (avg < 4) b.sim.error("mean |llr| " + std::to_string(avg) + " too small to carry soft information");

  // no slip and no superframe lost
  for (size_t i = 1; i < b.dec.frames.size(); i++)
    if (b.dec.frames[i].index != b.dec.frames[i - 1].index + 1) b.sim.error("superframe skipped while tracking");
  uint32_t irq = b.sim.read(REG_IRQ_STATUS);
  if (irq & ((1u << CAUSE_SLIP) | (1u << CAUSE_LOSS) | (1u << CAUSE_TIMEOUT)))
    b.sim.error("SLIP, LOSS or TIMEOUT cause in a clean tracking run, IRQ_STATUS " + hex(irq));
  return b.sim.finish(opt.test);
}

static int format_change(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  b.sim.set_watchdog((s.acq_symbols + int64_t(2 * s.frames + 10) * s.frame.sf_symbols()) / KB_SYMS + 20000);
  if (!bring_up(b, "cold start", nullptr)) return b.sim.finish(opt.test);
  if (!measure(b, "before change", s.frames, true)) return b.sim.finish(opt.test);

  // commit half way through a superframe at the ADC, so the next training
  // at the frame synchronizer is that of the following superframe
  const int64_t sf_len = s.frame.sf_symbols();
  while (true) {
    int64_t m = b.ch.adc_symbol();
    int64_t sf = b.tx.superframe_of(m);
    int64_t start = m - (m % sf_len);
    if (sf >= 0 && m - start > sf_len / 2 && m - start < sf_len / 2 + 4 * KB_SYMS) {
      FrameConfig next = s.frame;
      next.format = s.change_format;
      b.tx.change_config(next, sf + 1);
      break;
    }
    b.sim.run_clk(1);
  }
  b.setup.frame.format = s.change_format;
  b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);
  b.dec.clear_stats();
  b.program();
  if (!b.wait_frames(s.frames, int64_t(s.frames + 4) * sf_len)) b.sim.error("llr output stopped after the change");
  b.check_stream("over the format change", false);
  frames_consecutive(b, "over the format change");

  // each superframe decoded in its own format, none damaged at the switch
  int switched = 0;
  for (auto& f : b.dec.frames) {
    const Superframe* sf = b.tx.superframe(f.index);
    const int fmt = sf ? sf->cfg.format : -1;
    switched += fmt == s.change_format;
    const double bound = theory_ber(fmt < 0 ? s.change_format : fmt, s.channel.esn0_db - s.penalty_db);
    if (!within_frames(f, bound))
      b.sim.error("superframe " + std::to_string(f.index) + " in format " + std::to_string(fmt) + " has " +
                  std::to_string(f.errors) + " bit errors of " + std::to_string(f.bits));
  }
  if (!switched) b.sim.error("no superframe decoded in the new format");
  if (!((b.sim.read(REG_STATUS) >> STATUS_TRACKING) & 1)) b.sim.error("tracking lost at the format change");
  if ((b.sim.read(REG_IRQ_STATUS) >> CAUSE_LOSS) & 1) b.sim.error("LOSS cause at the format change");
  return b.sim.finish(opt.test);
}

static int restart(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  b.sim.set_watchdog(2 * (s.acq_symbols + int64_t(s.frames + 6) * s.frame.sf_symbols()) / KB_SYMS + 20000);
  if (!bring_up(b, "cold start", nullptr)) return b.sim.finish(opt.test);
  if (!measure(b, "before restart", s.frames, true)) return b.sim.finish(opt.test);

  // restart while tracking, then again during the acquisition that follows
  b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);
  b.sim.write(REG_CTRL, (1u << CTRL_ENABLE) | (1u << CTRL_RESTART));
  b.sim.run_clk(200);
  if ((b.status() >> STATUS_TRACKING) & 1) b.sim.error("still tracking 200 clocks after CTRL.RESTART");
  if (b.sim.read(REG_IRQ_STATUS) & (1u << CAUSE_LOSS)) b.sim.error("CTRL.RESTART raised the LOSS cause");
  b.sim.run_clk(3000);
  b.sim.write(REG_CTRL, (1u << CTRL_ENABLE) | (1u << CTRL_RESTART));
  expect_read(b, REG_CTRL, 1u << CTRL_ENABLE, "CTRL after restart");
  b.dec.forget_alignment();
  int64_t taken = 0;
  if (!b.wait_tracking(s.acq_symbols, &taken)) {
    b.sim.error("no re-acquisition after CTRL.RESTART");
    return b.sim.finish(opt.test);
  }
  b.sim.note("re-acquired after " + std::to_string(taken) + " symbols");
  measure(b, "after restart", s.frames, true);
  return b.sim.finish(opt.test);
}

// long runs

static int acq_trials(int argc, char** argv, const Options& opt) {
  int failures = 0;
  int64_t worst = 0;
  for (int t = 0; t < opt.trials; t++) {
    Options o = opt;
    o.seed = opt.seed + 1000 * t;
    Setup s = load_case(opt.case_file, KB_SYMS, o.seed);
    std::mt19937_64 rng(o.seed);
    std::uniform_real_distribution<double> u(-1, 1);
    s.channel.fo_hz = 2.5e9 * u(rng);
    Bench b(argc, argv, o, s);
    b.sim.set_watchdog((s.acq_symbols + int64_t(s.frames + 6) * s.frame.sf_symbols()) / KB_SYMS + 20000);
    int64_t taken = 0;
    bool ok = false;
    try {
      ok = bring_up(b, "trial", &taken) && measure(b, "trial tracking", s.frames, true);
    } catch (const Watchdog&) {
      ok = false;
    }
    ok = ok && !b.sim.failed();
    std::printf("trial %d seed %llu fo %.3f GHz: %s, %lld symbols\n", t, (unsigned long long)o.seed,
                s.channel.fo_hz * 1e-9, ok ? "acquired" : "FAILED", (long long)taken);
    failures += !ok;
    worst = std::max(worst, taken);
  }
  std::printf("worst acquisition %lld symbols, %d of %d trials failed\n", (long long)worst, failures, opt.trials);
  std::printf("%s %s\n", failures ? "FAIL" : "PASS", opt.test.c_str());
  return failures ? 1 : 0;
}

static int tracking(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  const int64_t symbols = opt.symbols ? opt.symbols : 4000000;
  const int frames = int(symbols / s.frame.sf_symbols());
  double eff[2] = {0, 0};
  int64_t slips = 0;
  for (int dynamic = 0; dynamic < 2; dynamic++) {
    Setup run = s;
    if (!dynamic) {
      run.channel.sop_rate = 0;
      run.channel.linewidth = 0;
    }
    run.frames = dynamic ? frames : std::max(8, frames / 8);
    Bench b(argc, argv, opt, run);
    b.sim.set_watchdog((run.acq_symbols + int64_t(run.frames + 6) * run.frame.sf_symbols()) / KB_SYMS + 20000);
    if (!bring_up(b, dynamic ? "dynamic" : "static", nullptr) ||
        !measure(b, dynamic ? "dynamic" : "static", run.frames, false)) {
      std::printf("FAIL %s\n", opt.test.c_str());
      return 1;
    }
    eff[dynamic] = theory_esn0_db(run.frame.format, std::max(b.dec.ber(), 1e-9));
    if (dynamic) {
      // an uncorrected slip leaves a run of superframes at a high error rate
      for (auto& f : b.dec.frames)
        if (double(f.errors) / f.bits > 0.1) slips++;
      for (size_t i = 1; i < b.dec.frames.size(); i++)
        if (b.dec.frames[i].index != b.dec.frames[i - 1].index + 1) slips++;
    }
    b.sim.finish(dynamic ? "dynamic run" : "static run");
  }
  const double penalty = eff[0] - eff[1];
  std::printf("effective Es/N0 static %.2f dB, dynamic %.2f dB, penalty %.2f dB, bad superframes %lld\n", eff[0],
              eff[1], penalty, (long long)slips);
  bool ok = penalty <= 0.5 && slips == 0;
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", opt.test.c_str());
  return ok ? 0 : 1;
}

// snr at every unit boundary in tracking, then with the adaptation held, with
// smaller timing gains, with the constraint period and the span at their
// maxima, and with smaller step sizes
static int snr_floor(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  const int64_t span = opt.symbols ? opt.symbols : 131072;
  // +settle=N tracks N more symbols at the reset settings first, reported in eighths
  int64_t settle = 0;
  for (int i = 1; i < argc; i++)
    if (std::strncmp(argv[i], "+settle=", 8) == 0) settle = std::atoll(argv[i] + 8);
  b.sim.set_watchdog((s.acq_symbols + settle + 10 * span) / KB_SYMS + 20000);
  b.sim.start_snr_trace();
  SnrTrace& trace = *b.sim.snr_trace();
  if (!bring_up(b, "cold start", nullptr)) return b.sim.finish(opt.test);

  for (int step = 1; settle && step <= 8; step++) {
    b.dec.clear_stats();
    b.sim.run_clk(settle / KB_SYMS / 8);
    const std::string label = "tracking " + std::to_string(step * settle / 8) + " symbols";
    trace.report(label);
    b.check_stream(label.c_str(), false);
  }

  const std::map<std::string, int64_t> tracking = b.setup.fields;
  auto phase = [&](const char* label, const std::map<std::string, int64_t>& changes) {
    b.setup.fields = tracking;
    for (auto& kv : changes) b.setup.fields[kv.first] = kv.second;
    if (!changes.empty() && !b.program()) b.sim.error(std::string(label) + ": commit failed");

    // the new set takes effect on a frame boundary
    b.sim.run_clk(4 * b.setup.frame.sf_symbols() / KB_SYMS);
    trace.report(std::string(label) + ", settling");
    b.dec.clear_stats();
    for (int step = 0; step < 8; step++) {
      b.sim.run_clk(span / KB_SYMS / 8);
      b.sim.note(std::string(label) + ": synth_word " + std::to_string(b.sim.synth_word()) + ", MON_FARROW " +
                 std::to_string(int32_t(b.sim.read(REG_MON_FARROW))) + ", MON_TONE " +
                 std::to_string(int32_t(b.sim.read(REG_MON_TONE))) + ", STATUS " + hex(b.sim.read(REG_STATUS)) +
                 ", IRQ_STATUS " + hex(b.sim.read(REG_IRQ_STATUS)));
    }
    trace.report(label);
    b.check_stream(label, false);
  };

  phase("tracking", {});
  phase("adaptation held", {{"MU", F_EQ_SHIFT_MAX}, {"MU_DD", F_EQ_SHIFT_MAX}, {"NU", F_NU_OFF}});
  phase("timing gains divided by 16", {{"TR_KP", F_TR_KP_RST + 4}, {"SYN_KP", F_SYN_KP_RST + 4},
                                        {"SYN_KI", 2 * (F_SYN_KP_RST + 4) - 2}});
  phase("constraint period at its maximum", {{"CONS_PERIOD", F_CONS_PERIOD_MAX}});
  phase("equalizer span at its maximum", {{"EQ_TAPS", F_EQ_TAPS_MAX}});
  phase("step sizes divided by 4", {{"MU", F_MU_RST + 2}, {"MU_DD", F_MU_DD_RST + 2}});
  phase("step sizes divided by 4, constraint period and span at their maxima",
        {{"MU", F_MU_RST + 2}, {"MU_DD", F_MU_DD_RST + 2}, {"CONS_PERIOD", F_CONS_PERIOD_MAX},
         {"EQ_TAPS", F_EQ_TAPS_MAX}});
  phase("adaptation held, constraint period at its maximum",
        {{"MU", F_EQ_SHIFT_MAX}, {"MU_DD", F_EQ_SHIFT_MAX}, {"NU", F_NU_OFF}, {"CONS_PERIOD", F_CONS_PERIOD_MAX}});
  return b.sim.finish(opt.test);
}

// sop rotation and laser phase noise of the channel emulator

typedef std::array<std::array<cplx, 2>, 2> Jones;

static Jones jones_product(const Jones& a, const Jones& b) {
  Jones r;
  for (int i = 0; i < 2; i++)
    for (int j = 0; j < 2; j++) r[i][j] = a[i][0] * b[0][j] + a[i][1] * b[1][j];
  return r;
}

static Jones jones_inverse(const Jones& a) {
  const cplx det = a[0][0] * a[1][1] - a[0][1] * a[1][0];
  Jones r;
  r[0][0] = a[1][1] / det;
  r[0][1] = -a[0][1] / det;
  r[1][0] = -a[1][0] / det;
  r[1][1] = a[0][0] / det;
  return r;
}

// Jones matrix of SU(2) that takes x to y, from the pair and its orthogonal complement, exact for
// one sample because such a matrix also takes (-conj(x1), conj(x0)) to (-conj(y1), conj(y0))
static Jones su2_from(const cplx x[2], const cplx y[2]) {
  const Jones in = {{{x[0], -std::conj(x[1])}, {x[1], std::conj(x[0])}}};
  const Jones out = {{{y[0], -std::conj(y[1])}, {y[1], std::conj(y[0])}}};
  return jones_product(out, jones_inverse(in));
}

// angle on the Poincare sphere and axis of u = cos(a) - j sin(a) n.sigma, in the Pauli order of the emulator
static double sphere_angle(const Jones& m, double axis[3]) {
  const cplx root = std::sqrt(m[0][0] * m[1][1] - m[0][1] * m[1][0]);
  Jones u;
  for (int i = 0; i < 2; i++)
    for (int j = 0; j < 2; j++) u[i][j] = m[i][j] / root;
  const double c = 0.5 * (u[0][0] + u[1][1]).real();
  const double v[3] = {-0.5 * (u[0][0] - u[1][1]).imag(), -0.5 * (u[0][1] + u[1][0]).imag(),
                       0.5 * (u[1][0] - u[0][1]).real()};
  const double s = std::sqrt(v[0] * v[0] + v[1] * v[1] + v[2] * v[2]);
  for (int i = 0; i < 3; i++) axis[i] = s > 0 ? v[i] / s : 0;
  // the sign of the root is free, so the rotation is folded into half a turn of the Jones matrix
  double half = std::atan2(s, c);
  if (half > M_PI / 2) {
    half = M_PI - half;
    for (int i = 0; i < 3; i++) axis[i] = -axis[i];
  }
  return 2 * half;
}

struct SopResult {
  bool ok = false;
  std::string text;
};

// The link is run three times with the same bits and draws: as it is, without the rotation, and
// with neither the rotation nor the phase noise. The Jones matrix between the first two is the
// rotation alone and is compared with the drawing rule of the verification chapter. The phase
// between the last two is the laser phase alone.
static SopResult check_sop(const Setup& setup, uint64_t seed) {
  ChannelConfig full = setup.channel;
  full.seed = seed;
  full.iq_gain_db[0] = full.iq_gain_db[1] = 0;
  full.iq_phase_deg[0] = full.iq_phase_deg[1] = 0;
  ChannelConfig phased = full;
  phased.sop_rate = 0;
  ChannelConfig still = phased;
  still.linewidth = 0;
  Transmitter tx_full(setup.frame, seed), tx_phased(setup.frame, seed), tx_still(setup.frame, seed);
  Channel ch_full(full, tx_full), ch_phased(phased, tx_phased), ch_still(still, tx_still);

  const double fs = 4 * full.baud;
  const double rate = full.sop_rate;
  const double* n = ch_full.sop_axis();
  const int64_t samples = int64_t(20e-6 * fs);
  const int64_t lag = int64_t(std::lround(1e-6 * fs));
  const double step_expected = rate / fs;

  // the rotation of every sample against the rule and against the sample before, the rotation over
  // each microsecond, and the laser phase of every sample, in one pass because the emulator keeps
  // only its recent output
  Jones last_jones{}, mark{};
  double rule_error = 0, step_low = 1e9, step_high = 0;
  double angle_sum = 0, alignment_low = 1;
  int count = 0;
  double square = 0, largest = 0, last_phase = 0;
  for (int64_t m = 0; m < samples; m++) {
    const cplx x[2] = {ch_phased.filtered(0, m), ch_phased.filtered(1, m)};
    const cplx y[2] = {ch_full.filtered(0, m), ch_full.filtered(1, m)};
    const Jones jones = su2_from(x, y);
    const double a = rate * (m / fs) / 2;
    const double c = std::cos(a), s = std::sin(a);
    const Jones rule = {{{cplx(c, -s * n[0]), cplx(0, -s) * cplx(n[1], -n[2])},
                         {cplx(0, -s) * cplx(n[1], n[2]), cplx(c, s * n[0])}}};
    for (int i = 0; i < 2; i++)
      for (int j = 0; j < 2; j++) rule_error = std::max(rule_error, std::abs(jones[i][j] - rule[i][j]));
    double axis[3];
    if (m) {
      const double step = sphere_angle(jones_product(jones, jones_inverse(last_jones)), axis);
      step_low = std::min(step_low, step);
      step_high = std::max(step_high, step);
    }
    if (m % lag == 0) {
      if (m) {
        angle_sum += sphere_angle(jones_product(jones, jones_inverse(mark)), axis);
        alignment_low = std::min(alignment_low, axis[0] * n[0] + axis[1] * n[1] + axis[2] * n[2]);
        count++;
      }
      mark = jones;
    }
    last_jones = jones;

    const cplx z = x[0] * std::conj(ch_still.filtered(0, m)) + x[1] * std::conj(ch_still.filtered(1, m));
    const double phase = std::arg(z);
    if (m) {
      double step = phase - last_phase;
      step -= 2 * M_PI * std::round(step / (2 * M_PI));
      square += step * step;
      largest = std::max(largest, std::fabs(step));
    }
    last_phase = phase;
  }
  const double measured = count ? angle_sum / count / (double(lag) / fs) : 0;
  const double sigma = std::sqrt(2 * M_PI * full.linewidth / fs);
  const double linewidth = square / double(samples - 1) * fs / (2 * M_PI);

  // the fit is exact up to rounding, and the step statistics hold over a million samples
  const bool rule_ok = rule_error < 1e-9;
  const bool rate_ok = rate > 0 && std::fabs(measured / rate - 1) < 1e-3 && alignment_low > 0.999 &&
                       step_high < 1.001 * step_expected && step_low > 0.999 * step_expected;
  const bool phase_ok = full.linewidth == 0 ? largest < 1e-9
                                            : std::fabs(linewidth / full.linewidth - 1) < 0.02 && largest < 6.5 * sigma;
  char text[400];
  std::snprintf(text, sizeof text,
                "sop %.6f Mrad/s against %.6f about the drawn axis (lowest direction cosine %.6f), steps from sample to "
                "sample %.6g to %.6g rad against %.6g, largest distance from the rule %.2e; linewidth %.1f kHz against "
                "%.1f, largest phase step %.2f sigma",
                measured * 1e-6, rate * 1e-6, alignment_low, step_low, step_high, step_expected, rule_error,
                linewidth * 1e-3, full.linewidth * 1e-3, sigma > 0 ? largest / sigma : 0.0);
  return {rule_ok && rate_ok && phase_ok, text};
}

// the rotation and phase noise of the case's link, and the draw of the axis over many runs
static int sop_rotation(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  if (s.channel.sop_rate <= 0) b.sim.error("the case has no sop rotation to check");
  for (uint64_t seed : {opt.seed, opt.seed + 1}) {
    SopResult r = check_sop(s, seed);
    b.sim.note("seed " + std::to_string(seed) + ": " + r.text);
    if (!r.ok) b.sim.error("seed " + std::to_string(seed) + ": emulator rotation or phase noise off its rule");
  }
  Setup quiet = s;
  quiet.channel.linewidth = 0;
  SopResult r = check_sop(quiet, opt.seed + 2);
  b.sim.note("no phase noise: " + r.text);
  if (!r.ok) b.sim.error("emulator rotation off its rule without phase noise");

  // the axis is uniform on the sphere, so each component has mean 0 and a third of a unit square
  const int draws = 48;
  double mean[3] = {0, 0, 0}, square[3] = {0, 0, 0};
  for (int i = 0; i < draws; i++) {
    ChannelConfig c = s.channel;
    c.seed = opt.seed * 1000 + i;
    Transmitter tx(s.frame, c.seed);
    Channel ch(c, tx);
    for (int j = 0; j < 3; j++) {
      mean[j] += ch.sop_axis()[j] / draws;
      square[j] += ch.sop_axis()[j] * ch.sop_axis()[j] / draws;
    }
  }
  char text[200];
  std::snprintf(text, sizeof text, "axis over %d draws: mean %.3f %.3f %.3f, mean square %.3f %.3f %.3f", draws,
                mean[0], mean[1], mean[2], square[0], square[1], square[2]);
  b.sim.note(text);
  for (int j = 0; j < 3; j++)
    if (std::fabs(mean[j]) > 0.25 || std::fabs(square[j] - 1.0 / 3) > 0.15)
      b.sim.error("axis draw far from uniform on the sphere");
  return b.sim.finish(opt.test);
}

// slips against the sent symbols

// MON_SLIPS_X and MON_SLIPS_Y read during a run, with the clock of each count
struct SlipCounts {
  uint32_t last[2] = {0, 0};
  std::vector<std::pair<int, uint64_t>> counts;

  void poll(Bench& b) {
    const uint32_t now[2] = {b.sim.read(MON_SLIPS_X_ADDR), b.sim.read(MON_SLIPS_Y_ADDR)};
    for (int p = 0; p < 2; p++) {
      for (uint32_t i = last[p]; i < now[p]; i++) counts.push_back({p, b.sim.clk_cycles()});
      last[p] = now[p];
    }
  }
};

// A turned stretch ends only by a slip event of the design, which must be counted on that
// polarization. The count comes before the end of the stretch reaches the llr bus, by up to the
// slip buffer and the demapper, and the polling adds 128 clocks.
static const uint64_t kSlipMatchClocks = 1000;

static void compare_slips(Bench& b, const SlipTracker& tracker, const SlipCounts& counts, const char* phase) {
  const std::string p = std::string(phase) + ": ";
  std::vector<bool> used(counts.counts.size(), false);
  int ends = 0, unmatched = 0;
  for (const SlipChange& c : tracker.changes) {
    if (c.from == 0) continue;
    ends++;
    bool found = false;
    for (size_t i = 0; i < counts.counts.size() && !found; i++) {
      const auto& n = counts.counts[i];
      if (used[i] || n.first != c.pol) continue;
      if (n.second + kSlipMatchClocks >= c.cycle && n.second <= c.cycle + kSlipMatchClocks) found = used[i] = true;
    }
    if (!found) {
      unmatched++;
      b.sim.error(p + "turn on " + (c.pol ? "Y" : "X") + " ended at symbol " + std::to_string(c.symbol) +
                  " with no MON_SLIPS count within " + std::to_string(kSlipMatchClocks) + " clocks");
    }
  }
  const uint32_t total = b.sim.read(REG_MON_SLIPS);
  const uint32_t x = b.sim.read(MON_SLIPS_X_ADDR), y = b.sim.read(MON_SLIPS_Y_ADDR);
  b.sim.note(p + "MON_SLIPS " + std::to_string(total) + " (X " + std::to_string(x) + ", Y " + std::to_string(y) +
             "), " + std::to_string(tracker.changes.size()) + " offset changes seen on the llr bus, " +
             std::to_string(ends) + " of them ends of a turn, " + std::to_string(unmatched) + " without a count");
  if (total != x + y) b.sim.error(p + "MON_SLIPS is not MON_SLIPS_X plus MON_SLIPS_Y");
}

static void report_spans(Bench& b, const SlipTracker& tracker, const char* phase) {
  b.sim.note(std::string(phase) + ": " + tracker.summary());
  int shown = 0;
  for (const SlipSpan& s : tracker.spans) {
    if (shown++ == 20) break;
    b.sim.note(std::string(phase) + ": " + (s.pol ? "Y" : "X") + " turned by " + std::to_string(s.turn) +
               " quarter from symbol " + std::to_string(s.start) + " for " + std::to_string(s.length()) +
               " symbols" + (s.open ? ", open at the end" : ""));
  }
}

// The tracker on made-up llr streams: clean, a turn of 200 symbol times on X that ends, and a
// turn on Y that lasts to the end of the stream through a superframe the decoder did not match.
static bool slip_selftest(const FrameConfig& frame, std::string* text) {
  Transmitter tx(frame, 99);
  const int sf = frame.sf_symbols();
  const int frames = 2 + int((2048 / KB_SYMS + 8) * KB_SYMS / sf) + 3;
  tx.symbol(int64_t(frames) * sf - 1, std::array<cplx, 2>().data());
  const int bps = frame.bits_per_symbol();
  const std::vector<uint8_t> tags = superframe_tags(frame);
  auto bits_of = [&](cplx point, uint8_t* bits) {
    for (int v = 0; v < (1 << bps); v++) {
      for (int b = 0; b < bps; b++) bits[b] = (v >> b) & 1;
      if (std::abs(map_symbol(frame.format, bits) - point) < 1e-6) return;
    }
    throw std::runtime_error("no bits for a turned point");
  };
  struct Turn {
    int pol;
    int64_t from, to;
    int k;
  };
  auto feed = [&](const std::vector<Turn>& turns, int64_t unmatched_frame) {
    SlipTracker tracker(tx, KB_SYMS);
    for (int i = 0; i < frames; i++) {
      const Superframe* s = tx.superframe(i);
      std::vector<int8_t> llr;
      uint8_t bits[6];
      for (int pos = 0; pos < sf && int64_t(llr.size()) < frame.data_bits(); pos++) {
        if (tags[pos] != TAG_PAYLOAD) continue;
        for (int p = 0; p < 2; p++) {
          cplx point = s->sym[p][pos];
          for (const Turn& t : turns)
            if (t.pol == p && int64_t(i) * sf + pos >= t.from && int64_t(i) * sf + pos < t.to)
              for (int k = 0; k < t.k; k++) point = cplx(-point.imag(), point.real());
          bits_of(point, bits);
          for (int b = 0; b < bps; b++) llr.push_back(bits[b] ? -20 : 20);
        }
      }
      tracker.frame(i == unmatched_frame ? -1 : i, 0, llr);
    }
    tracker.finish();
    return tracker;
  };
  const SlipTracker clean = feed({}, -1);
  const SlipTracker brief = feed({{0, int64_t(sf) + 1000, int64_t(sf) + 1200, 1}}, -1);
  const SlipTracker held = feed({{1, 2 * int64_t(sf) + 500, int64_t(frames) * sf, 3}}, 3);
  *text = "clean: " + clean.summary() + "; 200 symbols on X: " + brief.summary() + "; to the end on Y: " +
          held.summary();
  return clean.changes.empty() && brief.spans.size() == 1 && brief.uncorrected() == 0 &&
         std::llabs(brief.spans[0].length() - 200) <= 2 * SlipTracker::kWindow && held.spans.size() == 1 &&
         held.uncorrected() == 1 && held.spans[0].turn == 3 && held.unmatched == 1;
}

// tracking for +symbols (4 million by default) at the case's link, with every quarter turn of
// the decisions against the sent symbols that outlasts the slip buffer counted as a slip
static int slip_run(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  const std::string esn0 = plusarg_value(argc, argv, "esn0");
  if (!esn0.empty()) s.channel.esn0_db = std::atof(esn0.c_str());
  const int64_t symbols = opt.symbols ? opt.symbols : 4000000;
  const int sf = s.frame.sf_symbols();
  const int frames = int((symbols + sf - 1) / sf);
  Bench b(argc, argv, opt, s);
  SlipTracker tracker(b.tx, KB_SYMS);
  b.dec.observer = &tracker;
  b.sim.set_watchdog((s.acq_symbols + int64_t(frames + 6) * sf) / KB_SYMS + 20000);

  std::string selftest;
  if (!slip_selftest(s.frame, &selftest)) b.sim.error("slip counting failed on made-up streams");
  b.sim.note(selftest);
  if (s.channel.sop_rate > 0) {
    const SopResult sop = check_sop(s, opt.seed);
    b.sim.note(sop.text);
    if (!sop.ok) b.sim.error("emulator rotation or phase noise off its rule");
  }
  // +inject=N puts N quarter-turn steps into the channel, spread over the run, on X, Y and both in turn
  const int inject = std::atoi(plusarg_value(argc, argv, "inject").c_str());
  char text[200];
  std::snprintf(text, sizeof text, "Es/N0 %.2f dB, %d superframes of %d symbols", s.channel.esn0_db, frames, sf);
  b.sim.note(text);
  if (!bring_up(b, "cold start", nullptr)) return b.sim.finish(opt.test);

  // the counters were cleared with the monitors at the end of bring-up
  b.dec.clear_stats();
  tracker.clear();
  b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);
  SlipCounts counts;
  counts.poll(b);
  const uint64_t start = b.sim.clk_cycles();
  const int64_t first_sf = b.tx.superframe_of(b.ch.adc_symbol()) + 2;
  int injected = 0, injected_pol[2] = {0, 0};

  // halfway between two pilots in mid-superframe
  const std::vector<uint8_t> tags = superframe_tags(s.frame);
  std::vector<int> pilots;
  for (int i = 0; i < int(tags.size()); i++)
    if (tags[i] == TAG_PILOT) pilots.push_back(i);
  const int midway = pilots.empty() ? sf / 2 : pilots[pilots.size() / 2] + s.frame.pilot_k / 2;
  bool held = true;
  while (b.dec.frames.size() + tracker.unmatched < size_t(frames)) {
    if (injected < inject) {
      const int64_t due = first_sf + int64_t(injected + 1) * frames / (inject + 1);
      const int64_t now = b.tx.superframe_of(b.ch.adc_symbol());
      if (now + 2 >= due) {
        const int mask = injected % 3 + 1;
        int64_t index = std::max(due, now + 2);
        while (!b.ch.inject_slip_at(index * sf + midway, mask)) index++;
        injected++;
        injected_pol[0] += mask & 1;
        injected_pol[1] += mask >> 1;
      }
    }
    if (int64_t(b.sim.clk_cycles() - start) * KB_SYMS > int64_t(frames + 3) * sf) {
      b.sim.error("fewer than " + std::to_string(frames) + " superframes on the llr bus");
      break;
    }
    b.sim.run_clk(128);
    counts.poll(b);
    const uint32_t st = b.sim.read(REG_STATUS);
    bool all = (st >> STATUS_TRACKING) & 1;
    for (int bit : kLockFlags) all = all && ((st >> bit) & 1);
    if (!all && held) {
      b.sim.error("tracking or a lock flag dropped, STATUS " + hex(st));
      held = false;
    }
  }
  b.dec.close();
  tracker.finish();
  b.check_stream("slip run", false);
  frames_consecutive(b, "slip run");
  report_spans(b, tracker, "slip run");
  compare_slips(b, tracker, counts, "slip run");
  std::snprintf(text, sizeof text,
                "slip run: ber %.3e over %lld bits, %lld uncorrected slips in %lld superframes of %d symbols",
                b.dec.ber(), (long long)b.dec.bits, (long long)tracker.uncorrected(), (long long)tracker.frames, sf);
  b.sim.note(text);
  if (inject) {
    b.sim.note("injected " + std::to_string(injected) + " steps, X " + std::to_string(injected_pol[0]) + ", Y " +
               std::to_string(injected_pol[1]));
    if (injected != inject) b.sim.error("not every step was injected");
    if (b.sim.read(MON_SLIPS_X_ADDR) != uint32_t(injected_pol[0]) ||
        b.sim.read(MON_SLIPS_Y_ADDR) != uint32_t(injected_pol[1]))
      b.sim.error("MON_SLIPS_X or MON_SLIPS_Y differs from the steps injected");
  }
  if (tracker.frames < frames) b.sim.error("fewer superframes checked than asked for");
  if (tracker.uncorrected()) b.sim.error(std::to_string(tracker.uncorrected()) + " uncorrected slips");
  if (tracker.gaps) b.sim.error("superframes missing from the llr bus");
  if ((b.sim.read(REG_IRQ_STATUS) >> CAUSE_LOSS) & 1) b.sim.error("LOSS cause raised during the run");
  return b.sim.finish(opt.test);
}

// ber 1e-2 crossing, from a line through log10 ber of the two nearest points on each side,
// weighted by the binomial variance of each point
struct SweepPoint {
  double esn0;
  double ber;
  int64_t bits;
  double spread;  // standard deviation of the ber from the scatter of its superframes
};

// Bit errors come in bursts (phase noise, turned stretches before a correction), so the spread of the
// superframe ratios is used where it exceeds the binomial one.
static SweepPoint sweep_point(const Bench& b) {
  SweepPoint p = {b.setup.channel.esn0_db, b.dec.ber(), b.dec.bits, 0};
  const size_t n = b.dec.frames.size();
  if (n < 2) return p;
  double sum = 0;
  for (const FrameResult& f : b.dec.frames) sum += std::pow(double(f.errors) / f.bits - p.ber, 2);
  p.spread = std::sqrt(sum / double(n - 1) / double(n));
  return p;
}

struct Crossing {
  double db = std::nan("");
  double half = std::nan("");    // 95 % half-width
  double slope = std::nan("");   // decades per dB
  double widest = std::nan("");  // largest 95 % half-width of a point used, in dB
  int used = 0;
};

static double log_sigma(const SweepPoint& p) {
  const double binomial = std::sqrt(p.ber * (1 - p.ber) / double(p.bits));
  return std::max(binomial, p.spread) / p.ber / std::log(10.0);
}

static Crossing ber_crossing(std::vector<SweepPoint> points, double target) {
  Crossing c;
  std::sort(points.begin(), points.end(), [](const SweepPoint& a, const SweepPoint& b) { return a.esn0 < b.esn0; });
  std::vector<SweepPoint> above, below, fit;
  for (const SweepPoint& p : points)
    if (p.ber > 0) (p.ber > target ? above : below).push_back(p);
  for (size_t i = above.size() >= 2 ? above.size() - 2 : 0; i < above.size(); i++) fit.push_back(above[i]);
  for (size_t i = 0; i < below.size() && i < 2; i++) fit.push_back(below[i]);
  c.used = int(fit.size());
  if (above.empty() || below.empty() || fit.size() < 3) return c;
  double sw = 0, sx = 0, sy = 0;
  for (const SweepPoint& p : fit) {
    const double w = 1 / std::pow(log_sigma(p), 2);
    sw += w;
    sx += w * p.esn0;
    sy += w * std::log10(p.ber);
  }
  const double mx = sx / sw, my = sy / sw;
  double sxx = 0, sxy = 0;
  for (const SweepPoint& p : fit) {
    const double w = 1 / std::pow(log_sigma(p), 2);
    sxx += w * (p.esn0 - mx) * (p.esn0 - mx);
    sxy += w * (p.esn0 - mx) * (std::log10(p.ber) - my);
  }
  const double slope = sxy / sxx;
  if (slope >= 0) return c;
  const double dy = std::log10(target) - my;
  c.slope = slope;
  c.db = mx + dy / slope;
  c.half = 1.96 * std::sqrt(1 / sw / (slope * slope) + dy * dy / sxx / std::pow(slope, 4));
  c.widest = 0;
  for (const SweepPoint& p : fit) c.widest = std::max(c.widest, 1.96 * log_sigma(p) / std::fabs(slope));
  return c;
}

// tracking target: the ber 1e-2 point of the rotating link against the same link with neither
// the rotation nor the phase noise, each point with a fresh acquisition and paired seeds
static int tracking_sweep(int argc, char** argv, const Options& opt) {
  const Setup base = case_for(opt);
  if (base.sweep != "esn0_db" || base.sweep_values.size() < 3)
    throw std::runtime_error("the tracking target needs a sweep of esn0_db with at least three points");
  const int points = int(base.sweep_values.size());
  const int sf = base.frame.sf_symbols();
  // the noise estimate and the taps settle for some superframes after the switch, as in the model's runs
  const int settle = 16;
  const std::string frames = plusarg_value(argc, argv, "frames");
  const double target = 1e-2;
  const double bound_db = 0.5;
  const double point_db = 0.05;

  const SopResult sop = check_sop(base, opt.seed);
  std::printf("%s\n", sop.text.c_str());
  int failures = !sop.ok;
  if (!sop.ok) std::printf("emulator rotation or phase noise off its rule\n");

  std::vector<SweepPoint> curves[2];
  int64_t rotating_symbols = 0, uncorrected = 0, gaps = 0;
  for (int t = 0; t < points; t++)
    for (int dynamic = 0; dynamic < 2; dynamic++) {
      Setup run = base;
      if (!frames.empty()) run.frames = std::atoi(frames.c_str());
      run.channel.esn0_db = base.sweep_values[t];
      if (!dynamic) {
        run.channel.sop_rate = 0;
        run.channel.linewidth = 0;
      }
      Options o = opt;
      o.seed = opt.seed + 1000 * t;
      run.channel.seed = o.seed;
      Bench b(argc, argv, o, run);
      SlipTracker tracker(b.tx, KB_SYMS);
      b.dec.observer = &tracker;
      b.sim.set_watchdog((run.acq_symbols + int64_t(settle + run.frames + 9) * sf) / KB_SYMS + 20000);
      char label[64];
      std::snprintf(label, sizeof label, "%s %.2f dB", dynamic ? "rotating" : "static", run.channel.esn0_db);
      bool ok = false;
      try {
        ok = bring_up(b, label, nullptr);
        tracker.clear();
        ok = ok && measure_locked(b, (std::string(label) + ", settling").c_str(), settle, false);
        ok = ok && measure_locked(b, label, run.frames, false);
      } catch (const Watchdog&) {
        b.sim.error(std::string(label) + ": watchdog");
        ok = false;
      }
      tracker.finish();
      report_spans(b, tracker, label);
      if (ok) {
        const SweepPoint point = sweep_point(b);
        curves[dynamic].push_back(point);
        std::printf("%s: ber %.4e over %lld bits, %lld errors, spread %.2e (binomial %.2e)\n", label, point.ber,
                    (long long)point.bits, (long long)b.dec.errors, point.spread,
                    std::sqrt(point.ber * (1 - point.ber) / double(point.bits)));
      }
      if (dynamic) {
        rotating_symbols += tracker.symbols;
        uncorrected += tracker.uncorrected();
        gaps += tracker.gaps;
      }
      ok = b.sim.finish(label) == 0 && ok;
      failures += !ok;
    }

  const Crossing still = ber_crossing(curves[0], target);
  const Crossing moving = ber_crossing(curves[1], target);
  const double penalty = moving.db - still.db;
  const double half = std::sqrt(still.half * still.half + moving.half * moving.half);
  std::printf("ber %.0e static: %.3f +- %.3f dB from %d points, slope %.3f decades per dB, widest point +- %.3f dB\n",
              target, still.db, still.half, still.used, still.slope, still.widest);
  std::printf("ber %.0e rotating: %.3f +- %.3f dB from %d points, slope %.3f decades per dB, widest point +- %.3f dB\n",
              target, moving.db, moving.half, moving.used, moving.slope, moving.widest);
  std::printf("penalty %.3f +- %.3f dB (95 %%), bound %.1f dB\n", penalty, half, bound_db);
  std::printf("rotating runs: %lld symbols, %lld uncorrected slips, %lld superframes missing\n",
              (long long)rotating_symbols, (long long)uncorrected, (long long)gaps);
  bool ok = failures == 0 && !std::isnan(penalty) && penalty <= bound_db && uncorrected == 0 && gaps == 0;
  if (std::isnan(penalty)) std::printf("no crossing: fewer than three points with one on each side\n");
  if (still.widest > point_db || moving.widest > point_db) {
    std::printf("a point used has a 95 %% interval above %.2f dB, so it needs more superframes\n", point_db);
    ok = false;
  }
  if (failures) std::printf("%d runs failed\n", failures);
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", opt.test.c_str());
  return ok ? 0 : 1;
}

// timing loop delay and stability

#define FRONT_PROBE(top, name) ((top)->rootp->kb_rx__DOT__u_probe_front__DOT__##name)

static const int64_t kTimingLoopDelay = KB_SYMS == 32 ? 30 : 35;

struct TimingTrace {
  std::vector<uint64_t> words;
  std::vector<int32_t> delay;
  std::vector<uint64_t> adc_words;
  int64_t enable_clock = -1;
};

static uint64_t ic_word_hash(Vkb_rx* top) {
  const int count = (4 * KB_SYMS * 12 + 31) / 32;
  uint64_t hash = 1469598103934665603ull;
  for (int i = 0; i < count; i++) {
    hash = (hash ^ FRONT_PROBE(top, ic_x)[i]) * 1099511628211ull;
    hash = (hash ^ FRONT_PROBE(top, ic_y)[i]) * 1099511628211ull;
  }
  return hash | 1;
}

// every clock from the enable on, until the given number of clocks after the timing loop starts
static TimingTrace timing_trace(Bench& b, int64_t clocks_after_enable) {
  TimingTrace trace;
  b.power_on();
  if (!b.program()) b.sim.error("commit refused");
  b.enable();
  const int64_t limit = b.setup.acq_symbols / KB_SYMS;
  for (int64_t clock = 0; clock < limit; clock++) {
    b.sim.run_clk(1);
    Vkb_rx* top = b.sim.top();
    trace.words.push_back(FRONT_PROBE(top, ic_valid) ? ic_word_hash(top) : 0);
    trace.delay.push_back(int16_t(FRONT_PROBE(top, tr_farrow_mu)));
    trace.adc_words.push_back(b.sim.adc_words());
    if (trace.enable_clock < 0 && FRONT_PROBE(top, seq_tr_en)) trace.enable_clock = clock;
    if (trace.enable_clock >= 0 && clock >= trace.enable_clock + clocks_after_enable) break;
  }
  return trace;
}

// Two runs differ in one negated ADC word, sent while the loop runs. The loop delay is
// the time from the first interpolator input that differs to the first delay register that does.
static int tr_delay(int argc, char** argv, const Options& opt) {
  const Setup s = case_for(opt);
  const int64_t settle = 600;
  const int64_t span = 200;
  TimingTrace reference;
  {
    Bench b(argc, argv, opt, s);
    reference = timing_trace(b, settle + span);
  }
  Bench b(argc, argv, opt, s);
  if (reference.enable_clock < 0) {
    b.sim.error("timing loop never enabled");
    return b.sim.finish(opt.test);
  }
  const int64_t word = reference.adc_words[reference.enable_clock + settle];
  b.sim.invert_adc_word(word);
  const TimingTrace hit = timing_trace(b, settle + span);

  int64_t first_word = -1;
  int64_t first_delay = -1;
  const size_t length = std::min(reference.words.size(), hit.words.size());
  for (size_t c = 0; c < length; c++) {
    if (first_word < 0 && reference.words[c] != hit.words[c]) first_word = int64_t(c);
    if (first_delay < 0 && reference.delay[c] != hit.delay[c]) first_delay = int64_t(c);
  }
  if (hit.enable_clock != reference.enable_clock) b.sim.error("the two runs enable the loop on different clocks");
  if (first_word < 0 || first_delay < 0) {
    b.sim.error("the negated word changed " + std::string(first_word < 0 ? "no interpolator input" : "no delay"));
    return b.sim.finish(opt.test);
  }
  const int64_t measured = first_delay - first_word;
  b.sim.note("adc word " + std::to_string(word) + " negated, interpolator input differs on clock " +
             std::to_string(first_word) + ", delay register on clock " + std::to_string(first_delay) +
             ": timing loop delay " + std::to_string(measured) + " clocks, expected " +
             std::to_string(kTimingLoopDelay));
  if (measured != kTimingLoopDelay) b.sim.error("timing loop delay differs from the latency table");
  return b.sim.finish(opt.test);
}

// the timing loop at its largest legal gains on a link that reaches timing lock
static int tr_gain_max(int argc, char** argv, const Options& opt) {
  const Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  const int64_t observe = 32768;
  b.sim.set_watchdog(s.acq_symbols / KB_SYMS + observe + 20000);
  b.power_on();
  if (!b.program()) {
    b.sim.error("commit refused");
    return b.sim.finish(opt.test);
  }
  b.enable();
  Vkb_rx* top = b.sim.top();
  int64_t waited = 0;
  while (!FRONT_PROBE(top, tr_lock) && waited < s.acq_symbols / KB_SYMS) {
    b.sim.run_clk(16);
    waited += 16;
  }
  if (!FRONT_PROBE(top, tr_lock)) {
    b.sim.error("no timing lock within " + std::to_string(s.acq_symbols) + " symbols");
    return b.sim.finish(opt.test);
  }
  b.sim.note("timing lock " + std::to_string(waited) + " clocks after the enable");

  double sum = 0;
  double sum_abs = 0;
  int32_t peak = 0;
  int64_t unlocked = 0;
  int64_t limits = 0;
  int64_t disabled = 0;
  for (int64_t c = 0; c < observe; c++) {
    b.sim.run_clk(1);
    const int32_t delay = int16_t(FRONT_PROBE(top, tr_farrow_mu));
    sum += delay;
    sum_abs += std::abs(delay);
    peak = std::max(peak, std::abs(delay));
    unlocked += !FRONT_PROBE(top, tr_lock);
    limits += FRONT_PROBE(top, tr_farrow_sat);
    disabled += !FRONT_PROBE(top, seq_tr_en);
  }
  const double sample = 16384.0;
  const double ppm = std::ldexp(1.0, 32) * 1e-6;
  const double expected = -s.channel.sco_ppm / (1 + s.channel.sco_ppm * 1e-6) * ppm;
  char text[256];
  std::snprintf(text, sizeof text,
                "over %lld clocks: mean delay %.4f, mean absolute %.4f, peak %.4f samples, synth_word %d, mean %.0f "
                "(offset %.0f), %lld clocks unlocked, %lld limit pulses",
                (long long)observe, sum / observe / sample, sum_abs / observe / sample, peak / sample,
                b.sim.synth_word(), b.sim.synth_mean(), expected, (long long)unlocked, (long long)limits);
  b.sim.note(text);
  if (disabled) b.sim.error("the sequencer turned the timing loop off while it was observed");
  if (unlocked) b.sim.error("timing lock lost at the largest gains");
  if (limits) b.sim.error("delay limit or saturation at the largest gains");
  if (sum_abs / observe / sample > 0.05) b.sim.error("mean absolute delay above 0.05 sample");
  if (std::fabs(b.sim.synth_mean() - expected) > ppm) b.sim.error("mean synth_word more than 1 ppm from the clock offset");
  return b.sim.finish(opt.test);
}

// Each acquisition step ended by its own timeout. A commit sets the step's TO
// field to 1, so the step times out 65 clocks after it starts, and the same
// commit puts back the field of the step before. The phase step is left out,
// because on this link it ends in about 30 clocks.
static int seq_timeout(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  const std::pair<int, const char*> steps[] = {{2, "TO_CD"},   {4, "TO_TIMING"}, {5, "TO_CMA"},
                                               {6, "TO_FRAME"}, {7, "TO_FREQ"},   {9, "TO_SWITCH"}};
  b.sim.set_watchdog(9 * s.acq_symbols / KB_SYMS + 20000);
  b.power_on();
  b.sim.write(REG_IRQ_ENABLE, (1u << NUM_CAUSES) - 1);
  if (!b.program()) return b.sim.finish(opt.test);
  b.enable();

  const char* previous = nullptr;
  for (const auto& step : steps) {
    if (previous) b.setup.fields.erase(previous);
    b.setup.fields[step.second] = 1;
    previous = step.second;
    if (!b.program()) return b.sim.finish(opt.test);

    // the step is seen, then its timeout, then the return to dispersion
    const std::string name = b.seq_name(step.first);
    const uint64_t start = b.sim.clk_cycles();
    bool seen = false;
    bool timed_out = false;
    while (int64_t(b.sim.clk_cycles() - start) * KB_SYMS < s.acq_symbols) {
      b.sim.run_clk(16);
      const int seq = (b.status() >> STATUS_SEQ_LSB) & ((1 << STATUS_SEQ_W) - 1);
      if (seq == 10) {
        b.sim.error(name + ": tracking reached with TO of the step at 1");
        return b.sim.finish(opt.test);
      }
      if (!seen && (seq == step.first || (step.first == 2 && seq == 3))) {
        seen = true;
        b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);
        continue;
      }
      if (seen && ((b.sim.read(REG_IRQ_STATUS) >> CAUSE_TIMEOUT) & 1)) {
        timed_out = true;
        break;
      }
    }
    if (!timed_out) {
      b.sim.error(name + (seen ? ": no TIMEOUT cause" : ": step not reached"));
      return b.sim.finish(opt.test);
    }
    b.sim.note(name + ": timed out");
  }

  // acquisition completes once every TO is back at its reset value
  b.setup.fields.erase(previous);
  if (!b.program()) return b.sim.finish(opt.test);
  b.dec.forget_alignment();
  int64_t taken = 0;
  if (!b.wait_tracking(s.acq_symbols, &taken)) b.sim.error("no tracking after the timeouts were put back");
  else b.sim.note("tracking after " + std::to_string(taken) + " symbols");
  return b.sim.finish(opt.test);
}

// Causes of a loss in tracking, each made by a commit that the link cannot
// meet, then put back before the next acquisition. A superframe one word
// longer than the link mis-tags the pilots from the next training on, which
// ends tracking on pilot phase errors long before FS_MISS trainings are
// missed. The frame loss therefore comes with a PHERR_BOUND that no pilot
// can exceed.
static int track_loss(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  struct Breaker {
    const char* cause;
    const char* field;
    int64_t value;
    const char* second_field;
    int64_t second_value;
  };
  const Breaker breakers[] = {{"pilot phase error", "PHERR_BOUND", 0, nullptr, 0},
                              {"timing tone", "TONE_MIN", 65535, nullptr, 0},
                              {"pilot tags", "SF_WORDS", s.frame.sf_words + 1, nullptr, 0},
                              {"frame", "SF_WORDS", s.frame.sf_words + 1, "PHERR_BOUND", 65535}};
  b.sim.set_watchdog(5 * (s.acq_symbols + int64_t(s.frames + 6) * s.frame.sf_symbols()) / KB_SYMS + 20000);
  if (!bring_up(b, "cold start", nullptr)) return b.sim.finish(opt.test);

  for (const Breaker& breaker : breakers) {
    const std::string what = breaker.cause;
    b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);
    b.setup.fields[breaker.field] = breaker.value;
    if (breaker.second_field) b.setup.fields[breaker.second_field] = breaker.second_value;
    if (!b.program()) return b.sim.finish(opt.test);
    uint32_t irq = 0;
    for (int i = 0; i < 256 && !((irq >> CAUSE_LOSS) & 1); i++) {
      b.sim.run_clk(128);
      irq = b.sim.read(REG_IRQ_STATUS);
    }
    if (!((irq >> CAUSE_LOSS) & 1)) {
      b.sim.error(what + ": no LOSS cause");
      return b.sim.finish(opt.test);
    }
    b.sim.note(what + ": tracking lost");

    b.setup.fields.erase(breaker.field);
    if (breaker.second_field) b.setup.fields.erase(breaker.second_field);
    if (!b.program()) return b.sim.finish(opt.test);
    b.dec.forget_alignment();
    int64_t taken = 0;
    if (!b.wait_tracking(s.acq_symbols, &taken)) {
      b.sim.error(what + ": no tracking after the field was put back");
      return b.sim.finish(opt.test);
    }
    b.sim.note(what + ": tracking again after " + std::to_string(taken) + " symbols");
  }
  return b.sim.finish(opt.test);
}

// The phase step ended by its timeout. At the widest pilot spacing the phase
// search sees too few known symbols in the 65 clocks that TO_PHASE = 1 gives it.
// While timing holds its lock the first two timeouts return to CMA and the
// third restarts from dispersion, so three timeouts are followed.
static int phase_timeout(int argc, char** argv, const Options& opt) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  const int rounds = 3;
  const int max_returns = 2;
  b.sim.set_watchdog((rounds + 3) * (s.acq_symbols + int64_t(s.frames + 6) * s.frame.sf_symbols()) / KB_SYMS +
                     20000);
  b.power_on();
  b.sim.write(REG_IRQ_ENABLE, (1u << NUM_CAUSES) - 1);
  b.setup.fields["TO_PHASE"] = 1;
  if (!b.program()) return b.sim.finish(opt.test);
  b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);
  b.enable();

  int returns = 0;
  for (int round = 1; round <= rounds; round++) {
    const std::string p = "timeout " + std::to_string(round) + ": ";

    // the phase step is entered, and the next change of state is the restart
    const uint64_t start = b.sim.clk_cycles();
    uint64_t phase_seen = 0;
    uint64_t phase_left = 0;
    uint32_t restarts = 0;
    uint32_t irq = 0;
    uint32_t last_phase_status = 0;
    int after = -1;
    while (int64_t(b.sim.clk_cycles() - start) * KB_SYMS < s.acq_symbols) {
      b.sim.run_clk(16);
      const uint32_t st = b.status();
      const int seq = (st >> STATUS_SEQ_LSB) & ((1 << STATUS_SEQ_W) - 1);
      if (seq == 9 || seq == 10) {
        b.sim.error(p + "the phase step completed with TO_PHASE = 1");
        return b.sim.finish(opt.test);
      }
      if (!phase_seen && seq == 8) {
        phase_seen = b.sim.clk_cycles();
        last_phase_status = st;
        restarts = b.sim.read(REG_MON_ACQ) >> 16;
        continue;
      }
      if (phase_seen && seq == 8) last_phase_status = st;
      if (phase_seen && seq != 8) {
        phase_left = b.sim.clk_cycles();
        after = seq;
        irq = wait_cause(b, CAUSE_TIMEOUT, 8);
        break;
      }
    }
    if (!phase_seen || !phase_left) {
      b.sim.error(p + (phase_seen ? "the phase step did not end" : "the phase step was not reached"));
      return b.sim.finish(opt.test);
    }
    const int64_t lasted = int64_t(phase_left - phase_seen);
    b.sim.note(p + "phase step seen for " + std::to_string(lasted) + " clocks, then " + b.seq_name(after));

    // TO x 64 + 1 clocks, seen through status reads about 30 clocks apart
    if (lasted < 65 - 48 || lasted > 65 + 96) b.sim.error(p + "the phase step did not last 65 clocks");

    // return to CMA while timing holds, dispersion after two returns. A
    // restart to dispersion resets the timing loop, so TR_LOCK is taken from
    // the last poll in the phase step.
    const bool lock_before = (last_phase_status >> STATUS_TR_LOCK) & 1;
    const bool to_cma = after == 5;
    const bool to_dispersion = after == 2 || after == 3;
    const bool expect_cma = lock_before && returns < max_returns;
    if (!to_cma && !to_dispersion)
      b.sim.error(p + "the sequencer went to " + b.seq_name(after) + ", neither CMA nor dispersion");
    else if (to_cma != expect_cma)
      b.sim.error(p + "the sequencer went to " + b.seq_name(after) + " after " + std::to_string(returns) +
                  " returns to CMA with TR_LOCK " + (lock_before ? "high" : "low") + ", expected " +
                  (expect_cma ? "CMA" : "dispersion"));
    returns = to_cma ? returns + 1 : 0;

    if (!((irq >> CAUSE_TIMEOUT) & 1)) b.sim.error(p + "TIMEOUT cause not raised, IRQ_STATUS " + hex(irq));
    if (irq & ((1u << CAUSE_LOSS) | (1u << CAUSE_LOCK)))
      b.sim.error(p + "LOSS or LOCK raised by a timeout in acquisition, IRQ_STATUS " + hex(irq));
    if (!irq_within(b, true, 8)) b.sim.error(p + "irq not raised by TIMEOUT");
    uint32_t restarts_after = restarts;
    for (int i = 0; i < 8 && restarts_after == restarts; i++) restarts_after = b.sim.read(REG_MON_ACQ) >> 16;
    if (restarts_after != restarts + 1)
      b.sim.error(p + "MON_ACQ restarts went from " + std::to_string(restarts) + " to " +
                  std::to_string(restarts_after));
    b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);
  }

  // the reset timeout lets the same link reach tracking
  b.setup.fields.erase("TO_PHASE");
  if (!b.program()) return b.sim.finish(opt.test);
  b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);
  b.dec.forget_alignment();
  int64_t taken = 0;
  if (!b.wait_tracking(s.acq_symbols, &taken)) {
    b.sim.error("no tracking after TO_PHASE was put back");
    return b.sim.finish(opt.test);
  }
  b.sim.note("tracking after " + std::to_string(taken) + " symbols");
  b.sim.write(REG_CTRL, (1u << CTRL_ENABLE) | (1u << CTRL_MON_CLEAR));
  measure(b, "tracking", s.frames, true);
  check_tracking_status(b, "tracking");
  const uint32_t irq = b.sim.read(REG_IRQ_STATUS);
  if (!((irq >> CAUSE_LOCK) & 1)) b.sim.error("LOCK cause not set on reaching tracking");
  return b.sim.finish(opt.test);
}

// A loss in tracking made by a commit. For the timing lock the commit holds
// the timing loops still with their smallest gains, which the loop rules
// allow, and the clock offset then steps by 2 ppm, so the timing phase turns
// until the coherent mean drops tr_lock. For the tap centre the commit sets
// CENTER_WIN to 1. On this link the taps settle with their centroid about
// 1.3 taps early, inside the centring dead band but outside that window.
static const std::pair<const char*, int64_t> kTimingHeld[] = {{"TR_KP", 17}, {"TR_KI", 24}, {"SYN_KP", 13},
                                                               {"SYN_KI", 24}};

static int loss_by_commit(int argc, char** argv, const Options& opt, bool center) {
  Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  const double step_ppm = 2;
  const uint64_t loss_budget = center ? 8192 : 60000;
  b.sim.set_watchdog(2 * (s.acq_symbols + int64_t(s.frames + 6) * s.frame.sf_symbols()) / KB_SYMS + loss_budget +
                     20000);
  if (!bring_up(b, "cold start", nullptr)) return b.sim.finish(opt.test);
  if (!measure(b, "before the commit", s.frames, true)) return b.sim.finish(opt.test);

  b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);
  const uint32_t restarts = b.sim.read(REG_MON_ACQ) >> 16;
  const std::string p = center ? "centre fault: " : "timing lock: ";
  uint32_t st = b.status();
  uint32_t irq = 0;
  uint64_t start = 0;
  if (center) {
    b.setup.fields["CENTER_WIN"] = 1;
    if (!b.program()) return b.sim.finish(opt.test);
    start = b.sim.clk_cycles();
    b.sim.note("CENTER_WIN 1 promoted");
  } else {
    // the held loops alone must not end tracking
    for (const auto& field : kTimingHeld) b.setup.fields[field.first] = field.second;
    if (!b.program()) return b.sim.finish(opt.test);
    b.sim.run_clk(2048);
    st = b.status();
    irq = b.sim.read(REG_IRQ_STATUS);
    if (!((st >> STATUS_TRACKING) & 1) || ((irq >> CAUSE_LOSS) & 1)) {
      b.sim.error(p + "tracking lost with the timing loops held, before the step, STATUS " + hex(st));
      return b.sim.finish(opt.test);
    }
    char text[96];
    std::snprintf(text, sizeof text, "timing loops held, clock offset stepped by %+.1f ppm", step_ppm);
    b.sim.note(text);
    start = b.sim.clk_cycles();
    b.ch.set_sco_ppm(s.channel.sco_ppm + step_ppm);
  }

  // wait for the loss, keeping the status of the poll before it
  uint32_t before = st;
  while (!((irq >> CAUSE_LOSS) & 1) && b.sim.clk_cycles() - start < loss_budget) {
    before = st;
    b.sim.run_clk(128);
    st = b.status();
    irq = b.sim.read(REG_IRQ_STATUS);
  }
  if (!((irq >> CAUSE_LOSS) & 1)) {
    b.sim.error(p + "no LOSS cause within " + std::to_string(loss_budget) + " clocks");
    print_monitors(b);
    return b.sim.finish(opt.test);
  }
  b.sim.note("LOSS seen " + std::to_string(b.sim.clk_cycles() - start) + " clocks after the " +
             (center ? "promotion" : "step") + ", STATUS before " + hex(before) + ", IRQ_STATUS " + hex(irq));

  // every other rule still held the link up to the loss
  for (int bit : {STATUS_TRACKING, STATUS_FS_LOCK, STATUS_CPR_LOCK})
    if (!((before >> bit) & 1))
      b.sim.error(p + "flag " + std::to_string(bit) + " low before the loss, STATUS " + hex(before));
  if (irq & ((1u << CAUSE_UNDERRUN) | (1u << CAUSE_TIMEOUT)))
    b.sim.error(p + "UNDERRUN or TIMEOUT raised, IRQ_STATUS " + hex(irq));
  irq = wait_cause(b, CAUSE_CENTER, center ? 8 : 2);
  if (((irq >> CAUSE_CENTER) & 1) != center)
    b.sim.error(p + "CENTER cause " + (center ? "not raised" : "raised") + ", IRQ_STATUS " + hex(irq));
  st = b.status();
  if (((st >> STATUS_CENTER_FAULT) & 1) != center)
    b.sim.error(p + "STATUS.CENTER_FAULT " + std::to_string((st >> STATUS_CENTER_FAULT) & 1) + " after the loss");
  if ((st >> STATUS_TRACKING) & 1) b.sim.error(p + "still tracking after the loss");
  uint32_t restarts_after = restarts;
  for (int i = 0; i < 8 && restarts_after == restarts; i++) restarts_after = b.sim.read(REG_MON_ACQ) >> 16;
  if (restarts_after != restarts + 1)
    b.sim.error(p + "MON_ACQ restarts went from " + std::to_string(restarts) + " to " + std::to_string(restarts_after));
  if (!irq_within(b, true, 8)) b.sim.error(p + "irq not raised by LOSS");

  // the fields and the clock come back, and the same link tracks again
  b.ch.set_sco_ppm(s.channel.sco_ppm);
  b.setup.fields.erase("CENTER_WIN");
  for (const auto& field : kTimingHeld) b.setup.fields.erase(field.first);
  if (!b.program()) return b.sim.finish(opt.test);
  b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);
  b.sim.mark_llr();
  b.dec.forget_alignment();
  int64_t taken = 0;
  if (!b.wait_tracking(s.acq_symbols, &taken)) {
    b.sim.error(p + "no tracking after the loss");
    return b.sim.finish(opt.test);
  }
  const uint64_t first_new = b.sim.first_llr_after_mark();
  if (first_new && first_new < b.last_not_tracking)
    b.sim.error(p + "llr words while re-acquiring, the first at clock " + std::to_string(first_new));
  b.sim.note("tracking again after " + std::to_string(taken) + " symbols");
  st = b.status();
  if ((st >> STATUS_CENTER_FAULT) & 1) b.sim.error(p + "STATUS.CENTER_FAULT still set in tracking");
  b.sim.write(REG_CTRL, (1u << CTRL_ENABLE) | (1u << CTRL_MON_CLEAR));
  measure(b, "after the loss", s.frames, true);
  check_tracking_status(b, "after the loss");
  return b.sim.finish(opt.test);
}

static int timing_loss(int argc, char** argv, const Options& opt) { return loss_by_commit(argc, argv, opt, false); }
static int center_loss(int argc, char** argv, const Options& opt) { return loss_by_commit(argc, argv, opt, true); }

// DP-QPSK under SOP rotation at the reset setting, one cold start per seed

static void note_eq_setting(Bench& b, const std::string& phase) {
  const uint32_t eq = b.sim.read(REG_EQ);
  const uint32_t mask = (1u << F_EQ_SHIFT_W) - 1;
  b.sim.note(phase + ": EQ " + hex(eq) + ", MU " + std::to_string((eq >> F_MU_LSB) & mask) + ", MU_DD " +
             std::to_string((eq >> F_MU_DD_LSB) & mask) + ", NU " + std::to_string((eq >> F_NU_LSB) & mask));
}

static bool sop_hold_run(int argc, char** argv, const Options& opt, const std::string& phase) {
  const Setup s = case_for(opt);
  Bench b(argc, argv, opt, s);
  if (!s.fields.empty()) {
    b.sim.error(phase + ": the case sets " + s.fields.begin()->first + ", but this test runs at the reset values");
    return b.sim.finish(phase) == 0;
  }
  b.sim.set_watchdog((s.acq_symbols + int64_t(s.frames + 6) * s.frame.sf_symbols()) / KB_SYMS + 20000);
  try {
    if (!bring_up(b, phase.c_str(), nullptr)) return b.sim.finish(phase) == 0;
    note_eq_setting(b, phase);
    b.sim.write(REG_IRQ_STATUS, (1u << NUM_CAUSES) - 1);
    b.dec.clear_stats();

    // poll until the superframes are decoded, and stop at the first drop
    const std::string p = phase + ": ";
    const uint64_t entry = b.sim.clk_cycles();
    const int64_t budget = int64_t(s.frames + 3) * s.frame.sf_symbols() / KB_SYMS;
    bool held = true;
    while (b.dec.frames.size() < size_t(s.frames)) {
      if (int64_t(b.sim.clk_cycles() - entry) > budget) {
        b.sim.error(p + "fewer than " + std::to_string(s.frames) + " decoded superframes");
        held = false;
        break;
      }
      b.sim.run_clk(128);
      const uint32_t st = b.status();
      bool all = (st >> STATUS_TRACKING) & 1;
      for (int bit : kLockFlags) all = all && ((st >> bit) & 1);
      if (!all) {
        b.sim.error(p + "tracking or a lock flag dropped " + std::to_string(b.sim.clk_cycles() - entry) +
                    " clocks after tracking was seen, after " + std::to_string(b.dec.frames.size()) +
                    " superframes, STATUS " + hex(st) + ", IRQ_STATUS " + hex(b.sim.read(REG_IRQ_STATUS)));
        held = false;
        break;
      }
    }
    const uint32_t irq = b.sim.read(REG_IRQ_STATUS);
    if ((irq >> CAUSE_LOSS) & 1) b.sim.error(p + "LOSS cause raised after tracking was entered");
    const uint32_t acq = b.sim.read(REG_MON_ACQ);
    if (acq >> 16) b.sim.error(p + "MON_ACQ counts " + std::to_string(acq >> 16) + " restarts after tracking was entered");
    if ((acq & 0xffff) != 0) b.sim.error(p + "MON_ACQ counts a new entry into tracking");
    b.sim.note(p + "IRQ_STATUS " + hex(irq) + ", MON_ACQ " + hex(acq));

    frames_consecutive(b, phase.c_str());
    for (auto& f : b.dec.frames)
      if (double(f.errors) / f.bits > 0.1)
        b.sim.error(p + "superframe " + std::to_string(f.index) + " has " + std::to_string(f.errors) +
                    " bit errors, an uncorrected slip");
    b.check_stream(phase.c_str(), true);
    if (b.dec.bits) {
      const double effective = theory_esn0_db(s.frame.format, std::max(b.dec.ber(), 1e-9));
      char text[160];
      std::snprintf(text, sizeof text, "%seffective Es/N0 %.2f dB from the bit errors, %.2f dB below the link", p.c_str(),
                    effective, s.channel.esn0_db - effective);
      b.sim.note(text);
    }
    if (held) check_tracking_status(b, phase.c_str());
    print_monitors(b);
  } catch (const Watchdog&) {
    b.sim.error(phase + ": watchdog");
  }
  return b.sim.finish(phase) == 0;
}

static int sop_hold(int argc, char** argv, const Options& opt, int runs) {
  int failures = 0;
  for (int run = 0; run < runs; run++) {
    Options o = opt;
    o.seed = opt.seed + run;
    const std::string phase = "seed " + std::to_string(o.seed);
    failures += !sop_hold_run(argc, argv, o, phase);
  }
  std::printf("%d of %d runs failed\n", failures, runs);
  std::printf("%s %s\n", failures ? "FAIL" : "PASS", opt.test.c_str());
  return failures ? 1 : 0;
}

static std::map<std::string, TestFn> make_table() {
  std::map<std::string, TestFn> table = {
      {"apb_reset", apb_reset},       {"apb_rw", apb_rw},         {"apb_commit", apb_commit},
      {"apb_irq", apb_irq},           {"acq_qpsk", acq_qpsk},     {"reset_core", reset_core},
      {"reset_reg", reset_reg},       {"underrun", underrun},     {"track_observe", track_observe},
      {"format_change", format_change}, {"acq_trials", acq_trials}, {"tracking", tracking},
      {"restart", restart},           {"ladder", ladder},         {"sop_track", sop_track},
      {"reset_ports", reset_ports},   {"reset_dr5", reset_dr5},   {"reg_monitors", reg_monitors},   {"reg_rules", reg_rules},
      {"reg_fields", reg_fields},     {"acq_target", acq_target}, {"mon_slips", mon_slips},
      {"awgn", awgn},
      {"slip_last_pilot", slip_last_pilot},
      {"mon_fo", mon_sweep},          {"mon_snr", mon_sweep},     {"mon_ber", mon_sweep},
      {"mon_dgd", mon_sweep},         {"cd_scan", mon_sweep},     {"mon_synth", mon_sweep},
      {"mon_cd", mon_sweep},
      {"cd_sign", cd_sign},           {"cd_sign_restart", cd_sign_restart}, {"cd_scan_acc", cd_scan_acc},
      {"mon_cd_scan", mon_cd_scan},
      {"span_dgd", span_dgd},         {"tracking_sweep", tracking_sweep}, {"slip_run", slip_run},
      {"sop_rotation", sop_rotation}, {"snr_floor", snr_floor},
      {"tr_delay", tr_delay},         {"tr_gain_max", tr_gain_max},
      {"dd_loop", dd_loop},           {"ea_stable", ea_stable},
      {"seq_timeout", seq_timeout},   {"track_loss", track_loss},
      {"phase_timeout", phase_timeout}, {"timing_loss", timing_loss}, {"center_loss", center_loss},
  };

  // reset_<domain>_<acq|track>
  for (int kind : {RESET_CORE, RESET_REG, RESET_BOTH})
    for (bool tracking : {false, true}) {
      const char* domain = kind == RESET_CORE ? "core" : kind == RESET_REG ? "reg" : "both";
      table[std::string("reset_") + domain + (tracking ? "_track" : "_acq")] =
          [kind, tracking](int argc, char** argv, const Options& o) {
            return reset_traffic(argc, argv, o, kind, tracking);
          };
    }

  table["sop_hold"] = [](int argc, char** argv, const Options& o) { return sop_hold(argc, argv, o, 1); };
  table["sop_hold_seeds"] = [](int argc, char** argv, const Options& o) { return sop_hold(argc, argv, o, 4); };
  return table;
}

const std::map<std::string, TestFn>& test_table() {
  static const std::map<std::string, TestFn> table = make_table();
  return table;
}

}  // namespace kb
