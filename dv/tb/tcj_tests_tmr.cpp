// Triplicated configuration tests

#include <algorithm>
#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "tcj_bench.h"
#include "tcj_regs.h"
#include "tcj_upset.h"

namespace tcjtb {

namespace {

// Register instances, counted in CNT_TMR
const char* const kCsrCopies[] = {
    "u_csr.u_cfg.u_tmr_parity_test", "u_csr.u_cfg.u_tmr_orbit_length", "u_csr.u_cfg.u_tmr_slot",
    "u_csr.u_cfg.u_tmr_irq_enable",  "u_csr.u_cfg.g_bank[0].u_tmr_thr", "u_csr.u_cfg.g_bank[1].u_tmr_thr",
    "u_csr.u_cfg.u_tmr_live_bank",   "u_csr.u_cfg.u_tmr_bank_state",    "u_csr.u_cfg.u_tmr_arm_orbit",
    "u_csr.u_cfg.u_tmr_refill_seen", "u_csr.u_cfg.u_tmr_schedule_armed", "u_csr.u_cfg.u_tmr_refill_req",
    "u_csr.u_tmr_soft_reset"};

// Live timing settings in the timing unit, counted like the others
const char* const kCtlCopies[] = {"u_ctl.u_tmr_last_bunch", "u_ctl.u_tmr_half_bunch", "u_ctl.u_tmr_slot"};

const char* const kLiveBank = "u_csr.u_cfg.u_tmr_live_bank";
const char* const kBankState = "u_csr.u_cfg.u_tmr_bank_state";
const char* const kArmOrbit = "u_csr.u_cfg.u_tmr_arm_orbit";
const char* const kIrqEnable = "u_csr.u_cfg.u_tmr_irq_enable";

constexpr int kBankArmed = 0;
constexpr int kBankRefill = 1;
constexpr int kJetSeedLsb = 116;

std::string threshold_copies(int bank) { return "u_csr.u_cfg.g_bank[" + std::to_string(bank) + "].u_tmr_thr"; }

void expect_agreement(Bench& b, const char* when) {
  for (const char* name : kCsrCopies) {
    Triplicated reg(name);
    b.check(reg.agree(), std::string(name) + ": copies agree " + when + ", seen " + hex_words(reg.copies[0].read()) +
                             " " + hex_words(reg.copies[1].read()) + " " + hex_words(reg.copies[2].read()));
  }
  for (const char* name : kCtlCopies) b.check(Triplicated(name).agree(), std::string(name) + ": copies agree " + when);
}

void start_traffic_with_banks(Bench& b) {
  b.read_build();
  expect_agreement(b, "after rst_n");
  b.start_traffic(std::max(72, 2 * b.build.n_eta + 40), 0, true);
  b.note("loading both banks through the idle bank and an arm");
  b.load_both_banks(b.random_image(b.rng, true));
  b.clear_status();
  b.apb_write(TCJ_IRQ_ENABLE, TCJ_IRQ_TMR);
  b.note("banks loaded, live bank %d, IRQ_ENABLE.TMR set", b.live_bank());

  // Expect every copy in agreement and no count before the first upset
  expect_agreement(b, "before the first upset");
  b.run(16);
  b.expect_read(TCJ_CNT_TMR, 0);
  b.expect_read(TCJ_IRQ_STATUS, 0, TCJ_IRQ_TMR);
}

// Check CNT_TMR, IRQ_STATUS.TMR and the pin once the count has settled, then clear the status bit
void expect_count(Bench& b, bool counted, const std::string& what) {
  b.run(3);
  uint32_t expected = b.counter(TCJ_CNT_TMR);
  ApbResult count = b.apb_read(TCJ_CNT_TMR, false);
  b.check(!count.error && count.rdata == expected,
          what + ": CNT_TMR " + std::to_string(count.rdata) + ", expected " + std::to_string(expected));
  ApbResult status = b.apb_read(TCJ_IRQ_STATUS, false);
  bool set = !status.error && (status.rdata & TCJ_IRQ_TMR);
  b.check(set == counted, what + (counted ? ": IRQ_STATUS.TMR set" : ": IRQ_STATUS.TMR stays clear"));
  bool enabled = (b.irq_enable() & TCJ_IRQ_TMR) != 0;
  b.check(b.irq_pin() == (counted && enabled), what + (counted && enabled ? ": irq high" : ": irq low"));
  if (!set) return;
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_TMR);
  b.run(2);
  b.check(!b.irq_pin() || (b.irq_status() & b.irq_enable()), what + ": irq low after the clear");
}

// Flip bits of copies between two edges, then expect every copy back at the value held before
void upset_and_restore(Bench& b, Triplicated& reg, const std::vector<std::pair<int, int>>& flips, bool counted,
                       const std::string& what, int reach = 0) {
  std::vector<uint32_t> before = reg.value();
  b.check(reg.agree(), what + ": copies agree before the upset");
  for (auto& flip : flips) reg.copies[flip.first].flip(flip.second);
  if (counted) b.count_copy_mismatch(b.edge() + reach);
  b.step();
  bool restored = reg.agree() && reg.value() == before;
  b.check(restored, what + ": every copy back at " + hex_words(before) + ", copies " +
                        hex_words(reg.copies[0].read()) + " " + hex_words(reg.copies[1].read()) + " " +
                        hex_words(reg.copies[2].read()));
  expect_count(b, counted, what);
}

// Wait until no orbit marker is due soon, so no swap meets the upset
void away_from_swap(Bench& b, uint64_t distance) {
  while (b.marker_near(b.edge(), b.edge() + distance)) b.step();
}

void finish(Bench& b, long events) {
  b.run_events(events);
  b.drain();
  b.note("%ld frames checked, CNT_TMR %u", b.frames_checked(), b.counter(TCJ_CNT_TMR));
  b.check(b.frames_checked() > events, "frames were checked");
}

// One copy of every register flipped in mid-traffic

void tmr_upset(Bench& b) {
  start_traffic_with_banks(b);
  b.run_events(4);

  b.note("one copy of each register flipped with the lock open");
  for (const char* name : kCsrCopies) {
    Triplicated reg(name);
    int copy = static_cast<int>(b.rng() % 3);
    int bit = static_cast<int>(b.rng() % reg.width());
    away_from_swap(b, 40);
    b.note("flip copy %d bit %d of %s", copy, bit, name);
    upset_and_restore(b, reg, {{copy, bit}}, true, name);
    b.run(8 + static_cast<long>(b.rng() % 40));
  }
  for (const char* name : kCtlCopies) {
    Triplicated reg(name);
    int copy = static_cast<int>(b.rng() % 3);
    int bit = static_cast<int>(b.rng() % reg.width());
    b.note("flip copy %d bit %d of %s", copy, bit, name);
    // The timing unit's disagreement reaches the registers one edge later
    upset_and_restore(b, reg, {{copy, bit}}, true, name, 1);
    b.run(8 + static_cast<long>(b.rng() % 40));
  }

  // Arm a visible update, then upset the arm while it is pending
  b.note("arming an update of the idle bank");
  BankImage image = b.random_image(b.rng, true);
  b.load_idle_bank(image);
  uint32_t target = b.arm_ahead(3);
  b.note("armed for orbit %u", target);
  const std::vector<std::string> pending = {kArmOrbit,           kBankState,          kBankState,
                                            kLiveBank,           threshold_copies(0), threshold_copies(1),
                                            "u_csr.u_cfg.u_tmr_refill_seen"};
  for (size_t i = 0; i < pending.size(); ++i) {
    away_from_swap(b, 40);
    if (!b.arm_pending()) {
      b.check(false, "the arm is still pending for the upsets");
      break;
    }
    Triplicated reg(pending[i]);
    int copy = static_cast<int>(b.rng() % 3);
    int bit = static_cast<int>(b.rng() % reg.width());
    if (pending[i] == kBankState) bit = i == 1 ? kBankArmed : kBankRefill;
    b.note("armed: flip copy %d bit %d of %s", copy, bit, pending[i].c_str());
    upset_and_restore(b, reg, {{copy, bit}}, true, "armed, " + pending[i]);
  }

  b.note("waiting for the swap and the end of the lock");
  b.wait_unlock();
  b.check(b.last_swap_edge() > 0 && b.orbit() >= target, "the armed update swapped the banks");
  finish(b, 6);
}

// Different bits in two copies, and several registers, in one cycle

void tmr_two_copies(Bench& b) {
  start_traffic_with_banks(b);
  b.run_events(3);
  Triplicated live(threshold_copies(b.live_bank()));
  Triplicated enable(kIrqEnable);
  Triplicated bank(kLiveBank);

  away_from_swap(b, 60);
  int first = static_cast<int>(b.rng() % live.width());
  int second = (first + 1 + static_cast<int>(b.rng() % (live.width() - 1))) % live.width();
  b.note("live thresholds: copy 0 bit %d and copy 1 bit %d in one cycle", first, second);
  upset_and_restore(b, live, {{0, first}, {1, second}}, true, "two copies of the live thresholds");
  b.run_events(2);

  away_from_swap(b, 60);
  b.note("live thresholds: a different bit in each of the three copies");
  upset_and_restore(b, live, {{0, 3}, {1, 70}, {2, 128}}, true, "three copies of the live thresholds");
  b.run_events(2);

  // Flip two registers in one cycle, which counts one cycle
  away_from_swap(b, 60);
  b.note("bank pointer copy 0 and IRQ_ENABLE copy 2 in one cycle");
  std::vector<uint32_t> bank_before = bank.value(), enable_before = enable.value();
  bank.copies[0].flip(0);
  enable.copies[2].flip(8);
  b.count_copy_mismatch(b.edge());
  b.step();
  b.check(bank.agree() && bank.value() == bank_before, "bank pointer restored");
  b.check(enable.agree() && enable.value() == enable_before, "IRQ_ENABLE restored");
  expect_count(b, true, "two registers in one cycle");

  // Hold one copy wrong for two edges, which counts two cycles
  away_from_swap(b, 60);
  b.note("the same copy flipped again after its correction");
  std::vector<uint32_t> live_before = live.value();
  live.copies[2].flip(kJetSeedLsb + 2);
  b.count_copy_mismatch(b.edge());
  b.step();
  live.copies[2].flip(kJetSeedLsb + 2);
  b.count_copy_mismatch(b.edge());
  b.step();
  b.check(live.agree() && live.value() == live_before, "copy restored after two upsets");
  expect_count(b, true, "one copy wrong at two edges");

  // Upset a copy at the edge where an APB write completes, which the write wins
  away_from_swap(b, 60);
  uint64_t write_edge = b.edge() + 8;
  b.before_edge = [&](uint64_t at) {
    if (at != write_edge) return;
    enable.copies[1].flip(2);
    b.count_copy_mismatch(at);
  };
  ApbRequest request;
  request.write = true;
  request.addr = TCJ_IRQ_ENABLE;
  request.wdata = TCJ_IRQ_TMR | TCJ_IRQ_CRC;
  ApbResult written = b.apb_at(request, write_edge);
  b.before_edge = nullptr;
  b.note("IRQ_ENABLE write completed at edge %llu, copy 1 bit 2 flipped for it",
         static_cast<unsigned long long>(written.edge));
  b.check(written.edge == write_edge, "write completed at the upset edge");
  b.check(enable.agree() && enable.value()[0] == (TCJ_IRQ_TMR | TCJ_IRQ_CRC),
          "every IRQ_ENABLE copy holds the written value, seen " + hex_words(enable.copies[0].read()) + " " +
              hex_words(enable.copies[1].read()) + " " + hex_words(enable.copies[2].read()));
  expect_count(b, true, "upset at the edge of an IRQ_ENABLE write");
  b.apb_write(TCJ_IRQ_ENABLE, TCJ_IRQ_TMR);

  // Upset a copy at the edge where a soft reset acts, which keeps voting and counting
  away_from_swap(b, 60);
  b.run_events(2);
  ApbResult reset = b.apb_write(TCJ_CTRL, TCJ_CTRL_SOFT_RESET);
  b.note("soft reset written at edge %llu, live thresholds copy 1 flipped for the next edge",
         static_cast<unsigned long long>(reset.edge));
  b.check(b.edge() == reset.edge + 1, "upset placed at the soft reset edge");
  upset_and_restore(b, live, {{1, kJetSeedLsb + 4}}, true, "live thresholds at the soft reset edge");
  finish(b, 6);
}

// The same bit in two copies: the upset wins

void tmr_double_upset(Bench& b) {
  start_traffic_with_banks(b);
  b.run_events(3);

  // Raise JET_SEED_THR of the idle bank through two copies
  int idle = b.live_bank() ^ 1;
  Triplicated thresholds(threshold_copies(idle));
  const int bit = 10;
  std::vector<uint32_t> expected = thresholds.value();
  expected[(kJetSeedLsb + bit) / 32] ^= 1u << ((kJetSeedLsb + bit) % 32);
  away_from_swap(b, 60);
  ApbResult old_value = b.apb_read(TCJ_THR_IDLE + TCJ_JET_SEED_THR, false);
  b.note("idle JET_SEED_THR 0x%x: bit %d flipped in copies 0 and 2", old_value.rdata, bit);
  thresholds.copies[0].flip(kJetSeedLsb + bit);
  thresholds.copies[2].flip(kJetSeedLsb + bit);
  b.upset_threshold(idle, 0, 1u << bit);
  b.count_copy_mismatch(b.edge());
  b.step();
  b.check(thresholds.agree() && thresholds.value() == expected,
          "the third copy takes the upset value " + hex_words(expected) + ", copies " +
              hex_words(thresholds.copies[0].read()) + " " + hex_words(thresholds.copies[1].read()) + " " +
              hex_words(thresholds.copies[2].read()));
  b.run(3);
  b.expect_read(TCJ_THR_IDLE + TCJ_JET_SEED_THR, old_value.rdata ^ (1u << bit));
  expect_count(b, true, "same bit in two copies of the idle thresholds");

  // Swap to the upset bank, whose frames then follow the raised threshold
  b.note("arming the upset bank");
  uint32_t target = b.arm_ahead(2);
  b.wait_unlock();
  b.check(b.orbit() >= target, "the upset bank went live");
  b.expect_read(TCJ_THR_LIVE + TCJ_JET_SEED_THR, old_value.rdata ^ (1u << bit));
  b.run_events(6);

  // Enable SWAP through two copies of IRQ_ENABLE, with SWAP set in IRQ_STATUS
  b.apb_write(TCJ_IRQ_ENABLE, 0);
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_TMR | TCJ_IRQ_UNLOCK);
  b.run(3);
  b.expect_read(TCJ_IRQ_STATUS, TCJ_IRQ_SWAP, TCJ_IRQ_SWAP);
  b.check(!b.irq_pin(), "irq low with IRQ_ENABLE clear");
  Triplicated enable(kIrqEnable);
  const int swap_bit = 5;
  b.note("IRQ_ENABLE bit %d flipped in copies 1 and 2", swap_bit);
  enable.copies[1].flip(swap_bit);
  enable.copies[2].flip(swap_bit);
  b.upset_irq_enable(1u << swap_bit);
  b.count_copy_mismatch(b.edge());
  b.step();
  b.check(enable.agree() && bit_of(enable.value(), swap_bit), "every IRQ_ENABLE copy holds the upset bit");
  b.run(3);
  b.check(b.irq_pin(), "irq high from SWAP enabled by the upset");
  b.expect_read(TCJ_IRQ_ENABLE, TCJ_IRQ_SWAP);
  b.expect_read(TCJ_IRQ_STATUS, TCJ_IRQ_TMR, TCJ_IRQ_TMR);
  b.expect_read(TCJ_CNT_TMR, b.counter(TCJ_CNT_TMR));
  b.apb_write(TCJ_IRQ_ENABLE, 0);
  b.run(2);
  b.check(!b.irq_pin(), "irq low once IRQ_ENABLE is rewritten");

  // Set ARM_PENDING through two copies with the lock open, which arms the last ARM value, already passed
  Triplicated state(kBankState);
  away_from_swap(b, 60);
  b.check(state.agree() && state.value()[0] == 0, "bank lock open before the upset");
  int live_before = b.live_bank();
  ApbResult arm = b.apb_read(TCJ_ARM, false);
  b.note("ARM_PENDING flipped in copies 0 and 1 with ARM %u behind orbit %u", arm.rdata, b.orbit());
  state.copies[0].flip(kBankArmed);
  state.copies[1].flip(kBankArmed);
  b.upset_arm_pending();
  b.count_copy_mismatch(b.edge());
  b.step();
  b.check(state.agree() && state.value()[0] == 1, "every bank lock copy armed, seen " + hex_words(state.value()));
  b.run(4);
  b.expect_read(TCJ_STATUS, TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED,
                TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED);
  b.expect_error(true, TCJ_THR_IDLE + TCJ_HT_THR, 100);
  b.expect_read(TCJ_CNT_TMR, b.counter(TCJ_CNT_TMR));

  // Cancel the upset arm and write the idle bank again
  b.apb_write(TCJ_ARM_CANCEL, 1);
  b.run(4);
  b.expect_read(TCJ_STATUS, 0, TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED);
  b.apb_write(TCJ_THR_IDLE + TCJ_HT_THR, 100);
  b.run_events(4);
  b.check(b.live_bank() == live_before, "no swap from the upset arm");
  b.expect_read(TCJ_STATUS, live_before ? TCJ_STATUS_LIVE_BANK : 0, TCJ_STATUS_LIVE_BANK);
  finish(b, 4);
}

// Armed updates with one copy flipped at the swap

void swap_with_upset(Bench& b, const char* name, int bit, uint64_t offset, const std::string& what) {
  BankImage image = b.random_image(b.rng, true);
  b.load_idle_bank(image);
  uint32_t target = b.arm_ahead(2);
  uint64_t swap = b.orbit_edge(target);
  b.note("%s: armed for orbit %u, swap expected at edge %llu", what.c_str(), target,
         static_cast<unsigned long long>(swap));
  Triplicated reg(name);
  Triplicated bank(kLiveBank);
  Triplicated state(kBankState);
  int old_bank = b.live_bank();

  // Flip around the edge after the swap, at which the registers take it
  uint64_t taken = swap + 1;
  b.run_until_edge(taken + offset);
  int copy = static_cast<int>(b.rng() % 3);
  reg.copies[copy].flip(bit);
  b.count_copy_mismatch(b.edge());
  b.step();
  b.check(b.last_swap_edge() == swap, what + ": banks swapped at the armed orbit's first edge");
  b.check(b.live_bank() == (old_bank ^ 1), what + ": live bank flipped");
  b.check(bank.agree() && bank.value()[0] == static_cast<uint32_t>(b.live_bank()),
          what + ": bank pointer copies " + hex_words(bank.copies[0].read()) + " " +
              hex_words(bank.copies[1].read()) + " " + hex_words(bank.copies[2].read()));
  b.check(state.agree() && state.value()[0] == 2,
          what + ": bank lock copies refilling, seen " + hex_words(state.copies[0].read()) + " " +
              hex_words(state.copies[1].read()) + " " + hex_words(state.copies[2].read()));
  expect_count(b, true, what);
  b.wait_unlock();
  b.run_events(3);
}

void tmr_swap_edge(Bench& b) {
  start_traffic_with_banks(b);
  b.run_events(3);
  swap_with_upset(b, kLiveBank, 0, 0, "bank pointer copy flipped before the registers take the swap");
  swap_with_upset(b, kLiveBank, 0, 1, "bank pointer copy flipped after the registers take the swap");
  swap_with_upset(b, kBankState, kBankArmed, 0, "ARM_PENDING copy flipped before the registers take the swap");
  finish(b, 4);
}

}  // namespace

void test_tmr_upset(Bench& b) { tmr_upset(b); }
void test_tmr_two_copies(Bench& b) { tmr_two_copies(b); }
void test_tmr_double_upset(Bench& b) { tmr_double_upset(b); }
void test_tmr_swap_edge(Bench& b) { tmr_swap_edge(b); }

}  // namespace tcjtb
