// Noise-only false-alarm rate

#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

namespace {

constexpr const char* kLimitsFile = "dv/tests/cases/false_alarm_limits.txt";
constexpr uint64_t kServeEvery = 3000;
constexpr uint64_t kNoiseSeed = 29;

struct RunShape {
  int carriers = 0;
  int slots = 0;
  int r = 0;
  int nmd = 0;
  int xi_cuw = 0;
  int gain = 0;
};

struct Limit {
  int xi_cpre = 0;
  int carrier[2] = {0, 0};
  double rate = 0;
  double rate_low = 0;
  double rate_high = 0;
  unsigned count_low = 0;
  unsigned count_high = 0;
};

// Read the limits that the model's Monte Carlo wrote; any line it cannot parse is an error
bool read_limits(RunShape& shape, std::vector<Limit>& limits) {
  FILE* file = std::fopen(kLimitsFile, "r");
  if (!file) {
    error("cannot open %s", kLimitsFile);
    return false;
  }
  bool ok = true;
  bool have_shape = false;
  char line[512];
  while (std::fgets(line, sizeof line, file)) {
    std::string text(line);
    while (!text.empty() && (text.back() == '\n' || text.back() == '\r')) text.pop_back();
    if (text.empty() || text[0] == '#') continue;
    Limit l;
    if (std::sscanf(text.c_str(), "run carriers %d slots %d r %d nmd %d xi_cuw %d gain %d",
                    &shape.carriers, &shape.slots, &shape.r, &shape.nmd, &shape.xi_cuw,
                    &shape.gain) == 6) {
      have_shape = true;
    } else if (std::sscanf(text.c_str(),
                           "threshold xi_cpre %d carriers %d %d rate %lf rate_low %lf rate_high "
                           "%lf count_low %u count_high %u",
                           &l.xi_cpre, &l.carrier[0], &l.carrier[1], &l.rate, &l.rate_low,
                           &l.rate_high, &l.count_low, &l.count_high) == 8) {
      limits.push_back(l);
    } else {
      error("%s: unparsed line '%s'", kLimitsFile, text.c_str());
      ok = false;
    }
  }
  std::fclose(file);
  if (!have_shape) error("%s: no run line", kLimitsFile);
  return ok && have_shape;
}

}  // namespace

TB_TEST(false_alarm, 2500000) {
  RunShape shape;
  std::vector<Limit> limits;
  if (!read_limits(shape, limits)) fatal("false-alarm limits not available");
  if (!expect(limits.size() >= 3, "%zu thresholds in the limits, 3 needed", limits.size())) return;

  // Configure noise-only carriers, two at each threshold
  setup_block(env, 16, 1);
  std::vector<Lane> lanes(static_cast<size_t>(shape.carriers));
  for (int c = 0; c < shape.carriers; ++c) {
    Lane& lane = lanes[static_cast<size_t>(c)];
    lane.carrier = c;
    lane.cfg = fast_config(shape.r, shape.nmd);
    lane.cfg.xi_cuw = static_cast<uint8_t>(shape.xi_cuw);
    lane.cfg.agc_gain_init = static_cast<uint16_t>(shape.gain);
    for (const Limit& l : limits) {
      if (l.carrier[0] != c && l.carrier[1] != c) continue;
      lane.cfg.xi_cpre = static_cast<uint8_t>(l.xi_cpre);
    }
  }
  start_lanes(env, lanes, static_cast<uint32_t>(shape.slots), kNoiseSeed);

  // Stream the noise, let the last search finish, then stop so that every context ends
  env.drain(kServeEvery);
  env.run(word_cycles(env, lanes[0].cfg) / 4 + 20000, kServeEvery);
  env.set_ctrl(false, true);
  env.run(8000, kServeEvery);
  env.ring.service();
  info("traffic done");

  // Count each carrier's candidates from its counters, then check each threshold
  std::vector<uint32_t> seen(static_cast<size_t>(shape.carriers), 0);
  for (int c = 0; c < shape.carriers; ++c) {
    seen[static_cast<size_t>(c)] = env.read_carrier(c, reg::kDetects) +
                                   env.read_carrier(c, reg::kMdps) +
                                   env.read_carrier(c, reg::kRejects) +
                                   env.read_carrier(c, reg::kDroppedCands);
  }
  std::vector<uint32_t> predicted(static_cast<size_t>(shape.carriers), 0);
  for (const nd::JobRecord& job : env.model.jobs) {
    if (job.carrier >= shape.carriers) continue;
    predicted[static_cast<size_t>(job.carrier)] +=
        static_cast<uint32_t>(job.peaks.released.size()) + job.peaks.dropped;
  }
  const int jobs = shape.slots - 2;
  for (const Limit& l : limits) {
    const uint32_t count = seen[static_cast<size_t>(l.carrier[0])] +
                           seen[static_cast<size_t>(l.carrier[1])];
    info("XI_CPRE 0x%02x: the model predicts %u candidates on the same samples", l.xi_cpre,
         predicted[static_cast<size_t>(l.carrier[0])] +
             predicted[static_cast<size_t>(l.carrier[1])]);
    const double rate = static_cast<double>(count) / (2.0 * jobs);
    info("XI_CPRE 0x%02x: %u candidates on carriers %d and %d, %.3f per job and carrier "
         "(model %.3f in [%.3f, %.3f]), run limits %u to %u",
         l.xi_cpre, count, l.carrier[0], l.carrier[1], rate, l.rate, l.rate_low, l.rate_high,
         l.count_low, l.count_high);
    expect(count >= l.count_low && count <= l.count_high,
           "XI_CPRE 0x%02x: %u candidates outside the model's limits %u to %u", l.xi_cpre, count,
           l.count_low, l.count_high);
  }
  expect(env.ring.seen.empty(), "%zu reports in a noise-only run", env.ring.seen.size());
  env.check_counters();
}
