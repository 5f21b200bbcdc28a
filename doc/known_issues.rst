Omegna-LPM known issues
=======================

Tests that fail on the current RTL are listed in ``dv/known_issues.txt`` (two rate rows, see below). Features not
yet built, targets not yet measured, and weaknesses found:

- The time of ``.ci/run`` held to two cores misses its target. The two-core run was made only for commit 0a6bb69:
  held to two cores (``taskset -c 0,1``) beside a six-core run and other jobs, it took 111 min (6,669 s) against the
  target of 100 and CI's limit of 120, exit 0, with 9,403 s of CPU time. The all-core run of commit 9fca3a9 met its
  target in 26.7 min with 9,516 s of CPU time. The README gives the breakdown of each run by check. Most of the time
  is the simulators' own, and the formal check, which runs its proofs one at a time, is the longest chain after the
  tests.
- The acl-like fit target is met only because the rule RAM was doubled to 1,024 rows per bank. ``make fit`` stores
  the 2,040 rules of the eight acl-like lists that stay out of the root entries as 12,428 rules in 811 of the 1,024
  rows (16,384 rules), a replication of 6.09, while the trees take only 710 of the 8,192 ACL words. At the earlier
  512 rows the target was missed. The builder's lookahead and the sharing of rows between blocks took the figure
  down from 13,596 rules in 871 rows. Trial builds outside the suite saved at most 2% more in
  the leaf blocks, with cuts built out from more bit positions (12,775 rules against 12,830) or with a second level of
  lookahead near the root (12,689). Most copies come from rules that name a source and leave the destination open,
  which land in every block of the destination cuts beneath them, and from the reverse kind. In a trial, the plain
  cuts of ACL 0 stored 427 rules instead of 1,272 once its 30 rules of the first kind were left out. One block of 16
  rules per key and seven node levels of at most four cut bits cannot keep the two kinds apart more cheaply. Blocks
  that may also hold rules that no key of their region matches, which the ACL images rules of the interface
  specification do not allow, would still take 9,349 rules in 605 rows with the same trees (``python3 -m omodel.fit
  --acl-only --shared-blocks`` in ``dv/model``). The fw-like lists are refused, a region of each keeping 17 to 21
  rules at node depth 7, and the ipc-like lists fit with little room, in 1,007 of the 1,024 rows. Both are reported
  only.
- A bound checker that ends a run without having seen its reset low fails the test, but the check is made once per
  simulation run, so in a run of several test functions the first reset arms the checkers for all of them.
- A poisoned source answer is tested from a memory-level word, a bin record, a displacement entry and a VRF default
  entry (``top_urpf_source_error``, ``top_urpf_source_entry_errors``) with one error pattern on one seed each and the
  scrubber off, so such an error meeting a scrub of the same RAM is not covered.
- ``top_urpf_zero_length`` gives a bin a default of length 0, which the builder never makes, by changing the builder's
  record before the load, and its expected answers are fixed values, not the reference model's.
- om_acl takes its inputs at the falling edge of the clock, so in the full design the paths into its ports from
  om_upd's dispatch and from the context and token pipelines of ``om_top`` have half a cycle. The unit's layout times
  them against the ports' maximum delay of 500 ps, and the full design times them only in ``make synth``, where none
  is among the 20 worst paths.
- The layout flow extracts the wiring of every unit with one set of RC figures for both corners, so the WC and BC
  figures differ by the cell libraries alone.
- The two rate rows with a slow host miss the node-word target, bound by the ring fetch. With host reads taking 400
  to 500 cycles, sixteen read bursts in flight bring 0.522 beats per cycle, and the command ring held an unread beat in
  every cycle of the window. The leaf-commit stream with its ACL changes takes 3.6 beats per node word and the
  incremental stream 2.9, so ``top_rate75_slow_host`` writes 0.146 node words per cycle and
  ``top_rate75_slow_host_incremental`` 0.179, against 0.25. At that latency the target needs about 32 bursts in
  flight (a beat FIFO of twice the depth), which the plan does not give. Neither row stalled its key port. Both rows
  are listed in ``dv/known_issues.txt``. The five rate rows at the host's usual latency pass with the pipelined
  command decoder (``top_rate75`` 0.585, ``top_rate75_incremental`` 0.273, ``top_rate75_leaf_commits`` 0.311,
  ``top_urpf_rate75`` 0.344 and ``top_urpf_rate75_random`` 0.317 node words per cycle), where the one-command-at-a-time
  decoder gave 0.184 to 0.204 in the four slower rows.
- The scrubbers of om_dir, om_spt and om_ecmp no longer close their unit's commit port for good when scrubbing is
  turned off while an aged access waits (``record_port_after_scrub_turned_off``,
  ``entry_port_after_scrub_turned_off``, ``commit_ports_after_scrub_turned_off`` failed on the earlier RTL). Once
  scrubbing is turned back on, an age kept from before takes the next free cycle at once.
- Release 1.1 queued an error completion while ring read bursts could be outstanding, against the interface
  specification, section Errors on the ring. A command refused from its first beat and spanning several bursts showed
  it (``top_ecmp_malformed_long``, a node command with member writes). Release 1.2 queues it only when no burst is
  outstanding, and the om_upd checker asserts it. The unit test's restart with bursts in flight, which relied on the
  old order, now halts the ring through a failed completion write instead, which still leaves bursts outstanding at
  the restart.
- Member shares from random flow hashes are reported, not checked. The exact spread bound is checked in the reference
  model over all 65,536 mixed values (``make model-test``).
- The testbench does not notice member words posted into a word of a live group (only the group planner's self-test
  checks that). ``top_ecmp_update_stream`` posts each batch after the previous fence completes, so group changes behind
  a draining fence run only in the netlist table test and the directed rows.
- While groups change, the cover model's walk often disagrees with the scoreboard's accepted answer (about 4,000 of
  10,800 keys in ``top_ecmp_make_before_break``), and those keys count no cover point. Checking is not affected.
- om_ecmp's clearing sweep takes 8,192 cycles at the full geometry (8,192 member words), the specification's limit.
  The ECMP tables were simulated at the simulation and place-and-route geometries only, and the full geometry goes
  through lint, the elaboration check and synthesis.
- No mutant row was drawn over om_kin's changed lines. The three candidates are plain register copies of the flow
  hash, to which none of the draw script's fault operators applies, and the rest of the change widens ports.
- The glue of ``om_top`` and ``om_mem`` is not laid out. The netlist table test runs on the simulator's two-state compiled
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
- The update engine's proof is bounded, not complete, and with the pipelined decoder it is shallower than the depth
  of 24 that release 1.2 reached with the one-command-at-a-time decoder. Its ports and decode tasks are bounded to
  depth 23 and its commits task to depth 19. At depth 24 the ports task took 667 s and the decode task 390 s on this
  machine, and the commits task took 8.6 minutes for step 19 alone, against the proof script's limit of 900 s a task,
  while CI's machine ran the other proofs about twice as slowly. At the depths given the three tasks took 214 s, 278 s
  and 262 s. The properties of the commits task past step 18 are checked only by the bound checkers in simulation.
- A SHAPE write refused while a second half is pending, and STATUS.PIPE_EMPTY between the halves of a uRPF key, are
  not tested at the top level, where they cannot be told apart from a pipeline busy with the first half. The om_kin
  unit test and checker cover the pending second half in the intake's busy output.
- Between two commits of one group the testbench cannot tell which version each address of a key saw, so it accepts
  destination and source answers of two versions possible in one commit state and counts those keys apart. None
  occurred in the runs so far, and every pair across a route change was checked against one version.
- om_csr's counter read map fits 13 to 32 counters, the specification's page, and another count stops lint,
  elaboration and synthesis. Because a Verilog-2005 port list cannot see the include files, the increment port is
  sized by a ``COUNTERS`` parameter that ``om_top`` sets to ``OM_COUNTERS``, and its default must follow ``OM_COUNTERS`` for
  om_csr alone (its unit tests and layout) to build.
- The lookup results of ``top_completion_drain`` show an early completion only when it is far early. With the fence
  counted as drained at its admission they go wrong, but with the drain counted 8 or 20 cycles early they stay
  correct, because software fetches its next command 10 to 15 cycles after the completion. Only the bound checker of
  ``om_top`` catches those (mutant H04).
