Buffer manager
--------------

The buffer manager (``mzp_bufmgr``) owns the 65,536 chunks of the packet
buffer. Chunk ``c`` lives on DRAM channel ``c[0]``. The manager hands chunks to
reassembly one at a time, links each new chunk to the previous chunk of its
packet, keeps the copy count of every committed packet, and frees a packet's
chain after its last copy is released. Free chunks of each channel sit in an
on-chip cache that spills to and fills from a free-list ring in that channel's
DRAM. Its registers are listed in the register reference under Buffer manager.

Interfaces
~~~~~~~~~~

All data interfaces are valid/ready handshakes as described in Unit
interfaces, except where the table says there is no ready.

=========================  ===========  ======================  ==========================================================
Interface                  Direction    Payload                 Notes
=========================  ===========  ======================  ==========================================================
``alloc_req``              in           ``mzp_alloc_req_t``     At most one per cycle
``alloc_rsp``              out          ``mzp_alloc_rsp_t``     No ready. One cycle after the request is taken, in order
``count_wr``               in           ``mzp_count_wr_t``      Taken only in the cycle it enters the release pipeline
``rel[REL_*]``             in           ``mzp_release_t``       One per release source
``link_rd``                in           ``mzp_link_rd_t``       Ready is high whenever ``run`` is high
``link_rsp``               out          ``mzp_link_rsp_t``      No ready. Two cycles after the read is taken
``ring_wr``                out          ``mzp_ring_wr_t``       Spill beats of both channels
``ring_wr_rsp[2]``         in           ``mzp_wr_rsp_t``        No ready. One response per spill beat, in order per channel
``ring_rd``                out          ``mzp_ring_rd_t``       Fill reads of both channels
``ring_data``              in           ``mzp_ring_data_t``     No ready. One beat per fill read, in order per channel
``buf_status``             out          ``mzp_buf_status_t``    Free chunks per channel, registered
=========================  ===========  ======================  ==========================================================

``ring_wr.ring_beat`` and ``ring_rd.ring_beat`` carry the beat index within
the channel's ring (0 to 1,023 at the default build). Every input is held not
ready until ``run`` is high.

Free chunks
~~~~~~~~~~~

A chunk of a channel is free while it is in one of these places, and the free
count of the channel (``FREE0``, ``FREE1`` and ``buf_status``) is their sum:

* not yet handed out since reset (the fresh-chunk counter),
* in the channel's cache, or on its way into the cache from a fill,
* in the spill buffer, from the moment the spill gathers it until its write is
  acknowledged,
* in a ring beat whose spill was acknowledged, until the fill that reads the
  beat returns.

Every other chunk is chained (handed out and not yet returned by a chain walk)
or leaked. The manager keeps ``FREE0 + FREE1 + CHAINED + LEAKED`` equal to the
number of chunks at all times.

The cache of each channel is a FIFO of ``CFG.free_cache_depth`` entries (512 at
the default build, 128 in the small build) plus two prefetched entries. It is
fed from three sources, one chunk per cycle, in this order of priority: chunks
returned by the chain walk, chunks unpacked from a fill beat, and fresh chunks.
A fresh chunk is added while the channel still has fresh chunks and the cache
holds fewer than ``FILL_LOW`` entries. Fresh chunks of channel ``b`` are handed
out in the order ``b``, ``b + 2``, ``b + 4`` and so on. After reset the rings
are empty, and DRAM needs no initialization.

Spill. When the cache holds more than ``SPILL_HIGH`` entries and no spill of
the channel is busy, the manager gathers 32 entries from the cache into the
spill buffer and writes them as one ring beat at the ring tail. Entry k of the
beat is bits [16k+15:16k]. While a spill gathers, allocation may take only the
entries beyond the 32 that the spill still needs. An OKAY response adds the
beat to the ring. An error response sends the same beat again, up to
``SPILL_RETRY`` more times. After the last failure the 32 chunks are counted as
leaked, the beat is marked bad, and the tail moves on. One spill per channel is
in flight at a time.

Fill. When the fresh chunks of the channel are used up, the cache holds fewer
than ``FILL_LOW`` entries, and the ring holds at least one acknowledged beat,
the manager reads the beat at the ring head. Returned data is unpacked into the
cache at one chunk per cycle, entry 0 first. A read error discards the beat and
counts its 32 chunks as leaked. Either way the head moves on when the data
returns. One fill per channel is in flight at a time.

Bad beats. Each channel keeps a map of bad ring beats. The head and the tail
skip a bad beat one step per cycle. A bad beat is never written or read again
until the next reset.

For correct operation ``FILL_LOW + 32`` must not exceed ``SPILL_HIGH``, and
``SPILL_HIGH`` must be at least 32 and below the cache depth. The reset values
(a quarter and three quarters of the cache depth) meet these rules.

``CACHED0`` and ``CACHED1`` read the count that ``FILL_LOW`` and ``SPILL_HIGH``
are compared with.

After initialization
^^^^^^^^^^^^^^^^^^^^

Once ``run`` rises, each cache takes fresh chunks until it holds ``FILL_LOW``
entries, and reassembly fills its pools of first chunks (see Chunk allocation
in the Reassembly chapter). The pool requests alternate between the channels
by the allocation rule below, so each channel hands out half of them. With no
traffic and the reset values, the registers then read as follows.

===========================  ==================================================
Register                     Value
===========================  ==================================================
``FREE0``, ``FREE1``         ``num_chunks / 2`` less that channel's pool chunks
``CACHED0``, ``CACHED1``     ``FILL_LOW``
``CHAINED``                  The chunks held in the reassembly pools
``RING0``, ``RING1``         0
``LEAKED``                   0
===========================  ==================================================

At the default build that is 32,758 free and 128 cached chunks per channel and
20 chained chunks, and in the small build 2,038 free and 32 cached per channel.

Allocation
~~~~~~~~~~

Each request is answered one cycle after it is taken, and one request can be
taken every cycle.

======================  ==============================  ====================================================
Request                 Channel                         Refused (``ok`` = 0) when
======================  ==============================  ====================================================
``first`` = 1           The channel with more free      That channel's free count is at or below its
                        chunks, channel 0 on a tie      ``RESERVE`` register
``first`` = 0           The channel other than          That channel's free count is zero
                        ``prev[0]``
======================  ==============================  ====================================================

A refused response carries chunk 0. When the chosen channel has free chunks but
none in its cache (they are in the spill buffer or in the ring), the request
waits with ready low until a chunk reaches the cache. A granted continuation
writes the link ``prev -> chunk`` in the cycle the request is taken, so a link
read of ``prev`` from the next cycle on returns the new chunk.

Copy counts and releases
~~~~~~~~~~~~~~~~~~~~~~~~

Count writes and releases share one in-order pipeline that takes one operation
per cycle, chosen round robin among ``rel[0]`` to ``rel[3]`` and ``count_wr``.

* A count write sets the count of its head chunk. Counts run from 1 to 16.
* A release with ``direct`` = 1 frees the chain at once and does not read the
  count.
* A release with ``direct`` = 0 decrements the count, and the release that
  takes it from 1 to 0 frees the chain.

A chain is freed by handing ``head`` and ``nchunks`` to one of two chain
walks, through a queue of four chains. Each walk returns one chunk every
second cycle to the cache of its channel, and reads the chunk's link in the
same cycle. The link is registered before it is used as the next address,
because the read data crosses the SRAM macro array and its SECDED decoder. A
walk waits while the cache it needs is full, while a link read of segmentation
uses the same link bank, or while the other walk, which has priority, uses
the same bank or cache.

The following rules bind the sources of count writes and releases.

* A source must not present a counted release of a packet before the count
  write of that packet was taken. Resolution must not hand a copy to the queue
  manager before its count write is taken.
* Every copy is released exactly once, and a chain that was counted is never
  released with ``direct`` = 1.
* The link of a chunk is only meaningful while its packet is live. A link read
  of a released chunk returns an undefined value.
* A link read whose link word is uncorrectable answers with ``err`` set and an
  undefined ``next``. Output segmentation then marks the copy bad, as its
  error table says.

Requests that meet
^^^^^^^^^^^^^^^^^^

==========================================================  ==========================================================
Meeting                                                     Outcome
==========================================================  ==========================================================
Count write followed by a release of the same head          The release sees the new count in any cycle after the write is taken
Releases of one head in consecutive cycles                  Each sees the count left by the one before
Two releases of one packet in the same cycle                One is taken, the other waits a cycle. The chain is freed after the second
Allocation of a chunk that the walk returned                The link of that chunk was read before it entered the cache
Cache empty while its own spill is in flight                Allocation from that channel waits for the spill response and the fill that follows
A fill of the beat a spill is about to write                Cannot happen. A beat is written again only after its fill returned
==========================================================  ==========================================================

Errors and leaks
~~~~~~~~~~~~~~~~

=================================================  ===========================================================
Event                                              Effect
=================================================  ===========================================================
Spill write error, retries left                    The beat is written again
Spill write error after ``SPILL_RETRY`` retries    32 chunks leaked, the beat is marked bad
Fill read error                                    32 chunks leaked, the beat is free again
Uncorrectable cache word                           The word is dropped and one chunk leaked
Uncorrectable count word on a release              The whole chain (``nchunks``) leaked, the word is set to 31
Release that reads a count of 31                   Ignored, so further copies of a lost packet free nothing
Uncorrectable link word during a walk              The chunks not yet returned are leaked
Counted release that finds a count of 0            Ignored and counted in the statistics counter 0x3BB
=================================================  ===========================================================

Every leak raises ``irq_evt[IRQ_BUF_LEAK]`` for one cycle, and every ring
write or read error raises ``irq_evt[IRQ_MEM_ERR]``. Leaked chunks come back
with the next reset.

On-chip RAMs
~~~~~~~~~~~~

=============  =========================  ===============
RAM            Size                       Identifier
=============  =========================  ===============
Cache 0        ``free_cache_depth`` x 16  ``RAM_ID_BASE``
Cache 1        ``free_cache_depth`` x 16  ``RAM_ID_BASE`` + 1
Links 0        ``num_chunks / 2`` x 16    ``RAM_ID_BASE`` + 2
Links 1        ``num_chunks / 2`` x 16    ``RAM_ID_BASE`` + 3
Copy counts    ``num_chunks`` x 5         ``RAM_ID_BASE`` + 4
=============  =========================  ===============

Links bank ``b`` holds the successor of every chunk of channel ``b`` at address
``c >> 1``.

Registers
~~~~~~~~~

==========  ===============  ======  ====================================================
Offset      Register         Access  Meaning
==========  ===============  ======  ====================================================
0x000       ``FILL_LOW``     RW      Fill below this many cached entries
0x004       ``SPILL_HIGH``   RW      Spill above this many cached entries
0x008       ``RESERVE0``     RW      First chunks refused at or below this many free on channel 0
0x00C       ``RESERVE1``     RW      The same for channel 1
0x010       ``SPILL_RETRY``  RW      Retries of a failed spill before it is abandoned
0x020       ``FREE0``        RO      Free chunks of channel 0
0x024       ``FREE1``        RO      Free chunks of channel 1
0x028       ``CACHED0``      RO      Entries in the cache of channel 0
0x02C       ``CACHED1``      RO      Entries in the cache of channel 1
0x030       ``RING0``        RO      Chunks in the ring of channel 0
0x034       ``RING1``        RO      Chunks in the ring of channel 1
0x038       ``CHAINED``      RO      Chunks handed out and not yet returned
0x03C       ``LEAKED``       RO      Chunks counted as leaked since reset
0x040       ``SPILLS``       RO      Acknowledged spills
0x044       ``FILLS``        RO      Fills that returned data
0x054       ``BAD_BEATS0``   RO      Bad ring beats of channel 0
0x058       ``BAD_BEATS1``   RO      Bad ring beats of channel 1
==========  ===============  ======  ====================================================

Any other offset in the block answers with an error. The ring write and read
error responses, the zero-count releases and every leak are reported as
statistics events (``stat_ring_wr_err``, ``stat_ring_rd_err``,
``stat_underflow``, ``stat_leak``) and counted by the statistics engine, at the
indices of the control block's counter map. ``LEAKED`` keeps the total beside
the free and chained counts.

Throughput
~~~~~~~~~~

Allocation takes one request per cycle while the cache of the chosen channel
has entries. The release pipeline takes one operation per cycle while the
chain queue has room. The two chain walks return up to one chunk per cycle to
each cache, and one chunk per cycle on average when both are busy. A spill needs 32 free cycles of its cache's read port, and a
fill 32 free cycles of its write port. With fills of 32 chunks and a read
latency of 60 cycles, one channel can be refilled at about half a chunk per
cycle.

Protocol models
~~~~~~~~~~~~~~~

The allocation, spill, fill, commit and release protocol was model-checked in
Murphi before the RTL was written, together with a cycle model of the release
pipeline. ``make model`` runs both. The models led to these rules, all of which
the RTL follows.

* A counted release reads the count in the cycle it is taken (stage 0), computes
  the new count in stage 1, and writes it in stage 2. Stage 1 takes the value
  that stage 2 writes in the same cycle when both have the same head. Without
  this bypass the cycle model fails when a release follows its count write by
  one cycle.
* A read in stage 0 that meets the stage 2 write of the same head returns the
  new word (the two-port wrapper's write-first rule). Without it the cycle model
  fails when a release follows its count write by two cycles.
* The release pipeline admits an operation only when the chain queue has room
  for it and for every operation ahead of it, so the pipeline never stalls
  between its stages.
* A count write is taken only in the cycle it enters the pipeline, so no release
  can enter ahead of it.
* A walk reads a chunk's link in the same cycle it returns the chunk. Once a
  chunk is in a cache it can be reallocated and its link rewritten while the
  walk is still on its old chain, as the cycle model showed.
* The ring head moves when the fill data returns, not when the read is sent.
  A beat is therefore never written while a read of it may be outstanding, even
  though DRAM does not order reads against writes.
* A fill reads only beats between head and tail, which the tail passes only on
  an OKAY response.
* When a cache is empty while its own spill is in flight, allocation waits; the
  message model shows that the spill response and the fill always follow, so
  this cannot deadlock.

Verification
~~~~~~~~~~~~

The unit bench ``dv/bufmgr`` drives allocation, count writes, releases from all
four sources and link reads, and models the memory port's ring interface with
20 to 60 cycles of read latency and injected write and read errors. A
reference model tracks the owner of every chunk, and the bench checks that no
chunk is handed out twice, that every chunk returned to a cache had been
released, that spills and fills only touch ring beats in the right state, and
that at rest the free, chained and leaked counts match the model, after which
every free chunk is allocated once more.

==================  ================================================================
Test                What it covers
==================  ================================================================
bufmgr_random       Chains of 1 to 37 chunks, drops, 1 to 16 copies, link reads
bufmgr_errors       Ring write and read errors, abandoned spills, bad beats
bufmgr_spill_race   A cache running empty while its own spill is in flight
bufmgr_congestion   Two interfaces, one congested output holding its chunks
bufmgr_pipeline     The counterexamples of the cycle model
bufmgr_ecc          Uncorrectable link and copy-count words
bufmgr_reset        Reset in mid-traffic, then traffic again
bufmgr_full         The random test at the default build
==================  ================================================================

An uncorrectable word in a cache is handled as the table above says but is not
yet injected by these tests, because the bench cannot tell which chunk it held.
