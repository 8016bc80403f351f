Issued-prefetch tracker
=======================

The tracker (``cpf_pf_tracker``) remembers issued L1 prefetches whose fill must continue a
chain or start chains from a friendly producer. It holds 16 entries in flops, each with a valid
bit, a ``cpf_track_t`` and an age.

Entries
-------

===================  =====  ========================================================
Field                Bits   Content
===================  =====  ========================================================
valid                1      entry is live
pline                50     physical line
engine               2      engine of the request
ctx, priv            3, 2   context tag and privilege of the request
hop_valid, hop       1, 36  hop continuation
friendly             1, 34  friendly-producer trigger and its valid bit
age                  12     cycles since allocation or the last merge, saturating
===================  =====  ========================================================

An entry is 142 bits, and the tracker holds 2,272 bits (284 bytes).

Ports
-----

==================  =====  ==================================================================
Port                Cycle  Function
==================  =====  ==================================================================
fill lookup         s1     hit when a live entry holds the line, with that entry, in the same
                           cycle
duplicate check     s11    hit when a live entry holds the line, in the same cycle
allocation          s12    posted, ``tracker_queue_alloc_ready_s12`` is high when an entry is
                           free
==================  =====  ==================================================================

Both lookups see the entries as they were at the start of the cycle.

Allocation
----------

An allocation whose line is held by a live entry that is not freed in the same cycle merges
into that entry. The entry takes the continuation and the friendly trigger of the allocation
where it has none, and its age restarts. Otherwise the lowest-numbered entry that was free at
the start of the cycle is written with age zero. When every entry is live, the allocation is
refused and counted ``EV_TRACKER_FULL``, and the request that caused it has still issued. The
tracker therefore never holds one line twice.

An allocation of another context tag or privilege than the current ones, or one with a
continuation in a flush cycle, is discarded and counted ``EV_FLUSHED``.

Freeing
-------

An entry is freed at the end of a cycle in which:

* a fill lookup hits it (the first matching beat consumes it, poisoned or not),
* its age equals or exceeds ``cfg.tracker_age``, so an entry is live for
  ``cfg.tracker_age + 1`` cycles after its allocation,
* a flush is signalled and it carries a continuation,
* its context tag or privilege differs from the current ones, or its tag is invalidated.

Entries with only a friendly trigger survive a flush. A fill lookup hit wins over the other
reasons in the same cycle and is not counted. Drops by flush or context are counted
``EV_FLUSHED``, at most 15 a cycle with the rest carried into the following cycles.
