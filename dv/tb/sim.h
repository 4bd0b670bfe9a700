#pragma once

#include <cstdint>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vkb_rx.h"
#include "channel.h"
#include "compare.h"
#include "decoder.h"
#include "kb_params.h"
#include "snr_trace.h"
#include "verilated.h"

#ifndef KB_SYMS
#define KB_SYMS 32
#endif

namespace kb {

struct Watchdog : std::runtime_error {
  Watchdog() : std::runtime_error("watchdog") {}
};

struct ApbResult {
  uint32_t rdata = 0;
  bool slverr = false;
  int wait_states = 0;
  bool timeout = false;
};

class Sim {
 public:
  Sim(int argc, char** argv, uint64_t pclk_period_ps);
  ~Sim();

  // stimulus and checkers hooked to the core clock
  void attach(Transmitter* tx, Channel* ch, Decoder* dec);

  void run_clk(uint64_t cycles);
  void run_pclk(uint64_t cycles);
  void step();

  void core_reset(bool asserted);
  void reg_reset(bool asserted);
  void drop_adc_words(int count) { drop_words_ = count; }
  // negate every lane of one ADC word, counted from the first word sent
  void invert_adc_word(int64_t index) { invert_word_ = index; }
  void set_adc(bool on) { adc_on_ = on; }

  ApbResult apb(bool write, uint32_t addr, uint32_t wdata = 0, uint32_t strb = 0xf, uint32_t prot = 0);
  uint32_t read(uint32_t addr);
  bool write(uint32_t addr, uint32_t data, uint32_t strb = 0xf);

  void error(const std::string& what);
  void note(const std::string& what);
  bool failed() const { return !errors_.empty(); }
  bool watchdog() const { return watchdog_hit_; }
  void set_watchdog(uint64_t clk_cycles) { watchdog_limit_ = clk_cycles; }
  int finish(const std::string& name);

  uint64_t clk_cycles() const { return clk_cycles_; }
  uint64_t pclk_cycles() const { return pclk_cycles_; }
  uint64_t llr_words() const { return llr_words_; }
  uint64_t last_llr_cycle() const { return last_llr_cycle_; }
  // cycle of the first llr word after mark_llr(), 0 while none has come
  void mark_llr() { llr_marked_ = true; first_llr_after_mark_ = 0; }
  uint64_t first_llr_after_mark() const { return first_llr_after_mark_; }
  uint64_t adc_words() const { return adc_words_; }
  int32_t synth_word() const { return synth_word_; }
  uint64_t synth_updates() const { return synth_updates_; }
  // mean of the last 256 words (4096 clocks), or of those delivered after update number since
  double synth_mean(uint64_t since = 0) const;
  bool synth_recent(int32_t value, size_t words) const;
  bool core_in_reset() const { return !core_rst_n_; }

  Vkb_rx* top() { return top_; }
  SnrTrace* snr_trace() { return snr_.get(); }
  void start_snr_trace() { if (!snr_) snr_.reset(new SnrTrace(KB_SYMS)); }

 private:
  void clk_rise();
  void clk_sample();
  void pclk_rise();
  void drive_adc();

  std::unique_ptr<VerilatedContext> ctx_;
  Vkb_rx* top_ = nullptr;
  uint64_t now_ = 0;
  uint64_t clk_half_ = 1302;
  uint64_t pclk_half_ = 5000;
  uint64_t next_clk_ = 0;
  uint64_t next_pclk_ = 0;
  uint64_t clk_cycles_ = 0;
  uint64_t pclk_cycles_ = 0;
  uint64_t watchdog_limit_ = 0;
  bool watchdog_hit_ = false;

  Transmitter* tx_ = nullptr;
  Channel* ch_ = nullptr;
  Decoder* dec_ = nullptr;
  bool adc_on_ = true;
  int drop_words_ = 0;
  int64_t invert_word_ = -1;
  uint64_t adc_words_ = 0;
  std::vector<int8_t> lane_buf_[4];

  bool core_rst_n_ = true;
  double synth_lag_ = 0;
  int32_t synth_word_ = 0;
  int32_t synth_latched_ = 0;
  uint64_t synth_updates_ = 0;
  std::vector<int32_t> synth_history_;
  uint64_t llr_words_ = 0;
  uint64_t last_llr_cycle_ = 0;
  bool llr_marked_ = false;
  uint64_t first_llr_after_mark_ = 0;
  uint64_t reset_release_cycle_ = 0;
  std::vector<int8_t> llr_buf_;

  // apb requester state
  int apb_phase_ = 0;
  bool apb_done_ = false;
  ApbResult apb_result_;

  CompareList compares_;
  std::unique_ptr<SnrTrace> snr_;
  uint64_t synth_trace_ = 0;

  std::vector<std::string> errors_;
};

}  // namespace kb
