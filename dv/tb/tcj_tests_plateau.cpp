// Plateau tracker tests

#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <functional>
#include <map>
#include <stdexcept>
#include <string>
#include <utility>
#include <vector>

#include "tcj_bench.h"
#include "tcj_regs.h"
#include "tcj_tests.h"

namespace tcjtb {

namespace {

using Towers = std::vector<tcjm::RawTower>;

struct Site {
  int eta = 0;
  int phi = 0;
};

// Towers of one case, each shape in a group of its own, and the seeds the case must give
struct Case {
  std::string name;
  Towers towers;
  std::vector<int> group;
  std::vector<Site> jet_seeds;
  std::vector<Site> cluster_seeds;
};

struct Listed {
  int et = 0;
  int eta = 0;
  int phi = 0;
};

enum class Finder { Jet, Tau, Eg };

// Geometry

int half_width(const Bench& b) { return (b.build.jet_win - 1) / 2; }

int wrap(const Bench& b, int phi) { return ((phi % b.build.n_phi) + b.build.n_phi) % b.build.n_phi; }

int phi_distance(const Bench& b, int a, int c) {
  int d = std::abs(wrap(b, a) - wrap(b, c));
  return std::min(d, b.build.n_phi - d);
}

int index_of(const Bench& b, const Site& site) { return site.eta * b.build.n_phi + wrap(b, site.phi); }

Case blank_case(const Bench& b, const std::string& name) {
  Case c;
  c.name = name;
  c.towers.assign(b.build.n_towers(), tcjm::RawTower());
  c.group.assign(b.build.n_towers(), -1);
  return c;
}

// Place a tower with H/E 0 and the EM bit, which passes the reset e/γ cuts
void place(const Bench& b, Case& c, int eta, int phi, int raw, int group) {
  if (eta < 0 || eta >= b.build.n_eta) throw std::runtime_error("case tower outside the eta range");
  int i = eta * b.build.n_phi + wrap(b, phi);
  c.towers[i].et = static_cast<uint16_t>(raw);
  c.towers[i].hoe = 0;
  c.towers[i].em = 1;
  c.group[i] = group;
}

// Check that towers of different groups are at least h + 2 apart, so that no
// group reaches into the peak window or the jet annulus of another
bool groups_apart(const Bench& b, const Case& c) {
  const int gap = half_width(b) + 2;
  std::vector<int> placed;
  for (int i = 0; i < b.build.n_towers(); ++i)
    if (c.group[i] >= 0) placed.push_back(i);
  for (size_t x = 0; x < placed.size(); ++x)
    for (size_t y = x + 1; y < placed.size(); ++y) {
      int i = placed[x], j = placed[y];
      if (c.group[i] == c.group[j]) continue;
      int de = std::abs(i / b.build.n_phi - j / b.build.n_phi);
      int dp = phi_distance(b, i % b.build.n_phi, j % b.build.n_phi);
      if (std::max(de, dp) < gap) return false;
    }
  return true;
}

// Find a free site at least h + 2 from every placed tower, from the top strip down
bool free_site(const Bench& b, const Case& c, Site* site) {
  const int gap = half_width(b) + 2;
  for (int eta = b.build.n_eta - 1; eta >= 0; --eta)
    for (int phi = 0; phi < b.build.n_phi; ++phi) {
      bool clear = true;
      for (int de = -gap + 1; clear && de < gap; ++de)
        for (int dp = -gap + 1; clear && dp < gap; ++dp) {
          int e = eta + de;
          if (e < 0 || e >= b.build.n_eta) continue;
          if (c.group[e * b.build.n_phi + wrap(b, phi + dp)] >= 0) clear = false;
        }
      if (clear) {
        site->eta = eta;
        site->phi = phi;
        return true;
      }
    }
  return false;
}

// Expected objects, unity gains

int64_t calibrated(const Bench& b, const Towers& towers, int eta, int phi) {
  if (eta < 0 || eta >= b.build.n_eta) return 0;
  return 32 * static_cast<int64_t>(towers[eta * b.build.n_phi + wrap(b, phi)].et);
}

int jet_et(const Bench& b, const Towers& towers, const Site& seed) {
  const int h = half_width(b);
  int64_t window = 0, outer = 0;
  int rows_window = 0, rows_outer = 0;
  for (int eta = seed.eta - h - 1; eta <= seed.eta + h + 1; ++eta) {
    if (eta < 0 || eta >= b.build.n_eta) continue;
    const bool inner = std::abs(eta - seed.eta) <= h;
    ++rows_outer;
    if (inner) ++rows_window;
    for (int d = -h - 1; d <= h + 1; ++d) {
      int64_t c = calibrated(b, towers, eta, seed.phi + d);
      outer += c;
      if (inner && std::abs(d) <= h) window += c;
    }
  }
  const int64_t n_window = static_cast<int64_t>(b.build.jet_win) * rows_window;
  const int64_t n_annulus = static_cast<int64_t>(b.build.jet_win + 2) * rows_outer - n_window;
  const int64_t k = (2048 * n_window + n_annulus) / (2 * n_annulus);
  const int64_t pileup = ((outer - window) * k) >> 8;
  const int64_t energy = std::max<int64_t>(0, 4 * window - pileup);
  return static_cast<int>(std::min<int64_t>(65535, (energy * 512 + 16384) >> 15));
}

// Cluster ET of the tau (rows ce - 1 to ce + 1 for the outer towers) or the e/γ candidate (row ce only)
int cluster_et(const Bench& b, const Towers& towers, const Site& seed, bool tau, int64_t threshold) {
  auto present = [&](int eta) { return eta >= 0 && eta < b.build.n_eta; };
  bool member[3][3] = {};
  int64_t energy = calibrated(b, towers, seed.eta, seed.phi);
  member[1][1] = true;
  for (int de = -1; de <= 1; ++de)
    for (int dp = -1; dp <= 1; ++dp) {
      if ((de == 0 && dp == 0) || !present(seed.eta + de)) continue;
      int64_t c = calibrated(b, towers, seed.eta + de, seed.phi + dp);
      if (c < threshold) continue;
      energy += c;
      member[de + 1][dp + 1] = true;
    }
  for (int de = tau ? -1 : 0; de <= (tau ? 1 : 0); ++de)
    for (int side = -1; side <= 1; side += 2) {
      if (!present(seed.eta + de) || !member[de + 1][side + 1]) continue;
      int64_t c = calibrated(b, towers, seed.eta + de, seed.phi + 2 * side);
      if (c >= threshold) energy += c;
    }
  return static_cast<int>(std::min<int64_t>(65535, (energy + 8) >> 4));
}

struct Limits {
  int64_t jet_seed = TCJ_JET_SEED_THR_RESET;
  int64_t eg_seed = TCJ_EG_SEED_THR_RESET;
  int64_t eg_cluster = TCJ_EG_CLUS_THR_RESET;
  int64_t tau_cluster = TCJ_TAU_CLUS_THR_RESET;
};

int object_et(const Bench& b, const Towers& towers, const Site& seed, Finder finder, const Limits& limits) {
  switch (finder) {
    case Finder::Jet:
      return jet_et(b, towers, seed);
    case Finder::Tau:
      return cluster_et(b, towers, seed, true, limits.tau_cluster);
    default:
      return cluster_et(b, towers, seed, false, limits.eg_cluster);
  }
}

// Rank the seeds by ET, then by lower tower index
std::vector<Listed> ranked(const Bench& b, const Towers& towers, const std::vector<Site>& seeds, Finder finder,
                           const Limits& limits) {
  std::vector<Listed> list;
  for (const Site& seed : seeds) {
    Listed object;
    object.et = object_et(b, towers, seed, finder, limits);
    object.eta = seed.eta;
    object.phi = wrap(b, seed.phi);
    list.push_back(object);
  }
  const int n_phi = b.build.n_phi;
  std::sort(list.begin(), list.end(), [n_phi](const Listed& x, const Listed& y) {
    if (x.et != y.et) return x.et > y.et;
    return x.eta * n_phi + x.phi < y.eta * n_phi + y.phi;
  });
  return list;
}

int rank_of(const std::vector<Listed>& list, const Site& site) {
  for (size_t r = 0; r < list.size(); ++r)
    if (list[r].eta == site.eta && list[r].phi == site.phi) return static_cast<int>(r);
  return -1;
}

// Frame fields

uint32_t frame_object(const Event& e, int object) {
  uint64_t word = e.frame_seen[object / 8][(object % 8) / 2];
  return static_cast<uint32_t>(word >> (32 * (object % 2)));
}

std::string describe(const Listed& object) {
  return "et " + std::to_string(object.et) + " at (" + std::to_string(object.eta) + "," +
         std::to_string(object.phi) + ")";
}

std::string describe_word(uint32_t word) {
  char text[96];
  std::snprintf(text, sizeof text, "0x%08x (et %u at (%u,%u))", word, word & 0xFFFF, (word >> 16) & 0x3F,
                (word >> 22) & 0x7F);
  return text;
}

std::string site_list(const std::vector<int>& indices, int n_phi) {
  std::string text;
  for (size_t i = 0; i < indices.size() && i < 12; ++i)
    text += " (" + std::to_string(indices[i] / n_phi) + "," + std::to_string(indices[i] % n_phi) + ")";
  if (indices.size() > 12) text += " and " + std::to_string(indices.size() - 12) + " more";
  return indices.empty() ? " none" : text;
}

// Case checks

class CaseCheck {
 public:
  CaseCheck(Bench& bench, const Limits& limits) : b_(bench), limits_(limits) {}

  void keep(long index, Case c) {
    cases_.erase(cases_.begin(), cases_.lower_bound(index - 64));
    cases_[index] = std::move(c);
  }

  const Case* find(long index) const {
    auto it = cases_.find(index);
    return it == cases_.end() ? nullptr : &it->second;
  }

  // Compare the frame and the model with the case, and count the events that agree
  bool check(const Event& e) {
    auto it = cases_.find(e.index);
    if (it == cases_.end() || !e.data_known || (e.flags & tcjm::FLAG_LANE)) return false;
    const Case& c = it->second;
    ++checked;
    bool frame = true, model = true;
    const int n_eg = b_.build.n_eg, n_tau = b_.build.n_tau, n_jet = b_.build.n_jet;
    frame &= compare(e, c, Finder::Eg, "e/γ", 0, n_eg, e.expected.all_eg, &model);
    frame &= compare(e, c, Finder::Tau, "tau", n_eg, n_tau, e.expected.all_tau, &model);
    frame &= compare(e, c, Finder::Jet, "jet", n_eg + n_tau, n_jet, e.expected.all_jets, &model);
    if (frame) ++frame_good;
    if (model) ++model_good;
    if (b_.options.verbose) b_.note("event %ld %s: frame %s, model %s", e.index, c.name.c_str(),
                                    frame ? "agrees" : "differs", model ? "agrees" : "differs");
    cases_.erase(it);
    return frame && model;
  }

  long checked = 0;
  long frame_good = 0;
  long model_good = 0;

 private:
  bool compare(const Event& e, const Case& c, Finder finder, const char* name, int first, int size,
               const std::vector<tcjm::Object>& model_all, bool* model) {
    const std::vector<Site>& seeds = finder == Finder::Jet ? c.jet_seeds : c.cluster_seeds;
    std::vector<Listed> expected = ranked(b_, c.towers, seeds, finder, limits_);

    // Compare the model's candidates with the seeds of the case
    std::vector<int> want, got;
    for (const Site& seed : seeds) want.push_back(index_of(b_, seed));
    for (const tcjm::Object& object : model_all) got.push_back(object.eta * b_.build.n_phi + object.phi);
    std::sort(want.begin(), want.end());
    std::sort(got.begin(), got.end());
    if (want != got) {
      Mismatch m;
      m.event = e.index;
      m.what = std::string("model ") + name + " seeds against the case " + c.name;
      m.expected = site_list(want, b_.build.n_phi);
      m.seen = site_list(got, b_.build.n_phi);
      b_.fail(m);
      *model = false;
    }

    // Compare every rank of the frame list, quality bits aside, and report the first that differs
    bool same = true;
    int seen_count = 0;
    for (int rank = 0; rank < size; ++rank) {
      const int object = first + rank;
      const uint32_t word = frame_object(e, object);
      if (word) ++seen_count;
      const bool listed = rank < static_cast<int>(expected.size());
      bool match = word == 0;
      if (listed) {
        const Listed& x = expected[rank];
        uint32_t fields = static_cast<uint32_t>(x.et) | (static_cast<uint32_t>(x.eta) << 16) |
                          (static_cast<uint32_t>(x.phi) << 22);
        match = word != 0 && (word & 0x1FFFFFFFu) == fields;
      }
      if (match) continue;
      if (!same) continue;
      Mismatch m;
      m.event = e.index;
      m.word = object / 8;
      m.lane = (object % 8) / 2;
      m.what = std::string("frame ") + name + " rank " + std::to_string(rank) + " against the case " + c.name;
      m.expected = listed ? describe(expected[rank]) : "empty";
      m.seen = describe_word(word);
      b_.fail(m);
      same = false;
    }
    const int want_count = std::min<int>(size, static_cast<int>(expected.size()));
    if (seen_count != want_count) {
      Mismatch m;
      m.event = e.index;
      m.what = std::string("frame ") + name + " count against the case " + c.name;
      m.expected = std::to_string(want_count);
      m.seen = std::to_string(seen_count);
      b_.fail(m);
      same = false;
    }
    return same;
  }

  Bench& b_;
  Limits limits_;
  std::map<long, Case> cases_;
};

// Send the towers of each drawn case and keep the case for its frame
void send_cases(Bench& b, CaseCheck& checker, std::function<Case(const Event&)> draw) {
  ++b.source_epoch;
  b.source = [&checker, draw](const Event& e) {
    Case c = draw(e);
    Towers towers = c.towers;
    checker.keep(e.index, std::move(c));
    return towers;
  };
}

// Case events checked and agreeing, by case
struct CaseTally {
  explicit CaseTally(size_t cases) : checked(cases, 0), agreed(cases, 0) {}
  std::vector<long> checked;
  std::vector<long> agreed;
};

// Check each frame whose event has a case, and tally it under the event index modulo the number of cases
void check_case_frames(Bench& b, CaseCheck& checker, CaseTally& tally) {
  b.on_frame = [&b, &checker, &tally](const Event& e) {
    const Case* c = checker.find(e.index);
    if (!c) return;
    const std::string name = c->name;
    const long before = checker.checked;
    const bool good = checker.check(e);
    if (checker.checked == before) return;
    const size_t which = static_cast<size_t>(e.index) % tally.checked.size();
    ++tally.checked[which];
    if (good) ++tally.agreed[which];
    b.note("event %ld, %s: %s", e.index, name.c_str(), good ? "agrees with the case" : "differs from the case");
  };
}

// Start with unity gains and the reset thresholds in both banks
Limits start_unity(Bench& b) {
  b.read_build();
  b.start_traffic(std::max(72, 2 * b.build.n_eta + 40), 0, false);
  BankImage image = b.unity_image();
  b.note("loading unity gains and the reset thresholds into both banks");
  b.load_both_banks(image);
  b.clear_status();
  Limits limits;
  limits.jet_seed = image.thr[0] & 0xFFFF;
  limits.eg_seed = image.thr[2] & 0xFFFF;
  limits.eg_cluster = image.thr[3] & 0xFFFF;
  limits.tau_cluster = image.thr[6] & 0xFFFF;
  b.note("banks loaded, live bank %d, lanes locked 0x%x", b.live_bank(), b.lane_locked_mask());
  return limits;
}

void wait_markers(Bench& b, int count) {
  for (int i = 0; i < count; ++i) b.run_until_edge(b.next_marker_edge(b.edge()) + 1);
}

long quiet(Bench& b, long from) {
  long k = b.quiet_event(from, 1);
  if (k < 0) {
    b.check(false, "an event clear of orbit markers exists");
    throw std::runtime_error("no event clear of orbit markers");
  }
  return k;
}

// Equal ET, lower index closing later

// Column A from strip 2 down to its last strip at phi 5, and the single tower B
struct TieLayout {
  int first = 2;
  int last = 16;
  int column_phi = 5;
  Site single;
};

TieLayout tie_layout(const Bench& b) {
  TieLayout layout;
  const int h = half_width(b);
  layout.last = std::min(16, b.build.n_eta - 2 - h);
  layout.single.eta = std::min(10, layout.last - 2);
  layout.single.phi = 5 * b.build.n_phi / 8;
  return layout;
}

Case tie_case(const Bench& b, const TieLayout& layout, const std::string& name, int column, int single,
              int larger, int larger_from, bool* fits) {
  Case c = blank_case(b, name);
  for (int eta = layout.first; eta <= layout.last; ++eta) place(b, c, eta, layout.column_phi, column, 0);
  place(b, c, layout.single.eta, layout.single.phi, single, 1);
  Site a{layout.first, layout.column_phi};
  c.jet_seeds = {a, layout.single};

  // Add larger single towers, one per free site
  for (int i = 0; i < larger; ++i) {
    Site site;
    if (!free_site(b, c, &site)) {
      *fits = false;
      break;
    }
    place(b, c, site.eta, site.phi, larger_from + i, 2 + i);
    c.jet_seeds.push_back(site);
  }
  c.cluster_seeds = c.jet_seeds;
  *fits = *fits && groups_apart(b, c);
  return c;
}

void plateau_tie_order(Bench& b) {
  Limits limits = start_unity(b);
  const TieLayout layout = tie_layout(b);
  const Site a{layout.first, layout.column_phi};
  const Site single = layout.single;
  const int n_jet = b.build.n_jet, n_tau = b.build.n_tau, n_eg = b.build.n_eg;
  b.note("column A at (%d..%d,%d) seeds at (%d,%d), single B at (%d,%d)", layout.first, layout.last,
         layout.column_phi, a.eta, a.phi, single.eta, single.phi);

  // Search the column value whose jet ET a single tower can match
  int column = 0, matched = 0;
  for (int value = 10; value < 256 && !column; ++value) {
    bool fits = true;
    Case probe = tie_case(b, layout, "probe", value, 0, 0, 0, &fits);
    int et = jet_et(b, probe.towers, a);
    if (et % 2 == 0 && et / 2 >= 10 && et / 2 + n_jet < 511 && 32 * value >= limits.jet_seed) {
      column = value;
      matched = et / 2;
    }
  }
  b.check(column > 0, "a column value whose jet ET a single tower matches");
  if (!column) return;
  b.note("jet case: column raw %d and single raw %d, both of jet ET %d", column, matched, 2 * matched);

  // Match the tau and e/γ ET with a single tower of twice the column value
  const int cluster_column = 20;
  const int cluster_single = 2 * cluster_column;

  struct Variant {
    std::string name;
    Finder finder;
    int larger;
  };
  const std::vector<Variant> variants = {{"jet tie", Finder::Jet, 0},
                                         {"jet tie at the last rank", Finder::Jet, n_jet - 1},
                                         {"cluster tie", Finder::Tau, 0},
                                         {"cluster tie at the last tau rank", Finder::Tau, n_tau - 1},
                                         {"cluster tie at the last e/γ rank", Finder::Eg, n_eg - 1}};

  // Check the construction of every variant before any traffic
  std::vector<Case> cases;
  for (const Variant& variant : variants) {
    bool fits = true;
    const bool jets = variant.finder == Finder::Jet;
    Case c = tie_case(b, layout, variant.name, jets ? column : cluster_column, jets ? matched : cluster_single,
                      variant.larger, (jets ? matched : cluster_single) + 1, &fits);
    b.check(fits, variant.name + ": every shape fits at h + 2 from the others");
    std::vector<Listed> list = ranked(b, c.towers, c.jet_seeds, variant.finder, limits);
    const int size = variant.finder == Finder::Jet ? n_jet : variant.finder == Finder::Tau ? n_tau : n_eg;
    const int rank_a = rank_of(list, a), rank_b = rank_of(list, single);
    const bool tied = rank_a >= 0 && rank_b >= 0 && list[rank_a].et == list[rank_b].et;
    b.check(tied && rank_b == rank_a + 1, variant.name + ": A and B tie with A ranked first");
    if (variant.larger > 0) b.check(rank_a == size - 1, variant.name + ": A falls on the last kept rank");
    b.note("%s: A rank %d, B rank %d, ET %d, list of %d", variant.name.c_str(), rank_a, rank_b,
           rank_a >= 0 ? list[rank_a].et : -1, size);
    cases.push_back(c);
  }

  CaseCheck checker(b, limits);
  send_cases(b, checker, [&cases](const Event& e) { return cases[e.index % cases.size()]; });
  CaseTally tally(cases.size());
  check_case_frames(b, checker, tally);
  long total = b.options.events > 0 ? b.options.events : 3 * static_cast<long>(cases.size());
  b.run_events(total);
  b.drain();
  for (size_t i = 0; i < cases.size(); ++i) b.note("%s: %ld events agree", cases[i].name.c_str(), tally.agreed[i]);
  b.note("%ld events checked, frame agrees in %ld, model in %ld", checker.checked, checker.frame_good,
         checker.model_good);
  b.check(checker.checked >= static_cast<long>(cases.size()), "tie events were checked");
}

// Stripes of equal towers in every strip

// Stripes every h + 1 columns give floor(N_PHI / (h + 1)) plateaus for either
// finder, and stripes every second column give one jet plateau and N_PHI / 2 cluster plateaus
Case stripe_case(const Bench& b, std::mt19937_64& rng, bool jet_spacing) {
  const int h = half_width(b);
  const int spacing = jet_spacing ? h + 1 : 2;
  const int count = b.build.n_phi / spacing;
  const int offset = static_cast<int>(rng() % (jet_spacing ? h + 1 : 2));
  const int value = 16 + static_cast<int>(rng() % 400);
  Case c = blank_case(b, jet_spacing ? "stripes every h + 1" : "stripes every second column");
  for (int s = 0; s < count; ++s) {
    const int phi = offset + s * spacing;
    for (int eta = 0; eta < b.build.n_eta; ++eta) place(b, c, eta, phi, value, s);
    c.cluster_seeds.push_back(Site{0, phi});
    if (jet_spacing) c.jet_seeds.push_back(Site{0, phi});
  }
  if (!jet_spacing) c.jet_seeds.push_back(Site{0, offset});
  return c;
}

void plateau_dead_time(Bench& b) {
  Limits limits = start_unity(b);
  const int h = half_width(b);
  const long total = b.options.events > 0 ? b.options.events : 3000;
  const int jet_plateaus = b.build.n_phi / (h + 1);
  b.note("stripes every %d columns give %d plateaus, stripes every second column %d cluster plateaus", h + 1,
         jet_plateaus, b.build.n_phi / 2);

  CaseCheck checker(b, limits);
  send_cases(b, checker, [&b](const Event& e) { return stripe_case(b, b.rng, e.index % 2 == 0); });
  b.run_events(4);
  b.drain();

  // Count every frame from here on
  const long frames_before = b.frames_checked();
  const long failures_before = b.failures();
  long off_slot = 0, lane_flags = 0, objects_expected = 0, objects_seen = 0, agreed = 0;
  long jet_events = 0, jet_counts_good = 0;
  b.on_frame = [&](const Event& e) {
    if (e.flags & tcjm::FLAG_LANE) ++lane_flags;
    if (!frame_on_slot(b, e)) ++off_slot;
    if (e.data_known) count_objects(b, e, objects_expected, objects_seen);
    const Case* c = checker.find(e.index);
    if (c && e.data_known && !(e.flags & tcjm::FLAG_LANE)) {
      // Count the jets and taus of the frame against the plateaus of the case
      const int want_jets = std::min<int>(b.build.n_jet, static_cast<int>(c->jet_seeds.size()));
      const int want_taus = std::min<int>(b.build.n_tau, static_cast<int>(c->cluster_seeds.size()));
      int jets = 0, taus = 0;
      for (int o = 0; o < b.build.n_jet; ++o) jets += frame_object(e, b.build.n_eg + b.build.n_tau + o) != 0;
      for (int o = 0; o < b.build.n_tau; ++o) taus += frame_object(e, b.build.n_eg + o) != 0;
      ++jet_events;
      if (jets == want_jets && taus == want_taus) ++jet_counts_good;
    }
    if (checker.check(e)) ++agreed;
  };
  b.run_events_in_chunks(total, 500, "stripe events");
  b.drain();
  const long frames = b.frames_checked() - frames_before;
  const long mismatches = b.failures() - failures_before;
  std::printf("DEAD TIME plateaus build %dx%d W%d: %ld consecutive stripe events, %ld frames, %ld off their slot, "
              "%ld of %ld objects delivered, jet and tau counts right in %ld of %ld, %ld mismatches\n",
              b.build.n_eta, b.build.n_phi, b.build.jet_win, total, frames, off_slot, objects_seen,
              objects_expected, jet_counts_good, jet_events, mismatches);
  b.check(frames >= total, "a frame for every event");
  b.check(off_slot == 0 && lane_flags == 0, "every frame on time with every lane delivering");
  b.check(objects_seen == objects_expected && objects_expected > 0, "no candidate dropped");
  b.check(jet_events >= total - 8 && jet_counts_good == jet_events, "jet and tau counts follow the plateaus");
  b.check(agreed == checker.checked, "every stripe event agrees with its case");
}

// Resets with plateaus open

void plateau_resets(Bench& b) {
  Limits limits = start_unity(b);
  const uint32_t length = static_cast<uint32_t>(b.orbit_length());
  const int frame_end = b.build.frame_l() + b.build.frame_words() - 1;

  CaseCheck checker(b, limits);
  send_cases(b, checker, [&b](const Event& e) { return stripe_case(b, b.rng, e.index % 2 == 0); });
  long agreed = 0;
  b.on_frame = [&](const Event& e) {
    if (checker.check(e)) ++agreed;
  };
  b.run_events(4);

  // Soft reset acting at every third edge of an event, from its first word to its last frame word
  long resets = 0, checked_after = 0;
  for (int offset = 0; offset < frame_end; offset += 3) {
    const long k = quiet(b, b.next_event_index() + 2);
    const uint64_t start = b.predict_event_edge(k);
    ApbResult reset = b.apb_at(soft_reset_request(), start + offset - 1);
    b.check(!reset.error, "soft reset write accepted");
    const long before = checker.checked;
    ++resets;
    wait_markers(b, 1);
    b.run_events(4);
    b.drain();
    const long after = checker.checked - before;
    checked_after += after;
    b.note("soft reset at E_k + %d of event %ld, %ld plateau events checked after it", offset, k, after);
    b.check(after >= 1, "plateau events are checked after each soft reset");
  }

  // Hold rst_n low from an edge of an event, with an APB access in the first cycle after it
  for (int offset = 1; offset < frame_end; offset += 7) {
    const long k = quiet(b, b.next_event_index() + 2);
    const uint64_t low = b.predict_event_edge(k) + offset;
    while (b.queued_edge() < low) b.step();
    const int hold = 1 + static_cast<int>(b.rng() % 4);
    b.hold_apb_during_reset(true);
    b.set_rst_n(false);
    b.run(hold + 1);
    b.hold_apb_during_reset(false);
    b.set_rst_n(true);
    const uint64_t release = b.queued_edge();
    const long before = checker.checked;
    ++resets;
    ApbRequest request;
    request.addr = TCJ_ID;
    ApbResult first = b.apb_at(request, release + 1);
    b.check(!first.error && first.rdata == TCJ_ID_VALUE && first.edge == release + 1,
            "APB access in the first cycle after rst_n");

    // Restore the orbit length and relock
    b.apb_write(TCJ_ORBIT_LENGTH, length);
    b.run(2);
    b.schedule_resync(b.queued_edge() + 1);
    b.run(4);
    wait_markers(b, 2);
    b.run_events(4);
    b.drain();
    const long after = checker.checked - before;
    checked_after += after;
    b.note("rst_n low for %d edges from E_k + %d of event %ld, %ld plateau events checked after it", hold + 1,
           offset, k, after);
    b.check(after >= 1, "plateau events are checked after each rst_n");
  }
  b.drain();
  b.note("%ld resets, %ld plateau events checked after them, %ld of %ld agree with their case", resets,
         checked_after, agreed, checker.checked);
  b.check(agreed == checker.checked && checker.checked > 0, "every plateau event agrees with its case");
}

// Plateaus on the first and last strips

Case edge_case(const Bench& b, int kind, int value, bool* fits) {
  const int n = b.build.n_eta, p = b.build.n_phi, h = half_width(b);
  const int left = 3 * h;
  const int middle = p / 2 + 4;
  Case c;
  switch (kind) {
    case 0: {
      // A V whose arms meet in strip h, once inside the ring and once across phi zero
      c = blank_case(b, "first strip");
      place(b, c, 0, left, value, 0);
      place(b, c, h, left + h, value, 0);
      place(b, c, 0, left + 2 * h, value, 0);
      place(b, c, 0, p - h, value, 1);
      place(b, c, h, 0, value, 1);
      place(b, c, 0, h, value, 1);
      place(b, c, 0, middle, value, 2);
      place(b, c, 1, middle + 1, value, 2);
      place(b, c, 0, middle + 2, value, 2);
      c.jet_seeds = {{0, left}, {0, h}, {0, middle}};
      c.cluster_seeds = {{0, left}, {h, left + h}, {0, left + 2 * h}, {0, p - h}, {h, 0}, {0, h}, {0, middle}};
      break;
    }
    case 1: {
      // Two plateaus joined by one tower of the last strip, the lower-index one to the right, and a clusterer pair
      c = blank_case(b, "merge in the last strip");
      place(b, c, n - 2, left, value, 0);
      place(b, c, n - 1 - h, left + 2 * h, value, 0);
      place(b, c, n - 1, left + h, value, 0);
      place(b, c, n - 2, p - h, value, 1);
      place(b, c, n - 1 - h, h, value, 1);
      place(b, c, n - 1, 0, value, 1);
      place(b, c, n - 2, middle, value, 2);
      place(b, c, n - 2, middle + 2, value, 2);
      place(b, c, n - 1, middle + 1, value, 2);
      c.jet_seeds = {{n - 1 - h, left + 2 * h}, {n - 1 - h, h}, {n - 2, middle}};
      c.cluster_seeds = {{n - 2, left},      {n - 1 - h, left + 2 * h}, {n - 1, left + h},
                         {n - 2, p - h},     {n - 1 - h, h},            {n - 1, 0},
                         {n - 2, middle}};
      break;
    }
    case 2: {
      // A column through every strip, then a pair, a chain and a run in the last strip
      c = blank_case(b, "first to last strip");
      const int column = 2 * h + 2;
      const int pair = column + h + 2 + h + 2;
      const int chain = pair + h + h + 2;
      const int run = chain + 2 * h + h + 2;
      for (int eta = 0; eta < n; ++eta) place(b, c, eta, column, value, 0);
      place(b, c, n - 1, pair, value, 1);
      place(b, c, n - 1, pair + h, value, 1);
      for (int i = 0; i < 3; ++i) place(b, c, n - 1, chain + i * h, value, 2);
      for (int i = 0; i < 3; ++i) place(b, c, n - 1, run + i, value, 3);
      c.jet_seeds = {{0, column}, {n - 1, pair}, {n - 1, chain}, {n - 1, run}};
      c.cluster_seeds = {{0, column},       {n - 1, pair},           {n - 1, pair + h}, {n - 1, chain},
                         {n - 1, chain + h}, {n - 1, chain + 2 * h}, {n - 1, run}};
      break;
    }
    default: {
      c = blank_case(b, "every tower equal");
      for (int eta = 0; eta < n; ++eta)
        for (int phi = 0; phi < p; ++phi) place(b, c, eta, phi, value, 0);
      c.jet_seeds = {{0, 0}};
      c.cluster_seeds = {{0, 0}};
      break;
    }
  }
  *fits = *fits && groups_apart(b, c);
  return c;
}

void plateau_first_last(Bench& b) {
  Limits limits = start_unity(b);
  const int kinds = 4;

  // Check the construction of every kind before any traffic
  for (int kind = 0; kind < kinds; ++kind) {
    bool fits = true;
    Case c = edge_case(b, kind, 40, &fits);
    b.check(fits, c.name + ": every shape fits at h + 2 from the others");
    b.note("%s: %zu jet seeds, %zu cluster seeds", c.name.c_str(), c.jet_seeds.size(), c.cluster_seeds.size());
  }

  CaseCheck checker(b, limits);
  send_cases(b, checker, [&b, kinds](const Event& e) {
    bool fits = true;
    return edge_case(b, static_cast<int>(e.index % kinds), 12 + static_cast<int>(b.rng() % 200), &fits);
  });
  CaseTally tally(kinds);
  check_case_frames(b, checker, tally);
  long total = b.options.events > 0 ? b.options.events : 3 * kinds;
  b.run_events(total);
  b.drain();
  for (int kind = 0; kind < kinds; ++kind) {
    bool fits = true;
    b.note("%s: %ld of %ld events agree", edge_case(b, kind, 40, &fits).name.c_str(), tally.agreed[kind],
           tally.checked[kind]);
    b.check(tally.checked[kind] >= 2, "events of every kind were checked");
  }
}

}  // namespace

void test_plateau_tie_order(Bench& b) { plateau_tie_order(b); }
void test_plateau_dead_time(Bench& b) { plateau_dead_time(b); }
void test_plateau_resets(Bench& b) { plateau_resets(b); }
void test_plateau_first_last(Bench& b) { plateau_first_last(b); }

}  // namespace tcjtb
