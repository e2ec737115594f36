// Register block unit test

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_csr_top.h"
#include "Vtb_csr_top___024root.h"
#include "tcj_regs.h"
#include "verilated.h"

namespace {

constexpr int kThrWords = 8;
constexpr int kCounters = 8;
constexpr uint32_t kThrFieldMask[kThrWords] = {0xFFFFu, 0xFFFFu,     0xFFFFu, 0xFFFFu,
                                               0x0107u, 0x00FFFFFFu, 0xFFFFu, 0x00FFFFFFu};
constexpr uint32_t kThrReset[kThrWords] = {
    TCJ_JET_SEED_THR_RESET, TCJ_HT_THR_RESET,  TCJ_EG_SEED_THR_RESET,  TCJ_EG_CLUS_THR_RESET,
    TCJ_EG_CUTS_RESET,      TCJ_EG_ISO_RESET,  TCJ_TAU_CLUS_THR_RESET, TCJ_TAU_ISO_RESET};
constexpr uint32_t kCounterAddr[kCounters] = {TCJ_CNT_LANE_FAIL,  TCJ_CNT_CRC,
                                               TCJ_CNT_CAL_PARITY, TCJ_CNT_JET_PARITY,
                                               TCJ_CNT_MARKER,     TCJ_CNT_SLOT_DROP,
                                               TCJ_CNT_FRAMES,     TCJ_CNT_TMR};

int n_eta = 0;
int n_phi = 0;
int jet_win = 0;
int n_jet = 0;
int n_lanes = 0;
uint32_t lane_mask = 0;

Vtb_csr_top* top = nullptr;
std::mt19937 rng(20261221);
uint64_t cycle = 0;
int errors = 0;
int checks = 0;
int accesses = 0;

uint32_t rand_below(uint32_t n) { return std::uniform_int_distribution<uint32_t>(0, n - 1)(rng); }

void check(const char* what, uint64_t expected, uint64_t seen) {
  checks++;
  if (expected == seen) return;
  if (errors < 25) {
    std::printf("  MISMATCH %s at cycle %llu: expected 0x%llx, seen 0x%llx\n", what,
                static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(expected),
                static_cast<unsigned long long>(seen));
  }
  errors++;
}

uint32_t strobe_mask(uint32_t strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++) {
    if ((strb >> b) & 1u) mask |= 0xFFu << (8 * b);
  }
  return mask;
}

uint32_t merge(uint32_t old, uint32_t data, uint32_t strb) {
  uint32_t mask = strobe_mask(strb);
  return (old & ~mask) | (data & mask);
}

// Spec model of the register block
enum class Lock { kOpen, kArmed, kRefill, kCancel };

// Bits of a bank lock copy, one per lock phase
constexpr int kLockArmed = 0;
constexpr int kLockRefill = 1;
constexpr int kLockCancel = 2;

struct Model {
  bool parity_test = false;
  uint32_t orbit_length = TCJ_ORBIT_LENGTH_RESET;
  uint32_t slot = 0;
  uint32_t irq_status = 0;
  uint32_t irq_enable = 0;
  uint32_t lane_fail = 0;
  uint32_t lane_crc = 0;
  std::array<std::array<uint32_t, kThrWords>, 2> thr{};
  int live = 0;
  Lock lock = Lock::kOpen;
  bool armed_bit_voted = false;  // an unused lock code with the armed bit, for this cycle only
  bool schedule_armed = false;   // ARM_PENDING as the event schedule saw it before the last edge
  bool swapping = false;         // the registers take a swap in this cycle
  uint32_t arm = 0;
  bool cal_seen = false;
  bool jet_seen = false;
  std::array<uint64_t, kCounters> counter{};
  std::vector<uint32_t> lane_cnt;

  void reset() {
    *this = Model();
    for (auto& bank : thr) {
      for (int w = 0; w < kThrWords; w++) bank[w] = kThrReset[w];
    }
    lane_cnt.assign(n_lanes, 0);
  }
  uint32_t status(bool synced) const {
    return (live ? TCJ_STATUS_LIVE_BANK : 0u) | (lock == Lock::kArmed ? TCJ_STATUS_ARM_PENDING : 0u) |
           (lock != Lock::kOpen ? TCJ_STATUS_IDLE_LOCKED : 0u) | (synced ? TCJ_STATUS_SYNCED : 0u);
  }
};

Model model;

// Environment: orbit counter, unit events and the RAM owners
uint32_t env_orbit = 0;
uint32_t env_bunch = 0;
std::set<uint64_t> advance_edges;
bool env_synced = false;
uint32_t env_lane_locked = 0;

// Status as presented at the previous edge, which the reads and the ARM check see
uint32_t seen_orbit = 0;
uint32_t seen_bunch = 0;
bool seen_synced = false;
uint32_t seen_lane_locked = 0;

// The event schedule's swap, reported one edge after it
bool ctl_swap = false;

struct Pulses {
  uint32_t lane_fail = 0;
  uint32_t lane_crc = 0;
  bool cal_parity = false;
  bool jet_parity = false;
  bool marker_err = false;
  bool slot_drop = false;
  bool frame_sent = false;
  bool tmr_mismatch = false;
  bool copy_upset = false;
  bool spy_frozen = false;
  bool play_done = false;
  bool frame_done = false;
  int frame_done_bank = 0;
  bool cal_refill_done = false;
  bool jet_refill_done = false;
};
Pulses pulse;
std::deque<Pulses> counted;

struct RamSlave {
  std::map<uint32_t, uint32_t> memory;
  uint64_t ack_edge = 0;
  uint32_t ack_data = 0;
  int reads = 0;
  int writes = 0;
};
RamSlave cal_slave;
RamSlave jet_slave;
// The LUT banks acknowledge a window request four edges after it
constexpr int kBankDelay = 4;

// Spy responder: answers after spy_delay edges, refuses addresses with bit 1 set
struct SpySlave {
  std::map<uint32_t, uint32_t> memory;
  uint64_t ack_edge = 0;
  bool ack_err = false;
  uint32_t ack_data = 0;
  uint64_t last_req_edge = 0;
  int reads = 0;
  int writes = 0;
  int refused = 0;
  uint32_t last_addr = 0;
  uint32_t last_strb = 0;
  bool last_we = false;
};
SpySlave spy_slave;
int spy_delay = 1;

bool spy_refuses(uint32_t addr) { return (addr & 2u) != 0; }
uint32_t spy_error_data(uint32_t addr) { return 0xE0000000u | addr; }

bool in_rst_n = true;
bool reset_edge_seen = false;
bool expect_soft_rst = false;
bool soft_rst_due = false;
bool cnt_clear_due = false;
int swaps = 0;
int unlocks = 0;

// APB completion to apply at the coming edge, with the error decided at its setup edge
struct Completion {
  bool valid = false;
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint32_t strb = 0;
  bool err = false;
};
Completion completion;

// Model state before the setup edge of the current transfer, which its answer reflects
Model setup_model;

bool adv_now(uint64_t edge) { return advance_edges.count(edge) != 0; }

bool idle_thr_addr(uint32_t addr) { return addr >= TCJ_THR_IDLE && addr < TCJ_THR_IDLE + 32; }
bool live_thr_addr(uint32_t addr) { return addr >= TCJ_THR_LIVE && addr < TCJ_THR_LIVE + 32; }

bool cal_window(uint32_t addr) {
  if (addr < 0x1000u || addr >= 0x2000u || (addr & 3u)) return false;
  uint32_t row = (addr - 0x1000u) / 0x40u;
  uint32_t word = ((addr - 0x1000u) % 0x40u) / 4u;
  return row < static_cast<uint32_t>(n_eta) && word < static_cast<uint32_t>(n_phi / 32 + 8);
}

bool jet_window(uint32_t addr) {
  if (addr < 0x2000u || addr >= 0x3000u || (addr & 3u)) return false;
  uint32_t row = (addr - 0x2000u) / 0x20u;
  return row < static_cast<uint32_t>(n_eta);
}

bool ram_page(uint32_t addr) { return addr >= 0x1000u && addr < 0x3000u; }
bool spy_page(uint32_t addr) { return addr >= TCJ_SPY_BASE; }

uint32_t expected_timing() {
  int d_min = n_eta / 2;
  int frame = (12 + 8 + n_jet + 7) / 8 + 1;
  int j = (jet_win - 1) / 2 + 15;
  int t = 2 + d_min + 3 + j + 21 + 1;
  int l = n_eta - 1 + t - (frame - 1);
  return static_cast<uint32_t>(l) | (static_cast<uint32_t>(frame) << 8) |
         (static_cast<uint32_t>(d_min) << 16);
}

uint32_t expected_build() {
  return static_cast<uint32_t>(n_eta) | (static_cast<uint32_t>(n_phi) << 8) |
         (static_cast<uint32_t>(jet_win) << 16) | (static_cast<uint32_t>(n_jet) << 20);
}

// Expected response of a register access completing at the coming edge
struct Expect {
  bool err = false;
  uint32_t data = 0;
};

Expect model_register(const Model& model, bool write, uint32_t addr, uint32_t data, uint32_t strb) {
  Expect e;
  bool locked = model.lock != Lock::kOpen || model.swapping;
  if (addr & 3u) return {true, 0};
  if (ram_page(addr)) return {true, 0};
  if (idle_thr_addr(addr)) {
    int w = (addr - TCJ_THR_IDLE) / 4;
    e.data = model.thr[model.live ^ 1][w];
    e.err = write && locked;
    return e;
  }
  if (live_thr_addr(addr)) return {write, write ? 0u : model.thr[model.live][(addr - TCJ_THR_LIVE) / 4]};
  for (int c = 0; c < kCounters; c++) {
    if (addr == kCounterAddr[c]) return {write, write ? 0u : static_cast<uint32_t>(model.counter[c])};
  }
  if (addr >= TCJ_LANE_CNT(0) && addr < TCJ_LANE_CNT(n_lanes)) {
    return {write, write ? 0u : model.lane_cnt[(addr - TCJ_LANE_CNT(0)) / 4]};
  }
  switch (addr) {
    case TCJ_ID:
      return {write, write ? 0u : TCJ_ID_VALUE};
    case TCJ_BUILD:
      return {write, write ? 0u : expected_build()};
    case TCJ_STATUS:
      return {write, write ? 0u : model.status(seen_synced)};
    case TCJ_BUNCH:
      return {write, write ? 0u : seen_bunch};
    case TCJ_ORBIT:
      return {write, write ? 0u : seen_orbit};
    case TCJ_LANE_LOCKED:
      return {write, write ? 0u : seen_lane_locked};
    case TCJ_TIMING:
      return {write, write ? 0u : expected_timing()};
    case TCJ_CTRL:
      return {false, model.parity_test ? TCJ_CTRL_PARITY_TEST : 0u};
    case TCJ_ORBIT_LENGTH:
      return {write && (merge(model.orbit_length, data, strb) & 0xFFFu) < 2, model.orbit_length};
    case TCJ_SLOT:
      return {write && merge(model.slot, data, strb) >= static_cast<uint32_t>(n_eta / 2),
              model.slot};
    case TCJ_ARM: {
      int32_t ahead = static_cast<int32_t>(merge(model.arm, data, strb) - seen_orbit);
      return {write && (locked || ahead < 2), model.arm};
    }
    case TCJ_ARM_CANCEL:
      return {false, 0};
    case TCJ_IRQ_STATUS:
      return {false, model.irq_status};
    case TCJ_IRQ_ENABLE:
      return {false, model.irq_enable};
    case TCJ_LANE_FAIL:
      return {false, model.lane_fail};
    case TCJ_LANE_CRC:
      return {false, model.lane_crc};
    default:
      return {true, 0};
  }
}

uint64_t saturate(uint64_t value, uint64_t limit) { return value > limit ? limit : value; }

// Model of one edge: APB write, swap, unlock, soft reset and unit events
bool model_swaps(const Model& m, uint64_t edge) { return m.schedule_armed && adv_now(edge - 1) && env_orbit == m.arm; }

void model_edge(uint64_t edge) {
  bool swap_now = model_swaps(model, edge);
  bool armed_bit = model.lock == Lock::kArmed || model.armed_bit_voted;
  bool cal_done = pulse.cal_refill_done;
  bool jet_done = pulse.jet_refill_done;
  bool unlock_now = model.lock == Lock::kRefill && pulse.frame_done &&
                    pulse.frame_done_bank == model.live && (model.cal_seen || cal_done) &&
                    (model.jet_seen || jet_done);
  uint32_t irq_set = 0;
  uint32_t irq_clear = 0;
  uint32_t fail_clear = 0;
  uint32_t crc_clear = 0;
  bool cnt_clear = false;
  bool soft_rst_next = false;
  Lock lock_next = model.lock;
  int live_next = model.live;
  auto thr_next = model.thr;

  if (completion.valid && completion.write && !spy_page(completion.addr)) {
    uint32_t a = completion.addr;
    uint32_t set = completion.data & strobe_mask(completion.strb);
    if (!completion.err && !ram_page(a)) {
      if (a == TCJ_CTRL) {
        model.parity_test = (merge(model.parity_test ? 2u : 0u, completion.data, completion.strb) >> 1) & 1u;
        soft_rst_next = set & TCJ_CTRL_SOFT_RESET;
        cnt_clear = set & TCJ_CTRL_CNT_CLEAR;
      } else if (a == TCJ_ORBIT_LENGTH) {
        model.orbit_length = merge(model.orbit_length, completion.data, completion.strb) & 0xFFFu;
      } else if (a == TCJ_SLOT) {
        model.slot = merge(model.slot, completion.data, completion.strb);
      } else if (a == TCJ_ARM) {
        model.arm = merge(model.arm, completion.data, completion.strb);
        lock_next = Lock::kArmed;
      } else if (a == TCJ_ARM_CANCEL) {
        if ((set & 1u) && model.lock == Lock::kArmed && !swap_now) lock_next = Lock::kCancel;
      } else if (a == TCJ_IRQ_STATUS) {
        irq_clear = set;
      } else if (a == TCJ_IRQ_ENABLE) {
        model.irq_enable = merge(model.irq_enable, completion.data, completion.strb) & 0x7FFu;
      } else if (a == TCJ_LANE_FAIL) {
        fail_clear = set;
      } else if (a == TCJ_LANE_CRC) {
        crc_clear = set;
      } else if (idle_thr_addr(a)) {
        int w = (a - TCJ_THR_IDLE) / 4;
        uint32_t& word = thr_next[model.live ^ 1][w];
        word = merge(word, completion.data, completion.strb) & kThrFieldMask[w];
      }
    }
  }

  if (model.lock == Lock::kCancel && !swap_now) {
    lock_next = Lock::kOpen;
    irq_set |= TCJ_IRQ_UNLOCK;
  }
  model.schedule_armed = armed_bit;
  model.armed_bit_voted = false;
  if (swap_now) {
    lock_next = Lock::kRefill;
    live_next ^= 1;
    irq_set |= TCJ_IRQ_SWAP;
    swaps++;
  }
  if (unlock_now) {
    lock_next = Lock::kOpen;
    thr_next[model.live ^ 1] = model.thr[model.live];
    irq_set |= TCJ_IRQ_UNLOCK;
    unlocks++;
  }

  // Refill completions, forgotten at the swap and at a soft reset
  if (swap_now || soft_rst_due) {
    model.cal_seen = false;
    model.jet_seen = false;
  } else {
    model.cal_seen = model.cal_seen || cal_done;
    model.jet_seen = model.jet_seen || jet_done;
  }

  // Unit events reach the counters and sticky bits one edge later, but for
  // the spy mismatch, which the spy has already registered
  counted.push_back(pulse);
  Pulses seen = counted.front();
  counted.pop_front();
  if (cnt_clear_due) {
    model.counter.fill(0);
    std::fill(model.lane_cnt.begin(), model.lane_cnt.end(), 0);
  } else {
    const uint64_t max32 = 0xFFFFFFFFull;
    model.counter[0] = saturate(model.counter[0] + __builtin_popcount(seen.lane_fail), max32);
    model.counter[1] = saturate(model.counter[1] + __builtin_popcount(seen.lane_crc), max32);
    model.counter[2] = saturate(model.counter[2] + seen.cal_parity, max32);
    model.counter[3] = saturate(model.counter[3] + seen.jet_parity, max32);
    model.counter[4] = saturate(model.counter[4] + seen.marker_err, max32);
    model.counter[5] = saturate(model.counter[5] + seen.slot_drop, max32);
    model.counter[6] = saturate(model.counter[6] + seen.frame_sent, max32);
    model.counter[7] = saturate(model.counter[7] + (pulse.tmr_mismatch || seen.copy_upset), max32);
    for (int l = 0; l < n_lanes; l++) {
      uint32_t& cnt = model.lane_cnt[l];
      uint32_t fails = (cnt & 0xFFFFu) + ((seen.lane_fail >> l) & 1u);
      uint32_t crcs = (cnt >> 16) + ((seen.lane_crc >> l) & 1u);
      cnt = (fails > 0xFFFFu ? 0xFFFFu : fails) | ((crcs > 0xFFFFu ? 0xFFFFu : crcs) << 16);
    }
  }
  irq_set |= (seen.lane_fail ? TCJ_IRQ_LANE : 0u) | (seen.lane_crc ? TCJ_IRQ_CRC : 0u) |
             (seen.cal_parity ? TCJ_IRQ_CAL_PARITY : 0u) |
             (seen.jet_parity ? TCJ_IRQ_JET_PARITY : 0u) |
             (seen.marker_err ? TCJ_IRQ_MARKER : 0u) | (seen.slot_drop ? TCJ_IRQ_SLOT_DROP : 0u) |
             (pulse.tmr_mismatch || seen.copy_upset ? TCJ_IRQ_TMR : 0u) |
             (seen.spy_frozen ? TCJ_IRQ_SPY_FROZEN : 0u) |
             (seen.play_done ? TCJ_IRQ_PLAY_DONE : 0u);
  model.irq_status = (model.irq_status & ~irq_clear) | irq_set;
  model.lane_fail = (model.lane_fail & ~fail_clear) | seen.lane_fail;
  model.lane_crc = (model.lane_crc & ~crc_clear) | seen.lane_crc;

  model.lock = lock_next;
  model.live = live_next;
  model.thr = thr_next;
  expect_soft_rst = soft_rst_next;
  soft_rst_due = soft_rst_next;
  cnt_clear_due = cnt_clear;
}

void drive_env(uint64_t edge) {
  top->rst_n = in_rst_n;
  top->orbit = env_orbit;
  top->bunch = env_bunch;
  top->orbit_advance = in_rst_n && adv_now(edge - 1);
  top->synced = env_synced;
  top->lane_locked = env_lane_locked;
  top->lane_fail = pulse.lane_fail;
  top->lane_crc = pulse.lane_crc;
  top->cal_parity = pulse.cal_parity;
  top->jet_parity = pulse.jet_parity;
  top->marker_err = pulse.marker_err;
  top->slot_drop = pulse.slot_drop;
  top->frame_sent = pulse.frame_sent;
  top->frame_done = pulse.frame_done;
  top->frame_done_bank = pulse.frame_done_bank;
  top->cal_refill_done = pulse.cal_refill_done;
  top->jet_refill_done = pulse.jet_refill_done;
  top->cal_ack = cal_slave.ack_edge == edge;
  top->cal_rdata = cal_slave.ack_edge == edge ? cal_slave.ack_data : 0xDEADBEEFu;
  top->jet_ack = jet_slave.ack_edge == edge;
  top->jet_rdata = jet_slave.ack_edge == edge ? jet_slave.ack_data : 0xDEADBEEFu;
  top->spy_ack = spy_slave.ack_edge == edge;
  top->spy_err = spy_slave.ack_edge == edge ? spy_slave.ack_err : rand_below(2);
  top->spy_rdata = spy_slave.ack_edge == edge ? spy_slave.ack_data : 0xDEADBEEFu;
  top->spy_tmr_mismatch = pulse.tmr_mismatch;
  top->spy_frozen_event = pulse.spy_frozen;
  top->spy_play_done_event = pulse.play_done;
  top->eval();

  top->swap = ctl_swap;
  top->eval();
}

void compare_config() {
  check("live_bank", model.live, top->live_bank);
  check("arm_pending", model.lock == Lock::kArmed, top->arm_pending);
  check("refill_req", model.lock == Lock::kRefill, top->refill_req);
  check("arm_orbit", model.arm, top->arm_orbit);
  check("orbit_length", model.orbit_length, top->orbit_length);
  check("slot", model.slot, top->slot);
  check("parity_test", model.parity_test, top->parity_test);
  check("irq", (model.irq_status & model.irq_enable) != 0, top->irq);
  check("soft_rst", expect_soft_rst, top->soft_rst);
}

void serve_ram(RamSlave& slave, bool req, bool we, uint32_t key, uint32_t wdata, uint64_t edge) {
  if (!req) return;
  if (we) {
    slave.memory[key] = wdata;
    slave.writes++;
  } else {
    slave.ack_data = slave.memory.count(key) ? slave.memory[key] : 0u;
    slave.reads++;
  }
  slave.ack_edge = edge + kBankDelay;
}

// Three copies of one triplicated register, upset by writing q between edges
struct Copies {
  const char* name;
  int width;
  std::array<void*, 3> q;
};

bool copy_bit(const Copies& r, int c, int bit) {
  if (r.width <= 8) return (*static_cast<uint8_t*>(r.q[c]) >> bit) & 1u;
  if (r.width <= 16) return (*static_cast<uint16_t*>(r.q[c]) >> bit) & 1u;
  if (r.width <= 32) return (*static_cast<uint32_t*>(r.q[c]) >> bit) & 1u;
  return (static_cast<uint32_t*>(r.q[c])[bit / 32] >> (bit % 32)) & 1u;
}

void flip_bit(Copies& r, int c, int bit) {
  if (r.width <= 8) {
    *static_cast<uint8_t*>(r.q[c]) ^= static_cast<uint8_t>(1u << bit);
  } else if (r.width <= 16) {
    *static_cast<uint16_t*>(r.q[c]) ^= static_cast<uint16_t>(1u << bit);
  } else if (r.width <= 32) {
    *static_cast<uint32_t*>(r.q[c]) ^= 1u << bit;
  } else {
    static_cast<uint32_t*>(r.q[c])[bit / 32] ^= 1u << (bit % 32);
  }
}

bool copies_agree(const Copies& r) {
  for (int bit = 0; bit < r.width; bit++) {
    if (copy_bit(r, 0, bit) != copy_bit(r, 1, bit) || copy_bit(r, 0, bit) != copy_bit(r, 2, bit)) {
      return false;
    }
  }
  return true;
}

std::vector<Copies> tmr_regs;
int rot_bits = 1;

#define CSR_COPY(path, c)                                                                 \
  static_cast<void*>(&top->rootp->tb_csr_top__DOT__u_dut__DOT__##path##__DOT__g_copy__BRA__##c \
                         ##__KET____DOT__u_copy__DOT__q)
#define CSR_COPIES(name, path, width) \
  Copies { name, width, {CSR_COPY(path, 0), CSR_COPY(path, 1), CSR_COPY(path, 2)} }

// Every triplicated register of the block, as the specification lists them
void find_copies() {
  tmr_regs = {
      CSR_COPIES("PARITY_TEST", u_cfg__DOT__u_tmr_parity_test, 1),
      CSR_COPIES("ORBIT_LENGTH", u_cfg__DOT__u_tmr_orbit_length, 12),
      CSR_COPIES("SLOT", u_cfg__DOT__u_tmr_slot, rot_bits),
      CSR_COPIES("IRQ_ENABLE", u_cfg__DOT__u_tmr_irq_enable, 11),
      CSR_COPIES("thresholds bank 0", u_cfg__DOT__g_bank__BRA__0__KET____DOT__u_tmr_thr, 132),
      CSR_COPIES("thresholds bank 1", u_cfg__DOT__g_bank__BRA__1__KET____DOT__u_tmr_thr, 132),
      CSR_COPIES("LIVE_BANK", u_cfg__DOT__u_tmr_live_bank, 1),
      CSR_COPIES("bank lock", u_cfg__DOT__u_tmr_bank_state, 3),
      CSR_COPIES("ARM", u_cfg__DOT__u_tmr_arm_orbit, 32),
      CSR_COPIES("refill progress", u_cfg__DOT__u_tmr_refill_seen, 2),
      CSR_COPIES("schedule arm", u_cfg__DOT__u_tmr_schedule_armed, 1),
      CSR_COPIES("refill request", u_cfg__DOT__u_tmr_refill_req, 1),
      CSR_COPIES("soft reset request", u_tmr_soft_reset, 1),
  };
}

Copies& tmr_reg(const char* name) {
  for (Copies& r : tmr_regs) {
    if (std::string(r.name) == name) return r;
  }
  std::printf("[csr] no triplicated register %s\n", name);
  std::exit(2);
}

// Upsets applied just before the next edge, and random single-copy upsets
struct Upset {
  Copies* reg;
  int copy;
  int bit;
};
std::vector<Upset> pending_upsets;
int random_upset_rate = 0;
int random_upsets = 0;

void apply_upsets() {
  if (random_upset_rate && in_rst_n && rand_below(random_upset_rate) == 0) {
    Copies& r = tmr_regs[rand_below(tmr_regs.size())];
    int copy = rand_below(3);
    int first = rand_below(r.width);
    int flips = std::min(r.width, 1 + static_cast<int>(rand_below(3)));
    for (int i = 0; i < flips; i++) pending_upsets.push_back({&r, copy, (first + i) % r.width});
    random_upsets++;
  }
  if (pending_upsets.empty()) return;
  for (Upset& u : pending_upsets) flip_bit(*u.reg, u.copy, u.bit);
  pending_upsets.clear();
  pulse.copy_upset = true;
}

// Take a spy request sampled at this edge and schedule its answer
void serve_spy(uint64_t edge) {
  SpySlave& slave = spy_slave;
  uint32_t addr = top->spy_addr;
  if (slave.ack_edge >= edge) check("spy request while one is outstanding", 0, 1);
  if (slave.last_req_edge + 1 == edge) check("spy request longer than one cycle", 0, 1);
  slave.last_req_edge = edge;
  slave.last_addr = addr;
  slave.last_strb = top->spy_strb;
  slave.last_we = top->spy_we;
  slave.ack_err = spy_refuses(addr);
  slave.ack_data = 0;
  if (slave.ack_err) {
    slave.refused++;
    slave.ack_data = spy_error_data(addr);
  } else if (top->spy_we) {
    uint32_t old = slave.memory.count(addr) ? slave.memory[addr] : ~addr;
    slave.memory[addr] = merge(old, top->spy_wdata, top->spy_strb);
    slave.writes++;
  } else {
    slave.ack_data = slave.memory.count(addr) ? slave.memory[addr] : ~addr;
    slave.reads++;
  }
  slave.ack_edge = edge + spy_delay;
}

void tick() {
  uint64_t edge = cycle + 1;
  apply_upsets();
  drive_env(edge);
  bool spy_req = top->spy_req;

  // The event schedule swaps at the edge the orbit reaches the armed one
  bool ctl_swap_now = top->arm_pending && adv_now(edge) && env_orbit + 1u == top->arm_orbit;

  bool cal_req = top->cal_req;
  bool jet_req = top->jet_req;
  uint32_t cal_key = (top->cal_row << 4) | top->cal_word;
  uint32_t jet_key = (top->jet_row << 4) | top->jet_word;
  bool cal_we = top->cal_we;
  bool jet_we = top->jet_we;
  uint32_t cal_wdata = top->cal_wdata;
  uint32_t jet_wdata = top->jet_wdata;
  // The outputs are flops, so they are low from the first edge with rst_n low
  if (!in_rst_n && reset_edge_seen) {
    check("pready in reset", 0, top->pready);
    check("pslverr in reset", 0, top->pslverr);
    check("irq in reset", 0, top->irq);
    check("spy request in reset", 0, top->spy_req);
    check("calibration request in reset", 0, top->cal_req);
    check("jet request in reset", 0, top->jet_req);
  }
  reset_edge_seen = !in_rst_n;

  if (in_rst_n) {
    model_edge(edge);
  } else {
    model.reset();
    counted.assign(1, Pulses());
    expect_soft_rst = false;
    soft_rst_due = false;
    cnt_clear_due = false;
    cal_slave.ack_edge = 0;
    jet_slave.ack_edge = 0;
    spy_slave.ack_edge = 0;
  }
  completion.valid = false;

  top->clk = 1;
  top->eval();
  Verilated::timeInc(5);
  top->clk = 0;
  top->eval();
  Verilated::timeInc(5);
  cycle = edge;

  if (in_rst_n) {
    serve_ram(cal_slave, cal_req, cal_we, cal_key, cal_wdata, edge);
    serve_ram(jet_slave, jet_req, jet_we, jet_key, jet_wdata, edge);
    if (spy_req) serve_spy(edge);
  }
  seen_orbit = env_orbit;
  seen_bunch = env_bunch;
  seen_synced = env_synced;
  seen_lane_locked = env_lane_locked;
  ctl_swap = in_rst_n && ctl_swap_now;
  if (adv_now(edge)) env_orbit++;
  pulse = Pulses();
  if (in_rst_n) {
    drive_env(edge + 1);
    compare_config();
  }
}

// APB transfer: setup, then access until pready
struct Response {
  uint32_t data = 0;
  bool err = false;
  int waits = 0;
};

Response apb(bool write, uint32_t addr, uint32_t data = 0, uint32_t strb = 0xFu) {
  Response r;
  top->psel = 1;
  top->penable = 0;
  top->paddr = addr;
  top->pwrite = write;
  top->pwdata = data;
  top->pstrb = write ? strb : 0u;
  top->pprot = rand_below(8);
  setup_model = model;
  setup_model.swapping = model_swaps(model, cycle + 1);
  tick();
  top->penable = 1;
  for (;;) {
    drive_env(cycle + 1);
    if (top->pready) {
      r.data = top->prdata;
      r.err = top->pslverr;
      completion = {true, write, addr, data, write ? strb : 0u, false};
      if (spy_page(addr)) {
        check("spy pslverr", spy_refuses(addr), r.err);
        if (!write) {
          uint32_t stored = spy_slave.memory.count(addr) ? spy_slave.memory[addr] : ~addr;
          check("spy prdata, zero when refused", spy_refuses(addr) ? 0u : stored, r.data);
        }
        check("spy wait states", spy_delay + 1, r.waits);
        check("spy request address", addr, spy_slave.last_addr);
        check("spy request direction", write, spy_slave.last_we);
        check("spy request strobes", write ? strb : 0u, spy_slave.last_strb);
      } else if (ram_page(addr)) {
        bool locked = setup_model.lock != Lock::kOpen || setup_model.swapping;
        bool err = !(cal_window(addr) || jet_window(addr)) || locked || (write && strb != 0xFu);
        check("window pslverr", err, r.err);
        if (err) check("window error wait states", 0, r.waits);
        completion.err = err;
      } else {
        Expect e = model_register(setup_model, write, addr, data, write ? strb : 0u);
        check("pslverr", e.err, r.err);
        if (!write && !e.err) check("prdata", e.data, r.data);
        check("register wait states", 0, r.waits);
        completion.err = e.err;
      }
      tick();
      break;
    }
    tick();
    if (++r.waits > (spy_page(addr) ? spy_delay + 1 : kBankDelay + 2)) {
      check("pready in time", 1, 0);
      break;
    }
  }
  top->psel = 0;
  top->penable = 0;
  accesses++;
  return r;
}

uint32_t read_reg(uint32_t addr) { return apb(false, addr).data; }

// Set up a write and leave it for the caller to complete
void begin_write(uint32_t addr, uint32_t data) {
  top->psel = 1;
  top->penable = 0;
  top->paddr = addr;
  top->pwrite = 1;
  top->pwdata = data;
  top->pstrb = 0xFu;
}

// Complete a set-up write that must be answered at once and refused
void refuse_write(const char* what, uint32_t addr, uint32_t data) {
  top->penable = 1;
  drive_env(cycle + 1);
  check("idle write answered at once", 1, top->pready);
  check(what, 1, top->pslverr);
  completion = {true, true, addr, data, 0xFu, true};
  tick();
  top->psel = 0;
  top->penable = 0;
}

void idle(int n) {
  for (int i = 0; i < n; i++) tick();
}

void reset_block(int n) {
  in_rst_n = false;
  idle(n);
  in_rst_n = true;
}

int phase_errors = 0;

void phase(const char* name) {
  std::printf("[csr] %s\n", name);
  std::fflush(stdout);
  phase_errors = errors;
}

void phase_end() {
  std::printf("[csr]   %s (%d accesses so far)\n", errors == phase_errors ? "ok" : "FAILED",
              accesses);
}

std::vector<uint32_t> all_register_addresses() {
  std::vector<uint32_t> list;
  for (uint32_t a = 0; a <= TCJ_CNT_TMR; a += 4) list.push_back(a);
  for (int l = 0; l < n_lanes; l++) list.push_back(TCJ_LANE_CNT(l));
  for (int w = 0; w < kThrWords; w++) {
    list.push_back(TCJ_THR_IDLE + 4 * w);
    list.push_back(TCJ_THR_LIVE + 4 * w);
  }
  return list;
}

// Arm for an orbit, expecting acceptance
void arm_for(uint32_t orbit) {
  Response r = apb(true, TCJ_ARM, orbit);
  check("ARM accepted", 0, r.err);
}

// Schedule the next orbit advance a number of edges ahead
uint64_t advance_in(int edges) {
  uint64_t edge = cycle + edges;
  advance_edges.insert(edge);
  return edge;
}

// Register access whose status inputs move between the setup and the access edge
Response apb_status_moves(bool write, uint32_t addr, uint32_t data, int orbit_step) {
  Response r;
  top->psel = 1;
  top->penable = 0;
  top->paddr = addr;
  top->pwrite = write;
  top->pwdata = data;
  top->pstrb = write ? 0xFu : 0u;
  setup_model = model;
  setup_model.swapping = model_swaps(model, cycle + 1);
  tick();
  top->penable = 1;
  env_orbit += static_cast<uint32_t>(orbit_step);
  env_bunch = (env_bunch + 7) % 3564;
  env_synced = !env_synced;
  env_lane_locked ^= lane_mask;
  advance_edges.insert(cycle);
  drive_env(cycle + 1);
  check("register answer with moving status", 1, top->pready);
  r.data = top->prdata;
  r.err = top->pslverr;
  Expect e = model_register(setup_model, write, addr, data, write ? 0xFu : 0u);
  check("pslverr from the status sampled at the setup edge", e.err, r.err);
  if (!write && !e.err) check("prdata from the status sampled at the setup edge", e.data, r.data);
  completion = {true, write, addr, data, write ? 0xFu : 0u, e.err};
  tick();
  top->psel = 0;
  top->penable = 0;
  accesses++;
  return r;
}

// Arm two orbits ahead, then advance once, so the next advance swaps
void arm_next() {
  arm_for(env_orbit + 2);
  advance_in(1);
  idle(2);
}

// Run a swap and the refill of the first event on the new bank
void swap_and_refill(bool cal_first) {
  advance_in(3);
  idle(4);
  check("swapped", TCJ_STATUS_IDLE_LOCKED, read_reg(TCJ_STATUS) & 0x6u);
  if (cal_first) {
    pulse.cal_refill_done = true;
    idle(3);
    pulse.jet_refill_done = true;
  } else {
    pulse.jet_refill_done = true;
    idle(3);
    pulse.cal_refill_done = true;
  }
  idle(5);
}

// End the refill of the new bank in one cycle, and check that the lock opens
void finish_refill(const char* what) {
  pulse.cal_refill_done = true;
  pulse.jet_refill_done = true;
  pulse.frame_done = true;
  pulse.frame_done_bank = model.live;
  idle(2);
  check(what, 0, read_reg(TCJ_STATUS) & 0x6u);
}

void check_live_thresholds(const std::array<uint32_t, kThrWords>& written) {
  for (int w = 0; w < kThrWords; w++) {
    check("written thresholds live", written[w], read_reg(TCJ_THR_LIVE + 4 * w));
  }
}

void random_thresholds_to_idle() {
  for (int w = 0; w < kThrWords; w++) {
    Response r = apb(true, TCJ_THR_IDLE + 4 * w, rng(), rand_below(16));
    check("idle threshold write", 0, r.err);
  }
}

// Check that the bank lock copies agree on an open lock
void check_lock_open(const Copies& lock, const char* what) {
  check("lock copies agree", 1, copies_agree(lock));
  check(what, 0, copy_bit(lock, 0, kLockArmed) || copy_bit(lock, 0, kLockRefill) || copy_bit(lock, 0, kLockCancel));
}

// Write random thresholds to the idle bank and arm them, returning what was written
std::array<uint32_t, kThrWords> arm_random_update() {
  random_thresholds_to_idle();
  std::array<uint32_t, kThrWords> written = model.thr[model.live ^ 1];
  arm_next();
  return written;
}

// Register word and bit of a packed threshold bit, from the specification's layout
std::pair<int, int> thr_field_bit(int bit) {
  if (bit < 8) return {7, 16 + bit};
  if (bit < 24) return {7, bit - 8};
  if (bit < 40) return {6, bit - 24};
  if (bit < 48) return {5, 16 + bit - 40};
  if (bit < 64) return {5, bit - 48};
  if (bit == 64) return {4, 8};
  if (bit < 68) return {4, bit - 65};
  if (bit < 84) return {3, bit - 68};
  if (bit < 100) return {2, bit - 84};
  if (bit < 116) return {1, bit - 100};
  return {0, bit - 116};
}

// Upset bits of one copy now, between two edges, and mark the cycle for the count
void upset_now(Copies& r, int copy, const std::vector<int>& bits) {
  for (int bit : bits) flip_bit(r, copy, bit);
  top->eval();
  pulse.copy_upset = true;
}

std::vector<int> distinct_bits(int width, int n) {
  std::vector<int> bits;
  while (static_cast<int>(bits.size()) < std::min(n, width)) {
    int bit = rand_below(width);
    if (std::find(bits.begin(), bits.end(), bit) == bits.end()) bits.push_back(bit);
  }
  return bits;
}

// Upset one copy of the bank pointer, bank lock or armed orbit at the swap edge
void swap_with_upset(const char* name, int copy, bool after_swap) {
  std::array<uint32_t, kThrWords> written = arm_random_update();
  uint64_t swap_edge = advance_in(3) + 1;
  int live_before = model.live;
  Copies& r = tmr_reg(name);
  while (cycle + 1 < swap_edge + (after_swap ? 1 : 0)) tick();
  std::vector<int> bits = distinct_bits(r.width, 1 + rand_below(r.width));
  upset_now(r, copy, bits);
  tick();
  check("copies agree after the edge", 1, copies_agree(r));
  check("banks swapped", live_before ^ 1, top->live_bank);
  finish_refill("unlocked after the refill");
  check_live_thresholds(written);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  top = new Vtb_csr_top;
  top->rst_n = 0;
  top->eval();
  n_eta = top->build_n_eta;
  n_phi = top->build_n_phi;
  jet_win = top->build_jet_win;
  n_jet = top->build_n_jet;
  n_lanes = n_phi / 4;
  lane_mask = n_lanes >= 32 ? 0xFFFFFFFFu : ((1u << n_lanes) - 1u);
  std::printf("[csr] build N_ETA %d, N_PHI %d, JET_WIN %d, N_JET %d, seed 20261221\n", n_eta, n_phi,
              jet_win, n_jet);
  model.reset();
  counted.assign(1, Pulses());
  while ((1 << rot_bits) < n_eta / 2) rot_bits++;
  find_copies();

  phase("reset values of every register, read in the first cycle after reset");
  reset_block(3);
  for (uint32_t addr : all_register_addresses()) apb(false, addr);
  phase_end();

  phase("access types: read-only writes refused, read-write and W1C with byte strobes");
  for (uint32_t addr : all_register_addresses()) {
    if (addr == TCJ_CTRL || addr == TCJ_ARM || addr == TCJ_ARM_CANCEL) continue;
    apb(true, addr, rng(), rand_below(16));
    apb(false, addr);
  }
  apb(true, TCJ_CTRL, TCJ_CTRL_PARITY_TEST);
  apb(false, TCJ_CTRL);
  apb(true, TCJ_CTRL, 0, 0xEu);
  apb(false, TCJ_CTRL);
  apb(true, TCJ_CTRL, 0);
  for (int i = 0; i < 8; i++) {
    pulse.lane_fail = rng() & lane_mask;
    pulse.lane_crc = rng() & lane_mask;
    pulse.cal_parity = true;
    pulse.marker_err = i & 1;
    tick();
  }
  idle(2);
  apb(false, TCJ_LANE_FAIL);
  apb(true, TCJ_LANE_FAIL, 0x0F0F0F0Fu, 0x5u);
  apb(false, TCJ_LANE_FAIL);
  apb(true, TCJ_LANE_CRC, 0xFFFFFFFFu, 0x3u);
  apb(false, TCJ_LANE_CRC);
  apb(false, TCJ_IRQ_STATUS);
  apb(true, TCJ_IRQ_STATUS, TCJ_IRQ_CAL_PARITY);
  apb(false, TCJ_IRQ_STATUS);
  phase_end();

  phase("every PSLVERR case");
  for (uint32_t addr : {0x001u, 0x002u, 0x003u, 0x060u, 0x0FCu, 0x220u, 0x23Cu, 0x260u, 0x800u,
                        0x2FFCu, 0x1001u, 0x2002u}) {
    Response r = apb(rand_below(2), addr, rng());
    check("unmapped or unaligned", 1, r.err);
  }
  check("lane counter past the last lane", 1, apb(false, TCJ_LANE_CNT(n_lanes)).err);
  check("cal window word past the row", 1, apb(false, TCJ_CAL_ROW(0, n_phi / 32 + 8)).err);
  if (n_eta < 64) check("cal window row past N_ETA", 1, apb(true, TCJ_CAL_ROW(n_eta, 0), 1).err);
  check("jet window row past N_ETA", 1, apb(false, TCJ_JET_ROW(n_eta, 0)).err);
  check("window write with partial strobes", 1, apb(true, TCJ_CAL_ROW(1, 0), 7, 0x7u).err);
  check("jet window write with partial strobes", 1, apb(true, TCJ_JET_ROW(1, 0), 7, 0x8u).err);
  check("ORBIT_LENGTH of 0", 1, apb(true, TCJ_ORBIT_LENGTH, 0).err);
  check("ORBIT_LENGTH of 1", 1, apb(true, TCJ_ORBIT_LENGTH, 1).err);
  check("ORBIT_LENGTH of 2", 0, apb(true, TCJ_ORBIT_LENGTH, 2).err);
  check("ORBIT_LENGTH low byte to 1", 1, apb(true, TCJ_ORBIT_LENGTH, 0x1u, 0x1u).err);
  check("ORBIT_LENGTH of 3564", 0, apb(true, TCJ_ORBIT_LENGTH, 3564).err);
  check("SLOT of N_ETA/2", 1, apb(true, TCJ_SLOT, n_eta / 2).err);
  check("SLOT with an upper byte", 1, apb(true, TCJ_SLOT, 0x100u).err);
  check("SLOT of N_ETA/2 - 1", 0, apb(true, TCJ_SLOT, n_eta / 2 - 1).err);
  env_orbit = 1000;
  check("ARM for a past orbit", 1, apb(true, TCJ_ARM, 999).err);
  check("ARM for the current orbit", 1, apb(true, TCJ_ARM, 1000).err);
  check("ARM for the next orbit", 1, apb(true, TCJ_ARM, 1001).err);
  check("ARM half an orbit range behind", 1, apb(true, TCJ_ARM, 1000u + 0x80000000u).err);

  // The counter sampled at the setup edge decides, with an advance at either edge
  advance_in(2);
  check("ARM for the orbit starting at its completing edge", 1, apb(true, TCJ_ARM, 1001).err);
  check("orbit advanced", 1001, env_orbit);
  advance_in(1);
  check("ARM one orbit past the one starting at its setup edge", 1, apb(true, TCJ_ARM, 1002).err);
  advance_in(2);
  check("ARM two orbits past the counter at its setup edge", 0, apb(true, TCJ_ARM, 1004).err);
  check("ARM while locked", 1, apb(true, TCJ_ARM, 5000).err);
  check("idle threshold write while locked", 1, apb(true, TCJ_THR_IDLE, 1).err);
  check("cal window read while locked", 1, apb(false, TCJ_CAL_ROW(0, 0)).err);
  check("jet window write while locked", 1, apb(true, TCJ_JET_ROW(0, 0), 1).err);
  check("live threshold read while locked", 0, apb(false, TCJ_THR_LIVE).err);
  check("cancel", 0, apb(true, TCJ_ARM_CANCEL, 1).err);
  check("a read set up one edge after the cancel still locked", 0x4u, read_reg(TCJ_STATUS) & 0x6u);
  check("unlocked after cancel", 0, read_reg(TCJ_STATUS) & 0x6u);
  check("idle threshold write after cancel", 0, apb(true, TCJ_THR_IDLE + 4, 77).err);
  phase_end();

  phase("status moving in the access phase reaches no answer of that access");
  for (uint32_t addr : {TCJ_BUNCH, TCJ_ORBIT, TCJ_STATUS, TCJ_LANE_LOCKED}) {
    apb_status_moves(false, addr, 0, 1);
  }
  env_orbit = 2000;
  idle(2);
  check("ARM two ahead of the sampled orbit, one ahead of the live one", 0,
        apb_status_moves(true, TCJ_ARM, 2002, 1).err);
  apb(true, TCJ_ARM_CANCEL, 1);
  idle(2);
  check("ARM one ahead of the sampled orbit, two ahead of the live one", 1,
        apb_status_moves(true, TCJ_ARM, 2002, -1).err);
  check("no arm from the refused write", 0, read_reg(TCJ_STATUS) & 0x6u);
  phase_end();

  phase("RAM windows: data through to the RAM owners, five wait states");
  for (int i = 0; i < 18; i++) {
    uint32_t row = rand_below(n_eta);
    uint32_t cal_addr = TCJ_CAL_ROW(row, rand_below(n_phi / 32 + 8));
    uint32_t jet_addr = TCJ_JET_ROW(row, rand_below(8));
    uint32_t value = rng();
    Response w = apb(true, cal_addr, value);
    check("cal window write", 0, w.err);
    check("cal window write waits", kBankDelay + 1, w.waits);
    Response r = apb(false, cal_addr);
    check("cal window read", value, r.data);
    check("cal window read waits", kBankDelay + 1, r.waits);
    apb(true, jet_addr, value ^ 0x5555u);
    r = apb(false, jet_addr);
    check("jet window read", value ^ 0x5555u, r.data);
    check("jet window read waits", kBankDelay + 1, r.waits);
    check("window ack not answered from the other RAM", 0, r.err);
  }
  check("cal slave writes", 18, cal_slave.writes);
  check("jet slave reads", 18, jet_slave.reads);
  phase_end();

  phase("spy pages: one request per access, wait states until ack, PSLVERR from the spy");
  int spy_reads = spy_slave.reads;
  int spy_writes = spy_slave.writes;
  int spy_refused = spy_slave.refused;
  for (int delay : {1, 2, 5, 3}) {
    spy_delay = delay;
    for (int i = 0; i < 8; i++) {
      uint32_t addr = TCJ_SPY_BASE + (rand_below(0x3400) << 2);
      if (i == 0) addr = TCJ_SPY_BASE;
      if (i == 1) addr = 0xFFFCu;
      uint32_t value = rng();
      uint32_t strb = i < 4 ? 0xFu : rand_below(16);
      Response w = apb(true, addr & ~2u, value, strb);
      check("spy write accepted", 0, w.err);
      Response r = apb(false, addr & ~2u);
      check("spy read back", merge(~(addr & ~2u), value, strb), r.data);
      Response e = apb(rand_below(2), addr | 2u, value);
      check("spy refusal", 1, e.err);
    }
  }
  check("spy writes forwarded", 32, spy_slave.writes - spy_writes);
  check("spy reads forwarded", 32, spy_slave.reads - spy_reads);
  check("spy refusals forwarded", 32, spy_slave.refused - spy_refused);
  check("unaligned spy address forwarded", 0, apb(false, TCJ_SPY_BASE + 0x11u).err);
  spy_delay = 1;

  // Spy pages stay open while the idle bank is locked
  arm_for(env_orbit + 5);
  check("spy write while locked", 0, apb(true, TCJ_SPY_BASE + 0x40u, 0xA5A5u).err);
  check("spy read while locked", 0xA5A5u, apb(false, TCJ_SPY_BASE + 0x40u).data);
  apb(true, TCJ_ARM_CANCEL, 1);

  // Spy events and the copy mismatch reach IRQ_STATUS and CNT_TMR
  apb(true, TCJ_IRQ_STATUS, 0x7FFu);
  apb(true, TCJ_IRQ_ENABLE, TCJ_IRQ_SPY_FROZEN);
  check("IRQ_ENABLE holds the spy bits", TCJ_IRQ_SPY_FROZEN, read_reg(TCJ_IRQ_ENABLE));
  pulse.spy_frozen = true;
  idle(3);
  check("frozen event sets SPY_FROZEN", TCJ_IRQ_SPY_FROZEN, read_reg(TCJ_IRQ_STATUS));
  check("irq from SPY_FROZEN", 1, top->irq);
  pulse.play_done = true;
  idle(3);
  check("playback end sets PLAY_DONE", TCJ_IRQ_SPY_FROZEN | TCJ_IRQ_PLAY_DONE,
        read_reg(TCJ_IRQ_STATUS));
  apb(true, TCJ_IRQ_STATUS, TCJ_IRQ_SPY_FROZEN);
  check("irq off with PLAY_DONE masked", 0, top->irq);
  uint32_t tmr_before = read_reg(TCJ_CNT_TMR);
  for (int i = 0; i < 5; i++) {
    pulse.tmr_mismatch = true;
    tick();
  }
  idle(3);
  check("spy copy mismatch counted per cycle", tmr_before + 5, read_reg(TCJ_CNT_TMR));
  check("spy copy mismatch sets TMR", TCJ_IRQ_TMR | TCJ_IRQ_PLAY_DONE, read_reg(TCJ_IRQ_STATUS));
  apb(true, TCJ_IRQ_STATUS, 0x7FFu);
  apb(true, TCJ_IRQ_ENABLE, 0);
  phase_end();

  phase("armed swap, lock through drain and refill, threshold copy, interrupts");
  apb(true, TCJ_IRQ_ENABLE, TCJ_IRQ_SWAP | TCJ_IRQ_UNLOCK);
  apb(true, TCJ_IRQ_STATUS, 0xFFu);
  random_thresholds_to_idle();
  arm_for(env_orbit + 2);
  check("armed status", TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED,
        read_reg(TCJ_STATUS) & 0x6u);
  advance_in(4);
  idle(6);
  check("still armed one orbit early", TCJ_STATUS_ARM_PENDING, read_reg(TCJ_STATUS) & 0x2u);
  int live_before = model.live;
  advance_in(5);
  idle(4);
  check("no swap before the armed orbit", live_before, top->live_bank);
  idle(2);
  check("swap at the armed orbit", live_before ^ 1, top->live_bank);
  apb(true, TCJ_ARM_CANCEL, 1);
  check("lock kept after a late cancel", TCJ_STATUS_IDLE_LOCKED, read_reg(TCJ_STATUS) & 0x6u);
  check("idle write refused while refilling", 1, apb(true, TCJ_THR_IDLE, 3).err);
  check("irq after swap", 1, top->irq);
  apb(true, TCJ_IRQ_STATUS, TCJ_IRQ_SWAP);

  // A frame of an old-bank event does not end the lock
  pulse.frame_done = true;
  pulse.frame_done_bank = model.live ^ 1;
  idle(2);
  pulse.cal_refill_done = true;
  idle(2);
  pulse.frame_done = true;
  pulse.frame_done_bank = model.live;
  idle(2);
  check("lock held without the jet refill", TCJ_STATUS_IDLE_LOCKED, read_reg(TCJ_STATUS) & 0x4u);
  pulse.jet_refill_done = true;
  idle(3);
  check("lock held until the frame", TCJ_STATUS_IDLE_LOCKED, read_reg(TCJ_STATUS) & 0x4u);

  // The write is checked at its setup edge, so an access set up at the unlock
  // edge, which completes one edge after it, is still refused
  begin_write(TCJ_THR_IDLE + 8, 0x1234);
  pulse.frame_done = true;
  pulse.frame_done_bank = model.live;
  tick();
  top->penable = 1;
  drive_env(cycle + 1);
  check("lock open after the unlock edge", 0, top->arm_pending || top->refill_req);
  check("access set up at the unlock edge answered", 1, top->pready);
  check("access set up at the unlock edge refused", 1, top->pslverr);
  completion = {true, true, TCJ_THR_IDLE + 8, 0x1234, 0xF, true};
  tick();
  top->psel = 0;
  top->penable = 0;
  check("unlocked", 0, read_reg(TCJ_STATUS) & 0x6u);
  for (int w = 0; w < kThrWords; w++) {
    check("threshold copy", model.thr[model.live][w], read_reg(TCJ_THR_IDLE + 4 * w));
  }
  check("unlock interrupt", TCJ_IRQ_UNLOCK, read_reg(TCJ_IRQ_STATUS) & TCJ_IRQ_UNLOCK);
  apb(true, TCJ_IRQ_STATUS, 0xFFu);
  check("irq cleared", 0, top->irq);
  phase_end();

  phase("a second armed update builds on the first");
  apb(true, TCJ_THR_IDLE + 4 * 3, 0xABCDu);
  arm_next();
  swap_and_refill(false);
  pulse.frame_done = true;
  pulse.frame_done_bank = model.live;
  idle(2);
  check("second unlock", 0, read_reg(TCJ_STATUS) & 0x6u);
  check("second update live", 0xABCDu, read_reg(TCJ_THR_LIVE + 4 * 3));
  check("first update kept", model.thr[model.live][0], read_reg(TCJ_THR_LIVE));
  phase_end();

  phase("cancel meeting the swap edge loses, one edge earlier it wins");
  apb(true, TCJ_IRQ_STATUS, 0xFFu);
  arm_next();
  advance_in(2);
  int live_at_cancel = model.live;
  check("cancel at the swap edge", 0, apb(true, TCJ_ARM_CANCEL, 1).err);
  idle(1);
  check("swap taken", live_at_cancel ^ 1, top->live_bank);
  check("no unlock interrupt from the lost cancel", TCJ_IRQ_SWAP, read_reg(TCJ_IRQ_STATUS));
  check("locked for the refill", TCJ_STATUS_IDLE_LOCKED, read_reg(TCJ_STATUS) & 0x6u);
  finish_refill("unlocked");
  arm_next();
  advance_in(3);
  live_at_cancel = model.live;
  apb(true, TCJ_ARM_CANCEL, 1);
  idle(2);
  check("cancel one edge before the swap", live_at_cancel, top->live_bank);
  check("no lock after the cancel", 0, read_reg(TCJ_STATUS) & 0x6u);
  phase_end();

  phase("soft reset: one-cycle pulse, configuration kept, refill restarts");
  apb(true, TCJ_ORBIT_LENGTH, 100);
  apb(true, TCJ_SLOT, 3);
  apb(true, TCJ_CTRL, TCJ_CTRL_PARITY_TEST);
  arm_next();
  swap_and_refill(true);
  apb(true, TCJ_CTRL, TCJ_CTRL_SOFT_RESET | TCJ_CTRL_PARITY_TEST);
  check("soft reset pulse at the next edge", 1, top->soft_rst);
  apb(false, TCJ_STATUS);
  apb(false, TCJ_ORBIT_LENGTH);
  apb(false, TCJ_SLOT);
  apb(false, TCJ_CTRL);
  pulse.frame_done = true;
  pulse.frame_done_bank = model.live;
  idle(2);
  check("refill forgotten at the soft reset", TCJ_STATUS_IDLE_LOCKED, read_reg(TCJ_STATUS) & 0x4u);
  pulse.cal_refill_done = true;
  pulse.jet_refill_done = true;
  idle(2);
  pulse.frame_done = true;
  pulse.frame_done_bank = model.live;
  idle(2);
  check("unlocked after the restarted refill", 0, read_reg(TCJ_STATUS) & 0x4u);
  phase_end();

  phase("counters: lane counts, carry into the upper half, 16-bit saturation, CNT_CLEAR");
  apb(true, TCJ_IRQ_ENABLE, 0x7FFu);
  for (int i = 0; i < 70000; i++) {
    pulse.cal_parity = true;
    pulse.lane_fail = (i < 65600) ? 1u : (rng() & lane_mask);
    pulse.frame_sent = (i % 3) == 0;
    pulse.slot_drop = (i % 7) == 0;
    pulse.jet_parity = (i % 5) == 0;
    pulse.tmr_mismatch = (i % 11) == 0;
    tick();
  }
  idle(2);
  for (uint32_t addr : kCounterAddr) apb(false, addr);
  apb(false, TCJ_LANE_CNT(0));
  apb(false, TCJ_LANE_CNT(n_lanes - 1));
  check("lane 0 failures saturated", 0xFFFFu, read_reg(TCJ_LANE_CNT(0)) & 0xFFFFu);
  check("irq with every cause", 1, top->irq);
  apb(true, TCJ_CTRL, TCJ_CTRL_CNT_CLEAR);
  for (uint32_t addr : kCounterAddr) apb(false, addr);
  apb(false, TCJ_LANE_CNT(0));
  phase_end();

  phase("rst_n in mid-access, then accesses in the first cycle after reset");
  apb(true, TCJ_CTRL, TCJ_CTRL_PARITY_TEST);
  top->psel = 1;
  top->penable = 0;
  top->paddr = TCJ_CAL_ROW(2, 1);
  top->pwrite = 0;
  top->pstrb = 0;
  tick();
  top->penable = 1;
  tick();
  in_rst_n = false;
  tick();
  tick();
  top->psel = 0;
  top->penable = 0;
  tick();
  in_rst_n = true;
  for (uint32_t addr : all_register_addresses()) apb(false, addr);
  reset_block(2);
  check("window write in the first cycle after reset", 0,
        apb(true, TCJ_JET_ROW(3, 2), 0x77u).err);
  reset_block(1);
  check("register write in the first cycle after reset", 0, apb(true, TCJ_IRQ_ENABLE, 1).err);
  phase_end();

  phase("rst_n while a spy access waits, then a spy access in the first cycle after reset");
  spy_delay = 6;
  top->psel = 1;
  top->penable = 0;
  top->paddr = TCJ_SPY_BASE + 0x100u;
  top->pwrite = 1;
  top->pwdata = 0x1234u;
  top->pstrb = 0xFu;
  tick();
  top->penable = 1;
  tick();
  check("spy request taken", cycle, spy_slave.last_req_edge);
  tick();
  check("no pready while the spy waits", 0, top->pready);
  in_rst_n = false;
  tick();
  top->psel = 0;
  top->penable = 0;
  tick();
  in_rst_n = true;
  spy_delay = 2;
  uint64_t reset_end = cycle;
  check("spy read in the first cycle after reset", 0, apb(false, TCJ_SPY_BASE + 0x104u).err);
  check("its request at the first access edge", reset_end + 2, spy_slave.last_req_edge);
  reset_block(1);
  spy_delay = 1;
  check("spy write in the first cycle after reset", 0,
        apb(true, TCJ_SPY_BASE + 0x108u, 0x5678u, 0x3u).err);
  check("spy read after it", merge(~(TCJ_SPY_BASE + 0x108u), 0x5678u, 0x3u),
        apb(false, TCJ_SPY_BASE + 0x108u).data);
  phase_end();

  phase("soft reset, then an access in the first cycle after it");
  apb(true, TCJ_CTRL, TCJ_CTRL_SOFT_RESET);
  apb(true, TCJ_THR_IDLE, 0x55u);
  apb(false, TCJ_THR_IDLE);
  apb(true, TCJ_CTRL, TCJ_CTRL_SOFT_RESET);
  check("window write after soft reset", 0, apb(true, TCJ_CAL_ROW(4, 0), 0x99u).err);
  check("window read after soft reset", 0x99u, apb(false, TCJ_CAL_ROW(4, 0)).data);
  phase_end();

  phase("one copy upset in every triplicated register: voted away, corrected, counted once");
  apb(true, TCJ_IRQ_STATUS, 0x7FFu);
  apb(true, TCJ_IRQ_ENABLE, TCJ_IRQ_TMR);
  arm_for(env_orbit + 1000);
  for (int state = 0; state < 2; state++) {
    for (Copies& r : tmr_regs) {
      for (int copy = 0; copy < 3; copy++) {
        std::vector<int> bits = distinct_bits(r.width, 1 + rand_below(4));
        std::vector<bool> before;
        for (int bit = 0; bit < r.width; bit++) before.push_back(copy_bit(r, copy, bit));
        uint64_t count_before = model.counter[7];
        upset_now(r, copy, bits);
        check("upset copy differs", 0, copies_agree(r));
        compare_config();
        check("pslverr unaffected", 0, apb(false, TCJ_CNT_TMR).err);
        check("copies agree one edge after the upset", 1, copies_agree(r));
        bool restored = true;
        for (int bit = 0; bit < r.width; bit++) restored &= copy_bit(r, copy, bit) == before[bit];
        check("upset copy back to its old value", 1, restored);
        check("CNT_TMR one edge later", count_before + 1, read_reg(TCJ_CNT_TMR));
        check("irq from TMR", 1, top->irq);
        apb(true, TCJ_IRQ_STATUS, TCJ_IRQ_TMR);
      }
    }
    if (state == 0) apb(true, TCJ_ARM_CANCEL, 1);
  }
  for (uint32_t addr : all_register_addresses()) apb(false, addr);
  phase_end();

  phase("different bits in different copies, several registers and the spy in one cycle");
  for (Copies& r : tmr_regs) {
    if (r.width < 3) continue;
    uint64_t count_before = model.counter[7];
    std::vector<int> bits = distinct_bits(r.width, 3);
    for (int copy = 0; copy < 3; copy++) flip_bit(r, copy, bits[copy]);
    upset_now(r, 0, {});
    compare_config();
    tick();
    check("three copies corrected at one edge", 1, copies_agree(r));
    idle(2);
    check("counted as one cycle", count_before + 1, read_reg(TCJ_CNT_TMR));
  }
  uint64_t count_before = model.counter[7];
  for (Copies& r : tmr_regs) flip_bit(r, rand_below(3), rand_below(r.width));
  upset_now(tmr_regs[0], 0, {});
  tick();
  for (Copies& r : tmr_regs) check("every register corrected", 1, copies_agree(r));
  // The spy registers its compare, so its upset in the same cycle shows one edge later
  pulse.tmr_mismatch = true;
  idle(2);
  check("one count for the cycle", count_before + 1, read_reg(TCJ_CNT_TMR));
  for (int i = 0; i < 4; i++) {
    upset_now(tmr_reg("ORBIT_LENGTH"), i % 3, {i});
    tick();
  }
  idle(2);
  check("upsets in four cycles count four", count_before + 5, read_reg(TCJ_CNT_TMR));
  for (uint32_t addr : all_register_addresses()) apb(false, addr);
  phase_end();

  phase("the same bit upset in two copies: the upset wins");
  {
    Copies& orbit_length = tmr_reg("ORBIT_LENGTH");
    count_before = model.counter[7];
    flip_bit(orbit_length, 0, 11);
    upset_now(orbit_length, 2, {11});
    model.orbit_length ^= 1u << 11;
    tick();
    check("third copy takes the upset", 1, copies_agree(orbit_length));
    check("ORBIT_LENGTH reads the upset value", model.orbit_length, read_reg(TCJ_ORBIT_LENGTH));
    check("counted", count_before + 1, read_reg(TCJ_CNT_TMR));

    Copies& enable = tmr_reg("IRQ_ENABLE");
    apb(true, TCJ_IRQ_STATUS, 0x7FFu);
    apb(true, TCJ_IRQ_ENABLE, 0);
    pulse.marker_err = true;
    idle(3);
    check("no irq before the upset", 0, top->irq);
    flip_bit(enable, 1, 4);
    upset_now(enable, 2, {4});
    model.irq_enable ^= TCJ_IRQ_MARKER;
    tick();
    check("irq from the upset enable bit", 1, top->irq);
    check("IRQ_ENABLE reads the upset value", TCJ_IRQ_MARKER, read_reg(TCJ_IRQ_ENABLE));
    apb(true, TCJ_IRQ_ENABLE, 0);

    int idle_bank = model.live ^ 1;
    Copies& idle_thr = tmr_reg(idle_bank ? "thresholds bank 1" : "thresholds bank 0");
    for (int bit : {3, 64, 70, 131}) {
      flip_bit(idle_thr, 0, bit);
      upset_now(idle_thr, 1, {bit});
      auto [word, field_bit] = thr_field_bit(bit);
      model.thr[idle_bank][word] ^= 1u << field_bit;
      tick();
      check("idle threshold reads the upset value", model.thr[idle_bank][word],
            read_reg(TCJ_THR_IDLE + 4 * word));
    }

    Copies& live = tmr_reg("LIVE_BANK");
    flip_bit(live, 0, 0);
    upset_now(live, 1, {0});
    model.live ^= 1;
    tick();
    check("bank pointer takes the upset", 1, copies_agree(live));
    apb(false, TCJ_STATUS);
    for (int w = 0; w < kThrWords; w++) {
      apb(false, TCJ_THR_LIVE + 4 * w);
      apb(false, TCJ_THR_IDLE + 4 * w);
    }
  }
  phase_end();

  phase("lock CANCEL from a double upset: a cancel in progress, open at the next edge with UNLOCK");
  {
    Copies& lock = tmr_reg("bank lock");
    check("lock open before", 0, read_reg(TCJ_STATUS) & 0x6u);
    uint32_t irq_before = model.irq_status;
    begin_write(TCJ_THR_IDLE + 8, 0x4321u);
    flip_bit(lock, 0, kLockCancel);
    upset_now(lock, 1, {kLockCancel});
    model.lock = Lock::kCancel;
    drive_env(cycle + 1);
    check("no arm pending while cancelling", 0, top->arm_pending);
    check("no refill while cancelling", 0, top->refill_req);
    tick();
    check_lock_open(lock, "lock open at the next edge");
    refuse_write("idle write set up while cancelling refused", TCJ_THR_IDLE + 8, 0x4321u);
    check("lock open in STATUS", 0, read_reg(TCJ_STATUS) & 0x6u);
    check("refused write not stored", model.thr[model.live ^ 1][2], read_reg(TCJ_THR_IDLE + 8));
    check("UNLOCK as after a cancel", TCJ_IRQ_UNLOCK, read_reg(TCJ_IRQ_STATUS) & TCJ_IRQ_UNLOCK);
    apb(true, TCJ_IRQ_STATUS, TCJ_IRQ_UNLOCK & ~irq_before);
  }
  phase_end();

  phase("unused lock codes from a double upset while armed: handled as a cancel, open at the next edge with UNLOCK");
  for (int extra : {kLockRefill, kLockCancel}) {
    Copies& lock = tmr_reg("bank lock");
    arm_for(env_orbit + 2);
    check("armed before the upset", TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED, read_reg(TCJ_STATUS) & 0x6u);
    uint32_t irq_before = model.irq_status;
    flip_bit(lock, 0, extra);
    upset_now(lock, 1, {extra});
    std::printf("[csr]   lock code %d voted\n", 1 | (1 << extra));

    // The model takes every unused code as the cancel code, with the armed bit for this cycle
    model.lock = Lock::kCancel;
    model.armed_bit_voted = true;
    drive_env(cycle + 1);
    check("arm_pending still the voted armed bit", 1, top->arm_pending);
    check("no refill request from the lock code", 0, top->refill_req);
    tick();
    check_lock_open(lock, "lock open at the next edge");
    check("lock open in STATUS", 0, read_reg(TCJ_STATUS) & 0x6u);
    check("UNLOCK as after a cancel", TCJ_IRQ_UNLOCK, read_reg(TCJ_IRQ_STATUS) & TCJ_IRQ_UNLOCK);
    apb(true, TCJ_IRQ_STATUS, TCJ_IRQ_UNLOCK & ~irq_before);
  }
  phase_end();

  phase("lock code 5 before the swap edge: the registers take the swap the event schedule took");
  {
    Copies& lock = tmr_reg("bank lock");
    std::array<uint32_t, kThrWords> written = arm_random_update();
    uint64_t advance_edge = advance_in(3);
    int live_before = model.live;
    uint32_t irq_before = model.irq_status;
    while (cycle + 1 < advance_edge) tick();
    flip_bit(lock, 0, kLockCancel);
    upset_now(lock, 1, {kLockCancel});
    std::printf("[csr]   lock code 5 voted before the advance at edge %llu\n",
                static_cast<unsigned long long>(advance_edge));
    model.lock = Lock::kCancel;
    model.armed_bit_voted = true;
    drive_env(cycle + 1);
    check("arm_pending reaches the event schedule", 1, top->arm_pending);
    tick();
    check_lock_open(lock, "lock open at the swap edge");

    // An idle write set up in the cycle the registers take the swap is refused
    begin_write(TCJ_THR_IDLE + 8, 0x2468u);
    tick();
    check("banks swapped one edge after the event schedule", live_before ^ 1, top->live_bank);
    check("refill requested", 1, top->refill_req);
    refuse_write("idle write set up in the swap cycle refused", TCJ_THR_IDLE + 8, 0x2468u);
    check("locked for the refill", TCJ_STATUS_IDLE_LOCKED, read_reg(TCJ_STATUS) & 0x6u);
    check("UNLOCK from the code and SWAP from the swap", TCJ_IRQ_UNLOCK | TCJ_IRQ_SWAP,
          read_reg(TCJ_IRQ_STATUS) & (TCJ_IRQ_UNLOCK | TCJ_IRQ_SWAP));

    // The refill ends the lock as usual
    finish_refill("unlocked after the refill");
    check_live_thresholds(written);
    apb(true, TCJ_IRQ_STATUS, (TCJ_IRQ_UNLOCK | TCJ_IRQ_SWAP) & ~irq_before);
  }
  phase_end();

  phase("lock codes during the refill: the refill goes on and the lock takes its code again");
  {
    Copies& lock = tmr_reg("bank lock");
    std::array<uint32_t, kThrWords> written = arm_random_update();
    advance_in(3);
    idle(4);
    check("refilling before the upsets", TCJ_STATUS_IDLE_LOCKED, read_reg(TCJ_STATUS) & 0x6u);
    uint32_t irq_before = model.irq_status;
    for (int bit : {kLockCancel, kLockArmed, kLockRefill}) {
      int code = (1 << kLockRefill) ^ (1 << bit);
      std::printf("[csr]   lock code %d voted\n", code);
      begin_write(TCJ_THR_IDLE + 4, 0x1357u);
      flip_bit(lock, 0, bit);
      upset_now(lock, 2, {bit});
      model.armed_bit_voted = bit == kLockArmed;
      drive_env(cycle + 1);
      check("arm_pending the voted armed bit", bit == kLockArmed, top->arm_pending);
      check("refill request held", 1, top->refill_req);
      tick();
      check("lock copies agree", 1, copies_agree(lock));
      check("refill request held after the edge", 1, top->refill_req);
      check("lock copy refilling", 1, copy_bit(lock, 0, kLockRefill));
      check("lock copy not armed", 0, copy_bit(lock, 0, kLockArmed));
      check("lock copy not cancelling", 0, copy_bit(lock, 0, kLockCancel));
      refuse_write("idle write set up with the code refused", TCJ_THR_IDLE + 4, 0x1357u);
      check("still refilling", TCJ_STATUS_IDLE_LOCKED, read_reg(TCJ_STATUS) & 0x6u);
      check("no UNLOCK from the code", 0, read_reg(TCJ_IRQ_STATUS) & TCJ_IRQ_UNLOCK);
    }

    // The refill ends the lock as usual
    finish_refill("unlocked after the refill");
    check("UNLOCK at the end of the refill", TCJ_IRQ_UNLOCK, read_reg(TCJ_IRQ_STATUS) & TCJ_IRQ_UNLOCK);
    for (int w = 0; w < kThrWords; w++) {
      check("written thresholds live", written[w], read_reg(TCJ_THR_LIVE + 4 * w));
      check("live thresholds copied to the idle bank", written[w], read_reg(TCJ_THR_IDLE + 4 * w));
    }
    apb(true, TCJ_IRQ_STATUS, (TCJ_IRQ_UNLOCK | TCJ_IRQ_SWAP) & ~irq_before);
  }
  phase_end();

  phase("armed update with one copy of the bank pointer, lock or orbit upset at the swap edge");
  for (int copy = 0; copy < 3; copy++) {
    for (bool after : {false, true}) {
      swap_with_upset("LIVE_BANK", copy, after);
      swap_with_upset("bank lock", copy, after);
      swap_with_upset("ARM", copy, after);
      swap_with_upset("refill progress", copy, after);
      swap_with_upset("schedule arm", copy, after);
      swap_with_upset("refill request", copy, after);
    }
  }
  phase_end();

  phase("upsets in reset not counted, CNT_CLEAR wins over a count, soft reset keeps copies");
  {
    Copies& slot = tmr_reg("SLOT");
    apb(true, TCJ_SLOT, 1);
    in_rst_n = false;
    tick();
    flip_bit(slot, 1, 0);
    top->eval();
    tick();
    in_rst_n = true;
    check("copies reset", 1, copies_agree(slot));
    check("SLOT reset", 0, read_reg(TCJ_SLOT));
    check("upset in reset not counted", 0, read_reg(TCJ_CNT_TMR));
    check("no TMR after reset", 0, read_reg(TCJ_IRQ_STATUS) & TCJ_IRQ_TMR);

    upset_now(slot, 0, {0});
    tick();
    idle(2);
    check("counted after reset", 1, read_reg(TCJ_CNT_TMR));
    pending_upsets.push_back({&slot, 2, 0});
    check("clear accepted", 0, apb(true, TCJ_CTRL, TCJ_CTRL_CNT_CLEAR).err);
    idle(1);
    check("clear wins over the count at its edge", 0, read_reg(TCJ_CNT_TMR));
    check("TMR still set", TCJ_IRQ_TMR, read_reg(TCJ_IRQ_STATUS) & TCJ_IRQ_TMR);

    apb(true, TCJ_ORBIT_LENGTH, 77);
    apb(true, TCJ_SLOT, 2);
    pending_upsets.push_back({&tmr_reg("ORBIT_LENGTH"), 1, 5});
    apb(true, TCJ_CTRL, TCJ_CTRL_SOFT_RESET);
    upset_now(tmr_reg("soft reset request"), 0, {0});
    tick();
    check("soft reset copy upset outside the pulse is voted away", 0, top->soft_rst);
    upset_now(slot, 2, {1});
    tick();
    idle(2);
    check("ORBIT_LENGTH kept through the soft reset", 77, read_reg(TCJ_ORBIT_LENGTH));
    check("SLOT kept through the soft reset", 2, read_reg(TCJ_SLOT));
    check("upsets around the soft reset counted", 3, read_reg(TCJ_CNT_TMR));
  }
  phase_end();

  phase("random register traffic against the model");
  random_upset_rate = 6;
  int swaps_before = swaps;
  int unlocks_before = unlocks;
  for (int i = 0; i < 6000; i++) {
    std::vector<uint32_t> list = all_register_addresses();
    uint32_t addr = list[rand_below(list.size())];
    if (rand_below(10) == 0) addr = rand_below(0x3000) & ~3u;
    if (addr == TCJ_CTRL) continue;
    if (rand_below(8) == 0) advance_in(1 + rand_below(3));
    if (rand_below(4) == 0) pulse.lane_crc = rng() & lane_mask;
    if (rand_below(5) == 0) pulse.marker_err = true;
    env_lane_locked = rng() & lane_mask;
    env_synced = rand_below(2);
    env_bunch = rand_below(3564);
    if (model.lock == Lock::kRefill && rand_below(3) == 0) {
      pulse.cal_refill_done = rand_below(2);
      pulse.jet_refill_done = rand_below(2);
      pulse.frame_done = rand_below(2);
      pulse.frame_done_bank = rand_below(2);
    }
    if (model.lock == Lock::kOpen && rand_below(12) == 0) addr = TCJ_ARM;
    if (rand_below(16) == 0) {
      addr = TCJ_SPY_BASE + (rand_below(0x3400) << 2) + (rand_below(4) == 0 ? 2u : 0u);
      spy_delay = 1 + rand_below(3);
    }
    pulse.tmr_mismatch = rand_below(16) == 0;
    pulse.spy_frozen = rand_below(64) == 0;
    pulse.play_done = rand_below(64) == 0;
    bool write = rand_below(2);
    uint32_t data = addr == TCJ_ARM ? env_orbit + rand_below(4) - 1 : static_cast<uint32_t>(rng());
    apb(write, addr, data, rand_below(16));
    if (rand_below(3) == 0) idle(rand_below(3));
  }
  random_upset_rate = 0;
  std::printf("[csr]   %d swaps, %d unlocks and %d single-copy upsets in random traffic\n",
              swaps - swaps_before, unlocks - unlocks_before, random_upsets);
  for (uint32_t addr : all_register_addresses()) apb(false, addr);
  if (swaps - swaps_before < 20 || unlocks - unlocks_before < 20) {
    std::printf("[csr]   too few swaps or unlocks in random traffic\n");
    errors++;
  }
  phase_end();

  top->final();
  delete top;
  std::printf("[csr] %s: %d checks, %d accesses, %d errors\n", errors ? "FAIL" : "PASS", checks,
              accesses, errors);
  return errors ? 1 : 0;
}
