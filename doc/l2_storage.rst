L2 storage units
================

A node keeps its cache state in five storage units: the data array
(``lnc_l2_data``), the core-side tags (``lnc_l2_tags``), the snoop-side dual
tags (``lnc_dual_tags``), the counting presence filter
(``lnc_presence_filter``) and the write-back buffer (``lnc_wb_buffer``). The
request engine and the snoop unit own every policy decision. These units
store, compare and keep their own accesses in order, and nothing more.

Every unit takes ``Cfg`` and derives its shape from ``l2_sets``,
``l2_ways``, ``wb_entries`` and ``filter_counters``, so one RTL builds the
full 128 KiB L2, the 16 KiB layout size and the proof size:

=====================  ============  =============  ===========
                       ``Default``   ``Layout``     ``Formal``
=====================  ============  =============  ===========
sets x ways            256 x 8       32 x 8         4 x 2
line tag bits          26            29             32
data banks             8 x 256       2 x 128        2 x 4
filter counters        16,384        2,048          16
tag hash bits          6             6              2
write-back entries     4             4              2
=====================  ============  =============  ===========

A set index is line address bits ``[SetWidth-1:0]`` and the line tag is
everything above. Bit 0 of the set index is the probe parity, so it also
picks the dual-tag bank.

Every unit resets asynchronously on ``rst_ni``. The units that keep tags or
counters in RAM start a walk on reset that writes every word, and they
refuse writes until it ends, so nothing depends on what a RAM holds at
power-up. The power manager runs the same walk with ``clear_i`` for a
cold-tag wake. ``clear_i`` acts at the end of its cycle: an access accepted
in that cycle completes against the old contents, and its effect is then
wiped. ``clear_busy_o`` is high from the cycle after reset or ``clear_i``
for one cycle per word walked, and ``clear_done_o`` pulses in the cycle
after the last one.

All RAMs go through ``lnc_sram_1p`` or ``lnc_sram_1r1w``. The wrapper picks
flops or macros from the array's size, and at full size every array
described below maps to macros.

Data array
----------

The 2,048 lines sit in one-port RAM banks chosen by the low way bits. At
full size each way has its own bank of 256 lines (two ``fakeram7_256x256``
macros). For smaller builds we use fewer, deeper banks (at least two, and
at least 128 lines each where the size allows), because a 32-line bank
would leave most of every macro empty. Way *w* of set *s* sits in bank ``w mod B`` at
row ``s x (ways / B) + w / B``, where *B* is the bank count.

The core side and the snoop side each offer one access per cycle. They go
ahead together when they name different banks. When they name the same
bank, the snoop read wins, ``core_ready_o`` is low and ``bank_conflict_o``
is high. The snoop side has no ready signal and is never refused. The L2
pipeline uses only the core side, one line read or write per cycle from its
compare stage, and reads owner replies through it too, so it never meets a
bank conflict.

Requests are registered before they reach the RAMs, so read data comes out
two cycles after the request is accepted, combinationally from the RAM
through the bank multiplexer. A line write is in the RAM for every read
accepted in a later cycle.

=======================  ====  =========================================
port                     dir   meaning
=======================  ====  =========================================
``core_valid_i``         in    core-side request
``core_ready_o``         out   request accepted this cycle
``core_write_i``         in    write (line or word), else line read
``core_word_i``          in    with ``core_write_i``: word write
``core_set_i``           in    set
``core_way_i``           in    way
``core_wdata_i``         in    line for a line write
``core_word_index_i``    in    64-bit word within the line (0 to 7)
``core_word_data_i``     in    word for a word write
``core_byte_enable_i``   in    bytes of the word to write
``core_rvalid_o``        out   core read data valid (two cycles after)
``core_rdata_o``         out   core read data
``snoop_valid_i``        in    snoop-side line read
``snoop_set_i``          in    set
``snoop_way_i``          in    way
``snoop_rvalid_o``       out   snoop read data valid (two cycles after)
``snoop_rdata_o``        out   snoop read data
``bank_conflict_o``      out   a core-side access lost its bank to a snoop
=======================  ====  =========================================

A core request must stay valid, with the same command, set and way, until
it is accepted.

Word writes
~~~~~~~~~~~

AMOs and store-conditionals write one 64-bit word with byte enables. The
macros have no write mask, so we do the read-modify-write inside the unit
rather than leave it to the caller.
A word write accepted in cycle *c* reads its line in *c+1*, merges in *c+2*
and holds the merged line from *c+3* until it wins a cycle in which no
snoop read takes its bank. That write goes ahead of any new core request,
and ``bank_conflict_o`` is high in each cycle the snoop side takes the bank
from it. The core port stays not ready from *c+1* until the cycle after the
merged line is written, so a word write costs at least four cycles of the
core port.

A snoop read of the same line accepted while the word write is in flight
returns the merged line from the holding register. Every read therefore
sees every write accepted in an earlier cycle, word writes included.

Core-side tags
--------------

Each way has its own RAM of ``l2_sets`` entries (``lnc_sram_1r1w``) holding
the line tag, the state (``line_state_e``), the L1-presence bit ``l1``, the
bit ``l1_dirty`` (the L1 may hold the line modified) and the epoch of an
owed recall. A lookup reads all ways of one set, and a write touches only
its way's RAM, so a read and a write may go ahead in the same cycle. At the
layout size each way RAM is 32 x 37 bits and stays in flops.

A lookup accepted in cycle *c* reads the RAMs in *c*, compares in *c+1* and
shows its registered result in *c+2*. The result reflects every write
accepted up to and including cycle *c+1*: the writes of *c* and *c+1*,
which the RAM read cannot see, are laid over the read data before the
compare. The write of *c+1* is decided late in that cycle, so its own tag
compare is made beside the compare of the read data, and the write's valid
only picks between the two. A way hits when its state is not I and its tag
matches. A way matches when its tag matches and it is either valid or
still marked as held by the L1, which is how an owed recall finds its way.
No set may hold a line in two valid ways (this is asserted). Both ports are
refused during the walk, which writes zero (tag 0, state I, no L1 bits)
into every way, one set per cycle.

===========================  ====  ========================================
port                         dir   meaning
===========================  ====  ========================================
``lookup_valid_i``           in    lookup request
``lookup_ready_o``           out   lookup accepted (low during the walk)
``lookup_line_i``            in    line address
``result_valid_o``           out   result of the lookup accepted two
                                   cycles earlier
``result_line_o``            out   its line address
``result_hit_o``             out   the line is present and valid
``result_hit_way_o``         out   way that holds it
``result_hit_state_o``       out   its state, I on a miss
``result_match_o``           out   ways whose tag matches and that are
                                   valid or held by the L1
``result_tags_o``            out   tag of every way of the set
``result_states_o``          out   state of every way
``result_l1_o``              out   L1-presence bit of every way
``result_l1_dirty_o``        out   L1-dirty bit of every way
``result_epoch_o``           out   recall epoch of every way
``write_valid_i``            in    write of one way
``write_ready_o``            out   write accepted (low during the walk)
``write_line_i``             in    line address (set and tag)
``write_way_i``              in    way
``write_state_i``            in    new state
``write_l1_i``               in    new L1-presence bit
``write_l1_dirty_i``         in    new L1-dirty bit
``write_epoch_i``            in    new recall epoch
===========================  ====  ========================================

The whole set comes back with every result, so the flush walk and the
eviction path can read any way without a second access.

Replacement
~~~~~~~~~~~

The L2 pipeline keeps the pseudo-LRU state (``lnc_l2_plru``) and chooses
victims at its compare stage. Each set has a tree of ``ways - 1`` bits in
flops (1,792 bits at full size). Node 1 is the root and node *n* has
children *2n* (lower half of its ways) and *2n+1* (upper half). A set bit
means the victim lies in the upper half. A touch walks from the root to
the touched way and points every node on the way away from it. A touch
is decided late in the compare stage, so the touched tree is registered
and written into its set a cycle later, and until then every read of that
set takes the registered tree. A victim chosen in the next cycle therefore
already sees the touch.

The victim is chosen in this order:

1. A way in ``victim_exclude_i`` is never chosen. If every way is
   excluded, ``victim_valid_o`` is low.
2. Otherwise the lowest-numbered free way (``victim_free_i``) that is not
   excluded.
3. Otherwise the way the tree points at. At each node the walk follows the
   bit unless that half holds no eligible way, in which case it takes the
   other half.

For example, with all eight ways valid and a zeroed tree, the victim is way
0. A touch of way 0 sets nodes 1, 2 and 4, and the next victim is way 4.
The pipeline excludes ways that owe a recall or have one in flight, and
ways the L1 holds unless no other way is left.

Dual tags
---------

The snoop-side copy of the tags is split into an even and an odd bank by
line parity, ``l2_sets / 2`` sets each, and each bank has its own read port
and write port. A bank is one one-port RAM that holds a whole set in one
word, with a write lane per way. The macros have no write mask, so each way
lane is widened to whole macro columns (64 bits at full size, where the
wrapper picks ``fakeram7_128x64``) and a one-way write is a single access.
A build in which the lanes would still split a column stops at elaboration.
At full size a bank is eight macros, 16 for the pair.

A read in cycle *t* returns every way's tag and state in *t+1*, with
``read_valid_o`` high. The snoop pipeline drives ``read_valid_i`` only when
the presence filter's counter was nonzero, so an unread bank costs nothing.
Reads during the walk return every way in state I with tag 0.

Writes go into a per-bank buffer (``WriteBufferDepth``, default 4). A read
always takes the RAM, and the oldest buffered write drains in any cycle in
which its bank is not read, one write per cycle. A read sees every write
accepted before it. Buffered writes to the read set replace the RAM data of
their way at the output, the newest entry winning, so a write never has to
reach the RAM first. A write accepted in the same cycle as a read is not
seen by that read.

``write_ready_o`` comes from flops and is low while the buffer is full or
the walk runs. It is a credit, not a handshake: the caller must not offer a
write while it is low, and an assertion checks this. In the snoop pipeline
a bank is read at most once per frame, which leaves two drain cycles in
three.

========================  ====  ==========================================
port (per bank *b*)       dir   meaning
========================  ====  ==========================================
``read_valid_i[b]``       in    read the set of ``read_line_i[b]``
``read_line_i[b]``        in    line address, parity must be *b*
``read_valid_o[b]``       out   read data valid (one cycle after)
``read_tags_o[b]``        out   tag of every way
``read_states_o[b]``      out   state of every way
``write_valid_i[b]``      in    write of one way
``write_ready_o[b]``      out   room for one write (credit)
``write_line_i[b]``       in    line address, parity must be *b*
``write_way_i[b]``        in    way
``write_state_i[b]``      in    new state
========================  ====  ==========================================

Presence filter
---------------

A counter counts the ways of one set that hold lines whose tag and set
hash to the counter, so it never exceeds ``l2_ways`` (8). Counters are four
bits. The hash takes the line tag in pieces of ``HashWidth`` bits, where
``HashWidth`` is ``log2(filter_counters / l2_sets)``. At full size, where
the tag is line address bits 33 to 8 and a filter half sees the set as
``line[7:1]``, it is

.. code-block:: text

   fold   = tag[5:0] ^ tag[11:6] ^ tag[17:12] ^ tag[23:18] ^ {4'b0, tag[25:24]} ^ line[6:1]
   spread = rotl(tag[11:6], 3) ^ rotl(tag[17:12], 4) ^ rotl(tag[23:18], 5) ^ {4'b0, tag[25:24]}
   hash   = (fold x (2 fold + 1) mod 64) ^ spread

where ``rotl`` rotates left within six bits. In general, piece *k* of the
tag (piece 0 at the bottom, the top piece padded with zeros) is rotated by
*k* + 2 modulo ``HashWidth`` in the spread, piece 0 stays out of it, and
the fold starts from the low ``HashWidth`` bits of the set, padded with
zeros where the set is narrower. The counter number is
``{line[0], set[7:1], hash}``, so the even half holds counters 0 to 8,191
and the odd half the rest.

We don't use a plain XOR fold of the tag, because it fails on streams. A
node that reads consecutive lines keeps one tag for a whole pass over the
sets and then steps it by one, and its L2 holds the last eight tags of
every set. When another node streams through the same sets at about the
same pace, the two folds keep a fixed XOR distance, so a stream whose
hashes fall among the other node's resident tags stays there, and that
node reads its banks for most of the stream's probes. The map
``x(2x + 1) mod 2^HashWidth`` is a permutation but not linear in XOR, so the
distance between two streams' hashes changes with every tag step and, with
the set in the fold, from set to set. The spread adds a second view of
the upper pieces, so two tags that differ only where the fold cancels
still land on different counters in most sets.

The hash is computed from the probe's line, which comes straight from the
ring stop's header register, or from the registered update line, and it is
registered before use, so the six-bit multiply has the whole cycle.

Probe reads and updates must both be served in every cycle. Each set owns
one word of 64 counters in a one-read, one-write counter RAM (256 x 256
bits at full size), and a second one-read, one-write RAM keeps a nonzero
bit for every counter (256 x 64 bits). Probes read only the bit RAM and
updates read only the counter RAM, and the update pipeline writes both.
We pay 16 Kbit for the bit RAM, a quarter more storage, and in exchange no
update ever waits for a probe.

An update accepted in cycle *c* reads its word in *c*, adds or subtracts
one in *c+1* and writes both RAMs in *c+2*. The word being written and the
word written one cycle earlier are forwarded by set to a younger update
and to a probe read. Back-to-back updates of one counter, or of one set,
therefore chain correctly, and the RAM's undefined data on a read of the
row being written is never used. A read accepted in cycle *t* answers
``present_o`` in *t+1*. It reflects every update accepted before *t*, but
not one accepted in *t*.

The walk zeroes one word per cycle in both RAMs, 256 cycles at full size.
Reads during the walk answer not present, and ``update_ready_o`` is low.
Like the dual-tag writes, an update is offered only while
``update_ready_o`` is high. Assertions check that no increment passes
``l2_ways`` and no decrement goes below zero.

==========================  ====  ========================================
port                        dir   meaning
==========================  ====  ========================================
``read_valid_i``            in    probe read
``read_line_i``             in    line address
``present_o``               out   counter nonzero (one cycle after)
``update_valid_i``          in    counter update
``update_ready_o``          out   updates taken (low during the walk)
``update_line_i``           in    line address
``update_increment_i``      in    1 for a fill, 0 for an eviction
==========================  ====  ========================================

Write-back buffer
-----------------

The buffer holds ``wb_entries`` evicted lines, each with its line address
and 512 bits of data, in flops (four entries at full size). Every output
is combinational from the entry flops. An allocation takes the lowest free
entry and reports its number on ``alloc_entry_o`` in the same cycle.
``alloc_ready_o`` is low when every entry is held. Lookups compare their
line with every valid entry in parallel. ``NumLookups`` ports (default 2)
serve the snoop pipeline and the core side.

An entry allocated in cycle *c* is seen by lookups from *c+1*. An entry
freed in *c* still hits in *c* and is free from *c+1*. An allocation and a
free may share a cycle, and the freed entry is not handed out again in that
cycle. The caller must never allocate a line the buffer already holds, and
must free only held entries. Both rules are asserted.

=====================  ====  ==============================================
port                   dir   meaning
=====================  ====  ==============================================
``alloc_valid_i``      in    allocate an entry
``alloc_ready_o``      out   an entry is free
``alloc_line_i``       in    line address
``alloc_data_i``       in    line data
``alloc_entry_o``      out   entry taken by the allocation
``lookup_line_i[k]``   in    line to look up
``lookup_hit_o[k]``    out   the line is held
``lookup_entry_o[k]``  out   entry that holds it
``read_entry_i``       in    entry to read
``read_line_o``        out   its line address
``read_data_o``        out   its data
``free_valid_i``       in    release an entry
``free_entry_i``       in    entry to release
``valid_o``            out   held entries
=====================  ====  ==============================================

Latencies at a glance
---------------------

=====================  ===========================  ==============================
unit                   access                       result
=====================  ===========================  ==============================
data array             read accepted in *c*         data in *c+2*
data array             word write accepted in *c*   core port free from *c+4* at
                                                    the earliest
core-side tags         lookup accepted in *c*       registered result in *c+2*
dual tags              read in *t*                  data in *t+1*
presence filter        read in *t*                  ``present_o`` in *t+1*
write-back buffer      lookup, read                 same cycle
walks                  reset or ``clear_i``         one cycle per set (tags,
                                                    filter), per bank set
                                                    (dual tags)
=====================  ===========================  ==============================

Verification
------------

Each unit has a self-checking testbench in ``dv/l2_storage``. The top
module runs the unit at the full, layout and proof sizes side by side, and
prints ``TEST PASSED`` once every instance has finished without an error.
The references are behavioral models written from the rules above, not
from the RTL: a line map for the data array, set arrays with a range-based
pseudo-LRU tree for the tags, per-bank set arrays with a buffer-occupancy
count for the dual tags, a model cache of resident lines whose counts are
derived per set and hash (with the hash coded bit by bit, not piece by
piece) for the filter, and an entry table for the write-back buffer. Data
comes from ``$urandom`` on the seed in the test list.

Each run mixes phases of light and heavy traffic with address windows of a
few sets and ways, so accesses meet on one line, one bank and one counter.
It resets the unit in mid-traffic at least once, and after every reset
offers an access in the first cycle out of reset. The tags, dual tags and
filter runs also issue ``clear_i`` at random. Port timing is checked
exactly against the model: ready and conflict signals, walk length and
done pulse, and the dual-tag credit. A run fails if it checks fewer than a
set number of interesting events, for example tree-chosen victims, reads
soon after a write, buffer-full cycles, counters reaching the way count or
word writes. A watchdog of 200,000 cycles ends a hung run.

The RAM wrapper is built with its macro models in these tests, so the full
and layout sizes run on the same macro tiling as the layout flow.

======================  ============================  ==============  ==========
test                    top                           seeds           cycles
======================  ============================  ==============  ==========
``l2_data_*``           ``tb_lnc_l2_data``            1, 6151, 90917  20k, 80k
``l2_tags_*``           ``tb_lnc_l2_tags``            1, 3307, 52361  20k, 80k
``dual_tags_*``         ``tb_lnc_dual_tags``          1, 9091, 27449  20k, 80k
``presence_filter_*``   ``tb_lnc_presence_filter``    1, 4027, 61603  20k, 80k
``wb_buffer_*``         ``tb_lnc_wb_buffer``          1, 7717, 33013  20k, 80k
======================  ============================  ==============  ==========

All 15 tests pass in the simulator and in Verilator. The five units pass
Verilator ``-Wall`` and slang lint at all three sizes and the elaboration
check at full size. Synthesis, timing and line coverage have not been run
on these units yet. The critical paths expected are the tag compare and
victim choice after the way RAMs (a 26-bit compare and a three-level tree
walk), the dual-tag output multiplexer after the bank RAM, and the data
array's bank multiplexer feeding the caller directly.
