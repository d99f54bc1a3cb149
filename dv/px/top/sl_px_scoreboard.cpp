#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <functional>

#include "sl_px_harness.h"

namespace slpx {

namespace {

constexpr int64_t kNever = INT64_MAX / 4;

std::string text_of(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
std::string text_of(const char* fmt, ...) {
  char text[768];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  return text;
}

std::string describe(uint32_t word) {
  switch (word_kind(word)) {
    case kWordHeader:
      return text_of("HEADER event %u BX %u", (word >> 12) & 0xFFFF, word & 0xFFF);
    case kWordHit:
      return text_of("HIT group %u column %u row %u ToT %u offset %u", (word >> 27) & 7, (word >> 24) & 7,
                     (word >> 15) & 0x1FF, (word >> 11) & 0xF, (word >> 9) & 3);
    case kWordTrailer:
      return text_of("TRAILER hits %u flags %s CRC 0x%02X", (word >> 20) & 0x3FF,
                     flag_names(static_cast<int>((word >> 14) & 0x3F)).c_str(), word & 0xFF);
    default:
      return text_of("word 0x%08X", word);
  }
}

class Scorer {
 public:
  Scorer(const Plan& plan, const Observed& seen, std::vector<std::string>& failures, Outcome& outcome)
      : plan_(plan), seen_(seen), failures_(failures), out_(outcome), model_(seen.inputs) {}

  void run(std::string* summary);

 private:
  void fail(const std::string& text) {
    if (failures_.size() < 5000) failures_.push_back(text);
  }
  void parse();
  void match();
  void queue();
  void compare();
  void timing();
  void registers();

  const Plan& plan_;
  const Observed& seen_;
  std::vector<std::string>& failures_;
  Outcome& out_;
  Model model_;
  QueueResult queue_;
  std::vector<SeenEvent> events_;
  std::vector<int> event_of_;       // per trigger, index into events_ or -1
  std::vector<int> cut_;            // per trigger, ended by a RESYNC trailer
  std::vector<int> excused_;        // per event, IDLE words allowed for records dropped as double errors
};

// PARSE
void Scorer::parse() {
  const auto& words = seen_.words;
  // Word trace for debugging: PX_DUMP=first:last crossings
  if (const char* range = std::getenv("PX_DUMP")) {
    long first = 0;
    long last = 0;
    if (sscanf(range, "%ld:%ld", &first, &last) == 2)
      for (long x = std::max(first, 0L); x <= last && x < static_cast<long>(words.size()); x++)
        for (int j = 0; j < kLinks; j++)
          if (words[x][j] != kIdleWord) printf("  %ld.%d %s\n", x, j, describe(words[x][j]).c_str());
  }
  SeenEvent open;
  bool in_event = false;
  for (size_t x = 0; x < words.size(); x++) {
    bool idle_before = false;
    for (int j = 0; j < kLinks; j++) {
      uint32_t w = words[x][j];
      if (w == kIdleWord) {
        idle_before = true;
        continue;
      }
      if (idle_before) fail(text_of("crossing %zu link %d: %s after an IDLE word on a lower link", x, j, describe(w).c_str()));
      switch (word_kind(w)) {
        case kWordHeader:
          if (in_event) {
            fail(text_of("crossing %zu link %d: header inside event %u", x, j, (open.header >> 12) & 0xFFFF));
            events_.push_back(open);
          }
          if (w & 0x30000000u) fail(text_of("crossing %zu link %d: header bits 29:28 set", x, j));
          open = SeenEvent{};
          open.header = w;
          open.header_crossing = static_cast<int64_t>(x);
          open.header_link = j;
          in_event = true;
          break;
        case kWordHit:
          if (!in_event) {
            fail(text_of("crossing %zu link %d: hit word outside an event", x, j));
            break;
          }
          if (w & 0x1FFu) fail(text_of("crossing %zu link %d: hit bits 8:0 set", x, j));
          open.hits.push_back(w);
          break;
        case kWordTrailer:
          if (!in_event) {
            fail(text_of("crossing %zu link %d: trailer outside an event", x, j));
            break;
          }
          if (w & 0x3F00u) fail(text_of("crossing %zu link %d: trailer bits 13:8 set", x, j));
          open.trailer = w;
          open.trailer_crossing = static_cast<int64_t>(x);
          open.trailer_link = j;
          open.complete = true;
          events_.push_back(open);
          in_event = false;
          break;
        default:
          fail(text_of("crossing %zu link %d: unknown word 0x%08X", x, j, w));
      }
    }
  }
  if (in_event) {
    if (!seen_.cut_by_reset)
      fail(text_of("event %u has no trailer at the end of the test", (open.header >> 12) & 0xFFFF));
    events_.push_back(open);
  }
}

// MATCH
// Events are taken in trigger order. A number gap is a run of lost
// triggers, and a RESYNC trailer ends the triggers of its epoch.
void Scorer::match() {
  auto& triggers = model_.triggers();
  const auto& epochs = model_.epochs();
  event_of_.assign(triggers.size(), -1);
  cut_.assign(triggers.size(), 0);
  for (Trigger& t : triggers) {
    t.cls = TriggerClass::kUnknown;
    t.seen = t.complete = t.cut = false;
    t.trailer = -1;
  }

  size_t e = 0;
  int i = epochs[0].first_trigger;
  for (size_t s = 0; s < events_.size(); s++) {
    SeenEvent& ev = events_[s];
    const int number = static_cast<int>((ev.header >> 12) & 0xFFFF);
    const int flags = ev.complete ? static_cast<int>((ev.trailer >> 14) & 0x3F) : 0;
    const bool resync = flags & kFlagResync;
    int found = -1;
    while (true) {
      const Epoch& ep = epochs[e];
      bool old_allowed = true;
      if (ep.resync >= 0) {
        const int64_t r = ep.resync;
        if (ev.header_crossing > r + kPopBefore + 2) old_allowed = false;
        if (ev.complete && !resync && ev.trailer_crossing > r + 1 + kPopBefore) old_allowed = false;
      }
      if (old_allowed) {
        for (int j = i; j < ep.end_trigger && j - i < 70000; j++) {
          if (triggers[j].number == number) {
            found = j;
            break;
          }
        }
      }
      if (found >= 0 || e + 1 >= epochs.size()) break;
      e++;
      i = epochs[e].first_trigger;
    }
    if (found < 0) {
      fail(text_of("crossing %" PRId64 ": event %d matches no trigger (%s)", ev.header_crossing, number,
                   describe(ev.header).c_str()));
      continue;
    }
    for (int k = i; k < found; k++) triggers[k].cls = TriggerClass::kLost;
    ev.trigger = found;
    event_of_[found] = static_cast<int>(s);
    Trigger& t = triggers[found];
    t.cls = (flags & kFlagSkipped) ? TriggerClass::kSkipped : TriggerClass::kCaptured;
    t.seen = true;
    t.complete = ev.complete;
    t.cut = resync;
    t.trailer = ev.complete ? ev.trailer_crossing : -1;
    if (ev.complete && !resync) {
      t.pop_lo = ev.trailer_crossing - kPopBefore;
      t.pop_hi = ev.trailer_crossing + kPopAfter;
    }
    i = found + 1;
    if (resync) {
      cut_[found] = 1;
      out_.cut++;
      if (epochs[e].resync < 0) {
        fail(text_of("crossing %" PRId64 ": event %d ends with RESYNC, but no RESYNC was sent", ev.trailer_crossing,
                     number));
      } else if (ev.trailer_crossing > epochs[e].resync + 1 + kPopBefore) {
        fail(text_of("crossing %" PRId64 ": RESYNC trailer of event %d long after the RESYNC of crossing %" PRId64,
                     ev.trailer_crossing, number, epochs[e].resync));
      }
      if (e + 1 < epochs.size()) {
        e++;
        i = epochs[e].first_trigger;
      }
    }
  }

  // Triggers never seen at the end of a run that ends quietly are lost
  for (size_t k = 0; k < triggers.size(); k++) {
    if (event_of_[k] >= 0 || triggers[k].cls == TriggerClass::kLost) continue;
    bool last = static_cast<size_t>(triggers[k].epoch) + 1 == epochs.size();
    if (last && !seen_.cut_by_reset && plan_.quiet_end) triggers[k].cls = TriggerClass::kLost;
  }
}

// COMPARE
void Scorer::compare() {
  const auto& triggers = model_.triggers();
  excused_.assign(events_.size(), 0);
  std::vector<uint32_t> expected;
  for (size_t s = 0; s < events_.size(); s++) {
    SeenEvent& ev = events_[s];
    if (ev.trigger < 0) continue;
    const Trigger& t = triggers[ev.trigger];
    const int64_t capture = t.decode + 1;
    const bool cut = cut_[ev.trigger];
    int flags = 0;
    int optional = 0;  // flags a RESYNC cut may leave either way
    int singles = 0;
    int doubles = 0;
    std::vector<size_t> beyond;  // slots of records with three or more flipped bits
    int beyond_dropped = 0;
    expected.clear();
    if (t.cls == TriggerClass::kSkipped) {
      expected.push_back(header_word(t.number, kSkipBx));
      flags = kFlagSkipped;
      out_.skipped++;
    } else if (t.row_double > 0 || t.count_error) {
      // A table row or a count lost to a double error: no record is read
      expected.push_back(header_word(t.number, t.label_lost ? kSkipBx : t.bx));
      flags = kFlagMemError;
      if (t.no_data) flags |= kFlagNoData;
      if (t.lost) flags |= kFlagHitsLost;
    } else {
      expected.push_back(header_word(t.number, t.bx));
      size_t next_seen = 0;
      bool missing = false;
      bool truncated = false;
      int read = 0;
      for (const ExpectedHit& hit : t.hits) {
        uint32_t word = hit_word(hit.group, hit.record, hit.offset);
        if (hit.state == HitState::kUnknown) {
          // Open acceptance: present only as the next word seen
          if (read < t.size_limit && next_seen < ev.hits.size() && ev.hits[next_seen] == word) {
            expected.push_back(word);
            next_seen++;
            read++;
          } else if (read < t.size_limit) {
            missing = true;
          }
          continue;
        }
        if (read >= t.size_limit) {
          truncated = true;
          break;
        }
        read++;
        if (hit.flipped >= 3) {
          beyond.push_back(expected.size());
          continue;
        }
        if (hit.flipped >= 2) {
          doubles++;
          continue;
        }
        if (hit.flipped == 1) singles++;
        expected.push_back(word);
        next_seen++;
      }
      if (t.no_data) flags |= kFlagNoData;
      if (t.lost || missing) flags |= kFlagHitsLost;
      if (truncated) flags |= kFlagTruncated;
      if (doubles) flags |= kFlagMemError;

      // Three flipped bits are beyond SEC-DED: the record may be dropped as
      // a double error or sent miscorrected, so its slot takes whatever hit
      // word the count of words shows was sent there, and MEM_ERROR is open.
      if (!beyond.empty()) {
        const bool sent = ev.hits.size() + 1 == expected.size() + beyond.size();
        for (size_t k = 0; k < beyond.size() && sent; k++) {
          const size_t slot = beyond[k] + k;
          expected.insert(expected.begin() + static_cast<long>(slot), ev.hits[slot - 1]);
        }
        if (!sent) beyond_dropped = static_cast<int>(beyond.size());
        optional |= kFlagMemError;
      }
    }
    if (cut) {
      flags |= kFlagResync;
      size_t sent = ev.hits.size() + 1;
      if (sent < expected.size()) {
        // Cut before the words ran out: the limit and a double error may not have been reached
        optional |= flags & (kFlagTruncated | kFlagMemError);
      } else if (t.cls != TriggerClass::kSkipped && static_cast<int>(ev.hits.size()) == t.size_limit) {
        optional |= kFlagTruncated;
      }
      if (doubles) optional |= kFlagMemError;
      if (sent <= expected.size()) expected.resize(sent);
    }
    if (!ev.complete) expected.resize(std::min(expected.size(), ev.hits.size() + 1));

    // Corrections and double errors of the reads
    const int64_t read_end = ev.complete ? ev.trailer_crossing + 1 : kNever;
    const int64_t min_amount = cut ? 0 : 1;
    if (singles) model_.counter(kCntMemSingle).add(capture, read_end, min_amount * singles, singles);
    if (doubles) model_.counter(kCntMemDouble).add(capture, read_end, min_amount * doubles, doubles);
    const int unknown = static_cast<int>(beyond.size());
    if (unknown) {
      model_.counter(kCntMemSingle).add(capture, read_end, 0, unknown);
      model_.counter(kCntMemDouble).add(capture, read_end, 0, unknown);
    }
    excused_[s] = doubles + beyond_dropped;

    // Header and hits
    std::vector<uint32_t> got;
    got.push_back(ev.header);
    got.insert(got.end(), ev.hits.begin(), ev.hits.end());
    int reported = 0;
    auto report = [&](const std::string& text) {
      if (reported++ < 4) fail(text_of("event %d (trigger in crossing %" PRId64 ", header in crossing %" PRId64 "): %s",
                                       t.number, t.decode, ev.header_crossing, text.c_str()));
    };
    if (got.size() != expected.size())
      report(text_of("%zu hit words, expected %zu", got.size() - 1, expected.size() - 1));
    for (size_t k = 0; k < std::min(got.size(), expected.size()); k++) {
      if (got[k] != expected[k])
        report(text_of("word %zu is %s, expected %s", k, describe(got[k]).c_str(), describe(expected[k]).c_str()));
    }
    out_.events_compared++;
    out_.hits_compared += static_cast<int64_t>(ev.hits.size());
    if (!ev.complete) continue;

    // Trailer over the words expected
    uint8_t crc = 0;
    for (uint32_t w : expected) crc = crc_word(crc, w);
    uint32_t trailer = trailer_word(static_cast<int>(expected.size()) - 1, flags, crc);
    const uint32_t loose = uint32_t(optional) << 14;
    if ((ev.trailer | loose) != (trailer | loose))
      report(text_of("%s, expected %s", describe(ev.trailer).c_str(), describe(trailer).c_str()));
    if (ev.header_crossing < t.decode + 2)
      report(text_of("header left in crossing %" PRId64 ", before its capture", ev.header_crossing));
  }

  // Table rows read with errors: every capture reads rows t - 1 to t + W - 1,
  // and the row read for the free pointer may count once more
  for (size_t k = 0; k < triggers.size(); k++) {
    const Trigger& t = triggers[k];
    if (!t.row_double && !t.row_single) continue;
    const int64_t capture = t.decode + 1;
    const bool sure = t.cls == TriggerClass::kCaptured || (k < queue_.decided.size() && queue_.decided[k] == TriggerClass::kCaptured);
    if (t.row_double) model_.counter(kCntBufDouble).add(capture, capture + 2, sure ? t.row_double : 0, t.row_double);
    if (t.row_single) model_.counter(kCntBufSingle).add(capture, capture + 2, sure ? t.row_single : 0, t.row_single);
  }
  // Queue entries are corrected when read for the readout, by the strobe of
  // their trailer at the latest. How often a waiting entry is read is not
  // specified, so one or two corrections are allowed.
  for (const Injection& f : seen_.inputs.injections) {
    if (f.target != FaultTarget::kQueueEntry) continue;
    int64_t read_end = kNever;
    for (size_t k = 0; k < triggers.size(); k++)
      if (triggers[k].decode == f.trigger && triggers[k].complete) read_end = triggers[k].trailer + 1;
    const int index = f.bits >= 2 ? kCntBufDouble : kCntBufSingle;
    model_.counter(index).add(f.crossing, read_end, read_end == kNever ? 0 : 1, 2);
  }
  for (const Injection& f : seen_.inputs.injections) {
    if (f.target != FaultTarget::kTableRow) continue;
    const int64_t free_read = f.row + model_.config_at(f.row).latency + 2;
    model_.counter(f.bits >= 2 ? kCntBufDouble : kCntBufSingle).add(free_read - 1, free_read + 2, 0, 1);
  }
}

// TIMING TARGETS
void Scorer::timing() {
  const auto& triggers = model_.triggers();
  const auto& words = seen_.words;
  const int64_t n = std::min(static_cast<int64_t>(words.size()), seen_.observed);

  // No IDLE word while an event that entered the queue three or more
  // crossings before has words left, except one per record dropped as a
  // double error. Positions count links, 4 per crossing.
  struct Span {
    int64_t from;  // first position where an IDLE word is not allowed
    int64_t to;    // position of its last word, or the RESYNC for entries never sent
    int excuse;
    std::string what;
  };
  std::vector<Span> spans;
  for (size_t s = 0; s < events_.size(); s++) {
    const SeenEvent& ev = events_[s];
    if (ev.trigger < 0) continue;
    const Trigger& t = triggers[ev.trigger];
    int64_t enter = static_cast<size_t>(ev.trigger) < queue_.enter.size() && queue_.enter[ev.trigger] >= 0
                        ? queue_.enter[ev.trigger]
                        : t.decode + 1;
    int64_t last = ev.complete ? ev.trailer_crossing * kLinks + ev.trailer_link : n * kLinks;
    spans.push_back({(enter + 3) * kLinks, last, excused_[s],
                     text_of("event %d (entered the queue in crossing %" PRId64 ")", t.number, enter)});
  }
  for (auto [enter, resync] : queue_.dropped)
    spans.push_back({(enter + 3) * kLinks, (resync + 1) * kLinks, 0,
                     text_of("an entry that entered the queue in crossing %" PRId64 " and was dropped by the RESYNC of "
                             "crossing %" PRId64,
                             enter, resync)});
  std::sort(spans.begin(), spans.end(), [](const Span& a, const Span& b) { return a.from < b.from; });
  size_t next = 0;
  std::vector<size_t> active;
  int reported = 0;
  for (int64_t p = spans.empty() ? 0 : spans.front().from; p < n * kLinks && (next < spans.size() || !active.empty()); p++) {
    while (next < spans.size() && spans[next].from <= p) active.push_back(next++);
    active.erase(std::remove_if(active.begin(), active.end(), [&](size_t i) { return spans[i].to <= p; }), active.end());
    if (active.empty() || words[p / kLinks][p % kLinks] != kIdleWord) continue;
    bool excused = false;
    for (size_t i : active)
      if (spans[i].excuse > 0) {
        spans[i].excuse--;
        excused = true;
        out_.idle_words_allowed++;
        break;
      }
    if (!excused && reported++ < 4)
      fail(text_of("crossing %" PRId64 " link %d: IDLE word while %s still had words to send", p / kLinks,
                   static_cast<int>(p % kLinks), spans[active.front()].what.c_str()));
  }

  // Header by k + 3 for a trigger that met an empty queue and output FIFO
  for (size_t k = 0; k < triggers.size() && queue_.ok; k++) {
    const Trigger& t = triggers[k];
    if (event_of_[k] < 0 || queue_.decided[k] != TriggerClass::kCaptured) continue;
    if (t.decode < 0 || t.decode >= n || queue_.count[t.decode].second != 0 || queue_.entering[t.decode] != 0) continue;
    int64_t latency = events_[event_of_[k]].header_crossing - t.decode;
    out_.isolated_triggers++;
    out_.max_header_latency = std::max(out_.max_header_latency, latency);
    if (latency > 3)
      fail(text_of("event %d: header left in crossing k + %" PRId64 " with an empty queue, later than k + 3", t.number,
                   latency));
  }
}

// QUEUE, SKIPS AND BUSY
void Scorer::queue() {
  auto& triggers = model_.triggers();
  queue_ = run_queue(model_, seen_.busy);
  out_.busy_cycles = queue_.busy_cycles;
  for (const std::string& text : queue_.messages) fail("queue: " + text);

  // Queue trace for debugging: PX_QUEUE=first:last crossings of capture
  if (const char* range = std::getenv("PX_QUEUE")) {
    long first = 0;
    long last = 0;
    static const char* names[] = {"unknown", "captured", "skipped", "lost"};
    if (sscanf(range, "%ld:%ld", &first, &last) == 2)
      for (size_t k = 0; k < triggers.size() && k < queue_.decided.size(); k++) {
        const Trigger& t = triggers[k];
        if (t.decode + 1 < first || t.decode + 1 > last) continue;
        printf("  event %d epoch %d capture %" PRId64 " count %d %s, entered %" PRId64 ", %s%s trailer %" PRId64 "\n",
               t.number, t.epoch, t.decode + 1, queue_.count[t.decode + 1].second,
               names[static_cast<int>(queue_.decided[k])], queue_.enter[k], t.seen ? "seen" : "not seen",
               t.cut ? " cut" : "", t.trailer);
      }
    for (auto [r, v] : queue_.discarded)
      printf("  RESYNC of crossing %" PRId64 ": %d to %d entries discarded\n", r, v.first, v.second);
  }

  for (size_t k = 0; k < triggers.size(); k++) {
    const int64_t capture = triggers[k].decode + 1;
    switch (queue_.decided[k]) {
      case TriggerClass::kSkipped:
        model_.counter(kCntSkipped).add(capture, capture + 2, 1, 1);
        break;
      case TriggerClass::kLost:
        model_.counter(kCntSkipLost).add(capture, capture + 2, 1, 1);
        model_.add_error(kErrorSkipOverflow, capture, capture + 2);
        if (triggers[k].cls == TriggerClass::kLost) out_.lost++;
        break;
      default:
        break;
    }
  }
  for (const SeenEvent& ev : events_)
    if (ev.complete) model_.counter(kCntEvents).add(ev.trailer_crossing - kPopBefore, ev.trailer_crossing + 1, 1, 1);
  for (const Epoch& ep : model_.epochs()) {
    if (ep.resync < 0) continue;
    auto it = queue_.discarded.find(ep.resync);
    if (it == queue_.discarded.end()) {
      model_.counter(kCntDiscardedEntries).add(ep.resync, ep.resync + 3, 0, kQueueDepth + kSkipRuns);
    } else {
      model_.counter(kCntDiscardedEntries).add(ep.resync, ep.resync + 3, it->second.first, it->second.second);
    }
  }

  // QUEUE_LEVEL and STATUS.BUSY follow the count of the crossing read or the one before
  const auto count = queue_.count;
  model_.queue_levels = [count](int64_t lo, int64_t hi) {
    std::set<int> values;
    for (int64_t x = std::max<int64_t>(lo - 1, 0); x <= hi && x < static_cast<int64_t>(count.size()); x++)
      for (int v = count[x].first; v <= count[x].second; v++) values.insert(v);
    return values;
  };
  const Model* model = &model_;
  model_.busy_levels = [count, model](int64_t lo, int64_t hi) {
    std::set<int> values;
    for (int64_t x = std::max<int64_t>(lo - 1, 0); x <= hi && x < static_cast<int64_t>(count.size()); x++) {
      int level = model->config_at(x).busy_level;
      values.insert(count[x].first >= level ? 1 : 0);
      values.insert(count[x].second >= level ? 1 : 0);
    }
    if (lo <= 0) values.insert(0);
    return values;
  };
}

// REGISTER READS
void Scorer::registers() {
  std::array<uint8_t, 0x20> shadow{};
  for (auto [addr, value] : shadow_bytes(RunConfig{})) shadow[addr] = value;
  const auto& ops = plan_.i2c.ops();
  std::map<int, std::vector<const ReadByte*>> by_op;
  for (const ReadByte& r : seen_.reads) by_op[r.op].push_back(&r);

  for (size_t o = 0; o < ops.size(); o++) {
    const I2cOp& op = ops[o];
    if (op.kind == I2cKind::kWrite) {
      for (size_t i = 0; i < op.data.size(); i++) {
        uint16_t addr = static_cast<uint16_t>(op.addr + i);
        if (addr < shadow.size() && shadow_mask(addr)) shadow[addr] = op.data[i] & shadow_mask(addr);
      }
      continue;
    }
    auto it = by_op.find(static_cast<int>(o));
    if (it == by_op.end()) continue;
    const auto& bytes = it->second;
    for (size_t k = 0; k < bytes.size();) {
      const ReadByte& b = *bytes[k];
      uint16_t base = 0;
      int width = 0;
      if (model_.live_register(b.addr, &base, &width)) {
        if (b.addr != base || k + width > bytes.size()) {
          k++;
          continue;
        }
        uint64_t value = 0;
        for (int i = 0; i < width; i++) value |= uint64_t(bytes[k + i]->value) << (8 * i);
        std::set<uint64_t> allowed = model_.live_values(base, b.lo, b.hi);
        if (!allowed.count(value)) {
          std::string range = allowed.empty() ? "nothing"
                                              : (allowed.size() == 1 ? std::to_string(*allowed.begin())
                                                                     : std::to_string(*allowed.begin()) + " to " +
                                                                           std::to_string(*allowed.rbegin()));
          fail(text_of("register 0x%04X read %" PRIu64 " in crossings %" PRId64 " to %" PRId64 ", expected %s", base,
                       value, b.lo, b.hi, range.c_str()));
        }
        if (base >= kRegCounter) out_.counters[(base - kRegCounter) / 2] = static_cast<int64_t>(value);
        if (std::getenv("PX_REGISTERS") && !allowed.empty())
          printf("  read 0x%04X = %" PRIu64 ", allowed %" PRIu64 " to %" PRIu64 "\n", base, value, *allowed.begin(),
                 *allowed.rbegin());
        k += width;
        continue;
      }
      std::set<uint8_t> allowed;
      if (b.addr < shadow.size() && shadow_mask(b.addr)) {
        allowed = {shadow[b.addr]};
      } else {
        allowed = model_.byte_values(b.addr, b.lo, b.hi);
      }
      if (!allowed.count(b.value)) {
        std::string values;
        for (uint8_t v : allowed) values += text_of(" 0x%02X", v);
        fail(text_of("register 0x%04X read 0x%02X in crossings %" PRId64 " to %" PRId64 ", expected%s", b.addr, b.value,
                     b.lo, b.hi, values.empty() ? " nothing" : values.c_str()));
      }
      k++;
    }
  }
}

void Scorer::run(std::string* summary) {
  model_.run_commands();
  parse();
  match();

  // Acceptances the specification leaves open are taken from the events seen
  std::map<std::pair<int, uint32_t>, int> used;
  const auto& triggers = model_.triggers();
  Oracle oracle = [&](int group, int64_t ts, uint32_t record) -> int {
    int answer = -1;
    int epoch = model_.epoch_of(ts);
    const Epoch& ep = model_.epochs()[epoch];
    for (int j = ep.first_trigger; j < ep.end_trigger; j++) {
      const Trigger& t = triggers[j];
      if (ts < t.window || ts >= t.window + t.width || t.cls != TriggerClass::kCaptured || cut_[j]) continue;
      if (event_of_[j] < 0 || !(t.size_limit > 0)) continue;
      const SeenEvent& ev = events_[event_of_[j]];
      if (!ev.complete || static_cast<int>(ev.hits.size()) >= t.size_limit) continue;
      uint32_t word = hit_word(group, record, static_cast<int>(ts - t.window));
      int copies = static_cast<int>(std::count(ev.hits.begin(), ev.hits.end(), word));
      int& taken = used[{j, word}];
      int here = taken < copies ? 1 : 0;
      if (here) taken++;
      if (answer < 0) answer = here;
    }
    return answer;
  };
  model_.run_lanes(oracle);
  for (const std::string& p : model_.problems()) fail("stimulus: " + p);

  queue();
  compare();
  timing();
  registers();

  out_.plan = &plan_;
  out_.seen = &seen_;
  out_.model = &model_;
  out_.queue = &queue_;
  out_.events = events_;
  for (const auto& check : plan_.checks) check(out_, failures_);

  int64_t records = static_cast<int64_t>(seen_.inputs.records.size());
  int64_t kept = 0;
  for (int g = 0; g < kGroups; g++) kept += model_.accepted(g);
  *summary = text_of("%" PRId64 " crossings, %zu triggers, %" PRId64 " events and %" PRId64
                     " hits compared, %d skipped, %d lost, %d cut by RESYNC, %" PRId64 " of %" PRId64
                     " records kept (%" PRId64 " open), header latency k + %" PRId64 " at most over %" PRId64
                     " idle-queue triggers, %" PRId64 " busy cycles compared, %" PRId64
                     " IDLE words excused by double errors, %" PRId64 " stalls of drains above 4 records a crossing",
                     seen_.inputs.crossings, triggers.size(), out_.events_compared, out_.hits_compared, out_.skipped,
                     out_.lost, out_.cut, kept, records, model_.unknown_acceptances(), out_.max_header_latency,
                     out_.isolated_triggers, out_.busy_cycles, out_.idle_words_allowed, seen_.stalls_allowed);
}

}  // namespace

bool score(const Plan& plan, const Observed& seen, std::vector<std::string>& failures, Outcome* outcome,
           std::string* summary) {
  size_t before = failures.size();
  Scorer scorer(plan, seen, failures, *outcome);
  scorer.run(summary);
  return failures.size() == before;
}

// MUTATIONS
std::vector<std::pair<std::string, Observed>> mutations(const Observed& seen) {
  std::vector<std::pair<std::string, Observed>> list;
  struct Place {
    size_t x;
    int j;
  };
  std::vector<Place> headers, hits, trailers;
  for (size_t x = 0; x < seen.words.size(); x++)
    for (int j = 0; j < kLinks; j++) {
      int kind = word_kind(seen.words[x][j]);
      if (seen.words[x][j] == kIdleWord) continue;
      if (kind == kWordHeader) headers.push_back({x, j});
      if (kind == kWordHit) hits.push_back({x, j});
      if (kind == kWordTrailer) trailers.push_back({x, j});
    }
  auto word_at = [](Observed& o, const Place& p) -> uint32_t& { return o.words[p.x][p.j]; };
  auto add = [&](const std::string& name, std::function<bool(Observed&)> change) {
    Observed copy = seen;
    if (change(copy)) list.push_back({name, std::move(copy)});
  };
  const size_t mid = hits.size() / 2;
  add("row bit of a hit word", [&](Observed& o) { return !hits.empty() && (word_at(o, hits[mid]) ^= 1u << 15, true); });
  add("group of a hit word", [&](Observed& o) { return !hits.empty() && (word_at(o, hits[mid]) ^= 1u << 28, true); });
  add("offset of a hit word", [&](Observed& o) { return !hits.empty() && (word_at(o, hits[mid]) ^= 1u << 9, true); });
  add("two hit words swapped", [&](Observed& o) {
    for (size_t i = mid; i + 1 < hits.size(); i++) {
      uint32_t& a = word_at(o, hits[i]);
      uint32_t& b = word_at(o, hits[i + 1]);
      if (a != b && word_kind(o.words[hits[i].x][hits[i].j]) == kWordHit) {
        std::swap(a, b);
        return true;
      }
    }
    return false;
  });
  add("CRC bit of a trailer", [&](Observed& o) { return !trailers.empty() && (word_at(o, trailers.back()) ^= 1u, true); });
  add("hit count of a trailer", [&](Observed& o) { return !trailers.empty() && (word_at(o, trailers.back()) ^= 1u << 20, true); });
  add("HITS_LOST set in a trailer", [&](Observed& o) {
    return !trailers.empty() && (word_at(o, trailers[trailers.size() / 2]) ^= uint32_t(kFlagHitsLost) << 14, true);
  });
  add("BX of a header", [&](Observed& o) { return headers.size() > 2 && (word_at(o, headers[2]) ^= 1u << 3, true); });
  add("event number of a header", [&](Observed& o) { return headers.size() > 2 && (word_at(o, headers[2]) ^= 1u << 13, true); });
  add("an event removed", [&](Observed& o) {
    if (headers.size() < 3) return false;
    size_t s = headers.size() / 2;
    for (size_t x = headers[s].x; x < o.words.size(); x++)
      for (int j = (x == headers[s].x ? headers[s].j : 0); j < kLinks; j++) {
        uint32_t w = o.words[x][j];
        o.words[x][j] = kIdleWord;
        if (word_kind(w) == kWordTrailer && w != kIdleWord) {
          // Close the gap so that no IDLE word is left inside the stream
          return true;
        }
      }
    return true;
  });
  add("a record never taken", [&](Observed& o) {
    // The last record of a crossing that some event showed
    if (hits.empty()) return false;
    uint32_t w = word_at(o, hits[mid]);
    for (size_t i = 0; i < o.inputs.records.size(); i++) {
      const Handshake& h = o.inputs.records[i];
      if (static_cast<int>(w >> 27 & 7) == h.group && ((h.record >> 4) & 0x1FF) == ((w >> 15) & 0x1FF) &&
          ((h.record >> 13) & 7) == ((w >> 24) & 7) && (h.record & 0xF) == ((w >> 11) & 0xF)) {
        o.inputs.records.erase(o.inputs.records.begin() + static_cast<long>(i));
        return true;
      }
    }
    return false;
  });
  add("a TRIGGER never sent", [&](Observed& o) {
    std::vector<size_t> at;
    for (size_t x = 0; x < o.inputs.fcmd.size(); x++)
      if (o.inputs.fcmd[x] == kFcmdTrigger) at.push_back(x);
    if (at.empty()) return false;
    o.inputs.fcmd[at[at.size() / 2]] = kFcmdIdle;
    return true;
  });
  add("busy high in one cycle of a quiet crossing", [&](Observed& o) {
    for (size_t x = o.busy.size() / 2; x < o.busy.size(); x++)
      if ((o.busy[x] & 0x0800) && !(o.busy[x] & 0x08)) {
        o.busy[x] |= 0x08;
        return true;
      }
    return false;
  });
  add("IDLE word in place of a hit", [&](Observed& o) {
    // A hit on link 3 of a crossing with the next word of its event on the
    // following strobe, so that the parse stays clean
    for (size_t i = mid; i < hits.size(); i++) {
      const Place& p = hits[i];
      if (p.j != kLinks - 1 || p.x + 1 >= o.words.size() || o.words[p.x + 1][0] == kIdleWord) continue;
      if (word_kind(o.words[p.x + 1][0]) != kWordHit) continue;
      word_at(o, p) = kIdleWord;
      return true;
    }
    return false;
  });
  add("an IDLE crossing inserted while words wait", [&](Observed& o) {
    // Everything from a full crossing in the middle of an event on is sent
    // one crossing later
    for (size_t i = hits.size() / 2; i < hits.size(); i++) {
      size_t x = hits[i].x;
      if (x + 2 >= o.words.size() || o.words.back() != std::array<uint32_t, kLinks>{kIdleWord, kIdleWord, kIdleWord, kIdleWord})
        return false;
      bool full = true;
      for (int j = 0; j < kLinks; j++) full &= word_kind(o.words[x][j]) == kWordHit && o.words[x][j] != kIdleWord;
      if (!full) continue;
      o.words.insert(o.words.begin() + static_cast<long>(x), {kIdleWord, kIdleWord, kIdleWord, kIdleWord});
      o.words.pop_back();
      return true;
    }
    return false;
  });
  add("a counter read off by one", [&](Observed& o) {
    for (ReadByte& r : o.reads)
      if (r.addr == kRegCounter + 2 * kCntTrigger) {
        r.value ^= 1;
        return true;
      }
    return false;
  });
  add("an ID read wrong", [&](Observed& o) {
    for (ReadByte& r : o.reads)
      if (r.addr == kRegId) {
        r.value ^= 0x10;
        return true;
      }
    return false;
  });
  return list;
}

}  // namespace slpx
