Exact match
-----------

The exact match unit (``mzp_exact``) finds the flow of a packet by its whole
5-tuple key and direction, answers with the flow's action and flow identifier,
and counts the packets and bytes of every flow that it finds. Flows are kept in
a chained hash table. The key's CRC selects one of ``2 * CFG.num_flows``
buckets (8,192 at the default build), and each bucket word holds the head of a
chain of flow entries together with two valid bits, one for ingress and one
for egress lookups. Each entry holds a complete key, its direction, its action
and a pointer to the next entry of the chain. The flow identifier of a flow is
the index of its entry. ``CFG.num_flows`` entries (4,096 at the default build,
1,024 and 16,384 in other builds) are spread over four entry banks, with entry
``i`` in bank ``i mod 4`` at word ``i / 4``.

A lookup reads its bucket word first. When the valid bit of the lookup's
direction is clear, the lookup misses without reading an entry. Otherwise the
walk reads the chain from its head, one entry at a time, until an entry's key
and direction both equal the lookup's. It stops with a miss at the end of the
chain, and after 16 entries it gives up with a miss that is counted in
``WALK_LIMIT_COUNT``. A flow can therefore be found only at chain positions 1
to 16, counted from the head.

Every RAM read takes three cycles before the walk can act on the word: the
SRAM macro needs most of a cycle to deliver it, the SECDED decoder has a cycle
of its own, and the key compare has a third. A walk then waits for its next
bank, so each entry of a chain costs four cycles. Up to 16 lookups are in
flight, each in a slot of its own, which covers this latency at half a lookup
per cycle up to chain position 4 (see `Throughput and latency`_). Each bank
serves one read per cycle, and the bank arbiters pick among the waiting walks
round robin. Finished walks leave through a four-entry output buffer, one per
cycle, picked round robin, and a hit then enters the counter pipeline.

Ports
~~~~~

Besides the common signals and the table window, the unit has these ports.

======================  =========  ======================  ==========================================================
Port                    Direction  Payload                 Rule
======================  =========  ======================  ==========================================================
``req_*``               in         ``mzp_exact_req_t``     valid/ready, one lookup per cycle at most
``rsp_*``               out        ``mzp_exact_rsp_t``     valid/ready, answers in any order, matched by ``tag``
``tbl_barrier_req``     in         pulse                   Starts a barrier (see `Updating the table`_)
``tbl_barrier_done``    out        pulse                   Every lookup accepted before the barrier has finished
======================  =========  ======================  ==========================================================

``req_ready`` is low until ``run`` is high and every exact match RAM is
initialized, and while all 16 slots are busy. The caller must not reuse a tag
while a lookup with that tag is outstanding. The bucket is selected by the low
bits of ``crc`` (bits 12:0 at the default build), and ``len`` is the byte count
that a hit adds to the flow's counters. ``ram_err`` has six entries, one per
RAM identifier from ``RAM_ID_BASE``: the bucket RAM (+0), entry banks 0 to 3
(+1 to +4) and the counter RAM (+5). ``irq_evt`` is always zero, because
errors reach the interrupt through ``ram_err``.

Answers
~~~~~~~

===========  =============================================================================
Field        Meaning
===========  =============================================================================
``tag``      The request's tag
``hit``      An entry with the lookup's key and direction was found
``err``      The lookup read an uncorrectable word, or followed a pointer past the last entry. ``hit`` is low and the lookup is an exception.
``flow_id``  Index of the matching entry, zero when ``hit`` is low
``action``   The matching entry's ``mzp_action_t``, zero when ``hit`` is low
===========  =============================================================================

When neither ``hit`` nor ``err`` is set, the lookup missed.

Table formats
~~~~~~~~~~~~~

Software builds the table and writes it through the table window. Every word is
given with its bits as they sit in the window's data registers. Unused bits
must be written as zero and read as zero.

=====================  ==================  ===========================  =========
Table identifier       Memory              Words                        Data bits
=====================  ==================  ===========================  =========
``TBL_EXACT_BASE``     Bucket words        ``2 * CFG.num_flows``        16
``TBL_EXACT_BASE+1``   Flow entries        ``CFG.num_flows``            340
``TBL_EXACT_BASE+2``   Flow counters       ``CFG.num_flows``            128
=====================  ==================  ===========================  =========

Entries and counters are addressed by flow identifier, and the unit finds the
bank of an entry itself. Identifiers ``TBL_EXACT_BASE+3`` to
``TBL_EXACT_BASE+7`` hold no table.

Bucket word
^^^^^^^^^^^

=========  =====  ===================  ======================================================
Bits       Width  Field                Meaning
=========  =====  ===================  ======================================================
13:0       14     ``head``             Flow identifier of the first entry of the chain
14         1      ``ingress_valid``    Ingress lookups walk the chain
15         1      ``egress_valid``     Egress lookups walk the chain
=========  =====  ===================  ======================================================

A chain can hold entries of both directions. The valid bit of a direction must
be set while the chain holds an entry of that direction. It may also be set
when the chain holds none, which only makes those misses slower. The word is
written as zero at initialization, so every bucket starts empty.

Entry word
^^^^^^^^^^

=========  =====  ==================  ======================================================
Bits       Width  Field               Meaning
=========  =====  ==================  ======================================================
296:0      297    ``key``             ``mzp_flow_key_t``: ``v6`` in 0, ``dst_l4`` in 16:1, ``src_l4`` in 32:17, ``proto`` in 40:33, ``dst_addr`` in 168:41, ``src_addr`` in 296:169
297        1      ``egress``          Direction of the flow
324:298    27     ``action``          ``mzp_action_t``: ``arg`` in 313:298, ``kind`` in 316:314, ``cls`` in 319:317, ``cls_valid`` in 320, ``prio`` in 324:321
338:325    14     ``next``            Flow identifier of the next entry of the chain
339        1      ``next_valid``      The chain goes on at ``next``
=========  =====  ==================  ======================================================

The key must be written exactly as resolution sends it, with an IPv4 address in
bits 127:96 of its field and zeros below, and zero ports where the parser takes
none. A lookup matches an entry only when all 297 key bits and the direction
are equal.

A ``head`` or ``next`` that is not below ``CFG.num_flows`` ends the walk with
``err`` when the walk would follow it. Both fields are 14 bits wide in every
build, so such a pointer can be written in any build with fewer than 16,384
flows, the default build included.

Counter word
^^^^^^^^^^^^

=========  =====  ==============  ========================================================
Bits       Width  Field           Meaning
=========  =====  ==============  ========================================================
63:0       64     ``packets``     Hits on the flow
127:64     64     ``bytes``       Sum of the ``len`` of those hits
=========  =====  ==============  ========================================================

Both counters wrap. A window read returns the pair as it stood at one moment,
also under traffic, and a window write sets both. Reads and writes take their
place in the order of the counter updates, so a write is never lost to an
update that was in progress, and an update is never lost to a read.

Placing entries
~~~~~~~~~~~~~~~

Software chooses the flow identifier, and with it the bank, of every entry.
Consecutive entries of a chain must be placed in different banks (flow
identifiers that differ modulo 4), which spreads the walks of long chains over
the banks. If you break this rule, every lookup is still answered correctly,
but walks through those entries compete for one bank and the throughput below
is no longer guaranteed.

Updating the table
~~~~~~~~~~~~~~~~~~

A window write replaces one word at once, and every lookup reads each word of
its walk once, so a lookup under an update sees the old or the new word and
never a mix. Build every update from complete words in this order:

* To insert a flow, write its complete entry into a free flow identifier, with
  ``next`` pointing to the current head of the bucket, and then link it with
  one write of the bucket word that names it as the head and sets the valid bit
  of its direction.
* To delete a flow at the head of a chain, write the bucket word with the next
  entry as its head. To delete a flow further down, write the entry ahead of it
  with the deleted entry's ``next``. Either way one write unlinks it. After that
  you can clear a valid bit that no entry needs any more, with a second bucket
  write.
* Before you reuse a deleted entry, or clear or reuse its counters, pulse
  ``tbl_barrier_req`` and wait for ``tbl_barrier_done``. Walks that started
  before the unlink may still read the entry, and their hits may still be
  counted.

``tbl_barrier_done`` pulses once every lookup accepted before or in the cycle
of ``tbl_barrier_req`` has been answered into the output buffer and the counter
update of each of its hits has been made. With no lookups in flight and no
counter update pending, it pulses in the cycle after the request. A second
``tbl_barrier_req`` before ``tbl_barrier_done`` is merged into the first, and
``tbl_barrier_done`` then covers both.

The unit takes one window access at a time and holds ``tbl_req_ready`` low
from the acceptance of an access until its answer. An access waits for a cycle
in which lookups leave its memory idle. After seven cycles of waiting it takes
the memory's next cycle, in which a new lookup is not accepted (bucket words),
no walk is given the bank (entries) or no hit enters the counter pipeline
(counters). Every access is therefore answered at most 12 cycles after it was
presented, when no earlier access was open: 11 cycles for a bucket or entry
word, 12 for a counter word. With no lookups in flight, a bucket or entry
access is answered 4 cycles after it was presented, and a counter access 5
cycles after. A write answers with ``err`` low. A read answers
with the corrected word, or with ``err`` set and zero data if the word is
uncorrectable. Window accesses to an address past the end of a table, and to
identifiers without a table, are answered with ``err`` and change nothing.

Errors
~~~~~~

Every word is read through a SECDED decoder. A correctable error is corrected
before the word is used, so the lookup is neither delayed nor changed, and the
error shows only on ``ram_err``. An uncorrectable bucket or entry word is never
followed. The lookup is answered with ``err`` and counted in
``EXCEPTION_COUNT``. A hit whose counter word is uncorrectable is answered
normally, but its counts are not added and the word is left as it is, so that
the next window read of it fails. It is counted in ``COUNTER_ERROR_COUNT``. A
window write of the counter word repairs it.

Throughput and latency
~~~~~~~~~~~~~~~~~~~~~~

With the unit idle, a lookup whose bucket is empty in its direction is answered
5 cycles after it was accepted, and a lookup that ends on the entry at chain
position ``p`` (by a hit, a miss or the walk limit) is answered ``4p + 5``
cycles after it was accepted. The rate test checks these latencies. With
``rsp_ready`` held high, one lookup can be accepted and one answered in every
cycle.

The testbench (``make test T=exact_rate``) measured these rates with a table
of chains of exactly four entries, each entry in a different bank, and lookups
offered back to back. The rate is taken over the accepted lookups after the
first 32. With the window busy, entries were rewritten with their own contents
back to back, and every access was answered within 11 cycles. Each figure is
the lowest of seeds 1 and 2 in both simulators.

==============================================  ==========  ================
Traffic                                          Target      Measured
==============================================  ==========  ================
Hits at chain position 1                         0.5         1.000 per cycle
Hits at chain position 2                         0.5         0.999 per cycle
Hits at chain position 3                         0.5         0.831 per cycle
Hits at chain position 4                         0.5         0.665 per cycle
Hits at chain position 4, window writing         0.5         0.665 per cycle
==============================================  ==========  ================

Synthesis of the unit alone at the default build (``make synth-unit-exact``)
meets 80 MHz at the slow corner with 0.17 ns to spare, by its estimate of the
layout. The unit has not been placed and routed.

Requests that meet
~~~~~~~~~~~~~~~~~~

==========================================================  ==========================================================
Meeting                                                     Outcome
==========================================================  ==========================================================
Window write and a lookup reading the same word             The lookup reads the old or the new word, never a mix
Window access and lookups on the same memory                The lookups go first unless the access has waited seven cycles
Several hits on one flow in consecutive cycles              Every hit is counted
Window access to a counter and hits on the same flow        Both take effect, in the order they enter the counter pipeline
Barrier request and a lookup accepted in the same cycle     The barrier waits for that lookup too
Several walks finishing in one cycle                        They are answered round robin, one per cycle
==========================================================  ==========================================================

Registers
~~~~~~~~~

=======  =========================  ======  ==================================================================
Offset   Register                   Access  Meaning
=======  =========================  ======  ==================================================================
0x000    ``LOOKUP_COUNT``           RO      Lookups answered
0x004    ``HIT_COUNT``              RO      Lookups answered with ``hit``
0x008    ``MISS_COUNT``             RO      Lookups answered with neither ``hit`` nor ``err``, walk-limit misses included
0x00C    ``WALK_LIMIT_COUNT``       RO      Misses given after 16 entries because the chain went on
0x010    ``EXCEPTION_COUNT``        RO      Lookups answered with ``err``
0x014    ``COUNTER_ERROR_COUNT``    RO      Hits not counted because their counter word was uncorrectable
0x018    ``STATUS``                 RO      Bit 0 ``INIT_DONE``, bits 5:1 lookups in flight (0 to 16)
=======  =========================  ======  ==================================================================

The counters are 32 bits and wrap. A lookup is counted when its answer enters
the output buffer. Writes to these registers are ignored, and any other offset
in the block answers with an error.
