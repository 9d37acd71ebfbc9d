Line scheduler
--------------

The line scheduler (``mzp_linesched``) picks the packets that leave on the
line and processor ports. It learns which best-effort and processor queues
hold packets from the queue manager's line events, dequeues through the line
dequeue port of the queue manager, and hands each returned descriptor to
output segmentation. This release serves the four best-effort queues of each
interface and the processor queues. The interface shapers, SCFQ over the
reserved flows and the processor window are not built yet.

Interface selection
~~~~~~~~~~~~~~~~~~~

Interfaces are served by deficit round robin in bytes, in the form in which
the deficit may go negative (surplus round robin). The scheduler visits the
backlogged interfaces in increasing order, wrapping after the last. An
interface is backlogged while any of its four best-effort queues is believed
to hold a packet. When a turn starts, the interface's deficit is its quantum
less the overdraft it carried from its last turn. While the deficit is above
zero the scheduler dequeues from the interface, and each returned packet
takes its length (``desc.len`` of the response) off the deficit. The turn ends
once every response has returned and the deficit is zero or below, or the
interface has no packet left. A negative deficit is carried to the next turn
as an overdraft, and a positive deficit is dropped.

Up to three dequeues of the current interface can be in flight, because the
length of a packet is only known from its response. The second and third
dequeues are sent before the lengths of the earlier ones are charged, so a
turn can overshoot its deficit by at most three packets. For an interface
that stays backlogged, the bytes served after ``k`` turns therefore lie in
``[k * Q, k * Q + 3 * 9216)``, where ``Q`` is its quantum, as long as ``Q`` is
larger than the largest overdraft (27,648 bytes). With a smaller quantum,
some turns serve nothing while the overdraft is paid off, and the long-run
share still follows the quanta.

Software sets the quanta in proportion to the interface rates. The default
quantum of 9,216 bytes is one maximum packet, so that with every quantum at
its default a round of 256 backlogged interfaces is at most 256 x 4 x 9,216
bytes (about 9.4 MB, 7.5 ms at 10 Gb/s). A quantum of 0 keeps an interface
from being served. Note that each turn costs about five cycles of selection
even when it serves nothing, so quanta far below the packet sizes lower the
decision rate.

Inside an interface the four best-effort queues are served in turn: each
dequeue goes to the next queue after the last one served that is believed to
hold a packet. Several dequeues in flight may be for the same queue. If the
queue turns out to be empty, the response has ``err`` set and nothing is
sent.

The processor queues are served round robin, one dequeue in flight per queue
and at most two in all. The dequeue port alternates between the line and
processor streams when both have a dequeue to send.

Queue state
~~~~~~~~~~~

The scheduler keeps one bit per best-effort and processor queue. An event
sets it to ``nonempty``. A dequeue response sets it to ``next_valid``, also a
response with ``err`` set. When an event and a response arrive in the same
cycle, the response is applied last, because the queue manager presents every
event after the response of the same or an earlier slot. Events of
reserved-flow queues are accepted and counted in ``FLOW_EVENTS``, and their
queues are not served yet. The head lengths in events and responses are not
used in this release.

Ports
~~~~~

Besides the common signals, the unit has these ports. ``ram_err`` has one
entry, which is always zero, and ``init_done`` is always high, because the
unit has no RAMs yet.

=======================  =========  ======================  =======================================================
Port                     Direction  Payload                 Rule
=======================  =========  ======================  =======================================================
``evt_*``                in         ``mzp_qevent_t``        valid/ready, from the queue manager's ``line_evt``
``deq_*``                out        ``mzp_deq_req_t``       valid/ready, to the queue manager's ``line_deq``
``rsp_valid``, ``rsp``   in         ``mzp_deq_rsp_t``       From ``line_rsp``, in request order, no ready
``line_cmd_*``           out        ``mzp_seg_cmd_t``       valid/ready, to the line stream of output segmentation
``proc_cmd_*``           out        ``mzp_seg_cmd_t``       valid/ready, to the processor stream
``proc_credit_*``        in         queue (6), count (4)    valid/ready, window credits from resolution
=======================  =========  ======================  =======================================================

Every input ready is low and no dequeue is sent while ``run`` is low. A
command carries the response's ``desc`` and ``qid``, with ``resume`` and
``burst_last`` clear, and commands of each stream keep the order of their
responses. A response with ``err`` set produces no command. Each stream has a
four-entry command FIFO, and a dequeue is only sent while the FIFO has room
for every response in flight, so the responses, which have no ready, are
never lost. Responses may come any number of cycles after their request, in
request order.

Throughput
~~~~~~~~~~

A response is charged and its slot reused in the cycle it arrives. The queue
manager answers five cycles after it accepts a dequeue, so each of the three
slots sends a dequeue every six cycles, which is one decision every 2.0 cycles
on one queue against the target of at most three. Every turn adds about ten
cycles, in which the dequeues still in flight return and the next interface
is picked. The unit testbench measured 2.07 cycles per decision on one
backlogged queue of 64-byte packets at the default quantum (about 144 packets
a turn), 2.01 with the largest quantum, and 2.07 with two such interfaces
taking turns.

Registers
~~~~~~~~~

=================  ======  ======  =============================================================================
Register           Offset  Access  Meaning
=================  ======  ======  =============================================================================
``LINE_PKTS``      0x000   RO      Packets sent to the line stream
``LINE_BYTES``     0x004   RO      Bytes of those packets (datagram lengths)
``PROC_PKTS``      0x008   RO      Packets sent to the processor stream
``EMPTY_DEQS``     0x00C   RO      Dequeue responses with ``err`` set
``TURNS``          0x010   RO      Interface turns started
``PROC_CREDITS``   0x014   RO      Sum of the credit counts received from resolution
``CREDIT_EVENTS``  0x018   RO      Credit events received
``FLOW_EVENTS``    0x01C   RO      Events of reserved-flow queues
``QUANTUM[i]``     0x400   RW      Quantum of interface ``i`` in bytes (bits 15:0) at 0x400 + 4 * i, reset 9,216
=================  ======  ======  =============================================================================

Counters are 32 bits and wrap. A register access is answered one cycle after
the request, and an offset that no register decodes completes with ``err``.
Writes to read-only registers are ignored.

Requests that meet
~~~~~~~~~~~~~~~~~~

=====================================================  ==============================================================
Meeting                                                Outcome
=====================================================  ==============================================================
An event and a response for one queue in one cycle     The response decides the queue's state.
A quantum write during the interface's turn            The new quantum applies from the next turn.
Line and processor dequeues in one cycle               They alternate, one per cycle.
=====================================================  ==============================================================

Verification
~~~~~~~~~~~~

The testbench in ``dv/linesched`` holds a model of the queue manager and of
output segmentation. The queue manager model keeps queues of random packets
and makes push-out drops. It answers a dequeue exactly five cycles after
accepting it, as the queue manager does, and in the ``random``, ``share`` and
``reset`` tests up to three cycles later. It presents the events of a slot
no earlier than one cycle after the responses of that slot. The output
segmentation model applies random backpressure. Every command is checked
against the packet that the model dequeued, so every packet leaves exactly
once and in queue order, and every queue must drain at the end. The DRR bound is checked
from the command stream alone.

============  =================================================================
Test          What it covers
============  =================================================================
random        Random quanta, arrivals, push-outs, processor queues, credits and backpressure, counters
share         32 backlogged interfaces with random quanta, the bytes after every turn within the bound above
mixed         250 interfaces of 9,216-byte packets beside one of 64-byte packets, all at the default quantum
rate          Cycles per decision on one queue of 64-byte packets
reset         Reset in mid-traffic, a register read in the first cycle after reset, restart
============  =================================================================

The mixed test allows every interface to differ from 1/251 of the bytes by
two overdrafts (55,296 bytes). The small interface received 0.00398 of the
bytes over twenty runs of its commands, which is about 143 of its packets per
72,000 line cycles, and every large interface received exactly its share.
With its quantum at one maximum packet, a large interface sends three packets
in one turn and nothing in the next two, while it pays off the overdraft.
Every test runs at the default build in both simulators.
