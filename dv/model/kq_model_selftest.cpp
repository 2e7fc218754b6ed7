// =============================================================================
// kq_model_selftest.cpp : reference model checks against specification numbers
// =============================================================================

#include <cmath>
#include <deque>
#include <cstdio>
#include <string>
#include <vector>

#include "kq_dsp.h"
#include "kq_isa.h"
#include "kq_model.h"

using namespace kq;

namespace {

int failures = 0;
int checks = 0;

void check(bool condition, const std::string& what) {
  ++checks;
  if (!condition) {
    ++failures;
    printf("FAIL %s\n", what.c_str());
  }
}

// =============================================================================
// Direct driver
// =============================================================================

class Driver {
 public:
  Driver() {
    for (int cycle = 0; cycle < 4; ++cycle) {
      model.begin_cycle();
      model.end_cycle(false, 0);
    }
    model.begin_cycle();
  }

  void step(int cycles = 1) {
    for (int cycle = 0; cycle < cycles; ++cycle) {
      for (const std::string& error : model.take_errors()) check(false, "model: " + error);
      for (int input = 0; input < NumInputs; ++input) model.adc_input(input, adc, adc, false);
      model.end_cycle(true, trig);
      model.begin_cycle();
    }
  }

  // Accepts a register write in this cycle and returns the accept time.
  uint64_t write(uint32_t address, uint32_t data) {
    const uint64_t accepted = model.time_base();
    const int ticket = model.reg_write(address, data, 0xf);
    RegResult result;
    while (!model.reg_result(ticket, &result)) step();
    check(result.resp == RespOkay || result.alt_resp == RespOkay,
          "write to " + std::to_string(address) + " answered " + std::to_string(result.resp));
    return accepted;
  }

  uint32_t read(uint32_t address) {
    const int ticket = model.reg_read(address);
    RegResult result;
    while (!model.reg_result(ticket, &result)) step();
    return result.data;
  }

  void write_word(uint32_t address, uint64_t word) {
    const int handle = model.mem_aw(address, 0, 3, BurstIncr);
    model.mem_w(handle, word, 0xff);
    step();
    const MemCheck result = model.mem_b(handle, RespOkay);
    check(result.problem.empty(), "memory write: " + result.problem);
  }

  void program(int channel, int bank, const std::vector<uint64_t>& words) {
    for (size_t index = 0; index < words.size(); ++index) {
      write_word(channel * MemProgChanSpan + bank * MemProgBankSpan + 8 * index, words[index]);
    }
  }

  Model model;
  unsigned trig = 0;
  int16_t adc = 0;
};

uint64_t assemble_line(const std::string& mnemonic, const AsmFields& fields) {
  uint64_t word = 0;
  std::string error;
  check(assemble(mnemonic, fields, &word, &error), "assemble " + mnemonic + ": " + error);
  return word;
}

// =============================================================================
// Checks
// =============================================================================

void check_stretch_table() {
  static const unsigned expected[17] = {0,    65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192,
                                        7282, 6554,  5958,  5461,  5041,  4681,  4369,  4096};
  for (unsigned stretch = 1; stretch <= 16; ++stretch) {
    check(stretch_step(stretch) == expected[stretch], "R(" + std::to_string(stretch) + ")");
  }
}

void check_sincos() {
  const double pi = std::acos(-1.0);
  double worst = 0;
  for (uint64_t phase = 0; phase < (uint64_t{1} << 32); phase += 997 * 4099) {
    const SinCos value = sincos(static_cast<uint32_t>(phase));
    const double angle = 2 * pi * static_cast<double>(phase) / 4294967296.0;
    worst = std::max(worst, std::fabs(value.sin - SincosFull * std::sin(angle)));
    worst = std::max(worst, std::fabs(value.cos - SincosFull * std::cos(angle)));
    check(std::abs(value.sin) <= SincosFull && std::abs(value.cos) <= SincosFull,
          "sincos range at phase " + std::to_string(phase));
  }
  // First-order correction over 1/1024 of a turn leaves a few LSB.
  check(worst < 8.0, "sincos error " + std::to_string(worst) + " LSB");
  check(sincos_table().sine[0] == 402, "S[0] = round(131071 sin(pi/1024))");
}

void check_rounding() {
  check(rnd(3, 1) == 2 && rnd(-3, 1) == -1 && rnd(-1, 1) == 0, "rnd ties toward plus infinity");
  check(sat16(40000) == 32767 && sat16(-40000) == -32768, "sat16");
}

void check_dc_pulse_timing() {
  Driver driver;
  const int amplitude = 12000;
  driver.program(0, 0,
                 {assemble_line("sta", {{"amp", amplitude}, {"dur", 10}}),
                  assemble_line("wait", {{"dur", 5}}), assemble_line("end", {})});
  driver.write(RegChannelBase + RegChCtrl, 1);
  driver.step(4);
  const uint64_t accepted = driver.write(RegTimebaseBase + RegStartCmd, 0x001);
  const uint64_t start = accepted + LStart;
  const uint64_t first = start + LOut;

  // Find the first cycle with a non-zero lane and compare with the rule.
  uint64_t seen = 0;
  int32_t value = 0;
  for (int cycle = 0; cycle < 80 && seen == 0; ++cycle) {
    if (driver.model.dac_i(0, 0) != 0) {
      seen = driver.model.time_base();
      value = driver.model.dac_i(0, 0);
    }
    driver.step();
  }
  check(seen == first, "DC pulse first sample at S + L_OUT, seen " + std::to_string(seen) +
                           " expected " + std::to_string(first));
  check(value == amplitude, "DC level with the flat envelope equals A");

  // drain, DONE after L_DRAIN
  const uint64_t end_time = start + 15;
  while (driver.model.time_base() < end_time + LDrain - 1) driver.step();
  check(driver.model.state(0) == ChDraining, "DRAINING until H + L_DRAIN - 1");
  driver.step();
  check(driver.model.state(0) == ChDone, "DONE at H + L_DRAIN");
  check((driver.read(RegChannelBase + RegChStatus) & 7) == ChDone, "STATUS reads DONE");
}

void check_slew_ramp() {
  Driver driver;
  driver.program(0, 0, {assemble_line("sta", {{"amp", 1000}, {"dur", 20}}), assemble_line("end", {})});
  driver.write(RegChannelBase + RegChCtrl, 1);
  driver.write(RegChannelBase + RegChSlew, 30);
  driver.step(4);
  const uint64_t accepted = driver.write(RegTimebaseBase + RegStartCmd, 0x001);
  while (driver.model.time_base() < accepted + LStart + LOut) driver.step();
  std::string lanes;
  bool ok = true;
  for (int cycle = 0; cycle < 12; ++cycle) {
    for (int lane = 0; lane < Lanes; ++lane) {
      const int sample = 4 * cycle + lane;
      const int expected = std::min(1000, 30 * (sample + 1));
      ok &= driver.model.dac_i(0, lane) == expected;
      ok &= driver.model.dac_q(0, lane) == 0;
    }
    driver.step();
  }
  check(ok, "DC slew ramp rises 30 per sample from zero to the level");
}

void check_absolute_start() {
  for (int delay : {LStart - 1, LStart, 1000}) {
    Driver driver;
    driver.program(0, 0, {assemble_line("sta", {{"amp", 5}, {"dur", 3}}), assemble_line("end", {})});
    driver.step(10);
    // The START is accepted in the cycle the START_TIME write is answered.
    const uint64_t planned = driver.model.time_base() + LReg + delay;
    driver.write(RegTimebaseBase + RegStartTimeLo, static_cast<uint32_t>(planned));
    const uint64_t accepted = driver.write(RegTimebaseBase + RegStartCmd, 0x101);
    check(accepted + delay == planned, "absolute START planned delay");
    driver.step(4);
    const bool primed = driver.model.state(0) == ChPrimed;
    check(primed == (delay >= LStart), "absolute START " + std::to_string(delay) +
                                           (primed ? " accepted" : " refused"));
  }
}

void check_sync_timing() {
  Driver driver;
  driver.program(0, 0,
                 {assemble_line("sync", {{"trig", 1}, {"timeout", 400}}),
                  assemble_line("sta", {{"amp", 77}, {"dur", 4}}), assemble_line("end", {})});
  driver.write(RegChannelBase + RegChCtrl, 1);
  driver.write(RegTriggerBase + 4, 3);
  const uint64_t accepted = driver.write(RegTimebaseBase + RegStartCmd, 0x001);
  const uint64_t start = accepted + LStart;
  while (driver.model.time_base() < start + 20) driver.step();
  const uint64_t rise = driver.model.time_base();
  driver.trig = 2;
  driver.step(5);
  driver.trig = 0;
  const uint64_t edge = rise + 2 + 3;
  uint64_t seen = 0;
  for (int cycle = 0; cycle < 60 && seen == 0; ++cycle) {
    if (driver.model.dac_i(0, 0) != 0) seen = driver.model.time_base();
    driver.step();
  }
  check(seen == edge + LSync + LOut, "SYNC resumes at E + L_SYNC");
}

// An RDO's bit is pending from its start cycle and delivered in W + L_RESULT,
// when a conditional starting in that cycle uses it.
void check_result_timing() {
  Driver driver;
  driver.adc = 1000;
  driver.write(RegReadoutBase + RegRoMode, 1);
  driver.write(RegReadoutBase + RegRoSetBase + RegRoCharge, 0x00010000);
  const int window = 6;
  const int last = 1 + MinRoDelay + window - 1;
  driver.program(0, 0,
                 {assemble_line("wait", {{"dur", 1}}),
                  assemble_line("rdo", {{"bit", 2}, {"window", window}, {"silent", 1}}),
                  assemble_line("wait", {{"dur", 30}}), assemble_line("end", {})});
  driver.program(1, 0,
                 {assemble_line("wait", {{"dur", last + LResult}}),
                  assemble_line("sta", {{"amp", 100}, {"cond", 1}, {"bit", 2}, {"dur", 4}}),
                  assemble_line("end", {})});
  const uint64_t start = driver.write(RegTimebaseBase + RegStartCmd, 0x003) + LStart;
  const uint32_t pending = RegMeasBase + RegMeasPending;
  while (driver.model.time_base() < start + 1) driver.step();
  check(driver.read(pending) == 4, "bit pending from the RDO's start cycle");
  while (driver.model.time_base() < start + last + LResult - 2) driver.step();
  check(driver.read(RegMeasBase + RegMeasValid) == 0, "bit not valid before W + L_RESULT");
  while (driver.model.time_base() < start + last + LResult + 2) driver.step();
  check(driver.read(RegMeasBase + RegMeasValue) == 4, "bit delivered with value 1");
  while (driver.model.busy(0) || driver.model.busy(1)) driver.step();
  check(driver.read(RegChannelBase + RegChannelSpan + RegChViolation) == 0,
        "a conditional at W + L_RESULT uses the result");
}

// A barrier timeout is decided in A + timeout and halts three cycles later.
void check_barrier_timeout() {
  Driver driver;
  driver.program(0, 0,
                 {assemble_line("bar", {{"mask", 3}, {"timeout", 20}}), assemble_line("end", {})});
  const uint64_t start = driver.write(RegTimebaseBase + RegStartCmd, 0x001) + LStart;
  while (driver.model.time_base() < start + 20 + BarHaltDelay - 1) driver.step();
  check(driver.model.state(0) == ChRunning, "BAR still waits in A + timeout + 2");
  driver.step();
  check(driver.model.state(0) == ChDraining, "BAR_TIMEOUT halt in A + timeout + 3");
}

// A stop two cycles before an RDO's start leaves the announced RDO to set
// its pending flag in S and write its bit invalid with an RDO_CUT record.
void check_rdo_cut() {
  Driver driver;
  driver.program(0, 0,
                 {assemble_line("wait", {{"dur", 20}}),
                  assemble_line("rdo", {{"bit", 5}, {"window", 6}, {"silent", 1}}),
                  assemble_line("wait", {{"dur", 20}}), assemble_line("end", {})});
  const uint64_t start = driver.write(RegTimebaseBase + RegStartCmd, 0x001) + LStart + 20;
  while (driver.model.time_base() < start - 2 - LReg) driver.step();
  driver.write(RegChannelBase + RegChCmd, 1);
  while (driver.model.time_base() < start + 1) driver.step();
  check(driver.read(RegMeasBase + RegMeasPending) == 0x20 ||
            driver.read(RegMeasBase + RegMeasInvalid) == 0x20,
        "a cut RDO marks its bit in its start cycle");
  while (driver.model.time_base() < start + 6) driver.step();
  check(driver.read(RegMeasBase + RegMeasInvalid) == 0x20, "a cut RDO writes its bit invalid");
  const uint32_t info = driver.read(RegErrlogBase + RegLogInfo);
  check(info == (0x80000000u | SrcMeas << 24 | ErrRdoCut << 16 | 5),
        "RDO_CUT logged by the measurement unit");
}

}  // namespace

// Samples n = 0, 1, ... of a DC pulse at the DAC, from its first one on
std::vector<int32_t> dc_pulse(Driver& driver, int level, int count) {
  driver.program(0, 0, {assemble_line("sta", {{"amp", level}, {"dur", 40}}), assemble_line("end", {})});
  driver.write(RegChannelBase + RegChCtrl, 1);
  driver.step(4);
  const uint64_t accepted = driver.write(RegTimebaseBase + RegStartCmd, 0x001);
  while (driver.model.time_base() < accepted + LStart + LOut) driver.step();
  std::vector<int32_t> samples;
  while (static_cast<int>(samples.size()) < count) {
    for (int lane = 0; lane < Lanes; ++lane) samples.push_back(driver.model.dac_i(0, lane));
    driver.step();
  }
  return samples;
}

void check_fir_step() {
  const int64_t taps[FirTaps] = {9000, 4000, -2000, 1500, -700, 300, 0, 0,
                                 0,    0,    0,     0,    0,    0,   0, 25};
  Driver driver;
  for (uint32_t index = 0; index < FirTaps / 2; ++index) {
    driver.write(RegChannelBase + RegChFirI + 4 * index,
                 static_cast<uint32_t>(taps[2 * index] & 0xffff) |
                     static_cast<uint32_t>(taps[2 * index + 1] & 0xffff) << 16);
  }
  const int level = 1000;
  const std::vector<int32_t> samples = dc_pulse(driver, level, 20);
  bool ok = true;
  int64_t sum = 0;
  for (int n = 0; n < 20; ++n) {
    sum += n < FirTaps ? taps[n] : 0;
    ok &= samples[n] == (level * sum + 8192) >> 14;
  }
  check(ok, "FIR step response is the running sum of the taps");
}

void check_iir_integrator() {
  // With no decay and equal gains, lane p of cycle t adds (4t + p + 1) b x
  // to the state, and the output rounds it once at 2^-32.
  const int64_t gain = 3000000;
  Driver driver;
  for (uint32_t index = 0; index < 4; ++index) {
    driver.write(RegChannelBase + RegChIirB1 + 4 * index, static_cast<uint32_t>(gain));
  }
  const int level = 700;
  const std::vector<int32_t> samples = dc_pulse(driver, level, 40);
  bool ok = true;
  for (int n = 0; n < 40; ++n) {
    const int64_t state = (n + 1) * gain * level;
    ok &= samples[n] == level + ((state + (int64_t{1} << 31)) >> 32);
  }
  check(ok, "IIR integrator adds b x per sample at the state scale");
}

// CRC-16 with polynomial 0x1021 and initial value 0xffff gives 0x29b1 for
// the bytes "123456789". The frame CRC runs over words, so the bytewise
// value of "12345678" must equal the CRC of its four big-endian words.
void check_link_crc() {
  auto bytewise = [](const std::string& text) {
    unsigned crc = LinkCrcInit;
    for (unsigned char byte : text) {
      crc ^= unsigned{byte} << 8;
      for (int bit = 0; bit < 8; ++bit) {
        crc = (crc & 0x8000) ? ((crc << 1) ^ LinkCrcPoly) & 0xffff : (crc << 1) & 0xffff;
      }
    }
    return crc;
  };
  check(bytewise("123456789") == 0x29b1, "CRC-16 check value");
  const uint16_t words[4] = {0x3132, 0x3334, 0x3536, 0x3738};
  check(link_crc(words, 4) == bytewise("12345678"), "link CRC over words");
}

// A TRIGGER command accepted at C is a link edge in E = C + L_REG, and its
// frame starts on DOWN in E + L_LINK_TX with T = E + TRIG_LATENCY.
void check_link_trigger() {
  Driver driver;
  const uint64_t accepted = driver.write(RegLinkBase + RegLinkTrigger, 0x6);
  const uint64_t edge = accepted + LReg;
  uint16_t words[LinkFrameWords] = {};
  uint64_t start = 0;
  for (int cycle = 0; cycle < 40; ++cycle) {
    if (driver.model.link_tx(LinkPortDown) != 0) {
      start = driver.model.time_base();
      break;
    }
    driver.step();
  }
  for (int index = 0; index < LinkFrameWords; ++index) {
    words[index] = driver.model.link_tx(LinkPortDown);
    driver.step();
  }
  check(start == edge + LLinkTx, "link TRIGGER frame start " + std::to_string(start));
  check(words[0] == ((LinkStartMark << 4) | FrameTrigger), "link TRIGGER start word");
  const uint64_t target = (uint64_t{words[1]} << 32) | (uint64_t{words[2]} << 16) | words[3];
  check(target == edge + LinkTrigLatencyReset, "link TRIGGER target");
  check(words[4] == 0x0006, "link TRIGGER payload");
  check(words[5] == link_crc(words, LinkFrameWords - 1), "link TRIGGER CRC");
  check(driver.read(RegLinkBase + RegLinkStatus) == 0x00010103, "link STATUS after a trigger");
}

// Three chips in a chain with hops of D = 20: the followers lock to the
// master's time base in turn, and a link trigger with the least L_LINK of
// the specification's example (115) fires on every chip in the same cycle.
void check_link_chain() {
  constexpr int Chips = 3;
  constexpr unsigned Hop = 15;
  constexpr unsigned Latency[Chips] = {3, 5, 5};
  constexpr unsigned LeastLatency = 115;
  std::vector<Model> chips(Chips);
  std::vector<std::deque<uint16_t>> down(Chips - 1);
  std::vector<std::deque<uint16_t>> up(Chips - 1);
  for (int hop = 0; hop + 1 < Chips; ++hop) {
    down[hop].assign(Hop + Latency[hop + 1], 0);
    up[hop].assign(Hop + Latency[hop], 0);
  }
  auto step = [&](bool rst_n) {
    for (int hop = 0; hop + 1 < Chips; ++hop) {
      down[hop].push_back(chips[hop].link_tx(LinkPortDown));
      up[hop].push_back(chips[hop + 1].link_tx(LinkPortUp));
      chips[hop].link_input(LinkPortDown, up[hop].front(), rst_n, Latency[hop]);
      chips[hop + 1].link_input(LinkPortUp, down[hop].front(), rst_n, Latency[hop + 1]);
      down[hop].pop_front();
      up[hop].pop_front();
    }
    for (Model& chip : chips) {
      for (int input = 0; input < NumInputs; ++input) chip.adc_input(input, 0, 0, false);
      chip.end_cycle(rst_n, 0);
      chip.begin_cycle();
    }
  };
  auto write = [&](int index, uint32_t address, uint32_t data) {
    const int ticket = chips[index].reg_write(address, data, 0xf);
    RegResult result;
    while (!chips[index].reg_result(ticket, &result)) step(true);
    check(result.resp == RespOkay, "link chain write " + std::to_string(address));
  };
  for (Model& chip : chips) chip.begin_cycle();
  for (int cycle = 0; cycle < 4; ++cycle) step(false);

  for (int index = 0; index < Chips; ++index) {
    write(index, RegLinkBase + RegLinkBeaconInterval, 300);
    write(index, RegTriggerBase + RegTrigSource, 1);
    if (index == 0) continue;
    write(index, RegLinkBase + RegLinkEchoInterval, 256);
    write(index, RegLinkBase + RegLinkEchoCount, 2);
    write(index, RegLinkBase + RegLinkCtrl, 1);
  }
  auto all_locked = [&] {
    for (const Model& chip : chips) {
      if (chip.link_state() != LinkLocked) return false;
    }
    return true;
  };
  for (int cycle = 0; cycle < 6000 && !all_locked(); ++cycle) step(true);
  check(all_locked(), "link chain followers locked");
  step(true);
  for (int index = 1; index < Chips; ++index) {
    check(chips[index].time_base() == chips[0].time_base(),
          "link chain time base of chip " + std::to_string(index));
  }

  write(0, RegLinkBase + RegLinkTrigLatency, LeastLatency);
  write(0, RegLinkBase + RegLinkTrigger, 1);
  int fired = 0;
  for (int cycle = 0; cycle < 400; ++cycle) {
    bool any = false;
    bool every = true;
    for (const Model& chip : chips) {
      any |= chip.link_fired() != 0;
      every &= chip.link_fired() == 1 && chip.time_base() == chips[0].time_base();
    }
    if (any) {
      check(every, "link chain trigger fires on every chip in one cycle");
      ++fired;
    }
    step(true);
  }
  check(fired == 1, "link chain trigger fired once, seen " + std::to_string(fired));
  for (int index = 0; index < Chips; ++index) {
    check(chips[index].log_count() == 0, "link chain chip " + std::to_string(index) + " logged");
  }
}

int main() {
  check_stretch_table();
  check_sincos();
  check_rounding();
  check_dc_pulse_timing();
  check_slew_ramp();
  check_absolute_start();
  check_sync_timing();
  check_result_timing();
  check_fir_step();
  check_iir_integrator();
  check_barrier_timeout();
  check_rdo_cut();
  check_link_crc();
  check_link_trigger();
  check_link_chain();
  printf("%s model self-test: %d checks, %d failed\n", failures ? "FAIL" : "PASS", checks, failures);
  return failures ? 1 : 0;
}
