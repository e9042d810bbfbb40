"""Reservation, ownership and pressure model of the block pool (doc/buf.rst)."""

from collections import deque
from dataclasses import dataclass
from itertools import product

KINDS = ("block", "node", "array")
MARK_LOW_SHIFT = 4
MARK_HIGH_SHIFT = 3

RESERVE_OK = 0
RESERVE_POOL_EMPTY = 1
RESERVE_QUOTA = 2
RESERVE_NODES_EMPTY = 3
RESERVE_ARRAYS_EMPTY = 4

SHORT_REASON = {
    "block": RESERVE_POOL_EMPTY,
    "node": RESERVE_NODES_EMPTY,
    "array": RESERVE_ARRAYS_EMPTY,
}

EVENT_POOL_EMPTY = 13
EVENT_SEG_ARRAYS_EMPTY = 16

STAT_INDEX = {
    RESERVE_QUOTA: 0,
    RESERVE_POOL_EMPTY: 1,
    RESERVE_NODES_EMPTY: 2,
    RESERVE_ARRAYS_EMPTY: 3,
}


class OwnershipError(AssertionError):
    pass


@dataclass
class Request:
    blocks: int = 0
    nodes: int = 0
    array: int = 0
    quota: bool = False
    dir_blocks: int = 0
    flow_id: int = 0
    dir: int = 0
    seq: int = 0
    length: int = 0

    def need(self, kind):
        return {"block": self.blocks, "node": self.nodes, "array": self.array}[kind]


@dataclass
class Event:
    kind: int
    flow_id: int
    dir: int
    seq: int
    detail: int


class PoolModel:
    """The pool as the specification describes it.

    A client's requests are answered in order. A decision sees every grant
    answered before it, and any free that reached a free port before it. A free
    counts for certain only once it is older than ``settle`` cycles, and the
    unanswered requests of the other client may or may not have been decided
    first. Each answer is checked against every outcome these uncertainties
    allow.
    """

    def __init__(self, blocks, nodes, arrays, quota, low, high, clients=2, settle=64):
        self.size = {"block": blocks, "node": nodes, "array": arrays}
        self.quota = quota
        self.low = low
        self.high = high
        self.settle = settle
        self.owned = {kind: set() for kind in KINDS}
        self.ever = {kind: set() for kind in KINDS}
        self.reserved = [{kind: 0 for kind in KINDS} for _ in range(clients)]
        self.pending = [deque() for _ in range(clients)]
        self.frees = {kind: [] for kind in KINDS}
        self.armed = {kind: True for kind in KINDS}
        self.events = []
        self.refusals = {reason: 0 for reason in STAT_INDEX}
        self.grants = 0
        self.pops = {kind: 0 for kind in KINDS}
        self.exact_events = True

    # requests and answers

    def capture(self, client, request):
        self.pending[client].append(request)

    def held(self, kind):
        return len(self.owned[kind]) + sum(reserved[kind] for reserved in self.reserved)

    def bounds(self, client, kind, cycle):
        upper = self.size[kind] - self.held(kind)
        young = sum(1 for when in self.frees[kind] if cycle - when < self.settle)
        lower = upper - young
        for other, requests in enumerate(self.pending):
            if other != client:
                lower -= sum(request.need(kind) for request in requests)
        return lower, upper

    def allowed(self, client, request, cycle):
        if request.quota and request.dir_blocks + request.blocks > self.quota:
            return {RESERVE_QUOTA}
        states = []
        for kind in KINDS:
            lower, upper = self.bounds(client, kind, cycle)
            need = request.need(kind)
            if need <= lower:
                states.append((True,))
            elif need > upper:
                states.append((False,))
            else:
                states.append((True, False))
        outcomes = set()
        for combination in product(*states):
            outcome = RESERVE_OK
            for kind, enough in zip(KINDS, combination):
                if not enough:
                    outcome = SHORT_REASON[kind]
                    break
            outcomes.add(outcome)
        return outcomes

    def answer(self, client, outcome, cycle):
        assert self.pending[client], f"grant on client {client} without a request"
        request = self.pending[client][0]
        allowed = self.allowed(client, request, cycle)
        assert outcome in allowed, \
            f"client {client} answered {outcome} to {request}, model allows {sorted(allowed)}"
        if len(allowed) > 1 or any(requests and other != client
                                   for other, requests in enumerate(self.pending)):
            self.exact_events = False
        self.pending[client].popleft()
        if outcome == RESERVE_OK:
            self.grants += 1
            for kind in KINDS:
                self.reserved[client][kind] += request.need(kind)
                if request.need(kind):
                    self.armed[kind] = True
            return
        self.refusals[outcome] += 1
        for kind in KINDS:
            if outcome == SHORT_REASON[kind]:
                if self.armed[kind]:
                    self.events.append(self.event_for(kind, request))
                self.armed[kind] = False

    @staticmethod
    def event_for(kind, request):
        if kind == "array":
            return Event(EVENT_SEG_ARRAYS_EMPTY, request.flow_id, request.dir, request.seq,
                         request.length)
        return Event(EVENT_POOL_EMPTY, request.flow_id, request.dir, request.seq,
                     0 if kind == "block" else 1)

    # pointers

    def pop(self, client, kind, number):
        assert self.reserved[client][kind] > 0, \
            f"client {client} popped a {kind} beyond its reservation"
        assert 0 <= number < self.size[kind], f"{kind} {number} outside 0..{self.size[kind] - 1}"
        if number in self.owned[kind]:
            raise OwnershipError(f"{kind} {number} handed out while still held")
        self.reserved[client][kind] -= 1
        self.owned[kind].add(number)
        self.ever[kind].add(number)
        self.pops[kind] += 1

    def free(self, kind, number, cycle):
        if number not in self.owned[kind]:
            if number in self.ever[kind]:
                raise OwnershipError(f"{kind} {number} freed twice")
            raise OwnershipError(f"{kind} {number} freed but never handed out")
        self.owned[kind].discard(number)
        self.frees[kind].append(cycle)

    def forget_old_frees(self, cycle):
        for kind in KINDS:
            self.frees[kind] = [when for when in self.frees[kind] if cycle - when < self.settle]

    # levels

    def free_count(self, kind):
        return self.size[kind] - self.held(kind)

    def pressure_after(self, pressure, free_blocks):
        if free_blocks < self.low:
            return True
        if free_blocks > self.high:
            return False
        return pressure

    def marks(self, kind):
        """Low and high mark of a gauge: the watermarks for blocks, 1/16 and 1/8 of the count
        for index nodes and segment arrays."""
        if kind == "block":
            return self.low, self.high
        return self.size[kind] >> MARK_LOW_SHIFT, self.size[kind] >> MARK_HIGH_SHIFT

    def gauge_pressure(self, kind, previous=None):
        """Pressure of one gauge at its free count, previous between the marks."""
        low, high = self.marks(kind)
        free = self.free_count(kind)
        if free < low:
            return True
        if free > high:
            return False
        return previous

    def pressure(self, previous=None):
        """True when a gauge is low, False when every gauge is high, previous otherwise."""
        states = [self.gauge_pressure(kind) for kind in KINDS]
        if any(state is True for state in states):
            return True
        if all(state is False for state in states):
            return False
        return previous

    def reset(self):
        self.__init__(self.size["block"], self.size["node"], self.size["array"], self.quota,
                      self.low, self.high, len(self.reserved), self.settle)
