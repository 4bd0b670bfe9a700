#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <vector>

#include "channel.h"

using namespace kb;

namespace {

typedef std::complex<double> Complex;

struct Jones {
  Complex m[2][2];
};

Jones multiply(const Jones& a, const Jones& b) {
  Jones r;
  for (int i = 0; i < 2; i++)
    for (int j = 0; j < 2; j++) r.m[i][j] = a.m[i][0] * b.m[0][j] + a.m[i][1] * b.m[1][j];
  return r;
}

Jones inverse(const Jones& a) {
  const Complex det = a.m[0][0] * a.m[1][1] - a.m[0][1] * a.m[1][0];
  Jones r;
  r.m[0][0] = a.m[1][1] / det;
  r.m[0][1] = -a.m[0][1] / det;
  r.m[1][0] = -a.m[1][0] / det;
  r.m[1][1] = a.m[0][0] / det;
  return r;
}

// least-squares Jones matrix from the static reference field to the channel field over one window
Jones estimate(Channel& moving, Channel& still, int64_t first, int length) {
  Complex cross[2][2] = {}, power[2][2] = {};
  for (int64_t n = first; n < first + length; n++) {
    const Complex x[2] = {still.filtered(0, n), still.filtered(1, n)};
    const Complex y[2] = {moving.filtered(0, n), moving.filtered(1, n)};
    for (int i = 0; i < 2; i++)
      for (int j = 0; j < 2; j++) {
        cross[i][j] += y[i] * std::conj(x[j]);
        power[i][j] += x[i] * std::conj(x[j]);
      }
  }
  Jones c, p;
  for (int i = 0; i < 2; i++)
    for (int j = 0; j < 2; j++) {
      c.m[i][j] = cross[i][j];
      p.m[i][j] = power[i][j];
    }
  return multiply(c, inverse(p));
}

// angle on the Poincare sphere and axis of a rotation, with the common phase taken out
double sphere_rotation(const Jones& a, double axis[3]) {
  const Complex det = a.m[0][0] * a.m[1][1] - a.m[0][1] * a.m[1][0];
  Complex root = std::sqrt(det);
  Jones u;
  for (int i = 0; i < 2; i++)
    for (int j = 0; j < 2; j++) u.m[i][j] = a.m[i][j] / root;
  if ((u.m[0][0] + u.m[1][1]).real() < 0)
    for (int i = 0; i < 2; i++)
      for (int j = 0; j < 2; j++) u.m[i][j] = -u.m[i][j];
  const double c = std::min(1.0, 0.5 * (u.m[0][0] + u.m[1][1]).real());
  const double half = std::acos(c);
  const double s = std::sin(half);

  // u = cos(a) - j sin(a) n.sigma, with the Pauli order of the channel emulator
  axis[0] = s > 0 ? -0.5 * (u.m[0][0] - u.m[1][1]).imag() / s : 0;
  axis[1] = s > 0 ? -0.5 * (u.m[0][1] + u.m[1][0]).imag() / s : 0;
  axis[2] = s > 0 ? 0.5 * (u.m[1][0] - u.m[0][1]).real() / s : 0;
  return 2 * half;
}

double common_phase(const Jones& a) {
  return 0.5 * std::arg(a.m[0][0] * a.m[1][1] - a.m[0][1] * a.m[1][0]);
}

}  // namespace

int main(int argc, char** argv) {
  const double rate = argc > 1 ? std::atof(argv[1]) : 1e6;
  const double linewidth = argc > 2 ? std::atof(argv[2]) : 500e3;
  const uint64_t seed = argc > 3 ? std::strtoull(argv[3], nullptr, 0) : 1;

  FrameConfig frame;
  frame.format = FMT_QAM16;
  ChannelConfig config;
  config.sop_rate = rate;
  config.linewidth = linewidth;
  config.seed = seed;
  ChannelConfig reference;
  reference.random_sop = false;
  reference.seed = seed;
  Transmitter moving_tx(frame, seed), still_tx(frame, seed);
  Channel moving(config, moving_tx), still(reference, still_tx);

  // windows of 2,048 samples over 20 us, compared one microsecond apart
  const double fs = 4 * config.baud;
  const int length = 2048;
  const int windows = int(20e-6 * fs / length);
  const int lag = int(std::lround(1e-6 * fs / length));
  std::vector<Jones> jones;
  for (int k = 0; k < windows; k++) jones.push_back(estimate(moving, still, int64_t(k) * length, length));

  double angle_sum = 0, angle_low = 1e9, angle_high = 0, alignment_low = 1;
  int count = 0;
  const double* expected = moving.sop_axis();
  for (int k = 0; k + lag < windows; k++) {
    double axis[3];
    const double angle = sphere_rotation(multiply(jones[k + lag], inverse(jones[k])), axis);
    const double alignment = axis[0] * expected[0] + axis[1] * expected[1] + axis[2] * expected[2];
    angle_sum += angle;
    angle_low = std::min(angle_low, angle);
    angle_high = std::max(angle_high, angle);
    alignment_low = std::min(alignment_low, alignment);
    count++;
  }
  const double span = double(lag) * length / fs;
  const double measured = angle_sum / count / span;

  // phase noise from the common phase of neighbouring windows, a Wiener process averaged over each window
  double square = 0;
  for (int k = 1; k < windows; k++) {
    double step = common_phase(jones[k]) - common_phase(jones[k - 1]);
    // the phase from the determinant is known modulo pi
    step -= M_PI * std::round(step / M_PI);
    square += step * step;
  }
  const double window_time = length / fs;
  const double measured_linewidth = square / (windows - 1) / (2 * M_PI * 2 * window_time / 3);

  // the phase noise within a window blurs each estimate by a few percent, and the mean stays exact
  const bool rate_ok = rate > 0 && std::fabs(measured / rate - 1) < 0.01 && alignment_low > 0.99;
  const bool phase_ok = linewidth == 0 ? measured_linewidth < 1e3 : std::fabs(measured_linewidth / linewidth - 1) < 0.2;
  std::printf("sop rotation %.6g rad/s against %.6g (%.3f to %.3f rad per %.3f us), axis alignment at least %.5f, "
              "linewidth %.4g Hz against %.4g: %s\n",
              measured, rate, angle_low, angle_high, span * 1e6, alignment_low, measured_linewidth, linewidth,
              rate_ok && phase_ok ? "PASS" : "FAIL");
  return rate_ok && phase_ok ? 0 : 1;
}
