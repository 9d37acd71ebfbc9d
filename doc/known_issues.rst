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
   * - None
     - Every registered test passed in the last full run of ``make test``.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason
   * - 80 MHz at the slow corner, reassembly
     - Misses by 1.88 ns (``make synth-unit-reasm``). The fabric context's state word is read
       from a two-port macro, decoded, updated and written back in one cycle, and the macro's
       output arrives about 5.4 ns after the edge. Moving the read to a registered output needs
       one more stage in the fabric pipeline with forwarding of the two previous writes. The paths
       from its RAMs to the unit's outputs and to the shadow RAM's address were fixed first.
   * - 80 MHz at the slow corner, whole block
     - Not measured after the last changes. An earlier ``make synth`` missed by 1.57 ns, on a
       reassembly path since fixed. Every other unit meets the clock alone at the default build
       (``make synth-unit-<unit>``), with little to spare: memory port 0.004 ns, route lookup
       0.05 ns, line scheduler 0.06 ns, queue manager 0.08 ns, fabric scheduler 0.12 ns, buffer
       manager 0.19 ns, output segmentation 0.23 ns. Resolution and the control block were last
       measured before the final changes to other units, at 0.92 ns and 1.19 ns.
   * - CI in ten minutes
     - The last two runs of ``.ci/run`` on 8 cores took 15.4 and 18.1 minutes: lint, 381 test runs, elaboration
       of eight builds and 25 mutants.
   * - Layout of every unit (``make pnr``)
     - Only resolution was laid out after the last constraint changes, with no violation. Route
       lookup, the queue manager and the control block were not run again. The queue manager's
       die was sized for 82 macros and its reduced build now has 100.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Exact match
     - Not built. Resolution's merge has the slot for its result.
   * - General filter
     - Not built. Resolution's merge has the slot for its result. The header-rate test
       (``top_review_header_rate``) runs without the monitor filter that its review finding names.
   * - Multicast and monitor copies
     - Not built. Every packet has one copy.
   * - SCFQ over reserved flows, the calendar and the interface shapers
     - Not built. The line scheduler serves best-effort queues by deficit round robin between
       interfaces. The reserved-flow and shaper accuracy targets are not measured.
   * - Processor window
     - Not built. The processor port serves its queues round robin.
   * - Rate allocator and rate exchange
     - Not built. The rules that bind them are in the specification (Fabric flow control, Rate
       exchange), including the second review's cases on a silent input, on the release of rate
       sets and on control cells that wait for credit. The fabric-rate accuracy target is not
       measured.
   * - Table-update sequencer and statistics
     - Not built. Tables are written through the indirect window.
   * - Coverage and formal targets
     - ``make coverage`` and ``make formal`` do not exist yet. They join CI once every unit runs at
       the top level.
   * - Mutants of exact match and the general filter
     - Their share (five of the thirty) is drawn when the units land.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Route lookup holds more than eight walks
     - The requirements name eight walks in flight. Each step takes three cycles because of the
       macros' access time, so the rotation holds up to fifteen walks and 24 lookups are in flight
       to reach one IPv6 lookup per 6.0 cycles.
   * - Processor packet cut within its first 32 bytes
     - It never reaches its context, is discarded after ``TIMEOUT`` idle cycles and is not
       counted as a drop.
   * - Resolution's tags under slow lookups
     - Route lookup answers within 220 cycles. At 0.49 packets per cycle that keeps about 108 of
       resolution's 128 tags live, which leaves little margin. It is not measured at the top level.
   * - Fabric output with 16 credits per destination
     - A top-level run with the fabric model's 16 credits per destination carried 0.171 of
       0.244 packets per cycle offered at 64 bytes. It was measured before credits were moved to
       the opening of a cell and has not been measured since. The header-rate test grants 32.
   * - Parking under low credit
     - A parked packet's data in flight is dropped and read again after the resume, about two to
       four beats per cell sent (``oseg_park``, ``oseg_parkdram``).
   * - Control cells and speculative packets
     - A control cell takes only a credit that no planned cell needs, so under long packets to
       one destination it waits until the speculative packets have drained. This needs a decision
       when the rate exchange is designed.
   * - Error mark of a parked beat
     - The rule for the beat in which a packet parks is in the specification but no test
       covers it.
   * - Full route tables at the top level
     - The top-level line-rate tests write small route tables through the window, and no test
       loads full tables through a backdoor into the RAM wrappers. Full tables are tested in the
       route lookup bench (``route_disjoint``, ``route_clustered``, ``route_rate``).
   * - Queue manager errors at the top level
     - Errors in descriptor and link memory are tested in the queue manager's bench only. The
       top-level test under traffic is not written.
   * - Tests of the other builds in Verilator
     - The top-level tests of the default, 16-interface, 4-port and 32-port builds and the
       control block's top-level tests run in the simulator only, because each is a Verilator build
       of the whole design of its own.
   * - Mutant proofs
     - The equivalence proofs of the mutants hold at the default build only, and the Yosys
       miter starts registers without a reset from zero in both copies. Two mutants are waived
       (M16 and M26, reasons in the table).
   * - Repeated logic and long files
     - The time-out scans of reassembly's line and fabric contexts, and parts of output
       segmentation's line and processor streams, are written twice rather than shared. Two
       files are past about 600 lines of logic and are to be split: ``mzp_reasm_fab.sv`` (884)
       and ``mzp_reasm_line.sv`` (770).
