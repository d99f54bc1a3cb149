#include "sl_harness.h"

#include <algorithm>
#include <cinttypes>
#include <climits>
#include <cstdio>
#include <fstream>
#include <map>
#include <set>

#include "Vsl_top.h"
#include "Vsl_top___024root.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace sl {

// I2C SCHEDULE
void I2cSchedule::level(int64_t t, bool scl, bool sda) {
  wave_.push_back({t, scl, sda});
  scl_ = scl;
  sda_ = sda;
}

int64_t I2cSchedule::start_condition(int64_t t) {
  level(t, true, false);
  level(t + kStartHold, false, false);
  return t + kStartHold;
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

int64_t I2cSchedule::send_byte(int op, int64_t fall, uint8_t value, bool controller, bool target_ack,
                               bool controller_ack, int bits) {
  I2cByte byte;
  byte.op = op;
  byte.controller_drives = controller;
  byte.target_ack = target_ack;
  byte.controller_ack = controller_ack;
  byte.value = value;
  byte.bits = bits;
  int clocks = bits < 8 ? bits : 9;
  for (int i = 0; i < clocks; i++) {
    bool sda;
    if (i < 8) {
      sda = controller ? ((value >> (7 - i)) & 1) : true;
    } else {
      sda = controller ? true : !controller_ack;
    }
    bool controller_bit = (i < 8) == controller;
    // Release early for bits the target drives
    level(fall + (controller_bit ? kDataDelay : 10), false, sda);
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
  op.start = t;
  op.first_byte = static_cast<int>(bytes_.size());
  uint8_t device = op.device;
  int64_t fall = start_condition(t);
  switch (op.kind) {
    case I2cKind::kProbe:
      fall = send_byte(index, fall, static_cast<uint8_t>(device << 1), true, false, false);
      op.data_byte = op.first_byte;
      break;
    case I2cKind::kWrite:
    case I2cKind::kAbandon:
      fall = send_byte(index, fall, static_cast<uint8_t>(device << 1), true, true, false);
      fall = send_byte(index, fall, static_cast<uint8_t>(op.addr >> 8), true, true, false);
      fall = send_byte(index, fall, static_cast<uint8_t>(op.addr), true, true, false);
      op.data_byte = static_cast<int>(bytes_.size());
      for (uint8_t value : op.data) fall = send_byte(index, fall, value, true, true, false);
      if (op.kind == I2cKind::kAbandon) fall = send_byte(index, fall, 0xA5, true, false, false, op.abandon_bits);
      break;
    case I2cKind::kRead:
      fall = send_byte(index, fall, static_cast<uint8_t>(device << 1), true, true, false);
      fall = send_byte(index, fall, static_cast<uint8_t>(op.addr >> 8), true, true, false);
      fall = send_byte(index, fall, static_cast<uint8_t>(op.addr), true, true, false);
      fall = repeated_start(fall);
      fall = send_byte(index, fall, static_cast<uint8_t>((device << 1) | 1), true, true, false);
      op.data_byte = static_cast<int>(bytes_.size());
      for (int i = 0; i < op.count; i++) fall = send_byte(index, fall, 0, false, false, i + 1 < op.count);
      break;
  }
  op.last_byte = static_cast<int>(bytes_.size()) - 1;
  free_ = stop_condition(fall);
  op.end = free_;
  ops_.push_back(op);
  return index;
}

// PLAN
Segment::Segment() : i2c(0) {}

void Segment::set_fcmd(int crossing, uint8_t code) {
  if (static_cast<int>(stim.fcmd.size()) <= crossing) stim.fcmd.resize(crossing + 1, kFcmdIdle);
  stim.fcmd[crossing] = code;
}

int Segment::write(int crossing, uint16_t addr, std::vector<uint8_t> data) {
  I2cOp op;
  op.kind = I2cKind::kWrite;
  op.device = i2c.device();
  op.addr = addr;
  op.data = std::move(data);
  return i2c.add(op, int64_t(crossing) * kSlotCycles);
}

int Segment::read(int crossing, uint16_t addr, int count) {
  I2cOp op;
  op.kind = I2cKind::kRead;
  op.device = i2c.device();
  op.addr = addr;
  op.count = count;
  return i2c.add(op, int64_t(crossing) * kSlotCycles);
}

int Segment::probe(int crossing, uint8_t device) {
  I2cOp op;
  op.kind = I2cKind::kProbe;
  op.device = device;
  return i2c.add(op, int64_t(crossing) * kSlotCycles);
}

int Segment::abandon(int crossing, uint16_t addr, std::vector<uint8_t> data, int bits) {
  I2cOp op;
  op.kind = I2cKind::kAbandon;
  op.device = i2c.device();
  op.addr = addr;
  op.data = std::move(data);
  op.abandon_bits = bits;
  return i2c.add(op, int64_t(crossing) * kSlotCycles);
}

int Segment::op_done(int op) const { return crossing_of(i2c.ops()[op].end) + 1; }

// The release falls on the marker phase, so the first marker at or after
// marker_start is a whole number of crossings after it. A marker in the
// release cycle is still in reset and is not counted.
int Segment::first_slot() const {
  int wait = (std::max(marker_start, 1) + kSlotCycles - 1) / kSlotCycles;
  return (wait + 1) * kSlotCycles;
}

void Segment::finalize() {
  stim.release_cycle = -first_slot();
  stim.phase_errors.clear();
  for (const MarkerGlitch& glitch : marker_glitches) stim.phase_errors.push_back(glitch.crossing);
  stim.writes.clear();
  stim.reads.clear();
  int id = 0;
  for (size_t o = 0; o < i2c.ops().size(); o++) {
    I2cOp& op = i2c.ops()[o];
    const auto& bytes = i2c.bytes();
    if (op.kind == I2cKind::kWrite || op.kind == I2cKind::kAbandon) {
      for (size_t i = 0; i < op.data.size(); i++) {
        const I2cByte& byte = bytes[op.data_byte + i];
        RegWrite write;
        write.lo = crossing_of(byte.rise[7]);
        write.hi = crossing_of(byte.fall[8] + kLandMargin);
        write.at = write.hi;
        write.addr = static_cast<uint16_t>(op.addr + i);
        write.data = op.data[i];
        write.id = id++;
        stim.writes.push_back(write);
      }
    } else if (op.kind == I2cKind::kRead) {
      const I2cByte& pointer = bytes[op.data_byte - 2];
      const I2cByte& before_last = bytes[op.data_byte + op.count - 2];
      RegRead read;
      read.lo = crossing_of(pointer.rise[7]);
      read.hi = crossing_of(before_last.fall[8] + kTargetValid);
      read.addr = op.addr;
      read.count = op.count;
      read.id = static_cast<int>(o);
      op.read_id = static_cast<int>(stim.reads.size());
      stim.reads.push_back(read);
    }
  }
}

Model Segment::preview() const {
  Segment copy = *this;
  copy.stim.crossings = std::max(copy.stim.crossings, crossing_of(i2c.free_at()) + 12000);
  copy.finalize();
  Model model(copy.stim);
  model.prepare();
  return model;
}

// HARNESS
struct Harness::Variant {
  std::unique_ptr<Model> model;
  int landing = -1;
  int mismatches = 0;
  std::vector<std::string> log;
  std::vector<std::string> register_log;
  void mismatch(const std::string& text) {
    mismatches++;
    if (text.compare(0, 8, "register") == 0) {
      if (register_log.size() < 100) register_log.push_back(text);
    } else if (log.size() < 200) {
      log.push_back(text);
    }
  }
};

Harness::Harness(std::vector<Segment> segments, const std::string& name, uint64_t seed, int argc, char** argv)
    : segments_(std::move(segments)), name_(name), seed_(seed) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  context_->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
  top_ = std::make_unique<Vsl_top>(context_.get(), "TOP");
}

Harness::~Harness() {
  if (top_) top_->final();
}

void Harness::fail(const std::string& text) {
  failures_++;
  if (messages_.size() < 400) messages_.push_back(text);
}

namespace {

struct Backdoor {
  uint64_t* data[2] = {nullptr, nullptr};
  uint8_t* check = nullptr;
  uint32_t* conv_sum = nullptr;
  std::vector<uint32_t*> rings;
  bool ok = false;  // SRAM macros
  bool rings_ok = false;
};

void* find_var(VerilatedContext* context, const std::string& scope_name, const char* var) {
  const VerilatedScopeNameMap* scopes = context->scopeNameMap();
  if (!scopes) return nullptr;
  for (const auto& entry : *scopes) {
    if (scope_name != entry.first) continue;
    const VerilatedVarNameMap* vars = entry.second->varsp();
    if (!vars) return nullptr;
    auto it = vars->find(var);
    return it == vars->end() ? nullptr : it->second.datap();
  }
  return nullptr;
}

Backdoor find_backdoor(VerilatedContext* context) {
  Backdoor backdoor;
  for (int b = 0; b < 2; b++)
    backdoor.data[b] = static_cast<uint64_t*>(
        find_var(context, "TOP.sl_top.u_store.u_sram.g_bank[" + std::to_string(b) + "].u_data", "mem"));
  backdoor.check = static_cast<uint8_t*>(find_var(context, "TOP.sl_top.u_store.u_sram.u_check", "mem"));
  backdoor.conv_sum = static_cast<uint32_t*>(find_var(context, "TOP.sl_top.u_mac", "conv_sum_q"));
  for (int q = 0; q < kGroups; q++)
    backdoor.rings.push_back(static_cast<uint32_t*>(
        find_var(context, "TOP.sl_top.u_mac.g_ring[" + std::to_string(q) + "].u_ring", "ring_q")));
  backdoor.ok = backdoor.data[0] && backdoor.data[1] && backdoor.check;
  backdoor.rings_ok = true;
  for (uint32_t* ring : backdoor.rings) backdoor.rings_ok = backdoor.rings_ok && ring;
  return backdoor;
}

uint32_t wide_bits(const uint32_t* words, int lsb, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= ((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

void flip_wide_bit(uint32_t* words, int bit) { words[bit / 32] ^= 1u << (bit % 32); }

int32_t sign_extend(uint32_t value, int width) {
  uint32_t sign = 1u << (width - 1);
  return static_cast<int32_t>((value ^ sign) - sign);
}

// The dense accumulators are not public, so they are read from the generated
// root class when the member exists and reported as absent otherwise.
template <typename Root>
auto dense_acc_words(Root* root, int) -> decltype(root->sl_top__DOT__u_mac__DOT__acc_out_q.data(), (const uint32_t*)nullptr) {
  return root->sl_top__DOT__u_mac__DOT__acc_out_q.data();
}
template <typename Root>
const uint32_t* dense_acc_words(Root*, long) {
  return nullptr;
}

int parity7(int word) { return __builtin_popcount(word & 0x7F) & 1; }

struct DumpRow {
  int sender = 0;
  int32_t conv[kPairs][4] = {};
  int32_t dense[kLatent] = {};
  bool have_dense = false;
};

}  // namespace

bool Harness::run() {
  // Power-up: a falling rst_n edge so that the asynchronous resets see an event
  context_->assertOn(false);
  top_->clk = 0;
  top_->rst_n = 1;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();

  // Verilator clears a flop only on a falling edge of its reset net, and the
  // synchronized resets and their majority can start low from their random
  // initial values. One clock edge in reset clears those flops, as the
  // level-sensitive clear does in silicon.
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);

  bool ok = true;
  for (size_t s = 0; s < segments_.size() && ok; s++) ok = run_segment(s);
  for (const std::string& text : messages_) printf("  %s\n", text.c_str());
  bool pass = ok && failures_ == 0;
  printf("%s %s\n", pass ? "PASS" : "FAIL", name_.c_str());
  fflush(stdout);
  return pass;
}

bool Harness::run_segment(size_t index) {
  Segment& seg = segments_[index];
  seg.finalize();
  char text[512];

  // Model variants
  std::vector<Variant> variants;
  std::vector<int> landings{-1};
  if (seg.free_write_op >= 0) {
    landings.clear();
    const I2cOp& op = seg.i2c.ops()[seg.free_write_op];
    const I2cByte& byte = seg.i2c.bytes()[op.data_byte];
    for (int x = crossing_of(byte.rise[7]); x <= crossing_of(byte.fall[8] + kLandMargin) + 1; x++) landings.push_back(x);
  }
  for (int landing : landings) {
    Variant variant;
    Stimulus stim = seg.stim;
    if (landing >= 0) {
      const I2cOp& op = seg.i2c.ops()[seg.free_write_op];
      for (RegWrite& write : stim.writes) {
        for (size_t i = 0; i < op.data.size(); i++) {
          if (write.addr == op.addr + i && write.lo <= landing && landing <= write.hi + 1) write.at = landing;
        }
      }
    }
    variant.model = std::make_unique<Model>(stim);
    variant.model->prepare();
    variant.landing = landing;
    variants.push_back(std::move(variant));
  }
  Model& lead = *variants[0].model;
  bool clear = true;
  for (const Variant& v : variants) {
    for (const std::string& problem : v.model->problems()) fail("stimulus ambiguity: " + problem);
    clear = clear && v.model->problems().empty();
    if (!clear) break;
  }
  if (!clear) return false;

  // Reset and first slot
  const int marker_phase = 5;
  const int64_t reset_start = cycle_;
  int64_t release = cycle_ + seg.reset_low;
  while (release % kSlotCycles != marker_phase) release++;
  const int64_t c0 = release + seg.first_slot();
  const int64_t first_marker = seg.marker_start > 0 ? c0 - kSlotCycles : INT64_MIN;
  const int64_t assert_from = std::min(c0, release + 2 * kSlotCycles) + assert_delay_;
  const int crossings = seg.stim.crossings;
  const int64_t end = c0 + int64_t(crossings) * kSlotCycles + (index + 1 < segments_.size() ? seg.end_cycle : 1);

  // A synthesized netlist keeps the SRAM macros but has no ring or
  // convolution-sum variables, so only tests that flip rings or dump sums need them.
  Backdoor backdoor = find_backdoor(context_.get());
  const bool rings_needed = !seg.stim.flips.empty();
  const bool sum_needed = !seg.dump.empty();
  if (!backdoor.ok || (rings_needed && !backdoor.rings_ok) || (sum_needed && !backdoor.conv_sum)) {
    fail("public SRAM, ring or convolution-sum variables not found");
    return false;
  }

  // Per-cycle lookups
  std::map<int64_t, std::vector<const FcmdTransient*>> transients;
  for (const FcmdTransient& t : seg.fcmd_transients) transients[c0 + int64_t(t.crossing) * kSlotCycles + t.cycle].push_back(&t);
  std::set<int64_t> glitches;
  for (const MarkerGlitch& g : seg.marker_glitches) glitches.insert(c0 + int64_t(g.crossing) * kSlotCycles + g.cycle);
  std::map<int64_t, std::vector<const LinkFault*>> data_flips;
  for (const LinkFault& fault : seg.stim.link_faults) {
    if (fault.kind != LinkFaultKind::kDataTransient) continue;
    int64_t at = c0 + int64_t(fault.crossing) * kSlotCycles + seg.stim.links[fault.link].strobe_cycle + fault.arg;
    data_flips[at].push_back(&fault);
  }
  std::map<int64_t, std::vector<const BackdoorWrite*>> backdoor_at;
  for (const BackdoorWrite& write : seg.stim.backdoor) backdoor_at[c0 + int64_t(write.crossing) * kSlotCycles + 3].push_back(&write);
  std::map<int64_t, std::vector<const SramFlip*>> sram_flips_at;
  for (const SramFlip& flip : seg.stim.sram_flips) sram_flips_at[c0 + int64_t(flip.crossing) * kSlotCycles + 3].push_back(&flip);
  std::map<int64_t, std::vector<const SramCheck*>> sram_checks_at;
  for (const SramCheck& check : seg.sram_checks) sram_checks_at[c0 + int64_t(check.crossing) * kSlotCycles + 3].push_back(&check);
  std::map<int64_t, std::vector<const RingFlip*>> flips_at;
  for (const RingFlip& flip : seg.stim.flips) {
    int64_t use = flip.mac_cycle < 4 ? c0 + int64_t(flip.read_crossing + 1) * kSlotCycles + 7 + flip.mac_cycle
                                     : c0 + int64_t(flip.read_crossing + 3) * kSlotCycles + flip.mac_cycle - 4;
    flips_at[use - 5].push_back(&flip);
  }

  // Controller sample points
  struct Sample {
    int64_t cycle;
    int byte;
    int bit;
    int kind;  // 0 controller bit (no target drive), 1 target bit, 2 target bit setup, 3 target bit hold
  };
  std::vector<Sample> samples;
  for (size_t b = 0; b < seg.i2c.bytes().size(); b++) {
    const I2cByte& byte = seg.i2c.bytes()[b];
    for (int i = 0; i < 9 && i < byte.bits; i++) {
      bool target = (i < 8) ? !byte.controller_drives : byte.controller_drives;
      int64_t rise = byte.rise[i];
      if (!target) {
        samples.push_back({rise, static_cast<int>(b), i, 0});
      } else {
        samples.push_back({rise - 22, static_cast<int>(b), i, 2});
        samples.push_back({rise + 100, static_cast<int>(b), i, 1});
        samples.push_back({byte.fall[i] - 1, static_cast<int>(b), i, 3});
      }
    }
  }
  std::sort(samples.begin(), samples.end(), [](const Sample& a, const Sample& b) { return a.cycle < b.cycle; });
  size_t next_sample = 0;
  size_t next_level = 0;
  bool scl = true;
  bool sda = true;
  int64_t last_fall = INT64_MIN / 4;
  std::map<int, uint8_t> read_bits;
  std::map<int, uint8_t> sampled_bit;
  std::vector<std::pair<int, int>> read_checks;  // (op, crossing to check at)
  std::vector<std::pair<int, int>> window_checks;
  for (int op : seg.window_checks) window_checks.push_back({op, seg.op_done(op) + 60});

  // Dump
  std::FILE* dump = nullptr;
  std::FILE* dump_model = nullptr;
  std::map<int, DumpRow> rows;
  if (!seg.dump.empty()) {
    dump = std::fopen(seg.dump.c_str(), "w");
    dump_model = std::fopen((seg.dump + ".model").c_str(), "w");
    if (!dump || !dump_model) {
      fail("cannot open " + seg.dump);
      return false;
    }
  }
  const uint32_t* acc_words = dense_acc_words(top_->rootp, 0);

  int64_t last_strobe = c0;
  uint8_t fcmd_noise = static_cast<uint8_t>(seed_ * 131 + index);
  bool prev_oe = false;
  std::array<uint32_t, kLinks> word_now{};
  std::array<uint32_t, kLinks> word_prev{};
  int word_crossing = INT_MIN;

  for (; cycle_ < end; cycle_++) {
    const int64_t t = cycle_ - c0;
    const int x = crossing_of(t);
    const int c = static_cast<int>(t - int64_t(x) * kSlotCycles);
    const bool in_reset = cycle_ < release;

    // OUTPUT CHECKS
    const bool strobe = top_->out_strobe;
    const bool oe = top_->sda_oe;
    const bool strobe_expected = c == 0 && x >= 1 && x <= crossings && !in_reset;
    if (in_reset && cycle_ > reset_start + 1) {
      bool zero = true;
      for (int j = 0; j < 6; j++) zero = zero && top_->out_data[j] == 0;
      if (strobe || oe || !zero) {
        snprintf(text, sizeof text, "cycle %" PRId64 ": outputs not idle in reset (strobe %d sda_oe %d)", cycle_, strobe, oe);
        fail(text);
      }
    }
    if (strobe != strobe_expected && !(in_reset && cycle_ <= reset_start + 1)) {
      snprintf(text, sizeof text, "crossing %d cycle %d: out_strobe %d, expected %d", x, c, strobe, strobe_expected);
      for (Variant& v : variants) v.mismatch(text);
    }
    if (strobe) last_strobe = cycle_;
    if (!in_reset && t > 2 * kSlotCycles + 44 && cycle_ - last_strobe > 44 && x <= crossings) {
      snprintf(text, sizeof text, "watchdog: no out_strobe for %" PRId64 " cycles at crossing %d", cycle_ - last_strobe, x);
      fail(text);
      return false;
    }
    if (c == 0 && x >= 1 && x <= crossings && !in_reset) {
      for (Variant& v : variants) {
        while (v.model->crossing() < x - 1) v.model->step();
      }
      FrameWords words;
      for (int j = 0; j < 6; j++) words[j] = top_->out_data[j];
      Frame seen = unpack_frame(words);
      for (Variant& v : variants) {
        int sender = 0;
        Frame expected = v.model->take_output(x, &sender);
        if (strobe && seen != expected) {
          snprintf(text, sizeof text, "crossing %d (sender %d):", x, sender);
          std::string line = text;
          auto field = [&](const char* name, unsigned e, unsigned s) {
            if (e == s) return;
            snprintf(text, sizeof text, " %s expected 0x%X seen 0x%X;", name, e, s);
            line += text;
          };
          field("tag", expected.tag, seen.tag);
          if (expected.status != seen.status)
            line += " status expected " + status_names(expected.status) + " seen " + status_names(seen.status) + ";";
          field("anomaly", expected.anomaly, seen.anomaly);
          for (int g = 0; g < kLatent; g++) {
            char name[16];
            snprintf(name, sizeof name, "latent[%d]", g);
            field(name, expected.latent[g], seen.latent[g]);
          }
          field("energy", expected.energy, seen.energy);
          field("crc", expected.crc, seen.crc);
          if (std::getenv("SL_DEBUG") && sender >= 0) {
            std::string why = v.model->explain(sender + v.model->timebase(sender).align, seen);
            if (!why.empty()) line += " fits" + why;
          }
          v.mismatch(line);
        }
        if (dump && &v == &variants[0] && sender >= 0) {
          int read = sender + v.model->timebase(std::max(0, sender)).align;
          auto row = rows.find(read);
          std::fprintf(dump, "%d %d %u 0x%03X", x, sender, seen.tag, seen.status);
          for (int g = 0; g < kLatent; g++) std::fprintf(dump, " %u", seen.latent[g]);
          for (int g = 0; g < kLatent; g++) {
            if (row != rows.end() && row->second.have_dense) std::fprintf(dump, " %d", row->second.dense[g]);
            else std::fprintf(dump, " NA");
          }
          for (int p = 0; p < kPairs; p++)
            for (int j = 0; j < 4; j++) std::fprintf(dump, " %d", row != rows.end() ? row->second.conv[p][j] : 0);
          std::fprintf(dump, "\n");
          const EncoderOut* trace = v.model->trace(read);
          std::fprintf(dump_model, "%d %d %u 0x%03X", x, sender, expected.tag, expected.status);
          for (int g = 0; g < kLatent; g++) std::fprintf(dump_model, " %u", expected.latent[g]);
          for (int g = 0; g < kLatent; g++) std::fprintf(dump_model, " %d", trace ? trace->dense_acc[g] : 0);
          for (int p = 0; p < kPairs; p++)
            for (int j = 0; j < 4; j++) std::fprintf(dump_model, " %d", trace ? trace->conv_acc[p][j] : 0);
          std::fprintf(dump_model, "\n");
          if (trace && row != rows.end() && !(expected.status & kEmpty)) {
            for (int p = 0; p < kPairs; p++) {
              for (int j = 0; j < 4; j++) {
                if (trace->conv_acc[p][j] != row->second.conv[p][j]) {
                  snprintf(text, sizeof text, "crossing %d (sender %d): conv_acc[%d][%d] expected %d seen %d", x, sender,
                           p, j, trace->conv_acc[p][j], row->second.conv[p][j]);
                  v.mismatch(text);
                }
              }
            }
            for (int g = 0; g < kLatent && row->second.have_dense; g++) {
              if (trace->dense_acc[g] != row->second.dense[g]) {
                snprintf(text, sizeof text, "crossing %d (sender %d): dense_acc[%d] expected %d seen %d", x, sender, g,
                         trace->dense_acc[g], row->second.dense[g]);
                v.mismatch(text);
              }
            }
          }
          if (row != rows.end()) rows.erase(row);
        }
      }
    }

    // Accumulator capture for the dump
    if (dump && !in_reset && x >= 0) {
      // Sums of position j are readable in MAC cycle j + 3 of slot M(r + 1)
      int j = -1;
      int read = 0;
      if (c == 10) {
        j = 0;
        read = x - 1;
      } else if (c <= 2) {
        j = c + 1;
        read = x - 2;
      }
      if (j >= 0 && read >= 0) {
        DumpRow& row = rows[read];
        for (int p = 0; p < kPairs; p++) row.conv[p][j] = sign_extend(wide_bits(backdoor.conv_sum, 18 * p, 18), 18);
      }
      if (c == 5 && x >= 4 && acc_words) {
        DumpRow& row = rows[x - 4];
        for (int g = 0; g < kLatent; g++) row.dense[g] = sign_extend(wide_bits(acc_words, 36 + 21 * g, 21), 21);
        row.have_dense = true;
      }
      while (!rows.empty() && rows.begin()->first < x - 40) rows.erase(rows.begin());
    }

    // I2C TARGET CHECKS
    if (oe != prev_oe) {
      if (scl || t - last_fall > kTargetValid) {
        snprintf(text, sizeof text, "cycle %" PRId64 ": sda_oe changed %s (%" PRId64 " cycles after SCL fell)", t,
                 scl ? "while SCL was high" : "too late", t - last_fall);
        fail(text);
      }
    }
    prev_oe = oe;
    while (next_sample < samples.size() && samples[next_sample].cycle <= t) {
      const Sample& sample = samples[next_sample++];
      const I2cByte& byte = seg.i2c.bytes()[sample.byte];
      const I2cOp& op = seg.i2c.ops()[byte.op];
      bool pin = sda && !oe;
      int key = sample.byte * 16 + sample.bit;
      if (sample.kind == 0) {
        if (oe) {
          snprintf(text, sizeof text, "I2C op %d byte %d bit %d: target drives SDA during a controller bit", byte.op,
                   sample.byte - op.first_byte, sample.bit);
          fail(text);
        }
        continue;
      }
      if (sample.kind == 1) {
        sampled_bit[key] = pin;
        if (sample.bit == 8) {
          if (pin == byte.target_ack) {
            snprintf(text, sizeof text, "I2C op %d (0x%04X) byte %d: %s expected, %s seen", byte.op, op.addr,
                     sample.byte - op.first_byte, byte.target_ack ? "ACK" : "NACK", pin ? "NACK" : "ACK");
            fail(text);
          }
        } else {
          read_bits[sample.byte] = static_cast<uint8_t>((read_bits[sample.byte] << 1) | (pin ? 1 : 0));
        }
      } else {
        auto it = sampled_bit.find(key);
        if (sample.kind == 3 && it != sampled_bit.end() && it->second != pin) {
          snprintf(text, sizeof text, "I2C op %d byte %d bit %d: SDA changed while SCL was high", byte.op,
                   sample.byte - op.first_byte, sample.bit);
          fail(text);
        }
        if (sample.kind == 2) sampled_bit[key + 1000000] = pin;
      }
      if (sample.kind == 1) {
        auto setup = sampled_bit.find(key + 1000000);
        if (setup != sampled_bit.end() && setup->second != pin) {
          snprintf(text, sizeof text, "I2C op %d byte %d bit %d: SDA not set up 50 ns before SCL rose", byte.op,
                   sample.byte - op.first_byte, sample.bit);
          fail(text);
        }
      }
      if (sample.kind == 1 && sample.bit == 7 && !byte.controller_drives && sample.byte == op.last_byte) {
        I2cOp& mutable_op = seg.i2c.ops()[byte.op];
        mutable_op.seen.clear();
        for (int b = op.data_byte; b <= op.last_byte; b++) mutable_op.seen.push_back(read_bits[b]);
        read_checks.push_back({byte.op, seg.stim.reads[op.read_id].hi + 2});
      }
    }
    for (auto it = read_checks.begin(); it != read_checks.end();) {
      if (variants[0].model->crossing() < it->second) {
        ++it;
        continue;
      }
      const I2cOp& op = seg.i2c.ops()[it->first];
      const RegRead& read = seg.stim.reads[op.read_id];
      for (Variant& v : variants) {
        std::string detail;
        if (!v.model->check_read(read, op.seen, &detail)) {
          snprintf(text, sizeof text, "register read 0x%04X x%d at crossings %d to %d: ", read.addr, read.count, read.lo,
                   read.hi);
          std::string bytes = " seen";
          for (uint8_t b : op.seen) {
            char hex[8];
            snprintf(hex, sizeof hex, " %02X", b);
            bytes += hex;
          }
          v.mismatch(text + detail + bytes);
        }
      }
      it = read_checks.erase(it);
    }
    for (auto it = window_checks.begin(); it != window_checks.end();) {
      if (x < it->second) {
        ++it;
        continue;
      }
      const I2cOp& op = seg.i2c.ops()[it->first];
      if (op.addr == 0x200 && op.data.size() >= 11 && op.data[10] == 0x01) {
        uint64_t data = 0;
        for (int b = 0; b < 8; b++) data |= uint64_t(op.data[b]) << (8 * b);
        int address = op.data[8] | ((op.data[9] & 1) << 8);
        uint8_t check = secded72_check_byte(secded72_encode(data));
        uint64_t seen_data = backdoor.data[address >> 8][address & 0xFF];
        uint8_t seen_check = backdoor.check[address];
        if (seen_data != data || seen_check != check) {
          snprintf(text, sizeof text,
                   "SRAM word 0x%03X written over I2C: macros hold 0x%016" PRIX64 "/0x%02X, backdoor encoding 0x%016" PRIX64
                   "/0x%02X",
                   address, seen_data, seen_check, data, check);
          fail(text);
        }
      }
      it = window_checks.erase(it);
    }

    // INPUTS FOR THIS CYCLE
    // Assertions are held off for as long after the release as the first slot
    // takes with a marker from power-up, also when the marker starts late.
    context_->assertOn(cycle_ >= assert_from);
    top_->rst_n = !in_reset;
    top_->i2c_addr = seg.i2c.device() & 7;
    bool marker = ((cycle_ % kSlotCycles) == marker_phase && cycle_ >= first_marker) || glitches.count(cycle_);
    top_->bx_marker = marker;

    // Fast command
    uint8_t code = kFcmdIdle;
    if (x >= 0 && x < static_cast<int>(seg.stim.fcmd.size())) code = seg.stim.fcmd[x];
    if (seg.first_cycle_access && cycle_ == release) code = kFcmdOrbitStart;
    uint8_t drive = code;
    if (c < 3 || c > 7) {
      fcmd_noise = static_cast<uint8_t>(fcmd_noise * 77 + 13);
      drive = static_cast<uint8_t>(code ^ fcmd_noise);
      if (in_reset || x < 0) drive = kFcmdIdle;
    }
    auto tr = transients.find(cycle_);
    if (tr != transients.end()) {
      for (const FcmdTransient* transient : tr->second) drive ^= transient->mask;
    }
    if (seg.first_cycle_access && cycle_ == release) drive = kFcmdOrbitStart;
    top_->fcmd = drive;

    // Links
    if (x != word_crossing) {
      for (int l = 0; l < kLinks; l++) {
        word_now[l] = lead.link_word(x, l);
        word_prev[l] = lead.link_word(x - 1, l);
      }
      word_crossing = x;
    }
    uint32_t valid = 0;
    for (int l = 0; l < kLinks; l++) {
      const LinkSetup& setup = seg.stim.links[l];
      uint32_t word = c >= setup.strobe_cycle ? word_now[l] : word_prev[l];
      bool strobe_now = (c == setup.strobe_cycle && lead.link_strobe(x, l)) || lead.extra_strobe(x, l) == c;
      if (seg.first_cycle_access && cycle_ == release) strobe_now = true;
      if (strobe_now) valid |= 1u << l;
      top_->link_data[l] = word;
    }
    auto df = data_flips.find(cycle_);
    if (df != data_flips.end()) {
      for (const LinkFault* fault : df->second) top_->link_data[fault->link] ^= 1u << fault->bit;
    }
    top_->link_valid = valid;

    // I2C controller
    while (next_level < seg.i2c.wave().size() && seg.i2c.wave()[next_level].cycle <= t) {
      const Level& level = seg.i2c.wave()[next_level++];
      if (scl && !level.scl) last_fall = level.cycle;
      scl = level.scl;
      sda = level.sda;
    }
    top_->scl_i = scl;
    top_->sda_i = sda && !oe;

    // Backdoor writes and ring flips
    auto bd = backdoor_at.find(cycle_);
    if (bd != backdoor_at.end()) {
      for (const BackdoorWrite* write : bd->second) {
        for (const auto& word : write->words) {
          backdoor.data[write->bank][word.first] = word.second;
          backdoor.check[write->bank * 256 + word.first] = secded72_check_byte(secded72_encode(word.second));
        }
      }
    }
    auto sf = sram_flips_at.find(cycle_);
    if (sf != sram_flips_at.end()) {
      for (const SramFlip* flip : sf->second) {
        if (flip->bit < 64) {
          backdoor.data[flip->address >> 8][flip->address & 0xFF] ^= uint64_t(1) << flip->bit;
        } else {
          backdoor.check[flip->address] ^= static_cast<uint8_t>(1u << (flip->bit - 64));
        }
      }
    }
    auto sc = sram_checks_at.find(cycle_);
    if (sc != sram_checks_at.end()) {
      for (const SramCheck* check : sc->second) {
        uint64_t data = backdoor.data[check->address >> 8][check->address & 0xFF];
        uint8_t code = backdoor.check[check->address];
        uint64_t expected_data = check->data;
        uint8_t expected = secded72_check_byte(secded72_encode(check->data));
        if (check->bit >= 64) expected ^= static_cast<uint8_t>(1u << (check->bit - 64));
        if (check->bit >= 0 && check->bit < 64) expected_data ^= uint64_t(1) << check->bit;
        if (data != expected_data || code != expected) {
          snprintf(text, sizeof text,
                   "crossing %d: SRAM word 0x%03X holds 0x%016" PRIX64 "/0x%02X, expected 0x%016" PRIX64 "/0x%02X", x,
                   check->address, data, code, expected_data, expected);
          fail(text);
        }
      }
    }
    auto fl = flips_at.find(cycle_);
    if (fl != flips_at.end()) {
      for (const RingFlip* flip : fl->second) {
        int set = lead.timebase(flip->read_crossing).weight_set;
        if (set < 0) {
          fail("ring flip on a frame without a loaded set");
          continue;
        }
        const Weights& weights = lead.weight_sets()[set];
        int group = flip->lane / 10;
        int local = flip->lane % 10;
        uint32_t* ring = backdoor.rings[group];
        int mac_now = ((c - 7) % 11 + 11) % 11;
        int found = -1;
        for (int shift = -1; shift <= 1 && found < 0; shift++) {
          bool all = true;
          for (int d = 0; d < kMacCycles; d++) {
            int m = (mac_now + shift + d + 2 * kMacCycles) % kMacCycles;
            int w = lane_weight(weights, flip->lane, m) & 0x3F;
            int expected = w | (parity7(w) << 6);
            int seen = static_cast<int>(wide_bits(ring, (local * kMacCycles + d) * 7, 7));
            if (seen != expected) all = false;
          }
          if (all) found = ((flip->mac_cycle - (mac_now + shift)) % kMacCycles + kMacCycles) % kMacCycles;
        }
        if (found < 0) {
          snprintf(text, sizeof text, "ring of lane %d does not hold the expected weights at crossing %d", flip->lane, x);
          fail(text);
          continue;
        }
        flip_wide_bit(ring, (local * kMacCycles + found) * 7 + flip->bit);
      }
    }

    if (cycle_hook) cycle_hook(*top_, *context_, x, c);

    // CLOCK
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
  }

  // Outcome
  for (Variant& v : variants) {
    while (v.model->crossing() < crossings) v.model->step();
  }
  for (const auto& check : read_checks) {
    const I2cOp& op = seg.i2c.ops()[check.first];
    const RegRead& read = seg.stim.reads[op.read_id];
    for (Variant& v : variants) {
      std::string detail;
      if (!v.model->check_read(read, op.seen, &detail)) {
        snprintf(text, sizeof text, "register read 0x%04X x%d at crossings %d to %d: ", read.addr, read.count, read.lo,
                 read.hi);
        v.mismatch(text + detail);
      }
    }
  }
  for (const I2cOp& op : seg.i2c.ops()) {
    if (op.end > int64_t(crossings) * kSlotCycles && index + 1 == segments_.size()) {
      fail("I2C transfer at 0x" + std::to_string(op.addr) + " did not finish within the run");
    }
  }
  if (dump) std::fclose(dump);
  if (dump_model) std::fclose(dump_model);
  size_t best = 0;
  for (size_t v = 1; v < variants.size(); v++) {
    if (variants[v].mismatches < variants[best].mismatches) best = v;
  }
  Variant& chosen = variants[best];
  if (variants.size() > 1) {
    snprintf(text, sizeof text, "segment %zu: closest model is landing %d of %zu candidates", index, chosen.landing,
             variants.size());
    messages_.push_back(text);
  }
  if (chosen.mismatches) {
    snprintf(text, sizeof text, "segment %zu: %d mismatches", index, chosen.mismatches);
    fail(text);
    for (const std::string& line : chosen.register_log) fail(line);
    for (const std::string& line : chosen.log) fail(line);
  }
  return true;
}

}  // namespace sl
