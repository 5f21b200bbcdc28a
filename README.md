# Omegna-LPM

Omegna-LPM is an algorithmic longest-prefix-match engine for IPv4 and IPv6 forwarding. It answers one lookup per
clock at a fixed latency of 56 cycles, over 4,096 VRFs and prefixes from /0 to /128. The table is held as
address-block bins found through a perfect hash, with up to four hybrid trie-trees per bin, in eight levels of
SECDED-protected on-chip memory. Software updates the table without stopping lookups by posting commands on a ring in
host memory. The method follows "SHIP: A Scalable High-performance IPv6 Lookup Algorithm that Exploits Prefix
Characteristics" (Sections IV and V). A key may also ask for a lookup of its source address, for a loose unicast
reverse-path-forwarding (uRPF) check, at half the lookup rate. A route may name a weighted ECMP group, and the block
then returns one member's result index, chosen from a flow hash that the key carries.

This is release 1.2: release 1.1 with weighted ECMP member resolution. Every target of the requirements is met by the
figures under Measured results, each with the make target that measured it, and the known issues list the weaknesses
that remain.

```
 keys --> om_kin --> om_dir ------> om_eng 0..3 (8 levels) --> om_res <--> om_ecmp
  AXI4-S     |  ^       |   roots      | requests ^ words        ^   |      (groups, members)
             |  |       +-> om_spt ----|----------|--------------+   +--> results, AXI4-S
             |  |                      v          |
             |  | tokens            om_mem (8 levels x tiles, ECC, scrub)
             |  |                      ^ posted and commit writes
             |  +------- om_upd -------+--> om_dir, om_spt, om_ecmp
             |              ^ AXI4 master: command and completion rings
             +---------- om_csr <-- AXI4-Lite; irq
```

## Features

- One lookup per clock, no stall inside the pipeline, one fixed latency of 56 cycles for every key and table, with
  or without uRPF, resolved through an ECMP group or not.
- IPv4 and IPv6 keys with a 12-bit VRF; bin width per family from 8 to 24 bits.
- Perfect-hash directory with two displacement banks and 16,384 bin records; four group engines walking trie nodes
  with Selective Node Merge (strides 1 to 10, up to five LtoH and five HtoL entries, nodes that skip bits) and reduced
  D-tree leaves (suffix widths 0 to 127, packed child leaves, continuation words).
- 256-entry short-prefix table and 8,192 VRF defaults.
- Loose uRPF: a key with its URPF bit set takes two lookup slots in consecutive cycles, the destination and then its
  source address in the same VRF, so both answers come from one version; its one result carries both answers and a
  verdict (pass, fail, or unknown on a poisoned source walk), with an option to pass on the VRF default and a
  register-set range of discard result indices that fail, for source-based blackhole routes.
- Weighted ECMP member resolution: result indices in a register-set window of 4,096 name groups; a group table
  (4,096 entries of base and size) and a member table (16,384 slots of 20-bit result indices, two per SECDED word)
  in om_ecmp; the slot base + ((mixed hash x size) >> 16) from a 16-bit flow hash mixed with a seed register, so a
  member's share of the flows follows its number of slots; empty groups reported as such; group entries written as
  commits and member words posted or committed one word at a time, so a group changes make-before-break or one
  member at a time without a mixed state.
- Hitless updates from a command ring: posted writes in idle memory cycles, commits gathered into groups that one
  token carries through the pipeline, so that every lookup answers from exactly one version; node commands whose
  commit targets (up to four, at distinct levels) go into force in one group, or not at all if the command is cut;
  fences whose completions are written in ring order once their tokens have drained, without holding back the
  commands behind them; halts on malformed commands; soft ring reset.
- SECDED (72,64) on every RAM, poisoned misses on uncorrectable errors, a scrubber per RAM that keeps its pace at full
  load and under a steady update stream to its tile or RAM, an error log with a held uncorrectable address per RAM, counters and an interrupt.
- Geometries: full (16 tiles of 1,024 words per level, 4,096 groups, 16,384 member slots), simulation (16 tiles of
  256 words, 1,024 groups, 4,096 slots) and place-and-route (2 tiles of 256 words, 256 groups, 1,024 slots), selected
  by parameters of `om_top`.

## Key and result

The key is one 304-bit beat and the result one 96-bit beat. The specification (`doc/interface.rst`, Key and result
packing) gives every field and rule.

| Stream | Bits | Field |
| --- | --- | --- |
| key | 127:0 | destination address (IPv4 in 31:0) |
| key | 143:128 | tag |
| key | 155:144, 156 | VRF, family |
| key | 157, 158 | uRPF request, allow the VRF default |
| key | 287:160 | source address |
| key | 303:288 | flow hash |
| result | 19:0 | result index (the member's when resolved) |
| result | 27:20 | matched length |
| result | 29:28 | status: miss, hit, poison, empty group |
| result | 30 | resolved through an ECMP group |
| result | 47:32 | tag |
| result | 79:48 | source index, length and status, uRPF verdict |
| result | 91:80 | ECMP group number |

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one folder per unit, localparam include files in `rtl/include`, file lists `rtl/om_top.f` and `rtl/om_sva.f` (bound SystemVerilog checkers) |
| `dv/` | cocotb testbenches (`dv/unit`, `dv/tb`, `dv/top`), the Python reference model (`dv/model`), test inputs (`dv/tests/cases`), the test list `dv/tests.txt`, known issues `dv/known_issues.txt`, the cover-point merge, mutants (`dv/mutants`) |
| `doc/` | `interface.rst` (the specification of ports, registers, formats and ordering), `architecture.rst`, `design_review.rst` |
| `formal/` | Proofs (SymbiYosys) and their runner |
| `model/` | Murphi models of the update-ordering protocol |
| `sw/` | C register header `om_lpm_regs.h` |
| `syn/` | Timing constraints; `syn/pnr` holds the layout configuration and its report reader |
| `tools/` | The tool layer: which tool runs each step, and how (see `tools/README.rst`) |

## Building and testing

The test command is

```
make lint test elab
```

`lint` runs Verilator (`-Wall`) and slang on the full, simulation and place-and-route builds of `om_top`; `test` runs
every unit and top-level test of `dv/tests.txt` on the simulator and prints `N passed, N failed`; `elab` checks the
full design for latches, combinational loops and undriven or multiply driven nets in synthesis. `.ci/run` installs
what it needs and runs these, with `model-test` (reference model self-tests), `formal` (proofs; a bounded run is
reported as bounded) and `mutants`, then `cover` (merges the test-plan cover points that the top-level tests counted
and fails on a point at zero or a missing report) and `coverage` (below). `formal` runs first, on its own, because its solvers
time out when they share the machine with the tests and mutants. `mutants` (on half the cores) and `coverage-models`
(the Verilator models of the coverage runs, below) then run beside `test` at the same priority, and lint, `elab` and
`model-test` at a lower one; `cover` follows the tests, and `coverage` the tests and the model builds. Other targets: `fit`
(table fit at full geometry), `model` (Murphi models, including runs of superseded rules that must find their
counterexample), `synth` (full-geometry synthesis for ASAP7 at 400 MHz), `pnr`, `pnr-UNIT` and `pnr-gate` (layout unit
by unit, equivalence of each routed netlist, gate-level tests). The tools and their versions are listed in
`tools/README.rst`.

`make pnr` takes the place-and-route geometry of `om_top` (two 256-word tiles per level, RAM wrappers on the ASAP7
fakeram and fakeregfile macros) through synthesis and the stock OpenROAD flow at 400 MHz, timed at the slow (WC) and
fast (BC) corners with separate minimum and maximum delays on every port. After synthesis this build has 819,182
cells, so it is laid out unit by unit from one configuration and the constraints of `syn/om_top.sdc`: om_kin, om_dir,
om_spt, om_eng (one of four engines), om_mem_level (one of eight levels), om_res, om_ecmp, om_upd and om_csr. The glue of
`om_top` and of `om_mem` around its levels is not laid out. A unit passes when its setup slack at WC and hold slack
at BC are not negative, the router reports no DRC violation, every net of the final layout is routed, and the routed
netlist is proved equal to its RTL. Routing is judged on the final layout by two checks: OpenROAD reads the DEF that
the flow writes (`syn/pnr/routed_nets.tcl`) and counts the nets of two or more pins that have no wire or via, and the
router's wiring check counts the opens and other faults in the metal of each net of the final database (see
`tools/README.rst`). Both counts must be 0. The first alone misses a net whose wire is broken, which the second finds.
A check that does not run, or a report that is missing, cut short or holds a line that is not read, fails the unit
(`syn/pnr/layout_figures.py`). The detailed router's own log and DRC report give no count of unrouted nets.

`make pnr-gate` synthesizes the whole of `om_top` at the same geometry and runs two tests on its netlist, with the
ASAP7 cell models and the simulation models of the RAM macros. The reset test (`syn/pnr/om_top_gate_tb.sv`) starts
every register at x in the simulator and checks that every control output is known in reset and over the clearing
sweep after it, and that the key port opens once lookups are enabled. The table test (`netlist_table` of
`dv/tests_netlist.txt`, `dv/top/test_top_netlist.py`) runs the top-level testbench through the ports: reset and
clearing sweep, a 400-route table loaded through the command ring and closed by a fence and its completion, 7,200
lookups, sixteen rounds of route changes under lookups (about half of all keys with uRPF), each closed by its own
fence and completion, and the counters. A quarter of its routes name ECMP groups (24 groups with members, some
empty), and each round also moves two groups to new slot blocks and rewrites one member word of two others in place, with every result checked against the reference model. It runs on the simulator's two-state compiled model
from a random start, because the four-state simulator took over half a second per cycle with the cocotb testbench on
this netlist (see `tools/README.rst`). The target fails when either test fails, crashes or times out. A shorter run
of the same test (1,800 lookups and four rounds) is part of `make test`, on the RTL at the same geometry
(`top_netlist_table_pnr`).

`make coverage` runs every test of `dv/tests.txt` on Verilator with line and branch coverage, in parallel, and reports
the lines and branches covered in each unit (the simulation models of the RAM macros and the bound checkers are left
out). It fails when a test fails, a coverage file is missing or a unit is under 90% of its lines or its branches after
the waivers of `dv/coverage_waivers.txt`, each a file, a line range and a reason. The report also gives each unit's
figures without the waivers, and `build/coverage` holds the list of uncovered places and the annotated sources.
Verilator counts the statements and branches of procedural blocks only, so continuous assignments are not measured.
The constant functions of the common headers, which the RTL evaluates only at elaboration, are run on driven inputs
by their own unit test (`common_functions`).

`make coverage-models` builds every Verilator model of those runs without running a test, the largest first and
`COVERAGE_BUILDS` at a time (2 unless set), so that `make coverage` finds them up to date. With 4 compile jobs a
build, the 39 models of release 1.1 took 23 minutes two at a time and 17 minutes four at a time (6,470 and 6,280 s
of CPU time), the two builds of `om_top` 11 to 17 minutes each, on this machine shared with other work. Release 1.2
has 43 models; in its clean `.ci/run` they were done 37 minutes after the run started.

The last run of `make coverage`, inside `.ci/run` on a clean clone, gave the figures below. The waiver list is
empty, so the figures with and without waivers are the same. The places left uncovered are the default arm of
om_upd_dec's state machine, which no state reaches, and the saturation of om_csr's interrupt-coalescing age counter
at 65,535 cycles.

| Unit | Lines covered | Branches covered |
| --- | --- | --- |
| om_kin | 61 of 61 (100%) | 22 of 22 (100%) |
| om_dir | 221 of 221 (100%) | 94 of 94 (100%) |
| om_spt | 93 of 93 (100%) | 38 of 38 (100%) |
| om_eng (with om_tnode and om_leaf) | 196 of 196 (100%) | 68 of 68 (100%) |
| om_res | 101 of 101 (100%) | 60 of 60 (100%) |
| om_mem | 223 of 223 (100%) | 100 of 100 (100%) |
| om_upd | 667 of 668 (99.9%) | 254 of 254 (100%) |
| om_csr | 293 of 294 (99.7%) | 67 of 68 (98.5%) |
| om_ecmp | 117 of 117 (100%) | 52 of 52 (100%) |
| om_top | 55 of 55 (100%) | 8 of 8 (100%) |
| common | 151 of 151 (100%) | 60 of 60 (100%) |

## Measured results

| Figure | Target | Measured | Target of make |
| --- | --- | --- | --- |
| Key-to-result latency | at most 56 cycles, one value | 56 cycles for every result checked, with and without uRPF, resolved through an ECMP group or not, the value that GEOMETRY gives | `make test` (every top-level test reads GEOMETRY and checks each result) |
| Bytes per prefix, 256k IPv6 + 64k IPv4 at full geometry | at most 14 | 11.90 | `make fit` |
| No intake stall at 75% offered load with updates; node-word writes, mostly posted stream. In this row and the four below every route names an ECMP group, so every hit is resolved, and a stream of member words (posted blocks and committed single words) and group commits runs beside the route stream | none; at least one every 4 cycles | none; 0.434 node words per cycle, the whole offered rate; member words landed 0.042 per cycle, 4.44 group commits per 1,000 cycles; 5,335 of 5,335 hits resolved | `make test` (`top_rate75`) |
| The same on a 58k table over 20,000 cycles, the builder's incremental stream (in-place commits, copy-on-write blocks, records, a fence every 16 updates); the table's node words are loaded by the backdoor | none; at least one every 4 cycles | none; 0.267 node words per cycle, the whole offered rate; member words 0.050 per cycle, 4.37 group commits per 1,000 cycles | `make test` (`top_rate75_incremental`) |
| The same, in-place leaf commits alone over levels and engines | none; at least one every 4 cycles | none; 0.265 node words per cycle, the whole offered rate; member words 0.057 per cycle, 4.15 group commits per 1,000 cycles | `make test` (`top_rate75_leaf_commits`) |
| With uRPF on every key, 75% slot load (37.5% of cycles offer a key) with the builder's incremental stream on a 58k table, from a pipe that offers no key in a second slot | no intake stall; at least one node-word write every 4 cycles | none (counters 5, 6, 7 and 16 still); 0.255 node words per cycle; member words 0.065 per cycle, 4.35 group commits per 1,000 cycles (see the known issues) | `make test` (`top_urpf_rate75`) |
| The same with random arrivals that ignore the second slot: wait per key from first offer to transfer | measured, no target | mean 0.384 cycles, maximum 1 (all in second slots); no stall; 0.273 node words per cycle; member words 0.052 per cycle | `make test` (`top_urpf_rate75_random`) |
| Spread of a weighted group: each member's share of random flow hashes against its weight | two slots of a group receive numbers of mixed hash values that differ by at most one (checked over all 65,536 values); shares from traffic reported | the bound holds exactly for sizes 1, 2, 3, 1,000, 1,009, 1,023, 1,024 and five random sizes; from traffic, the largest deviation of a member's measured share from its weight is 1.9 standard errors over 14 members of 4 groups (`top_rate75_incremental`; weights 6 and 1 of 7 gave 0.848 and 0.152 against 0.857 and 0.143 over 1,728 results), 2.2 over 21 members (`top_ecmp_random_29k`) and 0.9 over 8 members (`top_ecmp_random_58k`) | `make model-test`, `make test` (`top_rate75_incremental`, `top_ecmp_random_29k`, `top_ecmp_random_58k`) |
| Each tile gets a write slot at 75% load and above | at least once every 64 cycles | while anything waits no run of lookup slots is longer than BUBBLE (63 after reset), with or without uRPF; keys without uRPF see the bubble after 62 | `make test` (`kin_unit`, `top_urpf_pairs_meet`, `top_latency`), `make formal` (om_kin) |
| A memory level's scrub pass beside a steady posted stream to one tile at 75% load, with a planted single-bit error in that tile | within the specification's bound with updates waiting (1,361,528 cycles at BUBBLE 63), error corrected; no stall and a node word every 4 cycles | first pass in 7,003 cycles, error corrected; no stall; 0.383 node words per cycle | `make test` (`top_scrub_posted_stream`) |
| Test-plan cover points | none at zero | 145 points (14 of them for uRPF verdicts and source answers, 23 for ECMP), none at zero | `make cover` |
| Proofs | proved, or bounded with the depth stated | 12 proved (two of om_ecmp's table scheduling); the update engine, with the two ECMP commands, bounded to depth 24 | `make formal` |
| Worst setup slack, full geometry, ASAP7 slow corner, 400 MHz | not negative | +141 ps by ideal clocks before buffering; +129 ps by the synthesis tool's layout estimate (see the known issues) | `make synth` |
| Cells after synthesis, full geometry | — | 1,069,927 | `make synth` |
| Line and branch coverage per unit | at least 90% of lines and of branches | 99.7% to 100% of lines and 98.5% to 100% of branches in every unit, om_ecmp 100% of both, with no waiver (see `make coverage` above) | `make coverage` |
| Mutants (deliberate test bugs, `dv/mutants`) | every row killed, at most two waived with a proof | 52 killed (48 drawn, 10 of them over om_ecmp and the lines that ECMP changed in om_res, om_upd and om_csr, 12 over the lines that uRPF, the scrub age and om_csr's counter read map changed; 4 hand-placed for the posted-write and fence-drain tests), 2 waived with an equivalence proof (M07, M36); M20 and M28 left the table because ECMP rewrote their lines | `make mutants` |
| Layout at the place-and-route geometry, per unit: setup WNS at WC, hold WNS at BC, router DRC, unrouted nets and wiring faults | no negative slack, no violation, every net routed | met in every unit (setup from +492 ps in om_spt, hold from +17.2 ps in om_eng, 0 violations, 0 unrouted nets, 0 wiring faults, see the table below) | `make pnr` |
| Synthesized netlist of `om_top` at the place-and-route geometry: reset from x, and one top-level test | every control output known after reset; the test passes | both pass; the table test checked 18,268 answers (12,128 keys, about half of them with uRPF; 3,284 results resolved through ECMP groups and 281 empty-group results) over 24,383 cycles, 116 s with its model build; synthesis 194 s, 819,182 cells | `make pnr-gate` |

The layout figures of each unit come from `make pnr` (or `make pnr-UNIT`) on the current RTL, with both routing
checks. Cells include the buffers of the clock tree and of timing repair, and the macros, but not the tap and filler
cells. Every unit in the table was proved equal to its RTL by the equivalence check. om_upd's register file macros
have their M4 pins one spacing away from their own supply straps, so its layout moves each macro off the M5 tracks and
blocks M5 behind the pins (`syn/pnr/om_upd.mk`); without that the router left over 500 violations.

| Unit | Cells (macros) | Area (um²) | Utilization | Setup WNS at WC | Hold WNS at BC | Router DRC | Unrouted nets, wiring faults |
| --- | --- | --- | --- | --- | --- | --- | --- |
| om_kin | 2,843 (0) | 369 | 54% | +1,389 ps | +26.1 ps | 0 | 0 of 3,195 nets, 0 |
| om_dir | 33,886 (38) | 18,352 | 42% | +604 ps | +19.1 ps | 0 | 0 of 37,286 nets, 0 |
| om_spt | 94,180 (8) | 40,206 | 41% | +492 ps | +19.9 ps | 0 | 0 of 94,752 nets, 0 |
| om_eng | 94,360 (0) | 11,314 | 50% | +654 ps | +17.2 ps | 0 | 0 of 98,221 nets, 0 |
| om_mem_level | 54,083 (4) | 13,798 | 44% | +815 ps | +20.0 ps | 0 | 0 of 56,492 nets, 0 |
| om_res | 25,492 (0) | 3,678 | 44% | +869 ps | +18.9 ps | 0 | 0 of 25,789 nets, 0 |
| om_ecmp | 10,243 (9) | 4,669 | 42% | +828 ps | +27.6 ps | 0 | 0 of 11,343 nets, 0 |
| om_csr | 18,578 (0) | 2,743 | 47% | +974 ps | +20.3 ps | 0 | 0 of 19,242 nets, 0 |
| om_upd | 40,896 (10) | 8,291 | 48% | +652 ps | +27.4 ps | 0 | 0 of 42,143 nets, 0 |

om_kin, om_res, om_ecmp, om_csr and om_upd were laid out again on the RTL of this release; the figures of om_dir,
om_spt, om_eng and om_mem_level are from release 1.1, whose RTL of those units this release does not change. In the
runs of this release place and route took 1 to 2.6 minutes a unit on 4 threads, on a machine shared with other work,
the two routing checks 3 to 8 s and an equivalence proof 1 to 16 s. In earlier runs of om_dir, om_spt, om_eng and
om_mem_level place and route took up to 22 minutes and an equivalence proof up to 2.2 minutes.

## Known issues

Tests that fail on the current RTL are listed in `dv/known_issues.txt` (none at present). Features not yet built,
targets not yet measured, and weaknesses found:

- `.ci/run` took 50 minutes (3,006 s) on a clean clone with an empty home folder on this 8-core machine, against 36
  minutes (2,180 s) for release 1.1 and the aims of ten minutes for lint, test and elab and half an hour with
  coverage, proofs and mutants; no attempt to shorten it was made in this release. That run counted 170 passed and
  1 failed (`make test` 160 passed, 0 failed): the mutant step failed because the equivalence proof that waives M36
  did not read the new unit om_ecmp, which was then added to the proof, and M36 was proved equivalent again on its
  own. The proofs took 2.5 minutes on their own (the update engine's bounded proof, extended to the ECMP commands,
  is the longest), the test phase 20 minutes beside the mutants and the coverage model builds, the models were done
  15 minutes after the tests and the coverage runs took 13 minutes. Release 1.1's run had 146 checks and took 14
  minutes for its test phase; the models of the coverage runs remain the longest chain.
- A bound checker that ends a run without having seen its reset low fails the test, but the check is made once per
  simulation run, not per test function: in a run of several test functions the first reset arms the checkers for
  all of them.
- A poisoned source answer is tested from a memory-level word, a bin record, a displacement entry and a VRF default
  entry (`top_urpf_source_error`, `top_urpf_source_entry_errors`), each with one planted error pattern on one seed,
  and with the scrubber off, so a lookup error that meets a scrub entry of the same RAM is not covered there.
- `top_urpf_zero_length` gives a bin a default of length 0 by changing the builder's record before the load, because
  the builder never makes one; its expected answers are fixed values, not the reference model's.
- `make synth` meets the clock with little room. By the synthesis tool's layout estimate the worst path (+129 ps) is
  the one that the scrub age added in release 1.1: from the SCRUB register through a memory level's scrubber and the
  scheduler's choice of the posted-queue head to the posted FIFO's entries. Registering the aged access's tile decode
  per tile would cut it; that was not tried. By ideal clocks the 20 worst endpoints (+141 to +155 ps) are all in
  om_csr's error log, from a staging entry's valid flag through the choice of the lowest of now 13 RAMs to the log
  FIFO's entries. The worst paths move between syntheses of designs that differ elsewhere: a synthesis of this
  release's RTL before a change in om_upd's error-completion condition gave +162 ps by ideal clocks in om_ecmp (the
  stage-51 multiply and base add into the member request, whose final adder came out as a ripple chain) and +65 ps by
  the estimate, from om_upd's command data to a memory level's commit queue; release 1.1 gave +68 and +106 ps, and
  earlier syntheses +47 to +236 ps in om_mem and om_leaf. Two rounds of cuts were made in release 1.0 (om_csr's
  counters, error log pop and overflow count, then its LOG_OVERFLOW cause and om_res's choice of the best engine); the
  paths still within a tenth of the period are listed here rather than cut again. om_res's stage-49 request, which
  addresses the group RAM without a request register, is not among the 20 worst endpoints by ideal clocks. The full
  geometry has not been through place and route.
- The node-word target with a member stream beside it has little room: `top_urpf_rate75` writes 0.255 node words
  per cycle against the target of 0.25 while 0.065 member words land per cycle. Member words take the place of node
  words almost one for one in the rate rows, because the testbench's update streams keep three batches in flight and
  every word offered is written; a trial outside the suite with twice the member changes per batch gave 0.234 node
  words per cycle, below the target. The rate rows run the member stream chosen before any run (two member changes
  per batch of route updates, eight in `top_rate75`).
- Release 1.1 queued an error completion while read bursts of the ring could still be outstanding, contrary to the
  specification (Errors on the ring); a command refused from its first beat, long enough to span several bursts,
  showed it (`top_ecmp_malformed_long`, with a node command as well as member writes). Release 1.2 queues it only when
  no burst is outstanding, and the om_upd checker asserts it. The unit test's restart with read bursts in flight,
  which had relied on the old order, now halts the ring through a failed completion write instead, which still leaves
  bursts outstanding at the restart.
- The measured member shares from random flow hashes are reported, not checked; the exact bound on the spread is
  checked in the reference model over all 65,536 mixed values (`make model-test`).
- The testbench does not notice a test that posts member words into a word that a live group covers; only the
  group planner's self-test checks that rule. The random ECMP update stream (`top_ecmp_update_stream`) posts each
  batch after the previous fence has completed, so group changes behind a fence that is still draining run only in
  the netlist table test and the directed rows.
- While group entries and member words change, the cover model's own walk often disagrees with the scoreboard's
  accepted answer (about 4,000 of 10,800 keys in `top_ecmp_make_before_break`), and those keys count no cover point.
  Checking is not affected.
- om_ecmp's clearing sweep takes 8,192 cycles at the full geometry (8,192 member words), the specification's limit
  for the sweep. The ECMP tables were simulated at the simulation and place-and-route geometries only; the full
  geometry goes through lint, the elaboration check and synthesis.
- No mutant row was drawn over om_kin's changed lines: the three candidate lines are plain register copies of the
  flow hash, to which none of the draw script's fault operators applies (the rest of the change widens ports).
- The glue of `om_top` and `om_mem` is not laid out. The table test on the synthesized netlist runs on the
  simulator's two-state compiled model from a random start, because the four-state simulator took 0.5 to 2 s a cycle
  on that netlist with the testbench attached, so only the reset test starts that netlist from x.
- In a memory level an aged scrub access goes ahead of posted writes but not of commits, which keep their token
  cycles, so a steady stream of in-place commits to one tile can still hold back that tile's scrubber. The
  specification's scrub bounds with updates waiting assume no commit to that tile meanwhile. In the record and
  VRF-default RAMs an aged access holds back further commit writes into the queue, which also stalls the command
  decoder behind them until the access is made.
- The short-prefix and VRF-default entries share one commit queue, so a commit group holds at most one of them.
- The top-level tests run on the simulation geometry (three rows on the place-and-route geometry); the full geometry
  goes through lint, the elaboration check and synthesis.
- The update engine's proof is bounded (depth 24), not complete.
- A SHAPE write refused because a second half is pending, and STATUS.PIPE_EMPTY between the halves of a key with
  uRPF, are not tested at the top level: at the ports they cannot be told apart from a pipeline that is busy with
  the first half. The om_kin unit test and checker cover the pending second half in the intake's busy output.
- Between two commits of one commit group the testbench cannot tell which of the two versions each address of a key
  saw, so there it accepts a destination and a source answer of two versions that are both possible in the same
  commit state, and counts those keys apart. None occurred in the runs so far; every pair across a route change was
  checked against one version.
- om_csr's counter read map fits 13 to 32 counters, the page that the specification gives them, and another count
  stops lint, elaboration and synthesis. Because a Verilog-2005 port list cannot see the include files, the
  increment port is sized by a `COUNTERS` parameter that `om_top` sets to `OM_COUNTERS`; its default must be changed
  with `OM_COUNTERS`, or om_csr alone (its unit tests and layout) does not build.
- The lookup results of `top_completion_drain` show an early completion only when it is far early. With the
  fence counted as drained at its admission they go wrong, but with the drain counted 8 or 20 cycles early they
  stay correct, because software fetches its next command 10 to 15 cycles after the completion. Only the bound
  checker of `om_top` catches those (mutant H04).
