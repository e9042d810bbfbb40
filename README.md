# Cromer-TRE

Cromer-TRE is a TCP stream reassembly engine for a 2 x 100GbE inline intrusion-prevention
appliance, written in SystemVerilog for one 384 MHz clock. It parses both ingress ports, tracks
flows in a DRAM cuckoo table behind an 8K-record cache, passes every packet through unchanged with
its flow ID and a reason code, and delivers each TCP direction to the scanner as one in-order byte
stream whose bursts start with the direction's saved scanner context or a replay of its last
delivered bytes.

```
 s0_rx --> cro_parse[0] --ring--> m0_pt                     cro_csr <--> s_csr, irq
 s1_rx --> cro_parse[1] --ring--> m1_pt
              | descriptors   ^ verdicts
              v               |
 cro_flow --> cro_fcache --> cro_tcpst --> dispatch (in cro_flow)
 arbiter,     record cache,  tcp state,        |
 hashes,      miss entries   windows           v
 hazards,                          cro_emit lane 0 / 1 --> m0_scan / m1_scan
 table engine                      contexts, replay    <-- s0_ctx / s1_ctx
 cro_age time base
 every DRAM access --> cro_mem --> m0_axi / m1_axi
```

The specification is in `doc/` (start at `doc/index.rst`). `doc/interface.rst` gives the ports,
registers, ordering rules and DRAM map, each unit has a chapter of its own, `doc/model.rst`
describes the model-checked flow-record protocol and `doc/verification.rst` the testbenches and
the test plan. The C register header is `include/cro_tre_regs.h`. The top level is `cro_tre`
(`rtl/cro_tre.f`).

## Features

| Feature | State |
|---|---|
| Ingress parsing: Ethernet with up to two VLAN tags, IPv4 with options, IPv6 with hop-by-hop, routing, destination-options and fragment headers, TCP options, IPv4 and TCP checksums, IPv6 address digest, overlap-policy lookup (cro_parse) | built, unit and top-level tests |
| Packet ring, slot table, verdict-order read-out and pass-through with flow ID and reason code | built, unit and top-level tests |
| Bypass of non-TCP, MAC-error, bad-checksum, malformed, unsupported and oversize frames | built, unit and top-level tests |
| Flow table: keyed Toeplitz hashes, 4-way cuckoo buckets in DRAM, 64-entry stash, bucket claims, displacement with rehome, clear sweep, flow IDs with generations (cro_flow) | built, unit and top-level tests; displacement is one step per attempt |
| Record cache: 8K records, 4-way write-back, 64 merging miss entries, hazard table (cro_fcache, cro_flow) | built, unit tests including every Murphi counterexample |
| TCP state per direction, windows with scale up to 14 across the 2^32 wrap, PAWS, RST validation, midstream pickup, expiry on access (cro_tcpst) | built, unit and top-level tests |
| DRAM access: two AXI4 ports, per-block read-after-write order, write coalescing, 128 reads in flight (cro_mem) | built, unit tests |
| Scanner lanes: cut-through delivery, context mode with open-burst continuation and side queues, replay mode, context slots behind a 256-entry cache (cro_emit) | built, unit and top-level tests |
| Registers, 64-bit counters, event queue and interrupt (cro_csr) | built, unit and top-level tests |
| Out-of-order buffering: segment arrays behind a 32-line cache, the five fill cases, store plans and the store engine, ready lists, drains, flushes and deletion (cro_seg) | built, unit tests; top-level tests in progress |
| Block pool, index nodes, segment arrays, quotas (cro_buf) | built, unit tests |
| IP fragment reassembly (cro_frag) | not built; fragments pass through with `REASON_FRAGMENT` |
| Aging sweep and pressure flush (cro_age) | only the time base is built |

Out-of-order payload and in-order payload that arrives on the port that is not its direction's
lane are stored and delivered to the scanner through drains.

## Running

The test command is `make ci`. It runs `make lint`, `make test`, `make elab` and `make mutants` in
that order and stops at the first failure. `.ci/run` installs what these need (Debian packages, and
the Python packages of `requirements-dv.txt` in a virtual environment under `build/`) and then runs
`make ci`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang with all warnings on every build of `rtl/builds.txt` |
| `make test` | every cocotb and model test under `dv/tests` (cocotb 2.1, Verilator 5, random initial state, assertions on) |
| `make elab` | Yosys reads each build and fails on latches, combinational loops, undriven or multiply driven nets |
| `make mutants` | the deliberate one-line test bugs of `dv/mutants/mutants.tsv` enabled in CI, each on a copy of the tree |
| `make model` | the Murphi models of the flow-record and segment protocols (`dv/murphi`, outside CI) |
| `make measure` | the measured targets of the top level at full length, figures in `build/results/` (outside CI) |
| `make mutants-prove ID=<id>` | an eqy equivalence proof of a surviving mutant (outside CI) |

`make coverage`, `make formal`, `make synth` and `make pnr` are not set up yet and fail with a
message saying so.

## Measured results

The figures below were read from the logs of one `make test` run of this tree under `.ci/run`,
with seed 12345. The top-level testbench writes its figures to `build/results/`.

| Figure | Target | Measured | Test |
|---|---|---|---|
| First payload byte at the scanner after an in-order packet's last beat, record and context slot cached | 48 cycles | 43 cycles | `dv/tests/top/test_top.py::test_latency` |
| The same with the context slot missing | reported only | 159 cycles | `dv/tests/top/test_top.py::test_latency` |
| Ingress backpressure at 100 Gb/s on both ports, 0% out of order, frames of 65 to 1,518 bytes, 1,024 flows, 120-cycle DRAM | none | none (0.508 and 0.516 beats per cycle accepted) | `dv/tests/top/test_top.py::test_line_rate` |
| Line rate at 5% and 10% out of order | no backpressure | not measured, cro_seg is not built | `make measure` (`dv/tests/top/test_top.py::test_line_rate_out_of_order`) |
| Allocated block bytes holding payload | at least 80% | not measured, cro_buf is not built | `make measure` (`dv/tests/top/test_top.py::test_block_fill`) |
| On-chip SRAM by `make synth` | at most 6 Mbit | not measured, `make synth` is not set up | |
| Lookup requests accepted per cycle on record-cache hits, both ports | 1 | 1.000 | `dv/tests/unit/lookup/test_lookup.py::test_lookup` (sustained_hits) |
| Single-beat DRAM reads per cycle per port at a 120-cycle latency | about 1 | 0.977 and 0.966 | `dv/tests/unit/mem/test_mem.py::test_mem` |
| Ingress stall cycles for back-to-back 65-byte frames on one port | 0 | 0 | `dv/tests/unit/parse/test_parse.py::test_parse` (line_rate_test) |
| Scanner-lane stall cycles for one direction's 65-byte and 600-byte trains, context returned after 20 and 100 cycles | 0 | 0 | `dv/tests/unit/emit/test_emit.py::test_emit` (single_direction_trains) |
| Lane throughput over 1,024 directions with context-cache misses, frames of 65 to 1,518 bytes | line rate | line rate | `dv/tests/unit/emit/test_emit.py::test_emit` (directions_1024) |
| The same with frames of 65 to 200 bytes | line rate | line rate, from a unit run outside `.ci/run` | `dv/tests/unit/emit/test_emit.py::test_emit` (directions_1024_short_frames) |
| The same with 65-byte frames, context and replay mode, and 65 to 200 bytes in replay mode | line rate | line rate, from a unit run outside `.ci/run` | `dv/tests/unit/emit/test_emit.py::test_emit` (directions_1024_65_byte_frames) |
| One direction drained from consecutive and from scattered blocks, 120-cycle DRAM | lane rate | 0.951 of the lane rate, from a unit run outside `.ci/run` | `dv/tests/unit/emit/test_emit.py::test_emit` (drain_single) |

## Known issues

Each failing check below stays in the test suite as an expected failure (pytest `xfail` with
`strict=True`, or a cocotb test with `expect_fail`), so it does not fail CI, and a fix shows up as
an unexpected pass.

| Issue | Reason |
|---|---|
| Out-of-order delivery is not yet clean at the top level (`test_out_of_order_delivery`, `test_reorder`, `test_retransmission_differs`, `test_rst_with_eight_segments`, `test_wrap_hole_scale_14`, `test_overlap_waits_for_store`, `test_scattered_pool_single_connection`, `test_line_rate_out_of_order`, `test_block_fill`, `test_quota_and_pool`) | cro_seg has only just been joined to its store engine, and findings are open |
| Fragments are passed through and never reassembled, and the parser does not yet store fragment payload (`test_fragment_delivery`) | cro_frag is not built |
| No background aging sweep and no pressure flush (`test_aging_sweep`, `test_pressure_flush`) | only the time base of cro_age is built |
| A valid RST does not end the open streams of its flow with an abort beat (`test_bypass_reasons_rst_abort`, `test_flows_context_mode_rst_abort`) | the RST verdict carries no payload, and no path yet sends an abort beat to a lane without one |
| Deleting an expired flow on access does not end its open streams with an abort beat (`test_expiry_aborts_open_streams_abort`) | same cause as the RST abort |
| A FIN from a direction that never carried payload produces a burst with an empty end-of-stream beat, and a direction's lane is bound by its first in-order payload rather than its first payload | cro_tcpst and `doc/interface.rst` disagree; not yet settled |
| cro_mem needs a DRAM controller that returns the beats of one read burst together | per-client burst order depends on it; the checker asserts it |
| Mutants m006 and m008 are waived and m004 is proved equivalent with eqy; m016 survives the lookup tests and is not run in CI | m008's default arm is unreachable; m006 gives identical outputs in every test but eqy cannot prove it; m016 changes a default that is only read when no bucket read is taken, and its eqy proof (`make mutants-prove ID=m016`) has not been completed |
| Cuckoo displacement moves one victim to a free way of its other bucket per attempt (up to eight victims tried), not chains of up to eight displacements | longer chains are not built in cro_flow |
| `EVENT_HANDLES_EMPTY` is checked only at the top level | the lookup unit bench does not model when the handles run out |
| `cro_flow_table.sv`, `cro_fcache.sv` and `cro_tcpst.sv` are between 650 and 750 lines | above the 600-line guide for one module |
| About 88 kbit of lookup state (write queues, cache state bits, key search registers) is held in flip-flops rather than RAM | not yet moved behind the RAM wrappers |
| The TCP checksum of an IPv6 packet with a routing header that still has segments left is computed over the fixed header's destination | such packets are refused with `REASON_TCP_CHECKSUM` |
| No synthesis, layout, coverage or formal runs; the SRAM, timing and coverage targets are unmeasured | `make synth`, `make pnr`, `make coverage` and `make formal` are not set up |
| `.ci/run` took about 16 minutes on 8 cores, above the ten-minute aim | the top-level build, the top-level cases and the lookup-pipeline mutants dominate |
