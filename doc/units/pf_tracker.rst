Issued-prefetch tracker
=======================

The tracker (``cpf_pf_tracker``) remembers issued L1 prefetches whose fill must continue a
chain or start chains from a friendly producer. It holds 16 entries in flops, each with a valid
bit, a ``cpf_track_t`` and an age, and a 4-bit age timer shared by all entries.

Entries
-------

===================  =====  ==========================================================
Field                Bits   Content
===================  =====  ==========================================================
valid                1      entry is live
pline                50     physical line
trigger.kind         1      hop continuation or friendly-producer trigger
trigger.index        7      correlation-table entry to read at the fill
trigger.cpc, pctag   10, 6  key checked when that entry is read
trigger.width, sign  2, 1   producer load width and sign
trigger.detail       10     hop: byte offset 6 and remaining budget 4, friendly:
                            qualifying-word mask 8 (two spare bits)
age                  8      ticks of the age timer since allocation or the last merge
===================  =====  ==========================================================

An entry is 96 bits. With the age timer the tracker holds 1,540 bits (192.5 bytes). The
registered copy of the previous context tag and privilege (5 bits) is pipeline state.

An entry keeps no context tag or privilege. An allocation is taken only under the current ones,
and a change of either drops every live entry, so every live entry belongs to the tag and
privilege registered from the previous cycle. The tracker compares the broadcast with that copy
to drop its entries, and returns the copy with the entry found by a fill lookup.

An entry carries exactly one trigger. Every allocation brings one, and a fill that finds a hop
continuation never uses a friendly trigger, so the two share one field. The engine of the
request is not kept, because the kind tells a correlation hop from a baseline request.

Ports
-----

==================  =====  ==================================================================
Port                Cycle  Function
==================  =====  ==================================================================
fill lookup         s1     hit when a live entry holds the line, with that entry, in the same
                           cycle
entry lines         s11    valid bit and line of every entry, straight from the flops, for
                           the queue's duplicate check
allocation          s12    posted, ``tracker_queue_alloc_ready_s12`` is high when an entry is
                           free
==================  =====  ==================================================================

The fill lookup and the queue's duplicate check both see the entries as they were at the start
of the cycle. The duplicate check is made in the queue (``cpf_queue_response``), because the
translated line arrives from the DTLB late in the cycle and its result drives the request
register, so a compare in the tracker would place one combinational path across both units.

Allocation
----------

An allocation whose line is held by a live entry that is not freed in the same cycle merges
into that entry, and the entry's age restarts. An entry that holds a friendly-producer trigger
takes the continuation of an allocation that carries one, and otherwise keeps its own trigger.
An allocation that merges nowhere is written with age zero into the lowest-numbered entry that
was free at the start of the cycle. When every entry is live, the allocation is
refused and counted ``EV_TRACKER_FULL``, and the request that caused it has still issued. The
tracker therefore never holds one line twice.

An allocation of another context tag or privilege than the current ones, or one with a
continuation in a flush cycle, is discarded and counted ``EV_FLUSHED``.

Freeing
-------

An entry is freed at the end of a cycle in which:

* a fill lookup hits it (the first matching beat consumes it, poisoned or not),
* its age expires (see Age),
* a flush is signalled and it carries a continuation,
* its context tag or privilege differs from the current ones, or its tag is invalidated.

Entries with a friendly-producer trigger survive a flush. A fill lookup hit wins over the other
reasons in the same cycle and is not counted. Drops by flush or context are counted
``EV_FLUSHED``, at most 15 a cycle with the rest carried into the following cycles.

Age
---

The age timer counts every cycle from reset and ticks once in 16 cycles. Allocation and merge
clear an entry's age, and every tick adds one. Let A be ``cfg.tracker_age`` divided by 16 and
rounded down (bits 11 to 4). An entry expires in the cycle of a tick that finds its age at A or
above, which is the (A + 1)-th tick after its allocation or last merge. Depending on the timer
phase, an entry is therefore live for between 16 A + 1 and 16 A + 16 cycles. The reset value
1024 gives 1,025 to 1,040 cycles, never fewer than the ``cfg.tracker_age`` + 1 cycles of an
exact count. When ``cfg.tracker_age`` is lowered, every entry whose age already reaches the new
A expires at the next tick.
