#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "decoder.h"

namespace kb {

// change of the quarter-turn offset between the decisions on the llr bus and the sent symbols
struct SlipChange {
  int pol;
  int64_t symbol;  // symbol time of the first turned decision
  int from;
  int to;
  uint64_t cycle;  // approximate clock of that decision on the llr bus
};

// stretch of decisions turned against the sent symbols
struct SlipSpan {
  int pol;
  int turn;
  int64_t start;
  int64_t end;  // first symbol time back at zero, or the last seen while open
  bool open;
  int64_t length() const { return end - start; }
};

// Follows the quarter-turn offset of each polarization from the hard decisions of the llr
// bus against the transmitted symbols. A superframe that the decoder cannot match is still
// taken, as the one after the last matched, because a turned superframe never matches.
class SlipTracker : public FrameObserver {
 public:
  SlipTracker(const Transmitter& tx, int syms);

  void frame(int64_t index, uint64_t sof_cycle, const std::vector<int8_t>& llr) override;
  void clear();
  // closes the spans still open at the end of a run
  void finish();

  // symbols that a correction can still reach: the slip buffer of the phase recovery chapter
  int64_t reach() const { return reach_; }
  int64_t uncorrected() const;
  int64_t longest() const;
  std::string summary() const;

  std::vector<SlipChange> changes;
  std::vector<SlipSpan> spans;
  int64_t symbols = 0;
  int64_t frames = 0;
  int64_t unmatched = 0;
  int64_t gaps = 0;

  static const int kWindow = 16;
  static const int kAgree = 12;

 private:
  struct Track {
    std::deque<int> turns;
    std::deque<int64_t> times;
    int count[5] = {0, 0, 0, 0, 0};
    int offset = 0;
    int64_t span_start = 0;
    int64_t last_time = 0;
  };
  void push(int pol, int64_t time, int turn, uint64_t cycle);

  const Transmitter& tx_;
  int syms_;
  int64_t reach_;
  int64_t last_index_ = -1;
  Track track_[2];
};

}  // namespace kb
