# Omegna-LPM

Omegna-LPM is an algorithmic longest-prefix-match engine for IPv4 and IPv6 forwarding. It answers one lookup per clock
at a fixed latency of 56 cycles, over 4,096 VRFs and prefixes from /0 to /128. The table is held as address-block bins
found through a perfect hash, with up to four hybrid trie-trees per bin, in eight levels of SECDED-protected on-chip
memory. Software updates the table without stopping lookups by posting commands on a ring in host memory. The method
follows "SHIP: A Scalable High-performance IPv6 Lookup Algorithm that Exploits Prefix Characteristics" (Sections IV
and V). A key may also ask for a lookup of its source address, for a loose unicast reverse-path-forwarding (uRPF)
check, at half the lookup rate. A route may name a weighted ECMP group, and the block then returns one member's result
index, chosen from a flow hash that the key carries. A key may also be classified against an ordered five-tuple rule
list (ACL), and the result then carries the number of the first rule that matches.

This is release 1.3: five-tuple ACL classification, with the update engine's command decoder rebuilt as a pipeline
that takes one ring beat per cycle. Targets that this release does not meet (the node-word rate at a host read latency
of 400 to 500 cycles, the synthesis clock by ideal clocks, the depth of the update engine's proof and the fit of some
rule sets) are given under Measured results and in the known issues, each with its figure and cause.

```
 keys --> om_kin --> om_dir ------> om_eng 0..3 (8 levels) --> om_res <--> om_ecmp
  AXI4-S  |  |  ^       |   roots      | requests ^ words        ^ ^ |      (groups, members)
          |  |  |       +-> om_spt ----|----------|--------------+ | +--> results, AXI4-S
          |  |  |                      v          |                |
          |  |  | tokens            om_mem (8 levels x tiles, ECC, scrub)
          |  |  |                      ^ posted and commit writes  |
          |  |  +------- om_upd -------+--> om_dir, om_spt, om_ecmp, om_acl
          |  |              ^ AXI4 master: command and completion rings
          |  +---------- om_csr <-- AXI4-Lite; irq                 |
          +--> classify context --> om_acl (root, 8 levels, rules) +
```

## Features

- One lookup per clock, no stall inside the pipeline, and one latency of 56 cycles for every key and table, with or
  without uRPF, an ECMP group or classification.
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
- Five-tuple ACL classification. A key with its CLASSIFY bit set is checked against one of 64 rule lists per family
  on its source and destination address, protocol and ports, and the result carries an ACL status (match, no match,
  poison) and the first matching rule's 16-bit number, at the same latency. Each list is a decision tree after
  HiCuts and HyperCuts in om_acl: a 128-entry root table, eight levels of 1,024 words and sixteen rule banks read in
  one cycle, so blocks of up to 16 rules are compared in parallel. Root entries, tree words and rule rows are updated
  through the command ring under the same tokens as the routes, so a route change and an ACL change committed
  together are seen together.
- Hitless updates from a command ring. Posted writes land in idle memory cycles, and commits go into force in groups
  that one token carries, so every lookup answers from exactly one version. A node command's commit targets (up to
  four, at distinct levels) go into force together, or not at all if the command is cut. Fence completions are written
  in ring order once their tokens have drained, without holding back later commands. Malformed commands halt the ring,
  and the ring has a soft reset. The command decoder takes one ring beat per cycle, with commands back to back, and
  the ring fetch keeps up to sixteen read bursts in flight.
- SECDED (72,64) on every RAM, poisoned misses on uncorrectable errors, and a scrubber per RAM that keeps its pace at
  full load and under a steady update stream to its tile or RAM. An error log holds an uncorrectable address per RAM,
  with counters and an interrupt.
- Geometries selected by parameters of `om_top`: full (16 tiles of 1,024 words per level, 4,096 groups, 16,384 member
  slots, eight ACL levels of 1,024 words, sixteen rule banks of 1,024 rows), simulation (16 tiles of 256 words, 1,024
  groups, 4,096 slots, ACL levels of 256 words, rule banks of 128 rows) and place-and-route (2 tiles of 256 words, 256
  groups, 1,024 slots, ACL levels of 64 words, rule banks of 32 rows).

## Key and result

The key is one 352-bit beat and the result one 112-bit beat. The interface specification, section Key and result
packing, gives every field and rule.

| Stream | Bits | Field |
| --- | --- | --- |
| key | 127:0 | destination address (IPv4 in 31:0) |
| key | 143:128 | tag |
| key | 155:144, 156 | VRF, family |
| key | 157, 158 | uRPF request, allow the VRF default |
| key | 287:160 | source address |
| key | 303:288 | flow hash |
| key | 311:304, 327:312, 343:328 | protocol, source port, destination port |
| key | 349:344, 350 | ACL number, classify request |
| result | 19:0 | result index (the member's when resolved) |
| result | 27:20 | matched length |
| result | 29:28 | status: miss, hit, poison, empty group |
| result | 30 | resolved through an ECMP group |
| result | 47:32 | tag |
| result | 79:48 | source index, length and status, uRPF verdict |
| result | 91:80 | ECMP group number |
| result | 93:92 | ACL status: not classified, match, no match, poison |
| result | 111:96 | rule number |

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
| Key-to-result latency | at most 56 cycles, one value | 56 cycles for every result checked, with and without uRPF, resolved through an ECMP group or not, classified or not, the value that GEOMETRY gives | `make test` (every top-level test) |
| Bytes per prefix, 256k IPv6 + 64k IPv4 at full geometry | at most 14 | 11.90 | `make fit` |
| Five-tuple rule sets at full geometry: 1,536 IPv4 and 512 IPv6 rules over eight ACLs, acl-like | fit | met: 12,428 stored rules in 811 of 1,024 rows per bank (replication 6.09), 710 of 8,192 ACL words, largest set of rules that share a point and cannot be shadowed 9; reported only: ipc-like sets fit in 1,007 rows (13,996 rules, replication 6.85, overlap 13), fw-like sets are refused, a region keeping 17 to 21 rules at node depth 7 (see the known issues) | `make fit` |
| No intake stall at 75% offered load with updates, and node-word writes, mostly posted stream. In this row and the four below every route names an ECMP group, every key is classified against one of six ACLs, and member, group and ACL updates run beside the routes (verification document, section Rate tests) | none; at least one every 4 cycles | none; 0.585 node words per cycle written (counter 9, which counts a word as the memory takes it), 0.524 offered in the window, the command ring never without an unread beat; member words 0.070 per cycle executed, 5.43 group commits per 1,000 cycles; rule rows 0.057 and ACL words 0.0057 per cycle executed, 0.86 ACL root commits per 1,000 cycles | `make test-top_rate75` |
| The same on a 58k table over 20,000 cycles, with the builder's incremental stream | none; at least one every 4 cycles | none; 0.273 node words per cycle written, 0.279 offered, ring never without an unread beat, up to 9 batches in flight; member words 0.055 per cycle, 4.70 group commits per 1,000 cycles; rule rows 0.173 and ACL words 0.018 per cycle executed, 2.20 ACL root commits per 1,000 cycles | `make test-top_rate75_incremental` |
| The same, in-place leaf commits alone over levels and engines | none; at least one every 4 cycles | none; 0.311 node words per cycle written and offered, ring never without an unread beat; member words 0.064 per cycle, 5.00 group commits per 1,000 cycles; rule rows 0.181 and ACL words 0.020 per cycle executed, 2.05 ACL root commits per 1,000 cycles | `make test-top_rate75_leaf_commits` |
| The same two streams with host reads of 400 to 500 cycles, leaf commits at every level and a fence every 32 updates | none; at least one every 4 cycles | none; not met: 0.146 (leaf commits) and 0.179 (incremental) node words per cycle written, bound by the ring fetch at 0.52 beats read per cycle with sixteen bursts in flight; rule rows 0.169 and 0.121 per cycle executed (see the known issues) | `make test-top_rate75_slow_host`, `make test-top_rate75_slow_host_incremental` |
| With uRPF on every key, 75% slot load (37.5% of cycles offer a key), incremental stream on a 58k table, from a pipe that offers no key in a second slot | no intake stall; at least one node-word write every 4 cycles | no stall (counters 5, 6, 7 and 16 still); 0.344 node words per cycle written and offered, ring never without an unread beat; member words 0.068 per cycle, 5.40 group commits per 1,000 cycles; rule rows 0.215 and ACL words 0.023 per cycle executed, 2.45 ACL root commits per 1,000 cycles | `make test-top_urpf_rate75` |
| The same with random arrivals that ignore the second slot: wait per key from first offer to transfer | measured, no target | mean 0.397 cycles, maximum 1 (all in second slots); no stall; 0.317 node words per cycle written, 0.320 offered; member words 0.079 per cycle; rule rows 0.213 and ACL words 0.023 per cycle executed | `make test-top_urpf_rate75_random` |
| Spread of a weighted group: each member's share of random flow hashes against its weight | two slots of a group receive numbers of mixed hash values that differ by at most one (checked over all 65,536 values); shares from traffic reported | the bound holds exactly for every size checked (verification document, section ECMP spread); from traffic, the largest deviation of a member's share from its weight is 2.0 standard errors over 16 members of 4 groups, 2.2 over 21 members and 0.9 over 8 members | `make model-test`, `make test` (`top_rate75_incremental`, `top_ecmp_random_29k`, `top_ecmp_random_58k`) |
| Each tile gets a write slot at 75% load and above | at least once every 64 cycles | while anything waits no run of lookup slots is longer than BUBBLE (63 after reset), with or without uRPF; keys without uRPF see the bubble after 62 | `make test` (`kin_unit`, `top_urpf_pairs_meet`, `top_latency`), `make formal` (om_kin) |
| A memory level's scrub pass beside a steady posted stream to one tile at 75% load, with a planted single-bit error in that tile | within the specification's bound with updates waiting (1,361,528 cycles at BUBBLE 63), error corrected; no stall and a node word every 4 cycles | first pass in 6,971 cycles, error corrected; no stall; 0.376 node words per cycle | `make test` (`top_scrub_posted_stream`) |
| `.ci/run` on a clean clone with an empty home folder, held to 2 cores (`taskset -c 0,1`) | at most 100 minutes | not met: 111 min (6,669 s), started beside the 6-core run below and other work, closing line 222 passed, 2 failed (the two slow-host rate rows listed as known issues), exit 0 (commit 0a6bb69); formal 0 to 27 min (1,027 s CPU); test 25 to 102 min (3,583 s CPU); lint-format 30 to 30 min (1 s CPU); lint-full 32 to 34 min (61 s CPU); lint-sim 34 to 37 min (70 s CPU); lint-pnr 37 to 39 min (56 s CPU); elab 39 to 39 min (2 s CPU); model-test 39 to 42 min (66 s CPU); coverage 42 to 104 min (2,627 s CPU); cover 102 to 102 min; mutants 102 to 111 min (876 s CPU); 9,403 s of CPU time in all | `.ci/run` |
| The same on all cores | at most 30 minutes | met: 26.7 min (1,601 s) on all 8 cores of this machine, with `make coverage-all` running beside it for its first 20 minutes, closing line 227 passed, 2 failed (the two slow-host rate rows listed as known issues), exit 0 (commit 9fca3a9); formal 0 to 21 min (859 s CPU); test 0 to 22 min (3,835 s CPU); lint-format 0 to 0 min (1 s CPU); lint-full 0 to 4 min (60 s CPU); lint-sim 0 to 4 min (60 s CPU); lint-pnr 0 to 4 min (51 s CPU); elab 0 to 0 min (2 s CPU); model-test 0 to 4 min (63 s CPU); coverage 13 to 27 min (2,773 s CPU); cover 22 to 22 min; mutants 22 to 26 min (986 s CPU); 9,516 s of CPU time in all | `.ci/run` |
| Test-plan cover points | none at zero | 200 points (14 of them for uRPF verdicts and source answers, 23 for ECMP, 55 for classification), none at zero | `make cover` |
| Proofs | proved, or bounded with the depth stated; the update engine to a depth of at least 24 | 16 proved (two of om_ecmp's table scheduling, four of om_acl's RAM scheduling); not met for the update engine with the pipelined decoder: its ports and decode tasks bounded to depth 23 and its commits task to depth 19, the depths reached within the proof script's limit of 900 s a task (see the known issues) | `make formal` |
| Worst setup slack, full geometry, ASAP7 slow corner, 400 MHz | not negative | met: +83 ps by ideal clocks before buffering and +41 ps by the synthesis tool's layout estimate (commit 2a19462) | `make synth` |
| Cells after synthesis, full geometry | — | 1,410,642 | `make synth` |
| Line and branch coverage per unit | at least 90% of lines and of branches | every row (`make coverage-all`, 219 rows): 100% of lines and branches in every unit but om_csr (299 of 300 lines, 67 of 68 branches), om_upd 820 of 820 lines and 336 of 336 branches, no waiver, 13 of 13 checker cover points; the rows of `make coverage` (116): the same but om_upd 819 of 820 lines (commit 2a19462; verification document, section Line and branch coverage) | `make coverage-all`, `make coverage` |
| Mutants (deliberate test bugs, `dv/mutants`) | every row killed, at most two waived with a proof | 75 rows run: 71 killed, 4 survivors proved equivalent with eqy (M07, M36, M68, M88), none waived; 18 rows have left the table because their lines are gone (verification document, section Mutants) | `make mutants` |
| Layout at the place-and-route geometry, per unit: setup and hold WNS at WC and at BC (recovery and removal included), router DRC, unrouted nets and wiring faults, equivalence with the RTL | no negative slack, no violation, every net routed, proved equal | met in all ten units, each proved equal to its RTL (eight laid out on commit 3353696, om_acl on commit 29647f9 and om_upd on commit 2a19462, the current RTL of each): least setup slack +344 ps at WC (om_spt) and +847 ps at BC (om_acl), least hold slack +20.6 ps at WC and +3.5 ps at BC (both om_upd); om_acl +444 / +41.7 ps at WC and +847 / +16.9 ps at BC, 315,289 cells with 82 macros; om_upd keeps its macro placement hooks, without which the router left 1,961 violations (implementation document, section Place and route) | `make pnr` |
| Synthesized netlist of `om_top` at the place-and-route geometry: reset from x, and one top-level test | every control output known after reset; the test passes | both pass; the table test checked 18,460 answers and 9,798 ACL answers (12,313 keys, 5,344 matches, 4,454 no match) over 24,641 cycles, 114 s with its model build; synthesis 104 s, 1,145,225 cells (commit 2a19462) | `make pnr-gate` |

## Known issues

The known issues (tests that fail on the current RTL, targets missed, features not yet built and weaknesses found)
are listed in the known issues document (`doc/known_issues.rst`), and the failing tests also in
`dv/known_issues.txt`.
