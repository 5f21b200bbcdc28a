Omegna-LPM implementation
=========================

The RTL is Verilog-2005 in ``rtl/``, one folder per unit, with the localparam include files in ``rtl/include``. The
file list ``rtl/om_top.f`` names the design and ``rtl/om_sva.f`` the bound SystemVerilog checkers. RAMs sit behind
wrappers, which map onto the ASAP7 fakeram and fakeregfile macros when ``OM_RAM_MACROS`` is defined. The timing
constraints are in ``syn/om_top.sdc``, the layout configuration and its report reader in ``syn/pnr``, and the C
register header for software in ``sw/om_lpm_regs.h``. ``tools/README.rst`` names the tool behind each step below.

Three builds of ``om_top`` are shipped, selected by its parameters.

.. list-table::
   :header-rows: 1

   * - Build
     - Geometry
     - Parameters
     - Used by
   * - Full
     - 16 tiles of 1,024 words per level, 4,096 groups, 16,384 member slots
     - ``TILE_BITS=4 WORD_BITS=10 RECORD_BITS=14 BUCKET_BITS=12 GROUP_BITS=12 SLOT_BITS=14``, RAM macros
     - ``make lint``, ``make elab``, ``make synth``
   * - Simulation
     - 16 tiles of 256 words per level, 1,024 groups, 4,096 member slots
     - ``TILE_BITS=4 WORD_BITS=8 RECORD_BITS=14 BUCKET_BITS=12 GROUP_BITS=10 SLOT_BITS=12``
     - ``make lint`` and the top-level tests
   * - Place and route
     - 2 tiles of 256 words per level, 256 groups, 1,024 member slots
     - ``TILE_BITS=1 WORD_BITS=8 RECORD_BITS=10 BUCKET_BITS=8 GROUP_BITS=8 SLOT_BITS=10``, RAM macros
     - ``make lint``, ``make pnr``, ``make pnr-gate`` and three top-level tests

Synthesis
---------

``make synth`` synthesizes the full geometry of ``om_top`` for ASAP7 at the slow corner, with one 400 MHz clock and
the constraints of ``syn/om_top.sdc``, and writes its reports and netlist to ``build/synth``. Slack is reported two
ways: by ideal clocks with unbuffered nets, and by the synthesis tool's estimate of the layout, which is the higher
of the two. The target fails when the slack by the estimate is negative or nothing is timed.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Worst setup slack by ideal clocks, before buffering
     - not negative
     - +83 ps
   * - Worst setup slack by the layout estimate
     - not negative
     - +41 ps
   * - Cells
     - no target
     - 1,410,642

The figures are from ``make synth`` on commit 2a19462, which took about 2.5 minutes on 2 threads on a machine shared
with other work. By ideal clocks the worst path runs within om_csr, from the error log's stage register to its count
of lost entries (+83 ps), and by the estimate from a tile's read register in memory level 6 to that level's flip
response (+41 ps). The token ready reaches om_upd's commit sequencer late in the cycle, from the key port's
``s_key_tvalid`` through intake, so the sequencer computes each next state that a taken token changes both ways and
the ready only selects. No path of om_upd's sequencer or of om_acl is among the 20 worst by ideal clocks. The full
geometry has not been through place and route.

Place and route
---------------

``make pnr`` takes the place-and-route geometry of ``om_top`` (two 256-word tiles per level, RAM wrappers on the
ASAP7 fakeram and fakeregfile macros) through synthesis and the stock OpenROAD flow at 400 MHz. It is timed at the
slow (WC) and fast (BC) corners with separate minimum and maximum delays on every port. After synthesis this build
has 1,145,225 cells, so it is laid out unit by unit from one configuration (``syn/pnr/config.mk``) and the
constraints of ``syn/om_top.sdc``. The units are om_kin, om_dir, om_spt, om_eng (one of four engines), om_mem_level
(one of eight levels), om_res, om_ecmp, om_acl, om_upd and om_csr. The glue of ``om_top``, and of ``om_mem`` around
its levels, is not laid out. ``make pnr-UNIT`` runs one unit, and ``make pnr`` runs every unit and then ``make
pnr-gate`` (section Gate-level tests) and prints each verdict.

A unit passes when every one of these holds:

* setup and hold slack are not negative at WC and at BC, recovery and removal included
* the router reports no DRC violation
* every net of the final layout is routed, by both routing checks below
* the routed netlist is proved equal to its RTL by the equivalence check

The timing report of the final layout (``syn/pnr/corner_figures.tcl``) gives, for setup and for hold at each corner,
the worst endpoint of each path group and every endpoint with negative slack. Recovery and removal are timed in the
group of the asynchronous pins. Routing is judged on the final layout by two checks, and both counts must be 0.
OpenROAD reads the DEF that the flow writes (``syn/pnr/routed_nets.tcl``) and counts the nets of two or more pins
that have no wire or via. The router's wiring check counts the opens and other faults in the metal of each net of the
final database (see ``tools/README.rst``). The first check alone misses a net whose wire is broken, which the second
finds. The detailed router's own log and DRC report give no count of unrouted nets, so neither is used. A check that
does not run, or a report that is missing, cut short or holds a line that is not read, fails the unit
(``syn/pnr/layout_figures.py``).

The figures below come from ``make pnr-UNIT``. Every unit passed, with no endpoint of negative slack at either corner,
no router DRC violation, no unrouted net and no wiring fault, and was proved equal to its RTL. Cells include the
buffers of the clock tree and of timing repair, and the macros, but not the tap and filler cells. Eight units were
laid out on commit 3353696, om_acl on commit 29647f9 and om_upd on commit 2a19462, and the RTL of every unit is the
same at the current commit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup WNS at WC
     - Hold WNS at WC
     - Setup WNS at BC
     - Hold WNS at BC
     - Cells (macros)
     - Area (um²)
     - Utilization
     - Signal nets
   * - om_kin
     - +1,387 ps
     - +23.2 ps
     - +1,445 ps
     - +23.9 ps
     - 3,996 (0)
     - 515
     - 54%
     - 4,407
   * - om_dir
     - +423 ps
     - +25.7 ps
     - +982 ps
     - +7.3 ps
     - 37,032 (38)
     - 18,533
     - 43%
     - 40,431
   * - om_spt
     - +344 ps
     - +51.8 ps
     - +1,025 ps
     - +18.6 ps
     - 113,361 (8)
     - 41,760
     - 43%
     - 113,932
   * - om_eng
     - +654 ps
     - +47.8 ps
     - +1,367 ps
     - +17.2 ps
     - 94,360 (0)
     - 11,314
     - 50%
     - 98,221
   * - om_mem_level
     - +752 ps
     - +57.2 ps
     - +1,169 ps
     - +25.0 ps
     - 53,709 (4)
     - 13,812
     - 44%
     - 56,123
   * - om_res
     - +814 ps
     - +45.4 ps
     - +1,256 ps
     - +19.4 ps
     - 30,133 (0)
     - 4,356
     - 44%
     - 30,450
   * - om_ecmp
     - +849 ps
     - +36.7 ps
     - +1,190 ps
     - +25.7 ps
     - 10,091 (9)
     - 4,673
     - 42%
     - 11,189
   * - om_acl
     - +444 ps
     - +41.7 ps
     - +847 ps
     - +16.9 ps
     - 315,289 (82)
     - 104,500
     - 42%
     - 339,330
   * - om_upd
     - +655 ps
     - +20.6 ps
     - +1,389 ps
     - +3.5 ps
     - 69,952 (20)
     - 14,818
     - 47%
     - 71,871
   * - om_csr
     - +886 ps
     - +37.3 ps
     - +1,381 ps
     - +19.6 ps
     - 24,947 (0)
     - 3,561
     - 49%
     - 26,029

The least removal slack is +36.9 ps at BC (om_kin) and the least recovery slack +572 ps at WC (om_acl). On a machine
shared with other work, place and route took 1 to 6 minutes a unit on 2 to 4 threads, and om_acl 17.5 minutes on 4
threads. The two routing checks took 1 to 59 s and an equivalence proof 1 to 145 s.

om_acl takes every input but its reset through a register clocked on the falling edge of the clock
(``om_fall_reg``). Its clock tree reaches its 65,000 registers several hundred picoseconds after the clock of the
port delays, so a port that loads registers directly misses hold by about that much, and its write ports load about
a hundred registers per bit. Behind the falling-edge registers each input bit loads one register, with half a cycle
of hold margin, and hold repair has only the reset tree left to pad for removal. The om_acl row is of the unit with
those registers.

om_upd's register file macros have their M4 pins one spacing away from their own supply straps. Its layout
therefore moves each macro off the M5 tracks and blocks M5 behind the pins (``syn/pnr/om_upd.mk``). Without that,
on commit 2a19462, the router left 1,961 violations (730 of metal spacing, 305 shorts) and the final report refused
to extract the layout.

Gate-level tests
----------------

``make pnr-gate`` synthesizes the whole of ``om_top`` at the place-and-route geometry and runs two tests on its
netlist, with the ASAP7 cell models and the simulation models of the RAM macros. The target fails when either test
fails, crashes or times out.

The reset test (``syn/pnr/om_top_gate_tb.sv``) starts every register at x in the simulator. It checks that every
control output is known in reset and over the clearing sweep after it, and that the key port opens once lookups are
enabled.

The table test (``netlist_table`` of ``dv/tests_netlist.txt``, module ``dv/top/test_top_netlist.py``) runs the
top-level testbench through the ports. It covers the reset and clearing sweep, a 400-route table loaded through the
command ring and closed by a fence and its completion, 7,200 lookups, and sixteen rounds of route changes under
lookups (about half of all keys with uRPF), each closed by its own fence and completion, and then the counters. A
quarter of its routes name ECMP groups (24 groups with members, some empty). Each round also moves two groups to new
slot blocks and rewrites one member word of two others in place. Three small ACLs (acl- and fw-like IPv4 lists of
24 and 16 rules and an ipc-like IPv6 list of 16 rules, the last without a catch-all) are loaded through the ring
after the table, about four fifths of the keys are classified against them, and each round also builds one of them
again from a new list and links it. Every result, its ACL answer included, is checked against the reference model.
The test runs on the simulator's two-state compiled model from a random start, because the four-state simulator
took over half a second per cycle with the cocotb testbench on this netlist (see ``tools/README.rst``).
Only the reset test therefore starts the netlist from x. A shorter run of the same test (1,800 lookups and four
rounds) is part of ``make test``, on the RTL at the same geometry (``top_netlist_table_pnr``).

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Figures
   * - Synthesis of ``om_top``
     - done
     - 1,145,225 cells, 104 s on 2 threads
   * - Reset test
     - pass
     - every control output known in reset and after it, 11 s
   * - Table test
     - pass
     - 18,460 answers checked (12,313 keys, 6,147 of them with uRPF, 3,542 results resolved through ECMP
       groups and 316 empty-group results) and 9,798 ACL answers (5,344 matches, 4,454 no match, 2,515 keys not
       classified) over 24,641 cycles, 114 s with its model build

The figures are from ``make pnr-gate`` on commit 2a19462, on a machine shared with other work.
