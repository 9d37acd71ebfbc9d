Control block
-------------

The control block (``mzp_ctrl``) terminates the AXI4-Lite port. It turns every
access into one request on the internal register bus, answers the accesses to
its own 4 KiB block at 0x0000, sequences initialization after reset, collects
interrupt events and RAM error reports, broadcasts the scrub tick and error
injection commands to the RAM wrappers, and gives you an indirect window to
every table. Its registers are listed in the register reference under Control.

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
``TBL_DONE``        A table window access has completed, with or without ``ERR``
==================  ====================================================

Scrub and error injection
~~~~~~~~~~~~~~~~~~~~~~~~~

While ``run`` is high, the control block pulses ``ram_ctl.scrub_tick`` once
every ``SCRUB_PERIOD`` cycles. The reset value is 1,024 cycles, and zero stops
the ticks. A new period applies to the interval in progress.

Writing ``INJ_CTRL`` with ``GO`` set sends one ``ram_ctl.inj_valid`` pulse in
the next cycle. The pulse carries ``INJ_CTRL.RAM``, ``INJ_CTRL.TWO``,
``INJ_ADDR.ADDR``, ``INJ_BIT.BIT0`` and ``INJ_BIT.BIT1``, with the values of
that same write for the ``INJ_CTRL`` fields. The wrapper whose RAM identifier
matches flips the codeword bits, as the unit interfaces section describes.

ECC error collector
~~~~~~~~~~~~~~~~~~~

Every RAM wrapper reports its errors on ``ram_err``, indexed by RAM
identifier. For each identifier the collector keeps a corrected count and an
uncorrectable count in ``ECC_COUNT[n]``. Each count is 16 bits wide and stops at
0xFFFF. An event appears in the counts and in ``IRQ_STATUS`` within three
cycles.

``ECC_FIRST`` holds the RAM identifier, the address and the kind of the first
error after reset or after its last clear. When several RAMs report in the same
cycle, the lowest identifier is taken. Writing one to ``ECC_FIRST.VALID`` clears
the register, and an error reported in the cycle of the clear is latched.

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
56 to 63      Schedulers                  ``TBL_OWN_SCHED``
============  ==========================  ===========================

An access to a range whose owner is not built completes with ``ERR`` in the
cycle after initialization is done, or in the cycle after the command if it
already is. The owner checks identifiers and addresses inside its range and
answers with ``err`` for those it does not hold.

Toward the owner, the window raises ``tbl_req_valid`` of that owner with
``tbl_req`` and holds both until ``tbl_req_ready``. The owner answers every
request, read or write, with one cycle of ``tbl_rsp_valid`` and ``tbl_rsp``, at
least one cycle after the handshake. Only one access is in progress at a time.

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
=====================  =========  ==================================================

The parameter ``TBL_OWNERS`` has one bit per ``TBL_OWN_*`` index and is set
for each owner that the top level connects.

Requests that meet
~~~~~~~~~~~~~~~~~~

=====================================================  =============================================
Meeting                                                Outcome
=====================================================  =============================================
Interrupt event and the clear of its bit               The bit stays set
RAM error and ``ECC_CLEAR`` of its counts              The counts restart at one
RAM error and the clear of ``ECC_FIRST``               The new error is latched
Errors from several RAMs in one cycle                  Each is counted, the lowest identifier is latched first
AXI4-Lite read and write waiting together              They alternate, starting with the write after reset
Window register write while ``BUSY``                   Refused with SLVERR, no effect
Table command before initialization is done            Waits with ``BUSY`` set
=====================================================  =============================================
