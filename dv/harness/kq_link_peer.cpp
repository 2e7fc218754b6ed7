// =============================================================================
// kq_link_peer.cpp : link neighbours of the chip and its transmit monitor
// =============================================================================

#include "kq_link_peer.h"

#include <algorithm>

namespace kq {

namespace {

void peer_words(const PeerFrame& peer, uint16_t words[LinkFrameWords]) {
  const LinkFrame& frame = peer.frame;
  words[0] = static_cast<uint16_t>((LinkStartMark << 4) | (frame.type & 0xf));
  words[1] = static_cast<uint16_t>(frame.field >> 32);
  words[2] = static_cast<uint16_t>(frame.field >> 16);
  words[3] = static_cast<uint16_t>(frame.field);
  words[4] = static_cast<uint16_t>(frame.payload);
  words[5] = link_crc(words, LinkFrameWords - 1);
  if (peer.bad_crc) words[5] ^= 0x0001;
  if (peer.flip_word < LinkFrameWords) words[peer.flip_word] ^= peer.flip_mask;
}

}  // namespace

// =============================================================================
// Sending
// =============================================================================

uint64_t LinkPeer::send(int port, const PeerFrame& frame, uint64_t first) {
  Port& state = ports[port];
  uint16_t words[LinkFrameWords];
  peer_words(frame, words);
  uint64_t start = first;
  for (bool moved = true; moved;) {
    moved = false;
    const auto busy = state.words.lower_bound(start);
    if (busy != state.words.end() && busy->first < start + LinkFrameWords) {
      start = busy->first + 1;
      moved = true;
    }
  }
  for (int index = 0; index < LinkFrameWords; ++index) {
    if (frame.cut_after >= 0 && index >= frame.cut_after) {
      state.valid_low[start + index] = true;
    }
    state.words[start + index] = words[index];
  }
  state.free_from = std::max(state.free_from, start + LinkFrameWords);
  return start;
}

void LinkPeer::send_word(int port, uint16_t word, uint64_t cycle) {
  Port& state = ports[port];
  state.words[cycle] = word;
  state.free_from = std::max(state.free_from, cycle + 1);
}

// Replies leave the peer hold cycles after the request arrived, or later
// when the line is busy, and then carry the hold actually spent.
void LinkPeer::answer(uint64_t cycle, unsigned echo_seq) {
  const uint64_t arrival = cycle + out_delay;
  const uint64_t wanted = arrival + hold + in_delay;
  PeerFrame reply;
  reply.frame.type = FrameEchoRsp;
  reply.frame.field = (echo_seq & 0xff) | ((latency & 0xff) << 8);
  reply.frame.payload = hold & 0xffff;
  const uint64_t start = send(LinkPortUp, reply, wanted);
  const uint64_t spent = std::min<uint64_t>(start - in_delay - arrival, 0xffff);
  if (spent != hold) {
    // the line was busy, so the reply carries the hold it really spent
    reply.frame.payload = static_cast<unsigned>(spent);
    uint16_t words[LinkFrameWords];
    peer_words(reply, words);
    for (int index = 0; index < LinkFrameWords; ++index) {
      ports[LinkPortUp].words[start + index] = words[index];
    }
  }
  ++replies;
}

void LinkPeer::drive(uint64_t cycle, Inputs* in) {
  // beacons of an upstream master
  if (master && interval != 0 && cycle >= next_beacon) {
    PeerFrame beacon;
    beacon.frame.type = FrameBeacon;
    beacon.frame.payload = (seq & 0xff) << 8;
    const uint64_t start = send(LinkPortUp, beacon, next_beacon + in_delay);
    // the field is the time at which the start word really left
    const uint64_t skew = static_cast<uint64_t>(beacon_skew);
    beacon.frame.field = (peer_time(start - in_delay) + skew) & TimeMask;
    uint16_t words[LinkFrameWords];
    peer_words(beacon, words);
    for (int index = 0; index < LinkFrameWords; ++index) {
      ports[LinkPortUp].words[start + index] = words[index];
    }
    next_beacon += interval;
    ++beacons;
  }
  for (int port = 0; port < NumLinkPorts; ++port) {
    Port& state = ports[port];
    in->link_rx_latency[port] = state.latency;
    in->link_rx_valid[port] = state.valid && !state.valid_low.count(cycle);
    const auto word = state.words.find(cycle);
    in->link_rx[port] = word == state.words.end() ? 0 : word->second;
    state.words.erase(state.words.begin(), state.words.upper_bound(cycle));
    state.valid_low.erase(state.valid_low.begin(), state.valid_low.upper_bound(cycle));
  }
}

// =============================================================================
// Monitor
// =============================================================================

void LinkPeer::observe(uint64_t cycle, uint64_t time, const Outputs& out) {
  for (int port = 0; port < NumLinkPorts; ++port) {
    Port& state = ports[port];
    const uint16_t word = out.link_tx[port];
    if (state.seen_count == 0) {
      if ((word >> 4) != LinkStartMark) continue;
      state.seen_cycle = cycle;
      state.seen_time = time;
    }
    state.seen_words[state.seen_count++] = word;
    if (state.seen_count < LinkFrameWords) continue;
    state.seen_count = 0;

    SeenFrame frame;
    frame.frame.type = state.seen_words[0] & 0xf;
    frame.frame.field = (uint64_t{state.seen_words[1]} << 32) |
                        (uint64_t{state.seen_words[2]} << 16) | state.seen_words[3];
    frame.frame.payload = state.seen_words[4];
    frame.crc_good = link_crc(state.seen_words, LinkFrameWords - 1) == state.seen_words[5];
    frame.cycle = state.seen_cycle;
    frame.time = state.seen_time;
    if (port == LinkPortUp && respond && frame.crc_good && frame.frame.type == FrameEchoReq) {
      answer(frame.cycle, static_cast<unsigned>(frame.frame.field & 0xff));
    }
    if (!((state.ignore >> frame.frame.type) & 1)) state.seen.push_back(frame);
  }
}

void LinkPeer::clear() {
  for (Port& state : ports) {
    state.words.clear();
    state.valid_low.clear();
    state.seen_count = 0;
    state.seen.clear();
  }
}

}  // namespace kq
