// Top-level testbench

#ifndef TCJ_BENCH_H
#define TCJ_BENCH_H

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "tcj_evgen.h"
#include "tcj_model.h"

class Vtcj_top;
class VerilatedContext;

namespace tcjtb {

enum class LaneState { Unlocked, Locked, Failed };

// Register-level image of one configuration bank
struct BankImage {
  std::array<uint32_t, 8> thr{};
  std::vector<std::vector<uint32_t>> cal;  // [eta][word]
  std::vector<std::vector<uint32_t>> jet;  // [eta][word]
};

struct StoredWord {
  uint32_t value = 0;
  bool known = false;
  bool bad_parity = false;
};

// What the block holds in one physical bank
struct BankState {
  std::array<uint32_t, 8> thr{};
  std::vector<std::vector<StoredWord>> cal;
  std::vector<std::vector<StoredWord>> jet;
};

struct ApbResult {
  uint32_t rdata = 0;
  bool error = false;
  uint64_t edge = 0;  // completing edge, or the edge with rst_n low that abandoned the transfer
  int waits = 0;
  bool abandoned = false;  // cut short by rst_n, with no answer
};

struct ApbRequest {
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
  uint8_t strb = 0xF;
  bool check_data = true;  // compare read data with the register model when it is predictable
  int held_waits = 0;      // wait states the spy adds when a SPY_LANE upset holds the access
};

// One slot match, with the stimulus the lanes send for it
struct Event {
  long index = 0;
  int source_epoch = 0;
  uint64_t edge = 0;
  bool started = false;
  bool dropped = false;
  uint64_t soft_reset_edge = 0;  // edge of the soft reset that dropped it
  uint16_t bunch = 0;
  uint32_t orbit = 0;
  uint16_t flags = 0;
  int bank = -1;
  bool registered = false;
  bool finalized = false;
  bool data_known = false;
  tcjm::Bank bank_model;
  std::vector<tcjm::RawTower> towers;
  std::vector<std::vector<uint64_t>> words;  // [lane][word] as driven, spare bits included
  std::vector<uint16_t> crc;                 // [lane] sideband sent with the last word
  std::vector<int> lead;                     // [lane] stimulus lead
  std::vector<int> drop_word;                // [lane] word sent with valid low, -1 for none
  std::vector<uint64_t> zero;                // [lane] words delivered as zero
  std::vector<int> active_lead;              // [lane] lead the block uses, or -9 when not delivering
  std::vector<uint8_t> lock_try;             // [lane] lock attempt on this event
  std::vector<int> checked_words;            // [lane] words seen so far
  std::vector<std::vector<uint64_t>> seen_words;
  tcjm::EventOut expected;
  std::vector<std::array<uint64_t, 4>> frame_seen;
  uint64_t last_input_edge = 0;
  uint64_t last_frame_edge = 0;
  std::vector<std::vector<uint64_t>> delivered;  // [lane][word] as the datapath takes it, played or live
  uint32_t zeroed_lanes = 0;                     // lanes that delivered zeroed words
  uint32_t crc_lanes = 0;                        // lanes whose CRC mismatched at the end of the event
  bool played = false;
  uint32_t tag = 0;  // started events since rst_n, modulo 8
};

struct LaneModel {
  LaneState state = LaneState::Unlocked;
  int lead = 0;
};

struct Mismatch {
  long event = -1;
  int word = -1;
  int lane = -1;
  std::string what;
  std::string expected;
  std::string seen;
};

// Pins of one edge
struct TimingPins {
  bool rst_n = true;
  bool strobe = false;
  bool marker = false;
  bool resync = false;
};

struct Options {
  std::string test;
  uint64_t seed = 1;
  long events = 0;
  std::string dump;
  bool verbose = false;
  long trace_frames = 0;
};

class Bench {
 public:
  // Wait states of a spy access, the two more of a served SPY_IN or SPY_FRAME read, and those of a served
  // RAM window access
  static constexpr int SPY_WAITS = 3;
  static constexpr int SPY_READ_EXTRA_WAITS = 2;
  static constexpr int WINDOW_WAITS = 5;

  Bench(VerilatedContext* context, const Options& options);
  ~Bench();

  // Set-up
  void bring_up(int orbit_length, int slot, bool random_leads);
  void read_build();
  void start_traffic(int orbit_length, int slot, bool random_leads);
  void load_idle_bank(const BankImage& image);
  uint32_t arm_ahead(int orbits);
  void wait_unlock();
  void load_both_banks(const BankImage& image);
  BankImage unity_image() const;
  BankImage random_image(std::mt19937_64& rng, bool near_unity) const;
  BankImage image_of_bank(int bank) const;
  void clear_status();

  // Clock
  void step();
  void run(long cycles);
  void run_until_edge(uint64_t edge);
  void run_events(long count);
  void run_events_in_chunks(long total, long chunk, const char* kind = "events",
                            const std::function<std::string()>& extra = nullptr);
  void run_until_event_started(long index);
  void drain();
  uint64_t edge() const { return edge_; }

  // APB
  ApbResult apb(const ApbRequest& request);
  ApbResult apb_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  ApbResult apb_read(uint32_t addr, bool check_data = true);
  ApbResult apb_at(const ApbRequest& request, uint64_t complete_edge);
  void expect_read(uint32_t addr, uint32_t value, uint32_t mask = 0xFFFFFFFFu);
  void expect_error(bool write, uint32_t addr, uint32_t data = 0, uint8_t strb = 0xF);
  bool apb_busy() const;

  // Stimulus control
  std::function<std::vector<tcjm::RawTower>(const Event&)> source;
  int source_epoch = 0;  // on_frame sees only events drawn from the current source
  tcjm::GenConfig gen;
  void set_lead_from(long event_index, int lane, int lead);
  void drop_valid(long event_index, int lane, int word);
  void corrupt_crc(long event_index, int lane);
  void schedule_resync(uint64_t resync_edge);  // the pin is driven one edge before the resync edge
  void schedule_resync_pin(uint64_t pin_edge);
  void schedule_marker_pin(uint64_t pin_edge);
  void offset_next_marker(int pin_edges);  // drive the next marker one edge before (-1) or after (+1) its strobe
  bool strobe_pin(uint64_t pin_edge) const;
  void set_rst_n(bool level) { rst_n_pin_ = level; }
  void start_markers_aligned();
  void stop_markers() { markers_on_ = false; }
  void drop_next_marker();
  void shift_next_marker(int strobes);
  void hold_apb_during_reset(bool on) { apb_reset_probe_ = on; }
  void set_spare_bits(bool on) { spare_bits_ = on; }

  // Prediction for tests
  long next_event_index() const;
  uint64_t predict_event_edge(long index) const;
  uint64_t next_marker_edge(uint64_t after) const;
  uint64_t orbit_edge(uint32_t orbit) const;  // marker edge at which the orbit counter reaches orbit
  bool marker_near(uint64_t from, uint64_t to) const;
  long quiet_event(long from_index, int margin_events = 1) const;
  const Event* event(long index) const;
  Event* event_mut(long index);
  uint32_t orbit() const { return orbit_; }
  int orbit_length() const { return static_cast<int>(reg_orbit_length_); }
  int bunch() const { return bunch_; }
  int live_bank() const { return live_bank_; }
  bool idle_locked() const { return idle_locked_; }
  bool arm_pending() const { return arm_pending_; }
  uint64_t unlock_edge_prediction() const;
  uint64_t last_swap_edge() const { return swap_edge_; }
  uint64_t last_marker_edge() const { return last_marker_edge_; }
  LaneState lane_state(int lane) const { return lanes_[lane].state; }
  int lane_lead(int lane) const { return lanes_[lane].lead; }
  uint32_t lane_locked_mask() const;
  uint32_t counter(uint32_t addr) const;

  // Copy disagreement of a triplicated register at an edge, counted one edge later
  void count_copy_mismatch(uint64_t at) { copy_mismatch_edges_.insert(at); }
  void upset_threshold(int bank, int word, uint32_t bits) { banks_[bank].thr[word] ^= bits; }
  void upset_irq_enable(uint32_t bits) { reg_irq_enable_ ^= bits; }
  void upset_arm_pending();  // ARM_PENDING voted from the cycle to come on
  void upset_bank_lock(int code);  // a code of 3 to 7 voted until the edge to come
  const BankState& bank_state(int bank) const { return banks_[bank]; }
  void set_bank_state(int bank, const BankState& state) { banks_[bank] = state; }
  std::function<void(uint64_t)> before_edge;  // called between edges, with the edge to come
  uint32_t irq_status() const { return irq_status_; }
  uint32_t irq_enable() const { return reg_irq_enable_; }
  bool irq_pin() const { return outputs_irq_; }
  uint32_t lane_fail_bits() const { return lane_fail_; }
  uint32_t lane_crc_bits() const { return lane_crc_; }
  uint32_t lane_count(int lane) const { return lane_cnt_[lane]; }
  bool synced() const { return synced_; }
  uint64_t queued_edge() const { return queued_edge_; }
  tcjm::Bank model_bank(int bank, bool* known = nullptr) const;

  // Results
  void fail(const Mismatch& mismatch);
  void check(bool condition, const std::string& what);
  void note(const char* format, ...);
  bool passed() const { return failures_ == 0; }
  long failures() const { return failures_; }
  long frames_checked() const { return frames_checked_; }
  const std::vector<long>& latencies() const { return latencies_; }
  std::vector<std::pair<long, long>> frame_latency_log;  // event index, cycles from last input word
  long events_finalized() const { return events_finalized_; }
  std::function<void(const Event&)> on_frame;

  // Spy model hooks
  std::function<void(Event&)> playback;  // may replace e.delivered and set e.played
  std::function<void(const ApbRequest&, uint64_t, bool*, uint32_t*, bool*)> spy_predict;
  std::function<void(const ApbRequest&, uint64_t)> spy_apply;
  std::function<void(uint64_t)> spy_edge;
  std::function<void(uint64_t, bool)> spy_reset;  // edge, and true for rst_n
  void set_lanes_silent(bool on) { lanes_silent_ = on; }

  tcjm::Build build;
  int n_lanes = 0;
  int reg_l = 0, reg_f = 0, reg_d_min = 0;
  const Options& options;
  std::mt19937_64 rng;
  std::FILE* dump_file = nullptr;

 private:
  struct ApbState;
  struct FrameSlot {
    long event = -1;
    int word = 0;
  };

  void drive_inputs();
  void sample_outputs();
  void process_edge();
  void timing_lookahead(uint64_t at, const TimingPins& pins);
  void create_event(uint64_t at, bool started);
  void lane_pins_for(uint64_t at);
  void check_lane_words(uint64_t at);
  void fail_lane(int lane, long event_index, int word, uint64_t at);
  void finalize_event(Event& event);
  void soft_reset_now(uint64_t at);
  void hard_reset_now(uint64_t at);
  void apb_act(const ApbRequest& request, uint64_t complete);
  void apb_complete(const ApbRequest& request, const ApbResult& result);
  bool apb_predict(const ApbRequest& request, uint64_t at, bool* error, uint32_t* rdata, bool* data_known,
                   bool window_setup = false);
  void apb_window_setup(uint64_t t);
  void apb_answer(uint64_t t);
  void apb_reset_cut(uint64_t t, bool first_low);
  void show_lock_in_visible();
  void apb_apply(const ApbRequest& request, uint64_t at);
  void check_frame_pins(uint64_t at);
  void prune_events();
  uint64_t gen_word_spares();
  TimingPins timing_pins_for(uint64_t at);
  void reset_bank_thresholds();

  VerilatedContext* context_;
  Vtcj_top* top_;
  uint64_t edge_ = 0;
  long failures_ = 0;
  long mismatches_reported_ = 0;
  long frames_checked_ = 0;
  long events_finalized_ = 0;
  std::vector<long> latencies_;
  bool configured_ = false;
  bool spare_bits_ = true;
  bool lanes_silent_ = false;

  // Timing stimulus
  bool rst_n_pin_ = false;
  bool strobes_on_ = false;
  uint64_t strobe_phase_ = 0;
  bool markers_on_ = false;
  long gen_bunch_ = 0;      // strobes since the stimulus orbit began
  long gen_length_ = 3564;  // stimulus orbit length
  long gen_next_shift_ = 0;
  bool gen_drop_next_ = false;
  std::map<uint64_t, bool> resync_at_;
  std::set<uint64_t> marker_at_;
  int gen_marker_offset_ = 0;
  uint64_t gen_late_marker_ = UINT64_MAX;
  std::deque<TimingPins> pin_queue_;  // pins of edge_ and edge_ + 1
  uint64_t queued_edge_ = 0;

  // Timing model, one edge ahead of the clock. The input flops hold the timing pins of the last queued edge.
  TimingPins t_captured_;
  bool t_in_reset_ = true;
  bool t_first_strobe_ = true;
  int t_bunch_ = 0;
  uint32_t t_orbit_ = 0;
  bool t_synced_ = false;
  bool t_marker_error_ = false;
  int t_length_live_ = 3564;
  int t_slot_live_ = 0;
  long t_strobes_since_resync_ = 0;
  bool t_resync_flag_ = false;
  bool t_drain_check_ = false;
  bool t_have_last_ = false;
  uint64_t t_last_event_ = 0;
  long t_started_ = 0;
  long next_index_ = 0;
  struct EdgeTiming {
    bool valid = false;
    bool strobe = false;
    bool marker = false;
    bool good_marker = false;
    bool marker_error = false;
    bool advance = false;
    bool resync = false;
    bool slot_drop = false;
    int bunch = 0;
    uint32_t orbit = 0;
    long event = -1;
  };
  std::map<uint64_t, EdgeTiming> edge_timing_;

  // Chip state at the current edge
  int bunch_ = 0;
  uint32_t orbit_ = 0;
  bool synced_ = false;
  std::vector<LaneModel> lanes_;
  bool marker_seen_ = false;
  uint64_t last_marker_edge_ = 0;
  bool event_seen_ = false;
  uint64_t last_event_start_ = 0;
  std::deque<Event> events_;
  int live_bank_ = 0;
  bool arm_pending_ = false;
  uint32_t arm_value_ = 0;
  bool idle_locked_ = false;
  bool copy_pending_ = false;
  long copy_event_ = -1;
  uint64_t swap_edge_ = 0;
  uint64_t cancel_unlock_edge_ = 0;
  uint64_t lock_upset_edge_ = 0;
  BankState banks_[2];
  uint32_t reg_ctrl_ = 0;
  uint32_t reg_orbit_length_ = 3564;
  uint32_t reg_slot_ = 0;
  uint32_t reg_irq_enable_ = 0;
  uint32_t irq_status_ = 0;
  uint32_t lane_fail_ = 0;
  uint32_t lane_crc_ = 0;
  std::map<uint32_t, uint32_t> counters_;
  std::map<uint32_t, uint32_t> counters_edge_start_;  // counters before this edge's events
  std::vector<uint32_t> lane_cnt_edge_start_;
  std::set<uint64_t> copy_mismatch_edges_;
  std::vector<uint32_t> lane_cnt_;
  long soft_reset_at_ = -1;
  uint64_t reset_low_edge_ = 0;
  uint64_t reset_release_edge_ = 0;
  bool reset_seen_ = false;

  // Stimulus schedules
  std::map<long, std::map<int, int>> lead_changes_;
  std::vector<int> stim_lead_;
  std::map<long, std::vector<std::pair<int, int>>> valid_drops_;
  std::map<long, std::vector<int>> crc_faults_;

  // Pins history, for lock attempts and CRC, per edge
  struct LanePins {
    uint64_t data = 0;
    bool valid = false;
    bool first = false;
    uint16_t crc = 0;
  };
  std::map<uint64_t, std::vector<LanePins>> pin_history_;

  // Scoreboard
  std::map<uint64_t, FrameSlot> expected_words_;
  std::deque<long> frame_order_;
  uint64_t dont_care_edge_ = UINT64_MAX;

  // Register values visible to a read, one entry per edge
  struct Visible {
    uint32_t status = 0;
    uint32_t orbit = 0;
    std::array<uint32_t, 8> thr_idle{};
    std::array<uint32_t, 8> thr_live{};
  };
  std::deque<Visible> visible_;
  Visible visible_now() const;

  // APB
  std::unique_ptr<ApbState> apb_;
  bool apb_reset_probe_ = false;
  bool apb_abandoned_ = false;  // the last transfer was abandoned, and no answer may follow it
  uint32_t outputs_prdata_ = 0;
  bool outputs_pready_ = false;
  bool outputs_pslverr_ = false;
  bool outputs_irq_ = false;
};

}  // namespace tcjtb

#endif
