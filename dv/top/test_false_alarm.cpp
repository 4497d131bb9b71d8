// Noise-only false-alarm rate

#include <cctype>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

namespace {

constexpr const char* kLimitsFile = "dv/tests/cases/false_alarm_limits.txt";
constexpr uint64_t kNoiseSeed = 29;

struct RunShape {
  int carriers = 0;
  int slots = 0;
  int r = 0;
  int nmd = 0;
  int xi_cuw = 0;
  int xi_ver = -1;  // XI_VER of every carrier, or each carrier's XI_CPRE when absent
  int gain = 0;
};

struct Limit {
  int xi_cpre = 0;
  int xi_ver = -1;
  int carrier[2] = {0, 0};
  double rate = 0;
  double rate_low = 0;
  double rate_high = 0;
  unsigned count_low = 0;
  unsigned count_high = 0;
};

// Split a line into words
std::vector<std::string> words_of(const std::string& text) {
  std::vector<std::string> words;
  size_t i = 0;
  while (i < text.size()) {
    while (i < text.size() && std::isspace(static_cast<unsigned char>(text[i]))) ++i;
    size_t start = i;
    while (i < text.size() && !std::isspace(static_cast<unsigned char>(text[i]))) ++i;
    if (i > start) words.push_back(text.substr(start, i - start));
  }
  return words;
}

// Whole-word number, false on anything else
bool to_int(const std::string& word, int& value) {
  char* end = nullptr;
  long v = std::strtol(word.c_str(), &end, 0);
  if (word.empty() || *end) return false;
  value = static_cast<int>(v);
  return true;
}

bool to_double(const std::string& word, double& value) {
  char* end = nullptr;
  value = std::strtod(word.c_str(), &end);
  return !word.empty() && !*end;
}

// Key and value pairs after the line's first word; every key must be known and given once,
// and the required ones must all be there
bool parse_run(const std::vector<std::string>& w, RunShape& shape) {
  std::map<std::string, int*> keys = {{"carriers", &shape.carriers}, {"slots", &shape.slots},
                                      {"r", &shape.r},               {"nmd", &shape.nmd},
                                      {"xi_cuw", &shape.xi_cuw},     {"xi_ver", &shape.xi_ver},
                                      {"gain", &shape.gain}};
  std::set<std::string> seen;
  if (w.size() % 2 != 1) return false;
  for (size_t i = 1; i + 1 < w.size(); i += 2) {
    auto it = keys.find(w[i]);
    if (it == keys.end() || !seen.insert(w[i]).second || !to_int(w[i + 1], *it->second))
      return false;
  }
  for (const char* need : {"carriers", "slots", "r", "nmd", "xi_cuw", "gain"})
    if (!seen.count(need)) return false;
  return true;
}

bool parse_threshold(const std::vector<std::string>& w, Limit& l) {
  std::set<std::string> seen;
  for (size_t i = 1; i < w.size();) {
    const std::string& key = w[i];
    if (!seen.insert(key).second) return false;
    bool ok = false;
    if (key == "carriers" && i + 2 < w.size()) {
      ok = to_int(w[i + 1], l.carrier[0]) && to_int(w[i + 2], l.carrier[1]);
      i += 3;
    } else if (i + 1 < w.size()) {
      int count = 0;
      if (key == "xi_cpre") ok = to_int(w[i + 1], l.xi_cpre);
      else if (key == "xi_ver") ok = to_int(w[i + 1], l.xi_ver);
      else if (key == "rate") ok = to_double(w[i + 1], l.rate);
      else if (key == "rate_low") ok = to_double(w[i + 1], l.rate_low);
      else if (key == "rate_high") ok = to_double(w[i + 1], l.rate_high);
      else if (key == "count_low") ok = to_int(w[i + 1], count) && count >= 0;
      else if (key == "count_high") ok = to_int(w[i + 1], count) && count >= 0;
      if (key == "count_low") l.count_low = static_cast<unsigned>(count);
      if (key == "count_high") l.count_high = static_cast<unsigned>(count);
      i += 2;
    }
    if (!ok) return false;
  }
  for (const char* need : {"xi_cpre", "carriers", "rate", "rate_low", "rate_high", "count_low",
                           "count_high"})
    if (!seen.count(need)) return false;
  return true;
}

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
    std::vector<std::string> w = words_of(text);
    Limit l;
    if (!w.empty() && w[0] == "run" && !have_shape && parse_run(w, shape)) {
      have_shape = true;
    } else if (!w.empty() && w[0] == "threshold" && parse_threshold(w, l)) {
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
      int xi_ver = l.xi_ver >= 0 ? l.xi_ver : shape.xi_ver >= 0 ? shape.xi_ver : l.xi_cpre;
      lane.cfg.xi_ver = static_cast<uint8_t>(xi_ver);
    }
  }
  start_lanes(env, lanes, static_cast<uint32_t>(shape.slots), kNoiseSeed);

  // Stream the noise, let the last search finish, then stop so that every context ends
  run_lanes(env, lanes);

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
    info("XI_CPRE 0x%02x XI_VER 0x%02x: %u candidates on carriers %d and %d, %.3f per job and "
         "carrier (model %.3f in [%.3f, %.3f]), run limits %u to %u",
         l.xi_cpre, env.cfg[l.carrier[0]].xi_ver, count, l.carrier[0], l.carrier[1], rate, l.rate,
         l.rate_low, l.rate_high, l.count_low, l.count_high);
    expect(count >= l.count_low && count <= l.count_high,
           "XI_CPRE 0x%02x: %u candidates outside the model's limits %u to %u", l.xi_cpre, count,
           l.count_low, l.count_high);
  }
  expect(env.ring.seen.empty(), "%zu reports in a noise-only run", env.ring.seen.size());
  env.check_counters();
}
