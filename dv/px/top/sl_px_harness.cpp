#include "sl_px_harness.h"

#include <algorithm>
#include <cinttypes>
#include <climits>
#include <cstdarg>
#include <cctype>
#include <cstdio>
#include <cstring>
#include <set>

#include "Vsl_px_top.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace slpx {

// I2C SCHEDULE
int64_t I2cSchedule::start_condition(int64_t t) {
  level(t, true, true);
  level(t + 1, true, false);
  level(t + 1 + kStartHold, false, false);
  return t + 1 + kStartHold;
}

int64_t I2cSchedule::repeated_start(int64_t fall) {
  level(fall + kDataDelay, false, true);
  level(fall + kSclLow, true, true);
  level(fall + kSclLow + kStartHold, true, false);
  level(fall + kSclLow + 2 * kStartHold, false, false);
  return fall + kSclLow + 2 * kStartHold;
}

int64_t I2cSchedule::stop_condition(int64_t fall) {
  level(fall + kDataDelay, false, false);
  level(fall + kSclLow, true, false);
  level(fall + kSclLow + kStartHold, true, true);
  return fall + kSclLow + kStartHold + kBusFree;
}

int64_t I2cSchedule::send_byte(int op, int64_t fall, uint8_t value, bool controller, bool controller_ack) {
  I2cByte byte;
  byte.op = op;
  byte.controller_drives = controller;
  byte.controller_ack = controller_ack;
  byte.value = value;
  for (int i = 0; i < 9; i++) {
    bool sda;
    if (i < 8) {
      sda = controller ? ((value >> (7 - i)) & 1) : true;
    } else {
      sda = controller ? true : !controller_ack;
    }
    level(fall + kDataDelay, false, sda);
    byte.rise[i] = fall + kSclLow;
    level(byte.rise[i], true, sda);
    byte.fall[i] = byte.rise[i] + kSclHigh;
    level(byte.fall[i], false, sda);
    fall = byte.fall[i];
  }
  bytes_.push_back(byte);
  return fall;
}

int I2cSchedule::add(I2cOp op, int64_t earliest) {
  int index = static_cast<int>(ops_.size());
  int64_t t = std::max(earliest, free_);
  if (ops_.empty()) t = earliest;
  op.start = t;
  op.first_byte = static_cast<int>(bytes_.size());
  int64_t fall = start_condition(t);
  switch (op.kind) {
    case I2cKind::kProbe:
      fall = send_byte(index, fall, static_cast<uint8_t>(op.device << 1), true, false);
      op.data_byte = op.first_byte + 1;
      break;
    case I2cKind::kWrite:
      fall = send_byte(index, fall, static_cast<uint8_t>(op.device << 1), true, false);
      fall = send_byte(index, fall, static_cast<uint8_t>(op.addr >> 8), true, false);
      fall = send_byte(index, fall, static_cast<uint8_t>(op.addr), true, false);
      op.data_byte = static_cast<int>(bytes_.size());
      for (uint8_t value : op.data) fall = send_byte(index, fall, value, true, false);
      break;
    case I2cKind::kRead:
      fall = send_byte(index, fall, static_cast<uint8_t>(op.device << 1), true, false);
      fall = send_byte(index, fall, static_cast<uint8_t>(op.addr >> 8), true, false);
      fall = send_byte(index, fall, static_cast<uint8_t>(op.addr), true, false);
      fall = repeated_start(fall);
      fall = send_byte(index, fall, static_cast<uint8_t>((op.device << 1) | 1), true, false);
      op.data_byte = static_cast<int>(bytes_.size());
      for (int i = 0; i < op.count; i++) fall = send_byte(index, fall, 0xFF, false, i + 1 < op.count);
      break;
  }
  free_ = stop_condition(fall);
  op.end = free_;
  ops_.push_back(op);
  return index;
}

// MATRIX
void Matrix::cluster(int group, int ts, int hits, int spread) {
  for (int i = 0; i < hits; i++) push(group, random_record(ts), spread > 0 ? uniform(0, spread) : 0);
  // Release times stay in order within the drain
  auto& drain = drains[group];
  for (size_t i = 1; i < drain.size(); i++) drain[i].release = std::max(drain[i].release, drain[i - 1].release);
}

// PLAN
int Plan::write(int64_t crossing, uint16_t addr, std::vector<uint8_t> data) {
  I2cOp op;
  op.kind = I2cKind::kWrite;
  op.device = device();
  op.addr = addr;
  op.data = std::move(data);
  return i2c.add(op, crossing * kSlotCycles);
}

int Plan::read(int64_t crossing, uint16_t addr, int count) {
  I2cOp op;
  op.kind = I2cKind::kRead;
  op.device = device();
  op.addr = addr;
  op.count = count;
  return i2c.add(op, crossing * kSlotCycles);
}

int Plan::probe(int64_t crossing, uint8_t device_address) {
  I2cOp op;
  op.kind = I2cKind::kProbe;
  op.device = device_address;
  op.expect_ack = device_address == device();
  return i2c.add(op, crossing * kSlotCycles);
}

int64_t Plan::configure(int64_t crossing, const RunConfig& config) {
  std::vector<std::pair<uint16_t, uint8_t>> bytes = shadow_bytes(config);
  // Three transfers, so that auto-increment never writes the unmapped 0x15 and 0x19
  write(crossing, 0x10, {bytes[0].second, bytes[1].second, bytes[2].second, bytes[3].second, bytes[4].second});
  write(crossing, 0x16, {bytes[5].second, bytes[6].second, bytes[7].second});
  int op = write(crossing, 0x1A, {bytes[8].second, bytes[9].second});
  int64_t resync = done(op) + 4;
  command(resync, kFcmdResync);
  return resync + 1;
}

int64_t Plan::read_counters(int64_t crossing) {
  int op = read(crossing, kRegCounter, 2 * kCounters);
  return done(op);
}

int64_t Plan::read_status(int64_t crossing) {
  read(crossing, kRegStatus, 1);
  read(crossing, kRegError, 1);
  read(crossing, kRegBx, 2);
  read(crossing, kRegOrbitCount, 3);
  read(crossing, kRegEventCount, 3);
  read(crossing, 0x50, 5);
  read(crossing, 0x56, 3);
  int op = read(crossing, 0x5A, 2);
  return done(op);
}

// HARNESS
namespace {

void set_bits(uint32_t* words, int lsb, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

std::string text_of(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
std::string text_of(const char* fmt, ...) {
  char text[512];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  return text;
}

}  // namespace

Harness::Harness(std::vector<Plan> plans, std::string name, uint64_t seed, int argc, char** argv)
    : plans_(std::move(plans)), name_(std::move(name)), seed_(seed) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  context_->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
  context_->fatalOnError(false);
  top_ = std::make_unique<Vsl_px_top>(context_.get(), "TOP");
}

// MACRO MODELS
// Every public `mem` array is listed by its scope. The 32-bit arrays of 256
// words are the hit memory, two banks per group, the 128-bit ones the BX
// table and the 256-bit array of 64 words the trigger queue. Group and bank
// are the first and last index in the scope name.
bool Harness::find_macros(bool queue, bool counts) {
  const VerilatedScopeNameMap* scopes = context_->scopeNameMap();
  if (!scopes) return false;
  for (const auto& [name, scope] : *scopes) {
    VerilatedVarNameMap* vars = scope->varsp();
    if (!vars) continue;
    std::vector<int> indices;
    for (const char* p = name; *p; p++)
      if (*p == '[') indices.push_back(atoi(p + 1));
    const std::string path = name;
    const bool count_array = path.size() > 15 && path.compare(path.size() - 15, 15, "u_count.u_array") == 0;
    const bool count_unit = path.size() > 8 && path.compare(path.size() - 8, 8, ".u_count") == 0;
    const char* leaf = count_array ? "mem_q" : count_unit ? "hold_q" : "mem";
    auto it = vars->find(leaf);
    if (it == vars->end()) continue;
    const VerilatedVar& var = it->second;
    MacroArray array;
    array.name = name;
    array.data = static_cast<uint8_t*>(var.datap());
    array.bits = static_cast<int>(var.entBits());
    array.entries = var.udims() > 0 ? var.elements(1) : 1;
    array.bytes = static_cast<int>(var.totalSize() / array.entries);
    if (count_array || count_unit) {
      if (indices.empty() || indices.front() >= kGroups || path.find("u_hit_in.") == std::string::npos) continue;
      (count_array ? count_arrays_ : held_counts_)[indices.front()] = {array};
      continue;
    }
    if (var.entBits() == 256 && array.entries == 64) {
      queue_banks_.push_back(array);
      continue;
    }
    if (array.entries != 256 || indices.empty()) continue;
    if (var.entBits() == 32 && indices.size() >= 2 && indices.front() < kGroups) {
      auto& banks = hit_banks_[indices.front()];
      banks.resize(std::max<size_t>(banks.size(), indices.back() + 1));
      banks[indices.back()] = array;
    } else if (var.entBits() == 128) {
      table_banks_.resize(std::max<size_t>(table_banks_.size(), indices.back() + 1));
      table_banks_[indices.back()] = array;
    }
  }
  for (const auto& banks : hit_banks_)
    if (banks.size() != 2 || !banks[0].data || !banks[1].data) return false;
  if (queue && queue_banks_.size() != 1) return false;
  for (int g = 0; g < kGroups && counts; g++)
    if (count_arrays_[g].size() != 1 || held_counts_[g].size() != 1) return false;
  return table_banks_.size() == 2 && table_banks_[0].data && table_banks_[1].data;
}

std::vector<MacroArray>* Harness::macros_of(const Fault& fault) {
  switch (fault.target) {
    case FaultTarget::kHitMemory:
      return &hit_banks_[fault.group];
    case FaultTarget::kTableRow:
      return &table_banks_;
    case FaultTarget::kCountEntry:
      return &count_arrays_[fault.group];
    case FaultTarget::kHeldCount:
      return &held_counts_[fault.group];
    default:
      return &queue_banks_;
  }
}

Harness::~Harness() {
  if (top_) top_->final();
}

void FailureLog::add(const std::string& text) {
  count_++;
  std::string kind;
  for (char ch : text)
    if (!isdigit(static_cast<unsigned char>(ch))) kind += ch;
  if (per_kind_[kind]++ < 4) kept_.push_back(text);
}

std::vector<std::string> FailureLog::lines() const {
  std::vector<std::string> lines = kept_;
  for (const auto& [kind, count] : per_kind_)
    if (count > 4) lines.push_back("... " + std::to_string(count - 4) + " more like: " + kind);
  return lines;
}

void Harness::fail(const std::string& text) { failures_.add(text); }

bool Harness::run() {
  // Power-up: a falling rst_n edge so that the asynchronous resets see an event
  context_->assertOn(false);
  top_->clk = 0;
  top_->rst_n = 1;
  top_->scl_i = 1;
  top_->sda_i = 1;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
  bool ok = true;
  bool faults = false;
  bool queue = false;
  bool counts = false;
  for (const Plan& plan : plans_) {
    faults |= !plan.faults.empty();
    for (const Fault& fault : plan.faults) {
      queue |= fault.target == FaultTarget::kQueueEntry;
      counts |= fault.target == FaultTarget::kCountEntry || fault.target == FaultTarget::kHeldCount;
    }
  }
  if (faults && !find_macros(queue, counts)) {
    fail("the public arrays of the hit-memory, table or queue macros or of the count stores were not found, so no "
         "fault can be placed");
    ok = false;
  }
  for (size_t s = 0; s < plans_.size() && ok; s++) ok = run_segment(s);
  for (const std::string& text : failures_.lines()) printf("  %s\n", text.c_str());
  bool pass = ok && failures_.count() == 0;
  printf("%s %s\n", pass ? "PASS" : "FAIL", name_.c_str());
  fflush(stdout);
  return pass;
}

bool Harness::run_segment(size_t index) {
  Plan& plan = plans_[index];
  const int marker_phase = 3;

  // Reset and first slot. The first marker after the internal release comes
  // 5 cycles after rst_n rises, or for a first-cycle access in the release
  // cycle itself, where it must be ignored.
  const int64_t reset_start = cycle_;
  int64_t release = cycle_ + plan.reset_low;
  const int wanted = plan.first_cycle_access ? 0 : 5;
  while ((release + wanted) % kSlotCycles != marker_phase) release++;
  const int64_t c0 = release + wanted + kSlotCycles + (plan.first_cycle_access ? kSlotCycles : 0);
  const int64_t end = c0 + plan.crossings * kSlotCycles + (plan.reset_cycle >= 0 ? plan.reset_cycle : 0);

  Observed seen;
  Inputs& in = seen.inputs;
  in.crossings = plan.crossings + (plan.reset_cycle >= 0 ? 1 : 0);
  seen.words.assign(in.crossings, {kIdleWord, kIdleWord, kIdleWord, kIdleWord});
  seen.cut_by_reset = plan.reset_cycle >= 0;
  std::map<int64_t, int> glitches;
  for (auto [x, q] : plan.marker_glitches) {
    glitches[c0 + x * kSlotCycles + q] = 1;
    if (q != 0) in.phase_errors.push_back(x);
  }
  top_->i2c_addr = plan.strap & 7;

  // I2C sample points and access windows
  const auto& ops = plan.i2c.ops();
  const auto& bytes = plan.i2c.bytes();
  struct Sample {
    int64_t cycle;
    int byte;
    int bit;
  };
  std::vector<Sample> samples;
  for (size_t b = 0; b < bytes.size(); b++) {
    const I2cByte& byte = bytes[b];
    for (int i = 0; i < 9; i++) {
      bool target = (i < 8) ? !byte.controller_drives : byte.controller_drives;
      if (target) samples.push_back({byte.rise[i] - 1, static_cast<int>(b), i});
    }
  }
  std::sort(samples.begin(), samples.end(), [](const Sample& a, const Sample& b) { return a.cycle < b.cycle; });
  std::vector<uint8_t> byte_value(bytes.size(), 0);
  std::vector<int> byte_ack(bytes.size(), -1);
  size_t next_sample = 0;
  size_t next_level = 0;
  bool scl = true;
  bool sda = true;
  int64_t last_scl_fall = INT64_MIN / 4;
  bool prev_oe = false;

  Matrix matrix(seed_ * 7919 + index * 104729 + 17);
  std::array<int64_t, kGroups> last_take;
  last_take.fill(INT64_MIN / 4);
  std::array<int64_t, kGroups> stall{};
  std::array<uint32_t, 4> data_prev{};
  bool data_seen = false;
  uint8_t noise = static_cast<uint8_t>(seed_ * 131 + index * 7);
  int64_t strobes = 0;
  seen.busy.assign(in.crossings, 0);

  // Drains that offered at most 4 records in every crossing must never be held
  std::array<bool, kGroups> within_four;
  within_four.fill(true);
  std::array<int64_t, kGroups> offer_crossing;
  offer_crossing.fill(-1);
  std::array<int, kGroups> offers{};
  std::array<int64_t, kGroups> taken{};
  std::array<int64_t, kGroups> counted{};
  counted.fill(-1);

  // Snapshots of the macros for the faults
  std::vector<std::vector<uint8_t>> snapshots(plan.faults.size());

  for (; cycle_ < end; cycle_++) {
    const int64_t t = cycle_ - c0;
    const int64_t x = crossing_of(t);
    const int q = static_cast<int>(t - x * kSlotCycles);
    const bool in_reset = cycle_ < release;

    // OUTPUTS OF THIS CYCLE
    std::array<uint32_t, 4> data;
    for (int j = 0; j < 4; j++) data[j] = top_->out_data[j];
    const bool strobe = top_->out_strobe;
    const uint8_t ready = top_->hit_ready;
    const bool oe = top_->sda_oe;
    const int ts = top_->ts;
    const bool busy = top_->busy;
    bool data_zero = data[0] == 0 && data[1] == 0 && data[2] == 0 && data[3] == 0;

    if (in_reset && cycle_ > reset_start) {
      if (strobe || busy || ready || oe || ts != kTsModulus - 1 || !data_zero)
        fail(text_of("cycle %" PRId64 " in reset: out_strobe %d busy %d hit_ready 0x%02X sda_oe %d ts %d out_data %s",
                     cycle_ - reset_start, strobe, busy, ready, oe, ts, data_zero ? "zero" : "not zero"));
    } else if (!in_reset && t < 0) {
      if (strobe || busy || ready || ts != kTsModulus - 1 || !data_zero)
        fail(text_of("%" PRId64 " cycles before the first slot: out_strobe %d busy %d hit_ready 0x%02X ts %d out_data %s",
                     -t, strobe, busy, ready, ts, data_zero ? "zero" : "not zero"));
    } else if (t >= 0) {
      // ts becomes 0 in cycle 1 of the first slot
      const int expected_ts = t == 0 ? kTsModulus - 1 : static_cast<int>(x % kTsModulus);
      if (ts != expected_ts) fail(text_of("crossing %" PRId64 " cycle %d: ts %d, expected %d", x, q, ts, expected_ts));
      if (strobe != (q == 0 && x >= 1)) fail(text_of("crossing %" PRId64 " cycle %d: out_strobe %d", x, q, strobe));
      if (q == 0) seen.observed = std::min(x + 1, in.crossings);
      if (strobe) {
        strobes++;
        if (x < in.crossings) seen.words[x] = data;
        if (plan.on_strobe) plan.on_strobe(plan, x, data);
        data_prev = data;
        data_seen = true;
      } else if ((data_seen && data != data_prev) || (!data_seen && !data_zero)) {
        fail(text_of("crossing %" PRId64 " cycle %d: out_data changed without out_strobe", x, q));
        data_prev = data;
      }
      if (x < in.crossings) seen.busy[x] |= static_cast<uint16_t>((busy ? 1 : 0) << q | 1 << (8 + q));
      if (x == 0 && q < 2 && ready)
        fail(text_of("crossing 0 cycle %d: hit_ready 0x%02X before cycle 2 of the first slot", q, ready));
      if (x == 0 && q == 2 && ready != 0xFF)
        fail(text_of("crossing 0 cycle 2: hit_ready 0x%02X, expected every lane ready", ready));
      for (int g = 0; g < kGroups && t >= 2; g++) {
        bool r = (ready >> g) & 1;
        if (!r && cycle_ - last_take[g] > 2 * kSlotCycles)
          fail(text_of("crossing %" PRId64 " cycle %d: hit_ready[%d] low with an empty input FIFO", x, q, g));
      }
    }

    // Target SDA changes only while SCL is low, and soon after it fell
    if (oe != prev_oe && !in_reset) {
      if (scl) fail(text_of("cycle %" PRId64 ": sda_oe changed while SCL was high", t));
      else if (t - last_scl_fall > kTargetDelay)
        fail(text_of("cycle %" PRId64 ": sda_oe changed %" PRId64 " cycles after SCL fell", t, t - last_scl_fall));
    }
    prev_oe = oe;

    // FAULTS
    for (size_t f = 0; f < plan.faults.size() && t >= 0; f++) {
      const Fault& fault = plan.faults[f];
      std::vector<MacroArray>& banks = *macros_of(fault);
      if (t == fault.watch * kSlotCycles) {
        for (const MacroArray& bank : banks)
          snapshots[f].insert(snapshots[f].end(), bank.data, bank.data + bank.entries * bank.bytes);
      }
      if (t != fault.at * kSlotCycles + fault.cycle) continue;
      std::vector<std::pair<size_t, int>> changed;
      std::vector<size_t> changed_at;  // offset of the entry in the snapshot
      size_t offset = 0;
      for (size_t b = 0; b < banks.size(); b++) {
        const MacroArray& bank = banks[b];
        for (int e = 0; e < bank.entries; e++) {
          const size_t at = offset + static_cast<size_t>(e * bank.bytes);
          if (fault.target == FaultTarget::kHeldCount ||
              std::memcmp(snapshots[f].data() + at, bank.data + e * bank.bytes, bank.bytes) != 0) {
            changed.push_back({b, e});
            changed_at.push_back(at);
          }
        }
        offset += static_cast<size_t>(bank.entries * bank.bytes);
      }
      Injection injection;
      injection.target = fault.target;
      injection.crossing = fault.at;
      if (fault.target == FaultTarget::kQueueEntry) {
        injection.trigger = fault.row;
      } else {
        injection.row = fault.row;
      }
      if (fault.target == FaultTarget::kCountEntry || fault.target == FaultTarget::kHeldCount) injection.group = fault.group;
      injection.bits = static_cast<int>(fault.bits.size());
      std::vector<int64_t> records;
      for (size_t i = 0; i < in.records.size(); i++)
        if (in.records[i].group == fault.group && in.records[i].crossing >= fault.watch && in.records[i].crossing < fault.at)
          records.push_back(static_cast<int64_t>(i));
      if (fault.target == FaultTarget::kHitMemory) {
        if (records.size() != 1) {
          fail(text_of("fault %zu: %zu records taken on group %d in crossings %" PRId64 " to %" PRId64 ", expected one",
                       f, records.size(), fault.group, fault.watch, fault.at - 1));
          continue;
        }
        injection.record = records[0];
      }
      if (changed.size() != 1) {
        std::string entries;
        for (size_t i = 0; i < changed.size() && i < 4; i++) {
          const MacroArray& bank = banks[changed[i].first];
          entries += text_of(" %d:", changed[i].second);
          for (int byte = bank.bytes - 1; byte >= 0; byte--)
            entries += text_of("%02X", snapshots[f][changed_at[i] + static_cast<size_t>(byte)]);
          entries += "->";
          for (int byte = bank.bytes - 1; byte >= 0; byte--)
            entries += text_of("%02X", bank.data[changed[i].second * bank.bytes + byte]);
        }
        fail(text_of("fault %zu: %zu entries changed in crossings %" PRId64 " to %" PRId64
                     ", expected one, so the fault was not placed (%s)",
                     f, changed.size(), fault.watch, fault.at, entries.c_str()));
        continue;
      }
      MacroArray& bank = banks[changed[0].first];
      uint8_t* word = bank.data + changed[0].second * bank.bytes;
      std::vector<int> flips = fault.bits;
      if (fault.target == FaultTarget::kQueueEntry) {
        const uint8_t* before = snapshots[f].data() + changed_at[0];
        std::vector<int> raised;
        for (int bit = 0; bit < bank.bits; bit++)
          if ((word[bit / 8] >> (bit % 8) & 1) && !(before[bit / 8] >> (bit % 8) & 1)) raised.push_back(bit);
        if (raised.size() < fault.bits.size()) {
          fail(text_of("fault %zu: the queue write raised %zu bits, fewer than the %zu to flip", f, raised.size(),
                       fault.bits.size()));
          continue;
        }
        for (int& bit : flips) bit = raised[static_cast<size_t>(bit) % raised.size()];
      }
      for (int bit : flips) word[bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
      in.injections.push_back(injection);
      std::string positions;
      for (int bit : flips) positions += (positions.empty() ? "" : ",") + std::to_string(bit);
      printf("fault %zu: %d bit(s) flipped in %s entry %d in crossing %" PRId64 " (bits %s)\n", f, injection.bits,
             bank.name.c_str(), changed[0].second, fault.at, positions.c_str());
    }

    // INPUTS FOR THE NEXT EDGE
    // Assertions hold once every reset copy is released
    context_->assertOn(cycle_ >= release + 4);
    top_->rst_n = !in_reset;
    top_->bx_marker = (cycle_ % kSlotCycles == marker_phase) || glitches.count(cycle_);
    uint8_t code = kFcmdIdle;
    if (t >= 0 && x < plan.crossings) {
      auto it = plan.fcmd.find(x);
      if (it != plan.fcmd.end()) code = it->second;
    }
    noise = static_cast<uint8_t>(noise * 73 + 41);
    if (plan.first_cycle_access && cycle_ == release) {
      top_->fcmd = kFcmdTrigger;
    } else {
      top_->fcmd = (t >= 0 && q >= 3) ? code : noise;
    }

    // Controller levels
    while (next_level < plan.i2c.wave().size() && plan.i2c.wave()[next_level].cycle <= t) {
      const Level& level = plan.i2c.wave()[next_level++];
      if (scl && !level.scl) last_scl_fall = level.cycle;
      scl = level.scl;
      sda = level.sda;
    }
    top_->scl_i = scl;
    top_->sda_i = sda && !oe;
    while (next_sample < samples.size() && samples[next_sample].cycle <= t) {
      const Sample& s = samples[next_sample++];
      bool bit = sda && !oe;
      if (s.bit < 8) {
        byte_value[s.byte] = static_cast<uint8_t>((byte_value[s.byte] << 1) | (bit ? 1 : 0));
      } else {
        byte_ack[s.byte] = bit ? 0 : 1;
      }
    }

    // Matrix: new hits at cycle 0, then one offer per group
    if (t >= 0 && q == 0 && x < plan.crossings && plan.traffic) {
      matrix.now = t;
      plan.traffic(matrix, x, ts);
    }
    uint8_t valid = 0;
    for (int g = 0; g < kGroups; g++) {
      auto& drain = matrix.drains[g];
      bool offer = !drain.empty() && drain.front().release <= t;
      if (plan.first_cycle_access && cycle_ == release) {
        offer = true;
        if (drain.empty()) drain.push_back({make_record(0, g, 1, 1), t});
      }
      if (offer) {
        valid |= static_cast<uint8_t>(1 << g);
        set_bits(top_->hit_data.data(), 25 * g, 25, drain.front().record);
      }
    }
    top_->hit_valid = valid;

    // CLOCK EDGE
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    if (cycle_ + 1 == end && plan.reset_cycle >= 0) {
      // The reset of the next segment falls right after this edge
      context_->assertOn(false);
      top_->rst_n = 0;
      top_->clk = 0;
      top_->eval();
    }

    // HANDSHAKES
    for (int g = 0; g < kGroups; g++) {
      bool v = (valid >> g) & 1;
      bool r = (ready >> g) & 1;
      if (v && t >= 0) {
        if (offer_crossing[g] != x) {
          offer_crossing[g] = x;
          offers[g] = 0;
          counted[g] = -1;
        }
        if (counted[g] != taken[g]) {
          counted[g] = taken[g];
          if (++offers[g] > 4) within_four[g] = false;
        }
      }
      if (v && r) {
        if (t < 0 || in_reset) {
          fail(text_of("cycle %" PRId64 ": record taken on group %d before the first slot", t, g));
        } else {
          in.records.push_back({x, q, g, matrix.drains[g].front().record});
        }
        matrix.drains[g].pop_front();
        last_take[g] = cycle_;
        taken[g]++;
        stall[g] = 0;
      } else if (v && !r && t >= 2) {
        stall[g]++;
        seen.max_stall = std::max(seen.max_stall, stall[g]);
        if (within_four[g])
          fail(text_of("crossing %" PRId64 " cycle %d: drain %d held, although it offered at most 4 records in every "
                       "crossing",
                       x, q, g));
        else
          seen.stalls_allowed++;
      } else {
        stall[g] = 0;
      }
    }
    if (context_->gotFinish() || context_->gotError()) {
      fail(text_of("assertion or $finish in crossing %" PRId64 " cycle %d (see the log above)", x, q));
      return false;
    }
  }
  if (strobes == 0 && plan.crossings > 2) fail("no out_strobe in the segment");
  in.fcmd.assign(in.crossings, kFcmdIdle);
  for (auto [x, code] : plan.fcmd)
    if (x >= 0 && x < plan.crossings) in.fcmd[x] = code;

  // I2C results: acknowledges and bytes read
  for (size_t o = 0; o < ops.size(); o++) {
    const I2cOp& op = ops[o];
    if (op.end + c0 > end) continue;  // cut by the reset
    const I2cByte& address = bytes[op.first_byte];
    int ack = byte_ack[op.first_byte];
    // A START within 40 cycles of the release may or may not be seen
    bool in_reset_at = op.start + c0 < release + 40;
    if (!in_reset_at && op.expect_ack && ack != 1)
      fail(text_of("I2C op %zu: address 0x%02X not acknowledged", o, address.value >> 1));
    if (!in_reset_at && !op.expect_ack && ack != 0)
      fail(text_of("I2C op %zu: foreign address 0x%02X acknowledged", o, address.value >> 1));
    if (ack != 1) continue;
    if (op.kind == I2cKind::kWrite) {
      for (int b = op.first_byte + 1; b < op.data_byte + static_cast<int>(op.data.size()); b++)
        if (byte_ack[b] != 1) fail(text_of("I2C op %zu: written byte %d not acknowledged", o, b - op.first_byte));
      for (size_t i = 0; i < op.data.size(); i++) {
        const I2cByte& byte = bytes[op.data_byte + i];
        in.accesses.push_back({crossing_of(byte.rise[7]), crossing_of(byte.fall[8] + kLandMargin),
                               static_cast<uint16_t>(op.addr + i), true, op.data[i]});
      }
    } else if (op.kind == I2cKind::kRead) {
      for (int b = op.first_byte + 1; b < op.data_byte; b++)
        if (byte_ack[b] != 1) fail(text_of("I2C op %zu: byte %d not acknowledged", o, b - op.first_byte));
      for (int i = 0; i < op.count; i++) {
        const I2cByte& before = bytes[op.data_byte + i - 1];
        int64_t from = i == 0 ? before.rise[7] : before.rise[8];
        ReadByte read;
        read.op = static_cast<int>(o);
        read.index = i;
        read.addr = static_cast<uint16_t>(op.addr + i);
        read.lo = crossing_of(from);
        read.hi = crossing_of(before.fall[8] + kLandMargin);
        read.value = byte_value[op.data_byte + i];
        seen.reads.push_back(read);
        in.accesses.push_back({read.lo, read.hi, read.addr, false, 0});
      }
    }
  }
  std::stable_sort(in.accesses.begin(), in.accesses.end(), [](const Access& a, const Access& b) { return a.lo < b.lo; });

  // Scoreboard
  std::vector<std::string> failures;
  Outcome outcome;
  std::string summary;
  score(plan, seen, failures, &outcome, &summary);
  for (const std::string& text : failures) fail(text);
  printf("segment %zu: %s\n", index, summary.c_str());

  // Scoreboard self-test: every mutation of the observation must be caught
  // beyond the failures of the unchanged run.
  if (plan.mutate) {
    int caught = 0;
    std::set<std::string> baseline(failures.begin(), failures.end());
    auto list = mutations(seen);
    for (const auto& [name, copy] : list) {
      std::vector<std::string> found;
      Outcome ignored;
      std::string text;
      score(plan, copy, found, &ignored, &text);
      auto fresh = std::find_if(found.begin(), found.end(), [&](const std::string& f) { return !baseline.count(f); });
      if (fresh == found.end()) {
        fail("scoreboard missed the mutation: " + name);
      } else {
        caught++;
        printf("  mutation caught: %s (%s)\n", name.c_str(), fresh->c_str());
      }
    }
    if (list.size() < 10) fail("fewer than 10 mutations could be placed");
    printf("segment %zu: %d of %zu mutations caught\n", index, caught, list.size());
  }
  return true;
}

}  // namespace slpx
