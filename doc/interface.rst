Omegna-LPM interface specification
===================================

Omegna-LPM answers one longest-prefix-match lookup per clock for IPv4 and IPv6 keys in 4,096 VRFs. Every lookup
takes the same number of cycles. The forwarding table lives in on-chip memory as address-block bins found through a
perfect hash, with up to four hybrid trie-trees per bin (one per prefix-length group), a short-prefix table and a
VRF default table. Software changes the table by posting commands on a ring in host memory. Lookups never stop for
an update, and every lookup answers from exactly one committed version of the table. A key may also ask for a
lookup of its source address, for a loose unicast reverse-path-forwarding (uRPF) check; such a key takes two
lookup slots and its result carries both answers and a verdict. A route may name a weighted ECMP group instead of
a next hop, and the block then returns the result index of one member of the group, chosen from a flow hash that
the key carries. A key may also be classified against an ordered list of five-tuple rules, an ACL, and its result
then carries the number of the first rule that matches.

This document specifies everything that is visible at the ports and in the registers. Field positions are given
once here and are repeated, as named constants, in the include files of the RTL (``rtl/include``).

Conventions
-----------

* Key bit position *p* (0 to 127) counts from the most significant address bit. Position *p* is bit 127 − *p* of
  the normalized 128-bit key.
* An IPv4 address is normalized by moving its 32 bits to positions 0 to 31 (key bits 127:96) and clearing the rest.
  Prefix lengths run from 0 to 32 for IPv4 and 0 to 128 for IPv6, and always count from position 0.
* Memory words hold 256 data bits. Their fields are listed from bit 255 downwards. Command beats, completion
  records and small table entries are little-endian and their fields are listed from bit 0 upwards.
* Every RAM stores SECDED (72,64) codewords with the check bits above the 64 data bits. A word of *n* × 64 data bits
  is stored as *n* codewords, codeword *k* holding data bits 64\ *k* + 63 to 64\ *k*. The all-zero codeword is
  valid, so a cleared RAM reads as zero data.
* A *stage* is counted in rising clock edges after the edge at which a key transferred on the key port. The
  lookup is in stage *n* during the cycle after the *n*-th such edge.

Geometry
--------

The design has eight memory levels and four group engines at every size. The other sizes are parameters of
``om_top``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full
     - Simulation
     - Place and route
   * - ``TILE_BITS`` (tiles per level = 2^TILE_BITS)
     - 4
     - 4
     - 1
   * - ``WORD_BITS`` (words per tile)
     - 10
     - 8
     - 8
   * - ``RECORD_BITS`` (bin records)
     - 14
     - 14
     - 10
   * - ``BUCKET_BITS`` (displacement buckets)
     - 12
     - 12
     - 8
   * - ``GROUP_BITS`` (ECMP group entries)
     - 12
     - 10
     - 8
   * - ``SLOT_BITS`` (ECMP member slots; member words = 2^(SLOT_BITS − 1))
     - 14
     - 12
     - 10
   * - ``ACL_WORD_BITS`` (words per ACL level)
     - 10
     - 8
     - 6
   * - ``ACL_ROW_BITS`` (rows per rule bank)
     - 10
     - 7
     - 5

Short-prefix entries (256) and VRF defaults (8,192) are the same at every size. A pointer is 14 bits at every size,
tile in bits 13:10 and word in bits 9:0. A pointer whose tile is not below 2^TILE_BITS or whose word is not below
2^WORD_BITS is out of range.

The ACL root table (128 entries), the eight ACL levels and the sixteen rule banks are present at every size. At the
full size the ACL levels hold 8,192 words (256 KiB of data) and the rule banks 16,384 rules (768 KiB of data).

Ports
-----

There is one clock and one active-low asynchronous reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 400 MHz in the reference flow
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low. The block leaves reset at the second rising edge of ``clk`` after ``rst_n``
       rises.
   * - ``s_key_tvalid``, ``s_key_tready``
     - in, out
     - 1, 1
     - Key stream handshake
   * - ``s_key_tdata``
     - in
     - 352
     - Key, packed as below
   * - ``m_res_tvalid``, ``m_res_tready``
     - out, in
     - 1, 1
     - Result stream handshake
   * - ``m_res_tdata``
     - out
     - 112
     - Result, packed as below
   * - ``s_axil_*``
     - slave
     - 32-bit data, 12-bit address
     - AXI4-Lite control port (AW, W, B, AR, R channels with PROT; no other optional signals)
   * - ``m_axi_*``
     - master
     - 256-bit data, 64-bit address, 4-bit ID
     - AXI4 master for the command and completion rings (AR, R, AW, W, B channels with ID, ADDR, LEN, SIZE, BURST,
       DATA, STRB, LAST, RESP)
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high

Key and result packing
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stream
     - Bits
     - Field
   * - key
     - 127:0
     - Address. An IPv4 address is in bits 31:0; bits 127:32 are ignored for IPv4.
   * - key
     - 143:128
     - Tag, returned with the result
   * - key
     - 155:144
     - VRF
   * - key
     - 156
     - Family: 0 IPv4, 1 IPv6
   * - key
     - 157
     - URPF: 1 asks for a lookup of the source address
   * - key
     - 158
     - ALLOW_DEFAULT: the uRPF check may pass on the VRF default (ignored when URPF is 0)
   * - key
     - 159
     - Ignored
   * - key
     - 287:160
     - Source address, in the key's VRF and family; an IPv4 source is in bits 191:160 (ignored unless the key has
       URPF set or is classified)
   * - key
     - 303:288
     - Flow hash, computed by the forwarding pipe over the packet's flow (see `ECMP resolution`_)
   * - key
     - 311:304
     - Protocol (ignored unless the key is classified)
   * - key
     - 327:312
     - Source port (ignored unless the key is classified)
   * - key
     - 343:328
     - Destination port (ignored unless the key is classified)
   * - key
     - 349:344
     - ACL number (ignored unless the key is classified)
   * - key
     - 350
     - CLASSIFY: 1 asks for classification against the ACL of this number and the key's family
   * - key
     - 351
     - Ignored
   * - result
     - 19:0
     - Result index (0 unless the status is hit)
   * - result
     - 27:20
     - Matched prefix length (0 for a miss and a poisoned result)
   * - result
     - 29:28
     - Status: 0 miss, 1 hit, 2 poison, 3 empty group
   * - result
     - 30
     - Resolved: the result index is that of a member of an ECMP group
   * - result
     - 31
     - Zero
   * - result
     - 47:32
     - Tag of the key
   * - result
     - 67:48
     - Source result index (0 unless the source status is hit)
   * - result
     - 75:68
     - Source matched length (0 unless the source status is hit)
   * - result
     - 77:76
     - Source status: 0 miss, 1 hit, 2 poison
   * - result
     - 79:78
     - Verdict: 0 not checked, 1 pass, 2 fail, 3 unknown
   * - result
     - 91:80
     - ECMP group number (0 unless the result is resolved or its status is empty group)
   * - result
     - 93:92
     - ACL status: 0 not classified, 1 match, 2 no match, 3 poison
   * - result
     - 95:94
     - Zero
   * - result
     - 111:96
     - Rule number (0 unless the ACL status is match)

Bits 79:48 are zero for a key whose URPF bit is 0. Bits 111:92 are zero for a key that is not classified (see
`Classified keys`_). The matched length is the route's length for a hit, resolved or
not, and for an empty group; it is 0 for a miss and a poisoned result. Results leave in key order, one per key. A transfer on either stream follows the AXI4-Stream rules: once tvalid is high, tdata
holds until the transfer.

Latency and rate
~~~~~~~~~~~~~~~~

With ``m_res_tready`` held high, the result of a key that transfers at clock edge *n* transfers at edge *n* + 56.
The latency is 56 cycles for every key, with or without uRPF, resolved through an ECMP group or not, classified or
not, and for every table, ACL, configuration and update activity. ``m_res_tvalid`` is high in every cycle in which a
result whose key transferred at least 56 edges earlier has not yet transferred, so results held back leave back to
back. The key port can accept a key in every cycle. The only flow control is at the key port: ``s_key_tready``
is low when

* the cycle is the second slot of a key with uRPF (see `Source lookup`_);
* the block is in reset or its power-up clearing sweep is not done, or ``CTRL.LOOKUP_EN`` is 0;
* all 64 result slots are reserved (a key is admitted only with a free slot in the result FIFO, so result
  backpressure never loses a result and never changes the latency of a result that finds ``m_res_tready`` high);
* a forced write bubble is due (see `Write slots`_).

``s_key_tready`` does not depend on ``s_key_tvalid`` in the same cycle. It is decided one cycle ahead, so it
follows a write of ``CTRL.LOOKUP_EN`` one cycle late: after a write that clears it, accepted at edge *n*, a key can
still transfer at edge *n* + 1, and none after that. A key without uRPF takes one lookup slot
and a key with uRPF two, so the block checks up to one key with uRPF every two cycles (200 M keys/s at 400 MHz).

Reset
~~~~~

The reset clears every register, counter, FIFO and queue, the tile map (to its reset value), the displacement bank
select and the ring state. During reset ``s_key_tready``, ``m_res_tvalid``, every AXI4-Lite ready and valid, every
AXI4 master valid and ``irq`` are low. After reset a clearing sweep writes every RAM (tiles, bin records, both
displacement banks, VRF defaults, ECMP group entries and member words, ACL root entries, ACL words and rule rows)
with zero data and valid check bits, so every group has size 0 and every ACL root entry is empty without a catch-all
after reset; short-prefix entries are reset to invalid.
``STATUS.INIT_DONE`` rises when the sweep is done.

During the sweep the AXI4-Lite port works normally. The AXI4 master issues nothing, and a write to ``CMD_PROD`` is
kept, so commands posted then are fetched only after the sweep. The key port is closed until the sweep is done and
``CTRL.LOOKUP_EN`` is 1. The sweep takes at most 8,192 cycles. The ACL RAMs are cleared in parallel with the others,
in 2^ACL_WORD_BITS cycles for the levels, 2^ACL_ROW_BITS for the rule banks and 128 for the root table, so they do
not lengthen it.

The block has one clock domain, so a reset always resets all of it. A key, an AXI4-Lite access or a doorbell in the
first cycle after the sweep is handled normally.

Lookup
------

A lookup proceeds as follows.

1. Normalize the key and take the bin bits: the top *W* bits of the normalized key (positions 0 to *W* − 1), right
   aligned in 24 bits, where *W* is ``SHAPE.W_IPV4`` or ``SHAPE.W_IPV6``.
2. Hash {VRF, family, bin bits} to a bucket *g* and two values *h1*, *h2*; read the bucket's displacement pair
   (*d0*, *d1*) from the active bank; compute the record slot.
3. Read the bin record at the slot. If its key matches, the bin hits and the record gives a bin default and four
   root descriptors. Otherwise the bin misses.
4. On a bin hit, each of the four engines walks its tree from its root, one memory level per step, and reports its
   longest matching entry.
5. Resolve: the longest of the engines and the bin default on a bin hit, the short-prefix table on a bin miss, and
   the VRF default when nothing longer matched.

Hash and slot
~~~~~~~~~~~~~

The hash key is 37 bits: VRF in bits 36:25, family in bit 24 and the bin bits in bits 23:0. With *x* the hash key
zero-extended to 40 bits and every step taken modulo 2^40:

* *y1* = *x* xor (*x* << 11) xor (*x* << 23)
* *y2* = *y1* xor (*y1* >> 7) xor (*y1* >> 19)
* *y3* = *y2* xor (*y2* << 5) xor (*y2* << 29)
* *g* = *y3* [39:28], *h1* = *y3* [27:14], *h2* = *y3* [13:0]

Each step is invertible, so distinct hash keys give distinct (*g*, *h1*, *h2*). The bucket index is the low
``BUCKET_BITS`` bits of *g*. The slot is

  *slot* = *h1* xor (*d0* · *h2*) xor *d1*

where the product is taken in GF(2^14) with the polynomial *x*\ ^14 + *x*\ ^5 + *x*\ ^3 + *x* + 1, and the record
index is the low ``RECORD_BITS`` bits of *slot*. At the full and simulation sizes two hash keys of one bucket can
collide for at most one value of *d0*, so software can always separate them. At the place-and-route size *g* and the
slot are truncated and that guarantee does not hold.

Example: VRF 5, IPv6, *W* = 23, address 2001:db8::1. The bin bits are 0x100086 and the hash key is 0x00B100086.
Then *y3* = 0x6BE86F3D45, *g* = 1726, *h1* = 0x21BC, *h2* = 0x3D45. With *d0* = 0x0123 and *d1* = 0x0456 the
product is 0x3141 and the slot is 0x14AB.

Displacement entry
~~~~~~~~~~~~~~~~~~

Each bank holds one codeword per bucket: *d0* in bits 27:14 and *d1* in bits 13:0 of the data; bits 63:28 are
zero. Bank 0 is active after reset.

Bin record
~~~~~~~~~~

A record is 192 data bits in three codewords.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 191
     - Key valid
   * - 190:179
     - VRF
   * - 178
     - Family
   * - 177:154
     - Bin bits, right aligned (bits at and above *W* are zero)
   * - 153
     - Bin default valid
   * - 152:145
     - Bin default length
   * - 144:125
     - Bin default result
   * - 124:102
     - Root descriptor of engine 0
   * - 101:79
     - Root descriptor of engine 1
   * - 78:56
     - Root descriptor of engine 2
   * - 55:33
     - Root descriptor of engine 3
   * - 32:0
     - Reserved, zero

The bin hits when the key valid bit is set and VRF, family and all 24 bin bits equal those of the key.

A root descriptor is 23 bits:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 22:21
     - Type: 0 empty, 1 trie node, 2 leaf, 3 reserved
   * - 20:18
     - Start level (0 to 7)
   * - 17:16
     - Packing of a leaf root: 0 full word, 1 two slots per word, 2 four slots per word, 3 reserved
   * - 15:14
     - Slot of a packed leaf root
   * - 13:0
     - Pointer

The engine's walk begins at the start level; it reads nothing at the levels above. A node root, or a leaf root
with packing 0, reads a full word at the pointer, and that word's own type decides whether it is walked as a trie
node or a leaf first word, as for a child with one child per word. A leaf root with packing 1 or 2 reads slot *k* of
a packed word (*k* must be below the number of slots). The packing and slot fields of a node root, and the slot
field of a leaf root with packing 0, are ignored.

Memory words
~~~~~~~~~~~~

Every memory word starts with a type in bits 255:254: 0 invalid, 1 trie node, 2 leaf, 3 reserved.

Trie node:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 255:254
     - Type 1
   * - 253:250
     - Stride *s* (1 to 10)
   * - 249:243
     - Offset *o*: key position of the first stride bit
   * - 242:240
     - LtoH count *nL* (0 to 5)
   * - 239:237
     - HtoL count *nH* (0 to 5)
   * - 236:235
     - Child packing: 0 one child per word, 1 two, 2 four, 3 reserved
   * - 234:221
     - Child base pointer
   * - 220:171
     - LtoH[0] to LtoH[4], 10 bits each, LtoH[0] in bits 220:211
   * - 170:121
     - HtoL[0] to HtoL[4], 10 bits each, HtoL[0] in bits 170:161
   * - 120:0
     - Reserved, ignored

Leaf first word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 255:254
     - Type 2
   * - 253:250
     - Entry count of this word
   * - 249:243
     - Suffix width *w* (0 to 127)
   * - 242:236
     - Offset *o*
   * - 235
     - Continuation flag
   * - 234:221
     - Continuation pointer
   * - 220:0
     - Entries, the first starting at bit 220 (221 bits of space)

Continuation word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 255:254
     - Type 2
   * - 253:250
     - Entry count of this word
   * - 249
     - Continuation flag
   * - 248:235
     - Continuation pointer
   * - 234:0
     - Entries, the first starting at bit 234 (235 bits of space)

A continuation word takes *w* and *o* from its first word.

Packed word. A word that holds packed leaf slots is divided into *p* slots of *S* = 256 / *p* bits (*p* = 2 or 4);
slot *k* occupies bits 255 − *kS* down to 256 − (*k* + 1)\ *S*. Within its slot, from the slot's top bit down, a
packed leaf holds type (2 bits, must be 2), entry count (4), suffix width *w* (7), offset *o* (7), and then its
entries, the first starting right below the offset field. The entry space is 108 bits for *p* = 2 and 44 bits for
*p* = 4. A packed leaf has no continuation.

Leaf entry. An entry is *w* + 28 bits: from its top bit down, the suffix (*w* bits), the prefix length *L*
(8 bits, 0 to 128) and the result index (20 bits). Suffix bit *i* (counted from the top) is compared with key
position *o* + *i*. Entry *j* of a word starts *j* (*w* + 28) bits below the first entry.

Trie node walk
~~~~~~~~~~~~~~

The node reads the stride value *c*: the key bits at positions *o* to *o* + *s* − 1, position *o* being the most
significant bit of *c*. The node's offset is stored, not derived, so a node may skip key bits that no prefix below
it distinguishes; the leaves below check those bits again.

The child index *i* follows Algorithm 5 of "SHIP: A Scalable High-performance IPv6 Lookup Algorithm that Exploits
Prefix Characteristics" (Section V.D), with the comparison directions fixed by its worked example. LtoH[*j*] is the
highest region of the *j*-th region merged from the low end and HtoL[*j*] the lowest region of a region merged from
the high end, both in increasing order. Only the first *nL* and *nH* entries count. Let *a* = LtoH[*nL* − 1] when
*nL* > 0 and *a* = −1 when *nL* = 0.

* If *nL* > 0 and *c* ≤ *a*: *i* = the number of LtoH entries below *c*.
* Else, if *nH* > 0 and *c* ≥ HtoL[0]: *i* = (the number of HtoL entries at or below *c*) − 1 + HtoL[0] − *a* +
  *nL* − 1.
* Else: *i* = *c* − *a* + *nL* − 1.

Worked example (the document's Figure 4): *s* = 4, LtoH = 1, 2, 3 and HtoL = 9, 10, 12 merge 16 regions into 11
children.

.. list-table::
   :header-rows: 1

   * - *c*
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - *i*
     - 0
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 9
     - 10
     - 10
     - 10
     - 10

With both counts zero the node is a plain multibit trie node and *i* = *c*.

With child packing *p*, child *i* is slot *i* mod *p* of the word at word address (base word + ⌊*i* / *p*⌋) in the
base pointer's tile, at the next level. The sum must not carry out of the word field. With *p* = 1 the child word's
own type decides whether it is a node or a leaf first word. With *p* = 2 or 4 the child is a packed leaf.

Leaf match
~~~~~~~~~~

An entry with index below the word's count matches when *L* ≤ *o*, or when key positions *o* to *L* − 1 equal
suffix bits 0 to *L* − *o* − 1. An entry of length at most *o* matches without comparison because the bin and the
nodes above checked positions 0 to *o* − 1. The leaf answers with its longest matching entry over all its words;
between entries of equal length the earlier one (earlier word, then lower index) wins.

A leaf may continue over up to four words. Word *k* of a leaf that starts at level *l* is read at level *l* + *k*
through the continuation pointer of word *k* − 1. A leaf holds at most 12 entries in all.

Format checks
~~~~~~~~~~~~~

A lookup that meets any of the following is poisoned:

* a root descriptor of type 3, or a packed leaf root with packing 3 or a slot not below the number of slots;
* a word of type 0 or 3 read by the walk (a packed slot whose type is not 2 counts the same);
* a node with *s* = 0 or *s* > 10, *o* + *s* > 128, *nL* > 5, *nH* > 5, child packing 3, a negative child index, or
  a child word address that carries out of the word field or is not below 2^WORD_BITS;
* a node read at level 7;
* a leaf word or slot whose count × (*w* + 28) exceeds its entry space, whose *o* + *w* exceeds 128, or one of whose
  first *count* entries has *L* > 128 or *L* > *o* + *w*;
* a continuation flag in a word read at level 7, or a continuation word of a type other than 2;
* a pointer out of range, or a read of a tile that the tile map does not give to the reading engine at that level
  (a map fault);
* an uncorrectable error in any word read: displacement word, any codeword of the record, any codeword of a memory
  word of the walk, or the VRF default entry.

Reserved fields of memory words are not checked. A packed slot's type is the type field of that slot only. A word
that is uncorrectable or read through a map fault poisons the lookup without being decoded. Every lookup reads the
VRF default entry of its VRF and family, whatever answers it, so an uncorrectable VRF default entry poisons every
lookup of that VRF and family, a longer match included. The limits of four
words and twelve entries per leaf are rules for software and are not checked; a longer chain is walked while levels
remain.

Short prefixes and VRF defaults
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A prefix of length 1 to *W* − 1 is short. Software expands it into the bins it covers, as their bin default, and also
writes it into the short-prefix table, which answers only when the key hits no bin. A /0 is the VRF default of its
VRF and family.

Short-prefix entry (64 bits, 256 entries):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - Valid
   * - 12:1
     - VRF
   * - 13
     - Family
   * - 18:14
     - Length *L* (1 to 24)
   * - 42:19
     - Prefix: bit 42 is key position 0, bit 41 position 1, and so on
   * - 62:43
     - Result
   * - 63
     - Reserved, zero

An entry matches a key when it is valid, its VRF and family equal the key's, and key positions 0 to *L* − 1 equal
its top *L* prefix bits. The longest matching entry answers; between equal lengths the lower index wins.

VRF default entry (one codeword, 8,192 entries at index family × 4,096 + VRF): valid in bit 20 and result in bits
19:0; bits 63:21 are zero.

Resolution
~~~~~~~~~~

1. A poisoned lookup (see `Format checks`_) returns status poison with result and length 0.
2. On a bin hit the candidates are the four engines' answers and the bin default (when valid). The longest wins;
   equal lengths go to the lower engine, and engines go before the bin default.
3. On a bin miss the candidate is the short-prefix table's answer.
4. When no candidate matched, a valid VRF default answers with length 0.
5. Otherwise the status is miss, with result and length 0.
6. A destination answer with status hit whose result index lies in the ECMP window is resolved through its group
   (see `ECMP resolution`_). Source answers are never resolved.

Source lookup
~~~~~~~~~~~~~

A key with the URPF bit set is looked up twice, in two lookup slots in consecutive cycles. The destination half
takes the cycle in which the key transfers and looks up the destination address as any key does. The source half
takes the next cycle, the key's second slot, and looks up the source address in the same VRF and family, by the
same steps and Resolution rules, the short-prefix table and the VRF default included. ``s_key_tready`` is low in
the second slot, and nothing else enters the pipeline in it: no key, no token and no forced bubble. Both halves
therefore read the same version of the table. The key takes one result slot, and its one result carries the
destination answer in bits 47:0 and the source answer and the verdict in bits 79:48.

The verdict is the loose uRPF check, decided from the source answer alone:

.. list-table::
   :header-rows: 1

   * - Source answer
     - Verdict
   * - Poison
     - 3, unknown
   * - Hit with a result index in the discard range
     - 2, fail
   * - Hit of length 1 or more, index outside the discard range
     - 1, pass
   * - Hit of length 0, index outside the discard range, ALLOW_DEFAULT = 1
     - 1, pass
   * - Hit of length 0, ALLOW_DEFAULT = 0
     - 2, fail
   * - Miss
     - 2, fail

A hit of length 0 is normally the VRF default. The discard range holds the indices from ``URPF_DISCARD_LO`` to
``URPF_DISCARD_HI``, both included, and is empty when the first is above the last, as after reset. It lets
source-based blackhole and bogon routes whose result the forwarding pipe maps to a discard fail the check. The
range in force is the one of the cycle 49 edges after the source half entered (stage 49 of the source half).

A poisoned source answer is reported with result and length 0, like a poisoned destination answer, and its error
is logged like that of any lookup. It never changes the destination answer, and a poisoned destination answer
never changes the verdict. The strict check, that the source route points at the packet's ingress interface,
needs the next-hop table and is left to the forwarding pipe, which reads the source result index.


ECMP resolution
~~~~~~~~~~~~~~~

A route names a weighted ECMP group through its result index. ``ECMP_WINDOW`` marks 4,096 result indices, from
BASE × 4,096 to BASE × 4,096 + 4,095, as group routes, and the low 12 bits of such an index are the group number.
The window is disabled at reset. A destination answer is resolved when all of the following hold: the window is
enabled, the key's answer has status hit, and its result index lies in the window. The answer may come from an
engine, a bin default, the short-prefix table or the VRF default. A miss or a poisoned answer carries index 0 and is
never resolved, so a window at BASE 0 never turns a miss into a next hop. The source answer of a key with uRPF is
never resolved, and its verdict uses the route's own index.

The group table has 2^GROUP_BITS entries and the member table 2^SLOT_BITS slots, two slots per member word. A group
entry gives a base slot and a size in slots. Software spreads a group's members over its slots in proportion to
their weights, so a member with *w* slots of a group of size *n* gets the share *w* / *n* of the flows.

Group entry (one codeword per group):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 13:0
     - Base: the group's first slot, even
   * - 15:14
     - Reserved, zero
   * - 26:16
     - Size in slots, 0 to 1,024
   * - 63:27
     - Reserved, zero

Member word (one codeword per word; word *k* holds slots 2\ *k* and 2\ *k* + 1):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 19:0
     - Result index of slot 2\ *k*
   * - 39:20
     - Result index of slot 2\ *k* + 1
   * - 63:40
     - Reserved, written as given and ignored by lookups

Group bases are even, so no member word holds slots of two groups. The slot after the last one of a group of odd
size is not used. The block accepts a group entry only with base + size ≤ 2^SLOT_BITS (see `Errors on the ring`_).

Mixing. The key's 16-bit flow hash *h* is mixed with the 16-bit ``ECMP_SEED`` *s*, with every step taken modulo
2^16:

* *L*\ (*x*) = *x3*, where *x1* = *x* xor (*x* << 7), *x2* = *x1* xor (*x1* >> 9) and *x3* = *x2* xor (*x2* << 8)
* *m* = *L*\ ((*L*\ (*h*) + *s*) mod 2^16)

*L* is invertible, so for each seed the mixing is a bijection of the 16-bit values. Examples: *h* = 0x0001 and *s* =
0 give *L*\ (*h*) = 0x8181 and *m* = 0x6021; *h* = 0xBEEF gives *L*\ (*h*) = 0xC20B, and *m* = 0x2FE8 with *s* = 0 or
*m* = 0x11DA with *s* = 0x1234.

Slot rule. With base *b* and size *n* of the group, the chosen slot is

  *slot* = *b* + ⌊(*m* × *n*) / 2^16⌋

and the result carries the index held in that slot. Of the 65,536 values of *m*, each slot of the group receives
either ⌊65,536 / *n*⌋ or ⌈65,536 / *n*⌉, so two slots of one group receive numbers of mixed hash values that differ
by at most one, and a member with *w* slots gets its share *w* / *n* to within *w* / 65,536.

Outcomes of a resolved answer, with the route's matched length kept in every case but poison:

.. list-table::
   :header-rows: 1

   * - Case
     - Status
     - Result index
     - Resolved
     - Group field
   * - Group number at or above 2^GROUP_BITS
     - 2, poison
     - 0
     - 0
     - 0
   * - Uncorrectable error in the group entry
     - 2, poison
     - 0
     - 0
     - 0
   * - Size 0
     - 3, empty group
     - 0
     - 0
     - Group number
   * - Uncorrectable error in the member word read
     - 2, poison
     - 0
     - 0
     - 0
   * - Otherwise
     - 1, hit
     - Index in the chosen slot
     - 1
     - Group number

A poisoned result has length 0, as every poisoned result. A group number at or above 2^GROUP_BITS reads no entry
and is logged as a format error of the group table with the group number as address. An uncorrectable group entry
or member word is logged like any lookup error, and the member table is not read for a group of size 0, for a
group number out of range or for an uncorrectable group entry.

Timing. The window is compared in stage 49 of the key's destination half: a key uses the ``ECMP_WINDOW`` value of the
cycle in which its destination half is in stage 49, so a key whose destination half is in stage 49 in the cycle
after the edge that accepts a write sees the new value. The flow hash is mixed early in the pipeline: a key uses
the ``ECMP_SEED`` value of the cycle after the edge at which it transfers (stage 0), so a key that transfers at the edge that
accepts a seed write already uses the new seed. The group table is read in stage 49 and the member table in stage 52
(see `Versions`_ for the commits that write them).

ACL classification
------------------

A key may ask to be classified against one of 64 access control lists (ACLs) of its family. An ACL is an ordered
list of rules on the five-tuple, and its answer for a key is the first rule of the list that matches the key, or no
match. The block returns the rule's 16-bit number in the key's result, at the same latency as every result. What a
rule number stands for (permit, deny, police, mirror) is left to the forwarding pipe, like the next hop of a result
index.

Each ACL of each family is stored as a decision tree. A root entry names the tree's first word and may hold a
catch-all rule. Node words cut the key space on one or two fields of the five-tuple, and leaf words name blocks of
1 to 16 rules in the rule RAM. A key walks its tree from the root entry down to one block, and the rules of the
block are compared with the key in parallel. The tree has eight levels, each a RAM of 2^ACL_WORD_BITS words of 256
data bits, and the rule RAM has sixteen banks of 2^ACL_ROW_BITS rows of 384 data bits (six codewords), one rule per
row and bank. ACL words and rule rows follow the Conventions like every other word.

Classified keys
~~~~~~~~~~~~~~~

A key is classified when its CLASSIFY bit is 1 and ``ACL_CTRL.ENABLE`` is 1 in the cycle after the edge at which the
key transfers (stage 0), so a key that transfers at the edge that accepts a write of ``ACL_CTRL`` already uses the
new value. A key with uRPF is classified in its destination half, and its source half reads no ACL RAM. A key that is
not classified gets ACL status 0 and rule number 0 and reads no ACL RAM.

The five-tuple of a classified key is taken from its key beat: the source address, the destination address, the
protocol, the source port and the destination port. Both addresses are normalized as in the Conventions, so an
IPv4 address sits in positions 0 to 31 of its 128-bit field (bits 127:96, the first octet in bits 127:120) and
positions 32 to 127 are zero. The key's family and ACL number select the root entry at index family × 64 + ACL
number. Ports and protocol are used as given, whatever the protocol.

.. list-table::
   :header-rows: 1

   * - ACL status
     - Meaning
     - Rule number
   * - 0, not classified
     - The key did not ask for classification, or classification was disabled
     - 0
   * - 1, match
     - A rule of the key's block matched, or the catch-all answered
     - The rule's number
   * - 2, no match
     - No rule of the block matched, or the walk ended at an empty reference, and the root entry has no catch-all
     - 0
   * - 3, poison
     - The walk met a format error or an uncorrectable word (see `ACL format checks`_)
     - 0

The ACL answer and the route lookup are independent. A poisoned ACL answer never changes the destination or source
answer, the verdict or the ECMP resolution, and a poisoned route answer never changes the ACL answer.

Rules
~~~~~

A rule belongs to one family and holds a source prefix and a destination prefix (each a value and a length, 0 to 32
for IPv4 and 0 to 128 for IPv6), a source and a destination port range (low and high, both included), a protocol
value or any protocol, and a rule number. A rule matches a key of its family when all of the following hold:

* key source positions 0 to *Ls* − 1 equal positions 0 to *Ls* − 1 of the source prefix, where *Ls* is the source
  length (a length of 0 matches every source);
* key destination positions 0 to *Ld* − 1 equal positions 0 to *Ld* − 1 of the destination prefix;
* source port low ≤ key source port ≤ source port high;
* destination port low ≤ key destination port ≤ destination port high;
* the rule takes any protocol, or its protocol equals the key's.

Prefix bits at and beyond a prefix's length are ignored. An ACL number names one list per family, and the answer for
a key is the first rule of its family's list that matches the key, or no match. Software numbers the rules of an ACL
in list order, so the answer is also the matching rule with the lowest number. The block finds that rule through
the tree and the bank order below, and gives the same answer for every image that follows the rules in `ACL
images`_.

Root entry
~~~~~~~~~~

The root table holds 128 entries of one codeword, at index family × 64 + ACL number.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 13:0
     - Root reference (see `References`_)
   * - 16:14
     - Start level *s* (0 to 7), the level of the word that the root reference names
   * - 17
     - Catch-all valid
   * - 33:18
     - Catch-all rule number
   * - 63:34
     - Reserved, zero

References
~~~~~~~~~~

A reference is 14 bits. A leaf reference names one descriptor of a leaf word, so it spends three bits on the slot,
and the other kinds use the same three bits as their kind.

.. list-table::
   :header-rows: 1

   * - Bits 13:10
     - Kind
     - Bits 9:0
   * - 0000
     - Empty
     - Ignored
   * - 0001
     - Node: the node word at this word address
     - Word
   * - 0010 to 0111
     - Reserved
     - Ignored
   * - 1\ *kkk*
     - Leaf: descriptor *kkk* of the leaf word at this word address
     - Word

The word of a root reference is read at the start level *s*. The word of a reference held in a node word at level
*l* is read at level *l* + 1. A word address must be below 2^ACL_WORD_BITS.

ACL node word
~~~~~~~~~~~~~

A node cuts on one field (cut A) or two fields (cuts A and B) of the five-tuple, taking a slice of 1 to 4 bits in
all, and holds one reference per child, up to 16. Children that cover equal parts of the rule list share one
reference value, so no subtree is stored twice.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 255:254
     - Type 1
   * - 253:251
     - Field of cut A
   * - 250:244
     - Offset of cut A
   * - 243:241
     - Width of cut A, *wA* (1 to 4)
   * - 240:238
     - Field of cut B
   * - 237:231
     - Offset of cut B
   * - 230:228
     - Width of cut B, *wB* (0 to 3, 0 for a node with one cut)
   * - 227:224
     - Reserved, ignored
   * - 223:0
     - References 0 to 15, reference *i* in bits 223 − 14\ *i* to 210 − 14\ *i*

The header takes 28 bits (type 2, two cuts of 13) and the references 224, which leaves 4 of the 256 data bits
unused.

.. list-table::
   :header-rows: 1

   * - Field code
     - Field
     - Width *F*
     - Position *p* of the field
   * - 0
     - Source address
     - 128
     - Position *p* of the normalized source, bit 127 − *p*
   * - 1
     - Destination address
     - 128
     - Position *p* of the normalized destination, bit 127 − *p*
   * - 2
     - Source port
     - 16
     - Bit 15 − *p* of the port
   * - 3
     - Destination port
     - 16
     - Bit 15 − *p* of the port
   * - 4
     - Protocol
     - 8
     - Bit 7 − *p* of the protocol
   * - 5 to 7
     - Reserved
     -
     -

ACL leaf word
~~~~~~~~~~~~~

A leaf word holds up to eight leaf descriptors, so the leaves of up to eight regions share one word. A descriptor
names a rule block: one row of the rule RAM and a run of consecutive banks in it.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 255:254
     - Type 2
   * - 253:250
     - Descriptor count *n* (1 to 8)
   * - 249:98
     - Descriptors 0 to 7, descriptor *k* in bits 249 − 19\ *k* to 231 − 19\ *k*
   * - 97:0
     - Reserved, ignored

Leaf descriptor (19 bits):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 18:9
     - Row *R*
   * - 8:5
     - First bank *b*
   * - 4:0
     - Rule count *m* (1 to 16)

The block is row *R* of banks *b* to *b* + *m* − 1. It must not run past bank 15, and *R* must be below
2^ACL_ROW_BITS. Descriptors *n* to 7 are ignored.

Rule row
~~~~~~~~

A rule row is 384 data bits in six codewords. Prefixes are stored in the positions of the normalized key, so
prefix bit 255 − *p* (source) or 127 − *p* (destination) is key position *p*, and an IPv4 prefix takes positions 0
to 31 with the first octet in the field's top eight bits.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 383:382
     - Type: 0 invalid, 1 rule, 2 and 3 reserved
   * - 381
     - Family: 0 IPv4, 1 IPv6
   * - 380:373
     - Source length *Ls*
   * - 372:365
     - Destination length *Ld*
   * - 364
     - Any protocol
   * - 363:356
     - Protocol (ignored when any protocol is 1)
   * - 355:340
     - Rule number
   * - 339:324
     - Source port low
   * - 323:308
     - Source port high
   * - 307:292
     - Destination port low
   * - 291:276
     - Destination port high
   * - 275:256
     - Reserved, zero
   * - 255:128
     - Source prefix, bit 255 at key position 0
   * - 127:0
     - Destination prefix, bit 127 at key position 0

The commands that write rule rows check the lengths, the port ranges and the reserved bits (see `Errors on the
ring`_). Lookups check only the type and the family.

ACL walk
~~~~~~~~

A classified key is answered as follows.

1. Read the root entry at index family × 64 + ACL number. Let *r* be its reference and *l* its start level.
2. While *r* is a node reference: read the node word at word *r* of level *l*, form the child index *c* from the key
   (below), let *r* be reference *c* of the node and let *l* be *l* + 1.
3. If *r* is a leaf reference: read the leaf word at word *r* of level *l* and take its descriptor *kkk*. Read the
   block that the descriptor names. The answer is the rule of the lowest bank of the block whose rule matches the
   key, with status 1 and the rule's number.
4. If *r* is empty, or no rule of the block matches: the catch-all rule answers, with status 1 and the catch-all
   rule number, when the root entry's catch-all valid bit is 1. Otherwise the status is 2, no match.

The walk reads each level at most once, only the levels from *s* down to its leaf word, and it reads only the banks
of its own block. A node at level 7 would have its children at level 8, which does not exist, so a node word read at
level 7 is a format error, and a tree whose root starts at level *s* holds at most 7 − *s* node levels above its
leaf words.

Cut rule. Let *a* be the value of the *wA* bits of the cut A field at positions *oA* to *oA* + *wA* − 1, where *oA*
is the offset of cut A and position *oA* is the most significant bit of *a*. Let *b* be the value of the *wB* bits
of the cut B field at positions *oB* to *oB* + *wB* − 1 in the same way, and 0 when *wB* is 0. The child index is

  *c* = *a* × 2^\ *wB* + *b*

so the bits of cut A are the high bits of *c*. A node has 2^(*wA* + *wB*) children and uses references 0 to
2^(*wA* + *wB*) − 1; the other references are ignored. The two cuts may take slices of the same field. For an IPv4
key, address positions 32 to 127 are zero.

Worked example. An IPv4 key with source 198.51.100.7, destination 192.0.2.10, protocol 6, source port 49,152 and
destination port 22 meets, at level 2, the node word

  0x58D60F90_10484121_04841210_4C413104_C4138292_4A4A292C_A400034A_5E2947FF

(bits 255:0, underscores between groups of 32 bits). Its header gives cut A on field 3 (destination port) at offset
13 with width 3, and cut B on field 0 (source address) at offset 31 with width 1. Destination port 22 is 0x0016,
whose bits at positions 13, 14 and 15 are 1, 1 and 0, so *a* = 6. Source position 31 is the last bit of
198.51.100.7, so *b* = 1. The child index is 6 × 2 + 1 = 13. The references are:

.. list-table::
   :header-rows: 1

   * - *i*
     - 0 to 3
     - 4 to 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - Reference
     - 0x0412
     - 0x0413
     - 0x20A4
     - 0x24A4
     - 0x28A4
     - 0x2CA4
     - 0x0000
     - 0x34A5
     - 0x38A5
     - 0x07FF
   * - Meaning
     - Node, word 0x012
     - Node, word 0x013
     - Leaf, word 0x0A4, slot 0
     - Leaf, word 0x0A4, slot 1
     - Leaf, word 0x0A4, slot 2
     - Leaf, word 0x0A4, slot 3
     - Empty
     - Leaf, word 0x0A5, slot 5
     - Leaf, word 0x0A5, slot 6
     - Node, word 0x3FF

Reference 13 is 0x34A5, a leaf reference to slot 5 of word 0x0A5 at level 3. That leaf word is

  0x9C100802_20404518_10004300_1062430C_55200000_00000000_00000000_00000000

with seven descriptors (0x02010, 0x02204, 0x0228C, 0x04001, 0x06002, 0x06243, 0x062A9). Descriptor 5 is 0x06243:
row 0x031, first bank 2, three rules. Banks 2, 3 and 4 of row 0x031 hold, in list order, the rows below (bits 383:0,
one group of 16 hex digits per codeword, codeword 5 first):

.. list-table::
   :header-rows: 1

   * - Bank
     - Rule
     - Row
     - Matches
   * - 2
     - 3: any protocol from 203.0.113.0/24 to 192.0.2.0/24
     - 0x430310000030000F_FFF0000FFFF00000_CB00710000000000_0000000000000000_C000020000000000_0000000000000000
     - No
   * - 3
     - 5: protocol 6 from 198.51.100.0/24, any destination, destination port 22
     - 0x430000600050000F_FFF0016001600000_C633640000000000_0000000000000000_0000000000000000_0000000000000000
     - Yes
   * - 4
     - 9: protocol 6, any source and destination, destination port 22
     - 0x400000600090000F_FFF0016001600000_0000000000000000_0000000000000000_0000000000000000_0000000000000000
     - Yes

The lowest matching bank is 3, so the key's result carries ACL status 1 and rule number 5.

ACL format checks
~~~~~~~~~~~~~~~~~

A classified key whose walk meets any of the following gets ACL status 3 (poison) with rule number 0:

* a reference of a reserved kind (bits 13:10 from 0010 to 0111), in the root entry or in the child that a node
  selects;
* a node or leaf reference whose word is not below 2^ACL_WORD_BITS;
* a word whose type is 0 or 3, or whose type does not match the reference that reached it (a node reference that
  reads a word of type 2, a leaf reference that reads a word of type 1);
* a node word read at level 7;
* a node with a cut A field code above 4, *wA* = 0, *wA* + *wB* > 4, or an offset of cut A plus *wA* above the
  field's width *F*, or, when *wB* > 0, a cut B field code above 4 or an offset of cut B plus *wB* above *F*;
* a leaf word whose descriptor count *n* is 0 or above 8, or a leaf reference whose slot is not below *n*;
* a descriptor whose rule count *m* is 0 or above 16, whose first bank plus *m* is above 16, or whose row is not
  below 2^ACL_ROW_BITS;
* a rule row of the block whose type is not 1, or whose family differs from the key's;
* an uncorrectable error in the root entry, in any codeword of an ACL word that the walk reads, or in any codeword of
  any row of the block.

A poisoned classification is poisoned whatever the rows of the block hold, even when a bank below the damaged one
matches, and the catch-all never answers for it. Reserved fields of ACL words are not checked. A word that is
uncorrectable is not decoded. Each error is logged under the RAM where it was found (see `Registers`_): a reference
or cut error under the level or root table that holds the word, a descriptor error under the leaf word's level, and
a rule row error under the rule RAM with the row's rule address. Words and rows that the walk does not read are
never checked, and the route answer of the key is not changed by any of these errors.

ACL images
~~~~~~~~~~

These rules are kept by software and the builder; the block does not check them. The region of a reference is the
set of keys of the root's family that reach it.

* A catch-all is set only for a rule that matches every key of the family and comes after every other rule of the
  list. The builder moves such a trailing rule out of the blocks into the root entry.
* A block holds, in list order along its banks, every rule of the ACL other than the catch-all that matches some key
  of its leaf's region, up to and including the first rule that matches every key of the region. Rules after that
  one can never answer and are left out. A rule that falls in several regions is stored in each of their blocks.
* An empty reference is used only for a region in which no rule other than the catch-all matches any key.
* Rule numbers rise in list order within an ACL.

Under these rules the answer of `ACL walk`_ is the first match of the list for every key.

ACL timing
~~~~~~~~~~

A classified key reads the root table in stage 2, ACL level *l* in stage 7 + 5\ *l* when its walk reaches that
level, and the rule RAM in stage 47 when its walk ends in a block, whatever its start level. A walk that reaches its
leaf word above level 7 carries its descriptor down to stage 47. The ACL answer joins the key's result in stage 54. The commits that write the ACL RAMs write them in
these stages (see `Versions`_).

Memory and tile map
-------------------

Each level has 2^TILE_BITS tiles of 2^WORD_BITS words. A tile map gives each tile of each level to one engine;
engine *e* may read at level *l* only the tiles mapped to it, so no tile has two readers in a cycle. After reset,
tile *t* of every level is mapped to engine *t* mod 4. The reassign command moves one tile; software moves only
tiles that hold no live word.

Updates
-------

Software posts commands on the command ring, a circular array of 2^CMD_SIZE beats of 32 bytes in host memory at
``CMD_BASE``. ``CMD_PROD`` is the index of the beat after the last one written by software; writing it rings the
doorbell. ``CMD_CONS`` is the index of the first beat of the next command to execute. It moves past a command once
every write of that command has been taken by the unit that owns its RAM, so while writes wait for a full queue it
can stay behind the commands being decoded, and it can then move over several commands at once. The ring is empty
when they are equal. The block fetches with INCR bursts of up to 16 beats, ARSIZE 5 (32 bytes), that never cross a 4 KiB boundary
or the end of the ring, and keeps up to sixteen bursts in flight. The block reads only the ring beats from ``CMD_CONS``
up to ``CMD_PROD``. It buffers up to 512 fetched beats, and a burst
is issued only when the buffer has room for every beat in flight. ``CMD_BASE`` must be 4 KiB aligned. ARID and AWID
are 0, and the other optional AXI4 fields are driven 0.

Commands execute in ring order.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Command
     - Beats
   * - 0x01
     - Write node words
     - 1 + the sum of the targets' counts
   * - 0x02
     - Write bin record
     - 1
   * - 0x03
     - Write short-prefix or VRF-default entry
     - 1
   * - 0x04
     - Reassign tile
     - 1
   * - 0x05
     - Flip displacement
     - 1 + ⌈*n* / 6⌉
   * - 0x06
     - Fence
     - 1
   * - 0x07
     - Write group entry
     - 1
   * - 0x08
     - Write member words
     - 1 + ⌈*n* / 4⌉
   * - 0x09
     - Write ACL root entry
     - 1
   * - 0x0A
     - Write ACL words
     - 1 + *n*
   * - 0x0B
     - Write rule rows
     - 1 + ⌈3\ *n* / 2⌉

Every command begins with the opcode in bits 7:0 of its first beat. Opcodes 0x00 and 0x0C to 0xFF are unknown.
Bits that this section calls reserved must be zero.

Write node words (0x01). Bits 11:8 hold the target count *n* (1 to 8) and bits 23:12 are reserved. Target *k*
(0 to 7) occupies the 29 bits starting at bit 24 + 29\ *k*: level in bits 3:0, tile in bits 7:4, first word in bits
17:8, count minus one in bits 27:18 and the commit flag in bit 28. Targets *n* to 7 are reserved. The payload follows,
one beat per word in target order, each beat the 256 data bits of the word (beat bit *i* is word bit *i*). A target
with the commit flag must have a count of 1, at most 4 targets of a command may carry the flag, and no two of them may
name the same level.

Write bin record (0x02). Bits 21:8 hold the slot and bits 63:22 are reserved. Bits 255:64 hold the record (beat bit
64 + *i* is record bit *i*). Record bits 32:0 are reserved.

Write entry (0x03). Bit 8 selects the table (0 short-prefix, 1 VRF default), bits 15:9 are reserved, bits 31:16 hold
the index, bits 63:32 are reserved, bits 127:64 hold the entry, and bits 255:128 are reserved. Reserved bits of the
entry must be zero.

Reassign tile (0x04). Level in bits 11:8, tile in bits 15:12, engine in bits 18:16; bits 255:19 are reserved.

Flip displacement (0x05). Bits 13:8 hold the entry count *n* (1 to 32); bits 255:14 are reserved. Payload beats
hold six entries each, entry *k* of a beat in the 40 bits starting at bit 40\ *k*: bucket in bits 11:0, *d0* in bits
25:12 and *d1* in bits 39:26. Bits 255:240 of each payload beat and the entries after the *n*-th are reserved.

Fence (0x06). Bits 63:8 are reserved, bits 127:64 hold a 64-bit cookie, bits 255:128 are reserved.

Write group entry (0x07). Bits 19:8 hold the group number, bits 63:20 are reserved, bits 127:64 hold the group entry,
and bits 255:128 are reserved. Reserved bits of the entry must be zero. The write is always a commit.

Write member words (0x08). Bit 8 is the commit flag, bits 15:9 are reserved, bits 28:16 hold the first word index,
bits 31:29 are reserved, bits 40:32 hold the word count *n* minus one (1 to 512 words), and bits 255:41 are reserved.
The payload follows in ⌈*n* / 4⌉ beats, four member words to a beat: word *j* of the command is in bits 64\ *i* + 63
to 64\ *i* of payload beat ⌊*j* / 4⌋, with *i* = *j* mod 4. The words after the *n*-th in the last beat are ignored.
Each word is written whole, both slots from the command, so a member write never reads the table. Without the commit
flag the words are posted writes. With it the command writes exactly one word, as a commit.

Write ACL root entry (0x09). Bits 13:8 hold the ACL number, bit 14 the family, bits 63:15 are reserved, bits 127:64
hold the root entry (beat bit 64 + *i* is entry bit *i*), and bits 255:128 are reserved. Reserved bits of the entry
must be zero. The write is always a commit.

Write ACL words (0x0A). Bit 8 is the commit flag, bits 11:9 are reserved, bits 15:12 hold the level, bits 25:16 the
first word, bits 31:26 are reserved, bits 41:32 hold the word count *n* minus one (1 to 1,024 words), and bits
255:42 are reserved. The payload follows, one beat per word in address order, each beat the 256 data bits of the word
(beat bit *i* is word bit *i*). The words are written as given. Without the commit flag they are posted writes. With
it the command writes exactly one word, in place, as a commit.

Write rule rows (0x0B). Bit 8 is the commit flag, bits 11:9 are reserved, bits 15:12 hold the first bank, bits 25:16
the first row, bits 31:26 are reserved, bits 44:32 hold the row count *n* minus one (1 to 8,192 rows), and bits
255:45 are reserved. A rule row has the rule address row × 16 + bank, and the command writes the rule addresses from
that of its first row and bank upwards, so it fills the banks of one row before it goes on to bank 0 of the next
row, and one command can write a whole block or a run of blocks. The payload is a stream of ⌈3\ *n* / 2⌉ beats, two
rows to three beats: stream bit 256\ *k* + *i* is bit *i* of payload beat *k*, and row *j* of the command takes
stream bits 384\ *j* to 384\ *j* + 383, stream bit 384\ *j* + *i* being row bit *i*. When *n* is odd, bits 255:128 of
the last beat are ignored. Without the commit flag the rows are posted writes. With it the command writes exactly
one row, as a commit. Each row is checked before it is written: its type must be 0 or 1 and its bits 275:256 zero,
and a row of type 1 must have lengths of at most 32 (IPv4) or 128 (IPv6) and port ranges with low at or below high.
The other fields of a row of type 0 are written as given.

Command rate
~~~~~~~~~~~~

The block decodes one ring beat per cycle, and commands follow each other with no idle cycle between them. A
command's header takes one cycle, and each payload beat one more. An ACL word and a rule row are each passed to
om_acl in the cycle in which the beat that completes them is decoded. A node word is passed in that cycle to a buffer
of four words in front of the memory. The memory takes one word per cycle, commit targets included, and takes the
writes of each node command, its posted words first and then its commit targets, before those of the next, so after a
command with *k* commit targets the posted words behind it reach the memory up to *k* − 1 cycles after their beats.
The decoder waits for them only when the buffer is full. Member words are passed to the member table one word per
cycle, so a payload beat of *k* member words takes *k* cycles. The payload beats of a flip are
taken at one beat per cycle and buffered. Once the inactive bank is free the entries are written into it, one per
cycle, while the commands after the flip are decoded.

The decoder stops taking beats only for the following reasons.

.. list-table::
   :header-rows: 1

   * - Cause
     - What waits
   * - The queue of posted writes of the word's RAM (a memory level, the member table, an ACL level or the rule
       RAM) is full
     - The beat of that word, until the queue takes it
   * - The block holds 8 node commit targets that have not yet entered the memory's commit queues
     - A payload beat of a commit target
   * - The commit queue of a record, short-prefix or VRF-default entry, tile map, group entry, member word, ACL
       root, ACL word or rule row already holds the commit of an earlier command that its RAM has not taken
     - The command's last beat
   * - 8 commands with commits, fences or errors wait to join a group
     - The last beat of a command with commits, a fence, an error
   * - 4 completions are pending (see Completions_)
     - A fence, an error
   * - A flip finds the previous flip's entries still being written, its toggle not yet taken, or its copy-back
       not yet done
     - The flip's header or its last payload beat
   * - The ring halts, is reset or ``CMD_CONS`` is written
     - Every beat, as described under `Errors on the ring`_ and `Ring reset`_

A full completion ring holds execution through the pending completions. Except for these causes, a stream of
commands with every queue ready is decoded at one beat per cycle. A fence's completion waits for its token to pass
the last memory read, so a run of more than four fences within that drain time waits for the oldest completion.

Versions
~~~~~~~~

Writes fall into two kinds.

* A *posted* write is a node-word target without the commit flag, or a member word, an ACL word or a rule row
  written without the commit flag. It goes to a free word, one that no lookup can reach in any version that may be
  in force (for a member word, one that no group entry in such a version covers, and for a rule row, one that no
  reachable leaf descriptor's block covers). Posted writes land in memory cycles that lookups leave idle, in command
  order per RAM (each memory level, the member table, each ACL level, the rule RAM) and in any order across RAMs.
* A *commit* is a node-word target with the commit flag (an in-place rewrite of one word), a bin record, a
  short-prefix or VRF-default entry, a tile reassign, the bank toggle of a flip, a group entry, an ACL root entry, or
  a member word, an ACL word or a rule row written with the commit flag.

Commits go into force in groups. A group is a run of commits that are consecutive in ring order, carried by one
token. The token enters the lookup pipeline at the key port's position, in a cycle in which no key is admitted, and
each commit of the group writes its RAM in the stage at which lookups read that RAM. A group holds at most one commit
per RAM, where the RAMs are the node words of each level (whatever the tile), the tile map of each level, the bin
records, the short-prefix and VRF-default entries (which share one commit queue and count as one RAM), the
displacement bank toggle, the ECMP group table, the ECMP member table, the ACL root table, each ACL level and the
rule RAM (whatever the bank). The group table is written in stage 49 and the member table in stage 52, the stages at
which lookups read them, so a lookup reads its group entry and its member word from one version. In the same way the
ACL root table is written in stage 2, ACL level *l* in stage 7 + 5\ *l* and the rule RAM in stage 47, so a key reads
its root entry, its ACL words and its rule rows from one version, and a route change and an ACL change in one group
are seen together by every key.

A commit joins a group only when every posted write before it in the ring, and every posted target of its own
command, has landed. The commit targets of a node command join only after the command's last beat has arrived with
OKAY, the command has passed every check and every posted word of the command has been taken by its queue. The block
holds their words until then, which is why a node command may carry at most 4 of them, each at its own level. They
all join one group, together, so a node command goes into force whole. The committed word or row of a member, ACL
word or rule row write is held in the same way until the command's last beat has arrived with OKAY and passed its
checks.
Commits join the group on offer in ring order, one command per cycle, the commit targets of a node command together,
and the group closes, so that the next commit starts a new group:

* before a commit to a RAM that is already in the group;
* before the commit targets of a node command that has two or more, unless the group is empty;
* before a commit that cannot join yet (one that waits for posted writes to land, a flip toggle whose entries are
  not yet in the inactive bank, or a fence that waits for the copy-back of an earlier flip);
* after a fence.

The group never closes between two commit targets of one node command. The token is offered to the key port while
its group holds at least one member (a commit or a fence), and the token takes the next cycle in which no key is
admitted. A commit that joins in the cycle the token is
taken starts the next group.

A lookup therefore sees exactly the groups whose tokens entered before it, and answers from exactly one version:
the table after some prefix of the commands in ring order, where a group, and with it every command whose commits it
holds, goes into force whole. A later key never sees an older version than an earlier key. The version a lookup sees
includes every commit that preceded a fence whose completion was written before the key transferred, and no commit
of a command that had not been fully fetched and checked when the key transferred.

A fence writes nothing. It is the last member of its group, which it joins once every earlier posted write has landed
and the copy-back of every earlier flip is done. When the fence's token has passed the last memory read of the
pipeline, the member table's read in stage 52, 53 cycles after it entered, every lookup admitted before it has finished reading memory, and the fence's
completion may be written (see Completions_). Commands after the fence keep executing in the meantime. Their posted
writes may land, and their commits go into force in later groups, before the fence's completion is written.

Software rules. Software must follow these rules; the block does not check them.

* A posted write goes only to a free word.
* A word that a commit makes unreachable may be reused, by posted writes or commits, only after the completion of a
  fence that follows that commit in the ring, and only if no commit after the unlinking commit in the ring, up to the
  reusing write, has linked the word again. A word that is linked again needs a new unlinking commit and a later
  fence, because a lookup admitted while it was linked may still read it after the first fence completes. The same
  holds for a record slot that a commit or a flip vacates.
* A continuation word is never rewritten in place.
* The new slots of a flip are free in the version in which the flip's toggle lands. Software writes the records of
  those slots (commits, not yet reachable) before the flip.
* A slot vacated by a flip is written invalid (a record with key valid 0) after the fence that follows the flip
  and before the next flip of the same bucket. Until then a stale record could be exposed by a later displacement
  that maps its old bin back to it.
* A tile is reassigned only when it holds no word that any version in force can reach.
* Posted member words go only to words that no group entry covers in any version that may be in force. To change
  a group without a mixed state, software writes the new slot block with posted member words, commits the group
  entry to it, and reuses the old block only after the completion of a later fence. To move only the flows of one
  member, software rewrites the member words that hold its slots with committed one-word writes, each carrying
  both slots of its word.
* ACL words and rule rows are reused under the same rule as node words: only when unreachable in the version in
  force when a later fence completes. A rule row is reachable when a reachable leaf descriptor's block covers it.
* A committed rule row keeps the type, family, prefixes, lengths, port ranges, protocol fields and rule number of the
  row that it replaces, so it can only repair a damaged row. The tree's cuts and the rule copies in other blocks
  depend on those fields, and a rule stored in several blocks cannot change in all of them under one token. To
  change an ACL, software writes new rule blocks, leaf words and node words posted into free rows and words, commits
  the topmost changed word in place or the root entry, and frees the old ones after the completion of a later fence.

Flip. The block reads the whole flip, checks every payload beat and entry, and only then writes its entries into the
inactive bank, so a flip that fails changes no bank. Its toggle is a commit. After the toggle the block copies the
same entries into the bank that has just become inactive, so both banks agree before the next flip starts.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Lookup read, posted write and scrub on one tile in one cycle
     - The lookup reads. The write and the scrub wait for a cycle in which the tile has no read. A tile is never read
       and written in one cycle.
   * - Commit write against lookups
     - The commit writes in its token's own slot, so it never meets a lookup read. Lookups before the token see the
       old word, lookups after it the new word.
   * - Bin record write against a lookup
     - A record write is a commit, as above.
   * - Flip against a lookup between its displacement read and its record read
     - The lookup uses the bank that was active when it read the displacement and the records as they were at its
       record read. Both are consistent with the version before the toggle because tokens keep their order in the
       pipeline.
   * - Two writes to one word
     - They land in command order.
   * - A commit against earlier posted writes
     - The commit's token enters only after those writes have landed.
   * - Posted writes against a later commit to another level
     - Free order. Posted writes to free words are not visible.
   * - Reassign against lookups in flight
     - The map changes as the token passes the level. Lookups before it use the old map, lookups after it the new.
   * - A token's commit, the posted-queue head and a scrub access on one tile or RAM in one cycle
     - The commit writes. The posted write and the scrub access skip that tile or RAM in that cycle and use a later
       free cycle. A scrub access also leaves a tile free for the posted-queue head that targets it, unless the access has
       aged (see `Scrubbing`_).
   * - Scrub write-back against a commit, posted write or flip entry written to the same word after the scrub read
     - The write-back is dropped and the word keeps the written value. A write to another word of the tile or RAM
       only delays the write-back.
   * - Doorbell during the clearing sweep
     - ``CMD_PROD`` is stored; nothing is fetched until the sweep is done.
   * - Doorbell during a ring reset
     - ``CMD_PROD`` is stored; nothing is fetched until ``RING_RESET_DONE``.
   * - A commit group against lookups
     - A lookup sees every commit of the group or none of them: the group's token writes each RAM at that RAM's
       stage, ahead of every later lookup and behind every earlier one. The commit targets of one node command are
       always in one group.
   * - A node command's commit targets against a fetch error, a ring reset or a CMD_CONS write on a later beat of the
       same command
     - The held commit targets are dropped and change no version; posted targets already written stay written.
   * - Commands after a fence against the fence's drain
     - They execute, and their commits may go into force, before the fence's completion is written. The completion
       still waits for the fence's own token.
   * - An error against an earlier fence that is still draining
     - The error completion is written after the fence's completion, once its own token has drained.
   * - A drained fence against a full completion ring
     - The completion waits in the queue of pending completions; once 4 are pending, command execution waits too.
   * - Two commands in the ring
     - They execute in ring order; a command's effects are as if it ran alone, after every earlier one.
   * - A token against a key with uRPF
     - The token never enters between the two halves. It takes the next cycle in which no key is admitted, after
       the second slot at the earliest, so both halves see the same version.
   * - A forced bubble due at a key with uRPF
     - The bubble follows the second half (see `Write slots`_).
   * - ``CTRL.LOOKUP_EN`` cleared, or the last result slot taken, at the edge that accepts a key with uRPF
     - The second half still enters in the next cycle and the key's result is delivered. The key takes one result
       slot. ``s_key_tready`` stays low after the second slot while the cause lasts.
   * - A SHAPE write while a second half is pending
     - Refused, because the pipeline is not empty.
   * - A reset between the two halves
     - Both halves are lost with every other lookup in flight, as for any reset. The key port opens again after the
       clearing sweep.
   * - A write of ``URPF_DISCARD_LO`` or ``URPF_DISCARD_HI`` against keys in flight
     - Each key's verdict uses the values of the cycle in which its source half is in stage 49. A key whose source
       half is in stage 49 in the cycle after the accepting edge sees the new value.
   * - A lookup read, a posted member word and a scrub access on the group or member table in one cycle
     - The lookup reads. The posted word and the scrub access wait for a cycle in which the table has no read; a
       table is never read and written in one cycle. A lookup that is not resolved, a source half, a token and a
       cycle without a key leave both tables free in their stages.
   * - A token's group or member commit, the posted member word at the head of its queue and a scrub access on
       that table in one cycle
     - The commit writes. The posted word and the scrub access use a later free cycle.
   * - A group commit and a member commit against lookups
     - Each table is written in the token's own slot at its read stage, so a lookup before the token reads the old
       entry and the old words, and a lookup after it the new ones. A lookup never reads a group entry of one version
       and a member word of another.
   * - A committed member word against lookups of the other slot of its word
     - The word is written whole from the command, so the other slot holds the command's value from the token on.
   * - A commit against earlier posted member words
     - The commit's token enters only after those words have landed, so a committed group entry never points at
       slots whose posted words are still waiting.
   * - A write of ``ECMP_WINDOW`` against keys in flight
     - Each key uses the value of the cycle in which its destination half is in stage 49. A key whose destination
       half is in stage 49 in the cycle after the accepting edge sees the new value.
   * - A write of ``ECMP_SEED`` against keys in flight
     - Each key uses the value of the cycle after the edge at which it transfers. A key that transfers at the edge
       that accepts the write uses the new seed.
   * - A lookup read, a posted write and a scrub access on one ACL level, on the root table or on one rule bank in
       one cycle
     - The lookup reads. The posted write and the scrub access wait for a cycle in which that level, table or bank
       has no read; none of them is ever read and written in one cycle. A key that is not classified, a walk that has
       not reached a level or has left it, a source half, a token and a cycle without a key leave the ACL RAMs free in
       their stages, and a block leaves the banks outside it free.
   * - A token's ACL commit, the posted write at the head of that RAM's queue and a scrub access on that RAM in one
       cycle
     - The commit writes. The posted write and the scrub access use a later free cycle. In the rule RAM this holds for
       the committed row's bank; the other banks stay free for posted rows and scrubbing.
   * - An aged scrub read on an ACL level or rule bank that waits for its error event to go out behind a key's
       event, and the posted write at the head of that RAM's queue to the same level or bank, in a cycle in which no
       key reads it and no commit writes it
     - The posted write lands, because the read cannot be made before its event has gone out. The read is made in
       the first free cycle after that, and the posted head waits for it.
   * - ACL root, word and row commits against keys in flight
     - Each RAM is written in the token's own slot at its read stage, so a key before the token reads the old root
       entry, words and rows and a key after it the new ones. A key never reads parts of two versions of an ACL.
   * - A commit against earlier posted ACL words or rule rows
     - The commit's token enters only after those writes have landed, so a committed word or root entry never links
       in a word or a block whose posted writes are still waiting.
   * - Two writes to one ACL word or rule row
     - They land in command order.
   * - A committed rule row against keys whose blocks hold the row
     - Keys before the token read the old row and keys after it the new row. The row keeps its match fields and rule
       number (see `Versions`_), so only a key that read the old row while it was uncorrectable sees a difference, as
       poison.
   * - A write of ``ACL_CTRL`` against keys in flight
     - Each key uses the value of the cycle after the edge at which it transfers. A key that transfers at the edge that
       accepts the write uses the new value.
   * - A key with uRPF and CLASSIFY
     - The destination half is classified and the source half reads no ACL RAM. The key's one result carries the
       destination answer, the source answer, the verdict and the ACL answer.

Completions
~~~~~~~~~~~

The completion ring holds 2^CPL_SIZE records of 32 bytes at ``CPL_BASE``. It must not overlap the command ring,
because the block writes its records without regard to command beats not yet fetched. Both bases are 0 after reset,
so software sets one of them before it sets ``CTRL.RING_EN``. The block writes a record at index
``CPL_PROD`` and then advances it; software advances ``CPL_CONS`` as it consumes. The ring is full when
``CPL_PROD`` + 1 equals ``CPL_CONS`` modulo the size, and the block then waits before writing. The phase bit is 1 in
records written in the first pass through the ring and is inverted in each later pass. Only the records below
``CPL_PROD`` are valid, and software must not advance ``CPL_CONS`` past ``CPL_PROD``. A record at ``CPL_PROD`` can
hold the current phase after a write answered with SLVERR or DECERR, because such a write may still have landed, so
software that polls the phase bits must also stop at ``CPL_PROD``.

Completions are written in ring order. The completion of a fence, and an error completion, wait in a queue of 4
pending completions. A fence, or an error, enters this queue in the same cycle in which it takes its place behind
the commits before it (see Versions_), and it waits, not started, while either of the two is full. The head of the queue is written once the token of its own command has passed the last memory
read and the completion ring has room, and a record is written only after the write response of the one before it.
A fence that finds the queue full waits, and so do the commands behind it, so a full completion ring holds command
execution once 4 completions are pending. A fence that waits for room in the queue has not started, so
``CMD_CONS`` points at it and a halt after a failed completion write (below) can stop the ring there. Only
completions written with OKAY count toward INT_COALESCE.COUNT.

A write response of SLVERR or DECERR to a fence's completion sets the CPL_WRITE_ERROR cause. ``CPL_PROD`` does not
advance, the completion stays at the head of the queue, and nothing behind it is written. The ring halts at the next
command boundary: a command already under execution finishes, ``CMD_CONS`` points at the first command not started,
``HALT_INFO`` holds code 11 or 12 after the response and opcode 6, and ``STATUS.RING_HALTED`` and the RING_HALT cause
are set. The halt can come well after the CPL_WRITE_ERROR cause, behind a long node command, and a restart before it
is ignored, so software waits for RING_HALTED or the RING_HALT cause before it restarts. A restart writes the held
completion again, to the same slot, before any later completion. Writing ``CMD_CONS`` while halted does not discard
it. EXOKAY counts as OKAY.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 63:0
     - Cookie of the fence (0 in an error completion)
   * - 95:64
     - Ring index of the command's first beat
   * - 103:96
     - Code: 0 for a fence, otherwise the error code
   * - 111:104
     - Opcode of the command
   * - 127:112
     - Zero
   * - 128
     - Phase
   * - 255:129
     - Zero

Errors on the ring
~~~~~~~~~~~~~~~~~~

A command is checked before any of its writes is made. The first failing check, in this order, gives the code.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 1
     - OPCODE
     - Unknown opcode
   * - 2
     - RESERVED
     - A reserved field of the command is not zero
   * - 6
     - COUNT
     - Node targets: *n* = 0, *n* > 8, more than 4 targets with the commit flag, or two targets with the commit
       flag and the same level field. Flip: *n* = 0 or *n* > 32.
   * - 3
     - LEVEL
     - A level of 8 or more (node target, reassign or ACL word write)
   * - 4
     - TILE
     - A tile out of range for the geometry
   * - 5
     - WORD
     - A first word out of range, or a target that runs past the end of its tile; for an ACL word write, a first word
       not below 2^ACL_WORD_BITS, or a first word plus *n* above 2^ACL_WORD_BITS
   * - 6
     - COUNT
     - A target with the commit flag and a count other than 1
   * - 7
     - SLOT
     - A record slot out of range
   * - 8
     - ENTRY
     - A short-prefix index above 255, a VRF-default index above 8,191, or a valid short-prefix entry with length 0
       or above 24
   * - 9
     - ENGINE
     - A reassign to engine 4 or more
   * - 10
     - BUCKET
     - A flip entry with a bucket out of range
   * - 6
     - COUNT
     - A member word write with the commit flag and a count other than 1
   * - 13
     - GROUP
     - A group number at or above 2^GROUP_BITS, or a group entry with a size above 1,024, an odd base, or a base plus
       size above 2^SLOT_BITS
   * - 14
     - MEMBER
     - A member word index at or above 2^(SLOT_BITS − 1), or a member write that runs past the end of the member table
   * - 6
     - COUNT
     - An ACL word write or a rule row write with the commit flag and a count other than 1
   * - 15
     - ROW
     - A first row not below 2^ACL_ROW_BITS, or a rule row write whose first rule address plus *n* is above
       16 × 2^ACL_ROW_BITS
   * - 2
     - RESERVED
     - A rule row of type 2 or 3, or with bits 275:256 not zero
   * - 16
     - RULE
     - A rule row of type 1 with a source or destination length above 32 for IPv4 or above 128 for IPv6, or with a
       source or destination port range whose low is above its high
   * - 11
     - SLVERR
     - A beat of the command was fetched with SLVERR
   * - 12
     - DECERR
     - A beat of the command was fetched with DECERR

For a node command each check is applied to every target before the next check, so a LEVEL error in a later
target wins over a TILE error in an earlier one. For a flip with a legal count, a fetch error on any of its beats wins
over the checks of its payload. A fetch error on a beat is acted on when execution reaches the command that the beat
belongs to; if that beat is the command's first, the completion and HALT_INFO carry opcode 0. If the command's opcode
is unknown its length is too, and the command is the one that halts.

A node command is checked from its header. Its posted targets stream to memory as their beats arrive, because a
command can be longer than the command buffer, while its commit targets are held in the block until the last beat
has arrived. If a payload beat fails to fetch, or a ring reset or a write of CMD_CONS cuts the command, the posted
targets already written stay written and the held commit targets are dropped. Since posted writes go only to free
words, a cut command changes no version. A write of member words is handled the same way: its posted words
stream to the member table as their beats arrive, and its committed word is held until the last beat has arrived.
A write of ACL words is handled the same way, its posted words streaming to their level.

A rule row write is checked from its header, and then row by row in command order as the beats of each row arrive.
A row whose beats include one fetched with SLVERR or DECERR fails with code 11 or 12; otherwise its own checks (code 2,
then code 16) apply. Posted rows that passed stream to the rule RAM, so when a later row fails, the rows before it
stay written and, being posted to free rows, change no version. A committed row is written only after it has passed.

On an error the block stops fetching, waits for every outstanding read burst and discards every fetched beat.
Beats of later commands that the decoder has already taken are discarded with them, and nothing of those commands is
written. The
error completion then takes the place of a fence: it joins a group behind every earlier commit, and it is written
after every earlier completion and after its own token has drained, so every earlier command is finished and in
force when it is seen. Once its write response has arrived the block sets ``STATUS.RING_HALTED`` and ``HALT_INFO`` and
raises the RING_HALT interrupt cause. Lookups continue. ``CMD_CONS`` points at the failing command. While the ring is
halted, or ``CTRL.RING_EN`` is 0, software may write ``CMD_CONS``. Writing 1 to ``CTRL.RING_RESTART`` clears the halt;
fetching resumes at ``CMD_CONS``. Beats of read bursts issued before the halt that are still outstanding at the
restart (a halt after a failed completion write can leave some) are discarded as they arrive. A restart while not halted is ignored.

An error completion whose write is answered with SLVERR or DECERR sets the CPL_WRITE_ERROR cause but is not kept, and
the halt keeps the command's own code. A restart executes the failing command again, which posts a new error
completion. For the same reason, when a failed fence completion halts the ring while an error completion waits
behind it, that error completion is dropped. The ring then halts as for the failed fence completion (``HALT_INFO``
holds code 11 or 12 and opcode 6), with ``CMD_CONS`` at the failing command, so a restart writes the fence's
completion and then executes the failing command again.

The halt of an error completion is set once its write response has arrived, so the completion can be seen in host
memory before ``STATUS.RING_HALTED`` is 1; software waits for RING_HALTED, or the RING_HALT cause, before it writes
``CMD_CONS`` or restarts, because a restart written before the halt is ignored. Clearing ``RING_EN`` stops fetching. No
read burst is issued from the clock edge after the one that accepts the write, and beats already fetched are still
executed. A write of ``CMD_CONS`` made then treats the fetched commands as a ring
reset does (see `Ring reset`_): from the clock edge after the one that accepts the write no command starts, commands
not started are dropped, a command whose payload is still being fetched is cut, and the commands under execution
finish before the block fetches from the written index. ``CMD_CONS`` reads as the written index while they finish.

Ring reset
~~~~~~~~~~

Writing 1 to ``CTRL.RING_RESET`` clears ``STATUS.RING_RESET_DONE``. From the clock edge after the one that accepts
the write, no command starts and no completion enters the queue of pending completions. The block issues no new AXI4
request, waits for every outstanding read burst up to its last beat and for every outstanding write response,
discards them and every fetched beat, and lets commands already under execution finish, except that a node command,
member word, ACL word or rule row write whose payload is still being fetched is cut as described under `Errors on the
ring`_. A command of which nothing has been written, and whose commits have not been passed to the commit groups, is
not started. A flip whose entry writes into the inactive bank have begun is performed whole, toggle and copy-back
included, and so are the commits that have been passed to the commit groups. Every other command is performed whole
or not started. A fence or an error whose completion has not entered the queue by that edge has no
completion: a fence whose completion waits for room in the queue is not executed, and an error that waits to post its
completion does not halt the ring.

The completions in the queue at that edge are pending. Each is judged in ring order when it is at the head of the
queue, its token has drained and the write before it has its response. It is dropped if a fence completion whose
write failed, before or during the ring reset, is held at that point, or if the completion ring is full then
(``CPL_PROD`` + 1 equals ``CPL_CONS``, as written up to the cycle before); otherwise it is written. Software that
advances ``CPL_CONS`` during the ring reset therefore lets the completions behind be written. An error completion
written during the ring reset halts the ring as usual. The block waits until no completion is pending, then sets
``CMD_CONS`` and ``CPL_PROD`` to 0 and the phase to 1, clears the halt, and sets ``RING_RESET_DONE`` and the
RING_RESET_DONE interrupt cause. ``CMD_PROD`` is not changed, so software clears ``RING_EN`` before a ring reset and
writes ``CMD_PROD`` for the new commands before setting it again. Until then a restart is ignored, a doorbell is
stored but not acted on, and ``CMD_CONS`` cannot be written. A write of ``CMD_CONS`` is answered as the register
table says (OKAY with ``RING_EN`` 0) and changes nothing. ``RING_RESET_DONE`` is 1 after reset.

After a ring reset, software knows only that the commands up to the last completion written before it are in force.
Of the commands after that, any prefix in ring order may be in force, and a fence whose completion was dropped frees
nothing. Software that posts them again writes them so that running a command twice is harmless (the same posted
words, the same commit contents). A word or entry committed twice among them shows its earlier value again while they
run again.

Write slots
-----------

Lookups always win a RAM. Posted writes and scrub accesses use tiles and RAMs that no lookup reads in that cycle,
and commits use their own token slots. The key port counts consecutive lookup slots, where a key without uRPF takes
one slot and a key with uRPF two. Let *r* be that count at the end of cycle *t*. When a posted write, a commit, a
token or a due scrub access (see `Scrubbing`_) is waiting in cycle *t*, *r* is at least ``BUBBLE`` − 1 (and at
least 1), and cycle *t* is not the first half of a key with uRPF, ``s_key_tready`` is low in cycle *t* + 1 for a
forced bubble. After a first half the rule is applied again in the second slot, so the bubble follows it.
``BUBBLE`` is 1 to 63, 63 after reset.

The bubble is decided one slot early because a key with uRPF accepted in the last slot before it would push it
back by a cycle. While something waits, no run of lookup slots is longer than ``BUBBLE`` (or 2 when ``BUBBLE`` is
1), and keys without uRPF see a forced bubble after ``BUBBLE`` − 1 of them (after 1 when ``BUBBLE`` is 1). The cycle
without a key passes every RAM of the lookup path in turn, one stage per cycle, so while anything waits every tile,
both directory RAMs, the VRF-default RAM, both ECMP tables, the ACL root table, every ACL level and every rule bank
see a cycle without a lookup at least once in every ``BUBBLE`` + 1
cycles (3 when ``BUBBLE`` is 1), and a token can enter. Below that load the natural gaps serve. A forced bubble is
counted as a stall. These bounds hold while ``BUBBLE`` keeps its value; a run under way when ``BUBBLE`` is lowered
can go on for up to two slots past the new bound.

Registers
---------

The AXI4-Lite port has a 12-bit byte address; registers are 32 bits at word-aligned offsets. A write's strobes select
bytes. Reads of unmapped offsets return 0 with SLVERR, writes to them are ignored with SLVERR, and writes to
read-only registers are ignored with OKAY.

A write takes effect at the clock edge that accepts it, and a read accepted at the same edge returns the value from
before the write. Writes to ERRLOG_POP and CMD_CONS land one edge later: the pop drops the head entry then, and the
consumer index reaches the update engine then. No read is accepted in the cycle between, so every read accepted
after the write sees it. An event reported in cycle *t* is included in the counters and in the overflow count from
cycle *t* + 2, so a read accepted in cycle *t* + 2 or later returns it.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4F4C504D
     - Identity
   * - 0x004
     - VERSION
     - RO
     - 0x00010003
     - Major in 31:16, minor in 15:0
   * - 0x008
     - GEOMETRY
     - RO
     - per build
     - 3:0 levels (8), 7:4 TILE_BITS, 11:8 WORD_BITS, 15:12 engines (4), 19:16 RECORD_BITS, 23:20 BUCKET_BITS,
       31:24 latency (56)
   * - 0x00C
     - CTRL
     - RW
     - 0
     - 0 LOOKUP_EN, 1 RING_EN, 2 RING_RESET (write 1, reads 0), 3 RING_RESTART (write 1, reads 0)
   * - 0x010
     - STATUS
     - RO
     - —
     - 0 INIT_DONE, 1 RING_HALTED, 2 RING_RESET_DONE, 3 RING_IDLE, 4 PIPE_EMPTY
   * - 0x014
     - SHAPE
     - RW
     - 0x1710
     - 4:0 W_IPV4 (16), 12:8 W_IPV6 (23)
   * - 0x018
     - BUBBLE
     - RW
     - 63
     - 5:0 longest run of lookup slots while a write waits (see `Write slots`_), 1 to 63
   * - 0x01C
     - SCRUB
     - RW
     - 0
     - 15:0 cycles between scrub reads of each RAM, 0 off
   * - 0x020, 0x024
     - CMD_BASE_LO, CMD_BASE_HI
     - RW
     - 0
     - Command ring base; bits 11:0 read 0
   * - 0x028
     - CMD_SIZE
     - RW
     - 4
     - 4:0 log2 of the ring size in beats, 4 to 20
   * - 0x02C
     - CMD_PROD
     - RW
     - 0
     - 19:0 producer index (doorbell). Software writes indices below 2^CMD_SIZE.
   * - 0x030
     - CMD_CONS
     - RW
     - 0
     - 19:0 consumer index; writable while halted or RING_EN is 0, else SLVERR. Software writes indices below
       2^CMD_SIZE.
   * - 0x034
     - HALT_INFO
     - RO
     - 0
     - 7:0 code, 15:8 opcode of the last halt
   * - 0x040, 0x044
     - CPL_BASE_LO, CPL_BASE_HI
     - RW
     - 0
     - Completion ring base; bits 4:0 read 0
   * - 0x048
     - CPL_SIZE
     - RW
     - 2
     - 4:0 log2 of the ring size in records, 2 to 20
   * - 0x04C
     - CPL_PROD
     - RO
     - 0
     - 19:0 producer index
   * - 0x050
     - CPL_CONS
     - RW
     - 0
     - 19:0 consumer index
   * - 0x060
     - INT_STATUS
     - W1C
     - 0
     - 0 COMPLETION, 1 RING_HALT, 2 CPL_WRITE_ERROR, 3 ECC_CORRECTED, 4 ECC_UNCORRECTABLE, 5 LOG_OVERFLOW,
       6 SHAPE_REFUSED, 7 RING_RESET_DONE
   * - 0x064
     - INT_ENABLE
     - RW
     - 0
     - Same bits as INT_STATUS
   * - 0x068
     - INT_COALESCE
     - RW
     - 0x00000001
     - 7:0 COUNT, 31:16 TIMER
   * - 0x070
     - URPF_DISCARD_LO
     - RW
     - 0x000FFFFF
     - 19:0 first result index of the discard range
   * - 0x074
     - URPF_DISCARD_HI
     - RW
     - 0
     - 19:0 last result index of the discard range
   * - 0x078
     - ECMP_WINDOW
     - RW
     - 0
     - 0 ENABLE, 19:12 BASE (result indices BASE × 4,096 to BASE × 4,096 + 4,095 name groups)
   * - 0x07C
     - ECMP_SEED
     - RW
     - 0
     - 15:0 seed of the flow hash mixing
   * - 0x080
     - ECMP_GEOMETRY
     - RO
     - per build
     - 3:0 GROUP_BITS, 7:4 SLOT_BITS
   * - 0x084
     - ACL_CTRL
     - RW
     - 0
     - 0 ENABLE: classify the keys that ask for it (see `Classified keys`_)
   * - 0x088
     - ACL_GEOMETRY
     - RO
     - per build
     - 3:0 ACL levels (8), 7:4 ACL_WORD_BITS, 15:8 rule banks (16), 19:16 ACL_ROW_BITS
   * - 0x100 + 8 *i*
     - COUNTER *i* LO, HI at +4
     - RO
     - 0
     - 64-bit counters, see below
   * - 0x200
     - ERRLOG_STATUS
     - RO
     - 0
     - 7:0 entries held, 23:16 overflow count (saturates at 255)
   * - 0x204
     - ERRLOG_DATA0
     - RO
     - 0
     - Head entry: 19:0 address, 27:20 syndrome, 30:28 codeword
   * - 0x208
     - ERRLOG_DATA1
     - RO
     - 0
     - Head entry: 3:0 RAM below 15, else 15; 5:4 kind; 6 scrub; 12:8 RAM; 31 valid
   * - 0x20C
     - ERRLOG_POP
     - WO
     - —
     - Write 1 to drop the head entry
   * - 0x220
     - UELOG_PENDING
     - W1C
     - 0
     - One bit per RAM: an uncorrectable address is held
   * - 0x240 + 4 *r*
     - UELOG_ADDR *r*
     - RO
     - 0
     - 19:0 first uncorrectable address of RAM *r* since its pending bit was cleared

Shape changes. A write to SHAPE while LOOKUP_EN is 1 or the pipeline is not empty (STATUS.PIPE_EMPTY is 0), or with
a width outside 8 to 24, is refused: nothing changes, the response is SLVERR and the SHAPE_REFUSED cause is set.
BUBBLE refuses 0 and a write that sets any of bits 31:6, and CMD_SIZE and CPL_SIZE refuse values outside their
ranges, the same way, without an interrupt cause. SHAPE, CMD_SIZE and CPL_SIZE are judged on their field bits and
ignore the others.

STATUS. RING_IDLE is 1 when nothing is fetched, in flight or executing, no commit waits for its token, no posted
write waits to land and no completion is pending. A completion held after a failed write is pending, so RING_IDLE is
0 while the ring is halted for it. RING_IDLE does not cover beats posted but not yet fetched. It can be 1 while the
ring is halted after an error completion, or while RING_EN is 0, whatever CMD_PROD holds, and it can stay 1 for a
few cycles after a doorbell, so software that waits for its commands also compares CMD_CONS with CMD_PROD. PIPE_EMPTY is 1 when no lookup or token is in the pipeline, no second half of a key
with uRPF is pending, and the result FIFO is empty.

Interrupt. ``irq`` is high while any bit of INT_STATUS & INT_ENABLE is set. COMPLETION is set when INT_COALESCE.COUNT
completions have been written since it was last set (a COUNT of 0 acts as 1), or when TIMER cycles have passed since
the write response of the first completion that has not yet set it (COMPLETION is set TIMER + 1 cycles after that
response, and TIMER 0 disables the timer). The other causes are set by their events.

Counters. Counter *i* is 64 bits; reading LO captures HI for the next read of HI. The 23 counters take offsets
0x100 to 0x1B7, and the rest of the page up to 0x1FF is unmapped. Counters clear on reset and wrap.
Counters 0 to 4 count the destination answer of each key, so a key with uRPF counts once. Hits (counter 1) are
the results with status hit, resolved or not; a result with status empty group is counted in counter 18 only, so
counters 1, 2, 3 and 18 add up to counter 0. A result poisoned by the group or member table counts in counter 3.
Counter 4 counts the results whose route came from the short-prefix table and whose status is hit or empty group. Counters 0 to 4, 13 to 15 and
17 to 22 count a result when it leaves the lookup pipeline for the result FIFO, in the cycle in which its key is in
stage 54, not when it transfers on the result port, so a
result that ``m_res_tready`` holds back is already counted. A cycle after reset with tvalid high and ``s_key_tready``
low counts in exactly one of counters 5, 6, 7 and 16, by the first reason that applies in the order 16 (second slot),
7, 5, 6. Cycles before the block leaves reset are not counted.
Counter 16 is not a stall: it is the cost of the second slot, which a forwarding pipe avoids by offering no key in it.
Counters 19 to 22 count the ACL answer of each classified key, so counters 20, 21 and 22 add up to counter 19. The ACL
answer changes none of counters 0 to 18.

.. list-table::
   :header-rows: 1

   * - *i*
     - Counter
   * - 0
     - Lookups (results, one per key)
   * - 1
     - Hits
   * - 2
     - Misses
   * - 3
     - Poisoned results
   * - 4
     - Results answered by the short-prefix table
   * - 5
     - Cycles the key port stalled with tvalid high for want of a result slot
   * - 6
     - Cycles stalled with tvalid high for a forced bubble
   * - 7
     - Cycles stalled with tvalid high while disabled or in the clearing sweep
   * - 8
     - Commands executed. A command that has passed its checks, a fence included, counts when its last beat is
       decoded. A failing or cut command is not counted, and a command run again after a restart counts again.
   * - 9
     - Node words written, posted or committed. A word counts when the memory takes it into its queues, which can be
       before it lands.
   * - 10
     - Corrected errors
   * - 11
     - Uncorrectable errors
   * - 12
     - Scrub passes completed, one for each pass of each of the 23 scrubbers (see `Scrubbing`_)
   * - 13
     - Keys checked by uRPF (results with a verdict other than 0)
   * - 14
     - uRPF verdicts fail
   * - 15
     - uRPF verdicts unknown
   * - 16
     - Second slots of keys with uRPF in which tvalid was high
   * - 17
     - Results resolved through an ECMP group (status hit with the resolved bit)
   * - 18
     - Results with status empty group
   * - 19
     - Keys classified (results with an ACL status other than 0)
   * - 20
     - ACL matches (ACL status 1, the catch-all included)
   * - 21
     - ACL answers no match (ACL status 2)
   * - 22
     - Poisoned classifications (ACL status 3)

Error log. Every corrected or uncorrectable error, format error and map fault found by a lookup or the scrubber is
reported with its RAM, address, kind (0 corrected, 1 uncorrectable, 2 format, 3 map fault), source (scrub or
lookup), syndrome and codeword (0 to 3, or 0 to 5 in a rule row). Format errors and map faults have syndrome 0 and
codeword 0.

.. list-table::
   :header-rows: 1

   * - RAM
     - Contents
     - Address
   * - 0 to 7
     - Memory levels
     - Pointer
   * - 8
     - Bin records
     - Slot
   * - 9
     - Displacement
     - Bank × 2^BUCKET_BITS + bucket
   * - 10
     - VRF defaults
     - Index
   * - 11
     - ECMP group table
     - Group number
   * - 12
     - ECMP member table
     - Member word index
   * - 13
     - ACL root table
     - Family × 64 + ACL number
   * - 14 to 21
     - ACL levels 0 to 7 (RAM 14 + *l*)
     - Word
   * - 22
     - Rule RAM
     - Rule address, row × 16 + bank

The RAM field of ERRLOG_DATA1 is five bits wide, in bits 12:8. Bits 3:0 repeat the RAM number when it is below 15 and
read 15 for an ACL RAM, so software that reads only those bits, as in earlier releases, never takes an ACL RAM for a
memory level. Each RAM has one staging entry in front of a 16-entry FIFO, which takes one
staged entry per cycle, lowest RAM first, and is read through ERRLOG_DATA0, ERRLOG_DATA1 and ERRLOG_POP. A staged
entry waits while the FIFO is full. A corrected error at an address of the same RAM that is already in the FIFO is
not entered again. A memory level reports at most one error per cycle: a memory error first, otherwise the format
error of the lowest engine at that level, whose address is the pointer of the word. A root descriptor error is logged
under the memory level of its start level with the descriptor's pointer, and a child or continuation pointer out of
range under the level of the word that holds it, with that word's pointer. The rule RAM reports at most one
error per cycle in the same way: a memory error of the lowest bank that has one, otherwise the format error of the
lowest bank. An ACL level and the ACL root table have one reader, so a lookup reports at most one error there per
cycle. An error that finds its RAM's
staging entry still occupied is counted in the overflow count and
sets LOG_OVERFLOW; the corrected and uncorrectable counters and interrupt causes count every error. Independently, the first uncorrectable address of
each RAM is held in UELOG_ADDR until software clears its pending bit, so a full FIFO cannot hide an uncorrectable word.

Scrubbing
---------

Every memory level, the record RAM, the displacement RAM, the VRF-default RAM, the two ECMP tables, the ACL root
table, every ACL level and the rule RAM has a scrubber of its own, 23 in all. A scrubber reads the words of its RAM in address order and starts again at address 0 after the last one. The
addresses are the ones of the error log: a memory level is read tile by tile (2^(TILE_BITS + WORD_BITS) words), the
records by slot (2^RECORD_BITS), the displacement RAM over both banks (2^(BUCKET_BITS + 1) words), the VRF
defaults by index (8,192), the group table by group number (2^GROUP_BITS), the member table by word
(2^(SLOT_BITS − 1)), the ACL root table by index (128), an ACL level by word (2^ACL_WORD_BITS) and the rule RAM by
rule address (16 × 2^ACL_ROW_BITS, every bank of a row before the next row). A rule row is read and checked as six
codewords. Every error found is logged with the scrub source. A correctable word is written back
corrected, and an uncorrectable word is left alone.

A read is due ``SCRUB`` cycles after the scrubber's previous read, but not while a write-back waits. The directory,
VRF-default, ECMP and ACL scrubbers have one access in flight, so for them a read is also due no earlier than 3 cycles
after the previous read. A write-back is due 4 cycles after its read in a memory level and 3 cycles after it in the other
RAMs. It is dropped when a commit, a posted write or a flip entry has written the word since the scrub read.
In the member table, an ACL level and the rule RAM, a posted write to the word or row that waits at the head of the
posted queue drops it too. In a
memory level a posted write to the word that waits at the head of the posted queue drops it too. ``SCRUB`` = 0
stops the reads, and a write-back that is already due still completes. The ACL scrubbers take a new ``SCRUB``
value one cycle after the edge that accepts the write.

A due access is made in the first cycle in which its tile, RAM or bank is free: no lookup reads it, no commit writes it
and, in a memory level, the member table, an ACL level or the rule RAM, the posted-queue head does not target that
tile, table, level or bank (an aged access excepted, see below). In the rule RAM a scrub access uses the bank of its
row only. The ACL scrubbers choose a due access in the cycle in which it falls due and make it in the first free cycle
after that one, so a free cycle in the cycle of falling due goes unused by it. A chosen read is made even if ``SCRUB``
is written 0 meanwhile, and a chosen write-back is dropped, as above, by a write to its word before it is made. A due
or chosen access counts as waiting in the bubble rule (see `Write slots`_), so the scrubbers also make progress at 100%
offered load.

The bounds below hold with a key offered in every cycle and no update waiting. In a memory level, in the ECMP group
table and in the ACL RAMs they also assume that no lookup reports an error in that RAM meanwhile, because a lookup's error event goes ahead of the
scrubber's in the RAM's error report, and the scrubber waits for its own report to go out. (A lookup whose group
number is out of range reads nothing, so a scrub read can take its cycle and meet its format event.) Keys with uRPF change
them only when ``BUBBLE`` is 1, where a run can be two slots long: read ``BUBBLE`` as 2 then. Here *s* is the stage
at which lookups read the RAM.

.. list-table::
   :header-rows: 1

   * - RAM
     - *s*
   * - Displacement
     - 2
   * - Records, VRF defaults
     - 5
   * - Memory level *l*
     - 8 + 5\ *l*
   * - ECMP group table
     - 49
   * - ECMP member table
     - 52
   * - ACL root table
     - 2
   * - ACL level *l*
     - 7 + 5\ *l*
   * - Rule RAM
     - 47

* A due access is made within ``BUBBLE`` + 1 + *s* cycles.
* A correctable word is written back within ``BUBBLE`` + *s* + 5 cycles of its scrub read.
* A pass over a RAM of *N* words ends within *N* × (``SCRUB`` + ``BUBBLE`` + *s* + 4) cycles of its first read. Each
  correctable word met in the pass adds at most 4 × (``SCRUB`` + ``BUBBLE`` + *s* + 4) cycles, for its write-back and,
  in a memory level, for up to three reads that are repeated because the write-back buffer was full.

A pass ends when the scrubber has read and checked the last word of its RAM, and counter 12 then counts one. The
write-back of that word can follow. With fewer keys offered the accesses are made sooner. Cycles in which flip
entries are written into the displacement RAM are not counted in these bounds.

Updates take free cycles from a due access only a limited number of times. Each scrubber counts the free cycles
that updates take from its due access. In a memory level these are the cycles in which the posted-queue head lands
on the tile of the due access, in the record, VRF-default, ECMP group and ACL root RAMs the cycles without a lookup in
which a commit writes the RAM, and in the member table, an ACL level and the rule RAM both of these: the cycles in
which a posted write lands on the RAM (in the rule RAM, on the bank of the due access) and the cycles without a lookup
in which a commit writes it. The count returns to 0 when the scrubber makes an access, and once it reaches 4 the access has
aged. In the ACL RAMs only the chosen access is counted, from the cycle after it is chosen. An aged access in a memory
level takes the next cycle in which no lookup reads its tile and no commit writes it, and the posted-queue head waits. While an aged access waits in the record or VRF-default RAM, the block takes no
further record write, or no further short-prefix or VRF-default entry write, into that RAM's commit queue, and the
commits already queued keep their token cycles. An aged access in an ECMP table takes the next cycle in which no
lookup reads the table and no commit writes it; in the member table the posted-queue head waits, and in both tables
the block takes no further commit into the table's commit queue of 4 entries while the access waits. An aged access
in an ACL RAM behaves in the same way: it takes the next cycle in which no lookup reads its level, table or bank and
no commit writes it, the posted-queue head of an ACL level or the rule RAM waits, and the block takes no further
commit into that RAM's commit queue of 4 entries while the access waits. An aged read whose previous read's event
still waits behind a lookup's cannot be made, so meanwhile the posted-queue head of its level or bank takes the free
cycles. These landings are not counted. The displacement scrubber has no count, because no flip entry is
written and no lookup reads the RAM in the cycle of a flip's toggle token.

With updates waiting the bounds below hold, under the assumptions above and, in a memory level, with no commit to
the tile of the due access meanwhile. Here *K* is 5 in a memory level, 14 for the records, 13 for the VRF
defaults and 9 for each ECMP table and each ACL RAM: 4 cycles before the access ages, the 9 record commits, 8 entries
or 4 ECMP or ACL commits that a commit queue can hold, and the access itself.

* A due access is made within *K* × (``BUBBLE`` + 1) + *s* cycles.
* A correctable word is written back within *K* × (``BUBBLE`` + 1) + *s* + 4 cycles of its scrub read.
* A pass over a RAM of *N* words ends within *N* × (``SCRUB`` + *K* × (``BUBBLE`` + 1) + *s* + 3) cycles of its
  first read. Each correctable word met in the pass adds at most 4 × (``SCRUB`` + *K* × (``BUBBLE`` + 1) +
  *s* + 3) cycles.
