// =============================================================================
// kq_random_link.cpp : chip link traffic, link SYNCs and host accesses
// =============================================================================

#include <algorithm>
#include <cstdio>

#include "kq_script.h"

namespace kq {

namespace {

constexpr int Rounds = 40;
constexpr uint64_t RoundCycles = 600;
constexpr uint64_t LockLimit = 20000;

class RandomLink {
 public:
  explicit RandomLink(Bench* bench) : bench_(*bench), rng_(bench->rng), loader_(bench) {}
  int run();

 private:
  uint64_t pick(uint64_t count) { return rng_() % count; }
  bool chance(unsigned percent) { return pick(100) < percent; }
  void write_reg(uint32_t address, uint32_t data);
  uint32_t read_reg(uint32_t address);
  void setup();
  bool lock();
  void load_programs();
  void round();
  void peer_traffic(uint64_t from);
  void master_traffic(uint64_t from);
  void host_traffic();

  Bench& bench_;
  std::mt19937_64& rng_;
  Loader loader_;
  bool follower_ = false;
  unsigned source_ = 0;

  // totals for the summary
  uint64_t triggers_sent_ = 0;
  uint64_t late_ = 0;
  uint64_t gaps_ = 0;
  uint64_t corrupted_ = 0;
  uint64_t requests_ = 0;
  uint64_t edges_ = 0;
  uint64_t restarts_ = 0;
  uint64_t valid_drops_ = 0;
  uint64_t starts_ = 0;
  uint64_t locks_ = 0;
};

void RandomLink::write_reg(uint32_t address, uint32_t data) {
  LiteHandle op = bench_.lite.write(address, data);
  while (!op->done && !bench_.stopped()) bench_.step();
}

uint32_t RandomLink::read_reg(uint32_t address) {
  LiteHandle op = bench_.lite.read(address);
  while (!op->done && !bench_.stopped()) bench_.step();
  return op->rdata;
}

// =============================================================================
// Setup
// =============================================================================

// Each channel waits on one line, then plays a short pulse.
void RandomLink::load_programs() {
  std::string problem;
  for (int channel = 0; channel < NumChannels; ++channel) {
    std::vector<uint64_t> words(3);
    const int64_t line = static_cast<int64_t>(pick(NumTriggers));
    const int64_t timeout = 200 + static_cast<int64_t>(pick(2000));
    bool good = assemble("sync", {{"trig", line}, {"timeout", timeout}}, &words[0], &problem);
    good &= assemble("sta", {{"amp", 1000 + static_cast<int64_t>(pick(8000))}, {"dur", 8}},
                     &words[1], &problem);
    good &= assemble("end", {}, &words[2], &problem);
    if (!good) bench_.fail("generator: " + problem);
    loader_.load(MemProgBase + static_cast<uint32_t>(channel) * MemProgChanSpan, words);
  }
}

void RandomLink::setup() {
  follower_ = chance(70);
  source_ = static_cast<unsigned>(pick(16)) | 1u;
  LinkPeer& peer = bench_.link;

  const unsigned hop = 4 + static_cast<unsigned>(pick(40));
  const unsigned up_latency = static_cast<unsigned>(pick(24));
  peer.latency = static_cast<unsigned>(pick(24));
  peer.out_delay = hop + peer.latency;
  peer.in_delay = hop + up_latency;
  peer.hold = static_cast<unsigned>(pick(40));
  peer.respond = true;
  peer.ports[LinkPortUp].ignore = (1u << FrameEchoReq);
  peer.ports[LinkPortDown].ignore = 0xffff;
  peer.ports[LinkPortUp].latency = up_latency;
  peer.ports[LinkPortUp].valid = true;
  peer.ports[LinkPortDown].latency = static_cast<unsigned>(pick(24));
  peer.ports[LinkPortDown].valid = chance(80);

  write_reg(RegLinkBase + RegLinkEchoInterval, 256 + static_cast<uint32_t>(pick(400)));
  write_reg(RegLinkBase + RegLinkEchoCount, 1 + static_cast<uint32_t>(pick(4)));
  write_reg(RegLinkBase + RegLinkBeaconTimeout, 3000 + static_cast<uint32_t>(pick(3000)));
  write_reg(RegLinkBase + RegLinkTrigLatency, LLinkMin + static_cast<uint32_t>(pick(300)));
  const uint32_t interval = chance(30) ? 0 : 256 + static_cast<uint32_t>(pick(500));
  write_reg(RegLinkBase + RegLinkBeaconInterval, interval);
  write_reg(RegTriggerBase + RegTrigSource, source_);
  load_programs();
  printf("random_link: %s, hop %u, latencies %u and %u, hold %u, source lines 0x%x\n",
         follower_ ? "follower" : "master", hop, up_latency, peer.latency, peer.hold, source_);
  if (follower_) write_reg(RegLinkBase + RegLinkCtrl, chance(50) ? 3 : 1);
}

// Lets the follower measure and align before traffic starts.
bool RandomLink::lock() {
  LinkPeer& peer = bench_.link;
  peer.master = true;
  peer.interval = 256 + static_cast<uint32_t>(pick(700));
  peer.time_offset = static_cast<int64_t>(pick(uint64_t{1} << 40));
  peer.next_beacon = bench_.cycle() + 1;
  peer.seq = static_cast<unsigned>(pick(256));
  const uint64_t limit = bench_.cycle() + LockLimit;
  while (!bench_.stopped() && bench_.cycle() < limit) {
    bench_.run(100);
    if (bench_.model.link_state() == LinkLocked) {
      ++locks_;
      return true;
    }
  }
  return false;
}

// =============================================================================
// Traffic
// =============================================================================

void RandomLink::peer_traffic(uint64_t from) {
  LinkPeer& peer = bench_.link;
  uint64_t at = from;
  const int count = static_cast<int>(pick(6));
  for (int index = 0; index < count; ++index) {
    at += 6 + pick(60);
    PeerFrame frame;
    frame.frame.type = FrameTrigger;
    unsigned seq = peer.seq;
    if (chance(5)) {
      seq = (seq + 1 + static_cast<unsigned>(pick(3))) & 0xff;
      ++gaps_;
    }
    peer.seq = (seq + 1) & 0xff;
    const uint64_t arrival_time = bench_.model.time_of_cycle(at);
    int64_t margin = LLinkDeliver + static_cast<int64_t>(pick(400));
    if (chance(8)) {
      margin = LLinkDeliver - 1 - static_cast<int64_t>(pick(20));
      ++late_;
    }
    frame.frame.field = (arrival_time + static_cast<uint64_t>(margin)) & TimeMask;
    frame.frame.payload = static_cast<unsigned>(1 + pick(15)) | (seq << 8);
    if (chance(4)) {
      frame.bad_crc = true;
      ++corrupted_;
    } else if (chance(3)) {
      frame.flip_word = static_cast<unsigned>(pick(LinkFrameWords));
      frame.flip_mask = static_cast<uint16_t>(1u << pick(16));
      ++corrupted_;
    }
    peer.send(LinkPortUp, frame, at);
    ++triggers_sent_;
  }
}

void RandomLink::master_traffic(uint64_t from) {
  const int count = static_cast<int>(pick(5));
  uint64_t at = from;
  for (int index = 0; index < count; ++index) {
    at += 2 + pick(30);
    bench_.trigger_pulse(static_cast<int>(pick(NumTriggers)), at, 1 + pick(4));
    ++edges_;
  }
  if (chance(40)) {
    write_reg(RegLinkBase + RegLinkTrigger, static_cast<uint32_t>(pick(16)));
    ++edges_;
  }
}

void RandomLink::host_traffic() {
  const uint32_t reads[] = {RegLinkStatus, RegLinkDelay, RegLinkRxLatency, RegLinkDrops,
                            RegLinkCrcErrors, RegLinkCtrl, RegLinkTrim};
  for (int index = 0; index < 3; ++index) {
    read_reg(RegLinkBase + reads[pick(sizeof reads / sizeof reads[0])]);
  }
  read_reg(RegTriggerBase + RegTrigBroken);
  if (chance(50)) write_reg(RegTriggerBase + RegTrigBroken, 0xf);
  if (chance(20)) write_reg(RegLinkBase + RegLinkDrops, 0);
  if (chance(10)) write_reg(RegLinkBase + RegLinkCrcErrors, 0);
  if (chance(10)) write_reg(RegLinkBase + RegLinkTrim, static_cast<uint32_t>(pick(256)));
  if (chance(5)) write_reg(RegTriggerBase + RegTrigSource, static_cast<uint32_t>(pick(16)));
  if (chance(5)) write_reg(RegLinkBase + RegLinkTrigLatency, static_cast<uint32_t>(pick(40)));
}

void RandomLink::round() {
  LinkPeer& peer = bench_.link;
  const uint64_t from = bench_.cycle() + 20;

  // channels waiting on the lines
  unsigned idle = 0;
  for (int channel = 0; channel < NumChannels; ++channel) {
    const unsigned state = bench_.model.state(channel);
    if (!bench_.model.busy(channel) && state != ChPrimed) idle |= 1u << channel;
  }
  const unsigned mask = idle & static_cast<unsigned>(pick(256));
  if (mask != 0 && chance(70)) {
    write_reg(RegTimebaseBase + RegStartCmd, mask);
    ++starts_;
  }

  if (follower_) {
    peer_traffic(from);
  } else {
    master_traffic(from);
  }

  // requests on DOWN
  uint64_t at = from;
  for (int count = static_cast<int>(pick(3)); count > 0; --count) {
    at += 6 + pick(100);
    PeerFrame request;
    request.frame.type = FrameEchoReq;
    request.frame.field = pick(256);
    if (chance(5)) request.bad_crc = true;
    peer.send(LinkPortDown, request, at);
    ++requests_;
  }

  host_traffic();

  // rare disturbances of a follower
  if (follower_ && chance(6)) {
    write_reg(RegLinkBase + RegLinkCmd, 1);
    ++restarts_;
  }
  if (follower_ && chance(5)) {
    peer.ports[LinkPortUp].valid = false;
    bench_.run(50 + pick(200));
    peer.ports[LinkPortUp].valid = true;
    ++valid_drops_;
  }

  while (bench_.cycle() < from + RoundCycles && !bench_.stopped()) bench_.step();
  bench_.drain_log();
}

int RandomLink::run() {
  bench_.power_up();
  setup();
  if (follower_ && !lock()) {
    bench_.fail("random_link: the follower did not lock within " + std::to_string(LockLimit) +
                " cycles");
  }
  if (!follower_) {
    write_reg(RegLinkBase + RegLinkBeaconInterval, 256 + static_cast<uint32_t>(pick(500)));
  }
  for (int index = 0; index < Rounds && !bench_.stopped(); ++index) {
    round();
    if (follower_ && bench_.model.link_state() != LinkLocked && chance(50)) lock();
  }
  bench_.wait_idle();
  bench_.run(3000);
  bench_.drain_log();
  printf("random_link: %llu triggers sent (%llu late, %llu gaps, %llu corrupted), %llu master "
         "edges, %llu DOWN requests, %llu restarts, %llu valid drops, %llu STARTs, %llu locks\n",
         static_cast<unsigned long long>(triggers_sent_), static_cast<unsigned long long>(late_),
         static_cast<unsigned long long>(gaps_), static_cast<unsigned long long>(corrupted_),
         static_cast<unsigned long long>(edges_), static_cast<unsigned long long>(requests_),
         static_cast<unsigned long long>(restarts_),
         static_cast<unsigned long long>(valid_drops_), static_cast<unsigned long long>(starts_),
         static_cast<unsigned long long>(locks_));
  return bench_.failed() ? 1 : 0;
}

}  // namespace

int run_random_link(Bench* bench) {
  RandomLink test(bench);
  return test.run();
}

}  // namespace kq
