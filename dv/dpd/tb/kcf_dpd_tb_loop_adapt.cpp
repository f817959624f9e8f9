// =============================================================================
// kcf_dpd_tb_loop_adapt.cpp
// GMP least squares for the closed loop
// =============================================================================

#include <cmath>
#include <stdexcept>
#include <utility>

#include "kcf_dpd_tb_loop.h"

namespace kcf_dpd_tb {

// =============================================================================
// Branches
// =============================================================================

std::vector<GmpBranch> loop_branches(int branches) {
  // Memory polynomial first, then the lagging and leading cross terms
  static const GmpBranch kOrder[] = {
      {0, 0}, {1, 1}, {2, 2}, {3, 3}, {0, 1}, {1, 0},
      {0, 2}, {2, 0}, {4, 4}, {1, 2}, {2, 1}, {0, 3},
  };
  const int available = static_cast<int>(sizeof(kOrder) / sizeof(kOrder[0]));
  if (branches > available) throw std::invalid_argument("too many loop branches");
  return std::vector<GmpBranch>(kOrder, kOrder + branches);
}

// =============================================================================
// Least squares
// =============================================================================

std::vector<Complex> solve_least_squares(std::vector<std::vector<Complex>> columns,
                                         std::vector<Complex> rhs, double ridge) {
  const size_t cols = columns.size();
  if (cols == 0 || rhs.size() < cols) throw std::invalid_argument("least squares shape");

  // Unit columns, so that powers of the amplitude do not spoil the pivots
  std::vector<double> scale(cols);
  for (size_t c = 0; c < cols; ++c) {
    double norm = 0.0;
    for (const Complex& value : columns[c]) norm += std::norm(value);
    scale[c] = norm > 0.0 ? 1.0 / std::sqrt(norm) : 1.0;
    for (Complex& value : columns[c]) value *= scale[c];
  }

  // The ridge term as extra rows sqrt(lambda) I with zero targets
  if (ridge > 0.0) {
    for (size_t c = 0; c < cols; ++c) {
      for (size_t other = 0; other < cols; ++other) {
        columns[c].push_back(other == c ? std::sqrt(ridge) : 0.0);
      }
    }
    rhs.resize(rhs.size() + cols, 0.0);
  }
  const size_t rows = rhs.size();

  // Householder reflections applied to the columns and the right-hand side
  std::vector<Complex> diagonal(cols);
  for (size_t c = 0; c < cols; ++c) {
    std::vector<Complex>& pivot = columns[c];
    double norm = 0.0;
    for (size_t r = c; r < rows; ++r) norm += std::norm(pivot[r]);
    norm = std::sqrt(norm);
    if (norm == 0.0) throw std::runtime_error("rank-deficient least squares");

    const Complex phase = std::abs(pivot[c]) > 0.0 ? pivot[c] / std::abs(pivot[c])
                                                   : Complex(1.0, 0.0);
    const Complex alpha = -phase * norm;
    std::vector<Complex> v(pivot.begin() + c, pivot.end());
    v[0] -= alpha;
    double v_norm = 0.0;
    for (const Complex& value : v) v_norm += std::norm(value);

    auto reflect = [&](std::vector<Complex>& target) {
      Complex dot = 0.0;
      for (size_t r = c; r < rows; ++r) dot += std::conj(v[r - c]) * target[r];
      const Complex factor = 2.0 * dot / v_norm;
      for (size_t r = c; r < rows; ++r) target[r] -= factor * v[r - c];
    };
    for (size_t other = c + 1; other < cols; ++other) reflect(columns[other]);
    reflect(rhs);
    diagonal[c] = alpha;
  }

  // Back substitution
  std::vector<Complex> solution(cols);
  for (size_t c = cols; c-- > 0;) {
    Complex sum = rhs[c];
    for (size_t other = c + 1; other < cols; ++other) {
      sum -= columns[other][c] * solution[other];
    }
    solution[c] = sum / diagonal[c];
  }
  for (size_t c = 0; c < cols; ++c) solution[c] *= scale[c];
  return solution;
}

// =============================================================================
// GMP
// =============================================================================

GmpCoefficients fit_gmp(const std::vector<GmpBranch>& branches,
                        const Signal& basis, const Signal& target, size_t first,
                        size_t end, double ridge) {
  if (end > basis.size() || end > target.size() || first >= end) {
    throw std::invalid_argument("GMP fit span");
  }
  for (const GmpBranch& branch : branches) {
    if (static_cast<size_t>(std::max(branch.data_delay, branch.env_delay)) > first) {
      throw std::invalid_argument("GMP fit starts inside the delay history");
    }
  }

  // A branch repeats the linear term x(n - l) of an earlier branch with the
  // same data delay, so only the first such branch gets an order-0 column
  const size_t rows = end - first;
  std::vector<std::vector<Complex>> columns;
  std::vector<std::pair<size_t, int>> slots;
  std::vector<int> linear_delays;
  for (size_t b = 0; b < branches.size(); ++b) {
    const GmpBranch& branch = branches[b];
    bool repeated = false;
    for (int delay : linear_delays) repeated |= delay == branch.data_delay;
    if (!repeated) linear_delays.push_back(branch.data_delay);
    for (int k = repeated ? 1 : 0; k < kGmpOrders; ++k) {
      std::vector<Complex> column(rows);
      for (size_t r = 0; r < rows; ++r) {
        const size_t n = first + r;
        const double amplitude = std::abs(basis[n - branch.env_delay]);
        column[r] = basis[n - branch.data_delay] * std::pow(amplitude, k);
      }
      columns.push_back(std::move(column));
      slots.emplace_back(b, k);
    }
  }
  std::vector<Complex> rhs(target.begin() + first, target.begin() + end);

  const std::vector<Complex> solution = solve_least_squares(columns, rhs, ridge);
  GmpCoefficients coefficients(branches.size(),
                               std::vector<Complex>(kGmpOrders, 0.0));
  for (size_t c = 0; c < slots.size(); ++c) {
    coefficients[slots[c].first][slots[c].second] = solution[c];
  }
  return coefficients;
}

Signal apply_gmp(const std::vector<GmpBranch>& branches,
                 const GmpCoefficients& coefficients, const Signal& input) {
  Signal output(input.size(), 0.0);
  for (size_t n = 0; n < input.size(); ++n) {
    Complex sum = 0.0;
    for (size_t b = 0; b < branches.size(); ++b) {
      const int data = branches[b].data_delay;
      const int env = branches[b].env_delay;
      if (n < static_cast<size_t>(data)) continue;
      const Complex x = input[n - data];
      const double r = n >= static_cast<size_t>(env) ? std::abs(input[n - env]) : 0.0;
      Complex gain = 0.0;
      for (int k = kGmpOrders; k-- > 0;) gain = gain * r + coefficients[b][k];
      sum += x * gain;
    }
    output[n] = sum;
  }
  return output;
}

}  // namespace kcf_dpd_tb
