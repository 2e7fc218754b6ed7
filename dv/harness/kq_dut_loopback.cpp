// =============================================================================
// kq_dut_loopback.cpp : port-level stand-in built on a second model
// =============================================================================

#include <deque>
#include <memory>
#include <string>

#include "kq_model.h"
#include "kq_ports.h"

namespace kq {

namespace {

// A write is answered once its write half can have reached the envelope
// copies, as the RTL does.
constexpr uint64_t WriteResponseDelay = 7;

// Answers every port from its own model instance. It checks the testbench,
// the test inputs and their written expectations, never the RTL.
class LoopbackDut : public Dut {
 public:
  LoopbackDut() {
    model_.set_covering(false);
    model_.begin_cycle();
  }

  void set(const Inputs& in) override {
    in_ = in;
    Outputs& out = out_;
    const uint32_t low = (low_history_ << 1) | (in.rst_n ? 0u : 1u);
    const bool live = (low & ClosedMask) == 0;

    // AXI4-Lite, one access at a time, write first
    out.axil_awready = out.axil_wready = out.axil_arready = false;
    if (live && lite_state_ == LiteIdle) {
      if (in.axil_awvalid && in.axil_wvalid) {
        out.axil_awready = out.axil_wready = true;
      } else if (in.axil_arvalid && !in.axil_awvalid) {
        out.axil_arready = true;
      }
    }
    out.axil_bvalid = live && lite_state_ == LiteRespond && lite_write_;
    out.axil_rvalid = live && lite_state_ == LiteRespond && !lite_write_;
    out.axil_bresp = lite_result_.resp;
    out.axil_rresp = lite_result_.resp;
    out.axil_rdata = lite_result_.data;

    // AXI4 slave
    out.axi_awready = live && writes_.size() < 4;
    out.axi_wready = live && next_w() != nullptr;
    out.axi_bvalid = live && !writes_.empty() && writes_.front().presented;
    if (out.axi_bvalid) {
      out.axi_bid = writes_.front().id;
      out.axi_bresp = writes_.front().resp;
    }
    out.axi_arready = live && reads_.size() < 4;
    out.axi_rvalid = live && !reads_.empty() && reads_.front().presented;
    if (out.axi_rvalid) {
      const Read& read = reads_.front();
      out.axi_rid = read.id;
      out.axi_rresp = read.resp;
      out.axi_rdata = read.data;
      out.axi_rlast = read.beat == read.length;
    }

    out.cap_awvalid = out.cap_wvalid = false;
    out.cap_bready = live;
    for (int channel = 0; channel < NumChannels; ++channel) {
      for (int lane = 0; lane < Lanes; ++lane) {
        out.dac_i[channel][lane] = static_cast<int16_t>(model_.dac_i(channel, lane));
        out.dac_q[channel][lane] = static_cast<int16_t>(model_.dac_q(channel, lane));
      }
    }
    out.irq = model_.irq();
    for (int port = 0; port < NumLinkPorts; ++port) out.link_tx[port] = model_.link_tx(port);
  }

  void get(Outputs* out) override { *out = out_; }

  void edge() override {
    const Inputs& in = in_;
    const Outputs& out = out_;

    // AXI4-Lite
    if (out.axil_awready && in.axil_awvalid) {
      lite_ticket_ = model_.reg_write(in.axil_awaddr, in.axil_wdata, in.axil_wstrb);
      lite_write_ = true;
      lite_state_ = LiteWait;
    } else if (out.axil_arready && in.axil_arvalid) {
      lite_ticket_ = model_.reg_read(in.axil_araddr);
      lite_write_ = false;
      lite_state_ = LiteWait;
    }
    if ((out.axil_bvalid && in.axil_bready) || (out.axil_rvalid && in.axil_rready)) {
      lite_state_ = LiteIdle;
    }

    // AXI4 write
    if (out.axi_awready && in.axi_awvalid) {
      Write write;
      write.id = in.axi_awid;
      write.length = in.axi_awlen;
      write.handle = model_.mem_aw(in.axi_awaddr, in.axi_awlen, in.axi_awsize, in.axi_awburst);
      writes_.push_back(write);
    }
    if (out.axi_wready && in.axi_wvalid) {
      Write* write = next_w();
      model_.mem_w(write->handle, in.axi_wdata, in.axi_wstrb);
      ++write->beats;
      write->respond_at = model_.cycle() + WriteResponseDelay;
    }
    if (out.axi_bvalid && in.axi_bready) writes_.pop_front();

    // AXI4 read
    if (out.axi_arready && in.axi_arvalid) {
      Read read;
      read.id = in.axi_arid;
      read.length = in.axi_arlen;
      read.handle = model_.mem_ar(in.axi_araddr, in.axi_arlen, in.axi_arsize, in.axi_arburst);
      reads_.push_back(read);
    }
    if (out.axi_rvalid && in.axi_rready) {
      Read& read = reads_.front();
      read.presented = false;
      if (read.beat++ == read.length) reads_.pop_front();
    }

    for (int input = 0; input < NumInputs; ++input) {
      model_.adc_input(input, static_cast<int16_t>(in.adc_data[input][0]),
                       static_cast<int16_t>(in.adc_data[input][1]), (in.adc_oor >> input) & 1);
    }
    for (int port = 0; port < NumLinkPorts; ++port) {
      model_.link_input(port, in.link_rx[port], in.link_rx_valid[port], in.link_rx_latency[port]);
    }
    low_history_ = (low_history_ << 1) | (in.rst_n ? 0u : 1u);
    const bool unit_reset = ((low_history_ >> LReset) & 1) != 0;
    model_.end_cycle(!unit_reset, in.trig);
    if (unit_reset) {
      lite_state_ = LiteIdle;
      writes_.clear();
      reads_.clear();
    }
    model_.begin_cycle();

    // responses for the next cycle
    RegResult result;
    if (lite_state_ == LiteWait && model_.reg_result(lite_ticket_, &result)) {
      lite_result_ = result;
      lite_state_ = LiteRespond;
    }
    if (!writes_.empty() && !writes_.front().presented &&
        writes_.front().beats == writes_.front().length + 1 &&
        model_.cycle() >= writes_.front().respond_at) {
      writes_.front().resp = model_.mem_b(writes_.front().handle, RespDecide).resp;
      writes_.front().presented = true;
    }
    if (!reads_.empty() && !reads_.front().presented) {
      const MemCheck check =
          model_.mem_r(reads_.front().handle, reads_.front().beat, RespDecide, 0);
      reads_.front().resp = check.resp;
      reads_.front().data = check.data;
      reads_.front().presented = true;
    }
  }

  const char* kind() const override { return "loopback"; }

 private:
  enum LiteState { LiteIdle, LiteWait, LiteRespond };

  struct Write {
    unsigned id = 0;
    unsigned length = 0;
    unsigned beats = 0;
    int handle = 0;
    bool presented = false;
    unsigned resp = 0;
    uint64_t respond_at = 0;
  };

  struct Read {
    unsigned id = 0;
    unsigned length = 0;
    unsigned beat = 0;
    int handle = 0;
    bool presented = false;
    unsigned resp = 0;
    uint64_t data = 0;
  };

  Write* next_w() {
    for (Write& write : writes_) {
      if (write.beats <= write.length) return &write;
    }
    return nullptr;
  }

  static constexpr uint32_t ClosedMask = (uint32_t{2} << LReset) - 1;

  Model model_;
  uint32_t low_history_ = 0;  // bit k: rst_n was low k cycles ago
  Inputs in_;
  Outputs out_;
  LiteState lite_state_ = LiteIdle;
  bool lite_write_ = false;
  int lite_ticket_ = 0;
  RegResult lite_result_;
  std::deque<Write> writes_;
  std::deque<Read> reads_;
};

}  // namespace

std::unique_ptr<Dut> make_dut(uint64_t, int, char**) { return std::make_unique<LoopbackDut>(); }

}  // namespace kq
