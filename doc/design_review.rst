Design review
=============

The architecture plan was reviewed before design work by readers who had no part in it and were given only the
requirements and the plan. Each finding below was shown with a concrete failing case, and the plan was changed
before the RTL was written. A second reading of the plan later added the findings R-13 to R-16, and a review of the
commit-token scheme, done in the same way after the tokens were built, added R-17 to R-21. A reading of the
update-ordering rules of the specification (commit groups, fences without a barrier, the completion queue, retries
and ring reset) by a reader who had no part in them and did not read the RTL added R-22 to R-33. The plan of the
source-address uRPF lookup was reviewed in the same way before its RTL was written, by a reader given the
requirements, the plan and the specification of release 1.0, which added R-34 to R-37. The plan of weighted ECMP
member resolution was reviewed the same way, by a reader given the requirements, the plan and the specification of
release 1.1, which added R-38 to R-42. The plan of five-tuple ACL classification was reviewed the same way, by a
reader given the requirements, the plan and the specification of release 1.2, which added R-43 to R-47. That reader
also recomputed the stage budget, the ACL memory and the fence drain point and found them sound. The plan of the
update engine's decoder at one beat per cycle was reviewed the same way, by a reader given the requirements, the
plan and the specification of release 1.2, which added R-48 to R-52. That reader found a posted write ahead of an
in-place commit, a payload error after earlier beats were written, a full commit queue and a flip behind posted
writes sound once these fixes were made. The last column
names the test or run that covers each finding, or says that none does yet.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R-1
     - The short-prefix table was sampled in another cycle than the bin record. A key of 10.1.2.3 that missed its
       bin because the record for 10.1/16 had not landed, but read the new entry for 10.0.0.0/8, returned a result
       that no version holds.
     - high
     - Every RAM of a lookup is now written by commit tokens in the very stage in which lookups read it, so all of a
       lookup's reads belong to one version (see R-13).
     - ``top_record_short`` (record and short-prefix commits back to back, affected keys looked up every cycle).
   * - R-2
     - A flip gave a new bin the live slot of another bin of its bucket, or a slot vacated by a flip was reused while
       a lookup that read the old displacement had still to read it.
     - high
     - Software rules in the interface specification (Updates, Versions): new slots of a flip are free, vacated
       slots are reused only after a later fence completion. Tokens keep the toggle in order with record writes.
     - ``dir_unit`` (flip tokens landing between a lookup's displacement and record reads), ``top_flips``
       (flips under lookups of the bucket's bins, an insert into a full bucket) and ``top_flip_between_reads``
       (toggles landing between the displacement and record reads of the moved bins' keys, looked up every cycle).
   * - R-3
     - A flip that failed on its second payload beat had already changed the inactive bank, and a later flip made
       the half-written entries live.
     - high
     - The whole flip is fetched and checked before its first bank write; at most 32 entries.
     - ``upd_unit_fetch_errors`` and ``top_failed_flips`` (SLVERR on the last payload beat, an out-of-range bucket,
       then a good flip).
   * - R-4
     - A soft ring reset with read bursts outstanding let stale beats arrive after the restart and be decoded as
       commands.
     - high
     - The ring reset stops requests, drains every outstanding burst to its last beat and every write response,
       discards, and only then sets RING_RESET_DONE; doorbell and restart wait for it.
     - ``upd_unit_ring_reset``, ``upd_unit_ring_reset_storm`` and ``top_ring_reset``.
   * - R-5
     - A doorbell in the first cycle after reset let commands write RAMs that the clearing sweep then zeroed.
     - high
     - Nothing is fetched before the sweep is done; the doorbell is kept.
     - ``upd_unit_doorbell_reset`` and ``top_hard_reset`` (key, register access and doorbell in the first cycle after
       reset).
   * - R-6
     - A skid buffer at intake delayed the key accepted in the cycle a bubble was decided, so its latency differed
       from its neighbours'.
     - high
     - No storage between acceptance and admission; the ready is a register decided a cycle early.
     - ``top_latency`` (forced bubbles, credit stalls, backpressure); every top-level test checks each result's
       latency.
   * - R-7
     - Per-VRF default routes did not fit the 256-entry short-prefix table (a /0 in every VRF and family needs
       8,192 entries).
     - high
     - A separate 8,192-entry VRF default RAM; short prefixes of length 1 to W − 1 only in the table; overflow
       expanded into default-only records by the builder.
     - ``top_vrf_defaults`` (a /0 in every VRF and family) and ``top_many_short`` (over 256 short prefixes).
   * - R-8
     - Nine /128 loopbacks that share 124 bits could not be separated within eight levels of strides of at most 10.
     - high
     - Nodes store their offset and may skip bits; leaves check from their own offset.
     - ``tnode_unit`` checks nodes at skipping offsets; the builder's self-tests (``make model-test``) build and walk
       the nine-/128 case; ``top_skipped_bits`` (nine /128 under a /124 and 400 /127 under a /112 in one bin).
   * - R-9
     - The bins of realistic tables at 23-bit (IPv6) and 16-bit (IPv4) widths exceed 16,384 records.
     - high (budget)
     - The builder chooses the bin width per family; the SHAPE register accepts 8 to 24.
     - ``make fit`` (IPv4 at 16 bits, IPv6 at 22 bits, 13,487 of 16,384 records).
   * - R-10
     - The word budget of 14 bytes per prefix leaves about 0.36 to 0.39 words per prefix, and one child per word
       spent more.
     - high (budget)
     - Packed child leaves (two or four per word), continuation words without a repeated header, and a space
       measure counted in words.
     - ``make fit`` (11.90 bytes per prefix, 109,749 of 131,072 words).
   * - R-11
     - Commits serialized in the decoder limited updates to about one word every 10 cycles.
     - high (budget)
     - Sequence-numbered writes; commits wait as tokens, not in the decoder; several targets per command; fetch
       deep enough for a 500-cycle host latency.
     - ``top_rate75`` (no intake stall at 75% load; node words landed at 0.509 per cycle) and
       ``upd_unit_fetch_rate`` (fetch at one word every 4 cycles with a 500-cycle host latency).
   * - R-12
     - A nearly full memory had no free runs for copy-on-write of large child blocks.
     - high (budget)
     - In-place commit of a word under the version rules; the builder keeps free words per engine and level.
     - Partly: the builder's self-tests apply 1,000 checked updates to the nearly full acceptance image;
       ``top_update_stream`` runs a continuous stream on a 29k table, not on a full one.
   * - R-13
     - Closely spaced commits let one lookup mix versions. A lookup read its record and an invalid VRF default at
       cycle *t*; a /0 landed at *t* + 1 and an in-place rewrite removed its /48 from a level-7 leaf at *t* + 10;
       the lookup read the new leaf about 39 cycles later and missed, an answer of no version.
     - high
     - Commits are tokens that enter at intake in command order and write each RAM in the stage where lookups read
       it, so a lookup sees exactly the commits ahead of it.
     - ``top_close_commits`` (the case itself, keys looked up every cycle) and the update-ordering models
       (``make model``).
   * - R-14
     - A slot vacated by a flip kept a valid record; after the bin's routes were withdrawn and its nodes reused, a
       later flip mapped the bin back to the stale slot and lookups walked reused nodes.
     - high
     - Software writes each vacated slot invalid after the fence that follows the flip and before the bucket's next
       flip; the builder does so.
     - ``top_vacated_slot`` (a stale copy of a record left by a flip, invalidated after the fence, the bin mapped
       back to the slot by a later flip: no stale answer) and ``top_flips``.
   * - R-15
     - After a halt it was open whether execution resumed at the failing command or after it, and prefetched beats
       of an unknown-length command could be decoded as commands.
     - medium
     - At a halt every fetched beat is discarded and every outstanding burst drained; CMD_CONS stays at the
       failing command, software may rewrite it, and a restart refetches from it.
     - ``upd_unit_cons_rewrite`` and ``top_malformed`` (restart from a rewritten CMD_CONS).
   * - R-16
     - A stuck bit in a frequently read record filled the error log with corrected entries, so a later
       uncorrectable word elsewhere was only counted as an overflow.
     - medium
     - Corrected errors at an address already in the log are not entered again, and the first uncorrectable
       address of each RAM is held in its own register until software clears it.
     - ``csr_unit`` (suppression, overflow, held uncorrectable address per RAM) and
       ``csr_unit_errors_same_cycle``.
   * - R-17
     - In one cycle a token rewrote a word of a tile in place, the posted-queue head targeted the same tile and the
       scrubber read the word; two writes could meet one single-port tile, or a scrub write-back of the old word
       could land after the commit and turn the version back.
     - high, if unhandled
     - The RTL already gave the tile to the commit and dropped a write-back of a word written after its scrub read;
       the specification's table of requests that meet now says so, for the tiles and for the directory RAMs.
     - ``mem_unit_meet``, ``mem_unit_meet_pnr``, ``dir_unit_meet`` and ``dir_unit_meet_pnr`` (the three requests in
       one cycle with a correctable error on the scrubbed word, and commits 1 to 5 cycles after the scrub read,
       memory contents checked); the tile scheduling proof of ``make formal``.
   * - R-18
     - The reuse rule let software free a word that a later commit had linked again: record to X, X to leaf L, Y
       posted to L, X rewritten in place as a leaf, the record committed to Y, a fence; L was free by the rule but
       reachable through Y.
     - high
     - A word or slot may be reused only when it is unreachable in the version in force when a later fence
       completes. The builder frees only words that no record reaches at the fence.
     - The builder's self-test of that stream (``make model-test``) and ``top_relink`` (the stream with the bin's
       keys looked up every cycle).
   * - R-19
     - A node command's commit went into force when its beat was decoded, so a later beat answered with SLVERR left
       half a command in force, and with two commit targets only one landed.
     - high
     - Commit targets are held in the update engine until the command's last beat has arrived with OKAY and passed
       every check; at most 4 per command, more is a COUNT error.
     - ``upd_unit_whole_command``, ``upd_unit_commit_count`` and ``top_cut_command`` (the cut command with one and
       with two commit targets, keys looked up every cycle, then a restart that applies it whole); the bounded
       check of the update engine in ``make formal``.
   * - R-20
     - One commit per intake gap capped in-place updates at one word every 4 cycles at 75% load, and the fence
       barrier cost a drain per fence: 16 in-place updates and a fence took about 112 cycles.
     - high (budget)
     - A token carries a group of commits, at most one per RAM, which goes into force whole; a fence is not a
       barrier and completions wait in a queue in ring order.
     - ``upd_unit_group_close``, ``upd_unit_fence_no_barrier``, ``upd_unit_cpl_retry``, ``top_fence_no_barrier``,
       ``top_rate75_incremental`` and ``top_rate75_leaf_commits`` (75% load over 20,000 cycles on a 58k table, no
       intake stall; with every key classified and an ACL update stream a node word every 5.0 and 5.4 cycles, below
       the target, see the known issues document); the update-ordering models (``make model``).
   * - R-21
     - Keys offered in every cycle with no update waiting forced no bubble, so the directory, VRF-default and
       busy tile scrubbers never got a slot.
     - medium
     - A due scrub access counts as waiting in the bubble rule for every scrubber; the specification bounds each
       pass by the SCRUB and BUBBLE registers.
     - ``mem_unit_full_load``, ``mem_unit_full_load_pnr``, ``dir_unit_full_load_pnr`` and ``spt_unit_full_load``
       (each scrubber at full load, planted errors repaired within the bound); ``top_scrub_full_load`` and
       ``top_scrub_default_bubble`` (a key every cycle, planted errors in a tile word, a displacement entry, a record
       and a VRF default corrected in time, counter 12 advancing). At the top level the memory-level scrubbers also
       force bubbles, so the directory's own starvation is shown only by the unit tests.
   * - R-22
     - A group closed before a second commit to one level, and the token could be taken between any two joins, so a
       node command's commit targets could go into force over several tokens. Targets [level 3 drops R from leaf A,
       level 2 now points at leaf B, level 3 adds R to leaf B] in groups {1, 2} and {3}: a lookup between the two
       follows the new pointer and misses R.
     - high
     - The commit targets of one node command join one group: the first of two or more starts a fresh group, the
       token is withheld until the last has joined, and two commit targets at one level are a COUNT error, because a
       token carries one node commit per level.
     - ``upd_unit_command_group`` (commands of 2 to 4 commits behind an open group, a token that ends inside a
       command fails the bench), ``upd_unit_commit_count`` (two commits to one word, tile or level), the checker
       properties ``a_command_one_token`` and ``a_command_not_taken``, the bounded check of the update engine,
       ``top_commit_targets_fence`` and ``top_group_every_ram``.
   * - R-23
     - A fence completion write fails while 4 completions are pending and a fifth fence waits for room. The ring halts
       only at a command boundary, so if the waiting fence counted as under execution the ring would never halt and
       a restart would be ignored for ever.
     - medium
     - The specification says that a fence waiting for room in the queue has not started, so ``CMD_CONS`` points at
       it and the halt stops there. The RTL already behaved so.
     - ``top_cpl_write_retry`` (five fences behind a held completion).
   * - R-24
     - After CPL_WRITE_ERROR the halt can come much later, behind a long node command, and a restart written before
       it is ignored, so software that restarts on the cause alone waits for ever.
     - medium
     - The specification says that this halt sets ``RING_HALTED`` and the RING_HALT cause like any other, and that
       software waits for them before it restarts.
     - ``top_restart_before_halt`` (a restart written as soon as CPL_WRITE_ERROR is seen, while a long node
       command behind the fence is still being fetched: the ring still halts after it with ``HALT_INFO`` and
       ``CMD_CONS`` as specified, and a restart after the halt writes the held completion to its slot) and
       ``top_cpl_write_retry``.
   * - R-25
     - A completion write answered with SLVERR may still have landed, so a record of the current phase can sit at
       ``CPL_PROD``. Software that polls phase bits takes it, moves ``CPL_CONS`` past ``CPL_PROD``, and the ring then
       looks full, so the retry waits for ever.
     - medium
     - Software rule: only records below ``CPL_PROD`` are valid, and ``CPL_CONS`` never passes it.
     - None. The testbench's software reads only up to ``CPL_PROD``, so it follows the rule and does not show the
       hang.
   * - R-26
     - After a ring reset that dropped completions, software could not tell which of the commands since the last
       written completion took effect.
     - medium
     - The specification states that any prefix of them may be in force, that a dropped completion frees nothing,
       and that software posts them again so that a second run is harmless.
     - ``top_ring_reset_cpl_queued`` (commands posted again after each reset, every lookup checked against the
       versions either side).
   * - R-27
     - "Pending" and "finds the completion ring full" were undefined for a ring reset: judged when the reset starts
       or when the token drains, and whether a fetched fence waiting for room counts.
     - low
     - The specification defines both as the RTL behaves: the queue's contents at the edge after the reset write
       are pending, and each is judged at the head of the queue against ``CPL_CONS`` of the cycle before.
     - ``top_ring_reset_cpl_queued`` (a reset behind a full completion ring, behind a fence waiting for room, behind
       a failed write) and ``top_ring_reset_draining`` (a reset written once ``CMD_CONS`` is past a fence and fewer
       than 53 cycles (44 before release 1.2) after the last key that missed the commit ahead of it, so that the fence's token is still
       draining: with room the completion is written before ``RING_RESET_DONE``, with the ring full it is written
       when ``CPL_CONS`` is advanced before the token drains and dropped when it is not).
   * - R-28
     - "The token is offered while its group holds at least one commit" excludes a group holding only a fence, whose
       completion would then never be written.
     - low
     - Wording: the token is offered while the group holds at least one member. The RTL already offered it.
     - ``top_fence_no_barrier`` (a posting that starts with a fence), ``top_cpl_queue_full``.
   * - R-29
     - The specification required every earlier command to be in force when an error completion is seen, but the
       messages model lets the error completion pass earlier commits.
     - low
     - The model's notes say that it checks only the weaker rule. The RTL gives the error completion its own token
       behind every earlier commit.
     - The top-level scoreboard, which treats every completion as the point after which earlier commits must be seen
       (``top_malformed``, ``top_cpl_queue_full``); not model-checked.
   * - R-30
     - The reuse rule said "no commit between the unlinking commit and that completion", mixing ring order and time:
       a commit after the fence in the ring can go into force before the fence's completion.
     - low
     - The rule is stated in ring order: no commit after the unlinking commit in the ring, up to the reusing write,
       links the word again.
     - ``make model`` (the update-ordering model follows the ring-order reading, and the superseded rule is refuted).
   * - R-31
     - Only posted writes before a commit in the ring had to land first, so a command [commit linking P, posted P]
       could let the commit into force before P was written.
     - high
     - The specification says that a commit also waits for every posted target of its own command. The RTL already
       did so, because held commits enter the sequencer after the last beat, with the posted counts of that moment.
     - ``top_posted_behind_commit`` (node commands of [commit linking a new child, long posted runs in tiles that
       the keys read, the child], with stale data in the child's words and keys that reach it looked up every
       cycle). The rule for posted writes ahead of a commit is covered by ``top_posted_before_commit``, which kills
       the hand-placed mutants H01 and H02.
   * - R-32
     - The halt information was ambiguous for a failed fence completion with a malformed command behind it.
     - low
     - Stated once: ``HALT_INFO`` holds code 11 or 12 and opcode 6, ``CMD_CONS`` is at the malformed command, and a
       restart writes the fence's completion and then runs the malformed command again.
     - ``top_cpl_write_retry`` (a malformed command behind a failed completion).
   * - R-33
     - Whether a failed completion write counts toward INT_COALESCE.COUNT was unstated.
     - low
     - Stated: only completions written with OKAY count.
     - ``top_coalesce_failed_write`` (COUNT 2: COMPLETION stays clear through one or two failed writes of the first
       fence's completion, the halt and its rewrite with OKAY, and through a failed write of the second after the
       first was written, and rises only after the write response of the second completion written with OKAY).
   * - R-34
     - With ``BUBBLE`` = 63, an update always waiting and a key offered every cycle, keys fill the 62 cycles after a
       bubble, a key with uRPF is accepted in the 63rd, its second half takes the 64th and the bubble moves to the
       65th, so the record, displacement and VRF-default RAMs see 64 busy cycles in a row.
     - medium
     - The bubble is decided one slot early: after a run of ``BUBBLE`` − 1 slots with something waiting, unless the
       cycle was a pair's first half, in which case the bubble follows the second half.
     - ``kin_unit`` (a pair starting at every run position around ``BUBBLE`` − 1 with a write waiting, ``BUBBLE`` of 1,
       2 and 63), ``top_urpf_pairs_meet`` (a token always waiting and pairs at slot ``BUBBLE`` − 1 for ``BUBBLE`` of 1,
       8 and 63: every run ends where the rule says), the run bound in the om_kin checker and in ``make formal``.
   * - R-35
     - The second slot of a key with uRPF holds back the next key, but the plan called it no stall, so a rate test
       reading the stall counters passed while 3 keys in 8 waited at 37.5% uRPF keys per cycle.
     - high
     - The second slot is a stated reason for ``s_key_tready`` low with its own counter (16). The uRPF rate target
       is defined for a pipe that offers no key in a second slot, and the wait of random arrivals is measured and
       reported.
     - ``top_urpf_rate75`` (a pipe that offers no key in a second slot: no stall, counters 5, 6, 7 and 16 still; the
       node-word rate is below its target with the ACL update stream, see the known issues document),
       ``top_urpf_rate75_random`` (random arrivals: the wait per key is reported and
       counter 16 equals the testbench's count), ``top_urpf_flow_control``.
   * - R-36
     - A source address with a /32 route whose result the forwarding pipe maps to discard (a source-based
       blackhole) passed loose mode, because it hits a route longer than /0.
     - high
     - A register-set range of discard result indices; a source answer in it fails.
     - ``top_urpf_discard`` (a source-based blackhole route in the range, hits at both ends, just outside and with an
       empty range) and ``res_unit`` (the range ends and a range that changes every cycle).
   * - R-37
     - The plan added a cycle to every key's latency for the join of the two answers, while it said that keys
       without uRPF behave as in release 1.0; a pipe built to 1.0 expects 52.
     - low
     - om_res joins the answers on the destination half's way into the output register, so the latency stays 52
       for every key; GEOMETRY still gives 52 and VERSION gives 1.1.
     - Every top-level test reads the latency from GEOMETRY and checks every result against it; ``csr_unit`` checks
       VERSION.
   * - R-38
     - Member word 51 holds slot 102, the last of live group g, and slot 103. A committed write of slot 102 alone has
       one token cycle and must write all 72 bits without knowing slot 103: if slot 103 is live, group h's flows get
       a wrong index as a hit; a posted write to slot 103 that merged by reading word 51 before the token would lose
       the commit; and if word 51 is uncorrectable, a merge re-encodes the damaged partner and lookups get a wrong
       member instead of poison.
     - high
     - The 64-bit word is the unit of every member write and carries both slots from the command. Group bases are
       even, so no word holds slots of two groups, and posted member words go only to words that no group entry
       covers. An odd base halts the ring with code 13.
     - ``top_ecmp_committed_words`` (committed one-word writes beside live neighbouring groups, a posted block after
       a commit in the ring, an uncorrectable member word repaired by a committed write), ``top_ecmp_in_place`` (an
       in-place change that moves only the flows of its word), ``top_ecmp_malformed`` (odd base),
       ``upd_unit_malformed``.
   * - R-39
     - With the window at indices 0 to 4,095, a key with no route leaves om_res as a miss with index 0, which lies in
       the window, so every miss would report an empty group 0, and once group 0 has members, unrouted traffic gets
       a next hop.
     - medium
     - Only a destination answer with status hit is resolved.
     - ``top_ecmp_window_zero_bounds`` (window at BASE 0 with misses, poisoned answers and hits on group 0), ``res_unit``.
   * - R-40
     - Group and member reads done the way the directory does them (a request register, the RAM's address register,
       raw data and flips registered, correction in the next stage) take five cycles, so the result would transfer
       57 edges after its key, one over the 56-cycle limit, and 58 with the multiply and the add apart.
     - medium
     - The group RAM is addressed from om_res's stage-49 logic without a request register, and the multiply and the
       base add are one carry-save sum registered as the member request, so the result transfers at edge 56. GEOMETRY
       and VERSION give 56 and 1.2.
     - Every top-level test reads the latency from GEOMETRY and checks every result against it; ``make synth`` and
       ``make pnr-om_ecmp`` time the merged paths at 400 MHz.
   * - R-41
     - On a geometry with 1,024 group entries, a route to window base + 2,000 read entry 976 and returned another
       group's member as a hit, and the reference model had no answer for it.
     - medium
     - A group number at or above the group table's size gives a poisoned result without a read, logged as a format
       error of the group table.
     - ``top_ecmp_window_zero_bounds`` (group numbers 1,023, 1,024 and 4,095 on the simulation geometry),
       ``ecmp_unit``.
   * - R-42
     - The plan stated that each slot receives 64 or 65 of the 65,536 hash values, which holds only for sizes 1,009
       to 1,024; size 1,000 gives 65 or 66 and size 3 gives 21,845 or 21,846, so a check built on it fails every
       smaller group.
     - low
     - Stated instead: two slots of one group receive numbers of mixed hash values that differ by at most one, so a
       member with *w* slots of *n* gets its share *w* / *n* to within *w* / 65,536.
     - ``make model-test`` (all 65,536 mixed values counted per slot for the tested sizes, bound checked exactly);
       the measured member shares over random flow hashes are reported by the ECMP random-table rows.
   * - R-43
     - ACL 3 holds rule 5, deny tcp 198.51.100.0/24 any eq 22, and rule 9, permit tcp any any eq 22. A key without
       uRPF that classifies from source 198.51.100.7, tcp, port 22 should hit rule 5, but the pipeline carried a
       source only as a uRPF key's second-slot address, so the compare saw a zero source or the next key's address
       and answered rule 9.
     - high
     - The key beat's source bits are read when the key asks for uRPF or classification, and the normalized source,
       protocol, ports and request of every classified key travel in a context pipeline of their own to the rule
       compare.
     - ``top_acl_fields`` (keys with and without uRPF back to back, with different sources, against rules that
       match on the source alone), ``kin_unit``.
   * - R-44
     - Nine tcp/22 rules, four sources (10.1.1.0/24, 10.1.0.0/16, 10.0.0.0/8, any) to 192.0.2.10/32, the same four to
       192.0.2.0/24 and 10.0.0.0/8 to any, all contain the point 10.1.1.5 to 192.0.2.10 and none covers a cut region
       whole, so that point's leaf needs nine rules, and blocks of eight refuse the list. A leaf word one level below
       its node also left a node at level 7 no place for its leaves.
     - high
     - Sixteen rule banks and blocks of 1 to 16 rules, read in one cycle; at most 7 - *s* node levels below a root
       at level *s*; the builder reports each set's largest overlap that cannot be shadowed.
     - ``top_acl_tree`` (the nine rules through the builder and lookups of that point, a block of sixteen rules over
       all banks, a tree at full depth with its leaf word at level 7), ``make model-test``
       (``test_nine_nested_rules_fit_one_block_of_nine``), the overlap figures of ``make fit``.
   * - R-45
     - Codes 0 to 12 of the error log's 4-bit RAM field were taken, so an uncorrectable word at ACL level 3 (code 17)
       read back as 1, a memory level of the route table.
     - medium
     - The RAM field is 5 bits (ERRLOG_DATA1 bits 12:8) with codes 0 to 12 kept, bits 3:0 read 15 for an ACL RAM,
       and the held uncorrectable addresses cover the ten ACL RAMs.
     - ``top_acl_lookup_errors`` (uncorrectable words at the root, a node, a leaf word at level 7 and a rule row in
       bank 15, read back from the error log and the held addresses), ``csr_unit``.
   * - R-46
     - Rule 10, permit tcp 10.1.1.0/24 any eq 22, shares a leaf with rule 20, deny tcp 10.0.0.0/8 any eq 22, and
       the leaf for 10.1.2.0/24 holds only rule 20. Rewriting rule 10 in place to 10.1.0.0/16 leaves key 10.1.2.5
       port 22 with deny where the new list says permit, and a rule stored in two blocks would need two tokens, so
       keys between them would see a mix that no list version explains.
     - medium
     - A committed rule-row write must keep the rule's match fields and number, so it serves to repair a damaged
       row. A rule changes through new blocks and a commit of the topmost changed word. The block does not check
       the fields, the reference model does.
     - ``top_acl_changes`` (rebuilds through new blocks under lookups, row repairs, and the model refusing the
       same change as a committed row), ``make model-test``
       (``test_committed_row_that_changes_its_rule_is_refused``).
   * - R-47
     - A header of 26 bits and sixteen references of 16 bits (kind 2, word 10, slot 4) take 282 bits, over the 256
       data bits of a node word.
     - low
     - A leaf word holds at most eight descriptors, so a reference is 14 bits (bits 13:10 give the kind, or a leaf
       and its 3-bit slot), and a node takes 28 + 224 = 252 bits. The include files refuse a field layout that does
       not fit.
     - ``top_acl_tree`` (a node with sixteen distinct children over two fields), ``make model-test``
       (``test_node_word_fits_sixteen_references_of_fourteen_bits``), the elaboration guard in the ACL include
       file.
   * - R-48
     - Command A posts 64 words at level 7, command B commits the bin record that links them and waits for them to
       land, and fence F follows. A fence that entered only the completion logic sent its token ahead of B, so its
       completion was written while B was not in force. Software then freed and rewrote the words that B unlinks,
       and lookups still on the old record returned a wrong next hop. With the fence's two entries made in two
       stages, a ring reset between them left a completion waiting for a token that never comes.
     - high
     - A fence or an error completion takes its place behind every earlier commit and its slot in the queue of
       pending completions in the same cycle, and waits, not started, while either is full (interface
       specification, section Completions).
     - ``upd_pipe_fence_behind_commit``, ``top_pipe_fence_behind_record`` (the A, B, F sequence with the keys
       reading A's tile at level 7, and the old leaf rewritten as soon as F completes), ``upd_pipe_fence_cut`` and
       ``top_pipe_fence_cut`` (a ring reset in each cycle from the fence's arrival through its drain).
   * - R-49
     - A node command commits parent word 40 at level 2 in place and posts new children at level 3, words 100 and
       101. Word 101's beat was checked but waited for a full level-3 queue, and the commit entry, handed on when the
       last beat was checked, counted only word 100. Its token entered once word 100 landed, and lookups followed
       the new parent into word 101, which still held a freed leaf.
     - high
     - The commits of a command move on as one entry only once every beat of the command has been taken by its
       queue, and the entry's count of posted writes to wait for includes the words dispatched in that cycle
       (interface specification, section Versions, and architecture document, section Updates).
     - ``upd_pipe_commit_behind_full_queue`` (that command with the level-3 queue held full, and each kind of
       one-beat commit behind a stalled posted beat), ``top_posted_behind_commit`` (commit targets ahead of their
       new child behind full level queues), ``top_pipe_fence_behind_record`` (a record behind the stalled last beat
       of a posted run), ``top_pipe_flip_behind_posted``.
   * - R-50
     - A 32-entry flip had written 10 entries into the inactive bank when a ring reset was accepted. Emptying the
       pipeline dropped the rest, the toggle and the copy-back, so the banks differed in 10 buckets, the next flip
       toggled with them, and keys of those buckets failed the key check and answered from the short-prefix table
       or the VRF default.
     - high
     - A ring reset or a CMD_CONS write empties only the decode stage and the staging of the command in progress. A
       flip whose entry writes have begun finishes with its toggle and copy-back, and commits already passed to the
       commit groups go into force (interface specification, section Ring reset).
     - ``upd_pipe_flip_cut``, ``top_pipe_flip_cut_reset`` and ``top_pipe_flip_cut_cons`` (a cut in each cycle of a
       32-entry flip, both banks read after each), ``upd_pipe_two_commands_cut``,
       ``top_pipe_two_commands_cut_reset`` and ``top_pipe_two_commands_cut_cons`` (a cut in each cycle of a node
       command with two commits and a VRF-default entry behind it).
   * - R-51
     - Sixteen bursts of 16 beats at a host latency of 500 cycles deliver 0.50 beats per cycle against about 0.4
       needed. With bursts issued only into free places of a beat FIFO of 256, beats waiting behind a full posted
       queue, a commit waiting for its token or a fence behind four pending completions held window space, and
       stalls in more than a fifth of cycles missed the node-word target.
     - medium
     - The beat FIFO holds 512 beats, and a burst is issued while it has room for every beat in flight, so 256 beats
       can wait without shrinking the window (interface specification, section Updates).
     - ``upd_pipe_window_behind_stall`` (the three stalls at a latency of 500 cycles); ``top_rate75_slow_host`` and
       ``top_rate75_slow_host_incremental``, which still miss the target at 0.146 and 0.179 node words per cycle,
       fetch-bound at 0.52 beats per cycle with an ACL change in every batch (known issues document).
   * - R-52
     - Six fences back to back with every target ready: the first completion waits about 53 cycles for its token
       to pass the drain point, so the fifth fence finds four completions pending and waits, and the decoder cannot
       take one beat per cycle.
     - medium
     - The rate is stated per command kind, and a fence that finds four completions pending waits for the oldest
       as the stated exception (interface specification, section Command rate).
     - ``upd_rate_each_kind`` and ``upd_rate_mix`` (mixes of at most four fences in any 128 beats),
       ``upd_rate_fences`` (back-to-back fences, the wait for a completion slot and nothing else),
       ``upd_rate_backpressure``.
