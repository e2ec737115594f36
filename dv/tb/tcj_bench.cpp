// Top-level testbench

#include "tcj_bench.h"

#include <algorithm>
#include <cstdarg>
#include <cstring>
#include <stdexcept>
#include <type_traits>

#include "Vtcj_top.h"
#include "tcj_dump.h"
#include "tcj_regs.h"
#include "verilated.h"

namespace tcjtb {

namespace {

constexpr int kNoLead = -9;
constexpr int kApbTimeout = 16;
constexpr uint32_t kSpyBase = 0x3000;
constexpr uint32_t kSpyInBase = 0x4000;
constexpr uint32_t kSpyEnd = 0x6000;

const uint32_t kThrMask[8] = {0xFFFFu, 0xFFFFu, 0xFFFFu, 0xFFFFu, 0x107u, 0xFFFFFFu, 0xFFFFu, 0xFFFFFFu};
const uint32_t kThrReset[8] = {TCJ_JET_SEED_THR_RESET, TCJ_HT_THR_RESET,  TCJ_EG_SEED_THR_RESET,
                               TCJ_EG_CLUS_THR_RESET,  TCJ_EG_CUTS_RESET, TCJ_EG_ISO_RESET,
                               TCJ_TAU_CLUS_THR_RESET, TCJ_TAU_ISO_RESET};
constexpr uint32_t kGainMask = 0x03FF03FFu;
constexpr uint32_t kIrqMask = 0x7FFu;

// Port access for every port width Verilator may choose
template <typename T>
void put_bit(T& port, int bit, bool value) {
  static_assert(std::is_integral<T>::value, "integral port");
  if (value)
    port = static_cast<T>(port | (static_cast<T>(1) << bit));
  else
    port = static_cast<T>(port & ~(static_cast<T>(1) << bit));
}

template <std::size_t N>
void put_bit(VlWide<N>& port, int bit, bool value) {
  if (value)
    port[bit / 32] |= 1u << (bit % 32);
  else
    port[bit / 32] &= ~(1u << (bit % 32));
}

template <std::size_t N>
void put_u64(VlWide<N>& port, int index, uint64_t value) {
  port[2 * index] = static_cast<uint32_t>(value);
  port[2 * index + 1] = static_cast<uint32_t>(value >> 32);
}

template <std::size_t N>
void put_u16(VlWide<N>& port, int index, uint16_t value) {
  uint32_t& word = port[index / 2];
  int shift = 16 * (index % 2);
  word = (word & ~(0xFFFFu << shift)) | (static_cast<uint32_t>(value) << shift);
}

template <std::size_t N>
uint64_t get_u64(const VlWide<N>& port, int index) {
  return static_cast<uint64_t>(port[2 * index]) | (static_cast<uint64_t>(port[2 * index + 1]) << 32);
}

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%016llx", static_cast<unsigned long long>(value));
  return text;
}

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

uint64_t word_mask(int words) { return words >= 64 ? ~0ull : ((1ull << words) - 1); }

}  // namespace

struct Bench::ApbState {
  bool pending = false;
  bool active = false;
  bool done = false;
  bool access = false;
  ApbRequest request;
  ApbResult result;
  uint64_t setup_edge = 0;
  uint64_t not_before = 0;
  uint32_t fill = 0;
  uint8_t prot = 0;
  bool acted = false;
  bool error = false;
  uint32_t rdata = 0;
  bool data_known = false;
};

Bench::Bench(VerilatedContext* context, const Options& opts)
    : options(opts), rng(opts.seed * 0x9E3779B97F4A7C15ull + 1), context_(context), apb_(new ApbState) {
  top_ = new Vtcj_top(context_);
  top_->clk = 1;
  top_->rst_n = 0;
  top_->eval();
  reset_bank_thresholds();
  source = [this](const Event&) { return tcjm::generate_event(build, gen, rng); };
}

Bench::~Bench() {
  top_->final();
  delete top_;
}

// Results

void Bench::note(const char* format, ...) {
  std::printf("[%s seed %llu edge %llu] ", options.test.c_str(), static_cast<unsigned long long>(options.seed),
              static_cast<unsigned long long>(edge_));
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
  std::fflush(stdout);
}

void Bench::fail(const Mismatch& mismatch) {
  ++failures_;
  ++mismatches_reported_;
  if (mismatches_reported_ > 8) {
    if (mismatches_reported_ == 9) note("further mismatches are counted but not printed");
    return;
  }
  std::printf("MISMATCH test=%s seed=%llu edge=%llu event=%ld word=%d lane=%d %s expected=%s seen=%s\n",
              options.test.c_str(), static_cast<unsigned long long>(options.seed),
              static_cast<unsigned long long>(edge_), mismatch.event, mismatch.word, mismatch.lane,
              mismatch.what.c_str(), mismatch.expected.c_str(), mismatch.seen.c_str());
  std::fflush(stdout);
}

void Bench::check(bool condition, const std::string& what) {
  if (condition) return;
  ++failures_;
  std::printf("CHECK FAILED test=%s seed=%llu edge=%llu: %s\n", options.test.c_str(),
              static_cast<unsigned long long>(options.seed), static_cast<unsigned long long>(edge_), what.c_str());
  std::fflush(stdout);
}

// Build and banks

void Bench::reset_bank_thresholds() {
  for (auto& bank : banks_)
    for (int i = 0; i < 8; ++i) bank.thr[i] = kThrReset[i];
}

BankImage Bench::unity_image() const {
  BankImage image;
  for (int i = 0; i < 8; ++i) image.thr[i] = kThrReset[i];
  int mask_words = build.n_phi / 32;
  image.cal.assign(build.n_eta, std::vector<uint32_t>(mask_words + 8, 0));
  image.jet.assign(build.n_eta, std::vector<uint32_t>(8, 0));
  for (int eta = 0; eta < build.n_eta; ++eta)
    for (int m = 0; m < 8; ++m) {
      image.cal[eta][mask_words + m] = TCJ_GAIN_UNITY | (TCJ_GAIN_UNITY << 16);
      image.jet[eta][m] = TCJ_GAIN_UNITY | (TCJ_GAIN_UNITY << 16);
    }
  return image;
}

BankImage Bench::random_image(std::mt19937_64& random, bool near_unity) const {
  BankImage image = unity_image();
  auto pick = [&random](int low, int high) { return static_cast<uint32_t>(low + random() % (high - low + 1)); };
  auto gain = [&]() { return near_unity ? pick(470, 560) : pick(256, 1023); };

  // Draw thresholds that still let objects through
  image.thr[0] = pick(64, 1600);
  image.thr[1] = pick(0, 200);
  image.thr[2] = pick(64, 900);
  image.thr[3] = pick(0, 200);
  image.thr[4] = pick(0, 7) | ((random() % 4 == 0) ? TCJ_EG_CUTS_SHAPE_EN : 0u);
  image.thr[5] = TCJ_ISO(pick(0, 2000), pick(0, 255));
  image.thr[6] = pick(0, 200);
  image.thr[7] = TCJ_ISO(pick(0, 3000), pick(0, 255));

  // Draw gains and a sparse dead-tower mask
  int mask_words = build.n_phi / 32;
  for (int eta = 0; eta < build.n_eta; ++eta) {
    for (int w = 0; w < mask_words; ++w)
      for (int bit = 0; bit < 32; ++bit)
        if (random() % 100 == 0) image.cal[eta][w] |= 1u << bit;
    for (int m = 0; m < 8; ++m) {
      image.cal[eta][mask_words + m] = gain() | (gain() << 16);
      image.jet[eta][m] = gain() | (gain() << 16);
    }
  }
  return image;
}

BankImage Bench::image_of_bank(int bank) const {
  BankImage image = unity_image();
  image.thr = banks_[bank].thr;
  for (int eta = 0; eta < build.n_eta; ++eta) {
    for (size_t w = 0; w < image.cal[eta].size(); ++w) image.cal[eta][w] = banks_[bank].cal[eta][w].value;
    for (int w = 0; w < 8; ++w) image.jet[eta][w] = banks_[bank].jet[eta][w].value;
  }
  return image;
}

tcjm::Bank Bench::model_bank(int bank, bool* known) const {
  const BankState& state = banks_[bank];
  tcjm::Bank model = tcjm::unity_bank(build);
  bool all_known = true;

  // Convert thresholds
  model.thr.jet_seed_thr = state.thr[0] & 0xFFFF;
  model.thr.ht_thr = state.thr[1] & 0xFFFF;
  model.thr.eg_seed_thr = state.thr[2] & 0xFFFF;
  model.thr.eg_clus_thr = state.thr[3] & 0xFFFF;
  model.thr.eg_hoe_max = state.thr[4] & 7;
  model.thr.eg_shape_en = (state.thr[4] >> 8) & 1;
  model.thr.eg_iso_base = state.thr[5] & 0xFFFF;
  model.thr.eg_iso_slope = (state.thr[5] >> 16) & 0xFF;
  model.thr.tau_clus_thr = state.thr[6] & 0xFFFF;
  model.thr.tau_iso_base = state.thr[7] & 0xFFFF;
  model.thr.tau_iso_slope = (state.thr[7] >> 16) & 0xFF;

  // Convert rows
  int mask_words = build.n_phi / 32;
  for (int eta = 0; eta < build.n_eta; ++eta) {
    bool bad = false;
    for (int w = 0; w < mask_words + 8; ++w) {
      const StoredWord& word = state.cal[eta][w];
      all_known = all_known && word.known;
      bad = bad || word.bad_parity;
      if (w < mask_words) {
        for (int bit = 0; bit < 32; ++bit) model.cal_mask[eta][32 * w + bit] = (word.value >> bit) & 1;
      } else {
        int m = w - mask_words;
        model.cal_gain[eta][2 * m] = word.value & 0x3FF;
        model.cal_gain[eta][2 * m + 1] = (word.value >> 16) & 0x3FF;
      }
    }
    model.cal_row_bad[eta] = bad;

    bad = false;
    for (int m = 0; m < 8; ++m) {
      const StoredWord& word = state.jet[eta][m];
      all_known = all_known && word.known;
      bad = bad || word.bad_parity;
      model.jet_gain[eta][2 * m] = word.value & 0x3FF;
      model.jet_gain[eta][2 * m + 1] = (word.value >> 16) & 0x3FF;
    }
    model.jet_row_bad[eta] = bad;
  }
  if (known) *known = all_known;
  return model;
}

// Clock

void Bench::step() {
  if (before_edge) before_edge(edge_);

  // Keep the timing model one edge ahead of the pins
  while (pin_queue_.size() < 2) {
    uint64_t at = queued_edge_++;
    TimingPins pins = timing_pins_for(at);
    pin_queue_.push_back(pins);
    timing_lookahead(at, pins);
  }

  // Count simulation time in edges, so design messages name the edge
  drive_inputs();
  top_->clk = 0;
  context_->time(10 * edge_);
  top_->eval();
  sample_outputs();
  process_edge();
  top_->clk = 1;
  context_->time(10 * edge_ + 5);
  top_->eval();

  pin_queue_.pop_front();
  ++edge_;
  if ((edge_ & 0xFF) == 0) prune_events();
}

void Bench::run(long cycles) {
  for (long i = 0; i < cycles; ++i) step();
}

void Bench::run_until_edge(uint64_t target) {
  while (edge_ < target) step();
}

void Bench::run_events(long count) {
  long target = events_finalized_ + count;
  long guard = 0;
  while (events_finalized_ < target) {
    step();
    if (++guard > count * 8L * build.n_eta + 100000) {
      check(false, "events do not progress");
      return;
    }
  }
}

// Run in chunks, noting the progress after each
void Bench::run_events_in_chunks(long total, long chunk, const char* kind,
                                 const std::function<std::string()>& extra) {
  for (long done = 0; done < total;) {
    const long count = std::min(chunk, total - done);
    run_events(count);
    done += count;
    const std::string more = extra ? ", " + extra() : std::string();
    note("%ld of %ld %s%s", done, total, kind, more.c_str());
  }
}

void Bench::run_until_event_started(long index) {
  while (true) {
    const Event* found = event(index);
    if (found && edge_ > found->edge) return;
    step();
  }
}

void Bench::drain() {
  uint64_t last = edge_;
  for (auto& item : expected_words_) last = std::max(last, item.first);
  for (const Event& e : events_)
    if (!e.finalized && !e.dropped) last = std::max(last, e.edge + build.frame_l() + build.frame_words() + 4);
  run_until_edge(last + 4);
}

// Timing stimulus

TimingPins Bench::timing_pins_for(uint64_t at) {
  TimingPins pins;
  pins.rst_n = rst_n_pin_;
  pins.strobe = strobe_pin(at);
  auto found = resync_at_.find(at);
  if (found != resync_at_.end()) {
    pins.resync = true;
    resync_at_.erase(found);
  }
  long target = gen_length_ + gen_next_shift_;
  if (pins.strobe && markers_on_) {
    ++gen_bunch_;
    if (gen_bunch_ >= target) {
      // A dropped marker keeps the nominal phase, a shifted one starts a new orbit
      if (!gen_drop_next_ && gen_marker_offset_ == 0) pins.marker = true;
      if (!gen_drop_next_ && gen_marker_offset_ > 0) gen_late_marker_ = at + gen_marker_offset_;
      gen_bunch_ = 0;
      gen_drop_next_ = false;
      gen_next_shift_ = 0;
      gen_marker_offset_ = 0;
    }
  } else if (markers_on_ && gen_marker_offset_ < 0 && !gen_drop_next_ && strobe_pin(at + 1) &&
             gen_bunch_ + 1 >= target) {
    // Drive an early marker on the edge before its strobe
    pins.marker = true;
    gen_drop_next_ = true;
  }
  if (at == gen_late_marker_) {
    pins.marker = true;
    gen_late_marker_ = UINT64_MAX;
  }

  // Add a marker placed by a test, which starts a new stimulus orbit when it meets a strobe
  if (marker_at_.erase(at)) {
    pins.marker = true;
    if (pins.strobe) gen_bunch_ = 0;
  }
  return pins;
}

bool Bench::strobe_pin(uint64_t pin_edge) const { return strobes_on_ && ((pin_edge - strobe_phase_) % 2 == 0); }

void Bench::schedule_resync(uint64_t resync_edge) {
  if (resync_edge == 0) throw std::runtime_error("resync edge 0 has no pin edge before it");
  schedule_resync_pin(resync_edge - 1);
}

void Bench::schedule_resync_pin(uint64_t pin_edge) {
  if (pin_edge < queued_edge_) throw std::runtime_error("resync scheduled too late");
  resync_at_[pin_edge] = true;
}

void Bench::schedule_marker_pin(uint64_t pin_edge) {
  if (pin_edge < queued_edge_) throw std::runtime_error("marker scheduled too late");
  marker_at_.insert(pin_edge);
}

void Bench::start_markers_aligned() {
  // Place the first marker where the block's flywheel wraps, so it is a good marker. A strobe already in the
  // input flops counts before the first strobe that the generator drives.
  long bunch = t_bunch_;
  if (t_captured_.strobe) bunch = t_first_strobe_ || t_bunch_ >= t_length_live_ - 1 ? 0 : t_bunch_ + 1;
  gen_length_ = t_length_live_;
  gen_bunch_ = bunch;
  gen_next_shift_ = 0;
  gen_drop_next_ = false;
  gen_marker_offset_ = 0;
  markers_on_ = true;
}

void Bench::drop_next_marker() { gen_drop_next_ = true; }

void Bench::shift_next_marker(int strobes) { gen_next_shift_ = strobes; }

void Bench::offset_next_marker(int pin_edges) {
  if (pin_edges < -1 || pin_edges > 1) throw std::runtime_error("marker offset beyond one edge");
  gen_marker_offset_ = pin_edges;
}

// Timing model, run one edge ahead of the clock

void Bench::timing_lookahead(uint64_t at, const TimingPins& pins) {
  EdgeTiming timing;
  timing.valid = true;

  // Act on the pins the input flops took at the edge before, and take this edge's pins unless rst_n is low
  const TimingPins sampled = t_captured_;
  t_captured_ = TimingPins();
  if (pins.rst_n) {
    t_captured_.strobe = pins.strobe;
    t_captured_.marker = pins.marker;
    t_captured_.resync = pins.resync;
  }
  if (!pins.rst_n) {
    t_in_reset_ = true;
    t_first_strobe_ = true;
    t_bunch_ = 0;
    t_orbit_ = 0;
    t_synced_ = false;
    t_marker_error_ = false;
    t_length_live_ = TCJ_ORBIT_LENGTH_RESET;
    t_slot_live_ = 0;
    t_strobes_since_resync_ = 0;
    t_resync_flag_ = false;
    t_drain_check_ = false;
    t_have_last_ = false;
    t_started_ = 0;
    edge_timing_[at] = timing;
    return;
  }
  t_in_reset_ = false;
  if (!configured_) {
    edge_timing_[at] = timing;
    return;
  }

  bool match = false;
  if (sampled.strobe) {
    timing.strobe = true;
    uint32_t orbit_before = t_orbit_;
    if (t_first_strobe_) {
      t_first_strobe_ = false;
      t_bunch_ = 0;
      if (sampled.marker) {
        timing.marker = true;
        t_synced_ = true;
      }
    } else {
      int previous = t_bunch_;
      int length = t_length_live_;
      if (sampled.marker) {
        timing.marker = true;
        t_bunch_ = 0;
        if (previous == length - 1) {
          ++t_orbit_;
          timing.good_marker = true;
        } else {
          if (previous >= length / 2) ++t_orbit_;
          if (t_synced_) timing.marker_error = true;
        }
        t_synced_ = true;
      } else if (previous == length - 1) {
        t_bunch_ = 0;
        ++t_orbit_;
        if (t_synced_) timing.marker_error = true;
      } else {
        t_bunch_ = previous + 1;
      }
    }
    if (timing.good_marker) t_marker_error_ = false;
    if (timing.marker_error) t_marker_error_ = true;
    timing.advance = t_orbit_ != orbit_before;

    long rotation = t_strobes_since_resync_ % (build.n_eta / 2);
    ++t_strobes_since_resync_;
    match = rotation == t_slot_live_ && !sampled.resync;
  }
  timing.bunch = t_bunch_;
  timing.orbit = t_orbit_;

  if (sampled.resync) {
    timing.resync = true;
    t_strobes_since_resync_ = 0;
    t_slot_live_ = static_cast<int>(reg_slot_);
    t_length_live_ = static_cast<int>(reg_orbit_length_);
    t_resync_flag_ = true;
    t_drain_check_ = true;
  }

  edge_timing_[at] = timing;
  if (match) {
    uint64_t earliest = t_last_event_ + build.n_eta + build.d_min();
    if (t_drain_check_ && t_have_last_ && at < earliest) {
      edge_timing_[at].slot_drop = true;
      create_event(at, false);
    } else {
      t_have_last_ = true;
      t_last_event_ = at;
      t_drain_check_ = false;
      create_event(at, true);
    }
  }
}

uint64_t Bench::gen_word_spares() {
  if (!spare_bits_) return 0;
  uint64_t spares = 0;
  uint64_t draw = rng();
  for (int s = 0; s < 4; ++s) spares |= ((draw >> (3 * s)) & 7ull) << (16 * s + 13);
  return spares;
}

void Bench::create_event(uint64_t at, bool started) {
  Event e;
  e.index = next_index_++;
  e.source_epoch = source_epoch;
  e.edge = at;
  e.started = started;
  e.bunch = static_cast<uint16_t>(t_bunch_);
  e.orbit = t_orbit_;
  if (started) {
    e.tag = static_cast<uint32_t>(t_started_++ & 7);
    if (t_marker_error_) e.flags |= tcjm::FLAG_BUNCH;
    if (t_resync_flag_) e.flags |= tcjm::FLAG_RESYNC;
    t_resync_flag_ = false;
  }
  edge_timing_[at].event = e.index;

  // Apply the lane schedules of this event
  int lanes = n_lanes;
  auto changes = lead_changes_.find(e.index);
  if (changes != lead_changes_.end()) {
    for (auto& change : changes->second) stim_lead_[change.first] = change.second;
    lead_changes_.erase(changes);
  }
  e.lead = stim_lead_;
  e.drop_word.assign(lanes, -1);
  auto drops = valid_drops_.find(e.index);
  if (drops != valid_drops_.end()) {
    for (auto& drop : drops->second) e.drop_word[drop.first] = drop.second;
    valid_drops_.erase(drops);
  }

  // Pack the towers and form the sideband
  e.towers = source(e);
  e.words = tcjm::pack_lanes(build, e.towers);
  e.crc.assign(lanes, 0);
  for (int lane = 0; lane < lanes; ++lane) {
    for (auto& word : e.words[lane]) word |= gen_word_spares();
    e.crc[lane] = tcjm::crc16_words(e.words[lane]);
  }
  auto faults = crc_faults_.find(e.index);
  if (faults != crc_faults_.end()) {
    for (int lane : faults->second) e.crc[lane] ^= 0x0101;
    crc_faults_.erase(faults);
  }

  e.zero.assign(lanes, 0);
  e.active_lead.assign(lanes, kNoLead);
  e.lock_try.assign(lanes, 0);
  e.checked_words.assign(lanes, 0);
  e.seen_words.assign(lanes, std::vector<uint64_t>(build.n_eta, 0));
  e.last_input_edge = at;
  for (int lane = 0; lane < lanes; ++lane) {
    uint64_t last = at + e.lead[lane] + build.n_eta - 1;
    if (e.drop_word[lane] == build.n_eta - 1) --last;
    e.last_input_edge = std::max(e.last_input_edge, last);
  }
  events_.push_back(std::move(e));
}

void Bench::set_lead_from(long event_index, int lane, int lead) { lead_changes_[event_index][lane] = lead; }

void Bench::drop_valid(long event_index, int lane, int word) {
  valid_drops_[event_index].push_back({lane, word});
}

void Bench::corrupt_crc(long event_index, int lane) { crc_faults_[event_index].push_back(lane); }

// Pins

void Bench::drive_inputs() {
  const TimingPins& pins = pin_queue_.front();
  top_->rst_n = pins.rst_n;
  top_->bx_strobe = pins.strobe;
  top_->orbit_marker = pins.marker;
  top_->resync = pins.resync;

  // Drive every lane, the latest event winning a collision
  lane_pins_for(edge_);
  std::vector<LanePins>& lanes = pin_history_[edge_];
  for (int lane = 0; lane < n_lanes; ++lane) {
    put_u64(top_->rx_data, lane, lanes[lane].data);
    put_bit(top_->rx_valid, lane, lanes[lane].valid);
    put_bit(top_->rx_first, lane, lanes[lane].first);
    put_u16(top_->rx_crc, lane, lanes[lane].crc);
  }

  // Drive the APB request
  ApbState& apb = *apb_;
  if (!apb.active && apb.pending && edge_ >= apb.not_before) {
    apb.active = true;
    apb.pending = false;
    apb.access = false;
    apb.setup_edge = edge_;
    apb_abandoned_ = false;
    apb.acted = false;
    apb.fill = static_cast<uint32_t>(rng());
    apb.prot = static_cast<uint8_t>(rng() & 7);
  }
  if (apb.active) {
    // Hold every request signal from setup to the end of the access
    top_->psel = 1;
    top_->penable = apb.access;
    top_->pwrite = apb.request.write;
    top_->paddr = static_cast<uint16_t>(apb.request.addr);
    top_->pwdata = apb.request.write ? apb.request.wdata : apb.fill;
    top_->pstrb = apb.request.write ? apb.request.strb : 0;
    top_->pprot = apb.prot;
  } else if (apb_reset_probe_ && !pins.rst_n) {
    // Offer a transfer while in reset, which must not be taken
    top_->psel = 1;
    top_->penable = edge_ & 1;
    top_->pwrite = 0;
    top_->paddr = TCJ_ID;
    top_->pstrb = 0;
    top_->pprot = 0;
  } else {
    top_->pprot = static_cast<uint8_t>(rng() & 7);
    top_->psel = 0;
    top_->penable = 0;
    top_->pwrite = rng() & 1;
    top_->paddr = static_cast<uint16_t>(rng());
    top_->pwdata = static_cast<uint32_t>(rng());
    top_->pstrb = static_cast<uint8_t>(rng() & 0xF);
  }
}

void Bench::lane_pins_for(uint64_t at) {
  std::vector<LanePins> lanes(n_lanes);
  for (int lane = 0; lane < n_lanes; ++lane) {
    LanePins& pins = lanes[lane];
    pins.data = rng();
    pins.crc = static_cast<uint16_t>(rng());
    const Event* owner = nullptr;
    int owner_word = -1;
    for (auto it = events_.rbegin(); it != events_.rend(); ++it) {
      if (it->edge + build.n_eta + 4 < at) break;
      long word = static_cast<long>(at) - static_cast<long>(it->edge) - it->lead[lane];
      if (word >= 0 && word < build.n_eta) {
        owner = &*it;
        owner_word = static_cast<int>(word);
        break;
      }
    }
    if (!owner || owner->drop_word[lane] == owner_word || lanes_silent_) continue;
    pins.valid = true;
    pins.first = owner_word == 0;
    pins.data = owner->words[lane][owner_word];
    if (owner_word == build.n_eta - 1) pins.crc = owner->crc[lane];
  }
  pin_history_[at] = lanes;
}

void Bench::sample_outputs() {
  outputs_prdata_ = top_->prdata;
  outputs_pready_ = top_->pready;
  outputs_pslverr_ = top_->pslverr;
  outputs_irq_ = top_->irq;
}

// Edge processing

void Bench::process_edge() {
  const uint64_t t = edge_;
  const TimingPins& pins = pin_queue_.front();
  ApbState& apb = *apb_;

  // Hold everything in reset while rst_n is low
  if (!pins.rst_n) {
    const bool first_low = !reset_seen_ || reset_release_edge_ != 0;
    if (first_low) {
      reset_low_edge_ = t;
      reset_release_edge_ = 0;
      dont_care_edge_ = t;
    }
    reset_seen_ = true;

    // End an open transfer before the reset clears the state it was decided on
    if (apb.active) apb_reset_cut(t, first_low);
    hard_reset_now(t);
    if (spy_reset) spy_reset(t, true);
    if (t > reset_low_edge_) {
      if (outputs_pready_ || outputs_pslverr_) {
        Mismatch m;
        m.what = "APB answered during rst_n";
        m.expected = "pready=0 pslverr=0";
        m.seen = std::string("pready=") + (outputs_pready_ ? "1" : "0") + " pslverr=" + (outputs_pslverr_ ? "1" : "0");
        fail(m);
      }
      if (outputs_irq_) check(false, "irq low during rst_n");
    }
    check_frame_pins(t);
    visible_.push_back(visible_now());
    if (visible_.size() > 8) visible_.pop_front();
    return;
  }
  if (reset_seen_ && reset_release_edge_ == 0) reset_release_edge_ = t;

  // Decide a RAM window access at its setup edge, before this edge's updates
  if (apb.active && !apb.access && t == apb.setup_edge) apb_window_setup(t);

  // An abandoned transfer gets no answer, so pready and pslverr stay low until the next transfer
  if (apb_abandoned_ && !apb.active && (outputs_pready_ || outputs_pslverr_)) {
    Mismatch m;
    m.what = "APB answer after a transfer abandoned by rst_n";
    m.expected = "pready=0 pslverr=0";
    m.seen = std::string("pready=") + (outputs_pready_ ? "1" : "0") + " pslverr=" + (outputs_pslverr_ ? "1" : "0");
    fail(m);
    apb_abandoned_ = false;
  }
  counters_edge_start_ = counters_;
  lane_cnt_edge_start_ = lane_cnt_;

  // Apply a soft reset requested one edge before
  if (soft_reset_at_ >= 0 && static_cast<uint64_t>(soft_reset_at_) == t) soft_reset_now(t);

  // Timing of this edge
  auto timing_it = edge_timing_.find(t);
  EdgeTiming timing = timing_it != edge_timing_.end() ? timing_it->second : EdgeTiming();
  if (timing.strobe) {
    bunch_ = timing.bunch;
    orbit_ = timing.orbit;
    if (timing.marker) synced_ = true;
  }
  if (timing.marker_error) {
    ++counters_[TCJ_CNT_MARKER];
    irq_status_ |= TCJ_IRQ_MARKER;
  }
  if (timing.marker && options.verbose) note("orbit marker, orbit %u", orbit_);
  if (timing.marker) {
    marker_seen_ = true;
    last_marker_edge_ = t;
  }
  if (timing.resync && options.verbose) note("resync");
  if (timing.resync)
    for (auto& lane : lanes_) lane.state = LaneState::Unlocked;
  if (timing.slot_drop) {
    ++counters_[TCJ_CNT_SLOT_DROP];
    irq_status_ |= TCJ_IRQ_SLOT_DROP;
  }

  // Count a copy disagreement of the previous edge
  if (copy_mismatch_edges_.erase(t - 1)) {
    if (counters_[TCJ_CNT_TMR] != 0xFFFFFFFFu) ++counters_[TCJ_CNT_TMR];
    irq_status_ |= TCJ_IRQ_TMR;
  }

  // Swap the banks at the armed orbit
  if (timing.advance && arm_pending_ && orbit_ == arm_value_) {
    live_bank_ ^= 1;
    arm_pending_ = false;
    irq_status_ |= TCJ_IRQ_SWAP;
    copy_pending_ = true;
    copy_event_ = -1;
    swap_edge_ = t;
  }

  // Resolve a lock code voted by a double upset: the refill goes on, or else the code acts as after a cancel
  if (lock_upset_edge_ != 0 && t == lock_upset_edge_) {
    lock_upset_edge_ = 0;
    arm_pending_ = false;
    cancel_unlock_edge_ = 0;
    bool refilling = copy_pending_ && swap_edge_ + 1 < t;
    if (swap_edge_ + 1 != t && !refilling) {
      irq_status_ |= TCJ_IRQ_UNLOCK;
      // A swap let through at this edge by the voted ARM_PENDING still takes its refill
      idle_locked_ = swap_edge_ == t;
      copy_pending_ = idle_locked_;
      if (!copy_pending_) copy_event_ = -1;
    }
  }

  // Start the event of this edge
  if (timing.event >= 0) {
    Event* e = event_mut(timing.event);
    if (e && e->started && !e->dropped) {
      e->bank = live_bank_;
      e->bank_model = model_bank(live_bank_, &e->data_known);
      if (copy_pending_ && copy_event_ < 0) copy_event_ = e->index;

      // A lane not locked tries to lock on the first event at or after a marker, whenever it lost its lock
      bool marker_before = marker_seen_ && (!event_seen_ || last_marker_edge_ > last_event_start_);
      for (int lane = 0; lane < n_lanes; ++lane) {
        if (e->active_lead[lane] != kNoLead) continue;
        // A lane failed by the previous event's CRC stays failed on this event, as the design does
        if (lanes_[lane].state != LaneState::Locked && marker_before && e->zero[lane] == 0)
          e->lock_try[lane] = 1;
        else
          e->zero[lane] = word_mask(build.n_eta);
      }
      e->registered = true;
      event_seen_ = true;
      last_event_start_ = t;
    }
  }

  // Register the locked lanes of the next edge's event first, because a lane one cycle early sends word 0 now
  auto next_timing = edge_timing_.find(t + 1);
  if (next_timing != edge_timing_.end() && next_timing->second.event >= 0) {
    Event* next = event_mut(next_timing->second.event);
    if (next && next->started && !next->dropped)
      for (int lane = 0; lane < n_lanes; ++lane)
        if (lanes_[lane].state == LaneState::Locked) next->active_lead[lane] = lanes_[lane].lead;
  }

  check_lane_words(t);

  // Act on a spy access two edges before it completes, which is one edge before the edge to come
  if (apb.active && apb.access && !apb.acted && apb.request.addr >= kSpyBase && spy_predict &&
      t == apb.setup_edge + SPY_WAITS + apb.request.held_waits)
    apb_act(apb.request, t + 1);

  // Complete the APB transfer of this edge
  if (apb.active) {
    if (apb.access && outputs_pready_) {
      apb_answer(t);
    } else if (apb.access && t - apb.setup_edge > kApbTimeout) {
      Mismatch m;
      m.what = "APB transfer never completed at address " + hex32(apb.request.addr);
      m.expected = "pready";
      m.seen = "none";
      fail(m);
      apb.active = false;
      apb.done = true;
      apb.result.error = true;
      apb.result.edge = t;
    } else {
      apb.access = true;
    }
  }

  // Open the lock one edge after a cancel
  if (cancel_unlock_edge_ != 0 && t == cancel_unlock_edge_) {
    cancel_unlock_edge_ = 0;
    if (!arm_pending_ && !copy_pending_) {
      idle_locked_ = false;
      irq_status_ |= TCJ_IRQ_UNLOCK;
    }
  }

  // End the bank lock with the copy event's last frame word
  if (copy_event_ >= 0) {
    const Event* copy = event(copy_event_);
    if (copy && !copy->dropped &&
        t == copy->edge + build.frame_l() + build.frame_words() - 1) {
      int idle = live_bank_ ^ 1;
      int live = live_bank_;
      banks_[idle].thr = banks_[live].thr;
      for (int eta = 0; eta < build.n_eta; ++eta) {
        bool bad_cal = false, bad_jet = false;
        for (auto& word : banks_[live].cal[eta]) bad_cal = bad_cal || word.bad_parity || !word.known;
        for (auto& word : banks_[live].jet[eta]) bad_jet = bad_jet || word.bad_parity || !word.known;
        banks_[idle].cal[eta] = banks_[live].cal[eta];
        banks_[idle].jet[eta] = banks_[live].jet[eta];
        // The spec leaves open what the copy stores for a row read with bad parity
        if (bad_cal)
          for (auto& word : banks_[idle].cal[eta]) word.known = false;
        if (bad_jet)
          for (auto& word : banks_[idle].jet[eta]) word.known = false;
      }
      idle_locked_ = false;
      copy_pending_ = false;
      copy_event_ = -1;
      irq_status_ |= TCJ_IRQ_UNLOCK;
    }
  }

  check_frame_pins(t);

  // Close the events whose words have all arrived
  for (Event& e : events_)
    if (!e.finalized && e.edge + build.n_eta + 1 == t) finalize_event(e);
  if (spy_edge) spy_edge(t);

  visible_.push_back(visible_now());
  if (visible_.size() > 8) visible_.pop_front();
}

Bench::Visible Bench::visible_now() const {
  Visible v;
  v.status = (live_bank_ ? TCJ_STATUS_LIVE_BANK : 0) | (arm_pending_ ? TCJ_STATUS_ARM_PENDING : 0) |
             (idle_locked_ ? TCJ_STATUS_IDLE_LOCKED : 0) | (synced_ ? TCJ_STATUS_SYNCED : 0);
  v.orbit = orbit_;
  v.thr_idle = banks_[live_bank_ ^ 1].thr;
  v.thr_live = banks_[live_bank_].thr;
  return v;
}

void Bench::hard_reset_now(uint64_t t) {
  for (Event& e : events_)
    if (e.edge <= t) e.dropped = true;
  for (auto it = expected_words_.begin(); it != expected_words_.end();)
    it = it->first >= t ? expected_words_.erase(it) : std::next(it);
  frame_order_.clear();
  for (auto& lane : lanes_) lane = LaneModel();
  marker_seen_ = false;
  event_seen_ = false;
  live_bank_ = 0;
  arm_pending_ = false;
  arm_value_ = 0;
  idle_locked_ = false;
  copy_pending_ = false;
  copy_event_ = -1;
  cancel_unlock_edge_ = 0;
  lock_upset_edge_ = 0;
  reset_bank_thresholds();
  reg_ctrl_ = 0;
  reg_orbit_length_ = TCJ_ORBIT_LENGTH_RESET;
  reg_slot_ = 0;
  reg_irq_enable_ = 0;
  irq_status_ = 0;
  lane_fail_ = 0;
  lane_crc_ = 0;
  counters_.clear();
  copy_mismatch_edges_.clear();
  std::fill(lane_cnt_.begin(), lane_cnt_.end(), 0);
  bunch_ = 0;
  orbit_ = 0;
  synced_ = false;
  soft_reset_at_ = -1;
}

void Bench::soft_reset_now(uint64_t t) {
  if (options.verbose) note("soft reset");
  for (Event& e : events_) {
    if (e.edge > t || e.dropped) continue;
    e.dropped = true;
    e.soft_reset_edge = t;
    for (int w = 0; w < build.frame_words(); ++w) {
      uint64_t at = e.edge + build.frame_l() + w;
      auto it = expected_words_.find(at);
      if (at >= t + 1 && it != expected_words_.end() && it->second.event == e.index) expected_words_.erase(it);
    }
    frame_order_.erase(std::remove(frame_order_.begin(), frame_order_.end(), e.index), frame_order_.end());
  }
  for (auto& lane : lanes_) lane.state = LaneState::Unlocked;
  // Forget the markers before the soft reset, whose lock attempts it cancels
  marker_seen_ = false;
  if (spy_reset) spy_reset(t, false);
  if (copy_event_ >= 0) {
    const Event* copy = event(copy_event_);
    if (!copy || copy->dropped) copy_event_ = -1;
  }
  soft_reset_at_ = -1;
}

// Lanes

void Bench::fail_lane(int lane, long event_index, int word, uint64_t at) {
  if (options.verbose)
    note("lane %d fails at word %d of event %ld (edge %llu)", lane, word, event_index, static_cast<unsigned long long>(at));
  for (Event& e : events_) {
    if (e.index < event_index || !e.started || e.dropped) continue;
    if (e.index == event_index) {
      e.zero[lane] |= word_mask(build.n_eta) & ~word_mask(word);
    } else if (e.registered || e.active_lead[lane] != kNoLead) {
      e.zero[lane] = word_mask(build.n_eta);
      e.lock_try[lane] = 0;
    }
    e.active_lead[lane] = kNoLead;
  }
  lanes_[lane].state = LaneState::Failed;
  lane_fail_ |= 1u << lane;
  ++counters_[TCJ_CNT_LANE_FAIL];
  if ((lane_cnt_[lane] & 0xFFFF) != 0xFFFF) ++lane_cnt_[lane];
  irq_status_ |= TCJ_IRQ_LANE;
}

void Bench::check_lane_words(uint64_t t) {
  const int n = build.n_eta;
  for (Event& e : events_) {
    if (!e.started || e.dropped || e.finalized) continue;
    if (e.edge + n + 2 < t || e.edge > t + 1) continue;
    for (int lane = 0; lane < n_lanes; ++lane) {
      // Decide a lock attempt once all three candidate edges are seen
      if (e.lock_try[lane] && t == e.edge + 1) {
        e.lock_try[lane] = 0;
        int found = kNoLead;
        for (int offset = -1; offset <= 1 && found == kNoLead; ++offset) {
          auto history = pin_history_.find(e.edge + offset);
          if (history == pin_history_.end()) continue;
          const LanePins& pins = history->second[lane];
          if (pins.valid && pins.first) found = offset;
        }
        if (found == kNoLead) {
          e.zero[lane] = word_mask(n);
          continue;
        }
        lanes_[lane].state = LaneState::Locked;
        lanes_[lane].lead = found;
        e.active_lead[lane] = found;

        // Check the words that arrived before this edge
        for (uint64_t at = e.edge + found; at < t && e.active_lead[lane] != kNoLead; ++at) {
          int word = static_cast<int>(at - e.edge - found);
          const LanePins& pins = pin_history_[at][lane];
          if (!pins.valid || pins.first != (word == 0)) {
            fail_lane(lane, e.index, word, at);
          } else {
            e.seen_words[lane][word] = pins.data;
            e.checked_words[lane] = word + 1;
          }
        }
      }

      // Check this edge's word of a delivering lane
      int lead = e.active_lead[lane];
      if (lead == kNoLead) continue;
      long word = static_cast<long>(t) - static_cast<long>(e.edge) - lead;
      if (word < 0 || word >= n) continue;
      const LanePins& pins = pin_history_[t][lane];
      if (!pins.valid || pins.first != (word == 0)) {
        fail_lane(lane, e.index, static_cast<int>(word), t);
        continue;
      }
      e.seen_words[lane][word] = pins.data;
      e.checked_words[lane] = static_cast<int>(word) + 1;
      if (word == n - 1) {
        uint16_t crc = tcjm::crc16_words(e.seen_words[lane]);
        if (crc != pins.crc) {
          e.flags |= tcjm::FLAG_CRC;
          e.crc_lanes |= 1u << lane;
          lane_crc_ |= 1u << lane;
          ++counters_[TCJ_CNT_CRC];
          if ((lane_cnt_[lane] >> 16) != 0xFFFF) lane_cnt_[lane] += 1u << 16;
          irq_status_ |= TCJ_IRQ_CRC;
          // The lane fails from the next event on, so this event keeps its towers
          long next_index = e.index + 1;
          e.active_lead[lane] = kNoLead;
          for (Event& later : events_) {
            if (later.index < next_index || !later.started || later.dropped) continue;
            if (later.registered || later.active_lead[lane] != kNoLead) later.zero[lane] = word_mask(n);
            later.active_lead[lane] = kNoLead;
            later.lock_try[lane] = 0;
          }
          lanes_[lane].state = LaneState::Failed;
          lane_fail_ |= 1u << lane;
          ++counters_[TCJ_CNT_LANE_FAIL];
          if ((lane_cnt_[lane] & 0xFFFF) != 0xFFFF) ++lane_cnt_[lane];
          irq_status_ |= TCJ_IRQ_LANE;
        }
      }
    }
  }

  // Forget old pins
  while (!pin_history_.empty() && pin_history_.begin()->first + 8 < t) pin_history_.erase(pin_history_.begin());
}

uint32_t Bench::lane_locked_mask() const {
  uint32_t mask = 0;
  for (int lane = 0; lane < n_lanes; ++lane)
    if (lanes_[lane].state == LaneState::Locked) mask |= 1u << lane;
  return mask;
}

// Events and frames

void Bench::finalize_event(Event& e) {
  e.finalized = true;
  ++events_finalized_;
  if (!e.started || e.dropped) return;

  // Collect what the lanes delivered, zero where masked
  std::vector<std::vector<uint64_t>> delivered(n_lanes, std::vector<uint64_t>(build.n_eta, 0));
  bool lane_flag = false;
  for (int lane = 0; lane < n_lanes; ++lane)
    for (int word = 0; word < build.n_eta; ++word) {
      if (!((e.zero[lane] >> word) & 1) && word < e.checked_words[lane]) {
        delivered[lane][word] = e.seen_words[lane][word];
      } else {
        lane_flag = true;
        e.zeroed_lanes |= 1u << lane;
      }
    }

  // Let playback replace the delivered words
  e.delivered = delivered;
  if (playback) playback(e);
  if (e.played) {
    e.flags = static_cast<uint16_t>((e.flags & ~(tcjm::FLAG_LANE | tcjm::FLAG_CRC)) | tcjm::FLAG_PLAYBACK);
    delivered = e.delivered;
  } else if (lane_flag) {
    e.flags |= tcjm::FLAG_LANE;
  }
  if (options.verbose)
    for (int lane = 0; lane < n_lanes; ++lane)
      if (e.zero[lane] || e.lead[lane] != lanes_[lane].lead)
        note("event %ld edge %llu lane %d zero 0x%llx stimulus lead %d lane lead %d", e.index,
             static_cast<unsigned long long>(e.edge), lane, static_cast<unsigned long long>(e.zero[lane]), e.lead[lane],
             lanes_[lane].lead);

  tcjm::EventIn in;
  in.tower = tcjm::unpack_lanes(build, delivered);
  in.bunch = e.bunch;
  in.orbit = e.orbit;
  in.flags = e.flags;
  if (e.data_known) e.expected = tcjm::run_event(build, e.bank_model, in);
  e.towers = in.tower;
  e.frame_seen.assign(build.frame_words(), {0, 0, 0, 0});

  for (int w = 0; w < build.frame_words(); ++w) {
    FrameSlot slot;
    slot.event = e.index;
    slot.word = w;
    expected_words_[e.edge + build.frame_l() + w] = slot;
  }
  frame_order_.push_back(e.index);
}

void Bench::check_frame_pins(uint64_t t) {
  bool valid = top_->tx_valid, first = top_->tx_first, last = top_->tx_last;
  std::array<uint64_t, 4> data;
  for (int k = 0; k < 4; ++k) data[k] = get_u64(top_->tx_data, k);

  if (t == dont_care_edge_) return;
  auto it = expected_words_.find(t);
  if (it == expected_words_.end()) {
    if (valid || first || last || data[0] || data[1] || data[2] || data[3]) {
      Mismatch m;
      m.what = "output outside a frame";
      m.expected = "idle";
      char text[160];
      std::snprintf(text, sizeof text, "valid=%d first=%d last=%d lane0=%s", valid, first, last, hex(data[0]).c_str());
      m.seen = text;
      for (int k = 0; k < 4; ++k)
        if (data[k]) {
          m.lane = k;
          break;
        }
      fail(m);
    }
    if (last && !frame_order_.empty()) frame_order_.pop_front();
    return;
  }

  FrameSlot slot = it->second;
  expected_words_.erase(it);
  Event* e = event_mut(slot.event);
  if (!e) return;
  const int f = build.frame_words();
  bool expect_first = slot.word == 0, expect_last = slot.word == f - 1;
  if (!valid || first != expect_first || last != expect_last) {
    Mismatch m;
    m.event = e->index;
    m.word = slot.word;
    m.what = "frame control";
    char text[64];
    std::snprintf(text, sizeof text, "valid=1 first=%d last=%d", expect_first, expect_last);
    m.expected = text;
    std::snprintf(text, sizeof text, "valid=%d first=%d last=%d", valid, first, last);
    m.seen = text;
    fail(m);
  }
  e->frame_seen[slot.word] = data;
  if (e->data_known) {
    for (int k = 0; k < 4; ++k) {
      uint64_t expected = e->expected.frame[slot.word][k];
      if (expected != data[k]) {
        Mismatch m;
        m.event = e->index;
        m.word = slot.word;
        m.lane = k;
        m.what = "frame data";
        m.expected = hex(expected);
        m.seen = hex(data[k]);
        fail(m);
        break;
      }
    }
  }
  if (last) {
    // Pair the observed last word with the oldest open frame
    long index = e->index;
    if (!frame_order_.empty()) {
      index = frame_order_.front();
      frame_order_.pop_front();
    }
    const Event* paired = event(index);
    if (paired) {
      long latency = static_cast<long>(t) - static_cast<long>(paired->last_input_edge);
      latencies_.push_back(latency);
      frame_latency_log.push_back({paired->index, latency});
    }
  }
  if (expect_last) {
    e->last_frame_edge = t;
    ++frames_checked_;
    ++counters_[TCJ_CNT_FRAMES];
    if (options.trace_frames > 0 && frames_checked_ <= options.trace_frames) {
      note("event %ld edge %llu bank %d flags 0x%02x known %d", e->index, static_cast<unsigned long long>(e->edge),
           e->bank, e->flags, e->data_known);
      for (int w = 0; w < f; ++w)
        for (int k = 0; k < 4; ++k)
          std::printf("  word %d lane %d expected %s seen %s\n", w, k,
                      e->data_known ? hex(e->expected.frame[w][k]).c_str() : "unknown", hex(e->frame_seen[w][k]).c_str());
    }
    if (dump_file && e->data_known)
      tcjm::dump_event(dump_file, build, e->bank_model, e->towers, e->frame_seen);
    if (on_frame && e->source_epoch == source_epoch) on_frame(*e);
  }
}

void Bench::prune_events() {
  uint64_t horizon = static_cast<uint64_t>(build.frame_l() + build.frame_words() + build.n_eta + 64);
  while (!events_.empty() && events_.front().edge + horizon < edge_ && events_.front().finalized &&
         events_.front().index != copy_event_)
    events_.pop_front();
  while (!edge_timing_.empty() && edge_timing_.begin()->first + 4 < edge_) edge_timing_.erase(edge_timing_.begin());
}

const Event* Bench::event(long index) const {
  if (events_.empty() || index < events_.front().index || index > events_.back().index) return nullptr;
  return &events_[index - events_.front().index];
}

Event* Bench::event_mut(long index) {
  if (events_.empty() || index < events_.front().index || index > events_.back().index) return nullptr;
  return &events_[index - events_.front().index];
}

// Prediction

long Bench::next_event_index() const { return next_index_; }

uint64_t Bench::predict_event_edge(long index) const {
  // Valid only while no resync or reset lies between now and that event
  if (const Event* e = event(index)) return e->edge;
  if (events_.empty()) return 0;
  const Event& last = events_.back();
  return last.edge + static_cast<uint64_t>(index - last.index) * build.n_eta;
}

uint64_t Bench::next_marker_edge(uint64_t after) const {
  // Take the marker edges already timed, then the marker in the input flops, which acts at the next edge
  for (auto& item : edge_timing_)
    if (item.second.marker && item.first > after) return item.first;
  if (t_captured_.strobe && t_captured_.marker && queued_edge_ > after) return queued_edge_;

  // Follow the stimulus without faults from the next pin edge. A marker pin at edge p acts at edge p + 1.
  uint64_t placed = UINT64_MAX;
  for (uint64_t pin : marker_at_)
    if (strobe_pin(pin) && pin + 1 > after) {
      placed = pin + 1;
      break;
    }
  if (!markers_on_ || !strobes_on_) return placed;
  uint64_t at = queued_edge_ - 1;
  long position = gen_bunch_;
  long target = gen_length_ + gen_next_shift_;
  bool skip = gen_drop_next_ || gen_marker_offset_ != 0;
  while (at + 1 < placed) {
    ++at;
    if (!strobe_pin(at)) continue;
    ++position;
    if (position >= target) {
      if (!skip && at + 1 > after) return at + 1;
      skip = false;
      position = 0;
      target = gen_length_;
    }
  }
  return placed;
}

uint64_t Bench::orbit_edge(uint32_t orbit) const {
  // Count good markers from the edge to come
  uint64_t at = edge_ > 0 ? edge_ - 1 : 0;
  for (uint32_t counter = orbit_; static_cast<int32_t>(orbit - counter) > 0 && at != UINT64_MAX; ++counter)
    at = next_marker_edge(at);
  return at;
}

bool Bench::marker_near(uint64_t from, uint64_t to) const {
  for (auto& item : edge_timing_)
    if (item.second.marker && item.first >= from && item.first <= to) return true;
  uint64_t start = std::max<uint64_t>(from, queued_edge_);
  return start > 0 && next_marker_edge(start - 1) <= to;
}

long Bench::quiet_event(long from_index, int margin_events) const {
  // Find an event with no orbit marker from the previous event's start to the next event's start
  for (long index = from_index; index < from_index + 200; ++index) {
    uint64_t start = predict_event_edge(index);
    uint64_t low = start > static_cast<uint64_t>(build.n_eta + 4) ? start - build.n_eta - 4 : 0;
    uint64_t high = start + build.n_eta * margin_events + 4;
    if (!marker_near(low, high)) return index;
  }
  return -1;
}

uint64_t Bench::unlock_edge_prediction() const {
  if (copy_event_ < 0) return 0;
  const Event* copy = event(copy_event_);
  return copy ? copy->edge + build.frame_l() + build.frame_words() - 1 : 0;
}

uint32_t Bench::counter(uint32_t addr) const {
  auto it = counters_.find(addr);
  return it == counters_.end() ? 0 : it->second;
}

// APB

bool Bench::apb_busy() const { return apb_->pending || apb_->active; }

ApbResult Bench::apb(const ApbRequest& request) {
  while (apb_busy()) step();
  apb_->request = request;
  apb_->pending = true;
  apb_->done = false;
  apb_->not_before = 0;
  while (!apb_->done) step();
  return apb_->result;
}

ApbResult Bench::apb_write(uint32_t addr, uint32_t data, uint8_t strb) {
  ApbRequest request;
  request.write = true;
  request.addr = addr;
  request.wdata = data;
  request.strb = strb;
  return apb(request);
}

ApbResult Bench::apb_read(uint32_t addr, bool check_data) {
  ApbRequest request;
  request.addr = addr;
  request.check_data = check_data;
  return apb(request);
}

ApbResult Bench::apb_at(const ApbRequest& request, uint64_t complete_edge) {
  while (apb_busy()) step();
  if (complete_edge < edge_ + 1) throw std::runtime_error("APB completion edge already passed");
  run_until_edge(complete_edge - 1);
  apb_->request = request;
  apb_->pending = true;
  apb_->done = false;
  while (!apb_->done) step();
  return apb_->result;
}

void Bench::expect_read(uint32_t addr, uint32_t value, uint32_t mask) {
  ApbResult result = apb_read(addr, false);
  if (result.error || (result.rdata & mask) != (value & mask)) {
    Mismatch m;
    m.what = "register read at " + hex32(addr);
    m.expected = hex32(value & mask);
    m.seen = result.error ? std::string("PSLVERR") : hex32(result.rdata & mask);
    fail(m);
  }
}

void Bench::expect_error(bool write, uint32_t addr, uint32_t data, uint8_t strb) {
  ApbRequest request;
  request.write = write;
  request.addr = addr;
  request.wdata = data;
  request.strb = strb;
  ApbResult result = apb(request);
  if (!result.error) {
    Mismatch m;
    m.what = std::string(write ? "write" : "read") + " at " + hex32(addr);
    m.expected = "PSLVERR";
    m.seen = "OKAY";
    fail(m);
  }
}

namespace {

enum class Kind { Unmapped, Reg, ThrIdle, ThrLive, CalRow, JetRow, LaneCnt };

struct Target {
  Kind kind = Kind::Unmapped;
  int row = 0;
  int word = 0;
};

}  // namespace

static Target classify(uint32_t addr, const tcjm::Build& build) {
  Target target;
  if (addr & 3) return target;
  int lanes = build.n_lanes();
  if (addr <= TCJ_CNT_TMR) {
    target.kind = Kind::Reg;
  } else if (addr >= 0x100 && addr < 0x100u + 4u * lanes) {
    target.kind = Kind::LaneCnt;
    target.row = (addr - 0x100) / 4;
  } else if (addr >= TCJ_THR_IDLE && addr < TCJ_THR_IDLE + 0x20) {
    target.kind = Kind::ThrIdle;
    target.word = (addr - TCJ_THR_IDLE) / 4;
  } else if (addr >= TCJ_THR_LIVE && addr < TCJ_THR_LIVE + 0x20) {
    target.kind = Kind::ThrLive;
    target.word = (addr - TCJ_THR_LIVE) / 4;
  } else if (addr >= 0x1000 && addr < 0x1000u + 0x40u * build.n_eta) {
    target.row = (addr - 0x1000) / 0x40;
    target.word = ((addr - 0x1000) % 0x40) / 4;
    if (target.word < build.n_phi / 32 + 8) target.kind = Kind::CalRow;
  } else if (addr >= 0x2000 && addr < 0x2000u + 0x20u * build.n_eta) {
    target.kind = Kind::JetRow;
    target.row = (addr - 0x2000) / 0x20;
    target.word = ((addr - 0x2000) % 0x20) / 4;
  }
  return target;
}

bool Bench::apb_predict(const ApbRequest& request, uint64_t at, bool* error, uint32_t* rdata, bool* data_known,
                        bool window_setup) {
  Target target = classify(request.addr, build);
  *error = false;
  *rdata = 0;
  *data_known = false;
  if (request.addr >= kSpyBase && spy_predict) {
    spy_predict(request, at, error, rdata, data_known);
    return true;
  }
  // Register accesses are decided at the setup edge, so reads and write checks see the state after at - 2
  const Visible now = visible_now();
  const Visible& before = visible_.empty() ? now : visible_.back();
  const Visible& older = visible_.size() < 2 ? before : visible_[visible_.size() - 2];
  bool stable = visible_.size() >= 5;
  for (size_t i = visible_.size() >= 5 ? visible_.size() - 5 : 0; i < visible_.size(); ++i)
    stable = stable && visible_[i].status == before.status && visible_[i].orbit == before.orbit &&
             visible_[i].thr_live == before.thr_live && visible_[i].thr_idle == before.thr_idle;
  bool locked = (older.status & TCJ_STATUS_IDLE_LOCKED) != 0;
  int idle = live_bank_ ^ 1;

  // A RAM window access is decided at its setup edge, before that edge's updates: the lock after the edge
  // before, and the rows of the bank that is idle then, whatever happens until it completes
  if (window_setup) locked = (before.status & TCJ_STATUS_IDLE_LOCKED) != 0;

  switch (target.kind) {
    case Kind::Unmapped:
      *error = true;
      return true;
    case Kind::LaneCnt:
      if (request.write) *error = true;
      *rdata = lane_cnt_[target.row];
      return true;
    case Kind::ThrIdle:
      if (request.write && locked) *error = true;
      *rdata = older.thr_idle[target.word];
      *data_known = stable;
      return true;
    case Kind::ThrLive:
      if (request.write) *error = true;
      *rdata = older.thr_live[target.word];
      *data_known = stable;
      return true;
    case Kind::CalRow:
    case Kind::JetRow: {
      if (locked || (request.write && request.strb != 0xF)) {
        *error = true;
        return true;
      }
      const StoredWord& word = target.kind == Kind::CalRow ? banks_[idle].cal[target.row][target.word]
                                                           : banks_[idle].jet[target.row][target.word];
      *rdata = word.value;
      *data_known = word.known;
      return true;
    }
    case Kind::Reg:
      break;
  }

  switch (request.addr) {
    case TCJ_ID:
      if (request.write) *error = true;
      *rdata = TCJ_ID_VALUE;
      *data_known = true;
      break;
    case TCJ_BUILD:
      if (request.write) *error = true;
      *rdata = static_cast<uint32_t>(build.n_eta | (build.n_phi << 8) | (build.jet_win << 16) | (build.n_jet << 20));
      *data_known = configured_;
      break;
    case TCJ_CTRL:
      *rdata = reg_ctrl_ & TCJ_CTRL_PARITY_TEST;
      *data_known = true;
      break;
    case TCJ_STATUS:
      if (request.write) *error = true;
      *rdata = older.status;
      *data_known = stable;
      break;
    case TCJ_ORBIT_LENGTH:
      if (request.write && (request.wdata & 0xFFF) < 2) *error = true;
      *rdata = reg_orbit_length_;
      *data_known = true;
      break;
    case TCJ_SLOT:
      if (request.write && request.wdata >= static_cast<uint32_t>(build.n_eta / 2)) *error = true;
      *rdata = reg_slot_;
      *data_known = true;
      break;
    case TCJ_BUNCH:
      if (request.write) *error = true;
      break;
    case TCJ_ORBIT:
      if (request.write) *error = true;
      *rdata = older.orbit;
      *data_known = stable;
      break;
    case TCJ_ARM:
      // The armed orbit must lead the counter that an ORBIT read at the same edge returns by two
      if (request.write && (locked || static_cast<int32_t>(request.wdata - older.orbit) < 2)) *error = true;
      *rdata = arm_value_;
      *data_known = true;
      break;
    case TCJ_ARM_CANCEL:
      break;
    case TCJ_IRQ_STATUS:
      *rdata = irq_status_;
      break;
    case TCJ_IRQ_ENABLE:
      *rdata = reg_irq_enable_;
      *data_known = true;
      break;
    case TCJ_LANE_LOCKED:
      if (request.write) *error = true;
      *rdata = lane_locked_mask();
      break;
    case TCJ_LANE_FAIL:
      *rdata = lane_fail_;
      break;
    case TCJ_LANE_CRC:
      *rdata = lane_crc_;
      break;
    case TCJ_TIMING:
      if (request.write) *error = true;
      *rdata = static_cast<uint32_t>(reg_l | (reg_f << 8) | (reg_d_min << 16));
      *data_known = configured_;
      break;
    case TCJ_CNT_LANE_FAIL:
    case TCJ_CNT_CRC:
    case TCJ_CNT_CAL_PARITY:
    case TCJ_CNT_JET_PARITY:
    case TCJ_CNT_MARKER:
    case TCJ_CNT_SLOT_DROP:
    case TCJ_CNT_FRAMES:
    case TCJ_CNT_TMR:
      if (request.write) *error = true;
      *rdata = counter(request.addr);
      break;
    default:
      *error = true;
      break;
  }
  return true;
}

void Bench::apb_apply(const ApbRequest& request, uint64_t at) {
  if (request.addr >= kSpyBase && spy_apply) {
    spy_apply(request, at);
    return;
  }
  if (!request.write) return;
  Target target = classify(request.addr, build);
  uint32_t strobe_mask = 0;
  for (int b = 0; b < 4; ++b)
    if ((request.strb >> b) & 1) strobe_mask |= 0xFFu << (8 * b);
  auto merge = [&](uint32_t old, uint32_t field_mask) {
    return (old & ~(strobe_mask & field_mask)) | (request.wdata & strobe_mask & field_mask);
  };
  int idle = live_bank_ ^ 1;

  if (target.kind == Kind::ThrIdle) {
    banks_[idle].thr[target.word] = merge(banks_[idle].thr[target.word], kThrMask[target.word]);
    return;
  }
  if (target.kind == Kind::CalRow || target.kind == Kind::JetRow) {
    bool mask_word = target.kind == Kind::CalRow && target.word < build.n_phi / 32;
    StoredWord& word = target.kind == Kind::CalRow ? banks_[idle].cal[target.row][target.word]
                                                   : banks_[idle].jet[target.row][target.word];
    word.value = request.wdata & (mask_word ? 0xFFFFFFFFu : kGainMask);
    word.known = true;
    word.bad_parity = (reg_ctrl_ & TCJ_CTRL_PARITY_TEST) != 0;
    return;
  }
  if (target.kind != Kind::Reg) return;

  switch (request.addr) {
    case TCJ_CTRL: {
      uint32_t value = merge(0, 0x7);
      reg_ctrl_ = merge(reg_ctrl_, TCJ_CTRL_PARITY_TEST);
      if (value & TCJ_CTRL_SOFT_RESET) soft_reset_at_ = static_cast<long>(at + 1);
      // The counters clear one edge later, and a counter moves two edges after its event, so only the
      // events of this edge stay counted
      if (value & TCJ_CTRL_CNT_CLEAR) {
        for (auto& item : counters_) item.second -= counters_edge_start_[item.first];
        for (size_t lane = 0; lane < lane_cnt_.size() && lane < lane_cnt_edge_start_.size(); ++lane)
          lane_cnt_[lane] = ((lane_cnt_[lane] & 0xFFFF0000u) - (lane_cnt_edge_start_[lane] & 0xFFFF0000u)) |
                            ((lane_cnt_[lane] & 0xFFFFu) - (lane_cnt_edge_start_[lane] & 0xFFFFu));
      }
      break;
    }
    case TCJ_ORBIT_LENGTH:
      reg_orbit_length_ = merge(reg_orbit_length_, 0xFFF);
      break;
    case TCJ_SLOT:
      reg_slot_ = merge(reg_slot_, static_cast<uint32_t>(build.n_eta / 2 - 1));
      break;
    case TCJ_ARM:
      arm_value_ = request.wdata;
      arm_pending_ = true;
      idle_locked_ = true;
      break;
    case TCJ_ARM_CANCEL:
      if ((request.wdata & 1) && arm_pending_) {
        arm_pending_ = false;
        cancel_unlock_edge_ = at + 1;
      }
      break;
    case TCJ_IRQ_STATUS:
      irq_status_ &= ~merge(0, kIrqMask);
      break;
    case TCJ_IRQ_ENABLE:
      reg_irq_enable_ = merge(reg_irq_enable_, kIrqMask);
      break;
    case TCJ_LANE_FAIL:
      lane_fail_ &= ~merge(0, 0xFFFFFFFFu);
      break;
    case TCJ_LANE_CRC:
      lane_crc_ &= ~merge(0, 0xFFFFFFFFu);
      break;
    default:
      break;
  }
}

void Bench::apb_act(const ApbRequest& request, uint64_t complete) {
  ApbState& apb = *apb_;
  apb_predict(request, complete, &apb.error, &apb.rdata, &apb.data_known);
  if (!apb.error) apb_apply(request, complete);
  apb.acted = true;
}

// A RAM window access is decided at its setup edge t from the lock and the idle rows after edge t - 1. A served
// write goes into the bank that is idle then, and the RAM owner takes it at edge t + 1.
void Bench::apb_window_setup(uint64_t t) {
  ApbState& apb = *apb_;
  if (apb.request.addr >= kSpyBase) return;
  Target target = classify(apb.request.addr, build);
  if (target.kind != Kind::CalRow && target.kind != Kind::JetRow) return;
  apb_predict(apb.request, t, &apb.error, &apb.rdata, &apb.data_known, true);
  if (!apb.error) apb_apply(apb.request, t);
  apb.acted = true;
}

// Take the answer on the APB pins at edge t and end the transfer
void Bench::apb_answer(uint64_t t) {
  ApbState& apb = *apb_;
  apb.result.edge = t;
  apb.result.abandoned = false;
  apb.result.error = outputs_pslverr_;
  apb.result.rdata = outputs_prdata_;
  apb.result.waits = static_cast<int>(t - apb.setup_edge) - 1;
  apb.active = false;
  apb.done = true;
  apb_complete(apb.request, apb.result);
}

// rst_n low at edge t with a transfer open. A transfer whose pready is high before the first edge with rst_n
// low completes there with its answer, and the reset then wins over a register write. Every other transfer is
// abandoned without an answer. What it did before edge t stays done: a RAM window write set up with rst_n high
// has gone to the idle bank, and a spy access that the spy acted on at an edge with rst_n high has written
// its buffer, whose rows the reset keeps.
void Bench::apb_reset_cut(uint64_t t, bool first_low) {
  ApbState& apb = *apb_;
  if (first_low && apb.access && outputs_pready_) {
    apb.result = ApbResult();
    apb_answer(t);
    return;
  }

  // The spy acts two edges after the setup edge, plus any wait states a SPY_LANE upset adds. The bench applies
  // an access to the spy model one edge later, so an access acted on just before this edge is applied now.
  const uint64_t spy_act = apb.setup_edge + 2 + static_cast<uint64_t>(apb.request.held_waits);
  if (apb.request.addr >= kSpyBase && spy_predict && apb.access && !apb.acted && t > spy_act)
    apb_act(apb.request, spy_act + 2);
  if (options.verbose)
    note("APB %s %s set up at edge %llu abandoned by rst_n", apb.request.write ? "write" : "read",
         hex32(apb.request.addr).c_str(), static_cast<unsigned long long>(apb.setup_edge));
  apb.result = ApbResult();
  apb.result.edge = t;
  apb.result.abandoned = true;
  apb.result.waits = apb.access ? static_cast<int>(t - apb.setup_edge) - 1 : 0;
  apb.active = false;
  apb.done = true;
  apb_abandoned_ = true;
}

void Bench::apb_complete(const ApbRequest& request, const ApbResult& result) {
  ApbState& apb = *apb_;
  if (!apb.acted) apb_act(request, result.edge);
  const bool error = apb.error, data_known = apb.data_known;
  const uint32_t rdata = apb.rdata;
  Target target = classify(request.addr, build);
  bool window = target.kind == Kind::CalRow || target.kind == Kind::JetRow;
  const char* direction = request.write ? "write" : "read";

  // Check the wait states: three on every spy access and two more on a served spy window read, five on a
  // served RAM window access, none otherwise
  bool spy = request.addr >= kSpyBase && spy_predict;
  bool spy_window_read = spy && !request.write && !error && request.addr >= kSpyInBase && request.addr < kSpyEnd;
  int waits = spy ? SPY_WAITS + request.held_waits + (spy_window_read ? SPY_READ_EXTRA_WAITS : 0)
                  : (window && !error ? WINDOW_WAITS : 0);
  if ((spy || target.kind != Kind::Unmapped) && result.waits != waits) {
    Mismatch m;
    m.what = std::string(spy ? "spy " : (window ? "RAM window " : "register ")) + direction + " wait states at " +
             hex32(request.addr);
    m.expected = std::to_string(waits);
    m.seen = std::to_string(result.waits);
    fail(m);
  }

  // Check the response
  if (result.error != error) {
    Mismatch m;
    m.what = std::string("APB ") + direction + " response at " + hex32(request.addr) + " data " + hex32(request.wdata);
    m.expected = error ? "PSLVERR" : "OKAY";
    m.seen = result.error ? "PSLVERR" : "OKAY";
    fail(m);
  }
  if (!request.write && !error && !result.error && data_known && request.check_data && result.rdata != rdata) {
    Mismatch m;
    m.what = std::string("APB read data at ") + hex32(request.addr);
    m.expected = hex32(rdata);
    m.seen = hex32(result.rdata);
    fail(m);
  }
  if (options.verbose)
    note("APB %s %s data %s -> %s%s", direction, hex32(request.addr).c_str(),
         hex32(request.write ? request.wdata : result.rdata).c_str(), result.error ? "PSLVERR" : "OKAY",
         result.error != error ? " (unexpected)" : "");
}

// Bring-up

void Bench::load_idle_bank(const BankImage& image) {
  for (int i = 0; i < 8; ++i) apb_write(TCJ_THR_IDLE + 4 * i, image.thr[i]);
  for (int eta = 0; eta < build.n_eta; ++eta) {
    for (size_t w = 0; w < image.cal[eta].size(); ++w) apb_write(TCJ_CAL_ROW(eta, w), image.cal[eta][w]);
    for (int w = 0; w < 8; ++w) apb_write(TCJ_JET_ROW(eta, w), image.jet[eta][w]);
  }
}

uint32_t Bench::arm_ahead(int orbits) {
  if (orbits < 2) throw std::runtime_error("ARM must name an orbit at least two ahead");
  for (int attempt = 0; attempt < 4; ++attempt) {
    // Keep clear of an orbit boundary so the target is still ahead when the write completes
    uint64_t marker = next_marker_edge(edge_);
    if (marker != UINT64_MAX && marker <= edge_ + 6) run_until_edge(marker + 2);
    uint32_t target = orbit_ + orbits;
    ApbResult result = apb_write(TCJ_ARM, target);
    if (!result.error) return target;
  }
  check(false, "ARM write accepted");
  return 0;
}

void Bench::upset_bank_lock(int code) {
  if (code < 3 || code > 7)
    throw std::runtime_error("bank lock code " + std::to_string(code) + " is not one of 3 to 7");
  arm_pending_ = (code & 1) != 0;
  idle_locked_ = true;
  lock_upset_edge_ = edge_;
  show_lock_in_visible();
}

void Bench::upset_arm_pending() {
  arm_pending_ = idle_locked_ = true;
  show_lock_in_visible();
}

void Bench::show_lock_in_visible() {
  // An access set up at the edge to come, a register access or a RAM window access, sees the voted lock
  if (visible_.empty()) return;
  uint32_t& status = visible_.back().status;
  status = (status & ~(TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED)) | (arm_pending_ ? TCJ_STATUS_ARM_PENDING : 0) |
           (idle_locked_ ? TCJ_STATUS_IDLE_LOCKED : 0);
}

void Bench::wait_unlock() {
  long guard = 0;
  while (idle_locked_ || arm_pending_) {
    step();
    if (++guard > 200000) {
      check(false, "bank lock ends");
      return;
    }
  }
  run(2);
  expect_read(TCJ_STATUS, 0, TCJ_STATUS_IDLE_LOCKED | TCJ_STATUS_ARM_PENDING);
}

void Bench::load_both_banks(const BankImage& image) {
  load_idle_bank(image);
  arm_ahead(2);
  wait_unlock();
}

void Bench::clear_status() {
  apb_write(TCJ_CTRL, (reg_ctrl_ & TCJ_CTRL_PARITY_TEST) | TCJ_CTRL_CNT_CLEAR);
  apb_write(TCJ_IRQ_STATUS, 0xFF);
  apb_write(TCJ_LANE_FAIL, 0xFFFFFFFFu);
  apb_write(TCJ_LANE_CRC, 0xFFFFFFFFu);
}

void Bench::bring_up(int orbit_length, int slot, bool random_leads) {
  read_build();
  start_traffic(orbit_length, slot, random_leads);
}

void Bench::read_build() {
  // Hold rst_n low for a few edges
  rst_n_pin_ = false;
  run(5);
  rst_n_pin_ = true;
  run(3);

  // Read the build from the block
  expect_read(TCJ_ID, TCJ_ID_VALUE);
  ApbResult build_word = apb_read(TCJ_BUILD, false);
  ApbResult timing_word = apb_read(TCJ_TIMING, false);
  build = tcjm::Build();
  build.n_eta = TCJ_BUILD_N_ETA(build_word.rdata);
  build.n_phi = TCJ_BUILD_N_PHI(build_word.rdata);
  build.jet_win = TCJ_BUILD_JET_WIN(build_word.rdata);
  build.n_jet = TCJ_BUILD_N_JET(build_word.rdata);
  build = tcjm::default_link_map(build);
  reg_l = TCJ_TIMING_L(timing_word.rdata);
  reg_f = TCJ_TIMING_F(timing_word.rdata);
  reg_d_min = TCJ_TIMING_D_MIN(timing_word.rdata);
  note("build N_ETA %d N_PHI %d JET_WIN %d N_JET %d, TIMING L %d F %d D_MIN %d", build.n_eta, build.n_phi,
       build.jet_win, build.n_jet, reg_l, reg_f, reg_d_min);
  bool sane = build.n_eta >= 8 && build.n_eta <= 128 && (build.n_eta & (build.n_eta - 1)) == 0 &&
              build.n_phi >= 32 && build.n_phi <= 128 && (build.n_phi & (build.n_phi - 1)) == 0 &&
              build.jet_win >= 3 && build.n_jet >= 1;
  if (!sane) {
    check(false, "BUILD register holds a supported build");
    throw std::runtime_error("unusable BUILD register " + hex32(build_word.rdata));
  }
  n_lanes = build.n_lanes();

  // Compare the timing register with the model and the spec formulas
  int h = (build.jet_win - 1) / 2;
  int frame = (build.n_eg + build.n_tau + build.n_jet + 7) / 8 + 1;
  int total = 2 + build.d_min() + 3 + (h + 15) + 21 + 1;
  int frame_l = build.n_eta - 1 + total - (frame - 1);
  auto compare = [this](const char* name, int seen, int expected) {
    if (seen == expected) return;
    Mismatch m;
    m.what = name;
    m.expected = std::to_string(expected);
    m.seen = std::to_string(seen);
    fail(m);
  };
  compare("D_MIN of the default map", build.d_min(), build.n_eta / 2);
  compare("model F", build.frame_words(), frame);
  compare("model T", build.total_latency(), total);
  compare("model L", build.frame_l(), frame_l);
  compare("TIMING.L", reg_l, frame_l);
  compare("TIMING.F", reg_f, frame);
  compare("TIMING.D_MIN", reg_d_min, build.n_eta / 2);

  // Cross-check the model's lane packing with the default map
  {
    std::vector<tcjm::RawTower> probe(build.n_towers());
    for (int i = 0; i < build.n_towers(); ++i) {
      probe[i].et = i & 0x1FF;
      probe[i].hoe = (i >> 9) & 7;
      probe[i].em = (i >> 12) & 1;
    }
    auto words = tcjm::pack_lanes(build, probe);
    int eta_bits = 0;
    while ((1 << eta_bits) < build.n_eta) ++eta_bits;
    bool good = static_cast<int>(words.size()) == n_lanes;
    for (int i = 0; good && i < build.n_towers(); ++i) {
      int eta = i / build.n_phi, phi = i % build.n_phi;
      int lane = (eta >> (eta_bits - 1)) * (build.n_phi / 8) + (phi >> 3);
      int word = (((phi >> 2) & 1) << (eta_bits - 1)) | (eta & (build.n_eta / 2 - 1));
      int slot = phi & 3;
      uint64_t field = (words[lane][word] >> (16 * slot)) & 0x1FFF;
      good = field == static_cast<uint64_t>(i);
    }
    check(good, "model lane packing follows the default link map");
  }

  // Size the model state
  for (auto& bank : banks_) {
    bank.cal.assign(build.n_eta, std::vector<StoredWord>(build.n_phi / 32 + 8));
    bank.jet.assign(build.n_eta, std::vector<StoredWord>(8));
  }
  lanes_.assign(n_lanes, LaneModel());
  lane_cnt_.assign(n_lanes, 0);
  stim_lead_.assign(n_lanes, 0);
  configured_ = true;
}

void Bench::start_traffic(int orbit_length, int slot, bool random_leads) {
  if (random_leads)
    for (auto& lead : stim_lead_) lead = static_cast<int>(rng() % 3) - 1;

  // Set the orbit and slot, then resync to load them; no length asks for two rotations per orbit
  if (orbit_length <= 0) orbit_length = 2 * build.n_eta;
  apb_write(TCJ_ORBIT_LENGTH, static_cast<uint32_t>(orbit_length));
  apb_write(TCJ_SLOT, static_cast<uint32_t>(slot));
  run(2);
  schedule_resync(queued_edge_ + 1);
  run(4);

  // Start the crossing strobe and the orbit markers
  strobe_phase_ = queued_edge_ % 2;
  strobes_on_ = true;
  run(2);
  start_markers_aligned();
  note("orbit length %d crossings, slot %d, lanes %d, strobes running", orbit_length, slot, n_lanes);
}

}  // namespace tcjtb
