#pragma once

#include <complex>
#include <cstdint>
#include <deque>
#include <vector>

#include "kb_model.h"

namespace kb {

struct IQ {
  int re = 0;
  int im = 0;
  bool operator==(const IQ& o) const { return re == o.re && im == o.im; }
  bool operator!=(const IQ& o) const { return !(*this == o); }
};

// one clock word at a back-end unit boundary
struct BackWord {
  bool valid = false;
  bool sof = false;
  int epoch = 0;
  std::vector<IQ> x;
  std::vector<IQ> y;
  std::vector<uint8_t> tag;
  std::vector<uint8_t> ref_x;
  std::vector<uint8_t> ref_y;
  std::vector<uint16_t> nco_x;
  std::vector<uint16_t> nco_y;

  void resize(int syms);
};

int saturate(int64_t value, int bits);
int round_shift(int64_t value, int shift);
IQ quarter_turn(IQ v, int k);
double known_angle(IQ v, uint8_t ref);

struct FsConfig {
  int pilot_k = 32;
  int sf_words = 128;
  int train_words = 4;
  int fs_miss = 3;
  int fs_hits = 3;
  int fs_thresh = 128;
};

// frame synchronizer: correlator and tracker per stream, then swap,
// conjugation, lane alignment, tags and known values
class FrameSync {
 public:
  explicit FrameSync(int syms);
  void configure(const FsConfig& config) { config_ = config; }
  void reset();
  bool step(const std::vector<IQ>& eq_x, const std::vector<IQ>& eq_y, BackWord& out);

  bool locked() const { return locked_; }
  bool swap() const { return swap_; }
  bool conj(int pol) const { return conj_out_[pol]; }
  int delay(int output) const { return delay_out_[output]; }
  int tracker_hits(int stream) const { return track_[stream].hits; }
  bool tracker_locked(int stream) const { return track_[stream].locked; }

 private:
  struct Hit {
    bool found = false;
    int lane = 0;
    int hyp = 0;
    double metric = 0;
    int word = 0;
  };
  struct CorrWord {
    bool valid = false;
    int count = 0;
    std::vector<double> metric;
    Hit best;
  };
  struct Tracker {
    bool have = false;
    bool fresh = false;
    bool locked = false;
    int word = 0;
    int lane = 0;
    int hyp = 0;
    int hits = 0;
    int misses = 0;
    double metric = 0;
  };

  void correlate(int stream, int word_count, CorrWord& result);
  Hit edge_peak(const CorrWord words[3], int lane, int hyp) const;
  void track(Tracker& t, const CorrWord words[3]);
  void take_lock();
  void make_output(BackWord& out);

  int syms_;
  FsConfig config_;
  std::vector<std::complex<double>> history_[2];
  std::vector<IQ> raw_[2];
  int words_ = 0;
  int word_count_ = 0;
  std::complex<double> train_diff_[2][33];
  CorrWord corr_[2][3];
  Tracker track_[2];
  bool locked_ = false;
  bool output_on_ = false;
  bool swap_ = false;
  bool conj_out_[2] = {false, false};
  int delay_out_[2] = {0, 0};
  int start_word_ = 0;
  KnownSymbols known_[2];
  FrameConfig frame_;
};

// parallel nco of frequency recovery, bit-exact
class Nco {
 public:
  explicit Nco(int syms) : syms_(syms) {}
  void reset() { acc_ = 0; }
  void step(int32_t freq, std::vector<uint32_t>& phase);

 private:
  int syms_;
  uint32_t acc_ = 0;
};

struct FrConfig {
  int fine_kp = 4;
  int fine_ki = 8;
  int coarse_avg = 1;
  int long_lag = 16;
};

// frequency recovery: nco, derotation, the two training estimates and the
// pilot loop, in double precision apart from the nco
class FreqRecovery {
 public:
  explicit FreqRecovery(int syms);
  void configure(const FrConfig& config) { config_ = config; }
  void reset();
  void step(const BackWord& in, bool conj_x, bool conj_y, BackWord& out);
  int32_t freq() const { return freq_; }
  bool locked() const { return lock_; }
  int stage() const { return stage_; }
  double pilot_angle() const { return std::arg(average_); }

 private:
  int syms_;
  FrConfig config_;
  Nco nco_;
  int32_t freq_ = 0;
  double f_int_ = 0;
  int stage_ = 0;
  int sf_seen_ = 0;
  bool collecting_ = false;
  std::complex<double> est_sum_;
  std::vector<std::complex<double>> train_z_[2];
  std::complex<double> last_pilot_[2];
  bool have_pilot_[2] = {false, false};
  std::complex<double> average_;
  int pair_words_ = 0;
  bool lock_ = false;
};

struct CprConfig {
  int format = FMT_QPSK;
  int angles = 16;
  int bps_win = 32;
  int slip_m = 4;
  int pherr_bound = 8192;
};

// symbol of carrier phase recovery before anchoring, with its search result
struct CprSymbol {
  IQ pre_turn;
  IQ pre_anchor;
  int n = 0;
  int quadrant = 0;
};

// carrier phase recovery: blind phase search, unwrap and derotation,
// bit-exact, and the pilot anchor in double precision
class CarrierPhase {
 public:
  explicit CarrierPhase(int syms);
  void configure(const CprConfig& config) { config_ = config; }
  void reset();
  void prime() { primed_ = false; }
  // takes frequency-corrected words and returns each one a word later
  bool step(const BackWord& in, BackWord& out, std::vector<CprSymbol> symbols[2]);
  IQ decision(IQ v, bool known) const;
  int anchor(int pol) const { return anchor_[pol]; }

 private:
  int slice_distance(int part, int level_set) const;
  void search(const BackWord& word, std::vector<CprSymbol> symbols[2]);

  int syms_;
  CprConfig config_;
  BackWord held_;
  bool have_held_ = false;
  bool primed_ = false;
  std::vector<IQ> stream_[2];
  std::vector<uint8_t> known_stream_;
  int last_n_[2] = {0, 0};
  int carry_[2] = {0, 0};
  int anchor_[2] = {0, 0};
  std::deque<std::complex<double>> pilot_w_[2];
};

struct DmConfig {
  int format = FMT_QPSK;
};

// demapper llrs, gain table, noise estimate and packer, bit-exact
class Demapper {
 public:
  explicit Demapper(int syms);
  void configure(const DmConfig& config) { config_ = config; }
  void reset();
  static int gain(int format, uint32_t noise);
  static int level_scale(int format, uint32_t noise);
  void llrs(IQ v, int format, int scale, int gain_value, int* out) const;
  // one word from carrier phase recovery; finished llr words are appended
  void step(const BackWord& in, bool enable, uint32_t noise, std::vector<LlrWord>& words);
  void noise_update(const BackWord& in);
  // one clock of the noise estimate, words paired by clock parity since reset
  void noise_clock(const BackWord& in, bool enable);
  // pilot error power P and the noise N = P / (1 - P) that leaves as dm_snr
  uint32_t power() const { return uint32_t(accumulator_ >> 8); }
  uint32_t noise() const;
  static void pilot_bits(const BackWord& in, int& bits, int& errors);

 private:
  int syms_;
  DmConfig config_;
  bool running_ = false;
  bool first_ = false;
  std::vector<int> held_;
  int64_t accumulator_ = 4194304;
  int seen_ = 256;
  bool restart_ = false;
  bool enable_was_ = false;
  int64_t clock_ = 0;
  int64_t pair_sum_ = 0, pair_count_ = 0;
  static void pilot_errors(const BackWord& in, int syms, int64_t& sum, int64_t& count);
};

}  // namespace kb
