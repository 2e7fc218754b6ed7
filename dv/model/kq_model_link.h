// =============================================================================
// kq_model_link.h : chip link state of the reference model
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "kq_isa.h"

namespace kq {

struct LinkFrame {
  unsigned type = 0;
  uint64_t field = 0;  // 48 bits
  unsigned payload = 0;
};

// A frame waiting in a transmit queue from its ready cycle
struct LinkQueued {
  LinkFrame frame;
  uint64_t ready = 0;
};

// A frame whose start word arrived in cycle arrival
struct LinkReceived {
  LinkFrame frame;
  bool crc_good = false;
  uint64_t arrival = 0;
  unsigned latency = 0;    // receive latency presented in the arrival cycle
  uint64_t echo_count = 0;  // cycles since the last ECHO_REQ left, saturating
};

struct LinkPort {
  // receiver
  uint16_t words[LinkFrameWords] = {};
  int word_count = 0;  // words of the frame taken so far, 0 outside a frame
  uint64_t start_cycle = 0;
  unsigned start_latency = 0;
  bool valid_before = false;
  unsigned latency = 0;  // presented in the current cycle
  bool valid = false;
  uint16_t rx_word = 0;
  std::deque<LinkReceived> received;  // waiting for their event cycle
  std::deque<std::pair<uint64_t, bool>> valid_events;
  bool valid_seen = false;  // valid as the link core sees it
  std::deque<bool> valid_history;

  // transmitter
  uint16_t tx_word = 0;
  uint16_t sending[LinkFrameWords] = {};
  int send_left = 0;
  bool last_trigger = false;
  std::deque<LinkQueued> triggers;  // TRIGGER frames, oldest first
  bool reply_waiting = false;
  LinkFrame reply;
  uint64_t reply_arrival = 0;
  bool request_waiting = false;
  LinkFrame request;
  std::deque<LinkQueued> requests_pushed;  // handed over, not yet ready
  uint64_t trigger_until = 0;  // last cycle of a TRIGGER on the line
  bool trigger_on_line = false;
  bool beacon_waiting = false;
  unsigned next_seq = 0;  // sequence number a BEACON announces
  bool beacon_seq_expected = false;  // a BEACON announces the follower's expected number
  uint64_t last_request_sent = 0;
  bool request_sent = false;
  uint32_t crc_errors = 0;
};

struct LinkEvent {
  uint64_t target = 0;
  unsigned lines = 0;
};

struct LinkEdge {
  uint64_t cycle = 0;  // link edge E
  unsigned lines = 0;
  uint64_t target = 0;
};

struct LinkResult {
  unsigned rtt = 0;
  unsigned up = 0;
  unsigned down = 0;
  bool operator==(const LinkResult& other) const {
    return rtt == other.rtt && up == other.up && down == other.down;
  }
  bool operator!=(const LinkResult& other) const { return !(*this == other); }
};

struct LinkModel {
  // registers
  bool follower = false;
  bool stop = false;
  unsigned trim = 0;
  uint32_t trig_latency = LinkTrigLatencyReset;
  uint32_t beacon_interval = 0;
  uint32_t beacon_timeout = LinkBeaconTimeoutReset;
  uint32_t echo_interval = LinkEchoIntervalReset;
  uint32_t echo_count_needed = LinkEchoCountReset;
  uint32_t drops = 0;
  unsigned delay = 0;
  unsigned delay_rtt = 0;
  unsigned delay_up = 0;
  unsigned delay_down = 0;
  bool odd = false;

  // follower state
  unsigned state = LinkDown;
  uint64_t echo_base = 0;
  uint64_t echo_write = 0;
  uint64_t beacon_base = 0;
  uint64_t beacon_write = 0;
  uint64_t locked_since = 0;
  uint64_t last_beacon = 0;
  unsigned echo_seq = 0;
  bool outstanding = false;
  unsigned outstanding_seq = 0;
  unsigned equal_count = 0;
  bool have_previous = false;
  LinkResult previous;
  LinkResult taken;
  unsigned trig_seq = 0;  // next number on a master, expected number on a follower

  // alignment
  bool load_pending = false;
  uint64_t load_cycle = 0;
  uint64_t load_time = 0;
  unsigned load_seq = 0;
  bool load_now = false;  // the time base takes load_time at the end of this cycle
  bool load_now_lock = false;  // taken, LOCKED from lock_at
  bool load_locks = true;       // false once the follower left ALIGNING late
  uint64_t lock_at = 0;
  uint64_t time_before = 0;     // time base of the previous cycle
  std::vector<uint64_t> loads_taken;

  // triggers
  std::array<LinkPort, NumLinkPorts> ports;
  std::vector<LinkEvent> events;
  std::deque<LinkEdge> edges;
  std::deque<LinkQueued> replies;  // ECHO_RSP frames before their ready cycle
  unsigned command_lines = 0;
  unsigned fire = 0;  // lines fired as edges in this cycle
  std::deque<uint64_t> stops;  // cycles in which busy channels stop

  // trigger line source and broken marks
  unsigned source = 0;
  unsigned broken = 0;
  std::array<uint64_t, NumTriggers> broken_from{};

  // STATUS of recent cycles, for reads that see a change one cycle late
  std::deque<uint32_t> status_history;

  // The sequence number a follower reads is free from the change to
  // follower until it has been LOCKED for as long as the history reaches.
  bool seq_free = false;
  uint64_t seq_free_until = 0;
};

}  // namespace kq
