# Cromer-TRE

Cromer-TRE is a TCP stream reassembly engine for a 2 x 100GbE inline intrusion-prevention
appliance, written in SystemVerilog for one 384 MHz clock. It parses both ingress ports, tracks
flows in a DRAM cuckoo table behind an 8K-record cache, passes every packet through unchanged with
its flow ID and a reason code, and delivers each TCP direction to the scanner as one in-order byte
stream whose bursts start with the direction's saved scanner context or a replay of its last
delivered bytes.

```
 s0_rx --> cro_parse[0] --ring--> m0_pt                      cro_csr <--> s_csr, irq
 s1_rx --> cro_parse[1] --ring--> m1_pt
              | descriptors  ^ verdicts   | stored payload
              v              |            v
 cro_flow --> cro_fcache --> cro_tcpst --> dispatch --> cro_seg ----> cro_buf
 arbiter,     record cache,  tcp state,       |         segment       blocks, nodes,
 hashes,      miss entries   windows          |         arrays, store arrays, quotas
 hazards,                                     v         plans, drains
 table engine          cro_emit lane 0 / 1: cut-through and drain slots --> m0_scan / m1_scan
 cro_age: time base,   contexts, replay                                <-- s0_ctx / s1_ctx
 sweep, largest flows
 cro_frag: fragments from both parsers --> datagrams in pool blocks --> lookup request slot
 every DRAM access --> cro_mem --> m0_axi / m1_axi
```

The specification is in `doc/` (start at `doc/index.rst`). `doc/interface.rst` gives the ports,
registers, ordering rules and DRAM map, each unit has a chapter of its own, `doc/model.rst`
describes the model-checked flow-record and segment protocols, `doc/verification.rst` the
testbenches and the test plan, and `doc/synthesis.rst` the synthesis flow. The C register header
is `include/cro_tre_regs.h`. The top level is `cro_tre` (`rtl/cro_tre.f`).

## Features

| Feature | State |
|---|---|
| Ingress parsing: Ethernet with up to two VLAN tags, IPv4 with options, IPv6 with hop-by-hop, routing (final destination of type 0 and segment routing headers in the pseudo-header, flow key and policy lookup), destination-options and fragment headers, TCP options, IPv4 and TCP checksums, IPv6 address digest, overlap-policy lookup (cro_parse) | built, unit and top-level tests |
| Packet ring, slot table, verdict-order read-out and pass-through with flow ID and reason code | built, unit and top-level tests |
| Bypass of non-TCP, MAC-error, bad-checksum, malformed, unsupported, routed-with-segments-left and oversize frames | built, unit and top-level tests |
| Flow table: keyed Toeplitz hashes, 4-way cuckoo buckets in DRAM, 64-entry stash, bucket claims, displacement chains of up to eight victims with a rehome on every move, clear sweep, flow IDs with generations (cro_flow) | built, unit and top-level tests |
| Record cache: 8K records, 4-way write-back, 64 merging miss entries, hazard table (cro_fcache, cro_flow) | built, unit tests including every Murphi counterexample |
| TCP state per direction, windows with scale up to 14 across the 2^32 wrap, PAWS, RST validation, midstream pickup, expiry on access, lane bound by the first payload-carrying packet (cro_tcpst) | built, unit and top-level tests |
| DRAM access: two AXI4 ports, per-block read-after-write order, write coalescing, 128 reads in flight (cro_mem) | built, unit tests |
| Scanner lanes: cut-through delivery, context mode with open-burst continuation, replay mode, context slots behind a 256-entry cache with a prefetch for every notice, sixteen drain slots per lane with quantum rotation (cro_emit) | built, unit and top-level tests |
| Out-of-order buffering: segment arrays of eight segments behind a 32-line cache, the five fill cases, two-level segment index, store plans and store engine with overlap compare, first-wins and last-wins, ready lists with DRAM spill, drains with extend and finish, flushes, dying arrays (cro_seg) | built and connected, unit and top-level tests; see known issues for the open cases |
| Block pool: 256-byte blocks, index nodes and segment arrays behind DRAM free stacks, 512-pointer block cache with spill and refill hysteresis, all-or-nothing reservations, per-direction quota, gauges and pressure (cro_buf) | built and connected, unit tests, bounded proofs |
| IP fragment reassembly: 4,096 datagrams behind two-choice tags and a stash, 512-byte DRAM descriptors, payload placed by offset in pool blocks, leaf chains for the lookup (cro_frag) | built and connected, unit and top-level tests; reassembled datagrams are delivered through cro_seg, which copies their chains rather than linking them (see known issues) |
| Aging: time base, background sweep with probes, largest-flow tracker with pressure flush (cro_age) | built and connected, unit and top-level tests |
| Registers, 64-bit counters, event queue and interrupt (cro_csr) | built, unit and top-level tests |

## Running

The test command is `make ci`. It runs `make lint`, `make test`, `make elab`, `make coverage`,
`make formal` and `make mutants` in that order and stops at the first failure. `.ci/run` installs what these need (Debian packages, and
the Python packages of `requirements-dv.txt` in a virtual environment under `build/`) and then runs
`make ci`. A `.ci/run` of this release's integration tree on 8 cores took 2,250 s, of which
`make test` took 1,243 s (364 passed, 1 skipped, 4 expected failures, every simulation built for
coverage) and `make mutants` about 10 minutes (37 rows: 32 killed, 5 proved equivalent with
their proofs run again, none waived). A `make synth` ran beside its last 15 minutes.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang with all warnings on every build of `rtl/builds.txt`, and every mutant row still finding its line |
| `make test` | every cocotb and model test under `dv/tests` (cocotb 2.1, Verilator 5, random initial state, assertions on), with every simulation built for line, branch and cover-property coverage |
| `make elab` | Yosys reads each build, and the proof configurations of `rtl/proof_builds.txt`, and fails on latches, combinational loops, undriven or multiply driven nets |
| `make coverage` | merges the coverage data of the last `make test` of this tree, counts the lines and branches of the RTL under `rtl/` less the exclusions of `dv/coverage/exclusions.tsv` against 90% each, and the hits of every cover property of the bound checkers and every bin the top-level bench counts, report in `build/results/coverage.txt`. A figure short of its target fails unless `dv/coverage/expected_shortfall.txt` declares it with a reason, and a declared shortfall that is met fails as well |
| `make mutants` | the deliberate one-line test bugs of `dv/mutants/mutants.tsv` enabled in CI, each on a copy of the tree against its test, and the eqy proof of every row proved equivalent run again from the row's waiver; the last line counts every row of the table and each result |
| `make model` | the Murphi models of the flow-record protocol, of the segment and drain protocol and of the store engine's plan order (`dv/murphi`, outside CI) |
| `make mutants-prove ID=<id> [HARNESS=<file> NOMATCH="<nets>" MERGE="<nets>" DEPTH=<n>]` | an eqy equivalence proof of a surviving mutant, optionally inside a harness that uses the mutated module's outputs as its parent does, with nets left unmatched or merged into one partition (`make mutants` runs the proofs written in the table) |
| `make formal` | SymbiYosys tasks on cro_buf with 16 numbers per kind and on cro_seg with four segments and 8-bit sequence numbers (`dv/formal`), one line per task, failing on anything but PASS: cro_buf answers and decisions proved and block ownership bounded to 13 cycles, cro_seg line writes proved, the plan builder checked on arrays of one segment and its ownership bounded to 20 steps on two |
| `make measure` | the measured targets at full length (line rate at 0%, 5% and 10% out of order, block fill, the scattered-pool drain, the 2^10 and 2^12 table fills, and the eight-round stalled-scanner run), figures in `build/results/` (outside CI) |
| `make sram` | every RAM wrapper with its depth, width and macros, and the macros and on-chip SRAM bits of each unit, from an elaboration of `cro_tre` with the RAM macros (outside CI, under a minute) |
| `make synth [BLACKBOX="<unit> ..."]` | Yosys and the OpenROAD flow synthesize `cro_tre` for ASAP7 with the RAMs on fakeram macros, OpenSTA times it at the slow corner, and a report gives cells, SRAM bits and worst slack per unit (outside CI, `doc/synthesis.rst`) |
| `make pnr [LAYOUTS="<layout> ..."] [PNR_JOBS=<n>]` | every unit of `cro_tre` laid out alone by the OpenROAD flow for ASAP7, from the config and SDC of `make synth`, and judged on unrouted nets, router DRC and setup and hold slack at WC and BC; then the gate-level checks of `dv/gls` on each routed netlist and on the netlist of `make synth`. It fails when a layout or check fails or was not run (outside CI, `doc/synthesis.rst`, Layout) |

## Measured results

The top-level figures of `make test` below (latency, line rate at 0%, the 48-flow block fill,
the scattered-pool drain and the latency during drains) and the coverage figures were read from
`build/results/` of a `.ci/run` of this release, seed 12345. The unit figures were
read from the unit test runs, with the same seed, of the branch that last changed each unit before
it was merged into an earlier release. The `make measure` rows were read from one `make measure`
run of the previous release's RTL, from `build/results/` and, for the flow table, from the log of
`test_table_fill`. In that run `test_line_rate_out_of_order[10]` and `test_mixed_fragments` failed
(see Known issues) and the other 16 tests passed. `make measure` has not been run on this
release, whose cro_mem, dispatch and cro_seg changes alter the top-level timing.

| Figure | Target | Measured | Test |
|---|---|---|---|
| First payload byte at the scanner after an in-order packet's last beat, record and context slot cached, payloads of 1 to 1,460 bytes (143 lengths, three packets each) | 48 cycles | 46 cycles worst (1 to 202 bytes), 41 at 500 bytes, 40 from 523 bytes | `dv/tests/top/test_top.py::test_latency` |
| The same with the context slot missing, 500 bytes | reported only | 160 cycles | `dv/tests/top/test_top.py::test_latency` |
| Ingress backpressure at 100 Gb/s on both ports, 0% out of order, frames of 65 to 1,518 bytes, 1,024 flows, 120-cycle DRAM | none | none (0.506 and 0.516 beats per cycle accepted) | `dv/tests/top/test_top.py::test_line_rate` |
| The same with 5% of the data frames sent late (120 of 2,400, 163 classed out of order) | none | none (0.516 and 0.515 beats per cycle accepted) | `make measure` (`dv/tests/top/test_top.py::test_line_rate_out_of_order[5]`, 1,200 frames per port) |
| The same with 10% of the data frames sent late (240 of 2,400, 313 classed out of order) | none | not met: 234 and 556 backpressure cycles in 30,517 (0.514 and 0.504 beats per cycle accepted) | `make measure` (`dv/tests/top/test_top.py::test_line_rate_out_of_order[10]`, 1,200 frames per port) |
| Allocated block bytes holding payload, segments uniform from 64 to 1,460 bytes, one to eight holes per flow | at least 80% | 85.5% over 256 flows (3,965 blocks, 597,504 index-node bytes and 65,536 segment-array bytes beside them); 85.5% over the 48 flows of `make test` | `make measure` (`dv/tests/top/test_top.py::test_block_fill`) |
| One direction drained from a scattered pool at the top level, 120-cycle DRAM | lane rate | 0.721 beats per cycle (1,202 beats in 1,668 cycles), not met | `dv/tests/top/test_top.py::test_scattered_pool_single_connection` |
| Worst in-order latency of other flows, last beat to first byte at the scanner, while about 1 MiB of drains (five directions of 210,100 bytes) runs on their lane | reported only | 85 cycles (median 51 over 139 packets) | `dv/tests/top/test_top.py::test_latency_during_drains` |
| One direction drained from consecutive and from scattered blocks in the lane alone, 64 KiB and 1 MiB | lane rate | 0.975 and 0.969 of the lane rate | `dv/tests/unit/emit/test_emit.py::test_emit` (drain_single) |
| One-block drains started per lane, 120-cycle DRAM | 14.7 million a second (10% of 65-byte frames late) | 20.1 million a second | `dv/tests/unit/emit/test_emit.py::test_emit` (drain_start_rate) |
| Worst in-order latency on the cut-through queue while a 1 MiB drain runs | reported only | 45 cycles | `dv/tests/unit/emit/test_emit.py::test_emit` (drain_rotation) |
| Lane throughput over 1,024 directions with context-cache misses, frames of 65 to 1,518 bytes, 65 to 200 bytes and 65 bytes, context and replay mode | line rate | line rate, no stall | `dv/tests/unit/emit/test_emit.py::test_emit` (directions_1024, directions_1024_short_frames, directions_1024_65_byte_frames) |
| Scanner-lane stall cycles for one direction's 65-byte and 600-byte trains, context returned after 20 and 100 cycles | 0 | 0 | `dv/tests/unit/emit/test_emit.py::test_emit` (single_direction_trains) |
| Line and branch coverage of the RTL under `rtl/`, less the exclusions of `dv/coverage/exclusions.tsv`, over every simulation of `make test` | 90% each | 98.4% of lines (9,331 of 9,483), 95.1% of branches (32,293 of 33,954) | `make coverage` |
| Cover properties of the bound checkers and bins of the bench's cover counts reached | every one | 69 of 72 cover properties and every bench bin, the three misses declared short (`dv/coverage/expected_shortfall.txt`) | `make coverage` |
| On-chip SRAM in RAM macros | at most 6 Mbit | 7,107,008 bits, not met (see Synthesis) | `make sram` |
| Block pointers popped and freed per cycle, one client with one free a cycle | 1 each | 1.000 and 1.000 | `dv/tests/unit/buf/test_buf.py::test_buf` (sustained_rate) |
| Block-stack DRAM transfers over 1,012 alternating allocations and frees | no thrash | 1 | `dv/tests/unit/buf/test_buf.py::test_buf` (alternating_without_thrash) |
| Lookup requests accepted per cycle on record-cache hits, both ports and port 0 alone | 1 | 0.970 (both ports), 1.000 (port 0 alone) | `dv/tests/unit/lookup/test_lookup.py::test_lookup` (sustained_hits) |
| Flow-table load reached with no refusal, 2^10 and 2^12 buckets, SYNs paced to the stash | 95.4% | 95.4% at both sizes, no refusal, every flow found again | `make measure` (`dv/tests/unit/lookup/test_lookup.py::test_table_fill`; `make test` runs the 2^10 table only) |
| Flow-table load at the first refusal, 2^10 and 2^12 buckets, same pacing | reported only | 98.3% (2^10), 96.3% (2^12) | `make measure` (`dv/tests/unit/lookup/test_lookup.py::test_table_fill`) |
| Single-beat DRAM reads per cycle per port at a 120-cycle latency | about 1 | 0.977 and 0.966 | `dv/tests/unit/mem/test_mem.py::test_mem` |
| Ingress stall cycles for back-to-back 65-byte frames on one port | 0 | 0 | `dv/tests/unit/parse/test_parse.py::test_parse` (line_rate_test) |

The lane-alone drain and rotation figures were read from a run of `python -m pytest
dv/tests/unit/emit` with the same seed, outside `.ci/run`.

### Synthesis

Each row below was read from one run of `make synth BLACKBOX="<units>"` that keeps one unit, or
a group of small units, and leaves every other unit of `cro_parse cro_flow cro_fcache cro_tcpst
cro_emit cro_mem cro_csr cro_age cro_age_sweep cro_age_track cro_seg cro_buf cro_frag` out as a
black box. The cro_flow, cro_seg and cro_emit runs were made on this release's RTL, cro_seg mapped in parts
as `syn/config.mk` sets, and the cro_fcache run on a tree whose cro_fcache is that of this release.
The other rows come from earlier trees. The cro_parse and cro_buf runs were made before cro_frag
was added and before the slot table of cro_parse was halved, and cro_parse was not synthesized
after the one-entry head register of its read-out verdict queue was added (`doc/synthesis.rst`,
Units synthesized alone). The cro_mem run kept cro_mem alone and was made on
this release's RTL. The cro_csr and aging runs (one run) were made with the cro_csr of this
release, and cro_age_track has changed since. The cro_tcpst run was made on cro_tcpst alone, before its result carried `prior`, and
the cro_frag run before its tag ways and free list were narrowed. Paths from and to the units
left out are not timed. Cells are counted after mapping onto ASAP7 RVT cells, and slack is the
worst setup slack at the slow corner (WC) on the netlist before placement, at a clock period of
2,604 ps. Macros and SRAM bits come from `make sram` on this release, which counts the macros of
the elaborated design as `make synth` does.

| Unit | Cells | Macros | SRAM bits | Worst slack (ps) | Failing endpoints |
|---|---|---|---|---|---|
| cro_parse, port 0 | 329,341 | 78 | 343,296 | 683.6 | 0 of 57,007 |
| cro_parse, port 1 | 331,673 | 78 | 343,296 | 682.7 | 0 of 57,007 |
| cro_flow | 368,458 | 89 | 172,992 | 94.2 | 0 of 52,851 |
| cro_fcache | 496,956 | 144 | 4,548,096 | 203.5 | 0 of 92,265 |
| cro_emit | 535,028 | 152 | 625,664 | -2,026.6 | 16,896 of 61,009 |
| cro_seg | 788,009 | 252 | 693,504 | -6,568.6 | 4,823 of 118,886 |
| cro_buf | 111,760 | 12 | 17,664 | 1,085.9 | 0 of 21,102 |
| cro_frag | 220,687 | 17 | 315,392 | 358.6 | 0 of 31,030 |
| cro_mem | 170,243 | 26 | 38,272 | 542.0 | 0 of 21,167 |
| cro_tcpst | 16,904 | 0 | 0 | 1,978.1 | 0 of 6,772 |
| cro_csr | 209,030 | 0 | 0 | 1,272.9 | 0 of 32,904 |
| cro_age | 908 | 0 | 0 | 2,152.4 | 0 of 88 |
| cro_age_sweep | 4,821 | 6 | 8,832 | 1,643.0 | 0 of 1,156 |
| cro_age_track | 23,989 | 0 | 0 | 1,659.7 | 0 of 3,946 |
| Total | | 854 | 7,107,008 | | |

The total SRAM is 1,107,008 bits over the 6,000,000-bit target. `doc/synthesis.rst` (SRAM) gives the
budget by unit against the plan and the changes that would close the rest, with their figures.
One plain `make synth` of this release has finished, in 192 minutes on 8 cores beside a `.ci/run`.
It gave 3,547,004 cells and a worst slack of -6,376.2 ps. Its per-unit figures are not in the
table above, and its worst paths have not been read. With every unit present, paths between units
fail in cro_parse (-656.7 ps), cro_flow (-829.5 ps), cro_fcache (-536.6 ps), cro_mem (-363.9 ps),
cro_buf (-290.0 ps) and cro_frag (-541.2 ps), which meet the clock when synthesized alone.

Four units have been laid out, with `make pnr LAYOUTS="cro_age cro_age_sweep cro_age_track"`
and `make pnr LAYOUTS=cro_tcpst` on this release's RTL. Each passes routing, router DRC and setup
and hold at WC and BC, and its routed netlist passes the gate-level checks. Slack is in ps after
routing, with extracted parasitics and the clock propagated (`doc/synthesis.rst`, Layout results).

| Layout | Cells | Die (um) | Setup WC | Setup BC | Hold WC | Hold BC |
|---|---|---|---|---|---|---|
| cro_age | 874 | 65 x 65 | 1,257.7 | 1,535.2 | 24.2 | 34.8 |
| cro_age_sweep | 4,762 | 79 x 79 | 350.3 | 635.1 | 67.8 | 17.7 |
| cro_age_track | 26,852 | 100 x 100 | 676.0 | 791.6 | 97.0 | 45.8 |
| cro_tcpst | 16,993 | 118 x 118 | 367.4 | 1,124.0 | 43.2 | 17.4 |

## Known issues

Each failing check below stays in the test suite as an expected failure (pytest `xfail` with
`strict=True`), so it does not fail CI, and a fix shows up as an unexpected pass. The rows R22 to
R30 are described in `doc/design_review.rst`, and the cases of the out-of-order path are kept with
their stimulus in the unit and top-level tests named.

| Issue | Reason |
|---|---|
| A stored reassembled datagram is copied, not linked: the store engine of its port reads the chain into its payload buffer, the plan writes the bytes to newly reserved blocks and the chain is freed (`doc/seg.rst`, Reassembled datagrams). Internal rule 6 asks for the chain to be linked into the segment array, with buffered bytes copied into the datagram's blocks under first-wins | not yet built, because the commit writes the segment array's entry before the store engine reads the chain, and the entry's tail fields need the chain's second leaf, its last block and the TCP header length, which neither `seg_op_t` nor the plan builder has. A link needs either a read of the chain's leaves by the plan builder or more chain fields in the request from cro_frag and dispatch (`doc/seg.rst`, Limitations). Until then a stored datagram needs its blocks twice and can be refused where a link would need none. The top-level cases of rule 6 (`test_top_frag.py::test_frag_bridges_first_wins`, `test_frag_bridges_last_wins`, `test_frag_surrounds_*`) check the delivered bytes and events, which a copy also gives |
| The chain of a datagram is read one block at a time while the port's store stream is held, so the stored packets of that port wait about one DRAM round trip per block of the datagram | not measured |
| A reassembled datagram whose lookup deletes an old flow that holds segments or an open stream (expiry, or a SYN datagram on a reset or closed flow) is not stored, where internal rule 5 has it stored under the new flow (`test_top_frag.py::test_frag_recreate_expired`, `test_frag_recreate_reset` and `unit/tcpst/test_tcpst.py::test_tcpst_random_strict`, expected failures; `test_tcpst_random` runs the same stream with the rule-5 steps set apart and must pass) | cro_tcpst gives it the deletion as its one segment operation; the chain is returned and its bytes are skipped. Storing it needs cro_tcpst, dispatch and cro_seg to carry a deletion and a store in one operation, as they do for an initial SYN |
| Dispatch's main queue waits at its head while only the wait slot kept for drain-done reports is free, so seven deletions waiting for room in cro_seg or recreates waiting for a handle, with sixteen results queued behind, stop cro_fcache through `dispatch_space` | drain-done reports go on through their own queue and the kept slot; no test reaches this state (`doc/flow.rst`, Known limitations) |
| An array that owes only a gap marker when a drain-done report, a plan report or a pop empties it is kept until the next packet or pressure flush of its direction | only such a result is written into the record and can take the marker (drain-done reports carry no record fields) (`doc/seg.rst`, Limitations). Returning an array with the marker, the marker counting no `STAT_GAP_BYTES`, and the FIN of refused in-order bytes ending its stream are built (`unit/seg` `owed_gap`, `test_top.py::test_owed_gap`) |
| A picked-up flow whose only direction has closed at its FIN is aged by the half-open timeout | a closed direction does not count as established or picked up |
| A direction whose drains cannot start, because the scanner takes no beats or a drain waits for its cut-through count, holds at most nine segments at or before the in-order point (about 9 x 1,023 blocks of in-order bytes), and its next in-order packet that needs an entry is then refused with `REASON_NO_BUFFER` and `EVENT_NINTH_HOLE` and skipped with a gap marker | a segment at the in-order point that a store could take past its entry's 1,023 blocks or 262,143 bytes is closed, and keeps its entry until its drain has finished (`doc/seg.rst`, Root at the in-order point). The unit case `unit/seg` `nine_closed_segments` reaches the nine segments and the refusal. At the top level `test_top_stall.py::test_stall_nine_segments` reaches them with pieces of 8,960 bytes and checks the refusal, the event and the gap marker |
| A store plan that waits for the direction's previous plan holds the run stage of its port's store engine, so later plans of other directions on that port wait as well, where internal rule 4 parks only the waiting direction | the run stage executes the plans of a port one at a time in slot order (`doc/seg.rst`, Store plans, rule 1); the cost was not measured |
| `EVENT_QUOTA_FLUSH` of flow 0x11 direction 0 in `test_top_stall.py::test_stall_random_1` carries 486 blocks where the model gives 483, so the check `test_stall_random_1_queued` is an expected failure. The rest of the case must match the model and passes | the RTL follows the specification: the event's detail is the direction's block count, which holds queued bytes not yet drained (`doc/interface.rst`, `doc/seg.rst`). A probe of cro_seg showed a drain of 665 in-order bytes in 3 blocks still running at the flush, besides the 483 blocks after the in-order point that the model counts. The model takes drains as instantaneous and cannot give that count. An exact expectation would need the order of the direction's drains and commits in cro_seg, which the bench does not record. The earlier mismatch of `test_stall_random_2` (511 against 497 blocks) no longer occurs, because that run has no quota flush since the dispatch front registers changed the timing |
| The block count that cro_seg reports to cro_age leaves out the earlier leaves of a running drain from the store that passes them, before the drain slot has freed them, so with a slow scanner the count is below the blocks held | cro_seg gets no report of how far a drain has freed its blocks |
| One run of `test_scattered_pool_single_connection` on an intermediate tree, whose stimulus had out-of-window refusals in a direction holding a segment array, ended with `STAT_FREE_SEG_ARRAYS` at 1,023 of 1,024 | not reproduced on this release: `dv/tests/top/test_top_buf.py::test_out_of_window_refusals` sends packets beyond the window, RSTs beyond the window and payload past a held or reached FIN into directions holding holes, draining on a slow scanner or holding a FIN, and all three gauges return to their reset values. Which array state each refusal met was not observed, and the cause on the intermediate tree was not traced |
| The deadlock of datagrams completed in a random order (`test_top_frag.py::test_frag_sixteen_last_shuffled`, `::test_frag_random_split`) depends on timing: the reported stimulus alone did not deadlock the previous release, and `test_frag_next_segment_close` found the lost segment only for delays under 130 cycles | the tests add the segments and delays that made the previous release fail with two stimulus seeds |
| The way or stash slot of a deleted flow is freed by evicting its line at the deletion, or at the end of the displacement chain that has pinned the line; a displacement attempt that reads the bucket before the invalid record has left the write-back buffer finds the way in use | a deletion replayed from merged requests frees the way at the miss entry's last replay (`doc/fcache.rst`, `dv/tests/unit/lookup/test_lookup.py::test_lookup_deletions`, deleted_by_merged_replay) |
| With Verilator's random initial state of seed 5 (`CRO_SEED=5`), every top-level test stops at time 0, before any frame, on `cro_parse_chk.a_frag_is_fragment` (for example `test_top.py::test_fin_without_payload`) | the checker sees a random `frag_valid` while the synchronized reset still holds its random initial value; seeds 1 to 4, 6, 2024 and 12345 do not show it, and the suite's seeds are not affected. Not traced |
| The block fill with the responder's ACK after every handshake (`dv/tests/top/top_buf_tb.py`, 48 flows, stimulus seed 3, initial state 12345) stopped once with 109 frames not sent and 66 frames owed on pass-through, both lanes idle | seen in one run outside the suite on a tree before the free-port change of this release; it has no pytest node and was not traced |
| In `cro_fcache_decide` the last replay of a miss entry evicts a deleted line without checking whether a displacement chain has pinned it, where the deletion drop waits for the unpin | found by reading; a wrong DRAM record would need the chain's write to trail the replay's write-back by about four cycles, and no case builds it |
| The `REASON_OLD_DATA` answer of cro_seg for a packet behind the array's record leaves `last_seen` unchanged through the same decode in dispatch as the answer after a quota flush | no test reaches that answer |
| 19 of the 119 RTL files differ from the output of `verible-verilog-format` with its default settings (for example `rtl/seg/cro_seg.sv` and `rtl/tcpst/cro_tcpst.sv`) | found by running the formatter over `rtl/`; the project keeps no formatter settings and `make lint` does not run it |
| Verilator reports `UNOPTFLAT` for `lock_valid` in `cro_flow_disp` in the lookup builds | a bit-level false loop; `make lint` passes and the simulations are unaffected |
| The Murphi model of the store engine's plan order (`dv/murphi/seg_plan.m`, `make model`) holds the plans of one direction in buffer slots of a whole plan each, so the hold's effect on the plans of other directions and on buffer room counted in beats is argued in `doc/model.rst`, not model-checked | the model is kept to the smallest size at which a late datagram meets the packets behind it; the run of six plans has 174,877 states and larger ones were not tried |
| While a datagram of a port waits for its `after` plan and its chain read, the store-stream packets of that port with younger plans wait at their first beat, and behind them the port's read-out | the datagram's payload is ready only once its chain is copied, one block read at a time; the cost is not measured |
| By reasoning, not reproduced: dispatch completes its lowest wait slot first, so packets of different directions can enter one port's store stream out of creation order, and two store engines each holding a packet behind an older plan queued behind the other's head could wait for each other; and a datagram's wait for a packet held in its port's ring behind a fragment frame could last for good once eight datagrams are outstanding and cro_frag has stopped taking fragments | no test reaches either state |
| Line rate is not met at 10% out of order: 234 and 556 backpressure cycles in 30,517 on this release (0.514 and 0.504 beats per cycle accepted; `make measure`, `test_line_rate_out_of_order[10]`), after two attempts (1,454 and 250 before them, 729 and 883 on an earlier release) | measured with a queue probe (`CRO_PROBE=1`, `dv/tests/top/top_probe.py`): ingress stops only when a port's packet ring fills behind a frame whose verdict is late, and each stall starts with dispatch's seven data wait slots out to cro_seg, whose plan builder waits for commits that miss the segment-array cache (a new array on a line holding another modified array, or an array evicted while its plan is built). The first attempt let a new array replace a modified line in the pipe and queued requests for a line being fetched in their fetch slot (`doc/seg.rst`, Array pipe), giving 840 and 329. The second took drain-done reports straight into dispatch instead of through the lookup, and lets retried commits, reports and pops ahead of second passes in cro_seg, giving 623 and 944 on its own tree and 729 and 883 once merged. A tree with the drain-done change and the first attempt, without the retry order, met the target (0 and 0), but that tree hung in `test_block_fill_seed_2024`, which the retry order fixes. Next steps not tried: keeping a line whose array is in the plan builder, and set associativity |
| `test_top_mixed.py::test_mixed_fragments` fails at the length `make measure` runs (`CRO_MEASURE=1`, 64 flows a round): `STAT_EVENT_OVERFLOWS` reaches 119 and events of kind `EVENT_RETRANS_DIFFER` that the model raises are missing. It fails the same way at commit be99488, before the changes of this release. The length of `make test` passes | events that find the queue full are lost and counted, as the specification allows, and the testbench expects every event the model raises. Whether the bench reads the queue too slowly at this length or the queue fills for another reason was not traced |
| On-chip SRAM is 7,107,008 bits in macros, 1,107,008 over the 6 Mbit target (`make sram`, R25) | the record cache takes 4.55 Mbit; the store payload buffers, plan rings, drain read rings, lane side stores and the wider lane FIFOs were not in the budget, and small arrays of 16 or fewer entries leave most of their macros empty. The proposals of `doc/synthesis.rst` (the store engine reading from the packet ring, and the cro_seg and cro_emit arrays) would save about 394 kbit and leave about 766 kbit. A 256-beat packet ring would save 262,144 bits more, but it fills behind the store path at 5% out of order (502 and 41 backpressure cycles in `test_line_rate_out_of_order[5]` under `make measure`) |
| Lookup requests on record-cache hits are accepted at 0.970 a cycle from both ports, against one a cycle before the tag read took its own stage (`test_lookup.py::test_lookup`, sustained_hits, which requires 0.95) | admission stops while a data write queue is long, and the queues fill more often with the extra stage for a reason not found (above). Both ports at line rate need 294 million requests a second, 0.766 a cycle |
| Longer runs of the random bench of cro_seg fail checks that the default seeds of `make test` pass. A sweep of seeds 21 to 40 and serial seeds 23 and 24 at 4,000 operations (`SEG_RANDOM_SEEDS`, `SEG_RANDOM_SERIAL_SEEDS`, `SEG_RANDOM_OPS` of `unit/seg/test_seg_random.py::test_seg_random`) fails seed 24 on this release, where the bench's model raises "9 segments" while it builds a packet. Which seeds fail moves with the timing of the pipe, and the same sweep on the RTL before the array pipe had four stages also failed on a drain popped as live while an in-order packet with a FIN was in flight, whose extension then carried end_of_stream, and on one packet refused with reason 15 where the model stores it | the first two are in the bench: its model, and its pop check, which excuses the race above for abort only. The refusal was not traced |
| The cro_seg unit testbench drives the control half with a stand-in for the store engine; the two halves run together only at the top level | the store engine has a unit testbench of its own (`dv/tests/unit/seg_store`) |
| The top-level bench walks only arrays written back to DRAM when it checks block ownership; arrays held in the 32-line cache are not walked, nor arrays whose write-back reached DRAM in more than one burst | the walk reads the DRAM image, and the shadow takes an array image only from a single four-beat write. A write of a client of higher priority can win the port between the beats of a write-back (`doc/mem.rst`, Write path), which is legal and splits it. In `test_top_cover.py::test_root_node_full` a context write split the full root's write-back in this way, so the test now opens its 40 evicting streams before their out-of-order segments are sent |
| A drain whose direction has left the context cache waits at the ring head for its slot read when its slot flag is set, and the drains behind it wait too | the ring is read in order and drains do not prefetch their context |
| One direction drains at 0.975 (64 KiB) and 0.969 (1 MiB) of the lane rate in the lane alone at a 120-cycle DRAM latency (`python -m pytest dv/tests/unit/emit`, drain_single), and at 0.721 beats per cycle at the top level from a scattered pool on this release (0.760 on the previous release; 0.758 on an earlier release after two attempts, 0.747 before them), 1,202 beats in 1,668 cycles where the lane rate within 5% plus 300 cycles allows 1,562. The stimulus of this release sends the responder's ACK before the out-of-order segment, which a SYN+ACK window that is no longer scaled requires, and the figure's change with that stimulus was not analysed (`python -m pytest dv/tests/top/test_top.py::test_scattered_pool_single_connection`, the length `make measure` uses) | in the lane alone the 128-beat read ring holds about 32 block reads against a loop of about 132 cycles. At the top level the drain read client never waits at cro_mem. The span includes 271 cycles from the fill packet's first beat to the first drain beat (a leaf read, then a block read), the leaf chain gives at most 124 beats every 127 to 132 cycles, and after each leaf gap the block reads of the next leaf are issued one a cycle, fall due faster than the client's response path returns them and come back in any order, so the in-order ring waits 90 cycles in all for its head block (`doc/emit.rst`, Reads in flight). The figure moves with the stimulus timing: over stimulus seeds 1, 2, 3 and 12345 the drain took 1,662 cycles on average on the previous release, 1,610 with cro_mem's hold of writes behind granted reads and 1,634 with dispatch's front registers as well. The spread comes from a drain block read whose write ID matches a free-stack write, which waits 9 to 43 cycles for that write's B, and the hold of granted reads stalled no write during any of those drains. Reads paced to the lane rate were not tried. Chaining the next leaf from its header cost the unit case with reads returned in any order 0.900 to 0.852 of the lane rate |
| cro_frag handles one fragment at a time, so two ports of small fragments are taken at 0.0296 fragments a cycle (about 34 cycles a fragment) at a 40- and a 120-cycle DRAM latency (`dv/tests/unit/frag/test_frag.py::test_frag`, small_fragments_latency_40 and small_fragments_latency_120), a port's read-out waits at a fragment until cro_frag takes its payload, and the lookup pipeline takes at most four reassembled datagrams at a time | fragments of different datagrams are not handled in parallel, a fragment whose descriptor is not among the four cached ones waits a DRAM round trip for it, and cro_flow holds four datagram descriptors, because parked and replayed requests are rebuilt without one |
| cro_frag's tags and free list take 315,392 bits of macros (310,320 bits of array, the stash in flops) by `make sram`, against about 200 kbit planned | the macros are filled by rows of 256 bits, and a tag way that holds the descriptor index, the other row, a 15-bit signature and a 14-bit opening stamp takes 51 bits (`doc/frag.rst`, Limits) |
| The background sweep probes every valid record older than the shortest nonzero timeout on each pass, so a flow idle for longer than that but within its own timeout is looked up, and fetched into the record cache when it is not cached, once per pass; the stale DRAM copy of a deleted flow is probed until its line is evicted, which is at the deletion or at the end of the chain that pinned the line, and a DRAM copy last seen 2^24 or more ticks ago looks young | the DRAM copy of a cached record can be of another timeout class, because the record cache writes back only on eviction |
| Flows whose record sits in the 64-entry stash are not reached by the background sweep, and the sweep reads at most one bucket every 15 cycles at a 120-cycle DRAM latency | the sweep reads the DRAM buckets only, with eight reads in flight |
| Near full load the table takes new flows only as fast as the stash empties, so `test_table_fill` paces its SYNs to the stash, and a burst of new flows larger than the free stash entries is refused | one chain is searched and carried out at a time and every step costs a DRAM round trip |
| About 60 kbit of lookup state stays in flip-flops: the data write queues of the record cache (33 kbit), the write-back buffer (6 kbit) and the keys of the stash and the miss entries (10 kbit each) | a write queue takes two writes a cycle, and neither a queue nor the write-back buffer is larger than the 4,096 bits up to which the RAM wrappers keep an array in flops; the stash and miss-entry keys are compared with every lookup in one cycle (`doc/fcache.rst`, Registers and RAMs) |
| cro_parse, cro_flow, cro_fcache, cro_buf, cro_tcpst, cro_mem, cro_csr, cro_frag and the aging modules meet 2,604 ps before placement, each timed with the other units left out; cro_emit and cro_seg fail (below). The one whole-design run of this release (Measured results, Synthesis) fails in six of those units on paths between units, not yet read | a whole-design run on an earlier release was stopped after about three hours while abc mapped cro_fcache. cro_seg is now mapped in parts (`syn/config.mk`, `SEG_PARTS`): a run of the whole unit was killed with abc out of memory after 39 minutes, and the run in parts took about 20 minutes and 2.3 GB |
| cro_emit fails 2,604 ps before placement: worst slack -2,026.6 ps with 16,896 of 61,009 endpoints failing on this release's cro_emit, against -2,040.4 ps (16,234 of 61,003) on a cro_emit before the drain reads chained the next leaf read from a leaf header (`make synth BLACKBOX="cro_parse cro_flow cro_fcache cro_tcpst cro_mem cro_csr cro_age cro_age_sweep cro_age_track cro_seg cro_buf cro_frag"`); the best figure of two attempts is -1,357.9 ps with 7,284 of 68,527 failing, on a separate tree | the worst paths run from the side-queue stage of a lane through the context cache's claim into its prefetch queues, references and tags. The first set of fixes (read addresses from flops, allocation a cycle later, side queues written through a register, a drain ring with three output entries) gave -1,357.9 ps. With drain-done reports now taken straight into dispatch it passes both block-fill cases, but then `test_top_mixed.py::test_mixed_plain` and `test_mixed_fragments` find no segment array written back, so their check of the array order in DRAM cannot run; that was not analysed, and the fixes are not in this release. A registered claim (claims leave the lane from a register and are granted a cycle later) was built on a separate tree: with it `test_block_fill_seed_2024` stops after its fill phase, cause not found, and its synthesis was stopped with abc holding 9.9 GB after 67 minutes, so it gave no timing |
| cro_seg fails 2,604 ps before placement: worst slack -6,568.6 ps with 4,823 of 118,886 endpoints failing on this release's cro_seg (`make synth BLACKBOX="cro_parse cro_flow cro_fcache cro_tcpst cro_mem cro_csr cro_age cro_age_sweep cro_age_track cro_emit cro_buf cro_frag"`) | the worst paths run from the fetch slots of `cro_seg_miss` through the fill image and the owner test into the decision register of the array pipe's stage 2, 252 cells deep, 227 of them in the case decision (`cro_seg_decide`). Stage 3, which applies the decision and writes the line, fails by up to 1,699.2 ps. The case decision must be spread over more than one cycle (`doc/synthesis.rst`) |
| The re-read answer of cro_parse now comes straight from the slot-table RAM output into cro_flow | that path has not been timed at the top level |
| The fakeram macros of ASAP7 have no defined read behaviour, and the RAM wrappers rely on a macro holding its read data through write and idle cycles | the simulation models in `dv/tb/macros` follow that rule; a real RAM library must be checked against it |
| Block ownership in cro_buf is checked by `make formal` to a depth of 13 cycles only, the stack spill and refill path is outside the proofs, and no answer-latency bound is proved | the induction step of the ownership tasks was not decided in 10 minutes, and 16 numbers cannot fill the rows a spill needs |
| cro_seg's plan builder is checked by `make formal` on arrays of one segment (every build) and, for ownership, to 20 steps on two; the line writes of the array pipe are proved for every input, assuming the builder's result | larger arrays were not decided by yices, bitwuzla or abc in runs of up to five minutes; the simulation checker `cro_seg_order_chk` asserts all these properties at full size |
| cro_buf does not flag a free of a number that is not held, its four refusal counts have no statistics counter in the register map, and a 39-block reservation that finds the staging queue empty waits 43 cycles for its grant | pops carry no valid signal, so a granted pointer must be staged before the grant |
| Every context return and replay update is written through to DRAM | the context cache keeps no dirty lines, so evictions need no write-back |
| cro_mem needs a DRAM controller that returns the beats of one read burst together | per-client burst order depends on it; the checker asserts it |
| By reasoning, not tested: a granted read holds off writes to its write ID on its port until its AR handshake, and a held write's age counter clears, so reads to one write ID granted back to back can hold off a write to that ID for longer than the bound of `doc/mem.rst` (about `AGE_LIMIT` plus 13 grants) | the read-after-write order on AXI needs the hold. The arbiter gives the write no priority over later reads of its write ID |
| With Verilator's random initial state of seed 7 (`CRO_SEED=7`), `dv/tests/unit/mem/test_mem.py::test_mem` stops at 3 ns on `a_rdata_held` of the write data RAM of port 0 (`u_mem.g_port[0].u_wr.u_w`), and did so on the release before cro_mem's hold of writes behind granted reads | the checker samples the RAM during reset from a random initial state; the other tests of the unit were not run with that seed on this release, and the cause was not traced |
| No mutant is waived on an argument. m004, m006, m008, m015 and m016 survive their tests and are proved equivalent with eqy, and `make mutants` runs each proof again (`doc/verification.rst`, Mutants). The proof of m015 is made inside a harness that clears the slot of a control request, and that the design's readers ignore this slot rests on reading their source, not on a tool (the m015 mutant also passed the 73 top-level tests of `test_top_age.py`, `test_top_fin.py` and `test_top_frag.py`); m016's harness likewise stands for `cro_flow_table`. m013 and m015 had left the table when their lines were rewritten and are back with their first faults on the lines that now do the same job; m013 is killed by `test_emit`. m019's job, the head pointer of the record cache's in-flight list, no longer exists | a proof at the level of `cro_flow` does not close, because parked and replayed requests hold slots for an unbounded time, and a proof of the arbiter with every request field compared split into 4,559 partitions of about 5 s each |
| Two lint waivers were added with the reason the existing ones give (a build reads whole file lists, so package items that only other units use are expected): Verilator `UNUSEDPARAM` on `cro_seg_pkg.sv` and slang `-Wno-unused-package-subroutine` | as stated |
| The proof configurations of `rtl/proof_builds.txt` are elaborated by `make elab` but not linted | they raise unused-bit and unused-parameter warnings, and a waiver for them has not been granted |
| `make pnr` fails: ten of the fourteen layouts (cro_buf, cro_mem, cro_csr, cro_frag, cro_parse_0, cro_parse_1, cro_flow, cro_fcache, cro_emit and cro_seg) have not been run, so those units are timed before placement only, and plain `make pnr` has not been run end to end on this release | each is past 100,000 cells, and the layout memory estimate (`doc/synthesis.rst`, Checks) refuses it on a machine of 24 GB: 34.5 GB for cro_buf and 52.1 GB for cro_mem from their `make synth` cell counts alone. No unit has been built at reduced sizes, because most of their sizes are package constants of the specification. The four layouts that fit pass (Measured results) |
| The netlist of `make synth` has not passed the gate-level checks, and no top-level test has run on a netlist of the whole design | `make pnr` runs that check only with every layout present, and Icarus would need about 43 GB for it (`doc/verification.rst`, Gate-level checks). Each routed unit netlist passes both checks inside the RTL of `cro_tre` |
| `dv/gls/run.sh --check test --top cro_parse` fails without running | cro_tre holds two cro_parse instances, and the test check places one netlist in one instance only; it is not implemented for cro_parse, whose layouts have not been run |
| The logic of `cro_tre` outside its units (reset synchronizer, statistics mapping, AXI flattening, about 95 cells) is in no layout | every layout takes one unit; those cells are timed by `make synth` only |
| Three cover properties (`cro_fcache_chk.c_miss_entries_busy`, `cro_fcache_chk.c_miss_in_write_back`, `cro_flow_hazard_chk.c_park_slots_full`) are never reached by `make test` and are declared short in `dv/coverage/expected_shortfall.txt` | no test aims at all 64 miss entries busy, a lookup of a record between its eviction and its write to DRAM, or every park slot taken |
| slang reports useless casts in `cro_ram_1r1w_macro` for parameters other than the defaults | `make lint` checks the default parameters only |
| The top-level bench writes its cover counts from a private hook of cocotb 2.1 (`RegressionManager._test_complete`) | a failed test must also write its counts; the hook may change with a cocotb upgrade |
