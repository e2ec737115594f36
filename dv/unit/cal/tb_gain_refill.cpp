// Jet gain refill unit test

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vtb_jet_top.h"
#include "verilated.h"

namespace {

constexpr int kGainWords = 8;
constexpr int kTagMod = 8;
constexpr uint32_t kWordMask = 0x03FF03FFu;
constexpr uint32_t kSeed = 20261221;

std::unique_ptr<VerilatedContext> context;
std::unique_ptr<Vtb_jet_top> top;
std::mt19937 rng(kSeed);
uint64_t cycle = 0;
int errors = 0;
int checks = 0;
int n_eta = 0;

void check(const char* what, uint64_t expected, uint64_t seen) {
  checks++;
  if (expected == seen) return;
  if (errors < 20) {
    std::printf("  MISMATCH %s at cycle %llu: expected 0x%llx, seen 0x%llx\n", what,
                static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(expected),
                static_cast<unsigned long long>(seen));
  }
  errors++;
}

uint32_t rand_below(uint32_t n) { return std::uniform_int_distribution<uint32_t>(0, n - 1)(rng); }

// Both banks as seen through the window
using Bank = std::vector<std::array<uint32_t, kGainWords>>;
std::array<Bank, 2> model;

// Strips waiting to enter, one per cycle
struct Strip {
  uint32_t eta;
  uint32_t tag;
  uint32_t bank;
};
std::deque<Strip> stream;
uint32_t next_tag = 0;

// Inputs held between edges
bool in_live_bank = false;
bool in_soft_rst = false;
bool in_refill_req = false;
int refill_pulses = 0;
int first_centres = 0;

void queue_event(uint32_t bank) {
  for (int eta = 0; eta < n_eta; eta++) {
    stream.push_back(Strip{static_cast<uint32_t>(eta), next_tag, bank});
  }
  next_tag = (next_tag + 1) % kTagMod;
}

void tick() {
  top->strip_valid = !stream.empty();
  top->strip_first = 0;
  top->strip_last = 0;
  if (!stream.empty()) {
    const Strip& strip = stream.front();
    top->strip_first = strip.eta == 0;
    top->strip_last = strip.eta == static_cast<uint32_t>(n_eta - 1);
    top->strip_eta = strip.eta;
    top->strip_tag = strip.tag;
    top->strip_bank = strip.bank;
    stream.pop_front();
  }
  top->live_bank = in_live_bank;
  top->soft_rst = in_soft_rst;
  top->refill_req = in_refill_req;

  cycle++;
  context->timeInc(5);
  top->clk = 1;
  top->eval();
  context->timeInc(5);
  top->clk = 0;
  top->eval();
  top->ram_req = 0;
  if (top->refill_done) refill_pulses++;
  if (top->cand_first) first_centres++;
}

void idle(int cycles) {
  for (int i = 0; i < cycles; i++) tick();
}

// Window access, answered four cycles after the request, read data zero until then
constexpr int kWindowAckCycles = 4;

uint32_t window(bool write, int row, int word, uint32_t wdata) {
  top->ram_req = 1;
  top->ram_we = write;
  top->ram_row = row;
  top->ram_word = word;
  top->ram_wdata = wdata;
  for (int wait = 1; wait < kWindowAckCycles; wait++) {
    tick();
    check("no window ack before the fourth cycle", 0, top->ram_ack);
    check("window read data zero before the ack", 0, top->ram_rdata);
  }
  tick();
  check("window ack", 1, top->ram_ack);
  uint32_t rdata = top->ram_rdata;
  tick();
  return rdata;
}

void write_word(int bank, int row, int word, uint32_t value) {
  window(true, row, word, value);
  model[bank][row][word] = value & kWordMask;
}

void load_bank(int bank) {
  in_live_bank = bank == 0;
  for (int row = 0; row < n_eta; row++) {
    for (int word = 0; word < kGainWords; word++) write_word(bank, row, word, rng());
  }
}

void read_back(int bank, const char* what) {
  in_live_bank = bank == 0;
  int bad = 0;
  for (int row = 0; row < n_eta; row++) {
    for (int word = 0; word < kGainWords; word++) {
      uint32_t seen = window(false, row, word, 0);
      if (seen != model[bank][row][word] && bad++ < 4) {
        std::printf("  %s: bank %d row %d word %d\n", what, bank, row, word);
      }
      check("window read", model[bank][row][word], seen);
    }
  }
}

void copy_bank(int from) { model[from ^ 1] = model[from]; }

// Wait for first centres at the output
void wait_first_centres(int count) {
  int target = first_centres + count;
  int limit = (count + 2) * n_eta + 64;
  while (first_centres < target && limit-- > 0) tick();
  check("first centres seen", target, first_centres);
}

// Write and read the idle bank while the next event still streams
void access_after_unlock(int idle_bank, int accesses) {
  check("events still streaming", 1, stream.empty() ? 0 : 1);
  for (int i = 0; i < accesses; i++) {
    int row = rand_below(n_eta);
    int word = rand_below(kGainWords);
    if (i % 2 == 0) {
      write_word(idle_bank, row, word, rng());
    } else {
      check("read after unlock", model[idle_bank][row][word], window(false, row, word, 0));
    }
  }
}

int phase_errors = 0;

void phase(const char* name) {
  std::printf("[gain_refill] %s\n", name);
  std::fflush(stdout);
  phase_errors = errors;
}

void phase_end() {
  std::printf("[gain_refill]   %s\n", errors == phase_errors ? "ok" : "FAILED");
}

}  // namespace

int main(int argc, char** argv) {
  context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  top = std::make_unique<Vtb_jet_top>(context.get());
  top->clk = 0;
  top->rst_n = 0;

  // Hold the thresholds, parity test and towers at zero, so only the markers move
  top->seed_thr_0 = 0;
  top->seed_thr_1 = 0;
  top->parity_test = 0;
  for (size_t word = 0; word < top->strip_tower.Words; word++) top->strip_tower[word] = 0;
  top->eval();
  n_eta = top->build_n_eta;
  std::printf("[gain_refill] build N_ETA %d, seed %u\n", n_eta, kSeed);
  for (auto& bank : model) bank.assign(n_eta, {});

  phase("reset and load both banks");
  idle(3);
  top->rst_n = 1;
  load_bank(0);
  load_bank(1);
  read_back(0, "bank 0");
  read_back(1, "bank 1");
  phase_end();

  // Bank 1 goes live and the lock outlasts the first read of the next event
  phase("refill copies only the first event while the lock is held");
  in_live_bank = true;
  in_refill_req = true;
  int pulses_before = refill_pulses;
  for (int i = 0; i < 4; i++) queue_event(1);
  wait_first_centres(2);
  in_refill_req = false;
  copy_bank(1);
  access_after_unlock(0, 12);
  while (!stream.empty()) tick();
  idle(40);
  check("refill done pulses", 1, refill_pulses - pulses_before);
  read_back(0, "bank 0 after refill");
  phase_end();

  // Lock kept through the soft reset, copy restarted on the next event
  phase("soft reset during the copy, then the lock ends during the next event");
  in_live_bank = true;
  for (int row = 0; row < n_eta; row += 3) write_word(0, row, rand_below(kGainWords), rng());
  in_live_bank = false;
  in_refill_req = true;
  pulses_before = refill_pulses;
  for (int i = 0; i < 2; i++) queue_event(0);
  wait_first_centres(1);
  idle(n_eta / 4);
  stream.clear();
  in_soft_rst = true;
  tick();
  in_soft_rst = false;
  for (int i = 0; i < 4; i++) queue_event(0);
  wait_first_centres(2);
  in_refill_req = false;
  copy_bank(0);
  access_after_unlock(1, 12);
  while (!stream.empty()) tick();
  idle(40);
  check("refill done pulses after the restart", 1, refill_pulses - pulses_before);
  read_back(1, "bank 1 after restarted refill");
  phase_end();

  // Back-to-back locks build on one another
  phase("second lock right after the first copies again");
  in_live_bank = false;
  for (int row = 1; row < n_eta; row += 4) write_word(1, row, rand_below(kGainWords), rng());
  in_live_bank = true;
  in_refill_req = true;
  pulses_before = refill_pulses;
  for (int i = 0; i < 3; i++) queue_event(1);
  wait_first_centres(2);
  in_refill_req = false;
  copy_bank(1);
  while (!stream.empty()) tick();
  idle(40);
  check("refill done pulses of the second lock", 1, refill_pulses - pulses_before);
  read_back(0, "bank 0 after second refill");
  phase_end();

  top->final();
  if (context->gotError()) {
    std::printf("[gain_refill] assertion raised in the design\n");
    errors++;
  }
  std::printf("[gain_refill] %s: %d checks, %d refills, %d errors\n", errors ? "FAIL" : "PASS",
              checks, refill_pulses, errors);
  return errors ? 1 : 0;
}
