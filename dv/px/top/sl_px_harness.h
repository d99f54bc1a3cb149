#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "sl_px_model.h"

class Vsl_px_top;
class VerilatedContext;

namespace slpx {

// I2C CONTROLLER TIMING
// 1 MHz on the 320 MHz core clock: 176 cycles low and 144 high, inside the
// Fast-mode Plus minimums of 160 and 84.
constexpr int kSclLow = 176;
constexpr int kSclHigh = 144;
constexpr int kDataDelay = 60;    // controller changes SDA this long after SCL falls
constexpr int kStartHold = 96;    // tHD;STA, tSU;STA and tSU;STO
constexpr int kBusFree = 176;     // tBUF
constexpr int kTargetDelay = 40;  // latest target SDA change after SCL falls
constexpr int kLandMargin = 64;   // a written byte reaches its register by the ACK clock falling edge plus this

enum class I2cKind { kWrite, kRead, kProbe };

struct I2cByte {
  int op = 0;
  bool controller_drives = true;  // address and written bytes
  bool controller_ack = false;    // read bytes: ACK from the controller
  uint8_t value = 0;
  int64_t rise[9] = {};
  int64_t fall[9] = {};
};

struct I2cOp {
  I2cKind kind = I2cKind::kWrite;
  uint8_t device = 0;
  uint16_t addr = 0;
  std::vector<uint8_t> data;
  int count = 0;
  int first_byte = 0;
  int data_byte = 0;  // first data byte, read or written
  int64_t start = 0;
  int64_t end = 0;
  bool expect_ack = true;  // the target must answer its address
};

struct Level {
  int64_t cycle;
  bool scl;
  bool sda;
};

// Bus waveform of the controller, in cycles from cycle 0 of the first slot
class I2cSchedule {
 public:
  int add(I2cOp op, int64_t earliest);
  const std::vector<I2cOp>& ops() const { return ops_; }
  const std::vector<I2cByte>& bytes() const { return bytes_; }
  const std::vector<Level>& wave() const { return wave_; }
  int64_t free_at() const { return free_; }

 private:
  void level(int64_t t, bool scl, bool sda) { wave_.push_back({t, scl, sda}); }
  int64_t start_condition(int64_t t);
  int64_t repeated_start(int64_t fall);
  int64_t stop_condition(int64_t fall);
  int64_t send_byte(int op, int64_t fall, uint8_t value, bool controller, bool controller_ack);

  std::vector<I2cOp> ops_;
  std::vector<I2cByte> bytes_;
  std::vector<Level> wave_;
  int64_t free_ = 0;
};

inline int64_t crossing_of(int64_t cycle) {
  return cycle >= 0 ? cycle / kSlotCycles : -((-cycle + kSlotCycles - 1) / kSlotCycles);
}

// PIXEL MATRIX
// Each group drains its hits in order, one per cycle at most. A hit is
// offered from its release cycle on, and a late head holds the ones behind it.
struct Pending {
  uint32_t record;
  int64_t release;  // cycle from the first slot
};

class Matrix {
 public:
  explicit Matrix(uint64_t seed) : rng(seed) {}
  std::array<std::deque<Pending>, kGroups> drains;
  std::mt19937_64 rng;
  int64_t now = 0;  // cycle 0 of the crossing being generated

  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }
  uint32_t random_record(int ts) { return make_record(ts, uniform(0, 7), uniform(0, 511), uniform(0, 15)); }
  void push(int group, uint32_t record, int delay = 0) { drains[group].push_back({record, now + delay}); }
  // A cluster of hits of this crossing, released within spread cycles
  void cluster(int group, int ts, int hits, int spread = 0);
  size_t backlog(int group) const { return drains[group].size(); }
};

// FAULTS IN THE MACRO MODELS AND COUNT STORES
// The stored word is found as the one entry of the group's hit-memory
// macros, the table macros, the queue macro or the group's count array that
// changed between cycle 0 of `watch` and cycle `cycle` of `at`, where the
// bits are flipped. The held closing count is one register, flipped in that
// cycle whether it changed or not. For the hit memory the record is the one
// taken on the group in those crossings.
// A queue word may hold bits that no entry uses, so a queue fault flips
// bits that the write raised from 0 to 1: entry n of `bits` picks the n-th
// of them, counted from bit 0 and wrapping.
struct Fault {
  FaultTarget target = FaultTarget::kHitMemory;
  int group = 0;
  int64_t row = -1;  // table: crossing of the row, queue: decode crossing of the trigger
  int64_t watch = 0;
  int64_t at = 0;
  std::vector<int> bits;  // positions flipped in the stored word
  int cycle = 1;
};

// TEST PLAN OF ONE RESET SEGMENT
struct Outcome;

struct Plan {
  int64_t crossings = 0;  // slots run in this segment
  std::map<int64_t, uint8_t> fcmd;
  I2cSchedule i2c;
  uint8_t strap = 5;
  std::function<void(Matrix&, int64_t crossing, int ts)> traffic;
  std::vector<std::pair<int64_t, int>> marker_glitches;  // crossing and cycle of a marker off cycle 0
  int reset_low = 24;          // cycles of rst_n low before the segment
  int reset_cycle = -1;        // cycle of crossing `crossings` in which rst_n falls for the next segment
  bool first_cycle_access = false;  // marker, drains, fast command and I2C START in the first cycle after reset
  bool quiet_end = true;       // no trigger left behind: every event must have left by the end
  std::vector<Fault> faults;
  // Called at each strobe with the words on the links. It may add commands
  // for later crossings.
  std::function<void(Plan&, int64_t crossing, const std::array<uint32_t, kLinks>& words)> on_strobe;
  bool mutate = false;         // also score mutated copies of what was seen, each must fail
  std::vector<std::function<void(const Outcome&, std::vector<std::string>&)>> checks;

  // Plan building, in crossings of this segment
  uint8_t device() const { return static_cast<uint8_t>(0x28 | (strap & 7)); }
  int write(int64_t crossing, uint16_t addr, std::vector<uint8_t> data);
  int read(int64_t crossing, uint16_t addr, int count);
  int probe(int64_t crossing, uint8_t device);
  int64_t done(int op) const { return crossing_of(i2c.ops()[op].end) + 1; }
  int64_t last_done() const { return crossing_of(i2c.free_at()) + 1; }
  // Writes the shadow set and sends a RESYNC, returns the crossing after it
  int64_t configure(int64_t crossing, const RunConfig& config);
  int64_t read_counters(int64_t crossing);  // every counter, returns the crossing after the read
  int64_t read_status(int64_t crossing);    // ERROR, STATUS, EVENT_COUNT, QUEUE_LEVEL and the active set
  void command(int64_t crossing, uint8_t code) { fcmd[crossing] = code; }
};

// OBSERVATIONS
struct ReadByte {
  int op = 0;
  int index = 0;  // byte of the transfer
  uint16_t addr = 0;
  int64_t lo = 0;
  int64_t hi = 0;
  uint8_t value = 0;
};

struct Observed {
  Inputs inputs;
  std::vector<std::array<uint32_t, kLinks>> words;  // at each strobe, by crossing
  int64_t observed = 0;        // crossings whose strobe cycle was simulated
  std::vector<uint16_t> busy;  // per crossing, bit q busy in cycle q, bit 8 + q sampled
  std::vector<ReadByte> reads;
  bool cut_by_reset = false;
  int64_t max_stall = 0;
  int64_t stalls_allowed = 0;  // stalls of drains above 4 records in a crossing
};

// Parsed event on the links
struct SeenEvent {
  int64_t header_crossing = 0;
  int header_link = 0;
  int64_t trailer_crossing = -1;
  int trailer_link = 0;
  uint32_t header = 0;
  std::vector<uint32_t> hits;
  uint32_t trailer = 0;
  bool complete = false;
  int trigger = -1;
};

struct Outcome {
  const Plan* plan = nullptr;
  const Observed* seen = nullptr;
  const Model* model = nullptr;
  std::vector<SeenEvent> events;
  std::map<int, int64_t> counters;  // last value read of each counter
  int64_t events_compared = 0;
  int64_t hits_compared = 0;
  int64_t max_header_latency = -1;  // over triggers that met an idle queue
  int64_t isolated_triggers = 0;
  int64_t busy_cycles = 0;
  int64_t idle_words_allowed = 0;  // IDLE words excused by double-error records
  const QueueResult* queue = nullptr;
  int skipped = 0;
  int lost = 0;
  int cut = 0;
};

// FAILURE LOG
// Keeps a few messages of each kind (the text without its numbers) and
// counts the rest, so that one frequent fault cannot hide another.
class FailureLog {
 public:
  void add(const std::string& text);
  int count() const { return count_; }
  std::vector<std::string> lines() const;

 private:
  int count_ = 0;
  std::vector<std::string> kept_;
  std::map<std::string, int> per_kind_;
};

// MACRO MODELS AND COUNT STORES REACHED THROUGH THE PUBLIC SCOPES
struct MacroArray {
  std::string name;
  uint8_t* data = nullptr;
  int bytes = 0;  // per entry
  int bits = 0;
  int entries = 0;
};

// HARNESS
class Harness {
 public:
  Harness(std::vector<Plan> plans, std::string name, uint64_t seed, int argc, char** argv);
  ~Harness();
  bool run();

 private:
  bool run_segment(size_t index);
  void fail(const std::string& text);
  bool find_macros(bool queue, bool counts);
  std::vector<MacroArray>* macros_of(const Fault& fault);

  std::vector<Plan> plans_;
  std::string name_;
  uint64_t seed_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vsl_px_top> top_;
  int64_t cycle_ = 0;
  FailureLog failures_;
  std::array<std::vector<MacroArray>, kGroups> hit_banks_;  // by bank, address bit 8
  std::vector<MacroArray> table_banks_;
  std::vector<MacroArray> queue_banks_;
  std::array<std::vector<MacroArray>, kGroups> count_arrays_;
  std::array<std::vector<MacroArray>, kGroups> held_counts_;
};

// SCOREBOARD
// Runs the model over what was observed and compares event by event.
bool score(const Plan& plan, const Observed& seen, std::vector<std::string>& failures, Outcome* outcome,
           std::string* summary);

// Mutated copies of an observation, one fault each, with its name
std::vector<std::pair<std::string, Observed>> mutations(const Observed& seen);

}  // namespace slpx
