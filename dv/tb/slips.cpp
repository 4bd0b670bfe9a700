#include "slips.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

namespace kb {

SlipTracker::SlipTracker(const Transmitter& tx, int syms)
    : tx_(tx), syms_(syms), reach_(int64_t(2048 / syms + 8) * syms) {}

void SlipTracker::clear() {
  changes.clear();
  spans.clear();
  symbols = frames = unmatched = gaps = 0;
  last_index_ = -1;
  for (Track& t : track_) t = Track();
}

// quarter turns k with decision = sent * j^k, 4 when none fits
static int turn_of(cplx decision, cplx sent) {
  cplx turned = sent;
  for (int k = 0; k < 4; k++) {
    if (std::abs(decision - turned) < 1e-6) return k;
    turned = cplx(-turned.imag(), turned.real());
  }
  return 4;
}

void SlipTracker::frame(int64_t index, uint64_t sof_cycle, const std::vector<int8_t>& llr) {
  if (index < 0) {
    if (last_index_ < 0) return;
    index = last_index_ + 1;
    unmatched++;
  }
  if (last_index_ >= 0 && index != last_index_ + 1) gaps++;
  const Superframe* sf = tx_.superframe(index);
  if (!sf) return;
  last_index_ = index;
  frames++;

  const FrameConfig& cfg = sf->cfg;
  const std::vector<uint8_t> tags = superframe_tags(cfg);
  const int bps = cfg.bits_per_symbol();
  const int per_word = 12 * syms_;
  int64_t bit = 0;
  uint8_t bits[6];
  for (int pos = 0; pos < cfg.sf_symbols(); pos++) {
    if (tags[pos] != TAG_PAYLOAD) continue;
    if (bit + 2 * bps > int64_t(llr.size()) || bit + 2 * bps > cfg.data_bits()) break;
    const int64_t time = index * cfg.sf_symbols() + pos;
    const uint64_t cycle = sof_cycle + uint64_t(bit / per_word);
    for (int p = 0; p < 2; p++) {
      bool zero = false;
      for (int b = 0; b < bps; b++) {
        const int8_t v = llr[bit + b];
        zero = zero || v == 0;
        bits[b] = v < 0;
      }
      push(p, time, zero ? 4 : turn_of(map_symbol(cfg.format, bits), sf->sym[p][pos]), cycle);
      bit += bps;
    }
    symbols++;
  }
}

void SlipTracker::push(int pol, int64_t time, int turn, uint64_t cycle) {
  Track& t = track_[pol];
  t.turns.push_back(turn);
  t.times.push_back(time);
  t.count[turn]++;
  t.last_time = time;
  if (int(t.turns.size()) > kWindow) {
    t.count[t.turns.front()]--;
    t.turns.pop_front();
    t.times.pop_front();
  }
  for (int k = 0; k < 4; k++) {
    if (k == t.offset || t.count[k] < kAgree) continue;
    // the change is placed at the oldest decision of the window that shows it
    size_t first = 0;
    while (t.turns[first] != k) first++;
    const int64_t at = t.times[first];
    changes.push_back({pol, at, t.offset, k, cycle});
    if (t.offset != 0) spans.push_back({pol, t.offset, t.span_start, at, false});
    if (k != 0) t.span_start = at;
    t.offset = k;
    break;
  }
}

void SlipTracker::finish() {
  for (int p = 0; p < 2; p++) {
    Track& t = track_[p];
    if (t.offset != 0) spans.push_back({p, t.offset, t.span_start, t.last_time + 1, true});
  }
}

int64_t SlipTracker::uncorrected() const {
  int64_t n = 0;
  for (const SlipSpan& s : spans) n += s.open || s.length() > reach_;
  return n;
}

int64_t SlipTracker::longest() const {
  int64_t n = 0;
  for (const SlipSpan& s : spans) n = std::max(n, s.length());
  return n;
}

std::string SlipTracker::summary() const {
  char text[200];
  std::snprintf(text, sizeof text,
                "%lld symbols in %lld superframes (%lld unmatched, %lld gaps), %zu offset changes, %zu turned spans, "
                "longest %lld symbols, %lld uncorrected (reach %lld)",
                (long long)symbols, (long long)frames, (long long)unmatched, (long long)gaps, changes.size(),
                spans.size(), (long long)longest(), (long long)uncorrected(), (long long)reach_);
  return text;
}

}  // namespace kb
