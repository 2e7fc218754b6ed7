// =============================================================================
// kq_model.h : cycle-based reference model of kq_top
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "kq_cover.h"
#include "kq_isa.h"
#include "kq_model_capture.h"
#include "kq_model_cond.h"
#include "kq_model_link.h"
#include "kq_model_stats.h"

namespace kq {

// =============================================================================
// Records handed to the testbench
// =============================================================================

struct RegResult {
  unsigned resp = RespOkay;
  unsigned alt_resp = RespOkay;  // a second response that is also correct
  uint32_t data = 0;
  uint32_t care = 0xffffffff;  // data bits the model can predict
  bool alt_valid = false;      // alt_data is also correct
  uint32_t alt_data = 0;
  bool log_probe = false;      // LOG_INFO pop, matched with log_resolve()
  std::vector<uint32_t> choices;  // further values that are also correct
};

struct LogRecord {
  uint64_t time_low = 0;  // event time, or the earliest when not exact
  uint64_t time_high = 0;
  unsigned source = 0;
  unsigned code = 0;
  unsigned alt_code = 0;  // a second code that is also correct, 0 for none
  unsigned detail = 0;
  unsigned lane = 0;
};

// One result as handed to the outcome register
struct ShotRecord {
  int input;
  unsigned bit;
  uint64_t last_cycle;  // cycle W of the last ADC sample, or the write for a rejection
  uint64_t deliver_cycle;
  bool value;
  bool invalid;
  bool rejected;
  bool cut;  // cancelled by a halt, stop or readout reset
  int64_t sum_i;
  int64_t sum_q;
  int64_t decision;  // discriminator value r, or the filtered peak for charge sensing
};

struct PulseRecord {
  int channel;
  uint64_t cycle;  // model cycle of the start
  unsigned skew;
};

// Expected outcome of one memory response. With decide set, the model picks
// a correct response instead of checking one.
struct MemCheck {
  std::string problem;
  unsigned resp = RespOkay;
  uint64_t data = 0;
};

constexpr unsigned RespDecide = 0xff;

struct Descriptor {
  uint32_t start;
  uint32_t length;
  uint32_t stretch;  // 1 to 16
};

// Totals of the feedback path, for test summaries
struct FeedbackCounts {
  uint64_t decisions_on_result = 0;
  uint64_t decisions_on_default = 0;
  uint64_t rule_steps = 0;
  uint64_t stale = 0;
  uint64_t rejected = 0;
  uint64_t cut = 0;
};

// =============================================================================
// Model
// =============================================================================

class Model {
 public:
  Model();

  // Cycle. begin_cycle() computes the current cycle, end_cycle() closes it
  // with the reset and trigger inputs sampled at its rising edge.
  void begin_cycle();
  void end_cycle(bool rst_n, unsigned trig);
  uint64_t cycle() const { return cycle_; }
  uint64_t time_base() const { return time_; }
  bool in_reset() const { return in_reset_; }

  // ADC samples and out-of-range flag presented in the current cycle
  void adc_input(int input, int16_t lane0, int16_t lane1, bool oor);

  // Chip link receive inputs presented in the current cycle
  void link_input(int port, uint16_t word, bool valid, unsigned latency);

  // Outputs of the current cycle
  uint16_t link_tx(int port) const { return link_.ports[port].tx_word; }
  int32_t dac_i(int channel, int lane) const { return dac_i_[channel][lane]; }
  int32_t dac_q(int channel, int lane) const { return dac_q_[channel][lane]; }

  std::string chain_timing() const { return chain_.timing(); }
  bool irq() const { return irq_; }

  // AXI4-Lite, accepted in the current cycle. A result is ready once decided.
  int reg_write(uint32_t address, uint32_t data, unsigned strobe);
  int reg_read(uint32_t address, bool log_probe = false);
  bool reg_result(int ticket, RegResult* result);
  std::string log_resolve(uint64_t time, uint32_t info);

  // AXI4 memory port, handshakes of the current cycle
  int mem_aw(uint32_t address, unsigned length, unsigned size, unsigned burst);
  void mem_w(int handle, uint64_t data, unsigned strobe);
  MemCheck mem_b(int handle, unsigned dut_resp);
  int mem_ar(uint32_t address, unsigned length, unsigned size, unsigned burst);
  MemCheck mem_r(int handle, unsigned beat, unsigned dut_resp, uint64_t dut_data);

  // AXI4 capture master, handshakes of the current cycle
  int capture_aw(uint64_t address, unsigned length);
  void capture_w(int handle, const uint64_t data[2], unsigned strobe);
  void capture_b(int handle, unsigned resp);
  void capture_port(bool busy, bool new_address, bool w_offer);
  const CaptureTotals& capture_totals() const { return capture_.totals; }
  unsigned capture_ctrl() const { return capture_.ctrl; }
  bool capture_stopped() const { return capture_.stopped; }
  bool capture_draining() const { return capture_.draining || capture_.error_draining; }
  uint64_t capture_ring_base() const { return capture_.base; }
  uint64_t capture_ring_bytes() const { return uint64_t{1} << capture_.size_log2; }

  // Introspection
  unsigned state(int channel) const { return channels_[channel].state; }
  bool busy(int channel) const;
  unsigned active_bank(int channel) const { return channels_[channel].bank; }
  std::vector<PulseRecord> take_pulses();
  std::vector<ShotRecord> take_shots();
  const FeedbackCounts& feedback_counts() const { return counts_; }
  bool rdo_in_flight(int channel) const;
  bool window_active(int input) const { return inputs_[input].window.active; }
  uint64_t time_of_cycle(uint64_t cycle) const { return time_at(cycle); }
  std::vector<std::string> take_errors();
  std::vector<std::string> take_notes();
  void set_trace(bool trace) { trace_ = trace; }
  void set_covering(bool covering) { covering_ = covering; }
  unsigned link_state() const { return link_.follower ? link_.state : LinkLocked; }
  bool link_follower() const { return link_.follower; }
  unsigned link_fired() const { return link_.fire; }
  size_t log_count() const { return log_fifo_.size() - pending_pops_; }
  // records a read sees, without the one the arbiter moves in this cycle
  size_t log_held() const {
    const size_t count = log_count();
    return log_moved_ == cycle_ && count > 0 ? count - 1 : count;
  }
  uint64_t cycle_at_time(uint64_t time) const;
  std::string describe(int channel) const;

 private:
  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  struct Frame {
    uint32_t acc = 0;
    uint32_t inc = 0;
    uint32_t off = 0;
  };

  enum WaitKind { WaitNone, WaitSync, WaitBar };

  struct Sample {
    int32_t i = 0;
    int32_t q = 0;
    bool masked = true;
  };

  struct Channel {
    // registers
    unsigned mode = 0;
    unsigned bank = 0;
    unsigned skew = 0;
    unsigned slew = 0;
    uint32_t timeout = DefaultTimeout;
    unsigned violation = 0;
    uint32_t clip_i = 0;
    uint32_t clip_q = 0;

    // swap arm
    bool armed = false;
    uint64_t ready_from = 0;  // first cycle the arm is surely complete
    bool ready_open = false;  // waiting for write responses to bound ready_from
    std::set<int> arm_waits;  // write bursts the arm waits for

    // run state
    unsigned state = ChIdle;
    unsigned final_state = ChIdle;
    uint64_t start_cycle = 0;
    bool start_clear = false;
    uint64_t drain_end = 0;
    unsigned halt_code = 0;
    unsigned halt_addr = 0;
    bool ended_bad = false;
    bool stopping = false;
    unsigned pc = 0;
    unsigned pc_reg = 0;
    uint64_t next_start = 0;
    WaitKind wait = WaitNone;
    uint64_t wait_start = 0;
    uint64_t wait_deadline = 0;
    unsigned wait_addr = 0;
    unsigned sync_trigger = 0;
    unsigned bar_mask = 0;

    // barrier halt decided, taking effect BarHaltDelay cycles later
    bool bar_halting = false;
    uint64_t bar_halt_cycle = 0;
    unsigned bar_halt_code = 0;

    // run context
    int32_t amp = 0;
    unsigned frame = 0;
    bool on = false;
    int32_t level = 0;
    Frame frames[NumFrames];

    // feedback rules, one per frame
    uint32_t rules[NumFrames] = {};

    // conditional waiting for the outcome register of this cycle
    bool deferred = false;
    uint64_t deferred_word = 0;
    unsigned deferred_addr = 0;

    // envelope
    bool env_flat = true;
    Descriptor env{0, 1, 1};
    uint64_t env_restart = 0;

    // sample history, indexed by 4 * cycle + lane
    std::vector<Sample> history;
    uint64_t history_from = 0;

    // frames whose accumulator wrapped since the last pulse started
    bool frame_wrapped[NumFrames] = {};
  };

  // readout input and its window
  struct DiscSet {
    uint32_t rotation = 0x7fff;
    uint32_t threshold = 0;
    uint32_t shift = 0;
    uint32_t weight = 0;
    uint32_t charge = 0;
  };

  struct Window {
    bool active = false;
    uint64_t start = 0;
    uint64_t open = 0;
    uint64_t last = 0;
    unsigned bit = 0;
    uint64_t tag = 0;
    unsigned record_tag = 0;  // 4-bit tag of the capture records
    bool charge = false;
    DiscSet set;
    bool invalid = false;
    int64_t sum_i = 0;
    int64_t sum_q = 0;
    uint64_t samples = 0;
    std::deque<int32_t> recent;
    int64_t moving = 0;
    uint32_t run = 0;
    bool blip = false;
    int64_t peak = 0;
    bool unknown = false;  // read a weight that holds no known value
    int channel = -1;
    uint64_t end_at = ~uint64_t{0};  // cycle a cut ends the window early
  };

  struct Input {
    unsigned mode = 0;
    bool update = false;
    unsigned ro_delay = MinRoDelay;
    uint32_t nco_freq = 0;
    DiscSet sets[NumDiscSets];
    uint32_t racc = 0;
    uint64_t reset_end = 0;  // first cycle out of readout reset
    uint64_t mode_free_from = 0;  // MODE locked by an accepted RDO before this cycle
    Window window;
    Window ending;  // window that a cut or readout reset ends in this cycle
    int16_t adc[AdcLanes] = {};
    bool oor = false;
  };

  // outcome register bit, as delivered to the channels
  struct OutcomeBit {
    bool valid = false;
    bool value = false;
    bool invalid = false;
    bool pending = false;
    bool unknown = false;  // value and invalid flag come from unknown weights
    uint64_t tag = 0;
    unsigned record_tag = 0;
    uint64_t deliver_cycle = 0;
  };

  struct Result {
    uint64_t write_cycle;
    uint64_t deliver_cycle;
    unsigned bit;
    uint64_t tag;
    bool value;
    bool invalid;
    bool unknown;
    bool sums_known;
    int64_t sum_i;
    int64_t sum_q;
    int input;
    bool stale;
    bool quiet;  // a rejection's write, dropped without a log when overtaken
  };

  // RDO from its announcement to its start cycle
  enum Cancel { CancelNone, CancelCut, CancelReset };

  struct RdoEntry {
    int channel = 0;
    uint64_t announce = 0;
    uint64_t start = 0;
    unsigned input = 0;
    unsigned bit = 0;
    unsigned set = 0;
    uint64_t window = 0;
    bool arbitrated = false;
    bool owner = false;
    unsigned code = ErrNone;  // rejection
    uint64_t tag = 0;
    Cancel cancel = CancelNone;
    uint64_t cut_cycle = 0;
    uint64_t end_at = ~uint64_t{0};
  };

  // Cycles in which an accepted RDO keeps its input busy, for arbitrations
  // before free_from
  struct BusySpan {
    uint64_t from;
    uint64_t to;
    uint64_t free_from;
    uint64_t tag;
  };

  struct Trigger {
    unsigned width = 1;
    uint32_t glitches = 0;
    bool sync1 = false;
    bool sync2 = false;
    bool out = false;
    bool out_prev = false;
    unsigned count = 0;
  };

  struct PendingWrite {
    uint64_t effect_cycle;
    int ticket;
    uint32_t address;
    uint32_t data;
    unsigned strobe;
    bool judged = false;
    unsigned refusal = 0;  // code logged when the write reached its register
  };

  struct PendingRead {
    uint64_t sample_cycle;
    int ticket;
    uint32_t address;
    bool log_probe;
  };

  struct WriteBeat {
    uint32_t address;
    uint64_t data;
    unsigned strobe;
    uint64_t w_cycle;
  };

  struct WriteBurst {
    uint32_t address;
    unsigned length;
    unsigned size;
    unsigned burst;
    uint64_t aw_cycle;
    std::vector<WriteBeat> beats;
    bool alone = true;  // met no other access in the memory port
  };

  struct ReadBurst {
    uint32_t address;
    unsigned length;
    unsigned size;
    unsigned burst;
    uint64_t ar_cycle;
    bool burst_logged = false;
  };

  struct Landed {
    uint32_t word;
    uint64_t before;
    uint64_t after;
    uint64_t b_cycle;
    uint64_t sequence;
  };

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------

  void reset_state();
  void log_advance();
  void judge_writes();
  void judge_write(PendingWrite& write);
  unsigned write_refusal(uint32_t address, uint32_t data, unsigned strobe) const;
  unsigned readout_refusal(uint32_t address, uint32_t data) const;
  void apply_write(const PendingWrite& write);
  uint32_t read_register(uint32_t address, bool log_probe, RegResult* result);
  bool register_mapped(uint32_t address) const;
  bool start_command(uint32_t command);
  void channel_issue(int channel);
  void execute(int channel, uint64_t word);
  void resolve_sync(int channel);
  void resolve_barriers();
  void barrier_halts();
  void resolve_stops();
  void compute_samples(int channel);
  void execute_pulse(int channel, uint64_t word);

  // readout and measurement
  void readout_reset_state();
  void readout_clear();
  void readout_end();

  // RDO announcement, arbitration and cancellation
  unsigned legality(int channel, uint64_t word, bool report);
  bool word_ahead(int channel, uint64_t start, uint64_t* word);
  void rdo_announce();
  void rdo_arbitrate();
  void rdo_start();
  void rdo_cut(int channel);
  void readout_reset(int input);
  void readout_early_ends();
  void judge_readout_writes();
  bool rdo_starting(int input) const;
  void readout_setting(Input& state, uint32_t offset, uint32_t data);
  void results_written();
  void end_window(int input, unsigned source, unsigned lane);
  void readout_sample(Input& state, Window& window, int lane, int16_t sample);
  void readout_take(int input, Window& window);
  void readout_finish(int input);
  void readout_finish_ended(int input);
  void deliver_results();
  void decide(int channel);
  void apply_rules();
  void readout_write(uint32_t address, uint32_t data);
  uint32_t readout_read(uint32_t address, RegResult* result);
  void readout_views(uint32_t views[4], uint32_t status[NumInputs]) const;
  bool readout_mapped(uint32_t address) const;
  void post_result(int input, unsigned bit, uint64_t tag, uint64_t write_cycle, bool value,
                   bool invalid, bool unknown = false, bool sums_known = false,
                   int64_t sum_i = 0, int64_t sum_q = 0);
  uint32_t unknown_bits() const;
  void compute_outputs();
  void condition(int channel);
  void output_samples(int channel, int32_t i[Lanes], int32_t q[Lanes]) const;
  void record_locks();
  uint32_t status_word(int channel) const;
  uint32_t summary_word() const;
  void finish(int channel, unsigned final_state);
  void halt(int channel, unsigned code, unsigned address, unsigned detail);
  int32_t envelope(const Channel& channel, uint64_t sample) const;
  void log_event(unsigned source, unsigned code, unsigned detail, uint64_t time_low,
                 uint64_t time_high);
  void log_event(unsigned source, unsigned code, unsigned detail) {
    log_event(source, code, detail, time_, time_);
  }
  void log_lane_event(unsigned lane, unsigned source, unsigned code, unsigned detail);
  uint64_t time_at(uint64_t cycle) const { return (time_ + cycle - cycle_) & TimeMask; }
  void cover(const std::string& name) {
    if (covering_) kq::cover(name);
  }
  void cover_issue(uint64_t word, const char* mode);
  void cover_code(const char* prefix, unsigned code);

  // chip link
  void link_counters();
  void link_begin();
  void link_valid_events();
  void link_frame_events();
  bool link_beacon_due() const;
  void link_beacon_timeout();
  void link_up_frame(const LinkReceived& frame);
  void link_echo_reply(const LinkReceived& frame);
  void link_beacon(const LinkReceived& frame);
  void link_trigger(const LinkReceived& frame);
  void link_master_edges();
  void link_alignment();
  void link_fire();
  void link_pushes();
  void link_transmit(int port);
  void link_depart(int port, const LinkFrame& frame);
  void link_enter_measuring(unsigned result_count);
  void link_leave_locked(bool logged);
  void link_lock_event(unsigned code, unsigned detail);
  void link_mark_broken();
  void link_restart();
  void link_withdraw_load();
  size_t link_trigger_count() const;
  void link_write(uint32_t offset, uint32_t data);
  unsigned link_refusal(uint32_t offset, uint32_t data) const;
  uint32_t link_read(uint32_t offset, RegResult* result);
  uint32_t link_status() const;
  bool link_sync_broken(int channel) const;
  bool link_edge(unsigned line) const;
  bool start_meets_load(uint64_t accept_cycle) const;
  void link_log(unsigned lane, unsigned code, unsigned detail) {
    log_lane_event(LinkLaneBase + lane, SrcLink, code, detail);
  }

  // memory
  enum Region { RegionNone, RegionProg, RegionEnv, RegionDesc, RegionWeight };
  Region decode_memory(uint32_t address, int* channel, int* bank) const;
  unsigned lock_bit(uint32_t address) const;
  unsigned lock_mask_now() const;
  void log_refusal(uint32_t address, uint64_t from);
  int lock_over(unsigned bit, uint64_t from, uint64_t to) const;
  bool copy_arrival(const WriteBurst& burst, uint64_t* first, uint64_t* last) const;
  uint64_t memory_word(uint32_t address) const;
  uint64_t merge_word(uint32_t address, uint64_t old_word, uint64_t data, unsigned strobe) const;
  void store_word(uint32_t address, uint64_t word);
  uint32_t beat_address(uint32_t address, unsigned size, unsigned burst, unsigned beat) const;
  Descriptor descriptor(unsigned id) const;
  void prune_landed();
  void forget(uint32_t address, unsigned strobe);
  bool envelope_known(const Descriptor& entry) const;

  // capture
  void capture_reset_state();
  bool capture_reset_due(uint64_t effect) const;
  bool capture_idle_now() const;
  const CaptureView& capture_view(uint64_t cycle);
  void capture_begin();
  void capture_admit();
  void capture_drain_done();
  void capture_raw_cycle(int input, const Window& window, bool last);
  void capture_result(int input, const Window& window, uint64_t write_cycle, bool value,
                      bool invalid);
  void capture_emit(unsigned stream, CaptureRecord record, uint64_t made);
  void capture_slot_done();
  void capture_stop(const std::string& why);
  bool capture_write(uint32_t address, uint32_t data, RegResult* result);
  uint32_t capture_read(uint32_t address, RegResult* result);
  void capture_causes();

  // ---------------------------------------------------------------------------
  // Data
  // ---------------------------------------------------------------------------

  uint64_t cycle_ = 0;
  uint64_t time_ = 0;
  bool in_reset_ = true;

  // registers
  uint32_t scratch_ = 0;
  uint64_t start_time_ = 0;
  uint32_t time_hi_latch_ = 0;
  unsigned env_count_ = 0;
  unsigned irq_status_ = 0;
  unsigned irq_enable_ = 0;
  unsigned irq_status_set_ = 0;

  std::array<Channel, NumChannels> channels_;
  std::array<Trigger, NumTriggers> triggers_;
  std::array<std::array<std::array<uint64_t, ProgDepth>, 2>, NumChannels> prog_{};
  std::array<int16_t, EnvDepth> env_{};
  std::array<uint64_t, NumEnvIds> desc_{};
  std::array<std::array<int16_t, WeightDepth>, NumInputs> weights_{};

  // readout, outcome register and feedback
  std::array<Input, NumInputs> inputs_;
  CaptureState capture_;
  std::array<OutcomeBit, NumResultBits> bits_;
  uint32_t view_before_[4] = {};
  uint32_t ro_status_before_[NumInputs] = {};
  uint32_t default_bits_ = 0;
  uint32_t default_before_ = 0;  // default register of the previous cycle, for decisions

  // busy channels and scheduled or open windows of recent cycles, for the
  // START refusals judged in C + 1
  struct StartView {
    uint64_t cycle;
    unsigned busy;
    unsigned windows;
  };
  std::deque<StartView> start_views_;
  uint32_t stale_count_ = 0;
  uint32_t rejected_count_ = 0;
  uint64_t next_tag_ = 1;
  std::vector<Result> results_in_flight_;
  std::vector<ShotRecord> shots_;
  FeedbackCounts counts_;
  uint32_t rule_steps_[NumChannels][NumFrames] = {};
  std::vector<std::pair<uint64_t, unsigned>> ro_clears_;  // cycle and input mask

  std::vector<RdoEntry> rdo_entries_;
  std::array<std::vector<BusySpan>, NumInputs> busy_spans_;
  // Bytes of each memory word that hold a value the model knows. Memories
  // are not reset, so every word starts unknown.
  std::vector<uint8_t> known_;

  // host port
  int next_ticket_ = 1;
  std::vector<PendingWrite> pending_writes_;
  std::vector<PendingRead> pending_reads_;
  std::map<int, RegResult> results_;
  std::map<int, WriteBurst> write_bursts_;
  std::map<int, ReadBurst> read_bursts_;
  std::deque<Landed> landed_;
  uint64_t landed_sequence_ = 0;
  int next_handle_ = 1;
  std::deque<std::pair<uint64_t, unsigned>> lock_history_;

  // error log
  std::array<LogRecord, NumLogLanes> log_slot_{};
  std::array<bool, NumLogLanes> log_slot_full_{};
  std::deque<LogRecord> log_fifo_;
  std::vector<LogRecord> log_events_;
  unsigned log_pointer_ = 0;
  uint64_t log_moved_ = ~uint64_t{0};  // cycle of the arbiter's last move
  uint32_t log_drops_ = 0;
  uint32_t log_drops_add_ = 0;     // drops found in this cycle
  uint32_t log_drops_staged_ = 0;  // drops counted in the next cycle
  unsigned log_sticky_ = 0;
  unsigned log_sticky_staged_ = 0;  // sources whose events entered a lane last cycle
  size_t pending_pops_ = 0;

  // chip link
  LinkModel link_;
  uint32_t link_drops_add_ = 0;
  uint32_t link_crc_add_[NumLinkPorts] = {};
  bool link_lock_logged_ = false;

  // conditioning chain and statistics
  CondChain chain_;
  StatsModel stats_;

  // outputs
  // STATUS and SUMMARY of the previous cycle
  uint32_t status_before_[NumChannels] = {};
  uint32_t summary_before_ = 0;

  int32_t dac_i_[NumChannels][Lanes] = {};
  int32_t dac_q_[NumChannels][Lanes] = {};
  bool irq_ = false;

  // staged counter updates
  uint32_t clip_i_add_[NumChannels] = {};
  uint32_t clip_q_add_[NumChannels] = {};
  unsigned violation_set_[NumChannels] = {};
  uint32_t glitch_add_[NumTriggers] = {};

  std::vector<PulseRecord> pulses_;
  std::vector<std::string> errors_;
  std::vector<std::string> notes_;
  bool trace_ = false;
  bool covering_ = true;
};

}  // namespace kq
