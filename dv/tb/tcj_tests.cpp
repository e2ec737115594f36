// Top-level tests

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <stdexcept>
#include <string>
#include <utility>
#include <vector>

#include "tcj_bench.h"
#include "tcj_evgen.h"
#include "tcj_regs.h"
#include "tcj_tests.h"

namespace tcjtb {

namespace {

using Towers = std::vector<tcjm::RawTower>;

// Tower helpers

Towers blank(const Bench& b) { return Towers(b.build.n_towers()); }

int wrap_phi(const Bench& b, int phi) { return ((phi % b.build.n_phi) + b.build.n_phi) % b.build.n_phi; }

void put(Towers& towers, const Bench& b, int eta, int phi, int et, int hoe = 0, int em = 1) {
  if (eta < 0 || eta >= b.build.n_eta) return;
  tcjm::RawTower& tower = towers[eta * b.build.n_phi + wrap_phi(b, phi)];
  tower.et = static_cast<uint16_t>(std::min(et, 511));
  tower.hoe = static_cast<uint8_t>(hoe);
  tower.em = static_cast<uint8_t>(em);
}

// Place a peaked deposit whose centre is the unique maximum
void blob(Towers& towers, const Bench& b, int eta, int phi, int core, int radius) {
  for (int de = -radius; de <= radius; ++de)
    for (int dp = -radius; dp <= radius; ++dp) {
      int distance = std::max(std::abs(de), std::abs(dp));
      int et = core >> (distance + 1);
      if (distance == 0) et = core;
      if (et > 0) put(towers, b, eta + de, phi + dp, et, 1, 0);
    }
}

bool default_build(const Bench& b) {
  return b.build.n_eta == 32 && b.build.n_phi == 64 && b.build.jet_win == 9 && b.build.n_jet == 12;
}

void standard_start(Bench& b, bool random_leads = false, bool random_bank = true, bool dead_towers = true) {
  b.read_build();
  b.start_traffic(std::max(72, 2 * b.build.n_eta + 40), 0, random_leads);
  BankImage image = random_bank ? b.random_image(b.rng, true) : b.unity_image();
  if (!dead_towers)
    for (auto& row : image.cal)
      for (int w = 0; w < b.build.n_phi / 32; ++w) row[w] = 0;
  b.note("loading both banks through the idle bank and an arm");
  b.load_both_banks(image);
  b.clear_status();
  b.note("banks loaded, live bank %d, lanes locked 0x%x", b.live_bank(), b.lane_locked_mask());
}

// Read a register that changes with traffic and check it lies in a range
void expect_between(Bench& b, uint32_t addr, uint32_t low, uint32_t high, const char* name) {
  ApbResult result = b.apb_read(addr, false);
  if (result.error || result.rdata < low || result.rdata > high) {
    Mismatch m;
    m.what = std::string(name) + " within range";
    m.expected = std::to_string(low) + ".." + std::to_string(high);
    m.seen = result.error ? "PSLVERR" : std::to_string(result.rdata);
    b.fail(m);
  }
}

void random_gen(Bench& b) {
  b.gen.pileup_mean_gev = 0.2 + (b.rng() % 14) * 0.1;
  b.gen.n_jets = static_cast<int>(b.rng() % 6);
  b.gen.n_eg = static_cast<int>(b.rng() % 4);
  b.gen.n_tau = static_cast<int>(b.rng() % 3);
  b.gen.jet_et_min = 10;
  b.gen.jet_et_max = 60 + static_cast<double>(b.rng() % 200);
  b.gen.saturate_all = false;
}

// Pick an event with no marker close by, or stop the test when the orbit leaves no room
long quiet(Bench& b, long from, int margin = 1) {
  long k = b.quiet_event(from, margin);
  if (k < 0) {
    b.check(false, "an event clear of orbit markers exists");
    throw std::runtime_error("no event clear of orbit markers");
  }
  return k;
}

void run_past_event(Bench& b, long index) {
  b.run_until_event_started(index);
  b.run(b.build.n_eta + 3);
}

void wait_markers(Bench& b, int count) {
  for (int i = 0; i < count; ++i) b.run_until_edge(b.next_marker_edge(b.edge()) + 1);
}

// Random regression

void test_random(Bench& b) {
  b.bring_up(40 + static_cast<int>(b.rng() % 161), static_cast<int>(b.rng() % (8)), true);
  b.note("loading random banks");
  b.load_both_banks(b.random_image(b.rng, false));
  b.clear_status();
  ++b.source_epoch;
  b.source = [&b](const Event&) {
    random_gen(b);
    return tcjm::generate_event(b.build, b.gen, b.rng);
  };

  long total = b.options.events > 0 ? b.options.events : 200;
  long done = 0;
  int updates = 0;
  while (done < total) {
    long chunk = std::min<long>(25, total - done);
    b.run_events(chunk);
    done += chunk;

    // Update part of the idle bank during traffic and arm it
    if (!b.idle_locked() && !b.arm_pending()) {
      BankImage image = b.image_of_bank(b.live_bank() ^ 1);
      BankImage fresh = b.random_image(b.rng, b.rng() % 2);
      image.thr = fresh.thr;
      for (int i = 0; i < 4; ++i) {
        int row = static_cast<int>(b.rng() % b.build.n_eta);
        image.cal[row] = fresh.cal[row];
        image.jet[row] = fresh.jet[row];
        for (size_t w = 0; w < image.cal[row].size(); ++w) b.apb_write(TCJ_CAL_ROW(row, w), image.cal[row][w]);
        for (int w = 0; w < 8; ++w) b.apb_write(TCJ_JET_ROW(row, w), image.jet[row][w]);
      }
      for (int i = 0; i < 8; ++i) b.apb_write(TCJ_THR_IDLE + 4 * i, image.thr[i]);
      b.arm_ahead(2 + static_cast<int>(b.rng() % 2));
      ++updates;
    }
    b.note("%ld of %ld events, %ld frames checked, %d bank updates armed", done, total, b.frames_checked(), updates);
  }
  b.drain();
  b.check(b.frames_checked() > total / 2, "frames were checked");
}

// Random traffic with faults

bool all_lanes_locked(const Bench& b) {
  for (int lane = 0; lane < b.n_lanes; ++lane)
    if (b.lane_state(lane) != LaneState::Locked) return false;
  return true;
}

// Wait until an event has started since the last orbit marker and the next one is still far, because the
// lanes lock on the first event after a marker and the events a soft reset drops make that event hard to place
bool away_from_markers(Bench& b, uint64_t distance) {
  uint64_t since = b.build.n_eta + 8;
  for (long guard = 0; guard < 40L * b.orbit_length(); ++guard) {
    if (b.edge() >= b.last_marker_edge() + since && !b.marker_near(b.edge(), b.edge() + distance + 8)) return true;
    b.step();
  }
  return false;
}

void test_random_faults(Bench& b) {
  b.read_build();
  int length = b.build.n_eta + 40 + static_cast<int>(b.rng() % 101);
  b.start_traffic(length, static_cast<int>(b.rng() % (b.build.n_eta / 2)), true);
  b.note("loading random banks");
  b.load_both_banks(b.random_image(b.rng, false));
  b.clear_status();
  ++b.source_epoch;
  b.source = [&b](const Event&) {
    random_gen(b);
    return tcjm::generate_event(b.build, b.gen, b.rng);
  };

  const int n = b.build.n_eta;
  long total = b.options.events > 0 ? b.options.events : 300;
  std::map<std::string, int> injected;
  long start = b.events_finalized();
  while (b.events_finalized() - start < total) {
    b.run_events(2 + static_cast<long>(b.rng() % 5));
    int lane = static_cast<int>(b.rng() % b.n_lanes);
    switch (b.rng() % 9) {
      case 0: {
        long k = b.quiet_event(b.next_event_index() + 2);
        if (k < 0) break;
        b.set_lead_from(k, lane, static_cast<int>(b.rng() % 3) - 1);
        ++injected["lead change"];
        break;
      }
      case 1: {
        long k = b.quiet_event(b.next_event_index() + 2);
        if (k < 0) break;
        b.drop_valid(k, lane, static_cast<int>(b.rng() % n));
        ++injected["valid drop"];
        break;
      }
      case 2: {
        long k = b.quiet_event(b.next_event_index() + 2, 2);
        if (k < 0) break;
        b.corrupt_crc(k, lane);
        ++injected["CRC error"];
        break;
      }
      case 3:
        if (!all_lanes_locked(b)) break;
        b.drop_next_marker();
        ++injected["missing marker"];
        break;
      case 4: {
        if (!all_lanes_locked(b)) break;
        int half = std::max(2, static_cast<int>(b.orbit_length() / 2) - 2);
        int shift = static_cast<int>(b.rng() % (2 * half + 1)) - half;
        if (shift == 0) shift = 1;
        b.shift_next_marker(shift);
        ++injected["shifted marker"];
        break;
      }
      case 5:
        if (!away_from_markers(b, 4)) break;
        b.schedule_resync(b.queued_edge() + 1 + b.rng() % 2);
        ++injected["resync"];
        break;
      case 6:
        if (!away_from_markers(b, 6)) break;
        b.apb_write(TCJ_CTRL, TCJ_CTRL_SOFT_RESET);
        ++injected["soft reset"];
        break;
      case 7:
        if (b.idle_locked() || b.arm_pending()) break;
        {
          BankImage image = b.random_image(b.rng, b.rng() % 2);
          for (int i = 0; i < 8; ++i) b.apb_write(TCJ_THR_IDLE + 4 * i, image.thr[i]);
          int row = static_cast<int>(b.rng() % n);
          for (size_t w = 0; w < image.cal[row].size(); ++w) b.apb_write(TCJ_CAL_ROW(row, w), image.cal[row][w]);
          for (int w = 0; w < 8; ++w) b.apb_write(TCJ_JET_ROW(row, w), image.jet[row][w]);
          b.arm_ahead(2 + static_cast<int>(b.rng() % 2));
        }
        ++injected["armed update"];
        break;
      default:
        break;
    }

    // Let the fault play out and every lane relock before the next one
    wait_markers(b, 2);
    b.run_events(1);
    b.note("%ld of %ld events, %ld frames checked", b.events_finalized() - start, total, b.frames_checked());
  }
  b.drain();
  std::string summary;
  for (auto& item : injected) summary += " " + item.first + " " + std::to_string(item.second) + ",";
  b.note("faults injected:%s", summary.c_str());
  b.check(b.frames_checked() > total / 2, "frames were checked");
}

// Back-to-back events whose results all differ

void test_back_to_back(Bench& b) {
  standard_start(b);
  tcjm::EventOut previous;
  bool have_previous = false;
  ++b.source_epoch;
  b.source = [&](const Event& e) {
    for (int attempt = 0; attempt < 20; ++attempt) {
      b.gen.pileup_mean_gev = 0.3 + (b.rng() % 10) * 0.1;
      b.gen.n_jets = 2 + static_cast<int>(b.rng() % 4);
      b.gen.n_eg = 1 + static_cast<int>(b.rng() % 3);
      b.gen.n_tau = 1 + static_cast<int>(b.rng() % 2);
      b.gen.jet_et_max = 80 + static_cast<double>(b.rng() % 150);
      Towers towers = tcjm::generate_event(b.build, b.gen, b.rng);
      tcjm::EventIn in;
      in.tower = towers;
      in.bunch = e.bunch;
      in.orbit = e.orbit;
      tcjm::EventOut out = tcjm::run_event(b.build, b.model_bank(b.live_bank()), in);
      bool differs = !have_previous ||
                     (out.et_total != previous.et_total && out.ht != previous.ht && out.met != previous.met &&
                      out.mht != previous.mht && out.jet[0].word() != previous.jet[0].word() &&
                      out.eg[0].word() != previous.eg[0].word() && out.tau[0].word() != previous.tau[0].word());
      if (differs || attempt == 19) {
        previous = out;
        have_previous = true;
        return towers;
      }
    }
    return Towers();
  };

  const tcjm::EventOut* last_seen = nullptr;
  tcjm::EventOut last_copy;
  long pairs = 0, same = 0;
  b.on_frame = [&](const Event& e) {
    if (!e.data_known || (e.flags & tcjm::FLAG_LANE)) {
      last_seen = nullptr;
      return;
    }
    if (last_seen) {
      ++pairs;
      const tcjm::EventOut& now = e.expected;
      bool differs = now.et_total != last_copy.et_total && now.ht != last_copy.ht && now.met != last_copy.met &&
                     now.mht != last_copy.mht && now.jet[0].word() != last_copy.jet[0].word() &&
                     now.eg[0].word() != last_copy.eg[0].word() && now.tau[0].word() != last_copy.tau[0].word();
      if (!differs) ++same;
    }
    last_copy = e.expected;
    last_seen = &last_copy;
  };
  long total = b.options.events > 0 ? b.options.events : 120;
  b.run_events(total);
  b.drain();
  uint32_t frames = b.counter(TCJ_CNT_FRAMES);
  expect_between(b, TCJ_CNT_FRAMES, frames > 0 ? frames - 1 : 0, frames + 1, "CNT_FRAMES");
  b.note("%ld consecutive pairs compared, %ld with a shared result", pairs, same);
  b.check(pairs > total / 2, "back-to-back pairs were formed");
  b.check(same == 0, "every result differs between consecutive events");
}

// A jet straddling phi zero

void test_phi_wrap(Bench& b) {
  standard_start(b, false, true, false);
  const int n_phi = b.build.n_phi;
  struct Placement {
    int eta, phi;
  };
  std::vector<Placement> placements = {{8, 0}, {12, n_phi - 1}, {16, 1}, {20, n_phi - 2}};
  long count = 0, hits = 0;
  ++b.source_epoch;
  b.source = [&](const Event& e) {
    Towers towers = blank(b);
    const Placement& place = placements[e.index % placements.size()];
    int eta = place.eta % b.build.n_eta;
    blob(towers, b, eta, place.phi, 240, 4);
    // An e/γ cluster across phi zero in another strip
    int eg_eta = (eta + b.build.n_eta / 2) % b.build.n_eta;
    put(towers, b, eg_eta, 0, 60, 0, 1);
    put(towers, b, eg_eta, n_phi - 1, 30, 0, 1);
    put(towers, b, eg_eta, 1, 20, 0, 1);
    return towers;
  };
  b.on_frame = [&](const Event& e) {
    if (!e.data_known || (e.flags & tcjm::FLAG_LANE)) return;
    ++count;
    const Placement& place = placements[e.index % placements.size()];
    const tcjm::Object& jet = e.expected.jet[0];
    if (jet.valid && jet.phi == wrap_phi(b, place.phi) && jet.eta == place.eta % b.build.n_eta) ++hits;
    int eg_eta = (place.eta % b.build.n_eta + b.build.n_eta / 2) % b.build.n_eta;
    bool at_zero = false, beside = false;
    for (auto& tau : e.expected.all_tau)
      if (tau.eta == eg_eta) {
        at_zero = at_zero || tau.phi == 0;
        beside = beside || tau.phi == n_phi - 1 || tau.phi == 1;
      }
    b.check(at_zero && !beside, "cluster seed at phi 0 with its neighbours across the wrap");
  };
  b.run_events(24);
  b.drain();
  b.note("%ld clean events, %ld with the leading jet at the placed seed across phi zero", count, hits);
  b.check(count > 8 && hits == count, "leading jet at the placed seed in every event");
}

// Equal-ET plateaus and ties

using Position = std::pair<int, int>;

std::vector<Position> model_positions(const std::vector<tcjm::Object>& list) {
  std::vector<Position> positions;
  for (const tcjm::Object& object : list) positions.push_back({object.eta, object.phi});
  return positions;
}

// Objects of one frame list in list order, as (eta, phi, ET)
std::vector<std::array<int, 3>> frame_list(const Event& e, int first, int count) {
  std::vector<std::array<int, 3>> list;
  for (int object = first; object < first + count; ++object) {
    uint64_t word = e.frame_seen[object / 8][(object % 8) / 2];
    uint32_t bits = static_cast<uint32_t>(word >> (32 * (object % 2)));
    if (bits)
      list.push_back({static_cast<int>((bits >> 16) & 0x3F), static_cast<int>((bits >> 22) & 0x7F),
                      static_cast<int>(bits & 0xFFFF)});
  }
  return list;
}

std::vector<Position> frame_positions(const Event& e, int first, int count) {
  std::vector<Position> positions;
  for (const auto& object : frame_list(e, first, count)) positions.push_back({object[0], object[1]});
  return positions;
}

std::string position_text(const std::vector<Position>& positions) {
  std::string text;
  for (const Position& p : positions) text += " (" + std::to_string(p.first) + "," + std::to_string(p.second) + ")";
  return positions.empty() ? " none" : text;
}

// Compare the model's and the frame's seeds of one list with the stimulus's own
void expect_seeds(Bench& b, const Event& e, const std::string& what, std::vector<Position> expected,
                  std::vector<Position> model, std::vector<Position> frame) {
  std::sort(expected.begin(), expected.end());
  std::sort(model.begin(), model.end());
  std::sort(frame.begin(), frame.end());
  if (model != expected || frame != expected)
    b.note("event %ld, %s: expected%s, model%s, frame%s", e.index, what.c_str(), position_text(expected).c_str(),
           position_text(model).c_str(), position_text(frame).c_str());
  b.check(model == expected, "model: " + what);
  b.check(frame == expected, "frame: " + what);
}

// Calibrated ET of one raw tower under the event's bank
uint32_t calibrated(const Event& e, int eta, int raw) {
  const tcjm::Bank& bank = e.bank_model;
  uint32_t gain = bank.cal_row_bad[eta] ? 512u : bank.cal_gain[eta][tcjm::et_bin(raw)] & 0x3FFu;
  return tcjm::calibrate_et(raw, gain);
}

void test_plateau_phi_zero(Bench& b) {
  standard_start(b, false, true, false);
  const int n_phi = b.build.n_phi;
  const int strip = 10 % b.build.n_eta;
  const int eg_strip = 5 % b.build.n_eta;
  const int tie_row = 6 % b.build.n_eta;
  const int other_row = (tie_row + b.build.n_eta / 2) % b.build.n_eta;
  const int jet_first = b.build.n_eg + b.build.n_tau;
  long checked = 0, ties = 0, tie_pairs = 0;
  ++b.source_epoch;
  b.source = [&](const Event& e) {
    Towers towers = blank(b);
    switch (e.index % 4) {
      case 0:
        for (int phi = n_phi - 5; phi <= n_phi; ++phi) put(towers, b, strip, phi, 100);
        break;
      case 1:
        for (int phi = 0; phi < n_phi; ++phi) put(towers, b, strip, phi, 100);
        break;
      case 2:
        for (int phi = n_phi - 2; phi <= n_phi; ++phi) put(towers, b, eg_strip, phi, 40, 0, 1);
        break;
      default:
        // Place the third jet half the event away from the twins, because at N_ETA 16 a closer row
        // reaches the window or annulus of one twin and breaks their tie
        blob(towers, b, tie_row, 10, 200, 2);
        blob(towers, b, tie_row, 10 + n_phi / 2, 200, 2);
        blob(towers, b, other_row, 40 % n_phi, 200, 2);
        break;
    }
    return towers;
  };
  b.on_frame = [&](const Event& e) {
    if (!e.data_known || (e.flags & tcjm::FLAG_LANE)) return;
    ++checked;
    const tcjm::Thresholds& thr = e.bank_model.thr;
    const std::vector<tcjm::Object>& jets = e.expected.jet;

    // Expect one seed at phi 0 per plateau, the lowest index on a plateau that wraps
    auto plateau = [&](int row, int raw, int hoe, int em, const std::string& shape) {
      const uint32_t et = calibrated(e, row, raw);
      const bool cuts = hoe <= thr.eg_hoe_max && (em == 1 || !thr.eg_shape_en);
      const std::vector<Position> seed = {{row, 0}}, none;
      expect_seeds(b, e, shape + ", one jet at phi 0 when the seed passes JET_SEED_THR",
                   et >= thr.jet_seed_thr ? seed : none, model_positions(e.expected.all_jets),
                   frame_positions(e, jet_first, b.build.n_jet));
      expect_seeds(b, e, shape + ", one tau at phi 0 when the seed passes EG_SEED_THR",
                   et >= thr.eg_seed_thr ? seed : none, model_positions(e.expected.all_tau),
                   frame_positions(e, b.build.n_eg, b.build.n_tau));
      expect_seeds(b, e, shape + ", one e/γ at phi 0 when the tau seed passes the e/γ cuts",
                   et >= thr.eg_seed_thr && cuts ? seed : none, model_positions(e.expected.all_eg),
                   frame_positions(e, 0, b.build.n_eg));
    };
    switch (e.index % 4) {
      case 0:
        plateau(strip, 100, 0, 1, "six towers from phi N_PHI - 5");
        break;
      case 1:
        plateau(strip, 100, 0, 1, "full ring");
        break;
      case 2:
        plateau(eg_strip, 40, 0, 1, "three towers across phi zero");
        break;
      default: {
        for (size_t i = 1; i < jets.size(); ++i)
          if (jets[i].valid && jets[i - 1].et == jets[i].et) {
            ++ties;
            b.check(jets[i - 1].eta * n_phi + jets[i - 1].phi < jets[i].eta * n_phi + jets[i].phi,
                    "equal jets sorted by lower tower index");
          }

        // Find the twin blobs side by side in both lists, the lower phi first
        std::vector<std::array<int, 3>> model_list;
        for (const tcjm::Object& jet : jets)
          if (jet.valid) model_list.push_back({jet.eta, jet.phi, jet.et});
        auto twins_in_order = [&](const std::vector<std::array<int, 3>>& list) {
          for (size_t i = 1; i < list.size(); ++i)
            if (list[i - 1][0] == tie_row && list[i - 1][1] == 10 && list[i][0] == tie_row &&
                list[i][1] == 10 + n_phi / 2 && list[i - 1][2] == list[i][2])
              return true;
          return false;
        };
        const bool model_twins = twins_in_order(model_list);
        const bool frame_twins = twins_in_order(frame_list(e, jet_first, b.build.n_jet));
        if (model_twins && frame_twins) ++tie_pairs;
        b.check(model_twins, "model: equal twin jets listed at phi 10 then phi 10 + N_PHI/2");
        b.check(frame_twins, "frame: equal twin jets listed at phi 10 then phi 10 + N_PHI/2");
        break;
      }
    }
  };
  b.run_events(32);
  b.drain();
  b.note("%ld plateau and tie events checked, %ld equal-ET jet pairs compared, %ld twin pairs in order", checked,
         ties, tie_pairs);
  b.check(checked >= 16, "plateau events were checked");
  b.check(ties > 0, "equal jets were compared for their order");
}

// Saturated towers into jets and sums

void test_saturation(Bench& b) {
  standard_start(b);
  long flagged = 0, checked = 0;
  ++b.source_epoch;
  b.source = [&](const Event& e) {
    Towers towers = tcjm::generate_event(b.build, b.gen, b.rng);
    switch (e.index % 4) {
      case 0:
        put(towers, b, 9 % b.build.n_eta, 17, 511);
        break;
      case 1:
        for (int i = 0; i < 12; ++i)
          put(towers, b, static_cast<int>(b.rng() % b.build.n_eta), static_cast<int>(b.rng() % b.build.n_phi), 511);
        break;
      case 2:
        for (auto& tower : towers) tower.et = 510;
        break;
      default:
        for (auto& tower : towers) tower.et = 511;
        break;
    }
    return towers;
  };
  b.on_frame = [&](const Event& e) {
    if (!e.data_known) return;
    ++checked;
    if (e.expected.flags & tcjm::FLAG_ET_SAT) ++flagged;
  };
  b.run_events(16);

  // Raise every gain to the top so the total ET field overflows
  BankImage image = b.image_of_bank(b.live_bank() ^ 1);
  for (auto& row : image.cal)
    for (size_t w = b.build.n_phi / 32; w < row.size(); ++w) row[w] = 1023u | (1023u << 16);
  for (auto& row : image.jet)
    for (auto& word : row) word = 1023u | (1023u << 16);
  b.note("loading gain 1023 everywhere");
  b.load_idle_bank(image);
  b.arm_ahead(2);
  b.wait_unlock();
  b.run_events(16);
  b.drain();
  b.note("%ld events checked, %ld with FLAG_ET_SAT", checked, flagged);
  b.check(flagged >= 12, "saturation reached the sums");
}

// Lane slips

void test_slip_late(Bench& b) {
  standard_start(b);
  const int lane = 1 % b.n_lanes;
  b.apb_write(TCJ_IRQ_ENABLE, TCJ_IRQ_LANE);
  long k = quiet(b, b.next_event_index() + 2);
  b.note("lane %d slips one word later from event %ld", lane, k);
  b.set_lead_from(k, lane, b.lane_lead(lane) + 1);
  run_past_event(b, k);
  b.check(b.lane_state(lane) == LaneState::Failed, "late lane failed");
  b.check(b.event(k) && (b.event(k)->flags & tcjm::FLAG_LANE) && b.event(k)->zero[lane] != 0,
          "event of the slip flagged with the lane zeroed");
  b.check(b.irq_pin(), "irq raised by the lane failure");
  wait_markers(b, 1);
  b.run_events(2);
  b.check(b.lane_state(lane) == LaneState::Locked && b.lane_lead(lane) == 1, "late lane relocked one cycle late");
  b.run_events(2);
  b.drain();
  b.run(2 * b.build.n_eta);
  b.expect_read(TCJ_LANE_LOCKED, b.lane_locked_mask());
  b.expect_read(TCJ_LANE_FAIL, 1u << lane);
  b.expect_read(TCJ_CNT_LANE_FAIL, 1);
  b.expect_read(TCJ_LANE_CNT(lane), 1);
  b.expect_read(TCJ_IRQ_STATUS, TCJ_IRQ_LANE, TCJ_IRQ_LANE);
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_LANE);
  b.apb_write(TCJ_LANE_FAIL, 1u << lane);
  b.run(2);
  b.check(!b.irq_pin(), "irq cleared with the status bit");
  b.expect_read(TCJ_LANE_FAIL, 0);
}

void test_slip_early(Bench& b) {
  standard_start(b);
  const int lane = 5 % b.n_lanes;
  long k = quiet(b, b.next_event_index() + 2);
  b.note("lane %d slips one word earlier from event %ld", lane, k);
  b.set_lead_from(k, lane, b.lane_lead(lane) - 1);
  run_past_event(b, k);
  b.check(b.lane_state(lane) == LaneState::Failed, "early lane failed");
  const Event* before = b.event(k - 1);
  b.check(before && (before->flags & tcjm::FLAG_LANE) && before->zero[lane] == (1ull << (b.build.n_eta - 1)),
          "event before the early slip loses its last word only");
  wait_markers(b, 1);
  b.run_events(2);
  b.check(b.lane_state(lane) == LaneState::Locked && b.lane_lead(lane) == -1, "early lane relocked one cycle early");
  b.run_events(2);
  b.drain();
  b.run(2 * b.build.n_eta);
  b.expect_read(TCJ_LANE_LOCKED, b.lane_locked_mask());
  b.expect_read(TCJ_CNT_LANE_FAIL, 1);
}

void test_slip_out(Bench& b) {
  standard_start(b);
  const int lane = 7 % b.n_lanes;
  long k = quiet(b, b.next_event_index() + 2);
  b.note("lane %d leaves the window from event %ld", lane, k);
  b.set_lead_from(k, lane, 2);
  run_past_event(b, k);
  wait_markers(b, 2);
  b.run_events(2);
  b.check(b.lane_state(lane) == LaneState::Failed, "lane outside the window stays failed");
  const Event* recent = b.event(b.next_event_index() - 4);
  b.check(recent && (recent->flags & tcjm::FLAG_LANE) && recent->zero[lane] != 0,
          "events flagged while the lane is out of the window");
  b.run(2 * b.build.n_eta);
  b.expect_read(TCJ_LANE_LOCKED, 0, 1u << lane);
  b.expect_read(TCJ_CNT_LANE_FAIL, 1);

  // Bring the lane back with the first event after a marker, where every reading of the lock rule agrees
  uint64_t marker = b.next_marker_edge(b.edge() + 4 * b.build.n_eta);
  k = b.next_event_index();
  while (b.predict_event_edge(k) < marker) ++k;
  b.note("lane %d returns to the window with event %ld, the first after the marker", lane, k);
  b.set_lead_from(k, lane, 0);
  run_past_event(b, k);
  b.run_events(2);
  b.check(b.lane_state(lane) == LaneState::Locked, "lane back in the window relocks");
  b.drain();
  b.run(2 * b.build.n_eta);
  b.expect_read(TCJ_LANE_LOCKED, b.lane_locked_mask());
}

// Valid drop

void test_valid_drop(Bench& b) {
  standard_start(b);
  const int lane = 2 % b.n_lanes, other = 3 % b.n_lanes;
  long k = quiet(b, b.next_event_index() + 2);
  b.note("lane %d drops valid at word 5 of event %ld, lane %d at word 0", lane, k, other);
  b.drop_valid(k, lane, 5);
  b.drop_valid(k, other, 0);
  run_past_event(b, k + 1);
  const Event* e = b.event(k);
  b.check(e && ((e->zero[lane] & 0x1F) == 0) && ((e->zero[lane] >> 5) & 1), "lane zero from the dropped word only");
  b.check(e && (e->flags & tcjm::FLAG_LANE), "event flagged");
  wait_markers(b, 1);
  b.run_events(2);
  b.check(b.lane_state(lane) == LaneState::Locked && b.lane_state(other) == LaneState::Locked,
          "lanes relock at the next marker");
  b.drain();
  b.run(2 * b.build.n_eta);
  b.expect_read(TCJ_CNT_LANE_FAIL, 2);
  b.expect_read(TCJ_LANE_FAIL, (1u << lane) | (1u << other));
}

// CRC error

void test_crc_error(Bench& b) {
  standard_start(b);
  const int lane = 4 % b.n_lanes;
  b.apb_write(TCJ_IRQ_ENABLE, TCJ_IRQ_CRC);
  long k = quiet(b, b.next_event_index() + 2, 2);
  b.note("lane %d sends a bad CRC with event %ld", lane, k);
  b.corrupt_crc(k, lane);
  run_past_event(b, k);
  const Event* e = b.event(k);
  b.check(e && (e->flags & tcjm::FLAG_CRC) && e->zero[lane] == 0, "CRC event flagged and keeps its towers");
  b.run_events(2);
  const Event* after = b.event(k + 1);
  b.check(after && (after->flags & tcjm::FLAG_LANE) && !(after->flags & tcjm::FLAG_CRC),
          "lane zero from the next event");
  b.check(b.irq_pin(), "irq raised by the CRC mismatch");
  wait_markers(b, 1);
  b.run_events(2);
  b.check(b.lane_state(lane) == LaneState::Locked, "lane relocks after the CRC failure");
  b.drain();
  b.run(2 * b.build.n_eta);
  b.expect_read(TCJ_CNT_CRC, 1);
  b.expect_read(TCJ_LANE_CRC, 1u << lane);
  b.expect_read(TCJ_LANE_CNT(lane), 0x00010001u);
  b.apb_write(TCJ_IRQ_STATUS, 0xFF);
  b.run(2);
  b.check(!b.irq_pin(), "irq cleared");
}

// Bank changes armed during traffic

void place_gain_probes(Bench& b, Towers& towers, int cal_row, int jet_row) {
  blob(towers, b, cal_row, 20 % b.build.n_phi, 200, 2);
  blob(towers, b, jet_row, 45 % b.build.n_phi, 220, 3);
}

void test_lut_write_armed(Bench& b) {
  standard_start(b, false, false);
  const int cal_row = 5 % b.build.n_eta, jet_row = 7 % b.build.n_eta;
  ++b.source_epoch;
  b.source = [&](const Event&) {
    Towers towers = tcjm::generate_event(b.build, b.gen, b.rng);
    place_gain_probes(b, towers, cal_row, jet_row);
    return towers;
  };
  b.run_events(4);

  // Write a LUT row pair and a threshold, then arm
  const int mask_words = b.build.n_phi / 32;
  for (int m = 0; m < 8; ++m) {
    b.apb_write(TCJ_CAL_ROW(cal_row, mask_words + m), 768u | (768u << 16));
    b.apb_write(TCJ_JET_ROW(jet_row, m), 360u | (360u << 16));
  }
  b.apb_write(TCJ_THR_IDLE + TCJ_JET_SEED_THR, 900);
  const tcjm::Bank banks[2] = {b.model_bank(0), b.model_bank(1)};
  const int old_bank = b.live_bank();
  uint32_t target = b.arm_ahead(2);
  b.note("armed for orbit %u", target);

  long before = -1, first_new = -1;
  b.on_frame = [&](const Event& e) {
    if (!e.data_known) return;
    const tcjm::Bank& other = banks[e.bank ^ 1];
    tcjm::EventIn in;
    in.tower = e.towers;
    in.bunch = e.bunch;
    in.orbit = e.orbit;
    in.flags = e.flags;
    tcjm::EventOut alternative = tcjm::run_event(b.build, other, in);
    bool differs = alternative.frame != e.expected.frame;
    if (e.bank == old_bank) {
      before = e.index;
      b.check(differs, "the old bank and the new bank give different frames");
    } else if (first_new < 0) {
      first_new = e.index;
      b.check(differs, "the first event on the new bank differs from the old bank");
      b.check(e.orbit == target, "first event on the new bank is in the armed orbit");
    }
  };
  b.wait_unlock();
  b.run_events(4);
  b.drain();
  b.note("last event on the old bank %ld, first on the new bank %ld", before, first_new);
  b.check(first_new == before + 1, "the switch happens between consecutive events");
  b.expect_read(TCJ_THR_LIVE + TCJ_JET_SEED_THR, 900);
}

// Two successive armed updates

void test_arm_two_updates(Bench& b) {
  standard_start(b, false, false);
  const int row = 7 % b.build.n_eta;
  ++b.source_epoch;
  b.source = [&](const Event&) {
    Towers towers = tcjm::generate_event(b.build, b.gen, b.rng);
    place_gain_probes(b, towers, row, row);
    return towers;
  };

  // First update: thresholds only
  b.note("first update: thresholds");
  b.apb_write(TCJ_THR_IDLE + TCJ_JET_SEED_THR, 700);
  b.apb_write(TCJ_THR_IDLE + TCJ_EG_SEED_THR, 300);
  b.arm_ahead(2);
  b.wait_unlock();
  b.run_events(2);

  // Second update: one calibration row only
  b.note("second update: calibration row %d", row);
  const int mask_words = b.build.n_phi / 32;
  for (int m = 0; m < 8; ++m) b.apb_write(TCJ_CAL_ROW(row, mask_words + m), 640u | (640u << 16));
  b.arm_ahead(2);
  b.wait_unlock();
  b.run_events(3);

  // The live bank holds both updates
  b.expect_read(TCJ_THR_LIVE + TCJ_JET_SEED_THR, 700);
  b.expect_read(TCJ_THR_LIVE + TCJ_EG_SEED_THR, 300);
  b.expect_read(TCJ_THR_IDLE + TCJ_JET_SEED_THR, 700);
  for (int m = 0; m < 8; ++m) b.expect_read(TCJ_CAL_ROW(row, mask_words + m), 640u | (640u << 16));
  b.drain();
}

// Writes refused while the idle bank is locked

void test_arm_lock_pslverr(Bench& b) {
  standard_start(b);
  b.apb_write(TCJ_THR_IDLE + TCJ_HT_THR, 77);
  uint32_t target = b.arm_ahead(2);
  b.note("armed for orbit %u, probing the lock", target);

  // While the arm is pending
  b.expect_error(true, TCJ_THR_IDLE + TCJ_HT_THR, 11);
  b.expect_read(TCJ_THR_IDLE + TCJ_HT_THR, 77);
  b.expect_error(true, TCJ_CAL_ROW(1, 0), 0x5);
  b.expect_error(false, TCJ_CAL_ROW(1, 0));
  b.expect_error(true, TCJ_JET_ROW(2, 1), 0x5);
  b.expect_error(true, TCJ_ARM, target + 5);
  b.expect_read(TCJ_ARM, target);
  b.expect_read(TCJ_STATUS, TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED,
                TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED);

  // Right after the swap, while old events drain
  int live = b.live_bank();
  while (b.live_bank() == live) b.step();
  b.note("swap seen, probing during drain");
  b.expect_error(true, TCJ_THR_IDLE + TCJ_HT_THR, 12);
  b.expect_error(false, TCJ_JET_ROW(0, 0));

  // During the copy event
  while (b.unlock_edge_prediction() == 0) b.step();
  uint64_t unlock = b.unlock_edge_prediction();
  b.note("copy event found, lock ends at edge %llu", static_cast<unsigned long long>(unlock));
  b.run_until_edge(unlock - 12);
  b.expect_error(true, TCJ_CAL_ROW(3, 0), 0x9);

  // At the unlock edge the access is still refused, one edge later it is taken
  ApbRequest request;
  request.write = true;
  request.addr = TCJ_THR_IDLE + TCJ_HT_THR;
  request.wdata = 13;
  ApbResult at_unlock = b.apb_at(request, unlock);
  b.check(at_unlock.error && at_unlock.edge == unlock, "write completing at the unlock edge refused");
  request.wdata = 14;
  ApbResult after = b.apb_at(request, unlock + 2);
  b.check(!after.error, "write after the unlock edge taken");
  b.expect_read(TCJ_THR_IDLE + TCJ_HT_THR, 14);
  b.expect_read(TCJ_THR_LIVE + TCJ_HT_THR, 77);
  b.run_events(3);
  b.drain();
}

// ARM for passed orbits, the boundary edge and cancel

void test_arm_late(Bench& b) {
  standard_start(b);
  b.note("ARM for the current, the next and past orbits");
  b.expect_error(true, TCJ_ARM, b.orbit());
  b.expect_error(true, TCJ_ARM, b.orbit() + 1);
  b.expect_error(true, TCJ_ARM, b.orbit() - 1);
  b.expect_error(true, TCJ_ARM, b.orbit() - 1000);
  b.expect_read(TCJ_STATUS, 0, TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED);

  // ARM writes completing around the edge at which the orbit counter advances
  struct Case {
    int ahead;     // armed orbit after the counter held before the advance
    int complete;  // completing edge after the advance edge
    bool taken;
  };
  const Case cases[] = {{1, -1, false}, {1, 0, false}, {1, 1, false}, {2, 2, false},
                        {2, -1, true},  {2, 0, true},  {2, 1, true}};
  ApbRequest request;
  request.write = true;
  request.addr = TCJ_ARM;
  for (const Case& item : cases) {
    uint64_t advance = b.next_marker_edge(b.edge() + 6);
    b.run_until_edge(advance - 4);
    uint32_t before = b.orbit();
    request.wdata = before + item.ahead;
    int live = b.live_bank();
    ApbResult result = b.apb_at(request, advance + item.complete);
    b.note("ARM for orbit %u (counter %u before the advance) completing at advance edge %+d answered %s",
           request.wdata, before, item.complete, result.error ? "PSLVERR" : "OKAY");
    std::string name = "ARM for counter + " + std::to_string(item.ahead) + " completing at advance edge " +
                       std::to_string(item.complete);
    b.check(result.edge == advance + item.complete, name + ": completes at the planned edge");
    b.check(result.error != item.taken, name + (item.taken ? ": taken" : ": refused"));
    if (!item.taken) {
      b.run(4);
      b.expect_read(TCJ_STATUS, 0, TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED);
      continue;
    }

    // The swap waits for the advance to the armed orbit, one orbit after this one
    uint64_t swap = b.orbit_edge(request.wdata);
    b.run_until_edge(swap + 4);
    b.check(b.live_bank() != live && b.last_swap_edge() == swap && swap > advance,
            name + ": banks swapped at the advance to the armed orbit, edge " + std::to_string(swap));
    b.expect_read(TCJ_STATUS, b.live_bank() ? TCJ_STATUS_LIVE_BANK : 0, TCJ_STATUS_LIVE_BANK);
    b.wait_unlock();
  }
  b.run_events(3);
  b.drain();
}

void test_arm_cancel(Bench& b) {
  standard_start(b);

  // Cancel a pending arm
  b.note("cancel a pending arm");
  b.apb_write(TCJ_THR_IDLE + TCJ_EG_CLUS_THR, 55);
  int live = b.live_bank();
  uint32_t cancelled = b.arm_ahead(2);
  b.apb_write(TCJ_ARM_CANCEL, 1);

  // The lock ends one edge after the cancel, and a read shows it one edge after that
  b.run(1);
  b.expect_read(TCJ_STATUS, 0, TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED);
  while (b.orbit() != cancelled + 1) b.step();
  b.check(b.live_bank() == live, "no swap after a cancel");
  b.expect_read(TCJ_THR_IDLE + TCJ_EG_CLUS_THR, 55);
  b.apb_write(TCJ_THR_IDLE + TCJ_EG_CLUS_THR, 56);
  b.expect_read(TCJ_THR_IDLE + TCJ_EG_CLUS_THR, 56);

  // Cancel with nothing pending
  b.apb_write(TCJ_ARM_CANCEL, 1);
  b.expect_read(TCJ_STATUS, 0, TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED);

  // Cancel one edge before the swap edge: no swap, and the lock opens one edge later
  b.note("cancel one edge before the swap edge");
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_UNLOCK | TCJ_IRQ_SWAP);
  uint32_t target = b.arm_ahead(2);
  uint64_t swap = b.orbit_edge(target);
  ApbRequest cancel;
  cancel.write = true;
  cancel.addr = TCJ_ARM_CANCEL;
  cancel.wdata = 1;
  ApbResult early = b.apb_at(cancel, swap - 1);
  b.check(!early.error && early.edge == swap - 1, "cancel served one edge before the swap edge");
  b.run_until_edge(swap + 4);
  b.check(b.live_bank() == live && !b.idle_locked(), "no swap after a cancel one edge before it");
  b.expect_read(TCJ_STATUS, live ? TCJ_STATUS_LIVE_BANK : 0,
                TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED | TCJ_STATUS_LIVE_BANK);
  b.expect_read(TCJ_IRQ_STATUS, TCJ_IRQ_UNLOCK, TCJ_IRQ_UNLOCK | TCJ_IRQ_SWAP);

  // Cancel at the swap edge is too late: the swap and the lock stay, and no UNLOCK
  b.note("cancel at the swap edge");
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_UNLOCK | TCJ_IRQ_SWAP);
  target = b.arm_ahead(2);
  swap = b.orbit_edge(target);
  ApbResult late = b.apb_at(cancel, swap);
  b.check(!late.error && late.edge == swap, "cancel served at the swap edge");
  b.run_until_edge(swap + 4);
  b.check(b.live_bank() != live && b.idle_locked() && b.last_swap_edge() == swap, "the swap wins over the cancel");
  b.expect_read(TCJ_STATUS, TCJ_STATUS_IDLE_LOCKED | (b.live_bank() ? TCJ_STATUS_LIVE_BANK : 0),
                TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED | TCJ_STATUS_LIVE_BANK);
  b.expect_read(TCJ_IRQ_STATUS, TCJ_IRQ_SWAP, TCJ_IRQ_UNLOCK | TCJ_IRQ_SWAP);
  b.wait_unlock();
  b.expect_read(TCJ_IRQ_STATUS, TCJ_IRQ_UNLOCK, TCJ_IRQ_UNLOCK);
  live = b.live_bank();

  // Cancel after the swap has no effect
  b.note("cancel after the swap");
  b.arm_ahead(2);
  while (b.live_bank() == live) b.step();
  b.apb_write(TCJ_ARM_CANCEL, 1);
  b.expect_read(TCJ_STATUS, TCJ_STATUS_IDLE_LOCKED, TCJ_STATUS_IDLE_LOCKED);
  b.expect_error(true, TCJ_THR_IDLE + TCJ_EG_CLUS_THR, 57);
  b.wait_unlock();
  b.expect_read(TCJ_THR_LIVE + TCJ_EG_CLUS_THR, 56);
  b.expect_read(TCJ_THR_IDLE + TCJ_EG_CLUS_THR, 56);
  b.run_events(3);
  b.drain();
}

// Orbit marker faults

void marker_fault(Bench& b, const char* kind, int expected_errors) {
  standard_start(b);
  b.apb_write(TCJ_IRQ_ENABLE, TCJ_IRQ_MARKER);
  wait_markers(b, 1);
  b.run(8);
  uint32_t orbit_before = b.orbit();
  std::string name = kind;
  if (name == "late")
    b.shift_next_marker(3);
  else if (name == "early")
    b.shift_next_marker(-5);
  else
    b.drop_next_marker();
  b.note("%s marker in orbit %u", kind, orbit_before);

  // Run across the fault and the next good marker; a dropped marker leaves one marker to wait for
  b.run_until_edge(b.next_marker_edge(b.edge()) + 1);
  uint32_t after_fault = b.orbit();
  b.run(8);
  b.check(b.irq_pin(), "irq raised by the marker error");
  if (name != "missing") wait_markers(b, 1);
  uint32_t after_good = b.orbit();
  b.note("orbit %u before, %u after the fault, %u after the next good marker", orbit_before, after_fault, after_good);
  b.check(after_good == orbit_before + 2, "orbit counter advanced once for the faulty orbit");
  b.check(b.counter(TCJ_CNT_MARKER) == static_cast<uint32_t>(expected_errors), "marker errors counted");
  b.run(2 * b.build.n_eta);
  b.expect_read(TCJ_CNT_MARKER, static_cast<uint32_t>(expected_errors));
  b.expect_read(TCJ_IRQ_STATUS, TCJ_IRQ_MARKER, TCJ_IRQ_MARKER);
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_MARKER);
  b.run(2);
  b.check(!b.irq_pin(), "irq cleared");

  // Read the orbit counter away from a boundary
  b.run_until_edge(b.next_marker_edge(b.edge()) + 12);
  b.expect_read(TCJ_ORBIT, b.orbit());
  b.run_events(4);
  b.drain();
}

void test_marker_late(Bench& b) { marker_fault(b, "late", 2); }
void test_marker_early(Bench& b) { marker_fault(b, "early", 1); }
void test_marker_missing(Bench& b) { marker_fault(b, "missing", 1); }

// Resync and the drain rule

void test_resync_drain(Bench& b) {
  standard_start(b);
  const int n = b.build.n_eta;
  auto resync_in_event = [&](int offset, int expected_drops) {
    long k = quiet(b, b.next_event_index() + 2);
    uint64_t start = b.predict_event_edge(k);
    uint32_t drops_before = b.counter(TCJ_CNT_SLOT_DROP);
    b.note("resync at word %d of event %ld", offset, k);
    b.run_until_edge(start - 4);
    b.schedule_resync(start + offset);
    b.run_until_edge(start + 3 * n + n / 2 + 4);
    uint32_t drops = b.counter(TCJ_CNT_SLOT_DROP) - drops_before;
    b.note("%u slot matches dropped", drops);
    b.check(drops == static_cast<uint32_t>(expected_drops), "slot matches dropped by the drain rule");
    const Event* resumed = b.event(b.next_event_index() - 2);
    b.check(resumed != nullptr, "events resume");
    wait_markers(b, 1);
    b.run_events(2);
  };
  resync_in_event(5, 2);
  resync_in_event(n - 7, 1);

  // Move the slot and resync
  b.apb_write(TCJ_SLOT, 5 % (n / 2));
  b.run(4);
  b.schedule_resync(b.queued_edge() + 3);
  b.run(4 * n);
  wait_markers(b, 1);
  b.run_events(3);

  // Resync at the edge of a slot match suppresses it
  long k = quiet(b, b.next_event_index() + 2);
  uint64_t start = b.predict_event_edge(k);
  b.run_until_edge(start - 4);
  b.schedule_resync(start);
  b.run(4);
  const Event* suppressed = b.event(k);
  b.check(!suppressed || suppressed->edge != start || !suppressed->started, "slot match at the resync edge suppressed");
  wait_markers(b, 1);
  b.run_events(3);
  b.drain();
  b.run(n);
  b.expect_read(TCJ_CNT_SLOT_DROP, b.counter(TCJ_CNT_SLOT_DROP));
  b.expect_read(TCJ_IRQ_STATUS, TCJ_IRQ_SLOT_DROP, TCJ_IRQ_SLOT_DROP);
}

// Orbit marker and event start at one edge

void test_marker_event_edge(Bench& b) {
  // An orbit of a whole number of rotations puts every marker on a slot match
  b.bring_up(0, 0, false);
  const int n = b.build.n_eta;
  b.load_both_banks(b.random_image(b.rng, true));
  b.clear_status();

  // Unlock the lanes with a resync that keeps the event phase
  long k = b.next_event_index() + 1;
  b.run_until_edge(b.predict_event_edge(k) - 4);
  b.schedule_resync(b.predict_event_edge(k) - 1);
  b.run(4);

  // Arm a different bank for the nearest orbit that may be armed, two ahead
  BankImage image = b.random_image(b.rng, true);
  for (int i = 0; i < 8; ++i) b.apb_write(TCJ_THR_IDLE + 4 * i, image.thr[i]);
  for (int eta = 0; eta < n; eta += 3)
    for (int w = 0; w < 8; ++w) b.apb_write(TCJ_JET_ROW(eta, w), image.jet[eta][w]);
  uint32_t target = b.arm_ahead(2);
  uint64_t marker = b.orbit_edge(target);
  b.note("marker at edge %llu starts orbit %u", static_cast<unsigned long long>(marker), target);
  b.run_until_edge(marker + 2);
  const Event* at_marker = nullptr;
  for (long index = b.next_event_index() - 3; index < b.next_event_index(); ++index) {
    const Event* e = b.event(index);
    if (e && e->edge == marker && e->started) at_marker = e;
  }
  b.check(at_marker != nullptr, "an event starts at the marker edge");
  if (at_marker) {
    b.check(at_marker->bunch == 0 && at_marker->orbit == target, "event at the marker has bunch 0 of the new orbit");
    b.check(at_marker->bank == b.live_bank(), "event at the marker uses the new bank");
    long index = at_marker->index;
    run_past_event(b, index);
    const Event* e = b.event(index);
    bool all_locked = e != nullptr;
    for (int lane = 0; e && lane < b.n_lanes; ++lane) all_locked = all_locked && e->zero[lane] == 0;
    b.check(all_locked, "lanes waiting to lock lock on the event at the marker");
  }
  b.wait_unlock();
  b.run_events(3);
  b.drain();
}

// Resets in mid-traffic

uint64_t edge_inside_frame(Bench& b, int word) {
  for (int guard = 0; guard < 4000; ++guard) {
    b.step();
    for (long index = b.next_event_index() - 6; index < b.next_event_index(); ++index) {
      const Event* e = b.event(index);
      if (e && e->finalized && e->started && !e->dropped &&
          e->edge + b.build.frame_l() + word == b.edge() + 2)
        return b.edge() + 2;
    }
  }
  return b.edge();
}

void test_hard_reset_traffic(Bench& b) {
  standard_start(b);
  const uint32_t length = static_cast<uint32_t>(b.orbit_length());
  b.apb_write(TCJ_IRQ_ENABLE, 0xFF);
  for (int round = 0; round < 2; ++round) {
    edge_inside_frame(b, 2 + round);
    int hold = 3 + static_cast<int>(b.rng() % 7);
    b.note("rst_n low for %d edges inside a frame", hold);
    b.hold_apb_during_reset(true);
    b.set_rst_n(false);
    b.run(hold + 1);
    b.hold_apb_during_reset(false);
    b.set_rst_n(true);
    uint64_t release = b.queued_edge();
    ApbRequest request;
    request.addr = TCJ_ID;
    ApbResult first = b.apb_at(request, release + 1);
    b.check(!first.error && first.rdata == TCJ_ID_VALUE && first.edge == release + 1,
            "APB access in the first cycle after rst_n");

    // Reset values
    b.expect_read(TCJ_STATUS, 0, TCJ_STATUS_LIVE_BANK | TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED);
    b.expect_read(TCJ_ORBIT_LENGTH, TCJ_ORBIT_LENGTH_RESET);
    b.expect_read(TCJ_IRQ_ENABLE, 0);
    b.expect_read(TCJ_THR_LIVE + TCJ_JET_SEED_THR, TCJ_JET_SEED_THR_RESET);
    b.expect_read(TCJ_THR_IDLE + TCJ_TAU_ISO, TCJ_TAU_ISO_RESET);
    b.expect_read(TCJ_CNT_FRAMES, 0, 0xFFFFFFFFu);
    b.expect_read(TCJ_LANE_LOCKED, 0);

    // Restore the orbit length and run on
    b.apb_write(TCJ_ORBIT_LENGTH, length);
    b.run(2);
    b.schedule_resync(b.queued_edge() + 1);
    b.run(4);
    b.apb_write(TCJ_IRQ_ENABLE, 0xFF);
    wait_markers(b, 2);
    b.run_events(6);
  }
  b.drain();
}

void test_soft_reset_traffic(Bench& b) {
  standard_start(b);
  const uint32_t length = static_cast<uint32_t>(b.orbit_length());

  // Soft reset while a frame is on the output lanes
  for (int round = 0; round < 2; ++round) {
    edge_inside_frame(b, 1 + round);
    ApbResult reset = b.apb_write(TCJ_CTRL, TCJ_CTRL_SOFT_RESET);
    b.note("soft reset written at edge %llu", static_cast<unsigned long long>(reset.edge));
    ApbRequest request;
    request.addr = TCJ_STATUS;
    ApbResult next = b.apb_at(request, reset.edge + 2);
    b.check(!next.error && next.edge == reset.edge + 2, "APB access right after the soft reset");
    b.expect_read(TCJ_CTRL, 0, TCJ_CTRL_SOFT_RESET);
    b.expect_read(TCJ_ORBIT_LENGTH, length);
    b.check(b.lane_locked_mask() == 0, "lanes unlocked by the soft reset");
    wait_markers(b, 1);
    b.run_events(4);
  }

  // Soft reset during the copy restarts it
  b.note("soft reset during the bank copy");
  b.apb_write(TCJ_THR_IDLE + TCJ_HT_THR, 99);
  b.arm_ahead(2);
  while (b.unlock_edge_prediction() == 0) b.step();
  b.run(4);
  b.apb_write(TCJ_CTRL, TCJ_CTRL_SOFT_RESET);
  b.run(4);
  b.check(b.idle_locked(), "lock kept through the soft reset");
  b.expect_read(TCJ_STATUS, TCJ_STATUS_IDLE_LOCKED, TCJ_STATUS_IDLE_LOCKED);
  b.wait_unlock();
  b.expect_read(TCJ_THR_IDLE + TCJ_HT_THR, 99);
  for (int eta = 0; eta < b.build.n_eta; eta += 5) b.expect_read(TCJ_JET_ROW(eta, 3), b.image_of_bank(b.live_bank()).jet[eta][3]);
  wait_markers(b, 1);
  b.run_events(4);
  b.drain();
}

// Parity errors

void parity_rows(Bench& b, int cal_row, int jet_row) {
  standard_start(b, false, false);
  const int mask_words = b.build.n_phi / 32;
  ++b.source_epoch;
  b.source = [&](const Event&) {
    Towers towers = tcjm::generate_event(b.build, b.gen, b.rng);
    blob(towers, b, cal_row, 12, 150, 1);
    blob(towers, b, jet_row, 30 % b.build.n_phi, 240, 3);
    return towers;
  };

  // Store two rows with the wrong parity
  b.note("writing row %d of the calibration and row %d of the jet gains with PARITY_TEST", cal_row, jet_row);
  b.apb_write(TCJ_CTRL, TCJ_CTRL_PARITY_TEST);
  b.expect_read(TCJ_CTRL, TCJ_CTRL_PARITY_TEST);
  for (int w = 0; w < mask_words; ++w) b.apb_write(TCJ_CAL_ROW(cal_row, w), 0x00F0F00Fu);
  for (int m = 0; m < 8; ++m) {
    b.apb_write(TCJ_CAL_ROW(cal_row, mask_words + m), 900u | (300u << 16));
    b.apb_write(TCJ_JET_ROW(jet_row, m), 300u | (900u << 16));
  }
  b.apb_write(TCJ_CTRL, 0);
  b.apb_write(TCJ_IRQ_ENABLE, TCJ_IRQ_CAL_PARITY | TCJ_IRQ_JET_PARITY);
  b.arm_ahead(2);
  b.wait_unlock();
  b.apb_write(TCJ_CTRL, TCJ_CTRL_CNT_CLEAR);
  uint64_t cleared = b.edge();

  long flagged = 0, flagged_after = 0;
  uint64_t good_from = UINT64_MAX;
  std::vector<uint64_t> framed;
  b.on_frame = [&](const Event& e) {
    framed.push_back(e.edge);
    if (!e.data_known) return;
    bool both = (e.expected.flags & tcjm::FLAG_CAL_PARITY) && (e.expected.flags & tcjm::FLAG_JET_PARITY);
    bool any = (e.expected.flags & (tcjm::FLAG_CAL_PARITY | tcjm::FLAG_JET_PARITY)) != 0;
    if (e.edge >= good_from && any) ++flagged_after;
    if (e.edge < good_from && both) ++flagged;
  };
  b.run_events(8);
  b.check(b.irq_pin(), "irq raised by the parity errors");

  // Compare the counters with the events whose rows were read since the clear
  uint64_t now = b.edge();
  const uint64_t span = static_cast<uint64_t>(b.build.frame_l() + b.build.frame_words());
  std::vector<uint64_t> starts = framed;
  for (long index = b.next_event_index() - 8; index < b.next_event_index(); ++index) {
    const Event* e = b.event(index);
    if (e && e->started && !e->dropped && e->last_frame_edge == 0) starts.push_back(e->edge);
  }
  long surely = 0, possibly = 0;
  for (uint64_t start : starts) {
    if (start > cleared + 2 && start + span < now) ++surely;
    if (start + span > cleared && start < now) ++possibly;
  }
  expect_between(b, TCJ_CNT_CAL_PARITY, static_cast<uint32_t>(surely), static_cast<uint32_t>(possibly + 1),
                 "CNT_CAL_PARITY");
  expect_between(b, TCJ_CNT_JET_PARITY, static_cast<uint32_t>(surely), static_cast<uint32_t>(possibly + 1),
                 "CNT_JET_PARITY");
  b.expect_read(TCJ_IRQ_STATUS, TCJ_IRQ_CAL_PARITY | TCJ_IRQ_JET_PARITY, TCJ_IRQ_CAL_PARITY | TCJ_IRQ_JET_PARITY);

  // Rewrite both rows with good parity
  b.note("rewriting both rows with good parity");
  for (int w = 0; w < mask_words; ++w) b.apb_write(TCJ_CAL_ROW(cal_row, w), 0);
  for (int m = 0; m < 8; ++m) {
    b.apb_write(TCJ_CAL_ROW(cal_row, mask_words + m), 512u | (512u << 16));
    b.apb_write(TCJ_JET_ROW(jet_row, m), 512u | (512u << 16));
  }
  b.arm_ahead(2);
  while (b.arm_pending()) b.step();
  good_from = b.last_swap_edge();
  b.wait_unlock();
  b.run_events(4);
  b.drain();
  b.note("%ld events flagged with both parity errors, %ld flagged after the rewrite", flagged, flagged_after);
  b.check(flagged >= 6, "parity flags seen on the events of the bad bank");
  b.check(flagged_after == 0, "no parity flag after the rows were rewritten");
}

void test_parity(Bench& b) { parity_rows(b, 3 % b.build.n_eta, 9 % b.build.n_eta); }

// Check row zero too, because the calibration decodes it from a held copy
void test_parity_first_row(Bench& b) { parity_rows(b, 0, 0); }

// Large jets in the last rows followed by a different event

void test_edge_jets_back_to_back(Bench& b) {
  standard_start(b);
  const int n = b.build.n_eta;
  b.apb_write(TCJ_THR_IDLE + TCJ_HT_THR, 8);
  b.arm_ahead(2);
  b.wait_unlock();
  long pairs = 0, differ = 0;
  uint32_t last_ht = 0;
  bool have = false;
  ++b.source_epoch;
  b.source = [&](const Event& e) {
    Towers towers = tcjm::generate_event(b.build, b.gen, b.rng);
    if (e.index % 2 == 0) {
      blob(towers, b, n - 1, 10, 400, 4);
      blob(towers, b, n - 2, 40 % b.build.n_phi, 380, 4);
      blob(towers, b, n - 3, 25 % b.build.n_phi, 300, 3);
    } else {
      blob(towers, b, 2, 50 % b.build.n_phi, 120, 2);
    }
    return towers;
  };
  b.on_frame = [&](const Event& e) {
    if (!e.data_known || (e.flags & tcjm::FLAG_LANE)) {
      have = false;
      return;
    }
    if (have) {
      ++pairs;
      if (e.expected.ht != last_ht) ++differ;
    }
    last_ht = e.expected.ht;
    have = true;
  };
  b.run_events(24);
  b.drain();
  b.note("%ld consecutive pairs, %ld with different HT", pairs, differ);
  b.check(pairs >= 10 && differ == pairs, "HT differs between the edge-jet events and the next ones");
}

// Register map

void test_registers(Bench& b) {
  b.bring_up(72, 0, false);
  const int n = b.build.n_eta;
  b.note("reset values");
  b.expect_read(TCJ_ID, TCJ_ID_VALUE);
  b.expect_read(TCJ_CTRL, 0);
  b.expect_read(TCJ_ARM, 0);
  b.expect_read(TCJ_IRQ_ENABLE, 0);
  b.expect_read(TCJ_SLOT, 0);
  for (int i = 0; i < 8; ++i) {
    static const uint32_t reset[8] = {TCJ_JET_SEED_THR_RESET, TCJ_HT_THR_RESET,  TCJ_EG_SEED_THR_RESET,
                                      TCJ_EG_CLUS_THR_RESET,  TCJ_EG_CUTS_RESET, TCJ_EG_ISO_RESET,
                                      TCJ_TAU_CLUS_THR_RESET, TCJ_TAU_ISO_RESET};
    b.expect_read(TCJ_THR_IDLE + 4 * i, reset[i]);
    b.expect_read(TCJ_THR_LIVE + 4 * i, reset[i]);
  }

  b.note("writes to read-only registers");
  const uint32_t read_only[] = {TCJ_ID,      TCJ_BUILD,          TCJ_STATUS,     TCJ_BUNCH,
                                TCJ_ORBIT,   TCJ_LANE_LOCKED,    TCJ_TIMING,     TCJ_CNT_LANE_FAIL,
                                TCJ_CNT_CRC, TCJ_CNT_CAL_PARITY, TCJ_CNT_FRAMES, TCJ_LANE_CNT(0),
                                TCJ_THR_LIVE, TCJ_THR_LIVE + 0x1C};
  for (uint32_t addr : read_only) b.expect_error(true, addr, 0xFFFFFFFFu);
  b.expect_read(TCJ_ID, TCJ_ID_VALUE);
  b.expect_read(TCJ_THR_LIVE, TCJ_JET_SEED_THR_RESET);

  b.note("unaligned and unmapped addresses");
  const uint32_t unmapped[] = {0x002,
                               0x201,
                               0x060,
                               0x0FC,
                               0x100u + 4u * b.n_lanes,
                               0x220,
                               0x23C,
                               0x260,
                               0xFFC,
                               static_cast<uint32_t>(TCJ_CAL_ROW(0, b.build.n_phi / 32 + 8)),
                               TCJ_CAL_ROW(0, 15),
                               static_cast<uint32_t>(TCJ_JET_ROW(n, 0)),
                               0x6000,
                               0xFFFC};
  for (uint32_t addr : unmapped) {
    b.expect_error(false, addr);
    b.expect_error(true, addr, 0x1234);
  }

  // Rows past N_ETA are unmapped only while the calibration window has room for them
  if (TCJ_CAL_ROW(n, 0) < 0x2000u) {
    b.expect_error(false, TCJ_CAL_ROW(n, 0));
    b.expect_error(true, TCJ_CAL_ROW(n, 0), 0x1234);
  }

  b.note("byte strobes and field masks");
  b.apb_write(TCJ_THR_IDLE + TCJ_EG_ISO, 0xFFFFFFFFu);
  b.apb_write(TCJ_THR_IDLE + TCJ_EG_ISO, 0x00000000u, 0x2);
  b.apb_write(TCJ_THR_IDLE + TCJ_TAU_ISO, 0x12345678u, 0x5);
  b.apb_write(TCJ_THR_IDLE + TCJ_EG_CUTS, 0xFFFFFFFFu);
  for (int i = 0; i < 8; ++i) b.apb_read(TCJ_THR_IDLE + 4 * i);
  b.apb_write(TCJ_IRQ_ENABLE, 0xFFFFFFFFu);
  b.expect_read(TCJ_IRQ_ENABLE, 0x7FF);
  b.apb_write(TCJ_IRQ_ENABLE, 0);

  b.note("orbit length and slot limits");
  b.expect_error(true, TCJ_ORBIT_LENGTH, 0);
  b.expect_error(true, TCJ_ORBIT_LENGTH, 1);
  b.apb_write(TCJ_ORBIT_LENGTH, 2);
  b.expect_read(TCJ_ORBIT_LENGTH, 2);
  b.apb_write(TCJ_ORBIT_LENGTH, 72);
  b.expect_error(true, TCJ_SLOT, static_cast<uint32_t>(n / 2));
  b.apb_write(TCJ_SLOT, static_cast<uint32_t>(n / 2 - 1));
  b.expect_read(TCJ_SLOT, static_cast<uint32_t>(n / 2 - 1));
  b.apb_write(TCJ_SLOT, 0);

  b.note("RAM windows");
  b.expect_error(true, TCJ_CAL_ROW(0, 0), 1, 0x7);
  b.expect_error(true, TCJ_JET_ROW(0, 0), 1, 0x1);
  for (int eta = 0; eta < n; ++eta) {
    for (int w = 0; w < b.build.n_phi / 32 + 8; ++w) b.apb_write(TCJ_CAL_ROW(eta, w), static_cast<uint32_t>(b.rng()));
    for (int w = 0; w < 8; ++w) b.apb_write(TCJ_JET_ROW(eta, w), static_cast<uint32_t>(b.rng()));
  }
  for (int eta = 0; eta < n; ++eta) {
    for (int w = 0; w < b.build.n_phi / 32 + 8; ++w) b.apb_read(TCJ_CAL_ROW(eta, w));
    for (int w = 0; w < 8; ++w) b.apb_read(TCJ_JET_ROW(eta, w));
  }

  b.note("interrupt pin");
  b.apb_write(TCJ_IRQ_STATUS, 0xFF);
  b.arm_ahead(2);
  b.wait_unlock();
  b.run(4);
  b.check(!b.irq_pin(), "irq low while disabled");
  b.expect_read(TCJ_IRQ_STATUS, TCJ_IRQ_SWAP | TCJ_IRQ_UNLOCK, TCJ_IRQ_SWAP | TCJ_IRQ_UNLOCK);
  b.apb_write(TCJ_IRQ_ENABLE, TCJ_IRQ_SWAP);
  b.run(2);
  b.check(b.irq_pin(), "irq high with SWAP enabled");
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_SWAP);
  b.run(2);
  b.check(!b.irq_pin(), "irq low after SWAP is cleared");
  b.expect_read(TCJ_STATUS, TCJ_STATUS_SYNCED, TCJ_STATUS_SYNCED);
  b.expect_read(TCJ_TIMING, static_cast<uint32_t>(b.reg_l | (b.reg_f << 8) | (b.reg_d_min << 16)));
  b.run_events(3);
  b.drain();
}

// Latency with lanes at nominal and one cycle early

void test_latency(Bench& b) {
  standard_start(b);
  auto measure = [&](long events) {
    size_t from = b.latencies().size();
    b.run_events(events);
    b.drain();
    long low = 1 << 30, high = 0;
    for (size_t i = from; i < b.latencies().size(); ++i) {
      low = std::min(low, b.latencies()[i]);
      high = std::max(high, b.latencies()[i]);
    }
    return std::make_pair(low, high);
  };
  auto nominal = measure(24);

  // Move every lane one cycle early and let them relock
  long k = quiet(b, b.next_event_index() + 2);
  for (int lane = 0; lane < b.n_lanes; ++lane) b.set_lead_from(k, lane, -1);
  b.run_until_event_started(k + 1);
  wait_markers(b, 1);
  b.run_events(2);
  bool all_early = true;
  for (int lane = 0; lane < b.n_lanes; ++lane)
    all_early = all_early && b.lane_state(lane) == LaneState::Locked && b.lane_lead(lane) == -1;
  b.check(all_early, "every lane relocked one cycle early");
  auto early = measure(24);

  int limit = b.build.d_min() + 48;
  std::printf("LATENCY build %dx%d W%d J%d: nominal lanes %ld..%ld cycles, lanes one cycle early %ld..%ld cycles, "
              "limit D_MIN+48 = %d%s\n",
              b.build.n_eta, b.build.n_phi, b.build.jet_win, b.build.n_jet, nominal.first, nominal.second,
              early.first, early.second, limit, default_build(b) ? " and 64" : "");
  b.check(nominal.second > 0 && early.second > 0, "latency measured");
  b.check(nominal.second <= limit && early.second <= limit, "latency within D_MIN + 48");
  if (default_build(b)) b.check(nominal.second <= 64 && early.second <= 64, "latency within 64 cycles");
}

// Zero dead time

void test_dead_time(Bench& b) {
  standard_start(b);
  long total = b.options.events > 0 ? b.options.events : 10000;
  long lane_flags = 0, objects_expected = 0, objects_seen = 0, off_slot = 0;
  b.gen.saturate_all = true;
  ++b.source_epoch;
  b.source = [&](const Event&) { return tcjm::generate_event(b.build, b.gen, b.rng); };
  b.run_events(4);
  b.drain();
  long frames_before = b.frames_checked();
  long failures_before = b.failures();
  b.on_frame = [&](const Event& e) {
    if (e.flags & tcjm::FLAG_LANE) ++lane_flags;
    if (!frame_on_slot(b, e)) ++off_slot;
    if (e.data_known) count_objects(b, e, objects_expected, objects_seen);
  };
  b.run_events_in_chunks(total, 1000, "saturated events");
  b.drain();
  long frames = b.frames_checked() - frames_before;
  long mismatches = b.failures() - failures_before;
  std::printf("DEAD TIME build %dx%d: %ld consecutive saturated events, %ld frames, %ld off their slot, "
              "%ld of %ld objects delivered, %ld lane-flagged, %ld mismatches\n",
              b.build.n_eta, b.build.n_phi, total, frames, off_slot, objects_seen, objects_expected, lane_flags,
              mismatches);
  b.check(frames >= total, "a frame for every event");
  b.check(off_slot == 0 && lane_flags == 0, "every frame on time with every lane delivering");
  b.check(objects_seen == objects_expected && objects_expected > 0, "no candidate dropped");
}

// Accuracy dump

void test_accuracy(Bench& b) {
  if (!b.dump_file) {
    b.check(false, "accuracy needs +dump=FILE");
    return;
  }
  b.bring_up(72, 0, false);
  BankImage image = b.random_image(b.rng, true);
  for (int i = 0; i < 8; ++i) image.thr[i] = 0;
  image.thr[5] = TCJ_ISO(0, 0);
  image.thr[7] = TCJ_ISO(0, 0);
  for (auto& row : image.cal)
    for (int w = 0; w < b.build.n_phi / 32; ++w) row[w] = 0;
  b.load_both_banks(image);
  b.clear_status();
  ++b.source_epoch;
  b.source = [&b](const Event&) {
    random_gen(b);
    b.gen.n_jets = 1 + static_cast<int>(b.rng() % 5);
    return tcjm::generate_event(b.build, b.gen, b.rng);
  };
  long total = b.options.events > 0 ? b.options.events : 200;
  long dumped = 0;
  b.on_frame = [&](const Event& e) {
    if (e.data_known && !(e.flags & tcjm::FLAG_LANE)) ++dumped;
  };
  b.run_events_in_chunks(total, 100, "accuracy events");
  b.drain();
  b.note("%ld events dumped", dumped);
  b.check(dumped > 0, "events were dumped");
}

}  // namespace

ApbRequest soft_reset_request() {
  ApbRequest request;
  request.write = true;
  request.addr = TCJ_CTRL;
  request.wdata = TCJ_CTRL_SOFT_RESET;
  return request;
}

bool frame_on_slot(const Bench& b, const Event& e) {
  return e.last_frame_edge == e.edge + b.build.frame_l() + b.build.frame_words() - 1;
}

// Count the nonzero object halves of the expected and the seen frame
void count_objects(const Bench& b, const Event& e, long& expected, long& seen) {
  for (int w = 0; w + 1 < b.build.frame_words(); ++w)
    for (int k = 0; k < 4; ++k)
      for (int half = 0; half < 2; ++half) {
        if ((e.expected.frame[w][k] >> (32 * half)) & 0xFFFFFFFFull) ++expected;
        if ((e.frame_seen[w][k] >> (32 * half)) & 0xFFFFFFFFull) ++seen;
      }
}

// Jet seed and pile-up tests
void test_plateau_u(Bench& b);
void test_plateau_cluster(Bench& b);
void test_plateau_shapes(Bench& b);
void test_plateau_random(Bench& b);
void test_pileup_rounding(Bench& b);

// Plateau tracker tests
void test_plateau_tie_order(Bench& b);
void test_plateau_dead_time(Bench& b);
void test_plateau_resets(Bench& b);
void test_plateau_first_last(Bench& b);

// Timing input tests
void test_timing_reset_edges(Bench& b);
void test_resync_strobe_edges(Bench& b);
void test_marker_strobe_edges(Bench& b);

// Triplicated configuration tests
void test_tmr_upset(Bench& b);
void test_tmr_two_copies(Bench& b);
void test_tmr_double_upset(Bench& b);
void test_tmr_swap_edge(Bench& b);
void test_tmr_lock_open(Bench& b);
void test_tmr_lock_armed(Bench& b);
void test_tmr_lock_refill(Bench& b);
void test_tmr_lock_swap_edge(Bench& b);
void test_tmr_lock_advance(Bench& b);
void test_tmr_lock_window(Bench& b);

// RAM window access tests
void test_window_timing(Bench& b);
void test_window_sequences(Bench& b);
void test_window_refused(Bench& b);
void test_window_lock(Bench& b);
void test_window_cancel(Bench& b);
void test_window_resets(Bench& b);
void test_window_write_reset(Bench& b);
void test_window_swap(Bench& b);
void test_window_swap_cancel(Bench& b);
void test_arm_boundary(Bench& b);
void test_window_reset_edges(Bench& b);
void test_window_event_edges(Bench& b);

// Spy window tests
void test_spy_window_freeze_edge(Bench& b);
void test_spy_frame_playback(Bench& b);
void test_spy_window_refused(Bench& b);
void test_spy_in_lanes(Bench& b);
void test_spy_window_first_edge(Bench& b);
void test_spy_window_reset_edges(Bench& b);
void test_spy_arm_event_edges(Bench& b);
void test_play_read_ahead_edges(Bench& b);
void test_window_spy_back_to_back(Bench& b);

const std::map<std::string, TestFunction>& test_table() {
  static const std::map<std::string, TestFunction> table = {
      {"random", test_random},
      {"random_faults", test_random_faults},
      {"back_to_back", test_back_to_back},
      {"phi_wrap", test_phi_wrap},
      {"plateau_phi_zero", test_plateau_phi_zero},
      {"saturation", test_saturation},
      {"slip_late", test_slip_late},
      {"slip_early", test_slip_early},
      {"slip_out", test_slip_out},
      {"valid_drop", test_valid_drop},
      {"crc_error", test_crc_error},
      {"lut_write_armed", test_lut_write_armed},
      {"arm_two_updates", test_arm_two_updates},
      {"arm_lock_pslverr", test_arm_lock_pslverr},
      {"arm_late", test_arm_late},
      {"arm_cancel", test_arm_cancel},
      {"marker_late", test_marker_late},
      {"marker_early", test_marker_early},
      {"marker_missing", test_marker_missing},
      {"resync_drain", test_resync_drain},
      {"marker_event_edge", test_marker_event_edge},
      {"timing_reset_edges", test_timing_reset_edges},
      {"resync_strobe_edges", test_resync_strobe_edges},
      {"marker_strobe_edges", test_marker_strobe_edges},
      {"hard_reset_traffic", test_hard_reset_traffic},
      {"soft_reset_traffic", test_soft_reset_traffic},
      {"parity", test_parity},
      {"parity_first_row", test_parity_first_row},
      {"edge_jets_back_to_back", test_edge_jets_back_to_back},
      {"registers", test_registers},
      {"latency", test_latency},
      {"dead_time", test_dead_time},
      {"accuracy", test_accuracy},
      {"plateau_u", test_plateau_u},
      {"plateau_cluster", test_plateau_cluster},
      {"plateau_shapes", test_plateau_shapes},
      {"plateau_random", test_plateau_random},
      {"pileup_rounding", test_pileup_rounding},
      {"plateau_tie_order", test_plateau_tie_order},
      {"plateau_dead_time", test_plateau_dead_time},
      {"plateau_resets", test_plateau_resets},
      {"plateau_first_last", test_plateau_first_last},
      {"tmr_upset", test_tmr_upset},
      {"tmr_two_copies", test_tmr_two_copies},
      {"tmr_double_upset", test_tmr_double_upset},
      {"tmr_swap_edge", test_tmr_swap_edge},
      {"tmr_lock_open", test_tmr_lock_open},
      {"tmr_lock_armed", test_tmr_lock_armed},
      {"tmr_lock_refill", test_tmr_lock_refill},
      {"tmr_lock_swap_edge", test_tmr_lock_swap_edge},
      {"tmr_lock_advance", test_tmr_lock_advance},
      {"tmr_lock_window", test_tmr_lock_window},
      {"window_timing", test_window_timing},
      {"window_sequences", test_window_sequences},
      {"window_refused", test_window_refused},
      {"window_lock", test_window_lock},
      {"window_cancel", test_window_cancel},
      {"window_resets", test_window_resets},
      {"window_write_reset", test_window_write_reset},
      {"window_swap", test_window_swap},
      {"window_swap_cancel", test_window_swap_cancel},
      {"arm_boundary", test_arm_boundary},
      {"window_reset_edges", test_window_reset_edges},
      {"window_event_edges", test_window_event_edges},
      {"spy_window_freeze_edge", test_spy_window_freeze_edge},
      {"spy_frame_playback", test_spy_frame_playback},
      {"spy_window_refused", test_spy_window_refused},
      {"spy_in_lanes", test_spy_in_lanes},
      {"spy_window_first_edge", test_spy_window_first_edge},
      {"spy_window_reset_edges", test_spy_window_reset_edges},
      {"spy_arm_event_edges", test_spy_arm_event_edges},
      {"play_read_ahead_edges", test_play_read_ahead_edges},
      {"window_spy_back_to_back", test_window_spy_back_to_back},
  };
  return table;
}

}  // namespace tcjtb
