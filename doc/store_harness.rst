=======================
Store subsystem harness
=======================

The store subsystem harness runs the store writer (``ak_wr``), the event store
(``ak_sto``), the zone reader (``ak_zrd``) and the trigger unit (``ak_l1``)
together at a reduced size. The units are wired in ``ak_store_harness`` exactly
as in ``ak_pdc``, with a small stand-in for the shared inputs of ``ak_csr``: a
register for the crossing strobe, the crossing counter, which changes in the
cycle after a strobe, and a ready flag set once the writer's sweep is done.
Configuration comes in on ports. The resync hold and close levels come in on
ports too, and the idle outputs of the writer, the zone reader and the trigger
unit go out, while the rebuild, the restart and the table port are tied off.

The checker ``ak_store_harness_sva`` is bound into ``ak_store_harness`` and
reads only unit ports. Its tracking registers follow the page lifecycle of the
interface reference from the moves that can be seen at those ports, so the
checker does not depend on how a unit is split inside. The testbench
``tb_store_harness`` drives the stream from the centroid unit, strobes,
accepts and sink stalls from a fixed seed and compares every zone record, end
marker and event against its own record of the hits that it sent.

Sizes
=====

The harness runs at these sizes, and each parameter can be set lower for a
proof:

=================== ======= ==================================================================
Parameter           Value   Limit
=================== ======= ==================================================================
``PAGES``           8       two pages per bank. At 4 the page index of a bank has no bits.
``CN_W``            10      4 or more. ``ak_wr`` stores two crossing-number bits above the id in
                            every descriptor, so ``CN_W`` must be ``CID_W + 2``.
``CID_W``           8       2 or more. The descriptor table has ``2^CID_W`` entries.
``LATENCY_W``       10      width of ``ak_cfg_latency``. ``L`` must be below ``2^CID_W``.
=================== ======= ==================================================================

The trigger unit's writer-lag limit ``LAG_MAX`` follows ``CN_W``: it is
``2^(CN_W - 1) - 64`` (448 at ``CN_W`` of 10), or ``2^(CN_W - 2)`` below
``CN_W`` of 8. Its liveness tests hold while ``LAG_MAX + W + 2 + 2^CID_W`` is
below ``2^CN_W - 2^CID_W``, so at ``CN_W`` of 6 the window must be below 14
and at ``CN_W`` of 4 it must be 1.

For example, ``CN_W`` of 6, ``CID_W`` of 4 and ``LATENCY_W`` of 3 give 64
crossing numbers, 16 descriptors and ``L`` up to 7, and ``CN_W`` of 4 with
``CID_W`` and ``LATENCY_W`` of 2 gives 16 crossing numbers and 4 descriptors.
The checker and the testbench have their own ``CN_W`` and ``CID_W`` and are
built at 10 and 8.

At 8 pages only two of the four free lists are built, because the sweep rule
takes list ``j`` from the pages of index ``j`` and a bank has two indexes. Each
list keeps its last page, so at most 6 pages are ever in use. The latency ``L``
must be below 256 at this size, and the accept id has 8 bits. An overflow
event carries the id ``0xFF``, the low 8 bits of ``0x3FF``.

Checkers
========

Every property is written as a clocked assertion over one boolean expression
of current-cycle signals and the checker's own registers, the form that a
SymbiYosys proof takes. A few sequence assertions are added for simulation and
are left out when ``FORMAL`` is defined. The proofs read the checker with the
slang front end of Yosys (``read_slang``), which takes the ``disable iff``
form. The per-crossing tables have ``2^CN_W`` entries, and the accept model has
as many entries as the trigger unit's queue (``L1_QUEUE_DEPTH`` of the harness,
32 by default).

Page ownership
--------------

The checker keeps a state for every page: in a free list, in the writer's
buffer (a pop in flight counts as the buffer), in an open chain, in a closed
chain, freed and waiting for its splice, or retired. It keeps the shadow link
of every page and the head and tail of every list, starting from the layout
that the sweep builds. The moves are:

=================================== ============================================================
Move at the ports                   Rule checked
=================================== ============================================================
free-list write before the first    the link of word 0 names the next page of the spec layout
pop (sweep)
free-list read (pop)                word 0 of a list head that is not the list's last page. The
                                    page goes to the buffer and the list head to its link.
pop data, 3 cycles after the grant  the link is the shadow link of the popped page
record write, slot 0                the page is in the buffer, and becomes an open chain page
record write, slot 1 to 3           the page is open, the slots are written in order, and the
                                    link equals the link of slot 0
descriptor to the zone reader       walking from the tail through the links reaches the head in
                                    ``ceil(count / 4)`` open pages, the page before the tail is
                                    right, the tail holds ``((count - 1) mod 4) + 1`` records and
                                    every other page 4. The pages become closed chain pages of
                                    the crossing.
free command taken by the writer    the walk from the tail reaches the head through closed pages
                                    of ``ak_l1_free_cn``. The pages wait for their splice, or are
                                    retired on a quarantine. A command of count zero only marks
                                    the descriptor of a handed-over chain and moves no page.
free-list write after the first     the link names the tail of a waiting chain, the page written
pop (splice)                        is the tail of a list, and the chain's head becomes that
                                    list's tail. Chains may be spliced in any order.
zone reader or trigger unit read    the zone reader reads closed chain pages, the trigger unit
                                    open or closed chain pages
=================================== ============================================================

In every cycle the walk of every list from head to tail must visit each free
page once and no other page (``a_own_lists``), and ``STORE_USED`` must lie
between the pages in chains or retired and every page outside the lists
(``a_own_used``). A page that a queue entry owns for its free cannot be told
apart from a closed chain page at the ports, so both count as closed. The
trigger unit may read a chain that is closed but whose descriptor has not yet
reached the zone reader, so its reads are allowed on open chains too.

Events
------

The checker models the trigger unit's queue of 32 entries. An accept that
finds all 32 entries held is counted on the newest entry instead of taking one,
and an entry stays held until the trailer of its own event has been sent. As
the interface reference states, the checker counts an accept in the cycle
after it arrives, in which the entry of a trailer sent in that cycle is
already free. An accept that arrives while the writer lags by ``LAG_MAX``
crossings or more in that cycle takes no entry either. It is counted on the
newest held entry, or answered next when none is held. ``LAG_MAX`` is 448 at
``CN_W`` of 10 and follows the trigger unit's default at other sizes. The
checker follows the lag from the steps of the crossing counter and of the
writer's crossing. The checker counts up to 65,535 accepts on one entry
(``a_accept_capacity``), above the trigger unit's 1,023.

Events answer accepts in arrival order, so ``a_event_order`` expects the event
number to be the count of answered accepts modulo 256. After the event of an
entry, every accept counted on it must be answered by a header with the id
``0xFF``, the trigger-overflow flag and no records. Every other header must
carry the id of the oldest held entry and no trigger-overflow flag.

``a_event_bound`` counts the cycles in which ``ak_ro_tready`` is high while
the oldest unanswered accept can be answered: it overflowed, or its crossing
has closed (an accept in the cycle of a strobe must see both readings closed),
and the event before it has ended. When the trailer is sent, the count must be
at most the readout latency of the interface reference,
``96 + (STARVE_LIMIT + 1) * N`` for an event of ``N`` records, with
``STARVE_LIMIT`` taken from ``ak_cfg_starve``. Between trailers the count must
stay within the figure for the largest event the store can hold (32 records at
8 pages), so an event that never ends fails too. ``ak_l1_sva``, which is bound
in the harness as well, checks the same figure from the trigger unit's own view
of the start.

Late hits
---------

``a_no_late_store`` counts the hits of every crossing that enter the writer
while the crossing is open in stream order: from its tick (crossing 0 from
reset) until the tick of crossing ``n + W + 1`` or the close of ``n``, with
the cluster of a beat ahead of its tick. A descriptor may count no more
records than that, and exactly that many unless it carries the store-full
flag.

Testbench checks
================

The testbench keeps the on-time hits of every crossing by the same stream
rule and checks:

* the crossing counter, the close order and the descriptor order;
* per zone, the records of a crossing as a multiset against the on-time hits
  of that zone (all of them unless the crossing is flagged full), and the end
  marker's crossing, count and flags;
* per event, the number and id against the accept, the CRC-32, the record
  count, the final flags against the header, and the records as a multiset
  against the on-time hits of the crossing;
* that an accept whose crossing was younger than ``L`` with no strobe in
  flight gets a live event, and that accepts during the sweep get resync
  events;
* at the end, after a drain with every sink ready, that every accept was
  answered, every closed crossing has its end marker on all zones, no page is
  in use and none retired;
* last, that the zone reader and the trigger unit report idle only once their
  resync levels are raised, in the order of the block's sequencer (hold, then
  close after ``AK_RESYNC_SETTLE`` cycles), and that all three units report
  idle within 1,000 cycles of the close.

The hits of a crossing are queued in the testbench when its frame starts and
leave at most one per beat, so a slow stream makes them wait. A link's 8-bit
time stamp names crossings of age 0 to 255 only, so the testbench drops a
queued hit whose crossing reaches age 256 and never sends it, and a test that
dropped any hit fails at the end. A run whose ticks fall 256 crossings behind
the crossing counter fails at once. Either failure means that the offered load
or the stalls were more than the stream could carry. The summary prints the
age of the oldest queued hit and how far the ticks fell behind.

Proofs
======

Three SymbiYosys proofs in ``dv/formal`` run the harness with its checker
inside the wrapper ``ak_store_formal``. ``store_own`` proves the page-ownership
properties, ``store_event`` checks ``a_event_order`` and
``a_accept_capacity``, and ``store_late`` proves ``a_no_late_store``. They run
at these sizes:

=================== ======= ==========================================
Parameter           Value   Effect
=================== ======= ==========================================
``PAGES``           8       6 usable pages in two free lists
``CN_W``            4       16 crossing numbers
``CID_W``           2       4 descriptors
``LATENCY_W``       2       ``L`` up to 3
``L1_QUEUE_DEPTH``  4       an accept overflows when 4 entries are held
=================== ======= ==========================================

The wrapper starts in reset and drives the inputs within these rules:

=================== ==============================================================
Input               Rule
=================== ==============================================================
configuration       held from reset, ``W`` of 1 or 2, ``L`` from ``W + 1`` to 3,
                    ``STARVE_LIMIT`` 16, scrub interval of at least 8
strobes             none before the sweep ends, then at least 8 cycles apart
stream beats        none before the sweep ends, and a refused beat is held
ticks               in crossing order, each after its strobe has moved the
                    counter, with at most two owed
hits                for a crossing up to 3 behind the last tick and newer than the
                    last progress, with every record bit other than the crossing
                    and the zone code at zero
progress            the crossing before the last tick
tokens, tick mask   none
accepts, sinks      free in every cycle
=================== ==============================================================

A hit for a crossing that progress has already claimed is left out because
the merger never sends one, and for such a hit the checker and the writer
disagree about the cycles between the progress and the close. Registers
without a reset and the memories start at zero. The sweep writes every store
word before a page is popped, so this only fixes the contents of entries that
are not valid.

The proofs are bounded, at the depths listed in the test plan. The sweep ends
about 12 cycles after the release edge, so they cover the sweep and the first
3 to 10 cycles of traffic: strobes, ticks, accepts, the first pops and record
writes, and in ``store_late`` the first early close, which can come 21 cycles
after reset.

These depths do not cover a page's whole life (pop, records, close at tick
``n + W + 1``, zone readout, expiry at age ``L + 1``, splice). You can measure
the shortest one with ``AK_LIFE_PROBE`` defined and the harness properties
removed: ``a_life_splice`` fails at the first splice of a chain onto a free
list, which a bounded run finds at step 38, with ``W`` of 1, ``L`` of 2 and
strobes 8 cycles apart from the end of the sweep. ``a_life_probe`` fails at
the first splice of a chain that an event has read. A proof that covers the
earliest whole life therefore needs a depth of at least 39, and that does not
fit in ``make formal``:

* ``store_own`` at depth 40 (``abc bmc3``) reached step 25 after 417 s of
  solver time, of which step 25 alone took 206 s, and each step took longer
  than the one before.
* The same run with the zone sinks always ready, no scrubbing and ``W`` and
  ``L`` fixed at 1 and 2 was no faster (step 23 after 205 s against 162 s).
* Property-directed reachability (``abc pdr``) gave no result for
  ``store_own`` in 13 minutes or for ``store_late`` in 9 minutes.
* k-induction of ``store_event`` at depth 4 (``smtbmc yices``) found an
  induction counterexample for ``a_event_order`` within seconds. Closing the
  step needs invariants that tie the checker's accept model and page states to
  the trigger unit's queue and reader, the writer's free-list manager and the
  links held in the store words, and the checker does not state them yet.

``store_event`` fails at step 19. In its counterexample four accepts arrive
during the sweep and hold all four entries, and a fifth (event number 4)
arrives while the only entry still in the trigger unit's queue is leaving it
for the reader. ``ak_l1`` counts the fifth accept on that entry (``ovf_inc``),
but the reader has already taken the entry's overflow count, so the overflow
event is never sent and event 5 follows event 3. The writer-lag path of the
same rule sends the count to the reader when no entry is left in the queue,
and the full path does not. ``a_event_order`` and ``a_accept_capacity`` hold
up to step 18. ``harness_overflow_q4`` meets the same rule in simulation at
cycle 2,145, where an accept overflows while all 4 held entries are with the
reader and ``a_overflow_full`` of ``ak_l1_sva`` fails. Both are listed as known
failures. At the block's 32 entries the case needs 31 held entries outside the
queue, and the reader held at most 3 in the proof's trace, so it has been seen
only with a queue of 4 entries.

The harness tests cover the rest of the lifecycle in simulation. The event
bound (``a_event_bound``) is not part of the proofs. Its figure is at least 96
ready cycles after an event's start, which comes after the sweep, so a bounded
run shorter than about 110 cycles cannot fail it.

Unit proofs
-----------

Page ownership and the window are also checked on single units. The window is
proved by k-induction, so it holds in every reachable state. Ownership is
checked on the free-list manager alone to a bounded depth, because its
induction step did not finish (see below). The three harness proofs stay as
bounded checks that the units work together, at the depths listed in the test
plan.

``wr_free_own`` runs the free-list manager ``ak_wr_free`` at 8 pages (two
lists of four) in the wrapper ``ak_wr_free_formal``. The wrapper keeps a ghost
owner for every page, a ghost link table for word 0 of every page, and the
ghost head, tail and count of every list. It updates them only from the
unit's ports:

=========== ================================================ ======================================
Owner       Entered by                                       Left by
=========== ================================================ ======================================
list ``j``  the end of a sweep (``ak_ready`` rises), or the  a pop return (to the buffer), or an
            splice write that names the list's tail          uncorrectable return (retired)
buffer      a pop return                                     a take
taken       a take                                           a free command
chain       a free command without quarantine while a list   the splice write in the next cycle,
            is live                                          which names the list
retired     a quarantine, a free with no live list, an       the next sweep
            uncorrectable return, or a chain whose list
            died in the cycle of its splice
=========== ================================================ ======================================

The unit chooses the list of a splice inside, so the ghost learns it one
cycle later from the write that the splice raises on the store port, and the
invariants allow for that cycle. The wrapper drives the store and the writer
within these rules:

=================== ==============================================================
Input               Rule
=================== ==============================================================
store port          a grant only for a request, and a read returns 3 cycles after
                    its grant with word 0 as the ghost link table holds it, with
                    any ECC flags
record links        the link of a taken page can be rewritten at any time, except
                    while a free command is offered
free commands       only after the first sweep, with a count of 1 to 32 records,
                    and the pages from the tail to the head are distinct taken
                    pages linked in the ghost link table
other inputs        free in every cycle: takes, rebuild, queue room, bank busy,
                    log ready, peak reset
=================== ==============================================================

An uncorrectable return is followed as retirement of the rest of the list, and
the returned link is then ignored. The properties are:

=================== ==============================================================
Property            Rule
=================== ==============================================================
``a_take_buffer``   a take hands out a page that the buffer owns
``a_pop_head``      a granted read is word 0 of the head of a live list that owns
                    at least 2 pages
``a_splice_tail``   the write raised in the cycle after a splice is word 0 of the
                    tail of a list that was live, and its link is the chain's tail
``a_write_splice``  no other write is raised once the unit is ready
=================== ==============================================================

Every page has one owner by construction of the ghost map, and the helper
assertions ``a_inv_*`` tie that map to the unit, so that an induction step can
close. They are checked with the properties. A live list's registers
equal its ghost head, tail and count, and the walk from its head along the
links passes exactly the pages that the list owns and ends at its tail. A
waiting chain is walked the same way. Every valid buffer slot holds a distinct
page that the buffer owns, and the pick names one of them. A popping list has
exactly one read in flight, at its head. During a sweep, every word 0 already
written holds the initial link. The links include writes that wait at the
store port, and a waiting write never targets a page in the buffer, a taken
page, a chain page or a page whose read is in flight.

``wr_free_own`` is bounded at 20 cycles, which covers the sweep and the first
pops, takes and frees (a splice can come at step 18).
The log slots of the unit are cut to free signals (``cutpoint``), which only
changes when a list may pop. In runs of the wrapper outside ``make formal``, a
k-induction of depth 1 with all helper assertions did not finish its step in 18 minutes with ``bitwuzla``, 12 minutes
with ``yices`` or 7 minutes with ``boolector``, and ``yices`` at depths 3 and 8
ran 10 and 25 minutes without a result, on the shared machine at a load
average of 12 to 29. Each counterexample to induction that the solvers did
return was closed by a further helper assertion, and whether the present set
is inductive is not known. Rewriting the counts of the ghost map as walks
without population counts did not help (``bitwuzla`` then ran 25 minutes
without a result). A property that compared ``ak_used``
and ``ak_retired`` with the ghost map was dropped in that rewrite and is not
checked.

``wr_window`` runs the writer ``ak_wr`` in the wrapper ``ak_wr_window_formal``
at 8 pages, ``CN_W`` of 6 (64 crossing numbers against the 32 entries of the
pointer cache) and ``CID_W`` of 3, with ``W`` held from reset anywhere from 1
to 30. The ghost window opens crossing ``n`` at tick ``n`` and closes it at
tick ``n + W + 1`` or when the pointer cache reports its close. A hit is judged
when the writer takes its beat from the input slice, before the tick of the
same beat, and the judgement follows the hit through s1 and s2.
``a_window_store`` requires that a hit stored in s2 was inside its window. The
outputs of the free-list manager, the record queues, the late set and the
descriptor table that reach the hit pipeline (pick, full, queue full and match,
late ready, close room) are cut to free signals, so the proof holds whatever
those units do. A run of the same wrapper without the cuts, outside ``make
formal``, passed as well. Ticks come in crossing order, a resync close can come at any
time, and the restart and the rebuild are tied low. Hits of any crossing,
progress and tokens are free.

The window proof does not cover a restart, and an early close on progress is
not a window exit in the ghost. The writer treats a hit that follows the
progress of its crossing as late, which the property allows but does not
require.

Tests
=====

Each test runs 200,000 cycles of traffic (``+cycles=N`` changes it) and a
drain, from seed 1 (``+seed=N`` changes it).

======================== ======= ===== ====== ================================================
Test                     W       L     Period Stimulus
======================== ======= ===== ====== ================================================
``harness_random``       1       3     12     0 to 6 hits per crossing, lagging links, stray
                                              late hits, tokens, accepts at ages 0 to L + 2
``harness_stall``        2       6     20     zone stalls and readout stalls of 200 to 2,000
                                              cycles, accept bursts
``harness_full``         2       20    8      2 to 10 hits per crossing (0.75 per cycle), so
                                              the store stays full
``harness_full_paced``   2       8     16     4 to 14 hits per crossing within the writer's
                                              rate
``harness_overflow``     1       4     12     readout stalls of 200 to 2,000 cycles with
                                              accept bursts, no zone stall
``harness_overflow_q4``  1       4     12     as ``harness_overflow``, with the trigger queue
                                              at 4 entries (``L1_QUEUE_DEPTH``)
``harness_window``       30      34    8      0 to 2 hits per crossing, lagging links
======================== ======= ===== ====== ================================================

In ``harness_stall`` every zone starts a stall of 200 to 2,000 cycles with a
chance of 1 in 25,000 per cycle. A stalled zone stops the zone reader once its
FIFO is full, the writer then cannot pass the descriptor of a crossing due to
close, and it holds the stream. The ticks fall behind the crossing counter, and
accepts for crossings that have not closed wait at the head of the trigger
unit's queue, so many later accepts overflow. The test expects at least one
cycle in which the writer holds the stream for the zone reader and at least one
trigger overflow. The stall rate and the period are chosen so that the writer
catches up between stalls. At a higher rate the writer falls behind without
limit, which the interface reference allows, and the run fails on its lag.

``harness_full`` offers 0.75 hit per cycle, below the 0.84 of the target load.
A crossing of 6 hits takes 2 pages and keeps them until it expires, about
``L + 2`` crossings later, so the load needs far more than the 6 usable pages.
The test requires all usable pages to be in use in at least half of the
traffic cycles and at least 5 crossings to be flagged full. Chains are freed by
expiry once the zone reader has sent them.

Every free leaves pages out of use until they are popped and taken again, so
the share of cycles with a full store falls as chains come back sooner. The
test therefore holds pages with a latency of 20 crossings. At ``L = 8`` the
chains come back within the expiry bound of the interface reference, and with
seed 1 the store is full in only 44,720 of the 200,000 cycles. With
``L = 20`` it is full in 123,432 (seeds 2 and 3 give 124,884 and 122,194).

Expect about 44 % of the hits of ``harness_full`` to be late and the stream to
stall in about 10 % of the traffic cycles (66,247 of 151,363 hits and 20,376
cycles with seed 1). Both are allowed by the interface reference and come from
the full store. Every page that expiry returns is
spliced onto a list and must be popped before a record can use it, and because
the writer takes pages as fast as they come back, its buffer is empty when the
next hit needs a page. The writer then holds the stream while the pop is in
flight, as the reference states for an empty buffer. A wait mostly lasts 5 or
6 cycles (the pop is issued, granted, and its word returns 3 cycles after the
grant). The stream then carries at most 0.9 hit in each cycle that it moves, because
the testbench offers a hit in 90 % of its beats, so about 0.82 hit per cycle
against the 0.75 offered. The hits queue up in the testbench, and those that
reach the writer after the tick ``n + W + 1`` of their crossing, 16 to 24 cycles
after they were queued at period 8, are late. The checker and the testbench
judge them late by the same stream rule, so the test still compares every
record.

``+hits_min=N``, ``+hits_max=N``, ``+period=N``, ``+latency=N``,
``+zone_stall_p=R``, ``+stall_zones=N`` and ``+ro_stall_p=R`` change the
stimulus of a test.

Run a test with::

   make BUILD=build-harness test-harness_random

The testbench prints its counts every 10,000 cycles and a summary at the end,
including the longest event wait against the bound.
