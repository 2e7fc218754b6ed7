// =============================================================================
// kq_ports.h : kq_top port values and the device under test
// =============================================================================

#pragma once

#include <cstdint>
#include <memory>
#include <string>

#include "kq_isa.h"
#include "kq_regs.h"

namespace kq {

// cycles from rst_n at the pin to the reset of the units
constexpr int LReset = KQ_L_RESET;

struct Inputs {
  bool rst_n = false;

  // AXI4-Lite
  uint32_t axil_awaddr = 0;
  bool axil_awvalid = false;
  uint32_t axil_wdata = 0;
  unsigned axil_wstrb = 0;
  bool axil_wvalid = false;
  bool axil_bready = false;
  uint32_t axil_araddr = 0;
  bool axil_arvalid = false;
  bool axil_rready = false;

  // AXI4 slave
  unsigned axi_awid = 0;
  uint32_t axi_awaddr = 0;
  unsigned axi_awlen = 0;
  unsigned axi_awsize = 0;
  unsigned axi_awburst = 0;
  bool axi_awvalid = false;
  uint64_t axi_wdata = 0;
  unsigned axi_wstrb = 0;
  bool axi_wlast = false;
  bool axi_wvalid = false;
  bool axi_bready = false;
  unsigned axi_arid = 0;
  uint32_t axi_araddr = 0;
  unsigned axi_arlen = 0;
  unsigned axi_arsize = 0;
  unsigned axi_arburst = 0;
  bool axi_arvalid = false;
  bool axi_rready = false;

  // AXI4 capture master
  bool cap_awready = false;
  bool cap_wready = false;
  unsigned cap_bid = 0;
  unsigned cap_bresp = 0;
  bool cap_bvalid = false;

  // converters and triggers
  uint16_t adc_data[NumInputs][AdcLanes] = {};
  unsigned adc_oor = 0;
  unsigned trig = 0;

  // chip link receive ports, UP then DOWN
  uint16_t link_rx[2] = {};
  bool link_rx_valid[2] = {};
  unsigned link_rx_latency[2] = {};
};

struct Outputs {
  bool axil_awready = false;
  bool axil_wready = false;
  unsigned axil_bresp = 0;
  bool axil_bvalid = false;
  bool axil_arready = false;
  uint32_t axil_rdata = 0;
  unsigned axil_rresp = 0;
  bool axil_rvalid = false;

  bool axi_awready = false;
  bool axi_wready = false;
  unsigned axi_bid = 0;
  unsigned axi_bresp = 0;
  bool axi_bvalid = false;
  bool axi_arready = false;
  unsigned axi_rid = 0;
  uint64_t axi_rdata = 0;
  unsigned axi_rresp = 0;
  bool axi_rlast = false;
  bool axi_rvalid = false;

  bool cap_awvalid = false;
  unsigned cap_awid = 0;
  uint64_t cap_awaddr = 0;
  unsigned cap_awlen = 0;
  unsigned cap_awsize = 0;
  unsigned cap_awburst = 0;
  unsigned cap_awcache = 0;
  unsigned cap_awprot = 0;
  bool cap_wvalid = false;
  uint64_t cap_wdata[2] = {};
  unsigned cap_wstrb = 0;
  bool cap_wlast = false;
  bool cap_bready = false;

  int16_t dac_i[NumChannels][Lanes] = {};
  int16_t dac_q[NumChannels][Lanes] = {};
  bool irq = false;

  uint16_t link_tx[2] = {};
};

// One clock cycle: set() applies the inputs of the cycle, get() reads the
// outputs present during it and edge() is the rising edge that ends it.
class Dut {
 public:
  virtual ~Dut() = default;
  virtual void set(const Inputs& inputs) = 0;
  virtual void get(Outputs* outputs) = 0;
  virtual void edge() = 0;
  virtual std::string error() { return ""; }
  virtual const char* kind() const = 0;
};

std::unique_ptr<Dut> make_dut(uint64_t seed, int argc, char** argv);

}  // namespace kq
