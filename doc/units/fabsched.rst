Fabric scheduler
----------------

The fabric scheduler (``mzp_fabsched``) picks the VOQs whose packets go into
the fabric. It learns which VOQs hold packets from the queue manager's fabric
events, dequeues through the fabric dequeue port of the queue manager, and
sends each descriptor to the fabric stream of output segmentation, one VOQ
burst at a time. It paces every VOQ at the rate that the VOQ's destination
allocated, exchanges control cells with the other ports, and, as an output,
allocates the rates of every VOQ in the switch that points to this port.

VOQ selection
~~~~~~~~~~~~~

A VOQ is eligible when it is believed to hold a packet, its destination has
credit (``dst_credit_ok[voq / 8]``), it is not parked (``voq_parked``), it
has no held packets (see Parked VOQs) and its pacer has tokens.
The scheduler picks the next eligible VOQ after the one it served last,
wrapping after the last VOQ, and serves it for one burst. A burst stops at
the next response once the VOQ's pacer has run out of tokens.

A burst has a budget of ``BURST_BYTES``. Its first packet is always sent,
whatever its length. Every response of the burst tells whether the VOQ's
next packet joins the burst. It joins when all of these hold in the cycle in
which the response arrives:

* the response had ``next_valid`` set,
* the new head (``next_len``) fits in what is left of the budget,
* the destination still has credit, and the VOQ is neither parked nor masked,
* the command FIFO has room for every response still to come,
* the dequeue port is free when no other dequeue of the burst is in flight.

The last condition fails only when the next burst's first dequeue (below) is
still waiting on the port, and the burst then ends there.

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
packets therefore costs two empty dequeues.

Two bursts can be in flight. While a burst runs, the scheduler picks the next
eligible VOQ (never the one being served) and sends that VOQ's first dequeue
in a cycle in which the running burst neither takes a response nor sends a
dequeue of its own. A burst that waits for its first response sends none, so
the next burst can start then. The next burst sends no other dequeue until it
becomes the running burst, which happens in the cycle after the running
burst has ended and taken its last response. Responses are told apart by
their queue. When the next burst's response arrives while the running burst
still takes responses, it waits in a register and is taken as the new
burst's first response in the cycle after the hand-over, so that commands,
pacing charges and counters see the bursts one after the other. The next
burst's dequeue counts against the command FIFO's room like the running
burst's. The first burst after an idle period starts only once the command
FIFO has drained.

No next burst is started while a resume or a VOQ's held packets wait to be
sent, because both go out only between bursts. The bursts in flight then end
and the scheduler becomes idle.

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

Pacing
~~~~~~

Each VOQ has a token bucket in units of 2^-16 cells. The buckets are
refreshed in turn, one per cycle, so each bucket gets ``NUM_VOQ`` times its
applied rate once every ``NUM_VOQ`` cycles. The tokens carried over are capped
at ``PACE_BURST`` cells before the refresh is added, so a VOQ whose round of
rate is larger than the cap still gets its whole rate, and a bucket holds at
most ``PACE_BURST`` cells plus one round. Every dequeue response charges
its bucket the 16-byte slots that the interface specification's Rate
exchange section gives for it. A tracker follows the open cell of the
burst being charged (its slot and whether it holds a start), so that a
packet pays the slots it skips to reach the next cell and a burst's last
packet, or an error response, pays the padding of the cell it closes. A VOQ has tokens while its
bucket is above zero, so one packet can take it below zero and the VOQ waits
until the refreshes have paid that back. Pacing applies while ``XCHG_CTRL``
bit 1 is set. With the bit clear, every VOQ has tokens and no packet is
charged, so a bucket stays between zero and its cap while pacing is off.

Rate exchange
~~~~~~~~~~~~~

The rules, the control cell's layout and the allocation formulas are those of
the Rate exchange section of the interface specification. Once ``XCHG_CTRL``
bit 0 is set, a period counter runs, and at the end of every 256 cycles the
unit does all of the following in one cycle:

* decides whether the set that the allocator finished replaces the held
  set, and if so takes it as the newest set with its bases and the report
  numbers of its snapshot,
* releases the set that the cells carry from then on when the release rule
  allows, leaving out the inputs that it counts at base,
* decides to which inputs the cells of the next period carry ``rates_valid``,
* until the first release after a reset, counts the boundaries and releases
  the set once every other port has reported ``zero`` or at the 16th
  boundary,
* counts the silent periods of every input and output, and applies fallback
  after four and zero after 16,
* takes the snapshot of the reports for the next allocation, with this
  port's own reservations and backlogs toward itself. An input counted at
  base enters with its highest base in place of its reservation, no backlog
  and a flag per port,
* marks one control cell due for every other port, and counts the cells that
  are still due as lost.

The held set is kept until a ready set replaces it by one of the
specification's rules, however long its echoes take. Nothing else ends it,
so a set whose echoes come back after many periods is still released. The
held set's age in periods is counted up to 255 and stops there.

A set gives valid rates to the inputs that are synced and that it does not
count at base, and to the deaf inputs that it counts at base, as they are at
the boundary of its first send. A flag per input keeps that with the held
set. At every boundary, the cells of the next period get ``rates_valid`` for
such an input when the output has had a report from it in the last four
periods and, while the input is deaf, the set counts it at base. Every cell
of the period keeps that decision, so a report that ends a pause brings the
held set's rates back at the next boundary. An output
counts an input at base after 24 silent periods, so the silence counters are
five bits wide.

The highest rates and bases rise only in the cycle after a boundary that
leaves the cells carrying a released set, whether released at that boundary
or held since its release. The held set's registers then hold that set. Every
input to which the cells carry ``rates_valid`` gets the higher of its highest
rate and its rate in the set, and the higher of its highest base and its base
in the set. At the release itself, every input that the set counts at base
gets its rate in the set as its highest rate, and the first release after a
reset sets the highest rate of every input to its rate in the set. The same
cycle writes the raised base into the snapshot of every input counted at
base, so the allocator, which reads the snapshot from the third cycle of its
pass on, counts it at the base that the raise left.

A counter per input holds the periods since the last boundary after which
the cells carried a released set to it with ``rates_valid``, from zero at the
reset up to 34. A report without an echo that arrives while the counter is at
34 marks the input deaf and sets its highest rate of every class to its
highest base. Any other report without an echo moves neither. A deaf input is
counted at base from the next snapshot on, as a silent one is, and a report
with an echo clears the flag.

A ready set is dropped, and the held set kept one more period, when its
number would equal that of the newest released set, or that of a set held for
128 periods or more that was still sent in one of the last 40 periods, the
held set included. When a set held that long is replaced, a
register keeps its number and a counter the periods since it was last sent,
up to 40. A set held 128 periods is replaced at most once in 40 periods, so
one register is enough.

This port's own VOQs toward itself need no cells. In the cycle after the
boundary they apply a released set as it is and otherwise the lower of the
old and new rate, and they never hold back a release.

While the exchange runs, ``ctrl_keep`` is high and output segmentation keeps
one credit of every destination for control cells, which data never takes.
Due cells are sent round robin among destinations that hold their kept
credit (``ctrl_credit_ok`` from output segmentation), one at a time on
``ctrl_tx``. Each cell is built when it is loaded, from the newest state, and
output segmentation takes it in the cycle it is offered, so a cell never holds
back the cells to other destinations. A destination whose kept credit went to
the previous control cell gets its next one once a credit is returned. Received cells go through a queue of two,
which the unit drains one per cycle except in the boundary cycle. A cell
whose source is this port or outside the build is ignored.

As an input, the unit keeps one flag per output that is set by a cell with
``released_valid`` clear and cleared by a cell with it set. The flag is sent
as ``zero`` in the next cells to that output. As an output, it keeps one flag
per input that a cell with ``zero`` sets while no set has been released since
the reset.

Report numbers
^^^^^^^^^^^^^^

As an output, the unit keeps the ``period`` of every input's newest report,
takes it into the snapshot at the boundary with the reservations, and keeps
the snapshot's numbers with the held set. A cell sends the held set's number
for its destination in ``report``. A flag per input, also taken into the
snapshot and kept with the held set, tells whether any report from that input
had arrived since the reset. ``report_valid`` is set when the cell has
``rates_valid`` set, the held set does not count the receiver at base, that
flag is set and the held set is younger than 64 periods by its age counter,
which never wraps. The flag keeps a set from acknowledging reservations that
the output never received, because after a reset a set can be valid to an
input whose first report reached the output only after the snapshot.

The base of a set for an input is its rate when the set is oversubscribed
and otherwise the lower of its rate and the reservation in the snapshot that
the set was computed from.

Acknowledged reservations
^^^^^^^^^^^^^^^^^^^^^^^^^

As an input, the unit keeps an acknowledged reservation per VOQ (16 bits)
and, per output, an 8-bit count of the periods since the latest write of a
reservation toward it, which stops at 255. The unit tells the exchange of
every write of ``RES_RATE`` and of table 60 in the cycle after it, when the
reservation register already holds the new value, one write per cycle (see
Table window). The write lowers the acknowledged reservation of its VOQ to
the new value when that is lower, and sets the count of its output to zero.

A received cell acknowledges when ``rates_valid`` and ``report_valid`` are
set and its ``report``, subtracted from this port's period number modulo 256,
is below the count of its sender. It sets the acknowledged reservations of
all eight classes toward the sender to the present ones. A cell that would
acknowledge in the cycle in which a write toward its sender is told does
not, because the count has not been cleared yet. The cell's own set already
takes its base with the acknowledged values. After a reset the acknowledged
reservations and the counts are zero, and no cell acknowledges until the
124th boundary of the running exchange, which the period counter marks in a
flag that stays set.

A cell's base for a VOQ is the lower of the set's rate and the acknowledged
reservation. A valid cell lowers the VOQ's base to it, a released set sets
it, and ``oversub`` is not used.

Kept sets
^^^^^^^^^

The rates and bases sent to each input in the last four sets are kept in
two two-port RAMs with SECDED (RAM identifiers 80 and 81), one word per set
and input holding the eight classes. Sets take the four slots in the order
in which they are sent, and registers per slot hold the set's number and
whether it has been released. The newest set stays in flip-flops, where the
cells take their rates, and is copied into its RAM slot one input per cycle
in the first cycles of the period after the boundary that made it newest.
That slot held the set that has just left the four, so nothing reads it
meanwhile.

Only a report with an echo starts a lookup. When a kept set has the echoed
number (the newest such set, after the period counter has wrapped), the
lookup takes the maximum of the input's words in the echoed set and in every
newer kept set that has been released, and lowers the highest rate and the
highest base of every class to it where it is lower. An echo of a set that
is no longer kept changes nothing.
Each input has one pending lookup, which a newer echo replaces. Lookups run
one at a time, in turn among the inputs. Each takes the newest set from the
flip-flops and reads the three older ones, one per cycle. Each word read is
decoded and registered before it is folded into the maxima, and the result is
written six cycles after the lookup starts. No lookup starts in the last six
cycles of a period, so none ends at a boundary or in the cycle of a raise. A
word of a slot that has held no set valid to the input since the reset, or
one that reads back with an uncorrectable error, counts as the highest rate,
so it lowers nothing, and the error is reported on ``ram_err``. An
uncorrectable error in either the rate or the base word makes both unknown, so
that no highest base is left above its highest rate.

Reported backlogs
^^^^^^^^^^^^^^^^^

The reported backlogs live in a two-port RAM with SECDED (RAM identifier 82)
of two banks, one word of eight classes per bank and input. Each input has a
bank bit for its snapshot and one for its newest report. A report is written
to the bank that does not hold the input's snapshot, and the boundary takes
the bank of each input's newest report as its snapshot by copying the bank
bits, so no table is copied at the boundary. No report is taken in the
boundary cycle. The allocator reads one word per cycle, and the exchange
registers the corrected word before handing it over, two cycles after the
read. This port's own backlogs toward itself are taken into a register of
eight classes at the boundary, and an input counted at base reads as no
backlog. A word that reads back with an uncorrectable error also counts as no
backlog in that read, which can only lower the shares of the set, and is
reported on ``ram_err``. Scrub reads the RAM in the cycles that the allocator
leaves free.

The tables of reported and snapshot reservations, sets, highest rates and
bases, acknowledged reservations, applied and base rates are flip-flops,
none above 4,096 bits at 32 ports. The RAM holds 32 words at the default
build and 64 at 32 ports, and stays in flip-flops at 4 ports.

Table window
~~~~~~~~~~~~

The unit owns table identifiers 60 to 63. Word ``v`` of table 60 holds the
reserved rate of VOQ ``v`` in bits 15:0, the same value that ``RES_INDEX`` and
``RES_RATE`` reach. A read returns it with zeros above, and a write takes bits
15:0. A ``RES_RATE`` write lands in the cycle after its register request. An
access is taken while ``run`` is high, except in that cycle, and is answered in
the cycle after it is taken. A table write made in the cycle of a
``RES_RATE`` request therefore lands first, and the register write wins.
An access to identifiers 61 to 63, or to a word past the build's VOQs, writes
nothing and is answered with ``err`` and zero data. A barrier is answered in
the cycle after it, because no request of the unit waits on a reservation.

Rate allocator
~~~~~~~~~~~~~~

The allocator (``mzp_fabsched_alloc``) starts in the cycle after a boundary
and runs in four steps.

#. It sums the reservations and backlogs of one source (eight classes) per
   cycle, as each backlog word arrives. The bases of sources counted at base are summed apart and taken
   out of the capacity in one more cycle, and those sources get their base
   as their rate.
#. It chooses the case. For the excess share it forms the factor
   ``floor(E * 2^(m+25) / sum(B))``, where ``m`` is the position of the
   leading one of ``sum(B)``, and for the oversubscribed case
   ``floor(C * 2^41 / sum(R))``. Both factors are below 2^41.
#. The divider retires two quotient bits per cycle, in 21 cycles.
#. Every VOQ takes one product of its backlog (or reservation) and the
   factor, in a pipeline of two read stages and four product stages that splits the 41-bit factor in two
   halves. The product is shifted right and added to the reservation. At 16
   ports and below there is one multiplier, and at 32 ports two.

The factor used is the quotient plus one. A share that is not an integer
lies at least ``1 / sum`` below the next integer, and the added unit moves a
product by less than that, so each product is the exact floor. When
``sum(B)`` reaches 2^24 that margin is gone, and the excess share uses the
quotient as it is, which still never rounds up.

The unit testbench measured a whole pass, from the boundary to the last
rate:

=========  ==================  ===========
Ports      Cycles of the 256   Test
=========  ==================  ===========
16         177                 ``fabsched_alloc``
32         193                 ``fabsched_alloc32``
=========  ==================  ===========

Ports
~~~~~

Besides the common signals, the unit has these ports. ``ram_err`` has four
entries: the RAM of held packets, then the kept rates, the kept bases and the
reported backlogs of the exchange. ``init_done`` rises once all four are
initialized.

=======================  =========  ======================  =======================================================
Port                     Direction  Payload                 Rule
=======================  =========  ======================  =======================================================
``evt_*``                in         ``mzp_qevent_t``        valid/ready, from the queue manager's ``fab_evt``
``deq_*``                out        ``mzp_deq_req_t``       valid/ready, to the queue manager's ``fab_deq``
``rsp_valid``, ``rsp``   in         ``mzp_deq_rsp_t``       From ``fab_rsp``, in request order, no ready
``cmd_*``                out        ``mzp_seg_cmd_t``       valid/ready, to the fabric stream (``fab_cmd``)
``dst_credit_ok``        in         one bit per port        From output segmentation
``voq_parked``           in         one bit per VOQ         From output segmentation
``backlog_*``            in         VOQ and 24-bit bytes    Two lanes from the queue manager, valid only
``ctrl_keep``            out        one bit                 ``XCHG_CTRL`` bit 0, to output segmentation
``ctrl_credit_ok``       in         one bit per port        From output segmentation, a control cell would be taken
``ctrl_rx_*``            in         header and payload      Control cells from reassembly, one cycle each, no ready
``ctrl_tx_*``            out        header and payload      valid/ready, to output segmentation's ``fab_ctrl``
``tbl_*``                in, out    ``mzp_tbl_req_t``       Table window for identifiers 60 to 63 (see Table window)
=======================  =========  ======================  =======================================================

Every input ready is low and no dequeue is sent while ``run`` is low. A
packet command carries the response's ``desc`` and ``qid``. A response with
``err`` set produces no command. Within a burst its ``next_valid`` and
``next_len`` still decide whether the next packet joins, because the queue
manager returns them with an uncorrectable descriptor word. A burst that such
a response ends is closed as Closing a burst describes.

Throughput
~~~~~~~~~~

The scheduler works from the response handshake and does not count on the
queue manager's answer time. With an answer of ``L`` cycles and every VOQ
holding one packet, a burst ends in the cycle of its only response, the next
burst takes over in the cycle after, and the one after that starts its
dequeue in the same cycle. Bursts then start on average every ``(L + 2) / 2``
cycles. With three dequeues in flight, one burst sends three packets every
``L + 1`` cycles. The fabric needs one packet every 4.16 cycles at 65 bytes
and one every 4.096 cycles at 64 bytes. The picker takes two cycles to follow
a new start, so no two bursts start closer than three cycles apart.

The unit testbench measured, over its seeds in both simulators (``make test
T="fabsched_rate fabsched_burst fabsched_spread fabsched_spread6"``):

=====================================================================  ===========  =================
Case                                                                   Answer time  Cycles per packet
=====================================================================  ===========  =================
One VOQ of 65-byte packets, every dequeue slot                         5            2.17
One VOQ of 65-byte packets, half of the dequeue slots at random        5            2.85 to 2.86
Every VOQ backlogged with 64 to 1,500 bytes, ``BURST_BYTES`` of 4,096  5            2.37 to 2.38
Every VOQ holding one 64-byte packet, one-packet bursts                5            3.50
Every VOQ holding one 64-byte packet, one-packet bursts                6            4.00
=====================================================================  ===========  =================

Synthesis
~~~~~~~~~

``make synth-unit-fabsched`` (the unit alone at the default build, slow
corner, layout estimate) gives 260,515 cells, 36,986 of them flip-flops, and
21 SRAM macros, and meets the 12.5 ns clock with 0.217 ns to spare. The
latest path runs through the first product stage of the allocator's
multiplier, and the next ones through its divider. The 32-port build has not
been synthesized.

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
``XCHG_CTRL``     0x024   RW      Bit 0 runs the rate exchange, bit 1 paces the VOQs, reset 0
``PORT_ID``       0x028   RW      Number of this port (bits 4:0), reset 0
``CAPACITY``      0x02C   RW      Output capacity ``C`` in 2^-16 cells per cycle (bits 15:0), reset 32,000 less 256 per other port
``PACE_BURST``    0x030   RW      Token bucket depth in cells (bits 7:0), reset 4
``PERIOD``        0x034   RO      Period (7:0), newest released set (15:8), a set was released since reset (16)
``CTRL_SENT``     0x038   RO      Control cells taken by output segmentation
``CTRL_RCVD``     0x040   RO      Control cells received from other ports of the build
``RELEASES``      0x044   RO      Rate sets released
``FALLBACKS``     0x048   RO      Events in which this port fell back on one or more outputs
``ALLOC_CYCLES``  0x04C   RO      Cycles of the last allocation pass
``RES_INDEX``     0x050   RW      VOQ ``v`` whose reservation ``RES_RATE`` reaches (bits 7:0), reset 0
``RES_RATE``      0x054   RW      Reserved rate of VOQ ``RES_INDEX`` (bits 15:0), reset 0
``APPLIED[v]``    0x800   RO      Rate applied to VOQ ``v`` at ``0x800 + 4v``
``ALLOCATED[v]``  0xC00   RO      Rate of the held set (carried by this period's cells) for source VOQ ``v`` at ``0xC00 + 4v``
================  ======  ======  ==================================================

Counters are 32 bits and wrap. A VOQ ``v`` is ``port * 8 + class``. A VOQ
past the build's reads zero in the windows and in ``RES_RATE``, and a write
of its reservation is ignored. A pass uses the ``CAPACITY`` of the cycle in
which it starts. Clearing ``XCHG_CTRL`` bit 0 restarts the period counter
and drops the due control cells.

Requests that meet
~~~~~~~~~~~~~~~~~~

==========================================================================  ==============================================================
Meeting                                                                     Outcome
==========================================================================  ==============================================================
A resume and a new burst can both start                                     The resume is loaded first, and the burst's dequeue is sent in the same cycle.
A VOQ parks while its burst runs                                            The burst ends at the next response, with ``burst_last``. Speculative packets in flight are sent after it, each as a burst of one. Commands of the VOQ that reach the head of the command FIFO move to its hold.
Credit of the destination drops during a burst                              The burst ends at the next response, with ``burst_last``. Speculative packets in flight are sent after it, each as a burst of one.
A speculative packet does not fit the budget                                It is sent as a burst of one packet, right after the burst.
The queue gets a packet after ``next_valid`` was clear                      A speculative dequeue still in flight returns it, and it is sent as a burst of one packet.
A burst ends with an ``err`` response                                       A speculative packet in flight closes the cell. Otherwise a close follows once the FIFO is empty.
A close and a resume are both due                                           The resume goes first and closes the cell, and no close is sent.
A control cell arrives in a boundary cycle                                  It waits one cycle in the receive queue and is applied after the boundary.
A table write and a ``RES_RATE`` request in one cycle                        The table write lands first, and the ``RES_RATE`` write a cycle later wins.
A table access in the cycle in which a ``RES_RATE`` write lands              The table access waits one cycle.
A cell to a port is still due at the next boundary                          It is replaced by the new one and counted in the statistics counter 0x3C1. A cell already offered on ``ctrl_tx`` stays until taken.
A dequeue response charges the VOQ that is refreshed                        The refresh and the charge are applied together, and the cap applies to the carried tokens before both.
The next burst's response comes before the running burst has ended          It waits in its register and is taken in the cycle after the hand-over.
A member dequeue is due while the next burst's dequeue waits on the port    The running burst ends with that response, with ``burst_last``.
A resume or held packets wait while bursts are in flight                    No next burst is started, and the resume or the held packets go out once the bursts have ended.
==========================================================================  ==============================================================

Verification
~~~~~~~~~~~~

The testbench in ``dv/fabsched`` holds a model of the queue manager, as for
the line scheduler, and a model of output segmentation. The queue model
answers every dequeue a fixed number of cycles after accepting it (five, or
the ``+rsp_delay`` plusarg) and presents the events of a slot one cycle after
that slot's response. The model flips
destination credits and parks a VOQ after some of its commands, whether or
not its destination shows credit, and after any command whose destination
has no credit. After a resume it takes no command and clears the parked
flag four cycles later, or in one resume of four 5 to 44 cycles later. One
resume in ten leaves the VOQ parked again.

The queue model flushes a queue now and then, which answers a dequeue with
``err`` and ``next_valid`` clear while the burst expects a packet.

The testbench checks every command against the dequeued packet, every burst
against ``BURST_BYTES`` (except one that an ``err`` response cut, which a
speculative packet may close), that ``burst_last`` closes each burst before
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
random6       The random test with dequeues answered after six cycles
burst         Every VOQ backlogged with credit, burst sizes at 4,096 and 9,000 bytes, cycles per packet against 4.16, no empty dequeue while backlogged
spread        Every VOQ holds one 64-byte packet at a time, so that every burst is one packet, against one packet per 4.1 cycles
spread6       The spread test with dequeues answered after six cycles
reset         Reset in mid-traffic, a register read in the first cycle after reset, restart
rate          One VOQ of 65-byte packets against one packet every 4.16 cycles, with every dequeue slot and with half of them
close         Bursts whose last dequeue is answered with ``err``, each of which must be followed by a close
hold          A VOQ parked without credit with its burst in flight, other VOQs served meanwhile, then resumed with its packets in order
backlog       Random backlog writes on both lanes, a quarter of them with both lanes on one VOQ, against the table in lane order
table         Random reads and writes of reservations through table 60 and through ``RES_INDEX`` and ``RES_RATE``, accesses to identifiers 61 to 63 and past the VOQs answered with ``err``, barriers answered in the next cycle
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

A second testbench (``tb_fabsched_xchg``, with ``tb_fabsched_xchg4`` and
``tb_fabsched_xchg32`` at 4 and 32 ports) drives the exchange and the
allocator as port 0 and plays every other port from the specification:
reports with their echoes, sets of their own with random releases, inputs
that apply sets by the rules with acknowledged reservations, cells lost or
late, and credit held back so that cells are replaced. A cell reaches a peer
20 to 220 cycles after it leaves the block and a report reaches the block at
once, unless ``+to_peer_min``, ``+to_peer_max``, ``+from_peer_min`` and
``+from_peer_max`` set other bounds in cycles (``+delay_per_peer`` draws one
delay per peer and keeps it). Every cycle the testbench checks that the rates
applied toward port 0 by all inputs sum to at most ``CAPACITY``, or to its
highest value at the last three boundaries while a lower capacity's set is on
its way. It checks port 0's applied rates against its own prediction before
every boundary, and writes every set that the allocator computes, sent or not,
with its snapshot to a file that ``dv/fabsched/fabric_rates.py`` checks in
double precision: each rate within 2^-12 of ``C`` and no set past ``C``.

The testbench also holds a model of port 0 as an output, written from the
specification's rules for applying and releasing sets. It keeps the last four
sets sent to every input and which of them were released (unknown after a
reset until a valid set replaces them), the held set, every input's silence,
sync, deafness and count at base after 24 silent periods, and the highest
rate and highest base of every input and class. It raises them in the cycle
after every boundary that leaves a released set carried, lowers them on
every echo it delivers and on a late report without an echo, and follows the
number rule of long-held sets. At every boundary the block must keep the held
set or replace it as the rules allow, and a release must name the set that
the cells carry from then on. Every release after the first one since a reset
must give every input that it does not count at base at least the model's
highest rate, and no input may ever apply more than it. Every control cell
must carry the rates, ``rates_valid`` as decided at the boundary that started
its period, ``report`` and ``report_valid`` that the model gives the set it
names. The drift tests without lost cells take ``D`` as the slowest crossing
in periods, rounded up, and no held set may wait more than ``2D + 3``
periods.

==================  =================================================================
Test                What it covers
==================  =================================================================
alloc251            128 reservations of 251 with ``C`` of 32,000, every rate exactly 250 (and 256 of them at 125 in ``alloc251_32``)
alloc               30 sets of random reports and capacities, undersubscribed and oversubscribed, at 16 ports and at 32 (``alloc32``), with the pass time
lost                30% of the cells lost each way while backlogs move between inputs, replaced cells, then a release once cells flow
silent              An input that goes silent and is counted at base after 24 periods, another input's reservations raised past the capacity meanwhile, and the return after a reset
outreset            Port 0 reset three times while its cells are in flight and the other ports keep running
kept                Reservations that rise and fall every two to four periods with 15% of the cells lost each way, so that releases wait on the highest rates, at least eight releases checked
kept_lag            The kept test with cells that take 300 to 700 cycles to reach the peers, so that echoes name older sets while newer ones are released
kept_ecc            Two bits flipped in one word of the kept rates: the lookup reports it on ``ram_err``, releases stay within the check above
late                Backlogs and reservations that move every three or four periods, peers that fall back because port 0's cells to them are lost, and reports in the last cycles of a period, after the last cycle in which a lookup starts (and ``late32`` at 32 ports)
backlog_ecc         One-bit flips in both banks of the last port's backlog word, then two-bit flips: corrected and uncorrectable reads on ``ram_err``, every set against the double-precision rates, with no backlog for that port where the word was uncorrectable (and ``backlog_ecc32`` at 32 ports)
restart_silent      Inputs 3 and 5 hold half of ``C`` each when port 0 resets, input 3 silent from then on, the first cell to input 5 lost, input 7 reserving all of ``C``: no release before the 16th boundary, set 16 released, input 7's rate above zero and input 3's at zero
restart_echo        Three resets with every input answering: the first set is released at the boundary after the last ``zero`` report reached port 0
drift               Backlogs of 20,000 to 100,000 bytes that drift by a factor of 0.97 to 1.03 each period, with VOQ (3,0) backlogged from period 12 on: its rate must reach port 3 within ``5D + 8`` periods, sets keep being released, and the applied rates stay within ``CAPACITY``
drawn               The drift test with backlogs drawn anew each period
drift_loss          The drift test with 10% of the cells lost each way, and a bound of 12 periods for the rate
drift_slow          The drift test with cells that take 800 to 1,200 cycles to reach the peers (also at 4 ports, ``drift_slow4``)
drift_slow_peer     The drift test with 800 to 1,200 cycles each way, one delay per peer
drift_slow16        The drift test with cells that take 3,840 to 4,096 cycles, close to the 16 periods that the exchange allows
fallback_oversub    Oversubscribed reservations, so that bases equal rates: port 2's rate falls in a set that port 1 gets and port 2 never does, then both fall back, port 1 to the base of the released set, and a release once cells flow again
swap_silent         Ports A and B reserve 0.9 and 0.6 of ``C``, swap their reservations in one report and then send nothing while they still receive: no set sums past ``C`` (and at 4 ports)
lost_raise          Port A raises its reservation from 0.2 to 0.5 of ``C`` and every report of A is lost from then on: its base stays at the acknowledged reservation and port 0 counts it there; then the same with port 0 as the input (and at 4 ports)
ack                 Port 0 as an input toward an output that releases a fixed rate every period: a raised reservation waits for a cell that acknowledges it, a lowered one applies at once, and none acknowledges in the first 124 boundaries after a reset (and at 4 ports)
ack_reset           Port 0 resets while an output keeps naming one of its reports from before the reset: no acknowledgment before the 124th boundary, one from then on (and at 4 ports)
deaf                Port A hears nothing from port 0 from period 10 on while its reports arrive and its rate falls: it is counted at base within 38 periods of the last release that reached it, and the sets are released again (and at 4 ports)
deaf_back           Port A deaf until its report without an echo, then hearing port 0 again while the held set still gives it more than its base: no input above its highest rate, the applied rates within ``CAPACITY`` (and at 4 ports)
deaf_flicker        Port A hears one of port 0's cells in eight while backlogs drift: releases go on within 51 periods (and at 4 ports)
valid_credit        Port P's reports pause for five periods and port 0's next cell to it waits for credit until P's report has arrived: the cell carries ``rates_valid`` clear, as decided at the boundary (and at 4 ports)
long_hold           A held set waits about 250 periods, past a wrap of the period counter, then sets flow again: no ready set takes the number of the long-held set while it is held or in the 40 periods after its last send (and at 4 ports)
zero16              Port 0 as an input: an output silent for 20 periods (base after four, zero after 16) and an output that sends ``released_valid`` clear (zero at once, ``zero`` in port 0's cells until a released set)
pace                32 VOQs at random rates against a greedy sender, each within four cells and two packets of its rate over 200,000 cycles
==================  =================================================================

Every test runs in both simulators in the regression, and CI runs the 4-port
and 32-port variants in the simulator only.
