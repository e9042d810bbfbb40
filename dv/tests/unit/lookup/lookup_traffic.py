import random

from cro_model import layout as L
from cro_model.lookup_model import Hasher, key_dict

MASK32 = 0xFFFFFFFF
HASH_FIRST, HASH_SECOND, HASH_INDEX = range(3)


def make_cfg(seed, bucket_log2=10, handle_count=4096, midstream_pickup=0, replay_mode=0,
             same_bucket_keys=False):
    rng = random.Random(seed)
    cfg = L.cfg_t.zero()
    cfg.update(
        enable=1,
        midstream_pickup=midstream_pickup,
        replay_mode=replay_mode,
        replay_length=16,
        bucket_log2=bucket_log2,
        seg_array_log2=10,
        pool_blocks=4096,
        node_count=1024,
        handle_count=handle_count,
        base_flow_table=0x01_0000_0000,
        base_block_pool=0x02_0000_0000,
        base_link_table=0x03_0000_0000,
        base_node_stack=0x03_8000_0000,
        base_block_stack=0x04_0000_0000,
        base_seg_array=0x05_0000_0000,
        base_seg_stack=0x06_0000_0000,
        base_handle_stack=0x07_0000_0000,
        base_context=0x08_0000_0000,
        base_frag=0x09_0000_0000,
        hash_key1=rng.getrandbits(L.HASH_KEY_W),
        hash_key2=rng.getrandbits(L.HASH_KEY_W),
        hash_key_index=rng.getrandbits(L.HASH_KEY_W),
        digest_key=rng.getrandbits(L.DIGEST_KEY_W),
        tick_cycles=1000,
        idle_timeout=5000,
        half_open_timeout=300,
        close_timeout=100,
        frag_timeout=1000,
        dir_quota_blocks=256,
        low_watermark=64,
        high_watermark=128,
        sweep_interval=64,
        quantum_bytes=4096,
        default_policy=L.POLICY_FIRST_WINS,
        event_threshold=1,
    )
    if same_bucket_keys:
        cfg["hash_key2"] = cfg["hash_key1"]
    return cfg


class KeySolver:
    """Flow keys with chosen hash bits, by linear algebra over GF(2) on the low key bits."""

    def __init__(self, cfg, free_bits=96):
        self.hasher = Hasher(cfg)
        self.free_bits = free_bits
        self.columns = [self.hasher.raw(1 << bit) for bit in range(free_bits)]

    @staticmethod
    def _pick(raw, wanted):
        value = 0
        shift = 0
        for which, bits in wanted:
            value |= (raw[which] & ((1 << bits) - 1)) << shift
            shift += bits
        return value

    def solve(self, base, wanted, targets, count, rng):
        """Up to count keys near base whose hash bits in wanted equal targets."""
        rows = []
        for bit, column in enumerate(self.columns):
            rows.append((self._pick(column, wanted), 1 << bit))
        goal = self._pick(targets, wanted) ^ self._pick(self.hasher.raw(base), wanted)

        # reduce to a basis of the image, keeping which key bits make each vector
        pivots = {}
        kernel = []
        for vector, combo in rows:
            while vector:
                top = vector.bit_length() - 1
                if top not in pivots:
                    pivots[top] = (vector, combo)
                    break
                pivot_vector, pivot_combo = pivots[top]
                vector ^= pivot_vector
                combo ^= pivot_combo
            if not vector:
                kernel.append(combo)

        particular = 0
        remainder = goal
        while remainder:
            top = remainder.bit_length() - 1
            if top not in pivots:
                return []
            vector, combo = pivots[top]
            remainder ^= vector
            particular ^= combo

        found = []
        seen = set()
        attempts = 0
        while len(found) < count and attempts < count * 20:
            attempts += 1
            offset = particular
            for combo in kernel:
                if rng.random() < 0.5:
                    offset ^= combo
            key = base ^ offset
            if key in seen:
                continue
            seen.add(key)
            found.append(key)
        return found

    def same_buckets(self, base, count, rng, same_set=False):
        bits = self.hasher.mask.bit_length()
        wanted = [(HASH_FIRST, bits), (HASH_SECOND, bits)]
        if same_set:
            wanted.append((HASH_INDEX, L.FCACHE_SET_W))
        raw = self.hasher.raw(base)
        keys = [base] + [key for key in self.solve(base, wanted, raw, count * 2, rng)
                         if key != base]
        return keys[:count]

    def with_buckets(self, base, bucket1, bucket2, rng, count=1, index=None):
        bits = self.hasher.mask.bit_length()
        wanted = [(HASH_FIRST, bits), (HASH_SECOND, bits)]
        targets = [bucket1, bucket2, 0]
        if index is not None:
            wanted.append((HASH_INDEX, L.FCACHE_SET_W))
            targets[2] = index
        return self.solve(base, wanted, tuple(targets), count, rng)

    def in_set(self, base, index, rng, count=1):
        return self.solve(base, [(HASH_INDEX, L.FCACHE_SET_W)], (0, 0, index), count, rng)


def random_key(rng, ipv6=None):
    if ipv6 is None:
        ipv6 = rng.random() < 0.3
    if ipv6:
        pair = rng.getrandbits(128)
    else:
        pair = (rng.getrandbits(32) << 32) | rng.getrandbits(32)
    return L.flow_key_t.pack({"is_ipv6": int(ipv6), "addr_pair": pair,
                              "port_a": rng.randrange(1, 65536),
                              "port_b": rng.randrange(1, 65536)})


def flags(text):
    names = {"S": "syn", "A": "ack", "F": "fin", "R": "rst", "P": "psh"}
    value = L.tcp_flags_t.zero()
    for letter in text:
        value[names[letter]] = 1
    return value


class Connection:
    """One TCP connection seen at the two ports; side 0 is the client."""

    def __init__(self, key, rng, client_dir=None, ports=(0, 1), wscale=(7, 7), ts=True):
        self.key = key
        self.rng = rng
        self.client_dir = rng.randrange(2) if client_dir is None else client_dir
        self.ports = ports
        self.isn = [rng.getrandbits(32), rng.getrandbits(32)]
        self.sent = [0, 0]
        self.wscale = wscale
        self.ts = ts
        self.clock = [rng.getrandbits(31), rng.getrandbits(31)]

    def desc(self, side, flag_text, offset=None, length=0, seq=None, ack=None, window=2000,
             ts_value=None, port=None):
        desc = L.desc_t.zero()
        flag_set = flags(flag_text)
        if seq is None:
            if offset is None:
                offset = self.sent[side]
            seq = (self.isn[side] + 1 + offset) & MASK32
            if flag_set["syn"]:
                seq = self.isn[side]
        if ack is None:
            ack = (self.isn[side ^ 1] + 1 + self.sent[side ^ 1]) & MASK32
        self.clock[side] += 1
        desc.update(port=self.ports[side] if port is None else port,
                    key=key_dict(self.key),
                    dir=self.client_dir ^ side,
                    seq=seq,
                    ack=ack if flag_set["ack"] else 0,
                    flags=flag_set,
                    window=window,
                    payload_len=length,
                    payload_start=54)
        if flag_set["syn"] and self.wscale[side] is not None:
            desc["wscale_present"] = 1
            desc["wscale"] = self.wscale[side]
        if self.ts:
            desc["ts_present"] = 1
            desc["ts_value"] = (self.clock[side] if ts_value is None else ts_value) & MASK32
        return desc

    def handshake(self):
        return [self.desc(0, "S"), self.desc(1, "SA"), self.desc(0, "A")]

    def data(self, side, length):
        desc = self.desc(side, "AP", length=length)
        self.sent[side] += length
        return desc

    def fin(self, side):
        desc = self.desc(side, "AF")
        self.sent[side] += 1
        return desc

    def script(self, packets, rng):
        """Handshake, data both ways with some disorder, then a close or a reset."""
        steps = self.handshake()
        for _ in range(packets):
            side = rng.randrange(2)
            roll = rng.random()
            length = rng.choice((1, 40, 200, 536, 1460))
            if roll < 0.7:
                steps.append(self.data(side, length))
            elif roll < 0.8:
                # out of order: skip ahead, then come back
                ahead = self.desc(side, "AP", offset=self.sent[side] + 100, length=length)
                steps.append(ahead)
            elif roll < 0.88:
                back = max(0, self.sent[side] - rng.randrange(1, 300))
                steps.append(self.desc(side, "AP", offset=back, length=length))
            elif roll < 0.94:
                steps.append(self.desc(side, "A"))
            elif roll < 0.97:
                steps.append(self.desc(side, "AP", offset=self.sent[side] + 3_000_000_000,
                                       length=length))
            else:
                steps.append(self.desc(side, "AP", length=length,
                                       ts_value=self.clock[side] - 100000))
        ending = rng.random()
        if ending < 0.4:
            steps += [self.fin(0), self.fin(1), self.desc(0, "A")]
        elif ending < 0.6:
            steps.append(self.desc(rng.randrange(2), "R", window=0))
        return steps


def stranger(rng, port):
    """A data packet of a connection the table has never seen."""
    connection = Connection(random_key(rng), rng, ports=(port, port))
    return connection.desc(0, "AP", length=100)
