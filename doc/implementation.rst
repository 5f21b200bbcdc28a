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
     - −69 ps, missed
   * - Worst setup slack by the layout estimate
     - not negative
     - +28 ps
   * - Cells
     - no target
     - 1,386,937

The figures are those of the full geometry with om_acl, whose rule banks of 1,024 rows take four fakeram7_256x256
and 24 fakeram7_128x64 macros each. The worst paths, and how they moved between syntheses, are listed among the
known issues. The full geometry has not been through place and route.

Place and route
---------------

``make pnr`` takes the place-and-route geometry of ``om_top`` (two 256-word tiles per level, RAM wrappers on the
ASAP7 fakeram and fakeregfile macros) through synthesis and the stock OpenROAD flow at 400 MHz. It is timed at the
slow (WC) and fast (BC) corners with separate minimum and maximum delays on every port. After synthesis this build
has 1,129,105 cells, so it is laid out unit by unit from one configuration (``syn/pnr/config.mk``) and the constraints
of ``syn/om_top.sdc``. The units are om_kin, om_dir, om_spt, om_eng (one of four engines), om_mem_level (one of
eight levels), om_res, om_ecmp, om_acl, om_upd and om_csr. The glue of ``om_top``, and of ``om_mem`` around its
levels, is not laid out. ``make pnr-UNIT`` runs one unit, and ``make pnr`` runs every unit and then ``make
pnr-gate`` (section Gate-level tests) and prints each verdict.

A unit passes when every one of these holds:

* setup slack at WC and hold slack at BC are not negative
* the router reports no DRC violation
* every net of the final layout is routed, by both routing checks below
* the routed netlist is proved equal to its RTL by the equivalence check

Routing is judged on the final layout by two checks, and both counts must be 0. OpenROAD reads the DEF that the flow
writes (``syn/pnr/routed_nets.tcl``) and counts the nets of two or more pins that have no wire or via. The router's
wiring check counts the opens and other faults in the metal of each net of the final database (see
``tools/README.rst``). The first check alone misses a net whose wire is broken, which the second finds. The detailed
router's own log and DRC report give no count of unrouted nets, so neither is used. A check that does not run, or a
report that is missing, cut short or holds a line that is not read, fails the unit (``syn/pnr/layout_figures.py``).

The figures below come from ``make pnr-UNIT``, with both routing checks. Cells include the buffers of the clock tree
and of timing repair, and the macros, but not the tap and filler cells. Every unit in the table passed and was proved
equal to its RTL by the equivalence check. om_acl is not in the table, because it does not pass (see below).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (macros)
     - Area (um²)
     - Utilization
     - Setup WNS at WC
     - Hold WNS at BC
     - Router DRC
     - Unrouted nets, wiring faults
   * - om_kin
     - 3,996 (0)
     - 515
     - 54%
     - +1,387 ps
     - +23.9 ps
     - 0
     - 0 of 4,407 nets, 0
   * - om_dir
     - 37,032 (38)
     - 18,533
     - 43%
     - +423 ps
     - +7.3 ps
     - 0
     - 0 of 40,431 nets, 0
   * - om_spt
     - 113,361 (8)
     - 41,760
     - 43%
     - +344 ps
     - +18.6 ps
     - 0
     - 0 of 113,932 nets, 0
   * - om_eng
     - 94,360 (0)
     - 11,314
     - 50%
     - +654 ps
     - +17.2 ps
     - 0
     - 0 of 98,221 nets, 0
   * - om_mem_level
     - 53,709 (4)
     - 13,812
     - 44%
     - +752 ps
     - +25.0 ps
     - 0
     - 0 of 56,123 nets, 0
   * - om_res
     - 30,133 (0)
     - 4,356
     - 44%
     - +814 ps
     - +19.4 ps
     - 0
     - 0 of 30,450 nets, 0
   * - om_ecmp
     - 10,091 (9)
     - 4,673
     - 42%
     - +849 ps
     - +25.7 ps
     - 0
     - 0 of 11,189 nets, 0
   * - om_csr
     - 24,947 (0)
     - 3,561
     - 49%
     - +886 ps
     - +19.6 ps
     - 0
     - 0 of 26,029 nets, 0
   * - om_upd
     - 53,032 (10)
     - 9,902
     - 48%
     - +471 ps
     - +20.8 ps
     - 0
     - 0 of 54,309 nets, 0

The layouts are of the RTL of commit 32d9f79, or of an earlier commit where that unit's RTL is the same. Between
those commits only constants of the include files that the unit does not read changed. om_kin, om_dir, om_res and
om_ecmp were laid out on commit 7d6bc70. om_mem_level was synthesized and laid out on 7d6bc70 and proved equal on
64cd742, and om_spt was laid out on 64cd742. om_csr and om_upd were laid out on 32d9f79. The figures of om_eng are
from release 1.1, because its RTL has not changed since. In these runs, on a machine shared with other work, place
and route took 1.5 to 15 minutes a unit (92 to 883 s) on 4 threads, the two routing checks 3 to 24 s and an
equivalence proof 8 to 109 s.

om_acl does not pass. Its layout, ``make pnr-om_acl`` on commit 7d6bc70, was stopped after 42 minutes, in global
routing, and gives no routing, DRC or equivalence figures. Its RTL has changed since (the free-cycle fix of its tables
and the wider rule row), and it was not laid out again, because neither change touches the loads of its ports or its
clock tree. After synthesis the unit has 274,546 cells, 65,173 of them registers, and 82 macros (58 fakeram7_128x64
and 24 fakeram7_64x256), on a die of 502 by 502 um at 40% utilization. Its clock tree reaches 65,255 sinks through 17
levels, with an insertion delay of 441 to 709 ps at WC and about 417 ps at BC. Every input port has a minimum delay of
50 ps, so a register loaded from a port misses hold by nearly the insertion delay. On the layout after the clock tree,
with wires estimated from the placement, 26,029 endpoints missed hold at BC (worst −367 ps), and the worst hold path
of every one of them started at an input port. Setup was met. The write ports load the commit and posted queues of all
eight levels directly, so each data bit of a word write drives about 96 registers, and ``acl_word_wr_level[1]`` alone
1,779. The reset input also misses removal there (−127 ps). Hold repair, which also works on the WC corner, where it
found a worst hold slack of −653 ps, stopped at its buffer limit after 67,729 buffers with that worst slack unchanged.
A repair of the saved clock-tree layout with a limit three times higher, tried outside the make target, gave the same
worst slack after eight passes and was stopped. Timed again with the minimum delay of every input raised by the BC
insertion delay (to 467 ps), as if the registers that drive the ports sat on the same clock tree, the same layout,
with the hold buffers already in it, met hold at BC at every endpoint (worst +7 ps) and setup at WC (+2 ps). The
misses therefore come from the minimum input delay against this unit's deep clock tree, not from its own paths. No
layout setting was found that closes them, and the constraints were not changed.

om_upd's register file macros have their M4 pins one spacing away from their own supply straps. Its layout
therefore moves each macro off the M5 tracks and blocks M5 behind the pins (``syn/pnr/om_upd.mk``). Without that
the router left over 500 violations.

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

The figures below are from ``make pnr-gate`` on commit 32d9f79.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Figures
   * - Synthesis of ``om_top``
     - done
     - 1,129,105 cells, 882 s
   * - Reset test
     - pass
     - every control output known in reset and after it
   * - Table test
     - pass
     - 18,737 answers checked (12,486 keys, about half of them with uRPF, 3,542 results resolved through ECMP
       groups and 302 empty-group results) and 9,985 ACL answers (5,219 matches, 4,766 no match, 2,501 keys not
       classified) over 25,117 cycles, 329 s with its model build
