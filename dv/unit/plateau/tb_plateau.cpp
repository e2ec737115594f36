// Plateau tracker unit test

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <tuple>
#include <type_traits>
#include <vector>

#include "Vtb_plateau_top.h"
#include "verilated.h"

namespace {

constexpr int clog2(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

constexpr int kEta = TB_N_ETA;
constexpr int kPhi = TB_N_PHI;
constexpr int kHalf = TB_HALF;
constexpr int kGroupCols = TB_GROUP_COLS;
constexpr int kPayW = TB_PAY_W;
constexpr int kDelay = TB_DELAY;

constexpr int kEtaBits = clog2(kEta);
constexpr int kPhiBits = clog2(kPhi);
constexpr int kGroups = kPhi / kGroupCols;
constexpr int kLanesUsable = (kPhi + kHalf) / (kHalf + 1);
constexpr int kMaxOpen = kPhi / (kHalf + 1);
constexpr int kLast = kEta - 1;
constexpr int kStep = kHalf + 1;
constexpr int kSectors = (kPhi + kStep - 1) / kStep;
constexpr uint32_t kPayMask = kPayW >= 32 ? 0xffffffffu : ((1u << kPayW) - 1u);
constexpr long kWatchdog = 400000;
constexpr int kShownFailures = 12;
static_assert(kPayW >= 1 && kPayW <= 32, "the bench drives 1 to 32 payload bits");
static_assert(kPhi % kGroupCols == 0, "GROUP_COLS must divide N_PHI");
static_assert(kDelay >= 6, "the tracker needs a DELAY of at least 6 cycles");

// Access bits of narrow and wide ports
template <class Port>
void put_bits(Port& port, int lsb, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    bool one = (value >> i) & 1u;
    if constexpr (std::is_integral_v<Port>) {
      uint64_t mask = uint64_t(1) << bit;
      uint64_t word = uint64_t(port);
      port = Port(one ? (word | mask) : (word & ~mask));
    } else {
      uint32_t mask = 1u << (bit % 32);
      if (one) {
        port[bit / 32] |= mask;
      } else {
        port[bit / 32] &= ~mask;
      }
    }
  }
}

template <class Port>
uint32_t get_bits(const Port& port, int lsb, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t one;
    if constexpr (std::is_integral_v<Port>) {
      one = uint32_t((uint64_t(port) >> bit) & 1u);
    } else {
      one = (port[bit / 32] >> (bit % 32)) & 1u;
    }
    value |= one << i;
  }
  return value;
}

int wrap(int phi) { return ((phi % kPhi) + kPhi) % kPhi; }

// Object of group g in cycle k, distinct for every cycle and group
uint32_t pay_value(long cycle, int group) {
  uint32_t x = uint32_t(cycle) * uint32_t(kGroups) + uint32_t(group) + 0x9e3779b9u;
  x ^= x >> 16;
  x *= 0x85ebca6bu;
  x ^= x >> 13;
  x *= 0xc2b2ae35u;
  x ^= x >> 16;
  return x & kPayMask;
}

struct Lane {
  int eta = 0;
  int phi = 0;
  uint32_t pay = 0;
  bool operator<(const Lane& other) const {
    return std::tie(eta, phi, pay) < std::tie(other.eta, other.phi, other.pay);
  }
  bool operator==(const Lane& other) const {
    return eta == other.eta && phi == other.phi && pay == other.pay;
  }
};

// Lanes due in one cycle: the plateaus that closed at one strip
struct Expect {
  std::vector<Lane> lanes;
  int event = -1;
  int strip = -1;
  bool outside = false;
};

// Inputs of one cycle
struct Cycle {
  bool clear = false;
  bool valid = false;
  bool first = false;
  bool last = false;
  int eta = 0;
  std::vector<uint8_t> peak;
  int event = -1;
  int phase = 0;
};

// Peak grid of one event
struct Event {
  std::string name;
  std::vector<uint8_t> peak = std::vector<uint8_t>(kEta * kPhi, 0);
  void set(int eta, int phi) {
    if (eta >= 0 && eta < kEta) peak[eta * kPhi + wrap(phi)] = 1;
  }
  bool at(int eta, int phi) const { return peak[eta * kPhi + wrap(phi)] != 0; }
};

// How an event ends on the stream
struct Send {
  int from = 0;              // first strip sent, with peak_first only if 0
  int strips = kEta;         // strips sent, from eta 0
  bool last = true;          // the final strip sent carries peak_last
  double bubble_rate = 0.0;  // chance of idle cycles after a strip
};

// Event of the merge chain phase and the strip that joins its caps
struct Chain {
  int event = -1;
  int bridge = 0;
  int caps = 0;
};

// Nested caps of the merge chain phase. A cap is a row with an arm hanging
// from each end down to arm_end.
struct ChainShape {
  int bridge = kLast;
  int arm_end = -1;
  int depth = kEta;
  bool left_first = false;
  bool across_zero = true;
  int offset = 0;
};

struct Phase {
  std::string name;
  long first_cycle = 0;
  int events = 0;
};

struct Stats {
  long strips = 0;
  long plateaus = 0;
  long merges = 0;
  long wrapped = 0;
  long dropped = 0;
  long multi_strip = 0;
  int max_lanes = 0;
  long full_strips = 0;
};

std::string config_name() {
  char text[160];
  std::snprintf(text, sizeof text, "N_ETA %d N_PHI %d HALF %d GROUP_COLS %d PAY_W %d DELAY %d", kEta, kPhi,
                kHalf, kGroupCols, kPayW, kDelay);
  return text;
}

class Bench {
 public:
  explicit Bench(uint32_t seed) : seed_(seed), rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb_plateau_top>(context_.get());
  }
  int run();

 private:
  uint32_t seed_;
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_plateau_top> top_;

  std::vector<Cycle> cycles_;
  std::vector<std::string> event_names_;
  std::vector<Phase> phases_;
  std::vector<long> clear_cycles_;
  std::map<long, Expect> expect_;
  std::set<long> lenient_;
  std::vector<Chain> chains_;
  std::map<int, std::vector<int>> joins_;
  long check_from_ = 0;
  Stats stats_;

  long failures_ = 0;
  long model_errors_ = 0;
  long checked_strips_ = 0;
  long checked_lanes_ = 0;
  long seen_lanes_ = 0;
  long lenient_kept_ = 0;
  long lenient_dropped_ = 0;
  long outside_strips_ = 0;
  long comb_failures_ = 0;

  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  // Stimulus
  void phase(const std::string& name);
  Cycle idle_cycle();
  void idle(int count);
  void clear(int count);
  int send(const Event& event, const Send& how);
  int send(const Event& event) { return send(event, Send{}); }
  Event random_grid(const std::string& name, double density);
  Event random_shapes(const std::string& name);
  Event any_event();
  void u_shape(Event& event, int left, int right, int left_top, int right_top, int bottom);
  void spiral(Event& event, int eta0, int phi0, int height, int width, bool flip_eta, bool flip_phi);
  int nested_caps(Event& event, const ChainShape& shape);
  void directed();
  void link_edges();
  void merge_chains();
  void control_phases();
  void outside_phase();

  // Reference
  void reference();
  void close_event(int event, const std::vector<long>& strip_cycle, const std::vector<uint8_t>& grid,
                   bool ended);
  std::vector<int> count_merges(const std::vector<uint8_t>& grid, int strips);
  void report_chains();

  // Simulation
  void drive(const Cycle& cycle, long k);
  void drive_pay(long k, uint32_t salt);
  void tick();
  std::vector<uint32_t> snapshot();
  void check(long k);
  void check_comb(const Cycle& cycle, long k);
  void report(long k, const std::vector<Lane>& expected, const std::vector<std::pair<int, Lane>>& seen,
              const std::string& notes);
  void simulate();
};

// Stimulus

void Bench::phase(const std::string& name) { phases_.push_back(Phase{name, long(cycles_.size()), 0}); }

Cycle Bench::idle_cycle() {
  Cycle cycle;
  cycle.peak.resize(kPhi);
  for (auto& bit : cycle.peak) bit = uint8_t(uniform(0, 1));
  cycle.first = uniform(0, 1);
  cycle.last = uniform(0, 1);
  cycle.eta = uniform(0, kEta - 1);
  cycle.phase = int(phases_.size()) - 1;
  return cycle;
}

void Bench::idle(int count) {
  for (int i = 0; i < count; i++) cycles_.push_back(idle_cycle());
}

void Bench::clear(int count) {
  for (int i = 0; i < count; i++) {
    Cycle cycle = idle_cycle();
    cycle.clear = true;
    cycles_.push_back(cycle);
  }
}

int Bench::send(const Event& event, const Send& how) {
  int index = int(event_names_.size());
  event_names_.push_back(event.name);
  phases_.back().events++;
  for (int eta = how.from; eta < how.strips; eta++) {
    Cycle cycle;
    cycle.valid = true;
    cycle.first = eta == 0;
    cycle.last = how.last && eta == how.strips - 1;
    cycle.eta = eta;
    cycle.peak.assign(event.peak.begin() + eta * kPhi, event.peak.begin() + (eta + 1) * kPhi);
    cycle.event = index;
    cycle.phase = int(phases_.size()) - 1;
    cycles_.push_back(cycle);
    if (eta + 1 < how.strips && how.bubble_rate > 0 && chance(how.bubble_rate)) idle(uniform(1, 3));
  }
  return index;
}

Event Bench::random_grid(const std::string& name, double density) {
  Event event;
  event.name = name;
  for (auto& bit : event.peak) bit = chance(density) ? 1 : 0;
  return event;
}

void Bench::u_shape(Event& event, int left, int right, int left_top, int right_top, int bottom) {
  for (int eta = left_top; eta <= bottom; eta++) event.set(eta, left);
  for (int eta = right_top; eta <= bottom; eta++) event.set(eta, right);
  for (int phi = left; wrap(phi) != wrap(right); phi++) event.set(bottom, phi);
}

// Square spiral of one-tower lines, turns kStep apart, so that its inner
// turns only join the outer ones through the far end of each line
void Bench::spiral(Event& event, int eta0, int phi0, int height, int width, bool flip_eta, bool flip_phi) {
  auto put = [&](int de, int dp) {
    int eta = flip_eta ? eta0 + height - 1 - de : eta0 + de;
    int phi = flip_phi ? phi0 + width - 1 - dp : phi0 + dp;
    event.set(eta, phi);
  };
  int de = 0;
  int dp = 0;
  int across = width - 1;
  int down = height - 1;
  static const int move_eta[4] = {0, 1, 0, -1};
  static const int move_phi[4] = {1, 0, -1, 0};
  put(de, dp);
  for (int turn = 0;; turn++) {
    int length = (turn % 2 == 0) ? across - std::max(0, turn / 2 - 1) * kStep : down - (turn / 2) * kStep;
    if (length <= 0) break;
    for (int i = 0; i < length; i++) {
      de += move_eta[turn % 4];
      dp += move_phi[turn % 4];
      put(de, dp);
    }
  }
}

// Nests of caps side by side on arm slots kStep apart. The cap rows of a nest
// step up kStep strips per level so that no row links to the arms inside it.
// The bridging strip joins each cap to the next one out of its nest,
// alternately on the right and the left, then every nest to its neighbour
// through the outer arms. Returns the number of caps.
int Bench::nested_caps(Event& event, const ChainShape& shape) {
  auto column = [&](int slot) { return shape.offset + slot * kStep; };
  auto row = [&](int eta, int from, int to) {
    for (int phi = from; phi <= to; phi++) event.set(eta, phi);
  };
  int slots = kMaxOpen;
  int depth = std::min({shape.depth, (shape.bridge - 1) / kStep + 1, slots / 2});
  int arm_end = std::max(shape.arm_end, shape.bridge - 1);
  int caps = 0;
  std::vector<std::pair<int, int>> outer;

  for (int start = 0; slots - start >= 2;) {
    int nest = std::min(depth, (slots - start) / 2);
    for (int cap = 1; cap <= nest; cap++) {
      int left = column(start + nest - cap);
      int right = column(start + nest - 1 + cap);
      int top = shape.bridge - 1 - (cap - 1) * kStep;
      row(top, left, right);
      for (int eta = top; eta <= arm_end; eta++) {
        event.set(eta, left);
        event.set(eta, right);
      }

      // Bridge to the cap inside
      if (cap == 1) continue;
      bool on_right = (cap % 2 == 0) != shape.left_first;
      if (on_right) {
        row(shape.bridge, column(start + nest - 2 + cap), right);
      } else {
        row(shape.bridge, left, column(start + nest - cap + 1));
      }
    }
    outer.push_back({column(start), column(start + 2 * nest - 1)});
    caps += nest;
    start += 2 * nest;
  }

  // Bridge neighbouring nests
  for (size_t n = 0; n + 1 < outer.size(); n++) row(shape.bridge, outer[n].second, outer[n + 1].first);
  if (shape.across_zero && outer.size() > 1) row(shape.bridge, outer.back().second, outer.front().first + kPhi);
  return caps;
}

Event Bench::random_shapes(const std::string& name) {
  Event event;
  event.name = name;
  int shapes = uniform(1, 10);
  for (int s = 0; s < shapes; s++) {
    int eta = uniform(0, kLast);
    int phi = uniform(0, kPhi - 1);
    switch (uniform(0, 6)) {
      case 0: {  // column
        int end = std::min(kLast, eta + uniform(0, kEta));
        for (int e = eta; e <= end; e++) event.set(e, phi);
        break;
      }
      case 1: {  // row
        int width = uniform(1, kPhi);
        for (int p = 0; p < width; p++) event.set(eta, phi + p);
        break;
      }
      case 2: {  // filled box
        int height = uniform(1, kHalf + 3);
        int width = uniform(1, 2 * kHalf + 3);
        for (int e = 0; e < height; e++)
          for (int p = 0; p < width; p++) event.set(eta + e, phi + p);
        break;
      }
      case 3: {  // U
        int right = phi + uniform(kStep, std::min(kPhi - kStep, 4 * kStep));
        int bottom = uniform(eta, kLast);
        u_shape(event, phi, right, uniform(eta, bottom), uniform(eta, bottom), bottom);
        break;
      }
      case 4: {  // diagonal, one step of up to h columns per strip
        int step = uniform(-kHalf, kHalf);
        int end = std::min(kLast, eta + uniform(1, kEta));
        for (int e = eta, p = phi; e <= end; e++, p += step) event.set(e, p);
        break;
      }
      case 5: {  // random walk
        int e = eta;
        int p = phi;
        int steps = uniform(4, 60);
        for (int i = 0; i < steps; i++) {
          event.set(e, p);
          int move = uniform(0, 3);
          if (move == 0) e = std::min(kLast, e + uniform(1, kStep));
          if (move == 1) e = std::max(0, e - uniform(1, kStep));
          if (move == 2) p += uniform(1, kStep);
          if (move == 3) p -= uniform(1, kStep);
        }
        break;
      }
      default:  // lone peak
        event.set(eta, phi);
        break;
    }
  }
  return event;
}

// Random event of any kind, for the control phases
Event Bench::any_event() {
  int neighbours = (2 * kHalf + 1) * (2 * kHalf + 1) - 1;
  switch (uniform(0, 4)) {
    case 0:
      return random_grid("sparse", 0.01 * uniform(1, 8));
    case 1:
      return random_grid("near threshold", double(uniform(2, 8)) / neighbours);
    case 2:
      return random_grid("dense", 0.1 * uniform(3, 9));
    default:
      return random_shapes("shapes");
  }
}

void Bench::directed() {
  phase("directed shapes");
  int mid = kEta / 2;

  send(Event{"empty event"});
  {
    Event event{"lone peaks"};
    event.set(0, 0);
    event.set(0, kPhi / 2);
    event.set(kLast, kPhi / 4);
    event.set(kLast, 3 * kPhi / 4);
    event.set(mid, kPhi / 2 + 1);
    send(event);
  }
  {
    Event event{"pair across phi zero, first strip"};
    event.set(0, kPhi - 1);
    event.set(0, 0);
    send(event);
  }
  {
    Event event{"pair across phi zero, last strip"};
    event.set(kLast, kPhi - 1);
    event.set(kLast, 0);
    send(event);
  }
  {
    Event event{"wrapped pairs on two strips"};
    event.set(2, kPhi - 1);
    event.set(3, 0);
    event.set(mid + 2, 0);
    event.set(mid + 3, kPhi - 1);
    send(event);
  }
  {
    Event event{"wrapped links at h and h+1"};
    event.set(1, kPhi - kHalf);
    event.set(1, 0);
    event.set(mid, kPhi - kHalf - 1);
    event.set(mid, 0);
    send(event);
  }
  {
    Event event{"block across phi zero"};
    for (int eta = 4; eta <= 6; eta++)
      for (int d = -3; d <= 1; d++) event.set(eta, d);
    send(event);
  }
  {
    Event event{"full ring"};
    for (int phi = 0; phi < kPhi; phi++) event.set(mid, phi);
    send(event);
  }
  {
    Event event{"full rings in the first and last strips"};
    for (int phi = 0; phi < kPhi; phi++) {
      event.set(0, phi);
      event.set(kLast, phi);
    }
    send(event);
  }
  {
    Event event{"rings h+1 and h strips apart"};
    for (int phi = 0; phi < kPhi; phi++) {
      event.set(1, phi);
      event.set(1 + kStep, phi);
      event.set(1 + 2 * kStep - 1, phi);
    }
    send(event);
  }
  {
    Event event{"full event of peaks"};
    std::fill(event.peak.begin(), event.peak.end(), 1);
    send(event);
  }
  {
    Event event{"checkerboard"};
    for (int eta = 0; eta < kEta; eta++)
      for (int phi = 0; phi < kPhi; phi++)
        if ((eta + phi) % 2 == 0) event.set(eta, phi);
    send(event);
  }

  // U shapes whose arms meet in a later strip
  int arm_gap = 2 * kHalf + 2;
  {
    Event event{"U, arms from the same strip"};
    u_shape(event, 2, 2 + arm_gap, 1, 1, kEta - 3);
    send(event);
  }
  {
    Event event{"U, right arm first"};
    u_shape(event, 2, 2 + arm_gap, 3, 0, kEta - 3);
    send(event);
  }
  {
    Event event{"U, left arm first"};
    u_shape(event, 2, 2 + arm_gap, 0, 4, kEta - 2);
    send(event);
  }
  {
    Event event{"U across phi zero"};
    u_shape(event, kPhi - kHalf - 2, 3, 1, 1, mid + 2);
    send(event);
  }
  {
    Event event{"U across phi zero, high arm first"};
    u_shape(event, kPhi - kHalf - 2, 3, 0, 2, mid + 2);
    send(event);
  }
  {
    Event event{"U meeting in the last strip"};
    u_shape(event, 5, 5 + arm_gap + 1, 0, 2, kLast);
    send(event);
  }
  {
    Event event{"U with arms h+1 apart"};
    u_shape(event, 7, 7 + kStep, 2, 1, mid);
    send(event);
  }
  {
    Event event{"upside-down U"};
    for (int phi = 3; phi <= 3 + arm_gap; phi++) event.set(1, phi);
    for (int eta = 1; eta < kEta - 2; eta++) {
      event.set(eta, 3);
      event.set(eta, 3 + arm_gap);
    }
    send(event);
  }

  // Nested U's, the inner one closing first, then joined by a stem
  if (kPhi >= 4 * kStep + 1) {
    int width = std::min(kPhi - kStep - 1, 4 * kStep);
    for (int joined = 0; joined < 2; joined++) {
      Event event{joined ? "nested U's joined by a stem" : "nested U's"};
      int outer_bottom = kLast - 1;
      int inner_bottom = outer_bottom - kStep - (joined ? 0 : 1);
      u_shape(event, 1, 1 + width, 0, 1, outer_bottom);
      u_shape(event, 1 + kStep, 1 + width - kStep, 2, 0, inner_bottom);
      if (joined) {
        for (int eta = inner_bottom; eta <= outer_bottom; eta++) event.set(eta, 1 + kStep + 1);
      }
      send(event);
    }
    Event event{"nested U's across phi zero, every level that fits"};
    int left = kPhi - 2 * kStep;
    int wide = kPhi - kStep - 1;
    for (int level = 0; wide - 2 * level * kStep >= kStep; level++) {
      int bottom = kLast - level * (kStep + 1);
      int top = (2 * level) % 3;
      if (bottom <= top) break;
      u_shape(event, left + level * kStep, left + wide - level * kStep, top, (top + 1) % 3, bottom);
    }
    send(event);
  }

  // U's side by side, all joined in one strip
  {
    int pitch = 2 * kStep;
    int count = kPhi / pitch;
    int bottom = mid + 1;
    int span_end = (count - 1) * pitch + kStep;
    for (int variant = 0; variant < 3; variant++) {
      Event event;
      for (int u = 0; u < count; u++) {
        int top_left = variant == 2 ? uniform(0, mid) : (u % 3);
        int top_right = variant == 2 ? uniform(0, mid) : ((u + 1) % 3);
        u_shape(event, u * pitch, u * pitch + kStep, top_left, top_right, bottom);
      }
      if (variant == 0) {
        event.name = "side-by-side U's, bridged in the bottom strip";
        for (int phi = 0; phi <= span_end; phi++) event.set(bottom, phi);
      } else if (variant == 1) {
        event.name = "side-by-side U's, bridged one strip later";
        for (int phi = 0; phi <= span_end; phi++) event.set(bottom + 1, phi);
      } else {
        event.name = "side-by-side U's, staggered tops, bridged by a ring";
        for (int phi = 0; phi < kPhi; phi++) event.set(bottom, phi);
      }
      send(event);
    }
  }

  // Spirals, each flip and one across phi zero
  {
    int width = kPhi - kHalf - 2;
    for (int flips = 0; flips < 4; flips++) {
      Event event{"spiral"};
      spiral(event, 0, 0, kEta, width, flips & 1, flips & 2);
      event.name = "spiral, flips " + std::to_string(flips);
      send(event);
    }
    Event event{"spiral across phi zero"};
    spiral(event, 1, kPhi - width / 2, kEta - 1, width, false, false);
    send(event);
    Event wide{"spiral touching itself through phi zero"};
    spiral(wide, 0, 3, kEta, kPhi - kHalf + 1, true, false);
    send(wide);
  }

  // Combs of columns h+1 apart: the most plateaus open at once
  {
    Event event{"full comb"};
    for (int c = 0; c < kMaxOpen; c++)
      for (int eta = 0; eta < kEta; eta++) event.set(eta, c * kStep);
    send(event);
  }
  {
    Event event{"full comb, shifted"};
    for (int c = 0; c < kMaxOpen; c++)
      for (int eta = 0; eta < kEta; eta++) event.set(eta, c * kStep + kHalf);
    send(event);
  }
  {
    Event event{"comb ending together before the last strip"};
    int end = kLast - kHalf;
    for (int c = 0; c < kMaxOpen; c++)
      for (int eta = uniform(0, end); eta <= end; eta++) event.set(eta, c * kStep + 1);
    send(event);
  }
  for (int round = 0; round < 3; round++) {
    Event event{"comb with staggered ends"};
    for (int c = 0; c < kMaxOpen; c++) {
      int start = uniform(0, kLast);
      int end = uniform(start, kLast);
      for (int eta = start; eta <= end; eta++) event.set(eta, c * kStep);
    }
    send(event);
  }
  {
    Event event{"comb closed by a ring"};
    int ring = mid + 1;
    for (int c = 0; c < kMaxOpen; c++)
      for (int eta = uniform(0, ring - 1); eta < ring; eta++) event.set(eta, c * kStep);
    for (int phi = 0; phi < kPhi; phi++) event.set(ring, phi);
    send(event);
  }
  {
    Event event{"comb closed by a ring, reversed"};
    int ring = 2;
    for (int phi = 0; phi < kPhi; phi++) event.set(ring, phi);
    for (int c = 0; c < kMaxOpen; c++) {
      int end = uniform(ring + 1, kLast);
      for (int eta = ring + 1; eta <= end; eta++) event.set(eta, c * kStep);
    }
    send(event);
  }

  // Helices through phi zero
  {
    Event event{"helix"};
    for (int eta = 0; eta < kEta; eta++) event.set(eta, 5 + eta * kHalf);
    send(event);
  }
  {
    Event event{"crossing helices"};
    for (int eta = 0; eta < kEta; eta++) {
      event.set(eta, kPhi / 3 + eta * kHalf);
      event.set(eta, kPhi / 3 - eta * kHalf);
    }
    send(event);
  }

  // Pieces that start in different strips and meet later
  {
    Event event{"late merge, earliest piece at the highest phi"};
    int join = mid + kHalf;
    int pieces = std::min(4, kMaxOpen);
    for (int i = 0; i < pieces; i++) {
      int phi = (pieces - 1 - i) * kStep * (kMaxOpen / pieces);
      for (int eta = i; eta <= join; eta++) event.set(eta, phi);
    }
    for (int phi = 0; phi <= (pieces - 1) * kStep * (kMaxOpen / pieces); phi++) event.set(join, phi);
    send(event);
  }

  // Peaks near the ends of the event
  {
    Event event{"peaks in the first strip only"};
    for (int phi = 0; phi < kPhi; phi++)
      if (uniform(0, 2) == 0) event.set(0, phi);
    send(event);
  }
  {
    Event event{"peaks in the last strip only"};
    for (int phi = 0; phi < kPhi; phi++)
      if (uniform(0, 2) == 0) event.set(kLast, phi);
    send(event);
  }
  {
    Event event{"peaks in the last h+1 strips"};
    for (int eta = kLast - kHalf; eta <= kLast; eta++)
      for (int phi = 0; phi < kPhi; phi++)
        if (uniform(0, 4) == 0) event.set(eta, phi);
    send(event);
  }
  {
    Event event{"closures one strip before and at the last"};
    event.set(kLast - kHalf - 1, 3);
    event.set(kLast - kHalf, 3 + 2 * kStep);
    event.set(kLast - 1, 3 + 4 * kStep);
    send(event);
  }
}

// Pairs at every offset up to h+1 in eta and phi, packed into events
void Bench::link_edges() {
  phase("link distance edges");
  Event event{"link edges"};
  int eta = 0;
  int phi = 0;
  bool used = false;
  for (int de = 0; de <= kStep; de++) {
    for (int dp = -kStep; dp <= kStep; dp++) {
      if (de == 0 && dp <= 0) continue;
      int span = std::abs(dp);
      if (phi + span >= kPhi - kStep) {
        phi = 0;
        eta += 2 * kStep + 1;
      }
      if (eta + kStep > kLast) {
        send(event);
        event = Event{"link edges"};
        eta = 0;
        phi = 0;
      }
      int base = dp < 0 ? phi + span : phi;
      event.set(eta, base);
      event.set(eta + de, base + dp);
      used = true;
      phi += span + kStep + 1;
    }
  }
  if (used) send(event);
}

// Long merge chains inside one strip, checked against the reference like any
// other event
void Bench::merge_chains() {
  phase("long merge chains");
  static const char* const where_names[4] = {"last strip", "last strip of a short event",
                                             "inner strip, closing after it", "inner strip, arms to the end"};
  for (int where = 0; where < 4; where++) {
    for (int bubbles = 0; bubbles < 2; bubbles++) {
      for (int side = 0; side < 2; side++) {
        ChainShape shape;
        Send how;
        if (where == 1 || where == 2) shape.bridge = kLast - kStep - 1;
        if (where == 1) how.strips = shape.bridge + 1;
        if (where == 3) {
          shape.bridge = kLast - 1;
          shape.arm_end = kLast;
        }
        shape.left_first = side == 1;
        shape.across_zero = (where + side) % 2 == 0;
        shape.offset = uniform(0, kPhi - 1);
        how.bubble_rate = bubbles ? 0.5 : 0.0;

        Event event;
        int caps = nested_caps(event, shape);
        event.name = std::string("nested caps, ") + where_names[where] + (side ? ", left first" : ", right first") +
                     (bubbles ? ", bubbles" : "");
        int index = send(event, how);
        chains_.push_back(Chain{index, shape.bridge, caps});
      }
    }
  }

  // Shallow nests, so that most of the chain runs through the outer arms
  for (int bubbles = 0; bubbles < 2; bubbles++) {
    ChainShape shape;
    shape.depth = 2;
    shape.offset = uniform(0, kPhi - 1);
    Send how;
    how.bubble_rate = bubbles ? 1.0 : 0.0;
    Event event;
    int caps = nested_caps(event, shape);
    event.name = std::string("nested caps two deep, last strip") + (bubbles ? ", bubbles" : "");
    int index = send(event, how);
    chains_.push_back(Chain{index, shape.bridge, caps});
  }
}

// Strips with no first strip before them, after a clear or a last strip,
// belong to no event and must give no lanes
void Bench::outside_phase() {
  phase("strips outside an event");
  for (int i = 0; i < 18; i++) {
    Event event = any_event();
    int variant = i % 3;
    if (variant == 0) {
      int cut = uniform(0, kEta - 2);
      Send head;
      head.strips = cut + 1;
      head.last = false;
      send(event, head);
      if (chance(0.5)) idle(uniform(1, kDelay + 1));
      clear(uniform(1, 2));
      Send rest;
      rest.from = cut + 1;
      rest.bubble_rate = chance(0.3) ? 0.2 : 0.0;
      send(event, rest);
    } else {
      send(event);
      if (variant == 2) clear(1);
      Send stray;
      stray.strips = uniform(1, kEta);
      stray.from = uniform(1, stray.strips);
      stray.last = chance(0.5);
      send(any_event(), stray);
    }
    if (chance(0.5)) idle(uniform(1, 3));
    send(any_event());
  }
}

void Bench::control_phases() {
  int neighbours = (2 * kHalf + 1) * (2 * kHalf + 1) - 1;

  phase("random sparse, back to back");
  for (int i = 0; i < 40; i++) send(random_grid("sparse", 0.005 * uniform(1, 20)));

  phase("random near the percolation density");
  for (int i = 0; i < 40; i++) send(random_grid("near threshold", double(uniform(3, 12)) / neighbours));

  phase("random dense");
  for (int i = 0; i < 25; i++) send(random_grid("dense", 0.1 * uniform(2, 9)));

  phase("random shapes");
  for (int i = 0; i < 40; i++) send(random_shapes("shapes"));

  phase("gaps between and inside events");
  for (int i = 0; i < 30; i++) {
    Send how;
    how.bubble_rate = chance(0.6) ? 0.25 : 0.0;
    send(any_event(), how);
    if (chance(0.7)) idle(uniform(1, 2 * kDelay + 4));
  }

  // Clear in mid-event, then a fresh event. Lanes still in flight when the
  // clear arrives are accepted whole or dropped whole.
  phase("clear in mid-event");
  for (int i = 0; i < 24; i++) {
    Send how;
    how.strips = uniform(1, kEta - 1);
    how.last = false;
    how.bubble_rate = chance(0.3) ? 0.2 : 0.0;
    send(any_event(), how);
    int variant = i % 3;
    if (variant == 1) idle(kDelay + uniform(0, 3));
    if (variant == 2) idle(uniform(1, kDelay + 1));
    clear(uniform(1, 3));
    if (chance(0.5)) idle(uniform(1, 4));
    send(any_event());
  }
  phase("clear between events");
  for (int i = 0; i < 12; i++) {
    send(any_event());
    if (i % 2) idle(kDelay + uniform(0, 2));
    clear(uniform(1, 2));
    send(any_event());
  }

  phase("first strip while an event is open");
  for (int i = 0; i < 24; i++) {
    Send how;
    how.strips = (i % 4 == 0) ? kEta - 1 : (i % 4 == 1) ? 1 : uniform(1, kEta - 1);
    how.last = false;
    send(any_event(), how);
    if (i % 3 == 2) idle(uniform(1, 2 * kDelay + 2));
  }
  send(any_event());

  outside_phase();

  phase("short events");
  for (int i = 0; i < 16; i++) {
    Send how;
    how.strips = (i % 5 == 0) ? 1 : uniform(1, kEta - 1);
    send(any_event(), how);
    if (chance(0.3)) idle(uniform(1, 5));
  }

  phase("mixed traffic");
  for (int i = 0; i < 60; i++) {
    Send how;
    int kind = uniform(0, 9);
    if (kind == 0) {
      how.strips = uniform(1, kEta - 1);
      how.last = false;
    }
    if (kind == 1) how.bubble_rate = 0.3;
    send(any_event(), how);
    if (kind == 0 && chance(0.5)) clear(1);
    if (chance(0.3)) idle(uniform(1, 2 * kDelay + 2));
  }
}

// Reference: connected components of each event's peaks, found by search

void Bench::reference() {
  std::vector<long> strip_cycle;
  std::vector<uint8_t> grid;
  int event = -1;
  bool open = false;
  for (long k = 0; k < long(cycles_.size()); k++) {
    const Cycle& cycle = cycles_[k];
    if (cycle.clear) {
      if (open) close_event(event, strip_cycle, grid, false);
      open = false;
      clear_cycles_.push_back(k);
      continue;
    }
    if (!cycle.valid) continue;
    if (cycle.first) {
      if (open) close_event(event, strip_cycle, grid, false);
      open = true;
      event = cycle.event;
      strip_cycle.clear();
      grid.clear();
    }
    if (!open) {
      Expect& expect = expect_[k + kDelay];
      expect.event = cycle.event;
      expect.strip = cycle.eta;
      expect.outside = true;
      outside_strips_++;
      continue;
    }
    if (cycle.eta != int(strip_cycle.size())) {
      std::printf("MODEL ERROR: strip %d at cycle %ld is out of order\n", cycle.eta, k);
      model_errors_++;
      continue;
    }
    strip_cycle.push_back(k);
    grid.insert(grid.end(), cycle.peak.begin(), cycle.peak.end());
    if (cycle.last) {
      close_event(event, strip_cycle, grid, true);
      open = false;
    }
  }
  if (open) close_event(event, strip_cycle, grid, false);

  // Allow the lanes of strips before a clear to be dropped. The clear empties
  // every strip in flight, and those strips are due up to DELAY-1 cycles later.
  for (long k : clear_cycles_)
    for (long out = k + 1; out <= k + kDelay - 1; out++) lenient_.insert(out);

  for (const auto& [cycle, expect] : expect_) {
    stats_.max_lanes = std::max(stats_.max_lanes, int(expect.lanes.size()));
    if (int(expect.lanes.size()) == kMaxOpen) stats_.full_strips++;
  }
}

void Bench::close_event(int event, const std::vector<long>& strip_cycle, const std::vector<uint8_t>& grid,
                        bool ended) {
  int strips = int(strip_cycle.size());
  int last = strips - 1;
  for (int eta = 0; eta < strips; eta++) {
    Expect& expect = expect_[strip_cycle[eta] + kDelay];
    expect.event = event;
    expect.strip = eta;
  }
  stats_.strips += strips;
  joins_[event] = count_merges(grid, strips);

  std::vector<int> component(grid.size(), -1);
  int count = 0;
  for (int start = 0; start < int(grid.size()); start++) {
    if (!grid[start] || component[start] >= 0) continue;
    std::vector<int> queue{start};
    component[start] = count;
    int seed = start;
    int max_eta = start / kPhi;
    int min_eta = max_eta;
    bool wrapped = false;
    for (size_t head = 0; head < queue.size(); head++) {
      int tower = queue[head];
      int eta = tower / kPhi;
      int phi = tower % kPhi;
      seed = std::min(seed, tower);
      max_eta = std::max(max_eta, eta);
      min_eta = std::min(min_eta, eta);
      for (int de = -kHalf; de <= kHalf; de++) {
        int other_eta = eta + de;
        if (other_eta < 0 || other_eta > last) continue;
        for (int dp = -kHalf; dp <= kHalf; dp++) {
          int other = other_eta * kPhi + wrap(phi + dp);
          if (!grid[other]) continue;
          if (phi + dp < 0 || phi + dp >= kPhi) wrapped = true;
          if (component[other] >= 0) continue;
          component[other] = count;
          queue.push_back(other);
        }
      }
    }
    count++;

    int close = -1;
    if (ended) {
      close = std::min(max_eta + kHalf, last);
    } else if (max_eta + kHalf <= last) {
      close = max_eta + kHalf;
    }
    if (close < 0) {
      stats_.dropped++;
      continue;
    }
    // Take the seed group's object from DELAY-1 cycles after the seed strip
    int seed_eta = seed / kPhi;
    int seed_phi = seed % kPhi;
    Lane lane{seed_eta, seed_phi, pay_value(strip_cycle[seed_eta] + kDelay - 1, seed_phi / kGroupCols)};
    expect_[strip_cycle[close] + kDelay].lanes.push_back(lane);
    stats_.plateaus++;
    if (wrapped) stats_.wrapped++;
    if (max_eta > min_eta) stats_.multi_strip++;
  }
}

// Count the plateaus that join earlier ones, and the most that one strip joins
std::vector<int> Bench::count_merges(const std::vector<uint8_t>& grid, int strips) {
  std::vector<int> largest(strips, 0);
  std::vector<int> parent(grid.size());
  for (size_t i = 0; i < parent.size(); i++) parent[i] = int(i);
  auto find = [&](int x) {
    while (parent[x] != x) x = parent[x] = parent[parent[x]];
    return x;
  };
  for (int eta = 0; eta < strips; eta++) {
    std::set<int> before;
    for (int e = std::max(0, eta - kHalf); e < eta; e++)
      for (int p = 0; p < kPhi; p++)
        if (grid[e * kPhi + p]) before.insert(find(e * kPhi + p));
    for (int p = 0; p < kPhi; p++) {
      int tower = eta * kPhi + p;
      if (!grid[tower]) continue;
      for (int e = std::max(0, eta - kHalf); e <= eta; e++)
        for (int dp = -kHalf; dp <= kHalf; dp++) {
          int other = e * kPhi + wrap(p + dp);
          if (grid[other]) parent[find(other)] = find(tower);
        }
    }
    std::map<int, int> joined;
    for (int root : before) joined[find(root)]++;
    for (const auto& [root, n] : joined) {
      stats_.merges += n - 1;
      largest[eta] = std::max(largest[eta], n);
    }
  }
  return largest;
}

// Print the plateaus that each bridging strip joined, from the reference. A
// phase that no longer builds long chains is a stimulus error.
void Bench::report_chains() {
  int needed = (kSectors + 2) / 3;
  int longest = 0;
  std::printf("  merge chains, %d sectors, at least %d plateaus joined in one strip needed\n", kSectors, needed);
  for (const Chain& chain : chains_) {
    const std::vector<int>& joins = joins_[chain.event];
    int joined = chain.bridge < int(joins.size()) ? joins[chain.bridge] : 0;
    longest = std::max(longest, joined);
    std::printf("    %-64s strip %2d joined %3d of %3d caps\n", event_names_[chain.event].c_str(), chain.bridge,
                joined, chain.caps);
  }
  std::printf("  longest merge chain: %d plateaus joined in one strip\n", longest);
  if (longest < needed) {
    std::printf("MODEL ERROR: the longest merge chain joins %d plateaus, fewer than %d\n", longest, needed);
    model_errors_++;
  }
}

// Simulation

void Bench::tick() {
  context_->timeInc(5);
  top_->clk = 1;
  top_->eval();
  context_->timeInc(5);
  top_->clk = 0;
  top_->eval();
}

void Bench::drive_pay(long k, uint32_t salt) {
  for (int g = 0; g < kGroups; g++) put_bits(top_->pay, g * kPayW, kPayW, pay_value(k, g) ^ (salt & kPayMask));
}

void Bench::drive(const Cycle& cycle, long k) {
  top_->clear = cycle.clear;
  top_->peak_valid = cycle.valid;
  top_->peak_first = cycle.first;
  top_->peak_last = cycle.last;
  put_bits(top_->peak_eta, 0, kEtaBits, uint32_t(cycle.eta));
  for (int phi = 0; phi < kPhi; phi++) put_bits(top_->peak, phi, 1, cycle.peak[phi]);
  drive_pay(k, 0);
}

std::vector<uint32_t> Bench::snapshot() {
  std::vector<uint32_t> lanes;
  for (int i = 0; i < kGroups; i++) {
    lanes.push_back(get_bits(top_->lane_valid, i, 1));
    lanes.push_back(get_bits(top_->lane_eta, i * kEtaBits, kEtaBits));
    lanes.push_back(get_bits(top_->lane_phi, i * kPhiBits, kPhiBits));
    lanes.push_back(get_bits(top_->lane_pay, i * kPayW, kPayW));
  }
  return lanes;
}

std::string lane_text(const Lane& lane) {
  char text[64];
  std::snprintf(text, sizeof text, "(%d,%d,%08x)", lane.eta, lane.phi, lane.pay);
  return text;
}

void Bench::report(long k, const std::vector<Lane>& expected, const std::vector<std::pair<int, Lane>>& seen,
                   const std::string& notes) {
  failures_++;
  if (failures_ > kShownFailures) return;
  auto found = expect_.find(k);
  std::string where = "no strip DELAY cycles earlier";
  if (found != expect_.end() && found->second.event >= 0) {
    int event = found->second.event;
    where = "event " + std::to_string(event) + " (" + event_names_[event] + "), strip " +
            std::to_string(found->second.strip) + (found->second.outside ? " outside an event" : "");
  }
  const Phase& in_phase = phases_[cycles_[k].phase];
  std::printf("FAIL case %ld: config %s, seed %u, phase %s, %s, cycle %ld%s\n", failures_, config_name().c_str(),
              seed_, in_phase.name.c_str(), where.c_str(), k, lenient_.count(k) ? ", after a clear" : "");
  std::string text = "  expected {";
  for (const Lane& lane : expected) text += " " + lane_text(lane);
  std::printf("%s }\n", text.c_str());
  text = "  seen     {";
  for (const auto& [index, lane] : seen) text += " " + std::to_string(index) + ":" + lane_text(lane);
  std::printf("%s }\n", text.c_str());
  if (!notes.empty()) std::printf("  %s\n", notes.c_str());
}

void Bench::check(long k) {
  std::vector<std::pair<int, Lane>> seen;
  std::string notes;
  for (int i = 0; i < kGroups; i++) {
    bool valid = get_bits(top_->lane_valid, i, 1);
    Lane lane{int(get_bits(top_->lane_eta, i * kEtaBits, kEtaBits)),
              int(get_bits(top_->lane_phi, i * kPhiBits, kPhiBits)), get_bits(top_->lane_pay, i * kPayW, kPayW)};
    if (valid) {
      seen.push_back({i, lane});
      if (i >= kLanesUsable) notes += "lane " + std::to_string(i) + " beyond the usable lanes is valid; ";
    } else if (lane.eta != 0 || lane.phi != 0 || lane.pay != 0) {
      notes += "lane " + std::to_string(i) + " is not valid but not zero " + lane_text(lane) + "; ";
    }
  }
  std::vector<Lane> expected;
  auto found = expect_.find(k);
  if (found != expect_.end()) expected = found->second.lanes;
  std::vector<Lane> got;
  for (const auto& entry : seen) got.push_back(entry.second);
  std::sort(expected.begin(), expected.end());
  std::sort(got.begin(), got.end());
  seen_lanes_ += long(got.size());
  if (found != expect_.end()) checked_strips_++;

  bool lenient = lenient_.count(k) != 0;
  if (notes.empty() && got == expected) {
    checked_lanes_ += long(expected.size());
    if (lenient && !expected.empty()) lenient_kept_++;
    return;
  }
  if (notes.empty() && lenient && got.empty()) {
    lenient_dropped_++;
    return;
  }
  report(k, expected, seen, notes);
}

// The lanes are flops only, so no input may change them in the same cycle
void Bench::check_comb(const Cycle& cycle, long k) {
  std::vector<uint32_t> before = snapshot();
  Cycle flipped = cycle;
  flipped.clear = !cycle.clear;
  flipped.valid = !cycle.valid;
  flipped.first = !cycle.first;
  flipped.last = !cycle.last;
  flipped.eta = (cycle.eta + 1) % kEta;
  for (auto& bit : flipped.peak) bit = !bit;
  drive(flipped, k);
  top_->eval();
  bool controls = snapshot() != before;
  drive(cycle, k);
  drive_pay(k, 0xa5a5a5a5u);
  top_->eval();
  bool pay = snapshot() != before;
  drive_pay(k, 0);
  top_->eval();
  if (!controls && !pay) return;
  comb_failures_++;
  if (comb_failures_ <= kShownFailures) {
    const char* inputs = controls && pay ? "the peak stream or clear, and with pay"
                         : controls      ? "the peak stream or clear"
                                         : "pay";
    std::printf("FAIL comb case: config %s, seed %u, cycle %ld: a lane output changes with %s in the same cycle\n",
                config_name().c_str(), seed_, k, inputs);
  }
}

void Bench::simulate() {
  size_t next_phase = 0;
  long phase_failures = 0;
  long phase_lanes = 0;
  for (long k = 0; k < long(cycles_.size()); k++) {
    if (k >= kWatchdog) {
      std::printf("FAIL: watchdog at cycle %ld\n", k);
      failures_++;
      return;
    }
    const Cycle& cycle = cycles_[k];
    drive(cycle, k);
    top_->eval();
    if (k >= check_from_) {
      check(k);
      check_comb(cycle, k);
    }
    tick();

    // Report a phase once its last lanes are out
    bool phase_done = next_phase < phases_.size() &&
                      (next_phase + 1 == phases_.size() ? k + 1 == long(cycles_.size())
                                                        : k + 1 == phases_[next_phase + 1].first_cycle + kDelay);
    if (phase_done) {
      const Phase& done = phases_[next_phase];
      std::printf("  %-40s %3d events, %6ld lanes checked, %ld failures\n", done.name.c_str(), done.events,
                  checked_lanes_ - phase_lanes, failures_ + comb_failures_ - phase_failures);
      std::fflush(stdout);
      phase_failures = failures_ + comb_failures_;
      phase_lanes = checked_lanes_;
      next_phase++;
    }
  }
}

int Bench::run() {
  std::printf("tcj_plateau unit test: %s, seed %u, %d usable lanes, at most %d open\n", config_name().c_str(),
              seed_, kLanesUsable, kMaxOpen);
  top_->eval();
  bool build_ok = top_->build_n_eta == kEta && top_->build_n_phi == kPhi && top_->build_half == kHalf &&
                  top_->build_group_cols == kGroupCols && top_->build_pay_w == kPayW &&
                  top_->build_delay == kDelay;
  if (!build_ok) {
    std::printf("FAIL: the Verilated build does not match the bench's constants\n");
    return 1;
  }

  // Clear from a random state, long enough to flush the pay delay
  phase("clear from the initial state");
  clear(kDelay + 2);
  check_from_ = long(cycles_.size());
  idle(kDelay + 2);

  directed();
  link_edges();
  merge_chains();
  control_phases();
  phase("drain");
  idle(kDelay + kHalf + 4);

  reference();
  report_chains();
  if (!expect_.empty() && expect_.rbegin()->first >= long(cycles_.size())) {
    std::printf("MODEL ERROR: lanes due after the last cycle\n");
    model_errors_++;
  }
  if (model_errors_ != 0) {
    std::printf("FAIL: %ld stimulus errors\n", model_errors_);
    return 1;
  }
  std::printf("  stimulus: %zu cycles, %zu events, %ld strips, %ld plateaus (%ld over several strips, %ld across "
              "phi zero), %ld joins, %ld dropped open\n",
              cycles_.size(), event_names_.size(), stats_.strips, stats_.plateaus, stats_.multi_strip,
              stats_.wrapped, stats_.merges, stats_.dropped);
  std::printf("  most lanes at one strip %d of %d, %ld strips at %d\n", stats_.max_lanes, kMaxOpen,
              stats_.full_strips, kMaxOpen);

  simulate();
  top_->final();

  std::printf("  lanes after a clear: %ld strips kept, %ld strips dropped; %ld strips outside an event\n",
              lenient_kept_, lenient_dropped_, outside_strips_);
  bool pass = failures_ == 0 && comb_failures_ == 0 && checked_lanes_ > 0;
  std::printf("%s: tcj_plateau %s, seed %u, %ld strips checked, %ld of %ld plateaus matched, %ld lanes seen, "
              "%ld failing cycles, %ld comb failures\n",
              pass ? "PASS" : "FAIL", config_name().c_str(), seed_, checked_strips_, checked_lanes_,
              stats_.plateaus, seen_lanes_, failures_, comb_failures_);
  return pass ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  const char* arg = Verilated::commandArgsPlusMatch("seed=");
  if (arg && std::strlen(arg) > 6) seed = uint32_t(std::strtoul(arg + 6, nullptr, 0));
  Bench bench(seed);
  return bench.run();
}
