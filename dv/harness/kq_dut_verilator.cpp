// =============================================================================
// kq_dut_verilator.cpp : kq_top under Verilator
// =============================================================================

#include <unistd.h>

#include <cstdlib>
#include <memory>
#include <string>

#include "Vkq_top.h"
#include "kq_ports.h"
#include "verilated.h"

namespace kq {

namespace {

class VerilatorDut : public Dut {
 public:
  VerilatorDut(uint64_t seed, int argc, char** argv) : seed_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed & 0x7fffffff));
    // Assertion failures are reported by the bench with their cycle.
    context_->fatalOnError(false);
    // The reset tree starts from random values, so the units may run on random
    // state until the pin's reset reaches them. The bound checkers are held off
    // until then.
    context_->assertOn(false);
    top_ = std::make_unique<Vkq_top>(context_.get(), "kq_top");
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
  }

  ~VerilatorDut() override {
    top_->final();
#if VM_COVERAGE
    // one file per seed, because every seed runs in a context of its own
    if (const char* directory = std::getenv("KQ_COVERAGE_DIR")) {
      context_->coveragep()->write(std::string(directory) + "/kq_top." +
                                   std::to_string(seed_) + "." +
                                   std::to_string(getpid()) + ".dat");
    }
#endif
  }

  void set(const Inputs& in) override {
    Vkq_top& top = *top_;
    top.clk = 0;
    top.rst_n = in.rst_n;

    top.s_axil_awaddr = in.axil_awaddr;
    top.s_axil_awvalid = in.axil_awvalid;
    top.s_axil_wdata = in.axil_wdata;
    top.s_axil_wstrb = in.axil_wstrb;
    top.s_axil_wvalid = in.axil_wvalid;
    top.s_axil_bready = in.axil_bready;
    top.s_axil_araddr = in.axil_araddr;
    top.s_axil_arvalid = in.axil_arvalid;
    top.s_axil_rready = in.axil_rready;

    top.s_axi_awid = in.axi_awid;
    top.s_axi_awaddr = in.axi_awaddr;
    top.s_axi_awlen = in.axi_awlen;
    top.s_axi_awsize = in.axi_awsize;
    top.s_axi_awburst = in.axi_awburst;
    top.s_axi_awvalid = in.axi_awvalid;
    top.s_axi_wdata = in.axi_wdata;
    top.s_axi_wstrb = in.axi_wstrb;
    top.s_axi_wlast = in.axi_wlast;
    top.s_axi_wvalid = in.axi_wvalid;
    top.s_axi_bready = in.axi_bready;
    top.s_axi_arid = in.axi_arid;
    top.s_axi_araddr = in.axi_araddr;
    top.s_axi_arlen = in.axi_arlen;
    top.s_axi_arsize = in.axi_arsize;
    top.s_axi_arburst = in.axi_arburst;
    top.s_axi_arvalid = in.axi_arvalid;
    top.s_axi_rready = in.axi_rready;

    top.m_axi_awready = in.cap_awready;
    top.m_axi_wready = in.cap_wready;
    top.m_axi_bid = in.cap_bid;
    top.m_axi_bresp = in.cap_bresp;
    top.m_axi_bvalid = in.cap_bvalid;

    uint64_t adc = 0;
    for (int input = 0; input < NumInputs; ++input) {
      for (int lane = 0; lane < AdcLanes; ++lane) {
        adc |= uint64_t{in.adc_data[input][lane]} << (16 * (input * AdcLanes + lane));
      }
    }
    top.adc_data_i = adc;
    top.adc_oor_i = in.adc_oor;
    top.trig_i = in.trig;
#ifdef KQ_LINK_PORTS
    top.link_up_rx_i = in.link_rx[0];
    top.link_up_rx_valid_i = in.link_rx_valid[0];
    top.link_up_rx_latency_i = in.link_rx_latency[0];
    top.link_down_rx_i = in.link_rx[1];
    top.link_down_rx_valid_i = in.link_rx_valid[1];
    top.link_down_rx_latency_i = in.link_rx_latency[1];
#else
    // A top without the link ports fails any test that drives the link.
    for (int port = 0; port < 2; ++port) {
      if (in.link_rx_valid[port] || in.link_rx[port] != 0) link_missing_ = true;
    }
#endif
    top.eval();
  }

  void get(Outputs* out) override {
    const Vkq_top& top = *top_;
    out->axil_awready = top.s_axil_awready;
    out->axil_wready = top.s_axil_wready;
    out->axil_bresp = top.s_axil_bresp;
    out->axil_bvalid = top.s_axil_bvalid;
    out->axil_arready = top.s_axil_arready;
    out->axil_rdata = top.s_axil_rdata;
    out->axil_rresp = top.s_axil_rresp;
    out->axil_rvalid = top.s_axil_rvalid;

    out->axi_awready = top.s_axi_awready;
    out->axi_wready = top.s_axi_wready;
    out->axi_bid = top.s_axi_bid;
    out->axi_bresp = top.s_axi_bresp;
    out->axi_bvalid = top.s_axi_bvalid;
    out->axi_arready = top.s_axi_arready;
    out->axi_rid = top.s_axi_rid;
    out->axi_rdata = top.s_axi_rdata;
    out->axi_rresp = top.s_axi_rresp;
    out->axi_rlast = top.s_axi_rlast;
    out->axi_rvalid = top.s_axi_rvalid;

    out->cap_awvalid = top.m_axi_awvalid;
    out->cap_awid = top.m_axi_awid;
    out->cap_awaddr = top.m_axi_awaddr;
    out->cap_awlen = top.m_axi_awlen;
    out->cap_awsize = top.m_axi_awsize;
    out->cap_awburst = top.m_axi_awburst;
    out->cap_awcache = top.m_axi_awcache;
    out->cap_awprot = top.m_axi_awprot;
    out->cap_wvalid = top.m_axi_wvalid;
    out->cap_wdata[0] = (uint64_t{top.m_axi_wdata[1]} << 32) | top.m_axi_wdata[0];
    out->cap_wdata[1] = (uint64_t{top.m_axi_wdata[3]} << 32) | top.m_axi_wdata[2];
    out->cap_wstrb = top.m_axi_wstrb;
    out->cap_wlast = top.m_axi_wlast;
    out->cap_bready = top.m_axi_bready;

    for (int channel = 0; channel < NumChannels; ++channel) {
      for (int lane = 0; lane < Lanes; ++lane) {
        const int bit = 16 * (channel * Lanes + lane);
        out->dac_i[channel][lane] =
            static_cast<int16_t>(top.dac_i_o[bit / 32] >> (bit % 32));
        out->dac_q[channel][lane] =
            static_cast<int16_t>(top.dac_q_o[bit / 32] >> (bit % 32));
      }
    }
    out->irq = top.irq_o;
#ifdef KQ_LINK_PORTS
    out->link_tx[0] = top.link_up_tx_o;
    out->link_tx[1] = top.link_down_tx_o;
#endif
  }

  void edge() override {
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    if (++edges_ == LReset + 1) context_->assertOn(true);
  }

  std::string error() override {
    if (link_missing_) return "kq_top has no chip link ports, but the test drives them";
    return context_->gotError() ? "simulation error or assertion failure (see message above)" : "";
  }

  const char* kind() const override { return "verilator"; }

 private:
  uint64_t seed_;
  uint64_t edges_ = 0;
  bool link_missing_ = false;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkq_top> top_;
};

}  // namespace

std::unique_ptr<Dut> make_dut(uint64_t seed, int argc, char** argv) {
  return std::make_unique<VerilatorDut>(seed, argc, argv);
}

}  // namespace kq
