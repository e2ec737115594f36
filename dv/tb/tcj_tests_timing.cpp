// Timing input tests

#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

#include "tcj_bench.h"
#include "tcj_regs.h"

namespace tcjtb {

namespace {

void start_timing(Bench& b) {
  b.read_build();
  b.start_traffic(std::max(72, 2 * b.build.n_eta + 40), 0, false);
  b.note("loading both banks through the idle bank and an arm");
  b.load_both_banks(b.random_image(b.rng, true));
  b.clear_status();
  b.note("banks loaded, live bank %d, lanes locked 0x%x", b.live_bank(), b.lane_locked_mask());
}

void wait_marker(Bench& b) { b.run_until_edge(b.next_marker_edge(b.edge()) + 1); }

// Return the first slot match after an edge, or nullptr when the testbench has none yet
const Event* first_match_after(const Bench& b, long from_index, uint64_t after) {
  for (long index = from_index; index < b.next_event_index(); ++index) {
    const Event* e = b.event(index);
    if (e && e->edge > after) return e;
  }
  return nullptr;
}

std::string edge_text(uint64_t edge) { return std::to_string(static_cast<unsigned long long>(edge)); }

// Restore the orbit length that rst_n cleared, then resync and let every lane lock
void realign(Bench& b, uint32_t length) {
  b.apb_write(TCJ_ORBIT_LENGTH, length);
  b.run(2);
  b.schedule_resync(b.queued_edge() + 2);
  b.run(4);
  wait_marker(b);
  wait_marker(b);
  b.run_events(3);
}

// Hold rst_n low and release it so that pin_edge(R) holds for the first edge R with rst_n high
uint64_t reset_and_release(Bench& b, bool strobe_at_release) {
  b.hold_apb_during_reset(true);
  b.set_rst_n(false);
  b.run(4 + static_cast<int>(b.rng() % 4));
  while (b.strobe_pin(b.queued_edge() + 1) != strobe_at_release) b.step();
  b.step();
  b.hold_apb_during_reset(false);
  b.set_rst_n(true);
  return b.queued_edge();
}

// Timing pins at the last edge with rst_n low and at the first edge with rst_n high

void timing_reset_edges(Bench& b) {
  start_timing(b);
  const uint32_t length = static_cast<uint32_t>(b.orbit_length());
  const int n = b.build.n_eta;

  // Pins high at the last edge with rst_n low are cleared by the input flops
  b.note("strobe, marker and resync high at the last edge with rst_n low");
  b.hold_apb_during_reset(true);
  b.set_rst_n(false);
  b.run(4 + static_cast<int>(b.rng() % 4));
  while (!b.strobe_pin(b.queued_edge())) b.step();
  uint64_t last_low = b.queued_edge();
  b.schedule_marker_pin(last_low);
  b.schedule_resync_pin(last_low);
  b.step();
  b.hold_apb_during_reset(false);
  b.set_rst_n(true);
  uint64_t release = b.queued_edge();
  long from = b.next_event_index();
  ApbRequest id;
  id.addr = TCJ_ID;
  ApbResult first = b.apb_at(id, release + 1);
  b.check(!first.error && first.rdata == TCJ_ID_VALUE && first.edge == release + 1,
          "ID read set up at the first edge with rst_n high completes at the next edge");
  b.run(2 * n + 4);
  const Event* e = first_match_after(b, from, release - 1);
  b.check(e && e->edge == release + 2, "first event at the first strobe edge after rst_n, edge " +
                                           edge_text(release + 2) + ", seen " + edge_text(e ? e->edge : 0));
  b.check(e && e->started && e->bunch == 0 && !(e->flags & tcjm::FLAG_RESYNC),
          "first event has bunch 0 and no FLAG_RESYNC");
  b.expect_read(TCJ_STATUS, 0, TCJ_STATUS_SYNCED);
  b.run_events(2);
  b.check(b.counter(TCJ_CNT_FRAMES) >= 2, "frames sent after rst_n");
  realign(b, length);

  // Pins high at the first edge with rst_n high act one edge later
  b.note("strobe and marker high at the first edge with rst_n high, APB write completing one edge later");
  release = reset_and_release(b, true);
  b.schedule_marker_pin(release);
  from = b.next_event_index();
  ApbRequest enable;
  enable.write = true;
  enable.addr = TCJ_IRQ_ENABLE;
  enable.wdata = TCJ_IRQ_MARKER | TCJ_IRQ_LANE;
  ApbResult write = b.apb_at(enable, release + 1);
  b.check(!write.error && write.edge == release + 1, "IRQ_ENABLE write set up at the first edge with rst_n high");
  b.run(n + 4);
  e = first_match_after(b, from, release - 1);
  b.check(e && e->edge == release + 1, "first event at the strobe edge after the first edge with rst_n high, edge " +
                                           edge_text(release + 1) + ", seen " + edge_text(e ? e->edge : 0));
  b.check(b.synced() && b.last_marker_edge() == release + 1, "marker edge one edge after the first edge with rst_n high");
  b.expect_read(TCJ_IRQ_ENABLE, TCJ_IRQ_MARKER | TCJ_IRQ_LANE);
  b.expect_read(TCJ_STATUS, TCJ_STATUS_SYNCED, TCJ_STATUS_SYNCED);
  if (e) {
    long index = e->index;
    b.run_until_event_started(index);
    b.run(n + 4);
    e = b.event(index);
    bool locked = e != nullptr;
    for (int lane = 0; e && lane < b.n_lanes; ++lane) locked = locked && e->zero[lane] == 0;
    b.check(locked, "lanes lock on the event at the marker edge after rst_n");
    b.expect_read(TCJ_LANE_LOCKED, b.lane_locked_mask());
  }
  realign(b, length);

  // Resync high at the first edge with rst_n high
  b.note("resync high at the first edge with rst_n high, APB read completing one edge later");
  release = reset_and_release(b, false);
  b.schedule_resync_pin(release);
  from = b.next_event_index();
  ApbRequest orbit_length;
  orbit_length.addr = TCJ_ORBIT_LENGTH;
  ApbResult read = b.apb_at(orbit_length, release + 1);
  b.check(!read.error && read.edge == release + 1 && read.rdata == TCJ_ORBIT_LENGTH_RESET,
          "ORBIT_LENGTH read set up at the first edge with rst_n high returns its reset value");
  b.run(n + 4);
  e = first_match_after(b, from, release - 1);
  b.check(e && e->edge == release + 2 && e->started && (e->flags & tcjm::FLAG_RESYNC),
          "first event after the resync edge carries FLAG_RESYNC, edge " + edge_text(release + 2) + ", seen " +
              edge_text(e ? e->edge : 0));
  realign(b, length);
  b.drain();
}

// Resync one pin edge before, with and after the strobe of a slot match

struct Match {
  uint64_t edge;
  bool started;
};

// Follow the rotation and drain rules for slot 0 from a slot match at edge start, which followed an event at
// start - n, with a resync edge at resync
std::vector<Match> predict_matches(const Bench& b, uint64_t start, uint64_t resync, uint64_t until) {
  const int n = b.build.n_eta;
  std::vector<Match> matches;
  uint64_t last = start - n;
  bool drain = false;
  long count = 0;
  for (uint64_t t = start; t <= until; t += 2) {
    if (resync < t && resync + 2 > t) {
      count = 0;
      drain = true;
    }
    bool match = count % (n / 2) == 0 && t != resync;
    ++count;
    if (t == resync) {
      count = 0;
      drain = true;
    }
    if (!match) continue;
    if (drain && t < last + n + b.build.d_min()) {
      matches.push_back({t, false});
    } else {
      matches.push_back({t, true});
      last = t;
      drain = false;
    }
  }
  return matches;
}

void resync_strobe_edges(Bench& b) {
  start_timing(b);
  const int n = b.build.n_eta;
  for (int offset : {-1, 0, 1}) {
    long k = b.quiet_event(b.next_event_index() + 2, 3);
    if (k < 0) {
      b.check(false, "an event clear of orbit markers exists");
      return;
    }
    uint64_t start = b.predict_event_edge(k);
    uint64_t pin = start - 1 + offset;
    b.note("resync pin at edge %llu, %d from the strobe pin of the slot match at edge %llu",
           static_cast<unsigned long long>(pin), offset, static_cast<unsigned long long>(start));
    uint32_t drops_before = b.counter(TCJ_CNT_SLOT_DROP);
    b.run_until_edge(start - 4);
    b.schedule_resync_pin(pin);
    uint64_t until = start + 3 * n;
    b.run_until_edge(until + 2);

    // Compare the slot matches with the rule worked here from the specification
    std::vector<Match> expected = predict_matches(b, start, pin + 1, until);
    std::vector<Match> seen;
    for (long index = k - 1; index < b.next_event_index(); ++index) {
      const Event* e = b.event(index);
      if (e && e->edge >= start && e->edge <= until) seen.push_back({e->edge, e->started});
    }
    bool same = seen.size() == expected.size();
    for (size_t i = 0; same && i < seen.size(); ++i)
      same = seen[i].edge == expected[i].edge && seen[i].started == expected[i].started;
    std::string text;
    for (auto& match : expected) text += " " + edge_text(match.edge) + (match.started ? "" : " dropped");
    b.check(same, "slot matches after a resync pin " + std::to_string(offset) + " from the strobe pin:" + text);
    uint32_t drops = 0;
    for (auto& match : expected) drops += match.started ? 0 : 1;
    b.check(b.counter(TCJ_CNT_SLOT_DROP) - drops_before == drops, "dropped slot matches counted");
    for (auto& match : expected)
      if (match.started) {
        for (long index = k - 1; index < b.next_event_index(); ++index) {
          const Event* e = b.event(index);
          if (!e || e->edge != match.edge) continue;
          bool flagged = (e->flags & tcjm::FLAG_RESYNC) != 0;
          b.check(flagged == (match.edge > pin + 1), "FLAG_RESYNC on the first event after the resync edge only");
        }
        if (match.edge > pin + 1) break;
      }
    wait_marker(b);
    b.run_events(3);
  }
  b.drain();
  b.run(n);
  b.expect_read(TCJ_CNT_SLOT_DROP, b.counter(TCJ_CNT_SLOT_DROP));
}

// Orbit marker with the strobe, and one pin edge before or after it

void marker_strobe_edges(Bench& b) {
  start_timing(b);
  const int n = b.build.n_eta;
  b.apb_write(TCJ_IRQ_ENABLE, TCJ_IRQ_MARKER);
  wait_marker(b);
  b.run(8);
  uint32_t errors = 0;
  for (int offset : {-1, 1}) {
    // Unlock the lanes with a resync, so that only a marker taken at a strobe edge locks them again
    long k = b.quiet_event(b.next_event_index() + 1, 3);
    if (k < 0) {
      b.check(false, "an event clear of orbit markers exists");
      return;
    }
    b.run_until_edge(b.predict_event_edge(k) - 4);
    b.schedule_resync(b.predict_event_edge(k) - 1);
    b.run(2 * n);

    // Drive the next marker off its strobe, so the block flywheels at that strobe edge
    uint32_t orbit_before = b.orbit();
    uint64_t wrap = b.next_marker_edge(b.edge());
    b.offset_next_marker(offset);
    uint64_t good = b.next_marker_edge(b.edge());
    b.note("orbit marker pin %d edge from its strobe pin for the wrap at edge %llu, lanes unlocked", offset,
           static_cast<unsigned long long>(wrap));
    b.run_until_edge(wrap + 2 * n + 4);
    b.check(b.orbit() == orbit_before + 1, "orbit counter advanced once by the flywheel");
    b.check(b.last_marker_edge() < wrap, "marker off the strobe is not taken");
    ++errors;
    b.check(b.counter(TCJ_CNT_MARKER) == errors, "marker off the strobe counted as missing");
    b.check(b.lane_locked_mask() == 0, "marker off the strobe arms no lock attempt");
    b.expect_read(TCJ_LANE_LOCKED, 0);
    b.expect_read(TCJ_CNT_MARKER, errors);

    // The next marker, with its strobe, is good and locks the lanes
    b.run_until_edge(good + 1);
    b.check(b.last_marker_edge() == good, "marker with the strobe taken at the strobe edge after its pin");
    b.run_events(2);
    b.check(b.lane_locked_mask() == (b.n_lanes >= 32 ? 0xFFFFFFFFu : (1u << b.n_lanes) - 1),
            "marker with the strobe locks every lane");
    b.run(2);
    b.expect_read(TCJ_LANE_LOCKED, b.lane_locked_mask());
    b.check(b.counter(TCJ_CNT_MARKER) == errors, "marker with the strobe is good");
  }
  b.check(b.irq_pin(), "irq raised by the missing markers");
  b.run_events(3);
  b.drain();
}

}  // namespace

void test_timing_reset_edges(Bench& b) { timing_reset_edges(b); }
void test_resync_strobe_edges(Bench& b) { resync_strobe_edges(b); }
void test_marker_strobe_edges(Bench& b) { marker_strobe_edges(b); }

}  // namespace tcjtb
