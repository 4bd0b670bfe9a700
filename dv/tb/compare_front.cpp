#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <string>

#include "Vkb_rx.h"
#include "Vkb_rx___024root.h"
#include "compare.h"
#include "rx_front.h"

#define PROBE(top, name) ((top)->rootp->kb_rx__DOT__u_probe_front__DOT__##name)

namespace kb {

using front::Cint;
using front::Cvec;
using front::Dvec;

namespace {

const int kMessageLimit = 8;

template <class Wide>
int64_t field(const Wide& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width;) {
    const int word = (lsb + bit) / 32;
    const int offset = (lsb + bit) % 32;
    const int take = std::min(32 - offset, width - bit);
    const uint64_t chunk = (uint64_t(wide[word]) >> offset) & ((uint64_t(1) << take) - 1);
    value |= chunk << bit;
    bit += take;
  }
  const uint64_t sign = uint64_t(1) << (width - 1);
  return int64_t(value ^ sign) - int64_t(sign);
}

// count elements of width 2 x part, {im, re}
template <class Wide>
void unpack(const Wide& wide, int count, int part, Cvec& out) {
  out.resize(count);
  for (int i = 0; i < count; i++) out[i] = Cint{field(wide, 2 * part * i, part), field(wide, 2 * part * i + part, part)};
}

class Compare : public UnitCompare {
 public:
  explicit Compare(const char* name) : name_(name) {}
  const char* unit() const override { return name_.c_str(); }
  int64_t checked() const override { return checked_; }
  int64_t mismatches() const override { return mismatches_; }
  std::string summary() const override {
    char text[640];
    std::snprintf(text, sizeof text, "%s: %lld checked, %lld mismatches%s", name_.c_str(), (long long)checked_,
                  (long long)mismatches_, detail().c_str());
    std::string result = text;
    if (mismatches_) {
      std::snprintf(text, sizeof text, ", first at clk %llu, last at clk %llu", (unsigned long long)first_,
                    (unsigned long long)last_);
      result += text;
    }
    return result;
  }

 protected:
  virtual std::string detail() const { return ""; }

  void mismatch(uint64_t cycle, int64_t word, const char* what, int lane, int64_t rtl, int64_t model) {
    note(cycle);
    if (mismatches_++ < kMessageLimit)
      std::printf("compare mismatch %s clk %llu word %lld %s lane %d rtl %lld model %lld\n", name_.c_str(),
                  (unsigned long long)cycle, (long long)word, what, lane, (long long)rtl, (long long)model);
  }

  void failure(uint64_t cycle, const std::string& what) {
    note(cycle);
    if (mismatches_++ < kMessageLimit)
      std::printf("compare mismatch %s clk %llu: %s\n", name_.c_str(), (unsigned long long)cycle, what.c_str());
  }

  // one compared lane of complex words, returns false on a mismatch
  bool lanes(uint64_t cycle, int64_t word, const char* bus, const Cvec& rtl, const Cvec& model, int64_t tolerance) {
    bool good = true;
    for (size_t lane = 0; lane < rtl.size(); lane++) {
      checked_++;
      const int64_t dre = std::llabs(rtl[lane].re - model[lane].re);
      const int64_t dim = std::llabs(rtl[lane].im - model[lane].im);
      worst_ = std::max(worst_, std::max(dre, dim));
      if (dre > tolerance || dim > tolerance) {
        const std::string what = std::string(bus) + (dre > tolerance ? ".re" : ".im");
        mismatch(cycle, word, what.c_str(), int(lane), dre > tolerance ? rtl[lane].re : rtl[lane].im,
                 dre > tolerance ? model[lane].re : model[lane].im);
        good = false;
      }
    }
    return good;
  }

  void note(uint64_t cycle) {
    if (!mismatches_) first_ = cycle;
    last_ = cycle;
  }

  std::string name_;
  uint64_t first_ = 0;
  uint64_t last_ = 0;
  int64_t checked_ = 0;
  int64_t mismatches_ = 0;
  int64_t worst_ = 0;
};

struct Pending {
  uint64_t cycle;
  int64_t word;
  Cvec x;
  Cvec y;
  bool fresh = false;
};

class IcCompare : public Compare {
 public:
  explicit IcCompare(int syms) : Compare("ic"), syms_(syms), model_(syms) {}

  void sample(Vkb_rx* top, uint64_t cycle) override {
    // the adc ports still hold the word taken on this edge, the wires are one edge newer
    const bool take = run_ && top->adc_valid;
    const bool in_reset = !PROBE(top, core_rst_n);
    if (in_reset || !PROBE(top, seq_run)) {
      model_.reset();
      pending_.clear();
      fresh_ = true;
    }
    if (!in_reset && PROBE(top, ic_valid)) output(top, cycle);
    if (take && !in_reset) {
      std::vector<int8_t> lanes[4];
      for (auto& lane : lanes) lane.resize(2 * syms_);
      for (int n = 0; n < 2 * syms_; n++) {
        lanes[0][n] = int8_t(field(top->adc_xi, 8 * n, 8));
        lanes[1][n] = int8_t(field(top->adc_xq, 8 * n, 8));
        lanes[2][n] = int8_t(field(top->adc_yi, 8 * n, 8));
        lanes[3][n] = int8_t(field(top->adc_yq, 8 * n, 8));
      }
      const int8_t* lane_ptr[4] = {lanes[0].data(), lanes[1].data(), lanes[2].data(), lanes[3].data()};
      Pending p{cycle, words_in_++, {}, {}, fresh_};
      fresh_ = false;
      model_.word(config_, lane_ptr, p.x, p.y);
      pending_.push_back(std::move(p));
    }
    run_ = PROBE(top, seq_run) && !in_reset;
    config_.skew_int = PROBE(top, cfg_skew_int);
    config_.skew_frac = PROBE(top, cfg_skew_frac);
    config_.dc_shift = PROBE(top, cfg_dc_shift);
    config_.agc_shift = PROBE(top, cfg_agc_shift);
    config_.gs_shift = PROBE(top, cfg_gs_shift);
  }

 protected:
  std::string detail() const override {
    char text[96];
    std::snprintf(text, sizeof text, ", worst %lld LSB, bound %d LSB, output power %.3f over the last 1,024 words", (long long)worst_,
                  kTolerance, last_power_);
    return text;
  }

 private:
  static const int kTolerance = 3;

  void output(Vkb_rx* top, uint64_t cycle) {
    if (pending_.empty()) {
      failure(cycle, "ic_valid without a word taken");
      return;
    }
    Pending p = std::move(pending_.front());
    pending_.pop_front();
    if (cycle - p.cycle != 7) failure(cycle, "latency " + std::to_string(cycle - p.cycle) + " clocks");
    // the history of the first word after arming is not specified
    if (p.fresh) return;
    Cvec x, y;
    unpack(PROBE(top, ic_x), 2 * syms_, 12, x);
    unpack(PROBE(top, ic_y), 2 * syms_, 12, y);
    lanes(cycle, p.word, "ic_x", x, p.x, kTolerance);
    lanes(cycle, p.word, "ic_y", y, p.y, kTolerance);
    for (const Cvec* pol : {&x, &y})
      for (const Cint& v : *pol) power_ += double(v.re * v.re + v.im * v.im) / (512.0 * 512.0);
    power_count_ += 4 * syms_;
    if (power_count_ >= 1024 * 4 * syms_) {
      last_power_ = power_ / power_count_;
      power_ = 0;
      power_count_ = 0;
    }
  }

  int syms_;
  front::Conditioner model_;
  front::Conditioner::Config config_;
  bool run_ = false;
  bool fresh_ = true;
  int64_t words_in_ = 0;
  double power_ = 0;
  double last_power_ = 0;
  int64_t power_count_ = 0;
  std::deque<Pending> pending_;
};

class TrCompare : public Compare {
 public:
  explicit TrCompare(int syms) : Compare("tr"), syms_(syms), farrow_(syms), loop_(syms) {}

  void sample(Vkb_rx* top, uint64_t cycle) override {
    if (!PROBE(top, core_rst_n)) {
      farrow_.reset();
      loop_.reset();
      pending_.clear();
      errors_.clear();
      lock_inputs_.clear();
      tones_.clear();
      blocks_ = 0;
      words_in_ = 0;
      model_lock_ = false;
      acq_done_ = false;
      return;
    }

    // interpolator, bit-exact against the observed delay
    if (PROBE(top, tr_valid)) {
      Cvec x, y;
      unpack(PROBE(top, tr_x), 2 * syms_, 12, x);
      unpack(PROBE(top, tr_y), 2 * syms_, 12, y);
      if (pending_.empty()) {
        failure(cycle, "tr_valid without an input word");
      } else {
        Pending p = std::move(pending_.front());
        pending_.pop_front();
        if (cycle - p.cycle != kFarrowLatency)
          failure(cycle, "interpolator latency " + std::to_string(cycle - p.cycle) + " clocks");
        if (!p.fresh) {
          lanes(cycle, p.word, "tr_x", x, p.x, 0);
          lanes(cycle, p.word, "tr_y", y, p.y, 0);
        }
      }
    }
    if (PROBE(top, ic_valid)) {
      Cvec x, y;
      unpack(PROBE(top, ic_x), 2 * syms_, 12, x);
      unpack(PROBE(top, ic_y), 2 * syms_, 12, y);
      const bool fresh = words_in_ == 0;
      Pending p{cycle, words_in_++, {}, {}, fresh};
      bool sat = false;
      farrow_.word(int16_t(PROBE(top, tr_farrow_mu)), x, y, p.x, p.y, &sat);
      pending_.push_back(std::move(p));
    }

    // detector and inner loop, open loop on the observed spectra
    // the loop takes the enable and gains of the previous clock
    front::TimingLoop::Config config = config_;
    // TR_KP_ACQ from the enable to the first timing lock
    config_.enable = PROBE(top, seq_tr_en);
    const bool acquiring = PROBE(top, cfg_tr_acq_en) && config_.enable && !acq_done_ && !PROBE(top, tr_lock);
    acq_done_ = config_.enable && (acq_done_ || PROBE(top, tr_lock));
    config_.kp = acquiring ? PROBE(top, cfg_tr_kp_acq) : PROBE(top, cfg_tr_kp);
    config_.ki = PROBE(top, cfg_tr_ki);
    while (!errors_.empty() && errors_.front().first + kDetectorLatency <= cycle) {
      loop_.step(config, errors_.front().second);
      errors_.pop_front();
    }
    if (!config.enable) loop_.disable();
    const int64_t mu = int16_t(PROBE(top, tr_farrow_mu));
    if (blocks_ > int64_t(kDetectorLatency)) {
      checked_++;
      if (mu != loop_.farrow_mu()) {
        mismatch(cycle, blocks_, "tr_farrow_mu", 0, mu, loop_.farrow_mu());
        loop_.set_integrator(mu * 128 + 64);
      }
    }
    if (PROBE(top, cd_valid)) {
      Cvec x, y;
      unpack(PROBE(top, cd_x), 4 * syms_, 16, x);
      unpack(PROBE(top, cd_y), 4 * syms_, 16, y);
      const int64_t error = loop_.error(x, y);
      lock_inputs_.emplace_back(cycle, loop_.lock_input(error));
      errors_.emplace_back(cycle, error);
      blocks_++;
    }

    // the lock rule takes a block when its error is formed, with the enable of that clock
    while (!lock_inputs_.empty() && lock_inputs_.front().first + kDetectorLatency - 1 <= cycle) {
      const bool enable = PROBE(top, seq_tr_en);
      loop_.qualify(enable, PROBE(top, cfg_tone_min), lock_inputs_.front().second);
      lock_inputs_.pop_front();
      if (enable) {
        enabled_blocks_++;
        const double average = double(loop_.average());
        coherent_ratio_ += average > 0 ? double(loop_.coherent_average()) / average : 0;
        error_inside_ += std::llabs(loop_.error_average()) <= 4096;
        coherent_above_ += loop_.coherent_enter();
      }
    }

    if (config.enable) {
      average_sum_ += double(loop_.average() >> 4);
      average_count_++;
    }

    // lock within a few clocks of the model
    const bool lock = PROBE(top, tr_lock);
    if (loop_.lock() != model_lock_) {
      model_lock_ = loop_.lock();
      lock_changed_ = cycle;
    }
    if (lock != model_lock_ && cycle - lock_changed_ > kLockWindow && blocks_ > int64_t(kLockWindow)) {
      checked_++;
      mismatch(cycle, blocks_, "tr_lock", 0, lock, model_lock_);
      lock_changed_ = cycle;
    }
    model_locked_clocks_ += model_lock_;

    // the tone must match a model value a few clocks older
    tones_.emplace_back(cycle, loop_.tone());
    if (tones_.size() > 16) tones_.pop_front();
    const int64_t tone = PROBE(top, tr_tone);
    if (blocks_ > 16 && tones_.size() == 16) {
      bool seen = false;
      int64_t expected = -1;
      for (const auto& s : tones_) {
        const int64_t age = int64_t(cycle - s.first);
        if (age == int64_t(kDetectorLatency)) expected = s.second;
        if (age >= int64_t(kDetectorLatency) - kWindow && age <= int64_t(kDetectorLatency) + kWindow)
          seen |= s.second == tone;
      }
      checked_++;
      if (!seen) mismatch(cycle, blocks_, "tr_tone", 0, tone, expected);
    }
  }

 private:
  std::string detail() const override {
    char text[320];
    const double blocks = enabled_blocks_ ? double(enabled_blocks_) : 1.0;
    std::snprintf(text, sizeof text,
                  ", mean unsaturated tone %.0f while the loop runs, lock rules met in %.1f %% (error) and %.1f %% "
                  "(coherence) of %lld blocks, mean coherent ratio %.2f, model locked %lld clocks",
                  average_count_ ? average_sum_ / average_count_ : 0.0, 100 * error_inside_ / blocks,
                  100 * coherent_above_ / blocks, (long long)enabled_blocks_, coherent_ratio_ / blocks,
                  (long long)model_locked_clocks_);
    return text;
  }

  static const uint64_t kFarrowLatency = 5;
  static const uint64_t kDetectorLatency = KB_SYMS == 128 ? 11 : 10;
  static const int kWindow = 2;
  static const uint64_t kLockWindow = 16;

  int syms_;
  front::Interpolator farrow_;
  front::TimingLoop loop_;
  int64_t words_in_ = 0;
  int64_t blocks_ = 0;
  std::deque<Pending> pending_;
  front::TimingLoop::Config config_;
  double average_sum_ = 0;
  int64_t average_count_ = 0;
  bool model_lock_ = false;
  bool acq_done_ = false;
  uint64_t lock_changed_ = 0;
  int64_t model_locked_clocks_ = 0;
  int64_t enabled_blocks_ = 0;
  double coherent_ratio_ = 0;
  double error_inside_ = 0;
  double coherent_above_ = 0;
  std::deque<std::pair<uint64_t, int64_t>> errors_;
  std::deque<std::pair<uint64_t, int64_t>> tones_;
  std::deque<std::pair<uint64_t, front::TimingLoop::LockInput>> lock_inputs_;
};

// forward transform bound of the block fft chapter, rms and largest error per scaling
struct FftBound {
  double rms;
  double max;
};

FftBound fft_bound(int points, unsigned scale) {
  const int stages = points == 128 ? 7 : points == 512 ? 9 : points == 256 ? 8 : 6;
  const unsigned used = scale & ((1u << stages) - 1);
  const unsigned all = (1u << stages) - 1;
  const double none_rms[4] = {1.5, 2.0, 3.0, 4.0};
  const double none_max[4] = {6, 10, 14, 20};
  const double alt_rms[4] = {1.25, 1.5, 2.0, 2.0};
  const double alt_max[4] = {6, 8, 12, 16};
  const int row = points == 64 ? 0 : points == 128 ? 1 : points == 256 ? 2 : 3;
  if (used == all) return {1.0, 4};
  if (used == (0x155u & all) || used == (0x0aau & all)) return {alt_rms[row], alt_max[row]};
  return {none_rms[row], none_max[row]};
}

class CdCompare : public Compare {
 public:
  explicit CdCompare(int syms) : Compare("cd"), syms_(syms), model_(syms), live_(syms), previous_(syms) {}

  void sample(Vkb_rx* top, uint64_t cycle) override {
    if (!PROBE(top, core_rst_n)) {
      model_.reset();
      pending_.clear();
      have_bank_ = false;
      ready_ = false;
      return;
    }

    // the live bank follows each rise of cd_ready
    const bool ready = PROBE(top, cd_ready);
    if (ready && !ready_) {
      previous_ = live_;
      live_.set_coefficients(int32_t(PROBE(top, cfg_cd_psnm) << 14) >> 14, PROBE(top, seq_cd_neg));
      switched_ = cycle;
      have_previous_ = have_bank_;
      have_bank_ = true;
    }
    ready_ = ready;

    if (PROBE(top, cd_valid)) output(top, cycle);
    while (!pending_.empty() && cycle - pending_.front().cycle >= kLatency) {
      if (have_bank_ && cycle - switched_ > kLatency + 2) failure(cycle, "block lost");
      pending_.pop_front();
    }

    if (PROBE(top, tr_valid)) {
      Cvec x, y;
      unpack(PROBE(top, tr_x), 2 * syms_, 12, x);
      unpack(PROBE(top, tr_y), 2 * syms_, 12, y);
      Block b;
      b.cycle = cycle;
      b.word = words_in_++;
      b.scale = PROBE(top, cfg_fft_fwd);
      b.sat = false;
      if (model_.word(b.scale, x, y, b.spectrum[0], b.spectrum[1], &b.sat)) {
        model_.reference(b.scale, b.reference[0], b.reference[1]);
        pending_.push_back(std::move(b));
      }
    }
  }

  std::string fft_summary() const {
    char text[320];
    std::snprintf(text, sizeof text,
                  "fft: %lld blocks against double precision, rms %.3f LSB, worst excess %.2f LSB, %lld "
                  "blocks over the bound%s%s",
                  (long long)fft_blocks_, fft_count_ ? std::sqrt(fft_square_ / fft_count_) : 0.0, fft_max_,
                  (long long)fft_failures_, fft_failures_ ? ", first at " : "", fft_first_.c_str());
    return text;
  }
  int64_t fft_blocks() const { return fft_blocks_; }
  int64_t fft_failures() const { return fft_failures_; }

 protected:
  std::string detail() const override {
    char text[96];
    std::snprintf(text, sizeof text, ", worst %lld LSB, bound %lld LSB plus the coefficient error", (long long)worst_,
                  (long long)kTolerance);
    return text;
  }

 private:
  static const uint64_t kLatency = KB_SYMS == 128 ? 19 : 15;
  static const int64_t kTolerance = 1;
  struct Block {
    uint64_t cycle;
    int64_t word;
    unsigned scale;
    bool sat;
    Cvec spectrum[2];
    Dvec reference[2];
  };

  // the rtl coefficient may be 2 LSB from the exact value, which the model rounds differently
  int64_t tolerance(const Cint& spectrum) const {
    const double magnitude = std::sqrt(double(spectrum.re * spectrum.re + spectrum.im * spectrum.im));
    return kTolerance + int64_t(std::ceil(magnitude * 2 * std::sqrt(2.0) / 16384));
  }

  bool match(const Cvec* rtl[2], const Block& b, const front::Dispersion& bank, bool report, uint64_t cycle) {
    bool good = true;
    for (int pol = 0; pol < 2; pol++) {
      Cvec model;
      bank.multiply(b.spectrum[pol], model, nullptr);
      for (int k = 0; k < 4 * syms_; k++) {
        const int64_t limit = tolerance(b.spectrum[pol][k]);
        const int64_t dre = std::llabs((*rtl[pol])[k].re - model[k].re);
        const int64_t dim = std::llabs((*rtl[pol])[k].im - model[k].im);
        if (dre <= limit && dim <= limit) {
          if (report) worst_ = std::max(worst_, std::max(dre, dim));
          continue;
        }
        good = false;
        if (!report) return false;
        mismatch(cycle, b.word, pol ? (dre > limit ? "cd_y.re" : "cd_y.im") : (dre > limit ? "cd_x.re" : "cd_x.im"),
                 k, dre > limit ? (*rtl[pol])[k].re : (*rtl[pol])[k].im, dre > limit ? model[k].re : model[k].im);
      }
    }
    return good;
  }

  void output(Vkb_rx* top, uint64_t cycle) {
    Cvec x, y;
    unpack(PROBE(top, cd_x), 4 * syms_, 16, x);
    unpack(PROBE(top, cd_y), 4 * syms_, 16, y);
    if (pending_.empty()) {
      failure(cycle, "cd_valid without an input block");
      return;
    }
    Block b = std::move(pending_.front());
    pending_.pop_front();
    if (cycle - b.cycle != kLatency) failure(cycle, "latency " + std::to_string(cycle - b.cycle) + " clocks");
    if (!have_bank_) {
      failure(cycle, "cd_valid before cd_ready rose");
      return;
    }

    // the block is multiplied by one bank, the previous one only next to a switch
    const Cvec* rtl[2] = {&x, &y};
    const front::Dispersion* bank = &live_;
    checked_ += 8 * syms_;
    if (!match(rtl, b, live_, false, cycle)) {
      if (have_previous_ && cycle - switched_ <= 4 && match(rtl, b, previous_, false, cycle))
        bank = &previous_;
      else
        match(rtl, b, live_, true, cycle);
    } else {
      match(rtl, b, live_, true, cycle);
    }

    // forward transform against double precision, unsaturated blocks only
    if (PROBE(top, cd_sat) || b.sat) return;
    const FftBound bound = fft_bound(4 * syms_, b.scale);
    const Dvec& exact = bank->exact_coefficients();
    double square = 0;
    double worst = 0;
    int worst_bin = 0;
    for (int pol = 0; pol < 2; pol++)
      for (int k = 0; k < 4 * syms_; k++) {
        const std::complex<double> ideal = b.reference[pol][k] * exact[k] / 16384.0;
        const double dre = std::abs(double((*rtl[pol])[k].re) - ideal.real());
        const double dim = std::abs(double((*rtl[pol])[k].im) - ideal.imag());
        // coefficient rounding of 2 LSB and the product rounding come on top of the transform
        const double allowance = 0.5 + std::abs(ideal) * 2 * std::sqrt(2.0) / 16384;
        const double excess = std::max(dre, dim) - allowance;
        square += (dre * dre + dim * dim) / 2;
        if (excess > worst) {
          worst = excess;
          worst_bin = pol * 4 * syms_ + k;
        }
      }
    const double rms = std::sqrt(square / (8 * syms_));
    fft_square_ += square;
    fft_count_ += 8 * syms_;
    fft_max_ = std::max(fft_max_, worst);
    fft_blocks_++;
    if (worst > bound.max || rms > bound.rms + 0.5) {
      if (fft_failures_++ == 0) {
        char text[160];
        std::snprintf(text, sizeof text, "clk %llu word %lld bin %d excess %.2f LSB, block rms %.2f LSB",
                      (unsigned long long)cycle, (long long)b.word, worst_bin, worst, rms);
        fft_first_ = text;
      }
    }
  }

  int syms_;
  front::Dispersion model_;
  front::Dispersion live_;
  front::Dispersion previous_;
  bool have_bank_ = false;
  bool have_previous_ = false;
  bool ready_ = false;
  uint64_t switched_ = 0;
  int64_t words_in_ = 0;
  std::deque<Block> pending_;
  double fft_square_ = 0;
  double fft_count_ = 0;
  double fft_max_ = 0;
  int64_t fft_blocks_ = 0;
  int64_t fft_failures_ = 0;
  std::string fft_first_;
};

// the transform bound is reported as its own comparison, fed by the dispersion comparison
class FftCompare : public UnitCompare {
 public:
  explicit FftCompare(const CdCompare* source) : source_(source) {}
  const char* unit() const override { return "fft"; }
  void sample(Vkb_rx*, uint64_t) override {}
  int64_t checked() const override { return source_->fft_blocks(); }
  int64_t mismatches() const override { return source_->fft_failures(); }
  std::string summary() const override { return source_->fft_summary(); }

 private:
  const CdCompare* source_;
};

class EqCompare : public Compare {
 public:
  explicit EqCompare(int syms) : Compare("eq"), syms_(syms), model_(syms) {}

  void sample(Vkb_rx* top, uint64_t cycle) override {
    if (!PROBE(top, core_rst_n)) {
      pending_.clear();
      return;
    }
    if (PROBE(top, eq_valid)) output(top, cycle);
    if (PROBE(top, cd_valid)) {
      Cvec x, y, w;
      unpack(PROBE(top, cd_x), 4 * syms_, 16, x);
      unpack(PROBE(top, cd_y), 4 * syms_, 16, y);
      unpack(PROBE(top, ea_w), 16 * syms_, 16, w);
      Pending p{cycle, words_in_++, {}, {}};
      bool sat = false;
      model_.block(PROBE(top, cfg_fft_inv), x, y, w, p.x, p.y, &sat);
      pending_.push_back(std::move(p));
    }
  }

  std::string power_summary() const {
    char text[200];
    std::snprintf(text, sizeof text, "eq power: %lld windows of %d words, mean power %.3f to %.3f, bound %.2f to %.2f",
                  (long long)windows_, kWindow, low_, high_, kPowerLow, kPowerHigh);
    return text;
  }
  int64_t power_windows() const { return windows_; }
  int64_t power_failures() const { return power_failures_; }

 private:
  static const uint64_t kLatency = KB_SYMS == 128 ? 19 : 15;
  static const int kWindow = 256;
  static constexpr double kPowerLow = 0.75;
  static constexpr double kPowerHigh = 1.25;

  void output(Vkb_rx* top, uint64_t cycle) {
    Cvec x, y;
    unpack(PROBE(top, eq_x), syms_, 12, x);
    unpack(PROBE(top, eq_y), syms_, 12, y);
    if (pending_.empty()) {
      failure(cycle, "eq_valid without an input block");
      return;
    }
    Pending p = std::move(pending_.front());
    pending_.pop_front();
    if (cycle - p.cycle != kLatency) failure(cycle, "latency " + std::to_string(cycle - p.cycle) + " clocks");
    lanes(cycle, p.word, "eq_x", x, p.x, 0);
    lanes(cycle, p.word, "eq_y", y, p.y, 0);

    // output power at the normalized level once the blind loop has converged
    if (!PROBE(top, ea_conv)) {
      count_ = 0;
      power_[0] = power_[1] = 0;
      return;
    }
    const Cvec* pols[2] = {&x, &y};
    for (int pol = 0; pol < 2; pol++)
      for (const Cint& v : *pols[pol]) power_[pol] += double(v.re * v.re + v.im * v.im) / (512.0 * 512.0);
    if (++count_ < kWindow) return;
    for (int pol = 0; pol < 2; pol++) {
      const double mean = power_[pol] / (kWindow * syms_);
      if (windows_ == 0 && pol == 0) low_ = high_ = mean;
      low_ = std::min(low_, mean);
      high_ = std::max(high_, mean);
      if ((mean < kPowerLow || mean > kPowerHigh) && power_failures_++ < kMessageLimit)
        std::printf("compare mismatch eq power clk %llu pol %s mean power %.3f over %d words\n",
                    (unsigned long long)cycle, pol ? "y" : "x", mean, kWindow);
      power_[pol] = 0;
    }
    windows_++;
    count_ = 0;
  }

  int syms_;
  front::Butterfly model_;
  int64_t words_in_ = 0;
  std::deque<Pending> pending_;
  double power_[2] = {0, 0};
  int count_ = 0;
  int64_t windows_ = 0;
  int64_t power_failures_ = 0;
  double low_ = 0;
  double high_ = 0;
};

class PowerCompare : public UnitCompare {
 public:
  explicit PowerCompare(const EqCompare* source) : source_(source) {}
  const char* unit() const override { return "eq power"; }
  void sample(Vkb_rx*, uint64_t) override {}
  int64_t checked() const override { return source_->power_windows(); }
  int64_t mismatches() const override { return source_->power_failures(); }
  std::string summary() const override { return source_->power_summary(); }

 private:
  const EqCompare* source_;
};

class EaCompare : public Compare {
 public:
  explicit EaCompare(int syms)
      : Compare("ea"),
        syms_(syms),
        points_(4 * syms),
        fft_latency_(syms == 32 ? 13 : 17),
        decision_return_(syms == 32 ? 39 : 40),
        model_(syms) {}

  void sample(Vkb_rx* top, uint64_t cycle) override {
    if (!PROBE(top, core_rst_n)) {
      model_.seed();
      spectra_.clear();
      updates_.clear();
      for (auto& entry : ring_) entry.cycle = 0;
      hold_until_ = cycle + kSeedHold;
      mode_ = 0;
      unit_mode_ = 0;
      entry_mode_ = 0;
      entry_blocks_ = 0;
      pass_.running = false;
      previous_ = Pass();
      estimates_.clear();
      last_dgd_ = 0;
      blocks_since_pass_ = 0;
      pending_shift_ = 0;
      generation_ = 0;
      return;
    }

    // scheduled gradients reach w on their own clock
    while (!updates_.empty() && updates_.front().cycle <= cycle) {
      const Update& u = updates_.front();
      if (u.cycle > hold_until_ && mode_ != kModeHold) {
        bool sat = false;
        model_.update(config_, u.error[0], u.error[1], u.spectrum[0], u.spectrum[1], &sat);
      }
      updates_.pop_front();
    }

    Cvec w;
    unpack(PROBE(top, ea_w), 16 * syms_, 16, w);
    Snapshot& shot = snapshots_[cycle % kSnapshots];
    shot.w = w;
    shot.v = model_.v_words();
    if (pass_.running) pass_step(top, cycle);
    check_pulses(top, cycle);
    check_dgd(top, cycle);
    add_differences(previous_, cycle, w);
    if (pass_.running) add_differences(pass_, cycle, w);
    if (resync_at_ && cycle >= resync_at_) {
      model_.load(w);
      resync_at_ = 0;
    } else if (!resync_at_) {
      compare_w(cycle, w);
    }

    // a seed, or a change between the blind and dd sources, restarts the comparison
    const unsigned mode = PROBE(top, seq_ea_mode);
    if (PROBE(top, seq_ea_seed)) {
      model_.seed();
      updates_.clear();
      hold_until_ = cycle + kSeedHold;
      generation_++;
    }
    if (mode != mode_ && mode_changes_++ < kModeLog)
      std::printf("compare ea clk %llu: seq_ea_mode %u to %u\n", (unsigned long long)cycle, mode_, mode);
    if ((mode == kModeHold) != (mode_ == kModeHold)) {
      updates_.clear();
      resync_at_ = cycle + kResync;
    } else if ((mode == kModeDd) != (mode_ == kModeDd)) {
      switch_source(cycle, mode);
      resync_at_ = cycle + kResync;
    }
    unit_mode_ = mode_;
    mode_ = mode;
    config_.format = PROBE(top, cfg_format);
    // the unit registers its step, so an update uses the step of two clocks before it shows in w
    config_.mu = step_;
    step_ = step(top, mode);
    config_.nu = PROBE(top, cfg_nu);
    config_.fft_scale = PROBE(top, cfg_fft_err);

    if (PROBE(top, cd_valid)) {
      spectra_.emplace_back();
      unpack(PROBE(top, cd_x), 4 * syms_, 16, spectra_.back().first);
      unpack(PROBE(top, cd_y), 4 * syms_, 16, spectra_.back().second);
      blocks_since_pass_++;
    }
    const unsigned period = PROBE(top, cfg_cons_period);
    if (!pass_.running && period && blocks_since_pass_ >= int64_t(period) && mode_ != kModeHold)
      start_pass(top, cycle, w);
    if (PROBE(top, fs_dd_valid)) decision(top, cycle);
    if (PROBE(top, eq_valid)) symbols(top, cycle);
  }

 protected:
  std::string detail() const override {
    char text[640];
    std::snprintf(text, sizeof text,
                  ", worst %lld LSB, bound 1 LSB of ea_w, %lld constraint passes, w set 0 read %d clocks%s and its "
                  "difference added %d clocks after the pass start, %lld centring shifts, %lld re-seeds (design "
                  "%lld), %lld dd words paired, %lld ea_dgd values within %.2f T/256 of the model (bound %.0f, "
                  "pass %d to %d clocks earlier, last skew %d), %lld centre faults",
                  (long long)worst_, (long long)passes_, read_offset_, read_learned_ ? "" : " (not found)",
                  add_offset_[0], (long long)shifts_, (long long)reseeds_,
                  (long long)design_reseeds_, (long long)paired_, (long long)dgd_checks_, worst_dgd_,
                  kDgdTolerance, dgd_checks_ ? dgd_age_low_ : 0, dgd_age_high_, last_skew_,
                  (long long)design_faults_);
    return text;
  }

 private:
  static const unsigned kModeHold = 0;
  static const unsigned kModeRde = 2;
  static const unsigned kModeDd = 3;
  static const uint64_t kBlindDelay = KB_SYMS == 128 ? 21 : 17;
  static const uint64_t kDdDelay = KB_SYMS == 128 ? 17 : 13;
  static const uint64_t kSeedHold = 64;
  static const uint64_t kResync = 24;
  static const int kEntryBlocks = 2048;
  static const unsigned kEntryShiftMin = 8;
  static const int kRing = 128;
  static const int kSnapshots = 64;
  // back-to-back passes start one clock after the stated pass length, as seen on the design
  static const int kPassGap = 1;
  static constexpr double kDgdTolerance = 2.0;
  // moments_valid follows the read of the last w set by the inverse latency and six clocks, and
  // ea_dgd changes 249 clocks after it; one clock either side is allowed for the sampling of the probe
  static const int kMomentsDelay = 6;
  static const uint64_t kDgdAgeMin = 248;
  static const uint64_t kDgdAgeMax = 250;

  struct Update {
    uint64_t cycle;
    Cvec error[2];
    Cvec spectrum[2];
  };
  struct Word {
    uint64_t cycle = 0;
    Cvec symbols[2];
    Cvec spectrum[2];
  };
  struct Estimate {
    uint64_t cycle;
    double value;
  };
  struct Snapshot {
    Cvec w;
    std::vector<int64_t> v;
  };
  struct Pass {
    bool running = false;
    uint64_t start = 0;
    int span = 16;
    unsigned scale = 0;
    int shift = 0;
    bool measure = false;
    bool lock = false;
    bool singular = false;
    bool reseeded = false;
    int decision = 0;
    bool fault = false;
    unsigned generation = 0;
    Cvec taps[4];
    std::vector<int64_t> diff[8];
    bool added[8] = {};
  };

  int pass_clocks() const { return 2 * fft_latency_ + 12; }

  // span, scaling, shift and generation are fixed when the pass starts
  void start_pass(Vkb_rx* top, uint64_t cycle, const Cvec& w) {
    pass_ = Pass();
    pass_.running = true;
    pass_.start = cycle;
    pass_.span = front::Adaptation::span(PROBE(top, cfg_eq_taps));
    pass_.scale = PROBE(top, cfg_fft_cons);
    pass_.lock = PROBE(top, fs_lock);
    pass_.shift = pass_.lock ? 0 : pending_shift_;
    pass_.measure = pass_.shift == 0;
    pass_.generation = generation_;
    pending_shift_ = 0;
    blocks_since_pass_ = 0;
    passes_++;
    if (pass_.shift) shifts_++;
    pass_.singular = front::Adaptation::singular(w, points_, PROBE(top, cfg_sing_thresh));
  }

  // w as the design showed it on a recent clock, so that the pass reads what the design read,
  // and v, which the design does not show, from the model
  void read_at(uint64_t cycle, int set, Cvec& taps) const {
    const Snapshot& shot = snapshots_[cycle % kSnapshots];
    if (set >= 4) {
      model_.read_taps(set, shot.v, taps);
      return;
    }
    const Cvec spectrum(shot.w.begin() + set * points_, shot.w.begin() + (set + 1) * points_);
    model_.inverse_taps(spectrum, taps);
  }

  void pass_step(Vkb_rx* top, uint64_t cycle) {
    const int clock = int(cycle - pass_.start);

    // centring decision once the four w sets have been read
    if (clock == read_offset_ + 3) {
      for (int set = 0; set < 4; set++) read_at(pass_.start + read_offset_ + set, set, pass_.taps[set]);
      const front::Adaptation::Moments m = front::Adaptation::moments(pass_.taps, pass_.span);
      if (pass_.measure && !PROBE(top, fs_lock)) {
        if (2 * m.first > m.energy) pass_.decision = 1;
        else if (2 * m.first < -3 * m.energy) pass_.decision = -1;
      }
      pass_.fault = PROBE(top, fs_lock) && std::llabs(m.first) > int64_t(PROBE(top, cfg_center_win)) * m.energy;
    }

    // the estimator samples the skew with the moments, which can be after the frame lock rose
    if (clock == read_offset_ + 3 + fft_latency_ + kMomentsDelay && !pass_.shift &&
        pass_.generation == generation_) {
      last_skew_ = skew(top);
      const double dgd = front::Adaptation::dgd_estimate(pass_.taps, pass_.span, last_skew_);
      if (dgd >= 0) estimates_.push_back(Estimate{cycle, 256 * dgd});
    }

    if (clock >= pass_clocks() + kPassGap) {
      if (pass_.singular && !pass_.reseeded && mode_ != kModeHold)
        failure(cycle, "the model finds det w singular, but the pass ended without ea_singular");
      if (pass_.generation == generation_) pending_shift_ = pass_.decision;
      pass_.running = false;
      previous_ = pass_;
    }
  }

  // pulses of the pass running or of the one before it
  void check_pulses(Vkb_rx* top, uint64_t cycle) {
    Pass& pass = pass_.running ? pass_ : previous_;
    if (PROBE(top, ea_center_fault)) {
      design_faults_++;
      if (!pass_.fault && !previous_.fault)
        failure(cycle, "ea_center_fault for a pass whose centroid is inside the window");
    }
    if (PROBE(top, ea_singular)) {
      design_reseeds_++;
      if (!pass.singular) failure(cycle, "ea_singular pulsed for a pass whose det w the model finds regular");
      if (!pass.reseeded && mode_ != kModeHold) reseed(pass, cycle);
    }
  }

  int skew(Vkb_rx* top) const {
    const int width = (syms_ == 32 ? 5 : 7) + 2;
    const int raw = int(PROBE(top, fs_skew)) & ((1 << width) - 1);
    return raw >= 1 << (width - 1) ? raw - (1 << width) : raw;
  }

  // every new ea_dgd value lies near the floating-point rule on the taps of the measuring pass whose
  // moments came the estimator latency earlier
  void check_dgd(Vkb_rx* top, uint64_t cycle) {
    const int64_t dgd = PROBE(top, ea_dgd);
    while (!estimates_.empty() && cycle - estimates_.front().cycle > kDgdAgeMax) estimates_.pop_front();
    if (dgd == last_dgd_) return;
    last_dgd_ = dgd;
    checked_++;
    dgd_checks_++;
    const Estimate* nearest = nullptr;
    for (const Estimate& e : estimates_)
      if (cycle - e.cycle >= kDgdAgeMin && (!nearest || std::fabs(e.value - dgd) < std::fabs(nearest->value - dgd)))
        nearest = &e;
    if (!nearest) {
      failure(cycle, "ea_dgd changed to " + std::to_string(dgd) + " without a measuring pass " +
                         std::to_string(kDgdAgeMin) + " to " + std::to_string(kDgdAgeMax) + " clocks earlier");
      return;
    }
    const double difference = std::fabs(nearest->value - dgd);
    worst_dgd_ = std::max(worst_dgd_, difference);
    const int age = int(cycle - nearest->cycle);
    dgd_age_low_ = std::min(dgd_age_low_, age);
    dgd_age_high_ = std::max(dgd_age_high_, age);
    if (difference > kDgdTolerance) mismatch(cycle, blocks_, "ea_dgd", 0, dgd, std::llround(nearest->value));
  }

  void difference(Pass& pass, int set, int read) {
    Cvec taps;
    read_at(pass.start + read + set, set, taps);
    model_.cut_difference(set, taps, pass.span, pass.shift, pass.scale, pass.diff[set]);
  }

  // the read clock is found once from the first w difference that only one read clock explains
  bool learn_read(Pass& pass, const Cvec& w) {
    int found = -1;
    int count = 0;
    for (int read = 0; read <= 16; read++) {
      difference(pass, 0, read);
      if (!shows(pass, 0, w, false)) continue;
      found = found < 0 ? read : found;
      count++;
    }
    if (count != 1) return false;
    read_offset_ = found;
    read_learned_ = true;
    return true;
  }

  // each set's difference is added on its own clock, found on the first pass that shows it
  void add_differences(Pass& pass, uint64_t cycle, const Cvec& w) {
    if (!pass.start) return;
    const int clock = int(cycle - pass.start);
    const bool dropped = pass.generation != generation_ || mode_ == kModeHold || cycle <= hold_until_;
    for (int set = 0; set < 8; set++) {
      if (pass.added[set] || (set >= 4 && !config_.nu)) continue;
      if (clock < read_offset_ + set + 1) continue;
      int learned = set < 4 ? add_offset_[set] : -1;
      if (learned < 0 && add_offset_[0] >= 0) learned = add_offset_[0] + set;
      bool apply = false;
      if (learned >= 0) {
        apply = clock == learned;
        if (apply && set == 0 && !read_learned_ && !dropped) learn_read(pass, w);
        if (apply) difference(pass, set, read_offset_);
      } else if (set < 4 && clock >= 2 * fft_latency_ - 2) {
        difference(pass, set, read_offset_);
        apply = shows(pass, set, w, true);
        if (apply) add_offset_[set] = clock;
      }
      if (!apply && clock >= 2 * fft_latency_ + 24) {
        difference(pass, set, read_offset_);
        apply = true;
      }
      if (!apply) continue;
      pass.added[set] = true;
      if (!dropped) model_.add_difference(set, pass.diff[set]);
    }
  }

  // true when the design's set matches the model with the pending difference, and, where asked,
  // not without it
  bool shows(const Pass& pass, int set, const Cvec& w, bool must_differ) {
    Cvec before;
    model_.coefficients(before);
    bool differs = false;
    bool matches = true;
    for (int k = 0; k < points_; k++) {
      const int i = set * points_ + k;
      const int64_t re = (int64_t(before[i].re) * 256 + 128 + pass.diff[set][2 * k]) >> 8;
      const int64_t im = (int64_t(before[i].im) * 256 + 128 + pass.diff[set][2 * k + 1]) >> 8;
      differs |= std::llabs(w[i].re - before[i].re) > 1 || std::llabs(w[i].im - before[i].im) > 1;
      matches &= std::llabs(w[i].re - re) <= 1 && std::llabs(w[i].im - im) <= 1;
    }
    return (differs || !must_differ) && matches;
  }

  void reseed(Pass& pass, uint64_t cycle) {
    model_.reseed_y();
    pass.reseeded = true;
    generation_++;
    hold_until_ = cycle + kSeedHold;
    reseeds_++;
  }

  void compare_w(uint64_t cycle, const Cvec& w) {
    Cvec model;
    model_.coefficients(model);
    static const char* sets[4] = {"w_xx", "w_xy", "w_yx", "w_yy"};
    bool reload = false;
    for (int i = 0; i < 16 * syms_; i++) {
      checked_++;
      const int64_t dre = std::llabs(w[i].re - model[i].re);
      const int64_t dim = std::llabs(w[i].im - model[i].im);
      worst_ = std::max(worst_, std::max(dre, dim));
      if (dre > 1 || dim > 1) {
        const std::string what = std::string(sets[i / (4 * syms_)]) + (dre > 1 ? ".re" : ".im");
        mismatch(cycle, blocks_, what.c_str(), i % (4 * syms_), dre > 1 ? w[i].re : w[i].im,
                 dre > 1 ? model[i].re : model[i].im);
        reload = true;
      }
    }
    if (reload) model_.load(w);
  }

  void symbols(Vkb_rx* top, uint64_t cycle) {
    blocks_++;
    Word word;
    word.cycle = cycle;
    unpack(PROBE(top, eq_x), syms_, 12, word.symbols[0]);
    unpack(PROBE(top, eq_y), syms_, 12, word.symbols[1]);
    if (spectra_.empty()) {
      failure(cycle, "equalizer word without an input spectrum");
      return;
    }
    word.spectrum[0] = std::move(spectra_.front().first);
    word.spectrum[1] = std::move(spectra_.front().second);
    spectra_.pop_front();

    if (mode_ != kModeDd) {
      Update u;
      u.cycle = cycle + kBlindDelay;
      for (int pol = 0; pol < 2; pol++) {
        u.error[pol].resize(syms_);
        for (int lane = 0; lane < syms_; lane++)
          u.error[pol][lane] =
              front::Adaptation::blind_error(word.symbols[pol][lane], config_.format, mode_ == kModeRde);
        u.spectrum[pol] = word.spectrum[pol];
      }
      schedule(std::move(u));
    }
    ring_[cycle % kRing] = std::move(word);
  }

  // the unit's source multiplexer follows seq_ea_mode one clock late, and blind errors reach it four
  // clocks after their equalizer word, so blind blocks that passed it before the switch still update
  void switch_source(uint64_t cycle, unsigned mode) {
    if (mode == kModeDd) {
      while (!updates_.empty() && updates_.back().cycle > cycle + kDdDelay) updates_.pop_back();
      return;
    }
    for (uint64_t source = cycle + kDdDelay + 1 - kBlindDelay; source < cycle; source++) {
      const Word& word = ring_[source % kRing];
      if (word.cycle != source) continue;
      Update u;
      u.cycle = source + kBlindDelay;
      for (int pol = 0; pol < 2; pol++) {
        u.error[pol].resize(syms_);
        for (int lane = 0; lane < syms_; lane++)
          u.error[pol][lane] = front::Adaptation::blind_error(word.symbols[pol][lane], config_.format, mode == kModeRde);
        u.spectrum[pol] = word.spectrum[pol];
      }
      schedule(std::move(u));
    }
  }

  void schedule(Update&& u) {
    auto at = std::upper_bound(updates_.begin(), updates_.end(), u.cycle,
                               [](uint64_t c, const Update& other) { return c < other.cycle; });
    updates_.insert(at, std::move(u));
  }

  // dd starts with a shift 2 less for its first blocks, but at least 8 and never above the field
  unsigned step(Vkb_rx* top, unsigned mode) {
    const unsigned mu_dd = PROBE(top, cfg_mu_dd);
    unsigned shift = PROBE(top, cfg_mu);
    if (entry_mode_ == kModeDd && entry_blocks_ < kEntryBlocks)
      shift = mu_dd >= kEntryShiftMin + 2 ? mu_dd - 2 : std::min(mu_dd, kEntryShiftMin);
    else if (entry_mode_ == kModeDd)
      shift = mu_dd;
    if (entry_mode_ != kModeDd)
      entry_blocks_ = 0;
    else if (PROBE(top, cd_valid) && entry_blocks_ < kEntryBlocks)
      entry_blocks_++;
    entry_mode_ = mode;
    return shift;
  }

  // each decision word belongs to the equalizer word of the decision return time before it
  void decision(Vkb_rx* top, uint64_t cycle) {
    Cvec d[2];
    unpack(PROBE(top, fs_dd_x), syms_, 12, d[0]);
    unpack(PROBE(top, fs_dd_y), syms_, 12, d[1]);
    const uint64_t source = cycle >= uint64_t(decision_return_) ? cycle - decision_return_ : 0;
    const Word& word = ring_[source % kRing];
    if (!source || word.cycle != source) {
      if (!pairing_reported_) {
        pairing_reported_ = true;
        failure(cycle, "fs_dd word without an equalizer word " + std::to_string(decision_return_) + " clocks before");
      }
      return;
    }
    paired_++;
    if (unit_mode_ != kModeDd) return;
    Update u;
    u.cycle = cycle + kDdDelay;
    for (int pol = 0; pol < 2; pol++) {
      u.error[pol].resize(syms_);
      for (int lane = 0; lane < syms_; lane++)
        u.error[pol][lane] = front::Adaptation::dd_error(word.symbols[pol][lane], d[pol][lane]);
      u.spectrum[pol] = word.spectrum[pol];
    }
    schedule(std::move(u));
  }

  int syms_;
  int points_;
  int fft_latency_;
  int decision_return_;
  front::Adaptation model_;
  front::Adaptation::Config config_;
  unsigned mode_ = 0;
  unsigned unit_mode_ = 0;
  int mode_changes_ = 0;
  static const int kModeLog = 16;
  // mode as the unit holds it, one clock behind the sequencer, and blocks since dd started
  unsigned entry_mode_ = 0;
  int entry_blocks_ = 0;
  unsigned step_ = 10;
  uint64_t hold_until_ = 0;
  uint64_t resync_at_ = 0;
  int64_t blocks_ = 0;
  std::deque<std::pair<Cvec, Cvec>> spectra_;
  std::vector<Word> ring_ = std::vector<Word>(kRing);
  bool pairing_reported_ = false;
  std::deque<Update> updates_;

  Pass pass_;
  int64_t blocks_since_pass_ = 0;
  int pending_shift_ = 0;
  Pass previous_;
  unsigned generation_ = 0;
  int add_offset_[4] = {-1, -1, -1, -1};
  int read_offset_ = 3;
  bool read_learned_ = false;
  std::vector<Snapshot> snapshots_ = std::vector<Snapshot>(kSnapshots);
  int64_t passes_ = 0;
  int64_t shifts_ = 0;
  int64_t reseeds_ = 0;
  int64_t design_reseeds_ = 0;
  int64_t paired_ = 0;
  int64_t last_dgd_ = 0;
  int64_t dgd_checks_ = 0;
  double worst_dgd_ = 0;
  int64_t design_faults_ = 0;
  int last_skew_ = 0;
  int dgd_age_low_ = 1 << 30;
  int dgd_age_high_ = 0;
  std::deque<Estimate> estimates_;
};

}  // namespace

void add_front_compares(CompareList& list, int syms) {
  list.emplace_back(new IcCompare(syms));
  list.emplace_back(new TrCompare(syms));
  CdCompare* cd = new CdCompare(syms);
  list.emplace_back(cd);
  list.emplace_back(new FftCompare(cd));
  EqCompare* eq = new EqCompare(syms);
  list.emplace_back(eq);
  list.emplace_back(new PowerCompare(eq));
  list.emplace_back(new EaCompare(syms));
}

}  // namespace kb
