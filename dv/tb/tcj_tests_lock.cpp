// Bank lock code upsets

#include <algorithm>
#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "tcj_bench.h"
#include "tcj_model.h"
#include "tcj_regs.h"
#include "tcj_upset.h"

namespace tcjtb {

namespace {

const char* const kBankState = "u_csr.u_cfg.u_tmr_bank_state";
constexpr uint32_t kLockBits = TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED;
constexpr int kLockOpen = 0;
constexpr int kLockRefill = 2;

void start(Bench& b) {
  b.read_build();
  b.start_traffic(std::max(72, 2 * b.build.n_eta + 40), 0, true);
  b.note("loading both banks through the idle bank and an arm");
  b.load_both_banks(b.random_image(b.rng, true));
  b.clear_status();
  b.apb_write(TCJ_IRQ_ENABLE, TCJ_IRQ_UNLOCK);
  b.run_events(3);
  b.note("banks loaded, live bank %d, IRQ_ENABLE.UNLOCK set", b.live_bank());
}

void away_from_marker(Bench& b, uint64_t distance) {
  while (b.marker_near(b.edge(), b.edge() + distance)) b.step();
}

std::string copies_text(const Triplicated& lock) {
  return hex_words(lock.copies[0].read()) + " " + hex_words(lock.copies[1].read()) + " " +
         hex_words(lock.copies[2].read());
}

// Flip every bit that differs from the code in two copies, between two edges
void vote_code(Bench& b, Triplicated& lock, int code) {
  uint32_t before = lock.value()[0];
  b.check(lock.agree(), "bank lock copies agree before the upset, seen " + copies_text(lock));
  int intact = static_cast<int>(b.rng() % 3);
  for (int bit = 0; bit < 3; ++bit) {
    if (!(((before ^ static_cast<uint32_t>(code)) >> bit) & 1)) continue;
    for (int copy = 0; copy < 3; ++copy)
      if (copy != intact) lock.copies[copy].flip(bit);
  }
  b.note("bank lock %u voted as %d for the cycle before edge %llu, copy %d intact", before, code,
         static_cast<unsigned long long>(b.edge()), intact);
  b.upset_bank_lock(code);
  b.count_copy_mismatch(b.edge());
}

// Upset the lock just before edge x and complete one access at edge x + offset
ApbResult upset_with_access(Bench& b, Triplicated& lock, int code, uint64_t x, const ApbRequest& request,
                            int offset) {
  b.before_edge = [&](uint64_t at) {
    if (at == x) vote_code(b, lock, code);
  };
  ApbResult result = b.apb_at(request, x + offset);
  b.before_edge = nullptr;
  b.check(result.edge == x + static_cast<uint64_t>(offset), "access completes at the planned edge");
  return result;
}

void expect_lock(Bench& b, Triplicated& lock, int value, const std::string& what) {
  b.check(lock.agree() && lock.value()[0] == static_cast<uint32_t>(value),
          what + ": every bank lock copy at " + std::to_string(value) + ", seen " + copies_text(lock));
}

// Check UNLOCK and SWAP once the status has settled, and the irq pin with them, then clear them and TMR
void expect_irq(Bench& b, bool unlock, bool swap, const std::string& what) {
  b.run(4);
  uint32_t expected = (unlock ? TCJ_IRQ_UNLOCK : 0u) | (swap ? TCJ_IRQ_SWAP : 0u);
  b.expect_read(TCJ_IRQ_STATUS, expected, TCJ_IRQ_UNLOCK | TCJ_IRQ_SWAP);
  b.check(b.irq_pin() == unlock, what + (unlock ? ": irq high from UNLOCK" : ": irq low without UNLOCK"));
  b.expect_read(TCJ_CNT_TMR, b.counter(TCJ_CNT_TMR));
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_UNLOCK | TCJ_IRQ_SWAP | TCJ_IRQ_TMR);
  b.run(3);
  b.check(!b.irq_pin(), what + ": irq low after the clear");
}

void expect_status(Bench& b, bool locked, const std::string& what) {
  b.run(3);
  uint32_t live = b.live_bank() ? TCJ_STATUS_LIVE_BANK : 0u;
  ApbResult status = b.apb_read(TCJ_STATUS, false);
  uint32_t expected = live | (locked ? TCJ_STATUS_IDLE_LOCKED : 0u);
  b.check(!status.error && (status.rdata & (kLockBits | TCJ_STATUS_LIVE_BANK)) == expected,
          what + ": STATUS " + std::to_string(status.rdata) + ", expected lock and bank bits " +
              std::to_string(expected));
}

// Write rows late in processing order, which a refill running on would overwrite, and keep what they held
std::map<uint32_t, uint32_t> write_after_unlock(Bench& b, uint32_t base) {
  const int mask_words = b.build.n_phi / 32;
  const int last = b.build.n_eta - 1;
  const BankState& idle = b.bank_state(b.live_bank() ^ 1);
  std::map<uint32_t, uint32_t> written;
  for (int row : {last, last - 1}) {
    for (int m : {0, 7}) {
      uint32_t gain = base + static_cast<uint32_t>(row + m);
      uint32_t addr = TCJ_CAL_ROW(row, mask_words + m);
      written[addr] = idle.cal[row][mask_words + m].value;
      b.apb_write(addr, gain | (gain << 16));
      addr = TCJ_JET_ROW(row, m);
      written[addr] = idle.jet[row][m].value;
      b.apb_write(addr, (gain + 1) | ((gain + 1) << 16));
    }
  }
  b.note("wrote %zu idle row words after the lock opened", written.size());
  return written;
}

// Read every idle row word back. A word keeps its value, or may hold the live word where a refill could
// have copied it, and the model then takes what was read.
void read_idle_rows(Bench& b, bool copy_allowed, const std::map<uint32_t, uint32_t>& written,
                    const std::string& what) {
  const int idle = b.live_bank() ^ 1;
  BankState state = b.bank_state(idle);
  const BankState& live = b.bank_state(idle ^ 1);
  long copied = 0, words = 0;
  auto compare = [&](uint32_t addr, StoredWord& own, const StoredWord& other) {
    ApbResult result = b.apb_read(addr, false);
    ++words;
    auto late = written.find(addr);
    bool may_copy = copy_allowed && late == written.end() && other.known && !other.bad_parity;
    bool kept = own.known && result.rdata == own.value;
    bool from_live = may_copy && result.rdata == other.value;
    if (!result.error && (!own.known || kept || from_live)) {
      if (!kept && from_live) {
        own = other;
        ++copied;
      }
      if (!own.known) own.value = result.rdata;
      return;
    }
    Mismatch m;
    m.what = what + ": idle row word at " + hex_words({addr}) + ", live word " + hex_words({other.value});
    if (late != written.end()) m.what += ", written after the lock opened over " + hex_words({late->second});
    m.expected = hex_words({own.value}) + (may_copy ? " or the live word" : "");
    m.seen = result.error ? std::string("PSLVERR") : hex_words({result.rdata});
    b.fail(m);

    // Follow the word the block holds, so later frames are compared with the bank as it is
    if (!result.error) own.value = result.rdata;
  };
  for (int eta = 0; eta < b.build.n_eta; ++eta) {
    for (size_t w = 0; w < state.cal[eta].size(); ++w)
      compare(TCJ_CAL_ROW(eta, w), state.cal[eta][w], live.cal[eta][w]);
    for (size_t w = 0; w < state.jet[eta].size(); ++w)
      compare(TCJ_JET_ROW(eta, w), state.jet[eta][w], live.jet[eta][w]);
  }
  b.set_bank_state(idle, state);
  b.note("%s: %ld idle row words read, %ld hold the live word", what.c_str(), words, copied);
}

void expect_idle_thresholds(Bench& b, const std::array<uint32_t, 8>& expected) {
  for (int i = 0; i < 8; ++i) b.expect_read(TCJ_THR_IDLE + 4 * i, expected[i]);
}

// Write new thresholds and every gain word into the idle bank
void write_update(Bench& b) {
  BankImage image = b.random_image(b.rng, true);
  for (int i = 0; i < 8; ++i) b.apb_write(TCJ_THR_IDLE + 4 * i, image.thr[i]);
  const int mask_words = b.build.n_phi / 32;
  for (int eta = 0; eta < b.build.n_eta; ++eta) {
    for (int m = 0; m < 8; ++m) b.apb_write(TCJ_CAL_ROW(eta, mask_words + m), image.cal[eta][mask_words + m]);
    for (int m = 0; m < 8; ++m) b.apb_write(TCJ_JET_ROW(eta, m), image.jet[eta][m]);
  }
}

// Arm the idle bank as it stands and follow the swap and the refill
void swap_to_idle(Bench& b, const std::string& what) {
  int live = b.live_bank();
  uint32_t target = b.arm_ahead(2);
  b.note("%s: armed for orbit %u", what.c_str(), target);
  b.wait_unlock();
  b.check(b.live_bank() != live && b.orbit() >= target, what + ": the armed bank went live");
  b.run_events(4);
}

void finish(Bench& b, long events) {
  b.run_events(events);
  b.drain();
  b.note("%ld frames checked, CNT_TMR %u", b.frames_checked(), b.counter(TCJ_CNT_TMR));
  b.check(b.frames_checked() > events, "frames were checked");
}

// Code 4 with the lock open: locked for one cycle, then UNLOCK

void tmr_lock_open(Bench& b) {
  start(b);
  Triplicated lock(kBankState);
  const int live = b.live_bank();
  const uint64_t swaps = b.last_swap_edge();
  expect_lock(b, lock, kLockOpen, "before the upsets");

  // Read STATUS in the cycle of the code and in the cycle after it
  for (int offset : {1, 2}) {
    away_from_marker(b, 40);
    ApbRequest read;
    read.addr = TCJ_STATUS;
    read.check_data = false;
    uint64_t x = b.edge() + 6;
    ApbResult status = upset_with_access(b, lock, 4, x, read, offset);
    uint32_t expected = offset == 1 ? TCJ_STATUS_IDLE_LOCKED : 0u;
    b.note("STATUS completing %d edge(s) after the code reads 0x%x", offset, status.rdata);
    b.check(!status.error && (status.rdata & kLockBits) == expected,
            "STATUS completing at edge x + " + std::to_string(offset) + " shows lock bits " +
                std::to_string(expected) + ", seen " + std::to_string(status.rdata & kLockBits));
    expect_lock(b, lock, kLockOpen, "after code 4 with the lock open");
    expect_irq(b, true, false, "code 4 with the lock open");
  }

  // An idle threshold write is refused in the cycle of the code and taken one edge later
  for (int offset : {1, 2}) {
    away_from_marker(b, 40);
    ApbRequest write;
    write.write = true;
    write.addr = TCJ_THR_IDLE + TCJ_HT_THR;
    write.wdata = 40u + static_cast<uint32_t>(offset);
    uint64_t x = b.edge() + 6;
    ApbResult result = upset_with_access(b, lock, 4, x, write, offset);
    b.note("HT_THR write completing %d edge(s) after the code answered %s", offset,
           result.error ? "PSLVERR" : "OKAY");
    b.check(result.error == (offset == 1), offset == 1 ? "idle write refused while the code is voted"
                                                       : "idle write taken once the lock has opened");
    expect_irq(b, true, false, "code 4 with an idle write");
  }
  b.expect_read(TCJ_THR_IDLE + TCJ_HT_THR, 42);

  // Nothing swapped and the bank is still open to writes
  b.check(b.live_bank() == live && b.last_swap_edge() == swaps, "no swap from code 4");
  expect_status(b, false, "after the codes");
  write_update(b);
  swap_to_idle(b, "update after the codes");
  finish(b, 4);
}

// Codes 5, 3 and 7 while armed: the arm is withdrawn as by a cancel

void tmr_lock_armed(Bench& b) {
  start(b);
  Triplicated lock(kBankState);
  for (int code : {5, 3, 7}) {
    const std::string what = "code " + std::to_string(code) + " while armed";
    const int live = b.live_bank();
    write_update(b);
    const std::array<uint32_t, 8> written = b.bank_state(live ^ 1).thr;
    uint32_t target = b.arm_ahead(3);
    away_from_marker(b, 40);
    expect_lock(b, lock, 1, what + ", before the upset");

    // The code reads as armed for its cycle and opens the lock at the next edge
    ApbRequest read;
    read.addr = TCJ_STATUS;
    read.check_data = false;
    ApbResult status = upset_with_access(b, lock, code, b.edge() + 6, read, 1);
    b.check(!status.error && (status.rdata & kLockBits) == kLockBits,
            what + ": STATUS in the cycle of the code shows ARM_PENDING and IDLE_LOCKED, seen " +
                std::to_string(status.rdata));
    expect_lock(b, lock, kLockOpen, what);
    b.run(4);
    std::map<uint32_t, uint32_t> late_words;
    if (code & kLockRefill) late_words = write_after_unlock(b, 300);
    expect_irq(b, true, false, what);
    expect_status(b, false, what);
    b.expect_read(TCJ_ARM, target);

    // No swap at the withdrawn orbit, and the idle bank keeps what was written
    b.run_until_edge(b.orbit_edge(target) + 4);
    b.check(b.live_bank() == live, what + ": no swap at the armed orbit");
    expect_status(b, false, what + ", after the armed orbit");
    expect_idle_thresholds(b, written);
    read_idle_rows(b, false, late_words, what);
    expect_irq(b, false, false, what + ", after the read-back");
  }

  // Every row read back goes live with the next update
  write_update(b);
  swap_to_idle(b, "update after the codes");
  finish(b, 4);
}

// Codes 6 and 3 during the refill: the refill goes on and the lock takes code 2 again

void tmr_lock_refill(Bench& b) {
  start(b);
  Triplicated lock(kBankState);
  const int mask_words = b.build.n_phi / 32;
  const int last = b.build.n_eta - 1;
  for (int code : {6, 3}) {
    const std::string what = "code " + std::to_string(code) + " during the refill";
    write_update(b);
    const int live = b.live_bank();
    uint32_t target = b.arm_ahead(2);
    while (b.unlock_edge_prediction() == 0) b.step();
    const uint64_t unlock = b.unlock_edge_prediction();
    b.check(b.live_bank() != live, what + ": banks swapped at orbit " + std::to_string(target));
    b.note("%s: copy event running, its lock ends at edge %llu", what.c_str(),
           static_cast<unsigned long long>(unlock));
    b.run(4);
    b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_SWAP | TCJ_IRQ_UNLOCK);
    expect_lock(b, lock, kLockRefill, what + ", before the upset");

    // Upset in the copy event, with STATUS read in the cycle of the code
    ApbRequest read;
    read.addr = TCJ_STATUS;
    read.check_data = false;
    ApbResult status = upset_with_access(b, lock, code, b.edge() + 2, read, 1);
    uint32_t expected = TCJ_STATUS_IDLE_LOCKED | ((code & 1) ? TCJ_STATUS_ARM_PENDING : 0u);
    b.check(!status.error && (status.rdata & kLockBits) == expected,
            what + ": STATUS in the cycle of the code, seen " + std::to_string(status.rdata));
    expect_lock(b, lock, kLockRefill, what + ", at the next edge");

    // Idle writes are still refused, and no UNLOCK comes before the copy event ends
    b.run(4);
    b.check(b.edge() + 20 < unlock, what + ": writes tried while the copy event runs");
    b.expect_error(true, TCJ_CAL_ROW(last, mask_words), 0x01230123u);
    b.expect_error(true, TCJ_JET_ROW(last, 7), 0x01240124u);
    b.expect_error(true, TCJ_THR_IDLE + TCJ_HT_THR, 100);
    expect_irq(b, false, false, what);
    b.check(b.edge() < unlock, what + ": UNLOCK checked before the copy event ends");

    // The copy event ends the lock with UNLOCK, the thresholds and the rows copied
    b.run_until_edge(unlock + 8);
    expect_lock(b, lock, kLockOpen, what + ", after the copy event");
    expect_status(b, false, what + ", after the copy event");
    expect_irq(b, true, false, what + ", at the end of the copy event");
    expect_idle_thresholds(b, b.bank_state(b.live_bank()).thr);
    read_idle_rows(b, false, {}, what);

    // Rows written once the lock has opened keep their values
    std::map<uint32_t, uint32_t> late_words = write_after_unlock(b, 320);
    b.run_events(2);
    read_idle_rows(b, false, late_words, what + ", after the writes");
    swap_to_idle(b, what + ", next update");
  }
  finish(b, 4);
}

// Codes around the swap edge

void tmr_lock_swap_edge(Bench& b) {
  start(b);
  Triplicated lock(kBankState);

  // In the cycle after the swap edge the swap was taken, so the refill runs as after a late cancel
  for (int code : {5, 3, 7}) {
    const std::string what = "code " + std::to_string(code) + " after the swap edge";
    write_update(b);
    const int live = b.live_bank();
    uint32_t target = b.arm_ahead(2);
    uint64_t swap = b.orbit_edge(target);
    b.run_until_edge(swap);
    b.before_edge = [&](uint64_t at) {
      if (at == swap + 1) vote_code(b, lock, code);
    };
    b.run_until_edge(swap + 2);
    b.before_edge = nullptr;
    b.check(b.last_swap_edge() == swap && b.live_bank() != live, what + ": banks swapped at edge " +
                                                                     std::to_string(swap));
    expect_lock(b, lock, kLockRefill, what);
    expect_status(b, true, what);
    expect_irq(b, false, true, what);
    b.wait_unlock();
    b.run(4);
    b.expect_read(TCJ_IRQ_STATUS, TCJ_IRQ_UNLOCK, TCJ_IRQ_UNLOCK);
    expect_idle_thresholds(b, b.bank_state(b.live_bank()).thr);
    read_idle_rows(b, false, {}, what);
    b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_UNLOCK | TCJ_IRQ_TMR);
    b.run_events(3);
  }

  // Code 6 in the cycle before the swap edge clears ARM_PENDING, so nothing swaps
  {
    const std::string what = "code 6 before the swap edge";
    write_update(b);
    const int live = b.live_bank();
    const std::array<uint32_t, 8> written = b.bank_state(live ^ 1).thr;
    uint32_t target = b.arm_ahead(2);
    uint64_t swap = b.orbit_edge(target);
    b.before_edge = [&](uint64_t at) {
      if (at == swap) vote_code(b, lock, 6);
    };
    b.run_until_edge(swap + 1);
    b.before_edge = nullptr;
    b.check(b.live_bank() == live, what + ": no swap");
    expect_lock(b, lock, kLockOpen, what);
    expect_status(b, false, what);
    expect_irq(b, true, false, what);
    expect_idle_thresholds(b, written);
    read_idle_rows(b, false, {}, what);
    swap_to_idle(b, what + ", next update");
  }
  finish(b, 4);
}

// Code 5 in the cycle before the swap edge: ARM_PENDING still reaches the event schedule

void tmr_lock_advance(Bench& b) {
  start(b);
  Triplicated lock(kBankState);
  {
    const std::string what = "code 5 before the swap edge";
    write_update(b);
    const int live = b.live_bank();
    uint32_t target = b.arm_ahead(2);
    uint64_t swap = b.orbit_edge(target);

    // Count the frames after the swap that the old bank gives instead
    const tcjm::Bank old_bank = b.model_bank(live);
    long on_new = 0, on_old = 0, first_other = -1;
    b.on_frame = [&](const Event& e) {
      if (e.edge < swap || e.bank == live || !e.data_known) return;
      tcjm::EventIn in;
      in.tower = e.towers;
      in.bunch = e.bunch;
      in.orbit = e.orbit;
      in.flags = e.flags;
      if (tcjm::run_event(b.build, old_bank, in).frame == e.frame_seen) {
        ++on_old;
        return;
      }
      ++on_new;
      if (first_other < 0) first_other = e.index;
    };
    b.before_edge = [&](uint64_t at) {
      if (at == swap) vote_code(b, lock, 5);
    };
    b.run_until_edge(swap + 1);
    b.before_edge = nullptr;
    b.check(b.last_swap_edge() == swap && b.live_bank() != live,
            what + ": banks swapped at edge " + std::to_string(swap) + ", the advance to the armed orbit");

    // The lock opens at the swap edge, and the registers take the swap and its refill one edge later
    b.run(2);
    expect_lock(b, lock, kLockRefill, what + ", once the registers take the swap");
    expect_status(b, true, what);
    expect_irq(b, true, true, what);
    b.wait_unlock();
    b.run(4);
    b.expect_read(TCJ_IRQ_STATUS, TCJ_IRQ_UNLOCK, TCJ_IRQ_UNLOCK);
    expect_idle_thresholds(b, b.bank_state(b.live_bank()).thr);
    read_idle_rows(b, false, {}, what);
    b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_UNLOCK | TCJ_IRQ_TMR);
    b.run_events(3);
    b.drain();
    b.on_frame = nullptr;
    b.note("%s: %ld frames after the swap match the old bank, %ld do not, the first being event %ld", what.c_str(),
           on_old, on_new, first_other);
  }
  finish(b, 4);
}

// A RAM window access is decided at its setup edge, from the lock after the edge before it. The lock
// changes only through APB writes, which APB serialises with the access, or at the unlock edge, where a
// refused access takes no wait state. A lock voted by two copies while a served access waits is the case
// in which a decision at the setup edge and one at the completing edge differ.

// A served window access completes one edge after its last wait state
constexpr uint64_t kWindowServed = Bench::WINDOW_WAITS + 1;
constexpr uint64_t kWindowRefused = 1;  // a refused one at the next edge
constexpr uint32_t kGainBits = 0x03FF03FFu;

struct WindowAccess {
  uint32_t addr = 0;
  uint32_t bits = kGainBits;  // bits the word stores
  int row = 0;
  int word = 0;
  bool cal = true;
};

// A word of the calibration mask, the calibration gains or the jet gains, in turn, in a random row
WindowAccess pick_window_word(Bench& b, int round) {
  const int mask_words = b.build.n_phi / 32;
  WindowAccess w;
  w.row = static_cast<int>(b.rng() % b.build.n_eta);
  switch (round % 3) {
    case 0:
      w.word = static_cast<int>(b.rng() % mask_words);
      w.bits = 0xFFFFFFFFu;
      w.addr = TCJ_CAL_ROW(w.row, w.word);
      break;
    case 1:
      w.word = mask_words + static_cast<int>(b.rng() % 8);
      w.addr = TCJ_CAL_ROW(w.row, w.word);
      break;
    default:
      w.cal = false;
      w.word = static_cast<int>(b.rng() % 8);
      w.addr = TCJ_JET_ROW(w.row, w.word);
      break;
  }
  return w;
}

const StoredWord& stored_word(const Bench& b, int bank, const WindowAccess& w) {
  const BankState& state = b.bank_state(bank);
  return w.cal ? state.cal[w.row][w.word] : state.jet[w.row][w.word];
}

std::string hex32(uint32_t value) { return hex_words({value}); }

// Check the answer the specification gives for a decision at the setup edge
void expect_window_answer(Bench& b, const ApbRequest& request, uint64_t setup, const ApbResult& result, bool served,
                          uint32_t rdata, const std::string& what) {
  const uint64_t due = setup + (served ? kWindowServed : kWindowRefused);
  const std::string name = std::string(request.write ? "window write " : "window read ") + hex32(request.addr) +
                           " set up at edge " + std::to_string(setup) + ", " + what;
  if (result.abandoned || result.edge != due || result.error == served) {
    Mismatch m;
    m.what = name + ", answer";
    m.expected = std::string(served ? "OKAY" : "PSLVERR") + "_at_edge_" + std::to_string(due);
    m.seen = std::string(result.abandoned ? "none" : (result.error ? "PSLVERR" : "OKAY")) + "_at_edge_" +
             std::to_string(result.edge);
    b.fail(m);
  } else if (served && !request.write && result.rdata != rdata) {
    Mismatch m;
    m.what = name + ", PRDATA";
    m.expected = hex32(rdata);
    m.seen = hex32(result.rdata);
    b.fail(m);
  }
}

// Set up an access at edge setup, with vote() called between edges x - 1 and x
ApbResult access_with_vote(Bench& b, const ApbRequest& request, uint64_t setup, uint64_t x,
                           const std::function<void()>& vote) {
  b.before_edge = [&](uint64_t at) {
    if (at == x) vote();
  };
  ApbResult result = b.apb_at(request, setup + 1);
  if (b.edge() <= x) b.run_until_edge(x + 1);
  b.before_edge = nullptr;
  return result;
}

// Bit 0 of the lock in two copies with the lock open: the lock takes code 1, an arm of the last ARM value
void vote_armed(Bench& b, Triplicated& lock) {
  b.check(lock.agree() && lock.value()[0] == 0, "bank lock open before ARM_PENDING is voted, seen " + copies_text(lock));
  int intact = static_cast<int>(b.rng() % 3);
  for (int copy = 0; copy < 3; ++copy)
    if (copy != intact) lock.copies[copy].flip(0);
  b.note("bank lock 0 voted as 1 for the cycle before edge %llu, copy %d intact",
         static_cast<unsigned long long>(b.edge()), intact);
  b.upset_arm_pending();
  b.count_copy_mismatch(b.edge());
}

// Read a window word back after the case and compare it with the value the case leaves in it
void expect_word(Bench& b, const WindowAccess& w, uint32_t value, const std::string& what) {
  ApbRequest read;
  read.addr = w.addr;
  const uint64_t setup = b.edge();
  ApbResult result = b.apb(read);
  expect_window_answer(b, read, setup, result, true, value & w.bits, what);
}

void tmr_lock_window(Bench& b) {
  start(b);
  Triplicated lock(kBankState);
  expect_lock(b, lock, kLockOpen, "before the upsets");
  long served_cases = 0, refused_cases = 0;

  // Code 4 with the lock open holds the lock for one cycle. An access set up in that cycle is refused, and one
  // whose setup edge is before it is served, however late in its wait states the code comes.
  for (int offset = 0; offset <= static_cast<int>(kWindowServed); ++offset) {
    for (bool write : {false, true}) {
      const std::string what = "code 4 before edge setup + " + std::to_string(offset);
      away_from_marker(b, 40);
      const int idle = b.live_bank() ^ 1;
      const WindowAccess w = pick_window_word(b, 2 * offset + (write ? 1 : 0));
      const uint32_t before = stored_word(b, idle, w).value;
      ApbRequest request;
      request.write = write;
      request.addr = w.addr;
      request.wdata = static_cast<uint32_t>(b.rng());
      const uint64_t setup = b.edge() + 4;
      ApbResult result = access_with_vote(b, request, setup, setup + offset, [&]() { vote_code(b, lock, 4); });
      const bool served = offset > 0;
      expect_window_answer(b, request, setup, result, served, before & w.bits, what);
      served ? ++served_cases : ++refused_cases;
      expect_lock(b, lock, kLockOpen, what);
      expect_irq(b, true, false, what);
      expect_word(b, w, write && served ? request.wdata : before, what + ", read back");
    }
  }

  // Code 1 with the lock open arms the last ARM value, which has passed, from that cycle on until a cancel.
  // An access set up before the code is served, and the next one is refused.
  for (int offset = 0; offset <= static_cast<int>(kWindowServed); ++offset) {
    const bool write = offset % 2 == 1;
    const std::string what = "code 1 before edge setup + " + std::to_string(offset);
    away_from_marker(b, 40);
    const int live = b.live_bank();
    const WindowAccess w = pick_window_word(b, offset);
    const uint32_t before = stored_word(b, live ^ 1, w).value;
    ApbRequest request;
    request.write = write;
    request.addr = w.addr;
    request.wdata = static_cast<uint32_t>(b.rng());
    const uint64_t setup = b.edge() + 4;
    ApbResult result = access_with_vote(b, request, setup, setup + offset, [&]() { vote_armed(b, lock); });
    const bool served = offset > 0;
    expect_window_answer(b, request, setup, result, served, before & w.bits, what);
    served ? ++served_cases : ++refused_cases;
    expect_lock(b, lock, 1, what);

    // The lock holds until ARM_CANCEL, which opens it with UNLOCK, and nothing swaps
    ApbRequest again;
    again.addr = w.addr;
    const uint64_t next = b.edge();
    expect_window_answer(b, again, next, b.apb(again), false, 0, what + ", next access");
    ++refused_cases;
    b.expect_read(TCJ_STATUS, TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED, kLockBits);
    b.apb_write(TCJ_ARM_CANCEL, 1);
    b.run(2);
    expect_lock(b, lock, kLockOpen, what + ", after ARM_CANCEL");
    expect_irq(b, true, false, what + ", ARM_CANCEL");
    expect_status(b, false, what + ", after ARM_CANCEL");
    b.check(b.live_bank() == live, what + ": no swap");
    expect_word(b, w, write && served ? request.wdata : before, what + ", read back");
  }

  // Code 5 in the cycle before the advance to an orbit that ARM still names after a cancel. ARM_PENDING reaches
  // the event schedule, so the banks swap at that edge s, and the registers take the swap and the refill at
  // edge s + 1. An access set up at edge s - 4 to s - 1 is served from the bank idle at its setup edge, which
  // goes live, and one set up at edge s is refused, because the code is voted after the updates of edge s - 1.
  // A write set up at s - 1 reaches the RAM owner at the swap edge itself, where LIVE_BANK has not flipped yet.
  struct SwapCase {
    bool write;
    int before_swap;
  };
  std::vector<SwapCase> swap_cases;
  for (int before_swap = 4; before_swap >= 0; --before_swap)
    for (bool write : {false, true}) swap_cases.push_back({write, before_swap});
  for (const SwapCase& c : swap_cases) {
    const std::string what = std::string(c.write ? "write" : "read") + " set up " + std::to_string(c.before_swap) +
                             " edge(s) before a swap let through by code 5";
    const int live = b.live_bank();
    const WindowAccess w = pick_window_word(b, c.before_swap + (c.write ? 1 : 0));
    uint32_t fresh = static_cast<uint32_t>(b.rng()) & w.bits;
    if (fresh == stored_word(b, live, w).value) fresh ^= 1;
    b.apb_write(w.addr, fresh);

    uint32_t target = b.arm_ahead(2);
    b.apb_write(TCJ_ARM_CANCEL, 1);
    b.run(2);
    expect_lock(b, lock, kLockOpen, what + ", after the cancel");
    expect_irq(b, true, false, what + ", the cancel");
    const uint64_t swap = b.orbit_edge(target);
    b.note("%s: ARM %u cancelled, advance to it at edge %llu", what.c_str(), target,
           static_cast<unsigned long long>(swap));

    ApbRequest request;
    request.write = c.write;
    request.addr = w.addr;
    request.wdata = static_cast<uint32_t>(b.rng());
    const uint64_t setup = swap - static_cast<uint64_t>(c.before_swap);
    ApbResult result = access_with_vote(b, request, setup, swap, [&]() { vote_code(b, lock, 5); });
    const bool served = c.before_swap > 0;
    expect_window_answer(b, request, setup, result, served, fresh, what);
    served ? ++served_cases : ++refused_cases;
    b.check(b.last_swap_edge() == swap && b.live_bank() != live,
            what + ": banks swapped at edge " + std::to_string(swap));
    b.run_until_edge(swap + 3);
    expect_lock(b, lock, kLockRefill, what + ", once the registers take the swap");
    expect_status(b, true, what);
    expect_irq(b, true, true, what);

    // The refill copies the new live bank into the idle bank, so the word reads back as the access left it
    b.wait_unlock();
    b.run(4);
    b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_UNLOCK | TCJ_IRQ_TMR);
    expect_word(b, w, c.write && served ? request.wdata : fresh, what + ", read back after the refill");
    b.run_events(2);
  }
  b.note("%ld window accesses served and %ld refused next to a voted lock", served_cases, refused_cases);
  finish(b, 4);
}

}  // namespace

void test_tmr_lock_window(Bench& b) { tmr_lock_window(b); }
void test_tmr_lock_open(Bench& b) { tmr_lock_open(b); }
void test_tmr_lock_armed(Bench& b) { tmr_lock_armed(b); }
void test_tmr_lock_refill(Bench& b) { tmr_lock_refill(b); }
void test_tmr_lock_swap_edge(Bench& b) { tmr_lock_swap_edge(b); }
void test_tmr_lock_advance(Bench& b) { tmr_lock_advance(b); }

}  // namespace tcjtb
