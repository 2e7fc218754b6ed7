// =============================================================================
// kq_axi_slave.cpp : capture slave memory, backpressure and protocol checks
// =============================================================================

#include "kq_axi_slave.h"

#include <cstdio>
#include <string>

#include "kq_bench.h"

namespace kq {

namespace {

constexpr unsigned CapSize16    = 4;
constexpr unsigned CapCache     = 0x3;
constexpr uint64_t Page         = 4096;
constexpr size_t EarlyBeatLimit = 64;
constexpr uint64_t BeatLimit    = 5000;

std::string hex(uint64_t value) {
  char text[24];
  snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

int AxiSlave::percent(int setting) const {
  if (setting >= 0) return setting;
  return bench_->backpressure ? 50 : 100;
}

uint64_t AxiSlave::read64(uint64_t address) const {
  const auto found = memory_.find(address & ~uint64_t{15});
  if (found == memory_.end()) return 0;
  return found->second[(address >> 3) & 1];
}

// =============================================================================
// Inputs of the cycle
// =============================================================================

void AxiSlave::drive(Inputs* in) {
  awready_ = bench_->chance(static_cast<unsigned>(percent(aw_ready)));
  wready_ = bench_->chance(static_cast<unsigned>(percent(w_ready)));

  // responses in address order, each after its last beat
  if (!bvalid_ && !bursts_.empty() && !hold_b) {
    const Burst& front = bursts_.front();
    if (front.beats == front.length + 1 && bench_->chance(static_cast<unsigned>(percent(b_valid)))) {
      bvalid_ = true;
      bid_ = front.id;
      bresp_ = front.resp;
    }
  }

  in->cap_awready = awready_;
  in->cap_wready = wready_;
  in->cap_bvalid = bvalid_;
  in->cap_bid = bid_;
  in->cap_bresp = bresp_;
}

// AWREADY, WREADY and a write response all high, the response for the
// oldest burst of the dropped ones, so that any handshake would complete.
void AxiSlave::offer(Inputs* in) const {
  in->cap_awready = true;
  in->cap_wready = true;
  in->cap_bvalid = true;
  in->cap_bid = offer_bid_;
  in->cap_bresp = RespOkay;
}

// =============================================================================
// Handshakes and checks
// =============================================================================

// A master holds VALID and its payload until the handshake.
void AxiSlave::check_hold(const Inputs& in, const Outputs& out) {
  (void)in;
  if (aw_waiting_) {
    const bool same = out.cap_awvalid && out.cap_awid == held_.cap_awid &&
                      out.cap_awaddr == held_.cap_awaddr && out.cap_awlen == held_.cap_awlen &&
                      out.cap_awsize == held_.cap_awsize && out.cap_awburst == held_.cap_awburst;
    if (!same) bench_->fail("capture master changed or dropped AWVALID before AWREADY");
  }
  if (w_waiting_) {
    const bool same = out.cap_wvalid && out.cap_wdata[0] == held_.cap_wdata[0] &&
                      out.cap_wdata[1] == held_.cap_wdata[1] &&
                      out.cap_wstrb == held_.cap_wstrb && out.cap_wlast == held_.cap_wlast;
    if (!same) bench_->fail("capture master changed or dropped WVALID before WREADY");
  }
}

void AxiSlave::take_beat(const Beat& beat) {
  Burst* burst = nullptr;
  for (Burst& item : bursts_) {
    if (item.beats <= item.length) {
      burst = &item;
      break;
    }
  }
  if (!burst) {
    early_.push_back(beat);
    if (early_.size() > EarlyBeatLimit) bench_->fail("capture master sent write data with no address");
    return;
  }

  const unsigned index = burst->beats++;
  if (beat.last != (index == burst->length)) {
    bench_->fail("capture WLAST " + std::to_string(beat.last) + " on beat " +
                 std::to_string(index) + " of the burst at " + hex(burst->address) + " with AWLEN " +
                 std::to_string(burst->length));
    return;
  }
  const uint64_t address = burst->address + 16 * uint64_t{index};
  std::array<uint64_t, 2>& line = memory_[address];
  for (unsigned byte = 0; byte < 16; ++byte) {
    if (!((beat.strobe >> byte) & 1)) continue;
    const uint64_t mask = uint64_t{0xff} << (8 * (byte % 8));
    line[byte / 8] = (line[byte / 8] & ~mask) | (beat.data[byte / 8] & mask);
  }
  bench_->model.capture_w(burst->handle, beat.data.data(), beat.strobe);
}

void AxiSlave::observe(const Inputs& in, const Outputs& out) {
  const uint64_t cycle = bench_->cycle();
  check_hold(in, out);
  const bool new_address = out.cap_awvalid && !aw_waiting_;
  const bool w_offer = out.cap_wvalid && !w_waiting_;

  // write address
  if (out.cap_awvalid && in.cap_awready) {
    const uint64_t address = out.cap_awaddr;
    const uint64_t bytes = 16 * (uint64_t{out.cap_awlen} + 1);
    std::string problem;
    if (out.cap_awsize != CapSize16) problem = "AWSIZE " + std::to_string(out.cap_awsize);
    if (out.cap_awburst != BurstIncr) problem = "AWBURST " + std::to_string(out.cap_awburst);
    if (out.cap_awcache != CapCache || out.cap_awprot != 0) problem = "AWCACHE or AWPROT";
    if (address & 15) problem = "an unaligned address";
    if (out.cap_awlen + 1 > CapMaxBeats) problem = std::to_string(out.cap_awlen + 1) + " beats";
    if ((address % Page) + bytes > Page) problem = "a 4 KB crossing";
    if (bursts_.size() >= CapMaxBursts) problem = "a fifth burst in flight";
    if (!problem.empty()) {
      bench_->fail("capture burst at " + hex(address) + " of " + std::to_string(out.cap_awlen + 1) +
                   " beats has " + problem);
      return;
    }
    Burst burst;
    burst.id = out.cap_awid;
    burst.address = address;
    burst.length = out.cap_awlen;
    burst.aw_cycle = cycle;
    const auto error = errors.find(++ordinal_);
    burst.resp = error == errors.end() ? RespOkay : error->second;
    burst.handle = bench_->model.capture_aw(address, out.cap_awlen);
    bursts_.push_back(burst);
    std::deque<Beat> early;
    early.swap(early_);
    for (const Beat& beat : early) take_beat(beat);
  }

  // write data
  if (out.cap_wvalid && in.cap_wready) {
    take_beat({{out.cap_wdata[0], out.cap_wdata[1]}, out.cap_wstrb, out.cap_wlast});
  }

  // write response
  if (bvalid_ && out.cap_bready) {
    const Burst burst = bursts_.front();
    bursts_.pop_front();
    bvalid_ = false;
    bench_->model.capture_b(burst.handle, burst.resp);
  }

  aw_waiting_ = out.cap_awvalid && !in.cap_awready;
  w_waiting_ = out.cap_wvalid && !in.cap_wready;
  held_ = out;
  bench_->model.capture_port(out.cap_awvalid || out.cap_wvalid || !bursts_.empty(), new_address,
                             w_offer);

  for (const Burst& burst : bursts_) {
    if (burst.beats <= burst.length && cycle - burst.aw_cycle > BeatLimit) {
      bench_->fail("capture burst at " + hex(burst.address) + " still lacks write data");
      return;
    }
  }
}

void AxiSlave::drop() {
  if (!bursts_.empty()) offer_bid_ = bursts_.front().id;
  bursts_.clear();
  early_.clear();
  bvalid_ = false;
  aw_waiting_ = false;
  w_waiting_ = false;
}

}  // namespace kq
