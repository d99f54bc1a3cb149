#include "sl_model.h"

#include <algorithm>
#include <cstdio>
#include <climits>
#include <cstdlib>

namespace sl {

namespace {

void put_bits(FrameWords& words, int lsb, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

uint32_t get_bits(const FrameWords& words, int lsb, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= ((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

int popcount8(unsigned value) { return __builtin_popcount(value & 0xFFu); }

int64_t rshift_round(int64_t value, int shift) {
  if (shift == 0) return value;
  return (value + (int64_t(1) << (shift - 1))) >> shift;
}

int sign6(int value) { return (value & 0x20) ? (value | ~0x3F) : (value & 0x3F); }

}  // namespace

// FRAME
bool Frame::operator==(const Frame& other) const {
  return tag == other.tag && status == other.status && anomaly == other.anomaly &&
         latent == other.latent && energy == other.energy && crc == other.crc;
}

FrameWords pack_frame(const Frame& frame) {
  FrameWords words{};
  put_bits(words, 180, 12, frame.tag);
  put_bits(words, 168, 12, frame.status);
  put_bits(words, 167, 1, frame.anomaly ? 1 : 0);
  for (int g = 0; g < kLatent; g++) put_bits(words, 158 - 9 * g, 9, frame.latent[g]);
  put_bits(words, 8, 15, frame.energy);
  put_bits(words, 0, 8, frame.crc);
  return words;
}

Frame unpack_frame(const FrameWords& words) {
  Frame frame;
  frame.tag = static_cast<uint16_t>(get_bits(words, 180, 12));
  frame.status = static_cast<uint16_t>(get_bits(words, 168, 12));
  frame.anomaly = get_bits(words, 167, 1) != 0;
  for (int g = 0; g < kLatent; g++) frame.latent[g] = static_cast<uint16_t>(get_bits(words, 158 - 9 * g, 9));
  frame.energy = static_cast<uint16_t>(get_bits(words, 8, 15));
  frame.crc = static_cast<uint8_t>(get_bits(words, 0, 8));
  return frame;
}

uint8_t frame_crc(const FrameWords& words) {
  uint8_t crc = 0;
  for (int bit = 191; bit >= 8; bit--) {
    unsigned in = (words[bit / 32] >> (bit % 32)) & 1u;
    unsigned feedback = ((crc >> 7) & 1u) ^ in;
    crc = static_cast<uint8_t>(crc << 1);
    if (feedback) crc ^= 0x1D;
  }
  return crc;
}

void seal(Frame& frame) {
  frame.crc = 0;
  frame.crc = frame_crc(pack_frame(frame));
}

std::string status_names(uint16_t status) {
  static const char* names[12] = {"EMPTY",     "NOT_LOADED", "RELOAD",    "SYNC",
                                  "STAMP",     "LANE_DOWN",  "LANE_ERR",  "ZERO_SUM",
                                  "SATURATED", "WEIGHT_ERR", "ORBIT_ERR", "SET_ID"};
  std::string text;
  for (int i = 0; i < 12; i++) {
    if ((status >> i) & 1) {
      if (!text.empty()) text += "|";
      text += names[i];
    }
  }
  return text.empty() ? "0" : text;
}

std::string describe(const Frame& frame) {
  char buffer[256];
  std::string latent;
  for (int g = 0; g < kLatent; g++) {
    snprintf(buffer, sizeof buffer, "%s%u", g ? "," : "", frame.latent[g]);
    latent += buffer;
  }
  snprintf(buffer, sizeof buffer, "tag=%u status=0x%03X(%s) anomaly=%d energy=0x%04X crc=0x%02X latent=[",
           frame.tag, frame.status, status_names(frame.status).c_str(), frame.anomaly ? 1 : 0, frame.energy,
           frame.crc);
  return buffer + latent + "]";
}

// CODECS
uint32_t decode_channel(uint8_t code) {
  uint32_t exponent = code >> 4;
  uint32_t mantissa = code & 0xF;
  if (exponent == 0) return 8 * mantissa;
  return (16 + mantissa) << (exponent + 2);
}

int leading_one(uint32_t value) { return value ? 31 - __builtin_clz(value) : -1; }

uint16_t energy_code(uint32_t sum) {
  if (sum < 1024) return static_cast<uint16_t>(sum);
  int e = leading_one(sum);
  uint32_t exponent = static_cast<uint32_t>(e - 9);
  uint32_t mantissa = (sum >> (e - 10)) & 1023u;
  return static_cast<uint16_t>((exponent << 10) | mantissa);
}

const uint8_t kFcmdCodewords[16] = {0x00, 0x1E, 0x2D, 0x33, 0x4B, 0x55, 0x66, 0x78,
                                    0x87, 0x99, 0xAA, 0xB4, 0xCC, 0xD2, 0xE1, 0xFF};

FcmdDecode decode_fcmd(uint8_t byte) {
  FcmdDecode result;
  int best = 9;
  uint8_t nearest = 0;
  for (uint8_t codeword : kFcmdCodewords) {
    int distance = popcount8(byte ^ codeword);
    if (distance < best) {
      best = distance;
      nearest = codeword;
    }
  }
  if (best >= 2) {
    result.detected = true;
    return result;
  }
  result.corrected = best == 1;
  switch (nearest) {
    case kFcmdIdle: result.command = Command::kIdle; break;
    case kFcmdOrbitStart: result.command = Command::kOrbitStart; break;
    case kFcmdLinkReset: result.command = Command::kLinkReset; break;
    case kFcmdCounterReset: result.command = Command::kCounterReset; break;
    default: result.command = Command::kReserved; break;
  }
  return result;
}

// SECDED (72,64)
// Data bit j sits at the j-th Hamming position that is not a power of two,
// check bit i at position 2^i, and code bit 71 is the overall parity.
namespace {

constexpr int kHammingW = 71;

struct SecdedTables {
  int data_pos[64];
  SecdedTables() {
    int seen = 0;
    for (int p = 1; p <= kHammingW; p++) {
      if ((p & (p - 1)) != 0) data_pos[seen++] = p;
    }
  }
};

const SecdedTables& secded_tables() {
  static SecdedTables tables;
  return tables;
}

bool code_bit(const Code72& code, int index) {
  return index < 64 ? ((code.low >> index) & 1) : ((code.high >> (index - 64)) & 1);
}

void set_code_bit(Code72& code, int index, bool value) {
  if (index < 64) {
    code.low = (code.low & ~(uint64_t(1) << index)) | (uint64_t(value) << index);
  } else {
    code.high = static_cast<uint8_t>((code.high & ~(1u << (index - 64))) | (unsigned(value) << (index - 64)));
  }
}

}  // namespace

Code72 secded72_encode(uint64_t data) {
  const SecdedTables& tables = secded_tables();
  Code72 code;
  for (int j = 0; j < 64; j++) set_code_bit(code, tables.data_pos[j] - 1, (data >> j) & 1);
  for (int i = 0; i < 7; i++) {
    bool parity = false;
    for (int p = 1; p <= kHammingW; p++) {
      if ((p >> i) & 1) parity ^= code_bit(code, p - 1);
    }
    set_code_bit(code, (1 << i) - 1, parity);
  }
  bool overall = false;
  for (int b = 0; b < kHammingW; b++) overall ^= code_bit(code, b);
  set_code_bit(code, 71, overall);
  return code;
}

uint8_t secded72_check_byte(const Code72& code) {
  uint8_t check = 0;
  for (int i = 0; i < 7; i++) check |= static_cast<uint8_t>(code_bit(code, (1 << i) - 1) << i);
  return static_cast<uint8_t>(check | (code_bit(code, 71) << 7));
}

uint64_t secded72_decode(const Code72& code, bool* single, bool* double_err) {
  const SecdedTables& tables = secded_tables();
  int syndrome = 0;
  for (int i = 0; i < 7; i++) {
    bool parity = false;
    for (int p = 1; p <= kHammingW; p++) {
      if ((p >> i) & 1) parity ^= code_bit(code, p - 1);
    }
    if (parity) syndrome |= 1 << i;
  }
  bool odd = false;
  for (int b = 0; b < 72; b++) odd ^= code_bit(code, b);
  Code72 fixed = code;
  *single = false;
  *double_err = false;
  if (odd) {
    if (syndrome == 0) {
      *single = true;
    } else if (syndrome <= kHammingW) {
      *single = true;
      set_code_bit(fixed, syndrome - 1, !code_bit(fixed, syndrome - 1));
    } else {
      *double_err = true;
    }
  } else if (syndrome != 0) {
    *double_err = true;
  }
  uint64_t data = 0;
  for (int j = 0; j < 64; j++) data |= uint64_t(code_bit(fixed, tables.data_pos[j] - 1)) << j;
  return data;
}

// WEIGHTS
int lane_weight(const Weights& weights, int lane, int mac_cycle) {
  if (mac_cycle < 4) {
    if (lane >= 216) return 0;
    int pair = lane / 9;
    int tap = lane % 9;
    return weights.conv[pair / 8][pair % 8][tap / 3][tap % 3];
  }
  int d = mac_cycle - 4;
  int g = lane / 14;
  int i = lane % 14;
  int index = 14 * d + i;
  return index < kActs ? weights.dense[g][index] : 0;
}

std::array<uint64_t, kBankWords> bank_words(const Weights& weights) {
  std::array<uint64_t, kBankWords> words{};
  for (int m = 0; m < kMacCycles; m++) {
    for (int q = 0; q < kGroups; q++) {
      uint64_t word = 0;
      for (int b = 0; b < 10; b++) {
        int lane = 10 * q + b;
        if (lane >= kLanes) break;
        word |= uint64_t(lane_weight(weights, lane, m) & 0x3F) << (6 * b);
      }
      words[23 * m + q] = word;
    }
  }
  return words;
}

Weights weights_from_words(const std::array<uint64_t, kBankWords>& words) {
  Weights weights;
  for (int m = 0; m < kMacCycles; m++) {
    for (int lane = 0; lane < kLanes; lane++) {
      int q = lane / 10;
      int b = lane % 10;
      int value = sign6(static_cast<int>((words[23 * m + q] >> (6 * b)) & 0x3F));
      if (m < 4) {
        if (lane >= 216 || m != 0) continue;
        int pair = lane / 9;
        int tap = lane % 9;
        weights.conv[pair / 8][pair % 8][tap / 3][tap % 3] = static_cast<int8_t>(value);
      } else {
        int index = 14 * (m - 4) + lane % 14;
        if (index < kActs) weights.dense[lane / 14][index] = static_cast<int8_t>(value);
      }
    }
  }
  return weights;
}

// ENCODER
EncoderOut run_encoder(const std::array<uint32_t, kChannels>& value, const Weights& weights,
                       const FrameConfig& config, const std::vector<WeightFault>* faults) {
  EncoderOut out;
  uint64_t sum = 0;
  for (uint32_t v : value) sum += v;
  out.sum = static_cast<uint32_t>(sum);

  // Features
  if (sum != 0) {
    int e = leading_one(out.sum);
    uint64_t m = e >= 11 ? (out.sum >> (e - 11)) : (uint64_t(out.sum) << (11 - e));
    uint64_t odd = 2 * m + 1;
    uint64_t reciprocal = ((uint64_t(1) << 27) + odd) / (2 * odd);
    // Rounding x_c * R at 2^(e + 14 - k) equals rounding u_c * R at 2^n, because
    // x_c = u_c * 2^h_c exactly. The shift is at least 2 since S >= 8 when nonzero.
    int shift = e + 14 - config.norm_scale;
    for (int c = 0; c < kChannels; c++) {
      uint64_t f = (uint64_t(value[c]) * reciprocal + (uint64_t(1) << (shift - 1))) >> shift;
      out.feature[c] = static_cast<uint8_t>(std::min<uint64_t>(255, f));
    }
  }

  // Lane weights with faults applied
  auto conv_weight = [&](int pair, int tap, int position) {
    int lane = pair * 9 + tap;
    int w = weights.conv[pair / 8][pair % 8][tap / 3][tap % 3];
    if (faults) {
      for (const WeightFault& fault : *faults) {
        if (fault.lane == lane && fault.mac_cycle == position) w = fault.value;
      }
    }
    return w;
  };
  auto dense_weight = [&](int g, int i) {
    int w = weights.dense[g][i];
    if (faults) {
      for (const WeightFault& fault : *faults) {
        if (fault.mac_cycle < 4) continue;
        int d = fault.mac_cycle - 4;
        if (fault.lane / 14 == g && 14 * d + fault.lane % 14 == i) w = fault.value;
      }
    }
    return w;
  };

  // Convolution
  for (int t = 0; t < kTiles; t++) {
    for (int k = 0; k < kFilters; k++) {
      int pair = 8 * t + k;
      for (int j = 0; j < 4; j++) {
        int oy = j / 2;
        int ox = j % 2;
        int32_t acc = 0;
        for (int dy = 0; dy < 3; dy++) {
          for (int dx = 0; dx < 3; dx++) {
            int y = 2 * oy + dy;
            int x = 2 * ox + dx;
            if (y >= 4 || x >= 4) continue;
            acc += int32_t(out.feature[16 * t + 4 * y + x]) * conv_weight(pair, 3 * dy + dx, j);
          }
        }
        out.conv_acc[pair][j] = acc;
        int64_t biased = std::max<int64_t>(0, int64_t(acc) + config.conv_bias[pair]);
        out.act[32 * t + 4 * k + j] = static_cast<uint8_t>(std::min<int64_t>(255, rshift_round(biased, config.conv_shift)));
      }
    }
  }

  // Dense layer and anomaly
  for (int g = 0; g < kLatent; g++) {
    int32_t acc = 0;
    for (int i = 0; i < kActs; i++) acc += int32_t(out.act[i]) * dense_weight(g, i);
    out.dense_acc[g] = acc;
    int64_t biased = std::max<int64_t>(0, int64_t(acc) + config.dense_bias[g]);
    out.latent[g] = static_cast<uint16_t>(std::min<int64_t>(511, rshift_round(biased, config.dense_shift)));
    out.distance += static_cast<uint32_t>(std::abs(int(out.latent[g]) - int(config.latent_ref[g])));
  }
  out.anomaly = out.distance > config.threshold;
  return out;
}

// REGISTER MAP
namespace {

enum class Access { kUnmapped, kReadOnly, kReadWrite, kWriteOnly, kShadow };

Access access_of(uint16_t addr) {
  if (addr <= 0x05) return addr == 0x02 ? Access::kWriteOnly : Access::kReadOnly;
  if ((addr >= 0x10 && addr <= 0x16) || addr == 0x18 || addr == 0x19) return Access::kShadow;
  if (addr >= 0x20 && addr <= 0x8F) return Access::kShadow;
  if (addr == 0x100 || addr == 0x101) return Access::kReadWrite;
  if (addr == 0x102 || addr == 0x103) return Access::kWriteOnly;
  if ((addr >= 0x110 && addr <= 0x11B) || (addr >= 0x120 && addr <= 0x12B) || (addr >= 0x130 && addr <= 0x13B))
    return Access::kReadOnly;
  if ((addr >= 0x140 && addr <= 0x144) || (addr >= 0x148 && addr <= 0x14B)) return Access::kReadOnly;
  if (addr >= 0x200 && addr <= 0x209) return Access::kReadWrite;
  if (addr == 0x20A) return Access::kWriteOnly;
  if (addr == 0x20B) return Access::kReadOnly;
  if (addr >= 0x300 && addr <= 0x327) return Access::kReadOnly;
  return Access::kUnmapped;
}

uint8_t field_mask(uint16_t addr) {
  switch (addr) {
    case 0x10: return 0x1F;
    case 0x11: case 0x13: case 0x14: case 0x15: case 0x16: return 0x0F;
    case 0x101: return 0x0F;
    case 0x209: return 0x01;
    default: break;
  }
  if (addr >= 0x70 && addr <= 0x8F && (addr & 1)) return 0x01;
  return 0xFF;
}

std::array<uint8_t, 0x90> reset_shadow() {
  std::array<uint8_t, 0x90> shadow{};
  shadow[0x10] = 16;
  shadow[0x11] = 8;
  shadow[0x12] = 3564 & 0xFF;
  shadow[0x13] = 3564 >> 8;
  shadow[0x14] = 8;
  shadow[0x18] = 0xFF;
  shadow[0x19] = 0xFF;
  return shadow;
}

FrameConfig config_from_shadow(const std::array<uint8_t, 0x90>& shadow) {
  FrameConfig config;
  config.norm_scale = shadow[0x14] & 0xF;
  config.conv_shift = shadow[0x15] & 0xF;
  config.dense_shift = shadow[0x16] & 0xF;
  config.threshold = static_cast<uint16_t>(shadow[0x18] | (shadow[0x19] << 8));
  for (int i = 0; i < kPairs; i++) config.conv_bias[i] = static_cast<int16_t>(shadow[0x20 + 2 * i] | (shadow[0x21 + 2 * i] << 8));
  for (int g = 0; g < kLatent; g++) {
    config.dense_bias[g] = static_cast<int16_t>(shadow[0x50 + 2 * g] | (shadow[0x51 + 2 * g] << 8));
    config.latent_ref[g] = static_cast<uint16_t>(shadow[0x70 + 2 * g] | ((shadow[0x71 + 2 * g] & 1) << 8));
  }
  return config;
}

int sign6_value(int value) { return (value & 0x20) ? (value | ~0x3F) : (value & 0x3F); }

}  // namespace

bool is_counter_address(uint16_t addr) { return addr >= 0x300 && addr <= 0x327; }

// MODEL
Model::Model(const Stimulus& stimulus) : stim_(stimulus) {}

void Model::error_event(int lo, int hi, uint8_t bits, bool maybe) { error_events_.push_back({lo, hi, bits, maybe}); }

int Model::pending_state(int lo, int hi) const {
  for (const CommitRecord& rec : commits_) {
    int end_lo = rec.pending_end_lo < 0 ? INT_MAX : rec.pending_end_lo;
    int end_hi = rec.pending_end_hi < 0 ? INT_MAX : rec.pending_end_hi;
    if (hi < rec.landed_lo || lo >= end_hi) continue;
    if (lo > rec.landed_hi && hi < end_lo) return 1;
    return -1;
  }
  return 0;
}

// WEIGHT SRAM UPSETS
// A flip or backdoor word written in cycle 3 of a crossing is met by every
// read granted from cycle 2 on, because a read takes the word at the end of
// the cycle after its grant.
namespace {

constexpr int64_t kNever = INT64_MAX / 4;
constexpr int kScrubBound = 160;  // crossings by which the model takes a single error as written back

int64_t cycle_of(int x) { return int64_t(x) * kSlotCycles; }

int crossing_at(int64_t cycle) {
  if (cycle >= kNever) return INT_MAX / 2;
  return static_cast<int>(cycle >= 0 ? cycle / kSlotCycles : -((-cycle + kSlotCycles - 1) / kSlotCycles));
}

int64_t overlap(int64_t a_lo, int64_t a_hi, int64_t b_lo, int64_t b_hi) {
  return std::max<int64_t>(0, std::min(a_hi, b_hi) - std::max(a_lo, b_lo) + 1);
}

}  // namespace

int Model::upset_kind(int address) const {
  auto it = upsets_.find(address);
  return it == upsets_.end() ? 0 : std::min<int>(2, static_cast<int>(it->second.size()));
}

void Model::clear_upset(int address, int64_t lo, int64_t hi) {
  auto open = open_life_.find(address);
  if (open != open_life_.end()) {
    lives_[open->second].end_lo = lo;
    lives_[open->second].end_hi = hi;
    open_life_.erase(open);
  }
  upsets_.erase(address);
}

void Model::read_upset(int address, int64_t lo, int64_t hi) {
  for (const SramFlip& flip : stim_.sram_flips) {
    if (flip.address == address) {
      sram_reads_.push_back({address, lo, hi});
      return;
    }
  }
}

void Model::use_port(int64_t lo, int64_t hi, int length, bool certain) {
  if (length > 0) port_uses_.push_back({lo, hi, length, certain});
}

void Model::flip_sram(const SramFlip& flip, int x) {
  int kind = upset_kind(flip.address);
  if (kind == 1 && lives_[open_life_[flip.address]].flip != x)
    note("second upset in an SRAM word the scrubber may have corrected");
  std::vector<int> bits = upsets_[flip.address];
  const int64_t at = cycle_of(x) + 2;
  clear_upset(flip.address, at, at);
  auto it = std::find(bits.begin(), bits.end(), flip.bit);
  if (it != bits.end()) {
    bits.erase(it);
  } else {
    bits.push_back(flip.bit);
  }
  if (bits.size() > 2) note("three upsets in one SRAM word");
  if (bits.empty()) return;
  upsets_[flip.address] = bits;
  open_life_[flip.address] = static_cast<int>(lives_.size());
  lives_.push_back({flip.address, std::min<int>(2, static_cast<int>(bits.size())), x, at, kNever, kNever});

  // Upsets under a running check, load or copy are not predicted
  int bank = flip.address >> 8;
  for (const CommitRecord& rec : commits_) {
    if (rec.refused) continue;
    bool shadow = bank != (active_bank_ ? 1 : 0);
    if (shadow && x >= rec.landed_lo && x <= rec.armed_hi) note("SRAM upset during a commit check");
    int end = rec.pending_end_hi < 0 ? INT_MAX : rec.pending_end_hi;
    if (rec.window >= 0 && x >= rec.window - 1 && x <= end) note("SRAM upset during a commit load or copy");
  }
}

// The control path takes a single error as written back kScrubBound
// crossings after its flip. sram_counts() checks that the scrubber has
// written it back by then.
void Model::drop_scrubbed(int x) {
  for (auto it = open_life_.begin(); it != open_life_.end();) {
    UpsetLife& life = lives_[it->second];
    if (life.kind == 1 && x >= life.flip + kScrubBound) {
      life.end_lo = kNever;
      life.end_hi = kNever;
      upsets_.erase(it->first);
      it = open_life_.erase(it);
    } else {
      ++it;
    }
  }
}

// LOADER
// Word 23m + q is read in MAC cycle m of load slot q, granted in cycle 4 + m
// of x_w + q. A repair granted in that cycle puts every later word of MAC
// cycle m one slot back. A double error ends the load, and the slot state
// decided at the next crossing boundary after the failed read is unloaded.
void Model::load_schedule(CommitRecord& rec, int x) {
  const size_t index = static_cast<size_t>(&rec - commits_.data());
  if (load_end_.size() < commits_.size()) load_end_.resize(commits_.size(), -1);
  const int active = active_bank_ ? 1 : 0;
  std::array<int, kMacCycles> progress{};
  int64_t fail_at = kNever;
  int64_t last = -1;
  int read = 0;
  for (int k = 0; read < kBankWords && k < 4 * kBankWords; k++) {
    for (int m = 0; m < kMacCycles; m++) {
      const int64_t t = cycle_of(x + k) + 4 + m;
      if (progress[m] == kGroups || repair_grants_.count(t) || t > fail_at + 2) continue;
      int address = active * 256 + kGroups * m + progress[m]++;
      read++;
      if (upset_kind(address) == 2 && fail_at == kNever) fail_at = t;
      read_upset(address, t, t);
      use_port(t, t, 1);
      last = t;
    }
    if (fail_at != kNever && cycle_of(x + k + 1) > fail_at + 2) break;
  }
  load_end_[index] = last;
  rec.load_done = crossing_at(last + 4) + 1;
  if (fail_at != kNever) {
    rec.failed = crossing_at(fail_at + 3) + 1;
    rec.load_done = -1;
    rec.pending_end_lo = rec.failed;
    rec.pending_end_hi = rec.failed + 2;
    error_event(rec.failed, rec.failed + 2, kErrLoadFail);
  }
}

// The copy reads word i of the new active bank four cycles apart from the
// fifth cycle after the last loader read, and writes it three cycles later.
void Model::copy_bank(const CommitRecord& rec) {
  const size_t index = static_cast<size_t>(&rec - commits_.data());
  const int64_t last = index < load_end_.size() ? load_end_[index] : -1;
  const int active = active_bank_ ? 1 : 0;
  for (int w = 0; w < kBankWords; w++) {
    const int64_t read = last + 4 + 4 * w;
    if (upset_kind(active * 256 + w) == 2) note("double error in the active bank during the copy");
    read_upset(active * 256 + w, read, read);
    clear_upset((1 - active) * 256 + w, read + 4, read + 4);
    use_port(read, read, 1);
    use_port(read + 3, read + 3, 1);
  }
  bank_[1 - active] = bank_[active];
}

// SCRUBBER
// The scrubber reads one address in every cycle that no other requester
// takes, so the reads of one address are 512 such cycles apart. Its phase
// follows the landing of every COMMIT and window access, which is known only
// to a range, so each read is predicted to within one sweep. Cycles that the
// scrubber may lose, uncertain in time or count, are taken in full by the
// slowest bound and not at all by the fastest.
int64_t Model::free_cycles(int64_t from, int64_t to, bool most) const {
  from = std::max(from, scrub_start_[most ? 0 : 1]);
  if (to < from) return 0;
  auto busy_below = [&](int64_t t) {
    auto it = std::upper_bound(busy_.begin(), busy_.end(), std::make_pair(t, kNever));
    if (it == busy_.begin()) return int64_t(0);
    size_t k = static_cast<size_t>(it - busy_.begin()) - 1;
    return busy_before_[k] + std::min(t, busy_[k].second) - busy_[k].first;
  };
  int64_t count = to - from + 1 - (busy_below(to + 1) - busy_below(from));
  for (const PortUse& use : port_uses_) {
    if (use.lo == use.hi && use.certain) continue;
    if (most) {
      if (use.certain) count -= overlap(from, to, use.hi, use.lo + use.length - 1);
    } else {
      count -= std::min<int64_t>(use.length, overlap(from, to, use.lo, use.hi + use.length - 1));
    }
  }
  return std::max<int64_t>(0, count);
}

// First cycle by which count free cycles have passed from a cycle on
int64_t Model::reach(int64_t from, int64_t count, bool most) const {
  if (free_cycles(from, end_cycle_, most) < count) return kNever;
  int64_t lo = from;
  int64_t hi = end_cycle_;
  while (lo < hi) {
    int64_t mid = lo + (hi - lo) / 2;
    if (free_cycles(from, mid, most) >= count) {
      hi = mid;
    } else {
      lo = mid + 1;
    }
  }
  return lo;
}

// Counts of counters 7 and 8. A scrub read that finds a single error is
// followed by two cycles without a scrub read and then by the write-back, in
// the first free cycle. A double error is counted at every scrub read. Every
// other read counts an error it meets before the word is rewritten. Counts
// fall at the data stage, two cycles after the grant.
void Model::sram_counts() {
  if (lives_.empty()) return;
  std::vector<std::pair<int64_t, int64_t>> known;
  for (const auto& entry : repair_grants_) use_port(entry.first, entry.first, 1);
  for (const PortUse& use : port_uses_) {
    if (use.lo == use.hi && use.certain) known.push_back({use.lo, use.lo + use.length});
  }
  std::sort(known.begin(), known.end());
  for (const auto& span : known) {
    if (!busy_.empty() && span.first <= busy_.back().second) {
      busy_.back().second = std::max(busy_.back().second, span.second);
    } else {
      busy_.push_back(span);
    }
  }
  int64_t before = 0;
  for (const auto& span : busy_) {
    busy_before_.push_back(before);
    before += span.second - span.first;
  }
  for (const UpsetLife& life : lives_) {
    if (life.kind == 1) use_port(life.since, cycle_of(life.flip + kScrubBound), 3, false);
  }
  // Repairs of power-up ring words, which wait for running MAC slots too
  const int64_t powerup_repair = std::max(scrub_start_[1] + 7, cycle_of(1) + 4);
  use_port(powerup_repair, powerup_repair, kBankWords, false);

  // Repair reads, from the bank of the slot they are delivered into
  for (const auto& entry : repair_grants_) {
    int slot = crossing_at(entry.first);
    if (slot < 0 || slot >= timebase_size()) continue;
    int lane = entry.second;
    int m = static_cast<int>(entry.first - cycle_of(slot) - 4);
    read_upset((timebase_[slot].active_bank ? 256 : 0) + kGroups * m + lane / 10, entry.first, entry.first);
  }

  for (UpsetLife& life : lives_) {
    const bool bounded = life.end_lo == kNever && life.kind == 1;
    int64_t end_lo = life.end_lo;
    int64_t end_hi = life.end_hi;
    if (life.kind == 1) {
      int64_t first = reach(life.since, 1, true);
      int64_t last = reach(life.since, kSramWords, false);
      if (first < end_hi) {
        counter_span(kCntSramSingle, crossing_at(first + 2), crossing_at(std::min(last, end_hi) + 2),
                     last < end_lo ? 1 : 0, 1);
        life.back_lo = first + 4;
        life.back_hi = last >= kNever ? kNever : reach(last + 3, 1, false) + 1;
        if (bounded && life.back_hi > cycle_of(life.flip + kScrubBound))
          note("single SRAM error of crossing " + std::to_string(life.flip) + " may be written back after " +
               std::to_string(kScrubBound) + " crossings");
        end_lo = std::min(end_lo, life.back_lo);
        end_hi = std::min(end_hi, life.back_hi);
      }
    } else {
      for (int64_t k = 0; k < kNever; k++) {
        int64_t first = reach(life.since, kSramWords * k + 1, true);
        if (first >= end_hi || first >= kNever) break;
        int64_t last = reach(life.since, kSramWords * (k + 1), false);
        counter_span(kCntSramDouble, crossing_at(first + 2), crossing_at(std::min(last, end_hi) + 2),
                     last < end_lo ? 1 : 0, 1);
      }
    }
    const int counter = life.kind == 1 ? kCntSramSingle : kCntSramDouble;
    for (const SramRead& read : sram_reads_) {
      if (read.address != life.address || read.hi < life.since || read.lo >= end_hi) continue;
      bool sure = read.lo >= life.since && read.hi < end_lo;
      counter_span(counter, crossing_at(read.lo + 2), crossing_at(read.hi + 2), sure ? 1 : 0, 1);
    }
    for (const SramRead& read : window_reads_) {
      if (life.kind == 1 && read.address == life.address && read.hi >= life.since && read.lo < end_hi)
        note("window read of an SRAM word that may hold a single error");
    }
  }
}

bool Model::write_back(int address, int flip_crossing, int* lo, int* hi) const {
  for (const UpsetLife& life : lives_) {
    if (life.address != address || life.flip != flip_crossing || life.kind != 1 || life.back_lo < 0) continue;
    if (life.back_hi >= kNever) return false;
    // A check in cycle 3 of crossing y sees a word whose next grant reads it new by cycle 2
    *lo = crossing_at(life.back_lo - 2 + kSlotCycles - 1);
    *hi = crossing_at(life.back_hi - 2 + kSlotCycles - 1);
    return true;
  }
  return false;
}

void Model::commit_request(const RegWrite& write, int x) {
  int state = pending_state(write.lo, write.hi);
  if (state < 0) note("COMMIT write at crossing " + std::to_string(x) + " may overlap the end of a pending commit");
  if (state != 0) {
    error_event(write.lo, write.hi, kErrCommitBusy);
    return;
  }
  int latency = shadow_[0x10] & 0x1F;
  int align = shadow_[0x11] & 0x0F;
  int orbit_len = shadow_[0x12] | ((shadow_[0x13] & 0x0F) << 8);
  uint8_t refused = 0;
  if (latency < 8 || latency > 16 || align < 1 || align > 15 || align + kPipeDepth > latency) refused |= kErrCommitLatency;
  if (orbit_len < kMinOrbit) refused |= kErrCommitOrbit;
  if (refused) {
    error_event(write.lo, write.hi, refused);
    return;
  }
  CommitRecord rec;
  rec.landed_lo = write.lo;
  rec.landed_hi = write.hi;
  // A commit that lands before INIT_DONE is held until it rises
  rec.armed_lo = std::max(write.lo, init_done_ - 6) + 23;
  rec.armed_hi = std::max(write.hi, init_done_) + 35;
  rec.latency = latency;
  rec.align = align;
  rec.orbit_len = orbit_len;

  // Shadow check, one word per cycle in order from the landing. A double
  // error ends it, with the two reads behind it still done.
  int shadow = active_bank_ ? 0 : 1;
  int reads = kBankWords;
  for (int w = 0; w < kBankWords && !rec.refused; w++) {
    if (upset_kind(shadow * 256 + w) != 2) continue;
    rec.refused = true;
    reads = std::min(kBankWords, w + 3);
  }
  int64_t check_lo = std::max({cycle_of(write.lo), scrub_start_[0], cycle_of(init_done_) + 5});
  int64_t check_hi = std::max({cycle_of(write.hi) + kSlotCycles - 1, scrub_start_[1], cycle_of(init_done_) + 7}) + 4;
  auto repair = repair_grants_.lower_bound(check_lo);
  int repairs = 0;
  while (repair != repair_grants_.end() && repair->first <= check_hi + reads) {
    check_hi++;
    repairs++;
    ++repair;
  }
  // A held check starts within two cycles of INIT_DONE rising and reads one
  // word per cycle, 258 cycles at most, and each repair while pending can add
  // a crossing
  if (write.hi < init_done_) {
    rec.armed_lo = crossing_at(cycle_of(init_done_) + 5 + reads) + 1;
    rec.armed_hi = crossing_at(cycle_of(init_done_) + 5 + 2 + 258 + int64_t(repairs) * kSlotCycles) + 1;
  }
  for (int w = 0; w < reads; w++) read_upset(shadow * 256 + w, check_lo + w, check_hi + w);
  use_port(check_lo, check_hi, reads);
  if (rec.refused) {
    error_event(rec.landed_lo, rec.armed_hi, kErrCommitSram);
    rec.pending_end_lo = rec.landed_lo;
    rec.pending_end_hi = rec.armed_hi + 1;
    commits_.push_back(rec);
    return;
  }
  rec.set = static_cast<int>(sets_.size());
  std::array<uint64_t, kBankWords> words{};
  for (int w = 0; w < kBankWords; w++) words[w] = bank_[active_bank_ ? 0 : 1][w];
  sets_.push_back(weights_from_words(words));
  configs_.push_back(config_from_shadow(shadow_));
  // The window check of crossing x has run before its writes, so x counts too
  for (int y = std::max(0, rec.armed_lo); y <= x && y < static_cast<int>(timebase_.size()); y++) {
    const Crossing& c = timebase_[y];
    if (c.bx == c.orbit_len - 25 + c.align || (c.orbit_err && c.bx == 0))
      note("commit window may start at crossing " + std::to_string(y) + " before the write has landed");
  }
  commits_.push_back(rec);
}

void Model::apply_write(const RegWrite& write, int x) {
  uint16_t addr = write.addr;
  uint8_t data = write.data;
  switch (access_of(addr)) {
    case Access::kUnmapped:
    case Access::kReadOnly:
      error_event(write.lo, write.hi, kErrUnmapped);
      return;
    case Access::kShadow: {
      int state = pending_state(write.lo, write.hi);
      if (state < 0) note("shadow write at crossing " + std::to_string(x) + " may overlap a commit edge");
      if (state != 0) {
        error_event(write.lo, write.hi, kErrShadowRefused);
        return;
      }
      shadow_[addr] = data & field_mask(addr);
      shadow_history_.push_back({x, shadow_});
      return;
    }
    default: break;
  }
  if (addr == 0x02) {
    if (data & 0x02) counter_clears_.push_back({write.lo, write.hi});
    if (data & 0x04) error_clears_.push_back({write.lo, write.hi});
    if (data & 0x01) commit_request(write, x);
    return;
  }
  if (addr >= 0x100 && addr <= 0x103) {
    if (addr <= 0x101) {
      int shift = addr == 0x100 ? 0 : 8;
      uint16_t mask = addr == 0x100 ? 0x00FF : 0x0F00;
      lane_enable_ = static_cast<uint16_t>((lane_enable_ & ~mask) | ((uint16_t(data) << shift) & mask));
      enable_history_.push_back({x, lane_enable_});
    }
    lane_ops_[x].push_back({addr, data});
    return;
  }
  if (addr >= 0x200 && addr <= 0x209) {
    int state = pending_state(write.lo, write.hi);
    if (state < 0) note("window write at crossing " + std::to_string(x) + " may overlap a commit edge");
    if (state != 0) {
      error_event(write.lo, write.hi, kErrShadowRefused);
      return;
    }
    window_[addr - 0x200] = data & field_mask(addr);
    window_mask_[addr - 0x200] = 0xFF;
    window_history_.push_back({x, window_});
    window_mask_history_.push_back({x, window_mask_});
    return;
  }
  if (addr == 0x20A) {
    if (write.lo <= init_done_) note("window access before INIT_DONE");
    const int64_t access_lo = cycle_of(write.lo);
    const int64_t access_hi = cycle_of(write.hi) + kSlotCycles + 3;
    int state = pending_state(write.lo, write.hi);
    if (state < 0) note("WCMD at crossing " + std::to_string(x) + " may overlap a commit edge");
    if (state != 0) {
      error_event(write.lo, write.hi, kErrShadowRefused);
      wstatus_mask_history_.push_back({x, 0x00});
      return;
    }
    int address = window_[8] | ((window_[9] & 1) << 8);
    int bank = address >> 8;
    uint64_t word = 0;
    for (int b = 0; b < 8; b++) word |= uint64_t(window_[b]) << (8 * b);
    if (data == 0x01) {
      if (bank == (active_bank_ ? 1 : 0)) {
        error_event(write.lo, write.hi, kErrActiveWrite);
        window_[11] = 0x04;
        wstatus_mask_history_.push_back({x, 0xFD});
      } else {
        bank_[bank][address & 0xFF] = word;
        clear_upset(address, access_lo + 1, access_hi + 1);
        use_port(access_lo, access_hi, 1);
        window_[11] = 0x02;
        wstatus_mask_history_.push_back({x, 0xFF});
      }
    } else if (data == 0x02) {
      int kind = upset_kind(address);
      read_upset(address, access_lo, access_hi);
      if (kind != 0) window_reads_.push_back({address, access_lo, access_hi});
      use_port(access_lo, access_hi, 1);
      word = bank_[bank][address & 0xFF];
      for (int b = 0; b < 8; b++) {
        window_[b] = static_cast<uint8_t>(word >> (8 * b));
        window_mask_[b] = kind == 2 ? 0x00 : 0xFF;
      }
      window_[11] = kind == 2 ? 0x12 : 0x02;
      wstatus_mask_history_.push_back({x, 0xFF});
    } else {
      wstatus_mask_history_.push_back({x, 0x00});
    }
    window_history_.push_back({x, window_});
    window_mask_history_.push_back({x, window_mask_});
  }
}

void Model::prepare() {
  int total = stim_.crossings + 64;
  timebase_.assign(total, Crossing{});
  shadow_ = reset_shadow();
  shadow_history_.push_back({INT_MIN, shadow_});
  enable_history_.push_back({INT_MIN, lane_enable_});
  window_history_.push_back({INT_MIN, window_});
  window_mask_.fill(0xFF);
  window_mask_history_.push_back({INT_MIN, window_mask_});
  wstatus_mask_history_.push_back({INT_MIN, 0xFF});

  std::map<int, std::vector<const RegWrite*>> writes;
  for (const RegWrite& write : stim_.writes) writes[std::max(0, write.at)].push_back(&write);
  std::map<int, std::vector<const BackdoorWrite*>> backdoor;
  for (const BackdoorWrite& write : stim_.backdoor) backdoor[std::max(0, write.crossing)].push_back(&write);
  std::map<int, std::vector<const SramFlip*>> sram_flips;
  for (const SramFlip& flip : stim_.sram_flips) sram_flips[flip.crossing].push_back(&flip);
  for (int x : stim_.phase_errors) counter_event(kCntPhase, x);
  for (const RegRead& read : stim_.reads) {
    for (int i = 0; i < read.count; i++) {
      if (access_of(static_cast<uint16_t>(read.addr + i)) == Access::kUnmapped) error_event(read.lo, read.hi, kErrUnmapped);
    }
    // A target that fetches ahead may touch the address after the last byte
    if (access_of(static_cast<uint16_t>(read.addr + read.count)) == Access::kUnmapped)
      error_event(read.lo, read.hi, kErrUnmapped, true);
  }

  // Scrubber start and ring repairs. A part failing parity in MAC cycle m of a
  // slot is read again in cycle 4 + m of the next slot's crossing.
  scrub_start_[0] = stim_.release_cycle + 2 + kInitCycles;
  scrub_start_[1] = stim_.release_cycle + 3 + kInitCycles;
  // INIT_DONE rises in cycle 5 of the 26th running crossing whose cycle 4
  // follows the last initialization write, and window accesses, the commit
  // check and the repair count wait for it. Crossings before the first slot do
  // not run, so an initialization that ends before it gives crossing 25.
  init_done_ = std::max(0, crossing_at(scrub_start_[1] - 1 - 4) + 1) + 25;
  end_cycle_ = cycle_of(total);
  for (const RingFlip& flip : stim_.flips) {
    int slot = flip.mac_cycle < 4 ? flip.read_crossing + 1 : flip.read_crossing + 2;
    repair_grants_[cycle_of(slot + 1) + 4 + flip.mac_cycle] = flip.lane;
  }

  int orbit_len = 3564;
  int align = 8;
  int latency = 16;
  for (int x = 0; x < total; x++) {
    Crossing& c = timebase_[x];

    // BX and orbit
    if (x > 0) {
      const Crossing& p = timebase_[x - 1];
      uint8_t code = x - 1 < static_cast<int>(stim_.fcmd.size()) ? stim_.fcmd[x - 1] : kFcmdIdle;
      FcmdDecode command = decode_fcmd(code);
      if (command.corrected) counter_event(kCntFcmdCorrected, x - 1);
      if (command.detected) counter_event(kCntFcmdDetected, x - 1);
      c.orbit = p.orbit;
      if (command.command == Command::kOrbitStart) {
        c.bx = 0;
        c.orbit = p.orbit + 1;
        if (p.bx != p.orbit_len - 1) {
          c.orbit_err = true;
          counter_event(kCntOrbitError, x - 1);
        }
      } else if (p.bx == p.orbit_len - 1) {
        c.bx = 0;
        c.orbit = p.orbit + 1;
      } else {
        c.bx = static_cast<int16_t>(p.bx + 1);
      }
      if (command.command == Command::kCounterReset) c.orbit = 0;
      c.orbit &= 0xFFFFFF;
    }

    // Commit window and boundary
    CommitRecord* rec = nullptr;
    if (!commits_.empty() && (commits_.back().pending_end_hi < 0 || x < commits_.back().pending_end_hi))
      rec = &commits_.back();
    if (rec && !rec->refused && rec->window < 0 && x >= rec->armed_lo) {
      if (c.bx == orbit_len - 25 + align || (c.orbit_err && c.bx == 0)) {
        if (x < rec->armed_hi) note("commit window start at crossing " + std::to_string(x) + " depends on the check time");
        rec->window = x;
        active_bank_ = !active_bank_;
        load_schedule(*rec, x);
      }
    }
    if (rec && rec->window >= 0 && rec->boundary < 0 && c.bx == 0 && (rec->failed < 0 || x < rec->failed)) {
      rec->boundary = x;
      orbit_len = rec->orbit_len;
      align = rec->align;
      latency = rec->latency;
      if (rec->failed < 0) {
        rec->first = std::max(rec->load_done, x + align);
        rec->pending_end_lo = std::max(rec->first + 5, rec->load_done + 46);
        // Load, copy at four cycles per word and the x_0 frame end within
        // 1,283 cycles of x_w, and each ring repair can add a crossing
        int repairs = 0;
        for (const RingFlip& flip : stim_.flips) {
          if (flip.read_crossing >= rec->landed_lo && flip.read_crossing <= rec->window + 117) repairs++;
        }
        rec->pending_end_hi = std::max(rec->pending_end_lo + 40, rec->window + 117 + repairs);
      }
    }
    c.orbit_len = static_cast<int16_t>(orbit_len);
    c.align = static_cast<int8_t>(align);
    c.latency = static_cast<int8_t>(latency);
    c.sync = c.bx == orbit_len - 1;

    // Bank copy once the new set is loaded
    if (rec && rec->first >= 0 && rec->pending_end_lo == x) copy_bank(*rec);

    // Backdoor writes, SRAM upsets and register writes
    drop_scrubbed(x);
    if (backdoor.count(x)) {
      // The initialization writes every SRAM word with a zero codeword
      for (const BackdoorWrite* write : backdoor[x]) {
        if (cycle_of(write->crossing) + 3 < scrub_start_[1])
          note("backdoor write at crossing " + std::to_string(write->crossing) +
               " before the SRAM initialization ends");
        if (pending_state(x, x) != 0 && rec && rec->window >= 0) note("backdoor write during a commit copy");
        for (const auto& word : write->words) {
          bank_[write->bank][word.first] = word.second;
          clear_upset(write->bank * 256 + word.first, cycle_of(write->crossing) + 2, cycle_of(write->crossing) + 2);
        }
      }
    }
    if (sram_flips.count(x)) {
      for (const SramFlip* flip : sram_flips[x]) flip_sram(*flip, x);
    }
    if (writes.count(x)) {
      for (const RegWrite* write : writes[x]) apply_write(*write, x);
    }
    c.active_bank = active_bank_;
  }

  // Frames of each commit
  bool set_id = false;
  for (const CommitRecord& rec : commits_) {
    if (rec.failed >= 0) {
      for (int r = std::max(0, rec.window - 2); r < rec.failed - 2 && r < total; r++) timebase_[r].reload = true;
      for (int r = std::max(0, rec.failed - 2); r < total; r++) timebase_[r].weight_set = -1;
      continue;
    }
    if (rec.window < 0 || rec.first < 0) continue;
    for (int r = std::max(0, rec.window - 2); r < rec.first && r < total; r++) timebase_[r].reload = true;
    set_id = !set_id;
    for (int r = rec.first; r < total; r++) {
      timebase_[r].weight_set = static_cast<int16_t>(rec.set);
      timebase_[r].set_id = set_id;
    }
  }

  // Status views
  for (int x = 0; x < total; x++) {
    Crossing& c = timebase_[x];
    int state = pending_state(x, x);
    c.pending = state == 1;
    c.pending_known = state >= 0;
    c.commit_state = 0;
    c.commit_known = state == 0;
    c.loaded = false;
    for (const CommitRecord& rec : commits_) {
      if (rec.first >= 0 && x >= rec.first) c.loaded = true;
      if (rec.failed >= 0 && x >= rec.failed) c.loaded = false;
      // The 253 check reads cannot all be done before armed_lo
      if (!rec.refused && state == 1 && x > rec.landed_hi && x < rec.armed_lo) {
        c.commit_state = 1;
        c.commit_known = true;
      }
      if (!rec.refused && x >= rec.armed_hi && (rec.window < 0 || x < rec.window) && x > rec.landed_hi) {
        c.commit_state = 2;
        c.commit_known = true;
      }
    }
  }
  ring_repairs();
  sram_counts();
}

// RING REPAIRS
// A word that fails parity in MAC cycle m of a slot is repaired in cycle m of
// the next slot, from the bank of the set that slot uses.
void Model::ring_repairs() {
  for (const RingFlip& flip : stim_.flips) {
    int m = flip.mac_cycle;
    int slot = m < 4 ? flip.read_crossing + 1 : flip.read_crossing + 2;
    int frame = m < 4 ? slot - 1 : slot - 2;
    if (frame < 0 || frame >= timebase_size()) continue;
    ring_flagged_[frame] = true;
    int set = timebase_[frame].weight_set;
    if (set >= 0 && flip.bit < 6) {
      int value = lane_weight(sets_[set], flip.lane, m);
      ring_faults_[frame].push_back({flip.lane, m, sign6_value((value & 0x3F) ^ (1 << flip.bit))});
    }
    int64_t use = int64_t(slot) * kSlotCycles + 7 + m;
    counter_event(kCntRingRepair, static_cast<int>((use + kSlotCycles) / kSlotCycles));
  }
}

// LINKS
uint32_t Model::sender_word(int s, int link) const {
  if (s < 0) return 0;
  bool sync = s < static_cast<int>(timebase_.size()) && timebase_[s].sync;
  if (sync) {
    for (const LinkFault& fault : stim_.link_faults) {
      if (fault.kind == LinkFaultKind::kBadSync && fault.crossing == s && fault.link == link) sync = false;
    }
  }
  if (sync) return kSyncWord;
  return stim_.data ? stim_.data(s, link) : 0;
}

uint32_t Model::link_word(int x, int link) const {
  for (const LinkFault& fault : stim_.link_faults) {
    if (fault.kind == LinkFaultKind::kStop && fault.link == link && x >= fault.crossing && x < fault.crossing + fault.arg)
      return link_word(fault.crossing - 1, link);
  }
  const LinkSetup& setup = stim_.links[link];
  int k = x - setup.delay + (setup.offset == 0 ? 1 : 0) + (setup.strobe_cycle >= 6 ? 1 : 0);
  if (setup.offset == 0) return sender_word(k, link);
  return (sender_word(k, link) >> setup.offset) | (sender_word(k + 1, link) << (32 - setup.offset));
}

bool Model::link_strobe(int x, int link) const {
  for (const LinkFault& fault : stim_.link_faults) {
    if (fault.link != link) continue;
    if (fault.kind == LinkFaultKind::kLostStrobe && fault.crossing == x) return false;
    if (fault.kind == LinkFaultKind::kStop && x >= fault.crossing && x < fault.crossing + fault.arg) return false;
  }
  return true;
}

int Model::extra_strobe(int x, int link) const {
  for (const LinkFault& fault : stim_.link_faults) {
    if (fault.link == link && fault.kind == LinkFaultKind::kExtraStrobe && fault.crossing == x) return fault.arg;
  }
  return -1;
}

uint32_t Model::pins(int x, int cycle, int link) const {
  while (cycle >= kSlotCycles) {
    cycle -= kSlotCycles;
    x++;
  }
  return cycle >= stim_.links[link].strobe_cycle ? link_word(x, link) : link_word(x - 1, link);
}

uint32_t Model::sampled(int x, int cycle, int link) const {
  uint32_t a = pins(x, cycle + 1, link);
  uint32_t b = pins(x, cycle + 2, link);
  uint32_t c = pins(x, cycle + 3, link);
  return (a & b) | (a & c) | (b & c);
}

// LANES
void Model::lane_drop(Lane& lane) {
  lane.locked = false;
  lane.has_candidate = false;
  lane.sync_miss = 0;
  lane.strobe_miss = 0;
}

void Model::lane_capture(int link, int x) {
  Lane& lane = lanes_[link];
  const LinkSetup& setup = stim_.links[link];
  auto sync_at = [&](int y) { return y >= 0 && y < static_cast<int>(timebase_.size()) && timebase_[y].sync; };

  if (!lane.locked) {
    std::vector<int> cycles;
    if (link_strobe(x, link)) cycles.push_back(setup.strobe_cycle);
    int extra = extra_strobe(x, link);
    if (extra >= 0) cycles.push_back(extra);
    std::sort(cycles.begin(), cycles.end());
    bool seen = false;
    for (int cycle : cycles) {
      uint32_t word = sampled(x, cycle, link);
      uint64_t window = (uint64_t(word) << 32) | lane.previous;
      lane.previous = word;
      int write = x + (cycle >= 6 ? 1 : 0);
      int rotation = -1;
      for (int r = 0; r < 32; r++) {
        if (static_cast<uint32_t>(window >> r) == kSyncWord) {
          rotation = r;
          break;
        }
      }
      if (rotation < 0) continue;
      int delay = -1;
      for (int d = 0; d < kHistDepth && write - d >= 0; d++) {
        if (sync_at(write - d)) {
          delay = d;
          break;
        }
      }
      if (delay < 0) continue;
      seen = true;
      bool repeat = lane.has_candidate && lane.cand_rotation == rotation && lane.cand_delay == delay &&
                    lane.cand_cycle == cycle && write > lane.cand_write;
      if (repeat && delay >= timebase_[std::min(write, timebase_size() - 1)].align) {
        lane.refused = true;
        lane.cand_write = write;
      } else if (repeat) {
        lane.locked = true;
        lane.refused = false;
        lane.rotation = rotation;
        lane.delay = delay;
        lane.cycle = cycle;
        lane.lock_sync = write - delay;
        lane.sync_miss = 0;
        lane.strobe_miss = 0;
        lane.has_candidate = false;
      } else {
        lane.has_candidate = true;
        lane.cand_rotation = rotation;
        lane.cand_delay = delay;
        lane.cand_cycle = cycle;
        lane.cand_write = write;
      }
    }
    if (!lane.locked && lane.has_candidate && !seen) {
      int write = x + (lane.cand_cycle >= 6 ? 1 : 0);
      if (write > lane.cand_write && sync_at(write - lane.cand_delay)) lane.has_candidate = false;
    }
    return;
  }

  int cycle = lane.cycle;
  bool strobe = link_strobe(x, link);
  bool on_cycle = strobe && setup.strobe_cycle == cycle;
  bool off_cycle = (strobe && setup.strobe_cycle != cycle) || extra_strobe(x, link) >= 0;
  uint32_t word = sampled(x, cycle, link);
  uint64_t window = (uint64_t(word) << 32) | lane.previous;
  lane.previous = word;
  uint32_t rotated = static_cast<uint32_t>(window >> lane.rotation);
  int write = x + (cycle >= 6 ? 1 : 0);
  int sender = write - lane.delay;
  lane.buffer[sender & (kHistDepth - 1)] = {true, sender, rotated};
  bool drop = false;
  if (sync_at(sender)) {
    if (rotated == kSyncWord) {
      lane.sync_miss = 0;
    } else if (++lane.sync_miss >= 2) {
      counter_event(kCntLockLoss, write);
      // The check runs at the buffer write, one crossing later for late strobes
      if (write > x) lane.drop_at = write + 1;
      drop = write == x;
    }
  }
  if (on_cycle && !off_cycle) {
    lane.strobe_miss = 0;
  } else if (++lane.strobe_miss >= 2) {
    if (!drop && lane.drop_at < 0) counter_event(kCntLockLoss, x);
    drop = true;
  }
  if (drop) {
    lane_drop(lane);
    lane.drop_at = -1;
  }
}

// DATAPATH
Frame Model::build_frame(int r) {
  const Crossing& c = timebase_[r];
  int s = r - c.align;
  Frame frame;
  uint16_t status = 0;
  bool usable[kLinks] = {};
  bool lane_down = false;
  bool lane_err = false;
  bool stamp_event = false;
  uint16_t enable = lane_enable_at(r);
  for (int l = 0; l < kLinks; l++) {
    const Lane& lane = lanes_[l];
    if (!((enable >> l) & 1)) continue;
    if (!lane.locked || s <= lane.lock_sync || s < 0) {
      lane_down = true;
      continue;
    }
    const Lane::Entry& entry = lane.buffer[s & (kHistDepth - 1)];
    if (entry.valid && (entry.seq & 0xFF) == (s & 0xFF)) {
      usable[l] = true;
    } else {
      lane_err = true;
      stamp_event = true;
    }
  }
  if (stamp_event) counter_event(kCntStamp, r);

  std::vector<WeightFault> faults;
  bool weight_err = ring_flagged_.count(r) != 0;
  auto hit = ring_faults_.find(r);
  if (hit != ring_faults_.end()) faults = hit->second;

  if (s < 0) {
    frame.status = kEmpty;
    seal(frame);
    return frame;
  }
  const Crossing& rec = timebase_[s];
  frame.tag = static_cast<uint16_t>(rec.bx);
  if (rec.orbit_err) status |= kOrbitErr;
  bool reload = c.reload;
  bool not_loaded = c.weight_set < 0;
  // NOT_LOADED and RELOAD are never set together: an unloaded convolution
  // slot gives NOT_LOADED, any other frame touching the window RELOAD
  if (not_loaded && reload) {
    int window = commits_.front().window;
    for (const CommitRecord& rec : commits_) {
      if (rec.window >= 0 && rec.window - 2 <= r) window = rec.window;
    }
    bool conv_unloaded = r + 1 < window;
    not_loaded = conv_unloaded;
    reload = !conv_unloaded;
  }
  if (not_loaded || reload || rec.sync) {
    status |= kEmpty;
    if (not_loaded) status |= kNotLoaded;
    if (reload) status |= kReload;
    if (rec.sync) status |= kSync;
    frame.status = status;
    seal(frame);
    return frame;
  }

  std::array<uint32_t, kChannels> value{};
  bool saturated = false;
  for (int l = 0; l < kLinks; l++) {
    if (!usable[l]) continue;
    uint32_t word = lanes_[l].buffer[s & (kHistDepth - 1)].word;
    for (int b = 0; b < 4; b++) {
      uint8_t code = static_cast<uint8_t>(word >> (8 * b));
      value[4 * l + b] = decode_channel(code);
      if (code == 0xFF) saturated = true;
    }
  }
  EncoderOut out = run_encoder(value, sets_[c.weight_set], configs_[c.weight_set], faults.empty() ? nullptr : &faults);
  if (lane_down) status |= kLaneDown;
  if (lane_err) status |= kLaneErr;
  if (out.sum == 0) status |= kZeroSum;
  if (saturated) status |= kSaturated;
  if (weight_err) status |= kWeightErr;
  if (c.set_id) status |= kSetId;
  frame.status = status;
  frame.anomaly = out.anomaly;
  frame.latent = out.latent;
  frame.energy = energy_code(out.sum);
  seal(frame);
  if (stim_.keep_traces) traces_[r] = out;
  return frame;
}

void Model::step() {
  int x = ++now_;
  const Crossing& c = timebase_[x];

  // Lock drops at the start of the crossing, ahead of the aligned read
  if (x > 0) {
    uint8_t code = x - 1 < static_cast<int>(stim_.fcmd.size()) ? stim_.fcmd[x - 1] : kFcmdIdle;
    if (decode_fcmd(code).command == Command::kLinkReset) {
      for (Lane& lane : lanes_) lane_drop(lane);
    }
  }
  auto ops = lane_ops_.find(x);
  if (ops != lane_ops_.end()) {
    for (const auto& op : ops->second) {
      int base = (op.first & 1) ? 8 : 0;
      for (int b = 0; b < 8; b++) {
        int l = base + b;
        if (l >= kLinks) break;
        bool bit = (op.second >> b) & 1;
        if (op.first <= 0x101) {
          if (!bit && lanes_[l].enabled) lane_drop(lanes_[l]);
          lanes_[l].enabled = bit;
        } else if (bit) {
          lane_drop(lanes_[l]);
        }
      }
    }
  }
  for (Lane& lane : lanes_) {
    if (lane.drop_at == x) {
      lane_drop(lane);
      lane.drop_at = -1;
    }
    if (lane.locked && lane.delay >= c.align) {
      lane_drop(lane);
      lane.refused = true;
    }
  }

  // Aligned read
  Frame frame = build_frame(x);
  dline_pending_[x + 4] = {x - c.align, frame};
  if (stim_.keep_traces) read_frames_[x] = frame;

  // Link capture
  for (int l = 0; l < kLinks; l++) lane_capture(l, x);

  // Delay-line write
  auto pending = dline_pending_.find(x);
  if (pending != dline_pending_.end()) {
    int s = pending->second.first;
    dline_[s & (kHistDepth - 1)] = {true, s, pending->second.second};
    dline_pending_.erase(pending);
  }

  // Output stage for crossing x + 1
  int out_x = x + 1;
  int sender = out_x - c.latency;
  Frame out;
  out.status = kEmpty | kStamp;
  if (out_x <= kWarmup) {
    last_sent_ = sender;
    sender = -1;
  } else {
    out.tag = sender >= 0 ? static_cast<uint16_t>(timebase_[sender].bx) : 0;
    if (sender > last_sent_) {
      if (sender > last_sent_ + 1) counter_event(kCntDropped, x);
      last_sent_ = sender;
      const DlineEntry& entry = dline_[sender & (kHistDepth - 1)];
      if (entry.valid && (entry.seq & 0xFF) == (sender & 0xFF)) {
        out = entry.frame;
      } else {
        counter_event(kCntStamp, x);
      }
    }
  }
  if (out.status == (kEmpty | kStamp)) seal(out);
  outputs_[out_x] = {sender, out};

  // Lane register view
  std::array<LaneView, kLinks> view{};
  for (int l = 0; l < kLinks; l++) {
    view[l].locked = lanes_[l].locked;
    view[l].refused = lanes_[l].refused;
    view[l].delay = static_cast<uint8_t>(lanes_[l].delay);
    view[l].rotation = static_cast<uint8_t>(lanes_[l].rotation);
    view[l].cycle = static_cast<uint8_t>(lanes_[l].cycle);
  }
  views_.push_back(view);
  while (views_.size() > 40000) {
    views_.pop_front();
    views_first_++;
  }
}

Frame Model::take_output(int x, int* sender) {
  auto it = outputs_.find(x);
  Frame frame = it->second.second;
  if (sender) *sender = it->second.first;
  outputs_.erase(it);
  return frame;
}

const EncoderOut* Model::trace(int read_crossing) const {
  auto it = traces_.find(read_crossing);
  return it == traces_.end() ? nullptr : &it->second;
}

const Frame* Model::read_frame(int read_crossing) const {
  auto it = read_frames_.find(read_crossing);
  return it == read_frames_.end() ? nullptr : &it->second;
}

// REGISTER VIEWS
uint8_t Model::shadow_at(uint16_t addr, int x) const {
  const std::array<uint8_t, 0x90>* value = &shadow_history_.front().second;
  for (const auto& entry : shadow_history_) {
    if (entry.first > x) break;
    value = &entry.second;
  }
  return (*value)[addr];
}

uint16_t Model::lane_enable_at(int x) const {
  uint16_t value = 0x0FFF;
  for (const auto& entry : enable_history_) {
    if (entry.first > x) break;
    value = entry.second;
  }
  return value;
}

Expected Model::error_at(int x) const {
  Expected result;
  result.value = 0;
  result.mask = 0xFF;
  for (int bit = 0; bit < 8; bit++) {
    int outcomes = 0;
    bool maybe = false;
    for (int mode = 0; mode < 4; mode++) {
      bool event_early = mode & 1;
      bool clear_early = mode & 2;
      int last_set = INT_MIN;
      for (const ErrorEvent& event : error_events_) {
        if (!((event.bits >> bit) & 1)) continue;
        int t = event_early ? event.lo : event.hi;
        if (t > x) continue;
        if (event.maybe) {
          maybe = true;
          continue;
        }
        last_set = std::max(last_set, t);
      }
      int last_clear = INT_MIN;
      for (const auto& clear : error_clears_) {
        int t = clear_early ? clear.first : clear.second;
        if (t <= x) last_clear = std::max(last_clear, t);
      }
      bool value = last_set != INT_MIN && last_set >= last_clear;
      if (last_set == last_clear && last_set != INT_MIN) outcomes |= 3;
      outcomes |= value ? 2 : 1;
    }
    if (maybe) {
      // Cleared for sure after every possible fetch-ahead access
      bool cleared = false;
      for (const auto& clear : error_clears_) {
        if (clear.first > x || clear.second > x) continue;
        bool after_all = true;
        for (const ErrorEvent& event : error_events_) {
          if (event.maybe && ((event.bits >> bit) & 1) && event.lo <= x && event.hi >= clear.first) after_all = false;
        }
        if (after_all) cleared = true;
      }
      if (!cleared) outcomes |= 3;
    }
    if (outcomes == 3) result.mask &= static_cast<uint8_t>(~(1u << bit));
    if (outcomes == 2) result.value |= static_cast<uint8_t>(1u << bit);
  }
  return result;
}

void Model::counter_range(int counter, int a, int b, uint32_t* lo, uint32_t* hi) const {
  const std::pair<int, int>* last = nullptr;
  const std::pair<int, int>* before = nullptr;
  for (const auto& clear : counter_clears_) {
    if (clear.first <= b) {
      before = last;
      last = &clear;
    }
  }
  auto count = [&](int from_exclusive, int to_inclusive, bool upper) {
    uint64_t n = 0;
    for (int e : counter_events_[counter]) {
      if (e > from_exclusive && e <= to_inclusive) n++;
    }
    for (const CounterSpan& span : counter_spans_[counter]) {
      if (upper && span.hi > from_exclusive && span.lo <= to_inclusive) n += span.max;
      if (!upper && span.lo > from_exclusive && span.hi <= to_inclusive) n += span.min;
    }
    return static_cast<uint32_t>(std::min<uint64_t>(n, 0xFFFF));
  };
  if (!last) {
    *lo = count(INT_MIN, a - 1, false);
    *hi = count(INT_MIN, b, true);
    return;
  }
  *lo = count(last->second, a - 1, false);
  if (last->second >= a) {
    *lo = 0;
    *hi = count(before ? before->first - 1 : INT_MIN, b, true);
  } else {
    *hi = count(last->first - 1, b, true);
  }
}

Expected Model::predict_byte(uint16_t addr, int x) const {
  Expected e;
  const Crossing& c = timebase_[std::max(0, std::min(x, timebase_size() - 1))];
  if (x < 0) return predict_before_slot(addr, x);
  auto lane_view = [&](int l) -> const LaneView* {
    int index = x - views_first_;
    if (index < 0 || index >= static_cast<int>(views_.size())) return nullptr;
    return &views_[index][l];
  };
  switch (access_of(addr)) {
    case Access::kUnmapped:
    case Access::kWriteOnly:
      e.value = 0;
      return e;
    case Access::kShadow:
      e.value = shadow_at(addr, x);
      return e;
    default: break;
  }
  if (addr == 0x00) e.value = 0x53;
  else if (addr == 0x01) e.value = 0x01;
  else if (addr == 0x03) {
    e.value = static_cast<uint8_t>((c.pending ? 1 : 0) | (c.loaded ? 2 : 0) | (c.active_bank ? 8 : 0) |
                                   (c.set_id ? 16 : 0) | (x > init_done_ ? 32 : 0));
    e.mask = 0xFB;
    if (!c.pending_known) e.mask &= static_cast<uint8_t>(~0x01);
    for (const CommitRecord& rec : commits_) {
      if (rec.window >= 0 && x >= rec.window - 1 && x <= rec.window + 1) e.mask &= static_cast<uint8_t>(~0x08);
      if (rec.first >= 0 && x >= rec.window && x <= rec.first + 6) e.mask &= static_cast<uint8_t>(~0x12);
      // A failed load may or may not leave the banks swapped
      if (rec.failed >= 0 && x >= rec.window - 1) e.mask &= static_cast<uint8_t>(~0x08);
      if (rec.failed >= 0 && x >= rec.failed - 1 && x <= rec.failed + 3) e.mask &= static_cast<uint8_t>(~0x02);
    }
    if (x == init_done_) e.mask &= static_cast<uint8_t>(~0x20);
  } else if (addr == 0x04) {
    e.value = static_cast<uint8_t>(c.commit_state);
    e.mask = c.commit_known ? 0x07 : 0x00;
  } else if (addr == 0x05) {
    e = error_at(x);
  } else if (addr == 0x100 || addr == 0x101) {
    uint16_t enable = lane_enable_at(x);
    e.value = static_cast<uint8_t>(addr == 0x100 ? enable : enable >> 8);
  } else if (addr >= 0x110 && addr <= 0x13B) {
    int l = addr & 0x0F;
    const LaneView* view = lane_view(l);
    if (!view) {
      e.mask = 0;
      return e;
    }
    int group = addr & 0xFF0;
    if (group == 0x110) {
      e.value = static_cast<uint8_t>((view->locked ? 1 : 0) | (view->delay << 4));
      e.mask = view->locked ? 0xF1 : 0x01;
    } else if (group == 0x120) {
      e.value = view->rotation;
      e.mask = view->locked ? 0xFF : 0x00;
    } else {
      e.value = view->cycle;
      e.mask = view->locked ? 0xFF : 0x00;
    }
  } else if (addr == 0x140 || addr == 0x141) {
    e.value = static_cast<uint8_t>(addr == 0x140 ? c.bx : c.bx >> 8);
  } else if (addr >= 0x142 && addr <= 0x144) {
    e.value = static_cast<uint8_t>(c.orbit >> (8 * (addr - 0x142)));
  } else if (addr == 0x148) {
    e.value = static_cast<uint8_t>(c.latency);
  } else if (addr == 0x149) {
    e.value = static_cast<uint8_t>(c.align);
  } else if (addr == 0x14A || addr == 0x14B) {
    e.value = static_cast<uint8_t>(addr == 0x14A ? c.orbit_len : c.orbit_len >> 8);
  } else if (addr >= 0x200 && addr <= 0x20B) {
    const std::array<uint8_t, 12>* value = &window_history_.front().second;
    for (const auto& entry : window_history_) {
      if (entry.first > x) break;
      value = &entry.second;
    }
    e.value = (*value)[addr - 0x200];
    for (const auto& entry : window_mask_history_) {
      if (entry.first > x) break;
      e.mask = entry.second[addr - 0x200];
    }
    if (addr == 0x20B) {
      for (const auto& entry : wstatus_mask_history_) {
        if (entry.first > x) break;
        e.mask = entry.second;
      }
    }
  }
  return e;
}

// Before the first slot no set is loaded, INIT_DONE is low and a commit
// taken by then waits in its check. Shadow writes of that time are applied
// at crossing 0, so only registers 0x00 to 0x05 are predicted.
Expected Model::predict_before_slot(uint16_t addr, int x) const {
  Expected e;
  int state = pending_state(x, x);
  switch (addr) {
    case 0x00: e.value = 0x53; break;
    case 0x01: e.value = 0x01; break;
    case 0x02: break;
    case 0x03:
      e.value = state == 1 ? 0x01 : 0x00;
      e.mask = state < 0 ? 0xFA : 0xFB;
      break;
    case 0x04:
      e.value = state == 1 ? 1 : 0;
      e.mask = state < 0 ? 0x00 : 0x07;
      break;
    case 0x05: e = error_at(x); break;
    default: e.mask = 0; break;
  }
  return e;
}

Expected Model::predict(uint16_t addr, int x) const { return predict_byte(addr, x); }

bool Model::check_read(const RegRead& read, const std::vector<uint8_t>& seen, std::string* detail) const {
  std::string first_failure;
  for (int x = read.lo; x <= read.hi; x++) {
    bool ok = true;
    std::string why;
    for (int i = 0; i < read.count && ok; i++) {
      uint16_t addr = static_cast<uint16_t>(read.addr + i);
      char buffer[160];
      if (is_counter_address(addr)) {
        int counter = (addr - 0x300) / 2;
        uint32_t lo = 0;
        uint32_t hi = 0;
        counter_range(counter, x, x, &lo, &hi);
        uint32_t value = seen[i];
        bool low = (addr & 1) == 0;
        if (low && i + 1 < read.count) {
          value |= uint32_t(seen[i + 1]) << 8;
          i++;
        } else if (!low) {
          lo >>= 8;
          hi >>= 8;
        } else {
          lo &= 0xFF;
          hi &= 0xFF;
          if (lo > hi) lo = 0;
        }
        if (value < lo || value > hi) {
          ok = false;
          snprintf(buffer, sizeof buffer, "COUNTER[%d] expected %u..%u seen %u", counter, lo, hi, value);
          why = buffer;
        }
        continue;
      }
      Expected e = predict_byte(addr, x);
      if ((seen[i] ^ e.value) & e.mask) {
        ok = false;
        snprintf(buffer, sizeof buffer, "0x%04X expected 0x%02X mask 0x%02X seen 0x%02X", addr, e.value, e.mask, seen[i]);
        why = buffer;
      }
    }
    if (ok) return true;
    if (first_failure.empty()) first_failure = why + " (crossing " + std::to_string(x) + ")";
  }
  if (detail) *detail = first_failure;
  return false;
}

// DIAGNOSIS
// Search for one lane whose data, taken from a nearby sender crossing or
// zeroed, turns the predicted frame into the one seen.
std::string Model::explain(int r, const Frame& seen) const {
  const Crossing& c = timebase_.at(r);
  int s = r - c.align;
  if (c.weight_set < 0 || s < 0) return "";
  std::array<uint32_t, kLinks> words{};
  for (int l = 0; l < kLinks; l++) words[l] = sender_word(s, l);
  auto frame_of = [&](const std::array<uint32_t, kLinks>& w) {
    std::array<uint32_t, kChannels> value{};
    for (int l = 0; l < kLinks; l++)
      for (int b = 0; b < 4; b++) value[4 * l + b] = decode_channel(static_cast<uint8_t>(w[l] >> (8 * b)));
    EncoderOut out = run_encoder(value, sets_[c.weight_set], configs_[c.weight_set]);
    return std::make_pair(out.latent, energy_code(out.sum));
  };
  std::string found;
  for (int l = 0; l < kLinks; l++) {
    for (int d = -3; d <= 4; d++) {
      std::array<uint32_t, kLinks> w = words;
      w[l] = d == 4 ? 0 : sender_word(s + d, l);
      if (d == 0) continue;
      auto result = frame_of(w);
      if (result.first == seen.latent && result.second == seen.energy) {
        found += " lane " + std::to_string(l) + (d == 4 ? " zero" : " from sender " + std::to_string(s + d));
      }
    }
  }
  return found;
}

}  // namespace sl
