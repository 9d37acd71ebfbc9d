Fabric scheduler
================

The fabric scheduler (``mzp_fabsched``) picks the VOQs whose packets go into
the fabric. It learns which VOQs hold packets from the queue manager's fabric
events, dequeues through the fabric dequeue port of the queue manager, and
sends each descriptor to the fabric stream of output segmentation, one VOQ
burst at a time. Pacing, the report exchange and the rate allocator are not
built yet.

VOQ selection
-------------

A VOQ is eligible when it is believed to hold a packet, its destination has
credit (``dst_credit_ok[voq / 8]``) and it is not parked (``voq_parked``).
The scheduler picks the next eligible VOQ after the one it served last,
wrapping after the last VOQ, and serves it for one burst. The selector also
takes an eligibility mask, which a pacer will drive. In this release every
bit of the mask is set.

A burst has a budget of ``BURST_BYTES``. Its first packet is always sent,
whatever its length. Every response of the burst tells whether the VOQ's
next packet joins the burst. It joins when all of these hold in the cycle in
which the response arrives:

* the response had ``next_valid`` set,
* the new head (``next_len``) fits in what is left of the budget,
* the destination still has credit, and the VOQ is neither parked nor masked,
* the command FIFO has room for every response still to come.

So a burst of more than one packet never holds more than ``BURST_BYTES``
bytes (datagram lengths). The command of the last packet of a burst has
``burst_last`` set.

Up to two dequeues of the burst are in flight. Once the head that joined the
burst has been dequeued, and some budget is left after it, the scheduler
dequeues the packet behind it before its length is known. This speculative
dequeue is made under the same credit, parking and room conditions, and is
never cancelled. When the response ahead of it lets its packet join the
burst, the next speculative dequeue follows in the same cycle. Otherwise the
burst ends there, and the speculative packet is sent on its own as a burst of
one packet with ``burst_last`` set. It is the VOQ's next packet in queue
order, so every dequeued packet is sent exactly once and in order. A VOQ
therefore gets at most ``BURST_BYTES`` plus one packet in one turn.

No speculative dequeue is made before the first response of a burst, so a
VOQ that holds one packet costs one dequeue. A speculative dequeue that finds
the queue empty returns ``err`` and produces no command. The next VOQ's burst
starts once the last response of the previous one is in and the command
FIFO has drained.

Parked VOQs
-----------

When a VOQ is parked and its destination has credit, the scheduler sends a
command with ``resume`` and ``burst_last`` set, ``qid`` naming the VOQ and a
zero descriptor. A resume is sent only between bursts, when no dequeue is in
flight and the command FIFO is empty or its first command waits for a parked
VOQ, so a resume never splits a running burst. After a resume has been
accepted, the same VOQ is not resumed again until its ``voq_parked`` falls,
or for 63 cycles at most.

Output segmentation clears ``voq_parked`` at the earliest four cycles after
it accepts a resume, and later while the VOQ's dropped jobs leave its
formatter or the resumed packet waits for room among its destination's
speculative packets. It takes no command while it resumes a VOQ. A VOQ
that is still parked after the 63 cycles can therefore be resumed a
second time. That resume waits at output segmentation until the first one
is done and is then ignored, unless the resumed packet has parked again.
It is counted in ``RESUMES`` either way.

``dst_credit_ok`` tells that the destination holds a credit, not that a
credit is free. Credits that planned cells will need are still held, so a
destination can show credit while every one of its credits is spoken for,
and the scheduler keeps sending its packets. Such a packet is speculative
in output segmentation and can park on its first cell.

A packet command for a parked VOQ is held in the command FIFO until the VOQ
is no longer parked. Only the command that was already offered when the VOQ
parked reaches output segmentation, which keeps it as the parked packet's
follower. A burst stops at the first response that finds its VOQ parked.

Queue state
-----------

The scheduler keeps one bit per VOQ. An event sets it to ``nonempty``, and a
dequeue response sets it to ``next_valid``. When both arrive in one cycle,
the response is applied last. The head lengths in events are not used.

Ports
-----

Besides the common signals, the unit has these ports. ``ram_err`` has one
entry, which is always zero, and ``init_done`` is always high, because the
unit has no RAMs yet.

=======================  =========  ======================  =======================================================
Port                     Direction  Payload                 Rule
=======================  =========  ======================  =======================================================
``evt_*``                in         ``mzp_qevent_t``        valid/ready, from the queue manager's ``fab_evt``
``deq_*``                out        ``mzp_deq_req_t``       valid/ready, to the queue manager's ``fab_deq``
``rsp_valid``, ``rsp``   in         ``mzp_deq_rsp_t``       From ``fab_rsp``, in request order, no ready
``cmd_*``                out        ``mzp_seg_cmd_t``       valid/ready, to the fabric stream (``fab_cmd``)
``dst_credit_ok``        in         one bit per port        From output segmentation
``voq_parked``           in         one bit per VOQ         From output segmentation
=======================  =========  ======================  =======================================================

Every input ready is low and no dequeue is sent while ``run`` is low. A
packet command carries the response's ``desc`` and ``qid``. A response with
``err`` set produces no command. Within a burst its ``next_valid`` and
``next_len`` still decide whether the next packet joins, because the queue
manager returns them with an uncorrectable descriptor word. When such a
response ends the burst, the command before it has ``burst_last`` clear,
and output segmentation closes the cell when the next command arrives. A
packet of a speculative dequeue that is still in flight then also joins
that cell, and the budget does not bound it.

Throughput
----------

With the queue manager answering in four cycles and two dequeues in flight,
a burst sends two packets every five cycles. The fabric target at 65-byte
packets is one packet every 4.16 cycles. The unit testbench measured:

=====================================================================  =================
Case                                                                   Cycles per packet
=====================================================================  =================
One VOQ of 65-byte packets, every dequeue slot                         2.61
One VOQ of 65-byte packets, half of the dequeue slots at random        3.35
Every VOQ backlogged with 64 to 1,500 bytes, ``BURST_BYTES`` of 4,096  3.58
=====================================================================  =================

Bursts of different VOQs do not overlap, so each burst costs a few cycles of
turnaround, which these figures include.

Registers
---------

================  ======  ======  ==================================================
Register          Offset  Access  Meaning
================  ======  ======  ==================================================
``BURST_BYTES``   0x000   RW      Byte budget of a burst (bits 15:0), reset 4,096
``BURSTS``        0x010   RO      Packet commands with ``burst_last`` set
``PKTS``          0x014   RO      Packets sent to the fabric stream
``BYTES``         0x018   RO      Bytes of those packets (datagram lengths)
``RESUMES``       0x01C   RO      Resume commands accepted by output segmentation
``EMPTY_DEQS``    0x020   RO      Dequeue responses with ``err`` set, speculative ones included
================  ======  ======  ==================================================

Counters are 32 bits and wrap. A register access is answered one cycle after
the request, and an offset that no register decodes completes with ``err``.
A new ``BURST_BYTES`` applies from the next burst.

Requests that meet
------------------

======================================================  ==============================================================
Meeting                                                 Outcome
======================================================  ==============================================================
A resume and a new burst can both start                 The resume is loaded first, and the burst's dequeue is sent in the same cycle.
A VOQ parks while its burst runs                        The burst ends at the next response, with ``burst_last``. A speculative packet in flight is sent after it as a burst of one and waits in the command FIFO while the VOQ is parked.
Credit of the destination drops during a burst          The burst ends at the next response, with ``burst_last``. A speculative packet in flight is sent after it as a burst of one.
A speculative packet does not fit the budget            It is sent as a burst of one packet, right after the burst.
The queue gets a packet after ``next_valid`` was clear  A speculative dequeue still in flight returns it, and it is sent as a burst of one packet.
======================================================  ==============================================================

Verification
------------

The testbench in ``dv/fabsched`` holds a model of the queue manager, as for
the line scheduler, and a model of output segmentation. The model flips
destination credits and parks a VOQ after some of its commands, whether or
not its destination shows credit, and after any command whose destination
has no credit. After a resume it takes no command and clears the parked
flag four cycles later, or in one resume of four 5 to 44 cycles later. One
resume in ten leaves the VOQ parked again.

The testbench checks every command against the dequeued packet, every burst
against ``BURST_BYTES``, that ``burst_last`` closes each burst before
another VOQ is served, and that every dequeued packet is sent once and in
queue order. It also checks that no dequeue is sent for a VOQ without
credit or while it is parked, that every resume names a VOQ that was parked
when the resume was offered, that a parked VOQ whose destination has had
credit for 400 cycles has been resumed, and that a parked VOQ gets at most
its one follower. The random test reports the resumes that came after the
VOQ had been cleared.

============  =================================================================
Test          What it covers
============  =================================================================
random        Random traffic, credits, parking and backpressure, random ``BURST_BYTES``, counters
burst         Every VOQ backlogged with credit, burst sizes at 4,096 and 9,000 bytes, cycles per packet against 4.16, no empty dequeue while backlogged
reset         Reset in mid-traffic, a register read in the first cycle after reset, restart
rate          One VOQ of 65-byte packets against one packet every 4.16 cycles, with every dequeue slot and with half of them
============  =================================================================

Every test runs at the default build in both simulators.
