// =============================================================================
// kq_model_link.cpp : chip link, its registers and the trigger marks
// =============================================================================

#include <algorithm>

#include "kq_model.h"

namespace kq {

namespace {

constexpr uint64_t SeqMask = 0xff;
constexpr uint32_t CounterMax = 0xffff;
constexpr unsigned FollowerTxFlag = 0x8000;
constexpr unsigned HoldSaturatedFlag = 0x100;
constexpr size_t StatusHistory = 3;

unsigned lock_rank(unsigned code) {
  switch (code) {
    case ErrLinkRxLost:
      return 0;
    case ErrLinkRtt:
      return 1;
    case ErrLinkBeacon:
      return 2;
    default:
      return 3;
  }
}

int64_t signed48(uint64_t value) { return sign_extend(value & TimeMask, 48); }

void frame_words(const LinkFrame& frame, uint16_t words[LinkFrameWords]) {
  words[0] = static_cast<uint16_t>((LinkStartMark << 4) | (frame.type & 0xf));
  words[1] = static_cast<uint16_t>(frame.field >> 32);
  words[2] = static_cast<uint16_t>(frame.field >> 16);
  words[3] = static_cast<uint16_t>(frame.field);
  words[4] = static_cast<uint16_t>(frame.payload);
  words[5] = link_crc(words, LinkFrameWords - 1);
}

}  // namespace

// =============================================================================
// Receive ports
// =============================================================================

// The first cycle after rst_n rises still shows reset outputs, but its
// inputs are registered, so they are taken here.
void Model::link_input(int port_index, uint16_t word, bool valid, unsigned latency) {
  LinkPort& port = link_.ports[port_index];
  port.latency = latency & 0xff;
  port.rx_word = word;
  if (valid != port.valid_before) port.valid_events.push_back({cycle_ + LLinkValid, valid});
  port.valid_before = valid;

  // A frame that valid cuts is discarded.
  if (!valid) {
    port.word_count = 0;
    return;
  }
  if (port.word_count == 0) {
    if ((word >> 4) != LinkStartMark) return;
    port.start_cycle = cycle_;
    port.start_latency = port.latency;
  }
  port.words[port.word_count++] = word;
  if (port.word_count < LinkFrameWords) return;
  port.word_count = 0;

  LinkReceived frame;
  frame.frame.type = port.words[0] & 0xf;
  frame.frame.field = (uint64_t{port.words[1]} << 32) | (uint64_t{port.words[2]} << 16) |
                      port.words[3];
  frame.frame.payload = port.words[4];
  frame.crc_good = link_crc(port.words, LinkFrameWords - 1) == port.words[5];
  frame.arrival = port.start_cycle;
  frame.latency = port.start_latency;
  const LinkPort& up = link_.ports[LinkPortUp];
  frame.echo_count = up.request_sent
                         ? std::min<uint64_t>(port.start_cycle - up.last_request_sent, LinkHoldMax)
                         : LinkHoldMax;
  port.received.push_back(frame);

  // The DOWN port answers requests itself, whatever the role.
  if (port_index == LinkPortDown && frame.crc_good && frame.frame.type == FrameEchoReq) {
    LinkQueued reply;
    reply.frame.type = FrameEchoRsp;
    reply.frame.field = frame.frame.field & SeqMask;
    reply.ready = frame.arrival + LLinkEcho;
    link_.replies.push_back(reply);
  }
}

// =============================================================================
// Cycle
// =============================================================================

// Staged counter increments of the previous cycle, ahead of the register
// writes, so a clear and an increment in one cycle leave one count.
void Model::link_counters() {
  link_.drops = static_cast<uint32_t>(
      std::min<uint64_t>(uint64_t{link_.drops} + link_drops_add_, 0xffffffffu));
  for (int port = 0; port < NumLinkPorts; ++port) {
    LinkPort& state = link_.ports[port];
    state.crc_errors = std::min<uint32_t>(state.crc_errors + link_crc_add_[port], CounterMax);
    link_crc_add_[port] = 0;
  }
  link_drops_add_ = 0;
}

void Model::link_begin() {
  link_lock_logged_ = false;
  link_.fire = 0;
  if (link_.follower && link_.state == LinkAligning && link_.load_now_lock &&
      cycle_ == link_.lock_at) {
    link_.load_now_lock = false;
    link_.state = LinkLocked;
    link_.locked_since = cycle_;
    link_.last_beacon = cycle_;
    link_.trig_seq = link_.load_seq;
    link_.ports[LinkPortDown].beacon_seq_expected = true;
    if (link_.seq_free) {
      link_.seq_free = false;
      link_.seq_free_until = cycle_ + StatusHistory;
    }
    cover("link_locked");
  }

  // An entry is free from the cycle in which it fires.
  link_fire();
  link_valid_events();

  // The timeout acts on the UP frame of its cycle, unless that frame is a
  // good BEACON, which still counts as received in time.
  const bool beacon_due = link_beacon_due();
  if (!beacon_due) link_beacon_timeout();
  link_frame_events();
  if (beacon_due) link_beacon_timeout();

  link_master_edges();
  link_alignment();

  // stop on lock loss
  while (!link_.stops.empty() && link_.stops.front() <= cycle_) {
    if (link_.stops.front() == cycle_) {
      for (int channel = 0; channel < NumChannels; ++channel) {
        if (busy(channel)) {
          channels_[channel].stopping = true;
          cover("link_stop_busy");
        }
      }
    }
    link_.stops.pop_front();
  }

  link_pushes();
  for (int port = 0; port < NumLinkPorts; ++port) link_transmit(port);
}

// =============================================================================
// Receive valid and frames
// =============================================================================

void Model::link_valid_events() {
  for (int index = 0; index < NumLinkPorts; ++index) {
    LinkPort& port = link_.ports[index];
    while (!port.valid_events.empty() && port.valid_events.front().first <= cycle_) {
      const bool valid = port.valid_events.front().second;
      port.valid_events.pop_front();
      port.valid_seen = valid;
      if (index != LinkPortUp || !link_.follower) continue;
      if (valid && link_.state == LinkDown) {
        link_enter_measuring(0);
        cover("link_valid_rise");
      } else if (!valid && link_.state != LinkDown) {
        const bool was_locked = link_.state == LinkLocked;
        link_lock_event(ErrLinkRxLost, 0);
        if (was_locked) link_leave_locked(true);
        link_withdraw_load();
        link_.state = LinkDown;
      }
    }
  }
}

bool Model::link_beacon_due() const {
  for (const LinkReceived& frame : link_.ports[LinkPortUp].received) {
    if (frame.arrival + LLinkCheck == cycle_) {
      return frame.crc_good && frame.frame.type == FrameBeacon;
    }
  }
  return false;
}

void Model::link_beacon_timeout() {
  if (link_.follower && link_.state == LinkLocked &&
      cycle_ - std::max(link_.last_beacon, link_.locked_since) >= link_.beacon_timeout) {
    link_lock_event(ErrLinkTimeout, 0);
    link_leave_locked(true);
    link_enter_measuring(0);
  }
}

void Model::link_frame_events() {
  for (int index = 0; index < NumLinkPorts; ++index) {
    LinkPort& port = link_.ports[index];
    while (!port.received.empty() && port.received.front().arrival + LLinkCheck <= cycle_) {
      const LinkReceived frame = port.received.front();
      port.received.pop_front();
      if (frame.arrival + LLinkCheck != cycle_) continue;

      // The UP port of a master is not used.
      if (index == LinkPortUp && !link_.follower) continue;
      const unsigned lane = index == LinkPortUp ? LinkLaneUpRx : LinkLaneDownRx;
      if (!frame.crc_good) {
        ++link_crc_add_[index];
        link_log(lane, ErrLinkCrc, static_cast<unsigned>(index));
        cover(index == LinkPortUp ? "link_crc_up" : "link_crc_down");
        continue;
      }
      if (index == LinkPortDown) {
        if (frame.frame.type != FrameEchoReq) {
          link_log(lane, ErrLinkFrame, frame.frame.type | 0x100);
        } else {
          cover("link_echo_req_down");
        }
        continue;
      }
      link_up_frame(frame);
    }
  }
}

void Model::link_up_frame(const LinkReceived& frame) {
  switch (frame.frame.type) {
    case FrameEchoRsp:
      link_echo_reply(frame);
      return;
    case FrameBeacon:
      link_beacon(frame);
      return;
    case FrameTrigger:
      link_trigger(frame);
      return;
    default:
      link_log(LinkLaneUpRx, ErrLinkFrame, frame.frame.type);
      return;
  }
}

// =============================================================================
// Echo and delay
// =============================================================================

void Model::link_echo_reply(const LinkReceived& frame) {
  const unsigned seq = static_cast<unsigned>(frame.frame.field & SeqMask);
  const unsigned down = static_cast<unsigned>((frame.frame.field >> 8) & 0xff);
  const unsigned hold = frame.frame.payload & 0xffff;
  const int64_t rtt = static_cast<int64_t>(frame.echo_count) - hold;
  const bool saturated = hold >= LinkHoldMax;
  if (!link_.outstanding || seq != link_.outstanding_seq || saturated ||
      frame.echo_count >= LinkHoldMax ||
      rtt < static_cast<int64_t>(frame.latency + down)) {
    link_log(LinkLaneUpRx, ErrLinkEcho, seq | (saturated ? HoldSaturatedFlag : 0));
    return;
  }
  link_.outstanding = false;
  const LinkResult result{static_cast<unsigned>(rtt) & 0xffff, frame.latency, down};
  cover("link_echo_result");

  switch (link_.state) {
    case LinkMeasuring: {
      link_.equal_count =
          link_.have_previous && result == link_.previous ? link_.equal_count + 1 : 1;
      link_.previous = result;
      link_.have_previous = true;
      if (link_.equal_count < std::max<uint32_t>(link_.echo_count_needed, 1)) return;
      const int64_t difference = int64_t{result.rtt} - result.up - result.down;
      const int64_t trim = sign_extend(link_.trim, 8);
      link_.delay = static_cast<unsigned>((difference / 2 + result.up + trim) & 0xffff);
      link_.odd = (difference & 1) != 0;
      link_.delay_rtt = result.rtt;
      link_.delay_up = result.up;
      link_.delay_down = result.down;
      link_.taken = result;
      link_.state = LinkAligning;
      cover(link_.odd ? "link_delay_odd" : "link_delay_even");
      if (link_.trim != 0) cover("link_delay_trim");
      return;
    }
    case LinkAligning:
    case LinkLocked:
      if (result == link_.taken) return;
      link_lock_event(ErrLinkRtt, result.rtt);
      if (link_.state == LinkLocked) link_leave_locked(true);
      link_enter_measuring(1);
      link_.previous = result;
      link_.have_previous = true;
      return;
    default:
      return;
  }
}

void Model::link_enter_measuring(unsigned result_count) {
  link_withdraw_load();
  link_.state = LinkMeasuring;
  link_.echo_base = std::max(cycle_, link_.echo_write);
  link_.equal_count = result_count;
}

// A request made in L - 2 or earlier is withdrawn. A later one still reaches
// the time base, which may load without locking the follower.
void Model::link_withdraw_load() {
  if (!link_.load_pending) return;
  if (cycle_ + 2 <= link_.load_cycle) {
    link_.load_pending = false;
  } else {
    link_.load_locks = false;
  }
}

// =============================================================================
// Alignment and lock
// =============================================================================

void Model::link_beacon(const LinkReceived& frame) {
  const uint64_t sent = frame.frame.field & TimeMask;
  const unsigned seq = (frame.frame.payload >> 8) & SeqMask;
  if (link_.state == LinkAligning) {
    if (link_.load_pending || link_.load_now_lock || !link_.events.empty()) {
      cover("link_align_queue_busy");
      return;
    }
    link_.load_pending = true;
    link_.load_cycle = frame.arrival + LLinkLoad;
    link_.load_time = (sent + link_.delay + LLinkLoad + 1) & TimeMask;
    link_.load_seq = seq;
    return;
  }
  if (link_.state != LinkLocked) return;

  const uint64_t arrival_time = (link_.time_before - (LLinkCheck - 1)) & TimeMask;
  const uint64_t expected = (sent + link_.delay) & TimeMask;
  if (arrival_time != expected) {
    link_lock_event(ErrLinkBeacon, static_cast<unsigned>((arrival_time - expected) & 0xffff));
    link_leave_locked(true);
    link_enter_measuring(0);
    return;
  }
  link_.last_beacon = cycle_;
  cover("link_beacon_checked");
  if (seq != link_.trig_seq) {
    link_log(LinkLaneGap, ErrLinkGap, link_.trig_seq | (seq << 8));
    link_mark_broken();
    link_.trig_seq = seq;
    cover("link_gap_beacon");
  }
}

// The load is judged in cycle L from the state of the chip in that cycle.
void Model::link_alignment() {
  if (!link_.load_pending || cycle_ != link_.load_cycle) return;
  link_.load_pending = false;
  const bool locks = link_.load_locks && link_.follower && link_.state == LinkAligning;
  link_.load_locks = true;
  bool idle = true;
  for (int channel = 0; channel < NumChannels; ++channel) idle &= !busy(channel);
  for (int input = 0; input < NumInputs; ++input) idle &= !inputs_[input].window.active;
  if (!idle) {
    cover("link_load_refused");
    return;
  }
  link_.load_now = true;
  link_.load_now_lock = locks;
  link_.lock_at = cycle_ + 1;
  if (!locks) cover("link_load_without_lock");
  link_.loads_taken.push_back(cycle_);
  if (link_.loads_taken.size() > 4) link_.loads_taken.erase(link_.loads_taken.begin());
  cover("link_load_taken");
}

bool Model::start_meets_load(uint64_t accept_cycle) const {
  for (uint64_t load : link_.loads_taken) {
    if (load == accept_cycle + 1 || load == accept_cycle + 2) return true;
  }
  return false;
}

void Model::link_lock_event(unsigned code, unsigned detail) {
  if (link_lock_logged_) {
    // one record per cycle, the first in rank order
    for (auto record = log_events_.rbegin(); record != log_events_.rend(); ++record) {
      if (record->lane != LinkLaneBase + LinkLaneLock) continue;
      if (lock_rank(code) < lock_rank(record->code)) {
        record->code = code;
        record->detail = detail & 0xffff;
      }
      return;
    }
    return;
  }
  link_lock_logged_ = true;
  link_log(LinkLaneLock, code, detail);
  cover(code == ErrLinkRxLost  ? "link_lost_rx"
        : code == ErrLinkRtt   ? "link_lost_rtt"
        : code == ErrLinkBeacon ? "link_lost_beacon"
                                : "link_lost_timeout");
}

void Model::link_leave_locked(bool logged) {
  link_mark_broken();
  link_.ports[LinkPortDown].beacon_waiting = false;
  if (logged && link_.stop) {
    link_log(LinkLaneStop, ErrLinkStop, 0);
    link_.stops.push_back(cycle_ + LLinkStop);
  }
}

void Model::link_mark_broken() {
  for (unsigned line = 0; line < NumTriggers; ++line) {
    if (!((link_.source >> line) & 1) || ((link_.broken >> line) & 1)) continue;
    link_.broken |= 1u << line;
    link_.broken_from[line] = cycle_ + LLinkBreak;
  }
  cover("link_mark_broken");
}

void Model::link_restart() {
  const bool was_locked = link_.state == LinkLocked;
  if (was_locked) link_mark_broken();
  link_.ports[LinkPortDown].beacon_waiting = false;
  if (link_.ports[LinkPortUp].valid_seen) {
    link_enter_measuring(0);
  } else {
    link_withdraw_load();
    link_.state = LinkDown;
    link_.equal_count = 0;
  }
  cover("link_restart");
}

// =============================================================================
// Triggers
// =============================================================================

void Model::link_trigger(const LinkReceived& frame) {
  const uint64_t target = frame.frame.field & TimeMask;
  const unsigned lines = frame.frame.payload & 0xf;
  const unsigned seq = (frame.frame.payload >> 8) & SeqMask;
  const unsigned detail = seq | (lines << 8);
  if (link_.state != LinkLocked) {
    link_log(LinkLaneDrop, ErrLinkUnlocked, detail);
    ++link_drops_add_;
    link_mark_broken();
    return;
  }
  if (seq != link_.trig_seq) {
    link_log(LinkLaneGap, ErrLinkGap, link_.trig_seq | (seq << 8));
    link_mark_broken();
    cover("link_gap_trigger");
  }
  link_.trig_seq = (seq + 1) & SeqMask;

  // forward
  LinkPort& down = link_.ports[LinkPortDown];
  if (link_trigger_count() >= static_cast<size_t>(LinkTrigQueueDepth)) {
    link_log(LinkLaneTx, ErrLinkTxFull, detail | FollowerTxFlag);
    ++link_drops_add_;
    cover("link_tx_full_follower");
  } else {
    down.triggers.push_back({frame.frame, frame.arrival + LLinkFwd});
  }

  // delivery
  const uint64_t arrival_time = (link_.time_before - (LLinkCheck - 1)) & TimeMask;
  const int64_t margin = signed48(target - arrival_time);
  if (margin < LLinkDeliver) {
    link_log(LinkLaneDrop, ErrLinkLate, detail);
    ++link_drops_add_;
    link_mark_broken();
    return;
  }
  if (margin == LLinkDeliver) cover("link_deliver_last");
  if (link_.events.size() >= static_cast<size_t>(LinkEventDepth)) {
    link_log(LinkLaneDrop, ErrLinkEventFull, detail);
    ++link_drops_add_;
    link_mark_broken();
    return;
  }
  link_.events.push_back({target, lines});
}

// Link edges of the master, accepted or dropped L_LINK_EDGE cycles later
void Model::link_master_edges() {
  if (!link_.follower) {
    unsigned lines = link_.command_lines;
    for (unsigned line = 0; line < NumTriggers; ++line) {
      const Trigger& trigger = triggers_[line];
      if (((link_.source >> line) & 1) && trigger.out && !trigger.out_prev) lines |= 1u << line;
    }
    if (lines != 0) {
      link_.edges.push_back({cycle_, lines, (time_ + link_.trig_latency) & TimeMask});
      if (link_.command_lines != 0 && lines != link_.command_lines) cover("link_edge_mixed");
      if (lines == (1u << NumTriggers) - 1) cover("link_edge_all_lines");
    }
  }
  link_.command_lines = 0;

  while (!link_.edges.empty() && link_.edges.front().cycle + LLinkEdge <= cycle_) {
    const LinkEdge edge = link_.edges.front();
    link_.edges.pop_front();
    LinkPort& down = link_.ports[LinkPortDown];
    if (link_trigger_count() >= static_cast<size_t>(LinkTrigQueueDepth) ||
        link_.events.size() >= static_cast<size_t>(LinkEventDepth)) {
      link_log(LinkLaneTx, ErrLinkTxFull, edge.lines << 8);
      ++link_drops_add_;
      cover("link_tx_full_master");
      continue;
    }
    LinkFrame frame;
    frame.type = FrameTrigger;
    frame.field = edge.target;
    frame.payload = edge.lines | (link_.trig_seq << 8);
    link_.trig_seq = (link_.trig_seq + 1) & SeqMask;
    link_.events.push_back({edge.target, edge.lines});
    down.triggers.push_back({frame, edge.cycle + LLinkTx});
    cover("link_master_trigger");
  }
}

void Model::link_fire() {
  unsigned together = 0;
  for (auto entry = link_.events.begin(); entry != link_.events.end();) {
    if (entry->target == time_) {
      link_.fire |= entry->lines & link_.source;
      ++together;
      entry = link_.events.erase(entry);
    } else {
      ++entry;
    }
  }
  if (together > 0) cover("link_fire");
  if (together > 1) cover("link_fire_together");
}

// TRIGGER frames counted in the DOWN queue, each until its last word left
size_t Model::link_trigger_count() const {
  const LinkPort& down = link_.ports[LinkPortDown];
  const bool on_line = down.trigger_on_line && cycle_ <= down.trigger_until;
  return down.triggers.size() + (on_line ? 1 : 0);
}

bool Model::link_edge(unsigned line) const {
  if ((link_.source >> line) & 1) return ((link_.fire >> line) & 1) != 0;
  const Trigger& trigger = triggers_[line];
  return trigger.out && !trigger.out_prev;
}

// A SYNC on a broken line halts from B + L_LINK_BREAK, or at its start.
bool Model::link_sync_broken(int channel) const {
  const Channel& state = channels_[channel];
  const unsigned line = state.sync_trigger;
  return ((link_.broken >> line) & 1) && cycle_ >= link_.broken_from[line];
}

// =============================================================================
// Transmit
// =============================================================================

void Model::link_pushes() {
  // replies ready on DOWN, a later one replacing one still waiting
  LinkPort& down = link_.ports[LinkPortDown];
  while (!link_.replies.empty() && link_.replies.front().ready <= cycle_) {
    if (down.reply_waiting) cover("link_reply_replaced");
    down.reply_waiting = true;
    down.reply = link_.replies.front().frame;
    down.reply_arrival = link_.replies.front().ready - LLinkEcho;
    link_.replies.pop_front();
  }

  // Echo requests while not DOWN count as sent when handed to the port,
  // L_LINK_PUSH cycles before they are ready.
  // A restart or an ECHO_INTERVAL write can hand over a request while the
  // one before is still on its way to the port, so each keeps its own ready
  // cycle.
  LinkPort& up = link_.ports[LinkPortUp];
  while (!up.requests_pushed.empty() && up.requests_pushed.front().ready <= cycle_) {
    if (up.request_waiting) cover("link_request_replaced");
    up.request_waiting = true;
    up.request = up.requests_pushed.front().frame;
    up.requests_pushed.pop_front();
  }
  if (link_.follower && link_.state != LinkDown && link_.echo_interval != 0 &&
      cycle_ >= link_.echo_base && (cycle_ - link_.echo_base) % link_.echo_interval == 0) {
    if (link_.outstanding) {
      // abandoned request
      if (link_.state == LinkMeasuring) link_.equal_count = 0;
      cover("link_echo_abandoned");
    }
    link_.outstanding = true;
    link_.outstanding_seq = link_.echo_seq;
    LinkQueued request;
    request.frame.type = FrameEchoReq;
    request.frame.field = link_.echo_seq;
    request.ready = cycle_ + LLinkPush;
    up.requests_pushed.push_back(request);
    link_.echo_seq = (link_.echo_seq + 1) & SeqMask;
  }

  // beacons of a master or a LOCKED follower
  const bool beacons = !link_.follower || link_.state == LinkLocked;
  const uint64_t base = std::max(link_.beacon_write, link_.locked_since);
  if (beacons && link_.beacon_interval != 0 && cycle_ >= base + LLinkPush &&
      (cycle_ - base - LLinkPush) % link_.beacon_interval == 0) {
    down.beacon_waiting = true;
  }
}

void Model::link_transmit(int index) {
  LinkPort& port = link_.ports[index];
  if (port.send_left > 0) {
    port.tx_word = port.sending[LinkFrameWords - port.send_left];
    --port.send_left;
    return;
  }

  const bool trigger_ready = !port.triggers.empty() && port.triggers.front().ready <= cycle_;
  const bool other_ready = port.reply_waiting || port.request_waiting || port.beacon_waiting;
  LinkFrame frame;
  if (trigger_ready && !(port.last_trigger && other_ready)) {
    frame = port.triggers.front().frame;
    port.triggers.pop_front();
    if (other_ready) cover("link_trigger_first");
  } else if (port.reply_waiting) {
    frame = port.reply;
    const uint64_t hold = std::min<uint64_t>(cycle_ - port.reply_arrival, LinkHoldMax);
    frame.payload = static_cast<unsigned>(hold);
    frame.field |= uint64_t{port.latency} << 8;
    port.reply_waiting = false;
  } else if (port.request_waiting) {
    frame = port.request;
    port.request_waiting = false;
  } else if (port.beacon_waiting) {
    frame.type = FrameBeacon;
    frame.field = time_;
    const unsigned seq = port.beacon_seq_expected ? link_.trig_seq : port.next_seq;
    frame.payload = seq << 8;
    port.beacon_waiting = false;
  } else {
    port.tx_word = 0;
    return;
  }
  if (trigger_ready && frame.type != FrameTrigger) cover("link_trigger_passed");
  link_depart(index, frame);
}

void Model::link_depart(int index, const LinkFrame& frame) {
  LinkPort& port = link_.ports[index];
  frame_words(frame, port.sending);
  port.tx_word = port.sending[0];
  port.send_left = LinkFrameWords - 1;
  port.last_trigger = frame.type == FrameTrigger;

  if (frame.type == FrameTrigger) {
    port.next_seq = static_cast<unsigned>(((frame.payload >> 8) + 1) & SeqMask);
    port.beacon_seq_expected = false;
  }
  if (frame.type == FrameTrigger) {
    port.trigger_on_line = true;
    port.trigger_until = cycle_ + LinkFrameWords - 1;
  }
  if (frame.type == FrameEchoReq && index == LinkPortUp) {
    port.request_sent = true;
    port.last_request_sent = cycle_;
  }
  static const char* const names[] = {"", "beacon", "echo_req", "echo_rsp", "trigger"};
  cover(std::string("link_tx_") + (index == LinkPortUp ? "up_" : "down_") + names[frame.type]);
}

// =============================================================================
// Registers
// =============================================================================

unsigned Model::link_refusal(uint32_t offset, uint32_t data) const {
  const uint32_t value = data & 0xffff;
  switch (offset) {
    case RegLinkTrigLatency:
      return value < static_cast<uint32_t>(LLinkMin) ? ErrRegValue : ErrNone;
    case RegLinkBeaconInterval:
      return value != 0 && value < static_cast<uint32_t>(LinkIntervalMin) ? ErrRegValue : ErrNone;
    case RegLinkBeaconTimeout:
      return value == 0 ? ErrRegValue : ErrNone;
    case RegLinkEchoInterval:
      return value < static_cast<uint32_t>(LinkIntervalMin) ? ErrRegValue : ErrNone;
    default:
      return ErrNone;
  }
}

void Model::link_write(uint32_t offset, uint32_t data) {
  switch (offset) {
    case RegLinkCtrl: {
      const bool follower = (data & 1) != 0;
      link_.stop = ((data >> 1) & 1) != 0;
      if (follower && !link_.follower) {
        // a master reads LOCKED, so becoming a follower leaves LOCKED
        link_mark_broken();
        link_.follower = true;
        link_.seq_free = true;
        link_restart();
      } else if (!follower && link_.follower) {
        if (link_.state == LinkLocked) link_mark_broken();
        link_withdraw_load();
        link_.follower = false;
        link_.state = LinkDown;
        link_.ports[LinkPortUp].request_waiting = false;
        link_.ports[LinkPortUp].requests_pushed.clear();
        link_.ports[LinkPortDown].beacon_seq_expected = true;
        cover("link_to_master");
      }
      return;
    }
    case RegLinkCmd:
      if ((data & 1) && link_.follower) link_restart();
      return;
    case RegLinkTrigger:
      if (!link_.follower) link_.command_lines |= data & 0xf;
      return;
    case RegLinkTrim:
      link_.trim = data & 0xff;
      return;
    case RegLinkTrigLatency:
      link_.trig_latency = data & 0xffff;
      return;
    case RegLinkBeaconInterval:
      link_.beacon_interval = data & 0xffff;
      link_.beacon_write = cycle_;
      return;
    case RegLinkBeaconTimeout:
      link_.beacon_timeout = data & 0xffff;
      return;
    case RegLinkEchoInterval:
      link_.echo_interval = data & 0xffff;
      link_.echo_write = cycle_;
      link_.echo_base = std::max(link_.echo_base, cycle_);
      return;
    case RegLinkEchoCount:
      link_.echo_count_needed = data & 0xf;
      return;
    case RegLinkCrcErrors:
      for (LinkPort& port : link_.ports) port.crc_errors = 0;
      return;
    case RegLinkDrops:
      link_.drops = 0;
      return;
    default:
      return;
  }
}

uint32_t Model::link_status() const {
  const unsigned state = link_.follower ? link_.state : LinkLocked;
  return state | (link_.odd ? 1u << 2 : 0u) |
         (link_.ports[LinkPortUp].valid_seen ? 1u << 3 : 0u) |
         (link_.ports[LinkPortDown].valid_seen ? 1u << 4 : 0u) |
         (static_cast<uint32_t>(link_.events.size()) << 8) | (link_.trig_seq << 16);
}

uint32_t Model::link_read(uint32_t offset, RegResult* result) {
  switch (offset) {
    case RegLinkCtrl:
      return (link_.follower ? 1u : 0u) | (link_.stop ? 2u : 0u);
    case RegLinkStatus: {
      // A change may reach the register a cycle or two late, and the state
      // field and the valid flags need not move in the same cycle.
      std::vector<uint32_t> words(link_.status_history.begin(), link_.status_history.end());
      words.push_back(link_status());
      const uint32_t valid_bits = (1u << 3) | (1u << 4);
      for (uint32_t state_word : words) {
        for (uint32_t valid_word : words) {
          result->choices.push_back((state_word & ~valid_bits) | (valid_word & valid_bits));
        }
      }
      if (link_.follower && (link_.seq_free || cycle_ < link_.seq_free_until)) {
        result->care &= ~static_cast<uint32_t>(SeqMask << 16);
      }
      return link_status();
    }
    case RegLinkDelay:
      return link_.delay | (link_.delay_rtt << 16);
    case RegLinkRxLatency:
      return link_.delay_up | (link_.delay_down << 8);
    case RegLinkTrim:
      return link_.trim;
    case RegLinkTrigLatency:
      return link_.trig_latency;
    case RegLinkBeaconInterval:
      return link_.beacon_interval;
    case RegLinkBeaconTimeout:
      return link_.beacon_timeout;
    case RegLinkEchoInterval:
      return link_.echo_interval;
    case RegLinkEchoCount:
      return link_.echo_count_needed;
    case RegLinkCrcErrors:
      return link_.ports[LinkPortUp].crc_errors | (link_.ports[LinkPortDown].crc_errors << 16);
    case RegLinkDrops:
      return link_.drops;
    default:
      return 0;
  }
}

}  // namespace kq
