Route lookup
------------

The route lookup unit (``mzp_route``) finds the longest matching prefix of an
IPv4 or IPv6 destination address with a Tree Bitmap trie. Each address family
has a direct root of 4,096 words, indexed by the top 12 address bits. Below the
root, every trie node covers a stride of 4 address bits. Node level ``k`` is
kept in node bank ``k mod 6``, and the prefixes' results are kept in a result
memory of their own.

A walk descends one level every three cycles. In the first cycle the macros
of the node bank read the word and its codeword is registered, in the second
the word is corrected and registered, and in the third the walk steps on it
and reads the next bank. The SRAM macros need up to about 9 ns at the slow
corner to deliver a word, so neither the decoder nor the step can share their
cycle. The roots and the result memory are read in two cycles as well.

Bank ``k`` is read only by walks that have just stepped on a node of bank
``k - 1``, so every bank serves a fixed phase of the rotation and no
arbitration between walks is needed. Each cycle each of the six banks serves
at most one walk. The rotation has eighteen slots and takes eighteen cycles.
Every sixth slot is kept for the table window and never takes a walk, so up
to fifteen walks move through the banks and each bank is idle for the window
at least once in every six cycles. A new walk enters a free slot of the
rotation as it passes bank 0. Up to 24 lookups are in flight: fifteen in the
rotation and the others reading their root, waiting to enter or reading their
result. An IPv4 walk makes at most 7 reads (root, five nodes, result) and an
IPv6 walk at most 31 (root, 29 nodes, result).

With the rotation empty, a lookup is answered 8 cycles after it was accepted
when the root decides it, 25 cycles after it when it reaches the last IPv4
level, and 97 cycles after it when it reaches the last IPv6 level. A walk
that meets a slot of the window at bank 0 enters one cycle later. A walk that
stops higher in the trie is answered three cycles sooner for each level that
it does not descend.

A walk in the rotation is never delayed, whatever the window does. With
``rsp_ready`` held high, every lookup is answered at most 220 cycles after it
was accepted, also with the rotation full of IPv6 walks to the last level.
The bound is made up of the wait for a slot (at most 90 cycles, the time a
slot is held by the longest walk), the walk itself and the round-robin wait
for the result memory.

Ports
~~~~~

Besides the common signals and the table window, the unit has these ports.

====================  =========  ======================  ==========================================================
Port                  Direction  Payload                 Rule
====================  =========  ======================  ==========================================================
``req_*``             in         ``mzp_route_req_t``     valid/ready, one lookup per cycle at most
``rsp_*``             out        ``mzp_route_rsp_t``     valid/ready, answers in any order, matched by ``tag``
``tbl_barrier_req``   in         pulse                   Starts a barrier (see `Table updates`_)
``tbl_barrier_done``  out        pulse                   Every lookup of the barrier has made its last table read
====================  =========  ======================  ==========================================================

``req_ready`` is low until ``run`` is high and every route RAM is initialized.
The caller must not reuse a tag while a lookup with that tag is outstanding.
``ram_err`` has nine entries, one per RAM identifier from ``RAM_ID_BASE``:
IPv4 root (+0), IPv6 root (+1), node banks 0 to 5 (+2 to +7) and result
memory (+8).

Lookups
~~~~~~~

An IPv6 lookup uses all 128 bits of ``addr``. An IPv4 lookup has its address
in ``addr[127:96]`` and ignores the other bits. The response carries:

==========  ===========================================================================
Field       Meaning
==========  ===========================================================================
``tag``     The request's tag
``hit``     A prefix matched and ``result`` is its result word
``err``     The walk read an uncorrectable word or followed a pointer past the end of its memory. ``hit`` is low and the lookup is an exception.
``result``  The matched prefix's ``mzp_route_result_t``, zero when ``hit`` is low
==========  ===========================================================================

A prefix of length 0 matches every address of its family. When no prefix
matches and nothing failed, both ``hit`` and ``err`` are low.

Table formats
~~~~~~~~~~~~~

Software builds the trie and writes it through the table window. Every table
word is given below with its bits as they sit in the window's data registers.
Unused bits must be written as zero.

====================  ======  ======================  ========  ==========================
Table identifier      Number  Memory                  Words     Data bits
====================  ======  ======================  ========  ==========================
``TBL_ROUTE_ROOT4``   0       IPv4 root               4,096     34
``TBL_ROUTE_ROOT6``   1       IPv6 root               4,096     34
``TBL_ROUTE_BANK0``   2       Node bank 0 (to +5)     40,960    64
``TBL_ROUTE_RESULT``  8       Result memory           40,960    35
====================  ======  ======================  ========  ==========================

Node bank ``b`` is table 2 + ``b``, so the banks take the numbers 2 to 7.

The node banks and the result memory have ``CFG.route_node_words`` words each
(40,960 at the default build, 4,096 in the SMALL build).

Root word
^^^^^^^^^

=========  =====  ====================  ==================================================
Bits       Width  Field                 Meaning
=========  =====  ====================  ==================================================
15:0       16     ``child``             Address of the level-0 node in bank 0
16         1      ``child_valid``       A level-0 node exists below this root entry
32:17      16     ``result``            Result address of the best prefix of length 0 to 12
33         1      ``result_valid``      Such a prefix exists
=========  =====  ====================  ==================================================

Root entry ``i`` covers the addresses whose top 12 bits equal ``i``. Prefixes
of length 0 to 12 live only in the root: each such prefix is expanded into
every root entry it covers, and an entry holds the longest of them.

Node word
^^^^^^^^^

=========  =====  ==================  =====================================================
Bits       Width  Field               Meaning
=========  =====  ==================  =====================================================
14:0       15     ``internal``        Prefixes that end inside this node's stride
30:15      16     ``external``        Children by stride value, or full-length prefixes at the last level
46:31      16     ``child_base``      Address of the first child, or result address of the first full-length prefix at the last level
62:47      16     ``result_base``     Result address of the first internal prefix
63         1      reserved            Zero
=========  =====  ==================  =====================================================

A node at level ``k`` (``k`` from 0) is reached through the address bits above
bit ``127 - 12 - 4k`` and looks at the stride value ``v``, address bits
``[115-4k : 112-4k]``. It holds the prefixes of length ``12 + 4k + r`` for
``r`` from 0 to 3 whose first ``12 + 4k`` bits lead to it. A prefix with
relative length ``r`` whose next ``r`` bits are ``u`` sets ``internal`` bit
``2^r - 1 + u``. Note that a level-0 node never holds a prefix of length 12,
because the root holds it.

The children of a node are stored contiguously in bank ``(k + 1) mod 6``, in
the order of their stride values, from ``child_base``. The child for stride
value ``v`` is at ``child_base + popcount(external[v-1:0])``. The results of
the internal prefixes are stored contiguously in the result memory, in the
order of their ``internal`` bit numbers, from ``result_base``. The result of
``internal`` bit ``j`` is at ``result_base + popcount(internal[j-1:0])``.

The last level is level 4 for IPv4 (address bits 99:96) and level 28 for IPv6
(bits 3:0). It has no children. There ``external`` bit ``v`` marks the
full-length prefix (a /32 or a /128) that ends with stride value ``v``, and
its result is at ``child_base + popcount(external[v-1:0])`` in the result
memory.

A walk reads the root entry, then follows the child of each node whose
``external`` bit for the address is set. At every node it notes the longest
internal prefix that matches, and at the last level the full-length prefix.
The last one noted, or otherwise the root's prefix, is the answer, and its
result word is read last. A child or result address that is not below
``CFG.route_node_words`` ends the walk with ``err``.

Result word
^^^^^^^^^^^

A result word holds ``mzp_route_result_t`` in bits 34:0: ``out_port`` in 4:0,
``out_if`` in 12:5, ``cls_valid`` in 13, ``cls`` in 16:14, ``action`` in 18:17
and the reserved field in 34:19, which is returned as written.

Example
^^^^^^^

The IPv4 prefix 10.1.2.0/23 is the address 0x0A010200. Its top 12 bits are
0x0A0, so it lies below IPv4 root entry 160. Its length 23 is ``12 + 4k + r``
with ``k = 2`` and ``r = 3``, so it sits in a level-2 node in bank 2. The walk
reaches that node from the level-0 node through stride value 0x1 and from the
level-1 node through stride value 0x0. The level-2 stride value is 0x2, whose
first three bits are ``0b001``, so the prefix sets ``internal`` bit
``7 + 1 = 8``.

Table updates
~~~~~~~~~~~~~

A window access to a node bank waits for a cycle in which the bank is idle.
The slots that are kept for the window guarantee such a cycle, so the access
is carried out at most six cycles after it was presented, and no walk ever
gives up its bank. An access to a root or to the result memory also waits for
an idle cycle, but after seven cycles of waiting it takes the memory's next
cycle, at most eight cycles after it was presented. The lookup that would
have been accepted, or the finished walk that would have read its result,
then waits one cycle. The window's response follows three cycles after the
access.

An insert or delete must first write every new node and result array into
free words, and then rewrite exactly one node word (bitmaps and pointers
together) or one root word. A lookup reads each word once, so it returns the
answer of the old or of the new table, never a mix. Prefixes of length 0 to 12
can cover several root entries, and each root entry is switched by its own
write.

Words that the new table no longer uses may still be read by walks that
started earlier. Before you reuse them, queue a barrier in the control
block's table-update queue, which pulses ``tbl_barrier_req`` and waits for
``tbl_barrier_done``. ``tbl_barrier_done`` pulses once every walk accepted
before or in the cycle of ``tbl_barrier_req`` has left the rotation and made
its last table read, and in the next cycle when no walk is in flight. Its
response may still be waiting in the output. With ``rsp_ready`` held high,
``tbl_barrier_done`` follows ``tbl_barrier_req`` within 220 cycles, the bound
on a lookup's answer. A second request before the answer is merged into the
first, and the answer then covers both. The control block never sends one. ``make test
T=route_barrier`` measured at most 113 cycles from request to answer with
IPv4 and IPv6 lookups offered at random.

Window accesses to a table identifier of the unit with an address past the end
of that memory, and to any other identifier, are answered with ``err`` and
change nothing. A read answers with the corrected word, and with ``err`` if
the word is uncorrectable.

Errors
~~~~~~

Every word is read through a SECDED decoder, which has a cycle of its own
ahead of the walk's step. A correctable error is corrected before the word is
used, so the lookup is neither delayed nor changed, and ``CORRECTED_COUNT``
counts the word. An uncorrectable error in any word ends the walk and answers
it with ``err``. Each error is also reported on ``ram_err``, and every answer
with ``err`` pulses ``irq_evt[IRQ_ROUTE_ERR]``.

Throughput
~~~~~~~~~~

A walk that leaves the rotation frees its slot, also when its best match lies
above its last node, because its result is read outside the rotation. The slot
takes a new walk when it next passes bank 0, so a walk holds its slot for a
whole number of rotations. An IPv4 walk to the last level leaves after 15
cycles and holds its slot for one rotation. An IPv6 walk to a /128 leaves
after 87 cycles, at position 15 of its slot, and holds the slot for five
rotations (90 cycles). Fifteen slots therefore give one IPv6 /128 lookup per
6.0 cycles. The window uses only idle bank cycles, so the rate is the same
with the window busy.

The testbench measured these rates with full tables of 16,384 IPv4 /32 and
4,096 IPv6 /128 prefixes, and it checks for every lookup that the walk reads
every level down to the last one. The lookups are offered back to back, and
the rate is taken over the accepted lookups after the first 48, which only
fill the rotation and the queues. With the window busy, the testbench wrote
node words back to back and got at least one access in every six cycles, or
wrote one node word every 18 cycles to one bank.

=====================================================  ============  =================
Traffic                                                Target        Measured
=====================================================  ============  =================
IPv6 /128, window idle                                 6.4 cycles    6.01 cycles
IPv6 /128, window writing to the node banks            6.4 cycles    6.01 cycles
IPv6 /128, window writing to bank 2 every 18 cycles    6.4 cycles    6.02 cycles
IPv6, best match above the last node, window busy      6.4 cycles    6.03 cycles
IPv4 /32, window idle                                  4.0 cycles    1.20 cycles
IPv4 /32, window writing to the node banks             4.0 cycles    1.20 cycles
=====================================================  ============  =================

Requests that meet
~~~~~~~~~~~~~~~~~~

==========================================================  ==========================================================
Meeting                                                     Outcome
==========================================================  ==========================================================
Window write and a lookup reading the same word             The lookup reads the old or the new word, never a mix
Window access and a walk on the same bank                   The walk goes first, and the access takes an idle cycle of the bank at most six cycles after it was presented
Window access and a lookup on the same root                 The lookup goes first unless the access has waited seven cycles
Window access and a result read                             The result read goes first unless the access has waited seven cycles
Barrier request and a lookup accepted in the same cycle     The barrier waits for that lookup too
Several walks finishing in one cycle                        Their result reads are served round robin, one per cycle
==========================================================  ==========================================================

Registers
~~~~~~~~~

=======  ====================  ======  =====================================================================
Offset   Register              Access  Meaning
=======  ====================  ======  =====================================================================
0x000    ``LOOKUP_COUNT``      RO      Lookups answered
0x004    ``HIT_COUNT``         RO      Lookups answered with ``hit``
0x008    ``MISS_COUNT``        RO      Lookups answered with neither ``hit`` nor ``err``
0x00C    ``EXCEPTION_COUNT``   RO      Lookups answered with ``err``
0x010    ``CORRECTED_COUNT``   RO      Table words that lookups read with a correctable error
0x014    ``STATUS``            RO      Bit 0 ``INIT_DONE``, bits 5:1 lookups still reading the tables (0 to 24)
=======  ====================  ======  =====================================================================

The counters are 32 bits and wrap. A lookup is counted when its answer enters
the output buffer. Writes to these registers are ignored, and any other
offset in the block answers with an error.
