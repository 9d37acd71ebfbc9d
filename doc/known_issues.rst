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
       at 5.76 Gb/s and to the fabric at 8.59 Gb/s of the 10 offered. The line output fell from
       7.0 Gb/s when the SCFQ calendar went in, because a reserved-flow or aggregate turn costs a
       calendar pop and a reinsert. The fabric output is limited by one-packet bursts over many
       VOQs.
   * - ``top_full_line_65``
     - The same at 65 bytes: line output 7.1 Gb/s and fabric output 8.7 Gb/s when last measured
       before the SCFQ calendar went in.
   * - ``top_full_line_129``
     - The line output carried 8.6 Gb/s of 10 at 129 bytes over 256 interfaces when last
       measured before the SCFQ calendar went in.
   * - ``top_ram_errors_corr``
     - In Verilator on seed 2, copies of packets from fabric stream 2.3 left out of order in
       several flows (first at cycle 146,976) while one-bit flips went into every RAM, and two
       RAMs missed the count at rest. The cause is not found yet. Seeds 1 and 2 pass in the
       simulator and seed 1 passes in Verilator.
   * - ``top_ram_errors_uncorr``
     - Seed 1: after two-bit flips in the buffer manager's chunk links under held queues, a
       576-byte packet leaves on line interface 9 with data of no packet that was sent, and a
       packet for one VOQ carries the datagram of another, neither marked bad. The link
       response to output segmentation has no error field, so the walk follows a bad
       successor. The interface specification requires the mark. Seed 2 passes.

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
       With aggregates weighted 100 to 10,000 and reserved flows served, a run with that change
       to the bench gave 9.34 cycles per decision. A reserved flow needs a pop and a reinsert per
       packet, and a pop behind a flow in flight waits for its dequeue response. The fix needs
       the length of the packet behind the new head in the dequeue response and an overlapped
       calendar.
   * - 80 MHz at the slow corner, whole block
     - Missed by 0.09 ns by the layout estimate of ``make synth`` (1,664,504 cells), before
       the last changes to the fabric scheduler, output segmentation, the queue manager and
       reassembly. The latest path runs from the queue manager's descriptor macro through its
       decoder into the release register of a dropped packet. Registering that release needs one
       more release in flight in the queue manager's room accounting and keeps the release
       order, which its bench checks. This is the first whole-block run after the units were
       completed.
   * - 80 MHz at the slow corner, unit margins
     - Every unit meets the clock alone at the default build (``make synth-unit-<unit>``), most
       with little to spare: reassembly 0.03 ns, line scheduler 0.04 ns, fabric scheduler
       0.04 ns, statistics 0.07 ns, queue manager 0.09 ns, exact match 0.17 ns, resolution
       0.27 ns, output segmentation 0.32 ns, control 0.40 ns, general filter 0.80 ns. The memory
       port (0.004 ns), route lookup (0.05 ns) and the buffer manager (0.19 ns) were last
       measured before their modules were split and before the RAM maintenance change.
   * - Reassembly size
     - 605,668 cells and 114,298 registers (``make synth-unit-reasm``), against 590,505 and
       103,308 before its rework. Staging and header buffers are in SRAM macros. About 17% of
       its gates are the RAM wrappers' maintenance registers, and about a quarter are flop queues
       that carry 128-byte headers (finish queues) or DRAM beats (write queues), which were
       deepened to reach one cell per cycle.
   * - CI in ten minutes
     - Not met. The default-build tests with full route tables, the classification tests and
       their Verilator builds add about 600 test runs and 36 Verilator builds. The route table
       backdoor writes the nine route RAMs one after another, about 117,000 cycles per
       full-table test.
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
   * - Byte DRR inside an interface
     - The four best-effort queues of an interface take one packet each in turn, not bytes by
       deficit round robin. Quanta between interfaces follow the registers, not the shaper
       rates.
   * - Per-reason drop counters in the statistics engine
     - The engine counts the port taps. Drops by reason, admission discards and push-outs stay
       in 32-bit counters of their units.
   * - Rate-exchange tables in RAM
     - The fabric scheduler's exchange tables (about 24 kbit at 16 ports, 48 at 32) are
       flip-flops, past the 4,096-bit limit above which arrays go into SRAM macros behind the
       wrappers.
   * - Coverage and formal targets
     - ``make coverage`` and ``make formal`` do not exist yet.
   * - Top-level tests of the processor window and reserved flows
     - The window, SCFQ and the shapers are tested in the line scheduler's bench only.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Open review findings
     - The review of the classification, scheduling and control changes found three faults not
       fixed yet (design review, last table): pacing charges packets by bytes rather than by
       fabric slots and ``CAPACITY`` sets nothing aside for control cells, an input counted at
       its base rate can overlap a newly released share when reservations change, and a
       best-effort aggregate sent again without a calendar pop leaves the virtual time behind.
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
   * - Repeated logic and long files
     - Parts of output segmentation's line and processor streams are written twice rather than
       shared. ``mzp_reasm_fab.sv`` (about 700 lines) and ``mzp_linesched.sv`` (about 1,100
       lines with declarations) are past about 600 lines of logic and are to be split.
