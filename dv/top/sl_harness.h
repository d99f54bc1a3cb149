#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "sl_model.h"

class Vsl_top;
class VerilatedContext;

namespace sl {

// I2C CONTROLLER SCHEDULE
// Fast-mode Plus at 1 MHz on a 440 MHz core: 242 cycles low, 198 high.
constexpr int kSclLow = 242;
constexpr int kSclHigh = 198;
constexpr int kDataDelay = 100;    // controller changes SDA this long after SCL falls
constexpr int kStartHold = 132;    // tHD;STA and tSU;STA, 300 ns
constexpr int kBusFree = 242;      // tBUF
constexpr int kTargetValid = 41;   // target SDA change after SCL falls, in cycles of the pin sample
constexpr int kLandMargin = 60;    // a written byte takes effect by the ACK falling edge plus this

enum class I2cKind { kWrite, kRead, kProbe, kAbandon };

struct I2cByte {
  int op = 0;
  bool controller_drives = true;  // address and write bytes
  bool target_ack = true;         // ACK expected from the target
  bool controller_ack = false;    // read bytes: ACK sent by the controller
  uint8_t value = 0;
  int bits = 8;                   // fewer when the byte is abandoned
  int64_t rise[9] = {};
  int64_t fall[9] = {};
};

struct I2cOp {
  I2cKind kind = I2cKind::kWrite;
  uint8_t device = 0x30;
  uint16_t addr = 0;
  std::vector<uint8_t> data;
  int count = 0;
  int abandon_bits = 0;
  int first_byte = 0;
  int data_byte = 0;  // first data byte (read or written)
  int last_byte = 0;
  int64_t start = 0;
  int64_t end = 0;
  int read_id = -1;
  std::vector<uint8_t> seen;
};

struct Level {
  int64_t cycle;
  bool scl;
  bool sda;
};

class I2cSchedule {
 public:
  explicit I2cSchedule(uint8_t strap) : strap_(strap) {}
  int add(I2cOp op, int64_t earliest);
  std::vector<I2cOp>& ops() { return ops_; }
  const std::vector<I2cOp>& ops() const { return ops_; }
  std::vector<I2cByte>& bytes() { return bytes_; }
  const std::vector<I2cByte>& bytes() const { return bytes_; }
  const std::vector<Level>& wave() const { return wave_; }
  int64_t free_at() const { return free_; }
  uint8_t device() const { return static_cast<uint8_t>(0x30 | (strap_ & 7)); }

 private:
  void level(int64_t t, bool scl, bool sda);
  int64_t start_condition(int64_t t);
  int64_t repeated_start(int64_t fall);
  int64_t stop_condition(int64_t fall);
  int64_t send_byte(int op, int64_t fall, uint8_t value, bool controller, bool target_ack, bool controller_ack,
                    int bits = 8);

  uint8_t strap_;
  std::vector<I2cOp> ops_;
  std::vector<I2cByte> bytes_;
  std::vector<Level> wave_;
  int64_t free_ = INT64_MIN / 4;
  bool sda_ = true;
  bool scl_ = true;
};

inline int crossing_of(int64_t cycle) {
  return static_cast<int>(cycle >= 0 ? cycle / kSlotCycles : -((-cycle + kSlotCycles - 1) / kSlotCycles));
}

// TEST PLAN
struct FcmdTransient {
  int crossing;
  int cycle;
  uint8_t mask;
};

struct MarkerGlitch {
  int crossing;
  int cycle;
};

struct SramCheck {
  int crossing;
  int address;
  uint64_t data;  // the macros must hold this word and its check byte
  int bit = -1;   // macro bit expected inverted, 64 to 71 for the check byte
};

struct Segment {
  Segment();
  Stimulus stim;
  I2cSchedule i2c;
  std::vector<FcmdTransient> fcmd_transients;
  std::vector<MarkerGlitch> marker_glitches;
  int free_write_op = -1;     // model variants cover the landing of this op's data bytes
  int reset_low = 40;         // cycles of rst_n low before the segment
  int marker_start = 0;       // cycles from the rise of rst_n to the first bx_marker, 0 for a marker throughout
  int end_cycle = 0;          // cycle of the last crossing in which rst_n falls for the next segment
  bool first_cycle_access = false;  // strobe on every link and an ORBIT_START code in the release cycle
  std::string dump;           // file for latent codes and accumulators, empty for none
  std::vector<int> window_checks;  // I2C ops whose written words are compared with the SRAM macros
  std::vector<SramCheck> sram_checks;

  // Plan building, in crossings of this segment
  void set_fcmd(int crossing, uint8_t code);
  int write(int crossing, uint16_t addr, std::vector<uint8_t> data);
  int read(int crossing, uint16_t addr, int count);
  int probe(int crossing, uint8_t device);
  int abandon(int crossing, uint16_t addr, std::vector<uint8_t> data, int bits);
  int op_done(int op) const;  // latest landing crossing of the op
  int first_slot() const;     // cycles from the rise of rst_n to cycle 0 of the first slot
  Model preview() const;
  void finalize();
};

// HARNESS
struct Result {
  int mismatches = 0;
  std::vector<std::string> log;
};

class Harness {
 public:
  Harness(std::vector<Segment> segments, const std::string& name, uint64_t seed, int argc, char** argv);
  ~Harness();
  void set_assert_delay(int64_t cycles) { assert_delay_ = cycles; }

  // Observer called in every cycle after the inputs are applied and before the
  // clock edge, with the crossing and cycle of the segment. Unset by default.
  std::function<void(Vsl_top& top, VerilatedContext& context, int crossing, int cycle)> cycle_hook;

  bool run();

 private:
  struct Variant;
  bool run_segment(size_t index);
  void fail(const std::string& text);

  std::vector<Segment> segments_;
  std::string name_;
  uint64_t seed_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vsl_top> top_;
  int64_t cycle_ = 0;
  int failures_ = 0;
  int64_t assert_delay_ = 0;
  std::vector<std::string> messages_;
};

}  // namespace sl
