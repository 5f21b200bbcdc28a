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
     - −160 ps
   * - Worst setup slack by the layout estimate
     - not negative
     - +49 ps
   * - Cells
     - no target
     - 1,400,542

The figures are from ``make synth`` on the RTL in which each bank of om_acl's rule table starts its write decision
at registered copies of the chosen scrub access, which took 2 minutes on 4 threads. By ideal clocks the worst paths
run from the read pointer of om_ecmp's member posted queue to the tracking registers of om_upd's decoder
(``flip_rem_q``, −160 ps, and two more within 2 ps, 29 cells). om_acl has no path among the 20 worst. Before the
change its rule table was worst (−250 ps), from the scrub hold flag (``table_scrub_held_q``) through an inverter with
a fan-out of 455 and the bank's unbuffered write decision (about 1,020 ps) to the row-select registers of rule bank
13's read muxes, and the next worst paths (−90 ps) ran in om_csr's error log. om_upd and om_ecmp did not change and
had no path among the 20 worst of that synthesis, so their move comes from synthesis alone. By the estimate the
worst path runs from a row-select register of memory level 2 to the level's flip response (+49 ps). The worst paths,
and how they moved between syntheses, are listed among the known issues. The full geometry has not been through
place and route.

Place and route
---------------

``make pnr`` takes the place-and-route geometry of ``om_top`` (two 256-word tiles per level, RAM wrappers on the
ASAP7 fakeram and fakeregfile macros) through synthesis and the stock OpenROAD flow at 400 MHz. It is timed at the
slow (WC) and fast (BC) corners with separate minimum and maximum delays on every port. After synthesis this build
has 1,141,032 cells, so it is laid out unit by unit from one configuration (``syn/pnr/config.mk``) and the constraints
of ``syn/om_top.sdc``. The units are om_kin, om_dir, om_spt, om_eng (one of four engines), om_mem_level (one of
eight levels), om_res, om_ecmp, om_upd and om_csr. The glue of ``om_top``, and of ``om_mem`` around its levels, is
not laid out. ``make pnr-UNIT`` runs one unit, and ``make pnr`` runs every unit and then ``make pnr-gate``
(section Gate-level tests) and prints each verdict.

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

The figures below come from ``make pnr`` (or ``make pnr-UNIT``), with both routing checks. Cells include the buffers
of the clock tree and of timing repair, and the macros, but not the tap and filler cells. Every unit in the table was
proved equal to its RTL by the equivalence check.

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
     - 2,843 (0)
     - 369
     - 54%
     - +1,389 ps
     - +26.1 ps
     - 0
     - 0 of 3,195 nets, 0
   * - om_dir
     - 33,886 (38)
     - 18,352
     - 42%
     - +604 ps
     - +19.1 ps
     - 0
     - 0 of 37,286 nets, 0
   * - om_spt
     - 94,180 (8)
     - 40,206
     - 41%
     - +492 ps
     - +19.9 ps
     - 0
     - 0 of 94,752 nets, 0
   * - om_eng
     - 94,360 (0)
     - 11,314
     - 50%
     - +654 ps
     - +17.2 ps
     - 0
     - 0 of 98,221 nets, 0
   * - om_mem_level
     - 54,083 (4)
     - 13,798
     - 44%
     - +815 ps
     - +20.0 ps
     - 0
     - 0 of 56,492 nets, 0
   * - om_res
     - 25,492 (0)
     - 3,678
     - 44%
     - +869 ps
     - +18.9 ps
     - 0
     - 0 of 25,789 nets, 0
   * - om_ecmp
     - 10,243 (9)
     - 4,669
     - 42%
     - +828 ps
     - +27.6 ps
     - 0
     - 0 of 11,343 nets, 0
   * - om_csr
     - 18,578 (0)
     - 2,743
     - 47%
     - +974 ps
     - +20.3 ps
     - 0
     - 0 of 19,242 nets, 0
   * - om_upd
     - 66,699 (20)
     - 14,597
     - 46%
     - +572 ps
     - +26.2 ps
     - 0
     - 0 of 68,624 nets, 0

om_kin, om_res, om_ecmp and om_csr were laid out again on the RTL of release 1.2. The om_upd row is of the pipelined
decoder of release 1.3, with its staging slots and a fetch FIFO of 512 beats, laid out by ``make pnr-om_upd``. Its
FIFO doubles the register file macros to 20 fakeregfile_128x64. On the RTL with the ring-reset and CMD_CONS edge
fixes and RING_IDLE held through a flip's copy-back, synthesis took 23 s, place and route 374 s on 3 threads beside
other work, the two routing checks 18 s and the equivalence proof 37 s. An earlier run of the decoder before those
fixes gave +721 ps and +29.8 ps, with its worst setup path at WC from the input port ``mem_map_wr_ready`` to the
decoder's tracked word (``word_q``). The figures of om_dir,
om_spt, om_eng and om_mem_level are from release 1.1, whose RTL of those units release 1.2 does not change. In the
runs of release 1.2, place and route took 1 to 2.6 minutes a unit on 4 threads, on a machine shared with other work,
the two routing checks 3 to 8 s and an equivalence proof 1 to 16 s. In earlier runs of om_dir, om_spt, om_eng and
om_mem_level, place and route took up to 22 minutes and an equivalence proof up to 2.2 minutes.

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

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Figures
   * - Synthesis of ``om_top``
     - done
     - 1,141,032 cells, 221 s on 3 threads
   * - Reset test
     - pass
     - every control output known in reset and after it, 7 s
   * - Table test
     - pass
     - 18,460 answers checked (12,313 keys, 6,147 of them with uRPF, 3,542 results resolved through ECMP
       groups and 316 empty-group results) and 9,798 ACL answers (5,344 matches, 4,454 no match, 2,515 keys not
       classified) over 24,641 cycles, 151 s with its model build

The figures are from ``make pnr-gate`` on the RTL of release 1.3, on a machine shared with other work. An earlier run
on the decoder before its ring-reset and RING_IDLE fixes gave the same answers with 1,141,480 cells.
