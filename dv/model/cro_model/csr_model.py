from collections import deque

from . import layout
from .layout import Struct

OKAY = 0
SLVERR = 2

RO = "RO"
RW = "RW"
RWS = "RWS"
WO = "WO"
RC = "RC"

EVENT_DEPTH = 256
EVENT_SOURCES = 8
STATS = 64
STAT_EVENT_OVERFLOWS = 47
GAUGES = {42: "stash_used", 48: "free_blocks", 49: "free_nodes", 50: "free_seg_arrays"}
COUNTERS = frozenset(index for index in list(range(19)) + list(range(20, 30))
                     + list(range(32, 55)) + list(range(61, 64)) if index not in GAUGES)
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1

INT_EVENT = 1 << 0
INT_OVERFLOW = 1 << 1
INT_PRESSURE = 1 << 2
INT_READY = 1 << 3
INT_STICKY = INT_OVERFLOW | INT_PRESSURE | INT_READY

status_t = Struct("status_t", [
    ("table_ready", 1),
    ("stash_used", layout.STASH_W + 1),
    ("free_blocks", layout.BLOCK_PTR_W + 1),
    ("free_nodes", 22),
    ("pressure", 1),
    ("free_handles", layout.HANDLE_W + 1),
    ("free_seg_arrays", layout.SEG_PTR_W + 1),
    ("frag_used", 13),
])

# region pairs in register order, with their cfg_t fields
REGIONS = [
    ("FLOW_TABLE", "base_flow_table"),
    ("BLOCK_POOL", "base_block_pool"),
    ("LINK_TABLE", "base_link_table"),
    ("BLOCK_STACK", "base_block_stack"),
    ("SEG_ARRAY", "base_seg_array"),
    ("SEG_STACK", "base_seg_stack"),
    ("HANDLE_STACK", "base_handle_stack"),
    ("CONTEXT", "base_context"),
    ("FRAG", "base_frag"),
    ("NODE_STACK", "base_node_stack"),
]

KEYS = [
    ("HASH_KEY1", 0x0100, 6, "hash_key1"),
    ("HASH_KEY2", 0x0120, 6, "hash_key2"),
    ("INDEX_KEY", 0x0140, 6, "hash_key_index"),
    ("DIGEST_KEY", 0x0160, 12, "digest_key"),
]

CTRL = 0x0004
INT_MASK = 0x0014
EVENT_THRESHOLD = 0x0614
POLICY_TABLE = 0x0400
POLICY_STRIDE = 0x20
POLICY_ENTRIES = 16
EVENT_POP = 0x0600
STATS_BASE = 0x1000


def in_range(low, high, shift=0, width=32):
    def check(value):
        field = (value >> shift) & ((1 << width) - 1)
        return low <= field <= high
    return check


def policy_control_ok(value):
    length = value & 0xFF
    return length <= (128 if (value >> 30) & 1 else 32)


class Register:
    __slots__ = ("address", "name", "kind", "mask", "reset", "check")

    def __init__(self, address, name, kind, mask=0, reset=0, check=None):
        self.address = address
        self.name = name
        self.kind = kind
        self.mask = mask
        self.reset = reset
        self.check = check


def _register_map():
    registers = [
        Register(0x0000, "ID", RO, 0, 0x43520100),
        Register(0x0004, "CTRL", RW, 0x3),
        Register(0x0008, "STATUS", RO),
        Register(0x000C, "SCAN", RW, 0x7F01, 0x4000, in_range(1, 64, 8, 7)),
        Register(0x0010, "INT_STATUS", RO),
        Register(0x0014, "INT_MASK", RW, 0xF, 0xF),
        Register(0x0018, "INT_CLEAR", WO, 0xF),
        Register(0x0040, "TABLE_SIZE", RWS, 0x1F, 10, in_range(10, 20)),
        Register(0x0044, "SEG_ARRAYS", RWS, 0x1F, 10, in_range(4, 18)),
        Register(0x0048, "POOL_BLOCKS", RWS, 0xFFFFFF, 4096, in_range(256, 1 << 23)),
        Register(0x004C, "HANDLE_COUNT", RWS, 0x7FFFFF, 4096, in_range(64, 1 << 22)),
        Register(0x0050, "NODE_COUNT", RWS, 0x3FFFFF, 4096, in_range(64, 1 << 21)),
    ]
    for index, (region, _) in enumerate(REGIONS):
        base = 0x0080 + 8 * index
        registers.append(Register(base, f"{region}_BASE_LO", RWS, 0xFFFFF000))
        registers.append(Register(base + 4, f"{region}_BASE_HI", RWS, 0xFF))
    for name, base, words, _ in KEYS:
        for word in range(words):
            registers.append(Register(base + 4 * word, f"{name}[{word}]", RWS, MASK32))

    registers += [
        Register(0x0200, "TICK_CYCLES", RW, MASK32, 384000),
        Register(0x0204, "IDLE_TIMEOUT", RW, 0x7FFFFF, 300000),
        Register(0x0208, "HALF_OPEN_TIMEOUT", RW, 0x7FFFFF, 30000),
        Register(0x020C, "CLOSE_TIMEOUT", RW, 0x7FFFFF, 10000),
        Register(0x0210, "FRAG_TIMEOUT", RW, 0x7FFFFF, 30000),
        Register(0x0214, "SWEEP_INTERVAL", RW, 0xFFFF, 256),
        Register(0x0218, "EMIT_QUANTUM", RW, 0xFFFF, 1024, in_range(64, 0xFFFF)),
        Register(0x021C, "DIR_QUOTA", RW, 0xFFFFFF, 512, in_range(1, 961)),
        Register(0x0220, "LOW_WATERMARK", RW, 0xFFFFFF, 256),
        Register(0x0224, "HIGH_WATERMARK", RW, 0xFFFFFF, 512),
        Register(0x0300, "POLICY_DEFAULT", RW, 0x1),
    ]
    for entry in range(POLICY_ENTRIES):
        base = POLICY_TABLE + POLICY_STRIDE * entry
        for word in range(4):
            registers.append(Register(base + 4 * word, f"POLICY[{entry}].PREFIX{word}", RW, MASK32))
        registers.append(Register(base + 0x10, f"POLICY[{entry}].CONTROL", RW, 0xC00001FF, 0,
                                  policy_control_ok))
        # reserved words of an entry answer like a read-only zero
        for word in range(3):
            registers.append(Register(base + 0x14 + 4 * word,
                                      f"POLICY[{entry}].RESERVED{word}", RO))

    registers += [
        Register(0x0600, "EVENT_POP", RC),
        Register(0x0604, "EVENT_SEQ", RO),
        Register(0x0608, "EVENT_FLOW", RO),
        Register(0x060C, "EVENT_INFO", RO),
        Register(0x0610, "EVENT_COUNT", RO),
        Register(0x0614, "EVENT_THRESHOLD", RW, 0xFF),
    ]
    for index in range(STATS):
        if index in COUNTERS or index in GAUGES:
            address = STATS_BASE + 8 * index
            registers.append(Register(address, f"STAT[{index}].LO", RO))
            registers.append(Register(address + 4, f"STAT[{index}].HI", RO))
    return {register.address: register for register in registers}


REGISTERS = _register_map()
BY_NAME = {register.name: register for register in REGISTERS.values()}


def lookup(address):
    return REGISTERS.get(address & 0xFFFC)


def strobe_merge(old, data, strobe):
    mask = 0
    for lane in range(4):
        if (strobe >> lane) & 1:
            mask |= 0xFF << (8 * lane)
    return (old & ~mask) | (data & mask)


class CsrModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.values = {address: register.reset for address, register in REGISTERS.items()
                       if register.kind in (RW, RWS)}
        self.locked = False
        self.sticky = 0
        self.irq = 0
        self.status = status_t.zero()
        self.status_previous = self.status
        self._status_word = 0
        self.queue = deque()
        self.event_stage = []
        self.lost_stage = 0
        self.popped = (0, 0, 0)
        self.counts = [0] * STATS
        self.increment_stage = []
        self.shadow = 0
        self.clear = 0
        self.cfg_version = 0
        self._cfg_word = None

    # software view

    def register_value(self, name):
        return self.values[BY_NAME[name].address]

    def status_word(self):
        ready = self.values[CTRL] & 1 and self.status["table_ready"]
        clearing = self.locked and not self.status["table_ready"]
        return (bool(ready) | bool(clearing) << 1 | self.locked << 2
                | bool(self.status["pressure"]) << 3)

    def int_status(self):
        level = INT_EVENT if len(self.queue) > self.values[EVENT_THRESHOLD] else 0
        return self.sticky | level

    def write(self, address, data, strobe=0xF):
        """Performs one write and returns True for OKAY."""
        register = lookup(address)
        if register is None or register.kind in (RO, RC):
            return False
        if register.kind == WO:
            self.clear = strobe_merge(0, data, strobe) & register.mask
            return True
        if register.kind == RWS and self.locked:
            return False
        merged = strobe_merge(self.values[register.address], data, strobe) & register.mask
        if register.check is not None and not register.check(merged):
            return False
        if merged != self.values[register.address]:
            self.values[register.address] = merged
            self.cfg_version += 1
            self._cfg_word = None
        if register.name == "CTRL" and merged & 1:
            self.locked = True
        return True

    def read(self, address):
        """Performs one read and returns (data, okay)."""
        register = lookup(address)
        if register is None:
            return 0, False
        if register.kind in (RW, RWS):
            return self.values[register.address], True
        name = register.name
        if name == "ID":
            return register.reset, True
        if name == "STATUS":
            return self.status_word(), True
        if name == "INT_STATUS":
            return self.int_status(), True
        if name == "EVENT_POP":
            return self._pop(), True
        if name == "EVENT_SEQ":
            return self.popped[0], True
        if name == "EVENT_FLOW":
            return self.popped[1], True
        if name == "EVENT_INFO":
            return self.popped[2], True
        if name == "EVENT_COUNT":
            return len(self.queue), True
        if name.startswith("STAT["):
            index = (register.address - STATS_BASE) >> 3
            if register.address & 4:
                return self.shadow, True
            if index in GAUGES:
                self.shadow = 0
                return self.status[GAUGES[index]], True
            self.shadow = self.counts[index] >> 32
            return self.counts[index] & MASK32, True
        return 0, True

    def _pop(self):
        if not self.queue:
            self.popped = (0, 0, 0)
            return 0
        event = layout.event_t.unpack(self.queue.popleft())
        flow = event["flow_id"]
        self.popped = (
            event["seq"],
            flow["gen"] << 22 | flow["handle"],
            event["kind"] << 27 | event["dir"] << 26 | event["detail"],
        )
        return 1 << 31 | len(self.queue)

    # one clock cycle

    def step(self, status=None, events=(), increments=(), write=None, read=None):
        """One cycle: packed status_t, packed event_t list in source order, (index, amount)
        pairs, and the write (address, data, strobe) and read address performed in it."""
        irq_next = 1 if self.int_status() & ~self.values[INT_MASK] & 0xF else 0
        sticky_set = 0

        self.clear = 0
        write_okay = None
        if write is not None:
            write_okay = self.write(*write)
        read_result = None
        if read is not None:
            read_result = self.read(read)

        # event acceptance, a pop above has already made room
        space = EVENT_DEPTH - len(self.queue)
        accepted = self.event_stage[:space]
        self.queue.extend(accepted)
        lost = len(self.event_stage) - len(accepted)
        if self.lost_stage:
            sticky_set |= INT_OVERFLOW
        overflow_increment = self.lost_stage
        self.lost_stage = lost
        self.event_stage = list(events)

        # counters see an increment two cycles after it is presented
        for index, amount in self.increment_stage:
            self.counts[index] = (self.counts[index] + amount) & MASK64
        self.increment_stage = [(index, amount) for index, amount in increments
                                if index in COUNTERS and index != STAT_EVENT_OVERFLOWS and amount]
        if overflow_increment:
            self.increment_stage.append((STAT_EVENT_OVERFLOWS, overflow_increment))

        # status edges
        if self.status["pressure"] and not self.status_previous["pressure"]:
            sticky_set |= INT_PRESSURE
        if self.status["table_ready"] and not self.status_previous["table_ready"]:
            sticky_set |= INT_READY
        self.status_previous = self.status
        if status is not None and status != self._status_word:
            self._status_word = status
            self.status = status_t.unpack(status)

        self.sticky = (self.sticky & ~self.clear & INT_STICKY) | sticky_set
        self.irq = irq_next
        return write_okay, read_result

    # configuration output

    def cfg_fields(self):
        value = self.register_value
        fields = {
            "enable": value("CTRL") & 1,
            "midstream_pickup": value("CTRL") >> 1 & 1,
            "replay_mode": value("SCAN") & 1,
            "replay_length": value("SCAN") >> 8 & 0x7F,
            "bucket_log2": value("TABLE_SIZE"),
            "seg_array_log2": value("SEG_ARRAYS"),
            "pool_blocks": value("POOL_BLOCKS"),
            "node_count": value("NODE_COUNT"),
            "handle_count": value("HANDLE_COUNT"),
            "tick_cycles": value("TICK_CYCLES"),
            "idle_timeout": value("IDLE_TIMEOUT"),
            "half_open_timeout": value("HALF_OPEN_TIMEOUT"),
            "close_timeout": value("CLOSE_TIMEOUT"),
            "frag_timeout": value("FRAG_TIMEOUT"),
            "dir_quota_blocks": value("DIR_QUOTA"),
            "low_watermark": value("LOW_WATERMARK"),
            "high_watermark": value("HIGH_WATERMARK"),
            "sweep_interval": value("SWEEP_INTERVAL"),
            "quantum_bytes": value("EMIT_QUANTUM"),
            "default_policy": value("POLICY_DEFAULT") & 1,
            "event_threshold": value("EVENT_THRESHOLD"),
        }
        for region, field in REGIONS:
            fields[field] = value(f"{region}_BASE_HI") << 32 | value(f"{region}_BASE_LO")
        for name, base, words, field in KEYS:
            key = 0
            for word in reversed(range(words)):
                key = key << 32 | self.values[base + 4 * word]
            fields[field] = key
        table = []
        for entry in range(POLICY_ENTRIES):
            base = POLICY_TABLE + POLICY_STRIDE * entry
            prefix = 0
            for word in reversed(range(4)):
                prefix = prefix << 32 | self.values[base + 4 * word]
            control = self.values[base + 0x10]
            table.append({
                "valid": control >> 31 & 1,
                "is_ipv6": control >> 30 & 1,
                "prefix": prefix,
                "prefix_len": control & 0xFF,
                "policy": control >> 8 & 1,
            })
        fields["policy_table"] = table
        return fields

    def cfg_word(self):
        if self._cfg_word is None:
            self._cfg_word = layout.cfg_t.pack(self.cfg_fields())
        return self._cfg_word
