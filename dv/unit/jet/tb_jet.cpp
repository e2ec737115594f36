// Jet finder unit test

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_jet_top.h"
#include "verilated.h"

namespace {

constexpr int kEta = TB_N_ETA;
constexpr int kPhi = TB_N_PHI;
constexpr int kWin = TB_JET_WIN;
constexpr int kHalf = (kWin - 1) / 2;
constexpr int kSlots = kPhi / 4;
constexpr int kLatency = kHalf + 15;
constexpr int kTowerBits = 20;
constexpr int kSlotBits = 33;
constexpr int kBins = 16;
constexpr int kFlagJetParity = 3;

// Access bits of wide ports
template <class Wide>
void set_bits(Wide& wide, int lsb, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

template <class Wide>
uint32_t get_bits(const Wide& wide, int lsb, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= ((wide[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

// Model the jet finder

struct Event {
  std::string name;
  int tag = 0;
  int bank = 0;
  std::vector<int> et;
  std::vector<int> sat;
  int at(int eta, int phi) const {
    if (eta < 0 || eta >= kEta) return 0;
    return et[eta * kPhi + ((phi % kPhi) + kPhi) % kPhi];
  }
  int sat_at(int eta, int phi) const {
    if (eta < 0 || eta >= kEta) return 0;
    return sat[eta * kPhi + ((phi % kPhi) + kPhi) % kPhi];
  }
};

struct Slot {
  bool valid = false;
  uint32_t et = 0;
  uint32_t eta = 0;
  uint32_t phi = 0;
  uint32_t quality = 0;
  bool operator==(const Slot& other) const {
    return valid == other.valid && et == other.et && eta == other.eta && phi == other.phi &&
           quality == other.quality;
  }
};

struct Gains {
  int gain[2][kEta][kBins];
  bool bad[2][kEta];
};

int tower_bin(int e) {
  if (e == 511) return 15;
  if (e < 4) return 0;
  int p = 8;
  while (!((e >> p) & 1)) p--;
  return 2 * p - 3 + ((e >> (p - 1)) & 1);
}

int rows_inside(int ce, int half) {
  int low = ce - half < 0 ? 0 : ce - half;
  int high = ce + half > kEta - 1 ? kEta - 1 : ce + half;
  return high - low + 1;
}

// Pile-up scale K(ce), 10 fraction bits
int64_t pileup_k(int ce) {
  int64_t n_j = int64_t(kWin) * rows_inside(ce, kHalf);
  int64_t n_a = int64_t(kWin + 2) * rows_inside(ce, kHalf + 1) - n_j;
  return (2048 * n_j + n_a) / (2 * n_a);
}

// A peak has no tower of its window above it
bool is_peak(const Event& ev, int ce, int cp, int thr) {
  int v = ev.at(ce, cp);
  if (v < 1 || v < thr) return false;
  for (int e = ce - kHalf; e <= ce + kHalf; e++) {
    for (int d = -kHalf; d <= kHalf; d++) {
      if (ev.at(e, cp + d) > v) return false;
    }
  }
  return true;
}

// A nonzero round_shift moves the rounding of P by that many 1/65536 GeV, to show
// which jets depend on it
Slot jet_of(const Event& ev, int ce, int cp, const Gains& gains, int round_shift = 0) {
  int64_t s = 0;
  int64_t box = 0;
  bool saturated = false;
  for (int e = ce - kHalf - 1; e <= ce + kHalf + 1; e++) {
    for (int d = -kHalf - 1; d <= kHalf + 1; d++) {
      int u = ev.at(e, cp + d);
      box += u;
      if (e >= ce - kHalf && e <= ce + kHalf && d >= -kHalf && d <= kHalf) {
        s += u;
        saturated = saturated || ev.sat_at(e, cp + d);
      }
    }
  }
  int64_t a = box - s;
  int64_t k = pileup_k(ce);
  int64_t p = (a * k - round_shift) >> 8;
  int64_t e_pu = 4 * s - p;
  if (e_pu < 0) e_pu = 0;
  int64_t x = e_pu >> 8;
  int bin = tower_bin(int(x > 511 ? 511 : x));
  int64_t g = gains.bad[ev.bank][ce] ? 512 : gains.gain[ev.bank][ce][bin];
  int64_t et = (e_pu * g + 16384) >> 15;
  if (et > 65535) et = 65535;
  Slot slot;
  slot.valid = true;
  slot.et = saturated ? 65535 : uint32_t(et);
  slot.eta = ce;
  slot.phi = cp;
  slot.quality = (saturated ? 1u : 0u) | ((ce - kHalf < 0 || ce + kHalf > kEta - 1) ? 2u : 0u);
  return slot;
}

// Towers placed as one plateau, all equal and joined by steps of at most h
struct Plateau {
  int event = 0;
  int value = 0;
  std::vector<int> towers;
};

// Objects of one centre, in no particular slot order
struct Centre {
  int event = 0;
  int eta = 0;
  std::vector<Slot> slots;
};

bool slot_before(const Slot& a, const Slot& b) {
  if (a.eta != b.eta) return a.eta < b.eta;
  return a.phi < b.phi;
}

int find_root(std::vector<int>& parent, int i) {
  while (parent[i] != i) {
    parent[i] = parent[parent[i]];
    i = parent[i];
  }
  return i;
}

// Group the peaks into plateaus of linked peaks. Each plateau gives the jet of its
// lowest-index peak, emitted at the centre h strips past its last peak strip, or at
// the event's last strip.
std::map<int, std::vector<Slot>> model_event(const Event& ev, int thr, const Gains& gains) {
  int towers = kEta * kPhi;
  std::vector<bool> peak(towers, false);
  for (int i = 0; i < towers; i++) peak[i] = is_peak(ev, i / kPhi, i % kPhi, thr);

  // Join linked peaks
  std::vector<int> parent(towers);
  for (int i = 0; i < towers; i++) parent[i] = i;
  for (int i = 0; i < towers; i++) {
    if (!peak[i]) continue;
    int e = i / kPhi;
    int p = i % kPhi;
    for (int e2 = e; e2 <= std::min(e + kHalf, kEta - 1); e2++) {
      for (int d = -kHalf; d <= kHalf; d++) {
        int j = e2 * kPhi + ((p + d) % kPhi + kPhi) % kPhi;
        if (j == i || !peak[j]) continue;
        int a = find_root(parent, i);
        int b = find_root(parent, j);
        if (a != b) parent[std::max(a, b)] = std::min(a, b);
      }
    }
  }

  // Take the lowest index and the last strip of every plateau, in index order
  std::map<int, int> seed_of;
  std::map<int, int> last_of;
  for (int i = 0; i < towers; i++) {
    if (!peak[i]) continue;
    int root = find_root(parent, i);
    if (!seed_of.count(root)) seed_of[root] = i;
    last_of[root] = i / kPhi;
  }

  std::map<int, std::vector<Slot>> centres;
  for (const auto& [root, seed] : seed_of) {
    int centre = std::min(last_of[root] + kHalf, kEta - 1);
    centres[centre].push_back(jet_of(ev, seed / kPhi, seed % kPhi, gains));
  }
  for (auto& [centre, slots] : centres) std::sort(slots.begin(), slots.end(), slot_before);
  return centres;
}

// Seed towers and their centres of a directed shape, worked out by hand
struct Shape {
  int event = 0;
  std::vector<std::pair<int, int>> seeds;
};

// Queue and drive stimulus

struct Cycle {
  int event = -1;
  int strip = 0;
  bool soft_reset = false;
};

class Bench {
 public:
  Bench() : rng_(20251220u) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb_jet_top>(context_.get());
  }

  int run();

 private:
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_jet_top> top_;
  long cycle_ = 0;
  long errors_ = 0;
  long checked_centres_ = 0;
  long checked_seeds_ = 0;
  long checked_posts_ = 0;
  long checked_refills_ = 0;
  Gains gains_{};
  int thr_[2] = {320, 96};
  std::vector<Event> events_;
  std::vector<Cycle> schedule_;
  std::map<long, Centre> expect_;
  std::map<long, int> expect_flag_;
  std::map<long, bool> expect_refill_;
  std::map<int, int> seeds_seen_;
  std::map<int, std::vector<int>> seed_towers_;
  std::map<int, std::vector<int>> seed_centres_;
  std::vector<std::map<int, std::vector<Slot>>> expect_objects_;
  int most_slots_ = 0;
  std::vector<Plateau> plateaus_;
  std::vector<Shape> shapes_;
  int unity_row_ = -1;
  int next_tag_ = 0;

  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  void tick();
  void check_outputs();
  void fail(const char* what) {
    if (errors_ < 20) std::printf("ERROR at cycle %ld: %s\n", cycle_, what);
    errors_++;
  }
  void ram_write(int bank, int row, int word, uint32_t data, bool bad_parity);
  void load_gains();
  Event blank(const std::string& name, int bank);
  Event random_event(const std::string& name, int bank, int jets, bool coarse);
  void add_jet(Event& ev, int ce, int cp, int peak);
  Event plateau_event(const std::string& name, int bank, bool walks, std::vector<Plateau>& found);
  bool rounding_jet(Event& ev, int cp, int round_shift);
  void check_plateaus();
  void expect_shape(int event, std::vector<std::pair<int, int>> seeds);
  void check_shapes();
  int queue_event(const Event& ev);
  void queue_gap(int cycles);
  void run_schedule(bool refill);
};

void Bench::tick() {
  top_->clk = 0;
  top_->eval();
  top_->clk = 1;
  top_->eval();
  check_outputs();
  cycle_++;
}

void Bench::check_outputs() {
  auto found = expect_.find(cycle_);
  if (found == expect_.end()) {
    if (top_->cand_valid) fail("centre output where none was expected");
    for (int j = 0; j < kSlots; j++) {
      if (get_bits(top_->cand_slot, j * kSlotBits + 32, 1)) fail("valid slot outside a centre");
    }
  } else {
    const Centre& centre = found->second;
    const Event& ev = events_[centre.event];
    char what[256];
    if (!top_->cand_valid) {
      std::snprintf(what, sizeof what, "missing centre %d of event %s", centre.eta, ev.name.c_str());
      fail(what);
    } else {
      if (top_->cand_centre != uint32_t(centre.eta)) fail("centre index");
      if (top_->cand_first != (centre.eta == 0)) fail("first marker");
      if (top_->cand_last != (centre.eta == kEta - 1)) fail("last marker");
      if (top_->cand_tag != uint32_t(ev.tag)) fail("tag");
      if (top_->cand_bank != uint32_t(ev.bank)) fail("bank");
      std::vector<Slot> got_set;
      for (int j = 0; j < kSlots; j++) {
        int lsb = j * kSlotBits;
        Slot got;
        got.et = get_bits(top_->cand_slot, lsb, 16);
        got.eta = get_bits(top_->cand_slot, lsb + 16, 6);
        got.phi = get_bits(top_->cand_slot, lsb + 22, 7);
        got.quality = get_bits(top_->cand_slot, lsb + 29, 3);
        got.valid = get_bits(top_->cand_slot, lsb + 32, 1);
        if (got.valid) {
          got_set.push_back(got);
          seeds_seen_[centre.event]++;
          seed_towers_[centre.event].push_back(int(got.eta) * kPhi + int(got.phi));
          seed_centres_[centre.event].push_back(centre.eta);
        } else if (!(got == Slot())) {
          std::snprintf(what, sizeof what, "event %s centre %d slot %d: empty slot with nonzero fields",
                        ev.name.c_str(), centre.eta, j);
          fail(what);
        }
      }
      std::sort(got_set.begin(), got_set.end(), slot_before);
      checked_seeds_ += long(centre.slots.size());
      most_slots_ = std::max(most_slots_, int(got_set.size()));
      size_t count = std::max(got_set.size(), centre.slots.size());
      for (size_t k = 0; k < count; k++) {
        Slot got = k < got_set.size() ? got_set[k] : Slot();
        Slot want = k < centre.slots.size() ? centre.slots[k] : Slot();
        if (got == want) continue;
        std::snprintf(what, sizeof what,
                      "event %s centre %d object %zu: got v%d et %u eta %u phi %u q%u, want v%d et %u eta %u phi %u q%u",
                      ev.name.c_str(), centre.eta, k, got.valid, got.et, got.eta, got.phi, got.quality, want.valid,
                      want.et, want.eta, want.phi, want.quality);
        fail(what);
      }
    }
    checked_centres_++;
    expect_.erase(found);
  }

  // Check gain parity posts
  auto flag = expect_flag_.find(cycle_);
  if (flag == expect_flag_.end()) {
    if (top_->flag_valid || top_->jet_parity) fail("parity post where none was expected");
  } else {
    if (!top_->flag_valid || !top_->jet_parity) fail("missing parity post");
    if (top_->flag_tag != uint32_t(flag->second)) fail("parity post tag");
    if (top_->flag_flags != (1u << kFlagJetParity)) fail("parity post flags");
    checked_posts_++;
    expect_flag_.erase(flag);
  }

  // Check the refill pulse
  bool refill_due = expect_refill_.count(cycle_) != 0;
  if (bool(top_->refill_done) != refill_due) fail("refill done pulse");
  if (refill_due && top_->refill_done) checked_refills_++;
  expect_refill_.erase(cycle_);
}

void Bench::ram_write(int bank, int row, int word, uint32_t data, bool bad_parity) {
  top_->live_bank = !bank;
  top_->parity_test = bad_parity;
  top_->ram_req = 1;
  top_->ram_we = 1;
  top_->ram_row = row;
  top_->ram_word = word;
  top_->ram_wdata = data;
  tick();
  top_->ram_req = 0;
  int wait = 0;
  while (!top_->ram_ack && wait < 8) {
    tick();
    wait++;
  }
  if (!top_->ram_ack) fail("gain window write not acknowledged");
  tick();
  top_->parity_test = 0;
}

void Bench::load_gains() {
  for (int bank = 0; bank < 2; bank++) {
    for (int row = 0; row < kEta; row++) {
      bool bad = bank == 1 && (row % 11 == 3);
      gains_.bad[bank][row] = bad;
      for (int bin = 0; bin < kBins; bin++) {
        gains_.gain[bank][row][bin] = (row == 5 && bank == 0) ? 1023 : uniform(300, 1023);
        if (bank == 0 && row == unity_row_) gains_.gain[bank][row][bin] = 512;
      }
      for (int word = 0; word < 8; word++) {
        uint32_t data = uint32_t(gains_.gain[bank][row][2 * word]) |
                        (uint32_t(gains_.gain[bank][row][2 * word + 1]) << 16);
        ram_write(bank, row, word, data, bad && word == 2);
      }
    }
  }
  top_->live_bank = 0;
}

Event Bench::blank(const std::string& name, int bank) {
  Event ev;
  ev.name = name;
  ev.bank = bank;
  ev.et.assign(kEta * kPhi, 0);
  ev.sat.assign(kEta * kPhi, 0);
  return ev;
}

void Bench::add_jet(Event& ev, int ce, int cp, int peak) {
  for (int e = ce - 3; e <= ce + 3; e++) {
    for (int d = -3; d <= 3; d++) {
      if (e < 0 || e >= kEta) continue;
      int distance = (e - ce) * (e - ce) + d * d;
      int value = peak / (1 + distance) + uniform(0, 40);
      int& cell = ev.et[e * kPhi + ((cp + d) % kPhi + kPhi) % kPhi];
      cell = std::min(32767, cell + value);
    }
  }
}

Event Bench::random_event(const std::string& name, int bank, int jets, bool coarse) {
  Event ev = blank(name, bank);
  for (int i = 0; i < kEta * kPhi; i++) {
    if (uniform(0, 99) < 35) ev.et[i] = coarse ? 64 * uniform(0, 3) : uniform(0, 500);
  }
  for (int j = 0; j < jets; j++) add_jet(ev, uniform(0, kEta - 1), uniform(0, kPhi - 1), uniform(500, 24000));
  if (coarse) {
    for (int i = 0; i < kEta * kPhi; i++) ev.et[i] = (ev.et[i] / 1024) * 1024;
  }
  return ev;
}

// Place equal-tower plateaus over a background below every plateau, with h + 1 free
// rows and columns between their regions, so no plateau tower sees another plateau.
// A box plateau is a random subset of an (h + 1) x (h + 1) box. A walk plateau steps
// at most h in eta and phi at a time inside a (2h + 2) x (2h + 2) region, so it is
// connected but can be wider than one window and bend back on itself.
Event Bench::plateau_event(const std::string& name, int bank, bool walks, std::vector<Plateau>& found) {
  Event ev = blank(name, bank);
  for (auto& value : ev.et) {
    if (uniform(0, 99) < 40) value = uniform(0, 300);
  }
  int size = walks ? 2 * kHalf + 2 : kHalf + 1;
  int stride = size + kHalf + 1;
  int eta_offset = uniform(0, stride - 1) - kHalf;
  int phi_offset = uniform(0, kPhi - 1);
  std::vector<int> used;
  for (int e0 = eta_offset; e0 < kEta; e0 += stride) {
    for (int b = 0; b + stride <= kPhi; b += stride) {
      if (uniform(0, 2) == 0) continue;
      Plateau plateau;
      do {
        plateau.value = uniform(400, 30000);
      } while (std::find(used.begin(), used.end(), plateau.value) != used.end());
      used.push_back(plateau.value);
      int low = std::max(e0, 0);
      int high = std::min(e0 + size - 1, kEta - 1);
      if (low > high) continue;
      auto index_of = [&](int e, int d) { return e * kPhi + (phi_offset + b + d) % kPhi; };
      if (walks) {
        int e = uniform(low, high);
        int d = uniform(0, size - 1);
        int steps = uniform(1, 12);
        for (int k = 0; k < steps; k++) {
          int index = index_of(e, d);
          if (std::find(plateau.towers.begin(), plateau.towers.end(), index) == plateau.towers.end()) {
            plateau.towers.push_back(index);
          }
          e = std::clamp(e + uniform(-kHalf, kHalf), low, high);
          d = std::clamp(d + uniform(-kHalf, kHalf), 0, size - 1);
        }
      } else {
        bool full = uniform(0, 3) == 0;
        for (int e = low; e <= high; e++) {
          for (int d = 0; d < size; d++) {
            if (full || uniform(0, 1) == 0) plateau.towers.push_back(index_of(e, d));
          }
        }
        if (plateau.towers.empty()) plateau.towers.push_back(index_of(uniform(low, high), uniform(0, size - 1)));
      }
      for (int index : plateau.towers) ev.et[index] = plateau.value;
      found.push_back(plateau);
    }
  }
  return ev;
}

// Put a lone seed of value v at (unity row, cp) and annulus towers of sum A, choosing v
// and A so that moving the rounding of P by round_shift changes the jet ET
bool Bench::rounding_jet(Event& ev, int cp, int round_shift) {
  int ce = unity_row_;
  std::vector<int> annulus;
  for (int e = ce - kHalf - 1; e <= ce + kHalf + 1; e++) {
    if (e < 0 || e >= kEta) continue;
    annulus.push_back(e * kPhi + ((cp - kHalf - 1) % kPhi + kPhi) % kPhi);
    annulus.push_back(e * kPhi + (cp + kHalf + 1) % kPhi);
  }
  for (int a = 0; a <= 1500; a++) {
    int left = a;
    for (int index : annulus) {
      ev.et[index] = std::min(left, thr_[0] - 1);
      left -= ev.et[index];
    }
    if (left > 0) break;
    int64_t product = a * pileup_k(ce);
    if ((product >> 8) == ((product - round_shift) >> 8)) continue;
    int first = std::max<int64_t>(thr_[0] + 1, (product >> 10) + 256);
    for (int v = first; v < first + 64; v++) {
      ev.et[ce * kPhi + cp] = v;
      Slot exact = jet_of(ev, ce, cp, gains_);
      Slot moved = jet_of(ev, ce, cp, gains_, round_shift);
      if (exact.et != moved.et) {
        std::printf("  rounding jet at (%d, %d): seed %d, annulus %d, K %ld, ET %u, %u with the rounding moved by %d\n",
                    ce, cp, v, a, long(pileup_k(ce)), exact.et, moved.et, round_shift);
        return true;
      }
    }
  }
  for (int index : annulus) ev.et[index] = 0;
  ev.et[ce * kPhi + cp] = 0;
  return false;
}

// Every placed plateau must give exactly one object, at its lowest tower and h strips
// past its last strip, in the reference and in the design
void Bench::check_plateaus() {
  int checked = 0;
  for (const Plateau& plateau : plateaus_) {
    const Event& ev = events_[plateau.event];
    int lowest = *std::min_element(plateau.towers.begin(), plateau.towers.end());
    int last = *std::max_element(plateau.towers.begin(), plateau.towers.end()) / kPhi;
    int centre = std::min(last + kHalf, kEta - 1);
    auto inside = [&](int tower) {
      return std::find(plateau.towers.begin(), plateau.towers.end(), tower) != plateau.towers.end();
    };

    // Count the reference objects on the plateau
    int expected = 0;
    bool expected_place = false;
    for (const auto& [at, slots] : expect_objects_[plateau.event]) {
      for (const Slot& slot : slots) {
        int tower = int(slot.eta) * kPhi + int(slot.phi);
        if (!inside(tower)) continue;
        expected++;
        expected_place = tower == lowest && at == centre;
      }
    }

    // Count the design objects on the plateau
    int seen = 0;
    bool seen_place = false;
    const std::vector<int>& towers = seed_towers_[plateau.event];
    for (size_t k = 0; k < towers.size(); k++) {
      if (!inside(towers[k])) continue;
      seen++;
      seen_place = towers[k] == lowest && seed_centres_[plateau.event][k] == centre;
    }

    char what[200];
    if (expected != 1 || !expected_place) {
      std::snprintf(what, sizeof what,
                    "reference gives %d objects for a plateau of %zu towers at value %d, lowest tower %d %s", expected,
                    plateau.towers.size(), plateau.value, lowest, expected_place ? "in place" : "misplaced");
      fail(what);
    }
    if (seen != 1 || !seen_place) {
      std::snprintf(what, sizeof what,
                    "design gives %d objects for a plateau of %zu towers at value %d in event %s, lowest tower %d %s",
                    seen, plateau.towers.size(), plateau.value, ev.name.c_str(), lowest,
                    seen_place ? "in place" : "misplaced");
      fail(what);
    }
    checked++;
  }
  std::printf("  plateaus: %d checked, errors %ld\n", checked, errors_);
  if (checked < 20) fail("too few plateaus were checked");
  plateaus_.clear();
}

void Bench::expect_shape(int event, std::vector<std::pair<int, int>> seeds) {
  std::sort(seeds.begin(), seeds.end());
  shapes_.push_back(Shape{event, seeds});
}

// Compare the seed towers and centres of every directed shape with its hand list
void Bench::check_shapes() {
  for (const Shape& shape : shapes_) {
    const Event& ev = events_[shape.event];
    std::vector<std::pair<int, int>> reference;
    for (const auto& [centre, slots] : expect_objects_[shape.event]) {
      for (const Slot& slot : slots) reference.push_back({int(slot.eta) * kPhi + int(slot.phi), centre});
    }
    std::sort(reference.begin(), reference.end());
    std::vector<std::pair<int, int>> design;
    const std::vector<int>& towers = seed_towers_[shape.event];
    for (size_t k = 0; k < towers.size(); k++) design.push_back({towers[k], seed_centres_[shape.event][k]});
    std::sort(design.begin(), design.end());
    char what[200];
    for (const auto* got : {&reference, &design}) {
      if (*got == shape.seeds) continue;
      std::snprintf(what, sizeof what, "%s of shape %s: %zu seeds, want %zu", got == &reference ? "reference" : "design",
                    ev.name.c_str(), got->size(), shape.seeds.size());
      fail(what);
      for (const auto& [index, centre] : *got) {
        std::printf("    got (%d, %d) at centre %d\n", index / kPhi, index % kPhi, centre);
      }
      for (const auto& [index, centre] : shape.seeds) {
        std::printf("    want (%d, %d) at centre %d\n", index / kPhi, index % kPhi, centre);
      }
    }
  }
  std::printf("  shapes: %zu checked, errors %ld\n", shapes_.size(), errors_);
  shapes_.clear();
}

int Bench::queue_event(const Event& source) {
  Event ev = source;
  ev.tag = next_tag_;
  next_tag_ = (next_tag_ + 1) % 8;
  events_.push_back(ev);
  expect_objects_.push_back(model_event(ev, thr_[ev.bank], gains_));
  int index = int(events_.size()) - 1;
  for (int e = 0; e < kEta; e++) schedule_.push_back(Cycle{index, e, false});
  return index;
}

void Bench::queue_gap(int cycles) {
  for (int i = 0; i < cycles; i++) schedule_.push_back(Cycle{});
}

// Drive the queued strips and check every centre at its own cycle
void Bench::run_schedule(bool refill) {
  long start = cycle_;
  std::vector<int> done_events;
  for (size_t i = 0; i < schedule_.size(); i++) {
    const Cycle& slot = schedule_[i];
    long sample = start + long(i);
    top_->soft_rst = slot.soft_reset;
    top_->strip_valid = slot.event >= 0;
    top_->refill_req = refill;
    if (slot.soft_reset) {
      for (auto it = expect_.begin(); it != expect_.end();) {
        if (it->first >= sample) {
          it = expect_.erase(it);
        } else {
          ++it;
        }
      }
      for (auto it = expect_flag_.begin(); it != expect_flag_.end();) {
        if (it->first >= sample) {
          it = expect_flag_.erase(it);
        } else {
          ++it;
        }
      }
    }
    if (slot.event >= 0) {
      const Event& ev = events_[slot.event];
      bool dropped = slot.soft_reset;
      int e = slot.strip;
      top_->strip_first = e == 0;
      top_->strip_last = e == kEta - 1;
      top_->strip_eta = e;
      top_->strip_tag = ev.tag;
      top_->strip_bank = ev.bank;
      for (int p = 0; p < kPhi; p++) {
        uint32_t tower = uint32_t(ev.et[e * kPhi + p]) | (uint32_t(uniform(0, 15)) << 15) |
                         (uint32_t(ev.sat[e * kPhi + p]) << 19);
        set_bits(top_->strip_tower, p * kTowerBits, kTowerBits, tower);
      }
      Centre centre;
      centre.event = slot.event;
      centre.eta = e;
      auto objects = expect_objects_[slot.event].find(e);
      if (objects != expect_objects_[slot.event].end()) centre.slots = objects->second;
      if (!dropped) expect_[sample + kLatency - 1] = centre;
      if (!dropped && gains_.bad[ev.bank][e]) expect_flag_[sample + kLatency - 4] = ev.tag;
      if (refill && e == kEta - 1) expect_refill_[sample + kHalf + 10] = true;
    } else {
      top_->strip_first = 0;
      top_->strip_last = 0;
      for (int p = 0; p < kPhi; p++) set_bits(top_->strip_tower, p * kTowerBits, kTowerBits, uint32_t(uniform(0, 0xFFFFF)));
    }
    tick();
  }
  top_->soft_rst = 0;
  top_->strip_valid = 0;
  top_->refill_req = 0;
  for (int i = 0; i < kLatency + 4; i++) tick();
  if (!expect_.empty()) fail("centres left unchecked");
  if (!expect_flag_.empty()) fail("parity posts left unchecked");
  if (!expect_refill_.empty()) fail("refill pulse left unchecked");
  expect_.clear();
  expect_flag_.clear();
  expect_refill_.clear();
  schedule_.clear();
}

int Bench::run() {
  std::printf("tcj_jet unit test: N_ETA %d N_PHI %d JET_WIN %d, latency %d\n", kEta, kPhi, kWin, kLatency);

  // Leave reset from a random state
  top_->rst_n = 0;
  top_->seed_thr_0 = thr_[0];
  top_->seed_thr_1 = thr_[1];
  for (int i = 0; i < 4; i++) tick();
  top_->rst_n = 1;
  tick();
  // Pick a unity-gain row whose K is odd, so the rounding of P can move either way
  for (int ce = kEta - 1; ce >= 0 && unity_row_ < 0; ce--) {
    if (ce != 5 && pileup_k(ce) % 2 == 1) unity_row_ = ce;
  }
  if (unity_row_ < 0) fail("no eta row has an odd pile-up scale");
  load_gains();
  std::printf("  loaded gain rows of both banks (%d cycles), unity gain on bank 0 row %d\n", int(cycle_),
              unity_row_);

  // Queue directed shapes
  // Each shape lists its seed towers and the centres that carry them, worked out
  // by hand from the plateau rule, and both the reference and the design must
  // give exactly that list.
  constexpr int kValue = 2500;
  auto put = [](Event& ev, int e, int p, int value) { ev.et[e * kPhi + ((p % kPhi) + kPhi) % kPhi] = value; };
  auto closes = [](int last) { return std::min(last + kHalf, kEta - 1); };
  auto tower = [](int e, int p) { return e * kPhi + ((p % kPhi) + kPhi) % kPhi; };
  int straddle = -1;
  {
    Event ev = blank("straddle", 0);
    add_jet(ev, kEta / 2, 0, 12000);
    add_jet(ev, 3, kPhi - 1, 6000);
    straddle = queue_event(ev);
  }
  {
    Event ev = blank("block across phi zero", 0);
    for (int e = 10; e <= 12; e++)
      for (int d = -3; d <= 1; d++) put(ev, e, d, 5000);
    expect_shape(queue_event(ev), {{tower(10, 0), closes(12)}});
  }
  {
    Event ev = blank("equal strip", 0);
    for (int p = 0; p < kPhi; p++) put(ev, 7, p, kValue);
    expect_shape(queue_event(ev), {{tower(7, 0), closes(7)}});
  }
  {
    Event ev = blank("ring above run", 0);
    for (int p = 0; p < kPhi; p++) put(ev, 7, p, 2600);
    for (int p = 10; p <= 12; p++) put(ev, 6, p, 2600);
    expect_shape(queue_event(ev), {{tower(6, 10), closes(7)}});
  }
  {
    Event ev = blank("pair across phi zero", 0);
    put(ev, 5, kPhi - 1, kValue);
    put(ev, 5, 0, kValue);
    expect_shape(queue_event(ev), {{tower(5, 0), closes(5)}});
  }
  {
    Event ev = blank("threshold", 0);
    put(ev, 5, 10, thr_[0]);
    put(ev, kEta / 2, 20, thr_[0] - 1);
    put(ev, kEta - 3, 3, thr_[0] + 1);
    expect_shape(queue_event(ev), {{tower(5, 10), closes(5)}, {tower(kEta - 3, 3), kEta - 1}});
  }
  {
    Event ev = blank("equal event", 0);
    for (auto& value : ev.et) value = 777;
    expect_shape(queue_event(ev), {{tower(0, 0), kEta - 1}});
  }

  // Two arms that meet at a bar. The right arm starts a strip earlier, so its seed
  // wins although the left arm's sector is lower.
  {
    Event ev = blank("U", 0);
    int top = 2;
    int bar = top + kHalf + 2;
    int left = kPhi / 4;
    int right = left + 2 * kHalf + 2;
    for (int e = top; e <= bar; e++) put(ev, e, left, kValue);
    for (int e = top - 1; e <= bar; e++) put(ev, e, right, kValue);
    for (int p = left; p <= right; p++) put(ev, bar, p, kValue);
    expect_shape(queue_event(ev), {{tower(top - 1, right), closes(bar)}});
  }
  {
    Event ev = blank("U across phi zero", 1);
    int top = 1;
    int bar = top + kHalf + 1;
    for (int e = top; e <= bar; e++) {
      put(ev, e, -kHalf - 1, kValue);
      put(ev, e, kHalf + 1, kValue);
    }
    for (int p = -kHalf - 1; p <= kHalf + 1; p++) put(ev, bar, p, kValue);
    expect_shape(queue_event(ev), {{tower(top, kHalf + 1), closes(bar)}});
  }

  // A bar that splits into two arms of different lengths, so the plateau's home
  // moves when the lower arm ends
  {
    Event ev = blank("inverted U", 0);
    int top = 1;
    int left = 2;
    int right = left + 3 * kHalf;
    for (int p = left; p <= right; p++) put(ev, top, p, kValue);
    for (int e = top; e <= top + kHalf + 1; e++) put(ev, e, left, kValue);
    for (int e = top; e <= top + 2 * kHalf + 1; e++) put(ev, e, right, kValue);
    expect_shape(queue_event(ev), {{tower(top, left), closes(top + 2 * kHalf + 1)}});
  }

  // A square outline wider than the window, across phi zero
  {
    Event ev = blank("ring", 0);
    int top = 1;
    int side = 2 * kHalf + 2;
    int left = kPhi - kHalf;
    for (int d = 0; d <= side; d++) {
      put(ev, top, left + d, kValue);
      put(ev, top + side, left + d, kValue);
    }
    for (int e = top; e <= top + side; e++) {
      put(ev, e, left, kValue);
      put(ev, e, left + side, kValue);
    }
    expect_shape(queue_event(ev), {{tower(top, 0), closes(top + side)}});
  }

  // A chain from the first strip to the last, stepping two columns per strip
  {
    Event ev = blank("diagonal chain", 1);
    for (int e = 0; e < kEta; e++) put(ev, e, 5 + 2 * e, kValue);
    expect_shape(queue_event(ev), {{tower(0, 5), kEta - 1}});
  }

  // Peaks h strips apart link, h + 1 strips apart do not, in one column and on a diagonal
  {
    Event ev = blank("column reach", 0);
    int top = 1;
    int near = 2;
    int far = near + 2 * kHalf + 2;
    put(ev, top, near, kValue);
    put(ev, top + kHalf, near, kValue);
    put(ev, top, far, kValue);
    put(ev, top + kHalf + 1, far, kValue);
    expect_shape(queue_event(ev), {{tower(top, near), closes(top + kHalf)},
                                   {tower(top, far), closes(top)},
                                   {tower(top + kHalf + 1, far), closes(top + kHalf + 1)}});
  }
  {
    Event ev = blank("diagonal reach", 1);
    int top = 1;
    int near = kPhi - 2;
    int far = near + 2 * kHalf + 2;
    put(ev, top, near, kValue);
    put(ev, top + kHalf, near + kHalf, kValue);
    put(ev, top, far, kValue);
    put(ev, top + 1, far + kHalf + 1, kValue);
    expect_shape(queue_event(ev), {{tower(top, near), closes(top + kHalf)},
                                   {tower(top, far), closes(top)},
                                   {tower(top + 1, far + kHalf + 1), closes(top + 1)}});
  }

  // The most plateaus that can close together, h + 1 columns apart in one strip,
  // in the first, a middle and the last strip
  {
    int most = kPhi / (kHalf + 1);
    int middle = kEta / 2 - 1;
    Event ev = blank("most plateaus", 0);
    std::vector<std::pair<int, int>> seeds;
    for (int row : {0, middle, kEta - 1}) {
      for (int k = 0; k < most; k++) {
        put(ev, row, k * (kHalf + 1), kValue + row);
        seeds.push_back({tower(row, k * (kHalf + 1)), closes(row)});
      }
    }
    expect_shape(queue_event(ev), seeds);
  }

  // Arms of random length down to one full-ring bar, so every open plateau merges
  for (int i = 0; i < 3; i++) {
    Event ev = blank("comb", i % 2);
    int bar = kHalf + 3;
    int best = kEta * kPhi;
    for (int p = 0; p + 2 * kHalf + 2 <= kPhi; p += 2 * kHalf + 2) {
      int top = uniform(0, bar - 1);
      for (int e = top; e < bar; e++) put(ev, e, p + i, kValue);
      best = std::min(best, tower(top, p + i));
    }
    for (int p = 0; p < kPhi; p++) put(ev, bar, p, kValue);
    expect_shape(queue_event(ev), {{best, closes(bar)}});
  }

  {
    Event ev = random_event("saturated", 0, 3, false);
    for (int i = 0; i < 6; i++) {
      int index = uniform(0, kEta * kPhi - 1);
      ev.et[index] = 32000 + uniform(0, 767);
      ev.sat[index] = 1;
    }
    queue_event(ev);
  }
  {
    Event ev = blank("eta edges", 0);
    add_jet(ev, 0, 5, 9000);
    add_jet(ev, 1, kPhi / 2, 15000);
    add_jet(ev, kEta - 1, 20 % kPhi, 11000);
    add_jet(ev, kEta - 2, kPhi - 9, 20000);
    queue_event(ev);
  }
  {
    Event ev = blank("full scale", 0);
    for (auto& value : ev.et) value = 32767;
    ev.et[9 * kPhi + 4] = 0;
    queue_event(ev);
  }
  {
    Event ev = random_event("pile-up", 0, 0, false);
    for (auto& value : ev.et) value = 3000 + uniform(0, 2000);
    add_jet(ev, kEta / 2, kPhi / 2, 8000);
    queue_event(ev);
  }
  {
    Event ev = blank("last rows", 0);
    add_jet(ev, kEta - 1, 10 % kPhi, 22000);
    add_jet(ev, kEta - 2, 30 % kPhi, 18000);
    add_jet(ev, kEta - 3, kPhi - 4, 16000);
    queue_event(ev);
    Event next = random_event("after last rows", 1, 4, false);
    add_jet(next, 0, 12 % kPhi, 20000);
    add_jet(next, 1, 40 % kPhi, 14000);
    queue_event(next);
  }
  {
    Event ev = blank("pile-up rounding", 0);
    bool up = unity_row_ >= 0 && rounding_jet(ev, kPhi / 4, 1);
    bool down = unity_row_ >= 0 && rounding_jet(ev, 3 * kPhi / 4, -1);
    if (!up || !down) fail("no jet found whose ET depends on the pile-up rounding");
    queue_event(ev);
  }
  run_schedule(false);
  std::printf("  directed events: %ld centres, %ld seeds checked, errors %ld\n", checked_centres_, checked_seeds_,
              errors_);
  check_shapes();
  if (seeds_seen_[straddle] < 1) fail("jet across phi zero not found");

  // Run plateaus in boxes of one window and walks wider than one
  for (int i = 0; i < 12; i++) {
    std::vector<Plateau> found;
    int bank = i % 2;
    bool walks = i >= 4;
    Event ev = plateau_event(walks ? "plateau walks" : "plateau boxes", bank, walks, found);
    int index = queue_event(ev);
    for (Plateau& plateau : found) {
      plateau.event = index;
      plateaus_.push_back(plateau);
    }
  }
  run_schedule(false);
  check_plateaus();

  // Run sparse equal peaks of two values over a low background, so plateaus of any
  // shape start, merge and close in every strip
  for (int i = 0; i < 8; i++) {
    Event ev = blank("peak soup", i % 2);
    int density = 1 << (i % 4);
    for (auto& value : ev.et) {
      if (uniform(0, 99) < 30) value = uniform(0, 200);
      if (uniform(0, 99) < density) value = uniform(0, 2) == 0 ? 3000 : 2000;
    }
    queue_event(ev);
    if (uniform(0, 2) == 0) queue_gap(uniform(1, 5));
  }
  run_schedule(false);
  std::printf("  peak soup: %ld centres, %ld seeds checked, errors %ld\n", checked_centres_, checked_seeds_, errors_);

  // Run random events on both banks, with gaps and many ties
  for (int i = 0; i < 24; i++) {
    int bank = uniform(0, 1);
    bool coarse = uniform(0, 3) == 0;
    queue_event(random_event(coarse ? "random coarse" : "random", bank, uniform(0, 8), coarse));
    if (uniform(0, 5) == 0) queue_gap(uniform(1, 40));
  }
  run_schedule(false);
  std::printf("  random events: %ld centres, %ld seeds checked, errors %ld\n", checked_centres_, checked_seeds_,
              errors_);

  // Reset in mid-event and restart at once
  queue_event(random_event("before reset", 0, 4, false));
  {
    Event ev = random_event("cut by reset", 1, 4, false);
    queue_event(ev);
    schedule_.resize(schedule_.size() - kEta / 2);
    schedule_.back().soft_reset = true;
  }
  queue_event(random_event("after reset", 1, 5, false));
  queue_event(random_event("after reset 2", 0, 5, false));
  run_schedule(false);
  std::printf("  soft reset: %ld centres, %ld seeds checked, errors %ld\n", checked_centres_, checked_seeds_, errors_);

  // Refill bank 0 from bank 1, then run on the copied rows
  top_->live_bank = 1;
  queue_event(random_event("refill", 1, 6, false));
  run_schedule(true);
  for (int row = 0; row < kEta; row++) {
    gains_.bad[0][row] = gains_.bad[1][row];
    for (int bin = 0; bin < kBins; bin++) gains_.gain[0][row][bin] = gains_.gain[1][row][bin];
  }
  queue_event(random_event("on refilled bank", 0, 8, false));
  queue_event(random_event("on refilled bank 2", 0, 8, false));
  run_schedule(false);
  top_->live_bank = 0;
  std::printf("  refill: %ld centres, %ld seeds checked, errors %ld\n", checked_centres_, checked_seeds_, errors_);

  std::printf("  parity posts %ld, refill pulses %ld, most objects at one centre %d\n", checked_posts_,
              checked_refills_, most_slots_);
  if (most_slots_ != kPhi / (kHalf + 1)) fail("no centre carried the most plateaus that can close together");
  if (checked_posts_ == 0) fail("no gain parity post was checked");
  if (checked_refills_ != 1) fail("exactly one refill pulse was expected");
  bool pass = errors_ == 0 && checked_seeds_ > 0;
  std::printf("%s: tcj_jet W%d N_PHI %d N_ETA %d, %ld centres, %ld seeds, %ld errors\n", pass ? "PASS" : "FAIL", kWin,
              kPhi, kEta, checked_centres_, checked_seeds_, errors_);
  return pass ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  int status = bench.run();
  return status;
}
