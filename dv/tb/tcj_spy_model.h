// Spy model and shared spy test helpers

#ifndef TCJ_SPY_MODEL_H
#define TCJ_SPY_MODEL_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "tcj_bench.h"
#include "tcj_evgen.h"
#include "tcj_model.h"
#include "tcj_regs.h"
#include "tcj_tests.h"

namespace tcjtb {

namespace spy {

using Towers = std::vector<tcjm::RawTower>;

constexpr uint32_t kSpyEnd = 0x6000;
constexpr uint32_t kRecordBase = 0x3100;
constexpr uint32_t kInBase = 0x4000;
constexpr uint32_t kFrameBase = 0x5000;
constexpr uint32_t kCondMask = 0x30FFFu;
constexpr uint32_t kPlayCfgMask = 0xFFFF1FFFu;

inline std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

inline uint32_t strobe_mask(uint8_t strb) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; ++i)
    if ((strb >> i) & 1) mask |= 0xFFu << (8 * i);
  return mask;
}

// Spy model, written from the specification and fed by the bench's lane and timing model
class SpyModel {
 public:
  struct Slot {
    long event = -1;
    bool valid = false;
    uint64_t valid_edge = 0;
    uint32_t word[4] = {0, 0, 0, 0};
  };

  struct Session {
    bool active = false;
    uint64_t start = 0;   // first reference edge that plays
    bool stopping = false;
    uint64_t stop = 0;    // first reference edge that is live again
    long played = 0;
    long limit = 0;       // zero means until stopped
    int first_row = 0;
    int per_pass = 1;
    uint64_t last_played_end = 0;
    bool any_pending = false;
  };

  explicit SpyModel(Bench& bench) : b(bench) {
    held_events = 256 / b.build.n_eta;
    rows.assign(b.n_lanes, std::vector<uint64_t>(256, 0));
    row_known.assign(b.n_lanes, std::vector<uint8_t>(256, 0));
    frames.assign(8 * held_events, std::array<uint32_t, 8>{});
    frame_known.assign(8 * held_events, 0);
    slots.assign(held_events, Slot());
    b.spy_predict = [this](const ApbRequest& r, uint64_t at, bool* error, uint32_t* rdata, bool* known) {
      predict(r, at, error, rdata, known);
    };
    b.spy_apply = [this](const ApbRequest& r, uint64_t at) { apply(r, at); };
    b.spy_edge = [this](uint64_t t) { edge(t); };
    b.spy_reset = [this](uint64_t t, bool hard) { reset(t, hard); };
    b.playback = [this](Event& e) { play(e); };
  }

  ~SpyModel() {
    b.spy_predict = nullptr;
    b.spy_apply = nullptr;
    b.spy_edge = nullptr;
    b.spy_reset = nullptr;
    b.playback = nullptr;
  }

  Bench& b;
  int held_events = 8;
  std::vector<std::vector<uint64_t>> rows;      // [lane][row]
  std::vector<std::vector<uint8_t>> row_known;  // bit 0 low half, bit 1 high half
  std::vector<std::array<uint32_t, 8>> frames;
  std::vector<uint8_t> frame_known;             // bit v per window word
  std::vector<Slot> slots;
  int next_slot = 0;
  bool armed = false, frozen = false, held = false;
  bool frame_only = false;  // kind of the last arm, set by ARM_FRAME
  int held_slot = 0;
  long selected = -1;
  long first_capture = -1;

  uint64_t freeze_edge = 0;
  long freezes = 0, play_done = 0;
  std::vector<long> played_events;
  std::map<long, std::pair<int, int>> played_from;  // first row and place in the pass of each played event
  long live_after_play = -1;

  // Settings
  uint32_t lane_select = 0, cond = 0, cond_orbit = 0, flag_mask = 0, play_cfg = TCJ_PLAY_CFG_RESET;
  Session session;
  long scan_index = 0;
  std::map<uint64_t, uint32_t> status_after;

  uint32_t status_now() const {
    uint32_t value = (armed ? TCJ_SPY_STATUS_ARMED : 0u) | (frozen ? TCJ_SPY_STATUS_FROZEN : 0u) |
                     (session.active ? TCJ_SPY_STATUS_PLAYING : 0u) | (frame_only ? TCJ_SPY_STATUS_FRAME_ONLY : 0u);
    if (held)
      value |= TCJ_SPY_STATUS_HELD | (static_cast<uint32_t>(held_slot * b.build.n_eta) << 8) |
               (static_cast<uint32_t>(held_slot) << 16);
    return value;
  }

  // State held just before the edge at which an access acts, two edges before it completes
  uint32_t status_before_act(uint64_t complete) const {
    auto it = status_after.upper_bound(complete - 3);
    if (it == status_after.begin()) return 0;
    return std::prev(it)->second;
  }

  bool playing_before_act(uint64_t complete) const {
    return (status_before_act(complete) & TCJ_SPY_STATUS_PLAYING) != 0;
  }

  // The frame spy alone leaves the input rows as they are
  void invalidate_slot(int s) {
    slots[s] = Slot();
    for (int lane = 0; lane < b.n_lanes && !frame_only; ++lane)
      for (int j = 0; j < b.build.n_eta; ++j) row_known[lane][s * b.build.n_eta + j] = 0;
    for (int w = 0; w < 8; ++w) frame_known[8 * s + w] = 0;
  }

  // Capture and freeze at each edge
  void edge(uint64_t t) {
    const uint64_t frame_end = static_cast<uint64_t>(b.build.frame_l() + b.build.frame_words());
    if (scan_index < b.next_event_index() - 64) scan_index = b.next_event_index() - 64;
    for (long index = std::max(0L, scan_index); index < b.next_event_index(); ++index) {
      Event* e = b.event_mut(index);
      if (!e || !e->started) continue;

      // Take the next slot when the start is registered
      if (e->edge + 1 == t && armed && !e->dropped) {
        int s = next_slot;
        next_slot = (next_slot + 1) % held_events;
        if (first_capture < 0) first_capture = e->index;
        invalidate_slot(s);
        slots[s].event = e->index;
      }

      // Store the record once the last frame word is stored, then test the condition
      if (e->edge + frame_end == t && armed && sent_whole(*e)) {
        int s = slot_of(e->index);
        if (s < 0) continue;
        store(s, *e, t);
        if (matches(*e)) {
          armed = false;
          frozen = true;
          selected = e->index;
          freeze_edge = t;
          ++freezes;
          b.note("spy model: event %ld (bunch %d, flags 0x%03x) freezes the buffers in slot %d", e->index,
                 e->bunch, frame_flags(*e), s);
        }
      }
    }
    while (scan_index < b.next_event_index()) {
      const Event* e = b.event(scan_index);
      if (e && e->edge + frame_end + 2 >= t) break;
      ++scan_index;
    }

    // End a stopped playback once the events before the stop are played
    if (session.active && session.stopping && t >= session.stop && !pending_played_before_stop()) {
      end_session(std::max(session.stop, session.last_played_end));
    }

    status_after[t] = status_now();
    while (status_after.size() > 64) status_after.erase(status_after.begin());
  }

  bool pending_played_before_stop() const {
    for (long index = std::max(0L, b.next_event_index() - 8); index < b.next_event_index(); ++index) {
      const Event* e = b.event(index);
      if (!e || !e->started || e->dropped || e->finalized) continue;
      if (e->edge >= session.start && e->edge < session.stop && (session.limit == 0 || session.played < session.limit))
        return true;
    }
    return false;
  }

  void end_session(uint64_t at) {
    session.active = false;
    ++play_done;
    b.note("spy model: playback ends at edge %llu after %ld events", static_cast<unsigned long long>(at),
           session.played);
  }

  // A frame whose last word is sent at or before the soft reset edge is complete
  bool sent_whole(const Event& e) const {
    const uint64_t last_word = e.edge + b.build.frame_l() + b.build.frame_words() - 1;
    return !e.dropped || (e.soft_reset_edge != 0 && last_word <= e.soft_reset_edge);
  }

  int slot_of(long index) const {
    for (int s = 0; s < held_events; ++s)
      if (slots[s].event == index) return s;
    return -1;
  }

  uint16_t frame_flags(const Event& e) const { return e.data_known ? e.expected.flags : e.flags; }

  bool matches(const Event& e) const {
    bool bunch = (cond & TCJ_SPY_COND_BUNCH_EN) && e.bunch == (cond & 0xFFF) &&
                 (!(cond & TCJ_SPY_COND_ORBIT_EN) || e.orbit == cond_orbit);
    return bunch || (frame_flags(e) & flag_mask) != 0;
  }

  void store(int s, const Event& e, uint64_t t) {
    const int n = b.build.n_eta;
    Slot& slot = slots[s];
    slot.valid = true;
    slot.valid_edge = t;
    slot.word[0] = (e.bunch & 0xFFFu) | (e.tag << 12) |
                   (static_cast<uint32_t>(e.bank & 1) << 15) | TCJ_SPY_RECORD_VALID;
    slot.word[1] = e.orbit;
    slot.word[2] = e.played ? 0u : e.zeroed_lanes;
    slot.word[3] = e.played ? 0u : e.crc_lanes;
    // Keep rows and frames only where the event's data is predicted
    bool known = e.data_known && static_cast<int>(e.expected.frame.size()) == b.build.frame_words();
    for (int lane = 0; lane < b.n_lanes && !frame_only; ++lane)
      for (int j = 0; j < n; ++j) {
        rows[lane][s * n + j] = known ? e.delivered[lane][j] : 0;
        row_known[lane][s * n + j] = known ? 3 : 0;
      }
    for (int w = 0; w < b.build.frame_words(); ++w) {
      for (int v = 0; v < 8; ++v)
        frames[8 * s + w][v] = known ? static_cast<uint32_t>(e.expected.frame[w][v / 2] >> (32 * (v % 2))) : 0;
      frame_known[8 * s + w] = known ? 0xFF : 0;
    }
    held = true;
    held_slot = s;
  }

  // Playback decision when the event's last word is taken
  void play(Event& e) {
    if (!session.active || e.edge < session.start) return;
    if (session.stopping && e.edge >= session.stop) return;
    if (session.limit > 0 && session.played >= session.limit) return;
    const int n = b.build.n_eta;
    int in_pass = static_cast<int>(session.played % session.per_pass);
    bool known = true;
    for (int lane = 0; lane < b.n_lanes; ++lane)
      for (int j = 0; j < n; ++j) {
        int row = (session.first_row + in_pass * n + j) % 256;
        e.delivered[lane][j] = rows[lane][row];
        known = known && row_known[lane][row] == 3;
      }
    e.played = true;
    if (!known) e.data_known = false;
    played_from[e.index] = {session.first_row, in_pass};
    ++session.played;
    played_events.push_back(e.index);
    uint64_t end = e.edge + n + 1;
    session.last_played_end = end;
    if (session.limit > 0 && session.played == session.limit) end_session(end);
  }

  void reset(uint64_t t, bool hard) {
    if (hard) {
      armed = frozen = held = frame_only = false;
      next_slot = 0;
      for (auto& slot : slots) slot = Slot();
      lane_select = cond = cond_orbit = flag_mask = 0;
      play_cfg = TCJ_PLAY_CFG_RESET;
      session.active = false;
      status_after[t] = status_now();
      return;
    }
    if (session.active) end_session(t);
  }

  // APB prediction at the completion edge
  void predict(const ApbRequest& r, uint64_t at, bool* error, uint32_t* rdata, bool* known) {
    *error = false;
    *rdata = 0;
    *known = false;
    const uint32_t before = status_before_act(at);
    const bool was_armed = before & TCJ_SPY_STATUS_ARMED;
    const bool was_playing = before & TCJ_SPY_STATUS_PLAYING;
    const bool was_frame_only = before & TCJ_SPY_STATUS_FRAME_ONLY;
    const uint32_t addr = r.addr;
    const uint32_t value = r.wdata & strobe_mask(r.strb);
    if ((addr & 3) || addr >= kSpyEnd) {
      *error = true;
      return;
    }

    // Buffers and records
    if (addr >= kFrameBase) {
      uint32_t row = (addr - kFrameBase) / 0x20;
      if (row >= 8u * held_events || row % 8 >= static_cast<uint32_t>(b.build.frame_words()) || was_armed ||
          (r.write && r.strb != 0xF))
        *error = true;
      return;
    }
    if (addr >= kInBase) {
      uint32_t row = (addr - kInBase) / 8;
      if (row >= 256 || was_armed || was_playing || (r.write && r.strb != 0xF)) *error = true;
      return;
    }
    if (addr >= kRecordBase) {
      uint32_t s = (addr - kRecordBase) / 0x10;
      if (s >= static_cast<uint32_t>(held_events) || r.write || was_armed) *error = true;
      return;
    }

    // Registers
    switch (addr) {
      case TCJ_SPY_CTRL:
        if (r.write) {
          bool arm = value & TCJ_SPY_CTRL_ARM, freeze = value & TCJ_SPY_CTRL_FREEZE;
          bool arm_frame = value & TCJ_SPY_CTRL_ARM_FRAME;
          if ((arm && freeze) || (arm && (was_armed || was_playing)) || (freeze && !was_armed)) *error = true;
          if (arm_frame && (arm || freeze || was_armed)) *error = true;
        }
        *known = true;
        break;
      case TCJ_SPY_STATUS:
        if (r.write) *error = true;
        *rdata = before;
        *known = true;
        break;
      case TCJ_SPY_LANE:
        if (r.write && ((lane_select & ~strobe_mask(r.strb)) | value) >= static_cast<uint32_t>(b.n_lanes))
          *error = true;
        *rdata = lane_select;
        *known = true;
        break;
      case TCJ_SPY_COND:
        *rdata = cond;
        *known = true;
        break;
      case TCJ_SPY_COND_ORBIT:
        *rdata = cond_orbit;
        *known = true;
        break;
      case TCJ_SPY_FLAG_MASK:
        *rdata = flag_mask;
        *known = true;
        break;
      case TCJ_PLAY_CTRL:
        if (r.write) {
          bool start = value & TCJ_PLAY_CTRL_START, stop = value & TCJ_PLAY_CTRL_STOP;
          if ((start && stop) || (start && ((was_armed && !was_frame_only) || was_playing))) *error = true;
        }
        *known = true;
        break;
      case TCJ_PLAY_CFG: {
        if (r.write) {
          uint32_t merged = ((play_cfg & ~strobe_mask(r.strb)) | value) & kPlayCfgMask;
          uint32_t events = (merged >> 8) & 0x1F;
          if (was_playing || events == 0 || events > static_cast<uint32_t>(held_events)) *error = true;
        }
        *rdata = play_cfg;
        *known = true;
        break;
      }
      default:
        *error = true;
        break;
    }
  }

  void apply(const ApbRequest& r, uint64_t at) {
    if (!r.write) return;
    const uint32_t addr = r.addr;
    const uint32_t mask = strobe_mask(r.strb);
    const uint32_t value = r.wdata & mask;
    auto merge = [&](uint32_t old, uint32_t field) { return (old & ~(mask & field)) | (value & field); };

    if (addr >= kFrameBase) {
      uint32_t row = (addr - kFrameBase) / 0x20, word = ((addr - kFrameBase) % 0x20) / 4;
      frames[row][word] = r.wdata;
      frame_known[row] |= 1u << word;
      return;
    }
    if (addr >= kInBase) {
      uint32_t row = (addr - kInBase) / 8, word = ((addr - kInBase) % 8) / 4;
      uint64_t& stored = rows[lane_select][row];
      if (word == 0)
        stored = (stored & 0xFFFFFFFF00000000ull) | r.wdata;
      else
        stored = (stored & 0xFFFFFFFFull) | (static_cast<uint64_t>(r.wdata) << 32);
      row_known[lane_select][row] |= 1u << word;
      return;
    }

    switch (addr) {
      case TCJ_SPY_CTRL:
        if (value & (TCJ_SPY_CTRL_ARM | TCJ_SPY_CTRL_ARM_FRAME)) {
          frame_only = (value & TCJ_SPY_CTRL_ARM_FRAME) != 0;
          armed = true;
          frozen = false;
          held = false;
          next_slot = 0;
          selected = -1;
          first_capture = -1;
          for (int s = 0; s < held_events; ++s) invalidate_slot(s);
        }
        if ((value & TCJ_SPY_CTRL_FREEZE) && armed) {
          armed = false;
          frozen = true;
          freeze_edge = at - 2;
          selected = held ? slots[held_slot].event : -1;
          ++freezes;
        }
        break;
      case TCJ_SPY_LANE:
        lane_select = (lane_select & ~mask) | value;
        break;
      case TCJ_SPY_COND:
        cond = merge(cond, kCondMask);
        break;
      case TCJ_SPY_COND_ORBIT:
        cond_orbit = merge(cond_orbit, 0xFFFFFFFFu);
        break;
      case TCJ_SPY_FLAG_MASK:
        flag_mask = merge(flag_mask, 0xFFFFu);
        break;
      case TCJ_PLAY_CFG:
        play_cfg = merge(play_cfg, kPlayCfgMask);
        break;
      case TCJ_PLAY_CTRL:
        // START and STOP completing at edge a switch from the events with E_k >= a - 1
        if (value & TCJ_PLAY_CTRL_START) {
          session = Session();
          session.active = true;
          session.start = at - 1;
          session.first_row = play_cfg & 0xFF;
          session.per_pass = (play_cfg >> 8) & 0x1F;
          session.limit = static_cast<long>(session.per_pass) * static_cast<long>(play_cfg >> 16);
          played_events.clear();
          b.note("spy model: playback from row %d, %d events a pass, %ld events%s", session.first_row,
                 session.per_pass, session.limit, session.limit ? "" : " (until stopped)");
        }
        if ((value & TCJ_PLAY_CTRL_STOP) && session.active && !session.stopping) {
          session.stopping = true;
          session.stop = at - 1;
        }
        break;
      default:
        break;
    }
  }
};

// Frames seen, by event, for checks after the events have left the bench
struct FrameLog {
  struct Entry {
    uint64_t edge = 0;
    bool played = false;
    uint16_t flags = 0;
  };
  std::map<long, Entry> entries;
  long off_slot = 0;

  void install(Bench& b) {
    b.on_frame = [this, &b](const Event& e) {
      if (!frame_on_slot(b, e)) ++off_slot;
      entries[e.index] = Entry{e.edge, e.played, e.flags};
    };
  }

  std::vector<long> played_between(uint64_t from, uint64_t to) const {
    std::vector<long> list;
    for (auto& item : entries)
      if (item.second.played && item.second.edge >= from && item.second.edge < to) list.push_back(item.first);
    return list;
  }

  std::vector<long> started_between(uint64_t from, uint64_t to) const {
    std::vector<long> list;
    for (auto& item : entries)
      if (item.second.edge >= from && item.second.edge < to) list.push_back(item.first);
    return list;
  }
};

// Expected record and frame of every event, the played ones from the stored rows through the model
struct FrameSpyLog {
  struct Entry {
    uint64_t edge = 0;
    bool played = false;
    uint32_t word[4] = {0, 0, 0, 0};
    bool frame_known = false;
    std::vector<std::array<uint64_t, 4>> frame;
  };
  std::map<long, Entry> entries;
  long off_slot = 0;

  void install(Bench& b, SpyModel& spy, const std::vector<std::vector<uint64_t>>& rows) {
    b.on_frame = [this, &b, &spy, &rows](const Event& e) {
      if (!frame_on_slot(b, e)) ++off_slot;
      Entry entry;
      entry.edge = e.edge;
      entry.played = e.played;
      entry.word[0] = (e.bunch & 0xFFFu) | (e.tag << 12) | (static_cast<uint32_t>(e.bank & 1) << 15) |
                      TCJ_SPY_RECORD_VALID;
      entry.word[1] = e.orbit;
      entry.word[2] = e.played ? 0u : e.zeroed_lanes;
      entry.word[3] = e.played ? 0u : e.crc_lanes;
      if (e.played) {
        // Run the stored towers through the model on their own
        b.check(e.data_known, "played event " + std::to_string(e.index) + " is predicted");
        if (!e.data_known) return;
        auto from = spy.played_from.find(e.index);
        b.check(from != spy.played_from.end(), "played event " + std::to_string(e.index) + " has a stored row");
        if (from == spy.played_from.end()) return;
        uint16_t harness = e.flags & (tcjm::FLAG_BUNCH | tcjm::FLAG_RESYNC);
        tcjm::EventIn in = tcjm::played_event(b.build, rows, from->second.first, from->second.second, e.bunch,
                                              e.orbit, harness);
        tcjm::EventOut out = tcjm::run_event(b.build, e.bank_model, in);
        b.check(out.flags & tcjm::FLAG_PLAYBACK, "played frame carries FLAG_PLAYBACK");
        b.check(!e.data_known || out.frame == e.expected.frame,
                "played event " + std::to_string(e.index) + " matches the model of its stored rows");
        entry.frame = out.frame;
        entry.frame_known = true;
      } else if (e.data_known) {
        entry.frame = e.expected.frame;
        entry.frame_known = true;
      }
      entries[e.index] = entry;
    };
  }

  long played_after(uint64_t edge) const {
    long count = 0;
    for (auto& item : entries) count += item.second.played && item.second.edge > edge;
    return count;
  }
};

// Helpers defined with the spy tests
void expect_masked(Bench& b, uint32_t addr, uint32_t expected, uint32_t mask, const std::string& what);
void spy_write(Bench& b, uint32_t addr, uint32_t value);
void arm(Bench& b);
void configure_playback(Bench& b, int first_row, int events, int passes);
void read_back(Bench& b, SpyModel& spy, const char* label);
void check_frozen(Bench& b, SpyModel& spy, long selected, int expected_held);
int held_after_condition(const Bench& b);
void wait_markers_spy(Bench& b);
void restore_after_rst_n(Bench& b, uint32_t length);
uint64_t switch_edge(const ApbResult& result);
void run_until_frozen(Bench& b, SpyModel& spy, long max_events);
void standard_spy_start(Bench& b, int orbit_length, bool random_leads);
void random_traffic(Bench& b);
void use_random_events(Bench& b);
std::vector<std::vector<uint64_t>> load_rows(Bench& b, int first_row, const std::vector<Towers>& events);
void read_frame_spy(Bench& b, SpyModel& spy, const FrameSpyLog& log, const char* label, long* played_held,
                    long* live_held);
std::vector<std::vector<uint64_t>> load_every_row(Bench& b, SpyModel& spy, std::vector<Towers>* events);
uint32_t spy_status(Bench& b);
void expect_served(Bench& b, uint32_t addr, uint32_t value, const std::string& what);
uint64_t frame_end(const Bench& b);
void run_until_record(Bench& b, SpyModel& spy, long index);
void run_until_played(Bench& b, SpyModel& spy);
void realign_after_rst_n(Bench& b, uint32_t length);
uint32_t half_of(uint64_t word, int half);
void expect_window_word(Bench& b, uint32_t addr, uint32_t expected, const std::string& what);
void load_lane_row(Bench& b, int lane, int row, uint64_t word);
void expect_lane_row(Bench& b, int lane, int row, uint64_t word, const std::string& what);

}  // namespace spy

}  // namespace tcjtb

#endif
