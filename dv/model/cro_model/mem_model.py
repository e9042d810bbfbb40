from collections import deque

from .dram import LINE_BYTES, Memory, initial_line, port_of, strobe_mask

CLIENTS = 13
AGE_LIMIT = 64
READ_IDS = 128
WRITE_BEATS = 32
ACK_ENTRIES = 16
COALESCE_WAIT = 2

CLIENT_FCACHE = 0
CLIENT_TABLE = 1
CLIENT_CONTEXT = 2
CLIENT_DRAIN0 = 3
CLIENT_DRAIN1 = 4
CLIENT_SEG = 5
CLIENT_STORE0 = 6
CLIENT_STORE1 = 7
CLIENT_FRAG = 8
CLIENT_BLOCK_STACK = 9
CLIENT_SEG_STACK = 10
CLIENT_HANDLE_STACK = 11
CLIENT_SWEEP = 12


def block_of(addr):
    return (addr >> 8) & 0xFFFFFFFF


def write_id(addr):
    block = block_of(addr)
    fold = ((block >> 1) ^ (block >> 8) ^ (block >> 15) ^ (block >> 22)) & 0x7F
    fold ^= (block >> 29) & 0x7
    return 0x80 | fold


def byte_of(value, index):
    return (value >> (8 * index)) & 0xFF


class Arbiter:

    def __init__(self, count=CLIENTS, age_limit=AGE_LIMIT):
        self.age = [0] * count
        self.age_limit = age_limit

    def grant(self, requesting, blocked=False):
        if blocked or not requesting:
            self.age = [0] * len(self.age)
            return None
        aged = [client for client in sorted(requesting) if self.age[client] >= self.age_limit]
        winner = aged[0] if aged else min(requesting)
        for client in range(len(self.age)):
            if client == winner or client not in requesting:
                self.age[client] = 0
            else:
                self.age[client] += 1
        return winner


class MemModel:

    def __init__(self, history_cycles=20000):
        self.image = Memory()
        self.history = {}
        self.history_cycles = history_cycles

    def write(self, cycle, addr, data, strb):
        line = addr >> 6
        mask = strobe_mask(strb)
        self.image.write(addr, data, strb)
        record = self.history.setdefault(line, deque())
        record.append((cycle, data, mask))
        while record and record[0][0] < cycle - self.history_cycles:
            record.popleft()

    def read(self, addr, beats):
        return [self.image.line(addr + LINE_BYTES * beat) for beat in range(beats)]

    def later_writes(self, line, after):
        return [entry for entry in self.history.get(line, ()) if entry[0] > after]

    def read_allowed(self, addr, accepted, expected, seen):
        # a later write to the same bytes may already show (read, then write: order free)
        if seen == expected:
            return True
        later = self.later_writes(addr >> 6, accepted)
        differ = seen ^ expected
        for index in range(LINE_BYTES):
            if not byte_of(differ, index):
                continue
            value = byte_of(seen, index)
            if not any(mask >> (8 * index) & 1 and byte_of(data, index) == value
                       for _, data, mask in later):
                return False
        return True

    def completion_allowed(self, cycle, addr, data, strb, held):
        # the completed beat's bytes, or those of a write accepted after it
        mask = strobe_mask(strb)
        if (held ^ data) & mask == 0:
            return True
        later = self.later_writes(addr >> 6, cycle)
        differ = (held ^ data) & mask
        for index in range(LINE_BYTES):
            if not byte_of(differ, index):
                continue
            value = byte_of(held, index)
            if not any(entry_mask >> (8 * index) & 1 and byte_of(entry_data, index) == value
                       for _, entry_data, entry_mask in later):
                return False
        return True

    def adopt_after_reset(self, memory):
        # writes in flight at a reset may or may not have landed, so DRAM becomes the reference
        # once every byte it holds is one that some write gave it
        wrong = []
        for line in set(self.image.lines) | set(memory.lines):
            mine = self.image.line(line << 6)
            theirs = memory.line(line << 6)
            if mine == theirs:
                continue
            history = self.history.get(line, ())
            base = initial_line(line)
            differ = mine ^ theirs
            for index in range(LINE_BYTES):
                if not byte_of(differ, index):
                    continue
                value = byte_of(theirs, index)
                if byte_of(base, index) == value:
                    continue
                if not any(mask >> (8 * index) & 1 and byte_of(data, index) == value
                           for _, data, mask in history):
                    wrong.append(line << 6)
                    break
            self.image.lines[line] = theirs
        return wrong

    def compare(self, memory):
        wrong = []
        for line in set(self.image.lines) | set(memory.lines):
            if self.image.line(line << 6) != memory.line(line << 6):
                wrong.append(line << 6)
        return sorted(wrong)


__all__ = ["Arbiter", "MemModel", "block_of", "port_of", "write_id", "CLIENTS", "AGE_LIMIT"]
