Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it, and reviewed a second time later. Each row below is a fault that a
reviewer showed with a concrete case, the fix that was made, and the test or
run that covers it. A row whose covering test does not exist yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - The header path and queue manager were sized for 0.36 packets per
       cycle. With 64-byte packets the line output is fed entirely from the
       fabric at 19.5 Mpps, so the load is 0.49 per cycle, and one monitor or
       multicast copy in 20 packets overran the capacity.
     - Critical
     - Dispatch, filter, merge and the queue manager take one packet per
       cycle, with one enqueue and one dequeue every cycle. Exact match has
       four entry banks and eight lookups in flight.
     - ``top_review_header_rate``: 64-byte packets at 10 Gb/s on the line and
       from the fabric. ``top_class_header_rate``: the same with a monitor
       filter. ``resolve_copyrate``: one copy per cycle from resolution.
   * - The SCFQ finish tag needs the length of a flow's new head packet, which
       no dequeue result carried, so a flow alternating 9,216 and 64-byte
       packets tagged every small packet too late.
     - Critical
     - The queue manager's link word carries the length and chunk count of
       a later packet of the queue, the queue state holds the head's length,
       and scheduler events carry the new head's length.
     - ``linesched_alternating``: a flow alternating 9,216 and 64-byte
       packets, every tag checked against exact SCFQ. At the top level
       ``top_sched_alternating`` holds every departure to exact SCFQ and the
       jitter bound. It passes in the simulator and fails in Verilator, where
       another flow's tag took a 9,216-byte head length (known issues).
       ``top_sched_reserved`` checks 64 reserved flows at the default build.
   * - The processor received the IH as reassembly wrote it, without queue,
       flow or copy flags, so it could not replenish the window of the queue
       that sent a packet, and the queue stalled after one window.
     - Critical
     - The processor stream rebuilds the IH from the descriptor, and the IH
       has credit fields for replenishment.
     - ``top_review_proc_ih`` checks every rebuilt IH and its credit events.
       ``linesched_window`` holds a queue at its window and replenishes it
       at the line scheduler, and ``top_sched_window`` does the same at the
       top level.
   * - The rate allocator shared its rounding remainder as excess when
       reservations exceeded capacity. With C = 32,000 and 128 reservations
       of 251 every rate should be 250, but one VOQ got 377.
     - Critical
     - Past capacity there is no excess and each rate is
       floor(R x C / sum(R)). Otherwise the excess is the exact integer
       C - sum(R). Reciprocals carry at least 40 bits.
     - ``fabsched_alloc251`` (every rate 250) and ``fabsched_alloc``
       against a double-precision computation.
   * - One multiplier and a one-bit-per-cycle divider needed about 300 cycles
       per period at 16 ports and 570 at 32, against 256.
     - Major
     - One product per VOQ per period from a snapshot, a divider that retires
       two bits per cycle, and multipliers sized from the port count.
     - ``fabsched_alloc`` and ``fabsched_alloc32``: a new rate set every
       period, computed in 177 and 193 of the 256 cycles.
   * - A lost or late control cell let an input keep an old high rate while
       another took its new high rate, offering up to 1.83 C to one output.
     - Major
     - Rate sets carry period numbers, inputs echo the set they apply,
       increases wait for the output to release the set, and a set is
       released only after every input whose rate fell has echoed it. The
       second review tightened this rule (below).
     - The rate exchange's Murphi model (``make model``),
       ``fabsched_lost``, and ``top_xchg_rates``, which loses a quarter of
       the control cells each way under traffic.
   * - A reset of one port while the fabric ran lost credits toward an idle
       destination for good, let the fabric count twice the receive FIFO's
       depth, and a half-written AXI burst misaligned later DRAM writes.
     - Critical
     - A link-up output makes the fabric drop the receive credits it held and
       grant transmit credits again. The DRAM controllers are reset with the
       block. Peers resynchronize on the sequence gap.
     - ``top_unicast_reset`` and ``top_reset_activity``.
   * - DRAM write errors counted as completions. A failed spill let a later
       fill read stale pointers and hand chunks out twice, and a failed packet
       write still committed.
     - Critical
     - Write responses are matched through a tag FIFO. A spill keeps its
       pointers until OKAY, retries, then leaks and marks the ring beat bad.
       A failed fill is discarded and leaked. A packet with a failed write is
       dropped at commit.
     - ``bufmgr_errors``, the buffer manager's protocol model (``make
       model``) and ``top_errors_dram``.
   * - An uncorrectable descriptor word lost the length and chunk count
       needed to undo the queue's accounting, leaving a phantom backlog.
     - Major
     - Length and chunk count sit in the separately protected link word, and
       the queue state keeps packet, byte and chunk totals.
     - ``qm_errors`` and ``top_full_qm_errors``, with errors in descriptor
       and link memory under traffic at the default build.
   * - Strict channel alternation by packet put every packet of one interface
       on one channel, so a congested output could take a whole channel while
       admission still saw half the buffer free.
     - Major
     - A packet starts on the channel with more free chunks, and admission
       keeps a reserve per channel.
     - ``bufmgr_congestion`` and ``top_review_channel_balance``.
   * - IPv6 walks to /128 prefixes take 31 dependent accesses, so two cycles
       per step gave one lookup per 7.75 cycles against 6.4.
     - Critical
     - Level k sits in bank k mod 6, walks advance in a fixed rotation at one
       level per cycle, with SECDED off the address loop.
     - ``route_rate`` and ``route_window``, and synthesis of route lookup
       (``make synth-small-route``).
   * - Node banks of 6 x 16K words could not hold 16K IPv4 /32 and 4K IPv6
       /128 host routes.
     - Critical
     - Node banks of 6 x 40K words.
     - ``route_disjoint`` and ``route_clustered``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A 9,216-byte packet to a port that is then reset runs out of credit
       after a few cells. The single fabric stream waited on it, so every
       other destination stopped for at least the reset's initialization.
     - Critical
     - Segmentation leaves the packet at a cell boundary, keeps its position
       per (destination, class) stream and serves other VOQs. The fabric
       scheduler resumes the parked VOQ once its destination has credit.
     - ``oseg_park``.
   * - Packet round robin between interfaces gave a saturated interface of
       64-byte packets one packet per round beside 250 interfaces of
       9,216-byte packets, 36% short of its reservation over 200,000 cycles.
     - Critical
     - The line is shared between eligible interfaces by deficit round robin
       in bytes, with quanta set in proportion to the shaper rates.
     - ``linesched_mixed``.
   * - An input in reset never echoes a rate set, so no set is released and
       other inputs never raise their rates while the output stays
       overloaded.
     - Major
     - Rule in the specification: after four silent periods the output marks
       its rates to that input invalid, which starts the input's fallback,
       and four periods later counts it at its base rate with no backlog and
       releases sets without its echo.
     - The rate exchange's Murphi model (``make model``) and
       ``fabsched_silent``.
   * - With rate sets 1 to 3 and lost cells to one input, a set whose rates
       did not fall was released at once, so another input rose while the
       silent input still applied its old high rate (1.6 C in all).
     - Critical
     - Rule in the specification: for each input, the output tracks the
       highest rate the input may still apply over all sets since its last
       echo, and releases a set only when none of these exceeds that input's
       rate in the set.
     - The rate exchange's Murphi model (``make model``), ``fabsched_lost``,
       and ``fabsched_kept`` and ``fabsched_late``, which check every release
       against a model of these highest rates.
   * - A port reset in mid-packet restarts its sequence at 0. If the peer
       happened to expect 0, no gap was seen and the next packet was spliced
       onto the old one.
     - Major
     - A start of packet at a slot before the open packet's end is a gap: the
       open packet is dropped and the new one starts there.
     - ``reasm_drops``, a restarted stream whose first sequence number
       matches.
   * - A walk whose best match lies above its last node read its result from
       the bank after that node, one full rotation later, so IPv6 fell to one
       lookup per 6.9 cycles with the update slots.
     - Major
     - Results sit in a memory of their own, read after the walk leaves the
       rotation.
     - ``route_deep``.

Review of later changes
-----------------------

Three changes to the plan were reviewed in the same way after they were
made. Route lookup steps in three cycles per level, because the SRAM macros'
access time fills most of a cycle, and holds eighteen walks in its rotation.
The queue manager's link word points two packets behind its descriptor, so
that a dequeue issues from registered state. Output segmentation spends a
fabric credit when a cell opens, plans packets that credit does not cover
speculatively, and parks a packet at a cell boundary when its destination
has no credit.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A window write to one node bank every 18 cycles, with the rotation
       full of IPv6 walks, takes the bank's cycle from the same walk every
       time. The walk never advances, the drain never ends, and resolution
       stops taking packets once 128 are in flight.
     - Major
     - Every sixth slot of the rotation is kept for the window, and window
       accesses to node banks use idle cycles only. A lookup is answered
       within 220 cycles.
     - ``route_window``: writes every 18, 19 and 21 cycles with the rotation
       full of /128 walks, and a drain.
   * - The chapter's throughput bound for /128 walks ignored that a new walk
       enters only at the first bank's phase.
     - Minor
     - The chapter counts whole rotations per walk, and the rate test measures
       in steady state with every walk checked to reach its last level.
     - ``route_rate``
   * - With the line scheduler holding its events, ten arrivals that each
       enter an empty queue and push out another interface's only packet
       make 20 events for a 16-entry event FIFO, and a lost event strands
       a queue.
     - Major
     - The line event FIFO has 32 entries, and each output FIFO accepts a
       slot only while it has room for every entry that the slots and
       push-out drops already in flight can still add.
     - ``qm_heldevents``
   * - The scheduler chapters assumed a queue manager that answers in four
       cycles.
     - Minor
     - The scheduler benches answer dequeues in five cycles, and both
       schedulers keep three dequeues in flight.
     - ``linesched_rate`` and ``fabsched_burst``
   * - Commands of a burst that stay behind a parked VOQ in the fabric
       scheduler's command FIFO stop every other destination for as long as
       the parked destination returns no credit.
     - Critical
     - The fabric scheduler moves the commands of a parked VOQ into a hold
       of four per VOQ and starts the next burst. They go out back to back
       once the VOQ is resumed.
     - ``fabsched_hold`` and ``oseg_schedblock``
   * - A resumed packet and its two followers are planned at once, park
       again, and a command offered meanwhile becomes a third follower
       where there are places for two. Its descriptor and chunks are lost.
     - Critical
     - Already handled: resumed packets and their followers are planned under
       the same limit of two speculative packets, and ``voq_parked`` stays
       high until all of them are planned.
     - ``oseg_schedrepark``
   * - Two packets to one destination park while a third waits for the
       speculative limit on another VOQ. No resume is sent, because the
       waiting command's VOQ is not parked, and the stream stops.
     - Major
     - Already handled: a parked packet leaves the speculative count once its
       cut-short reads have drained.
     - ``oseg_schedspec``
   * - A burst that ends on an error response leaves the last cell of the
       previous packet open until the next fabric command.
     - Major
     - The scheduler closes a burst that ends without ``burst_last``.
     - ``fabsched_close`` and ``oseg_schedclose``
   * - After a park, the rest of the packet was read and dropped, and a
       resume on one returned credit let it park again, so the fabric stream
       spent its reads on data it threw away.
     - Major
     - The chain walk stops at a park, and a speculative packet to a
       destination that has parked reads no more than its credits and four
       beats ahead.
     - ``oseg_park`` and ``oseg_ecc`` (read beats per cell reported)
   * - A control cell that waits for credit to a port in reset holds back
       the control cells to every other port.
     - Major
     - Rule in the specification: each destination's control cell waits on
       its own, and a cell still waiting when the next period's is ready is
       replaced and counted as lost.
     - Not built yet: the rate exchange.

Review of the classification, scheduling and control units
-----------------------------------------------------------

The changes that came with exact match, the general filter, replication, the
complete line scheduler, the rate exchange, the update queue and statistics,
and the reworked reassembly were reviewed in the same way. The reviewer
worked the cases from the specification and ran nothing. The faults below are
open unless a fix is named.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - With pacing on and ``PACE_BURST`` at its reset value of 4 cells, a
       VOQ is refreshed every 128 cycles at 16 ports but its bucket is
       capped at 4 cells after the refresh. A VOQ allocated the whole output
       (0.488 cells per cycle) then sends about 6 packets of 65 bytes per 128
       cycles, a fifth of the line rate.
     - Critical
     - The tokens carried over are capped before the refresh is added, so a
       VOQ always gets its whole rate.
     - ``fabsched_pace_full``: one VOQ at the whole capacity and one at a
       quarter, 65-byte packets, each within its rate and above 99% of it.
       It sent 10% of the rate before the fix.
   * - Pacing charges a packet ``(len + 16) / 64`` cells, but on the fabric a
       packet takes whole 16-byte slots and a closed cell its padding, and
       ``CAPACITY`` sets nothing aside for the control cells. Two inputs at
       half the capacity each with 65-byte packets offer an output 0.637
       cells per cycle against 0.488.
     - Major
     - A packet is charged the 16-byte slots it takes, the rest of a cell
       that already holds a start and the padding of the cell it closes.
       ``CAPACITY`` resets to 32,000 less 256 for the control cells of every
       other port (28,160 at 16 ports).
     - ``fabsched_pace_charge``: 1,500 bursts against a slot-by-slot walk of
       the packing. ``top_sched_fabric_cells`` counts data cells per
       destination against the applied rates at the top level.
   * - An input counted at its base rate after a silence keeps applying that
       base. If software then raises another input's reservation or lowers
       ``CAPACITY`` so that the reservations pass the capacity, the other
       input's new share is released beside the silent input's old base,
       117% of capacity in the worked case.
     - Major
     - The output keeps the highest base that each input may fall back to.
       While an input is counted at base, that base is its rate in every set
       and is taken out of the capacity before the others are allocated.
     - ``fabsched_silent`` (another input's reservations raised past the
       capacity, 32,315 of 32,000 applied before the fix) and the rate
       exchange model with bases that differ between sets.
   * - The best-effort aggregate sent again without a calendar pop leaves the
       virtual time behind. A flow that becomes backlogged meanwhile gets a
       tag that is too small, and a reserved flow in the next bucket leaves
       about 15,000 bytes later than the stated jitter bound allows.
     - Major
     - Before the calendar takes an activation, and when the turn ends, the
       scheduler advances the interface's virtual time to the aggregate's
       tag plus its returned bytes. The aggregate is sent again only after
       a pop in the same turn, and a pop never moves the virtual time back.
       The jitter bound now names the aggregate's dequeues in flight, which
       a new flow's start misses after a pop as well.
     - ``linesched_catchup``: four flows start while the aggregate has
       3,000 to 4,000 bytes uncharged, beside a reserved flow in the next
       bucket. Before the fix their tags fell 168,000 below exact SCFQ
       against 24,000 allowed, and after it they fall at most 16,000 below.
   * - The first-chunk pools of reassembly grew to 20 chunks, but the rest
       check of the top-level tests still allowed 16.
     - Minor
     - The top-level environment takes the pool size from one constant (20).
     - Every top-level traffic test's rest check.

Review of the pipelined line scheduler calendar
-----------------------------------------------

The pipelined calendar, the lengths held ahead and the shaper visits were
specified in the line scheduler's section "Pipelined calendar" before any
RTL was written for them. No reviewer outside the design could be started
for this change, so the designer worked the concrete cases below alone,
against the requirements and that section. This is not an independent
review. The covering tests are in the unit testbench, and those that the
present calendar fails are listed in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - One interface at 10 Gb/s whose clients each sit alone in their
       bucket. A pop that must wait until the previous pop's reinsert is
       placed waits for the flow word, the product and the placement, five
       cycles per decision against 4.1.
     - Major
     - Each calendar entry carries the bucket number of the flow's next
       tag, so a pop learns where its reinsert lands when it reads the
       head, and the next pop may take a later bucket when the reinsert
       lands at or past it.
     - ``linesched_decision_one_if``: 64 flows spread 1,000:1 and the
       weighted aggregate on one interface, 64-byte packets.
   * - A lone flow popped every four cycles against a six-cycle answer is
       popped a third time with two dequeues in flight. Three lengths are
       held, so its next length is not known and its reinsert has no tag.
     - Major
     - The flow leaves the calendar and goes back with ``F + L *
       inv_weight`` when a response or a join event brings the length. At
       most two other clients are popped meanwhile, which the two packets
       of the jitter bound already cover.
     - ``linesched_popped_again``: every tag against exact SCFQ, and at
       least two dequeues of the flow in flight at once.
   * - A pop and the append of a response's ``ahead_len`` meet on one flow
       in one cycle. Two read-modify-writes of the lengths store lose one
       of them, and every later tag of the flow is made from the wrong
       length.
     - Major
     - The store takes one operation per cycle, forwards a word still being
       written, and applies a pop before an append of the same cycle.
     - Tag checks of ``linesched_popped_again`` and
       ``linesched_drain_in_flight``. A bench case that forces the meeting
       is not written yet.
   * - A queue empties with two dequeues of its flow in flight and a packet
       arrives before they answer. The specification did not say whether
       the flow continues from ``F`` or starts again from ``max(F, V)``.
     - Minor
     - An event with ``join_valid`` clear means that the queue manager's
       queue was empty, so the flow starts again from ``max(F, V)``. A join
       event means that it never emptied, so it continues from ``F``.
     - ``linesched_drain_in_flight``: every tag against exact SCFQ, and the
       queue empty with two dequeues in flight at least 20 times.
   * - The 63 light flows sit in the second half of level 0, 31 spans
       ahead, when the idle heavy flow becomes backlogged five spans ahead.
       Its span lies between the two halves, so with the halves alone it
       would be served after all 63.
     - Major
     - The earliest occupied span is served next. When its moves are
       late, the pop takes the earliest client of its level-1 bucket in
       list order, and the jitter bound widens to one span for those pops.
     - ``linesched_light63`` covers the flows without the heavy flow's
       activation. The case with the activation is not written yet.
   * - A flushed queue leaves its flow in the calendar with no lengths, and
       a reinsert of it would need a length that does not exist.
     - Minor
     - A pop of a flow whose count is zero sends no dequeue and drops the
       flow.
     - ``linesched_flush``.
   * - A rate written to the shaper table between two visits applies to the
       cycles since the earlier one, up to one refresh round at the new
       rate.
     - Minor
     - Stated in the specification.
     - None.
   * - Tags wrap past 2^40 and span numbers past 2^12 while clients are in
       both halves of level 0.
     - Minor
     - Tags, bucket numbers and span numbers are compared modulo their
       width, with every client within 2^17 buckets of the cursor.
     - ``linesched_tag_wrap``: four flows whose tags wrap more than 20
       times, every tag and departure checked. Span wrap needs the new
       calendar.

Review of the line scheduler, reassembly header and output-reset changes
------------------------------------------------------------------------

The architecture's changes to the line scheduler, the reassembly header path and
the rate exchange after an output's reset were reviewed before their design by a
reviewer who had no part in them. The rows below carry that review's findings.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A reset output counted every input that it had not heard from at the
       link rate until that input echoed, so with one port of the switch
       powered off it gave every VOQ toward it rate 0 for as long as that
       port stayed off.
     - Critical
     - After its reset an output's cells say that it has released nothing,
       an input that receives one or hears nothing for 16 periods applies
       zero, and the output releases its first set once every input has
       echoed zero or 16 periods after its reset.
     - ``make model-rate_exchange`` with the output's reset at any time.
       ``fabsched_restart_silent``, ``fabsched_restart_echo`` and
       ``fabsched_zero16`` in the unit bench. ``top_xchg_output_reset`` at
       the top level, which passes.
   * - A reset output bounded an unechoed input by the share that it computed
       from new reports, while the input still applied its older, higher base.
       Bases of 0.5 and 0.5 before the reset, a new reservation of 1.0 from a
       third input and a lost cell left the applied sum at 1.25 of capacity.
     - Major
     - Covered by the restart from zero of the row above: no base or set from
       before the reset survives it.
     - The same model run and tests, with the control cell to one input lost
       after the reset in ``top_xchg_output_reset``.
   * - Span moves ran only when the lowest level was empty. 63 equal light
       flows reinserted 31 upper buckets ahead emptied the lowest level every
       round and stalled pops for 63 moves.
     - Major
     - The calendar takes one command per cycle, the lowest level covers the
       current and the next occupied span, and a pop takes the next span's
       earliest client when its moves are late.
     - ``linesched_light63``, which fails at 10.58 cycles per decision
       against 4.1 because the pipelined calendar is not built (known-issues
       list).
   * - Lengths ahead were kept for reserved flows only, so one interface of
       64-byte best-effort packets in one queue would wait for every dequeue
       answer.
     - Major
     - The aggregate is charged after it sends, from the lengths that its
       dequeues return, and may have several dequeues in flight.
     - ``linesched_be_one_queue``: one decision per 2.78 cycles.
   * - With the context freed at the end of a packet, a write error on the
       last beat of packet A1 was charged to the context's next packet A2,
       which dropped A2 and committed A1 with bytes never written.
     - Major
     - Every write carries the tag of its packet, and the error is charged by
       that tag. The plan's charge by the channels' write counts in the commit
       record cannot name the packet, because the writes of several contexts'
       open packets interleave on a channel (known-issues list).
     - ``reasm_wrerr_next``: the last data write or beat 0 of a line or fabric
       packet fails after its context has started the next packet.
   * - The memory table had no room for the lengths held ahead or for the
       reassembly header slots.
     - Minor
     - The queue manager keeps the third packet's length in its queue-state
       words. Reassembly's header slots are the 64 records of its commit
       queue RAM, which a finished packet reaches without waiting for its
       writes.
     - ``make synth-unit-qm``: 92,594 cells and 13,247 registers.
       ``make synth-unit-reasm``: 480,071 cells and 76,126 registers, and the
       reassembly size is listed as a missed target.

Independent review of the pipelined calendar
--------------------------------------------

The line scheduler's section "Pipelined calendar" was then reviewed by one
reviewer who had no part in its design. The reviewer read the requirements,
that section with the rest of the line scheduler's chapter, and the queue
manager's rules for events, dequeue responses and lengths held ahead, and read
no RTL or testbench. Every case was worked by hand and nothing was run. The
faults below are open, each fix is a proposal, and no covering test has been
written or run yet.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - Bucket b holds X, Y and Z, and X's next tag falls in b again. Pops of
       b at cycles 0 and 2 take X and Y. X's reinsert enters at cycle 3 and,
       by the third rule of "Commands and stages", becomes the head with Z
       behind it. A pop at cycle 4 takes the second pop's link, Z, by the
       first rule, and its head write
       at cycle 7 leaves X linked nowhere, so X's queue is never served again.
       Two inserts into b at cycles 1 and 2 behind one pop both take the
       pop's link by the third rule, and the first of them is lost the same
       way.
     - Critical
     - A pop takes as its client, and an insert as its next, the head that
       the last earlier command on its bucket leaves, which is the client of
       an insert in flight before the link of a pop in flight. An assertion
       checks that every client is linked in exactly one bucket.
     - ``linesched_same_bucket_reinsert`` (not yet run): three flows and the
       aggregate reinserted into the bucket they left, 64-byte packets,
       every queue drained and every tag checked.
   * - Bucket b holds only X. A pop at cycle 2 still sees b occupied, because
       the pop at cycle 0 learns that X was the last only in C3, and it takes
       X's link, which is the end of the list. The section gives no outcome
       for a pop without a client, and with one client per bucket every pop
       two cycles after another is such a pop.
     - Major
     - A client count beside each bucket head tells a pop in C2 whether it
       empties its bucket, and the next pop's C0 takes that by forwarding.
       The outcome of a pop without a client is stated.
     - ``linesched_single_client_buckets`` (not yet run): 32 flows one per
       bucket, 64-byte packets, every tag checked and the cycles per
       decision reported.
   * - A reserved flow R with ``inv_weight`` 50 and the aggregate with 100
       share a 10 Gb/s interface of 64-byte packets at a bucket width shift
       of 10, so every pop takes a later bucket. The aggregate's next bucket
       is never known, and R's reinsert is placed with its next bucket
       unknown whenever R is popped with a dequeue in flight. The next pop
       after such an entry waits for the product, five
       cycles or more after the pop, in two decisions of three. That gives
       at least 4.3 cycles per decision, and 5.7 with the multiplier
       registered on both sides, against 4.1.
     - Major
     - The product of a flow's next length and its ``inv_weight`` is formed
       when the length is appended, and the aggregate's charge is kept as a
       running product of its returned bytes, so every entry's next bucket
       is known by C3. The budget counts latency as well as command slots.
     - ``linesched_decision_two_clients`` (not yet run): the case above, at
       most 4.1 cycles per decision, every tag checked.
   * - 100 light reserved flows with ``inv_weight`` 8,192 take 90% of a
       10 Gb/s interface of 64-byte packets beside best-effort traffic, at a
       bucket width shift of 4, which the rule allows for 64-byte packets.
       Every packet finds its queue empty and costs an advance, an
       activation, two moves from level 2 and a pop. Five commands per
       decision and two per best-effort decision need 4.7 cycles per
       decision, so the line idles about 13% of the time until every flow
       holds about one queued packet, a wait that the jitter bound allows.
     - Minor
     - The activation computes ``max(F, V)`` with ``V`` forwarded, without a
       command of its own, and moves get a head access of their own, for
       example level-0 heads in a RAM of their own. The stage table lists
       what a move and an advance do, and where an activation reads its
       ``F`` before C0.
     - ``linesched_decision_light_activations`` (not yet run): the case
       above with every tag and departure checked, and a burst of one packet
       from each of 1,000 idle flows at one decision per 4.1 cycles.
   * - A light flow is reinserted far ahead, then its queue is flushed by a
       bad link word and refilled at once. The event with ``nonempty`` set
       activates the flow while its old entry is still linked. A second
       insert rewrites its one link and joins two bucket lists, and skipping
       the insert leaves the new packet at the stale tag, up to 9,152 times
       its ``inv_weight`` late.
     - Critical
     - The flow word carries an in-calendar bit. An activation of a linked
       flow only appends its length and marks the entry, whose pop then
       sends the new head. The lateness that remains after a flush is
       stated in the jitter bound.
     - ``linesched_flush`` (not yet run with this case): a flow flushed with
       its reinsert far ahead and refilled within 20 cycles, an assertion
       that no flow is linked twice, every tag and departure checked.
   * - The current span is 5.60 (region 5, span 60), and the other half takes
       span 6.2 from level 2, which puts a client of span 6.62 in level-1
       bucket 62. A reinsert into span 5.62 lies between the halves and
       goes to the same level-1 bucket, and both leave as span 5.62, the
       first 4,096 buckets early. Likewise an insert into span 6.1 while the
       other half holds 8.3 goes to level-1 bucket 1, behind the cursor.
     - Major
     - Level 1 takes only spans of the current region. A second level-1 bank
       holds the next region for background moves, as level 0 has two
       halves.
     - ``linesched_region_cross`` (not yet run): flows whose tags move 2 and
       66 spans a packet, so that tags cross regions during moves, every tag
       and departure checked.
   * - A span is served from its level-1 bucket while its moves are late. A
       move takes the head X at cycle 0, and a pop of the same bucket at
       cycle 1 reads the head before the move writes it, because the rules
       cover two pops but not a move and a pop. X is then both linked in
       level 0 and reinserted, and two bucket lists join.
     - Critical
     - A move counts as a pop of its source bucket and an insert into its
       destination for every meeting rule.
     - ``linesched_late_span_moves`` (not yet run): a span of 40 clients
       served after a span of one, an assertion that no client is linked
       twice, every queue drained.
   * - At a bucket width shift of 10 the rule allows an aggregate
       ``inv_weight`` of 10,000 with 9,216-byte packets. Charged two returned
       packets at one pop, the aggregate moves 180,000 buckets, which modulo
       2^18 reads as behind the cursor. It is popped again at once and sets
       ``V`` 180,000 buckets past every reserved flow, and the same holds
       for the present calendar.
     - Major
     - The bucket width rule also covers the aggregate's largest charge,
       46,080 bytes times its ``inv_weight``. Otherwise the charge per pop
       is capped at one maximum packet and the rest carried.
     - ``linesched_aggregate_charge`` (not yet run): the case above beside
       two reserved flows, each flow's share and every tag checked.
   * - A two-bit error hits the lengths word of a flow with six packets
       queued, and the section gives no outcome. Used, the word gives wrong
       tags and shaper charges. Cleared, the flow leaves the calendar and no
       event brings it back, because its queue never empties and every later
       arrival leaves four or more packets.
     - Major
     - The lengths store gets its own ``ram_err`` entry, and an uncorrectable
       word marks the flow's interface broken, as one in the flow state
       does.
     - ``linesched_broken`` (not yet run with this case): the error in a
       backlogged flow of one busy interface, which must be marked broken
       while the others drain.
   * - Two heavy flows leave for their next lengths, with their joins not yet
       taken, while a light flow 3,000 buckets ahead is popped and moves the
       cursor and ``V`` there. Both come back behind the cursor into its
       bucket, which is last in, first out. The one on top is reinserted on
       top while its tag lags and sends about 4,800 packets ahead of the
       other's lower tags.
     - Major
     - A flow that goes back with a tag below ``V`` is placed like an
       activation, at ``max(F, V) + L * inv_weight``. Otherwise the floor
       rule stays for flows that are out with a packet queued.
     - ``linesched_behind_cursor`` (not yet run): the case above with the
       stand-in's joins held back, every tag and departure checked.
   * - A flow with four packets behind its head gets a response with ``err``
       for a bad head descriptor after its reinsert. The section "Queue
       state" retires the flow, which can only mark its linked entry, and
       the four packets are never sent, because no event will come for that
       queue.
     - Major
     - "Queue state" says that such a response changes only the lengths and
       the shaper's give-back, and that only a pop that finds the count zero
       drops a flow.
     - ``linesched_broken`` (not yet run with this case): a bad head
       descriptor in a reserved flow, whose other packets must leave in tag
       order.
   * - A flow holding one packet is popped a cycle after a second packet
       arrived, before the join is taken. It leaves with a packet queued and
       no dequeue of its own accepted, which the section says cannot happen,
       and it stays out for as long as the join waits in the event FIFO.
     - Minor
     - The section names both cases and says that a dequeue waiting for the
       port counts toward the interface's three in flight, which bounds the
       other pops to two.
     - ``linesched_drain_in_flight`` (not yet run with this case): arrivals
       one to three cycles before a pop, every tag and departure checked.
   * - A flow's ``inv_weight`` is lowered from 1,000,000 to 100 between its
       placement and its pop at a bucket width shift of 17. Its next bucket
       was computed with the old weight and its reinsert with the new, so a
       later pop passes the reinsert by up to 11,400 buckets, or the flow
       waits in a bucket 11,400 past its tag. A barrier does not end this
       mix of old and new words.
     - Minor
     - The reinsert uses the weight that its next bucket was computed with,
       and "Requests that meet" says so. A barrier is answered once every
       command in the four stages has finished.
     - ``linesched_weight_write`` (not yet run): a backlogged flow's weight
       rewritten every few hundred cycles beside three others, every tag and
       departure checked.

Review of the held rate set
---------------------------

The rate exchange was changed so that an output holds one rate set and sends
it in every period until it is released, because a new set every period let
drifting backlogs stop every release. One reviewer who had no part in the
change read the requirements and the changed sections of the interface
specification and of the fabric scheduler's chapter, read no RTL, and worked
each case by hand with two or three inputs and a capacity of 100. The rows
give the findings and what was done with them.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - Oversubscribed reservations, so that each base equals its rate. An
       input takes the base of a held set that is never released, another
       keeps the base of the released set, and both fall back when their
       cells are lost, applying 110 against a capacity of 100.
     - Major
     - A valid cell only lowers an input's base, and the input takes a set's
       base only with its release, as it takes its rates.
     - ``fabsched_fallback_oversub``, and the Murphi model of the exchange,
       whose input takes the base with the release.
   * - The text did not say which set an input echoes. Read as the set it
       took, a held set that lowers any rate is never echoed, so it is never
       released, and a backlogged input stays at rate 0.
     - Major
     - An input echoes the newest set that reached it with valid rates,
       whether it took it or not.
     - ``fabsched_drift``, ``fabsched_drawn``, ``top_xchg_drift`` and
       ``top_xchg_drawn``.
   * - An input raises its reservation in a report that is lost, and its
       later reports are lost too. It falls back to a base made from the new
       reservation, while the output counts it at base with the old one and
       gives the difference to another input (120 against 100). The rules
       allowed this before the change as well.
     - Major
     - Each cell names the period of the receiver's report that its rate
       was computed from, and an input takes its base with reservations
       that such a number has acknowledged.
     - ``fabsched_lost_raise``, ``fabsched_ack``, ``top_xchg_lost_raise``,
       and the Murphi model of the exchange, whose inputs change their
       reservations.
   * - Cells that take about 400 cycles to cross, sent late in the
       receiver's period, bring every echo after the held set has been
       replaced, so nothing is released.
     - Minor
     - A held set is no longer replaced for its age, so it is released once
       its echoes come back, however long they take.
     - ``fabsched_drift_slow`` and ``top_xchg_slow``, with cells crossing in
       800 to 1,200 cycles.
   * - Oversubscribed reservations are swapped between two inputs, then
       both fall silent and are counted at their highest bases, so the next
       set sums to 120 against 100. The rules allowed this before the change
       as well.
     - Minor
     - Only a released set raises the highest rate and base.
     - ``fabsched_swap_silent`` and ``top_xchg_swap``.
   * - After 252 periods without a release, a new set would be first sent
       under the number of the newest released set, so inputs would take it
       unreleased.
     - Minor
     - A new set whose number would equal the newest released one waits one
       more period.
     - The exchange bench's model checks every replacement against the
       rules. No test runs 256 periods without a release.

Review of the rate exchange without an age limit
------------------------------------------------

The held set's age limit was removed, the highest rates and bases are now
raised only by released sets, and inputs take their bases from acknowledged
reservations. Three reviewers who had no part in the change read the
requirements and the changed rate exchange section of the interface
specification, one after the other, read no RTL, testbench or model, and
worked each case by hand at the default build's capacity of 28,160 or a
capacity of 100. Each read the text as mended after the one before. The
rows give the findings and what was done with them.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - Every cell from the output to input X is lost while its reports still
       arrive. X falls back and reports without an echo, so nothing lowers
       its highest rate, and a set that lowers its rate is never released.
       One port's failed receive side stalls every output it reports to.
     - Major
     - A report without an echo that arrives more than 34 periods after the
       last release that X could take makes X deaf: its highest rate falls
       to its highest base and it is counted at base, with valid rates,
       until it echoes again.
     - ``fabsched_deaf``, in which one input hears nothing while its rate falls in every set.
   * - Crossings vary within 10 periods with no cell lost, and two inputs'
       reports arrive in bunches, so at every boundary one of them has been
       silent for four periods. Every held set is first sent while one of
       them is invalid, and is replaced when it reports again, so none is
       released.
     - Major
     - A set is valid to every synced input that it does not count at base,
       and its cells carry ``rates_valid`` while the input reports. The
       release bounds are stated for cells that arrive less than four
       periods apart.
     - ``fabsched_kept``, whose inputs pause, and ``fabsched_kept_lag`` with crossings of 300 to 700 cycles.
   * - After a hold of 254 periods, a new set takes the number of the old
       one, and an echo of the old set is credited to the new one, which is
       released while an input can still take the old rate (33,522 against
       28,160).
     - Major
     - A ready set is dropped when its number equals that of a set held for
       128 periods or more and last sent in the last 40 periods.
     - ``fabsched_long_hold``.
   * - Counted bases above a lowered ``CAPACITY`` leave a negative rest,
       which the formulas turn into a rate of 60,640 or a division of zero by
       zero.
     - Minor
     - The counted bases leave zero for the others, and an assertion checks
       that no rate of an input that a set does not count exceeds ``C``.
     - The assertion runs in every exchange test.
   * - The restart needs a reset port to stay silent for longer than a
       16-period crossing, and the reduced builds initialize in fewer than
       4,096 cycles.
     - Minor
     - Not built. Starting the first period a fixed 4,352 cycles after the
       reset would close it. Listed as a known issue.
     - None.
   * - An input whose cells in every period that carries a release are
       replaced for lack of credit never takes a release, and keeps the
       lowest rate that reached it.
     - Minor
     - Not built. An input could take the newest valid set when a later cell
       names it as released. Listed as a known issue.
     - None.
   * - A release at the boundary whose snapshot first counts an input at
       base raised that input's highest base, read as valid at the set's
       first send, after the new set had read the old one, and a later set
       summed to 33,792 against 28,160.
     - Minor
     - A released set raises the highest rate and base of an input only at
       a boundary after which its cells carry ``rates_valid`` to it.
     - ``fabsched_valid_credit``, whose cells wait for credit.
   * - A report arrives after a boundary but before the period's cell to its
       input leaves after a wait for credit, so the cell carries
       ``rates_valid`` and a release for which the input's highest rate was
       not raised (140 against 100).
     - Critical
     - ``rates_valid`` is decided once per period at its boundary, for every
       cell of the period.
     - ``fabsched_valid_credit``.
   * - A deaf input whose rate in the held set is below its highest base,
       after an oversubscription or a lowered reservation, keeps every set
       from being released, because lowering its highest rate to its highest
       base is not enough.
     - Major
     - A deaf input is counted at base (see the first row).
     - ``fabsched_deaf``.
   * - A reset input whose first eight reports are lost lets the output
       compute sets from its last report before the reset for 24 more
       periods, and such a set's cells reach it after its 100th boundary and
       acknowledge a reservation written after the reset (37,546 against
       28,160).
     - Major
     - The guard after an input's reset is 124 boundaries, which covers the
       24 periods before the count at base.
     - ``fabsched_ack_reset``.
   * - A deaf input is counted at base 37 periods after its last release,
       not 36, when that release's cell took the whole crossing.
     - Minor
     - The bound is restated after the third review (below).
     - None.
   * - The first check that no rate of a set exceeds ``C`` fires on a counted
       base above a lowered ``CAPACITY``, which the text allows.
     - Minor
     - The assertion leaves out the inputs that the set counts at base.
     - The assertion runs in every exchange test.
   * - An input turns deaf while a held set waits for it. The held set is
       released at the next boundary and carried to it with valid rates, so
       its highest rate rises, and the set that counts it at base then sets
       that rate back to its base. The input took the first release and
       applies it beside the others' new rates (37,546 against 28,160).
     - Critical
     - While an input is deaf, its cells carry ``rates_valid`` only with a
       set that counts it at base.
     - ``fabsched_deaf_back``.
   * - An input that hears one cell in eight turns deaf and back every few
       periods, and each change of the counted inputs replaced the held set,
       so no set was released again.
     - Major
     - A ready set replaces the held set for the counted inputs only when it
       counts at base an input that the held set does not.
     - ``fabsched_deaf_flicker``.
   * - The text gave a counted input's base in a set as the lower of its rate
       and its reservation, so after it lowered its reservation a release set
       its highest rate below the base it still applied (110 against 100).
     - Major
     - A counted input enters the allocation with its highest base in place
       of its reservation, so its rate and its base in the set are both that
       highest base.
     - The exchange bench's model checks every set against the rules.
   * - The bound of 37 periods before a deaf input is counted fails when its
       reports cross in 0.2 periods and then in 16.
     - Minor
     - The text gives 38 periods when the reports arrive less than four
       periods apart and 51 otherwise.
     - None.
