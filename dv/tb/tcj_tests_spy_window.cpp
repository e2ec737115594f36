// Spy window tests

#include <algorithm>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "tcj_bench.h"
#include "tcj_regs.h"
#include "tcj_spy_model.h"
#include "tcj_tests.h"

namespace tcjtb {

namespace {

using namespace spy;

// Setup edge of a spy access that acts at edge act. A write or a refused access completes two edges after it acts.
uint64_t setup_for_act(uint64_t act) { return act + 2 - (1 + Bench::SPY_WAITS); }

uint64_t completion(uint64_t setup, bool served_window_read) {
  return setup + 1 + Bench::SPY_WAITS + (served_window_read ? Bench::SPY_READ_EXTRA_WAITS : 0);
}

// Bench::apb_at takes the edge after the setup edge
ApbResult access_acting_at(Bench& b, const ApbRequest& request, uint64_t act) {
  return b.apb_at(request, setup_for_act(act) + 1);
}

ApbRequest window_request(bool write, uint32_t addr, uint32_t value) {
  ApbRequest request;
  request.write = write;
  request.addr = addr;
  request.wdata = value;
  request.check_data = false;
  return request;
}

std::string answer_text(const ApbResult& result) {
  if (result.abandoned) return "abandoned at edge " + std::to_string(result.edge);
  return std::string(result.error ? "PSLVERR" : "OKAY") + " at edge " + std::to_string(result.edge) + " data " +
         hex32(result.rdata);
}

// Compare an answer with the specification: served or refused, its completing edge, and zero for a refused read
void expect_answer(Bench& b, const ApbRequest& request, const ApbResult& result, uint64_t setup, bool served,
                   const std::string& what) {
  const bool window = request.addr >= kInBase && request.addr < kSpyEnd;
  const uint64_t complete = completion(setup, served && window && !request.write);
  const bool answered = !result.abandoned && result.error == !served && result.edge == complete &&
                        (served || request.write || result.rdata == 0);
  Mismatch m;
  m.what = what + (request.write ? ": write " : ": read ") + hex32(request.addr);
  m.expected = std::string(served ? "OKAY" : "PSLVERR") + " at edge " + std::to_string(complete) +
               (served || request.write ? "" : " data 0x00000000");
  m.seen = answer_text(result);
  if (!answered) b.fail(m);
}

uint32_t frame_word(const SpyModel& spy, int row, int word) { return spy.frames[row][word]; }

bool frame_word_known(const SpyModel& spy, int row, int word) { return (spy.frame_known[row] >> word) & 1; }

uint32_t lane_word(const SpyModel& spy, int lane, int row, int half) { return half_of(spy.rows[lane][row], half); }

bool lane_word_known(const SpyModel& spy, int lane, int row, int half) { return (spy.row_known[lane][row] >> half) & 1; }

// Compare every frame row word of every slot that the model knows, valid record or not
long sweep_frames(Bench& b, const SpyModel& spy, const std::string& what) {
  long compared = 0;
  for (int s = 0; s < spy.held_events; ++s)
    for (int w = 0; w < b.build.frame_words(); ++w)
      for (int v = 0; v < 8; ++v) {
        if (!frame_word_known(spy, 8 * s + w, v)) continue;
        expect_window_word(b, TCJ_SPY_FRAME(8 * s + w, v), frame_word(spy, 8 * s + w, v),
                           what + ": frame row " + std::to_string(8 * s + w) + " word " + std::to_string(v));
        ++compared;
      }
  return compared;
}

// Compare the input rows of one lane that the model knows, from first_row on
long sweep_lane_rows(Bench& b, const SpyModel& spy, int lane, int first_row, int rows, const std::string& what) {
  long compared = 0;
  spy_write(b, TCJ_SPY_LANE, static_cast<uint32_t>(lane));
  for (int i = 0; i < rows; ++i)
    for (int half = 0; half < 2; ++half) {
      const int row = (first_row + i) % 256;
      if (!lane_word_known(spy, lane, row, half)) continue;
      expect_window_word(b, TCJ_SPY_IN(row, half), lane_word(spy, lane, row, half),
                         what + ": lane " + std::to_string(lane) + " row " + std::to_string(row) + " half " +
                             std::to_string(half));
      ++compared;
    }
  return compared;
}

long sweep_lane(Bench& b, const SpyModel& spy, int lane, const std::string& what) {
  return sweep_lane_rows(b, spy, lane, 0, 256, what);
}

long sweep_rows(Bench& b, const SpyModel& spy, int first_row, int rows, const std::string& what) {
  long compared = 0;
  for (int lane = 0; lane < b.n_lanes; ++lane) compared += sweep_lane_rows(b, spy, lane, first_row, rows, what);
  return compared;
}

// Write a random word into every frame row word of every slot
void fill_frames(Bench& b) {
  const int slots = 256 / b.build.n_eta;
  for (int s = 0; s < slots; ++s)
    for (int w = 0; w < b.build.frame_words(); ++w)
      for (int v = 0; v < 8; ++v) spy_write(b, TCJ_SPY_FRAME(8 * s + w, v), static_cast<uint32_t>(b.rng()));
}

void fill_lane(Bench& b, int lane) {
  spy_write(b, TCJ_SPY_LANE, static_cast<uint32_t>(lane));
  for (int row = 0; row < 256; ++row)
    for (int half = 0; half < 2; ++half) spy_write(b, TCJ_SPY_IN(row, half), static_cast<uint32_t>(b.rng()));
}

uint32_t other_value(Bench& b, uint32_t avoid) {
  uint32_t value = static_cast<uint32_t>(b.rng());
  return value == avoid ? ~value : value;
}

// Random events without a saturated tower, and one event that saturates towers in its last rows
void use_events_saturating(Bench& b, long* saturated_event) {
  ++b.source_epoch;
  b.source = [&b, saturated_event](const Event& e) {
    random_traffic(b);
    Towers towers = tcjm::generate_event(b.build, b.gen, b.rng);
    for (auto& tower : towers) tower.et = std::min<uint16_t>(tower.et, 500);
    if (e.index == *saturated_event)
      for (int phi = 5; phi < b.build.n_phi; phi += 16) towers[(b.build.n_eta - 2) * b.build.n_phi + phi].et = 511;
    return towers;
  };
}

// Window accesses at the condition-freeze edge

enum class Condition { Bunch, Flags };

void spy_window_freeze_edge(Bench& b) {
  standard_spy_start(b, 400, true);
  SpyModel spy(b);
  long saturated_event = -1;
  use_events_saturating(b, &saturated_event);
  b.run_events(3);
  const int n = b.build.n_eta;
  const int frame_words = b.build.frame_words();
  long served = 0, refused = 0;

  for (Condition condition : {Condition::Bunch, Condition::Flags})
    for (bool frame : {false, true})
      for (bool write : {false, true})
        for (int variant = 0; variant < (write ? 4 : 3); ++variant) {
          const int offset = std::min(variant, 2) - 1;
          const bool on_selected = !write || variant == 3;
          const int lane = static_cast<int>(b.rng() % b.n_lanes);
          spy_write(b, TCJ_SPY_COND, 0);
          spy_write(b, TCJ_SPY_FLAG_MASK, condition == Condition::Flags ? TCJ_FLAG_ET_SAT : 0u);
          spy_write(b, TCJ_SPY_LANE, static_cast<uint32_t>(lane));
          arm(b);

          // Select event k, and set the bunch condition once its bunch is known
          const long k = b.next_event_index() + spy.held_events + 1;
          if (condition == Condition::Flags) saturated_event = k;
          b.run_until_event_started(k);
          b.run(2);
          const Event* selected_event = b.event(k);
          if (!selected_event) {
            b.check(false, "event " + std::to_string(k) + " is known to the bench");
            return;
          }
          const uint32_t bunch = selected_event->bunch;
          if (condition == Condition::Bunch)
            spy_write(b, TCJ_SPY_COND, TCJ_SPY_COND_BUNCH(bunch) | TCJ_SPY_COND_BUNCH_EN);
          const uint64_t freeze = selected_event->edge + frame_end(b);
          const uint64_t act = freeze + static_cast<uint64_t>(offset);

          // Read a row of the selected event, which holds its last frame word from the freeze edge on. Write a
          // row of the event before it, which is stored well before the freeze and kept after it, and once one
          // edge after the freeze the row of the selected event's last frame word, stored at the freeze edge.
          const int selected_slot = spy.slot_of(k);
          const int earlier_slot = spy.slot_of(k - 1);
          if (selected_slot < 0 || earlier_slot < 0) {
            b.check(false, "events " + std::to_string(k - 1) + " and " + std::to_string(k) + " are captured");
            return;
          }
          const int slot = on_selected ? selected_slot : earlier_slot;
          const int row = frame ? 8 * slot + (on_selected ? frame_words - 1 : static_cast<int>(b.rng() % frame_words))
                                : slot * n + static_cast<int>(b.rng() % n);
          const int part = static_cast<int>(b.rng() % (frame ? 8 : 2));
          const uint32_t addr = frame ? TCJ_SPY_FRAME(row, part) : TCJ_SPY_IN(row, part);
          const bool served_expected = offset > 0;

          // The earlier event's record is valid by the setup edge, so its rows are known then
          b.run_until_edge(setup_for_act(act) - 1);
          uint32_t captured = frame ? frame_word(spy, row, part) : lane_word(spy, lane, row, part);
          if (on_selected && selected_event->data_known)
            captured = frame ? static_cast<uint32_t>(selected_event->expected.frame[frame_words - 1][part / 2] >>
                                                     (32 * (part % 2)))
                             : half_of(selected_event->delivered[lane][row % n], part);
          const uint32_t value = other_value(b, captured);
          if (write && !on_selected)
            b.check(spy.slots[earlier_slot].valid && (frame ? frame_word_known(spy, row, part)
                                                            : lane_word_known(spy, lane, row, part)),
                    "the word of event " + std::to_string(k - 1) + " is held before the access");

          std::string what = std::string(condition == Condition::Bunch ? "bunch" : "flag mask") + " freeze of event " +
                             std::to_string(k) + " at edge " + std::to_string(freeze) + ", " +
                             (frame ? "SPY_FRAME row " : "SPY_IN lane " + std::to_string(lane) + " row ") +
                             std::to_string(row) + " word " + std::to_string(part) + " acting at freeze edge " +
                             (offset < 0 ? "- 1" : offset > 0 ? "+ 1" : "itself") +
                             (on_selected ? ", a word of the selected event" : ", a word of the event before it");
          b.note("%s", what.c_str());

          const ApbRequest request = window_request(write, addr, value);
          const ApbResult result = access_acting_at(b, request, act);
          b.run(8);
          b.check(spy.frozen && spy.selected == k && spy.freeze_edge == freeze,
                  what + ": the model froze on the event at the planned edge");
          expect_answer(b, request, result, setup_for_act(act), served_expected, what);
          served_expected ? ++served : ++refused;

          // A read acting after the freeze edge sees the held word, the last frame word included
          if (!write && served_expected) {
            const bool known = frame ? frame_word_known(spy, row, part) : lane_word_known(spy, lane, row, part);
            const uint32_t held = frame ? frame_word(spy, row, part) : lane_word(spy, lane, row, part);
            b.check(known, what + ": the model knows the held word");
            if (known && !result.error && result.rdata != held) {
              Mismatch m;
              m.event = k;
              m.what = what + ": read data";
              m.expected = hex32(held);
              m.seen = hex32(result.rdata);
              b.fail(m);
            }
          }

          // The written word and its neighbours, with the event's status
          check_frozen(b, spy, k, held_after_condition(b));
          if (write) {
            const uint32_t expected = served_expected ? value : captured;
            const uint32_t modelled = frame ? frame_word(spy, row, part) : lane_word(spy, lane, row, part);
            b.check(modelled == expected, what + ": the model holds " + hex32(modelled) + ", expected " +
                                              hex32(expected));
            expect_window_word(b, addr, expected, what + (served_expected ? ": written" : ": not written"));
          }
          if (frame) {
            for (int v = 0; v < 8; ++v)
              if (frame_word_known(spy, row, v))
                expect_window_word(b, TCJ_SPY_FRAME(row, v), frame_word(spy, row, v),
                                   what + ": word " + std::to_string(v) + " of the row");
          } else {
            for (int neighbour = std::max(0, row - 1); neighbour <= std::min(255, row + 1); ++neighbour)
              for (int half = 0; half < 2; ++half)
                if (lane_word_known(spy, lane, neighbour, half))
                  expect_window_word(b, TCJ_SPY_IN(neighbour, half), lane_word(spy, lane, neighbour, half),
                                     what + ": row " + std::to_string(neighbour) + " half " + std::to_string(half));
          }
          if (variant == 3) {
            b.drain();
            read_back(b, spy, what.c_str());
          }
        }
  b.note("%ld window accesses served and %ld refused around the freeze edge", served, refused);
  b.check(served == 12 && refused == 16, "every case ran");
  spy_write(b, TCJ_SPY_FLAG_MASK, 0);
  b.run_events(2);
  b.drain();
}

// SPY_FRAME accesses during playback

struct PlannedAccess {
  uint64_t act = 0;
  int kind = 0;  // 0 frame write, 1 frame read, 2 input read, 3 record read
  std::string where;
};

uint64_t play_end_edge(const Bench& b, long last_played) {
  return b.predict_event_edge(last_played) + static_cast<uint64_t>(b.build.n_eta) + 1;
}

// Acting edges around the played events: their reference edges, their last frame words and the edge after.
// An input read at end_offset edges after the end of playback is taken first, unless end_offset is negative.
std::vector<PlannedAccess> plan_accesses(Bench& b, long first_played, long count, int end_offset, bool reads_only) {
  const uint64_t n = static_cast<uint64_t>(b.build.n_eta);
  std::vector<PlannedAccess> candidates;
  if (end_offset >= 0)
    candidates.push_back({play_end_edge(b, first_played + count - 1) + static_cast<uint64_t>(end_offset), 2,
                          "end of playback + " + std::to_string(end_offset)});
  for (long i = 0; i < count; ++i) {
    const uint64_t start = b.predict_event_edge(first_played + i);
    const int offset = static_cast<int>(i % 3) - 1;
    const std::string event = " of played event " + std::to_string(first_played + i);
    candidates.push_back({start + offset, static_cast<int>(i % 2),
                          "reference edge" + std::string(offset < 0 ? " - 1" : offset > 0 ? " + 1" : "") + event});
    if (i % 2 == 0)
      candidates.push_back({start + frame_end(b) - 1, 1, "last frame word" + event});
    else
      candidates.push_back({start + frame_end(b), 0, "edge after the last frame word" + event});
    candidates.push_back({start + n / 2, 3, "middle" + event});
  }

  // Keep the accesses apart, each set up after the one before has completed
  std::vector<PlannedAccess> plan;
  auto fits = [&](uint64_t act) {
    if (setup_for_act(act) <= b.edge() + 4) return false;
    for (const PlannedAccess& taken : plan)
      if (setup_for_act(act) <= completion(setup_for_act(taken.act), true) &&
          setup_for_act(taken.act) <= completion(setup_for_act(act), true))
        return false;
    return true;
  };
  for (PlannedAccess access : candidates) {
    if (reads_only && access.kind == 0) access.kind = 1;
    if (fits(access.act)) plan.push_back(access);
  }
  std::sort(plan.begin(), plan.end(), [](const PlannedAccess& x, const PlannedAccess& y) { return x.act < y.act; });
  return plan;
}

// Run the planned accesses. SPY_FRAME and RECORD are served unless the spy is armed, and SPY_IN only after
// playback has ended at edge play_end.
void run_plan(Bench& b, SpyModel& spy, const std::vector<PlannedAccess>& plan, bool armed, uint64_t play_end,
              long* compared, const std::string& label) {
  const int frame_words = b.build.frame_words();
  for (const PlannedAccess& access : plan) {
    // Take a frame row that the model knows, where there is one
    std::vector<int> known_rows;
    for (int r = 0; r < 8 * spy.held_events; ++r)
      if (r % 8 < frame_words && spy.frame_known[r]) known_rows.push_back(r);
    const int row = known_rows.empty() ? 8 * static_cast<int>(b.rng() % spy.held_events) +
                                             static_cast<int>(b.rng() % frame_words)
                                       : known_rows[b.rng() % known_rows.size()];
    const int slot = row / 8;
    const int word = static_cast<int>(b.rng() % 8);
    const int in_row = static_cast<int>(b.rng() % 256);
    ApbRequest request;
    bool served = !armed;
    if (access.kind == 0) {
      request = window_request(true, TCJ_SPY_FRAME(row, word), static_cast<uint32_t>(b.rng()));
    } else if (access.kind == 1) {
      request = window_request(false, TCJ_SPY_FRAME(row, word), 0);
    } else if (access.kind == 2) {
      request = window_request(false, TCJ_SPY_IN(in_row, word % 2), 0);
      served = !armed && access.act > play_end;
    } else {
      request = window_request(false, TCJ_SPY_RECORD(slot, word % 4), 0);
    }
    const uint32_t before = frame_word(spy, row, word);
    const bool known = frame_word_known(spy, row, word);
    const ApbResult result = access_acting_at(b, request, access.act);
    const std::string what = label + ", access acting at edge " + std::to_string(access.act) + ", " + access.where;
    b.note("%s: %s %s, %s", what.c_str(), request.write ? "write" : "read", hex32(request.addr).c_str(),
           answer_text(result).c_str());
    expect_answer(b, request, result, setup_for_act(access.act), served, what);

    // Compare the data with the model, and check that a refused write left the word as it was
    if (access.kind == 1 && served && known && !result.error) {
      ++*compared;
      if (result.rdata != before) {
        Mismatch m;
        m.what = what + ": SPY_FRAME row " + std::to_string(row) + " word " + std::to_string(word);
        m.expected = hex32(before);
        m.seen = hex32(result.rdata);
        b.fail(m);
      }
    }
    if (access.kind == 2 && served && !result.error && lane_word_known(spy, static_cast<int>(spy.lane_select), in_row,
                                                                       word % 2)) {
      ++*compared;
      const uint32_t expected = lane_word(spy, static_cast<int>(spy.lane_select), in_row, word % 2);
      if (result.rdata != expected) {
        Mismatch m;
        m.what = what + ": SPY_IN row " + std::to_string(in_row) + " half " + std::to_string(word % 2);
        m.expected = hex32(expected);
        m.seen = hex32(result.rdata);
        b.fail(m);
      }
    }
    if (access.kind == 3 && served && !result.error && spy.slots[slot].valid) {
      ++*compared;
      if (result.rdata != spy.slots[slot].word[word % 4]) {
        Mismatch m;
        m.event = spy.slots[slot].event;
        m.what = what + ": record " + std::to_string(slot) + " word " + std::to_string(word % 4);
        m.expected = hex32(spy.slots[slot].word[word % 4]);
        m.seen = hex32(result.rdata);
        b.fail(m);
      }
    }
    if (access.kind == 0)
      b.check(frame_word(spy, row, word) == (served ? request.wdata : before),
              what + ": the model took the write as " + (served ? "served" : "refused"));
  }
}

long first_event_from(Bench& b, uint64_t edge) {
  long index = std::max(0L, b.next_event_index() - 4);
  while (b.predict_event_edge(index) < edge) ++index;
  return index;
}

// Check that exactly the events from START to the count were played, once, with one PLAY_DONE
void check_played(Bench& b, SpyModel& spy, const FrameLog& log, long first_played, long count, long done_before,
                  const std::string& label) {
  std::vector<long> played;
  for (auto& item : log.entries)
    if (item.second.played) played.push_back(item.first);
  std::vector<long> expected;
  for (long i = 0; i < count; ++i) expected.push_back(first_played + i);
  std::string seen;
  for (long index : played) seen += " " + std::to_string(index);
  b.note("%s: played events%s", label.c_str(), seen.c_str());
  b.check(played == expected, label + ": events " + std::to_string(first_played) + " to " +
                                  std::to_string(first_played + count - 1) + " played, and no other");
  b.check(spy.play_done == done_before + 1 && !spy.session.active, label + ": one end of playback");
  b.check(log.off_slot == 0, label + ": every frame on its slot");
  expect_masked(b, TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE, TCJ_IRQ_PLAY_DONE, label + ": PLAY_DONE");
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE);
  expect_masked(b, TCJ_SPY_STATUS, spy.status_now(), 0xFFFFFFFFu, label + ": SPY_STATUS after playback");
}

std::vector<Towers> random_events(Bench& b, int count) {
  std::vector<Towers> events;
  for (int e = 0; e < count; ++e) {
    random_traffic(b);
    events.push_back(tcjm::generate_event(b.build, b.gen, b.rng));
  }
  return events;
}

void spy_frame_playback(Bench& b) {
  standard_spy_start(b, 400, true);
  SpyModel spy(b);
  use_random_events(b);
  b.run_events(2);
  const int per_pass = std::min(3, spy.held_events);
  long compared = 0;

  // Played rows and a random word in every frame row, with the spy never armed
  b.note("SPY_FRAME accesses during playback with the spy never armed");
  int first_row = static_cast<int>(b.rng() % 256);
  std::vector<std::vector<uint64_t>> rows = load_rows(b, first_row, random_events(b, per_pass));
  fill_frames(b);
  {
    FrameLog log;
    log.install(b);
    const long done_before = spy.play_done;
    configure_playback(b, first_row, per_pass, 2);
    const ApbResult start = b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
    const long first_played = first_event_from(b, switch_edge(start));
    const long count = 2L * per_pass;
    run_plan(b, spy, plan_accesses(b, first_played, count, 0, false), false,
             play_end_edge(b, first_played + count - 1), &compared, "never armed");
    run_until_played(b, spy);
    b.run_events(2);
    b.drain();
    check_played(b, spy, log, first_played, count, done_before, "never armed");
    compared += sweep_frames(b, spy, "frame spy after playback");
    compared += sweep_rows(b, spy, first_row, per_pass * b.build.n_eta, "played rows after playback");
    b.on_frame = nullptr;
  }

  // Frozen on captured events, with new rows loaded for playback
  b.note("SPY_FRAME and RECORD accesses during playback with the buffers frozen");
  spy_write(b, TCJ_SPY_FLAG_MASK, 0);
  spy_write(b, TCJ_SPY_COND, 0);
  arm(b);
  b.run_events(spy.held_events + 2);
  spy_write(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_FREEZE);
  b.run(4);
  b.check(spy.frozen && spy.held, "frozen by hand with valid records");
  b.drain();
  first_row = static_cast<int>(b.rng() % 256);
  rows = load_rows(b, first_row, random_events(b, per_pass));
  {
    FrameLog log;
    log.install(b);
    const long done_before = spy.play_done;
    configure_playback(b, first_row, per_pass, 1);
    const ApbResult start = b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
    const long first_played = first_event_from(b, switch_edge(start));
    run_plan(b, spy, plan_accesses(b, first_played, per_pass, 1, false), false,
             play_end_edge(b, first_played + per_pass - 1), &compared, "frozen");
    run_until_played(b, spy);
    b.run_events(2);
    b.drain();
    check_played(b, spy, log, first_played, per_pass, done_before, "frozen");
    read_back(b, spy, "frozen buffers after playback");
    b.on_frame = nullptr;
  }

  // Frame spy armed alone during playback refuses SPY_FRAME until a FREEZE
  b.note("SPY_FRAME accesses during playback with the frame spy armed alone, then frozen");
  {
    FrameSpyLog log;
    log.install(b, spy, rows);
    const long done_before = spy.play_done;
    configure_playback(b, first_row, per_pass, 0);
    const ApbResult start = b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
    const long first_played = first_event_from(b, switch_edge(start));
    b.run_until_event_started(first_played);
    expect_served(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM_FRAME, "ARM_FRAME while playing");
    for (int guard = 0; spy.first_capture < 0 && guard < 4 * b.build.n_eta; ++guard) b.step();
    const long first_captured = spy.first_capture;
    b.check(first_captured >= first_played, "the frame spy captures played events");
    if (first_captured < 0) return;
    run_until_record(b, spy, first_captured);
    b.run(2);

    // Refused accesses at the next captured event's last frame word and a few edges after it
    const int captured_slot = spy.slot_of(first_captured);
    const uint64_t next_last_word = b.predict_event_edge(first_captured + 1) + frame_end(b) - 1;
    for (int i = 0; i < 2; ++i) {
      const int row = 8 * captured_slot + static_cast<int>(b.rng() % b.build.frame_words());
      const int word = static_cast<int>(b.rng() % 8);
      const bool write = i == 0;
      const uint32_t held = frame_word(spy, row, word);
      const ApbRequest request = window_request(write, TCJ_SPY_FRAME(row, word), other_value(b, held));
      const uint64_t act = next_last_word + static_cast<uint64_t>(i) * (Bench::SPY_WAITS + 3);
      const std::string what = "frame spy armed alone, SPY_FRAME row " + std::to_string(row) + " word " +
                               std::to_string(word) + " acting at edge " + std::to_string(act);
      const ApbResult result = access_acting_at(b, request, act);
      b.note("%s: %s", what.c_str(), answer_text(result).c_str());
      expect_answer(b, request, result, setup_for_act(act), false, what);
      b.check(frame_word(spy, row, word) == held, what + ": the model kept the held word");
    }
    expect_served(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_FREEZE, "FREEZE during playback");
    b.run(4);
    b.check(spy.frozen && spy.session.active, "frozen with playback going on");

    // Served again once frozen, while playback goes on
    const uint64_t now = b.edge();
    const long next_played = first_event_from(b, now + 8);
    run_plan(b, spy, plan_accesses(b, next_played, 2, -1, true), false, UINT64_MAX, &compared,
             "frozen during playback");
    b.check(spy.session.active, "playback still runs after the reads");
    b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_STOP);
    run_until_played(b, spy);
    b.run_events(2);
    b.drain();
    b.check(log.off_slot == 0, "every frame on its slot");
    b.check(log.played_after(now) >= 2, "playback went on during the accesses");
    b.check(spy.play_done == done_before + 1, "one end of playback after STOP");
    long played_held = 0, live_held = 0;
    read_frame_spy(b, spy, log, "frame spy frozen during playback", &played_held, &live_held);
    b.check(played_held > 0 && live_held == 0, "the held events are played ones");
    expect_masked(b, TCJ_SPY_STATUS, spy.status_now(), 0xFFFFFFFFu, "SPY_STATUS after the frame spy playback");
    b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE | TCJ_IRQ_SPY_FROZEN);
    b.on_frame = nullptr;
  }
  b.note("%ld buffer and record words compared", compared);
  b.run_events(2);
  b.drain();
}

// Unaligned and out-of-range window addresses

// Read and write one address and check that both are refused
long expect_refused_pair(Bench& b, uint32_t addr, const std::string& what) {
  for (bool write : {false, true}) {
    const ApbRequest request = window_request(write, addr, static_cast<uint32_t>(b.rng()));
    const uint64_t setup_edge = b.edge() + 2;
    const ApbResult result = b.apb_at(request, setup_edge + 1);
    expect_answer(b, request, result, setup_edge, false, what);
  }
  return 2;
}

struct RefusedAddress {
  uint32_t addr;
  std::string what;
};

void spy_window_refused(Bench& b) {
  standard_spy_start(b, 400, false);
  SpyModel spy(b);
  use_random_events(b);
  const int frame_words = b.build.frame_words();
  const int slots = spy.held_events;
  long refused = 0, compared = 0;

  b.note("filling every lane row and frame row");
  for (int lane = 0; lane < b.n_lanes; ++lane) fill_lane(b, lane);
  fill_frames(b);

  // SPY_IN with a lane other than 0 selected
  const int lane = b.n_lanes > 1 ? 1 + static_cast<int>(b.rng() % (b.n_lanes - 1)) : 0;
  const int row = static_cast<int>(b.rng() % 256);
  const int half = static_cast<int>(b.rng() % 2);
  std::vector<RefusedAddress> inputs;
  for (uint32_t offset = 1; offset < 4; ++offset)
    inputs.push_back({TCJ_SPY_IN(row, half) + offset, "unaligned SPY_IN"});
  inputs.push_back({TCJ_SPY_IN(0, 0) + 1, "unaligned SPY_IN"});
  inputs.push_back({TCJ_SPY_IN(255, 1) + 3, "unaligned SPY_IN"});
  inputs.push_back({TCJ_SPY_IN(256, 0), "SPY_IN row 256"});
  inputs.push_back({TCJ_SPY_IN(256 + row, half), "SPY_IN row past 255"});
  inputs.push_back({TCJ_SPY_IN(511, 1), "SPY_IN row 511"});
  inputs.push_back({TCJ_SPY_IN(256 + row, half) + 2, "unaligned SPY_IN row past 255"});
  inputs.push_back({TCJ_SPY_IN(row, half) + 0x2000, "SPY_IN word above 0x6000"});
  inputs.push_back({TCJ_SPY_IN(row, half) + 0x8000, "SPY_IN word above 0x6000"});

  spy_write(b, TCJ_SPY_LANE, static_cast<uint32_t>(lane));
  for (const RefusedAddress& item : inputs) {
    const uint32_t aligned = item.addr & ~3u;
    const int alias_row = static_cast<int>((aligned - kInBase) / 8) % 256;
    const std::string what = item.what + " " + hex32(item.addr) + " on lane " + std::to_string(lane);
    b.note("%s", what.c_str());
    refused += expect_refused_pair(b, item.addr, what);

    // Neighbours: the rows around the word the address would name, and the first and last rows
    std::set<int> neighbours = {0, 255, alias_row, std::max(0, alias_row - 1), std::min(255, alias_row + 1)};
    for (int neighbour : neighbours)
      for (int h = 0; h < 2; ++h) {
        expect_window_word(b, TCJ_SPY_IN(neighbour, h), lane_word(spy, lane, neighbour, h),
                           what + ": neighbour row " + std::to_string(neighbour) + " half " + std::to_string(h));
        ++compared;
      }
  }

  // SPY_FRAME
  const int slot = static_cast<int>(b.rng() % slots);
  const int word_row = 8 * slot + static_cast<int>(b.rng() % frame_words);
  const int word = static_cast<int>(b.rng() % 8);
  std::vector<RefusedAddress> frames;
  for (uint32_t offset = 1; offset < 4; ++offset)
    frames.push_back({TCJ_SPY_FRAME(word_row, word) + offset, "unaligned SPY_FRAME"});
  frames.push_back({TCJ_SPY_FRAME(0, 0) + 2, "unaligned SPY_FRAME"});
  for (int s : {slot, slots - 1})
    for (int w = frame_words; w < 8; ++w)
      frames.push_back({TCJ_SPY_FRAME(8 * s + w, static_cast<int>(b.rng() % 8)), "SPY_FRAME row past the frame"});
  frames.push_back({TCJ_SPY_FRAME(8 * slots - 1, 7), "SPY_FRAME last row of the last slot"});
  if (TCJ_SPY_FRAME(8 * slots, 0) < kSpyEnd) {
    frames.push_back({TCJ_SPY_FRAME(8 * slots, 0), "SPY_FRAME row past the slots"});
    frames.push_back({TCJ_SPY_FRAME(8 * slots + (word_row % 8), word), "SPY_FRAME row past the slots"});
    frames.push_back({kSpyEnd - 4, "SPY_FRAME last word below 0x6000"});
  }
  frames.push_back({kSpyEnd, "first word above the frame spy"});
  frames.push_back({TCJ_SPY_FRAME(word_row, word) + 0x8000, "SPY_FRAME word above 0x6000"});
  frames.push_back({(TCJ_SPY_FRAME(word_row, word) + 0x1000) | 0x2000, "SPY_FRAME word above 0x6000"});

  for (const RefusedAddress& item : frames) {
    const uint32_t aligned = item.addr & ~3u;
    const int alias_row = static_cast<int>(((aligned - kFrameBase) / 0x20) % (8 * slots));
    const std::string what = item.what + " " + hex32(item.addr);
    b.note("%s", what.c_str());
    refused += expect_refused_pair(b, item.addr, what);

    // Neighbours: every word of the frame rows around the named row, within its slot and the next
    const int first = 8 * (alias_row / 8);
    std::set<int> neighbours = {first + frame_words - 1, (first + 8) % (8 * slots)};
    if (alias_row % 8 < frame_words) {
      neighbours.insert(alias_row);
      if (alias_row % 8 > 0) neighbours.insert(alias_row - 1);
      if (alias_row % 8 + 1 < frame_words) neighbours.insert(alias_row + 1);
    }
    for (int neighbour : neighbours)
      for (int v = 0; v < 8; ++v) {
        expect_window_word(b, TCJ_SPY_FRAME(neighbour, v), frame_word(spy, neighbour, v),
                           what + ": neighbour row " + std::to_string(neighbour) + " word " + std::to_string(v));
        ++compared;
      }
  }

  // Nothing else changed anywhere
  b.note("reading every lane row and frame row back");
  for (int l = 0; l < b.n_lanes; ++l) compared += sweep_lane(b, spy, l, "after the refused accesses");
  compared += sweep_frames(b, spy, "after the refused accesses");
  expect_masked(b, TCJ_SPY_STATUS, 0, 0xFFFFFFFFu, "SPY_STATUS after the refused accesses");
  b.note("%ld refused accesses, %ld words compared", refused, compared);
  b.check(compared >= 2L * 256 * b.n_lanes + 8L * frame_words * slots, "every word compared");
  b.run_events(2);
  b.drain();
}

// A different word in every lane of one input row

// Write a distinct word into one row of every lane and read every lane back
void write_every_lane(Bench& b, const SpyModel& spy, int row, const std::string& label) {
  std::set<uint32_t> used;
  std::vector<uint64_t> words(b.n_lanes);
  for (int lane = 0; lane < b.n_lanes; ++lane) {
    uint64_t word = 0;
    do {
      word = b.rng();
    } while (used.count(half_of(word, 0)) || used.count(half_of(word, 1)) || half_of(word, 0) == half_of(word, 1));
    used.insert(half_of(word, 0));
    used.insert(half_of(word, 1));
    words[lane] = word;
    load_lane_row(b, lane, row, word);
  }
  b.note("%s: row %d written on every lane", label.c_str(), row);

  // Read back in reverse lane order, then in order, each against the word written and the model
  for (int pass = 0; pass < 2; ++pass)
    for (int i = 0; i < b.n_lanes; ++i) {
      const int lane = pass == 0 ? b.n_lanes - 1 - i : i;
      b.check(spy.rows[lane][row] == words[lane] && spy.row_known[lane][row] == 3,
              label + ": the model holds the word written on lane " + std::to_string(lane));
      expect_lane_row(b, lane, row, words[lane], label);
    }
}

void spy_in_lanes(Bench& b) {
  standard_spy_start(b, 400, true);
  SpyModel spy(b);
  use_random_events(b);
  b.run_events(2);
  const int n = b.build.n_eta;
  long compared = 0;

  // Rows with their neighbours known, then one word per lane in three rows
  b.note("distinct words in every lane with the spy never armed");
  const int middle = 2 + static_cast<int>(b.rng() % 252);
  const std::set<int> around = {0, 1, middle - 1, middle, middle + 1, 254, 255};
  for (int lane = 0; lane < b.n_lanes; ++lane)
    for (int row : around) load_lane_row(b, lane, row, b.rng());
  for (int row : {0, middle, 255}) write_every_lane(b, spy, row, "never armed, row " + std::to_string(row));
  for (int row : around) compared += sweep_rows(b, spy, row, 1, "rows around the written rows");

  // Capture real data and freeze on the bunch of one event
  b.note("capture, then a bunch freeze");
  arm(b);
  const long k = b.next_event_index() + spy.held_events + 1;
  b.run_until_event_started(k);
  spy_write(b, TCJ_SPY_COND, TCJ_SPY_COND_BUNCH(b.event(k)->bunch) | TCJ_SPY_COND_BUNCH_EN);
  run_until_frozen(b, spy, 4L * spy.held_events);
  check_frozen(b, spy, k, held_after_condition(b));
  spy_write(b, TCJ_SPY_COND, 0);
  b.drain();

  // Pick a row of the selected event whose lanes hold different words
  const int slot = spy.slot_of(k);
  int row = -1;
  size_t most = 0;
  for (int j = 0; j < n; ++j) {
    std::set<uint64_t> distinct;
    for (int lane = 0; lane < b.n_lanes; ++lane) distinct.insert(spy.rows[lane][slot * n + j]);
    if (distinct.size() > most) {
      most = distinct.size();
      row = slot * n + j;
    }
  }
  b.note("row %d of slot %d holds %zu different words in %d lanes", row, slot, most, b.n_lanes);
  b.check(row >= 0 && most > 1, "a captured row holds different words in its lanes");
  if (row < 0) return;
  for (int lane = 0; lane < b.n_lanes; ++lane) {
    b.check(spy.row_known[lane][row] == 3, "the model knows the captured row of lane " + std::to_string(lane));
    expect_lane_row(b, lane, row, spy.rows[lane][row], "captured row");
  }

  // Overwrite the held row lane by lane, and check the rest of the slot
  write_every_lane(b, spy, row, "after the freeze, row " + std::to_string(row));
  compared += sweep_rows(b, spy, slot * n, n, "rows of the selected slot");

  // Play the slot, so the datapath shows each lane's own word
  b.note("playing the slot with the rewritten row");
  FrameLog log;
  log.install(b);
  const long done_before = spy.play_done;
  configure_playback(b, slot * n, 1, 1);
  const ApbResult start = b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
  const long first_played = first_event_from(b, switch_edge(start));
  run_until_played(b, spy);
  b.run_events(2);
  b.drain();
  check_played(b, spy, log, first_played, 1, done_before, "rewritten slot");
  const Event* played = b.event(first_played);
  b.check(!played || played->data_known, "the played event is predicted from its rows");
  read_back(b, spy, "after playing the rewritten slot");
  b.note("%ld further words compared", compared);
  b.on_frame = nullptr;
  b.run_events(2);
  b.drain();
}

// Window accesses set up at edge R, the first edge after rst_n

enum class Prior { Armed, Playing, Frozen };

void spy_window_first_edge(Bench& b) {
  standard_spy_start(b, 400, false);
  const uint32_t length = static_cast<uint32_t>(b.orbit_length());
  SpyModel spy(b);
  use_random_events(b);
  b.run_events(2);
  const int n = b.build.n_eta;
  const int frame_words = b.build.frame_words();
  const int per_pass = std::min(2, spy.held_events);
  long cases = 0;

  for (Prior prior : {Prior::Armed, Prior::Playing, Prior::Frozen})
    for (bool frame : {false, true})
      for (bool write : {false, true}) {
        // A word of the last slot, which capture does not reach before rst_n
        const int last_slot = spy.held_events - 1;
        const int lane = b.n_lanes > 1 ? 1 + static_cast<int>(b.rng() % (b.n_lanes - 1)) : 0;
        const int row = frame ? 8 * last_slot + static_cast<int>(b.rng() % frame_words)
                              : last_slot * n + static_cast<int>(b.rng() % n);
        const int part = static_cast<int>(b.rng() % (frame ? 8 : 2));
        const uint32_t addr = frame ? TCJ_SPY_FRAME(row, part) : TCJ_SPY_IN(row, part);
        const uint32_t other_addr = frame ? TCJ_SPY_FRAME(row, part ^ 1) : TCJ_SPY_IN(row, part ^ 1);
        const uint64_t lane0 = b.rng(), selected_lane = b.rng();
        const uint32_t old = static_cast<uint32_t>(b.rng()), kept = static_cast<uint32_t>(b.rng());
        const uint32_t value = other_value(b, frame ? old : half_of(lane0, part));
        const char* prior_name = prior == Prior::Armed ? "armed by ARM"
                                 : prior == Prior::Playing ? "playing"
                                                           : "frozen after ARM_FRAME";
        const int hold = 1 + static_cast<int>(b.rng() % 4);
        std::string what = std::string(frame ? "SPY_FRAME row " : "SPY_IN row ") + std::to_string(row) + " word " +
                           std::to_string(part) + (write ? " write" : " read") + " set up at edge R after rst_n low " +
                           std::to_string(hold) + " edges while " + prior_name;
        b.note("%s", what.c_str());

        // Load the played rows first, then the words, on lane 0 and another lane for SPY_IN, which rst_n leaves on
        // lane 0
        const int first_row = static_cast<int>(b.rng() % 256);
        if (prior == Prior::Playing) load_rows(b, first_row, random_events(b, per_pass));
        if (frame) {
          spy_write(b, addr, old);
          spy_write(b, other_addr, kept);
        } else {
          load_lane_row(b, 0, row, lane0);
          load_lane_row(b, lane, row, selected_lane);
        }
        spy_write(b, TCJ_SPY_LANE, static_cast<uint32_t>(lane));
        const uint32_t before = frame ? old : half_of(lane0, part);

        // Enter the state that rst_n ends
        if (prior == Prior::Playing) {
          configure_playback(b, first_row, per_pass, 0);
          expect_served(b, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START, what + ": START before rst_n");
          b.run_events(2);
        } else {
          spy_write(b, TCJ_SPY_FLAG_MASK, 0);
          spy_write(b, TCJ_SPY_COND, 0);
          expect_served(b, TCJ_SPY_CTRL, prior == Prior::Armed ? TCJ_SPY_CTRL_ARM : TCJ_SPY_CTRL_ARM_FRAME,
                        what + ": arm before rst_n");
          b.run_events(1);
          if (prior == Prior::Frozen) expect_served(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_FREEZE, what + ": FREEZE");
        }
        b.run(static_cast<long>(b.rng() % n));
        b.check(spy.armed || spy.frozen || spy.session.active, what + ": the spy is busy before rst_n");
        b.check(spy.slots[last_slot].event < 0, what + ": capture has not reached the last slot");

        // rst_n low for a few edges, then the access set up at edge R
        b.hold_apb_during_reset(true);
        b.set_rst_n(false);
        b.run(hold);
        b.hold_apb_during_reset(false);
        b.set_rst_n(true);
        const uint64_t release = b.queued_edge();
        const ApbRequest request = window_request(write, addr, value);
        const ApbResult result = b.apb_at(request, release + 1);
        expect_answer(b, request, result, release, true, what);
        if (!write && !result.error && result.rdata != before) {
          Mismatch m;
          m.what = what + ": read data";
          m.expected = hex32(before);
          m.seen = hex32(result.rdata);
          b.fail(m);
        }
        b.check(!spy.armed && !spy.frozen && !spy.session.active, what + ": the model is idle after rst_n");

        // Read the words back after the reset, and the row of the lane selected before it
        realign_after_rst_n(b, length);
        expect_masked(b, TCJ_SPY_LANE, 0, 0xFFFFFFFFu, what + ": SPY_LANE reset value");
        const uint32_t expected = write ? value : before;
        if (frame) {
          expect_window_word(b, addr, expected, what + ": the word");
          expect_window_word(b, other_addr, kept, what + ": the other word of the row");
        } else {
          const uint64_t mask = 0xFFFFFFFFull << (32 * part);
          const uint64_t written = write ? (lane0 & ~mask) | (static_cast<uint64_t>(value) << (32 * part)) : lane0;
          expect_lane_row(b, 0, row, written, what + ": lane 0");
          expect_lane_row(b, lane, row, selected_lane, what + ": the lane selected before rst_n");
        }
        const uint32_t modelled = frame ? frame_word(spy, row, part) : lane_word(spy, 0, row, part);
        b.check(modelled == expected, what + ": the model holds " + hex32(modelled) + ", expected " + hex32(expected));
        ++cases;
      }
  b.note("%ld window accesses set up at the first edge after rst_n", cases);
  b.check(cases == 12, "every case ran");
  b.run_events(2);
  b.drain();
}

// Served spy window reads and writes cut by rst_n for one edge, with an access set up at edge R

enum class FirstAccess { SpyIn, SpyFrame, SpyFrameWrite, SpyRegister, RamWindow };

void spy_window_reset_edges(Bench& b) {
  standard_spy_start(b, 400, false);
  const uint32_t length = static_cast<uint32_t>(b.orbit_length());
  SpyModel spy(b);
  use_random_events(b);
  b.run_events(2);
  const int n = b.build.n_eta;
  const int frame_words = b.build.frame_words();
  long abandoned = 0, answered = 0, written_cases = 0;

  // Fill every frame row, so that the model knows each word
  fill_frames(b);

  for (bool write : {false, true}) {
    // A read completes at setup + 6 and a write at setup + 4. Both act at setup + 2.
    const uint64_t complete = 1 + Bench::SPY_WAITS + (write ? 0 : Bench::SPY_READ_EXTRA_WAITS);
    const uint64_t act = 2;
    for (bool frame : {false, true})
      for (uint64_t offset = 0; offset <= complete + 1; ++offset)
        for (FirstAccess kind : {FirstAccess::SpyIn, FirstAccess::SpyFrame, FirstAccess::SpyFrameWrite,
                                 FirstAccess::SpyRegister, FirstAccess::RamWindow}) {
          const int lane = b.n_lanes > 1 ? 1 + static_cast<int>(b.rng() % (b.n_lanes - 1)) : 0;
          const int slot = static_cast<int>(b.rng() % spy.held_events);
          const int row = frame ? 8 * slot + static_cast<int>(b.rng() % frame_words) : static_cast<int>(b.rng() % 256);
          const int part = static_cast<int>(b.rng() % (frame ? 8 : 2));
          const uint32_t addr = frame ? TCJ_SPY_FRAME(row, part) : TCJ_SPY_IN(row, part);
          const uint64_t lane0 = b.rng(), selected_lane = b.rng();

          // Load the row on lane 0 and on the lane the read selects, which rst_n sets back to lane 0
          load_lane_row(b, 0, row % 256, lane0);
          load_lane_row(b, lane, row % 256, selected_lane);
          if (frame) spy_write(b, addr, static_cast<uint32_t>(b.rng()));
          const uint32_t held = frame ? frame_word(spy, row, part) : half_of(selected_lane, part);
          const uint32_t value = other_value(b, held);

          const uint64_t setup = b.edge() + 4;
          const uint64_t low = setup + offset;
          const uint64_t first = low + 1;
          const std::string buffer = frame ? "SPY_FRAME row " : "SPY_IN lane " + std::to_string(lane) + " row ";
          const std::string what = buffer + std::to_string(row) + " word " + std::to_string(part) +
                                   (write ? " write" : " read") + " set up at edge " + std::to_string(setup) +
                                   ", rst_n low at edge " + std::to_string(low) + " alone (setup + " +
                                   std::to_string(offset) + ")";
          b.note("%s", what.c_str());
          b.before_edge = [&b, low](uint64_t at) {
            if (at + 1 == low) b.set_rst_n(false);
            if (at == low) b.set_rst_n(true);
          };
          const ApbRequest request = window_request(write, addr, value);
          const ApbResult result = b.apb_at(request, setup + 1);
          b.run_until_edge(first);
          b.before_edge = nullptr;

          // Check the cut access. It is answered only when pready is high before the first edge with rst_n low, and
          // a write is dropped when rst_n is low at its acting edge or before.
          const bool written = write && offset > act;
          const uint32_t after = written ? value : held;
          if (written) ++written_cases;
          if (offset >= complete) {
            expect_answer(b, request, result, setup, true, what);
            if (!write && !result.abandoned && !result.error && result.rdata != held) {
              Mismatch m;
              m.what = what + ": read data";
              m.expected = hex32(held);
              m.seen = hex32(result.rdata);
              b.fail(m);
            }
            ++answered;
          } else {
            b.check(result.abandoned && result.edge == low,
                    what + ": the transfer is abandoned at edge " + std::to_string(low) + " without an answer, seen " +
                        answer_text(result));
            ++abandoned;
          }

          // Set up one access at edge R, a spy window read (lane 0 for SPY_IN), a SPY_FRAME write, a spy register
          // read or a RAM window read
          ApbRequest next;
          uint32_t expected = 0;
          std::string label;
          if (kind == FirstAccess::SpyIn) {
            next = window_request(false, TCJ_SPY_IN(row % 256, part % 2), 0);
            expected = half_of(lane0, part % 2);
            label = "SPY_IN lane 0 row " + std::to_string(row % 256);
          } else if (kind == FirstAccess::SpyFrame) {
            const int frame_slot = static_cast<int>(b.rng() % spy.held_events);
            const int frame_row = 8 * frame_slot + static_cast<int>(b.rng() % frame_words);
            const int word = static_cast<int>(b.rng() % 8);
            next = window_request(false, TCJ_SPY_FRAME(frame_row, word), 0);
            expected = frame_word(spy, frame_row, word);
            label = "SPY_FRAME row " + std::to_string(frame_row);
          } else if (kind == FirstAccess::SpyFrameWrite) {
            // Pick a frame row other than the one the cut access used
            int frame_row = row;
            while (frame && frame_row == row)
              frame_row = 8 * static_cast<int>(b.rng() % spy.held_events) + static_cast<int>(b.rng() % frame_words);
            if (!frame)
              frame_row = 8 * static_cast<int>(b.rng() % spy.held_events) + static_cast<int>(b.rng() % frame_words);
            const int word = static_cast<int>(b.rng() % 8);
            next = window_request(true, TCJ_SPY_FRAME(frame_row, word), static_cast<uint32_t>(b.rng()));
            label = "SPY_FRAME row " + std::to_string(frame_row) + " word " + std::to_string(word) + " write";
          } else if (kind == FirstAccess::SpyRegister) {
            next = window_request(false, TCJ_PLAY_CFG, 0);
            expected = TCJ_PLAY_CFG_RESET;
            label = "PLAY_CFG";
          } else {
            // rst_n makes bank 0 live, so the window reads bank 1
            const int cal_row = row % n;
            const int word = b.build.n_phi / 32 + static_cast<int>(b.rng() % 8);
            next = window_request(false, TCJ_CAL_ROW(cal_row, word), 0);
            const StoredWord& stored = b.bank_state(1).cal[cal_row][word];
            b.check(stored.known, what + ": the bench knows calibration row " + std::to_string(cal_row) + " of bank 1");
            expected = stored.value;
            label = "calibration row " + std::to_string(cal_row) + " word " + std::to_string(word);
          }
          const std::string at_first = label + " read set up at edge R = " + std::to_string(first) + " after " + what;
          if (b.edge() != first) throw std::runtime_error("edge R " + std::to_string(first) + " missed");
          const ApbResult reply = b.apb_at(next, first + 1);
          const bool short_spy = kind == FirstAccess::SpyRegister || kind == FirstAccess::SpyFrameWrite;
          const int waits = kind == FirstAccess::RamWindow ? Bench::WINDOW_WAITS
                            : short_spy                    ? Bench::SPY_WAITS
                                                           : Bench::SPY_WAITS + Bench::SPY_READ_EXTRA_WAITS;
          const uint64_t due = first + 1 + static_cast<uint64_t>(waits);
          if (reply.abandoned || reply.error || reply.edge != due || (!next.write && reply.rdata != expected)) {
            Mismatch m;
            m.what = at_first;
            m.expected = "OKAY at edge " + std::to_string(due) + (next.write ? "" : " data " + hex32(expected));
            m.seen = answer_text(reply);
            b.fail(m);
          }

          // Read back the word the cut access left and the row of lane 0
          realign_after_rst_n(b, length);
          const uint32_t modelled = frame ? frame_word(spy, row, part) : lane_word(spy, lane, row, part);
          b.check(modelled == after, what + ": the spy model holds " + hex32(modelled) + ", expected " + hex32(after));
          if (next.write) expect_window_word(b, next.addr, next.wdata, at_first + ": the word after rst_n");
          if (frame) {
            expect_window_word(b, addr, after, what + ": the word after rst_n");
          } else {
            const uint64_t mask = 0xFFFFFFFFull << (32 * part);
            const uint64_t left = (selected_lane & ~mask) | (static_cast<uint64_t>(after) << (32 * part));
            expect_lane_row(b, 0, row, lane0, what + ": lane 0 after rst_n");
            expect_lane_row(b, lane, row, left, what + ": the lane of the access after rst_n");
          }
        }
  }
  b.note("%ld cut spy accesses abandoned and %ld answered, %ld writes written", abandoned, answered, written_cases);
  b.check(abandoned == 100 && answered == 40 && written_cases == 30, "every case ran");
  b.run_events(2);
  b.drain();
}

// ARM, ARM_FRAME and FREEZE acting around the first edge of an event

void spy_arm_event_edges(Bench& b) {
  standard_spy_start(b, 400, true);
  SpyModel spy(b);
  use_random_events(b);
  b.run_events(2);
  spy_write(b, TCJ_SPY_FLAG_MASK, 0);
  spy_write(b, TCJ_SPY_COND, 0);
  long rounds = 0;

  for (bool frame_only : {false, true}) {
    // Fill every input row, which ARM_FRAME leaves as it was
    if (frame_only) {
      std::vector<Towers> loaded;
      load_every_row(b, spy, &loaded);
    }
    for (int offset = -2; offset <= 2; ++offset) {
      const std::string kind = frame_only ? "ARM_FRAME" : "ARM";
      const std::string at = std::string(offset < 0 ? "- " : "+ ") + std::to_string(offset < 0 ? -offset : offset);

      // Arm at E_k + offset. The first captured event is the first that starts at or after the acting edge.
      const long k = b.next_event_index() + 2;
      const uint64_t arm_act = b.predict_event_edge(k) + static_cast<uint64_t>(offset + 2) - 2;
      const std::string what = kind + " acting at E_k " + at + " of event " + std::to_string(k) + " (edge " +
                               std::to_string(arm_act) + ")";
      b.note("%s", what.c_str());
      ApbRequest request = window_request(true, TCJ_SPY_CTRL, frame_only ? TCJ_SPY_CTRL_ARM_FRAME : TCJ_SPY_CTRL_ARM);
      ApbResult result = access_acting_at(b, request, arm_act);
      expect_answer(b, request, result, setup_for_act(arm_act), true, what);
      b.run_events(3);
      const long first = offset <= 0 ? k : k + 1;
      b.check(spy.first_capture == first, what + ": the model captures event " + std::to_string(first) +
                                              " first, seen " + std::to_string(spy.first_capture));

      // Freeze by hand at E_j + offset of a later event. The event registered at the freeze edge takes a slot.
      const long j = b.next_event_index() + 2;
      const uint64_t freeze_act = b.predict_event_edge(j) + static_cast<uint64_t>(offset + 2) - 2;
      const std::string freeze_what = what + ", FREEZE acting at E_j " + at + " of event " + std::to_string(j) +
                                      " (edge " + std::to_string(freeze_act) + ")";
      b.note("%s", freeze_what.c_str());
      request.wdata = TCJ_SPY_CTRL_FREEZE;
      result = access_acting_at(b, request, freeze_act);
      expect_answer(b, request, result, setup_for_act(freeze_act), true, freeze_what);
      b.run(8);
      b.check(spy.frozen && spy.freeze_edge == freeze_act, freeze_what + ": the model froze at the acting edge");
      b.drain();

      // Compare the status, records, held rows and frames with the model
      expect_masked(b, TCJ_SPY_STATUS, spy.status_now(), 0xFFFFFFFFu, freeze_what + ": SPY_STATUS");
      expect_masked(b, TCJ_IRQ_STATUS, TCJ_IRQ_SPY_FROZEN, TCJ_IRQ_SPY_FROZEN, freeze_what + ": SPY_FROZEN");
      b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_SPY_FROZEN);
      read_back(b, spy, freeze_what.c_str());
      ++rounds;
    }
  }
  b.check(rounds == 10, "every case ran");
  b.run_events(2);
  b.drain();
}

// Playback reads words 0 to 2 of the next played event ahead. The first words of an event are rewritten between two
// playbacks, STOP acts on each edge from five before to two after the start of an event whose words were read
// ahead, and SPY_IN is read back to back from the STOP on.

void play_read_ahead_edges(Bench& b) {
  standard_spy_start(b, 400, false);
  SpyModel spy(b);
  use_random_events(b);
  b.run_events(2);
  const int per_pass = std::min(2, spy.held_events);
  FrameLog log;
  log.install(b);
  long served_reads = 0, refused_reads = 0, played = 0;

  for (int offset = -5; offset <= 2; ++offset) {
    const int first_row = static_cast<int>(b.rng() % 256);
    load_rows(b, first_row, random_events(b, per_pass));
    configure_playback(b, first_row, per_pass, 1);
    spy_write(b, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
    run_until_played(b, spy);

    // Rewrite words 0 to 2 of the first stored event on every lane, which the first playback read ahead
    const std::vector<Towers> fresh = random_events(b, 1);
    const std::vector<std::vector<uint64_t>> packed = tcjm::pack_lanes(b.build, fresh.front());
    for (int lane = 0; lane < b.n_lanes; ++lane) {
      spy_write(b, TCJ_SPY_LANE, static_cast<uint32_t>(lane));
      for (int j = 0; j < 3; ++j) {
        const int row = (first_row + j) % 256;
        spy_write(b, TCJ_SPY_IN(row, 0), half_of(packed[lane][j], 0));
        spy_write(b, TCJ_SPY_IN(row, 1), half_of(packed[lane][j], 1));
      }
    }

    // Play until stopped. The third played event starts the second pass, and its first words are read ahead in the
    // last three edges of the event before it.
    configure_playback(b, first_row, per_pass, 0);
    const ApbResult start = b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
    const long first_played = first_event_from(b, switch_edge(start));
    const long k = first_played + 2;
    const uint64_t act = b.predict_event_edge(k) + static_cast<uint64_t>(offset + 5) - 5;
    const std::string at = std::string(offset < 0 ? "- " : "+ ") + std::to_string(offset < 0 ? -offset : offset);
    const std::string what = "STOP acting at E_k " + at + " of event " + std::to_string(k) + " (edge " +
                             std::to_string(act) + "), playback from row " + std::to_string(first_row);
    b.note("%s", what.c_str());
    ApbRequest stop = window_request(true, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_STOP);
    const ApbResult stopped = access_acting_at(b, stop, act);
    expect_answer(b, stop, stopped, setup_for_act(act), true, what);

    // Read SPY_IN back to back, refused while playing and then served with the stored word
    for (int i = 0; i < 16; ++i) {
      const int row = (first_row + i % 3) % 256;
      const int half = (i / 3) % 2;
      const ApbResult result = b.apb_read(TCJ_SPY_IN(row, half), false);
      if (result.error) {
        ++refused_reads;
        continue;
      }
      ++served_reads;
      const uint32_t expected = lane_word(spy, static_cast<int>(spy.lane_select), row, half);
      if (result.rdata != expected) {
        Mismatch m;
        m.what = what + ": SPY_IN lane " + std::to_string(spy.lane_select) + " row " + std::to_string(row) +
                 " half " + std::to_string(half) + " read completing at edge " + std::to_string(result.edge);
        m.expected = hex32(expected);
        m.seen = hex32(result.rdata);
        b.fail(m);
      }
    }
    b.run_events(3);
    b.drain();
    b.check(!spy.session.active, what + ": playback ended");

    // Check that the rewritten event played first and the events from STOP on are live
    const auto source = spy.played_from.find(first_played);
    b.check(source != spy.played_from.end() && source->second.first == first_row && source->second.second == 0,
            what + ": event " + std::to_string(first_played) + " played from the rewritten rows");
    const long last_played = offset < 0 ? k - 1 : k;
    const std::vector<long> expected = log.started_between(switch_edge(start), b.predict_event_edge(last_played) + 1);
    b.check(spy.played_events == expected && !expected.empty() && expected.back() == last_played,
            what + ": events " + std::to_string(first_played) + " to " + std::to_string(last_played) + " played");
    played += static_cast<long>(spy.played_events.size());
    b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE);
  }
  b.note("%ld events played, %ld SPY_IN reads refused while playing and %ld served", played, refused_reads,
         served_reads);
  b.check(served_reads > 0 && refused_reads > 0, "reads of both outcomes");
  b.run_events(2);
  b.drain();
}

// RAM window, spy window and register accesses back to back, mostly with no idle cycle between them

void window_spy_back_to_back(Bench& b) {
  standard_spy_start(b, 400, false);
  SpyModel spy(b);
  use_random_events(b);
  b.run_events(2);
  const int n = b.build.n_eta;
  const int frame_words = b.build.frame_words();
  const int mask_words = b.build.n_phi / 32;
  const long accesses = b.options.events > 0 ? b.options.events : 600;

  // Fill every frame row and eight input rows of every lane, so that the model knows each word read
  fill_frames(b);
  std::vector<int> in_rows;
  for (int i = 0; i < 8; ++i) in_rows.push_back(static_cast<int>(b.rng() % 256));
  for (int lane = 0; lane < b.n_lanes; ++lane)
    for (int row : in_rows) load_lane_row(b, lane, row, b.rng());

  long counts[10] = {};
  long data_compared = 0;
  b.note("%ld accesses in random order", accesses);
  for (long i = 0; i < accesses; ++i) {
    if (b.rng() % 6 == 0) b.run(1 + static_cast<long>(b.rng() % 2));
    const int choice = static_cast<int>(b.rng() % 10);
    const int row = static_cast<int>(b.rng() % n);
    const int in_row = in_rows[b.rng() % in_rows.size()];
    const int half = static_cast<int>(b.rng() % 2);
    const int frame_row = 8 * static_cast<int>(b.rng() % spy.held_events) + static_cast<int>(b.rng() % frame_words);
    const int frame_part = static_cast<int>(b.rng() % 8);
    const uint32_t value = static_cast<uint32_t>(b.rng());
    const uint32_t ram_addr = b.rng() % 2 ? TCJ_CAL_ROW(row, static_cast<int>(b.rng() % (mask_words + 8)))
                                          : TCJ_JET_ROW(row, static_cast<int>(b.rng() % 8));
    ApbRequest request;
    uint32_t expected = 0;
    bool compare_data = false;
    switch (choice) {
      case 0:
        request = window_request(true, ram_addr, value);
        break;
      case 1:
        // The bench compares the read with the idle bank as written
        request = window_request(false, ram_addr, 0);
        request.check_data = true;
        break;
      case 2:
        request = window_request(true, TCJ_SPY_IN(in_row, half), value);
        break;
      case 3:
        request = window_request(false, TCJ_SPY_IN(in_row, half), 0);
        expected = lane_word(spy, static_cast<int>(spy.lane_select), in_row, half);
        compare_data = true;
        break;
      case 4:
        request = window_request(b.rng() % 2 != 0, TCJ_SPY_FRAME(frame_row, frame_part), value);
        expected = frame_word(spy, frame_row, frame_part);
        compare_data = !request.write;
        break;
      case 5:
        request = window_request(true, TCJ_SPY_LANE, static_cast<uint32_t>(b.rng() % b.n_lanes));
        break;
      case 6:
        request = window_request(false, TCJ_SPY_STATUS, 0);
        request.check_data = true;
        break;
      case 7:
        // An unused word of a calibration row, refused with no wait state
        request = window_request(b.rng() % 2 != 0, TCJ_CAL_ROW(row, mask_words + 8), value);
        break;
      case 8:
        // A SPY_IN row past 255, refused with the spy's wait states and zero read data
        request = window_request(b.rng() % 2 != 0, TCJ_SPY_IN(256 + in_row, half), value);
        compare_data = !request.write;
        break;
      default:
        request = window_request(b.rng() % 2 != 0, TCJ_IRQ_ENABLE, value & 0x7FFu);
        request.check_data = true;
        break;
    }
    const ApbResult result = b.apb(request);
    ++counts[choice];
    if (compare_data && !result.error && result.rdata != expected) {
      Mismatch m;
      m.what = std::string("read ") + hex32(request.addr) + " completing at edge " + std::to_string(result.edge) +
               " in a back to back sequence";
      m.expected = hex32(expected);
      m.seen = hex32(result.rdata);
      b.fail(m);
    }
    if (compare_data && choice == 8 && !(result.error && result.rdata == 0))
      b.check(false, "SPY_IN row " + std::to_string(256 + in_row) + " refused with zero read data at edge " +
                         std::to_string(result.edge));
    if (compare_data) ++data_compared;
    if (i % 200 == 199) b.note("%ld accesses done", i + 1);
  }
  b.note("%ld accesses, %ld spy buffer reads compared", accesses, data_compared);
  for (int choice = 0; choice < 10; ++choice)
    b.check(counts[choice] > 0, "access kind " + std::to_string(choice) + " drawn");
  b.run_events(2);
  b.drain();
}

}  // namespace

void test_spy_window_freeze_edge(Bench& b) { spy_window_freeze_edge(b); }
void test_spy_frame_playback(Bench& b) { spy_frame_playback(b); }
void test_spy_window_refused(Bench& b) { spy_window_refused(b); }
void test_spy_in_lanes(Bench& b) { spy_in_lanes(b); }
void test_spy_window_first_edge(Bench& b) { spy_window_first_edge(b); }
void test_spy_window_reset_edges(Bench& b) { spy_window_reset_edges(b); }
void test_spy_arm_event_edges(Bench& b) { spy_arm_event_edges(b); }
void test_play_read_ahead_edges(Bench& b) { play_read_ahead_edges(b); }
void test_window_spy_back_to_back(Bench& b) { window_spy_back_to_back(b); }

}  // namespace tcjtb
