#include "sim.h"

#include <algorithm>
#include <cerrno>
#include <cmath>
#include <cstdio>
#include <stdexcept>

#include "Vkb_rx___024root.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace kb {

static const int kSynthLag = 64;
static const size_t kSynthMeanWords = 256;

Sim::Sim(int argc, char** argv, uint64_t pclk_period_ps) : ctx_(new VerilatedContext) {
  // Verilator reads errno after its strtoull without clearing it first, so an ERANGE left by the
  // previous run's arithmetic would refuse +verilator+rand+reset+2 on the next context
  errno = 0;
  ctx_->commandArgs(argc, argv);
  ctx_->fatalOnError(false);
  top_ = new Vkb_rx(ctx_.get());
  pclk_half_ = pclk_period_ps / 2;
  next_clk_ = clk_half_;
  next_pclk_ = pclk_half_ + 331;
  for (auto& b : lane_buf_) b.assign(2 * KB_SYMS, 0);
  const std::string compare = ctx_->commandArgsPlusMatch("compare");
  if (compare == "+compare") add_front_compares(compares_, KB_SYMS);
  if (compare == "+compare" || compare == "+compare_back") add_back_compares(compares_, KB_SYMS);
  if (std::string(ctx_->commandArgsPlusMatch("snr_trace")) == "+snr_trace") start_snr_trace();
  const std::string synth_trace = ctx_->commandArgsPlusMatch("synth_trace=");
  if (!synth_trace.empty()) synth_trace_ = std::strtoull(synth_trace.c_str() + 13, nullptr, 0);
  llr_buf_.assign(12 * KB_SYMS, 0);

  top_->clk = 0;
  top_->pclk = 0;
  top_->rst_n = 1;
  top_->presetn = 1;
  top_->adc_valid = 0;
  top_->psel = 0;
  top_->penable = 0;
  top_->pwrite = 0;
  top_->paddr = 0;
  top_->pwdata = 0;
  top_->pstrb = 0;
  top_->pprot = 0;
  top_->eval();

  // both resets fall after time zero, so the asynchronous resets see an edge
  top_->rst_n = 0;
  top_->presetn = 0;
  core_rst_n_ = false;
  top_->eval();
}

Sim::~Sim() {
  top_->final();
#if VM_COVERAGE
  // a test that makes several simulations writes one file for each, numbered after the first
  static int simulations = 0;
  std::string file = ctx_->coveragep()->defaultFilename();
  if (simulations++) file += "." + std::to_string(simulations);
  ctx_->coveragep()->write(file);
#endif
  delete top_;
}

void Sim::attach(Transmitter* tx, Channel* ch, Decoder* dec) {
  tx_ = tx;
  ch_ = ch;
  dec_ = dec;
}

void Sim::error(const std::string& what) {
  if (errors_.size() < 50) std::printf("ERROR clk %llu: %s\n", (unsigned long long)clk_cycles_, what.c_str());
  errors_.push_back(what);
}

void Sim::note(const std::string& what) {
  std::printf("note clk %llu: %s\n", (unsigned long long)clk_cycles_, what.c_str());
}

int Sim::finish(const std::string& name) {
  if (ctx_->gotError()) error("simulator reported an error or an assertion failed");
  for (auto& unit : compares_) {
    std::printf("compare %s\n", unit->summary().c_str());
    if (unit->mismatches()) error(std::string("unit comparison failed for ") + unit->unit());
  }
  if (snr_) snr_->report("since the last report");
  std::fflush(stdout);
  if (errors_.empty()) {
    std::printf("PASS %s\n", name.c_str());
    return 0;
  }
  std::printf("FAIL %s: %s\n", name.c_str(), errors_.front().c_str());
  return 1;
}

void Sim::core_reset(bool asserted) {
  core_rst_n_ = !asserted;
  top_->rst_n = asserted ? 0 : 1;
  if (!asserted) reset_release_cycle_ = clk_cycles_;
  top_->eval();
}

void Sim::reg_reset(bool asserted) {
  top_->presetn = asserted ? 0 : 1;
  top_->eval();
}

void Sim::step() {
  uint64_t t = std::min(next_clk_, next_pclk_);
  now_ = t;
  ctx_->time(t);
  bool clk_edge = next_clk_ == t;
  bool pclk_edge = next_pclk_ == t;
  bool clk_rising = clk_edge && !top_->clk;
  bool pclk_rising = pclk_edge && !top_->pclk;

  if (clk_rising) clk_sample();
  if (pclk_rising && apb_phase_ == 3) {
    if (top_->pready) {
      apb_result_.rdata = top_->prdata;
      apb_result_.slverr = top_->pslverr;
      apb_done_ = true;
    } else {
      apb_result_.wait_states++;
    }
  }

  if (clk_edge) {
    top_->clk = !top_->clk;
    next_clk_ += clk_half_;
  }
  if (pclk_edge) {
    top_->pclk = !top_->pclk;
    next_pclk_ += pclk_half_;
  }
  top_->eval();
  if (ctx_->gotFinish()) error("$finish or $stop reached in the design");

  if (clk_rising)
    for (auto& unit : compares_) unit->sample(top_, clk_cycles_);
  if (clk_rising && snr_) snr_->sample(top_, clk_cycles_);
  if (clk_rising) clk_rise();
  if (pclk_rising) pclk_rise();
  top_->eval();
}

void Sim::clk_sample() {
  // flops behind the reset synchronizer are unknown until the clock has run
  if (clk_cycles_ < 4) return;
  const bool valid = top_->llr_valid;
  if (top_->llr_sof && !valid) error("llr_sof high without llr_valid");
  if (valid && !core_rst_n_) error("llr_valid high during core reset");
  if (valid) {
    llr_words_++;
    last_llr_cycle_ = clk_cycles_;
    if (llr_marked_) {
      first_llr_after_mark_ = clk_cycles_;
      llr_marked_ = false;
    }
    for (int i = 0; i < 12 * KB_SYMS; i++) llr_buf_[i] = int8_t((top_->llr_data[i / 4] >> (8 * (i % 4))) & 0xff);
    if (dec_) {
      dec_->noise = top_->rootp->kb_rx__DOT__u_probe_back__DOT__dm_snr;
      dec_->word(clk_cycles_, top_->llr_sof, llr_buf_.data());
    }
  }

  int32_t word = int32_t(top_->synth_word << 8) >> 8;
  if (!core_rst_n_ && word != 0) error("synth_word not zero during core reset");
  if (top_->synth_valid) {
    synth_latched_ = word;
    if (synth_history_.size() < kSynthMeanWords)
      synth_history_.push_back(word);
    else
      synth_history_[synth_updates_ % kSynthMeanWords] = word;
    synth_updates_++;
  } else if (word != synth_word_ && core_rst_n_) {
    error("synth_word changed without synth_valid");
  }
  synth_word_ = word;

  // timing loop every synth_trace clocks, with the sampling drift of the adc clock in samples
  if (synth_trace_ && clk_cycles_ % synth_trace_ == 0) {
    const double drift = ch_ ? ch_->time() / 2 - 2.0 * KB_SYMS * adc_words_ : 0;
    std::printf("synth clk %llu en %d lock %d word %d lag %.0f mu %d drift %.4f\n", (unsigned long long)clk_cycles_,
                int(top_->rootp->kb_rx__DOT__u_probe_front__DOT__seq_tr_en),
                int(top_->rootp->kb_rx__DOT__u_probe_front__DOT__tr_lock), word, synth_lag_,
                int(int16_t(top_->rootp->kb_rx__DOT__u_probe_front__DOT__tr_farrow_mu)), drift);
  }
}

double Sim::synth_mean(uint64_t since) const {
  const uint64_t fresh = synth_updates_ - std::min(since, synth_updates_);
  const size_t words = size_t(std::min<uint64_t>(synth_history_.size(), fresh));
  if (words == 0) return synth_word_;
  double sum = 0;
  for (size_t i = 1; i <= words; i++) sum += synth_history_[(synth_updates_ - i) % kSynthMeanWords];
  return sum / words;
}

// true when value is one of the last words the timing loop delivered
bool Sim::synth_recent(int32_t value, size_t words) const {
  const size_t kept = synth_history_.size();
  for (size_t i = 1; i <= std::min(words, kept); i++)
    if (synth_history_[(synth_updates_ - i) % kSynthMeanWords] == value) return true;
  return false;
}

void Sim::clk_rise() {
  clk_cycles_++;
  if (watchdog_limit_ && clk_cycles_ > watchdog_limit_ && !watchdog_hit_) {
    watchdog_hit_ = true;
    error("watchdog: cycle limit reached");
    throw Watchdog();
  }
  synth_lag_ += (1 - std::exp(-1.0 / kSynthLag)) * (synth_latched_ - synth_lag_);
  drive_adc();
}

void Sim::drive_adc() {
  if (!ch_ || !adc_on_) {
    top_->adc_valid = 0;
    return;
  }
  if (drop_words_ > 0) {
    drop_words_--;
    ch_->skip_word(KB_SYMS, synth_lag_);
    top_->adc_valid = 0;
    return;
  }
  int8_t* lanes[4] = {lane_buf_[0].data(), lane_buf_[1].data(), lane_buf_[2].data(), lane_buf_[3].data()};
  if (snr_) snr_->adc_word(ch_->time() / 2 - 2.0 * KB_SYMS * adc_words_);
  ch_->adc_word(KB_SYMS, synth_lag_, lanes);
  if (int64_t(adc_words_) == invert_word_)
    for (auto& lane : lane_buf_)
      for (auto& v : lane) v = int8_t(v == -128 ? 127 : -v);
  adc_words_++;
  top_->adc_valid = 1;
  for (int k = 0; k < 2 * KB_SYMS / 4; k++) {
    uint32_t w[4] = {0, 0, 0, 0};
    for (int b = 0; b < 4; b++)
      for (int lane = 0; lane < 4; lane++) w[lane] |= uint32_t(uint8_t(lane_buf_[lane][4 * k + b])) << (8 * b);
    top_->adc_xi[k] = w[0];
    top_->adc_xq[k] = w[1];
    top_->adc_yi[k] = w[2];
    top_->adc_yq[k] = w[3];
  }
}

void Sim::pclk_rise() {
  pclk_cycles_++;
  if (apb_phase_ == 2) {
    top_->penable = 1;
    apb_phase_ = 3;
  } else if (apb_phase_ == 3 && apb_done_) {
    top_->psel = 0;
    top_->penable = 0;
    top_->pwrite = 0;
    apb_phase_ = 0;
  }
}

ApbResult Sim::apb(bool write, uint32_t addr, uint32_t wdata, uint32_t strb, uint32_t prot) {
  apb_result_ = ApbResult();
  apb_done_ = false;
  top_->psel = 1;
  top_->penable = 0;
  top_->pwrite = write;
  top_->paddr = addr;
  top_->pwdata = write ? wdata : 0xdeadbeef;
  top_->pstrb = write ? strb : 0;
  top_->pprot = prot;
  top_->eval();
  apb_phase_ = 2;
  uint64_t start = pclk_cycles_;
  while (apb_phase_ != 0) {
    step();
    if (pclk_cycles_ - start > 64) {
      apb_result_.timeout = true;
      error("apb transfer not completed in 64 pclk cycles");
      top_->psel = 0;
      top_->penable = 0;
      apb_phase_ = 0;
      break;
    }
  }
  if (apb_result_.wait_states) error("apb transfer with wait states");
  return apb_result_;
}

uint32_t Sim::read(uint32_t addr) {
  ApbResult r = apb(false, addr);
  if (r.slverr) {
    char buf[80];
    std::snprintf(buf, sizeof buf, "unexpected PSLVERR on read of 0x%03x", addr);
    error(buf);
  }
  return r.rdata;
}

bool Sim::write(uint32_t addr, uint32_t data, uint32_t strb) {
  ApbResult r = apb(true, addr, data, strb);
  return !r.slverr;
}

void Sim::run_clk(uint64_t cycles) {
  uint64_t end = clk_cycles_ + cycles;
  while (clk_cycles_ < end) step();
}

void Sim::run_pclk(uint64_t cycles) {
  uint64_t end = pclk_cycles_ + cycles;
  while (pclk_cycles_ < end) step();
}

}  // namespace kb
