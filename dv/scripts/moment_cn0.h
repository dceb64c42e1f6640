// Moment C/N0 estimate

#pragma once

#include <cmath>
#include <complex>
#include <cstddef>
#include <vector>

// C/N0 in dB-Hz of a series of 1 ms prompts, from moments over consecutive windows of eight. The noise is
// taken from the spread within each window, so a slow carrier phase wander in tracking does not count as noise.
inline double moment_cn0(const std::vector<std::complex<double>>& prompts) {
  const int m = 8;
  double signal = 0.0;
  double noise = 0.0;
  size_t windows = prompts.size() / m;
  for (size_t w = 0; w < windows; w++) {
    std::complex<double> mean = 0.0;
    for (int k = 0; k < m; k++) mean += prompts[w * m + k];
    mean /= double(m);
    for (int k = 0; k < m; k++) noise += std::norm(prompts[w * m + k] - mean);
    signal += std::norm(mean);
  }
  noise /= double(windows * (m - 1));
  signal = signal / double(windows) - noise / m;
  return 10.0 * std::log10(signal / noise / 1e-3);
}
