Known issues
============

This page lists the tests that fail, the targets that are missed, the features that are not built
yet and the weaknesses that are known, one line each with its reason. Work can land with entries
here, but a release has all its features and no known data corruption or hang. A failing test
listed here is also named in ``dv/known_failures.txt``, so that ``make test`` reports it as
``XFAIL`` and does not fail on it.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top_full_line_64``
     - At the default build with 256 interfaces and 128 VOQs, 64-byte packets leave on the line
       at 5.45 Gb/s of the 10 offered (simulator, seed 1, with the queue manager's join events
       and lengths ahead merged), against 5.69 before. The line scheduler's calendar carries out
       one command at a time, and a reserved-flow or aggregate turn costs a calendar pop and a
       reinsert. The fabric output passes its check at 9.31 Gb/s, with its last packet 994
       cycles after the last input. Verilator gave 5.71 Gb/s on the line and 9.58 Gb/s to the
       fabric before the merge and was not run after it. With every classification table full
       (simulator, seed 1), the line output ran at 6.50 Gb/s and ended 12,239 cycles after the
       last input, and every copy left as the model predicted.
   * - ``top_xchg_output_reset``
     - Seed 1, simulator, fabric cycle about 25,500, control cells to ports 1 and 2: with
       port 3 silent since before the reset, the block's first release after its reset names
       set 9, eight periods after its first cell. The restart rule of the rate exchange
       releases no set before the 16th boundary of the running exchange unless every other
       port has reported ``zero``, so the first release must name set 16. The rule is being
       built in the fabric scheduler and is not on the main branch yet. The applied sum stayed
       within the capacity and every packet sent after the release left.
   * - ``linesched_decision_weighted``
     - With every interface, flow and best-effort queue backlogged with 64-byte packets, the
       aggregates weighted 100 to 10,000 and reserved flows taking most decisions, the line
       scheduler makes one decision per 8.63 cycles against 4.1 (simulator, with the queue
       manager's join events in the stand-in, ``make test T=linesched_decision_weighted``). Each
       reserved packet needs a calendar pop and a reinsert, the calendar carries out one command
       at a time, and a popped flow stays out of the calendar until its dequeue response
       returns. The pipelined calendar that fixes this is specified but not built.
   * - ``linesched_decision_one_if``
     - One interface with 64 reserved flows spread 1,000:1 and its weighted aggregate, all
       64-byte packets: 7.60 cycles per decision against 4.1 (simulator), for the same reason.
   * - ``linesched_light63``
     - 63 equal light flows whose tags move 31 spans per packet, beside one idle heavy flow:
       10.58 cycles per decision against 4.1 (simulator), for the same reason.
   * - ``linesched_popped_again``
     - The present calendar never pops a flow again before its dequeue has answered, so a lone
       reserved flow of 64-byte packets sends one packet in 25 cycles (201 in 5,000). Every
       tag matched exact SCFQ.
   * - ``linesched_drain_in_flight``
     - For the same reason the flow's queue never empties with two of its dequeues in flight.
       All 727 tags matched exact SCFQ.
   * - ``linesched_reserved``
     - With each flow's packet lengths drawn from a generator of its own, flow 0 ends the
       200,000-cycle window 1,839 bytes past its reservation, 1.226 of the allowance
       (simulator, seed 1). Exact SCFQ on the same service (the same packets in exact tag
       order, with the interface's bytes at the window's ends taken from the departure log)
       gives every flow the same bytes as the unit, so the miss is SCFQ's: a flow can lag its
       GPS service by its share of one maximum packet of every other client, up to 11,300
       bytes for flow 0 against an allowance of 1,500. Exact SCFQ on a fluid server at the
       interface rate reaches 0.815 on the same arrivals. ``linesched_reserved_busy`` passes at
       0.672 on the same arrivals.
   * - ``top_full_line_65``
     - The same at 65 bytes: line output 5.35 Gb/s of 10 (simulator, seed 1, after the merge,
       5.71 before). The fabric output passes its check at 9.35 Gb/s, with its last packet 940
       cycles after the last input.
   * - ``top_full_line_129``
     - The line output carries 6.56 Gb/s of 10 at 129 bytes over 256 interfaces (simulator,
       seed 1, after the merge). The fabric output carried 9.98 Gb/s, with its last packet 171
       cycles after the last input.
   * - ``top_sched_reserved``
     - At the default build, 64 reserved flows spread 1,000:1 on a 2.5 Gb/s interface over a
       200,000-cycle window. In the last full run the simulator passed (largest flow error 0.931
       of the allowance, where exact SCFQ on the same arrivals reaches 1.013) and Verilator,
       whose random packets differ, failed with 1.539 on one flow, where exact SCFQ reaches
       1.015. SCFQ can leave a flow behind its GPS service by its share of one maximum packet of
       every other flow, so the specified algorithm does not hold the target over every window
       either, and the design stays within the specification's jitter bound. With the shaper's
       visits and the queue manager's lengths ahead merged, the simulator passes again at 0.931
       (exact SCFQ 1.013). Verilator was not run, because the default-build top is not built in
       Verilator on shared machines. With the per-port scoreboards, whose objects draw on the
       random state of the test, the simulator's packets differ too, and it fails with 1.074 on
       flow 1342, where exact SCFQ on the same arrivals reaches 1.262. The unit bench shows the cause of such gaps: on
       ``linesched_reserved`` the unit gives every flow the same bytes as exact SCFQ on the same
       service (the same packets in exact tag order, with the interface's bytes at the window's
       ends taken from the departures), and the gap to exact SCFQ on a fluid server at the
       interface rate comes from where the window's ends fall in the packet service. The
       top-level check compares with the fluid server, so it cannot tell the two apart.
   * - ``top_ram_errors_corr``
     - In the last full run seed 1 failed in both simulators and seed 2 in Verilator at rest:
       reassembly's fabric slots and staging RAM (RAM 3) counted 9 or 10 corrected reads
       where the test allows 1 to 8 for the flips it made. The specification counts reads, not
       words, and the time-out scan reads a flipped shadow word once per round until scrub
       writes it back, so the reassembly unit description allows up to 16, 23 and 13 corrected
       reads at rest for RAMs 1, 3 and 6 at the reduced build with a scrub tick every four
       cycles. The test's bound of 8 is below that and has not been changed. Seed 2 passed in
       the simulator.
       On the current build seed 4 passes in Verilator (307,127 cycles, 52,504 checks, every
       copy out in order and every counter as predicted), and in the simulator every copy left
       in order and the run failed only on the same RAM 3 count, with 10 corrected reads
       (``make test T=top_ram_errors_corr top_ram_errors_corr_SEEDS=4``). The earlier failure
       of seed 4, copies from fabric stream 2.5 out of order in best-effort queue 2.19 and
       others on the build before the queue manager answered in six cycles, is the test's and
       not the design's. A Verilator run of that build with a probe on the queue manager's
       admission found every one of the 4,096 descriptors of the SMALL build queued from cycle
       141,126 (``FREE_DESC`` 0, ``QUEUED_DESC`` 4,096), and arrivals discarded for the
       descriptor reserve from then on, as the queue manager's admission rules require: at
       least 200 by cycle 143,207, four of them to queue 2.19 (the first at cycle 141,248),
       the rest mostly to VOQs. A discarded arrival is released at once, which is why its
       chunks were handed out again. The first order error followed at cycle 141,687. The
       test allows no loss in that phase and its model does not predict these discards, so it
       reads them as packets out of order. On the current build no arrival of seed 4 is
       discarded, since every copy leaves, but only because its timing differs. The test
       must either keep its traffic
       within the descriptors of the build or predict the discards (counted in statistics
       counter 0x3A2).

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason
   * - No loss at 10 Gb/s, 64 to 129 bytes, default build
     - See the three failing tests above (``make test T="top_full_line_64 top_full_line_65
       top_full_line_129"``). Sizes from 1,500 bytes, the random mix and IPv6 from 100 bytes
       meet it.
   * - Line scheduler decisions with weighted reserved flows
     - ``linesched_decision`` meets one decision per 4.1 cycles (2.79) only because its
       best-effort aggregates keep ``inv_weight`` 0 and are sent again without a calendar pop,
       and ``linesched_be_one_queue`` meets it at 2.78. With reserved flows served, the unit
       makes one decision per 7.60 to 10.58 cycles (see the failing tests above). The fix, a
       pipelined calendar with the lengths held ahead, is specified in the line scheduler's
       section "Pipelined calendar" and not built.
   * - 80 MHz at the slow corner, margins
     - Met, with little to spare. The whole block meets 80 MHz by 0.017 ns by the layout
       estimate of ``make synth`` (2,038,985 cells, 352,991 registers). Its latest path runs
       from output segmentation's fabric planner state to its credit count. Synthesis trades
       spare time for area, so a small margin here says little about any one path. At an
       earlier run (0.024 ns) the latest path ran from the line scheduler's bucket-head macro to
       its flow-state macro.
       Every unit meets the clock alone at the default build (``make synth-unit-<unit>``).
       Reassembly meets it by 0.02 ns, the fabric scheduler by 0.01 ns, the memory port and
       route lookup by 0.05 ns, the line scheduler by 0.13 ns, statistics by 0.19 ns, the
       buffer manager by 0.26 ns and the queue manager by 0.26 ns (92,594 cells and 13,247
       registers with the lengths held ahead for reserved flows). Exact match (0.17 ns),
       resolution (0.27 ns), output segmentation (0.32 ns), control (0.40 ns) and general
       filter (0.80 ns) were last measured before the RAM maintenance registers were shared.
   * - Reassembly size
     - 573,375 cells and 101,217 registers (``make synth-unit-reasm``), down from 605,668 and
       114,298, against a target of at most 30,000 registers. That run came before the drop
       events carried their bytes, which add about 1,000 flops (a 14-bit length in each of the
       64 commit entries and the event registers), and synthesis has not been run since. The
       wrappers tile the unit's RAMs into 182 two-port macros (127 of 256 x 32 and 55 of
       64 x 32), counted from the elaborated design. The header slots of the
       architecture plan are not built. By the widths and depths in the RTL, the finish queues
       hold 16 entries of 1,236 bits (19,776 flops) and the write queues 24 entries of 612 bits
       (14,688), the commit stages, its beat-0 queue and its output queue about 7,400 more, the
       write tag FIFOs 2 x 64 x 25 and the commit entries 64 x 88. Each context RAM wrapper
       also keeps a forwarded word and a scrub codeword in flops, about twice its word width,
       over about 1,700 bits of words per context, and the processor path's one-word RAMs are
       flops altogether. Moving the headers to slots removes the finish queue bodies and most
       of the commit stages, but each wide slot RAM brings about 2,300 flops of wrapper, so
       30,000 also needs the context RAMs and their wrappers reworked. Two points shape the
       slots: a fabric cell can finish two packets, so the fabric path needs two slot writes
       in a cycle, and beat 0 and the IPv4 checksum need the first 60 header bytes before the
       commit while the header record needs all 128 at it, so a slot RAM without a second copy
       of the first bytes would be read twice per packet, which 0.8 fabric packets per cycle
       cannot afford.
   * - CI in ten minutes
     - Not met. The last full ``.ci/run`` on a clean clone, on 8 cores that other jobs shared
       for part of the run, took 5,881 s (98 minutes), 5,701 s of it in its job pool: 758 runs and builds
       (730 test runs, 28 Verilator builds), six proofs, lint and elaboration, with 33,916 s of
       CPU, then coverage and 36 mutants. The run before it took 71 minutes for 686 test runs.
       Since then the whole-design tops compile their C++ at ``-O1`` in one job per core
       (``tb_top`` built in 1,198 s and ``tb_top_default`` in 1,372 s of the loaded pool, against
       1,713 and 1,657 s), the simulator runs of one top share a compiled image through a
       cache, and the pool starts the longest chain first. The simulator's cached runs used
       more than one core each (``top_sched_reserved`` 502 s of CPU in 296 s), so the pool was
       oversubscribed, and whether the cache saves time in a full run is not shown. The longest
       Verilator runs of ``tb_top`` (``top_class_mixed``, 466 s) still started last. The
       top-level simulator runs remain the largest share of CPU.
   * - Mutant stage in about 8 minutes on 8 cores
     - Not shown. ``make mutants`` took 593 s and 832 s with ``MUTANT_JOBS=8`` on a machine
       that other jobs loaded, and 594 s with ``MUTANT_JOBS=2`` under ``taskset -c 0,1``,
       within the 25 minutes aimed at on 2 cores. On 8 cores it waits for ``ctrl_stats_top``
       to run twice (unmutated and for M40), the only test that reaches the statistics taps.
   * - Layout of every unit (``make pnr``)
     - Every unit has a reduced layout wrapper that synthesizes, but only route lookup, the
       control block, the buffer manager, statistics and the line scheduler have been laid out,
       and each of them meets every layout target (see the README). The queue manager stopped
       at global routing with congestion (``make pnr-qm``): 166,123 overflowing edges, most of
       them on Metal2 and Metal4, and 12% of the die asking for more than detailed routing can
       fill, up to 1,187% near (3,629, 4,334) um, while the layers are 24% used on average. Its
       100 macros sit in the fixed 5 mm by 5 mm die, so the channels between them are the likely
       cause, and the floorplan has not been changed. Resolution, exact match, output
       segmentation, the fabric scheduler, the memory port and the general filter were not laid
       out in this run, because one layout took 15 to 31 minutes on the two cores that the
       shared machine gave it, one run at a time. At the reduced build the units synthesize to
       41,001 cells (control) up to 197,667 (general filter), so every wrapper is past 40,000
       cells. Their further reduction would need configurations smaller than any shipped
       preset. Reassembly is 636,970 cells even at the reduced build (``make
       synth-small-reasm``), because its finish and write queues stay in flops whatever the
       build, and is not laid out.
   * - Equivalence of the routed netlists (``make pnr-equiv``)
     - Proved only for the units laid out. Each proof lets an unknown value of the RTL stand
       for any value of the netlist, because some index reads can pass the end of their array
       (see the weaknesses below).

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Per-reason drop counters in the statistics engine
     - The engine counts the drops by reason, admission discards, push-outs, leaks and errors
       of every unit. Resolution's drops, the admission discards, push-outs and the packets
       sent bad carry their bytes, and reassembly's drops the datagram bytes they had received.
       Four registers still count beside the engine, because the
       uncorrectable-error test reads them: ``DROP_ECC`` of reassembly, ``DESC_ERR_COUNT``
       and ``LEAK_DESC_COUNT`` of the queue manager and ``PARK_LOST`` of output segmentation.
   * - Rate-exchange backlogs at 32 ports
     - The kept rate sets of the exchange are in RAM. The reported and snapshot backlogs stay in
       flip-flops, because the boundary takes the whole snapshot in one cycle, and at 32 ports
       they hold 6,144 bits each, past the 4,096-bit limit above which arrays go into SRAM
       macros. The default build's arrays are within it.
   * - Pipelined line scheduler calendar
     - Specified (line scheduler, "Pipelined calendar") and reviewed by its designer alone, not
       built. The queue manager's join events and lengths ahead are in the unit's testbench
       stand-in, and the present calendar ignores them. The lengths store is to take RAM
       identifier 72 of the line scheduler's new range. The bench tests for two commands on one
       bucket in consecutive cycles and for a span move under back-to-back pops need the new
       calendar's stages and are not written.
   * - Formal proofs of the units
     - ``make formal`` proves the FIFOs, the skid buffer, the round-robin picker and the
       descriptor free list, most to a bounded depth of 16 to 20 cycles, and chunk ownership
       in a buffer manager channel to 18 cycles, which ends before the first spill completes.
       Each cycle past 16 of that job took two to six times as long as the one before (19
       cycles took 357 s, and a PDR run gave no answer in 10 minutes). The channel's spill and
       fill paths are checked in simulation only (``formal_chan_sim``).
       The rate allocator's released sets are checked in simulation only (``formal_sim``,
       about 700 passes a seed): a bounded run of one pass at one port (8 VOQs) with the
       check's ``p_set_fits`` was still solving the first cycle in which a set can be
       released after 7 minutes with bitwuzla and after 5 minutes with yices at two ports,
       because the proof has to reason through the divider and the products. That job is
       not in ``dv/formal/jobs.txt``. Queue order in the queue manager, old-or-new answers
       of route lookup across a table update, in-order commit in reassembly and progress
       bounds of both schedulers have no proof and no check module yet.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Line scheduler floor far ahead of the cursor
     - The line scheduler compares the floor of the flows in flight with the calendar cursor in
       bucket numbers modulo 2^18. A floor more than half the calendar ahead, which a flow with a
       large ``inv_weight`` can reach, reads as behind, so pops wait for that flow's response
       although they could go. Seed 6 of ``linesched_random`` reaches such a floor. No client
       passes the floor, but the interface loses those cycles.
   * - Bases and unreported reservations
     - The base of a set assumes the reservation that each input last reported. An input that
       raised its reservation in a report that never arrived can fall back to a higher base than
       the output keeps for it.
   * - Highest-rate lookups and the exchange testbench
     - The exchange testbench checks every release against the rates that the peers may still
       apply, but three faults planted in a copy of the kept-set lookup passed the lost, silent,
       outreset, restart and kept tests: no wait at a boundary for a pending report without an
       echo, a report without an echo that ignores the older sets, and the newest set copied into
       the wrong slot. A fault that took an unknown slot as zero in seven of the eight classes was
       found by lint, not by a test. The testbench has no reference model of the highest rates
       and bases.
   * - Rate exchange restart and the fabric's delay
     - The first release after an output's reset is safe only if the cells that the output sent
       before its reset have arrived or been lost before it sends again. Initialization gives
       about 4,100 cycles at the default build and fewer at the reduced builds. The block does not
       check the fabric's delay.
   * - Scoreboards over all ports
     - Each output port has a scoreboard of its own, fed by the one model. A packet that leaves
       as one copy is checked against the whole internal header that output segmentation
       rebuilds, but the copies of a packet that leaves as several (multicast and monitor
       copies) and the packets of the update tests, which may take one of several answers, are
       checked on their queue, flags, flow, class and VOQ port only. A packet with several
       answers is only checked never to overtake a later packet of its flow, not to keep its
       place among packets that were still due.
   * - Classification tables in the line-rate tests
     - ``top_full_line_*`` load every table full (4,096 flows, 256 rules, 1,024 groups), but
       their actions keep each copy on the side of the block its packet was headed for, so no
       test at line rate sends ingress packets to line queues or egress packets to the fabric,
       and their multicast traffic meets only groups of one to three copies. Their runs are
       short at the larger sizes (256 packets each way at 1,500 and 9,216 bytes, in the mix and
       in IPv6),
       so that traffic meets only part of its 512 flows of each direction. The monitor rules,
       each cut to one pair of ports, copied 19 percent of the 64-byte packets, more than the
       one in twenty of the header-rate review case. The 65 and 129-byte tests were not run
       with the full tables, and no line-rate test was run with them in Verilator.
   * - Admission and push-out in the model
     - The model predicts packet-limit and class-limit discards and best-effort push-outs only
       for queues that nothing dequeues while it follows them, with arrivals far enough apart
       that each push-out drop is carried out before the next arrival, as in
       ``top_congestion_pushout``. It does not follow the descriptor and chunk reserves, nor
       queues that the schedulers serve meanwhile. ``top_review_channel_balance`` still allows
       for the packets that reassembly refuses from the specification's chunk counts, and
       ``top_class_discard16`` marks the copies that meet its held VOQ itself.
   * - Output reset within the silence limit
     - After a reset of the whole block, initialization takes 17 periods at the SMALL build,
       longer than the 16 periods after which an input that hears nothing from an output
       applies zero toward it. In ``top_xchg_output_reset`` every other port has therefore gone
       to zero before the block sends again, so the lost cell and the silent port cannot raise
       the applied sum whatever the block releases. Only the check of the first released set
       tells the restart rule apart. An output that comes back while inputs still hold its old
       sets would need a reset of the fabric scheduler alone, which the block does not have.
   * - Contents of a broken queue
     - A queue broken by an uncorrectable queue state word keeps its packets until the next
       reset. The word that counted them may be lost, so they are not counted as leaked: their
       descriptors stay in ``QUEUED_DESC``, and their chunks stay in the class count and in the
       buffer's chains, where they take room from the other queues of that class. A bad word of
       the side that did not find it stays bad until that side's next slot of the queue, and an
       interface count word stays bad until the reset, so each read of it is counted again by
       the error collector (``top_ram_errors_qstate``).
   * - Index reads past the end of an array
     - Synthesis of the layout wrappers (``make synth-small-<unit>``) warns at about 30 places
       where an index can pass the last entry of an array whose size is not a power of two.
       Among them are the library FIFO and RAM stores at such depths, route lookup's result
       tags and pending hits (24 entries), the statistics merge (80 counters), the line
       scheduler's calendar and reassembly's finish and write queues. The simulator then gives X
       and the netlist any value, so a fault there would show as X in simulation and act
       differently on the chip. Whether valid handshakes can reach such an index is not checked.
   * - Reserved-flow dequeues held behind arrivals
     - The queue manager keeps a line dequeue of a reserved flow waiting while an arrival to
       that flow is in its first three cycles or a join event of it has not left the line event
       FIFO, so that the join reaches the scheduler ahead of the response. Whether an arrival
       joins is known only in its fourth cycle, so every arrival holds the flow for three
       cycles, and a join for at least seven. A flow whose arrivals come less than four cycles
       apart is not dequeued until they space out, and the waiting request holds up every line
       dequeue behind it. ``qm_flows`` checks the hold but measures no line-side throughput.
   * - Third packet in every queue's state
     - The third packet of a reserved flow is kept in the queue state words, which every queue
       has in two copies, so that the RAM identifiers stay as they were. At the default build
       this adds 73 bits to each of 5,312 word pairs (about 0.78 Mbit with both copies), where
       a RAM for the 4,096 flows alone would add about 0.30 Mbit. Identifiers 68 to 71 are now
       reserved for such a RAM, which is not built yet.
   * - Route lookup holds more than eight walks
     - The requirements name eight walks in flight. Each step takes three cycles because of the
       macros' access time, so the rotation holds up to fifteen walks and 24 lookups are in flight
       to reach one IPv6 lookup per 6.0 cycles.
   * - Exact match holds sixteen lookups
     - The plan names eight. A chain entry costs four cycles, so eight lookups give about 0.38
       per cycle at chain position 4 against 0.5 needed. Sixteen give 0.665 (``exact_rate``).
   * - General filter size
     - 281,792 cells, 61,821 registers and 211 SRAM macros (``make synth-unit-gfilter``), mostly
       the per-level boundary arrays of both banks.
   * - Verilator optimizer and the general filter
     - The filter's unit benches are built without Verilator's data-flow graph optimizer, which
       loses boundary-level error reports. With the optimizer, ``gfilter_ecc`` at 64 rules fails
       seeds 4, 5, 7 and 8 and passes 1, 2, 3 and 6. The lost reports are those of the last
       boundary level (fields 0 and 2). Lookups of the flipped word still answer with an error,
       and the report never reaches the field's report merge. A probe that prints the level's
       ``ram_err`` makes the report arrive. Feeding the merge from one driver per field, building
       the memory's report as one expression, and turning off the optimizer's cycle breaking,
       select push-down, or either of its passes before and after inlining changed nothing.
       Turning off its scoped pass (``-fno-dfg-scoped``) or its peephole rewrites
       (``-fno-dfg-peephole``) alone makes seeds 4, 5 and 7 pass, which points at a rewrite of
       the optimizer rather than at the RTL, but no reduced case has been made. The top-level
       Verilator builds use the optimizer, so a test there could miss a report of the filter's
       last boundary level.
   * - Error reports sharing an identifier
     - In the general filter, a memory that reports again before its earlier report is passed on
       replaces it, so the error collector can undercount when several memories of one field
       report close together.
   * - Scrub of RAMs read in every cycle
     - Scrub takes free read cycles only, so a RAM read in every cycle (the general filter at one
       lookup per cycle, for example) is not scrubbed meanwhile.
   * - Barriers without a time limit
     - An owner that never answers a barrier stops the update queue until reset.
   * - Fabric credits per destination
     - One destination at 10 Gb/s of 65-byte packets needs 48 credits returned within 25 cycles.
       16 credits give 5.22 Gb/s and 32 give 8.63 Gb/s (``make test T=top_full_credits``).
   * - Parking under low credit
     - A parked packet's data in flight is read again after the resume. With 12 of 16
       destinations without credit for 10,000 cycles, 0.6% of read beats were read again and the
       line output held 10.06 Gb/s (``make test T=top_full_parked``).
   * - Write errors charged by tag
     - The architecture plan charges a failed write to the commit record whose range of
       channel write counts holds it. Reassembly charges it by the tag of the packet that
       each write carries instead (``reasm_wrerr_next``). Write counts alone cannot name the
       packet, because the writes of the open packets of different contexts interleave on a
       channel, so the count range of one commit record also holds writes of packets that
       commit later.
   * - Resolution's tags
     - The peak was 48 of 128 live tags with /128-heavy IPv6 tables and line-rate 100-byte
       packets (``make test T=top_full_live_tags``).
   * - Error mark of a parked beat
     - The rule for the beat in which a packet parks is in the specification but no test
       covers it.
   * - Tests of the other builds in Verilator
     - The top-level tests of the 16-interface, 4-port, 32-port, flow and rule builds and the
       control block's top-level tests run in the simulator only, because each is a Verilator
       build of the whole design of its own. The default build runs in both.
   * - Mutant proofs
     - The equivalence proofs of the mutants hold at the default build only, and the Yosys
       miter starts registers without a reset from zero in both copies. Two mutants are waived
       (M09 and M26, reasons in the table). M09 was proved equivalent before the line scheduler
       gained its calendar, and the equivalence check now runs out of its budget on it. M26
       was given 1,500 s by the equivalence check and got no answer.
   * - Mutants caught by implementation checks
     - M41, M42 and M46 change only a reset value, and no specified behaviour shows them.
       They are caught by bench checks of the implementation (no error flag before a read,
       no RAM access before initialization, the merge pointer on a source), not by a wrong
       answer, because their equivalence proofs gave no answer in time. M41 would be
       equivalent. M42 only adds a write that the initialization overwrites, and M46 changes
       which of two reports that meet after reset goes first, which the specification leaves
       open.
   * - Mutants chosen by hand
     - Rows M34 to M39 of the mutant table were planted by hand on the line scheduler's and the
       fabric scheduler's new logic (best-effort quanta and hold, slot charge, counted bases),
       not drawn by ``dv/mutants/draw.sh``. They are run and killed like the drawn rows, but
       they are not part of the random draw across the units.
   * - Repeated logic and long files
     - Parts of output segmentation's line and processor streams are written twice rather than
       shared.
   * - Coverage figures
     - In the last full run ``make coverage`` found all 56 cover points of the test plan hit
       in the Verilator runs, with two bins excluded for the reasons in
       ``dv/cover_exclusions.txt``, and lines and branches at 98.9% and 99.1%. The
       default-build top is built without coverage points. The figure counts a branch point by
       its line and kind, so two points of one kind on one line (two ``?:`` arms, for instance)
       count once, which can overstate the branch figure.
