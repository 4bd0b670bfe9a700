#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "rx_loop.h"

using namespace kb;

namespace {

struct Options {
  std::string cases = "dv/tests/cases";
  std::vector<std::string> names;
  std::vector<uint64_t> seeds = {1};
  int trials = 0;
  int64_t clocks = 0;
  int frames = 0;
  int64_t trace = 0;
  double fo_scale = 1;
  double esn0_db = 0;
  bool esn0_set = false;
  std::map<std::string, int64_t> fields;
  bool verbose = false;
  bool quiet = false;
  bool exact = false;
  bool still = false;
  double sop_rate = -1;
  double linewidth = -1;
  double adc_rms = 0;
  double cd_psnm = 0;
  bool cd_set = false;
  // each seed runs once per level and value, as the harness runs adc_levels and a sweep of cd_psnm
  std::vector<double> adc_levels;
  std::vector<double> cd_values;
  bool invert = false;
  int dd_delay = 0;
  int skip = 0;
  int syms = 32;
  std::vector<double> sweep;
  bool stages = false;
  int sign_stop = 0;
  int64_t restart_at = 0;
  double dgd = -1;
  double sco = -1e9;
  bool fixed_sop = false;
  Variants variants;
};

struct Run {
  std::string name;
  uint64_t seed;
  int syms;
  double fo_hz;
  LoopResult result;
  bool tracked;
  bool passed;
  bool stages;
  double ber;
  double bound;
  // the negative sign is wrong behind an upright front end, and the programmed one behind an inverting front end
  // from 1,000 ps/nm on
  bool upright;
  bool sign_free;
  std::string point;
  // errors and bits of the superframes after the skipped ones
  int64_t counted_errors;
  int64_t counted_bits;
};

void usage() {
  std::printf(
      "loop_model [--cases DIR] [--seeds 1,2,..] [--trials N] [--clocks N] [--frames N] [--trace N]\n"
      "           [--fo-scale F] [--esn0 DB] [--field NAME=V] [--double] [--verbose] [--quiet]\n"
      "           [--dd-delay N] [--static] [--sop-rate R] [--linewidth L] [--skip N] [--sweep DB,DB,..] [--stages]\n"
      "           [--syms 32|128] [--sign-stop N] [--restart-at CLOCK] [--dgd T] [--sco PPM] [--fixed-sop]\n"
      "           [variant options] CASE...\n"
      "variants: --seed-bins B --seed-centred --kurtosis-gate G --gate-hold --acq-tr-kp K --acq-tr-ki K\n"
      "          --acq-tr-lock --acq-syn-kp K --acq-syn-ki K --acq-mu M --lock-run N --lock-error E\n"
      "          --fall-log2 F --window W --fallback --fallback-limit N --cma-gate G[,G16,G64]\n"
      "          --tr-norm lead|table|exact --agc-gear N --adc-rms R --cd PSNM --invert\n"
      "          --sign-hold 1|2 --sign-trials N --sign-skip N --sign-norm --sign-margin N --sign-band B\n"
      "          --sign-slope RAD --sign-slope-limit PSNM --sign-fixed SHIFT --sign-double\n");
}

std::vector<double> parse_values(const std::string& text) {
  std::vector<double> values;
  size_t start = 0;
  while (start < text.size()) {
    size_t end = text.find_first_of(", ", start);
    if (end == std::string::npos) end = text.size();
    if (end > start) values.push_back(std::atof(text.substr(start, end - start).c_str()));
    start = end + 1;
  }
  return values;
}

std::vector<uint64_t> parse_list(const std::string& text) {
  std::vector<uint64_t> values;
  size_t start = 0;
  while (start < text.size()) {
    size_t end = text.find_first_of(", ", start);
    if (end == std::string::npos) end = text.size();
    if (end > start) {
      const std::string item = text.substr(start, end - start);
      const size_t dash = item.find('-');
      if (dash != std::string::npos && dash > 0) {
        const uint64_t low = std::strtoull(item.substr(0, dash).c_str(), nullptr, 0);
        const uint64_t high = std::strtoull(item.substr(dash + 1).c_str(), nullptr, 0);
        for (uint64_t v = low; v <= high; v++) values.push_back(v);
      } else {
        values.push_back(std::strtoull(item.c_str(), nullptr, 0));
      }
    }
    start = end + 1;
  }
  return values;
}

Run run_one(const Options& opt, const std::string& name, uint64_t seed, int trial) {
  LoopSetup setup = load_loop_case(opt.cases + "/" + name + ".case", opt.syms, seed);
  setup.variants = opt.variants;
  setup.double_equalizer = opt.exact;
  if (opt.dd_delay) setup.dd_delay = opt.dd_delay;
  if (opt.still) {
    setup.channel.sop_rate = 0;
    setup.channel.linewidth = 0;
  }
  if (opt.sop_rate >= 0) setup.channel.sop_rate = opt.sop_rate;
  if (opt.adc_rms > 0) setup.channel.adc_rms = opt.adc_rms;
  if (opt.invert) setup.channel.invert = true;
  // the programmed value follows the channel, as the harness writes it
  if (opt.cd_set) setup.channel.cd_psnm = opt.cd_psnm;
  if (opt.linewidth >= 0) setup.channel.linewidth = opt.linewidth;
  if (opt.dgd >= 0) setup.channel.dgd_symbols = opt.dgd;
  if (opt.sco > -1e9) setup.channel.sco_ppm = opt.sco;
  if (opt.fixed_sop) setup.channel.random_sop = false;
  setup.sign_stop = opt.sign_stop;
  setup.restart_at = opt.restart_at;

  // the acquisition target draws its offset per trial as the harness does
  if (trial >= 0) {
    std::mt19937_64 rng(seed);
    std::uniform_real_distribution<double> u(-1, 1);
    setup.channel.fo_hz = trial == 0 ? 2.5e9 : trial == 1 ? -2.5e9 : 2.5e9 * u(rng);
  }
  if (setup.fo_draw_hz > 0 || setup.sco_draw_sign) {
    std::mt19937_64 rng(seed);
    std::uniform_real_distribution<double> u(-1, 1);
    if (setup.fo_draw_hz > 0) setup.channel.fo_hz = setup.fo_draw_hz * u(rng);
    if (setup.sco_draw_sign && (rng() & 1)) setup.channel.sco_ppm = -setup.channel.sco_ppm;
  }
  setup.channel.fo_hz *= opt.fo_scale;
  if (opt.esn0_set) setup.channel.esn0_db = opt.esn0_db;
  for (const auto& kv : opt.fields) setup.fields[kv.first] = kv.second;
  if (opt.frames) setup.frames = opt.frames;
  setup.frames += opt.skip;
  const int64_t sf_symbols = setup.frame.sf_symbols();
  const int64_t limit = opt.clocks ? opt.clocks : (setup.acq_symbols + int64_t(setup.frames + 3) * sf_symbols) / opt.syms;

  Receiver receiver(setup, seed);
  Run run;
  run.name = name;
  run.seed = seed;
  run.syms = setup.frame.syms;
  run.fo_hz = setup.channel.fo_hz;
  run.stages = opt.stages;
  run.upright = !setup.channel.invert;
  char point[80];
  std::snprintf(point, sizeof point, ", %.0f ps/nm, %g LSB rms, %+.0f ppm", setup.channel.cd_psnm, setup.channel.adc_rms,
                setup.channel.sco_ppm);
  if (opt.cd_set || opt.adc_rms > 0 || setup.sco_draw_sign) run.point = point;
  run.sign_free = setup.channel.invert && std::fabs(setup.channel.cd_psnm) < 1000;
  run.result = receiver.run(limit, opt.verbose, opt.trace);
  const LoopResult& r = run.result;
  run.tracked = r.track_clock >= 0 && r.track_clock * run.syms <= setup.acq_symbols;
  run.ber = r.bits ? double(r.errors) / r.bits : 1.0;
  run.bound = theory_ber(setup.frame.format, setup.channel.esn0_db - setup.penalty_db);
  run.passed = run.tracked && r.frames >= setup.frames && run.ber <= run.bound && r.final_state == SEQ_TRACK;
  run.counted_errors = 0;
  run.counted_bits = 0;
  for (size_t f = opt.skip; f < r.frame_results.size(); f++) {
    run.counted_errors += r.frame_results[f].errors;
    run.counted_bits += r.frame_results[f].bits;
  }
  return run;
}

// share of each output's power carried by each sent polarization at its best lag, plus the next symbol
std::string shares(const EqualizerStats& s) {
  char text[240];
  std::snprintf(text, sizeof text,
                "share x %.2f+%.2f/%.2f+%.2f y %.2f+%.2f/%.2f+%.2f, bands x %s y %s, other %.2f %.2f",
                s.share[0][0], s.share_next[0][0], s.share[0][1], s.share_next[0][1], s.share[1][0],
                s.share_next[1][0], s.share[1][1], s.share_next[1][1], s.band_map[0].c_str(), s.band_map[1].c_str(),
                s.other_share[0], s.other_share[1]);
  return text;
}

void print_run(const Run& run, bool quiet) {
  const LoopResult& r = run.result;
  // 95 % interval of the bit error ratio, normal approximation
  const double half = r.bits ? 1.96 * std::sqrt(std::max(run.ber, 1.0 / r.bits) / r.bits) : 0;
  std::printf("%s seed %llu fo %+.3f GHz%s: %s, tracking %s, %lld frames, ber %.2e +- %.1e (bound %.2e), restarts %d "
              "(timeouts %d, losses %d, centre faults %d), re-seeds %d, shifts %d, fallbacks %d, refused %d\n",
              run.name.c_str(), (unsigned long long)run.seed, run.fo_hz * 1e-9, run.point.c_str(),
              run.passed ? "PASS" : "FAIL",
              r.track_clock >= 0 ? (std::to_string(r.track_clock * run.syms) + " symbols").c_str() : "not reached",
              (long long)r.frames, run.ber, half, run.bound, r.restarts, r.timeouts, r.losses, r.faults, r.reseeds,
              r.shifts, r.fallbacks, r.refusals);
  std::string steps;
  for (const StepEnd& s : r.steps)
    steps += std::string(" ") + seq_name(s.state) + " " + std::to_string(s.clock) +
             (s.next < s.state ? " restart," : "");
  std::printf("  counted %lld errors in %lld bits\n", (long long)run.counted_errors, (long long)run.counted_bits);
  std::printf("  step ends in clocks:%s, synthesizer within 2 ppm at %lld\n", steps.c_str(),
              (long long)r.pull_in_clock);
  std::printf("  timing detector gain in 256-block means, largest %.3f, last %.3f\n", r.tr_gain_peak, r.tr_gain_last);
  for (const TrialTone& t : r.trials)
    std::printf("  %s trial to %lld: tone %.0f against %.0f (double %.0f), conditioner power %.4f %.4f, gain %.5f %.5f "
                "(%+.2f %+.2f %% over the window), q gain %.4f %.4f, orthogonality %+.4f %+.4f, dc moved %.3f LSB, "
                "slope %+.4f rad at %.3g, trace slope %+.4f rad at %.3g, fixed %+.4f rad at %.3g%s\n",
                t.negative ? "negative" : "programmed", (long long)t.clock, t.tone, t.floor, t.exact, t.power[0],
                t.power[1], t.gain[0], t.gain[1], 100 * t.gain_change[0], 100 * t.gain_change[1], t.q_gain[0],
                t.q_gain[1], t.ortho[0], t.ortho[1], t.dc_change, std::arg(t.slope), std::abs(t.slope),
                std::arg(t.trace), std::abs(t.trace), std::arg(t.fixed), std::abs(t.fixed),
                t.saturated ? " saturated" : "");
  for (const SignDecision& d : r.signs)
    std::printf("  sign at %lld: %s, tone ratio %.4f (double %.4f), power ratio %.4f%s\n", (long long)d.clock,
                d.negative ? "negative" : "programmed", d.ratio, d.exact_ratio, d.power_ratio,
                d.exact_negative != d.negative ? ", double decides the other way" : "");
  if (run.stages) print_stages(r.stages);
  if (quiet) return;
  std::printf("  flags tr %d ea %d fs %d fr %d cpr %d, cd_neg %d, swap %d, conj %d %d, synth %d (offset %.0f), "
              "fr_freq %d, noise %u (%.2f dB), llr mean %.2f against %.2f (%+.1f %%)\n",
              r.flags[0], r.flags[1], r.flags[2], r.flags[3], r.flags[4], r.cd_neg, r.swap, r.conj[0], r.conj[1],
              r.synth_word, r.synth_target, r.fr_freq, r.noise, r.noise ? 10 * std::log10(65536.0 / r.noise) : 0.0,
              r.llr_mean, r.llr_model, r.llr_model > 0 ? 100 * (r.llr_mean / r.llr_model - 1) : 0.0);
  if (r.pilots)
    std::printf("  pilots in tracking %lld: gain %.4f, noise about the gain %.4f, error %.4f, 1 - gain %.4f\n",
                (long long)r.pilots, r.pilot_gain, r.pilot_spread, r.pilot_error, 1 - r.pilot_gain);
  for (size_t i = 0; i < r.cma_starts.size(); i++)
    std::printf("  cma start %zu: bands x %s y %s, power %.3f %.3f\n", i, r.cma_starts[i].band_map[0].c_str(),
                r.cma_starts[i].band_map[1].c_str(), r.cma_starts[i].out[0].power, r.cma_starts[i].out[1].power);
  for (size_t i = 0; i < r.cma_ends.size(); i++) {
    const EqualizerStats& s = r.cma_ends[i];
    std::printf("  cma end %zu: power %.3f %.3f, cost %.3f %.3f, fourth moment %.3f %.3f, det %.3f (lowest %.3f%s), "
                "outside %.1e, blocked %.3f %.3f, %s, level %.4f\n",
                i, s.out[0].power, s.out[1].power, s.out[0].cma_cost, s.out[1].cma_cost, s.out[0].kurtosis,
                s.out[1].kurtosis, s.det_mean, s.det_low, s.singular ? ", singular" : "", s.outside, s.blocked[0],
                s.blocked[1], shares(s).c_str(), s.convergence_level);
  }
  const EqualizerStats& s = r.final_stats;
  std::printf("  final: power %.3f %.3f, cost %.3f %.3f, fourth moment %.3f %.3f, det %.3f (lowest %.3f), "
              "signal %+.3f to %+.3f, W rows %+.3f to %+.3f and %+.3f to %+.3f, %s, dgd %.2f T\n",
              s.out[0].power, s.out[1].power, s.out[0].cma_cost, s.out[1].cma_cost, s.out[0].kurtosis,
              s.out[1].kurtosis, s.det_mean, s.det_low, s.signal_band[0], s.signal_band[1], s.row_band[0][0],
              s.row_band[0][1], s.row_band[1][0], s.row_band[1][1], shares(s).c_str(), s.dgd);
}

// sign decisions over the runs, the first of each run apart from those after a restart
void sign_summary(const std::string& name, const std::vector<Run>& runs) {
  for (int later = 0; later < 2; later++) {
    int count = 0, negative = 0, exact_negative = 0, wrong = 0, exact_wrong = 0;
    double sum[3] = {0, 0, 0}, square[3] = {0, 0, 0};
    for (const Run& run : runs) {
      const std::vector<SignDecision>& signs = run.result.signs;
      for (size_t i = later; i < (later ? signs.size() : std::min<size_t>(1, signs.size())); i++) {
        const SignDecision& d = signs[i];
        const double values[3] = {d.ratio, d.exact_ratio, d.power_ratio};
        for (int v = 0; v < 3; v++) {
          sum[v] += values[v];
          square[v] += values[v] * values[v];
        }
        count++;
        negative += d.negative;
        exact_negative += d.exact_negative;
        if (!run.sign_free) {
          wrong += d.negative == run.upright;
          exact_wrong += d.exact_negative == run.upright;
        }
      }
    }
    if (!count) continue;
    double mean[3], deviation[3];
    for (int v = 0; v < 3; v++) {
      mean[v] = sum[v] / count;
      deviation[v] = count > 1 ? std::sqrt(std::max(0.0, (square[v] - count * mean[v] * mean[v]) / (count - 1))) : 0;
    }
    std::printf("%s sign %s: %d decisions, %d negative, %d wrong (double %d negative, %d wrong), tone ratio %.4f sd "
                "%.4f, double %.4f sd %.4f, power ratio %.4f sd %.4f\n",
                name.c_str(), later ? "after restarts" : "at cold start", count, negative, wrong, exact_negative,
                exact_wrong, mean[0], deviation[0], mean[1], deviation[1], mean[2], deviation[2]);
  }
}

// clocks spent in each step before the first entry into tracking, the two dispersion trials as one step
constexpr int kSteps = 7;
const char* const kStepNames[kSteps] = {"dispersion", "timing", "CMA", "frame", "frequency", "phase", "switch"};

int step_index(int state) { return state <= SEQ_CD_NEG ? 0 : state - SEQ_CD_NEG; }

void step_times(const LoopResult& r, std::vector<int64_t> times[kSteps]) {
  int64_t spent[kSteps] = {0};
  bool seen[kSteps] = {false};
  int64_t start = 0;
  for (const StepEnd& s : r.steps) {
    if (r.track_clock >= 0 && s.clock > r.track_clock) break;
    if (s.state < SEQ_CD_POS || s.state > SEQ_SWITCH) continue;
    spent[step_index(s.state)] += s.clock - start;
    seen[step_index(s.state)] = true;
    start = s.clock;
  }

  // a step still running at the end of the run has no time
  if (r.track_clock < 0 && r.final_state >= SEQ_CD_POS && r.final_state <= SEQ_SWITCH) {
    seen[step_index(r.final_state)] = true;
    spent[step_index(r.final_state)] = INT64_MAX;
  }
  for (int i = 0; i < kSteps; i++)
    if (seen[i]) times[i].push_back(spent[i]);
}

// nearest-rank percentile
int64_t percentile(const std::vector<int64_t>& sorted, double p) {
  const size_t rank = size_t(std::ceil(p * sorted.size()));
  return sorted[rank > 0 ? rank - 1 : 0];
}

struct Crossing {
  bool found = false;
  bool bracketed = false;
  double esn0_db = 0;
  double half = 0;
  double slope = 0;
  double chi2 = 0;
  int points = 0;
};

// Es/N0 of BER 1e-2 from a line through ln BER, each point weighted by its errors
Crossing crossing_of(const std::vector<double>& esn0, const std::vector<int64_t>& errors,
                     const std::vector<int64_t>& bits) {
  std::vector<double> xs, ys, ws;
  for (size_t i = 0; i < esn0.size(); i++)
    if (errors[i] >= 10) {
      xs.push_back(esn0[i]);
      ys.push_back(std::log(double(errors[i]) / bits[i]));
      ws.push_back(double(errors[i]));
    }
  Crossing c;
  c.points = int(xs.size());
  double s0 = 0, s1 = 0, s2 = 0, t0 = 0, t1 = 0;
  for (size_t i = 0; i < xs.size(); i++) {
    s0 += ws[i];
    s1 += ws[i] * xs[i];
    s2 += ws[i] * xs[i] * xs[i];
    t0 += ws[i] * ys[i];
    t1 += ws[i] * xs[i] * ys[i];
  }
  const double det = s0 * s2 - s1 * s1;
  if (xs.size() < 3 || det <= 0) return c;
  const double slope = (s0 * t1 - s1 * t0) / det;
  const double offset = (s2 * t0 - s1 * t1) / det;
  c.found = slope < 0;
  c.esn0_db = (std::log(1e-2) - offset) / slope;
  for (size_t i = 0; i < xs.size(); i++) {
    const double residual = ys[i] - offset - slope * xs[i];
    c.chi2 += ws[i] * residual * residual;
  }

  // the interval widens by the scatter of the points when it exceeds their counting error
  const double scatter = std::max(1.0, c.chi2 / double(xs.size() - 2));
  const double spread = (s2 - 2 * c.esn0_db * s1 + c.esn0_db * c.esn0_db * s0) / det;
  c.half = 1.96 * std::sqrt(spread * scatter) / std::fabs(slope);
  c.slope = slope / std::log(10.0);
  c.bracketed = *std::min_element(xs.begin(), xs.end()) <= c.esn0_db && *std::max_element(xs.begin(), xs.end()) >= c.esn0_db;
  return c;
}

// BER curve over the sweep points, summed over the seeds and for each seed alone
bool sweep_case(Options opt, const std::string& name) {
  const size_t points = opt.sweep.size();
  const size_t seeds = opt.seeds.size();
  std::vector<int64_t> errors(points, 0), bits(points, 0);
  std::vector<std::vector<int64_t>> seed_errors(seeds, std::vector<int64_t>(points, 0));
  std::vector<std::vector<int64_t>> seed_bits(seeds, std::vector<int64_t>(points, 0));
  bool ok = true;
  const int format = load_loop_case(opt.cases + "/" + name + ".case", opt.syms, 1).frame.format;
  for (size_t p = 0; p < points; p++) {
    opt.esn0_db = opt.sweep[p];
    opt.esn0_set = true;
    int lost = 0;
    for (size_t k = 0; k < seeds; k++) {
      const Run run = run_one(opt, name, opt.seeds[k], -1);
      print_run(run, true);
      std::fflush(stdout);
      const LoopResult& r = run.result;
      if (!run.tracked || r.losses || r.final_state != SEQ_TRACK || r.frames < int64_t(opt.skip + 1)) lost++;
      seed_errors[k][p] = run.counted_errors;
      seed_bits[k][p] = run.counted_bits;
      errors[p] += run.counted_errors;
      bits[p] += run.counted_bits;
    }
    const double ber = bits[p] ? double(errors[p]) / bits[p] : 1.0;
    std::printf("%s sweep %.2f dB: %lld errors in %lld bits, ber %.4e (+-%.1f %% at 95 %%), theory %.4e, "
                "%d runs lost or short\n",
                name.c_str(), opt.sweep[p], (long long)errors[p], (long long)bits[p], ber,
                errors[p] ? 196.0 / std::sqrt(double(errors[p])) : 0.0, theory_ber(format, opt.sweep[p]), lost);
    std::fflush(stdout);
    if (lost) ok = false;
  }

  for (size_t k = 0; k < seeds && seeds > 1; k++) {
    const Crossing c = crossing_of(opt.sweep, seed_errors[k], seed_bits[k]);
    std::printf("%s seed %llu: ber 1e-2 at %.3f dB +- %.3f dB\n", name.c_str(), (unsigned long long)opt.seeds[k],
                c.esn0_db, c.half);
  }
  const Crossing c = crossing_of(opt.sweep, errors, bits);
  const double theory = theory_esn0_db(format, 1e-2);
  if (!c.found) {
    std::printf("%s: fewer than three points with errors or no fall of the BER, no crossing\n", name.c_str());
    return false;
  }
  std::printf("%s: ber 1e-2 at %.3f dB +- %.3f dB (95 %%), slope %.3f decades per dB, chi2 %.1f over %d points, "
              "theory %.3f dB, gap %+.3f dB%s\n",
              name.c_str(), c.esn0_db, c.half, c.slope, c.chi2, c.points - 2, theory, c.esn0_db - theory,
              c.bracketed ? "" : ", not bracketed by the points");
  return ok && c.bracketed;
}

}  // namespace

int main(int argc, char** argv) {
  Options opt;
  for (int i = 1; i < argc; i++) {
    const std::string a = argv[i];
    auto next = [&]() -> std::string {
      if (i + 1 >= argc) {
        usage();
        std::exit(2);
      }
      return argv[++i];
    };
    if (a == "--cases") opt.cases = next();
    else if (a == "--seeds") opt.seeds = parse_list(next());
    else if (a == "--trials") opt.trials = std::atoi(next().c_str());
    else if (a == "--clocks") opt.clocks = std::atoll(next().c_str());
    else if (a == "--frames") opt.frames = std::atoi(next().c_str());
    else if (a == "--trace") opt.trace = std::atoll(next().c_str());
    else if (a == "--fo-scale") opt.fo_scale = std::atof(next().c_str());
    else if (a == "--esn0") {
      opt.esn0_db = std::atof(next().c_str());
      opt.esn0_set = true;
    }
    else if (a == "--field") {
      const std::string text = next();
      const size_t equals = text.find('=');
      if (equals == std::string::npos) {
        usage();
        return 2;
      }
      opt.fields[text.substr(0, equals)] = std::atoll(text.c_str() + equals + 1);
    } else if (a == "--verbose") opt.verbose = true;
    else if (a == "--quiet") opt.quiet = true;
    else if (a == "--double") opt.exact = true;
    else if (a == "--static") opt.still = true;
    else if (a == "--sop-rate") opt.sop_rate = std::atof(next().c_str());
    else if (a == "--linewidth") opt.linewidth = std::atof(next().c_str());
    else if (a == "--dd-delay") opt.dd_delay = std::atoi(next().c_str());
    else if (a == "--skip") opt.skip = std::atoi(next().c_str());
    else if (a == "--syms") opt.syms = std::atoi(next().c_str());
    else if (a == "--sweep") opt.sweep = parse_values(next());
    else if (a == "--stages") opt.stages = true;
    else if (a == "--sign-stop") opt.sign_stop = std::atoi(next().c_str());
    else if (a == "--restart-at") opt.restart_at = std::atoll(next().c_str());
    else if (a == "--dgd") opt.dgd = std::atof(next().c_str());
    else if (a == "--fixed-sop") opt.fixed_sop = true;
    else if (a == "--sco") opt.sco = std::atof(next().c_str());
    else if (a == "--sign-hold") opt.variants.sign_hold = std::atoi(next().c_str());
    else if (a == "--sign-trials") opt.variants.sign_trials = std::max(2, std::atoi(next().c_str()));
    else if (a == "--sign-band") opt.variants.sign_band = std::atoi(next().c_str());
    else if (a == "--sign-slope") opt.variants.sign_slope = std::atof(next().c_str());
    else if (a == "--sign-slope-limit") opt.variants.sign_slope_limit = std::atoll(next().c_str());
    else if (a == "--sign-fixed") {
      opt.variants.sign_fixed = true;
      opt.variants.sign_det_shift = std::atoi(next().c_str());
    }
    else if (a == "--sign-double") opt.variants.sign_fixed = false;
    else if (a == "--sign-skip") opt.variants.sign_skip = std::atoi(next().c_str());
    else if (a == "--sign-norm") opt.variants.sign_norm = true;
    else if (a == "--sign-margin") opt.variants.sign_margin = std::atoi(next().c_str());
    else if (a == "--seed-bins") opt.variants.seed_bins = std::atoi(next().c_str());
    else if (a == "--seed-centred") opt.variants.seed_centred = true;
    else if (a == "--kurtosis-gate") opt.variants.kurtosis_gate = std::atof(next().c_str());
    else if (a == "--gate-hold") opt.variants.gate_hold = true;
    else if (a == "--acq-tr-kp") opt.variants.acq_tr_kp = std::atoi(next().c_str());
    else if (a == "--acq-tr-ki") opt.variants.acq_tr_ki = std::atoi(next().c_str());
    else if (a == "--acq-tr-lock") opt.variants.acq_tr_lock = true;
    else if (a == "--acq-syn-kp") opt.variants.acq_syn_kp = std::atoi(next().c_str());
    else if (a == "--acq-syn-ki") opt.variants.acq_syn_ki = std::atoi(next().c_str());
    else if (a == "--acq-mu") opt.variants.acq_mu = std::atoi(next().c_str());
    else if (a == "--lock-run") opt.variants.lock_run = std::atoi(next().c_str());
    else if (a == "--lock-error") opt.variants.lock_error = std::atoi(next().c_str());
    else if (a == "--fall-log2") opt.variants.fall_log2 = std::atoi(next().c_str());
    else if (a == "--window") opt.variants.window = std::atoi(next().c_str());
    else if (a == "--fallback") opt.variants.fallback = true;
    else if (a == "--agc-gear") opt.variants.agc_gear = std::atoi(next().c_str());
    else if (a == "--adc-rms") opt.adc_levels = parse_values(next());
    else if (a == "--cd") opt.cd_values = parse_values(next());
    else if (a == "--invert") opt.invert = true;
    else if (a == "--fallback-limit") opt.variants.fallback_limit = std::atoi(next().c_str());
    else if (a == "--cma-gate") {
      const std::vector<double> bounds = parse_values(next());
      for (size_t f = 0; f < bounds.size() && f < 3; f++) opt.variants.cma_gate[f] = bounds[f];
    }
    else if (a == "--tr-norm") {
      const std::string norm = next();
      const char* const names[3] = {"lead", "table", "exact"};
      opt.variants.tr_norm = -1;
      for (int n = 0; n < 3; n++)
        if (norm == names[n]) opt.variants.tr_norm = n;
      if (opt.variants.tr_norm < 0) {
        usage();
        return 2;
      }
    }
    else if (a[0] == '-') {
      usage();
      return 2;
    } else {
      opt.names.push_back(a);
    }
  }
  if (opt.names.empty()) {
    usage();
    return 2;
  }

  int failures = 0;
  for (const std::string& name : opt.names) {
    if (!opt.sweep.empty()) {
      failures += !sweep_case(opt, name);
      continue;
    }
    std::vector<Run> runs;
    // the acquisition target cases run 16 trials from each seed, as the harness does
    const int trials = opt.trials ? opt.trials : name.rfind("acq_target", 0) == 0 ? 16 : 0;
    for (uint64_t seed : opt.seeds) {
      if (trials) {
        for (int t = 0; t < trials; t++) {
          runs.push_back(run_one(opt, name, seed + 1000 * uint64_t(t), t));
          print_run(runs.back(), opt.quiet);
          std::fflush(stdout);
        }
      } else {
        const std::vector<double> levels = opt.adc_levels.empty() ? std::vector<double>{0} : opt.adc_levels;
        const size_t values = std::max<size_t>(1, opt.cd_values.size());
        for (double level : levels)
          for (size_t v = 0; v < values; v++) {
            Options point = opt;
            point.adc_rms = level;
            point.cd_set = !opt.cd_values.empty();
            if (point.cd_set) point.cd_psnm = opt.cd_values[v];
            runs.push_back(run_one(point, name, seed, -1));
            print_run(runs.back(), opt.quiet);
            std::fflush(stdout);
          }
      }
    }

    // symbols to tracking over the runs, a run without tracking sorting last
    std::vector<int64_t> times;
    int passed = 0, tracked = 0;
    double cma_power = 0;
    int cma_count = 0;
    for (const Run& r : runs) {
      passed += r.passed;
      tracked += r.tracked;
      times.push_back(r.tracked ? r.result.track_clock * r.syms : INT64_MAX);
      if (!r.result.cma_ends.empty()) {
        const EqualizerStats& s = r.result.cma_ends.front();
        cma_power += std::min(s.out[0].power, s.out[1].power);
        cma_count++;
      }
    }
    std::sort(times.begin(), times.end());
    auto text = [](int64_t v) { return v == INT64_MAX ? std::string("not acquired") : std::to_string(v); };

    // step times over the runs that entered each step
    std::vector<int64_t> step_clocks[kSteps];
    for (const Run& r : runs) step_times(r.result, step_clocks);
    for (int i = 0; i < kSteps; i++) {
      std::vector<int64_t>& v = step_clocks[i];
      if (v.empty()) continue;
      std::sort(v.begin(), v.end());
      auto clocks = [](int64_t c) { return c == INT64_MAX ? std::string("not ended") : std::to_string(c); };
      std::printf("  %s step over %zu runs: median %s, 95 %% %s, 99 %% %s, worst %s clocks\n", kStepNames[i],
                  v.size(), clocks(percentile(v, 0.5)).c_str(), clocks(percentile(v, 0.95)).c_str(),
                  clocks(percentile(v, 0.99)).c_str(), clocks(v.back()).c_str());
    }

    sign_summary(name, runs);
    std::printf("%s: %d of %zu runs pass, %d reach tracking within the budget, median %s, worst %s symbols, "
                "mean lower output power at the first CMA end %.3f\n",
                name.c_str(), passed, runs.size(), tracked, text(times[times.size() / 2]).c_str(),
                text(times.back()).c_str(), cma_count ? cma_power / cma_count : 0.0);
    failures += passed != int(runs.size());
  }
  return failures ? 1 : 0;
}
