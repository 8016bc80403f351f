Arbiter
=======

The arbiter (``cpf_arbiter``) takes prefetch candidates from seven requesters and passes at
most one a cycle to the prefetch queue. Requesters 0 to 3 are the four chain contexts of the
correlation engine (engine 0), requester 4 is the stride engine, 5 the stream engine and 6 the
spatial engine. The engine of a requester is fixed by its lane, not by the candidate's
``engine`` field. The queue never back-pressures the arbiter, so a granted candidate always
reaches ``arbiter_queue_candidate_s9`` in the next cycle.

Selection
---------

Every cycle each valid candidate falls into exactly one of four groups:

* Stale: a flush is signalled, or the candidate's context tag or privilege differs from the
  current one in ``ingest_all_control_s2``, or its tag is being invalidated. Ready stays low and
  the engine withdraws the candidate under its own flush rule. The arbiter counts nothing.
* Disabled: ``cfg.enable`` is clear or the engine's bit in ``cfg.engine_enable`` is clear.
  Ready is raised, the candidate is dropped and counted ``EV_DISABLED``.
* Throttled: the pressure action of the engine is throttle (see below). Ready is raised, the
  candidate is dropped and counted ``EV_THROTTLED``.
* Competing: all other valid candidates.

Disabled and throttled candidates of several requesters are all dropped in the same cycle and
do not use the grant. Among the competing candidates, only those whose engine has the highest
``cfg.engine_priority`` present compete further (a higher value wins). Within that class a
round-robin pointer picks the first requester at or after the pointer, in requester order with
wrap-around, and the pointer then moves to the requester after the winner. The four chain
contexts share one priority and are equals among themselves.

A requester that stays in the highest priority class is granted within seven cycles (the
number of requesters). Strict priority means that a requester of a lower class can wait for as
long as a higher class keeps requesting.

Accuracy classes
----------------

Each engine has its own window of 256 issued prefetches. ``queue_arbiter_issued_valid_s12``
counts issued prefetches per engine, and ``FEEDBACK_USED`` events from the L1 and the L2
feedback ports count used prefetches per engine (both ports can count for one engine in one
cycle). Unused-eviction events are not counted. The feedback inputs are registered before they
are counted, so an event takes effect one cycle after it is presented.

When the 256th issued prefetch of a window is counted, the engine's class is set from the used
count of that window, including used events counted in the same cycle, and the used count
restarts at zero:

* HIGH if ``used * 256 >= accuracy_high * issued``,
* LOW if ``used * 256 < accuracy_low * issued``,
* MID otherwise.

Because ``issued`` is exactly 256 at the end of a window, the hardware compares ``used`` with
the threshold directly, with no divider and no multiplier. The used count saturates at 511. The
reset class of every engine is HIGH.

Pressure actions
----------------

The DRAM pressure level (``mem_arbiter_pressure_s0``, registered once) and the class of the
candidate's engine select the action:

=========  ========================  ================  ================
Pressure   LOW                       MID               HIGH
=========  ========================  ================  ================
0          sampled                   none              none
1          sampled, demoted to L2    none              none
2          throttled                 demoted to L2     none
3          throttled                 throttled         demoted to L2
=========  ========================  ================  ================

A throttled candidate is dropped and counted ``EV_THROTTLED``. Demotion forces the level to
``LEVEL_L2``. A demoted hop loses its continuation (``hop_valid`` is cleared), is counted
``EV_HOP_DEMOTED`` and still issues to L2.

A sampled engine passes one candidate in 64. Each engine has a 6-bit sample count, which is
cleared in every cycle in which the engine's action is not sampled. While the action is
sampled, the engine's candidates compete normally when the count is zero and are throttled
otherwise, and the count advances by the number of the engine's candidates that were granted
or throttled in the cycle, wrapping at 64. A LOW engine therefore issues about one request per
64 candidates, which holds a stream of garbage addresses near zero, while its window of 256
issued prefetches still closes and can raise the class again.

Storage
-------

==========================  ==========  =====
Register                    Bits        Count
==========================  ==========  =====
issued count per engine     8           4
used count per engine       9           4
class per engine            2           4
sample count per engine     6           4
round-robin pointer         3           1
pressure, used feedback     2 + 2 x 3   1
output candidate and valid  165 + 1     1
==========================  ==========  =====

The state outside the output register is 111 bits (14 bytes). The output register is a pipeline
register.

Pipeline
--------

=====  ======================================================================
Cycle  Work
=====  ======================================================================
s8     classify candidates, priority and round-robin select, ready to engines
s9     granted candidate presented to the queue
=====  ======================================================================

Events
------

``EV_DISABLED`` and ``EV_THROTTLED`` count every dropped candidate of the cycle, and
``EV_HOP_DEMOTED`` counts a demoted hop. All three are reported one cycle after the drop.
