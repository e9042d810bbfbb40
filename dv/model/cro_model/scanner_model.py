import hashlib
import random
from collections import Counter, deque

from . import layout as L

BEAT_BYTES = 64
FULL_KEEP = (1 << BEAT_BYTES) - 1


def _field(struct, name):
    low, kind = struct.offsets[name]
    width = kind if isinstance(kind, int) else kind.width
    return low, (1 << width) - 1


_USER = {name: _field(L.scan_user_t, name) for name, _ in L.scan_user_t.fields}
_FLOW = _field(L.scan_user_t, "flow_id")


def unpack_user(word):
    user = {name: (word >> low) & mask for name, (low, mask) in _USER.items()}
    user["flow_id"] = (word >> _FLOW[0]) & _FLOW[1]
    return user


def keep_bytes(keep):
    count = 0
    while keep & 1:
        count += 1
        keep >>= 1
    return count, keep == 0


def context_after(previous, flow_id, direction, data):
    # the scanner's new state depends on its old state and every byte it saw
    digest = hashlib.blake2b(digest_size=BEAT_BYTES)
    digest.update(previous.to_bytes(BEAT_BYTES, "little"))
    digest.update(flow_id.to_bytes(4, "little") + bytes([direction]))
    digest.update(data)
    return int.from_bytes(digest.digest(), "little")


class Beat:
    __slots__ = ("cycle", "data", "keep", "last", "user")

    def __init__(self, cycle, data, keep, last, user):
        self.cycle = cycle
        self.data = data
        self.keep = keep
        self.last = last
        self.user = user


class Burst:
    def __init__(self, lane, index, first):
        self.lane = lane
        self.index = index
        self.flow_id = first.user["flow_id"]
        self.dir = first.user["dir"]
        self.start = first.cycle
        self.end = None
        self.header = None
        self.beats = []
        self.context = None

    @property
    def key(self):
        return self.flow_id, self.dir

    @property
    def mode(self):
        if self.header is None:
            return "replay"
        return "context" if self.header.user["kind"] == L.BEAT_CONTEXT else "replay"

    def data_bytes(self):
        out = bytearray()
        for beat in self.beats:
            count, _ = keep_bytes(beat.keep)
            out += beat.data.to_bytes(BEAT_BYTES, "little")[:count]
        return bytes(out)


class Stream:
    def __init__(self):
        self.runs = []
        self.end = None
        self.gaps = []
        self.closed = None
        self.context = None
        self.context_start = None
        self.last_mode = None
        self.owed = False
        self.bursts = 0

    def append(self, offset, data, gap):
        if self.end is None or offset != self.end:
            self.runs.append([offset, bytearray()])
            if gap:
                self.gaps.append((self.end or 0, offset))
        self.runs[-1][1] += data
        self.end = offset + len(data)

    def tail(self, length):
        # the last bytes delivered without a gap, up to length
        if not self.runs:
            return b""
        return bytes(self.runs[-1][1][-length:]) if length else b""

    def contents(self):
        return [(start, bytes(data)) for start, data in self.runs]


class ScannerLane:

    def __init__(self, dut, lane, seed, ready_rate=1.0, ctx_latency=20, replay_length=None,
                 max_burst_bytes=None, pauses=None):
        self.lane = lane
        self.rng = random.Random(seed)
        self.ready_rate = ready_rate
        # (chance per cycle, shortest, longest): long pauses of tready on top of ready_rate
        self.pauses = pauses
        self.pause_rng = random.Random(f"{seed}:pause")
        self.pause_left = 0
        self.paused_cycles = 0
        self.ctx_latency = ctx_latency
        self.replay_length = replay_length
        self.max_burst_bytes = max_burst_bytes
        self.scan = {name: getattr(dut, f"m{lane}_scan_{name}")
                     for name in ("tdata", "tkeep", "tlast", "tuser", "tvalid", "tready")}
        self.ctx = {name: getattr(dut, f"s{lane}_ctx_{name}")
                    for name in ("tdata", "tkeep", "tlast", "tuser", "tvalid", "tready")}
        self.errors = []
        self.streams = {}
        self.bursts = []
        self.on_burst = None
        self.on_data = None
        # cycles at which SCAN.MODE changed, given by the testbench
        self.mode_flips = None
        self.beats = 0
        self.data_beats = 0
        self.data_bytes = 0
        self.stall_cycles = 0
        self.returns = 0
        # beat kinds seen, and the replay length r they are judged against
        self.kinds = Counter()
        self.replay_bytes = 64
        self.reset_state()
        self._drive_idle()

    def reset_state(self):
        self.open = None
        self.pending = deque()
        self.ctx_valid = 0
        self.ctx_current = None
        self.tready = 0
        self.sampled = None
        self.last_return_due = 0

    def _drive_idle(self):
        self.scan["tready"].value = 0
        self.ctx["tvalid"].value = 0
        self.ctx["tlast"].value = 1
        self.ctx["tkeep"].value = FULL_KEEP

    def error(self, text):
        if len(self.errors) < 30:
            self.errors.append(f"lane {self.lane}: {text}")

    def stream(self, key):
        stream = self.streams.get(key)
        if stream is None:
            stream = self.streams[key] = Stream()
        return stream

    def forget(self):
        # contexts owed at a reset are lost with the block's state
        for _, _, _, stream in self.pending:
            stream.owed = False
        if self.ctx_current is not None:
            self.ctx_current.owed = False
        self.pending.clear()
        self.open = None

    def edge(self, cycle, in_reset):
        seen = self.sampled
        self.sampled = None
        if in_reset:
            self.forget()
            self.ctx_valid = 0
            self.ctx_current = None
            self.tready = 0
            self._drive_idle()
            return
        if seen is not None:
            beat, ctx_taken = seen
            if ctx_taken:
                self.ctx_valid = 0
                self.ctx_current.owed = False
                self.ctx_current = None
                self.returns += 1
            if beat is not None:
                self._beat(beat)

        self.tready = int(self.ready_rate >= 1.0 or self.rng.random() < self.ready_rate)
        if self.pause_left:
            self.pause_left -= 1
            self.paused_cycles += 1
            self.tready = 0
        elif self.pauses and self.pause_rng.random() < self.pauses[0]:
            self.pause_left = self.pause_rng.randint(*self.pauses[1:])
        self.scan["tready"].value = self.tready
        if not self.ctx_valid and self.pending and self.pending[0][0] <= cycle:
            _, context, user, stream = self.pending.popleft()
            self.ctx_current = stream
            self.ctx["tdata"].value = context
            self.ctx["tuser"].value = user
            self.ctx_valid = 1
        self.ctx["tvalid"].value = self.ctx_valid

    def sample(self, cycle):
        beat = None
        if int(self.scan["tvalid"].value):
            if self.tready:
                beat = Beat(cycle, int(self.scan["tdata"].value), int(self.scan["tkeep"].value),
                            int(self.scan["tlast"].value), unpack_user(int(self.scan["tuser"].value)))
            else:
                self.stall_cycles += 1
        ctx_taken = self.ctx_valid and int(self.ctx["tready"].value)
        self.sampled = (beat, ctx_taken)

    def _beat(self, beat):
        self.beats += 1
        user = beat.user
        kind = user["kind"]
        key = (user["flow_id"], user["dir"])
        stream = self.stream(key)
        burst = self.open

        if burst is None:
            burst = self.open = Burst(self.lane, len(self.bursts), beat)
            self.bursts.append(burst)
            stream.bursts += 1
            if stream.closed:
                self.error(f"flow {key[0]:#x} dir {key[1]}: burst after the stream ended "
                           f"({stream.closed})")
        elif key != burst.key:
            self.error(f"beat of flow {key[0]:#x} dir {key[1]} inside a burst of flow "
                       f"{burst.flow_id:#x} dir {burst.dir}")

        if kind in (L.BEAT_CONTEXT, L.BEAT_REPLAY):
            if burst.header is not None or burst.beats:
                self.error(f"flow {key[0]:#x} dir {key[1]}: header beat inside a burst")
            burst.header = beat
            if user["gap"] or user["end_of_stream"] or user["abort"]:
                self.error(f"flow {key[0]:#x}: header beat with gap, end or abort")
            if beat.last:
                self.error(f"flow {key[0]:#x} dir {key[1]}: burst without a data beat")
            if kind == L.BEAT_CONTEXT:
                self.kinds["fresh context" if user["fresh"] else "context"] += 1
                if stream.owed:
                    self.error(f"flow {key[0]:#x} dir {key[1]}: burst started before the "
                               f"context of its previous burst was returned")
                if beat.keep != FULL_KEEP:
                    self.error(f"flow {key[0]:#x}: context beat tkeep {beat.keep:#x}")
                if user["fresh"] and beat.data:
                    self.error(f"flow {key[0]:#x}: fresh context beat with nonzero data")
                if user["fresh"] and stream.last_mode == "context" and \
                        not self._mode_changed(stream.context_start):
                    self.error(f"flow {key[0]:#x} dir {key[1]}: fresh context beat, the context "
                               f"returned after its previous burst was owed")
                if not user["fresh"] and beat.data != stream.context:
                    self.error(f"flow {key[0]:#x} dir {key[1]}: context beat differs from the "
                               f"context returned after its previous burst")
            else:
                self._check_replay(key, stream, beat)
        elif kind == L.BEAT_DATA:
            self._data(key, stream, burst, beat)
        else:
            self.error(f"flow {key[0]:#x}: beat kind {kind}")

        if beat.last:
            burst.end = beat.cycle
            self.open = None
            if burst.header is not None and burst.header.user["kind"] == L.BEAT_CONTEXT:
                previous = 0 if burst.header.user["fresh"] else burst.header.data
                burst.context = context_after(previous, burst.flow_id, burst.dir,
                                              burst.data_bytes())
                due = max(beat.cycle + self.ctx_latency, self.last_return_due + 1)
                self.last_return_due = due
                user_word = L.ctx_user_t.pack({"flow_id": L.flow_id_t.unpack(burst.flow_id),
                                               "dir": burst.dir})
                self.pending.append((due, burst.context, user_word, stream))
                stream.context = burst.context
                stream.context_start = burst.start
                stream.owed = True
            stream.last_mode = burst.mode
            if self.max_burst_bytes is not None:
                size = sum(keep_bytes(data.keep)[0] for data in burst.beats)
                if size > self.max_burst_bytes:
                    self.error(f"flow {key[0]:#x}: burst of {size} data bytes")
            if self.on_burst:
                self.on_burst(burst)

    def _mode_changed(self, since):
        # a burst that starts within 64 cycles of the write may still have the old mode
        flips = self.mode_flips() if self.mode_flips else []
        return any(when >= since - 64 for when in flips)

    def _check_replay(self, key, stream, beat):
        count, contiguous = keep_bytes(beat.keep)
        if not contiguous or count == 0:
            self.error(f"flow {key[0]:#x}: replay beat tkeep {beat.keep:#x}")
            return
        if self.replay_length is not None and count > min(self.replay_length, 64):
            self.error(f"flow {key[0]:#x}: replay of {count} bytes, length is "
                       f"{self.replay_length}")
        self.kinds["replay of r bytes" if count >= self.replay_bytes
                   else "replay of fewer than r bytes"] += 1
        held = beat.data.to_bytes(BEAT_BYTES, "little")[:count]
        if stream.end is None or beat.user["offset"] + count != stream.end:
            self.error(f"flow {key[0]:#x} dir {key[1]}: replay offset {beat.user['offset']} + "
                       f"{count} is not the stream end {stream.end}")
        elif stream.tail(count) != held:
            self.error(f"flow {key[0]:#x} dir {key[1]}: replay bytes differ from the last "
                       f"{count} delivered")

    def _data(self, key, stream, burst, beat):
        user = beat.user
        count, contiguous = keep_bytes(beat.keep)
        if not contiguous:
            self.error(f"flow {key[0]:#x}: tkeep {beat.keep:#x} not packed from byte 0")
        if user["fresh"]:
            self.error(f"flow {key[0]:#x}: fresh on a data beat")
        if (user["end_of_stream"] or user["abort"]) and not beat.last:
            self.error(f"flow {key[0]:#x}: end_of_stream or abort without tlast")
        if count == 0 and not (user["end_of_stream"] or user["abort"]):
            self.error(f"flow {key[0]:#x}: empty data beat that ends nothing")
        offset = user["offset"]
        expected = stream.end if stream.end is not None else 0
        if user["gap"]:
            if offset < expected:
                self.error(f"flow {key[0]:#x} dir {key[1]}: gap beat at {offset} before "
                           f"{expected}")
        elif offset != expected:
            self.error(f"flow {key[0]:#x} dir {key[1]}: data offset {offset}, expected "
                       f"{expected}")
        if burst.header is not None and not burst.beats and \
                burst.header.user["kind"] == L.BEAT_CONTEXT and \
                burst.header.user["offset"] != offset:
            self.error(f"flow {key[0]:#x}: context beat offset {burst.header.user['offset']}, "
                       f"first data at {offset}")
        if user["gap"]:
            self.kinds["data with gap"] += 1
        elif count:
            self.kinds["data"] += 1
        else:
            self.kinds["empty end beat"] += 1
        if user["end_of_stream"]:
            self.kinds["end_of_stream"] += 1
        if user["abort"]:
            self.kinds["abort"] += 1
        data = beat.data.to_bytes(BEAT_BYTES, "little")[:count]
        burst.beats.append(beat)
        stream.append(offset, data, user["gap"])
        self.data_beats += 1
        self.data_bytes += count
        if user["end_of_stream"]:
            stream.closed = "end_of_stream"
        elif user["abort"]:
            stream.closed = "abort"
        if self.on_data:
            self.on_data(self.lane, key, beat, offset, count)

    def idle(self):
        return self.open is None and not self.pending and not self.ctx_valid
