// =============================================================================
// kq_random.cpp : eight-channel random programs from a seed
// =============================================================================

#include <algorithm>
#include <cstdio>

#include "kq_script.h"

namespace kq {

namespace {

constexpr int EnvSamples = 512;
constexpr uint32_t BarTimeout = 20000;

// readout programs
constexpr int WeightSamples = 512;
constexpr uint64_t MaxWindow = 48;
constexpr unsigned BitsPerInput = 8;
constexpr unsigned MaxConditionals = 12;

// coefficient writes during a run, each of which may open timing readings
constexpr unsigned MaxLiveWrites = 6;

// capture
constexpr uint64_t CaptureQuiet = 150;

class RandomTest {
 public:
  RandomTest(Bench* bench, bool readout, bool conditioning, bool capture)
      : bench_(*bench),
        rng_(bench->rng),
        loader_(bench),
        readout_(readout),
        conditioning_(conditioning),
        capture_(capture) {}
  int run();

 private:
  uint64_t pick(uint64_t count) { return rng_() % count; }
  bool chance(unsigned percent) { return pick(100) < percent; }
  uint64_t word(const std::string& mnemonic, const AsmFields& fields);
  void write_reg(uint32_t address, uint32_t data);
  void setup();
  void channel_settings();
  void coefficients(int channel);
  uint32_t coefficient_word(uint32_t offset);
  std::vector<uint64_t> program(int channel, const std::vector<unsigned>& barriers,
                                size_t segment_length);
  void start_run();
  void traffic();
  void finish_checks();
  void readout_setup();
  void readout_settings();
  void readout_traffic();
  void readout_checks();
  void disturb();
  bool readout_slot(int channel, std::vector<uint64_t>* words);
  int64_t conditional_bit(int channel);
  void capture_setup();
  void capture_traffic();

  Bench& bench_;
  std::mt19937_64& rng_;
  Loader loader_;
  unsigned env_count_ = 0;
  unsigned widths_[NumTriggers] = {};
  unsigned armed_ = 0;
  bool conditional_[NumChannels] = {};

  // Readout roles of a run: one reader per input, a channel that steers on
  // the results and one whose frames follow them through feedback rules.
  bool readout_ = false;
  int reader_[NumInputs] = {-1, -1};
  int steered_ = -1;
  int follower_ = -1;
  unsigned ro_delay_[NumInputs] = {};
  unsigned next_bit_[NumInputs] = {};
  unsigned conditionals_ = 0;
  uint64_t shots_ = 0;
  uint64_t ones_ = 0;
  uint64_t invalids_ = 0;

  uint64_t joint_counts_ = 0;

  bool conditioning_ = false;
  unsigned live_writes_ = 0;
  // A stop of a reader while it has an RDO in flight, a readout reset
  // while a window is scheduled or open, and a halt right after an RDO
  int stop_channel_ = -1;
  uint64_t stop_from_ = 0;
  int reset_input_ = -1;
  uint64_t reset_from_ = 0;
  bool halt_planned_ = false;
  uint64_t stops_ = 0;
  uint64_t resets_ = 0;
  uint64_t halts_ = 0;

  // The host frees the ring from a WPTR read now and then.
  bool capture_ = false;
  unsigned consume_percent_ = 0;
  LiteHandle wptr_read_;
  bool double_cut_ = false;
  uint64_t double_cuts_ = 0;
  uint64_t capture_resets_ = 0;
  uint64_t drops_clears_ = 0;
  uint64_t ctrl_writes_ = 0;
  uint64_t cause_reads_ = 0;
  uint64_t cause_clears_ = 0;
  uint64_t planted_errors_ = 0;
  uint64_t stop_clears_ = 0;
};

uint64_t RandomTest::word(const std::string& mnemonic, const AsmFields& fields) {
  uint64_t result = 0;
  std::string problem;
  if (!assemble(mnemonic, fields, &result, &problem)) bench_.fail("generator: " + problem);
  return result;
}

void RandomTest::write_reg(uint32_t address, uint32_t data) {
  LiteHandle op = bench_.lite.write(address, data);
  while (!op->done && !bench_.stopped()) bench_.step();
}

// =============================================================================
// Setup
// =============================================================================

void RandomTest::setup() {
  // envelope samples as a clamped random walk
  std::vector<uint64_t> words(EnvSamples / 4, 0);
  int64_t level = 0;
  for (int sample = 0; sample < EnvSamples; ++sample) {
    level = std::clamp<int64_t>(level + static_cast<int64_t>(pick(8001)) - 4000, -32768, 32767);
    if (chance(3)) level = chance(50) ? 32767 : -32768;
    words[sample / 4] |= uint64_t{static_cast<uint16_t>(level)} << (16 * (sample % 4));
  }
  loader_.load(MemEnvBase, words);

  // descriptors
  env_count_ = static_cast<unsigned>(4 + pick(12));
  std::vector<uint64_t> entries;
  for (unsigned id = 1; id <= env_count_; ++id) {
    const uint64_t start = pick(EnvSamples - 8);
    const uint64_t length = 1 + pick(std::min<uint64_t>(64, EnvSamples - start));
    const uint64_t stretch = pick(16);
    entries.push_back(start | length << 16 | stretch << 32);
  }
  loader_.load(MemDescBase + 8, entries);
  write_reg(RegEnvBase + RegEnvCount, env_count_);

  for (int trigger = 0; trigger < NumTriggers; ++trigger) {
    widths_[trigger] = static_cast<unsigned>(1 + pick(6));
    write_reg(RegTriggerBase + RegTrigWidth + 4 * trigger, widths_[trigger]);
  }

  // Pulses are at least as wide as the filter. A few glitches go into the
  // gaps, far enough apart that their log records never meet in a slot.
  std::vector<uint64_t> glitches;
  for (int trigger = 0; trigger < NumTriggers; ++trigger) {
    const uint64_t width = widths_[trigger];
    uint64_t at = bench_.cycle() + pick(200);
    for (int pulse = 0; pulse < 300; ++pulse) {
      const uint64_t length = width + pick(5);
      bench_.trigger_pulse(trigger, at, length);
      const uint64_t glitch = at + length + width + 10;
      bool spaced = true;
      for (uint64_t other : glitches) spaced &= (glitch > other ? glitch - other : other - glitch) > 40;
      if (width > 1 && glitches.size() < 6 && spaced && chance(5)) {
        bench_.trigger_pulse(trigger, glitch, 1 + pick(width - 1));
        glitches.push_back(glitch);
      }
      at += length + width + 60 + pick(300);
    }
  }
}

// Mode, skew and slew of every channel, kept by the active bank select
void RandomTest::channel_settings() {
  for (int channel = 0; channel < NumChannels; ++channel) {
    const uint32_t base = RegChannelBase + RegChannelSpan * channel;
    const uint32_t bank = bench_.model.active_bank(channel);
    write_reg(base + RegChCtrl, (chance(30) ? 1 : 0) | bank << 1);
    const unsigned skew = chance(40) ? 0 : (chance(70) ? static_cast<unsigned>(pick(16))
                                                       : static_cast<unsigned>(pick(256)));
    write_reg(base + RegChSkew, skew);
    const unsigned slew = chance(40) ? 0 : static_cast<unsigned>(1 + pick(chance(50) ? 200 : 65535));
    write_reg(base + RegChSlew, slew);
    if (conditioning_) coefficients(channel);
  }
}

// =============================================================================
// Conditioning
// =============================================================================

// Mostly a calibrated chain near identity, sometimes any code at all
uint32_t RandomTest::coefficient_word(uint32_t offset) {
  auto near = [&](int64_t centre, int64_t spread) {
    return static_cast<uint32_t>((centre + static_cast<int64_t>(pick(2 * spread + 1)) - spread) & 0xffff);
  };
  const bool wild = chance(15);
  if (offset == RegChQmcI) return wild ? static_cast<uint32_t>(rng_()) : near(16384, 2000) | near(0, 1500) << 16;
  if (offset == RegChQmcQ) return wild ? static_cast<uint32_t>(rng_()) : near(0, 1500) | near(16384, 2000) << 16;
  if (offset == RegChOffset) return wild ? static_cast<uint32_t>(rng_()) : near(0, 600) | near(0, 600) << 16;
  if (offset >= RegChFirI) {
    const bool first = offset == RegChFirI || offset == RegChFirQ;
    if (wild) return static_cast<uint32_t>(rng_());
    return (first ? near(15000, 3000) : near(0, 800)) | near(0, first ? 1500 : 300) << 16;
  }

  // IIR: a time constant from 64 to 2^20 samples and a gain below 1/8, or a
  // bias-tee inverse with no decay
  const bool decay = (offset - RegChIirD1) % 0x20 < 0x10;
  if (wild) return static_cast<uint32_t>(rng_()) & (decay ? 0x3fffff : 0x3fffffff);
  if (decay) return chance(20) ? 0 : static_cast<uint32_t>(pick(uint64_t{1} << (10 + pick(12))));
  const int64_t gain = static_cast<int64_t>(pick(uint64_t{1} << (16 + pick(13))));
  return static_cast<uint32_t>((chance(50) ? -gain : gain) & 0x3fffffff);
}

void RandomTest::coefficients(int channel) {
  const uint32_t base = RegChannelBase + RegChannelSpan * static_cast<uint32_t>(channel);
  for (uint32_t offset = RegChIirD1; offset < RegChCoefEnd; offset += 4) {
    if (CondChain::mapped(offset)) write_reg(base + offset, coefficient_word(offset));
  }
}

// =============================================================================
// Programs
// =============================================================================

std::vector<uint64_t> RandomTest::program(int channel, const std::vector<unsigned>& barriers,
                                          size_t segment_length) {
  std::vector<uint64_t> words;
  const size_t conditional_at =
      chance(40) ? pick(segment_length * (barriers.size() + 1)) : static_cast<size_t>(-1);
  size_t count = 0;

  for (size_t segment = 0; segment <= barriers.size(); ++segment) {
    for (size_t index = 0; index < segment_length; ++index, ++count) {
      const uint64_t roll = pick(100);
      int64_t duration = 1;
      const uint64_t shape = pick(10);
      if (shape >= 4 && shape < 8) duration = static_cast<int64_t>(2 + pick(7));
      if (shape >= 8) duration = static_cast<int64_t>(9 + pick(52));

      AsmFields fields = {{"silent", chance(20) ? 1 : 0},
                          {"frame", static_cast<int64_t>(pick(4))},
                          {"env", chance(35) ? 0 : static_cast<int64_t>(1 + pick(env_count_))}};
      if (readout_ && readout_slot(channel, &words)) continue;
      if (roll < 70) {
        const int64_t steer = readout_ ? conditional_bit(channel) : -1;
        if (steer >= 0) {
          fields.emplace_back("cond", static_cast<int64_t>(1 + pick(2)));
          fields.emplace_back("bit", steer);
          conditional_[channel] = true;
        } else if (count == conditional_at) {
          fields.emplace_back("cond", static_cast<int64_t>(1 + pick(2)));
          fields.emplace_back("bit", static_cast<int64_t>(pick(32)));
          conditional_[channel] = true;
        }
        fields.emplace_back("dur", duration);
      }
      if (roll < 25) {
        const int64_t amplitude =
            chance(5) ? (chance(50) ? -32768 : 32767) : static_cast<int64_t>(pick(65536)) - 32768;
        fields.emplace_back("amp", amplitude);
        words.push_back(word("sta", fields));
      } else if (roll < 40) {
        fields.emplace_back("freq", static_cast<int64_t>(pick(uint64_t{1} << 28)));
        words.push_back(word("stf", fields));
      } else if (roll < 55) {
        fields.emplace_back("phase", static_cast<int64_t>(pick(65536)));
        fields.emplace_back("add", static_cast<int64_t>(pick(2)));
        words.push_back(word("stp", fields));
      } else if (roll < 70) {
        fields.emplace_back("amp", 4 * (static_cast<int64_t>(pick(16384)) - 8192));
        fields.emplace_back("phase", static_cast<int64_t>(pick(16384)));
        words.push_back(word("stap", fields));
      } else if (roll < 97) {
        words.push_back(word("wait", {{"dur", chance(50) ? 1 + static_cast<int64_t>(pick(4))
                                                          : 1 + static_cast<int64_t>(pick(120))}}));
      } else {
        words.push_back(word("sync", {{"trig", static_cast<int64_t>(pick(NumTriggers))}}));
      }
    }
    if (segment < barriers.size() && barriers[segment] != 0) {
      words.push_back(word("bar", {{"mask", barriers[segment]}, {"timeout", BarTimeout}}));
    }
  }
  words.push_back(word("end", {{"dur", static_cast<int64_t>(LSwap + pick(4))}}));
  return words;
}

// =============================================================================
// Readout
// =============================================================================

// Random weights for both inputs, written in host-update mode
void RandomTest::readout_setup() {
  for (int input = 0; input < NumInputs; ++input) {
    const uint32_t base = RegReadoutBase + RegReadoutSpan * static_cast<uint32_t>(input);
    std::vector<uint64_t> words(WeightSamples / 4, 0);
    for (uint64_t& item : words) {
      for (int lane = 0; lane < 4; ++lane) {
        const int64_t weight = static_cast<int64_t>(pick(40001)) - 20000;
        item |= uint64_t{static_cast<uint16_t>(weight)} << (16 * lane);
      }
    }
    write_reg(base + RegRoMode, 2);
    loader_.load(MemWeightBase + MemWeightSpan * static_cast<uint32_t>(input), words);
    write_reg(base + RegRoMode, 0);
  }

  // Correlator c pairs bit c of input 0's reader with bit 8 + c of input 1's.
  for (uint32_t correlator = 0; correlator < NumCorrelators; ++correlator) {
    write_reg(RegStatsBase + RegStatsPair + 4 * correlator,
              correlator | (BitsPerInput + correlator) << 8 | 1u << 16);
  }
}

// Mode, delay, NCO and the four sets of both inputs, the ADC traces, the
// rules of every channel and the default bits
void RandomTest::readout_settings() {
  for (int input = 0; input < NumInputs; ++input) {
    const uint32_t base = RegReadoutBase + RegReadoutSpan * static_cast<uint32_t>(input);
    const bool charge = chance(40);
    const uint32_t frequency = static_cast<uint32_t>(rng_());
    ro_delay_[input] = static_cast<unsigned>(MinRoDelay + pick(17));
    write_reg(base + RegRoMode, charge ? 1 : 0);
    write_reg(base + RegRoDelay, ro_delay_[input]);
    write_reg(base + RegRoNcoFreq, frequency);
    for (uint32_t set = 0; set < NumDiscSets; ++set) {
      const uint32_t address = base + RegRoSetBase + RegRoSetSpan * set;
      const int64_t threshold = charge ? static_cast<int64_t>(pick(4001)) - 2000
                                       : static_cast<int64_t>(pick(2001)) - 1000;
      write_reg(address + RegRoRotation, static_cast<uint32_t>(rng_()));
      write_reg(address + RegRoThreshold, static_cast<uint32_t>(threshold));
      write_reg(address + RegRoShift, static_cast<uint32_t>(4 + pick(9)) |
                                          static_cast<uint32_t>(pick(9)) << 8);
      write_reg(address + RegRoWeight, static_cast<uint32_t>(pick(WeightSamples - 2 * MaxWindow)));
      write_reg(address + RegRoCharge, static_cast<uint32_t>(pick(5)) |
                                           static_cast<uint32_t>(pick(2)) << 8 |
                                           static_cast<uint32_t>(1 + pick(6)) << 16);
    }

    AdcTrace& trace = bench_.adc[input];
    trace = AdcTrace();
    trace.random = false;
    trace.amplitude = static_cast<int32_t>(500 + pick(2500));
    trace.frequency = frequency;
    trace.phase = static_cast<uint32_t>(rng_());
    trace.offset = static_cast<int32_t>(pick(1001)) - 500;
    trace.noise = static_cast<double>(200 + pick(1500));
  }

  for (int channel = 0; channel < NumChannels; ++channel) {
    for (uint32_t frame = 0; frame < NumFrames; ++frame) {
      const bool enabled = channel == follower_ || chance(15);
      const uint32_t rule = (enabled ? 1u : 0u) | static_cast<uint32_t>(pick(2)) << 1 |
                            static_cast<uint32_t>(pick(2 * BitsPerInput)) << 2 |
                            static_cast<uint32_t>(pick(65536)) << 16;
      write_reg(RegChannelBase + RegChannelSpan * static_cast<uint32_t>(channel) + RegChRule + 4 * frame,
                rule);
    }
  }
  write_reg(RegMeasBase + RegMeasDefault, static_cast<uint32_t>(rng_()));
}

// A reader emits an RDO on its input now and then, followed by a wait of
// RO_DELAY so that its next RDO finds the input free. Each reader cycles
// through its own eight bits, so no result goes stale and no two RDOs meet.
bool RandomTest::readout_slot(int channel, std::vector<uint64_t>* words) {
  int input = -1;
  for (int candidate = 0; candidate < NumInputs; ++candidate) {
    if (reader_[candidate] == channel) input = candidate;
  }
  if (input < 0 || !chance(30)) return false;
  const unsigned bit = BitsPerInput * static_cast<unsigned>(input) + next_bit_[input];
  next_bit_[input] = (next_bit_[input] + 1) % BitsPerInput;
  words->push_back(word("rdo", {{"input", input},
                                {"bit", bit},
                                {"set", static_cast<int64_t>(pick(NumDiscSets))},
                                {"window", static_cast<int64_t>(1 + pick(MaxWindow))},
                                {"silent", chance(50) ? 1 : 0},
                                {"frame", static_cast<int64_t>(pick(4))}}));

  // A reserved bit halts the reader in the cycle after the RDO's pulse.
  if (halt_planned_ && chance(10)) {
    words->push_back(word("sta", {{"amp", 1}, {"dur", 1}, {"or", 0x10000}}));
    halt_planned_ = false;
    ++halts_;
    return true;
  }
  words->push_back(word("wait", {{"dur", ro_delay_[input]}}));
  return true;
}

// The steered channel tests a bit of a reader on some of its pulses, and
// now and then one that no RDO writes.
int64_t RandomTest::conditional_bit(int channel) {
  if (channel != steered_ || conditionals_ >= MaxConditionals || !chance(35)) return -1;
  ++conditionals_;
  const int input = reader_[1] >= 0 && chance(50) ? 1 : 0;
  return chance(90) ? static_cast<int64_t>(BitsPerInput * static_cast<unsigned>(input) + pick(BitsPerInput))
                    : static_cast<int64_t>(2 * BitsPerInput + pick(NumResultBits - 2 * BitsPerInput));
}

// Out-of-range flags, full-scale samples and blips a few cycles ahead
void RandomTest::readout_traffic() {
  const int input = static_cast<int>(pick(NumInputs));
  AdcTrace& trace = bench_.adc[input];
  const uint64_t here = bench_.cycle();
  trace.events.erase(std::remove_if(trace.events.begin(), trace.events.end(),
                                    [&](const AdcEvent& event) { return event.to <= here; }),
                     trace.events.end());
  const uint64_t roll = pick(4000);
  AdcEvent event;
  event.from = here + 4;
  if (roll < 40) {
    event.kind = AdcEvent::Add;
    event.to = event.from + 1 + pick(12);
    event.value = static_cast<int32_t>(pick(8001)) - 4000;
  } else if (roll < 42) {
    event.kind = AdcEvent::Force;
    event.to = event.from + 1;
    event.lanes = static_cast<unsigned>(1 + pick(3));
    event.value = chance(50) ? 32767 : -32768;
  } else if (roll < 44) {
    event.kind = AdcEvent::Oor;
    event.to = event.from + 1;
  } else {
    return;
  }
  trace.events.push_back(event);
}

// The stop is written once the reader has an RDO between its announcement
// and the end of its pulse, so that with L_REG the stop lands on some stage
// of it. The reset waits for a window.
void RandomTest::disturb() {
  if (stop_channel_ >= 0 && bench_.cycle() >= stop_from_ && bench_.lite.idle() &&
      bench_.model.rdo_in_flight(stop_channel_)) {
    bench_.lite.write(RegChannelBase + RegChannelSpan * static_cast<uint32_t>(stop_channel_) + RegChCmd,
                      1);

    // The readout reset of the reader's input queued behind the stop lands
    // five cycles later, on the same RDO.
    if (double_cut_) {
      const int input = reader_[0] == stop_channel_ ? 0 : 1;
      bench_.lite.write(RegReadoutBase + RegReadoutSpan * static_cast<uint32_t>(input) + RegRoCmd, 1);
      ++double_cuts_;
    }
    stop_channel_ = -1;
    ++stops_;
  }
  if (reset_input_ >= 0 && bench_.cycle() >= reset_from_ && bench_.lite.idle() &&
      bench_.model.window_active(reset_input_)) {
    bench_.lite.write(RegReadoutBase + RegReadoutSpan * static_cast<uint32_t>(reset_input_) + RegRoCmd,
                      1);
    reset_input_ = -1;
    ++resets_;
  }
}

void RandomTest::readout_checks() {
  static const uint32_t offsets[] = {RegMeasValid, RegMeasValue, RegMeasInvalid,
                                     RegMeasPending, RegMeasStale, RegMeasRejected};
  for (uint32_t offset : offsets) bench_.lite.read(RegMeasBase + offset);
  for (int input = 0; input < NumInputs; ++input) {
    bench_.lite.read(RegReadoutBase + RegReadoutSpan * static_cast<uint32_t>(input) + RegRoStatus);
  }
  bench_.wait_idle();

  // statistics of every bit a reader writes, and the joint counts
  for (uint32_t bit = 0; bit < 2 * BitsPerInput; ++bit) {
    write_reg(RegStatsBase + RegStatsSelect, bit);
    for (uint32_t offset = RegStatsShots; offset <= RegStatsSumQHi; offset += 4) {
      bench_.lite.read(RegStatsBase + offset);
    }
    bench_.wait_idle();
  }
  std::vector<LiteHandle> joints;
  for (uint32_t index = 0; index < 4 * NumCorrelators; ++index) {
    joints.push_back(bench_.lite.read(RegStatsBase + RegStatsJoint + 4 * index));
  }
  bench_.wait_idle();
  for (const LiteHandle& joint : joints) joint_counts_ += joint->rdata;
  while (!bench_.shots.empty()) {
    const ShotRecord& shot = bench_.shots.front();
    ++shots_;
    if (shot.value) ++ones_;
    if (shot.invalid) ++invalids_;
    bench_.shots.pop_front();
  }
}

// =============================================================================
// Capture
// =============================================================================

// A random ring, stream mix and slave behaviour for the whole test
void RandomTest::capture_setup() {
  // A host that never frees the smallest ring fills it, so records are
  // dropped.
  consume_percent_ = static_cast<unsigned>(pick(3));
  const unsigned size_log2 =
      static_cast<unsigned>(CapMinSizeLog2 + (consume_percent_ == 0 ? 0 : pick(5)));
  const uint64_t base = (rng_() & 0xffffffffffull) & ~((uint64_t{1} << size_log2) - 1);
  write_reg(RegCapBase + RegCapSize, size_log2);
  write_reg(RegCapBase + RegCapBaseHi, static_cast<uint32_t>(base >> 32));
  write_reg(RegCapBase + RegCapBaseLo, static_cast<uint32_t>(base));
  write_reg(RegCapBase + RegCapThreshold, static_cast<uint32_t>(pick(1u << size_log2)));
  write_reg(RegCapBase + RegCapCtrl, static_cast<uint32_t>(1 + pick(7)));
  write_reg(RegErrlogBase + RegIrqEnable, static_cast<uint32_t>(pick(8)) << 3);
  AxiSlave& slave = bench_.capture;
  slave.aw_ready = static_cast<int>(30 + pick(71));
  slave.w_ready = static_cast<int>(30 + pick(71));
  slave.b_valid = static_cast<int>(30 + pick(71));
  printf("capture: ring of %llu bytes at 0x%llx, CTRL %u, ready %d %d %d percent, host %u "
         "percent\n",
         static_cast<unsigned long long>(uint64_t{1} << size_log2),
         static_cast<unsigned long long>(base), bench_.model.capture_ctrl(), slave.aw_ready,
         slave.w_ready, slave.b_valid, consume_percent_);
}

// Besides freeing the ring, the host reads the engine's registers and the
// interrupt causes while it runs and now and then resets it, clears DROPS or
// causes, turns streams on or off or has the slave answer a burst with an
// error, whose stop it clears later.
void RandomTest::capture_traffic() {
  if (wptr_read_) {
    if (!wptr_read_->done) return;
    if (!wptr_read_->dropped) bench_.lite.write(RegCapBase + RegCapRptr, wptr_read_->rdata);
    wptr_read_.reset();
    return;
  }
  if (!bench_.lite.idle()) return;
  if (chance(consume_percent_)) {
    wptr_read_ = bench_.lite.read(RegCapBase + RegCapWptr);
    return;
  }

  const bool settled = !bench_.model.capture_stopped() && !bench_.model.capture_draining();
  const uint64_t roll = pick(4000);
  if (bench_.model.capture_stopped() && roll < 10) {
    bench_.lite.write(RegCapBase + RegCapCmd, 2);
    ++stop_clears_;
  } else if (roll < 30) {
    static const uint32_t offsets[] = {RegCapStatus, RegCapWptr, RegCapDrops};
    bench_.lite.read(RegCapBase + offsets[pick(3)]);
  } else if (roll < 32 && settled) {
    bench_.lite.write(RegCapBase + RegCapCmd, 1);
    ++capture_resets_;
  } else if (roll < 34) {
    bench_.lite.write(RegCapBase + RegCapDrops, 0);
    ++drops_clears_;
  } else if (roll < 36) {
    // Most changes meet the lock while records are on their way.
    const unsigned ctrl = bench_.model.capture_ctrl();
    unsigned value = static_cast<unsigned>(pick(8));
    if (value == ctrl) value ^= 1u << pick(2);
    bench_.lite.write(RegCapBase + RegCapCtrl, value);
    ++ctrl_writes_;
  } else if (roll < 37 && settled && planted_errors_ < 2) {
    bench_.capture.errors[bench_.capture.bursts_accepted() + 1 + pick(8)] =
        chance(50) ? RespSlverr : RespDecerr;
    ++planted_errors_;
  } else if (roll >= 40 && roll < 60) {
    bench_.lite.read(RegErrlogBase + RegIrqStatus);
    ++cause_reads_;
  } else if (roll >= 60 && roll < 64 && bench_.model.capture_ctrl() != 0) {
    // A full ring drops every record and leaves the engine idle between two
    // records of a window, where a stream turned off cuts a record short.
    const unsigned ctrl = bench_.model.capture_ctrl();
    bench_.lite.write(RegCapBase + RegCapCtrl, ctrl & ~(1u << pick(2)));
    bench_.lite.write(RegCapBase + RegCapCtrl, ctrl);
    ++ctrl_writes_;
  } else if (roll >= 64 && roll < 67) {
    bench_.lite.write(RegErrlogBase + RegIrqStatus, static_cast<uint32_t>(pick(8)) << 3);
    ++cause_clears_;
  }
}

// =============================================================================
// Run
// =============================================================================

void RandomTest::traffic() {
  if (!bench_.lite.idle() || !chance(20)) return;
  const int channel = static_cast<int>(pick(NumChannels));
  const uint32_t base = RegChannelBase + RegChannelSpan * channel;
  if (conditioning_ && live_writes_ < MaxLiveWrites && chance(3)) {
    uint32_t offset = RegChIirD1 + 4 * static_cast<uint32_t>(pick((RegChCoefEnd - RegChIirD1) / 4));
    if (!CondChain::mapped(offset)) offset = RegChOffset;
    bench_.lite.write(base + offset, coefficient_word(offset));
    ++live_writes_;
    return;
  }
  if (readout_ && chance(30)) {
    static const uint32_t views[] = {RegMeasBase + RegMeasValid, RegMeasBase + RegMeasValue,
                                     RegMeasBase + RegMeasInvalid, RegMeasBase + RegMeasPending,
                                     RegReadoutBase + RegRoStatus,
                                     RegReadoutBase + RegReadoutSpan + RegRoStatus};
    bench_.lite.read(views[pick(6)]);
    return;
  }
  static const uint32_t reads[] = {RegTimebaseBase + RegTimeLo, RegTimebaseBase + RegTimeHi,
                                   RegTimebaseBase + RegChanSummary, RegTriggerBase + RegTrigLevel,
                                   RegGlobalBase + RegScratch, RegGlobalBase + RegId};
  const uint64_t roll = pick(10);
  if (roll < 4) {
    bench_.lite.read(reads[pick(6)]);
  } else if (roll < 7) {
    static const uint32_t offsets[] = {RegChCtrl, RegChStatus, RegChSkew, RegChSlew,
                                       RegChTimeout, RegChViolation, RegChClipI, RegChClipQ};
    bench_.lite.read(base + offsets[pick(8)]);
  } else if (roll < 8) {
    bench_.lite.write(RegGlobalBase + RegScratch, static_cast<uint32_t>(rng_()));
  }

  // shadow-bank traffic on channels without a swap armed
  if (bench_.mem.idle() && !((armed_ >> channel) & 1) && chance(30)) {
    const unsigned shadow = bench_.model.active_bank(channel) ^ 1;
    const uint32_t address = static_cast<uint32_t>(channel) * MemProgChanSpan +
                             shadow * MemProgBankSpan + static_cast<uint32_t>(8 * pick(1000));
    if (chance(50)) {
      bench_.mem.write(address, {rng_(), rng_()}, {static_cast<unsigned>(pick(256)), 0xff});
    } else {
      bench_.mem.read(address, static_cast<unsigned>(1 + pick(3)));
    }
  }
}

void RandomTest::start_run() {
  if (readout_) {
    // four distinct channels
    int order[NumChannels];
    for (int channel = 0; channel < NumChannels; ++channel) order[channel] = channel;
    for (int index = NumChannels - 1; index > 0; --index) {
      std::swap(order[index], order[pick(static_cast<uint64_t>(index) + 1)]);
    }
    reader_[0] = order[0];
    reader_[1] = chance(70) ? order[1] : -1;
    steered_ = order[2];
    follower_ = order[3];
    conditionals_ = 0;
    readout_settings();

    const int victim = reader_[pick(NumInputs)];
    stop_channel_ = chance(50) ? victim : -1;
    stop_from_ = bench_.cycle() + 200 + pick(1500);
    reset_input_ = chance(50) ? static_cast<int>(pick(NumInputs)) : -1;
    reset_from_ = bench_.cycle() + 200 + pick(1500);
    halt_planned_ = chance(30);
    double_cut_ = capture_ && chance(30);
  }

  // Programs go to the active bank, and a swap program to the shadow bank of
  // some channels, whose END then takes the swap.
  const size_t segments = 1 + pick(4);
  const size_t segment_length = 10 + pick(40);
  std::vector<unsigned> barriers;
  for (size_t segment = 1; segment < segments; ++segment) {
    const uint64_t kind = pick(4);
    barriers.push_back(kind == 0 ? 0 : (kind == 1 ? 0xff : (kind == 2 ? 0x3 : 0xf)));
  }
  armed_ = 0;
  for (int channel = 0; channel < NumChannels; ++channel) {
    std::vector<unsigned> own;
    for (unsigned mask : barriers) {
      const unsigned width = mask == 0x3 ? 2 : (mask == 0xf ? 4 : 8);
      own.push_back(mask == 0 ? 0 : (mask << (width * (static_cast<unsigned>(channel) / width))) & 0xff);
    }
    const unsigned bank = bench_.model.active_bank(channel);
    loader_.load(static_cast<uint32_t>(channel) * MemProgChanSpan + bank * MemProgBankSpan,
                 program(channel, own, segment_length));
    if (chance(30)) {
      loader_.load(static_cast<uint32_t>(channel) * MemProgChanSpan + (bank ^ 1) * MemProgBankSpan,
                   program(channel, {}, 5 + pick(10)));
      armed_ |= 1u << channel;
    }
  }
  if (chance(50)) loader_.readback_all();
  for (int channel = 0; channel < NumChannels; ++channel) {
    if ((armed_ >> channel) & 1) write_reg(RegChannelBase + RegChannelSpan * channel + RegChCmd, 2);
  }

  // START, immediate or absolute
  uint32_t command = 0xff | (chance(50) ? 1u << 9 : 0);
  if (readout_ && chance(70)) command |= 3u << 12;
  if (chance(40)) {
    const uint64_t target = bench_.now() + 40 + pick(100);
    write_reg(RegTimebaseBase + RegStartTimeHi, static_cast<uint32_t>(target >> 32));
    write_reg(RegTimebaseBase + RegStartTimeLo, static_cast<uint32_t>(target));
    command |= 1u << 8;
  }
  write_reg(RegTimebaseBase + RegStartCmd, command);

  // run until every channel has ended
  uint64_t guard = 0;
  while (!bench_.stopped() && guard++ < 200000) {
    bool busy = false;
    for (int channel = 0; channel < NumChannels; ++channel) busy |= bench_.model.busy(channel);
    if (!busy && guard > 20) break;
    if (readout_) disturb();
    traffic();
    if (readout_) readout_traffic();
    if (capture_) capture_traffic();
    bench_.step();
  }
  bench_.wait_idle();

  // The model counts a record as dropped only once the engine is quiet.
  if (capture_) {
    bench_.run(CaptureQuiet);
    bench_.lite.read(RegCapBase + RegCapWptr);
    bench_.lite.read(RegCapBase + RegCapDrops);
    bench_.lite.read(RegCapBase + RegCapStatus);
    bench_.wait_idle();
  }
}

void RandomTest::finish_checks() {
  for (int channel = 0; channel < NumChannels; ++channel) {
    const uint32_t base = RegChannelBase + RegChannelSpan * channel;
    bench_.lite.read(base + RegChStatus);
    bench_.lite.read(base + RegChViolation);
    bench_.lite.read(base + RegChClipI);
    bench_.lite.read(base + RegChClipQ);
    if (conditional_[channel]) bench_.lite.write(base + RegChViolation, 3);
    bench_.wait_idle();
  }
  bench_.lite.read(RegTimebaseBase + RegChanSummary);
  bench_.lite.read(RegErrlogBase + RegLogSticky);
  bench_.wait_idle();
  if (readout_) readout_checks();
  bench_.drain_log();
}

int RandomTest::run() {
  bench_.count_pulses = true;
  bench_.power_up();
  setup();
  if (readout_) readout_setup();
  if (capture_) capture_setup();
  const int runs = chance(50) ? 2 : 1;
  for (int run = 0; run < runs && !bench_.stopped(); ++run) {
    for (bool& flag : conditional_) flag = false;
    live_writes_ = 0;
    channel_settings();
    start_run();
    bench_.run(20);
    finish_checks();
  }
  bench_.run(LOut + 70);
  if (readout_) {
    const FeedbackCounts& counts = bench_.model.feedback_counts();
    printf("readout: %llu results, %llu ones, %llu invalid, %llu decisions on results, %llu on "
           "defaults, %llu rule steps, %llu rejected, %llu stale, %llu cut\n",
           static_cast<unsigned long long>(shots_), static_cast<unsigned long long>(ones_),
           static_cast<unsigned long long>(invalids_),
           static_cast<unsigned long long>(counts.decisions_on_result),
           static_cast<unsigned long long>(counts.decisions_on_default),
           static_cast<unsigned long long>(counts.rule_steps),
           static_cast<unsigned long long>(counts.rejected),
           static_cast<unsigned long long>(counts.stale),
           static_cast<unsigned long long>(counts.cut));
    printf("readout disturbances: %llu stops, %llu readout resets, %llu halts after an RDO\n",
           static_cast<unsigned long long>(stops_), static_cast<unsigned long long>(resets_),
           static_cast<unsigned long long>(halts_));
    printf("statistics: %llu joint counts read\n", static_cast<unsigned long long>(joint_counts_));
  }
  if (capture_) {
    printf("capture traffic: %llu stops with a readout reset, %llu resets, %llu DROPS clears, %llu "
           "CTRL writes, %llu error responses, %llu stop clears, %llu IRQ_STATUS reads, %llu cause "
           "clears\n",
           static_cast<unsigned long long>(double_cuts_),
           static_cast<unsigned long long>(capture_resets_),
           static_cast<unsigned long long>(drops_clears_),
           static_cast<unsigned long long>(ctrl_writes_),
           static_cast<unsigned long long>(planted_errors_),
           static_cast<unsigned long long>(stop_clears_),
           static_cast<unsigned long long>(cause_reads_),
           static_cast<unsigned long long>(cause_clears_));
  }
  if (conditioning_) printf("coefficient timing: %s\n", bench_.model.chain_timing().c_str());
  return bench_.failed() ? 1 : 0;
}

}  // namespace

int run_random(Bench* bench, bool readout, bool conditioning, bool capture) {
  RandomTest test(bench, readout, conditioning, capture);
  return test.run();
}

}  // namespace kq
