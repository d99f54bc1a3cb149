#pragma once

#include <algorithm>
#include <array>
#include <climits>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "sl_harness.h"
#include "sl_model.h"

namespace sl {

// RANDOM NUMBERS
inline uint64_t mix(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

struct Random {
  uint64_t state;
  explicit Random(uint64_t seed) : state(seed) {}
  uint64_t next() { return state = mix(state); }
  int range(int lo, int hi) { return lo + static_cast<int>(next() % uint64_t(hi - lo + 1)); }
};

// SYNTHETIC SHOWERS
// Each tile gets at most one shower, centred on a random cell, falling off
// by two exponent steps per cell of Manhattan distance, over a noise floor.
inline uint8_t shower_code(uint64_t seed, int s, int channel, int saturate_per_mille, int empty_per_mille) {
  uint64_t h = mix(seed ^ (uint64_t(s) * 0x100000001B3ull));
  if (static_cast<int>(h % 1000) < empty_per_mille) return 0;
  int tile = channel / 16;
  int y = (channel % 16) / 4;
  int x = channel % 4;
  uint64_t th = mix(h + tile * 7919);
  int noise = static_cast<int>(mix(th + channel) % 16);
  uint8_t floor_code = static_cast<uint8_t>(noise < 10 ? 0 : noise - 9);
  if (th % 10 < 3) return floor_code;
  int cy = static_cast<int>((th >> 8) % 4);
  int cx = static_cast<int>((th >> 12) % 4);
  int peak = 4 + static_cast<int>((th >> 16) % 11);
  int distance = std::abs(y - cy) + std::abs(x - cx);
  int exponent = peak - 2 * distance;
  if (exponent <= 0) return floor_code;
  if (static_cast<int>((th >> 24) % 1000) < saturate_per_mille && distance == 0) return 0xFF;
  int mantissa = static_cast<int>(mix(th ^ channel) % 16);
  return static_cast<uint8_t>((std::min(exponent, 15) << 4) | mantissa);
}

// Words of recent sender crossings are kept, because the model and its
// variants ask for the same word many times.
struct ShowerCache {
  static constexpr int kSize = 1 << 14;
  std::vector<int> crossing = std::vector<int>(kSize, INT_MIN);
  std::vector<std::array<uint32_t, kLinks>> words = std::vector<std::array<uint32_t, kLinks>>(kSize);
};

inline std::function<uint32_t(int, int)> showers(uint64_t seed, int saturate_per_mille = 0, int empty_per_mille = 20) {
  auto cache = std::make_shared<ShowerCache>();
  return [=](int s, int link) {
    int slot = s & (ShowerCache::kSize - 1);
    if (cache->crossing[slot] != s) {
      for (int l = 0; l < kLinks; l++) {
        uint32_t word = 0;
        for (int b = 0; b < 4; b++)
          word |= uint32_t(shower_code(seed, s, 4 * l + b, saturate_per_mille, empty_per_mille)) << (8 * b);
        cache->words[slot][l] = word;
      }
      cache->crossing[slot] = s;
    }
    return cache->words[slot][link];
  };
}

// WEIGHTS AND CONFIGURATION
inline Weights random_weights(uint64_t seed, int conv_span = 31, int dense_span = 31) {
  Random random(seed);
  Weights weights;
  for (auto& tile : weights.conv)
    for (auto& filter : tile)
      for (auto& row : filter)
        for (auto& w : row) w = static_cast<int8_t>(random.range(-conv_span, conv_span));
  for (auto& latent : weights.dense)
    for (auto& w : latent) w = static_cast<int8_t>(random.range(-dense_span, dense_span));
  return weights;
}

inline FrameConfig random_config(uint64_t seed) {
  Random random(seed);
  FrameConfig config;
  config.norm_scale = 7;
  config.conv_shift = 5;
  config.dense_shift = 7;
  for (auto& b : config.conv_bias) b = static_cast<int16_t>(random.range(-400, 400));
  for (auto& b : config.dense_bias) b = static_cast<int16_t>(random.range(-3000, 3000));
  for (auto& r : config.latent_ref) r = static_cast<uint16_t>(random.range(0, 200));
  config.threshold = 900;
  return config;
}

struct Setup {
  int latency = 16;
  int align = 8;
  int orbit_len = 64;
  FrameConfig config;
  Weights weights;
  bool registers = true;      // write the timing and scale registers before the commit
  bool biases = false;        // write thresholds, biases and references too
  bool early_start = true;    // bring the first window forward with an ORBIT_START
  int start = 60;
};

inline std::vector<uint8_t> le16(int value) { return {static_cast<uint8_t>(value), static_cast<uint8_t>(value >> 8)}; }

inline void backdoor_weights(Segment& seg, int crossing, int bank, const Weights& weights) {
  BackdoorWrite write;
  write.crossing = crossing;
  write.bank = bank;
  auto words = bank_words(weights);
  for (int w = 0; w < kBankWords; w++) write.words.push_back({w, words[w]});
  seg.stim.backdoor.push_back(write);
}

inline void write_config(Segment& seg, int crossing, const Setup& setup) {
  const FrameConfig& c = setup.config;
  seg.write(crossing, 0x0010,
            {static_cast<uint8_t>(setup.latency), static_cast<uint8_t>(setup.align),
             static_cast<uint8_t>(setup.orbit_len & 0xFF), static_cast<uint8_t>(setup.orbit_len >> 8),
             static_cast<uint8_t>(c.norm_scale), static_cast<uint8_t>(c.conv_shift), static_cast<uint8_t>(c.dense_shift)});
  if (!setup.biases) return;
  seg.write(crossing, 0x0018, le16(c.threshold));
  std::vector<uint8_t> bytes;
  for (int16_t b : c.conv_bias) {
    auto pair = le16(b);
    bytes.insert(bytes.end(), pair.begin(), pair.end());
  }
  seg.write(crossing, 0x0020, bytes);
  bytes.clear();
  for (int16_t b : c.dense_bias) {
    auto pair = le16(b);
    bytes.insert(bytes.end(), pair.begin(), pair.end());
  }
  for (uint16_t r : c.latent_ref) {
    auto pair = le16(r);
    bytes.insert(bytes.end(), pair.begin(), pair.end());
  }
  seg.write(crossing, 0x0050, bytes);
}

inline int landing_hi(const Segment& seg, int op) {
  const I2cOp& o = seg.i2c.ops()[op];
  return crossing_of(seg.i2c.bytes()[o.last_byte].fall[8] + kLandMargin);
}

// Load registers and weights, commit, and return the first crossing from
// which every lane is locked under the new set.
inline int standard_setup(Segment& seg, const Setup& setup) {
  backdoor_weights(seg, setup.start, 1, setup.weights);
  if (setup.registers) write_config(seg, setup.start, setup);
  int commit = seg.write(setup.start, 0x0002, {0x01});
  int landed = landing_hi(seg, commit);
  if (setup.early_start) seg.set_fcmd(landed + 40, kFcmdOrbitStart);
  Model preview = seg.preview();
  if (std::getenv("SL_DEBUG")) {
    for (const std::string& problem : preview.problems()) printf("problem: %s\n", problem.c_str());
    for (const CommitRecord& rec : preview.commits())
      printf("commit landed %d..%d armed %d..%d window %d boundary %d first %d pending end %d..%d\n", rec.landed_lo,
             rec.landed_hi, rec.armed_lo, rec.armed_hi, rec.window, rec.boundary, rec.first, rec.pending_end_lo,
             rec.pending_end_hi);
    printf("commit write landed by %d, crossings %d\n", landed, preview.timebase_size());
  }
  if (preview.commits().empty() || preview.commits()[0].first < 0) return -1;
  const CommitRecord& rec = preview.commits()[0];
  return rec.first + 2 * setup.orbit_len + 24;
}

inline void clear_all(Segment& seg, int crossing) { seg.write(crossing, 0x0002, {0x06}); }

// COMMIT PLACEMENT
struct CommitSearch {
  int span = 400;  // crossings tried from the first one
  int step = 4;
  int commits = 0;  // commits the preview must hold, 0 for any number
  std::function<void(Segment&)> follow;  // transfers queued behind the COMMIT on every trial
  // Further condition on a trial, given its preview and the op of its COMMIT
  std::function<bool(const Segment&, const Model&, int)> accept;
};

// The COMMIT write starts at the first crossing tried at which the model can
// tell every outcome whatever the landing crossings, and the trial meets the
// search. The record is the preview's last commit, and its window stays -1
// when no crossing works.
inline CommitRecord place_commit(Segment& seg, int from, const CommitSearch& search = {}, int* op = nullptr) {
  for (int start = from; start < from + search.span; start += search.step) {
    Segment trial = seg;
    int commit = trial.write(start, 0x0002, {0x01});
    if (search.follow) search.follow(trial);
    Model preview = trial.preview();
    if (!preview.problems().empty() || preview.commits().empty()) continue;
    if (search.commits > 0 && static_cast<int>(preview.commits().size()) != search.commits) continue;
    if (search.accept && !search.accept(trial, preview, commit)) continue;
    seg = trial;
    if (op) *op = commit;
    return preview.commits().back();
  }
  return CommitRecord{};
}

inline std::array<LinkSetup, kLinks> mixed_links(uint64_t seed, int max_delay) {
  Random random(seed);
  std::array<LinkSetup, kLinks> links{};
  for (int l = 0; l < kLinks; l++) {
    links[l].delay = random.range(0, max_delay);
    links[l].offset = random.range(0, 31);
    links[l].strobe_cycle = random.range(0, 10);
  }
  return links;
}

inline int find_bx(const Model& model, int from, int bx) {
  for (int x = std::max(0, from); x < model.timebase_size(); x++) {
    if (model.timebase(x).bx == bx) return x;
  }
  return -1;
}

}  // namespace sl
