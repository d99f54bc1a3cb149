#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

namespace slpx {

// BLOCK CONSTANTS
constexpr int kGroups = 8;
constexpr int kLinks = 4;
constexpr int kSlotCycles = 8;
constexpr int kTsModulus = 512;
constexpr int kMemWords = 512;
constexpr int kQueueDepth = 32;
constexpr int kSkipRuns = 4;
constexpr int kSkipRunMax = 65535;
constexpr int kOutFifoWords = 16;
constexpr int kSinceMax = 1023;
constexpr int kCounters = 45;
constexpr uint32_t kIdleWord = 0x2AAAAAAAu;
constexpr uint16_t kSkipBx = 4095;

// Crossings between a trailer entering the output FIFO and leaving on a link,
// plus the pop pulse and one crossing of slack on each side
constexpr int kPopBefore = kOutFifoWords / kLinks + 2;
constexpr int kPopAfter = 1;

// FAST COMMANDS
constexpr uint8_t kFcmdIdle = 0x00;
constexpr uint8_t kFcmdOrbitStart = 0x1E;
constexpr uint8_t kFcmdLinkReset = 0x2D;
constexpr uint8_t kFcmdCounterReset = 0x33;
constexpr uint8_t kFcmdTrigger = 0x4B;
constexpr uint8_t kFcmdResync = 0x55;

struct FcmdDecode {
  uint8_t code = 0;  // corrected codeword, IDLE when detected
  bool corrected = false;
  bool detected = false;
};

FcmdDecode decode_fcmd(uint8_t byte);
extern const std::array<uint8_t, 16> kFcmdCodewords;

// COUNTER INDICES
enum Counter {
  kCntLate = 0,
  kCntOrder = 8,
  kCntFull = 16,
  kCntTrigger = 24,
  kCntSkipped = 25,
  kCntEvents = 26,
  kCntSkipLost = 27,
  kCntMemSingle = 28,
  kCntMemDouble = 29,
  kCntBufSingle = 30,
  kCntBufDouble = 31,
  kCntTmr = 32,
  kCntFcmdCorrected = 38,
  kCntFcmdDetected = 39,
  kCntOrbitError = 40,
  kCntPhaseError = 41,
  kCntResync = 42,
  kCntDiscardedRecords = 43,
  kCntDiscardedEntries = 44,
};

// REGISTERS
constexpr uint16_t kRegId = 0x0000;
constexpr uint16_t kRegVersion = 0x0001;
constexpr uint16_t kRegControl = 0x0002;
constexpr uint16_t kRegStatus = 0x0003;
constexpr uint16_t kRegError = 0x0005;
constexpr uint16_t kRegLatency = 0x0010;
constexpr uint16_t kRegWindow = 0x0012;
constexpr uint16_t kRegDrain = 0x0013;
constexpr uint16_t kRegGroupMask = 0x0014;
constexpr uint16_t kRegSizeLimit = 0x0016;
constexpr uint16_t kRegBusyLevel = 0x0018;
constexpr uint16_t kRegOrbitLen = 0x001A;
constexpr uint16_t kRegBx = 0x0040;
constexpr uint16_t kRegOrbitCount = 0x0042;
constexpr uint16_t kRegEventCount = 0x0046;
constexpr uint16_t kRegQueueLevel = 0x0048;
constexpr uint16_t kRegActive = 0x0040;  // offset of the active copy
constexpr uint16_t kRegCounter = 0x0300;

constexpr uint8_t kControlClearCounters = 0x02;
constexpr uint8_t kControlClearErrors = 0x04;
constexpr uint8_t kErrorConfigRefused = 0x01;
constexpr uint8_t kErrorSkipOverflow = 0x02;
constexpr uint8_t kErrorResyncNeeded = 0x04;
constexpr uint8_t kErrorUnmapped = 0x80;

// RUN CONFIGURATION
struct RunConfig {
  int latency = 400;
  int window = 2;
  int drain = 16;
  int mask = 0xFF;
  int size_limit = 1023;
  int busy_level = 24;
  int orbit_len = 3564;

  bool valid() const;
  bool operator==(const RunConfig&) const = default;
};

// Shadow register bytes of a configuration, address and value
std::vector<std::pair<uint16_t, uint8_t>> shadow_bytes(const RunConfig& config);

// OUTPUT WORDS
enum Flag {
  kFlagResync = 1 << 0,
  kFlagNoData = 1 << 1,
  kFlagMemError = 1 << 2,
  kFlagHitsLost = 1 << 3,
  kFlagTruncated = 1 << 4,
  kFlagSkipped = 1 << 5,
};

enum WordKind { kWordIdle = 0, kWordHeader = 1, kWordHit = 2, kWordTrailer = 3 };

inline int word_kind(uint32_t word) { return static_cast<int>(word >> 30); }
uint32_t header_word(int number, int bx);
uint32_t hit_word(int group, uint32_t record, int offset);
uint32_t trailer_word(int hits, int flags, uint8_t crc);
uint8_t crc_word(uint8_t crc, uint32_t word);
std::string flag_names(int flags);

// Record fields
inline int record_ts(uint32_t record) { return static_cast<int>((record >> 16) & 0x1FF); }
inline uint32_t make_record(int ts, int column, int row, int tot) {
  return (uint32_t(ts & 0x1FF) << 16) | (uint32_t(column & 7) << 13) | (uint32_t(row & 0x1FF) << 4) | uint32_t(tot & 0xF);
}

// OBSERVATIONS OF ONE RESET SEGMENT
// Crossings count from the first slot (crossing 0). A window [lo, hi] gives
// the crossings in which an I2C access may have reached the register file.
struct Handshake {
  int64_t crossing = 0;
  int cycle = 0;
  int group = 0;
  uint32_t record = 0;
};

struct Access {
  int64_t lo = 0;
  int64_t hi = 0;
  uint16_t addr = 0;
  bool write = false;
  uint8_t data = 0;
};

// Bits flipped by the testbench in a stored hit-memory word, BX table row,
// trigger-queue entry, count entry or held closing count
enum class FaultTarget { kHitMemory, kTableRow, kQueueEntry, kCountEntry, kHeldCount };

struct Injection {
  FaultTarget target = FaultTarget::kHitMemory;
  int64_t crossing = 0;  // placed in cycle 1 of this crossing
  int64_t record = -1;   // hit memory: index of the handshake in Inputs::records
  int64_t row = -1;      // table: crossing whose row was hit
  int64_t trigger = -1;  // queue: decode crossing of the trigger whose entry was hit
  int group = -1;        // count entry and held count
  int bits = 1;
};

struct Inputs {
  int64_t crossings = 0;             // observed slots
  std::vector<uint8_t> fcmd;         // stable byte of each crossing
  std::vector<Handshake> records;    // in the order taken
  std::vector<Access> accesses;      // register accesses in bus order
  std::vector<int64_t> phase_errors; // crossing of each marker off cycle 0
  std::vector<Injection> injections;
};

// EXPECTATIONS
enum class HitState { kAccepted, kUnknown };

struct ExpectedHit {
  int group = 0;
  uint32_t record = 0;
  int offset = 0;
  HitState state = HitState::kAccepted;
  int flipped = 0;  // bits flipped in the stored word before the capture
};

enum class TriggerClass { kUnknown, kCaptured, kSkipped, kLost };

struct Trigger {
  int64_t decode = 0;   // crossing k of the TRIGGER
  int epoch = 0;
  int number = 0;
  int64_t window = 0;   // first crossing t
  int width = 1;
  int bx = 0;
  bool no_data = false;
  int size_limit = 1023;
  std::vector<ExpectedHit> hits;  // group order, then arrival order
  bool lost = false;              // a window crossing is marked lost
  int row_double = 0;             // rows of t - 1 and the window read with a double error
  bool label_lost = false;        // among them the row of t
  int row_single = 0;             // rows read with a single error
  bool count_error = false;       // window ends at or after a count lost to a double error
  // Pop window of its queue entry, in crossings before whose capture the
  // entry may be gone, from the trailer seen on the links
  int64_t pop_lo = INT64_MAX / 4;
  int64_t pop_hi = INT64_MAX / 4;
  TriggerClass cls = TriggerClass::kUnknown;  // as seen on the links
  // What the links showed of its event
  bool seen = false;
  bool complete = false;
  bool cut = false;          // ended by a RESYNC trailer
  int64_t trailer = -1;      // crossing of the strobe that carried the trailer
};

struct Epoch {
  int64_t start = 0;        // crossing s
  int64_t end = 0;          // crossing after the last of the epoch
  int64_t resync = -1;      // decode crossing of the RESYNC that ends it, -1 for none
  RunConfig config;
  bool refused = false;     // its RESYNC refused the shadow set
  int first_trigger = 0;
  int end_trigger = 0;
};

// A counter as an interval of values, built from increments that land in a
// window of crossings
struct CounterTrack {
  struct Step {
    int64_t lo;  // first crossing that surely includes it
    int64_t hi;  // first crossing that may include it
    int64_t min_amount;
    int64_t max_amount;
  };
  std::vector<Step> steps;
  std::vector<std::pair<int64_t, int64_t>> clears;  // landing windows
  void add(int64_t may_from, int64_t sure_from, int64_t min_amount, int64_t max_amount) {
    steps.push_back({sure_from, may_from, min_amount, max_amount});
  }
  std::pair<int64_t, int64_t> value(int64_t lo, int64_t hi) const;  // read in crossings lo..hi
};

// Oracle for an acceptance that the specification leaves open: 1 taken,
// 0 dropped, -1 not seen
using Oracle = std::function<int(int group, int64_t ts, uint32_t record)>;

// REFERENCE MODEL
class Model {
 public:
  explicit Model(const Inputs& inputs);

  // Pass 1: slot, commands, triggers and run configuration
  void run_commands();
  // Pass 2: acceptance, closing and event content, with the pop windows set
  void run_lanes(const Oracle& oracle);

  const Inputs& inputs() const { return in_; }
  std::vector<Trigger>& triggers() { return triggers_; }
  const std::vector<Trigger>& triggers() const { return triggers_; }
  const std::vector<Epoch>& epochs() const { return epochs_; }
  int epoch_of(int64_t crossing) const;
  const RunConfig& config_at(int64_t crossing) const { return epochs_[epoch_of(crossing)].config; }

  int bx(int64_t crossing) const { return bx_[crossing]; }
  int64_t orbit(int64_t crossing) const { return orbit_[crossing]; }
  int event_count(int64_t crossing) const { return event_count_[crossing]; }  // at the end of the crossing
  int64_t since(int64_t crossing) const;
  bool command(int64_t crossing, uint8_t code) const;

  CounterTrack& counter(int index) { return counters_[index]; }
  const CounterTrack& counter(int index) const { return counters_[index]; }

  // Error bits: crossing windows in which a bit may be set
  void add_error(uint8_t bit, int64_t lo, int64_t hi) { error_sets_.push_back({bit, lo, hi}); }
  std::pair<uint8_t, uint8_t> error_value(int64_t lo, int64_t hi) const;  // (surely set, may be set)

  // Register reads in crossings lo..hi. A live multi-byte value is captured
  // when its lowest byte is read.
  bool live_register(uint16_t addr, uint16_t* base, int* bytes) const;
  std::set<uint64_t> live_values(uint16_t base, int64_t lo, int64_t hi) const;
  std::set<uint8_t> byte_values(uint16_t addr, int64_t lo, int64_t hi) const;
  std::function<std::set<int>(int64_t lo, int64_t hi)> queue_levels;  // from the queue check
  std::function<std::set<int>(int64_t lo, int64_t hi)> busy_levels;

  const std::vector<std::string>& problems() const { return problems_; }
  void problem(const std::string& text) { if (problems_.size() < 200) problems_.push_back(text); }

  // Lane results
  int64_t accepted(int group) const { return accepted_[group]; }
  int64_t unknown_acceptances() const { return unknown_; }

 private:
  struct ErrorSet {
    uint8_t bit;
    int64_t lo;
    int64_t hi;
  };

  const Inputs& in_;
  std::vector<uint8_t> decoded_;
  std::vector<int> bx_;
  std::vector<int64_t> orbit_;
  std::vector<int> event_count_;
  std::vector<Trigger> triggers_;
  std::vector<Epoch> epochs_;
  std::vector<int> epoch_index_;  // per crossing
  std::array<CounterTrack, kCounters> counters_;
  std::vector<ErrorSet> error_sets_;
  std::vector<std::pair<int64_t, int64_t>> error_clears_;
  std::vector<std::string> problems_;
  std::array<int64_t, kGroups> accepted_{};
  int64_t unknown_ = 0;
};

// Address decode of the register map
bool reg_mapped(uint16_t addr);
bool reg_writable(uint16_t addr);  // shadow or CONTROL
uint8_t shadow_mask(uint16_t addr);

// QUEUE
// The queue count follows the trailers seen on the links, so the count,
// busy and the skip decisions are exact. A RESYNC that finds the readout
// between two events leaves two cases open: a skip run cut between two of
// its events leaves the count at the RESYNC or with its last trailer sent,
// and the entry the readout was on may be counted in counter 44.
struct QueueResult {
  bool ok = true;
  std::vector<std::string> messages;
  std::vector<std::pair<int, int>> count;        // per crossing, count taken in cycle 0 (low, high)
  std::vector<int> entering;                     // per crossing, entries that enter in it
  std::vector<TriggerClass> decided;             // per trigger
  std::vector<int64_t> enter;                    // per trigger, crossing its entry entered, -1 for none
  std::map<int64_t, std::pair<int, int>> discarded;  // RESYNC decode crossing -> counter 44 increment, low and high
  std::vector<std::pair<int64_t, int64_t>> dropped;  // (entry crossing, RESYNC crossing) of entries dropped unsent
  std::map<int64_t, int> runs_dropped;           // RESYNC decode crossing -> skip runs still waiting
  int64_t busy_cycles = 0;                       // busy samples compared
};

// busy: per crossing, bit q is busy in cycle q and bit 8 + q marks it sampled
QueueResult run_queue(const Model& model, const std::vector<uint16_t>& busy);

// Self-check of the model's encoders and rules, without a design
bool model_self_check(std::string* report);

}  // namespace slpx
