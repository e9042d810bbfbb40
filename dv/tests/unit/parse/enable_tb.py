import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import parse_frames as F
from parse_tb import BEAT_BYTES, ParseBench, random_frame

HEADER_BYTES = 54
OFF_CYCLES = (1, 1, 2, 3, 5, 12, 40, 150)
ON_CYCLES = (1, 2, 4, 9, 20, 60)
TRIGGERS = ("now", "first beat", "long frame", "last beat")
SITUATIONS = ("idle", "first beat", "inside a frame", "last beat")
LONG_FRAME_BEATS = 20


def beats_of(data):
    return -(-len(data) // BEAT_BYTES)


class EnableWatch:
    def __init__(self, bench):
        self.bench = bench
        self.rng = random.Random(bench.name + " enable")
        self.enable = bench.cfg["enable"]
        self.next_enable = self.enable
        self.toggling = False
        self.first_base = 0
        self.restart()
        self.hold = 0
        self.trigger = None
        self.drops = {situation: 0 for situation in SITUATIONS}
        self.cut_short = 0
        self.paused_cycles = 0
        self.resumes = 0

    def restart(self):
        self.in_frame = False
        self.beat_index = 0
        self.current = []
        self.frames = []
        self.cycles_out_of_reset = 0
        self.first_accept = None
        self.release_at = None
        self.drop_pending = False

    def set_enable(self, value):
        self.enable = value
        self.next_enable = value
        self.bench.set_cfg({**self.bench.cfg, "enable": value})

    def expected_frames(self):
        return [packet.data for packet in self.bench.packets[self.first_base:]]

    def next_frame(self):
        index = self.first_base + len(self.frames)
        return self.bench.packets[index].data if index < len(self.bench.packets) else None

    async def run(self):
        dut = self.bench.dut
        while True:
            await RisingEdge(dut.clk)
            if self.release_at is not None and self.cycles_out_of_reset == self.release_at:
                self.next_enable = 1
            if self.next_enable != self.enable:
                self.set_enable(self.next_enable)
                self.resumes += self.enable
                self.drop_pending = not self.enable
            await ReadOnly()
            if self.bench.in_reset:
                self.restart()
                continue
            self.sample()
            self.cycles_out_of_reset += 1

    def sample(self):
        bench = self.bench
        dut = bench.dut
        tvalid = int(dut.s_rx_tvalid.value)
        tready = int(dut.s_rx_tready.value)
        tlast = int(dut.s_rx_tlast.value)

        if self.drop_pending:
            self.drop_pending = False
            self.classify_drop(tvalid, tlast)

        # pause rules
        if not self.enable and not self.in_frame:
            self.paused_cycles += 1
            if tready:
                bench.fail("s_rx_tready high between frames with cfg.enable low")
        if self.in_frame and tvalid and not tready:
            bench.fail(f"s_rx_tready low at beat {self.beat_index} of a frame already started "
                       f"(cfg.enable {self.enable})")
        if self.enable and not tready:
            bench.fail("s_rx_tready low with cfg.enable high and no ring or slot pressure")

        # frames rebuilt from the accepted beats
        if tvalid and tready:
            if self.first_accept is None:
                self.first_accept = self.cycles_out_of_reset
            if self.release_at is not None and self.cycles_out_of_reset < self.release_at:
                bench.fail(f"beat accepted {self.cycles_out_of_reset} cycles after reset with "
                           f"cfg.enable held low until cycle {self.release_at}")
            data = int(dut.s_rx_tdata.value).to_bytes(BEAT_BYTES, "little")
            count = bin(int(dut.s_rx_tkeep.value)).count("1")
            self.current.append(data[:count])
            self.beat_index += 1
            if tlast:
                self.take_frame(b"".join(self.current))
                self.current = []
                self.beat_index = 0
                self.in_frame = False
            else:
                self.in_frame = True

        if self.toggling:
            self.schedule(tvalid, tready, tlast)

    def classify_drop(self, tvalid, tlast):
        if not self.in_frame:
            situation = "first beat" if tvalid else "idle"
        elif (tvalid and tlast) or self.remaining_beats() == 1:
            situation = "last beat"
        else:
            situation = "inside a frame"
            self.cut_short += int(self.remaining_beats() >= 4)
        self.drops[situation] += 1

    def remaining_beats(self):
        data = self.next_frame()
        return 0 if data is None else beats_of(data) - self.beat_index

    def take_frame(self, data):
        wanted = self.next_frame()
        position = len(self.frames)
        self.frames.append(data)
        if wanted is None:
            self.bench.fail(f"frame {position} accepted ({len(data)} bytes) with none sent")
        elif data != wanted:
            self.bench.fail(f"frame {position} accepted as {len(data)} bytes differs from the "
                            f"{len(wanted)} bytes sent")

    # drop points, applied in the next cycle
    def schedule(self, tvalid, tready, tlast):
        rng = self.rng
        if self.hold > 0:
            self.hold -= 1
            return
        if not self.enable:
            self.next_enable = 1
            self.hold = rng.choice(ON_CYCLES)
            self.trigger = rng.choice(TRIGGERS)
            return
        accepted = tvalid and tready
        fire = False
        if self.trigger == "now":
            fire = True
        elif self.trigger == "first beat":
            fire = accepted and tlast
        elif self.trigger == "long frame":
            fire = self.in_frame and self.remaining_beats() >= 6 and self.beat_index >= 3
        elif self.trigger == "last beat":
            fire = accepted and self.in_frame and self.remaining_beats() == 1
        if fire:
            self.next_enable = 0
            self.hold = rng.choice(OFF_CYCLES)


def long_frame(rng, index):
    length = rng.choice([LONG_FRAME_BEATS * BEAT_BYTES, 4000, 9000, 9600,
                         rng.randint(1500, 9600)])
    return f"long {length}", F.frame(payload=bytes(rng.randbytes(length - HEADER_BYTES)),
                                     sport=3000 + index % 40, seq=rng.getrandbits(32))


async def start(dut, name, cfg=None):
    bench = ParseBench(dut, name, cfg)
    watch = EnableWatch(bench)
    await bench.start()
    cocotb.start_soon(watch.run())
    return bench, watch


def check_whole(bench, watch):
    wanted = watch.expected_frames()
    if len(watch.frames) != len(wanted):
        bench.fail(f"{len(watch.frames)} whole frames accepted of {len(wanted)} sent")
    if watch.current:
        bench.fail(f"a frame of {len(watch.current)} beats was left unfinished")


async def send_batch(bench, rng, count):
    for index in range(count):
        if rng.random() < 0.3:
            label, data = long_frame(rng, index)
        else:
            label, data = random_frame(rng)
        await bench.send(data, label=label)


@cocotb.test()
async def pause_test(dut):
    bench, watch = await start(dut, "enable_pause")
    rng = random.Random(11)
    bench.verdict_shuffle = True
    bench.verdict_delay = (0, 8)
    watch.toggling = True
    watch.trigger = "long frame"
    await send_batch(bench, rng, 150)
    await bench.send(F.frame(payload=bytes(rng.randbytes(12000))), label="oversize")
    await bench.wait_idle(60000)

    # gaps inside frames while the pauses go on
    bench.source.set_pause_generator(iter(lambda: rng.random() < 0.25, None))
    await send_batch(bench, rng, 50)
    await bench.wait_idle(60000)
    watch.toggling = False
    bench.source.set_pause_generator(None)
    bench.source.pause = False

    # paused on an idle bus, then frames queue up behind the pause
    watch.next_enable = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    for _ in range(20):
        label, data = random_frame(rng)
        await bench.send(data, label=label)
    for _ in range(40):
        await RisingEdge(dut.clk)
    watch.next_enable = 1
    await bench.wait_idle()

    dut._log.info("enable drops by situation %s, %d cut into long frames, %d paused cycles, "
                  "%d resumes", watch.drops, watch.cut_short, watch.paused_cycles,
                  watch.resumes)
    for situation, count in watch.drops.items():
        if count == 0:
            bench.fail(f"no enable drop landed on {situation}")
    if watch.cut_short < 5:
        bench.fail(f"only {watch.cut_short} enable drops with four or more beats of the frame "
                   "left")
    check_whole(bench, watch)
    await bench.check_statistics()
    bench.finish()


@cocotb.test()
async def held_from_reset_test(dut):
    bench, watch = await start(dut, "enable_reset", F.make_cfg(enable=0))
    rng = random.Random(12)
    for release_at in (1, 2, 17, 90):
        watch.set_enable(0)
        base = len(bench.packets)
        first = F.frame(payload=bytes(rng.randbytes(700)), sport=4000 + release_at)
        await bench.reset(5, first_frame=first)
        watch.first_base = base
        watch.release_at = release_at
        for _ in range(6):
            label, data = random_frame(rng)
            await bench.send(data, label=label)
        await bench.wait_idle()
        if watch.first_accept != release_at:
            bench.fail(f"first beat accepted {watch.first_accept} cycles after reset, "
                       f"cfg.enable raised for cycle {release_at}")
        check_whole(bench, watch)
    bench.finish()
