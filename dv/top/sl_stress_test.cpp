#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "sl_harness.h"
#include "sl_model.h"
#include "sl_setup.h"

namespace sl {

namespace {

// PLAN HELPERS
int final_op(const Segment& seg) { return static_cast<int>(seg.i2c.ops().size()) - 1; }

int idle_after(const Segment& seg) { return seg.op_done(final_op(seg)) + 5; }

int shadow_of(const Segment& seg, int crossing) { return seg.preview().timebase(crossing).active_bank ? 0 : 1; }

Setup draw_setup(uint64_t seed, int latency, int align, int orbit_len) {
  Setup setup;
  setup.latency = latency;
  setup.align = align;
  setup.orbit_len = orbit_len;
  setup.weights = random_weights(seed);
  setup.config = random_config(seed + 1);
  return setup;
}

std::vector<uint8_t> timing_bytes(int latency, int align, int orbit_len) {
  return {static_cast<uint8_t>(latency), static_cast<uint8_t>(align), static_cast<uint8_t>(orbit_len & 0xFF),
          static_cast<uint8_t>(orbit_len >> 8)};
}

bool clean(const Model& model) { return model.problems().empty(); }

int after_commit(const Segment& seg, const CommitRecord& rec) { return std::max(idle_after(seg), rec.pending_end_hi + 2); }

// A commit placed so that more than gap crossings pass between the end of
// its check and its window
CommitRecord place_commit_armed(Segment& seg, int from, int gap) {
  CommitSearch search;
  search.span = 1200;
  search.accept = [gap](const Segment&, const Model& preview, int) {
    const CommitRecord& rec = preview.commits().back();
    return rec.first >= 0 && rec.window - rec.armed_hi > gap;
  };
  return place_commit(seg, from, search);
}

// A fast command is kept only when the model still predicts every outcome
bool try_fcmd(Segment& seg, int crossing, uint8_t code) {
  Segment trial = seg;
  trial.set_fcmd(crossing, code);
  if (!clean(trial.preview())) return false;
  seg = trial;
  return true;
}

std::vector<Segment> not_built(const char* why) {
  printf("  %s\n", why);
  return {};
}

// Two COMMIT writes back to back, placed so that the second lands where
// fits accepts the first commit's record and the second's landing range
using Fits = std::function<bool(const CommitRecord&, int, int)>;

int first_landing(const Segment& seg, int op) { return crossing_of(seg.i2c.bytes()[seg.i2c.ops()[op].data_byte].rise[7]); }

void second_commit(Segment& trial) { trial.write(0, 0x0002, {0x01}); }

bool commit_pair(Segment& seg, int from, const Fits& fits, CommitRecord* first) {
  CommitSearch search;
  search.span = 4200;
  search.step = 3;
  search.follow = second_commit;
  search.accept = [&fits](const Segment& trial, const Model& preview, int commit) {
    const CommitRecord& rec = preview.commits().back();
    int lo = first_landing(trial, commit + 1);
    return rec.first >= 0 && rec.landed_hi < lo && fits(rec, lo, landing_hi(trial, commit + 1));
  };
  *first = place_commit(seg, from, search);
  return first->first >= 0;
}

// COMMIT STORM
// Commits that change L, A and N over single SRAM errors not yet scrubbed,
// with an early ORBIT_START while armed and while the loader runs. Then, on a long orbit, a second COMMIT landing at
// the swap or in the load, one landing just after the first stops pending,
// and a window write whose bytes straddle the end of a pending commit.
std::vector<Segment> test_stress_commit(uint64_t seed) {
  Segment seg;
  Random random(seed + 900);
  Setup setup = draw_setup(seed, 12, 4, 128);
  seg.stim.links = mixed_links(seed + 2, 2);
  seg.stim.data = showers(seed + 3, 5, 20);
  int steady = standard_setup(seg, setup);
  if (steady < 0) return not_built("first commit not placed");
  clear_all(seg, steady);
  int at = idle_after(seg);

  // Short orbits
  for (int i = 0; i < 3; i++) {
    int latency = random.range(8, 16);
    int align = random.range(1, std::min(15, latency - kPipeDepth));
    int orbit_len = random.range(110, 200);
    int op = seg.write(at, 0x0010, timing_bytes(latency, align, orbit_len));
    int shadow = shadow_of(seg, seg.op_done(op));
    backdoor_weights(seg, seg.op_done(op), shadow, random_weights(seed + 10 + i));
    CommitRecord rec = place_commit(seg, seg.op_done(op));
    if (rec.first < 0) return not_built("storm commit not placed");

    // A single SRAM error that the scrubber may not have repaired when the
    // commit lands, in the shadow bank that the check and the loader read or
    // in the active bank that the copy overwrites
    int bank = i == 1 ? 1 - shadow : shadow;
    seg.stim.sram_flips.push_back({rec.landed_lo - 60, 256 * bank + random.range(0, kBankWords - 1), random.range(0, 71)});
    if (!clean(seg.preview())) return not_built("SRAM error before the commit not predictable");
    if (i == 1 && rec.window - rec.armed_hi > 4) {
      int early = (rec.armed_hi + rec.window) / 2;
      const Crossing& c = seg.preview().timebase(early);
      if (c.bx == c.orbit_len - 1) early--;
      if (!try_fcmd(seg, early, kFcmdOrbitStart)) return not_built("ORBIT_START while armed not predictable");
      rec = seg.preview().commits().back();
      if (rec.window != early + 1) return not_built("early ORBIT_START did not open the window");
    }
    if (i == 2) {
      if (!try_fcmd(seg, rec.window + 9, kFcmdOrbitStart)) return not_built("ORBIT_START in the load not predictable");
      rec = seg.preview().commits().back();
    }
    at = after_commit(seg, rec);
  }
  int op = seg.read(at, 0x030E, 22);  // counters 7 to 17

  // Long orbit
  int long_latency = random.range(10, 16);
  int long_align = random.range(3, long_latency - kPipeDepth);
  op = seg.write(seg.op_done(op), 0x0010, timing_bytes(long_latency, long_align, 1600));
  CommitRecord rec = place_commit(seg, seg.op_done(op));
  if (rec.first < 0) return not_built("long-orbit commit not placed");
  at = after_commit(seg, rec);

  // The second write lands a few crossings after its lower bound, and its
  // whole landing range must lie inside the first commit's pending time.
  backdoor_weights(seg, at, shadow_of(seg, at), random_weights(seed + 20));
  CommitRecord first;
  Fits in_load = [](const CommitRecord& r, int lo, int hi) { return lo >= r.window - 2 && hi < r.pending_end_lo; };
  if (!commit_pair(seg, at + 1, in_load, &first)) return not_built("no placement for a COMMIT in the load");
  at = after_commit(seg, first);

  // A COMMIT landing just after the latest end of the previous one is taken
  backdoor_weights(seg, at, shadow_of(seg, at), random_weights(seed + 25));
  CommitSearch next;
  next.span = 4000;
  next.step = 2;
  next.commits = static_cast<int>(seg.preview().commits().size()) + 2;
  next.follow = second_commit;
  next.accept = [](const Segment& trial, const Model& preview, int commit) {
    const CommitRecord& previous = preview.commits()[preview.commits().size() - 2];
    int lo = first_landing(trial, commit + 1);
    return previous.first >= 0 && preview.commits().back().first >= 0 && lo >= previous.pending_end_hi &&
           lo <= previous.pending_end_hi + 3;
  };
  rec = place_commit(seg, at + 1, next);
  if (rec.first < 0) return not_built("no placement for a COMMIT after the end of the previous one");
  at = after_commit(seg, rec);

  // Window write racing the end of a commit: a shadow word is staged while
  // the commit is pending, so its first bytes are refused and the last are taken.
  int shadow = shadow_of(seg, at);
  backdoor_weights(seg, at, shadow, random_weights(seed + 30));
  int word = random.range(0, kBankWords - 1);
  uint64_t data = random.next() & 0x0FFFFFFFFFFFFFFFull;
  std::vector<uint8_t> bytes;
  for (int b = 0; b < 8; b++) bytes.push_back(static_cast<uint8_t>(data >> (8 * b)));
  bytes.push_back(static_cast<uint8_t>(word));
  bytes.push_back(static_cast<uint8_t>((256 * shadow + word) >> 8));
  bytes.push_back(0x01);
  CommitSearch race;
  race.span = 4000;
  race.step = 5;
  race.follow = [&bytes](Segment& trial) { trial.write(0, 0x0200, bytes); };
  race.accept = [](const Segment& trial, const Model& preview, int commit) {
    const CommitRecord& r = preview.commits().back();
    return r.first >= 0 && first_landing(trial, commit + 1) <= r.pending_end_lo &&
           landing_hi(trial, commit + 1) >= r.pending_end_hi + 2;
  };
  if (place_commit(seg, at, race).first < 0) return not_built("no placement for the racing window write");
  op = seg.read(idle_after(seg), 0x0200, 12);
  op = seg.read(seg.op_done(op), 0x0003, 3);
  seg.stim.crossings = seg.op_done(op) + 40;
  return {seg};
}

// LINK EVENTS AROUND COMMITS
// One lane strobes in each of the eleven slot cycles. While commits are
// pending, lanes lose lock and relock: a LINK_RESET while armed, every link
// stopped during the load, a LINK_RESET in the window crossing and in x_0,
// and a lane losing SYNC twice. Then a commit makes A too small for the
// slowest lanes, which counts no stamp mismatch, and the next one lets them
// back. Last, the shadow bank is
// rewritten two crossings after the latest pending end and committed.
std::vector<Segment> test_stress_links(uint64_t seed) {
  Segment seg;
  Random random(seed + 910);
  Setup setup = draw_setup(seed, 14, 6, 128);
  seg.stim.links = mixed_links(seed + 2, 4);
  for (int l = 0; l < kLinks; l++) seg.stim.links[l].strobe_cycle = l < 11 ? l : random.range(0, 10);
  seg.stim.links[11].delay = 4;
  seg.stim.data = showers(seed + 3);
  int steady = standard_setup(seg, setup);
  if (steady < 0) return not_built("first commit not placed");
  clear_all(seg, steady);
  int at = idle_after(seg);
  auto fault = [&](int crossing, int link, LinkFaultKind kind, int arg = 0) {
    seg.stim.link_faults.push_back({crossing, link, kind, arg, 0});
  };

  // LINK_RESET while armed, all links stopped in the load
  backdoor_weights(seg, at, shadow_of(seg, at), random_weights(seed + 11));
  CommitRecord rec = place_commit(seg, at);
  if (rec.first < 0) return not_built("commit not placed");
  if (!try_fcmd(seg, rec.window - 2, kFcmdLinkReset)) return not_built("LINK_RESET while armed not predictable");
  for (int l = 0; l < kLinks; l++) fault(rec.window + 6, l, LinkFaultKind::kStop, 3);
  if (!clean(seg.preview())) return not_built("link stop in the load not predictable");

  // LINK_RESET in x_w, then in x_0 of the next commit
  at = after_commit(seg, rec);
  backdoor_weights(seg, at, shadow_of(seg, at), random_weights(seed + 12));
  rec = place_commit(seg, at);
  if (rec.first < 0) return not_built("commit not placed");
  if (!try_fcmd(seg, rec.window, kFcmdLinkReset)) return not_built("LINK_RESET in x_w not predictable");
  rec = seg.preview().commits().back();
  at = after_commit(seg, rec);
  backdoor_weights(seg, at, shadow_of(seg, at), random_weights(seed + 13));
  rec = place_commit(seg, at);
  if (rec.first < 0) return not_built("commit not placed");
  if (!try_fcmd(seg, rec.first, kFcmdLinkReset)) return not_built("LINK_RESET in x_0 not predictable");
  rec = seg.preview().commits().back();

  // A lane losing SYNC twice while a commit is pending
  at = after_commit(seg, rec);
  int lost = random.range(0, kLinks - 1);
  backdoor_weights(seg, at, shadow_of(seg, at), random_weights(seed + 14));
  rec = place_commit(seg, at);
  if (rec.first < 0) return not_built("commit not placed");
  Model preview = seg.preview();
  int sync = find_bx(preview, rec.landed_hi + 1, preview.timebase(rec.landed_hi + 1).orbit_len - 1);
  fault(sync, lost, LinkFaultKind::kBadSync);
  fault(find_bx(preview, sync + 1, preview.timebase(sync).orbit_len - 1), lost, LinkFaultKind::kBadSync);
  if (!clean(seg.preview())) return not_built("SYNC loss in a pending commit not predictable");

  // A commit with A not above the delay of lane 11 refuses it, the next lets it lock
  int op = seg.write(after_commit(seg, rec), 0x0010, timing_bytes(12, 4, 128));
  rec = place_commit(seg, seg.op_done(op));
  if (rec.first < 0) return not_built("commit to A = 4 not placed");
  op = seg.read(after_commit(seg, rec), 0x0110, 12);
  op = seg.read(seg.op_done(op), 0x0320, 2);  // counter 16, no stamp mismatch for the refusal
  op = seg.write(seg.op_done(op), 0x0010, timing_bytes(16, 9, 128));
  rec = place_commit(seg, seg.op_done(op));
  if (rec.first < 0) return not_built("commit to A = 9 not placed");
  int rewrite = rec.pending_end_hi + 2;
  backdoor_weights(seg, rewrite, shadow_of(seg, rewrite), random_weights(seed + 15));
  op = seg.read(std::max(idle_after(seg), rec.first + 3 * 128), 0x0110, 12);
  op = seg.read(seg.op_done(op), 0x0130, 12);

  // The commit of the rewritten set
  rec = place_commit(seg, seg.op_done(op));
  if (rec.first < 0) return not_built("last commit not placed");
  seg.stim.crossings = rec.first + 200;
  return {seg};
}

// FAST-COMMAND STORM
// ORBIT_START and COUNTER_RESET on the last crossing of an orbit, on BX 0
// and repeated in consecutive crossings, mixed with corrected, detected and
// reserved codes, while one commit is armed and another loads.
std::vector<Segment> test_stress_fcmd(uint64_t seed) {
  Segment seg;
  Random random(seed + 920);
  Setup setup = draw_setup(seed, 13, 5, 128);
  seg.stim.links = mixed_links(seed + 2, 4);
  seg.stim.data = showers(seed + 3);
  int steady = standard_setup(seg, setup);
  if (steady < 0) return not_built("first commit not placed");
  clear_all(seg, steady);
  int at = idle_after(seg);
  Model preview = seg.preview();
  int n = 128;
  int x = find_bx(preview, at, n - 1);

  // Orbit edges
  seg.set_fcmd(x, kFcmdOrbitStart);                  // on time
  seg.set_fcmd(x + n, kFcmdCounterReset);            // last crossing, orbit count zero at the wrap
  seg.set_fcmd(x + 2 * n + 1, kFcmdOrbitStart);      // on BX 0
  seg.set_fcmd(x + 3 * n, kFcmdCounterReset);
  seg.set_fcmd(x + 3 * n + 1, kFcmdOrbitStart);
  for (int k = 0; k < 5; k++) seg.set_fcmd(x + 3 * n + 20 + k, kFcmdOrbitStart);
  for (int k = 0; k < 3; k++) seg.set_fcmd(x + 3 * n + 40 + k, kFcmdCounterReset);
  seg.set_fcmd(x + 3 * n + 43, kFcmdOrbitStart ^ 0x80);
  seg.set_fcmd(x + 3 * n + 44, kFcmdCounterReset ^ 0x01);
  preview = seg.preview();
  int y = find_bx(preview, x + 3 * n + 50, 0);
  seg.set_fcmd(y, kFcmdOrbitStart);                  // BX 0 again, one crossing after the wrap
  if (!clean(seg.preview())) return not_built("orbit-edge storm not predictable");
  int op = seg.read(y + 1, 0x0140, 5);

  // Random codes, each one bit or two bits off a codeword or reserved
  at = seg.op_done(op);
  for (int k = 0; k < 60; k++) {
    uint8_t code = kFcmdCodewords[random.range(0, 15)];
    int kind = random.range(0, 3);
    if (kind == 1) code ^= static_cast<uint8_t>(1u << random.range(0, 7));
    if (kind == 2) {
      int a = random.range(0, 7);
      code ^= static_cast<uint8_t>((1u << a) | (1u << ((a + 1 + random.range(0, 6)) % 8)));
    }
    if (decode_fcmd(code).command == Command::kLinkReset) continue;
    seg.set_fcmd(at + 3 * k + random.range(0, 2), code);
  }
  if (!clean(seg.preview())) return not_built("code storm not predictable");

  // ORBIT_START storms while a commit is armed and while it loads
  at += 200;
  backdoor_weights(seg, at, shadow_of(seg, at), random_weights(seed + 15));
  CommitRecord rec = place_commit_armed(seg, at, 12);
  if (rec.first < 0) return not_built("commit not placed");
  int early = rec.armed_hi + 2;
  if (!try_fcmd(seg, early, kFcmdCounterReset)) return not_built("COUNTER_RESET while armed not predictable");
  if (!try_fcmd(seg, early + 1, kFcmdOrbitStart)) return not_built("ORBIT_START while armed not predictable");
  if (!try_fcmd(seg, early + 2, kFcmdOrbitStart)) return not_built("second ORBIT_START while armed not predictable");
  rec = seg.preview().commits().back();
  if (rec.window != early + 2) return not_built("the orbit error did not open the window");
  for (int k = 4; k < 20; k += 5) {
    if (!try_fcmd(seg, rec.window + k, kFcmdOrbitStart)) return not_built("ORBIT_START in the load not predictable");
  }
  rec = seg.preview().commits().back();
  if (rec.first < 0) return not_built("commit lost in the storm");
  op = seg.read(after_commit(seg, rec), 0x0003, 3);
  op = seg.read(seg.op_done(op), 0x0140, 5);
  op = seg.read(seg.op_done(op), 0x0318, 6);  // counters 12 to 14
  seg.stim.crossings = seg.op_done(op) + 40;
  return {seg};
}

// REGISTER STORM
// Every counter read while fast-command and marker errors occur, after a
// transfer that writes read-only and unmapped places with a CLEAR_COUNTERS
// in the middle. Then an out-of-range set refused at commit, an abandoned
// byte and probes of other addresses.
std::vector<Segment> test_stress_regs(uint64_t seed) {
  Segment seg;
  Random random(seed + 930);
  Setup setup = draw_setup(seed, 12, 4, 128);
  seg.stim.links = mixed_links(seed + 2, 3);
  seg.stim.data = showers(seed + 3, 5, 50);
  int steady = standard_setup(seg, setup);
  if (steady < 0) return not_built("first commit not placed");
  int at = idle_after(seg);

  // Counters under events
  for (int k = 0; k < 60; k++) {
    int x = at + 40 + 37 * k;
    uint8_t flip = static_cast<uint8_t>(k % 3 ? 1u << (k % 8) : 0x11);
    seg.set_fcmd(x, static_cast<uint8_t>(kFcmdCodewords[random.range(4, 15)] ^ flip));
    if (k % 4 == 0) seg.marker_glitches.push_back({x + 2, random.range(1, 10)});
  }

  // Read-only and unmapped bytes around a counter clear
  seg.write(at + 200, 0x0000, {0xAA, 0x55, 0x02, 0xFF, 0xFF, 0xFF, 0x5A});
  int op = seg.read(0, 0x0300, 40);
  op = seg.read(seg.op_done(op), 0x0003, 3);

  // Out-of-range values: L masked to 31, A of 0 and N of 63
  seg.write(seg.op_done(op), 0x0010, timing_bytes(0xFF, 0, 63));
  seg.write(0, 0x0002, {0x01});
  op = seg.read(0, 0x0003, 3);

  // An abandoned byte and probes of other addresses
  seg.abandon(seg.op_done(op), 0x0014, {0x03}, 1 + random.range(0, 6));
  seg.probe(0, 0x00);
  seg.probe(0, static_cast<uint8_t>(seg.i2c.device() ^ 0x40));
  op = seg.read(0, 0x0010, 6);
  seg.stim.crossings = seg.op_done(op) + 40;
  return {seg};
}

}  // namespace

std::map<std::string, std::function<std::vector<Segment>(uint64_t)>> stress_tests() {
  return {
      {"stress_commit", test_stress_commit},
      {"stress_links", test_stress_links},
      {"stress_fcmd", test_stress_fcmd},
      {"stress_regs", test_stress_regs},
  };
}

}  // namespace sl
