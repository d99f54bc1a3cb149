#include <array>
#include <climits>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <dirent.h>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "sl_harness.h"
#include "sl_model.h"
#include "sl_setup.h"
#include "verilated.h"

using namespace sl;

namespace {

// TESTS
using TestFn = std::function<std::vector<Segment>(uint64_t)>;

// Read crossing of a data frame at or after a crossing: not a SYNC sender
// crossing and not next to an orbit edge.
int data_read(const Model& model, int from) {
  for (int r = from; r < model.timebase_size(); r++) {
    int s = r - model.timebase(r).align;
    const Crossing& c = model.timebase(s);
    if (!c.sync && c.bx > 2 && c.bx < c.orbit_len - 3 && model.timebase(r).weight_set >= 0 && !model.timebase(r).reload)
      return r;
  }
  return -1;
}

void add_flip(Segment& seg, int read, int lane, int mac_cycle, int bit) { seg.stim.flips.push_back({read, lane, mac_cycle, bit}); }

Setup random_setup(uint64_t seed, int latency, int align, int orbit_len) {
  Setup setup;
  setup.latency = latency;
  setup.align = align;
  setup.orbit_len = orbit_len;
  setup.weights = random_weights(seed);
  setup.config = random_config(seed + 1);
  return setup;
}

std::vector<Segment> test_smoke(uint64_t seed) {
  Segment seg;
  Setup setup = random_setup(seed, 12, 4, 64);
  seg.stim.links = mixed_links(seed + 2, 3);
  seg.stim.data = showers(seed + 3);
  int steady = standard_setup(seg, setup);
  int op = seg.read(steady, 0x0000, 2);
  seg.stim.crossings = seg.op_done(op) + 20;
  return {seg};
}

// Use case 1: traffic with a lane realignment, early and late ORBIT_START
// codes and ring repairs, every frame checked at its crossing.
std::vector<Segment> use_case_1(uint64_t seed, int latency, int align, int max_delay) {
  Segment seg;
  Setup setup = random_setup(seed, latency, align, 64);
  seg.stim.links = mixed_links(seed + 2, max_delay);
  seg.stim.data = showers(seed + 3, 2, 20);
  int steady = standard_setup(seg, setup);
  clear_all(seg, steady);
  int traffic = seg.op_done(static_cast<int>(seg.i2c.ops().size()) - 1) + 10;

  int realign = seg.write(traffic + 200, 0x0102, {0x20});
  seg.free_write_op = realign;
  Model preview = seg.preview();
  int early = find_bx(preview, seg.op_done(realign) + 300, 20);
  seg.set_fcmd(early, kFcmdOrbitStart);
  preview = seg.preview();
  int late = find_bx(preview, early + 400, 0);
  seg.set_fcmd(late, kFcmdOrbitStart);
  preview = seg.preview();

  // Ring repairs: a dense weight bit, a convolution parity bit, a dense parity bit
  add_flip(seg, data_read(preview, traffic + 50), 14 * 3 + 2, 6, 3);
  add_flip(seg, data_read(preview, late + 200), 9 * 10 + 4, 1, 6);
  add_flip(seg, data_read(preview, late + 900), 14 * 7 + 5, 9, 6);

  int end = traffic + 10000;
  int op = seg.read(end - 2600, 0x0316, 18);  // counters 11 to 19
  op = seg.read(seg.op_done(op), 0x0110, 12);  // lane states
  seg.stim.crossings = std::max(end, seg.op_done(op) + 10);
  return {seg};
}

std::vector<Segment> test_uc1_l8(uint64_t seed) { return use_case_1(seed, 8, 3, 2); }
std::vector<Segment> test_uc1_l16(uint64_t seed) { return use_case_1(seed + 100, 16, 8, 7); }

// Fast-command corners: ORBIT_START one crossing early, single-bit and
// double-bit code errors, and one-sample transients removed by the vote.
std::vector<Segment> test_fast_commands(uint64_t seed) {
  Segment seg;
  Setup setup = random_setup(seed, 12, 4, 64);
  seg.stim.links = mixed_links(seed + 2, 3);
  seg.stim.data = showers(seed + 3);
  int steady = standard_setup(seg, setup);
  clear_all(seg, steady);
  int traffic = seg.op_done(static_cast<int>(seg.i2c.ops().size()) - 1) + 10;
  Model preview = seg.preview();
  int x = find_bx(preview, traffic, 62);       // one crossing early
  seg.set_fcmd(x, kFcmdOrbitStart);
  preview = seg.preview();
  x = find_bx(preview, x + 100, 63);
  seg.set_fcmd(x, kFcmdOrbitStart ^ 0x08);    // corrected, on time
  preview = seg.preview();
  x = find_bx(preview, x + 20, 30);
  seg.set_fcmd(x, kFcmdOrbitStart ^ 0x40);    // corrected, early: orbit error
  seg.set_fcmd(x + 10, kFcmdOrbitStart ^ 0x03);  // detected, ignored
  seg.set_fcmd(x + 20, 0x01);                 // corrected IDLE
  seg.set_fcmd(x + 30, 0x87 ^ 0x10);          // corrected to a reserved code
  seg.set_fcmd(x + 40, kFcmdCounterReset ^ 0x21);  // detected, orbit count kept
  seg.fcmd_transients.push_back({x + 50, 4, 0x1E});  // ORBIT_START in one sample only
  seg.fcmd_transients.push_back({x + 60, 6, 0xFF});
  preview = seg.preview();
  int y = find_bx(preview, x + 70, 63);
  seg.set_fcmd(y, kFcmdOrbitStart);
  seg.fcmd_transients.push_back({y, 5, 0x80});  // one bad sample of a good code
  int op = seg.read(y + 40, 0x0318, 6);         // counters 12 to 14
  op = seg.read(seg.op_done(op), 0x0140, 5);    // BX and orbit count
  seg.stim.crossings = seg.op_done(op) + 10;
  return {seg};
}

// Input corners: all-zero sums, saturated channels, a bunch-marker glitch
std::vector<Segment> test_inputs(uint64_t seed) {
  Segment seg;
  Setup setup = random_setup(seed, 10, 5, 64);
  setup.config.norm_scale = 10;
  seg.stim.links = mixed_links(seed + 2, 4);
  seg.stim.data = showers(seed + 3, 300, 150);
  int steady = standard_setup(seg, setup);
  clear_all(seg, steady);
  int traffic = seg.op_done(static_cast<int>(seg.i2c.ops().size()) - 1) + 10;
  seg.marker_glitches.push_back({traffic + 20, 6});
  int op = seg.read(traffic + 700, 0x0326, 2);  // counter 19
  seg.stim.crossings = seg.op_done(op) + 10;
  return {seg};
}

// Link corners: single lost and extra strobes, data transients, a missing
// SYNC once and twice, and a link that stops mid-orbit and comes back.
std::vector<Segment> test_lock_loss(uint64_t seed) {
  Segment seg;
  Setup setup = random_setup(seed, 12, 5, 64);
  seg.stim.links = mixed_links(seed + 2, 4);
  for (int l : {1, 4, 7}) seg.stim.links[l].strobe_cycle = 2 + l % 3;
  seg.stim.data = showers(seed + 3);
  int steady = standard_setup(seg, setup);
  clear_all(seg, steady);
  int traffic = seg.op_done(static_cast<int>(seg.i2c.ops().size()) - 1) + 10;
  Model preview = seg.preview();
  auto fault = [&](int crossing, int link, LinkFaultKind kind, int arg = 0, int bit = 0) {
    seg.stim.link_faults.push_back({crossing, link, kind, arg, bit});
  };
  fault(traffic + 10, 1, LinkFaultKind::kLostStrobe);
  fault(traffic + 30, 4, LinkFaultKind::kExtraStrobe, 9);
  fault(traffic + 40, 7, LinkFaultKind::kDataTransient, 2, 13);
  fault(traffic + 41, 7, LinkFaultKind::kDataTransient, 1, 31);
  int sync = find_bx(preview, traffic + 60, 63);
  fault(sync, 2, LinkFaultKind::kBadSync);                 // one miss, tolerated
  int sync2 = find_bx(preview, sync + 200, 63);
  fault(sync2, 3, LinkFaultKind::kBadSync);
  fault(sync2 + 64, 3, LinkFaultKind::kBadSync);            // second miss drops lock
  int stop = find_bx(preview, sync2 + 300, 30);
  fault(stop, 4, LinkFaultKind::kStop, 5);                  // mid-orbit, two or more misses
  int op = seg.read(stop + 400, 0x031E, 4);                 // counters 15 and 16
  op = seg.read(seg.op_done(op), 0x0110, 12);
  seg.stim.crossings = seg.op_done(op) + 10;
  return {seg};
}

std::vector<Segment> orbit_length(uint64_t seed, int orbit_len, bool early) {
  Segment seg;
  Setup setup = random_setup(seed, 16, 8, orbit_len);
  setup.early_start = early;
  seg.stim.links = mixed_links(seed + 2, 6);
  seg.stim.data = showers(seed + 3);
  int steady = standard_setup(seg, setup);
  Model preview = seg.preview();
  int last = find_bx(preview, steady, orbit_len - 1);
  int op = seg.read(last + 30, 0x0148, 4);   // active latency, align, orbit length
  seg.stim.crossings = std::max(seg.op_done(op), last + 200) + 10;
  return {seg};
}

std::vector<Segment> test_orbit_3564(uint64_t seed) { return orbit_length(seed, 3564, false); }
std::vector<Segment> test_orbit_4081(uint64_t seed) { return orbit_length(seed, 4081, true); }
std::vector<Segment> test_orbit_min(uint64_t seed) { return orbit_length(seed, 64, true); }

// Resets in mid-traffic, each followed by an access on every port in the
// first cycle after it ends.
std::vector<Segment> test_reset_rst_n(uint64_t seed) {
  Segment first;
  Setup setup = random_setup(seed, 12, 4, 64);
  first.stim.links = mixed_links(seed + 2, 3);
  first.stim.data = showers(seed + 3);
  int steady = standard_setup(first, setup);
  first.stim.crossings = steady + 150;
  first.end_cycle = 4;

  Segment second;
  second.reset_low = 25;
  second.first_cycle_access = true;
  second.stim.links = first.stim.links;
  second.stim.data = first.stim.data;
  int op = second.read(-2, 0x0000, 2);  // starts in the release cycle
  op = second.read(0, 0x0010, 7);
  op = second.read(0, 0x0148, 4);
  setup.weights = random_weights(seed + 7);
  setup.start = second.op_done(op);
  int again = standard_setup(second, setup);
  second.stim.crossings = again + 150;
  return {first, second};
}

std::vector<Segment> test_reset_link(uint64_t seed) {
  Segment seg;
  Setup setup = random_setup(seed, 12, 4, 64);
  seg.stim.links = mixed_links(seed + 2, 3);
  seg.stim.links[6] = {2, 9, 0};  // strobe in cycle 0, two crossings of delay
  seg.stim.data = showers(seed + 3);
  int steady = standard_setup(seg, setup);
  clear_all(seg, steady);
  int traffic = seg.op_done(static_cast<int>(seg.i2c.ops().size()) - 1) + 10;
  Model preview = seg.preview();
  // LINK_RESET in the crossing after a SYNC, so that lane 6 sees its SYNC word
  // in cycle 0 of the first crossing after the code
  int sync = find_bx(preview, traffic, 63);
  seg.set_fcmd(sync + 1, kFcmdLinkReset);
  seg.set_fcmd(sync + 2, kFcmdCounterReset);
  int op = seg.read(sync + 2, 0x0110, 12);
  op = seg.read(seg.op_done(op), 0x031E, 2);  // lock losses stay at zero
  op = seg.read(seg.op_done(op), 0x0116, 1);  // lane 6 relocked a single orbit after the reset
  op = seg.read(std::max(seg.op_done(op), sync + 72), 0x0110, 12);  // every lane after the first relocks
  seg.stim.crossings = seg.op_done(op) + 10;
  return {seg};
}

std::vector<Segment> test_reset_counter(uint64_t seed) {
  Segment seg;
  Setup setup = random_setup(seed, 12, 4, 64);
  seg.stim.links = mixed_links(seed + 2, 3);
  seg.stim.data = showers(seed + 3);
  int steady = standard_setup(seg, setup);
  Model preview = seg.preview();
  int x = find_bx(preview, steady + 100, 20);
  seg.set_fcmd(x, kFcmdCounterReset);
  seg.set_fcmd(x + 1, kFcmdOrbitStart);  // one crossing after, an orbit error
  int op = seg.read(x + 1, 0x0142, 3);   // starts in the first crossing after the code
  seg.stim.crossings = seg.op_done(op) + 10;
  return {seg};
}

// Use case 4: new weights and registers over I2C mid-run, applied whole at
// the next orbit boundary, and shadow writes refused while pending. The orbit
// is long so that the commit stays pending through two refused writes.
std::vector<Segment> use_case_4(uint64_t seed, int i2c_words) {
  Segment seg;
  Setup setup = random_setup(seed, 14, 6, 3564);
  seg.stim.links = mixed_links(seed + 2, 5);
  seg.stim.data = showers(seed + 3);
  int steady = standard_setup(seg, setup);
  clear_all(seg, steady);
  Model preview = seg.preview();

  // New set: the first words over the window, the rest by backdoor
  Weights next = random_weights(seed + 50, 20, 25);
  auto words = bank_words(next);
  int at = seg.op_done(static_cast<int>(seg.i2c.ops().size()) - 1);
  int shadow = preview.timebase(at).active_bank ? 0 : 1;
  BackdoorWrite rest;
  rest.crossing = at;
  rest.bank = shadow;
  for (int w = i2c_words; w < kBankWords; w++) rest.words.push_back({w, words[w]});
  seg.stim.backdoor.push_back(rest);
  for (int w = 0; w < i2c_words; w++) {
    std::vector<uint8_t> bytes;
    for (int b = 0; b < 8; b++) bytes.push_back(static_cast<uint8_t>(words[w] >> (8 * b)));
    int address = shadow * 256 + w;
    bytes.push_back(static_cast<uint8_t>(address));
    bytes.push_back(static_cast<uint8_t>(address >> 8));
    bytes.push_back(0x01);
    int op = seg.write(at, 0x0200, bytes);
    seg.window_checks.push_back(op);
    at = seg.op_done(op);
  }
  // A write to the active bank is refused
  int op = seg.write(at, 0x0208, {0x00, static_cast<uint8_t>(1 - shadow), 0x01});
  op = seg.read(seg.op_done(op), 0x020B, 1);

  // New registers
  Setup next_setup = random_setup(seed + 60, 10, 4, 100);
  next_setup.config.norm_scale = 9;
  write_config(seg, seg.op_done(op), next_setup);
  seg.write(0, 0x0018, le16(next_setup.config.threshold));
  std::vector<uint8_t> bias;
  for (int i = 0; i < 6; i++) {
    auto pair = le16(next_setup.config.conv_bias[i]);
    bias.insert(bias.end(), pair.begin(), pair.end());
  }
  op = seg.write(0, 0x0020, bias);

  // The commit lands just after this orbit's window crossing
  CommitSearch search;
  search.span = 4000;
  search.step = 25;
  search.commits = 2;
  search.accept = [](const Segment& trial, const Model& preview, int commit) {
    return preview.commits().back().window > landing_hi(trial, commit) + 3200;
  };
  int commit = -1;
  if (place_commit(seg, seg.op_done(op), search, &commit).window < 0) return {};

  // Refused while pending: a shadow register and a second commit
  op = seg.write(landing_hi(seg, commit) + 1, 0x0016, {0x03});
  op = seg.write(0, 0x0002, {0x01});
  preview = seg.preview();
  const CommitRecord& rec = preview.commits().back();
  if (rec.window < 0 || landing_hi(seg, op) >= rec.window) return {};
  int after = std::max(seg.op_done(op), rec.pending_end_hi + 2);
  op = seg.read(after, 0x0003, 3);
  op = seg.read(seg.op_done(op), 0x0010, 7);
  op = seg.read(seg.op_done(op), 0x0148, 4);
  seg.stim.crossings = seg.op_done(op) + 20;
  return {seg};
}

std::vector<Segment> test_uc4(uint64_t seed) { return use_case_4(seed, 2); }
std::vector<Segment> test_uc4_full(uint64_t seed) { return use_case_4(seed, kBankWords); }

// WEIGHT COMMITS AND UPSETS
int last_op(const Segment& seg) { return static_cast<int>(seg.i2c.ops().size()) - 1; }

int shadow_bank(const Segment& seg, int crossing) { return seg.preview().timebase(crossing).active_bank ? 0 : 1; }

std::vector<Segment> unbuilt(const char* why) {
  printf("  %s\n", why);
  return {};
}

CommitRecord commit_weights(Segment& seg, int crossing, const Weights& weights) {
  backdoor_weights(seg, crossing, shadow_bank(seg, crossing), weights);
  return place_commit(seg, crossing);
}

std::vector<uint8_t> window_write(int address, uint64_t word) {
  std::vector<uint8_t> bytes;
  for (int b = 0; b < 8; b++) bytes.push_back(static_cast<uint8_t>(word >> (8 * b)));
  bytes.push_back(static_cast<uint8_t>(address));
  bytes.push_back(static_cast<uint8_t>(address >> 8));
  bytes.push_back(0x01);
  return bytes;
}

int window_read(Segment& seg, int crossing, int address) {
  int op = seg.write(crossing, 0x0208, {static_cast<uint8_t>(address), static_cast<uint8_t>(address >> 8), 0x02});
  return seg.read(seg.op_done(op), 0x0200, 12);
}

Segment traffic_setup(uint64_t seed, Setup& setup, int* traffic) {
  Segment seg;
  setup = random_setup(seed, 12, 4, 128);
  seg.stim.links = mixed_links(seed + 2, 3);
  seg.stim.data = showers(seed + 3);
  int steady = standard_setup(seg, setup);
  clear_all(seg, steady);
  *traffic = seg.op_done(last_op(seg)) + 10;
  return seg;
}

// Ring parity failures around three commits: in the swap's slot after the
// swap, in the first frame of the new set, in the slot before the swap's slot
// and in the swap's slot before the swap.
std::vector<Segment> test_ring_commit(uint64_t seed) {
  Setup setup;
  int at = 0;
  Segment seg = traffic_setup(seed, setup, &at);

  CommitRecord rec = commit_weights(seg, at, random_weights(seed + 20));
  if (rec.first < 0) return unbuilt("no commit placement found");
  add_flip(seg, rec.window - 3, 14 * 4 + 6, 8, 2);
  add_flip(seg, rec.first, 9 * 13 + 4, 2, 4);
  add_flip(seg, rec.first, 14 * 11 + 3, 6, 6);
  int op = seg.read(rec.pending_end_hi + 2, 0x0316, 2);  // counter 11

  rec = commit_weights(seg, seg.op_done(op) + 10, random_weights(seed + 21));
  if (rec.first < 0) return unbuilt("no commit placement found");
  add_flip(seg, rec.window - 4, 14 * 8 + 1, 7, 3);
  op = seg.read(rec.pending_end_hi + 2, 0x0316, 2);

  rec = commit_weights(seg, seg.op_done(op) + 10, random_weights(seed + 22));
  if (rec.first < 0) return unbuilt("no commit placement found");
  add_flip(seg, rec.window - 2, 9 * 20 + 7, 1, 0);
  op = seg.read(rec.pending_end_hi + 2, 0x0316, 2);
  seg.stim.crossings = seg.op_done(op) + 10;
  return {seg};
}

// Ring parity failures whose repairs are read from cycle 8 of the crossing
// before the swap to cycle 4 of the swap's crossing. The repairs read after
// the swap are still delivered into a slot of the old set.
std::vector<Segment> test_ring_swap(uint64_t seed) {
  Setup setup;
  int at = 0;
  Segment seg = traffic_setup(seed, setup, &at);

  CommitRecord rec = commit_weights(seg, at, random_weights(seed + 25));
  if (rec.first < 0) return unbuilt("no commit placement found");
  for (int mac = 4; mac < 11; mac++) {
    if (mac == 9) {
      add_flip(seg, rec.window - 4, 14 * 4 + 6, 9, 2);
    } else {
      add_flip(seg, rec.window - 4, 14 * (mac + 2) + mac, mac, mac % 7);
    }
  }
  add_flip(seg, rec.window - 2, 9 * 21 + 3, 0, 5);
  int op = seg.read(rec.pending_end_hi + 2, 0x0316, 2);  // counter 11

  rec = commit_weights(seg, seg.op_done(op) + 10, random_weights(seed + 26));
  if (rec.first < 0) return unbuilt("no commit placement found");
  add_flip(seg, rec.window - 4, 14 * 4 + 6, 9, 2);
  add_flip(seg, rec.window - 4, 14 * 13 + 2, 10, 6);
  op = seg.read(rec.pending_end_hi + 2, 0x0316, 2);
  seg.stim.crossings = seg.op_done(op) + 10;
  return {seg};
}

// Single SRAM errors during traffic, in a data bit and a check bit of the
// active bank and a data bit of the shadow bank. Each word still holds its
// error in the crossing before the earliest write-back the model allows and
// is corrected from the latest one on, and each error is counted once.
std::vector<Segment> test_sram_scrub(uint64_t seed) {
  Setup setup;
  int at = 0;
  Segment seg = traffic_setup(seed, setup, &at);
  int active = 1 - shadow_bank(seg, at);
  auto words = bank_words(setup.weights);
  Random random(seed + 30);
  int a = random.range(0, 100);
  int b = random.range(101, 200);
  int c = random.range(0, kBankWords - 1);
  seg.stim.sram_flips.push_back({at, active * 256 + a, random.range(0, 63)});
  seg.stim.sram_flips.push_back({at, active * 256 + b, 64 + random.range(0, 7)});
  seg.stim.sram_flips.push_back({at, (1 - active) * 256 + c, random.range(0, 63)});

  Model preview = seg.preview();
  int clean = at;
  for (const SramFlip& flip : seg.stim.sram_flips) {
    int lo = 0;
    int hi = 0;
    if (!preview.write_back(flip.address, flip.crossing, &lo, &hi)) return unbuilt("no write-back predicted");
    uint64_t word = words[flip.address & 0xFF];
    seg.sram_checks.push_back({std::max(at, lo - 1), flip.address, word, flip.bit});
    seg.sram_checks.push_back({hi, flip.address, word});
    clean = std::max(clean, hi);
  }
  int op = seg.read(clean, 0x030E, 4);  // counters 7 and 8
  op = window_read(seg, seg.op_done(op), (1 - active) * 256 + c);
  op = window_read(seg, seg.op_done(op), active * 256 + b);
  op = seg.read(seg.op_done(op), 0x030E, 4);
  seg.stim.crossings = seg.op_done(op) + 10;
  return {seg};
}

// A double error in the shadow bank refuses the next COMMIT with
// COMMIT_SRAM. A window read reports the error, a window write replaces the
// word and the same set then commits.
std::vector<Segment> test_commit_sram(uint64_t seed) {
  Setup setup;
  int at = 0;
  Segment seg = traffic_setup(seed, setup, &at);
  Weights next = random_weights(seed + 40);
  auto words = bank_words(next);
  int shadow = shadow_bank(seg, at);
  backdoor_weights(seg, at, shadow, next);
  Random random(seed + 41);
  int w = random.range(0, kBankWords - 1);
  int address = shadow * 256 + w;
  seg.stim.sram_flips.push_back({at + 1, address, random.range(0, 63)});
  seg.stim.sram_flips.push_back({at + 1, address, 64 + random.range(0, 7)});
  seg.write(at + 2, 0x0002, {0x01});
  CommitRecord rec = seg.preview().commits().back();
  if (!rec.refused) return unbuilt("the commit is not refused");

  int op = seg.read(rec.armed_hi + 2, 0x0003, 3);  // STATUS, COMMIT_STATE, ERROR
  op = seg.read(seg.op_done(op), 0x030E, 4);
  op = window_read(seg, seg.op_done(op), address);
  op = seg.write(seg.op_done(op), 0x0200, window_write(address, words[w]));
  seg.window_checks.push_back(op);
  op = seg.read(seg.op_done(op), 0x030E, 4);
  clear_all(seg, seg.op_done(op));

  CommitRecord again = place_commit(seg, seg.op_done(last_op(seg)));
  if (again.first < 0) return unbuilt("no placement found for the second commit");
  op = seg.read(again.pending_end_hi + 2, 0x0003, 3);
  op = seg.read(seg.op_done(op), 0x030E, 4);
  seg.stim.crossings = std::max(seg.op_done(op), again.first + 200) + 10;
  return {seg};
}

// A double error that appears in the shadow bank after the check and before
// the window makes the load fail in the slot that reads the word. Frames turn
// NOT_LOADED, ERROR shows LOAD_FAIL and shadow writes are taken again. The
// set, rewritten into both banks, then commits.
std::vector<Segment> test_load_fail(uint64_t seed) {
  Setup setup;
  int at = 0;
  Segment seg = traffic_setup(seed, setup, &at);
  Weights next = random_weights(seed + 50);
  int shadow = shadow_bank(seg, at);
  CommitRecord rec = commit_weights(seg, at, next);
  if (rec.window < 0 || rec.window - 2 <= rec.armed_hi) return unbuilt("no gap between check and window");

  Random random(seed + 51);
  int address = shadow * 256 + random.range(0, kBankWords - 1);
  int bit = random.range(0, 63);
  seg.stim.sram_flips.push_back({rec.window - 2, address, bit});
  seg.stim.sram_flips.push_back({rec.window - 2, address, (bit + 1 + random.range(0, 62)) % 64});
  rec = seg.preview().commits().back();
  if (rec.failed < 0) return unbuilt("the load does not fail");

  int shift = (setup.config.dense_shift + 1) & 0x0F;
  int op = seg.write(rec.failed + kLoadCrossings, 0x0016, {static_cast<uint8_t>(shift)});
  op = seg.read(seg.op_done(op), 0x0003, 3);
  op = seg.read(seg.op_done(op), 0x0016, 1);
  op = seg.read(seg.op_done(op), 0x030E, 4);

  int again_at = seg.op_done(op) + 5;
  backdoor_weights(seg, again_at, 0, next);
  backdoor_weights(seg, again_at, 1, next);
  CommitRecord again = place_commit(seg, again_at + 1);
  if (again.first < 0) return unbuilt("no placement found for the second commit");
  op = seg.read(again.pending_end_hi + 2, 0x0003, 3);
  seg.stim.crossings = std::max(seg.op_done(op), again.first + 200) + 10;
  return {seg};
}

// A COMMIT, then a window write, as the first I2C transfer after rst_n rises
// (the SRAM holds the zero words of its initialization), and a COMMIT landing
// next to the crossing after a LINK_RESET.
std::vector<Segment> test_reset_commit(uint64_t seed) {
  Setup setup;
  int at = 0;
  Segment first = traffic_setup(seed, setup, &at);
  backdoor_weights(first, at, shadow_bank(first, at), random_weights(seed + 60));
  place_commit(first, at);
  int commit = last_op(first);

  // The specification places the landing only between the last data bit and
  // the ACK, so the code goes where the target has just sampled that bit.
  const I2cByte& byte = first.i2c.bytes()[first.i2c.ops()[commit].data_byte];
  first.set_fcmd(crossing_of(byte.rise[7] + 30) - 1, kFcmdLinkReset);
  first.free_write_op = commit;
  CommitRecord rec = first.preview().commits().back();
  if (rec.first < 0) return unbuilt("no commit placement found");
  int op = first.read(rec.pending_end_hi + 2, 0x0003, 3);
  first.stim.crossings = std::max(first.op_done(op), rec.first + 200) + 10;
  first.end_cycle = 4;

  Segment second;
  second.reset_low = 25;
  second.first_cycle_access = true;
  second.stim.links = first.stim.links;
  second.stim.data = first.stim.data;
  second.write(-2, 0x0002, {0x01});  // starts in the release cycle
  if (second.preview().commits().empty()) return {};
  rec = second.preview().commits().back();
  if (rec.first < 0) return unbuilt("no commit placement found");
  op = second.read(rec.pending_end_hi + 2, 0x0003, 3);
  second.stim.crossings = std::max(second.op_done(op), rec.first + 200) + 10;
  second.end_cycle = 4;

  Segment third;
  third.reset_low = 25;
  third.first_cycle_access = true;
  third.stim.links = first.stim.links;
  third.stim.data = first.stim.data;
  Random random(seed + 61);
  int word = random.range(0, kBankWords - 1);
  op = third.write(-2, 0x0200, window_write(256 + word, random.next()));
  third.window_checks.push_back(op);
  op = third.read(third.op_done(op), 0x0200, 12);
  op = window_read(third, third.op_done(op), word);
  third.stim.crossings = third.op_done(op) + 70;
  return {first, second, third};
}

// COUNTER 11 AFTER A RESET, AND AN EARLY ORBIT_START DURING AN ARMED COMMIT

// First crossing in which the first data byte of a write can land, or in which
// a read can capture its value
int op_lo(const Segment& seg, int op) {
  const I2cOp& o = seg.i2c.ops()[op];
  int byte = o.kind == I2cKind::kRead ? o.data_byte - 2 : o.data_byte;
  return crossing_of(seg.i2c.bytes()[byte].rise[7]);
}

// Last crossing in which a read can capture its value
int read_hi(const Segment& seg, int op) {
  const I2cOp& o = seg.i2c.ops()[op];
  return crossing_of(seg.i2c.bytes()[o.data_byte + o.count - 2].fall[8] + kTargetValid);
}

// Queues an op no earlier than crossing from, and late enough that op_lo is
// at least target.
int queue_from(Segment& seg, int from, int target, const std::function<int(Segment&, int)>& add) {
  int start = from;
  for (int tries = 0; tries < 64; tries++) {
    Segment trial = seg;
    int op = add(trial, start);
    int lo = op_lo(trial, op);
    if (lo >= target) {
      seg = trial;
      return op;
    }
    start += tries < 8 ? target - lo : 1;
  }
  return -1;
}

// Counter 11 (ring repairs) after rst_n rises on rings that hold their
// power-up content: no link strobe, IDLE codes and no I2C write other than the
// pointers of the reads. The first read captures the counter about 17,000
// cycles after the release and the second about 24,000 cycles later. After a
// commit of a weight set, still with no upset, it reads zero again.
std::vector<Segment> test_counter11_reset(uint64_t seed) {
  Segment seg;
  for (int l = 0; l < kLinks; l++) seg.stim.link_faults.push_back({-1000, l, LinkFaultKind::kStop, 1 << 28});
  int op = seg.read(0, 0x0316, 2);            // counter 11
  op = seg.read(seg.op_done(op), 0x0316, 2);  // and again
  Setup setup;
  setup.weights = random_weights(seed + 80);
  setup.registers = false;  // reset timing, the window brought forward by an ORBIT_START
  setup.start = seg.op_done(op);
  if (standard_setup(seg, setup) < 0) return unbuilt("no commit placement found");
  const CommitRecord rec = seg.preview().commits().back();
  op = seg.read(rec.pending_end_hi + 2, 0x0316, 2);
  seg.stim.crossings = std::max(seg.op_done(op), rec.first + 40) + 10;
  return {seg};
}

// ORBIT_LEN and the three scales, queued from setup.start
void write_orbit_scales(Segment& seg, const Setup& setup) {
  const FrameConfig& c = setup.config;
  seg.write(setup.start, 0x0012,
            {static_cast<uint8_t>(setup.orbit_len & 0xFF), static_cast<uint8_t>(setup.orbit_len >> 8),
             static_cast<uint8_t>(c.norm_scale), static_cast<uint8_t>(c.conv_shift), static_cast<uint8_t>(c.dense_shift)});
}

// Counters 7 to 11 after rst_n falls in mid-traffic, at a slot phase of its
// own on each seed, with a set loaded and committed: zero after the release,
// and zero again after a new set has been loaded and committed.
std::vector<Segment> test_counter11_restart(uint64_t seed) {
  Segment first;
  Setup setup = random_setup(seed, 16, 8, 64);
  setup.registers = false;  // L and A at their reset values, the rest written here
  first.stim.links = mixed_links(seed + 2, 5);
  first.stim.data = showers(seed + 3);
  write_orbit_scales(first, setup);
  int steady = standard_setup(first, setup);
  if (steady < 0) return unbuilt("no commit placement found");
  first.stim.crossings = steady + 100;
  first.end_cycle = static_cast<int>((seed * 4) % kSlotCycles);

  Segment second;
  second.reset_low = 30;
  second.stim.links = first.stim.links;
  second.stim.data = first.stim.data;
  int op = second.read(0, 0x030E, 10);  // counters 7 to 11 before the new commit
  setup.weights = random_weights(seed + 9);
  setup.config = random_config(seed + 10);
  setup.start = second.op_done(op);
  write_orbit_scales(second, setup);
  if (standard_setup(second, setup) < 0) return unbuilt("no commit placement found after the reset");
  const CommitRecord rec = second.preview().commits().back();
  op = second.read(rec.pending_end_hi + 2, 0x030E, 10);  // and after it
  second.stim.crossings = std::max(second.op_done(op), rec.first + 2 * setup.orbit_len + 24) + 10;
  return {first, second};
}

// A COMMIT of ORBIT_LEN 100 lands just after the window start of an orbit of
// 3,564 crossings (L 16, A 8, every lane locked, a set loaded) and waits armed
// for the next orbit's window. An ORBIT_START at BX 2000 of that orbit, in
// crossing k, starts the window in k + 1, where the new N, L and A apply.
// Seed 1 keeps L 16 and A 8, the other seeds lower them as well.
std::vector<Segment> test_early_orbit_start(uint64_t seed) {
  const int orbit = 3564;
  const int new_orbit = 100;
  int new_latency = 16;
  int new_align = 8;
  if (seed % 3 == 2) {
    new_latency = 12;
    new_align = 4;
  } else if (seed % 3 == 0) {
    new_latency = 10;
    new_align = 5;
  }
  Segment seg;
  seg.stim.links = mixed_links(seed + 2, new_align - 1);
  seg.stim.data = showers(seed + 3);

  // First set at the reset timing and NORM_SCALE. Only the two shifts are
  // written, so that the COMMIT is armed before the window of the first orbit.
  Setup setup = random_setup(seed, 16, 8, orbit);
  backdoor_weights(seg, setup.start, 1, setup.weights);  // after the SRAM initialization
  seg.write(0, 0x0015, {static_cast<uint8_t>(setup.config.conv_shift), static_cast<uint8_t>(setup.config.dense_shift)});
  seg.write(0, 0x0002, {0x01});
  Model preview = seg.preview();
  if (!preview.problems().empty() || preview.commits().empty() || preview.commits()[0].first < 0)
    return unbuilt("no first commit");
  const CommitRecord first = preview.commits()[0];
  if (std::getenv("SL_DEBUG"))
    printf("first commit landed %d..%d armed %d..%d window %d first %d\n", first.landed_lo, first.landed_hi, first.armed_lo,
           first.armed_hi, first.window, first.first);
  if (first.window >= orbit) return unbuilt("the first commit misses the window of the first orbit");

  // Every lane locked
  int locked = -1;
  while (locked < 0 && preview.crossing() + 1 < preview.timebase_size()) {
    preview.step();
    bool all = true;
    for (int l = 0; l < kLinks; l++) all = all && preview.lane_locked(l);
    if (all) locked = preview.crossing();
  }
  if (locked < 0) return unbuilt("the lanes do not lock");

  // A new set in the shadow bank and the new timing, once the first commit has ended
  int at = std::max(first.pending_end_hi + 2, seg.op_done(last_op(seg)));
  backdoor_weights(seg, at, shadow_bank(seg, at), random_weights(seed + 30));
  int op = seg.write(at, 0x0010,
                     {static_cast<uint8_t>(new_latency), static_cast<uint8_t>(new_align),
                      static_cast<uint8_t>(new_orbit & 0xFF), static_cast<uint8_t>(new_orbit >> 8)});
  op = seg.read(seg.op_done(op), 0x0148, 4);  // the active timing before

  // COMMIT landing from BX 3548 of the first orbit in which every lane is locked
  int target = find_bx(preview, std::max(locked + 1, op_lo(seg, op)), orbit - 16);
  int commit = queue_from(seg, seg.op_done(op), target, [](Segment& s, int start) { return s.write(start, 0x0002, {0x01}); });
  if (commit < 0) return unbuilt("no COMMIT placement found");
  preview = seg.preview();
  if (!preview.problems().empty() || preview.commits().size() != 2) return unbuilt("the second commit is not taken");
  CommitRecord rec = preview.commits().back();
  // The COMMIT byte can land in the 64 crossings from BX 3548, so the commit
  // is armed long before BX 3547 of the next orbit
  if (preview.timebase(rec.landed_lo).bx != orbit - 16 || preview.timebase(rec.landed_hi).bx >= orbit - 17 - 35)
    return unbuilt("the COMMIT does not land after the window start");

  // STATUS and COMMIT_STATE while armed
  int armed = queue_from(seg, seg.op_done(commit), rec.armed_hi + 1,
                         [](Segment& s, int start) { return s.read(start, 0x0003, 2); });
  int next_orbit = find_bx(preview, rec.landed_lo, 0);
  int k = std::max(find_bx(preview, next_orbit, 2000), read_hi(seg, armed) + 3);
  if (std::getenv("SL_DEBUG"))
    printf("locked %d commit landed %d..%d (BX %d..%d) armed %d..%d, armed read %d..%d, k %d (BX %d)\n", locked,
           rec.landed_lo, rec.landed_hi, preview.timebase(rec.landed_lo).bx, preview.timebase(rec.landed_hi).bx,
           rec.armed_lo, rec.armed_hi, op_lo(seg, armed), read_hi(seg, armed), k, preview.timebase(k).bx);
  if (preview.timebase(k).bx >= orbit - 25 + 8 - 2 || preview.timebase(k).bx < 2000) return unbuilt("no room for the ORBIT_START");
  seg.set_fcmd(k, kFcmdOrbitStart);
  preview = seg.preview();
  rec = preview.commits().back();
  if (std::getenv("SL_DEBUG")) {
    printf("window %d boundary %d load done %d first %d pending end %d..%d\n", rec.window, rec.boundary, rec.load_done,
           rec.first, rec.pending_end_lo, rec.pending_end_hi);
  }
  if (!preview.problems().empty() || rec.window != k + 1 || rec.boundary != k + 1 || rec.first < 0)
    return unbuilt("the model does not start the window after the ORBIT_START");
  const Crossing& applied = preview.timebase(k + 1);
  if (applied.bx != 0 || !applied.orbit_err || applied.orbit_len != new_orbit || applied.latency != new_latency ||
      applied.align != new_align)
    return unbuilt("the model does not apply the new timing after the ORBIT_START");

  // The commit's end, the new timing and the counters of orbit errors, lock
  // losses, stamp mismatches and dropped frames
  op = queue_from(seg, seg.op_done(armed), rec.pending_end_hi + 2,
                  [](Segment& s, int start) { return s.read(start, 0x0003, 3); });
  op = seg.read(seg.op_done(op), 0x0148, 4);
  op = seg.read(seg.op_done(op), 0x031C, 8);
  seg.stim.crossings = std::max(seg.op_done(op), rec.first + 2 * new_orbit + 30) + 10;
  return {seg};
}

// A COMMIT held through a late bx_marker. The shadow writes, the COMMIT and a
// read of STATUS, COMMIT_STATE and ERROR all fall between the release and the
// first marker, so the read finds the commit pending in its check with
// INIT_DONE low. The SRAM initialization ends long before the first slot, so
// INIT_DONE rises in crossing 25. ORBIT_START codes in crossing 3 and just
// before the check can have ended start no window. One more, as soon as the
// check must have ended, starts the window in the next crossing. The power-up
// ring words are replaced before INIT_DONE, so no repair takes a loader cycle
// and x_0 is x_w + 24. Seed 1 commits the zero words of the initialization,
// the other seeds a set written by backdoor before the COMMIT.
std::vector<Segment> test_late_marker(uint64_t seed) {
  Setup setup = random_setup(seed, 16, 8, 64);
  const bool zero_set = seed % 3 == 1;
  if (zero_set) setup.weights = Weights{};

  // Transfers from the release, and the first marker after them
  int held = -1;
  auto plan = [&](int marker_start) {
    Segment seg;
    seg.marker_start = marker_start;
    seg.stim.links = mixed_links(seed + 2, 5);
    seg.stim.data = showers(seed + 3);
    const int release = -seg.first_slot() / kSlotCycles;
    if (!zero_set) backdoor_weights(seg, release + 60, 1, setup.weights);  // after the SRAM initialization
    setup.start = release + 1;
    write_orbit_scales(seg, setup);
    seg.write(release + 1, 0x0002, {0x01});
    held = seg.read(release + 1, 0x0003, 3);
    return seg;
  };
  Segment trial = plan(kSlotCycles);
  const int span = trial.op_done(held) + trial.first_slot() / kSlotCycles;
  Segment seg = plan((span + 10) * kSlotCycles);

  Model preview = seg.preview();
  if (!preview.problems().empty() || preview.commits().size() != 1) return unbuilt("the COMMIT is not taken");
  CommitRecord rec = preview.commits()[0];
  if (std::getenv("SL_DEBUG"))
    printf("first slot %d cycles after the release, commit landed %d..%d, held read %d..%d, INIT_DONE %d, "
           "armed %d..%d\n",
           seg.first_slot(), rec.landed_lo, rec.landed_hi, op_lo(seg, held), read_hi(seg, held), preview.init_done(),
           rec.armed_lo, rec.armed_hi);
  if (rec.landed_hi >= 0 || op_lo(seg, held) <= rec.landed_hi || read_hi(seg, held) >= 0)
    return unbuilt("the COMMIT and the read of STATUS do not fall before the first slot");
  if (preview.init_done() != 25) return unbuilt("the model does not raise INIT_DONE in crossing 25");

  // ORBIT_START codes while held, in the crossing two before the earliest
  // one that can begin armed, and in the crossing before the latest one
  seg.set_fcmd(3, kFcmdOrbitStart);
  if (rec.armed_hi - rec.armed_lo < 1) return unbuilt("no room between the held and the armed ORBIT_START");
  seg.set_fcmd(rec.armed_lo - 2, kFcmdOrbitStart);
  const int k = rec.armed_hi - 1;
  seg.set_fcmd(k, kFcmdOrbitStart);
  preview = seg.preview();
  if (!preview.problems().empty() || preview.commits().size() != 1)
    return unbuilt("the commit changes with the ORBIT_START codes");
  rec = preview.commits()[0];
  if (std::getenv("SL_DEBUG"))
    printf("k %d, window %d boundary %d first %d pending end %d..%d\n", k, rec.window, rec.boundary, rec.first,
           rec.pending_end_lo, rec.pending_end_hi);
  if (rec.window != k + 1 || rec.boundary != k + 1 || rec.first != rec.window + 24)
    return unbuilt("the model does not give x_w = k + 1 and x_0 = x_w + 24");

  // The end of the commit, then counters 7 to 14
  int op = queue_from(seg, seg.op_done(held), rec.pending_end_hi + 2,
                      [](Segment& s, int start) { return s.read(start, 0x0003, 3); });
  if (op < 0) return unbuilt("no placement found for the read after the commit");
  op = seg.read(seg.op_done(op), 0x030E, 16);
  seg.stim.crossings = std::max(seg.op_done(op), rec.first + 2 * setup.orbit_len + 30) + 10;
  return {seg};
}

// Use case 3 support: a case directory holds the network and the crossings
bool load_case(const std::string& dir, Setup& setup, std::vector<std::array<uint8_t, kChannels>>& crossings,
               std::string* error) {
  std::ifstream net(dir + "/network.txt");
  std::ifstream data(dir + "/crossings.txt");
  if (!net || !data) {
    *error = "missing network.txt or crossings.txt in " + dir;
    return false;
  }
  std::string line;
  std::map<std::string, std::vector<long>> fields;
  while (std::getline(net, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream in(line);
    std::string key;
    in >> key;
    long value;
    while (in >> value) fields[key].push_back(value);
  }
  auto need = [&](const char* key, size_t count) {
    if (fields[key].size() != count) {
      *error = std::string("field ") + key + " needs " + std::to_string(count) + " values";
      return false;
    }
    return true;
  };
  if (!need("latency", 1) || !need("align", 1) || !need("orbit_len", 1) || !need("norm_scale", 1) ||
      !need("conv_shift", 1) || !need("dense_shift", 1) || !need("threshold", 1) || !need("conv_bias", 24) ||
      !need("dense_bias", 16) || !need("latent_ref", 16) || !need("conv_weight", 216) || !need("dense_weight", 1536))
    return false;
  setup.latency = static_cast<int>(fields["latency"][0]);
  setup.align = static_cast<int>(fields["align"][0]);
  setup.orbit_len = static_cast<int>(fields["orbit_len"][0]);
  setup.config.norm_scale = static_cast<int>(fields["norm_scale"][0]);
  setup.config.conv_shift = static_cast<int>(fields["conv_shift"][0]);
  setup.config.dense_shift = static_cast<int>(fields["dense_shift"][0]);
  setup.config.threshold = static_cast<uint16_t>(fields["threshold"][0]);
  for (int i = 0; i < kPairs; i++) setup.config.conv_bias[i] = static_cast<int16_t>(fields["conv_bias"][i]);
  for (int g = 0; g < kLatent; g++) {
    setup.config.dense_bias[g] = static_cast<int16_t>(fields["dense_bias"][g]);
    setup.config.latent_ref[g] = static_cast<uint16_t>(fields["latent_ref"][g]);
  }
  int n = 0;
  for (auto& tile : setup.weights.conv)
    for (auto& filter : tile)
      for (auto& row : filter)
        for (auto& w : row) w = static_cast<int8_t>(fields["conv_weight"][n++]);
  n = 0;
  for (auto& latent : setup.weights.dense)
    for (auto& w : latent) w = static_cast<int8_t>(fields["dense_weight"][n++]);
  while (std::getline(data, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream in(line);
    std::array<uint8_t, kChannels> codes{};
    for (int c = 0; c < kChannels; c++) {
      unsigned value;
      if (!(in >> std::hex >> value) || value > 0xFF) {
        *error = "bad channel code in crossings.txt";
        return false;
      }
      codes[c] = static_cast<uint8_t>(value);
    }
    crossings.push_back(codes);
  }
  if (crossings.empty()) {
    *error = "no crossings";
    return false;
  }
  return true;
}

std::vector<Segment> run_case(const std::string& name, uint64_t seed) {
  Segment seg;
  Setup setup;
  std::vector<std::array<uint8_t, kChannels>> crossings;
  std::string error;
  if (!load_case("dv/tests/cases/" + name, setup, crossings, &error)) {
    printf("  %s\n", error.c_str());
    return {};
  }
  setup.biases = true;
  seg.stim.links = mixed_links(seed + 2, setup.align - 1);
  seg.stim.keep_traces = true;
  auto placement = std::make_shared<std::map<int, int>>();
  auto table = std::make_shared<std::vector<std::array<uint8_t, kChannels>>>(crossings);
  seg.stim.data = [placement, table](int s, int link) {
    auto it = placement->find(s);
    if (it == placement->end()) return 0u;
    uint32_t word = 0;
    for (int b = 0; b < 4; b++) word |= uint32_t((*table)[it->second][4 * link + b]) << (8 * b);
    return word;
  };
  int steady = standard_setup(seg, setup);
  Model preview = seg.preview();
  int s = steady;
  for (size_t i = 0; i < crossings.size(); s++) {
    if (preview.timebase(s).sync) continue;
    (*placement)[s] = static_cast<int>(i++);
  }
  const char* out = std::getenv("TOP_OUT");
  seg.dump = std::string(out ? out : "build/top/cases") + "/" + name + ".txt";

  // Sender crossing of every case crossing, for the accumulator comparison
  std::ofstream map(seg.dump + ".map");
  for (const auto& [sender, index] : *placement) map << sender << ' ' << index << '\n';
  seg.stim.crossings = s + setup.latency + 10;
  return {seg};
}

}  // namespace

// SELF CHECKS OF THE MODEL
static bool model_self_check() {
  bool ok = true;
  auto expect = [&](bool condition, const char* what) {
    if (!condition) {
      printf("  model check failed: %s\n", what);
      ok = false;
    }
  };

  // Fast-command table
  int detected = 0;
  int corrected = 0;
  for (int a = 0; a < 16; a++)
    for (int b = a + 1; b < 16; b++) expect(__builtin_popcount(kFcmdCodewords[a] ^ kFcmdCodewords[b]) >= 4, "codeword distance");
  for (int byte = 0; byte < 256; byte++) {
    FcmdDecode d = decode_fcmd(static_cast<uint8_t>(byte));
    detected += d.detected;
    corrected += d.corrected;
  }
  expect(corrected == 128 && detected == 112, "fast-command decode counts");
  expect(decode_fcmd(0x1F).command == Command::kOrbitStart && decode_fcmd(0x1F).corrected, "0x1F corrects to ORBIT_START");
  expect(decode_fcmd(0x1D).detected && decode_fcmd(0x1D).command == Command::kIdle, "0x1D is detected");
  expect(decode_fcmd(0x2C).command == Command::kLinkReset, "0x2C corrects to LINK_RESET");

  // Channel code and energy
  expect(decode_channel(0x0F) == 120, "code 0x0F");
  expect(decode_channel(0x10) == 128, "code 0x10");
  expect(decode_channel(0xFF) == 4063232, "code 0xFF");
  expect(energy_code(1023) == 0x3FF && energy_code(1024) == 0x400, "energy at 1024");
  expect(energy_code(3000) == ((2 << 10) | 476), "energy of 3000");

  // CRC: a lone bit 191 leaves x^191 mod (x^8+x^4+x^3+x^2+1), computed by long division
  Frame frame;
  frame.tag = 0x800;
  FrameWords words = pack_frame(frame);
  uint32_t remainder = 1;
  for (int i = 0; i < 183; i++) {
    remainder <<= 1;
    if (remainder & 0x100) remainder ^= 0x11D;
  }
  remainder <<= 8;
  for (int i = 15; i >= 8; i--)
    if (remainder & (1u << i)) remainder ^= 0x11Du << (i - 8);
  expect(frame_crc(words) == remainder, "CRC of bit 191");
  seal(frame);
  words = pack_frame(frame);
  uint8_t crc = 0;
  for (int bit = 191; bit >= 0; bit--) {
    unsigned in = (words[bit / 32] >> (bit % 32)) & 1u;
    unsigned feedback = ((crc >> 7) & 1u) ^ in;
    crc = static_cast<uint8_t>(crc << 1);
    if (feedback) crc ^= 0x1D;
  }
  expect(crc == 0, "CRC over a sealed frame is zero");

  // Features: one channel holding the whole sum gives 2^k
  std::array<uint32_t, kChannels> value{};
  value[5] = 1024;
  Weights zero;
  FrameConfig config;
  config.norm_scale = 7;
  EncoderOut out = run_encoder(value, zero, config);
  expect(out.feature[5] == 128, "single channel at k = 7");
  config.norm_scale = 8;
  out = run_encoder(value, zero, config);
  expect(out.feature[5] == 255, "single channel clamps at k = 8");
  value[6] = 3 * 1024;  // S = 4096, e = 12, m = 2048, R = 16380
  config.norm_scale = 4;
  out = run_encoder(value, zero, config);
  expect(out.feature[5] == 4 && out.feature[6] == 12, "two channels at k = 4");
  value.fill(0);
  value[0] = value[1] = value[2] = 64;  // S = 192, m = 3072, R = 10921, 128 / 3 rounds up
  config.norm_scale = 7;
  out = run_encoder(value, zero, config);
  expect(out.feature[0] == 43 && out.feature[2] == 43, "three equal channels round to nearest");

  // Convolution and dense arithmetic on one hand-worked case
  Weights w;
  w.conv[0][0][0][0] = 2;
  w.conv[0][0][1][1] = -1;
  w.dense[0][0] = 3;
  config = FrameConfig{};
  config.norm_scale = 8;
  config.conv_shift = 1;
  config.conv_bias[0] = 5;
  config.dense_bias[0] = -2;
  value.fill(0);
  value[0] = 64;  // S = 128, e = 7, m = 2048, f = 128
  value[5] = 64;  // row 1, column 1
  out = run_encoder(value, w, config);
  expect(out.feature[0] == 128 && out.feature[5] == 128, "features of two equal channels");
  expect(out.conv_acc[0][0] == 2 * 128 - 128, "conv accumulator");
  expect(out.act[0] == 67, "activation rounding of 133 >> 1");
  expect(out.latent[0] == 3 * 67 - 2, "dense layer");

  // SECDED and weight layout
  Code72 code = secded72_encode(0x0123456789ABCDEFull);
  bool single = false;
  bool twice = false;
  Code72 hit = code;
  hit.low ^= 1ull << 17;
  expect(secded72_decode(hit, &single, &twice) == 0x0123456789ABCDEFull && single && !twice, "SECDED single");
  hit.low ^= 1ull << 40;
  secded72_decode(hit, &single, &twice);
  expect(twice, "SECDED double");
  Weights random = random_weights(11);
  auto bank = bank_words(random);
  Weights back = weights_from_words(bank);
  expect(std::memcmp(&back, &random, sizeof back) == 0, "weight words round trip");
  expect((bank[0] >> 60) == 0, "word bits 63:60 zero");
  return ok;
}

namespace sl {
std::map<std::string, std::function<std::vector<Segment>(uint64_t)>> stress_tests();
}

int main(int argc, char** argv) {
  std::map<std::string, TestFn> tests = {
      {"smoke", test_smoke},
      {"uc1_l8_a3", test_uc1_l8},
      {"uc1_l16", test_uc1_l16},
      {"fast_commands", test_fast_commands},
      {"inputs", test_inputs},
      {"lock_loss", test_lock_loss},
      {"orbit_3564", test_orbit_3564},
      {"orbit_4081", test_orbit_4081},
      {"orbit_min", test_orbit_min},
      {"reset_rst_n", test_reset_rst_n},
      {"reset_link", test_reset_link},
      {"reset_counter", test_reset_counter},
      {"uc4", test_uc4},
      {"uc4_full", test_uc4_full},
      {"ring_commit", test_ring_commit},
      {"ring_swap", test_ring_swap},
      {"sram_scrub", test_sram_scrub},
      {"commit_sram", test_commit_sram},
      {"load_fail", test_load_fail},
      {"reset_commit", test_reset_commit},
      {"counter11_reset", test_counter11_reset},
      {"counter11_restart", test_counter11_restart},
      {"early_orbit_start", test_early_orbit_start},
      {"late_marker", test_late_marker},
  };
  for (const auto& test : stress_tests()) tests.insert(test);
  if (argc < 2) {
    printf("usage: %s <test> [seed] [+verilator+...]\n", argv[0]);
    return 2;
  }
  std::string name = argv[1];
  uint64_t seed = argc > 2 && argv[2][0] != '+' ? std::strtoull(argv[2], nullptr, 0) : 1;
  if (name == "model_self") {
    bool ok = model_self_check();
    printf("%s %s\n", ok ? "PASS" : "FAIL", name.c_str());
    return ok ? 0 : 1;
  }
  if (name == "list") {
    printf("model_self\n");
    for (const auto& test : tests) printf("%s\n", test.first.c_str());
    return 0;
  }
  std::vector<Segment> segments;
  if (name.compare(0, 5, "case:") == 0) {
    segments = run_case(name.substr(5), seed);
  } else {
    auto it = tests.find(name);
    if (it == tests.end()) {
      printf("FAIL %s (unknown test)\n", name.c_str());
      return 1;
    }
    segments = it->second(seed);
  }
  if (segments.empty()) {
    printf("FAIL %s (the plan could not be built)\n", name.c_str());
    return 1;
  }
  Harness harness(std::move(segments), name, seed, argc, argv);
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+assert_delay=", 14) == 0) harness.set_assert_delay(std::atoll(argv[i] + 14));
  }
  return harness.run() ? 0 : 1;
}
