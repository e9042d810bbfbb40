from collections import deque

import cocotb

from seg_random_layout import TRACE
from seg_random_types import (ITEM_COMPARE, ITEM_COPY, ITEM_OVERWRITE, ITEM_WORD, ITEM_WRITE,
                              ITEMS, MASK32, decode_item, leaf_header_t, leaf_entry_t,
                              plan_head_t, root_entry_t)


class Index:
    """Root, leaf and block reads in the bench's DRAM."""

    def __init__(self, bench):
        self.bench = bench

    def word(self, node, word):
        raw = self.bench.memory.read_bytes(self.bench.link_base + 256 * node + 8 * word, 8)
        return int.from_bytes(raw, "little")

    def set_word(self, node, word, value):
        self.bench.memory.write_bytes(self.bench.link_base + 256 * node + 8 * word,
                                      value.to_bytes(8, "little"))

    def leaf(self, node):
        header = leaf_header_t.unpack(self.word(node, 0))
        entries = [leaf_entry_t.unpack(self.word(node, index))
                   for index in range(1, header["count"] + 1)]
        return header, entries

    def roots(self, root):
        count = self.word(root, 0) & 0x1F
        return [root_entry_t.unpack(self.word(root, index)) for index in range(1, count + 1)]

    def block_address(self, root, seq):
        """The DRAM address of the buffered byte with sequence number seq, or None."""
        for entry in self.roots(root):
            relative = (seq - entry["start"]) & MASK32
            if relative >= 1 << 31:
                continue
            header, entries = self.leaf(entry["leaf"])
            for block in entries:
                if block["span_offset"] <= relative < block["span_offset"] + block["bytes"]:
                    return (self.bench.pool_base + 256 * block["block"] + block["first"]
                            + relative - block["span_offset"])
        return None

    def describe(self, root):
        lines = []
        for entry in self.roots(root):
            header, entries = self.leaf(entry["leaf"])
            lines.append(f"leaf {entry['leaf']} start {entry['start']:#x} count "
                         f"{entry['count']}/{header['count']}: "
                         + ", ".join(f"{e['block']}[{e['first']}+{e['bytes']}]@{e['span_offset']}"
                                     for e in entries))
        return "; ".join(lines) or "no leaves"


class StoreEngine:
    """The store engine's side of the plan table: reads each plan, carries out its items on the
    bench's DRAM with the packet's payload and reports it issued."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.rng = bench.rng
        self.index = Index(bench)
        self.plans = deque()
        self.current = None
        self.asked_now = None
        self.asked_before = None
        self.reporting = None
        self.done = 0

    def expect(self, plan, direction, op, payload, offset, outcome, differ):
        self.plans.append({"plan": plan, "direction": direction, "payload": payload,
                           "offset": offset, "differ": differ, "policy": op["policy"],
                           "trim": outcome.trim,
                           "due": self.bench.cycle + self.rng.randint(0, 40), "items": []})

    def busy(self):
        return bool(self.plans) or self.current is not None or self.reporting is not None

    def describe(self):
        return f"{len(self.plans)} plans, current {self.current and self.current['plan']}"

    def drive(self):
        dut = self.dut
        self.asked_before = self.asked_now
        self.asked_now = None
        dut.plan_read_valid.value = 0
        dut.item_read_valid.value = 0
        if self.current is None and self.plans and self.plans[0]["due"] <= self.bench.cycle:
            self.current = self.plans.popleft()
            self.current["step"] = "head"
        plan = self.current
        if plan is not None and plan["step"] == "head":
            dut.plan_read_valid.value = 1
            dut.plan_read_plan.value = plan["plan"]
            self.asked_now = ("head", None)
            plan["step"] = "head_wait"
        elif plan is not None and plan["step"] == "items" and not self.bench.chance(0.2):
            if plan["next"] < plan["count"]:
                index = (plan["first"] + plan["next"]) % ITEMS
                dut.item_read_valid.value = 1
                dut.item_read_index.value = index
                self.asked_now = ("item", plan["next"])
                plan["next"] += 1
        dut.issued_valid.value = int(self.reporting is not None)
        if self.reporting is not None:
            dut.issued_plan.value = self.reporting

    def sample(self):
        dut = self.dut
        seen = {"issued": self.reporting is not None and int(dut.issued_ready.value)}
        if self.asked_before is not None:
            kind, number = self.asked_before
            if kind == "head":
                seen["head"] = plan_head_t.unpack(int(dut.plan_read_head.value))
            else:
                seen["item"] = (number, int(dut.item_read_data.value))
        return seen

    def apply(self, seen):
        if seen["issued"]:
            self.reporting = None
            self.done += 1
        plan = self.current
        if plan is None:
            return
        if "head" in seen:
            head = seen["head"]
            plan.update(head=head, first=head["first"], count=head["items"], next=0,
                        step="items", got=0)
            self.check_head(plan)
        if "item" in seen:
            number, word = seen["item"]
            plan["items"].append(decode_item(word))
            plan["got"] += 1
        if (plan["step"] == "items" and plan["got"] == plan["count"]
                and self.reporting is None):
            self.carry_out(plan)
            self.current = None
            self.reporting = plan["plan"]
            self.bench.stats["plans"] += 1

    def check_head(self, plan):
        bench = self.bench
        head = plan["head"]
        direction = plan["direction"]
        where = f"cycle {bench.cycle}: plan {plan['plan']} of {direction.key}"
        if head["flow_id"]["handle"] != direction.handle or head["dir"] != direction.dir:
            direction.fail(f"{where}: head names flow {head['flow_id']} dir {head['dir']}")
        start = direction.offset(head["seq"])
        if not (plan["offset"] <= start and start + head["length"]
                <= plan["offset"] + len(plan["payload"])):
            direction.fail(f"{where}: store stream {start}+{head['length']} outside the packet "
                           f"{plan['offset']}+{len(plan['payload'])}")
        if not 1 <= head["items"] <= 63:
            direction.fail(f"{where}: {head['items']} items")

    def carry_out(self, plan):
        bench = self.bench
        head = plan["head"]
        direction = plan["direction"]
        key = direction.key
        skip = direction.offset(head["seq"]) - plan["offset"]
        where = (f"cycle {bench.cycle}: plan {plan['plan']} of {key} (packet "
                 f"{plan['offset']}+{len(plan['payload'])}, stream at {plan['offset'] + skip}"
                 f"+{head['length']}, {len(plan['items'])} items)")
        stream = plan["payload"][skip:skip + head["length"]]
        memory = bench.memory

        if TRACE:
            cocotb.log.info(f"{where}: head {head} items {plan['items']}")

        # overlaps against the index as it was before the plan
        overlapped = 0
        differ = False
        writes = []
        for item in plan["items"]:
            if item["kind"] not in (ITEM_COMPARE, ITEM_OVERWRITE):
                continue
            if item["kind"] == ITEM_OVERWRITE and not plan["policy"]:
                direction.fail(f"{where}: overwrite item under first-wins")
            if item["kind"] == ITEM_COMPARE and plan["policy"]:
                direction.fail(f"{where}: compare-only item under last-wins")
            self.owned_node(item["root"], key, where, "overlap root")
            for index in range(item["bytes"]):
                seq = (item["seq"] + index) & MASK32
                addr = self.index.block_address(item["root"], seq)
                if addr is None:
                    direction.fail(f"{where}: overlap byte {direction.offset(seq)} ({seq:#x}) not "
                                   f"found under root {item['root']}: "
                                   f"{self.index.describe(item['root'])}")
                    break
                value = stream[item["src"] + index]
                if memory.read_bytes(addr, 1)[0] != value:
                    differ = True
                if item["kind"] == ITEM_OVERWRITE:
                    writes.append((addr, value))
            overlapped += item["bytes"]
        for addr, value in writes:
            memory.write_bytes(addr, bytes([value]))

        # new bytes, node words and root copies
        written = 0
        for item in plan["items"]:
            if item["kind"] == ITEM_WRITE:
                entry = item["entry"]
                if item["offset"] + item["bytes"] > 256:
                    direction.fail(f"{where}: write past the end of block {entry['block']}")
                if not (entry["first"] <= item["offset"] and item["offset"] + item["bytes"]
                        <= entry["first"] + entry["bytes"]):
                    direction.fail(f"{where}: write {item['offset']}+{item['bytes']} outside its "
                                   f"leaf entry {entry}")
                self.owned_block(entry["block"], key, where)
                self.owned_node(item["leaf"], key, where, "leaf")
                data = stream[item["src"]:item["src"] + item["bytes"]]
                memory.write_bytes(bench.pool_base + 256 * entry["block"] + item["offset"], data)
                self.index.set_word(item["leaf"], item["word"], leaf_entry_t.pack(entry))
                written += item["bytes"]
            elif item["kind"] == ITEM_WORD:
                self.owned_node(item["node"], key, where, "node")
                self.index.set_word(item["node"], item["word"], item["value"])
            elif item["kind"] == ITEM_COPY:
                self.owned_node(item["target"], key, where, "copy target")
                values = [self.index.word(item["source"], 1 + index)
                          for index in range(item["count"])]
                if item["span"]:
                    values = [leaf_entry_t.pack(dict(entry, span_offset=(entry["span_offset"]
                                                                          + item["span"])
                                                     & 0x1FFF))
                              for entry in map(leaf_entry_t.unpack, values)]
                header = self.index.word(item["source"], 0)
                for index, value in enumerate(values):
                    self.index.set_word(item["target"], item["at"] + index, value)
                if item["header"]:
                    count = (item["at"] - 1 + item["count"]) & 0x1F
                    self.index.set_word(item["target"], 0, header & ~0x1F | count)

        # the model's compare; bytes trimmed before the in-order point are neither
        covered = written + overlapped + plan["trim"]
        if covered != head["length"] and covered != len(stream):
            direction.fail(f"{where}: items cover {written} new and {overlapped} overlapped bytes "
                           f"of a {head['length']}-byte store stream")
        if plan["differ"] and not overlapped:
            direction.fail(f"{where}: no overlap item, the model overlaps "
                           f"{plan['differ'][0][2] & 0x3FFF} buffered bytes")
        elif differ != bool(plan["differ"]):
            direction.fail(f"{where}: overlapped bytes {'differ' if differ else 'agree'}, the "
                           f"model says the opposite ({plan['differ']})")
        elif differ:
            bench.stats["differ"] += 1
            expected = plan["differ"][0][2] & 0x3FFF
            if overlapped != expected:
                direction.fail(f"{where}: {overlapped} bytes compared, the model overlaps "
                               f"{expected}")

    def owned_block(self, block, key, where):
        bench = self.bench
        if block >= bench.pool_blocks:
            bench.fail(f"{where}: block {block} outside a pool of {bench.pool_blocks}")
        owner = bench.block_owner.get(block)
        if owner is None:
            bench.block_owner[block] = key
        elif owner != key:
            bench.fail(f"{where}: block {block} written while {owner} owns it")

    def owned_node(self, node, key, where, what):
        bench = self.bench
        if node >= bench.node_count:
            bench.fail(f"{where}: {what} {node} outside {bench.node_count} nodes")
        owner = bench.node_owner.get(node)
        if owner is None:
            bench.node_owner[node] = key
        elif owner != key:
            bench.fail(f"{where}: {what} {node} used while {owner} owns it")
