// =============================================================================
// kq_chain.cpp : testbench of three chips joined by their links
// =============================================================================

#include "kq_chain.h"

#include <cstdio>

#include "Vkq_chain_top.h"
#include "kq_regs.h"
#include "verilated.h"

namespace kq {

namespace {

constexpr uint64_t HandshakeLimit = 5000;
constexpr int FailureLimit = 20;

// The AXI handshakes of a chip are held low while rst_n is low in this
// cycle or in one of the KQ_L_RESET cycles before.
constexpr uint32_t ClosedMask = (uint32_t{2} << KQ_L_RESET) - 1;

// ===========================================================================
// Bit fields of the packed per-chip ports
// ===========================================================================

template <typename T>
void put_bits(T& signal, int lsb, int width, uint64_t value) {
  const uint64_t mask = width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1;
  uint64_t word = static_cast<uint64_t>(signal);
  word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
  signal = static_cast<T>(word);
}

template <std::size_t N>
void put_bits(VlWide<N>& signal, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int index = lsb + bit;
    const uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1) {
      signal[index / 32] |= mask;
    } else {
      signal[index / 32] &= ~mask;
    }
  }
}

template <typename T>
uint64_t get_bits(const T& signal, int lsb, int width) {
  const uint64_t mask = width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1;
  return (static_cast<uint64_t>(signal) >> lsb) & mask;
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& signal, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int index = lsb + bit;
    value |= static_cast<uint64_t>((signal[index / 32] >> (index % 32)) & 1) << bit;
  }
  return value;
}

}  // namespace

// ===========================================================================
// Construction and time
// ===========================================================================

Chain::Chain(uint64_t seed, const RegisterMap* regs, int argc, char** argv) : regs_(regs) {
  rng.seed(seed);
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed & 0x7fffffff));
  context_->fatalOnError(false);
  // The reset trees start from random values, so the bound checkers are held
  // off until the pins' reset has reached every unit.
  context_->assertOn(false);
  top_ = std::make_unique<Vkq_chain_top>(context_.get(), "kq_chain_top");
  top_->clk = 0;
  top_->rst_n = 0;
  top_->eval();
  for (int hop = 0; hop < NumHops; ++hop) {
    down_[hop].configure(4, 0);
    up_[hop].configure(4, 0);
  }
  for (int chip = 0; chip < NumChips; ++chip) reset_left_[chip] = 4;
}

Chain::~Chain() { top_->final(); }

void Chain::reset(unsigned mask, int cycles) {
  for (int chip = 0; chip < NumChips; ++chip) {
    if (!((mask >> chip) & 1)) continue;
    reset_left_[chip] = cycles;
    queue_[chip].clear();
    lite_[chip].reset();
    mem_[chip].reset();
  }
  step();
}

void Chain::step() {
  if (stopped_) return;
  Vkq_chain_top& top = *top_;

  // receive side of every link
  for (int chip = 0; chip < NumChips; ++chip) {
    uint16_t word = 0;
    bool valid = false;
    unsigned latency = 0;
    if (chip > 0) down_[chip - 1].receive(cycle_, &word, &valid, &latency);
    put_bits(top.link_up_rx_i, 16 * chip, 16, word);
    put_bits(top.link_up_rx_valid_i, chip, 1, valid);
    put_bits(top.link_up_rx_latency_i, 8 * chip, 8, latency);

    word = 0;
    valid = false;
    latency = 0;
    if (chip < NumChips - 1) up_[chip].receive(cycle_, &word, &valid, &latency);
    put_bits(top.link_down_rx_i, 16 * chip, 16, word);
    put_bits(top.link_down_rx_valid_i, chip, 1, valid);
    put_bits(top.link_down_rx_latency_i, 8 * chip, 8, latency);
  }

  // resets, hosts and triggers
  rst_n_ = 0;
  for (int chip = 0; chip < NumChips; ++chip) {
    if (reset_left_[chip] > 0) {
      --reset_left_[chip];
    } else {
      rst_n_ |= 1u << chip;
    }
    low_history_[chip] = (low_history_[chip] << 1) | (((rst_n_ >> chip) & 1) ? 0u : 1u);
    drive_host(chip);
    put_bits(top.trig_i, 4 * chip, 4, trig_[chip]);
  }
  top.rst_n = static_cast<CData>(rst_n_);
  top.clk = 0;
  top.eval();

  // outputs of this cycle
  for (int chip = 0; chip < NumChips; ++chip) {
    now_[chip] = get_bits(top.now_o, 48 * chip, 48);
    down_tx_[chip] = static_cast<uint16_t>(get_bits(top.link_down_tx_o, 16 * chip, 16));
    const uint16_t up_tx = static_cast<uint16_t>(get_bits(top.link_up_tx_o, 16 * chip, 16));
    if (chip < NumChips - 1) down_[chip].send(cycle_, down_tx_[chip]);
    if (chip > 0) up_[chip - 1].send(cycle_, up_tx);
    check_handshakes(chip);
    observe_host(chip);
  }
  if (monitor) monitor();

  top.clk = 1;
  top.eval();
  context_->timeInc(1);
  ++cycle_;
  if (cycle_ == KQ_L_RESET + 1) context_->assertOn(true);
  if (context_->gotError()) fail("simulation error or assertion failure (see message above)");
}

void Chain::run(uint64_t cycles) {
  for (uint64_t count = 0; count < cycles && !stopped_; ++count) step();
}

bool Chain::run_until(const std::function<bool()>& done, uint64_t limit) {
  for (uint64_t count = 0; count < limit && !stopped_; ++count) {
    if (done()) return true;
    step();
  }
  return done();
}

// ===========================================================================
// Host drivers
// ===========================================================================

void Chain::check_handshakes(int chip) {
  const Vkq_chain_top& top = *top_;
  const std::string name = "chip " + std::to_string(chip);
  if ((low_history_[chip] & ClosedMask) == 0) {
    if (!get_bits(top.m_axi_bready, chip, 1)) {
      fail(name + ": capture master BREADY is low outside reset");
    }
    return;
  }
  const std::pair<const char*, uint64_t> handshakes[] = {
      {"s_axil_awready", get_bits(top.s_axil_awready, chip, 1)},
      {"s_axil_wready", get_bits(top.s_axil_wready, chip, 1)},
      {"s_axil_bvalid", get_bits(top.s_axil_bvalid, chip, 1)},
      {"s_axil_arready", get_bits(top.s_axil_arready, chip, 1)},
      {"s_axil_rvalid", get_bits(top.s_axil_rvalid, chip, 1)},
      {"s_axi_awready", get_bits(top.s_axi_awready, chip, 1)},
      {"s_axi_wready", get_bits(top.s_axi_wready, chip, 1)},
      {"s_axi_bvalid", get_bits(top.s_axi_bvalid, chip, 1)},
      {"s_axi_arready", get_bits(top.s_axi_arready, chip, 1)},
      {"s_axi_rvalid", get_bits(top.s_axi_rvalid, chip, 1)},
      {"m_axi_awvalid", get_bits(top.m_axi_awvalid, chip, 1)},
      {"m_axi_wvalid", get_bits(top.m_axi_wvalid, chip, 1)},
      {"m_axi_bready", get_bits(top.m_axi_bready, chip, 1)}};
  std::string high;
  for (const auto& [signal, value] : handshakes) {
    if (value) high += std::string(" ") + signal;
  }
  if (!high.empty()) fail(name + ": high in reset:" + high);
}

void Chain::drive_host(int chip) {
  Vkq_chain_top& top = *top_;
  const bool in_reset = !((rst_n_ >> chip) & 1) || reset_left_[chip] > 0;

  if (!in_reset && !queue_[chip].empty()) {
    HostHandle& front = queue_[chip].front();
    HostHandle& slot = front->memory ? mem_[chip] : lite_[chip];
    if (!slot) {
      slot = front;
      slot->presented_cycle = cycle_;
      queue_[chip].pop_front();
    }
  }

  const HostHandle& lite = lite_[chip];
  const bool lite_write = lite && lite->write && !lite->accepted;
  const bool lite_read = lite && !lite->write && !lite->accepted;
  put_bits(top.s_axil_awvalid, chip, 1, lite_write);
  put_bits(top.s_axil_wvalid, chip, 1, lite_write);
  put_bits(top.s_axil_awaddr, 16 * chip, 16, lite_write ? lite->address : 0);
  put_bits(top.s_axil_wdata, 32 * chip, 32, lite_write ? lite->data : 0);
  put_bits(top.s_axil_wstrb, 4 * chip, 4, 0xf);
  put_bits(top.s_axil_bready, chip, 1, 1);
  put_bits(top.s_axil_arvalid, chip, 1, lite_read);
  put_bits(top.s_axil_araddr, 16 * chip, 16, lite_read ? lite->address : 0);
  put_bits(top.s_axil_rready, chip, 1, 1);

  const HostHandle& mem = mem_[chip];
  put_bits(top.s_axi_awvalid, chip, 1, mem && !mem->aw_done);
  put_bits(top.s_axi_awaddr, 20 * chip, 20, mem ? mem->address : 0);
  put_bits(top.s_axi_wvalid, chip, 1, mem && !mem->w_done);
  put_bits(top.s_axi_wdata, 64 * chip, 64, mem ? mem->data : 0);
  put_bits(top.s_axi_wstrb, 8 * chip, 8, 0xff);
}

void Chain::observe_host(int chip) {
  const Vkq_chain_top& top = *top_;

  HostHandle& lite = lite_[chip];
  if (lite) {
    if (!lite->accepted) {
      const bool accept = lite->write ? get_bits(top.s_axil_awready, chip, 1) &&
                                            get_bits(top.s_axil_wready, chip, 1)
                                      : get_bits(top.s_axil_arready, chip, 1);
      if (accept) {
        lite->accepted = true;
        lite->accept_cycle = cycle_;
        lite->accept_time = now_[chip];
      }
    } else if (lite->write && get_bits(top.s_axil_bvalid, chip, 1)) {
      lite->resp = static_cast<unsigned>(get_bits(top.s_axil_bresp, 2 * chip, 2));
      lite->done = true;
      lite.reset();
    } else if (!lite->write && get_bits(top.s_axil_rvalid, chip, 1)) {
      lite->resp = static_cast<unsigned>(get_bits(top.s_axil_rresp, 2 * chip, 2));
      lite->rdata = static_cast<uint32_t>(get_bits(top.s_axil_rdata, 32 * chip, 32));
      lite->done = true;
      lite.reset();
    }
    if (lite && cycle_ - lite->presented_cycle > HandshakeLimit) {
      fatal("chip " + std::to_string(chip) + ": no AXI4-Lite response");
    }
  }

  HostHandle& mem = mem_[chip];
  if (mem) {
    const bool was_accepted = mem->aw_done && mem->w_done;
    if (!mem->aw_done && get_bits(top.s_axi_awready, chip, 1)) mem->aw_done = true;
    if (!mem->w_done && get_bits(top.s_axi_wready, chip, 1)) mem->w_done = true;
    if (was_accepted && get_bits(top.s_axi_bvalid, chip, 1)) {
      mem->resp = static_cast<unsigned>(get_bits(top.s_axi_bresp, 2 * chip, 2));
      mem->done = true;
      mem.reset();
    }
    if (mem && cycle_ - mem->presented_cycle > HandshakeLimit) {
      fatal("chip " + std::to_string(chip) + ": no AXI4 write response");
    }
  }
}

HostHandle Chain::post_write(int chip, uint32_t address, uint32_t data) {
  auto op = std::make_shared<HostOp>();
  op->write = true;
  op->address = address;
  op->data = data;
  op->presented_cycle = cycle_;
  queue_[chip].push_back(op);
  return op;
}

HostHandle Chain::post_read(int chip, uint32_t address) {
  auto op = std::make_shared<HostOp>();
  op->address = address;
  op->presented_cycle = cycle_;
  queue_[chip].push_back(op);
  return op;
}

void Chain::wait(const HostHandle& op) {
  while (!op->done && !stopped_) step();
}

uint32_t Chain::address(const std::string& name) {
  uint32_t value = 0;
  std::string error;
  if (!regs_->address(name, &value, &error)) fatal("register " + name + ": " + error);
  return value;
}

uint32_t Chain::pack(const std::string& name,
                     const std::vector<std::pair<std::string, int64_t>>& fields) {
  uint32_t word = 0;
  for (const auto& [field, value] : fields) {
    uint32_t shift = 0;
    uint32_t mask = 0;
    std::string error;
    if (!regs_->field(name, field, &shift, &mask, &error)) {
      fatal("field " + name + " " + field + ": " + error);
      continue;
    }
    word |= (static_cast<uint32_t>(value) << shift) & mask;
  }
  return word;
}

uint32_t Chain::unpack(const std::string& name, const std::string& field, uint32_t word) {
  uint32_t shift = 0;
  uint32_t mask = 0;
  std::string error;
  if (!regs_->field(name, field, &shift, &mask, &error)) {
    fatal("field " + name + " " + field + ": " + error);
    return 0;
  }
  return (word & mask) >> shift;
}

unsigned Chain::write(int chip, const std::string& name, uint32_t data) {
  HostHandle op = post_write(chip, address(name), data);
  wait(op);
  return op->resp;
}

unsigned Chain::write(int chip, const std::string& name,
                      const std::vector<std::pair<std::string, int64_t>>& fields) {
  return write(chip, name, pack(name, fields));
}

uint32_t Chain::read(int chip, const std::string& name) {
  HostHandle op = post_read(chip, address(name));
  wait(op);
  if (op->resp != RespOkay) fail("chip " + std::to_string(chip) + ": read of " + name + " answered " + std::to_string(op->resp));
  return op->rdata;
}

uint32_t Chain::read_field(int chip, const std::string& name, const std::string& field) {
  return unpack(name, field, read(chip, name));
}

uint64_t Chain::read_time(int chip) {
  const uint64_t low = read(chip, "TIMEBASE.TIME_LO");
  const uint64_t high = read(chip, "TIMEBASE.TIME_HI") & 0xffff;
  return (high << 32) | low;
}

bool Chain::pop_log(int chip, LogRecord* record) {
  if (unpack("LOG.STATUS", "COUNT", read(chip, "LOG.STATUS")) == 0) return false;
  const uint64_t low = read(chip, "LOG.TIME_LO");
  const uint64_t high = read(chip, "LOG.TIME_HI") & 0xffff;
  const uint32_t info = read(chip, "LOG.INFO");
  record->time = (high << 32) | low;
  record->source = unpack("LOG.INFO", "SOURCE", info);
  record->code = unpack("LOG.INFO", "CODE", info);
  record->detail = unpack("LOG.INFO", "DETAIL", info);
  return true;
}

std::vector<LogRecord> Chain::drain_log(int chip) {
  std::vector<LogRecord> records;
  LogRecord record;
  while (!stopped_ && pop_log(chip, &record)) records.push_back(record);
  return records;
}

void Chain::mem_write(int chip, uint32_t address, uint64_t data) {
  auto op = std::make_shared<HostOp>();
  op->write = true;
  op->memory = true;
  op->address = address;
  op->data = data;
  op->presented_cycle = cycle_;
  queue_[chip].push_back(op);
  wait(op);
  if (op->resp != RespOkay) fail("chip " + std::to_string(chip) + ": memory write refused");
}

void Chain::load_program(int chip, int channel, const std::vector<uint64_t>& words) {
  const uint32_t base = MemProgBase + static_cast<uint32_t>(channel) * MemProgChanSpan;
  for (size_t index = 0; index < words.size(); ++index) {
    mem_write(chip, base + static_cast<uint32_t>(8 * index), words[index]);
  }
}

// ===========================================================================
// Outputs and reports
// ===========================================================================

int16_t Chain::dac_i(int chip, int channel, int lane) const {
  const int lsb = 16 * ((chip * NumChannels + channel) * Lanes + lane);
  return static_cast<int16_t>(get_bits(top_->dac_i_o, lsb, 16));
}

int16_t Chain::dac_q(int chip, int channel, int lane) const {
  const int lsb = 16 * ((chip * NumChannels + channel) * Lanes + lane);
  return static_cast<int16_t>(get_bits(top_->dac_q_o, lsb, 16));
}

bool Chain::dac_zero(int chip, int channel) const {
  for (int lane = 0; lane < Lanes; ++lane) {
    if (dac_i(chip, channel, lane) != 0 || dac_q(chip, channel, lane) != 0) return false;
  }
  return true;
}

void Chain::fail(const std::string& message) {
  ++failures_;
  if (failures_ <= FailureLimit) {
    printf("FAIL cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), message.c_str());
  }
  if (failures_ == FailureLimit) {
    printf("stopping after %d failures\n", FailureLimit);
    stopped_ = true;
  }
}

void Chain::fatal(const std::string& message) {
  fail(message);
  stopped_ = true;
}

void Chain::note(const std::string& message) {
  printf("%s\n", message.c_str());
  fflush(stdout);
}

}  // namespace kq
