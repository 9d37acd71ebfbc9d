Monzonite-PP interface specification
====================================

Monzonite-PP is the port packet processor of one port of an onboard cell
switch. Packets arrive from the beam modems on the line interface, from the
other switch ports as fabric cells, and from the application processor. Every
packet is written whole into a chunked buffer in external DRAM while its first
128 bytes are classified. Only descriptors are queued and scheduled, and output
segmentation reads each packet back from DRAM when its descriptor is served.

This document specifies what you see at the ports and in the registers. It is
written so that you can build a reference model from it alone. The unit-level
interfaces at the end are for designers of the units.

Clock, reset and initialization
-------------------------------

Every port is synchronous to ``clk`` (80 MHz). ``rst_n`` is active low and
asynchronous. It is deasserted inside the block through a synchronizer, so the
block leaves reset two cycles after ``rst_n`` rises. The external DRAM
controllers must be reset with ``rst_n``.

After reset the block initializes. Every on-chip RAM is written with a valid
zero word. The macros of one RAM are written in parallel, so this takes about
as many cycles as the deepest macro has words (about 4,100 cycles at the
default build). While the block is in reset or initializing:

* every input port holds its ready low (``line_rx_tready``, ``proc_rx_tready``),
* no fabric receive credit is returned and ``fab_link_up`` is low,
* the DRAM masters issue nothing,
* the AXI4-Lite port answers every access, from the first cycle after reset.
  Register reads and writes complete normally. A table access through the
  indirect window waits until initialization is done.

``STATUS.INIT_DONE`` rises when initialization ends, and so does
``fab_link_up``. The interrupt status bit ``INIT_DONE`` is set at the same time.

A reset in mid-traffic abandons every packet in flight in the block. Packets
that had not left the block are lost, and a packet that was leaving on the line
or processor port is cut without its last beat. The other ports of the switch
keep running across a reset of this one (see `Fabric flow control`_).

Ports
-----

Line receive (AXI4-Stream slave, from the modems)

=====================  =====  ======================================================
Signal                 Width  Meaning
=====================  =====  ======================================================
``line_rx_tvalid``     1      Beat valid
``line_rx_tready``     1      Beat accepted when both are high
``line_rx_tdata``      256    Packet bytes, byte k of the beat in bits [8k+7:8k]
``line_rx_tkeep``      32     Valid bytes, contiguous from byte 0, all ones except on the last beat
``line_rx_tlast``      1      Last beat of the packet
``line_rx_tid``        8      Interface (0 to 255)
``line_rx_tuser``      1      Abort: the packet is dropped
=====================  =====  ======================================================

Beats of different interfaces may be interleaved beat by beat. The beats of
one interface arrive in order. A packet is a raw IPv4 or IPv6 datagram, with
no link-layer header.

Line transmit (AXI4-Stream master, to the modems): ``line_tx_*`` with the
same signals. ``line_tx_tid`` is the output interface. The block never
interleaves packets on this port, so every packet leaves as consecutive beats.
``line_tx_tuser`` is set on the last beat of a packet whose data suffered a DRAM
read error or an uncorrectable memory error; the receiver must discard it.

Processor receive and transmit (AXI4-Stream, 64 bits): ``proc_rx_*`` (slave)
and ``proc_tx_*`` (master) with ``tvalid``, ``tready``, ``tdata`` (64),
``tkeep`` (8), ``tlast`` and ``tuser``, and no ``tid``. Every packet in both
directions begins with a 16-byte internal header (IH) and is followed by the
IPv4 or IPv6 datagram.

Fabric receive (cells from the switch)

=====================  =====  ======================================================
Signal                 Width  Meaning
=====================  =====  ======================================================
``fab_rx_valid``       1      Cell valid (no ready; flow control is by credits)
``fab_rx_hdr``         64     Cell sideband header
``fab_rx_data``        512    Cell payload, byte k in bits [8k+7:8k]
``fab_rx_credit``      1      One receive credit returned to the fabric per cycle high
=====================  =====  ======================================================

Fabric transmit (cells to the switch)

=========================  =====  ==================================================
Signal                     Width  Meaning
=========================  =====  ==================================================
``fab_tx_valid``           1      Cell valid
``fab_tx_hdr``             64     Cell sideband header
``fab_tx_data``            512    Cell payload
``fab_tx_credit_valid``    1      One transmit credit returned by the fabric
``fab_tx_credit_dst``      5      Destination port the credit belongs to
``fab_link_up``            1      Low during reset and initialization
=========================  =====  ==================================================

DRAM channels 0 and 1 (AXI4 masters, 512-bit data): ``mem0_*`` and ``mem1_*``
with the AXI4 signals ``awid`` (5), ``awaddr`` (32), ``awlen``, ``awsize``,
``awburst``, ``awvalid``, ``awready``, ``wdata`` (512), ``wstrb`` (64),
``wlast``, ``wvalid``, ``wready``, ``bid``, ``bresp``, ``bvalid``, ``bready``,
``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``, ``arvalid``,
``arready``, ``rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid`` and
``rready``. Bursts are INCR with a size of 64 bytes and never cross a 256-byte
chunk. Writes use AWID 0 on both channels. Reads use up to 32 IDs per channel,
and the DRAM controller may return different IDs out of order. A response of
SLVERR or DECERR is an error (see `Error handling`_).

Control (AXI4-Lite slave, 32 bits): ``csr_awaddr`` (16), ``csr_awvalid``,
``csr_awready``, ``csr_wdata``, ``csr_wstrb``, ``csr_wvalid``, ``csr_wready``,
``csr_bresp``, ``csr_bvalid``, ``csr_bready``, ``csr_araddr`` (16),
``csr_arvalid``, ``csr_arready``, ``csr_rdata``, ``csr_rresp``, ``csr_rvalid``,
``csr_rready``. An access to an address that no register decodes completes with
SLVERR. ``irq`` is a level interrupt, high while any enabled interrupt status
bit is set.

Packet formats
--------------

Internal header
~~~~~~~~~~~~~~~

Every buffered packet starts with a 16-byte internal header. Byte k of the IH
holds bits [8k+7:8k] of the 128-bit word below.

=========  =====  ==================  ==================================================
Bits       Width  Field               Meaning
=========  =====  ==================  ==================================================
13:0       14     ``len``             Datagram length in bytes, without the IH
15:14      2      ``src``             0 line, 1 fabric, 2 processor
17:16      2      ``cmd``             0 classify as ingress, 1 classify as egress, 2 enqueue directly, 3 credit only
22:18      5      ``in_port``         Fabric source port (fabric packets)
30:23      8      ``in_if``           Line input interface
35:31      5      ``out_port``        Fabric output port
43:36      8      ``out_if``          Line output interface
46:44      3      ``cls``             Class
58:47      12     ``flow_hash``       Flow hash
72:59      14     ``flow_id``         Flow identifier of an exact match
88:73      16     ``qid``             Queue: kind in bits 88:87, index in bits 86:73
112:89     24     ``timestamp``       Arrival cycle count, modulo 2^24
117:113    5      ``flags``           Bit 113 multicast copy, 114 monitor copy, 115 reserved flow, 116 exception, 117 processor-directed
121:118    4      ``credit_count``    Window credits returned by the processor
127:122    6      ``credit_queue``    Processor queue the credits belong to
=========  =====  ==================  ==================================================

Queue kinds are 0 for a VOQ (index ``out_port * 8 + cls``), 1 for a reserved
flow queue (index ``flow_id``), 2 for a best-effort queue (index
``out_if * 4 + n``) and 3 for a processor queue (index 0 to 63).

Reassembly writes the IH on arrival with ``len``, ``src``, ``cmd``,
``in_port``, ``in_if`` and ``timestamp``, and with the remaining fields as the
packet brought them (fabric and processor packets carry an IH) or zero (line
packets). On the line, the IH is stripped. On the fabric and processor ports,
output segmentation rebuilds it from the descriptor: ``len``, ``out_port``,
``out_if``, ``cls``, ``flow_hash``, ``flow_id``, ``qid`` and ``flags`` come
from the descriptor and its queue, ``src``, ``in_port``, ``in_if`` and
``timestamp`` are kept, ``cmd`` is 1 (egress) on the fabric and unchanged to
the processor, and the credit fields are zero.

Fabric cells
~~~~~~~~~~~~

=========  =====  ============  ======================================================
Bits       Width  Field         Meaning
=========  =====  ============  ======================================================
0          1      ``ctype``     0 data, 1 control
5:1        5      ``dst``       Destination port
10:6       5      ``src``       Source port
13:11      3      ``cls``       Class
21:14      8      ``seq``       Sequence number of the (source, destination, class) stream
22         1      ``sop``       A packet starts in this cell
24:23      2      ``sop_slot``  16-byte slot at which it starts
25         1      ``err``       The data of a packet in this cell is bad
63:26      38     reserved      Zero
=========  =====  ============  ======================================================

A packet on the fabric is its 16-byte IH followed by the datagram. The
packets of one (destination, class) stream are packed back to back at 16-byte
slots, and a cell holds at most one packet start. A packet therefore starts in
the slot after the previous packet's last byte, or at slot 0 of the next cell
when the current cell already holds a start. The receiver finds each packet's
end from ``len`` in its IH. Bytes after a packet's end up to the next start or
the end of the cell are padding and must be zero. A transmitter closes a cell
with padding when it switches to another stream, or when the stream has no
packet ready. Sequence numbers count the data cells of each stream, from 0
after ``fab_link_up`` rises, modulo 256.

A receiver treats a cell whose sequence number is not the expected one as a
gap: it drops the packet in progress for that stream and resynchronizes at the
next cell with ``sop``. It also treats a ``sop`` at a slot before the current
packet's end as a gap: it drops the open packet and starts the new one there.
A cell with ``err`` set drops the packet in progress and every packet that
starts in it.

Buffer layout in DRAM
~~~~~~~~~~~~~~~~~~~~~

The buffer has 65,536 chunks of 256 bytes. Chunk ``c`` lives on channel
``c[0]`` at ``CHUNK_BASE + (c >> 1) * 256`` of that channel, where
``CHUNK_BASE`` is a register of the memory port. A packet is its IH followed by
the datagram, from byte 0 of its first chunk, and continues in the next chunk
of its chain every 256 bytes. Each channel also holds a free-list ring of
32,768 16-bit chunk numbers at ``RING_BASE``, read and written as 64-byte beats
of 32 entries (entry k of a beat in bits [16k+15:16k]). Set ``CHUNK_BASEc`` and
``RING_BASEc`` before traffic so that the 64 KiB ring and the 8 MiB of chunks
of a channel do not overlap, because both reset to 0.

Forwarding
----------

Line ingress
~~~~~~~~~~~~

A packet received on interface ``in_if`` is checked, then looked up by its
destination address in the route table of its IP version. The route result
gives the output port, output interface, an optional class and an action. The
class is the route's class when it gives one, and otherwise comes from the
DSCP map (``CLASS_MAP`` registers of the resolution unit, DSCP of IPv4 or the
upper six bits of the IPv6 traffic class). A packet with no matching route is
dropped or sent to processor queue 0, as ``NOROUTE_ACTION`` says. A forwarded
packet is enqueued to the VOQ of (output port, class) and leaves as fabric
cells to that port, with the rebuilt IH. The datagram itself is never
modified.

Fabric egress
~~~~~~~~~~~~~

A packet received from the fabric carries the IH written by the sending port.
It is enqueued to best-effort queue ``flow_hash mod 4`` of its ``out_if`` and
leaves on the line with ``line_tx_tid = out_if`` and the IH stripped. The flow
hash is recomputed on arrival (see below).

Processor packets
~~~~~~~~~~~~~~~~~

A packet from the processor carries an IH whose ``cmd`` says what to do:
0 classifies it as if it had arrived on line interface ``in_if``, 1 classifies
it as if it had arrived from the fabric for ``out_if``, 2 enqueues it to the
queue named by ``qid``, and 3 applies only its credit fields and drops it.
Packets sent to a processor queue leave on ``proc_tx`` with the rebuilt IH,
whose ``qid`` names the processor queue.

Flow hash
~~~~~~~~~

The flow hash is bits [11:0] of a CRC-32 (polynomial 0x04C11DB7, initial value
0xFFFFFFFF, no reflection, no final inversion) over the flow key bytes in this
order: source address, destination address, protocol (IPv4) or the upper-layer
next header (IPv6), source port and destination port (two bytes each, in network byte order, zero
unless the packet is TCP or UDP and not a non-first fragment). IPv4 addresses
are 4 bytes and IPv6 addresses 16.

Packet checks
~~~~~~~~~~~~~

Reassembly drops a packet and counts it by reason when:

* ``tuser`` is set on any of its beats (abort),
* it is longer than 9,216 bytes (over-length),
* it is shorter than its IP header says (truncated) or longer (length mismatch),
* the IP version is neither 4 nor 6, the IPv4 IHL is below 5, or the IPv4
  header checksum is wrong (header error),
* its context has seen no beat for ``TIMEOUT`` cycles while the packet is open
  (time-out),
* no chunk can be allocated for it (no buffer),
* any of its DRAM writes returned an error (write error),
* on the fabric, its stream had a sequence gap or an ``err`` cell (fabric error).

Each drop counter also counts the datagram bytes that reassembly had received
of the packet when it dropped it. A packet dropped on the line or processor
input counts the bytes up to and including the beat that dropped it, and a
fabric packet counts the bytes of the cells taken before the cell that dropped
it, so one dropped in its first cell counts none. On the processor input a
beat is a group of 32 datagram bytes as the input gathers them after the IH,
so a drop counts to the end of the group that holds the dropping 8-byte beat,
or to the packet's end. A time-out counts the bytes received before it. A
fabric packet that times out counts the bytes of its cells from its start slot
to the end of the last cell taken, less the IH. A packet dropped after its last beat (a header checksum or
IHL error, a write error, or an unreadable commit record) counts its whole
datagram length. A context word read with an uncorrectable error counts none,
because the length was in that word.

A line packet that ends inside its fixed IP header (20 bytes for IPv4, 40 bytes
for IPv6) is shorter than its IP header says, so it is counted as truncated.
This holds when it ends before its length field and also when its length field
agrees with its size. An IPv4 packet of 20 bytes or more whose IHL reaches past
its end is a header error.

Ordering
~~~~~~~~

Packets of one flow that are classified alike leave in arrival order. The
order between packets of different input interfaces, fabric streams or
queues is free.

Fabric flow control
-------------------

Both directions use credits of one cell. On transmit, the block holds a credit
counter per destination, which is zero while ``fab_link_up`` is low. The fabric
returns credits on ``fab_tx_credit_valid``, at most one per cycle, and grants
its initial credits toward every destination after ``fab_link_up`` rises. The
block sends a cell only when its destination's counter is above zero. To send
10 Gb/s of 65-byte packets to one destination, the fabric must grant that
destination 48 credits and return each within 25 cycles of its cell. When a
destination runs out of credit in the middle of a packet, the block leaves that
packet at a cell boundary, keeps its position per (destination, class) stream,
and serves other destinations. The packet resumes when that stream is next
served with credit.

On receive, the block has a receive FIFO of 32 cells. After ``fab_link_up``
rises it returns 32 credits on ``fab_rx_credit``, one per cycle, and then one
credit per cell drained from the FIFO. A cell that arrives while the FIFO is
full is a protocol error: it is dropped and counted.

Rate exchange
~~~~~~~~~~~~~

Every port paces each of its VOQs at a rate that the VOQ's destination port
allocates. Rates are in units of 2^-16 cells per cycle, and an output port's
capacity ``C`` is the ``CAPACITY`` register of its fabric scheduler. A
fabric link carries 32,000 units (a 64-byte cell every 2.048 cycles, 20 Gb/s
at 80 MHz), and the control cells from the other ports take 256 units each.
``CAPACITY`` therefore resets to the data rate of the link at the build's
number of fabric ports ``N``:

    ``C = 32,000 - 256 * (N - 1)``

which is 31,232 at 4 ports, 28,160 at 16 and 24,064 at 32.

A VOQ is charged the fabric slots that its packets take, so that the data
cells toward an output never pass ``C``. A packet of ``len`` bytes takes
``ceil((len + 16) / 16)`` slots from the slot where it starts (see `Fabric
cells`_). It is also charged the rest of the cell that it leaves when it
starts at slot 0 of the next cell, and the padding of the cell that it
closes as the last packet of a burst. A burst that ends on a dequeue error
charges the padding of its open cell. The charge may pass the cells sent
when the next burst continues the same stream in the open cell.

The ports exchange backlog reports and rate sets in control cells. Every 256
cycles (one period) each port sends one control cell to every other port,
ahead of data and under the same credits. A port numbers its periods modulo
256, and a rate set is numbered by the period in whose cells it is first
sent. The exchange runs while ``XCHG_CTRL`` bit 0 of the fabric scheduler is
set, and ``PORT_ID`` of the fabric scheduler must then equal ``PORT_ID`` of
output segmentation.

A control cell has ``ctype`` 1, ``dst`` and ``src`` set and every other
header field zero. It does not count in any sequence. Its payload is laid out
as follows, with class ``k`` from 0 to 7.

===================  =====  ==================  ===============================================================
Bits                 Width  Field               Meaning
===================  =====  ==================  ===============================================================
7:0                  8      ``period``          Period number of the sender
15:8                 8      ``set``             Number of the rate set in ``rate``
23:16                8      ``released``        Newest set that the sender, as an output, has released
31:24                8      ``echo``            Newest set from the receiver that reached the sender with valid rates
32                   1      ``rates_valid``     ``rate`` may be applied (clear while the receiver is silent)
33                   1      ``released_valid``  ``released`` names a set (clear from the sender's reset to its first release)
34                   1      ``echo_valid``      ``echo`` names a set (clear in fallback and after reset)
35                   1      ``oversub``         The reservations toward the sender sum past its capacity
36                   1      ``zero``            The sender applies zero toward the receiver (see `Restart after a reset`_)
37                   1      ``report_valid``    ``report`` may acknowledge the receiver's reservations
39:38                2      reserved            Zero
47:40                8      ``report``          Period number of the receiver's report that ``rate`` was computed from
63:48                16     reserved            Zero
64+24k+23:64+24k     24     ``backlog[k]``      Sender's backlog toward the receiver in class ``k``, in bytes
256+16k+15:256+16k   16     ``reserved[k]``     Sender's reserved rate toward the receiver in class ``k``
384+16k+15:384+16k   16     ``rate[k]``         Rate of the receiver's VOQ toward the sender in class ``k``
===================  =====  ==================  ===============================================================

Allocation
^^^^^^^^^^

At each period boundary an output takes a snapshot of the newest report of
every input (its own VOQs toward itself included, without a cell) and
computes a set from it during the following period, for every source and
class. Let ``R`` be a reservation, ``B`` a backlog and the sums run over all
VOQs toward the output.

* If ``sum(R) <= C``, each rate is ``R + floor(E * B / sum(B))`` with the
  exact integer excess ``E = C - sum(R)``. With no backlog at all, each rate
  is ``R``.
* If ``sum(R) > C``, each rate is ``floor(R * C / sum(R))``.

The rates of one set therefore never sum past ``C``. Each rate is within
2^-12 of ``C`` of the same formula in double precision, and in the
oversubscribed case and whenever ``sum(B)`` is below 2^24 it equals the exact
floor. A set is ready at the boundary after the one of its snapshot, and the
rules below decide whether the cells carry it. The base rate of an input in
a set is its rate with no backlog, the lower of its rate and its ``R`` in the
snapshot (``R`` when ``oversub`` is clear, the rate itself when it is set).

Applying and releasing sets
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Cells between two ports arrive in order, so a receiver takes every cell as
the newest. An input raises a rate only when it takes a released set, so the
output tracks, for each input and class, the highest rate and the highest
base that the input may apply now or later, and releases a set only when no
input can then apply more than the set gives it.

* The output holds one set and sends it, unchanged in number and rates, in
  the cells of every period until a ready set replaces it. A ready set
  replaces the held set when any of these holds:

  * no set has been released since the reset,
  * the held set has been released,
  * the ready set counts at base an input that the held set does not,
  * the ready set gives valid rates to an input that the held set does not,
  * the ready set was computed for a lower ``C``.

  Otherwise the ready set is dropped. A held set is never replaced for its
  age, so a set whose echoes take long to come back is still released. A
  ready set is also dropped, and the held set kept one more period, when its
  number would equal that of the newest released set, or that of a set that
  was held for 128 periods or more and was last sent in the last 40 periods
  (the held set included). Both can happen only after the period counter has
  wrapped, and the rule keeps every set that an input can still take or echo
  under a number of its own.
* A set gives valid rates to the inputs that are synced (below) and that it
  does not count at base, and to the deaf inputs that it counts at base
  (below), as they are at the boundary at which it is first sent. Its cells
  of a period carry ``rates_valid`` to such an input when, at the boundary
  that starts the period, the output has had a report from it in the last
  four periods and, if the input is deaf, the set counts it at base. The
  decision holds for every cell of the period, a cell that waits for credit
  included. So an input whose reports pause for a while
  gets the held set's rates again when they resume. An input that is synced
  again after being counted at base gets valid rates with the next set,
  which replaces the held one.
* An input applies a lower rate as soon as its cell arrives, and takes the
  whole set only when the cell has ``released_valid`` set and ``released``
  equal to ``set``. Its base from a set is the lower of the rate and its
  acknowledged reservation (below). A valid cell lowers its base to that
  value, and a released set sets it. A cell with ``rates_valid`` clear gives
  it no rate and no base. It echoes the newest set whose cell arrived with
  ``rates_valid`` set, whether it took that set or not, in its next cells.
* For each input and class, the output keeps the highest rate and the
  highest base that the input may apply. Only released sets raise them. At
  every boundary after which the cells carry a released set, each input to
  which they will carry ``rates_valid`` gets the highest rate raised to its
  rate in the set and the highest base raised to its base in the set. When
  a set is released, each input that it counts at base gets the highest rate
  set to its base in the set.
* An echo lowers them. An echo of a set among the last four sets sent sets
  the highest rate to the lower of its present value and the highest of the
  input's rate in the echoed set and its rates in every later set that has
  been released, the one released at the boundary before the echo arrives
  included, and the highest base in the same way. A set that gave the input
  no valid rates counts as zero here. An echo of any other set changes
  neither.
* A report without an echo was sent while the input applied at most its
  base, and after it the input can take only releases whose cells were
  still crossing. When such a report arrives 34 boundaries or more after the
  last boundary after which the cells carried a released set to that input
  with ``rates_valid`` set, or after the output's reset, none can still be
  crossing (16 periods each way and two of rounding). The input is then deaf: the report sets its highest
  rate of every class to its highest base, and the output counts it at base,
  as it counts a silent input, until a report with an echo arrives. The sets
  that count a deaf input give it valid rates, which are its highest bases
  and which it may apply anyway, so that it echoes one once it hears the
  output again. Otherwise a report without an echo changes neither.
* At every boundary, the set that the cells will carry (the held set or the
  one replacing it) is released when, for every input that it does not count
  at its base rate (below), that highest rate is no larger than the input's
  rate in the set. A held set is therefore released once every input whose
  rate fell has echoed it. The output decides the replacement first and then
  applies this rule. The release is carried by the cells of the period after
  the boundary, and the next ready set then replaces the held set. An input
  whose cell of that period is lost or replaced waits for the next release.
* An output that has had no report from an input for four periods clears
  ``rates_valid`` in its cells to that input. After 24 periods it counts the
  input at its base rate with no backlog, the sets that count it so leave it
  out of the release rule, and the output needs a report without an echo
  (which makes the input synced) before it sends valid rates to it again.
  An input counted at its base rate enters the allocation with its highest
  base in place of its reservation and with no backlog, so that both its
  rate and its base in the set are its highest base. The
  allocation first takes the bases of all inputs counted at base out of
  ``C`` (leaving zero when they exceed it) and then allocates the rest to the
  other inputs by the formulas above. Because the highest rates of all inputs never sum past the
  ``C`` of the last release, the counted bases fit, and a set sums past
  ``C`` only after ``CAPACITY`` has been lowered below the bases of silent
  inputs, which they apply until they hear from the output again.
* An input that has had no cell from an output for four periods, or gets one
  with ``rates_valid`` clear, falls back to its base toward that output and
  sends no echo until it gets a valid set.
* An input that has had no cell from an output for 16 periods applies zero
  toward it and drops its base, as if that output had been reset.
* After a reset an input applies nothing until it takes a released set, and
  an output treats the last four sets as unknown, sends ``rates_valid`` clear
  until it has a report without an echo from the input, and keeps the period
  counter from zero. A kept set stays unknown until a valid set to the input
  replaces it. The highest base starts at zero. How the output's first set is
  released is given below.
* A control cell waits for credit on its own and never holds back the cells
  to other destinations that hold credit. A cell that has not been sent when
  the next period's cell to the same destination is due is replaced by it and
  counted in the statistics counter 0x3C1. A waiting cell is built when it is sent, so it
  carries the newest state.

An input's reservations reach the output only in its reports, and a report
can be lost, so an input's base must not assume a reservation that the
output has not seen. Each cell from the output names, in ``report``, the
period number of the input's report that the set's rate for it was computed
from. It sets ``report_valid`` when the cell has ``rates_valid`` set, the set
does not count the receiver at base and was computed from a report of it
received since the output's reset, and the set was first sent in one of the
last 64 periods, counted without wrapping,
so that the number is never older than the period counter can tell apart. For each output, the
input keeps an acknowledged reservation per class and counts the periods
since the last write of any of its reservations toward that output:

* A write that lowers a reservation lowers the acknowledged one with it. Any
  write restarts the count at zero, in the period of the write.
* A cell with ``rates_valid`` and ``report_valid`` set whose ``report`` is fewer periods old, by the input's own period counter,
  than the latest write acknowledges every class: the acknowledged
  reservations take the present ones, before the cell's base is taken.
  Such a report was sent in a period
  after the write, so the output computed the set from the present values.
  The count saturates at 255, beyond which any such cell acknowledges.
* After a reset the acknowledged reservations are zero, the count starts
  from the reset, and no cell acknowledges until the input's 124th boundary
  (boundaries of the running exchange, as the period counter counts them).
  By then every cell that carries a ``report`` from before the reset has
  arrived or been lost: the last report from before the reset arrives
  within 16 periods, the output computes sets from it for at most 24
  periods more (until a newer report arrives or it counts the input at
  base), it carries each set's report numbers for 64 periods, and the last
  such cell crosses in 16.

The input's base from a set is therefore never above the base that the
output computed for it, and the output's highest base covers every base that
the input can fall back to, whatever reports are lost.

Crossing time
^^^^^^^^^^^^^

The release rule needs no bound on the time a control cell takes to cross
the fabric. A set is released once every input whose rate fell has echoed
it, however long the echoes take, and each lost cell delays the echo by one
period. When control cells and the answers to them cross in at most ``D``
periods each, credit waits included, none is lost, and consecutive cells
between two ports arrive less than four periods apart, a held set is
released within ``2D + 3`` periods of its first send, and a backlog in the
snapshot of a boundary reaches its input in a released set within
``5D + 8`` periods. Longer gaps make the silence rules clear
``rates_valid`` and make inputs fall back, which delays echoes and releases
but never lets the rates pass ``C``. An input whose cells from the output
are all lost while its reports still arrive becomes deaf, and is counted at
base, once a report without an echo arrives more than 34 periods after the
last boundary after which a released set was carried to it with valid rates:
within 38 periods of that boundary when its reports arrive less than four
periods apart, and within 51 otherwise. The exchange then goes on without it. A ready set that gives no input less than its highest
rate is released at the boundary at which it replaces the held set.

Four rules assume that a control cell crosses in at most 16 periods (4,096
cycles), credit waits included, or is lost: the count at base after 24
silent periods (four before ``rates_valid`` clears, four more before a lone
input falls back, and 16 for cells still crossing), the 34 periods after
which a report without an echo makes an input deaf, the 124 periods in
which an input takes no acknowledgment after its reset, and the restart
below. The fabric must deliver a control cell within that time.

Restart after a reset
^^^^^^^^^^^^^^^^^^^^^

A reset output knows neither the sets nor the bases that it sent before, so
the exchange toward it starts again from zero. Until its first release, the
output sends ``released_valid`` clear in every control cell, and every input
stops applying whatever it held toward it:

* An input that takes a cell with ``released_valid`` clear sets its applied
  rate and its base toward that output to zero in every class, whatever
  ``rate`` and ``rates_valid`` say. It echoes the set when ``rates_valid`` is
  set and falls back (to zero) when it is clear. It sets ``zero`` in every
  cell that it sends to that output until it takes a cell with
  ``released_valid`` set.
* An input that has had no cell from the output for 16 periods applies zero
  toward it, whether or not the output was reset (rule above).

Until its first release, every ready set replaces the held set, so the
output sends a new set every period. It releases its first set at the first
boundary at which a set is ready and either of these holds:

* every other port of the build has sent it a cell with ``zero`` set since
  the reset, or
* the boundary is the 16th since the reset.

The highest rates do not hold back this first release. Once it is made, the
highest rate of every input and class is that input's rate in the released
set, and the rules above apply from then on. The output counts the
boundaries of the running exchange (``XCHG_CTRL`` bit 0 set), and its first
boundary after the reset ends period 0. A set is ready from the second
boundary on, so the first release is of a set numbered 2 to 16, and of set
16 when one port stays silent.

Both ways of release leave no rate from before the reset in use. A port
that has sent ``zero`` has taken a cell sent after the reset, and because
cells between two ports arrive in order, no cell from before the reset can
reach it later. A port that has not answered for 16 periods has either taken
such a cell or heard nothing from the output since before its reset, and
then applies zero by the 16-period rule. An absent or failed port therefore
delays the first release by 16 periods at most and never holds it back
beyond that.

The restart relies on one property of the switch: a control cell crosses
the fabric faster than a reset port initializes, so the cells that an output
sent before its reset have arrived or been lost before it sends again. A
port sends nothing while it is in reset or initializing (``fab_link_up`` is
low), which takes about 4,100 cycles at the default build, longer than the
16 periods of `Crossing time`_. Under this property the rates
that the inputs apply toward the reset output never sum past ``C``. Before
the first release an input takes nothing from the output but zero, so the
rates applied toward it stay within what it allowed before its reset. An
input that has been silent since before the reset counts its 16 periods from
a cell that arrived before the output started again, so it applies zero
before the output's 16th boundary.

A fabric model that plays the other ports for a test of the block needs
these rules on its side, as inputs of the block: zero and no base on a cell
with ``released_valid`` clear, ``zero`` in the reports from then until a
released set, bases from acknowledged reservations, fallback to the base
after four silent periods and zero after 16. With every port answering, the block's first set after its reset is
released at the first boundary after the last ``zero`` report reached it,
and ``PERIOD.RELEASED`` then names that set. With one port silent
throughout, it is released at the 16th boundary, as set 16. The cells sent
after that boundary carry the release, and each input that takes one applies
its rate, so traffic toward the block flows again.

Model check
^^^^^^^^^^^

The Murphi model of the exchange has two inputs and one output. The inputs
switch between two reservations, and the reports and sets carry the report
numbers that acknowledge them. Cells and reports are lost or replaced, cells
arrive one period late, and the output is reset at any time. Once no cell is
lost, every cell crosses in exactly two periods and the backlog moves
between the inputs in every period, and the model checks that a set is then
released at least once in every seven periods. It explores 25,456,231
states in 253 seconds. It leaves out the reset of an input, crossing
times that vary once no cell is lost, and more than one class. It also
leaves out these rules, which it predates: deaf inputs, the raise at every
boundary after which the cells carry a released set (the model raises at
the release), a set's validity that does not depend on recent reports, the
replacement only for an input newly counted at base, and the dropped set
numbers.

It checks that the rates that the inputs apply never sum past ``C``, that no
released set sums past ``C``, and that the output's highest rate and base of
every input cover what that input holds. It found these faults in earlier
rules, which the rules above correct.

.. list-table::
   :header-rows: 1

   * - Failing case
     - Rule that fixes it
   * - A report without an echo, sent before a released set reached the
       input, arrived after it, and the output counted the input at its base
       rate while another input rose.
     - Only released sets raise the highest rate and base, so they already
       cover every set that the input can take (``fabsched_silent``).
   * - An output reset and came back within a period. A released set sent
       before the reset reached an input late and was applied beside a new
       set.
     - An output treats the sets before its reset as unknown
       (``fabsched_outreset``).
   * - After an output reset, inputs were counted at base four periods early.
     - Silence counts from zero after a reset, and valid rates wait for a
       report without an echo (``fabsched_outreset``).
   * - An input fell back to a base from an earlier set and was counted at
       its base, and a later set released a larger rate to the other input
       beside it.
     - The highest base is taken out of the capacity while an input is
       counted at base (``fabsched_silent``).
   * - After an output reset, an input echoed a set from before the reset
       whose number an invalid set had reused, and the output lowered its
       highest rate and base below what the input held.
     - A kept set stays unknown until a valid set replaces it
       (``fabsched_outreset``).
   * - An output reset twice within a few periods. An input reported
       ``zero`` after the first reset, then took a set released just before
       the second, and the report reached the output after the second reset,
       which released a set beside that rate.
     - The restart relies on a reset port staying silent for longer than a
       cell's crossing of the fabric (see `Restart after a reset`_). The
       restart tests of the unit testbench hold the block in reset for whole
       periods, longer than any crossing they give a cell.
   * - Control cells crossed in two periods each way while the backlog moved
       in every period. Every held set was replaced for its age before its
       echoes came back, and no set was released for seven periods.
     - A held set is never replaced for its age.
   * - One input raised its reservation, another lowered its own, and both
       fell silent before echoing the set that followed. That set raised
       their highest bases when it replaced the held set, and the set that
       counted both at base summed past ``C``.
     - Only released sets raise the highest base.
   * - An input raised its reservation in reports that were lost and took a
       released set with a base above the one that the output had computed.
     - An input takes its base with its acknowledged reservation.

Error handling
--------------

A DRAM write error drops the packet that the write belonged to. A DRAM read
error marks the packet bad as it leaves (``tuser`` on its last line or
processor beat, ``err`` in its fabric cells). Every on-chip RAM carries SECDED.
A correctable error is corrected and counted and is otherwise invisible. The
count is of reads, not of words: a functional read returns the corrected word
but leaves the stored word as it is, so a flipped word is counted by every read
that finds it until a functional write or the scrub write-back replaces it. An
uncorrectable error in a table lookup turns the lookup into an exception, which
sends the packet to processor queue 0 or drops it as ``EXCEPTION_ACTION``
says. An uncorrectable error in descriptor memory drops that packet, and one in
a queue link drops the rest of that queue. One in a queue's state breaks that
queue until the next reset: it takes no arrivals, returns no packets and keeps
what it held, and no other queue is affected. An uncorrectable error in a chunk
link marks every copy that reads past it bad, as a DRAM read error does, and
the release of the chain counts the chunks behind the link as leaked. Resources
that became unreachable are counted as leaked and come back with the next
reset.

Registers
---------

Registers are 32 bits wide at 4-byte aligned addresses. Each unit owns a
4 KiB block of the address map.

=============  ========================================
Address        Block
=============  ========================================
0x0000         Control, interrupts, table window, ECC
0x1000         Reassembly
0x2000         Buffer manager
0x3000         Memory port
0x4000         Route lookup
0x5000         Exact match
0x6000         General filter
0x7000         Resolution and replication
0x8000         Queue manager
0x9000         Line scheduler
0xA000         Fabric scheduler
0xB000         Output segmentation
0xC000         Statistics
=============  ========================================

The register tables of every block are generated from the register
descriptions in ``doc/regs`` and are listed in the register reference.

.. include:: registers.rst

Table window
~~~~~~~~~~~~

Software reads and writes any table word through the indirect window of the
control block. It writes the table identifier and word address, fills the data
registers for a write, and starts the access. The status register shows the
access busy until the owner of the table has carried it out. Table owners give
their lookups priority, but grant the window one access in every eight cycles.
A table word is at most 512 bits, held in 16 data registers with word 0 in
bits [31:0].

Under traffic, you change tables through the table-update queue of the
control block, which carries out queued writes, filter bank swaps and barriers
in order. A window access is ordered after the commands queued before it. The
control block's section gives the registers and rules.

Requests that meet on one resource
----------------------------------

==========================================================  ==========================================================
Meeting                                                     Outcome
==========================================================  ==========================================================
Enqueue and dequeue on one queue in the same cycle          Both take effect. A dequeue of an empty queue that is being enqueued returns nothing in that cycle.
Scrub write-back and a functional write to one RAM word     The functional write wins and the write-back is dropped.
Table write and a lookup of the same word                   The lookup returns the old or the new word, never a mix.
Copy-count write and a release of the same packet           The count write is always carried out first.
Two releases of one packet (copies) in the same cycle       Both are counted. The chain is freed after the last.
Window access during initialization                          Waits until initialization is done.
Window access and queued table commands                      The window access follows the commands queued before it and precedes those queued after it.
Barrier and a lookup accepted in the cycle of its request    The barrier waits for that lookup.
Statistics updates of one counter in consecutive cycles      Each is counted.
==========================================================  ==========================================================

Unit interfaces
---------------

Units are connected by valid/ready handshakes that carry the structs of the
package ``mzp_pkg``. A transfer happens in a cycle with valid and ready both
high. Valid never depends on ready, and the payload is stable while valid is
high and ready low. Units take their request and response structs as type
parameters, with the package's types as defaults, and take the configuration
struct ``mzp_cfg_t`` as the parameter ``CFG``.

Common signals
~~~~~~~~~~~~~~

Every unit has ``clk``, ``rst_n`` (synchronized), ``run`` (high once
initialization is done, after which the unit may accept traffic), ``ram_ctl``
(``mzp_ram_ctl_t``, broadcast from the control block), ``ram_err``
(``mzp_ram_err_t`` per RAM, collected by the control block), ``init_done``
(all the unit's RAMs are initialized), ``csr_req``/``csr_rsp`` (register bus)
and ``irq_evt`` (one-cycle event pulses, indexed by the package's ``IRQ_*``
numbers). A table owner also has ``tbl_req_valid``, ``tbl_req_ready``,
``tbl_req`` (``mzp_tbl_req_t``), ``tbl_rsp_valid`` and ``tbl_rsp``
(``mzp_tbl_rsp_t``).

Register bus. The control block presents ``csr_req`` with ``valid`` high for
one cycle. The unit that decodes the address answers with ``csr_rsp.ack`` high
for one cycle, one to sixteen cycles later, with ``rdata`` for a read (zero
for a write) and ``err`` for an address it does not decode inside its block. Units ignore
addresses outside their block and hold ``csr_rsp`` at zero. The control block
ORs the responses.

RAM wrappers. ``mzp_ram_sp`` and ``mzp_ram_tp`` hold every on-chip RAM. A read
returns corrected data one cycle after its request, or two cycles when the
wrapper's ``READ_REG`` parameter is set, with ``rerr_corr`` and
``rerr_uncorr``. Arrays on the slower macros set ``READ_REG``. The two-port wrapper returns the new word when a read meets a
write to the same address, unless its ``FORWARD`` parameter is cleared, which a
caller does only where that never happens. Arrays of up to 4,096 bits are held
in flops unless the wrapper's ``MACRO`` parameter is set. On ``ram_ctl.init_start`` each wrapper writes the
zero word everywhere and then raises ``init_done``. On ``ram_ctl.scrub_tick``
it reads one word in an idle cycle and writes back a corrected word in a later
idle cycle, unless a functional write to that address came in between. An
injection command (RAM identifier, address, one or two codeword bits) flips
those bits of the stored word. A wrapper's scrub and injection take turns,
because they share one codeword register: a pending injection holds off the
next scrub read, and an injection waits for a scrub write-back in progress.

Connections
~~~~~~~~~~~

=========================  ==========================  ======================  ===================================================
From                       To                          Payload                 Rule
=========================  ==========================  ======================  ===================================================
Reassembly                 Buffer manager              ``mzp_alloc_req_t``     ``first`` picks the channel with more free chunks, otherwise the channel other than ``prev``'s, and links ``prev`` to the new chunk
Buffer manager             Reassembly                  ``mzp_alloc_rsp_t``     In request order. ``ok`` low when the reserve forbids a first chunk
Reassembly                 Memory port                 ``mzp_chunk_wr_t``      One 64-byte beat. Responses ``mzp_wr_rsp_t`` in request order per channel
Buffer manager             Memory port                 ``mzp_ring_wr_t``       Spill beat. Responses in request order per channel
Buffer manager             Memory port                 ``mzp_ring_rd_t``       Fill read. Data ``mzp_ring_data_t`` bypasses the reorder buffer, no ready
Output segmentation        Memory port                 ``mzp_chunk_rd_t``      Per stream (``RD_LINE``, ``RD_FABRIC``, ``RD_PROC``). Accepted only with landing space. Data ``mzp_rd_data_t`` per stream in request order, with ready
Reassembly                 Resolution                  ``mzp_hdr_rec_t``       Committed packets in commit order
Resolution                 Route lookup                ``mzp_route_req_t``     Responses ``mzp_route_rsp_t`` in any order, by tag
Resolution                 Buffer manager              ``mzp_count_wr_t``      Accepted into the count and release pipeline before the first copy is enqueued
Resolution                 Queue manager               ``mzp_enq_t``           One per copy
Queue manager              Line scheduler              ``mzp_qevent_t``        Flow, best-effort and processor queues, in the order the changes happened. Joins of short reserved flows carry ``join_len``, ahead of the responses of later dequeues of that flow
Queue manager              Fabric scheduler            ``mzp_qevent_t``        VOQs
Schedulers                 Queue manager               ``mzp_deq_req_t``       Response ``mzp_deq_rsp_t`` in request order per scheduler, six cycles after acceptance, with the third packet's length for a reserved flow
Schedulers                 Output segmentation         ``mzp_seg_cmd_t``       Line, fabric and processor streams
Sources of releases        Buffer manager              ``mzp_release_t``       Indexed by ``REL_*``. ``direct`` frees a chain that has no copy count
Output segmentation        Buffer manager              ``mzp_link_rd_t``       Link-table read of a chunk's successor. Responses ``mzp_link_rsp_t`` in request order, no ready, at least one per cycle
Buffer manager             Queue manager               ``mzp_buf_status_t``    Free chunks per channel, for admission
Resolution                 Exact match                 ``mzp_exact_req_t``     Responses ``mzp_exact_rsp_t`` in any order, by tag
Resolution                 General filter              ``mzp_gf_req_t``        Responses ``mzp_gf_rsp_t`` in any order, by tag
Units with counters        Statistics                  ``mzp_stat_evt_t``      Per unit counter and cycle, ``packets`` and ``bytes`` added to it, no ready
=========================  ==========================  ======================  ===================================================

Classification results
~~~~~~~~~~~~~~~~~~~~~~

Exact match entries and filter rules carry the same action (``mzp_action_t``).
Its ``kind`` forwards (0), sends to the queue in ``arg`` (1, kind in bits 15:14
and index in bits 13:0), sends to processor queue ``arg[5:0]`` (2), drops (3),
or replicates to multicast group ``arg[9:0]`` (4). With ``cls_valid`` set the
action also overrides the class. ``prio`` orders an exact match against the
best exclusive filter, and a tie goes to the exact match. The flow key
(``mzp_flow_key_t``) holds the addresses in network byte order from bit 127
down, with an IPv4 address in bits 127:96 and zeros below it, and the ports
are zero where the parser takes none. ``crc`` of an exact match request is the
whole CRC-32 of the flow hash, of which the flow hash is bits 11:0.

Table identifiers and barriers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============  ================================  =====================
Identifiers    Tables                            Owner
=============  ================================  =====================
0 to 15        Route roots, node banks, results  Route lookup
16 to 23       Queue configuration               Queue manager
24 to 31       Flow table and flow counters      Exact match
32 to 46       Filter field tables               General filter
47             Bank swap (a write swaps)         General filter
48 to 55       Multicast groups and lists        Resolution
56 to 59       Line scheduler parameters         Line scheduler
60             VOQ reservations                  Fabric scheduler
61 to 63       None (answered with an error)     Fabric scheduler
=============  ================================  =====================

Every table owner also has ``tbl_barrier_req`` (in, one-cycle pulse) and
``tbl_barrier_done`` (out, one-cycle pulse). The owner answers a barrier
request once every lookup that it had accepted before or in the cycle of the
request has finished. An owner with no lookups in flight answers in the next
cycle. The control block sends a new request only after every owner has
answered the last one, so an owner that merges a second request into the
first is correct.

The sections below give each unit's own rules, registers and measured figures.

.. include:: units/lib.rst

.. include:: units/ctrl.rst

.. include:: units/reasm.rst

.. include:: units/bufmgr.rst

.. include:: units/memport.rst

.. include:: units/route.rst

.. include:: units/exact.rst

.. include:: units/gfilter.rst

.. include:: units/resolve.rst

.. include:: units/qm.rst

.. include:: units/linesched.rst

.. include:: units/fabsched.rst

.. include:: units/oseg.rst
