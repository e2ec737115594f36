// RAM window access tests

#include <algorithm>
#include <cstdint>
#include <map>
#include <stdexcept>
#include <string>
#include <vector>

#include "tcj_bench.h"
#include "tcj_regs.h"
#include "tcj_tests.h"

namespace tcjtb {

namespace {

// Every served access to a calibration or jet gain window has the bench's window wait states, a refused one none
constexpr int kServedWaits = Bench::WINDOW_WAITS;
constexpr int kRefusedWaits = 0;
constexpr int kRegisterWaits = 0;
constexpr uint32_t kGainBits = 0x03FF03FFu;

enum class Window { CalMask, CalGain, JetGain };

struct WindowWord {
  Window window = Window::CalGain;
  int row = 0;
  int word = 0;
};

struct Answer {
  bool error = false;
  int waits = 0;
  bool compare_data = false;
  uint32_t rdata = 0;
};

// Access counts per outcome, for the summary
struct Tally {
  long served_reads = 0;
  long served_writes = 0;
  long refused = 0;
  long registers = 0;
};

std::string text(uint64_t value) { return std::to_string(static_cast<unsigned long long>(value)); }

std::string hex_text(uint32_t value) {
  char buffer[16];
  std::snprintf(buffer, sizeof buffer, "0x%08x", value);
  return buffer;
}

int mask_words(const Bench& b) { return b.build.n_phi / 32; }

uint32_t address_of(const WindowWord& w) {
  return w.window == Window::JetGain ? TCJ_JET_ROW(w.row, w.word) : TCJ_CAL_ROW(w.row, w.word);
}

// Bits a window word stores: all 32 of a mask word, the two 10-bit gains of a gain word
uint32_t stored_bits(const WindowWord& w) { return w.window == Window::CalMask ? 0xFFFFFFFFu : kGainBits; }

const char* window_name(Window window) {
  switch (window) {
    case Window::CalMask:
      return "calibration mask";
    case Window::CalGain:
      return "calibration gain";
    case Window::JetGain:
      return "jet gain";
  }
  return "?";
}

std::string word_name(const WindowWord& w) {
  return std::string(window_name(w.window)) + " row " + std::to_string(w.row) + " word " + std::to_string(w.word) +
         " (" + hex_text(address_of(w)) + ")";
}

WindowWord make_word(const Bench& b, Window window, int row, int index) {
  WindowWord w;
  w.window = window;
  w.row = row;
  w.word = window == Window::CalGain ? mask_words(b) + index : index;
  return w;
}

WindowWord random_word(Bench& b) {
  Window window = static_cast<Window>(b.rng() % 3);
  int row = static_cast<int>(b.rng() % b.build.n_eta);
  int count = window == Window::CalMask ? mask_words(b) : 8;
  return make_word(b, window, row, static_cast<int>(b.rng() % count));
}

// Draw a value the datapath can use once it goes live: gains in range, few dead towers
uint32_t plausible_value(Bench& b, const WindowWord& w) {
  if (w.window == Window::CalMask) {
    uint32_t mask = 0;
    for (int bit = 0; bit < 32; ++bit)
      if (b.rng() % 50 == 0) mask |= 1u << bit;
    return mask;
  }
  auto gain = [&b]() { return static_cast<uint32_t>(256 + b.rng() % 768); };
  return gain() | (gain() << 16) | (static_cast<uint32_t>(b.rng()) & ~kGainBits);
}

ApbRequest window_read(const WindowWord& w) {
  ApbRequest request;
  request.addr = address_of(w);
  return request;
}

ApbRequest window_write(const WindowWord& w, uint32_t value, uint8_t strb = 0xF) {
  ApbRequest request;
  request.write = true;
  request.addr = address_of(w);
  request.wdata = value;
  request.strb = strb;
  return request;
}

Answer served(int waits = kServedWaits) {
  Answer answer;
  answer.waits = waits;
  return answer;
}

Answer served_read(uint32_t value) {
  Answer answer = served();
  answer.compare_data = true;
  answer.rdata = value;
  return answer;
}

Answer refused() {
  Answer answer;
  answer.error = true;
  answer.waits = kRefusedWaits;
  return answer;
}

// Compare one completed access with its expected answer
void compare(Bench& b, const ApbRequest& request, uint64_t setup, const Answer& answer, const ApbResult& result,
             const std::string& what) {
  const std::string name = std::string(request.write ? "write " : "read ") + what;
  const uint64_t due = setup + 1 + static_cast<uint64_t>(answer.waits);
  b.check(!result.abandoned, name + " (setup edge " + text(setup) + ") completes with an answer");
  if (result.edge != due) {
    Mismatch m;
    m.what = name + " (setup edge " + text(setup) + "), completion edge";
    m.expected = text(due) + "(" + std::to_string(answer.waits) + "_wait_states)";
    m.seen = text(result.edge) + "(" + std::to_string(static_cast<long>(result.edge - setup) - 1) + "_wait_states)";
    b.fail(m);
  }
  if (result.error != answer.error) {
    Mismatch m;
    m.what = name + ", PSLVERR";
    m.expected = answer.error ? "1" : "0";
    m.seen = result.error ? "1" : "0";
    b.fail(m);
  }
  if (answer.compare_data && !result.error && result.rdata != answer.rdata) {
    Mismatch m;
    m.what = name + ", PRDATA";
    m.expected = hex_text(answer.rdata);
    m.seen = hex_text(result.rdata);
    b.fail(m);
  }
}

// Set up an access at the edge to come, which is the edge after the last completion when none is waiting
ApbResult expect_access(Bench& b, const ApbRequest& request, const Answer& answer, const std::string& what) {
  if (b.apb_busy()) throw std::runtime_error("an APB transfer is still open");
  const uint64_t setup = b.edge();
  ApbResult result = b.apb(request);
  compare(b, request, setup, answer, result, what);
  return result;
}

// Set up an access at a chosen edge
ApbResult expect_access_at(Bench& b, const ApbRequest& request, uint64_t setup, const Answer& answer,
                           const std::string& what) {
  if (b.edge() > setup) throw std::runtime_error("setup edge " + text(setup) + " already passed");
  ApbResult result = b.apb_at(request, setup + 1);
  compare(b, request, setup, answer, result, what);
  return result;
}

// Register accesses whose answer the specification fixes
ApbResult id_read(Bench& b, const std::string& what) {
  ApbRequest request;
  request.addr = TCJ_ID;
  Answer answer;
  answer.waits = kRegisterWaits;
  answer.compare_data = true;
  answer.rdata = TCJ_ID_VALUE;
  return expect_access(b, request, answer, "ID " + what);
}

ApbResult enable_write(Bench& b, uint32_t value, const std::string& what) {
  ApbRequest request;
  request.write = true;
  request.addr = TCJ_IRQ_ENABLE;
  request.wdata = value;
  Answer answer;
  answer.waits = kRegisterWaits;
  return expect_access(b, request, answer, "IRQ_ENABLE " + what);
}

ApbResult enable_read(Bench& b, uint32_t value, const std::string& what) {
  ApbRequest request;
  request.addr = TCJ_IRQ_ENABLE;
  Answer answer;
  answer.waits = kRegisterWaits;
  answer.compare_data = true;
  answer.rdata = value;
  return expect_access(b, request, answer, "IRQ_ENABLE " + what);
}

// Contents of the idle bank as the test wrote them
class IdleWords {
 public:
  void write(const WindowWord& w, uint32_t addr, uint32_t value) {
    values_[addr] = value & stored_bits(w);
    words_[addr] = w;
  }
  bool known(uint32_t addr) const { return values_.count(addr) != 0; }
  uint32_t value(uint32_t addr) const { return values_.at(addr); }
  const std::map<uint32_t, uint32_t>& values() const { return values_; }
  const WindowWord& word(uint32_t addr) const { return words_.at(addr); }
  bool empty() const { return values_.empty(); }
  void clear() {
    values_.clear();
    words_.clear();
  }

 private:
  std::map<uint32_t, uint32_t> values_;
  std::map<uint32_t, WindowWord> words_;
};

void served_write(Bench& b, IdleWords& idle, const WindowWord& w, uint32_t value, const std::string& what,
                  Tally* tally = nullptr) {
  expect_access(b, window_write(w, value), served(), word_name(w) + " " + what);
  idle.write(w, address_of(w), value);
  if (tally) ++tally->served_writes;
}

void served_readback(Bench& b, const IdleWords& idle, const WindowWord& w, const std::string& what,
                     Tally* tally = nullptr) {
  uint32_t addr = address_of(w);
  expect_access(b, window_read(w), served_read(idle.value(addr)), word_name(w) + " " + what);
  if (tally) ++tally->served_reads;
}

BankImage start(Bench& b) {
  b.read_build();
  b.start_traffic(std::max(72, 2 * b.build.n_eta + 40), 0, true);
  b.note("loading both banks through the idle bank and an arm");
  BankImage image = b.random_image(b.rng, true);
  b.load_both_banks(image);
  b.clear_status();
  b.note("banks loaded, live bank %d", b.live_bank());
  return image;
}

uint32_t image_word(const BankImage& image, const WindowWord& w) {
  const auto& rows = w.window == Window::JetGain ? image.jet : image.cal;
  return rows[w.row][w.word] & stored_bits(w);
}

void away_from_marker(Bench& b, uint64_t distance) {
  while (b.marker_near(b.edge(), b.edge() + distance)) b.step();
}

// Write ARM for two orbits ahead, clear of an orbit boundary, and return the armed orbit
uint32_t arm(Bench& b, ApbResult* result) {
  uint64_t marker = b.next_marker_edge(b.edge());
  if (marker != UINT64_MAX && marker <= b.edge() + 8) b.run_until_edge(marker + 2);
  ApbRequest request;
  request.write = true;
  request.addr = TCJ_ARM;
  request.wdata = b.orbit() + 2;
  Answer answer;
  answer.waits = kRegisterWaits;
  *result = expect_access(b, request, answer, "ARM for orbit " + std::to_string(request.wdata));
  return request.wdata;
}

// Served accesses in both windows, at random, mixed with register accesses and idle cycles

void window_timing(Bench& b) {
  start(b);
  const long accesses = b.options.events > 0 ? b.options.events : 600;
  IdleWords idle;
  Tally tally;
  uint32_t enable = 0;

  b.note("%ld random accesses to the RAM windows and registers", accesses);
  for (long i = 0; i < accesses; ++i) {
    // Leave no idle cycle most of the time
    if (b.rng() % 3 == 0) b.run(1 + static_cast<long>(b.rng() % 4));

    unsigned choice = static_cast<unsigned>(b.rng() % 10);
    if (choice < 2) {
      if (b.rng() % 2) {
        enable = static_cast<uint32_t>(b.rng()) & 0x7FFu;
        enable_write(b, enable, "between window accesses");
      } else {
        enable_read(b, enable, "between window accesses");
      }
      ++tally.registers;
    } else if (choice < 6 || idle.empty()) {
      WindowWord w = random_word(b);
      served_write(b, idle, w, static_cast<uint32_t>(b.rng()), "at random", &tally);
      if (b.rng() % 2) served_readback(b, idle, w, "right after its write", &tally);
    } else {
      auto it = idle.values().begin();
      std::advance(it, static_cast<long>(b.rng() % idle.values().size()));
      served_readback(b, idle, idle.word(it->first), "written earlier", &tally);
    }
    if (i % 150 == 149) b.note("%ld accesses done", i + 1);
  }

  b.note("reading back the %zu words written", idle.values().size());
  for (auto& item : idle.values()) served_readback(b, idle, idle.word(item.first), "at the end", &tally);
  b.note("%ld served reads, %ld served writes, %ld register accesses", tally.served_reads, tally.served_writes,
         tally.registers);
  enable_write(b, 0, "at the end");
  b.run_events(2);
  b.drain();
}

// Directed sequences: window accesses back to back, and next to register accesses

void window_sequences(Bench& b) {
  start(b);
  const int n = b.build.n_eta;
  IdleWords idle;

  b.note("first and last words of each window, write then read with no idle cycle");
  const Window windows[] = {Window::CalMask, Window::CalGain, Window::JetGain};
  for (Window window : windows) {
    int last = window == Window::CalMask ? mask_words(b) - 1 : 7;
    const WindowWord corners[] = {make_word(b, window, 0, 0), make_word(b, window, n - 1, last),
                                  make_word(b, window, 0, last), make_word(b, window, n - 1, 0)};
    for (const WindowWord& w : corners) {
      served_write(b, idle, w, static_cast<uint32_t>(b.rng()), "at a window corner");
      served_readback(b, idle, w, "right after its write");
    }
  }
  for (auto& item : idle.values()) served_readback(b, idle, idle.word(item.first), "after every corner was written");

  for (int gap = 0; gap < 3; ++gap) {
    b.note("register and window accesses with %d idle cycles between them", gap);
    const WindowWord cal = make_word(b, Window::CalGain, static_cast<int>(b.rng() % n), static_cast<int>(b.rng() % 8));
    const WindowWord mask = make_word(b, Window::CalMask, cal.row, static_cast<int>(b.rng() % mask_words(b)));
    const WindowWord jet = make_word(b, Window::JetGain, cal.row, cal.word - mask_words(b));
    uint32_t enable = (static_cast<uint32_t>(b.rng()) & 0x7FFu) | TCJ_IRQ_UNLOCK;

    enable_write(b, enable, "right before a window write");
    b.run(gap);
    served_write(b, idle, cal, static_cast<uint32_t>(b.rng()), "right after a register write");
    b.run(gap);
    enable_read(b, enable, "right after a window write");
    b.run(gap);
    served_write(b, idle, jet, static_cast<uint32_t>(b.rng()), "right after a register read");
    b.run(gap);
    served_write(b, idle, mask, static_cast<uint32_t>(b.rng()), "right after a jet window write");
    b.run(gap);
    served_readback(b, idle, cal, "right after a calibration mask write");
    b.run(gap);
    served_readback(b, idle, jet, "right after a calibration gain read");
    b.run(gap);
    id_read(b, "right after a jet window read");
    b.run(gap);
    served_readback(b, idle, mask, "right after an ID read");
    b.run(gap);
    enable_write(b, 0, "right after a calibration mask read");
    b.run(gap);
    served_readback(b, idle, jet, "right after a register write");
    b.run(gap);
    enable_read(b, 0, "right after a jet window read");
  }

  b.note("the two windows alternating on one row, with no idle cycle");
  for (int round = 0; round < 8; ++round) {
    int row = static_cast<int>(b.rng() % n);
    int index = static_cast<int>(b.rng() % 8);
    const WindowWord cal = make_word(b, Window::CalGain, row, index);
    const WindowWord jet = make_word(b, Window::JetGain, row, index);
    served_write(b, idle, cal, static_cast<uint32_t>(b.rng()), "alternating with the jet window");
    served_write(b, idle, jet, static_cast<uint32_t>(b.rng()), "alternating with the calibration window");
    served_readback(b, idle, cal, "alternating with the jet window");
    served_readback(b, idle, jet, "alternating with the calibration window");
    served_readback(b, idle, cal, "again");
  }
  b.run_events(2);
  b.drain();
}

// Refused accesses outside the lock: byte strobes, unused words, rows past N_ETA and unaligned addresses

void window_refused(Bench& b) {
  start(b);
  const int n = b.build.n_eta;
  IdleWords idle;
  Tally tally;

  b.note("window writes with pstrb other than 0xF");
  const Window windows[] = {Window::CalMask, Window::CalGain, Window::JetGain};
  for (Window window : windows)
    for (int round = 0; round < 6; ++round) {
      int count = window == Window::CalMask ? mask_words(b) : 8;
      WindowWord w = make_word(b, window, static_cast<int>(b.rng() % n), static_cast<int>(b.rng() % count));
      served_write(b, idle, w, static_cast<uint32_t>(b.rng()), "before a partial write", &tally);
      uint8_t strb = static_cast<uint8_t>(round == 0 ? 0 : 1 + b.rng() % 14);
      expect_access(b, window_write(w, ~idle.value(address_of(w)), strb), refused(),
                    word_name(w) + " with pstrb " + std::to_string(strb));
      ++tally.refused;
      served_readback(b, idle, w, "unchanged after a refused partial write", &tally);
    }

  // Collect addresses inside the two windows that no word answers to
  std::vector<uint32_t> unused;
  for (int row : {0, static_cast<int>(b.rng() % n), n - 1})
    for (int w = mask_words(b) + 8; w < 16; ++w) unused.push_back(TCJ_CAL_ROW(row, w));
  if (TCJ_CAL_ROW(n, 0) < 0x2000u) unused.push_back(TCJ_CAL_ROW(n, 0));
  unused.push_back(0x1FFCu);
  unused.push_back(TCJ_JET_ROW(n, 0));
  unused.push_back(TCJ_JET_ROW(n, 7));
  unused.push_back(0x2FFCu);
  for (int offset = 1; offset < 4; ++offset) {
    unused.push_back(TCJ_CAL_ROW(static_cast<int>(b.rng() % n), 0) + offset);
    unused.push_back(TCJ_CAL_ROW(static_cast<int>(b.rng() % n), mask_words(b)) + offset);
    unused.push_back(TCJ_JET_ROW(static_cast<int>(b.rng() % n), static_cast<int>(b.rng() % 8)) + offset);
  }

  // Fill the rows that an unused address could alias onto, then probe every unused address
  b.note("%zu unused or unaligned window addresses, read and write", unused.size());
  for (int row : {0, n - 1}) {
    for (int w = 0; w < mask_words(b); ++w)
      served_write(b, idle, make_word(b, Window::CalMask, row, w), static_cast<uint32_t>(b.rng()), "to detect aliasing");
    for (int m = 0; m < 8; ++m) {
      served_write(b, idle, make_word(b, Window::CalGain, row, m), static_cast<uint32_t>(b.rng()), "to detect aliasing");
      served_write(b, idle, make_word(b, Window::JetGain, row, m), static_cast<uint32_t>(b.rng()), "to detect aliasing");
    }
  }
  for (uint32_t addr : unused) {
    ApbRequest read;
    read.addr = addr;
    expect_access(b, read, refused(), "unused window address " + hex_text(addr));
    ApbRequest write;
    write.write = true;
    write.addr = addr;
    write.wdata = static_cast<uint32_t>(b.rng());
    expect_access(b, write, refused(), "unused window address " + hex_text(addr));
    tally.refused += 2;
  }

  b.note("refused and served window accesses back to back");
  for (int round = 0; round < 12; ++round) {
    uint32_t addr = unused[b.rng() % unused.size()];
    auto it = idle.values().begin();
    std::advance(it, static_cast<long>(b.rng() % idle.values().size()));
    const WindowWord w = idle.word(it->first);
    ApbRequest probe;
    probe.write = (b.rng() & 1) != 0;
    probe.addr = addr;
    probe.wdata = static_cast<uint32_t>(b.rng());
    expect_access(b, probe, refused(), "unused window address " + hex_text(addr) + " right before a served access");
    served_readback(b, idle, w, "right after a refused access", &tally);
    expect_access(b, probe, refused(), "unused window address " + hex_text(addr) + " right after a served access");
    tally.refused += 2;
  }

  b.note("nothing written through a refused access");
  for (auto& item : idle.values()) served_readback(b, idle, idle.word(item.first), "after the refused accesses", &tally);
  b.note("%ld served reads, %ld served writes, %ld refused", tally.served_reads, tally.served_writes, tally.refused);
  b.run_events(2);
  b.drain();
}

// The bank lock: from the ARM write through the swap and the refill, and the next armed update

void window_lock(Bench& b) {
  start(b);
  const int n = b.build.n_eta;
  IdleWords idle;

  // Write a word of every kind in the first, the last and two random rows
  std::vector<WindowWord> words;
  for (int round = 0; round < 4; ++round) {
    int row = round == 0 ? 0 : (round == 3 ? n - 1 : static_cast<int>(b.rng() % n));
    words.push_back(make_word(b, Window::CalMask, row, static_cast<int>(b.rng() % mask_words(b))));
    words.push_back(make_word(b, Window::CalGain, row, static_cast<int>(b.rng() % 8)));
    words.push_back(make_word(b, Window::JetGain, row, static_cast<int>(b.rng() % 8)));
  }
  for (const WindowWord& w : words) served_write(b, idle, w, plausible_value(b, w), "for the next bank");
  const int live = b.live_bank();
  const WindowWord& first = words.front();

  for (int update = 0; update < 2; ++update) {
    b.note("update %d: window read right before the ARM write, window accesses right after it", update);
    away_from_marker(b, 24);
    served_readback(b, idle, first, "right before the ARM write");
    ApbResult armed;
    uint32_t target = arm(b, &armed);
    if (armed.error) throw std::runtime_error("ARM write refused");
    expect_access(b, window_read(first), refused(), word_name(first) + " right after the ARM write");
    expect_access(b, window_write(first, 0), refused(), word_name(first) + " right after a refused read");
    id_read(b, "right after a refused window write");

    // Every window access is refused while the arm is pending and through the swap
    uint64_t swap = b.orbit_edge(target);
    b.note("armed for orbit %u, swap expected at edge %s", target, text(swap).c_str());
    while (b.edge() + 30 < swap) {
      const WindowWord& w = words[b.rng() % words.size()];
      if (b.rng() % 2)
        expect_access(b, window_read(w), refused(), word_name(w) + " while the arm is pending");
      else
        expect_access(b, window_write(w, static_cast<uint32_t>(b.rng())), refused(),
                      word_name(w) + " while the arm is pending");
      b.run(static_cast<long>(b.rng() % 24));
    }
    b.run_until_edge(swap + 1);
    b.check(b.live_bank() == (live ^ ((update + 1) & 1)), "banks swapped at edge " + text(swap));

    // Probe through the drain and the refill until the unlock edge is known and near. A probe and its gap
    // take 17 edges at most, so the loop ends at least four edges before the unlock edge.
    while (b.unlock_edge_prediction() == 0 || b.edge() + 20 < b.unlock_edge_prediction()) {
      const WindowWord& w = words[b.rng() % words.size()];
      expect_access(b, window_read(w), refused(), word_name(w) + " while the idle bank is refilled");
      b.run(static_cast<long>(b.rng() % 16));
    }
    const uint64_t unlock = b.unlock_edge_prediction();
    b.note("the lock ends at edge %s", text(unlock).c_str());

    // Pin the boundary between the unlock edge u and u + 1, from one side in each update, because two
    // accesses set up back to back are two edges apart
    if (update == 0) {
      expect_access_at(b, window_read(first), unlock, refused(), word_name(first) + " set up at the unlock edge");
      served_readback(b, idle, first, "set up two edges after the unlock edge");
    } else {
      expect_access_at(b, window_read(first), unlock - 1, refused(),
                       word_name(first) + " set up one edge before the unlock edge");
      served_readback(b, idle, first, "set up one edge after the unlock edge");
    }

    // The idle bank now holds the rows that went live, so every read returns what was written before the arm
    for (const WindowWord& w : words) served_readback(b, idle, w, "copied into the other bank after the swap");

    // New values for the second update
    for (const WindowWord& w : words) {
      served_write(b, idle, w, plausible_value(b, w), "into the other bank after the swap");
      served_readback(b, idle, w, "right after its write into the other bank");
    }
    b.run_events(2);
  }
  b.run_events(2);
  b.drain();
}

// ARM_CANCEL: the lock ends one edge after the cancel, and the idle bank keeps what was written

void window_cancel(Bench& b) {
  start(b);
  const int n = b.build.n_eta;
  IdleWords idle;
  std::vector<WindowWord> words;
  for (int i = 0; i < 6; ++i) {
    WindowWord w = make_word(b, static_cast<Window>(i % 3), static_cast<int>(b.rng() % n), 0);
    if (w.window != Window::CalMask) w = make_word(b, w.window, w.row, static_cast<int>(b.rng() % 8));
    words.push_back(w);
  }
  ApbRequest cancel;
  cancel.write = true;
  cancel.addr = TCJ_ARM_CANCEL;
  cancel.wdata = 1;
  Answer register_answer;
  register_answer.waits = kRegisterWaits;

  for (int round = 0; round < 4; ++round) {
    const size_t index = b.rng() % words.size();
    const WindowWord& w = words[index];
    const WindowWord& other = words[(index + 1 + b.rng() % (words.size() - 1)) % words.size()];
    for (const WindowWord& each : words) served_write(b, idle, each, plausible_value(b, each), "before an arm");
    ApbResult armed;
    arm(b, &armed);
    b.run(static_cast<long>(b.rng() % 8));
    expect_access(b, window_read(w), refused(), word_name(w) + " while the arm is pending");
    ApbResult cancelled = expect_access(b, cancel, register_answer, "ARM_CANCEL");

    // The lock ends at edge c + 1 after a cancel completing at c, which an access set up at c + 1 does not see
    // yet. Back to back, the refused access and the next one are set up at c + 1 and c + 3, so the served
    // access at c + 2 takes a round of its own.
    if (round % 2 == 0) {
      if (round == 0)
        expect_access(b, window_read(w), refused(), word_name(w) + " set up at the edge after the cancel");
      else
        expect_access(b, window_write(w, 0), refused(), word_name(w) + " set up at the edge after the cancel");
      served_readback(b, idle, other, "set up three edges after the cancel");
    } else if (round == 1) {
      expect_access_at(b, window_read(w), cancelled.edge + 2, served_read(idle.value(address_of(w))),
                       word_name(w) + " set up two edges after the cancel");
    } else {
      uint32_t value = plausible_value(b, other);
      expect_access_at(b, window_write(other, value), cancelled.edge + 2, served(),
                       word_name(other) + " set up two edges after the cancel");
      idle.write(other, address_of(other), value);
    }
    b.note("round %d: cancel completed at edge %s", round, text(cancelled.edge).c_str());
    for (const WindowWord& each : words) served_readback(b, idle, each, "kept by the idle bank after the cancel");
    b.run_events(1);
  }
  b.drain();
}

// The first access after a soft reset and after rst_n

void window_resets(Bench& b) {
  const BankImage image = start(b);
  const int n = b.build.n_eta;
  IdleWords idle;
  const ApbRequest soft = soft_reset_request();
  Answer register_answer;
  register_answer.waits = kRegisterWaits;

  std::vector<WindowWord> words;
  for (int i = 0; i < 3; ++i) {
    words.push_back(make_word(b, static_cast<Window>(i), static_cast<int>(b.rng() % n), 0));
    served_write(b, idle, words.back(), static_cast<uint32_t>(b.rng()), "before the resets");
  }

  for (int round = 0; round < 3; ++round) {
    const WindowWord& w = words[round];
    b.run(static_cast<long>(b.rng() % (2 * n)));
    b.note("soft reset, then a %s window access in the first cycle after it", window_name(w.window));
    expect_access(b, soft, register_answer, "CTRL.SOFT_RESET");
    if (round == 1) {
      uint32_t value = static_cast<uint32_t>(b.rng());
      expect_access(b, window_write(w, value), served(), word_name(w) + " set up at the soft reset edge");
      idle.write(w, address_of(w), value);
    } else {
      served_readback(b, idle, w, "set up at the soft reset edge");
    }
    served_readback(b, idle, w, "after the soft reset");
    b.run_events(2);
  }

  // rst_n clears the bank pointer, so bank 0 is live and bank 1 idle after it, and the RAM keeps its rows
  b.note("rst_n, then window accesses from the first edge with rst_n high");
  const int idle_before = b.live_bank() ^ 1;
  b.hold_apb_during_reset(true);
  b.set_rst_n(false);
  b.run(4 + static_cast<long>(b.rng() % 4));
  b.hold_apb_during_reset(false);
  b.set_rst_n(true);
  const uint64_t release = b.queued_edge();
  const WindowWord w = words[b.rng() % words.size()];
  const uint32_t addr = address_of(w);

  // Bank 1 still holds the loaded image unless the test wrote it before rst_n
  uint32_t kept = idle_before == 1 ? idle.value(addr) : image_word(image, w);
  idle.clear();
  idle.write(w, addr, kept);
  expect_access_at(b, window_read(w), release, served_read(kept),
                   word_name(w) + " set up at the first edge with rst_n high");
  served_write(b, idle, w, static_cast<uint32_t>(b.rng()), "right after the first read after rst_n");
  served_readback(b, idle, w, "right after its write after rst_n");
  const WindowWord jet = make_word(b, Window::JetGain, n - 1, 7);
  served_write(b, idle, jet, static_cast<uint32_t>(b.rng()), "after rst_n");
  served_readback(b, idle, jet, "right after its write after rst_n");
  id_read(b, "after rst_n");
  b.run(8);
}

// A served window write cut short by rst_n. The write is decided at its setup edge and the RAM owner takes it at
// the next edge, so it goes into the idle bank whenever its setup edge samples rst_n high, although the transfer
// is abandoned without an answer. One that rst_n low meets in its last wait state completes at the first edge
// with rst_n low, and a setup phase at an edge with rst_n low is not taken.

// Restore the orbit length that rst_n cleared and realign the lanes
void restore_after_rst_n(Bench& b, uint32_t length) {
  b.apb_write(TCJ_ORBIT_LENGTH, length);
  b.run(2);
  b.schedule_resync(b.queued_edge() + 1);
  b.run(4);
  b.run_until_edge(b.next_marker_edge(b.edge()) + 1);
  b.run_events(2);
}

// Pull rst_n low for hold edges from edge low on, while the access set up at edge setup runs
ApbResult access_cut_by_reset(Bench& b, const ApbRequest& request, uint64_t setup, uint64_t low, int hold) {
  if (low < b.edge() + 1) throw std::runtime_error("rst_n edge " + text(low) + " already passed");
  // The pin of edge x + 1 is queued before edge x, so rst_n changes in the hook of the edge before
  b.before_edge = [&b, low, hold](uint64_t at) {
    if (at + 1 == low) b.set_rst_n(false);
    if (at + 1 == low + static_cast<uint64_t>(hold)) b.set_rst_n(true);
  };
  ApbResult result = b.apb_at(request, setup + 1);
  b.run_until_edge(low + static_cast<uint64_t>(hold) + 1);
  b.before_edge = nullptr;
  return result;
}

void window_write_reset(Bench& b) {
  const BankImage image = start(b);
  const uint32_t length = static_cast<uint32_t>(b.orbit_length());
  IdleWords idle;

  // A first rst_n makes bank 0 live, so bank 1 is idle before and after every rst_n below
  b.note("rst_n, so that bank 1 is idle through every case");
  b.set_rst_n(false);
  b.run(4);
  b.set_rst_n(true);
  b.run(2);
  restore_after_rst_n(b, length);
  b.check(b.live_bank() == 0, "bank 0 live after rst_n");

  // rst_n low from edge setup + offset, offsets 0 to kServedWaits + 2, the served write completing at
  // setup + kServedWaits + 1
  std::vector<WindowWord> words;
  for (int offset = 0; offset <= kServedWaits + 2; ++offset) {
    WindowWord w;
    bool fresh = false;
    while (!fresh) {
      w = random_word(b);
      fresh = !idle.known(address_of(w));
    }
    const uint32_t addr = address_of(w);
    const uint32_t old = image_word(image, w);
    idle.write(w, addr, old);
    uint32_t value = static_cast<uint32_t>(b.rng());
    if ((value & stored_bits(w)) == old) value ^= 1;
    const uint64_t setup = b.edge() + 4;
    const uint64_t low = setup + static_cast<uint64_t>(offset);
    const int hold = 3 + static_cast<int>(b.rng() % 3);
    const std::string what = word_name(w) + " write set up at edge " + text(setup) + ", rst_n low from edge " +
                             text(low) + " (setup + " + std::to_string(offset) + ")";
    b.note("%s for %d edges", what.c_str(), hold);
    ApbResult result = access_cut_by_reset(b, window_write(w, value), setup, low, hold);

    // Served writes complete at setup + kServedWaits + 1, so rst_n low at that edge or later leaves the
    // answer, and any earlier edge with rst_n low abandons the transfer
    const bool answered = offset >= kServedWaits + 1;
    const bool written = offset >= 1;
    if (answered) {
      compare(b, window_write(w, value), setup, served(), result, what);
      b.check(!result.abandoned, what + ": the write completes with its answer");
    } else {
      b.check(result.abandoned && result.edge == low,
              what + ": the transfer is abandoned at edge " + text(low) + " without an answer, seen " +
                  (result.abandoned ? "abandoned at edge " : "an answer at edge ") + text(result.edge));
    }
    if (written) idle.write(w, addr, value);
    words.push_back(w);
    restore_after_rst_n(b, length);
    served_readback(b, idle, w, std::string(written ? "written" : "kept") + " after " + what);
  }

  // Every word is still in the idle bank, and goes live with the next update
  for (const WindowWord& w : words) served_readback(b, idle, w, "after every rst_n");
  b.note("arming bank 1, which holds the words of the cut writes");
  b.arm_ahead(2);
  b.wait_unlock();
  b.check(b.live_bank() == 1, "bank 1 live after the update");
  for (const WindowWord& w : words) served_readback(b, idle, w, "copied back into bank 0 after the update");
  b.run_events(4);
  b.drain();
}

}  // namespace

void test_window_write_reset(Bench& b) { window_write_reset(b); }
void test_window_timing(Bench& b) { window_timing(b); }
void test_window_sequences(Bench& b) { window_sequences(b); }
void test_window_refused(Bench& b) { window_refused(b); }
void test_window_lock(Bench& b) { window_lock(b); }
void test_window_cancel(Bench& b) { window_cancel(b); }
void test_window_resets(Bench& b) { window_resets(b); }

}  // namespace tcjtb

// Window accesses around a bank swap, and ARM boundary values

namespace tcjtb {

namespace {

enum class Access { CalRead, CalWrite, JetRead, JetWrite };
constexpr Access kAccessOrder[] = {Access::CalRead, Access::CalWrite, Access::JetRead, Access::JetWrite};

// Events on its bank within which a landed write must change a frame
constexpr long kVisibleEvents = 12;

bool is_write(Access access) { return access == Access::CalWrite || access == Access::JetWrite; }

bool is_jet(Access access) { return access == Access::JetRead || access == Access::JetWrite; }

// The lock of one update as the specification gives it. An access set up at edge t sees the lock after edge
// t - 1: locked from the ARM write's completing edge a, open again at c + 1 after a cancel completing at c < s,
// and otherwise at the unlock edge u, where the copy event's last frame word is sent.
struct LockPlan {
  uint64_t armed = UINT64_MAX;
  uint64_t swap = UINT64_MAX;
  uint64_t cancel = UINT64_MAX;
  uint64_t unlock = UINT64_MAX;

  bool cancelled() const { return cancel < swap; }
  bool open_at(uint64_t setup) const {
    const uint64_t seen = setup - 1;
    if (seen < armed) return true;
    if (cancelled()) return seen >= cancel + 1;
    return seen >= unlock;
  }
};

// A served write, followed into the frames of the events on its bank
struct Landed {
  int bank = 0;
  WindowWord word;
  uint32_t value = 0;
  uint32_t prior = 0;
  uint64_t setup = 0;
  std::string what;
  long events = 0;
  bool seen = false;
  bool superseded = false;
};

struct SwapRun {
  explicit SwapRun(Bench& bench) : b(bench) {}
  Bench& b;
  std::vector<int> jet_rows;   // rows with a placed jet
  std::vector<int> jet_phis;   // phi of the placed jet of each row
  std::vector<int> jet_words;  // gain word that the jet of each row uses
  std::vector<Landed> landed;
  std::vector<WindowWord> touched;
  long served = 0;
  long refused = 0;
  long served_writes_seen = 0;
  int cal_row = 0;
  int jet_turn = 0;
};

// Add one jet of about 140 GeV in each listed row, far apart in phi, over the generated event. Jet gain word 5
// holds the bins of 96 to 191 GeV, so pile-up and the gains that the test moves keep the jet on that word.
std::vector<tcjm::RawTower> event_with_jets(Bench& b, const std::vector<int>& rows, const std::vector<int>& phis) {
  std::vector<tcjm::RawTower> towers = tcjm::generate_event(b.build, b.gen, b.rng);
  const int n_phi = b.build.n_phi;
  for (size_t i = 0; i < rows.size(); ++i) {
    const int phi = phis[i];
    for (int de = -1; de <= 1; ++de)
      for (int dp = -1; dp <= 1; ++dp) {
        const int eta = rows[i] + de;
        if (eta < 0 || eta >= b.build.n_eta) continue;
        tcjm::RawTower& t = towers[eta * n_phi + (phi + dp + n_phi) % n_phi];
        t.et = static_cast<uint16_t>(std::min(510, t.et + (de == 0 && dp == 0 ? 100 : 22)));
      }
  }
  return towers;
}

uint16_t moved_gain(uint16_t gain) { return static_cast<uint16_t>(gain < 640 ? gain + 300 : gain - 300); }

// Find, with the model, the jet gain word that the placed jet of each row uses most often
void pick_jet_words(SwapRun& run) {
  Bench& b = run.b;
  const tcjm::Bank bank = b.model_bank(b.live_bank());
  std::vector<std::array<int, 8>> hits(run.jet_rows.size(), std::array<int, 8>{});
  for (int probe = 0; probe < 8; ++probe) {
    tcjm::EventIn in;
    in.tower = event_with_jets(b, run.jet_rows, run.jet_phis);
    const auto base = tcjm::run_event(b.build, bank, in).frame;
    for (size_t i = 0; i < run.jet_rows.size(); ++i)
      for (int m = 0; m < 8; ++m) {
        tcjm::Bank moved = bank;
        auto& gains = moved.jet_gain[run.jet_rows[i]];
        gains[2 * m] = moved_gain(gains[2 * m]);
        gains[2 * m + 1] = moved_gain(gains[2 * m + 1]);
        if (tcjm::run_event(b.build, moved, in).frame != base) ++hits[i][m];
      }
  }
  run.jet_words.clear();
  for (size_t i = 0; i < run.jet_rows.size(); ++i) {
    const int best = static_cast<int>(std::max_element(hits[i].begin(), hits[i].end()) - hits[i].begin());
    if (hits[i][best] == 0) throw std::runtime_error("no jet gain word of row " + std::to_string(run.jet_rows[i]) +
                                                     " changes the model's frame");
    run.jet_words.push_back(best);
    b.note("jet at eta %d phi %d uses gain word %d in %d of 8 probe events", run.jet_rows[i], run.jet_phis[i], best,
           hits[i][best]);
  }
}

// Draw a word value whose two gains are far from those stored
uint32_t far_gains(Bench& b, uint32_t prior) {
  auto far = [&b](uint32_t gain) {
    const uint32_t step = 200 + static_cast<uint32_t>(b.rng() % 180);
    return gain < 640 ? gain + step : gain - step;
  };
  return far(prior & 0x3FFu) | (far((prior >> 16) & 0x3FFu) << 16) | (static_cast<uint32_t>(b.rng()) & ~kGainBits);
}

const StoredWord& stored(const Bench& b, int bank, const WindowWord& w) {
  const BankState& state = b.bank_state(bank);
  return w.window == Window::JetGain ? state.jet[w.row][w.word] : state.cal[w.row][w.word];
}

// Follow every landed write into the frames of its bank
void watch_frames(SwapRun& run) {
  Bench& b = run.b;
  b.on_frame = [&run, &b](const Event& e) {
    if (!e.data_known || e.expected.frame != e.frame_seen) return;
    tcjm::EventIn in;
    in.tower = e.towers;
    in.bunch = e.bunch;
    in.orbit = e.orbit;
    in.flags = e.flags;
    for (Landed& item : run.landed) {
      if (item.seen || item.superseded || e.bank != item.bank || e.edge <= item.setup) continue;
      tcjm::Bank without = e.bank_model;
      auto& gains = item.word.window == Window::JetGain ? without.jet_gain[item.word.row]
                                                        : without.cal_gain[item.word.row];
      const int m = item.word.window == Window::JetGain ? item.word.word : item.word.word - mask_words(b);
      gains[2 * m] = static_cast<uint16_t>(item.prior & 0x3FFu);
      gains[2 * m + 1] = static_cast<uint16_t>((item.prior >> 16) & 0x3FFu);
      ++item.events;
      if (tcjm::run_event(b.build, without, in).frame != e.frame_seen) item.seen = true;
    }
  };
}

// Fail a landed write that its bank's frames have not shown, and forget those resolved
void settle_landed(SwapRun& run, bool at_end) {
  Bench& b = run.b;
  std::vector<Landed> open;
  for (Landed& item : run.landed) {
    if (item.superseded) continue;
    if (item.seen) {
      ++run.served_writes_seen;
      continue;
    }
    if (item.events >= kVisibleEvents || at_end) {
      Mismatch m;
      m.what = item.what + ", frames of bank " + std::to_string(item.bank) + " after " + std::to_string(item.events) +
               " events on it";
      m.expected = "the_written_gains_" + hex_text(item.value);
      m.seen = "frames_equal_to_the_old_gains_" + hex_text(item.prior);
      b.fail(m);
      continue;
    }
    open.push_back(item);
  }
  run.landed = open;
}

// Place one window access at its setup edge and check it against the lock plan
ApbResult place(SwapRun& run, Access access, uint64_t setup, const LockPlan& plan, const std::string& label) {
  Bench& b = run.b;
  if (setup < b.edge()) throw std::runtime_error("setup edge " + text(setup) + " (" + label + ") already passed");
  b.run_until_edge(setup);
  const int idle = b.live_bank() ^ 1;
  const bool open = plan.open_at(setup);

  // Pick the word: writes go to words that the frames show, reads anywhere in the row
  WindowWord w;
  if (is_jet(access)) {
    const size_t turn = static_cast<size_t>(run.jet_turn++) % run.jet_rows.size();
    w = make_word(b, Window::JetGain, run.jet_rows[turn], run.jet_words[turn]);
  } else {
    run.cal_row = (run.cal_row + 7) % b.build.n_eta;
    w = make_word(b, Window::CalGain, run.cal_row, 0);
    if (!is_write(access) && b.rng() % 2)
      w = make_word(b, Window::CalMask, run.cal_row, static_cast<int>(b.rng() % mask_words(b)));
  }
  const StoredWord before = stored(b, idle, w);
  ApbRequest request = window_read(w);
  if (is_write(access)) request = window_write(w, far_gains(b, before.value));

  Answer answer = refused();
  if (open) {
    answer = served(Bench::WINDOW_WAITS);
    answer.compare_data = !is_write(access) && before.known;
    answer.rdata = before.value & stored_bits(w);
  }
  const std::string what = word_name(w) + " set up at " + label + " (edge " + text(setup) + ")";
  ApbResult result = expect_access_at(b, request, setup, answer, what);
  open ? ++run.served : ++run.refused;
  run.touched.push_back(w);

  // Follow a served write into the idle bank of its setup edge
  if (open && is_write(access)) {
    for (Landed& item : run.landed)
      if (item.bank == idle && address_of(item.word) == address_of(w)) item.superseded = true;
    Landed item;
    item.bank = idle;
    item.word = w;
    item.value = request.wdata & stored_bits(w);
    item.prior = before.value & stored_bits(w);
    item.setup = setup;
    item.what = "write " + what + " into bank " + std::to_string(idle);
    run.landed.push_back(item);
  }
  return result;
}

Access access_at(int phase, int index) { return kAccessOrder[(phase + index) % 4]; }

// Read back every word the round touched from the idle bank, as the model holds it
void read_touched(SwapRun& run, const std::string& what) {
  Bench& b = run.b;
  const int idle = b.live_bank() ^ 1;
  for (const WindowWord& w : run.touched) {
    const StoredWord& word = stored(b, idle, w);
    Answer answer = served(Bench::WINDOW_WAITS);
    answer.compare_data = word.known;
    answer.rdata = word.value & stored_bits(w);
    expect_access(b, window_read(w), answer, word_name(w) + " read back " + what);
  }
  run.touched.clear();
}

ApbRequest register_write(uint32_t addr, uint32_t value) {
  ApbRequest request;
  request.write = true;
  request.addr = addr;
  request.wdata = value;
  return request;
}

void expect_status(Bench& b, uint32_t expected, const std::string& what) {
  const uint32_t mask = TCJ_STATUS_LIVE_BANK | TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED;
  ApbResult result = b.apb_read(TCJ_STATUS, false);
  if (result.error || (result.rdata & mask) != expected) {
    Mismatch m;
    m.what = "STATUS lock and bank bits " + what + " (read completing at edge " + text(result.edge) + ")";
    m.expected = hex_text(expected);
    m.seen = result.error ? std::string("PSLVERR") : hex_text(result.rdata & mask);
    b.fail(m);
  }
}

uint32_t bank_bit(int bank) { return bank ? TCJ_STATUS_LIVE_BANK : 0u; }

// Follow a swap into the refill and place accesses at the unlock edge u: u - 1 and u + 1, or u and u + 2
void through_refill(SwapRun& run, LockPlan& plan, int phase, int parity, int live_before) {
  Bench& b = run.b;
  b.run_until_edge(plan.swap + 3);
  b.check(b.last_swap_edge() == plan.swap, "banks swapped at edge " + text(plan.swap));
  expect_status(b, bank_bit(live_before ^ 1) | TCJ_STATUS_IDLE_LOCKED, "after the swap");
  b.expect_read(TCJ_IRQ_STATUS, TCJ_IRQ_SWAP, TCJ_IRQ_SWAP | TCJ_IRQ_UNLOCK);

  // Probe through the drain and the copy event until the unlock edge is near
  int index = 8;
  while (b.unlock_edge_prediction() == 0 || b.edge() + 24 < b.unlock_edge_prediction()) {
    place(run, access_at(phase, index++), b.edge(), plan, "the drain or the refill");
    b.run(static_cast<long>(b.rng() % 12));
  }
  plan.unlock = b.unlock_edge_prediction();
  const uint64_t first = plan.unlock - 1 + static_cast<uint64_t>(parity);
  b.note("the lock ends at edge u = %s, accesses set up at %s", text(plan.unlock).c_str(),
         parity ? "u and u + 2" : "u - 1 and u + 1");
  place(run, access_at(phase, 0), first, plan, parity ? "u" : "u - 1");
  place(run, access_at(phase, 1), first + 2, plan, parity ? "u + 2" : "u + 1");
  b.expect_read(TCJ_IRQ_STATUS, TCJ_IRQ_SWAP | TCJ_IRQ_UNLOCK, TCJ_IRQ_SWAP | TCJ_IRQ_UNLOCK);
  expect_status(b, bank_bit(live_before ^ 1), "after the unlock edge");
}

// Served writes into the idle bank and an ARM write that completes one edge after the counter advances, the
// closest that a served access and a swap can come: s = a - 1 + 2 * ORBIT_LENGTH
LockPlan arm_closest(SwapRun& run, int phase) {
  Bench& b = run.b;
  LockPlan open;
  const uint64_t advance = b.next_marker_edge(b.edge() + 4 * (Bench::WINDOW_WAITS + 2) + 8);
  const uint64_t arm_setup = advance;
  const uint64_t jet_setup = arm_setup - 1 - static_cast<uint64_t>(Bench::WINDOW_WAITS + 1);
  const uint64_t cal_setup = jet_setup - 1 - static_cast<uint64_t>(Bench::WINDOW_WAITS + 1);
  b.run_until_edge(cal_setup);
  const uint32_t counter = b.orbit();
  place(run, phase % 2 ? Access::JetWrite : Access::CalWrite, cal_setup, open, "two accesses before the ARM write");
  place(run, phase % 2 ? Access::CalWrite : Access::JetWrite, jet_setup, open, "the edge before the ARM write");

  // ARM names the counter before the advance plus two, which is one orbit ahead once it completes
  ApbRequest request = register_write(TCJ_ARM, counter + 2);
  Answer answer;
  answer.waits = kRegisterWaits;
  ApbResult armed = expect_access_at(b, request, arm_setup, answer,
                                     "ARM for orbit " + std::to_string(counter + 2) + " set up at the advance edge");
  LockPlan plan;
  plan.armed = armed.edge;
  plan.swap = b.orbit_edge(counter + 2);
  const uint64_t period = 2 * static_cast<uint64_t>(b.orbit_length());
  b.check(plan.swap == armed.edge - 1 + period,
          "swap one orbit after the advance, expected edge " + text(armed.edge - 1 + period) + ", model " +
              text(plan.swap));
  b.note("ARM for orbit %u completed at edge a = %s, swap at edge s = %s", counter + 2, text(armed.edge).c_str(),
         text(plan.swap).c_str());
  return plan;
}

void swap_round(SwapRun& run, int phase, int parity) {
  Bench& b = run.b;
  const int live = b.live_bank();
  b.note("swap round, accesses set up from s - %d to s + %d every second edge, a %s first", 6 - parity, 6 + parity,
         is_write(access_at(phase, 1)) ? "write" : "read");
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_SWAP | TCJ_IRQ_UNLOCK);
  LockPlan plan = arm_closest(run, phase);
  place(run, access_at(phase, 0), b.edge(), plan, "the edge after the ARM write");

  // Setup edges from six edges before s to six edges after s + 1
  int index = 1;
  for (int offset = parity - 6; offset <= 7; offset += 2) {
    std::string label = "s " + std::string(offset < 0 ? "- " : "+ ") + std::to_string(offset < 0 ? -offset : offset);
    place(run, access_at(phase, index++), plan.swap + static_cast<uint64_t>(static_cast<int64_t>(offset)), plan,
          offset == 0 ? "s" : label);
  }
  through_refill(run, plan, phase, parity, live);
  read_touched(run, "after the unlock");
  b.run_events(2);
  settle_landed(run, false);
}

// ARM_CANCEL completing at s - 1, s or s + 1, with accesses set up five and three edges before it and after it
void cancel_round(SwapRun& run, int cancel_offset, int phase, int parity) {
  Bench& b = run.b;
  const int live = b.live_bank();
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_SWAP | TCJ_IRQ_UNLOCK);
  away_from_marker(b, 40);
  LockPlan open;
  place(run, access_at(phase, 0), b.edge(), open, "the lock open before the ARM write");
  ApbResult armed;
  const uint32_t target = arm(b, &armed);
  if (armed.error) throw std::runtime_error("ARM write refused");
  LockPlan plan;
  plan.armed = armed.edge;
  plan.swap = b.orbit_edge(target);
  plan.cancel = plan.swap + static_cast<uint64_t>(static_cast<int64_t>(cancel_offset));
  const std::string at = cancel_offset == 0 ? "s" : (cancel_offset < 0 ? "s - 1" : "s + 1");
  b.note("ARM_CANCEL to complete at edge c = %s (%s), accesses after it from c + %d", text(plan.cancel).c_str(),
         at.c_str(), parity + 1);

  place(run, access_at(phase, 1), plan.cancel - 5, plan, "c - 5");
  place(run, access_at(phase, 2), plan.cancel - 3, plan, "c - 3");
  ApbResult cancelled = b.apb_at(register_write(TCJ_ARM_CANCEL, 1), plan.cancel);
  b.check(!cancelled.error && cancelled.edge == plan.cancel,
          "ARM_CANCEL served at edge " + text(plan.cancel) + ", seen " + (cancelled.error ? "PSLVERR" : "OKAY") +
              " at edge " + text(cancelled.edge));

  // Three accesses after the cancel, the first at c + 1 or c + 2 and the others back to back
  uint64_t setup = plan.cancel + 1 + static_cast<uint64_t>(parity);
  for (int index = 3; index < 6; ++index) {
    place(run, access_at(phase, index), setup, plan, "c + " + std::to_string(setup - plan.cancel));
    setup = b.edge();
  }

  if (plan.cancelled()) {
    b.run_until_edge(plan.swap + 3);
    b.check(b.last_swap_edge() != plan.swap, "no swap at edge " + text(plan.swap) + " after the cancel");
    expect_status(b, bank_bit(live), "after a cancel at " + at);
    b.expect_read(TCJ_IRQ_STATUS, TCJ_IRQ_UNLOCK, TCJ_IRQ_SWAP | TCJ_IRQ_UNLOCK);
  } else {
    through_refill(run, plan, phase, parity, live);
  }
  read_touched(run, "after the cancel at " + at);
  b.run_events(2);
  settle_landed(run, false);
}

SwapRun& prepare(SwapRun& run) {
  Bench& b = run.b;
  start(b);
  const int h = (b.build.jet_win - 1) / 2;
  for (int row = h + 1; row < b.build.n_eta; row += b.build.jet_win + 1) run.jet_rows.push_back(row);

  // Place each jet where neither bank masks a tower of its core, far from the others in phi
  const tcjm::Bank banks[] = {b.model_bank(0), b.model_bank(1)};
  for (size_t i = 0; i < run.jet_rows.size(); ++i) {
    const int row = run.jet_rows[i];
    int phi = static_cast<int>(5 + 21 * i) % b.build.n_phi;
    auto dead = [&](int centre) {
      for (const tcjm::Bank& bank : banks)
        for (int de = -1; de <= 1; ++de)
          for (int dp = -1; dp <= 1; ++dp) {
            const int eta = row + de;
            if (eta >= 0 && eta < b.build.n_eta && bank.cal_mask[eta][(centre + dp + b.build.n_phi) % b.build.n_phi])
              return true;
          }
      return false;
    };
    for (int tries = 0; dead(phi) && tries < b.build.n_phi; ++tries) phi = (phi + 1) % b.build.n_phi;
    run.jet_phis.push_back(phi);
  }
  const std::vector<int> rows = run.jet_rows, phis = run.jet_phis;

  // Keep one generated jet, so that the placed jets are rarely crowded out in the smallest build
  b.gen.n_jets = 1;
  b.source = [&b, rows, phis](const Event&) { return event_with_jets(b, rows, phis); };
  pick_jet_words(run);
  watch_frames(run);
  return run;
}

// Make every landed write live, then check that the frames showed each one
void finish_swaps(SwapRun& run) {
  Bench& b = run.b;
  b.note("a last update, so that every landed write is live");
  b.arm_ahead(2);
  b.wait_unlock();
  b.run_events(kVisibleEvents + 4);
  b.drain();
  settle_landed(run, true);
  b.on_frame = nullptr;
  b.note("%ld window accesses served and %ld refused, %ld served writes seen in the frames", run.served,
         run.refused, run.served_writes_seen);
  b.check(run.refused > 0 && run.served > 0 && run.served_writes_seen > 0, "accesses of both outcomes placed");
}

void window_swap(Bench& b) {
  SwapRun run(b);
  prepare(run);
  for (int parity = 0; parity < 2; ++parity)
    for (int phase = 0; phase < 4; ++phase) swap_round(run, phase, parity);
  finish_swaps(run);
}

void window_swap_cancel(Bench& b) {
  SwapRun run(b);
  prepare(run);
  for (int cancel_offset = -1; cancel_offset <= 1; ++cancel_offset)
    for (int parity = 0; parity < 2; ++parity)
      for (int phase = 0; phase < 4; ++phase) cancel_round(run, cancel_offset, phase, parity);
  finish_swaps(run);
}

// ARM values around the smallest accepted difference and the signed wrap

// Write ARM as the counter O plus a difference, where O is what an ORBIT read completing with it returns, and
// return the value written
uint32_t arm_write(Bench& b, uint32_t difference, bool accept, uint32_t last_accepted, const std::string& where,
                   bool pending = false) {
  away_from_marker(b, 16);
  const uint32_t counter = b.orbit();
  b.expect_read(TCJ_ORBIT, counter);
  const uint32_t value = counter + difference;
  ApbRequest request = register_write(TCJ_ARM, value);
  Answer answer;
  answer.waits = kRegisterWaits;
  answer.error = !accept;
  const std::string name = "ARM " + hex_text(value) + " with O = " + hex_text(counter) + " (ARM - O = " +
                           std::to_string(static_cast<int32_t>(difference)) + ") " + where;
  ApbResult result = expect_access(b, request, answer, name);
  b.note("%s: %s", name.c_str(), result.error ? "PSLVERR" : "accepted");

  // A read completing two edges after the write sees the lock it set
  const uint32_t lock = accept || pending ? TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED : 0u;
  expect_status(b, bank_bit(b.live_bank()) | lock, "after " + name);
  b.expect_read(TCJ_ARM, accept ? value : last_accepted);
  return value;
}

void cancel_arm(Bench& b, const std::string& what) {
  const int live = b.live_bank();
  ApbResult cancelled = b.apb(register_write(TCJ_ARM_CANCEL, 1));
  b.check(!cancelled.error, "ARM_CANCEL served " + what);
  b.run(2);
  expect_status(b, bank_bit(live), "after the cancel " + what);
  b.expect_read(TCJ_IRQ_STATUS, TCJ_IRQ_UNLOCK, TCJ_IRQ_SWAP | TCJ_IRQ_UNLOCK);
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_SWAP | TCJ_IRQ_UNLOCK);
}

// STATUS reads completing at x + 2 and x + 4 around an orbit advance at edge x
void expect_advance(Bench& b, uint64_t x, uint32_t before, uint32_t after, const std::string& what) {
  const uint32_t mask = TCJ_STATUS_LIVE_BANK | TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED;
  ApbRequest read;
  read.addr = TCJ_STATUS;
  read.check_data = false;
  for (uint64_t offset : {2u, 4u}) {
    ApbResult result = b.apb_at(read, x + offset);
    const uint32_t expected = offset == 2 ? before : after;
    if (result.error || result.edge != x + offset || (result.rdata & mask) != expected) {
      Mismatch m;
      m.what = "STATUS completing at edge " + text(x + offset) + " = x + " + std::to_string(offset) + ", " + what;
      m.expected = hex_text(expected) + "_at_edge_" + text(x + offset);
      m.seen =
          (result.error ? std::string("PSLVERR") : hex_text(result.rdata & mask)) + "_at_edge_" + text(result.edge);
      b.fail(m);
    }
  }
}

// An accepted ARM swaps at the advance to its orbit and at no earlier advance
void expect_swap_at(Bench& b, uint32_t target, const std::string& what) {
  const int live = b.live_bank();
  const uint32_t armed = TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED;
  while (static_cast<int32_t>(target - b.orbit()) > 1) {
    const uint64_t x = b.orbit_edge(b.orbit() + 1);
    b.note("%s: advance to orbit %u at edge %s, no swap", what.c_str(), b.orbit() + 1, text(x).c_str());
    expect_advance(b, x, bank_bit(live) | armed, bank_bit(live) | armed, what + ", advance before the armed orbit");
  }
  const uint64_t swap = b.orbit_edge(target);
  b.note("%s: advance to orbit %u at edge %s, the swap", what.c_str(), target, text(swap).c_str());
  expect_advance(b, swap, bank_bit(live) | armed, bank_bit(live ^ 1) | TCJ_STATUS_IDLE_LOCKED,
                 what + ", advance to the armed orbit");
  b.check(b.last_swap_edge() == swap, what + ": swap at edge " + text(swap));
  b.wait_unlock();
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_SWAP | TCJ_IRQ_UNLOCK);
}

// Differences that are refused, then the largest accepted one, which a cancel withdraws
uint32_t arm_differences(Bench& b, uint32_t last, const std::string& where) {
  const uint32_t refused_differences[] = {0xFFFFFFFFu, 0u, 1u, 0x80000000u, 0x80000001u};
  for (uint32_t difference : refused_differences) arm_write(b, difference, false, last, where);
  const uint32_t far = arm_write(b, 0x7FFFFFFFu, true, last, where);
  expect_access(b, window_read(make_word(b, Window::JetGain, 0, 0)), refused(),
                "jet gain window while armed far ahead");
  arm_write(b, 2, false, far, "while the first is pending " + where, true);
  return far;
}

void arm_boundary(Bench& b) {
  start(b);
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_SWAP | TCJ_IRQ_UNLOCK);
  uint32_t last = b.apb_read(TCJ_ARM).rdata;

  b.note("ARM - O from -1 to 3 and at the signed wrap, with the counter at %u", b.orbit());
  last = arm_differences(b, last, "in traffic");
  const uint32_t far = last;
  const int live = b.live_bank();
  b.note("ARM %u orbits ahead held through two advances", 0x7FFFFFFFu);
  for (int advance = 0; advance < 2; ++advance) {
    const uint64_t x = b.orbit_edge(b.orbit() + 1);
    const uint32_t armed = bank_bit(live) | TCJ_STATUS_ARM_PENDING | TCJ_STATUS_IDLE_LOCKED;
    expect_advance(b, x, armed, armed, "armed 2^31 - 1 orbits ahead");
  }
  b.expect_read(TCJ_ARM, far);
  cancel_arm(b, "of the far arm");

  for (uint32_t ahead : {2u, 3u}) {
    last = arm_write(b, ahead, true, last, "in traffic");
    expect_swap_at(b, last, "ARM - O = " + std::to_string(ahead));
  }

  // rst_n clears the counter, and the reset orbit length keeps it at zero under the test's markers
  b.note("rst_n, so that the orbit counter is zero");
  const uint32_t length = static_cast<uint32_t>(b.orbit_length());
  b.set_rst_n(false);
  b.run(4);
  b.set_rst_n(true);
  b.run(2);
  b.check(b.orbit() == 0, "orbit counter zero after rst_n");
  last = arm_differences(b, 0, "with the counter at zero");
  cancel_arm(b, "of the far arm after rst_n");
  last = arm_write(b, 2, true, last, "with the counter at zero");

  // Restore the orbit length, so that the counter advances to the armed orbit
  restore_after_rst_n(b, length);
  if (b.orbit() < 2)
    expect_swap_at(b, 2, "ARM 2 written with the counter at zero");
  else
    b.check(false, "the counter passed orbit 2 while the orbit length was restored");

  b.note("ARM - O at the signed wrap with the counter at %u", b.orbit());
  last = arm_differences(b, last, "after the restore");
  cancel_arm(b, "of the far arm after the restore");
  b.run_events(3);
  b.drain();
}

}  // namespace

void test_window_swap(Bench& b) { window_swap(b); }
void test_window_swap_cancel(Bench& b) { window_swap_cancel(b); }
void test_arm_boundary(Bench& b) { arm_boundary(b); }

}  // namespace tcjtb

// Window accesses cut by rst_n for one edge, and window accesses at every phase of an event

namespace tcjtb {

namespace {

enum class CutKind { CalRead, CalWrite, JetRead, JetWrite };
constexpr CutKind kCutKinds[] = {CutKind::CalRead, CutKind::CalWrite, CutKind::JetRead, CutKind::JetWrite};

// Pull rst_n low at edge low alone, so that edge R = low + 1 can take the next setup phase
ApbResult access_cut_one_edge(Bench& b, const ApbRequest& request, uint64_t setup, uint64_t low) {
  if (low < b.edge() + 1) throw std::runtime_error("rst_n edge " + text(low) + " already passed");
  b.before_edge = [&b, low](uint64_t at) {
    if (at + 1 == low) b.set_rst_n(false);
    if (at == low) b.set_rst_n(true);
  };
  ApbResult result = b.apb_at(request, setup + 1);
  b.run_until_edge(low + 1);
  b.before_edge = nullptr;
  return result;
}

WindowWord other_word_in_row(Bench& b, const WindowWord& w) {
  WindowWord other = w;
  const int count = w.window == Window::CalMask ? mask_words(b) : 8;
  while (address_of(other) == address_of(w) && count > 1) {
    const int index = static_cast<int>(b.rng() % count);
    other = make_word(b, w.window, w.row, index);
  }
  return other;
}

// Put one window word into a model bank
void set_model_word(const Bench& b, tcjm::Bank& bank, const WindowWord& w, uint32_t value) {
  if (w.window == Window::CalMask) {
    for (int bit = 0; bit < 32; ++bit) bank.cal_mask[w.row][32 * w.word + bit] = (value >> bit) & 1;
    return;
  }
  auto& gains = w.window == Window::JetGain ? bank.jet_gain[w.row] : bank.cal_gain[w.row];
  const int m = w.window == Window::JetGain ? w.word : w.word - mask_words(b);
  gains[2 * m] = static_cast<uint16_t>(value & 0x3FFu);
  gains[2 * m + 1] = static_cast<uint16_t>((value >> 16) & 0x3FFu);
}

// Every word of the first row, which the calibration holds in flops, the second, which it reads ahead in both
// banks, and the last
std::vector<WindowWord> edge_row_words(Bench& b) {
  std::vector<WindowWord> words;
  for (int row : {0, 1, b.build.n_eta - 1}) {
    for (int w = 0; w < mask_words(b); ++w) words.push_back(make_word(b, Window::CalMask, row, w));
    for (int m = 0; m < 8; ++m) words.push_back(make_word(b, Window::CalGain, row, m));
    for (int m = 0; m < 8; ++m) words.push_back(make_word(b, Window::JetGain, row, m));
  }
  return words;
}

// A new value that the frames can show: a few more dead towers, or gains far from those stored
uint32_t changed_value(Bench& b, const WindowWord& w, uint32_t prior) {
  if (w.window != Window::CalMask) return far_gains(b, prior);
  uint32_t mask = prior;
  while (mask == prior)
    for (int bit = 0; bit < 32; ++bit)
      if (b.rng() % 6 == 0) mask ^= 1u << bit;
  return mask;
}

// A written row that has gone live, with the values it replaced
struct RowChange {
  int bank = 0;
  int row = 0;
  std::vector<std::pair<WindowWord, uint32_t>> prior;
  long events = 0;
  long changed = 0;
};

// Count the frames of each changed row's bank that the replaced values would have changed
void watch_rows(Bench& b, std::vector<RowChange>& changes) {
  b.on_frame = [&b, &changes](const Event& e) {
    if (!e.data_known || e.played || e.expected.frame != e.frame_seen) return;
    tcjm::EventIn in;
    in.tower = e.towers;
    in.bunch = e.bunch;
    in.orbit = e.orbit;
    in.flags = e.flags;
    for (RowChange& change : changes) {
      if (e.bank != change.bank) continue;
      tcjm::Bank without = e.bank_model;
      for (auto& item : change.prior) set_model_word(b, without, item.first, item.second);
      ++change.events;
      if (tcjm::run_event(b.build, without, in).frame != e.frame_seen) ++change.changed;
    }
  };
}

void expect_word(Bench& b, const WindowWord& w, uint32_t value, const std::string& what) {
  expect_access(b, window_read(w), served_read(value), word_name(w) + " " + what);
}

void window_reset_edges(Bench& b) {
  start(b);
  const uint32_t length = static_cast<uint32_t>(b.orbit_length());
  const int n = b.build.n_eta;

  // Make bank 1 idle before and after every rst_n below
  b.note("rst_n, so that bank 1 is idle through every case");
  b.set_rst_n(false);
  b.run(4);
  b.set_rst_n(true);
  b.run(2);
  restore_after_rst_n(b, length);
  b.check(b.live_bank() == 0, "bank 0 live after rst_n");

  const uint64_t complete = static_cast<uint64_t>(kServedWaits) + 1;
  long abandoned = 0, answered = 0, first_edge_accesses = 0;
  std::vector<WindowWord> cut_writes;
  std::vector<RowChange> first_row(1);
  first_row.front().bank = 1;
  first_row.front().row = 0;
  for (CutKind kind : kCutKinds) {
    const bool write = kind == CutKind::CalWrite || kind == CutKind::JetWrite;
    const bool jet = kind == CutKind::JetRead || kind == CutKind::JetWrite;
    for (uint64_t offset = 0; offset <= complete + 1; ++offset) {
      // Draw a word, in the first or the last row half of the time. The calibration writes cut at setup + 1 to
      // setup + 3 take row 0, which the calibration also holds in flops, in a mask word or the gain word of the
      // lowest ET bins, so that the frames show them once the bank is live.
      Window window = jet ? Window::JetGain : (b.rng() % 2 ? Window::CalGain : Window::CalMask);
      const int row_pick = static_cast<int>(b.rng() % 4);
      int row = row_pick == 0 ? 0 : (row_pick == 1 ? n - 1 : static_cast<int>(b.rng() % n));
      const int count = window == Window::CalMask ? mask_words(b) : 8;
      int index = static_cast<int>(b.rng() % count);
      if (kind == CutKind::CalWrite && offset >= 1 && offset <= 3) {
        window = offset == 2 ? Window::CalGain : Window::CalMask;
        row = 0;
        index = offset == 2 ? 0 : static_cast<int>(b.rng() % mask_words(b));
      }
      const WindowWord w = make_word(b, window, row, index);
      const WindowWord neighbour = other_word_in_row(b, w);
      const StoredWord before = stored(b, 1, w);
      uint32_t value = static_cast<uint32_t>(b.rng());
      if ((value & stored_bits(w)) == (before.value & stored_bits(w))) value ^= 1;

      const uint64_t setup = b.edge() + 4;
      const uint64_t low = setup + offset;
      const uint64_t first = low + 1;
      const std::string what = std::string(write ? "write " : "read ") + word_name(w) + " set up at edge " +
                               text(setup) + ", rst_n low at edge " + text(low) + " alone (setup + " +
                               std::to_string(offset) + ")";
      b.note("%s", what.c_str());
      const ApbRequest request = write ? window_write(w, value) : window_read(w);
      ApbResult result = access_cut_one_edge(b, request, setup, low);

      // Check the cut access, answered only when pready is high before the first edge with rst_n low
      if (offset >= complete) {
        Answer answer = served();
        answer.compare_data = !write && before.known;
        answer.rdata = before.value & stored_bits(w);
        compare(b, request, setup, answer, result, what);
        b.check(!result.abandoned, what + ": the access completes with its answer");
        ++answered;
      } else {
        b.check(result.abandoned && result.edge == low,
                what + ": the transfer is abandoned at edge " + text(low) + " without an answer, seen " +
                    (result.abandoned ? "abandoned at edge " : "an answer at edge ") + text(result.edge));
        ++abandoned;
      }
      const bool written = write && offset >= 1;
      const uint32_t expected = written ? value & stored_bits(w) : before.value & stored_bits(w);
      b.check(stored(b, 1, w).value == expected,
              what + ": the bench holds " + hex_text(stored(b, 1, w).value) + ", expected " + hex_text(expected));
      if (write) cut_writes.push_back(w);

      // Keep the value each written word of calibration row 0 had first
      bool seen_before = false;
      for (auto& item : first_row.front().prior) seen_before = seen_before || address_of(item.first) == address_of(w);
      if (written && w.row == 0 && w.window != Window::JetGain && !seen_before)
        first_row.front().prior.push_back({w, before.value & stored_bits(w)});

      // Set up a read of the same word, a read of the other window or a register read at edge R
      const int variant = static_cast<int>((offset + static_cast<uint64_t>(kind)) % 3);
      const std::string at_first = " set up at edge R = " + text(first) + " after " + what;
      if (b.edge() != first) throw std::runtime_error("edge R " + text(first) + " missed");
      if (variant == 0) {
        expect_access_at(b, window_read(w), first, served_read(expected), word_name(w) + at_first);
      } else if (variant == 1) {
        const Window other_window = jet ? Window::CalGain : Window::JetGain;
        const WindowWord other = make_word(b, other_window, row, static_cast<int>(b.rng() % 8));
        const StoredWord kept = stored(b, 1, other);
        Answer answer = served_read(kept.value & stored_bits(other));
        answer.compare_data = kept.known;
        expect_access_at(b, window_read(other), first, answer, word_name(other) + at_first);
        expect_word(b, w, expected, "right after the access at edge R");
      } else {
        ApbRequest id;
        id.addr = TCJ_ID;
        Answer answer;
        answer.waits = kRegisterWaits;
        answer.compare_data = true;
        answer.rdata = TCJ_ID_VALUE;
        expect_access_at(b, id, first, answer, "ID" + at_first);
        expect_word(b, w, expected, "right after a register read at edge R");
      }
      ++first_edge_accesses;

      // Read the other word of the row
      const StoredWord side = stored(b, 1, neighbour);
      Answer side_answer = served_read(side.value & stored_bits(neighbour));
      side_answer.compare_data = side.known;
      expect_access(b, window_read(neighbour), side_answer, word_name(neighbour) + " beside " + what);
      restore_after_rst_n(b, length);
    }
  }
  // Cut a refused access to an unused word of a calibration row. It has no wait state, so rst_n at its setup edge
  // drops it and rst_n one edge later leaves its PSLVERR.
  for (uint64_t offset = 0; offset <= 2; ++offset)
    for (bool write : {false, true}) {
      const int row = static_cast<int>(b.rng() % n);
      const uint32_t unused = TCJ_CAL_ROW(row, mask_words(b) + 8);
      ApbRequest request;
      request.write = write;
      request.addr = unused;
      request.wdata = static_cast<uint32_t>(b.rng());
      const uint64_t setup = b.edge() + 4;
      const uint64_t low = setup + offset;
      const std::string what = std::string(write ? "write" : "read") + " of unused window address " +
                               hex_text(unused) + " set up at edge " + text(setup) + ", rst_n low at edge " +
                               text(low) + " alone (setup + " + std::to_string(offset) + ")";
      b.note("%s", what.c_str());
      ApbResult result = access_cut_one_edge(b, request, setup, low);
      if (offset >= 1) {
        compare(b, request, setup, refused(), result, what);
        ++answered;
      } else {
        b.check(result.abandoned && result.edge == low,
                what + ": the transfer is abandoned at edge " + text(low) + " without an answer, seen " +
                    (result.abandoned ? "abandoned at edge " : "an answer at edge ") + text(result.edge));
        ++abandoned;
      }

      // Read the row's first gain word at edge R
      const WindowWord w = make_word(b, Window::CalGain, row, 0);
      const StoredWord kept = stored(b, 1, w);
      Answer answer = served_read(kept.value & stored_bits(w));
      answer.compare_data = kept.known;
      expect_access_at(b, window_read(w), low + 1, answer, word_name(w) + " set up at edge R after " + what);
      ++first_edge_accesses;
      restore_after_rst_n(b, length);
    }
  b.note("%ld cut accesses abandoned, %ld answered, %ld accesses at edge R", abandoned, answered,
         first_edge_accesses);
  b.check(abandoned == 26 && answered == 12 && first_edge_accesses == 38, "every case ran");

  // Make the written words live, and follow calibration row 0, decoded from its held copy, into the frames
  b.note("arming bank 1, which holds the words of the cut writes");
  watch_rows(b, first_row);
  b.arm_ahead(2);
  b.wait_unlock();
  b.check(b.live_bank() == 1, "bank 1 live after the update");
  for (const WindowWord& w : cut_writes) {
    const StoredWord copied = stored(b, 0, w);
    Answer answer = served_read(copied.value & stored_bits(w));
    answer.compare_data = copied.known;
    expect_access(b, window_read(w), answer, word_name(w) + " copied into bank 0 after the update");
  }
  b.run_events(4);
  b.drain();
  b.on_frame = nullptr;
  const RowChange& change = first_row.front();
  b.note("calibration row 0 of bank 1: %ld of %ld frames differ from the row before the cut writes", change.changed,
         change.events);
  b.check(!change.prior.empty() && change.changed > 0, "frames of bank 1 show the cut writes into calibration row 0");
}

}  // namespace

void test_window_reset_edges(Bench& b) { window_reset_edges(b); }

}  // namespace tcjtb

namespace tcjtb {

namespace {

void window_event_edges(Bench& b) {
  start(b);
  const int n = b.build.n_eta;
  const std::vector<WindowWord> words = edge_row_words(b);
  std::vector<RowChange> changes;
  std::vector<RowChange> refilled;
  long served_count = 0;

  for (int pass = 0; pass < 2; ++pass) {
    const int live = b.live_bank();
    const int idle = live ^ 1;
    b.note("pass %d: window accesses to rows 0, 1 and %d of bank %d at every edge of an event", pass, n - 1, idle);
    std::vector<RowChange> pass_changes;
    for (int row : {0, n - 1}) {
      RowChange change;
      change.bank = idle;
      change.row = row;
      for (const WindowWord& w : words)
        if (w.row == row && w.window != Window::JetGain)
          change.prior.push_back({w, stored(b, idle, w).value & stored_bits(w)});
      pass_changes.push_back(change);
    }

    // Set up a write at each edge E_k + offset of one event and a read at the same offset of the next
    size_t next_write = 0, next_read = 0;
    long k = b.next_event_index() + 2;
    for (int offset = -2; offset <= n + 1; ++offset) {
      for (int access = 0; access < 2; ++access) {
        while (b.predict_event_edge(k) + static_cast<uint64_t>(offset + 4) <= b.edge() + 4) ++k;
        const uint64_t setup = b.predict_event_edge(k) + static_cast<uint64_t>(offset + 4) - 4;
        const bool write = access == 0;
        const WindowWord& w = write ? words[next_write++ % words.size()] : words[(7 * next_read++ + 3) % words.size()];
        const StoredWord before = stored(b, idle, w);
        const std::string what = word_name(w) + " in bank " + std::to_string(idle) + " set up at E_k " +
                                 (offset < 0 ? "- " : "+ ") + std::to_string(offset < 0 ? -offset : offset) +
                                 " of event " + std::to_string(k) + " (edge " + text(setup) + ")";
        if (write) {
          const uint32_t value = changed_value(b, w, before.value & stored_bits(w));
          expect_access_at(b, window_write(w, value), setup, served(), what);
        } else {
          Answer answer = served_read(before.value & stored_bits(w));
          answer.compare_data = before.known;
          expect_access_at(b, window_read(w), setup, answer, what);
        }
        ++served_count;
        ++k;
      }
    }

    // Write the words the sweep did not reach, then read every word back to back
    for (; next_write < words.size(); ++next_write) {
      const WindowWord& w = words[next_write];
      const uint32_t value = changed_value(b, w, stored(b, idle, w).value & stored_bits(w));
      expect_access(b, window_write(w, value), served(), word_name(w) + " in bank " + std::to_string(idle));
      ++served_count;
    }
    for (const WindowWord& w : words) {
      const StoredWord word = stored(b, idle, w);
      Answer answer = served_read(word.value & stored_bits(w));
      answer.compare_data = word.known;
      expect_access(b, window_read(w), answer, word_name(w) + " in bank " + std::to_string(idle) + " read back");
      ++served_count;
    }

    // Make the bank live. The scoreboard compares every frame with the model of the new rows, and the first row
    // is decoded from its held copy
    b.note("arming bank %d with its new first, second and last rows", idle);
    for (RowChange& change : pass_changes) changes.push_back(change);
    refilled.clear();
    for (RowChange change : pass_changes) {
      change.bank = live;
      change.prior.clear();
      for (const WindowWord& w : words)
        if (w.row == change.row && w.window != Window::JetGain)
          change.prior.push_back({w, stored(b, live, w).value & stored_bits(w)});
      refilled.push_back(change);
    }
    watch_rows(b, changes);
    b.arm_ahead(2);
    b.wait_unlock();
    b.check(b.live_bank() == idle, "bank " + std::to_string(idle) + " live after the update");

    // Read the refill's copy in the other bank
    for (const WindowWord& w : words) {
      const StoredWord word = stored(b, live, w);
      Answer answer = served_read(word.value & stored_bits(w));
      answer.compare_data = word.known;
      expect_access(b, window_read(w), answer,
                    word_name(w) + " copied into bank " + std::to_string(live) + " by the refill");
      ++served_count;
    }
    b.run_events(6);
  }

  // Make live the bank whose rows, the held first row included, came from the refill alone
  b.note("arming bank %d, whose first and last rows come from the refill alone", b.live_bank() ^ 1);
  for (const RowChange& change : refilled) changes.push_back(change);
  watch_rows(b, changes);
  b.arm_ahead(2);
  b.wait_unlock();
  b.run_events(6);
  b.drain();
  b.on_frame = nullptr;

  // Require frames that show the new first and last rows of each bank
  for (const RowChange& change : changes) {
    b.note("row %d of bank %d: %ld of %ld frames differ from the replaced row", change.row, change.bank,
           change.changed, change.events);
    b.check(change.changed > 0, "frames of bank " + std::to_string(change.bank) + " show the new calibration row " +
                                    std::to_string(change.row));
  }
  b.note("%ld window accesses served", served_count);
}

}  // namespace

void test_window_event_edges(Bench& b) { window_event_edges(b); }

}  // namespace tcjtb
