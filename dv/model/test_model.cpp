// Model self-test

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <iterator>
#include <random>
#include <stdexcept>
#include <string>
#include <utility>

#include "tcj_evgen.h"
#include "tcj_model.h"

namespace {

int checks = 0;
int failures = 0;

void check(bool ok, const std::string& what) {
  ++checks;
  if (ok) return;
  ++failures;
  if (failures <= 40) std::printf("  FAIL %s\n", what.c_str());
}

template <typename T>
void expect_eq(T seen, T expected, const std::string& what) {
  check(seen == expected, what + ": expected " + std::to_string(expected) + ", got " +
                              std::to_string(seen));
}

void section(const char* name) { std::printf("test_model: %s\n", name); }

tcjm::EventIn empty_event(const tcjm::Build& build) {
  tcjm::EventIn in;
  in.tower.assign(build.n_towers(), tcjm::RawTower{});
  return in;
}

void put(tcjm::EventIn& in, const tcjm::Build& build, int eta, int phi, uint16_t et, uint8_t hoe = 0,
         uint8_t em = 0) {
  tcjm::RawTower& t = in.tower[eta * build.n_phi + phi];
  t.et = et;
  t.hoe = hoe;
  t.em = em;
}

uint32_t object_word(uint32_t et, uint32_t eta, uint32_t phi, uint32_t quality) {
  return et | (eta << 16) | (phi << 22) | (quality << 29);
}

uint32_t frame_object(const tcjm::EventOut& out, int object) {
  const int q = object % 8;
  return static_cast<uint32_t>(out.frame.at(object / 8)[q / 2] >> (32 * (q % 2)));
}

// Byte-wise CRC-16/CCITT-FALSE, written apart from the model's bit loop
uint16_t crc_bytes(uint16_t crc, const uint8_t* data, size_t n) {
  for (size_t i = 0; i < n; ++i) {
    crc ^= static_cast<uint16_t>(data[i] << 8);
    for (int k = 0; k < 8; ++k) {
      crc = (crc & 0x8000) ? static_cast<uint16_t>((crc << 1) ^ 0x1021) : static_cast<uint16_t>(crc << 1);
    }
  }
  return crc;
}

uint16_t crc_word_bytes(uint16_t crc, uint64_t word, int n_bytes) {
  uint8_t bytes[8];
  for (int i = 0; i < n_bytes; ++i) bytes[i] = static_cast<uint8_t>(word >> (8 * (n_bytes - 1 - i)));
  return crc_bytes(crc, bytes, static_cast<size_t>(n_bytes));
}

const tcjm::Object* find_at(const std::vector<tcjm::Object>& list, int eta, int phi) {
  for (const auto& o : list) {
    if (o.valid && o.eta == eta && o.phi == phi) return &o;
  }
  return nullptr;
}

// CRC-16
void test_crc() {
  section("CRC-16 known vectors");
  const char* text = "123456789";
  uint16_t crc = 0xFFFF;
  for (const char* c = text; *c; ++c) crc = tcjm::crc16_bits(crc, static_cast<uint8_t>(*c), 8);
  expect_eq<int>(crc, 0x29B1, "CRC of 123456789");
  expect_eq<int>(tcjm::crc16_bits(0xFFFF, 'A', 8), 0xB915, "CRC of A");
  expect_eq<int>(tcjm::crc16_words({}), 0xFFFF, "CRC of nothing");

  // Compare whole words against the byte-wise CRC
  std::mt19937_64 rng(11);
  for (int trial = 0; trial < 200; ++trial) {
    std::vector<uint64_t> words(1 + trial % 40);
    uint16_t reference = 0xFFFF;
    for (auto& w : words) {
      w = rng();
      reference = crc_word_bytes(reference, w, 8);
    }
    expect_eq<int>(tcjm::crc16_words(words), reference, "CRC of random words " + std::to_string(trial));
  }
}

// CORDIC, tables and bins
void test_arithmetic() {
  section("CORDIC angle table and gain");
  const int angles[11] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10};
  for (int i = 0; i <= 10; ++i) expect_eq(tcjm::cordic_atan(i), angles[i], "T[" + std::to_string(i) + "]");
  check(std::fabs(tcjm::cordic_gain() - 1.6467599963756174) < 1e-12, "CORDIC gain");

  section("phi tables");
  const tcjm::Build build;
  expect_eq(tcjm::cos_table(build, 0), 19874, "COS_T[0]");
  expect_eq(tcjm::sin_table(build, 0), 976, "SIN_T[0]");
  expect_eq(tcjm::cos_table(build, 16), -976, "COS_T[16]");
  expect_eq(tcjm::sin_table(build, 63), -976, "SIN_T[63]");
  for (int phi = 0; phi < build.n_phi; ++phi) {
    const int mirror = build.n_phi - 1 - phi;
    expect_eq(tcjm::cos_table(build, mirror), tcjm::cos_table(build, phi), "COS_T symmetry");
    expect_eq(tcjm::sin_table(build, mirror), -tcjm::sin_table(build, phi), "SIN_T symmetry");
  }

  section("CORDIC against double precision");
  const double pi = std::acos(-1.0);
  expect_eq<int>(tcjm::cordic(0, 0).angle, 0, "angle of zero");
  expect_eq<int64_t>(tcjm::cordic(0, 0).magnitude, 0, "magnitude of zero");
  expect_eq<int>(tcjm::cordic(1000, 0).angle, 0, "angle on +x");
  expect_eq<int>(tcjm::cordic(0, 1000).angle, 256, "angle on +y");
  expect_eq<int>(tcjm::cordic(-1000, 0).angle, 512, "angle on -x");
  expect_eq<int>(tcjm::cordic(0, -1000).angle, 768, "angle on -y");
  std::mt19937_64 rng(7);
  double worst_angle = 0.0, worst_magnitude = 0.0;
  for (int trial = 0; trial < 20000; ++trial) {
    const int bits = 4 + trial % 40;
    const int64_t range = int64_t{1} << bits;
    const int64_t x = std::uniform_int_distribution<int64_t>(-range, range)(rng);
    const int64_t y = std::uniform_int_distribution<int64_t>(-range, range)(rng);
    if (x == 0 && y == 0) continue;
    const tcjm::Polar polar = tcjm::cordic(x, y);
    const double length = std::hypot(static_cast<double>(x), static_cast<double>(y));
    const double expected_magnitude = tcjm::cordic_gain() * length;

    // Allow a few LSBs of the 13-bit normalised input
    const double resolution = std::ldexp(1.0, std::max(0, static_cast<int>(std::log2(length)) - 12));
    const double magnitude_error =
        std::fabs(static_cast<double>(polar.magnitude) - expected_magnitude) / (16.0 * resolution + 1e-4 * length);
    worst_magnitude = std::max(worst_magnitude, magnitude_error);
    double angle = std::atan2(static_cast<double>(y), static_cast<double>(x)) * 1024.0 / (2.0 * pi);
    double difference = std::fmod(polar.angle - angle + 2048.0 + 512.0, 1024.0) - 512.0;
    if (length >= 4096.0) worst_angle = std::max(worst_angle, std::fabs(difference));
    if (length >= 4096.0 && std::fabs(difference) > 1.0) {
      check(false, "CORDIC angle at x=" + std::to_string(x) + " y=" + std::to_string(y));
    }
    if (magnitude_error > 1.0) {
      check(false, "CORDIC magnitude at x=" + std::to_string(x) + " y=" + std::to_string(y));
    }
  }
  check(worst_angle > 0.0, "CORDIC angle comparison ran");
  std::printf("  worst angle error %.3f (2pi/1024), worst magnitude error %.3f of tolerance\n", worst_angle,
              worst_magnitude);

  section("ET bins");
  expect_eq(tcjm::et_bin(0), 0, "bin(0)");
  expect_eq(tcjm::et_bin(3), 0, "bin(3)");
  expect_eq(tcjm::et_bin(511), 15, "bin(511)");
  for (uint32_t e = 4; e < 511; ++e) {
    // Lower half of each octave is bin 2p-3, upper half 2p-2
    const int p = static_cast<int>(std::floor(std::log2(static_cast<double>(e))));
    const int expected = 2 * p - 3 + (e >= 1.5 * std::ldexp(1.0, p) ? 1 : 0);
    expect_eq(tcjm::et_bin(e), expected, "bin(" + std::to_string(e) + ")");
  }
  expect_eq<uint32_t>(tcjm::calibrate_et(511, 1023), 32672, "largest calibrated ET");
  expect_eq<uint32_t>(tcjm::calibrate_et(100, 600), 3750, "calibrated ET 100 x 600");
}

// Jet area table
void test_k_table() {
  section("K table at the eta edges");
  const tcjm::Build build;
  expect_eq(tcjm::jet_k(build, 0), 2194, "K(0)");
  expect_eq(tcjm::jet_k(build, 4), 2860, "K(4)");
  expect_eq(tcjm::jet_k(build, 5), 2074, "K(5)");
  expect_eq(tcjm::jet_k(build, 16), 2074, "K(16)");
  expect_eq(tcjm::jet_k(build, 27), 2860, "K(27)");
  expect_eq(tcjm::jet_k(build, 31), 2194, "K(31)");

  // Compare every build against a floating-point area count
  for (int n_eta : {16, 32, 64}) {
    for (int window : {7, 9, 11}) {
      tcjm::Build b;
      b.n_eta = n_eta;
      b.jet_win = window;
      const int half = (window - 1) / 2;
      for (int eta = 0; eta < n_eta; ++eta) {
        const int inner_low = std::max(0, eta - half), inner_high = std::min(n_eta - 1, eta + half);
        const int outer_low = std::max(0, eta - half - 1), outer_high = std::min(n_eta - 1, eta + half + 1);
        const double area_jet = window * (inner_high - inner_low + 1.0);
        const double area_annulus = (window + 2) * (outer_high - outer_low + 1.0) - area_jet;
        const int expected = static_cast<int>(std::round(1024.0 * area_jet / area_annulus));
        expect_eq(tcjm::jet_k(b, eta), expected,
                  "K n_eta " + std::to_string(n_eta) + " W " + std::to_string(window) + " eta " +
                      std::to_string(eta));
      }
    }
  }
}

// Link map and frame timing
void test_link_map() {
  section("frame timing per build");
  struct Row {
    int n_eta, window, n_jet, d_min, f, t, l;
  };
  const Row rows[] = {{32, 9, 12, 16, 5, 62, 89}, {16, 9, 12, 8, 5, 54, 65},  {64, 9, 12, 32, 5, 78, 137},
                      {32, 7, 12, 16, 5, 61, 88}, {32, 11, 12, 16, 5, 63, 90}, {32, 9, 6, 16, 5, 62, 89},
                      {32, 9, 16, 16, 6, 62, 88}};
  for (const Row& row : rows) {
    tcjm::Build b;
    b.n_eta = row.n_eta;
    b.jet_win = row.window;
    b.n_jet = row.n_jet;
    const std::string name = "build " + std::to_string(row.n_eta) + "/" + std::to_string(row.window) + "/" +
                             std::to_string(row.n_jet);
    expect_eq(b.d_min(), row.d_min, name + " D_MIN");
    expect_eq(b.frame_words(), row.f, name + " F");
    expect_eq(b.total_latency(), row.t, name + " T");
    expect_eq(b.frame_l(), row.l, name + " L");
  }

  section("default link map placement");
  for (int n_eta : {16, 32, 64}) {
    for (int n_phi : {32, 64, 128}) {
      tcjm::Build b;
      b.n_eta = n_eta;
      b.n_phi = n_phi;
      expect_eq(b.d_min(), n_eta / 2, "default D_MIN");
      std::vector<tcjm::RawTower> towers(b.n_towers());
      for (int i = 0; i < b.n_towers(); ++i) {
        towers[i].et = static_cast<uint16_t>(i % 509);
        towers[i].hoe = static_cast<uint8_t>(i % 8);
        towers[i].em = static_cast<uint8_t>((i / 8) % 2);
      }
      const auto lanes = tcjm::pack_lanes(b, towers);
      const int eta_top = b.eta_bits() - 1;
      bool placed = true;
      for (int eta = 0; eta < n_eta; ++eta) {
        for (int phi = 0; phi < n_phi; ++phi) {
          const int lane = ((eta >> eta_top) << (b.phi_bits() - 3)) | (phi >> 3);
          const int word = (((phi >> 2) & 1) << eta_top) | (eta & ((1 << eta_top) - 1));
          const int slot = phi & 3;
          const uint16_t field = static_cast<uint16_t>(lanes[lane][word] >> (16 * slot));
          placed = placed && field == tcjm::tower_word(towers[eta * n_phi + phi]);
        }
      }
      check(placed, "default map places every tower, " + std::to_string(n_eta) + "x" + std::to_string(n_phi));
      const auto back = tcjm::unpack_lanes(b, lanes);
      bool same = true;
      for (int i = 0; i < b.n_towers(); ++i) same = same && tcjm::tower_word(back[i]) == tcjm::tower_word(towers[i]);
      check(same, "pack and unpack round trip");
    }
  }

  section("identity and reversed link maps");
  tcjm::Build identity;
  for (int k = 0; k < 11; ++k) identity.link_map.push_back(k);
  expect_eq(identity.d_min(), 0, "identity map D_MIN");

  // Phi[0] on the slowest cycle bit: its tower waits half an event
  tcjm::Build swapped;
  swapped.link_map = identity.link_map;
  std::swap(swapped.link_map[0], swapped.link_map[10]);
  expect_eq(swapped.d_min(), 16, "phi[0] on the top cycle bit");

  bool rejected = false;
  try {
    tcjm::Build broken;
    broken.link_map = identity.link_map;
    broken.link_map[3] = 4;
    (void)broken.d_min();
  } catch (const std::invalid_argument&) {
    rejected = true;
  }
  check(rejected, "a map that is not a bijection is rejected");
}

// Hand-computed events
void test_single_tower() {
  section("single tower");
  const tcjm::Build build;
  const tcjm::Bank bank = tcjm::unity_bank(build);
  tcjm::EventIn in = empty_event(build);
  put(in, build, 10, 20, 100, 0, 1);
  in.bunch = 1234 & 0xFFF;
  in.orbit = 0xDEADBEEF;
  const tcjm::EventOut out = tcjm::run_event(build, bank, in);

  expect_eq<size_t>(out.all_jets.size(), 1, "one jet");
  expect_eq<size_t>(out.all_eg.size(), 1, "one e/gamma");
  expect_eq<size_t>(out.all_tau.size(), 1, "one tau");
  expect_eq<uint32_t>(out.et_total, 3200, "total ET 50 GeV");
  expect_eq<uint32_t>(out.ht, 200, "HT 50 GeV");
  expect_eq<uint32_t>(frame_object(out, 0), object_word(200, 10, 20, 3), "e/gamma word");
  expect_eq<uint32_t>(frame_object(out, 12), object_word(200, 10, 20, 1), "tau word");
  expect_eq<uint32_t>(frame_object(out, 20), object_word(200, 10, 20, 0), "jet word");
  for (int o = 1; o < 32; ++o) {
    if (o != 12 && o != 20) expect_eq<uint32_t>(frame_object(out, o), 0, "empty object " + std::to_string(o));
  }

  // MET points away from the tower, (20.5/64 + 1/2) of a turn
  check(std::abs(static_cast<int>(out.met) - 200) <= 1, "MET 50 GeV, got " + std::to_string(out.met));
  check(std::abs(static_cast<int>(out.met_phi) - 840) <= 1, "MET phi 840, got " + std::to_string(out.met_phi));
  check(std::abs(static_cast<int>(out.mht) - 200) <= 1, "MHT 50 GeV, got " + std::to_string(out.mht));
  check(std::abs(static_cast<int>(out.mht_phi) - 840) <= 1, "MHT phi 840, got " + std::to_string(out.mht_phi));
  expect_eq<int>(out.flags, 0, "no flags");

  // Check the last word fields and CRCs
  const auto& last = out.frame.at(4);
  expect_eq<uint64_t>(last[0] & 0xFFFFFFFFFFFFull, 3200ull | (200ull << 24), "last word lane 0");
  expect_eq<uint64_t>((last[2] >> 10) & 0xFFF, 1234, "bunch field");
  expect_eq<uint64_t>(last[3] & 0xFFFFFFFFFFFFull, 0xDEADBEEFull, "orbit field");
  for (int lane = 0; lane < 4; ++lane) {
    uint16_t crc = 0xFFFF;
    for (int w = 0; w < 4; ++w) crc = crc_word_bytes(crc, out.frame[w][lane], 8);
    crc = crc_word_bytes(crc, last[lane] & 0xFFFFFFFFFFFFull, 6);
    expect_eq<uint64_t>(last[lane] >> 48, crc, "frame CRC lane " + std::to_string(lane));
  }
}

using Position = std::pair<int, int>;

std::string position_list(const std::vector<Position>& positions) {
  std::string text;
  for (const Position& p : positions) text += " (" + std::to_string(p.first) + "," + std::to_string(p.second) + ")";
  return positions.empty() ? " none" : text;
}

// Compare the seeds of a candidate list, in tower index order, with a hand-made list
void expect_seeds(const std::vector<tcjm::Object>& list, std::vector<Position> expected, const std::string& what) {
  std::vector<Position> seen;
  for (const auto& o : list) seen.push_back({o.eta, o.phi});
  std::sort(expected.begin(), expected.end());
  if (seen.size() + expected.size() <= 8) {
    check(seen == expected, what + ": expected" + position_list(expected) + ", got" + position_list(seen));
    return;
  }

  // List only the differences of long lists
  std::vector<Position> missing, extra;
  std::set_difference(expected.begin(), expected.end(), seen.begin(), seen.end(), std::back_inserter(missing));
  std::set_difference(seen.begin(), seen.end(), expected.begin(), expected.end(), std::back_inserter(extra));
  check(missing.empty() && extra.empty(),
        what + ": missing" + position_list(missing) + ", extra" + position_list(extra));
}

void test_plateau_across_phi_zero() {
  section("plateau across phi zero");
  const tcjm::Build build;
  const tcjm::Bank bank = tcjm::unity_bank(build);
  tcjm::EventIn in = empty_event(build);
  for (int phi : {62, 63, 0, 1}) put(in, build, 5, phi, 20);
  const tcjm::EventOut out = tcjm::run_event(build, bank, in);

  expect_seeds(out.all_jets, {{5, 0}}, "jet seed at the lowest index");
  expect_seeds(out.all_eg, {{5, 0}}, "e/gamma seed at the lowest index");
  expect_seeds(out.all_tau, {{5, 0}}, "tau seed at the lowest index");

  // Jet: S = 4 x 640, no annulus, E = 10240, bin(40) = 7
  const tcjm::Object* jet = find_at(out.all_jets, 5, 0);
  if (jet) expect_eq<int>(jet->et, 160, "plateau jet ET");

  // Both clusters reach phi 62 through phi 63, so the annuli are empty
  const tcjm::Object* eg = find_at(out.all_eg, 5, 0);
  if (eg) {
    expect_eq<int>(eg->et, 160, "plateau e/gamma ET");
    expect_eq<int>(eg->quality, 1, "plateau e/gamma isolated");
  }
  const tcjm::Object* tau = find_at(out.all_tau, 5, 0);
  if (tau) {
    expect_eq<int>(tau->et, 160, "plateau tau ET");
    expect_eq<int>(tau->quality, 1, "plateau tau isolated");
  }

  section("pair across phi zero");
  tcjm::EventIn pair = empty_event(build);
  put(pair, build, 5, 63, 20);
  put(pair, build, 5, 0, 20);
  const tcjm::EventOut pair_out = tcjm::run_event(build, bank, pair);
  expect_seeds(pair_out.all_jets, {{5, 0}}, "jet seed at phi 0");
  expect_seeds(pair_out.all_eg, {{5, 0}}, "e/gamma seed at phi 0");
  expect_seeds(pair_out.all_tau, {{5, 0}}, "tau seed at phi 0");
}

void test_equal_strip() {
  section("all-equal strip");
  const tcjm::Build build;
  const tcjm::Bank bank = tcjm::unity_bank(build);
  tcjm::EventIn in = empty_event(build);
  for (int phi = 0; phi < build.n_phi; ++phi) put(in, build, 7, phi, 10);
  const tcjm::EventOut out = tcjm::run_event(build, bank, in);
  expect_seeds(out.all_jets, {{7, 0}}, "ring jet seed at phi 0");
  expect_seeds(out.all_eg, {{7, 0}}, "ring e/gamma seed at phi 0");
  expect_seeds(out.all_tau, {{7, 0}}, "ring tau seed at phi 0");

  // S = 2880, A = 640, K = 2074, P = 5185, E = 6335, bin(24) = 6
  const tcjm::Object* jet = find_at(out.all_jets, 7, 0);
  if (jet) expect_eq<int>(jet->et, 99, "ring jet ET");
  const tcjm::Object* eg = find_at(out.all_eg, 7, 0);
  if (eg) expect_eq<int>(eg->et, 100, "ring e/gamma ET");
  const tcjm::Object* tau = find_at(out.all_tau, 7, 0);
  if (tau) expect_eq<int>(tau->quality, 1, "ring tau isolation 640 <= 512 + 162");

  section("strip broken by a gap wider than h");
  tcjm::EventIn gap = in;
  for (int phi = 30; phi <= 35; ++phi) put(gap, build, 7, phi, 0);
  const tcjm::EventOut gap_out = tcjm::run_event(build, bank, gap);
  expect_seeds(gap_out.all_jets, {{7, 0}}, "the run through phi zero seeds once at phi 0");
  expect_seeds(gap_out.all_tau, {{7, 0}}, "the clusterer seeds once at phi 0");

  section("linking depends on the half-width");
  tcjm::EventIn even = empty_event(build);
  for (int phi = 0; phi < build.n_phi; phi += 2) put(even, build, 7, phi, 10);
  const tcjm::EventOut even_out = tcjm::run_event(build, bank, even);
  expect_seeds(even_out.all_jets, {{7, 0}}, "alternate towers link for jets");
  expect_eq<size_t>(even_out.all_tau.size(), 32, "every alternate tower seeds a 3x3 cluster");

  section("ring above a short run");
  tcjm::EventIn ring = in;
  for (int phi = 10; phi <= 12; ++phi) put(ring, build, 6, phi, 10);
  const tcjm::EventOut ring_out = tcjm::run_event(build, bank, ring);
  expect_seeds(ring_out.all_jets, {{6, 10}}, "ring and run seed once at the run's first tower");
  expect_seeds(ring_out.all_tau, {{6, 10}}, "the clusterer links the run to the ring");

  section("plateau over two strips");
  tcjm::EventIn block = empty_event(build);
  for (int eta = 12; eta <= 13; ++eta) {
    for (int phi = 0; phi < build.n_phi; ++phi) put(block, build, eta, phi, 10);
  }
  const tcjm::EventOut block_out = tcjm::run_event(build, bank, block);
  expect_seeds(block_out.all_jets, {{12, 0}}, "jet seed at the lowest index");
  expect_seeds(block_out.all_tau, {{12, 0}}, "one 3x3 seed");
}

// Plateaus wider than one window
void test_plateau_shapes() {
  const tcjm::Build build;
  tcjm::Bank bank = tcjm::unity_bank(build);

  section("U plateau seeds at its first tower");
  bank.thr.jet_seed_thr = 32;
  tcjm::EventIn u = empty_event(build);
  put(u, build, 3, 20, 20);
  for (int eta = 4; eta <= 8; ++eta) {
    put(u, build, eta, 20, 20);
    put(u, build, eta, 28, 20);
  }
  for (int phi = 20; phi <= 28; ++phi) put(u, build, 8, phi, 20);
  const tcjm::EventOut u_out = tcjm::run_event(build, bank, u);
  expect_seeds(u_out.all_jets, {{3, 20}}, "one jet for the U");
  expect_seeds(u_out.all_tau, {{3, 20}}, "one tau for the U");

  // S = 3200, A = 3840, K(3) = 2731, so pile-up takes the whole window
  const tcjm::Object* u_jet = find_at(u_out.all_jets, 3, 20);
  if (u_jet) {
    expect_eq<int>(u_jet->et, 0, "U jet ET after pile-up");
    expect_eq<int>(u_jet->quality, 2, "U jet window crosses eta 0");
  }
  bank.thr.jet_seed_thr = tcjm::Thresholds().jet_seed_thr;

  section("clusterer plateau of five towers");
  tcjm::EventIn five = empty_event(build);
  for (const Position& p : std::vector<Position>{{16, 40}, {16, 42}, {17, 40}, {17, 41}, {17, 42}})
    put(five, build, p.first, p.second, 20);
  const tcjm::EventOut five_out = tcjm::run_event(build, bank, five);
  expect_seeds(five_out.all_tau, {{16, 40}}, "one tau for the five towers");
  expect_seeds(five_out.all_eg, {{16, 40}}, "one e/gamma for the five towers");
  expect_seeds(five_out.all_jets, {{16, 40}}, "one jet for the five towers");

  // Tau grows to (17, 42) through (17, 41), e/gamma stays in its 3x3
  const tcjm::Object* tau = find_at(five_out.all_tau, 16, 40);
  if (tau) expect_eq<uint32_t>(tau->word(), object_word(160, 16, 40, 1), "tau E 2560, annulus 640 <= 512 + 260");
  const tcjm::Object* eg = find_at(five_out.all_eg, 16, 40);
  if (eg) expect_eq<uint32_t>(eg->word(), object_word(120, 16, 40, 0), "e/gamma E 1920, annulus 1280 > 256 + 195");

  section("spiral");
  tcjm::EventIn spiral = empty_event(build);
  auto column = [&](tcjm::EventIn& in, int phi, int low, int high) {
    for (int eta = low; eta <= high; ++eta) put(in, build, eta, phi, 20);
  };
  auto row = [&](tcjm::EventIn& in, int eta, int low, int high) {
    for (int phi = low; phi <= high; ++phi) put(in, build, eta, phi, 20);
  };
  column(spiral, 30, 10, 20);
  row(spiral, 10, 30, 40);
  column(spiral, 40, 10, 20);
  row(spiral, 20, 32, 40);
  column(spiral, 32, 12, 20);
  row(spiral, 12, 32, 38);
  column(spiral, 38, 12, 18);
  row(spiral, 18, 34, 38);
  column(spiral, 34, 14, 18);
  row(spiral, 14, 34, 36);
  column(spiral, 36, 14, 16);
  const tcjm::EventOut spiral_out = tcjm::run_event(build, bank, spiral);
  expect_seeds(spiral_out.all_jets, {{10, 30}}, "one jet for the spiral");
  expect_seeds(spiral_out.all_tau, {{10, 30}}, "one tau for the spiral, arms two apart");

  // Arms g apart: the jet finder links them at g = 2 and keeps them apart at g = h + 1
  for (int g : {2, 5}) {
    section(g == 2 ? "nested U's two apart" : "nested U's h + 1 apart");
    const int top = 5, centre = 30;
    tcjm::EventIn nested = empty_event(build);
    column(nested, centre - g, top, top + g);
    column(nested, centre + g, top, top + g);
    row(nested, top + g, centre - g, centre + g);
    column(nested, centre - 2 * g, top, top + 2 * g);
    column(nested, centre + 2 * g, top, top + 2 * g);
    row(nested, top + 2 * g, centre - 2 * g, centre + 2 * g);
    const tcjm::EventOut nested_out = tcjm::run_event(build, bank, nested);
    if (g == 2) {
      expect_seeds(nested_out.all_jets, {{top, centre - 2 * g}}, "one jet for both U's");
    } else {
      expect_seeds(nested_out.all_jets, {{top, centre - 2 * g}, {top, centre - g}}, "one jet per U");
    }
    expect_seeds(nested_out.all_tau, {{top, centre - 2 * g}, {top, centre - g}}, "one tau per U");
  }

  // The middle tower has a larger tower in its window, so it is no peak and the last one seeds alone
  section("equal neighbour that is no peak");
  tcjm::EventIn cluster_case = empty_event(build);
  put(cluster_case, build, 20, 9, 30);
  put(cluster_case, build, 20, 10, 20);
  put(cluster_case, build, 20, 11, 20);
  const tcjm::EventOut cluster_out = tcjm::run_event(build, bank, cluster_case);
  expect_seeds(cluster_out.all_tau, {{20, 9}, {20, 11}}, "taus at the larger tower and the last tower");
  expect_seeds(cluster_out.all_jets, {{20, 9}}, "one jet, the larger tower covers both");

  const int h = (build.jet_win - 1) / 2;
  tcjm::EventIn jet_case = empty_event(build);
  put(jet_case, build, 20, 10 - h, 30);
  put(jet_case, build, 20, 10, 20);
  put(jet_case, build, 20, 11, 20);
  const tcjm::EventOut jet_out = tcjm::run_event(build, bank, jet_case);
  expect_seeds(jet_out.all_jets, {{20, 10 - h}, {20, 11}}, "jets at the larger tower and the last tower");
  expect_seeds(jet_out.all_tau, {{20, 10 - h}, {20, 10}}, "taus at the larger tower and the pair's first");
}

// Seeds by label propagation, apart from the model's flood fill
std::vector<Position> propagated_seeds(const tcjm::Build& b, const std::vector<uint32_t>& et, int h,
                                       uint32_t threshold) {
  const int n = b.n_towers();
  auto value = [&](int eta, int phi) -> uint32_t {
    if (eta < 0 || eta >= b.n_eta) return 0;
    return et[eta * b.n_phi + (phi + b.n_phi) % b.n_phi];
  };

  // Mark the peaks
  std::vector<int> label(n, -1);
  for (int eta = 0; eta < b.n_eta; ++eta) {
    for (int phi = 0; phi < b.n_phi; ++phi) {
      const uint32_t v = value(eta, phi);
      bool peak = v >= 1 && v >= threshold;
      for (int de = -h; de <= h && peak; ++de)
        for (int dp = -h; dp <= h && peak; ++dp) peak = value(eta + de, phi + dp) <= v;
      if (peak) label[eta * b.n_phi + phi] = eta * b.n_phi + phi;
    }
  }

  // Spread the lowest label over links until nothing changes
  for (bool changed = true; changed;) {
    changed = false;
    for (int i = 0; i < n; ++i) {
      if (label[i] < 0) continue;
      const int eta = i / b.n_phi, phi = i % b.n_phi;
      for (int de = -h; de <= h; ++de) {
        if (eta + de < 0 || eta + de >= b.n_eta) continue;
        for (int dp = -h; dp <= h; ++dp) {
          const int j = (eta + de) * b.n_phi + (phi + dp + b.n_phi) % b.n_phi;
          if (label[j] >= 0 && label[j] < label[i]) {
            label[i] = label[j];
            changed = true;
          }
        }
      }
    }
  }
  std::vector<Position> seeds;
  for (int i = 0; i < n; ++i) {
    if (label[i] == i) seeds.push_back({i / b.n_phi, i % b.n_phi});
  }
  return seeds;
}

// Peaks by the window rule alone that fall below the threshold, and those exactly at it
std::pair<long, long> threshold_peaks(const tcjm::Build& b, const std::vector<uint32_t>& et, int h,
                                      uint32_t threshold) {
  long below = 0, at = 0;
  for (int eta = 0; eta < b.n_eta; ++eta) {
    for (int phi = 0; phi < b.n_phi; ++phi) {
      const uint32_t v = et[eta * b.n_phi + phi];
      bool peak = v >= 1;
      for (int de = -h; de <= h && peak; ++de) {
        if (eta + de < 0 || eta + de >= b.n_eta) continue;
        for (int dp = -h; dp <= h && peak; ++dp) peak = et[(eta + de) * b.n_phi + (phi + dp + b.n_phi) % b.n_phi] <= v;
      }
      if (!peak) continue;
      below += v < threshold;
      at += v == threshold;
    }
  }
  return {below, at};
}

void test_plateau_random() {
  section("plateau rule against label propagation");
  std::mt19937_64 rng(404);
  long jets = 0, taus = 0;
  long jet_below = 0, jet_at = 0, tau_below = 0, tau_at = 0;

  // Set thresholds on, between and just past the tower values of both ranges
  const uint16_t thresholds[] = {0, 96, 128, 320, 321, 480, 640};
  for (int event = 0; event < 90; ++event) {
    tcjm::Build b;
    b.n_eta = event % 3 == 0 ? 16 : (event % 5 == 0 ? 64 : 32);
    b.n_phi = event % 4 == 0 ? 32 : (event % 7 == 0 ? 128 : 64);
    b.jet_win = 7 + 2 * (event % 3);
    tcjm::Bank bank = tcjm::unity_bank(b);
    bank.thr.jet_seed_thr = thresholds[rng() % std::size(thresholds)];
    bank.thr.eg_seed_thr = thresholds[rng() % std::size(thresholds)];

    // Draw from two or three levels, so that large plateaus form, and sprinkle low towers between them
    const int levels = 2 + event % 2;
    const int density = 20 + 15 * (event % 4);
    tcjm::EventIn in = empty_event(b);
    std::vector<uint32_t> et(b.n_towers(), 0);
    for (int i = 0; i < b.n_towers(); ++i) {
      if (static_cast<int>(rng() % 100) >= density) {
        if (rng() % 100 < 8) {
          const int raw = 1 + static_cast<int>(rng() % 5);
          in.tower[i].et = static_cast<uint16_t>(raw);
          et[i] = 32u * raw;
        }
        continue;
      }
      const int level = 1 + static_cast<int>(rng() % levels);
      in.tower[i].et = static_cast<uint16_t>(10 * level);
      et[i] = 320u * level;
    }
    const tcjm::EventOut out = tcjm::run_event(b, bank, in);
    const std::string tag = "event " + std::to_string(event);
    const int h = (b.jet_win - 1) / 2;
    expect_seeds(out.all_jets, propagated_seeds(b, et, h, bank.thr.jet_seed_thr), tag + " jet seeds");
    expect_seeds(out.all_tau, propagated_seeds(b, et, 1, bank.thr.eg_seed_thr), tag + " tau seeds");
    jets += static_cast<long>(out.all_jets.size());
    taus += static_cast<long>(out.all_tau.size());

    // Count the peaks that the threshold decides
    const auto jet_count = threshold_peaks(b, et, h, bank.thr.jet_seed_thr);
    const auto tau_count = threshold_peaks(b, et, 1, bank.thr.eg_seed_thr);
    jet_below += jet_count.first;
    jet_at += jet_count.second;
    tau_below += tau_count.first;
    tau_at += tau_count.second;
  }
  std::printf("  %ld jet and %ld tau seeds compared\n", jets, taus);
  std::printf("  window peaks below threshold: %ld jet, %ld tau; exactly at it: %ld jet, %ld tau\n", jet_below,
              tau_below, jet_at, tau_at);
  check(jets > 0 && taus > 0, "plateau events gave seeds");
  check(jet_below > 0 && tau_below > 0, "peaks below the seed thresholds occurred");
  check(jet_at > 0 && tau_at > 0, "peaks exactly at the seed thresholds occurred");
}

void test_saturation_and_faults() {
  section("saturated tower");
  const tcjm::Build build;
  tcjm::Bank bank = tcjm::unity_bank(build);
  tcjm::EventIn in = empty_event(build);
  put(in, build, 20, 40, 511, 1, 1);
  const tcjm::EventOut out = tcjm::run_event(build, bank, in);
  expect_eq<uint32_t>(out.et_total, 16352, "saturated tower calibrates to 16352");
  expect_eq<int>(out.flags, tcjm::FLAG_ET_SAT | tcjm::FLAG_HT_SAT, "saturation flags");
  expect_eq<uint32_t>(out.ht, 65535, "HT takes the saturated jet");
  expect_eq<uint32_t>(frame_object(out, 20), object_word(65535, 20, 40, 1), "saturated jet word");
  expect_eq<uint32_t>(frame_object(out, 0), object_word(65535, 20, 40, 7), "saturated e/gamma word");
  expect_eq<uint32_t>(frame_object(out, 12), object_word(65535, 20, 40, 5), "saturated tau word");

  section("every tower saturated");
  tcjm::EventIn full = empty_event(build);
  for (auto& t : full.tower) t.et = 511;
  const tcjm::EventOut full_out = tcjm::run_event(build, bank, full);
  expect_eq<uint32_t>(full_out.et_total, (1u << 24) - 1, "total ET clips");
  expect_eq<size_t>(full_out.all_jets.size(), 1, "one jet seed");
  check(full_out.jet[0].valid && full_out.jet[0].et == 65535, "saturated jet leads the list");

  section("dead towers and parity");
  tcjm::EventIn pair = empty_event(build);
  put(pair, build, 3, 8, 100);
  put(pair, build, 4, 8, 100);
  bank.cal_mask[3][8] = 1;
  bank.cal_mask[4][8] = 1;
  bank.cal_row_bad[4] = 1;
  bank.cal_gain[4].fill(600);
  const tcjm::EventOut masked = tcjm::run_event(build, bank, pair);
  expect_eq<uint32_t>(masked.et_total, 3200, "mask kills eta 3, bad row 4 keeps unity gain");
  expect_eq<int>(masked.flags, tcjm::FLAG_CAL_PARITY, "calibration parity flag");

  tcjm::Bank gains = tcjm::unity_bank(build);
  gains.cal_gain[3][10] = 600;
  gains.jet_gain[3].fill(700);
  gains.jet_row_bad[9] = 1;
  tcjm::EventIn one = empty_event(build);
  put(one, build, 3, 8, 100);
  const tcjm::EventOut gained = tcjm::run_event(build, gains, one);
  expect_eq<uint32_t>(gained.et_total, 3750, "bin 10 gain 600");
  expect_eq<int>(gained.flags, tcjm::FLAG_JET_PARITY, "jet parity flag");

  // E = 15000, (15000 x 700 + 16384) >> 15 = 320
  if (!gained.all_jets.empty()) expect_eq<int>(gained.all_jets[0].et, 320, "jet gain 700");
  if (!gained.all_jets.empty()) expect_eq<int>(gained.all_jets[0].quality, 2, "jet window crosses eta 0");

  section("harness flags pass through");
  tcjm::EventIn flagged = empty_event(build);
  flagged.flags = 0xFFFF;
  const tcjm::EventOut flagged_out = tcjm::run_event(build, tcjm::unity_bank(build), flagged);
  expect_eq<int>(flagged_out.flags, tcjm::HARNESS_FLAGS, "only LANE, CRC, BUNCH and RESYNC pass");
}

void test_cluster_growth() {
  section("cluster growth, cuts and isolation");
  const tcjm::Build build;
  tcjm::Bank bank = tcjm::unity_bank(build);
  tcjm::EventIn in = empty_event(build);
  put(in, build, 10, 30, 40, 2, 0);
  put(in, build, 10, 31, 4);
  put(in, build, 10, 32, 2);
  put(in, build, 10, 28, 10);
  put(in, build, 11, 31, 1);
  put(in, build, 11, 32, 3);
  put(in, build, 12, 30, 6);
  put(in, build, 9, 33, 5);
  const tcjm::EventOut out = tcjm::run_event(build, bank, in);

  // e/gamma: E = 1280 + 128 + 64 + 32, annulus 608 above 256 + 152
  const tcjm::Object* eg = find_at(out.all_eg, 10, 30);
  check(eg != nullptr, "e/gamma seed at (10, 30)");
  if (eg) {
    expect_eq<int>(eg->et, 94, "grown e/gamma ET");
    expect_eq<int>(eg->quality, 0, "e/gamma not isolated");
  }

  // Tau grows off the seed strip: E = 1600, annulus 672 within 512 + 162
  const tcjm::Object* tau = find_at(out.all_tau, 10, 30);
  check(tau != nullptr, "tau seed at (10, 30)");
  if (tau) {
    expect_eq<int>(tau->et, 100, "grown tau ET");
    expect_eq<int>(tau->quality, 1, "tau isolated at the limit");
  }
  expect_eq<size_t>(out.all_tau.size(), 4, "four 3x3 seeds");
  expect_eq<uint32_t>(frame_object(out, 0), out.eg[0].word(), "e/gamma list leads the frame");
  check(out.eg[0].eta == 10 && out.eg[0].phi == 30, "largest e/gamma first");

  // Shape and H/E cuts remove only the e/gamma candidate
  bank.thr.eg_shape_en = true;
  const tcjm::EventOut shaped = tcjm::run_event(build, bank, in);
  check(find_at(shaped.all_eg, 10, 30) == nullptr, "shape cut drops the seed without EM bit");
  check(find_at(shaped.all_tau, 10, 30) != nullptr, "tau kept under the shape cut");
  bank.thr.eg_shape_en = false;
  bank.thr.eg_hoe_max = 1;
  const tcjm::EventOut hadronic = tcjm::run_event(build, bank, in);
  check(find_at(hadronic.all_eg, 10, 30) == nullptr, "H/E cut drops the seed");
  expect_eq<size_t>(hadronic.all_tau.size(), 4, "taus kept under the H/E cut");
}

// Sort key and random events
void test_sort_and_random() {
  section("sort key");
  const tcjm::Build build;
  tcjm::Object first, second;
  first.valid = second.valid = true;
  first.et = second.et = 100;
  first.eta = 3;
  first.phi = 60;
  second.eta = 4;
  second.phi = 0;
  check(tcjm::object_before(first, second, 64) && !tcjm::object_before(second, first, 64), "equal ET, lower index first");
  second.et = 101;
  check(tcjm::object_before(second, first, 64), "higher ET first");
  tcjm::Object empty;
  check(tcjm::object_before(first, empty, 64) && !tcjm::object_before(empty, first, 64), "empty entries last");

  section("random events");
  std::mt19937_64 rng(2024);
  const double pi = std::acos(-1.0);
  for (int event = 0; event < 60; ++event) {
    tcjm::Build b;
    b.n_eta = (event % 3 == 0) ? 16 : (event % 5 == 0 ? 64 : 32);
    b.n_phi = (event % 4 == 0) ? 32 : (event % 7 == 0 ? 128 : 64);
    b.jet_win = 7 + 2 * (event % 3);
    b.n_jet = 6 + event % 11;
    tcjm::Bank bank = tcjm::unity_bank(b);
    for (auto& row : bank.cal_gain) {
      for (auto& g : row) g = static_cast<uint16_t>(std::uniform_int_distribution<int>(400, 700)(rng));
    }
    bank.thr.jet_seed_thr = static_cast<uint16_t>(event % 2 ? 320 : 0);
    tcjm::GenConfig config;
    config.n_jets = 1 + event % 4;
    tcjm::EventIn in;
    in.tower = tcjm::generate_event(b, config, rng);
    const tcjm::EventOut out = tcjm::run_event(b, bank, in);
    const std::string tag = "event " + std::to_string(event);

    // Lists are the top N of an independent ranking
    for (auto pair : {std::make_pair(&out.all_jets, &out.jet), std::make_pair(&out.all_eg, &out.eg),
                      std::make_pair(&out.all_tau, &out.tau)}) {
      std::vector<std::pair<int64_t, int>> keys;
      for (const auto& o : *pair.first) keys.push_back({-static_cast<int64_t>(o.et), o.eta * b.n_phi + o.phi});
      std::sort(keys.begin(), keys.end());
      bool ok = true;
      for (size_t k = 0; k < pair.second->size(); ++k) {
        const tcjm::Object& o = (*pair.second)[k];
        if (k < keys.size()) {
          ok = ok && o.valid && -static_cast<int64_t>(o.et) == keys[k].first && o.eta * b.n_phi + o.phi == keys[k].second;
        } else {
          ok = ok && !o.valid && o.word() == 0;
        }
      }
      check(ok, tag + " list equals the top of a full sort");
    }

    // Total ET and MET against double precision
    uint64_t total = 0;
    double mx = 0.0, my = 0.0;
    for (int eta = 0; eta < b.n_eta; ++eta) {
      for (int phi = 0; phi < b.n_phi; ++phi) {
        const uint32_t e = in.tower[eta * b.n_phi + phi].et;
        const uint32_t c = tcjm::calibrate_et(e, bank.cal_gain[eta][tcjm::et_bin(e)]);
        total += c;
        const double angle = (phi + 0.5) * 2.0 * pi / b.n_phi;
        mx -= c * std::cos(angle) / 64.0;
        my -= c * std::sin(angle) / 64.0;
      }
    }
    expect_eq<uint64_t>(out.et_total, std::min<uint64_t>(total, (1u << 24) - 1), tag + " total ET");
    const double met = std::hypot(mx, my);
    check(std::fabs(out.met * 0.25 - met) < 0.25, tag + " MET " + std::to_string(out.met * 0.25) + " vs " + std::to_string(met));
    if (met > 5.0) {
      const double angle = std::atan2(my, mx) * 1024.0 / (2.0 * pi);
      const double difference = std::fmod(out.met_phi - angle + 2048.0 + 512.0, 1024.0) - 512.0;
      check(std::fabs(difference) < 1.0, tag + " MET phi");
    }
    check(out.frame.size() == static_cast<size_t>(b.frame_words()), tag + " frame length");
  }

  section("saturated generator");
  tcjm::GenConfig saturate;
  saturate.saturate_all = true;
  const auto towers = tcjm::generate_event(build, saturate, rng);
  check(std::all_of(towers.begin(), towers.end(), [](const tcjm::RawTower& t) { return t.et == 511; }),
        "every tower saturated on request");
}

void test_playback() {
  section("played events");
  const tcjm::Build build;
  const tcjm::Bank bank = tcjm::unity_bank(build);
  std::mt19937_64 rng(7);
  tcjm::GenConfig gen;
  gen.n_jets = 3;

  // Store two events in the spy rows, the second across the row wrap
  const int first_row = tcjm::SPY_ROWS - build.n_eta / 2;
  std::vector<std::vector<uint64_t>> rows(build.n_lanes(), std::vector<uint64_t>(tcjm::SPY_ROWS, 0));
  std::vector<std::vector<tcjm::RawTower>> stored;
  for (int e = 0; e < 2; ++e) {
    stored.push_back(tcjm::generate_event(build, gen, rng));
    const auto words = tcjm::pack_lanes(build, stored.back());
    for (int lane = 0; lane < build.n_lanes(); ++lane)
      for (int word = 0; word < build.n_eta; ++word)
        rows[lane][(first_row + e * build.n_eta + word) % tcjm::SPY_ROWS] = words[lane][word] | (0x2000ull << 48);
  }
  expect_eq<int>(tcjm::spy_events(build), 8, "eight events held at N_ETA 32");

  // Compare each played event with the same towers sent live
  for (int e = 0; e < 2; ++e) {
    const tcjm::EventIn played = tcjm::played_event(build, rows, first_row, e, 17, 5,
                                                    tcjm::FLAG_LANE | tcjm::FLAG_CRC | tcjm::FLAG_BUNCH);
    tcjm::EventIn live = empty_event(build);
    live.tower = stored[e];
    live.bunch = 17;
    live.orbit = 5;
    live.flags = tcjm::FLAG_BUNCH;
    const tcjm::EventOut played_out = tcjm::run_event(build, bank, played);
    const tcjm::EventOut live_out = tcjm::run_event(build, bank, live);
    expect_eq<int>(played_out.flags, live_out.flags | tcjm::FLAG_PLAYBACK, "played flags");
    bool same_objects = true;
    for (int w = 0; w + 1 < build.frame_words(); ++w)
      for (int k = 0; k < 4; ++k) same_objects = same_objects && played_out.frame[w][k] == live_out.frame[w][k];
    check(same_objects, "played objects equal the live ones, event " + std::to_string(e));
    const uint64_t flags_field = (played_out.frame.back()[2] >> 22) & 0xFFFF;
    expect_eq<uint64_t>(flags_field & tcjm::FLAG_PLAYBACK, tcjm::FLAG_PLAYBACK, "playback flag in the last word");
  }
}

}  // namespace

int main() {
  test_crc();
  test_arithmetic();
  test_k_table();
  test_link_map();
  test_single_tower();
  test_plateau_across_phi_zero();
  test_equal_strip();
  test_plateau_shapes();
  test_plateau_random();
  test_saturation_and_faults();
  test_cluster_growth();
  test_sort_and_random();
  test_playback();
  std::printf("test_model: %d checks, %d failures: %s\n", checks, failures, failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
