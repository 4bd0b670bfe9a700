#include "rx_loop.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <sstream>
#include <stdexcept>

namespace kb {

using front::Cint;
using front::Cvec;

namespace {

const double kPi = 3.141592653589793;

// loop delays of the small build, in clocks, but for the timing loop and cd_ready, which follow the build
const int kTimingDelay = 30;
const int kTimingDelayLarge = 35;
const int kBlindDelay = 32;
const int kDdDelay = 67;
const int kDecisionReturn = 39;
const int kSynthLag = 64;
const int kSynthPeriod = 16;
// change of the dispersion value to cd_ready, at most N + 30 clocks with a generation to drain
const int kCdReady = 30;
// slope window and sum widths of the sequencer
const int kSlopeSkip = 64;
const int kSlopeGuard = 8;
const int kSlopeSumBits = 48;
const int kSlopeNormBits = 18;

bool slope_negative(const int64_t programmed[2], const int64_t negative[2], double margin);

const int kSeedHold = 63;
const int kPassClocks = 2 * 13 + 12 + 1;
const int kEntryBlocks = 2048;
const int kStatWords = 256;
const int kShareWords = 64;

// register fields and their reset values
const std::pair<const char*, int64_t> kFields[] = {
    {"FORMAT", 0},        {"TRACK_RDE", 0},     {"CD_PSNM", 0},      {"SCAN", 0},           {"PILOT_K", 32},
    {"SF_WORDS", 128},    {"TRAIN_WORDS", 4},   {"FS_MISS", 3},      {"FS_HITS", 2},        {"FS_THRESH", 128},
    {"SKEW_INT_XI", 0},   {"SKEW_INT_XQ", 0},   {"SKEW_INT_YI", 0},  {"SKEW_INT_YQ", 0},    {"DC_SHIFT", 10},
    {"AGC_SHIFT", 10},    {"GS_SHIFT", 10},     {"TR_KP", 2},        {"TR_KI", 24},         {"SYN_KP", 2},
    {"SYN_KI", 2},        {"EQ_TAPS", 16},      {"MU", 7},           {"MU_DD", 8},
    {"CONS_PERIOD", 16},  {"SING_COUNT", 4},    {"CMA_CONV", 32768}, {"FINE_KP", 4},        {"FINE_KI", 8},
    {"COARSE_AVG", 1},    {"LONG_LAG", 16},     {"ANGLES", 16},      {"BPS_WIN", 32},       {"SLIP_M", 4},
    {"PHERR_BOUND", 8192}, {"PHERR_COUNT", 16}, {"TONE_MIN", 256},   {"CD_SETTLE", 8},      {"SWITCH_SETTLE", 4},
    {"TO_CD", 1024},      {"TO_TIMING", 1024},  {"TO_CMA", 1024},    {"TO_FRAME", 1024},    {"TO_FREQ", 1024},
    {"TO_PHASE", 1024},   {"TO_SWITCH", 1024},  {"FFT_FWD", 0x0AA},  {"FFT_INV", 0x055},    {"FFT_ERR", 0x055},
    {"FFT_CONS", 0x0AA},  {"SING_THRESH", 32},  {"CENTER_WIN", 4},   {"TR_ACQ_EN", 1},      {"TR_KP_ACQ", 1},
    {"SYN_KP_ACQ", 1},    {"SYN_KI_ACQ", 4},
};

enum Mode { MODE_HOLD = 0, MODE_CMA = 1, MODE_RDE = 2, MODE_DD = 3 };

// mean cma error power of the noiseless constellation, 2^-16
const int64_t kFloor[3] = {0, 14261, 20890};

int format_of(const std::string& s) {
  if (s == "qpsk") return FMT_QPSK;
  if (s == "16qam") return FMT_QAM16;
  if (s == "64qam") return FMT_QAM64;
  throw std::runtime_error("unknown format " + s);
}

double magnitude2(const Cint& v) { return double(v.re * v.re + v.im * v.im) / (512.0 * 512.0); }

std::complex<double> to_complex(const Cint& v, double scale) { return {v.re / scale, v.im / scale}; }

}  // namespace

const char* seq_name(int state) {
  static const char* names[] = {"IDLE", "WAIT_CFG", "CD_POS", "CD_NEG", "TIMING", "CMA",
                                "FRAME", "FREQ", "PHASE", "SWITCH", "TRACK"};
  return state >= 0 && state <= 10 ? names[state] : "?";
}

DoubleEqualizer::DoubleEqualizer(int syms)
    : syms_(syms),
      points_(4 * syms),
      half_forward_(2 * syms, false),
      half_inverse_(2 * syms, true),
      forward_(4 * syms, false),
      inverse_(4 * syms, true) {
  seed();
}

void DoubleEqualizer::seed() {
  w_.assign(4 * points_, 0);
  v_.assign(4 * points_, 0);
  for (int k = 0; k < points_; k++) {
    const int bin = k < points_ / 2 ? k : k - points_;
    if (std::abs(bin) > 9 * points_ / 32) continue;
    const std::complex<double> value = std::polar(8192.0, -kPi * bin / points_);
    w_[k] = value;
    w_[3 * points_ + k] = value;
  }
}

void DoubleEqualizer::block(unsigned scale, const Cvec& x, const Cvec& y, Dvec out[2]) const {
  const Cvec* in[2] = {&x, &y};
  const int half = points_ / 2;
  for (int a = 0; a < 2; a++) {
    Dvec folded(half);
    for (int k = 0; k < half; k++)
      for (int b = 0; b < 2; b++)
        for (int image = 0; image < 2; image++) {
          const int bin = k + image * half;
          folded[k] += w_[(2 * a + b) * points_ + bin] * to_complex((*in[b])[bin], 1) / 8192.0;
        }
    Dvec time;
    half_inverse_.reference(folded, scale, time);
    out[a].resize(syms_);
    for (int lane = 0; lane < syms_; lane++) out[a][lane] = time[syms_ / 2 + lane] / 4.0;
  }
}

std::complex<double> DoubleEqualizer::blind_error(std::complex<double> y, unsigned format, bool rde) {
  static const double cma_radius[3] = {262144, 346030, 362008};
  static const double rings16[3][2] = {{90, 471859}, {38, 262144}, {0, 52429}};
  static const double rings64[9][2] = {{131, 611669}, {101, 461873}, {82, 362008}, {64, 312076}, {46, 212212},
                                       {34, 162280},  {21, 112347},  {9, 62415},   {0, 12483}};
  const double power = std::norm(y);
  const double level = power / 4096;
  double radius = cma_radius[format > 2 ? 0 : format];
  if (rde && format == 1) {
    for (auto& ring : rings16)
      if (level >= ring[0]) {
        radius = ring[1];
        break;
      }
  } else if (rde && format == 2) {
    for (auto& ring : rings64)
      if (level >= ring[0]) {
        radius = ring[1];
        break;
      }
  }
  return y * (radius - power) / 65536.0;
}

void DoubleEqualizer::update(unsigned mu, unsigned nu, unsigned scale, const Dvec error[2], const Cvec& spec_x,
                             const Cvec& spec_y) {
  const int half = points_ / 2;
  const Cvec* spectra[2] = {&spec_x, &spec_y};
  Dvec spectrum[2];
  for (int p = 0; p < 2; p++) {
    Dvec block(half);
    for (int lane = 0; lane < syms_; lane++) block[syms_ / 2 + lane] = error[p][lane];
    half_forward_.reference(block, scale, spectrum[p]);
  }
  const double step = std::ldexp(1.0, -(int(std::max(mu, 6u)) - 6)) / (64.0 * 256.0);
  const double rate = nu ? std::ldexp(1.0, -(int(std::max(nu, 6u)) - 6)) / (64.0 * 256.0) : 0.0;
  for (int a = 0; a < 2; a++)
    for (int b = 0; b < 2; b++)
      for (int k = 0; k < points_; k++) {
        const int index = (2 * a + b) * points_ + k;
        const std::complex<double> g = spectrum[a][k % half] * std::conj(to_complex((*spectra[b])[k], 1));
        w_[index] += g * step + v_[index];
        v_[index] = nu ? v_[index] + g * rate : 0.0;
      }
}

void DoubleEqualizer::coefficients(Cvec& w) const {
  w.resize(4 * points_);
  for (int i = 0; i < 4 * points_; i++) w[i] = Cint{std::llround(w_[i].real()), std::llround(w_[i].imag())};
}

void DoubleEqualizer::taps(int set, Dvec& out) const {
  const Dvec& store = set < 4 ? w_ : v_;
  const Dvec spectrum(store.begin() + (set % 4) * points_, store.begin() + (set % 4 + 1) * points_);
  inverse_.reference(spectrum, (1u << 12) - 1, out);
}

void DoubleEqualizer::constrain(int span, int shift) {
  const int low = -(span / 2);
  const int high = span - 1 - span / 2;
  for (int set = 0; set < 8; set++) {
    Dvec t, kept(points_), spectrum;
    taps(set, t);
    for (int n = 0; n < points_; n++) {
      const int tap = n < points_ / 2 ? n : n - points_;
      if (tap >= low && tap <= high) kept[n] = t[(tap + 2 * shift + points_) % points_];
    }
    forward_.reference(kept, 0, spectrum);
    Dvec& store = set < 4 ? w_ : v_;
    std::copy(spectrum.begin(), spectrum.end(), store.begin() + (set % 4) * points_);
  }
}

void DoubleEqualizer::reseed_y() {
  for (int k = 0; k < points_; k++) {
    w_[2 * points_ + k] = -std::conj(w_[points_ + k]);
    w_[3 * points_ + k] = std::conj(w_[k]);
    v_[2 * points_ + k] = 0;
    v_[3 * points_ + k] = 0;
  }
}

LoopSetup load_loop_case(const std::string& path, int syms, uint64_t seed) {
  LoopSetup s;
  s.frame.syms = syms;
  s.channel.baud = syms * 384e6;
  s.channel.seed = seed;
  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot open case file " + path);
  std::string line;
  while (std::getline(in, line)) {
    const auto hash = line.find('#');
    if (hash != std::string::npos) line.erase(hash);
    std::istringstream ls(line);
    std::string key;
    if (!(ls >> key)) continue;
    ChannelConfig& c = s.channel;
    std::string text;
    if (key == "format") {
      ls >> text;
      s.frame.format = format_of(text);
    } else if (key == "cd_psnm") ls >> c.cd_psnm;
    else if (key == "dgd_symbols") ls >> c.dgd_symbols;
    else if (key == "fo_hz") ls >> c.fo_hz;
    else if (key == "sco_ppm") ls >> c.sco_ppm;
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
    else if (key == "fo_draw_hz") ls >> s.fo_draw_hz;
    else if (key == "sco_draw_sign") ls >> s.sco_draw_sign;
    else if (key == "skew_int") ls >> c.skew_int[0] >> c.skew_int[1] >> c.skew_int[2] >> c.skew_int[3];
    else if (key == "skew_frac") ls >> c.skew_frac[0] >> c.skew_frac[1] >> c.skew_frac[2] >> c.skew_frac[3];
    else if (key == "sf_words") ls >> s.frame.sf_words;
    else if (key == "train_words") ls >> s.frame.train_words;
    else if (key == "pilot_k") ls >> s.frame.pilot_k;
    else if (key == "frames") ls >> s.frames;
    else if (key == "acq_symbols") ls >> s.acq_symbols;
    else if (key == "penalty_db") ls >> s.penalty_db;
    else if (key == "field") {
      int64_t value;
      ls >> text >> value;
      s.fields[text] = value;
    } else if (key == "plusarg" || key == "adc_levels" || key == "max_errors" || key == "change_format" || key == "sweep") {
      // harness options with no meaning to the model
      std::getline(ls, text);
    } else {
      throw std::runtime_error("unknown case key " + key);
    }
    if (ls.fail()) throw std::runtime_error("bad value for " + key + " in " + path);
  }
  return s;
}

Receiver::Receiver(const LoopSetup& setup, uint64_t seed)
    : setup_(setup),
      syms_(setup.frame.syms),
      points_(4 * setup.frame.syms),
      tx_(setup.frame, seed * 7919 + 17),
      channel_(setup.channel, tx_),
      decoder_(tx_, setup.frame.syms),
      conditioner_(syms_),
      farrow_(syms_),
      dispersion_(syms_),
      timing_(syms_),
      band_tone_(syms_),
      butterfly_(syms_),
      adaptation_(syms_),
      exact_(syms_),
      frame_sync_(syms_),
      freq_(syms_),
      phase_(syms_),
      demapper_(syms_) {
  for (auto& lane : lane_data_) lane.assign(2 * syms_, 0);
  timing_delay_ = syms_ == 128 ? kTimingDelayLarge : kTimingDelay;
  // the synthesizer word moves the phase by 2S x 2^-32 sample per clock, so the outer loop shifts by log2(S / 32) more
  synth_shift_ = syms_ == 128 ? 2 : 0;
  if (setup_.variants.agc_gear >= 0) conditioner_.set_gear(setup_.variants.agc_gear);
  timing_.set_normalization(front::TimingLoop::Normalization(setup_.variants.tr_norm));
  if (setup_.variants.sign_band) {
    const int bins = setup_.variants.sign_band;
    band_tone_.set_band(points_ / 4 - bins, points_ / 4 + bins);
  }
  // the back-end model has its decisions two clocks after the equalizer word
  if (setup_.dd_delay < kDdDelay - kDecisionReturn + 2 || setup_.dd_delay > 96)
    throw std::runtime_error("dd delay out of the model's range of 30 to 96 clocks");
  eq_symbols_.assign(2, std::vector<Cint>(kSymbolRing));
  dd_symbols_.assign(2, std::vector<Cint>(kSymbolRing));
  dd_known_.assign(2, std::vector<char>(kSymbolRing, 0));
  for (double& v : input_band_) v = 0;

  // the programmed values and the case's fields, as the harness writes them
  for (const auto& f : kFields) setup_.fields.emplace(f.first, f.second);
  setup_.fields.emplace("NU", syms_ > 32 ? 16 : 15);
  setup_.fields["FORMAT"] = setup.frame.format;
  setup_.fields["SF_WORDS"] = setup.frame.sf_words;
  setup_.fields["TRAIN_WORDS"] = setup.frame.train_words;
  setup_.fields["PILOT_K"] = setup.frame.pilot_k;
  setup_.fields["CD_PSNM"] = setup.cd_unknown ? 0 : std::lround(setup.channel.cd_psnm);
  int skew_max = 0;
  for (int l = 0; l < 4; l++) skew_max = std::max(skew_max, setup.channel.skew_int[l]);
  const char* lanes[4] = {"SKEW_INT_XI", "SKEW_INT_XQ", "SKEW_INT_YI", "SKEW_INT_YQ"};
  for (int l = 0; l < 4; l++) setup_.fields[lanes[l]] = skew_max - setup.channel.skew_int[l];
  for (const auto& kv : setup.fields) {
    if (!setup_.fields.count(kv.first)) throw std::runtime_error("unknown field " + kv.first);
    setup_.fields[kv.first] = kv.second;
  }

  FsConfig fs;
  fs.pilot_k = int(field("PILOT_K"));
  fs.sf_words = int(field("SF_WORDS"));
  fs.train_words = int(field("TRAIN_WORDS"));
  fs.fs_miss = int(field("FS_MISS"));
  fs.fs_hits = int(field("FS_HITS"));
  fs.fs_thresh = int(field("FS_THRESH"));
  frame_sync_.configure(fs);
  FrConfig fr;
  fr.fine_kp = int(field("FINE_KP"));
  fr.fine_ki = int(field("FINE_KI"));
  fr.coarse_avg = int(field("COARSE_AVG"));
  fr.long_lag = int(field("LONG_LAG"));
  freq_.configure(fr);
  CprConfig cpr;
  cpr.format = int(field("FORMAT"));
  cpr.angles = int(field("ANGLES"));
  cpr.bps_win = int(field("BPS_WIN"));
  cpr.slip_m = int(field("SLIP_M"));
  cpr.pherr_bound = int(field("PHERR_BOUND"));
  phase_.configure(cpr);
  demapper_.configure(DmConfig{int(field("FORMAT"))});
  decoder_.clear_stats();
}

Receiver::~Receiver() {}

int64_t Receiver::field(const char* name) const { return setup_.fields.at(name); }

// sequencer

void Receiver::enter(int state) {
  result_.steps.push_back(StepEnd{clock_, state_, state});
  if (verbose_) std::printf("clk %lld: %s ends, %s\n", (long long)clock_, seq_name(state_), seq_name(state));
  if (state_ == SEQ_CMA && state == SEQ_FRAME) {
    const EqualizerStats s = measure();
    result_.cma_ends.push_back(s);
    if (verbose_) report("cma end", s);
  }
  if (state_ == SEQ_TRACK && state != SEQ_TRACK) decoder_.forget_alignment();
  state_ = state;
  step_start_ = clock_;
  settle_ = 0;
  clear_window();
  if (state == SEQ_CMA) {
    result_.cma_starts.push_back(measure());
    seed_equalizer();
  }
  if (state == SEQ_TRACK && result_.track_clock < 0) {
    result_.track_clock = clock_;
    decoder_.clear_stats();
  }
  pherr_count_ = 0;
  sing_count_ = 0;
}

void Receiver::clear_window() {
  tone_sum_ = 0;
  tone_min_sum_ = 0;
  trial_power_[0] = trial_power_[1] = 0;
  exact_sum_ = 0;
  slope_sum_ = 0;
  trace_sum_ = 0;
  fixed_sum_ = 0;
  fixed_window_re_ = fixed_window_im_ = 0;
  for (int p = 0; p < 2; p++) trial_gain_[p] = trial_q_gain_[p] = trial_ortho_[p] = 0;
}

void Receiver::clear_rounds() {
  sign_round_ = 0;
  for (int sign = 0; sign < 2; sign++) {
    round_tone_[sign] = round_floor_[sign] = round_exact_[sign] = round_power_[sign] = 0;
    round_count_[sign] = 0;
    round_slope_[sign] = 0;
    round_exact_slope_[sign] = 0;
    round_fixed_[sign][0] = round_fixed_[sign][1] = 0;
  }
}

void Receiver::restart(bool loss) {
  result_.restarts++;
  if (loss) result_.losses++;
  failures_ = 0;
  clear_rounds();
  enter(SEQ_CD_POS);
}

// a failed step from CMA on, while timing holds its lock, re-seeds and runs CMA again
void Receiver::fail(bool loss, bool keep_timing) {
  const Variants& v = setup_.variants;
  if (!v.fallback || !keep_timing || state_ < SEQ_CMA || failures_ >= v.fallback_limit) {
    restart(loss);
    return;
  }
  failures_++;
  result_.fallbacks++;
  if (loss) result_.losses++;
  if (verbose_) std::printf("clk %lld: back to CMA, failure %d\n", (long long)clock_, failures_);
  enter(SEQ_CMA);
}

void Receiver::sequencer() {
  const int64_t timer = clock_ - step_start_;
  const bool tr_lock = setup_.variants.lock_run || setup_.variants.lock_error ? lock_variant_ : timing_.lock();
  const bool fs_lock = fs_en_ && frame_sync_.locked();
  const int64_t tone_min = field("TONE_MIN");
  const bool band = setup_.variants.sign_band && (state_ == SEQ_CD_POS || state_ == SEQ_CD_NEG);
  const int64_t tone = band ? band_tone_.tone() : timing_.tone();

  if (center_fault_) {
    center_fault_ = false;
    result_.faults++;
    fail(state_ == SEQ_TRACK, tr_lock && tone >= tone_min);
    return;
  }

  static const char* timeouts[] = {"", "", "TO_CD", "TO_CD", "TO_TIMING", "TO_CMA", "TO_FRAME", "TO_FREQ",
                                   "TO_PHASE", "TO_SWITCH", ""};
  bool done = false;
  int next = state_;
  switch (state_) {
    case SEQ_CD_POS:
    case SEQ_CD_NEG: {
      // the trials count only clocks with the coefficients in place and the conditioner out of its agc gear
      const Variants& v = setup_.variants;
      const int64_t settle = 64 * field("CD_SETTLE");
      const int64_t skip = v.sign_skip >= 0 ? std::min<int64_t>(v.sign_skip, settle - 1) : settle / 2;
      const bool ready = cd_ready_ && conditioner_.ready();
      settle_ = ready ? settle_ + 1 : 0;
      if (!ready) clear_window();
      if (settle_ == skip + 1) {
        for (int p = 0; p < 2; p++) window_gain_[p] = conditioner_.gain(p);
        for (int l = 0; l < 4; l++) window_dc_[l] = conditioner_.dc(l);
      }
      // the sequencer adds the held slope in every clock from SLOPE_SKIP after cd_ready to SLOPE_GUARD before
      // the end of the trial, into 48-bit sums
      if (ready && settle_ - 1 >= kSlopeSkip && settle_ - 1 < settle - kSlopeGuard) {
        fixed_window_re_ = front::saturate(fixed_window_re_ + fixed_slope_.re, kSlopeSumBits);
        fixed_window_im_ = front::saturate(fixed_window_im_ + fixed_slope_.im, kSlopeSumBits);
      }
      if (settle_ > skip && settle_ <= settle) {
        tone_sum_ += double(tone);
        tone_min_sum_ += double(tone_min);
        for (int p = 0; p < 2; p++) trial_power_[p] += ic_power_[p];
        exact_sum_ += exact_tone_;
        if (fixed_fresh_) fixed_sum_ += std::complex<double>(double(fixed_slope_.re), double(fixed_slope_.im));
        fixed_fresh_ = false;
        if (bin_fresh_) {
          slope_sum_ += bin_slope_;
          trace_sum_ += bin_trace_;
        }
        bin_fresh_ = false;
        for (int p = 0; p < 2; p++) {
          trial_gain_[p] += conditioner_.gain(p);
          trial_q_gain_[p] += conditioner_.q_gain(p);
          trial_ortho_[p] += conditioner_.ortho(p);
        }
      }
      if (settle_ > settle) {
        const double clocks = double(settle - skip);
        TrialTone trial{clock_, state_ == SEQ_CD_NEG, tone_sum_, tone_min_sum_,
                        {trial_power_[0] / clocks, trial_power_[1] / clocks}, exact_sum_};
        trial.slope = slope_sum_;
        trial.trace = trace_sum_;
        trial.fixed = fixed_sum_;
        trial.saturated = fixed_saturated_;
        fixed_saturated_ = false;
        double dc_change = 0;
        for (int l = 0; l < 4; l++) dc_change = std::max(dc_change, std::fabs(conditioner_.dc(l) - window_dc_[l]));
        trial.dc_change = dc_change;
        for (int p = 0; p < 2; p++) {
          trial.gain[p] = trial_gain_[p] / clocks;
          trial.gain_change[p] = conditioner_.gain(p) / window_gain_[p] - 1;
          trial.q_gain[p] = trial_q_gain_[p] / clocks;
          trial.ortho[p] = trial_ortho_[p] / clocks;
        }
        result_.trials.push_back(trial);
        if (verbose_)
          std::printf("clk %lld: %s trial tone %.0f (floor %.0f), conditioner power %.4f %.4f\n", (long long)clock_,
                      state_ == SEQ_CD_NEG ? "negative" : "programmed", tone_sum_ / clocks, tone_min_sum_ / clocks,
                      trial_power_[0] / clocks, trial_power_[1] / clocks);
        const int sign = state_ == SEQ_CD_NEG;
        round_tone_[sign] += tone_sum_;
        round_floor_[sign] += tone_min_sum_;
        round_exact_[sign] += exact_sum_;
        round_power_[sign] += (trial_power_[0] + trial_power_[1]) / clocks;
        round_slope_[sign] += v.sign_fixed ? fixed_sum_ : slope_sum_;
        round_exact_slope_[sign] += slope_sum_;
        round_fixed_[sign][0] = front::saturate(round_fixed_[sign][0] + fixed_window_re_, kSlopeSumBits);
        round_fixed_[sign][1] = front::saturate(round_fixed_[sign][1] + fixed_window_im_, kSlopeSumBits);
        round_count_[sign]++;

        // the signs alternate from the programmed one, which the first and the last trial share at an odd count
        if (++sign_round_ < v.sign_trials) {
          const int64_t start = step_start_;
          enter(sign_round_ & 1 ? SEQ_CD_NEG : SEQ_CD_POS);
          step_start_ = start;
          return;
        }

        // sums compared as means per trial, each count being 1 in the design
        const double pos_mean = round_tone_[0] * round_count_[1];
        const double neg_mean = round_tone_[1] * round_count_[0];
        pos_tone_ = pos_mean + std::floor(pos_mean / double(1 << v.sign_margin));
        pos_reached_ = round_tone_[0] >= round_floor_[0];
        const bool neg_reached = round_tone_[1] >= round_floor_[1];
        const double pos_power = round_power_[0] * round_count_[1];
        const double neg_power = round_power_[1] * round_count_[0];
        // below the limit the sign with the flatter tone phase across the band wins by the margin in radians
        const int64_t limit = v.sign_slope_limit ? v.sign_slope_limit : syms_ > 32 ? 2000 : 4000;
        const bool by_slope = v.sign_slope > 0 && std::llabs(field("CD_PSNM")) < limit;
        const bool flatter =
            v.sign_fixed ? slope_negative(round_fixed_[0], round_fixed_[1], v.sign_slope)
                         : std::fabs(std::arg(round_slope_[1])) + v.sign_slope < std::fabs(std::arg(round_slope_[0]));
        const bool larger = by_slope       ? flatter
                            : v.sign_norm ? neg_mean * pos_power * pos_power > pos_tone_ * neg_power * neg_power
                                          : neg_mean > pos_tone_;
        const bool negative = field("CD_PSNM") != 0 && neg_reached && (!pos_reached_ || larger);
        SignDecision decision;
        decision.clock = clock_;
        decision.negative = negative;
        decision.ratio = pos_mean > 0 ? neg_mean / pos_mean : 0;
        decision.exact_ratio = round_exact_[0] > 0 ? round_exact_[1] * round_count_[0] / (round_exact_[0] * round_count_[1]) : 0;
        decision.power_ratio = pos_power > 0 ? neg_power / pos_power : 0;
        const bool exact_flatter =
            std::fabs(std::arg(round_exact_slope_[1])) + v.sign_slope < std::fabs(std::arg(round_exact_slope_[0]));
        decision.exact_negative =
            field("CD_PSNM") != 0 && (by_slope ? exact_flatter : decision.exact_ratio > 1 + std::ldexp(1.0, -v.sign_margin));
        clear_rounds();
        if (!neg_reached && !pos_reached_) {
          const int64_t start = step_start_;
          enter(SEQ_CD_POS);
          step_start_ = start;
          return;
        }
        result_.signs.push_back(decision);
        chosen_neg_ = negative;
        done = true;
        next = SEQ_TIMING;
      }
      break;
    }
    case SEQ_TIMING:
      done = tr_lock;
      next = SEQ_CMA;
      break;
    case SEQ_CMA:
      if (timer >= 8 && !conv_) conv_seen_low_ = true;
      done = conv_ && conv_seen_low_;
      if (done && setup_.variants.kurtosis_gate > 0) {
        const EqualizerStats s = measure(false);
        if (std::max(s.out[0].kurtosis, s.out[1].kurtosis) > setup_.variants.kurtosis_gate) {
          if (!setup_.variants.gate_hold) {
            if (verbose_)
              std::printf("clk %lld: fourth moment %.3f %.3f above the gate, re-seed\n", (long long)clock_,
                          s.out[0].kurtosis, s.out[1].kurtosis);
            result_.cma_ends.push_back(s);
            seed_equalizer();
          }
          done = false;
        }
      }
      if (done && setup_.variants.cma_gate[field("FORMAT")] > 0) {
        const EqualizerStats s = measure(false);
        const double bound = setup_.variants.cma_gate[field("FORMAT")];
        if (std::max(s.out[0].kurtosis, s.out[1].kurtosis) > bound) {
          if (verbose_)
            std::printf("clk %lld: fourth moment %.3f %.3f above %.3f, solution refused\n", (long long)clock_,
                        s.out[0].kurtosis, s.out[1].kurtosis, bound);
          result_.refusals++;
          result_.cma_ends.push_back(measure());
          fail(false, tr_lock && tone >= tone_min);
          return;
        }
      }
      next = SEQ_FRAME;
      break;
    case SEQ_FRAME:
      done = fs_lock;
      next = SEQ_FREQ;
      break;
    case SEQ_FREQ:
      done = freq_.locked();
      next = SEQ_PHASE;
      break;
    case SEQ_PHASE:
      done = cpr_lock_;
      next = SEQ_SWITCH;
      break;
    case SEQ_SWITCH:
      done = timer >= 64 * field("SWITCH_SETTLE") && fs_lock && cpr_lock_;
      next = SEQ_TRACK;
      break;
    case SEQ_TRACK: {
      // pilot phase errors and singular events, each within its window of the one before
      if (pherr_num_) {
        const int64_t window = (field("PILOT_K") >> 5) + field("TRAIN_WORDS") + 1;
        pherr_count_ = pherr_last_ >= 0 && clock_ - pherr_last_ <= window ? pherr_count_ + pherr_num_ : pherr_num_;
        pherr_count_ = std::min(pherr_count_, 255);
        pherr_last_ = clock_;
      }
      if (singular_pulse_) {
        sing_count_ = sing_last_ >= 0 && clock_ - sing_last_ <= 65536 ? sing_count_ + 1 : 1;
        sing_last_ = clock_;
      }
      const char* cause = !fs_lock ? "fs_lock low"
                          : !tr_lock ? "tr_lock low"
                          : tone < tone_min ? "tone below TONE_MIN"
                          : pherr_count_ >= field("PHERR_COUNT") ? "pilot phase errors"
                          : sing_count_ >= field("SING_COUNT") ? "singular equalizer"
                                                                : nullptr;
      if (cause) {
        if (verbose_) std::printf("clk %lld: loss of lock, %s\n", (long long)clock_, cause);
        fail(true, tr_lock && tone >= tone_min);
      }
      return;
    }
    default:
      break;
  }
  if (done) {
    enter(next);
    return;
  }
  if (timer >= 64 * field(timeouts[state_])) {
    if (verbose_) std::printf("clk %lld: %s times out\n", (long long)clock_, seq_name(state_));
    result_.timeouts++;
    fail(false, tr_lock && tone >= tone_min);
  }
}

// equalizer seed, with the seed band of a variant where one is given

void Receiver::seed_equalizer() {
  adaptation_.seed();
  exact_.seed();
  const Variants& v = setup_.variants;
  if (v.seed_bins || v.seed_centred) {
    const int limit = v.seed_bins ? v.seed_bins : 9 * points_ / 32;
    const double centre = v.seed_centred ? setup_.channel.fo_hz / setup_.channel.baud * points_ / 2 : 0;
    Cvec w;
    adaptation_.coefficients(w);
    for (int k = 0; k < points_; k++) {
      const int bin = k < points_ / 2 ? k : k - points_;
      const bool inside = std::fabs(bin - centre) <= limit;
      const double angle = kPi * bin / points_;
      for (int set : {0, 3}) {
        Cint& c = w[set * points_ + k];
        c.re = inside ? int64_t(std::floor(std::cos(angle) * 8192.0 + 0.5)) : 0;
        c.im = inside ? int64_t(std::floor(-std::sin(angle) * 8192.0 + 0.5)) : 0;
      }
    }
    adaptation_.load(w);
  }
  updates_.clear();
  generation_++;
  hold_until_ = clock_ + kSeedHold;
  conv_ = false;
  conv_latched_ = false;
  conv_seen_low_ = false;
  conv_level_ = 65536;
  conv_window_sum_ = 0;
  conv_window_blocks_ = 0;
  conv_windows_ = 0;
  conv_settled_ = 0;
  conv_lowest_ = 0;
  pending_shift_ = 0;
}

// convergence flag on the error that enters the error transform

void Receiver::convergence(const Cvec error[2]) {
  int64_t sum = 0;
  for (int pol = 0; pol < 2; pol++)
    for (const Cint& e : error[pol]) {
      const int64_t re = front::round_sat(e.re, 3, 12);
      const int64_t im = front::round_sat(e.im, 3, 12);
      sum += re * re + im * im;
    }
  const int64_t p = sum / (2 * syms_);
  conv_level_ += (double(p) - conv_level_) / 64;

  const int window = setup_.variants.window ? setup_.variants.window : 512;
  conv_window_sum_ += p;
  if (++conv_window_blocks_ >= window) {
    const int64_t floor = mode_ == MODE_DD || mode_ == MODE_RDE ? 0 : kFloor[field("FORMAT")];
    const int64_t total = conv_window_sum_;
    conv_window_sum_ = 0;
    conv_window_blocks_ = 0;
    if (conv_windows_++ == 0) {
      conv_lowest_ = total;
    } else {
      const int fall = setup_.variants.fall_log2 ? setup_.variants.fall_log2 : 4;
      const int64_t above = std::max<int64_t>(0, conv_lowest_ - window * floor);
      const int64_t bound = std::max(above >> fall, conv_lowest_ / 32);
      const bool settled = total >= conv_lowest_ - bound || total < window * floor + int64_t(window) * 512;
      conv_settled_ = settled ? conv_settled_ + 1 : 0;
      conv_lowest_ = std::min(conv_lowest_, total);
    }
  }
  const int64_t ceiling_floor = mode_ == MODE_DD || mode_ == MODE_RDE ? 0 : kFloor[field("FORMAT")];
  const double ceiling = double(field("CMA_CONV") + ceiling_floor);
  if (conv_settled_ >= 3 && conv_level_ < ceiling) conv_latched_ = true;
  conv_ = conv_latched_ && conv_level_ < ceiling;
}

// taps of one w set in ea_w LSB, from either adaptation

void Receiver::read_taps(int set, Cvec& taps) const {
  if (!setup_.double_equalizer) {
    adaptation_.read_taps(set, taps);
    return;
  }
  DoubleEqualizer::Dvec t;
  exact_.taps(set, t);
  taps.resize(t.size());
  for (size_t n = 0; n < t.size(); n++) taps[n] = Cint{std::llround(t[n].real()), std::llround(t[n].imag())};
}

// span constraint, centring and singularity test, one pass at a time

void Receiver::constraint_pass() {
  pass_busy_until_ = clock_ + kPassClocks;
  blocks_since_pass_ = 0;
  const int span = front::Adaptation::span(unsigned(field("EQ_TAPS")));
  const unsigned scale = unsigned(field("FFT_CONS"));
  const bool lock = fs_en_ && frame_sync_.locked();
  const int shift = lock ? 0 : pending_shift_;
  pending_shift_ = 0;
  if (shift) result_.shifts++;

  if (setup_.double_equalizer) exact_.coefficients(w_);
  else adaptation_.coefficients(w_);
  if (front::Adaptation::singular(w_, points_, unsigned(field("SING_THRESH")))) {
    adaptation_.reseed_y();
    exact_.reseed_y();
    generation_++;
    hold_until_ = clock_ + kSeedHold;
    singular_pulse_ = true;
    result_.reseeds++;
    if (verbose_) std::printf("clk %lld: singular W, Y row re-seeded\n", (long long)clock_);
    return;
  }

  Cvec taps[4];
  for (int set = 0; set < 4; set++) read_taps(set, taps[set]);
  const front::Adaptation::Moments m = front::Adaptation::moments(taps, span);
  if (shift == 0 && !lock) {
    if (2 * m.first > m.energy) pending_shift_ = 1;
    else if (2 * m.first < -3 * m.energy) pending_shift_ = -1;
  }
  if (lock && std::llabs(m.first) > field("CENTER_WIN") * m.energy) center_fault_ = true;

  if (setup_.double_equalizer) {
    exact_.constrain(span, shift);
    return;
  }
  const int sets = field("NU") ? 8 : 4;
  for (int set = 0; set < sets; set++) {
    Cvec set_taps;
    if (set < 4) set_taps = taps[set];
    else adaptation_.read_taps(set, set_taps);
    std::vector<int64_t> diff;
    adaptation_.cut_difference(set, set_taps, span, shift, scale, diff);
    adaptation_.add_difference(set, diff);
  }
}

// tone of the dispersion output with the multiply, the tone matrix and its determinant in double precision,
// in the units of tr_tone

void Receiver::exact_tone(unsigned scale) {
  std::vector<std::complex<double>> spectra[2];
  dispersion_.reference(scale, spectra[0], spectra[1]);
  const front::Dvec& coefficients = dispersion_.exact_coefficients();
  for (int p = 0; p < 2; p++)
    for (int k = 0; k < points_; k++) spectra[p][k] *= coefficients[k] / 16384.0;
  std::complex<double>* window = exact_window_[exact_next_];
  for (int pair = 0; pair < 4; pair++) {
    const auto& a = spectra[pair >> 1];
    const auto& b = spectra[pair & 1];
    std::complex<double> sum = 0;
    for (int k = 0; k < points_ / 2; k++) sum += a[k] * std::conj(b[k + points_ / 2]) / 4096.0;
    window[pair] = sum;
  }
  exact_next_ = (exact_next_ + 1) % 8;

  // per-bin tone matrices over 8 blocks, their determinants, and the product of neighbouring determinants,
  // whose angle follows the residual dispersion
  if (bin_tone_.empty()) bin_tone_.assign(4 * points_ / 2, 0);
  for (int pair = 0; pair < 4; pair++) {
    const auto& a = spectra[pair >> 1];
    const auto& b = spectra[pair & 1];
    for (int k = 0; k < points_ / 2; k++) bin_tone_[pair * points_ / 2 + k] += a[k] * std::conj(b[k + points_ / 2]);
  }
  if (++bin_blocks_ == 8) {
    const int half = points_ / 2;
    std::complex<double> last = 0, slope = 0, trace = 0;
    for (int k = 0; k < half; k++) {
      const std::complex<double> det =
          (bin_tone_[k] * bin_tone_[3 * half + k] - bin_tone_[half + k] * bin_tone_[2 * half + k]) * 1e-12;
      if (k) slope += det * std::conj(last);
      last = det;
      if (k)
        for (int pair = 0; pair < 4; pair++)
          trace += bin_tone_[pair * half + k] * std::conj(bin_tone_[pair * half + k - 1]) * 1e-6;
    }
    bin_slope_ = slope;
    bin_trace_ = trace;
    bin_fresh_ = true;
    bin_blocks_ = 0;
    std::fill(bin_tone_.begin(), bin_tone_.end(), 0);
  }
  std::complex<double> tone[4];
  for (int pair = 0; pair < 4; pair++) {
    for (const auto& block : exact_window_) tone[pair] += block[pair];
    tone[pair] /= 8.0;
  }
  const double magnitude = std::abs(tone[0] * tone[3] - tone[1] * tone[2]) / 16;
  exact_acc_ += magnitude - exact_acc_ / 16;
  exact_tone_ = exact_acc_ / 256;
}

// the neighbouring determinant products of the dispersion output in integers: per-bin tone products as the
// timing detector forms them, 8-block sums of 27 bits, determinants rounded to 28 bits and their neighbour
// products rounded to 32 bits

// the sequencer's comparison of the window sums: each vector shifted down on its own into 18 bits, both
// folded to the upper half plane, the negative one turned by the margin in Q0.16, then a cross product

namespace {

void slope_normalize(const int64_t sum[2], int64_t out[2]) {
  int shift = 0;
  for (int bit = kSlopeNormBits - 1; bit < kSlopeSumBits - 1; bit++) {
    const int64_t sign = sum[0] < 0 ? 1 : 0;
    const int64_t sign_im = sum[1] < 0 ? 1 : 0;
    if (((sum[0] >> bit) & 1) != sign || ((sum[1] >> bit) & 1) != sign_im) shift = bit - (kSlopeNormBits - 2);
  }
  out[0] = sum[0] >> shift;
  out[1] = sum[1] >> shift;
}

bool slope_negative(const int64_t programmed[2], const int64_t negative[2], double margin) {
  const int64_t cos_q = std::llround(std::cos(margin) * 65536.0);
  const int64_t sin_q = std::llround(std::sin(margin) * 65536.0);
  int64_t pos[2], neg[2];
  slope_normalize(programmed, pos);
  slope_normalize(negative, neg);
  const int64_t neg_mag = std::llabs(neg[1]);
  const int64_t turned_re = (neg[0] * cos_q - neg_mag * sin_q) >> 16;
  const int64_t turned_im = (neg[0] * sin_q + neg_mag * cos_q) >> 16;
  return turned_im >= 0 && turned_re * std::llabs(pos[1]) - turned_im * pos[0] > 0;
}

}  // namespace

void Receiver::fixed_slope(const Cvec& x, const Cvec& y) {
  const int half = points_ / 2;
  if (fixed_bins_.empty()) fixed_bins_.assign(4 * half, Cint());
  const Cvec* spectra[2] = {&x, &y};
  for (int pair = 0; pair < 4; pair++) {
    const Cvec& a = *spectra[pair >> 1];
    const Cvec& b = *spectra[pair & 1];
    for (int k = 0; k < half; k++) {
      const Cint conj{b[k + half].re, -b[k + half].im};
      const Cint p = front::cmul(a[k], conj, 12, 24);
      Cint& sum = fixed_bins_[pair * half + k];
      sum.re = front::saturate(sum.re + p.re, 27, &fixed_saturated_);
      sum.im = front::saturate(sum.im + p.im, 27, &fixed_saturated_);
    }
  }
  if (++fixed_blocks_ < 8) return;
  fixed_blocks_ = 0;
  Cint last;
  int64_t re = 0, im = 0;
  const int det_shift = setup_.variants.sign_det_shift;
  for (int k = 0; k < half; k++) {
    const Cint& t0 = fixed_bins_[k];
    const Cint& t1 = fixed_bins_[half + k];
    const Cint& t2 = fixed_bins_[2 * half + k];
    const Cint& t3 = fixed_bins_[3 * half + k];
    const int64_t main_re = t0.re * t3.re - t0.im * t3.im, main_im = t0.re * t3.im + t0.im * t3.re;
    const int64_t cross_re = t1.re * t2.re - t1.im * t2.im, cross_im = t1.re * t2.im + t1.im * t2.re;
    const Cint det{front::round_sat(main_re - cross_re, det_shift, 28, &fixed_saturated_),
                   front::round_sat(main_im - cross_im, det_shift, 28, &fixed_saturated_)};
    if (k) {
      re += front::round_sat(det.re * last.re + det.im * last.im, 24, 32, &fixed_saturated_);
      im += front::round_sat(det.im * last.re - det.re * last.im, 24, 32, &fixed_saturated_);
    }
    last = det;
  }
  for (Cint& v : fixed_bins_) v = Cint();
  fixed_slope_ = Cint{front::saturate(re, 32, &fixed_saturated_), front::saturate(im, 32, &fixed_saturated_)};
  fixed_fresh_ = true;
}

// front end: ADC, conditioner, interpolator, dispersion, timing loop and synthesizer

void Receiver::clock_front() {
  synth_lag_ += (1 - std::exp(-1.0 / kSynthLag)) * (double(synth_word_) - synth_lag_);
  int8_t* lanes[4] = {lane_data_[0].data(), lane_data_[1].data(), lane_data_[2].data(), lane_data_[3].data()};
  channel_.adc_word(syms_, synth_lag_, lanes);

  front::Conditioner::Config ic;
  const char* skew[4] = {"SKEW_INT_XI", "SKEW_INT_XQ", "SKEW_INT_YI", "SKEW_INT_YQ"};
  for (int l = 0; l < 4; l++) ic.skew_int |= unsigned(field(skew[l])) << (4 * l);
  ic.dc_shift = unsigned(field("DC_SHIFT"));
  ic.agc_shift = unsigned(field("AGC_SHIFT"));
  ic.gs_shift = unsigned(field("GS_SHIFT"));
  Cvec x, y, ix, iy, sx, sy, cx, cy;
  const bool trial = state_ == SEQ_CD_POS || state_ == SEQ_CD_NEG;
  if (setup_.variants.sign_hold) {
    const bool hold = trial && conditioner_.ready();
    conditioner_.hold(hold, hold && setup_.variants.sign_hold > 1);
  }
  conditioner_.word(ic, lanes, x, y);
  for (int p = 0; p < 2; p++) {
    double power = 0;
    for (const Cint& v : p ? y : x) power += double(v.re * v.re + v.im * v.im);
    ic_power_[p] = power / (double(2 * syms_) * 512.0 * 512.0);
  }
  farrow_.word(timing_.farrow_mu(), x, y, ix, iy, nullptr);

  // the bank in use follows the sequencer's value after the coefficient delay
  const bool negative = state_ == SEQ_CD_NEG || (state_ > SEQ_CD_NEG && chosen_neg_);
  const int64_t psnm = field("CD_PSNM");
  if (cd_ready_at_ < 0 || negative != cd_neg_ || psnm != cd_psnm_) {
    cd_neg_ = negative;
    cd_psnm_ = psnm;
    cd_ready_ = false;
    cd_ready_at_ = clock_ + points_ + kCdReady;
  }
  if (!cd_ready_ && clock_ >= cd_ready_at_) {
    dispersion_.set_coefficients(cd_psnm_, cd_neg_);
    cd_ready_ = true;
  }
  if (!dispersion_.word(unsigned(field("FFT_FWD")), ix, iy, sx, sy, nullptr)) return;
  dispersion_.multiply(sx, cx, nullptr);
  dispersion_.multiply(sy, cy, nullptr);
  if (trial) exact_tone(unsigned(field("FFT_FWD")));
  // the slope runs in every block, as kb_tr_slope does
  if (setup_.variants.sign_fixed) fixed_slope(cx, cy);
  if (setup_.variants.sign_band) band_tone_.error(cx, cy);

  // timing loop, the error of a block reaching the delay register one loop delay later
  const bool tr_en = state_ >= SEQ_TIMING;
  front::TimingLoop::Config tc;
  tc.enable = tr_en;
  tc.kp = unsigned(field("TR_KP"));
  tc.ki = unsigned(field("TR_KI"));
  tc.syn_kp = unsigned(field("SYN_KP"));
  tc.syn_ki = unsigned(field("SYN_KI"));
  // the acquisition gains of TR_ACQ hold from the start of the timing step to its lock
  const bool acq_fields = field("TR_ACQ_EN") != 0;
  if (acq_fields && state_ == SEQ_TIMING) {
    tc.kp = unsigned(field("TR_KP_ACQ"));
    tc.syn_kp = unsigned(field("SYN_KP_ACQ"));
    tc.syn_ki = unsigned(field("SYN_KI_ACQ"));
  }
  if (state_ == SEQ_TIMING || (state_ == SEQ_CMA && !setup_.variants.acq_tr_lock)) {
    if (setup_.variants.acq_tr_kp) tc.kp = unsigned(setup_.variants.acq_tr_kp);
    if (setup_.variants.acq_tr_ki) tc.ki = unsigned(setup_.variants.acq_tr_ki);
  }
  if (state_ == SEQ_TIMING) {
    if (setup_.variants.acq_syn_kp >= 0) tc.syn_kp = unsigned(setup_.variants.acq_syn_kp);
    if (setup_.variants.acq_syn_ki >= 0) tc.syn_ki = unsigned(setup_.variants.acq_syn_ki);
  }
  const int64_t error = timing_.error(cx, cy);
  const front::TimingLoop::LockInput lock_input = timing_.lock_input(error);
  if (state_ == SEQ_TIMING) {
    timing_gain_sum_ += timing_.gain();
    if (++timing_gain_blocks_ == 256) {
      result_.tr_gain_last = timing_gain_sum_ / 256;
      result_.tr_gain_peak = std::max(result_.tr_gain_peak, result_.tr_gain_last);
      timing_gain_sum_ = 0;
      timing_gain_blocks_ = 0;
    }
  }
  const bool limited = timing_.limited();
  timing_.qualify(tr_en, field("TONE_MIN"), lock_input);
  if (!tr_en) {
    lock_error_acc_ = lock_coherent_acc_ = lock_run_ = 0;
    lock_variant_ = false;
  } else {
    const int64_t run = setup_.variants.lock_run ? setup_.variants.lock_run : 1024;
    const int64_t bound = setup_.variants.lock_error ? setup_.variants.lock_error : 4096;
    const int64_t coherent = lock_coherent_acc_ >> 12;
    const bool tone_ok = lock_input.tone >= field("TONE_MIN");
    const bool enter = tone_ok && std::llabs(lock_error_acc_ >> 8) <= bound && coherent > (lock_input.average >> 4) &&
                       !limited;
    const bool hold = tone_ok && coherent > (lock_input.average >> 5);
    lock_error_acc_ += lock_input.error - (lock_error_acc_ >> 8);
    lock_coherent_acc_ += lock_input.real - (lock_coherent_acc_ >> 12);
    if (lock_variant_) {
      if (!hold) lock_variant_ = false, lock_run_ = 0;
    } else if (!enter) {
      lock_run_ = 0;
    } else if (++lock_run_ >= run) {
      lock_variant_ = true;
    }
  }
  timing_errors_.push_back(error);
  if (timing_errors_.size() > size_t(4 * timing_delay_))
    timing_errors_.erase(timing_errors_.begin(), timing_errors_.end() - timing_delay_);
  const int64_t t = timing_.integrator();
  if (tr_en && timing_errors_.size() >= size_t(timing_delay_)) {
    timing_.step(tc, timing_errors_[timing_errors_.size() - timing_delay_]);
    const int wi_frac = 16 + synth_shift_;
    const int p_shift = 2 + synth_shift_;
    const int i_shift = 12 + synth_shift_;
    const int64_t wi_max = (int64_t(1) << (23 + wi_frac)) - 1;
    const int64_t word_max = (int64_t(1) << 23) - 1;

    // the proportional term lost or gained at the gain shift goes into the integrator, so the word has no step
    if ((acq_fields || setup_.variants.acq_syn_kp >= 0) && synth_kp_ >= 0 && unsigned(synth_kp_) != tc.syn_kp)
      synth_wi_ += ((t >> (synth_kp_ + p_shift)) - (t >> (tc.syn_kp + p_shift))) * (int64_t(1) << wi_frac);
    synth_kp_ = int(tc.syn_kp);

    synth_wi_ = std::min(std::max(synth_wi_ + ((t << wi_frac) >> (tc.syn_ki + i_shift)), -wi_max - 1), wi_max);
    const int64_t w =
        std::min(std::max((t >> (tc.syn_kp + p_shift)) + (synth_wi_ >> wi_frac), -word_max - 1), word_max);
    if (++synth_period_ == kSynthPeriod) {
      synth_period_ = 0;
      synth_word_ = w;
    }
  } else {
    timing_.disable();
    synth_wi_ = 0;
    synth_word_ = 0;
    synth_period_ = 0;
    synth_kp_ = -1;
  }

  // signal band of the equalizer input
  for (int k = 0; k < points_; k++) input_band_[k] += magnitude2(cx[k]) + magnitude2(cy[k]);

  clock_equalizer(cx, cy);
}

// butterfly and adaptation

void Receiver::clock_equalizer(const Cvec& spec_x, const Cvec& spec_y) {
  const unsigned mode = state_ < SEQ_CMA ? MODE_HOLD
                        : state_ < SEQ_SWITCH ? MODE_CMA
                        : field("TRACK_RDE") ? MODE_RDE
                                             : MODE_DD;
  if ((mode == MODE_DD) != (mode_ == MODE_DD)) updates_.clear();
  mode_ = mode;
  entry_blocks_ = mode_ == MODE_DD ? std::min(entry_blocks_ + 1, kEntryBlocks) : 0;

  // gradients that have come round the loop
  while (!updates_.empty() && updates_.front().clock <= clock_) {
    const Update& u = updates_.front();
    if (u.generation == generation_ && mode_ != MODE_HOLD && clock_ > hold_until_) {
      front::Adaptation::Config config;
      config.format = unsigned(field("FORMAT"));
      config.nu = unsigned(field("NU"));
      config.fft_scale = unsigned(field("FFT_ERR"));
      if (u.dd) {
        const unsigned mu_dd = unsigned(field("MU_DD"));
        config.mu = entry_blocks_ < kEntryBlocks ? (mu_dd >= 10 ? mu_dd - 2 : std::min(mu_dd, 8u)) : mu_dd;
      } else {
        config.mu = unsigned(state_ == SEQ_CMA && setup_.variants.acq_mu ? setup_.variants.acq_mu : field("MU"));
      }
      if (setup_.double_equalizer)
        exact_.update(config.mu, config.nu, config.fft_scale, u.exact, u.spectrum[0], u.spectrum[1]);
      else
        adaptation_.update(config, u.error[0], u.error[1], u.spectrum[0], u.spectrum[1], nullptr);
    }
    updates_.pop_front();
  }

  blocks_since_pass_++;
  singular_pulse_ = false;
  if (mode_ != MODE_HOLD && clock_ >= pass_busy_until_ && blocks_since_pass_ >= field("CONS_PERIOD"))
    constraint_pass();

  Cvec out[2];
  DoubleEqualizer::Dvec exact[2];
  if (setup_.double_equalizer) {
    // the back end takes the output as the 12-bit words of the equalizer
    exact_.block(unsigned(field("FFT_INV")), spec_x, spec_y, exact);
    for (int pol = 0; pol < 2; pol++) {
      out[pol].resize(syms_);
      for (int i = 0; i < syms_; i++)
        out[pol][i] = Cint{front::saturate(std::llround(exact[pol][i].real()), 12),
                           front::saturate(std::llround(exact[pol][i].imag()), 12)};
    }
  } else {
    adaptation_.coefficients(w_);
    butterfly_.block(unsigned(field("FFT_INV")), spec_x, spec_y, w_, out[0], out[1], nullptr);
    for (int pol = 0; pol < 2; pol++)
      for (const Cint& v : out[pol]) exact[pol].push_back(to_complex(v, 1));
  }

  EqWord word;
  word.clock = clock_;
  const int64_t block = eq_blocks_++;
  for (int pol = 0; pol < 2; pol++) {
    word.symbols[pol] = out[pol];
    word.exact[pol] = exact[pol];
    word.spectrum[pol] = pol ? spec_y : spec_x;
    for (int i = 0; i < syms_; i++) {
      const int64_t g = (block * syms_ + i) % kSymbolRing;
      eq_symbols_[pol][g] = out[pol][i];
      dd_known_[pol][g] = 0;
    }
  }
  eq_words_.push_back(word);
  if (eq_words_.size() > 96) eq_words_.pop_front();

  if (mode_ != MODE_DD) {
    Update u;
    u.clock = clock_ + kBlindDelay;
    u.generation = generation_;
    u.dd = false;
    for (int pol = 0; pol < 2; pol++) {
      u.error[pol].resize(syms_);
      u.exact[pol].resize(syms_);
      for (int i = 0; i < syms_; i++) {
        if (setup_.double_equalizer) {
          u.exact[pol][i] = DoubleEqualizer::blind_error(exact[pol][i], unsigned(field("FORMAT")), mode_ == MODE_RDE);
          u.error[pol][i] = Cint{std::llround(u.exact[pol][i].real()), std::llround(u.exact[pol][i].imag())};
        } else {
          u.error[pol][i] =
              front::Adaptation::blind_error(out[pol][i], unsigned(field("FORMAT")), mode_ == MODE_RDE);
        }
      }
      u.spectrum[pol] = word.spectrum[pol];
    }
    convergence(u.error);
    if (mode_ != MODE_HOLD) updates_.push_back(std::move(u));
  }

  // output statistics
  std::vector<double> stats(8, 0.0);
  for (int pol = 0; pol < 2; pol++)
    for (int i = 0; i < syms_; i++) {
      const double p = std::norm(exact[pol][i]) / (512.0 * 512.0);
      stats[3 * pol] += p;
      stats[3 * pol + 1] += p * p;
      stats[3 * pol + 2] += (p - 1) * (p - 1);
    }
  std::complex<double> cross;
  for (int i = 0; i < syms_; i++)
    cross += exact[0][i] * std::conj(exact[1][i]) / (512.0 * 512.0);
  stats[6] = cross.real();
  stats[7] = cross.imag();
  word_stats_.push_back(stats);
  if (word_stats_.size() > kStatWords) word_stats_.pop_front();
  for (int pol = 0; pol < 2; pol++) {
    recent_out_[pol].push_back(out[pol]);
    if (recent_out_[pol].size() > kShareWords) recent_out_[pol].pop_front();
  }
  recent_clock_.push_back(channel_.adc_symbol());
  if (recent_clock_.size() > kShareWords) recent_clock_.pop_front();

  clock_back(out[0], out[1]);
  dd_errors();
}

// dd errors of the equalizer word one decision return ago

void Receiver::dd_errors() {
  if (mode_ != MODE_DD) return;
  const EqWord* word = nullptr;
  // only the decision return follows the delay, the 28 clocks of equalizer and adaptation stay
  const int decision_return = setup_.dd_delay - (kDdDelay - kDecisionReturn);
  int64_t index = eq_blocks_ - 1;
  for (auto it = eq_words_.rbegin(); it != eq_words_.rend(); ++it, --index)
    if (it->clock == clock_ - decision_return) {
      word = &*it;
      break;
    }
  if (!word) return;
  Update u;
  u.clock = clock_ + kDdDelay - kDecisionReturn;
  u.generation = generation_;
  u.dd = true;
  int known = 0;
  for (int pol = 0; pol < 2; pol++) {
    u.error[pol].assign(syms_, Cint());
    u.exact[pol].assign(syms_, 0);
    for (int i = 0; i < syms_; i++) {
      const int64_t g = (index * syms_ + i) % kSymbolRing;
      if (!dd_known_[pol][g]) continue;
      known++;
      u.error[pol][i] = front::Adaptation::dd_error(word->symbols[pol][i], dd_symbols_[pol][g]);
      u.exact[pol][i] = (to_complex(dd_symbols_[pol][g], 1) - word->exact[pol][i]) * 4.0;
    }
    u.spectrum[pol] = word->spectrum[pol];
  }
  if (!known) return;
  convergence(u.error);
  updates_.push_back(std::move(u));
}

// back end: frame synchronizer, frequency recovery, phase search, demapper

void Receiver::clock_back(const Cvec& out_x, const Cvec& out_y) {
  if (!fs_en_) {
    frame_sync_.reset();
    freq_.reset();
    phase_.reset();
    have_cpr_origin_ = false;
    cpr_lock_ = false;
    return;
  }
  std::vector<IQ> in[2];
  for (int pol = 0; pol < 2; pol++) {
    const Cvec& src = pol ? out_y : out_x;
    in[pol].resize(syms_);
    for (int i = 0; i < syms_; i++) in[pol][i] = IQ{int(src[i].re), int(src[i].im)};
  }
  BackWord fs_word;
  if (!frame_sync_.step(in[0], in[1], fs_word)) return;
  Origin origin;
  const int64_t block = eq_blocks_ - 1;
  for (int pol = 0; pol < 2; pol++) {
    origin.stream[pol] = frame_sync_.swap() ? 1 - pol : pol;
    origin.conj[pol] = frame_sync_.conj(pol);
    for (int i = 0; i < syms_; i++) origin.index[pol][i] = block * syms_ + i - frame_sync_.delay(pol);
  }

  BackWord fr_word;
  if (fr_en_) {
    freq_.step(fs_word, frame_sync_.conj(0), frame_sync_.conj(1), fr_word);
  } else {
    freq_.reset();
    fr_word = fs_word;
  }

  BackWord cpr_word;
  std::vector<CprSymbol> symbols[2];
  const bool produced = phase_.step(fr_word, cpr_word, symbols);
  const BackWord previous_fs = held_fs_word_;
  const Origin previous_origin = held_origin_;
  const bool had = have_cpr_origin_;
  held_fs_word_ = fs_word;
  held_origin_ = origin;
  have_cpr_origin_ = true;
  if (!produced || !had) return;

  decisions(cpr_word, previous_fs, previous_origin);
  cpr_lock_rule(cpr_word);
  demapper_.noise_update(cpr_word);
  if (dm_en_) pilot_statistics(cpr_word);
  if (dm_en_) stages_.word(previous_fs, cpr_word, phase_);
  llr_words_.clear();
  demapper_.step(cpr_word, dm_en_, demapper_.noise(), llr_words_);
  std::vector<int8_t> llr(12 * syms_);
  for (const LlrWord& w : llr_words_) {
    for (int i = 0; i < 12 * syms_; i++) llr[i] = int8_t(w.llr[i]);
    decoder_.noise = demapper_.noise();
    decoder_.word(uint64_t(clock_), w.sof, llr.data());
  }
}

// signal gain and noise of the pilots that reach the demapper

void Receiver::pilot_statistics(const BackWord& cpr_out) {
  for (int pol = 0; pol < 2; pol++) {
    const std::vector<IQ>& z = pol ? cpr_out.y : cpr_out.x;
    const std::vector<uint8_t>& ref = pol ? cpr_out.ref_y : cpr_out.ref_x;
    for (int i = 0; i < syms_; i++) {
      if (cpr_out.tag[i] != TAG_PILOT) continue;
      const std::complex<double> p((ref[i] & 1) ? -362 : 362, (ref[i] & 2) ? -362 : 362);
      const std::complex<double> y(z[i].re, z[i].im);
      pilot_projection_ += std::real(y * std::conj(p)) / std::norm(p);
      pilot_power_ += std::norm(y) / std::norm(p);
      pilot_error_ += std::norm(y - p) / std::norm(p);
      pilot_count_++;
    }
  }
}

// decisions of the phase search taken back to the equalizer output, with the carrier phase put back

void Receiver::decisions(const BackWord& cpr_out, const BackWord& fs_word, const Origin& origin) {
  for (int pol = 0; pol < 2; pol++) {
    std::complex<double> rotation(1, 0);
    const std::vector<IQ>& z = pol ? cpr_out.y : cpr_out.x;
    const std::vector<IQ>& before = pol ? fs_word.y : fs_word.x;
    for (int i = 0; i < syms_; i++) {
      const std::complex<double> a(z[i].re, z[i].im);
      const std::complex<double> b(before[i].re, before[i].im);
      if (std::abs(a) > 16 && std::abs(b) > 16) rotation = a * std::conj(b) / (std::abs(a) * std::abs(b));
      IQ d;
      if (cpr_out.tag[i] != TAG_PAYLOAD) {
        const uint8_t ref = pol ? cpr_out.ref_y[i] : cpr_out.ref_x[i];
        d = IQ{(ref & 1) ? -362 : 362, (ref & 2) ? -362 : 362};
      } else {
        d = phase_.decision(z[i], false);
      }
      std::complex<double> back = std::complex<double>(d.re, d.im) * std::conj(rotation);
      if (origin.conj[pol]) back = std::conj(back);
      const int64_t index = origin.index[pol][i];
      if (index < 0 || eq_blocks_ * syms_ - index >= kSymbolRing) continue;
      const int stream = origin.stream[pol];
      const int64_t g = index % kSymbolRing;
      dd_symbols_[stream][g] = Cint{std::lround(back.real()), std::lround(back.imag())};
      dd_known_[stream][g] = 1;
    }
  }
}

// lock of the phase search on the known symbols, and the pilot phase errors of each word

void Receiver::cpr_lock_rule(const BackWord& cpr_out) {
  pherr_num_ = 0;
  if (!cpr_en_) {
    cpr_lock_ = false;
    for (int pol = 0; pol < 2; pol++) {
      cpr_known_[pol] = 0;
      lock_count_[pol] = 0;
      lock_sum_[pol] = 0;
      lock_ok_[pol] = false;
    }
    return;
  }
  const double bound = field("PHERR_BOUND") * 2 * kPi / 65536;
  for (int pol = 0; pol < 2; pol++) {
    for (int i = 0; i < syms_; i++) {
      if (cpr_out.tag[i] == TAG_PAYLOAD) continue;
      const IQ v = pol ? cpr_out.y[i] : cpr_out.x[i];
      const double angle = std::fabs(known_angle(v, pol ? cpr_out.ref_y[i] : cpr_out.ref_x[i]));
      if (cpr_out.tag[i] == TAG_PILOT && angle > bound) pherr_num_++;
      cpr_known_[pol]++;
      lock_count_[pol]++;
      lock_sum_[pol] += angle;
    }
    if (lock_count_[pol] >= 16) {
      lock_ok_[pol] = lock_sum_[pol] <= lock_count_[pol] * bound;
      lock_count_[pol] = 0;
      lock_sum_[pol] = 0;
    }
  }
  const int64_t anchored = field("SLIP_M");
  cpr_lock_ = lock_ok_[0] && lock_ok_[1] && cpr_known_[0] >= anchored && cpr_known_[1] >= anchored;
}

// equalizer statistics over the last words and the present W

EqualizerStats Receiver::measure(bool full) {
  EqualizerStats s;
  std::vector<double> total(8, 0.0);
  for (const auto& w : word_stats_)
    for (int i = 0; i < 8; i++) total[i] += w[i];
  const double n = double(std::max<size_t>(1, word_stats_.size()) * syms_);
  for (int pol = 0; pol < 2; pol++) {
    const double p = total[3 * pol] / n;
    s.out[pol].power = p;
    s.out[pol].kurtosis = p > 0 ? (total[3 * pol + 1] / n) / (p * p) : 0;
    s.out[pol].cma_cost = total[3 * pol + 2] / n;
  }
  s.cross = std::abs(std::complex<double>(total[6], total[7]) / n) /
            std::sqrt(std::max(1e-12, s.out[0].power * s.out[1].power));
  s.convergence_level = conv_level_ / 65536;
  if (!full) return s;

  if (setup_.double_equalizer) exact_.coefficients(w_);
  else adaptation_.coefficients(w_);
  const int N = points_;
  auto coefficient = [&](int set, int k) { return to_complex(w_[set * N + k], 8192); };

  // per-bin determinant across the signal band
  double peak_input = 0;
  for (int k = 0; k < N; k++) peak_input = std::max(peak_input, input_band_[k]);
  double det_sum = 0;
  int det_bins = 0;
  s.det_low = 1e9;
  for (int k = 0; k < N; k++) {
    if (input_band_[k] < 0.1 * peak_input) continue;
    const auto xx = coefficient(0, k), xy = coefficient(1, k), yx = coefficient(2, k), yy = coefficient(3, k);
    const double norm = (std::norm(xx) + std::norm(xy) + std::norm(yx) + std::norm(yy)) / 2;
    const double ratio = norm > 0 ? std::abs(xx * yy - xy * yx) / norm : 0;
    det_sum += ratio;
    det_bins++;
    s.det_low = std::min(s.det_low, ratio);
  }
  s.det_mean = det_bins ? det_sum / det_bins : 0;
  s.singular = front::Adaptation::singular(w_, N, unsigned(field("SING_THRESH")));

  // blocked signal energy and bands, in units of the symbol rate
  auto frequency = [&](int k) { return 2.0 * (k < N / 2 ? k : k - N) / N; };
  double input_total = 0;
  s.signal_band[0] = 1e9;
  s.signal_band[1] = -1e9;
  for (int k = 0; k < N; k++) {
    input_total += input_band_[k];
    if (input_band_[k] >= 0.1 * peak_input) {
      s.signal_band[0] = std::min(s.signal_band[0], frequency(k));
      s.signal_band[1] = std::max(s.signal_band[1], frequency(k));
    }
  }
  for (int row = 0; row < 2; row++) {
    std::vector<double> gain(N);
    double peak = 0;
    for (int k = 0; k < N; k++) {
      gain[k] = std::norm(coefficient(2 * row, k)) + std::norm(coefficient(2 * row + 1, k));
      peak = std::max(peak, gain[k]);
    }
    double blocked = 0;
    s.row_band[row][0] = 1e9;
    s.row_band[row][1] = -1e9;
    for (int k = 0; k < N; k++) {
      if (gain[k] < 0.1 * peak) {
        blocked += input_band_[k];
      } else {
        s.row_band[row][0] = std::min(s.row_band[row][0], frequency(k));
        s.row_band[row][1] = std::max(s.row_band[row][1], frequency(k));
      }
    }
    s.blocked[row] = input_total > 0 ? blocked / input_total : 0;
  }
  for (double& v : input_band_) v = 0;

  // taps outside the span
  Cvec taps[4];
  double inside = 0, outside = 0;
  const int span = front::Adaptation::span(unsigned(field("EQ_TAPS")));
  for (int set = 0; set < 4; set++) {
    read_taps(set, taps[set]);
    for (int t = 0; t < N; t++) {
      const int tap = t < N / 2 ? t : t - N;
      const double e = magnitude2(taps[set][t]);
      if (tap >= -(span / 2) && tap <= span - 1 - span / 2) inside += e;
      else outside += e;
    }
  }
  s.outside = inside + outside > 0 ? outside / (inside + outside) : 0;
  s.dgd = front::Adaptation::dgd_estimate(taps, span, 0);

  // share of each output's power carried by the transmitted X and Y symbols at the best lag
  const int words = int(recent_out_[0].size());
  if (words == kShareWords) {
    const int count = words * syms_;
    std::vector<std::complex<double>> y[2];
    for (int pol = 0; pol < 2; pol++)
      for (const Cvec& w : recent_out_[pol])
        for (const Cint& v : w) y[pol].push_back(to_complex(v, 512));
    const double omega = 2 * kPi * setup_.channel.fo_hz / setup_.channel.baud;
    const int64_t base = recent_clock_.front() - 3 * syms_;
    const int lag_low = -24 * syms_, lag_high = 8 * syms_;
    const int64_t first = base + lag_low;
    const int length = count + lag_high - lag_low;
    std::vector<std::complex<double>> sent[2];
    for (int q = 0; q < 2; q++) sent[q].resize(length);
    for (int m = 0; m < length; m++) {
      cplx pair[2];
      if (first + m < 0) {
        pair[0] = pair[1] = 0;
      } else {
        tx_.symbol(first + m, pair);
      }
      const std::complex<double> rotate = std::polar(1.0, omega * double(first + m));
      for (int q = 0; q < 2; q++) sent[q][m] = pair[q] * rotate;
    }
    // each output against each sent polarization at its own best lag, and at the next best lag beside it
    const int probe = 512;
    for (int p = 0; p < 2; p++) {
      double power = 0;
      for (int k = 0; k < count; k++) power += std::norm(y[p][k]);
      for (int q = 0; q < 2; q++) {
        int best_lag = 0;
        double best = -1;
        for (int lag = 0; lag <= lag_high - lag_low; lag++) {
          std::complex<double> c;
          for (int k = 0; k < probe; k++) c += y[p][k] * std::conj(sent[q][k + lag]);
          if (std::norm(c) > best) {
            best = std::norm(c);
            best_lag = lag;
          }
        }
        auto share = [&](int lag) {
          if (lag < 0 || lag > lag_high - lag_low) return 0.0;
          std::complex<double> c;
          double sent_power = 0;
          for (int k = 0; k < count; k++) {
            c += y[p][k] * std::conj(sent[q][k + lag]);
            sent_power += std::norm(sent[q][k + lag]);
          }
          return power > 0 && sent_power > 0 ? std::norm(c) / (power * sent_power) : 0.0;
        };
        s.share[p][q] = share(best_lag);
        s.share_next[p][q] = std::max(share(best_lag - 1), share(best_lag + 1));
        s.lag[p][q] = best_lag + lag_low;
      }
    }

    // coherence of each output with each sent polarization per band, on 64-symbol blocks
    const int bins = 64;
    const int groups = 16;
    std::vector<std::complex<double>> twiddle(bins);
    for (int k = 0; k < bins; k++) twiddle[k] = std::polar(1.0, -2 * kPi * k / bins);
    auto dft = [&](const std::complex<double>* v, std::vector<std::complex<double>>& out) {
      out.assign(bins, 0);
      for (int k = 0; k < bins; k++)
        for (int n = 0; n < bins; n++) out[k] += v[n] * twiddle[(k * n) % bins];
    };
    for (int p = 0; p < 2; p++) {
      std::vector<std::complex<double>> cross[2];
      std::vector<double> sent_power[2], out_power(bins, 0);
      for (int q = 0; q < 2; q++) {
        cross[q].assign(bins, 0);
        sent_power[q].assign(bins, 0);
      }
      std::vector<std::complex<double>> yf, sf;
      for (int block = 0; block + bins <= count; block += bins) {
        dft(&y[p][block], yf);
        for (int k = 0; k < bins; k++) out_power[k] += std::norm(yf[k]);
        for (int q = 0; q < 2; q++) {
          dft(&sent[q][block + s.lag[p][q] - lag_low], sf);
          for (int k = 0; k < bins; k++) {
            cross[q][k] += yf[k] * std::conj(sf[k]);
            sent_power[q][k] += std::norm(sf[k]);
          }
        }
      }
      double swapped = 0, total = 0;
      std::string map;
      for (int g = 0; g < groups; g++) {
        double coherence[2] = {0, 0};
        double power = 0;
        for (int q = 0; q < 2; q++) {
          std::complex<double> c;
          double sp = 0;
          power = 0;
          for (int j = 0; j < bins / groups; j++) {
            const int k = (g * bins / groups + j + bins / 2) % bins;
            c += cross[q][k] * std::conj(cross[q][k]) / std::max(1e-12, sent_power[q][k]);
            sp += 1;
            power += out_power[k];
          }
          coherence[q] = power > 0 ? std::abs(c) / power : 0;
          (void)sp;
        }
        const int own = p, other = 1 - p;
        map += coherence[own] > 2 * coherence[other] ? (own ? 'Y' : 'X')
               : coherence[other] > 2 * coherence[own] ? (other ? 'Y' : 'X')
               : coherence[own] + coherence[other] > 0.2 ? '+'
                                                        : '.';
        swapped += coherence[other] * power;
        total += (coherence[own] + coherence[other]) * power;
      }
      s.band_map[p] = map;
      s.other_share[p] = total > 0 ? swapped / total : 0;
    }
  }
  return s;
}

void Receiver::report(const char* what, const EqualizerStats& s) const {
  std::printf("  %s clk %lld: power %.3f %.3f, cma cost %.3f %.3f, fourth moment %.3f %.3f, cross %.3f, level %.4f\n",
              what, (long long)clock_, s.out[0].power, s.out[1].power, s.out[0].cma_cost, s.out[1].cma_cost,
              s.out[0].kurtosis, s.out[1].kurtosis, s.cross, s.convergence_level);
  std::printf("  %s: det W %.3f mean %.3f lowest%s, taps outside span %.2e, dgd %.2f T, signal %+.3f to %+.3f, "
              "W rows %+.3f to %+.3f and %+.3f to %+.3f, blocked %.3f %.3f\n",
              what, s.det_mean, s.det_low, s.singular ? " (singular)" : "", s.outside, s.dgd, s.signal_band[0],
              s.signal_band[1], s.row_band[0][0], s.row_band[0][1], s.row_band[1][0], s.row_band[1][1],
              s.blocked[0], s.blocked[1]);
  std::printf("  %s: bands from -0.5 to 0.5 of the symbol rate, x %s, y %s, other polarization %.2f and %.2f\n",
              what, s.band_map[0].c_str(), s.band_map[1].c_str(), s.other_share[0], s.other_share[1]);
  std::printf("  %s: output x carries %.3f of X (%.3f beside, lag %d) and %.3f of Y (%.3f, lag %d), output y %.3f of "
              "X (%.3f, lag %d) and %.3f of Y (%.3f, lag %d)\n",
              what, s.share[0][0], s.share_next[0][0], s.lag[0][0], s.share[0][1], s.share_next[0][1], s.lag[0][1],
              s.share[1][0], s.share_next[1][0], s.lag[1][0], s.share[1][1], s.share_next[1][1], s.lag[1][1]);
}

LoopResult Receiver::run(int64_t clock_limit, bool verbose, int64_t trace) {
  verbose_ = verbose;
  state_ = SEQ_CD_POS;
  step_start_ = 0;
  for (clock_ = 0; clock_ < clock_limit; clock_++) {
    fs_en_ = state_ >= SEQ_FRAME;
    fr_en_ = state_ >= SEQ_FREQ;
    const bool cpr_before = cpr_en_;
    cpr_en_ = state_ >= SEQ_PHASE;
    if (cpr_en_ && !cpr_before) phase_.prime();
    dm_en_ = state_ == SEQ_TRACK;
    clock_front();
    sequencer();
    if (setup_.restart_at && clock_ == setup_.restart_at) {
      if (verbose_) std::printf("clk %lld: forced restart\n", (long long)clock_);
      restart(false);
    }
    if (setup_.sign_stop && int(result_.signs.size()) >= setup_.sign_stop) break;
    if (state_ == SEQ_TIMING && result_.pull_in_clock < 0) {
      const double target = -setup_.channel.sco_ppm / (1 + setup_.channel.sco_ppm * 1e-6) * 4294.967296;
      if (std::fabs(synth_word_ - target) < 2 * 4294.967296) result_.pull_in_clock = clock_;
    }
    if (trace < 0 && state_ == SEQ_TIMING && clock_ % -trace == 0) {
      const double target = -setup_.channel.sco_ppm / (1 + setup_.channel.sco_ppm * 1e-6) * 4294.967296;
      const double average = double(timing_.average());
      std::printf("clk %lld timing: synth %lld (%.1f ppm off), mu %lld, tone %lld, error average %lld, coherent %.3f "
                  "of A, limited %d, lock %d\n",
                  (long long)clock_, (long long)synth_word_, (synth_word_ - target) / 4294.967296,
                  (long long)timing_.farrow_mu(), (long long)timing_.tone(), (long long)timing_.error_average(),
                  average > 0 ? timing_.coherent_average() / average : 0.0, timing_.limited(), timing_.lock());
    }
    if (trace > 0 && clock_ % trace == 0 && clock_) {
      std::printf("clk %lld in %s:\n", (long long)clock_, seq_name(state_));
      report("trace", measure());
    }
    if (result_.track_clock >= 0 && state_ == SEQ_TRACK && int64_t(decoder_.frames.size()) >= setup_.frames &&
        clock_ >= setup_.restart_at)
      break;
  }

  stages_.close();
  result_.stages = stages_.frames();
  result_.final_stats = measure();
  result_.final_state = state_;
  result_.bits = decoder_.bits;
  result_.errors = decoder_.errors;
  result_.frames = int64_t(decoder_.frames.size());
  result_.frame_results = decoder_.frames;
  result_.noise = demapper_.noise();
  if (decoder_.bits) {
    result_.llr_mean = decoder_.signed_llr_sum / decoder_.bits;
    result_.llr_model = decoder_.expected_llr_mean(result_.noise / 65536.0);
  }
  if (pilot_count_) {
    result_.pilots = pilot_count_;
    result_.pilot_gain = pilot_projection_ / pilot_count_;
    result_.pilot_error = pilot_error_ / pilot_count_;
    result_.pilot_spread = pilot_power_ / pilot_count_ - result_.pilot_gain * result_.pilot_gain;
  }
  result_.synth_word = int32_t(synth_word_);
  result_.synth_target = -setup_.channel.sco_ppm / (1 + setup_.channel.sco_ppm * 1e-6) * 4294.967296;
  result_.fr_freq = freq_.freq();
  result_.flags[0] = timing_.lock();
  result_.flags[1] = conv_;
  result_.flags[2] = fs_en_ && frame_sync_.locked();
  result_.flags[3] = freq_.locked();
  result_.flags[4] = cpr_lock_;
  result_.cd_neg = chosen_neg_;
  result_.swap = frame_sync_.swap();
  result_.conj[0] = frame_sync_.conj(0);
  result_.conj[1] = frame_sync_.conj(1);
  return result_;
}

}  // namespace kb
