// Tisdale-CJT transaction-level model

#ifndef TCJ_MODEL_H
#define TCJ_MODEL_H

#include <array>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

namespace tcjm {

// Build parameters
struct Build {
  int n_eta = 32, n_phi = 64, jet_win = 9, n_jet = 12;
  int n_eg = 12, n_tau = 8;
  std::vector<int> link_map;  // position bit -> index bit, empty selects the default map

  int eta_bits() const;
  int phi_bits() const;
  int lane_bits() const;
  int d_min() const;
  int frame_words() const;      // F
  int frame_l() const;          // L, frame start after the nominal first input word
  int total_latency() const;    // T, nominal last input word to last frame word
  int n_lanes() const { return n_phi / 4; }
  int n_towers() const { return n_eta * n_phi; }
};

Build default_link_map(Build b);
std::vector<int> effective_link_map(const Build& b);

// Towers and configuration
struct RawTower {
  uint16_t et = 0;
  uint8_t hoe = 0;
  uint8_t em = 0;
};

struct Thresholds {
  uint16_t jet_seed_thr = 320, ht_thr = 120, eg_seed_thr = 128, eg_clus_thr = 32;
  uint8_t eg_hoe_max = 2;
  bool eg_shape_en = false;
  uint16_t eg_iso_base = 256;
  uint8_t eg_iso_slope = 26;
  uint16_t tau_clus_thr = 32, tau_iso_base = 512;
  uint8_t tau_iso_slope = 26;
};

struct Bank {
  Thresholds thr;
  std::vector<std::array<uint16_t, 16>> cal_gain;  // [eta][bin], 10-bit gains
  std::vector<std::vector<uint8_t>> cal_mask;      // [eta][phi], 1 = dead tower
  std::vector<uint8_t> cal_row_bad;                // [eta], 1 = row parity error
  std::vector<std::array<uint16_t, 16>> jet_gain;  // [eta][bin]
  std::vector<uint8_t> jet_row_bad;                // [eta]
};

Bank unity_bank(const Build&);

// Event flags
enum : uint16_t {
  FLAG_LANE = 1u << 0,
  FLAG_CRC = 1u << 1,
  FLAG_CAL_PARITY = 1u << 2,
  FLAG_JET_PARITY = 1u << 3,
  FLAG_BUNCH = 1u << 4,
  FLAG_RESYNC = 1u << 5,
  FLAG_ET_SAT = 1u << 6,
  FLAG_HT_SAT = 1u << 7,
  FLAG_PLAYBACK = 1u << 8,
};

// Only these flags are taken from EventIn, the others are computed.
constexpr uint16_t HARNESS_FLAGS = FLAG_LANE | FLAG_CRC | FLAG_BUNCH | FLAG_RESYNC | FLAG_PLAYBACK;

struct EventIn {
  std::vector<RawTower> tower;  // N_ETA*N_PHI, index eta*N_PHI+phi, after lane masking
  uint16_t bunch = 0;
  uint32_t orbit = 0;
  uint16_t flags = 0;           // LANE, CRC, BUNCH, RESYNC and PLAYBACK from the harness
};

struct Object {
  uint16_t et = 0;
  uint8_t eta = 0, phi = 0, quality = 0;
  bool valid = false;
  uint32_t word() const;
};

struct EventOut {
  std::vector<Object> eg, tau, jet;                 // sorted lists of N_EG, N_TAU and N_JET entries
  std::vector<Object> all_jets, all_eg, all_tau;    // every candidate, tower index ascending
  uint32_t et_total = 0, ht = 0;
  uint16_t met = 0, met_phi = 0, mht = 0, mht_phi = 0;
  uint16_t flags = 0;
  std::vector<std::array<uint64_t, 4>> frame;       // F words, lane k = bits 64k+63..64k
};

EventOut run_event(const Build&, const Bank&, const EventIn&);

// CRC-16, polynomial 0x1021, no reflection, no final XOR
uint16_t crc16_bits(uint16_t crc, uint64_t value, int n_bits);
uint16_t crc16_words(const std::vector<uint64_t>& words, uint16_t init = 0xFFFF);

// Lane packing per the link map, [lane][word]
uint16_t tower_word(const RawTower& t);
std::vector<std::vector<uint64_t>> pack_lanes(const Build&, const std::vector<RawTower>&);
std::vector<RawTower> unpack_lanes(const Build&, const std::vector<std::vector<uint64_t>>&);

// Input spy rows [lane][row] of 256 rows each, and the lane words of one played event
constexpr int SPY_ROWS = 256;
int spy_events(const Build&);
std::vector<std::vector<uint64_t>> played_words(const Build&, const std::vector<std::vector<uint64_t>>& rows,
                                                int first_row, int event_in_pass);
EventIn played_event(const Build&, const std::vector<std::vector<uint64_t>>& rows, int first_row,
                     int event_in_pass, uint16_t bunch, uint32_t orbit, uint16_t harness_flags);

// Arithmetic pieces, exposed for the self-test
struct Calibrated {
  uint32_t et = 0;
  bool sat = false;
  uint8_t hoe = 0;
  uint8_t em = 0;
};

struct Polar {
  int64_t magnitude = 0;
  uint16_t angle = 0;  // 2*pi/1024 units
};

int et_bin(uint32_t e);
uint32_t calibrate_et(uint32_t e, uint32_t gain);
double cordic_gain();
int cordic_atan(int i);
int32_t cos_table(const Build&, int phi);
int32_t sin_table(const Build&, int phi);
Polar cordic(int64_t x, int64_t y);
int jet_k(const Build&, int eta);
bool object_before(const Object& a, const Object& b, int n_phi);

}  // namespace tcjm

#endif
