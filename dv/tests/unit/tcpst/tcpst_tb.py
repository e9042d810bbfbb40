import os
import random
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from cro_model import layout as L
import tcpst_cases

CLOCK_PS = 2604
MAX_LATENCY = 6
REPORT_LIMIT = 12


class TcpstBench:
    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.rng = random.Random(name)
        self.pending = deque()
        self.cycle = 0
        self.latencies = set()
        self.failures = []
        self.checked = 0
        self.skipped = 0
        self.set_apart = None
        self.apart = 0
        self.apart_failures = []
        self.cfg = None
        self.in_reset = False

    def idle(self):
        self.dut.in_valid.value = 0
        self.dut.in_data.value = 0

    def set_cfg(self, cfg):
        if cfg != self.cfg:
            self.dut.cfg.value = L.cfg_t.pack(cfg)
            self.cfg = cfg

    async def tick(self, step=None):
        dut = self.dut
        if step is not None:
            dut.in_valid.value = 1
            dut.in_data.value = L.tcpst_in_t.pack(step.tcpst_in)
        else:
            dut.in_valid.value = int(self.rng.random() < 0.5) if self.in_reset else 0
            dut.in_data.value = self.rng.getrandbits(L.tcpst_in_t.width) if self.in_reset else 0
        await ReadOnly()
        self.sample()
        await RisingEdge(dut.clk)
        if step is not None and not self.in_reset:
            self.pending.append((self.cycle, step))
        self.cycle += 1

    def sample(self):
        if not int(self.dut.out_valid.value):
            return
        if self.in_reset:
            self.failures.append(f"cycle {self.cycle}: out_valid during reset")
            return
        if not self.pending:
            self.failures.append(f"cycle {self.cycle}: out_valid with no request outstanding")
            return
        start, step = self.pending.popleft()
        self.latencies.add(self.cycle - start)
        seen = L.tcpst_out_t.unpack(int(self.dut.out_data.value))
        if step.expected.ambiguous:
            self.skipped += 1
            return
        errors = step.expected.mismatches(seen)
        if self.set_apart is not None and self.set_apart(step):
            self.apart += 1
            if errors:
                self.apart_failures.append(describe(step, errors))
            return
        self.checked += 1
        if errors:
            self.failures.append(describe(step, errors))

    async def run(self, steps, gap_rate=0.0, drain=True):
        for step in steps:
            if step.cfg != self.cfg:
                await self.drain()
                self.set_cfg(step.cfg)
            while self.rng.random() < gap_rate:
                await self.tick()
            await self.tick(step)
        if drain:
            await self.drain()

    async def drain(self):
        for _ in range(MAX_LATENCY + 2):
            await self.tick()
        if self.pending:
            self.failures.append(f"{len(self.pending)} requests never answered")
            self.pending.clear()

    async def reset(self, length):
        self.in_reset = True
        self.dut.rst_n.value = 0

        # outputs in the cycle reset is raised still belong to earlier requests
        await ReadOnly()
        self.in_reset = False
        self.sample()
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        self.in_reset = True
        for _ in range(length):
            await self.tick()
        self.pending.clear()
        self.dut.rst_n.value = 1
        self.in_reset = False

    def finish(self):
        path = Path(os.environ.get("CRO_BUILD", ".")) / f"tcpst_{self.name}_failures.txt"
        path.unlink(missing_ok=True)
        if self.failures:
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text("\n\n".join(self.failures) + "\n")
        self.dut._log.info("%s: %d checked, %d skipped as open in the rules, latencies %s",
                           self.name, self.checked, self.skipped, sorted(self.latencies))
        if self.set_apart is not None:
            self.dut._log.info("%s: %d steps set apart, %d of them differ from the model",
                               self.name, self.apart, len(self.apart_failures))
            for text in self.apart_failures:
                self.dut._log.info("set apart: %s", text)
        assert len(self.latencies) <= 1, f"latency not fixed: {sorted(self.latencies)}"
        assert all(0 < latency <= MAX_LATENCY for latency in self.latencies), \
            f"latency {sorted(self.latencies)} out of range"
        assert not self.failures, (f"{len(self.failures)} mismatches, first ones:\n"
                                   + "\n\n".join(self.failures[:REPORT_LIMIT]))


def recreating_datagram(step):
    # internal rule 5: a datagram whose lookup deletes the flow and creates it again
    out = step.expected.out
    return (step.tcpst_in["req"]["source"] == L.SOURCE_FRAG and out["delete_flow"]
            and out["recreate"])


def describe(step, errors):
    tcpst_in = step.tcpst_in
    desc = tcpst_in["req"]["desc"]
    flags = "".join(letter for letter, name in tcpst_cases.FLAG_BITS.items()
                    if desc["flags"][name])
    fields = tcpst_in["record"]["fields"]
    states = (fields["dir0"]["state"], fields["dir1"]["state"])
    text = (f"{step.label}: source {tcpst_in['req']['source']} lookup {tcpst_in['lookup']} "
            f"now {tcpst_in['now']} flags {flags or '-'} seq {desc['seq']:#x} "
            f"len {desc['payload_len']} dir {desc['dir']} port {desc['port']} "
            f"states {states} initiator {fields['initiator']} "
            f"next {fields['dir0']['next_seq']:#x}/{fields['dir1']['next_seq']:#x} "
            f"last_seen {fields['last_seen']}")
    return text + "\n  " + "\n  ".join(errors)


async def start(dut, name):
    Clock(dut.clk, CLOCK_PS, unit="ps").start()
    bench = TcpstBench(dut, name)
    bench.idle()
    bench.set_cfg(tcpst_cases.make_cfg())
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    return bench


@cocotb.test()
async def directed_scenarios(dut):
    bench = await start(dut, "directed")
    for scenario in tcpst_cases.SCENARIOS:
        await bench.run(scenario().steps, gap_rate=0.2)
    bench.finish()


@cocotb.test()
async def reset_in_traffic(dut):
    bench = await start(dut, "reset")
    steps = tcpst_cases.random_stream(600, seed=32).steps
    await bench.run(steps[:200], drain=False)
    await bench.reset(4)

    # a request in the first cycle after reset
    bench.set_cfg(steps[200].cfg)
    await bench.run(steps[200:400], drain=False)
    await bench.tick(steps[400])
    await bench.reset(1)
    await bench.run(steps[401:])
    bench.finish()


async def run_random_stream(dut, name, set_apart):
    # both variants draw their idle cycles from the bench seeded by "random"
    bench = await start(dut, "random")
    bench.name = name
    bench.set_apart = set_apart
    stream = tcpst_cases.random_stream(6000, seed=31)
    quiet_fins, other_binds = tcpst_cases.lane_rule_counts(stream)
    dut._log.info("lane-less fins %d, lanes bound outside in-order data %d", quiet_fins,
                  other_binds)
    assert quiet_fins > 0 and other_binds > 0
    await bench.run(stream.steps, gap_rate=0.05)
    assert bench.checked > 5000
    bench.finish()


# the stream without a check of the rule-5 datagrams, which random_stream_strict keeps
@cocotb.test()
async def random_stream(dut):
    await run_random_stream(dut, "random", recreating_datagram)


@cocotb.test()
async def random_stream_strict(dut):
    await run_random_stream(dut, "random_strict", None)
