// =============================================================================
// kq_link_peer.h : link neighbours of the chip and its transmit monitor
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "kq_model.h"
#include "kq_ports.h"

namespace kq {

// A frame seen on a transmit port of the chip
struct SeenFrame {
  LinkFrame frame;
  bool crc_good = false;
  uint64_t cycle = 0;
  uint64_t time = 0;  // chip time base in the start cycle
};

// A frame that a test sends to the chip
struct PeerFrame {
  LinkFrame frame;
  bool bad_crc = false;
  unsigned flip_word = 0;
  uint16_t flip_mask = 0;
  int cut_after = -1;  // valid drops after this many words
};

class LinkPeer {
 public:
  // receive side of the chip, one per port
  struct Port {
    bool valid = false;
    unsigned latency = 0;
    std::map<uint64_t, uint16_t> words;  // words on the chip's receive port by cycle
    std::map<uint64_t, bool> valid_low;  // cycles in which valid is forced low
    uint64_t free_from = 0;              // first cycle after the last scheduled frame

    // monitor of the chip's transmit port
    uint16_t seen_words[LinkFrameWords] = {};
    int seen_count = 0;
    uint64_t seen_cycle = 0;
    uint64_t seen_time = 0;
    std::deque<SeenFrame> seen;
    unsigned ignore = 0;  // frame types the monitor does not keep, one bit per type
  };

  // Sends a frame whose start word is on the chip's receive port in cycle
  // first or the first free cycle after it. Returns that cycle.
  uint64_t send(int port, const PeerFrame& frame, uint64_t first);
  void send_word(int port, uint16_t word, uint64_t cycle);

  void drive(uint64_t cycle, Inputs* in);
  void observe(uint64_t cycle, uint64_t time, const Outputs& out);
  void clear();

  Port ports[NumLinkPorts];

  // upstream chip answering ECHO_REQ frames on the UP port
  bool respond = false;
  unsigned out_delay = 20;  // chip UP transmit to the peer's receiver
  unsigned in_delay = 20;   // peer transmit to the chip UP receive port
  unsigned hold = 0;
  unsigned latency = 0;  // latency the peer reports in its replies
  uint64_t replies = 0;

  // upstream master sending BEACONs
  bool master = false;
  uint32_t interval = 0;
  int64_t time_offset = 0;  // peer time base minus the chip cycle count
  uint64_t next_beacon = 0;  // departure cycle of the next BEACON
  unsigned seq = 0;          // next trigger sequence number of the peer
  int beacon_skew = 0;       // added to the field of every BEACON
  uint64_t beacons = 0;

  uint64_t peer_time(uint64_t cycle) const {
    return (cycle + static_cast<uint64_t>(time_offset)) & TimeMask;
  }

 private:
  void answer(uint64_t cycle, unsigned echo_seq);
};

}  // namespace kq
