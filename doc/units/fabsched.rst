Fabric scheduler
----------------

The fabric scheduler (``mzp_fabsched``) picks the VOQs whose packets go into
the fabric. It learns which VOQs hold packets from the queue manager's fabric
events, dequeues through the fabric dequeue port of the queue manager, and
sends each descriptor to the fabric stream of output segmentation, one VOQ
burst at a time. Pacing, the report exchange and the rate allocator are not
built yet.

VOQ selection
~~~~~~~~~~~~~

A VOQ is eligible when it is believed to hold a packet, its destination has
credit (``dst_credit_ok[voq / 8]``), it is not parked (``voq_parked``) and it
has no held packets (see Parked VOQs).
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

Up to three dequeues of the burst are in flight. Once the head that joined
the burst has been dequeued, and some budget is left after it, the scheduler
dequeues the two packets behind it before their lengths are known, one per
cycle. These speculative dequeues are made under the same credit, parking
and room conditions, and are never cancelled. When a response lets the
packet behind it join the burst, the next speculative dequeue follows in the
same cycle. Otherwise the burst ends there, and each speculative packet
still in flight is sent on its own as a burst of one packet with
``burst_last`` set. They are the VOQ's next packets in queue order, so every
dequeued packet is sent exactly once and in order. A VOQ therefore gets at
most ``BURST_BYTES`` plus two packets in one turn.

No speculative dequeue is made before the first response of a burst, so a
VOQ that holds one packet costs one dequeue. A speculative dequeue that finds
the queue empty returns ``err`` and produces no command. A VOQ that holds two
packets therefore costs two empty dequeues. The next VOQ's burst
starts once the last response of the previous one is in and the command
FIFO has drained.

Parked VOQs
~~~~~~~~~~~

When a VOQ is parked and its destination has credit, the scheduler sends a
command with ``resume`` and ``burst_last`` set, ``qid`` naming the VOQ and a
zero descriptor. A resume is sent only between bursts, when no dequeue is in
flight, no held packets are being sent and the command FIFO is empty or its
first command waits for a parked VOQ, so a resume never splits a running
burst. After a resume has been accepted, the same VOQ is not resumed again
until its ``voq_parked`` falls, or for 63 cycles at most.

Output segmentation raises ``voq_parked[v]`` in the cycle after the park and
takes no command while it resumes a VOQ. It lowers the flag in the cycle after
the resumed packet and its followers have been planned. That is four cycles
after it accepts the resume at the earliest, one more for each follower, and
later while the VOQ's dropped jobs leave its formatter or a resumed packet
waits for room among its destination's speculative packets. The flag stays
high when a resumed packet parks again. A VOQ that is still parked after the
63 cycles can therefore be resumed a second time. That resume waits at output
segmentation until the first one is done and is then ignored, unless the
resumed packet has parked again. It is counted in ``RESUMES`` either way.

``dst_credit_ok`` tells that the destination holds a credit, not that a
credit is free. Credits that planned cells will need are still held, so a
destination can show credit while every one of its credits is spoken for,
and the scheduler keeps sending its packets. Such a packet is speculative
in output segmentation and can park on its first cell.

The scheduler never loads a packet command for a VOQ whose ``voq_parked`` is
high. The one packet command that can reach output segmentation for a parked
VOQ is therefore the one that is valid on ``cmd`` in the first cycle in which
``voq_parked`` is high, and output segmentation keeps it as the parked
packet's follower. A burst stops at the first response that finds its VOQ
parked.

Held packets
^^^^^^^^^^^^

A packet command of a parked VOQ does not wait in the command FIFO, where it
would stop every other VOQ. When the FIFO's first command is for a parked
VOQ, or for a VOQ that already has held packets, the scheduler moves it into
that VOQ's hold in the same cycle. Each VOQ holds up to four commands, which
is all that the FIFO and the dequeues in flight can carry. The holds of all
VOQs share one two-port RAM with SECDED (``RAM_ID_BASE``), addressed by VOQ
and slot.

A VOQ with held packets is not served by a new burst. Once it is no longer
parked and its destination has credit, the scheduler sends its held packets
in queue order between bursts, back to back, before any other burst or
resume. Each one is read from the RAM into a staging register and sent from
there. If the VOQ parks again, the staged command is given up and stays in
the hold, and the remaining packets wait for the next resume. A held word
that reads back with an uncorrectable error is dropped. Its packet is lost
and its chunks stay allocated, and the error is reported on ``ram_err``.

Closing a burst
^^^^^^^^^^^^^^^

A burst normally ends with ``burst_last`` on its last command, which lets
output segmentation close the last cell. When a response with ``err`` ends
the burst, the command before it has already gone out with ``burst_last``
clear. If a speculative packet is still in flight, it follows as a burst of
one packet with ``burst_last`` set and joins the open cell, and the budget
does not bound it. A second one follows as a burst of one of its own.
Otherwise the scheduler sends a close once the burst is
over and the command FIFO is empty: a resume command naming the VOQ. Output
segmentation closes the open cell for it and ignores the resume, because the
VOQ is not parked. No close is sent for a VOQ that has parked, because a
park gives up its open cell, nor while the VOQ still has held packets, the
last of which carries ``burst_last``. The queue manager can answer with
``err`` and ``next_valid`` clear for an uncorrectable descriptor or after a
flush of the queue.

Queue state
~~~~~~~~~~~

The scheduler keeps one bit per VOQ. An event sets it to ``nonempty``, and a
dequeue response sets it to ``next_valid``. When both arrive in one cycle,
the response is applied last. The head lengths in events are not used.

Ports
~~~~~

Besides the common signals, the unit has these ports. ``ram_err`` has one
entry, for the RAM of held packets, and ``init_done`` follows that RAM's
initialization.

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
manager returns them with an uncorrectable descriptor word. A burst that such
a response ends is closed as Closing a burst describes.

Throughput
~~~~~~~~~~

The queue manager answers a dequeue in five cycles, and a response lets the
next dequeue go out in the following cycle. With three dequeues in flight, a
burst therefore sends three packets every six cycles. The fabric needs one
packet every 4.16 cycles at 65 bytes and one every 4.096 cycles at 64 bytes.
The unit testbench measured:

=====================================================================  =================
Case                                                                   Cycles per packet
=====================================================================  =================
One VOQ of 65-byte packets, every dequeue slot                         2.15
One VOQ of 65-byte packets, half of the dequeue slots at random        2.83 to 2.85
Every VOQ backlogged with 64 to 1,500 bytes, ``BURST_BYTES`` of 4,096  3.46 to 3.49
=====================================================================  =================

Bursts of different VOQs do not overlap, so each burst costs a few cycles of
turnaround, which these figures include.

Registers
~~~~~~~~~

================  ======  ======  ==================================================
Register          Offset  Access  Meaning
================  ======  ======  ==================================================
``BURST_BYTES``   0x000   RW      Byte budget of a burst (bits 15:0), reset 4,096
``BURSTS``        0x010   RO      Packet commands with ``burst_last`` set
``PKTS``          0x014   RO      Packets sent to the fabric stream
``BYTES``         0x018   RO      Bytes of those packets (datagram lengths)
``RESUMES``       0x01C   RO      Resume commands accepted by output segmentation, closes included
``EMPTY_DEQS``    0x020   RO      Dequeue responses with ``err`` set, speculative ones included
================  ======  ======  ==================================================

Counters are 32 bits and wrap. A register access is answered one cycle after
the request, and an offset that no register decodes completes with ``err``.
A new ``BURST_BYTES`` applies from the next burst.

Requests that meet
~~~~~~~~~~~~~~~~~~

======================================================  ==============================================================
Meeting                                                 Outcome
======================================================  ==============================================================
A resume and a new burst can both start                 The resume is loaded first, and the burst's dequeue is sent in the same cycle.
A VOQ parks while its burst runs                        The burst ends at the next response, with ``burst_last``. Speculative packets in flight are sent after it, each as a burst of one. Commands of the VOQ that reach the head of the command FIFO move to its hold.
Credit of the destination drops during a burst          The burst ends at the next response, with ``burst_last``. Speculative packets in flight are sent after it, each as a burst of one.
A speculative packet does not fit the budget            It is sent as a burst of one packet, right after the burst.
The queue gets a packet after ``next_valid`` was clear  A speculative dequeue still in flight returns it, and it is sent as a burst of one packet.
A burst ends with an ``err`` response                   A speculative packet in flight closes the cell. Otherwise a close follows once the FIFO is empty.
A close and a resume are both due                       The resume goes first and closes the cell, and no close is sent.
======================================================  ==============================================================

Verification
~~~~~~~~~~~~

The testbench in ``dv/fabsched`` holds a model of the queue manager, as for
the line scheduler, and a model of output segmentation. The queue model
answers every dequeue exactly five cycles after accepting it and presents
the events of a slot one cycle after that slot's response. The model flips
destination credits and parks a VOQ after some of its commands, whether or
not its destination shows credit, and after any command whose destination
has no credit. After a resume it takes no command and clears the parked
flag four cycles later, or in one resume of four 5 to 44 cycles later. One
resume in ten leaves the VOQ parked again.

The queue model flushes a queue now and then, which answers a dequeue with
``err`` and ``next_valid`` clear while the burst expects a packet.

The testbench checks every command against the dequeued packet, every burst
against ``BURST_BYTES``, that ``burst_last`` closes each burst before
another VOQ is served, and that every dequeued packet is sent once and in
the order of its VOQ. A burst that a park cuts may be left open while other
VOQs are served, and one that an ``err`` response cuts may be closed by any
later command. A burst must not stay open for 300 cycles once none of its
packets is left to send. The testbench also checks that no dequeue is sent
for a VOQ without credit or while it is parked, that every resume names a VOQ
that was parked when the resume was offered or closes a burst that an ``err``
response cut, that a parked VOQ whose destination has had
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
close         Bursts whose last dequeue is answered with ``err``, each of which must be followed by a close
hold          A VOQ parked without credit with its burst in flight, other VOQs served meanwhile, then resumed with its packets in order
============  =================================================================

The output segmentation testbench also runs the scheduler in front of the
fabric stream, with a queue model that answers dequeues after five cycles,
and checks every cell, release and counter as in its own tests. Port 3
starts with one credit in the first three cases, and the credits of its cells
are held back.

==================  ============================================================
Test                What it covers
==================  ============================================================
oseg_schedblock     VOQ (3,0) parks with packets behind it while 150 packets go to ports 4 and up. Every other VOQ must have drained when port 3 gets its credits back after 15,000 cycles.
oseg_schedrepark    VOQ (3,0) parks and gets one credit at a time, six times, so that the resumed packet parks again with its followers. The VOQ must park at least four times, and every packet must arrive once and in order.
oseg_schedspec      Packets of VOQs (3,0) and (3,1) park while a third speculative packet, on (3,2), waits at the stream's input. Traffic must drain after 3,000 cycles.
oseg_schedclose     Bursts of two packets whose second dequeue flushes the queue, the last with nothing after it. Its cell must be closed.
oseg_schedpark      The traffic of the park test with three credits per port, through the scheduler
==================  ============================================================

Every test runs at the default build in both simulators.
