Resolution
----------

The resolution unit (``mzp_resolve``) takes the header record of every
committed packet, parses its IP header, computes the flow hash, asks the route
lookup for ingress packets, and retires the packets strictly in arrival order.
For each packet it either writes the copy count to the buffer manager and
enqueues one descriptor to the queue manager, or releases the packet's chain.
It accepts one header record and retires one packet in every cycle.

Every accepted record gets a packet-order tag. Tags are handed out in order,
from 0 after reset, and wrap at ``CFG.reorder_depth`` (128). A tag is live from
dispatch until retirement, so at most 128 packets are in flight. The record's
fields wait in the reorder table at the tag's address, and each result that the
packet needs has its own present bit. The merge retires the oldest live tag
once its parsed record and every result it requested are present. Only the
route lookup is requested so far. Exact match and the general filter will add
requested and present bits of their own, and the merge will wait for them in
the same way.

Ports
~~~~~

Besides the common signals, the unit has these ports.

=======================  =========  ======================  =========================================================
Port                     Direction  Payload                 Rule
=======================  =========  ======================  =========================================================
``hdr_rec_*``            in         ``mzp_hdr_rec_t``       valid/ready, one record per cycle
``route_req_*``          out        ``mzp_route_req_t``     valid/ready, ingress packets only, in dispatch order
``route_rsp_*``          in         ``mzp_route_rsp_t``     valid/ready, in any order, matched by ``tag``
``count_wr_*``           out        ``mzp_count_wr_t``      valid/ready, one per enqueued packet, ``count`` is 1
``enq_*``                out        ``mzp_enq_t``           valid/ready, in packet order
``rel_*``                out        ``mzp_release_t``       valid/ready, dropped packets, ``direct`` set, source ``REL_RESOLVE``
``proc_credit_valid``    out        1                       A credit event for the line scheduler
``proc_credit_ready``    in         1                       The event is taken when both are high
``proc_credit_queue``    out        6                       Processor queue the credits belong to
``proc_credit_count``    out        4                       Window credits returned
=======================  =========  ======================  =========================================================

``hdr_rec_ready`` is low until ``run`` is high and both RAMs are initialized,
and also while 128 tags are live or the route request queue (four entries) is
full. ``route_rsp_ready`` is high whenever ``run`` is high and the RAMs are
initialized, so the unit never holds up the route lookup. A response must carry
the tag of an outstanding request of this unit, and only one response may come
for each request.

``ram_err`` has two entries, one per RAM identifier from ``RAM_ID_BASE``: the
reorder records (+0) and the route answers (+1). ``irq_evt`` is always zero.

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
address, protocol and the four port bytes, in that order.

Resolution
~~~~~~~~~~

A packet's kind follows from the IH. Line packets are ingress and fabric
packets are egress. A processor packet (``src`` 2, or the unused value 3) is
ingress for ``cmd`` 0, egress for ``cmd`` 1, direct for ``cmd`` 2 and credit
only for ``cmd`` 3. The route lookup is requested for ingress packets only,
with the destination address in ``addr[127:96]`` for IPv4 and ``addr`` for
IPv6.

====================================================  =============================================  ==========================
Case                                                  Queue                                          Counter
====================================================  =============================================  ==========================
Ingress, route answer with ``err``                    Processor queue 0 or drop                      ``PROC_EXCEPTION_COUNT`` or ``DROP_EXCEPTION_COUNT``, by ``EXCEPTION_ACTION``
Ingress, no ``hit``                                   Processor queue 0 or drop                      ``PROC_NOROUTE_COUNT`` or ``DROP_NOROUTE_COUNT``, by ``NOROUTE_ACTION``
Ingress, ``hit``, action forward (0)                  VOQ ``out_port * 8 + cls``                     ``VOQ_COUNT``
Ingress, ``hit``, action processor (2)                Processor queue 0                              ``PROC_ROUTE_COUNT``
Ingress, ``hit``, action drop (1) or 3                Drop                                           ``DROP_ROUTE_COUNT``
Egress                                                Best effort ``out_if * 4 + flow_hash[1:0]``    ``BE_COUNT``
Direct                                                The IH's ``qid``                               ``DIRECT_COUNT``
Credit only                                           Drop                                           ``DROP_CMD_COUNT``
====================================================  =============================================  ==========================

The descriptor of an enqueued packet carries ``head``, ``len`` (the IH's
length) and ``nchunks`` from the record, the flow hash, ``flow_id`` 0, and:

* For ingress packets, ``out_port`` and ``out_if`` of the route result when the
  route hit, otherwise those of the IH. The class is the route's ``cls`` when
  the route hit with ``cls_valid`` set, and otherwise ``CLASS_MAP`` of the DSCP.
* For egress packets, ``out_port``, ``out_if`` and ``cls`` of the IH.
* For direct packets, the fields that the queue implies come from ``qid``,
  because the schedulers and output segmentation send a packet where its
  queue points. A VOQ gives ``out_port`` and ``cls`` (index
  ``out_port * 8 + cls``), and a best-effort queue gives ``out_if`` (index
  ``out_if * 4 + n``). The other fields come from the IH, and a packet for a
  processor or flow queue keeps all three from the IH.
* ``flags.cpu`` when the queue is a processor queue, and ``flags.exc`` when the
  packet goes to processor queue 0 because its lookup failed. The other flags
  are zero.

``NOROUTE_ACTION``, ``EXCEPTION_ACTION`` and ``CLASS_MAP`` are read when the
packet is retired. Change them only while no packet is in flight
(``STATUS.LIVE_TAGS`` is zero) if every packet must see the new values.

A processor packet whose ``credit_count`` is not zero also sends one credit
event with ``credit_queue`` and ``credit_count``, whatever its ``cmd``. Line and
fabric packets never send credit events. ``CREDIT_COUNT`` counts the events.

Output order
~~~~~~~~~~~~

For an enqueued packet the unit first presents the count write. The
enqueue is presented only in a cycle after the count write was accepted.
Count writes, enqueues, releases and credit events each keep the packet order
among themselves. There is no order between the four ports. A dropped packet
is released with ``direct`` set, its head chunk and its chunk count, and
nothing else is sent for it.

Errors
~~~~~~

Both RAMs carry SECDED. A corrected word is invisible apart from its report on
``ram_err``. An uncorrectable route answer turns the packet's lookup into an
exception, exactly as an answer with ``err`` does. An uncorrectable reorder
record loses the packet: nothing is enqueued or released and no credit event
is sent, because no field of the record can be trusted. Its chunks are leaked
until the next reset, and ``RECORD_ERR_COUNT`` counts it.

Registers
~~~~~~~~~

The registers are listed in ``doc/regs/resolve.csv`` and in the register
reference. ``CLASS_MAPm`` holds the classes of DSCP ``8m`` to ``8m + 7`` in
4-bit fields, the class of DSCP ``8m + k`` in bits ``4k + 2 : 4k``. After reset
the class of DSCP ``d`` is ``d >> 3`` and both actions drop. The counters are
32 bits and wrap. An address of the block that no register decodes is answered
with ``err``, and writes to read-only registers are ignored.

Reset
~~~~~

A reset abandons every packet in flight in the unit. Live tags, results and
queued outputs are cleared, the registers return to their reset values, and
tags start again from 0. Route answers that arrive for tags of the old run
must be discarded outside the unit, for example by resetting the route lookup
with it. The register bus answers from the first cycle after reset.

Throughput
~~~~~~~~~~

With no back-pressure the unit accepts a record and presents an enqueue in
every cycle, as long as route answers come back within about 100 cycles.
The sustained test measured 1.000 records accepted and 0.999 enqueues per
cycle (the window's last packets were still in flight) with lookup latencies of
1 to 60 cycles.

A record is parsed and hashed in ten cycles. The route request leaves from a
four-entry queue in the cycle after dispatch at the earliest. A packet whose
results are all present is retired, read from both RAMs, resolved, and pushed
into its output queue within four cycles. The count write can then be accepted
in the next cycle, and the enqueue one cycle later.

Verification
~~~~~~~~~~~~

The testbench in ``dv/resolve`` drives header records, answers route lookups
from a linear longest-prefix match over a random table with random latency,
out-of-order answers and occasional ``err``, and applies random back-pressure
on every output. A reference model written from this document parses every
packet by walking its bytes, computes the hash with a table-driven CRC, and
predicts every count write, enqueue, release, credit event and counter.

============  ========================================================================
Test          What it covers
============  ========================================================================
random        Mixed line, fabric and processor traffic under all four action settings
ipv4          IPv4 options, first and later fragments, short packets, TCP, UDP, ICMP
ipv6          Extension chains up to the end of the window, fragments, short packets
egress        Egress queue selection and flow hash over many flows
proc          Processor commands 0 to 3 with credit events
actions       Misses and exceptions under each action setting
sustained     One record per cycle, measured at the input and at the enqueue port
reset         Reset in mid-traffic, a register read in the first cycle after reset
ecc           One- and two-bit errors in a held record and in a stored route answer
============  ========================================================================

Each test runs on seeds 1 and 2 in both simulators, except ``sustained``.
