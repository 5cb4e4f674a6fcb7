Home state cache
================

Each home keeps two bits for every line it serves, dirty and cached, in a
reserved region at the top 1/256 of memory. The home state cache
(``lnc_home_state``) holds the recently used part of that region on chip so
that the home can decide on a probe within its three-cycle window. The
protocol logic of the home sits on top of it and sees only a lookup port, an
update port, a set of pins and a set of holds.

An entry holds the bits of 128 consecutive lines of one home, 256 bits in
all, which is exactly one 32-byte beat of the memory port. Line ``k`` of an
entry occupies bits ``2k+1`` (dirty) and ``2k`` (cached). The cache has
``Cfg.state_cache_entries`` entries (512 by default) in two ways, so the
default has 256 sets. The set is the low bits of the entry number and the
tag is the rest.

We chose two ways over a direct-mapped cache because a pinned entry must
not block every other entry of its set, and because two streams that happen
to map to one set would otherwise evict each other on every access. With two
ways the replacement order is exact LRU, one bit per set. More ways were not
worth it: every lookup reads all ways in parallel to meet the two-cycle
latency, so each extra way adds a full row read to every lookup.

Storage
-------

Every lookup reads a row in the same cycle in which updates and fills may
write other rows, so the bits and tags sit in one-read, one-write RAMs
(``lnc_sram_1r1w``). Their write mask also lets an update write two bits
without a read-modify-write. On ASAP7 the bit arrays map to 16
``fakeregfile_128x64`` macros, which is less area than the 256x256
one-port macros that a one-port array of the same size would use.

===============  =========================  ======================================
array            organization               contents
===============  =========================  ======================================
bits, way 0, 1   256 x 256 each, 2-bit      the line bits of each entry
                 write lanes
tags             256 x (2 x tag width),     both ways' tags of a set (10 bits each
                 one lane per way           in the default configuration)
valid            flops, 2 x 256             entry present
modified         flops, 2 x 256             entry written since its fill
replacement      flops, 256                 way to replace next
===============  =========================  ======================================

The RAM models return unknown data when a row is read and written in the
same cycle. We avoid that case rather than bypass it, as described under
updates below.

Ports
-----

==========================  =====  ==========================================
port                        dir    description
==========================  =====  ==========================================
``clk_i``, ``rst_ni``       in     clock, asynchronous active-low reset
``lookup_valid_i``          in     look up the bits of ``lookup_line_i``
``lookup_line_i``           in     line address (``line_addr_t``)
``lookup_urgent_i``         in     a miss of this lookup may evict a pinned entry
``result_valid_o``          out    result of the lookup made two cycles earlier
``result_hit_o``            out    the entry is present and the bits are valid
``result_dirty_o``          out    dirty bit, zero without a hit
``result_cached_o``         out    cached bit, zero without a hit
``result_pinned_o``         out    the miss started no fill only because pins keep
                                   every way it could have taken
``update_valid_i``          in     write the bits of ``update_line_i``
``update_line_i``           in     line address
``update_dirty_i``          in     new dirty bit, never set together with
                                   ``update_cached_i``
``update_cached_i``         in     new cached bit
``pin_valid_i[MaxPins]``    in     pin slot in use
``pin_line_i[MaxPins]``     in     any line of the entry to keep
``hold_valid_i[Holds]``     in     hold slot in use
``hold_line_i[Holds]``      in     any line of the entry to keep, even for an
                                   urgent lookup
``mem_cmd_valid_o``         out    command to the memory port
``mem_cmd_ready_i``         in     memory port takes the command
``mem_cmd_o``               out    ``mem_cmd_t``, always with ``state_entry`` set
``mem_done_valid_i``        in     completion for this unit, always taken
``mem_done_i``              in     ``mem_done_t``
``init_done_o``             out    the state region has been zeroed
``fill_error_o``            out    one-cycle pulse, a fill read returned an error
``write_error_o``           out    one-cycle pulse, a write returned an error
``error_addr_o``            out    address of the entry behind the pulse
==========================  =====  ==========================================

=====================  =======  ===============================================
parameter              default  meaning
=====================  =======  ===============================================
``Cfg``                         configuration, uses ``num_homes``,
                                ``mem_bytes_log2`` and ``state_cache_entries``
``mem_cmd_t``,                  memory port structs
``mem_done_t``
``HomeIndex``          0        home number, selects the home's lines and its
                                part of the state region
``NumFills``           4        fills in flight, each with its own memory tag
``MaxPins``            4        pin slots
``Holds``              4        hold slots
``UpdateWindow``       2        cycles after a hit in which its entry may be
                                updated
``UpdateQueueDepth``   2        updates waiting for a free write cycle
``TagBase``            0        first memory tag of the fill slots
=====================  =======  ===============================================

Every lookup, update, pin and hold must name a line of this home inside memory
(line address bit 1 equal to ``HomeIndex`` when there are two homes, and no
address bit at or above ``Cfg.mem_bytes_log2``). Assertions check it.

Lookups
-------

A lookup can be made in every cycle and its result appears exactly two
cycles later. The lookup line indexes the RAMs directly, so
``lookup_line_i`` should come from a register.

=====  ====================================================================
cycle  action
=====  ====================================================================
t      tags and both ways' rows of the set are read
t+1    tag compare, bit select, bypass of queued updates, victim choice on a
       miss
t+2    ``result_valid_o``, ``result_hit_o`` and the bits are shown from
       registers
=====  ====================================================================

A lookup made in cycle t sees every update made in cycle t or earlier. An
update made in cycle t+1 or t+2 is not reflected in that result. For a probe
seen at t this gives the bits at t+2 for the decision, and the update at t+3
is seen by the next probe of the same line and parity, which looks up at
t+3.

``result_hit_o`` low means only that the bits are not available now, and the
caller nacks. This happens in these cases:

* the entry is not present (a fill is started unless one of the next cases
  holds),
* a fill or write-back of the entry is still in flight,
* no fill slot is free, or both ways of the set are pinned, held, reserved
  for fills or protected by recent hits or queued updates,
* initialization has not finished,
* the row was written in the cycle it was read (an install into the set, or
  a queued update forced out of a full queue).

A second miss to an entry whose fill is in flight never starts another fill.

Updates
-------

An update may write any line of an entry that was shown hit in the cycle of
the update or in the ``UpdateWindow - 1`` cycles before it. With the default
window of 2, a hit shown in cycle c allows updates in cycles c and c+1. An
update outside the window is a caller error, which an assertion reports and
the design drops. The cache in turn never evicts an entry during that window.

Updates enter a queue and are written one per cycle from its head. The head
waits while a lookup reads its set, because that read would return unknown
data. When the queue is full, the head is written anyway, and the lookup of
that cycle reports no hit if it hit the written way. Lookups compare their
line against every queued update, newest last, which keeps the bypass
window above.

The queue is a ring of ``UpdateQueueDepth`` entries with a read and a write
pointer. An update stays in the entry it was written to until it leaves, so
the decision whether the head may write, which depends on the set of the
lookup arriving in the same cycle, moves only the read pointer and a valid
bit.

Misses and fills
----------------

On a miss we choose the victim in the compare cycle. An empty way that no
fill has reserved is taken first, then the least recently used way, then the
other way. A present way can be the victim only if it is not pinned or held,
was not shown hit within the update window, has no queued update and was not
written in the cycle it was read. An urgent lookup that finds no such way may
then take a pinned way under the same conditions, the least recently used
first. The victim is invalidated at once and its
row, captured from the lookup read, goes into the fill slot. A victim that
was updated since its fill is written back, and a clean one is dropped.
Whether the victim holds a line with both bits set is found from each way's
row in parallel with the tag compare and picked with the victim way.

Each fill slot issues the victim's write-back first, merged as described
under errors below where it needs it, and then the read of the new entry. The read data lands in the slot and is installed in the next
cycle that the way's write port is free. A read that fails is issued again,
up to four reads in all, as described under errors below. A new fill of an
entry waits until any write-back of that entry has completed, so the unit
does not rely on the memory port's read-after-write check. An entry
installed in cycle i hits for lookups made in cycle i+1 or later.

Pins and holds
--------------

A pin slot holds any line of an entry. A valid pin takes effect for lookups
made in the cycle it is first presented and later, and a pinned entry is then
not chosen as a victim unless the lookup is urgent. A pin does not start a
fill. The caller's lookup does that, and once the entry is installed it
stays. If both ways of a set hold pinned entries, other entries of that set
cannot be filled until a pin is released or an urgent lookup takes a pinned
way.

A hold works like a pin, takes effect at the same time, and is never given
up, not even for an urgent lookup. The home pins the entries of its
escalation records and holds the entries that its block buffers wait for,
and it marks a buffer's lookup urgent once every buffer is stuck behind
pins, which it learns from ``result_pinned_o`` (Home document, section
Incoming blocks and notices). A caller that holds both ways
of a set must release one before it can expect a third entry of that set to
fill.

State region and memory traffic
-------------------------------

With two homes, the state region of ``2^(M-8)`` bytes (``M`` is
``Cfg.mem_bytes_log2``) is split so that each home's entries have address
bit 7 equal to the home number, because a home's memory controller only sees
lines whose line address bit 1 matches its home. Entry ``e`` of home ``h``
sits at::

  state_region_base + (e[high:2] << 8) + (h << 7) + (e[1:0] << 5)

With one home it is ``state_region_base + (e << 5)``. The entry of a line is
its line number within the home divided by 128, where the line number within
the home drops line address bit 1 when there are two homes. For example, with
the default 4 GiB memory the region starts at ``0xFF00_0000``, and entry 5 of
home 1 is at ``0xFF00_01A0``.

Commands carry ``state_entry`` set and one 32-byte beat. A write puts the
entry in ``data[255:0]`` and sets ``mask[31:0]``. A read has zero data and
mask, and its completion returns the entry in ``data[255:0]``. Fill reads and
write-backs use tag ``TagBase`` plus the slot number, so the read and the
write-back of one slot can be outstanding together and are told apart by
``mem_done_t.write``. Completions may return in any order, and every
completion is taken in the cycle it is offered.

Initialization
--------------

After reset the unit writes zeros to every entry of the home's part of the
region, ``2^(M-14)`` writes with two homes (262,144 in the default
configuration) and ``2^(M-13)`` with one. These writes use all 16 tags in
turn, one outstanding write per tag, and are the only commands issued during
initialization. ``init_done_o`` rises after the last write has completed.
Until then every lookup reports no hit and starts no fill, and updates are
not allowed. The cache starts empty, with every valid bit clear.

Errors
------

A fill read that returns an error installs no bits. The slot issues the
read again, and until a read succeeds the entry counts as a fill in flight,
so every lookup of its lines misses and the home nacks the probe. Any line
of the entry may be owned by a node or by nobody, and bits of our own
choosing would be wrong for one of the two.

After the fourth failed read the slot gives up. It lands a row with both
bits of every line set and installs it like a read, which frees the slot,
its memory tag and its reserved way for other entries. The home never
writes that combination (an update with both bits set is a caller error,
which an assertion reports), and it reads such a line as unknown. The
entry is installed clean. If it leaves the cache still clean, it is
dropped and memory keeps the bits it holds, which are still right for
every line. A later miss reads the entry again with four new attempts.

The home does update unknown lines, when a node hands such a line back,
and each update gives the line known bits. An entry that is modified and
still holds a line with both bits set is merged when it is evicted. The
slot first reads the victim entry, with the same four attempts and error
pulses as a fill read. A good read replaces every line of the captured row
that still has both bits set with memory's bits, and leaves every other
line as it was. The slot then writes the row back and reads the new entry
as usual. If all four merge reads fail, the slot writes back only the
bytes of the captured row that hold a known line. A byte holds four lines,
so an unknown line whose byte holds no known line keeps memory's bits, and
only the unknown lines that share a byte with a known one are written with
both bits set and come back unknown from every later fill.
The victim's lookups miss from the eviction until its write-back completes,
as for any victim that is written back, so no update can reach the row
while the slot merges it. For example, with the four default fill
slots and four entries whose reads all fail, a fifth entry waits at most for
the first of the four slots to finish its fourth read.

A write that returns an error, whether a write-back or a zeroing write, is
only reported. The entry then holds whatever memory kept, and the next fill
returns that. Both kinds of error raise the matching pulse one cycle after
the completion, with the entry's address on ``error_addr_o``.

Timing
------

Synthesis of ``lnc_home_state`` alone at the ASAP7 slow corner, with a
2.22 ns clock, 0.6 ns input and output delays and the ``fakeregfile``
macros, met timing with 17,630 cells of which 3,062 are registers. The
latest path runs from the compare-stage line register through the miss and
victim logic into the fill slot state. Place and route has not been run on
this unit.

In a later synthesis of the whole home (``lnc_home``) with the block's
synthesis script and constraints, this unit's latest path ran from the
stop's view through the set compare of the lookup and the head write
decision into the write enable of a bit array, with 435 ps of slack. The
queued updates themselves do not depend on that decision, because it moves
only the ring's read pointer.

Verification
------------

The testbench in ``dv/home_state`` drives random lookups, updates within the
update window and pins. Phases over every entry of the home, two to four
times what the cache holds, alternate with phases over a quarter of the
cache. Its memory
model takes commands with random backpressure, completes them out of order
after a random latency, injects read and write errors, and applies writes
only at completion, so any ordering the unit relies on must be its own. The
reference is an array of every line's two bits written from the rules above.

Every hit is checked against the reference. Every write-back is checked line
by line, and every clean fill must read back the reference. The model also
checks that initialization writes each entry exactly once with zeros and
reads nothing, that no command overlaps an outstanding one for the same
entry, that a held entry seen present is never filled again, that a pinned
one is filled again only after an urgent lookup of its set, that an entry
whose read failed is read again before any of its lines hits, unless four
reads in a row failed, and that its lines then hit with both bits set, that
such an entry is never written back, that the error pulses carry the right
address, and that no entry of the small working set misses more than 40
times in a row. Updates never set both bits. Resets are applied at random
points, some during initialization, and a lookup is made in the first cycle
after reset and in the first cycle after initialization. A final sweep looks
up random lines until each hits.

The stuck-set case pins two entries of one set, and then 40 plain lookups of
a third entry of that set must neither hit nor read it, while urgent lookups
of it must hit, and afterwards the two pinned entries must not both hit. It
then holds that third entry and fills two other entries of the set, and the
held entry must still hit without being read again.

The dead-entry case makes as many entries fail every read as there are fill
slots, and looks up a line of each, so that their reads hold every slot.
A line of one more entry must then hit within four read times plus margin,
and each failing entry must hit with both bits set after exactly four
reads. The failing entries keep failing in the traffic that follows. A copy
of the unit whose slots retry without limit fails both dead-entry tests,
with the extra entry never hitting.

==========================  ======================================================
test                        configuration and stimulus
==========================  ======================================================
``small_random``            32 entries, 1 MiB memory, two homes (home 1)
``small_errors_resets``     as above, 2% errors, 4 resets, pins
``small_slow_memory``       25% ready, latency up to 120 cycles, pins
``small_update_storm``      a lookup every cycle, updates after 90% of hits
``small_many_resets``       25 resets, 1% errors, short phases
``small_fill_errors``       15% errors, pins
``small_stuck_set``         the stuck-set case first, then random holds, and 10% of
                            lookups urgent
``one_home_random``         one home, 8 entries, 2 fill slots, 2 pins, window 3,
                            queue depth 1, tag base 5
``one_home_errors_resets``  as above, 3% errors, 4 resets
``one_home_stuck_set``      the stuck-set case, holds, 20% of lookups urgent, 2% errors
``small_dead_entries``      the dead-entry case with four entries, then traffic with pins
                            and 1% errors
``one_home_dead_entries``   the dead-entry case with two entries, then traffic with pins,
                            holds and urgent lookups
``small_merge_unknown``     given-up entries evicted with updates and good merge reads,
                            with every merge read failing, and with no update, lookups
                            of the victim and the new entry watched
``one_home_merge_unknown``  the same with one home
``small_revive_random``     random traffic that updates given-up entries, 25% errors
``large_random``            512 entries, 16 MiB memory (1,024 entries per home)
``large_fast_memory``       as above, memory always ready, latency up to 2
``default_init_reset``      default configuration, two full initializations
==========================  ======================================================

Every write-back is checked line by line against the bench's own merge
of the cached row with memory, and a write-back after four failed merge
reads against the byte enables of the bytes that hold a known line.

All eighteen tests pass in the simulator. The simulator runs the
list in a few seconds. Verilator spends most of its time building the four
test tops.
