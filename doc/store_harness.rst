=======================
Store subsystem harness
=======================

The store subsystem harness runs the store writer (``ak_wr``), the event store
(``ak_sto``), the zone reader (``ak_zrd``) and the trigger unit (``ak_l1``)
together at a reduced size. The units are wired in ``ak_store_harness`` exactly
as in ``ak_pdc``, with a small stand-in for the shared inputs of ``ak_csr``: a
register for the crossing strobe, the crossing counter, which changes in the
cycle after a strobe, and a ready flag set once the writer's sweep is done.
Configuration comes in on ports. Resync and the table port are tied off.

The checker ``ak_store_harness_sva`` is bound into ``ak_store_harness`` and
reads only unit ports. Its tracking registers follow the page lifecycle of the
interface reference from the moves that can be seen at those ports, so the
checker does not depend on how a unit is split inside. The testbench
``tb_store_harness`` drives the stream from the centroid unit, strobes,
accepts and sink stalls from a fixed seed and compares every zone record, end
marker and event against its own record of the hits that it sent.

Sizes
=====

The harness runs at the smallest sizes that the RTL elaborates:

=================== ======= ==================================================================
Parameter           Value   Limit
=================== ======= ==================================================================
``PAGES``           8       two pages per bank. At 4 the page index of a bank has no bits.
``CN_W``            10      ``ak_l1_expiry`` widens the 10-bit ``LATENCY`` into a crossing
                            number, so 16 crossing numbers (``CN_W`` of 4) do not elaborate.
``CID_W``           8       ``ak_wr`` stores two crossing-number bits above the id in every
                            descriptor, so ``CID_W`` is ``CN_W - 2`` (256 descriptors).
=================== ======= ==================================================================

At 8 pages only two of the four free lists are built, because the sweep rule
takes list ``j`` from the pages of index ``j`` and a bank has two indexes. Each
list keeps its last page, so at most 6 pages are ever in use. The latency ``L``
must be below 256 at this size, and the accept id has 8 bits. An overflow
event carries the id ``0xFF``, the low 8 bits of ``0x3FF``.

Checkers
========

Every property is written as a clocked assertion over one boolean expression
of current-cycle signals and the checker's own registers, the form that a
SymbiYosys proof takes. A few sequence assertions are added for simulation.
The open-source Yosys front end (``read_verilog -sv``) does not parse the
``disable iff`` form, so a proof needs the Verific front end. The checker body
without its assertions elaborates in Yosys. Its per-crossing tables have
1,024 entries and the accept list 256, which a proof will want to shrink.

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
free command taken by the writer    the count is not zero and the walk from the tail reaches
                                    the head through closed pages of ``ak_l1_free_cn``. The pages
                                    wait for their splice, or are retired on a quarantine.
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

``a_event_order`` keeps every accept in arrival order with its number modulo
256. Every event header must answer the oldest unanswered accept, with its
number and its id, or with the id ``0xFF``, the trigger-overflow flag and no
records.

``a_event_bound`` counts the cycles in which ``ak_ro_tready`` is high while
the oldest unanswered accept can be answered: its crossing has closed (an
accept in the cycle of a strobe must see both readings closed) and the event
before it has ended. The count must stay at or below 770 cycles. The interface
reference gives no readout latency, so the bound is built from its arbitration
figures: for each of at most 32 records (4 records in each of 8 pages) 16
refused cycles (``STARVE_LIMIT``), the grant and 4 cycles of read latency,
plus one beat per record, the header and the trailer. A further 64 cycles
cover the descriptor read and the free of the event before, which have no
figure of their own.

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
  in use and none retired.

Tests
=====

Each test runs 200,000 cycles of traffic (``+cycles=N`` changes it) and a
drain, from seed 1 (``+seed=N`` changes it).

======================== ======= ===== ====== ================================================
Test                     W       L     Period Stimulus
======================== ======= ===== ====== ================================================
``harness_random``       1       3     12     0 to 6 hits per crossing, lagging links, stray
                                              late hits, tokens, accepts at ages 0 to L + 2
``harness_stall``        2       6     10     zone stalls and readout stalls of 200 to 2,000
                                              cycles, accept bursts
``harness_full``         2       8     8      4 to 14 hits per crossing, more than the writer
                                              takes, so the store fills
``harness_full_paced``   2       8     16     4 to 14 hits per crossing within the writer's
                                              rate
``harness_overflow``     1       4     12     readout stalls of 200 to 2,000 cycles with
                                              accept bursts, no zone stall
``harness_window``       30      34    8      0 to 2 hits per crossing, lagging links
======================== ======= ===== ====== ================================================

Run a test with::

   make BUILD=build-harness test-harness_random

The testbench prints its counts every 10,000 cycles and a summary at the end,
including the longest event wait against the bound.
