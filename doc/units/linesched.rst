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

Each interface has a token bucket in bytes with 20 fractional bits, and every
packet sent on the line is charged with its length plus the interface's
framing overhead. The tokens are brought up to date whenever the interface is
visited: by the refresh, which visits one interface in every even cycle so
that each is visited once in a round of ``2 * CFG.num_if`` cycles (512 at the
default build), and by the start of each of its turns, in an odd cycle. A
visit adds the cycles elapsed since the interface's last visit times its rate
and caps the bucket at the burst limit. The cycles are counted from a stamp
per interface, and the product comes from a multiplier with a register on
each side, so the tokens are written three cycles after the visit reads the
shaper word. The odd cycles that no turn takes go to the table window, and
those that it leaves to visits of the interfaces whose tokens are negative,
taken round robin. An interface that runs negative is therefore brought up
to date within a few cycles of the moment its tokens allow it to send, and
not only at its refresh. The bits of each product below the tokens'
resolution are kept per interface and added at the next visit, so frequent
visits lose nothing.

A reserved flow's packet is charged when it is popped, with the head length
that its tag was made from, and is given back if its dequeue returns ``err``.
A best-effort packet is charged when its dequeue response returns, because
its length is not known before. An interface with negative tokens is not
served, and a shaper that is off never holds an interface back.

The tokens between visits can only lag the exact count, so a shaped
interface runs ahead of its rate by at most one packet and the rounding of
the rate field (2^-28 bytes per cycle), measured from the first time that its
bucket runs negative. A burst limit of one maximum packet is enough, because
an interface at 10 Gb/s gathers at most 8,000 bytes in the longest gap
between visits at the default build. Quanta
taken from the rates (``LINE_ROUND``) must still stay below the burst limit,
because the tokens of a whole round are gathered while the other interfaces
take their turns. A rate written to the table applies from the interface's
last visit, so up to one refresh round is counted at the new rate.

A best-effort packet is charged only when its response returns, so while
best-effort packets of a shaped interface are uncharged, the scheduler makes
no further decision on that interface unless its bucket covers every one of
them. Each is counted at the longest best-effort length that the interface
has seen since reset (9,216 bytes before the first) plus the framing
overhead. A length is seen when a response returns it, and a cycle after a
response names it as the next packet of its queue. Before an interface has
seen its longest packet, each packet in flight that is longer than every
length seen is counted short by the difference, so the interface can run
further ahead by up to five such differences (three dequeues in flight and
two waiting for the port). Note that an interface that has sent one long
best-effort packet keeps counting its short ones at that length, so at a high
rate with short packets it can fall below its rate while it waits for their
responses.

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

A popped reserved flow goes back into the calendar in the same pass, with
the tag of its next packet, made from the lengths that the scheduler holds
ahead (see "Pipelined calendar"). A flow that holds no second length waits out
of the calendar until its next length arrives, and a flow whose queue runs
empty leaves it. No pop waits for a dequeue response.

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

Each interface also has a second bank of 64 level-0 buckets for the next
span. An insert into a span ahead of the cursor's claims the bank when it is
empty and no client of levels 1 and 2 lies in an earlier span, and every later
insert into that span goes straight to the bank. The cursor's span is never
the bank's.

A pop takes the head of the lowest occupied level-0 bucket. When level 0 is
empty and no client of levels 1 and 2 lies in a span before the bank's, the two
banks swap in the cycle of the pop and the bank's span becomes the cursor's,
with no moves. Otherwise the lowest occupied level-1 bucket (or the next
level-2 bucket after the cursor, wrapping) becomes the cursor's span, and its
clients are moved down one per cycle before the pop goes on. Moves therefore
always finish before any bucket they feed is served. Opening the level-2
bucket whose first span is the bank's also swaps the banks.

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

Exact SCFQ itself does not hold the reserved-flow target (0.5% of each
reservation or one maximum packet over 200,000 cycles) over every window.
SCFQ can leave a flow behind its GPS service by one of its own packets plus
its share of one maximum packet of every other backlogged client. For the
fastest flow of the reserved-flow test (a share of 0.104 beside 63 other
flows of 1,500-byte packets) that is up to 11,300 bytes, against an
allowance of 1,500. The bytes that a flow sends in a window differ from its
reservation by the change of this lag between the window's ends, so on an
unlucky window exact SCFQ on the same arrivals misses the allowance too. The
testbench therefore reports exact SCFQ's figure on the same window beside the
design's.

Pipelined calendar
~~~~~~~~~~~~~~~~~~

One decision per 4.1 cycles is what 64-byte packets at 10 Gb/s need. This
section specifies the calendar that gives it. The lengths held ahead, the
decisions that put a popped flow back in the same pass, and a second level-0
bank for the next span (see "Calendar") are built. The four-stage pipeline of
overlapping commands and the background moves are not, so the calendar still
carries out one command at a time, as "Built calendar" below describes, and
misses the target (see the known-issues list and "Throughput").

Lengths held ahead
^^^^^^^^^^^^^^^^^^

The scheduler keeps up to three packet lengths of every reserved flow in a
lengths store (4K words of three 14-bit lengths, a 2-bit count, a bit that
marks a flow waiting for its next length and a bit that marks lengths cleared
or set anew by an event or response since the flow's last pop, behind a RAM
wrapper, RAM identifier 72). The lengths are those of the first packets
of the flow's queue that the scheduler has not popped yet, in queue order.
Each packet's length arrives exactly once, and the store appends it:

=========================================================  ======================================
Source                                                     Length appended
=========================================================  ======================================
Event with ``nonempty`` set and ``join_valid`` clear       ``head_len`` (the queue was empty)
Event with ``join_valid`` set                              ``join_len`` (the queue holds 2 or 3)
Dequeue response with ``ahead_valid`` set                  ``ahead_len`` (the third packet)
=========================================================  ======================================

A pop takes the first length off. Because the queue manager delivers a
queue's events and responses in the order in which it applied them, a flow
with ``k`` dequeues in flight holds the lengths of its first ``3 - k``
unpopped packets, or of all of them when fewer are queued. A flow popped
with at most one dequeue already in flight therefore always holds the length
of its next packet when it has one. An event that empties a queue
(``nonempty`` clear) clears its count, and so does a response with ``err``
set and ``next_valid`` clear (a queue found empty, as after its state word
broke). A response with ``err`` and ``next_valid`` set lost its head packet
and appends its ``ahead_len`` like any other. The store takes one operation
per cycle, and an operation on a flow whose word is still being written takes
the written word by forwarding. Responses go first, then events (which are
only taken in cycles without a response), then the calendar, whose pop waits
a cycle for them. An append arriving with a pop is therefore applied first.
It finds room, because a response's append ends a dequeue in flight and a
join event's packet is at most the third of its queue. A word read
uncorrectable is taken as empty, and the interface of its flow is marked
broken like that of an uncorrectable flow state word.

Decisions
^^^^^^^^^

A popped reserved flow goes back into the calendar in the same pass with the
tag ``F + L2 * inv_weight``, where ``F`` is its popped tag and ``L2`` the
second length in its store. The dequeue is sent at once, and no decision
waits for a response. A flow that holds no second length leaves the
calendar. If its queue holds more packets, the next length reaches it by a
response or a join event, and the flow then goes back with ``F + L *
inv_weight``, because it never stopped being backlogged. An event with
``nonempty`` set and ``join_valid`` clear brings a flow back with
``max(F, V) + L * inv_weight``, as before. A pop of a flow whose count is
zero, which only a flushed queue gives, sends no dequeue and drops the flow
from the calendar.

A flow leaves with a packet still queued only when it was popped with two
dequeues in flight, or while a join event of its queue was not yet taken (the
queue manager then holds the flow's dequeue). In both cases the three
dequeues in flight of its interface let at most two other clients be popped
before it is back. This is the same allowance as the two packets that the
jitter bound gave for pops during a flow's dequeue in flight, and the floor
rule and its comparison modulo ``2^18`` are removed. The clients popped
meanwhile can lie far ahead, though, and the flow then comes back behind the
cursor, into the cursor's bucket, which is served last in, first out. Two
such flows can then leave out of tag order past the bound, which is a known
issue and not closed. The best-effort aggregate keeps its rules. It goes back at once
after a pop with its returned bytes charged, and can have up to three
dequeues in flight.

Each calendar entry that a pop or an activation places while the store holds
the length after the entry's own packet also carries the tag of that next
packet, in a RAM of its own beside the flow state (RAM identifier 73). A pop
places the flow with that tag at once, without waiting for the product,
unless the flow's lengths have been cleared or set anew since the
entry was made. Any other pop of a reserved flow forms the product first,
which costs one cycle. A write of ``inv_weight`` applies to a flow's tags from
its packet after next.

Commands and stages
^^^^^^^^^^^^^^^^^^^

The stages below are not built. The calendar is to take one command per
cycle: a pop, an insert (an activation or a reinsert), a move or an advance
of the virtual time. Each passes four stages.

=====  ===============================================================================================
Stage  Work
=====  ===============================================================================================
C0     Interface word from its RAM, or from a later stage by forwarding. A pop finds the first
       occupied level-0 bucket, and an insert places its bucket number under the cursor.
C1     Head RAM read of the bucket. An insert sets the bucket's occupancy bit.
C2     The head is registered. A pop reads the client's flow word, lengths and parameters.
C3     A pop writes the bucket's new head and clears the occupancy bit when the client was the
       last. An insert writes its flow word (tag, link to the old head) and the head.
=====  ===============================================================================================

Commands of different interfaces overlap freely. Two commands of one
interface follow these rules, and everything else between them is forwarded
from the later stages:

* A pop is accepted two cycles after the previous pop of its interface when
  both take the same bucket, and takes the earlier pop's link as its client.
* A pop may take a later bucket than a pop in flight only when that pop's
  reinsert is known to land at or past it, from the bucket number of the next
  tag. Otherwise it waits until the reinsert has been placed.
* An insert into a bucket that a pop in flight is taking takes that pop's
  link as its own next, and its head write replaces the pop's.
* A pop never clears an occupancy bit that an insert of a later command has
  set.

A decision costs a pop and a reinsert, and at most two moves, so the four
command slots of a 4.1-cycle decision cover it on one interface, and
activations take the slots that decisions leave.

Background moves
^^^^^^^^^^^^^^^^

The moves below are not built, and a span that the second bank does not hold
is still opened with its moves in line with the pop. Level 0 holds 128
buckets in two halves, each covering one span of 64 buckets: the current span
and the next occupied one. An insert into either
span goes straight to level 0, and only tags further ahead go to levels 1
and 2. When the current span runs dry, the other half becomes current at
once, and the half set free takes the next occupied span after it. Its
clients are moved down from level 1 (or from level 2 through level 1) one
per free command slot while the current span is served.

An insert into a span that lies between the current span and the other half's
span goes to level 1. When the current span runs dry, the earliest occupied
span is served next, and if that span's moves are not done, the pop takes the
earliest client of that span's level-1 bucket in list order. Clients of one
span are then popped in any order, so the error of such a pop is one span
(``64 * w``) instead of one bucket. With 63 equal light flows reinserted many
spans ahead, the first reinsert sets the free half to their span and the rest
go straight to level 0, so no moves are needed.

Tags, bucket numbers and span numbers are compared modulo their width, and
every client must stay within ``2^17`` buckets of the cursor, as today.

Built calendar
^^^^^^^^^^^^^^

The built calendar carries out one command at a time, as before, with three
overlaps. A reserved flow that its pop finds with a second length is placed
back by the calendar itself, in the cycle after the pop's result, or one
cycle later when its entry carries no tag for that length. The flow word of
such a flow is written a cycle after its bucket head. An insert into an
occupied bucket writes the bucket's head in the cycle after its head read and
the flow word a cycle after that, while the next command starts. Only an
insert, a retire or a drop waits for these writes, and a pop that reads the
head being written takes it by forwarding. The aggregate goes back through
the command queue as before.

A pop of the cached interface takes four cycles, so one interface makes one
decision in five cycles at best. A pop waits a cycle for the lengths store
when a response or an event uses it, and a span that the second bank does not
hold is opened with its moves, one per three or four cycles, before the pop
goes on.

Jitter bound of the pipelined calendar
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A pop that takes a client of a span whose moves are late widens ``w`` in the
bound above to ``64 * w`` for the packets popped from that span. Every other
pop keeps the bound, with the two packets of ``2 * L_max`` now also covering
the pops made while a flow is out of the calendar for its next length. The
built calendar finishes every move before it serves the span, so every pop
keeps the bound with ``w``.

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
in the calendar's RAMs and in the lengths store. An event that empties a
flow's queue (a flushed queue) clears the flow's lengths and leaves its entry
in the calendar, and the pop that finds the count zero drops the entry
without a dequeue. A response with ``err`` set gives its packet's charge back
and otherwise counts like any other response: with ``next_valid`` set it
appends its ``ahead_len``, and with ``next_valid`` clear it clears the
lengths. A flow waiting out of the calendar leaves it for good when its
lengths are cleared. A best-effort aggregate that is popped when none of its queues holds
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
``ram_err`` has eight entries: flow parameters (+0), flow state (+1), bucket
heads (+2), interface calendars (+3), interface parameters (+4) and shaper
parameters (+5) from ``RAM_ID_BASE``, then the lengths store (RAM identifier
72) and the tags of the packet after next (73) from ``RAM_ID_EXT``. An
uncorrectable word of the latter only costs the flow's next pop the
product. A table read of an
uncorrectable parameter word completes with ``err``.

When a calendar command reads an uncorrectable word from the flow state, the
bucket heads, the interface calendars or the lengths store, the interface that
the command works on is marked broken until the next reset. For an
activation, and for a lengths word that a response or an event read, that is
the interface of the flow's parameter word. The command ends without using the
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
are taken only in cycles without a dequeue response, and not in the cycle
after a reserved-flow response or event that used the lengths store, nor while
the calendar waits for the store. An event with ``join_valid`` set tells of a
packet that joined a backlogged reserved-flow queue, and its ``join_len`` is
appended to the flow's lengths, as is ``ahead_len`` of a response with
``ahead_valid`` set. A command carries the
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

The calendar carries out one command at a time, with the overlaps of "Built
calendar". A pop on the interface of the last command takes four cycles, and a
reserved flow put back by its own pop one or two more. The head of a bucket is
registered before it addresses the flow RAMs, which costs one cycle of each
pop and keeps the unit at 80 MHz. The queue manager answers
six cycles after it accepts a dequeue. A best-effort aggregate that is sent
again without a pop takes no calendar command, so best-effort traffic is
limited by the three dequeues in flight and the answer time of the queue
manager. Measured in the unit testbench with the simulator
(``make test T=<test> SIMULATORS=sim``), with the queue manager's join events
and lengths ahead in the stand-in:

.. list-table::
   :header-rows: 1
   :widths: 60 25 15

   * - Traffic
     - Test
     - Cycles per decision
   * - Every interface, flow and best-effort queue backlogged, 64-byte packets,
       ``inv_weight`` 100 to 10,000
     - ``linesched_decision``
     - 2.79
   * - The same with the aggregates weighted 100 to 10,000 and a bucket width
       shift of 10
     - ``linesched_decision_weighted``
     - 8.05
   * - One interface, 64 flows spread 1,000:1 and its weighted aggregate,
       64-byte packets
     - ``linesched_decision_one_if``
     - 7.42
   * - 63 equal light flows, each reinserted 31 spans ahead, beside one idle
       heavy flow
     - ``linesched_light63``
     - 5.61
   * - One best-effort queue of 64-byte packets
     - ``linesched_be_one_queue``
     - 2.78
   * - Three reserved flows and the aggregate whose tags stay in one bucket
     - ``linesched_same_bucket``
     - 6.10
   * - 24 reserved flows whose tags move 1 to 1,985 spans a packet
     - ``linesched_span_moves``
     - 8.60
   * - 64-byte best-effort packets at one per 4.16 cycles, each for a random
       queue of the 256 interfaces
     - ``linesched_spread``
     - 7.70

The first and ``linesched_be_one_queue`` meet the target of one decision in
4.1 cycles. In the first test the aggregates keep the ``inv_weight`` of 0
that they have after reset, so they lead their calendars and every decision
goes to best-effort queues. With the aggregates weighted, reserved flows take
most of the decisions. Each of their packets takes a pop and a return to the
calendar, at best five cycles, and the aggregate's return goes through the
command queue, so ``linesched_decision_weighted``,
``linesched_decision_one_if`` and ``linesched_light63`` miss the target. Spans
that the second bank does not hold add their moves, which is most of the cost
in ``linesched_span_moves``. A lone reserved flow of 64-byte packets sends 820
packets in 5,000 cycles with two of its dequeues in flight
(``linesched_popped_again``). The stages and background moves specified above
are what is missing.

Traffic spread over many interfaces leaves few packets queued on each, so the
fixed costs of a turn are shared by few packets. A turn that sends one
best-effort packet costs the aggregate's activation, a pop on an interface
word that is not cached, the answer of the queue manager (a turn ends only
once every response has returned), a second pop that finds the queues empty
and retires the aggregate, and the advance of the virtual time. The next turn
starts about seven cycles after the last one ends. The aggregate is sent again
while its queue still shows a packet, so such a turn also sends up to two
dequeues that return ``err``. Queued commands go before pops, so the
activations of newly backlogged interfaces also hold back the pops of the
current turn.

In ``linesched_spread`` a turn of ``k`` packets lasts about ``28 + 2.6 * k``
cycles, so the unit keeps up with one packet per 4.16 cycles only once about
22 packets are queued per interface. Over the test it sends 0.541 of the
offered line bytes (seed 1), with 28% of its line dequeues returning ``err``.
The calendar alone is busy for 4.9 cycles per packet sent, and for about 20
cycles per packet when each interface holds one packet. Turns that overlapped
while their responses are in flight would therefore still miss the rate
while the calendar carries out one command at a time.

Synthesis of the unit alone at the default build
(``SYNTH_THREADS=2 make synth-unit-linesched``) meets the 12.5 ns clock at the
slow corner with 0.09 ns to spare, by the synthesis estimate of the layout.
The latest path runs from the lengths store's macro into the calendar's tag
register of a popped flow. The unit has 235,499 cells, 37,396 of them
flip-flops. Before the lengths held ahead, the second level-0 bank and the
tags of the packet after next, it had 227,740 cells and 37,120 flip-flops,
with 0.13 ns to spare. The bucket heads now take 65,536 words in place of
49,152, and the lengths store and the tags of the packet after next take two
more RAMs of 4,096 and 4,352 words.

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
broken_lengths     A two-bit error in the lengths word of a backlogged flow of one closed interface, then opened beside eight busy interfaces, which must be marked broken and send nothing while the others drain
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
shaper_exact       Best-effort interfaces at 1 Mb/s, 100 Mb/s, 5 Gb/s and 10 Gb/s with packets of 64 to 9,216 bytes and a burst limit of one maximum packet, over 1,000,000 cycles, each rate and every departure's lead
decision_one_if    One interface, 64 flows spread 1,000:1 and the aggregate weighted, 64-byte packets, at most 4.1 cycles per decision, reserved flows at least a quarter of them
light63            63 equal light flows whose tags move 31 spans per packet and one idle heavy flow on one interface, 64-byte packets, every tag and departure checked, at most 4.1 cycles per decision
be_one_queue       10 Gb/s of 64-byte packets in one best-effort queue of one interface, at most 4.1 cycles per decision
popped_again       A lone flow of 64-byte packets, every tag checked, at least 500 packets in 5,000 cycles and at least two of its dequeues in flight at once
drain_in_flight    A lone flow whose queue empties and gets two packets back, every tag and departure checked, with two dequeues in flight when it empties at least 20 times
tag_wrap           Four flows with ``inv_weight`` 3,000,000 to 16,000,000 and packets of 64 to 9,216 bytes at a bucket width shift of 22, whose tags wrap 2^40 at least 20 times, every tag and departure checked
same_bucket        Three reserved flows with ``inv_weight`` 100 to 200 and the aggregate at 100, 64-byte packets at a bucket width shift of 22, so that every client goes back into the bucket that the next pop takes, every tag checked and every queue drained
span_moves         24 reserved flows with ``inv_weight`` 20 to 31,760, 64-byte packets at a bucket width shift of 4, whose tags move 1 to 1,985 spans a packet, so that spans are opened with moves between back-to-back pops, every tag and departure checked
spread             3,000 64-byte best-effort packets at one per 4.16 cycles, each for a random queue of a random interface, at least 0.98 of the offered line bytes per cycle from the first arrival to the last departure, every queue drained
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
once before its bucket first goes negative. The lead over the rate is
counted from the cycle in which the bucket first ran negative, over the
packets dequeued once it has come back after at least 16 cycles, by which
time every packet popped before it ran negative has been dequeued.

The queue manager's stand-in follows its contract for lengths held ahead. It
sends a join event for a packet that leaves its reserved-flow queue holding 2
or 3 packets, gives ``ahead_len`` with every dequeue response of a queue that
still holds 3, and holds the dequeue port low for a flow while one of its
joins waits or it had an arrival in the three cycles before, as the queue
manager does. Each flow draws its packet lengths from
a generator of its own, seeded from the test seed and the flow number, so
that the arrivals do not depend on the unit's timing and two designs can be
compared on the same arrivals. The script also reports exact SCFQ on the same
service: the flows' packets in order of their exact tags, with the
interface's bytes at the window's ends taken from the departure log. When it
equals the unit's figure, a miss of the reserved-flow target is the
algorithm's and not the calendar's.

Results
~~~~~~~

Every test below was run with ``make test T=<test> SIMULATORS=sim`` at the
default build, on the seeds of ``dv/linesched/tests.mk``, with the queue
manager's stand-in answering in six cycles and sending join events and
lengths ahead, and with ``SIMULATORS=verilator`` on the same seeds. The
reserved flows draw their packets from generators of their own, so both
simulators see the same reserved traffic, and the other traffic differs.

=================  ==========  ==========  ===========================================================================
Test               Simulator   Verilator   Figure (simulator)
=================  ==========  ==========  ===========================================================================
random             pass        pass
share              pass        pass
mixed              pass        pass        Small interface 0.00398 of the bytes
rate               pass        pass        2.77 cycles per decision, bound 3.0
reset              pass        pass
reserved           fail        fail        Flow 0 at 1.226 of the allowed error, the same as exact SCFQ on the same service (0.815 on a fluid server), a known failure
reserved_busy      pass        pass        Largest flow error 0.672 of the allowed error, the same as exact SCFQ on the same service (0.815 in Verilator)
shaper             pass        pass        Largest error 0.0114% of the rate, largest lead 0.852 of one packet
shaper_mixed       pass        pass        Largest error 0.014% of the rate (0.044% in Verilator), largest lead 0.754 of one packet (0.832 in Verilator)
shaper_exact       pass        pass        Largest error 0.076% at 10 Gb/s (0.26 of the allowance with 9,216-byte packets), largest lead 0.912 of one packet (0.591 in Verilator)
alternating        pass        pass        Every tag matched exact SCFQ, smallest margin to the bound 16,940 bytes
alternating_drain  pass        pass        Every tag matched exact SCFQ, smallest margin to the bound 18,432 bytes on every seed
broken             pass        pass        Both interfaces marked broken and silent, the other eight drained
broken_lengths     pass        pass        The interface marked broken and silent, the other eight drained
window             pass        pass
decision           pass        pass        2.79 cycles per decision, bound 4.1
decision_weighted  fail        fail        8.05 cycles per decision (7.98 in Verilator), bound 4.1 (a known failure)
decision_one_if    fail        fail        7.42 cycles per decision, bound 4.1 (a known failure)
light63            fail        fail        5.61 cycles per decision, bound 4.1, every tag exact (a known failure)
be_one_queue       pass        pass        2.78 cycles per decision, bound 4.1
popped_again       pass        pass        820 packets in 5,000 cycles, two dequeues in flight, every tag exact
drain_in_flight    pass        pass        712 refills with two dequeues in flight, all 1,424 tags exact
tag_wrap           pass        pass        Tags wrapped 48 times, all 1,887 exact, smallest margin to the bound 1,139 bytes
same_bucket        pass        pass        6.10 cycles per decision, every tag exact, every queue drained
span_moves         pass        pass        8.60 cycles per decision, every tag exact, smallest margin to the bound 128 bytes
spread             fail        fail        0.541 of the offered line bytes, 7.70 cycles per decision (0.530 and 7.85 in Verilator)
catchup            pass        pass        New flows' tags at most 16,000 below exact SCFQ (24,000 allowed)
round              pass        pass        Shares 0.098, 0.203, 0.305 and 0.394 against 0.1, 0.2, 0.3 and 0.4 (0.100, 0.201, 0.296 and 0.402 in Verilator)
drr                pass        pass        Largest distance 4,206 bytes from the fair share and 4,500 from the reference, 4,500 allowed
flush              pass        pass        81 and 108 queues flushed on seeds 1 and 2 (101 and 99 in Verilator)
=================  ==========  ==========  ===========================================================================

The reserved-flow target (within 0.5% or one maximum packet of each
reservation over 200,000 cycles) is missed on seed 1 of
``make test T=linesched_reserved`` by flow 0, whose bytes equal those of
exact SCFQ on the same service, and met by ``T=linesched_reserved_busy``. The
shaper target (0.05% plus one packet) is met at every rate for best-effort
and reserved traffic, measured by ``make test T="linesched_shaper
linesched_shaper_mixed linesched_shaper_exact"``.
At the top level, ``make test T=top_sched_alternating`` passes in both
simulators, and the other top-level scheduler tests are listed in the
verification results.
