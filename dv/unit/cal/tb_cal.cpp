// Calibration unit test

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <vector>

#include "Vtb_cal_top.h"
#include "verilated.h"

namespace {

constexpr int kRawTowerBits = 13;
constexpr int kCalTowerBits = 20;
constexpr int kGainWords = 8;
constexpr int kMaxWords = 12;
constexpr int kTagMod = 8;
constexpr uint32_t kUnityGain = 512;
constexpr uint32_t kRawSat = 511;

int n_eta = 0;
int n_phi = 0;
int mask_words = 0;

Vtb_cal_top* top = nullptr;
std::mt19937 rng(20261220);
uint64_t cycle = 0;
int errors = 0;
int checks = 0;

void fail(const char* what, uint64_t at, uint64_t expected, uint64_t seen) {
  if (errors < 20) {
    std::printf("  MISMATCH %s at cycle %llu: expected 0x%llx, seen 0x%llx\n", what,
                static_cast<unsigned long long>(at), static_cast<unsigned long long>(expected),
                static_cast<unsigned long long>(seen));
  }
  errors++;
}

void check(const char* what, uint64_t expected, uint64_t seen) {
  checks++;
  if (expected != seen) fail(what, cycle, expected, seen);
}

uint32_t rand_below(uint32_t n) { return std::uniform_int_distribution<uint32_t>(0, n - 1)(rng); }

// Wide port fields
template <typename W>
void put_bits(W& wide, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; b++) {
    int pos = lsb + b;
    uint32_t bit = (value >> b) & 1u;
    wide[pos / 32] = (wide[pos / 32] & ~(1u << (pos % 32))) | (bit << (pos % 32));
  }
}

template <typename W>
uint32_t get_bits(const W& wide, int lsb, int width) {
  uint32_t value = 0;
  for (int b = 0; b < width; b++) {
    int pos = lsb + b;
    value |= ((wide[pos / 32] >> (pos % 32)) & 1u) << b;
  }
  return value;
}

// Spec model of one bank of rows, kept as the words seen through the window
struct Bank {
  int words = 0;
  std::vector<std::array<uint32_t, kMaxWords>> data;
  std::vector<std::array<bool, kMaxWords>> bad;

  void init(int rows, int n_words) {
    words = n_words;
    data.assign(rows, {});
    bad.assign(rows, {});
  }
  bool row_bad(int row) const {
    for (int w = 0; w < words; w++) {
      if (bad[row][w]) return true;
    }
    return false;
  }
};

struct CalModel {
  std::array<Bank, 2> bank;
};

CalModel cal_model;
std::array<Bank, 2> gain_model;

uint32_t word_view(int word, int n_mask_words, uint32_t value) {
  return word < n_mask_words ? value : (value & 0x03FF03FFu);
}

int et_bin(uint32_t e) {
  if (e == kRawSat) return 15;
  if (e < 4) return 0;
  int p = 8;
  while (!((e >> p) & 1u)) p--;
  return 2 * p - 3 + static_cast<int>((e >> (p - 1)) & 1u);
}

uint32_t row_gain(const Bank& bank, int n_mask_words, int row, int bin) {
  if (bank.row_bad(row)) return kUnityGain;
  uint32_t word = bank.data[row][n_mask_words + bin / 2];
  return (word >> (16 * (bin & 1))) & 0x3FFu;
}

bool row_masked(const Bank& bank, int row, int phi) {
  if (bank.row_bad(row)) return false;
  return (bank.data[row][phi / 32] >> (phi % 32)) & 1u;
}

uint32_t calibrate(uint32_t raw, uint32_t gain, bool masked) {
  if (masked) return 0;
  uint32_t e = raw & 0x1FFu;
  uint32_t hoe = (raw >> 9) & 7u;
  uint32_t em = (raw >> 12) & 1u;
  uint32_t et = (e * gain + 8) >> 4;
  uint32_t sat = e == kRawSat ? 1u : 0u;
  return et | (hoe << 15) | (em << 18) | (sat << 19);
}

// Expected outputs, keyed by the cycle after which they are visible
struct StripOut {
  bool first;
  bool last;
  uint32_t eta;
  uint32_t tag;
  uint32_t bank;
  std::vector<uint32_t> tower;
};
std::map<uint64_t, StripOut> want_strip;
std::map<uint64_t, uint32_t> want_flag;
std::map<uint64_t, bool> want_done;

// Stream of strips and the refill rule
struct Event {
  uint32_t tag;
  uint32_t bank;
  std::vector<std::vector<uint32_t>> tower;
  int idle_before = 0;
};
std::vector<Event> stream;
size_t stream_event = 0;
int stream_strip = 0;
int stream_idle = 0;

enum class Refill { kWait, kCopy, kDone };
Refill refill = Refill::kWait;

// Inputs held by the test between edges
bool in_rst_n = true;
bool in_soft_rst = false;
bool in_live_bank = false;
bool in_refill_req = false;
bool in_parity_test = false;
int strips_seen = 0;
int parity_posts = 0;
int refills_done = 0;

void drive_strip() {
  top->raw_valid = 0;
  top->raw_first = 0;
  top->raw_last = 0;
  if (stream_event >= stream.size()) return;
  const Event& ev = stream[stream_event];
  if (stream_strip == 0 && stream_idle < ev.idle_before) return;
  top->raw_valid = 1;
  top->raw_first = stream_strip == 0;
  top->raw_last = stream_strip == n_eta - 1;
  top->raw_eta = stream_strip;
  top->raw_tag = ev.tag;
  top->raw_bank = ev.bank;
  for (int p = 0; p < n_phi; p++) {
    put_bits(top->raw_tower, p * kRawTowerBits, kRawTowerBits, ev.tower[stream_strip][p]);
  }
}

// Model of the strip sampled at this edge
void model_strip(uint64_t edge) {
  if (!top->raw_valid || !in_rst_n) return;
  const Event& ev = stream[stream_event];
  int eta = stream_strip;
  const Bank& bank = cal_model.bank[ev.bank];
  StripOut out{stream_strip == 0, stream_strip == n_eta - 1, static_cast<uint32_t>(eta), ev.tag,
               ev.bank, {}};
  for (int p = 0; p < n_phi; p++) {
    uint32_t raw = ev.tower[eta][p];
    uint32_t gain = row_gain(bank, mask_words, eta, et_bin(raw & 0x1FFu));
    out.tower.push_back(calibrate(raw, gain, row_masked(bank, eta, p)));
  }
  want_strip[edge + 2] = out;
  if (bank.row_bad(eta)) want_flag[edge + 1] = ev.tag;

  // Refill copies every row of the first event on the live bank
  if (!in_soft_rst) {
    bool start = in_refill_req && out.first && ev.bank == (in_live_bank ? 1u : 0u) &&
                 refill == Refill::kWait;
    if (start || refill == Refill::kCopy) {
      Bank& other = cal_model.bank[ev.bank ^ 1u];
      other.data[eta] = bank.data[eta];
      other.bad[eta] = bank.bad[eta];
      if (out.last) want_done[edge] = true;
      refill = out.last ? Refill::kDone : Refill::kCopy;
    }
  }
}

void advance_stream() {
  if (stream_event >= stream.size()) return;
  if (!top->raw_valid) {
    stream_idle++;
    return;
  }
  if (++stream_strip == n_eta) {
    stream_strip = 0;
    stream_idle = 0;
    stream_event++;
  }
}

void check_outputs(uint64_t edge) {
  auto strip = want_strip.find(edge);
  bool strip_due = strip != want_strip.end();
  check("strip_valid", strip_due, top->strip_valid);
  if (strip_due && top->strip_valid) {
    const StripOut& out = strip->second;
    check("strip_first", out.first, top->strip_first);
    check("strip_last", out.last, top->strip_last);
    check("strip_eta", out.eta, top->strip_eta);
    check("strip_tag", out.tag, top->strip_tag);
    check("strip_bank", out.bank, top->strip_bank);
    for (int p = 0; p < n_phi; p++) {
      checks++;
      uint32_t seen = get_bits(top->strip_tower, p * kCalTowerBits, kCalTowerBits);
      if (seen != out.tower[p]) {
        if (errors < 20) std::printf("  tower eta %u phi %d\n", out.eta, p);
        fail("strip_tower", edge, out.tower[p], seen);
      }
    }
    strips_seen++;
  }
  if (strip_due) want_strip.erase(strip);

  auto flag = want_flag.find(edge);
  bool flag_due = flag != want_flag.end();
  check("flag_valid", flag_due, top->flag_valid);
  check("cal_parity", flag_due, top->cal_parity);
  if (flag_due && top->flag_valid) {
    check("flag_tag", flag->second, top->flag_tag);
    check("flag_flags", 1u << 2, top->flag_flags);
    parity_posts++;
  }
  if (flag_due) want_flag.erase(flag);

  auto done = want_done.find(edge);
  bool done_due = done != want_done.end();
  check("cal_refill_done", done_due, top->cal_refill_done);
  if (done_due) {
    refills_done++;
    want_done.erase(done);
  }
}

// A reset drops whatever was sampled in the last three edges
void drop_in_flight(uint64_t edge) {
  for (uint64_t e = edge; e <= edge + 2; e++) want_strip.erase(e);
  for (uint64_t e = edge; e <= edge + 1; e++) want_flag.erase(e);
  want_done.erase(edge);
  refill = Refill::kWait;
}

void tick() {
  drive_strip();
  top->rst_n = in_rst_n;
  top->soft_rst = in_soft_rst;
  top->live_bank = in_live_bank;
  top->refill_req = in_refill_req;
  top->parity_test = in_parity_test;
  top->eval();

  cycle++;
  model_strip(cycle);
  if (!in_rst_n || in_soft_rst) drop_in_flight(cycle);
  advance_stream();
  if (refill == Refill::kDone && !in_refill_req) refill = Refill::kWait;

  Verilated::timeInc(5);
  top->clk = 1;
  top->eval();
  Verilated::timeInc(5);
  top->clk = 0;
  top->eval();
  top->ram_req = 0;
  top->gain_req = 0;
  top->gain_rd_en = 0;
  top->gain_rd_ahead = 0;
  top->gain_next_bank = 0;
  top->gain_data_valid = 0;
  top->gain_refill_wr = 0;
  check_outputs(cycle);
}

void run_until_idle() {
  while (stream_event < stream.size() || !want_strip.empty() || !want_flag.empty() ||
         !want_done.empty()) {
    tick();
  }
  tick();
  stream.clear();
  stream_event = 0;
  stream_strip = 0;
  stream_idle = 0;
}

// RAM window access, answered exactly four cycles after the request
// Neither window acknowledges or drives read data before then.
constexpr int kWindowAckCycles = 4;

uint32_t window(bool gain_banks, bool write, int row, int word, uint32_t wdata) {
  if (gain_banks) {
    top->gain_req = 1;
  } else {
    top->ram_req = 1;
  }
  top->ram_we = write;
  top->ram_row = row;
  top->ram_word = word;
  top->ram_wdata = wdata;
  for (int wait = 1; wait <= kWindowAckCycles; wait++) {
    tick();
    bool ack = gain_banks ? top->gain_ack : top->ram_ack;
    uint32_t rdata = gain_banks ? top->gain_rdata : top->ram_rdata;
    bool other_ack = gain_banks ? top->ram_ack : top->gain_ack;
    uint32_t other_rdata = gain_banks ? top->ram_rdata : top->gain_rdata;
    if (other_ack) fail("ack on the wrong window", cycle, 0, 1);
    if (other_rdata != 0) fail("read data on the wrong window", cycle, 0, other_rdata);
    if (ack && wait == kWindowAckCycles) return rdata;
    if (ack) fail("window ack cycle", cycle, kWindowAckCycles, wait);
    if (rdata != 0) fail("window read data before the ack", cycle, 0, rdata);
  }
  fail("window ack", cycle, 1, 0);
  return 0;
}

void write_word(Bank& bank, bool gain_banks, int n_mask_words, int row, int word,
                uint32_t value) {
  window(gain_banks, true, row, word, value);
  bank.data[row][word] = word_view(word, n_mask_words, value);
  bank.bad[row][word] = in_parity_test;
}

uint32_t random_mask_word() {
  switch (rand_below(4)) {
    case 0:
      return 0;
    case 1:
      return rng();
    default: {
      uint32_t word = 0;
      for (int b = 0; b < 32; b++) {
        if (rand_below(10) == 0) word |= 1u << b;
      }
      return word;
    }
  }
}

uint32_t random_gain_word() {
  uint32_t value = rng();
  if (rand_below(8) == 0) value |= 0x03FF03FFu;
  return value;
}

// Load every row of one bank through the window while it is idle
void load_bank(int which) {
  in_live_bank = which == 0;
  for (int row = 0; row < n_eta; row++) {
    for (int w = 0; w < mask_words; w++) {
      write_word(cal_model.bank[which], false, mask_words, row, w, random_mask_word());
    }
    for (int w = 0; w < kGainWords; w++) {
      write_word(cal_model.bank[which], false, mask_words, row, mask_words + w,
                 random_gain_word());
    }
  }
}

// Read an idle bank back and compare every word
void read_back(int which, const char* what) {
  in_live_bank = which == 0;
  int bad = 0;
  for (int row = 0; row < n_eta; row++) {
    for (int w = 0; w < mask_words + kGainWords; w++) {
      uint32_t seen = window(false, false, row, w, 0);
      checks++;
      if (seen != cal_model.bank[which].data[row][w]) {
        if (bad++ < 5) {
          std::printf("  %s: bank %d row %d word %d\n", what, which, row, w);
          fail("window read", cycle, cal_model.bank[which].data[row][w], seen);
        } else {
          errors++;
        }
      }
    }
  }
}

uint32_t random_et() {
  switch (rand_below(10)) {
    case 0:
      return kRawSat;
    case 1:
      return 510;
    case 2:
      return rand_below(8);
    case 3: {
      uint32_t p = 2 + rand_below(7);
      return (1u << p) + (rand_below(2) << (p - 1)) - rand_below(2);
    }
    default:
      return rand_below(512);
  }
}

uint32_t next_tag = 0;

void queue_event(uint32_t bank, bool saturated = false, int idle_before = 0) {
  Event ev{next_tag, bank, {}, idle_before};
  next_tag = (next_tag + 1) % kTagMod;
  for (int eta = 0; eta < n_eta; eta++) {
    std::vector<uint32_t> strip;
    for (int p = 0; p < n_phi; p++) {
      uint32_t et = saturated ? kRawSat : random_et();
      strip.push_back(et | (rand_below(8) << 9) | (rand_below(2) << 12));
    }
    ev.tower.push_back(strip);
  }
  stream.push_back(ev);
}

int phase_errors = 0;

void phase(const char* name) {
  std::printf("[cal] %s\n", name);
  std::fflush(stdout);
  phase_errors = errors;
}

void phase_end() {
  std::printf("[cal]   %s (%d strips checked so far)\n",
              errors == phase_errors ? "ok" : "FAILED", strips_seen);
}

void reset_cycles(int n) {
  in_rst_n = false;
  for (int i = 0; i < n; i++) tick();
  in_rst_n = true;
}

// Start one window access and pull rst_n low for one cycle at one of its edges,
// from the request edge (0) to the edge that would load the answer. The RAM
// takes the request at its edge whatever rst_n is, so a write lands in every
// case, and the transfer is abandoned with no answer.
void window_reset(bool write, int row, int word, uint32_t wdata, int reset_edge) {
  top->ram_req = 1;
  top->ram_we = write;
  top->ram_row = row;
  top->ram_word = word;
  top->ram_wdata = wdata;
  for (int edge = 0; edge <= kWindowAckCycles + 3; edge++) {
    in_rst_n = edge != reset_edge;
    tick();
    check("no ack from an abandoned window access", 0, top->ram_ack);
    check("no read data from an abandoned window access", 0, top->ram_rdata);
    check("no ack on the gain window", 0, top->gain_ack);
    check("no read data on the gain window", 0, top->gain_rdata);
  }
  in_rst_n = true;
}

// Jet finder layout: eight gain words, no mask
void gain_bank_test() {
  phase("gain banks without mask words: window, row read, parity and refill");
  for (int b = 0; b < 2; b++) {
    gain_model[b].init(n_eta, kGainWords);
    in_live_bank = b == 0;
    for (int row = 0; row < n_eta; row++) {
      for (int w = 0; w < kGainWords; w++) {
        in_parity_test = rand_below(40) == 0;
        uint32_t value = random_gain_word();
        window(true, true, row, w, value);
        gain_model[b].data[row][w] = word_view(w, 0, value);
        gain_model[b].bad[row][w] = in_parity_test;
      }
    }
    in_parity_test = false;
    for (int row = 0; row < n_eta; row++) {
      for (int w = 0; w < kGainWords; w++) {
        check("gain window read", gain_model[b].data[row][w], window(true, false, row, w, 0));
      }
    }
  }

  // Issue one read per cycle and decode each row two cycles after its read
  // A read ahead reads both banks, and the bank it decodes in is drawn at random
  // and given to the banks as the next bank in the cycle before its decode.
  struct Read {
    bool valid;
    bool ahead;
    int bank;
    int row;
    bool refill;
  };
  std::deque<Read> in_flight;
  auto step = [&](Read next) {
    Read due{false, false, 0, 0, false};
    if (in_flight.size() == 2) {
      due = in_flight.front();
      in_flight.pop_front();
    }
    top->gain_rd_en = next.valid && !next.ahead;
    top->gain_rd_ahead = next.valid && next.ahead;
    top->gain_rd_bank = next.bank;
    top->gain_rd_row = next.row;
    top->gain_next_bank = in_flight.empty() ? 0 : in_flight.front().bank;
    top->gain_data_valid = due.valid;
    top->gain_data_bank = due.bank;
    top->gain_data_row = due.row;
    top->gain_refill_wr = due.valid && due.refill;
    top->eval();
    if (due.valid) {
      const Bank& bank = gain_model[due.bank];
      check("gain parity", bank.row_bad(due.row), top->gain_rd_parity_err);
      for (int g = 0; g < 16; g++) {
        uint32_t want = (bank.data[due.row][g / 2] >> (16 * (g & 1))) & 0x3FFu;
        check("gain row", want, get_bits(top->gain_rd_gain, g * 10, 10));
      }
      if (due.refill) {
        gain_model[due.bank ^ 1].data[due.row] = bank.data[due.row];
        gain_model[due.bank ^ 1].bad[due.row] = bank.bad[due.row];
      }
    }
    tick();
    in_flight.push_back(next);
  };
  auto drain = [&]() {
    for (int i = 0; i < 2; i++) step(Read{false, false, 0, 0, false});
  };

  // Read bank 0 with refill, then both banks, then both ahead of the bank
  for (int row = 0; row < n_eta; row++) step(Read{true, false, 0, row, true});
  drain();
  for (int row = 0; row < n_eta; row++) {
    step(Read{true, false, 0, row, false});
    step(Read{true, false, 1, row, false});
  }
  for (int row = 0; row < n_eta; row++) step(Read{true, true, static_cast<int>(rand_below(2)), row, false});
  drain();
  in_live_bank = false;
  for (int row = 0; row < n_eta; row++) {
    for (int w = 0; w < kGainWords; w++) {
      check("gain refill copy", gain_model[1].data[row][w], window(true, false, row, w, 0));
    }
  }
  phase_end();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  top = new Vtb_cal_top;
  top->clk = 0;
  top->rst_n = 0;
  top->eval();
  n_eta = top->build_n_eta;
  n_phi = top->build_n_phi;
  mask_words = n_phi / 32;
  std::printf("[cal] build N_ETA %d, N_PHI %d, seed 20261220\n", n_eta, n_phi);
  for (auto& bank : cal_model.bank) bank.init(n_eta, mask_words + kGainWords);

  // Reset, then a window write in the first cycle after it
  phase("reset and window access in the first cycle after reset");
  reset_cycles(3);
  in_live_bank = true;
  write_word(cal_model.bank[0], false, mask_words, 0, 0, 0x5A5A5A5Au);
  check("first read after reset", 0x5A5A5A5Au, window(false, false, 0, 0, 0));
  phase_end();

  phase("load both banks through the window and read them back");
  load_bank(0);
  load_bank(1);
  read_back(0, "bank 0");
  read_back(1, "bank 1");
  phase_end();

  phase("rst_n at each edge of a window read and a window write");
  in_live_bank = true;
  for (int reset_edge = 0; reset_edge < kWindowAckCycles; reset_edge++) {
    int row = rand_below(n_eta);
    int word = rand_below(mask_words + kGainWords);
    window_reset(false, row, word, 0, reset_edge);
    check("word after an abandoned read", cal_model.bank[0].data[row][word],
          window(false, false, row, word, 0));

    row = rand_below(n_eta);
    word = rand_below(mask_words + kGainWords);
    uint32_t value = word < mask_words ? random_mask_word() : random_gain_word();
    window_reset(true, row, word, value, reset_edge);
    cal_model.bank[0].data[row][word] = word_view(word, mask_words, value);
    cal_model.bank[0].bad[row][word] = false;
    check("word after an abandoned write", cal_model.bank[0].data[row][word],
          window(false, false, row, word, 0));
  }
  read_back(0, "bank 0 after abandoned accesses");
  read_back(1, "bank 1 after abandoned accesses");
  phase_end();

  phase("back-to-back events with the bank chosen per event");
  in_live_bank = false;
  for (int i = 0; i < 24; i++) queue_event(rand_below(2));
  queue_event(0, true);
  queue_event(1, true);
  run_until_idle();
  phase_end();

  // The first row of an event is held in flops and row one is read ahead in both
  // banks, so events after every short gap and a first row rewritten between
  // events check the held copies
  phase("events after gaps of zero to three idle cycles, first rows rewritten");
  in_live_bank = false;
  for (int i = 0; i < 24; i++) queue_event(rand_below(2), false, static_cast<int>(rand_below(4)));
  run_until_idle();
  int bad_word = 0;
  for (int i = 0; i < 6; i++) {
    int idle = i % 2;
    in_live_bank = idle == 0;
    int word = rand_below(mask_words + kGainWords);
    in_parity_test = i == 4;
    if (in_parity_test) bad_word = word;
    write_word(cal_model.bank[idle], false, mask_words, 0, word,
               word < mask_words ? random_mask_word() : random_gain_word());
    in_parity_test = false;
    write_word(cal_model.bank[idle], false, mask_words, 1, rand_below(mask_words + kGainWords), rng());
    queue_event(idle, false, static_cast<int>(rand_below(3)));
    queue_event(idle ^ 1, false, static_cast<int>(rand_below(3)));
    run_until_idle();
  }
  in_live_bank = true;
  write_word(cal_model.bank[0], false, mask_words, 0, bad_word, random_gain_word());
  queue_event(0, false, 1);
  run_until_idle();
  phase_end();

  phase("window writes to the idle bank while events run on the live bank");
  in_live_bank = false;
  for (int i = 0; i < 6; i++) queue_event(0);
  while (stream_event < 2) tick();
  for (int row = 0; row < n_eta; row++) {
    write_word(cal_model.bank[1], false, mask_words, row, rand_below(mask_words + kGainWords),
               rng());
  }
  run_until_idle();
  for (int i = 0; i < 4; i++) queue_event(1);
  run_until_idle();
  phase_end();

  phase("parity fallback through PARITY_TEST");
  in_live_bank = true;
  std::vector<int> bad_rows = {0, 5, n_eta - 1};
  for (int row : bad_rows) {
    in_parity_test = true;
    int word = rand_below(mask_words + kGainWords);
    write_word(cal_model.bank[0], false, mask_words, row, word, rng());
    in_parity_test = false;
  }
  int posts_before = parity_posts;
  for (int i = 0; i < 3; i++) queue_event(0);
  queue_event(1);
  run_until_idle();
  check("parity posts, one per bad strip", 3 * bad_rows.size(), parity_posts - posts_before);
  phase_end();

  phase("refill: copy the rows of the first event on the live bank");
  in_live_bank = false;
  in_refill_req = true;
  int done_before = refills_done;
  queue_event(1);
  queue_event(0);
  queue_event(0);
  run_until_idle();
  in_refill_req = false;
  tick();
  check("one refill done pulse", 1, refills_done - done_before);
  read_back(1, "bank 1 after refill");
  in_live_bank = false;
  queue_event(1);
  run_until_idle();

  // A second armed update refills the other way
  in_live_bank = true;
  for (int row = 0; row < n_eta; row += 3) {
    write_word(cal_model.bank[0], false, mask_words, row, rand_below(mask_words + kGainWords),
               rng());
  }
  in_refill_req = true;
  done_before = refills_done;
  queue_event(1);
  queue_event(1);
  run_until_idle();
  in_refill_req = false;
  tick();
  check("one refill done pulse", 1, refills_done - done_before);
  read_back(0, "bank 0 after refill");
  phase_end();

  phase("soft reset during a refill restarts it at the next event");
  in_live_bank = true;
  for (int row = 0; row < n_eta; row++) {
    write_word(cal_model.bank[0], false, mask_words, row, rand_below(mask_words + kGainWords),
               rng());
  }
  in_live_bank = true;
  in_refill_req = true;
  done_before = refills_done;
  queue_event(1);
  queue_event(1);
  while (!(stream_event == 0 && stream_strip == n_eta / 2)) tick();
  in_soft_rst = true;
  tick();
  in_soft_rst = false;
  stream.erase(stream.begin());
  stream_event = 0;
  stream_strip = 0;
  tick();
  run_until_idle();
  in_refill_req = false;
  tick();
  check("refill done after the restart only", 1, refills_done - done_before);
  read_back(0, "bank 0 after restarted refill");
  phase_end();

  phase("rst_n in mid-traffic, strip in the first cycle after it");
  in_live_bank = false;
  for (int i = 0; i < 3; i++) queue_event(rand_below(2));
  while (!(stream_event == 1 && stream_strip == 7)) tick();
  reset_cycles(2);
  stream.erase(stream.begin(), stream.begin() + 2);
  stream_event = 0;
  stream_strip = 0;
  run_until_idle();
  phase_end();

  phase("soft reset in mid-traffic");
  for (int i = 0; i < 3; i++) queue_event(rand_below(2));
  while (!(stream_event == 1 && stream_strip == 3)) tick();
  in_soft_rst = true;
  tick();
  in_soft_rst = false;
  stream.erase(stream.begin(), stream.begin() + 2);
  stream_event = 0;
  stream_strip = 0;
  run_until_idle();
  phase_end();

  gain_bank_test();

  top->final();
  delete top;
  bool leftover = !want_strip.empty() || !want_flag.empty() || !want_done.empty();
  if (leftover) {
    std::printf("[cal] expected outputs never seen\n");
    errors++;
  }
  std::printf("[cal] %s: %d checks, %d strips, %d parity posts, %d refills, %d errors\n",
              errors ? "FAIL" : "PASS", checks, strips_seen, parity_posts, refills_done, errors);
  return errors ? 1 : 0;
}
