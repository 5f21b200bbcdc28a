Omegna-LPM architecture
=======================

Omegna-LPM is a fixed-latency pipeline. A key enters at the intake, finds its address-block bin through a perfect
hash in the directory, and is then looked up by four group engines in lockstep, each walking one hybrid trie-tree
over eight memory levels. The resolution stage picks the longest answer, and an answer that names a weighted ECMP
group is resolved to one of the group's members from the key's flow hash. A short-prefix table and a VRF default
table run beside the directory, and om_acl classifies the keys that ask for it against an ordered five-tuple rule
list on RAMs of its own, handing the rule number to the resolution stage. Updates arrive as commands from host memory and are written either into memory
cycles that lookups leave idle (posted writes) or by tokens that travel down the pipeline (commits). The method is
the two-level scheme of "SHIP: A Scalable High-performance IPv6 Lookup Algorithm that Exploits Prefix
Characteristics" (Sections IV and V), with the formats of the interface specification.

.. code-block:: text

    keys --> om_kin --> om_dir ------> om_eng 0..3 (8 levels) --> om_res --> results
               |   ^       |   roots      |  requests ^ data        ^  ^  ^
               |   |       +-> om_spt ----|-----------|-------------+  |  | group, member
               |   |                      v           |                |  v
               |   |                   om_mem (8 levels x tiles, ECC)  |  om_ecmp
               |   |                      ^                            | ACL answer
               +---|----------------------|------> om_acl (root, 8 levels, 16 rule banks)
               |   | tokens               ^ posted and commit writes
               |   +-------- om_upd ------+--> om_dir, om_spt, om_ecmp, om_acl
               |                ^ AXI4 master (command and completion rings)
               +------------ om_csr <-- AXI4-Lite; interrupt

Pipeline
--------

The pipeline never stalls. Every stage register moves every cycle, so a lookup's latency is set by the stage count
alone. The only flow control is the key port's ready, which is a register decided one cycle ahead from the result
credits, the forced-bubble rule and the enables. A key accepted at an edge is in stage 0 after that edge.

.. list-table::
   :header-rows: 1

   * - Stages
     - Unit
     - Work
   * - 0 to 1
     - om_kin
     - Intake register, IPv4 normalization, bin bits per family
   * - 1 to 8
     - om_dir
     - Hash (1), displacement read at 2, ECC (4), GF(2^14) slot (5), record read at 5, ECC (7), key check and root
       decode (8)
   * - 1 to 8
     - om_spt
     - Short-prefix entries sampled and the VRF default read at 5, parallel match and longest select by 8
   * - 8 to 48
     - om_eng
     - Per level *l*: request at 8 + 5\ *l*, RAM data at 9 + 5\ *l*, ECC-corrected word at 10 + 5\ *l* (the
       crossbar and the syndromes in the RAM data cycle, the correction and the error flags after their register),
       decode registers at 11 and 12 + 5\ *l*, walk state for the next level at 13 + 5\ *l*
   * - 48 to 55
     - om_res
     - Best engine (49), resolution, status and group request (50), the joined result waiting for the member
       answer (51 to 54), member patch and output register or FIFO (55); a source answer is resolved at 49 and joins
       its destination answer before 51
   * - 49 to 54
     - om_ecmp
     - Group RAM address at 50, entry data at 51, member request at 52, member RAM address at 53, member data at
       54, corrected member to om_res in the cycle after 54
   * - 2 to 54
     - om_acl
     - Root read at 2, ACL level *l* read at 7 + 5\ *l*, rule RAM read at 47, compare and bank-order select to 53,
       answer to om_res in stage 54 (see `ACL classification`_)

The result transfers 56 edges after its key. The key, tag, token fields, the uRPF flags and the mixed flow hash
travel in one context pipeline in om_top, which every unit taps at its stage; the directory and short-prefix answers
wait for the engines in delay lines. The result FIFO holds 64 entries and is bypassed when empty, and the intake holds 64 credits, one per result
slot, so a full FIFO closes the key port instead of losing a result.

A key with uRPF takes two slots in consecutive cycles. The intake admits its destination half in the cycle in
which it transfers and its source half, from a held copy of the source address, in the next cycle, with the key
port's ready low. The source half carries a source bit down the context pipeline and passes the directory, the
short-prefix table and the engines as an ordinary lookup. Because nothing enters between the halves, both read one
version. The destination half's answer reaches stage 50 in the cycle in which its source half is resolved in stage
49, so om_res joins the two, with the verdict, and the joined result goes on to the output register or FIFO. The
latency is 56 cycles for every key. The source half is never pushed. The intake decides the forced bubble one
slot early so that a pair accepted in the last slot before it cannot push it back.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - om_kin
     - Key port, credits, forced bubble, token insertion into free slots, the second slot of a key with uRPF
   * - om_dir
     - Hash, two displacement banks with the bank select, flip buffer and copy-back, bin-record RAM, key check, root
       decode, record commit queue
   * - om_spt
     - 256 short-prefix entries in registers with a parallel longest match, the VRF default RAM, commit queue
   * - om_eng
     - One group's walk over eight levels; each level holds an om_tnode (stride extraction at the node's offset,
       Algorithm 5 child index, child address) and an om_leaf (entry extraction, parallel compare, longest select,
       continuation)
   * - om_mem
     - Per level: tiles, tile-to-engine map, read crossbar, ECC, posted-write queue served in idle slots, commit
       queue served by tokens, clearing sweep
   * - om_res
     - Resolution across engines, bin default, short-prefix table and VRF default; poison; the join of a source
       answer with its destination answer and the uRPF verdict; the ECMP window compare and the member patch; the
       merge of the ACL answer; result FIFO
   * - om_ecmp
     - Group and member tables with ECC, commit queues, posted member words, scrubbers and clearing sweep; the
       member slot; the flow hash mixing function
   * - om_acl
     - ACL root table, eight ACL levels and the sixteen rule banks with ECC, commit queues, posted queues,
       scrubbers and clearing sweep; the tree walk (cut extraction, child select, descriptor select), the parallel
       rule compare, the bank-order select and the catch-all
   * - om_upd
     - Ring fetch, command checks, sequence accounting, token issue, fences, completions, halt, ring reset
   * - om_csr
     - AXI4-Lite registers, interrupt, counters, error log
   * - om_top
     - The units, the context pipeline with the flow hash mixing, the ACL context pipeline, token strobes and delay
       lines

Common modules sit in ``rtl/common``: the RAM wrappers (behavioral in simulation, ASAP7 macros in synthesis), the
SECDED (72,64) encoder and decoder, FIFOs, the reset synchronizer, a delay line and a register clocked on the
falling edge. om_fifo_ram, which no unit uses, shows its head word while it is not empty, takes a push and a pop in
one cycle, and must not be pushed when full or popped when empty.

Memory
------

Each of the eight levels has its own tiles of 288-bit words (256 data bits in four codewords). Level *l* holds every
word that a walk reads at its *l*-th step. A tile belongs to one engine at a time through the tile map, so the read
crossbar needs no arbitration: each tile sees at most one read per cycle, and a tile with no read that cycle can take
a posted write. The children of a node sit in consecutive words of one tile at the next level, one, two or four to a
word. A leaf that does not fit one word continues at the next level.

Updates
-------

The update engine fetches commands ahead of execution and hands each write to the unit that owns the RAM. Posted
writes go to per-level queues in om_mem and land in idle tile cycles. Commits go to a commit queue in their unit, and
the sequencer in om_upd gathers them, in ring order, into groups of at most one commit per RAM. A group is carried by
one token, which takes the next cycle in which no key is admitted and travels down the context pipeline with a bit
per RAM; at the stage in which lookups read a RAM, the unit writes the head of its commit queue if its bit is set.
Because a token occupies a slot that carries no lookup, the write never meets a read, and because tokens and lookups
keep their order, every lookup sees exactly the groups ahead of it. A commit joins a group only when every posted
write before it in the ring has landed, so a commit never links in a word that is not yet written. The commit targets
of a node command are held in om_upd until the command's last beat has arrived and passed its checks, so a command
cut by a fetch error or a ring reset changes no version. Because the token carries one node commit per level, the
commit targets of one command must name distinct levels.

The decoder is a pipeline that takes one ring beat per cycle, commands back to back. A beat that leaves the beat
FIFO is classified there as a header or as a payload beat of the command in progress, from a small tracker of the
current target, word, lane or row. A header is decoded in that cycle, and its range, count and reserved-bit checks
are registered with it into the decode stage, ahead of its first payload beat, so a refused command writes nothing.
In the decode stage each payload beat is checked (flip entries, rule rows) and its word goes to the unit's posted
channel, or, for a commit, into the staging slots (eight node words) or the unit's commit channel. With the last beat
of a command every commit of it moves to the sequencer as one entry, in the same cycle, and the entry's count of
posted writes to wait for includes the words dispatched in that cycle, so the command's own posted words land before
its commits. A fence, and an error completion, take their entry and their completion slot in one cycle. Only a full
queue, the flip bank, a full completion queue, a held completion or a stop holds a beat.

The sequencer holds up to eight entries. An entry joins the open group once its posted writes have landed and its
commits have reached their units' commit queues; an entry still on its way to a commit queue neither joins nor closes
the group. A node command with two or more commits starts a fresh group, so its commits always share one token. A
flip's entries are written into the inactive bank from a buffer of their own while later commands are decoded; its
toggle waits in the sequencer for the last of them. A ring reset, a CMD_CONS write or a halt empties only the decode
stage and the staging slots of the command in progress; handed entries, started flips and staged-and-handed commits
go on. The decoder takes the ring reset and CMD_CONS write strobes from the register file as they come, so no
command starts at the edge after the one that accepted the write, and a written CMD_CONS reads back at once while
the commands under execution finish. Fetch keeps up to sixteen bursts of 16 beats in flight into a FIFO of 512
beats, so beats that wait behind a stall do not shrink the read window.

A fence closes its group. When its token passes the last memory read (the member table at stage 52), every earlier
lookup has finished with memory and the completion may be written. Commands after the fence keep executing meanwhile; completions wait
in a short queue and are written in ring order. Under full load the forced bubble gives tokens, posted writes and
scrub accesses a free cycle at least once every 64 cycles.

ECMP resolution
---------------

A route names a weighted ECMP group through a result index inside the window of ``ECMP_WINDOW``. om_res compares
the window in the stage-49 cycle of the destination half, beside its final select. Each of the four candidates
(engine winner, bin default, short-prefix answer and VRF default) is compared with the window base in parallel with
the choice between them, and the one-hot choice then picks both the answer and its window bit. A hit in the window
that is not poisoned drives the group request and group number straight into om_ecmp, whose group RAM takes the
address at edge 50 without a request register of its own. This is the tightest path of the ECMP stages, made of a
few gates of select and compare in om_res, the RAM's write and scrub mux and the macro's setup time. The comparison
of the engine winner with the bin default length is made per engine in stage 48 and registered, to keep it off this
path.

.. list-table::
   :header-rows: 1

   * - Edge
     - Registered
   * - 50
     - Group RAM address, straight from om_res's stage-49 logic, or the group commit of a token
   * - 51
     - Group entry data and correction flips
   * - 52
     - Member request: the corrected entry's range, empty and poison decisions and the member slot
   * - 53
     - Member RAM address, or the member commit of a token
   * - 54
     - Member word data and correction flips
   * - 55
     - The result, patched with the corrected member, into the output register or FIFO
   * - 56
     - Result transfer

The member slot is base + ((*m* × size) >> 16), with *m* the mixed flow hash. The base, shifted left by 16, enters
the 16 × 11 multiply as one more partial-product row, so the product and the add are one carry-save tree with a
single carry-propagate adder, registered as the member request. Reading the two tables the way the directory reads
its RAMs (request register, RAM address register, raw data and flips registered, correction in the next stage) would
take five cycles, one more than the budget of 56, so the group read drops its request register and the multiply and
add are merged.

The group table holds 2^GROUP_BITS one-codeword entries (base and size), and the member table 2^(SLOT_BITS − 1)
one-codeword words of two slots each. A member write carries a whole word, so neither table is ever read for a
write. The flow hash is mixed with ``ECMP_SEED`` in om_top's context pipeline between stages 1 and 2, with the seed
of the stage-0 cycle, and travels to stage 51. From stage 50 to stage 54 om_res holds the joined result, the
resolve flag and the group number. A resolved result takes the member index, an empty group keeps its length with
index 0, and a poisoned group entry or member word clears index and length.

Commits to the two tables use two token bits (``OM_TOK_GROUP_BIT`` and ``OM_TOK_MEMBER_BIT``). The group bit writes
the head of om_ecmp's group commit queue in the token's stage-49 cycle and the member bit the head of the member
commit queue in its stage-52 cycle, so a lookup reads its group entry and member word from one version. The token
mask therefore travels on to stage 53, where the fence is drained, and STATUS.PIPE_EMPTY covers every stage up to the
result FIFO.

ACL classification
------------------

A forwarding pipe checks every packet against an ordered rule list on its five-tuple, and the first rule that
matches decides. om_acl classifies each key that asks for it at the full key rate, beside the route lookup and inside
the same latency, and returns the rule number in the same result. The LPM levels are read in every cycle at full load
and have no spare read bandwidth, so classification has RAMs of its own: a root table of 128 one-codeword entries
(one per ACL number and family), eight ACL levels of 2^ACL_WORD_BITS words of 288 bits, and sixteen rule banks of
2^ACL_ROW_BITS rows of 432 bits (384 data bits in six codewords). At the full size that is 256 KiB of tree and
768 KiB of rules, 16,384 stored rules. Every ACL RAM is a single-port RAM behind the RAM wrapper.

Each ACL is a decision tree after HiCuts and HyperCuts, the packet-classification trees from which the reference
document's D-tree leaves come. A node cuts on a slice of one or two fields (1 to 4 bits in all), so it has up to 16
children, and it holds their 14-bit references in its own word: the 28-bit header and 16 references take 252 of
the 256 data bits. Equal children share one reference, as in HiCuts' pointer arrays, so no subtree is copied. Leaf
words pack up to eight leaf descriptors, and a descriptor names a block of 1 to 16 rules, one row across
consecutive banks. The sixteen banks of a row are read in one cycle and compared in parallel, and because the rules
of a block sit in list order along the banks, a priority encoder over the bank match bits finds the first match
without comparing rule numbers. Blocks hold up to 16 rules, not 8, because rules of real lists nest: nine rules that
all contain one point, none covering a cut region whole, cannot be cut apart and must share one block. A leaf word
sits at the level after its parent, so a node at level 7 can have no children, and a tree whose root starts at level
*s* has at most 7 − *s* node levels. The root's start level lets a small tree sit deep, as in the LPM, and leaves
the shallow levels to the large trees.

The key carries the source address, protocol, ports, ACL number and the CLASSIFY bit. The released pipeline carries
a source address only as the address of a uRPF key's second slot, so om_kin loads the normalized source, protocol,
ports, ACL number, family and the classify bit (176 bits) into an ACL context pipeline in om_top for every key,
from stage 1 to stage 49, and om_acl registers the compare fields into stage 50 itself. The destination address
comes from the shared context pipeline. The
classify bit is the key's CLASSIFY bit and ``ACL_CTRL.ENABLE`` of the stage-0 cycle, and it is 0 in a source half,
a token and a bubble, so those slots leave every ACL RAM free.

Pipeline. Every classified key reads the rule RAM in the same stage, so a walk that reaches its leaf word above
level 7 carries its descriptor down the remaining levels, and every key's answer reaches om_res in stage 54 whatever
its start level. The table gives the cut points, by the stage in whose cycle the work is done; a value computed in
stage *n* is registered at edge *n* + 1.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Classify bit from CLASSIFY and ``ACL_CTRL.ENABLE``
   * - 1
     - ACL context loaded with the normalized source; root index (family × 64 + ACL number) into the root request
       register
   * - 2
     - Root RAM address, or the root commit of a token
   * - 3
     - Root entry data and syndrome
   * - 4
     - Corrected root entry and error flag
   * - 5, 6
     - Root reference decode, range and kind checks, walk state (reference, level, catch-all) for level 0
   * - 7 + 5\ *l*
     - ACL level *l* address, or the level's commit of a token; only a walk whose next word is at level *l* reads
   * - 8 + 5\ *l*
     - Word data and syndromes
   * - 9 + 5\ *l*
     - Corrected word and error flags
   * - 10 + 5\ *l*
     - Node: cut field selection and the two slices, child index; leaf: descriptor select by slot
   * - 11 + 5\ *l*
     - Node: reference select from 16 and its checks; leaf: descriptor checks; walk state for level *l* + 1
   * - 47
     - Rule RAM address (row to the banks of the block), or the rule commit of a token
   * - 48
     - Row data and syndromes of the block's banks
   * - 49
     - Corrected rows and error flags
   * - 50
     - Field compares per bank: both prefixes under their length masks, four port bounds, protocol, type and family
   * - 51
     - Match bit per bank, masked to the block
   * - 52
     - Bank-order priority select, error and format flags gathered
   * - 53
     - Rule number of the first match, catch-all, ACL status; the answer is registered at edge 54
   * - 54
     - om_res merges the ACL answer into the result, which goes to the output register at edge 55

Level 7 is read at 42 and its walk state is ready for the rule request at 47. The select is split over stages 52
and 53 so that the 16-way priority encoder and the rule number mux each have a cycle of their own, and no stage is
left spare between the root read and the merge. The prefix compare of stage 50 is a 128-bit masked equality per
address and bank, 32 of them; the masks are decoded from the lengths in stage 49 beside the correction, so that
stage 50 holds only the comparison and its AND tree.

Updates. om_upd decodes three commands: write ACL root entry (always a commit), write ACL words (a level, first word
and count, posted or one committed word) and write rule rows (a first bank and row and a count over rule addresses,
posted or one committed row). Rule rows come two to three beats, so om_upd assembles each row from a beat and a half
and checks it (type, reserved bits, lengths against the family, port ranges) before handing it to om_acl. Posted ACL
words go to a queue per level and posted rows to one queue for the rule RAM, whose head waits for a cycle in which
its bank is free. Commits go to a commit queue of 4 entries per RAM (the root table, each level and the rule RAM) and
are written by the token bits ``OM_TOK_ACL_ROOT_BIT`` (23), ``OM_TOK_ACL_LEVEL_LSB`` + *l* (24 to 31) and
``OM_TOK_ACL_RULE_BIT`` (32) in their read stages, so the token mask grows to 33 bits. om_top hands each bit
to om_acl one stage ahead of its read stage, and om_acl registers it into that stage. The ordering rules of the
route RAMs hold unchanged: a commit joins a group only when the posted writes before it have landed, and a group goes
into force whole, so a route change and an ACL change under one token are seen together. The fence drain point stays
at the member table's read in stage 52, after the rule RAM's read in stage 47.

Ports. om_acl takes every input but its reset in a register clocked on the falling edge (``om_fall_reg``) before
any logic uses it, so each input bit loads exactly one register. Behind it the logic sees each input in the cycle that it comes, so
a write is accepted, and a commit is in its queue, at the same edge as without the register. The reason is the
unit's layout: its clock tree reaches the registers hundreds of picoseconds after the clock of the port delays, and
a port that loaded registers directly missed hold by that much, with about a hundred registers per bit behind the
word-write ports. The falling-edge register meets hold with half a cycle to spare. Paths that do not fit in half a
cycle get a whole one. The token bits and the compare fields arrive a stage early and are registered again, as
above. The scrub interval is registered once more, because the write-waiting output depends on it, so a new interval
takes effect in om_acl one cycle after it does in the other units. A word write's level is decoded ahead of the
register. The commit and posted queues write their free entry in every cycle and load their head register by the
pointers alone, so the push does not steer the data. The write readies are decided from the ports' own fields and
the same state that the units use, and every other output starts at a rising-edge register. The reset goes to the
registers as in every other unit, and the layout pads its tree for removal. A token reaches its RAM at
least its read stage plus three cycles after the acceptance of its commit, two cycles in om_upd's sequencer and two
in intake, against the one cycle that the queue needs.

A committed rule row repairs a row and never changes a rule. The tree's cuts, the rule copies in several blocks and
the shadowed rules that the builder dropped all depend on a rule's match fields, and a rule stored in several blocks
cannot change in all of them under one token. Software changes an ACL as it changes a route tree: new blocks, leaf
words and nodes posted into free rows and words, then a commit of the topmost changed word or of the root entry.

Errors. Every ACL RAM is SECDED per 64 bits, cleared by the power-up sweep, and scrubbed by a scrubber of its own
under the scrub-age rule; the rule RAM's scrubber walks rule addresses and takes one bank per access. An
uncorrectable word, a reserved reference or word type, a reference or row past the geometry, or a leaf slot or block
that overruns its word or the banks makes the ACL status poison, and is logged under RAM numbers 13 (root table),
14 to 21 (levels) and 22 (rule RAM), never a wrong rule. The error log's RAM field widens to five bits for them and
its codeword field to three bits for the six codewords of a row; the old four-bit field keeps its place and reads
15 for an ACL RAM. om_csr holds ``ACL_CTRL``, ``ACL_GEOMETRY`` and counters 19 to 22, and its 23 counters fit the
counter page (13 to 32).

Geometry. om_top's parameters ``ACL_WORD_BITS`` and ``ACL_ROW_BITS`` set the sizes: 10 and 10 at the full size
(1,024 words per level, 1,024 rows per bank), 8 and 7 for simulation (256 words, 128 rows) and 6 and 5 for place
and route (64 words, 32 rows). The rule RAM was first planned at 512 rows per bank. The builder's best trees for the
acl-like sets store about 12,400 rules in 811 rows, about six copies of each rule, because a rule that names a
source and leaves the destination open lands in every block beneath the destination cuts. The rows were therefore
doubled rather than the target lowered, and the row fields of the leaf descriptor and of the rule row write are
10 bits wide. The formats do not change with the geometry; a smaller size only narrows the legal word and row range,
and a reference or row past it is a format error. make pnr lays out om_acl as a unit of its own.

Verification
------------

The Python reference model in ``dv/model`` holds a synthetic table generator, a builder that follows the document's
algorithms and writes images and command streams (with knobs that force a table into a given shape), and a versioned
brute-force LPM from which every expected result comes. Unit testbenches cover om_tnode, om_leaf, om_eng, om_dir,
om_spt, om_mem, om_upd, om_csr, om_kin, om_res and om_ecmp; the common modules have their own small tests. The top-level
testbench checks every result against the versions that could have been in force while the key was in flight, and
counts, for each checked lookup, the features that its walk used in the loaded image (the test-plan cover points,
merged by ``make cover``).

Bound SystemVerilog checkers run in every simulation. Each one checks from the first clock edge that finds its reset
low, because a random start can leave the reset high, over random state, until the testbench drives it. A checker
that reaches the end of the run without having seen its reset low reports an error, which fails the test on the
simulator and on Verilator.
``make formal`` proves, at small sizes, the FIFOs' order and occupancy, SECDED correction, the intake's admission and
credits, the scheduling rules of the memory tiles and of the ACL RAMs and the trie node's child index against a
plain reference; the update engine is checked to a stated depth. The update-ordering protocol is model-checked in
Murphi (``make model``), and runs of the superseded rules must find their counterexamples. Line and branch coverage
comes from the same tests on Verilator (``make coverage``), and the mutant table in ``dv/mutants`` holds deliberate
one-line test bugs, each with the test that must catch it (``make mutants``).
The verification document describes each of these checks, their figures and the CI schedule.
