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
       at 5.67 Gb/s and to the fabric at 8.59 Gb/s of the 10 offered. The line output fell from
       7.0 Gb/s when the SCFQ calendar went in, because a reserved-flow or aggregate turn costs a
       calendar pop and a reinsert. The fabric output is limited by the rate at which the fabric
       scheduler starts one-packet bursts over many VOQs (see ``fabsched_spread``).
   * - ``linesched_decision_weighted``
     - With every interface, flow and best-effort queue backlogged with 64-byte packets, the
       aggregates weighted 100 to 10,000 and reserved flows taking most decisions, the line
       scheduler makes one decision per 8.95 cycles against 4.1. Each reserved packet needs a
       calendar pop and a reinsert, the calendar carries out one command at a time, and a pop
       behind a flow in flight waits for that flow's dequeue response.
   * - ``linesched_reserved_busy``
     - Fails in Verilator, where the fastest flow ends the window 1,682 bytes (1.12 of one
       maximum packet) above its reservation. Exact SCFQ reaches 0.72 on the same draw. The
       simulator passes with 0.99, and its seeds 2 to 4 give 0.64 to 0.76. The reserved-flow
       target lies within the spread that exact SCFQ itself shows from draw to draw, which
       reaches 1.10 in Verilator's draw of ``linesched_reserved``.
   * - ``fabsched_spread``
     - With every VOQ holding one packet, each burst is one packet, and the scheduler starts one
       burst per 8.0 cycles against the 4.1 that 10 Gb/s of 64-byte packets needs. A burst waits
       for its first dequeue response (five cycles in the bench) before it knows whether it ends,
       and the next burst starts only after that. This is the cause of the fabric figure of
       ``top_full_line_64``. Starting the next VOQ's dequeue while a burst's first response is
       outstanding needs bursts of two VOQs in flight, which the scheduler does not have.
   * - ``top_full_line_65``
     - The same at 65 bytes: line output 7.1 Gb/s and fabric output 8.7 Gb/s when last measured
       before the SCFQ calendar went in.
   * - ``top_full_line_129``
     - The line output carried 8.6 Gb/s of 10 at 129 bytes over 256 interfaces when last
       measured before the SCFQ calendar went in.
   * - ``top_sched_reserved``
     - In the last full run it passed in the simulator and failed in Verilator, where one flow
       ended outside its allowance and exact SCFQ on the same arrivals reached 1.015. In an
       earlier simulator run at the default build, 64 reserved flows spread 1,000:1 on a 2.5 Gb/s interface: the
       fastest flow carried 2,247 bytes more than its reservation over the 200,000-cycle window,
       1.50 of the allowed one maximum packet (1,500 bytes), and the other 63 stayed within
       theirs. Exact SCFQ on the same arrivals, computed by the test's script, reaches 1.27 on
       another flow over the same window, so the specified algorithm does not hold the target
       over every window either. SCFQ can leave a flow behind its GPS service by its share of
       one maximum packet of every other flow (about 9,800 bytes for the fastest flow here), and
       the design stays within the specification's jitter bound. Verilator, whose random
       packets differ, passes at 0.67 while exact SCFQ reaches 1.07 on its arrivals. An earlier
       version of the test, with the interface open from the first arrival and the window
       100,000 cycles after it first sent, gave 0.78.
   * - ``top_sched_alternating``
     - Passes in the simulator but fails in Verilator, whose random packets differ. There the
       second packet of a flow with ``inv_weight`` 4,000 left after 48,283 bytes where exact
       SCFQ and the jitter bound allow 31,648, as if its tag had been made with the 9,216-byte
       head of the alternating flow beside it, and the six packets behind it were as late.
   * - ``top_sched_shaper``
     - A shaped interface of best-effort traffic now holds its next decision until its bucket
       covers the best-effort packets not yet charged, each counted at the last returned length.
       At 4 Mb/s and 100 Mb/s the error stays within 0.08 of the allowed 0.05% plus one packet.
       At 5 Gb/s with packets of 64 to 1,500 bytes the estimate falls short when a long packet
       follows short ones, and the interface ended the window 1.54 of the allowance ahead of its
       rate, 2.51 at the worst departure (simulator, seed 1). Before the hold, four packets left
       back to back each time the bucket came back to zero.
   * - ``top_ram_errors_corr``
     - With one-bit flips in every RAM under traffic, Verilator seed 4 sends copies of packets
       from fabric stream 2.5 out of order in several unicast and multicast flows (``make test
       T=top_ram_errors_corr SIMULATORS=verilator top_ram_errors_corr_SEEDS=4``). Packets 4336
       and 4468 left after later packets of their flows, with 115 order errors in all, and
       every packet left. An earlier Verilator run of seed 2 did the same with fabric stream
       2.3. Seeds 2 and 3 pass in Verilator and seeds 1 and 2 in the simulator. Seed 4 fails the
       same way with flips in reassembly RAMs 2 to 7 only (``+ram_first=2 +ram_last=7``) and in
       resolution RAMs 38 to 41 only, so the flips may not be the cause. A run with no flips at
       all has not been made yet.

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
     - ``linesched_decision`` meets one decision per 4.1 cycles (2.45) only because its
       best-effort aggregates keep ``inv_weight`` 0 and are sent again without a calendar pop.
       ``linesched_decision_weighted`` gives 8.95 cycles per decision (see above). The fix needs
       the length of the packet behind the new head in the dequeue response and a calendar that
       overlaps the commands of different interfaces.
   * - 80 MHz at the slow corner, whole block
     - Missed by 0.02 ns by the layout estimate of ``make synth`` (1,888,439 cells, 335,338
       registers). The latest paths run from the queue manager's descriptor macro through its
       decoder straight into flops: the dequeue response's descriptor and the descriptor RAM's
       scrub write-back register. The releases and the response's error zeroing, which the
       first whole-block runs found late by 0.09 ns and 0.25 ns, were moved behind their
       registers. Decoding in the macro's read cycle leaves no margin. Setting ``READ_REG`` on
       the descriptor RAM adds a cycle to the dequeue stages, which is not done yet. The
       estimate gives the latest paths by kind only, so slacks per unit are those of the unit
       runs below.
   * - 80 MHz at the slow corner, unit margins
     - Every unit meets the clock alone at the default build (``make synth-unit-<unit>``), most
       with little to spare. After the RAM maintenance registers were shared, reassembly met it
       by 0.02 ns, the line scheduler by 0.025 ns, the memory port and route lookup by 0.05 ns,
       statistics by 0.19 ns, the queue manager by 0.19 ns and the buffer manager by 0.26 ns.
       The fabric scheduler (0.02 ns), exact match (0.17 ns), resolution (0.27 ns), output
       segmentation (0.32 ns), control (0.40 ns) and general filter (0.80 ns) were last
       measured before that change.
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
     - Not met. A full ``.ci/run`` on a clean clone took 4,255 s (71 minutes) on 8 cores with
       the machine otherwise idle: 686 test runs, 28 Verilator builds, six proofs, lint and
       elaboration of eight builds in one job pool, then coverage and 36 mutants (120 s). The
       Verilator builds of ``tb_top`` and ``tb_top_default`` took 1,713 and 1,657 s, and the
       default-build tests that follow them in Verilator run up to ten minutes each, so that
       chain sets the time. An earlier estimate from the runner's recorded CPU seconds gave
       about 2 hours 50 minutes on 2 cores. The top-level tests in the simulator are the
       largest share of CPU, led by ``top_class_mixed`` (about 520 s), ``top_xchg_pace`` (365 s)
       and ``top_errors_checks`` (260 s per seed). Loading the full route tables into the SRAM
       models took ``top_full_line_1500`` from 148,318 to 31,197 cycles.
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
       of every unit. Only the admission discards per class carry their bytes, and the other
       unit counters count packets alone. The 32-bit registers of reassembly, the queue
       manager, both schedulers and output segmentation still count beside the engine.
   * - Rate-exchange tables in RAM
     - The fabric scheduler's exchange tables (about 34 kbit at 16 ports and 68 at 32, with the
       bases kept for counting silent inputs) are flip-flops, past the 4,096-bit limit above which
       arrays go into SRAM macros behind the wrappers.
   * - Cover points of the test plan
     - ``make coverage`` measures line and branch coverage of the RTL (98.8% and 99.0% in the
       last full run, against 90%), but the test plan's cover points are not collected, and
       the default-build top is built without coverage points. The figure counts a branch
       point by its line and kind, so two points of one kind on one line (two ``?:`` arms, for
       instance) count once, which can overstate the branch figure.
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
   * - Base rates after an output reset
     - An output forgets the bases it sent when it resets. An input that falls back to a base
       from before the reset and stays silent until it is counted at base is not taken out of the
       capacity. Bases also assume the reservation that each input last reported.
   * - Uncorrectable errors in the queue state
     - The queue manager does not act on an uncorrectable word in its queue state RAMs. Its
       head and tail pointers are used as read, so the damage reaches other queues: with two-bit
       errors in three queue state words under traffic, packets left on the wrong VOQ, two
       packets carried payload that no packet had sent, and a chain was released twice
       (``top_ram_errors_uncorr`` with ``+ram_first=45 +ram_last=47``). The test therefore
       leaves two-bit errors out of the queue state RAMs and of the line scheduler's state RAMs.
       The specification only allows the queue itself to be undefined until the next reset. The
       fix is a per-queue broken mark that stops enqueues and dequeues of the queue and counts
       its contents as leaked.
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
   * - Uncorrectable queue state
     - Two-bit flips in the queue manager's queue state and interface counts put packets of
       one queue on another VOQ's fabric stream, sent two packets that had not been offered and
       released chains twice (``top_ram_errors_uncorr`` on seed 1 with ``+ram_first=45
       +ram_last=47``). The specification leaves only that queue undefined until the next reset
       and does not say what it may do to other queues and chunks. The test skips these RAMs and
       the line scheduler's state RAMs for two-bit flips.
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
