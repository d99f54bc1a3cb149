#include <algorithm>
#include <array>
#include <chrono>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "Vsl_top.h"
#include "sl_harness.h"
#include "sl_model.h"
#include "sl_setup.h"
#include "verilated.h"
#include "verilated_syms.h"

using namespace sl;

namespace {

struct Options {
  uint64_t seed = 1;
  int flips = 300;
  int heal_limit = 2 * kSlotCycles;  // cycles a flipped copy may stay different
  bool list = false;
};

// STIMULUS
// Traffic with on-time ORBIT_START codes, then a commit of a second weight
// set and a register read over I2C. Flips land from the commit write to the
// end of the read.
struct Plan {
  Segment segment;
  int start = 0;
  int end = 0;
};

bool build_plan(const Options& options, Plan* plan) {
  Segment& seg = plan->segment;
  const uint64_t seed = options.seed;
  Setup setup;
  setup.latency = 12;
  setup.align = 5;
  setup.orbit_len = 256;  // the landing of a write is uncertain by about 64 crossings
  setup.weights = random_weights(seed * 7 + 5);
  seg.stim.links = mixed_links(seed * 7 + 6, setup.align - 1);
  seg.stim.data = showers(seed * 7 + 7, 5, 20);
  int steady = standard_setup(seg, setup);
  if (steady < 0) return false;
  int landed = landing_hi(seg, static_cast<int>(seg.i2c.ops().size()) - 1);
  clear_all(seg, steady);
  int at = seg.op_done(static_cast<int>(seg.i2c.ops().size()) - 1) + 8;

  // New set in the shadow bank. The commit is moved until the model knows
  // which window it takes.
  Model preview = seg.preview();
  int shadow = preview.timebase(at).active_bank ? 0 : 1;
  backdoor_weights(seg, at, shadow, random_weights(seed * 7 + 8, 20, 25));
  CommitSearch search;
  search.span = setup.orbit_len;
  search.step = 3;
  search.commits = 2;
  int commit = -1;
  CommitRecord rec = place_commit(seg, at + 2, search, &commit);
  if (commit < 0 || rec.first < 0) return false;
  int read = seg.read(std::max(seg.op_done(commit), rec.pending_end_hi + 2), 0x0010, 3);

  plan->start = crossing_of(seg.i2c.ops()[commit].start);
  plan->end = seg.op_done(read) + 2;
  seg.stim.crossings = plan->end + setup.latency + 24;
  preview = seg.preview();
  for (int x = std::max(steady, landed + 41); x < seg.stim.crossings; x++) {
    if (preview.timebase(x).bx == setup.orbit_len - 1) seg.set_fcmd(x, kFcmdOrbitStart);
  }
  preview = seg.preview();
  return preview.problems().empty() && preview.commits().size() == 2 && preview.commits()[1].first >= 0 &&
         preview.commits()[1].first < plan->end;
}

// TRIPLICATED FLOPS
// A copy flop is the cell <register>.g_copy[k].copy_q[<bit>]$<type>, and the
// build gives it a cell variant whose state IQN is public.
struct Register {
  std::string name;
  std::vector<std::string> bits;               // bit index as written in the cell name
  std::vector<std::array<uint8_t*, 3>> state;  // per bit, per copy
};

bool find_registers(VerilatedContext& context, std::vector<Register>* registers, std::string* error) {
  const VerilatedScopeNameMap* scopes = context.scopeNameMap();
  if (!scopes) {
    *error = "no public scopes";
    return false;
  }
  const std::string top = "sl_top.";
  const std::string copy = ".g_copy[";
  const std::string field = "].copy_q";
  std::map<std::string, std::map<std::string, std::array<uint8_t*, 3>>> found;
  for (const auto& entry : *scopes) {
    const std::string& scope = entry.first;
    size_t begin = scope.find(top);
    size_t at = scope.find(copy);
    if (begin == std::string::npos || at == std::string::npos || scope.compare(at + 9, field.size(), field) != 0)
      continue;
    begin += top.size();
    int index = scope[at + 8] - '0';
    if (index < 0 || index > 2) {
      *error = "unexpected copy index in " + scope;
      return false;
    }
    std::string bit = scope.substr(at + 9 + field.size());
    bit = bit.substr(0, bit.find('$'));
    const VerilatedVarNameMap* vars = entry.second->varsp();
    auto var = vars ? vars->find("IQN") : VerilatedVarNameMap::const_iterator();
    if (!vars || var == vars->end()) {
      *error = "no public flop state in " + scope;
      return false;
    }
    auto& copies = found[scope.substr(begin, at - begin)][bit];
    if (copies[index]) {
      *error = "two cells for " + scope;
      return false;
    }
    copies[index] = static_cast<uint8_t*>(var->second.datap());
  }
  for (const auto& [name, bits] : found) {
    Register reg;
    reg.name = name;
    for (const auto& [bit, copies] : bits) {
      if (!copies[0] || !copies[1] || !copies[2]) {
        *error = "register " + name + " lacks a copy of bit " + bit;
        return false;
      }
      reg.bits.push_back(bit);
      reg.state.push_back(copies);
    }
    registers->push_back(reg);
  }
  if (registers->empty()) {
    *error = "no triplicated flops in the netlist";
    return false;
  }
  return true;
}

bool agrees(const Register& reg) {
  for (const auto& copies : reg.state) {
    if ((*copies[0] & 1) != (*copies[1] & 1) || (*copies[1] & 1) != (*copies[2] & 1)) return false;
  }
  return true;
}

int disagreeing(const std::vector<Register>& registers, std::string* first) {
  int count = 0;
  for (const Register& reg : registers) {
    if (agrees(reg)) continue;
    if (count++ == 0) *first = reg.name;
  }
  return count;
}

// FLIPS
struct Flip {
  int reg = 0;
  int bit = 0;
  int copy = 0;
  int64_t due = 0;      // segment cycle
  int64_t applied = -1;
  int64_t healed = -1;
};

struct Tally {
  int flips = 0;
  int64_t heal_max = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    auto value = [&]() { return i + 1 < argc ? std::string(argv[++i]) : std::string(); };
    if (arg == "--seed") options.seed = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--flips") options.flips = std::atoi(value().c_str());
    else if (arg == "--list") options.list = true;
    else if (arg[0] != '+') {
      std::printf("unknown option %s\n", arg.c_str());
      return 2;
    }
  }

  Plan plan;
  if (!build_plan(options, &plan)) {
    std::printf("FAIL the stimulus plan could not be built\n");
    return 1;
  }
  const int64_t span_cycles = int64_t(plan.end - plan.start) * kSlotCycles;
  std::printf("stimulus: %d crossings, flips from crossing %d to %d\n", plan.segment.stim.crossings, plan.start,
              plan.end);

  // Registers are drawn in turn from a shuffled order, so that each gets
  // its share, and the copy, bit and cycle at random.
  std::vector<Register> registers;
  std::vector<Flip> flips;
  std::vector<Tally> tally;
  std::string error;
  bool ready = false;
  size_t next = 0;
  int64_t settle_max = 0;
  int deferred = 0;
  int latent = 0;
  int64_t cycle = 0;

  Harness harness({plan.segment}, "gl_upset_frames", options.seed, argc, argv);
  harness.cycle_hook = [&](Vsl_top&, VerilatedContext& context, int x, int c) {
    cycle = int64_t(x) * kSlotCycles + c;
    if (!ready) {
      ready = true;
      if (!find_registers(context, &registers, &error)) return;
      tally.resize(registers.size());
      std::vector<int> order(registers.size());
      for (size_t r = 0; r < order.size(); r++) order[r] = static_cast<int>(r);
      Random random(mix(options.seed * 1000003ull + 0x6A1ull));
      for (size_t r = order.size(); r > 1; r--) std::swap(order[r - 1], order[random.next() % r]);
      for (int i = 0; i < options.flips; i++) {
        Flip flip;
        flip.reg = order[i % order.size()];
        flip.bit = static_cast<int>(random.next() % registers[flip.reg].bits.size());
        flip.copy = static_cast<int>(random.next() % 3);
        flip.due = int64_t(plan.start) * kSlotCycles + span_cycles * i / options.flips +
                   static_cast<int64_t>(random.next() % kSlotCycles);
        flips.push_back(flip);
      }
      size_t bits = 0;
      for (const Register& reg : registers) bits += reg.bits.size();
      std::printf("netlist: %zu triplicated registers, %zu flops in each copy\n", registers.size(), bits);
      if (options.list) {
        for (const Register& reg : registers) std::printf("REGISTER %s %zu\n", reg.name.c_str(), reg.bits.size());
      }
      std::fflush(stdout);
    }
    if (!error.empty() || x < plan.start) return;

    // Healing of the last flip
    if (next > 0 && flips[next - 1].healed < 0) {
      Flip& last = flips[next - 1];
      std::string first;
      if (disagreeing(registers, &first) == 0) {
        last.healed = cycle;
        Tally& t = tally[last.reg];
        t.heal_max = std::max(t.heal_max, cycle - last.applied);
        settle_max = std::max(settle_max, cycle - last.applied);
      } else if (cycle - last.applied > options.heal_limit) {
        latent++;
        std::printf("LATENT %s.g_copy[%d].copy_q%s flipped at crossing %" PRId64 " cycle %" PRId64
                    ": %s still disagrees after %d cycles\n",
                    registers[last.reg].name.c_str(), last.copy, registers[last.reg].bits[last.bit].c_str(),
                    last.applied / kSlotCycles, last.applied % kSlotCycles, first.c_str(), options.heal_limit);
        last.healed = cycle;
      }
    }

    // Next flip, once every register agrees
    if (next < flips.size() && cycle >= flips[next].due) {
      if (next > 0 && flips[next - 1].healed < 0) {
        deferred++;
        return;
      }
      std::string first;
      if (disagreeing(registers, &first) != 0) {
        error = "copies of " + first + " disagree before a flip";
        return;
      }
      Flip& flip = flips[next++];
      *registers[flip.reg].state[flip.bit][flip.copy] ^= 1;
      flip.applied = cycle;
      tally[flip.reg].flips++;
      if (std::getenv("SL_GL_VERBOSE"))
        std::printf("FLIP %zu %s.g_copy[%d].copy_q%s at crossing %d cycle %d\n", next - 1,
                    registers[flip.reg].name.c_str(), flip.copy, registers[flip.reg].bits[flip.bit].c_str(), x, c);
    }
  };

  auto started = std::chrono::steady_clock::now();
  bool pass = harness.run();
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  if (!error.empty()) {
    std::printf("FAIL %s\n", error.c_str());
    return 1;
  }

  // REPORT
  std::map<std::string, std::pair<int, int>> units;
  for (size_t r = 0; r < registers.size(); r++) {
    const Register& reg = registers[r];
    std::printf("REGISTER %-40s %4zu bits %4d flips, copies agree again after %" PRId64 " cycles at most\n",
                reg.name.c_str(), reg.bits.size(), tally[r].flips, tally[r].heal_max);
    std::string unit = reg.name.substr(0, reg.name.find('.'));
    units[unit].first++;
    units[unit].second += tally[r].flips;
  }
  for (const auto& [unit, count] : units)
    std::printf("UNIT %-8s %3d registers %4d flips\n", unit.c_str(), count.first, count.second);
  int applied = static_cast<int>(next);
  std::set<int> registers_hit;
  std::set<std::tuple<int, int, int>> flops_hit;
  for (int i = 0; i < applied; i++) {
    registers_hit.insert(flips[i].reg);
    flops_hit.insert({flips[i].reg, flips[i].bit, flips[i].copy});
  }
  std::printf("RESULT flips %d of %d into %zu registers and %zu distinct flops, deferred cycles %d, latent %d, "
              "slowest recovery %" PRId64 " cycles, harness %s, %.0f s\n",
              applied, options.flips, registers_hit.size(), flops_hit.size(), deferred, latent, settle_max,
              pass ? "PASS" : "FAIL", seconds);
  bool ok = pass && applied == options.flips && latent == 0;
  std::printf("%s gl_upset\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}
