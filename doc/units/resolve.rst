Resolution and replication
--------------------------

The resolution unit (``mzp_resolve``) takes the header record of every
committed packet, parses its IP header and computes the flow hash. It asks the
route lookup, the exact match and the general filter for the answers that the
packet needs, and retires the packets strictly in arrival order. For each
packet it resolves one action, adds a monitor copy where a filter asks for
one, expands a multicast group into its copies, writes the copy count to the
buffer manager and hands the copies to the queue manager one per cycle. A
packet without any copy has its chain released. The unit accepts one header
record and retires one packet in every cycle, and hands over one copy in every
cycle.

Every accepted record gets a packet-order tag. Tags are handed out in order,
from 0 after reset, and wrap at ``CFG.reorder_depth`` (128). A tag is live from
dispatch until retirement, so at most 128 packets are in flight. The record's
fields wait in the reorder table at the tag's address, and each answer that
the packet needs has its own present bit. The merge retires the oldest live
tag once its parsed record and every answer it requested are present.

=========================  ===========  ===========  ===========
Packet kind                Route        Exact match  Filter
=========================  ===========  ===========  ===========
Ingress                    asked        asked        asked
Egress                     not asked    asked        asked
Direct (``cmd`` 2)         not asked    not asked    not asked
Credit only (``cmd`` 3)    not asked    not asked    not asked
=========================  ===========  ===========  ===========

Ports
~~~~~

Besides the common signals and the table window, the unit has these ports.

=======================  =========  ======================  =========================================================
Port                     Direction  Payload                 Rule
=======================  =========  ======================  =========================================================
``tbl_barrier_req``      in         pulse                   Requests a barrier on the multicast tables
``tbl_barrier_done``     out        pulse                   Answers the oldest barrier request
``hdr_rec_*``            in         ``mzp_hdr_rec_t``       valid/ready, one record per cycle
``route_req_*``          out        ``mzp_route_req_t``     valid/ready, ingress packets, in dispatch order
``route_rsp_*``          in         ``mzp_route_rsp_t``     valid/ready, in any order, matched by ``tag``
``exact_req_*``          out        ``mzp_exact_req_t``     valid/ready, classified packets, in dispatch order
``exact_rsp_*``          in         ``mzp_exact_rsp_t``     valid/ready, in any order, matched by ``tag``
``gf_req_*``             out        ``mzp_gf_req_t``        valid/ready, classified packets, in dispatch order
``gf_rsp_*``             in         ``mzp_gf_rsp_t``        valid/ready, in any order, matched by ``tag``
``count_wr_*``           out        ``mzp_count_wr_t``      valid/ready, one per packet with copies, ``count`` 1 to 16
``enq_*``                out        ``mzp_enq_t``           valid/ready, one per copy, in packet order
``rel_*``                out        ``mzp_release_t``       valid/ready, packets without copies, ``direct`` set, source ``REL_RESOLVE``
``proc_credit_valid``    out        1                       A credit event for the line scheduler
``proc_credit_ready``    in         1                       The event is taken when both are high
``proc_credit_queue``    out        6                       Processor queue the credits belong to
``proc_credit_count``    out        4                       Window credits returned
=======================  =========  ======================  =========================================================

``hdr_rec_ready`` is low until ``run`` is high and every RAM is initialized,
and also while 128 tags are live, the route request queue (four entries) is
full, or the classifier request queue (twelve entries, counting the packets
still in the parser) is full. The three response readies are high whenever
``run`` is high and the RAMs are initialized, so the unit never holds up an
engine. A response must carry the tag of an outstanding request of this unit,
and only one response may come for each request.

A classified packet's requests leave from one queue entry. The entry goes to
the exact match and to the filter independently, and leaves the queue once
both have taken it. The request fields are:

=================  ==========================================================================
Field              Value
=================  ==========================================================================
``key``            Parsed addresses, protocol and ports (see `Parsing`_), ``v6`` for IPv6
``crc``            The whole CRC-32 of the flow hash
``egress``         Set for egress packets
``len``            The IH's length (exact match only)
``src``            The IH's source (filter only)
``in_port``        The IH's input port (filter only)
``in_if``          The IH's input interface (filter only)
``tag``            The packet-order tag
=================  ==========================================================================

``ram_err`` has four entries, one per RAM identifier from ``RAM_ID_BASE``
(``RAMID_RESOLVE_BASE``, 38):

==========  ===================================================  ============================
Identifier  RAMs                                                 Size
==========  ===================================================  ============================
+0          Reorder records                                      128 x 100 bits
+1          Route, exact match and filter answers                128 x 37, 43 and 57 bits
+2          Multicast group table                                ``num_mc_groups`` x 16 bits
+3          Copy lists, one block to a word                      ``2 * num_mc_groups`` x 384 bits
==========  ===================================================  ============================

The three answer RAMs share identifier +1. An injection command flips the
addressed word in all three. Their reports are merged into one entry, and when
two report in one cycle the route answer's report is kept, then the exact
match's. ``irq_evt`` is always zero.

Parsing
~~~~~~~

The parser reads the first 128 bytes of the datagram (``hdr``), and only the
bytes below both the datagram's length and byte 128. The IP version is the
upper nibble of byte 0. A value of 6 selects IPv6, and every other value is
parsed as IPv4, because reassembly has already dropped packets of other
versions.

======================  ============================================  ===========================================
Key                     IPv4                                          IPv6
======================  ============================================  ===========================================
Source address          Bytes 12 to 15                                Bytes 8 to 23
Destination address     Bytes 16 to 19                                Bytes 24 to 39
Protocol                Byte 9                                        Next header after the extension chain
DSCP                    Byte 1, bits 7:2                              Traffic class bits 7:2
Non-first fragment      Fragment offset (bytes 6 and 7) not zero      A fragment header with a non-zero offset
Upper-layer offset      ``IHL * 4``                                   End of the extension chain
======================  ============================================  ===========================================

IPv6 extension headers are followed while the next header is hop-by-hop
options (0), routing (43), fragment (44) or destination options (60), and the
whole first 8 bytes of that header lie inside the readable bytes. A fragment
header is 8 bytes long, and the others are ``(hdr_ext_len + 1) * 8``. The walk
stops at the first other next header value, which is the protocol, or at the
first extension header that does not fit, whose type is then the protocol. It
also stops after a fragment header with a non-zero offset, and the protocol is
that header's next header. Any other header, such as AH or ESP, counts as the
upper layer.

The ports are bytes 0 to 3 of the upper-layer header (source port first). They
are taken only when the protocol is TCP (6) or UDP (17), the packet is not a
non-first fragment, and all four bytes are readable. Otherwise both ports are
zero. ICMP and ICMPv6 have no ports.

The flow hash is computed for every packet as the interface specification says
(Flow hash). The key bytes are exactly the source address, destination
address, protocol and the four port bytes, in that order. The flow key of the
classifier requests holds the same fields, with an IPv4 address in bits
127:96.

Action resolution
~~~~~~~~~~~~~~~~~

A packet's kind follows from the IH. Line packets are ingress and fabric
packets are egress. A processor packet (``src`` 2, or the unused value 3) is
ingress for ``cmd`` 0, egress for ``cmd`` 1, direct for ``cmd`` 2 and credit
only for ``cmd`` 3. The route lookup is asked with the destination address in
``addr[127:96]`` for IPv4 and ``addr`` for IPv6.

A classified packet is an exception when any answer it requested has ``err``
set, when any of its answer words is uncorrectable, or when the chosen action
names a multicast group at or past ``CFG.num_mc_groups``. An exception goes to
processor queue 0 with ``flags.exc`` or is dropped, as ``EXCEPTION_ACTION``
says, and gets no monitor copy.

Otherwise the action is chosen from the exact match and the best exclusive
filter rule. An exact match hit wins when the filter has no exclusive hit or
when its ``prio`` is at least the filter action's ``prio``, so a tie goes to
the exact match. The filter action is used when only the filter hit, or when
its ``prio`` is higher. Without either hit the packet is forwarded.

=====================================  ===============================================  ======================
Chosen action (``kind``)               Queue                                            Counter
=====================================  ===============================================  ======================
Forward (0), or no hit, ingress        By the route, as in the table below              By the route
Forward (0), or no hit, egress         Best effort ``out_if * 4 + flow_hash[1:0]``      ``BE_COUNT``
Queue (1)                              ``arg`` (kind in bits 15:14, index in 13:0)      ``QUEUE_ACTION_COUNT``
Processor (2)                          Processor queue ``arg[5:0]``                     ``PROC_ACTION_COUNT``
Drop (3), and the unused values 5-7    Drop                                             Statistics 0x394
Multicast (4)                          The copies of group ``arg[9:0]``                 ``MCAST_COUNT``
=====================================  ===============================================  ======================

Forwarding by the route, for ingress packets:

====================================================  =============================================  ==========================
Case                                                  Queue                                          Counter
====================================================  =============================================  ==========================
No ``hit``                                            Processor queue 0 or drop                      ``PROC_NOROUTE_COUNT`` or statistics 0x390, by ``NOROUTE_ACTION``
``hit``, action forward (0)                           VOQ ``out_port * 8 + cls``                     ``VOQ_COUNT``
``hit``, action processor (2)                         Processor queue 0                              ``PROC_ROUTE_COUNT``
``hit``, action drop (1) or 3                         Drop                                           Statistics 0x391
====================================================  =============================================  ==========================

Direct packets go to the IH's ``qid`` (``DIRECT_COUNT``), and credit-only
packets are dropped (statistics 0x393).

Every copy of a packet starts from one descriptor. It carries ``head``,
``len`` (the IH's length) and ``nchunks`` from the record, the flow hash, and:

* ``flow_id``, the exact match's flow ID when it hit, otherwise 0.
* ``out_port`` and ``out_if`` of the route result when the route hit,
  otherwise those of the IH.
* The class. It is the chosen action's ``cls`` when the action has
  ``cls_valid`` set. Otherwise it is, for ingress packets, the route's ``cls``
  when the route hit with ``cls_valid`` set and ``CLASS_MAP`` of the DSCP in
  every other case, and for other packets the IH's ``cls``.

A copy for a queue that a queue action, a processor action, a monitor action
or a direct packet names takes the fields that its queue implies, because the
schedulers and output segmentation send a copy where its queue points. A VOQ
gives ``out_port`` and ``cls`` (index ``out_port * 8 + cls``), and a
best-effort queue gives ``out_if`` (index ``out_if * 4 + n``). An exception
carries ``flow_id`` 0, the IH's ``out_port`` and ``out_if``, and the class
from ``CLASS_MAP`` for ingress packets and the IH's ``cls`` for other packets.
Neither the route's nor the action's class applies.

Flags are zero except: ``cpu`` on every copy for a processor queue, ``exc`` on
an exception, ``rsv`` when the exact match won with a queue action that names
its own reserved-flow queue (kind 1, index ``flow_id``), ``mc`` on every copy
from a multicast list and ``mon`` on a monitor copy. Egress traffic therefore
goes to the flow's reserved-flow queue when the flow's exact match entry names
that queue, and to its best-effort queue otherwise.

Monitor copies
~~~~~~~~~~~~~~

When the filter reports a non-exclusive hit and the packet is not an
exception, the packet gets one monitor copy, whatever its own action. The
monitor action's queue (kind 1) or processor queue (kind 2) receives it, with
the monitor action's class when its ``cls_valid`` is set. A monitor action of
any other kind adds no copy. A dropped packet with a monitor copy is not
released, because the copy holds the chain. A packet has at most 16 copies in
all, so a monitor copy beside a full 16-copy list is left out and counted in
the statistics counter 0x398.

Multicast groups
~~~~~~~~~~~~~~~~

The group table holds ``CFG.num_mc_groups`` words (1,024 at the default
build). The copy lists are ``2 * CFG.num_mc_groups`` blocks of 16 copies, each
copy a ``mzp_mc_copy_t`` of a queue (bits 15:0) and an output interface (bits
23:16). A group word gives the number of copies (0 to 16) and the block that
holds them in its first entries. A block is one word of the list memory, so
its macros are 2,048 words deep at the default build and initialization takes
no longer than for the other units. The group's copies are made in list order.
For each copy the descriptor's ``out_if`` is the copy's, and a VOQ copy also
takes ``out_port`` and ``cls`` from its index. A group with no copies sends
nothing except a monitor copy.

Both tables sit on the table window:

================  ============  =======================================================================
Identifier        Words         Data
================  ============  =======================================================================
48 (groups)       Group number  Bits 15:0 block, bits 20:16 count
49 (lists)        Block number  Copy ``k`` of the block in bits ``24k + 23 : 24k``, for ``k`` from 0 to 15
================  ============  =======================================================================

A window write of a count above 16 or a block at or past the last block is
answered with ``err`` and changes nothing, and so is an access to an address
past the end of a table or to identifiers 50 to 55. A read answers with the
corrected word, and with ``err`` when the word is uncorrectable. Lookups have
priority, but every window access is carried out within eight cycles. The
response follows three cycles after the access.

Each packet reads its group word once, so it sees the old or the new list of
a group, never a mix. To replace a group's list, write the new list into a
free block and then write the group word with the new block and count. Before
you reuse the old block, pulse ``tbl_barrier_req`` and wait for
``tbl_barrier_done``. The barrier is answered once every packet that read the
group table before or in the cycle of the request has formed all of its
copies or queued its release. Their copies may still wait in the unit's
output queue, but none of them reads a list block again. With nothing in
flight the barrier is answered in the next cycle. Requests are answered in
order, and up to seven may wait.

Copies and counts
~~~~~~~~~~~~~~~~~

The copy count is the number of copies the packet gets: the copies of its
group list, or one copy for any other enqueued outcome, plus the monitor copy.
It is written to the buffer manager before the packet's first copy is
presented to the queue manager, in an earlier cycle. The copies follow one per
cycle in list order, with the monitor copy last. A packet without a copy is
released with ``direct`` set, its head chunk and its chunk count, and sends
no count write. Count writes, copies, releases and credit events each keep the
packet order among themselves. There is no order between the four ports.

The queue manager admits or discards each copy on its own, and releases a
discarded copy at once with ``direct`` clear. Output segmentation releases an
admitted copy after its last read. Each copy is therefore released exactly
once, and the buffer manager frees the chain on the release that takes the
count to 0. A 16-copy packet whose last copy is discarded is an example: its
count of 16 was taken before any copy reached the queue manager, the discard
and the 15 releases from segmentation each decrement it once, and whichever
of them comes last frees the chain.

A processor packet whose ``credit_count`` is not zero also sends one credit
event with ``credit_queue`` and ``credit_count``, whatever its ``cmd``. Line and
fabric packets never send credit events. ``CREDIT_COUNT`` counts the events.

``NOROUTE_ACTION``, ``EXCEPTION_ACTION`` and ``CLASS_MAP`` are read when the
packet is retired or, for an uncorrectable group word or list block, when its
list block has been read. Change them only while no packet is in flight
(``STATUS.LIVE_TAGS`` and ``STATUS.COPY_BUSY`` are zero) if every packet must
see the new values.

Errors
~~~~~~

Every RAM carries SECDED. A corrected word is invisible apart from its report
on ``ram_err``. An uncorrectable answer word turns the packet into an
exception, exactly as an answer with ``err`` does. An uncorrectable group word,
or an uncorrectable list block in a group with copies, also turns the packet
into an exception. No copy of it has been counted or handed over at that
point, because the list block is read before the count is written. Such
packets are counted in the statistics counter 0x396 or 0x397 as well as in
the exception counters. The word stays bad until the window rewrites it.

An uncorrectable reorder record loses the packet: nothing is enqueued or
released and no credit event is sent, because no field of the record can be
trusted. Its chunks are leaked until the next reset, and the statistics
counter 0x395 counts it.

Registers
~~~~~~~~~

The registers are listed in ``doc/regs/resolve.csv`` and in the register
reference. ``CLASS_MAPm`` holds the classes of DSCP ``8m`` to ``8m + 7`` in
4-bit fields, the class of DSCP ``8m + k`` in bits ``4k + 2 : 4k``. After reset
the class of DSCP ``d`` is ``d >> 3`` and both actions drop. Each packet has
exactly one outcome. The outcomes that deliver a packet (``VOQ_COUNT`` to
``PROC_EXCEPTION_COUNT``, ``QUEUE_ACTION_COUNT``, ``PROC_ACTION_COUNT`` and
``MCAST_COUNT``), the credit events and the monitor copies are counted in
32-bit registers that wrap. Every outcome is also sent on ``stat_outcome``, one
``mzp_stat_evt_t`` per ``OUT_*`` number, and the drops and errors
(``STATS_OUTCOMES`` of the package) are counted only by the statistics engine,
at the indices of the control block's counter map. The drops
(``DROP_OUTCOMES``) also carry the packet's ``len`` as their bytes. An address of the block that no register
decodes is answered with ``err``, and writes to read-only registers are
ignored.

Reset
~~~~~

A reset abandons every packet in flight in the unit. Live tags, answers, the
copy lists being read, queued copies and waiting barriers are cleared, the
registers return to their reset values, tags start again from 0, and
initialization writes every group word to zero (an empty group). Answers that
arrive for tags of the old run must be discarded outside the unit, for example
by resetting the engines with it. The register bus answers from the first
cycle after reset, and the window waits for initialization.

Throughput
~~~~~~~~~~

With no back-pressure the unit accepts a record and hands over a copy in every
cycle. Every classified packet needs both classifier answers, so the input
slows only when an answer comes back more than about 100 cycles after its
request.

=======================================================  =========================================  =================================
Measurement                                              Result                                     Make target
=======================================================  =========================================  =================================
Records accepted and copies enqueued, unicast traffic    1.000 and 0.999 per cycle                  ``make test T=resolve_sustained``
Copies enqueued from 16-copy groups                      1.000 per cycle                            ``make test T=resolve_copyrate``
Every packet monitored, offered at 0.49 per cycle        0.482 to 0.491 packets and 0.964 to        ``make test T=resolve_copyrate``
                                                         0.981 copies per cycle, input never held
=======================================================  =========================================  =================================

The monitored figures are those of the two simulators, whose random streams
differ, and both match the rate that the bench offered.

A record is parsed and hashed in ten cycles. The route request leaves from a
four-entry queue in the cycle after dispatch at the earliest, and the
classifier requests in the cycle after parsing. A packet whose answers are
all present is retired, read from the answer RAMs and resolved, and its group
word is read three cycles after retirement and arrives two cycles later. The
list block is read once, in the cycle after that at the earliest, and also
arrives two cycles after its read. The count write can then be accepted in the
next cycle, and the first copy is presented one cycle after that. The copies
follow from the stored block, one per cycle.

Verification
~~~~~~~~~~~~

The testbench in ``dv/resolve`` drives header records, answers route lookups
from a linear longest-prefix match over a random table, exact match lookups
from a dictionary of flows, and filter lookups from a linear scan of rules
over source prefixes, protocols, port ranges and direction. Every engine
answers with random latency and out of order, with occasional ``err``. The
bench writes the multicast tables through the window and applies random
back-pressure on every output. A reference model written from this document
parses every packet by walking its bytes, computes the hash with a
table-driven CRC, and predicts every count write, copy, release, credit event
and counter. While a group's list is being replaced, a packet may match the
old or the new list, and packets of one group never go back to an older list.

============  ==================================================================================
Test          What it covers
============  ==================================================================================
random        Mixed line, fabric and processor traffic under all four action settings
ipv4          IPv4 options, first and later fragments, short packets, TCP, UDP, ICMP
ipv6          Extension chains up to the end of the window, fragments, short packets
egress        Egress queue selection and flow hash over many flows
proc          Processor commands 0 to 3 with credit events
actions       Route misses and exceptions under each action setting
sustained     One record per cycle, measured at the input and at the enqueue port
reset         Reset in mid-traffic, a register read in the first cycle after reset
ecc           One- and two-bit errors in a held record and in stored answers
classify      Exact match against filter priorities with frequent ties, every action kind, engine errors
monitor       Monitor copies beside every outcome, and beside full 16-copy groups
mcast         Groups of 1 to 16 copies with back-pressure on every output
swap          Lists replaced under traffic, each freed block reused after its barrier
copyrate      One copy per cycle from 16-copy groups, and a monitored header path at 0.49 per cycle
mcecc         Uncorrectable group words and list blocks, a corrected group word, and the rewrite
window        Window reads and refused writes, a barrier with nothing in flight, queued barriers
reset_mcast   Reset with multicast and monitor copies in flight
============  ==================================================================================

Each test runs on seeds 1 and 2 in both simulators, except ``sustained`` and
``copyrate``, which run on seed 1.
