Reassembly
----------

Reassembly (``mzp_reasm``) turns the three receive streams into buffered
packets. Each arriving beat or cell is written into the packet's chunk chain
in DRAM, the first 128 datagram bytes are kept on chip, and once every DRAM
write of a packet has been answered with OKAY the unit hands a header record
(``mzp_hdr_rec_t``) to resolution. A packet that fails a check is dropped, its
chain is released and the drop is counted by reason.

The unit has three paths, each with its own contexts:

================  ===========================  ======================================
Path              Contexts                     Input
================  ===========================  ======================================
Line              ``num_if`` (one per TID)     32-byte AXI4-Stream beats, interleaved
Fabric            ``num_fab_ports`` x 8        Cells, through a 32-cell receive FIFO
Processor         1                            8-byte beats, gathered to 32 bytes
================  ===========================  ======================================

Modules
~~~~~~~

=========================  ===================================================================
Module                     Contents
=========================  ===================================================================
``mzp_reasm``              The paths, the time-out scan, commit, release arbiter and registers
``mzp_reasm_line``         Context engine for line-format beats, used by the line and processor
``mzp_reasm_line_in``      Input FIFO with replay and issue stage of a line engine
``mzp_reasm_pgear``        Processor gearbox, 8-byte beats to 32-byte beats
``mzp_reasm_fab``          Context engine for cells, with its FIFO, context RAMs and queues
``mzp_reasm_fab_cell``     Checks, next context state and queue pushes of one cell
``mzp_reasm_cellq``        Fabric receive FIFO, credits, issue stage and control-cell output
``mzp_reasm_fab_place``    Placement of a cell's bytes in DRAM beats and header banks
``mzp_reasm_ctxram``       Context state, allocation slot, staging and header banks of a path
``mzp_reasm_outq``         Write, finish, release and request queues and the first-chunk pool
``mzp_reasm_werr``         Write-error flags of open packets
``mzp_reasm_scan``         Time-out scan and the shadow words it reads
``mzp_reasm_alloc``        Chunk allocation port and its answer tracking
``mzp_reasm_commit``       Header check, beat-0 writes, channel arbiters and the commit queue
=========================  ===================================================================

Ports
~~~~~

The common signals are as in the Unit interfaces section of the interface
specification. ``ram_err`` has eight entries, one per RAM identifier (see
`RAMs`_).

==========================================  =========  =================================================
Port                                        Direction  Meaning
==========================================  =========  =================================================
``line_rx_*``                               in         Line receive, as the top-level port
``fab_rx_valid``, ``_hdr``, ``_data``       in         Fabric receive cells
``fab_rx_credit``                           out        One receive credit per cycle high
``ctrl_cell_valid``, ``_hdr``, ``_data``    out        Control cells for the fabric scheduler, one cycle each, no ready
``proc_rx_*``                               in         Processor receive, as the top-level port
``alloc_req_valid/ready``, ``alloc_req``    out        Chunk allocation (``mzp_alloc_req_t``)
``alloc_rsp_valid``, ``alloc_rsp``          in         Allocation answers in request order, no ready
``rel_valid/ready``, ``rel``                out        Chain releases (``mzp_release_t``, ``direct`` = 1)
``chunk_wr_valid/ready[2]``, ``chunk_wr``   out        Chunk writes, one stream per channel (index = ``chunk[0]``)
``wr_rsp_valid[2]``, ``wr_rsp[2]``          in         Write answers of each channel, in issue order, no ready
``hdr_rec_valid/ready``, ``hdr_rec``        out        Committed header records, in commit order
==========================================  =========  =================================================

Every ready is held low, and no credit is returned, until ``run`` is high.

Buffer layout and writes
~~~~~~~~~~~~~~~~~~~~~~~~

A packet is written from byte 0 of its first chunk as the 16-byte IH followed
by the datagram. Each context stages its bytes so that every DRAM write is a
whole 64-byte beat with all strobes set, except the last beat of a packet.

Beat 0 of a packet (the IH and datagram bytes 0 to 47) is kept on chip and
written once, when the packet has passed its checks, as the last write of the
packet. Its bytes are taken from the header buffer, so no extra staging is
needed. A packet of at most 48 datagram bytes is therefore a single partial
write of beat 0.

The IH written for each source is:

============  =============================================================================
Source        IH fields
============  =============================================================================
Line          ``len``, ``src`` = 0, ``cmd`` = 0, ``in_if`` = TID, ``timestamp``, every other field zero
Fabric        As received, with ``len``, ``src`` = 1, ``in_port`` = the cell's ``src`` and ``timestamp`` replaced
Processor     As received, with ``len``, ``src`` = 2, ``in_port`` = 0 and ``timestamp`` replaced
============  =============================================================================

``timestamp`` is a free-running 24-bit cycle counter, started by reset, taken
when the packet's first beat or cell is processed. ``len`` is the number of
datagram bytes received.

The header record carries the datagram's first 128 bytes, with bytes past the
datagram's end set to zero, the IH as written to DRAM, the head chunk and the
chain length.

Chunk allocation
~~~~~~~~~~~~~~~~

Each path keeps a pool of first chunks, requested with ``first`` = 1 ahead of
need (eight for the line and the fabric, four for the processor). A packet takes
its head from the pool when it starts. A context requests its next chunk, with
``prev`` set to its current chunk, when it first writes into that chunk (for the
head, when DRAM beat 1 is written) and the length the packet claims needs
another one (the IPv4 total length or IPv6
payload length for the line, ``len`` of the IH for the fabric and the
processor). A context has at most one request outstanding. No chunk is linked
beyond the claimed length, so a normal packet never holds a spare chunk. At
quiescence up to 20 first chunks wait unlinked in the pools.

Requests leave in the order they are granted. Pool refills take precedence
over next-chunk requests, and each group is served in round robin. A packet
start waits at once for an empty pool, while a next chunk is requested several
cells before it is needed, so a burst of starts on many streams takes the port
and the next-chunk requests wait in their queue. Once the requests have waited
32 cycles without a grant, they join the round robin with the pool refills
again until one of them is granted, so a long run of packet starts cannot hold
back a packet that needs its next chunk.

Only granted first chunks enter a pool. An answer with ``ok`` low marks the
pool as refused until the next answer with ``ok`` high. While its pool is
refused, a path keeps one refill outstanding at a time, and that refill takes
no precedence over next-chunk requests, so open packets keep getting their
chunks while the buffer is full. A packet that starts while its pool is empty
waits for the refills already requested, or is dropped at once (no buffer)
when the pool is refused. A packet is therefore dropped for no buffer at its
start only when its pool is empty and the latest answer to it was a refusal,
and the pool fills again from the first granted refill once the buffer has
room.

Commit
~~~~~~

A context hands its packet to the path's finish queue at the last beat or cell
and is free for the next packet at once. Commit takes one packet per cycle from
the three finish queues in turn, checks the IPv4 header of a line packet, and
gives each packet that passes an entry in the in-order commit queue
(``commit_depth`` entries). The header record is written into the commit
queue's record RAM (base + 7), which serves as the header slots of the unit:
the slot number is the position in the commit queue, and the entry's flops hold
only the small fields (tag, write counts, error mark, head chunk, chain length
and datagram length). A packet whose header check fails is dropped there, and
its chain is released once the packet's writes have left its path's write
queue.

The packet's beat 0 joins its path's chunk write queue behind the packet's own
writes, so beat 0 is the packet's last write on either channel. Write answers
of each channel are matched to their writes through a tag FIFO (64 entries per
channel). A commit entry records, when its beat 0 is issued, the number of
writes issued on each channel up to that point. The head entry commits once
both channels have answered that many writes, which covers every write of the
packet.

A write answered with an error marks the packet it belongs to, wherever the
packet is: open in its context, in the finish queue, being checked, or in the
commit queue. A marked packet is dropped when it reaches the head of the commit
queue (write error). A dropped chain is released only after all its writes have
been issued, so a reused chunk is never overwritten by a late write of the
dropped packet.

Every write carries the tag of its packet (path, context and a generation that
the context advances at each packet start), and the tag FIFO returns it with
the answer, so a failed write is charged to its own packet also when its context
has already started the next one. ``make test T=reasm_wrerr_next`` fails the
last data write or beat 0 of a line or fabric packet and answers it only after
the next packet of the same context has been under way for 20 cycles, and
checks that exactly the failed packet is dropped and counted and that the next
packet is committed.

The unit does not charge errors by channel write counts alone. The writes of
the open packets of all contexts interleave on each channel, so the range of
counts between two commit entries also holds writes of packets that commit
later. For example, while line packet A waits for its answers, context B has
already written the first beats of its packet. An error on B's beat would fall
in A's range, and A would be dropped while B committed with a beat that was
never written. The tag names the packet whatever the interleaving.

Packet checks
~~~~~~~~~~~~~

Checks are applied as each beat arrives. The first check that fails names the
reason, the chain is released at once, and the context discards the rest of the
packet up to ``tlast`` (line, processor) or the next cell with ``sop``
(fabric). Within one beat the order is:

#. abort (``tuser``),
#. header error: IP version other than 4 or 6, or IPv4 IHL below 5 (first line beat only),
#. truncated: a line packet of one beat ends inside its fixed IP header (20 bytes for IPv4,
   40 for IPv6), whatever its length field holds,
#. over-length: more than 9,216 datagram bytes received,
#. length mismatch: more bytes received than the packet claims,
#. truncated: the last beat arrives before the claimed length,
#. no buffer: the packet starts while its path's pool is empty and refused, or its next chunk
   was refused.

The check on a short first beat comes before the length checks, because a
runt of 1 to 3 bytes ends before the IPv4 total-length field. The length would
then be read from bytes past ``tkeep``, which can hold any value, and the runt
could be counted as a length mismatch. A runt that
spans two beats (an IPv6 packet of 33 to 39 bytes) claims at least 40 bytes,
so the ordinary truncation check counts it.

On the line the claimed length is the IPv4 total length, or 40 plus the IPv6
payload length, which reaches 65,575 bytes. The context keeps the claim in 17
bits and adds the 16-byte IH to it in 18 bits to decide on its next chunk, so
no claim wraps. A packet that claims more than 9,216 bytes is therefore
dropped as over-length or truncated, and its chain grows to at most the 37
chunks of a 9,216-byte datagram.

After the last beat, line IPv4 packets are checked for an IHL that reaches past
the datagram and for the header checksum (header error). The IP header checks
apply to line packets only. Fabric and processor packets are checked against
``len`` of their IH, and a fabric packet whose ``len`` exceeds 9,216 is dropped
as over-length when it starts.

A context whose packet is open and has seen no beat for ``TIMEOUT`` cycles is
dropped (time-out). One background scan serves every context of the three
paths. It visits the line contexts, then the fabric contexts, then the
processor, one per cycle, so each is visited every ``num_if`` +
``num_fab_ports`` x 8 + 1 cycles (385 at the default build). ``TIMEOUT`` must
be at least four times that. A context that is discarding the rest of a
dropped packet is also closed by the time-out, without being counted again.
After a time-out the next beat of that interface starts a new packet.

On the processor interface the 8-byte beats are gathered into 32-byte beats
before they reach the context, and the scan watches the gathered packet rather
than the context. When a packet has been idle for ``TIMEOUT`` cycles, the
gathered bytes are passed to the context as a last beat marked cut, and
``proc_rx_tready`` is low until that beat has left. The context drops the
packet and counts it as a time-out, also when the cut came before the first 32
datagram bytes and the context had not yet seen the packet. The next beat is
taken as the first beat of a new IH.

A time-out check that reads an unreadable state word counts the drop under
reason 10, as every such read does, and then discards the interface's beats up
to the next last beat, or until the context times out again, because a packet
may still be arriving.

Fabric receive
~~~~~~~~~~~~~~

Cells are taken into the receive FIFO of ``fab_rx_fifo_cells`` cells. After
``run`` rises the unit returns that many credits on ``fab_rx_credit``, one per
cycle, and then one credit per cell drained. A cell that arrives while the FIFO
is full is dropped and counted in the statistics counter 0x38A. Control cells are passed out
on ``ctrl_cell_*`` in arrival order and not reassembled. They leave from
registers, one cycle after the cell is processed. Cells from a source
port outside the build are ignored.

Each (source, class) stream follows the rules of the Fabric cells section of
the interface specification. The expected sequence number of a stream starts at
0 and is set to the received number plus one after every data cell, so a gap
is counted once. A cell with a gap and ``sop`` drops the open packet and starts
the new one at ``sop_slot`` of the same cell. A packet dropped for a gap, an
early ``sop`` or an ``err`` cell, and a packet starting in an ``err`` cell, are
each counted as fabric error.

Registers
~~~~~~~~~

The registers are listed in the register reference. Every dropped packet is
counted once under its first reason by the statistics engine, in the unit
counters 0x380 to 0x389 (``stat_drop``, reason ``r`` at 0x380 + ``r`` - 1), and
cells lost to a full receive FIFO in 0x38A (``stat_overflow``). A drop event
carries the datagram bytes received of the packet, as the Packet checks section
of the interface specification defines them. The line and processor contexts
take them from the received length with the dropping beat included, the
fabric contexts from the position before the dropping cell less the IH, and
commit from the length in its flop copy of the entry, which is also what an
unreadable commit record counts. Each drop also
raises the ``IRQ_REASM_DROP`` event, from a register one cycle after the drop.
The unit keeps no drop counter of its own.

=========  ==========  ==============================================
Reason     Statistics  Drop
=========  ==========  ==============================================
1          0x380       Abort
2          0x381       Over-length
3          0x382       Truncated
4          0x383       Length mismatch
5          0x384       Header error
6          0x385       Time-out
7          0x386       No buffer
8          0x387       Write error
9          0x388       Fabric error
10         0x389       Uncorrectable error in a reassembly RAM
=========  ==========  ==============================================

RAMs
~~~~

================  ===========================================================
Identifier        RAMs
================  ===========================================================
base + 0          Line context state
base + 1          Line allocation slots, time-out shadow, staging, header buffers
base + 2          Fabric context state
base + 3          Fabric allocation slots, time-out shadow, staging, header buffers
base + 4          Fabric receive FIFO payloads
base + 5          Processor context state
base + 6          Processor slot, staging and header buffer
base + 7          Commit queue records, which are the header slots
================  ===========================================================

Every array is held in SRAM macros except the processor path's one-word
memories, which are flops. The sizes at the default build are listed below.
Widths are data bits, and each word carries its SECDED check bits beside them.
The unit takes no identifier of its extended range (64 and up).

=============================================  ===========  ================
Array                                          Identifier   Words x bits
=============================================  ===========  ================
Line context state                             base + 0     256 x 129
Line allocation slots                          base + 1     256 x 18
Line time-out shadow                           base + 1     256 x 25
Line staging and header banks (11)             base + 1     256 x 128 each
Fabric context state                           base + 2     128 x 137
Fabric allocation slots                        base + 3     128 x 18
Fabric time-out shadow                         base + 3     128 x 25
Fabric staging and header banks (12)           base + 3     128 x 128 each
Fabric receive FIFO payloads                   base + 4     32 x 512
Processor context state                        base + 5     1 x 129
Processor allocation slot                      base + 6     1 x 18
Processor staging and header banks (12)        base + 6     1 x 128 each
Commit records                                 base + 7     64 x 1,174
=============================================  ===========  ================

The finish queues (two line, four fabric and two processor entries of 1,236
bits), the chunk write queues (10, 12 and 3 entries of 564 bits) and the
commit entries' small fields are flops.

Staging and header buffers are banks of 16 bytes, so a beat writes only the
banks it fills. The banks of one identifier share it, and an injection command
flips the addressed word in each of them. Corrected errors are reported on
``ram_err`` and are otherwise invisible.

A corrected error is reported by every read that finds it, and a read does not
repair the stored word. At rest, a flipped word is reported when scrub reads
each copy of it, and the copies whose scrub reads fall in the same cycle report
once. The time-out scan also reads the shadow words of identifiers base + 1 and
base + 3 once per round of ``R`` = ``num_if`` + 8 x ``num_fab_ports`` + 1
cycles, so a flipped shadow word is reported at every visit until scrub has
read it and written it back. Scrub reads a shadow memory only in the part of
the round that the scan leaves free. With a scrub tick every ``S`` cycles, one
flip at rest is therefore counted between 1 and ``M`` + ``V`` + 1 times, with

* ``M`` = 12 memories besides the shadow for base + 1 and 13 for base + 3,
* ``D`` the shadow depth (``num_if`` for base + 1, 8 x ``num_fab_ports`` for base + 3),
* ``V`` = ceil(``D`` / max(1, floor((``R`` - ``D``) / ``S``))) + 1 scan visits.

Base + 6 holds 13 one-word memories and counts 1 to 13, and every other
identifier counts exactly 1. At the reduced build with ``S`` = 4 the bounds are
16 for base + 1 and 23 for base + 3, and at the default build 22 and 17.
``make test T=reasm_ecc_rest`` checks them at the reduced build, with six flips
in every identifier, and measured 2 to 4 for base + 1 and 2 to 8 for base + 3 on seeds 1
and 2 in both simulators.

An uncorrectable error is handled where the word is read:

=========================  ==================================================================
Word read                  Outcome
=========================  ==================================================================
Context state              The context is closed and one drop is counted under reason 10. The chain cannot be found, so its chunks are leaked
Staging or header bank     The packet is dropped under reason 10 and its chain is released
Allocation slot            As a staging bank
Cell payload               The open packet of the cell's stream is dropped under reason 10
Time-out shadow            The context is visited by the time-out check, which decides from the state word
Commit record              The packet is dropped under reason 10 instead of being passed to resolution, and its chain is released
=========================  ==================================================================

The head chunk and chain length of every commit entry are also held in flops,
so a packet whose commit record cannot be read still has its chain released and
leaks nothing. Such a packet is not counted as committed. Every drop under
reason 10 raises ``IRQ_REASM_DROP`` like any other drop.

Note that an unreadable state word is counted as a drop even when the context
held no open packet or was discarding the rest of one, because the state word
was the only record of it. The drop counter can therefore exceed the packets
lost by at most the number of state words read with an uncorrectable error.

Throughput
~~~~~~~~~~

The line path accepts one beat per cycle with interleaved interfaces, and the
fabric path one cell per cycle, both at once. A cell may end one packet and
start the next. Each path writes up to two DRAM beats per cycle into its queue,
and commit adds a beat 0 in the same cycle only while the queue has room for
three. The two channels take one beat each per cycle, and a path's second
queued beat may leave in the same cycle as its first when the two go to
different channels.

Each path reads the context words of a beat or cell two cycles before it
updates them, because the SRAM macros answer late in the cycle, and writes the
updated words a cycle after it has decided them. The decoded words are
registered, and the two writes that the read cannot see are forwarded into
that register, the newer first, so back-to-back beats of one context see each
other's updates. A word read with an uncorrectable error can therefore be read,
and reported on ``ram_err``, up to three times before it is rewritten, but it
is counted as one drop. A beat waits, and the path replays it three cycles
later, only when it needs a chunk that has not yet arrived or a queue is full.

The queues of each path are sized so that traffic in step on every stream
does not fill them:

==========================  =======  ========
Queue                       Line     Fabric
==========================  =======  ========
Chunk writes                10       12
Finished packets            2        4
Next-chunk requests         4        32
Releases                    4        4
First-chunk pool            8        8
==========================  =======  ========

The fabric's request queue holds one next-chunk request for each of 32
streams, so a round in which every stream starts a packet does not stall
while the pools are refilled. The processor path has three chunk writes and
two finished packets. A finished packet does not wait in its queue for its
writes, so two entries for the line and four for the fabric keep one packet
per cycle moving into commit.

The testbench measures both rates with prompt memory and allocation models.
A cell-rate measurement starts once the first 32 cells have been sent, and
passes when it takes at most 20 cycles more than the number of cells.

========================================  ==================================  ============================
Test                                      Traffic                             Result
========================================  ==================================  ============================
``reasm_line_rate_default``               4,000 beats of 64- to 1,500-byte    4,000 beats in 4,001 cycles,
                                          packets on 256 interfaces           no backpressure
``reasm_cell_rate``                       4,264 cells of 64- to 1,500-byte    4,264 cells in 4,264 cycles
                                          packets on 32 streams in step
``reasm_cell_rate_default``               4,294 cells of 64- to 1,500-byte    4,294 cells in 4,303 cycles
                                          packets on 128 streams in step
``reasm_cell_rate_long``                  10,316 cells of 1,024- to           10,316 cells in 10,316 cycles
                                          9,216-byte packets on 32 streams
========================================  ==================================  ============================
