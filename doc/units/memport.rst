Memory port
-----------

The memory port ``mzp_memport`` connects the buffer to the two DRAM channels.
Each channel has its own AXI4 master with a write queue, a read queue and a
batch arbiter. Chunk reads of output segmentation return through a reorder
buffer of 256 beats, which gives each stream its data in request order across
both channels. Free-list ring reads of the buffer manager bypass it.

Ports
~~~~~

Besides the common signals, the unit has these ports. All handshakes follow
the rules given under Unit interfaces.

=========================  =========  ====================  ==================================================
Port                       Direction  Payload               Use
=========================  =========  ====================  ==================================================
``chunk_wr[c]``            in         ``mzp_chunk_wr_t``    Chunk beat writes from reassembly to channel ``c``
``chunk_wr_rsp[c]``        out        ``mzp_wr_rsp_t``      Their responses on channel ``c``, valid only, no ready
``ring_wr``                in         ``mzp_ring_wr_t``     Spill writes from the buffer manager
``ring_wr_rsp[c]``         out        ``mzp_wr_rsp_t``      Their responses on channel ``c``, valid only, no ready
``ring_rd``                in         ``mzp_ring_rd_t``     Fill reads from the buffer manager
``ring_data``              out        ``mzp_ring_data_t``   Fill data, valid only, no ready
``chunk_rd[s]``            in         ``mzp_chunk_rd_t``    Chunk reads of stream ``s`` (``RD_LINE``, ``RD_FABRIC``, ``RD_PROC``)
``rd_data[s]``             out        ``mzp_rd_data_t``     Their data, with ready
``mem0_*``, ``mem1_*``     out/in     AXI4                  DRAM channels 0 and 1, as at the top level
=========================  =========  ====================  ==================================================

There is one chunk write port per channel (``chunk_wr_valid[1:0]``,
``chunk_wr_ready[1:0]``, ``chunk_wr[2]``), and port ``c`` must only carry
chunks with ``chunk[0]`` equal to ``c``. An assertion checks this. A response
port has one valid bit per channel (``chunk_wr_rsp_valid[1:0]``,
``ring_wr_rsp_valid[1:0]``), so both channels can answer in the same cycle.
The ``chan`` field of a response always equals its index. The unit has two
RAMs, the halves of the reorder buffer, with the identifiers
``RAM_ID_BASE`` (even landing slots) and ``RAM_ID_BASE + 1`` (odd landing
slots).

Every input ready is low while ``run`` is low, and no AXI request is issued.
``bready`` is always high, because write responses leave on ports that have
no ready.

Addresses
~~~~~~~~~

A chunk beat goes to channel ``chunk[0]`` at
``CHUNK_BASEc + (chunk >> 1) * 256 + beat * 64``. A chunk read of beats
``first_beat`` to ``last_beat`` is one INCR burst of ``last_beat - first_beat + 1``
beats from the address of ``first_beat``. A ring beat goes to channel ``chan``
at ``RING_BASEc + ring_beat * 64``. Writes are single-beat bursts with AWID 0
and ``wlast`` high. All bursts use a size of 64 bytes. Ring writes have every
strobe bit set, and chunk writes carry the strobes of the request.

Writes
~~~~~~

Chunk write port ``c`` feeds channel ``c`` alone, so the two ports never wait
on each other and both can be taken in the same cycle. Each channel takes at
most one write per cycle into its write queue of four entries. When chunk
port ``c`` and a ring write for channel ``c`` are both waiting, they are taken
in turn. An issued write places its address and its data in two separate
two-entry buffers that drive AW and W, so each is taken on its own ready and
the channel can go on issuing while the DRAM controller holds one of them
back. Reads go out through a two-entry buffer on AR in the same way. Up to
32 writes per channel can wait for their response. A FIFO of requester tags
matches the in-order B responses to their requesters, so each requester
receives its responses for one channel in the order its writes were accepted
there. A response arrives two or more cycles after B. ``err`` is set for
SLVERR and DECERR.

Reads and the reorder buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each channel accepts at most one read per cycle, chosen round robin among the
ring port and the three streams whose request targets that channel and has
space. A read goes to the read queue of four entries and is issued on AR with
the lowest free ID among 32. The ID is freed by the last beat of the burst.
Data of different IDs may interleave and return in any order.

Each stream owns a region of the 256 landing slots whose size is its share
(``SHARE_LINE``, ``SHARE_FABRIC``, ``SHARE_PROC``, rounded down to an even
number). A chunk read of ``n`` beats is accepted only when the stream holds
at most ``share - n`` beats, whichever channel it reads. Its beats are
reserved at acceptance and freed when the stream takes them from
``rd_data``. A stream whose consumer stops can fill only its own region, so
the other streams and both channels keep running. Requests of one stream are
taken in order, so a request refused for space holds back the stream's later
requests.

The slots are held in two RAMs, even slots in one and odd slots in the other,
so a stream that takes its beats in order alternates between them. Returned
beats pass through three staging entries per channel, and each RAM writes one
staged beat per cycle in any order. ``rready`` is low only while a channel's
staging entries are full. It never depends on a consumer.

``rd_data`` returns every beat of every accepted request in acceptance order,
whichever channel it came from, with ``last`` on the final beat of each
request. With ``rd_data_ready`` held high, a stream receives one beat per
cycle, and the reorder buffer delivers up to two beats per cycle in total.

A ring read reserves one of two landing slots of its channel. Its data
appears on ``ring_data`` in request order per channel, and the order between
channels is free. When both channels have data in the same cycle, they take
turns.

Batching
~~~~~~~~

Each channel issues at most one request per cycle and groups its reads and
writes into batches. A batch ends after ``BATCH.rd_batch`` reads or
``BATCH.wr_batch`` writes, and the channel then turns to the other kind if it
is waiting, or otherwise starts a new batch of the same kind.

A batch never leaves the channel idle. In a cycle where the batch's kind
cannot issue (its queue is empty, no read ID or write tag is free, or its AXI
buffer is full) and the other kind can, the other kind issues and starts a
new batch of its own. Because the AR, AW and W buffers drain on their own
readies, reads and writes of neighbouring batches can be on the AXI channels
at the same time. A request already in a buffer stays there until it is
taken, whatever the batch.

Errors
~~~~~~

An error response on a read sets ``err`` on every beat of that burst, in
``rd_data`` or in ``ring_data``, and the data is passed on as it came. An
uncorrectable SECDED error in the reorder buffer also sets ``err`` on that
beat. A correctable one is corrected and reported only on ``ram_err``.
A write error response sets ``err`` in the write's response. Every read beat
and write response with an error is counted per channel and raises the
``IRQ_MEM_ERR`` event.

Requests that meet
~~~~~~~~~~~~~~~~~~

=======================================================  ==================================================
Meeting                                                  Outcome
=======================================================  ==================================================
Read and write of the same address                       The order is free. A read accepted after the write's response was returned sees the written data.
Two writes to one address on one channel                 Written in acceptance order.
Chunk writes on both ports in the same cycle             Both are taken, each by its own channel.
Chunk and ring writes for one channel in the same cycle  One is taken, in turn.
Several reads for one channel in the same cycle          One is taken, round robin over ring, line, fabric and processor.
Ring data of both channels in the same cycle             One leaves, in turn. The other waits in its slot.
Share registers written while reads are outstanding      The new shares are taken over once all three streams hold no beats.
=======================================================  ==================================================

Registers
~~~~~~~~~

The unit decodes block ``0x3000``. A write to a read-only register is
ignored. An address outside the table below completes with ``err``.

=============  ======  ===============  ==================================================
Register       Offset  Reset            Meaning
=============  ======  ===============  ==================================================
CHUNK_BASE0/1  0x000   0                Chunk base per channel, bits 31:8
RING_BASE0/1   0x008   0                Ring base per channel, bits 31:6
BATCH          0x010   0x1010           ``rd_batch`` in 4:0 and ``wr_batch`` in 12:8, 0 acts as 1
SHARE_LINE     0x014   96               Line stream share in beats, bits 8:0
SHARE_FABRIC   0x018   96               Fabric stream share in beats, bits 8:0
SHARE_PROC     0x01C   64               Processor stream share in beats, bits 8:0
STATUS         0x020   0                ``share_pending`` in bit 0, ``share_bad`` in bit 1
RD_BEATS0/1    0x040   0                Read beats per channel
WR_BEATS0/1    0x048   0                Write beats per channel
=============  ======  ===============  ==================================================

Each pair occupies consecutive words, channel 0 first. Set ``CHUNK_BASEc`` and
``RING_BASEc`` before traffic so that the 64 KiB ring and the 8 MiB of chunks
of a channel do not overlap. The counters wrap at
2^32 and are cleared only by reset. Read beats and write responses with an
error response are reported per channel on ``stat_rd_err`` and
``stat_wr_err`` and counted by the statistics engine, at the indices of the
control block's counter map. A share is rounded down to an even number
of beats, and a share below 4 cannot take a four-beat read. Shares that sum
past 256 are never taken over, and ``STATUS.share_bad`` shows it. Change the
shares only when you can stop the streams, because new shares wait until all
three streams hold no beats.

Throughput
~~~~~~~~~~

Each channel issues one AR or one AW with its W beat per cycle, takes one R
beat per cycle, and holds up to 32 reads of four beats in flight, which
covers 60 cycles of read latency. The two chunk write ports together take up
to two beats per cycle, one on each channel, which covers the 1.5 beats per
cycle that reassembly writes with line and fabric input at full rate. A
single stream holds at most its share, so with the default share of 96 beats
it receives a little under one beat per cycle against the DRAM model's
latency of 20 to 60 cycles.

With 64-byte packets at 10 Gb/s in both directions, each channel carries
about 0.5 writes and 0.25 reads per cycle. The DRAM model of the top-level
testbench raises each of AWREADY, WREADY and ARREADY in 80% of cycles. If AW
and W had to be taken together, a channel would manage only about 0.69
writes per cycle, and less while a blocked batch kept the other kind
waiting. With the separate buffers and the switch between kinds, each AXI
channel is limited only by its own ready.

The unit testbench (``memport_throughput``, seeds 1 to 3 in the simulator)
measures these rates with no DRAM backpressure and whole bursts returned out
of order:

=====================================================  ===============================
Traffic                                                Beats per cycle, both channels
=====================================================  ===============================
Four-beat reads, line on channel 0, fabric on 1        1.88 to 1.90 read
Three streams reading chains, alternating channels     2.00 read
Chunk writes on both ports                             2.00 write, 1.00 per port
Chunk writes on both ports, ring writes on either      2.00 write, 0.64 to 0.69 per port
Reads and writes together, batches of 16               1.94 to 1.98 read, 1.50 to 1.51 write
=====================================================  ===============================

With both chunk write ports busy and no ring writes, both ports are taken in
the same cycle in every cycle of the measurement.

The same test then offers half a write and a quarter of a read request per
cycle to each channel, first with no backpressure and then with AR, AW and W
each ready in 80% of cycles. Writes must stay within 3% of the first run and
reads within 10%. Seeds 1 to 3 in the simulator carry 0.93 to 0.95 write and
0.85 to 0.86 read beats per cycle under backpressure against 0.94 to 0.96 and
0.81 to 0.86 without it. With AW and W taken together and no switch between
batches, writes fell to 0.87 to 0.89 and reads to 0.74 to 0.75.

Reset
~~~~~

Reset abandons every request in flight and every beat in the reorder
buffer. The DRAM controllers must be reset at the same time. After reset the
unit accepts requests in the first cycle that ``run`` is high.
