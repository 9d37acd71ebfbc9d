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
Reference model        Packet checks, linear longest-prefix match, the flow
                       hash, queue selection, the rebuilt internal header and
                       every counter of the built units
Route builder          Tree Bitmap images in the layout of the route lookup
                       chapter, checked against the linear match by the
                       ``top_model`` test
Scoreboards            Every output port, with order per flow, the internal
                       header, the bad-data marks, throughput and latency
Capture check          Line output written to a pcap file and dissected by an
                       independent script
=====================  ==========================================================

Route tables
------------

Tests on the SMALL build write their route tables through the table window.
Tests on the default build load full tables (16,384 IPv4 and 4,096 IPv6
prefixes with a default route of each family, about 145,000 words) through a
backdoor. The testbench forces the write port of one route RAM wrapper at a
time while it streams that RAM's words, so each word passes the wrapper's own
SECDED encoder. The node banks, roots and result memory share one write-data
net, and a force on a port reaches that net, so the RAMs are written one
after another. Lookups must be idle while the backdoor is active. The
testbench then reads a random sample of the words back through the window.
``top_full_line_window`` loads its table through the window instead.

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
``top_ram_errors_uncorr``    Two rounds of two-bit flips in 55 RAMs while the outputs
                             are held and the queues full. Packets may be lost or leave
                             marked bad, but a packet that leaves unmarked must be
                             whole and predicted. At rest every chunk is free, chained
                             or leaked and every descriptor free, queued or leaked. A
                             reset brings the leaked resources back, and clean traffic
                             after it must pass with nothing leaked. The queue state
                             and interface counts of the queue manager and the flow
                             state, bucket heads and calendars of the line scheduler
                             get no two-bit flips, because the specification leaves
                             their queue or interface undefined until the next reset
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
``top_ram_errors_queue``     Seeds 1 and 2 pass. On seed 1, 94 packets (157 chunks)
                             lost, counted as 5 in ``DESC_ERR_COUNT`` and 89 in
                             ``LEAK_DESC_COUNT`` after 6 link flushes, and
                             ``LEAK_CHUNK_COUNT`` is 157. On seed 2, 66 packets and 138
                             chunks, 3 and 63 after 3 flushes
``top_ram_errors_uncorr``    Seed 2 passes, with 405 packets lost or held and 405
                             counted by the units. Seed 1 fails (known issues)
===========================  ===========================================================

The statistics check passed at the end of ``top_unicast_64``, ``top_unicast_65``,
``top_unicast_reset``, ``top_unicast_proc``, ``top_unicast_errors``,
``top_errors_checks`` (seeds 1 and 2), ``top_review_proc_ih``, ``top_class_mixed``,
``top_xchg_rates`` (seeds 1 and 2, with control cells during the reads),
``top_full_line_1500`` (546 pairs at the default build), ``top_errors_dram``,
``top_unicast_backpressure``, ``ctrl_stats_top`` and the RAM error tests. In Verilator,
``top_unicast_64`` and both seeds of ``top_ram_errors_queue`` pass, and
``top_ram_errors_uncorr`` fails on seed 1 with an unmarked packet of no sent data and passes
on seed 2, as in the simulator. ``top_ram_errors_corr`` passes on seed 1 and fails on seed 2
(known issues).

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
=========================  ==========================================================

Each line-rate test checks both inputs and both outputs at 9.8 Gb/s or more,
every packet against the model, the reassembly, resolution and route
counters, and the capture. Latency is taken from the last beat of a packet on
the line input to its departure on the fabric.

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
``top_full_line_64``            7.01 (7.05)   8.75 (8.55)     119, 1,347, 2,987            fails
``top_full_line_65``            7.13          8.73            124, 1,355, 3,530            fails
``top_full_line_129``           8.56          9.94            125, 189, 231                fails
``top_full_line_1500``          10.04         10.04           138, 168, 244                passes
``top_full_line_9216``          10.05         10.03           299, 432, 468                passes
``top_full_line_mixed``         9.88 (9.89)   10.00 (9.99)    100, 189, 512                passes
``top_full_line_v6``            9.90 (9.92)   10.00           121, 200, 505                passes
``top_full_line_window``        9.96 (9.97)   10.02 (10.00)   98, 182, 514                 passes
==============================  ============  ==============  ===========================  ========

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

Rate exchange
-------------

A test of the exchange programs ``PORT_ID``, ``CAPACITY`` and every
reservation of the fabric scheduler, sets ``XCHG_CTRL``, and attaches the other
ports to the fabric model. Each of them sends the block one control cell per
period with its report (reservations and backlogs toward the block), a rate
set of its own for the block's VOQs, the release of that set and the echo of
the newest set it heard. A set is released when the highest rate that the
block may still apply, kept by the rules of the interface specification, is no
larger than the new rate. Cells to the block are lost at random (never more
than two in a row) and delayed by up to 200 cycles, and are held back from the
48 cycles around each of the block's boundaries, so that every snapshot the
block takes is known. Cells from the block are lost at random before the
other ports act on them.

The fabric model predicts every set that the block allocates as an output
with exact integer arithmetic and compares it with the rates in the block's
control cells and with its ``ALLOCATED`` window, read within one period. It
also predicts, for the block as an input, the highest rate that the rules let
it apply toward each other port, and checks every read of ``APPLIED``
against that and against the bound that the other port keeps.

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
==========================  ==================================================

Measured on the simulator with seed 1 unless the row says otherwise
(``make test T=NAME SIMULATORS=sim``):

==============================  ===========================================================
Test                            Result
==============================  ===========================================================
``top_xchg_rates``              Seeds 1 and 2 pass. 147 cells of the block's sets and 49
                                ``ALLOCATED`` windows match the model exactly. The largest
                                set sums to 29,994 of 30,001 (seed 1) and 21,965 of 21,969
                                (seed 2). 1,322 of 1,440 ``APPLIED`` reads are nonzero, and
                                none exceeds its bound
``top_xchg_pace``               Passes. Five VOQs carried 3,629.6 cells against 3,662.1 at
                                their rates over 40,000 cycles, at most 1.016 times the rate
``top_xchg_pace_default``       Passes. Six VOQs carried 4,442.4 cells against 4,394.5, at
                                most 1.045 times the rate
``top_xchg_pace_ports4``        Passes, with the figures of ``top_xchg_pace``
``top_xchg_rates`` (Verilator)  Seeds 1 and 2 pass. The largest sets sum to 30,507 of 30,514
                                and 25,508 of 25,515
``top_xchg_pace`` (Verilator)   Passes. 3,718.6 cells against 3,662.1, at most 1.041 times
                                the rate
``top_xchg_pace_ports32``       Passes. 3,757.0 cells against 3,662.1, at most 1.053 times
                                the rate, within the bucket depth and two packets
==============================  ===========================================================
