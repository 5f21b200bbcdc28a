# Omegna-LPM

Omegna-LPM is an algorithmic longest-prefix-match engine for IPv4 and IPv6 forwarding. It answers one lookup per clock
at a fixed latency of 56 cycles, over 4,096 VRFs and prefixes from /0 to /128. The table is held as address-block bins
found through a perfect hash, with up to four hybrid trie-trees per bin, in eight levels of SECDED-protected on-chip
memory. Software updates the table without stopping lookups by posting commands on a ring in host memory. The method
follows "SHIP: A Scalable High-performance IPv6 Lookup Algorithm that Exploits Prefix Characteristics" (Sections IV
and V). A key may also ask for a lookup of its source address, for a loose unicast reverse-path-forwarding (uRPF)
check, at half the lookup rate. A route may name a weighted ECMP group, and the block then returns one member's result
index, chosen from a flow hash that the key carries.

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

- One lookup per clock, no stall inside the pipeline, and one latency of 56 cycles for every key and table, with or
  without uRPF or an ECMP group.
- IPv4 and IPv6 keys with a 12-bit VRF, and a bin width per family from 8 to 24 bits.
- A perfect-hash directory with two displacement banks and 16,384 bin records, a 256-entry short-prefix table and
  8,192 VRF defaults.
- Four group engines walking trie nodes with Selective Node Merge (strides 1 to 10, up to five LtoH and five HtoL
  entries, nodes that skip bits) and reduced D-tree leaves (suffix widths 0 to 127, packed child leaves, continuation
  words).
- Loose uRPF. A key with its URPF bit set takes two lookup slots in consecutive cycles, for its destination and then
  its source address in the same VRF, so both answers come from one version. Its one result carries both answers and a
  verdict (pass, fail, or unknown on a poisoned source walk). Options pass on the VRF default and fail a register-set
  range of discard result indices, for source-based blackhole routes.
- Weighted ECMP. A register-set window of 4,096 result indices names groups, held in om_ecmp as 4,096 group entries
  (base and size) over 16,384 member slots of 20-bit result indices, two per SECDED word. The slot is base + ((mixed
  hash x size) >> 16), from a 16-bit flow hash mixed with a seed register, so a member's share of the flows follows
  its number of slots. Empty groups are reported as such. Group entries are written as commits and member words are
  posted or committed one word at a time, so a group changes make-before-break or one member at a time without a mixed
  state.
- Hitless updates from a command ring. Posted writes land in idle memory cycles, and commits go into force in groups
  that one token carries, so every lookup answers from exactly one version. A node command's commit targets (up to
  four, at distinct levels) go into force together, or not at all if the command is cut. Fence completions are written
  in ring order once their tokens have drained, without holding back later commands. Malformed commands halt the ring,
  and the ring has a soft reset.
- SECDED (72,64) on every RAM, poisoned misses on uncorrectable errors, and a scrubber per RAM that keeps its pace at
  full load and under a steady update stream to its tile or RAM. An error log holds an uncorrectable address per RAM,
  with counters and an interrupt.
- Geometries selected by parameters of `om_top`: full (16 tiles of 1,024 words per level, 4,096 groups, 16,384 member
  slots), simulation (16 tiles of 256 words, 1,024 groups, 4,096 slots) and place-and-route (2 tiles of 256 words, 256
  groups, 1,024 slots).

## Key and result

The key is one 304-bit beat and the result one 96-bit beat. The interface specification, section Key and result
packing, gives every field and rule.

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

## Building and testing

```
make lint test elab
```

`lint` runs Verilator (`-Wall`) and slang on the full, simulation and place-and-route builds, `test` runs every test
of `dv/tests.txt` on the simulator and prints `N passed, N failed`, and `elab` checks the full design in synthesis for
latches, combinational loops and undriven or multiply driven nets. `.ci/run` installs what it needs and runs these
with the reference model's self-tests, the proofs, the mutants, the test-plan cover points and line and branch
coverage. The proofs run first and on their own, and every other check then shares one `make -j` with a job slot
per core. The verification document
describes every check and the CI schedule, the implementation document describes synthesis, layout and the gate-level
tests, and `tools/README.rst` names the tool and version behind each step.

## Measured results

| Figure | Target | Measured | Target of make |
| --- | --- | --- | --- |
| Key-to-result latency | at most 56 cycles, one value | 56 cycles for every result checked, with and without uRPF, resolved through an ECMP group or not, the value that GEOMETRY gives | `make test` (every top-level test) |
| Bytes per prefix, 256k IPv6 + 64k IPv4 at full geometry | at most 14 | 11.90 | `make fit` |
| No intake stall at 75% offered load with updates, and node-word writes, mostly posted stream. In this row and the four below every route names an ECMP group and member and group updates run beside the routes (verification document, section Rate tests) | none; at least one every 4 cycles | none; 0.434 node words per cycle, the whole offered rate; member words landed 0.042 per cycle, 4.44 group commits per 1,000 cycles; 5,335 of 5,335 hits resolved | `make test` (`top_rate75`) |
| The same on a 58k table over 20,000 cycles, with the builder's incremental stream | none; at least one every 4 cycles | none; 0.267 node words per cycle, the whole offered rate; member words 0.050 per cycle, 4.37 group commits per 1,000 cycles | `make test` (`top_rate75_incremental`) |
| The same, in-place leaf commits alone over levels and engines | none; at least one every 4 cycles | none; 0.265 node words per cycle, the whole offered rate; member words 0.057 per cycle, 4.15 group commits per 1,000 cycles | `make test` (`top_rate75_leaf_commits`) |
| With uRPF on every key, 75% slot load (37.5% of cycles offer a key), incremental stream on a 58k table, from a pipe that offers no key in a second slot | no intake stall; at least one node-word write every 4 cycles | none (counters 5, 6, 7 and 16 still); 0.255 node words per cycle; member words 0.065 per cycle, 4.35 group commits per 1,000 cycles (see the known issues) | `make test` (`top_urpf_rate75`) |
| The same with random arrivals that ignore the second slot: wait per key from first offer to transfer | measured, no target | mean 0.384 cycles, maximum 1 (all in second slots); no stall; 0.273 node words per cycle; member words 0.052 per cycle | `make test` (`top_urpf_rate75_random`) |
| Spread of a weighted group: each member's share of random flow hashes against its weight | two slots of a group receive numbers of mixed hash values that differ by at most one (checked over all 65,536 values); shares from traffic reported | the bound holds exactly for every size checked (verification document, section ECMP spread); from traffic, the largest deviation of a member's share from its weight is 1.9 standard errors over 14 members of 4 groups, 2.2 over 21 members and 0.9 over 8 members | `make model-test`, `make test` (`top_rate75_incremental`, `top_ecmp_random_29k`, `top_ecmp_random_58k`) |
| Each tile gets a write slot at 75% load and above | at least once every 64 cycles | while anything waits no run of lookup slots is longer than BUBBLE (63 after reset), with or without uRPF; keys without uRPF see the bubble after 62 | `make test` (`kin_unit`, `top_urpf_pairs_meet`, `top_latency`), `make formal` (om_kin) |
| A memory level's scrub pass beside a steady posted stream to one tile at 75% load, with a planted single-bit error in that tile | within the specification's bound with updates waiting (1,361,528 cycles at BUBBLE 63), error corrected; no stall and a node word every 4 cycles | first pass in 7,003 cycles, error corrected; no stall; 0.383 node words per cycle | `make test` (`top_scrub_posted_stream`) |
| Test-plan cover points | none at zero | 145 points (14 of them for uRPF verdicts and source answers, 23 for ECMP), none at zero | `make cover` |
| Proofs | proved, or bounded with the depth stated | 12 proved (two of om_ecmp's table scheduling); the update engine, with the two ECMP commands, bounded to depth 24 | `make formal` |
| Worst setup slack, full geometry, ASAP7 slow corner, 400 MHz | not negative | +141 ps by ideal clocks before buffering; +129 ps by the synthesis tool's layout estimate (see the known issues) | `make synth` |
| Cells after synthesis, full geometry | — | 1,069,927 | `make synth` |
| Line and branch coverage per unit | at least 90% of lines and of branches | 99.7% to 100% of lines and 98.5% to 100% of branches in every unit, om_ecmp 100% of both, with no waiver (verification document, section Line and branch coverage) | `make coverage` |
| Mutants (deliberate test bugs, `dv/mutants`) | every row killed, at most two waived with a proof | 52 killed (48 drawn, 4 hand-placed), 2 waived with an equivalence proof (M07, M36), see the verification document, section Mutants | `make mutants` |
| Layout at the place-and-route geometry, per unit: setup WNS at WC, hold WNS at BC, router DRC, unrouted nets and wiring faults | no negative slack, no violation, every net routed | met in every unit (setup from +492 ps in om_spt, hold from +17.2 ps in om_eng, 0 violations, 0 unrouted nets, 0 wiring faults; implementation document, section Place and route) | `make pnr` |
| Synthesized netlist of `om_top` at the place-and-route geometry: reset from x, and one top-level test | every control output known after reset; the test passes | both pass; the table test checked 18,268 answers (12,128 keys) over 24,383 cycles, 116 s with its model build; synthesis 194 s, 819,182 cells | `make pnr-gate` |

## Known issues

Tests that fail on the current RTL are listed in `dv/known_issues.txt` (none at present). Features not yet built,
targets not yet measured, and weaknesses found:

- `.ci/run` took 50 minutes (3,006 s) on a clean clone with an empty home folder on this 8-core machine, against 36
  minutes (2,180 s) for release 1.1 and the aims of ten minutes for lint, test and elab and half an hour with
  coverage, proofs and mutants; no attempt to shorten it was made in this release. That run counted 170 passed and 1
  failed (`make test` 160 passed, 0 failed): the mutant step failed because the equivalence proof that waives M36 did
  not read the new unit om_ecmp, which was then added to the proof, and M36 was proved equivalent again on its own.
  The proofs took 2.5 minutes on their own (the update engine's bounded proof, extended to the ECMP commands, is the
  longest), the test phase 20 minutes beside the mutants and the coverage model builds, the models were done 15
  minutes after the tests and the coverage runs took 13 minutes. Release 1.1's run had 146 checks and took 14 minutes
  for its test phase; the models of the coverage runs remain the longest chain.
- A bound checker that ends a run without having seen its reset low fails the test, but the check is made once per
  simulation run, so in a run of several test functions the first reset arms the checkers for all of them.
- A poisoned source answer is tested from a memory-level word, a bin record, a displacement entry and a VRF default
  entry (`top_urpf_source_error`, `top_urpf_source_entry_errors`) with one error pattern on one seed each and the
  scrubber off, so such an error meeting a scrub of the same RAM is not covered.
- `top_urpf_zero_length` gives a bin a default of length 0, which the builder never makes, by changing the builder's
  record before the load, and its expected answers are fixed values, not the reference model's.
- `make synth` meets the clock with little room. By the layout estimate the worst path (+129 ps), added with the scrub
  age in release 1.1, runs from the SCRUB register through a memory level's scrubber and choice of posted-queue head
  to the posted FIFO. Registering the aged access's tile decode per tile would cut it, which was not tried. By ideal
  clocks the 20 worst endpoints (+141 to +155 ps) are in om_csr's error log, through the choice of the lowest of now
  13 RAMs. The worst paths move between syntheses. Before a change in om_upd's error-completion condition this release
  gave +162 ps by ideal clocks in om_ecmp's stage-51 multiply and base add into the member request, whose final adder
  came out as a ripple chain, and +65 ps by the estimate from om_upd's command data to a commit queue. Release 1.1
  gave +68 and +106 ps, and earlier syntheses +47 to +236 ps in om_mem and om_leaf. After two rounds of cuts in
  release 1.0 (om_csr's counters, error log pop and overflow count, then its LOG_OVERFLOW cause and om_res's choice of
  the best engine) paths within a tenth of the period are listed rather than cut again. om_res's stage-49 request to
  the group RAM, which has no request register, is not among the 20 worst endpoints by ideal clocks. The full geometry
  has not been placed and routed.
- The node-word rate has little room beside a member stream. `top_urpf_rate75` writes 0.255 node words per cycle
  against 0.25 while 0.065 member words land per cycle, because member words take the place of node words almost one
  for one while the testbench keeps three batches in flight and every word offered is written. A trial outside the
  suite with twice the member changes per batch gave 0.234 node words per cycle, below the target. The rate rows keep
  the member stream chosen before any run (two member changes per batch of route updates, eight in `top_rate75`).
- Release 1.1 queued an error completion while ring read bursts could be outstanding, against the interface
  specification, section Errors on the ring. A command refused from its first beat and spanning several bursts showed
  it (`top_ecmp_malformed_long`, a node command with member writes). Release 1.2 queues it only when no burst is
  outstanding, and the om_upd checker asserts it. The unit test's restart with bursts in flight, which relied on the
  old order, now halts the ring through a failed completion write instead, which still leaves bursts outstanding at
  the restart.
- Member shares from random flow hashes are reported, not checked. The exact spread bound is checked in the reference
  model over all 65,536 mixed values (`make model-test`).
- The testbench does not notice member words posted into a word of a live group (only the group planner's self-test
  checks that). `top_ecmp_update_stream` posts each batch after the previous fence completes, so group changes behind
  a draining fence run only in the netlist table test and the directed rows.
- While groups change, the cover model's walk often disagrees with the scoreboard's accepted answer (about 4,000 of
  10,800 keys in `top_ecmp_make_before_break`), and those keys count no cover point. Checking is not affected.
- om_ecmp's clearing sweep takes 8,192 cycles at the full geometry (8,192 member words), the specification's limit.
  The ECMP tables were simulated at the simulation and place-and-route geometries only, and the full geometry goes
  through lint, the elaboration check and synthesis.
- No mutant row was drawn over om_kin's changed lines. The three candidates are plain register copies of the flow
  hash, to which none of the draw script's fault operators applies, and the rest of the change widens ports.
- The glue of `om_top` and `om_mem` is not laid out. The netlist table test runs on the simulator's two-state compiled
  model from a random start, because the four-state simulator took 0.5 to 2 s a cycle on that netlist with the
  testbench, so only the reset test starts the netlist from x.
- An aged scrub access in a memory level goes ahead of posted writes but not of commits, which keep their token
  cycles, so a steady stream of in-place commits to one tile can hold back its scrubber. The specification's scrub
  bounds with updates waiting assume no commit to that tile meanwhile. In the record and VRF-default RAMs an aged
  access holds back further commit writes into the queue, which also stalls the command decoder until the access is
  made.
- The short-prefix and VRF-default entries share one commit queue, so a commit group holds at most one of them.
- The top-level tests run on the simulation geometry (three rows on the place-and-route geometry). The full geometry
  goes through lint, the elaboration check and synthesis only.
- The update engine's proof is bounded (depth 24), not complete.
- A SHAPE write refused while a second half is pending, and STATUS.PIPE_EMPTY between the halves of a uRPF key, are
  not tested at the top level, where they cannot be told apart from a pipeline busy with the first half. The om_kin
  unit test and checker cover the pending second half in the intake's busy output.
- Between two commits of one group the testbench cannot tell which version each address of a key saw, so it accepts
  destination and source answers of two versions possible in one commit state and counts those keys apart. None
  occurred in the runs so far, and every pair across a route change was checked against one version.
- om_csr's counter read map fits 13 to 32 counters, the specification's page, and another count stops lint,
  elaboration and synthesis. Because a Verilog-2005 port list cannot see the include files, the increment port is
  sized by a `COUNTERS` parameter that `om_top` sets to `OM_COUNTERS`, and its default must follow `OM_COUNTERS` for
  om_csr alone (its unit tests and layout) to build.
- The lookup results of `top_completion_drain` show an early completion only when it is far early. With the fence
  counted as drained at its admission they go wrong, but with the drain counted 8 or 20 cycles early they stay
  correct, because software fetches its next command 10 to 15 cycles after the completion. Only the bound checker of
  `om_top` catches those (mutant H04).
