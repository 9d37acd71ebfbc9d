Output segmentation
-------------------

Output segmentation (``mzp_oseg``) reads each scheduled packet back from the
buffer and sends it on the line, processor or fabric port. It has three
streams that run side by side: line, processor and fabric. Each stream takes
commands from its scheduler, walks the packet's chain of chunks, reads the
chunks from the memory port in chain order and formats the data for its
port. A stream never waits for another one. The three streams share one link
read port to the buffer manager and one release port.

Ports
~~~~~

Besides the common signals, the unit has these ports. All handshakes follow
the rules given under Unit interfaces. Stream ``s`` is indexed by ``RD_LINE``,
``RD_FABRIC`` and ``RD_PROC``.

=========================  =========  =====================  ==================================================
Port                       Direction  Payload                Use
=========================  =========  =====================  ==================================================
``line_cmd``               in         ``mzp_seg_cmd_t``      Packets for the line port, from the line scheduler
``proc_cmd``               in         ``mzp_seg_cmd_t``      Packets for the processor port
``fab_cmd``                in         ``mzp_seg_cmd_t``      Packets and resumes for the fabric, from the fabric scheduler
``dst_credit_ok``          out        one bit per port       The destination holds a credit that data may use
``ctrl_credit_ok``         out        one bit per port       A control cell to the destination would be taken
``ctrl_keep``              in         one bit                Keep one credit per destination for control cells
``voq_parked``             out        one bit per VOQ        The VOQ holds a parked packet
``fab_ctrl``               in         64-bit header, data    Control cells of the fabric scheduler
``link_rd``                out        ``mzp_link_rd_t``      Link reads to the buffer manager
``link_rsp``               in         ``mzp_link_rsp_t``     Their responses in request order, valid only
``chunk_rd[s]``            out        ``mzp_chunk_rd_t``     Chunk reads of stream ``s`` to the memory port
``rd_data[s]``             in         ``mzp_rd_data_t``      Their data in request order, with ready
``rel``                    out        ``mzp_release_t``      One release per copy, to the buffer manager's ``REL_OSEG`` port
``line_tx_*``              out/in     AXI4-Stream, 256 bits  Line transmit, as at the top level
``proc_tx_*``              out/in     AXI4-Stream, 64 bits   Processor transmit, as at the top level
``fab_tx_*``               out/in     cells and credits      Fabric transmit, as at the top level
=========================  =========  =====================  ==================================================

``fab_ctrl`` has ``fab_ctrl_valid``, ``fab_ctrl_ready``, ``fab_ctrl_hdr`` and
``fab_ctrl_data``. Every command ready and ``fab_ctrl_ready`` are low while
``run`` is low. The unit has four RAMs: the parked packets (``RAM_ID_BASE``),
the packets planned behind a parked one (``RAM_ID_BASE + 1``), the commands
that came for a parked VOQ (``RAM_ID_BASE + 2``) and the fabric job queue
(``RAM_ID_BASE + 3``).

Chain walk and reads
~~~~~~~~~~~~~~~~~~~~

Each stream turns a command into a read job and a format job. The read job
walks the chain. It sends one chunk read per chunk, with ``first_beat`` and
``last_beat`` set to the beats of the chunk that the job needs, and one link
read per chunk whose successor it needs. The link read of a chunk is sent as
soon as the chunk number is known. The walk places each chunk read in a
queue of eight and moves on to the next link without waiting for the memory
port, so the links of a packet, and of the packets after it, are read ahead
of their data. Each stream has at most one link read outstanding, so one
chain is walked at one chunk per link round trip, which is shorter than the
four beats that the chunk itself takes. The link reads of the three streams are merged
round robin into ``link_rd`` in the cycle they are made, with ``stream`` set
to the stream number, and an offered read is held until it is taken. Each
response is matched to its stream by that number.

A stream sends its chunk reads as fast as the memory port accepts them. The
memory port accepts a read only when the stream has landing space, so the
read-ahead of a stream is bounded by its share of the reorder buffer and by
its format job queue: 32 packets for the line and fabric streams and 16 for
the processor stream. The fabric stream also keeps the chunk number of every
read until its data has been formatted, and holds its reads while 32 are
outstanding. At 10 Gb/s of 65-byte packets this covers more than 60
cycles of DRAM latency.

Line stream
~~~~~~~~~~~

The line stream drops the 16-byte IH and sends the datagram in 256-bit beats.
Every beat but the last of a packet carries 32 bytes. The last beat carries
the rest, with ``tkeep`` contiguous from byte 0. ``line_tx_tid`` is the
descriptor's ``out_if`` on every beat. Packets never interleave and never
share a beat. ``line_tx_tuser`` is set on the last beat of a packet with a
read error.

Processor stream
~~~~~~~~~~~~~~~~

The processor stream sends the rebuilt IH and the datagram in 64-bit beats,
with ``tkeep`` as on the line. The IH is rebuilt as the Internal header
section of the interface specification says, with ``cmd`` kept from DRAM.
``qid`` is the command's queue. ``proc_tx_tuser`` is set on the last beat of
a packet with a read error.

Fabric stream
~~~~~~~~~~~~~

The fabric stream rebuilds the IH with ``cmd`` set to 1 and packs the IH and
the datagram at 16-byte slots into cells. A cell carries the packets of one
VOQ, that is one (destination, class) stream. Its header has ``ctype`` 0,
``dst`` and ``cls`` of the VOQ, ``src`` from ``PORT_ID``, ``seq`` from the
VOQ's 8-bit counter, and ``sop`` with ``sop_slot`` when a packet starts in
it. Sequence counters count data cells from 0 after ``run`` rises. Bytes
after a packet's end are zero, in its last slot and in every padding slot.

The stream plans each packet before it reads it. It keeps the last cell of
the VOQ it serves open while commands for that VOQ follow, and places the
next packet in the slot after the previous packet's end. It closes the open
cell with padding in these cases:

* the next command is for another VOQ, or is a resume,
* the next packet would be a second start in the open cell,
* the last command had ``burst_last`` and no command for the same VOQ is
  waiting in the next cycle.

A command without ``burst_last`` keeps the cell open until the next command
comes, so the fabric scheduler must set ``burst_last`` on the last command
it sends for a VOQ before it turns to another VOQ or pauses. When it cannot,
it sends a resume naming the VOQ, which closes the cell.

Transmit credits
^^^^^^^^^^^^^^^^

The unit holds one credit counter per destination. A cycle with
``fab_tx_credit_valid`` adds one to the counter of ``fab_tx_credit_dst``. The
counters are zero while ``run`` is low. ``dst_credit_ok[d]`` is high while the
counter of ``d`` is above zero.

A cell takes its credit when the formatter opens it, that is when the quad
for its slot 0 is taken from the read data, one or two cycles before the cell
is sent. The credit loop therefore holds only the fabric's own return time
and the cells that the planner has taken credit for ahead of the formatter.
At the top level, 10 Gb/s of 65-byte packets to one destination needs 48
credits returned within 25 cycles of their cells, and 32 credits carry
8.63 Gb/s (``make test T=top_full_credits``). While the rate exchange runs,
one more credit per destination is kept for control cells.

The planner does not wait for credits. Besides each counter it keeps the
credits that are left once every planned but unopened cell of the
destination has one. A packet whose new cells all fit in what is left is
covered, and its cells are sure to find their credits. Any other packet is
speculative, and its cells can find the counter at zero when they are
opened. A destination has at most two speculative packets between planning
and the formatter. A command that would be a third waits at the input until
the older one has been formatted or dropped, which bounds what a park leaves
behind.

Parking
^^^^^^^

When a cell is due to be opened and the counter of its destination is zero,
the formatter parks the packet at that cell boundary. The cells before the
boundary already hold their credits and are sent. The formatter stores the
descriptor, the queue, the quad at which the packet stops and the chunk that
holds that quad, and ``voq_parked[v]`` rises in the next cycle. A packet
whose first cell finds no credit is parked before its first cell. Only a
speculative packet can park.

From then on the formatter drops the data of every job that the VOQ had
planned before the park, up to the resumed packet. At most one more packet
of the VOQ can be among them, because its destination had at most two
speculative packets. The formatter keeps that packet's descriptor as the
parked packet's first follower. The planner gives up the VOQ's open cell
without padding it, and other VOQs keep running.

The chain walk stops reading for a parked VOQ in the cycle after the park.
Its current job and every later job of the VOQ up to the resumed packet end
with a single one-beat read, which the formatter drops. Only the reads that
were already queued or sent to the memory port are lost, and they are read
again after the resume.

Read-ahead under low credit
^^^^^^^^^^^^^^^^^^^^^^^^^^^

A destination that has parked a packet reads ahead only a little. The unit
counts, per destination, the beats that the chain walk has queued and the
formatter has not yet taken. Once a destination has parked, a speculative
job for it stops reading when that count reaches the credits it holds plus
four beats, and any speculative job stops when its destination holds no
credit. The destination reads ahead freely again after one of its
speculative packets has been sent whole. A stopped job always reads at
least one whole beat other than its first, and the formatter parks the
packet at the cell boundary in its last beat read, whether or not that
cell would find a credit. This park is the same as one for lack of credit.
The read that stops a job is always its last one. This holds also when the
read had to wait for room in the read queue and the link of the next chunk
came back meanwhile.

A job stops only while no covered job of its destination is between
planning and the formatter. While a stopped job is in flight, every new
packet for its destination is planned as speculative. Both rules keep the
packets left behind a park within the one follower that the stream stores.
With plenty of credit, a destination never holds zero credits and never
parks, so its reads are not limited.

The fabric scheduler loads no packet command for a VOQ whose
``voq_parked[v]`` is high. Only the command that is valid on ``fab_cmd`` in
the first cycle in which ``voq_parked[v]`` is high can therefore be for the
parked VOQ. The stream accepts it and keeps it as the second follower. At
most one such command is allowed per parked VOQ.

When the destination has credit again, the scheduler sends a command with
``resume`` set and ``qid`` naming the VOQ (the descriptor is ignored). The
stream waits until every job that the VOQ had in flight at the park has left
the formatter. It then continues the packet at slot 0 of the VOQ's next cell
with the next sequence number and plans the followers right after it, in the
same run of cells. ``burst_last`` of the resume applies to the last of these
packets. The resumed packet and its followers count against the limit of two
speculative packets per destination like any other packet, and each can park
again. ``voq_parked[v]`` falls in the cycle after the resumed packet and its
followers have been planned. That is four cycles after the resume is accepted
at the earliest, one more for each follower, and later while the VOQ's dropped
jobs are still leaving the formatter or while one of these packets waits for
room among the speculative packets of its destination. The flag stays high
when one of them parks again. A resume for a VOQ that is not parked is
accepted and ignored, apart from closing the open cell.
While the stream resumes a VOQ, it takes no other command, a second resume
included.

Control cells
^^^^^^^^^^^^^

A control cell on ``fab_ctrl`` is sent unchanged, ahead of data at the next
cell boundary. It takes one credit and does not count in any sequence.

While ``ctrl_keep`` is high (the fabric scheduler drives it from
``XCHG_CTRL`` bit 0), one credit of every destination is kept for control
cells. The first credit toward a destination that no planned cell needs is
set aside, and data planning and the formatter see one credit less than the
destination holds. A control cell takes the kept credit in the cycle it is
offered, whatever is planned, speculative packets included. The next credit
that the fabric returns, or the next one that no planned cell needs, is kept
again. ``ctrl_credit_ok[d]`` is high while ``d`` has its kept credit, so a
cell that the fabric scheduler offers is always taken at once and never holds
back the cells to other destinations. ``dst_credit_ok[d]`` is high while
``d`` holds a credit beyond the kept one. When ``ctrl_keep`` falls, the kept
credits return to data.

The rule costs data one credit per destination while the exchange runs. With
``C`` initial credits toward a destination, at most ``C - 1`` data cells are
in flight to it, so a destination whose credit loop is longer than ``C - 1``
cells sees its data rate fall by a factor of ``(C - 1) / C``. A destination
with a single credit gets no data while the exchange runs.

While ``ctrl_keep`` is low, a control cell takes only a credit that no
planned cell needs, and waits while a packet for the same destination is
planned in that cycle. It therefore waits while planned cells need every
credit of its destination, which is usually the case while a speculative
packet is in flight. Taking a credit that a covered cell needs could park a
covered packet, and more packets would then be left behind the park than the
stream can keep. ``ctrl_credit_ok[d]`` is then high while the destination has
such a credit.

The ``ctrlkeep`` test of the unit testbench runs 300 fabric packets with
three credits per port and ``ctrl_keep`` high. It holds back the credits of
port 3 for 20,000 cycles and, once packets to port 3 have waited for 300
cycles, offers a control cell to it. Port 3 must then hold exactly one
credit, and the cell must be taken in the cycle it is offered. Throughout the
run, a control cell must be taken at once while ``ctrl_credit_ok`` is high for
its port, or while its port has had a credit back since its last control
cell.

Releases
~~~~~~~~

Each command leads to exactly one release with ``direct`` 0, ``head`` and
``nchunks`` from the descriptor. A line or processor copy is released after
its last beat has been taken. A fabric copy is released after the cell that
holds its last byte has been sent, and a parked copy only after its last part.
Releases of the three streams are merged round robin, and their order across
streams is free.

Errors
~~~~~~

A read beat with ``err`` marks its packet bad. The line and processor streams
set ``tuser`` on the packet's last beat. The fabric stream sets ``err`` in
every cell that holds a slot of the packet from the first bad 64-byte beat
on, counting beats from byte 0 of the IH. The mark is kept across a park.
Data that the formatter drops after a park does not mark the packet, and the
same data read again after the resume marks it only if that read has an
error. The beat in which the packet parks is the exception. Its error is kept
across the park even when none of its bytes were sent, so the cells after the
resume carry ``err`` although the beat may read cleanly the second time. A
packet that parks before its first cell keeps no mark.
Because a receiver drops every packet that has bytes in a cell with ``err``,
a good packet that shares such a cell with a bad one is lost as well. Each
bad packet raises the ``IRQ_OSEG_ERR`` event once, when it is released.

An uncorrectable SECDED error in the parked state of a resumed packet drops
that packet without a release, counts it in the statistics counter 0x3C5 and raises
``IRQ_OSEG_ERR``. Its chunks stay allocated until the next reset, and the
cells it sent before the park are left without the packet's end. A follower
is planned normally, starting in a new cell, unless its own word has an
uncorrectable error, in which case it is dropped and counted in the same
way. An uncorrectable error in the fabric job queue marks every cell that
holds a slot of the job's packet with ``err``, and the packet counts in the
statistics counter 0x3C4. Correctable errors are only reported on ``ram_err``.

Throughput
~~~~~~~~~~

The line stream sends one beat per cycle and starts a new packet in the cycle
after the last beat of the previous one. The fabric stream sends up to one
cell per cycle while credits last, and the processor stream one beat per
cycle. The unit testbench measured these figures with random read latencies
of 20 to 60 cycles, link read latencies of 1 to 3 cycles, fabric credit
returns after 4 to 30 cycles and no backpressure. A 65-byte packet at
10 Gb/s arrives every 4.16 cycles.

============================================================  ==============================  ======================
Case                                                          Measured                        Target
============================================================  ==============================  ======================
Line, 400 packets of 65 bytes                                 3.00 to 3.06 cycles per packet  4.16 cycles per packet
Fabric, 1,000 packets of 65 bytes to one port                 3.91 to 3.94 cycles per packet  4.16 cycles per packet
Fabric, 60 packets of 9,216 bytes to four ports               0.97 cells per cycle            none set
Fabric, 40 packets of 9,216 bytes to one port, fixed delay    0.96 cells per cycle            0.95 cells per cycle
Fabric, 60 packets of 9,216 bytes to four ports, fixed delay  0.95 to 0.97 cells per cycle    0.95 cells per cycle
============================================================  ==============================  ======================

The fabric runs used 32 credits per destination. In the fixed-delay cases the
fabric returns each credit exactly 20 cycles after its cell. No packet parked
in these runs. The few idle cycles that remain in the long-packet cases come
from the chain walk, because one link round trip per chunk takes about as
long as the chunk's four beats at the testbench's link latencies.

With three or four credits per destination, long packets park several times
each. The unit testbench measured these runs with random credit returns and
one destination held without credit for 3,000 or 4,000 cycles.

===============================  ===============  ===================  =====
Case                             Cycles to drain  Beats read per cell  Parks
===============================  ===============  ===================  =====
Park test, seed 1, 3 credits     94,232           4.0                  3,300
Park test, seed 2, 3 credits     96,041           4.1                  2,296
ECC test, 4 credits              39,000           3.1                  1,467
Random test, seed 1, 16 credits  15,434           1.6                  288
Read backpressure, seed 1        29,200           1.9                  292
Read backpressure, seed 3        33,699           2.0                  283
===============================  ===============  ===================  =====

The read backpressure runs send 300 packets through the fabric scheduler
with 16 credits per destination. Each credit comes back 40 cycles after its
cell, and a due credit is returned in 30% of the cycles. The memory port
takes a read in 15% of the cycles, which often fills the chain walk's read
queue.

A beat read per cell is the least a run can reach. The rest is read ahead
for packets that parked and read again after their resumes.

Registers
~~~~~~~~~

================  ======  ======  ==================================================
Register          Offset  Access  Meaning
================  ======  ======  ==================================================
``PORT_ID``       0x000   RW      Own port number, bits 4:0, sent as ``src``
``LINE_PKTS``     0x010   RO      Packets sent on the line port
``LINE_BEATS``    0x014   RO      Beats sent on the line port
``PROC_PKTS``     0x01C   RO      Packets sent on the processor port
``PROC_BEATS``    0x020   RO      Beats sent on the processor port
``FAB_PKTS``      0x028   RO      Fabric packets released
``FAB_CELLS``     0x02C   RO      Data cells sent
``CTRL_CELLS``    0x034   RO      Control cells sent
``PARKS``         0x038   RO      Times ``voq_parked`` rose (a park while the VOQ is still being resumed is not counted again)
================  ======  ======  ==================================================

Counters are 32 bits and wrap. A register access is answered one cycle after
the request. The packets sent bad are counted by the statistics engine alone,
in the unit counters 0x3C2 (line), 0x3C3 (processor) and 0x3C4 (fabric), with
the bytes that a line or processor packet carried on its port and the ``len``
of a fabric packet, and
their old offsets 0x018, 0x024 and 0x030 answer with SLVERR. The parked
packets lost are counted by the engine alone in 0x3C5, and the old offset
0x03C answers with SLVERR as well.

Requests that meet
~~~~~~~~~~~~~~~~~~

==========================================================  ==========================================================
Meeting                                                     Outcome
==========================================================  ==========================================================
A credit return and a cell opened on one destination        Both apply in the same cycle.
A control cell and a packet planned for one destination     With ``ctrl_keep`` both go ahead, otherwise the packet is planned and the control cell waits a cycle.
A command for a VOQ in the first cycle it shows parked       Accepted and kept as the parked packet's follower.
A resume for a VOQ that is not parked                       Closes the open cell, then accepted and ignored.
A command while the stream resumes a VOQ                    Waits until the resumed packet and its followers are planned.
Link reads of several streams                               Served round robin, one per cycle.
Releases of several streams                                 Sent round robin, one per cycle.
==========================================================  ==========================================================
