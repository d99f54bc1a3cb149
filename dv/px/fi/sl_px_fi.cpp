#include <algorithm>
#include <array>
#include <chrono>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <string>
#include <vector>

#include <sys/wait.h>
#include <unistd.h>

#include "Vsl_px_top.h"
#include "verilated.h"
#include "verilated_save.h"
#include "verilated_syms.h"

// The stimuli are the plans of the top-level test, which live in the unnamed
// namespace of its source. That file is compiled in here, with its main
// renamed, so that the plans are used as they are.
#define main sl_px_tests_main
#include "sl_px_tests.cpp"
#undef main

namespace pxfi {

constexpr int kHitDataWords = 7;  // 8 x 25 bits of hit_data
constexpr uint8_t kOutStrobe = 1;
constexpr uint8_t kOutBusy = 2;
constexpr uint8_t kOutSdaOe = 4;

// OPTIONS
struct Options {
  std::string stimulus = "reference";  // or "heavy"
  std::string flops = "build/px-fi/flops.txt";
  uint64_t seed = 1;
  int flips = 1000;
  int jobs = 1;
  int interval = 16;  // crossings between checkpoints
  int span = 1024;    // crossings of the traffic region
  int watch = 1100;   // longest watch after a flip, in crossings (L = 500, and the backlog of the bursts)
};

// RANDOM
uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

struct Random {
  uint64_t state;
  explicit Random(uint64_t seed) : state(seed) {}
  uint64_t next() {
    state += 0x9E3779B97F4A7C15ull;
    return mix(state);
  }
  uint64_t below(uint64_t n) { return n ? next() % n : 0; }
};

// STIMULI
struct Stimulus {
  std::vector<Plan> plans;
  std::vector<int64_t> resyncs;  // decode crossings
  int64_t first_trigger = -1;
};

// reference: the reference load of the top-level test as it is.
// heavy: the trigger bursts of the top-level test, with a RESYNC 40
// crossings after the last COUNTER_RESET, while the queue is full and skip
// runs wait, and a second burst of 100 triggers 100 crossings later, which
// outruns the links, so that skip runs form again and are sent. The bursts
// test checks what its full queue leaves behind, which the RESYNC changes,
// so its own checks are dropped and the scoreboard alone judges the run.
bool build_stimulus(const Options& options, Stimulus* stimulus) {
  if (options.stimulus == "reference") {
    stimulus->plans = test_reference(options.seed);
  } else if (options.stimulus == "heavy") {
    stimulus->plans = test_bursts(options.seed);
    if (stimulus->plans.size() != 1) return false;
    Plan& plan = stimulus->plans[0];
    plan.checks.clear();
    int64_t last_reset = -1;
    for (const auto& [x, code] : plan.fcmd)
      if (code == kFcmdCounterReset) last_reset = x;
    const int64_t resync = last_reset + 40;
    for (int64_t x = resync; x < resync + 200; x++)
      if (plan.fcmd.count(x)) return false;
    plan.command(resync, kFcmdResync);
    for (int64_t x = resync + 100; x < resync + 200; x++) plan.command(x, kFcmdTrigger);
  } else {
    return false;
  }
  if (stimulus->plans.size() != 1) return false;
  for (const auto& [x, code] : stimulus->plans[0].fcmd) {
    if (code == kFcmdResync) stimulus->resyncs.push_back(x);
    if (code == kFcmdTrigger && stimulus->first_trigger < 0) stimulus->first_trigger = x;
  }
  return stimulus->first_trigger >= 64 && !stimulus->resyncs.empty();
}

// FLOPS
enum class Kind { kTmr, kEcc, kDatapath, kExcluded };

const char* kind_name(Kind kind) {
  switch (kind) {
    case Kind::kTmr: return "triplicated";
    case Kind::kEcc: return "ecc";
    case Kind::kDatapath: return "datapath";
    default: return "excluded";
  }
}

// Flips are drawn per pool, with these weights, then uniformly over the
// bits of the pool. A uniform draw over all bits would put nine flips in
// ten into the macro arrays.
struct Pool {
  const char* name;
  Kind kind;
  int weight;
};

const Pool kPools[] = {
    {"triplicated registers", Kind::kTmr, 24}, {"reset synchronizers", Kind::kTmr, 8},
    {"hit memory", Kind::kEcc, 8},             {"BX table", Kind::kEcc, 8},
    {"trigger queue", Kind::kEcc, 4},          {"flop arrays", Kind::kEcc, 6},
    {"code registers", Kind::kEcc, 6},         {"datapath", Kind::kDatapath, 32},
};
constexpr int kNumPools = sizeof(kPools) / sizeof(kPools[0]);

// Registers that hold a SEC-DED codeword that is decoded where it is used
const char* const kCodeRegisters[] = {
    ".port_code_q", ".check_code_q", ".stage_code_q", ".u_count.hold_q", "u_hit_mem.rsp_code_q",
    "u_bx_table.rsp_code_q", "u_queue.head_code", "u_queue.next_code", "u_label.u_ram.rdata_o", ".rd_out",
};

struct Flop {
  std::string name;
  uint8_t* data = nullptr;
  int bits = 0;  // per element
  int elements = 1;
  int ent_size = 0;
  Kind kind = Kind::kDatapath;
  int pool = -1;
  std::string group;        // report group
  bool free_state = false;  // left out of the recovery check
  size_t offset = 0;        // in a snapshot
  uint64_t total_bits() const { return uint64_t(bits) * elements; }
};

bool ends_with(const std::string& text, const std::string& tail) {
  return text.size() >= tail.size() && text.compare(text.size() - tail.size(), tail.size(), tail) == 0;
}

bool classify(Flop& flop, std::string* error) {
  const std::string& n = flop.name;
  auto has = [&](const char* text) { return n.find(text) != std::string::npos; };
  const std::string leaf = n.substr(n.rfind('.') + 1);
  const size_t unit_end = n.find('.', 10);
  const std::string unit = n.substr(10, unit_end == std::string::npos ? std::string::npos : unit_end - 10);
  std::string pool = "datapath";
  if (leaf == "copy_q" && has(".g_copy[")) {
    pool = "triplicated registers";
  } else if (leaf == "sync_q" && has("u_rst_gen.")) {
    pool = "reset synchronizers";
  } else if (leaf == "mem") {
    if (has("u_hit_mem.")) pool = "hit memory";
    else if (has("u_bx_table.")) pool = "BX table";
    else if (has("u_trigger.u_queue.")) pool = "trigger queue";
    else {
      *error = "macro array " + n + " is in no pool";
      return false;
    }
  } else if (leaf == "mem_q") {
    pool = "flop arrays";
  } else {
    for (const char* tail : kCodeRegisters)
      if (ends_with(n, tail)) pool = "code registers";
  }
  for (int p = 0; p < kNumPools; p++)
    if (pool == kPools[p].name) flop.pool = p;
  flop.kind = kPools[flop.pool].kind;
  flop.group = flop.kind == Kind::kDatapath ? "datapath " + unit : pool;

  // Corrections and mismatches are counted, so the counters differ from the
  // unflipped run for good.
  flop.free_state = has("u_slow_ctrl.u_counters.u_count.");
  return true;
}

struct FlopTable {
  std::vector<Flop> flops;
  size_t snapshot_bytes = 0;
  std::array<std::vector<size_t>, kNumPools> pools;
  std::array<uint64_t, kNumPools> pool_bits{};
  const Flop* counters[3] = {nullptr, nullptr, nullptr};
  const Flop* errors[3] = {nullptr, nullptr, nullptr};
  std::vector<const Flop*> ts_copies;
};

// Every design flop of the list must be public in the model, so that a
// model built from other RTL than the list fails here.
bool enumerate(VerilatedContext& context, const std::string& list, FlopTable* table, std::string* error) {
  const VerilatedScopeNameMap* names = context.scopeNameMap();
  if (!names) {
    *error = "no public scopes in the model";
    return false;
  }
  std::map<std::string, const VerilatedScope*> scopes;
  for (const auto& entry : *names) scopes[entry.first] = entry.second;
  std::ifstream in(list);
  if (!in) {
    *error = "cannot read the flop list " + list;
    return false;
  }
  std::string path;
  std::string module;
  std::string tag;
  while (in >> path >> module >> tag) {
    Flop flop;
    flop.name = path;
    if (tag == "test") {
      flop.kind = Kind::kExcluded;
      table->flops.push_back(flop);
      continue;
    }
    const size_t dot = path.rfind('.');
    auto scope = scopes.find("TOP." + path.substr(0, dot));
    const VerilatedVarNameMap* vars = scope == scopes.end() ? nullptr : scope->second->varsp();
    auto var = vars ? vars->find(path.substr(dot + 1).c_str()) : VerilatedVarNameMap::const_iterator();
    if (!vars || var == vars->end()) {
      *error = "flop " + path + " is not public in the model";
      return false;
    }
    const VerilatedVar& v = var->second;
    flop.data = static_cast<uint8_t*>(v.datap());
    flop.bits = v.entBits();
    for (int d = 0; d < v.udims(); d++) flop.elements *= v.elements(d + 1);
    flop.ent_size = static_cast<int>(v.totalSize() / flop.elements);
    if (!flop.data || flop.bits <= 0 || flop.ent_size * 8 < flop.bits) {
      *error = "unexpected layout of " + path;
      return false;
    }
    if (!classify(flop, error)) return false;
    table->flops.push_back(flop);
  }
  std::sort(table->flops.begin(), table->flops.end(), [](const Flop& a, const Flop& b) { return a.name < b.name; });
  for (size_t i = 0; i < table->flops.size(); i++) {
    Flop& flop = table->flops[i];
    if (flop.kind == Kind::kExcluded) continue;
    flop.offset = table->snapshot_bytes;
    table->snapshot_bytes += size_t(flop.ent_size) * flop.elements;
    table->pools[flop.pool].push_back(i);
    table->pool_bits[flop.pool] += flop.total_bits();
    for (int k = 0; k < 3; k++) {
      const std::string copy = ".g_copy[" + std::to_string(k) + "].copy_q";
      if (flop.name == "sl_px_top.u_slow_ctrl.u_counters.u_count" + copy) table->counters[k] = &flop;
      if (flop.name == "sl_px_top.u_timing.u_count.u_ts" + copy) table->ts_copies.push_back(&flop);
      if (flop.name == "sl_px_top.u_slow_ctrl.u_regfile.u_error.u_flags" + copy) table->errors[k] = &flop;
    }
  }
  for (int p = 0; p < kNumPools; p++) {
    if (table->pool_bits[p] == 0) {
      *error = std::string("no flop in the pool ") + kPools[p].name;
      return false;
    }
  }
  if (!table->counters[0] || !table->counters[1] || !table->counters[2] || table->ts_copies.size() != 3 ||
      !table->errors[0] || !table->errors[1] || !table->errors[2] || table->errors[0]->bits > 64) {
    *error = "the counter, ERROR or ts copies are not in the flop list";
    return false;
  }
  return true;
}

void snapshot(const FlopTable& table, std::vector<uint8_t>* out) {
  out->resize(table.snapshot_bytes);
  for (const Flop& flop : table.flops)
    if (flop.data) std::memcpy(out->data() + flop.offset, flop.data, size_t(flop.ent_size) * flop.elements);
}

bool bit_of(const uint8_t* base, const Flop& flop, int64_t index) {
  const int64_t element = index / flop.bits;
  const int bit = static_cast<int>(index % flop.bits);
  return (base[size_t(element) * flop.ent_size + bit / 8] >> (bit % 8)) & 1;
}

std::string bit_name(const Flop& flop, int64_t index) {
  char text[64];
  if (flop.elements > 1)
    snprintf(text, sizeof text, "[%" PRId64 "][%" PRId64 "]", index / flop.bits, index % flop.bits);
  else
    snprintf(text, sizeof text, "[%" PRId64 "]", index);
  return flop.name + text;
}

// First bit that differs between two snapshots, outside the free state
std::string state_difference(const FlopTable& table, const std::vector<uint8_t>& a, const std::vector<uint8_t>& b) {
  for (const Flop& flop : table.flops) {
    if (!flop.data || flop.free_state) continue;
    const uint8_t* pa = a.data() + flop.offset;
    const uint8_t* pb = b.data() + flop.offset;
    if (std::memcmp(pa, pb, size_t(flop.ent_size) * flop.elements) == 0) continue;
    for (int64_t i = 0; i < int64_t(flop.total_bits()); i++)
      if (bit_of(pa, flop, i) != bit_of(pb, flop, i)) return bit_name(flop, i);
  }
  return "";
}

// Flop and element of every word that differs, outside the free state, up
// to a limit
std::vector<std::pair<size_t, int64_t>> differing_words(const FlopTable& table, const std::vector<uint8_t>& a,
                                                        const std::vector<uint8_t>& b, size_t limit) {
  std::vector<std::pair<size_t, int64_t>> words;
  for (size_t f = 0; f < table.flops.size() && words.size() <= limit; f++) {
    const Flop& flop = table.flops[f];
    if (!flop.data || flop.free_state) continue;
    const size_t size = size_t(flop.ent_size) * flop.elements;
    if (std::memcmp(a.data() + flop.offset, b.data() + flop.offset, size) == 0) continue;
    for (int64_t e = 0; e < flop.elements && words.size() <= limit; e++) {
      const size_t at = flop.offset + size_t(e) * flop.ent_size;
      if (std::memcmp(a.data() + at, b.data() + at, flop.ent_size) != 0) words.push_back({f, e});
    }
  }
  return words;
}

// Voted counters of a snapshot
std::array<uint32_t, kCounters> counters_of(const FlopTable& table, const std::vector<uint8_t>& snap) {
  std::array<uint32_t, kCounters> value{};
  for (int i = 0; i < kCounters; i++) {
    for (int bit = 0; bit < 16; bit++) {
      int votes = 0;
      for (const Flop* copy : table.counters) votes += bit_of(snap.data() + copy->offset, *copy, 16 * i + bit);
      if (votes >= 2) value[i] |= 1u << bit;
    }
  }
  return value;
}

// Voted ERROR register of a snapshot
uint64_t errors_of(const FlopTable& table, const std::vector<uint8_t>& snap) {
  uint64_t value = 0;
  for (int bit = 0; bit < table.errors[0]->bits; bit++) {
    int votes = 0;
    for (const Flop* copy : table.errors) votes += bit_of(snap.data() + copy->offset, *copy, bit);
    if (votes >= 2) value |= uint64_t(1) << bit;
  }
  return value;
}

// SAVED STATE
class MemorySave : public VerilatedSerialize {
 public:
  explicit MemorySave(std::vector<uint8_t>* out) : out_(out) {
    out_->clear();
    m_isOpen = true;
    header();
  }
  void finish() {
    trailer();
    flush();
    m_isOpen = false;
  }
  void flush() override {
    out_->insert(out_->end(), m_bufp, m_cp);
    m_cp = m_bufp;
  }

 private:
  std::vector<uint8_t>* out_;
};

class MemoryRestore : public VerilatedDeserialize {
 public:
  explicit MemoryRestore(const std::vector<uint8_t>& in) : in_(in) {
    m_isOpen = true;
    m_cp = m_bufp;
    m_endp = m_bufp;
    header();
  }
  void finish() {
    trailer();
    m_isOpen = false;
  }

 protected:
  void fill() override {
    const size_t keep = m_endp - m_cp;
    std::memmove(m_bufp, m_cp, keep);
    m_cp = m_bufp;
    m_endp = m_bufp + keep;
    const size_t count = std::min(bufferSize() - keep, in_.size() - position_);
    std::memcpy(m_endp, in_.data() + position_, count);
    position_ += count;
    m_endp += count;
  }

 private:
  const std::vector<uint8_t>& in_;
  size_t position_ = 0;
};

// GOLDEN RUN
struct Pins {
  std::array<uint32_t, kHitDataWords> hit_data;
  uint8_t fcmd;
  uint8_t hit_valid;
  uint8_t bits;  // clk, rst_n, bx_marker, scl_i, sda_i, i2c_addr in 7:5
};

struct CycleOut {
  uint16_t ts;
  uint8_t ready;
  uint8_t flags;
};

struct Strobe {
  int64_t cycle;
  std::array<uint32_t, kLinks> words;
};

// A record offered by a drain, from the cycle it is first offered to the
// cycle it is taken
struct Offer {
  uint32_t record;
  int64_t from;
  int64_t taken;
};

struct Checkpoint {
  std::vector<uint8_t> state;
  std::vector<uint8_t> snap;
};

// Port of a macro, read at every edge of the recorded cycles
struct MacroPort {
  size_t flop;  // its mem array
  const uint8_t* ce;
  const uint8_t* we;
  const uint8_t* addr;
};

struct MacroAccess {
  int64_t cycle;
  uint16_t addr;
  bool write;
};

struct Golden {
  Vsl_px_top* top = nullptr;
  const FlopTable* table = nullptr;
  bool recording = false;
  int64_t base = 2 * kSlotCycles;  // first checkpoint, after the power-up evals
  int64_t interval = 128;          // cycles
  int64_t record_end = 0;  // last cycle recorded for replays
  std::vector<std::pair<int64_t, int64_t>> keep;  // cycles whose checkpoints are kept

  int64_t cycle = 0;
  bool cycle_open = false;
  bool last_clk = false;
  uint8_t ready_start = 0;
  std::vector<Pins> evals;
  std::vector<size_t> first_eval;  // per recorded cycle, and one past the last
  std::vector<CycleOut> outputs;   // every cycle of the run
  std::vector<Strobe> strobes;     // every strobe of the run
  std::array<std::vector<Offer>, kGroups> offers;
  std::array<bool, kGroups> offering{};
  std::vector<Checkpoint> checkpoints;  // every interval, empty where not kept
  std::vector<MacroPort> ports;
  std::vector<std::vector<MacroAccess>> accesses;  // per port
};

Golden golden;

// The ports of every macro, for the log of its accesses
bool find_ports(VerilatedContext& context, const FlopTable& table, std::vector<MacroPort>* ports, std::string* error) {
  std::map<std::string, const VerilatedScope*> scopes;
  for (const auto& entry : *context.scopeNameMap()) scopes[entry.first] = entry.second;
  for (size_t f = 0; f < table.flops.size(); f++) {
    const Flop& flop = table.flops[f];
    if (flop.kind != Kind::kEcc || !ends_with(flop.name, ".mem")) continue;
    auto scope = scopes.find("TOP." + flop.name.substr(0, flop.name.size() - 4));
    const VerilatedVarNameMap* vars = scope == scopes.end() ? nullptr : scope->second->varsp();
    MacroPort port{f, nullptr, nullptr, nullptr};
    const uint8_t** fields[] = {&port.ce, &port.we, &port.addr};
    const char* names[] = {"ce_in", "we_in", "addr_in"};
    for (int i = 0; i < 3; i++) {
      auto var = vars ? vars->find(names[i]) : VerilatedVarNameMap::const_iterator();
      if (!vars || var == vars->end() || var->second.entBits() > 8) {
        *error = std::string("port ") + names[i] + " of " + flop.name + " is not a public byte";
        return false;
      }
      *fields[i] = static_cast<const uint8_t*>(var->second.datap());
    }
    ports->push_back(port);
  }
  return true;
}

Pins pins_of(const Vsl_px_top& top) {
  Pins pins;
  for (int w = 0; w < kHitDataWords; w++) pins.hit_data[w] = top.hit_data[w];
  pins.fcmd = top.fcmd;
  pins.hit_valid = top.hit_valid;
  pins.bits = static_cast<uint8_t>((top.clk & 1) | (top.rst_n & 1) << 1 | (top.bx_marker & 1) << 2 |
                                   (top.scl_i & 1) << 3 | (top.sda_i & 1) << 4 | (top.i2c_addr & 7) << 5);
  return pins;
}

CycleOut outputs_of(const Vsl_px_top& top) {
  CycleOut out;
  out.ts = static_cast<uint16_t>(top.ts);
  out.ready = top.hit_ready;
  out.flags = static_cast<uint8_t>((top.out_strobe ? kOutStrobe : 0) | (top.busy ? kOutBusy : 0) |
                                   (top.sda_oe ? kOutSdaOe : 0));
  return out;
}

std::array<uint32_t, kLinks> words_of(const Vsl_px_top& top) {
  std::array<uint32_t, kLinks> words;
  for (int j = 0; j < kLinks; j++) words[j] = top.out_data[j];
  return words;
}

uint32_t record_of(const std::array<uint32_t, kHitDataWords>& data, int group) {
  uint32_t record = 0;
  for (int i = 0; i < 25; i++) {
    const int bit = 25 * group + i;
    record |= ((data[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return record;
}

void put_record(uint32_t* data, int group, uint32_t record) {
  for (int i = 0; i < 25; i++) {
    const int bit = 25 * group + i;
    const uint32_t mask = 1u << (bit % 32);
    data[bit / 32] = ((record >> i) & 1) ? data[bit / 32] | mask : data[bit / 32] & ~mask;
  }
}

bool kept(int64_t cycle) {
  for (const auto& [from, to] : golden.keep)
    if (cycle >= from && cycle <= to) return true;
  return false;
}

// Runs before every eval of the harness. The outputs of a cycle are taken
// before its first eval, as the harness reads them.
void record(Vsl_px_top& top) {
  Golden& g = golden;
  if (!g.recording) return;
  const bool clk = top.clk;
  if (!g.cycle_open) {
    g.cycle_open = true;
    const CycleOut out = outputs_of(top);
    g.outputs.push_back(out);
    // Cycle 0 is read before the power-up evals, so its outputs are not the design's
    if ((out.flags & kOutStrobe) && g.cycle >= g.base) g.strobes.push_back({g.cycle, words_of(top)});
    g.ready_start = top.hit_ready;
    if (g.cycle <= g.record_end + 1) g.first_eval.push_back(g.evals.size());
    if (g.cycle <= g.record_end && g.cycle >= g.base && (g.cycle - g.base) % g.interval == 0) {
      g.checkpoints.emplace_back();
      if (kept(g.cycle)) {
        MemorySave save(&g.checkpoints.back().state);
        save << top;
        save.finish();
        snapshot(*g.table, &g.checkpoints.back().snap);
      }
    }
  }
  if (g.cycle <= g.record_end) g.evals.push_back(pins_of(top));
  if (clk && !g.last_clk) {
    if (g.cycle <= g.record_end) {
      for (size_t p = 0; p < g.ports.size(); p++) {
        const MacroPort& port = g.ports[p];
        if (*port.ce & 1) g.accesses[p].push_back({g.cycle, *port.addr, bool(*port.we & 1)});
      }
    }
    for (int group = 0; group < kGroups; group++) {
      const bool valid = (top.hit_valid >> group) & 1;
      if (valid && !g.offering[group]) {
        std::array<uint32_t, kHitDataWords> data;
        for (int w = 0; w < kHitDataWords; w++) data[w] = top.hit_data[w];
        g.offers[group].push_back({record_of(data, group), g.cycle, INT64_MAX});
        g.offering[group] = true;
      }
      if (valid && ((g.ready_start >> group) & 1)) {
        g.offers[group].back().taken = g.cycle;
        g.offering[group] = false;
      }
    }
    g.cycle++;
    g.cycle_open = false;
  }
  g.last_clk = clk;
}

// Records of a group taken before a cycle
size_t taken_before(int group, int64_t cycle) {
  const auto& offers = golden.offers[group];
  return std::lower_bound(offers.begin(), offers.end(), cycle,
                          [](const Offer& o, int64_t c) { return o.taken < c; }) -
         offers.begin();
}

// EVENTS
struct Event {
  int64_t header = -1;  // cycle of the strobe that carried the first word
  int64_t trailer = -1;
  std::vector<uint32_t> words;
  bool operator==(const Event& other) const {
    return header == other.header && trailer == other.trailer && words == other.words;
  }
};

// Splits the links into events. IDLE words are skipped wherever they are.
// Words outside an event form an event without a header, up to the next
// header or trailer.
struct Parser {
  bool inside = false;
  Event current;
  void feed(const Strobe& strobe, std::vector<Event>* out) {
    for (uint32_t word : strobe.words) {
      if (word == kIdleWord) continue;
      const int kind = word_kind(word);
      if (kind == kWordHeader) {
        if (inside) out->push_back(current);
        current = Event{};
        current.header = strobe.cycle;
        inside = true;
      } else if (!inside) {
        current = Event{};
        inside = true;
      }
      current.words.push_back(word);
      if (kind == kWordTrailer) {
        current.trailer = strobe.cycle;
        out->push_back(current);
        inside = false;
      }
    }
  }
};

std::vector<size_t> golden_open;  // per golden strobe, the strobe where the event open at its start began

void find_open_events() {
  Parser parser;
  std::vector<Event> events;
  size_t start = 0;
  golden_open.resize(golden.strobes.size());
  for (size_t i = 0; i < golden.strobes.size(); i++) {
    golden_open[i] = parser.inside ? start : i;
    const bool was_inside = parser.inside;
    size_t before = events.size();
    parser.feed(golden.strobes[i], &events);
    if (parser.inside && (!was_inside || events.size() > before)) start = i;
  }
}

std::string event_text(const Event& event, int64_t c0) {
  char text[256];
  const uint32_t head = event.words.empty() ? 0 : event.words.front();
  const uint32_t tail = event.words.empty() ? 0 : event.words.back();
  const auto crossing = [c0](int64_t cycle) { return cycle < 0 ? int64_t(-1) : (cycle - c0) / kSlotCycles; };
  if (word_kind(head) == kWordHeader) {
    snprintf(text, sizeof text, "event %u bx %u, %zu words, crossings %" PRId64 " to %" PRId64 ", last word 0x%08X",
             (head >> 12) & 0xFFFF, head & 0xFFF, event.words.size(), crossing(event.header), crossing(event.trailer),
             tail);
  } else {
    snprintf(text, sizeof text, "%zu words without a header, first 0x%08X, up to crossing %" PRId64,
             event.words.size(), head, crossing(event.trailer));
  }
  return text;
}

// REPLAY
struct Injection {
  int index = -1;
  std::vector<std::pair<size_t, int64_t>> bits;  // flop and bit, flipped together
  int64_t cycle = 0;
  int region = -1;
  bool aimed = false;  // at a macro word that is read later
};

// A macro word read in a region, and the first cycle since it was last
// written, or since the region began
struct Target {
  size_t flop;
  uint16_t addr;
  int64_t from;
  int64_t read;
};

struct Result {
  int64_t from = 0;  // replayed cycles
  int64_t to = 0;
  bool converged = false;
  std::string latent;
  bool unread = false;  // the difference left is in macro words not read before the end of the watch
  std::vector<Strobe> strobes;
  int64_t slip_cycle = -1;  // first cycle with out_strobe or ts different
  std::string slip;
  int64_t busy_cycle = -1;
  std::string busy;
  int64_t ready_cycle = -1;
  int64_t sda_cycle = -1;
  uint64_t error_set = 0;  // ERROR bits set in the flipped run only, at a checkpoint
  std::array<int64_t, kCounters> delta{};
};

// A word that turns into a trailer splits its event in two, and the second
// part has no header. Such a part is counted with the event it came from,
// and counts as one changed event only where no event was lost.
struct Difference {
  int lost = 0;   // unflipped events not seen
  int extra = 0;  // events seen that the unflipped run did not send
  int bare = 0;   // of these, parts without a header
  int moved = 0;    // events sent whole, in order, but in other crossings
  int delayed = 0;  // of these, events with their first or last word later
  std::string golden_text;
  std::string seen_text;
  std::string moved_text;
  int events() const {
    const int headed = extra - bare;
    return std::max(lost, headed) + (lost == 0 && headed == 0 && bare > 0 ? 1 : 0);
  }
  // Events changed, lost or delayed. An event that leaves early because a
  // spoiled one ahead of it lost words is not delayed.
  int spoiled() const { return events() + delayed; }
};

// VERDICT
// No flip may move out_strobe, ts or hit_ready or set an ERROR bit. A triplicated or
// ECC flip changes or moves no event and leaves busy alone. A datapath flip
// may spoil one event, and every other event must leave intact and no
// later than in the unflipped run, so a headerless part after a false
// trailer is taken with the event it split but cannot hide a later event
// that it delayed.
std::vector<std::string> judge(Kind kind, const Difference& difference, bool slipped, bool busy, bool error,
                               bool ready) {
  std::vector<std::string> causes;
  if (slipped) causes.push_back("out_strobe or ts moved");
  if (ready) causes.push_back("hit_ready moved");
  if (error) causes.push_back("ERROR bit set");
  if (kind == Kind::kTmr || kind == Kind::kEcc) {
    if (difference.events() > 0) causes.push_back("event changed");
    if (difference.moved > 0) causes.push_back("event moved");
    if (busy) causes.push_back("busy moved");
  } else if (difference.spoiled() > 1) {
    causes.push_back("another event delayed, skipped or changed");
  }
  return causes;
}

struct Region {
  std::string label;
  int64_t from;  // cycles
  int64_t to;
  int weight;
};

struct Campaign {
  Options options;
  FlopTable table;
  std::vector<Region> regions;
  int64_t c0 = 0;  // cycle 0 of the first slot
  uint64_t stream = 0;
  std::vector<std::array<std::vector<Target>, kNumPools>> targets;  // per region

  std::map<size_t, size_t> port_of;  // macro array flop to its port

  // True when every difference left is a macro word that the unflipped run
  // neither reads nor writes until the end of the watch. The rest of the
  // block is then as in the unflipped run, so the watch would see nothing.
  bool unread(const std::vector<uint8_t>& seen, const std::vector<uint8_t>& expected, int64_t from, int64_t to) const {
    const auto words = differing_words(table, seen, expected, 4);
    if (words.empty() || words.size() > 4) return false;
    for (const auto& [f, element] : words) {
      auto port = port_of.find(f);
      if (port == port_of.end()) return false;
      const auto& accesses = golden.accesses[port->second];
      auto it = std::lower_bound(accesses.begin(), accesses.end(), from,
                                 [](const MacroAccess& a, int64_t c) { return a.cycle < c; });
      for (; it != accesses.end() && it->cycle <= to; ++it)
        if (it->addr == element) return false;
    }
    return true;
  }

  void find_targets() {
    targets.assign(regions.size(), {});
    for (size_t p = 0; p < golden.ports.size(); p++) {
      const size_t f = golden.ports[p].flop;
      port_of[f] = p;
      std::map<uint16_t, int64_t> written;
      for (const MacroAccess& access : golden.accesses[p]) {
        if (access.write) {
          written[access.addr] = access.cycle;
          continue;
        }
        for (size_t r = 0; r < regions.size(); r++) {
          const Region& region = regions[r];
          if (access.cycle < region.from || access.cycle >= region.to) continue;
          auto last = written.find(access.addr);
          const int64_t from = std::max(region.from, last == written.end() ? region.from : last->second + 1);
          if (from <= access.cycle) targets[r][table.flops[f].pool].push_back({f, access.addr, from, access.cycle});
        }
      }
    }
  }

  void flip(const Injection& injection) {
    for (const auto& [f, index] : injection.bits) {
      const Flop& flop = table.flops[f];
      const int64_t element = index / flop.bits;
      const int bit = static_cast<int>(index % flop.bits);
      flop.data[size_t(element) * flop.ent_size + bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
    }
  }

  // The checkpoint before the flip is restored and the recorded inputs are
  // replayed. SDA follows the open drain, and each drain offers its records
  // in order and holds one until it is taken, so both react to the flipped
  // block. From the first checkpoint after the flip, every flop but the
  // counters is compared with the unflipped run, and the replay ends once
  // they agree and the drains are where they were, or after the watch.
  Result run(const Injection& injection) {
    Golden& g = golden;
    Vsl_px_top& top = *g.top;
    Result result;
    const size_t k = static_cast<size_t>((injection.cycle - g.base) / g.interval);
    result.from = g.base + int64_t(k) * g.interval;
    const int64_t limit =
        std::min(g.record_end, injection.cycle + int64_t(options.watch) * kSlotCycles + g.interval);
    {
      MemoryRestore restore(g.checkpoints[k].state);
      restore >> top;
      restore.finish();
    }
    std::array<size_t, kGroups> next{};  // next record of each drain in this run
    std::array<size_t, kGroups> golden_next{};
    for (int group = 0; group < kGroups; group++) next[group] = golden_next[group] = taken_before(group, result.from);
    std::vector<uint8_t> snap;
    for (int64_t cycle = result.from;; cycle++) {
      for (int group = 0; group < kGroups; group++)
        while (golden_next[group] < g.offers[group].size() && g.offers[group][golden_next[group]].taken < cycle)
          golden_next[group]++;
      if ((cycle - g.base) % g.interval == 0 && cycle > injection.cycle) {
        const Checkpoint& point = g.checkpoints[static_cast<size_t>((cycle - g.base) / g.interval)];
        snapshot(table, &snap);
        const auto seen = counters_of(table, snap);
        const auto expected = counters_of(table, point.snap);
        for (int i = 0; i < kCounters; i++) result.delta[i] = int64_t(seen[i]) - int64_t(expected[i]);
        result.error_set |= errors_of(table, snap) & ~errors_of(table, point.snap);
        std::string differs = state_difference(table, snap, point.snap);
        const bool drains = next == golden_next;
        if (differs.empty() && !drains) differs = "drain handshakes";
        if (differs.empty()) {
          result.converged = true;
          result.to = cycle;
          break;
        }
        result.unread = drains && unread(snap, point.snap, cycle, limit);
        if (cycle + g.interval > limit || result.unread) {
          result.latent = differs;
          result.to = cycle;
          break;
        }
      }

      // The flip lands right after the edge that ends the previous cycle. One
      // eval with unchanged inputs settles the logic behind the flipped bits,
      // asynchronous resets included, before the outputs are read.
      if (cycle == injection.cycle) {
        flip(injection);
        top.Vsl_px_dut::eval();
      }

      // Outputs of the previous edge
      const CycleOut expected = g.outputs[cycle];
      const CycleOut seen = outputs_of(top);
      const bool slipped = seen.ts != expected.ts || ((seen.flags ^ expected.flags) & kOutStrobe);
      if (result.slip_cycle < 0 && slipped) {
        result.slip_cycle = cycle;
        char text[96];
        snprintf(text, sizeof text, "out_strobe %d/%d ts %d/%d", expected.flags & kOutStrobe ? 1 : 0,
                 seen.flags & kOutStrobe ? 1 : 0, expected.ts, seen.ts);
        result.slip = text;
      }
      if (result.busy_cycle < 0 && ((seen.flags ^ expected.flags) & kOutBusy)) {
        result.busy_cycle = cycle;
        result.busy = std::string("busy ") + (expected.flags & kOutBusy ? "1/0" : "0/1");
      }
      if (result.ready_cycle < 0 && seen.ready != expected.ready) result.ready_cycle = cycle;
      if (result.sda_cycle < 0 && ((seen.flags ^ expected.flags) & kOutSdaOe)) result.sda_cycle = cycle;
      if (seen.flags & kOutStrobe) result.strobes.push_back({cycle, words_of(top)});

      // Drains
      const uint8_t ready = top.hit_ready;
      const bool in_step = next == golden_next;
      uint8_t valid = 0;
      std::array<uint32_t, kHitDataWords> data{};
      bool first = true;
      for (size_t e = g.first_eval[cycle]; e < g.first_eval[cycle + 1]; e++) {
        const Pins& pins = g.evals[e];
        if (first) {
          valid = pins.hit_valid;
          data = pins.hit_data;
          for (int group = 0; group < kGroups && !in_step; group++) {
            if (next[group] == golden_next[group]) continue;
            const auto& offers = g.offers[group];
            const bool offer = next[group] < offers.size() && offers[next[group]].from <= cycle;
            valid = static_cast<uint8_t>(offer ? valid | (1 << group) : valid & ~(1 << group));
            if (offer) put_record(data.data(), group, offers[next[group]].record);
          }
        }
        top.clk = pins.bits & 1;
        top.rst_n = (pins.bits >> 1) & 1;
        top.bx_marker = (pins.bits >> 2) & 1;
        top.scl_i = (pins.bits >> 3) & 1;
        // The controller level is the recorded pin or, where the target pulled
        // it low in the unflipped run, released.
        const bool controller = ((pins.bits >> 4) & 1) || (expected.flags & kOutSdaOe);
        top.sda_i = controller && !(seen.flags & kOutSdaOe);
        top.i2c_addr = (pins.bits >> 5) & 7;
        top.fcmd = pins.fcmd;
        top.hit_valid = valid;
        for (int w = 0; w < kHitDataWords; w++) top.hit_data[w] = data[w];
        first = false;
        top.Vsl_px_dut::eval();
      }
      for (int group = 0; group < kGroups; group++)
        if (((valid & ready) >> group) & 1) next[group]++;
    }
    return result;
  }

  // The unflipped and the replayed link words are split into events from
  // the event open at the start of the replay. After a recovered replay the
  // words are the unflipped ones, so both are split on until both stand
  // between events.
  Difference compare(const Result& result) const {
    const std::vector<Strobe>& strobes = golden.strobes;
    const size_t first = std::lower_bound(strobes.begin(), strobes.end(), result.from,
                                          [](const Strobe& s, int64_t c) { return s.cycle < c; }) -
                         strobes.begin();
    size_t j = first < strobes.size() ? golden_open[first] : strobes.size();
    Parser unflipped;
    Parser flipped;
    std::vector<Event> expected;
    std::vector<Event> seen;
    for (; j < first; j++) {
      unflipped.feed(strobes[j], &expected);
      flipped.feed(strobes[j], &seen);
    }
    for (; j < strobes.size() && strobes[j].cycle < result.to; j++) unflipped.feed(strobes[j], &expected);
    for (const Strobe& strobe : result.strobes) flipped.feed(strobe, &seen);
    if (result.converged) {
      for (; j < strobes.size() && (unflipped.inside || flipped.inside); j++) {
        unflipped.feed(strobes[j], &expected);
        flipped.feed(strobes[j], &seen);
      }
    }

    // The longest common subsequence by content, so that an event lost,
    // added, changed or put out of order counts once, and an event that is
    // only late does not count as changed.
    const size_t n = expected.size();
    const size_t m = seen.size();
    std::vector<int> common((n + 1) * (m + 1), 0);
    auto at = [m, &common](size_t i, size_t k) -> int& { return common[i * (m + 1) + k]; };
    for (size_t i = n; i-- > 0;)
      for (size_t k = m; k-- > 0;)
        at(i, k) = expected[i].words == seen[k].words ? at(i + 1, k + 1) + 1 : std::max(at(i + 1, k), at(i, k + 1));
    Difference difference;
    difference.lost = static_cast<int>(n) - at(0, 0);
    difference.extra = static_cast<int>(m) - at(0, 0);
    for (size_t i = 0, k = 0; i < n || k < m;) {
      if (i < n && k < m && expected[i].words == seen[k].words && at(i, k) == at(i + 1, k + 1) + 1) {
        if (!(expected[i] == seen[k])) {
          if (seen[k].header > expected[i].header || seen[k].trailer > expected[i].trailer) difference.delayed++;
          if (difference.moved++ == 0)
            difference.moved_text = event_text(expected[i], c0) + ", flipped run " +
                                    std::to_string((seen[k].header - c0) / kSlotCycles) + " to " +
                                    std::to_string((seen[k].trailer - c0) / kSlotCycles);
        }
        i++;
        k++;
      } else if (k == m || (i < n && at(i + 1, k) >= at(i, k + 1))) {
        if (difference.golden_text.empty()) difference.golden_text = event_text(expected[i], c0);
        i++;
      } else {
        if (difference.seen_text.empty()) difference.seen_text = event_text(seen[k], c0);
        if (seen[k].header < 0) difference.bare++;
        k++;
      }
    }
    return difference;
  }

  Injection draw(int index) const {
    Random random(mix(options.seed * 1000003ull + stream) ^ mix(uint64_t(index)));
    Injection injection;
    injection.index = index;
    int total = 0;
    for (const Pool& pool : kPools) total += pool.weight;
    int pick = static_cast<int>(random.below(uint64_t(total)));
    int p = 0;
    while (pick >= kPools[p].weight) pick -= kPools[p++].weight;
    uint64_t bit = random.below(table.pool_bits[p]);
    for (size_t f : table.pools[p]) {
      const uint64_t bits = table.flops[f].total_bits();
      if (bit < bits) {
        injection.bits.push_back({f, int64_t(bit)});
        break;
      }
      bit -= bits;
    }
    int weights = 0;
    for (const Region& region : regions) weights += region.weight;
    int r = static_cast<int>(random.below(uint64_t(weights)));
    injection.region = 0;
    while (r >= regions[injection.region].weight) r -= regions[injection.region++].weight;
    const Region& region = regions[injection.region];
    injection.cycle = region.from + int64_t(random.below(uint64_t(region.to - region.from)));

    // Half of the macro flips go to a word that is read before it is
    // written again, at a cycle between its last write and the read.
    // Uniform draws seldom meet a word that an event reads.
    const auto& aims = targets[injection.region][p];
    if (random.below(2) && !aims.empty()) {
      const Target& target = aims[random.below(aims.size())];
      const Flop& flop = table.flops[target.flop];
      injection.bits[0] = {target.flop, int64_t(target.addr) * flop.bits + int64_t(random.below(uint64_t(flop.bits)))};
      injection.cycle = target.from + int64_t(random.below(uint64_t(target.read - target.from + 1)));
      injection.aimed = true;
    }
    return injection;
  }

  std::string where(int64_t cycle) const {
    const int64_t t = cycle - c0;
    const int64_t x = t >= 0 ? t / kSlotCycles : -((-t + kSlotCycles - 1) / kSlotCycles);
    char text[64];
    snprintf(text, sizeof text, "crossing %" PRId64 " cycle %" PRId64, x, t - x * kSlotCycles);
    return text;
  }
};

// SELF-TEST
// Replays without a flip must give back the unflipped run, flips that no
// protection covers must show at the ports, and link words changed by hand
// must be counted as the rules say.
bool self_test(Campaign& campaign) {
  bool ok = true;
  auto report = [&](bool pass, const std::string& text) {
    std::printf("SELFTEST %s %s\n", pass ? "ok" : "FAIL", text.c_str());
    ok = ok && pass;
  };
  for (const Region& region : campaign.regions) {
    Injection none;
    none.cycle = (region.from + region.to) / 2;
    const Result result = campaign.run(none);
    const Difference difference = campaign.compare(result);
    std::string seen;
    if (!result.converged) seen += ", " + result.latent + " differs";
    if (result.slip_cycle >= 0) seen += ", " + result.slip + " at " + campaign.where(result.slip_cycle);
    if (result.busy_cycle >= 0) seen += ", " + result.busy + " at " + campaign.where(result.busy_cycle);
    if (result.ready_cycle >= 0) seen += ", hit_ready differs at " + campaign.where(result.ready_cycle);
    if (result.sda_cycle >= 0) seen += ", sda_oe differs at " + campaign.where(result.sda_cycle);
    if (difference.events() > 0) seen += ", " + std::to_string(difference.events()) + " events differ";
    if (result.delta != std::array<int64_t, kCounters>{}) seen += ", counters differ";
    if (result.error_set) seen += ", ERROR bits differ";
    report(seen.empty(), "replay without a flip in " + region.label + " matches the unflipped run" + seen);
  }

  const Region& traffic = campaign.regions.back();
  Injection ts;
  ts.cycle = traffic.from + 3;
  for (const Flop* copy : campaign.table.ts_copies)
    ts.bits.push_back({static_cast<size_t>(copy - campaign.table.flops.data()), 0});
  const Result moved = campaign.run(ts);
  report(moved.slip_cycle >= 0 && !judge(Kind::kTmr, Difference{}, true, false, false, false).empty(),
         "bit 0 flipped in all three ts copies moves ts (" + moved.slip + ")");

  // Two bits of a hit-memory word that is read make a double error, which
  // must show in an event. Up to 16 of the reads are tried.
  int pool = 0;
  while (std::string(kPools[pool].name) != "hit memory") pool++;
  const auto& aims = campaign.targets.back()[pool];
  int tried = 0;
  int spoiled = 0;
  for (size_t t = 0; t < aims.size() && tried < 16 && !spoiled; t += std::max<size_t>(1, aims.size() / 16), tried++) {
    const Flop& flop = campaign.table.flops[aims[t].flop];
    Injection twice;
    twice.cycle = aims[t].read;
    const int64_t word = int64_t(aims[t].addr) * flop.bits;
    twice.bits = {{aims[t].flop, word}, {aims[t].flop, word + 1}};
    spoiled += campaign.compare(campaign.run(twice)).events() > 0 ? 1 : 0;
  }
  report(spoiled > 0, "two bits flipped in a hit-memory word before it is read change an event (" +
                          std::to_string(tried) + " reads tried)");

  // An event with hits in the traffic region that stands alone, with nothing
  // after its trailer in that strobe and an idle strobe after it
  const auto& strobes = golden.strobes;
  auto idle_after = [](const Strobe& strobe, int from) {
    return std::all_of(strobe.words.begin() + from, strobe.words.end(), [](uint32_t w) { return w == kIdleWord; });
  };
  auto standalone = [&](size_t from, size_t* first, size_t* end) {
    for (size_t s = from; s + 2 < strobes.size(); s++) {
      if (strobes[s].cycle < traffic.from || word_kind(strobes[s].words[0]) != kWordHeader) continue;
      int last = -1;
      size_t e = s;
      for (; e + 1 < strobes.size() && last < 0; e++)
        for (int j = 0; j < kLinks && last < 0; j++)
          if (word_kind(strobes[e].words[j]) == kWordTrailer) last = j;
      e--;
      bool hits = false;
      for (size_t k = s; k <= e; k++)
        for (uint32_t word : strobes[k].words) hits = hits || word_kind(word) == kWordHit;
      if (hits && last >= 0 && e + 1 < strobes.size() && idle_after(strobes[e], last + 1) &&
          idle_after(strobes[e + 1], 0)) {
        *first = s;
        *end = e;
        return true;
      }
    }
    return false;
  };
  size_t s = 0;
  size_t e = 0;
  size_t s2 = 0;
  size_t e2 = 0;
  if (!standalone(0, &s, &e) || !standalone(e + 1, &s2, &e2)) {
    report(false, "two events in the traffic region for the planted differences");
    return false;
  }
  Result planted;
  planted.converged = true;
  planted.from = strobes[s].cycle;
  planted.to = strobes[e + 1].cycle + 1;
  planted.strobes.assign(strobes.begin() + s, strobes.begin() + e + 2);
  planted.strobes.front().words[0] ^= 1u << 12;
  const Difference changed = campaign.compare(planted);
  report(changed.events() == 1 && changed.moved == 0, "an event number changed on the links is one changed event");

  planted.strobes.assign(strobes.begin() + s, strobes.begin() + e + 2);
  bool split = false;
  for (Strobe& strobe : planted.strobes)
    for (uint32_t& word : strobe.words)
      if (!split && word_kind(word) == kWordHit) {
        word |= 1u << 30;
        split = true;
      }
  const Difference parts = campaign.compare(planted);
  report(split && parts.events() == 1 && parts.extra == 2 && parts.bare == 1,
         "a hit word turned into a trailer is one changed event");

  planted.strobes.assign(strobes.begin() + s, strobes.begin() + e + 2);
  for (Strobe& strobe : planted.strobes) strobe.words.fill(kIdleWord);
  const Difference dropped = campaign.compare(planted);
  report(dropped.lost == 1 && dropped.extra == 0, "an event replaced by IDLE words is one lost event");

  planted.strobes.assign(strobes.begin() + s, strobes.begin() + e + 2);
  for (size_t k = planted.strobes.size() - 1; k > 0; k--) planted.strobes[k].words = planted.strobes[k - 1].words;
  planted.strobes.front().words.fill(kIdleWord);
  const Difference late = campaign.compare(planted);
  report(late.events() == 0 && late.moved == 1 && late.delayed == 1 && judge(Kind::kDatapath, late, false, false, false, false).empty() &&
             !judge(Kind::kEcc, late, false, false, false, false).empty(),
         "an event sent one crossing late is one moved event, a miss for protected state only");

  // The first event changed and a later one a crossing late
  planted.to = strobes[e2 + 1].cycle + 1;
  planted.strobes.assign(strobes.begin() + s, strobes.begin() + e2 + 2);
  planted.strobes.front().words[0] ^= 1u << 12;
  for (size_t k = e2 + 1 - s; k > s2 - s; k--) planted.strobes[k].words = planted.strobes[k - 1].words;
  planted.strobes[s2 - s].words.fill(kIdleWord);
  const Difference both = campaign.compare(planted);
  report(both.events() == 1 && both.delayed == 1 && !judge(Kind::kDatapath, both, false, false, false, false).empty(),
         "an event changed and a later event sent late are a datapath miss");
  return ok;
}

int run_campaign(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    auto value = [&]() { return i + 1 < argc ? std::string(argv[++i]) : std::string(); };
    if (arg == "--stimulus") options.stimulus = value();
    else if (arg == "--flops") options.flops = value();
    else if (arg == "--seed") options.seed = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--flips") options.flips = std::atoi(value().c_str());
    else if (arg == "--jobs") options.jobs = std::max(1, std::atoi(value().c_str()));
    else if (arg == "--span") options.span = std::atoi(value().c_str());
    else if (arg == "--watch") options.watch = std::atoi(value().c_str());
    else if (arg[0] != '+') {
      std::printf("FAIL unknown option %s\n", arg.c_str());
      return 2;
    }
  }

  Stimulus stimulus;
  if (!build_stimulus(options, &stimulus)) {
    std::printf("FAIL the %s stimulus could not be built\n", options.stimulus.c_str());
    return 1;
  }
  const Plan& plan = stimulus.plans[0];

  // REGIONS
  // In crossings of the plan here, and in cycles once the first slot is known
  Campaign campaign;
  campaign.options = options;
  campaign.stream = options.stimulus == "reference" ? 0 : 0x4EA7ull << 32;
  campaign.regions.push_back({"first slot", -3, 4, 15});
  for (int64_t r : stimulus.resyncs)
    campaign.regions.push_back(
        {"RESYNC " + std::to_string(r), r - 4, r + 12, 25 / static_cast<int>(stimulus.resyncs.size())});
  const int64_t traffic = stimulus.first_trigger - 64;
  campaign.regions.push_back({"traffic " + std::to_string(traffic), traffic, traffic + options.span, 60});
  int64_t last = 0;
  for (const Region& region : campaign.regions) last = std::max(last, region.to);

  // The first slot comes at most reset_low + 40 cycles after the start
  Golden& g = golden;
  g.interval = int64_t(options.interval) * kSlotCycles;
  const int64_t lead = plan.reset_low + 40;
  const int64_t watch = int64_t(options.watch) * kSlotCycles + 2 * g.interval;
  g.record_end = ((lead + last * kSlotCycles + watch) / g.interval + 1) * g.interval;
  for (const Region& region : campaign.regions)
    g.keep.push_back(
        {std::max<int64_t>(0, region.from * kSlotCycles - g.interval), region.to * kSlotCycles + lead + watch});
  if (plan.crossings * kSlotCycles <= g.record_end + g.interval) {
    std::printf("FAIL the %s stimulus ends before the watch of its last region\n", options.stimulus.c_str());
    return 1;
  }

  // GOLDEN RUN
  // The harness checks the run against the reference model and prints its
  // verdict, and the recorder keeps inputs, outputs and checkpoints.
  Harness harness(stimulus.plans, "px_fi_" + options.stimulus, options.seed, argc, argv);
  std::string error;
  if (!g.top || !enumerate(*g.top->contextp(), options.flops, &campaign.table, &error)) {
    std::printf("FAIL %s\n", error.empty() ? "the model was not created" : error.c_str());
    return 1;
  }
  if (!find_ports(*g.top->contextp(), campaign.table, &g.ports, &error)) {
    std::printf("FAIL %s\n", error.c_str());
    return 1;
  }
  g.accesses.resize(g.ports.size());
  g.table = &campaign.table;
  g.recording = true;
  std::printf("GOLDEN begin\n");
  std::fflush(stdout);
  auto started = std::chrono::steady_clock::now();
  const bool golden_pass = harness.run();
  const double golden_seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  g.recording = false;
  std::printf("GOLDEN harness %s\n", golden_pass ? "PASS" : "FAIL");

  // The first out_strobe is in cycle 0 of crossing 1
  if (g.strobes.empty() || g.strobes[0].cycle < kSlotCycles) {
    std::printf("FAIL no out_strobe in the unflipped run\n");
    return 1;
  }
  campaign.c0 = g.strobes[0].cycle - kSlotCycles;
  if (g.outputs.size() <= size_t(campaign.c0 + 2 * kSlotCycles) || g.outputs[campaign.c0 + kSlotCycles].ts != 1) {
    std::printf("FAIL the first out_strobe does not fall in crossing 1\n");
    return 1;
  }
  for (Region& region : campaign.regions) {
    region.from = campaign.c0 + region.from * kSlotCycles;
    region.to = campaign.c0 + region.to * kSlotCycles;
    if (region.from < g.base || !kept(region.from - (region.from - g.base) % g.interval) ||
        region.to + watch > g.record_end ||
        !kept(region.to + int64_t(options.watch) * kSlotCycles)) {
      std::printf("FAIL the region %s is not covered by checkpoints\n", region.label.c_str());
      return 1;
    }
  }
  if (g.first_eval.size() != size_t(g.record_end + 2)) {
    std::printf("FAIL %zu of %" PRId64 " cycles recorded\n", g.first_eval.size(), g.record_end + 2);
    return 1;
  }
  find_open_events();
  campaign.find_targets();

  size_t saved = 0;
  size_t points = 0;
  for (const Checkpoint& point : g.checkpoints) {
    saved += point.state.size() + point.snap.size();
    points += point.state.empty() ? 0 : 1;
  }
  std::printf("golden run: %s stimulus, %zu cycles in %.1f s, first slot at cycle %" PRId64 ", %zu strobes, "
              "%zu checkpoints of %.1f MB\n",
              options.stimulus.c_str(), g.outputs.size(), golden_seconds, campaign.c0, g.strobes.size(), points,
              saved / 1e6);
  for (const Region& region : campaign.regions)
    std::printf("REGION %s|%s to %s|%d\n", region.label.c_str(), campaign.where(region.from).c_str(),
                campaign.where(region.to).c_str(), region.weight);
  for (int p = 0; p < kNumPools; p++)
    std::printf("POOL %s|%s|%" PRIu64 "|%zu|%d\n", kPools[p].name, kind_name(kPools[p].kind),
                campaign.table.pool_bits[p], campaign.table.pools[p].size(), kPools[p].weight);
  for (size_t r = 0; r < campaign.regions.size(); r++) {
    std::string counts;
    for (int p = 0; p < kNumPools; p++)
      if (!campaign.targets[r][p].empty())
        counts += std::string(counts.empty() ? "" : ", ") + kPools[p].name + " " +
                  std::to_string(campaign.targets[r][p].size());
    std::printf("READS %s|%s\n", campaign.regions[r].label.c_str(), counts.empty() ? "none" : counts.c_str());
  }
  for (const char* pool : {"hit memory", "BX table", "trigger queue"}) {
    int p = 0;
    while (std::string(kPools[p].name) != pool) p++;
    if (campaign.targets.back()[p].empty()) {
      std::printf("FAIL no %s word is read in the traffic region\n", pool);
      return 1;
    }
  }
  int excluded = 0;
  for (const Flop& flop : campaign.table.flops) excluded += flop.kind == Kind::kExcluded ? 1 : 0;
  std::printf("EXCLUDED %d variables present only for assertions\n", excluded);

  if (!self_test(campaign)) {
    std::printf("FAIL the self-test of the campaign\n");
    return 1;
  }
  std::fflush(stdout);

  // INJECTIONS
  // The workers fork after the unflipped run and share its checkpoints.
  std::vector<pid_t> workers;
  int worker = 0;
  for (; worker < options.jobs; worker++) {
    const pid_t pid = fork();
    if (pid < 0) {
      std::printf("FAIL cannot start worker %d\n", worker);
      return 1;
    }
    if (pid == 0) break;
    workers.push_back(pid);
  }
  if (worker == options.jobs) {
    bool ok = true;
    for (size_t w = 0; w < workers.size(); w++) {
      int status = 0;
      waitpid(workers[w], &status, 0);
      if (!WIFEXITED(status) || WEXITSTATUS(status) != 0) {
        std::printf("FAIL worker %zu ended abnormally (status 0x%X)\n", w, status);
        ok = false;
      }
    }
    return ok ? 0 : 1;
  }

  started = std::chrono::steady_clock::now();
  uint64_t flips = 0;
  uint64_t misses = 0;
  for (int index = worker; index < options.flips; index += options.jobs) {
    const Injection injection = campaign.draw(index);
    const Flop& flop = campaign.table.flops[injection.bits[0].first];
    const Result result = campaign.run(injection);
    const Difference difference = campaign.compare(result);
    const std::vector<std::string> found =
        judge(flop.kind, difference, result.slip_cycle >= 0, result.busy_cycle >= 0, result.error_set != 0,
              result.ready_cycle >= 0);
    std::string causes;
    for (const std::string& cause : found) causes += (causes.empty() ? "" : ", ") + cause;
    int64_t counted = 0;
    for (int i = kCntMemSingle; i <= kCntTmr + 5; i++) counted += std::max<int64_t>(result.delta[i], 0);
    const std::string bit = bit_name(flop, injection.bits[0].second);
    const Region& region = campaign.regions[injection.region];
    flips++;
    misses += causes.empty() ? 0 : 1;
    std::printf("FLIP %d|%s|%s|%s|%s|%s|%s|%d|%d|%d|%d|%d|%d|%d|%d|%d|%d|%" PRId64 "|%d\n", index,
                kind_name(flop.kind), flop.group.c_str(), region.label.c_str(), injection.aimed ? "read" : "uniform",
                bit.c_str(), campaign.where(injection.cycle).c_str(), difference.events(), difference.moved,
                difference.delayed,
                result.slip_cycle >= 0 ? 1 : 0, result.busy_cycle >= 0 ? 1 : 0, result.error_set ? 1 : 0,
                result.ready_cycle >= 0 ? 1 : 0, result.sda_cycle >= 0 ? 1 : 0,
                result.latent.empty() ? 0 : 1, result.converged ? 1 : 0, counted, causes.empty() ? 0 : 1);
    if (!causes.empty()) {
      std::string text = "MISS [" + causes + "] " + options.stimulus + ": " + bit + " (" + flop.group + ") at " +
                         campaign.where(injection.cycle) + ", " + region.label +
                         (injection.aimed ? ", a word read later;" : ";");
      if (difference.events() > 0)
        text += " golden: " + (difference.golden_text.empty() ? "no event" : difference.golden_text) +
                "; flipped: " + (difference.seen_text.empty() ? "no event" : difference.seen_text) + ";";
      if (difference.moved > 0) text += " moved: " + difference.moved_text + ";";
      if (result.slip_cycle >= 0)
        text += " " + result.slip + " (golden/flipped) at " + campaign.where(result.slip_cycle) + ";";
      if (result.busy_cycle >= 0)
        text += " " + result.busy + " (golden/flipped) at " + campaign.where(result.busy_cycle) + ";";
      if (result.ready_cycle >= 0) text += " hit_ready differs at " + campaign.where(result.ready_cycle) + ";";
      if (result.error_set) {
        char set[48];
        snprintf(set, sizeof set, " ERROR bits 0x%" PRIX64 " of the register copies set;", result.error_set);
        text += set;
      }
      text += " " + std::to_string(difference.lost) + " lost, " + std::to_string(difference.extra) + " extra (" +
              std::to_string(difference.bare) + " without a header), " + std::to_string(difference.moved) +
              " moved (" + std::to_string(difference.delayed) + " delayed)";
      if (!result.latent.empty()) text += "; " + result.latent + " still differs";
      std::printf("%s\n", text.c_str());
    }
    if (!result.latent.empty())
      std::printf("LATENT %s at %s: %s still differs after %" PRId64 " crossings%s\n", bit.c_str(),
                  campaign.where(injection.cycle).c_str(), result.latent.c_str(),
                  (result.to - injection.cycle) / kSlotCycles,
                  result.unread ? ", in a word not read before the end of the watch" : "");
    std::fflush(stdout);
  }
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  std::printf("RESULT worker %d flips %" PRIu64 " misses %" PRIu64 " seconds %.1f\n", worker, flips, misses, seconds);
  std::fflush(stdout);
  _exit(0);
}

}  // namespace pxfi

void px_fi_created(Vsl_px_top& top) { pxfi::golden.top = &top; }

void px_fi_before_eval(Vsl_px_top& top) { pxfi::record(top); }

int main(int argc, char** argv) { return pxfi::run_campaign(argc, argv); }
