Queue manager
-------------

The queue manager (``mzp_qm``) keeps every buffered packet as a descriptor in
a linked-list queue. It admits or discards each copy that resolution hands
over, serves the dequeue requests of the line and fabric schedulers, and tells
the schedulers when a queue changes between empty and non-empty. It carries
out one enqueue and one dequeue in every cycle, also when both work on the
same queue.

Storage
~~~~~~~

Each descriptor (``mzp_desc_t``) is stored in the descriptor RAM. A separate
link RAM holds, for every descriptor, the number of the descriptor two places
behind it in the queue together with that packet's length and chunk count,
each RAM under its own SECDED code. The queue state keeps the head and the
packet behind it, each with its descriptor number, length and chunk count, and
the queue's packet, byte and chunk totals. For a reserved-flow queue it also
keeps the third packet. A dequeue therefore takes its descriptor address and
the new head's length from the queue state. It reads one link word, which
gives the last packet that the state holds after the dequeue: the head's word
in other queues, and in a reserved-flow queue the word of the packet behind
the head, which names the packet that becomes the third. That word is needed
only by the dequeue after next. This gives the link read two cycles, so
back-to-back dequeues of one queue run at one per cycle although a link word
cannot address the RAMs in the cycle it is read.

An arrival into an empty queue, or into a queue of one packet, is recorded in
the queue state and writes no link word. Any later arrival writes the link word
of the packet two places ahead of it, and an arrival that becomes the third
packet is also recorded in the queue state.

The third packet is held in the queue state words of every queue, which are
225 bits on the enqueue side and 176 bits on the dequeue side before their
check bits, so the RAM identifiers stay as they were. Only reserved flows use
it, and 73 bits of each word pair go unused in the other queues.

Free descriptors are handed out from a fresh-descriptor counter after reset and
from a free-list RAM afterwards. Which descriptor number a packet gets is not
specified.

Queue numbers
~~~~~~~~~~~~~

Every queue has a flat number, used as the address of its configuration word
in the table window. With ``P`` fabric ports, ``F`` flows and ``I``
interfaces:

==================  ============================================  =========================
Queue kind          Flat number                                   Count
==================  ============================================  =========================
VOQ                 ``index`` (``out_port * 8 + cls``)            ``P * 8``
Reserved flow       ``P * 8 + index``                             ``F``
Best effort         ``P * 8 + F + index`` (``out_if * 4 + n``)    ``I * 4``
Processor           ``P * 8 + F + I * 4 + index``                 ``CFG.num_proc_queues``
==================  ============================================  =========================

The default build has 5,312 queues and the SMALL build 1,184.

Ports
~~~~~

Besides the common signals and the table window, the unit has these ports.

=====================  =========  ======================  =======================================================
Port                   Direction  Payload                 Rule
=====================  =========  ======================  =======================================================
``buf_status``         in         ``mzp_buf_status_t``    Free chunks per channel, sampled when an arrival is accepted
``enq_*``              in         ``mzp_enq_t``           valid/ready, one arrival per cycle
``line_deq_*``         in         ``mzp_deq_req_t``       valid/ready, flow, best-effort and processor queues
``fab_deq_*``          in         ``mzp_deq_req_t``       valid/ready, VOQs
``line_rsp_*``         out        ``mzp_deq_rsp_t``       valid only, no ready, in request order
``fab_rsp_*``          out        ``mzp_deq_rsp_t``       valid only, no ready, in request order
``line_evt_*``         out        ``mzp_qevent_t``        valid/ready, events of flow, best-effort and processor queues
``fab_evt_*``          out        ``mzp_qevent_t``        valid/ready, events of VOQs
``backlog_*``          out        VOQ and 24-bit bytes    Two lanes, valid only (see `VOQ backlog`_)
``rel_*``              out        ``mzp_release_t``       valid/ready, to the buffer manager as source ``REL_QM``
``tbl_barrier_req``    in         pulse                   Starts a barrier (see `Queue configuration table`_)
``tbl_barrier_done``   out        pulse                   Every enqueue slot accepted up to the request has finished
=====================  =========  ======================  =======================================================

Every input ready is low until ``run`` is high and the unit's RAMs are
initialized. ``ram_err`` has six entries, one per RAM identifier from
``RAM_ID_BASE``: descriptors (+0), links (+1), free list (+2), enqueue-side
queue state (+3), dequeue-side queue state (+4) and best-effort interface
counts (+5). The queue state and interface counts are held in two or three
copies that share one identifier, so an injection command changes every copy
of that word.

Slots and order
~~~~~~~~~~~~~~~

The unit works in slots. In every cycle it accepts at most one dequeue and at
most one enqueue or table access, and carries them out in this order: the
dequeue first, then the enqueue. The results are exactly those of carrying out
the slots one after the other in acceptance order. The dequeue slot is given
to a pending push-out drop first (see below), and otherwise alternates between
the two schedulers when both request. The enqueue slot goes to the table
window after an access has waited seven accepted arrivals, and whenever no
arrival is offered.

A dequeue response is presented exactly six cycles after its request was
accepted. It has no ready, so a scheduler must always accept it. The response
carries the requested ``qid`` and:

=============================  ==========  =======  ====================  ==================================  ==================================
Case                           ``desc``    ``err``  ``next_valid``        ``next_len``, ``next_nchunks``      ``ahead_valid``, ``ahead_len``
=============================  ==========  =======  ====================  ==================================  ==================================
Packet returned                stored      0        1 if another packet   new head's, else 0                  reserved flow with three packets
                                                    remains                                                   left: the third's length, else 0
Queue was empty                0           1        0                     0                                   0
Head descriptor uncorrectable  0           1        as above              as above                            as above
Link word uncorrectable        stored      0        0                     0                                   0
Both words uncorrectable       0           1        0                     0                                   0
=============================  ==========  =======  ====================  ==================================  ==================================

The packets left are counted after the dequeue and before the arrival of the
same slot. A scheduler must send nothing for a response with ``err`` set, and
accounts with ``next_len`` of the response, never with an older event.

Events
~~~~~~

An event with ``nonempty`` set, and the new head's ``head_len`` and
``head_nchunks``, is sent when an arrival is admitted into an empty queue. An
event with ``nonempty`` clear is sent when a queue becomes empty other than by
a scheduler's dequeue, which happens when a push-out drop takes its last
packet or when a bad link word flushes it (also when the flush happened in a
scheduler's dequeue). Events go to the line or fabric port by queue kind and
keep the order of the slots that caused them, the dequeue's event ahead of the
enqueue's within a slot. The events of a slot are presented no earlier than
one cycle after that slot's dequeue response, so you never see a queue become
non-empty before the response that emptied it.

Lengths held ahead for reserved flows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The line scheduler can hold the lengths of the first ``LEN_AHEAD`` (3)
packets of each reserved flow, so that it can tag a flow again while two of
its dequeues are still in flight. The queue manager keeps those lengths
current with its events and responses. Other queue kinds always have
``join_valid`` and ``ahead_valid`` clear.

======================================================  ==========================================================  ====================================
Output                                                  When                                                        The scheduler then holds
======================================================  ==========================================================  ====================================
Event, ``nonempty`` set, ``join_valid`` clear           An arrival into an empty queue                              ``head_len`` alone
Event, ``nonempty`` and ``join_valid`` set              An arrival that leaves two or three packets                 its lengths and ``join_len`` last
Response, ``next_valid`` set                            Every dequeue that leaves a packet                          its lengths but the first, and
                                                                                                                    ``ahead_len`` last if valid
Response, ``next_valid`` clear                          A dequeue that leaves no packet it may count on             nothing
Event, ``nonempty`` clear                               A flush                                                     nothing
======================================================  ==========================================================  ====================================

A join event carries the arrival's length in ``join_len`` and the length and
chunk count of the head, after the same slot's dequeue, in ``head_len`` and
``head_nchunks``. An arrival that leaves four or more packets sends no event,
and its length reaches the scheduler as ``ahead_len`` of a later dequeue.

Join events and responses of one flow reach the line scheduler in the order of
the slots that caused them. A response comes out six cycles after its slot
with no ready, while an event waits in the line event FIFO for
``line_evt_ready``. The queue manager therefore holds ``line_deq_ready`` low
for a dequeue of a reserved flow while:

* an arrival to that flow was accepted in one of the three cycles before,
  because whether it joins is decided only in its fourth cycle, or
* a join event of that flow is further down the pipeline or waits in the line
  event FIFO, including one presented in that cycle.

The fabric scheduler can take the dequeue slot meanwhile. The line scheduler
must keep taking events while its dequeue request waits, otherwise the two
wait on each other. An event presented in the same cycle as a response always
comes from an earlier slot, so take the event first. Note that a flow whose
arrivals are accepted less than four cycles apart cannot be dequeued until
they space out, and the waiting request stops every line dequeue behind it
(see the known issues).

Errors keep the held lengths consistent:

======================================================  ==============================================================
Case                                                    What the scheduler sees
======================================================  ==============================================================
Push-out drop                                           Nothing, because only best-effort queues are pushed out.
Head descriptor uncorrectable                           The response has ``err`` set and ``next_valid`` and
                                                        ``ahead_valid`` as for a returned packet, so the lost packet's
                                                        length is dropped like a sent one.
Link word uncorrectable (flush)                         The response returns the head with ``next_valid`` and
                                                        ``ahead_valid`` clear, and the empty event follows. A dequeue
                                                        in the next slot returns its packet with ``next_valid``
                                                        clear. An arrival to the flow in the next slot sends no event,
                                                        because it is flushed with the rest.
Queue broken by an uncorrectable queue state word       No event. The arrivals are discarded, and the next dequeue
                                                        returns "Queue was empty", so the scheduler drops the lengths
                                                        it still holds for packets that will not leave.
======================================================  ==============================================================

VOQ backlog
~~~~~~~~~~~

The unit reports the byte total of a VOQ (the sum of the datagram lengths it
holds) whenever a slot changes it, for the fabric scheduler's rate exchange.
Each report has a valid bit, the VOQ index (``out_port * 8 + cls``) and the
total in 24 bits, held at 2^24 - 1 when the total is larger. There are two
lanes, because one slot can change two VOQs. Lane 0 reports an admitted
arrival and lane 1 a dequeue, and when both name one VOQ they carry the same
total. A receiver that writes lane 0 and then lane 1 therefore holds every
VOQ's total after the newest reported slot. The reports of a slot are
presented six cycles after it was accepted, and have no ready.

A flushed VOQ is reported as 0 in the slot that found the bad link word and
in the slot after it, whose arrival and dequeue the flush also takes. A
discarded arrival and a table access are not reported.

Admission
~~~~~~~~~

An arrival is checked in this order, and the first failing check discards it:

#. The queue is not broken (see `Broken queues`_).
#. The queue holds fewer packets than its packet limit (a limit of 0 means no
   limit).
#. The queue's admission class holds fewer chunks than ``CLASS_LIMITn``.
#. More descriptors are free than ``DESC_RESERVE``. A descriptor returned by
   the dequeue of the same slot counts as free.
#. Both channels have at least ``CHUNK_RESERVEn`` free chunks in
   ``buf_status`` in the cycle the arrival is accepted.

A discarded arrival is released at once with ``direct`` clear, its head chunk
and chunk count, and is counted under its reason with its ``len`` as bytes,
in the statistics counters 0x3A0 to 0x3A3 (``stat_discard``) and in the
counter of its admission class (``stat_admit``). Occupancies are those after
every earlier slot and after the same slot's dequeue. Change a queue's
admission class only while the queue is empty, because a dequeue subtracts its
chunks from the class the queue has at that time.

Best-effort push-out
~~~~~~~~~~~~~~~~~~~~

Each interface has a drop queue, one of its four best-effort queues, which is
queue 0 after reset. When a best-effort arrival is admitted and its
interface's best-effort occupancy (the chunks in its four queues before the
arrival) is at least ``BE_LIMIT``, the unit chooses a queue to drop from:

#. If the drop queue holds no more chunks than any of the four before the
   arrival, the longest
   queue (the lowest number on a tie) becomes the drop queue.
#. Otherwise the drop queue stays.

The drop itself takes the dequeue slot five cycles after the arrival was
accepted, and both dequeue readies are low in that cycle. It removes the head
of the drop queue as it is then. The dropped packet is released with
``direct`` clear and counted with its ``len`` as bytes in the statistics
counter 0x3A4 (``stat_pushout``). If the queue has already
become empty, nothing is dropped. Note that the arrivals and dequeues of the
four slots in between are carried out before the drop.

Requests that meet
~~~~~~~~~~~~~~~~~~

=====================================================  ==============================================================
Meeting                                                Outcome
=====================================================  ==============================================================
Dequeue and enqueue of one queue in one slot           The dequeue acts first. An empty queue returns an ``err`` response and the arrival then makes it non-empty with an event.
Back-to-back dequeues of one queue                     Each returns the next packet, one per cycle.
Dequeue of the last packet and an arrival in one slot  The response has ``next_valid`` clear, and a non-empty event follows.
Push-out drop and a scheduler dequeue                  The drop has the slot, the scheduler's request waits.
Table write of a queue word and an arrival             The access takes the enqueue slot, so each arrival sees the old or the new word.
Flush and the next slot's requests of that queue       They are carried out on the queue as it was before the flush (see below).
=====================================================  ==============================================================

Uncorrectable errors
~~~~~~~~~~~~~~~~~~~~

A bad descriptor word found at a dequeue or a drop loses that packet. The
response (for a scheduler) has ``err`` set, the packet's chunks (as the queue
state holds them) are counted as leaked, its descriptor returns to the free
list, and the statistics counter 0x3A5 counts it. A drop releases nothing in this case.

The link word of the head is read only when at least two packets are behind
it, and in a reserved-flow queue the link word of the packet behind the head
only when at least two packets are behind that one. A bad link word found then
at a dequeue or a drop flushes the queue.
The head packet itself is returned or dropped normally, with ``next_valid``
clear. The flush takes effect at the end of the following slot: that slot's
dequeue and arrival of the queue are carried out on the queue as it was, and
the dequeue returns its packet with ``next_valid`` clear. Every packet that
remains after that slot, including arrivals of both slots to the queue, is then
counted as leaked with its descriptor and chunks. A bad link word found in the
following slot of the same queue starts no second flush. The empty event takes
the place of the dequeue's event in the slot that found the bad word, and
the statistics counter 0x3A6 counts the flush. When the head's descriptor word and its
link word are both bad, both rules apply: the packet is lost as above, the
queue is flushed, and the response has ``err`` set and ``next_valid`` clear.
The counters 0x3A5 and 0x3A6 then count one each, and the empty
event is sent. Both errors raise ``IRQ_QM_ERR``.
Discards and push-out drops raise ``IRQ_QM_DROP``. The interrupt events and
the counters follow the slot that caused them by six cycles. Those that
depend on the descriptor word (``DEQ_COUNT``, the events of 0x3A5 and 0x3A8,
and ``IRQ_QM_ERR`` for a bad descriptor) follow it by
seven cycles, which is one cycle after its response or release is presented.

At every cycle the free, queued and leaked descriptors add up to the build's
descriptor count (``FREE_DESC``, ``QUEUED_DESC`` and ``LEAKED_DESC``). These
three registers and ``CLASS_OCCn`` show the state of two cycles earlier.

Broken queues
~~~~~~~~~~~~~

A queue breaks when a slot reads one of its queue state words (enqueue side
or dequeue side) and the word is uncorrectable. An uncorrectable interface
count word breaks the four best-effort queues of that interface. A read is
not counted when a write still in the pipeline replaces the word, because the
slot then uses the written state. A broken queue stays broken until the next
reset, and while it is broken:

* Every arrival to it is discarded, released at once like any other discard,
  and counted with its ``len`` in the statistics counter 0x3A9
  (``stat_drop_broken``). The discard raises ``IRQ_QM_DROP`` but
  is not sent to the statistics engine as an admission-class discard, because
  the class may be lost with the word.
* A scheduler's dequeue finds it empty and gets the "Queue was empty"
  response, which is counted in ``DEQ_EMPTY_COUNT``. A scheduler takes this
  response as the queue having become empty, so it waits on the queue no
  longer. A push-out drop of it removes nothing.
* A broken VOQ is reported with a backlog of 0 in each slot that meets it.
* The packets that it held are never returned or released. The word that gave
  their number may be lost, so they are not counted as leaked: their
  descriptors stay in ``QUEUED_DESC``, and their chunks stay in the class
  count (``CLASS_OCCn``) of the class that the queue had when it broke and in
  the best-effort total of its interface. These chunks therefore still count
  against ``CLASS_LIMITn`` and ``BE_LIMIT``, as they still fill the buffer,
  whose chains hold them until the reset. ``LEAKED_DESC`` and the leak
  counters do not include them. A push-out may still choose a broken
  best-effort queue, and then removes nothing.

Nothing else changes. Other queues, the free list and the counts of other
classes are carried on as if the broken queue had received no further
requests. A table write still sets the configuration of a broken queue, and a
table read returns undefined configuration and occupancy for it.

The slot that finds a bad word marks the queue in the queue state word that
its own side writes. That word is rewritten with a valid code and a broken
bit, at C for the enqueue side and at D for the dequeue side. A bad word of
the other side stays bad in the RAM until that side's next slot of the queue
rewrites it, and each read until then is reported through ``ram_err`` again.
The mark of an interface is held in one register bit per interface, and its
count word stays bad until the reset.

The discards, push-outs, errors, flushes and leaks are counted by the
statistics engine alone (0x3A0 to 0x3A9), and their old register offsets
0x08C to 0x0B0 answer with ``err``. Read them as 64-bit counter pairs through
the statistics window.

Queue configuration table
~~~~~~~~~~~~~~~~~~~~~~~~~

The queue manager owns table ``TBL_QM_QCFG``. The word address is the flat
queue number. A write sets the configuration fields of word 0 and ignores the
rest, and its response carries zero data. A read returns the configuration
and the queue's occupancy after every earlier slot:

==========  ============  ======  ===========================================
Bits        Field         Access  Meaning
==========  ============  ======  ===========================================
16:0        ``limit``     RW      Packet limit, 0 for none
26:24       ``aclass``    RW      Admission class
48:32       ``packets``   RO      Packets queued
80:64       ``chunks``    RO      Chunks queued
125:96      ``bytes``     RO      Bytes queued (datagram lengths)
==========  ============  ======  ===========================================

Every field is zero after initialization. An access with another table
identifier or an address past the last queue completes with ``err``.

A table access takes the enqueue slot, so every arrival sees either the old or
the new configuration, and a table access is answered within six cycles of
its acceptance. The queue manager answers a barrier on ``tbl_barrier_req``
with ``tbl_barrier_done`` once every enqueue slot, arrival or table access,
accepted up to and in the cycle of the request has finished its six cycles.
With nothing in flight the answer comes in the next cycle, and it never comes
later than seven cycles after the request. A second request before the answer
is merged into the first. ``make test T=qm_barrier`` measured seven cycles at
most under traffic.

Throughput
~~~~~~~~~~

An enqueue and a dequeue are accepted in every cycle unless a push-out drop
takes the dequeue slot, the table window takes the enqueue slot, one of the
event and release FIFOs is too full, or a reserved flow's dequeue waits for
its joins. The sustained test measured 1.000
enqueues and 1.000 dequeues per cycle.

A slot pushes its events and releases six cycles after it is accepted, and a
push-out drop runs five cycles after its arrival even while no slot is
accepted. A slot is therefore accepted only while every FIFO has room for all
that the slots in flight can still push, which is two events for each of
seven slots plus one line event for the drop of each of the last five. An
arrival is either discarded or starts a drop, so releases need one entry for
each of twelve arrivals.

==============  =======  ====================  =========================
FIFO            Entries  Entries in flight     Accepts while it holds
==============  =======  ====================  =========================
Line events     32       19                    at most 13
Fabric events   16       14                    at most 2
Releases        16       12                    at most 4
==============  =======  ====================  =========================

A scheduler can therefore hold ``*_evt_ready`` low for as long as it needs.
Both input sides stop, the drops already started still run, and no event or
release is lost.

Verification
~~~~~~~~~~~~

The testbench in ``dv/qm`` drives both schedulers, resolution and the table
window, and checks every response, event, release and table answer against a
slot-level reference model written from this document. It learns where each
admitted descriptor was stored from the descriptor RAM's write port, which the
specification leaves free, so that it can inject errors into the words of a
chosen packet. Injections are made while requests are held for a few cycles.
A bad link word is injected only into a packet with two packets behind it,
because the link word of any other packet is not yet written. For every
reserved flow the testbench also keeps the lengths that a line scheduler would
hold, updated from the events and responses in the order they come out, and
compares them after each one with the model's first three packets of that
flow. The testbench
also follows the fill of the three output FIFOs, and a test fails if one of
them holds more entries than it has. Every test checks each VOQ backlog
report against a total that the model held for that VOQ in the last 16
slots that changed it, and compares the last report of every VOQ with the
model's total, held at 2^24 - 1, once the pipeline is empty.

==============  =================================================================
Test            What it covers
==============  =================================================================
random          Mixed queue kinds, random rates, back-pressure on events and releases
samequeue       One queue enqueued and dequeued every cycle, emptying queues, back-to-back dequeues
samequeue_gap   One or two arrivals to a line best-effort queue and to a VOQ holding zero, one or two packets, with a burst of dequeues of that queue starting 8 cycles before to 8 cycles after the first arrival, back to back, with one idle cycle after the first dequeue, or with a neighbour queue of the same interface or fabric port taking an arrival and a dequeue in alternate idle cycles
limits          Packet limit, class chunk limit, chunk reserves, descriptor reserve and exhaustion, table reads
pushout         Push-out with the drop-queue hysteresis on one and two interfaces
errors          Correctable and uncorrectable errors in descriptor and link words under traffic, also under push-out and under back-to-back dequeues, where the slot after a flush dequeues from or enqueues to the flushed queue, and both words of one head bad
heldevents      Ten interfaces at the push-out limit take one arrival each in ten cycles while line events are held, then push-out on every arrival while events and releases are held
sustained       One enqueue and one dequeue per cycle, measured
reset           Reset in mid-traffic, a register read in the first cycle after reset, restart
barrier         Barriers on the idle unit and between table reads under traffic, answered after every earlier table access and within seven cycles
backlog         VOQ byte backlogs under mixed traffic and one VOQ filled past 2^24 bytes with 9,216-byte packets, then partly emptied
qstate          Two-bit flips in enqueue-side, dequeue-side and both queue state words of queues with packets and in interface count words, with push-out on, each breaking the queues the model is told about, and one-bit flips in other queues' words
flows           A reserved flow holding zero to four packets takes one to three arrivals against a burst of dequeues starting 8 cycles before to 8 cycles after the first arrival, in the three patterns of ``samequeue_gap`` with a best-effort neighbour, each dequeue checked against the three-cycle hold and every spacing the hold allows met; then flows beside best-effort push-outs with line events held back; then bad link words of the packet behind the head with an arrival in the slot after the flush
==============  =================================================================

Each test runs at the SMALL build in both simulators, on seeds 1 and 2
except ``sustained`` and ``reset``, which run on seed 1. ``random`` also runs
at the default build.
