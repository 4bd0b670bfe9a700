#include "bench.h"

#include <cmath>
#include <cstdio>
#include <fstream>
#include <sstream>
#include <stdexcept>

namespace kb {

using namespace vh;

static int parse_format(const std::string& s) {
  if (s == "qpsk") return FMT_QPSK;
  if (s == "16qam") return FMT_QAM16;
  if (s == "64qam") return FMT_QAM64;
  throw std::runtime_error("unknown format " + s);
}

Setup load_case(const std::string& path, int syms, uint64_t seed) {
  Setup s;
  s.frame.syms = syms;
  s.channel.baud = syms * 384e6;
  s.channel.seed = seed;
  if (path.empty()) return s;
  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot open case file " + path);
  std::string line;
  while (std::getline(in, line)) {
    auto hash = line.find('#');
    if (hash != std::string::npos) line.erase(hash);
    std::istringstream ls(line);
    std::string key;
    if (!(ls >> key)) continue;
    ChannelConfig& c = s.channel;
    if (key == "format") {
      std::string v;
      ls >> v;
      s.frame.format = parse_format(v);
    } else if (key == "change_format") {
      std::string v;
      ls >> v;
      s.change_format = parse_format(v);
    } else if (key == "cd_psnm") ls >> c.cd_psnm;
    else if (key == "dgd_symbols") ls >> c.dgd_symbols;
    else if (key == "fo_hz") ls >> c.fo_hz;
    else if (key == "sco_ppm") ls >> c.sco_ppm;
    else if (key == "sample_phase") ls >> c.sample_phase;
    else if (key == "esn0_db") ls >> c.esn0_db;
    else if (key == "sop_rate") ls >> c.sop_rate;
    else if (key == "linewidth") ls >> c.linewidth;
    else if (key == "adc_rms") ls >> c.adc_rms;
    else if (key == "random_sop") ls >> c.random_sop;
    else if (key == "swap_xy") ls >> c.swap_xy;
    else if (key == "invert") ls >> c.invert;
    else if (key == "invert_y") ls >> c.invert_y;
    else if (key == "iq_gain_db") ls >> c.iq_gain_db[0] >> c.iq_gain_db[1];
    else if (key == "iq_phase_deg") ls >> c.iq_phase_deg[0] >> c.iq_phase_deg[1];
    else if (key == "cd_unknown") ls >> s.cd_unknown;
    else if (key == "skew_int") ls >> c.skew_int[0] >> c.skew_int[1] >> c.skew_int[2] >> c.skew_int[3];
    else if (key == "skew_frac") ls >> c.skew_frac[0] >> c.skew_frac[1] >> c.skew_frac[2] >> c.skew_frac[3];
    else if (key == "sf_words") ls >> s.frame.sf_words;
    else if (key == "train_words") ls >> s.frame.train_words;
    else if (key == "pilot_k") ls >> s.frame.pilot_k;
    else if (key == "frames") ls >> s.frames;
    else if (key == "acq_symbols") ls >> s.acq_symbols;
    else if (key == "penalty_db") ls >> s.penalty_db;
    else if (key == "max_errors") ls >> s.max_errors;
    else if (key == "field") {
      std::string name;
      int64_t v;
      ls >> name >> v;
      s.fields[name] = v;
    } else if (key == "plusarg") {
      std::string v;
      ls >> v;
      s.plusargs.push_back(v);
    } else if (key == "adc_levels") {
      double v;
      while (ls >> v) s.adc_levels.push_back(v);
      if (s.adc_levels.empty()) throw std::runtime_error("adc_levels without values in " + path);
      ls.clear();
    } else if (key == "fo_draw_hz") ls >> s.fo_draw_hz;
    else if (key == "sco_draw_sign") ls >> s.sco_draw_sign;
    else if (key == "sample_phase_draw") ls >> s.sample_phase_draw;
    else if (key == "cd_draw_psnm") ls >> s.cd_draw_psnm;
    else if (key == "draws") ls >> s.draws;
    else if (key == "sweep") {
      ls >> s.sweep;
      double v;
      while (ls >> v) s.sweep_values.push_back(v);
      if (s.sweep_values.empty()) throw std::runtime_error("sweep without values in " + path);
      ls.clear();
    } else {
      throw std::runtime_error("unknown case key " + key);
    }
    if (ls.fail()) throw std::runtime_error("bad value for " + key + " in " + path);
  }
  if (s.channel.sample_phase < 0 || s.channel.sample_phase > 1)
    throw std::runtime_error("sample_phase outside 0 to 1 in " + path);
  return s;
}

Bench::Bench(int argc, char** argv, const Options& opt, const Setup& s)
    : setup(s),
      sim(argc, argv, opt.pclk_ps),
      tx(s.frame, opt.seed * 7919 + 17),
      ch(s.channel, tx),
      dec(tx, KB_SYMS),
      regs(KB_SYMS),
      trace(opt.trace) {
  sim.attach(&tx, &ch, &dec);
  dec.clear_stats();
}

void Bench::power_on() {
  sim.core_reset(true);
  sim.reg_reset(true);
  sim.run_clk(24);
  sim.reg_reset(false);
  sim.run_clk(5);
  sim.core_reset(false);
  sim.run_clk(24);

  // the register side re-sends the committed set after every core reset
  for (int i = 0; i < 400; i++) {
    uint32_t st = sim.read(REG_STATUS);
    if (!((st >> STATUS_COMMIT_BUSY) & 1) && ((st >> STATUS_CFG_VALID) & 1)) return;
  }
  sim.error("no configuration in the core 400 reads after power-on");
}

uint32_t Bench::status() {
  uint32_t st = sim.read(REG_STATUS);
  int seq = (st >> STATUS_SEQ_LSB) & ((1 << STATUS_SEQ_W) - 1);
  if (seq != last_seq) {
    char buf[64];
    std::snprintf(buf, sizeof buf, "sequencer %s, status 0x%08x", seq_name(seq).c_str(), st);
    sim.note(buf);
    seq_changes.push_back({sim.clk_cycles(), seq});
    last_seq = seq;
  }
  return st;
}

std::string Bench::seq_name(int state) const {
  static const char* names[] = {"IDLE", "WAIT_CFG", "CD_POS", "CD_NEG", "TIMING", "CMA",
                                "FRAME", "FREQ", "PHASE", "SWITCH", "TRACK"};
  return state >= 0 && state <= 10 ? names[state] : "state" + std::to_string(state);
}

bool Bench::program(bool commit_and_wait) {
  std::map<std::string, int64_t> values;
  for (const FieldSpec& f : regs.fields()) values[f.name] = f.reset;
  values["FORMAT"] = setup.frame.format;
  values["SF_WORDS"] = setup.frame.sf_words;
  values["TRAIN_WORDS"] = setup.frame.train_words;
  values["PILOT_K"] = setup.frame.pilot_k;
  values["CD_PSNM"] = setup.cd_unknown ? 0 : std::lround(setup.channel.cd_psnm);
  values["SCAN"] = setup.cd_unknown;
  int skew_max = 0;
  for (int l = 0; l < 4; l++) skew_max = std::max(skew_max, setup.channel.skew_int[l]);
  const char* lanes[4] = {"XI", "XQ", "YI", "YQ"};
  for (int l = 0; l < 4; l++) values[std::string("SKEW_INT_") + lanes[l]] = skew_max - setup.channel.skew_int[l];
  for (auto& kv : setup.fields) {
    if (!values.count(kv.first)) throw std::runtime_error("unknown field " + kv.first);
    values[kv.first] = kv.second;
  }

  std::map<uint32_t, uint32_t> words;
  for (const FieldSpec& f : regs.fields()) {
    uint32_t mask = (1u << f.width) - 1;
    words[f.addr] |= (uint32_t(values[f.name]) & mask) << f.lsb;
  }
  bool ok = true;
  // registers that already hold their word are not written
  for (auto& kv : words) {
    if (regs.read(kv.first) == kv.second) continue;
    bool expect_err = regs.write(kv.first, kv.second, 0xf);
    if (expect_err) throw std::runtime_error("case file sets a field out of its range");
    if (!sim.write(kv.first, kv.second)) {
      char buf[80];
      std::snprintf(buf, sizeof buf, "PSLVERR on in-range write of 0x%03x = 0x%08x", kv.first, kv.second);
      sim.error(buf);
      ok = false;
    }
  }
  if (commit_and_wait) ok = commit() && ok;
  return ok;
}

bool Bench::commit_idle() {
  for (int i = 0; i < 400; i++) {
    if (!((sim.read(REG_STATUS) >> STATUS_COMMIT_BUSY) & 1)) return true;
  }
  return false;
}

bool Bench::commit() {
  // after a core reset the register side re-sends the committed set on its own
  commit_idle();
  uint32_t ctrl = (regs.ctrl_enable << CTRL_ENABLE) | (1u << CTRL_COMMIT);
  if (!sim.write(REG_CTRL, ctrl)) {
    sim.error("commit refused with PSLVERR while COMMIT_BUSY was clear");
    return false;
  }
  if (commit_idle()) return true;
  sim.error("STATUS.COMMIT_BUSY still set 400 reads after a commit");
  return false;
}

bool Bench::enable() {
  regs.ctrl_enable = 1;
  enable_cycle = sim.clk_cycles();
  return sim.write(REG_CTRL, 1u << CTRL_ENABLE);
}

bool Bench::wait_tracking(int64_t budget_symbols, int64_t* symbols_taken) {
  const uint64_t start = sim.clk_cycles();
  while (int64_t(sim.clk_cycles() - start) * KB_SYMS < budget_symbols) {
    sim.run_clk(128);
    if (trace && (sim.clk_cycles() - start) % trace < 128) {
      char buf[160];
      std::snprintf(buf, sizeof buf, "status 0x%08x irq 0x%03x tone %d synth %d farrow %d fo %d snr %d",
                    sim.read(REG_STATUS), sim.read(REG_IRQ_STATUS),
                    int32_t(sim.read(REG_MON_TONE)), int32_t(sim.read(REG_MON_SYNTH)),
                    int32_t(sim.read(REG_MON_FARROW)), int32_t(sim.read(REG_MON_FO)), int32_t(sim.read(REG_MON_SNR)));
      sim.note(buf);
    }
    const uint64_t polled = sim.clk_cycles();
    if (!((status() >> STATUS_TRACKING) & 1)) {
      last_not_tracking = polled;
    } else {
      if (symbols_taken) *symbols_taken = int64_t(sim.clk_cycles() - start) * KB_SYMS;
      tracking_update = sim.synth_updates();
      return true;
    }
  }
  return false;
}

bool Bench::wait_frames(int frames, int64_t budget_symbols) {
  const uint64_t start = sim.clk_cycles();
  const size_t target = dec.frames.size() + frames;
  while (dec.frames.size() < target) {
    if (int64_t(sim.clk_cycles() - start) * KB_SYMS > budget_symbols) return false;
    sim.run_clk(256);
  }
  return true;
}

bool Bench::check_stream(const char* phase, bool check_ber) {
  bool ok = true;
  char buf[256];
  std::snprintf(buf, sizeof buf,
                "%s: %zu frames, %lld bits, %lld errors (ber %.3e), zero llrs %lld, framing %lld, pad %lld, "
                "unmatched %lld, realigned %lld, headless words %lld",
                phase, dec.frames.size(), (long long)dec.bits, (long long)dec.errors, dec.ber(),
                (long long)dec.zero_llrs, (long long)dec.framing_errors, (long long)dec.pad_errors,
                (long long)dec.unmatched, (long long)dec.realigned, (long long)dec.headless_words);
  sim.note(buf);
  if (dec.framing_errors || dec.pad_errors || dec.unmatched || dec.realigned) {
    sim.error(std::string(phase) + ": llr stream framing, padding or alignment errors");
    ok = false;
  }
  if (check_ber) {
    const int fmt = setup.frame.format;
    const double bound = theory_ber(fmt, setup.channel.esn0_db - setup.penalty_db);
    std::snprintf(buf, sizeof buf, "%s: ber %.3e, theory %.3e, bound %.3e (%.2f dB penalty)", phase, dec.ber(),
                  theory_ber(fmt, setup.channel.esn0_db), bound, setup.penalty_db);
    sim.note(buf);
    if (dec.bits == 0 || dec.ber() > bound) {
      sim.error(std::string(phase) + ": ber above its bound");
      ok = false;
    }
    if (setup.max_errors >= 0 && dec.errors > setup.max_errors) {
      sim.error(std::string(phase) + ": more bit errors than the case allows");
      ok = false;
    }
  }
  return ok;
}

}  // namespace kb
