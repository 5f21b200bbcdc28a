Omegna-LPM verification
=======================

Omegna-LPM is verified by self-checking cocotb tests against one transaction-level reference model. Unit
testbenches in ``dv/unit`` cover om_tnode, om_leaf, om_eng, om_dir, om_spt, om_mem, om_upd, om_csr, om_kin, om_res,
om_ecmp and om_acl, and the common modules have small tests of their own. The top-level tests in ``dv/top`` drive
``om_top`` through its ports with the shared testbench in ``dv/tb``, which holds the bus models, host memory with the
command and completion rings, the scoreboard and the cover model. Test inputs that the project writes itself are
kept in ``dv/tests/cases``. Bound SystemVerilog checkers run in every simulation, and a failed assertion fails the
test.

Reference model
---------------

The reference model in ``dv/model`` holds a synthetic table generator after the method of the SHIP document, a
builder that follows the document's algorithms and writes memory images and command streams (with knobs that force
a table into a given shape), and a versioned brute-force LPM over the route list. Every expected result comes from
the brute force. The builder's images are checked against it by an independent walker and never serve as expected
values. The top-level scoreboard checks every result against the versions that could have been in force while the
key was in flight, and a completion, of a fence or an error, marks the point after which every earlier commit must
be seen. The Reference model document lists the model's modules and commands.

For classification the model holds a versioned brute-force first-match classifier over the rule lists of every
ACL (``omodel.acl``), from which every expected ACL answer comes, committed under the same version numbers as the
routes, so a key's route, source and ACL answers must come from one version. A rule-set generator after the method
of "ClassBench: A Packet Classification Benchmark" (``omodel.aclgen``, with the team's own seed parameters for acl-,
fw- and ipc-like sets in ``dv/tests/cases/acl_seed_*.json``) derives IPv6 sets from IPv4 ones as the route generator
does. A builder after HiCuts and HyperCuts (``omodel.aclbuild``) cuts each list into a tree that follows the image
rules of the interface specification (section ACL images), refuses a list that it cannot fit and says why, and
software on top of it rebuilds subtrees make-before-break into free words and rows. The builder ranks the cuts of a
node by their space measure, builds out the best eight with plain cuts below them and keeps the one whose subtrees
store the fewest rules, and it keeps a tree of plain cuts where that stores fewer. Blocks of one tree share the
banks of a row where one is a run of the other. Its images are checked against the classifier by a walker, and each
block against the image rules by a check that works from the image alone, in the model's own tests only.

``make model-test`` runs the model's own tests, among them the group planner's rules, the exact spread bound of
ECMP groups (section ECMP spread), the ACL classifier's edges, the nine nested rules of one block, the command checks
of the three ACL commands, the builder against the classifier on generated sets and its blocks against the image
rules.

Test list
---------

``dv/tests.txt`` holds one row per test: its name, top level, file lists, test module and seed, followed by options.
The options set top-level parameters (``NAME=VALUE``), defines, environment variables, a filter on the test functions
to run, a time-out (900 s unless given) and ``random-init``, which starts every register and memory from values drawn
from the seed. The geometry of a top-level row is set by its parameters. The top-level rows run the simulation
geometry, and three of them the place-and-route geometry. The longest rows come first, so that they start first
under ``make -j``. The classification rows (``top_acl_*``) cover every field at its edges, trees of one to seven node
levels, blocks of 1 to 16 rules, every format error and malformed ACL command, uncorrectable words in every ACL RAM,
scrubbing, a route and an ACL change under one token, reset, and random 29k and 58k tables with acl-, fw- and ipc-like
sets under update streams. Three of them hold every ACL commit and posted write to its cycle. In
``top_acl_tokens`` a root entry, an in-place ACL word at each level and a repaired rule row each go into force between
a VRF default commit and an in-place leaf commit, each commit its own version, under keys in every cycle. Every key
is classified against the changing ACL and answered by one of the route changes, so its two answers must come from
one prefix of the ring, and every answer may change only across a cycle without a key, the token's. In
``top_acl_queues`` a blocker ACL whose walk reads every ACL RAM holds the posted queues full while trees, words
written twice and 668 rule rows stream, and a key of every leaf then reads each word and row back. Commits follow
posted writes waiting in full queues, and ACL commits run back to back. ``top_acl_reset_edges`` resets the block at
eight points of such a stream and of queued root commits, and checks that every root entry answers empty after the
sweep, that the ACL words, rows and root entries posted during the sweep and just after it all answer, and that a
leaf word written only before the reset reads cleared. The seven rate rows (section Rate tests) classify every key,
and the netlist table test (``top_netlist_table_pnr``) about four fifths of its keys. Every other top-level row sends
its keys unclassified, with random protocol, ports and ACL number, and checks each result as such.

The two token rows (``top_token_slots_bubble63`` and ``top_token_slots_small_bubbles``) send keys that one entry
answers, a VRF default, a short-prefix entry or a leaf word rewritten in place, while 24 commands change that entry,
one version each, posted in bursts so that several commits wait for their tokens. Keys come at full rate, with
one-cycle gaps, with uRPF at full rate and mixed, at ``BUBBLE`` 63 and at 1, 2 and 5. A later key never answers from
an older version, two keys transferred one after the other differ by at most as many versions as there were cycles
between them without a key and outside a second slot, and at full rate the versions still advance.

``make test`` runs every row, each in its own folder below ``build/test``, and ``make test-NAME`` runs one. A test
passes only if the simulator exits with 0 before the time-out and cocotb's results list at least one test case, of
which none failed, raised an error or was skipped. A failed assertion of a bound checker or an ``$error`` fails the
test even where cocotb reported a pass. A bound checker that reaches the end of a run without having seen its reset
low also fails it. Each test leaves a verdict, and the summary prints ``N passed, N failed``.

A test that fails on the current RTL is listed in ``dv/known_issues.txt`` with its reason and stays in the test list.
A listed test may fail without failing ``make test``, but the summary still counts it as failed. The list holds the two
rate rows with a slow host, which miss the node-word target because the ring fetch bounds them (known issues
document).

Rate tests
----------

Seven top-level rows measure the rate targets under a continuous update stream. In all seven every route names an
ECMP group, so every hit is resolved, and a stream of member words (posted blocks and committed single words) and
group commits runs beside the route stream. The member stream was chosen before any run: two member changes per
batch of route updates, and eight in ``top_rate75``. Every key is classified against one of six ACLs, an acl-, fw-
and ipc-like list in each family of 24 to 48 rules, loaded through the ring before the stream starts. The key's
destination, and with uRPF its source, is the route key's own, and the rest of its five-tuple lies inside a rule of
the ACL. The ACL stream was also chosen before any run: one ACL change per batch, the kinds taken in turn. They are a
tree built again from a new list of the same kind and size and linked by its root entry, the same committed in
place into the old root node word, and a rule block copied to a free row and linked by its leaf word committed in
place. Software posts batch *n* once the fence of batch *n* - *lag* - 1 has completed, with one lag shared by the
route planner, the group planner, the ACL software and the poster, so no word or rule row is reused while a key may
still read it: 8 (up to nine batches in flight) in the four rows on a 58k table and 1 in ``top_rate75``.
The measured window opens when the first fence completes and closes while the ring still holds work, and each row
checks that the command ring held an unread beat in every cycle of it, so the streams offer more than the block
takes. Each row reports node words queued (counter 9) and offered (posted in the window), member words and group
commits offered and executed, rule rows, ACL words and ACL root commits offered and executed, the ring's occupancy,
and intake stalls, against the target of one node-word write every 4 cycles. Counter 9 is checked against the words
posted over the whole run and counter 8 against the commands. No counter counts ACL words or rule rows written, so
those executed are the ones in the commands that counter 8 counted in the window. Each row also checks that every
result was classified (counters 0 and 19 agree) and that counters 20 to 22 match the ACL answers received.

.. list-table::
   :header-rows: 1

   * - Test
     - Load and table
     - Route updates
   * - ``top_rate75``
     - 75% offered random-key load
     - Mostly posted node words
   * - ``top_rate75_incremental``
     - 75% offered load on a 58k table over 20,000 cycles, whose node words are loaded by the backdoor
     - The builder's incremental stream: in-place commits, copy-on-write blocks, records, and a fence every 16
       updates
   * - ``top_rate75_leaf_commits``
     - 75% offered load
     - In-place leaf commits alone, over levels and engines
   * - ``top_urpf_rate75``
     - uRPF on every key at 75% slot load (37.5% of cycles offer a key), on a 58k table, from a pipe that offers
       no key in a second slot
     - The builder's incremental stream
   * - ``top_urpf_rate75_random``
     - As ``top_urpf_rate75``, with random arrivals that ignore the second slot. The wait of each key from its
       first offer to its transfer is measured.
     - The builder's incremental stream
   * - ``top_rate75_slow_host``
     - 75% offered load on a 58k table, with host reads that take 400 to 500 cycles
     - In-place leaf commits alone, with a fence every 32
   * - ``top_rate75_slow_host_incremental``
     - As ``top_rate75_incremental``, with host reads that take 400 to 500 cycles
     - The builder's incremental stream

The update engine's decoder rate is measured by two om_upd unit rows, ``upd_rate_each_kind`` and
``upd_rate_mix``, with every target ready, posted writes landing in the next cycle and intake taking every token.
Each stream waits behind a fence that finds four completions pending on a full completion ring, so that the beat
FIFO holds the whole stream before the decoder takes its first beat. ``upd_rate_each_kind`` runs back-to-back
commands of each kind (node words with and without commit targets, bin records, short-prefix and VRF-default
entries, tile reassigns, flips, group entries, posted and committed member words, ACL root entries, posted and
committed ACL words and rule rows). Flips are 128 beats apart, so that each finds its bank free. ``upd_rate_mix``
runs three random mixes of all kinds with at most four fences in any 128 beats, flips 128 beats apart and only
posted writes in the 96 beats after a flip, since commits behind a flip's toggle wait to join a group. A one-word
posted node write before and after the stream marks it, and the cycles between the two writes must equal the
cycles that the interface specification gives the beats between them (section Command rate): one per beat, and *k*
for a payload beat of *k* member words. Two one-word ACL writes go before the last marker, so that node words held
behind commit targets on their way to the memory have caught up when it is written. The specification states no fill for the decoder, so the cycles from the
held fence's start to the last marker, beyond the beats' own, are reported and not checked. ``upd_rate_fences``
runs 24 back-to-back fences and checks only the stated wait: a fence that finds four completions pending goes into
force after the write response of the oldest, the same number of cycles after it every time, and ``CMD_CONS``
points at it while it waits. ``upd_rate_backpressure`` runs the same streams with random readiness, landing delays,
host latencies and completion consumption, against the reference model. The environment variable ``UPD_RATE_SKIP`` (a
comma-separated list of kinds) leaves kinds out of that row for diagnosis, and the row then fails as incomplete.

In these rows and the ``upd_pipe_*`` rows below, a posted member word, ACL word or rule row may go ahead of earlier
commits that are still held on the write channel that both share, since the specification orders posted writes per
RAM and commits by their tokens. A commit never goes ahead of an earlier posted write, and node words and commit
targets reach the memory in the order that the specification gives. The older om_upd rows keep one order per
channel.

The ``upd_pipe_*`` rows hold directed cases of commands back to back in the decoder.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``upd_pipe_fence_behind_commit``
     - A posts 64 words at level 7, B commits a bin record and fence F follows, with level 7 held so that its
       words do not land. Neither B nor F goes into force while the words wait, and F's token and completion follow
       B's token.
   * - ``upd_pipe_commit_behind_full_queue``
     - A node command commits word 40 at level 2 and posts words 100 and 101 at level 3, whose queue takes word
       100 and then stays full. Then each kind of one-beat commit, and a committed node, member and ACL word,
       behind a command whose second posted word waits the same way. No commit goes into force before the word
       is taken and has landed.
   * - ``upd_pipe_last_word_unlanded``
     - A node command whose last beat is a posted word at level 4, whose posted writes do not land while those of
       every other level do: with one commit target, with four commit targets and other posted words, and with
       the words before the last held behind a full level-3 queue for 200 cycles. Neither the commits nor the
       fence behind them goes into force while that word waits, so the command's entry must count the posted word
       dispatched in its own cycle.
   * - ``upd_pipe_flip_behind_posted``
     - Flips of 1, 6 and 32 entries behind posted words whose level is held. The toggle and the commits behind it
       wait for the words to land.
   * - ``upd_pipe_cpl_full_in_flight``
     - Eight node commands with commits, records and fences on a completion ring of four with commits in flight.
       Everything before the eighth fence goes into force, the eighth fence and the commands behind it wait with
       ``CMD_CONS`` at the fence, and all follow in order once software consumes.
   * - ``upd_pipe_error_behind_good``
     - Each of eight failing commands (unknown opcode, reserved bit, level, engine, a rule row's length, SLVERR
       on the third beat and DECERR on the third payload beat of a member write, a fence header fetched with
       SLVERR) directly behind each of seven good kinds, with good commands behind it in the same burst. The good
       command finishes whole, the failing one writes only the member words of the beats before the failed one,
       and nothing behind it is dispatched.
   * - ``upd_pipe_flip_cut``
     - A ring reset, and a ``CMD_CONS`` write with ``RING_EN`` clear, in each of the 90 cycles from the arrival
       of a 32-entry flip's header. What is done must be the commands in ring order up to one, each whole, a flip
       with its toggle or not at all.
   * - ``upd_pipe_two_commands_cut``
     - The same, in each of 40 cycles, with a node command of three posted words and two commits and three
       one-beat commands behind it in the pipeline. Only the node command may be cut, after some of its posted
       words, and then none of its commits is written or in force.
   * - ``upd_pipe_fence_cut``
     - A ring reset in each of the 75 cycles from the arrival of a fence behind a record, through its token and
       its drain. The fence completes or has no completion, the ring reset finishes, and the next fence completes.
   * - ``upd_pipe_reset_edge``
     - A ring reset in each of 24 cycles from the arrival of a run of one-beat commits of every kind with a fence
       among them, every unit ready. No command shows its write after the edge that follows the one accepting the
       write, and a fence due at that edge has no completion.
   * - ``upd_pipe_cons_edge``
     - A ``CMD_CONS`` write with ``RING_EN`` clear in each of 24 cycles while fetched one-beat commits execute
       behind a node command that the memory held. ``CMD_CONS`` reads as the written index from the edge at which
       the write lands, no command starts from the edge after the one that accepts it, and the ring then runs from
       the written index.
   * - ``upd_pipe_four_commits_backpressure``
     - Back-to-back node commands of four one-word commit targets (levels 0, 2, 4 and 6): 8, 9, 10 and 16 of them
       while intake takes no token for 1,000 cycles, then 40 of them under each pairing of intake readiness (1,
       0.5, 0.1) and memory write readiness (1, 0.5, 0.2). Every commit goes into force and the ring drains.
   * - ``upd_pipe_window_behind_stall``
     - A stream of 900 beats at a host latency of 500 cycles behind a posted queue that takes nothing, behind
       one-commit node commands whose tokens are held, and behind fences that find four completions pending.
       Sixteen bursts stay in flight until half the beat buffer has arrived, no more than sixteen are ever in
       flight, the buffer fills to within a burst of 512 beats, and everything runs once the stall ends.

The ``top_pipe_*`` rows take the same cases to the top level, under lookups that the scoreboard checks. Where a
case needs posted words that wait, they go to the level-7 tile that every key reads, with ``BUSY_BUBBLE`` at 20,
and the word that a commit links first holds other data. A cut is a ring reset, or ``RING_EN`` cleared and
``CMD_CONS`` written to the producer index, accepted in each cycle of a window, which the test reaches by learning
the register port's delay and retrying an offset up to five times.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``top_pipe_fence_behind_record``
     - A posts 64 words at level 7 ending in a copy of the keys' leaf with one result changed, B commits the
       record to the copy and fence F follows; software rewrites the old leaf once F completes. B is first seen
       more than 200 cycles after its fetch and before F's completion.
   * - ``top_pipe_fence_cut``
     - A ring reset in each cycle from 4 cycles before a fence's arrival (its beats held in host memory) to 73
       after, behind an in-place commit. RING_RESET_DONE comes, no completion follows it, and both commands, posted
       again, are seen.
   * - ``top_pipe_flip_cut_reset``, ``top_pipe_flip_cut_cons``
     - A cut in each cycle from a 32-entry flip's arrival until its fence's token. Each flip moves its buckets
       between two displacement pairs whose slots hold the same records. Both banks, read by the backdoor, must
       come to hold the old pairs or the new pairs for every bucket within the time of a whole flip.
   * - ``top_pipe_two_commands_cut_reset``, ``top_pipe_two_commands_cut_cons``
     - A cut in each of 45 cycles from the arrival of a node command of 20 posted words and two in-place commits,
       with a VRF-default entry behind it. The changes seen are a prefix of the commands, the two commits together
       and only if the command was fetched whole, and all are seen once posted again.
   * - ``top_pipe_error_behind_good``
     - Five failing commands (unknown opcode, reserved bit, level 8, SLVERR on the third beat and DECERR on the
       third payload beat of a posted member write) each directly behind four good kinds, with a commit behind.
       The good change is seen at the halt, the commit behind only after the restart, and the member words of the
       beats before the failed one, read by the backdoor, are the only ones written.
   * - ``top_pipe_flip_behind_posted``
     - Flips of 1, 6 and up to 32 buckets behind the 64 posted words of ``top_pipe_fence_behind_record``, the bin's
       record at its new slot pointing at the copy, so that the toggle links it.

``top_scrub_posted_stream`` runs a memory level's scrub pass beside a steady posted stream to one tile at 75% load,
with a planted single-bit error in that tile, and measures the first pass against the specification's bound with
updates waiting (interface specification, section Scrubbing).

ECMP spread
-----------

The slot rule must give two slots of one group numbers of mixed hash values that differ by at most one. The
reference model checks this over all 65,536 mixed values for group sizes 1, 2, 3, 1,000, 1,009, 1,023, 1,024 and
five random sizes (``make model-test``). The shares that members receive from random flow hashes in simulation are
reported, not checked. The largest deviation of a member's measured share from its weight, in standard errors, is
given below (``make test``).

.. list-table::
   :header-rows: 1

   * - Test
     - Members
     - Largest deviation
   * - ``top_rate75_incremental``
     - 16, in 4 groups
     - 2.0 (weight 7 of 29 gave 0.263 against 0.241, over 1,524 results)
   * - ``top_ecmp_random_29k``
     - 21
     - 2.2
   * - ``top_ecmp_random_58k``
     - 8
     - 0.9

Cover points
------------

For every checked lookup of a top-level test, the cover model walks the loaded image and counts the features that
the walk used (the test-plan cover points). Each top-level test writes a report of its counts. ``make cover`` merges
the reports of every top-level row of ``dv/tests.txt`` and fails on a point at zero, or on a report that is missing,
cannot be read or lacks a point. It must follow ``make test``, whose reports it reads. A key on which the cover
model's walk disagrees with the scoreboard's accepted answer counts no point.

Line and branch coverage
------------------------

Line and branch coverage is measured on Verilator, with each row built with the bound checkers that it names and
with assertions on. ``make coverage-all`` runs every row of ``dv/tests.txt``, in parallel and the top-level rows
first. It runs outside CI, at each release, and the README's coverage figures are its figures. ``make coverage``,
the check of every landing, runs every unit row and the top-level rows named in the Makefile's
``COVERAGE_TOP_ROWS``. ``make coverage-NAME`` runs one row.

The report gives the lines and branches covered in each unit, with the simulation models of the RAM macros and the
bound checkers left out, and the number of the bound checkers' cover points that were hit. It fails when a row of
the run fails (other than a listed known issue), a row of the run leaves no coverage file, or a unit is under 90%
of its lines or of its branches after the waivers. Rows outside the run are neither read nor required. The report
also gives each unit's figures without the waivers, and ``build/coverage/report`` (``make coverage``) or
``build/coverage/report_all`` (``make coverage-all``) holds the list of uncovered places and the annotated sources.

The top-level rows take most of the time of a coverage run, and nearly every point that one of them covers is also
covered by the unit rows or by another top-level row. The set of ``make coverage`` is the smallest set of top-level
rows whose points, merged with those of every unit row, include every line point, branch point and bound-checker
cover point that all rows cover, compared point by point and not by percentage. It was chosen from the coverage
files of one run of every row, described below. ``make coverage-all`` merges the rows of ``make coverage`` again
from its own runs, gives their figures beside its own and lists every point that they miss
(``set_missed.txt``), so the choice is checked at each release. Every top-level row still runs in ``make test`` on
the simulator with every assertion, and no row has left ``dv/tests.txt``.

The set is ``top_ecc`` and ``top_ecmp_window_edges``. In the run of every row described below, the unit rows covered
1,582 of the 1,620 line, branch and checker cover points that all rows covered. The other 38 points need a
top-level row: 36 lie in om_top itself, which has no unit test, and every top-level row covers them or nearly so;
a line of om_upd_dec is covered by ``top_ecc`` alone; and a line of om_dir_disp by ``top_update_stream``,
``top_rate75_leaf_commits`` and ``top_ecmp_window_edges`` alone. No single row covers all 38, and the two named
rows do, at about 70 s of run time on Verilator against about 11,400 s for all top-level rows. The set of release
1.2 (``top_update_stream``, ``top_ecc`` and ``top_ring_reset_cpl_queued``) also covers them, but it is one row
larger. In the run of ``make coverage-all`` on commit 2a19462, with the pipelined update decoder, the set misses one
point that all rows cover, so om_upd has 819 of 820 lines with the set against 820 with all rows, and every other unit's
figures and every checker cover point are equal. The point is the default arm of the decoder's state register
(``om_upd_dec``), which only four top-level rows from a random initial state reach (``top_ecmp_group_sizes``,
``top_posted_before_commit``, ``top_shapes_poison`` and ``top_vacated_slot``), and ``top_ecc`` no longer does.

Waivers are listed in ``dv/coverage_waivers.txt``, each as a file, a line or line range, and the reason the lines
and their branches cannot be covered. The list is empty at present.

Verilator counts the statements and branches of procedural blocks only, so continuous assignments are not measured.
The constant functions of the common headers, which the RTL evaluates only at elaboration, are run on driven inputs
by their own unit test (``common_functions``).

The figures below come from one run of every row on Verilator (``make -j4 coverage-runs`` of the tree just before
``make coverage-all`` and ``make coverage`` were split, which ran every row, the same as ``make coverage-all``), and
the report of ``make coverage-all`` over those runs. The rows of ``make coverage`` were not run again: their figures
are those of the same runs, merged alone by that report, and the report step of ``make coverage`` over them gave
the same figures and passed. The four rate rows failed their node-word target, as the known issues list, and
their coverage files count. ``top_scrub_posted_stream`` failed in that run because the model of om_top did not make om_acl's scrub pass visible to the testbench, and it passed when run again on a model that does. With no waiver the figures with and without waivers are the same, and the bound
checkers' 12 cover points were all hit, by every row and by the set alike. Two places are left uncovered: the
default arm of om_upd_dec's state machine, which no state reaches, and the saturation of om_csr's
interrupt-coalescing age counter at 65,535 cycles.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines, every row
     - Branches, every row
     - Lines, ``make coverage``
     - Branches, ``make coverage``
   * - om_kin
     - 79 of 79 (100%)
     - 30 of 30 (100%)
     - 79 of 79 (100%)
     - 30 of 30 (100%)
   * - om_dir
     - 221 of 221 (100%)
     - 94 of 94 (100%)
     - 221 of 221 (100%)
     - 94 of 94 (100%)
   * - om_spt
     - 93 of 93 (100%)
     - 38 of 38 (100%)
     - 93 of 93 (100%)
     - 38 of 38 (100%)
   * - om_eng (with om_tnode and om_leaf)
     - 196 of 196 (100%)
     - 68 of 68 (100%)
     - 196 of 196 (100%)
     - 68 of 68 (100%)
   * - om_res
     - 104 of 104 (100%)
     - 64 of 64 (100%)
     - 104 of 104 (100%)
     - 64 of 64 (100%)
   * - om_mem
     - 223 of 223 (100%)
     - 100 of 100 (100%)
     - 223 of 223 (100%)
     - 100 of 100 (100%)
   * - om_upd
     - 787 of 788 (99.9%)
     - 298 of 298 (100%)
     - 787 of 788 (99.9%)
     - 298 of 298 (100%)
   * - om_csr
     - 299 of 300 (99.7%)
     - 67 of 68 (98.5%)
     - 299 of 300 (99.7%)
     - 67 of 68 (98.5%)
   * - om_ecmp
     - 117 of 117 (100%)
     - 52 of 52 (100%)
     - 117 of 117 (100%)
     - 52 of 52 (100%)
   * - om_acl
     - 389 of 389 (100%)
     - 118 of 118 (100%)
     - 389 of 389 (100%)
     - 118 of 118 (100%)
   * - om_top
     - 76 of 76 (100%)
     - 14 of 14 (100%)
     - 76 of 76 (100%)
     - 14 of 14 (100%)
   * - common
     - 151 of 151 (100%)
     - 60 of 60 (100%)
     - 151 of 151 (100%)
     - 60 of 60 (100%)

``make coverage-models`` builds every Verilator model of the coverage runs of every row without running a test, the
largest first and under make's job slots, so that ``make coverage-all`` finds them up to date. A model is
built once for each distinct set of top level, file lists, parameters and defines, and every test that shares the
set runs the same model.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate test bugs. Each row is a one-line RTL fault, given as
old text and new text at a file and line, with the unit, the kind (control or data), the fault operator, the test
that must catch it and its status. ``make mutants`` plants each row in its own copy of the repository, never in the
design, and runs the row's test on that copy.

``dv/mutants/draw.py`` draws the lines once, at random across the units by each unit's share of rows, half of them
in control logic, and picks each line's fault from a fixed list of operators. It appends rows and never rewrites
them, and later draws only add rows. A row that does not build or whose line is gone leaves the table as a comment
(``# left``) with its reason. Rows with an H number are hand-placed. Each plants a fault that the update-ordering
model found possible, for the directed top-level test written against it, and counts in no unit's share. A unit's
rows run once its name is in ``dv/mutants/enabled.txt``.

Each test first runs on a clean copy and must pass, and five times its run time, at least 120 s, limits its
mutants. A mutant is killed when its test fails, an assertion fires or the testbench's cycle watchdog stops it. A
survivor, a wall-clock time-out, a build error or a run that cannot start fails the target. At most two rows may be
waived, each with its reason in the status column. A waiver that rests on an equivalence proof
(``dv/mutants/proofs``) holds only while the proof passes, and ``make mutants`` runs the proof again each time.
A row whose status begins with ``equivalent`` is proved equivalent by its own eqy proof and is not a waiver. It
must survive, and its proof must be present and pass on every run, or the target fails.

In the current table 71 rows are drawn and four are hand-placed for the posted-write and fence-drain tests. Of the
drawn rows, 10 lie over om_ecmp and the lines that ECMP changed in om_res, om_upd and om_csr, 12 over the lines that
uRPF, the scrub age and om_csr's counter read map changed, 18 over om_acl and the lines that the ACL work changed
in om_upd, om_csr, om_res, om_kin and om_top, and 6 over the lines of om_upd that changed when its decoder became a
pipeline. Eighteen rows have left the table because their lines were rewritten, among them H01, whose line in the
update engine's sequencer took a further term (``head_delivered``) when the decoder became a pipeline. H05 plants
the fault of H01 on the rewritten line, so a commit again may join its group before the posted writes ahead of it have
landed. No row is waived. M07, M36, M68 and M88 are proved equivalent, and ``make mutants`` runs their proofs on
every run.

Two rows of the first draw over the ACL work, M68 and M70, are not the rows that ``dv/mutants/draw.py`` gives for
that draw, so the draw was made again over om_acl and every line that the ACL work changed, and its rows M74 to M82
were added to the table before any of them ran. The changed lines of om_mem are two data lines, which a draw of half
control rows cannot take, and those of om_dir, om_spt and om_ecmp are port declarations, so these units drew no row.

The draw over the pipelined decoder takes 6 rows, 3 of them in control logic, from the om_upd lines that changed
since the decoder's last state before the pipeline. Each row names the unit test that runs its line. The rows and
H05 were committed before any of them ran, and their run gave the results below.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Kind
     - Operator
     - Test
     - Result
   * - M83
     - ``om_upd_track.v`` 155
     - Control
     - invert_condition
     - ``upd_unit_stream``
     - Killed
   * - M84
     - ``om_upd_chan.v`` 103
     - Control
     - const_flip
     - ``upd_unit_stream``
     - Killed
   * - M85
     - ``om_upd_dec.v`` 482
     - Control
     - logic_and_or
     - ``upd_unit_member_order``
     - Killed
   * - M86
     - ``om_upd_dec.v`` 518
     - Data
     - swap_ternary
     - ``upd_unit_fetch_errors``
     - Killed
   * - M87
     - ``om_upd_seq.v`` 161
     - Data
     - const_flip
     - ``upd_unit_command_group``
     - Killed
   * - M88
     - ``om_upd_stage.v`` 84
     - Data
     - const_flip
     - ``upd_unit_stream``
     - Survived, proved equivalent
   * - H05
     - ``om_upd_seq.v`` 195
     - Control
     - hand
     - ``top_posted_before_commit``
     - Killed

M88 gives the staging slots' epoch counter another reset value. The slots compare only the difference between the
epoch of the posted head and that of the commit head, and every stored epoch is shifted alike, so no write to the
memory and no order between writes changes. Its proof takes om_upd_stage alone and keeps the counter, both slot
memories and their heads inside the partitions of the outputs, which abc's pdr proves in about two minutes. The same
proof fails on a copy whose commit head is taken as older when it is newer. H05 is killed by an assertion of the
update engine's ordering checker in ``top_posted_before_commit``.

The last full ``make mutants`` killed 65 rows and proved M07, M36 and M68 equivalent, each of which
survived its test. It found the lines of M23, M59 and H01 gone, and these rows then left the table. M50, which takes
a counter's pending carry from the other counter group, had survived the run before. The counter tests read LO at
random times, and only by chance in the one cycle in which a carry is still on its way to the high half, so the
``csr_unit`` row now also reads every counter's LO in each cycle around a carry.

Proofs
------

``make formal`` runs every proof in ``formal/`` with SymbiYosys and reports each task as proved, as bounded with its
depth, or as not proved. A failed, undecided or timed-out task fails the target. The proofs are made at small sizes.

.. list-table::
   :header-rows: 1

   * - Proof
     - Tasks
     - Properties
   * - ``om_fifo``
     - Flop and RAM FIFOs of 4 and 8 entries
     - A freely chosen entry leaves in order with its data, so nothing is lost or duplicated; occupancy and flags;
       a push when full or a pop when empty changes nothing
   * - ``om_secded``
     - One
     - A clean word decodes to itself, every single-bit error is corrected and flagged as single, and every
       double-bit error is flagged as double
   * - ``om_kin``
     - One
     - Admission and credits: a key and a token never enter together, credits stay within 0 to 64, the port is
       never ready without a free credit, a pair's halves enter in consecutive slots, no run of lookup slots exceeds
       the bubble limit while anything waits, and the stall causes are exclusive
   * - ``om_mem_sched``
     - Simulation and place-and-route geometries
     - No tile is read and written in one cycle or written twice, each tile has one reader by the tile map, a
       token's commit is written in its own cycle, and the posted head passes a waiting scrub access over at most
       ``OM_SCRUB_AGE`` times
   * - ``om_tnode``
     - Simulation and place-and-route geometries
     - Child index and next address against a plain reference
   * - ``om_ecmp``
     - Wider group table, wider member table
     - Table scheduling: every accepted word is written once, in order, to its own word, a free cycle goes to the
       posted head or to a scrub access that can be made, and a result comes five cycles after its lookup
   * - ``om_acl``
     - Pipeline at ``ACL_WORD_BITS`` = 2 and ``ACL_ROW_BITS`` = 1; root table; one level of 4 words; rule RAM of
       16 banks of 2 rows
     - RAM scheduling: no ACL RAM (the root table, a level or a rule bank) is read and written in one cycle or
       written twice, a lookup read is never moved or turned into a write, every accepted commit is written once,
       in its token's cycle, to its own word and in order, every accepted posted write lands once and in order with
       one landing pulse, a corrected scrub read gets one write-back unless a write to the word drops it and never
       one over a newer write, a due scrub access is chosen in its own cycle while none is chosen and keeps its word
       and kind until it is made or a write drops it, a free RAM or bank goes to the posted head or the chosen scrub
       access that waits for it (to the posted head while an aged scrub read waits behind a lookup's event), and a
       chosen scrub access is made by the ninth free cycle of its RAM or bank.
       Pipeline: the read slots of every ACL RAM are exactly the slots of the classified keys, the clearing sweep
       ends once and before any key or scrub access, a token never meets a read or the sweep, and the word port
       reaches the addressed level alone
   * - ``om_upd``
     - Ports and decode, each bounded to depth 23; commits, bounded to depth 19
     - Update ordering, including the ECMP and ACL commands: every commit handed to a unit goes into force by a
       token and none twice, a node command's commits go into force in one token, a group commit waits for the
       member words posted before it, a completion is written only after its fence has drained, and writes stay
       inside the geometry. The ports task checks the AXI4 and unit handshakes, the decode task the pipelined
       decoder's dispatch, and the commits task the commit groups and the posted-write counts behind each entry

The ``om_acl`` proof is split at the table. Its pipeline task takes om_acl whole and proves its properties by
k-induction of depth 8. The tokens are free there, but a token may only take a slot in which no key entered at the key
port, so the task shows that a commit never meets a lookup read. The root, level and rules tasks each take one
om_acl_table with the parameters that om_acl gives it at that geometry and prove the scheduling unbounded (abc pdr).
They assume the rules that the pipeline task proves (a token never meets a read, and the clearing sweep ends once
after reset, before any read, token or scrub access) and the update engine's rule that a token claims a commit already
handed over.

In every task the RAM is a stand-in with free read data. The proof script also makes free the walk state that the
root table and the levels pass on and the commit and posted readies of each table in the pipeline task, and the
error flags of every codeword in the table tasks, so the proof holds for every table content, walk and error. The
pipeline task takes om_acl's falling-edge registers as a stand-in that hands each input on in the same step, because
a step is one rising edge and the inputs change only then. The scrub interval is limited to 0 to 3 cycles. A scrub
access can be made only from the cycle after it is chosen, so the free cycles are counted from then. A cycle counts
as free for a scrub access when no lookup reads its RAM or bank and no scrub event waits behind a lookup's, and the
ninth such cycle is the *K* of 9 that the interface specification gives for the ACL RAMs (section Scrubbing). The
four tasks, each run by SymbiYosys as ``make formal`` runs it, took 137 s of process time in all (pipeline 28 s,
root 8 s, level 20 s, rules 81 s). A copy of om_acl_table that holds the posted head back beside an aged read that
waits for its event fails the level task's free-cycle property at step 12. The unit rows ``acl_unit`` and
``acl_unit_pnr`` reach the same case in the rule RAM, where a key reads bank 0 in the cycle of a scrub read of
another bank, so the read's event can wait behind the keys' events for many cycles. The levels cannot reach it
inside om_acl, because a scrub read there takes a cycle without a key read and the hold ends four cycles later,
before the next access can age, and the root table has no posted queue.

Protocol models
---------------

The update-ordering protocol is model-checked in Murphi by two small models in ``model/``, one of the messages and
one of the lookup pipeline cycle by cycle. ``make model`` compiles each with Rumur and ``-O2 -mcx16`` and fails when
a check fails, a cover statement is never hit, or a run passes five minutes. It then runs each superseded rule of
``model/refuted.txt`` from a copy of its model, and fails unless that run stops on the check named there. The
models run outside CI. The Update-ordering models document gives their sizes, what they leave out, their results
and the tests drawn from their counterexamples.

Fit check
---------

``make fit`` builds the team's 256k-prefix synthetic IPv6 table with 64k IPv4 prefixes at the full geometry in the
reference model and reports the bytes per prefix. Bytes count data bits only: 32 per tile word in use, 24 per bin
record, 8 per displacement codeword of a bucket in use in each bank, and 8 per valid VRF default or short-prefix
entry. It also builds the acl-like target of the requirements' later work, 1,536 IPv4 and 512 IPv6 rules over eight
ACLs, at the full geometry and reports words per level, rows used, stored rules, the replication and the largest
overlap that cannot be shadowed, with the fw- and ipc-like sets of the same sizes, and states the acl-like target as
met or missed with its figure. The target fails unless the table fits the memory within the target of 14 bytes per
prefix and the acl-like sets fit.

The route table takes 11.90 bytes per prefix and fits. The ACL sets, measured by ``make fit``, give the figures
below against sixteen banks of 1,024 rows and eight levels of 1,024 words. The acl-like sets meet their target, so
``make fit`` passes.

.. list-table::
   :header-rows: 1

   * - Sets
     - Rules stored (in leaf blocks)
     - Rows
     - Replication
     - ACL words (fullest level)
     - Largest unshadowable overlap
     - Result
   * - acl-like, the target
     - 12,428 (12,830)
     - 811 of 1,024
     - 6.09
     - 710 (181)
     - 9 rules
     - Fits
   * - fw-like
     - None
     - None
     - None
     - None
     - 21 rules
     - Refused, a region of each list keeps 17 to 21 rules at node depth 7
   * - ipc-like
     - 13,996 (14,257)
     - 1,007 of 1,024
     - 6.85
     - 774 (203)
     - 13 rules
     - Fits

CI schedule
-----------

``.ci/run`` installs what it is missing (make, Verilator, ccache, cocotb and pytest) and runs every check on one
machine, with as many jobs at a time as ``nproc`` gives. Its summary counts every check and every test, and it
fails when any check fails. A test listed as a known issue counts as failed without failing the run.

#. Every check runs under one ``make -j`` (``.ci/ci.mk``), whose job server holds one slot per core. The proofs,
   each test, each coverage run, each compile job of a Verilator model, each mutant and each of lint, ``elab`` and
   ``model-test`` takes a slot while it runs, so the machine is neither idle nor loaded past its cores, whatever
   their number. The wall-clock limits of the test runner and of the proofs assume one core per job, which this
   keeps: when the proofs ran beside the tests and mutants with no such limit, their solvers got too little of the
   machine and timed out.
#. The proofs start first, one at a time in one slot, the bounded proof of the update engine, the longest, ahead
   of the rest. The Verilator models of ``om_top`` that the rows of ``make coverage`` need follow, because they and
   the coverage runs of those rows are the longest chain. The present set needs only the model at the simulation
   geometry, so the model at the place-and-route geometry is not built in CI. The tests follow, the longest first,
   then lint, ``elab`` and ``model-test``. Each coverage run starts as soon as its model is built and a slot is
   free, the top-level rows first.
#. ``make cover`` and ``make mutants`` start when the tests are done. A mutant's test has then just passed on the
   same tree, so its time sets the mutant's limit without a clean run of its own (``MUTANT_CLEAN_FROM``).
#. ``.ci/run`` prints, for every check, when it started and ended and the CPU time it took.

What keeps the run short:

- ``make coverage`` runs every unit row and only the named set of top-level rows on Verilator (section Line and
  branch coverage), which together cover every point that all rows cover. Every top-level row still runs in
  ``make test`` on the simulator, with every assertion, and ``make coverage-all`` runs every row on Verilator at
  each release.
- A coverage model is built once for every set of top level, file lists, parameters and defines, and every test
  that shares the set runs the same binary. Under ``make -j`` a build's compile jobs take slots of the job server
  instead of a count of their own.
- The Verilator run-time library, which every model compiles with the same options, goes through ccache, so all
  but the first build find it in the cache (``build/ccache``).
- The coverage models are built without Verilator's timing scheduler, which the RTL does not need, and only the
  signals that the top-level tests read are visible through VPI in the model of ``om_top``. A model's sources are
  compiled as one file per job, and only a model that five or more rows share has its hot code optimized (the tool
  notes in ``tools/README.rst`` give the build and run times behind both choices).
- The simulator runs with one thread, the test runner reads cocotb's settings in its own process, and the CI run
  calls the Python interpreter itself rather than a version manager's wrapper.
- A mutant run stops at its first failing test function (``COCOTB_MAX_FAILURES=1``).

``make coverage-all``, ``make model``, ``make fit``, ``make synth``, ``make pnr`` and ``make pnr-gate`` run outside CI.
