# Omegna-LPM

Omegna-LPM is an algorithmic longest-prefix-match engine for IPv4 and IPv6 forwarding. It answers one lookup per
clock at a fixed latency of 52 cycles, over 4,096 VRFs and prefixes from /0 to /128. The table is held as
address-block bins found through a perfect hash, with up to four hybrid trie-trees per bin, in eight levels of
SECDED-protected on-chip memory. Software updates the table without stopping lookups by posting commands on a ring in
host memory. The method follows "SHIP: A Scalable High-performance IPv6 Lookup Algorithm that Exploits Prefix
Characteristics" (Sections IV and V).

```
 keys --> om_kin --> om_dir ------> om_eng 0..3 (8 levels) --> om_res --> results
  AXI4-S     |  ^       |   roots      | requests ^ words        ^      AXI4-S
             |  |       +-> om_spt ----|----------|--------------+
             |  |                      v          |
             |  | tokens            om_mem (8 levels x tiles, ECC, scrub)
             |  |                      ^ posted and commit writes
             |  +------- om_upd -------+--> om_dir, om_spt
             |              ^ AXI4 master: command and completion rings
             +---------- om_csr <-- AXI4-Lite; irq
```

## Features

- One lookup per clock, no stall inside the pipeline, one fixed latency of 52 cycles for every key and table.
- IPv4 and IPv6 keys with a 12-bit VRF; bin width per family from 8 to 24 bits.
- Perfect-hash directory with two displacement banks and 16,384 bin records; four group engines walking trie nodes
  with Selective Node Merge (strides 1 to 10, up to five LtoH and five HtoL entries, nodes that skip bits) and reduced
  D-tree leaves (suffix widths 0 to 127, packed child leaves, continuation words).
- 256-entry short-prefix table and 8,192 VRF defaults.
- Hitless updates from a command ring: posted writes in idle memory cycles, commits carried by tokens through the
  pipeline so that every lookup answers from exactly one version, drain-gated fence completions, halts on malformed
  commands, soft ring reset.
- SECDED (72,64) on every RAM, poisoned misses on uncorrectable errors, scrubbers, an error log with a held
  uncorrectable address per RAM, counters and an interrupt.
- Geometries: full (16 tiles of 1,024 words per level), simulation (16 tiles of 256 words) and place-and-route
  (2 tiles of 256 words), selected by parameters of `om_top`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one folder per unit, localparam include files in `rtl/include`, file lists `rtl/om_top.f` and `rtl/om_sva.f` (bound SystemVerilog checkers) |
| `dv/` | cocotb testbenches (`dv/unit`, `dv/tb`, `dv/top`), the Python reference model (`dv/model`), test inputs (`dv/tests/cases`), the test list `dv/tests.txt`, known issues `dv/known_issues.txt`, mutants (`dv/mutants`) |
| `doc/` | `interface.rst` (the specification of ports, registers, formats and ordering), `architecture.rst`, `design_review.rst` |
| `model/` | Murphi models of the update-ordering protocol |
| `sw/` | C register header `om_lpm_regs.h` |
| `syn/` | Timing constraints |
| `tools/` | The tool layer: which tool runs each step, and how (see `tools/README.rst`) |

## Building and testing

The test command is

```
make lint test elab
```

`lint` runs Verilator (`-Wall`) and slang on the full, simulation and place-and-route builds of `om_top`; `test` runs
every unit and top-level test of `dv/tests.txt` on the simulator and prints `N passed, N failed`; `elab` checks the
full design for latches, combinational loops and undriven or multiply driven nets in synthesis. Other targets:
`cover` (merges the test-plan cover points that the top-level tests of the last `make test` counted, and
fails on a point at zero or a missing report), `model-test` (reference model self-tests), `fit` (table fit at full geometry), `model` (Murphi models, outside CI),
`synth` (full-geometry synthesis for ASAP7 at 400 MHz), `mutants`. `.ci/run` installs what it needs and runs the
checks. The tools and their versions are listed in `tools/README.rst`.

`make coverage` runs every test of `dv/tests.txt` on Verilator with line and branch coverage, in parallel, and reports
the lines and branches covered in each unit (the simulation models of the RAM macros and the bound checkers are left
out). It fails when a test fails, a coverage file is missing or a unit is under 90% of its lines or its branches after
the waivers of `dv/coverage_waivers.txt`, each a file, a line range and a reason. The report also gives each unit's
figures without the waivers, and `build/coverage` holds the list of uncovered places and the annotated sources.
Verilator counts the statements and branches of procedural blocks only, so continuous assignments are not measured.

## Measured results

| Figure | Target | Measured | Target of make |
| --- | --- | --- | --- |
| Key-to-result latency | at most 56 cycles, one value | 52 cycles for every result checked | `make test` (every top-level test checks each result) |
| Bytes per prefix, 256k IPv6 + 64k IPv4 at full geometry | at most 14 | 11.90 | `make fit` |
| No intake stall at 75% offered load with updates; node-word writes | none; at least one every 4 cycles | none; 0.535 per cycle, the whole offered rate | `make test` (`top_rate75`) |
| Worst setup slack, full geometry, ASAP7 slow corner, 400 MHz | not negative | +11 ps by ideal clocks before buffering; +56 ps by the synthesis tool's layout estimate | `make synth` |
| Cells after synthesis, full geometry | — | 971,795 | `make synth` |

## Known issues

Tests that fail on the current RTL are listed in `dv/known_issues.txt` (none at present). Features not yet built,
targets not yet measured, and weaknesses found:

- A scrub access yields to commits and posted writes on its tile, so a steady stream of updates to one tile can
  hold back that tile's scrubber for as long as it lasts. The scrub bounds in the specification hold with no update
  waiting.
- Formal proofs and test-plan cover points are not run yet, and `make pnr` (place and route, equivalence of the
  routed netlist, gate-level reset test) does not exist yet.
- `make coverage` is not part of `.ci/run`. It took 21 minutes on 8 cores shared with other work, building every
  model afresh, which does not fit CI's half hour beside the other checks. It fails at present: eight top-level
  tests fail on Verilator only, in the first nanosecond, because Verilator's random start (`+verilator+rand+reset+2`)
  also draws the top level's inputs, so `rst_n` can start high and a bound checker disabled by `!rst_n` alone checks
  random state before the testbench asserts reset. `mem_unit` and `mem_unit_pnr` fail on both simulators
  (`write_bursts` expects a commit queue of four). Every unit reaches 90% of its lines and branches, `common` only
  with the two proposed waivers (46% of its lines without them).
- Timing at 400 MHz has little margin, and it has not been through place and route. By the layout estimate the
  tightest path is a memory level's crossbar and correction cycle, from a tile's read data to the uncorrectable and
  corrected flags (+56 ps). By ideal clocks it is the write from a level's posted queue into a tile (+11 ps). A longer
  path list of the same synthesis puts that crossbar and correction cycle (+215 ps) and om_leaf's first decode cycle,
  header to aligned key (+239 ps), within a tenth of the period by ideal clocks too.
- The two mutants of om_top are not drawn yet.
- The top-level tests run on the simulation geometry only; the full geometry goes through lint, the elaboration
  check and synthesis.
- A node-write command cut by a fetch error, a ring reset or a CMD_CONS write keeps the targets written before the
  cut (see the specification, Errors on the ring) instead of being performed whole or not at all.
- The rows of the mutant table were run once before the table was committed.
