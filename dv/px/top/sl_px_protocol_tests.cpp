#include <algorithm>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <tuple>
#include <vector>

#include "sl_px_harness.h"
#include "sl_px_model.h"

namespace slpx {

namespace {

constexpr int64_t kFirstAccess = 5;

// HELPERS
RunConfig config(int latency, int window, int drain) {
  RunConfig c;
  c.latency = latency;
  c.window = window;
  c.drain = drain;
  return c;
}

void finish(Plan& plan, int64_t quiet) {
  int64_t x = plan.read_status(std::max(quiet, plan.last_done()));
  x = plan.read_counters(x);
  plan.crossings = x + 8;
}

int flags_of(const SeenEvent& ev) { return ev.complete ? static_cast<int>((ev.trailer >> 14) & 0x3F) : 0; }
int number_of(const SeenEvent& ev) { return static_cast<int>((ev.header >> 12) & 0xFFFF); }
int bx_of(const SeenEvent& ev) { return static_cast<int>(ev.header & 0xFFF); }
int group_of(uint32_t hit) { return static_cast<int>((hit >> 27) & 7); }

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

// The event of the trigger decoded in a crossing, or null
const SeenEvent* event_at(const Outcome& out, int64_t decode) {
  for (const SeenEvent& ev : out.events)
    if (ev.trigger >= 0 && out.model->triggers()[ev.trigger].decode == decode) return &ev;
  return nullptr;
}

// One check on the event of a trigger, with its own message
void expect_event(Plan& plan, int64_t decode, const std::string& what,
                  std::function<std::string(const Outcome&, const SeenEvent&)> test) {
  plan.checks.push_back([=](const Outcome& out, std::vector<std::string>& failures) {
    const SeenEvent* ev = event_at(out, decode);
    if (!ev || !ev->complete) {
      failures.push_back("no complete event for the trigger of crossing " + std::to_string(decode) + " (" + what + ")");
      return;
    }
    std::string problem = test(out, *ev);
    if (!problem.empty())
      failures.push_back("event " + std::to_string(number_of(*ev)) + " of the trigger in crossing " +
                         std::to_string(decode) + ": " + problem + " (" + what + ")");
  });
}

std::string describe_event(const SeenEvent& ev) {
  return std::to_string(ev.hits.size()) + " hits, BX " + std::to_string(bx_of(ev)) + ", flags " +
         flag_names(flags_of(ev));
}

void expect_no_loss(Plan& plan) {
  plan.checks.push_back([](const Outcome& out, std::vector<std::string>& failures) {
    if (out.lost != 0) failures.push_back(std::to_string(out.lost) + " triggers lost");
    for (const Trigger& t : out.model->triggers())
      if (!t.seen) failures.push_back("no event for the trigger of crossing " + std::to_string(t.decode));
  });
}

// FREE POINTER OF AN EMPTY QUEUE
// Group 0 keeps its memory full at L = 500. An empty event for the crossing
// after its last records meets an idle queue, so it can be popped before the
// free row of its capture crossing is read. A pointer that then falls back
// one row would give the lane more than 512 held records.
std::vector<Plan> test_free_order(uint64_t seed) {
  Plan plan;
  plan.strap = static_cast<uint8_t>(seed % 8);
  RunConfig c = config(500, 1, 0);
  c.busy_level = 32;
  int64_t go = plan.configure(kFirstAccess, c);
  const int64_t gap = go + 58 + 7 * static_cast<int64_t>(seed);  // group 0 sends nothing here
  const int64_t empty = gap + c.latency;                         // decode of the empty event
  const int64_t stop = go + 1160;
  plan.traffic = [=](Matrix& m, int64_t x, int ts) {
    if (x < go || x >= stop || x == gap) return;
    for (int i = 0; i < 4; i++)
      m.push(0, make_record(ts, i, static_cast<int>(x % 512), static_cast<int>(x / 512) & 15), i);
    if (x % 16 == seed % 16) m.push(3, m.random_record(ts), 5);
  };

  // Windows of the first filling, then the crossings after the gap, then
  // those accepted once the first records were freed. The queue stays idle
  // for 12 crossings before the empty event.
  for (int64_t t = go + 1; t < go + 140; t += 3) {
    if (t + c.latency >= empty - 12 && t + c.latency <= empty) continue;
    plan.command(t + c.latency, kFcmdTrigger);
  }
  plan.command(empty, kFcmdTrigger);
  for (int64_t t = go + 490; t < stop - 4; t += 5) plan.command(t + c.latency, kFcmdTrigger);
  // Every crossing whose records meet the pointer of the empty event's capture
  for (int64_t t = empty - 4; t <= empty + 12; t++) plan.command(t + c.latency + 1, kFcmdTrigger);
  finish(plan, stop + c.latency + 40);

  expect_event(plan, empty, "empty window after the last records", [=](const Outcome& out, const SeenEvent& ev) {
    const int bx = out.model->bx(gap);
    if (ev.hits.empty() && flags_of(ev) == 0 && bx_of(ev) == bx) return std::string();
    return describe_event(ev) + ", expected no hit, BX " + std::to_string(bx) + " and no flag";
  });
  plan.checks.push_back([=](const Outcome& out, std::vector<std::string>& failures) {
    if (!out.queue || out.queue->count[empty + 1] != std::make_pair(0, 0))
      failures.push_back("the empty event did not meet an idle queue");
    int64_t later = 0;
    int64_t shown = 0;
    for (const SeenEvent& ev : out.events) {
      if (ev.trigger < 0 || out.model->triggers()[ev.trigger].decode <= empty) continue;
      later++;
      for (uint32_t w : ev.hits) shown += group_of(w) == 0 ? 1 : 0;
    }
    if (later < 100 || shown < 150)
      failures.push_back("only " + std::to_string(later) + " events and " + std::to_string(shown) +
                         " records of group 0 after the empty event");
  });
  for (int g = 0; g < kGroups; g++) {
    expect_counter(plan, kCntLate + g, 0, "every record on time");
    expect_counter(plan, kCntOrder + g, 0, "every record in order");
  }
  expect_counter(plan, kCntFull + 3, 0, "group 3 has room");
  plan.checks.push_back([](const Outcome& out, std::vector<std::string>& failures) {
    if (counter_read(out, kCntFull) < 1000) failures.push_back("group 0 memory not held full");
  });
  expect_no_loss(plan);
  return {plan};
}

// COUNT OF A RECORD TAKEN IN CYCLE 7
// A record of crossing t taken at age D in cycle 7 of crossing t + D belongs
// to the row of t, which is closed in the next crossing.
std::vector<Plan> test_count_cycle7(uint64_t seed) {
  Plan plan;
  RunConfig c = config(16, 1, 2);
  int64_t go = plan.configure(kFirstAccess, c);
  std::vector<int64_t> stamps;
  for (int i = 0; i < 8; i++) stamps.push_back(go + 100 + 23 * i);
  const int64_t stop = stamps.back() + 60;
  plan.traffic = [=](Matrix& m, int64_t x, int ts) {
    for (size_t i = 0; i < stamps.size(); i++) {
      if (x != stamps[i] + c.drain) continue;
      const int group = static_cast<int>((i + seed) % kGroups);
      m.push(group, make_record(static_cast<int>(stamps[i] % 512), static_cast<int>(i), 100 + static_cast<int>(seed), 9),
             kSlotCycles - 1);
    }
    (void)ts;
  };
  for (size_t i = 0; i < stamps.size(); i++) {
    const int64_t t = stamps[i];
    const int group = static_cast<int>((i + seed) % kGroups);
    plan.command(t + c.latency, kFcmdTrigger);
    plan.command(t + 1 + c.latency, kFcmdTrigger);
    expect_event(plan, t + c.latency, "record of age D in cycle 7", [group](const Outcome&, const SeenEvent& ev) {
      if (ev.hits.size() == 1 && group_of(ev.hits[0]) == group && ((ev.hits[0] >> 9) & 3) == 0 && flags_of(ev) == 0)
        return std::string();
      return describe_event(ev) + ", expected the one hit of group " + std::to_string(group);
    });
    expect_event(plan, t + 1 + c.latency, "next window", [](const Outcome&, const SeenEvent& ev) {
      if (ev.hits.empty() && flags_of(ev) == 0) return std::string();
      return describe_event(ev) + ", expected no hit";
    });
  }
  plan.checks.push_back([](const Outcome& out, std::vector<std::string>& failures) {
    for (const Handshake& h : out.seen->inputs.records)
      if (h.cycle != kSlotCycles - 1)
        failures.push_back("record taken in cycle " + std::to_string(h.cycle) + " of crossing " +
                           std::to_string(h.crossing) + ", expected cycle 7");
  });
  finish(plan, stop);
  for (int g = 0; g < kGroups; g++) expect_counter(plan, kCntLate + g, 0, "age D is on time");
  expect_no_loss(plan);
  return {plan};
}

// WINDOW AT THE START
// After reset and after a RESYNC, a trigger with t = s holds the records of
// crossing s and its BX label, and one with t = s - 1 is NO_DATA.
std::vector<Plan> test_start_window(uint64_t seed) {
  Plan plan;
  std::mt19937_64 rng(seed);
  const RunConfig boot;  // reset values, L = 400, W = 2
  const int per_group = 1 + static_cast<int>(seed % 3);

  // Records of crossing 0 stamped by hand, since ts reads 511 in its cycle 0
  auto start_records = [per_group](Matrix& m, int64_t x, int64_t s, int first_group) {
    const int ts = static_cast<int>(s % 512);
    for (int g = first_group; g < kGroups; g += 2)
      for (int i = 0; i < per_group; i++)
        m.push(g, make_record(ts, i, static_cast<int>(x % 512), g), x == s ? 2 + i : i);
  };

  RunConfig c = config(40, 2, 4);
  const int64_t reset_empty = boot.latency - 1;
  const int64_t reset_full = boot.latency;
  plan.command(reset_empty, kFcmdTrigger);
  plan.command(reset_full, kFcmdTrigger);
  int64_t go = plan.configure(reset_full + 20, c);
  const int64_t r = go + 150 + static_cast<int64_t>(rng() % 100);
  const int64_t s = r + 1;
  plan.command(r, kFcmdResync);
  plan.command(s - 1 + c.latency, kFcmdTrigger);
  plan.command(s + c.latency, kFcmdTrigger);
  const int64_t stop = s + c.latency + 80;
  plan.traffic = [=](Matrix& m, int64_t x, int ts) {
    if (x == 0 || x == 1) start_records(m, x, 0, 0);
    if (x == s || x == s + 1) start_records(m, x, s, 1);
    // Records before the RESYNC, which it drops or which are late after it
    if (x >= r - 3 && x <= r + 1) m.push(2, m.random_record(x == s ? (ts + 511) % 512 : ts), 3);
  };
  for (int64_t x = 5; x < 380; x += 40) plan.command(x, kFcmdTrigger);
  finish(plan, stop);

  const int records = per_group * 2 * 4;
  const std::vector<std::tuple<int64_t, int64_t, bool>> cases = {
      {reset_empty, 0, true}, {reset_full, 0, false}, {s - 1 + c.latency, s, true}, {s + c.latency, s, false}};
  for (const auto& item : cases) {
    const int64_t decode = std::get<0>(item);
    const int64_t start = std::get<1>(item);
    const bool no_data = std::get<2>(item);
    expect_event(plan, decode, no_data ? "t = s - 1" : "t = s", [=](const Outcome& out, const SeenEvent& ev) {
      const int bx = no_data ? kSkipBx : out.model->bx(start);
      const int flags = no_data ? kFlagNoData : 0;
      if (static_cast<int>(ev.hits.size()) == records && bx_of(ev) == bx && flags_of(ev) == flags) return std::string();
      return describe_event(ev) + ", expected " + std::to_string(records) + " hits, BX " + std::to_string(bx) +
             ", flags " + flag_names(flags);
    });
  }
  plan.checks.push_back([=](const Outcome& out, std::vector<std::string>& failures) {
    const SeenEvent* ev = event_at(out, s + c.latency);
    if (ev && number_of(*ev) != 1) failures.push_back("second event after the RESYNC numbered " + std::to_string(number_of(*ev)));
  });
  expect_no_loss(plan);
  return {plan};
}

// LATENCY MARGIN
// L = D + W + 2 is refused. At L = D + W + 3 a record of the last window
// crossing taken at age D in cycle 7 is in the event.
std::vector<Plan> test_margin(uint64_t seed) {
  Plan plan;
  RunConfig first = config(40, 2, 6);
  int64_t go = plan.configure(kFirstAccess, first);
  RunConfig short_set = config(24 + 4 + 2, 4, 24);
  int64_t refused = plan.configure(go + 20, short_set);
  plan.read(refused + 2, kRegError, 1);
  plan.read(refused + 2, 0x50, 4);
  plan.write(plan.last_done() + 2, kRegControl, {kControlClearErrors});
  const int64_t old_trigger = plan.last_done() + 10;
  RunConfig edge = config(24 + 4 + 3, 4, 24);
  int64_t go2 = plan.configure(old_trigger + 20, edge);
  plan.read(go2 + 2, kRegError, 1);
  plan.read(go2 + 2, 0x50, 4);
  const int64_t base = plan.last_done() + 40;

  // Still the first set after the refusal: a record D = 6 old is kept
  plan.command(old_trigger, kFcmdTrigger);
  const int64_t old_window = old_trigger - first.latency;
  std::vector<int64_t> windows;
  for (int i = 0; i < 6; i++) windows.push_back(base + 37 * i + static_cast<int64_t>(seed));
  const int64_t stop = windows.back() + 80;
  plan.traffic = [=](Matrix& m, int64_t x, int ts) {
    if (x == old_window + first.drain) m.push(6, make_record(static_cast<int>(old_window % 512), 1, 2, 3), kSlotCycles - 1);
    for (size_t i = 0; i < windows.size(); i++) {
      const int64_t last = windows[i] + edge.window - 1;
      const int group = static_cast<int>((i + seed) % kGroups);
      if (x == last + edge.drain)
        m.push(group, make_record(static_cast<int>(last % 512), static_cast<int>(i), 300, 5), kSlotCycles - 1);
      if (x == windows[i] + edge.drain)
        m.push((group + 4) % kGroups, make_record(static_cast<int>(windows[i] % 512), 0, 301, 6), kSlotCycles - 1);
    }
    (void)ts;
  };
  for (size_t i = 0; i < windows.size(); i++) {
    const int group = static_cast<int>((i + seed) % kGroups);
    plan.command(windows[i] + edge.latency, kFcmdTrigger);
    expect_event(plan, windows[i] + edge.latency, "age D in cycle 7 at L = D + W + 3",
                 [group](const Outcome&, const SeenEvent& ev) {
                   bool last = false;
                   for (uint32_t w : ev.hits) last |= group_of(w) == group && ((w >> 9) & 3) == 3;
                   if (ev.hits.size() == 2 && last && flags_of(ev) == 0) return std::string();
                   return describe_event(ev) + ", expected 2 hits, one of group " + std::to_string(group) +
                          " at offset 3";
                 });
  }
  expect_event(plan, old_trigger, "first set kept after the refusal", [](const Outcome&, const SeenEvent& ev) {
    if (ev.hits.size() == 1 && group_of(ev.hits[0]) == 6 && flags_of(ev) == 0) return std::string();
    return describe_event(ev) + ", expected the one hit of group 6";
  });
  finish(plan, stop);

  plan.checks.push_back([=](const Outcome& out, std::vector<std::string>& failures) {
    const auto& epochs = out.model->epochs();
    if (epochs.size() != 4 || !epochs[2].refused || !(epochs[2].config == first) || !(epochs[3].config == edge))
      failures.push_back("the model did not refuse L = D + W + 2 and apply L = D + W + 3");
    std::vector<std::pair<uint16_t, uint8_t>> reads;
    for (const ReadByte& b : out.seen->reads)
      if (b.addr == kRegError || (b.addr >= 0x50 && b.addr <= 0x53)) reads.push_back({b.addr, b.value});
    const std::vector<std::pair<uint16_t, uint8_t>> expected = {
        {kRegError, kErrorConfigRefused}, {0x50, 40}, {0x51, 0}, {0x52, 2}, {0x53, 6},
        {kRegError, 0}, {0x50, 31}, {0x51, 0}, {0x52, 4}, {0x53, 24}};
    if (reads.size() < expected.size()) {
      failures.push_back("ERROR and active set read " + std::to_string(reads.size()) + " bytes");
      return;
    }
    for (size_t i = 0; i < expected.size(); i++)
      if (reads[i] != expected[i])
        failures.push_back("register " + std::to_string(reads[i].first) + " read " + std::to_string(reads[i].second) +
                           ", expected " + std::to_string(expected[i].second) + " (read " + std::to_string(i) + ")");
  });
  expect_no_loss(plan);
  return {plan};
}

// TWO SKIP RUNS AND TWO FREE ENTRIES
// One long event heads a full queue of empty events, and the triggers
// behind it form two runs split by a COUNTER_RESET. The long event's
// trailer and the next empty event's trailer leave in one strobe, so the
// count falls by two while both runs wait.
std::vector<Plan> test_two_runs(uint64_t seed) {
  Plan plan;
  plan.strap = static_cast<uint8_t>(seed % 8);
  RunConfig c = config(24, 1, 12);
  c.busy_level = 32;
  int64_t go = plan.configure(kFirstAccess, c);
  const int64_t window = go + 100;
  const int64_t head = window + c.latency;
  const int per_crossing = 4;
  const int hits = kGroups * per_crossing * (c.drain + 1) - 4 * static_cast<int>(seed);
  plan.traffic = [=](Matrix& m, int64_t x, int ts) {
    if (x < window || x > window + c.drain) return;
    int left = hits - kGroups * per_crossing * static_cast<int>(x - window);
    for (int g = 0; g < kGroups; g++)
      for (int i = 0; i < per_crossing && left > 0; i++, left--)
        m.push(g, make_record(static_cast<int>(window % 512), i, static_cast<int>(x - window), g), i);
    (void)ts;
  };

  // The long event, then 31 empty events fill the queue
  for (int64_t x = head; x < head + kQueueDepth; x++) plan.command(x, kFcmdTrigger);

  // Once the long event streams without gaps, the link position of its
  // trailer is known. If that trailer would leave alone, a first run is
  // added to take the single free entry.
  auto state = std::make_shared<std::vector<int64_t>>();  // trailer position, first run, reset, second run, last
  auto seen = std::make_shared<int>(0);
  plan.on_strobe = [=](Plan& p, int64_t x, const std::array<uint32_t, kLinks>& words) {
    if (!state->empty() || x < head) return;
    bool full = true;
    for (uint32_t w : words) {
      const bool hit = w != kIdleWord && word_kind(w) == kWordHit;
      *seen += hit ? 1 : 0;
      full &= hit;
    }
    if (!full || *seen < 16 || x < head + kQueueDepth) return;
    const int64_t trailer = x * kLinks + (kLinks - 1) + (hits - *seen) + 1;
    const bool paired = trailer % kLinks <= 1;
    int64_t y = x + 1;
    state->push_back(trailer);
    if (!paired) {
      p.command(y++, kFcmdTrigger);
      p.command(y++, kFcmdCounterReset);
    }
    state->push_back(y);
    p.command(y++, kFcmdTrigger);
    p.command(y++, kFcmdTrigger);
    state->push_back(y);
    p.command(y++, kFcmdCounterReset);
    state->push_back(y);
    // The second run grows until the trailer has left
    const int64_t end = trailer / kLinks + 6;
    while (y <= end) p.command(y++, kFcmdTrigger);
    state->push_back(y - 1);
  };
  finish(plan, head + 400);

  plan.checks.push_back([=](const Outcome& out, std::vector<std::string>& failures) {
    if (state->size() != 5) {
      failures.push_back("the long event was not seen streaming on the links");
      return;
    }
    const QueueResult& q = *out.queue;
    const auto& triggers = out.model->triggers();
    // The crossing in which the oldest waiting run entered with room for two
    int64_t crossing = -1;
    int joined = -1;
    for (size_t j = 0; j < triggers.size() && j < q.decided.size(); j++) {
      const int64_t capture = triggers[j].decode + 1;
      if (q.decided[j] != TriggerClass::kSkipped || capture >= static_cast<int64_t>(q.count.size())) continue;
      if (q.count[capture].second > kQueueDepth - 2 || q.entering[capture] != 1) continue;
      for (size_t k = 0; k < j; k++)
        if (q.enter[k] == capture && triggers[k].decode < (*state)[2]) {
          crossing = capture;
          joined = static_cast<int>(j);
        }
    }
    if (crossing < 0) {
      failures.push_back("no crossing with two runs waiting and room for two entries");
      return;
    }
    const SeenEvent* ev = event_at(out, triggers[joined].decode);
    const int expected = static_cast<int>(triggers[joined].decode - (*state)[3]);
    if (!ev || !(flags_of(*ev) & kFlagSkipped) || number_of(*ev) != expected)
      failures.push_back("trigger of crossing " + std::to_string(triggers[joined].decode) +
                         " not sent as skipped event " + std::to_string(expected));
    // Contiguous numbers from 0 after each COUNTER_RESET, in order on the links
    int next = 0;
    int64_t reset = -1;
    for (const SeenEvent& e : out.events) {
      if (e.trigger < 0) continue;
      const int64_t decode = triggers[e.trigger].decode;
      for (int64_t x = reset + 1; x < decode; x++)
        if (out.model->command(x, kFcmdCounterReset) || out.model->command(x, kFcmdResync)) {
          next = 0;
          reset = x;
        }
      if (number_of(e) != next)
        failures.push_back("event " + std::to_string(number_of(e)) + " after event " + std::to_string(next - 1));
      next = number_of(e) + 1;
    }
  });
  expect_counter(plan, kCntSkipLost, 0, "two runs fit the skip FIFO");
  expect_no_loss(plan);
  return {plan};
}


// SKIP ENTRY AT THE HEAD
// 32 events of 64 hits fill the queue, and a stretch of triggers behind them
// is kept as skip entries only. Two triggers after the stretch are captured
// behind the last skip entry, with hits of group 0 whose memory is full by
// then. While the skip entries are expanded at the head, a free pointer that
// ran past the captured events would let new records of group 0 overwrite
// theirs before they are read.
std::vector<Plan> test_skip_head(uint64_t seed) {
  Plan plan;
  plan.strap = static_cast<uint8_t>(seed % 8);
  RunConfig c = config(100, 4, 8);
  c.busy_level = 32;
  int64_t go = plan.configure(kFirstAccess, c);
  const int64_t burst = go + 250;
  const int64_t dense_from = burst - c.latency;
  const int64_t dense_to = burst + kQueueDepth - c.latency + c.window;
  const std::vector<int64_t> behind = {burst + 260, burst + 300 + static_cast<int64_t>(seed)};
  const int64_t refill = behind[0] - c.latency;
  const int64_t stop = burst + 760;
  plan.traffic = [=](Matrix& m, int64_t x, int ts) {
    if (x >= dense_from && x < dense_to)
      for (int g = 0; g < 4; g++) m.cluster(g, ts, 4, 7);
    else if (x >= refill && x < stop)
      m.cluster(0, ts, 4, 7);
  };
  for (int64_t x = burst; x < burst + 200; x++) plan.command(x, kFcmdTrigger);
  for (int64_t x : behind) plan.command(x, kFcmdTrigger);
  finish(plan, stop + 40);

  plan.checks.push_back([=](const Outcome& out, std::vector<std::string>& failures) {
    const QueueResult& q = *out.queue;
    const auto& triggers = out.model->triggers();
    std::map<int, const SeenEvent*> seen;
    for (const SeenEvent& ev : out.events)
      if (ev.trigger >= 0) seen[ev.trigger] = &ev;
    int reached = 0;
    for (int64_t decode : behind) {
      int k = -1;
      for (size_t i = 0; i < triggers.size(); i++)
        if (triggers[i].decode == decode) k = static_cast<int>(i);
      bool sure = false;
      for (const ExpectedHit& hit : k < 0 ? std::vector<ExpectedHit>{} : triggers[k].hits)
        sure |= hit.state == HitState::kAccepted;
      if (k < 0 || static_cast<size_t>(k) >= q.decided.size() || q.decided[k] != TriggerClass::kCaptured || !sure ||
          !seen.count(k)) {
        failures.push_back("the trigger of crossing " + std::to_string(decode) +
                           " was not captured with records surely accepted");
        continue;
      }
      // A skip entry that entered before it and was sent after it entered
      for (size_t j = 0; j < triggers.size() && j < q.decided.size(); j++) {
        if (q.decided[j] != TriggerClass::kSkipped || q.enter[j] < 0 || q.enter[j] >= q.enter[k] || !seen.count(j))
          continue;
        if (seen[j]->header_crossing > q.enter[k]) {
          reached++;
          break;
        }
      }
    }
    if (reached != static_cast<int>(behind.size()))
      failures.push_back("a skip entry at the head with a captured event behind it was reached for " +
                         std::to_string(reached) + " of " + std::to_string(behind.size()) + " triggers");
    if (counter_read(out, kCntFull) < 1) failures.push_back("the memory of group 0 was never full");
  });
  expect_counter(plan, kCntSkipLost, 0, "no fifth run");
  expect_no_loss(plan);
  return {plan};
}
}  // namespace

const std::map<std::string, std::function<std::vector<Plan>(uint64_t)>>& protocol_tests() {
  static const std::map<std::string, std::function<std::vector<Plan>(uint64_t)>> table = {
      {"free_order", test_free_order}, {"count_cycle7", test_count_cycle7}, {"start_window", test_start_window},
      {"margin", test_margin},         {"two_runs", test_two_runs},     {"skip_head", test_skip_head},
  };
  return table;
}

}  // namespace slpx
