Prefetch queue and filter
=========================

The prefetch queue (``cpf_prefetch_queue``) takes the candidate granted by the arbiter, checks
it, translates it with a DTLB probe, checks the physical line and presents it on the prefetch
request port. It holds 16 entries, a 32-entry recent-line filter, a 32-entry demand-line filter
and a small FIFO of verdicts for the correlation table. Entries leave in age order at each
stage. Submodules are ``cpf_queue_insert`` (insertion checks and the free entry),
``cpf_queue_age`` (age matrix), ``cpf_queue_filter`` (recent-line filter),
``cpf_queue_demand_filter`` (demand-line filter and its port register), ``cpf_queue_demanded``
(demanded bits, access hash register and the demanded drop), ``cpf_queue_probe`` (DTLB probe
register and outstanding probes), ``cpf_queue_response`` (DTLB response checks, the compare
with the tracker's lines among them), ``cpf_queue_window_check`` (enable and window check),
``cpf_queue_port`` (request register, cancel and tracker allocation), ``cpf_queue_friendly``
(friendly lookup register and capture), ``cpf_queue_events`` (event counts and the
``EV_FLUSHED`` carry) and
``cpf_queue_verdicts`` (the five verdict lanes, the verdict FIFO ``cpf_queue_verdict_fifo`` and
the table outputs). The top module keeps the entry state and payload, the context kill, the
choice of the oldest entry for each stage, the probe-cycle checks and the recheck. Every pick of
the lowest-numbered entry (the free entry and the demanded drop) uses ``cpf_lowest_onehot`` or
``cpf_lowest_index`` from the package, and the entry record ``cpf_queue_entry_t`` is there too.

Entries
-------

An entry is free, pending (waiting for a probe), probing (probe presented or outstanding) or
ready (translated and checked). A ready entry can be presented on the request port, and a
track-only entry (see Hop continuations) never is.

==================  =====  ================================================================
Field               Bits   Content
==================  =====  ================================================================
state               2      free, pending, probing, ready
presented           1      the entry is on the request port
recheck             1      the entry must be checked again after a control or window write
demanded            1      a demand access has matched the entry's filter hash
line                50     virtual line (address bits 47 to 6) until the entry is ready,
                           then the physical line
hash                16     recent-line filter hash of the virtual line and context tag
requester           3      requester ID of the candidate
load_id             4      ``trigger_cpc`` [3:0] of a stride candidate, 0 for every other
                           requester
level               1      L1 or L2 target
probation           1      probation candidate
root_valid, index   1, 7   correlation root entry for verdicts
late_report         1      the entry sends a late verdict
trigger_valid       1      the entry carries a fill trigger
trigger             37     ``cpf_track_trigger_t``, a hop continuation or a friendly-producer
                           trigger
track_only          1      the entry only carries a continuation to the tracker
==================  =====  ================================================================

An entry holds no context tag or privilege. A change of either drops every live entry (see
Flush and context change), so every live entry belongs to the tag and privilege registered from
the previous cycle, and the queue reads those instead.

Only canonical addresses are queued, so bits 47 to 6 identify the virtual line. The virtual
line is needed only until the DTLB answers and the physical line only after, so one field
holds each in turn. The physical line is the DTLB page followed by address bits 11 to 6, which
the virtual line already holds. The filter hash is computed at insertion and kept, because the
filter is written at issue and a translated entry is matched by it.

The trigger is the same 37-bit record the tracker keeps. A kind bit tells a hop continuation
from a friendly-producer trigger. Both carry the correlation-table index, the producer's cPC and
PC tag, width and sign. A hop adds its byte offset and remaining budget (10 bits), and a
friendly trigger adds its 8-bit qualifying-word mask in the same bits.

==================  =======================================  ===========  =======
Structure           Count                                    Bits         Bytes
==================  =======================================  ===========  =======
entries             16 x 128                                 2,048        256
age matrix          one bit per pair of entries              120          15
recent-line filter  32 x 16-bit hash, pointer 5, wrap 1      518          64.75
demand-line filter  32 x 12-bit hash, pointer 5, wrap 1      390          48.75
verdict FIFO        17 x 10                                  170          21.25
total                                                        3,246        405.75
==================  =======================================  ===========  =======

Both filters are written in order from entry 0 after reset and never cleared, so an entry is
valid once the pointer has passed it or the pointer has wrapped, and no valid bits are kept.

The probe register and outstanding probes (94 bits, with the line bits and first-cycle flag of
the probe-cycle checks), the request port register (81 bits), the tracker allocation register
(93 bits), the friendly lookup register (valid 1, entry index 4, cPC 10, context tag 3,
privilege 2, 20 bits), the demand port register (2 x 43 bits, valid and virtual line), the
access hash register of the demanded compare (2 x 17 bits), the pointers, count and output
register of the verdict FIFO (26 bits), the copy of the control word (29 bits) and the copy of
the previous context tag and privilege (5 bits) are pipeline state.

Pipeline
--------

=====  ===========================================================================
Cycle  Work
=====  ===========================================================================
s9     insertion checks, entry write, probe register loaded directly when no entry
       is pending, friendly lookup register loaded for a baseline L1 candidate
s10    DTLB probe presented (valid/ready), recent-line and demand-line filters matched in
       the first cycle of the probe, friendly lookup answered and captured
s11    DTLB response, enable and window check, physical duplicate check, tracker
       check, request register loaded directly when no older entry is waiting
s12    request presented (valid/ready with cancel)
=====  ===========================================================================

With an empty queue, a DTLB that accepts at once and answers in the next cycle, a candidate
presented to the queue in cycle 9 is presented to the L1 in cycle 12. The queue sustains one
insertion, one probe, one response and one request a cycle.

Insertion
---------

The candidate is checked in this order, and the first failing check drops it with the given
event. Only one event is counted per candidate.

======================================================  ===================  ===========
Check                                                   Event                Verdict
======================================================  ===================  ===========
flush signalled, or the candidate's tag is invalidated  ``EV_FLUSHED``       none
context tag or privilege differs from the current one   ``EV_CONTEXT``       none
address not Sv48 canonical                              ``EV_NONCANONICAL``  decrement
address in the first 4 KB page (bits 63 to 12 zero)     ``EV_FIRST_PAGE``    none
baseline candidate in another page than its trigger     ``EV_PAGE_CROSS``    none
duplicate of a queue entry (see below)                  ``EV_DUP_QUEUE``     none
no free entry                                           ``EV_QUEUE_FULL``    none
======================================================  ===================  ===========

The page-cross check applies to the stride, stream and spatial engines unless
``cfg.page_cross_allow`` is set. The engine marks a candidate outside its trigger's 4 KB
page with ``page_cross``, and the queue drops it.

A candidate duplicates a queue entry of its context tag when the entry is not yet ready and
holds the same virtual line, or when the entry is ready and holds the same filter hash. A
candidate of the virtual line of a translated entry is therefore always caught, because both
have the same hash. A different line with the same hash is also taken for a duplicate and loses
its prefetch, as it would at the filter, but a continuation is never attached on a hash match
(see Hop continuations). The context compare is made once, between the candidate and the
registered tag, and each entry needs one compare of either its line or its hash, so the
insertion cycle holds a single 16-entry match.

Probation candidates skip the duplicate check and both line filters, are never matched by the
duplicate check and never enter the recent-line filter, because they are never issued.
Insertion sees the entries as they were at the start of the cycle, so a candidate that matches
an entry being issued or dropped in the same cycle is still a duplicate. Only one candidate
arrives a cycle, so two inserts never meet.

A new entry takes the lowest-numbered free entry. Entries freed in a cycle can be taken from
the next cycle.

DTLB probe and line filters
---------------------------

The oldest pending entry is loaded into the probe register, which presents the virtual page,
the current ASID and the current privilege. When no entry is pending, the candidate being
inserted is loaded directly. Up to four probes can be outstanding, and a probe is loaded only
when a slot is sure to be free once the DTLB accepts it. Responses return in probe order.

The two hash filters are matched in the first cycle of each probe, beside it, which keeps them
out of the insertion cycle. The probe register also holds address bits 11 to 6, so both hashes
are formed from its flops and the registered context tag. The entry is checked in this order:

==========================================================  ==================  ============
Check                                                       Event               Late verdict
==========================================================  ==================  ============
recent-line filter holds the entry's filter hash            ``EV_DUP_FILTER``   none
correlation entry, demand-line filter holds its line hash   ``EV_LATE``         late = 1
==========================================================  ==================  ============

Probation and track-only entries skip both checks. An L1 entry that carries a hop continuation
and hits the recent-line filter is counted ``EV_DUP_FILTER`` and turned into a track-only entry.
Any other entry that fails a check is freed at the end of the cycle. Its probe stays presented,
and the entry's outstanding slot is marked dead so that the response is discarded. The late
verdict is sent only when the entry has ``late_report``.

The demand-line filter takes both lanes of the demand port into a register, forms their 12-bit
line hashes from it, and writes the valid lanes at the next edge, lane 0 first, so an access
sampled at edge t can be matched from cycle t+1. The recent-line filter is written at the edge
that accepts a request, so a request accepted at edge a can be matched from cycle a.

The response is checked in this order:

====================================================  =================  ===========
Check                                                 Event              Verdict
====================================================  =================  ===========
DTLB miss                                             ``EV_TLB_MISS``    none
DTLB fault (any status other than hit or miss)        ``EV_TLB_FAULT``   decrement, or none
                                                                         for requester 4
``cfg.enable`` or the engine's enable clear           ``EV_DISABLED``    none
physical page in no enabled window                    ``EV_WINDOW``      decrement
probation candidate                                   ``EV_PROBATION``   restore
physical line held by a ready entry, by the tracker   ``EV_DUP_QUEUE``   none
or by the tracker allocation in flight
====================================================  =================  ===========

A DTLB fault of a friendly-producer chain (``REQ_CORR_FRIENDLY``) sends no verdict, because the
index array of a gather often holds negative or sentinel values that lead to unmapped pages next
to good ones. Every other correlation requester's fault decrements its root.

The tracker presents the valid bit and line of each of its 16 entries from its flops, and the
response logic compares them with the translated line beside the queue's own ready entries.

A window *w* contains a page when ``window[w].enable`` is set and
``window[w].base <= ppn <= window[w].limit``. A probation candidate is dropped after it passes
the DTLB, enable and window checks, and never issued. An entry that passes every check becomes
ready. The queue therefore never holds one physical line twice among its ready entries,
including the one on the request port.

Request port
------------

The oldest ready entry that is not presented, not waiting for a recheck and not demanded is
loaded into the request register. When no such entry exists, the entry that passes its response
checks in the same cycle is loaded directly, unless it is demanded. The request carries the
physical line, level, requester ID, load ID and the current ASID at the time it is loaded. Valid is never withdrawn and the payload is stable until
the L1 accepts it. The 7-bit load ID of the request is the root entry index for an entry with
``root_valid`` (every correlation entry), so that the L1 feedback of a friendly request can
reach its entry's early counter, and otherwise the entry's 4-bit ``load_id`` with the upper
bits zero. The entry keeps no wider field, because the root index is already stored for the
verdicts.

``cpf_l1_req_cancel_s12`` is raised, with valid held, from the first cycle in which the presented
request is killed by a flush or by a change of context tag or privilege, or its entry is
demanded, and stays raised until the L1 accepts. Cancel is combinational from the request
register, the presented entry's demanded bit and the control word, so a request is
cancelled in the same cycle as the event. A request accepted with cancel set is not an issue.
It is counted ``EV_FLUSHED`` when a flush or context change cancelled it at any time up to the
acceptance, with no verdict, and otherwise ``EV_LATE``, in which case its entry is freed at the
acceptance and a late verdict with late = 1 is sent when the entry has ``late_report``.

On acceptance without cancel the queue:

* frees the entry and writes its filter hash (virtual line and context),
* allocates a tracker entry when the request targets L1 and carries a hop continuation or a
  friendly-producer trigger,
* sends ``VERDICT_INCREMENT`` when the entry has ``root_valid``,
* sends a late verdict with late = 0 when the entry has ``late_report``,
* counts ``EV_ISSUED``, and ``EV_HOP_ISSUED`` when it carries a continuation,
* reports ``queue_arbiter_issued_valid_s12``, the requester ID and the entry's 4-bit
  ``load_id`` in the next cycle, to the arbiter and the stride engine.

The tracker allocation is presented in the cycle after acceptance. A physical line in that
allocation counts as held by the tracker for the duplicate check of that cycle.

Demanded entries
----------------

A correlation request still queued when the core demands its line would only follow the core's
own miss, so every demand access is compared with the waiting correlation entries.
``cpf_queue_demanded`` forms the 16-bit filter fold of each lane's registered virtual line in the
cycle after the port register (s1) and registers it (s2). In s2 the current context tag is folded
in and each lane is compared with the filter hash of every live entry of requester 0, 4 or 5
that is not a probation entry, not a track-only entry and holds no hop continuation. A match sets
the entry's demanded bit at the end of s2, so an access sampled at edge t demands the entry from
cycle t+2. The bit stays set, whatever the entry's state, until the entry leaves, becomes
track-only in its probe cycle or takes a continuation by an attach. It is cleared in those cycles
even when a lane matches, so an entry with a continuation always follows the rules of Hop
continuations. The compare is fed from registers only, and the presentation choice, the recheck,
the drop and the cancel all read the registered bit.

A demanded entry is never loaded into the request register. In every cycle without a flush or
context kill, the lowest-numbered demanded entry that is ready and not presented is freed and
counted ``EV_LATE``, with a late verdict (late = 1) when it has ``late_report`` and no confidence
verdict. The recheck skips demanded entries, so a demanded entry waiting for a recheck is dropped
this way and counted ``EV_LATE`` only. An untranslated demanded entry is probed and checked as
usual and can still be dropped by those checks. A demanded presented request is cancelled as
described above, and its entry stays until the edge that accepts the request.

The compare uses the filter hash because a translated entry no longer holds its virtual line.
A different line with the same hash therefore also demands an entry, which then loses its
prefetch.

Friendly-producer capture
-------------------------

A stride, stream or spatial prefetch whose trigger load is a friendly producer must start
chains when its line is filled. The queue finds that producer when the candidate is inserted.
Every candidate of those engines that is written as a new entry with an L1 target loads the
friendly lookup register with the entry number and the key (``trigger_cpc``, ``ctx``, ``priv``).
In the next cycle the register drives two lookups, both answered combinationally from the
responders' flops.

.. list-table::
   :header-rows: 1

   * - Port
     - Answer
   * - ``queue_table_friendly_valid_s10``, ``queue_table_friendly_key_s10``
     - ``table_queue_friendly_result_s10``: hit when exactly one valid load producer entry with
       ``producer.friendly`` set has that cPC, context tag and privilege and is not alias-marked,
       with its index, PC tag, width and sign
   * - ``queue_extractor_friendly_valid_s10``, ``queue_extractor_friendly_key_s10``
     - ``extractor_queue_friendly_word_mask_s10``: the registered qualifying-word mask of the
       histogram entry with that cPC and context tag, zero when there is none

When the table hits and the mask is nonzero, the entry takes a friendly-producer trigger made
of the table index, the trigger cPC, the PC tag, width and sign, and the mask. It is written at
the end of that cycle, unless the entry is dropped by the flush and context rule in the same
cycle, or holds a hop continuation by then. Otherwise the entry goes on without a friendly trigger, and
nothing is counted. The entry can be probed while the lookup is made. It cannot be presented
before the second cycle after the capture, so an issued baseline request always carries its
capture, and at issue the tracker is allocated by the rule above.

Hop continuations
-----------------

In a list walk the value field and the next pointer often share one line, and the first
request for the line carries no continuation. A continuation is attached to another entry only
when the full virtual line matches, because a 16-bit hash match may be another line, whose fill
would continue the chain from a word that is not the producer's. Three rules keep the
continuation of the second request:

* A hop candidate that duplicates an untranslated entry of its virtual line (``EV_DUP_QUEUE``)
  attaches its continuation to that entry when the entry holds none. A friendly-producer
  trigger held by the entry is replaced, because a fill that finds both continues the hop only.
  The entry's level is raised to L1. An untranslated entry is never presented, so the level can
  always be raised.
* A hop candidate at L1 that duplicates only translated entries, by hash, is counted
  ``EV_DUP_QUEUE`` and inserted as a track-only entry when an entry is free.
* A hop entry at L1 that hits the recent-line filter in its probe cycle is counted
  ``EV_DUP_FILTER`` and becomes a track-only entry.

A track-only entry is probed and checked like any entry but no request is sent. When it passes
the DTLB, enable and window checks it hands its continuation to the tracker in a cycle in which
no issued request allocates, and is then freed. The tracker merges it into a live entry of the
same line or allocates one, so a continuation kept this way always waits for the fill of its own
line.

Control and window writes
-------------------------

While ``regs_queue_hold_req`` is high the queue loads no new request. ``queue_regs_hold_ack``
is high in every cycle in which the hold is requested and no request is presented or the
presented one is accepted (with or without cancel). The write completes in that cycle, so it
waits for at most the time the L1 takes to accept the presented request.

In the cycle ``regs_queue_cfg_changed`` pulses, no request is loaded, and every ready entry that
is not track-only is marked for recheck. The oldest marked entry is checked each cycle against
the new enables and windows. It is dropped (``EV_DISABLED`` or ``EV_WINDOW``, no verdict) when it
no longer passes, and is otherwise cleared for presentation. Entries translated from that cycle
on are checked against the new setting at their response. No request therefore leaves under an
old setting after the write completes.

Flush and context change
------------------------

In every cycle, every entry whose context tag or privilege differs from the current ones, or
whose tag is invalidated, is dropped and counted ``EV_FLUSHED``. A flush drops every entry.
Because an entry is inserted only with the current context tag and privilege, every live entry
holds those of the previous cycle. The queue therefore compares the control word with a registered
copy of the previous cycle's tag and privilege, and a difference, a flush or an invalidate of the
previous tag drops all live entries at once. In that cycle no entry is probed, presented, posted
as a track-only continuation, rechecked or dropped as demanded.
A dropped entry whose probe is presented or outstanding leaves the probe in place, and its
response is discarded. The presented request is cancelled as described above and counted when
it is accepted.

The queue reads the control word from its own register rather than from the broadcast
``ingest_all_control_s2``, whose flops drive every unit and whose load is too slow for the kill
and the verdict FIFO behind it. The ingest sends the word of the next cycle
(``ingest_queue_control_s1``), and the register loads it at the edge that loads the broadcast,
with the reset of the output flops because the request cancel is decoded from it. The copy
therefore equals the broadcast in every cycle and no cycle of the flush and cancel rules moves,
which a checker bound to the top level (``cpf_top_chk``) asserts.

Same-cycle rules
----------------

* A drop by flush or context wins over every other action on the entry.
* An insertion that matches an entry issued in the same cycle is a duplicate. Only untranslated
  entries take a continuation, so none is attached to an issued entry.
* The probe-cycle checks see the entry as it was at the start of the cycle, so a continuation
  attached in that cycle is dropped with the entry.
* An issued request allocates the tracker before a waiting track-only entry.
* A hop continuation attached to a baseline entry replaces its friendly trigger. A friendly
  capture in the same cycle as an attach, or for an entry that already holds a continuation,
  is discarded.
* The demanded drop never meets the recheck or the track-only handover on one entry, because
  the recheck skips demanded entries and a track-only entry is never demanded.
* A candidate sends its confidence and late verdicts together, as one FIFO entry, when it
  leaves. The entries of one cycle enter the FIFO in the order issue (or a demanded request
  accepted with cancel), response, probe-cycle drop, demanded drop, insertion, and one leaves
  each cycle with both its verdicts. The FIFO holds 17, because every entry ends the life of a
  distinct candidate and only one candidate arrives a cycle, so at most the 16 live entries and
  the candidate of the cycle can wait.
* The FIFO keeps the rank of each lane among the accepted pushes of the cycle one-hot, and
  each lane moves it up by one 2:1 mux. The slot, count and room of every rank are decoded
  from the pointer and count flops beforehand, so a late lane valid (the response lane follows
  the DTLB response port) reaches the storage write enables through those muxes and an AND-OR
  with the decoded slots, not through an adder chain and a slot decode.

Events
------

Events are reported one cycle after they occur. A flush can drop up to 18 items in one cycle.
``EV_LATE`` can count three in one cycle, from a probe-cycle drop, a demanded drop and a
demanded request accepted with cancel.
``EV_FLUSHED`` reports at most 15 a cycle and carries the rest into the following cycles.
