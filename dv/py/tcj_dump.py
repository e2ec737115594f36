"""Tisdale-CJT accuracy dump reader"""

import numpy as np

FLAG_ET_SAT = 1 << 6


class DumpError(Exception):
    pass


def et_bin(e):
    """Tower ET bin of raw ET values, element-wise."""
    e = np.asarray(e, dtype=np.int64)
    lead = sum((e >= (1 << k)).astype(np.int64) for k in range(1, 10))
    second = (e >> np.maximum(lead - 1, 0)) & 1
    bins = 2 * lead - 3 + second
    bins = np.where(e < 4, 0, bins)
    return np.where(e >= 511, 15, bins)


class Event:
    def __init__(self, build):
        self.n_eta, self.n_phi, self.jet_win, self.n_jet, self.n_eg, self.n_tau = build
        self.thr = None
        self.cal_gain = np.zeros((self.n_eta, 16), dtype=np.int64)
        self.jet_gain = np.zeros((self.n_eta, 16), dtype=np.int64)
        self.cal_bad = np.zeros(self.n_eta, dtype=bool)
        self.jet_bad = np.zeros(self.n_eta, dtype=bool)
        self.mask = np.zeros((self.n_eta, self.n_phi), dtype=bool)
        self.word = np.zeros((self.n_eta, self.n_phi), dtype=np.int64)
        self.frame = []
        self.rows_seen = set()
        self.strips_seen = set()

    @property
    def raw_et(self):
        return self.word & 0x1FF

    @property
    def frame_words(self):
        return (self.n_eg + self.n_tau + self.n_jet + 7) // 8 + 1

    def check(self, number):
        if self.thr is None:
            raise DumpError(f"event {number}: no thresholds")
        if len(self.rows_seen) != self.n_eta or len(self.strips_seen) != self.n_eta:
            raise DumpError(f"event {number}: missing rows or strips")
        if len(self.frame) != self.frame_words:
            raise DumpError(f"event {number}: frame has {len(self.frame)} words, expected {self.frame_words}")

    # Frame fields
    def objects(self, first, count):
        out = []
        for o in range(first, first + count):
            q = o % 8
            value = (self.frame[o // 8][q // 2] >> (32 * (q % 2))) & 0xFFFFFFFF
            out.append({
                "word": value,
                "et": value & 0xFFFF,
                "eta": (value >> 16) & 0x3F,
                "phi": (value >> 22) & 0x7F,
                "quality": (value >> 29) & 0x7,
            })
        return out

    def jets(self):
        return self.objects(self.n_eg + self.n_tau, self.n_jet)

    def sums(self):
        last = self.frame[-1]
        return {
            "et_total": last[0] & 0xFFFFFF,
            "ht": (last[0] >> 24) & 0xFFFFFF,
            "met": last[1] & 0xFFFF,
            "met_phi": (last[1] >> 16) & 0x3FF,
            "mht": (last[1] >> 26) & 0xFFFF,
            "mht_phi": last[2] & 0x3FF,
            "flags": (last[2] >> 22) & 0xFFFF,
        }


def read_dump(path):
    """Read every event of a dump file; raises DumpError on a malformed file."""
    events = []
    event = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            key = fields[0]
            if key == "event":
                if event is not None:
                    raise DumpError(f"line {number}: event without end")
                event = Event(tuple(int(x) for x in fields[1:7]))
            elif event is None:
                raise DumpError(f"line {number}: {key} outside an event")
            elif key == "thr":
                names = ("jet_seed_thr", "ht_thr", "eg_seed_thr", "eg_clus_thr", "eg_hoe_max",
                         "eg_shape_en", "eg_iso_base", "eg_iso_slope", "tau_clus_thr",
                         "tau_iso_base", "tau_iso_slope")
                event.thr = dict(zip(names, (int(x) for x in fields[1:])))
            elif key == "row":
                eta = int(fields[1])
                event.cal_bad[eta] = fields[2] == "1"
                event.jet_bad[eta] = fields[3] == "1"
                event.cal_gain[eta] = [int(x) for x in fields[4:20]]
                event.jet_gain[eta] = [int(x) for x in fields[20:36]]
                event.mask[eta] = np.frombuffer(fields[36].encode(), dtype=np.uint8) == ord("1")
                event.rows_seen.add(eta)
            elif key == "tower":
                eta = int(fields[1])
                text = fields[2]
                event.word[eta] = np.frombuffer(bytes.fromhex(text), dtype=">u2")
                event.strips_seen.add(eta)
            elif key == "frame":
                event.frame.append([int(x, 16) for x in fields[2:6]])
            elif key == "end":
                event.check(len(events))
                events.append(event)
                event = None
            else:
                raise DumpError(f"line {number}: unknown record {key}")
    if event is not None:
        raise DumpError("dump ends inside an event")
    return events


def load_events(path, name):
    """Read a dump for a check, or print why it cannot be checked and return None."""
    try:
        events = read_dump(path)
    except (OSError, DumpError, ValueError, IndexError) as error:
        print(f"{name}: cannot read {path}: {error}")
        return None
    print(f"{name}: {len(events)} events in {path}")
    if not events:
        print(f"{name}: FAIL, the dump holds no events")
        return None
    return events
