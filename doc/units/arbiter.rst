Arbiter
=======

The arbiter (``cpf_arbiter``) takes prefetch candidates from seven inputs and passes at most
one a cycle to the prefetch queue. Inputs 0 to 3 are the four chain contexts of the
correlation engine, input 4 is the stride engine, 5 the stream engine and 6 the spatial engine.
The engine of an input is fixed by the input, not by the candidate's ``engine`` field, and
selects the enable and the priority. The requester ID selects the accuracy class. It is the
engine ID for inputs 4 to 6 and follows the candidate's ``trigger`` field for the chain
contexts, so the three trigger kinds of the correlation engine are judged apart. The queue
never back-pressures the arbiter, so a granted candidate always reaches
``arbiter_queue_candidate_s9`` in the next cycle.

The unit has three parts:

==========================  =================================================================
Module                      Function
==========================  =================================================================
``cpf_arbiter``             input registers, pressure actions, grouping, shadow pick,
                            priority and round-robin grant, demotion, events
``cpf_arbiter_accuracy``    one instance per requester ID: issue window, class, sample count
                            and shadow window
``cpf_arbiter_shadow``      shadow filter, demand match pipeline and shadow-use events
==========================  =================================================================

Selection
---------

Every cycle each valid candidate falls into exactly one group, in this order: stale, disabled,
dropped, shadow or competing. The group rules and the action table are those of the
specification (Arbitration). Stale candidates get no ready and their engine withdraws them
under its own flush rule. Disabled, dropped and shadow candidates get ready in their cycle and
never use the grant, so several of them can leave in one cycle.

The action of each requester is decoded once a cycle from its class and the registered DRAM
pressure, and each input then selects the action of its own requester. A chain context can
carry any of the three correlation requester IDs, so its select is a three-way choice on the
candidate's trigger kind, and the baseline inputs use a constant. Competing candidates go
through the priority and round-robin logic unchanged from the per-engine design: only the
highest ``cfg.engine_priority`` present competes, and a 3-bit pointer picks the first input at
or after it and then moves past the winner. The granted candidate is demoted when its
requester's action is demote, which forces ``LEVEL_L2`` and clears ``hop_valid``.

Shadow candidates are handled beside the grant. A shadow candidate whose requester's sample
count is zero is eligible, a priority encoder picks the lowest eligible input, and the line
hash of every input is computed in parallel so that the pick only selects one of seven 12-bit
values. Each requester's sample count advances by the number of its shadow candidates in the
cycle, which is at most four for a correlation requester and one for a baseline requester.

Accuracy per requester
----------------------

Each ``cpf_arbiter_accuracy`` instance keeps the state of one requester ID:

* The issue window counts ``queue_arbiter_issued_valid_s12`` for its requester and the
  registered ``FEEDBACK_USED`` events of both levels. At the 256th issue the used count is
  compared with ``accuracy_high`` and ``accuracy_low`` directly, because the issued count is
  then exactly 256.
* The shadow window counts inserts in a 4-bit counter and uses in a 5-bit saturating counter.
  At the 16th insert the use count, shifted left by four bits, is compared with
  ``accuracy_low``, which is the threshold compare ``uses * 256 / 16 >= accuracy_low`` with no
  multiplier and no divider.
* The class register is written only at these two window ends. The issue counts are held at
  zero while the class is LOW, and the sample, insert and use counts are held at zero while it
  is not, so entering LOW and rising from it need no separate clear.

Shadow filter
-------------

``cpf_arbiter_shadow`` holds 16 entries of a valid bit, a 12-bit line hash and a 3-bit
requester ID, written in FIFO order by a 4-bit pointer. The demand side is a three-stage
pipeline, separate from the grant path:

=====  ========================================================================================
Stage  Work
=====  ========================================================================================
s1     both demand lanes registered, line hash of each lane, compare with all 16 entries,
       matched entries invalidated at the end of the cycle
s2     matched entries and their requester IDs registered, a use counted for each entry whose
       requester is LOW, per-requester use counts and the total
s3     per-requester use counts added to the shadow windows, total added to the event carry
=====  ========================================================================================

The requester of a matched entry is registered with the match, so an insert that overwrites
the entry at the end of s1 cannot change whose use it is. One cycle can count up to 16 uses,
more than one event report can carry, so a 6-bit pending count carries the excess into the
following cycles. Every valid entry needs an insert and only one insert is made a cycle, so the
pending count stays small.

Storage
-------

=====================================  ==========  =====
Register                               Bits        Count
=====================================  ==========  =====
issued count per requester             8           6
used count per requester               9           6
class per requester                    2           6
sample count per requester             4           6
shadow insert count per requester      4           6
shadow use count per requester         5           6
shadow filter entry                    1 + 12 + 3  16
shadow filter pointer                  4           1
round-robin pointer                    3           1
pressure, used feedback                2 + 2 x 4   1
=====================================  ==========  =====

The state is 465 bits (58.1 bytes), of which the shadow filter holds 260 bits. The pipeline
registers are the output candidate and valid (167 + 1 bits), the demand lanes (2 x 43), the
match stage (16 + 16 x 3), the use counts (6 x 5 + 5), the event carry (6) and the event
reports.

Pipeline
--------

=====  ========================================================================================
Cycle  Work
=====  ========================================================================================
s8     group candidates, priority and round-robin grant, shadow pick and insert, ready to the
       engines
s9     granted candidate presented to the queue
=====  ========================================================================================

The shadow insert and the sample counts are written at the end of s8, so an insert is matched
by demand accesses from the next cycle.

Events
------

``EV_DISABLED``, ``EV_THROTTLED``, ``EV_SHADOW`` and ``EV_HOP_DEMOTED`` are reported one cycle
after the cycle of the candidate. ``EV_THROTTLED`` counts both dropped candidates and shadow
candidates that did not enter the filter. ``EV_SHADOW_USE`` is counted in s2 and reported two
cycles later through the pending count.

Checks
------

The bound checker (``cpf_arbiter_chk``) asserts one grant a cycle, grants to eligible inputs
only, no grant to an input whose requester is LOW, ready for every shadow candidate in its
cycle, at most one shadow insert a cycle and only on an eligible input, class changes only in
the cycle after a window end, no rise above MID at a shadow window end, and the wait bound of
seven cycles within the top priority class. The formal harness proves the grant, ready, shadow
and class properties by induction.
