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
| Flow table: keyed Toeplitz hashes, 4-way cuckoo buckets in DRAM, 64-entry stash, bucket claims, displacement chains of up to eight victims with rehome, clear sweep, flow IDs with generations (cro_flow) | built, unit and top-level tests |
| Record cache: 8K records, 4-way write-back, 64 merging miss entries, hazard table (cro_fcache, cro_flow) | built, unit tests including every Murphi counterexample |
| TCP state per direction, windows with scale up to 14 across the 2^32 wrap, PAWS, RST validation, midstream pickup, expiry on access (cro_tcpst) | built, unit and top-level tests |
| DRAM access: two AXI4 ports, per-block read-after-write order, write coalescing, 128 reads in flight (cro_mem) | built, unit tests |
| Scanner lanes: cut-through delivery, context mode with open-burst continuation and side queues, replay mode, context slots behind a 256-entry cache (cro_emit) | built, unit and top-level tests |
| Registers, 64-bit counters, event queue and interrupt (cro_csr) | built, unit and top-level tests |
| Block pool: 256-byte blocks, index nodes and segment arrays behind DRAM free stacks, 512-pointer block cache with spill and refill hysteresis, all-or-nothing reservations, per-direction quota, gauges and pressure (cro_buf) | built, unit tests; not yet connected at the top level |
| Out-of-order buffering, segment arrays, drains (cro_seg) | not built |
| IP fragment reassembly: 4,096 datagrams behind two-choice tags and a stash, 512-byte DRAM descriptors, payload placed by offset in pool blocks, leaf chains for the lookup (cro_frag) | built, unit tests; not yet connected at the top level, so fragments pass through with `REASON_FRAGMENT` only |
| Aging sweep and pressure flush (cro_age, cro_age_sweep, cro_age_track) | built, unit tests; the sweep and the tracker are not yet connected in cro_tre |

Until cro_seg exists, out-of-order payload is passed through with `REASON_NO_BUFFER` and in-order
payload that arrives on the port that is not its direction's lane with `REASON_OTHER_LANE`, and
neither is delivered to the scanner.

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
| `make model` | the Murphi models of the flow-record protocol (`dv/murphi`, outside CI) |
| `make mutants-prove ID=<id>` | an eqy equivalence proof of a surviving mutant (outside CI) |
| `make formal` | SymbiYosys proofs on cro_buf with 16 numbers per kind (`dv/formal`, outside CI): answers and decisions proved, block ownership bounded to 13 cycles |
| `make synth [BLACKBOX="<unit> ..."]` | Yosys and the OpenROAD flow synthesize `cro_tre` for ASAP7 with the RAMs on fakeram macros, OpenSTA times it at the slow corner, and a report gives cells, SRAM bits and worst slack per unit (outside CI, `doc/synthesis.rst`) |

`make coverage` and `make pnr` are not set up yet and fail with a message saying so.

## Measured results

The figures below were read from the logs of one `make test` run of this tree under `.ci/run`,
with seed 12345. The two flow-table load figures come from a run of
`python -m pytest dv/tests/unit/lookup` with the same seed. The top-level testbench writes its
figures to `build/results/`.

| Figure | Target | Measured | Test |
|---|---|---|---|
| First payload byte at the scanner after an in-order packet's last beat, record and context slot cached | 48 cycles | 43 cycles | `dv/tests/top/test_top.py::test_latency` |
| The same with the context slot missing | reported only | 159 cycles | `dv/tests/top/test_top.py::test_latency` |
| Ingress backpressure at 100 Gb/s on both ports, 0% out of order, frames of 65 to 1,518 bytes, 1,024 flows, 120-cycle DRAM | none | none (0.508 and 0.516 beats per cycle accepted) | `dv/tests/top/test_top.py::test_line_rate` |
| Line rate at 5% and 10% out of order | no backpressure | not measured, cro_seg is not built | |
| Allocated block bytes holding payload | at least 80% | not measured, cro_seg is not built | |
| On-chip SRAM by `make synth` | at most 6 Mbit | 5,999,872 bits in 700 fakeram macros | `make synth BLACKBOX="cro_fcache cro_flow cro_emit"` (macros counted on the whole design) |
| Block pointers popped and freed per cycle, one client with one free a cycle | 1 each | 1.000 and 1.000 | `dv/tests/unit/buf/test_buf.py::test_buf` (sustained_rate) |
| Block-stack DRAM transfers over 1,012 alternating allocations and frees | no thrash | 1 | `dv/tests/unit/buf/test_buf.py::test_buf` (alternating_without_thrash) |
| Lookup requests accepted per cycle on record-cache hits, both ports | 1 | 1.000 | `dv/tests/unit/lookup/test_lookup.py::test_lookup` (sustained_hits) |
| Flow-table load reached with no refusal, 2^10 and 2^12 buckets, SYNs paced to the stash | 95.4% | 95.4% at both sizes, no refusal, every flow found again | `dv/tests/unit/lookup/test_lookup.py::test_table_fill` |
| Flow-table load at the first refusal, 2^10 and 2^12 buckets, same pacing | reported only | 98.4% (2^10), 96.5% (2^12) | `dv/tests/unit/lookup/test_lookup.py::test_table_fill` |
| Single-beat DRAM reads per cycle per port at a 120-cycle latency | about 1 | 0.977 and 0.966 | `dv/tests/unit/mem/test_mem.py::test_mem` |
| Ingress stall cycles for back-to-back 65-byte frames on one port | 0 | 0 | `dv/tests/unit/parse/test_parse.py::test_parse` (line_rate_test) |
| Scanner-lane stall cycles for one direction's 65-byte and 600-byte trains, context returned after 20 and 100 cycles | 0 | 0 | `dv/tests/unit/emit/test_emit.py::test_emit` (single_direction_trains) |
| Lane throughput over 1,024 directions with context-cache misses, frames of 65 to 1,518 bytes | line rate | line rate | `dv/tests/unit/emit/test_emit.py::test_emit` (directions_1024) |
| The same with frames of 65 to 200 bytes | line rate | about 31% of line rate | `dv/tests/unit/emit/test_emit.py::test_emit` (directions_1024_short_frames) |

### Synthesis

The table below was read from one `make synth BLACKBOX="cro_fcache cro_flow cro_emit"` run of this
tree (`doc/synthesis.rst`). Cells are counted after mapping onto ASAP7 RVT cells, and slack is the
worst setup slack at the slow corner (WC) on the netlist before placement, at a clock period of
2,604 ps. cro_fcache, cro_flow and cro_emit were left out as black boxes because a run of the
whole design takes more than an hour. Their macros are counted from the elaborated design, and
the paths between them and the other units are not timed.

| Unit | Cells | Macros | SRAM bits | Worst slack (ps) | Failing endpoints |
|---|---|---|---|---|---|
| cro_parse, port 0 | 314,709 | 116 | 412,672 | -492.5 | 2,066 of 54,985 |
| cro_parse, port 1 | 319,152 | 116 | 412,672 | -514.0 | 1,425 of 54,969 |
| cro_flow | not synthesized | 58 | 127,360 | not timed | |
| cro_fcache | not synthesized | 128 | 4,524,544 | not timed | |
| cro_tcpst | 14,520 | 0 | 0 | 1,949.2 | 0 of 6,502 |
| cro_emit | not synthesized | 256 | 484,352 | not timed | |
| cro_mem | 165,251 | 26 | 38,272 | 678.2 | 0 of 21,039 |
| cro_csr | 205,504 | 0 | 0 | 1,270.7 | 0 of 32,086 |
| cro_age | 885 | 0 | 0 | 2,147.0 | 0 of 88 |
| cro_tre glue | 81 | 0 | 0 | 799.8 | 0 of 2,628 |
| Total | 1,020,102 of the synthesized units | 700 | 5,999,872 | -514.0 | |

## Known issues

Each failing check below stays in the test suite as an expected failure (pytest `xfail` with
`strict=True`, or a cocotb test with `expect_fail`), so it does not fail CI, and a fix shows up as
an unexpected pass.

| Issue | Reason |
|---|---|
| Out-of-order payload, in-order payload arriving on the port that is not its direction's lane, drains and flushes are not delivered (`test_out_of_order_delivery`, `test_other_port_delivery`, `test_free_gauges`) | cro_seg is not built and cro_buf is not connected at the top level |
| Fragments are passed through and never reassembled (`test_fragment_delivery`) | cro_frag is built and unit-tested but not connected in cro_tre, and the parsers there are built without `FRAG_PAYLOAD` |
| cro_frag handles one fragment at a time, with a DRAM round trip for each fragment of an open datagram, and a port's read-out waits at a fragment until cro_frag takes its payload | the descriptor under work is read, changed and written back whole; about 77 cycles a fragment at a 40-cycle DRAM latency in `unit/frag/test_frag.py::test_frag` (datagram_9216_in_8_byte_fragments) |
| cro_frag's tags, stash and free list take about 414 kbit, against about 200 kbit planned for fragment tags and the descriptor free list | 24-bit signatures and 24-bit first-fragment ticks are kept in every tag way |
| No background aging sweep and no pressure flush (`test_aging_sweep`, `test_pressure_flush`) | cro_age_sweep and cro_age_track are built and unit-tested but not yet connected in cro_tre |
| A valid RST does not end the open streams of its flow with an abort beat (`test_bypass_reasons_rst_abort`, `test_flows_context_mode_rst_abort`) | the RST verdict carries no payload, and no path yet sends an abort beat to a lane without one |
| Deleting an expired flow on access does not end its open streams with an abort beat (`test_expiry_aborts_open_streams_abort`) | same cause as the RST abort |
| Lane throughput with 1,024 directions and frames of 65 to 200 bytes is about 31% of line rate (`directions_1024_short_frames`) | every context-cache miss waits about 120 cycles in one of four side queues per lane; two attempts were made |
| A replay beat after a change back to replay mode, or after the direction's context slot was evicted, can be short or missing (`test_replay_mode_and_mode_change`) | the notice's slot flag is decided at the verdict, so packets decided before a mode change and sent after it, and slots read back from DRAM, lose the replay count; a fix in cro_emit alone conflicts with the unit model's reading of the flag |
| cro_mem needs a DRAM controller that returns the beats of one read burst together | per-client burst order depends on it; the checker asserts it |
| Mutants m006 and m008 are waived and m004 is proved equivalent with eqy; m016 survives the lookup tests and is not run in CI | m008's default arm is unreachable; m006 gives identical outputs in every test but eqy cannot prove it; m016 changes the slot index of `cro_flow_slots` when no lookup read is ready, which only changes outputs that `cro_flow_table` ignores then, so `make mutants-prove ID=m016` fails at that module's boundary, and an eqy run over `cro_flow_table` did not get through its partition step in 15 minutes |
| A reservation is granted only once every reserved pointer is staged for its client, so a 39-block store that finds the staging queue empty waits 43 cycles for its grant | pops carry no valid signal, so a granted pointer must be present in every cycle it is popped; cro_seg sees the delay only on an isolated large store |
| cro_buf's four refusal counts have no statistics counter in the register map | not yet assigned |
| Flows whose record sits in the 64-entry stash are not reached by the background sweep | the sweep reads the DRAM buckets only, so such flows are deleted on access |
| A TCP packet whose routing header has segments left is keyed and matched against the policy table with the fixed header's destination, so its flow differs from the one the replies of the final destination create | only the pseudo-header takes the final destination |
| Near full load the table takes new flows only as fast as the stash empties, so `test_table_fill` paces its SYNs to the stash, and a burst of new flows larger than the free stash entries is refused | one chain is searched and carried out at a time and every step costs a DRAM round trip, so near 95% load a stash record takes several hundred cycles to place |
| The largest pieces of lookup state still in flip-flops are the data write queues of the record cache (33 kbit), its dirty and pin bits (16 kbit), the write-back buffer (6 kbit), and the keys of the stash and the miss entries (10 kbit each). The found records and victim keys of the table engine (5.6 kbit) and the valid bits and replacement pointers of the cache (12 kbit) were moved into RAMs | a write queue takes two writes a cycle, and the dirty and pin bits are updated by write-backs and unpins in the same cycle as by the pipeline, which the RAM wrappers do not offer; the stash and miss-entry keys are compared with every lookup in one cycle |
| cro_parse fails setup at the slow corner by up to 514 ps before placement (3,491 endpoints over both ports). The read pointer of the 256-entry pipe and fragment slot queues (`u_slots.u_pipe_queue`, `u_frag_queue`) selects a slot from the flop array and drives the read address of the slot table (`u_desc_ram`) in the same cycle, 17 cells deep (-514 ps). `s0_rx_tkeep` and `s1_rx_tkeep` reach the ring write enable (`u_ring`, -203 ps), the end pointers of the slot table (`u_slots.ring_end`, -51 ps) and the ring write pointer (`u_rx.ring_wr`, -4 ps) in the cycle they arrive, 38 to 45 cells deep | not yet fixed, no attempt was made; the slot read needs a register between the queue and the table, and the ingress beat a register before its byte count is used |
| cro_fcache, cro_flow and cro_emit have not been synthesized or timed; their paths are not in the synthesis table | the whole design takes more than an hour in `make synth`, cro_fcache alone reaches abc with about 735,000 gates |
| The fakeram macros of ASAP7 have timing views but no defined read behaviour, and the wrappers rely on a macro holding its read data through write and idle cycles | the simulation models in `dv/tb/macros` are written to that rule; a real RAM library must be checked against it |
| No layout or coverage runs; timing after placement and the coverage targets are unmeasured | `make pnr` and `make coverage` are not set up |
| Block ownership in cro_buf (no number handed out twice or freed twice, free counts balanced) is checked by `make formal` to a depth of 13 cycles only, the stack spill and refill path is outside the proofs, and no answer-latency bound is proved | the induction step of the ownership tasks is not decided within 10 minutes, and 16 numbers cannot fill the rows a spill needs |
| cro_buf does not flag a free of a number that is not held | the unit has no such check |
| `.ci/run` took about 16 minutes on 8 cores, above the ten-minute aim, before `test_table_fill` was added | the top-level build, the top-level cases and the lookup-pipeline mutants dominate; `test_table_fill` alone ran for 8 to 15 minutes, most of it in the 2^12-bucket fill |
