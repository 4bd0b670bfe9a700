#include "decoder.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>

namespace kb {

void Decoder::word(uint64_t cycle, bool sof, const int8_t* llr) {
  const int per_word = 12 * syms_;
  if (words == 0) first_word_cycle = cycle;
  last_word_cycle = cycle;
  words++;
  if (sof) {
    if (in_frame_) evaluate();
    sofs++;
    in_frame_ = true;
    sof_cycle_ = cycle;
    record_.clear();
    record_noise_.clear();
    record_words_ = 0;
  }
  if (!in_frame_) {
    headless_words++;
    return;
  }
  record_.insert(record_.end(), llr, llr + per_word);
  record_noise_.push_back(noise);
  record_words_++;
}

void Decoder::close() {
  if (in_frame_) {
    // keep a trailing frame only when it is complete
    const Superframe* sf = locked_ ? tx_.superframe(last_index_ + 1) : nullptr;
    if (sf && record_words_ == sf->cfg.words_per_sf()) evaluate();
  }
  in_frame_ = false;
}

void Decoder::clear_stats() {
  bits = errors = zero_llrs = 0;
  signed_llr_sum = 0;
  noise_bits.clear();
  framing_errors = pad_errors = unmatched = realigned = headless_words = 0;
  frames.clear();
  lane_bits.assign(syms_, 0);
  lane_errors.assign(syms_, 0);
}

int64_t Decoder::count_errors(const Superframe& sf, bool tally) {
  const FrameConfig& cfg = sf.cfg;
  const int64_t nbits = std::min<int64_t>(sf.bits.size(), record_.size());
  const int per_time = cfg.bits_per_time();
  std::vector<int> lane_of_time;
  if (tally) {
    std::vector<uint8_t> tags = superframe_tags(cfg);
    for (int i = 0; i < cfg.sf_symbols(); i++)
      if (tags[i] == TAG_PAYLOAD) lane_of_time.push_back(i % syms_);
    if (lane_bits.size() != size_t(syms_)) {
      lane_bits.assign(syms_, 0);
      lane_errors.assign(syms_, 0);
    }
  }
  int64_t errs = 0;
  double abs_sum = 0;
  for (int64_t i = 0; i < nbits; i++) {
    int v = record_[i];
    bool bad = v == 0 || ((v < 0) != (sf.bits[i] != 0));
    errs += bad;
    if (tally) {
      abs_sum += std::abs(v);
      signed_llr_sum += sf.bits[i] ? -v : v;
      noise_bits[record_noise_[i / (12 * syms_)]]++;
      zero_llrs += v == 0;
      int lane = lane_of_time[i / per_time];
      lane_bits[lane]++;
      lane_errors[lane] += bad;
    }
  }
  errs += int64_t(sf.bits.size()) - nbits;
  if (tally) {
    bits += sf.bits.size();
    errors += errs;
    frames.push_back({last_index_, sof_cycle_, int64_t(sf.bits.size()), errs, nbits ? abs_sum / nbits : 0});
  }
  return errs;
}

double Decoder::expected_llr_mean(double true_noise) const {
  // the llr is 8 t / n for a part t in level units with noise variance
  // true_noise, rounded and saturated to 8 bits
  double total = 0;
  int64_t count = 0;
  for (const auto& [noise, n] : noise_bits) {
    const double scale = 8 / (std::max<uint32_t>(1, noise) / 65536.0);
    const double sigma = std::sqrt(true_noise);
    double sum = 0, weight = 0;
    for (int i = -4000; i <= 4000; i++) {
      const double z = i / 500.0;
      const double w = std::exp(-0.5 * z * z);
      sum += w * std::min(127.0, std::max(-128.0, std::round(scale * (1 + sigma * z))));
      weight += w;
    }
    total += n * sum / weight;
    count += n;
  }
  return count ? total / count : 0;
}

void Decoder::evaluate() {
  in_frame_ = false;
  const Superframe* match = nullptr;
  int64_t index = -1;

  if (locked_) {
    const Superframe* sf = tx_.superframe(last_index_ + 1);
    if (sf && count_errors(*sf, false) < int64_t(sf->bits.size()) / 4) {
      match = sf;
      index = last_index_ + 1;
    } else {
      realigned++;
    }
  }
  if (!match) {
    int64_t best = -1;
    for (int64_t i = tx_.first_stored(); i <= tx_.last_started(); i++) {
      const Superframe* sf = tx_.superframe(i);
      if (!sf) continue;
      int64_t e = count_errors(*sf, false);
      if (e < int64_t(sf->bits.size()) / 4 && (best < 0 || e < best)) {
        best = e;
        match = sf;
        index = i;
      }
    }
  }
  if (!match) {
    unmatched++;
    locked_ = false;
    if (observer) observer->frame(-1, sof_cycle_, record_);
    return;
  }

  const FrameConfig& cfg = match->cfg;
  if (record_words_ != cfg.words_per_sf()) framing_errors++;
  for (size_t i = cfg.data_bits(); i < record_.size(); i++)
    if (record_[i] != 0) {
      pad_errors++;
      break;
    }
  locked_ = true;
  last_index_ = index;
  count_errors(*match, true);
  if (observer) observer->frame(index, sof_cycle_, record_);
}

}  // namespace kb
