#include <cmath>
#include <cstdio>
#include <complex>
#include <cstdlib>
#include <random>
#include <string>

#include "rx_front.h"

using namespace kb::front;

static FILE* out_file;

static void put(const std::string& name, const Cvec& v) {
  std::fprintf(out_file, "%s %zu", name.c_str(), v.size());
  for (const Cint& c : v) std::fprintf(out_file, " %lld %lld", (long long)c.re, (long long)c.im);
  std::fprintf(out_file, "\n");
}

static void put_value(const std::string& name, int64_t value) {
  std::fprintf(out_file, "%s 1 %lld 0\n", name.c_str(), (long long)value);
}

static Cvec gaussian(std::mt19937& rng, int count, double rms, int width) {
  std::normal_distribution<double> normal(0, rms);
  Cvec v(count);
  const int64_t limit = (int64_t(1) << (width - 1)) - 1;
  for (auto& c : v) {
    c.re = std::max(-limit, std::min(limit, int64_t(std::lround(normal(rng)))));
    c.im = std::max(-limit, std::min(limit, int64_t(std::lround(normal(rng)))));
  }
  return v;
}

int main(int argc, char** argv) {
  if (argc < 3) {
    std::fprintf(stderr, "usage: front_vectors <file> <syms>\n");
    return 2;
  }
  out_file = std::fopen(argv[1], "w");
  const int syms = std::atoi(argv[2]);
  const int points = 4 * syms;
  std::mt19937 rng(7);

  // block transforms at every scaling the bounds name
  const unsigned scales[4] = {0x1ff, 0x000, 0x0aa, 0x155};
  for (int size : {points, points / 2})
    for (int inverse = 0; inverse < 2; inverse++)
      for (unsigned scale : scales) {
        BlockFft fft(size, inverse);
        const int stages = int(std::log2(size));
        const int unscaled = stages - __builtin_popcount(scale & ((1u << stages) - 1));
        const double rms = 2000.0 / std::sqrt(std::ldexp(1.0, 2 * unscaled) / size + 1) / 1.5;
        for (int trial = 0; trial < 4; trial++) {
          const Cvec in = gaussian(rng, size, std::min(rms, 4000.0), 16);
          Cvec out;
          fft.run(in, scale, out);
          const std::string tag = "fft_" + std::to_string(size) + "_" + std::to_string(inverse) + "_" +
                                  std::to_string(scale) + "_" + std::to_string(trial);
          put(tag + "_in", in);
          put(tag + "_out", out);
        }
      }

  // dispersion coefficients and the whole dispersion path
  for (int64_t psnm : {0, 1, -1, 5000, -12000, 131071}) {
    Dispersion cd(syms);
    cd.set_coefficients(psnm, false);
    put("coef_" + std::to_string(psnm), cd.coefficients());
  }
  {
    Dispersion cd(syms);
    cd.set_coefficients(5000, true);
    Cvec sx, sy, mx, my;
    for (int word = 0; word < 3; word++) {
      const Cvec x = gaussian(rng, 2 * syms, 362, 12);
      const Cvec y = gaussian(rng, 2 * syms, 362, 12);
      put("cd_in_x_" + std::to_string(word), x);
      put("cd_in_y_" + std::to_string(word), y);
      if (cd.word(0x0aa, x, y, sx, sy, nullptr)) {
        cd.multiply(sx, mx, nullptr);
        cd.multiply(sy, my, nullptr);
        put("cd_out_x_" + std::to_string(word), mx);
        put("cd_out_y_" + std::to_string(word), my);
      }
    }
  }

  // interpolator at a set of delays
  {
    Interpolator farrow(syms);
    const int64_t delays[6] = {-16384, -12000, -1, 0, 4097, 16383};
    for (int word = 0; word < 7; word++) {
      const Cvec x = gaussian(rng, 2 * syms, 300, 12);
      const Cvec y = gaussian(rng, 2 * syms, 300, 12);
      Cvec ox, oy;
      const int64_t mu = delays[word % 6];
      farrow.word(mu, x, y, ox, oy, nullptr);
      put("farrow_in_x_" + std::to_string(word), x);
      put("farrow_out_x_" + std::to_string(word), ox);
      put_value("farrow_mu_" + std::to_string(word), mu);
    }
  }

  // detector on random spectra
  {
    TimingLoop loop(syms);
    for (int block = 0; block < 4; block++) {
      const Cvec x = gaussian(rng, points, 1500, 16);
      const Cvec y = gaussian(rng, points, 1500, 16);
      TimingLoop::Detector d = loop.detect(x, y);
      put("det_x_" + std::to_string(block), x);
      put("det_y_" + std::to_string(block), y);
      put("det_tone_" + std::to_string(block), Cvec(d.tone, d.tone + 4));
      put("det_det_" + std::to_string(block), Cvec(1, d.det));
    }
  }

  // butterfly with random coefficients
  {
    Butterfly eq(syms);
    for (int block = 0; block < 3; block++) {
      const Cvec x = gaussian(rng, points, 1400, 16);
      const Cvec y = gaussian(rng, points, 1400, 16);
      const Cvec w = gaussian(rng, 4 * points, 3000, 16);
      Cvec ox, oy;
      eq.block(0x055, x, y, w, ox, oy, nullptr);
      const std::string tag = "eq_" + std::to_string(block);
      put(tag + "_x", x);
      put(tag + "_y", y);
      put(tag + "_w", w);
      put(tag + "_out_x", ox);
      put(tag + "_out_y", oy);
    }
  }

  // blind errors and one gradient update
  {
    const Cvec symbols = gaussian(rng, 600, 380, 12);
    for (unsigned format = 0; format < 3; format++)
      for (int rde = 0; rde < 2; rde++) {
        Cvec errors;
        for (const Cint& s : symbols) errors.push_back(Adaptation::blind_error(s, format, rde));
        put("blind_" + std::to_string(format) + "_" + std::to_string(rde), errors);
      }
    put("blind_in", symbols);

    Adaptation ea(syms);
    Adaptation::Config config;
    config.mu = 8;
    const Cvec ex = gaussian(rng, syms, 400, 16);
    const Cvec ey = gaussian(rng, syms, 400, 16);
    const Cvec sx = gaussian(rng, points, 1400, 16);
    const Cvec sy = gaussian(rng, points, 1400, 16);
    ea.update(config, ex, ey, sx, sy, nullptr);
    Cvec w;
    ea.coefficients(w);
    put("grad_ex", ex);
    put("grad_ey", ey);
    put("grad_sx", sx);
    put("grad_sy", sy);
    put("grad_w", w);
  }

  // constraint pass on coefficients with taps across the whole block, on its own generator
  // so that the conditioner vectors below do not depend on it
  std::mt19937 pass_rng(11);
  {
    const int cases[3][2] = {{16, 0}, {16, 1}, {8, -1}};
    for (int c = 0; c < 3; c++) {
      Adaptation ea(syms);
      const Cvec w_in = gaussian(pass_rng, 4 * points, 4000, 16);
      ea.load(w_in);
      Cvec taps[4];
      for (int set = 0; set < 4; set++) {
        std::vector<int64_t> diff;
        ea.read_taps(set, taps[set]);
        ea.cut_difference(set, taps[set], cases[c][0], cases[c][1], 0x0aa, diff);
        ea.add_difference(set, diff);
      }
      Cvec w_out, read;
      ea.coefficients(w_out);
      for (const Cvec& t : taps) read.insert(read.end(), t.begin(), t.end());
      const Adaptation::Moments m = Adaptation::moments(taps, cases[c][0]);
      const std::string tag = "cons_" + std::to_string(c);
      put(tag + "_w_in", w_in);
      put(tag + "_taps", read);
      put(tag + "_w_out", w_out);
      put_value(tag + "_span", cases[c][0]);
      put_value(tag + "_shift", cases[c][1]);
      put(tag + "_moments", Cvec{Cint{m.energy, m.first}, Cint{m.second, 0}});
    }
  }

  // singularity decision and y-row re-seed
  {
    const double ratios[5] = {1.0, 0.0, 0.2, 0.08, -1.0};
    for (int c = 0; c < 5; c++) {
      std::normal_distribution<double> normal(0, 1);
      std::mt19937& rng = pass_rng;
      Cvec w(4 * points);
      for (int k = 0; k < points; k++) {
        // a unitary row pair scaled in its y row, rows equal at ratio 0, a zero y row at -1
        const double angle = normal(rng);
        const std::complex<double> a = std::polar(std::cos(0.6), angle);
        const std::complex<double> b = std::polar(std::sin(0.6), normal(rng));
        std::complex<double> row_y[2] = {-std::conj(b), std::conj(a)};
        if (ratios[c] == 0.0) {
          row_y[0] = a;
          row_y[1] = b;
        } else if (ratios[c] < 0) {
          row_y[0] = row_y[1] = 0;
        } else {
          row_y[0] = ratios[c] * row_y[0] + std::sqrt(1 - ratios[c] * ratios[c]) * a;
          row_y[1] = ratios[c] * row_y[1] + std::sqrt(1 - ratios[c] * ratios[c]) * b;
        }
        const std::complex<double> sets[4] = {a, b, row_y[0], row_y[1]};
        for (int set = 0; set < 4; set++)
          w[set * points + k] = Cint{std::lround(sets[set].real() * 8192), std::lround(sets[set].imag() * 8192)};
      }
      Adaptation ea(syms);
      ea.load(w);
      const bool singular = Adaptation::singular(w, points, 32);
      if (singular) ea.reseed_y();
      Cvec after;
      ea.coefficients(after);
      const std::string tag = "sing_" + std::to_string(c);
      put(tag + "_w", w);
      put_value(tag + "_singular", singular);
      put(tag + "_after", after);
    }
  }

  // conditioner on an impaired signal, long enough for the loops to settle
  {
    Conditioner ic(syms);
    Conditioner::Config config;
    config.dc_shift = config.agc_shift = config.gs_shift = 4;
    std::normal_distribution<double> normal(0, 1);
    const double phase_error = 10 * 3.14159265358979 / 180;
    const double q_gain = std::pow(10.0, 3.0 / 20);
    Cvec out_x, out_y, kept_x, ideal;
    for (int word = 0; word < 1500; word++) {
      std::vector<int8_t> lanes[4];
      for (auto& lane : lanes) lane.resize(2 * syms);
      for (int n = 0; n < 2 * syms; n++) {
        const double i = (rng() & 1 ? 0.7071 : -0.7071) + normal(rng) * 0.02;
        const double q = (rng() & 1 ? 0.7071 : -0.7071) + normal(rng) * 0.02;
        if (word >= 1484) ideal.push_back(Cint{std::lround(i * 4096), std::lround(q * 4096)});
        const double raw[4] = {i, q_gain * (q * std::cos(phase_error) + i * std::sin(phase_error)), i, q};
        for (int lane = 0; lane < 4; lane++) {
          const double v = std::round(raw[lane] * 24 + (lane == 0 ? 4 : 0));
          lanes[lane][n] = int8_t(std::max(-128.0, std::min(127.0, v)));
        }
      }
      const int8_t* ptr[4] = {lanes[0].data(), lanes[1].data(), lanes[2].data(), lanes[3].data()};
      ic.word(config, ptr, out_x, out_y);
      if (word >= 1484) kept_x.insert(kept_x.end(), out_x.begin(), out_x.end());
    }
    put("ic_out_x", kept_x);
    put("ic_ideal_x", ideal);
  }
  std::fclose(out_file);
  return 0;
}
