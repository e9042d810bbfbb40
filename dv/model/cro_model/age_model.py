from . import layout as L
from .tcpst_model import MASK24

BUCKET_BYTES = 256
TRACKER_ENTRIES = 16
BLOCKS_MASK = (1 << (L.BLOCK_PTR_W + 1)) - 1


def bucket_address(cfg, bucket):
    return cfg["base_flow_table"] + BUCKET_BYTES * bucket


def sweep_order(cfg, start=0):
    """Buckets in the order the sweep reads them, from bucket start and wrapping."""
    count = 1 << cfg["bucket_log2"]
    bucket = start
    while True:
        yield bucket
        bucket = (bucket + 1) % count


def shortest_timeout(cfg):
    timeouts = [cfg[name] for name in ("idle_timeout", "half_open_timeout", "close_timeout")
                if cfg[name]]
    return min(timeouts) if timeouts else 0


def looks_expired(fields, now, cfg):
    """A record as read from DRAM is asked about when it is older than the shortest timeout set.

    The cached record can be newer and of another timeout class than the DRAM copy, but never
    seen earlier, so every record that is expired by the lazy rule is asked about."""
    timeout = shortest_timeout(cfg)
    return bool(fields["valid"]) and timeout != 0 and \
        ((now - fields["last_seen"]) & MASK24) > timeout


def probe_for(fields, now, cfg):
    if not looks_expired(fields, now, cfg):
        return None
    probe = L.ctl_req_t.zero()
    probe.update(source=L.SOURCE_AGE_PROBE, key=dict(fields["key"]),
                 flow_id=dict(fields["flow_id"]))
    return probe


class Tracker:
    """Largest-flow table with exact slots, for reports spaced far enough apart that the
    design's minimum and maximum are current. A slot holds (flow_id, dir, blocks, key)."""

    def __init__(self, entries=TRACKER_ENTRIES):
        self.slots = [None] * entries

    def _find(self, flow_id, direction):
        for index, slot in enumerate(self.slots):
            if slot is not None and slot[0] == flow_id and slot[1] == direction:
                return index
        return None

    def report(self, flow_id, direction, blocks, key=None):
        """A report with key None was not made by a store, so it can only change a slot."""
        index = self._find(flow_id, direction)
        if index is not None:
            slot = self.slots[index]
            self.slots[index] = None if blocks == 0 else (flow_id, direction, blocks, slot[3])
            return
        if blocks == 0 or key is None:
            return
        if None in self.slots:
            self.slots[self.slots.index(None)] = (flow_id, direction, blocks, key)
            return

        # the smallest entry, the lowest slot on a tie
        smallest = min(range(len(self.slots)), key=lambda i: (self.slots[i][2], i))
        if blocks > self.slots[smallest][2]:
            self.slots[smallest] = (flow_id, direction, blocks, key)

    def select(self):
        """Removes and returns the largest entry, the lowest slot on a tie."""
        held = [i for i, slot in enumerate(self.slots) if slot is not None]
        if not held:
            return None
        largest = min(held, key=lambda i: (-self.slots[i][2], i))
        chosen = self.slots[largest]
        self.slots[largest] = None
        return chosen

    def contents(self):
        return {(slot[0], slot[1]): slot[2] for slot in self.slots if slot is not None}


# flow IDs and keys are packed integers here, so they can key the tracker
def flush_for(flow_id, direction, blocks, key=0):
    request = L.ctl_req_t.zero()
    request.update(source=L.SOURCE_AGE_FLUSH, key=L.flow_key_t.unpack(key),
                   flow_id=L.flow_id_t.unpack(flow_id), dir=direction,
                   detail=blocks & BLOCKS_MASK)
    return request
