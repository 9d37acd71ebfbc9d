Known issues
============

This page lists the tests that fail, the targets that are missed, the features that are not built
yet and the weaknesses that are known, one line each with its reason. Work can land with entries
here, but a release has all its features and no known data corruption or hang. A failing test
listed here also has an entry in ``dv/known_failures.txt`` that names its simulator and matches
the message of its FAIL line. ``make test`` reports a run as ``XFAIL`` and does not fail on it
only where every FAIL line of the run matches such an entry, so any other failure of the test
still fails.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top_full_line_64``
     - At the default build with 256 interfaces, 128 VOQs and every table full, 64-byte packets
       leave on the line at 6.48 Gb/s of the 10 offered and the line output ends 12,280 cycles
       after the last input (simulator, seed 1, ``make ci``). Every copy left as the model
       predicted, and the fabric output carried 8.85 Gb/s with its last packet 899 cycles after
       the last input. With routes alone the line output ran at 5.44 Gb/s before and after the
       line scheduler's lengths held ahead, so those changes did not move this test, and what
       holds the line output back at the top level has not been traced. 65 and 129-byte packets
       leave at 6.52 and 7.40 Gb/s (``top_full_line_65``, ``top_full_line_129``).
   * - ``top_review_header_rate``
     - In Verilator (seed 1, ``make ci``) the outputs carry 0.478 packets per cycle of the 0.488
       offered by 64-byte packets on the line and from the fabric, where the check asks for 0.98
       of it. The fabric output keeps up. The line output leaves 0.234 packets per cycle of the
       0.244 offered, which is the line scheduler's decision rate (the rows below). The simulator
       passes at 0.479 on the same seed.
   * - ``linesched_decision_weighted``
     - With every interface, flow and best-effort queue backlogged with 64-byte packets, the
       aggregates weighted 100 to 10,000 and reserved flows taking most decisions, the line
       scheduler makes one decision per 8.05 cycles against 4.1 (simulator,
       ``make test T=linesched_decision_weighted``). A popped flow now goes back into the
       calendar in the same pass with the lengths held ahead, but the calendar still carries out
       one command at a time: a reserved decision costs a pop of four cycles and its return of
       one or two, the aggregate's return goes through the command queue, and spans that the
       second level-0 bank does not hold are opened with moves in line with the pops. The
       stages and background moves of the specification's "Pipelined calendar" are not built.
   * - ``linesched_decision_one_if``
     - One interface with 64 reserved flows spread 1,000:1 and its weighted aggregate, all
       64-byte packets: 7.42 cycles per decision against 4.1 (simulator), for the same reason.
   * - ``linesched_light63``
     - 63 equal light flows whose tags move 31 spans per packet, beside one idle heavy flow:
       5.61 cycles per decision against 4.1 (simulator), every tag exact. The second level-0
       bank takes the flows' next span without moves, and the rest is the pop and the return
       of each decision.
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
   * - ``top_full_spread_64``
     - At the default build with no shapers and the default quanta, 1,500 64-byte packets from
       the fabric, each for a random one of the 256 interfaces in a random class, beside 1,500
       64-byte line packets, both at 10 Gb/s. No packet is lost, but the line output carries
       4.32 Gb/s (4.33 on seed 2) and ends 9,204 cycles after a 10 Gb/s server fed by the same
       cells (simulator, seeds 1 and 2). The same packets all for one interface leave at
       10.02 Gb/s (``top_full_one_if_64`` passes). The cause is the line scheduler's turn
       (``linesched_spread``).
   * - ``linesched_spread``
     - 3,000 64-byte best-effort packets at one per 4.16 cycles, each for a random queue of the
       256 interfaces, dequeues answered in six cycles: the unit sends 0.541 of the offered line
       bytes, one decision per 7.70 cycles (simulator, seed 1; 0.530 in Verilator). A turn of
       ``k`` packets lasts about ``28 + 2.6 * k`` cycles, because it pays the aggregate's
       activation, a pop on an interface word that is not cached, the queue manager's answer (a
       turn ends only once every response has returned), a second pop that retires the emptied
       aggregate and the advance of the virtual time, and 28% of the line dequeues return
       ``err`` because the aggregate is sent again while its queue still shows a packet. The
       calendar alone is busy 4.9 cycles per packet, so overlapping the turns of different
       interfaces would not reach the rate while the calendar carries out one command at a time.
   * - ``top_sched_reserved32``
     - SMALL build, 32 reserved flows of one interface spread 1,000:1, 1,500-byte packets, the
       interface at 2.5 Gb/s, 50,000 cycles. The worst flow ends 2.037 allowances from its share
       of the bytes that the interface sent (both seeds, both simulators), and exact SCFQ on the
       same arrivals reaches 2.022 on the largest flow, so the specified algorithm sets the
       figure. SCFQ's own bound for this traffic is 7.39 allowances for the largest flow (see
       the reserved-flow target below).
   * - ``top_full_line_65``
     - The same at 65 bytes with every table full: line output 6.52 Gb/s of 10, ending 12,238
       cycles after the last input (simulator, seed 1, ``make ci``).
   * - ``top_full_line_129``
     - The same at 129 bytes: line output 7.40 Gb/s of 10, ending 5,802 cycles after the last
       input (simulator, seed 1, ``make ci``).
   * - ``top_sched_reserved``
     - At the default build, 64 reserved flows spread 1,000:1 on a 2.5 Gb/s interface over a
       200,000-cycle window. In the last full run the simulator passed (largest flow error 0.931
       of the allowance, where exact SCFQ on the same arrivals reaches 1.013) and Verilator,
       whose random packets differ, failed with 1.539 on one flow, where exact SCFQ reaches
       1.015. SCFQ can leave a flow behind its GPS service by its share of one maximum packet of
       every other flow, so the specified algorithm does not hold the target over every window
       either, and the design stays within the specification's jitter bound. With the shaper's
       visits and the queue manager's lengths ahead merged, the simulator passes again at 0.931
       (exact SCFQ 1.013), and with the line scheduler's lengths held ahead at 0.698 (exact SCFQ
       0.841, seed 1). Verilator was not run, because the default-build top is not built in
       Verilator on shared machines. With the per-port scoreboards, whose objects draw on the
       random state of the test, the simulator's packets differ too, and it fails with 1.074 on
       flow 1342, where exact SCFQ on the same arrivals reaches 1.262 on flow 1518 (seed 1,
       ``make ci``). The unit bench shows the cause of such gaps: on
       ``linesched_reserved`` the unit gives every flow the same bytes as exact SCFQ on the same
       service (the same packets in exact tag order, with the interface's bytes at the window's
       ends taken from the departures), and the gap to exact SCFQ on a fluid server at the
       interface rate comes from where the window's ends fall in the packet service. The
       top-level check compares with the fluid server, so it cannot tell the two apart.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason
   * - No loss at 10 Gb/s, 64 to 129 bytes, default build
     - No packet is lost, but the line output falls below 10 Gb/s. See the failing tests above
       (``make test T="top_full_line_64 top_full_line_65 top_full_line_129 top_full_spread_64"``):
       6.48, 6.52 and 7.40 Gb/s with every table full, and 4.32 Gb/s with 64-byte packets spread
       over the 256 interfaces. The figure that holds for all 64-byte traffic is lower. When
       every interface holds one packet, each decision costs a pop on an interface word that is
       not cached, the dequeue, the queue manager's answer of six cycles, a second pop that
       retires the emptied aggregate and the start of the next turn, about 21 cycles by the
       line scheduler's rules. The line output then carries one 64-byte packet per 21 cycles,
       about 2.0 Gb/s of 10 (0.20 of the offer). A run of the unit bench with arrivals spaced so
       that each interface held one packet showed turns of exactly 21 cycles (not a registered
       test). Sizes from 1,500 bytes, the random mix and IPv6 from 100 bytes meet the target,
       and so do 64-byte packets that all go to one interface (``top_full_one_if_64``).
   * - Reserved-flow accuracy
     - The target is each flow within the allowance, the larger of 0.5% of its reservation and
       the largest packet that the interface carries, over 200,000 cycles. Measured:
       ``linesched_reserved`` 1.226 allowances (64 flows, unit bench), ``top_sched_reserved``
       1.074 (64 flows, default build) and ``top_sched_reserved32`` 2.037 (32 flows, SMALL
       build), each where exact SCFQ on the same arrivals or service misses by about as much.
       The bound that holds for every traffic the target covers comes from SCFQ's fairness.
       For clients backlogged throughout, ``|W_i / phi_i - W_j / phi_j|`` is at most
       ``L_max / phi_i + L_max / phi_j``, so a client with share ``rho_i`` of ``N`` clients
       ends within ``L_max * (1 + N * rho_i)`` bytes of its share. That is 7.65 allowances for
       the largest of the requirements' 64 flows and 7.39 for the largest of 32, and the
       calendar's jitter bound (line scheduler, "Jitter bound") adds to it. Meeting the target
       over every window would need a scheduler that tracks GPS more closely than SCFQ, such as
       WF2Q+, which the requirements do not specify.
   * - Line scheduler decisions with weighted reserved flows
     - ``linesched_decision`` meets one decision per 4.1 cycles (2.79) only because its
       best-effort aggregates keep ``inv_weight`` 0 and are sent again without a calendar pop,
       and ``linesched_be_one_queue`` meets it at 2.78. With reserved flows served, the unit
       makes one decision per 5.61 to 8.05 cycles (see the failing tests above), and 8.60 in
       ``linesched_span_moves``, where most spans are opened with moves. The lengths held ahead
       and the same-pass return of a popped flow are built, the four-stage pipeline and the
       background moves of the line scheduler's section "Pipelined calendar" are not.
   * - 80 MHz at the slow corner, margins
     - Met, with little to spare. The whole block meets 80 MHz by 0.070 ns by the layout
       estimate of ``make synth`` (1,893,146 cells, 322,972 registers), which fails on a
       negative slack or a relaxed clock. Its latest path runs from the line scheduler's shaper
       to its best-effort hold. Synthesis trades spare time for area, so a
       small margin here says little about any one path.
       Every unit meets the clock alone at the default build (``make synth-unit-<unit>``).
       Reassembly meets it by 0.07 ns, the fabric scheduler by 0.22 ns, the memory port and
       route lookup by 0.05 ns, the line scheduler by 0.09 ns with its lengths held ahead
       (``SYNTH_THREADS=2 make synth-unit-linesched``), statistics by 0.19 ns, the
       buffer manager by 0.26 ns and the queue manager by 0.26 ns (92,594 cells and 13,247
       registers with the lengths held ahead for reserved flows). Exact match (0.17 ns),
       resolution (0.27 ns), output segmentation (0.32 ns), control (0.40 ns) and general
       filter (0.80 ns) were last measured before the RAM maintenance registers were shared.
   * - Reassembly size
     - 479,262 cells and 76,117 registers (``make synth-unit-reasm``), against a target of
       at most 30,000 registers. The wrappers tile the unit's RAMs into 184 two-port macros (129 of
       256 x 32 and 55 of 64 x 32). A finished packet now moves from its context to the commit
       queue's record RAM, which serves as the header slots, without waiting for its writes,
       because its beat 0 follows them through its path's write queue. The finish queues hold
       2, 4 and 2 entries instead of 6, 8 and 2, and the beat-0 queue and one commit stage are
       gone. The fabric slots and time-out shadows are in macros, and a one-word RAM in flops
       is read straight from its flops. By the register names of that netlist, the rest is the
       write queues (14,080 flops, 25 entries of 564 bits), the finish queues (9,477), commit
       with its entries, tag FIFOs, output queue and stage (14,460), the processor path
       (15,011, of which its one-word RAMs take 4,020), the line and fabric context RAMs'
       wrappers and registers (7,573 and 7,982), the write-error flags (3,200) and the cell
       headers (2,048). A wide RAM wrapper keeps a word of flops for scrub and, unless the
       caller never reads what it writes, one for forwarding. A write queue in RAM would also
       need its two visible heads and the words in flight in flops, about 2,000 flops a path,
       so it would save about 5,000 of the 14,080, and it is not built.
   * - Layout of every unit (``make pnr``)
     - Every unit has a reduced layout wrapper that synthesizes. Route lookup, the control block,
       the buffer manager, statistics, the line scheduler, output segmentation, resolution, the
       fabric scheduler and the memory port have been laid out, and each of them meets every
       layout target (see the README). Four units have not.

       Exact match (``make pnr-exact``, 95,565 cells and 51 macros after synthesis) reached
       detailed routing in a die sized at 40% utilization, where its macros left 3.2 mm² of
       rows for 1.6 mm² of cells. Global routing ended with 470 tracks of overflow, and detailed
       routing went from 27,289 violations to 12,811 in four iterations, then started again at
       26,484, mostly shorts on Metal5 and spacing on Metal3. The run was stopped there to free
       the machine for the queue manager, so exact match has no layout. A fixed die with a
       macro fence, as the memory port needed, is the likely fix, and has not been tried.

       The queue manager (``make pnr-qm``, 90,135 cells and 112 two-port macros of 18.7 mm²)
       stopped at global routing with congestion in a 5 mm by 5 mm die (166,123 overflowing
       edges in an earlier run with 100 macros). Its die is now 7 mm by 7 mm, so that the macros
       fill 42% of their fence. In that die the macro placement left about 378 more wires to
       pass between the macros than their channels hold, and the power grid could not be built,
       because channels of 7 to 8 um left between some macros had no room for the core rails.
       No layout of the queue manager exists.

       The general filter (197,667 cells at the reduced build) was not laid out, because the
       time went to the units above, one layout at a time on three cores. Reassembly was 636,970
       cells at the reduced build before its finish queues were cut (``make
       synth-small-reasm``, not run since), and was not laid out either. At the
       reduced build every wrapper is past 40,000 cells, and further reduction would need
       configurations smaller than any shipped preset.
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
   * - The line scheduler's broken interfaces in the statistics engine
     - The engine counts the drops by reason, admission discards, push-outs, leaks and errors
       of every other unit, and no unit keeps a drop register beside it. The line scheduler's
       ``BROKEN_IFACES`` is an error count with no engine event yet.
   * - The fabric scheduler's own backlogs at 32 ports
     - The queue manager's byte backlogs of this port's VOQs, which the control cells and the
       snapshot read, stay in flip-flops in ``mzp_fabsched``, because both of the queue manager's
       lanes can write them in one cycle. At 32 ports they hold 6,144 bits, past the 4,096-bit
       limit above which arrays go into SRAM macros. The default build's table is 3,072 bits.
   * - Pipelined line scheduler calendar
     - Partly built (line scheduler, "Pipelined calendar"). The lengths store (RAM identifier
       72), the same-pass return of a popped flow with the tag its entry carries (RAM identifier
       73), the removal of the floor rule and a second level-0 bank for the next span are built.
       The four stages of overlapping commands, with their forwarding rules, and the background
       moves are not, and the calendar carries out one command at a time with its link writes
       overlapping the next command. ``linesched_same_bucket`` and ``linesched_span_moves`` test pops on the bucket
       that the last return went into and span openings between back-to-back pops on the built
       calendar. They do not reach the specified stages, whose meeting rules have not been
       built or simulated.
   * - Formal proofs of the units
     - ``make formal`` proves the FIFOs, the skid buffer, the round-robin picker and the
       descriptor free list, most to a bounded depth of 16 to 20 cycles, and chunk ownership
       in a buffer manager channel to 18 cycles, which ends before the first spill completes.
       Each cycle past 16 of that job took two to six times as long as the one before (19
       cycles took 357 s, and a PDR run gave no answer in 10 minutes). The channel's spill and
       fill paths are checked in simulation only (``formal_chan_sim``).
       Queue order in the queue manager and old-or-new route answers are proved to 30 cycles,
       which covers only the first three cycles in which an answer can come after the units'
       RAMs are initialized (queue order to 32 cycles in the regression). A route proof to 33
       cycles passed cycle 30 and gave no answer for cycle 31 in the time it was given. The fabric scheduler's progress bound is proved to 20 cycles,
       shorter than a wait of 8 bursts. The rate allocator's released set is proved for one
       whole pass, but only with 2-bit rate and backlog fields, so its inexact case (a backlog
       sum of 2^24 or more) and a pass that follows another are not proved. Its rates against
       the specification's formula are checked in simulation only (``formal_sim``), because
       that proof needed 51 to more than 150 s per rate at 2 bits. The line scheduler's
       progress bound and reassembly's commit rules have no decided proof
       (``dv/formal/jobs_open.txt``): the line scheduler's bounded run ends before its first
       turn can start, and reassembly's bounded run reported a violation at cycle 14 whose
       inputs, replayed in the simulator, do not reproduce it, and which has not been traced
       to the unit or to the check's environment. Both are checked by properties bound into
       their unit benches, where they hold.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Line scheduler flows back behind the cursor
     - Without the floor rule, a reserved flow that waits out of the calendar for its next length
       can come back with ``F + L * inv_weight`` behind the cursor, when a client far ahead was
       popped meanwhile. It then shares the cursor's bucket, which is served last in, first out,
       with every other such flow, and one of them can be sent again and again ahead of another
       with a lower tag until both reach the cursor, past the jitter bound. Placing such a flow at
       ``max(F, V) + L * inv_weight`` instead was tried and broke ``linesched_catchup``, whose
       flows then lost the service that the aggregate's pops had moved ``V`` past. No test
       reaches the case (two flows out while a light flow far ahead is popped). A floor over the
       flows that wait, as the calendar before had for every flow in flight, would close it.
   * - Line scheduler flow refilled after a flush
     - A reserved flow whose queue is flushed while its entry is in the calendar keeps that
       entry, because a bucket list cannot drop a client in its middle. When packets arrive
       again before it is popped, the activation finds the flow in the calendar and adds
       nothing, so the new head leaves at the old entry's tag, up to (9,216 - 64) times
       ``inv_weight`` later than exact SCFQ would send it, past the jitter bound. The shaper
       charge uses the new head's length from the lengths store. No test measures the delay.
   * - Line scheduler aggregate charge past 2^17 buckets
     - The rule for the bucket width shift bounds one packet times the largest ``inv_weight``.
       The best-effort aggregate is charged at a pop with every byte returned since its last pop,
       up to five maximum packets, so an aggregate with a large ``inv_weight`` can land more
       than 2^17 buckets ahead, read as behind the cursor and be popped again at once, and ``V``
       then jumps past the reserved flows' tags. Choose the shift with 46,080 times the
       aggregate's ``inv_weight`` below 2^(17 + s). The calendar before this one had the same
       limit, and no test reaches it.
   * - Line scheduler weight writes
     - A flow put back by its own pop carries the tag of its packet after next, made with the
       ``inv_weight`` of that time, so a weight written meanwhile applies one packet later than
       the specification's "A parameter write takes effect for the next tag".
   * - Rate exchange under lost cells
     - Each lost control cell delays an echo by a period, and an input that loses the one cell
       that carries a release waits for the next release. An input whose cells are replaced in
       every period that carries a release (its credit returning every other period while the
       releases keep one phase) never takes a release, and keeps the lowest rate that reached it.
       Letting an input take the newest valid set when a later cell names it as released would
       close this, and is not built. No test runs 256 periods without a release, where the rules
       that keep set numbers apart apply.
   * - Model check of the rate exchange
     - The Murphi model checks the exchange's rules as they stood before the deaf inputs, the
       raise at every boundary after which the cells carry a released set, the validity that
       no longer depends on recent reports, the narrower replacement for counted inputs and the
       rule that keeps set numbers apart. It also leaves out the reset of an input (a smaller
       version with it passed 36 million states without finishing) and crossing times that
       vary once no cell is lost, where bursts of cells five periods apart make an input end
       every burst in fallback. Those rules are checked by three reviews by hand and by the
       exchange testbench (``fabsched_deaf``, ``fabsched_deaf_back``, ``fabsched_deaf_flicker``,
       ``fabsched_valid_credit``, ``fabsched_long_hold``, ``fabsched_ack_reset``), not by the
       model.
   * - Rate exchange and the fabric's delay
     - The count at base, the lowering of a deaf input's highest rate, the acknowledgment guard
       after an input's reset and the first release after an output's reset assume that a
       control cell crosses the fabric within 16 periods (4,096 cycles). The block does not
       check the fabric's delay. The restart is safe only if a reset port stays silent for longer
       than that, and initialization gives about 4,100 cycles at the default build and fewer at
       the reduced builds. Starting the first period a fixed 4,352 cycles after the reset would
       close this at every build, and is not built.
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
   * - Descriptor exhaustion in the correctable-error test
     - On an earlier build, seed 4 of ``top_ram_errors_corr`` queued every one of the 4,096
       descriptors of the SMALL build and the queue manager discarded arrivals for its
       descriptor reserve, as its admission rules require. The test's model does not predict
       those discards and read them as copies out of order. Seeds 1, 2 and 4 now pass in both
       simulators, where no arrival is discarded, but only because their timing differs.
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
       scheduler's calendar and reassembly's write queues. The simulator then gives X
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
     - 266,466 cells, 54,362 registers and 211 SRAM macros (``make synth-unit-gfilter``,
       meeting the clock by 0.68 ns), mostly the per-level boundary arrays of both banks.
   * - Verilator wide-word expansion
     - Verilator 5.052 can write zero to the top 32-bit word of a packed vector that it builds
       from slices, when the only bits of that word that are not constant are a few register
       bits beside constant zeros. At 64 rules the packed report vector of each range field of
       the general filter ended in such a word, which held only the valid and uncorrectable bits
       of the last boundary level, so that level's error reports were lost in Verilator. Whether a
       build showed it depended on the data-flow optimizer only by the shape of the code, and the
       reduced-build top had the same zero word. The filter now passes its reports in unpacked
       arrays, every filter bench is built with the optimizer, and ``gfilter_rules64_ecc`` runs
       ``gfilter_ecc`` at 64 rules on seeds 1 to 8. Other packed vectors of the design were not
       searched for the pattern.
   * - Error reports sharing an identifier
     - A general filter memory keeps one report and counts up to 65,535 corrected and 65,535
       uncorrectable reports behind it, so every report reaches the error collector unless one
       memory has more waiting. That takes errors in more than one memory of an identifier in
       most cycles for over 65,535 cycles, and then the collector undercounts. The repeated
       reports carry the memory's newest address, not their own. ``gfilter_ecc_burst`` checks
       440 reports of 11 memories of each range field in 40 back-to-back lookups, and no test
       reaches the limit.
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
       commit later. An error on such a write would drop the earlier packet and commit the
       later one with a beat that was never written. The plan's rule is therefore not built.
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
   * - Remainders in round-robin pickers
     - Several round-robin pickers take the next index as a 32-bit sum modulo the requester
       count (output segmentation's arbiter, the buffer manager's count pipeline, reassembly's
       commit and allocation pickers). Where the count is not a power of two this is a
       remainder of a signal, which synthesis builds as a divider. At output segmentation's
       layout wrapper, synthesis counted about 15% of the gates early in the run at the
       arbiter's three remainders by 3, before optimization. A wrap-around compare would do the
       same work.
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
