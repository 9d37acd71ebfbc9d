Control block
-------------

The control block (``mzp_ctrl``) terminates the AXI4-Lite port. It turns every
access into one request on the internal register bus, answers the accesses to
its own 4 KiB block at 0x0000, sequences initialization after reset, collects
interrupt events and RAM error reports, broadcasts the scrub tick and error
injection commands to the RAM wrappers, gives you an indirect window to every
table, and runs a queue of table updates under traffic. Its registers are
listed in the register reference under Control. The statistics engine
(``mzp_stats``) sits beside it as a unit of its own with the 4 KiB block at
0xC000 (see `Statistics`_).

Register access
~~~~~~~~~~~~~~~

The AXI4-Lite port handles one access at a time. ``csr_arready``,
``csr_awready`` and ``csr_wready`` are low while the block is in reset and high
from the first cycle after it, so an access presented during reset is taken in
the first cycle after reset ends. The write address and write data may arrive
in either order. When a read and a write wait at the same time, the port
alternates between them.

Each access becomes a one-cycle request on the register bus. An access to the
control block's own registers completes three cycles after its handshake, and
an access to another unit completes two cycles after that unit's
acknowledgement.

The response is SLVERR, with read data zero, when:

* the address lies in the control block but no register decodes it,
* no unit acknowledges the request within 16 cycles (an address in a block that
  no unit owns),
* the unit that owns the address answers with an error,
* a write has ``csr_wstrb`` other than all ones (the write has no effect),
* a write goes to ``TBL_ID``, ``TBL_ADDR``, ``TBL_CMD`` or a ``TBL_DATA``
  register while ``TBL_STATUS.BUSY`` is set (the write has no effect).

Address bits 1:0 are ignored. Writes to read-only registers and fields complete
with OKAY and have no effect. Fields of access WO read as zero.

Initialization
~~~~~~~~~~~~~~

In the second cycle after reset the control block asserts
``ram_ctl.init_start`` for one cycle. From the cycle after that pulse it waits until the
``init_done`` of every unit is high, and then raises ``run``, which stays high
until the next reset. ``STATUS.INIT_DONE``, ``STATUS.LINK_UP`` and the
``fab_link_up`` output follow ``run``, and ``IRQ_STATUS.INIT_DONE`` is set in
the same cycle. Register accesses work normally during initialization. A table
access started during initialization waits, with ``TBL_STATUS.BUSY`` set, until
``run`` rises.

Until its own RAMs are built, the control block reports its own ``init_done``
high from the cycle after ``init_start``.

Interrupts
~~~~~~~~~~

``IRQ_STATUS`` holds one bit per event source, numbered as the package's
``IRQ_*`` constants. A bit is set by a one-cycle event from a unit or from the
control block itself and stays set until you write one to it. An event in the
same cycle as the clear of its bit leaves the bit set. The ``irq`` output is
high exactly while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero, in the same cycle as
the register contents.

The control block raises these events itself:

==================  ====================================================
Bit                 Cause
==================  ====================================================
``INIT_DONE``       Initialization has ended
``ECC_CORR``        A RAM reported a corrected error
``ECC_UNCORR``      A RAM reported an uncorrectable error
``TBL_DONE``        A table window access has completed, with or without ``ERR``, a queued barrier has completed, or the update queue has halted
==================  ====================================================

Scrub and error injection
~~~~~~~~~~~~~~~~~~~~~~~~~

While ``run`` is high, the control block pulses ``ram_ctl.scrub_tick`` once
every ``SCRUB_PERIOD`` cycles. Every RAM wrapper reads one word per tick, so
all RAMs are scrubbed at the same rate in words, and the deepest RAM sets the
time of a full pass. The reset value is 64 cycles, and zero stops the ticks. A
new period applies to the interval in progress.

The deepest RAMs of the default build (descriptors, queue links and copy
counts) have 65,536 words. At the reset value, scrub reaches every word of
such a RAM within 65,536 x 64 = 4,194,304 cycles of ``run`` rising (52.4 ms at
80 MHz), plus the 16 cycles from the last tick to its error report, provided
that the RAM has at least one cycle free of functional reads in every scrub
period. A RAM that is read in every cycle is not scrubbed, and its ticks are
merged until it has a free cycle. ``make test T=ctrl_scrub_cover`` measured the
last word of a 65,536-word RAM reached 4,194,309 cycles after ``run`` rose.
At the SMALL build the deepest RAM has 4,096 words, and a pass takes 262,144
cycles.

Writing ``INJ_CTRL`` with ``GO`` set sends one ``ram_ctl.inj_valid`` pulse in
the next cycle. The pulse carries ``INJ_CTRL.RAM``, ``INJ_CTRL.TWO``,
``INJ_ADDR.ADDR``, ``INJ_BIT.BIT0`` and ``INJ_BIT.BIT1``, with the values of
that same write for the ``INJ_CTRL`` fields. The wrapper whose RAM identifier
matches flips the codeword bits, as the unit interfaces section describes.

ECC error collector
~~~~~~~~~~~~~~~~~~~

Every RAM wrapper reports its errors on ``ram_err``, indexed by RAM
identifier, once for every functional or scrub read that finds one. There are
128 identifiers (``NUM_RAM_IDS``), and each unit takes a
range from a base in the package:

==========  ============================  ==========================================
Range       Unit                          Base
==========  ============================  ==========================================
0 to 7      Reassembly                    ``RAMID_REASM_BASE``
8 to 13     Buffer manager                ``RAMID_BUFMGR_BASE``
14 to 15    Memory port                   ``RAMID_MEMPORT_BASE``
16 to 25    Route lookup                  ``RAMID_ROUTE_BASE``
26 to 31    Exact match                   ``RAMID_EXACT_BASE``
32 to 37    General filter                ``RAMID_GFILTER_BASE``
38 to 41    Resolution and replication    ``RAMID_RESOLVE_BASE``
42 to 47    Queue manager                 ``RAMID_QM_BASE``
48 to 53    Line scheduler                ``RAMID_LINESCHED_BASE``
54 to 55    Fabric scheduler              ``RAMID_FABSCHED_BASE``
56 to 59    Output segmentation           ``RAMID_OSEG_BASE``
60 to 63    Statistics                    ``RAMID_STATS_BASE``
64 to 67    Reassembly                    ``RAMID_REASM_EXT_BASE``
68 to 71    Queue manager                 ``RAMID_QM_EXT_BASE``
72 to 79    Line scheduler                ``RAMID_LINESCHED_EXT_BASE``
80 to 87    Fabric scheduler              ``RAMID_FABSCHED_EXT_BASE``
88 to 127   Free
==========  ============================  ==========================================

For each identifier the collector keeps a corrected count and an
uncorrectable count in ``ECC_COUNT[n]``, one for each cycle in which the
identifier reports, so the memories of one identifier that report in the same
cycle count once. Each count is 16 bits wide and stops at
0xFFFF. An event appears in the counts and in ``IRQ_STATUS`` within three
cycles, and in ``ECC_FIRST`` within four.

``ECC_FIRST`` holds the RAM identifier, the word address and the kind of the
first error after reset or after its last clear. The address field has 23 bits
(``RAM_ERR_ADDR_W``), and every RAM wrapper asserts that its address fits.
When several RAMs report in the same cycle, the lowest identifier is taken. The
collector picks it in two steps, the lowest in each group of 16 identifiers and
then the lowest group, with a register between them to meet the 80 MHz clock.
Writing one to ``ECC_FIRST.VALID`` clears the register, and an error reported
in the cycle of the clear is latched.

Writing ``ECC_CLEAR`` with ``ONE`` set clears both counts of RAM ``RAM``, and
with ``ALL`` set clears the counts of every RAM. An error reported in the cycle
of the clear is counted after it, so the count restarts at one.

Table window
~~~~~~~~~~~~

A table word is read or written in four steps:

#. Write the table identifier to ``TBL_ID`` and the word address to
   ``TBL_ADDR``.
#. For a write, fill ``TBL_DATA0`` to ``TBL_DATA15``. Bits 31:0 of the word go
   in ``TBL_DATA0``.
#. Write ``TBL_CMD`` with ``WRITE`` set for a write or clear for a read.
#. Poll ``TBL_STATUS`` until ``BUSY`` is clear, or wait for
   ``IRQ_STATUS.TBL_DONE``.

A completed read places the word in ``TBL_DATA0`` to ``TBL_DATA15``. ``ERR`` is
set when the owner of the table reported an error or no owner exists for the
identifier. A read that ends with ``ERR`` leaves ``TBL_DATA`` unchanged. A new
command clears ``ERR``.

The identifier selects the owner by range:

============  ==========================  ===========================
Identifiers   Owner                       Owner index (``TBL_OWN_*``)
============  ==========================  ===========================
0 to 15       Route lookup                ``TBL_OWN_ROUTE``
16 to 23      Queue manager               ``TBL_OWN_QM``
24 to 31      Exact match                 ``TBL_OWN_EXACT``
32 to 47      General filter              ``TBL_OWN_GFILTER``
48 to 55      Resolution and replication  ``TBL_OWN_RESOLVE``
56 to 59      Line scheduler              ``TBL_OWN_SCHED``
60 to 63      Fabric scheduler            ``TBL_OWN_FABSCHED``
============  ==========================  ===========================

An access to a range whose owner is not built completes with ``ERR`` in the
cycle after initialization is done, or in the cycle after the command if it
already is. The owner checks identifiers and addresses inside its range and
answers with ``err`` for those it does not hold.

Toward the owner, the window raises ``tbl_req_valid`` of that owner with
``tbl_req`` and holds both until ``tbl_req_ready``. The owner answers every
request, read or write, with one cycle of ``tbl_rsp_valid`` and ``tbl_rsp``, at
least one cycle after the handshake. Only one access, from the window or the
update queue, is in progress at a time.

Table-update queue
~~~~~~~~~~~~~~~~~~

You change tables under traffic by queuing commands. The queue holds table
writes and barriers, and the control block carries them out in order on the
same table bus as the window, while every owner keeps serving its lookups. A
command is queued in two steps:

#. For a write, fill ``TBL_ID``, ``TBL_ADDR`` and ``TBL_DATA0`` to
   ``TBL_DATA15`` as for a window write.
#. Write ``SEQ_PUSH`` with ``OP`` 0 for the write or 1 for a barrier. The
   command takes a copy of the window registers, so you can stage the next one
   at once.

A swap of the general filter's banks is a queued write to table 47
(``TBL_GFILTER_SWAP``), and it is ordered like any other write. An insert or
delete is queued as its new words, a barrier where freed words must not be
reused before every lookup that may still read them has finished, and the
single pointer write that switches to the new answer. The owners' rules for
that pointer write are in their own sections.

The queue holds seven commands, the one being carried out included.
``SEQ_STATUS.COUNT`` gives the number held and ``SEQ_STATUS.FULL`` is set at
seven. A push to a full queue is refused with SLVERR, changes nothing and sets
``SEQ_STATUS.OVERFLOW``, which stays set until you write one to it. A push with
``OP`` 2 or 3 is refused with SLVERR as well. The queue is empty after reset,
and commands pushed before initialization is done wait until ``run`` rises.

The queue carries out one command at a time. A write is presented to its owner
in the cycle after the previous command ends and is complete when the owner
answers it. An owner grants the table bus at least one slot in every eight
cycles, so by route lookup's own bounds (eight cycles to the access, three to
the answer) a queued route write takes at most 13 cycles under full lookup
load. That is less than staging one word through AXI4-Lite takes.

Barriers
~~~~~~~~

A barrier waits until every write queued ahead of it has been answered, then
pulses ``tbl_barrier_req`` to every owner that is built, in the same cycle,
and completes once every one of them has answered with ``tbl_barrier_done``.
An owner answers once every lookup that it had accepted up to the request has
finished, so a completed barrier means that no lookup still in flight can
read a word that a write ahead of the barrier replaced. No command behind the
barrier starts before it completes. Completion adds one to ``SEQ_BARRIERS``
and sets ``IRQ_STATUS.TBL_DONE``. ``SEQ_STATUS.BARRIER`` is set while a
barrier waits for its owners.

The control block sends a barrier only after every owner has answered the
previous one, so an owner never holds two. Route lookup answers within 220
cycles (the bound on a lookup), and the queue manager within seven.

Order of window accesses and queued commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A window access, read or write, is carried out after every command that was
in the queue when you wrote ``TBL_CMD``, and before every command pushed after
that. A window read therefore returns what the queued writes ahead of it left
in the table. While a window access waits, ``TBL_STATUS.BUSY`` is set and the
window registers refuse writes, but you can still push commands, which take
the staged values.

Errors and halts
~~~~~~~~~~~~~~~~

A queued write that its owner answers with ``err``, or whose identifier has no
owner in the build, halts the queue. ``SEQ_STATUS.HALTED`` is set,
``SEQ_ERR`` holds the table identifier and address of the failed command and
whether it had no owner, and ``IRQ_STATUS.TBL_DONE`` is set. The failed
command is removed, and the commands behind it stay queued and wait, because
they may depend on it. Pushes are still taken. Writing ``SEQ_CTRL.RESUME``
restarts the queue with the next command, and writing ``SEQ_CTRL.FLUSH``
discards every queued command and restarts the queue. Both clear
``SEQ_ERR.VALID`` and have no effect while the queue is not halted. A window
access waiting behind a halted queue waits until you resume or flush it.

Reset
~~~~~

A reset empties the queue, abandons the command in progress and any barrier
waiting for its owners, and clears ``SEQ_BARRIERS``. The owners are reset
with the control block. A write that had reached its owner may or may not have
taken effect, so after a reset you must rewrite the tables from scratch, as
initialization clears them anyway.

Unit ports
~~~~~~~~~~

Beside the AXI4-Lite port and the ports listed for every unit, ``mzp_ctrl``
has the following.

=====================  =========  ==================================================
Port                   Direction  Meaning
=====================  =========  ==================================================
``run``                out        Initialization is done, units may take traffic
``ram_ctl``            out        Initialization start, scrub tick and injection, to every RAM wrapper
``ram_err``            in         One ``mzp_ram_err_t`` per RAM identifier (``NUM_RAM_IDS``)
``init_done``          out        The control block's own RAMs are initialized
``unit_init_done``     in         ``init_done`` of every unit, including this one (``NUM_INIT_UNITS``)
``csr_req``            out        Register bus request to every unit, including this one
``csr_rsp``            out        The control block's own register response
``unit_csr_rsp``       in         OR of the responses of every unit, including this one
``unit_irq_evt``       in         OR of the interrupt events of the other units
``irq``                out        Level interrupt
``tbl_req_valid``      out        One bit per table owner
``tbl_req_ready``      in         One bit per table owner
``tbl_req``            out        Shared request to the owners
``tbl_rsp_valid``      in         One bit per table owner
``tbl_rsp``            in         One response per table owner
``tbl_barrier_req``    out        One bit per table owner, pulsed together for a barrier
``tbl_barrier_done``   in         One bit per table owner, one pulse per barrier request
=====================  =========  ==================================================

The parameter ``TBL_OWNERS`` has one bit per ``TBL_OWN_*`` index and is set
for each owner that the top level connects. Barrier requests go only to those
owners, and a barrier waits only for their answers. The top level ties the
``tbl_barrier_done`` bits of owners that are not built to zero. Connecting an
owner means setting its bit in ``TBL_OWNERS`` and connecting its two barrier
ports to bit ``TBL_OWN_*`` of ``tbl_barrier_req`` and ``tbl_barrier_done``.

Requests that meet
~~~~~~~~~~~~~~~~~~

============================================  ====================================================================================================
Meeting                                       Outcome
============================================  ====================================================================================================
Interrupt event and the clear of its bit      The bit stays set
RAM error and ``ECC_CLEAR`` of its counts     The counts restart at one
RAM error and the clear of ``ECC_FIRST``      The new error is latched
Errors from several RAMs in one cycle         Each is counted, the lowest identifier is latched first
AXI4-Lite read and write waiting together     They alternate, starting with the write after reset
Window register write while ``BUSY``          Refused with SLVERR, no effect
Table command before initialization is done   Waits with ``BUSY`` set
Window access and queued commands             The window access goes after the commands queued before ``TBL_CMD`` and before those pushed after it
Push to a full queue                          Refused with SLVERR, ``OVERFLOW`` set, no effect
Push while a window access waits              Taken, with the staged window registers
Barrier and a lookup accepted in its cycle    The barrier waits for that lookup too
Owner error on a queued write                 The queue halts until ``RESUME`` or ``FLUSH``
``RESUME`` or ``FLUSH`` while the queue runs  No effect
============================================  ====================================================================================================

Statistics
~~~~~~~~~~

The statistics engine (``mzp_stats``) keeps 2,048 counter pairs, each a 64-bit
packet count and a 64-bit byte count. The pairs are spread over four banks of
512 words, each bank a two-port RAM wrapper with SECDED (RAM identifiers 60 to
63 from ``RAMID_STATS_BASE``, bank ``n`` at 60 + ``n``). Bits 10:9 of a
counter index select the bank and bits 8:0 the word.

Counts reach the engine in two ways. The port taps send updates on
``upd_valid`` and ``upd`` (``mzp_stat_upd_t``), one per tap and cycle, with no
ready. An update adds ``bytes`` to the byte count and, when ``count`` is set,
one to the packet count. Each tap has a queue of eight updates, and every bank
takes one update per cycle from its taps in round robin. The units send their
drops, discards and errors on ``evt`` (``mzp_stat_evt_t``), one entry per unit
counter, which adds ``packets`` and ``bytes`` to that counter in that cycle.
Any number of entries may be nonzero in one cycle.

The unit events are merged (``mzp_stats_merge``) into a pending count per unit
counter, 24 bits of packets and 26 bits of bytes, to which every event adds.
The merge hands one pending count at a time, in round robin over the counters
that have one, to bank 1, which adds it to the counter pair and starts that
counter's pending count again from the events of the same cycle. Bank 1 takes
a pending count only in a cycle that no counter read and no tap update needs,
so the taps keep their rates and no event waits in a queue that can fill.

Each bank updates a counter pair in a read-modify-write pipeline: the word is
read in the first cycle, the corrected word is registered in the third, the
sum is formed in the fourth and written in the fifth. Because the sum of an
update is written before its successors read, and the last three writes are
kept beside the pipeline, an update takes the newest of those writes to its
address instead of the RAM word. Updates to one counter in consecutive cycles
are all counted. A counter read with an uncorrectable error restarts from
zero, and the RAM reports the error to the collector.

Counter map
^^^^^^^^^^^

The port taps (``mzp_stats_tap``) derive the updates from the handshakes at the
block's ports, so that no unit has to report them.

==============  =====  ========================  ==========================================================
Index           Bank   Counter                   Counted at
==============  =====  ========================  ==========================================================
0x000 + ``i``   0      Line receive, interface   Every accepted ``line_rx`` beat adds its ``tkeep`` bytes, and the last beat one packet
0x200 + ``i``   1      Line transmit, interface  Every packet on ``line_tx``, with its datagram bytes, at the last beat
0x300           1      Processor receive         Every accepted ``proc_rx`` beat adds its ``tkeep`` bytes, IH included, and the last beat one packet
0x301           1      Processor transmit        Every packet on ``proc_tx``, IH included, at the last beat
0x400 + ``p``   2      Fabric receive, source    Every cell on ``fab_rx`` from source port ``p`` (``src``), control cells included, as one packet of 64 bytes
0x600 + ``p``   3      Fabric transmit, dest.    Every cell on ``fab_tx`` to port ``p`` (``dst``), control cells included, as one packet of 64 bytes
==============  =====  ========================  ==========================================================

Cells and packets are counted as the port carries them, also when the block
later drops them. A byte count of one packet stops at 65,535.

The unit counters follow at 0x380 + ``e``, where ``e`` is the event number
(``EVT_*`` of ``mzp_stats_pkg``), all in bank 1. Each counts packets, or the
resources named. A counter of dropped packets also counts their bytes where the
unit holds the packet's length when it drops it, as the Bytes column gives.
``len`` is the datagram length of the packet's IH, and Received is the
datagram bytes that reassembly had received of a packet it dropped (see Packet
checks in the interface specification). The byte counts of the other counters
stay zero.

=====  ===============================  =====================================================================================================================  =============================================
Index  Counter                          Counted                                                                                                                Bytes
=====  ===============================  =====================================================================================================================  =============================================
0x380  Reassembly abort                 Packets dropped for ``tuser``                                                                                          Received
0x381  Reassembly over-length           Packets dropped for more than 9,216 datagram bytes                                                                     Received
0x382  Reassembly truncated             Packets shorter than their IP length                                                                                   Received
0x383  Reassembly length mismatch       Packets longer than their IP length                                                                                    Received
0x384  Reassembly header                Packets with a bad IP version, IHL or IPv4 header checksum                                                             Received
0x385  Reassembly time-out              Packets whose context timed out                                                                                        Received
0x386  Reassembly no buffer             Packets refused a chunk                                                                                                Received
0x387  Reassembly write error           Packets with a failed DRAM write                                                                                       Received
0x388  Reassembly sequence              Fabric packets lost to a sequence gap, an early start or an ``err`` cell                                               Received
0x389  Reassembly uncorrectable error   Packets dropped for an uncorrectable error in a reassembly RAM                                                         Received
0x38A  Fabric receive overflow          Cells dropped because the fabric receive FIFO was full                                                                 None
0x390  Route miss                       Ingress packets without a route, dropped by ``NOROUTE_ACTION``                                                         ``len``
0x391  Route action drop                Ingress packets dropped by a route action                                                                              ``len``
0x392  Lookup exception                 Packets with a failed lookup or multicast table read, dropped by ``EXCEPTION_ACTION``                                  ``len``
0x393  Processor command drop           Processor packets with ``cmd`` 3, dropped after their credits were applied                                             ``len``
0x394  Classification drop              Packets dropped by a classification action                                                                             ``len``
0x395  Reorder record error             Packets lost to an uncorrectable reorder record                                                                        None
0x396  Multicast group error            Packets whose multicast group word was uncorrectable                                                                   None
0x397  Copy list error                  Packets whose copy list block was uncorrectable                                                                        None
0x398  Monitor copy left out            Monitor copies left out because the packet already had 16 copies                                                       None
0x3A0  Admission, queue limit           Arrivals discarded at the queue's packet limit                                                                         ``len``
0x3A1  Admission, class limit           Arrivals discarded at the admission class's chunk limit                                                                ``len``
0x3A2  Admission, descriptor reserve    Arrivals discarded by the descriptor reserve                                                                           ``len``
0x3A3  Admission, chunk reserve         Arrivals discarded by a channel's chunk reserve                                                                        ``len``
0x3A4  Best-effort push-out             Packets removed by push-out                                                                                            ``len``, none for an uncorrectable descriptor
0x3A5  Descriptor error                 Packets lost to an uncorrectable descriptor word                                                                       None
0x3A6  Link error                       Queues flushed after an uncorrectable link word                                                                        None
0x3A7  Leaked descriptors               Descriptors counted as leaked by the queue manager                                                                     None
0x3A8  Leaked chunks, queue manager     Chunks counted as leaked by the queue manager                                                                          None
0x3A9  Broken queue discard             Arrivals discarded at a queue broken by an uncorrectable state word                                                    ``len``
0x3B0  Admission discards, class ``a``  Arrivals of admission class ``a`` discarded for any reason, at 0x3B0 + ``a``                                           ``len``
0x3B8  Leaked chunks, buffer manager    Chunks counted as leaked by the buffer manager (``LEAKED`` keeps the total)                                            None
0x3B9  Ring write error                 Free-list ring write error responses                                                                                   None
0x3BA  Ring read error                  Free-list ring read error responses                                                                                    None
0x3BB  Zero-count release               Counted releases that found a copy count of zero                                                                       None
0x3BC  DRAM read error, channel ``c``   Read beats with SLVERR or DECERR, at 0x3BC + ``c``                                                                     None
0x3BE  DRAM write error, channel ``c``  Write responses with SLVERR or DECERR, at 0x3BE + ``c``                                                                None
0x3C0  Processor window credit error    Window credits beyond the packets outstanding on their queue                                                           None
0x3C1  Control cell lost                Rate-exchange control cells replaced before they were sent                                                             None
0x3C2  Line packet sent bad             Line packets sent with ``tuser`` set                                                                                   Bytes sent, ``len``
0x3C3  Processor packet sent bad        Processor packets sent with ``tuser`` set                                                                              Bytes sent, ``len`` + 16
0x3C4  Fabric packet sent bad           Fabric packets read with an error; a good packet that shares a cell with one is sent with ``err`` but not counted      ``len``
0x3C5  Parked packet lost               Parked packets dropped for an uncorrectable error in the parked state                                                  None
=====  ===============================  =====================================================================================================================  =============================================

The register header gives the index of every counter of the map as
``MZP_STAT_<name>``, with the event name for a unit counter
(``MZP_STAT_QM_PUSHOUT`` is 0x3A4, for instance, and a group such as
``MZP_STAT_QM_ADMIT_CLASS(n)`` takes its number), and what its byte count holds
as ``MZP_STAT_<name>_BYTES`` (``NONE``, ``LEN``, ``SENT`` for the bytes that
the port carried, or ``RECEIVED``). The header is generated from the counter map description
beside the register descriptions, and the generator refuses a map whose unit
counters differ from the event numbers of ``mzp_stats_pkg``.

The other indices below 0x800 are free. An update with an index of 0x800 or more is not
counted and adds one to ``STAT_BAD_INDEX``.

No unit keeps a register for these counts. The occupancy and free counts of the units (``LEAKED`` of the
buffer manager, ``LEAKED_DESC`` and ``FREE_DESC`` of the queue manager, for
instance) are state, not event counts, and stay where they are, because you
read them at quiescence to account for every chunk and descriptor. The ECC
counts and first error address of the control block stay as well.

Rates
^^^^^

A bank sustains one update in every cycle, so the engine takes four updates
per cycle when they are spread over the banks. The line receive tap and each
fabric tap own a bank and never exceed one update per cycle. Bank 1 takes the
line transmit tap, at most one packet in three cycles because the line
scheduler decides once in three cycles, and both processor taps, at most one
packet in five cycles each because a packet is at least a 16-byte IH and a
20-byte header in 64-bit beats. A counter read takes one cycle of its bank, at
most one in six cycles because a read is refused while the last one is busy.
Bank 1 therefore has at least one cycle in ten left for the unit counters. In
any 840 cycles it gives the merge at least 80 cycles, one for each unit
counter, so a pending count waits at most 840 cycles. A unit reports at most
six packets of one counter per cycle, and the leaks never add up to more than
the 65,536 chunks and 65,536 descriptors of the default build, so no pending
count reaches its 24 bits. Six packets of 9,232 bytes (the longest datagram
and its IH) in each of 840 cycles add up to about 46.5 million bytes, below
the 2^26 of a pending byte count. A source queue of a tap only fills when a bank is offered
more than one update per cycle for a while, and an update that finds its queue
full is lost and counted in ``STAT_LOST``. A pending count that would pass its
width stops at its largest value and is counted in ``STAT_LOST`` as well,
which the rates above never allow.

A counter read takes one cycle of its bank ahead of the updates. At the
target traffic each bank has spare cycles (line receive of 65-byte packets at
10 Gb/s is 0.72 beats per cycle, and the fabric at 2:1 speedup at most 0.49
cells per cycle), and the queue of eight absorbs the reads of a burst.

==========================================================  ==========================================================
Run                                                         Result
==========================================================  ==========================================================
``make test T=ctrl_stats_burst``                            The port taps' largest rates (about 2.2 updates per cycle over the four banks) for 20,000 cycles, then bursts of one counter from all six taps at once: no update lost
``make test T=ctrl_stats_events``                           All 80 unit counters with 1 to 6 packets and up to 55,392 bytes in every cycle for 20,000 cycles, the last 5,000 at 6 packets and 55,392 bytes on every counter, beside the line transmit and processor taps at their largest rates on bank 1 and counter reads with and without ``CLEAR``: every counter matches the model, ``STAT_LOST`` reads zero
==========================================================  ==========================================================

Reading counters
^^^^^^^^^^^^^^^^

A counter pair is read whole through the registers of the block at 0xC000:

#. Write the index to ``STAT_READ.INDEX``, with ``CLEAR`` set to clear the pair
   in the same step.
#. Poll ``STAT_STATUS`` until ``BUSY`` is clear. A read takes at most six
   cycles, so it is done before your next access in practice.
#. Read ``STAT_PACKETS_LO``, ``STAT_PACKETS_HI``, ``STAT_BYTES_LO`` and
   ``STAT_BYTES_HI``.

The read travels the bank's read-modify-write pipeline like an update, so the
four registers hold one snapshot of both counts, with every update before it
and none after it. A read with ``CLEAR`` writes zero in the same pipeline step,
so no update is lost between the read and the clear. Events of a unit counter
that are still pending in the merge are added after the read. ``STAT_STATUS.ERR``
is set when the index is 0x800 or more, and the registers then keep their
values, or when the pair was uncorrectable, in which case they read zero. A
write to ``STAT_READ`` while ``BUSY`` is set is refused with SLVERR.

Ports
^^^^^

Beside the common signals, ``mzp_stats`` has ``upd_valid`` and ``upd``, one
entry per tap (``NUM_SRC``, six at the top), and ``evt``, one entry per unit
counter (``NUM_EVT``, 80). It raises no interrupt event. ``mzp_stats_tap``
takes the handshake signals of the line, fabric and processor ports and drives
one update per tap (``TAP_*`` of the package). The top places each unit's
event outputs (``stat_*``) at their event numbers.

Statistics requests that meet
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

================================================  ==========================================================
Meeting                                           Outcome
================================================  ==========================================================
Updates of one counter in consecutive cycles      Each is counted
Updates of one counter from several sources       Each is counted, one per cycle in round robin
Events of one unit counter in any cycles          Each is added to its pending count and counted
A tap update and a pending count for bank 1       The tap update goes first
Counter read and an update of the same pair       The read sees every update ahead of it in the bank's order
Read with ``CLEAR`` and an update behind it       The update counts from zero
Update to a full source queue                     Lost and counted in ``STAT_LOST``
``STAT_READ`` write while ``BUSY``                Refused with SLVERR, no effect
================================================  ==========================================================

Synthesis
~~~~~~~~~

Both units meet the 12.5 ns clock at the slow corner by the synthesis
estimate of the layout, at the default build. Synthesis trades spare time for
area, so the slack it leaves is small by design.

==============================================  ======  =========  ======================================================
Run                                             Cells   Slack      Latest path
==============================================  ======  =========  ======================================================
``SYNTH_THREADS=2 make synth-unit-ctrl``        39,678  0.40 ns    Register bus address to the write enable of the update queue
``make synth-unit-stats``                       73,729  0.19 ns    Forwarded counter through the 64-bit add back to the last write
==============================================  ======  =========  ======================================================

The statistics engine alone keeps all 80 pending counts of the merge, about
half of its 14,937 registers. In the block, the pending counts that
no unit feeds, and the byte counts that no unit reports yet, are constant and
removed by synthesis. The whole block was not synthesized for these changes.

Layout of the control block was not run for these changes.

Tests
~~~~~

The control bench (``dv/ctrl``) checks the window, the update queue, the
collector, the scrub ticks and the statistics engine against models written
from this section. ``ctrl_stats_events`` drives every unit counter in every
cycle beside the taps of bank 1 and compares the counters with a model. The
statistics tests and ``ctrl_scrub_cover`` run in both
simulators, and the two top-level tests in the simulator only, like the other
top-level tests of the bench. Route lookup and the queue manager test their barrier
ports in their own benches (``route_barrier``, ``qm_barrier``).

=======================  =====================================================================================================================================================
Test                     What it checks
=======================  =====================================================================================================================================================
``ctrl_seq``             Queued writes, swaps and barriers with owners of random latency, window reads in between, in order
``ctrl_seq_err``         Owner errors and absent owners halt the queue, ``SEQ_ERR``, ``RESUME`` and ``FLUSH``
``ctrl_seq_full``        Seven commands fill the queue, a push is refused and sets ``OVERFLOW``
``ctrl_seq_reset``       Reset with commands queued and a barrier open, a read in the first cycle after reset
``ctrl_scrub_cover``     Flipped words at both ends and the middle of a 65,536-word RAM found by scrub within 4,194,320 cycles
``ctrl_stats_burst``     Port-rate load and same-counter bursts from every source against a model, nothing lost
``ctrl_stats_atomic``    Snapshots while a byte count passes 2^32 are whole, read-and-clear loses no update
``ctrl_stats_overload``  Every update is either counted or in ``STAT_LOST``, and bad indices are counted
``ctrl_stats_reset``     Reset under updates, a read in the first cycle after it, counters zero again
``ctrl_stats_ecc``       Corrected counters count on, uncorrectable ones read zero with ``ERR`` and restart
``ctrl_top_seq``         At the top level, 40 route and queue words and ten barriers through the queue, read back through the window, and a halt on an owner that is not built
``ctrl_stats_top``       At the top level with the verification environment, every tap counter against the traffic counted at the ports in unicast and processor traffic
=======================  =====================================================================================================================================================
