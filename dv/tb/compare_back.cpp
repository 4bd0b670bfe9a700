#include <array>
#include <cmath>
#include <complex>
#include <cstdio>
#include <deque>
#include <string>

#include "Vkb_rx.h"
#include "Vkb_rx___024root.h"
#include "compare.h"
#include "rx_back.h"

#define PROBE(top, name) ((top)->rootp->kb_rx__DOT__u_probe_back__DOT__##name)

namespace kb {

namespace {

const double kPi = 3.141592653589793;

// words that a lock flag may lead or lag the model by
const int kLockWords = 32;
const int kDerotateLsb = 2;
const int kDecisionLsb = 3;
const int kPrintLimit = 12;
const int kFrameLog = 40;
// words after seq_cpr_en rises before the first anchor decision must have been applied
const int kAnchorWords = 16;
// words after seq_cpr_en rises in which the anchor may still work on words
// that entered the search before the enable
const int kEnableWords = 32;

template <class T>
uint64_t field(const T& value, int lo, int width) {
  return (uint64_t(value) >> lo) & ((uint64_t(1) << width) - 1);
}

template <std::size_t N>
uint64_t field(const VlWide<N>& value, int lo, int width) {
  uint64_t out = 0;
  for (int b = 0; b < width; b++) out |= uint64_t((value[(lo + b) / 32] >> ((lo + b) % 32)) & 1) << b;
  return out;
}

int signed_field(uint64_t value, int width) { return int(int64_t(value << (64 - width)) >> (64 - width)); }

template <class T>
void read_symbols(const T& bus, int syms, std::vector<IQ>& out) {
  out.resize(syms);
  for (int i = 0; i < syms; i++) {
    out[i].re = signed_field(field(bus, 24 * i, 12), 12);
    out[i].im = signed_field(field(bus, 24 * i + 12, 12), 12);
  }
}

template <class T>
void read_lanes(const T& bus, int syms, int width, std::vector<uint8_t>& out) {
  out.resize(syms);
  for (int i = 0; i < syms; i++) out[i] = uint8_t(field(bus, width * i, width));
}

template <class T>
void read_phases(const T& bus, int syms, std::vector<uint16_t>& out) {
  out.resize(syms);
  for (int i = 0; i < syms; i++) out[i] = uint16_t(field(bus, 16 * i, 16));
}

// every boundary signal of one clock, read once and shared by the units
struct Snapshot {
  uint64_t cycle = ~uint64_t(0);
  bool rst_n = false;
  int format = 0;
  FsConfig fs_config;
  FrConfig fr_config;
  CprConfig cpr_config;
  bool fs_en = false, fr_en = false, cpr_en = false, dm_en = false;
  bool eq_valid = false;
  std::vector<IQ> eq_x, eq_y;
  BackWord fs, fr, cpr, dd;
  bool train_word = false;
  bool fs_lock = false, swap = false, conj_x = false, conj_y = false;
  bool fr_lock = false, cpr_lock = false;
  bool slip[2] = {false, false};
  int32_t fr_freq = 0;
  bool ret_valid = false;
  std::vector<IQ> ret_x, ret_y;
  uint32_t dm_snr = 0;
  int pilot_bits = 0, pilot_errs = 0;
  bool llr_valid = false, llr_sof = false;
  std::vector<int> llr;
};

Snapshot g_snapshot;

const Snapshot& snapshot(Vkb_rx* top, uint64_t cycle, int syms) {
  Snapshot& s = g_snapshot;
  if (s.cycle == cycle) return s;
  s.cycle = cycle;
  s.rst_n = PROBE(top, core_rst_n);
  s.format = PROBE(top, cfg_format);
  s.fs_config.pilot_k = PROBE(top, cfg_pilot_k);
  s.fs_config.sf_words = PROBE(top, cfg_sf_words);
  s.fs_config.train_words = PROBE(top, cfg_train_words);
  s.fs_config.fs_miss = PROBE(top, cfg_fs_miss);
  s.fs_config.fs_hits = PROBE(top, cfg_fs_hits);
  s.fs_config.fs_thresh = PROBE(top, cfg_fs_thresh);
  s.fr_config.fine_kp = PROBE(top, cfg_fine_kp);
  s.fr_config.fine_ki = PROBE(top, cfg_fine_ki);
  s.fr_config.coarse_avg = PROBE(top, cfg_coarse_avg);
  s.fr_config.long_lag = PROBE(top, cfg_long_lag);
  s.cpr_config.format = s.format;
  s.cpr_config.angles = PROBE(top, cfg_angles);
  s.cpr_config.bps_win = PROBE(top, cfg_bps_win);
  s.cpr_config.slip_m = PROBE(top, cfg_slip_m);
  s.cpr_config.pherr_bound = PROBE(top, cfg_pherr_bound);
  s.fs_en = PROBE(top, seq_fs_en);
  s.fr_en = PROBE(top, seq_fr_en);
  s.cpr_en = PROBE(top, seq_cpr_en);
  s.dm_en = PROBE(top, seq_dm_en);

  s.eq_valid = PROBE(top, eq_valid);
  if (s.eq_valid) {
    read_symbols(PROBE(top, eq_x), syms, s.eq_x);
    read_symbols(PROBE(top, eq_y), syms, s.eq_y);
  }

  s.fs.valid = PROBE(top, fs_valid);
  if (s.fs.valid) {
    s.fs.sof = PROBE(top, fs_sof);
    s.fs.epoch = PROBE(top, fs_epoch);
    read_symbols(PROBE(top, fs_x), syms, s.fs.x);
    read_symbols(PROBE(top, fs_y), syms, s.fs.y);
    read_lanes(PROBE(top, fs_tag), syms, 2, s.fs.tag);
    read_lanes(PROBE(top, fs_ref_x), syms, 2, s.fs.ref_x);
    read_lanes(PROBE(top, fs_ref_y), syms, 2, s.fs.ref_y);
  }
  s.fs_lock = PROBE(top, fs_lock);
  s.train_word = PROBE(top, fs_train_word);
  s.swap = PROBE(top, fs_swap);
  s.conj_x = PROBE(top, fs_conj_x);
  s.conj_y = PROBE(top, fs_conj_y);

  s.fr.valid = PROBE(top, fr_valid);
  if (s.fr.valid) {
    s.fr.sof = PROBE(top, fr_sof);
    s.fr.epoch = PROBE(top, fr_epoch);
    read_symbols(PROBE(top, fr_x), syms, s.fr.x);
    read_symbols(PROBE(top, fr_y), syms, s.fr.y);
    read_lanes(PROBE(top, fr_tag), syms, 2, s.fr.tag);
    read_lanes(PROBE(top, fr_ref_x), syms, 2, s.fr.ref_x);
    read_lanes(PROBE(top, fr_ref_y), syms, 2, s.fr.ref_y);
    read_phases(PROBE(top, fr_nco_x), syms, s.fr.nco_x);
    read_phases(PROBE(top, fr_nco_y), syms, s.fr.nco_y);
  }
  s.fr_lock = PROBE(top, fr_lock);
  s.fr_freq = int32_t(PROBE(top, fr_freq));

  s.cpr.valid = PROBE(top, cpr_valid);
  if (s.cpr.valid) {
    s.cpr.sof = PROBE(top, cpr_sof);
    s.cpr.epoch = PROBE(top, cpr_epoch);
    read_symbols(PROBE(top, cpr_x), syms, s.cpr.x);
    read_symbols(PROBE(top, cpr_y), syms, s.cpr.y);
    read_lanes(PROBE(top, cpr_tag), syms, 2, s.cpr.tag);
    read_lanes(PROBE(top, cpr_ref_x), syms, 2, s.cpr.ref_x);
    read_lanes(PROBE(top, cpr_ref_y), syms, 2, s.cpr.ref_y);
  }
  s.cpr_lock = PROBE(top, cpr_lock);
  s.dd.valid = PROBE(top, cpr_dd_valid);
  if (s.dd.valid) {
    read_symbols(PROBE(top, cpr_dd_x), syms, s.dd.x);
    read_symbols(PROBE(top, cpr_dd_y), syms, s.dd.y);
  }
  s.slip[0] = PROBE(top, cpr_slip_x);
  s.slip[1] = PROBE(top, cpr_slip_y);
  s.ret_valid = PROBE(top, fs_dd_valid);
  if (s.ret_valid) {
    read_symbols(PROBE(top, fs_dd_x), syms, s.ret_x);
    read_symbols(PROBE(top, fs_dd_y), syms, s.ret_y);
  }

  s.dm_snr = PROBE(top, dm_snr);
  s.pilot_bits = PROBE(top, dm_pilot_bits);
  s.pilot_errs = PROBE(top, dm_pilot_errs);
  s.llr_valid = PROBE(top, llr_valid);
  s.llr_sof = PROBE(top, llr_sof);
  if (s.llr_valid) {
    s.llr.resize(12 * syms);
    for (int i = 0; i < 12 * syms; i++) s.llr[i] = signed_field(field(PROBE(top, llr_data), 8 * i, 8), 8);
  }
  return s;
}

std::string iq_text(IQ v) { return "(" + std::to_string(v.re) + "," + std::to_string(v.im) + ")"; }

class BackCompare : public UnitCompare {
 public:
  BackCompare(const char* name, int syms) : name_(name), syms_(syms) {}
  const char* unit() const override { return name_; }
  int64_t checked() const override { return checked_; }
  // a unit that never saw a word has not been checked, so it fails
  int64_t mismatches() const override { return mismatches_ + (checked_ == 0); }

 protected:
  void mismatch(uint64_t cycle, int64_t word, int lane, const std::string& what, const std::string& expected,
                const std::string& seen) {
    if (mismatches_++ < kPrintLimit)
      std::printf("compare %s mismatch clk %llu word %lld lane %d: %s, model %s, design %s\n", name_,
                  (unsigned long long)cycle, (long long)word, lane, what.c_str(), expected.c_str(), seen.c_str());
  }
  void note(uint64_t cycle, const std::string& what) {
    if (notes_++ < kPrintLimit) std::printf("compare %s clk %llu: %s\n", name_, (unsigned long long)cycle, what.c_str());
  }

  const char* name_;
  int syms_;
  int64_t checked_ = 0;
  int64_t mismatches_ = 0;
  int notes_ = 0;
};

bool same_side(const BackWord& a, const BackWord& b) {
  return a.sof == b.sof && a.tag == b.tag && a.ref_x == b.ref_x && a.ref_y == b.ref_y;
}

// frame synchronizer

class FsCompare : public BackCompare {
 public:
  explicit FsCompare(int syms) : BackCompare("fs", syms), model_(syms) {}

  void sample(Vkb_rx* top, uint64_t cycle) override {
    const Snapshot& s = snapshot(top, cycle, syms_);
    log_flags(s, cycle);
    if (!s.rst_n || !s.fs_en) {
      model_.reset();
      queue_.clear();
      synced_ = false;
      differ_ = 0;
      return;
    }
    if (s.eq_valid) {
      model_.configure(s.fs_config);
      BackWord out;
      if (model_.step(s.eq_x, s.eq_y, out)) {
        queue_.push_back(out);
        if (queue_.size() > 64) queue_.pop_front();
      }
      in_words_++;
      moments(s, cycle);
      check_lock(s, cycle);
    }
    if (s.fs.valid) check_word(s, cycle);
    check_train_word(s, cycle);
    check_return(s, cycle);
  }

  std::string summary() const override {
    char text[200];
    std::snprintf(text, sizeof text,
                  "fs: %lld words compared, %lld mismatches, %d lock edges in the model, %d in the design, %lld "
                  "decision return words exact",
                  (long long)checked_, (long long)mismatches_, model_edges_, design_edges_, (long long)returned_);
    return text;
  }

 private:
  // decision return path
  // D is found on the first returned word after a lock and then held.
  void check_return(const Snapshot& s, uint64_t cycle) {
    if (!s.rst_n || !s.fs_lock) {
      decisions_.clear();
      return_delay_[0] = return_delay_[1] = -1;
      return_reported_ = false;
      return;
    }
    if (s.dd.valid) {
      decisions_.push_back(Decisions{cycle, s.dd.x, s.dd.y});
      if (decisions_.size() > 8) decisions_.pop_front();
    }
    if (!s.ret_valid) return;
    int current = -1;
    for (int k = 0; k < int(decisions_.size()); k++)
      if (decisions_[k].cycle + 1 == cycle) current = k;
    if (current < 2) {
      if (!return_reported_)
        mismatch(cycle, out_words_, -1, "fs_dd_valid without cpr_dd words 1, and two more, clocks before", "words",
                 "none");
      return_reported_ = true;
      return;
    }
    for (int side = 0; side < 2; side++) {
      const int output = s.swap ? 1 - side : side;
      const bool conj = output ? s.conj_y : s.conj_x;
      std::vector<IQ> stream;
      for (int k = current - 2; k <= current; k++) {
        const std::vector<IQ>& w = output ? decisions_[k].y : decisions_[k].x;
        stream.insert(stream.end(), w.begin(), w.end());
      }
      const std::vector<IQ>& seen = side ? s.ret_y : s.ret_x;
      auto matches = [&](int delay, int& lane) {
        for (lane = 0; lane < syms_; lane++) {
          IQ v = stream[lane + delay];
          if (conj) v.im = saturate(-int64_t(v.im), 12);
          if (v != seen[lane]) return false;
        }
        return true;
      };
      int lane = 0;
      if (return_delay_[side] < 0) {
        const int preferred = model_.delay(output);
        if (preferred >= 0 && preferred < 2 * syms_ && matches(preferred, lane)) {
          return_delay_[side] = preferred;
        } else {
          for (int d = 0; d < 2 * syms_ && return_delay_[side] < 0; d++)
            if (matches(d, lane)) return_delay_[side] = d;
          if (return_delay_[side] < 0) {
            if (!return_reported_)
              mismatch(cycle, out_words_, -1, std::string("fs_dd_") + (side ? "y" : "x") +
                                                 " against cpr_dd at every rotation", "a rotation", "none");
            return_reported_ = true;
            return;
          }
          note(cycle, std::string("fs_dd_") + (side ? "y" : "x") + " returned with D " +
                          std::to_string(return_delay_[side]) + ", model D " + std::to_string(preferred));
        }
      }
      if (!matches(return_delay_[side], lane)) {
        IQ v = stream[lane + return_delay_[side]];
        if (conj) v.im = saturate(-int64_t(v.im), 12);
        mismatch(cycle, out_words_, lane, std::string("fs_dd_") + (side ? "y" : "x"), iq_text(v),
                 iq_text(seen[lane]));
        return;
      }
    }
    returned_++;
  }

  struct Decisions {
    uint64_t cycle;
    std::vector<IQ> x, y;
  };
  std::deque<Decisions> decisions_;
  int return_delay_[2] = {-1, -1};
  bool return_reported_ = false;
  int64_t returned_ = 0;

  // signal-to-noise ratio of the equalizer output from its second and fourth
  // moments, with the kurtosis of the format and circular Gaussian noise
  void moments(const Snapshot& s, uint64_t cycle) {
    for (int i = 0; i < syms_; i++)
      for (const IQ& v : {s.eq_x[i], s.eq_y[i]}) {
        const double p = (double(v.re) * v.re + double(v.im) * v.im) / (512.0 * 512.0);
        m2_ += p;
        m4_ += p * p;
        count_++;
      }
    if (in_words_ % std::max(1, s.fs_config.sf_words)) return;
    const double m2 = m2_ / count_, m4 = m4_ / count_;
    const double kurtosis = s.format == FMT_QAM16 ? 1.32 : s.format == FMT_QAM64 ? 435.0 / 315.0 : 1.0;
    const double signal = std::sqrt(std::max(0.0, (2 * m2 * m2 - m4) / (2 - kurtosis)));
    if (moment_lines_++ < kFrameLog)
      std::printf("compare fs clk %llu: equalizer output power %.3f, Es/N0 %.1f dB from the moments\n",
                  (unsigned long long)cycle, m2, 10 * std::log10(signal / std::max(1e-9, m2 - signal)));
    m2_ = m4_ = 0;
    count_ = 0;
  }

  // enables and lock flags of the back end, logged on every change
  void log_flags(const Snapshot& s, uint64_t cycle) {
    const int flags = s.rst_n | s.fs_en << 1 | s.fr_en << 2 | s.cpr_en << 3 | s.dm_en << 4 | s.fs_lock << 5 |
                      s.fr_lock << 6 | s.cpr_lock << 7;
    if (flags == flags_was_) return;
    flags_was_ = flags;
    if (flag_lines_++ >= 4 * kFrameLog) return;
    std::printf("compare flags clk %llu: rst_n %d enables fs %d fr %d cpr %d dm %d, locks fs %d fr %d cpr %d\n",
                (unsigned long long)cycle, s.rst_n, s.fs_en, s.fr_en, s.cpr_en, s.dm_en, s.fs_lock, s.fr_lock,
                s.cpr_lock);
  }

  void check_lock(const Snapshot& s, uint64_t cycle) {
    const bool model_lock = model_.locked();
    if (model_lock != model_was_) model_edges_++;
    if (s.fs_lock != design_was_) design_edges_++;
    if (model_lock && !model_was_) model_rise_ = in_words_;
    if (s.fs_lock && !design_was_) design_rise_ = in_words_;
    if (model_lock && s.fs_lock && !(model_was_ && design_was_)) {
      if (model_.swap() != s.swap || model_.conj(0) != s.conj_x || model_.conj(1) != s.conj_y) {
        char e[64], d[64];
        std::snprintf(e, sizeof e, "swap %d conj %d %d", model_.swap(), model_.conj(0), model_.conj(1));
        std::snprintf(d, sizeof d, "swap %d conj %d %d", s.swap, s.conj_x, s.conj_y);
        mismatch(cycle, in_words_, -1, "lock settings", e, d);
      }
      char text[160];
      std::snprintf(text, sizeof text, "lock taken, model delays %d and %d symbols, design lock %lld words after the model",
                    model_.delay(0), model_.delay(1), (long long)(design_rise_ - model_rise_));
      note(cycle, text);
    }
    model_was_ = model_lock;
    design_was_ = s.fs_lock;
    differ_ = model_lock == s.fs_lock ? 0 : differ_ + 1;
    if (differ_ == kLockWords)
      mismatch(cycle, in_words_, -1, "fs_lock disagrees for " + std::to_string(kLockWords) + " words",
               std::to_string(model_lock), std::to_string(s.fs_lock));
  }

  // the pulse leads the first word of a superframe by two clocks
  void check_train_word(const Snapshot& s, uint64_t cycle) {
    const bool start = s.fs.valid && s.fs.sof;
    if (pulse_[cycle % 2] != start && pulse_valid_ >= 2) {
      mismatch(cycle, out_words_, -1, "fs_train_word two clocks before fs_sof", std::to_string(start),
               std::to_string(pulse_[cycle % 2]));
    }
    pulse_[cycle % 2] = s.train_word;
    pulse_valid_ = s.fs_lock ? pulse_valid_ + 1 : 0;
  }

  void check_word(const Snapshot& s, uint64_t cycle) {
    if (!synced_) {
      while (!queue_.empty() && (queue_.front().x != s.fs.x || queue_.front().y != s.fs.y)) queue_.pop_front();
      if (queue_.empty()) {
        if (!unmatched_reported_)
          mismatch(cycle, out_words_, -1, "no model word matches the first fs word", "-", iq_text(s.fs.x[0]));
        unmatched_reported_ = true;
        return;
      }
      synced_ = true;
    }
    out_words_++;
    if (queue_.empty()) {
      mismatch(cycle, out_words_, -1, "fs_valid without a model word", "none", "word");
      synced_ = false;
      return;
    }
    BackWord expected = queue_.front();
    queue_.pop_front();
    checked_++;
    if (expected.sof != s.fs.sof) {
      mismatch(cycle, out_words_, -1, "fs_sof", std::to_string(expected.sof), std::to_string(s.fs.sof));
      return;
    }
    for (int i = 0; i < syms_; i++) {
      std::string what;
      std::string e, d;
      if (expected.x[i] != s.fs.x[i] || expected.y[i] != s.fs.y[i]) {
        what = "symbol x,y";
        e = iq_text(expected.x[i]) + iq_text(expected.y[i]);
        d = iq_text(s.fs.x[i]) + iq_text(s.fs.y[i]);
      } else if (expected.tag[i] != s.fs.tag[i]) {
        what = "tag";
        e = std::to_string(expected.tag[i]);
        d = std::to_string(s.fs.tag[i]);
      } else if (expected.ref_x[i] != s.fs.ref_x[i] || expected.ref_y[i] != s.fs.ref_y[i]) {
        what = "known value x,y";
        e = std::to_string(expected.ref_x[i]) + "," + std::to_string(expected.ref_y[i]);
        d = std::to_string(s.fs.ref_x[i]) + "," + std::to_string(s.fs.ref_y[i]);
      }
      if (!what.empty()) {
        mismatch(cycle, out_words_, i, what, e, d);
        return;
      }
    }
  }

  FrameSync model_;
  std::deque<BackWord> queue_;
  bool synced_ = false;
  bool unmatched_reported_ = false;
  bool model_was_ = false;
  bool design_was_ = false;
  int differ_ = 0;
  int flags_was_ = -1;
  bool pulse_[2] = {false, false};
  int pulse_valid_ = 0;
  double m2_ = 0, m4_ = 0;
  int64_t count_ = 0;
  int moment_lines_ = 0;
  int flag_lines_ = 0;
  int model_edges_ = 0;
  int design_edges_ = 0;
  int64_t in_words_ = 0;
  int64_t out_words_ = 0;
  int64_t model_rise_ = 0;
  int64_t design_rise_ = 0;
};

// frequency recovery

class FrCompare : public BackCompare {
 public:
  explicit FrCompare(int syms) : BackCompare("fr", syms) {
    for (int d = 0; d < kCandidates; d++) candidates_.push_back(Candidate{Nco(syms), true, 0});
    history_.resize(kHistory);
  }

  void sample(Vkb_rx* top, uint64_t cycle) override {
    const Snapshot& s = snapshot(top, cycle, syms_);
    Past& now = history_[cycle % kHistory];
    now.fs = s.fs;
    now.conj_x = s.conj_x;
    now.conj_y = s.conj_y;
    now.freq = s.fr_freq;
    now.enable = s.fr_en && s.rst_n;
    if (!s.rst_n) {
      restart();
      return;
    }
    check_step(s, cycle);
    if (!s.fr.valid || cycle < kHistory) return;
    words_++;

    // side information and derotation against the fs word 9 clocks before
    const Past& in = history_[(cycle - 9) % kHistory];
    if (!in.fs.valid || !same_side(in.fs, s.fr)) {
      mismatch(cycle, words_, -1, "side information 9 clocks after fs", in.fs.valid ? "fs word" : "no fs word",
               "fr word");
    } else {
      check_derotation(s, in, cycle);
    }
    check_continuity(s, cycle);
    check_nco(s, cycle);
    check_lock(s, cycle);
    accumulate_training(s, cycle);
    loop_word(s, cycle);
    checked_++;
  }

  // a run in which no pilot loop update could be matched has not measured the loop
  int64_t mismatches() const override { return mismatches_ + (checked_ == 0) + (loop_steps_ == 0); }

  std::string summary() const override {
    const int delay = found_delay_;
    char text[400];
    std::snprintf(text, sizeof text,
                  "fr: %lld words, %lld mismatches, nco matches with fr_freq taken %d clocks before fr_valid, largest "
                  "derotation error %d LSB, mean pilot pair angle %.2f degrees, %lld fr_freq steps of which %lld "
                  "training estimates and %lld pilot loop updates, fine loop delay %d to %d clocks",
                  (long long)checked_, (long long)mismatches_, delay, worst_derotation_,
                  std::arg(average_) * 180 / kPi, (long long)steps_, (long long)estimate_steps_,
                  (long long)loop_steps_, loop_steps_ ? loop_delay_low_ : -1, loop_delay_high_);
    return text;
  }

 private:
  static const int kCandidates = 28;
  static const int kHistory = 32;
  struct Candidate {
    Nco nco;
    bool alive;
    int64_t matched;
  };
  struct Past {
    BackWord fs;
    bool conj_x = false, conj_y = false;
    int32_t freq = 0;
    bool enable = false;
  };

  void restart() {
    for (auto& c : candidates_) {
      c.nco.reset();
      c.alive = true;
      c.matched = 0;
    }
    nco_reported_ = false;
    have_last_ = false;
    stage_ = 0;
  }

  void check_derotation(const Snapshot& s, const Past& in, uint64_t cycle) {
    for (int pol = 0; pol < 2; pol++)
      for (int i = 0; i < syms_; i++) {
        const IQ v = pol ? in.fs.y[i] : in.fs.x[i];
        const uint16_t ph = pol ? s.fr.nco_y[i] : s.fr.nco_x[i];
        const std::complex<double> r =
            std::complex<double>(v.re, v.im) * std::polar(1.0, -2 * kPi * ph / 65536.0);
        const IQ expected{saturate(std::lround(r.real()), 12), saturate(std::lround(r.imag()), 12)};
        const IQ seen = pol ? s.fr.y[i] : s.fr.x[i];
        const int error = std::max(std::abs(expected.re - seen.re), std::abs(expected.im - seen.im));
        worst_derotation_ = std::max(worst_derotation_, error);
        if (error > kDerotateLsb) {
          mismatch(cycle, words_, i, std::string("derotation of ") + (pol ? "y" : "x"), iq_text(expected),
                   iq_text(seen));
          return;
        }
      }
  }

  // the lane phases of a word differ by floor(f / 2^16) or one more, and lane 0
  // follows the last lane of the word before with the step of that word
  void check_continuity(const Snapshot& s, uint64_t cycle) {
    const bool opposite = s.conj_x != s.conj_y;
    const std::vector<uint16_t>& ph = (opposite && s.conj_x) ? s.fr.nco_y : s.fr.nco_x;
    int low = 1 << 20, high = -(1 << 20);
    for (int i = 1; i < syms_; i++) {
      const int step = int16_t(uint16_t(ph[i] - ph[i - 1]));
      low = std::min(low, step);
      high = std::max(high, step);
    }
    const bool steady = high - low <= 1 || (high - low == 65535);
    if (!steady) mismatch(cycle, words_, -1, "nco phase step inside a word", "steps within 1", std::to_string(high - low));
    if (have_last_) {
      const int step = int16_t(uint16_t(ph[0] - last_phase_));
      if (step < last_low_ - 1 || step > last_high_ + 1)
        mismatch(cycle, words_, 0, "nco phase step at the word boundary", std::to_string(last_low_),
                 std::to_string(step));
    }
    last_phase_ = ph[syms_ - 1];
    last_low_ = low;
    last_high_ = high;
    have_last_ = s.fr_en;
  }

  void check_nco(const Snapshot& s, uint64_t cycle) {
    // words in flight pass unrotated once the enable falls
    disabled_ = s.fr_en ? 0 : disabled_ + 1;
    if (!s.fr_en) {
      restart();
      for (int i = 0; i < syms_ && disabled_ > 9; i++)
        if (s.fr.nco_x[i] || s.fr.nco_y[i]) {
          mismatch(cycle, words_, i, "nco phase while seq_fr_en is low", "0,0",
                   std::to_string(s.fr.nco_x[i]) + "," + std::to_string(s.fr.nco_y[i]));
          break;
        }
      return;
    }
    if (nco_reported_) return;
    const bool opposite = s.conj_x != s.conj_y;
    std::vector<uint32_t> phase;
    int alive = 0;
    for (int d = 0; d < kCandidates; d++) {
      Candidate& c = candidates_[d];
      if (!c.alive) continue;
      const Past& then = history_[(cycle - d) % kHistory];
      if (!then.enable) c.nco.reset();
      c.nco.step(then.enable ? then.freq : 0, phase);
      for (int i = 0; i < syms_ && c.alive; i++) {
        uint16_t x = uint16_t(phase[i] >> 16), y = x;
        if (opposite && s.conj_x) x = uint16_t(-x);
        if (opposite && s.conj_y) y = uint16_t(-y);
        if (x != s.fr.nco_x[i] || y != s.fr.nco_y[i]) {
          c.alive = false;
          if (c.matched >= best_matched_) {
            best_matched_ = c.matched;
            best_text_ = std::to_string(x) + "," + std::to_string(y) + " on lane " + std::to_string(i);
            best_seen_ = std::to_string(s.fr.nco_x[i]) + "," + std::to_string(s.fr.nco_y[i]);
          }
        }
      }
      if (c.alive) {
        c.matched++;
        alive++;
      }
    }
    if (alive && alive < kCandidates / 2)
      for (int d = kCandidates - 1; d >= 0; d--)
        if (candidates_[d].alive) found_delay_ = d;
    if (!alive) {
      mismatch(cycle, words_, -1, "nco phase, no alignment of fr_freq matches", best_text_, best_seen_);
      nco_reported_ = true;
    }
  }

  void check_lock(const Snapshot& s, uint64_t cycle) {
    const bool opposite = s.conj_x != s.conj_y;
    std::complex<double> pairs;
    bool any = false;
    for (int pol = 0; pol < 2; pol++)
      for (int i = 0; i < syms_; i++) {
        if (s.fr.tag[i] == TAG_TRAIN) have_pilot_[pol] = false;
        if (s.fr.tag[i] != TAG_PILOT) continue;
        const IQ v = pol ? s.fr.y[i] : s.fr.x[i];
        const uint8_t ref = pol ? s.fr.ref_y[i] : s.fr.ref_x[i];
        std::complex<double> z = std::complex<double>(v.re, v.im) *
                                 std::complex<double>((ref & 1) ? -1 : 1, (ref & 2) ? 1 : -1);
        if (opposite && (pol ? s.conj_y : s.conj_x)) z = std::conj(z);
        if (have_pilot_[pol]) {
          pairs += z * std::conj(last_pilot_[pol]);
          any = true;
        }
        last_pilot_[pol] = z;
        have_pilot_[pol] = true;
      }
    if (s.fr.sof && std::abs(frame_pairs_) > 0) {
      if (frame_lines_++ < kFrameLog)
        std::printf("compare fr clk %llu: superframe pilot pair angle %.2f degrees, fr_freq %d, fr_lock %d\n",
                    (unsigned long long)cycle, std::arg(frame_pairs_) * 180 / kPi, s.fr_freq, s.fr_lock);
      frame_pairs_ = 0;
    }
    // fr_lock from the start of the pilot loop
    if (stage_ < 2) {
      tracking_average_ = 0;
      pair_words_ = 0;
      model_lock_ = false;
    }
    if (any) {
      frame_pairs_ += pairs;
      average_ += (pairs - average_) / 16.0;
      if (stage_ == 2) {
        tracking_average_ += (pairs - tracking_average_) / 16.0;
        pair_words_++;
        const double re = tracking_average_.real(), im = std::fabs(tracking_average_.imag());
        if (pair_words_ >= 64 && im * 8 <= re) model_lock_ = true;
        if (im * 2 > re) model_lock_ = false;
      }
    }
    lock_differs_ = s.fr_lock != model_lock_ ? lock_differs_ + 1 : 0;
    if (lock_differs_ == kLockWords)
      mismatch(cycle, words_, -1, "fr_lock for " + std::to_string(kLockWords) + " words", std::to_string(model_lock_),
               std::to_string(s.fr_lock));
  }

  // training estimates of the superframes seen, lag 1 and the long lag, from
  // the derotated words that the estimator itself sees
  void accumulate_training(const Snapshot& s, uint64_t cycle) {
    const bool opposite = s.conj_x != s.conj_y;
    const int lag = std::max(1, s.fr_config.long_lag);
    if (s.fr.sof) {
      for (int pol = 0; pol < 2; pol++) train_z_[pol].clear();
      current_[0] = current_[1] = 0;
      in_training_ = true;
      train_start_ = cycle;
    }
    bool any = false;
    for (int pol = 0; pol < 2; pol++)
      for (int i = 0; i < syms_; i++) {
        if (s.fr.tag[i] != TAG_TRAIN) continue;
        any = true;
        const IQ v = pol ? s.fr.y[i] : s.fr.x[i];
        const uint8_t ref = pol ? s.fr.ref_y[i] : s.fr.ref_x[i];
        std::complex<double> z = std::complex<double>(v.re, v.im) *
                                 std::complex<double>((ref & 1) ? -1 : 1, (ref & 2) ? 1 : -1);
        if (opposite && (pol ? s.conj_y : s.conj_x)) z = std::conj(z);
        std::vector<std::complex<double>>& h = train_z_[pol];
        h.push_back(z);
        const size_t n = h.size();
        if (n > 1) current_[0] += h[n - 1] * std::conj(h[n - 2]);
        if (int(n) > lag) current_[1] += h[n - 1] * std::conj(h[n - 1 - lag]);
      }
    if (in_training_ && !any) {
      in_training_ = false;
      estimates_.push_front(Estimate{{current_[0], current_[1]}, train_start_});
      if (estimates_.size() > 15) estimates_.pop_back();
    }
  }

  // estimate steps in order, then the pilot loop
  // The latency from a training to its step is not known, so an estimate may
  // come from any of the last three averaging windows.
  void check_step(const Snapshot& s, uint64_t cycle) {
    const int64_t step = int64_t(int32_t(uint32_t(s.fr_freq) - uint32_t(freq_was_)));
    freq_was_ = s.fr_freq;
    if (!s.fr_en || !s.rst_n) {
      stage_ = 0;
      return;
    }
    if (!step) return;
    steps_++;
    if (stage_ == 2) {
      check_loop_step(s, cycle, step);
      return;
    }

    const bool coarse = stage_ == 0;
    stage_++;
    proportional_ = 0;
    loop_started_ = false;
    const int average = std::max(1, s.fr_config.coarse_avg);
    const int lag = coarse ? 1 : std::max(1, s.fr_config.long_lag);
    std::string text;
    for (int skip = 0; skip < 3; skip++) {
      if (int(estimates_.size()) < skip + average) break;
      std::complex<double> sum;
      bool after = true;
      for (int k = skip; k < skip + average; k++) {
        sum += estimates_[k].sum[coarse ? 0 : 1];
        after = after && estimates_[k].start > coarse_cycle_;
      }
      if (!coarse && !after) break;
      const double expected = std::arg(sum) / (2 * kPi) / lag * 4294967296.0;
      if (std::fabs(step - expected) < kEstimateTolerance / lag) {
        estimate_steps_++;
        if (coarse) coarse_cycle_ = cycle;
        return;
      }
      if (skip == 0) text = std::to_string(std::llround(expected));
    }
    if (coarse) coarse_cycle_ = cycle;
    mismatch(cycle, words_, -1,
             coarse ? "first fr_freq step against the lag-1 estimate"
                    : "second fr_freq step against the long-lag estimate of a later superframe",
             text.empty() ? "none" : text, std::to_string(step));
  }

  // pilot pairs of a word, exact, summed into the loop error
  void loop_word(const Snapshot& s, uint64_t cycle) {
    const bool opposite = s.conj_x != s.conj_y;
    int64_t err = 0;
    bool any = false;
    for (int pol = 0; pol < 2; pol++)
      for (int i = 0; i < syms_; i++) {
        if (s.fr.tag[i] == TAG_TRAIN) loop_have_[pol] = false;
        if (s.fr.tag[i] != TAG_PILOT) continue;
        const IQ v = pol ? s.fr.y[i] : s.fr.x[i];
        const uint8_t ref = pol ? s.fr.ref_y[i] : s.fr.ref_x[i];
        const int a = (ref & 1) ? -1 : 1;
        const int b = (ref & 2) ? -1 : 1;
        const IQ z{a * v.re + b * v.im, a * v.im - b * v.re};
        if (loop_have_[pol]) {
          int64_t pair = round_shift(int64_t(z.im) * loop_prev_[pol].re - int64_t(z.re) * loop_prev_[pol].im, 4);
          err += (opposite && (pol ? s.conj_y : s.conj_x)) ? -pair : pair;
          any = true;
        }
        loop_prev_[pol] = z;
        loop_have_[pol] = true;
      }
    if (any) updates_.push_back({err, cycle});
    if (updates_.size() > 64) updates_.pop_front();
  }

  // a small step of fr_freq is the next pilot loop update whose step is not zero
  void check_loop_step(const Snapshot& s, uint64_t cycle, int64_t step) {
    const int kp = s.fr_config.fine_kp, ki = s.fr_config.fine_ki;
    auto predicted = [&](int64_t err, int64_t previous) {
      return ((err * 256) >> ki) + ((err * 256) >> kp) - previous;
    };
    // the loop starts on one of the latest updates, because the first pilots
    // after the estimate reach it in flight
    const size_t first = loop_started_ ? 0 : (updates_.size() > 16 ? updates_.size() - 16 : 0);
    const size_t last = loop_started_ ? std::min<size_t>(1, updates_.size()) : updates_.size();
    for (size_t skip = first; skip < last; skip++) {
      int64_t previous = proportional_;
      for (size_t k = skip; k < updates_.size(); k++) {
        const int64_t value = predicted(updates_[k].err, previous);
        previous = (updates_[k].err * 256) >> kp;
        if (!value) continue;
        if (value != step) break;
        proportional_ = previous;
        check_loop_delay(cycle, updates_[k].cycle);
        updates_.erase(updates_.begin(), updates_.begin() + k + 1);
        loop_started_ = true;
        loop_steps_++;
        return;
      }
    }
    const std::string expected =
        updates_.empty() ? "no update" : std::to_string(predicted(updates_.front().err, proportional_));
    mismatch(cycle, words_, -1, "pilot loop step of fr_freq", expected, std::to_string(step));
    updates_.clear();
    loop_started_ = false;
  }

  // the loop delay is the nco delay to fr_valid plus the return from the
  // word with the pilots to the step of fr_freq that they cause
  void check_loop_delay(uint64_t cycle, uint64_t word_cycle) {
    if (found_delay_ < 0) return;
    const int delay = found_delay_ + int(cycle - word_cycle);
    loop_delay_low_ = std::min(loop_delay_low_, delay);
    loop_delay_high_ = std::max(loop_delay_high_, delay);
    if (delay != kLoopDelay && !delay_reported_) {
      mismatch(cycle, words_, -1, "fine loop delay in clocks", std::to_string(kLoopDelay), std::to_string(delay));
      delay_reported_ = true;
    }
  }

  struct Update {
    int64_t err;
    uint64_t cycle;
  };
  static const int kLoopDelay = 16;
  std::deque<Update> updates_;
  int loop_delay_low_ = 1 << 20;
  int loop_delay_high_ = -1;
  bool delay_reported_ = false;
  IQ loop_prev_[2];
  bool loop_have_[2] = {false, false};
  int64_t proportional_ = 0;
  bool loop_started_ = false;
  int64_t loop_steps_ = 0;

  // 2e-4 turn per symbol in units of 2^-32
  static constexpr double kEstimateTolerance = 858993.0;
  std::vector<std::complex<double>> train_z_[2];
  std::complex<double> current_[2];
  bool in_training_ = false;
  struct Estimate {
    std::complex<double> sum[2];
    uint64_t start;
  };
  std::deque<Estimate> estimates_;
  uint64_t train_start_ = 0, coarse_cycle_ = 0;
  int stage_ = 0;
  int32_t freq_was_ = 0;
  int64_t steps_ = 0, estimate_steps_ = 0;

  std::vector<Candidate> candidates_;
  std::vector<Past> history_;
  int64_t words_ = 0;
  int64_t best_matched_ = -1;
  std::string best_text_ = "-", best_seen_ = "-";
  bool nco_reported_ = false;
  int disabled_ = 0;
  int found_delay_ = -1;
  int worst_derotation_ = 0;
  bool have_last_ = false;
  uint16_t last_phase_ = 0;
  int last_low_ = 0, last_high_ = 0;
  std::complex<double> last_pilot_[2];
  bool have_pilot_[2] = {false, false};
  std::complex<double> average_;
  std::complex<double> frame_pairs_;
  int frame_lines_ = 0;
  std::complex<double> tracking_average_;
  int64_t pair_words_ = 0;
  bool model_lock_ = false;
  int lock_differs_ = 0;
};

// carrier phase recovery

struct CprEntry {
  BackWord word;
  int64_t enabled_words = 0;
  int64_t index = 0;
  bool decided = false;
  int anchor[2] = {0, 0};
  int alternative[2] = {-1, -1};
  std::vector<CprSymbol> symbols[2];
};

class CprCompare : public BackCompare {
 public:
  explicit CprCompare(int syms) : BackCompare("cpr", syms), model_(syms) {}

  void sample(Vkb_rx* top, uint64_t cycle) override {
    const Snapshot& s = snapshot(top, cycle, syms_);
    if (!s.rst_n) {
      model_.reset();
      queue_.clear();
      dd_queue_.clear();
      synced_ = dd_synced_ = false;
      return;
    }
    if (s.cpr_en && !enable_was_) model_.prime();
    enable_was_ = s.cpr_en;

    if (s.fr.valid) {
      model_.configure(s.cpr_config);
      CprEntry entry;
      enabled_words_ = s.cpr_en ? enabled_words_ + 1 : 0;
      entry.enabled_words = enabled_words_;
      if (model_.step(s.fr, entry.word, entry.symbols)) {
        entry.index = model_words_++;
        queue_.push_back(entry);
        dd_queue_.push_back(entry);
        if (queue_.size() > 256) queue_.pop_front();
        if (dd_queue_.size() > 256) dd_queue_.pop_front();
        anchor_word(s, cycle, queue_.back());
        check_lock(s, cycle);
      }
    }
    for (int pol = 0; pol < 2; pol++)
      if (s.slip[pol] && enabled_words_ > kEnableWords + kAnchorWords) {
        design_slips_[pol].push_back(model_words_);
        design_slip_count_[pol]++;
      }
    check_slips(cycle);
    if (s.cpr.valid) check_output(s, cycle);
    if (s.dd.valid) check_decisions(s, cycle);
  }

  std::string summary() const override {
    char text[480];
    std::snprintf(text, sizeof text,
                  "cpr: %lld words, %lld mismatches, %lld decision words, %lld pilots, %lld above the bound, %lld pilot "
                  "groups beyond 45 degrees, %lld quadrant changes of the design against the unwrap, %lld anchor "
                  "quadrants checked, slips x %lld y %lld in the model and x %lld y %lld pulsed, %lld paired",
                  (long long)checked_, (long long)mismatches_, (long long)dd_words_, (long long)pilots_,
                  (long long)above_bound_, (long long)slipped_groups_, (long long)quadrant_changes_,
                  (long long)anchor_checks_, (long long)model_slip_count_[0], (long long)model_slip_count_[1],
                  (long long)design_slip_count_[0], (long long)design_slip_count_[1], (long long)paired_slips_);
    return text;
  }

 private:
  // quarter turn k that takes the model symbol onto the design symbol, or -1
  static int turn_of(IQ model, IQ design) {
    for (int k = 0; k < 4; k++)
      if (quarter_turn(model, k) == design) return k;
    return -1;
  }

  bool word_matches(const CprEntry& e, const BackWord& w) const {
    for (int i = 0; i < syms_; i++)
      if (turn_of(e.symbols[0][i].pre_turn, w.x[i]) < 0 || turn_of(e.symbols[1][i].pre_turn, w.y[i]) < 0)
        return false;
    return true;
  }

  void check_output(const Snapshot& s, uint64_t cycle) {
    words_++;
    if (!synced_) {
      size_t k = 0;
      while (k < queue_.size() && !word_matches(queue_[k], s.cpr)) k++;
      if (k == queue_.size()) {
        if (!unmatched_reported_ && s.cpr_en)
          mismatch(cycle, words_, -1, "no model word matches cpr_x up to a quarter turn", "-", iq_text(s.cpr.x[0]));
        unmatched_reported_ = s.cpr_en;
        return;
      }
      queue_.erase(queue_.begin(), queue_.begin() + k);
      synced_ = true;
    }
    if (queue_.empty()) {
      mismatch(cycle, words_, -1, "cpr_valid without a model word", "none", "word");
      synced_ = false;
      return;
    }
    CprEntry e = queue_.front();
    queue_.pop_front();
    checked_++;
    if (!same_side(e.word, s.cpr)) {
      mismatch(cycle, words_, -1, "side information", "fr word", "cpr word");
      synced_ = false;
      return;
    }
    for (int pol = 0; pol < 2; pol++)
      for (int i = 0; i < syms_; i++) {
        const IQ seen = pol ? s.cpr.y[i] : s.cpr.x[i];
        const CprSymbol& m = e.symbols[pol][i];
        const int k = turn_of(m.pre_turn, seen);
        if (k < 0) {
          mismatch(cycle, words_, i, std::string("symbol ") + (pol ? "y" : "x") + " up to a quarter turn",
                   iq_text(m.pre_turn), iq_text(seen));
          return;
        }
        settled_ = e.enabled_words > kAnchorWords && s.cpr_en;
        const int offset = (k - m.quadrant) & 3;
        if (e.enabled_words > 1 && offset != last_offset_[pol] && quadrant_changes_++ < kPrintLimit) {
          char text[160];
          std::snprintf(text, sizeof text, "design quadrant against the unwrap goes from %d to %d on %s, unwrap quadrant %d, n %d",
                        last_offset_[pol], offset, pol ? "y" : "x", m.quadrant, m.n);
          std::printf("compare cpr clk %llu word %lld lane %d: %s\n", (unsigned long long)cycle, (long long)words_, i, text);
        }
        last_offset_[pol] = offset;
        const bool anchored = e.decided && s.cpr_en && e.enabled_words > kEnableWords;
        if (anchored && offset != e.anchor[pol] && offset != e.alternative[pol]) {
          mismatch(cycle, words_, i, std::string("anchor quadrant of ") + (pol ? "y" : "x"),
                   std::to_string(e.anchor[pol]) +
                       (e.alternative[pol] >= 0 ? " or " + std::to_string(e.alternative[pol]) : std::string()),
                   std::to_string(offset));
          return;
        }
        anchor_checks_ += anchored;
      }
    check_pilots(s, cycle);
  }

  // anchor model
  // The window slides by the known symbols of each word and restarts only at
  // an event. The correction start is not modelled, so the words from the
  // known symbol before the decision window up to the event may carry either
  // quadrant.
  void anchor_word(const Snapshot& s, uint64_t cycle, CprEntry& e) {
    if (e.enabled_words <= 1) {
      for (int pol = 0; pol < 2; pol++) {
        history_[pol].clear();
        since_[pol] = 0;
        anchor_[pol] = 0;
        decided_[pol] = false;
        drop_[pol] = 0;
        block_sum_[pol] = 0;
        block_count_[pol] = 0;
        block_state_[pol] = -1;
      }
      if (e.enabled_words == 0) return;
    }
    const int group = std::max(1, s.cpr_config.slip_m);
    for (int pol = 0; pol < 2; pol++) {
      if (drop_[pol] > 0) {
        drop_[pol]--;
      } else {
        for (int i = 0; i < syms_; i++) {
          const bool known = e.word.tag[i] == TAG_PILOT || (e.word.tag[i] == TAG_TRAIN && i % 16 == 0);
          if (!known) continue;
          const IQ v = quarter_turn(e.symbols[pol][i].pre_anchor, anchor_[pol]);
          const uint8_t ref = pol ? e.word.ref_y[i] : e.word.ref_x[i];
          const std::complex<double> w = std::complex<double>(v.re, v.im) *
                                         std::complex<double>((ref & 1) ? -1 : 1, (ref & 2) ? 1 : -1);
          history_[pol].push_back(Known{w, e.index});
          if (history_[pol].size() > 10) history_[pol].pop_front();
          since_[pol]++;
          block_sum_[pol] += std::fabs(std::arg(w)) * 32768 / kPi;
          block_count_[pol]++;
        }
      }

      if (block_count_[pol] >= 16) {
        const double limit = double(block_count_[pol]) * s.cpr_config.pherr_bound;
        const double margin = 0.02 * limit + 8.0 * block_count_[pol];
        block_state_[pol] = std::fabs(block_sum_[pol] - limit) < margin ? 2 : block_sum_[pol] <= limit;
        block_sum_[pol] = 0;
        block_count_[pol] = 0;
      }

      if (since_[pol] >= group) {
        const std::deque<Known>& h = history_[pol];
        std::complex<double> sum;
        for (int k = int(h.size()) - group; k < int(h.size()); k++) sum += h[k].w;
        const int k = sum.real() >= std::fabs(sum.imag())                             ? 0
                      : sum.imag() > 0 && sum.imag() >= std::fabs(sum.real())         ? 1
                      : sum.imag() < 0 && -sum.imag() >= std::fabs(sum.real())        ? 3
                                                                                      : 2;
        if (k) {
          since_[pol] = 0;
          const int before = anchor_[pol];
          anchor_[pol] = (anchor_[pol] + k) & 3;
          const int first = int(h.size()) > group ? int(h.size()) - group - 1 : 0;
          const int64_t start = h[first].word;
          for (CprEntry& q : queue_)
            if (q.index >= start && q.index < e.index) {
              q.anchor[pol] = anchor_[pol];
              q.alternative[pol] = before;
            }
          e.alternative[pol] = before;
          history_[pol].clear();
          drop_[pol] = 2;
          if (decided_[pol] && e.enabled_words > kEnableWords) {
            model_slips_[pol].push_back(e.index);
            model_slip_count_[pol]++;
            note(cycle, std::string("model slip on ") + (pol ? "y" : "x") + " with k " + std::to_string(k) +
                            " at model word " + std::to_string(e.index));
          }
        }
        decided_[pol] = true;
      }
      e.anchor[pol] = anchor_[pol];
    }
    e.decided = decided_[0] && decided_[1];
  }

  // slip pulses against the model
  void check_slips(uint64_t cycle) {
    for (int pol = 0; pol < 2; pol++) {
      std::deque<int64_t>& m = model_slips_[pol];
      std::deque<int64_t>& d = design_slips_[pol];
      const std::string name = pol ? "y" : "x";
      while (!m.empty() && !d.empty()) {
        if (std::llabs(d.front() - m.front()) <= kLockWords) {
          paired_slips_++;
          m.pop_front();
          d.pop_front();
        } else if (d.front() < m.front()) {
          mismatch(cycle, words_, -1, "cpr_slip_" + name + " pulse at model word " + std::to_string(d.front()),
                   "no slip", "pulse");
          d.pop_front();
        } else {
          mismatch(cycle, words_, -1, "slip on " + name + " at model word " + std::to_string(m.front()), "pulse",
                   "none");
          m.pop_front();
        }
      }
      if (!m.empty() && model_words_ - m.front() > 2 * kLockWords) {
        mismatch(cycle, words_, -1, "slip on " + name + " at model word " + std::to_string(m.front()), "pulse", "none");
        m.pop_front();
      }
      if (!d.empty() && model_words_ - d.front() > 2 * kLockWords) {
        mismatch(cycle, words_, -1, "cpr_slip_" + name + " pulse at model word " + std::to_string(d.front()),
                 "no slip", "pulse");
        d.pop_front();
      }
    }
  }

  // cpr_lock
  // A block within 2 % of its limit may go either way, because the design
  // measures the angles with a cordic.
  void check_lock(const Snapshot& s, uint64_t cycle) {
    if (!s.cpr_en) {
      lock_differs_ = 0;
      return;
    }
    bool either = false, expected = decided_[0] && decided_[1];
    for (int pol = 0; pol < 2; pol++) {
      if (block_state_[pol] == 2) either = true;
      expected = expected && block_state_[pol] == 1;
    }
    lock_differs_ = (!either && s.cpr_lock != expected) ? lock_differs_ + 1 : 0;
    if (lock_differs_ == kLockWords)
      mismatch(cycle, words_, -1, "cpr_lock for " + std::to_string(kLockWords) + " words", std::to_string(expected),
               std::to_string(s.cpr_lock));
  }

  void check_pilots(const Snapshot& s, uint64_t cycle) {
    if (s.cpr.sof && frame_pilots_) {
      if (frames_logged_++ < kFrameLog) {
        char text[160];
        std::snprintf(text, sizeof text,
                      "superframe of %d pilots, %d beyond 45 degrees, mean error %.1f degrees on x and %.1f on y, lock %d",
                      frame_pilots_, frame_wrong_, frame_angle_[0] / frame_pilots_ * 360 / kPi,
                      frame_angle_[1] / frame_pilots_ * 360 / kPi, s.cpr_lock);
        std::printf("compare cpr clk %llu: %s\n", (unsigned long long)cycle, text);
      }
      frame_pilots_ = frame_wrong_ = 0;
      frame_angle_[0] = frame_angle_[1] = 0;
    }
    const int group = std::max(1, s.cpr_config.slip_m);
    for (int pol = 0; pol < 2; pol++)
      for (int i = 0; i < syms_; i++) {
        if (s.cpr.tag[i] != TAG_PILOT) continue;
        const IQ v = pol ? s.cpr.y[i] : s.cpr.x[i];
        const uint8_t ref = pol ? s.cpr.ref_y[i] : s.cpr.ref_x[i];
        const double angle = known_angle(v, ref);
        pilots_++;
        frame_pilots_++;
        frame_wrong_ += std::fabs(angle) > kPi / 4;
        frame_angle_[pol] += std::fabs(angle);
        if (std::fabs(angle) * 32768 / kPi > s.cpr_config.pherr_bound) above_bound_++;
        group_sum_[pol] += std::polar(1.0, angle);
        if (++group_count_[pol] < group) continue;
        const double mean = std::arg(group_sum_[pol]);
        if (settled_ && std::fabs(mean) > kPi / 4) {
          slipped_groups_++;
          char e[40], d[40];
          std::snprintf(e, sizeof e, "within 45.0");
          std::snprintf(d, sizeof d, "%.1f", mean * 180 / kPi);
          mismatch(cycle, words_, i, std::string("mean pilot phase error ") + (pol ? "y" : "x") + " in degrees", e, d);
        }
        group_sum_[pol] = 0;
        group_count_[pol] = 0;
      }
  }

  void check_decisions(const Snapshot& s, uint64_t cycle) {
    dd_words_++;
    auto expected_of = [&](const CprEntry& e, int pol, int i) {
      const CprSymbol& m = e.symbols[pol][i];
      const bool known = e.word.tag[i] != TAG_PAYLOAD;
      const IQ d = model_.decision(m.pre_turn, known);
      const int angles = std::max(1, s.cpr_config.angles);
      const int theta = int(std::lround(8192.0 * m.n / angles)) + (pol ? e.word.nco_y[i] : e.word.nco_x[i]);
      const std::complex<double> r = std::complex<double>(d.re, d.im) * std::polar(1.0, 2 * kPi * (theta & 65535) / 65536.0);
      return IQ{int(std::lround(r.real())), int(std::lround(r.imag()))};
    };
    auto close = [&](const CprEntry& e, int pol, int i, const IQ& seen) {
      const IQ x = expected_of(e, pol, i);
      return std::abs(x.re - seen.re) <= kDecisionLsb && std::abs(x.im - seen.im) <= kDecisionLsb;
    };
    if (!dd_synced_) {
      size_t k = 0;
      for (; k < dd_queue_.size(); k++) {
        bool all = true;
        for (int i = 0; i < syms_ && all; i++) all = close(dd_queue_[k], 0, i, s.dd.x[i]) && close(dd_queue_[k], 1, i, s.dd.y[i]);
        if (all) break;
      }
      if (k == dd_queue_.size()) {
        if (synced_ && ++dd_unmatched_ == 512)
          mismatch(cycle, dd_words_, -1, "no model word matches cpr_dd within " + std::to_string(kDecisionLsb) + " LSB",
                   "-", iq_text(s.dd.x[0]));
        return;
      }
      dd_queue_.erase(dd_queue_.begin(), dd_queue_.begin() + k);
      dd_synced_ = true;
    }
    if (dd_queue_.empty()) {
      dd_synced_ = false;
      return;
    }
    CprEntry e = dd_queue_.front();
    dd_queue_.pop_front();
    checked_++;
    for (int pol = 0; pol < 2; pol++)
      for (int i = 0; i < syms_; i++) {
        const IQ seen = pol ? s.dd.y[i] : s.dd.x[i];
        if (!close(e, pol, i, seen)) {
          mismatch(cycle, dd_words_, i, std::string("decision ") + (pol ? "y" : "x"), iq_text(expected_of(e, pol, i)),
                   iq_text(seen));
          return;
        }
      }
  }

  struct Known {
    std::complex<double> w;
    int64_t word;
  };
  std::deque<Known> history_[2];
  int since_[2] = {0, 0};
  int anchor_[2] = {0, 0};
  bool decided_[2] = {false, false};
  int drop_[2] = {0, 0};
  double block_sum_[2] = {0, 0};
  int block_count_[2] = {0, 0};
  int block_state_[2] = {-1, -1};
  int lock_differs_ = 0;
  int64_t model_words_ = 0;
  std::deque<int64_t> model_slips_[2], design_slips_[2];
  int64_t model_slip_count_[2] = {0, 0}, design_slip_count_[2] = {0, 0};
  int64_t paired_slips_ = 0, anchor_checks_ = 0;

  CarrierPhase model_;
  std::deque<CprEntry> queue_;
  std::deque<CprEntry> dd_queue_;
  bool synced_ = false, dd_synced_ = false;
  bool unmatched_reported_ = false;
  int dd_unmatched_ = 0;
  int64_t enabled_words_ = 0;
  bool settled_ = false;
  int frame_pilots_ = 0, frame_wrong_ = 0, frames_logged_ = 0;
  double frame_angle_[2] = {0, 0};
  bool enable_was_ = false;
  int64_t words_ = 0, dd_words_ = 0;
  int64_t pilots_ = 0, above_bound_ = 0, slipped_groups_ = 0, quadrant_changes_ = 0;
  int last_offset_[2] = {0, 0};
  std::complex<double> group_sum_[2];
  int group_count_[2] = {0, 0};
};

// demapper

class DmCompare : public BackCompare {
 public:
  explicit DmCompare(int syms) : BackCompare("dm", syms), noise_(syms) {
    for (int d = 0; d < kSnrDelays; d++) models_.push_back(Instance{Demapper(syms), {}, true});
    snr_.assign(kSnrDelays + 1, 0);
    past_.resize(8);
  }

  void sample(Vkb_rx* top, uint64_t cycle) override {
    const Snapshot& s = snapshot(top, cycle, syms_);
    for (int d = kSnrDelays; d > 0; d--) snr_[d] = snr_[d - 1];
    snr_[0] = s.dm_snr;
    past_[cycle % 8] = s.cpr;
    past_enable_[cycle % 8] = s.dm_en;
    if (!s.rst_n) {
      for (auto& m : models_) {
        m.demapper.reset();
        m.expected.clear();
        m.alive = true;
      }
      noise_.reset();
      noise_history_.assign(kNoiseHistory, noise_.noise());
      have_format_ = false;
      for (auto& w : past_) w.valid = false;
      return;
    }

    // the packer stops with its enable, and at most one word follows two clocks later
    enable_low_ = s.dm_en ? 0 : enable_low_ + 1;
    if (enable_low_ == 3)
      for (auto& m : models_) m.expected.clear();

    if (s.cpr.valid) {
      if (!have_format_ || s.cpr.epoch != epoch_) format_ = s.format;
      have_format_ = true;
      epoch_ = s.cpr.epoch;
      for (int d = 0; d < kSnrDelays; d++) {
        Instance& m = models_[d];
        m.demapper.configure(DmConfig{format_});
        m.demapper.step(s.cpr, s.dm_en, snr_[d], m.expected);
        if (m.expected.size() > 32) {
          if (d == 1) mismatch(cycle, llr_words_, -1, "llr word expected but none left", "word", "none");
          m.expected.clear();
        }
      }
    }

    // the estimate sees every clock, because the enable rise belongs to a clock and the pairs to its parity
    noise_.noise_clock(s.cpr, s.dm_en);
    noise_history_[cycle % kNoiseHistory] = noise_.noise();
    snr_clocks_++;
    for (int lag = 0; lag < kNoiseHistory; lag++)
      lag_hits_[lag] += s.dm_snr == noise_history_[(cycle + kNoiseHistory - lag) % kNoiseHistory];
    if (s.llr_valid) check_word(s, cycle);
    check_pilots(s, cycle);
    check_noise(s, cycle);
  }

  std::string summary() const override {
    std::string delays;
    for (int d = 0; d < kSnrDelays; d++)
      if (models_[d].alive) delays += std::to_string(d) + " ";
    int best_lag = 0;
    for (int lag = 1; lag < kNoiseHistory; lag++)
      if (lag_hits_[lag] > lag_hits_[best_lag]) best_lag = lag;
    char text[400];
    std::snprintf(text, sizeof text,
                  "dm: %lld llr words, %lld mismatches, llrs match with dm_snr taken %sclocks before the word, pilot "
                  "bits %lld with %lld errors (%.2f %%), dm_snr equal to the model estimate %d clocks earlier on "
                  "%lld of %lld clocks and %d clocks earlier on %lld",
                  (long long)checked_, (long long)mismatches_, delays.empty() ? "at no delay, " : delays.c_str(),
                  (long long)pilot_bits_, (long long)pilot_errs_, pilot_bits_ ? 100.0 * pilot_errs_ / pilot_bits_ : 0.0,
                  best_lag, (long long)lag_hits_[best_lag], (long long)snr_clocks_, kChapterLag,
                  (long long)lag_hits_[kChapterLag]);
    return text;
  }

 private:
  static const int kSnrDelays = 3;
  int enable_low_ = 0;
  struct Instance {
    Demapper demapper;
    std::vector<LlrWord> expected;
    bool alive;
  };

  void check_word(const Snapshot& s, uint64_t cycle) {
    llr_words_++;
    checked_++;
    int matching = 0;
    std::string first_text, first_seen;
    int first_lane = -1;
    for (int d = 0; d < kSnrDelays; d++) {
      Instance& m = models_[d];
      if (m.expected.empty()) {
        m.alive = false;
        if (d == 1) first_text = "no word", first_seen = "word";
        continue;
      }
      LlrWord w = m.expected.front();
      m.expected.erase(m.expected.begin());
      bool same = w.sof == s.llr_sof;
      int lane = same ? -1 : 0;
      for (int i = 0; i < 12 * syms_ && same; i++)
        if (w.llr[i] != s.llr[i]) {
          same = false;
          lane = i;
        }
      if (same) {
        if (m.alive) matching++;
      } else {
        m.alive = false;
        if (d == 1) {
          first_lane = lane;
          first_text = lane < 0 ? "sof " + std::to_string(w.sof) : std::to_string(w.llr[lane]);
          first_seen = lane < 0 ? "sof " + std::to_string(s.llr_sof) : std::to_string(s.llr[lane]);
        }
      }
    }
    if (!matching) {
      mismatch(cycle, llr_words_, first_lane, "llr word (lane is the llr index)", first_text, first_seen);
      for (auto& m : models_) m.alive = true;
    }
  }

  // pilots count only for words that arrive with seq_dm_en, but the
  // superframe log shows every pilot
  void check_pilots(const Snapshot& s, uint64_t cycle) {
    int bits = 0, errors = 0;
    Demapper::pilot_bits(past_[(cycle + 3) % 8], bits, errors);
    frame_bits_ += bits;
    frame_errs_ += errors;
    if (!past_enable_[(cycle + 3) % 8]) bits = errors = 0;
    if (bits != s.pilot_bits || errors != s.pilot_errs) {
      mismatch(cycle, llr_words_, -1, "pilot bits and errors five clocks after the word",
               std::to_string(bits) + "," + std::to_string(errors),
               std::to_string(s.pilot_bits) + "," + std::to_string(s.pilot_errs));
    }
    pilot_bits_ += s.pilot_bits;
    pilot_errs_ += s.pilot_errs;
    if (s.cpr.valid && s.cpr.sof) {
      if (frame_bits_ && frame_lines_++ < kFrameLog)
        std::printf("compare dm clk %llu: superframe of %d pilot bits, %d wrong, dm_snr %u (Es/N0 %.1f dB)\n",
                    (unsigned long long)cycle, frame_bits_, frame_errs_, s.dm_snr,
                    10 * std::log10(65536.0 / std::max(1u, s.dm_snr)));
      frame_bits_ = frame_errs_ = 0;
    }
  }

  // dm_snr follows the model by 14 or 15 clocks, and a restart moves it far within that time
  void check_noise(const Snapshot& s, uint64_t cycle) {
    if (!s.cpr.valid) return;
    if (++noise_words_ % 1024) return;
    for (uint32_t model : noise_history_)
      if (std::fabs(double(model) - s.dm_snr) <= std::max(16.0, 0.05 * model)) return;
    mismatch(cycle, llr_words_, -1, "dm_snr", std::to_string(noise_.noise()), std::to_string(s.dm_snr));
  }

  std::vector<Instance> models_;
  Demapper noise_;
  static const int kNoiseHistory = 20;
  std::vector<uint32_t> noise_history_ = std::vector<uint32_t>(kNoiseHistory, 21845);

  // the model updates on the second word of a pair, which reaches dm_snr 14 clocks later
  static const int kChapterLag = 14;
  int64_t lag_hits_[kNoiseHistory] = {};
  int64_t snr_clocks_ = 0;
  std::vector<uint32_t> snr_;
  std::vector<BackWord> past_;
  bool past_enable_[8] = {};
  bool have_format_ = false;
  int format_ = 0;
  int epoch_ = 0;
  int64_t llr_words_ = 0;
  int64_t pilot_bits_ = 0, pilot_errs_ = 0;
  int64_t noise_words_ = 0;
  int frame_bits_ = 0, frame_errs_ = 0, frame_lines_ = 0;
};

}  // namespace

void add_back_compares(CompareList& list, int syms) {
  list.emplace_back(new FsCompare(syms));
  list.emplace_back(new FrCompare(syms));
  list.emplace_back(new CprCompare(syms));
  list.emplace_back(new DmCompare(syms));
}

}  // namespace kb
