Design review
=============

The architecture plan was reviewed before design work by readers who had no part in it and were given only the
requirements and the plan. Each finding below was shown with a concrete failing case, and the plan was changed
before the RTL was written. A second reading of the plan later added the findings R-13 to R-16, and a review of the
commit-token scheme, done in the same way after the tokens were built, added R-17 to R-21. The last column names the
test or run that covers each finding, or says that none does yet.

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
     - ``top_rate75`` (no intake stall at 75% load; node words written at the offered 0.535 per cycle) and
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
       intake stall, a node word every 3.1 to 3.2 cycles); the update-ordering models (``make model``).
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
