// Spy and playback tests

#include <algorithm>
#include <cstdio>
#include <map>
#include <stdexcept>
#include <string>

#include "tcj_bench.h"
#include "tcj_evgen.h"
#include "tcj_regs.h"
#include "tcj_spy_model.h"
#include "tcj_tests.h"
#include "tcj_upset.h"

namespace tcjtb {

namespace spy {

// Register helpers

void expect_masked(Bench& b, uint32_t addr, uint32_t expected, uint32_t mask, const std::string& what) {
  ApbResult result = b.apb_read(addr, false);
  if (result.error || (result.rdata & mask) != (expected & mask)) {
    Mismatch m;
    m.what = what + " at " + hex32(addr);
    m.expected = hex32(expected & mask);
    m.seen = result.error ? std::string("PSLVERR") : hex32(result.rdata & mask);
    b.fail(m);
  }
}

void spy_write(Bench& b, uint32_t addr, uint32_t value) { b.apb_write(addr, value); }

void arm(Bench& b) { spy_write(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM); }

void configure_playback(Bench& b, int first_row, int events, int passes) {
  spy_write(b, TCJ_PLAY_CFG, TCJ_PLAY_CFG_VALUE(first_row, events, passes));
}

// Read every lane row and the frames of every held event and compare them with the model
void read_back(Bench& b, SpyModel& spy, const char* label) {
  const int n = b.build.n_eta;
  long rows_checked = 0, frames_checked = 0, valid_slots = 0, mismatches = 0;
  auto report = [&](long event, int word, int lane, const std::string& what, uint32_t expected, uint32_t seen) {
    ++mismatches;
    Mismatch m;
    m.event = event;
    m.word = word;
    m.lane = lane;
    m.what = std::string(label) + " " + what;
    m.expected = hex32(expected);
    m.seen = hex32(seen);
    b.fail(m);
  };

  // Records
  for (int s = 0; s < spy.held_events; ++s) {
    const SpyModel::Slot& slot = spy.slots[s];
    ApbResult word0 = b.apb_read(TCJ_SPY_RECORD(s, 0), false);
    bool valid = (word0.rdata & TCJ_SPY_RECORD_VALID) != 0;
    if (word0.error || valid != slot.valid)
      report(slot.event, 0, -1, "record " + std::to_string(s) + " VALID", slot.valid, word0.error ? 0xDEADu : valid);
    if (!slot.valid) continue;
    ++valid_slots;
    if (word0.rdata != slot.word[0])
      report(slot.event, 0, -1, "record " + std::to_string(s) + " bunch, tag, bank, VALID", slot.word[0], word0.rdata);
    for (int w = 1; w < 4; ++w) {
      ApbResult result = b.apb_read(TCJ_SPY_RECORD(s, w), false);
      if (result.error || result.rdata != slot.word[w])
        report(slot.event, w, -1, "record " + std::to_string(s) + " word", slot.word[w],
               result.error ? 0xDEADu : result.rdata);
    }
  }

  // Every lane row
  for (int lane = 0; lane < b.n_lanes; ++lane) {
    spy_write(b, TCJ_SPY_LANE, static_cast<uint32_t>(lane));
    for (int row = 0; row < 256; ++row) {
      int s = row / n;
      bool compare = s < spy.held_events && spy.slots[s].valid && spy.row_known[lane][row] == 3;
      for (int w = 0; w < 2; ++w) {
        ApbResult result = b.apb_read(TCJ_SPY_IN(row, w), false);
        if (result.error) {
          report(-1, row, lane, "input row read refused", 0, 0xDEADu);
          continue;
        }
        if (!compare) continue;
        uint32_t expected = static_cast<uint32_t>(spy.rows[lane][row] >> (32 * w));
        if (result.rdata != expected)
          report(spy.slots[s].event, row % n, lane, "input row " + std::to_string(row) + " half " + std::to_string(w),
                 expected, result.rdata);
      }
      if (compare) ++rows_checked;
    }
  }

  // Frames of the held events
  for (int s = 0; s < spy.held_events; ++s) {
    if (!spy.slots[s].valid) continue;
    for (int w = 0; w < b.build.frame_words(); ++w) {
      int row = 8 * s + w;
      for (int v = 0; v < 8; ++v) {
        ApbResult result = b.apb_read(TCJ_SPY_FRAME(row, v), false);
        if (!result.error && !((spy.frame_known[row] >> v) & 1)) continue;
        if (result.error || result.rdata != spy.frames[row][v])
          report(spy.slots[s].event, w, v / 2, "frame row " + std::to_string(row) + " word " + std::to_string(v),
                 spy.frames[row][v], result.error ? 0xDEADu : result.rdata);
      }
      ++frames_checked;
    }
  }
  b.note("%s: %ld valid records, %ld lane rows and %ld frame words compared, %ld mismatches", label, valid_slots,
         rows_checked, frames_checked, mismatches);
  b.check(valid_slots > 0 && rows_checked == valid_slots * n * b.n_lanes, std::string(label) + ": held rows compared");
}

// Check the status after a freeze against the model and the held count of the specification
void check_frozen(Bench& b, SpyModel& spy, long selected, int expected_held) {
  b.check(spy.frozen && spy.selected == selected,
          "model froze on event " + std::to_string(selected) + ", froze on " + std::to_string(spy.selected));
  int held = 0;
  for (auto& slot : spy.slots) held += slot.valid;
  if (expected_held >= 0)
    b.check(held == expected_held, "held events " + std::to_string(held) + ", specification table gives " +
                                       std::to_string(expected_held));
  int s = spy.slot_of(selected);
  uint32_t status = TCJ_SPY_STATUS_FROZEN | TCJ_SPY_STATUS_HELD | (static_cast<uint32_t>(s * b.build.n_eta) << 8) |
                    (static_cast<uint32_t>(s) << 16) | (spy.frame_only ? TCJ_SPY_STATUS_FRAME_ONLY : 0u) |
                    (spy.session.active ? TCJ_SPY_STATUS_PLAYING : 0u);
  expect_masked(b, TCJ_SPY_STATUS, status, 0xFFFFFFFFu, "SPY_STATUS after the freeze");
  expect_masked(b, TCJ_IRQ_STATUS, TCJ_IRQ_SPY_FROZEN, TCJ_IRQ_SPY_FROZEN, "IRQ_STATUS.SPY_FROZEN");
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_SPY_FROZEN);
}

// Held events after a condition freeze with events back to back
int held_after_condition(const Bench& b) {
  int events = 256 / b.build.n_eta;
  int after = (b.build.frame_l() + b.build.frame_words() - 1) / b.build.n_eta;
  return events - after;
}

void wait_markers_spy(Bench& b) { b.run_until_edge(b.next_marker_edge(b.edge()) + 1); }

// Restore the orbit length and the banks that rst_n cleared, and realign
void restore_after_rst_n(Bench& b, uint32_t length) {
  b.apb_write(TCJ_ORBIT_LENGTH, length);
  b.run(2);
  b.schedule_resync(b.queued_edge() + 1);
  b.run(4);
  b.load_both_banks(b.random_image(b.rng, true));
  b.clear_status();
  wait_markers_spy(b);
}

// First reference edge that a START or STOP switches, one edge before the access completes
uint64_t switch_edge(const ApbResult& result) { return result.edge - 1; }

void run_until_frozen(Bench& b, SpyModel& spy, long max_events) {
  long guard = 0;
  while (!spy.frozen && guard < max_events) {
    b.run_events(1);
    ++guard;
  }
  b.check(spy.frozen, "the freeze condition was met");
  b.run(8);
}

void standard_spy_start(Bench& b, int orbit_length, bool random_leads) {
  b.read_build();
  b.start_traffic(orbit_length, static_cast<int>(b.rng() % (b.build.n_eta / 2)), random_leads);
  b.note("loading random banks");
  b.load_both_banks(b.random_image(b.rng, true));
  b.clear_status();
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_SPY_FROZEN | TCJ_IRQ_PLAY_DONE);
}

void random_traffic(Bench& b) {
  b.gen.pileup_mean_gev = 0.3 + (b.rng() % 10) * 0.1;
  b.gen.n_jets = 1 + static_cast<int>(b.rng() % 5);
  b.gen.n_eg = static_cast<int>(b.rng() % 4);
  b.gen.n_tau = static_cast<int>(b.rng() % 3);
  b.gen.jet_et_min = 10;
  b.gen.jet_et_max = 60 + static_cast<double>(b.rng() % 200);
  b.gen.saturate_all = false;
}

// Switch the source to generated events with random generator settings
void use_random_events(Bench& b) {
  ++b.source_epoch;
  b.source = [&b](const Event&) {
    random_traffic(b);
    return tcjm::generate_event(b.build, b.gen, b.rng);
  };
}

// Load events into the input spy through SPY_IN, lane by lane
std::vector<std::vector<uint64_t>> load_rows(Bench& b, int first_row,
                                             const std::vector<Towers>& events) {
  const int n = b.build.n_eta;
  std::vector<std::vector<uint64_t>> rows(b.n_lanes, std::vector<uint64_t>(256, 0));
  std::vector<std::vector<std::vector<uint64_t>>> packed;
  for (auto& towers : events) packed.push_back(tcjm::pack_lanes(b.build, towers));
  for (int lane = 0; lane < b.n_lanes; ++lane) {
    spy_write(b, TCJ_SPY_LANE, static_cast<uint32_t>(lane));
    for (size_t e = 0; e < events.size(); ++e)
      for (int j = 0; j < n; ++j) {
        // Keep random spare bits in the stored words, the datapath ignores them
        uint64_t word = packed[e][lane][j];
        for (int s = 0; s < 4; ++s) word |= (b.rng() & 7ull) << (16 * s + 13);
        int row = (first_row + static_cast<int>(e) * n + j) % 256;
        rows[lane][row] = word;
        spy_write(b, TCJ_SPY_IN(row, 0), static_cast<uint32_t>(word));
        spy_write(b, TCJ_SPY_IN(row, 1), static_cast<uint32_t>(word >> 32));
      }
  }
  b.note("loaded %zu events into the input spy from row %d", events.size(), first_row);
  return rows;
}

// Freeze on a bunch under random traffic

void test_spy_freeze_bunch(Bench& b) {
  // An orbit of whole rotations repeats the bunch of every event slot
  b.read_build();
  const int period = b.build.n_eta / 2;
  int orbit_length = period * (256 / b.build.n_eta + 2 + static_cast<int>(b.rng() % 6));
  b.start_traffic(orbit_length, static_cast<int>(b.rng() % period), true);
  b.load_both_banks(b.random_image(b.rng, true));
  b.clear_status();
  SpyModel spy(b);
  use_random_events(b);
  b.run_events(4);

  // Bunch only, then bunch and orbit two orbits ahead
  for (int round = 0; round < 2; ++round) {
    const Event* last = b.event(b.next_event_index() - 2);
    uint32_t bunch = last ? last->bunch : 0;
    uint32_t orbit = last ? last->orbit : 0;
    uint32_t cond = TCJ_SPY_COND_BUNCH(bunch) | TCJ_SPY_COND_BUNCH_EN;
    if (round == 1) {
      cond |= TCJ_SPY_COND_ORBIT_EN;
      spy_write(b, TCJ_SPY_COND_ORBIT, orbit + 2);
    }
    spy_write(b, TCJ_SPY_COND, cond);
    spy_write(b, TCJ_SPY_FLAG_MASK, 0);
    expect_masked(b, TCJ_SPY_COND, cond, 0xFFFFFFFFu, "SPY_COND");
    b.note("round %d: freeze on bunch %u of orbit %u%s", round, bunch, round ? orbit + 2 : orbit + 1,
           round ? " with the orbit condition" : "");
    arm(b);
    expect_masked(b, TCJ_SPY_STATUS, TCJ_SPY_STATUS_ARMED, 0xFFFFFFFFu, "SPY_STATUS after ARM");
    b.expect_error(false, TCJ_SPY_IN(0, 0));
    b.expect_error(false, TCJ_SPY_RECORD(0, 0));
    b.expect_error(false, TCJ_SPY_FRAME(0, 0));
    b.expect_error(true, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM);
    b.expect_error(true, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
    run_until_frozen(b, spy, 4L * orbit_length);
    const Event* e = b.event(spy.selected);
    b.check(e && e->bunch == bunch && e->orbit == orbit + 1 + static_cast<uint32_t>(round),
            "selected event is the first in the bunch and orbit");
    check_frozen(b, spy, spy.selected, held_after_condition(b));
    b.drain();
    read_back(b, spy, round ? "bunch and orbit freeze" : "bunch freeze");
    b.run_events(3);
  }
  b.drain();
}

// Freeze on the lane flag after a CRC error, on the CRC flag and on a late saturation flag

void test_spy_freeze_flags(Bench& b) {
  standard_spy_start(b, 400, true);
  SpyModel spy(b);
  long saturated_event = -1;
  ++b.source_epoch;
  b.source = [&b, &saturated_event](const Event& e) {
    random_traffic(b);
    Towers towers = tcjm::generate_event(b.build, b.gen, b.rng);
    for (auto& tower : towers) tower.et = std::min<uint16_t>(tower.et, 500);
    if (e.index == saturated_event)
      for (int phi = 7; phi < b.build.n_phi; phi += 16) towers[(b.build.n_eta - 2) * b.build.n_phi + phi].et = 511;
    return towers;
  };
  b.run_events(4);
  const int lane = static_cast<int>(b.rng() % b.n_lanes);
  b.apb_write(TCJ_IRQ_ENABLE, TCJ_IRQ_SPY_FROZEN);
  b.run(2);
  b.check(!b.irq_pin(), "irq low before the freeze");

  for (int round = 0; round < 2; ++round) {
    uint32_t mask = round == 0 ? TCJ_FLAG_LANE : TCJ_FLAG_CRC;
    spy_write(b, TCJ_SPY_FLAG_MASK, mask);
    spy_write(b, TCJ_SPY_COND, 0);
    wait_markers_spy(b);
    b.run_events(2);
    arm(b);
    long quiet_start = b.quiet_event(b.next_event_index() + spy.held_events, 6);
    b.check(quiet_start >= 0, "an event clear of orbit markers exists");
    if (quiet_start < 0) return;
    long k = quiet_start + 2;
    b.note("lane %d sends a bad CRC with event %ld, freeze on flags 0x%x", lane, k, mask);
    b.corrupt_crc(k, lane);

    // With the CRC freeze, another lane drops valid in an earlier held event
    const int other = (lane + 1) % b.n_lanes;
    if (round == 1) {
      b.note("lane %d drops valid at word %d of event %ld", other, b.build.n_eta / 2, k - 1);
      b.drop_valid(k - 1, other, b.build.n_eta / 2);
    }
    run_until_frozen(b, spy, 40);

    // The CRC event keeps its towers, the next one has the lane masked
    long selected = round == 0 ? k + 1 : k;
    b.check(b.irq_pin(), "irq raised by SPY_FROZEN");
    check_frozen(b, spy, selected, held_after_condition(b));
    b.run(2);
    b.check(!b.irq_pin(), "irq low once SPY_FROZEN is cleared");
    int crc_slot = spy.slot_of(k);
    // The lane that dropped valid stays masked until the next marker
    uint32_t masked = round == 1 ? 1u << other : 0u;
    b.check(crc_slot >= 0 && spy.slots[crc_slot].valid && spy.slots[crc_slot].word[3] == (1u << lane) &&
                spy.slots[crc_slot].word[2] == masked,
            "the CRC event is held with its error bit and no masked lane of its own");
    if (round == 1) {
      int s = spy.slot_of(k - 1);
      bool half = s >= 0 && spy.slots[s].valid && spy.slots[s].word[2] == (1u << other);
      for (int j = b.build.n_eta / 2; half && j < b.build.n_eta; ++j)
        half = spy.rows[other][s * b.build.n_eta + j] == 0;
      b.check(half, "the event with the valid drop is held with the lane zero from the dropped word");
    }
    if (round == 0) {
      int s = spy.slot_of(k + 1);
      bool zero = s >= 0 && spy.slots[s].valid && spy.slots[s].word[2] == (1u << lane);
      for (int j = 0; zero && j < b.build.n_eta; ++j) zero = spy.rows[lane][s * b.build.n_eta + j] == 0;
      b.check(zero, "the next event is held with the lane masked and its rows zero");
    }
    b.drain();
    read_back(b, spy, round == 0 ? "lane flag freeze" : "CRC flag freeze");
    b.expect_read(TCJ_LANE_CRC, 1u << lane);
    b.expect_read(TCJ_LANE_FAIL, round == 1 ? (1u << lane) | (1u << other) : 1u << lane);
    b.apb_write(TCJ_LANE_CRC, 0xFFFFFFFFu);
    b.apb_write(TCJ_LANE_FAIL, 0xFFFFFFFFu);
  }

  // Saturated towers in the last rows set FLAG_ET_SAT late in the pipeline
  spy_write(b, TCJ_SPY_FLAG_MASK, TCJ_FLAG_ET_SAT);
  arm(b);
  saturated_event = b.next_event_index() + spy.held_events + 1;
  b.note("event %ld carries saturated towers, freeze on FLAG_ET_SAT", saturated_event);
  run_until_frozen(b, spy, 40);
  check_frozen(b, spy, saturated_event, held_after_condition(b));
  b.drain();
  read_back(b, spy, "saturation flag freeze");

  // FREEZE and a record read acted on at the edge where a frame matches
  const uint64_t frame_end = static_cast<uint64_t>(b.build.frame_l() + b.build.frame_words());
  for (int round = 0; round < 2; ++round) {
    arm(b);
    saturated_event = b.next_event_index() + spy.held_events + 1;
    b.run_until_event_started(saturated_event);
    uint64_t freeze = b.event(saturated_event)->edge + frame_end;
    ApbRequest request;
    request.write = round == 0;
    request.addr = round == 0 ? TCJ_SPY_CTRL : TCJ_SPY_RECORD(0, 1);
    request.wdata = TCJ_SPY_CTRL_FREEZE;
    request.check_data = false;
    long freezes = spy.freezes;
    ApbResult met = b.apb_at(request, freeze + 2 - Bench::SPY_WAITS);
    b.note("%s acted on at the freeze edge %llu", round == 0 ? "FREEZE" : "record read",
           static_cast<unsigned long long>(freeze));
    b.check(met.edge == freeze + 2, "the access completes two edges after the freeze edge");
    b.run(8);
    b.check(spy.freezes == freezes + 1 && spy.selected == saturated_event, "one freeze on the matching event");
    check_frozen(b, spy, saturated_event, held_after_condition(b));
    expect_masked(b, TCJ_SPY_RECORD(spy.slot_of(saturated_event), 0), spy.slots[spy.slot_of(saturated_event)].word[0],
                  0xFFFFFFFFu, "record of the selected event");
  }

  // A flag mask or bunch condition write completing two edges after the last frame word is seen, one edge later
  // it is not
  for (int kind = 0; kind < 2; ++kind)
    for (int late = 0; late < 2; ++late) {
      const char* what = kind == 0 ? "flag mask" : "bunch condition";
      spy_write(b, TCJ_SPY_FLAG_MASK, 0);
      spy_write(b, TCJ_SPY_COND, 0);
      arm(b);
      saturated_event = b.next_event_index() + spy.held_events + 1;
      b.run_until_event_started(saturated_event);
      const Event* target = b.event(saturated_event);
      uint64_t last_word = target->edge + frame_end - 1;
      ApbRequest request;
      request.write = true;
      request.addr = kind == 0 ? TCJ_SPY_FLAG_MASK : TCJ_SPY_COND;
      request.wdata = kind == 0 ? TCJ_FLAG_ET_SAT
                                : TCJ_SPY_COND_BUNCH(static_cast<uint32_t>(target->bunch)) | TCJ_SPY_COND_BUNCH_EN;
      ApbResult written = b.apb_at(request, last_word + 2 + late - Bench::SPY_WAITS);
      b.note("%s write completes at edge %llu, the last frame word of event %ld is at edge %llu", what,
             static_cast<unsigned long long>(written.edge), saturated_event,
             static_cast<unsigned long long>(last_word));
      b.check(written.edge == last_word + 2 + late,
              std::string("the ") + what + " write completes at the planned edge");
      b.run(8);
      b.check(late ? !spy.frozen : spy.selected == saturated_event,
              std::string("a ") + what +
                  (late ? " write completing three edges after the last word does not freeze"
                        : " write completing two edges after the last word freezes"));
      if (late) {
        b.run(2 * b.build.n_eta);
        spy_write(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_FREEZE);
        b.run(4);
        b.check(spy.frozen, "frozen by hand");
      }
      expect_masked(b, TCJ_SPY_STATUS, spy.status_now(), 0xFFFFFFFFu,
                    std::string("SPY_STATUS after the ") + what + " test");
      b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_SPY_FROZEN);
    }
  spy_write(b, TCJ_SPY_COND, 0);
  wait_markers_spy(b);
  b.run_events(3);
  b.drain();
}

// Board self-test with every lane unlocked

void test_play_self_test(Bench& b) {
  b.read_build();
  b.set_lanes_silent(true);
  b.start_traffic(std::max(72, 2 * b.build.n_eta + 40), 0, false);
  b.load_both_banks(b.random_image(b.rng, true));
  b.clear_status();
  SpyModel spy(b);
  b.run_events(3);
  b.expect_read(TCJ_LANE_LOCKED, 0);

  // Load eight events: generated ones, a saturated one and an empty one
  const int count = std::min(8, spy.held_events);
  std::vector<Towers> events;
  for (int e = 0; e < count; ++e) {
    random_traffic(b);
    b.gen.saturate_all = e == 5;
    events.push_back(e == 6 ? Towers(b.build.n_towers()) : tcjm::generate_event(b.build, b.gen, b.rng));
  }
  b.gen.saturate_all = false;
  int first_row = static_cast<int>(b.rng() % 256);
  load_rows(b, first_row, events);

  // Play them once
  FrameLog log;
  log.install(b);
  configure_playback(b, first_row, count, 1);
  expect_masked(b, TCJ_PLAY_CFG, TCJ_PLAY_CFG_VALUE(first_row, count, 1), 0xFFFFFFFFu, "PLAY_CFG");
  ApbResult start = b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
  b.run_events(count + 3);
  b.drain();
  auto started = log.started_between(switch_edge(start), b.edge());
  started.resize(std::min<size_t>(started.size(), count));
  b.check(spy.played_events == started && started.size() == static_cast<size_t>(count),
          "every loaded event played, from the first event after START");
  for (auto& item : log.entries)
    if (item.second.played)
      b.check(!(item.second.flags & (tcjm::FLAG_LANE | tcjm::FLAG_CRC)), "played frame has no lane flag");
  expect_masked(b, TCJ_SPY_STATUS, 0, TCJ_SPY_STATUS_PLAYING, "SPY_STATUS.PLAYING after the count");
  expect_masked(b, TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE, TCJ_IRQ_PLAY_DONE, "IRQ_STATUS.PLAY_DONE");
  b.expect_read(TCJ_LANE_LOCKED, 0);

  // Play again in passes of three from the second stored event, until stopped after a missing marker and a swap
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE);
  configure_playback(b, (first_row + b.build.n_eta) % 256, 3, 0);
  ApbResult again = b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
  b.drop_next_marker();
  BankImage image = b.random_image(b.rng, true);
  for (int i = 0; i < 8; ++i) b.apb_write(TCJ_THR_IDLE + 4 * i, image.thr[i]);
  for (int eta = 0; eta < b.build.n_eta; eta += 4)
    for (int w = 0; w < 8; ++w) b.apb_write(TCJ_JET_ROW(eta, w), image.jet[eta][w]);
  int bank_before = b.live_bank();
  b.arm_ahead(2);
  for (long guard = 0; b.live_bank() == bank_before && guard < 100000; ++guard) b.step();
  b.check(b.live_bank() != bank_before, "banks swapped during the playback");
  b.run_events(2);
  ApbResult stop = b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_STOP);
  b.run_events(3);
  b.drain();
  auto expected = log.started_between(switch_edge(again), switch_edge(stop));
  b.check(spy.played_events == expected && expected.size() >= 3 && spy.play_done == 2,
          "every event from START to STOP played");
  long flagged = 0, swapped = 0;
  for (long index : spy.played_events) {
    auto found = log.entries.find(index);
    if (found == log.entries.end()) continue;
    if (found->second.flags & tcjm::FLAG_BUNCH) ++flagged;
  }
  for (auto& item : log.entries)
    if (item.second.played && item.second.edge > b.last_swap_edge()) ++swapped;
  b.note("%ld played events flagged FLAG_BUNCH, %ld played on the new bank", flagged, swapped);
  b.check(flagged > 0 && swapped > 0, "played events crossed the missing marker and the swap");
  b.set_lanes_silent(false);
}

// Playback with live lanes, one late and one early

void test_play_live_lanes(Bench& b) {
  b.read_build();
  b.start_traffic(std::max(72, 2 * b.build.n_eta + 40), 0, false);
  const int late = 1 % b.n_lanes, early = (b.n_lanes - 2) % b.n_lanes;
  b.set_lead_from(b.next_event_index() + 1, late, 1);
  b.set_lead_from(b.next_event_index() + 1, early, -1);
  b.load_both_banks(b.random_image(b.rng, true));
  wait_markers_spy(b);
  b.run_events(2);
  b.clear_status();
  SpyModel spy(b);
  use_random_events(b);
  b.run_events(2);
  b.check(b.lane_state(late) == LaneState::Locked && b.lane_lead(late) == 1 &&
              b.lane_state(early) == LaneState::Locked && b.lane_lead(early) == -1,
          "one lane locked late and one early");

  // Arm so that the write acts at an event's reference edge or one edge after it
  spy_write(b, TCJ_SPY_FLAG_MASK, 0);
  spy_write(b, TCJ_SPY_COND, 0);
  long k = b.next_event_index() + 1;
  int offset = static_cast<int>(b.rng() % 2);
  ApbRequest request;
  request.write = true;
  request.addr = TCJ_SPY_CTRL;
  request.wdata = TCJ_SPY_CTRL_ARM;
  ApbResult armed = b.apb_at(request, b.predict_event_edge(k) + 2 + offset - Bench::SPY_WAITS);
  b.note("ARM completes at E_k + %d of event %ld", static_cast<int>(armed.edge - b.predict_event_edge(k)), k);
  b.check(armed.edge == b.predict_event_edge(k) + 2 + offset, "ARM completes at the planned edge");
  b.run_events(6);
  b.check(spy.first_capture == k + offset, "first captured event is the first with E_k at or after the ARM edge");
  spy_write(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_FREEZE);
  b.run(4);
  b.check(spy.frozen && spy.held, "manual freeze holds events");
  b.drain();
  read_back(b, spy, "manual freeze");
  int held_count = 0;
  for (auto& slot : spy.slots) held_count += slot.valid;
  int events = std::min(held_count, 4);
  int first = (spy.held_slot - events + 1 + spy.held_events) % spy.held_events;

  // Play the last held events twice
  FrameLog log;
  log.install(b);
  configure_playback(b, first * b.build.n_eta, events, 2);
  uint32_t lane_fail_before = b.counter(TCJ_CNT_LANE_FAIL);
  ApbResult start = b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);

  // Records and frames stay readable while playing
  b.run_events(1);
  expect_masked(b, TCJ_SPY_RECORD(first, 1), spy.slots[first].word[1], 0xFFFFFFFFu, "record read while playing");
  expect_masked(b, TCJ_SPY_FRAME(8 * first, 3), spy.frames[8 * first][3], 0xFFFFFFFFu, "frame read while playing");
  b.run_events(2 * events + 3);
  b.drain();

  // Played events are exactly the first 2P events from the START edge
  auto started = log.started_between(switch_edge(start), b.edge());
  b.check(started.size() > static_cast<size_t>(2 * events), "frames seen after the playback");
  std::vector<long> expected(started.begin(), started.begin() + std::min<size_t>(started.size(), 2 * events));
  b.check(spy.played_events == expected && log.played_between(0, b.edge()) == expected,
          "played events are the first " + std::to_string(2 * events) + " events from the START edge");
  b.check(log.off_slot == 0, "every frame on its slot");
  for (long index : expected)
    b.check(!(log.entries[index].flags & (tcjm::FLAG_LANE | tcjm::FLAG_CRC)), "played frame has no lane flag");
  if (!expected.empty() && started.size() > expected.size()) {
    long next = started[expected.size()];
    b.check(next == expected.back() + 1 && !log.entries[next].played && !(log.entries[next].flags & tcjm::FLAG_LANE),
            "live data resumes on the next event with every lane delivering");
  }
  b.check(b.counter(TCJ_CNT_LANE_FAIL) == lane_fail_before && b.lane_state(late) == LaneState::Locked &&
              b.lane_state(early) == LaneState::Locked,
          "no lane failed through playback");
  b.expect_read(TCJ_LANE_FAIL, 0);
  b.expect_read(TCJ_LANE_LOCKED, b.n_lanes >= 32 ? 0xFFFFFFFFu : ((1u << b.n_lanes) - 1));
  expect_masked(b, TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE, TCJ_IRQ_PLAY_DONE | TCJ_IRQ_LANE, "PLAY_DONE and no LANE");
  b.run_events(3);
  b.drain();
}

// Playback started and stopped in the middle of events

void test_play_mid_event(Bench& b) {
  standard_spy_start(b, 400, false);
  SpyModel spy(b);
  const int n = b.build.n_eta;
  std::vector<Towers> events;
  for (int e = 0; e < 3; ++e) {
    random_traffic(b);
    events.push_back(tcjm::generate_event(b.build, b.gen, b.rng));
  }
  load_rows(b, 0, events);
  configure_playback(b, 0, 3, 0);
  FrameLog log;
  log.install(b);

  // Start a few cycles into an event and stop in the middle of a later one
  for (int round = 0; round < 3; ++round) {
    long k = b.next_event_index() + 1;
    uint64_t start_edge = b.predict_event_edge(k) + 2 + b.rng() % (n - 6);
    ApbRequest request;
    request.write = true;
    request.addr = TCJ_PLAY_CTRL;
    request.wdata = TCJ_PLAY_CTRL_START;
    ApbResult start = b.apb_at(request, start_edge);
    b.note("START completes %llu edges into event %ld",
           static_cast<unsigned long long>(start.edge - b.predict_event_edge(k)), k);
    expect_masked(b, TCJ_SPY_STATUS, TCJ_SPY_STATUS_PLAYING, TCJ_SPY_STATUS_PLAYING, "PLAYING after START");
    b.expect_error(true, TCJ_SPY_IN(0, 0), 0);
    b.expect_error(true, TCJ_PLAY_CFG, TCJ_PLAY_CFG_VALUE(0, 1, 1));
    b.expect_error(true, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM);
    b.expect_error(true, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);

    long stop_event = k + 2 + round;
    const uint64_t stop_offset = 1 + b.rng() % (n - 4);
    uint64_t stop_edge = b.predict_event_edge(stop_event) + stop_offset;
    // The checks above take about 25 edges, which at N_ETA 16 can run past the STOP edge, so move STOP on by
    // whole events until its edge is still ahead
    while (stop_edge < b.edge() + 1) stop_edge = b.predict_event_edge(++stop_event) + stop_offset;
    request.wdata = TCJ_PLAY_CTRL_STOP;
    ApbResult stop = b.apb_at(request, stop_edge);
    b.note("STOP completes %llu edges into event %ld",
           static_cast<unsigned long long>(stop.edge - b.predict_event_edge(stop_event)), stop_event);
    b.run_events(3);
    b.drain();

    // Played events are those starting from START up to STOP, whole
    auto expected = log.started_between(switch_edge(start), switch_edge(stop));
    b.check(spy.played_events == expected && log.played_between(switch_edge(start), b.edge()) == expected &&
                !expected.empty() && expected.front() == k + 1 && expected.back() == stop_event,
            "round " + std::to_string(round) + ": events from the START edge to the STOP edge played");
    b.check(log.entries.count(stop_event + 1) && !log.entries[stop_event + 1].played, "the event after STOP is live");
    expect_masked(b, TCJ_SPY_STATUS, 0, TCJ_SPY_STATUS_PLAYING, "PLAYING clear after STOP");
    expect_masked(b, TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE, TCJ_IRQ_PLAY_DONE, "PLAY_DONE after STOP");
    b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE);
    b.check(spy.play_done == round + 1, "one PLAY_DONE per playback");
  }

  // START and STOP completing one and two edges after a reference edge, on both sides of E_k >= a - 1
  ApbRequest start_request, stop_request;
  start_request.write = stop_request.write = true;
  start_request.addr = stop_request.addr = TCJ_PLAY_CTRL;
  start_request.wdata = TCJ_PLAY_CTRL_START;
  stop_request.wdata = TCJ_PLAY_CTRL_STOP;
  for (int offset = 0; offset < 2; ++offset) {
    long k = b.next_event_index() + 1;
    ApbResult start = b.apb_at(start_request, b.predict_event_edge(k) + 1 + offset - Bench::SPY_WAITS);
    long stop_event = k + 3;
    ApbResult stop = b.apb_at(stop_request, b.predict_event_edge(stop_event) + 1 + offset - Bench::SPY_WAITS);
    b.note("START at E_k + %d of event %ld, STOP at E_k + %d of event %ld",
           static_cast<int>(start.edge - b.predict_event_edge(k)), k,
           static_cast<int>(stop.edge - b.predict_event_edge(stop_event)), stop_event);
    b.run_events(3);
    b.drain();
    auto expected = log.started_between(switch_edge(start), switch_edge(stop));
    b.check(start.edge == b.predict_event_edge(k) + 1 + offset &&
                stop.edge == b.predict_event_edge(stop_event) + 1 + offset,
            "START and STOP complete at the planned edges");
    b.check(spy.played_events == expected && log.played_between(switch_edge(start), b.edge()) == expected &&
                !expected.empty() && expected.front() == k + offset && expected.back() == stop_event - 1 + offset,
            "START and STOP completing at E_k + " + std::to_string(1 + offset));
  }

  // STOP inside the last event of the count ends playback once
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE);
  configure_playback(b, 0, 2, 1);
  long done_before = spy.play_done;
  {
    long k = b.next_event_index() + 1;
    ApbResult start = b.apb_at(start_request, b.predict_event_edge(k) - 4);
    ApbResult stop = b.apb_at(stop_request, b.predict_event_edge(k + 1) + n / 2);
    b.run_events(3);
    b.drain();
    auto expected = log.started_between(switch_edge(start), switch_edge(stop));
    b.check(spy.played_events == expected && expected.size() == 2 && spy.play_done == done_before + 1,
            "STOP in the last event of the count: both events played, one PLAY_DONE");
    expect_masked(b, TCJ_SPY_STATUS, 0, TCJ_SPY_STATUS_PLAYING, "PLAYING clear");
  }
  configure_playback(b, 0, 3, 0);

  // Resync with a new slot during playback
  uint32_t slot = static_cast<uint32_t>((b.rng() % (n / 2 - 1)) + 1);
  b.apb_write(TCJ_SLOT, slot);
  ApbResult start = b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
  b.run_events(2);
  uint64_t resync = b.queued_edge() + 5;
  b.schedule_resync(resync);
  b.note("resync at edge %llu during playback, new slot %u", static_cast<unsigned long long>(resync), slot);
  b.run(n * 4);
  wait_markers_spy(b);
  ApbResult stop = b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_STOP);
  b.run_events(3);
  b.drain();
  auto expected = log.started_between(switch_edge(start), switch_edge(stop));
  b.check(spy.played_events == expected && log.played_between(switch_edge(start), b.edge()) == expected && expected.size() >= 4,
          "every event across the resync played, and no dropped slot match");
  long after_resync = -1;
  for (long index : expected)
    if (log.entries[index].edge > resync && after_resync < 0) after_resync = index;
  b.check(after_resync >= 0 && (log.entries[after_resync].flags & tcjm::FLAG_RESYNC),
          "the first played event after the resync carries FLAG_RESYNC");

  // A STOP while nothing plays is served and does nothing
  long done = spy.play_done;
  spy_write(b, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_STOP);
  b.run_events(2);
  b.drain();
  b.check(spy.play_done == done, "a STOP while idle ends nothing");
}

// Resets in mid-playback and mid-capture

void test_spy_resets(Bench& b) {
  standard_spy_start(b, 400, false);
  const uint32_t length = static_cast<uint32_t>(b.orbit_length());
  SpyModel spy(b);
  use_random_events(b);
  FrameLog log;
  log.install(b);
  const int n = b.build.n_eta;

  // Pick an edge in the middle of an event, away from its registration edge
  auto mid_event = [&](long index) { return b.predict_event_edge(index) + 4 + b.rng() % (n - 8); };
  const ApbRequest soft = soft_reset_request();
  ApbRequest status;
  status.addr = TCJ_SPY_STATUS;

  // Soft reset in mid-capture: capture goes on, dropped events stay invalid
  b.note("soft reset in mid-capture");
  spy_write(b, TCJ_SPY_FLAG_MASK, 0);
  spy_write(b, TCJ_SPY_COND, 0);
  arm(b);
  b.run_events(3);
  ApbResult reset = b.apb_at(soft, mid_event(b.quiet_event(b.next_event_index() + 1, 1)));
  ApbResult first = b.apb_at(status, reset.edge + 2);
  b.check(!first.error && first.edge == reset.edge + 2 + Bench::SPY_WAITS && (first.rdata & TCJ_SPY_STATUS_ARMED),
          "spy access set up in the first cycle after the soft reset, still armed");
  wait_markers_spy(b);
  b.run_events(3);

  // A soft reset at an event's registration edge drops it, and the event takes no slot
  long k = b.next_event_index() + 1;
  reset = b.apb_at(soft, b.predict_event_edge(k));
  b.note("soft reset acting at E_k + 1 of event %ld", k);
  b.check(spy.slot_of(k) < 0, "the event dropped at its registration edge takes no slot");
  wait_markers_spy(b);
  b.run_events(3);
  spy_write(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_FREEZE);
  b.run(4);
  b.drain();
  read_back(b, spy, "capture across soft resets");

  // Soft reset in mid-playback
  b.note("soft reset in mid-playback");
  std::vector<Towers> events;
  for (int e = 0; e < 2; ++e) {
    random_traffic(b);
    events.push_back(tcjm::generate_event(b.build, b.gen, b.rng));
  }
  load_rows(b, 0, events);
  configure_playback(b, 0, 2, 0);
  spy_write(b, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
  b.run_events(3);
  reset = b.apb_at(soft, mid_event(b.quiet_event(b.next_event_index() + 1, 1)));
  first = b.apb_at(status, reset.edge + 2);
  b.check(!first.error && first.edge == reset.edge + 2 + Bench::SPY_WAITS && !(first.rdata & TCJ_SPY_STATUS_PLAYING),
          "spy access set up in the first cycle after the soft reset, PLAYING clear");
  b.check(spy.play_done == 1 && !spy.session.active, "model ended playback at the soft reset");
  wait_markers_spy(b);
  b.run_events(4);
  b.drain();
  b.check(log.played_between(reset.edge, b.edge()).empty(), "events after the soft reset are live");
  expect_masked(b, TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE, TCJ_IRQ_PLAY_DONE, "PLAY_DONE after the soft reset");
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE);

  // rst_n in mid-playback, then in mid-capture
  for (int round = 0; round < 2; ++round) {
    b.note("rst_n in mid-%s", round ? "capture" : "playback");
    if (round == 0) {
      configure_playback(b, 0, 2, 0);
      spy_write(b, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
    } else {
      spy_write(b, TCJ_SPY_FLAG_MASK, TCJ_FLAG_CAL_PARITY);
      arm(b);
    }
    b.run_events(3);
    b.run_until_edge(mid_event(b.next_event_index() + 1));
    long done_before = spy.play_done;
    b.hold_apb_during_reset(true);
    b.set_rst_n(false);
    b.run(4 + static_cast<int>(b.rng() % 4));
    b.hold_apb_during_reset(false);
    b.set_rst_n(true);
    uint64_t release = b.queued_edge();
    first = b.apb_at(status, release + 1);
    b.check(!first.error && first.edge == release + 1 + Bench::SPY_WAITS && first.rdata == 0,
            "SPY_STATUS zero in an access set up at the first edge after rst_n");
    b.check(spy.play_done == done_before, "no PLAY_DONE from rst_n");
    expect_masked(b, TCJ_PLAY_CFG, TCJ_PLAY_CFG_RESET, 0xFFFFFFFFu, "PLAY_CFG reset value");
    expect_masked(b, TCJ_SPY_FLAG_MASK, 0, 0xFFFFFFFFu, "SPY_FLAG_MASK reset value");
    for (int s = 0; s < spy.held_events; ++s)
      expect_masked(b, TCJ_SPY_RECORD(s, 0), 0, TCJ_SPY_RECORD_VALID, "records invalid after rst_n");
    expect_masked(b, TCJ_IRQ_STATUS, 0, TCJ_IRQ_PLAY_DONE | TCJ_IRQ_SPY_FROZEN, "no spy status after rst_n");

    restore_after_rst_n(b, length);

    // Rows survive rst_n, so the loaded events play again
    if (round == 0) {
      size_t before = spy.played_events.size();
      configure_playback(b, 0, 2, 1);
      spy_write(b, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
      b.run_events(5);
      b.drain();
      b.check(spy.played_events.size() == 2 && before > 0, "loaded rows play after rst_n");
    }
  }
  b.run_events(3);
  b.drain();
}

// Soft reset at the end of a captured frame

void test_spy_soft_reset_frame(Bench& b) {
  standard_spy_start(b, 400, false);
  SpyModel spy(b);
  use_random_events(b);
  const int n = b.build.n_eta;
  const int events = spy.held_events;
  const uint64_t last_word = static_cast<uint64_t>(b.build.frame_l() + b.build.frame_words() - 1);
  const ApbRequest soft = soft_reset_request();
  ApbRequest status;
  status.addr = TCJ_SPY_STATUS;
  spy_write(b, TCJ_SPY_FLAG_MASK, 0);
  spy_write(b, TCJ_SPY_COND, 0);

  // Send the last word of event k at edge a + offset, where the soft reset completes at a and acts at a + 1
  for (int offset = 0; offset <= 2; ++offset) {
    ApbResult armed = b.apb_write(TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM);
    b.check(!armed.error, "ARM served");
    const uint64_t arm_edge = armed.edge - 2;

    // Find the first captured event, the first with E_k at or after the arm edge
    long first = b.next_event_index() - 2;
    while (b.predict_event_edge(first) < arm_edge) ++first;
    b.run_events(2);

    // Pick an event whose frame ends away from an orbit marker
    long k = b.next_event_index() + 1;
    while (b.marker_near(b.predict_event_edge(k) + last_word - 2 * n, b.predict_event_edge(k) + last_word + 2 * n)) ++k;
    const uint64_t a = b.predict_event_edge(k) + last_word - offset;
    const bool complete = offset <= 1;
    const int slot = static_cast<int>((k - first) % events);
    const int held_slot = complete ? slot : (slot + events - 1) % events;
    b.note("soft reset acting at edge %llu, last word of event %ld in slot %d at edge a + %d",
           static_cast<unsigned long long>(a + 1), k, slot, offset);

    // Read SPY_STATUS at the first edge that can show the record of a frame ending at a + 1
    ApbResult reset = b.apb_at(soft, a);
    b.check(!reset.error && reset.edge == a, "soft reset write completes at a");
    ApbResult read = b.apb_at(status, a + 2);
    const uint32_t expected = TCJ_SPY_STATUS_ARMED | TCJ_SPY_STATUS_HELD |
                              (static_cast<uint32_t>(held_slot * n) << 8) | (static_cast<uint32_t>(held_slot) << 16);
    if (read.error || read.rdata != expected) {
      Mismatch m;
      m.event = k;
      m.what = "SPY_STATUS after a soft reset with the last frame word at a + " + std::to_string(offset);
      m.expected = hex32(expected);
      m.seen = read.error ? std::string("PSLVERR") : hex32(read.rdata);
      b.fail(m);
    }

    // Freeze and read the record of event k
    spy_write(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_FREEZE);
    const Event* e = b.event(k);
    uint32_t record = 0;
    if (complete && e)
      record = TCJ_SPY_RECORD_VALID | (e->bunch & 0xFFFu) | (e->tag << 12) | (static_cast<uint32_t>(e->bank & 1) << 15);
    const uint32_t mask = complete ? 0xFFFFFFFFu : TCJ_SPY_RECORD_VALID;
    b.check(!complete || e != nullptr, "event k still known to the bench");
    expect_masked(b, TCJ_SPY_RECORD(slot, 0), record, mask,
                  std::string("record of event k, last word at a + ") + std::to_string(offset));
    wait_markers_spy(b);
    b.run_events(2);
  }

  // Repeat with a freeze condition that only event k meets
  // A complete frame is tested for the condition, so the spy freezes on event k
  // when its last word is sent at a or a + 1, and stays armed otherwise.
  for (int offset = 0; offset <= 2; ++offset) {
    ApbResult armed = b.apb_write(TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM);
    b.check(!armed.error, "ARM served");
    b.run_events(2);

    // Pick event k as above, then set the condition to its bunch and orbit
    long k = b.next_event_index() + 1;
    while (b.marker_near(b.predict_event_edge(k) + last_word - 2 * n, b.predict_event_edge(k) + last_word + 2 * n)) ++k;
    const uint64_t a = b.predict_event_edge(k) + last_word - offset;
    const bool complete = offset <= 1;
    b.run_until_edge(b.predict_event_edge(k) + 1);
    const Event* e = b.event(k);
    b.check(e != nullptr, "event k known to the bench");
    if (!e) break;
    const uint32_t bunch = e->bunch;
    const uint32_t orbit = e->orbit;
    spy_write(b, TCJ_SPY_COND_ORBIT, orbit);
    spy_write(b, TCJ_SPY_COND, TCJ_SPY_COND_BUNCH(bunch) | TCJ_SPY_COND_BUNCH_EN | TCJ_SPY_COND_ORBIT_EN);
    b.note("freeze on bunch %u of orbit %u, soft reset acting at edge %llu, last word of event %ld at edge a + %d",
           bunch, orbit, static_cast<unsigned long long>(a + 1), k, offset);

    // Soft reset, then compare the freeze with the model
    long freezes = spy.freezes;
    ApbResult reset = b.apb_at(soft, a);
    b.check(!reset.error && reset.edge == a, "soft reset write completes at a");
    b.run(8);
    if (complete) {
      b.check(spy.freezes == freezes + 1, "one freeze on event k, last word at a + " + std::to_string(offset));
      check_frozen(b, spy, k, -1);
      const int slot = spy.slot_of(k);
      b.check(slot >= 0, "event k held");
      const Event* held = b.event(k);
      b.check(held != nullptr, "event k still known to the bench");
      if (slot >= 0 && held) {
        const uint32_t record = TCJ_SPY_RECORD_VALID | (bunch & 0xFFFu) | (held->tag << 12) |
                                (static_cast<uint32_t>(held->bank & 1) << 15);
        expect_masked(b, TCJ_SPY_RECORD(slot, 0), record, 0xFFFFFFFFu, "record of the frozen event k");
      }
    } else {
      b.check(spy.freezes == freezes && !spy.frozen, "no freeze on a frame cut by the soft reset");
      expect_masked(b, TCJ_SPY_STATUS, TCJ_SPY_STATUS_ARMED, TCJ_SPY_STATUS_ARMED | TCJ_SPY_STATUS_FROZEN,
                    "SPY_STATUS armed after a frame cut by the soft reset");
      spy_write(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_FREEZE);
    }
    spy_write(b, TCJ_SPY_COND, 0);
    wait_markers_spy(b);
    b.run_events(2);
  }
  b.drain();
  b.note("%ld frames checked", b.frames_checked());
}

// Spy registers, refusals and wait states

void test_spy_registers(Bench& b) {
  b.read_build();
  b.start_traffic(std::max(72, 2 * b.build.n_eta + 40), 0, false);
  SpyModel spy(b);
  const int events = spy.held_events;
  const int n = b.build.n_eta;

  b.note("reset values");
  expect_masked(b, TCJ_SPY_STATUS, 0, 0xFFFFFFFFu, "SPY_STATUS reset value");
  expect_masked(b, TCJ_PLAY_CFG, TCJ_PLAY_CFG_RESET, 0xFFFFFFFFu, "PLAY_CFG reset value");
  for (uint32_t addr : {TCJ_SPY_CTRL, TCJ_SPY_LANE, TCJ_SPY_COND, TCJ_SPY_COND_ORBIT, TCJ_SPY_FLAG_MASK, TCJ_PLAY_CTRL})
    expect_masked(b, addr, 0, 0xFFFFFFFFu, "spy register reset value");
  for (int s = 0; s < events; ++s) expect_masked(b, TCJ_SPY_RECORD(s, 0), 0, TCJ_SPY_RECORD_VALID, "record invalid");

  b.note("settings with byte strobes and unused bits");
  b.apb_write(TCJ_SPY_COND, 0xFFFFFFFFu);
  b.apb_write(TCJ_SPY_COND, 0x00000000u, 0x2);
  b.apb_write(TCJ_SPY_FLAG_MASK, 0xFFFFFFFFu, 0x1);
  b.apb_write(TCJ_SPY_COND_ORBIT, 0x89ABCDEFu);
  b.apb_write(TCJ_SPY_LANE, static_cast<uint32_t>(b.n_lanes - 1));
  b.apb_write(TCJ_PLAY_CFG, TCJ_PLAY_CFG_VALUE(255, events, 0xFFFF));
  for (uint32_t addr : {TCJ_SPY_COND, TCJ_SPY_FLAG_MASK, TCJ_SPY_COND_ORBIT, TCJ_SPY_LANE, TCJ_PLAY_CFG})
    b.apb_read(addr);

  b.note("refused accesses");
  const uint32_t refused_reads[] = {TCJ_SPY_CTRL + 1, 0x3020, 0x30FC, TCJ_SPY_RECORD(events, 0), 0x3FFC,
                                    TCJ_SPY_IN(255, 0) + 8, 0x4FFC, TCJ_SPY_FRAME(b.build.frame_words(), 0),
                                    TCJ_SPY_FRAME(8 * events, 0), 0x6000, 0xFFFC};
  for (uint32_t addr : refused_reads) b.expect_error(false, addr);
  b.expect_error(true, TCJ_SPY_STATUS, 0);
  b.expect_error(true, TCJ_SPY_RECORD(0, 1), 0);
  b.expect_error(true, TCJ_SPY_IN(3, 1), 0, 0x7);
  b.expect_error(true, TCJ_SPY_FRAME(1, 2), 0, 0x1);
  b.expect_error(true, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM | TCJ_SPY_CTRL_FREEZE);
  b.expect_error(true, TCJ_SPY_CTRL, TCJ_SPY_CTRL_FREEZE);
  b.expect_error(true, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START | TCJ_PLAY_CTRL_STOP);
  b.expect_error(true, TCJ_PLAY_CFG, TCJ_PLAY_CFG_VALUE(0, 0, 1));
  b.expect_error(true, TCJ_PLAY_CFG, TCJ_PLAY_CFG_VALUE(0, events + 1, 1));
  b.expect_error(true, TCJ_SPY_LANE, static_cast<uint32_t>(b.n_lanes));
  b.apb_write(TCJ_SPY_CTRL, 0);
  b.apb_write(TCJ_PLAY_CTRL, 0);
  b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_STOP);
  expect_masked(b, TCJ_SPY_STATUS, 0, 0xFFFFFFFFu, "SPY_STATUS after writes with no effect");

  b.note("buffers before the first ARM");
  for (int row : {0, 1, 127, 255}) {
    b.apb_write(TCJ_SPY_IN(row, 0), 0x01234567u ^ static_cast<uint32_t>(row));
    b.apb_write(TCJ_SPY_IN(row, 1), 0x89ABCDEFu ^ static_cast<uint32_t>(row << 8));
  }
  for (int row : {0, 1, 127, 255}) {
    expect_masked(b, TCJ_SPY_IN(row, 0), 0x01234567u ^ static_cast<uint32_t>(row), 0xFFFFFFFFu, "SPY_IN low word");
    expect_masked(b, TCJ_SPY_IN(row, 1), 0x89ABCDEFu ^ static_cast<uint32_t>(row << 8), 0xFFFFFFFFu, "SPY_IN high word");
  }
  for (int v = 0; v < 8; ++v) b.apb_write(TCJ_SPY_FRAME(8 * (events - 1) + b.build.frame_words() - 1, v), 0x5A5A0000u + v);
  for (int v = 0; v < 8; ++v)
    expect_masked(b, TCJ_SPY_FRAME(8 * (events - 1) + b.build.frame_words() - 1, v), 0x5A5A0000u + v, 0xFFFFFFFFu,
                  "SPY_FRAME word");

  b.note("ARM, refusals while armed, FREEZE by hand");
  b.apb_write(TCJ_SPY_FLAG_MASK, 0);
  b.apb_write(TCJ_SPY_COND, 0);
  arm(b);
  b.expect_error(false, TCJ_SPY_IN(0, 0));
  b.expect_error(false, TCJ_SPY_FRAME(0, 0));
  b.expect_error(false, TCJ_SPY_RECORD(0, 0));
  b.expect_error(true, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM);
  b.expect_error(true, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
  b.run(n);
  spy_write(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_FREEZE);
  b.run(4);
  b.apb_read(TCJ_SPY_STATUS);
  b.check(spy.frozen && !spy.held, "frozen by hand before any record is valid");

  // Follow SPY_STATUS while records become valid, then freeze by hand
  arm(b);
  for (int i = 0; i < 6 * n; ++i) b.apb_read(TCJ_SPY_STATUS);
  spy_write(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_FREEZE);
  b.run(4);
  b.apb_read(TCJ_SPY_STATUS);
  b.check(spy.frozen && spy.held, "frozen by hand with valid records");
  for (int s = 0; s < events; ++s)
    expect_masked(b, TCJ_SPY_RECORD(s, 0), spy.slots[s].valid ? TCJ_SPY_RECORD_VALID : 0u, TCJ_SPY_RECORD_VALID,
                  "record VALID after the freeze");
  b.drain();
}

// Random spy operations under random traffic

void test_spy_random(Bench& b) {
  standard_spy_start(b, 400, true);
  SpyModel spy(b);
  const int n = b.build.n_eta;
  const int events = spy.held_events;
  long saturate_from = -1;
  ++b.source_epoch;
  b.source = [&b, &saturate_from](const Event& e) {
    random_traffic(b);
    Towers towers = tcjm::generate_event(b.build, b.gen, b.rng);
    for (auto& tower : towers) tower.et = std::min<uint16_t>(tower.et, 500);
    if (saturate_from >= 0 && e.index >= saturate_from && b.rng() % 4 == 0)
      towers[b.rng() % towers.size()].et = 511;
    return towers;
  };
  FrameLog log;
  log.install(b);

  // Fill both buffers, so every played row is predicted
  b.note("filling the input spy with random words");
  for (int lane = 0; lane < b.n_lanes; ++lane) {
    spy_write(b, TCJ_SPY_LANE, static_cast<uint32_t>(lane));
    for (int row = 0; row < 256; ++row) {
      uint64_t word = b.rng();
      spy_write(b, TCJ_SPY_IN(row, 0), static_cast<uint32_t>(word));
      spy_write(b, TCJ_SPY_IN(row, 1), static_cast<uint32_t>(word >> 32));
    }
  }
  saturate_from = b.next_event_index();

  // Run random operations, each a random time apart
  long total = b.options.events > 0 ? b.options.events : 400;
  long compared = 0, refused = 0;
  const ApbRequest soft = soft_reset_request();
  for (long op = 0; op < total; ++op) {
    b.run(static_cast<long>(b.rng() % (2 * n)));
    int pick = static_cast<int>(b.rng() % 100);
    ApbResult result;
    if (pick < 8) {
      result = b.apb_write(TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM);
    } else if (pick < 12) {
      result = b.apb_write(TCJ_SPY_CTRL, TCJ_SPY_CTRL_FREEZE);
    } else if (pick < 18) {
      int first_row = static_cast<int>(b.rng() % 256);
      int count = 1 + static_cast<int>(b.rng() % events);
      int passes = static_cast<int>(b.rng() % 4);
      result = b.apb_write(TCJ_PLAY_CFG, TCJ_PLAY_CFG_VALUE(first_row, count, passes));
    } else if (pick < 26) {
      result = b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
    } else if (pick < 32) {
      result = b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_STOP);
    } else if (pick < 38) {
      const Event* recent = b.event(b.next_event_index() - 2);
      uint32_t bunch = recent ? (recent->bunch + static_cast<uint32_t>(n / 2 * (b.rng() % 3))) % 400 : 0;
      uint32_t cond = TCJ_SPY_COND_BUNCH(bunch) | (b.rng() % 2 ? TCJ_SPY_COND_BUNCH_EN : 0u);
      result = b.apb_write(TCJ_SPY_COND, cond);
    } else if (pick < 42) {
      result = b.apb_write(TCJ_SPY_FLAG_MASK, b.rng() % 2 ? TCJ_FLAG_ET_SAT : 0u);
    } else if (pick < 44) {
      // Soft reset at any edge of the next event, its start and registration edges included
      uint64_t event_edge = b.predict_event_edge(b.next_event_index() + 1);
      result = b.apb_at(soft, event_edge + b.rng() % n - 1);
    } else if (pick < 60) {
      result = b.apb_read(TCJ_SPY_STATUS);
    } else if (pick < 70) {
      int s = static_cast<int>(b.rng() % events);
      int w = static_cast<int>(b.rng() % 4);
      result = b.apb_read(TCJ_SPY_RECORD(s, w), false);
      if (!result.error && spy.slots[s].valid) {
        uint32_t mask = 0xFFFFFFFFu;
        if ((result.rdata & mask) != (spy.slots[s].word[w] & mask)) {
          Mismatch m;
          m.event = spy.slots[s].event;
          m.word = w;
          m.what = "record " + std::to_string(s);
          m.expected = hex32(spy.slots[s].word[w] & mask);
          m.seen = hex32(result.rdata & mask);
          b.fail(m);
        }
        ++compared;
      }
    } else if (pick < 80) {
      int lane = static_cast<int>(b.rng() % b.n_lanes);
      int row = static_cast<int>(b.rng() % 256);
      int w = static_cast<int>(b.rng() % 2);
      b.apb_write(TCJ_SPY_LANE, static_cast<uint32_t>(lane));
      result = b.apb_read(TCJ_SPY_IN(row, w), false);
      if (!result.error && ((spy.row_known[lane][row] >> w) & 1)) {
        uint32_t expected = static_cast<uint32_t>(spy.rows[lane][row] >> (32 * w));
        if (result.rdata != expected) {
          Mismatch m;
          m.word = row;
          m.lane = lane;
          m.what = "input row half " + std::to_string(w);
          m.expected = hex32(expected);
          m.seen = hex32(result.rdata);
          b.fail(m);
        }
        ++compared;
      }
    } else if (pick < 88) {
      int row = static_cast<int>(b.rng() % (8 * events));
      row -= row % 8;
      row += static_cast<int>(b.rng() % b.build.frame_words());
      int v = static_cast<int>(b.rng() % 8);
      result = b.apb_read(TCJ_SPY_FRAME(row, v), false);
      if (!result.error && ((spy.frame_known[row] >> v) & 1)) {
        if (result.rdata != spy.frames[row][v]) {
          Mismatch m;
          m.word = row;
          m.lane = v / 2;
          m.what = "frame row word " + std::to_string(v);
          m.expected = hex32(spy.frames[row][v]);
          m.seen = hex32(result.rdata);
          b.fail(m);
        }
        ++compared;
      }
    } else {
      int lane = static_cast<int>(b.rng() % b.n_lanes);
      int row = static_cast<int>(b.rng() % 256);
      b.apb_write(TCJ_SPY_LANE, static_cast<uint32_t>(lane));
      result = b.apb_write(TCJ_SPY_IN(row, 0), static_cast<uint32_t>(b.rng()));
      if (!result.error) b.apb_write(TCJ_SPY_IN(row, 1), static_cast<uint32_t>(b.rng()));
    }
    if (result.error) ++refused;
    if ((op + 1) % 100 == 0)
      b.note("%ld of %ld operations: %ld freezes, %ld playbacks ended, %ld buffer words compared, %ld refused", op + 1,
             total, spy.freezes, spy.play_done, compared, refused);
  }
  b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_STOP);
  b.run_events(4);
  b.drain();
  long played = 0;
  for (auto& item : log.entries) played += item.second.played;
  b.note("%ld frames, %ld played, %ld freezes, %ld buffer words compared", static_cast<long>(log.entries.size()), played,
         spy.freezes, compared);
  b.check(log.off_slot == 0, "every frame on its slot");
  b.check(spy.freezes > 0 && played > 0 && compared > 0, "the random run froze, played and compared buffers");
}

// Zero dead time with played saturated events

void test_play_dead_time(Bench& b) {
  standard_spy_start(b, std::max(72, 2 * 32 + 40), false);
  SpyModel spy(b);
  long total = b.options.events > 0 ? b.options.events : 10000;

  // Keep the lanes live with other events, so a frame of lane data cannot pass
  use_random_events(b);
  const int count = spy.held_events;
  std::vector<Towers> events;
  tcjm::GenConfig saturated;
  saturated.saturate_all = true;
  for (int e = 0; e < count; ++e) events.push_back(tcjm::generate_event(b.build, saturated, b.rng));
  load_rows(b, 0, events);

  long frames = 0, off_slot = 0, live = 0, objects_expected = 0, objects_seen = 0;
  b.on_frame = [&](const Event& e) {
    if (!e.played) {
      ++live;
      return;
    }
    ++frames;
    if (!frame_on_slot(b, e)) ++off_slot;
    if (e.data_known) count_objects(b, e, objects_expected, objects_seen);
  };
  long failures_before = b.failures();
  long passes = (total + count - 1) / count;
  configure_playback(b, 0, count, static_cast<int>(passes));
  spy_write(b, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
  long played_target = passes * count;
  long last_note = 0;
  while (static_cast<long>(spy.played_events.size()) < played_target) {
    b.run_events(100);
    long done = static_cast<long>(spy.played_events.size());
    if (done - last_note >= 1000 || done >= played_target) {
      b.note("%ld of %ld played saturated events", done, played_target);
      last_note = done;
    }
    if (!spy.session.active) break;
  }
  b.drain();
  long mismatches = b.failures() - failures_before;
  std::printf("PLAYBACK DEAD TIME build %dx%d: %ld consecutive played saturated events, %ld frames, %ld off their "
              "slot, %ld of %ld objects delivered, %ld mismatches\n",
              b.build.n_eta, b.build.n_phi, played_target, frames, off_slot, objects_seen, objects_expected,
              mismatches);
  b.check(frames == played_target, "a played frame for every event");
  b.check(off_slot == 0, "every played frame on its slot");
  b.check(objects_seen == objects_expected && objects_expected > 0, "no candidate dropped");
  b.check(spy.play_done == 1, "one PLAY_DONE");
}

// Frame spy armed alone

// Read every record and held frame, and the input rows, and compare them with the log and the model
void read_frame_spy(Bench& b, SpyModel& spy, const FrameSpyLog& log, const char* label, long* played_held,
                    long* live_held) {
  const int n = b.build.n_eta;
  long records = 0, frame_words = 0, rows_checked = 0, mismatches = 0;
  *played_held = *live_held = 0;
  auto report = [&](long event, int word, int lane, const std::string& what, uint32_t expected, uint32_t seen,
                    bool error) {
    ++mismatches;
    Mismatch m;
    m.event = event;
    m.word = word;
    m.lane = lane;
    m.what = std::string(label) + " " + what;
    m.expected = hex32(expected);
    m.seen = error ? std::string("PSLVERR") : hex32(seen);
    b.fail(m);
  };

  // Compare the records and frames of the held events
  for (int s = 0; s < spy.held_events; ++s) {
    const SpyModel::Slot& slot = spy.slots[s];
    ApbResult word0 = b.apb_read(TCJ_SPY_RECORD(s, 0), false);
    bool valid = (word0.rdata & TCJ_SPY_RECORD_VALID) != 0;
    if (word0.error || valid != slot.valid)
      report(slot.event, 0, -1, "record " + std::to_string(s) + " VALID", slot.valid, valid, word0.error);
    if (!slot.valid) continue;
    auto found = log.entries.find(slot.event);
    b.check(found != log.entries.end(), "held event " + std::to_string(slot.event) + " was seen at the output");
    if (found == log.entries.end()) continue;
    const FrameSpyLog::Entry& entry = found->second;
    ++records;
    ++(entry.played ? *played_held : *live_held);
    for (int w = 0; w < 4; ++w) {
      ApbResult result = w == 0 ? word0 : b.apb_read(TCJ_SPY_RECORD(s, w), false);
      if (result.error || result.rdata != entry.word[w] || entry.word[w] != slot.word[w])
        report(slot.event, w, -1, "record " + std::to_string(s) + " word " + std::to_string(w), entry.word[w],
               result.rdata, result.error);
    }
    if (!entry.frame_known) continue;
    for (int w = 0; w < b.build.frame_words(); ++w)
      for (int v = 0; v < 8; ++v) {
        uint32_t expected = static_cast<uint32_t>(entry.frame[w][v / 2] >> (32 * (v % 2)));
        ApbResult result = b.apb_read(TCJ_SPY_FRAME(8 * s + w, v), false);
        ++frame_words;
        if (result.error || result.rdata != expected)
          report(slot.event, w, v / 2, "frame row " + std::to_string(8 * s + w) + " word " + std::to_string(v),
                 expected, result.rdata, result.error);
      }
  }

  // Compare the input rows of the first and last lanes with what was loaded
  for (int lane : {0, b.n_lanes - 1}) {
    spy_write(b, TCJ_SPY_LANE, static_cast<uint32_t>(lane));
    for (int row = 0; row < 256; ++row) {
      if (spy.row_known[lane][row] != 3) continue;
      for (int w = 0; w < 2; ++w) {
        uint32_t expected = static_cast<uint32_t>(spy.rows[lane][row] >> (32 * w));
        ApbResult result = b.apb_read(TCJ_SPY_IN(row, w), false);
        if (result.error || result.rdata != expected)
          report(-1, row % n, lane, "input row " + std::to_string(row) + " half " + std::to_string(w), expected,
                 result.rdata, result.error);
      }
      ++rows_checked;
    }
  }
  b.note("%s: %ld valid records (%ld played, %ld live), %ld frame words and %ld lane rows compared, %ld mismatches",
         label, records, *played_held, *live_held, frame_words, rows_checked, mismatches);
  b.check(records > 0, std::string(label) + ": records held");
}

// Load events into every row of every lane, so the whole input spy is predicted
std::vector<std::vector<uint64_t>> load_every_row(Bench& b, SpyModel& spy, std::vector<Towers>* events) {
  events->clear();
  for (int e = 0; e < spy.held_events; ++e) {
    random_traffic(b);
    events->push_back(tcjm::generate_event(b.build, b.gen, b.rng));
  }
  return load_rows(b, 0, *events);
}

uint32_t spy_status(Bench& b) { return b.apb_read(TCJ_SPY_STATUS).rdata; }

void expect_served(Bench& b, uint32_t addr, uint32_t value, const std::string& what) {
  ApbResult result = b.apb_write(addr, value);
  b.check(!result.error, what + " is served");
}

constexpr uint32_t kArmState =
    TCJ_SPY_STATUS_ARMED | TCJ_SPY_STATUS_FROZEN | TCJ_SPY_STATUS_PLAYING | TCJ_SPY_STATUS_FRAME_ONLY;

// Edges from an event's start to the edge that makes its record valid
uint64_t frame_end(const Bench& b) { return static_cast<uint64_t>(b.build.frame_l() + b.build.frame_words()); }

// Run until the record of an event is valid
void run_until_record(Bench& b, SpyModel& spy, long index) {
  for (long guard = 0; guard < 64L * b.build.n_eta; ++guard) {
    int s = spy.slot_of(index);
    if (s >= 0 && spy.slots[s].valid) return;
    b.step();
  }
  b.check(false, "record of event " + std::to_string(index) + " became valid");
}

// Run until the model ends playback
void run_until_played(Bench& b, SpyModel& spy) {
  for (long guard = 0; spy.session.active && guard < 600L * b.build.n_eta; ++guard) b.step();
  b.check(!spy.session.active, "playback ended");
}

void test_play_frame_spy(Bench& b) {
  b.read_build();
  b.set_lanes_silent(true);
  const int period = b.build.n_eta / 2;
  const int held = 256 / b.build.n_eta;
  // Each bunch appears once in every held_events + 6 events
  const int per_orbit = held + 6 + static_cast<int>(b.rng() % 4);
  b.start_traffic(period * per_orbit, static_cast<int>(b.rng() % period), false);
  b.load_both_banks(b.random_image(b.rng, true));
  b.clear_status();
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_SPY_FROZEN | TCJ_IRQ_PLAY_DONE);
  SpyModel spy(b);
  b.run_events(2);
  b.expect_read(TCJ_LANE_LOCKED, 0);

  // Load the whole input spy and play the events a condition freeze can hold
  std::vector<Towers> events;
  std::vector<std::vector<uint64_t>> rows = load_every_row(b, spy, &events);
  const int count = held_after_condition(b);
  FrameSpyLog log;
  log.install(b, spy, rows);
  spy_write(b, TCJ_SPY_COND, 0);
  spy_write(b, TCJ_SPY_FLAG_MASK, 0);
  configure_playback(b, 0, count, 1);

  // Arm the frame spy and start in one gap between events
  b.note("phase 1: ARM_FRAME, START, %d played events, FREEZE after PLAY_DONE", count);
  long k = b.next_event_index() + 1;
  ApbRequest request;
  request.write = true;
  request.addr = TCJ_SPY_CTRL;
  request.wdata = TCJ_SPY_CTRL_ARM_FRAME;
  ApbResult armed = b.apb_at(request, b.predict_event_edge(k) + 1);
  b.check(!armed.error, "ARM_FRAME is served");
  expect_masked(b, TCJ_SPY_STATUS, TCJ_SPY_STATUS_ARMED | TCJ_SPY_STATUS_FRAME_ONLY, 0xFFFFFFFFu,
                "SPY_STATUS after ARM_FRAME");
  ApbResult start = b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
  b.check(!start.error && switch_edge(start) <= b.predict_event_edge(k + 1), "START while the frame spy alone is armed");
  expect_masked(b, TCJ_SPY_STATUS, TCJ_SPY_STATUS_ARMED | TCJ_SPY_STATUS_FRAME_ONLY | TCJ_SPY_STATUS_PLAYING,
                0xFFFFFFFFu, "SPY_STATUS while capturing played events");
  b.expect_error(false, TCJ_SPY_FRAME(0, 0));
  b.expect_error(false, TCJ_SPY_RECORD(0, 0));
  b.expect_error(false, TCJ_SPY_IN(0, 0));

  // Let playback end, then freeze one edge after the last played record is valid
  run_until_played(b, spy);
  b.check(static_cast<int>(spy.played_events.size()) == count && spy.play_done == 1,
          "every loaded event played once");
  b.check(!spy.played_events.empty() && spy.first_capture == k + 1 && spy.played_events.front() == k + 1,
          "the first played event is the first captured one");
  long last_played = spy.played_events.empty() ? -1 : spy.played_events.back();
  expect_masked(b, TCJ_SPY_STATUS, TCJ_SPY_STATUS_ARMED | TCJ_SPY_STATUS_FRAME_ONLY, kArmState,
                "still armed after PLAY_DONE");
  expect_masked(b, TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE, TCJ_IRQ_PLAY_DONE | TCJ_IRQ_SPY_FROZEN, "PLAY_DONE");
  request.wdata = TCJ_SPY_CTRL_FREEZE;
  ApbResult frozen = b.apb_at(request, b.predict_event_edge(last_played) + frame_end(b));
  b.check(!frozen.error, "FREEZE is served");
  b.run(4);
  check_frozen(b, spy, last_played, -1);
  b.drain();
  long played_held = 0, live_held = 0;
  read_frame_spy(b, spy, log, "frame spy after playback", &played_held, &live_held);
  b.check(played_held == count, "every played event held, " + std::to_string(played_held) + " of " +
                                    std::to_string(count));
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE);

  // Play again in passes, arm during playback and freeze on the bunch of a played event
  const int passes = (held + 8 + count - 1) / count;
  configure_playback(b, 0, count, passes);
  b.note("phase 2: START, ARM_FRAME while playing, %d events in %d passes, freeze on a bunch", count, passes);
  start = b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
  b.run_events(1);
  ApbResult frame_arm = b.apb_write(TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM_FRAME);
  b.check(!frame_arm.error, "ARM_FRAME while playing is served");
  long first = b.next_event_index() - 2;
  while (b.predict_event_edge(first) + 1 < frame_arm.edge) ++first;
  long target = first + count;
  const Event* recent = b.event(b.next_event_index() - 1);
  uint32_t bunch = recent ? static_cast<uint32_t>((recent->bunch + (target - recent->index) * period) %
                                                  (period * per_orbit))
                          : 0;
  spy_write(b, TCJ_SPY_COND, TCJ_SPY_COND_BUNCH(bunch) | TCJ_SPY_COND_BUNCH_EN);
  b.note("freeze on bunch %u, event %ld", bunch, target);
  expect_masked(b, TCJ_SPY_STATUS,
                TCJ_SPY_STATUS_ARMED | TCJ_SPY_STATUS_FRAME_ONLY | TCJ_SPY_STATUS_PLAYING, kArmState,
                "SPY_STATUS after ARM_FRAME while playing");
  run_until_frozen(b, spy, 4L * held + 8);
  const Event* selected = b.event(spy.selected);
  b.check(selected && selected->bunch == bunch && spy.selected == target && selected->played,
          "the played event in the bunch freezes the buffers");
  uint64_t freeze_edge = spy.freeze_edge;
  check_frozen(b, spy, target, held_after_condition(b));
  expect_masked(b, TCJ_SPY_STATUS, TCJ_SPY_STATUS_PLAYING, TCJ_SPY_STATUS_PLAYING, "playback goes on after the freeze");
  run_until_played(b, spy);
  b.drain();
  b.check(static_cast<int>(spy.played_events.size()) == passes * count && spy.play_done == 2,
          "playback ends by its count after the freeze");
  b.check(log.played_after(freeze_edge) > 0, "events played after the freeze edge");
  expect_masked(b, TCJ_SPY_STATUS, spy.status_now(), 0xFFFFFFFFu, "SPY_STATUS after playback");
  expect_masked(b, TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE, TCJ_IRQ_PLAY_DONE, "PLAY_DONE");
  read_frame_spy(b, spy, log, "frame spy frozen on a bunch", &played_held, &live_held);
  b.check(played_held == held_after_condition(b) && live_held == 0, "the held events are all played events");
  b.check(log.off_slot == 0, "every frame on its slot");
  b.set_lanes_silent(false);
}

// Directed cases of the frame spy armed alone, with live traffic on the lanes

void test_play_frame_spy_cases(Bench& b) {
  standard_spy_start(b, 400, false);
  const uint32_t length = static_cast<uint32_t>(b.orbit_length());
  SpyModel spy(b);
  use_random_events(b);
  const int n = b.build.n_eta;
  const int count = held_after_condition(b);
  spy_write(b, TCJ_SPY_COND, 0);
  spy_write(b, TCJ_SPY_FLAG_MASK, 0);
  b.run_events(2);

  // Refused arms change nothing
  b.note("ARM_FRAME with ARM or FREEZE, while armed, and ARM and START while fully armed");
  b.expect_error(true, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM_FRAME | TCJ_SPY_CTRL_ARM);
  b.expect_error(true, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM_FRAME | TCJ_SPY_CTRL_FREEZE);
  b.expect_error(true, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM_FRAME | TCJ_SPY_CTRL_ARM | TCJ_SPY_CTRL_FREEZE);
  expect_masked(b, TCJ_SPY_STATUS, 0, 0xFFFFFFFFu, "SPY_STATUS after refused arms");
  expect_served(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM_FRAME, "ARM_FRAME");
  expect_masked(b, TCJ_SPY_STATUS, TCJ_SPY_STATUS_ARMED | TCJ_SPY_STATUS_FRAME_ONLY, kArmState,
                "SPY_STATUS after ARM_FRAME");
  b.expect_error(true, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM_FRAME);
  b.expect_error(true, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM);
  b.expect_error(true, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM_FRAME | TCJ_SPY_CTRL_FREEZE);
  b.expect_error(false, TCJ_SPY_IN(5, 0));
  b.expect_error(true, TCJ_SPY_IN(5, 1), 0);
  b.expect_error(false, TCJ_SPY_FRAME(0, 0));
  b.expect_error(false, TCJ_SPY_RECORD(0, 0));
  expect_masked(b, TCJ_SPY_STATUS, TCJ_SPY_STATUS_ARMED | TCJ_SPY_STATUS_FRAME_ONLY, kArmState,
                "SPY_STATUS after refusals while armed");
  expect_served(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_FREEZE, "FREEZE of the frame spy");
  expect_masked(b, TCJ_SPY_STATUS, TCJ_SPY_STATUS_FROZEN | TCJ_SPY_STATUS_FRAME_ONLY, kArmState,
                "FRAME_ONLY kept through a freeze");
  expect_served(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM, "ARM");
  expect_masked(b, TCJ_SPY_STATUS, TCJ_SPY_STATUS_ARMED, kArmState, "ARM clears FRAME_ONLY");
  b.expect_error(true, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM_FRAME);
  b.expect_error(true, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
  expect_served(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_FREEZE, "FREEZE");
  expect_masked(b, TCJ_SPY_STATUS, TCJ_SPY_STATUS_FROZEN, kArmState, "SPY_STATUS after the full capture");
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_SPY_FROZEN);

  // Load the whole input spy, after the full capture that writes rows
  std::vector<Towers> events;
  std::vector<std::vector<uint64_t>> rows = load_every_row(b, spy, &events);
  FrameSpyLog log;
  log.install(b, spy, rows);
  long played_held = 0, live_held = 0;

  // ARM still refused while playing, ARM_FRAME accepted, FREEZE with playback going on
  b.note("ARM_FRAME while playing and a FREEZE during playback");
  const int passes = (spy.held_events + 8 + count - 1) / count;
  configure_playback(b, 0, count, passes);
  expect_served(b, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START, "START");
  b.expect_error(true, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM);
  b.expect_error(true, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
  b.expect_error(true, TCJ_PLAY_CFG, TCJ_PLAY_CFG_VALUE(0, 1, 1));
  b.expect_error(false, TCJ_SPY_IN(0, 0));
  b.run_events(1);
  ApbResult frame_arm = b.apb_write(TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM_FRAME);
  b.check(!frame_arm.error, "ARM_FRAME while playing is served");
  expect_masked(b, TCJ_SPY_STATUS, TCJ_SPY_STATUS_ARMED | TCJ_SPY_STATUS_FRAME_ONLY | TCJ_SPY_STATUS_PLAYING,
                kArmState, "SPY_STATUS after ARM_FRAME while playing");
  b.expect_error(true, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
  b.run_events(1);
  run_until_record(b, spy, spy.first_capture + 1);
  expect_served(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_FREEZE, "FREEZE during playback");
  b.run(4);
  uint64_t freeze_edge = spy.freeze_edge;
  check_frozen(b, spy, spy.selected, -1);
  int selected_slot = spy.slot_of(spy.selected);
  expect_masked(b, TCJ_SPY_RECORD(selected_slot, 0), spy.slots[selected_slot].word[0], 0xFFFFFFFFu,
                "record read while frozen and playing");
  expect_masked(b, TCJ_SPY_FRAME(8 * selected_slot, 0), spy.frames[8 * selected_slot][0], 0xFFFFFFFFu,
                "frame read while frozen and playing");
  run_until_played(b, spy);
  b.drain();
  b.check(static_cast<int>(spy.played_events.size()) == passes * count && spy.play_done == 1,
          "playback goes on through the freeze and ends by its count");
  b.check(log.played_after(freeze_edge) > 0, "events played after the freeze edge");
  expect_masked(b, TCJ_SPY_STATUS, spy.status_now(), 0xFFFFFFFFu, "SPY_STATUS after playback");
  expect_masked(b, TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE, TCJ_IRQ_PLAY_DONE, "PLAY_DONE after the freeze");
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE);
  read_frame_spy(b, spy, log, "freeze during playback", &played_held, &live_held);
  b.check(played_held >= 2 && live_held == 0, "the held events are played events");

  // Playback ends with the frame spy armed, and the next live event is captured
  const int short_count = std::min(2, count - 1);
  b.note("playback of %d events ends with the frame spy armed", short_count);
  configure_playback(b, 0, short_count, 1);
  wait_markers_spy(b);
  long k = b.next_event_index() + 1;
  ApbRequest request;
  request.write = true;
  request.addr = TCJ_SPY_CTRL;
  request.wdata = TCJ_SPY_CTRL_ARM_FRAME;
  ApbResult armed = b.apb_at(request, b.predict_event_edge(k) + 1);
  b.check(!armed.error, "ARM_FRAME is served");
  ApbResult start = b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
  b.check(!start.error && switch_edge(start) <= b.predict_event_edge(k + 1), "START while the frame spy alone is armed");
  long live = k + 1 + short_count;
  const int lane = static_cast<int>(b.rng() % b.n_lanes);
  if (b.quiet_event(live - 1, 3) == live - 1) {
    b.note("lane %d drops valid in event %ld, the first live one", lane, live);
    b.drop_valid(live, lane, n / 2);
  }
  run_until_played(b, spy);
  b.check(static_cast<int>(spy.played_events.size()) == short_count && spy.played_events.front() == k + 1,
          "the events from START played");
  expect_masked(b, TCJ_SPY_STATUS, TCJ_SPY_STATUS_ARMED | TCJ_SPY_STATUS_FRAME_ONLY, kArmState,
                "armed after the end of playback");
  expect_masked(b, TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE, TCJ_IRQ_PLAY_DONE, "PLAY_DONE with the frame spy armed");
  request.wdata = TCJ_SPY_CTRL_FREEZE;
  ApbResult frozen = b.apb_at(request, b.predict_event_edge(live) + frame_end(b));
  b.check(!frozen.error, "FREEZE is served");
  b.run(4);
  check_frozen(b, spy, live, -1);
  b.drain();
  read_frame_spy(b, spy, log, "live event after playback", &played_held, &live_held);
  b.check(played_held == short_count && live_held >= 1, "the played events and the next live event are held");
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE | TCJ_IRQ_SPY_FROZEN);
  b.apb_write(TCJ_LANE_FAIL, 0xFFFFFFFFu);
  wait_markers_spy(b);
  b.run_events(2);

  // Soft reset in mid-playback with the frame spy armed
  b.note("soft reset in mid-playback with the frame spy armed");
  auto mid_event = [&](long index) { return b.predict_event_edge(index) + 4 + b.rng() % (n - 8); };
  const ApbRequest soft = soft_reset_request();
  ApbRequest status;
  status.addr = TCJ_SPY_STATUS;
  configure_playback(b, 0, count, 0);
  expect_served(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM_FRAME, "ARM_FRAME");
  expect_served(b, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START, "START");
  b.run_events(3);
  long done_before = spy.play_done;
  ApbResult reset = b.apb_at(soft, mid_event(b.quiet_event(b.next_event_index() + 1, 1)));
  ApbResult first = b.apb_at(status, reset.edge + 2);
  b.check(!first.error && first.edge == reset.edge + 2 + Bench::SPY_WAITS &&
              (first.rdata & kArmState) == (TCJ_SPY_STATUS_ARMED | TCJ_SPY_STATUS_FRAME_ONLY),
          "spy access set up in the first cycle after the soft reset, armed alone and not playing");
  b.check(spy.play_done == done_before + 1 && !spy.session.active, "model ended playback at the soft reset");
  wait_markers_spy(b);
  long after = b.next_event_index() + 1;
  run_until_record(b, spy, after);
  expect_served(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_FREEZE, "FREEZE");
  b.run(4);
  b.drain();
  b.check(log.played_after(reset.edge) == 0, "events after the soft reset are live");
  expect_masked(b, TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE, TCJ_IRQ_PLAY_DONE, "PLAY_DONE after the soft reset");
  read_frame_spy(b, spy, log, "capture across a soft reset", &played_held, &live_held);
  b.check(live_held >= 1, "live events after the soft reset are held");

  // Soft reset while frozen keeps the freeze and FRAME_ONLY
  uint32_t kept = spy.status_now();
  reset = b.apb_at(soft, mid_event(b.quiet_event(b.next_event_index() + 1, 1)));
  first = b.apb_at(status, reset.edge + 2);
  b.check(!first.error && first.rdata == kept && (kept & TCJ_SPY_STATUS_FRAME_ONLY),
          "soft reset keeps FROZEN, HELD and FRAME_ONLY");
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_PLAY_DONE | TCJ_IRQ_SPY_FROZEN);
  wait_markers_spy(b);
  b.run_events(2);

  // rst_n in mid-capture of played events
  b.note("rst_n in mid-capture with the frame spy armed and playing");
  configure_playback(b, 0, count, 0);
  expect_served(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM_FRAME, "ARM_FRAME");
  expect_served(b, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START, "START");
  b.run_events(3);
  b.run_until_edge(mid_event(b.next_event_index() + 1));
  done_before = spy.play_done;
  b.hold_apb_during_reset(true);
  b.set_rst_n(false);
  b.run(4 + static_cast<int>(b.rng() % 4));
  b.hold_apb_during_reset(false);
  b.set_rst_n(true);
  uint64_t release = b.queued_edge();
  first = b.apb_at(status, release + 1);
  b.check(!first.error && first.edge == release + 1 + Bench::SPY_WAITS && first.rdata == 0,
          "SPY_STATUS zero in an access set up at the first edge after rst_n");
  b.check(spy.play_done == done_before, "no PLAY_DONE from rst_n");
  expect_masked(b, TCJ_PLAY_CFG, TCJ_PLAY_CFG_RESET, 0xFFFFFFFFu, "PLAY_CFG reset value");
  for (int s = 0; s < spy.held_events; ++s)
    expect_masked(b, TCJ_SPY_RECORD(s, 0), 0, TCJ_SPY_RECORD_VALID, "records invalid after rst_n");
  expect_masked(b, TCJ_IRQ_STATUS, 0, TCJ_IRQ_PLAY_DONE | TCJ_IRQ_SPY_FROZEN, "no spy status after rst_n");

  restore_after_rst_n(b, length);
  b.run_events(2);

  // The rows survive rst_n, so a played event is captured from them again
  b.note("rows played and captured again after rst_n");
  configure_playback(b, 0, count, 1);
  spy_write(b, TCJ_SPY_FLAG_MASK, tcjm::FLAG_PLAYBACK);
  expect_served(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_ARM_FRAME, "ARM_FRAME after rst_n");
  expect_served(b, TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START, "START after rst_n");
  run_until_frozen(b, spy, 4L + count);
  b.check(spy.selected >= 0 && !spy.played_events.empty() && spy.selected == spy.played_events.front(),
          "the first played event freezes on FLAG_PLAYBACK");
  run_until_played(b, spy);
  b.drain();
  read_frame_spy(b, spy, log, "played after rst_n", &played_held, &live_held);
  b.check(played_held >= 1, "a played event is held after rst_n");
  spy_write(b, TCJ_SPY_FLAG_MASK, 0);
  b.check(log.off_slot == 0, "every frame on its slot");
  b.run_events(3);
  b.drain();
}


// Spy settings held in three copies

struct TableEntry {
  const char* instance;
  uint32_t addr;
  int width;
};

int bits_of(int count) {
  int bits = 0;
  while ((1 << bits) < count) ++bits;
  return bits;
}

// Triplicated registers of the specification's table, with their widths in this build
std::vector<TableEntry> specified_registers(const Bench& b) {
  const int slot_w = bits_of(b.build.n_eta / 2);
  return {{"u_csr.u_cfg.u_tmr_parity_test", TCJ_CTRL, 1},
          {"u_csr.u_cfg.u_tmr_orbit_length", TCJ_ORBIT_LENGTH, 12},
          {"u_csr.u_cfg.u_tmr_slot", TCJ_SLOT, slot_w},
          {"u_csr.u_cfg.u_tmr_irq_enable", TCJ_IRQ_ENABLE, 11},
          {"u_csr.u_cfg.g_bank[0].u_tmr_thr", 0, 132},
          {"u_csr.u_cfg.g_bank[1].u_tmr_thr", 0, 132},
          {"u_csr.u_cfg.u_tmr_live_bank", 0, 1},
          {"u_csr.u_cfg.u_tmr_bank_state", 0, 3},
          {"u_csr.u_cfg.u_tmr_arm_orbit", TCJ_ARM, 32},
          {"u_csr.u_cfg.u_tmr_refill_seen", 0, 2},
          {"u_csr.u_cfg.u_tmr_schedule_armed", 0, 1},
          {"u_csr.u_cfg.u_tmr_refill_req", 0, 1},
          {"u_csr.u_tmr_soft_reset", 0, 1},
          {"u_ctl.u_tmr_last_bunch", 0, 12},
          {"u_ctl.u_tmr_half_bunch", 0, 12},
          {"u_ctl.u_tmr_slot", 0, slot_w}};
}

std::vector<TableEntry> spy_settings(const Bench& b) {
  return {{"u_spy.u_lane_select", TCJ_SPY_LANE, bits_of(b.n_lanes)},
          {"u_spy.u_cond", TCJ_SPY_COND, 14},
          {"u_spy.u_cond_orbit", TCJ_SPY_COND_ORBIT, 32},
          {"u_spy.u_flag_mask", TCJ_SPY_FLAG_MASK, 16},
          {"u_spy.u_play_cfg", TCJ_PLAY_CFG, 29}};
}

// Read CNT_TMR, IRQ_STATUS.TMR and irq once the count has settled, then clear TMR
void expect_tmr_counted(Bench& b, const std::string& what) {
  b.run(3);
  expect_masked(b, TCJ_CNT_TMR, b.counter(TCJ_CNT_TMR), 0xFFFFFFFFu, what + ": CNT_TMR");
  expect_masked(b, TCJ_IRQ_STATUS, TCJ_IRQ_TMR, TCJ_IRQ_TMR, what + ": IRQ_STATUS.TMR");
  b.check(b.irq_pin(), what + ": irq high with IRQ_ENABLE.TMR");
  b.apb_write(TCJ_IRQ_STATUS, TCJ_IRQ_TMR);
  b.run(2);
  b.check(!b.irq_pin(), what + ": irq low after TMR is cleared");
}

// Write one copy to a wrong value before every edge while the hold is on, counting each cycle
struct CopyHold {
  std::vector<std::pair<CopyRegister, std::vector<uint32_t>>> copies;
  void install(Bench& b) {
    b.before_edge = [this, &b](uint64_t at) {
      for (auto& copy : copies) copy.first.write(copy.second);
      if (!copies.empty()) b.count_copy_mismatch(at);
    };
  }
  void release(Bench& b) {
    b.before_edge = nullptr;
    copies.clear();
  }
};

std::vector<uint32_t> inverted(const CopyRegister& copy) {
  std::vector<uint32_t> words = copy.read();
  for (auto& word : words) word = ~word;
  if (copy.width() % 32) words.back() &= (1u << (copy.width() % 32)) - 1;
  return words;
}

void test_tmr_spy_settings(Bench& b) {
  standard_spy_start(b, 400, true);
  SpyModel spy(b);
  use_random_events(b);
  b.apb_write(TCJ_IRQ_ENABLE, TCJ_IRQ_TMR);
  b.run_events(3);

  // Compare the triplicated registers in the design with the specification's table
  std::vector<TableEntry> table = specified_registers(b);
  const std::vector<TableEntry> settings = spy_settings(b);
  table.insert(table.end(), settings.begin(), settings.end());
  std::vector<FoundRegister> found = find_triplicated();
  b.note("%zu triplicated registers found, %zu in the specification", found.size(), table.size());
  for (const TableEntry& entry : table) {
    auto match = std::find_if(found.begin(), found.end(),
                              [&](const FoundRegister& f) { return f.instance == entry.instance; });
    b.check(match != found.end(), std::string(entry.instance) + ": copies present");
    if (match != found.end())
      b.check(match->width == entry.width, std::string(entry.instance) + ": width " + std::to_string(match->width) +
                                               ", specification gives " + std::to_string(entry.width));
  }
  for (const FoundRegister& f : found) {
    bool listed = std::any_of(table.begin(), table.end(),
                              [&](const TableEntry& entry) { return f.instance == entry.instance; });
    b.check(listed, f.instance + ": triplicated register missing from the specification's table");
  }

  // Write every spy setting to a random value
  uint32_t values[5];
  values[0] = static_cast<uint32_t>(b.rng() % b.n_lanes);
  values[1] = TCJ_SPY_COND_BUNCH(b.rng()) | (b.rng() & (TCJ_SPY_COND_BUNCH_EN | TCJ_SPY_COND_ORBIT_EN));
  values[2] = static_cast<uint32_t>(b.rng());
  values[3] = static_cast<uint32_t>(b.rng()) & 0xFFFFu;
  values[4] = TCJ_PLAY_CFG_VALUE(b.rng() & 0xFF, 1 + b.rng() % spy.held_events, b.rng() & 0xFFFF);
  for (int i = 0; i < 5; ++i) spy_write(b, settings[i].addr, values[i]);
  b.run(4);

  // Upset one bit of one copy of each setting, with the spy idle
  for (int i = 0; i < 5; ++i) {
    Triplicated reg(settings[i].instance);
    int copy = static_cast<int>(b.rng() % 3);
    int bit = static_cast<int>(b.rng() % reg.width());
    std::vector<uint32_t> before = reg.value();
    b.check(reg.agree(), std::string(settings[i].instance) + ": copies agree before the upset");
    b.note("flip copy %d bit %d of %s", copy, bit, settings[i].instance);
    reg.copies[copy].flip(bit);
    b.count_copy_mismatch(b.edge());
    b.step();
    b.check(reg.agree() && reg.value() == before,
            std::string(settings[i].instance) + ": every copy back at " + hex_words(before) + ", copies " +
                hex_words(reg.copies[0].read()) + " " + hex_words(reg.copies[1].read()) + " " +
                hex_words(reg.copies[2].read()));
    expect_masked(b, settings[i].addr, values[i], 0xFFFFFFFFu, std::string(settings[i].instance) + " read back");
    expect_tmr_counted(b, settings[i].instance);
  }

  // The same bit in two copies wins, for the settings whose copy holds the register as read
  for (int i : {0, 2, 3}) {
    Triplicated reg(settings[i].instance);
    int bit = static_cast<int>(b.rng() % reg.width());
    b.note("flip bit %d of %s in copies 0 and 2", bit, settings[i].instance);
    reg.copies[0].flip(bit);
    reg.copies[2].flip(bit);
    b.count_copy_mismatch(b.edge());
    b.step();
    values[i] ^= 1u << bit;
    if (i == 0) spy.lane_select = values[i];
    if (i == 2) spy.cond_orbit = values[i];
    if (i == 3) spy.flag_mask = values[i];
    b.check(reg.agree() && reg.value()[0] == values[i],
            std::string(settings[i].instance) + ": the third copy takes the upset bit");
    expect_masked(b, settings[i].addr, values[i], 0xFFFFFFFFu,
                  std::string(settings[i].instance) + " read back with the upset bit");
    expect_tmr_counted(b, std::string(settings[i].instance) + " in two copies");
  }

  // Armed with no condition, one copy of SPY_COND matches a frame and one of SPY_FLAG_MASK holds every flag
  spy_write(b, TCJ_SPY_COND, 0);
  spy_write(b, TCJ_SPY_FLAG_MASK, 0);
  arm(b);
  b.run_events(2);
  Triplicated cond(settings[1].instance);
  Triplicated mask(settings[3].instance);
  CopyHold hold;
  for (int copy = 0; copy < 3; ++copy) {
    long k = b.next_event_index() - 1;
    const Event* e = b.event(k);
    b.check(e != nullptr, "an event in flight for the condition upset");
    if (!e) break;
    uint64_t test_edge = e->edge + b.build.frame_l() + b.build.frame_words();
    uint32_t packed = (1u << 12) | e->bunch;
    b.note("copy %d of SPY_COND holds bunch %u with BUNCH_EN until the freeze test of event %ld at edge %llu", copy,
           e->bunch, k, static_cast<unsigned long long>(test_edge));
    hold.copies.push_back({cond.copies[copy], {packed}});
    hold.copies.push_back({mask.copies[(copy + 1) % 3], {0xFFFFu}});
    hold.install(b);
    b.run_until_edge(test_edge + 2);
    hold.release(b);
    b.step();
    b.check(cond.agree() && cond.value()[0] == 0 && mask.agree() && mask.value()[0] == 0,
            "condition and flag mask copies restored");
    b.check(!spy.frozen, "the model stays armed");
    expect_masked(b, TCJ_SPY_STATUS, TCJ_SPY_STATUS_ARMED, TCJ_SPY_STATUS_ARMED | TCJ_SPY_STATUS_FROZEN,
                  "SPY_STATUS armed after a one-copy match");
  }
  expect_tmr_counted(b, "condition copies held through freeze tests");

  // Freeze by hand and compare what was captured under the upsets
  spy_write(b, TCJ_SPY_CTRL, TCJ_SPY_CTRL_FREEZE);
  b.run(4);
  b.check(spy.frozen && spy.held, "manual freeze holds events");
  b.drain();
  read_back(b, spy, "capture under copy upsets");

  // Read input rows with one copy of SPY_LANE on another lane
  Triplicated lane_select(settings[0].instance);
  int lane = spy.lane_select % b.n_lanes;
  int other_copy = static_cast<int>(b.rng() % 3);
  hold.copies.push_back({lane_select.copies[other_copy], {static_cast<uint32_t>((lane + 1) % b.n_lanes)}});
  hold.install(b);
  int first_row = spy.held_slot * b.build.n_eta;
  long rows_read = 0;
  for (int j = 0; j < b.build.n_eta; j += 7) {
    int row = first_row + j;
    if (spy.row_known[lane][row] != 3) continue;
    expect_masked(b, TCJ_SPY_IN(row, 0), static_cast<uint32_t>(spy.rows[lane][row]), 0xFFFFFFFFu,
                  "SPY_IN low word with a SPY_LANE copy upset");
    expect_masked(b, TCJ_SPY_IN(row, 1), static_cast<uint32_t>(spy.rows[lane][row] >> 32), 0xFFFFFFFFu,
                  "SPY_IN high word with a SPY_LANE copy upset");
    ++rows_read;
  }
  hold.release(b);
  b.step();
  b.check(rows_read > 0, "input rows read under the SPY_LANE upset");
  expect_tmr_counted(b, "SPY_LANE copy held through window reads");

  // Play the held events with one copy of PLAY_CFG inverted throughout
  int held_count = 0;
  for (auto& slot : spy.slots) held_count += slot.valid;
  int events = std::min(held_count, 3);
  int first = (spy.held_slot - events + 1 + spy.held_events) % spy.held_events;
  FrameLog log;
  log.install(b);
  configure_playback(b, first * b.build.n_eta, events, 1);
  ApbResult start = b.apb_write(TCJ_PLAY_CTRL, TCJ_PLAY_CTRL_START);
  Triplicated play_cfg(settings[4].instance);
  hold.copies.push_back({play_cfg.copies[static_cast<int>(b.rng() % 3)], inverted(play_cfg.copies[0])});
  hold.install(b);
  b.note("PLAY_CFG copy inverted while %d events play", events);
  b.run_events(events + 2);
  hold.release(b);
  b.step();
  b.drain();
  auto started = log.started_between(switch_edge(start), b.edge());
  std::vector<long> expected(started.begin(), started.begin() + std::min<size_t>(started.size(), events));
  b.check(static_cast<int>(expected.size()) == events && spy.played_events == expected &&
              log.played_between(0, b.edge()) == expected,
          "exactly the configured events played under the PLAY_CFG upset");
  b.check(log.off_slot == 0, "every frame on its slot");
  expect_masked(b, TCJ_SPY_STATUS, 0, TCJ_SPY_STATUS_PLAYING, "playback ended");
  expect_tmr_counted(b, "PLAY_CFG copy held through playback");
  b.run_events(3);
  b.drain();
  b.note("%ld frames checked, CNT_TMR %u", b.frames_checked(), b.counter(TCJ_CNT_TMR));
}

// SPY_IN reads around the edge at which SPY_LANE changes in two copies
void test_tmr_spy_lane_edge(Bench& b) {
  standard_spy_start(b, 400, true);
  SpyModel spy(b);
  use_random_events(b);
  b.apb_write(TCJ_IRQ_ENABLE, TCJ_IRQ_TMR);
  b.run_events(2);

  // Write one row with its own word in every lane
  const int row = static_cast<int>(b.rng() % 256);
  std::vector<uint64_t> words(b.n_lanes);
  for (int lane = 0; lane < b.n_lanes; ++lane) {
    words[lane] = b.rng();
    spy_write(b, TCJ_SPY_LANE, static_cast<uint32_t>(lane));
    spy_write(b, TCJ_SPY_IN(row, 0), static_cast<uint32_t>(words[lane]));
    spy_write(b, TCJ_SPY_IN(row, 1), static_cast<uint32_t>(words[lane] >> 32));
  }

  // An upset in the two cycles before the acting edge holds the read for two more edges, and the read then
  // returns the new lane. An earlier upset is read with no extra wait, a later one is not read.
  Triplicated reg("u_spy.u_lane_select");
  for (int offset : {-2, -1, 0, 1}) {
    const uint32_t from = static_cast<uint32_t>(b.rng() % b.n_lanes);
    const int bit = static_cast<int>(b.rng() % reg.width());
    const uint32_t to = from ^ (1u << bit);
    spy_write(b, TCJ_SPY_LANE, from);
    b.run(4);

    // Change the copies between edges upset - 1 and upset
    const uint64_t act = b.edge() + 8;
    const uint64_t upset = act + offset;
    b.note("SPY_LANE %u to %u in copies 0 and 2 before edge %llu, SPY_IN row %d read acted on at edge %llu", from, to,
           static_cast<unsigned long long>(upset), row, static_cast<unsigned long long>(act));
    b.before_edge = [&](uint64_t at) {
      if (at != upset) return;
      reg.copies[0].flip(bit);
      reg.copies[2].flip(bit);
      b.count_copy_mismatch(at);
    };
    const bool held = offset == -1 || offset == 0;
    ApbRequest request;
    request.addr = TCJ_SPY_IN(row, 0);
    request.check_data = false;
    request.held_waits = held ? 2 : 0;
    ApbResult result = b.apb_at(request, act - 1);
    b.run_until_edge(upset + 1);
    b.before_edge = nullptr;
    spy.lane_select = to;

    // Compare the word with the lane in force just before the edge the read finally acts at
    const uint32_t lane = offset <= 0 ? to : from;
    const uint64_t complete = act + 2 + Bench::SPY_READ_EXTRA_WAITS + (held ? 2 : 0);
    b.note("SPY_IN read completed at edge %llu, expected %llu", static_cast<unsigned long long>(result.edge),
           static_cast<unsigned long long>(complete));
    b.check(result.edge == complete, held ? "SPY_IN read held two edges by the SPY_LANE upset"
                                          : "SPY_IN read completes at the edge its wait states give");
    if (result.error || result.rdata != static_cast<uint32_t>(words[lane])) {
      Mismatch m;
      m.word = row;
      m.lane = static_cast<int>(lane);
      m.what = "SPY_IN low word with SPY_LANE upset at offset " + std::to_string(offset) + " from the acting edge";
      m.expected = hex32(static_cast<uint32_t>(words[lane]));
      m.seen = result.error ? std::string("PSLVERR") : hex32(result.rdata);
      b.fail(m);
    }
    b.check(reg.agree() && reg.value()[0] == to, "the third SPY_LANE copy takes the upset bit");
    expect_masked(b, TCJ_SPY_LANE, to, 0xFFFFFFFFu, "SPY_LANE read back with the upset bit");
    expect_tmr_counted(b, "SPY_LANE in two copies next to a window read");
  }
  b.drain();
  b.note("%ld frames checked, CNT_TMR %u", b.frames_checked(), b.counter(TCJ_CNT_TMR));
}

// SPY_IN and SPY_FRAME writes cut short by rst_n. A spy write completing at edge a = setup + 4 acts at edge
// a - 2 = setup + 2, from a request presented in the cycle before that edge. rst_n low at that edge or earlier
// drops it, and the row keeps its old contents. rst_n low from edge setup + 3 on leaves it written, because the
// spy has acted on it with rst_n high and the buffers are not reset. The transfer is abandoned without an answer
// unless rst_n goes low at its completing edge or later, where pready is already high. A SPY_IN write held by a
// SPY_LANE upset acts two edges later on the new lane and completes at setup + 6, and the same rule applies
// with its later acting edge.

// Restore the orbit length that rst_n cleared and realign the lanes, keeping the rows of both banks
void realign_after_rst_n(Bench& b, uint32_t length) {
  b.apb_write(TCJ_ORBIT_LENGTH, length);
  b.run(2);
  b.schedule_resync(b.queued_edge() + 1);
  b.run(4);
  wait_markers_spy(b);
  b.run_events(2);
}

uint32_t half_of(uint64_t word, int half) { return static_cast<uint32_t>(word >> (32 * half)); }

void expect_window_word(Bench& b, uint32_t addr, uint32_t expected, const std::string& what) {
  ApbResult result = b.apb_read(addr, false);
  if (result.error || result.rdata != expected) {
    Mismatch m;
    m.what = what + " at " + hex32(addr);
    m.expected = hex32(expected);
    m.seen = result.error ? std::string("PSLVERR") : hex32(result.rdata);
    b.fail(m);
  }
}

void load_lane_row(Bench& b, int lane, int row, uint64_t word) {
  spy_write(b, TCJ_SPY_LANE, static_cast<uint32_t>(lane));
  spy_write(b, TCJ_SPY_IN(row, 0), half_of(word, 0));
  spy_write(b, TCJ_SPY_IN(row, 1), half_of(word, 1));
}

void expect_lane_row(Bench& b, int lane, int row, uint64_t word, const std::string& what) {
  spy_write(b, TCJ_SPY_LANE, static_cast<uint32_t>(lane));
  const std::string name = what + ": lane " + std::to_string(lane) + " row " + std::to_string(row);
  expect_window_word(b, TCJ_SPY_IN(row, 0), half_of(word, 0), name + ", low word");
  expect_window_word(b, TCJ_SPY_IN(row, 1), half_of(word, 1), name + ", high word");
}

enum class CutWrite { In, Frame, HeldIn };

void test_spy_window_reset(Bench& b) {
  standard_spy_start(b, 400, false);
  const uint32_t length = static_cast<uint32_t>(b.orbit_length());
  SpyModel spy(b);
  use_random_events(b);
  b.run_events(2);
  Triplicated lane_copies("u_spy.u_lane_select");
  const int frame_words = b.build.frame_words();
  long written_cases = 0, dropped_cases = 0;

  for (CutWrite kind : {CutWrite::In, CutWrite::Frame, CutWrite::HeldIn}) {
    const bool frame = kind == CutWrite::Frame;
    const bool held = kind == CutWrite::HeldIn;
    const int held_waits = held ? 2 : 0;
    const uint64_t complete = Bench::SPY_WAITS + 1 + held_waits;  // completing edge, from the setup edge
    const uint64_t act = complete - 2;                            // acting edge, from the setup edge
    for (uint64_t offset = 0; offset <= complete + 1; ++offset) {
      // SPY_IN: a row of a lane other than 0, which rst_n makes the selected lane, next to the same row of lane 0
      // SPY_FRAME: one word of a frame row next to its neighbour word
      // Held SPY_IN: the write set up on one lane and acted on in another, both other than 0
      const int lane = b.n_lanes > 1 ? 1 + static_cast<int>(b.rng() % (b.n_lanes - 1)) : 0;
      int bit = 0, target = lane;
      while (held && (target == lane || target == 0)) {
        bit = static_cast<int>(b.rng() % lane_copies.width());
        target = lane ^ (1 << bit);
      }
      const int row = frame ? 8 * static_cast<int>(b.rng() % spy.held_events) + static_cast<int>(b.rng() % frame_words)
                            : static_cast<int>(b.rng() % 256);
      const int part = static_cast<int>(b.rng() % (frame ? 8 : 2));
      const int other = part ^ 1;
      const uint32_t addr = frame ? TCJ_SPY_FRAME(row, part) : TCJ_SPY_IN(row, part);
      const uint32_t other_addr = frame ? TCJ_SPY_FRAME(row, other) : TCJ_SPY_IN(row, other);
      const uint32_t old = static_cast<uint32_t>(b.rng()), kept = static_cast<uint32_t>(b.rng());
      const uint64_t lane0 = b.rng(), first_lane = b.rng();
      uint32_t value = static_cast<uint32_t>(b.rng());
      if (value == old) value ^= 1;

      // Load the rows around the word
      if (!frame) load_lane_row(b, 0, row, lane0);
      if (held) load_lane_row(b, lane, row, first_lane);
      if (!frame) spy_write(b, TCJ_SPY_LANE, static_cast<uint32_t>(target));
      spy_write(b, addr, old);
      spy_write(b, other_addr, kept);
      if (held) spy_write(b, TCJ_SPY_LANE, static_cast<uint32_t>(lane));

      // Change two SPY_LANE copies before edge setup + 1 or setup + 2, which holds the write
      const uint64_t setup = b.edge() + 4;
      const uint64_t upset = setup + 1 + (offset % 2);
      const uint64_t low = setup + offset;
      const int hold = 3 + static_cast<int>(b.rng() % 3);
      std::string what = frame ? "SPY_FRAME row " : "SPY_IN lane " + std::to_string(target) + " row ";
      what += std::to_string(row) + " word " + std::to_string(part) + " write set up at edge " + std::to_string(setup);
      if (held)
        what += " on lane " + std::to_string(lane) + ", held by a SPY_LANE upset before edge setup + " +
                std::to_string(upset - setup);
      what += ", rst_n low from edge setup + " + std::to_string(offset);
      b.note("%s for %d edges, %s over %s", what.c_str(), hold, hex32(value).c_str(), hex32(old).c_str());
      b.before_edge = [&, low, hold, upset](uint64_t at) {
        if (at + 1 == low) b.set_rst_n(false);
        if (at + 1 == low + static_cast<uint64_t>(hold)) b.set_rst_n(true);
        if (!held || at != upset) return;
        lane_copies.copies[0].flip(bit);
        lane_copies.copies[2].flip(bit);
        b.count_copy_mismatch(at);
        spy.lane_select ^= 1u << bit;
      };
      ApbRequest request;
      request.write = true;
      request.addr = addr;
      request.wdata = value;
      request.held_waits = held_waits;
      ApbResult result = b.apb_at(request, setup + 1);
      b.run_until_edge(low + static_cast<uint64_t>(hold) + 1);
      b.before_edge = nullptr;

      const bool answered = offset >= complete;
      const bool written = offset > act;
      if (answered)
        b.check(!result.abandoned && !result.error && result.edge == setup + complete,
                what + ": the write completes at edge setup + " + std::to_string(complete) + " with OKAY, seen " +
                    (result.abandoned ? "abandoned" : (result.error ? "PSLVERR" : "OKAY")) + " at edge " +
                    std::to_string(result.edge));
      else
        b.check(result.abandoned && result.edge == low,
                what + ": the transfer is abandoned at the first edge with rst_n low without an answer, seen " +
                    (result.abandoned ? "abandoned" : (result.error ? "PSLVERR" : "OKAY")) + " at edge " +
                    std::to_string(result.edge));
      written ? ++written_cases : ++dropped_cases;

      // The model of the bench follows the same rule
      const uint32_t expected = written ? value : old;
      const uint32_t modelled = frame ? spy.frames[row][part] : half_of(spy.rows[target][row], part);
      b.check(modelled == expected, what + ": the spy model holds " + hex32(modelled) + ", expected " + hex32(expected));

      // Read the words back after the reset, with each lane selected again
      realign_after_rst_n(b, length);
      expect_masked(b, TCJ_SPY_LANE, 0, 0xFFFFFFFFu, "SPY_LANE reset value");
      b.check(lane_copies.agree(), what + ": SPY_LANE copies agree after rst_n");
      if (!frame) expect_lane_row(b, 0, row, lane0, what);
      if (held) expect_lane_row(b, lane, row, first_lane, what + ", lane of the setup phase");
      if (!frame) spy_write(b, TCJ_SPY_LANE, static_cast<uint32_t>(target));
      expect_window_word(b, addr, expected, what + (written ? ": written" : ": dropped"));
      expect_window_word(b, other_addr, kept, what + ": the other word of the row");
    }
  }
  b.note("%ld spy window writes written and %ld dropped across rst_n", written_cases, dropped_cases);
  b.run_events(2);
  b.drain();
}

}  // namespace spy

const std::map<std::string, TestFunction>& spy_test_table() {
  using namespace spy;
  static const std::map<std::string, TestFunction> table = {
      {"spy_freeze_bunch", test_spy_freeze_bunch},
      {"spy_freeze_flags", test_spy_freeze_flags},
      {"play_self_test", test_play_self_test},
      {"play_live_lanes", test_play_live_lanes},
      {"play_mid_event", test_play_mid_event},
      {"spy_resets", test_spy_resets},
      {"spy_soft_reset_frame", test_spy_soft_reset_frame},
      {"spy_registers", test_spy_registers},
      {"spy_random", test_spy_random},
      {"play_dead_time", test_play_dead_time},
      {"play_frame_spy", test_play_frame_spy},
      {"play_frame_spy_cases", test_play_frame_spy_cases},
      {"tmr_spy_settings", test_tmr_spy_settings},
      {"tmr_spy_lane_edge", test_tmr_spy_lane_edge},
      {"spy_window_reset", test_spy_window_reset},
  };
  return table;
}

}  // namespace tcjtb
