// Seed plateau and pile-up tests

#include <algorithm>
#include <cstdint>
#include <map>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "tcj_bench.h"
#include "tcj_regs.h"

namespace tcjtb {

namespace {

using Towers = std::vector<tcjm::RawTower>;

int wrap(const Bench& b, int phi) { return ((phi % b.build.n_phi) + b.build.n_phi) % b.build.n_phi; }

void place(Towers& towers, const Bench& b, int eta, int phi, int et, int hoe = 1) {
  tcjm::RawTower& tower = towers[eta * b.build.n_phi + wrap(b, phi)];
  tower.et = static_cast<uint16_t>(et);
  tower.hoe = static_cast<uint8_t>(hoe);
  tower.em = 0;
}

// Make the image only after the build is read, because its rows follow N_ETA and N_PHI
void start_with_unity(Bench& b) {
  b.read_build();
  b.start_traffic(std::max(72, 2 * b.build.n_eta + 40), 0, false);
  b.note("loading both banks through the idle bank and an arm");
  b.load_both_banks(b.unity_image());
  b.clear_status();
  b.note("banks loaded, live bank %d, lanes locked 0x%x", b.live_bank(), b.lane_locked_mask());
}

// Objects a frame carries in one list, whatever their order
struct FrameObject {
  int eta = 0, phi = 0, et = 0;
};

std::vector<FrameObject> frame_objects(const Event& e, int start, int count) {
  std::vector<FrameObject> objects;
  for (int object = start; object < start + count; ++object) {
    uint64_t word = e.frame_seen[object / 8][(object % 8) / 2];
    uint32_t bits = static_cast<uint32_t>(word >> (32 * (object % 2)));
    if (bits) objects.push_back({static_cast<int>((bits >> 16) & 0x3F), static_cast<int>((bits >> 22) & 0x7F),
                                 static_cast<int>(bits & 0xFFFF)});
  }
  return objects;
}

std::vector<FrameObject> frame_jet_list(const Bench& b, const Event& e) {
  return frame_objects(e, b.build.n_eg + b.build.n_tau, b.build.n_jet);
}

std::vector<FrameObject> frame_tau_list(const Bench& b, const Event& e) {
  return frame_objects(e, b.build.n_eg, b.build.n_tau);
}

std::vector<FrameObject> frame_eg_list(const Bench& b, const Event& e) { return frame_objects(e, 0, b.build.n_eg); }

uint32_t frame_ht(const Bench& b, const Event& e) {
  return static_cast<uint32_t>((e.frame_seen[b.build.frame_words() - 1][0] >> 24) & 0xFFFFFF);
}

// HT from the frame's own jets, valid when every jet of the event fits in the list
bool ht_counts_each_jet_once(const Bench& b, const Event& e) {
  uint64_t sum = 0;
  for (const FrameObject& jet : frame_jet_list(b, e))
    if (jet.et >= e.bank_model.thr.ht_thr) sum += static_cast<uint64_t>(jet.et);
  return frame_ht(b, e) == std::min<uint64_t>(sum, 0xFFFFFF);
}

// Plateau shaped as a U

struct Corner {
  int eta, phi;
};

using Seeds = std::vector<Corner>;

bool operator<(const Corner& a, const Corner& c) { return a.eta != c.eta ? a.eta < c.eta : a.phi < c.phi; }
bool operator==(const Corner& a, const Corner& c) { return a.eta == c.eta && a.phi == c.phi; }

std::string seed_text(Seeds seeds) {
  std::sort(seeds.begin(), seeds.end());
  std::string text;
  for (const Corner& seed : seeds) text += " (" + std::to_string(seed.eta) + "," + std::to_string(seed.phi) + ")";
  return seeds.empty() ? " none" : text;
}

bool same_seeds(Seeds seen, Seeds expected) {
  std::sort(seen.begin(), seen.end());
  std::sort(expected.begin(), expected.end());
  return seen == expected;
}

Seeds model_positions(const std::vector<tcjm::Object>& objects) {
  Seeds seeds;
  for (const tcjm::Object& object : objects) seeds.push_back({object.eta, object.phi});
  return seeds;
}

Seeds frame_positions(const std::vector<FrameObject>& objects) {
  Seeds seeds;
  for (const FrameObject& object : objects) seeds.push_back({object.eta, object.phi});
  return seeds;
}

Towers u_plateau(const Bench& b, const Corner& corner, int et) {
  Towers towers(b.build.n_towers());
  const int w = b.build.jet_win - 1;
  place(towers, b, corner.eta, corner.phi, et);
  for (int row = 1; row <= 5; ++row) {
    place(towers, b, corner.eta + row, corner.phi, et);
    place(towers, b, corner.eta + row, corner.phi + w, et);
  }
  for (int phi = 0; phi <= w; ++phi) place(towers, b, corner.eta + 5, corner.phi + phi, et);
  return towers;
}

void plateau_u(Bench& b) {
  start_with_unity(b);
  const int h = (b.build.jet_win - 1) / 2;

  // Keep every window clear of the eta edges, and cross phi zero with the second placement
  std::vector<Corner> corners = {{h + 2, 20}, {h + 3, b.build.n_phi - 3}};
  const int et = 40;
  long checked = 0, model_one = 0, design_one = 0;
  ++b.source_epoch;
  b.source = [&](const Event& e) { return u_plateau(b, corners[e.index % corners.size()], et); };
  b.on_frame = [&](const Event& e) {
    if (!e.data_known || (e.flags & tcjm::FLAG_LANE)) return;
    ++checked;
    const Corner& corner = corners[e.index % corners.size()];
    const Seeds model = model_positions(e.expected.all_jets);
    const Seeds frame = frame_positions(frame_jet_list(b, e));
    b.note("event %ld, U at (%d,%d): model seeds%s, frame jets%s", e.index, corner.eta, corner.phi,
           seed_text(model).c_str(), seed_text(frame).c_str());
    if (same_seeds(model, {corner})) ++model_one;
    if (same_seeds(frame, {corner})) ++design_one;
    b.check(ht_counts_each_jet_once(b, e), "HT counts the U's jet once");
  };
  b.run_events(8);
  b.drain();
  b.note("%ld U events checked, model gives one seed at the corner in %ld, design in %ld", checked, model_one,
         design_one);
  b.check(checked >= 4, "U plateau events were checked");
  b.check(model_one == checked, "the model gives one seed at the corner for every U plateau");
  b.check(design_one == checked, "the design sends one jet at the corner for every U plateau");
}

// Plateau of clusterer seeds

const Corner kClusterPlateau[] = {{0, 0}, {0, 2}, {1, 0}, {1, 1}, {1, 2}};

Towers cluster_plateau(const Bench& b, const Corner& first, int et) {
  Towers towers(b.build.n_towers());
  for (const Corner& offset : kClusterPlateau) place(towers, b, first.eta + offset.eta, first.phi + offset.phi, et, 0);
  return towers;
}

// The seed is the plateau's lowest tower index, which moves past phi zero when the plateau crosses it
Corner cluster_plateau_seed(const Bench& b, const Corner& first) {
  Seeds towers;
  for (const Corner& offset : kClusterPlateau) towers.push_back({first.eta + offset.eta, wrap(b, first.phi + offset.phi)});
  return *std::min_element(towers.begin(), towers.end());
}

// The reset cuts (H/E at most 2, shape cut off) pass towers of H/E 0 and EM 0, so
// the plateau's seed is an e/γ candidate as well as a tau
void plateau_cluster(Bench& b) {
  start_with_unity(b);

  // Place one shape inside the ring and two across phi zero
  const int n_eta = b.build.n_eta, n_phi = b.build.n_phi;
  std::vector<Corner> firsts = {{n_eta / 2, 5 * n_phi / 8}, {n_eta / 4, n_phi - 2}, {3 * n_eta / 4 - 1, n_phi - 1}};
  const int et = 20;
  long checked = 0, model_one = 0, design_one = 0;
  ++b.source_epoch;
  b.source = [&](const Event& e) { return cluster_plateau(b, firsts[e.index % firsts.size()], et); };
  b.on_frame = [&](const Event& e) {
    if (!e.data_known || (e.flags & tcjm::FLAG_LANE)) return;
    ++checked;
    const Corner& first = firsts[e.index % firsts.size()];
    const Seeds expected = {cluster_plateau_seed(b, first)};
    const Seeds model_tau = model_positions(e.expected.all_tau), model_eg = model_positions(e.expected.all_eg);
    const Seeds frame_tau = frame_positions(frame_tau_list(b, e)), frame_eg = frame_positions(frame_eg_list(b, e));
    b.note("event %ld, plateau from (%d,%d), seed expected at (%d,%d): model tau%s, e/γ%s; frame tau%s, e/γ%s",
           e.index, first.eta, first.phi, expected[0].eta, expected[0].phi, seed_text(model_tau).c_str(),
           seed_text(model_eg).c_str(), seed_text(frame_tau).c_str(), seed_text(frame_eg).c_str());
    if (same_seeds(model_tau, expected) && same_seeds(model_eg, expected)) ++model_one;
    if (same_seeds(frame_tau, expected) && same_seeds(frame_eg, expected)) ++design_one;
  };
  b.run_events(9);
  b.drain();
  b.note("%ld plateau events checked, model gives one seed at the lowest index in %ld, design in %ld", checked,
         model_one, design_one);
  b.check(checked >= 6, "cluster plateau events were checked");
  b.check(model_one == checked, "the model gives one tau and one e/γ at the lowest index of every plateau");
  b.check(design_one == checked, "the design sends one tau and one e/γ at the lowest index of every plateau");
}

// Directed plateau shapes

struct Shape {
  std::string name;
  Towers towers;
  Seeds jets;      // expected jet seeds
  Seeds clusters;  // expected tau seeds, each also an e/γ candidate
};

class ShapeBuilder {
 public:
  ShapeBuilder(const Bench& b, std::string name) : b_(b) {
    shape_.name = std::move(name);
    shape_.towers.assign(b.build.n_towers(), tcjm::RawTower{});
  }

  void tower(int eta, int phi, int et = kLevel) { place(shape_.towers, b_, eta, phi, et, 0); }

  void column(int phi, int first, int last) {
    for (int eta = first; eta <= last; ++eta) tower(eta, phi);
  }

  void row(int eta, int first, int last) {
    for (int phi = first; phi <= last; ++phi) tower(eta, phi);
  }

  Shape seeds(Seeds jets, Seeds clusters) {
    for (Corner& seed : jets) seed.phi = wrap(b_, seed.phi);
    for (Corner& seed : clusters) seed.phi = wrap(b_, seed.phi);
    shape_.jets = std::move(jets);
    shape_.clusters = std::move(clusters);
    return shape_;
  }

  static constexpr int kLevel = 20;

 private:
  const Bench& b_;
  Shape shape_;
};

// Shapes whose pieces lie g apart, for g past the jet half-width and for g = 2
std::vector<Shape> scaled_shapes(const Bench& b, int g) {
  const int n_eta = b.build.n_eta, n_phi = b.build.n_phi;
  const int h = (b.build.jet_win - 1) / 2;
  const std::string scale = " at gap " + std::to_string(g);
  auto apart = [g](int half, Seeds split, Seeds merged) { return g > half ? split : merged; };
  std::vector<Shape> shapes;

  // Spiral, whose inner arm is a plateau of its own until the outer ring reaches it
  {
    const int size = 3 * g + 1 <= n_eta ? 3 * g : 2 * g;
    const int top = (n_eta - size - 1) / 2, left = n_phi / 4;
    ShapeBuilder s(b, "spiral" + scale);
    s.column(left, top, top + size);
    s.row(top, left, left + size);
    s.column(left + size, top, top + size);
    s.row(top + size, left + g, left + size);
    s.column(left + g, top + g, top + size);
    s.row(top + g, left + g, left + size - g);
    s.column(left + size - g, top + g, top + size - g);
    shapes.push_back(s.seeds({{top, left}}, {{top, left}}));
  }

  // Nested U's
  {
    const int top = (n_eta - 2 * g - 1) / 2, centre = n_phi / 2;
    ShapeBuilder s(b, "nested U's" + scale);
    s.column(centre - g, top, top + g);
    s.column(centre + g, top, top + g);
    s.row(top + g, centre - g, centre + g);
    s.column(centre - 2 * g, top, top + 2 * g);
    s.column(centre + 2 * g, top, top + 2 * g);
    s.row(top + 2 * g, centre - 2 * g, centre + 2 * g);
    const Seeds split = {{top, centre - 2 * g}, {top, centre - g}}, merged = {{top, centre - 2 * g}};
    shapes.push_back(s.seeds(apart(h, split, merged), apart(1, split, merged)));
  }

  // Side-by-side U's joined by one strip below them, the right U starting one strip higher
  {
    const int length = 2 * g, top = (n_eta - length - 2) / 2, left = n_phi / 8;
    ShapeBuilder s(b, "side-by-side U's" + scale);
    s.column(left, top + 1, top + length);
    s.column(left + g, top + 1, top + length);
    s.row(top + length, left, left + g);
    s.column(left + 2 * g, top, top + length);
    s.column(left + 3 * g, top + 1, top + length);
    s.row(top + length, left + 2 * g, left + 3 * g);
    s.row(top + length + 1, left + g, left + 2 * g);
    shapes.push_back(s.seeds({{top, left + 2 * g}}, {{top, left + 2 * g}}));
  }

  // Four arms merged by their last strip
  {
    const int length = 2 * g, top = (n_eta - length - 3) / 2, left = n_phi / 8;
    const int starts[4] = {2, 1, 0, 1};
    ShapeBuilder s(b, "comb" + scale);
    for (int arm = 0; arm < 4; ++arm) s.column(left + arm * g, top + starts[arm], top + length);
    s.row(top + length, left, left + 3 * g);
    shapes.push_back(s.seeds({{top, left + 2 * g}}, {{top, left + 2 * g}}));
  }

  // U that closes at the last strip of the event
  {
    const int top = n_eta - 1 - 2 * g, left = n_phi / 2;
    ShapeBuilder s(b, "U merging at the last strip" + scale);
    s.column(left, top + 1, n_eta - 1);
    s.column(left + g, top, n_eta - 1);
    s.row(n_eta - 1, left, left + g);
    shapes.push_back(s.seeds({{top, left + g}}, {{top, left + g}}));
  }

  // U across phi zero, whose right arm past phi zero holds the lowest index
  {
    const int top = (n_eta - 2 * g - 1) / 2, left = n_phi - 2;
    ShapeBuilder s(b, "U across phi zero" + scale);
    s.column(left, top, top + 2 * g);
    s.column(left + g, top, top + 2 * g);
    s.row(top + 2 * g, left, left + g);
    shapes.push_back(s.seeds({{top, left + g}}, {{top, left + g}}));
  }
  return shapes;
}

std::vector<Shape> plateau_shape_list(const Bench& b) {
  const int n_eta = b.build.n_eta, n_phi = b.build.n_phi;
  const int h = (b.build.jet_win - 1) / 2;
  std::vector<Shape> shapes = scaled_shapes(b, h + 1);
  for (Shape& shape : scaled_shapes(b, 2)) shapes.push_back(shape);

  // Full ring
  {
    ShapeBuilder s(b, "full ring");
    s.row(n_eta / 2, 0, n_phi - 1);
    shapes.push_back(s.seeds({{n_eta / 2, 0}}, {{n_eta / 2, 0}}));
  }

  // Plateaus in the first two and the last two strips
  {
    ShapeBuilder s(b, "first and last strips");
    for (int eta : {0, 1, n_eta - 2, n_eta - 1}) s.row(eta, eta < 2 ? 5 : n_phi / 2, (eta < 2 ? 5 : n_phi / 2) + 2);
    shapes.push_back(s.seeds({{0, 5}, {n_eta - 2, n_phi / 2}}, {{0, 5}, {n_eta - 2, n_phi / 2}}));
  }

  // Pair across phi zero
  {
    ShapeBuilder s(b, "pair across phi zero");
    s.tower(5, n_phi - 1);
    s.tower(5, 0);
    shapes.push_back(s.seeds({{5, 0}}, {{5, 0}}));
  }

  // Equal neighbour with a larger tower in its own window: it is no peak, and the tower past it seeds
  {
    const int eta = n_eta / 2 + 2;
    ShapeBuilder s(b, "equal neighbour no peak, clusterer");
    s.tower(eta, 9, 30);
    s.tower(eta, 10);
    s.tower(eta, 11);
    shapes.push_back(s.seeds({{eta, 9}}, {{eta, 9}, {eta, 11}}));
  }
  {
    const int eta = n_eta / 2 + 2;
    ShapeBuilder s(b, "equal neighbour no peak, jets");
    s.tower(eta, 10 - h, 30);
    s.tower(eta, 10);
    s.tower(eta, 11);
    shapes.push_back(s.seeds({{eta, 10 - h}, {eta, 11}}, {{eta, 10 - h}, {eta, 10}}));
  }

  // U of the default build's example
  {
    ShapeBuilder s(b, "U from (3,20)");
    s.tower(3, 20);
    s.column(20, 4, 8);
    s.column(28, 4, 8);
    s.row(8, 20, 28);
    shapes.push_back(s.seeds({{3, 20}}, {{3, 20}}));
  }

  // Five clusterer towers whose first tower does not see the third
  {
    const int eta = n_eta / 2, phi = 5 * n_phi / 8;
    ShapeBuilder s(b, "five towers");
    for (const Corner& offset : kClusterPlateau) s.tower(eta + offset.eta, phi + offset.phi);
    shapes.push_back(s.seeds({{eta, phi}}, {{eta, phi}}));
  }
  return shapes;
}

// Compare one list of seeds, model and frame, with the shape's own expectation
bool check_seed_list(Bench& b, const Event& e, const Shape& shape, const char* list, const Seeds& expected,
                     const Seeds& model, const Seeds& frame) {
  bool model_ok = same_seeds(model, expected), frame_ok = same_seeds(frame, expected);
  if (!model_ok || !frame_ok)
    b.note("event %ld, %s, %s: expected%s, model%s, frame%s", e.index, shape.name.c_str(), list,
           seed_text(expected).c_str(), seed_text(model).c_str(), seed_text(frame).c_str());
  b.check(model_ok, shape.name + ": the model's " + list + " seeds match the shape");
  b.check(frame_ok, shape.name + ": the frame's " + list + " match the shape");
  return model_ok && frame_ok;
}

void plateau_shapes(Bench& b) {
  start_with_unity(b);
  const std::vector<Shape> shapes = plateau_shape_list(b);

  std::vector<long> seen(shapes.size(), 0), passed(shapes.size(), 0);
  ++b.source_epoch;
  b.source = [&](const Event& e) { return shapes[e.index % shapes.size()].towers; };
  b.on_frame = [&](const Event& e) {
    if (!e.data_known || (e.flags & tcjm::FLAG_LANE)) return;
    const size_t which = static_cast<size_t>(e.index) % shapes.size();
    const Shape& shape = shapes[which];
    ++seen[which];
    bool ok = check_seed_list(b, e, shape, "jet", shape.jets, model_positions(e.expected.all_jets),
                              frame_positions(frame_jet_list(b, e)));
    ok = check_seed_list(b, e, shape, "tau", shape.clusters, model_positions(e.expected.all_tau),
                         frame_positions(frame_tau_list(b, e))) && ok;
    ok = check_seed_list(b, e, shape, "e/γ", shape.clusters, model_positions(e.expected.all_eg),
                         frame_positions(frame_eg_list(b, e))) && ok;
    bool ht_ok = ht_counts_each_jet_once(b, e);
    b.check(ht_ok, shape.name + ": HT counts every jet of the frame once");
    if (ok && ht_ok) ++passed[which];
  };
  long total = b.options.events > 0 ? b.options.events : 4 * static_cast<long>(shapes.size());
  b.run_events(total);
  b.drain();

  // Report every shape
  for (size_t i = 0; i < shapes.size(); ++i) {
    b.note("%-40s %ld events, %ld as expected, jets%s, clusters%s", shapes[i].name.c_str(), seen[i], passed[i],
           seed_text(shapes[i].jets).c_str(), seed_text(shapes[i].clusters).c_str());
    b.check(seen[i] > 0, shapes[i].name + " was checked");
  }
}

// Random plateaus

// Towers from two or three values: a sparse background and strokes of the top value, which
// form rings, U's and irregular plateaus
Towers plateau_event(const Bench& b, std::mt19937_64& rng) {
  const int n_eta = b.build.n_eta, n_phi = b.build.n_phi;
  Towers towers(b.build.n_towers());
  const int base = 4 + static_cast<int>(rng() % 9);
  const int levels = 2 + static_cast<int>(rng() % 2);
  const int density = 5 + static_cast<int>(rng() % 40);
  for (int eta = 0; eta < n_eta; ++eta)
    for (int phi = 0; phi < n_phi; ++phi)
      if (static_cast<int>(rng() % 100) < density)
        place(towers, b, eta, phi, base * (1 + static_cast<int>(rng() % levels)), static_cast<int>(rng() % 4));

  // Draw strokes across the strips and around the ring
  const int strokes = static_cast<int>(rng() % 12);
  for (int k = 0; k < strokes; ++k) {
    int eta = static_cast<int>(rng() % n_eta), phi = static_cast<int>(rng() % n_phi);
    const bool along_phi = rng() % 2;
    const int length = along_phi ? 1 + static_cast<int>(rng() % n_phi) : 1 + static_cast<int>(rng() % (n_eta / 2));
    for (int step = 0; step < length && eta < n_eta; ++step) {
      place(towers, b, eta, phi, base * levels, 0);
      if (along_phi) {
        ++phi;
      } else {
        ++eta;
      }
    }
  }
  return towers;
}

// Peaks of a window half-width, counted apart from the model to show that multi-peak plateaus occur
int count_peaks(const Bench& b, const std::vector<uint32_t>& et, int h, uint32_t threshold) {
  const int n_eta = b.build.n_eta, n_phi = b.build.n_phi;
  int peaks = 0;
  for (int eta = 0; eta < n_eta; ++eta)
    for (int phi = 0; phi < n_phi; ++phi) {
      const uint32_t v = et[eta * n_phi + phi];
      bool peak = v >= 1 && v >= threshold;
      for (int de = -h; de <= h && peak; ++de)
        for (int dp = -h; dp <= h && peak; ++dp) {
          if (eta + de < 0 || eta + de >= n_eta) continue;
          peak = et[(eta + de) * n_phi + wrap(b, phi + dp)] <= v;
        }
      peaks += peak;
    }
  return peaks;
}

void plateau_random(Bench& b) {
  start_with_unity(b);
  const int h = (b.build.jet_win - 1) / 2;
  long checked = 0, jet_plateaus = 0, cluster_plateaus = 0, jets = 0, taus = 0;
  ++b.source_epoch;
  b.source = [&](const Event&) { return plateau_event(b, b.rng); };
  b.on_frame = [&](const Event& e) {
    if (!e.data_known || (e.flags & tcjm::FLAG_LANE)) return;
    ++checked;

    // Unity gains make every calibrated ET 32 times the raw ET
    std::vector<uint32_t> et(e.towers.size());
    for (size_t i = 0; i < et.size(); ++i) et[i] = 32u * (e.towers[i].et & 0x1FF);
    const auto& thr = e.bank_model.thr;
    if (count_peaks(b, et, h, thr.jet_seed_thr) > static_cast<int>(e.expected.all_jets.size())) ++jet_plateaus;
    if (count_peaks(b, et, 1, thr.eg_seed_thr) > static_cast<int>(e.expected.all_tau.size())) ++cluster_plateaus;
    jets += static_cast<long>(e.expected.all_jets.size());
    taus += static_cast<long>(e.expected.all_tau.size());

    if (static_cast<int>(e.expected.all_jets.size()) <= b.build.n_jet)
      b.check(ht_counts_each_jet_once(b, e), "event " + std::to_string(e.index) + ": HT counts every jet once");
  };
  long total = b.options.events > 0 ? b.options.events : 1000;
  b.run_events_in_chunks(total, 100, "events",
                         [&b] { return std::to_string(b.frames_checked()) + " frames checked"; });
  b.drain();
  b.note("%ld events checked, %ld jet and %ld tau candidates, plateaus of several peaks in %ld events for jets and "
         "%ld for the clusterer",
         checked, jets, taus, jet_plateaus, cluster_plateaus);
  b.check(checked >= total / 2, "plateau events were checked");
  b.check(jet_plateaus >= checked / 4, "jet plateaus of several peaks occur in a quarter of the events");
  b.check(cluster_plateaus >= checked / 4, "clusterer plateaus of several peaks occur in a quarter of the events");
}

// Pile-up rounding

// Jet ET from the specification's pile-up formula with both rounding constants open, unity jet gain
struct JetRounding {
  int k_offset = 0;
  int p_offset = 0;
};

int64_t jet_k(const Bench& b, int eta, int offset) {
  const int h = (b.build.jet_win - 1) / 2;
  int rows_window = 0, rows_outer = 0;
  for (int e = eta - h - 1; e <= eta + h + 1; ++e) {
    if (e < 0 || e >= b.build.n_eta) continue;
    ++rows_outer;
    if (e >= eta - h && e <= eta + h) ++rows_window;
  }
  const int64_t n_window = static_cast<int64_t>(b.build.jet_win) * rows_window;
  const int64_t n_annulus = static_cast<int64_t>(b.build.jet_win + 2) * rows_outer - n_window;
  return (2048 * n_window + n_annulus + offset) / (2 * n_annulus);
}

int64_t pileup(const Bench& b, int eta, int64_t annulus, const JetRounding& rounding) {
  return (annulus * jet_k(b, eta, rounding.k_offset) + rounding.p_offset) >> 8;
}

int64_t jet_et(int64_t window, int64_t pileup) {
  const int64_t energy = std::max<int64_t>(0, 4 * window - pileup);
  return std::min<int64_t>(0xFFFF, (energy * 512 + 16384) >> 15);
}

int64_t calibrated(int64_t raw, int64_t gain) { return (raw * gain + 8) >> 4; }

// Raise the seed threshold so annulus towers of up to 25 GeV stay below it
constexpr int64_t kSeedThreshold = 1600;

// One seed, one or two annulus towers in its own row, and one calibration gain for the whole row
struct RoundingJet {
  std::string change;
  int eta = 0;
  int gain = 0;
  int centre = 0;
  int annulus[2] = {0, 0};
  int64_t et = 0;
  int64_t et_changed = 0;
};

bool find_rounding_jet(const Bench& b, const JetRounding& change, const std::vector<int>& used, RoundingJet* jet) {
  for (int eta = 0; eta < b.build.n_eta; ++eta) {
    if (std::find(used.begin(), used.end(), eta) != used.end()) continue;
    if (change.k_offset != 0 && jet_k(b, eta, change.k_offset) == jet_k(b, eta, 0)) continue;
    for (int gain = 512; gain < 1024; ++gain)
      for (int first = 1; calibrated(first, gain) < kSeedThreshold; ++first)
        for (int second = 0; second <= first; ++second) {
          // Skip annulus sums whose pile-up the change leaves alone
          const int64_t ring = calibrated(first, gain) + calibrated(second, gain);
          const int64_t exact = pileup(b, eta, ring, JetRounding());
          const int64_t changed = pileup(b, eta, ring, change);
          if (exact == changed) continue;
          for (int centre = 20; centre < 511; ++centre) {
            const int64_t window = calibrated(centre, gain);
            if (window < kSeedThreshold || jet_et(window, exact) == jet_et(window, changed)) continue;
            jet->eta = eta;
            jet->gain = gain;
            jet->centre = centre;
            jet->annulus[0] = first;
            jet->annulus[1] = second;
            jet->et = jet_et(window, exact);
            jet->et_changed = jet_et(window, changed);
            return true;
          }
        }
  }
  return false;
}

void pileup_rounding(Bench& b) {
  b.read_build();
  const int h = (b.build.jet_win - 1) / 2;
  const int phi = b.build.n_phi / 2;

  // Find one rounding-sensitive jet for each change of one in a rounding constant
  struct Change {
    const char* name;
    JetRounding rounding;
  };
  const std::vector<Change> changes = {{"K constant + 1", {1, 0}},
                                       {"K constant - 1", {-1, 0}},
                                       {"P constant + 1", {0, 1}},
                                       {"P constant - 1", {0, -1}}};
  std::vector<RoundingJet> jets;
  std::vector<int> used;
  for (const Change& change : changes) {
    RoundingJet jet;
    if (!find_rounding_jet(b, change.rounding, used, &jet)) {
      b.note("%s changes no jet ET in this build", change.name);
      continue;
    }
    jet.change = change.name;
    used.push_back(jet.eta);
    jets.push_back(jet);
    b.note("%s: seed raw %d at eta %d, annulus raw %d and %d, row gain %d, ET %lld becomes %lld", change.name,
           jet.centre, jet.eta, jet.annulus[0], jet.annulus[1], jet.gain, static_cast<long long>(jet.et),
           static_cast<long long>(jet.et_changed));
  }
  bool full_range = b.build.jet_win == 9 && b.build.n_eta == 32;
  b.check(!full_range || jets.size() >= 3, "the default build has a jet sensitive to K + 1, P + 1 and P - 1");
  b.check(!jets.empty(), "a rounding-sensitive jet exists");

  // Load unity jet gains and each seed row's calibration gain
  BankImage image = b.unity_image();
  image.thr[0] = kSeedThreshold;
  const int mask_words = b.build.n_phi / 32;
  for (const RoundingJet& jet : jets)
    for (int m = 0; m < 8; ++m)
      image.cal[jet.eta][mask_words + m] = static_cast<uint32_t>(jet.gain) | (static_cast<uint32_t>(jet.gain) << 16);
  b.start_traffic(std::max(72, 2 * b.build.n_eta + 40), 0, false);
  b.note("loading both banks through the idle bank and an arm");
  b.load_both_banks(image);
  b.clear_status();

  // Send one jet per event and compare the seed's ET with the testbench's own formula
  std::map<long, size_t> jet_of_event;
  ++b.source_epoch;
  b.source = [&](const Event& e) {
    size_t which = static_cast<size_t>(e.index) % jets.size();
    jet_of_event[e.index] = which;
    const RoundingJet& jet = jets[which];
    Towers towers(b.build.n_towers());
    place(towers, b, jet.eta, phi, jet.centre);
    place(towers, b, jet.eta, phi + h + 1, jet.annulus[0]);
    place(towers, b, jet.eta, phi - h - 1, jet.annulus[1]);
    return towers;
  };
  long checked = 0;
  b.on_frame = [&](const Event& e) {
    if (!e.data_known || (e.flags & tcjm::FLAG_LANE)) return;
    auto found = jet_of_event.find(e.index);
    if (found == jet_of_event.end()) return;
    const RoundingJet& jet = jets[found->second];
    ++checked;
    const tcjm::Object& first = e.expected.jet[0];
    bool placed = first.valid && first.eta == jet.eta && first.phi == phi && e.expected.all_jets.size() == 1;
    b.check(placed, "one jet at the placed seed for " + jet.change);
    if (!placed) return;
    if (first.et != jet.et) {
      Mismatch m;
      m.event = e.index;
      m.what = "model jet ET against the pile-up formula (" + jet.change + ")";
      m.expected = std::to_string(jet.et);
      m.seen = std::to_string(first.et);
      b.fail(m);
    }
  };
  long total = b.options.events > 0 ? b.options.events : 4 * static_cast<long>(jets.size());
  b.run_events(total);
  b.drain();
  b.note("%ld rounding events checked", checked);
  b.check(checked >= static_cast<long>(jets.size()), "rounding events were checked");
}

}  // namespace

void test_plateau_u(Bench& b) { plateau_u(b); }
void test_plateau_cluster(Bench& b) { plateau_cluster(b); }
void test_plateau_shapes(Bench& b) { plateau_shapes(b); }
void test_plateau_random(Bench& b) { plateau_random(b); }
void test_pileup_rounding(Bench& b) { pileup_rounding(b); }

}  // namespace tcjtb
