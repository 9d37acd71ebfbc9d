Top-level verification
======================

The top-level testbench (``dv/top``) drives every port of ``mzp_top`` from
plain SystemVerilog classes and checks every packet that leaves against one
transaction-level reference model written from the interface specification.
The same testbench runs in the simulator and in Verilator. It is built for the
SMALL build (``tb_top``), the default build (``tb_top_default``) and the
16-interface, 4-port and 32-port builds.

Environment
-----------

=====================  ==========================================================
Part                   What it does
=====================  ==========================================================
Line source and sink   AXI4-Stream beats of up to 256 interfaces, interleaved,
                       paced in datagram bytes, with aborts, cuts and
                       back-pressure
Fabric model           The other ports of the switch. Packs packets into cells,
                       grants and returns transmit credits per destination,
                       takes receive credits, and unpacks and checks the cells
                       that the block sends. Control cells are checked field by
                       field, and a test of the rate exchange can attach the
                       other ports' side of it
Processor agents       64-bit streams with the internal header, and window
                       credits returned for every packet taken
DRAM models            Two AXI4 slaves with 20 to 60 cycles of read latency,
                       out-of-order returns across IDs and injected errors
Reference model        One transaction-level model for every test. It predicts
                       each packet from the reassembly checks through a linear
                       longest-prefix match, a dictionary of flows, a linear
                       scan of the filter rules and resolution, with the
                       multicast and monitor copies, the queue of every copy,
                       the rebuilt internal header and the counters of the
                       built units. The statistics model and the scheduler
                       models (exact SCFQ of an interface, the window of a
                       processor queue) are parts of it
Route builder          Tree Bitmap images in the layout of the route lookup
                       chapter, checked against the linear match by the
                       ``top_model`` test
Scoreboards            One for each output port (line, fabric and processor),
                       fed by the reference model, with order per flow, the
                       internal header, the bad-data marks, throughput and
                       latency (see `Scoreboards`_)
Capture check          Line output written to a pcap file and dissected by an
                       independent script
=====================  ==========================================================

Scoreboards
-----------

The reference model predicts every packet as a list of copies, each with its
output port, port number, queue, header fields and its flow at that output.
A packet whose answer depends on a table update carries one answer for each
table version that may be live while it is in the block, or the old and the
new answer of the update. The predictions are held once, by packet, and each
output port has a scoreboard of its own that checks the copies leaving it:

==================  ==============================================================
Scoreboard          What it checks at each departure
==================  ==============================================================
Line output         The copy is due on that interface, its bytes, its bad mark,
                    its place in its flow, and the capture
Fabric output       The copy is due to that destination in that queue, its bytes,
                    the header that output segmentation rebuilt, its bad mark and
                    its place in its flow
Processor output    The same as the fabric output, by processor queue, and a
                    window credit returned for it
==================  ==============================================================

A copy must keep its place among the copies of its flow at its output (the
same input, queue and 5-tuple), as the specification's ordering rules require.
Copies of different flows may leave in any order. A packet with several
answers is checked only never to overtake a later packet of its flow. The
first departure of such a packet rules out every answer that does not hold
that copy, so the copies on the other ports must then come from the answer
that remains. At the end of a test each scoreboard reports the copies still
due on its own port. A copy that the model marks as optional (a copy into a
queue that the test holds at its limit) may be missing.

When the model predicts a discard at admission or a push-out drop, the
dropped packet's prediction is taken back from every port, so that its
departure fails the test.

Table loads
-----------

Tests on the SMALL build write their tables through the table window.
Tests on the default build load full route tables (16,384 IPv4 and 4,096 IPv6
prefixes with a default route of each family, about 117,000 words) through a
backdoor once initialization has ended. The line-rate tests also load every
flow entry (4,096), every multicast copy list (1,024 groups, one block each)
and 256 filter rules the same way. The testbench encodes each word with its
own SECDED encoder, of any width up to 565 data bits, splits the codeword
across the macro tiles of its RAM and hands every tile image to the SRAM macro
simulation models, which copy them into their arrays in one time step. The
load takes no clock cycles, and the test fails if any tile image finds no
model. The filter rules go into the shadow bank, word by word as the filter
chapter places boundaries in the levels of its search, and a swap makes them
active. Words whose wrapper holds its array in flops (the upper search levels
and the exclusive mask) and the group words are written through the window.
The testbench then reads a random sample of every table's words back through
the window, which decodes them. ``top_full_line_window`` loads its route table
through the window instead, and the classification tests on the SMALL build
(``top_class_*``) and the update tests write every table through the window.

The flow table of a line-rate test holds 80 percent of the traffic's own flows
and other flows up to the full 4,096, each entry of a chain in the bank after
its predecessor's. Rules are cut around traffic flows, a quarter of them
monitor rules that match one pair of ports. Actions keep each copy on the side
of the block its packet was headed for (a VOQ for ingress, a line queue for
egress), with a few processor copies and, for ingress flows, small multicast
groups of one to three VOQ copies, so that neither output is offered more than
its line rate. The other groups hold up to 16 copies.

Checks at the end of a traffic test
-----------------------------------

Every traffic test waits until the block is at rest and then reads the buffer
manager and queue manager registers:

* ``FREE0 + FREE1 + CHAINED + LEAKED`` equals the number of chunks,
* ``CACHED`` plus ``RING`` of a channel is at most its ``FREE`` count,
* ``CHAINED`` is at most the 20 chunks of reassembly's first-chunk pools, plus
  the chunks of packets that the queue manager counted as leaked,
* ``LEAKED`` equals what the test expects (zero unless it injects DRAM errors),
* no descriptor is queued, and the free and leaked descriptors add up to the
  build's descriptor count.

Every test that carried traffic also reads the statistics engine when it ends.
A model of the port taps counts the handshakes at the testbench's ports as the
counter map of the specification defines them: line receive beats per
interface, line transmit, processor receive and processor transmit packets at
their last beat, and fabric cells per source and destination port. Each pair of
the map (``2 * num_if + 2 + 2 * num_fab_ports`` pairs, 42 at the SMALL build) is
read whole through ``STAT_READ`` and compared with the model, and
``STAT_LOST`` and ``STAT_BAD_INDEX`` must read zero. When traffic still runs
during the read (control cells of the rate exchange), the read must lie between
the model's counts 48 cycles before it and just after it. A pair that the test
made uncorrectable restarts at its next update, or reads zero with
``STAT_STATUS.ERR`` when nothing updated it. Units' own counters can join the
check by adding their indices and predictions to the model's table.

RAM errors
----------

These tests run on the SMALL build, seeds 1 and 2, and inject through
``INJ_CTRL`` into every RAM identifier that the specification lists. Words are
never flipped twice, so one-bit flips stay correctable.

===========================  ===========================================================
Test                         What it covers
===========================  ===========================================================
``top_ram_errors_corr``      Four rounds of one-bit flips in each of the 61 RAMs under
                             classified, multicast and fabric traffic with scrub
                             running. Every copy must leave as the model predicts, the
                             unit counters and the chunk and descriptor counts must
                             match, and no RAM may count an uncorrectable error. Then
                             one flip per RAM at rest, which scrub must find and count
                             once, or once per memory where memories share an
                             identifier, or up to once per refresh round for the
                             shaper parameters, which the refresh reads at rest. Last,
                             two statistics pairs made uncorrectable, one restarted by
                             traffic and one read back with ``ERR``
``top_ram_errors_uncorr``    Two rounds of two-bit flips in 58 RAMs while the outputs
                             are held and the queues full. Packets may be lost or leave
                             marked bad, but a packet that leaves unmarked must be whole
                             and predicted. A copy that read past a bad chunk link
                             carries another chunk's bytes, stamp included, so a marked
                             copy is matched to its prediction by its port, length and
                             first chunk. The units' event counters that the test reads
                             may end with ``ERR`` only where its flips made their word
                             uncorrectable. At rest every chunk is free, chained or
                             leaked and every descriptor free, queued or leaked. A reset
                             brings the leaked resources back, and clean traffic after
                             it must pass with nothing leaked. The flow state, bucket
                             heads and calendars of the line scheduler get no two-bit
                             flips, because the specification leaves their interface
                             undefined until the next reset
``top_ram_errors_qstate``    Two-bit flips in three enqueue-side and three dequeue-side
                             queue state words of queues holding packets and in the
                             interface count word of one busy interface, while the
                             outputs are held and arrivals still come, then more
                             traffic to the same queues. Only packets of the flipped
                             queues may be missing, every other packet must leave in
                             order and once, and the missing ones must equal the
                             descriptors still queued plus the statistics counter of
                             arrivals discarded at broken queues. The
                             buffer's chained chunks must match the class counts within
                             the reassembly pools, nothing may leak, and a reset and
                             clean traffic follow
``top_ram_errors_queue``     One-bit, then two-bit flips in descriptor and link words
                             of queued packets. Every lost packet is counted by the
                             queue manager and its chunks as leaked
===========================  ===========================================================

Measured in the simulator (``make test T=NAME SIMULATORS=sim``):

===========================  ===========================================================
Test                         Result
===========================  ===========================================================
``top_ram_errors_corr``      Seeds 1 and 2 pass. About 300 corrected reads in 60 RAMs
                             under traffic, every one of the 61 RAMs counted its flip at
                             rest, and 8,244 copies (seed 1) left as predicted
``top_ram_errors_queue``     Seeds 1 and 2 pass. On seed 1, 142 packets (258 chunks)
                             lost, counted by the statistics engine as 4 descriptor
                             errors and 138 leaked descriptors after 9 link flushes,
                             and the leaked chunks counted were 258. On seed 2, 92
                             packets and 163 chunks, 4 and 88 after 4 flushes
``top_ram_errors_uncorr``    Seeds 1 and 2 pass, with 204 and 487 packets lost or held
                             and 103 and 422 counted by the units, the rest held in
                             broken queues. In an earlier run with only the queue
                             manager's state RAMs flipped (``+ram_first=45
                             +ram_last=47``) both seeds passed, with 109 and 96 packets
                             held in broken queues
``top_ram_errors_links``     Seeds 1 and 2 pass. On seed 2, one copy marked bad with
                             another packet's stamp, and one chunk leaked
``top_ram_errors_qstate``    Seeds 1 and 2 pass. On seed 1 ten queues may break, 112
                             packets (251 chunks) did not leave, 20 held and 92
                             discarded at broken queues, and the buffer chains 74
                             chunks against 54 in the class counts. On seed 2, 236
                             packets, 58 held and 178 discarded, 167 chunks chained
                             against 147
===========================  ===========================================================

The statistics check passed at the end of ``top_unicast_64``, ``top_unicast_65``,
``top_unicast_reset``, ``top_unicast_proc``, ``top_unicast_errors``,
``top_errors_checks`` (seeds 1 and 2), ``top_review_proc_ih``, ``top_class_mixed``,
``top_xchg_rates`` (seeds 1 and 2, with control cells during the reads),
``top_full_line_1500`` (546 pairs at the default build), ``top_errors_dram``,
``top_unicast_backpressure``, ``ctrl_stats_top`` and the RAM error tests. In Verilator,
``top_unicast_64`` and both seeds of ``top_ram_errors_queue``, ``top_ram_errors_uncorr`` and
``top_ram_errors_links`` pass. On seed 1 of ``top_ram_errors_links``, a 576-byte copy to
fabric port 3 left marked bad with the stamp of a 64-byte packet for port 1 in its third
chunk, and one chunk was leaked. On seed 2 of ``top_ram_errors_uncorr``, the resolution
counter 0x397 read back with ``ERR`` after the test's own flip of its word.
Seeds 1, 2 and 4 of ``top_ram_errors_corr`` pass in Verilator and in the simulator, with
the corrected reads of reassembly's RAMs bounded by the unit's rule.

Tests of the default build
--------------------------

Each runs on seed 1 in both simulators. Traffic uses 512 flows over every
interface and every fabric destination, and the peers grant 32 credits per
destination.

=========================  ==========================================================
Test                       What it covers
=========================  ==========================================================
``top_full_line_64``       64-byte IPv4 at 10 Gb/s on the line and from the fabric
``top_full_line_65``       65 bytes, the same
``top_full_line_129``      129 bytes, the same
``top_full_line_1500``     1,500 bytes, the same
``top_full_line_9216``     9,216 bytes, the same
``top_full_line_mixed``    A mix from 64 to 9,216 bytes
``top_full_line_v6``       IPv6 from 100 bytes on the line, the mix from the fabric
``top_full_line_window``   The mix with a table written through the window
``top_full_contexts``      All 256 line contexts open, one packet cut and timed out
``top_full_qm_errors``     Correctable, then uncorrectable errors in descriptor
                           and link words of queued packets
``top_full_credits``       65-byte packets to one destination with a given number
                           of credits (``+credits=N``, ``+credit_delay=D``)
``top_full_parked``        12 of 16 destinations short of credit, DRAM reads
                           counted against the beats the packets need
``top_full_live_tags``     IPv6 /128-heavy tables at 100 bytes, peak of
                           ``STATUS.LIVE_TAGS`` of resolution
``top_full_spread_64``     1,500 64-byte packets from the fabric to random
                           interfaces and classes beside 1,500 64-byte line
                           packets, one route to each other port, no shapers,
                           seeds 1 and 2, in the simulator only
``top_full_one_if_64``     The same with every fabric packet for one interface
=========================  ==========================================================

Each line-rate test checks both inputs and both outputs at 9.8 Gb/s or more,
every copy against the model, the reassembly, resolution and route
counters, and the capture. Apart from ``top_full_line_window``, the tests load
every classification table full (see `Table loads`_) and also check the
exact-match, filter and resolution counters, and that the traffic met flows,
exclusive and monitor rules and multicast groups. Latency is taken from the
last beat of a packet on the line input to its departure on the fabric.

Results
-------

Measured on seed 1 at the default build, with 32 credits per destination
returned 4 cycles after each cell unless the test says otherwise. Rates are
datagram bytes. An output counts as keeping up when it runs at 9.8 Gb/s or
more over its departures, or when its last packet leaves within 1,000 cycles
of the last input. Latency runs from the last beat on the line input to the
departure on the fabric. Each figure is from the simulator, with Verilator's
in parentheses where it differs. Both inputs ran at 9.98 to 10.04 Gb/s in
every run.

==============================  ============  ==============  ===========================  ========
Test                            Line out      Fabric out      Latency (cycles)             Verdict
                                (Gb/s)        (Gb/s)          min, mean, max
==============================  ============  ==============  ===========================  ========
``top_full_line_64``            6.50          8.85            144, 708, 1,570              fails
``top_full_line_65``            7.13          8.73            124, 1,355, 3,530            fails
``top_full_line_129``           8.56          9.94            125, 189, 231                fails
``top_full_line_1500``          11.45         9.52            172, 219, 707                passes
``top_full_line_9216``          11.46         9.52            316, 508, 3,020              passes
``top_full_line_mixed``         10.96         9.70            137, 215, 640                passes
``top_full_line_v6``            10.99         9.78            129, 232, 1,294              passes
``top_full_line_window``        9.96 (9.97)   10.02 (10.00)   98, 182, 514                 passes
==============================  ============  ==============  ===========================  ========

The rows of ``top_full_line_64``, ``_1500``, ``_9216``, ``_mixed`` and
``_v6`` were measured in the simulator with every classification table full.
Their outputs carry the monitor copies as well, and their drop actions take
part of the offered load away, so a rate can lie above or below the 10 Gb/s
offered. Both outputs of ``_1500``, ``_9216``, ``_mixed`` and ``_v6`` ended
within 471 cycles of the last input. The rows of ``_65`` and ``_129`` are from
runs with the route tables alone and were not run again with the full tables,
nor was any line-rate test run in Verilator with them.

At 64, 65 and 129 bytes the line output falls short with egress traffic spread
over all 256 interfaces. The same 64-byte traffic over the 16 interfaces of the
SMALL build leaves at 9.85 Gb/s (``make test T=top_unicast_64``). The fabric
output falls short at 64 and 65 bytes spread over 128 VOQs.

Fabric credits for 65-byte packets to one destination, each credit returned
25 cycles after its cell (``make test T=top_full_credits``, ``+credits=N``):

=======  ===================  ==============================================
Credits  Fabric out (Gb/s)    Last packet after the last input (cycles)
=======  ===================  ==============================================
16       5.22                 backlog grows for the whole run
32       8.63                 backlog grows for the whole run
40       9.51                 770
44       9.74                 466
48       9.79                 under 630
=======  ===================  ==============================================

The registered test runs at 48 credits.

``top_full_spread_64`` and ``top_full_one_if_64`` check every packet against the
model and the line output as the line-rate tests do. They also follow a 10 Gb/s
server fed by the fabric input's cells, counted in the datagram bytes that start
in each cell, and report how long after it the line output ends. Measured in the
simulator on seeds 1 and 2:

=========================  ==============  ==========================================
Test                       Line out        Last packet after the 10 Gb/s server
                           (Gb/s)          (cycles)
=========================  ==============  ==========================================
``top_full_spread_64``     4.32, 4.33      9,204, 9,214 (fails)
``top_full_one_if_64``     10.02, 9.98     171, 180 (passes)
=========================  ==============  ==========================================

Both inputs ran at 10.00 Gb/s and no packet was lost. The 64-byte line output
keeps up on one interface and falls to under half the line rate when the same
packets are spread over the 256 interfaces.

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Figure
     - Measured
     - Measured by
   * - DRAM read beats read again while 12 of 16 destinations have no credit for 10,000 cycles,
       48 credits per destination otherwise
     - 81 of 14,625 (0.6 percent), 86 in Verilator, none with plenty of credit. Line output
       10.06 Gb/s and line input 10.14 Gb/s meanwhile
     - ``make test T=top_full_parked``
   * - Peak of ``STATUS.LIVE_TAGS`` of resolution, IPv6 /128-heavy tables, 100-byte IPv6 on the
       line and 64-byte packets from the fabric at 10 Gb/s each
     - 48 of 128 in 4,000 reads (47 in Verilator)
     - ``make test T=top_full_live_tags``
   * - All 256 line contexts open, one packet cut
     - 256 open at once, one time-out, no chunk leaked
     - ``make test T=top_full_contexts``

Congestion
----------

The model follows the best-effort queues of one interface through admission
and push-out as the queue manager chapter states them: the packet limit of a
queue, the chunk limit of its admission class, and at each admitted arrival
with the interface's occupancy at or above ``BE_LIMIT``, the choice of the drop
queue with its hysteresis and the drop of that queue's head. It does not follow
the descriptor and chunk reserves. It predicts the fate of each arrival before the
packet is sent, and takes the prediction of a pushed-out packet back from the
scoreboards.

``top_congestion_pushout`` (SMALL build, seeds 1 and 2) holds the line output
and fills the path to it with 40 packets of another interface, then checks
that the queues of that interface stand still between two reads, so that
nothing is dequeued while the model follows the congested interface. It sets
``BE_LIMIT`` to 80 chunks, a limit of three packets on one of the four
queues and another queue alone in an admission class of 15 chunks, and sends
60 packets of 576 to 1,500 bytes in 12 flows, three for each queue, through one
fabric input, so that arrivals reach the queue manager many cycles apart. It
then checks the packets and chunks that each of the four queues holds through
``TBL_QM_QCFG``, releases the output, and checks that exactly the kept packets
leave, in flow order, and that the statistics count the predicted push-outs
and the discards at each limit.

In the simulator (``make test T=top_congestion_pushout SIMULATORS=sim``), seed 1
admitted 37 of the 60 packets, discarded 17 at the packet limit and 6 at the
class limit, and pushed out 20, and seed 2 admitted 40, discarded 11 and 9, and
pushed out 20, each packet as the model predicted. In Verilator, whose packets
differ, seed 1 discarded 10 and 10 and pushed out 23, and seed 2 discarded 12
and 13 and pushed out 16, also as predicted.

Length claims and buffer recovery
---------------------------------

These tests run on the SMALL build, seeds 1 and 2, in both simulators. The
claim tests add the truncated and length-mismatch counters (0x382 and 0x383)
to the statistics check, with the bytes that the Packet checks section gives
each drop, and check ``IRQ_STATUS.REASM_DROP`` and the ``irq`` pin with only
that interrupt enabled.

==============================  ==============================================================
Test                            What it covers
==============================  ==============================================================
``top_reasm_claim6``            A 33-byte IPv6 packet on interface 5 in two back-to-back
                                beats with a payload length of 0xFFF9, alone in the block and
                                under a route, which must be counted as truncated with 33
                                bytes. Then 20 IPv6 packets of 41 to 300 bytes with payload
                                lengths of 65,497 to 65,535 on different interfaces among good
                                line and fabric packets, each truncated, none a length mismatch.
                                Last, a 9,216-byte packet claiming 65,575 bytes (truncated) and
                                a 9,250-byte one (over-length, 9,248 bytes counted)
``top_reasm_claim4``            A 600-byte IPv4 packet on interface 1 in 19 back-to-back beats
                                with IHL 5, a total length of 65,530 and a correct checksum,
                                then a good 100-byte packet on interface 2. The line input
                                must take both within 2,000 cycles, the first is truncated
                                with 600 bytes and the second leaves. Then every total length
                                from 65,520 to 65,535 in packets of 241 to 1,500 bytes among
                                good traffic, and packets of 9,216 and 9,300 bytes claiming
                                65,535 and 65,530 (truncated and over-length)
``top_reasm_refused_pool``      Shapers of interfaces 1 to 4 on at rate 0 after one packet
                                each, ``RESERVE0`` and ``RESERVE1`` at 0 to 8, and fabric
                                packets of 200 to 2,000 bytes for those interfaces worth 4,700
                                chunks, so that the last ones are refused. The packets that
                                never leave once the shapers are off must equal the no-buffer
                                count, and those held at once must fit in the buffer. After
                                20,000 quiet cycles, 12 fabric and 12 line packets must all
                                leave with no further drop and no drop interrupt
==============================  ==============================================================

The claim tests add the over-length counter (0x381) to the statistics check as
well. All three pass on seeds 1 and 2 in the simulator and in Verilator
(``make test T="top_reasm_claim6 top_reasm_claim4 top_reasm_refused_pool"``).
In ``top_reasm_refused_pool`` the simulator's seed 1 set the reserves to 6 and
offered 950 packets (4,700 chunks), of which 126 were refused and 4,079 chunks
were held behind the shapers, and seed 2 set 7 and offered 970, with 119
refused and 4,080 chunks held. At rest the free counts then add up to 4,076 of
4,096, the other 20 chunks being in the first-chunk pools.

Rate exchange
-------------

A test of the exchange programs ``PORT_ID``, ``CAPACITY`` and every
reservation of the fabric scheduler, sets ``XCHG_CTRL``, and attaches the other
ports to the fabric model. Each of them sends the block one control cell per
period with its report (its period number, reservations and backlogs toward
the block), a rate set of its own for the block's VOQs with the block's report
number, the release of that set and the echo of the newest set it heard. As
outputs, the other ports keep the block's highest rates and bases by the rules
of the interface specification, raised only by their releases, and as inputs
they take bases from the reservations that the block's report numbers have
acknowledged. Cells to the block are lost at random (never more than two in a
row) and delayed by up to 200 cycles, and are held back from the 48 cycles
around each of the block's boundaries, so that every snapshot the block takes
is known. Cells from the block are lost at random before the other ports act
on them. ``+xchg_out_min``/``+xchg_out_max`` and ``+xchg_in_min``/``+xchg_in_max``
set the crossing of the control cells from and to the block in cycles, kept in
order per port, and the tests take the bounds of the specification's "Crossing
time" from the longest of them (``D``).

The fabric model predicts every set that the block allocates as an output
with exact integer arithmetic and compares it with the rates in the block's
control cells and with its ``ALLOCATED`` window, read in chunks of one period
and compared with the set that the period's cells carry. It checks
``report`` and ``report_valid`` in every cell from the block and sums every
released set from the cells. For the block as an input, it predicts the
highest rate that the rules let it apply toward each other port, with the
acknowledgments that open at its 124th boundary, and checks every read of
``APPLIED`` against that and against the bound that the other port keeps.

==========================  ==================================================
Test                        What it covers
==========================  ==================================================
``top_xchg_rates``          Traffic both ways at 10 Gb/s to every other port,
                            25 percent of the cells lost each way, reports that
                            change every four periods and oversubscribe the
                            block in the middle third, 60 checks of every
                            ``APPLIED`` and ``ALLOCATED`` rate
``top_xchg_pace``           Every VOQ paced at 1,200 (0.0183 cells per cycle)
                            below its offered load, while both inputs run at
                            10 Gb/s. Cells taken by each VOQ over 40,000 cycles
                            must stay within four cells and two packets of its
                            rate, and all VOQs together must reach 90 percent
                            of theirs. Also at the default build and, in the
                            simulator only, at 4 and 32 ports
``top_xchg_output_reset``   A reset of the block while one other port is
                            silent and the others still apply its sets, with
                            its first cell to one of them lost (below)
``top_xchg_drift``          The block's own reservations zero. The other
                            ports report reservations below ``C / (16 * N)``
                            and backlogs of 20,000 to 100,000 bytes that
                            drift by a factor of 0.97 to 1.03 every period,
                            and one port's class 0 reports no reservation and
                            a backlog of 150,000 bytes from period 12, for 160
                            periods (below)
``top_xchg_drawn``          The same with the backlogs drawn anew every period
``top_xchg_drift_loss``     The drift with 2 percent of the cells lost each
                            way, never more than two in a row (``+loss_pct=N``
                            for another rate)
``top_xchg_slow``           The drift with the block's cells crossing in 800
                            to 1,200 cycles
``top_xchg_swap``           Two ports reserve 0.9 and 0.6 of ``C`` in class 0,
                            swap their reservations in period 14 and fall
                            silent after it. No released set may sum past
                            ``C``, and the final set must count both at the
                            bases of the last release. Also at the default
                            build
``top_xchg_lost_raise``     One port raises its reservation in period 14 and
                            every later report of it is lost while it still
                            hears the block. Then the block raises its own
                            reservation toward a third port and its cells to
                            that port are lost, so that its ``APPLIED`` must
                            fall back to the acknowledged base
==========================  ==================================================

In ``top_xchg_output_reset`` the other ports also play inputs toward the block
and apply its sets by the input rules of the interface specification: a lower
rate as its cell arrives, the whole set once the cell names it released, zero
and no base on a cell with ``released_valid`` clear, ``zero`` in their reports
from such a cell until one that names a release, the last base after four
periods without a cell, and zero with no base after 16. Before the reset two
ports apply half the capacity each. One of them then falls silent, sending
nothing and hearing nothing, the block is reset and initialized again, its
first cell to the other one is lost, and a third port reports a reservation of
nearly the whole capacity. The test checks the sum of the rates that the other
ports apply toward the block after every cell from the block and at every
period boundary, checks that the first cell to each port after the reset names
no released set and that the first release, with one port silent throughout,
is of set 16, and then sends 300 packets from the two live ports, every one of
which must leave on the line.

In the drift tests the other ports play inputs toward the block by the same
rules and echo the newest set that reached them with valid rates, taken or
not. Every set in the block's cells must lie within ``C / 4096`` of the
allocation computed in double precision from the reports that reached the
block, and the rates that the inputs apply must never sum past ``C``. The
allocation of every period must reach each input within ``5D + 8`` periods of
its snapshot, by a set of that period or a later one that the input takes,
plus ``2D + 4`` periods for each control cell lost either way since the period
before the allocation, and ``PERIOD`` must name a new released set at least
every ``2D + 4`` periods while no cell is lost. The late VOQ must apply a rate
within ``5D + 8`` periods of the snapshot that first holds its backlog. The
tests report the distribution of these delays and the mean share of ``C``
that the inputs may apply.

Measured on the simulator with seed 1 (``make test T=NAME SIMULATORS=sim``);
the tests that ``dv/top/tests.mk`` registers for Verilator also pass there, every seed:

==============================  ===========================================================
Test                            Result
==============================  ===========================================================
``top_xchg_rates``              Passes. 12 sets released by the block and 96 by the other
                                ports, 174 cells with valid rates checked for their report
                                numbers, the largest released set 25,008 of 25,803
``top_xchg_pace``               Passes, 53 s wall
``top_xchg_output_reset``       Passes. 47 released sets summed from the cells, the largest
                                25,802 of 25,803
``top_xchg_drift``              Passes. 54 sets released in 160 periods, never more than 2
                                periods apart, every allocation taken within 4 periods (2
                                periods 159 times, 3 156 times, 4 156 times), the inputs
                                apply 99.3% of ``C`` on average and at most 25,794 of 25,803,
                                and the late VOQ applies a rate 3 periods after its snapshot.
                                480 sets within 1.0 of double precision
``top_xchg_drawn``              Passes, with the delays of ``top_xchg_drift`` and 88.1% of
                                ``C`` applied on average
``top_xchg_drift_loss``         Passes. 51 sets released, allocations taken within 7
                                periods, at most 25,794 of 25,803 applied
``top_xchg_slow``               Passes. ``D`` is 5 periods. 24 sets released, never more
                                than 6 periods apart (bound 14), allocations taken within 12
                                periods (bound 33), the late VOQ's rate applied 10 periods
                                after its snapshot, at most 31,221 of 31,232 applied
``top_xchg_swap``               Passes. 47 released sets summed from the cells, the largest
                                31,232 of 31,232, and the last set counts the silent ports at
                                18,739 and 12,492
``top_xchg_swap_default``       Passes. 50 released sets, the largest 28,160 of 28,160
``top_xchg_lost_raise``         Passes. 181 released sets, the largest 31,232 of 31,232. The
                                block applies 6,246 toward the third port, its acknowledged
                                base, and that port has released 25 sets counting it at base
==============================  ===========================================================

Formal proofs
-------------

``make formal`` proves the properties that random simulation is least likely
to break, at small sizes, with SymbiYosys. Each property sits in a check
module in ``dv/formal`` beside the module it checks, or in a property module
that a check instantiates and that the unit benches bind into the unit. A
queue or FIFO check numbers every entry that goes in and out, keeps the data
of one entry whose number the solver chooses, and asserts that the entry comes
out with that number and that data, so one proof covers order, loss and
duplication for every entry. CI runs the jobs of ``dv/formal/jobs.txt``, and
``make regress`` (or ``make formal-long``) also runs the longer ones of
``dv/formal/jobs_long.txt``. Both tables give each job's sizes and depth.

The proofs read the design without the concurrent assertions at the end of
each module, or in a generate block, which the proof front end can't parse.
The simulator runs those. Each check states its properties twice, once as a
clocked assertion of one expression for the proof and once as an implication
for the simulator. ``formal_sim`` runs the checks in the simulator and in
Verilator with random traffic that keeps to the proofs' assumptions, and
``formal_chan_sim`` runs the buffer manager channel check the same way with a
ring model behind the channel. The proofs of whole units read the design with
the SECDED codec replaced by the stand-ins in ``dv/formal/abstract``, which
store the data with clear check bits, and with a plain model of the one SRAM
macro that their small builds still use, because no error is injected.
Jobs whose engine ends in ``x`` (``bmc3x``) map the design to gates and leave
every undefined value free in every cycle, such as a read past the end of a
vector, which the AIGER engines can't take otherwise. Such a job names the
failing cycle but writes no trace.

==================  =============================================  ===============
Job                 Properties                                     Depth
==================  =============================================  ===============
``fifo_flop``       Flop FIFO of 4: order, no loss or              16 cycles
                    duplicate, occupancy, output within a cycle
``skid``            Skid buffer: the same                          16 cycles
``fifo_ram``        FIFO of 4 over a RAM wrapper, with scrub and   18 cycles
                    one correctable error injected anywhere:
                    the same, and no error flag on any entry
``fifo_ram_reg``    The same with the read register                18 cycles
``qm_free``         Descriptor free list of 5: a descriptor is     20 cycles
                    never handed out while held, the free count
                    matches, a free descriptor reaches the head
                    within 3 cycles, scrub and one correctable
                    error beside it
``rr_pick``         Round-robin picker of 40: the pick is a        Unbounded
                    wanted entry and the first after the pointer   (induction)
``bufmgr_chan``     Buffer manager channel of 128 chunks with a    18 cycles
                    cache of 4, thresholds left free: a tracked
                    chunk is handed out only while free, written
                    to the ring at most once and only while free,
                    and read back only from the beat it was
                    written to, and the free count plus the
                    chunks out and leaked stays at 64
``secded``          SECDED codec of 16 data bits: a clean word     Every word
                    decodes unchanged with no flag, one flipped    (one cycle)
                    bit is corrected and flagged, two are flagged
                    uncorrectable
``qm_order``        Queue manager with 8 descriptors, one fabric   30 cycles
                    port, two flows, two interfaces and one
                    processor queue (27 queues): a tracked
                    packet, on a tracked queue, leaves once and
                    exactly after the packets enqueued before it
                    on that queue, a dequeue finds the queue
                    empty only when every arrival before its
                    slot has left, and nothing is discarded
``alloc_sum``       Rate allocator at one port (8 VOQs) with       56 cycles
                    2-bit reservations, backlogs and capacity:     (a set is
                    the released set never sums past ``C``, or     first released
                                                                   at cycle 44)
                    past the bases of the inputs counted at base
                    where those alone exceed ``C``, and has a
                    rate for every VOQ
``fab_progress``    Fabric scheduler at one port (8 VOQs), every   20 cycles
                    input free: a burst starts only on a ready
                    VOQ, and no VOQ that stays ready waits past
                    7 bursts of others
``route_update``    Route lookup with a root of 4 bits and 4       30 cycles
                    words per bank, IPv4 lookups: a lookup that
                    one window write can reach answers with the
                    walk of the old or of the new tables
==================  =============================================  ===============

The jobs that only the regression runs are these.

==================  =============================================  ===============
Job                 Properties                                     Depth
==================  =============================================  ===============
``alloc_sum2``      ``alloc_sum`` at two ports (16 VOQs), so       64 cycles
                    that a set mixes inputs counted at base with   (not run since
                    shared ones                                    the backlogs
                                                                   moved to RAM)
``qm_order_deep``   ``qm_order`` to 32 cycles, the first five      32 cycles
                    dequeue slots after initialization
==================  =============================================  ===============

A bounded job holds for every trace of its depth from reset and says nothing
past it. The RAM FIFOs and the free list are checked with one-bit entries,
because the order check needs one bit of data to tell two entries apart, and
deeper runs of those jobs did not finish within ten minutes because of the
SECDED parity trees.

The channel check follows one chunk, whose number the solver chooses, through
the cache, the spill buffer, the ring and back, and so covers every chunk. The
proof replaces the SECDED codec by the stand-ins in ``dv/formal/abstract``,
which store the data with clear check bits, because no error is injected and
the parity trees slow the solver most. The ``secded`` job proves that the real
codec returns every clean word unchanged, as the stand-ins do.
Even so each cycle past 16 took two to six times as long as the one before,
and 18 cycles (40 s on a loaded core) reach hand-outs and returns but not the
end of a spill, which gathers 32 chunks. Spills, fills, their errors and
retries are checked by ``formal_chan_sim`` only.

Queue order
~~~~~~~~~~~

``mzp_qm_order_check`` drives the queue manager's enqueue and both dequeue
ports from free inputs. The solver chooses a packet number (the descriptor's
``head`` field) and a queue, and the environment enqueues that packet at most
once and only on that queue. It keeps fewer packets queued than descriptors,
sets no limit and injects no error, so that every arrival must be admitted,
and it holds every request until it is taken. The check counts the arrivals
to the tracked queue and the packets that leave it, and compares each
response, six cycles after its slot, with the arrivals before that slot.

The unit's RAMs are initialized about 20 cycles after reset, so the first
response can come at cycle 27. The 30 cycles of ``qm_order`` therefore cover
the first three dequeue slots after initialization and no more, and
``qm_order_deep`` covers five in 190 s of CPU. A run to 36 cycles on a loaded
machine spent about 120 s on cycle 30 alone and was stopped. ``formal_sim``
runs the same check with 8 descriptors, random queues and unique packet numbers, and
compares about 4,400 departures and 57 departures of the tracked packet per
seed.

Rate allocator
~~~~~~~~~~~~~~

The allocator's divider and multipliers are the obstacle. At its own widths
(16-bit rates, 24-bit backlogs), a bounded run of one pass at one port was
still solving the cycle of the first release after 7 minutes with bitwuzla and
after 5 minutes with yices, and at 4 and 6 bits abc's ``bmc3`` was still on
that cycle when it was stopped after about a minute and a half. The proof
therefore reads the fabric scheduler's package with ``FAB_RATE_W`` and ``FAB_BACKLOG_W`` set to 2, which the job gives
as ``mzp_fabsched_pkg.sv@FAB_RATE_W=2,FAB_BACKLOG_W=2``. The allocator itself
is unchanged, so its 41-bit factor, its restoring divider and its products run
at full width on the narrow operands. Capacity, reservations, backlogs and the
counted inputs are free, held through the pass, and the set is released at
cycle 40 (cycle 49 at two ports), inside the depth. The proof covers one pass
from reset. Note what it does not cover:

* Widths of 2 bits never reach the allocator's inexact case, a backlog sum of
  2^24 or more, in which the quotient is used without the added unit.
* A pass that starts from the state left by an earlier pass is not proved.
  The allocator loads every register that a pass uses at its start.

The check also holds each written rate against the specification's formula
(``p_rate_exact``) and bounds the running sum of a set by the formula applied
to the partial sums (``p_running_sum``). With these two properties in the proof
(``FORMULA=1``) each rate took longer than the one before at 2 bits and one
port: ``bmc3`` spent 51 s, then 147 s, then more than 150 s on the fourth to
sixth rates and was stopped, and yices reached the fifth rate in its 600 s.
The proof jobs therefore set ``FORMULA=0``. ``formal_sim`` runs both at the real widths, on about 700 passes
a seed, wherever the specification promises the exact floor.

Route updates
~~~~~~~~~~~~~

``mzp_route_update_check`` keeps a copy of every table word that the window
writes and walks it as the Route lookup section of the specification
describes, for an IPv4 address. The solver chooses a tag. A lookup with that
tag is answered with either the walk of the tables after the newest write or,
when that write was taken in the eight cycles before the lookup or while it
was in flight, the walk with that write undone. The environment lets at most
one write reach the tracked lookup, writes nothing to a level-0 node's prefix
of the root's length, and reuses no tag in flight. A walk that meets a
pointer past the end of a table is not compared. The check uses a root of 4
bits and four words per bank, so an IPv4 walk has seven levels.

The unit's RAMs are initialized and a lookup can be answered from cycle 27 on,
and a run with an added assertion that no tracked answer has different old
and new walks failed at cycle 27. The 30 cycles of ``route_update`` therefore
cover lookups that a write reaches, but only those answered in cycles 27 to
29, which are the shortest walks.
``formal_sim`` runs the check with random writes of small tries and random
lookups, and compares about 1,000 tracked lookups a seed, of which about 8
were answered while the old and the new table differed.

Reassembly commit
~~~~~~~~~~~~~~~~~

``mzp_reasm_commit_props`` watches only the unit's ports. It follows every
chain from its first chunk through the allocation answers, charges each write
to the chain of its chunk and each answer, in issue order per channel, to the
write it answers, and asserts that a header record is presented only when
every write of its chain has been answered, at least one with OKAY and none
with an error. It also asserts that the records of one line interface, and of
the processor, come out in the order of their IH timestamps, which is the
order in which their packets started. The reassembly benches bind it into
``mzp_reasm``, so every reassembly test runs it (269 records in
``reasm_random`` and 56 in ``reasm_wrerr_next``, seed 1).
``mzp_reasm_commit_check`` wraps the unit at two interfaces and one fabric
port with 32 chunks and a commit queue of 4, with line traffic and answers
from free inputs, for a proof (see `Not decided`_).

Scheduler progress
~~~~~~~~~~~~~~~~~~

``mzp_sched_progress_props`` counts, for every client that stays ready, the
decisions that serve another client, and asserts that a decision serves only
a ready client and that no client waits past ``N - 1`` decisions, for ``N``
clients. It is bound into the fabric scheduler with the VOQs as clients (ready
when eligible and paced, a decision being each burst start) and into the line
scheduler with the interfaces as clients (ready when the calendar holds a
client and the shaper allows it, a decision being each turn start). The bound
is given in decisions, not cycles. A burst and a turn take a number of cycles
that depends on the dequeue responses and the packet lengths, and a resume or
held packets hold back the next burst, so no cycle bound follows from the
specification. The bound held in every test of both scheduler benches, run
on seed 1 in the simulator. The longest waits were 126 decisions of 127
allowed in ``fabsched_burst`` (128 VOQs) and 250 of 255 in ``linesched_mixed``
(256 interfaces).

``fab_progress`` proves the fabric scheduler's bound for 20 cycles from reset
with every input free. A run with the bound set to 0 failed at cycle 6, so
bursts of other VOQs can start while one waits within the depth, but a wait of
8 bursts does not fit in it.

Not decided
~~~~~~~~~~~

These proofs gave no usable answer, or a failure that has not been traced,
and their jobs stand in ``dv/formal/jobs_open.txt``, which no target runs.
``dv/formal/run.sh NAME`` runs one of them.

* Route updates to 33 cycles (``route_deep``): a first run reported
  ``p_old_or_new`` violated at cycle 30. Its inputs, read from the engine's
  witness file and replayed in the simulator, showed a tracked lookup
  accepted in the same cycle as a write to its own root word and one to three
  cycles after three other writes, which the environment means to exclude. The
  check's count of those writes had 2 bits and wrapped, so the assumption let
  the case through. With the count widened, ``route_update`` passes again to
  30 cycles, and ``route_deep`` passed cycle 30 in 203 s of CPU and had not
  finished cycle 31 when it was stopped.
* Reassembly commit (``reasm_commit``, bounded at 30 cycles): ``bmc3`` reported
  ``p_commit_after_okay`` violated at cycle 14, after 656 s of CPU. The job
  maps the design to gates and so writes no trace, and a run with yices had
  not reached cycle 14 after 16 minutes. The inputs of the counterexample,
  read from the engine's own witness file and replayed in the simulator, gave
  no write and no record at all, and the trace answers a write that the
  replay never issued. The violation therefore rests on values that the proof
  leaves free and the simulator does not, such as registers without a reset
  value or reads past the end of a vector. Whether it shows a fault of the
  unit or of the check's environment is not known. The same properties hold in
  every reassembly test.
* Line scheduler progress (``line_progress``, bounded at 20 cycles): the run
  passed in 54 s, but says nothing. A run with the bound set to 0 found no
  violation in 32 cycles without a single solver decision, so no turn can
  start that early. The unit's RAMs, among them a calendar of 384 words at two
  interfaces, are initialized first, which is the likely cause. The property
  is checked in the simulator only.
* Queue order past the first three dequeue slots, route answers past cycle
  29, and the fabric scheduler past 20 cycles, as given above.
* The allocator at its own widths, and with ``FORMULA=1``, as given above.

Mutants
-------

``make mutants`` plants one-line faults in copies of the RTL and runs each
against one test in the simulator. The faults are the rows of
``dv/mutants/mutants.csv``: the file and line, the old and the new text, the
test that catches the fault and, for a survivor, why it is equivalent or
waived.

``dv/mutants/draw.sh UNIT N TEST`` draws new rows. It lists the lines of the
unit's file list that one of the operators in ``dv/mutants/operators.txt``
can change, splits them into control logic (conditions, selects and
assignments to valid, ready, state and similar signals) and data, and takes
half of the ``N`` lines from each pool with ``shuf`` on a byte stream seeded
by the unit's name, so that a draw can be repeated. The operator of a line is
chosen by its line number among those that apply. New rows are committed
before they are run, and you then replace ``TEST`` with the cheapest test
that kills each row. A row leaves the table only when its line is gone or the
fault no longer builds, and a later draw only adds rows. Rows M34 to M39 and
M49 to M51 were planted by hand and are not counted as drawn. The 39 drawn rows cover all 13
units, and 25 of them are in control logic.

``dv/mutants/run.sh`` first runs the first seed of every test that the table
names on the unmutated sources. Each row is then applied to its own copy,
elaborated, and run on that test's first seed. A failing run kills the
mutant. A survivor whose row calls it equivalent is proved equal to the
unmutated module by the equivalence check, or by a Yosys miter where the row
says so, on the module that the row names after "proved on" or else on the
first module of the file. A decided proof is kept in ``dv/mutants/proofs.txt``
with the sha256 of the unmutated file, and later runs skip that proof while
the checksum still matches. At most two rows may be waived. ``MUTANT_JOBS``
sets how many mutants run at once, and the rows whose tests cost most in
``dv/costs.txt`` start first.

The last runs of the whole table of 45 rows (``make mutants``) killed 40,
found 3 proved equivalent from ``dv/mutants/proofs.txt`` and 2 waived. With
``MUTANT_JOBS=2`` under ``taskset -c 0,1`` the stage took 594 s, and with
``MUTANT_JOBS=8`` it took 832 s and, in a second run, 593 s. Other jobs loaded
the machine during every run (load averages of 20 to 40), so no figure is that
of an idle machine. On 8 cores the stage cannot end before ``ctrl_stats_top``
has run twice, once unmutated and once for M40, which is the only test that
reaches the statistics taps (about 200 s a run here). The first run of a
changed file's proof adds up to 300 s for each such row.

Rows M49 to M51 plant faults in the highest-rate lookups of the fabric
scheduler's rate exchange, which the exchange testbench let pass before it
had a model of the highest rates. M49 releases a set at a boundary while a
report without an echo is still to be applied, M50 takes a report without an
echo over the newest set and the highest base alone, leaving out the older
kept sets, and M51 copies the newest set into the slot of the set before it.
``fabsched_late`` kills M49 and M50 on its first seed, because a release then
falls below the model's highest rate, and ``fabsched_kept`` kills M51 the same
way. These three rows were run alone (``dv/mutants/run.sh
dv/mutants/mutants.csv M49 M50 M51``), not with the whole table.

Row M37 keeps the best-effort hold of a shaped interface off. With shaper
tokens brought up to date at every visit, ``linesched_shaper``, which checks
the long-run rate, let it pass, so the row now names ``linesched_shaper_exact``.
That test checks the bytes sent against the rate at every departure and
finds the mutant up to 13,774 bytes ahead where 10,042 are allowed.

Three of the new rows survived their tests and are now caught by checks
added to the unit benches. Each of them changes only a reset value, and none
could be proved equivalent within the budget. M42 sets a stage of the
copy-count pipeline valid at reset and so writes the count RAM before its
initialization, which the buffer manager bench now refuses for its count and
link RAMs. M41 sets a counter bank's read error flag at reset, before any read,
which the statistics bench now refuses (the equivalence check of
``mzp_stats`` gave no answer in 600 s and in 2,400 s). M46 starts the general
filter's error merge with its pointer at all ones, past the last source in
every merge whose number of sources is not a power of two (the action merge
of three, for example), which the range checks that
``dv/formal/mzp_gfilter_err_merge_props.sv`` binds into the filter benches
refuse.

Table updates under traffic
---------------------------

The update tests change tables through the control block's update queue while
both inputs run at 10 Gb/s, the way software changes them in service. The new
words of an update are pushed into free words first, then the one word that
switches to the new answer, then a barrier. Words that the old table used go
back to the test's allocator only when that barrier has completed, and the
allocator hands out the lowest free words first, so they are reused by the
next updates while traffic still runs.

The route tests keep a Tree Bitmap trie of their own beside the model's
linear match. An insert writes a new child block, with the siblings' words
copied, or a new result array, and a delete writes the smaller block or array
of the lowest node that keeps a prefix. The switching word is that node's word
or, for a root entry that gains or loses its level-0 node, the root word.
After every update the test walks its own images as the route lookup chapter
describes and compares them with the linear match, so a fault of the trie
code is reported as such and not blamed on the design.

Each switching write starts a new table version. A version starts when its
command is pushed, and the one before it ends when ``SEQ_STATUS.COUNT`` is
read as zero behind it. Every packet still in flight is predicted again under
each new version. A packet may leave with the answer of any version that was
live between its first beat on the line input and its first copy on an
output, and all its copies must come from that one answer. An answer of a
version that ended before the packet arrived or began after it left is
refused, and so is a copy that no answer gives. Packets of one flow in one
queue must still leave in arrival order. Fabric packets count as arrived when
they are handed to the fabric model, which keeps at most 3,000 bytes of them
waiting, and the line driver holds as much.

==========================  ===========================================================
Test                        What it covers
==========================  ===========================================================
``top_upd_route``           40 prefix inserts and deletes, IPv4 /13 to /32 and IPv6
                            /16 to /128, with a third of the line traffic aimed under
                            the changed prefix. SMALL build, routes loaded through the
                            backdoor
``top_upd_route_walks``     A /128 deleted or put back twelve times in one last-level
                            node whose other eleven /128s stay, with 100-byte IPv6
                            packets that all walk to level 28. The node word is pushed
                            only when the route lookup's ``STATUS`` shows at least
                            eight lookups in flight
``top_upd_class``           24 steps in turn: a flow inserted (counters, entry, then
                            the bucket word), a flow deleted (the bucket word or the
                            entry ahead of it), a filter bank swap (the shadow bank's
                            changed words, then a write to table 47) and a multicast
                            list swap (a new block, then the group word). Freed entries
                            and blocks are taken again by the next step of their kind
``top_upd_barrier``         Queued writes alone leave ``IRQ_STATUS.TBL_DONE`` clear.
                            16 barriers under IPv6 traffic, each waited for on the
                            ``irq`` output with only ``TBL_DONE`` enabled, then
                            ``SEQ_BARRIERS``, ``IRQ_STATUS``, ``SEQ_STATUS`` and the
                            clear, and one barrier with nothing in flight
``top_upd_route_default``   ``top_upd_route`` at the default build, 24 updates of full
                            tables (16,384 IPv4 and 4,096 IPv6 prefixes, half of the
                            IPv6 ones /128)
==========================  ===========================================================

Every test also checks the lookup counters of route lookup, exact match and
the general filter against the packets offered, the input rates and the
buffers at rest.

Measured on seed 1 (``make test T=NAME``), with Verilator's figures in
parentheses. A packet overlaps a switch when two different answers were live
while it was in the block, and the old and new counts say which one it took.
Barrier times run from the push to the read of ``SEQ_BARRIERS`` or the
interrupt that showed it complete.

==========================  ==============  =====================  ==============================================
Test                        Packets         Overlapping a switch   Other figures
                            checked         (old, new)
==========================  ==============  =====================  ==============================================
``top_upd_route``           3,089 (3,108)   104: 72, 32            58 of 101 freed words reused (67 of 100).
                                            (86: 50, 36)           Barriers complete within 104 cycles
``top_upd_route_walks``     4,823 (4,697)   340: 257, 83           At least 15 lookups in flight at each of the
                                            (187: 146, 41)         12 node writes in both simulators. Barriers
                                                                   within 140 cycles (128)
``top_upd_class``           3,391 (3,426)   121: 89, 32            Five freed flow entries and five list blocks
                                            (259: 216, 43)         reused. Barriers within 92 cycles (60)
``top_upd_barrier``         1,347 (1,365)   none                   Interrupt 86 to 104 cycles after the push
                                                                   under traffic (90 to 110), 8 cycles at rest.
                                                                   ``SEQ_STATUS.BARRIER`` read set during all 16
``top_upd_route_default``   1,961 (1,823)   71: 49, 22             39 of 97 freed words reused (34 of 196).
                                            (61: 43, 18)           Barriers within 100 cycles (92)
==========================  ==============  =====================  ==============================================

Both inputs ran at 10.0 to 10.2 Gb/s in every run. ``top_upd_route`` was also
run once in the simulator with the trie's new words left out of the queue, and
the oracle refused the first packets whose lookups met the broken switch.
Schedulers
----------

The scheduler tests write the line scheduler's parameter tables through the
table window and send reserved-flow traffic from the processor port as direct
packets to flow queues. A flow queue implies no output interface, so each of
these packets carries the flow's interface in the IH's ``out_if``, which
output segmentation sends as ``line_tx_tid``. The reference model predicts
every packet on its flow's interface, in flow order, and a line monitor logs
every departure with its cycle. Expected rates, tags and bounds come from the
model and from the parameters written, never from the block.

``top_sched_reserved`` writes the departures and arrivals of its interface to
``sched_reserved.log`` in the run folder, and ``dv/top/sched_rates.py`` (NumPy)
checks every flow's bytes over the window against its reservation (or, in
``top_sched_reserved32``, against its share of the bytes that the interface
sent), runs exact SCFQ on the same arrivals for comparison, prints SCFQ's
fairness bound for each flow, checks that
every flow was backlogged throughout the window, and reports how far the
departures lie from their GPS times. One maximum packet is the largest packet
of the test (1,500 bytes), as in the specification's jitter example.

=============================  ==========================================================
Test                           What it covers
=============================  ==========================================================
``top_sched_reserved``         Default build. 64 reserved flows with ``inv_weight``
                               from 1,000 to 1,000,000 (1,000:1, geometric) on one
                               interface shaped to 2.5 Gb/s, shift 17, 64 to 1,500
                               bytes, eight other interfaces backlogged at 0.25 Gb/s.
                               Every flow within 0.5% or one maximum packet of its
                               reservation over 200,000 cycles, from 50,000 cycles
                               after the interface first sends
``top_sched_shaper``           Default build. Interfaces shaped to 4 Mb/s (64-byte
                               packets), 100 Mb/s (576 bytes) and 5 Gb/s (64 to 1,500
                               bytes) with 20 bytes of framing overhead, best effort
                               from the fabric. The error over the window (300,000
                               cycles, and 100,000 at 5 Gb/s) and at every departure in
                               it at most 0.05% of the rate plus one packet
``top_sched_window``           A processor queue at a window of 3 with 10 packets,
                               reopened by a credit-only packet, by credits riding on a
                               datagram and by ``PROC_CREDIT``, then given credits
                               beyond its count. Departures, ``PROC_OUTSTANDING``,
                               the excess credits counted, ``PROC_CREDITS`` and
                               ``CREDIT_EVENTS`` against the window model at every step
``top_sched_alternating``      A flow alternating 9,216- and 64-byte packets
                               (``inv_weight`` 5,000) beside two flows of 64 to 1,500
                               bytes (1,000 and 4,000), all queued while the interface
                               has a quantum of 0, then sent at 5 Gb/s with shift 10.
                               The bytes sent up to each departure at most
                               ``B(T + w) + 2 * L_max`` with exact SCFQ tags. The
                               alternating flow is the slowest, so that a tag made from
                               the wrong one of its lengths moves a packet past more
                               than the bound's two packets of other bytes
``top_sched_reserved32``       SMALL build, seeds 1 and 2, both simulators. 32
                               reserved flows of one interface with ``inv_weight``
                               ``2^20`` times the smallest reservation over the flow's
                               own (1,048,576 to 1,049, 1,000:1, geometric), each
                               reached from the fabric by an exact-match entry whose
                               action is its flow queue. 1,500-byte packets, every flow
                               backlogged before the interface opens at 2.5 Gb/s with a
                               burst of 1,500 bytes, shift 14. Every flow within 0.5%
                               or one maximum packet of its share of the bytes that the
                               interface sent over the 50,000 cycles from its first
                               departure
``top_sched_fabric_cells``     Exchange and pacing on, every VOQ applied at 600
                               (0.00916 cells per cycle), 65- and 129-byte packets at
                               5 Gb/s. Data cells toward each destination over 40,000
                               cycles at most its VOQs' applied rates plus, per VOQ,
                               ``PACE_BURST``, one round of refresh and two packets
=============================  ==========================================================

Measured on seed 1 in the simulator (``make test T=NAME SIMULATORS=sim``):

=============================  ==========================================================
Test                           Result
=============================  ==========================================================
``top_sched_reserved``         Fails (known). The fastest flow carried 83,452 bytes
                               against 81,204.6 reserved, 1.50 of the allowed 1,500
                               bytes. The other 63 flows stay within, the next at
                               0.99. Exact SCFQ on the same arrivals reaches 1.27 over
                               the same window. The interface sent 0.14% above its
                               shaped rate over the window. Verilator passes (0.67, with
                               exact SCFQ at 1.07 on its arrivals)
``top_sched_shaper``           Passes in the simulator since the shaper tokens are brought
                               up to date at every visit. The error over the window was
                               0.001 of the allowance at 4 Mb/s, 0.005 at 100 Mb/s and
                               0.029 (56 bytes) at 5 Gb/s, and at single departures 0.002,
                               0.005 and 0.222. Not run in Verilator since then
``top_sched_window``           Passes, also in Verilator. Three packets at the window, then 4, 6, 9 and 10
                               sent as the credits came in, with ``PROC_OUTSTANDING`` at
                               3 until the queue ran out, then 1 and 0, and five excess
                               credits
``top_sched_alternating``      Passes in both simulators. 431 departures, the bytes sent
                               up to each at most 0.954 (Verilator 0.952) of
                               ``B(T + w) + 2 * L_max`` and never past ``B(T + w)``, and
                               no packet later than exact SCFQ at the shaped rate would
                               send it. An earlier Verilator draw failed by 1.53 of the
                               bound, because the calendar opened a span past a flow in
                               flight (``linesched_alternating_drain`` reproduces it)
``top_sched_fabric_cells``     Fails (known). Destinations 1, 2 and 3 took 2,124, 1,431
                               and 810 data cells where their applied rates allow
                               1,831.1, 1,098.6 and 732.4 plus the allowance, while
                               the cells charged by ``(len + 16) / 64`` were 1,812.4,
                               1,030.2 and 734.1. Pacing meets its charging rule, but
                               slots and the padding of closed cells are not charged.
                               Verilator fails the same way
``top_sched_reserved32``       Fails on seeds 1 and 2 in both simulators. The worst flow
                               (share 0.160) carried 34,500 bytes against 31,443.8 of its
                               share, 2.037 of the allowed 1,500 bytes, and the next
                               (0.128) 1.225. Exact SCFQ on the same arrivals reaches
                               2.022 (the largest flow, share 0.200). SCFQ's fairness
                               bound ``L_max * (1 + N * share)`` is 7.39 allowances for
                               the largest flow (6.12 for the worst), and no flow
                               passes its own bound. For the 64 flows of
                               ``top_sched_reserved`` the bound is 7.65
=============================  ==========================================================
Run times
---------

Each test run and Verilator build writes its wall and CPU seconds to a file
named ``time`` beside its log, and ``make test`` and ``make ci`` list the
costliest of them. ``make test`` and ``make ci`` start the longest chain of
jobs first, by the seconds in ``dv/costs.txt``, where a Verilator build counts
with the longest of its runs. You can rewrite that table from the runs and
builds left in ``build/test`` with ``make costs``. A Verilator top is rebuilt
only when its command, a source it read or a file list has changed. The two
whole-design tops (``tb_top`` and ``tb_top_default``) compile their C++ in as
many jobs as the machine has cores. The simulator runs of one top share its
compiled design through a cache in ``build/sim``, which the simulator renews
when a source changes. The tops whose Verilator runs take seconds
compile their C++ without optimization (``VERILATOR_UNOPTIMIZED_TOPS`` in the
Makefile). ``tb_ram`` then builds in 53 s of CPU instead of 151, and its runs
take 2 s instead of 1.

Coverage
--------

Every Verilator build of the benches and the reduced top carries line and
branch coverage points, and every Verilator run writes its counts into its run
folder. The default-build top is built without them, because they would
lengthen the longest build of CI, so its runs add nothing to the figure. ``make coverage`` merges the counts of all runs and reports, per RTL
file and in total, the lines and the branches (``if``, ``else``, ``case`` and
the arms of ``?:``) that at least one run reached, against the target of 90%
of each. A point counts once however many instances of its module exist.
Lines can be left out in ``dv/coverage_exclusions.txt``, each with its
reason. The SRAM macro models and the testbench are not counted. ``make ci``
runs ``coverage`` after the tests, so the figure covers the whole suite. The
report is ``build/coverage/report.txt``.

Cover points
------------

The cover points below are covergroups and ``cover property`` statements of
the testbenches. They sample only what a bench sees at the ports of its design
and in its own reference model, never a signal inside the design. Every
Verilator run writes their bin counts into its ``coverage.dat`` beside the line
and branch counts (the simulator keeps no per-bin counts, and Verilator's
``get_coverage()`` returns 0, so the counts are read from the file).
``make coverage`` adds up every bin over all runs, prints each point of these
tables with its bins hit and its total hits, and writes every bin's count to
``build/coverage/report.txt``. A point is covered when every one of its bins was
hit at least once. ``make coverage`` fails when a point is missed or is not
found in the data at all, unless ``dv/cover_exclusions.txt`` lists the point
(``NAME``) or the bin (``NAME:BIN``) with its reason. A cover property has one
bin, ``hit``. The default-build top is built without coverage, so its runs
count toward none of these points.

Buffer manager (``tb_bufmgr`` and ``tb_bufmgr_full``), sampled at the clock
edge that takes each handshake:

==============================================  ============================================
Point                                           Bins
==============================================  ============================================
``cg_bufmgr_alloc.cp_first``                    Allocation requests for the first chunk of a
                                                packet and for a next chunk
``cg_bufmgr_grant.cp_outcome``                  Answers with a chunk of channel 0, of
                                                channel 1, and refused
``cg_bufmgr_release.cp_source``                 Releases taken from each of the four sources
``cg_bufmgr_release.cp_direct``                 Counted and direct releases
``cg_bufmgr_release.cp_chain``                  Released chains of 1, 2 to 8, and 9 or more
                                                chunks
``cg_bufmgr_copies.cp_count``                   Count writes of 1, 2 to 15 and 16 copies
``cg_bufmgr_link.cp_stream``                    Link answers to streams 0, 1 and 2
``cg_bufmgr_link.cp_err``                       Link answers clean and with an error
``cg_bufmgr_spill.x_chan_err``                  Spill responses OKAY and error on each channel
``cg_bufmgr_fill.x_chan_err``                   Fill data clean and with an error on each
                                                channel
``cg_bufmgr_free.cp_free0``                     ``buf_status`` of channel 0 at zero and above
``cg_bufmgr_free.cp_free1``                     The same for channel 1
``c_bufmgr_count_then_release``                 A release of a head in the cycle after its
                                                count write was taken
``c_bufmgr_release_consecutive``                Releases of one head taken in consecutive
                                                cycles
``c_bufmgr_release_same_cycle``                 Two sources present releases of one head in
                                                the same cycle
``c_bufmgr_alloc_and_release``                  An allocation and a release taken in the same
                                                cycle
==============================================  ============================================

Route lookup (``tb_route``). The depth is the number of trie nodes that the
bench's own copy of the trie reads for the address:

==============================================  ============================================
Point                                           Bins
==============================================  ============================================
``cg_route_answer.x_family_kind``               IPv4 and IPv6 answers that hit, miss and
                                                report an error
``cg_route_answer.cp_depth4``                   IPv4 answers decided at the root, at nodes 1
                                                to 4, and at the last level (5 nodes)
``cg_route_answer.cp_depth6``                   IPv6 answers decided at the root, at 1 to 14
                                                nodes, at 15 to 28, and at the last level
                                                (29 nodes)
``cg_route_answer.cp_order``                    Answers in acceptance order and answers that
                                                overtake an older lookup
``cg_route_load.cp_in_flight``                  Lookups in flight once a request is taken: 1,
                                                2 to 15, 16 to 23, and the 24 of the
                                                specification
``cg_route_barrier.cp_busy``                    Barriers started with lookups in flight and
                                                with none
``cg_route_window.x_write_table``               Window reads and writes of each root, the node
                                                banks and the result memory
``c_route_response_held``                       An answer held by ``rsp_ready`` low
``c_route_request_held``                        A request held by ``req_ready`` low while
                                                ``run`` is high
==============================================  ============================================

Line scheduler (``tb_linesched``). Dequeues in flight count the line
dequeues (flow and best-effort queues) between request and response:

==============================================  ============================================
Point                                           Bins
==============================================  ============================================
``cg_linesched_dequeue.cp_kind``                Dequeues of flow, best-effort and processor
                                                queues
``cg_linesched_dequeue.cp_in_flight``           One, two and three line dequeues in flight
``cg_linesched_command.x_kind_len``             Line commands of flow and best-effort queues,
                                                each of up to 64 bytes, 65 to 1,500, 1,501
                                                to 9,215, and 9,216
``cg_linesched_command.cp_if``                  Commands to the first, a middle and the last
                                                interface
``cg_linesched_response.cp_err``                Dequeue responses clean and with an error
``cg_linesched_response.cp_next``               Responses that leave the queue empty and
                                                that name a next packet
``cg_linesched_event.x_kind_nonempty``          Queue events that fill and that empty flow,
                                                best-effort and processor queues
``cg_linesched_credit.cp_count``                Processor credit returns of 1, 2 to 14 and
                                                15 credits
``c_linesched_command_held``                    A line command held by ``line_cmd_ready`` low
``c_linesched_event_held``                      A queue event held by ``evt_ready`` low
==============================================  ============================================

Top level (``tb_top`` and the reduced tops), at the ports and in the
reference model and scoreboards. Packet lengths at the line ports are
datagram bytes, and at the processor ports they include the 16-byte IH:

==============================================  ============================================
Point                                           Bins
==============================================  ============================================
``cg_top_line_rx.cp_len``                       Line input packets of 1 to 19 bytes, 20 to
                                                64, 65 to 1,500, 1,501 to 9,216, and longer
``cg_top_line_rx.cp_abort``                     Line input packets whole and aborted
``cg_top_line_rx.cp_interleaved``               Packets that ended while no other interface
                                                had one open, and while one had
``cg_top_line_tx.cp_len``                       Line output packets of 20 to 64 bytes, 65 to
                                                1,500, and 1,501 to 9,216
``cg_top_line_tx.cp_bad``                       Line output packets clean and marked bad
``cg_top_line_tx.cp_if``                        Line output to the first, a middle and the last
                                                interface
``cg_top_proc.x_direction_len``                 Processor packets in and out, of 36 to 80
                                                bytes, 81 to 1,516 and 1,517 to 9,232
``cg_top_proc.cp_bad``                          Processor output packets clean and marked bad
``cg_top_fabric.x_direction_type``              Data and control cells in and out
``cg_top_fabric.cp_rx_err``                     Cells in, clean and with ``err`` set
``cg_top_fabric.cp_tx_dst``                     Cells out to the first, a middle and the last
                                                port
``cg_top_dram_read.cp_in_flight``               Reads in flight on a channel once one is
                                                taken: 1, up to half of
                                                ``CFG.rd_outstanding``, more, and all of it
``cg_top_dram_response.x_chan_kind``            Read and write responses OKAY and error on
                                                each channel
``cg_top_dram_response.cp_reordered``           Read bursts returned in request order and
                                                ahead of an older read
``cg_top_model_drop.cp_reason``                 Packets the model drops for each reason of the
                                                specification: abort, over-length, header,
                                                truncated, length, time-out, fabric cell
                                                error, DRAM write error, no buffer, no route,
                                                exception and the route's drop action
``cg_top_model_enqueue.cp_kind``                Packets the model queues to a VOQ, a
                                                best-effort queue, directly, as a credit event,
                                                and to the processor for no route, an exception
                                                and the route's action
``cg_top_departure.x_dest_family``              Checked departures of IPv4 and IPv6 packets on
                                                the fabric, the line and the processor port
``cg_top_departure.cp_bad``                     Checked departures clean and marked bad
``c_top_line_rx_held``                          A line input beat held by ``line_rx_tready``
                                                low while the link is up
``c_top_line_tx_held``                          A line output beat held by the sink
``c_top_irq_raised``                            A rising edge of ``irq``
==============================================  ============================================

Four tests were written or changed for points that the suite had missed:

============================  ==================================================================
Test                          What it adds
============================  ==================================================================
``bufmgr_pipeline``           Its no-gap cases now present every copy's release in the cycle
                              after the count write is taken. Before, the release processes
                              picked them up a cycle late in Verilator
``linesched_flush``           Flow, best-effort and processor queues emptied by events with
                              ``nonempty`` clear, and one flow on the last interface
``top_errors_runts``          IPv4 runts of every length from 1 to 19 bytes, and 16 packets to
                              random addresses under routes without a default, with every drop
                              and lookup counter checked
``top_unicast_slow_dram``     Unicast traffic with DRAM reads answered after 800 to 1,000 cycles
                              and the line and fabric streams sharing the whole reorder buffer,
                              so that a channel holds all 32 read IDs
============================  ==================================================================

``make coverage`` was run over the Verilator runs of every buffer manager,
route lookup and line scheduler test and of 19 top-level tests (``top_unicast``
with ``mixed``, ``v6``, ``9216``, ``errors``, ``proc``, ``backpressure``,
``reset`` and ``slow_dram``, ``top_errors`` with ``timeout``, ``fabric``,
``dram`` and ``route_ecc``, ``top_review_proc_ih``,
``top_review_channel_balance``, ``top_sched_window``, ``top_xchg_rates``,
``top_regs``, ``top_class_mcast`` and ``top_ram_errors_queue``, both seeds
where the test has two). All 56 points were covered, with four bins excluded.
In the last full run (``make coverage`` over the 335 Verilator runs of CI) all
56 were covered with two bins excluded: a link response with ``err`` is not
read in the buffer manager's own bench, where the point is sampled, and port
0, the block's own port in every test, takes no cells. The runt and no-route
bins are measured now that ``top_errors_runts`` passes.

=====================  ==========  ====================  ==========================================
Bench                  Points      Runs                  Fewest hits of one bin
=====================  ==========  ====================  ==========================================
Buffer manager         16 of 16    13                    3, a release in the cycle after its count
                                                         write (``bufmgr_pipeline``)
Route lookup           9 of 9      17                    8, barriers started with no lookup in
                                                         flight
Line scheduler         10 of 10    18                    2, events that empty a processor queue
                                                         (``linesched_flush``)
Top level              21 of 21    26                    2, processor packets out of 1,517 bytes
                                                         or more
=====================  ==========  ====================  ==========================================
