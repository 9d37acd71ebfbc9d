General filter
--------------

The general filter (``mzp_gfilter``) matches a packet against up to
``CFG.num_rules`` rules (256 at the default build, 64 and 512 in the other
builds) and returns the best exclusive and the best non-exclusive (monitor)
rule. It works by field decomposition. Each field is looked up on its own and
gives a rule map, a bit vector with bit ``r`` set when rule ``r`` accepts the
field's value. The six maps are ANDed, the result is split by the exclusive
mask, and two priority encoders pick the lowest-numbered rule of each kind.
A lower rule number wins.

The four range fields (source and destination address, source and
destination port) are looked up by a binary search over the sorted interval
boundaries of the field. The search has one level per bit of the interval
number, and every level is a memory of its own, so a lookup moves down one
level after another while the next lookup enters behind it. The protocol map
is indexed directly by IP version and protocol, and the input map by
direction and input.

Every table exists twice. Lookups read the active bank, and the window writes
the other one, the shadow bank. A window write to ``TBL_GFILTER_SWAP`` makes
the shadow bank active. Each lookup takes the bank number at acceptance and
carries it through the pipeline, so every lookup is matched entirely in one
bank.

The unit is one pipeline without stalls. A lookup is accepted only when the
response buffer is sure to have room for it, so output backpressure never
holds the pipeline. The window uses the cycles in which lookups leave a
memory free.

Ports
~~~~~

Besides the common signals, the unit has these ports.

=====================  =========  ========================  ==========================================================
Port                   Direction  Payload                   Rule
=====================  =========  ========================  ==========================================================
``tbl_req_*``          in         ``mzp_tbl_req_t``         Window access, identifiers 32 to 47 (see `Filter tables`_)
``tbl_rsp_*``          out        ``mzp_tbl_rsp_t``         One answer per access, before the next access is taken
``tbl_barrier_req``    in         pulse                     Starts a barrier (see `Bank swaps and barriers`_)
``tbl_barrier_done``   out        pulse                     One pulse per barrier request, in order
``req_*``              in         ``mzp_gf_req_t``          valid/ready, one lookup per cycle at most
``rsp_*``              out        ``mzp_gf_rsp_t``          valid/ready, answers in acceptance order, matched by ``tag``
=====================  =========  ========================  ==========================================================

``req_ready`` is low until ``run`` is high and every filter RAM is
initialized. ``tbl_req_ready`` is low until initialization is done and while
an earlier window access is unanswered. ``irq_evt`` stays zero. An
uncorrectable word already raises ``ECC_UNCORR`` through ``ram_err`` and the
error collector.

``ram_err`` has six entries, one per RAM identifier from ``RAM_ID_BASE``.
Several memories share an identifier (see `Filter memory errors`_).

======  ======================================================================
Entry   Memories
======  ======================================================================
+0      Source address: map (memory 0) and boundary levels 0 to L (memories 1 to L + 1)
+1      Destination address, as +0
+2      Source port, as +0
+3      Destination port, as +0
+4      Protocol map (memory 0) and input map (memory 1)
+5      Exclusive-winner action copy (memory 0), monitor-winner action copy (memory 1), exclusive mask (memory 2)
======  ======================================================================

``L`` is ``log2(2 * CFG.num_rules)``: 7, 9 or 10.

Lookups
~~~~~~~

The request carries the flow key, ``egress``, ``src``, ``in_port``,
``in_if`` and ``tag``. The key's addresses are compared as 128-bit numbers.
An IPv4 address sits in bits 127:96 with zeros below it, so an IPv4 prefix of
length ``n`` covers the 128-bit range whose top ``n`` bits are the prefix.
Ports are compared as 16-bit numbers, and are zero where the parser takes
none, as the flow key defines.

==================  ===========================================================================
Field               Meaning
==================  ===========================================================================
``tag``             The request's tag
``err``             The lookup read an uncorrectable word. Every other field is zero.
``excl_hit``        An exclusive rule matched
``excl_rule``       Lowest-numbered matching exclusive rule, zero without ``excl_hit``
``excl_action``     Its action (``mzp_action_t``), zero without ``excl_hit``
``mon_hit``         A non-exclusive rule matched
``mon_rule``        Lowest-numbered matching non-exclusive rule, zero without ``mon_hit``
``mon_action``      Its action, zero without ``mon_hit``
==================  ===========================================================================

A rule matches when every one of its fields accepts the packet.

====================  ==================================================================================
Rule field            Accepts
====================  ==================================================================================
IP version            The key's ``v6`` equals the rule's version. Every rule has exactly one version.
Source address        A prefix of the rule's version (length 0 is a wildcard)
Destination address   A prefix of the rule's version (length 0 is a wildcard)
Source port           A range ``lo`` to ``hi`` (0 to 65,535 is a wildcard)
Destination port      A range ``lo`` to ``hi``
Protocol              One value, or any
Input                 Any input, a line interface (one ``in_if`` or any, with ``src`` line), a fabric port (one ``in_port`` or any, with ``src`` fabric), or the processor (``src`` processor)
Direction             Ingress (``egress`` low), egress, or either
====================  ==================================================================================

A request with ``src`` equal to 3 matches only rules whose input is any.

Filter tables
~~~~~~~~~~~~~

Software builds the tables from the rule list and writes them through the
table window. The window always reaches the shadow bank, for reads and
writes alike. Every word is given with its bits as they sit in the window's
data registers, and unused bits must be written as zero. ``N`` is
``CFG.num_rules``.

=============  ==========================  ==============  =========================================
Identifier     Table                       Words           Data bits
=============  ==========================  ==============  =========================================
32             Source address boundaries   ``2N``          128 and a valid bit (bit 128)
33             Source address map          ``2N + 1``      ``N``
34             Destination address bounds  ``2N``          128 and a valid bit (bit 128)
35             Destination address map     ``2N + 1``      ``N``
36             Source port boundaries      ``2N``          16 and a valid bit (bit 16)
37             Source port map             ``2N + 1``      ``N``
38             Destination port bounds     ``2N``          16 and a valid bit (bit 16)
39             Destination port map        ``2N + 1``      ``N``
40             Protocol map                512             ``N``
41             Input map                   580             ``N``
42             Actions                     ``N``           27 (``mzp_action_t``)
43             Exclusive mask              1               ``N``
47             Bank swap                   1               none
=============  ==========================  ==============  =========================================

Identifiers 44 to 46, and words past the end of a table, are answered with
``err`` and change nothing. A write to identifier 47 swaps the banks whatever
its address and data, and a read of it answers the active bank in bit 0.

In every map, bit ``r`` belongs to rule ``r``. Row ``{v6, protocol}`` of the
protocol map sets the bit of every rule of that IP version whose protocol is
that value or any. Row ``290 * egress + s`` of the input map sets the bit of
every rule whose direction and input accept it, with ``s`` equal to
``in_if`` for ``src`` line, ``256 + in_port`` for fabric, 288 for the
processor and 289 for ``src`` 3. Action word ``r`` holds rule ``r``'s action
with ``arg`` in bits 15:0, ``kind`` in 18:16, ``cls`` in 21:19, ``cls_valid``
in 22 and ``prio`` in 26:23. Bit ``r`` of the mask word is set when rule
``r`` is exclusive.

Building the range tables
^^^^^^^^^^^^^^^^^^^^^^^^^

Each rule gives a range ``lo`` to ``hi`` in every range field. A prefix gives
the address with the bits after the prefix cleared and set, and a wildcard
gives the whole field (0 to ``2^128 - 1`` or 0 to 65,535). For each range
field, you build the tables like this:

#. Collect ``lo`` of every rule whose ``lo`` is above 0, and ``hi + 1`` of
   every rule whose ``hi`` is below the field's maximum.
#. Sort them and drop duplicates. These are the boundaries ``B1`` to ``Bm``,
   with ``m`` at most ``2N``.
#. Write ``Bk`` with the valid bit set to boundary word ``k - 1``. Boundary
   words ``m`` to ``2N - 1`` must have the valid bit clear.
#. Interval 0 holds the values below ``B1``, and interval ``k`` holds
   ``Bk`` up to the value below ``B(k+1)``. Write to map row ``k`` a bit for
   every rule whose range contains ``Bk`` (interval 0 uses the value 0). Map
   rows past ``m`` are never read.

The interval of a value is the number of valid boundaries at or below it.
For example, rules with source ports 80 to 80 and 1,024 to 65,535 give the
boundaries 80, 81 and 1,024, and the map rows 0 to 3 are empty, rule 0,
empty and rule 1.

The hardware finds the interval by a binary search. Boundary word ``j`` sits
at position ``p = j + 1``. Position ``2N`` is kept in level 0. Any other
position with ``t`` trailing zero bits is kept in level ``L - t``, as word
``p >> (t + 1)`` of that level, so level ``l`` (from 1) holds ``2^(l-1)``
words. A lookup starts with ``i = 0`` and reads position ``2N`` in level 0,
and sets ``i = 2N`` when that boundary is valid and not above the key. At
each level ``l`` from 1 to ``L`` it reads position ``i + 2N / 2^l``, unless
``i`` is already ``2N``, and adds ``2N / 2^l`` to ``i`` when that boundary is
valid and not above the key. The final ``i`` is the map row. A lookup
therefore reads exactly one word in each level up to the one where ``i``
reaches ``2N``.

After initialization every word of both banks is zero, which is a valid table
in which no rule matches.

Bank swaps and barriers
~~~~~~~~~~~~~~~~~~~~~~~

Lookups read each memory at a fixed cycle after their acceptance (see
`Latency and throughput`_). A window access is carried out in the first cycle
in which no lookup reads its memory. When lookups have kept that memory busy
for seven cycles, the unit holds ``req_ready`` low for one cycle, and the
access is carried out when the empty cycle reaches the memory. A write is
answered in the next cycle, and a read once its word has been corrected, two
or three cycles after the access. An access is therefore carried out at most
``8 + T`` cycles after it was presented, and answered at most ``11 + T``
cycles after it.

A write to ``TBL_GFILTER_SWAP`` swaps the banks in a cycle in which no lookup
is accepted, found in the same way. Every lookup accepted before that cycle
reads only the old bank, and every lookup accepted after it reads only the
new bank. Table writes that were answered before the swap was presented are
seen by every lookup accepted after the swap.

The old bank becomes the shadow bank at once, while lookups accepted before
the swap may still be reading it. Before you write to it, pulse
``tbl_barrier_req`` and wait for ``tbl_barrier_done``. The unit answers a
barrier once every lookup accepted before or in the cycle of the request has
made its last table read, its action read. A response may then still be on
its way to the output. The answer comes at most ``T + 1`` cycles after the
request (see `Latency and throughput`_), and in the next cycle when no lookup
is in flight. Several requests are answered in order with one pulse each, and
pulses that fall due in the same cycle come in consecutive cycles.

The usual update is therefore: write the changed words of the shadow bank,
write ``TBL_GFILTER_SWAP``, pulse ``tbl_barrier_req``, and wait for
``tbl_barrier_done`` before the next update. A write to the shadow bank
without a barrier after the last swap can be seen by lookups of the previous
rule set, word by word.

Filter memory errors
~~~~~~~~~~~~~~~~~~~~

Every word is read through a SECDED decoder. A correctable error is corrected
before use, and the lookup is neither delayed nor changed. A lookup that
reads an uncorrectable word in any of its memories is answered with ``err``
and counted in ``ERROR_COUNT``. A window read of an uncorrectable word is
answered with ``err``.

The memories of one identifier are told apart by the address of an injection
command and of an error report. Bits 15:12 give the memory number from the
``ram_err`` table above, and bits 11:0 give the word in that memory. A word
of bank ``b`` is at ``b * W + w``, where ``W`` is the table's words per bank
(``2N + 1`` for a map, 512 for the protocol map, 580 for the input map, ``N`` for the
actions, 1 for the mask, and the level's word count for a boundary level)
and ``w`` is the word in the bank. The window writes both action copies, and
reads the exclusive copy. The wrappers of one identifier can report in the
same cycle. Their reports are passed on one per cycle, round robin, so every
report reaches the error collector in a cycle of its own. A memory that
reports again before its earlier report is passed on keeps that report and
counts the later ones, corrected and uncorrectable apart. They follow it, one
per turn of the memory, with the newest address that the memory reported.
Each count stops at 65,535, and a report beyond it is lost. Because the
identifier passes on one report per cycle, reports can wait for many cycles
when several of its memories find errors in every cycle (a flipped word on
the path of a key that is looked up back to back, for example).

Reset
~~~~~

A reset abandons every lookup, window access and barrier in flight, and makes
bank 0 active. After initialization both banks read as zero.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

A boundary level in flops takes two cycles (read, then the registered word is
compared) and a level in SRAM macros three, because the macro's data arrives
late in the cycle and its codeword is registered before the decoder. The maps
and actions are macros read in two cycles. The rule maps are ANDed in the
cycle their words are decoded, and each priority encoder takes two cycles
(groups of 16 rules, then the groups).

===============================================  ========  =========  =========
Cycles after acceptance                          64 rules  256 rules  512 rules
===============================================  ========  =========  =========
Map and exclusive mask read                      21        27         30
Action read, the last table read (``T``)         26        32         35
Answer on ``rsp`` with ``rsp_ready`` high        29        35         38
===============================================  ========  =========  =========

Level 0 of every range field is read one cycle after acceptance, and each
level is read two cycles after the one above it when that level is in flops,
and three cycles when it is in macros. A level is in flops when its two banks
hold at most 4,096 codeword bits, which holds for address levels 0 to 4 and
port levels 0 to 7.

The unit accepts one lookup per cycle for as long as the lookups come and the
responses are taken. The response buffer holds answer latency plus one
entries (36 at the default build), and ``req_ready`` is low while that many
lookups are unanswered. A window access takes a lookup cycle only after it
has waited seven cycles, and never more than one.

The testbench measured these figures with ``make test T=gfilter_rate`` at 256
rules, over 3,000 lookups offered back to back against a full random rule
set.

=====================================================  ============  ============
Traffic                                                Target        Measured
=====================================================  ============  ============
Lookups, window idle                                   1.0 cycles    1.000 cycles
Lookups, window reading map rows back to back          1.14 cycles   1.026 cycles
Map row read answered after it was presented           38 cycles     38 cycles
Window writes of a full rule set, no lookups           8 cycles      3.0 cycles
=====================================================  ============  ============

The window writes were timed over the 4,017 writes that load the rule set,
including the testbench's own cycle between an answer and the next write.

Synthesis of the unit alone at the default build (``make synth-unit-gfilter``)
meets 80 MHz at the slow corner with 0.80 ns to spare, by its estimate of the
layout. The latest path is the 128-bit compare of the last destination
address level. The unit holds 211 SRAM macros and 61,821 flops in 19.7 mm²
of cells and macros. Layout was not run.

Requests that meet
~~~~~~~~~~~~~~~~~~

==========================================================  ==========================================================
Meeting                                                     Outcome
==========================================================  ==========================================================
Lookup and window access on one memory in the same cycle    The lookup goes first, and after seven cycles the next lookup cycle is left empty
Bank swap and lookups in flight                             Each lookup reads the bank that was active when it was accepted
Window write and a lookup reading the same word             Only after a swap without a barrier. The lookup reads the old or the new word.
Barrier request and a lookup accepted in the same cycle     The barrier waits for that lookup too
Two barrier requests in flight                              Each gets its own pulse, in order
Error reports of several memories of one identifier         Passed on one per cycle, round robin, each of them
A memory's report while its earlier one still waits         Counted by kind and passed on after it with the newest address
==========================================================  ==========================================================

Registers
~~~~~~~~~

=======  ====================  ======  =====================================================================
Offset   Register              Access  Meaning
=======  ====================  ======  =====================================================================
0x000    ``LOOKUP_COUNT``      RO      Lookups answered
0x004    ``EXCL_HIT_COUNT``    RO      Lookups answered with an exclusive match
0x008    ``MON_HIT_COUNT``     RO      Lookups answered with a monitor match
0x00C    ``ERROR_COUNT``       RO      Lookups answered with ``err``
0x010    ``BANK``              RO      Bit 0 ``ACTIVE``, the bank that new lookups read
0x014    ``STATUS``            RO      Bit 0 ``INIT_DONE``, bits 6:1 lookups accepted and not yet taken from ``rsp``
0x018    ``RULE_COUNT``        RO      ``CFG.num_rules``
=======  ====================  ======  =====================================================================

The counters are 32 bits and wrap. A lookup is counted when its answer enters
the response buffer. Writes to these registers are ignored, and any other
offset in the block answers with an error.
