// =============================================================================
// kq_chain.h : testbench of three chips joined by their links
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "kq_isa.h"
#include "kq_link_wire.h"
#include "kq_regmap.h"

class Vkq_chain_top;
class VerilatedContext;

namespace kq {

constexpr int NumChips = 3;
constexpr int NumHops = NumChips - 1;

// The link constants, codes and states come from kq_isa.h.

// ===========================================================================
// Host accesses
// ===========================================================================

struct HostOp {
  bool write = false;
  bool memory = false;
  uint32_t address = 0;
  uint64_t data = 0;
  bool accepted = false;
  bool aw_done = false;
  bool w_done = false;
  bool done = false;
  unsigned resp = 0;
  uint32_t rdata = 0;
  uint64_t accept_cycle = 0;
  uint64_t accept_time = 0;
  uint64_t presented_cycle = 0;
};
using HostHandle = std::shared_ptr<HostOp>;

struct LogRecord {
  uint64_t time = 0;
  unsigned source = 0;
  unsigned code = 0;
  unsigned detail = 0;
};

// ===========================================================================
// Chain bench
// ===========================================================================

class Chain {
 public:
  Chain(uint64_t seed, const RegisterMap* regs, int argc, char** argv);
  ~Chain();

  // time
  void step();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit);
  uint64_t cycle() const { return cycle_; }
  uint64_t now(int chip) const { return now_[chip]; }

  // reset of the chips in mask, the others keep running
  void reset(unsigned mask, int cycles = 4);

  // host registers by name (BLOCK.REG) and fields
  uint32_t address(const std::string& name);
  uint32_t pack(const std::string& name, const std::vector<std::pair<std::string, int64_t>>& fields);
  uint32_t unpack(const std::string& name, const std::string& field, uint32_t word);
  HostHandle post_write(int chip, uint32_t address, uint32_t data);
  HostHandle post_read(int chip, uint32_t address);
  void wait(const HostHandle& op);
  unsigned write(int chip, const std::string& name, uint32_t data);
  unsigned write(int chip, const std::string& name,
                 const std::vector<std::pair<std::string, int64_t>>& fields);
  uint32_t read(int chip, const std::string& name);
  uint32_t read_field(int chip, const std::string& name, const std::string& field);
  uint64_t read_time(int chip);
  bool pop_log(int chip, LogRecord* record);
  std::vector<LogRecord> drain_log(int chip);

  // memories
  void mem_write(int chip, uint32_t address, uint64_t data);
  void load_program(int chip, int channel, const std::vector<uint64_t>& words);

  // triggers and links
  void trig_level(int chip, int line, bool level) {
    trig_[chip] = level ? (trig_[chip] | (1u << line)) : (trig_[chip] & ~(1u << line));
  }
  LinkWire& down_wire(int hop) { return down_[hop]; }
  LinkWire& up_wire(int hop) { return up_[hop]; }
  uint16_t down_tx(int chip) const { return down_tx_[chip]; }

  // outputs of the current cycle
  int16_t dac_i(int chip, int channel, int lane) const;
  int16_t dac_q(int chip, int channel, int lane) const;
  bool dac_zero(int chip, int channel) const;

  // checks
  void fail(const std::string& message);
  void fatal(const std::string& message);
  void note(const std::string& message);
  bool failed() const { return failures_ > 0; }
  bool stopped() const { return stopped_; }
  int failures() const { return failures_; }
  std::function<void()> monitor;

  std::mt19937_64 rng;

 private:
  void check_handshakes(int chip);
  void drive_host(int chip);
  void observe_host(int chip);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkq_chain_top> top_;
  const RegisterMap* regs_;
  uint64_t cycle_ = 0;
  uint64_t now_[NumChips] = {};
  uint16_t down_tx_[NumChips] = {};
  unsigned rst_n_ = 0;
  int reset_left_[NumChips] = {};
  uint32_t low_history_[NumChips] = {};  // bit k: rst_n was low k cycles ago
  unsigned trig_[NumChips] = {};
  LinkWire down_[NumHops];
  LinkWire up_[NumHops];
  std::deque<HostHandle> queue_[NumChips];
  HostHandle lite_[NumChips];
  HostHandle mem_[NumChips];
  int failures_ = 0;
  bool stopped_ = false;
};

}  // namespace kq
