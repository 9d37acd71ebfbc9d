Line scheduler
--------------

The line scheduler (``mzp_linesched``) picks the packets that leave on the
line and processor ports. It learns which queues hold packets from the queue
manager's line events, dequeues through the line dequeue port of the queue
manager, and hands each returned descriptor to output segmentation.

On the line, interfaces take turns by deficit round robin, and an interface
whose token-bucket shaper has gone negative is skipped. Inside an interface,
self-clocked fair queueing (SCFQ) serves its reserved flows and its
best-effort aggregate, which is one SCFQ client that shares out its turns
among the interface's four best-effort queues by deficit round robin in
bytes. Clients are sorted by finish tag in a
calendar of buckets, an approximate radix sort whose only error is bounded
below. The processor port serves its queues round robin, each held to an
outstanding-packet window.

Interface selection
~~~~~~~~~~~~~~~~~~~

The scheduler visits the interfaces that have a client in their calendar and
a shaper that is not negative, in increasing order, wrapping after the last.
When a turn starts, the interface's deficit is its quantum less the overdraft
it carried from its last turn. While the deficit is above zero, the shaper is
not negative and the calendar holds a client, the scheduler pops the client
with the lowest finish tag and dequeues its next packet. Each returned packet
takes its length (``desc.len``) off the deficit. The turn ends once every
response has returned and the deficit is spent, the shaper is negative or the
calendar is empty. A negative deficit is carried to the next turn as an
overdraft, and a positive deficit is dropped.

Up to three dequeues of the current interface can be in flight, so a turn can
overshoot its deficit by at most three packets. For an interface that stays
backlogged, the bytes served after ``k`` turns lie in
``[k * Q, k * Q + 3 * 9216)``, where ``Q`` is its quantum, as long as ``Q`` is
larger than the largest overdraft (27,648 bytes). The default quantum is one
maximum packet (9,216 bytes), and a quantum of 0 keeps an interface from
being served.

The quanta can follow the shaper rates instead, which bounds a round. With
``LINE_ROUND`` set to ``r`` (1 to 13), an interface whose shaper is on takes
its rate times ``2^r`` cycles as its quantum, so a round of every backlogged
interface lasts about ``2^r`` cycles while the shapers add up to no more
than the line. The quantum is read with the shaper word at the start of the
turn, which costs one more cycle, and turns start only in the odd cycles in
which the shaper's RAM is free for them. Choose ``r`` so that every such
quantum stays below its interface's burst limit, or a turn ends early when
the bucket runs dry. Interfaces without a shaper, and every interface while
``LINE_ROUND`` is 0, take the quantum of their interface word.

Shapers
~~~~~~~

Each interface has a token bucket in bytes with 20 fractional bits. Tokens
are added in turn, one interface in every even cycle, so that every
interface is refreshed once in each round of ``2 * CFG.num_if`` cycles (512
at the default build). The odd cycles go to the start of a turn and to the
table window. A refresh
adds ``rate * 2 * CFG.num_if`` and caps the bucket at the burst limit. Every
packet sent on the line is charged with its length plus the interface's
framing overhead. A reserved flow's packet is charged when it is popped, with
the head length that its tag was made from, and is given back if its dequeue
returns ``err``. A best-effort packet is charged when its dequeue response
returns, because its length is not known before. An interface with negative
tokens is not served, and a shaper that is off never holds an interface back.

The burst limit must be at least one round's worth of tokens plus one maximum
packet, or the cap throws tokens away and the interface runs below its rate.
At 10 Gb/s and the default build that is 8,000 plus 9,216 bytes.

The long-run rate is exact to the resolution of the rate field (2^-28 bytes
per cycle). A best-effort packet is charged only when its response returns,
so while best-effort packets of a shaped interface are uncharged, the
scheduler makes no further decision on that interface unless its bucket
covers every one of them. Each is counted at the longest best-effort length
that the interface has seen since reset (9,216 bytes before the first) plus
the framing overhead. A length is seen when a response returns it, and a
cycle after a response names it as the next packet of its queue. Measured
from its first departure, a shaped interface then runs ahead of its rate by
at most one packet and the tokens of one refresh round, with best-effort
packets of any mix of lengths, and reserved traffic the same, once it has
seen its longest best-effort packet. Before that, each packet in flight that
is longer than every length seen is counted short by the difference, so the
interface can run further ahead by up to five such differences (three
dequeues in flight and two waiting for the port). Note that an interface
that has sent one long best-effort packet keeps counting its short ones at
that length, so at a high rate with short packets it can fall below its rate
while it waits for their responses.

Fair queueing
~~~~~~~~~~~~~

Every reserved flow (one reserved-flow queue in the queue manager) belongs to
one interface, which its flow parameter word names. The finish tag of a
flow's head packet is ``max(F, V) + L * inv_weight`` when the flow becomes
backlogged (from an event, with ``L`` its ``head_len``) and
``F + L * inv_weight`` when it stays backlogged (with ``L`` the ``next_len``
of the dequeue response). ``F`` is the tag of the flow's last packet and
``V`` is the tag of the packet last popped on the interface. ``inv_weight``
is a per-flow parameter, so no division is needed. Choose ``inv_weight``
inversely proportional to the flow's reservation, below 2^24. Tags are 40
bits wide and compared modulo 2^40.

The best-effort aggregate of an interface is charged after it sends. It
enters the calendar at ``max(F, V)`` and goes back into it as soon as it is
popped, with the bytes of its packets whose responses have returned times its
own ``inv_weight``. Its share of the interface therefore follows its weight,
and it can have up to three dequeues in flight. Its parameter word is at flow
address ``CFG.num_flows + i`` for interface ``i``, and its interface field is
ignored.

While no reserved flow of the interface is in flight and the aggregate has
fewer than 9,216 bytes returned and not yet charged, the aggregate is sent
again without a pop in two cases. The first is when it is the only client in
the calendar. The second is when the reinsert after its last pop put it at
the head of the first occupied bucket, and its tag plus the most bytes it can
have uncharged (five maximum packets, 46,080 bytes, times its
``inv_weight``) stays inside that bucket. In both cases a pop could return
nothing else, so the order is that of the calendar. The aggregate is sent
again only after it has been popped once in the same turn. The bytes are
charged to its tag at the next pop, which comes once the debt reaches 9,216
bytes or a command other than an advance reaches the calendar.

``V`` follows these dequeues. Before the calendar takes an activation, and
when the turn ends, the scheduler advances the interface's ``V`` to the
aggregate's tag plus its returned bytes times its ``inv_weight``. A flow that
becomes backlogged meanwhile therefore starts from the aggregate's last
returned packet, as it would after a pop. ``V`` never moves back, so a pop
sets it to the popped tag only when that tag is later.

Best-effort queues
~~~~~~~~~~~~~~~~~~

Each time the aggregate is popped or sent again, one of the interface's four
best-effort queues sends a packet. The scheduler stays on a queue while its
deficit is above zero and takes the length of every returned packet off it.
Once the deficit is spent, the next queue that holds a packet (in increasing
order, wrapping) becomes current and its quantum is added to its deficit. A
queue found empty loses its deficit. Up to three of a queue's packets can be
in flight when its deficit runs out, so a deficit can fall up to three
packets below zero, and the queue makes this up at its next visit. The
quantum in bytes is set per interface (bits 47:32 of its interface word).
The reset value of 0 gives one packet to each queue in turn.

Set the quantum to at least the largest best-effort packet of the
interface. With a smaller quantum, a queue's debt is held at 27,648 bytes
(three maximum packets) and large packets gain on small ones. With every
queue backlogged, each queue's bytes stay within one quantum plus one packet
of a quarter of the interface's best-effort bytes.

The pointer and the four deficits are kept in the interface's calendar word.
The scheduler takes them from the turn's first pop of the aggregate, keeps
them while the turn lasts, and writes them back with the advance of the
virtual time at the end of the turn.

A popped flow is out of the calendar until its response returns with the
length of its new head. It cannot come back with a tag below its old tag plus
one minimum packet (64 bytes) times its ``inv_weight``. No client whose
bucket lies past that floor is popped while the flow is out, so the in-flight
dequeues never let a client overtake a flow with a lower tag. Nor is a span
opened that starts past the floor, because the flow would then come back
behind the cursor. Every such flow would share the cursor's bucket, which is
served last in, first out, and one of them could be sent again and again
ahead of the others. A pop that had to load the interface's calendar word or
open new buckets gives up when a response came in meanwhile, and so does a
pop that finds only spans past the floor. It is tried again once that flow
is back in the calendar.

The floor is compared with the cursor in bucket numbers modulo ``2^18``. A
floor more than half the calendar ahead of the cursor, which a flow with a
large ``inv_weight`` can reach, reads as behind it. Pops and span openings
then wait for that flow's response, which costs throughput but never lets a
client past the floor.

Calendar
~~~~~~~~

Each interface has a calendar of three levels of 64 buckets. A tag falls into
bucket number ``b = (T >> s) mod 2^18``, where ``s`` is the interface's
bucket width shift (0 to 22), so one bucket spans ``w = 2^s`` tag units. Level
0 holds the 64 bucket numbers that share the upper 12 bits of the cursor,
level 1 the rest of the current span of 4,096, and level 2 everything
further ahead, by the upper 6 bits. The cursor is the bucket last popped. A
client sits in exactly one bucket, as a list that is popped and pushed at its
head. A tag behind the cursor goes into the cursor's bucket.

A pop takes the head of the lowest occupied level-0 bucket. When level 0 is
empty, the lowest occupied level-1 bucket (or the next level-2 bucket after
the cursor, wrapping) becomes the cursor's span, and its clients are moved
down one per cycle before the pop goes on. Moves therefore always finish
before any bucket they feed is served.

All clients of an interface must stay within 2^17 buckets of the cursor, so
choose ``s`` with ``9216 * max(inv_weight) < 2^(17 + s)``, or with the
largest packet that the interface carries in place of 9,216. A larger ``s``
widens the bound below. Change ``s`` only while the interface has no
backlog.

Jitter bound
~~~~~~~~~~~~

The calendar pops clients in order of bucket number and in any order inside
a bucket. Every packet popped before a reserved packet ``p`` with finish tag
``T`` therefore has a tag below ``T + w``, except for the packets of at most
two other clients that were popped while ``p``'s own previous packet was in
flight. An aggregate that is sent again without a pop while it heads the
first bucket keeps the fully charged tags of those packets inside that
bucket, so they fall below ``T + w`` like the tags of any other client there.
With ``B(X)`` the bytes of the interface's packets whose exact SCFQ
tags are at most ``X``, the bytes that the interface sends up to and
including ``p`` are at most

``B(T + w + D) + 2 * L_max``

where ``L_max`` is the largest packet on the interface. ``D`` is zero while
no client becomes backlogged. A client that does starts from ``V``, which
misses the aggregate's dequeues still in flight (after a pop as after a
packet sent again), so its tags can lie up to
``D = 3 * L_max * inv_weight`` of the aggregate below exact SCFQ. At the interface's
rate ``R`` (bytes per cycle), ``p`` leaves no later than exact SCFQ lets the
last packet with a tag of at most ``T + w`` leave, plus ``2 * L_max / R``.
With ``N`` clients whose ``1/inv_weight`` add up to ``S``, this is at most
``(w * S + (N + 2) * L_max) / R`` after the exact SCFQ departure of ``p``.
In the reserved-flow test (``w = 2^17``, 64 flows, 1,500-byte packets,
2.5 Gb/s) the bound is 25,400 cycles (318 us).

Processor port
~~~~~~~~~~~~~~

The processor queues are served round robin, one dequeue in flight per queue
and at most two in all. Each queue counts the packets sent and not yet
credited (``PROC_OUTSTANDING``). A queue whose count has reached its window
(``PROC_WINDOW``) is not served, and a window of 0 turns the limit off. The
count is lowered, one cycle after they arrive, by the credit events from
resolution (``proc_credit_*``) and by writes to ``PROC_CREDIT``. Credits beyond the count set it to zero and are
counted in the statistics counter 0x3C0 (``stat_excess``), which is the only
count of them. A dequeue response with ``err`` set gives its
packet back. The dequeue port alternates between the line and processor
streams when both have a dequeue to send.

Queue state
~~~~~~~~~~~

The scheduler keeps one bit per best-effort and processor queue, set by
events and by ``next_valid`` of dequeue responses, and applied in that order
when both arrive in one cycle. A reserved flow's state is kept with its tag
in the calendar's RAMs. An event that empties a flow's queue (a flushed
queue) leaves the flow in the calendar, and its next dequeue returns ``err``
and retires it. A response with ``err`` set produces no command and retires
a flow. A best-effort aggregate that is popped when none of its queues holds
a packet leaves the calendar, and an event or response that finds a packet
brings it back.

Tables
~~~~~~

The scheduler owns table identifiers 56 to 59 (``TBL_OWN_SCHED``). Words are
written and read through the table window. An access is taken into a
register in the cycle after the one before it was answered, and is answered
two cycles after it reaches its RAM. A flow-parameter read can wait one cycle
for its RAM, and a shaper read up to three, because it takes only odd cycles
and gives way to the start of a turn. An access to identifier 59, or past
the end of a table, completes with ``err``.

==========  ==============================================================================  ========================================================================
Identifier  Address                                                                         Word
==========  ==============================================================================  ========================================================================
56          Flow, 0 to ``CFG.num_flows - 1``, then one best-effort aggregate per interface  Bits 23:0 ``inv_weight``, bits 31:24 interface
57          Interface                                                                       Bits 15:0 quantum in bytes (reset 9,216), bits 23:16 framing overhead in bytes, bits 28:24 bucket width shift ``s``, bits 47:32 best-effort queue quantum in bytes
58          Interface                                                                       Bit 0 shaper on, bits 32:1 rate in bytes per cycle with 28 fractional bits, bits 48:33 burst limit in bytes
==========  ==============================================================================  ========================================================================

Every field reads back as written, and every field is zero after reset
except the quantum. A parameter write takes effect for the next tag, turn or
refresh that reads it. A barrier (``tbl_barrier_req``) is answered once the
calendar command in progress has finished, or in the next cycle when there is
none.

Ports
~~~~~

Besides the common signals and the table window, the unit has these ports.
``ram_err`` has six entries from ``RAM_ID_BASE``: flow parameters (+0), flow
state (+1), bucket heads (+2), interface calendars (+3), interface parameters
(+4) and shaper parameters (+5). A table read of an uncorrectable parameter
word completes with ``err``.

When a calendar command reads an uncorrectable word from the flow state, the
bucket heads or the interface calendars, the interface that the command works
on is marked broken until the next reset. For an activation that is the
interface of the flow's parameter word. The command ends without using the
word, and a pop returns nothing. A broken interface shows no client, so it
takes no further turn, and every later pop, return or advance of its calendar
is dropped, as is every activation of its clients. Dequeues already in flight
complete, and their packets are sent. The packets left in its queues stay in
the queue manager. Other interfaces are not affected. ``BROKEN_IFACES``
counts the interfaces marked, and ``BROKEN_LAST`` holds the last one. An
error found by the scrub is reported through ``ram_err`` only, because no
command has used the word.

=======================  =========  ======================  =======================================================
Port                     Direction  Payload                 Rule
=======================  =========  ======================  =======================================================
``tbl_barrier_req``      in         pulse                   Barrier request of the table-update sequencer
``tbl_barrier_done``     out        pulse                   Barrier answered, in request order
``evt_*``                in         ``mzp_qevent_t``        valid/ready, from the queue manager's ``line_evt``
``deq_*``                out        ``mzp_deq_req_t``       valid/ready, to the queue manager's ``line_deq``
``rsp_valid``, ``rsp``   in         ``mzp_deq_rsp_t``       From ``line_rsp``, in request order, no ready
``line_cmd_*``           out        ``mzp_seg_cmd_t``       valid/ready, to the line stream of output segmentation
``proc_cmd_*``           out        ``mzp_seg_cmd_t``       valid/ready, to the processor stream
``proc_credit_*``        in         queue (6), count (4)    valid/ready, window credits from resolution
=======================  =========  ======================  =======================================================

Every input ready is low and no dequeue is sent while ``run`` is low. Events
are taken only in cycles without a dequeue response. A command carries the
response's ``desc`` and ``qid``, with ``resume`` and ``burst_last`` clear,
and commands of each stream keep the order of their responses. Each stream
has a four-entry command FIFO, and a dequeue is only sent while the FIFO has
room for every response in flight, so the responses, which have no ready, are
never lost.

Registers
~~~~~~~~~

The registers are listed in the register reference. Counters are 32 bits and
wrap. A register access is answered one cycle after the request, and an
offset that no register decodes completes with ``err``.

Requests that meet
~~~~~~~~~~~~~~~~~~

=====================================================  ==============================================================
Meeting                                                Outcome
=====================================================  ==============================================================
An event and a response for one queue in one cycle     The event waits until the response's work is queued, so the response decides first.
A table write and a calendar command                   The command sees the old or the new word.
A table read and a parameter lookup                    The lookup goes first and the read takes the next cycle.
A credit event and a ``PROC_CREDIT`` write             The write is taken and the event waits a cycle.
A credit and a dequeue of one processor queue          The credit is applied first, then the dequeue is counted.
Line and processor dequeues in one cycle               They alternate, one per cycle.
=====================================================  ==============================================================

Throughput
~~~~~~~~~~

The calendar carries out one command at a time. A pop on the interface of the
last command takes four cycles, and a return to the calendar one or two. The
head of a bucket is registered before it addresses the flow RAMs, which costs
one cycle of each pop and keeps the unit at 80 MHz. The queue manager answers
six cycles after it accepts a dequeue. A best-effort aggregate that is sent
again without a pop takes no calendar command, so best-effort traffic is
limited by the three dequeues in flight and the answer time of the queue
manager. Measured in the unit testbench with the simulator
(``make test T=linesched_decision``, ``T=linesched_decision_weighted`` and
``T=linesched_rate``), where Verilator gives the same figures except 8.94
for the weighted aggregates:

=====================================================================================================  ===================
Traffic                                                                                                Cycles per decision
=====================================================================================================  ===================
Every interface, flow and best-effort queue backlogged, 64-byte packets, ``inv_weight`` 100 to 10,000  2.79
The same with the aggregates weighted 100 to 10,000 and a bucket width shift of 10                     8.83
One best-effort queue of 64-byte packets                                                               2.77
=====================================================================================================  ===================

The first and the last meet their targets (4.1 and 3.0). In the first test
the aggregates keep the ``inv_weight`` of 0 that they have after reset, so
they lead their calendars and every decision goes to best-effort queues. With
the aggregates weighted, reserved flows take 94% of the decisions. Each of
their packets takes a pop and a return to the calendar, which carries out
one command at a time, and a pop behind a flow in flight waits for that
flow's response, so the second test misses the target of one decision in 4.1
cycles.

Synthesis of the unit alone at the default build
(``SYNTH_THREADS=1 make synth-unit-linesched``) meets the 12.5 ns clock at the
slow corner with 0.09 ns to spare, by the synthesis estimate of the layout.
The latest paths run from the calendar's interface register through the
floor comparison of a pop into the enable of a bucket-head macro. The unit
has 201,903 cells, 32,022 of them flip-flops, of which 9,472 hold the shaper
tokens and 3,840 the longest best-effort length of each interface.

Verification
~~~~~~~~~~~~

The testbench in ``dv/linesched`` holds a model of the queue manager and of
output segmentation, as before, with reserved-flow queues added. Every
command is checked against the packet that the model dequeued, so every
packet leaves exactly once and in queue order, and every queue must drain at
the end. The DRR bound is checked from the command stream alone.

For reserved flows the testbench keeps an exact SCFQ model with plain integer
tags. It checks the tag of every reserved dequeue (read from the unit's
``deq_tag``) against the model, and every reserved departure against the
bound above, computing ``B(X)`` from the model's tags of every packet on the
interface. It also checks each flow's bytes against its GPS share and each
shaped interface's bytes against its rate. The script
``dv/linesched/accuracy.py`` (NumPy) reads the departure log that the test
writes, and checks the rate errors and every departure against its GPS time
plus the SCFQ and calendar bound on its own.

=================  ==========================================================================================
Test               What it covers
=================  ==========================================================================================
random             Random quanta, shifts, weights, arrivals to best-effort, flow and processor queues, push-outs, credits and backpressure, table reads and errors, barriers while idle and under traffic, counters
share              32 backlogged interfaces with random quanta, the bytes after every turn within the bound above
mixed              250 interfaces of 9,216-byte packets beside one of 64-byte packets, all at the default quantum
rate               Cycles per decision on one best-effort queue of 64-byte packets, at most 3.0
reset              Reset in mid-traffic, a register read in the first cycle after reset, initialization, restart
reserved           64 flows with reservations spread geometrically 1,000:1 on a 2.5 Gb/s interface, every tag and departure checked, each flow's bytes over 200,000 cycles
reserved_busy      The same with 15 other interfaces backlogged
shaper             Interfaces at 1 Mb/s, 10 Mb/s, 100 Mb/s, 1 Gb/s, 2.5 Gb/s and 10 Gb/s with 20 bytes of overhead, over 1,000,000 cycles, and every departure's lead over the rate
broken             Two-bit errors in the calendar word of one closed interface and in the state word of the only flow of another, both then opened beside eight busy interfaces, which must be marked broken and send nothing while the others drain
shaper_mixed       Best-effort interfaces at 1, 5 and 10 Gb/s with 20 bytes of overhead and packets of 64 to 1,500 bytes, over 1,000,000 cycles, and every departure's lead over the rate
alternating        A flow alternating 9,216 and 64-byte packets among three others, every tag and departure checked
alternating_drain  Three flows queued before a 5 Gb/s interface opens, with a bucket width shift of 10 and ``inv_weight`` 5,000, 1,000 and 4,000, the slowest alternating 9,216 and 64-byte packets from a 9,216-byte head, until every queue is empty, every tag and departure checked
window             A processor queue held at a window of 3, reopened by credit events and by ``PROC_CREDIT``, seven excess credits counted
decision           Every interface, flow and best-effort queue backlogged with 64-byte packets, at most 4.1 cycles per decision
decision_weighted  The same with the aggregates weighted 100 to 10,000 and every interface's bucket width shift at 10, at most 4.1 cycles per decision, with reserved flows taking at least a quarter of the decisions
round              Four interfaces shaped at 2.5, 5, 7.5 and 10 Gb/s on a line that takes a command in 1% of the cycles, with ``LINE_ROUND`` at 11, every turn's bytes against the quantum computed from the rate
drr                Four best-effort queues of 64, 300, 1,000 and 1,500-byte packets on one interface with a quantum of 3,000 bytes, each queue's bytes after every departure
catchup            An aggregate sent again without a pop, a reserved flow in the next bucket, and four flows that become backlogged while the aggregate has 3,000 to 4,000 bytes uncharged, every reserved tag and departure checked
flush              The random test with flow, best-effort and processor queues emptied by flush events (``nonempty`` clear) in the slots of push-outs, each dequeue of an emptied queue answered with ``err``, and one flow on the last interface
=================  ==========================================================================================

In the ``catchup`` test every client has 1,000-byte packets, so the testbench
computes exact SCFQ in closed form. A new flow starts at the aggregate's
bytes dequeued when its event is taken, times the aggregate's
``inv_weight``. Its tags must lie at most ``D`` below exact SCFQ, the
reserved flow's tags must match exactly, and every reserved departure is
checked against the bound with ``D``.

In the ``drr`` test the testbench checks each queue's bytes after every
departure of the interface against a quarter of the interface's bytes, and
against a reference deficit round robin that has sent as many bytes and
starts at the same queue. Both must stay within one quantum plus one packet.

The ``rate`` test was written for the scheduler without SCFQ and is kept with
its bound. The ``random`` and ``reset`` tests were changed only where the
specification changed: quanta are now table words, and the register read in
the first cycle after reset reads ``PROC_WINDOW0``. Every test runs at the
default build.

The reserved-flow window starts 100,000 cycles after the interface starts
sending, so that it measures the interface in steady state. The shaper error
is measured from a shaper's fourth packet, after the packets that leave at
once before its bucket first goes negative.

Results
~~~~~~~

Every test below was run with ``make test T=<test> SIMULATORS=sim`` (the
simulator) and ``SIMULATORS=verilator`` at the default build, on the seeds of
``dv/linesched/tests.mk``, with the queue manager answering in six cycles.
The two simulators draw different random packets, so their figures differ.
Seed 6 of ``random`` reached a floor more than half the calendar ahead of the
cursor while a span was opened.

=================  ==========  ==========  ===========================================================================
Test               Simulator   Verilator   Figure (simulator)
=================  ==========  ==========  ===========================================================================
random             pass        pass
share              pass        pass
mixed              pass        pass        Small interface 0.00398 of the bytes
rate               pass        pass        2.77 cycles per decision, bound 3.0
reset              pass        pass
reserved           pass        pass        Largest flow error 0.75 of the allowed error, where exact SCFQ reaches 1.15 (0.76 in Verilator, exact SCFQ 0.85)
reserved_busy      pass        pass        Largest flow error 0.66 of the allowed error, where exact SCFQ reaches 0.77 (0.80 in Verilator, exact SCFQ 0.72)
shaper             pass        pass        Largest error 0.026% of the rate, largest lead 0.53 of one packet and one refresh of tokens (2.97 before the hold), the same in Verilator
shaper_mixed       pass        pass        Largest lead 0.47 of one packet and one refresh of tokens (0.53 in Verilator), against 1.67 with the last returned length as the estimate and 1.26 in Verilator with the longest returned length alone
alternating        pass        pass        Every tag matched exact SCFQ, smallest margin to the bound 18,432 bytes
alternating_drain  pass        pass        Every tag matched exact SCFQ, smallest margin to the bound 18,432 bytes on every seed (in the simulator, seeds 1, 2 and 4 fail without the floor check of span openings)
broken             pass        pass        Both interfaces marked broken and silent, the other eight drained
window             pass        pass
decision           pass        pass        2.79 cycles per decision, bound 4.1, the same in Verilator
decision_weighted  fail        fail        8.83 cycles per decision (8.94 in Verilator), bound 4.1 (a known failure)
catchup            pass        pass        New flows' tags at most 16,000 below exact SCFQ (24,000 allowed)
round              pass        pass        Quanta of 8,000 to 32,000 bytes, shares 0.102, 0.197, 0.295 and 0.407 against 0.1, 0.2, 0.3 and 0.4 (0.101, 0.203, 0.304 and 0.392 in Verilator)
drr                pass        pass        Largest distance 4,206 bytes from the fair share and 4,500 from the reference, 4,500 allowed
flush              pass        pass        86 and 88 queues flushed on seeds 1 and 2 (106 and 95 in Verilator)
=================  ==========  ==========  ===========================================================================

The reserved-flow target (within 0.5% or one maximum packet of each
reservation over 200,000 cycles) is met, measured by
``make test T=linesched_reserved`` and ``T=linesched_reserved_busy``. In the
simulator the eight fastest flows came within 2.68% (1.49% with other
interfaces backlogged) of their reservations, and in Verilator within 1.62%
(2.88%), each within one maximum packet. The shaper target (0.05% plus one
packet) is met at every rate for best-effort and reserved traffic, measured
by ``make test T=linesched_shaper``, with the largest error 0.026% of the
rate.
At the top level, ``make test T=top_sched_alternating`` passes in both
simulators, and the other top-level scheduler tests are listed in the
verification results.
