// =============================================================================
// kq_chain_tests.cpp : chain tests of the chip link
// =============================================================================

#include <algorithm>
#include <cstdarg>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <regex>
#include <sstream>

#include "kq_chain.h"

namespace kq {

namespace {

constexpr uint64_t LockLimit = 60000;
constexpr int EchoInterval = 256;
constexpr int BeaconInterval = 256;
constexpr int BeaconTimeout = 1024;
constexpr unsigned AllLines = (1u << NumTriggers) - 1;

using Fields = std::vector<std::pair<std::string, int64_t>>;

std::string text(const char* format, ...) __attribute__((format(printf, 1, 2)));
std::string text(const char* format, ...) {
  char buffer[512];
  va_list args;
  va_start(args, format);
  vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  return buffer;
}

const char* code_name(unsigned code) {
  static const std::map<unsigned, const char*> names = {
      {ErrSyncBroken, "SYNC_BROKEN"},       {ErrStartAlign, "START_ALIGN"},
      {ErrLinkCrc, "LINK_CRC"},             {ErrLinkFrame, "LINK_FRAME"},
      {ErrLinkEcho, "LINK_ECHO"},           {ErrLinkRxLost, "LINK_RX_LOST"},
      {ErrLinkBeacon, "LINK_BEACON"},       {ErrLinkTimeout, "LINK_TIMEOUT"},
      {ErrLinkRtt, "LINK_RTT"},             {ErrLinkLate, "LINK_LATE"},
      {ErrLinkUnlocked, "LINK_UNLOCKED"},   {ErrLinkEventFull, "LINK_EVENT_FULL"},
      {ErrLinkTxFull, "LINK_TX_FULL"},      {ErrLinkGap, "LINK_GAP"},
      {ErrLinkStop, "LINK_STOP"},
  };
  const auto found = names.find(code);
  return found == names.end() ? error_name(code) : found->second;
}

int64_t time_difference(uint64_t a, uint64_t b) {
  return sign_extend((a - b) & TimeMask, 48);
}

uint64_t assemble_or_die(Chain& chain, const std::string& mnemonic, const AsmFields& fields) {
  uint64_t word = 0;
  std::string error;
  if (!assemble(mnemonic, fields, &word, &error)) chain.fail("assembler: " + error);
  return word;
}

// ===========================================================================
// Hops
// ===========================================================================

// Each hop has a fixed part per direction and the receive latency of each
// receiver, so the delay of a direction is fixed part plus latency.
struct Hop {
  int forward = 10;   // fixed part, DOWN of chip k to UP of chip k + 1
  int backward = 10;  // fixed part, UP of chip k + 1 to DOWN of chip k
  int up_latency = 4;
  int down_latency = 4;
  int delay() const { return forward + up_latency; }
};

struct Setup {
  Hop hops[NumHops];
  int trim[NumChips] = {};
  bool stop = false;
  unsigned sources = AllLines;
  int trig_latency = 256;
  int echo_count = 4;
  int beacon_timeout = BeaconTimeout;
};

Setup random_setup(std::mt19937_64& rng) {
  Setup setup;
  for (Hop& hop : setup.hops) {
    hop.forward = 1 + static_cast<int>(rng() % 30);
    hop.backward = hop.forward;
    hop.up_latency = static_cast<int>(rng() % 40);
    hop.down_latency = static_cast<int>(rng() % 40);
  }
  return setup;
}

// ===========================================================================
// Bench of one test
// ===========================================================================

class ChainTest {
 public:
  ChainTest(Chain& chain) : chain_(chain) {}

  Chain& chain() { return chain_; }

  // Resets are released at random cycles, so the time bases differ before
  // the first alignment.
  void bring_up(const Setup& setup) {
    setup_ = setup;
    for (int hop = 0; hop < NumHops; ++hop) {
      chain_.down_wire(hop).configure(setup.hops[hop].forward, setup.hops[hop].up_latency);
      chain_.up_wire(hop).configure(setup.hops[hop].backward, setup.hops[hop].down_latency);
    }
    for (int chip = 0; chip < NumChips; ++chip) {
      chain_.reset(1u << chip, 4 + static_cast<int>(chain_.rng() % 3000));
    }
    chain_.run(3200);

    for (int chip = 0; chip < NumChips; ++chip) configure(chip);
    follower_cycle_ = chain_.cycle();
    for (int chip = 1; chip < NumChips; ++chip) {
      chain_.write(chip, "LINK.CTRL", chain_.pack("LINK.CTRL", {{"FOLLOWER", 1}, {"STOP", setup.stop}}));
    }
  }

  // A chip leaves LOCKED when it becomes a follower, so its lines come up
  // marked broken and the host clears them once the chain is locked.
  void clear_broken() {
    for (int chip = 0; chip < NumChips; ++chip) check_okay(chip, "TRIG.BROKEN", AllLines);
  }

  void configure(int chip) {
    check_okay(chip, "TRIG.SOURCE", setup_.sources);
    check_okay(chip, "LINK.ECHO_INTERVAL", EchoInterval);
    check_okay(chip, "LINK.ECHO_COUNT", static_cast<uint32_t>(setup_.echo_count));
    check_okay(chip, "LINK.BEACON_INTERVAL", BeaconInterval);
    check_okay(chip, "LINK.BEACON_TIMEOUT", static_cast<uint32_t>(setup_.beacon_timeout));
    check_okay(chip, "LINK.TRIM", static_cast<uint32_t>(setup_.trim[chip]) & 0xff);
    if (chip == 0) check_okay(chip, "LINK.TRIG_LATENCY", static_cast<uint32_t>(setup_.trig_latency));
  }

  void check_okay(int chip, const std::string& name, uint32_t value) {
    const unsigned resp = chain_.write(chip, name, value);
    if (resp != RespOkay) chain_.fail(text("chip %d: write of %s answered %u", chip, name.c_str(), resp));
  }

  unsigned link_state(int chip) { return chain_.read_field(chip, "LINK.STATUS", "STATE"); }

  // Polls every follower until all are LOCKED and returns the cycle. The
  // exact lock cycle of each chip is taken from its time base, which equals
  // the master's from the load on.
  bool wait_locked(uint64_t limit = LockLimit) {
    const uint64_t until = chain_.cycle() + limit;
    while (!chain_.stopped() && chain_.cycle() < until) {
      bool all = true;
      for (int chip = 1; chip < NumChips; ++chip) all = all && link_state(chip) == LinkLocked;
      if (all) return true;
      chain_.run(64);
    }
    chain_.fail("followers not LOCKED within the limit");
    for (int chip = 1; chip < NumChips; ++chip) {
      chain_.note(text("chip %d state %u", chip, link_state(chip)));
    }
    return false;
  }

  // time-base comparison in every cycle
  void watch_time(bool on) { watch_time_ = on; }
  void watch_chips(unsigned mask) { watch_mask_ = mask; }

  void monitor() {
    for (int chip = 1; chip < NumChips; ++chip) {
      const int64_t difference = time_difference(chain_.now(chip), chain_.now(0));
      if (difference == 0 && first_equal_[chip] == 0) first_equal_[chip] = chain_.cycle();
      if (difference != 0) first_equal_[chip] = 0;
      if (!watch_time_ || !((watch_mask_ >> chip) & 1)) continue;
      ++time_cycles_;
      const int64_t size = std::llabs(difference - expected_offset_[chip]);
      largest_time_error_ = std::max<int64_t>(largest_time_error_, size);
      if (size != 0 && time_errors_[chip]++ < 3) {
        chain_.fail(text("chip %d time base %" PRId64 " cycles from the master, expected %" PRId64,
                         chip, difference, expected_offset_[chip]));
      }
    }
    if (dac_watch_) dac_monitor();
  }

  void report_time(const char* what) {
    chain_.note(text("time-base difference %s: largest %" PRId64 " cycles over %" PRIu64
                     " chip-cycles, target 0",
                     what, largest_time_error_, time_cycles_));
  }

  // master time of the cycle at which every follower's time base first
  // equalled the master's for good
  uint64_t lock_cycle(int chip) const { return first_equal_[chip]; }
  uint64_t follower_cycle() const { return follower_cycle_; }
  void expect_offset(int chip, int64_t offset) { expected_offset_[chip] = offset; }

  // -------------------------------------------------------------------------
  // DAC comparison: every chip against the master, same cycle
  // -------------------------------------------------------------------------

  void watch_dac(unsigned channels) {
    dac_watch_ = true;
    dac_channels_ = channels;
    for (int chip = 0; chip < NumChips; ++chip) {
      for (int channel = 0; channel < NumChannels; ++channel) {
        first_nonzero_[chip][channel] = UINT64_MAX;
        shifted_[chip][channel] = 0;
        missing_[chip][channel] = 0;
      }
    }
    compared_ = 0;
  }

  void dac_monitor() {
    for (int channel = 0; channel < NumChannels; ++channel) {
      if (!((dac_channels_ >> channel) & 1)) continue;
      for (int chip = 0; chip < NumChips; ++chip) {
        if (!chain_.dac_zero(chip, channel) && first_nonzero_[chip][channel] == UINT64_MAX) {
          first_nonzero_[chip][channel] = chain_.now(0);
        }
      }
      if (!chain_.dac_zero(0, channel)) ++compared_;
      for (int chip = 1; chip < NumChips; ++chip) {
        bool same = true;
        for (int lane = 0; lane < Lanes; ++lane) {
          same = same && chain_.dac_i(chip, channel, lane) == chain_.dac_i(0, channel, lane) &&
                 chain_.dac_q(chip, channel, lane) == chain_.dac_q(0, channel, lane);
        }
        if (same) continue;
        // A chip that lost a trigger may only be silent, never shifted.
        if (chain_.dac_zero(chip, channel)) {
          if (missing_[chip][channel]++ == 0) first_missing_[chip][channel] = chain_.now(0);
        } else if (shifted_[chip][channel]++ < 3) {
          chain_.fail(text("chip %d channel %d: DAC differs from the master at master time %" PRIu64,
                           chip, channel, chain_.now(0)));
        }
      }
    }
  }

  uint64_t first_nonzero(int chip, int channel) const { return first_nonzero_[chip][channel]; }
  uint64_t missing(int chip, int channel) const { return missing_[chip][channel]; }
  uint64_t first_missing(int chip, int channel) const { return first_missing_[chip][channel]; }
  uint64_t shifted(int chip, int channel) const { return shifted_[chip][channel]; }
  uint64_t compared() const { return compared_; }

  // -------------------------------------------------------------------------
  // Programs and starts
  // -------------------------------------------------------------------------

  void load_all(int channel, const std::vector<uint64_t>& words, unsigned chips = 0x7) {
    for (int chip = 0; chip < NumChips; ++chip) {
      if ((chips >> chip) & 1) chain_.load_program(chip, channel, words);
    }
  }

  // Absolute START of the same master time on every chip, with the frames
  // cleared so that the NCOs are coherent.
  void start_all(unsigned channels, uint64_t at, unsigned chips = 0x7) {
    for (int chip = 0; chip < NumChips; ++chip) {
      if (!((chips >> chip) & 1)) continue;
      check_okay(chip, "TIMEBASE.START_TIME_LO", static_cast<uint32_t>(at));
      check_okay(chip, "TIMEBASE.START_TIME_HI", static_cast<uint32_t>(at >> 32) & 0xffff);
      check_okay(chip, "TIMEBASE.START",
                 chain_.pack("TIMEBASE.START", {{"CHANNELS", channels}, {"ABSOLUTE", 1}, {"CLEAR", 1}}));
    }
  }

  unsigned channel_state(int chip, int channel) {
    return chain_.read_field(chip, "CH[" + std::to_string(channel) + "].STATUS", "STATE");
  }
  unsigned halt_code(int chip, int channel) {
    return chain_.read_field(chip, "CH[" + std::to_string(channel) + "].STATUS", "HALT_CODE");
  }

  bool busy(int chip, unsigned channels) {
    for (int channel = 0; channel < NumChannels; ++channel) {
      if (!((channels >> channel) & 1)) continue;
      const unsigned state = channel_state(chip, channel);
      if (state == ChPrimed || state == ChRunning || state == ChDraining) return true;
    }
    return false;
  }

  void settle(unsigned channels, uint64_t limit) {
    const uint64_t until = chain_.cycle() + limit;
    while (!chain_.stopped() && chain_.cycle() < until) {
      bool any = false;
      for (int chip = 0; chip < NumChips; ++chip) any = any || busy(chip, channels);
      if (!any) return;
      chain_.run(128);
    }
    chain_.fail("channels still busy at the limit");
  }

  // -------------------------------------------------------------------------
  // Master triggers
  // -------------------------------------------------------------------------

  // A pin pulse of three cycles with filter width 1 gives a rising filter
  // edge in master time t0 + 3 (specification section 4.4).
  uint64_t pin_trigger(unsigned lines, uint64_t at) {
    chain_.run_until([&] { return chain_.now(0) + 1 >= at; }, 100000);
    for (int line = 0; line < NumTriggers; ++line) {
      if ((lines >> line) & 1) chain_.trig_level(0, line, true);
    }
    chain_.run(3);
    for (int line = 0; line < NumTriggers; ++line) {
      if ((lines >> line) & 1) chain_.trig_level(0, line, false);
    }
    const uint64_t edge = at + 3;
    return edge;
  }

  // TRIGGER command, edge in C + L_REG
  uint64_t command_trigger(unsigned lines) {
    HostHandle op = chain_.post_write(0, chain_.address("LINK.TRIGGER"), lines);
    chain_.wait(op);
    if (op->resp != RespOkay) chain_.fail("TRIGGER command refused");
    return op->accept_time + LReg;
  }

  // -------------------------------------------------------------------------
  // Logs
  // -------------------------------------------------------------------------

  std::vector<LogRecord> logs(int chip) {
    std::vector<LogRecord> records = chain_.drain_log(chip);
    const uint32_t drops = chain_.read(chip, "LOG.DROPS");
    if (drops != 0) chain_.note(text("chip %d: %u log records dropped", chip, drops));
    return records;
  }

  static int count(const std::vector<LogRecord>& records, unsigned code) {
    return static_cast<int>(std::count_if(records.begin(), records.end(),
                                          [&](const LogRecord& record) { return record.code == code; }));
  }

  void print_logs(int chip, const std::vector<LogRecord>& records) {
    for (const LogRecord& record : records) {
      chain_.note(text("  chip %d log: time %" PRIu64 " source %u code %s (0x%02x) detail 0x%04x", chip,
                       record.time, record.source, code_name(record.code), record.code, record.detail));
    }
  }

 private:
  Chain& chain_;
  Setup setup_;
  uint64_t follower_cycle_ = 0;
  bool watch_time_ = false;
  unsigned watch_mask_ = 0x6;
  uint64_t first_equal_[NumChips] = {};
  int64_t expected_offset_[NumChips] = {};
  int64_t largest_time_error_ = 0;
  uint64_t time_cycles_ = 0;
  int time_errors_[NumChips] = {};
  bool dac_watch_ = false;
  unsigned dac_channels_ = 0;
  uint64_t first_nonzero_[NumChips][NumChannels] = {};
  uint64_t shifted_[NumChips][NumChannels] = {};
  uint64_t missing_[NumChips][NumChannels] = {};
  uint64_t first_missing_[NumChips][NumChannels] = {};
  uint64_t compared_ = 0;
};

std::string describe(const Setup& setup) {
  std::string line;
  for (int hop = 0; hop < NumHops; ++hop) {
    const Hop& h = setup.hops[hop];
    line += text("hop %d: s %d/%d, r_up %d, r_down %d, D %d; ", hop + 1, h.forward, h.backward,
                 h.up_latency, h.down_latency, h.delay());
  }
  return line;
}

// Least L_LINK of the chain, specification section 12.8
int least_link_latency(const Setup& setup) {
  int total = LLinkTx + NumHops * LLinkWait + (NumHops - 1) * LLinkFwd + LLinkDeliver;
  for (const Hop& hop : setup.hops) total += hop.delay();
  return total;
}

// ===========================================================================
// Lock from reset
// ===========================================================================

void test_lock(Chain& chain, ChainTest& test) {
  const Setup setup = random_setup(chain.rng);
  chain.note(describe(setup));
  test.bring_up(setup);
  if (!test.wait_locked()) return;
  test.clear_broken();

  for (int chip = 1; chip < NumChips; ++chip) {
    const uint64_t lock = test.lock_cycle(chip);
    chain.note(text("lock time: chip %d, %" PRIu64 " cycles from the follower write", chip,
                    lock - test.follower_cycle()));
    const uint32_t delay = chain.read_field(chip, "LINK.DELAY", "VALUE");
    const int expected = setup.hops[chip - 1].delay();
    if (static_cast<int>(delay) != expected) {
      chain.fail(text("chip %d: DELAY %u, hop delay %d", chip, delay, expected));
    }
    if (chain.read_field(chip, "LINK.STATUS", "ODD") != 0) chain.fail(text("chip %d: STATUS.odd set", chip));
  }

  test.watch_time(true);
  const uint64_t locked = chain.now(0);
  chain.run(4000);
  test.report_time("after lock");
  for (int chip = 1; chip < NumChips; ++chip) {
    if (test.link_state(chip) != LinkLocked) chain.fail(text("chip %d left LOCKED", chip));
    const auto records = test.logs(chip);
    for (const LogRecord& record : records) {
      if (record.source == SrcLink && record.time >= locked) {
        chain.fail(text("chip %d: link event 0x%02x after lock", chip, record.code));
      }
    }
  }
}

// ===========================================================================
// Random programs waiting in SYNC on link-sourced lines
// ===========================================================================

struct Section {
  unsigned line = 0;
  std::vector<uint64_t> pulses;
  int length = 0;
};

std::vector<uint64_t> random_program(Chain& chain, int sections, unsigned* lines_needed,
                                     int max_length) {
  std::vector<uint64_t> words;
  for (int section = 0; section < sections; ++section) {
    const unsigned line = static_cast<unsigned>(chain.rng() % NumTriggers);
    lines_needed[section] |= 1u << line;
    words.push_back(assemble_or_die(chain, "sync", {{"trig", line}, {"timeout", 200000}}));

    // first pulse is never silent and never zero, so it marks the resume
    int length = 0;
    const int64_t amp = 2000 + static_cast<int64_t>(chain.rng() % 20000);
    const int first = 1 + static_cast<int>(chain.rng() % 8);
    words.push_back(assemble_or_die(chain, "sta", {{"amp", amp}, {"dur", first}}));
    length += first;
    const int extra = static_cast<int>(chain.rng() % 4);
    for (int pulse = 0; pulse < extra && length < max_length; ++pulse) {
      const int duration = 1 + static_cast<int>(chain.rng() % 12);
      switch (chain.rng() % 3) {
        case 0:
          words.push_back(assemble_or_die(
              chain, "stf", {{"freq", static_cast<int64_t>(chain.rng() % 0x10000000)}, {"dur", duration}}));
          break;
        case 1:
          words.push_back(assemble_or_die(
              chain, "stp", {{"phase", static_cast<int64_t>(chain.rng() % 0x10000)}, {"dur", duration}}));
          break;
        default:
          words.push_back(assemble_or_die(
              chain, "sta", {{"amp", static_cast<int64_t>(chain.rng() % 30000)}, {"dur", duration}}));
          break;
      }
      length += duration;
    }
    // silent so that the next section starts from zero output
    words.push_back(assemble_or_die(chain, "sta", {{"silent", 1}, {"amp", 0}, {"dur", 1}}));
  }
  words.push_back(assemble_or_die(chain, "end", {}));
  return words;
}

void test_sync(Chain& chain, ChainTest& test) {
  Setup setup = random_setup(chain.rng);
  chain.note(describe(setup));
  test.bring_up(setup);
  if (!test.wait_locked()) return;
  test.clear_broken();
  test.watch_time(true);

  // same random program and mode per channel on every chip
  constexpr int Sections = 6;
  unsigned lines_needed[Sections] = {};
  const unsigned channels = 1u + static_cast<unsigned>(chain.rng() % 0xff);
  for (int channel = 0; channel < NumChannels; ++channel) {
    if (!((channels >> channel) & 1)) continue;
    const std::vector<uint64_t> words = random_program(chain, Sections, lines_needed, 60);
    test.load_all(channel, words);
    const int mode = static_cast<int>(chain.rng() % 2);
    for (int chip = 0; chip < NumChips; ++chip) {
      test.check_okay(chip, "CH[" + std::to_string(channel) + "].CTRL",
                      chain.pack("CH[" + std::to_string(channel) + "].CTRL", {{"MODE", mode}}));
    }
  }
  const uint64_t start = chain.now(0) + 2000;
  test.start_all(channels, start);
  chain.run_until([&] { return chain.now(0) >= start + 50; }, 10000);
  test.watch_dac(channels);

  // one trigger per section, by pin or TRIGGER command, spaced beyond L_LINK
  const int latency = 256;
  uint64_t first_target = 0;
  for (int section = 0; section < Sections; ++section) {
    const unsigned lines = lines_needed[section] | static_cast<unsigned>(chain.rng() % 16);
    uint64_t edge = 0;
    if (chain.rng() % 2) {
      edge = test.pin_trigger(lines, chain.now(0) + 20);
    } else {
      edge = test.command_trigger(lines);
    }
    if (section == 0) first_target = edge + latency;
    chain.run(latency + 200);
  }
  test.settle(channels, 20000);

  int checked = 0;
  for (int channel = 0; channel < NumChannels; ++channel) {
    if (!((channels >> channel) & 1)) continue;
    for (int chip = 0; chip < NumChips; ++chip) {
      const uint64_t expected = first_target + LSync + LOut;
      const uint64_t seen = test.first_nonzero(chip, channel);
      if (seen != expected) {
        chain.fail(text("chip %d channel %d: first sample at master time %" PRIu64 ", expected T + L_SYNC + L_OUT = %" PRIu64,
                        chip, channel, seen, expected));
      }
      if (test.channel_state(chip, channel) != ChDone) {
        chain.fail(text("chip %d channel %d: not DONE (halt code 0x%02x)", chip, channel, test.halt_code(chip, channel)));
      }
      if (test.missing(chip, channel) != 0) {
        chain.fail(text("chip %d channel %d: %" PRIu64 " cycles without the master's pulse", chip, channel,
                        test.missing(chip, channel)));
      }
      ++checked;
    }
  }
  chain.note(text("trigger firing: %d channel streams checked for the first sample at T + L_SYNC + L_OUT, "
                  "%" PRIu64 " non-zero master cycles compared on every chip",
                  checked, test.compared()));
  test.report_time("while running");
}

// ===========================================================================
// Least L_LINK, edges on every line and full master queues (LK-3)
// ===========================================================================

// Every chip either fires at the master's cycle or, when the trigger is
// late on it, logs LINK_LATE and halts. A shifted pulse is a failure.
void run_bursts(Chain& chain, ChainTest& test, int latency, bool expect_clean, bool expect_late) {
  Setup setup;
  for (Hop& hop : setup.hops) {
    hop.forward = 15;
    hop.backward = 15;
    hop.up_latency = 5;
    hop.down_latency = 5;
  }
  setup.trig_latency = latency;
  chain.note(describe(setup) + text("L_LINK %d, least %d", latency, least_link_latency(setup)));
  test.bring_up(setup);
  if (!test.wait_locked()) return;
  test.clear_broken();
  test.watch_time(true);

  // a SYNC per trigger on every line, one channel per line
  constexpr int Triggers = 24;
  for (int line = 0; line < NumTriggers; ++line) {
    std::vector<uint64_t> words;
    for (int index = 0; index < Triggers; ++index) {
      words.push_back(assemble_or_die(chain, "sync", {{"trig", line}, {"timeout", 400000}}));
      words.push_back(assemble_or_die(chain, "sta", {{"amp", 1000 + 500 * index}, {"dur", 1}}));
      words.push_back(assemble_or_die(chain, "sta", {{"silent", 1}, {"amp", 0}, {"dur", 1}}));
    }
    words.push_back(assemble_or_die(chain, "end", {}));
    test.load_all(line, words);
  }
  const unsigned channels = AllLines;
  const uint64_t start = chain.now(0) + 2000;
  test.start_all(channels, start);
  chain.run_until([&] { return chain.now(0) >= start + 20; }, 10000);
  test.watch_dac(channels);

  // edges on every line in one cycle, then bursts of commands
  int sent = 0;
  for (int round = 0; round < 4; ++round) {
    test.pin_trigger(AllLines, chain.now(0) + 10);
    ++sent;
    for (int burst = 0; burst < 4; ++burst) {
      chain.post_write(0, chain.address("LINK.TRIGGER"), AllLines);
      ++sent;
    }
    chain.run(static_cast<uint64_t>(latency) + 400);
  }
  chain.run(2000);

  int late = 0;
  int halted = 0;
  for (int chip = 0; chip < NumChips; ++chip) {
    const auto records = test.logs(chip);
    late += ChainTest::count(records, ErrLinkLate);
    for (int channel = 0; channel < NumTriggers; ++channel) {
      if (test.shifted(chip, channel) != 0) continue;
      const unsigned state = test.channel_state(chip, channel);
      if (test.missing(chip, channel) != 0) {
        ++halted;
        if (state != ChHalted || test.halt_code(chip, channel) != ErrSyncBroken) {
          chain.fail(text("chip %d channel %d: missed a trigger but is in state %u", chip, channel, state));
        }
        if (ChainTest::count(records, ErrLinkLate) == 0 && ChainTest::count(records, ErrLinkGap) == 0) {
          chain.fail(text("chip %d: a trigger was missed without LINK_LATE or LINK_GAP", chip));
          test.print_logs(chip, records);
        }
      }
    }
    if (expect_clean && ChainTest::count(records, ErrLinkLate) != 0) {
      chain.fail(text("chip %d: LINK_LATE at L_LINK %d, not below the least value", chip, latency));
      test.print_logs(chip, records);
    }
  }
  if (expect_late && late == 0) chain.fail(text("no LINK_LATE at L_LINK %d", latency));
  chain.note(text("L_LINK %d: %d link edges sent, %d LINK_LATE, %d channels halted, %" PRIu64
                  " non-zero master cycles compared",
                  latency, sent, late, halted, test.compared()));
  test.report_time("during bursts");
}

void test_least(Chain& chain, ChainTest& test) {
  Setup probe;
  for (Hop& hop : probe.hops) {
    hop.forward = 15;
    hop.up_latency = 5;
  }
  run_bursts(chain, test, least_link_latency(probe), true, false);
}

void test_below(Chain& chain, ChainTest& test) {
  Setup probe;
  for (Hop& hop : probe.hops) {
    hop.forward = 15;
    hop.up_latency = 5;
  }
  run_bursts(chain, test, least_link_latency(probe) - 1, false, false);
}

void test_late(Chain& chain, ChainTest& test) {
  // far below the least value the last chip is late on every trigger
  run_bursts(chain, test, 60, false, true);
}

// ===========================================================================
// Periodic triggers with a fault on the chain (LK-1, reset of a follower)
// ===========================================================================

enum class Fault { BitError, LateDrop, Restart, Reset };

constexpr int PeriodicTriggers = 12;
constexpr int TriggerPeriod = 400;
constexpr int FaultTrigger = 4;

void load_periodic(Chain& chain, ChainTest& test) {
  std::vector<uint64_t> words;
  for (int index = 0; index < PeriodicTriggers; ++index) {
    words.push_back(assemble_or_die(chain, "sync", {{"trig", 0}, {"timeout", 400000}}));
    words.push_back(assemble_or_die(chain, "sta", {{"amp", 1000 + 1000 * index}, {"dur", 3}}));
    words.push_back(assemble_or_die(chain, "sta", {{"silent", 1}, {"amp", 0}, {"dur", 1}}));
  }
  words.push_back(assemble_or_die(chain, "end", {}));
  test.load_all(0, words);
}

void run_periodic(Chain& chain, ChainTest& test, Fault fault) {
  Setup setup = random_setup(chain.rng);
  setup.stop = true;
  chain.note(describe(setup));
  test.bring_up(setup);
  if (!test.wait_locked()) return;
  test.clear_broken();
  test.watch_time(true);

  load_periodic(chain, test);
  const uint64_t start = chain.now(0) + 2000;
  test.start_all(0x1, start);
  chain.run_until([&] { return chain.now(0) >= start + 20; }, 10000);
  test.watch_dac(0x1);

  // fault aimed at the TRIGGER frame of one trigger on the last hop
  const int last = NumHops - 1;
  if (fault == Fault::BitError) {
    chain.down_wire(last).flip_frame(FrameTrigger, FaultTrigger, 1, 0x0100);
  } else if (fault == Fault::LateDrop) {
    chain.down_wire(last).drop_frame(FrameTrigger, FaultTrigger, 30, setup.hops[last].up_latency);
  }

  for (int index = 0; index < PeriodicTriggers && !chain.stopped(); ++index) {
    if (index == FaultTrigger && fault == Fault::Restart) {
      test.check_okay(1, "LINK.CMD", chain.pack("LINK.CMD", {{"RESTART", 1}}));
    }
    if (index == FaultTrigger && fault == Fault::Reset) {
      test.watch_chips(0x4);
      chain.reset(0x2, 8);
    }
    test.command_trigger(0x1);
    chain.run(TriggerPeriod);
  }
  chain.run(2 * setup.beacon_timeout);

  // every chip resumed with the master or halted, never a period late
  for (int chip = 1; chip < NumChips; ++chip) {
    const auto records = test.logs(chip);
    const unsigned state = test.channel_state(chip, 0);
    const bool lost = test.missing(chip, 0) != 0;
    chain.note(text("chip %d: channel state %u, %" PRIu64 " master cycles with output missing, %" PRIu64
                    " shifted",
                    chip, state, test.missing(chip, 0), test.shifted(chip, 0)));
    test.print_logs(chip, records);
    if (lost && fault == Fault::Reset && chip == 1) continue;
    if (lost && state != ChHalted && state != ChStopped) {
      chain.fail(text("chip %d: lost a trigger and is in state %u", chip, state));
    }
    if (!lost && state != ChDone) chain.fail(text("chip %d: state %u, expected DONE", chip, state));
  }
  if ((fault == Fault::BitError || fault == Fault::LateDrop) && chain.down_wire(last).frames_hit() != 1) {
    chain.fail("the fault did not meet its TRIGGER frame");
  }
  if (fault == Fault::BitError || fault == Fault::LateDrop) {
    if (test.missing(2, 0) == 0) chain.fail("chip 2 fired a trigger whose frame it never received");
    if (test.missing(1, 0) != 0) chain.fail("chip 1 missed a trigger of a fault on the next hop");
  }

  // the chain locks again and agrees on the time
  // The role goes first, because as a master the reset chip would send
  // BEACONs with its own time base and chip 2 could align to them.
  if (fault == Fault::Reset) {
    test.check_okay(1, "LINK.CTRL", chain.pack("LINK.CTRL", {{"FOLLOWER", 1}, {"STOP", 1}}));
    test.configure(1);
  }
  test.watch_chips(0x4);
  if (!test.wait_locked()) return;
  for (int chip = 1; chip < NumChips; ++chip) {
    chain.note(text("chip %d locked again: DELAY %u, time base %" PRId64 " from the master", chip,
                    chain.read_field(chip, "LINK.DELAY", "VALUE"),
                    time_difference(chain.now(chip), chain.now(0))));
  }
  test.watch_chips(0x6);
  chain.run(2000);
  test.report_time("after the fault");
}

void test_crc_last(Chain& chain, ChainTest& test) { run_periodic(chain, test, Fault::BitError); }
void test_drop_last(Chain& chain, ChainTest& test) { run_periodic(chain, test, Fault::LateDrop); }
void test_restart_middle(Chain& chain, ChainTest& test) { run_periodic(chain, test, Fault::Restart); }
void test_reset_middle(Chain& chain, ChainTest& test) { run_periodic(chain, test, Fault::Reset); }

// ===========================================================================
// Relock of one direction with another receive latency (LK-2)
// ===========================================================================

void relock_step(Chain& chain, ChainTest& test, LinkWire& wire, int chip, unsigned code,
                 const char* what) {
  const int old_latency = wire.latency();
  int new_latency = old_latency + 1 + static_cast<int>(chain.rng() % 8);
  if (chain.rng() % 2 && old_latency >= 9) new_latency = old_latency - 1 - static_cast<int>(chain.rng() % 8);
  wire.drop(chain.cycle() + 50, 40, new_latency);
  chain.run(400);
  if (!test.wait_locked()) return;
  chain.run(1000);
  const auto records = test.logs(chip);
  if (ChainTest::count(records, code) == 0) {
    chain.fail(text("chip %d: no %s after %s", chip, code_name(code), what));
    test.print_logs(chip, records);
  }
  chain.note(text("%s: latency %d to %d, chip %d relocked", what, old_latency, new_latency, chip));
}

void test_relock(Chain& chain, ChainTest& test) {
  Setup setup = random_setup(chain.rng);
  chain.note(describe(setup));
  test.bring_up(setup);
  if (!test.wait_locked()) return;
  test.clear_broken();

  // The time bases are never stepped, so they match in every cycle.
  test.watch_time(true);
  relock_step(chain, test, chain.down_wire(0), 1, ErrLinkRxLost, "UP receiver of chip 1");
  relock_step(chain, test, chain.up_wire(1), 2, ErrLinkRtt, "DOWN receiver of chip 1");
  relock_step(chain, test, chain.down_wire(1), 2, ErrLinkRxLost, "UP receiver of chip 2");
  relock_step(chain, test, chain.up_wire(0), 1, ErrLinkRtt, "DOWN receiver of chip 0");
  for (int chip = 1; chip < NumChips; ++chip) {
    const uint32_t delay = chain.read_field(chip, "LINK.DELAY", "VALUE");
    const int expected = chain.down_wire(chip - 1).delay();
    if (static_cast<int>(delay) != expected) chain.fail(text("chip %d: DELAY %u, hop delay %d", chip, delay, expected));
  }
  test.report_time("across relocks");
}

// ===========================================================================
// START around the alignment load (LK-4)
// ===========================================================================

void test_start_align(Chain& chain, ChainTest& test) {
  Setup setup = random_setup(chain.rng);
  chain.note(describe(setup));
  test.bring_up(setup);
  if (!test.wait_locked()) return;
  test.clear_broken();
  test.watch_time(true);

  // one channel per offset, so a refused START leaves its channel IDLE
  constexpr int FirstOffset = -3;
  constexpr int LastOffset = 1;
  for (int offset = FirstOffset; offset <= LastOffset; ++offset) {
    chain.load_program(1, offset - FirstOffset,
                       {assemble_or_die(chain, "sta", {{"amp", 3000}, {"dur", 40}}),
                        assemble_or_die(chain, "end", {})});
  }

  // host latency from posting to the accept, no gaps in this bench
  HostHandle probe = chain.post_write(1, chain.address("LINK.TRIM"), 0);
  const uint64_t posted = chain.cycle();
  chain.wait(probe);
  const uint64_t host_latency = probe->accept_cycle - posted;

  // BEACON start words on the master's DOWN port
  std::vector<uint64_t> beacons;
  int frame_left = 0;
  const auto previous = chain.monitor;
  chain.monitor = [&] {
    previous();
    const uint16_t word = chain.down_tx(0);
    if (frame_left > 0) {
      --frame_left;
    } else if ((word >> 4) == LinkStartMark) {
      frame_left = LinkFrameWords - 1;
      if ((word & 0xf) == FrameBeacon) beacons.push_back(chain.cycle());
    }
  };

  const uint64_t delay = static_cast<uint64_t>(setup.hops[0].delay());
  int offset = FirstOffset;
  int attempts = 0;
  while (offset <= LastOffset && !chain.stopped() && attempts++ < 20) {
    test.check_okay(1, "LINK.CMD", chain.pack("LINK.CMD", {{"RESTART", 1}}));
    chain.run_until([&] { return test.link_state(1) == LinkAligning; }, 20000);
    const uint64_t seen = chain.cycle();

    // The state is polled, so the entry to ALIGNING is known to within a
    // read. A BEACON arriving inside that window makes the load cycle
    // uncertain, and the attempt is repeated.
    bool unclear = false;
    for (uint64_t sent : beacons) {
      if (sent + delay + LLinkCheck + 12 >= seen && sent + delay <= seen) unclear = true;
    }
    chain.run_until([&] { return !beacons.empty() && beacons.back() + delay > seen; }, 2000);
    const uint64_t load = beacons.back() + delay + LLinkLoad;
    const uint64_t target = load + static_cast<uint64_t>(static_cast<int64_t>(offset));
    if (unclear || target < chain.cycle() + host_latency + 1) {
      test.wait_locked();
      continue;
    }
    chain.run_until([&] { return chain.cycle() + host_latency >= target; }, 2000);
    const int channel = offset - FirstOffset;
    HostHandle start = chain.post_write(1, chain.address("TIMEBASE.START"),
                                        chain.pack("TIMEBASE.START", {{"CHANNELS", 1u << channel}}));
    chain.wait(start);
    if (start->accept_cycle != target) {
      chain.note(text("offset %d: START accepted %" PRId64 " cycles from the load cycle, repeated", offset,
                      static_cast<int64_t>(start->accept_cycle - load)));
      test.settle(0x1fu, 5000);
      test.logs(1);
      test.wait_locked();
      continue;
    }
    const unsigned state = test.link_state(1);
    test.settle(1u << channel, 5000);
    const unsigned channel_state = test.channel_state(1, channel);
    const auto records = test.logs(1);
    const int refused = ChainTest::count(records, ErrStartAlign);
    chain.note(text("START at L%+d: link state %u after the load, channel state %u, %d START_ALIGN", offset,
                    state, channel_state, refused));
    if (offset == -3) {
      if (state != LinkAligning || channel_state != ChDone || refused != 0) {
        chain.fail("START at L-3: expected the load refused and the START run");
      }
    } else if (offset < 0) {
      if (state != LinkLocked || channel_state != ChIdle || refused != 1) {
        chain.fail(text("START at L%d: expected the load taken and START_ALIGN", offset));
      }
    } else if (state != LinkLocked || channel_state != ChDone || refused != 0) {
      chain.fail(text("START at L+%d: expected the load taken and the START run", offset));
    }
    for (const LogRecord& record : records) {
      if (record.code == ErrStartAlign && record.time != start->accept_time + LReg) {
        chain.fail(text("START_ALIGN logged at %" PRIu64 ", expected C + L_REG = %" PRIu64, record.time,
                        start->accept_time + LReg));
      }
    }
    if (!test.wait_locked()) break;
    ++offset;
  }
  chain.monitor = previous;
  if (offset <= LastOffset) chain.fail(text("START at L%+d was never placed", offset));
  test.report_time("around START");
}

// ===========================================================================
// Edges on a link-sourced line every few cycles (LK-5)
// ===========================================================================

void test_edge_storm(Chain& chain, ChainTest& test) {
  Setup setup = random_setup(chain.rng);
  chain.note(describe(setup));
  test.bring_up(setup);
  if (!test.wait_locked()) return;
  test.clear_broken();
  test.watch_time(true);

  const int period = 4 + static_cast<int>(chain.rng() % 5);
  int edges = 0;
  for (int cycle = 0; cycle < 6000; cycle += period) {
    chain.trig_level(0, 0, true);
    chain.run(2);
    chain.trig_level(0, 0, false);
    chain.run(static_cast<uint64_t>(period - 2));
    ++edges;
  }
  chain.run(1000);

  const auto master = test.logs(0);
  const int full = ChainTest::count(master, ErrLinkTxFull);
  const uint32_t drops = chain.read(0, "LINK.DROPS");
  const uint32_t sequence = chain.read_field(0, "LINK.STATUS", "SEQ");
  chain.note(text("edge every %d cycles: %d edges, %u dropped at the master (%d logged), %u sent", period,
                  edges, drops, full, sequence));
  if (drops == 0 || full == 0) chain.fail("no excess trigger was dropped and logged at the master");
  for (int chip = 1; chip < NumChips; ++chip) {
    if (test.link_state(chip) != LinkLocked) chain.fail(text("chip %d lost lock", chip));
    const auto records = test.logs(chip);
    for (const LogRecord& record : records) {
      if (record.source == SrcLink) {
        chain.fail(text("chip %d: link event %s", chip, code_name(record.code)));
      }
    }
    const uint32_t expected = chain.read_field(chip, "LINK.STATUS", "SEQ");
    if (expected != sequence) chain.fail(text("chip %d expects sequence %u, master sends %u", chip, expected, sequence));
  }
  test.report_time("under the edge storm");
}

// ===========================================================================
// Odd RTT, with and without trim
// ===========================================================================

void test_odd(Chain& chain, ChainTest& test) {
  Setup setup = random_setup(chain.rng);
  setup.hops[0].backward = setup.hops[0].forward + 1;  // floor gives the forward delay
  setup.hops[1].forward = setup.hops[1].backward + 1;  // floor is one short
  chain.note(describe(setup));
  test.bring_up(setup);
  test.expect_offset(2, -1);
  if (!test.wait_locked()) return;
  test.clear_broken();
  test.watch_time(true);
  chain.run(2000);

  for (int chip = 1; chip < NumChips; ++chip) {
    const uint32_t odd = chain.read_field(chip, "LINK.STATUS", "ODD");
    const uint32_t delay = chain.read_field(chip, "LINK.DELAY", "VALUE");
    const int expected = setup.hops[chip - 1].delay() - (chip == 2 ? 1 : 0);
    chain.note(text("chip %d without trim: odd %u, DELAY %u, hop delay %d", chip, odd, delay,
                    setup.hops[chip - 1].delay()));
    if (odd != 1) chain.fail(text("chip %d: STATUS.odd clear on an odd RTT", chip));
    if (static_cast<int>(delay) != expected) chain.fail(text("chip %d: DELAY %u, expected %d", chip, delay, expected));
  }

  // TRIM of one cycle takes chip 2 onto the master's time
  test.watch_time(false);
  test.check_okay(2, "LINK.TRIM", 1);
  test.check_okay(2, "LINK.CMD", chain.pack("LINK.CMD", {{"RESTART", 1}}));
  chain.run(100);
  if (!test.wait_locked()) return;
  test.expect_offset(2, 0);
  test.watch_time(true);
  chain.run(2000);
  const uint32_t delay = chain.read_field(2, "LINK.DELAY", "VALUE");
  if (static_cast<int>(delay) != setup.hops[1].delay()) {
    chain.fail(text("chip 2 with TRIM 1: DELAY %u, hop delay %d", delay, setup.hops[1].delay()));
  }
  test.report_time("with odd RTT (chip 2 expected -1 without trim)");
}

// ===========================================================================
// Slip of one direction while channels run
// ===========================================================================

void test_slip(Chain& chain, ChainTest& test) {
  Setup setup = random_setup(chain.rng);
  setup.stop = true;
  chain.note(describe(setup));
  test.bring_up(setup);
  if (!test.wait_locked()) return;
  test.clear_broken();
  test.watch_time(true);

  test.load_all(0, {assemble_or_die(chain, "sta", {{"amp", 4000}, {"dur", 3000}}),
                    assemble_or_die(chain, "end", {})});
  const uint64_t start = chain.now(0) + 2000;
  test.start_all(0x1, start);
  chain.run_until([&] { return chain.now(0) >= start + 100; }, 10000);
  test.watch_dac(0x1);

  const int step = chain.rng() % 2 ? 1 : -1;
  const int old_delay = chain.down_wire(1).delay();
  chain.down_wire(1).slip(chain.cycle() + 10, step);
  chain.run(3500);

  const auto records = test.logs(2);
  test.print_logs(2, records);
  uint64_t loss = 0;
  uint64_t stop = 0;
  for (const LogRecord& record : records) {
    if ((record.code == ErrLinkBeacon || record.code == ErrLinkRtt) && loss == 0) loss = record.time;
    if (record.code == ErrLinkStop && stop == 0) stop = record.time;
  }
  if (loss == 0 || stop != loss) chain.fail("chip 2: no lock loss with LINK_STOP in its cycle");
  if (test.channel_state(2, 0) != ChStopped) chain.fail(text("chip 2 channel state %u, expected STOPPED", test.channel_state(2, 0)));
  if (test.channel_state(1, 0) != ChDone) chain.fail("chip 1 channel did not finish");
  if (loss != 0 && test.first_missing(2, 0) != loss + LLinkStop + LOut) {
    chain.fail(text("chip 2 output stopped at master time %" PRIu64 ", expected X + L_LINK_STOP + L_OUT = %" PRIu64,
                    test.first_missing(2, 0), loss + LLinkStop + LOut));
  }
  if (!test.wait_locked()) return;
  chain.run(1000);
  const uint32_t delay = chain.read_field(2, "LINK.DELAY", "VALUE");
  chain.note(text("slip of %+d on hop 2: delay %d to %d, DELAY %u", step, old_delay, chain.down_wire(1).delay(), delay));
  if (static_cast<int>(delay) != chain.down_wire(1).delay()) chain.fail("chip 2: DELAY does not follow the slip");
  test.report_time("across the slip");
}

// ===========================================================================
// Alignment requested while a channel runs
// ===========================================================================

void test_align_busy(Chain& chain, ChainTest& test) {
  Setup setup = random_setup(chain.rng);
  chain.note(describe(setup));
  test.bring_up(setup);
  if (!test.wait_locked()) return;
  test.clear_broken();
  test.watch_time(true);

  // a load taken while busy would step the time base by the trim
  constexpr int Trim = 5;
  test.load_all(0, {assemble_or_die(chain, "wait", {{"dur", 5000}}), assemble_or_die(chain, "end", {})}, 0x4);
  test.check_okay(2, "LINK.TRIM", Trim);
  test.check_okay(2, "TIMEBASE.START", chain.pack("TIMEBASE.START", {{"CHANNELS", 1}}));
  test.check_okay(2, "LINK.CMD", chain.pack("LINK.CMD", {{"RESTART", 1}}));

  int aligning_polls = 0;
  while (!chain.stopped() && test.busy(2, 0x1)) {
    const unsigned state = test.link_state(2);
    if (state == LinkAligning) ++aligning_polls;
    if (state == LinkLocked) chain.fail("chip 2 locked while its channel ran");
    chain.run(64);
  }
  chain.note(text("chip 2 stayed unlocked while busy, %d polls in ALIGNING", aligning_polls));
  if (aligning_polls == 0) chain.fail("chip 2 never reached ALIGNING while busy");

  test.watch_time(false);
  if (!test.wait_locked()) return;
  test.expect_offset(2, Trim);
  test.watch_time(true);
  chain.run(1000);
  test.report_time("with the trim applied after the run");
}

// ===========================================================================
// Test table and main
// ===========================================================================

using TestFunction = void (*)(Chain&, ChainTest&);

const std::map<std::string, TestFunction>& tests() {
  static const std::map<std::string, TestFunction> table = {
      {"lock", test_lock},
      {"sync", test_sync},
      {"least", test_least},
      {"below", test_below},
      {"late", test_late},
      {"crc_last", test_crc_last},
      {"drop_last", test_drop_last},
      {"restart_middle", test_restart_middle},
      {"reset_middle", test_reset_middle},
      {"relock", test_relock},
      {"start_align", test_start_align},
      {"edge_storm", test_edge_storm},
      {"odd", test_odd},
      {"slip", test_slip},
      {"align_busy", test_align_busy},
  };
  return table;
}

// The bench keeps its own copy of the link constants, so every one is
// compared with the RTL package before a run.
bool check_constants(const std::string& path) {
  std::ifstream file(path);
  if (!file) {
    printf("FAIL cannot read %s\n", path.c_str());
    return false;
  }
  std::stringstream contents;
  contents << file.rdbuf();
  const std::string body = contents.str();
  const std::map<std::string, int> expected = {
      {"LLinkTx", LLinkTx},         {"LLinkFwd", LLinkFwd},     {"LLinkEcho", LLinkEcho},
      {"LLinkCheck", LLinkCheck},   {"LLinkDeliver", LLinkDeliver}, {"LLinkLoad", LLinkLoad},
      {"LLinkValid", LLinkValid},   {"LLinkPush", LLinkPush},   {"LLinkEdge", LLinkEdge},
      {"LLinkStop", LLinkStop},     {"LLinkBreak", LLinkBreak}, {"LLinkMin", LLinkMin},
      {"LinkFrameWords", LinkFrameWords},
  };
  bool good = true;
  for (const auto& [name, value] : expected) {
    std::smatch match;
    const std::regex pattern("localparam\\s+int\\s+" + name + "\\s*=\\s*(\\d+)\\s*;");
    if (!std::regex_search(body, match, pattern)) {
      printf("FAIL %s not found in %s\n", name.c_str(), path.c_str());
      good = false;
    } else if (std::stoi(match[1]) != value) {
      printf("FAIL %s is %s in the package and %d in the bench\n", name.c_str(), match[1].str().c_str(), value);
      good = false;
    }
  }
  return good;
}

}  // namespace

}  // namespace kq

int main(int argc, char** argv) {
  using namespace kq;
  std::string name;
  uint64_t first = 1;
  uint64_t last = 1;
  std::string regs_path = "sw/kq_regs.h";
  std::string package = "rtl/common/kq_pkg.sv";
  for (int index = 1; index < argc; ++index) {
    const std::string arg = argv[index];
    if (arg == "--test" && index + 1 < argc) {
      name = argv[++index];
    } else if (arg == "--seed" && index + 1 < argc) {
      first = last = std::stoull(argv[++index]);
    } else if (arg == "--seeds" && index + 1 < argc) {
      const std::string range = argv[++index];
      const size_t colon = range.find(':');
      first = std::stoull(range.substr(0, colon));
      last = colon == std::string::npos ? first : std::stoull(range.substr(colon + 1));
    } else if (arg == "--regs" && index + 1 < argc) {
      regs_path = argv[++index];
    } else if (arg.rfind("+verilator+", 0) == 0) {
      continue;
    } else {
      printf("FAIL unknown option %s\n", arg.c_str());
      return 2;
    }
  }
  const auto found = tests().find(name);
  if (found == tests().end()) {
    printf("FAIL unknown test '%s'\n", name.c_str());
    return 2;
  }
  if (!check_constants(package)) return 1;
  RegisterMap regs;
  std::string error;
  if (!regs.load(regs_path, &error)) {
    printf("FAIL register header: %s\n", error.c_str());
    return 1;
  }

  int failed = 0;
  for (uint64_t seed = first; seed <= last; ++seed) {
    printf("--- %s seed %llu\n", name.c_str(), static_cast<unsigned long long>(seed));
    Chain chain(seed, &regs, argc, argv);
    ChainTest test(chain);
    chain.monitor = [&] { test.monitor(); };
    found->second(chain, test);
    const bool bad = chain.failed();
    printf("%s %s seed %llu at cycle %llu\n", bad ? "FAIL" : "PASS", name.c_str(),
           static_cast<unsigned long long>(seed), static_cast<unsigned long long>(chain.cycle()));
    if (bad) ++failed;
  }
  printf("%s: %llu seeds, %d failed\n", name.c_str(), static_cast<unsigned long long>(last - first + 1), failed);
  return failed == 0 ? 0 : 1;
}
