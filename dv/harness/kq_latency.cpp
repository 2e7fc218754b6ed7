// =============================================================================
// kq_latency.cpp : feedback, output and result latencies
// =============================================================================

#include <cstdio>
#include <fstream>
#include <map>
#include <regex>
#include <vector>

#include "kq_script.h"

namespace kq {

namespace {

constexpr int FeedbackTarget = 32;
constexpr int FeedbackBudget = 30;
constexpr const char* Specification = "doc/specification.rst";
constexpr unsigned ResultBit = 7;
constexpr int Window = 8;
constexpr int64_t Level = 12000;
constexpr uint64_t ScanCycles = 200;

// FIR taps with unit gain at DC, a bias-tee inverse for a time constant of
// 2,000 samples and a second section for a faster droop, on channel 1
constexpr uint32_t FirWords[] = {0x03d73ccd, 0x00a4feb8};
constexpr uint32_t IirGain1 = 2148021;
constexpr uint32_t IirDecay2[] = {134084, 267899, 401448, 534729};
constexpr uint32_t IirGain2[] = {85899346, 85727719, 85556435, 85385493};

// =============================================================================
// Stage tables of the specification
// =============================================================================

struct StageTables {
  std::map<std::string, int> constants;
  std::vector<int> pulse;
  std::vector<int> result;
  std::string problem;
};

// Stage numbers of the first table after a section title
std::vector<int> table_stages(const std::vector<std::string>& lines, const std::string& title) {
  std::vector<int> stages;
  size_t index = 0;
  while (index < lines.size() && lines[index] != title) ++index;
  int rules = 0;
  const std::regex row("^(-?[0-9]+)\\s+\\S.*");
  for (; index < lines.size() && rules < 3; ++index) {
    const std::string& line = lines[index];
    if (line.rfind("=====", 0) == 0) {
      ++rules;
      continue;
    }
    std::smatch match;
    if (rules == 2 && std::regex_match(line, match, row)) stages.push_back(std::stoi(match[1]));
  }
  return stages;
}

StageTables read_stage_tables() {
  StageTables tables;
  std::ifstream file(Specification);
  if (!file) {
    tables.problem = std::string("cannot open ") + Specification;
    return tables;
  }
  std::vector<std::string> lines;
  for (std::string line; std::getline(file, line);) lines.push_back(line);

  const std::regex constant("^(L_[A-Z]+)\\s+([0-9]+)\\s.*");
  for (const std::string& line : lines) {
    std::smatch match;
    if (std::regex_match(line, match, constant)) tables.constants[match[1]] = std::stoi(match[2]);
  }
  tables.pulse = table_stages(lines, "8.2 Pulse pipeline");
  tables.result = table_stages(lines, "8.3 Result pipeline");

  auto consecutive = [](const std::vector<int>& stages, int first) {
    for (size_t index = 0; index < stages.size(); ++index) {
      if (stages[index] != first + static_cast<int>(index)) return false;
    }
    return !stages.empty();
  };
  if (!tables.constants.count("L_OUT") || !tables.constants.count("L_RESULT")) {
    tables.problem = "the constants table holds no L_OUT or L_RESULT row";
  } else if (!consecutive(tables.pulse, 0)) {
    tables.problem = "the pulse pipeline table is not numbered 0, 1, 2 and so on";
  } else if (!consecutive(tables.result, 1)) {
    tables.problem = "the result pipeline table is not numbered 1, 2, 3 and so on";
  }
  return tables;
}

// =============================================================================
// Measurement
// =============================================================================

class LatencyTest {
 public:
  LatencyTest(Bench* bench, bool coefficients)
      : bench_(*bench), loader_(bench), coefficients_(coefficients) {}
  int run();

 private:
  void check_tables();
  uint64_t word(const std::string& mnemonic, const AsmFields& fields);
  void write_reg(uint32_t address, uint32_t data);
  uint64_t start(unsigned channels);
  int64_t first_sample(int channel, uint64_t from_cycle);
  int64_t shot(unsigned skew, int64_t offset, int64_t* pulse_start);

  Bench& bench_;
  Loader loader_;
  bool coefficients_;
};

uint64_t LatencyTest::word(const std::string& mnemonic, const AsmFields& fields) {
  uint64_t result = 0;
  std::string problem;
  if (!assemble(mnemonic, fields, &result, &problem)) bench_.fail("latency test: " + problem);
  return result;
}

void LatencyTest::write_reg(uint32_t address, uint32_t data) {
  LiteHandle op = bench_.lite.write(address, data);
  while (!op->done && !bench_.stopped()) bench_.step();
}

// Returns the first start cycle of an immediate START.
uint64_t LatencyTest::start(unsigned channels) {
  LiteHandle op = bench_.lite.write(RegTimebaseBase + RegStartCmd, channels);
  while (!op->done && !bench_.stopped()) bench_.step();
  return op->accept_cycle + LStart;
}

// Index of the first non-zero DUT sample of a channel from a cycle on, or -1
int64_t LatencyTest::first_sample(int channel, uint64_t from_cycle) {
  const uint64_t end = from_cycle + ScanCycles;
  while (bench_.cycle() < end + 2 && !bench_.stopped()) bench_.step();
  for (uint64_t sample = 4 * from_cycle; sample < 4 * end; ++sample) {
    int16_t i = 0;
    int16_t q = 0;
    if (!bench_.dut_sample(channel, sample, &i, &q)) {
      bench_.fail("latency test: DAC sample " + std::to_string(sample) + " is no longer held");
      return -1;
    }
    if (i != 0 || q != 0) return static_cast<int64_t>(sample);
  }
  return -1;
}

// Channel 0 reads out a shot whose outcome is 1, and channel 1 starts a
// conditional DC pulse offset cycles after the last ADC sample of the
// window. Returns the first DAC sample of that pulse, or -1 if it was
// skipped, with the pulse start cycle in pulse_start.
int64_t LatencyTest::shot(unsigned skew, int64_t offset, int64_t* pulse_start) {
  write_reg(RegChannelBase + RegChannelSpan + RegChSkew, skew);

  // RDO one cycle after the start, last sample at S0 + 1 + RO_DELAY + Window - 1
  const int64_t last = 1 + MinRoDelay + Window - 1;
  loader_.load(0, {word("wait", {{"dur", 1}}),
                   word("rdo", {{"input", 0}, {"bit", ResultBit}, {"window", Window}, {"silent", 1}}),
                   word("wait", {{"dur", 60}}), word("end", {})});
  loader_.load(MemProgChanSpan,
               {word("wait", {{"dur", last + offset}}),
                word("sta", {{"amp", Level}, {"cond", 1}, {"bit", ResultBit}, {"dur", 8}}),
                word("wait", {{"dur", 20}}), word("end", {})});
  const uint64_t first = start(0x03);
  *pulse_start = static_cast<int64_t>(first) + last + offset;
  const int64_t sample = first_sample(1, first);
  while (bench_.model.busy(0) || bench_.model.busy(1)) {
    if (bench_.stopped()) return -1;
    bench_.step();
  }
  bench_.drain_log();
  if (sample < 0) return -1;
  return sample - 4 * (static_cast<int64_t>(first) + last);
}

// The last stage of each table is its latency, and the two must add up to
// no more than the feedback budget.
void LatencyTest::check_tables() {
  const StageTables tables = read_stage_tables();
  if (!tables.problem.empty()) {
    bench_.fail("stage tables: " + tables.problem);
    return;
  }
  const int out = tables.pulse.back();
  const int result = tables.result.back();
  const int out_constant = tables.constants.at("L_OUT");
  const int result_constant = tables.constants.at("L_RESULT");
  printf("stage tables: pulse stages 0 to %d, L_OUT %d; result stages 1 to %d, L_RESULT %d; "
         "sum %d, budget %d\n",
         out, out_constant, result, result_constant, out + result, FeedbackBudget);
  if (out != out_constant || out != LOut) bench_.fail("the pulse stage table differs from L_OUT");
  if (result != result_constant || result != LResult) {
    bench_.fail("the result stage table differs from L_RESULT");
  }
  if (out + result > FeedbackBudget) bench_.fail("L_OUT + L_RESULT exceeds the feedback budget");
}

int LatencyTest::run() {
  check_tables();
  bench_.power_up();

  // Every shot on input 0 gives 1: charge sensing, no filter, threshold 0
  // under a constant level.
  AdcTrace& trace = bench_.adc[0];
  trace.random = false;
  trace.offset = 1000;
  const uint32_t input = RegReadoutBase;
  write_reg(input + RegRoMode, 1);
  write_reg(input + RegRoSetBase + RegRoThreshold, 0);
  write_reg(input + RegRoSetBase + RegRoCharge, 0x00010000);
  write_reg(RegChannelBase + RegChannelSpan + RegChCtrl, 1);

  // Offsets stay zero, so the first non-zero sample is still the pulse's.
  if (coefficients_) {
    const uint32_t channel = RegChannelBase + RegChannelSpan;
    for (uint32_t index = 0; index < 2; ++index) write_reg(channel + RegChFirI + 4 * index, FirWords[index]);
    for (uint32_t index = 0; index < 4; ++index) {
      write_reg(channel + RegChIirB1 + 4 * index, IirGain1);
      write_reg(channel + RegChIirD2 + 4 * index, IirDecay2[index]);
      write_reg(channel + RegChIirB2 + 4 * index, IirGain2[index]);
    }
  }

  // feedback at the earliest start, skew 0 and 8 samples
  int64_t pulse_start = 0;
  const int64_t skew0 = shot(0, LResult, &pulse_start);
  const int64_t output = skew0 < 0 ? -1 : skew0 / 4 - LResult;
  const int64_t skew8 = shot(8, LResult, &pulse_start);

  // first start that uses the result
  int64_t result_latency = -1;
  bool ordered = true;
  for (int64_t offset = LResult - 3; offset <= LResult + 2 && !bench_.stopped(); ++offset) {
    const bool used = shot(0, offset, &pulse_start) >= 0;
    if (used && result_latency < 0) result_latency = offset;
    if (!used && result_latency >= 0) ordered = false;
  }
  if (bench_.stopped()) return 1;

  // samples to cycles, in quarters
  auto cycles = [](int64_t samples) {
    if (samples < 0) return std::string("none");
    const std::string quarter = samples % 4 ? "." + std::to_string(25 * (samples % 4)) : "";
    return std::to_string(samples / 4) + quarter;
  };
  printf("feedback latency%s: skew 0: %s cycles, skew 8: %s cycles, target %d\n",
         coefficients_ ? " with coefficients" : "", cycles(skew0).c_str(), cycles(skew8).c_str(),
         FeedbackTarget);
  printf("output latency: instruction start to first DAC sample: %lld cycles, L_OUT %d\n",
         static_cast<long long>(output), LOut);
  printf("result latency: last ADC sample to first start using the result: %lld cycles, L_RESULT %d\n",
         static_cast<long long>(result_latency), LResult);

  if (skew0 < 0 || skew8 < 0) bench_.fail("a conditional pulse steered by the result was not seen");
  if (skew0 > 4 * FeedbackBudget) {
    bench_.fail("feedback latency at skew 0 above the budget of " + std::to_string(FeedbackBudget) +
                " cycles");
  }
  if (skew0 > 4 * FeedbackTarget || skew8 > 4 * FeedbackTarget) {
    bench_.fail("feedback latency above the target of " + std::to_string(FeedbackTarget) + " cycles");
  }
  if (output != LOut) bench_.fail("output latency differs from L_OUT");
  if (result_latency != LResult || !ordered) bench_.fail("result latency differs from L_RESULT");
  return bench_.failed() ? 1 : 0;
}

}  // namespace

int run_latency(Bench* bench, bool coefficients) {
  LatencyTest test(bench, coefficients);
  return test.run();
}

}  // namespace kq
