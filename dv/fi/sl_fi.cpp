#include <algorithm>
#include <array>
#include <chrono>
#include <cinttypes>
#include <climits>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include <sys/wait.h>
#include <unistd.h>

#include "Vsl_top.h"
#include "sl_harness.h"
#include "sl_model.h"
#include "sl_setup.h"
#include "verilated.h"
#include "verilated_save.h"
#include "verilated_syms.h"

using namespace sl;

namespace {

// OPTIONS
struct Options {
  std::string flops = "build/fi/flops.txt";
  uint64_t seed = 1;
  int flips = 2000;
  int aimed = 0;  // aimed flips after the uniform ones
  int shard = 0;
  int shards = 1;
  int span = 1536;       // crossings in which flips land
  int interval = 8;      // crossings between checkpoints
  int window = 24;       // crossings watched after a flip
  int sram_window = 64;  // the scrubber needs a full sweep
  int extend = 128;      // further crossings allowed for the state to recover
  int jobs = 1;
  bool list = false;
  std::string stimulus = "idle";  // or "commit", "reset" or "restart"
};

// The reset stimulus opens its span this many crossings before the first
// slot, while rst_n is still low, and flips every synchronizer bit in every
// cycle of its first kReleaseCrossings crossings.
constexpr int kResetLead = 4;
constexpr int kReleaseCrossings = 8;

// The restart stimulus opens its span this many crossings before rst_n falls
// in mid-run.
constexpr int kRestartLead = 16;

// STIMULUS
struct Plan {
  Segment segment;
  int start = 0;  // first crossing of the campaign span
  int span = 0;
  CommitRecord commit;  // the commit inside the span
  int copy_bank = -1;   // bank rewritten by the copy after the switch
  std::vector<std::pair<int64_t, int64_t>> transfers;  // I2C ops in the span, start to landing, in cycles
  std::vector<Segment> after;  // segments after a reset in mid-run
  int span_end = -1;           // crossing of the last segment that ends the span, when there is one
};

int tail_crossings(const Options& options) {
  return std::max(options.window, options.sram_window) + options.extend + 2 * options.interval;
}

// On-time ORBIT_START codes in the last crossing of every orbit
void orbit_starts(Segment& seg, int from, int orbit_len) {
  Model preview = seg.preview();
  for (int x = from; x < seg.stim.crossings; x++) {
    if (preview.timebase(x).bx == orbit_len - 1) seg.set_fcmd(x, kFcmdOrbitStart);
  }
}

// Traffic as in use case 1 on a short orbit, with on-time ORBIT_START codes
// so that the fast-command path is busy during the span. Biases stay at
// their reset values because every I2C byte costs about 360 crossings.
bool build_plan(const Options& options, Plan* plan) {
  Segment& seg = plan->segment;
  const uint64_t seed = options.seed;
  const int latency = 12;
  const int align = 5;
  const int orbit_len = 64;

  Random random(seed * 7 + 3);
  for (int l = 0; l < kLinks; l++) {
    seg.stim.links[l].delay = random.range(0, align - 1);
    seg.stim.links[l].offset = random.range(0, 31);
    seg.stim.links[l].strobe_cycle = random.range(0, 10);
  }
  seg.stim.data = [seed](int s, int link) {
    uint32_t word = 0;
    for (int b = 0; b < 4; b++) word |= uint32_t(shower_code(seed, s, 4 * link + b, 5, 20)) << (8 * b);
    return word;
  };

  // Weights and configuration
  Weights weights;
  for (auto& tile : weights.conv)
    for (auto& filter : tile)
      for (auto& row : filter)
        for (auto& w : row) w = static_cast<int8_t>(random.range(-31, 31));
  for (auto& latent : weights.dense)
    for (auto& w : latent) w = static_cast<int8_t>(random.range(-31, 31));
  FrameConfig config;
  config.norm_scale = 7;
  config.conv_shift = 5;
  config.dense_shift = 7;
  config.threshold = 900;

  const int setup = 60;
  BackdoorWrite load;
  load.crossing = setup;
  load.bank = 1;
  auto words = bank_words(weights);
  for (int w = 0; w < kBankWords; w++) load.words.push_back({w, words[w]});
  seg.stim.backdoor.push_back(load);
  seg.write(setup, 0x0010,
            {static_cast<uint8_t>(latency), static_cast<uint8_t>(align), static_cast<uint8_t>(orbit_len),
             static_cast<uint8_t>(orbit_len >> 8), static_cast<uint8_t>(config.norm_scale),
             static_cast<uint8_t>(config.conv_shift), static_cast<uint8_t>(config.dense_shift)});
  seg.write(setup, 0x0018, le16(config.threshold));
  int commit = seg.write(setup, 0x0002, {0x01});
  const I2cOp& op = seg.i2c.ops()[commit];
  int landed = crossing_of(seg.i2c.bytes()[op.last_byte].fall[8] + kLandMargin);
  seg.set_fcmd(landed + 40, kFcmdOrbitStart);

  // Steady state, then counters and errors cleared
  Model preview = seg.preview();
  if (!preview.problems().empty() || preview.commits().empty() || preview.commits()[0].first < 0) return false;
  int steady = preview.commits()[0].first + 2 * orbit_len + 24;
  int clear = seg.write(steady, 0x0002, {0x06});
  plan->start = seg.op_done(clear) + 16;

  plan->span = options.span;
  if (options.stimulus == "reset") {
    plan->span = plan->start + kResetLead;
    plan->start = -kResetLead;
  }
  seg.stim.crossings = plan->start + plan->span + tail_crossings(options);
  orbit_starts(seg, std::max(steady, landed + 41), orbit_len);
  return true;
}

// Traffic with a loaded set, then rst_n asserted once in every cycle of the
// slot, in an order drawn from the seed. Between two resets a set is loaded
// with the reset values of the registers and a bare COMMIT, and its frames
// flow for a few crossings. After the last reset the whole set-up runs
// again. Every release must bring back frames that match the model, and the
// synchronizer flips go around the resets and releases.
bool build_restart_plan(const Options& options, Plan* plan) {
  Segment& seg = plan->segment;
  const uint64_t seed = options.seed;
  Random random(seed * 7 + 9);
  Setup setup;
  setup.latency = 12;
  setup.align = 5;
  setup.orbit_len = 64;
  setup.weights = random_weights(seed * 7 + 10);
  setup.config.norm_scale = 7;
  setup.config.conv_shift = 5;
  setup.config.dense_shift = 7;
  seg.stim.links = mixed_links(seed * 7 + 11, setup.align - 1);
  seg.stim.data = showers(seed * 7 + 12, 5, 20);
  int steady = standard_setup(seg, setup);
  if (steady < 0) return false;
  seg.stim.crossings = steady + random.range(0, setup.orbit_len - 1);
  plan->start = seg.stim.crossings - kRestartLead;

  std::array<int, kSlotCycles> phases{};
  for (int c = 0; c < kSlotCycles; c++) phases[c] = c;
  for (int c = kSlotCycles - 1; c > 0; c--) std::swap(phases[c], phases[random.next() % (c + 1)]);
  seg.end_cycle = phases[0];

  // Short runs on a bare commit, each ended by the next reset
  Setup bare;
  bare.registers = false;
  bare.orbit_len = 3564;
  for (int k = 1; k < kSlotCycles; k++) {
    Segment run;
    run.reset_low = random.range(12, 40);
    run.stim.links = seg.stim.links;
    run.stim.data = seg.stim.data;
    bare.weights = random_weights(seed * 7 + 20 + k);
    if (standard_setup(run, bare) < 0) return false;
    Model preview = run.preview();
    if (!preview.problems().empty() || preview.commits().empty() || preview.commits()[0].first < 0) return false;
    run.stim.crossings = preview.commits()[0].first + random.range(8, 40);
    run.end_cycle = phases[k];
    plan->after.push_back(run);
  }

  Segment again;
  again.reset_low = random.range(12, 40);
  again.stim.links = seg.stim.links;
  again.stim.data = seg.stim.data;
  setup.weights = random_weights(seed * 7 + 13);
  int steady_again = standard_setup(again, setup);
  if (steady_again < 0) return false;
  again.stim.crossings = steady_again + tail_crossings(options);
  plan->span_end = steady_again;
  plan->after.push_back(again);
  return true;
}

// A second set is committed inside the span. The shadow registers and the
// shadow bank are loaded before it, and the COMMIT write opens the span.
// A read of a shadow register runs through the reload window, and a
// shadow write follows once the commit has ended.
bool build_commit_plan(const Options& options, Plan* plan) {
  Segment& seg = plan->segment;
  const uint64_t seed = options.seed;
  Setup setup;
  setup.latency = 12;
  setup.align = 5;
  setup.orbit_len = 256;  // the landing of a write is uncertain by about 64 crossings
  setup.weights = random_weights(seed * 7 + 5);
  setup.config.norm_scale = 7;
  setup.config.conv_shift = 5;
  setup.config.dense_shift = 7;
  seg.stim.links = mixed_links(seed * 7 + 6, setup.align - 1);
  seg.stim.data = showers(seed * 7 + 7, 5, 20);
  int steady = standard_setup(seg, setup);
  if (steady < 0) return false;
  int landed = landing_hi(seg, static_cast<int>(seg.i2c.ops().size()) - 1);
  clear_all(seg, steady);
  int at = seg.op_done(static_cast<int>(seg.i2c.ops().size()) - 1);

  // New set
  Model preview = seg.preview();
  int shadow = preview.timebase(at).active_bank ? 0 : 1;
  backdoor_weights(seg, at, shadow, random_weights(seed * 7 + 8, 20, 25));
  Setup next = setup;
  next.latency = 13;
  next.align = 6;
  next.config.norm_scale = 8;
  next.config.conv_shift = 4;
  next.config.dense_shift = 6;
  write_config(seg, at, next);
  seg.write(0, 0x0018, le16(700));

  // Span: commit, read through the window, shadow write. The commit is
  // moved until the model knows which window it takes.
  CommitSearch search;
  search.span = setup.orbit_len;
  search.step = 3;
  search.commits = 2;
  search.follow = [](Segment& trial) { trial.read(0, 0x0010, 1); };
  int commit = -1;
  CommitRecord placed = place_commit(seg, crossing_of(seg.i2c.free_at()) + 1, search, &commit);
  if (commit < 0) return false;
  int read = commit + 1;
  plan->start = crossing_of(seg.i2c.ops()[commit].start);
  int write = seg.write(std::max(0, placed.pending_end_hi + 2), 0x0018, {0x55});
  plan->span = seg.op_done(write) + 2 - plan->start;
  seg.stim.crossings = plan->start + plan->span + tail_crossings(options);
  orbit_starts(seg, std::max(steady, landed + 41), setup.orbit_len);

  preview = seg.preview();
  if (!preview.problems().empty() || preview.commits().size() != 2) return false;
  plan->commit = preview.commits()[1];
  plan->copy_bank = preview.timebase(plan->commit.window - 1).active_bank ? 1 : 0;
  if (plan->commit.window < plan->start || plan->commit.first < 0 ||
      plan->commit.pending_end_hi >= plan->start + plan->span)
    return false;
  for (int op : {commit, read, write}) {
    const I2cOp& o = seg.i2c.ops()[op];
    plan->transfers.push_back({o.start, o.end + kLandMargin});
  }
  return true;
}

// FLOPS
enum class Kind { kTmr, kEcc, kRing, kDatapath, kExcluded };
const char* kind_name(Kind kind) {
  switch (kind) {
    case Kind::kTmr: return "triplicated";
    case Kind::kEcc: return "ecc";
    case Kind::kRing: return "ring";
    case Kind::kDatapath: return "datapath";
    default: return "excluded";
  }
}

struct Flop {
  std::string name;
  uint8_t* data = nullptr;
  int bits = 0;  // per element
  int elements = 1;
  int ent_size = 0;
  Kind kind = Kind::kDatapath;
  std::string group;  // class detail, for the tables
  std::string reason;
  int counter = -1;       // counter that must see the flip
  int counter_min = 1;
  int counter_max = 1;
  std::vector<std::pair<int, int>> allowed;  // single-copy flop: counters it may raise, and by how much
  bool event_register = false;  // single-copy event flop: one count on one counter
  bool weight_err = false;      // a frame it changes must carry WEIGHT_ERR
  bool free_state = false;      // allowed to differ from the unflipped run once the flip is handled
  uint64_t first_bit = 0;
  size_t offset = 0;
  int triplet = -1;
  int copy = -1;
};

const std::map<std::string, int> kUnitCounter = {{"u_timing", 0}, {"u_align", 1}, {"u_norm", 2}, {"u_mac", 3},
                                                 {"u_store", 4},  {"u_frame", 5}, {"u_slow", 6}};

// Store state that follows the scrubber's phase. A repair read or a scrub
// write-back moves the scrubber to another phase for good.
const char* const kScrubPhase[] = {
    "sl_top.u_store.u_scrub.",  // pointer, write-back slot and write-back word
    "sl_top.u_store.u_port.",   // address stage
    "sl_top.u_store.wdata_q",   // its write data
    "sl_top.u_store.u_sram.g_bank[0].u_data.rd_out",  // macro read registers
    "sl_top.u_store.u_sram.g_bank[1].u_data.rd_out",
    "sl_top.u_store.u_sram.u_check.rd_out",
    "sl_top.u_store.u_result.",  // data stage
    "sl_top.u_store.word_q",     // bus word, loaded from every read
};

// Holding registers loaded before every use
const char* const kLoadedBeforeUse[] = {
    "sl_top.u_store.rsp_q",                 // window response: loaded in the edge that enters WinDone
    "sl_top.u_store.u_loader.copy_word_q",  // copy word: loaded by every copy read before its write
};

// Counters a single-copy flop may raise, and by how much. Such a flop feeds
// every copy of a triplicated register alike and puts at most one wrong bit
// into one codeword, so counters 0 to 6 and 8 never count it. An event
// register flip is one false event on any counter.
struct Allowance {
  const char* scope;
  int counter;
  int most;
};
const Allowance kAllowances[] = {
    {"sl_top.u_store.u_sram.", kCntSramSingle, 1},  // macro read register, one read
    {"sl_top.u_store.wdata_q", kCntSramSingle, 4},  // written word, read as an SRAM flip is
    {"sl_top.u_store.u_loader.copy_word_q", kCntSramSingle, 4},
    {"sl_top.u_store.u_scrub.wb_word_q", kCntSramSingle, 4},
    {"sl_top.u_store.word_q", kCntRingRepair, 1},  // bus word, parity from the decoder
    {"sl_top.u_mac.repair_q", kCntRingRepair, 1},  // repair request
    {"sl_top.u_align.g_lane[", kCntAlignEcc, 1},   // buffer read port and checked entry
    {"sl_top.u_align.g_lane[", kCntStamp, 1},
    {"sl_top.u_align.rd_stamp_q", kCntStamp, 1},
    {"sl_top.u_frame.u_dline.", kCntDlineEcc, 1},
    {"sl_top.u_timing.u_hist.", kCntHistEcc, 2},
};

void classify(Flop& flop) {
  const std::string& n = flop.name;
  auto has = [&](const char* text) { return n.find(text) != std::string::npos; };
  auto starts = [&](const char* text) { return n.compare(0, std::strlen(text), text) == 0; };
  std::string leaf = n.substr(n.rfind('.') + 1);
  std::string unit;
  for (const auto& entry : kUnitCounter) {
    if (has(("sl_top." + entry.first + ".").c_str())) unit = entry.first;
  }

  if (leaf == "copy_q" && has(".g_copy[")) {
    flop.kind = Kind::kTmr;
    flop.group = "sl_tmr_reg copies";
    flop.counter = unit.empty() ? -1 : kUnitCounter.at(unit);
    flop.free_state = has("u_counters.u_count.");
  } else if (has("u_rst_gen.") && leaf == "sync_q") {
    flop.kind = Kind::kTmr;
    flop.group = "reset synchronizers";
    flop.counter_min = 0;
  } else if (leaf == "mem_q") {
    flop.kind = Kind::kEcc;
    if (unit == "u_align") {
      flop.group = "alignment buffers";
      flop.counter = kCntAlignEcc;
      flop.counter_min = 0;  // counted only when the entry is read before it is rewritten
    } else if (unit == "u_frame") {
      flop.group = "delay line";
      flop.counter = kCntDlineEcc;
      flop.counter_min = 0;
    } else if (unit == "u_timing") {
      flop.group = "crossing history";
      flop.counter = kCntHistEcc;
      flop.counter_min = 0;
      flop.counter_max = 2;  // two read ports
    } else {
      flop.group = "other flop arrays";
    }
  } else if (leaf == "mem" && has("u_sram.")) {
    flop.kind = Kind::kEcc;
    flop.group = "weight SRAM";
    flop.counter = kCntSramSingle;
    // Every read that meets the word before the scrubber writes it back
    // counts: the check, the loader, the copy and a repair can each read it.
    flop.counter_max = 4;
  } else if (leaf == "ring_q" && has("u_mac.g_ring[")) {
    flop.kind = Kind::kRing;
    flop.group = "weight rings";
    flop.counter = kCntRingRepair;
    flop.weight_err = true;
  } else {
    flop.kind = Kind::kDatapath;
    flop.group = unit.empty() ? "sl_top" : unit;
    for (const Allowance& allowance : kAllowances) {
      if (starts(allowance.scope)) flop.allowed.push_back({allowance.counter, allowance.most});
    }
    // Event registers
    flop.event_register = leaf == "evt_q" || leaf == "tmr_evt_q";
    // Bus word, parity from the decoder
    flop.weight_err = n == "sl_top.u_store.word_q";
  }
  for (const char* scope : kScrubPhase) {
    if (starts(scope)) flop.free_state = true;
  }
  for (const char* scope : kLoadedBeforeUse) {
    if (n == scope) flop.free_state = true;
  }
}

struct FlopTable {
  std::vector<Flop> flops;
  std::vector<size_t> injectable;  // indices of flops that take flips
  uint64_t total_bits = 0;
  size_t snapshot_bytes = 0;
};

// Every flop named in the list must be public in the model, so that an RTL
// change that the model build missed fails here rather than shrinking the list.
bool enumerate(VerilatedContext& context, const std::string& list, FlopTable* table, std::string* error) {
  const VerilatedScopeNameMap* scopes = context.scopeNameMap();
  if (!scopes) {
    *error = "no public scopes";
    return false;
  }
  std::map<std::string, const VerilatedScope*> scope_of;
  for (const auto& entry : *scopes) scope_of[entry.first] = entry.second;

  std::ifstream in(list);
  if (!in) {
    *error = "cannot read the flop list " + list;
    return false;
  }
  std::string path;
  std::string module;
  std::string tag;
  while (in >> path >> module >> tag) {
    size_t dot = path.rfind('.');
    auto scope = scope_of.find("TOP." + path.substr(0, dot));
    const VerilatedVarNameMap* vars = scope == scope_of.end() ? nullptr : scope->second->varsp();
    auto var = vars ? vars->find(path.substr(dot + 1).c_str()) : VerilatedVarNameMap::const_iterator();
    if (tag == "test") {
      Flop flop;
      flop.name = path;
      flop.kind = Kind::kExcluded;
      bool made = path.find("._V") != std::string::npos || path.find(".__V") != std::string::npos;
      flop.reason = made ? "assertion history made by the simulator, test only"
                         : "testbench reference for an assertion, absent with SYNTHESIS";
      table->flops.push_back(flop);
      continue;
    }
    if (!vars || var == vars->end()) {
      *error = "flop " + path + " is not public in the model";
      return false;
    }
    const VerilatedVar& v = var->second;
    Flop flop;
    flop.name = path;
    flop.data = static_cast<uint8_t*>(v.datap());
    flop.bits = v.entBits();
    for (int d = 0; d < v.udims(); d++) flop.elements *= v.elements(d + 1);
    flop.ent_size = static_cast<int>(v.totalSize() / flop.elements);
    if (!flop.data || flop.bits <= 0 || flop.ent_size * 8 < flop.bits) {
      *error = "unexpected layout of " + flop.name;
      return false;
    }
    classify(flop);
    table->flops.push_back(flop);
  }
  std::sort(table->flops.begin(), table->flops.end(), [](const Flop& a, const Flop& b) { return a.name < b.name; });
  for (size_t i = 0; i < table->flops.size(); i++) {
    Flop& flop = table->flops[i];
    flop.offset = table->snapshot_bytes;
    table->snapshot_bytes += size_t(flop.ent_size) * flop.elements;
    if (flop.kind == Kind::kExcluded) continue;
    flop.first_bit = table->total_bits;
    table->total_bits += uint64_t(flop.bits) * flop.elements;
    table->injectable.push_back(i);
  }
  if (table->injectable.empty()) {
    *error = "the flop list is empty";
    return false;
  }
  return true;
}

void snapshot(const FlopTable& table, std::vector<uint8_t>* out) {
  out->resize(table.snapshot_bytes);
  for (const Flop& flop : table.flops) {
    if (flop.data) std::memcpy(out->data() + flop.offset, flop.data, size_t(flop.ent_size) * flop.elements);
  }
}

bool bit_of(const uint8_t* base, const Flop& flop, int element, int bit) {
  return (base[size_t(element) * flop.ent_size + bit / 8] >> (bit % 8)) & 1;
}

// First differing bit of a flop between two snapshots, or -1
int64_t first_difference(const Flop& flop, const std::vector<uint8_t>& a, const std::vector<uint8_t>& b) {
  const uint8_t* pa = a.data() + flop.offset;
  const uint8_t* pb = b.data() + flop.offset;
  if (std::memcmp(pa, pb, size_t(flop.ent_size) * flop.elements) == 0) return -1;
  for (int e = 0; e < flop.elements; e++) {
    for (int bit = 0; bit < flop.bits; bit++) {
      if (bit_of(pa, flop, e, bit) != bit_of(pb, flop, e, bit)) return int64_t(e) * flop.bits + bit;
    }
  }
  return -1;
}

std::string bit_name(const Flop& flop, int64_t index) {
  char text[64];
  if (flop.elements > 1)
    snprintf(text, sizeof text, "[%" PRId64 "][%" PRId64 "]", index / flop.bits, index % flop.bits);
  else
    snprintf(text, sizeof text, "[%" PRId64 "]", index);
  return flop.name + text;
}

// UPSET COUNTERS
struct CounterView {
  const Flop* copies[3] = {nullptr, nullptr, nullptr};
  bool ok() const { return copies[0] && copies[1] && copies[2]; }
  std::array<uint32_t, kCounters> read(const std::vector<uint8_t>& snap) const {
    std::array<uint32_t, kCounters> value{};
    for (int i = 0; i < kCounters; i++) {
      for (int bit = 0; bit < 16; bit++) {
        int votes = 0;
        for (const Flop* copy : copies) votes += bit_of(snap.data() + copy->offset, *copy, 0, 16 * i + bit);
        if (votes >= 2) value[i] |= 1u << bit;
      }
    }
    return value;
  }
};

// TRIPLICATED REGISTERS
struct Triplet {
  std::string name;
  const Flop* copies[3] = {nullptr, nullptr, nullptr};
  int counter = -1;  // counter of its unit
  size_t bytes = 0;
  bool config = false;  // register-file register, checked after I2C writes
};

bool find_triplets(FlopTable& table, std::vector<Triplet>* triplets, std::string* error) {
  std::map<std::string, int> index;
  for (Flop& flop : table.flops) {
    if (flop.kind != Kind::kTmr || flop.group != "sl_tmr_reg copies") continue;
    size_t at = flop.name.rfind(".g_copy[");
    std::string name = flop.name.substr(0, at);
    auto it = index.find(name);
    if (it == index.end()) {
      it = index.emplace(name, static_cast<int>(triplets->size())).first;
      triplets->emplace_back();
      triplets->back().name = name;
      triplets->back().counter = flop.counter;
      triplets->back().bytes = size_t(flop.ent_size) * flop.elements;
      triplets->back().config = name.find("sl_top.u_slow.u_regfile.") == 0;
    }
    flop.triplet = it->second;
    flop.copy = flop.name[at + 8] - '0';
    if (flop.copy < 0 || flop.copy > 2) {
      *error = "unexpected copy scope in " + flop.name;
      return false;
    }
    (*triplets)[it->second].copies[flop.copy] = &flop;
  }
  for (const Triplet& triplet : *triplets) {
    if (!triplet.copies[0] || !triplet.copies[1] || !triplet.copies[2] || triplet.counter < 0) {
      *error = "triplicated register " + triplet.name + " is incomplete or outside a unit";
      return false;
    }
  }
  return true;
}

// Copies that disagree alone with the other two, one bit per copy
void lone_copies(const std::vector<Triplet>& triplets, std::vector<uint8_t>* lone) {
  for (size_t i = 0; i < triplets.size(); i++) {
    const Triplet& triplet = triplets[i];
    const uint8_t* a = triplet.copies[0]->data;
    const uint8_t* b = triplet.copies[1]->data;
    const uint8_t* c = triplet.copies[2]->data;
    if (std::memcmp(a, b, triplet.bytes) == 0 && std::memcmp(b, c, triplet.bytes) == 0) continue;
    for (size_t j = 0; j < triplet.bytes; j++) {
      if ((a[j] ^ b[j]) & (a[j] ^ c[j])) (*lone)[i] |= 1;
      if ((b[j] ^ a[j]) & (b[j] ^ c[j])) (*lone)[i] |= 2;
      if ((c[j] ^ a[j]) & (c[j] ^ b[j])) (*lone)[i] |= 4;
    }
  }
}

// First register-file bit that differs after the vote, or an empty string
std::string config_difference(const std::vector<Triplet>& triplets, const std::vector<Flop>& flops,
                              const std::vector<uint8_t>& seen, const std::vector<uint8_t>& golden) {
  auto voted = [](const std::vector<uint8_t>& snap, const Triplet& triplet, size_t j) {
    uint8_t a = snap[triplet.copies[0]->offset + j];
    uint8_t b = snap[triplet.copies[1]->offset + j];
    uint8_t c = snap[triplet.copies[2]->offset + j];
    return static_cast<uint8_t>((a & b) | (a & c) | (b & c));
  };
  for (const Triplet& triplet : triplets) {
    if (!triplet.config) continue;
    for (size_t j = 0; j < triplet.bytes; j++) {
      uint8_t diff = voted(seen, triplet, j) ^ voted(golden, triplet, j);
      if (diff) return triplet.name + " byte " + std::to_string(j);
    }
  }
  for (const Flop& flop : flops) {
    if (flop.kind == Kind::kExcluded || flop.triplet >= 0 || flop.name.find("sl_top.u_slow.u_regfile.") != 0) continue;
    int64_t d = first_difference(flop, seen, golden);
    if (d >= 0) return bit_name(flop, d);
  }
  return "";
}

// GOLDEN RUN
struct Inputs {
  std::array<uint32_t, kLinks> link_data;
  uint16_t link_valid;
  uint8_t fcmd;
  uint8_t pins;  // rst_n, bx_marker, scl_i, sda_i, i2c_addr
};

struct Golden {
  std::vector<Inputs> inputs;
  std::vector<uint8_t> outputs;  // out_strobe, sda_oe
  std::vector<FrameWords> frames;  // out_data in cycle 0, per crossing
  std::vector<int> frame_at;       // per cycle, the frame taken in it or -1
  std::vector<int64_t> segment_c0;  // cycle 0 of crossing 0 of every segment after the first
  std::vector<std::vector<uint8_t>> states;
  std::vector<std::vector<uint8_t>> snaps;
};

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
    size_t keep = m_endp - m_cp;
    std::memmove(m_bufp, m_cp, keep);
    m_cp = m_bufp;
    m_endp = m_bufp + keep;
    size_t room = bufferSize() - keep;
    size_t count = std::min(room, in_.size() - position_);
    std::memcpy(m_endp, in_.data() + position_, count);
    position_ += count;
    m_endp += count;
  }

 private:
  const std::vector<uint8_t>& in_;
  size_t position_ = 0;
};

Inputs capture_inputs(const Vsl_top& top) {
  Inputs in;
  for (int l = 0; l < kLinks; l++) in.link_data[l] = top.link_data[l];
  in.link_valid = static_cast<uint16_t>(top.link_valid);
  in.fcmd = top.fcmd;
  in.pins = static_cast<uint8_t>((top.rst_n & 1) | (top.bx_marker & 1) << 1 | (top.scl_i & 1) << 2 |
                                 (top.sda_i & 1) << 3 | (top.i2c_addr & 7) << 4);
  return in;
}

void apply_inputs(Vsl_top& top, const Inputs& in, bool golden_oe) {
  for (int l = 0; l < kLinks; l++) top.link_data[l] = in.link_data[l];
  top.link_valid = in.link_valid;
  top.fcmd = in.fcmd;
  top.rst_n = in.pins & 1;
  top.bx_marker = (in.pins >> 1) & 1;
  top.scl_i = (in.pins >> 2) & 1;
  // The controller level is recovered from the recorded pin and the open drain
  bool controller = ((in.pins >> 3) & 1) || golden_oe;
  top.sda_i = controller && !top.sda_oe;
  top.i2c_addr = (in.pins >> 4) & 7;
}

void clock(Vsl_top& top, VerilatedContext& context) {
  top.clk = 0;
  top.eval();
  context.timeInc(1);
  top.clk = 1;
  top.eval();
  context.timeInc(1);
}

// INJECTION
struct Injection {
  int index = 0;
  size_t flop = 0;
  int64_t bit = 0;
  int64_t cycle = 0;  // campaign cycle, 0 is cycle 0 of the first span crossing
  int aim = -1;       // aimed group, or -1 for a uniform draw
  // Write-back flips need a corrected error, planted before the scrub read
  bool planted = false;
  size_t plant_flop = 0;
  int64_t plant_bit = 0;
  int64_t plant_cycle = 0;
};

struct Outcome {
  std::vector<std::pair<int, FrameWords>> spoiled;  // span crossing and the frame seen
  bool strobe_slip = false;
  bool sda_disturbed = false;
  bool weight_err_ok = true;
  std::string latent;   // state left wrong at the end of the watch with no repair under way
  std::string pending;  // state left wrong that a counter reports and the design repairs by itself
  bool live = true;     // aimed flop found in use in the flipped cycle
  int crossings = 0;  // watched after the flip
  std::array<int64_t, kCounters> delta{};
  std::vector<uint8_t> lone;  // per triplet, copies seen disagreeing alone
  std::string config;         // register-file difference at the end of the watch
};

std::string frame_difference(const Frame& golden, const Frame& seen) {
  std::string text;
  if (golden.tag != seen.tag) text += " tag";
  if (golden.status != seen.status)
    text += " status " + status_names(golden.status) + "->" + status_names(seen.status);
  if (golden.anomaly != seen.anomaly) text += " anomaly";
  for (int g = 0; g < kLatent; g++) {
    if (golden.latent[g] != seen.latent[g]) {
      text += " latent";
      break;
    }
  }
  if (golden.energy != seen.energy) text += " energy";
  if (golden.crc != seen.crc) text += " crc";
  return text;
}

// TARGETS
// Registers and times that the commit stimulus is meant to reach, in
// segment cycles
struct Area {
  std::string label;
  std::vector<std::string> scopes;
  std::vector<std::pair<int64_t, int64_t>> times;
  std::vector<size_t> flops;  // injectable flops in the scopes
  uint64_t bits = 0;
  bool holds(const std::string& name, int64_t cycle) const {
    bool inside = false;
    for (const auto& [from, to] : times) inside = inside || (cycle >= from && cycle < to);
    if (!inside) return false;
    for (const std::string& scope : scopes) {
      if (name.compare(0, scope.size(), scope) == 0) return true;
    }
    return false;
  }
};

std::vector<Area> target_areas(const Plan& plan) {
  std::vector<Area> areas;
  if (plan.commit.first < 0) return areas;
  const CommitRecord& rec = plan.commit;
  auto cycles = [](int first, int last) { return std::make_pair(int64_t(first) * kSlotCycles, int64_t(last + 1) * kSlotCycles); };
  areas.push_back({"commit state, commit pending",
                   {"sl_top.u_timing.u_commit.", "sl_top.u_slow.u_regfile.u_commit.", "sl_top.u_slow.u_regfile.u_ctrl.",
                    "sl_top.u_slow.u_regfile.u_error."},
                   {cycles(rec.landed_lo, rec.pending_end_hi)}});
  areas.push_back({"loader and weight bus, loading",
                   {"sl_top.u_store.u_loader.", "sl_top.u_store.u_bus.", "sl_top.u_store.u_port.", "sl_top.u_store.u_win."},
                   {cycles(rec.window, rec.load_done)}});
  areas.push_back({"weight rings, loading", {"sl_top.u_mac.g_ring["}, {cycles(rec.window, rec.load_done)}});
  areas.push_back({"active configuration, switch",
                   {"sl_top.u_timing.u_commit.u_tcfg.", "sl_top.u_frame.u_active.", "sl_top.u_frame.u_switch.",
                    "sl_top.u_mac.u_cfg.", "sl_top.u_mac.u_switch.", "sl_top.u_norm.u_scale.", "sl_top.u_store.u_active."},
                   {cycles(rec.boundary - 2, rec.first + 1)}});
  areas.push_back({"I2C target, transfers", {"sl_top.u_slow.u_i2c.u_target."}, plan.transfers});
  areas.push_back({"I2C filters and register file, transfers",
                   {"sl_top.u_slow.u_i2c.g_chain[", "sl_top.u_slow.u_regfile."},
                   plan.transfers});
  return areas;
}

// STORE TRACE
// The field positions follow the packed port, result, loader, bus and
// scrubber structs of the weight store, so their widths are checked.
enum StoreOp { kOpLoad = 2, kOpRepair = 3, kOpCheck = 4, kOpCopyRead = 5, kOpScrubRead = 9 };
constexpr int kEngCopyWrite = 7;
constexpr int kSramAw = 9;

struct Voted {
  const Flop* copies[3] = {nullptr, nullptr, nullptr};
  uint32_t field(int lo, int width) const {
    uint32_t value = 0;
    for (int b = 0; b < width; b++) {
      int votes = 0;
      for (const Flop* copy : copies) votes += bit_of(copy->data, *copy, 0, lo + b);
      if (votes >= 2) value |= 1u << b;
    }
    return value;
  }
};

struct StoreTrace {
  Voted result;  // {op[4], group[5], last, addr[9]}
  Voted port;    // {ce, we, addr[9], op[4], group[5], last}
  Voted eng;     // {state[3], count[9], progress[11][5]}
  Voted bus;     // {valid, group[5]}
  Voted scrub;   // {pointer[9], wb_valid, wb_addr[9]}

  struct Cycle {
    uint16_t addr;  // data-stage address
    uint8_t op;     // data-stage operation
    uint8_t eng;    // loader state
    bool bus_valid;
    uint8_t bus_group;
    bool port_write;
  };
  std::vector<Cycle> cycles;

  bool set_up(const std::vector<Flop>& flops, std::string* error) {
    const std::pair<Voted*, std::string> wanted[] = {{&result, "sl_top.u_store.u_result"},
                                                     {&port, "sl_top.u_store.u_port"},
                                                     {&eng, "sl_top.u_store.u_loader.u_eng"},
                                                     {&bus, "sl_top.u_store.u_bus"},
                                                     {&scrub, "sl_top.u_store.u_scrub.u_scrub"}};
    const int widths[] = {4 + 5 + 1 + kSramAw, 2 + kSramAw + 4 + 5 + 1, 3 + kSramAw + 11 * 5, 1 + 5, 2 * kSramAw + 1};
    for (int w = 0; w < 5; w++) {
      for (int k = 0; k < 3; k++) {
        std::string name = wanted[w].second + ".g_copy[" + std::to_string(k) + "].copy_q";
        for (const Flop& flop : flops) {
          if (flop.name == name) wanted[w].first->copies[k] = &flop;
        }
        const Flop* copy = wanted[w].first->copies[k];
        if (!copy) {
          *error = "store trace: " + name + " is missing";
          return false;
        }
        if (copy->bits != widths[w] || copy->elements != 1) {
          *error = "store trace: " + name + " has " + std::to_string(copy->bits) + " bits, " +
                   std::to_string(widths[w]) + " expected; update the field positions in sl_fi.cpp";
          return false;
        }
      }
    }
    return true;
  }

  void record() {
    Cycle c;
    c.addr = static_cast<uint16_t>(result.field(0, kSramAw));
    c.op = static_cast<uint8_t>(result.field(kSramAw + 6, 4));
    c.eng = static_cast<uint8_t>(eng.field(kSramAw + 11 * 5, 3));
    c.bus_valid = bus.field(5, 1);
    c.bus_group = static_cast<uint8_t>(bus.field(0, 5));
    c.port_write = port.field(2 + kSramAw + 4 + 5 + 1 - 2, 2) == 3;
    cycles.push_back(c);
  }
  bool wb_pending() const { return scrub.field(kSramAw, 1); }
  bool port_write_now() const { return port.field(2 + kSramAw + 4 + 5 + 1 - 2, 2) == 3; }
};

// AIMED FLIPS
enum class Live { kAlways, kWbPending, kPortWrite };

struct AimGroup {
  std::string label;
  std::vector<std::pair<size_t, int64_t>> bits;  // flop and bit
  std::vector<int> bit_bank;  // SRAM macro read registers: bank of the data macro, -1 for the check bits
  std::vector<int64_t> cycles;  // campaign cycles; each draw takes one and adds an offset
  int offset_lo = 0;
  int offset_hi = 0;
  bool plant = false;  // plant a single error in the word that the scrub read of the cycle meets
  bool bus_lanes = false;  // bus word: only the lanes of the group on the bus are in use
  Live live = Live::kAlways;
  int expect_counter = -1;  // a flip in use must be counted here at least once
};

struct Campaign {
  Options options;
  FlopTable table;
  Golden golden;
  CounterView counters;
  std::vector<Triplet> triplets;
  Vsl_top* top = nullptr;
  VerilatedContext* context = nullptr;
  int start = 0;
  int64_t span_cycles = 0;
  int64_t origin = 0;  // segment cycle of campaign cycle 0
  std::vector<Area> areas;
  std::vector<std::pair<int64_t, int64_t>> transfers;  // campaign cycles
  int64_t commit_start = -1;  // campaign cycles from the commit landing to the end of pending
  int64_t commit_end = -1;
  int64_t load_first = -1;  // campaign cycles of the reload, window to loader done
  int64_t load_end = -1;
  int copy_bank = -1;
  std::vector<std::pair<size_t, int64_t>> sync_bits;  // reset stimulus: flop and bit of every synchronizer bit
  int64_t window_from = 0;  // first cycle of the release window
  std::vector<std::pair<int64_t, int64_t>> falls;  // restart stimulus: cycles around every fall of rst_n

  StoreTrace trace;
  std::vector<AimGroup> aims;
  std::vector<int> ring_lanes;  // lanes of every weight group

  // Backdoor weight loads inside the replayed cycles, by campaign cycle
  std::map<int64_t, std::vector<const BackdoorWrite*>> backdoor;
  uint64_t* sram_data[2] = {nullptr, nullptr};
  uint8_t* sram_check = nullptr;
  const Flop* sram_flop[2] = {nullptr, nullptr};
  const Flop* check_flop = nullptr;

  // The harness writes backdoor loads straight into the SRAM arrays, so a
  // replay that passes one must write it again.
  void replay_backdoor(int64_t cycle) {
    auto at = backdoor.find(cycle);
    if (at == backdoor.end()) return;
    for (const BackdoorWrite* write : at->second) {
      for (const auto& word : write->words) {
        sram_data[write->bank][word.first] = word.second;
        sram_check[write->bank * 256 + word.first] = secded72_check_byte(secded72_encode(word.second));
      }
    }
  }

  int64_t release_cycles() const { return int64_t(kReleaseCrossings) * kSlotCycles; }

  // An SRAM flip from one sweep before the commit to its end
  bool delays_scrub(int64_t cycle) const {
    return cycle >= commit_start - int64_t(options.sram_window) * kSlotCycles && cycle < commit_end;
  }

  // SRAM bank of a flip, or -1
  int bank_of(const Flop& flop, int64_t bit) const {
    if (flop.group != "weight SRAM") return -1;
    if (flop.name.find("u_check.") != std::string::npos) return static_cast<int>(bit / flop.bits) / 256;
    size_t at = flop.name.find("g_bank[");
    return at == std::string::npos ? -1 : flop.name[at + 7] - '0';
  }

  int64_t checkpoint_cycle(size_t k) const { return int64_t(k) * options.interval * kSlotCycles; }

  // The commit stimulus draws from another stream, and half of its flips
  // go to one of its target areas, which hold few bits for a short time.
  Injection draw(int index) const {
    uint64_t stream = options.stimulus == "idle" ? 0 : 0xC0117ull << 32;
    if (options.stimulus == "reset") stream = 0x5E5E7ull << 32;
    Random random(mix(options.seed * 1000003ull + uint64_t(index) + stream));
    Injection injection;
    injection.index = index;
    if (index >= options.flips) return draw_aimed(index, random);

    // Reset stimulus: every synchronizer bit in every cycle of the release
    // window, in that order, then random bits and cycles after it. In the
    // restart stimulus every second one of these lands next to a fall of rst_n.
    if (!sync_bits.empty()) {
      const int64_t bits = static_cast<int64_t>(sync_bits.size());
      const int64_t window = release_cycles();
      const int64_t pick = index < bits * window ? index % bits : int64_t(random.next() % uint64_t(bits));
      injection.flop = sync_bits[size_t(pick)].first;
      injection.bit = sync_bits[size_t(pick)].second;
      int64_t cycle = int64_t(random.next() % uint64_t(span_cycles - window));
      if (cycle >= window_from) cycle += window;
      if (!falls.empty() && index % 2) {
        const auto& fall = falls[random.next() % falls.size()];
        cycle = fall.first + int64_t(random.next() % uint64_t(fall.second - fall.first));
      }
      injection.cycle = index < bits * window ? window_from + index / bits : cycle;
      return injection;
    }
    if (!areas.empty() && random.next() % 2) {
      const Area& area = areas[random.next() % areas.size()];
      uint64_t bit = random.next() % area.bits;
      for (size_t f : area.flops) {
        const Flop& flop = table.flops[f];
        uint64_t bits = uint64_t(flop.bits) * flop.elements;
        if (bit < bits) {
          injection.flop = f;
          injection.bit = int64_t(bit);
          break;
        }
        bit -= bits;
      }
      int64_t length = 0;
      for (const auto& [from, to] : area.times) length += std::max<int64_t>(to - from, 0);
      int64_t offset = int64_t(random.next() % uint64_t(length));
      for (const auto& [from, to] : area.times) {
        if (to <= from) continue;
        if (offset < to - from) {
          injection.cycle = from + offset - origin;
          break;
        }
        offset -= to - from;
      }
      return injection;
    }
    uint64_t bit = random.next() % table.total_bits;
    auto it = std::upper_bound(table.injectable.begin(), table.injectable.end(), bit,
                               [&](uint64_t b, size_t f) { return b < table.flops[f].first_bit; });
    injection.flop = *(it - 1);
    injection.bit = int64_t(bit - table.flops[injection.flop].first_bit);
    injection.cycle = int64_t(random.next() % uint64_t(span_cycles));
    return injection;
  }

  // Round the groups in turn
  Injection draw_aimed(int index, Random& random) const {
    Injection injection;
    injection.index = index;
    injection.aim = (index - options.flips) % static_cast<int>(aims.size());
    const AimGroup& aim = aims[size_t(injection.aim)];
    int64_t base = aim.cycles[random.next() % aim.cycles.size()];
    injection.cycle = base + aim.offset_lo + int64_t(random.next() % uint64_t(aim.offset_hi - aim.offset_lo + 1));
    const StoreTrace::Cycle* at = base < int64_t(trace.cycles.size()) ? &trace.cycles[size_t(base)] : nullptr;
    size_t pick = random.next() % aim.bits.size();
    if (!aim.bit_bank.empty()) {
      // Check bits and the data macro of the address's bank
      int bank = at ? at->addr >> 8 : -1;
      std::vector<size_t> used;
      for (size_t i = 0; i < aim.bits.size(); i++) {
        if (aim.bit_bank[i] < 0 || aim.bit_bank[i] == bank) used.push_back(i);
      }
      pick = used[random.next() % used.size()];
    }
    if (aim.bus_lanes && at && at->bus_group < ring_lanes.size()) {
      // The last group has fewer lanes than a bus word carries
      std::vector<size_t> used;
      for (size_t i = 0; i < aim.bits.size(); i++) {
        if (aim.bits[i].second / 7 < ring_lanes[at->bus_group]) used.push_back(i);
      }
      if (!used.empty()) pick = used[random.next() % used.size()];
    }
    injection.flop = aim.bits[pick].first;
    injection.bit = aim.bits[pick].second;
    if (aim.plant && at) {
      int address = at->addr;
      int bit = static_cast<int>(random.next() % 72);
      injection.planted = true;
      injection.plant_cycle = base - 1;  // the macro reads the word at the end of the address stage
      if (bit < 64) {
        injection.plant_flop = size_t(sram_flop[address >> 8] - table.flops.data());
        injection.plant_bit = int64_t(address & 0xFF) * 64 + bit;
      } else {
        injection.plant_flop = size_t(check_flop - table.flops.data());
        injection.plant_bit = int64_t(address) * 8 + (bit - 64);
      }
    }
    return injection;
  }

  void flip_bit(size_t index, int64_t at) {
    const Flop& flop = table.flops[index];
    int element = static_cast<int>(at / flop.bits);
    int bit = static_cast<int>(at % flop.bits);
    flop.data[size_t(element) * flop.ent_size + bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
  }
  void flip(const Injection& injection) { flip_bit(injection.flop, injection.bit); }

  // An SRAM single error and a ring word with bad parity are repaired and
  // counted later, so they are pending. Any other difference is latent.
  void judge_state(const std::vector<uint8_t>& seen, const std::vector<uint8_t>& gold, Outcome* outcome) const {
    char text[160];
    auto note = [](std::string* where, const std::string& what) {
      if (where->empty()) *where = what;
    };
    for (const Flop& f : table.flops) {
      if (f.free_state || f.kind == Kind::kExcluded) continue;
      if (first_difference(f, seen, gold) < 0) continue;
      if (&f == check_flop || &f == sram_flop[0] || &f == sram_flop[1]) {
        for (int address = 0; address < 512; address++) {
          const Flop& data = *sram_flop[address >> 8];
          uint64_t d_seen = 0;
          uint64_t d_gold = 0;
          std::memcpy(&d_seen, seen.data() + data.offset + size_t(address & 0xFF) * 8, 8);
          std::memcpy(&d_gold, gold.data() + data.offset + size_t(address & 0xFF) * 8, 8);
          uint8_t c_seen = seen[check_flop->offset + size_t(address)];
          uint8_t c_gold = gold[check_flop->offset + size_t(address)];
          if (d_seen == d_gold && c_seen == c_gold) continue;
          uint8_t clean = secded72_check_byte(secded72_encode(d_gold));
          int off = __builtin_popcountll(d_seen ^ d_gold) + __builtin_popcount(uint8_t(c_seen ^ clean));
          bool codeword = c_seen == secded72_check_byte(secded72_encode(d_seen));
          snprintf(text, sizeof text, "SRAM word 0x%03X %d bit%s off the unflipped codeword%s", address, off,
                   off == 1 ? "" : "s", off > 1 && codeword ? ", itself a clean codeword" : "");
          note(off == 1 ? &outcome->pending : &outcome->latent, text);
        }
        continue;
      }
      if (f.kind == Kind::kRing) {
        const uint8_t* a = seen.data() + f.offset;
        const uint8_t* b = gold.data() + f.offset;
        for (int word = 0; word < f.bits / 7; word++) {
          int s_word = 0;
          int g_word = 0;
          for (int bit = 0; bit < 7; bit++) {
            s_word |= bit_of(a, f, 0, 7 * word + bit) << bit;
            g_word |= bit_of(b, f, 0, 7 * word + bit) << bit;
          }
          if (s_word == g_word) continue;
          bool odd = __builtin_popcount(unsigned(s_word)) & 1;
          snprintf(text, sizeof text, "%s word %d (lane %d, depth %d) %s parity", f.name.c_str(), word,
                   word / kMacCycles, word % kMacCycles, odd ? "with bad" : "with good");
          note(odd ? &outcome->pending : &outcome->latent, text);
        }
        continue;
      }
      note(&outcome->latent, bit_name(f, first_difference(f, seen, gold)));
    }
  }

  Outcome run(const Injection& injection) {
    Outcome outcome;
    outcome.crossings = 0;
    outcome.lone.assign(triplets.size(), 0);
    const Flop& flop = table.flops[injection.flop];
    const int64_t first_cycle = injection.planted ? std::min(injection.plant_cycle, injection.cycle) : injection.cycle;
    size_t k = static_cast<size_t>(first_cycle / checkpoint_cycle(1));
    // A flip that can leave an SRAM word wrong is watched for a full sweep
    bool sram_watch = flop.group == "weight SRAM" || injection.planted ||
                      std::any_of(flop.allowed.begin(), flop.allowed.end(),
                                  [](const std::pair<int, int>& a) { return a.first == kCntSramSingle && a.second > 1; });
    int watch = sram_watch ? options.sram_window : options.window;
    int64_t watch_end = injection.cycle + int64_t(watch) * kSlotCycles;
    // The commit check and the loader take port cycles from the scrubber, so
    // an SRAM flip that the commit can delay is watched past its end.
    if (sram_watch && delays_scrub(injection.cycle))
      watch_end = std::max(watch_end, commit_end + int64_t(options.sram_window) * kSlotCycles);
    size_t end = k + 1;
    while (checkpoint_cycle(end) < watch_end) end++;
    end = std::min(end, golden.states.size() - 1);
    size_t last = std::min(golden.states.size() - 1, end + options.extend / options.interval);

    // A flip during an I2C transfer that has not healed by the end of the
    // watch is followed until the transfer has landed, for the register check.
    for (const auto& [from, to] : transfers) {
      if (injection.cycle < from || injection.cycle > to) continue;
      size_t landed = static_cast<size_t>(to / checkpoint_cycle(1)) + 1;
      last = std::min(golden.states.size() - 1, std::max(last, landed));
    }

    MemoryRestore restore(golden.states[k]);
    restore >> *top;
    restore.finish();

    std::vector<uint8_t> snap;
    for (int64_t cycle = checkpoint_cycle(k);; cycle++) {
      if (cycle % checkpoint_cycle(1) == 0) {
        size_t at = static_cast<size_t>(cycle / checkpoint_cycle(1));
        if (at >= end) {
          snapshot(table, &snap);
          if (at == end) {
            auto seen = counters.read(snap);
            auto expected = counters.read(golden.snaps[at]);
            for (int i = 0; i < kCounters; i++) outcome.delta[i] = int64_t(seen[i]) - int64_t(expected[i]);
          }
          std::string differs;
          for (const Flop& f : table.flops) {
            if (f.free_state || f.kind == Kind::kExcluded) continue;
            int64_t d = first_difference(f, snap, golden.snaps[at]);
            if (d >= 0) {
              differs = bit_name(f, d);
              break;
            }
          }
          outcome.crossings = static_cast<int>((cycle - injection.cycle) / kSlotCycles);
          if (differs.empty()) break;
          if (at >= last) {
            judge_state(snap, golden.snaps[at], &outcome);
            outcome.config = config_difference(triplets, table.flops, snap, golden.snaps[at]);
            break;
          }
        }
      }
      if (cycle > injection.cycle && cycle <= checkpoint_cycle(end)) lone_copies(triplets, &outcome.lone);
      const int x = golden.frame_at[cycle];
      const uint8_t expected_out = golden.outputs[cycle];
      apply_inputs(*top, golden.inputs[cycle], expected_out & 2);
      replay_backdoor(cycle);
      if (injection.planted && cycle == injection.plant_cycle) flip_bit(injection.plant_flop, injection.plant_bit);

      // Outputs of the previous edge
      bool strobe = top->out_strobe;
      if (strobe != (expected_out & 1)) outcome.strobe_slip = true;
      if (bool(top->sda_oe) != bool(expected_out & 2)) outcome.sda_disturbed = true;
      if (x >= 0) {
        FrameWords words;
        for (int j = 0; j < 6; j++) words[j] = top->out_data[j];
        if (words != golden.frames[x]) outcome.spoiled.push_back({x, words});
      }

      if (cycle == injection.cycle) {
        if (injection.aim >= 0) {
          Live live = aims[size_t(injection.aim)].live;
          if (live == Live::kWbPending) outcome.live = trace.wb_pending();
          if (live == Live::kPortWrite) outcome.live = trace.port_write_now();
        }
        flip(injection);
      }
      clock(*top, *context);
    }
    return outcome;
  }
};

// A named flop missing from the flop list stops the campaign, so that an RTL
// change cannot drop an aim unseen.
bool build_aims(Campaign* campaign, std::string* error) {
  const FlopTable& table = campaign->table;
  const StoreTrace& trace = campaign->trace;
  const int64_t span = campaign->span_cycles;
  auto find = [&](const std::string& name, size_t* index) {
    for (size_t i = 0; i < table.flops.size(); i++) {
      if (table.flops[i].name == name && table.flops[i].kind != Kind::kExcluded) {
        *index = i;
        return true;
      }
    }
    *error = "aimed flop " + name + " is not in the flop list; the RTL changed, so update the aimed list here "
             "and in the Aimed flips section of the fault injection note";
    return false;
  };
  // Bits lo to lo + count - 1 of one element-less flop, or all its bits
  auto bits = [&](const std::string& name, std::vector<std::pair<size_t, int64_t>>* out, int64_t lo = 0,
                  int64_t count = -1) {
    size_t f = 0;
    if (!find(name, &f)) return false;
    const Flop& flop = table.flops[f];
    int64_t total = int64_t(flop.bits) * flop.elements;
    if (count < 0) count = total - lo;
    if (lo + count > total) {
      *error = "aimed flop " + name + " has " + std::to_string(total) + " bits, fewer than the aimed list expects";
      return false;
    }
    for (int64_t b = lo; b < lo + count; b++) out->push_back({f, b});
    return true;
  };
  auto phase = [&](int cycle) {
    std::vector<int64_t> cycles;
    for (int64_t c = cycle; c < span; c += kSlotCycles) cycles.push_back(c);
    return cycles;
  };
  auto where = [&](auto holds, int lead = 0, int lag = 0) {
    std::vector<int64_t> cycles;
    for (int64_t c = lead; c + lag < span && c < int64_t(trace.cycles.size()); c++) {
      if (holds(trace.cycles[size_t(c)])) cycles.push_back(c);
    }
    return cycles;
  };
  std::vector<AimGroup>& aims = campaign->aims;
  auto add = [&](AimGroup aim) {
    if (!aim.cycles.empty()) aims.push_back(aim);
  };

  // SRAM read-bank select: the bank bit of the data-stage address picks the
  // data macro that goes with the check bits, in every copy of the voted
  // register, in the data cycle of each kind of read.
  const std::pair<int, const char*> reads[] = {
      {kOpScrubRead, "scrub"}, {kOpLoad, "load"}, {kOpCheck, "check"}, {kOpCopyRead, "copy"}};
  for (const auto& [op, what] : reads) {
    auto cycles = where([op = op](const StoreTrace::Cycle& c) { return c.op == op; });
    for (int k = 0; k < 3; k++) {
      AimGroup aim;
      aim.label = "SRAM read-bank select, u_result copy " + std::to_string(k) + ", " + what + " read";
      if (!bits("sl_top.u_store.u_result.g_copy[" + std::to_string(k) + "].copy_q", &aim.bits, kSramAw - 1, 1))
        return false;
      aim.cycles = cycles;
      add(aim);
    }
    // The macro read registers hold the codeword between the arrays and the decoder
    AimGroup aim;
    aim.label = std::string("SRAM macro read registers, ") + what + " read";
    if (!bits("sl_top.u_store.u_sram.u_check.rd_out", &aim.bits)) return false;
    aim.bit_bank.assign(aim.bits.size(), -1);
    for (int b = 0; b < 2; b++) {
      if (!bits("sl_top.u_store.u_sram.g_bank[" + std::to_string(b) + "].u_data.rd_out", &aim.bits)) return false;
      aim.bit_bank.resize(aim.bits.size(), b);
    }
    aim.cycles = cycles;
    aim.expect_counter = kCntSramSingle;
    add(aim);
  }

  // Activation-buffer bank select of the MAC array, in every cycle: it
  // writes one frame's activations and reads another's. Before its mend it
  // is the single flop bank_q; after it the voted u_bank, with the MAC cycle
  // (u_mac_cycle) and the slot state (u_conv_slot), which also steer two
  // frames. Neither form present stops the campaign.
  auto every_cycle = [&]() {
    std::vector<int64_t> cycles;
    for (int64_t c = 0; c < span; c++) cycles.push_back(c);
    return cycles;
  };
  auto is_flop = [&](const std::string& name) {
    for (const Flop& flop : table.flops) {
      if (flop.name == name && flop.kind != Kind::kExcluded) return true;
    }
    return false;
  };
  if (is_flop("sl_top.u_mac.bank_q")) {
    AimGroup aim;
    aim.label = "activation-buffer bank select, u_mac.bank_q";
    if (!bits("sl_top.u_mac.bank_q", &aim.bits)) return false;
    aim.cycles = every_cycle();
    add(aim);
  } else {
    for (int k = 0; k < 3; k++) {
      AimGroup aim;
      aim.label = "activation-buffer bank select, u_mac.u_bank copy " + std::to_string(k);
      if (!bits("sl_top.u_mac.u_bank.g_copy[" + std::to_string(k) + "].copy_q", &aim.bits)) return false;
      aim.cycles = every_cycle();
      add(aim);
    }
    const std::pair<const char*, const char*> regs[] = {{"u_mac_cycle", "MAC cycle"}, {"u_conv_slot", "MAC slot state"}};
    for (const auto& [reg, what] : regs) {
      AimGroup aim;
      aim.label = std::string(what) + ", u_mac." + reg + " copies";
      for (int k = 0; k < 3; k++) {
        if (!bits("sl_top.u_mac." + std::string(reg) + ".g_copy[" + std::to_string(k) + "].copy_q", &aim.bits))
          return false;
      }
      aim.cycles = every_cycle();
      add(aim);
    }
  }

  // Weight bus word while it loads a ring
  {
    AimGroup aim;
    aim.label = "weight bus word, load deliveries";
    if (!bits("sl_top.u_store.word_q", &aim.bits)) return false;
    aim.cycles = where([](const StoreTrace::Cycle& c) { return c.bus_valid; });
    aim.expect_counter = kCntRingRepair;
    aim.bus_lanes = true;
    for (int q = 0;; q++) {
      std::string name = "sl_top.u_mac.g_ring[" + std::to_string(q) + "].u_ring.ring_q";
      if (!is_flop(name)) break;
      size_t f = 0;
      find(name, &f);
      campaign->ring_lanes.push_back(table.flops[f].bits / (kMacCycles * 7));
    }
    if (campaign->ring_lanes.empty()) {
      *error = "aimed list: no weight ring found";
      return false;
    }
    add(aim);
  }

  // Loader copy word, in the cycle in which the copy write takes it
  {
    AimGroup aim;
    aim.label = "loader copy word, copy writes";
    if (!bits("sl_top.u_store.u_loader.copy_word_q", &aim.bits)) return false;
    aim.cycles = where([](const StoreTrace::Cycle& c) { return c.eng == kEngCopyWrite; });
    aim.expect_counter = kCntSramSingle;
    add(aim);
    AimGroup data;
    data.label = "SRAM write data, copy writes";
    if (!bits("sl_top.u_store.wdata_q", &data.bits)) return false;
    data.cycles = where([](const StoreTrace::Cycle& c) { return c.port_write; });
    data.expect_counter = kCntSramSingle;
    add(data);
  }

  // Scrubber write-back word and the write data that carries it. A
  // write-back follows only a corrected error, so a single error is planted
  // in the word just before a scrub read of it, and the flip lands while the
  // write-back waits or is written.
  {
    auto scrub = where([](const StoreTrace::Cycle& c) { return c.op == kOpScrubRead; }, 1, 6);
    AimGroup aim;
    aim.label = "scrubber write-back word, planted error";
    if (!bits("sl_top.u_store.u_scrub.wb_word_q", &aim.bits)) return false;
    aim.cycles = scrub;
    aim.offset_lo = 1;  // the post loads the word in the data cycle, the write-back is granted in the next
    aim.offset_hi = 1;
    aim.plant = true;
    aim.live = Live::kWbPending;
    aim.expect_counter = kCntSramSingle;
    add(aim);
    AimGroup data;
    data.label = "SRAM write data, write-back of a planted error";
    if (!bits("sl_top.u_store.wdata_q", &data.bits)) return false;
    data.cycles = scrub;
    data.offset_lo = 2;  // address stage of the write-back
    data.offset_hi = 2;
    data.plant = true;
    data.live = Live::kPortWrite;
    data.expect_counter = kCntSramSingle;
    add(data);
  }

  // Delay line: the encoded word in its write cycle (crossing cycle 8) and
  // the read register in the output cycle (crossing cycle 10)
  {
    AimGroup write;
    write.label = "delay-line write word, write cycle";
    if (!bits("sl_top.u_frame.u_dline.code_q", &write.bits)) return false;
    write.cycles = phase(8);
    write.expect_counter = kCntDlineEcc;
    add(write);
    AimGroup read;
    read.label = "delay-line read register, output cycle";
    if (!bits("sl_top.u_frame.u_dline.u_ram.rdata_o", &read.bits)) return false;
    read.cycles = phase(10);
    read.expect_counter = kCntDlineEcc;
    add(read);
  }

  // Alignment buffers: the read registers in cycle 1, the decoded entry and
  // its flags and the stamp they are checked against in cycle 2
  {
    AimGroup read;
    read.label = "alignment-buffer read registers, read cycle";
    AimGroup entry;
    entry.label = "alignment checked entries and flags, check cycle";
    for (int l = 0; l < kLinks; l++) {
      std::string lane = "sl_top.u_align.g_lane[" + std::to_string(l) + "].u_lane.";
      if (!bits(lane + "u_buf.rdata_o", &read.bits)) return false;
      for (const char* leaf : {"entry_q", "single_q", "double_q"}) {
        if (!bits(lane + leaf, &entry.bits)) return false;
      }
    }
    read.cycles = phase(1);
    read.expect_counter = kCntAlignEcc;
    add(read);
    entry.cycles = phase(2);
    add(entry);
    AimGroup stamp;
    stamp.label = "alignment check stamp rd_stamp_q[1], check cycle";
    size_t f = 0;
    if (!find("sl_top.u_align.rd_stamp_q", &f)) return false;
    int half = table.flops[f].bits / 2;
    if (!bits("sl_top.u_align.rd_stamp_q", &stamp.bits, half, half)) return false;
    stamp.cycles = phase(2);
    add(stamp);
  }

  // Crossing history: the read registers of the rd port (cycle 2) and the
  // out port (cycle 9)
  {
    size_t f = 0;
    if (!find("sl_top.u_timing.u_hist.u_ram.rdata_o", &f)) return false;
    int width = table.flops[f].bits / 2;
    AimGroup rd;
    rd.label = "crossing-history read register, rd port";
    if (!bits("sl_top.u_timing.u_hist.u_ram.rdata_o", &rd.bits, 0, width)) return false;
    rd.cycles = phase(2);
    rd.expect_counter = kCntHistEcc;
    add(rd);
    AimGroup out;
    out.label = "crossing-history read register, out port";
    if (!bits("sl_top.u_timing.u_hist.u_ram.rdata_o", &out.bits, width, width)) return false;
    out.cycles = phase(9);
    out.expect_counter = kCntHistEcc;
    add(out);
  }
  if (aims.empty()) {
    *error = "no aimed group has a cycle in the span";
    return false;
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    auto value = [&]() { return i + 1 < argc ? std::string(argv[++i]) : std::string(); };
    if (arg == "--flops") options.flops = value();
    else if (arg == "--seed") options.seed = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--flips") options.flips = std::atoi(value().c_str());
    else if (arg == "--aimed") options.aimed = std::max(0, std::atoi(value().c_str()));
    else if (arg == "--span") options.span = std::atoi(value().c_str());
    else if (arg == "--window") options.window = std::atoi(value().c_str());
    else if (arg == "--list") options.list = true;
    else if (arg == "--stimulus") options.stimulus = value();
    else if (arg == "--jobs") options.jobs = std::max(1, std::atoi(value().c_str()));
    else if (arg == "--shard") {
      std::string s = value();
      if (std::sscanf(s.c_str(), "%d/%d", &options.shard, &options.shards) != 2 || options.shards < 1) {
        std::printf("bad --shard %s\n", s.c_str());
        return 2;
      }
    } else if (arg[0] != '+') {
      std::printf("unknown option %s\n", arg.c_str());
      return 2;
    }
  }

  if (options.stimulus != "idle" && options.stimulus != "commit" && options.stimulus != "reset" &&
      options.stimulus != "restart") {
    std::printf("unknown stimulus %s\n", options.stimulus.c_str());
    return 2;
  }
  Plan plan;
  bool planned = options.stimulus == "commit"    ? build_commit_plan(options, &plan)
                 : options.stimulus == "restart" ? build_restart_plan(options, &plan)
                                                 : build_plan(options, &plan);
  if (!planned) {
    std::printf("FAIL the %s stimulus plan could not be built\n", options.stimulus.c_str());
    return 1;
  }

  // GOLDEN RUN
  // The harness checks every frame of this run against the reference model,
  // and the hook records inputs, outputs and checkpoints over the span.
  Campaign campaign;
  campaign.options = options;
  campaign.start = plan.start;
  campaign.span_cycles = int64_t(plan.span) * kSlotCycles;
  const int64_t origin = int64_t(plan.start) * kSlotCycles;
  campaign.origin = origin;
  for (const auto& [from, to] : plan.transfers) campaign.transfers.push_back({from - origin, to - origin});
  if (plan.commit.first >= 0) {
    campaign.commit_start = int64_t(plan.commit.landed_lo) * kSlotCycles - origin;
    campaign.commit_end = int64_t(plan.commit.pending_end_hi + 1) * kSlotCycles - origin;
    campaign.load_first = int64_t(plan.commit.window) * kSlotCycles - origin;
    campaign.load_end = int64_t(plan.commit.load_done + 1) * kSlotCycles - origin;
  }
  campaign.copy_bank = plan.copy_bank;
  const int first = plan.start;
  const int last_segment = static_cast<int>(plan.after.size());
  const int last = (plan.after.empty() ? plan.segment : plan.after.back()).stim.crossings - 1;
  std::string error;
  bool enumerated = false;
  std::vector<Segment> segments{plan.segment};
  segments.insert(segments.end(), plan.after.begin(), plan.after.end());
  Harness harness(segments, "fi_golden", options.seed, argc, argv);
  int segment = 0;
  int previous_x = INT_MIN;
  harness.cycle_hook = [&](Vsl_top& top, VerilatedContext& context, int x, int c) {
    if (!enumerated) {
      enumerated = true;
      campaign.top = &top;
      campaign.context = &context;
      if (!enumerate(context, options.flops, &campaign.table, &error)) return;
      for (const Flop& flop : campaign.table.flops) {
        for (int k = 0; k < 3; k++) {
          if (flop.name == "sl_top.u_slow.u_counters.u_count.g_copy[" + std::to_string(k) + "].copy_q")
            campaign.counters.copies[k] = &flop;
        }
      }
      if (!campaign.counters.ok()) error = "upset counter copies not found";
      if (error.empty()) find_triplets(campaign.table, &campaign.triplets, &error);
      if (error.empty()) campaign.trace.set_up(campaign.table.flops, &error);
    }
    // Crossings restart from a negative number in every segment
    if (x < previous_x) segment++;
    previous_x = x;
    if ((segment == 0 && x < first) || (segment == last_segment && x >= last) || !error.empty()) return;
    Golden& g = campaign.golden;
    const int64_t cycle = static_cast<int64_t>(g.inputs.size());
    if (segment > 0 && x == 0 && c == 0) g.segment_c0.push_back(cycle);
    g.inputs.push_back(capture_inputs(top));
    campaign.trace.record();
    g.outputs.push_back(static_cast<uint8_t>((top.out_strobe & 1) | (top.sda_oe & 1) << 1));
    g.frame_at.push_back(c == 0 ? static_cast<int>(g.frames.size()) : -1);
    if (c == 0) {
      FrameWords words;
      for (int j = 0; j < 6; j++) words[j] = top.out_data[j];
      g.frames.push_back(words);
    }
    if (cycle % campaign.checkpoint_cycle(1) == 0) {
      g.states.emplace_back();
      MemorySave save(&g.states.back());
      save << top;
      save.finish();
      g.snaps.emplace_back();
      snapshot(campaign.table, &g.snaps.back());
    }
  };
  auto started = std::chrono::steady_clock::now();
  bool golden_ok = harness.run();
  double golden_seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  if (!error.empty()) {
    std::printf("FAIL %s\n", error.c_str());
    return 1;
  }
  if (!golden_ok) {
    std::printf("FAIL the unflipped run does not match the reference model\n");
    return 1;
  }
  if (campaign.golden.segment_c0.size() != plan.after.size()) {
    std::printf("FAIL %zu of %zu segments after a reset were recorded\n", campaign.golden.segment_c0.size(),
                plan.after.size());
    return 1;
  }
  if (plan.span_end >= 0) {
    campaign.span_cycles = campaign.golden.segment_c0.back() + int64_t(plan.span_end) * kSlotCycles;
    plan.span = static_cast<int>(campaign.span_cycles / kSlotCycles);
  }
  std::printf("golden run: %s stimulus, %d crossings in %.1f s, span crossings %d to %d, %zu checkpoints\n",
              options.stimulus.c_str(), last, golden_seconds, first, first + plan.span - 1,
              campaign.golden.states.size());
  if (plan.commit.first >= 0) {
    const CommitRecord& rec = plan.commit;
    std::printf("commit: landed %d to %d, window %d, boundary %d, loaded %d, first frame %d, pending until %d to %d\n",
                rec.landed_lo, rec.landed_hi, rec.window, rec.boundary, rec.load_done, rec.first, rec.pending_end_lo,
                rec.pending_end_hi);
  }
  for (size_t o = 0; o < plan.transfers.size(); o++)
    std::printf("transfer %zu: crossings %d to %d\n", o, crossing_of(plan.transfers[o].first),
                crossing_of(plan.transfers[o].second));

  // FLOP CLASSES
  const FlopTable& table = campaign.table;
  campaign.areas = target_areas(plan);
  for (const BackdoorWrite& write : plan.segment.stim.backdoor) {
    // Same cycle as the harness: cycle 3 of the crossing, counted from the first slot
    int64_t cycle = int64_t(write.crossing) * kSlotCycles + 3 - origin;
    if (cycle >= 0) campaign.backdoor[cycle].push_back(&write);
  }
  for (size_t s = 0; s < plan.after.size(); s++) {
    for (const BackdoorWrite& write : plan.after[s].stim.backdoor) {
      int64_t cycle = campaign.golden.segment_c0[s] + int64_t(write.crossing) * kSlotCycles + 3;
      campaign.backdoor[cycle].push_back(&write);
    }
  }
  for (const Flop& flop : table.flops) {
    for (int b = 0; b < 2; b++) {
      if (flop.name == "sl_top.u_store.u_sram.g_bank[" + std::to_string(b) + "].u_data.mem") {
        campaign.sram_data[b] = reinterpret_cast<uint64_t*>(flop.data);
        campaign.sram_flop[b] = &flop;
      }
    }
    if (flop.name == "sl_top.u_store.u_sram.u_check.mem") {
      campaign.sram_check = flop.data;
      campaign.check_flop = &flop;
    }
  }
  if (!campaign.sram_flop[0] || !campaign.sram_flop[1] || !campaign.check_flop ||
      campaign.sram_flop[0]->elements != 256 || campaign.sram_flop[0]->ent_size != 8 ||
      campaign.check_flop->elements != 512 || campaign.check_flop->ent_size != 1) {
    std::printf("FAIL the SRAM arrays are not in the flop list as 2 x 256 x 64 and 512 x 8 bits\n");
    return 1;
  }
  if (options.aimed > 0) {
    if (options.stimulus != "idle" && options.stimulus != "commit") {
      std::printf("FAIL aimed flips run in the idle and the commit stimulus only\n");
      return 1;
    }
    if (!build_aims(&campaign, &error)) {
      std::printf("FAIL %s\n", error.c_str());
      return 1;
    }
    for (const AimGroup& aim : campaign.aims)
      std::printf("AIM_GROUP %s|%zu bits|%zu cycles\n", aim.label.c_str(), aim.bits.size(), aim.cycles.size());
  }
  if (options.stimulus == "reset" || options.stimulus == "restart") {
    // The mid-run release window opens as many crossings before the first
    // slot as the power-up one.
    if (options.stimulus == "restart")
      campaign.window_from = campaign.golden.segment_c0[0] - int64_t(kResetLead) * kSlotCycles;
    for (size_t f : table.injectable) {
      const Flop& flop = table.flops[f];
      if (flop.group != "reset synchronizers") continue;
      for (int64_t bit = 0; bit < int64_t(flop.bits) * flop.elements; bit++) campaign.sync_bits.push_back({f, bit});
    }
    const int64_t window = campaign.release_cycles();
    if (campaign.sync_bits.size() != 6 || campaign.window_from < 0 ||
        campaign.window_from + window >= campaign.span_cycles) {
      std::printf("FAIL the reset stimulus needs 6 synchronizer bits and a release window inside the span (%zu bits)\n",
                  campaign.sync_bits.size());
      return 1;
    }
    if (options.flips < int64_t(campaign.sync_bits.size()) * window) {
      std::printf("FAIL %d flips do not cover the %" PRId64 " synchronizer bits and cycles of the release window\n",
                  options.flips, int64_t(campaign.sync_bits.size()) * window);
      return 1;
    }
    const int64_t from = origin + campaign.window_from;
    const bool restart = options.stimulus == "restart";
    campaign.areas.push_back(
        {restart ? "reset synchronizers, mid-run release" : "reset synchronizers, release", {"sl_top.u_rst_gen."},
         {{from, from + window}}});
    campaign.areas.push_back({restart ? "reset synchronizers, around the mid-run resets" : "reset synchronizers, running",
                              {"sl_top.u_rst_gen."},
                              {{origin, from}, {from + window, origin + campaign.span_cycles}}});

    // Two crossings before every fall of rst_n to one after it
    if (restart) {
      for (size_t k = 0; k < plan.after.size(); k++) {
        const Segment& ended = k == 0 ? plan.segment : plan.after[k - 1];
        const int64_t c0 = k == 0 ? -origin : campaign.golden.segment_c0[k - 1];
        const int64_t fall = c0 + int64_t(ended.stim.crossings) * kSlotCycles + ended.end_cycle;
        campaign.falls.push_back({fall - 2 * kSlotCycles, fall + kSlotCycles});
      }
      Area around{"reset synchronizers, falls of rst_n", {"sl_top.u_rst_gen."}, {}};
      for (const auto& [first, last] : campaign.falls) around.times.push_back({origin + first, origin + last});
      campaign.areas.push_back(around);
    }
  }
  for (Area& area : campaign.areas) {
    for (size_t f : table.injectable) {
      for (const std::string& scope : area.scopes) {
        if (table.flops[f].name.compare(0, scope.size(), scope) != 0) continue;
        area.flops.push_back(f);
        area.bits += uint64_t(table.flops[f].bits) * table.flops[f].elements;
        break;
      }
    }
    for (auto& [from, to] : area.times) {
      from = std::max(from, campaign.origin);
      to = std::min(to, campaign.origin + campaign.span_cycles);
    }
    int64_t length = 0;
    for (const auto& [from, to] : area.times) length += std::max<int64_t>(to - from, 0);
    if (area.bits == 0 || length == 0) {
      std::printf("FAIL the target area %s is empty\n", area.label.c_str());
      return 1;
    }
    std::printf("AREA_BITS %s|%" PRIu64 "\n", area.label.c_str(), area.bits);
  }
  if (options.list || options.shard == 0) {
    std::map<std::string, std::pair<uint64_t, int>> groups;
    std::map<std::string, uint64_t> kinds;
    for (const Flop& flop : table.flops) {
      uint64_t bits = uint64_t(flop.bits) * flop.elements;
      std::string key = std::string(kind_name(flop.kind)) + " / " + (flop.kind == Kind::kExcluded ? flop.reason : flop.group);
      groups[key].first += bits;
      groups[key].second++;
      kinds[kind_name(flop.kind)] += bits;
    }
    for (const auto& [key, count] : groups) std::printf("CLASS %s: %" PRIu64 " bits in %d variables\n", key.c_str(), count.first, count.second);
    for (const auto& [key, bits] : kinds) std::printf("KIND %s %" PRIu64 "\n", key.c_str(), bits);
    for (const Flop& flop : table.flops) {
      if (flop.kind == Kind::kExcluded) std::printf("EXCLUDED %s (%s)\n", flop.name.c_str(), flop.reason.c_str());
    }
    if (options.list) {
      for (const Flop& flop : table.flops)
        std::printf("FLOP %s %s %d x %d\n", kind_name(flop.kind), flop.name.c_str(), flop.elements, flop.bits);
      return 0;
    }
  }

  // INJECTIONS
  // The workers fork after the unflipped run and share its checkpoints.
  campaign.context->assertOn(false);
  std::fflush(stdout);
  std::vector<pid_t> workers;
  int worker = 0;
  for (; worker < options.jobs; worker++) {
    pid_t pid = fork();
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
  // Uniform flips are tallied by flop group and target area, aimed flips by
  // aimed group. Latent counts flips whose state was left wrong (misses),
  // pending those left with a repair under way (not misses).
  struct Tally {
    uint64_t flips = 0;
    uint64_t misses = 0;
    uint64_t spoiled = 0;
    uint64_t latent = 0;
    uint64_t counted = 0;
    uint64_t shared = 0;  // triplicated flips counted twice or on two units
    uint64_t pending = 0;
    uint64_t live = 0;  // aimed flips that found their flop in use
  };
  std::map<std::string, Tally> tally;
  std::map<std::string, Tally> aim_tally;
  struct AreaTally {
    uint64_t flips = 0;
    uint64_t misses = 0;
    uint64_t spoiled = 0;
  };
  std::map<std::string, AreaTally> area_tally;
  const std::vector<Area>& areas = campaign.areas;
  std::map<std::string, uint64_t> causes;
  started = std::chrono::steady_clock::now();
  const int stride = options.shards * options.jobs;
  const int total = options.flips + (campaign.aims.empty() ? 0 : options.aimed);
  for (int index = options.shard * options.jobs + worker; index < total; index += stride) {
    Injection injection = campaign.draw(index);
    const Flop& flop = table.flops[injection.flop];
    const AimGroup* aim = injection.aim >= 0 ? &campaign.aims[size_t(injection.aim)] : nullptr;
    Outcome outcome = campaign.run(injection);
    const auto& golden_frames = campaign.golden.frames;

    // MISSES
    std::vector<std::string> found;
    bool wrong_crossing = false;
    for (const auto& [x, words] : outcome.spoiled) {
      for (int y = std::max(0, x - 16); y <= x + 16 && y < static_cast<int>(golden_frames.size()); y++) {
        if (y != x && words == golden_frames[y] && !(unpack_frame(words).status & kEmpty)) wrong_crossing = true;
      }
    }
    if (outcome.strobe_slip) found.push_back("latency slip (out_strobe)");
    if (wrong_crossing) found.push_back("latency slip (frame on another crossing)");
    if (outcome.sda_disturbed) found.push_back("sda_oe disturbed");
    bool protected_state = flop.kind == Kind::kTmr || flop.kind == Kind::kEcc;
    if (protected_state && !outcome.spoiled.empty()) found.push_back("frame spoiled by protected state");
    if (!protected_state && outcome.spoiled.size() > 1) found.push_back("more than one frame spoiled");
    if (flop.weight_err) {
      for (const auto& spoiled : outcome.spoiled) {
        if (!(unpack_frame(spoiled.second).status & kWeightErr)) {
          found.push_back("weight frame without WEIGHT_ERR");
          break;
        }
      }
    }
    if (!outcome.latent.empty()) found.push_back("state left wrong at the end of the watch");
    // A triplicated copy is counted on its own unit, and once more on every
    // unit, its own included, whose registers took the bad copy. A register
    // took it when that copy alone disagreed with the other two after the flip.
    std::array<int64_t, kCounters> low{};
    std::array<int64_t, kCounters> high{};
    std::string takers;
    if (flop.triplet >= 0) {
      low[flop.counter] = 1;
      high[flop.counter] = 1;
      for (size_t r = 0; r < campaign.triplets.size(); r++) {
        if (static_cast<int>(r) == flop.triplet || !(outcome.lone[r] & (1 << flop.copy))) continue;
        const Triplet& taker = campaign.triplets[r];
        high[taker.counter] = taker.counter == flop.counter ? 2 : 1;
        takers += " " + taker.name.substr(7);
      }
    } else if (flop.counter >= 0) {
      low[flop.counter] = flop.counter_min;
      high[flop.counter] = flop.counter_max;
    }
    for (const auto& [i, most] : flop.allowed) high[i] = most;
    if (flop.event_register) high.fill(1);
    // A word of the bank that the copy rewrites may be rewritten before it is read
    int bank = campaign.bank_of(flop, injection.bit);
    if (bank >= 0 && bank == campaign.copy_bank && campaign.delays_scrub(injection.cycle)) low[flop.counter] = 0;

    // A ring word hit while the loader runs may be rewritten before a frame reads it
    bool loading = injection.cycle >= campaign.load_first && injection.cycle < campaign.load_end;
    if (flop.kind == Kind::kRing && loading) low[flop.counter] = 0;

    // Aimed flips: the planted error is counted by the scrub read that meets
    // it, and a flop in use on an SEC-DED path must show a correction.
    if (injection.planted) {
      low[kCntSramSingle] = std::max<int64_t>(low[kCntSramSingle], 1);
      high[kCntSramSingle] += 1;
    }
    if (aim && aim->expect_counter >= 0 && outcome.live)
      low[aim->expect_counter] = std::max<int64_t>(low[aim->expect_counter], 1);

    std::string counter_text;
    bool counted = true;
    bool explained = true;
    int64_t raised = 0;
    for (int i = 0; i < kCounters; i++) {
      int64_t d = outcome.delta[i];
      if (d) counter_text += " " + std::to_string(i) + ":" + (d > 0 ? "+" : "") + std::to_string(d);
      raised += std::max<int64_t>(d, 0);
      if (flop.group == "reset synchronizers" && i <= 6 && d >= 0) continue;
      if (d < low[i]) counted = false;
      if (d > high[i] || d < 0) explained = false;
    }
    if (flop.event_register && raised > 1) explained = false;
    if (!counted) found.push_back("upset counter (not counted)");
    if (!explained) found.push_back("upset counter (count not explained)");
    if (!outcome.config.empty()) found.push_back("register differs after an I2C transfer");

    // REPORT
    Tally& t = aim ? aim_tally[aim->label] : tally[flop.group];
    t.flips++;
    t.spoiled += outcome.spoiled.size();
    t.live += outcome.live;
    t.latent += !outcome.latent.empty();
    t.pending += !outcome.pending.empty();
    int counter = aim && aim->expect_counter >= 0 ? aim->expect_counter : flop.counter;
    if (counter >= 0 && outcome.delta[counter] > 0) t.counted++;
    if (flop.triplet >= 0) {
      int64_t sum = 0;
      for (int i = 0; i <= 6; i++) sum += std::max<int64_t>(outcome.delta[i], 0);
      if (sum > 1) t.shared++;
    }

    char where[160];
    int64_t absolute = int64_t(campaign.start) * kSlotCycles + injection.cycle;
    snprintf(where, sizeof where, "crossing %" PRId64 " cycle %" PRId64, absolute / kSlotCycles,
             absolute % kSlotCycles);
    std::string what = bit_name(flop, injection.bit) + " (" + (aim ? "aimed: " + aim->label : flop.group) + ")";
    if (injection.planted) {
      int64_t at = int64_t(campaign.start) * kSlotCycles + injection.plant_cycle;
      char plant[200];
      snprintf(plant, sizeof plant, " after a planted %s at crossing %" PRId64 " cycle %" PRId64,
               bit_name(table.flops[injection.plant_flop], injection.plant_bit).c_str(), at / kSlotCycles,
               at % kSlotCycles);
      what += plant;
    }
    if (aim && !outcome.live) what += " (not in use)";
    std::string frames;
    for (const auto& [x, words] : outcome.spoiled) {
      Frame golden_frame = unpack_frame(golden_frames[x]);
      frames += " " + std::to_string(campaign.start + x) + ":" + frame_difference(golden_frame, unpack_frame(words)) + ";";
    }
    for (const std::string& cause : found) causes[cause]++;
    if (!aim) {
      for (const Area& area : areas) {
        if (!area.holds(flop.name, absolute)) continue;
        AreaTally& a = area_tally[area.label];
        a.flips++;
        a.misses += !found.empty();
        a.spoiled += outcome.spoiled.size();
      }
    }
    if (!found.empty()) {
      t.misses++;
      std::string list;
      for (const std::string& cause : found) list += (list.empty() ? "" : ", ") + cause;
      std::printf("MISS [%s] %s at %s; frames%s counters%s%s%s%s%s%s%s\n", list.c_str(), what.c_str(), where,
                  frames.empty() ? " none" : frames.c_str(), counter_text.empty() ? " unchanged" : counter_text.c_str(),
                  takers.empty() ? "" : "; copy taken by", takers.c_str(), outcome.config.empty() ? "" : "; register differs ",
                  outcome.config.c_str(), outcome.latent.empty() ? "" : "; left wrong: ", outcome.latent.c_str());
      std::fflush(stdout);
    }
    if (!outcome.pending.empty()) {
      std::printf("PENDING %s at %s: %s %d crossings later, counters%s\n", what.c_str(), where, outcome.pending.c_str(),
                  outcome.crossings, counter_text.empty() ? " unchanged" : counter_text.c_str());
      std::fflush(stdout);
    }
    if (std::getenv("SL_FI_VERBOSE"))
    {
      std::printf("FLIP %d %s at %s; frames%s counters%s; taken by%s\n", index, what.c_str(), where, frames.c_str(),
                  counter_text.c_str(), takers.c_str());
      std::fflush(stdout);
    }
  }

  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  uint64_t flips = 0;
  uint64_t misses = 0;
  for (const auto& [group, t] : tally) {
    flips += t.flips;
    misses += t.misses;
    std::printf("STAT %s|%" PRIu64 "|%" PRIu64 "|%" PRIu64 "|%" PRIu64 "|%" PRIu64 "|%" PRIu64 "|%" PRIu64 "\n",
                group.c_str(), t.flips, t.misses, t.spoiled, t.latent, t.pending, t.counted, t.shared);
  }
  for (const auto& [group, t] : aim_tally) {
    flips += t.flips;
    misses += t.misses;
    std::printf("AIMSTAT %s|%" PRIu64 "|%" PRIu64 "|%" PRIu64 "|%" PRIu64 "|%" PRIu64 "|%" PRIu64 "|%" PRIu64 "\n",
                group.c_str(), t.flips, t.live, t.misses, t.spoiled, t.latent, t.pending, t.counted);
  }
  for (const auto& [cause, count] : causes) std::printf("CAUSE %s|%" PRIu64 "\n", cause.c_str(), count);
  for (const Area& area : areas) {
    const AreaTally& a = area_tally[area.label];
    std::printf("AREA %s|%" PRIu64 "|%" PRIu64 "|%" PRIu64 "\n", area.label.c_str(), a.flips, a.misses, a.spoiled);
  }
  std::printf("RESULT worker %d flips %" PRIu64 " misses %" PRIu64 " seconds %.1f\n", options.shard * options.jobs + worker,
              flips, misses, seconds);
  std::fflush(stdout);
  _exit(0);
}
