#include "rx_back.h"

#include <algorithm>
#include <cmath>
#include <random>
#include <utility>

namespace kb {

typedef std::complex<double> Complex;

static const double kTwoPi = 6.283185307179586;

void BackWord::resize(int syms) {
  x.assign(syms, IQ());
  y.assign(syms, IQ());
  tag.assign(syms, 0);
  ref_x.assign(syms, 0);
  ref_y.assign(syms, 0);
  nco_x.assign(syms, 0);
  nco_y.assign(syms, 0);
}

int saturate(int64_t value, int bits) {
  const int64_t top = (int64_t(1) << (bits - 1)) - 1;
  return int(std::min(std::max(value, -top - 1), top));
}

int round_shift(int64_t value, int shift) {
  if (shift == 0) return int(value);
  return int((value + (int64_t(1) << (shift - 1))) >> shift);
}

static int negate12(int v) { return v == -2048 ? 2047 : -v; }

IQ quarter_turn(IQ v, int k) {
  for (int i = 0; i < (k & 3); i++) v = IQ{v.im, negate12(v.re)};
  return v;
}

static IQ conjugate(IQ v) { return IQ{v.re, negate12(v.im)}; }

static Complex to_complex(IQ v) { return Complex(v.re / 512.0, v.im / 512.0); }

static Complex ref_value(uint8_t ref) { return Complex((ref & 1) ? -1.0 : 1.0, (ref & 2) ? -1.0 : 1.0); }

double known_angle(IQ v, uint8_t ref) { return std::arg(to_complex(v) * std::conj(ref_value(ref))); }

// frame synchronizer

FrameSync::FrameSync(int syms) : syms_(syms) { reset(); }

void FrameSync::reset() {
  for (int s = 0; s < 2; s++) {
    history_[s].assign(3 * syms_, Complex());
    raw_[s].assign(3 * syms_, IQ());
    for (CorrWord& c : corr_[s]) c = CorrWord();
    track_[s] = Tracker();
  }
  words_ = 0;
  word_count_ = 0;
  locked_ = false;
  output_on_ = false;
  swap_ = false;
  conj_out_[0] = conj_out_[1] = false;
  delay_out_[0] = delay_out_[1] = 0;
  frame_.syms = 0;
}

void FrameSync::correlate(int stream, int word_count, CorrWord& result) {
  const std::vector<Complex>& r = history_[stream];
  double power = 0;
  for (int i = syms_; i < 3 * syms_; i++) power += std::norm(r[i]);
  power /= 2 * syms_;
  const double threshold = config_.fs_thresh / 256.0 * power;

  result.valid = true;
  result.count = word_count;
  result.metric.assign(4 * syms_, 0.0);
  Hit& best = result.best;
  best = Hit();
  for (int lane = 0; lane < syms_; lane++) {
    const int q = syms_ + lane;
    Complex plain[2], conj[2];
    for (int m = 1; m <= 32; m++) {
      Complex d = r[q + m] * std::conj(r[q + m - 1]);
      for (int t = 0; t < 2; t++) {
        plain[t] += d * std::conj(train_diff_[t][m]);
        conj[t] += d * train_diff_[t][m];
      }
    }
    for (int hyp = 0; hyp < 4; hyp++) {
      Complex c = (hyp & 1) ? conj[hyp >> 1] : plain[hyp >> 1];
      double metric = std::abs(c) / 32.0;
      if (metric <= threshold) continue;
      result.metric[4 * lane + hyp] = metric;
      // ties go to the lower hypothesis, then the lower lane
      bool better = !best.found || metric > best.metric ||
                    (metric == best.metric && (hyp < best.hyp || (hyp == best.hyp && lane < best.lane)));
      if (better) best = Hit{true, lane, hyp, metric, word_count};
    }
  }
}

// strongest hit of the same hypothesis within two symbols of the lane, across
// either word edge, that beats the lane itself
FrameSync::Hit FrameSync::edge_peak(const CorrWord words[3], int lane, int hyp) const {
  const double own = words[1].metric[4 * lane + hyp];
  Hit stronger;
  for (int step = -2; step <= 2; step++) {
    const int position = lane + step;
    const int side = position < 0 ? 0 : position >= syms_ ? 2 : 1;
    if (side == 1 || !words[side].valid) continue;
    const int other = (position + syms_) % syms_;
    const double metric = words[side].metric[4 * other + hyp];
    if (metric > own && metric > stronger.metric) stronger = Hit{true, other, hyp, metric, words[side].count};
  }
  return stronger;
}

void FrameSync::track(Tracker& t, const CorrWord words[3]) {
  const CorrWord& judged = words[1];
  auto take = [&](const Hit& hit) {
    t = Tracker();
    if (!hit.found) return;
    t.have = true;
    t.fresh = hit.word != judged.count && words[2].valid && hit.word == words[2].count;
    t.word = hit.word;
    t.lane = hit.lane;
    t.hyp = hit.hyp;
    t.metric = hit.metric;
    t.hits = 1;
  };

  if (!t.have) {
    take(judged.best);
    return;
  }
  if (judged.count != t.word) {
    if (!t.locked && t.hits == 1 && judged.best.found && judged.best.metric > t.metric) take(judged.best);
    return;
  }

  // a candidate taken from the word after is judged there once before it counts
  if (t.fresh) {
    t.fresh = false;
    return;
  }

  const Hit across = edge_peak(words, t.lane, t.hyp);
  const bool strongest = judged.best.found && judged.best.lane == t.lane && judged.best.hyp == t.hyp;
  const bool peak = strongest && !across.found;
  if (t.locked) {
    if (peak) {
      t.misses = 0;
    } else if (++t.misses >= config_.fs_miss) {
      t = Tracker();
    }
    return;
  }
  if (peak) {
    t.hits++;
    if (t.hits >= config_.fs_hits) t.locked = true;
    return;
  }
  const bool from_edge = across.found && (!judged.best.found || across.metric > judged.best.metric);
  take(from_edge ? across : judged.best);
}

void FrameSync::take_lock() {
  const int sf = config_.sf_words;
  const Tracker& a = track_[0];
  const Tracker& b = track_[1];
  int aligned[2];
  for (int s = 0; s < 2; s++) aligned[s] = (track_[s].word + (track_[s].lane != 0)) % sf;

  int extra[2] = {0, 0};
  if (aligned[0] == aligned[1]) {
    start_word_ = aligned[0];
  } else if ((aligned[0] + 1) % sf == aligned[1]) {
    extra[0] = 1;
    start_word_ = aligned[1];
  } else if ((aligned[1] + 1) % sf == aligned[0]) {
    extra[1] = 1;
    start_word_ = aligned[0];
  } else {
    track_[0] = Tracker();
    track_[1] = Tracker();
    return;
  }
  if ((a.hyp >> 1) == (b.hyp >> 1)) {
    track_[0] = Tracker();
    track_[1] = Tracker();
    return;
  }

  swap_ = (a.hyp >> 1) == 1;
  for (int out = 0; out < 2; out++) {
    const int stream = swap_ ? 1 - out : out;
    conj_out_[out] = track_[stream].hyp & 1;
    delay_out_[out] = extra[stream] * syms_ + (syms_ - track_[stream].lane) % syms_;
  }
  locked_ = true;
  output_on_ = false;
}

void FrameSync::make_output(BackWord& out) {
  const int sf = config_.sf_words;
  const int position = ((word_count_ - start_word_) % sf + sf) % sf;
  if (!output_on_ && position == 0) output_on_ = true;
  if (!output_on_) return;

  out.resize(syms_);
  out.valid = true;
  out.sof = position == 0;
  for (int pol = 0; pol < 2; pol++) {
    const int stream = swap_ ? 1 - pol : pol;
    std::vector<IQ>& dest = pol ? out.y : out.x;
    for (int i = 0; i < syms_; i++) {
      IQ v = raw_[stream][2 * syms_ + i - delay_out_[pol]];
      dest[i] = conj_out_[pol] ? conjugate(v) : v;
    }
  }
  for (int i = 0; i < syms_; i++) {
    if (position < config_.train_words) {
      const int n = position * syms_ + i;
      out.tag[i] = TAG_TRAIN;
      out.ref_x[i] = known_[0].train[n];
      out.ref_y[i] = known_[1].train[n];
      continue;
    }
    const int p = (position - config_.train_words) * syms_ + i;
    if (p % config_.pilot_k == 0) {
      const size_t j = p / config_.pilot_k;
      out.tag[i] = TAG_PILOT;
      out.ref_x[i] = j < known_[0].pilot.size() ? known_[0].pilot[j] : 0;
      out.ref_y[i] = j < known_[1].pilot.size() ? known_[1].pilot[j] : 0;
    }
  }
}

bool FrameSync::step(const std::vector<IQ>& eq_x, const std::vector<IQ>& eq_y, BackWord& out) {
  out.valid = false;
  if (frame_.syms != syms_ || frame_.sf_words != config_.sf_words || frame_.train_words != config_.train_words ||
      frame_.pilot_k != config_.pilot_k) {
    frame_.syms = syms_;
    frame_.sf_words = config_.sf_words;
    frame_.train_words = config_.train_words;
    frame_.pilot_k = config_.pilot_k;
    for (int pol = 0; pol < 2; pol++) {
      known_[pol] = known_symbols(frame_, pol);
      for (int m = 1; m <= 32; m++) {
        int n = std::min(m, int(known_[pol].train.size()) - 1);
        train_diff_[pol][m] = qpsk_from_ref(known_[pol].train[n]) * std::conj(qpsk_from_ref(known_[pol].train[n - 1])) * 2.0;
      }
    }
  }

  // shift in the new word
  const std::vector<IQ>* in[2] = {&eq_x, &eq_y};
  for (int s = 0; s < 2; s++) {
    std::copy(history_[s].begin() + syms_, history_[s].end(), history_[s].begin());
    std::copy(raw_[s].begin() + syms_, raw_[s].end(), raw_[s].begin());
    for (int i = 0; i < syms_; i++) {
      raw_[s][2 * syms_ + i] = (*in[s])[i];
      history_[s][2 * syms_ + i] = to_complex((*in[s])[i]);
    }
  }
  const int sf = std::max(1, config_.sf_words);
  const int previous_count = (word_count_ + sf - 1) % sf;

  // correlate the previous word, then judge the one before it
  if (words_ >= 1) {
    for (int s = 0; s < 2; s++) {
      CorrWord* c = corr_[s];
      c[0] = std::move(c[1]);
      c[1] = std::move(c[2]);
      correlate(s, previous_count, c[2]);
      if (!c[1].valid) continue;
      const bool was_locked = track_[s].locked;
      track(track_[s], c);
      if (was_locked && !track_[s].locked) locked_ = false;
    }
    if (!locked_ && track_[0].locked && track_[1].locked) take_lock();
    if (!track_[0].locked || !track_[1].locked) locked_ = false;
  }
  words_++;

  if (locked_) make_output(out);
  word_count_ = (word_count_ + 1) % sf;
  return out.valid;
}

// frequency recovery

void Nco::step(int32_t freq, std::vector<uint32_t>& phase) {
  phase.resize(syms_);
  for (int i = 0; i < syms_; i++) phase[i] = acc_ + uint32_t(i) * uint32_t(freq);
  acc_ += uint32_t(syms_) * uint32_t(freq);
}

FreqRecovery::FreqRecovery(int syms) : syms_(syms), nco_(syms) { reset(); }

void FreqRecovery::reset() {
  nco_.reset();
  freq_ = 0;
  f_int_ = 0;
  stage_ = 0;
  sf_seen_ = 0;
  collecting_ = false;
  est_sum_ = 0;
  for (int p = 0; p < 2; p++) {
    train_z_[p].clear();
    have_pilot_[p] = false;
  }
  average_ = 0;
  pair_words_ = 0;
  lock_ = false;
}

void FreqRecovery::step(const BackWord& in, bool conj_x, bool conj_y, BackWord& out) {
  out = in;
  if (!in.valid) return;
  std::vector<uint32_t> phase;
  nco_.step(freq_, phase);
  const bool opposite = conj_x != conj_y;

  std::vector<Complex> z[2];
  for (int pol = 0; pol < 2; pol++) {
    const bool negate = opposite && (pol ? conj_y : conj_x);
    const std::vector<IQ>& src = pol ? in.y : in.x;
    std::vector<IQ>& dst = pol ? out.y : out.x;
    std::vector<uint16_t>& nco = pol ? out.nco_y : out.nco_x;
    z[pol].assign(syms_, Complex());
    for (int i = 0; i < syms_; i++) {
      uint16_t ph = uint16_t(phase[i] >> 16);
      if (negate) ph = uint16_t(-ph);
      nco[i] = ph;
      Complex v = to_complex(src[i]) * std::polar(1.0, -kTwoPi * ph / 65536.0);
      dst[i] = IQ{saturate(std::lround(v.real() * 512), 12), saturate(std::lround(v.imag() * 512), 12)};
      if (in.tag[i] != TAG_PAYLOAD) {
        z[pol][i] = to_complex(dst[i]) * std::conj(ref_value(pol ? in.ref_y[i] : in.ref_x[i]));
        if (negate) z[pol][i] = std::conj(z[pol][i]);
      }
    }
  }

  // training estimates at lag 1, then at the long lag
  if (stage_ < 2) {
    bool training = false;
    for (int i = 0; i < syms_; i++) training |= in.tag[i] == TAG_TRAIN;
    if (in.sof) {
      sf_seen_++;
      collecting_ = true;
      for (int pol = 0; pol < 2; pol++) train_z_[pol].clear();
    }
    if (collecting_ && !training) {
      collecting_ = false;
      if (sf_seen_ >= config_.coarse_avg && std::abs(est_sum_) > 0) {
        const int lag = stage_ == 0 ? 1 : config_.long_lag;
        const double theta = std::arg(est_sum_) / kTwoPi / lag;
        freq_ += int32_t(std::lround(theta * 4294967296.0));
        f_int_ = freq_;
        stage_++;
        sf_seen_ = 0;
        est_sum_ = 0;
      }
    }
    if (!collecting_) return;
    const int lag = stage_ == 0 ? 1 : config_.long_lag;
    for (int pol = 0; pol < 2; pol++)
      for (int i = 0; i < syms_; i++) {
        if (in.tag[i] != TAG_TRAIN) continue;
        train_z_[pol].push_back(z[pol][i]);
        const size_t n = train_z_[pol].size();
        if (int(n) > lag) est_sum_ += train_z_[pol][n - 1] * std::conj(train_z_[pol][n - 1 - lag]);
      }
    return;
  }

  // pilot loop
  double err = 0;
  Complex pairs;
  bool any = false;
  for (int pol = 0; pol < 2; pol++)
    for (int i = 0; i < syms_; i++) {
      if (in.tag[i] == TAG_TRAIN) {
        have_pilot_[pol] = false;
        continue;
      }
      if (in.tag[i] != TAG_PILOT) continue;
      if (have_pilot_[pol]) {
        Complex pair = z[pol][i] * std::conj(last_pilot_[pol]) / 2.0;
        pairs += pair;
        err += pair.imag() * 32768.0;
        any = true;
      }
      last_pilot_[pol] = z[pol][i];
      have_pilot_[pol] = true;
    }
  if (!any) return;
  f_int_ += err * 256.0 / std::ldexp(1.0, config_.fine_ki);
  freq_ = int32_t(std::lround(f_int_ + err * 256.0 / std::ldexp(1.0, config_.fine_kp)));
  average_ += (pairs - average_) / 16.0;
  pair_words_++;
  if (pair_words_ >= 64 && std::abs(average_.imag()) * 8 <= average_.real()) lock_ = true;
  if (std::abs(average_.imag()) * 2 > average_.real()) lock_ = false;
}

// carrier phase recovery

static const int kSliceLevels[3][4] = {{45}, {20, 61}, {10, 30, 49, 69}};
static const int kSliceBounds[3][3] = {{0}, {40}, {20, 39, 59}};
static const int kDecisionLevels[3][4] = {{362}, {162, 486}, {79, 237, 395, 553}};
static const int kDecisionBounds[3][3] = {{0}, {324}, {158, 316, 474}};
static const int kLevelCount[3] = {1, 2, 4};

CarrierPhase::CarrierPhase(int syms) : syms_(syms) { reset(); }

void CarrierPhase::reset() {
  have_held_ = false;
  primed_ = false;
  for (int p = 0; p < 2; p++) {
    stream_[p].assign(3 * syms_, IQ());
    last_n_[p] = 0;
    carry_[p] = 0;
    anchor_[p] = 0;
    pilot_w_[p].clear();
  }
  known_stream_.assign(3 * syms_, 0);
}

int CarrierPhase::slice_distance(int part, int level_set) const {
  const int magnitude = std::abs(part);
  int level = kSliceLevels[level_set][kLevelCount[level_set] - 1];
  for (int k = 0; k < kLevelCount[level_set] - 1; k++)
    if (magnitude <= kSliceBounds[level_set][k]) {
      level = kSliceLevels[level_set][k];
      break;
    }
  return std::min(31, std::abs(magnitude - level));
}

IQ CarrierPhase::decision(IQ v, bool known) const {
  const int set = known ? FMT_QPSK : config_.format;
  auto slice = [&](int part) {
    const int magnitude = std::abs(part);
    int level = kDecisionLevels[set][kLevelCount[set] - 1];
    for (int k = 0; k < kLevelCount[set] - 1; k++)
      if (magnitude < kDecisionBounds[set][k]) {
        level = kDecisionLevels[set][k];
        break;
      }
    return part < 0 ? -level : level;
  };
  return IQ{slice(v.re), slice(v.im)};
}

void CarrierPhase::search(const BackWord& word, std::vector<CprSymbol> symbols[2]) {
  const int count = config_.angles;
  const int left = config_.bps_win / 2;
  const int right = config_.bps_win - left - 1;
  const bool even = (count & 1) == 0;
  const int pairs = (count - 1) / 2;

  // angle of every used slot in units of pi / (4B)
  std::vector<int> slot_n;
  slot_n.push_back(-count);
  for (int p = pairs; p >= 1; p--) slot_n.push_back(-(even ? 2 * p : 2 * p - 1));
  if (even) slot_n.push_back(0);
  for (int p = 1; p <= pairs; p++) slot_n.push_back(even ? 2 * p : 2 * p - 1);
  const int slots = int(slot_n.size());
  std::vector<int> cos_q(slots), sin_q(slots), cos_d(slots), sin_d(slots);
  for (int k = 0; k < slots; k++) {
    const double phi = slot_n[k] * M_PI / (4.0 * count);
    cos_q[k] = int(std::lround(128 * std::cos(std::abs(phi))));
    sin_q[k] = int(std::lround(128 * std::sin(std::abs(phi))));
    cos_d[k] = int(std::lround(1024 * std::cos(phi)));
    sin_d[k] = int(std::lround(1024 * std::sin(phi)));
  }

  for (int pol = 0; pol < 2; pol++) {
    const std::vector<IQ>& s = stream_[pol];
    const int total = 3 * syms_;
    std::vector<int> score(total * slots);
    for (int i = 0; i < total; i++) {
      const int a = (s[i].re + 4) >> 3;
      const int b = (s[i].im + 4) >> 3;
      const int set = known_stream_[i] ? FMT_QPSK : config_.format;
      for (int k = 0; k < slots; k++) {
        int64_t re, im;
        if (slot_n[k] == -count) {
          re = int64_t(a - b) * 91;
          im = int64_t(a + b) * 91;
        } else if (slot_n[k] == 0) {
          re = int64_t(a) << 7;
          im = int64_t(b) << 7;
        } else if (slot_n[k] > 0) {
          re = int64_t(a) * cos_q[k] + int64_t(b) * sin_q[k];
          im = int64_t(b) * cos_q[k] - int64_t(a) * sin_q[k];
        } else {
          re = int64_t(a) * cos_q[k] - int64_t(b) * sin_q[k];
          im = int64_t(b) * cos_q[k] + int64_t(a) * sin_q[k];
        }
        const int dr = slice_distance(round_shift(re, 7), set);
        const int di = slice_distance(round_shift(im, 7), set);
        score[i * slots + k] = dr * dr + di * di;
      }
    }

    symbols[pol].assign(syms_, CprSymbol());
    int previous_n = last_n_[pol];
    int quadrant = carry_[pol];
    for (int lane = 0; lane < syms_; lane++) {
      const int center = syms_ + lane;
      int best = 0;
      int best_sum = 1 << 30;
      for (int k = 0; k < slots; k++) {
        int sum = 0;
        for (int j = center - left; j <= center + right; j++) sum += score[j * slots + k];
        if (sum < best_sum) {
          best_sum = sum;
          best = k;
        }
      }
      const int n = slot_n[best];
      const int step = n - previous_n;
      if (primed_) quadrant = (quadrant + (step >= count ? -1 : step < -count ? 1 : 0) + 4) & 3;
      previous_n = n;

      const IQ r = s[center];
      const int64_t re = int64_t(r.re) * cos_d[best] + int64_t(r.im) * sin_d[best];
      const int64_t im = int64_t(r.im) * cos_d[best] - int64_t(r.re) * sin_d[best];
      CprSymbol& out = symbols[pol][lane];
      out.n = n;
      out.quadrant = primed_ ? quadrant : 0;
      out.pre_turn = IQ{saturate(round_shift(re, 10), 12), saturate(round_shift(im, 10), 12)};
      out.pre_anchor = quarter_turn(out.pre_turn, out.quadrant);
    }
    last_n_[pol] = previous_n;
    carry_[pol] = primed_ ? quadrant : 0;
  }
  primed_ = true;
  (void)word;
}

bool CarrierPhase::step(const BackWord& in, BackWord& out, std::vector<CprSymbol> symbols[2]) {
  out.valid = false;
  if (!in.valid) return false;
  for (int pol = 0; pol < 2; pol++) {
    std::vector<IQ>& s = stream_[pol];
    std::copy(s.begin() + syms_, s.end(), s.begin());
    for (int i = 0; i < syms_; i++) s[2 * syms_ + i] = pol ? in.y[i] : in.x[i];
  }
  std::copy(known_stream_.begin() + syms_, known_stream_.end(), known_stream_.begin());
  for (int i = 0; i < syms_; i++) known_stream_[2 * syms_ + i] = in.tag[i] != TAG_PAYLOAD;

  if (!have_held_) {
    held_ = in;
    have_held_ = true;
    return false;
  }
  search(held_, symbols);
  out = held_;
  held_ = in;

  // anchor on the pilots and on lanes 0 and 16 of training words
  for (int pol = 0; pol < 2; pol++) {
    std::vector<IQ>& dst = pol ? out.y : out.x;
    for (int i = 0; i < syms_; i++) {
      const bool known = out.tag[i] == TAG_PILOT || (out.tag[i] == TAG_TRAIN && i % 16 == 0);
      if (known) {
        Complex w = to_complex(quarter_turn(symbols[pol][i].pre_anchor, anchor_[pol])) *
                    std::conj(ref_value(pol ? out.ref_y[i] : out.ref_x[i]));
        pilot_w_[pol].push_back(w);
        if (int(pilot_w_[pol].size()) > config_.slip_m) pilot_w_[pol].pop_front();
        if (int(pilot_w_[pol].size()) >= config_.slip_m) {
          Complex sum;
          for (const Complex& v : pilot_w_[pol]) sum += v;
          int k = 0;
          if (sum.real() >= std::abs(sum.imag()))
            k = 0;
          else if (sum.imag() > 0 && sum.imag() >= std::abs(sum.real()))
            k = 1;
          else if (sum.imag() < 0 && -sum.imag() >= std::abs(sum.real()))
            k = 3;
          else
            k = 2;
          if (k) {
            anchor_[pol] = (anchor_[pol] + k) & 3;
            pilot_w_[pol].clear();
          }
        }
      }
      dst[i] = quarter_turn(symbols[pol][i].pre_anchor, anchor_[pol]);
    }
  }
  return true;
}

// demapper

static const int kGainScale[3] = {32768, 6554, 1560};
static const int kLevelScale[3] = {1448, 3238, 6636};
static const int kSlopeOffset[3][3][8][2] = {
    {{{1, 0}, {1, 0}}},
    {{{2, 1}, {1, 0}, {1, 0}, {2, -1}}, {{-1, -1}, {-1, -1}, {1, -1}, {1, -1}}},
    {{{4, 6}, {3, 3}, {2, 1}, {1, 0}, {1, 0}, {2, -1}, {3, -3}, {4, -6}},
     {{-2, -5}, {-1, -2}, {-1, -2}, {-2, -3}, {2, -3}, {1, -2}, {1, -2}, {2, -5}},
     {{-1, -3}, {-1, -3}, {1, 1}, {1, 1}, {-1, 1}, {-1, 1}, {1, -3}, {1, -3}}},
};

Demapper::Demapper(int syms) : syms_(syms) { reset(); }

void Demapper::reset() {
  running_ = false;
  first_ = false;
  held_.clear();
  accumulator_ = 4194304;
  seen_ = 256;
  restart_ = false;
  enable_was_ = false;
  clock_ = 0;
  pair_sum_ = pair_count_ = 0;
}

int Demapper::gain(int format, uint32_t noise) {
  if (noise == 0) return 65535;
  int p = 31;
  while (!((noise >> p) & 1)) p--;
  const int m = int(((uint64_t(noise) << 5) >> p) & 31);
  const int64_t reciprocal = std::lround(2097152.0 / (65 + 2 * m));
  const int64_t g = round_shift(int64_t(kGainScale[format]) * reciprocal, 7 + p);
  return int(std::min<int64_t>(65535, g));
}

int Demapper::level_scale(int format, uint32_t noise) {
  return kLevelScale[format] + round_shift(int64_t(kLevelScale[format]) * noise, 16);
}

void Demapper::llrs(IQ v, int format, int scale, int gain_value, int* out) const {
  const int levels = 2 << format;
  const int bits = format + 1;
  const int parts[2] = {v.re, v.im};
  for (int d = 0; d < 2; d++) {
    const int t = round_shift(int64_t(parts[d]) * scale, 11);
    const int region = std::min(levels - 1, std::max(0, (t + 256 * levels) >> 9));
    const int64_t u = int64_t(t) * gain_value;
    for (int j = 0; j < bits; j++) {
      const int* so = kSlopeOffset[format][j][region];
      const int64_t value = so[0] * u + int64_t(so[1]) * 512 * gain_value;
      int llr = saturate(round_shift(value, 12), 8);

      // a zero llr is an erasure to the decoder, so a payload llr takes the sign of the metric, or of the
      // slope where the metric is exactly zero
      if (llr == 0) llr = value > 0 || (value == 0 && so[0] > 0) ? 1 : -1;
      out[d * bits + j] = llr;
    }
  }
}

void Demapper::step(const BackWord& in, bool enable, uint32_t noise, std::vector<LlrWord>& words) {
  if (!enable) {
    running_ = false;
    held_.clear();
  }
  if (!in.valid) return;
  const int per_word = 12 * syms_;
  if (in.sof) {
    if (running_ && !held_.empty()) {
      LlrWord w;
      w.sof = first_;
      w.llr = held_;
      w.llr.resize(per_word, 0);
      words.push_back(w);
    }
    held_.clear();
    running_ = enable;
    first_ = true;
    return;
  }
  if (!running_) return;

  const int format = config_.format;
  const int g = gain(format, noise);
  const int scale = level_scale(format, noise);
  int buffer[6];
  for (int i = 0; i < syms_; i++) {
    if (in.tag[i] != TAG_PAYLOAD) continue;
    for (int pol = 0; pol < 2; pol++) {
      llrs(pol ? in.y[i] : in.x[i], format, scale, g, buffer);
      held_.insert(held_.end(), buffer, buffer + 2 * (format + 1));
    }
  }
  while (int(held_.size()) >= per_word) {
    LlrWord w;
    w.sof = first_;
    first_ = false;
    w.llr.assign(held_.begin(), held_.begin() + per_word);
    held_.erase(held_.begin(), held_.begin() + per_word);
    words.push_back(w);
  }
}

void Demapper::pilot_errors(const BackWord& in, int syms, int64_t& sum, int64_t& count) {
  sum = count = 0;
  if (!in.valid) return;
  for (int group = 0; group < syms; group += 16)
    for (int pol = 0; pol < 2; pol++)
      for (int i = group; i < group + 16; i++) {
        if (in.tag[i] != TAG_PILOT) continue;
        const IQ v = pol ? in.y[i] : in.x[i];
        const uint8_t ref = pol ? in.ref_y[i] : in.ref_x[i];
        const int64_t er = v.re - ((ref & 1) ? -362 : 362);
        const int64_t ei = v.im - ((ref & 2) ? -362 : 362);
        sum += std::min<int64_t>(65535, round_shift(er * er + ei * ei, 2));
        count++;
        break;
      }
}

void Demapper::noise_update(const BackWord& in) {
  int64_t sum, count;
  pilot_errors(in, syms_, sum, count);
  if (!count) return;
  accumulator_ = std::max<int64_t>(0, accumulator_ + (((sum << 8) - count * accumulator_) >> 8));
}

void Demapper::noise_clock(const BackWord& in, bool enable) {
  if (enable && !enable_was_) restart_ = true;
  enable_was_ = enable;

  int64_t sum, count;
  pilot_errors(in, syms_, sum, count);
  pair_sum_ += sum;
  pair_count_ += count;
  if (!(clock_++ & 1)) return;

  sum = pair_sum_;
  count = pair_count_;
  pair_sum_ = pair_count_ = 0;
  if (!count) return;

  // pilots since the restart set the shift until 256 have been seen
  seen_ = int(std::min<int64_t>(256, (restart_ ? 0 : seen_) + count));
  int shift = 0;
  while ((1 << shift) < seen_) shift++;
  const int64_t base = restart_ ? 0 : accumulator_;
  accumulator_ = std::max<int64_t>(0, base + (((sum << 8) - count * base) >> shift));
  restart_ = false;
}

uint32_t Demapper::noise() const {
  const int64_t p = accumulator_ >> 8;

  // p (1 + p) (1 + p^2) (1 + p^4) for p / (1 - p), each product rounded by 16 bits
  const int64_t s = round_shift(p * (65536 + p), 16);
  const int64_t p2 = round_shift(p * p, 16);
  const int64_t q = round_shift(s * (65536 + p2), 16);
  const int64_t p4 = round_shift(p2 * p2, 16);
  return uint32_t(std::min<int64_t>(65535, round_shift(q * (65536 + p4), 16)));
}

void Demapper::pilot_bits(const BackWord& in, int& bits, int& errors) {
  bits = 0;
  errors = 0;
  if (!in.valid) return;
  for (size_t i = 0; i < in.tag.size(); i++) {
    if (in.tag[i] != TAG_PILOT) continue;
    bits += 4;
    errors += (in.x[i].re < 0) != bool(in.ref_x[i] & 1);
    errors += (in.x[i].im < 0) != bool(in.ref_x[i] & 2);
    errors += (in.y[i].re < 0) != bool(in.ref_y[i] & 1);
    errors += (in.y[i].im < 0) != bool(in.ref_y[i] & 2);
  }
}

}  // namespace kb

// chain of the back-end models behind an ideal front end, called from the
// end-to-end check in dv/py through ctypes
extern "C" int kb_back_chain(const int64_t* setup, const double* channel, double* stats, double* rx, double* tx) {
  using namespace kb;
  FrameConfig cfg;
  cfg.syms = int(setup[0]);
  cfg.format = int(setup[1]);
  cfg.sf_words = int(setup[2]);
  cfg.train_words = int(setup[3]);
  cfg.pilot_k = int(setup[4]);
  const int superframes = int(setup[5]);
  const int syms = cfg.syms;
  std::mt19937_64 rng(static_cast<uint64_t>(setup[8]));
  std::normal_distribution<double> gauss(0.0, 1.0);

  // transmitted symbols through phase noise, frequency offset and awgn
  std::vector<Superframe> frames;
  for (int k = 0; k < superframes; k++) frames.push_back(make_superframe(cfg, rng));
  const int delay = int(setup[9]);
  const int64_t total = int64_t(superframes) * cfg.sf_symbols();
  const double sigma = std::sqrt(0.5 / std::pow(10.0, channel[0] / 10));
  const double walk = std::sqrt(channel[2]);
  double phase = 0;
  std::vector<IQ> stream[2];
  for (int pol = 0; pol < 2; pol++) stream[pol].assign(total + delay + syms, IQ());
  for (int64_t n = 0; n < total + delay; n++) {
    phase += kTwoPi * channel[1] + walk * gauss(rng);
    for (int pol = 0; pol < 2; pol++) {
      Complex s = n < delay ? Complex() : frames[(n - delay) / cfg.sf_symbols()].sym[pol][(n - delay) % cfg.sf_symbols()];
      Complex r = s * std::polar(1.0, phase) + Complex(sigma * gauss(rng), sigma * gauss(rng));
      stream[pol][n] = IQ{saturate(std::lround(r.real() * 512), 12), saturate(std::lround(r.imag() * 512), 12)};
      if (n >= delay) {
        rx[4 * (n - delay) + 2 * pol] = stream[pol][n].re / 512.0;
        rx[4 * (n - delay) + 2 * pol + 1] = stream[pol][n].im / 512.0;
        tx[4 * (n - delay) + 2 * pol] = s.real();
        tx[4 * (n - delay) + 2 * pol + 1] = s.imag();
      }
    }
  }

  FrameSync fs(syms);
  FsConfig fs_config;
  fs_config.pilot_k = cfg.pilot_k;
  fs_config.sf_words = cfg.sf_words;
  fs_config.train_words = cfg.train_words;
  fs_config.fs_hits = 2;
  fs.configure(fs_config);
  FreqRecovery fr(syms);
  FrConfig fr_config;
  fr_config.fine_ki = 6;
  fr.configure(fr_config);
  CarrierPhase cpr(syms);
  CprConfig cpr_config;
  cpr_config.format = cfg.format;
  cpr_config.angles = int(setup[6]);
  cpr_config.bps_win = int(setup[7]);
  cpr.configure(cpr_config);
  Demapper dm(syms);
  dm.configure(DmConfig{cfg.format});

  std::vector<LlrWord> words;
  int settled = 0;
  int64_t lock_word = -1;
  std::vector<IQ> x(syms), y(syms);
  for (int64_t w = 0; w * syms < total + delay; w++) {
    for (int i = 0; i < syms; i++) {
      x[i] = stream[0][w * syms + i];
      y[i] = stream[1][w * syms + i];
    }
    BackWord fs_out, fr_out, cpr_out;
    std::vector<CprSymbol> symbols[2];
    if (!fs.step(x, y, fs_out)) continue;
    if (lock_word < 0) lock_word = w;
    fr.step(fs_out, fs.conj(0), fs.conj(1), fr_out);
    if (fr.stage() >= 2 && fr_out.sof) settled++;
    if (!cpr.step(fr_out, cpr_out, symbols)) continue;
    dm.noise_clock(cpr_out, settled >= 2);
    dm.step(cpr_out, settled >= 2, dm.noise(), words);
  }

  // decode each whole superframe against the transmitted one that fits best
  int64_t bits = 0, errors = 0, decoded = 0;
  const int per_sf = cfg.words_per_sf();
  for (size_t start = 0; start < words.size(); start++) {
    if (!words[start].sof || start + per_sf > words.size()) continue;
    int64_t best = -1;
    for (const Superframe& f : frames) {
      int64_t count = 0;
      for (size_t b = 0; b < f.bits.size(); b++) {
        const int llr = words[start + b / cfg.llr_per_word()].llr[b % cfg.llr_per_word()];
        count += (llr < 0) != bool(f.bits[b]);
      }
      if (best < 0 || count < best) best = count;
    }
    if (best * 5 > int64_t(frames[0].bits.size())) continue;
    bits += frames[0].bits.size();
    errors += best;
    decoded++;
  }
  stats[0] = double(bits);
  stats[1] = double(errors);
  stats[2] = double(decoded);
  stats[3] = double(lock_word);
  stats[4] = fr.freq() / 4294967296.0;
  stats[5] = dm.noise() / 65536.0;
  stats[6] = fs.swap() + 2 * fs.conj(0) + 4 * fs.conj(1);
  return 0;
}
