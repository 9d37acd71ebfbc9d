Shared library
--------------

Every on-chip RAM of the block sits in one of two SECDED wrappers, the
single-port ``mzp_ram_sp`` and the two-port ``mzp_ram_tp``. A wrapper encodes
each word on its way in, decodes and corrects it on its way out, and runs
initialization, background scrub and error injection on its own. An array of up
to 4,096 codeword bits is held in flops. A larger array is built from IHP
SG13G2 SRAM macros, tiled in rows and columns, with the macro shape that gives
the least total macro area. The library also holds the flop FIFO ``mzp_fifo``,
the RAM-backed FIFO ``mzp_fifo_ram``, the skid buffer ``mzp_skid`` and the
reset synchronizer ``mzp_rst_sync``.

RAM wrappers
~~~~~~~~~~~~

Parameters
^^^^^^^^^^

============  =======  ==================================================================
Parameter     Default  Meaning
============  =======  ==================================================================
``DATA_W``    32       Data bits of a word
``DEPTH``     64       Words
``RAM_ID``    0        Identifier that injection commands address
``READ_REG``  0        1 registers the codeword between the array and the decoder
============  =======  ==================================================================

Ports
^^^^^

The single-port wrapper takes one access per cycle on ``req``, ``we``,
``addr`` and ``wdata``. The two-port wrapper takes one write (``wr_en``,
``wr_addr``, ``wr_data``) and one read (``rd_en``, ``rd_addr``) in the same
cycle. Both have these ports in common.

===============  =========  ==================  ==========================================================
Port             Direction  Type                Meaning
===============  =========  ==================  ==========================================================
``rvalid``       out        logic               Read data of an earlier request is on ``rdata``
``rdata``        out        ``DATA_W`` bits     Corrected read data
``rerr_corr``    out        logic               The word had a single-bit error, which was corrected
``rerr_uncorr``  out        logic               The word had an uncorrectable error and ``rdata`` is not valid
``ctl``          in         ``mzp_ram_ctl_t``   Initialization, scrub tick and injection commands
``err``          out        ``mzp_ram_err_t``   One-cycle error report, see `Error reports`_
``init_done``    out        logic               Initialization has finished
===============  =========  ==================  ==========================================================

Read latency
^^^^^^^^^^^^

``rvalid``, ``rdata`` and both error flags arrive a fixed number of cycles
after the cycle in which the read was requested, and every read returns.

============  ============  ==========================================================
``READ_REG``  Read latency  Use
============  ============  ==========================================================
0             1 cycle       Flops and fast macros, where array read, row select and decode fit one cycle
1             2 cycles      Macros whose clock-to-data delay leaves no room for the decode
============  ============  ==========================================================

At the slow corner the single-port macros take up to about 9.0 ns from clock to
read data (2048x64 about 9.0 ns, 1024x64 7.3 ns, 512x64 6.4 ns), so a wrapper
of the deeper macros cannot decode in the same 12.5 ns cycle. With
``READ_REG = 1`` the raw codeword after the row select is registered, and the
decoder runs in the second cycle. Requests are still accepted every cycle.

In the two-port wrapper, a read of the address being written in the same cycle
returns the new word, with both error flags low. With ``READ_REG = 1`` the
forwarded word arrives two cycles later, like any other read. A write in a
later cycle never affects a read that was already requested.

Initialization
^^^^^^^^^^^^^^

On ``ctl.init_start`` the wrapper writes the zero codeword, which is a valid
SECDED word, to every address and then raises ``init_done``. ``init_done``
falls in the cycle after ``init_start``. A flop array takes ``DEPTH`` cycles. A
macro array writes every tile row at once and takes as many cycles as one
macro has words. You must not request an access while initialization runs.
Scrub and injection wait until it has finished, and an ``init_start`` abandons
any scrub or injection in progress.

Scrub
^^^^^

Each ``ctl.scrub_tick`` asks for one scrub read. The scrub address starts at 0
after initialization and steps through every word in turn. The tick is
registered at the wrapper input. The read goes in the first cycle, two or
more cycles after the tick, that functional accesses leave free (on the
two-port wrapper, a cycle without a functional read). Scrub never delays a
functional access. Only one scrub read is in flight at a time, and ticks that
arrive while a scrub read waits for its cycle are merged into it. If the word
needs correction, the corrected word is written back in a later free write
cycle. The write-back is dropped if a functional write or an injection reaches
that word at any point between the scrub read and the write-back, so a newer
word is never overwritten.

Error injection
^^^^^^^^^^^^^^^

An injection command is ``ctl.inj_valid`` with ``inj_ram`` equal to the
wrapper's ``RAM_ID`` and ``inj_addr`` below ``DEPTH``. The command is
registered at the wrapper input and takes effect one cycle after it is given.
The wrapper then reads the stored codeword, inverts bit ``inj_bit0`` and, when
``inj_two`` is set, bit ``inj_bit1``, and writes the codeword back. Codeword
bits are numbered as in `SECDED code`_. A bit index at or past the codeword
width flips nothing. The read and write use free cycles like scrub. A
functional write to the word between the read and the write-back restarts the
injection, so the flip always lands on the newest word. A new command replaces
an injection that has not finished. A command is ignored if ``init_done`` is
still low in the cycle after it.

Without competing accesses, a read requested five cycles after the command
(six with ``READ_REG = 1``) sees the flipped bits.

Error reports
^^^^^^^^^^^^^

Every functional read or scrub read that finds a correctable or uncorrectable
error raises ``err.valid`` for one cycle, one cycle after the read data. A
forwarded two-port read never reports.

============  ==========================================================
Field         Meaning
============  ==========================================================
``valid``     An error was found in this report
``uncorr``    The error was uncorrectable
``addr``      Word address of the read
============  ==========================================================

SECDED code
~~~~~~~~~~~

The code is an extended Hamming code over ``DATA_W`` data bits with ``r``
Hamming bits, where ``r`` is the smallest number with ``2**r >= DATA_W + r +
1``, plus one overall parity bit (``mzp_pkg::mzp_ecc_bits`` gives ``r + 1``).
Data bit ``j`` takes the ``j``-th Hamming position, counting from 3, that is
not a power of two. Hamming bit ``i`` is the XOR of the data bits whose
position has bit ``i`` set. The overall parity bit is the XOR of all Hamming
and data bits. The stored codeword is ``{overall parity, Hamming bits, data}``,
with data in the low ``DATA_W`` bits.

On a read, the syndrome is the stored Hamming bits XOR the Hamming bits
recomputed from the stored data, and the parity check is the XOR of the whole
codeword.

==============  ================================  ==========================================
Parity check    Syndrome                          Outcome
==============  ================================  ==========================================
0               0                                 No error
1               0, or a check-bit position        Corrected, data unchanged
1               a data bit's position             Corrected, that data bit inverted
1               past the last used position       Uncorrectable
0               not 0                             Uncorrectable
==============  ================================  ==========================================

FIFOs
~~~~~

``mzp_fifo`` holds ``DEPTH`` entries of type ``T`` in flops. ``out_valid``
is high while it holds an entry and ``out_data`` is the oldest one. It accepts
a push when it is not full, and also when it is full and pops in the same
cycle. ``count`` is the number of entries held.

``mzp_fifo_ram`` holds ``DEPTH`` entries in a two-port RAM wrapper with the
``RAM_ID`` and ``READ_REG`` that you give it, ahead of a small flop prefetch
buffer. It streams one entry per cycle in and out at either ``READ_REG``
setting, because the prefetch buffer holds one entry more than the read
latency (two entries with ``READ_REG = 0``, three with ``READ_REG = 1``).

* ``in_ready`` is low until ``init_done`` and while the RAM holds ``DEPTH``
  entries.
* ``count`` counts the entries in the RAM, on their way from it and in the
  prefetch buffer. It can reach ``DEPTH`` plus the prefetch depth.
* An entry read with an uncorrectable error leaves with ``out_err`` high and
  takes its place in the order. A corrected entry leaves unchanged.
* ``ctl.init_start`` empties the FIFO. You must only start initialization while
  ``count`` is zero.

``mzp_skid`` is a two-entry buffer that cuts the ready path between its ports
and passes one entry per cycle. Every FIFO keeps ``out_data`` stable while
``out_valid`` is high and ``out_ready`` low.
