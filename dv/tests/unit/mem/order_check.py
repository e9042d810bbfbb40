from collections import deque

from cro_model.dram import LINE_BYTES

ORDER_FAILURE = "AR presented while an overlapping write waits for its B"
NAMES = ("awid awaddr awlen awvalid awready bid bvalid bready "
         "arid araddr arlen arvalid arready").split()


class ReadAfterWriteCheck:

    def __init__(self, dut, prefix):
        self.name = prefix.rstrip("_")
        self.sig = {name: getattr(dut, prefix + name) for name in NAMES}
        self.errors = []
        self.violations = 0
        self.reset()

    def reset(self):
        self.pending = {}
        self.presented = None
        self.reported = False

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"{self.name}: {text}")

    def open_writes(self, ident):
        return len(self.pending.get(ident, ()))

    def sample(self, cycle):
        sig = self.sig

        # an AW and an AR of one cycle have no AXI order, so the AW counts as the earlier
        if int(sig["awvalid"].value) and int(sig["awready"].value):
            ident = int(sig["awid"].value)
            addr = int(sig["awaddr"].value)
            end = addr + LINE_BYTES * (int(sig["awlen"].value) + 1)
            self.pending.setdefault(ident, deque()).append((addr, end, cycle))

        if int(sig["arvalid"].value):
            if self.presented is None:
                self.presented = cycle
                self.reported = False
            if not self.reported:
                self._check_read(cycle)
            if int(sig["arready"].value):
                self.presented = None
        else:
            self.presented = None

        # the B of a cycle still leaves its write open for an AR of that cycle
        if int(sig["bvalid"].value) and int(sig["bready"].value):
            ident = int(sig["bid"].value)
            writes = self.pending.get(ident)
            if writes:
                writes.popleft()
            else:
                self.error(f"cycle {cycle}: B of ID {ident:#x} with no write open")

    def _check_read(self, cycle):
        sig = self.sig
        ident = int(sig["arid"].value)
        addr = int(sig["araddr"].value)
        beats = int(sig["arlen"].value) + 1
        end = addr + LINE_BYTES * beats
        for write_id, writes in self.pending.items():
            for write_addr, write_end, aw_cycle in writes:
                if write_addr < end and addr < write_end:
                    self.violations += 1
                    self.reported = True
                    self.error(f"cycle {cycle}: AR {addr:#x} ({beats} beats, ID {ident}, "
                               f"presented from cycle {self.presented}) overlaps the write "
                               f"{write_addr:#x} ({(write_end - write_addr) // LINE_BYTES} "
                               f"beats, ID {write_id:#x}, AW in cycle {aw_cycle}), whose B "
                               f"has not come")
                    return
