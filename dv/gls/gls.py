import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("CRO_BUILD", REPO / "build"))
CELLS = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms/asap7/verilog/stdcell"
MACROS = REPO / "dv/tb/macros"

CLOCK_PS = 2604
X_CYCLES = 2
RESET_CYCLES = 16
CHECK_CYCLES = 100

# peak resident memory of Icarus, fitted on the netlists in doc/verification.rst
MEMORY_BASE_MB = 64
MEMORY_PER_CELL_KB = 12.0

KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign",
            "supply0", "supply1", "tri", "parameter", "localparam", "specify", "endspecify"}
# outputs read under a strobe of another name, element by element where the strobe is a vector
OTHER_VALIDS = {"req_desc": "req.valid", "seg.key_tag": "track.keyed", "stat.amount": "stat.inc"}
MACRO_ENABLES = {"fakeram": ("ce_in", "we_in"), "fakeregfile": ("ren_in", "wen_in")}
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*|\\\S+)\s+([A-Za-z_][\w$]*|\\\S+)\s*\(")
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?"
                  r"([A-Za-z_][\w$]*|\\\S+)\s*[;,]")


class Failure(Exception):
    pass


class Port:
    def __init__(self, direction, name, width):
        self.direction = direction
        self.name = name
        self.width = width

    @property
    def reference(self):
        # an escaped identifier needs its trailing space in verilog source
        return f"\\{self.name} " if not re.fullmatch(r"[A-Za-z_][\w$]*", self.name) else self.name


class Netlist:
    """Ports of the top and the instance counts of every module, read line by line."""

    def __init__(self, path, top):
        self.path = Path(path)
        self.top = top
        self.modules = {}
        self.children = {}
        self.ports = []
        self._read()

    def _read(self):
        module = None
        with open(self.path, errors="replace") as text:
            for line in text:
                stripped = line.lstrip()
                if stripped.startswith("module "):
                    name = stripped[7:].split("(")[0].split()[0].lstrip("\\")
                    module = self.modules.setdefault(name, {})
                    children = self.children.setdefault(name, [])
                    continue
                if module is None or not stripped or stripped.startswith(("(*", "//", ".")):
                    continue
                if stripped.startswith("endmodule"):
                    module = None
                    continue
                if module is self.modules.get(self.top):
                    port = PORT.match(line)
                    if port:
                        direction, high, low, name = port.groups()
                        width = abs(int(high) - int(low)) + 1 if high is not None else 1
                        self.ports.append(Port(direction, name.lstrip("\\").rstrip(), width))
                        continue
                found = INSTANCE.match(line)
                if found and found.group(1) not in KEYWORDS:
                    kind = found.group(1).lstrip("\\")
                    module[kind] = module.get(kind, 0) + 1
                    if not kind.endswith("_ASAP7_75t_R"):
                        children.append((kind, found.group(2)))
        if self.top not in self.modules:
            raise Failure(f"no module {self.top} in {self.path}")

    def cells(self, name=None, known=None):
        """Leaf instances under a module, flattened."""
        name = name or self.top
        known = {} if known is None else known
        if name in known:
            return known[name]
        total = 0
        for kind, count in self.modules.get(name, {}).items():
            total += count * (self.cells(kind, known) if kind in self.modules else 1)
        known[name] = total
        return total

    def macros(self, name=None, path=""):
        """Hierarchical paths and kinds of the RAM macros under a module."""
        found = []
        for kind, instance in self.children.get(name or self.top, []):
            reference = f"{instance} " if instance.startswith("\\") else instance
            if kind in self.modules:
                found += self.macros(kind, f"{path}{reference}.")
            elif kind.startswith(tuple(MACRO_ENABLES)):
                found.append((f"{path}{reference}", kind))
        return found

    def inputs(self):
        return [port for port in self.ports if port.direction == "input"]

    def outputs(self):
        return [port for port in self.ports if port.direction == "output"]


def find_reset(netlist):
    candidates = [port for port in netlist.inputs() if port.width == 1
                  and re.search(r"(^|[._])(rst|reset)(_n|_ni|n)?$", port.name)]
    if len(candidates) > 1:
        candidates = [port for port in candidates if port.name in ("rst_n", "rst", "reset_n")]
    if len(candidates) != 1:
        raise Failure(f"no single reset input among {[port.name for port in candidates]}")
    port = candidates[0]
    return port, 0 if re.search(r"(_n|_ni|n)$", port.name) else 1


def find_valid(port, outputs):
    """The one-bit output named like the port with valid in place of its last words, the longest
    match first (rd.req_addr and rd.req_valid, probe.req and probe.valid, seg.res and
    seg.res_valid), or the valid of OTHER_VALIDS."""
    if port.name in OTHER_VALIDS:
        return next((other for other in outputs if other.name == OTHER_VALIDS[port.name]), None)
    best = None
    for other in outputs:
        if other.width != 1 or not other.name.endswith("valid") or other is port:
            continue
        stem = other.name[:-len("valid")]
        named = port.name.startswith(stem) or port.name == stem.rstrip("_.")
        if stem and named and (best is None or len(stem) > len(best[0])):
            best = (stem, other)
    return None if best is None else best[1]


def memory_estimate_mb(cells):
    return MEMORY_BASE_MB + cells * MEMORY_PER_CELL_KB / 1024


def memory_total_mb():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemTotal:"):
            return int(line.split()[1]) // 1024
    raise Failure("no MemTotal in /proc/meminfo")


def guard_memory(netlist, log):
    cells = netlist.cells()
    need = memory_estimate_mb(cells)
    total = memory_total_mb()
    log(f"cells {cells}, memory estimate {need / 1024:.1f} GB, machine {total / 1024:.1f} GB")
    if need > total:
        raise Failure(f"refused: {cells} cells need about {need / 1024:.1f} GB for Icarus, "
                      f"the machine has {total / 1024:.1f} GB")
    return cells


def run(command, deadline, log, what, env=None, cwd=None):
    """Runs a command to the deadline and gives its seconds and peak memory in MB."""
    start = time.monotonic()
    with open(log.path, "a") as out:
        out.write(f"$ {' '.join(str(part) for part in command)}\n")
        out.flush()
        process = subprocess.Popen([str(part) for part in command], stdout=out,
                                   stderr=subprocess.STDOUT, env=env, cwd=cwd,
                                   start_new_session=True)
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                os.wait4(process.pid, 0)
                raise Failure(f"{what} stopped at the GLS_TIMEOUT wall-clock limit")
            time.sleep(0.2)
    seconds = time.monotonic() - start
    peak = usage.ru_maxrss / 1024
    code = os.waitstatus_to_exitcode(status)
    log(f"{what}: exit {code}, {seconds:.1f} s, peak {peak:.0f} MB")
    return code, seconds, peak


class Log:
    def __init__(self, path):
        self.path = path
        path.write_text("")

    def __call__(self, text):
        print(text, flush=True)
        with open(self.path, "a") as out:
            out.write(text + "\n")


def cell_models():
    models = sorted(CELLS.glob("asap7sc7p5t_*_RVT_*.v")) + [CELLS / "empty.v"]
    macros = sorted(MACROS.glob("*.sv"))
    missing = [str(path) for path in models if not path.is_file()]
    if len(models) < 6 or missing or not macros:
        raise Failure(f"cell or macro models missing under {CELLS} and {MACROS}")
    return models + macros


def x_bench(netlist, reset, asserted):
    inputs = [port for port in netlist.inputs() if port.name not in ("clk", reset.name)]
    outputs = netlist.outputs()
    if "clk" not in [port.name for port in netlist.inputs()]:
        raise Failure("the top has no clk input")
    half = CLOCK_PS / 2000
    lines = ["`timescale 1ns/1ps", "module gls_x;", "  logic clk = 1'b0;", "  logic reset;"]
    for index, port in enumerate(inputs):
        lines.append(f"  logic [{port.width - 1}:0] in{index};")
    for index, port in enumerate(outputs):
        lines.append(f"  wire [{port.width - 1}:0] out{index};")
    connections = [".clk(clk)", f".{reset.reference}(reset)"]
    connections += [f".{port.reference}(in{index})" for index, port in enumerate(inputs)]
    connections += [f".{port.reference}(out{index})" for index, port in enumerate(outputs)]
    lines.append(f"  {netlist.top} dut (\n    " + ",\n    ".join(connections) + "\n  );")
    lines += ["", f"  always #{half} clk = ~clk;", "", "  integer unknown = 0;",
              "  integer cycle;", "", "  task automatic check(input string half_name);"]

    kinds = {"one-bit": 0, "with valid": 0, "without valid": 0, "macro enables": 0}
    for path, kind in netlist.macros():
        for pin in next(pins for prefix, pins in MACRO_ENABLES.items() if kind.startswith(prefix)):
            kinds["macro enables"] += 1
            label = re.sub(r"\\(\S+) ", r"\1", f"{path}.{pin}")
            lines += [f"    if ($isunknown(dut.{path}.{pin})) begin",
                      "      unknown = unknown + 1;",
                      f'      $display("gls-x: %0s unknown in cycle %0d, clock %0s half, %b",',
                      f'               "{label}", cycle, half_name, dut.{path}.{pin});',
                      "    end"]
    for index, port in enumerate(outputs):
        conditions = [f"$isunknown(out{index})"]
        valid = find_valid(port, outputs) if port.width > 1 else None
        if port.width == 1:
            kinds["one-bit"] += 1
        elif valid is None:
            kinds["without valid"] += 1
        else:
            kinds["with valid"] += 1
            strobe = f"out{outputs.index(valid)}"
            if valid.width > 1 and port.width % valid.width == 0:
                element = port.width // valid.width
                conditions = [f"{strobe}[{bit}] === 1'b1 && "
                              f"$isunknown(out{index}[{bit * element} +: {element}])"
                              for bit in range(valid.width)]
            else:
                conditions = [f"(|{strobe}) === 1'b1 && $isunknown(out{index})"]
        for condition in conditions:
            lines += [f"    if ({condition}) begin",
                      "      unknown = unknown + 1;",
                      f'      $display("gls-x: %0s unknown in cycle %0d, clock %0s half, %b",',
                      f'               "{port.name}", cycle, half_name, out{index});',
                      "    end"]
    lines += ["  endtask", "", "  initial begin", "    reset = 1'bx;"]
    lines += [f"    in{index} = 'x;" for index in range(len(inputs))]
    lines += [f"    repeat ({X_CYCLES}) @(posedge clk);", "    @(negedge clk);",
              f"    reset = 1'b{asserted};"]
    lines += [f"    in{index} = '0;" for index in range(len(inputs))]
    lines += [f"    repeat ({RESET_CYCLES}) @(posedge clk);", "    @(negedge clk);",
              f"    reset = 1'b{1 - asserted};",
              f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin",
              f"      @(posedge clk); #{half / 2};", '      check("high");',
              f"      @(negedge clk); #{half / 2};", '      check("low");',
              "    end",
              '    $display("gls-x: done, %0d unknown samples", unknown);',
              "    $finish;", "  end", "endmodule", ""]
    return "\n".join(lines), kinds


def check_x(netlist, work, deadline, log):
    reset, asserted = find_reset(netlist)
    guard_memory(netlist, log)
    bench, kinds = x_bench(netlist, reset, asserted)
    log(f"reset {reset.name} asserted {'low' if asserted == 0 else 'high'}, outputs checked: "
        + ", ".join(f"{count} {kind}" for kind, count in kinds.items()))
    (work / "gls_x.sv").write_text(bench)
    binary = work / "gls_x.vvp"
    binary.unlink(missing_ok=True)
    command = ["iverilog", "-g2012", "-gno-specify", "-s", "gls_x", "-o", binary,
               work / "gls_x.sv", netlist.path] + cell_models()
    code, _, _ = run(command, deadline, log, "iverilog")
    if code != 0 or not binary.exists():
        raise Failure(f"iverilog failed, log in {log.path}")
    start = len(log.path.read_text())
    code, _, _ = run(["vvp", "-n", binary], deadline, log, "vvp")
    text = log.path.read_text()[start:]
    found = re.search(r"gls-x: done, (\d+) unknown samples", text)
    if code != 0 or not found:
        raise Failure(f"vvp ended without a verdict, log in {log.path}")
    first = {}
    samples = {}
    for line in text.splitlines():
        if line.startswith("gls-x:") and " in cycle " in line:
            name = line.split()[1]
            first.setdefault(name, line)
            samples[name] = samples.get(name, 0) + 1
    for line in list(first.values())[:20]:
        log(line)
    if first or int(found.group(1)):
        listed = ", ".join(f"{name} ({samples[name]} samples)" for name in list(first)[:4])
        more = f" and {len(first) - 4} more" if len(first) > 4 else ""
        raise Failure(f"{len(first)} of {sum(kinds.values())} signals unknown after reset: "
                      f"{listed}{more}")
    return (f"{netlist.top}: {len(netlist.outputs())} outputs and {kinds['macro enables']} "
            f"macro enables known for {CHECK_CYCLES} cycles after {RESET_CYCLES} cycles of reset")


def unit_header(top):
    """The unit's module header from its RTL, up to the end of its port list."""
    for path in sorted((REPO / "rtl").rglob("*.sv")):
        lines = path.read_text().splitlines()
        start = next((index for index, line in enumerate(lines)
                      if re.match(rf"module\s+{re.escape(top)}\b", line)), None)
        if start is None:
            continue
        end = next((index for index in range(start, len(lines))
                    if re.match(r"\s*\);\s*$", lines[index])), None)
        if end is None:
            raise Failure(f"no end of the port list of {top} in {path}")
        return path, lines[start:end + 1]
    raise Failure(f"no RTL of {top} under rtl")


def unit_sources(netlist, work):
    """cro_tre's RTL with the unit's module replaced by a wrapper around its netlist."""
    # both ports' parsers are one module, and the netlist of a layout is built for one of them
    if netlist.top == "cro_parse":
        raise Failure("the test check is not implemented for cro_parse, which has two instances")
    source, header = unit_header(netlist.top)

    renamed = {name: f"{name}_gates" for name in netlist.modules}
    gates = work / f"{netlist.top}_gates.v"
    with open(netlist.path, errors="replace") as text, open(gates, "w") as out:
        for line in text:
            stripped = line.lstrip()
            if stripped.startswith("module "):
                name = stripped[7:].split("(")[0].split()[0].lstrip("\\")
                line = line.replace(name, renamed[name], 1)
            else:
                found = INSTANCE.match(line)
                if found and found.group(1).lstrip("\\") in renamed:
                    kind = found.group(1)
                    line = line.replace(kind, "\\" + renamed[kind.lstrip("\\")] + " "
                                        if kind.startswith("\\") else renamed[kind], 1)
            out.write(line)

    connections = [f".{port.reference}({port.name})" for port in netlist.ports]
    wrapper = work / f"{netlist.top}_wrapper.sv"
    wrapper.write_text("\n".join(header) + f"\n\n  {renamed[netlist.top]} u_gates (\n    "
                       + ",\n    ".join(connections) + "\n  );\n\nendmodule\n")

    sys.path.insert(0, str(REPO / "dv"))
    import cro_sim
    rtl = [path for path in cro_sim.read_filelist("rtl/cro_tre.f") if path != source]
    return rtl + [wrapper, gates]


def check_test(netlist, work, deadline, log):
    guard_memory(netlist, log)
    if netlist.top == "cro_tre":
        simulator = "icarus"
        sources = [netlist.path] + cell_models()
    else:
        simulator = "verilator"
        sources = unit_sources(netlist, work) + cell_models()
        log(f"{netlist.top} replaced by its netlist in the RTL of cro_tre, under Verilator")
    environment = dict(os.environ, CRO_BUILD=str(BUILD))
    command = [sys.executable, Path(__file__).with_name("top_netlist.py"), simulator, work]
    command += [str(path) for path in sources]
    start = len(log.path.read_text())
    code, seconds, _ = run(command, deadline, log, f"cocotb on {simulator}", env=environment,
                           cwd=REPO)
    verdict = [line for line in log.path.read_text()[start:].splitlines()
               if line.startswith("one_connection: ")]
    if code != 0 or not verdict:
        raise Failure(verdict[-1] if verdict else
                      f"cocotb ended without a verdict, log in {log.path}")
    return f"one_connection passed on {simulator} in {seconds:.0f} s"


def parse(arguments):
    netlist, check, top = None, None, "cro_tre"
    queue = list(arguments)
    while queue:
        word = queue.pop(0)
        if word in ("--check", "--top") and queue:
            value = queue.pop(0)
            if word == "--check":
                check = value
            else:
                top = value
        elif not word.startswith("-") and netlist is None:
            netlist = word
        else:
            raise Failure(f"unexpected argument {word}")
    if netlist is None or check not in ("x", "test", "all"):
        raise Failure("usage: run.sh <netlist.v> --check x|test|all [--top <module>]")
    return netlist, check, top


def main(arguments):
    check = next((arguments[index + 1] for index, word in enumerate(arguments[:-1])
                  if word == "--check"), "all")
    try:
        timeout = float(os.environ.get("GLS_TIMEOUT", "14400"))
        deadline = time.monotonic() + timeout
        path, check, top = parse(arguments)
        if not Path(path).is_file():
            raise Failure(f"no netlist at {path}")
        for tool in ("iverilog", "vvp"):
            if not any((Path(folder) / tool).is_file()
                       for folder in os.environ.get("PATH", "").split(":")):
                raise Failure(f"{tool} is not on PATH")
        work = BUILD / "gls" / top
        work.mkdir(parents=True, exist_ok=True)
        log = Log(work / f"{check}.log")
        log(f"netlist {path}, top {top}, check {check}")
        netlist = Netlist(path, top)
        steps = {"x": check_x, "test": check_test}
        wanted = ["x", "test"] if check == "all" else [check]
        results = []
        for name in wanted:
            folder = work / name
            folder.mkdir(exist_ok=True)
            try:
                results.append((name, "PASS", steps[name](netlist, folder, deadline, log)))
            except Failure as failure:
                results.append((name, "FAIL", str(failure)))
        verdict = "FAIL" if any(result == "FAIL" for _, result, _ in results) else "PASS"
        if len(results) == 1:
            print(f"gls: {check} {verdict} {results[0][2]}")
        else:
            print(f"gls: {check} {verdict} " + "; ".join(" ".join(result) for result in results))
        return 0 if verdict == "PASS" else 1
    except Failure as failure:
        print(f"gls: {check} FAIL {failure}")
    except Exception as error:
        print(f"gls: {check} FAIL {type(error).__name__}: {error}")
    return 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
