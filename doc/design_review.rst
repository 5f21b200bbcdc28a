Design review
=============

The architecture plan was reviewed before design work by readers who had no part in it and were given only the
requirements and the plan. Each finding below was shown with a concrete failing case, and the plan was changed
before the RTL was written. A second reading of the plan later added the findings R-13 to R-16. The last column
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
     - ``dir_unit`` (flip tokens landing between a lookup's displacement and record reads) and ``top_flips``
       (flips under lookups of the bucket's bins, an insert into a full bucket).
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
       the nine-/128 case. No top-level run of that table yet.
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
     - Partly: the builder writes vacated slots invalid and ``top_flips`` runs its streams; no test provokes the
       stale record directly.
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
