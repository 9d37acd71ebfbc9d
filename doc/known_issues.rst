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
       at 5.69 Gb/s of the 10 offered (simulator, seed 1). The line output fell from 7.0 Gb/s
       when the SCFQ calendar went in, because a reserved-flow or aggregate turn costs a
       calendar pop and a reinsert. The fabric output now passes its check: 9.51 Gb/s over the
       run, with its last packet 745 cycles after the last input, up from 8.59 Gb/s before the
       fabric scheduler overlapped the bursts of two VOQs. Verilator gave 5.71 Gb/s on the line
       and 9.58 Gb/s to the fabric, with the last packet 679 cycles after the last input.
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
       scheduler makes one decision per 8.83 cycles (8.94 in Verilator) against 4.1. Each
       reserved packet needs a calendar pop and a reinsert, the calendar carries out one command
       at a time and is busy in about 90% of the cycles, and a pop behind a flow in flight waits
       for that flow's dequeue response.
   * - ``top_full_line_65``
     - The same at 65 bytes: line output 5.71 Gb/s of 10 (simulator, seed 1). The fabric output
       passes its check at 9.56 Gb/s, with its last packet 710 cycles after the last input.
       Verilator gave 5.71 Gb/s and 9.59 Gb/s, with the last packet 666 cycles late.
   * - ``top_full_line_129``
     - The line output carried 8.6 Gb/s of 10 at 129 bytes over 256 interfaces when last
       measured before the SCFQ calendar went in.
   * - ``top_sched_reserved``
     - At the default build, 64 reserved flows spread 1,000:1 on a 2.5 Gb/s interface over a
       200,000-cycle window. In the last full run the simulator passed (largest flow error 0.931
       of the allowance, where exact SCFQ on the same arrivals reaches 1.013) and Verilator,
       whose random packets differ, failed with 1.539 on one flow, where exact SCFQ reaches
       1.015. SCFQ can leave a flow behind its GPS service by its share of one maximum packet of
       every other flow, so the specified algorithm does not hold the target over every window
       either, and the design stays within the specification's jitter bound.
   * - ``top_sched_shaper``
     - A shaped interface of best-effort traffic holds its next decision until its bucket
       covers the best-effort packets not yet charged, each counted at the longest length that
       the interface has returned. At 4 Mb/s and 100 Mb/s the error stays within 0.09 of the
       allowed 0.05% plus one packet. At 5 Gb/s with packets of 64 to 1,500 bytes the interface
       ended the window of 99,447 cycles 2,580 bytes ahead of its rate (1.35 of the allowance),
       and 2,880 bytes ahead at the worst departure (1.51), in the simulator on seed 1. That is
       inside the specification's one packet and one refresh round of tokens (1,520 and 4,000
       bytes at 5 Gb/s), but the requirement's allowance leaves no room for a refresh round
       over so short a window. An earlier run that took the last returned length gave 1.54 and
       2.51, and taking the next head's length from responses as well left both figures as they
       were.
   * - ``top_ram_errors_corr``
     - In the last full run seed 1 failed in both simulators and seed 2 in Verilator at rest:
       reassembly's fabric slots and staging RAM (RAM 3) counted 9 or 10 corrected reads
       where the test allows 1 to 8 for the flips it made. Whether a word that functional reads
       corrected before scrub wrote it back may be counted more than once, as the specification
       reads, or the count is wrong, is not settled. Seed 2 passed in the simulator.
       With one-bit flips in every RAM under traffic, Verilator seed 4 sent copies of packets
       from fabric stream 2.5 out of order in several flows (``make test
       T=top_ram_errors_corr SIMULATORS=verilator top_ram_errors_corr_SEEDS=4``), before the
       queue manager answered in six cycles. The same run with no flips failed identically, so
       the flips are not the cause. A trace showed line queue 2.19 taking three packets within
       17 cycles, answering the first, then answering two dequeues empty while the other two
       had not left, and later serving a newer packet ahead of them. The two never left, and
       the chunks of one were handed out again. A best-effort push-out of both would explain
       this, and whether the test's model expected one there is not checked, so it is not
       settled whether the queue manager or the test is at fault. ``qm_samequeue_gap`` sweeps
       enqueues and dequeues of one queue at every spacing from -8 to +8 cycles and passes.
       Seed 4 on the current build had shown no order error by cycle 167,000 when that run
       was stopped.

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
       best-effort aggregates keep ``inv_weight`` 0 and are sent again without a calendar pop.
       ``linesched_decision_weighted`` gives 8.83 cycles per decision (see above). The fix needs
       the length of the packet behind the new head in the dequeue response and a calendar that
       overlaps the commands of different interfaces.
   * - 80 MHz at the slow corner, margins
     - Met, with little to spare. The whole block meets 80 MHz by 0.024 ns by the layout
       estimate of ``make synth`` (2,035,368 cells, 352,991 registers), since the queue
       manager's descriptor RAM reads through a register. Its latest path runs from the line
       scheduler's bucket-head macro to its flow-state macro, and the next ones (0.12 to
       0.19 ns) end in the line scheduler's shaper hold and the queue manager's dequeue stage.
       Every unit meets the clock alone at the default build (``make synth-unit-<unit>``).
       Reassembly meets it by 0.02 ns, the fabric scheduler by 0.01 ns, the memory port and
       route lookup by 0.05 ns, the line scheduler by 0.09 ns, statistics by 0.19 ns, the
       buffer manager by 0.26 ns and the queue manager by 0.30 ns. Exact match (0.17 ns),
       resolution (0.27 ns), output segmentation (0.32 ns), control (0.40 ns) and general
       filter (0.80 ns) were last measured before the RAM maintenance registers were shared.
   * - Reassembly size
     - 573,375 cells and 101,217 registers (``make synth-unit-reasm``), down from 605,668 and
       114,298. The saving is in the RAM wrappers' maintenance logic: a wrapper's scrub and
       injection share one codeword register, and each path registers the maintenance
       commands once for all of its context RAMs. The unit is still far larger than its
       storage. The finish queues (1,236-bit entries, 6, 8 and 2 deep) and the write queues
       (612-bit entries, 10, 12 and 2 deep) stay in flops, because the kit's two-port macros
       are at most 32 bits wide and 64 words deep. The line finish queue alone would take 39
       macros of 64 by 32 bits (about 2.05 mm²) to hold six entries. Taking the headers out
       of the finish queues needs a change to how commit receives them and is not done.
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
   * - Layout of every unit (``make pnr``)
     - Not run after the units were completed. The reduced layout wrappers of route lookup,
       the queue manager, resolution and the control block build, but the new units (exact
       match, general filter, line and fabric schedulers, statistics) have no reduced wrapper.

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
       sent bad carry their bytes. Reassembly's drops by reason count packets alone, because
       its drop events carry no length yet. Four registers still count beside the engine, because the
       uncorrectable-error test reads them: ``DROP_ECC`` of reassembly, ``DESC_ERR_COUNT``
       and ``LEAK_DESC_COUNT`` of the queue manager and ``PARK_LOST`` of output segmentation.
   * - Rate-exchange tables in RAM
     - The fabric scheduler's exchange tables (about 34 kbit at 16 ports and 68 at 32, with the
       bases kept for counting silent inputs) are flip-flops, past the 4,096-bit limit above which
       arrays go into SRAM macros behind the wrappers. Two things stand in the way. The period
       boundary writes every table in one cycle, so the sets sent and their bases would first
       have to be written during the period, with the newest set kept in flip-flops. RAM
       identifiers 0 to 63 are all taken and ``ECC_FIRST`` holds six bits of identifier, so new
       RAMs also need a wider field in the control block.
   * - Formal proofs of the units
     - ``make formal`` proves the FIFOs, the skid buffer, the round-robin picker and the
       descriptor free list, most to a bounded depth of 16 to 20 cycles. Chunk ownership in the
       buffer manager, queue order in the queue manager and progress bounds of the schedulers
       have no proof yet.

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
   * - Base rates after an output reset
     - An output forgets the bases it sent when it resets. An input that falls back to a base
       from before the reset and stays silent until it is counted at base is not taken out of the
       capacity. Bases also assume the reservation that each input last reported.
   * - Scoreboards over all ports
     - The reference model is one, but each scoreboard still covers every output port. Packets
       that leave as one copy (unicast, error, exchange, scheduler and line-rate tests) are
       checked by one scoreboard, packets that leave as several copies (classification and RAM
       error tests) by another, and the update tests keep a third that holds the answers of
       several table versions. There is no scoreboard per output port yet.
   * - Classification tables in the line-rate tests
     - ``top_full_line_*`` load the full route tables through the backdoor, but no flows,
       filter rules or multicast groups, so their traffic meets routes only. The backdoor
       encodes words of up to 64 data bits, and the flow entries, filter words and copy lists
       are wider. Written through the window, one flow entry takes about 90 cycles.
   * - Admission and push-out in the model
     - The model predicts the queue of every copy, but not admission discards or best-effort
       push-outs. Tests that fill the buffer or a queue allow for the refused packets from the
       specification's chunk and descriptor counts rather than from the model.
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
       loses boundary-level error reports. The top-level Verilator builds use the optimizer.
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
       gained its calendar, and the equivalence check now runs out of its budget on it.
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
