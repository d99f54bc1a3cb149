#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

namespace sl {

// CONSTANTS
constexpr int kLinks = 12;
constexpr int kChannels = 48;
constexpr int kTiles = 3;
constexpr int kFilters = 8;
constexpr int kPairs = 24;
constexpr int kActs = 96;
constexpr int kLatent = 16;
constexpr int kLanes = 224;
constexpr int kMacCycles = 11;
constexpr int kGroups = 23;
constexpr int kBankWords = 253;
constexpr int kSlotCycles = 11;
constexpr int kWarmup = 32;
constexpr int kPipeDepth = 5;
constexpr int kHistDepth = 16;
constexpr int kCounters = 20;
constexpr int kReloadWindow = 25;
constexpr int kLoadCrossings = 23;
constexpr int kMinOrbit = 64;
constexpr int kSramWords = 512;
constexpr int kInitCycles = 512;
constexpr uint32_t kSyncWord = 0x25C31E5Bu;

enum Status : uint16_t {
  kEmpty = 1 << 0,
  kNotLoaded = 1 << 1,
  kReload = 1 << 2,
  kSync = 1 << 3,
  kStamp = 1 << 4,
  kLaneDown = 1 << 5,
  kLaneErr = 1 << 6,
  kZeroSum = 1 << 7,
  kSaturated = 1 << 8,
  kWeightErr = 1 << 9,
  kOrbitErr = 1 << 10,
  kSetId = 1 << 11,
};

enum Counter {
  kCntSramSingle = 7,
  kCntSramDouble = 8,
  kCntAlignEcc = 9,
  kCntDlineEcc = 10,
  kCntRingRepair = 11,
  kCntFcmdCorrected = 12,
  kCntFcmdDetected = 13,
  kCntOrbitError = 14,
  kCntLockLoss = 15,
  kCntStamp = 16,
  kCntDropped = 17,
  kCntHistEcc = 18,
  kCntPhase = 19,
};

enum ErrorBit : uint8_t {
  kErrShadowRefused = 1 << 0,
  kErrCommitBusy = 1 << 1,
  kErrCommitLatency = 1 << 2,
  kErrCommitOrbit = 1 << 3,
  kErrCommitSram = 1 << 4,
  kErrActiveWrite = 1 << 5,
  kErrLoadFail = 1 << 6,
  kErrUnmapped = 1 << 7,
};

enum class Command { kIdle, kOrbitStart, kLinkReset, kCounterReset, kReserved };

constexpr uint8_t kFcmdIdle = 0x00;
constexpr uint8_t kFcmdOrbitStart = 0x1E;
constexpr uint8_t kFcmdLinkReset = 0x2D;
constexpr uint8_t kFcmdCounterReset = 0x33;

// FRAME
struct Frame {
  uint16_t tag = 0;
  uint16_t status = 0;
  bool anomaly = false;
  std::array<uint16_t, kLatent> latent{};
  uint16_t energy = 0;
  uint8_t crc = 0;

  bool operator==(const Frame& other) const;
  bool operator!=(const Frame& other) const { return !(*this == other); }
};

using FrameWords = std::array<uint32_t, 6>;

FrameWords pack_frame(const Frame& frame);
Frame unpack_frame(const FrameWords& words);
uint8_t frame_crc(const FrameWords& words);
void seal(Frame& frame);
std::string status_names(uint16_t status);
std::string describe(const Frame& frame);

// CODECS
uint32_t decode_channel(uint8_t code);
uint16_t energy_code(uint32_t sum);
int leading_one(uint32_t value);

struct FcmdDecode {
  Command command = Command::kIdle;
  bool corrected = false;
  bool detected = false;
};
FcmdDecode decode_fcmd(uint8_t byte);
extern const uint8_t kFcmdCodewords[16];

struct Code72 {
  uint64_t low = 0;   // code bits 63:0
  uint8_t high = 0;   // code bits 71:64
};
Code72 secded72_encode(uint64_t data);
// The SRAM macros keep the data bits as they are and the check bits (positions
// 1, 2, 4 to 64 in bits 6:0 and the overall parity in bit 7) in a separate byte.
uint8_t secded72_check_byte(const Code72& code);
uint64_t secded72_decode(const Code72& code, bool* single, bool* double_err);

// WEIGHTS
struct Weights {
  int8_t conv[kTiles][kFilters][3][3] = {};
  int8_t dense[kLatent][kActs] = {};
};

int lane_weight(const Weights& weights, int lane, int mac_cycle);
std::array<uint64_t, kBankWords> bank_words(const Weights& weights);
Weights weights_from_words(const std::array<uint64_t, kBankWords>& words);

// CONFIGURATION
struct FrameConfig {
  int norm_scale = 8;
  int conv_shift = 0;
  int dense_shift = 0;
  std::array<int16_t, kPairs> conv_bias{};
  std::array<int16_t, kLatent> dense_bias{};
  std::array<uint16_t, kLatent> latent_ref{};
  uint16_t threshold = 0xFFFF;
};

// ENCODER
struct WeightFault {
  int lane = 0;
  int mac_cycle = 0;
  int value = 0;  // weight used instead, signed 6 bits
};

struct EncoderOut {
  uint32_t sum = 0;
  std::array<uint8_t, kChannels> feature{};
  int32_t conv_acc[kPairs][4] = {};
  std::array<uint8_t, kActs> act{};
  std::array<int32_t, kLatent> dense_acc{};
  std::array<uint16_t, kLatent> latent{};
  uint32_t distance = 0;
  bool anomaly = false;
};

EncoderOut run_encoder(const std::array<uint32_t, kChannels>& value, const Weights& weights,
                       const FrameConfig& config, const std::vector<WeightFault>* faults = nullptr);

// STIMULUS
struct LinkSetup {
  int delay = 1;         // D, crossings
  int offset = 0;        // serializer bit offset, rotation is (32 - offset) mod 32
  int strobe_cycle = 2;  // cycle of link_valid in the slot
};

enum class LinkFaultKind { kLostStrobe, kExtraStrobe, kStop, kBadSync, kDataTransient };

struct LinkFault {
  int crossing = 0;  // link crossing, or sender crossing for kBadSync
  int link = 0;
  LinkFaultKind kind = LinkFaultKind::kLostStrobe;
  int arg = 0;  // extra strobe cycle, stop length, transient sample (1 to 3)
  int bit = 0;  // transient bit
};

struct RegWrite {
  int lo = 0;   // earliest crossing the write can land in
  int hi = 0;   // latest crossing
  int at = 0;   // crossing used by this model instance
  uint16_t addr = 0;
  uint8_t data = 0;
  int id = 0;
};

struct RegRead {
  int lo = 0;
  int hi = 0;
  uint16_t addr = 0;
  int count = 0;
  int id = 0;
};

struct BackdoorWrite {
  int crossing = 0;
  int bank = 1;
  std::vector<std::pair<int, uint64_t>> words;  // bank word index, data
};

struct RingFlip {
  int read_crossing = 0;  // aligned read of the frame that uses the word
  int lane = 0;
  int mac_cycle = 0;
  int bit = 6;  // 6 is the parity bit
};

struct SramFlip {
  int crossing = 0;
  int address = 0;  // SRAM address, bit 8 is the bank
  int bit = 0;      // 0 to 63 in the data macro, 64 to 71 for check-byte bits 0 to 7
};

struct Stimulus {
  int crossings = 0;
  std::vector<uint8_t> fcmd;                   // voted code per crossing
  std::array<LinkSetup, kLinks> links{};
  std::function<uint32_t(int, int)> data;      // sender data word by sender crossing and link
  std::vector<LinkFault> link_faults;
  std::vector<RegWrite> writes;                // in bus order
  std::vector<RegRead> reads;
  std::vector<BackdoorWrite> backdoor;
  std::vector<RingFlip> flips;
  std::vector<SramFlip> sram_flips;
  int release_cycle = -2 * kSlotCycles;        // rise of rst_n, in cycles from cycle 0 of the first slot (harness)
  std::vector<int> phase_errors;               // crossings with a marker glitch
  bool keep_traces = false;
};

// TIMEBASE
struct Crossing {
  int32_t orbit = 0;
  int16_t bx = 0;
  int16_t orbit_len = 3564;
  int16_t weight_set = -1;  // set used by the frame read in this crossing
  int8_t align = 8;
  int8_t latency = 16;
  int8_t commit_state = 0;
  bool sync = false;
  bool orbit_err = false;
  bool reload = false;  // frame read in this crossing is a reload frame
  bool set_id = false;
  bool pending = false;
  bool pending_known = true;
  bool commit_known = true;
  bool active_bank = false;
  bool loaded = false;
};

struct CommitRecord {
  int landed_lo = 0;
  int landed_hi = 0;
  int armed_lo = 0;
  int armed_hi = 0;
  int window = -1;  // x_w
  int boundary = -1;
  int load_done = -1;
  int first = -1;  // x_0
  int pending_end_lo = -1;
  int pending_end_hi = -1;
  int latency = 16;
  int align = 8;
  int orbit_len = 3564;
  int set = -1;
  bool refused = false;  // COMMIT_SRAM
  int failed = -1;       // crossing of the loader slot that met a double error
};

struct Expected {
  uint8_t value = 0;
  uint8_t mask = 0xFF;
};

// MODEL
class Model {
 public:
  explicit Model(const Stimulus& stimulus);

  // Control path over the whole run, then the datapath one crossing at a time
  void prepare();
  void step();
  int crossing() const { return now_; }

  const Crossing& timebase(int x) const { return timebase_.at(x); }
  int timebase_size() const { return static_cast<int>(timebase_.size()); }
  uint32_t sender_word(int sender_crossing, int link) const;
  uint32_t link_word(int crossing, int link) const;
  bool link_strobe(int crossing, int link) const;
  int extra_strobe(int crossing, int link) const;  // -1 when none
  const std::vector<CommitRecord>& commits() const { return commits_; }
  const std::vector<std::string>& problems() const { return problems_; }
  const std::vector<Weights>& weight_sets() const { return sets_; }
  const std::vector<FrameConfig>& frame_configs() const { return configs_; }
  int init_done() const { return init_done_; }  // crossing in which STATUS.INIT_DONE rises
  bool lane_locked(int link) const { return lanes_[link].locked; }

  // Write-back of the single SRAM error made by a flip in the given crossing:
  // the macros may hold the corrected word in cycle 3 of crossing lo and
  // hold it from cycle 3 of crossing hi on. False when it is not written back.
  bool write_back(int address, int flip_crossing, int* lo, int* hi) const;

  // Output frame of crossing x, available once step() has run crossing x - 1
  bool has_output(int x) const { return outputs_.count(x) != 0; }
  Frame take_output(int x, int* sender);
  const EncoderOut* trace(int read_crossing) const;
  const Frame* read_frame(int read_crossing) const;
  int sender_read(int read_crossing) const { return read_crossing - timebase_.at(read_crossing).align; }

  // Register reads, every byte of a read taken from one capture crossing
  bool check_read(const RegRead& read, const std::vector<uint8_t>& seen, std::string* detail) const;
  Expected predict(uint16_t addr, int x) const;
  std::string explain(int read_crossing, const Frame& seen) const;

 private:
  struct Lane {
    bool enabled = true;
    bool locked = false;
    bool refused = false;
    int rotation = 0;
    int delay = 0;
    int cycle = 0;
    int lock_sync = 0;
    int sync_miss = 0;
    int strobe_miss = 0;
    bool has_candidate = false;
    int cand_rotation = 0;
    int cand_delay = 0;
    int cand_cycle = 0;
    int cand_write = 0;
    int drop_at = -1;
    bool drop_counted = false;
    uint32_t previous = 0;
    struct Entry {
      bool valid = false;
      int seq = 0;
      uint32_t word = 0;
    };
    std::array<Entry, kHistDepth> buffer{};
  };

  struct LaneView {
    bool locked = false;
    bool refused = false;
    uint8_t delay = 0;
    uint8_t rotation = 0;
    uint8_t cycle = 0;
  };

  struct ErrorEvent {
    int lo;
    int hi;
    uint8_t bits;
    bool maybe;
  };

  struct CounterSpan {
    int lo;
    int hi;
    uint32_t min;
    uint32_t max;
  };

  // Control path
  void apply_write(const RegWrite& write, int x);
  void commit_request(const RegWrite& write, int x);
  int pending_state(int lo, int hi) const;  // 0 no, 1 yes, -1 unknown
  void error_event(int lo, int hi, uint8_t bits, bool maybe = false);
  void counter_event(int counter, int x) { counter_events_[counter].push_back(x); }
  void counter_span(int counter, int lo, int hi, uint32_t min, uint32_t max) {
    counter_spans_[counter].push_back({lo, hi, min, max});
  }

  // Weight SRAM port and upsets, in cycles from cycle 0 of crossing 0
  struct PortUse {
    int64_t lo;      // earliest first cycle
    int64_t hi;      // latest first cycle
    int length;      // cycles back to back
    bool certain;    // false when it may not happen at all
  };

  struct SramRead {
    int address;
    int64_t lo;  // grant cycle
    int64_t hi;
  };

  struct UpsetLife {
    int address;
    int kind;       // 1 single, 2 double
    int flip;       // crossing of the flip that gave this kind
    int64_t since;  // first grant that reads it
    int64_t end_lo;  // first grant that reads the word rewritten
    int64_t end_hi;
    int64_t back_lo = -1;   // first grant after the write-back of a single
    int64_t back_hi = -1;
  };

  int upset_kind(int address) const;  // 0 clean, 1 single, 2 double
  void flip_sram(const SramFlip& flip, int x);
  void clear_upset(int address, int64_t lo, int64_t hi);
  void read_upset(int address, int64_t lo, int64_t hi);
  void use_port(int64_t lo, int64_t hi, int length, bool certain = true);
  void drop_scrubbed(int x);
  void load_schedule(CommitRecord& rec, int x);
  void copy_bank(const CommitRecord& rec);
  int64_t free_cycles(int64_t from, int64_t to, bool most) const;
  int64_t reach(int64_t from, int64_t count, bool most) const;
  void sram_counts();
  void ring_repairs();

  // Datapath
  void lane_drop(Lane& lane);
  void lane_capture(int link, int x);
  uint32_t pins(int x, int cycle, int link) const;
  uint32_t sampled(int x, int cycle, int link) const;
  Frame build_frame(int read_crossing);

  // Register views
  uint8_t shadow_at(uint16_t addr, int x) const;
  uint16_t lane_enable_at(int x) const;
  Expected error_at(int x) const;
  void counter_range(int counter, int a, int b, uint32_t* lo, uint32_t* hi) const;
  Expected predict_byte(uint16_t addr, int x) const;
  Expected predict_before_slot(uint16_t addr, int x) const;
  void note(const std::string& text) { problems_.push_back(text); }

  Stimulus stim_;
  std::vector<Crossing> timebase_;
  std::vector<CommitRecord> commits_;
  std::vector<std::string> problems_;
  std::vector<Weights> sets_;
  std::vector<FrameConfig> configs_;

  // Register file histories as (first crossing, value)
  std::array<uint8_t, 0x90> shadow_{};
  std::vector<std::pair<int, std::array<uint8_t, 0x90>>> shadow_history_;
  std::vector<std::pair<int, uint16_t>> enable_history_;
  std::array<uint8_t, 12> window_{};
  std::vector<std::pair<int, std::array<uint8_t, 12>>> window_history_;
  std::vector<std::pair<int, uint8_t>> wstatus_mask_history_;
  std::vector<std::pair<int, int>> counter_clears_;
  std::vector<std::pair<int, int>> error_clears_;
  std::vector<ErrorEvent> error_events_;
  std::array<std::vector<int>, kCounters> counter_events_;
  std::array<std::vector<CounterSpan>, kCounters> counter_spans_;
  std::map<int, std::vector<int>> upsets_;  // SRAM address, flipped macro bits
  std::map<int, int> open_life_;            // SRAM address, index in lives_
  std::vector<UpsetLife> lives_;
  std::vector<PortUse> port_uses_;
  std::vector<std::pair<int64_t, int64_t>> busy_;  // known busy cycles, sorted and merged
  std::vector<int64_t> busy_before_;               // busy cycles before each entry of busy_
  std::vector<SramRead> sram_reads_;
  std::vector<SramRead> window_reads_;
  std::map<int64_t, int> repair_grants_;  // cycle, ring lane
  std::vector<int64_t> load_end_;         // per commit, last loader grant
  int64_t scrub_start_[2] = {0, 0};       // earliest and latest first scrub grant
  int64_t end_cycle_ = 0;
  std::map<int, std::vector<WeightFault>> ring_faults_;
  std::map<int, bool> ring_flagged_;
  std::array<uint8_t, 12> window_mask_{};
  std::vector<std::pair<int, std::array<uint8_t, 12>>> window_mask_history_;
  std::array<std::array<uint64_t, 256>, 2> bank_{};
  std::map<int, std::vector<std::pair<uint16_t, uint8_t>>> lane_ops_;
  bool active_bank_ = false;
  uint16_t lane_enable_ = 0x0FFF;
  int init_done_ = 70;  // crossing in which STATUS.INIT_DONE rises, set by prepare()

  // Datapath state
  int now_ = -1;
  std::array<Lane, kLinks> lanes_{};
  struct DlineEntry {
    bool valid = false;
    int seq = 0;
    Frame frame;
  };
  std::array<DlineEntry, kHistDepth> dline_{};
  std::map<int, std::pair<int, Frame>> dline_pending_;
  std::map<int, EncoderOut> traces_;
  std::map<int, Frame> read_frames_;
  std::map<int, std::pair<int, Frame>> outputs_;
  int last_sent_ = 0;
  std::deque<std::array<LaneView, kLinks>> views_;
  int views_first_ = 0;
};

}  // namespace sl
