#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <random>
#include <string>
#include <vector>

#include "sl_px_harness.h"
#include "sl_px_model.h"

using namespace slpx;

namespace slpx {
const std::map<std::string, std::function<std::vector<Plan>(uint64_t)>>& protocol_tests();
}

namespace {

// A START within 40 cycles of the reset release may go unseen, so the
// first transfer starts in crossing 5
constexpr int64_t kFirstAccess = 5;

// TRAFFIC
struct Load {
  double cluster_rate = 0.16;  // clusters per group and crossing, 0.4 hits at 2.5 hits a cluster
  int max_cluster = 4;
  int spread = 12;             // release spread within the drain, cycles
  int groups = 0xFF;
  int64_t from = 0;
  int64_t to = INT64_MAX;
};

void background(Matrix& m, int64_t x, int ts, const Load& load) {
  if (x < load.from || x >= load.to) return;
  for (int g = 0; g < kGroups; g++) {
    if (!(load.groups >> g & 1)) continue;
    if (m.chance(load.cluster_rate)) m.cluster(g, ts, m.uniform(1, load.max_cluster), load.spread);
  }
}

// Random TRIGGER commands at one per `every` crossings on average, on free crossings
int random_triggers(Plan& plan, std::mt19937_64& rng, int64_t from, int64_t to, int every) {
  int count = 0;
  std::uniform_int_distribution<int> draw(0, every - 1);
  for (int64_t x = from; x < to; x++) {
    if (draw(rng) != 0 || plan.fcmd.count(x)) continue;
    plan.command(x, kFcmdTrigger);
    count++;
  }
  return count;
}

int64_t counter_read(const Outcome& out, int index) {
  auto it = out.counters.find(index);
  return it == out.counters.end() ? -1 : it->second;
}

void expect_counter(Plan& plan, int index, int64_t value, const std::string& why) {
  plan.checks.push_back([=](const Outcome& out, std::vector<std::string>& failures) {
    int64_t got = counter_read(out, index);
    if (got != value)
      failures.push_back("COUNTER[" + std::to_string(index) + "] read " + std::to_string(got) + ", expected " +
                         std::to_string(value) + ": " + why);
  });
}

void expect_counter_min(Plan& plan, int index, int64_t value, const std::string& why) {
  plan.checks.push_back([=](const Outcome& out, std::vector<std::string>& failures) {
    int64_t got = counter_read(out, index);
    if (got < value)
      failures.push_back("COUNTER[" + std::to_string(index) + "] read " + std::to_string(got) + ", expected at least " +
                         std::to_string(value) + ": " + why);
  });
}

void expect_no_drops(Plan& plan, const std::string& why) {
  for (int i = 0; i < 24; i++) expect_counter(plan, i, 0, why);
  expect_counter(plan, kCntSkipped, 0, why);
  expect_counter(plan, kCntSkipLost, 0, why);
}

void expect(Plan& plan, std::function<bool(const Outcome&)> test, const std::string& what) {
  plan.checks.push_back([=](const Outcome& out, std::vector<std::string>& failures) {
    if (!test(out)) failures.push_back("check failed: " + what);
  });
}

// Counters and status read once the block is quiet, then the end
void finish(Plan& plan, int64_t quiet) {
  int64_t x = plan.read_status(std::max(quiet, plan.last_done()));
  x = plan.read_counters(x);
  plan.crossings = x + 8;
}

int flags_of(const SeenEvent& ev) { return ev.complete ? static_cast<int>((ev.trailer >> 14) & 0x3F) : 0; }
int number_of(const SeenEvent& ev) { return static_cast<int>((ev.header >> 12) & 0xFFFF); }

RunConfig config(int latency, int window, int drain) {
  RunConfig c;
  c.latency = latency;
  c.window = window;
  c.drain = drain;
  return c;
}

// SMOKE
// Reset values, NO_DATA after reset, light traffic and a handful of events.
// Hits of crossing 0 are stamped 511, so they are late.
std::vector<Plan> test_smoke(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  plan.strap = static_cast<uint8_t>(seed % 8);
  Load load;
  load.to = 1200;
  plan.traffic = [load](Matrix& m, int64_t x, int ts) { background(m, x, ts, load); };
  plan.read(kFirstAccess, kRegId, 2);
  plan.probe(kFirstAccess, static_cast<uint8_t>(plan.device() ^ 1));
  plan.command(30, kFcmdTrigger);   // window before the start: NO_DATA
  plan.command(398, kFcmdTrigger);  // window at crossing -2: NO_DATA with BX 4095
  plan.command(401, kFcmdTrigger);  // first full window, crossings 1 and 2
  random_triggers(plan, rng, 420, 1150, 25);
  finish(plan, 1250);
  expect(plan, [](const Outcome& out) {
    int no_data = 0;
    for (const SeenEvent& ev : out.events) no_data += (flags_of(ev) & kFlagNoData) ? 1 : 0;
    return no_data == 2 && out.events.size() >= 5;
  }, "two NO_DATA events after reset, then full events");
  plan.checks.push_back([](const Outcome& out, std::vector<std::string>& failures) {
    std::array<int64_t, kGroups> stamped{};
    for (const Handshake& h : out.seen->inputs.records)
      if (record_ts(h.record) == kTsModulus - 1 && h.crossing < kTsModulus - 1) stamped[h.group]++;
    for (int g = 0; g < kGroups; g++) {
      int64_t late = counter_read(out, kCntLate + g);
      if (late != stamped[g])
        failures.push_back("COUNTER[" + std::to_string(kCntLate + g) + "] read " + std::to_string(late) + ", expected " +
                           std::to_string(stamped[g]) + " records stamped 511 in the first slot");
    }
  });
  for (int i = kCntOrder; i < kCntFull + kGroups; i++) expect_counter(plan, i, 0, "light load");
  expect_counter(plan, kCntSkipped, 0, "light load");
  expect_counter(plan, kCntSkipLost, 0, "light load");
  return {plan};
}

// REFERENCE LOAD
// 0.4 hits per group and crossing in clusters of 1 to 4, triggers at one per
// 40 crossings, L = 500, W = 4.
constexpr int kReferenceCrossings = 100000;

std::vector<Plan> test_reference(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  plan.strap = static_cast<uint8_t>(seed % 8);
  RunConfig c = config(500, 4, 16);
  int64_t go = plan.configure(kFirstAccess, c);
  const int64_t stop = go + kReferenceCrossings;
  Load load;
  load.from = go;
  load.to = stop;
  plan.traffic = [load](Matrix& m, int64_t x, int ts) { background(m, x, ts, load); };
  int triggers = random_triggers(plan, rng, go + c.latency + 2, stop, 40);
  finish(plan, stop + 40);
  expect_no_drops(plan, "the reference load drops no record and skips no trigger");
  expect_counter(plan, kCntTrigger, triggers, "every trigger decoded");
  expect_counter(plan, kCntEvents, triggers, "one event per trigger");
  expect(plan, [triggers](const Outcome& out) {
    int complete = 0;
    for (const SeenEvent& ev : out.events) complete += (ev.complete && flags_of(ev) == 0) ? 1 : 0;
    return complete == triggers;
  }, "every event complete with no flag");
  return {plan};
}

// SUSTAINED RATE
// Every group offers 4 records in every crossing while its memory has room,
// first spread over the crossing, then as 8 records back to back in cycles
// 4 to 7 of one crossing and 0 to 3 of the next.
std::vector<Plan> test_sustained(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  RunConfig c = config(64, 1, 8);
  int64_t go = plan.configure(kFirstAccess, c);
  const int64_t paired = go + 2400;
  const int64_t stop = go + 3000;
  plan.traffic = [go, paired, stop](Matrix& m, int64_t x, int ts) {
    if (x < go || x >= stop) return;
    for (int g = 0; g < kGroups; g++) {
      if (x < paired) {
        m.cluster(g, ts, 4, 7);
        continue;
      }
      const int first = (x - paired) % 2 == 0 ? 4 : 0;
      for (int i = 0; i < 4; i++) m.push(g, m.random_record(ts), first + i);
    }
  };
  // An event of 32 hits takes about 9 crossings to send. Triggers at least
  // 16 crossings apart keep at most one event queued, so a group holds at
  // most about 4 (L + 12) = 304 records and its memory always has room.
  for (int64_t x = go + c.latency + 2; x < stop; x += 16 + static_cast<int64_t>(rng() % 8)) plan.command(x, kFcmdTrigger);
  finish(plan, stop + 40);
  expect_no_drops(plan, "4 records per crossing fit while the memory has room");
  expect(plan, [](const Outcome& out) {
    int64_t offered = static_cast<int64_t>(out.seen->inputs.records.size());
    int64_t kept = 0;
    for (int g = 0; g < kGroups; g++) kept += out.model->accepted(g);
    return offered >= 8 * 4 * 2990 && kept == offered && out.model->unknown_acceptances() == 0;
  }, "every group took 4 records in every crossing");
  return {plan};
}

// TRIGGER BURSTS
// Large events fill the queue, bursts are skipped in runs, a COUNTER_RESET
// splits a run, and a fifth run loses triggers.
std::vector<Plan> test_bursts(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  RunConfig c = config(64, 4, 8);
  c.busy_level = 20;
  int64_t go = plan.configure(kFirstAccess, c);
  // Dense hits in the windows of the burst: 128 hits, about 33 crossings of
  // output per event, so 32 queued events last about 1,000 crossings.
  const int64_t burst = go + 2000;
  const int64_t dense_from = burst - c.latency;
  const int64_t dense_to = dense_from + 60;
  const int64_t stop = burst + 2200;
  plan.traffic = [=](Matrix& m, int64_t x, int ts) {
    if (x < go || x >= stop) return;
    for (int g = 0; g < kGroups; g++) {
      if (x >= dense_from && x < dense_to) m.cluster(g, ts, 4, 7);
      else if (m.chance(0.1)) m.cluster(g, ts, m.uniform(1, 3), 7);
    }
  };
  // 36 triggers in a row: 32 fill the queue, the rest open the first run
  int64_t x = burst;
  for (int i = 0; i < 36; i++) plan.command(x++, kFcmdTrigger);
  // Runs split by COUNTER_RESET while the queue stays full: at most one entry
  // retires in these 18 crossings, so the fifth and sixth runs are lost
  for (int run = 0; run < 6; run++) {
    plan.command(x++, kFcmdCounterReset);
    plan.command(x++, kFcmdTrigger);
    plan.command(x++, kFcmdTrigger);
  }
  // At 1 MHz the third byte is fetched about 2,100 crossings after the START,
  // so QUEUE_LEVEL is read while the queue holds the burst.
  plan.read(burst - 1900, kRegEventCount, 3);
  random_triggers(plan, rng, burst + 1300, stop, 30);
  finish(plan, stop + 200);
  expect(plan, [](const Outcome& out) { return out.skipped >= 8 && out.lost >= 2; },
         "skipped events sent and a fifth run lost");
  expect(plan, [](const Outcome& out) {
    for (uint16_t b : out.seen->busy)
      if (b & 0xFF) return true;
    return false;
  }, "busy raised");
  expect(plan, [](const Outcome& out) {
    // Skipped events after a COUNTER_RESET restart at 0
    int restarts = 0;
    for (const SeenEvent& ev : out.events)
      if ((flags_of(ev) & kFlagSkipped) && number_of(ev) == 0 && (ev.header & 0xFFF) == kSkipBx) restarts++;
    return restarts >= 3;
  }, "skip runs numbered from 0 after COUNTER_RESET");
  expect_counter_min(plan, kCntSkipLost, 2, "a fifth run loses triggers");
  plan.checks.push_back([](const Outcome& out, std::vector<std::string>& failures) {
    for (const ReadByte& r : out.seen->reads) {
      if (r.addr != kRegQueueLevel) continue;
      if (r.value < 20)
        failures.push_back("QUEUE_LEVEL read " + std::to_string(r.value) + " in crossing " + std::to_string(r.lo) +
                           " during the burst, expected at least the busy level 20");
      break;
    }
  });
  plan.checks.push_back([](const Outcome& out, std::vector<std::string>& failures) {
    for (const ReadByte& r : out.seen->reads)
      if (r.addr == kRegError && !(r.value & kErrorSkipOverflow)) failures.push_back("ERROR.SKIP_OVERFLOW not set");
  });
  return {plan};
}

// RESYNC
// A RESYNC cuts a large event, drops the queue, refuses a bad shadow set,
// and NO_DATA events follow it.
std::vector<Plan> test_resync(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  RunConfig c = config(40, 4, 6);
  int64_t go = plan.configure(kFirstAccess, c);
  const int64_t dense_from = go + 60;
  const int64_t dense_to = go + 64;
  const int64_t stop = go + 4000;
  plan.traffic = [=](Matrix& m, int64_t x, int ts) {
    if (x < go || x >= stop) return;
    for (int g = 0; g < kGroups; g++) {
      if (x >= dense_from && x < dense_to) m.cluster(g, ts, 4, 7);
      else if (m.chance(0.15)) m.cluster(g, ts, m.uniform(1, 4), 7);
    }
  };
  // 128 hits in one window, two events queued behind it
  int64_t big = dense_from + c.latency;
  plan.command(big, kFcmdTrigger);
  plan.command(big + 1, kFcmdTrigger);
  plan.command(big + 2, kFcmdTrigger);
  plan.command(big + 8, kFcmdResync);
  // Triggers right after: NO_DATA, numbered from 0
  for (int i = 2; i < 60; i += 7) plan.command(big + 8 + i, kFcmdTrigger);

  // A refused shadow set (L below D + W + 3) at the next RESYNC
  int64_t x = big + 200;
  RunConfig bad = config(12, 4, 6);
  plan.write(x, 0x10, {static_cast<uint8_t>(bad.latency), 0});
  int64_t refuse = plan.last_done() + 4;
  random_triggers(plan, rng, big + 80, refuse - 10, 20);
  const int64_t dropped = refuse - 1;
  plan.command(dropped, kFcmdTrigger);  // captured in the RESYNC crossing and dropped with the queue
  plan.command(refuse, kFcmdResync);
  for (int i = 3; i < 80; i += 9) plan.command(refuse + i, kFcmdTrigger);
  random_triggers(plan, rng, refuse + 100, refuse + 600, 20);
  plan.read(refuse + 30, kRegError, 1);
  plan.read(refuse + 30, 0x50, 1);
  plan.write(plan.last_done() + 2, kRegControl, {kControlClearErrors});

  // Back to a valid set, a RESYNC with an empty queue
  int64_t y = plan.configure(plan.last_done() + 700, config(60, 3, 10));
  random_triggers(plan, rng, y, stop - 100, 20);
  finish(plan, stop + 100);
  expect(plan, [](const Outcome& out) { return out.cut == 1; }, "one event cut by the RESYNC");
  expect(plan, [dropped](const Outcome& out) {
    for (const SeenEvent& ev : out.events)
      if (ev.trigger >= 0 && out.model->triggers()[ev.trigger].decode == dropped) return false;
    return true;
  }, "the trigger captured in the RESYNC crossing is dropped with the queue");
  plan.checks.push_back([](const Outcome& out, std::vector<std::string>& failures) {
    bool refused = false;
    for (const ReadByte& r : out.seen->reads) {
      if (r.addr == kRegError && (r.value & kErrorConfigRefused)) refused = true;
      if (r.addr == 0x50 && r.value != 40 && r.lo < out.model->epochs().back().start)
        failures.push_back("ACTIVE_LATENCY " + std::to_string(r.value) + " after the refused set, expected 40");
    }
    if (!refused) failures.push_back("ERROR.CONFIG_REFUSED not set after the refused set");
  });
  expect_counter(plan, kCntResync, 4, "four RESYNC commands");
  expect_counter_min(plan, kCntDiscardedRecords, 1, "records discarded by the RESYNC");
  expect_counter_min(plan, kCntDiscardedEntries, 1, "queued events discarded by the RESYNC");
  return {plan};
}

// RECORD CHECKS
// Late, out-of-order, future and masked records, and a group that is quiet
// for 515 crossings and then sends on-time records.
std::vector<Plan> test_records(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  RunConfig c = config(40, 2, 6);
  c.mask = 0xEF;
  int64_t go = plan.configure(kFirstAccess, c);
  const int64_t stop = go + 3000;
  const int64_t quiet_from = go + 300;
  const int64_t quiet_to = quiet_from + 515;
  plan.traffic = [=](Matrix& m, int64_t x, int ts) {
    if (x < go || x >= stop) return;
    for (int g = 0; g < kGroups; g++) {
      if (g == 2 && x >= quiet_from && x < quiet_to) continue;
      if (g == 2 && x == quiet_from - 1) {
        m.push(g, m.random_record(ts));
        continue;
      }
      // 516 crossings after the last record, a record 5 crossings old: a
      // check on the timestamp mod 512 would see the last one 4 crossings old
      if (g == 2 && x == quiet_to) {
        m.push(g, m.random_record((ts - 5 + 512) % 512), 1);
        continue;
      }
      if (g == 2 && x > quiet_to && x < quiet_to + 4) {
        m.push(g, m.random_record(ts), 2);
        continue;
      }
      if (m.chance(0.12)) m.cluster(g, ts, m.uniform(1, 3), 6);
      int kind = m.uniform(0, 59);
      const int d = 6;
      if (kind == 0) m.push(g, m.random_record((ts - d - m.uniform(1, 8) + 512) % 512), 7);  // late
      if (kind == 1) m.push(g, m.random_record((ts + m.uniform(1, 20)) % 512), 7);           // future
      if (kind == 2) {
        // out of order: a newer record, then an older one inside D
        m.push(g, m.random_record((ts - 1 + 512) % 512), 7);
        m.push(g, m.random_record((ts - 4 + 512) % 512), 7);
      }
      if (kind == 3) m.push(g, m.random_record((ts - d + 512) % 512), 7);  // exactly D old
    }
  };
  // Windows of W = 2 at every other crossing cover every record
  for (int64_t x = go + c.latency + 2; x < stop; x += 2) plan.command(x, kFcmdTrigger);
  finish(plan, stop + 60);
  expect(plan, [=](const Outcome& out) {
    for (const SeenEvent& ev : out.events) {
      if (ev.trigger < 0) continue;
      const Trigger& t = out.model->triggers()[ev.trigger];
      if (t.window > quiet_to - 5 || t.window + t.width <= quiet_to - 5) continue;
      for (uint32_t w : ev.hits)
        if (((w >> 27) & 7) == 2) return true;
    }
    return false;
  }, "on-time records of a group quiet for 515 crossings are accepted");
  expect(plan, [](const Outcome& out) {
    for (const SeenEvent& ev : out.events)
      for (uint32_t w : ev.hits)
        if (((w >> 27) & 7) == 4) return false;
    return true;
  }, "no hit of the masked group");
  for (int g : {0, 3, 7}) {
    expect_counter_min(plan, kCntLate + g, 1, "late and future records counted");
    expect_counter_min(plan, kCntOrder + g, 1, "out-of-order records counted");
  }
  expect_counter(plan, kCntLate + 4, 0, "masked group not counted");
  expect_counter(plan, kCntOrder + 4, 0, "masked group not counted");
  return {plan};
}

// FULL MEMORY
// Group 0 offers 3 records per crossing for longer than its 512 records last
// at L = 300. Every crossing is triggered, so every record must show up in
// an event or be counted as dropped for a full memory.
std::vector<Plan> test_full(uint64_t seed) {
  Plan plan;
  plan.strap = static_cast<uint8_t>(seed % 8);
  RunConfig c = config(300, 4, 4);
  c.busy_level = 32;
  int64_t go = plan.configure(kFirstAccess, c);
  const int64_t stop = go + 900;
  plan.traffic = [=](Matrix& m, int64_t x, int ts) {
    if (x < go || x >= stop) return;
    for (int i = 0; i < 3; i++) m.push(0, make_record(ts, i, static_cast<int>(x % 512), static_cast<int>(x / 512) & 15), 3 * i);
    if (m.chance(0.2)) m.cluster(5, ts, 2, 5);
  };
  for (int64_t x = go + c.latency; x < stop + c.latency; x += 4) plan.command(x, kFcmdTrigger);
  finish(plan, stop + c.latency + 100);
  expect_counter_min(plan, kCntFull, 100, "group 0 overflows its memory");
  expect_counter(plan, kCntFull + 5, 0, "the other groups keep their records");
  plan.checks.push_back([](const Outcome& out, std::vector<std::string>& failures) {
    int64_t shown = 0;
    int lost_flags = 0;
    for (const SeenEvent& ev : out.events) {
      for (uint32_t w : ev.hits) shown += ((w >> 27) & 7) == 0 ? 1 : 0;
      lost_flags += (flags_of(ev) & kFlagHitsLost) ? 1 : 0;
    }
    int64_t offered = 0;
    for (const Handshake& h : out.seen->inputs.records) offered += h.group == 0 ? 1 : 0;
    int64_t full = counter_read(out, kCntFull);
    if (shown + full != offered)
      failures.push_back("group 0: " + std::to_string(shown) + " records sent and " + std::to_string(full) +
                         " counted full, but " + std::to_string(offered) + " taken");
    if (lost_flags == 0) failures.push_back("no event with HITS_LOST");
  });
  return {plan};
}

// NO_DATA
// Windows that begin before the start, after reset and after RESYNC.
std::vector<Plan> test_no_data(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  Load load;
  int before_start = 0;
  for (int64_t x = 5; x < 420; x += 37) {
    plan.command(x, kFcmdTrigger);  // reset values: L = 400
    before_start += x < 400 ? 1 : 0;
  }
  int64_t go = plan.configure(430, config(20, 3, 2));
  for (int64_t x = go; x < go + 30; x++) {
    plan.command(x, kFcmdTrigger);  // every crossing after the start
    before_start += x < go + 20 ? 1 : 0;
  }
  load.to = go + 2500;
  plan.traffic = [load](Matrix& m, int64_t x, int ts) { background(m, x, ts, load); };
  random_triggers(plan, rng, go + 40, go + 2400, 15);
  finish(plan, go + 2550);
  expect(plan, [before_start](const Outcome& out) {
    int no_data = 0;
    for (const SeenEvent& ev : out.events) no_data += (flags_of(ev) & kFlagNoData) ? 1 : 0;
    return no_data == before_start;
  }, "NO_DATA on every window that begins before the start");
  return {plan};
}

// HEADER LATENCY
// Isolated triggers leave their header by k + 3, back-to-back events leave
// no IDLE word between them.
std::vector<Plan> test_latency(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  RunConfig c = config(32, 4, 4);
  int64_t go = plan.configure(kFirstAccess, c);
  const int64_t stop = go + 4000;
  Load load;
  load.from = go;
  load.to = stop;
  load.cluster_rate = 0.3;
  load.spread = 4;
  plan.traffic = [load](Matrix& m, int64_t x, int ts) { background(m, x, ts, load); };
  int64_t x = go + 40;
  while (x < stop - 50) {
    plan.command(x, kFcmdTrigger);
    if (rng() % 3 == 0) {
      for (int i = 1; i <= 4; i++) plan.command(x + i, kFcmdTrigger);
    }
    x += 20 + static_cast<int64_t>(rng() % 40);
  }
  finish(plan, stop + 40);
  expect(plan, [](const Outcome& out) { return out.isolated_triggers >= 50 && out.max_header_latency <= 3; },
         "headers of isolated triggers by k + 3");
  return {plan};
}

// ORBIT
// ORBIT_START early and late, COUNTER_RESET, BX labels and orbit errors.
std::vector<Plan> test_orbit(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  RunConfig c = config(40, 2, 4);
  c.orbit_len = 100;
  int64_t go = plan.configure(kFirstAccess, c);
  plan.command(go - 2, kFcmdOrbitStart);  // BX 0 at the RESYNC, below the new orbit length
  Load load;
  load.from = go;
  load.to = go + 3000;
  plan.traffic = [load](Matrix& m, int64_t x, int ts) { background(m, x, ts, load); };
  // The model gives the BX of each crossing, so the commands go at fixed
  // offsets and the checks read the model.
  plan.command(go + 250, kFcmdOrbitStart);  // BX 51: early
  plan.command(go + 420, kFcmdOrbitStart);  // BX 69: early
  plan.command(go + 521, kFcmdOrbitStart);  // BX 0 after the wrap: late by one
  plan.command(go + 619, kFcmdOrbitStart);  // BX 97: early by two
  plan.command(go + 719, kFcmdOrbitStart);  // BX 99: on time
  plan.command(go + 900, kFcmdCounterReset);
  random_triggers(plan, rng, go + 42, go + 2900, 12);
  plan.read(go + 1000, kRegOrbitCount, 3);
  finish(plan, go + 3050);
  expect_counter(plan, kCntOrbitError, 5, "early and late ORBIT_START counted, the one on time not");
  return {plan};
}

// FAST-COMMAND CODES
// Single-bit errors are corrected and act, double-bit errors are ignored.
std::vector<Plan> test_fcmd(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  RunConfig c = config(30, 2, 4);
  int64_t go = plan.configure(kFirstAccess, c);
  Load load;
  load.from = go;
  load.to = go + 3000;
  plan.traffic = [load](Matrix& m, int64_t x, int ts) { background(m, x, ts, load); };
  int singles = 0;
  int doubles = 0;
  int64_t x = go + 40;
  const uint8_t codes[] = {kFcmdTrigger, kFcmdTrigger, kFcmdOrbitStart, kFcmdCounterReset, kFcmdLinkReset, 0x66, 0xFF};
  while (x < go + 2800) {
    uint8_t code = codes[rng() % 7];
    int kind = static_cast<int>(rng() % 3);
    uint8_t byte = code;
    int a = static_cast<int>(rng() % 8);
    int b = (a + 1 + static_cast<int>(rng() % 7)) % 8;
    if (kind == 1) {
      byte ^= static_cast<uint8_t>(1 << a);
      singles++;
    } else if (kind == 2) {
      byte ^= static_cast<uint8_t>((1 << a) | (1 << b));
      doubles++;
    }
    plan.command(x, byte);
    x += 5 + static_cast<int64_t>(rng() % 20);
  }
  // A RESYNC with one bit off, and one with two bits off that must not act
  plan.command(go + 2850, kFcmdResync ^ 0x10);
  plan.command(go + 2900, kFcmdResync ^ 0x11);
  singles++;
  doubles++;
  finish(plan, go + 3050);
  expect_counter(plan, kCntFcmdCorrected, singles, "single-bit errors corrected");
  expect_counter(plan, kCntFcmdDetected, doubles, "double-bit errors detected");
  expect_counter(plan, kCntResync, 2, "the configuring RESYNC and the corrected one");
  return {plan};
}

// SIZE LIMIT
std::vector<Plan> test_size_limit(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  RunConfig c = config(40, 4, 6);
  c.size_limit = 5 + static_cast<int>(seed % 3);
  int64_t go = plan.configure(kFirstAccess, c);
  Load load;
  load.from = go;
  load.to = go + 2500;
  load.cluster_rate = 0.3;
  plan.traffic = [load](Matrix& m, int64_t x, int ts) { background(m, x, ts, load); };
  random_triggers(plan, rng, go + 45, go + 1200, 10);
  // Then SIZE_LIMIT 0
  plan.write(go + 1250, kRegSizeLimit, {0, 0});
  int64_t y = plan.last_done() + 2;
  plan.command(y, kFcmdResync);
  random_triggers(plan, rng, y + 45, go + 2400, 10);
  finish(plan, go + 2550);
  expect(plan, [](const Outcome& out) {
    int truncated = 0;
    for (const SeenEvent& ev : out.events) truncated += (flags_of(ev) & kFlagTruncated) ? 1 : 0;
    return truncated >= 10;
  }, "TRUNCATED events");
  return {plan};
}

// RESET IN MID-TRAFFIC
// A reset at a random phase while events flow, then an access in the first
// cycle after the reset ends, and a start as after power-up.
std::vector<Plan> test_reset(uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::vector<Plan> plans;
  {
    Plan plan;
    RunConfig c = config(30, 4, 4);
    c.size_limit = 200;
    int64_t go = plan.configure(kFirstAccess, c);
    Load load;
    load.from = go;
    load.cluster_rate = 0.5;
    plan.traffic = [load](Matrix& m, int64_t x, int ts) { background(m, x, ts, load); };
    random_triggers(plan, rng, go + 35, go + 700, 6);
    plan.crossings = go + 600 + static_cast<int64_t>(rng() % 50);
    plan.reset_cycle = static_cast<int>(rng() % 8);
    plan.quiet_end = false;
    plans.push_back(plan);
  }
  {
    Plan plan;
    plan.first_cycle_access = true;
    plan.reset_low = 5 + static_cast<int>(rng() % 9);
    // START in the release cycle, two crossings before the first slot
    I2cOp start;
    start.kind = I2cKind::kRead;
    start.device = plan.device();
    start.addr = kRegId;
    start.count = 1;
    plan.i2c.add(start, -2 * kSlotCycles - 1);
    Load load;
    load.to = 1200;
    plan.traffic = [load](Matrix& m, int64_t x, int ts) { background(m, x, ts, load); };
    plan.command(10, kFcmdTrigger);
    random_triggers(plan, rng, 405, 1150, 20);
    plan.read(20, 0x10, 3);  // shadow back at its reset values
    plan.read(20, 0x50, 3);
    finish(plan, 1250);
    expect(plan, [](const Outcome& out) {
      for (const SeenEvent& ev : out.events)
        if (ev.trigger >= 0 && out.model->triggers()[ev.trigger].decode == 10 && number_of(ev) == 0 &&
            (flags_of(ev) & kFlagNoData))
          return true;
      return false;
    }, "the first event after the reset is number 0 with NO_DATA");
    expect_counter(plan, kCntTrigger, static_cast<int64_t>(std::count_if(plan.fcmd.begin(), plan.fcmd.end(),
                       [](const auto& p) { return p.second == kFcmdTrigger; })),
                   "no TRIGGER taken before the first slot");
    plans.push_back(plan);
  }
  return plans;
}

// SLOW CONTROL
// Foreign address, unmapped and read-only accesses, clears, shadow masks,
// phase errors.
std::vector<Plan> test_registers(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  plan.strap = static_cast<uint8_t>(7 - seed % 8);
  plan.probe(kFirstAccess, static_cast<uint8_t>(plan.device() ^ 4));
  plan.probe(kFirstAccess, static_cast<uint8_t>(plan.device()));
  plan.read(kFirstAccess, kRegId, 2);
  plan.write(kFirstAccess, 0x10, {0xFF, 0xFF, 0xFF, 0xFF, 0xFF});
  plan.read(kFirstAccess, 0x10, 5);
  plan.write(kFirstAccess, 0x16, {0xFF, 0xFF, 0xFF});
  plan.write(kFirstAccess, 0x1A, {0xFF, 0xFF});
  plan.read(kFirstAccess, 0x16, 3);
  plan.read(kFirstAccess, 0x1A, 2);
  plan.read(kFirstAccess, kRegError, 1);
  plan.read(kFirstAccess, 0x0004, 1);  // unmapped
  plan.read(kFirstAccess, kRegError, 1);
  plan.write(plan.last_done(), kRegControl, {kControlClearErrors});
  plan.read(kFirstAccess, kRegError, 1);
  plan.write(kFirstAccess, kRegId, {0x11});  // read-only
  plan.read(kFirstAccess, kRegError, 1);
  plan.read(kFirstAccess, kRegControl, 1);
  int64_t bad = plan.last_done() + 5;
  plan.command(bad, kFcmdResync);  // L = 511 refused
  plan.read(bad + 2, kRegError, 1);
  plan.read(bad + 2, 0x50, 12);
  for (auto [addr, value] : shadow_bytes(config(50, 3, 9)))
    plan.write(plan.last_done(), addr, {value});
  int64_t good = plan.last_done() + 5;
  plan.command(good, kFcmdResync);
  plan.read(good + 2, 0x50, 5);
  plan.read(good + 2, 0x56, 3);
  for (int i = 0; i < 6; i++) plan.marker_glitches.push_back({good + 40 + 13 * i, 1 + static_cast<int>(rng() % 7)});
  int64_t x = plan.read_counters(good + 200);
  plan.write(x, kRegControl, {kControlClearCounters});
  x = plan.read_counters(plan.last_done() + 2);
  finish(plan, x + 2);
  expect_counter(plan, kCntPhaseError, 0, "cleared by CLEAR_COUNTERS");
  plan.checks.push_back([](const Outcome& out, std::vector<std::string>& failures) {
    // The first counter read still holds the phase errors
    for (const ReadByte& r : out.seen->reads) {
      if (r.addr == kRegCounter + 2 * kCntPhaseError) {
        if (r.value != 6) failures.push_back("phase errors read " + std::to_string(r.value) + ", expected 6");
        break;
      }
    }
  });
  return {plan};
}

// RESYNC DURING A SKIP RUN
// 32 events of 128 hits fill the queue and the triggers behind them form
// skip runs. The RESYNC is sent once the links show the first dozen skipped
// events, so it lands while a run is being expanded.
std::vector<Plan> test_skip_resync(uint64_t seed) {
  Plan plan;
  plan.strap = static_cast<uint8_t>(seed % 8);
  RunConfig c = config(40, 4, 6);
  c.busy_level = 32;
  int64_t go = plan.configure(kFirstAccess, c);
  const int64_t burst = go + 200;
  const int64_t dense_from = burst - c.latency;
  const int64_t dense_to = burst + 32 - c.latency + c.window;
  plan.traffic = [=](Matrix& m, int64_t x, int ts) {
    if (x < go) return;
    for (int g = 0; g < kGroups; g++) {
      if (x >= dense_from && x < dense_to) m.cluster(g, ts, 4, 7);
      else if (x < burst && m.chance(0.1)) m.cluster(g, ts, m.uniform(1, 3), 7);
    }
  };
  for (int64_t x = burst; x < burst + 80; x++) plan.command(x, kFcmdTrigger);
  auto skipped_seen = std::make_shared<int>(0);
  auto resync = std::make_shared<int64_t>(-1);
  const int64_t delay = 1 + static_cast<int64_t>(seed % 3);
  plan.on_strobe = [skipped_seen, resync, delay](Plan& p, int64_t x, const std::array<uint32_t, kLinks>& words) {
    for (uint32_t w : words)
      if (w != kIdleWord && word_kind(w) == kWordHeader && (w & 0xFFF) == kSkipBx) (*skipped_seen)++;
    if (*resync < 0 && *skipped_seen >= 12) {
      *resync = x + delay;
      p.command(*resync, kFcmdResync);
      for (int i = 3; i < 60; i += 6) p.command(*resync + i, kFcmdTrigger);
    }
  };
  // The burst leaves after about 1,100 crossings
  finish(plan, burst + 1600);
  expect(plan, [resync](const Outcome&) { return *resync >= 0; }, "skipped events seen on the links");
  plan.checks.push_back([](const Outcome& out, std::vector<std::string>& failures) {
    // Within the RESYNC's epoch, a run with some events sent and some dropped
    const auto& triggers = out.model->triggers();
    const auto& decided = out.queue->decided;
    bool sent = false;
    bool dropped = false;
    for (size_t k = 0; k < triggers.size() && k < decided.size(); k++) {
      if (triggers[k].epoch != 1 || decided[k] != TriggerClass::kSkipped) continue;
      if (triggers[k].seen) sent = true;
      else if (sent && out.queue->enter[k] >= 0) dropped = true;
    }
    if (!sent || !dropped) failures.push_back("the RESYNC did not land inside the expansion of a skip run");
  });
  expect_counter_min(plan, kCntDiscardedEntries, 1, "entries behind the expanding run discarded");
  expect_counter(plan, kCntResync, 2, "the configuring RESYNC and the one in the run");
  return {plan};
}

// SMALLER ORBIT AT A RESYNC
// N drops from 3564 to 200 while BX is far above it, so BX wraps right after
// the RESYNC. Then ORBIT_START on time, a COUNTER_RESET at the end of an
// orbit, an ORBIT_START on BX 0 and an early one.
std::vector<Plan> test_orbit_resync(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  Load load;
  load.from = 40;
  plan.traffic = [load](Matrix& m, int64_t x, int ts) { background(m, x, ts, load); };
  RunConfig c = config(40, 2, 4);
  int64_t go = plan.configure(kFirstAccess, c);
  RunConfig shrink = c;
  shrink.orbit_len = 200;
  plan.write(900, kRegOrbitLen, {static_cast<uint8_t>(shrink.orbit_len), 0});
  // No command moves BX before the RESYNC, so crossing r + 1 has BX
  // (r + 1) mod 3564, kept well above 199, and crossing r + 2 has BX 0
  int64_t r = plan.last_done() + 4;
  while ((r + 1) % 3564 < 300 || (r + 1) % 3564 > 3500) r++;
  plan.command(r, kFcmdResync);
  const int64_t zero = r + 2;
  plan.command(zero + 199, kFcmdOrbitStart);    // on time
  plan.command(zero + 399, kFcmdCounterReset);  // crossing zero + 400 begins an orbit
  plan.command(zero + 400, kFcmdOrbitStart);    // on BX 0: orbit error, no new orbit
  plan.command(zero + 451, kFcmdOrbitStart);    // on BX 50: orbit error
  random_triggers(plan, rng, go + c.latency + 2, r - 1, 12);
  random_triggers(plan, rng, r + 2, zero + 1200, 6);
  plan.read(r + 10, kRegBx, 2);
  plan.read(r + 10, kRegOrbitCount, 3);
  plan.read(zero + 420, kRegOrbitCount, 3);
  plan.read(zero + 420, 0x5A, 2);
  finish(plan, zero + 1300);
  expect(plan, [r](const Outcome& out) {
    const Model& m = *out.model;
    return m.bx(r + 1) == (r + 1) % 3564 && m.bx(r + 2) == 0 && m.orbit(r + 2) == m.orbit(r + 1) + 1;
  }, "BX wraps in the crossing after the RESYNC and the orbit advances");
  expect(plan, [](const Outcome& out) {
    // Events whose window begins in the crossings around the wrap
    int labels = 0;
    for (const SeenEvent& ev : out.events) {
      if (ev.trigger < 0) continue;
      const Trigger& t = out.model->triggers()[ev.trigger];
      labels += (!t.no_data && t.bx < 200 && t.epoch == 2) ? 1 : 0;
    }
    return labels >= 50;
  }, "events labelled with the smaller orbit");
  expect_counter(plan, kCntOrbitError, 2, "ORBIT_START on BX 0 and on BX 50");
  return {plan};
}

// BUSY AND QUEUE_LEVEL
// BUSY_LEVEL 1 with isolated triggers, so busy follows each event from the
// crossing after its capture to its trailer, then BUSY_LEVEL 32 with the
// queue held full while triggers keep coming.
std::vector<Plan> test_busy(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  RunConfig c = config(40, 4, 6);
  c.busy_level = 1;
  int64_t go = plan.configure(kFirstAccess, c);
  plan.read(go + 100, kRegQueueLevel, 1);
  plan.read(go + 100, kRegStatus, 1);
  RunConfig full = c;
  full.busy_level = 32;
  int64_t go2 = plan.configure(plan.last_done(), full);
  // The data byte of a one-byte read is fetched about 1,500 crossings after
  // the START, inside the stretch in which the queue is held full
  const int64_t burst = go2 + 1600;
  plan.read(burst - 1400, kRegQueueLevel, 1);
  const int64_t dense_from = burst - c.latency;
  const int64_t dense_to = burst + 40 - c.latency + c.window;
  plan.traffic = [=](Matrix& m, int64_t x, int ts) {
    if (x < go || x >= dense_to) return;
    for (int g = 0; g < kGroups; g++) {
      if (x >= dense_from) m.cluster(g, ts, 4, 7);
      else if (m.chance(0.2)) m.cluster(g, ts, m.uniform(1, 4), 7);
    }
  };
  for (int64_t x = go + c.latency + 2; x < go2 - 60; x += 20 + static_cast<int64_t>(rng() % 40))
    plan.command(x, kFcmdTrigger);
  for (int64_t x = burst; x < burst + 60; x++) plan.command(x, kFcmdTrigger);
  for (int64_t x = burst + 60; x < burst + 400; x += 2) plan.command(x, kFcmdTrigger);
  finish(plan, burst + 1700);
  expect(plan, [go2](const Outcome& out) {
    bool low = false;
    bool high = false;
    for (int64_t x = 0; x < go2 && x < static_cast<int64_t>(out.seen->busy.size()); x++) {
      high |= (out.seen->busy[x] & 0xFF) != 0;
      low |= (out.seen->busy[x] & 0xFF) == 0;
    }
    return low && high;
  }, "busy rises and falls with single events at BUSY_LEVEL 1");
  expect(plan, [](const Outcome& out) {
    for (auto [lo, hi] : out.queue->count)
      if (lo == kQueueDepth) return true;
    return false;
  }, "queue count reaches 32");
  expect(plan, [](const Outcome& out) {
    // A run entered the queue in the crossing of a trigger that was then skipped
    const auto& q = *out.queue;
    const auto& triggers = out.model->triggers();
    for (size_t j = 1; j < triggers.size() && j < q.decided.size(); j++) {
      if (q.decided[j] != TriggerClass::kSkipped) continue;
      const int64_t capture = triggers[j].decode + 1;
      for (size_t k = 0; k < j; k++)
        if (q.decided[k] == TriggerClass::kSkipped && q.enter[k] == capture) return true;
    }
    return false;
  }, "a run took the last queue entry and the crossing's trigger was skipped");
  plan.checks.push_back([](const Outcome& out, std::vector<std::string>& failures) {
    int full = 0;
    for (const ReadByte& r : out.seen->reads) full += (r.addr == kRegQueueLevel && r.value >= 31) ? 1 : 0;
    if (full == 0) failures.push_back("no QUEUE_LEVEL read of 31 or 32 while the queue was held full");
  });
  return {plan};
}

// QUIET SPELLS
// Every group stops for 515 crossings after its last record, then sends
// records up to 8 crossings old. Read mod 512 the last timestamp would look
// 3 crossings old. A second spell of 1,539 crossings does the same past the
// saturation of the crossings since the start.
std::vector<Plan> test_quiet(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  RunConfig c = config(40, 2, 8);
  int64_t go = plan.configure(kFirstAccess, c);
  const int64_t last = go + 200;
  const int64_t back = last + 515;
  const int64_t last2 = back + 300;
  const int64_t back2 = last2 + 1539;
  const int64_t stop = back2 + 300;
  plan.traffic = [=](Matrix& m, int64_t x, int ts) {
    if (x < go || x >= stop) return;
    for (int g = 0; g < kGroups; g++) {
      if (x == last || x == last2) {
        m.push(g, m.random_record(ts));
      } else if (x == back || x == back2) {
        for (int age : {8, 5, 3, 0}) m.push(g, m.random_record((ts - age + 512) % 512), g % 4);
      } else if ((x > go && x < last) || (x > back && x < last2) || (x > back2)) {
        if (m.chance(0.15)) m.cluster(g, ts, m.uniform(1, 3), 6);
      }
    }
  };
  random_triggers(plan, rng, go + c.latency + 2, last + c.latency + 4, 8);
  for (int64_t x : {back, back2})
    for (int64_t t = x - 8; t <= x; t += 2) plan.command(t + c.latency, kFcmdTrigger);
  random_triggers(plan, rng, back + c.latency + 4, last2 + c.latency + 4, 8);
  random_triggers(plan, rng, back2 + c.latency + 4, stop, 8);
  plan.read(back2 - 100, 0x50, 1);
  finish(plan, stop + 60);
  for (int g = 0; g < kGroups; g++) expect_counter(plan, kCntOrder + g, 0, "nothing out of order after a quiet spell");
  for (int g = 0; g < kGroups; g++) expect_counter(plan, kCntLate + g, 0, "nothing late after a quiet spell");
  expect(plan, [=](const Outcome& out) {
    // Every group's records 8 crossings old are in the events of the spells' ends
    int found = 0;
    for (const SeenEvent& ev : out.events) {
      if (ev.trigger < 0) continue;
      const Trigger& t = out.model->triggers()[ev.trigger];
      if (t.window != back - 8 && t.window != back2 - 8) continue;
      found += static_cast<int>(ev.hits.size());
    }
    return found >= 2 * kGroups;
  }, "records 8 crossings old accepted after each spell");
  return {plan};
}

// MEMORY ERRORS
// Bits flipped in the hit-memory and BX-table macros. A double error drops
// the record with MEM_ERROR and still counts against SIZE_LIMIT, a table row
// with a double error gives an event without hits, and single errors are
// corrected and counted.
std::vector<Plan> test_mem_error(uint64_t seed) {
  Plan plan;
  RunConfig c = config(60, 2, 6);
  int64_t go = plan.configure(kFirstAccess, c);
  RunConfig limited = c;
  limited.size_limit = 3;
  const int64_t a = go + 20;   // hit memory, double error in group 1
  const int64_t b = go + 40;   // hit memory, single error in group 5
  const int64_t t = go + 60;   // table row of t, double error
  const int64_t d = go + 90;   // table row, single error
  const int64_t f = go + 120;  // hit memory, three bits in group 2
  const int64_t go2 = plan.configure(go + 300, limited);
  const int64_t e = go2 + 20;  // SIZE_LIMIT 3 with a double error among the records read
  const int64_t flip = 7 + static_cast<int64_t>(seed % 20);
  plan.traffic = [=](Matrix& m, int64_t x, int ts) {
    auto put = [&](int group, int count) {
      for (int i = 0; i < count; i++) m.push(group, make_record(ts, i, static_cast<int>(x % 512), group), 1 + i);
    };
    if (x == a || x == e) {
      put(0, 1);
      put(1, 1);
      put(2, 3);
    }
    if (x == b) {
      put(5, 1);
      put(6, 1);
    }
    if (x == t || x == d) put(4, 2);
    if (x == t + 1) put(3, 1);
    if (x == f) {
      put(0, 2);
      put(2, 1);
      put(6, 2);
    }
  };
  plan.faults.push_back({FaultTarget::kHitMemory, 1, -1, a, a + 4, {3, static_cast<int>(flip)}});
  plan.faults.push_back({FaultTarget::kHitMemory, 5, -1, b, b + 4, {static_cast<int>(flip)}});
  plan.faults.push_back({FaultTarget::kTableRow, 0, t, t + c.drain + 1, t + c.drain + 2, {2, static_cast<int>(40 + flip)}});
  plan.faults.push_back({FaultTarget::kTableRow, 0, d, d + c.drain + 1, d + c.drain + 2, {static_cast<int>(40 + flip)}});
  plan.faults.push_back({FaultTarget::kHitMemory, 1, -1, e, e + 4, {0, static_cast<int>(flip)}});
  const int triple = static_cast<int>(seed % 7);
  plan.faults.push_back({FaultTarget::kHitMemory, 2, -1, f, f + 4, {1 + triple, 12 + triple, 30 - triple}});
  plan.command(a + c.latency, kFcmdTrigger);
  plan.command(b + c.latency, kFcmdTrigger);
  plan.command(t - 2 + c.latency, kFcmdTrigger);  // rows t - 3 to t - 1: clean
  plan.command(t + c.latency, kFcmdTrigger);      // row t: no hits, BX 4095
  plan.command(t + 1 + c.latency, kFcmdTrigger);  // row t as row t - 1: no hits, its own BX
  plan.command(t + 3 + c.latency, kFcmdTrigger);  // rows t + 2 to t + 4: clean
  plan.command(d + c.latency, kFcmdTrigger);
  plan.command(f + c.latency, kFcmdTrigger);
  plan.command(f + 4 + c.latency, kFcmdTrigger);
  plan.command(e + c.latency, kFcmdTrigger);
  finish(plan, e + c.latency + 60);
  expect(plan, [](const Outcome& out) { return out.seen->inputs.injections.size() == 6; }, "six faults placed");
  auto flags_at = [](const Outcome& out, int64_t decode) {
    for (const SeenEvent& ev : out.events)
      if (ev.trigger >= 0 && out.model->triggers()[ev.trigger].decode == decode) return flags_of(ev);
    return -1;
  };
  expect(plan, [=](const Outcome& out) { return flags_at(out, a + c.latency) == kFlagMemError; },
         "hit-memory double error: MEM_ERROR");
  expect(plan, [=](const Outcome& out) { return flags_at(out, b + c.latency) == 0; },
         "hit-memory single error: no flag");
  expect(plan, [=](const Outcome& out) {
    return flags_at(out, t + c.latency) == kFlagMemError && flags_at(out, t + 1 + c.latency) == kFlagMemError &&
           flags_at(out, t - 2 + c.latency) == 0 && flags_at(out, t + 3 + c.latency) == 0;
  }, "table double error: MEM_ERROR on the events that read the row");
  expect(plan, [=](const Outcome& out) { return flags_at(out, e + c.latency) == (kFlagMemError | kFlagTruncated); },
         "SIZE_LIMIT counts the dropped record");
  // Three bits: the event and the one after it must still be framed
  expect(plan, [=](const Outcome& out) {
    return (flags_at(out, f + c.latency) & ~kFlagMemError) == 0 && flags_at(out, f + 4 + c.latency) == 0;
  }, "hit-memory three-bit error: event framed, the next one intact");
  expect_counter_min(plan, kCntMemDouble, 2, "two records read with a double error");
  expect_counter_min(plan, kCntMemSingle, 1, "one record corrected");
  expect_counter_min(plan, kCntBufDouble, 2, "the table row read by two captures");
  expect_counter_min(plan, kCntBufSingle, 1, "the table row corrected");
  return {plan};
}

// COUNT ERRORS
// A double error in the count entry of crossing b (group 3), then after a
// RESYNC one in the held closing count of b (group 5), and after a second
// RESYNC a single error in a count entry. From the closing of b until the
// RESYNC every event whose window ends at or after b has no hits and
// MEM_ERROR, and ERROR.RESYNC_NEEDED stays set until it is cleared.
std::vector<Plan> test_count_error(uint64_t seed) {
  Plan plan;
  plan.strap = static_cast<uint8_t>(seed % 8);
  RunConfig c = config(60, 2, 6);
  const int64_t go = plan.configure(kFirstAccess, c);
  Load load;
  load.groups = 0xFF & ~(1 << 3) & ~(1 << 5);
  load.from = go;
  const int64_t flip = static_cast<int64_t>(seed % 3);

  // Epoch of the count entry
  const int64_t b1 = go + 40 + flip;
  const std::vector<int64_t> first = {b1 - 4, b1 - 1, b1 + 2, b1 + 100};  // windows of the triggers
  int op = plan.read(b1 + 200, kRegError, 1);
  const int64_t resync1 = plan.done(op) + 4;
  plan.command(resync1, kFcmdResync);

  // Epoch of the held count. ERROR is read, cleared and read again first.
  const int64_t after1 = resync1 + 70;  // window of a trigger after the RESYNC
  op = plan.read(resync1 + 2, kRegError, 1);
  op = plan.write(plan.done(op), kRegControl, {kControlClearErrors});
  op = plan.read(plan.done(op), kRegError, 1);
  const int64_t b2 = plan.done(op) + 20 + flip;
  const std::vector<int64_t> second = {b2 - 1, b2 + 2};
  op = plan.read(b2 + 100, kRegError, 1);
  const int64_t resync2 = plan.done(op) + 4;
  plan.command(resync2, kFcmdResync);

  // Epoch of the single error
  const int64_t b3 = resync2 + 40;
  const int64_t end = b3 + c.latency + 60;
  plan.write(b3 + c.latency + 10, kRegControl, {kControlClearErrors});

  plan.traffic = [=](Matrix& m, int64_t x, int ts) {
    background(m, x, ts, load);
    auto put = [&](int group) { m.push(group, make_record(ts, 1, static_cast<int>(x % 512), group), 1); };
    for (int64_t w : {b1 - 4, b1, b1 + 3, after1, b3}) if (x == w) put(3);
    for (int64_t w : {b2 - 2, b2, b2 + 2, after1, b3}) if (x == w) put(5);
  };
  plan.faults.push_back({FaultTarget::kCountEntry, 3, b1, b1, b1 + 2, {0, 1}});
  plan.faults.push_back({FaultTarget::kHeldCount, 5, b2, b2 + c.drain + 1, b2 + c.drain + 1, {0, 1}, 4});
  plan.faults.push_back({FaultTarget::kCountEntry, 3, b3, b3, b3 + 2, {static_cast<int>(flip)}});
  for (int64_t t : first) plan.command(t + c.latency, kFcmdTrigger);
  plan.command(after1 + c.latency, kFcmdTrigger);
  for (int64_t t : second) plan.command(t + c.latency, kFcmdTrigger);
  plan.command(b3 + c.latency, kFcmdTrigger);
  finish(plan, end);

  expect(plan, [](const Outcome& out) { return out.seen->inputs.injections.size() == 3; }, "three faults placed");
  auto event_of = [](const Outcome& out, int64_t decode) -> const SeenEvent* {
    for (const SeenEvent& ev : out.events)
      if (ev.trigger >= 0 && out.model->triggers()[ev.trigger].decode == decode && ev.complete) return &ev;
    return nullptr;
  };
  auto expect_event = [&](int64_t t, int flags, bool hits, const std::string& what) {
    plan.checks.push_back([=](const Outcome& out, std::vector<std::string>& failures) {
      const SeenEvent* ev = event_of(out, t + c.latency);
      if (!ev) {
        failures.push_back("no event for the window of crossing " + std::to_string(t) + ": " + what);
        return;
      }
      if (flags_of(*ev) != flags || ev->hits.empty() == hits)
        failures.push_back("event " + std::to_string(number_of(*ev)) + " has flags " + flag_names(flags_of(*ev)) +
                           " and " + std::to_string(ev->hits.size()) + " hits, expected " + flag_names(flags) +
                           (hits ? " with hits" : " without hits") + ": " + what);
    });
  };
  expect_event(first[0], 0, true, "window ends before b");
  expect_event(first[1], kFlagMemError | kFlagHitsLost, false, "window holds b");
  expect_event(first[2], kFlagMemError, false, "window after b");
  expect_event(first[3], kFlagMemError, false, "100 crossings later");
  expect_event(after1, 0, true, "after the RESYNC");
  expect_event(second[0], kFlagMemError | kFlagHitsLost, false, "window holds b of the held count");
  expect_event(second[1], kFlagMemError, false, "window after b of the held count");
  expect_event(b3, 0, true, "single error in a count entry");
  plan.checks.push_back([](const Outcome& out, std::vector<std::string>& failures) {
    std::vector<int> errors;
    for (const ReadByte& r : out.seen->reads)
      if (r.addr == kRegError) errors.push_back(r.value & kErrorResyncNeeded ? 1 : 0);
    const std::vector<int> expected = {1, 1, 0, 1, 0};
    if (errors != expected) {
      std::string text;
      for (int e : errors) text += std::to_string(e);
      failures.push_back("ERROR.RESYNC_NEEDED read as " + text + ", expected 11010 (set, kept by the RESYNC, cleared, "
                         "set again, cleared)");
    }
  });
  expect_counter_min(plan, kCntBufDouble, 2, "the closings of the two lost counts");
  expect_counter_min(plan, kCntBufSingle, 1, "the corrected count entry");
  return {plan};
}

// QUEUE ENTRY ERRORS
// Three events of 128 hits hold the head of the queue while two small
// entries wait behind them, each with one bit flipped in the queue macro.
std::vector<Plan> test_queue_error(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  RunConfig c = config(40, 4, 6);
  c.busy_level = 32;
  int64_t go = plan.configure(kFirstAccess, c);
  const int64_t burst = go + 200;
  const int64_t dense_from = burst - c.latency;
  const int64_t dense_to = dense_from + 2 + c.window;
  const int64_t stop = burst + 900;
  plan.traffic = [=](Matrix& m, int64_t x, int ts) {
    if (x < go || x >= stop) return;
    for (int g = 0; g < kGroups; g++) {
      if (x >= dense_from && x < dense_to) m.cluster(g, ts, 4, 7);
      else if (m.chance(0.15)) m.cluster(g, ts, m.uniform(1, 3), 7);
    }
  };
  for (int64_t x = burst; x < burst + 3; x++) plan.command(x, kFcmdTrigger);
  // The captures write the queue in the crossing after the decode. No other
  // trigger lies within 4 crossings, so the write is the only change.
  const std::vector<int64_t> flipped = {burst + 8, burst + 16};
  for (size_t i = 0; i < flipped.size(); i++) {
    const int64_t k = flipped[i];
    plan.command(k, kFcmdTrigger);
    plan.faults.push_back({FaultTarget::kQueueEntry, 0, k, k, k + 3, {static_cast<int>(seed * 5 + 7 * i)}});
  }
  random_triggers(plan, rng, burst + 200, stop, 25);
  finish(plan, stop + 60);
  expect(plan, [](const Outcome& out) { return out.seen->inputs.injections.size() == 2; }, "two faults placed");
  expect(plan, [=](const Outcome& out) {
    // Both entries still waited behind two events when the bit was flipped
    int intact = 0;
    for (const SeenEvent& ev : out.events) {
      if (ev.trigger < 0) continue;
      const Trigger& t = out.model->triggers()[ev.trigger];
      if (std::find(flipped.begin(), flipped.end(), t.decode) == flipped.end()) continue;
      int ahead = 0;
      for (const SeenEvent& other : out.events)
        if (other.header_crossing < ev.header_crossing && other.complete && other.trailer_crossing > t.decode + 3)
          ahead++;
      intact += (ev.complete && flags_of(ev) == 0 && ahead >= 2) ? 1 : 0;
    }
    return intact == 2;
  }, "both flipped entries wait behind two events and give intact events");
  expect_counter_min(plan, kCntBufSingle, 2, "one correction per flipped entry");
  expect_counter(plan, kCntBufDouble, 0, "single errors only");
  return {plan};
}

// RESYNC WITH SKIP RUNS WAITING
// 32 events of 128 hits fill the queue, the triggers behind them form two or
// three runs split by COUNTER_RESET, and the RESYNC comes while the second
// event is on the links, long before the first skipped event could leave.
std::vector<Plan> test_resync_runs(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  plan.strap = static_cast<uint8_t>(seed % 8);
  RunConfig c = config(40, 4, 6);
  c.busy_level = 32;
  int64_t go = plan.configure(kFirstAccess, c);
  const int64_t burst = go + 200;
  const int64_t dense_from = burst - c.latency;
  const int64_t dense_to = burst + 32 - c.latency + c.window;
  auto resync = std::make_shared<int64_t>(-1);
  plan.traffic = [=](Matrix& m, int64_t x, int ts) {
    if (x < go) return;
    const bool after = *resync >= 0 && x > *resync;
    for (int g = 0; g < kGroups; g++) {
      if (x >= dense_from && x < dense_to) m.cluster(g, ts, 4, 7);
      else if ((x < burst || after) && m.chance(0.1)) m.cluster(g, ts, m.uniform(1, 3), 7);
    }
  };
  for (int64_t x = burst; x < burst + 32; x++) plan.command(x, kFcmdTrigger);
  // The first trailer leaves about 35 crossings after the burst began, so
  // the first group of triggers spans it and a run waits either way
  const int runs = 2 + static_cast<int>(seed % 2);
  int64_t x = burst + 32;
  for (int i = 0; i < 6; i++) plan.command(x++, kFcmdTrigger);
  for (int run = 1; run < runs; run++) {
    plan.command(x++, kFcmdCounterReset);
    plan.command(x++, kFcmdTrigger);
    plan.command(x++, kFcmdTrigger);
  }
  const int64_t last_trigger = x - 1;
  const int64_t delay = 10 + static_cast<int64_t>(seed % 3);
  plan.on_strobe = [=](Plan& p, int64_t now, const std::array<uint32_t, kLinks>& words) {
    if (*resync >= 0 || now < burst) return;
    for (uint32_t w : words) {
      if (w == kIdleWord || word_kind(w) != kWordHeader || ((w >> 12) & 0xFFFF) != 1) continue;
      *resync = std::max(now + delay, last_trigger + 4);
      p.command(*resync, kFcmdResync);
      for (int i = 3; i < 60; i += 6) p.command(*resync + i, kFcmdTrigger);
      for (int64_t k = *resync + 70; k < *resync + 700; k += 11 + static_cast<int64_t>(now % 7)) p.command(k, kFcmdTrigger);
      return;
    }
  };
  finish(plan, burst + 900);
  expect(plan, [resync](const Outcome&) { return *resync >= 0; }, "event 1 of the burst seen on the links");
  expect(plan, [](const Outcome& out) { return out.cut == 1; }, "one event cut by the RESYNC");
  plan.checks.push_back([resync, runs](const Outcome& out, std::vector<std::string>& failures) {
    const QueueResult& q = *out.queue;
    const int64_t r = *resync;
    auto waiting = q.runs_dropped.find(r);
    auto discarded = q.discarded.find(r);
    if (waiting == q.runs_dropped.end() || discarded == q.discarded.end()) {
      failures.push_back("no queue state at the RESYNC");
      return;
    }
    if (waiting->second != runs)
      failures.push_back(std::to_string(waiting->second) + " skip runs waiting at the RESYNC, expected " +
                         std::to_string(runs));
    if (q.count[r] != std::make_pair(kQueueDepth, kQueueDepth))
      failures.push_back("queue count " + std::to_string(q.count[r].second) + " at the RESYNC, expected a full queue");
    // A full queue less the entry being sent, and every waiting run
    const int64_t expected = kQueueDepth - 1 + runs;
    if (discarded->second.first != expected || discarded->second.second != expected)
      failures.push_back("model drops " + std::to_string(discarded->second.first) + " to " +
                         std::to_string(discarded->second.second) + " entries, expected " + std::to_string(expected));
    int64_t total = 0;
    for (const auto& [crossing, range] : q.discarded) total += range.first;
    int64_t got = counter_read(out, kCntDiscardedEntries);
    if (got != total || total != expected)
      failures.push_back("COUNTER[44] read " + std::to_string(got) + ", expected " + std::to_string(expected));
    for (const SeenEvent& ev : out.events)
      if (ev.trigger >= 0 && out.model->triggers()[ev.trigger].epoch == 1 && (flags_of(ev) & kFlagSkipped))
        failures.push_back("skipped event " + std::to_string(number_of(ev)) + " sent before the RESYNC");
  });
  expect_counter(plan, kCntResync, 2, "the configuring RESYNC and the one with runs waiting");
  return {plan};
}

// SATURATED COUNTER
// Group 0 offers a record from the future in every cycle, so counter 0
// counts every cycle and saturates after 8,192 crossings. It is read there
// and again after more late records, then cleared and counted up again.
constexpr int64_t kLateCrossings = 12000;
constexpr int64_t kRecountCrossings = 100;

std::vector<Plan> test_saturate(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  RunConfig c = config(40, 2, 6);
  int64_t go = plan.configure(kFirstAccess, c);
  const int64_t late_to = go + kLateCrossings;

  // A read's low byte is fetched about 1,800 crossings after its START
  plan.read(go + 8300, kRegCounter, 2);
  plan.read(plan.last_done(), kRegCounter, 2);
  plan.write(late_to + 20, kRegControl, {kControlClearCounters});
  plan.read(plan.last_done(), kRegCounter, 2);
  const int64_t recount = plan.last_done() + 20;
  plan.read(recount + kRecountCrossings + 20, kRegCounter, 2);

  Load load;
  load.from = go;
  load.groups = 0xFE;
  plan.traffic = [=](Matrix& m, int64_t x, int ts) {
    background(m, x, ts, load);
    if ((x >= go && x < late_to) || (x >= recount && x < recount + kRecountCrossings))
      for (int i = 0; i < kSlotCycles; i++) m.push(0, m.random_record((ts + 100 + m.uniform(0, 300)) % 512), i);
  };
  random_triggers(plan, rng, go + c.latency + 2, recount + 1000, 40);
  finish(plan, recount + 1100);
  plan.checks.push_back([](const Outcome& out, std::vector<std::string>& failures) {
    std::map<int, int> value;
    for (const ReadByte& r : out.seen->reads)
      if (r.addr == kRegCounter || r.addr == kRegCounter + 1) value[r.op] |= r.value << (8 * (r.addr - kRegCounter));
    const std::vector<int> expected = {0xFFFF, 0xFFFF, 0, 8 * static_cast<int>(kRecountCrossings)};
    std::vector<int> got;
    for (auto [op, v] : value) got.push_back(v);
    for (size_t i = 0; i < expected.size(); i++)
      if (i >= got.size() || got[i] != expected[i])
        failures.push_back("read " + std::to_string(i) + " of COUNTER[0]: " +
                           (i < got.size() ? std::to_string(got[i]) : std::string("missing")) + ", expected " +
                           std::to_string(expected[i]));
  });
  for (int g = 1; g < kGroups; g++) expect_counter(plan, kCntLate + g, 0, "only group 0 sends late records");
  return {plan};
}

// SCOREBOARD SELF-TEST
// The smoke run again, then each of a list of single faults placed in a copy
// of what was seen. Every one must make the scoreboard fail.
std::vector<Plan> test_scoreboard(uint64_t seed) {
  std::vector<Plan> plans = test_smoke(seed);
  plans[0].mutate = true;
  return plans;
}

// TEST TABLE
using TestFn = std::function<std::vector<Plan>(uint64_t)>;

const std::map<std::string, TestFn>& tests() {
  static const std::map<std::string, TestFn> table = {
      {"smoke", test_smoke},         {"reference", test_reference}, {"sustained", test_sustained},
      {"bursts", test_bursts},       {"resync", test_resync},       {"records", test_records},
      {"full", test_full},           {"no_data", test_no_data},     {"latency", test_latency},
      {"orbit", test_orbit},         {"fcmd", test_fcmd},           {"size_limit", test_size_limit},
      {"reset", test_reset},         {"registers", test_registers}, {"scoreboard", test_scoreboard},
      {"skip_resync", test_skip_resync}, {"orbit_resync", test_orbit_resync}, {"busy", test_busy},
      {"quiet", test_quiet},         {"mem_error", test_mem_error}, {"count_error", test_count_error}, {"queue_error", test_queue_error},
      {"resync_runs", test_resync_runs}, {"saturate", test_saturate},
  };
  return table;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    printf("usage: %s <test> [seed] [+verilator+...]\n", argv[0]);
    return 2;
  }
  std::string name = argv[1];
  uint64_t seed = argc > 2 && argv[2][0] != '+' ? std::strtoull(argv[2], nullptr, 0) : 1;
  if (name == "model_self") {
    std::string report;
    bool ok = model_self_check(&report);
    printf("%s", report.c_str());
    printf("%s %s\n", ok ? "PASS" : "FAIL", name.c_str());
    return ok ? 0 : 1;
  }
  if (name == "list") {
    printf("model_self\n");
    for (const auto& test : tests()) printf("%s\n", test.first.c_str());
    for (const auto& test : protocol_tests()) printf("%s\n", test.first.c_str());
    return 0;
  }
  const auto& table = tests().count(name) ? tests() : protocol_tests();
  auto it = table.find(name);
  if (it == table.end()) {
    printf("unknown test %s\nFAIL %s\n", name.c_str(), name.c_str());
    return 2;
  }
  Harness harness(it->second(seed), name, seed, argc, argv);
  return harness.run() ? 0 : 1;
}
