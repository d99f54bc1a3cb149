#include "sl_px_model.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <deque>
#include <limits>

namespace slpx {

namespace {

constexpr int64_t kNever = INT64_MAX / 4;

std::string format(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char* fmt, ...) {
  char text[512];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  return text;
}

}  // namespace

// FAST COMMANDS
const std::array<uint8_t, 16> kFcmdCodewords = {0x00, 0x1E, 0x2D, 0x33, 0x4B, 0x55, 0x66, 0x78,
                                                0x87, 0x99, 0xAA, 0xB4, 0xCC, 0xD2, 0xE1, 0xFF};

FcmdDecode decode_fcmd(uint8_t byte) {
  FcmdDecode result;
  int best = 9;
  uint8_t code = 0;
  for (uint8_t word : kFcmdCodewords) {
    int distance = __builtin_popcount(static_cast<unsigned>(word ^ byte));
    if (distance < best) {
      best = distance;
      code = word;
    }
  }
  if (best == 0) {
    result.code = code;
  } else if (best == 1) {
    result.code = code;
    result.corrected = true;
  } else {
    result.code = kFcmdIdle;
    result.detected = true;
  }
  return result;
}

// RUN CONFIGURATION
bool RunConfig::valid() const {
  return latency >= 16 && latency <= 500 && window >= 1 && window <= 4 && drain <= 24 &&
         latency >= drain + window + 3 && busy_level >= 1 && busy_level <= 32 && orbit_len >= 16;
}

std::vector<std::pair<uint16_t, uint8_t>> shadow_bytes(const RunConfig& c) {
  return {{0x10, static_cast<uint8_t>(c.latency)},       {0x11, static_cast<uint8_t>((c.latency >> 8) & 1)},
          {0x12, static_cast<uint8_t>(c.window & 7)},     {0x13, static_cast<uint8_t>(c.drain & 0x1F)},
          {0x14, static_cast<uint8_t>(c.mask)},           {0x16, static_cast<uint8_t>(c.size_limit)},
          {0x17, static_cast<uint8_t>((c.size_limit >> 8) & 3)}, {0x18, static_cast<uint8_t>(c.busy_level & 0x3F)},
          {0x1A, static_cast<uint8_t>(c.orbit_len)},      {0x1B, static_cast<uint8_t>((c.orbit_len >> 8) & 0xF)}};
}

namespace {

RunConfig config_of(const std::array<uint8_t, 0x20>& shadow) {
  RunConfig c;
  c.latency = shadow[0x10] | ((shadow[0x11] & 1) << 8);
  c.window = shadow[0x12] & 7;
  c.drain = shadow[0x13] & 0x1F;
  c.mask = shadow[0x14];
  c.size_limit = shadow[0x16] | ((shadow[0x17] & 3) << 8);
  c.busy_level = shadow[0x18] & 0x3F;
  c.orbit_len = shadow[0x1A] | ((shadow[0x1B] & 0xF) << 8);
  return c;
}

std::array<uint8_t, 0x20> reset_shadow() {
  std::array<uint8_t, 0x20> shadow{};
  for (auto [addr, value] : shadow_bytes(RunConfig{})) shadow[addr] = value;
  return shadow;
}

}  // namespace

// REGISTER MAP
uint8_t shadow_mask(uint16_t addr) {
  switch (addr) {
    case 0x10: case 0x14: case 0x16: case 0x1A: return 0xFF;
    case 0x11: return 0x01;
    case 0x12: return 0x07;
    case 0x13: return 0x1F;
    case 0x17: return 0x03;
    case 0x18: return 0x3F;
    case 0x1B: return 0x0F;
    default: return 0;
  }
}

bool reg_mapped(uint16_t addr) {
  if (addr <= 0x03 || addr == 0x05) return true;
  if (shadow_mask(addr)) return true;
  if (addr >= 0x40 && addr <= 0x48 && addr != 0x45) return true;
  if (addr >= 0x50 && addr <= 0x5B) return shadow_mask(static_cast<uint16_t>(addr - kRegActive)) != 0;
  if (addr >= kRegCounter && addr < kRegCounter + 2 * kCounters) return true;
  return false;
}

bool reg_writable(uint16_t addr) { return addr == kRegControl || shadow_mask(addr) != 0; }

// WORDS
uint32_t header_word(int number, int bx) { return (1u << 30) | (uint32_t(number & 0xFFFF) << 12) | uint32_t(bx & 0xFFF); }

uint32_t hit_word(int group, uint32_t record, int offset) {
  uint32_t column = (record >> 13) & 7;
  uint32_t row = (record >> 4) & 0x1FF;
  uint32_t tot = record & 0xF;
  return (2u << 30) | (uint32_t(group & 7) << 27) | (column << 24) | (row << 15) | (tot << 11) |
         (uint32_t(offset & 3) << 9);
}

uint32_t trailer_word(int hits, int flags, uint8_t crc) {
  return (3u << 30) | (uint32_t(hits & 0x3FF) << 20) | (uint32_t(flags & 0x3F) << 14) | crc;
}

uint8_t crc_word(uint8_t crc, uint32_t word) {
  for (int bit = 31; bit >= 0; bit--) {
    bool feedback = ((crc >> 7) ^ (word >> bit)) & 1;
    crc = static_cast<uint8_t>(crc << 1);
    if (feedback) crc ^= 0x1D;
  }
  return crc;
}

std::string flag_names(int flags) {
  static const char* names[] = {"RESYNC", "NO_DATA", "MEM_ERROR", "HITS_LOST", "TRUNCATED", "SKIPPED"};
  std::string text;
  for (int i = 5; i >= 0; i--) {
    if (!(flags >> i & 1)) continue;
    if (!text.empty()) text += "|";
    text += names[i];
  }
  return text.empty() ? "none" : text;
}

// COUNTERS
std::pair<int64_t, int64_t> CounterTrack::value(int64_t lo, int64_t hi) const {
  // Only increments that surely follow every clear that may precede the read
  // count surely, and an increment inside a clear's window may go either way
  int64_t sure_clear = -kNever;   // latest start of a clear that surely precedes the read
  int64_t maybe_clear = -kNever;  // latest landing of a clear that may precede it
  for (auto [clear_lo, clear_hi] : clears) {
    if (clear_hi < lo) sure_clear = std::max(sure_clear, clear_lo);
    if (clear_lo <= hi) maybe_clear = std::max(maybe_clear, clear_hi);
  }
  int64_t min_value = 0;
  int64_t max_value = 0;
  for (const Step& step : steps) {
    // Surely counted: landed surely before the read and surely after every clear
    if (step.lo <= lo && step.hi > maybe_clear) min_value += step.min_amount;
    // May be counted: may land before the end of the read and after the last sure clear
    if (step.hi <= hi && step.lo >= sure_clear) max_value += step.max_amount;
  }
  return {std::min<int64_t>(min_value, 0xFFFF), std::min<int64_t>(max_value, 0xFFFF)};
}

// MODEL
Model::Model(const Inputs& inputs) : in_(inputs) {}

int Model::epoch_of(int64_t crossing) const {
  if (crossing < 0) return 0;
  if (crossing >= static_cast<int64_t>(epoch_index_.size())) return static_cast<int>(epochs_.size()) - 1;
  return epoch_index_[crossing];
}

int64_t Model::since(int64_t crossing) const {
  return std::min<int64_t>(crossing - epochs_[epoch_of(crossing)].start, kSinceMax);
}

bool Model::command(int64_t crossing, uint8_t code) const {
  return crossing >= 0 && crossing < static_cast<int64_t>(decoded_.size()) && decoded_[crossing] == code;
}

void Model::run_commands() {
  const int64_t n = in_.crossings;
  decoded_.assign(n, kFcmdIdle);
  bx_.assign(n, 0);
  orbit_.assign(n, 0);
  event_count_.assign(n, 0);
  epoch_index_.assign(n, 0);
  triggers_.clear();
  epochs_.clear();

  std::array<uint8_t, 0x20> shadow = reset_shadow();
  Epoch first;
  first.start = 0;
  first.config = RunConfig{};
  epochs_.push_back(first);

  // Register accesses land in bus order. Shadow writes are applied at the
  // end of their window, and a window that straddles a RESYNC is a fault of the test.
  size_t next = 0;
  std::vector<int64_t> resyncs;
  for (int64_t x = 0; x < n; x++) {
    if (x < static_cast<int64_t>(in_.fcmd.size())) {
      FcmdDecode d = decode_fcmd(in_.fcmd[x]);
      decoded_[x] = d.code;
      if (d.corrected) counters_[kCntFcmdCorrected].add(x, x + 2, 1, 1);
      if (d.detected) counters_[kCntFcmdDetected].add(x, x + 2, 1, 1);
    }
  }

  int event_number = 0;
  int bx = 0;
  int64_t orbit = 0;
  for (int64_t x = 0; x < n; x++) {
    if (x > 0) {
      // BX and orbit, with the orbit length active in the crossing before
      const RunConfig& active = epochs_.back().config;
      uint8_t previous = decoded_[x - 1];
      if (previous == kFcmdOrbitStart) {
        if (bx_[x - 1] != active.orbit_len - 1) counters_[kCntOrbitError].add(x - 1, x + 1, 1, 1);
        bx = 0;
      } else if (bx_[x - 1] >= active.orbit_len - 1) {
        bx = 0;
      } else {
        bx = bx_[x - 1] + 1;
      }
      if (bx == 0 && bx_[x - 1] != 0) orbit = (orbit + 1) & 0xFFFFFF;
      if (previous == kFcmdCounterReset) {
        orbit = 0;
        event_number = 0;
      }
      if (previous == kFcmdResync) {
        const int64_t r = x - 1;
        while (next < in_.accesses.size() && in_.accesses[next].hi <= r) {
          const Access& a = in_.accesses[next++];
          if (a.write && shadow_mask(a.addr)) shadow[a.addr] = a.data & shadow_mask(a.addr);
        }
        for (size_t i = next; i < in_.accesses.size() && in_.accesses[i].lo <= r; i++) {
          if (in_.accesses[i].write && shadow_mask(in_.accesses[i].addr))
            problem(format("shadow write to 0x%04X may land before or after the RESYNC of crossing %ld",
                           in_.accesses[i].addr, long(r)));
        }
        Epoch& old = epochs_.back();
        old.end = x;
        old.resync = r;
        Epoch epoch;
        epoch.start = x;
        RunConfig candidate = config_of(shadow);
        if (candidate.valid()) {
          epoch.config = candidate;
        } else {
          epoch.config = old.config;
          epoch.refused = true;
          add_error(kErrorConfigRefused, r, x + 1);
        }
        epoch.first_trigger = static_cast<int>(triggers_.size());
        old.end_trigger = static_cast<int>(triggers_.size());
        epochs_.push_back(epoch);
        event_number = 0;
        counters_[kCntResync].add(r, r + 2, 1, 1);
      }
    }
    bx_[x] = bx;
    orbit_[x] = orbit;
    epoch_index_[x] = static_cast<int>(epochs_.size()) - 1;

    const Epoch& epoch = epochs_.back();
    if (decoded_[x] == kFcmdTrigger) {
      Trigger trigger;
      trigger.decode = x;
      trigger.epoch = static_cast<int>(epochs_.size()) - 1;
      trigger.number = event_number;
      trigger.window = x - epoch.config.latency;
      trigger.width = epoch.config.window;
      trigger.no_data = trigger.window < epoch.start;
      trigger.bx = trigger.no_data ? kSkipBx : bx_[trigger.window];
      trigger.size_limit = epoch.config.size_limit;
      triggers_.push_back(trigger);
      event_number = (event_number + 1) & 0xFFFF;
      counters_[kCntTrigger].add(x, x + 2, 1, 1);
    }
    event_count_[x] = event_number;
  }
  epochs_.back().end = n;
  epochs_.back().end_trigger = static_cast<int>(triggers_.size());

  for (int64_t crossing : in_.phase_errors) counters_[kCntPhaseError].add(crossing, crossing + 2, 1, 1);

  // Register side effects
  for (const Access& a : in_.accesses) {
    bool refused = !reg_mapped(a.addr) || (a.write && !reg_writable(a.addr));
    if (refused) add_error(kErrorUnmapped, a.lo, a.hi);
    if (a.write && a.addr == kRegControl) {
      if (a.data & kControlClearCounters)
        for (CounterTrack& track : counters_) track.clears.push_back({a.lo, a.hi});
      if (a.data & kControlClearErrors) error_clears_.push_back({a.lo, a.hi});
    }
  }
}

std::pair<uint8_t, uint8_t> Model::error_value(int64_t lo, int64_t hi) const {
  uint8_t sure = 0;
  uint8_t maybe = 0;
  for (const ErrorSet& set : error_sets_) {
    bool may = set.lo <= hi;
    bool surely = set.hi < lo;
    for (auto [clear_lo, clear_hi] : error_clears_) {
      if (clear_lo > set.hi && clear_hi < lo) may = false;       // surely cleared after it
      if (clear_hi >= set.lo && clear_lo <= hi) surely = false;  // may be cleared after it
    }
    if (may) maybe |= set.bit;
    if (surely) sure |= set.bit;
  }
  return {sure, static_cast<uint8_t>(maybe | sure)};
}

// LANES
namespace {

struct Kept {
  int64_t ts;
  uint32_t record;
  bool sure;
  int flipped;
  int64_t fault_at;
};

struct Lane {
  bool has_last = false;
  int64_t leak = 0;             // records that a lost count keeps from being freed
  int64_t last = 0;             // u, absolute crossing
  std::vector<Kept> kept;       // accepted records, timestamp order
  std::vector<int64_t> sure_prefix{0};  // sure records among the first i
  std::map<int64_t, int> lost;  // crossing -> 2 sure, 1 maybe

  void keep(const Kept& record) {
    kept.push_back(record);
    sure_prefix.push_back(sure_prefix.back() + (record.sure ? 1 : 0));
  }
  // Records with a timestamp up to x, as (sure, possible)
  std::pair<int64_t, int64_t> end(int64_t x) const {
    auto it = std::upper_bound(kept.begin(), kept.end(), x, [](int64_t v, const Kept& k) { return v < k.ts; });
    size_t i = static_cast<size_t>(it - kept.begin());
    return {sure_prefix[i], static_cast<int64_t>(i)};
  }
  int64_t held_sure() const { return sure_prefix.back(); }
  int64_t held_all() const { return static_cast<int64_t>(kept.size()); }
};

}  // namespace

void Model::run_lanes(const Oracle& oracle) {
  counters_[kCntDiscardedRecords].steps.clear();
  for (int g = 0; g < kGroups; g++) {
    counters_[kCntLate + g].steps.clear();
    counters_[kCntOrder + g].steps.clear();
    counters_[kCntFull + g].steps.clear();
  }
  accepted_.fill(0);
  unknown_ = 0;

  // Placed faults
  std::map<int64_t, const Injection*> memory_faults;
  std::vector<const Injection*> row_faults;
  std::vector<const Injection*> count_faults;
  for (const Injection& f : in_.injections) {
    if (f.target == FaultTarget::kHitMemory) memory_faults[f.record] = &f;
    else if (f.target == FaultTarget::kTableRow) row_faults.push_back(&f);
    else if (f.target == FaultTarget::kCountEntry || f.target == FaultTarget::kHeldCount) count_faults.push_back(&f);
  }
  counters_[kCntBufDouble].steps.clear();
  counters_[kCntBufSingle].steps.clear();
  error_sets_.erase(std::remove_if(error_sets_.begin(), error_sets_.end(),
                                   [](const ErrorSet& e) { return e.bit == kErrorResyncNeeded; }),
                    error_sets_.end());

  size_t next_record = 0;
  for (size_t e = 0; e < epochs_.size(); e++) {
    const Epoch& epoch = epochs_[e];
    const RunConfig& cfg = epoch.config;
    std::array<Lane, kGroups> lanes;

    // Captured entries, which keep their records until they are popped. A
    // skip entry holds no records.
    struct Holder {
      int64_t capture;
      int64_t pop_lo;
      int64_t pop_hi;
      std::array<std::pair<int64_t, int64_t>, kGroups> start;
      bool sure;  // surely in the queue until its pop
    };
    std::vector<Holder> holders;
    size_t next_trigger = epoch.first_trigger;
    int64_t count_lost = kNever;  // earliest crossing whose count was lost to a double error

    auto free_bounds = [&](int g, int64_t x) {
      const Lane& lane = lanes[g];
      int64_t free_lo = lane.end(x - cfg.latency - 3).first;
      int64_t free_hi = lane.end(x - cfg.latency - 1).second;
      for (const Holder& h : holders) {
        if (h.capture > x || h.pop_hi < x) continue;
        free_lo = std::min(free_lo, h.start[g].first);
        if (h.sure && h.capture < x && h.pop_lo > x) free_hi = std::min(free_hi, h.start[g].second);
      }
      return std::make_pair(free_lo, free_hi);
    };

    for (int64_t x = epoch.start; x < epoch.end; x++) {
      // Count errors found at the closing of their crossing b, in crossing
      // b + D + 1. A double error zeroes the count of b, marks b lost and
      // keeps its records from being freed until the RESYNC. Every read of
      // the entry counts, the closing and any update by a later record of b.
      for (const Injection* f : count_faults) {
        const int64_t b = f->row;
        if (b < epoch.start || b >= epoch.end || f->crossing < epoch.start || f->crossing >= epoch.end) continue;
        const int64_t closing = b + cfg.drain + 1;
        if (closing != x && !(x == epoch.end - 1 && closing >= epoch.end)) continue;
        int64_t updates = 0;
        for (const Handshake& h : in_.records)
          if (h.group == f->group && h.crossing >= f->crossing && h.crossing < closing &&
              h.crossing - ((h.crossing % kTsModulus) - record_ts(h.record) + kTsModulus) % kTsModulus == b)
            updates++;
        const int index = f->bits >= 2 ? kCntBufDouble : kCntBufSingle;
        if (closing >= epoch.end) {
          counters_[index].add(f->crossing, epoch.end + 1, 0, updates);
          continue;
        }
        counters_[index].add(f->crossing, closing + 2, 1, 1 + updates);
        if (f->bits < 2) continue;
        Lane& lane = lanes[f->group];
        lane.lost[b] = 2;
        lane.leak += lane.end(b).second - lane.end(b - 1).first;
        count_lost = std::min(count_lost, b);
        add_error(kErrorResyncNeeded, closing, closing + 2);
      }

      // Capture of the trigger decoded in the previous crossing
      while (next_trigger < static_cast<size_t>(epoch.end_trigger) && triggers_[next_trigger].decode + 1 <= x) {
        Trigger& trigger = triggers_[next_trigger++];
        const int64_t capture = trigger.decode + 1;
        trigger.hits.clear();
        trigger.lost = false;
        trigger.row_double = 0;
        trigger.label_lost = false;
        trigger.row_single = 0;
        trigger.count_error = trigger.window + trigger.width - 1 >= count_lost;
        Holder holder;
        holder.capture = capture;
        holder.pop_lo = trigger.pop_lo;
        holder.pop_hi = trigger.pop_hi;
        holder.sure = trigger.cls == TriggerClass::kCaptured;
        for (int g = 0; g < kGroups; g++) {
          const Lane& lane = lanes[g];
          holder.start[g] = lane.end(trigger.window - 1);
          for (int64_t w = trigger.window; w < trigger.window + trigger.width; w++) {
            auto it = lane.lost.find(w);
            if (it != lane.lost.end() && it->second == 2) trigger.lost = true;
          }
          if (!(cfg.mask >> g & 1)) continue;
          auto first = std::lower_bound(lane.kept.begin(), lane.kept.end(), trigger.window,
                                        [](const Kept& k, int64_t v) { return k.ts < v; });
          for (auto it = first; it != lane.kept.end() && it->ts < trigger.window + trigger.width; ++it) {
            ExpectedHit hit;
            hit.group = g;
            hit.record = it->record;
            hit.offset = static_cast<int>(it->ts - trigger.window);
            hit.state = it->sure ? HitState::kAccepted : HitState::kUnknown;
            if (it->fault_at < capture) hit.flipped = it->flipped;
            trigger.hits.push_back(hit);
          }
        }
        // Table rows t - 1 to t + W - 1, written since the start
        for (const Injection* f : row_faults) {
          if (f->crossing >= capture || f->row < epoch.start) continue;
          if (f->row < trigger.window - 1 || f->row >= trigger.window + trigger.width) continue;
          if (f->bits >= 2) {
            trigger.row_double++;
            if (f->row == trigger.window) trigger.label_lost = true;
          } else {
            trigger.row_single++;
          }
        }
        if (trigger.cls != TriggerClass::kLost && trigger.cls != TriggerClass::kSkipped) holders.push_back(holder);
      }
      holders.erase(std::remove_if(holders.begin(), holders.end(), [&](const Holder& h) { return h.pop_hi < x; }),
                    holders.end());

      // Records taken in this crossing
      const int64_t since_x = std::min<int64_t>(x - epoch.start, kSinceMax);
      while (next_record < in_.records.size() && in_.records[next_record].crossing < x) next_record++;
      for (; next_record < in_.records.size() && in_.records[next_record].crossing == x; next_record++) {
        const Handshake& h = in_.records[next_record];
        const int g = h.group;
        Lane& lane = lanes[g];
        const int age = static_cast<int>(((x % kTsModulus) - record_ts(h.record) + kTsModulus) % kTsModulus);
        const int64_t ts = x - age;
        if (!(cfg.mask >> g & 1)) continue;
        if (age > cfg.drain || age > since_x) {
          counters_[kCntLate + g].add(x, x + 2, 1, 1);
          continue;
        }
        // u stays open until crossing u is closed in crossing u + D + 1
        if (lane.has_last && x - lane.last <= cfg.drain && age > x - lane.last) {
          counters_[kCntOrder + g].add(x, x + 2, 1, 1);
          continue;
        }
        auto [free_lo, free_hi] = free_bounds(g, x);
        int64_t used_min = lane.held_sure() - free_hi;
        int64_t used_max = lane.held_all() - free_lo + lane.leak;
        int outcome;
        if (used_max < kMemWords) {
          outcome = 1;
        } else if (used_min >= kMemWords) {
          outcome = 0;
        } else {
          outcome = oracle ? oracle(g, ts, h.record) : -1;
        }
        if (outcome == 0) {
          counters_[kCntFull + g].add(x, x + 2, 1, 1);
          lane.lost[ts] = 2;
          continue;
        }
        if (outcome < 0) {
          counters_[kCntFull + g].add(x, x + 2, 0, 1);
          if (!lane.lost.count(ts)) lane.lost[ts] = 1;
          unknown_++;
        }
        Kept kept{ts, h.record, outcome == 1, 0, kNever};
        auto fault = memory_faults.find(static_cast<int64_t>(next_record));
        if (fault != memory_faults.end()) {
          kept.flipped = fault->second->bits;
          kept.fault_at = fault->second->crossing;
        }
        lane.keep(kept);
        lane.has_last = true;
        lane.last = ts;
        accepted_[g]++;
      }
    }

    // Records between the free and the reservation pointers when a RESYNC
    // ends the epoch. Records taken in the RESYNC crossing may still be in
    // the FIFO unjudged, so they widen the bound.
    if (epoch.resync >= 0) {
      int64_t r = epoch.resync;
      int64_t sure = 0;
      int64_t possible = 0;
      for (int g = 0; g < kGroups; g++) {
        auto [free_lo, free_hi] = free_bounds(g, r + 1);
        auto [free_lo_before, free_hi_before] = free_bounds(g, r);
        free_lo = std::min(free_lo, free_lo_before);
        free_hi = std::max(free_hi, free_hi_before);
        sure += std::max<int64_t>(0, lanes[g].held_sure() - free_hi);
        possible += std::max<int64_t>(0, lanes[g].held_all() - free_lo);
      }
      for (const Handshake& h : in_.records)
        if (h.crossing == r) possible++;
      counters_[kCntDiscardedRecords].add(r, r + 3, sure, possible);
    }
  }
}

// REGISTER READS
bool Model::live_register(uint16_t addr, uint16_t* base, int* bytes) const {
  if (addr == kRegBx || addr == kRegBx + 1) {
    *base = kRegBx;
    *bytes = 2;
  } else if (addr >= kRegOrbitCount && addr <= kRegOrbitCount + 2) {
    *base = kRegOrbitCount;
    *bytes = 3;
  } else if (addr == kRegEventCount || addr == kRegEventCount + 1) {
    *base = kRegEventCount;
    *bytes = 2;
  } else if (addr >= kRegCounter && addr < kRegCounter + 2 * kCounters) {
    *base = static_cast<uint16_t>(addr & ~1u);
    *bytes = 2;
  } else {
    return false;
  }
  return true;
}

std::set<uint64_t> Model::live_values(uint16_t base, int64_t lo, int64_t hi) const {
  std::set<uint64_t> values;
  const int64_t n = static_cast<int64_t>(bx_.size());
  lo = std::max<int64_t>(lo, 0);
  hi = std::min<int64_t>(hi, n - 1);
  if (base >= kRegCounter) {
    auto [min_value, max_value] = counters_[(base - kRegCounter) / 2].value(lo, hi);
    for (int64_t v = min_value; v <= max_value && values.size() < 70000; v++) values.insert(static_cast<uint64_t>(v));
    return values;
  }
  for (int64_t x = lo; x <= hi; x++) {
    if (base == kRegBx) values.insert(static_cast<uint64_t>(bx_[x]));
    if (base == kRegOrbitCount) values.insert(static_cast<uint64_t>(orbit_[x]));
    if (base == kRegEventCount) {
      values.insert(static_cast<uint64_t>(event_count_[x]));
      if (x > 0) values.insert(static_cast<uint64_t>(event_count_[x - 1]));
    }
  }
  return values;
}

std::set<uint8_t> Model::byte_values(uint16_t addr, int64_t lo, int64_t hi) const {
  std::set<uint8_t> values;
  if (!reg_mapped(addr) || addr == kRegControl) return {0};
  if (addr == kRegId) return {0x50};
  if (addr == kRegVersion) return {0x01};
  if (addr == kRegError) {
    auto [sure, maybe] = error_value(lo, hi);
    for (int v = 0; v < 256; v++)
      if ((v & sure) == sure && (v & ~maybe) == 0) values.insert(static_cast<uint8_t>(v));
    return values;
  }
  if (addr == kRegStatus) {
    std::set<int> busy = busy_levels ? busy_levels(lo, hi) : std::set<int>{0, 1};
    for (int b : busy) values.insert(static_cast<uint8_t>(1 | (b << 1)));
    return values;
  }
  if (addr == kRegQueueLevel) {
    std::set<int> levels = queue_levels ? queue_levels(lo, hi) : std::set<int>{};
    for (int level : levels) values.insert(static_cast<uint8_t>(level));
    return values;
  }
  if (addr >= 0x50 && addr <= 0x5B) {
    for (int64_t x : {lo, hi}) {
      RunConfig active = config_at(std::max<int64_t>(0, x));
      for (auto [a, v] : shadow_bytes(active))
        if (a + kRegActive == addr) values.insert(v);
    }
    return values;
  }
  return values;
}

// QUEUE
namespace {

struct Entry {
  int first;         // trigger indices
  int last;
  bool run;
  int64_t enter;     // crossing at whose end it starts to count
  int64_t leave_lo;  // first crossing whose count surely leaves it out
  int64_t leave_hi;  // first crossing whose count surely leaves it out, latest case
};

struct Run {
  int first;
  int last;
  bool open;
};

struct Decision {
  bool run_enters = false;
  TriggerClass cls = TriggerClass::kUnknown;
  bool join = false;  // joins the newest waiting run
};

}  // namespace

QueueResult run_queue(const Model& model, const std::vector<uint16_t>& busy) {
  QueueResult result;
  const auto& triggers = model.triggers();
  const int64_t n = model.inputs().crossings;
  result.count.assign(n, {0, 0});
  result.entering.assign(n, 0);
  result.decided.assign(triggers.size(), TriggerClass::kUnknown);
  result.enter.assign(triggers.size(), -1);
  std::map<int64_t, int> capture_at;
  for (size_t i = 0; i < triggers.size(); i++) capture_at[triggers[i].decode + 1] = static_cast<int>(i);
  auto fail = [&](const std::string& text) {
    result.ok = false;
    if (result.messages.size() < 6) result.messages.push_back(text);
  };

  // An entry leaves the count with the strobe that carries its last
  // trailer, a RESYNC trailer included
  auto set_leave = [&](Entry& entry) {
    int64_t leave = kNever;
    if (triggers[entry.last].complete) leave = triggers[entry.last].trailer;
    for (int k = entry.first; k <= entry.last && leave == kNever; k++)
      if (triggers[k].complete && triggers[k].cut) leave = triggers[k].trailer;
    entry.leave_lo = leave;
    entry.leave_hi = leave;
  };

  std::vector<Entry> queue;
  std::deque<Run> runs;
  std::pair<bool, bool> busy_now{false, false};
  int count_before = 0;

  auto decide = [&](int count, int j) {
    Decision d;
    d.run_enters = !runs.empty() && count < kQueueDepth;
    if (j < 0) return d;
    const int waiting = static_cast<int>(runs.size()) - (d.run_enters ? 1 : 0);
    const int after = count + (d.run_enters ? 1 : 0);
    if (after < kQueueDepth && waiting == 0) {
      d.cls = TriggerClass::kCaptured;
      return d;
    }
    if (waiting > 0) {
      const Run& newest = runs.back();
      if (newest.open && newest.last == j - 1 && newest.last - newest.first + 1 < kSkipRunMax) {
        d.cls = TriggerClass::kSkipped;
        d.join = true;
        return d;
      }
    }
    d.cls = waiting < kSkipRuns ? TriggerClass::kSkipped : TriggerClass::kLost;
    return d;
  };

  for (int64_t x = 0; x < n; x++) {
    const RunConfig& cfg = model.config_at(x);

    // RESYNC of the previous crossing: entries not yet sent and the runs
    // are dropped, entries whose trailers are on their way stay counted
    if (model.command(x - 1, kFcmdResync)) {
      int discarded = static_cast<int>(runs.size());
      bool cut = false;
      for (const Entry& entry : queue)
        for (int k = entry.first; k <= entry.last; k++) cut |= triggers[k].cut;
      // Between two events the entry the readout was on may count as waiting
      const int open = !cut && !queue.empty() ? 1 : 0;
      std::vector<Entry> kept;
      for (Entry& entry : queue) {
        if (entry.leave_hi != kNever) {
          kept.push_back(entry);
          continue;
        }
        bool header = false;
        int64_t last_sent = -1;
        for (int k = entry.first; k <= entry.last; k++) {
          if (!triggers[k].seen) continue;
          header = true;
          if (triggers[k].complete) last_sent = std::max(last_sent, triggers[k].trailer);
        }
        result.dropped.push_back({entry.enter, x - 1});
        if (!header) {
          discarded++;
          continue;
        }
        // A run cut between two of its events
        entry.leave_lo = x;
        entry.leave_hi = std::max(x, last_sent);
        kept.push_back(entry);
      }
      for (const Run& run : runs) {
        for (int k = run.first; k <= run.last; k++)
          if (triggers[k].seen) fail("crossing " + std::to_string(x) + ": event " + std::to_string(triggers[k].number) +
                                     " of a skip run still waiting at the RESYNC was sent");
        result.dropped.push_back({x - 1, x - 1});
      }
      result.runs_dropped[x - 1] = static_cast<int>(runs.size());
      queue.swap(kept);
      runs.clear();
      result.discarded[x - 1] = {discarded, discarded + open};
    }
    if (model.command(x - 1, kFcmdCounterReset) && !runs.empty()) runs.back().open = false;

    // Count taken in cycle 0
    int lo = 0;
    int hi = 0;
    for (const Entry& entry : queue) {
      if (entry.enter >= x) continue;
      lo += entry.leave_lo > x ? 1 : 0;
      hi += entry.leave_hi > x ? 1 : 0;
    }
    queue.erase(std::remove_if(queue.begin(), queue.end(), [&](const Entry& e) { return e.leave_hi <= x; }),
                queue.end());
    result.count[x] = {lo, hi};

    // Oldest run, then this crossing's trigger
    int j = -1;
    auto it = capture_at.find(x);
    if (it != capture_at.end() && triggers[it->second].epoch == model.epoch_of(x)) j = it->second;
    Decision d = decide(hi, j);
    if (lo != hi) {
      Decision other = decide(lo, j);
      if (j >= 0 && other.cls != d.cls && triggers[j].cls == other.cls) d = other;
    }
    if (d.run_enters) {
      Run run = runs.front();
      runs.pop_front();
      Entry entry{run.first, run.last, true, x, kNever, kNever};
      set_leave(entry);
      queue.push_back(entry);
      result.entering[x]++;
      for (int k = run.first; k <= run.last; k++) result.enter[k] = x;
    }
    if (j >= 0) {
      result.decided[j] = d.cls;
      if (triggers[j].cls != TriggerClass::kUnknown && triggers[j].cls != d.cls) {
        static const char* names[] = {"unknown", "captured", "skipped", "lost"};
        fail("crossing " + std::to_string(x) + ": trigger of event " + std::to_string(triggers[j].number) + " " +
             names[static_cast<int>(d.cls)] + " with the queue count at " + std::to_string(hi) + " and " +
             std::to_string(runs.size()) + " runs waiting, but seen " + names[static_cast<int>(triggers[j].cls)]);
        return result;
      }
      switch (d.cls) {
        case TriggerClass::kCaptured: {
          Entry entry{j, j, false, x, kNever, kNever};
          set_leave(entry);
          queue.push_back(entry);
          result.entering[x]++;
          result.enter[j] = x;
          break;
        }
        case TriggerClass::kSkipped:
          if (d.join) {
            runs.back().last = j;
            if (runs.back().last - runs.back().first + 1 == kSkipRunMax) runs.back().open = false;
          } else {
            if (!runs.empty()) runs.back().open = false;
            runs.push_back({j, j, true});
          }
          break;
        default:
          break;
      }
    }

    // busy from cycle 2 to cycle 1 of the next crossing
    std::pair<bool, bool> decision{lo >= cfg.busy_level, hi >= cfg.busy_level};
    if (x < static_cast<int64_t>(busy.size())) {
      const int sampled = busy[x] >> 8;
      for (int q = 0; q < kSlotCycles; q++) {
        if (!(sampled >> q & 1)) continue;
        bool seen = busy[x] >> q & 1;
        bool allowed = q < 2 ? (seen == busy_now.first || seen == busy_now.second)
                             : (seen == decision.first || seen == decision.second);
        if (x == 0 && q < 2) allowed = !seen;
        result.busy_cycles++;
        if (!allowed)
          fail("crossing " + std::to_string(x) + " cycle " + std::to_string(q) + ": busy " + std::to_string(seen) +
               ", expected " + std::to_string(!seen) + " (queue count " + std::to_string(q < 2 ? count_before : hi) +
               (q < 2 ? " in the crossing before" : "") + ", level " + std::to_string(cfg.busy_level) + ")");
      }
    }
    busy_now = decision;
    count_before = hi;
  }
  return result;
}

// SELF-CHECK
bool model_self_check(std::string* report) {
  std::vector<std::string> errors;
  auto expect = [&](bool ok, const std::string& what) {
    if (!ok) errors.push_back(what);
  };

  // Code table: distance 4, every single error corrected, every double detected
  for (size_t i = 0; i < kFcmdCodewords.size(); i++) {
    expect((kFcmdCodewords[i] >> 4) == static_cast<int>(i), "codeword index in the upper nibble");
    for (size_t k = i + 1; k < kFcmdCodewords.size(); k++)
      expect(__builtin_popcount(kFcmdCodewords[i] ^ kFcmdCodewords[k]) >= 4, "codeword distance");
    for (int a = 0; a < 8; a++) {
      FcmdDecode one = decode_fcmd(static_cast<uint8_t>(kFcmdCodewords[i] ^ (1 << a)));
      expect(one.corrected && one.code == kFcmdCodewords[i], "single error corrected");
      for (int b = a + 1; b < 8; b++) {
        FcmdDecode two = decode_fcmd(static_cast<uint8_t>(kFcmdCodewords[i] ^ (1 << a) ^ (1 << b)));
        expect(two.detected && two.code == kFcmdIdle, "double error detected");
      }
    }
  }

  // CRC against a bitwise long division of the message
  {
    std::vector<uint32_t> words = {header_word(0x1234, 0x567), hit_word(5, make_record(3, 6, 300, 9), 2)};
    uint8_t crc = 0;
    for (uint32_t w : words) crc = crc_word(crc, w);
    uint32_t remainder = 0;
    for (uint32_t w : words)
      for (int bit = 31; bit >= 0; bit--) {
        remainder = (remainder << 1) | ((w >> bit) & 1);
        if (remainder & 0x100) remainder ^= 0x11D;
      }
    for (int i = 0; i < 8; i++) {
      remainder <<= 1;
      if (remainder & 0x100) remainder ^= 0x11D;
    }
    expect(crc == remainder, "CRC equals the remainder of the message times x^8");

    // Catalogue check value of CRC-8/GSM-A, shifted in byte by byte
    uint8_t check = 0;
    for (char ch : std::string("123456789"))
      for (int bit = 7; bit >= 0; bit--) {
        bool feedback = ((check >> 7) ^ (static_cast<uint8_t>(ch) >> bit)) & 1;
        check = static_cast<uint8_t>(check << 1);
        if (feedback) check ^= 0x1D;
      }
    expect(check == 0x37, "CRC-8/GSM-A check value 0x37");
    expect(crc_word(0, 0x40000FFFu) == 0xF3, "CRC of the header 0x40000FFF alone is 0xF3");
  }

  // Word fields
  expect(header_word(0xFFFF, 4095) == 0x4FFFFFFFu, "header fields");
  expect(hit_word(7, make_record(0x1FF, 7, 0x1FF, 15), 3) == 0xBFFFFE00u, "hit fields");
  expect(trailer_word(1023, 0x3F, 0xFF) == 0xFFFFC0FFu, "trailer fields");

  // Configuration checks
  RunConfig c;
  expect(c.valid(), "reset configuration valid");
  c.latency = 500;
  c.window = 4;
  c.drain = 24;
  expect(c.valid(), "largest configuration valid");
  c.latency = 30;
  expect(!c.valid(), "L below D + W + 3 refused");
  c.latency = 31;
  expect(c.valid(), "L equal to D + W + 3 accepted");
  c = RunConfig{};
  c.busy_level = 0;
  expect(!c.valid(), "busy level 0 refused");
  c = RunConfig{};
  c.orbit_len = 15;
  expect(!c.valid(), "orbit length 15 refused");

  // A small run: records around the window edges, a late and an out-of-order record
  {
    Inputs in;
    in.crossings = 200;
    in.fcmd.assign(200, kFcmdIdle);
    in.fcmd[150] = kFcmdTrigger;  // window 150 - 400 < 0: NO_DATA, BX 4095
    Model m(in);
    m.run_commands();
    expect(m.triggers().size() == 1 && m.triggers()[0].no_data && m.triggers()[0].bx == kSkipBx, "NO_DATA trigger");
  }
  {
    Inputs in;
    in.crossings = 600;
    in.fcmd.assign(600, kFcmdIdle);
    in.fcmd[405] = kFcmdTrigger;  // window 5 and 6
    auto rec = [&](int64_t x, int cycle, int g, int64_t ts, int row) {
      in.records.push_back({x, cycle, g, make_record(static_cast<int>(ts % 512), 1, row, 2)});
    };
    rec(5, 1, 0, 4, 1);    // before the window
    rec(6, 2, 0, 5, 2);    // in
    rec(8, 0, 0, 6, 3);    // in
    rec(9, 0, 0, 5, 4);    // out of order: 6 is open
    rec(30, 0, 1, 6, 5);   // late
    rec(10, 7, 2, 7, 6);   // after the window
    std::sort(in.records.begin(), in.records.end(),
              [](const Handshake& a, const Handshake& b) { return a.crossing < b.crossing; });
    Model m(in);
    m.run_commands();
    m.run_lanes(nullptr);
    const Trigger& t = m.triggers()[0];
    expect(t.hits.size() == 2 && t.hits[0].offset == 0 && t.hits[1].offset == 1 && !t.no_data, "window content");
    expect(m.counter(kCntOrder).value(599, 599).first == 1, "order drop counted");
    expect(m.counter(kCntLate + 1).value(599, 599).first == 1, "late drop counted");
  }
  {
    // Quiet spell of 515 crossings: the old timestamp is closed, not 3 crossings old
    Inputs in;
    in.crossings = 700;
    in.fcmd.assign(700, kFcmdIdle);
    in.records.push_back({20, 0, 3, make_record(20, 0, 1, 1)});
    in.records.push_back({535, 3, 3, make_record(535 % 512, 0, 2, 1)});
    in.records.push_back({536, 3, 3, make_record(534 % 512, 0, 3, 1)});
    Model m(in);
    m.run_commands();
    m.run_lanes(nullptr);
    expect(m.accepted(3) == 2, "quiet spell: on-time records accepted, the older one after them dropped");
  }

  {
    // BX wraps at or above N - 1, also after a smaller N, and the orbit
    // advances only on a BX 0 after another BX
    Inputs in;
    in.crossings = 400;
    in.fcmd.assign(400, kFcmdIdle);
    for (auto [addr, value] : shadow_bytes([] {
           RunConfig c;
           c.orbit_len = 100;
           return c;
         }()))
      in.accesses.push_back({10, 20, addr, true, value});
    in.fcmd[299] = kFcmdResync;  // BX 300 and 301 are above the new N - 1
    in.fcmd[301] = kFcmdOrbitStart;
    in.fcmd[340] = kFcmdCounterReset;
    Model m(in);
    m.run_commands();
    expect(m.bx(300) == 300 && m.bx(301) == 0, "smaller N applied at a RESYNC wraps BX at once");
    expect(m.orbit(300) == 0 && m.orbit(301) == 1, "orbit advances on the wrap");
    expect(m.bx(302) == 0 && m.bx(303) == 1 && m.orbit(303) == 1, "ORBIT_START on BX 0 gives BX 0 without a new orbit");
    expect(m.counter(kCntOrbitError).value(399, 399).first == 1, "ORBIT_START off BX N - 1 counted");
    expect(m.orbit(341) == 0, "COUNTER_RESET clears the orbit counter");
  }
  {
    // Queue count: 32 entries fill the queue, then a run entering with the
    // count at 31 takes the last place and the trigger starts a new run
    Inputs in;
    in.crossings = 60;
    in.fcmd.assign(60, kFcmdIdle);
    for (int k = 1; k <= 33; k++) in.fcmd[k] = kFcmdTrigger;
    in.fcmd[39] = kFcmdTrigger;
    Model m(in);
    m.run_commands();
    m.triggers()[0].seen = m.triggers()[0].complete = true;
    m.triggers()[0].trailer = 40;
    QueueResult q = run_queue(m, {});
    expect(q.ok && q.decided[31] == TriggerClass::kCaptured && q.decided[32] == TriggerClass::kSkipped &&
               q.decided[33] == TriggerClass::kSkipped,
           "33rd trigger skipped with the count at 32");
    expect(q.count[34] == std::make_pair(32, 32) && q.count[40] == std::make_pair(31, 31) &&
               q.count[41] == std::make_pair(32, 32) && q.enter[32] == 40 && q.enter[33] == -1,
           "an entry leaves with its trailer and the run enters in the next crossing");
  }

  {
    // Counters saturate, and an increment inside a clear's window may survive it
    CounterTrack track;
    track.add(10, 12, 1, 1);
    track.add(50, 52, 1, 1);
    track.clears.push_back({40, 60});
    track.add(100, 102, 1, 1);
    expect(track.value(30, 35) == std::make_pair<int64_t, int64_t>(1, 1), "counter before the clear");
    expect(track.value(200, 210) == std::make_pair<int64_t, int64_t>(1, 2), "increment inside a clear window open");
    CounterTrack late;
    for (int64_t x = 0; x < 70000; x++) late.add(x, x + 2, 1, 1);
    expect(late.value(80000, 80000) == std::make_pair<int64_t, int64_t>(0xFFFF, 0xFFFF), "counter saturates");
  }

  for (const std::string& e : errors) {
    if (report) *report += e + "\n";
  }
  return errors.empty();
}

}  // namespace slpx
