=============================
Ackee-PDC top-level test plan
=============================

The top-level tests drive ``ak_pdc`` from its ports only. A testbench top
instantiates the block with the components of ``dv/tb``: sixteen link models,
the timing model, eight zone sinks, the readout sink, the APB driver and the
stimulus logger. The logger writes every link word, strobe, accept, APB write
and backdoor upset with its cycle, and the sinks write every zone and readout
beat. After the run, the transaction model ``dv/refmodel/ak_model.py`` reads the
stimulus log and predicts the zone streams and the events, and
``dv/refmodel/ak_compare.py`` checks the DUT streams against that prediction.
Expected values therefore come from the interface reference and never from the
RTL.

Running the flow
================

You run a top-level test as a normal test of the build, then the model and the
comparison on its logs::

   make BUILD=build-tb test-tb_link
   python3 dv/refmodel/ak_model.py build/tests/NAME/stim.log -o build/tests/NAME/expected.json
   python3 dv/refmodel/ak_compare.py build/tests/NAME/expected.json build/tests/NAME/streams.log --latency 8

The testbench top calls the model and the comparison with ``$system`` at the end
of the run, so a test prints ``TEST PASSED`` only when the comparison passes.
Every top-level test has a cycle watchdog of its expected length plus 50,000
cycles.

The model compares at transaction level. Records of a crossing are compared as
a set, end markers per zone in crossing order, and events in accept order.
Where cycle timing decides an outcome, the model lists the crossing or the
event as timing-dependent and the comparison accepts every allowed outcome:

* a hit committed within the grant slack (64 cycles by default) of its
  crossing's close may be stored or late;
* a link that completes a crossing within the slack of its latest close may
  or may not be in the incomplete mask;
* a hit of a link that is disabled within the slack after the hit's commit
  may be stored or late;
* an accept in the same cycle as a strobe may see either crossing as current;
* a frame committed within 64 cycles before a ``LINK_FORMAT`` or
  ``HIT_MODE`` write may be decoded in either setting;
* the queue may or may not overflow when its fill is near 32 under the
  readout bounds of the model;
* the store may or may not be full when pages in use are near 4,092;
* a crossing open when a resync is written may close normally or by the
  resync;
* in a burst of more than 32 error and range tokens, a token may wait until the
  burst has drained at one token per cycle outside the strobes, and every
  later item of its link waits behind it. A frame that can wait that long in
  its FIFO may be decoded against a later current crossing, and a disable in
  that time may empty it.

The model prints these cases as it runs and writes them to the expectation
file, so you can see how much of a run was checked exactly.

Note that the grant slack is the model's own assumption and not a bound of the
reference. The model takes a hit committed at least the slack after the last
frame end of its crossing as surely late, which holds only while the merger
passes that frame end within the slack. The merger grants the oldest head
first and no wait behind older heads is bounded, so a test whose stimulus keeps
the merger busy with old heads must name its late hits past the tick that
closes their crossing at the latest.

Stimulus log
============

Each line is a record with the cycle of the rising edge at which the DUT
samples it.

=========================================== ==========================================================
Record                                      Meaning
=========================================== ==========================================================
``RST cycle value``                         sampled ``ak_rst_n`` when it changes
``S cycle mark``                            crossing strobe, with ``ak_bx_mark_i``
``A cycle id``                              level-1 accept of crossing id ``id`` (decimal)
``L cycle link word``                       raw word of a link with valid high (hex)
``W cycle address data strobes pslverr``    APB write at its completing edge (hex), with PSLVERR
``R cycle address data pslverr``            APB read at its completing edge (hex), with PSLVERR
``U cycle memory index flips original``     backdoor upset: ``store``, ``desc``, ``mask``, ``xlt0`` or
                                            ``xlt1``, the word index, the flipped bits and the word
                                            before the flip (hex)
``M cycle``                                 ``STATUS.RESYNC_WAIT_MARK`` read as 1, which settles the
                                            restart at the next marked strobe
``C cycle``                                 zone outputs quiet for 400 cycles after a stall, with the
                                            strobe held, so the writer has caught up
``Z cycle mask``                            ready mask that the testbench sets on the zone outputs (hex),
                                            ``00`` for a stall and ``FF`` at its end
``# random source draws state``             draw count and state (hex) of one random source when the
                                            log closes, one line for each source in name order
``E cycle``                                 end of stimulus
=========================================== ==========================================================

The stream log has ``Z cycle zone beat last`` for zone beats and
``R cycle beat last`` for readout beats.

Random stimulus
===============

Each process of the testbench that draws random values has its own
generator, an ``ak_tb_random`` object of the testbench package. Its state is
seeded from the test seed (``+seed``) and the name of the source, and every
draw is one SplitMix64 step. A draw is a method call on that object, so
Verilator cannot drop it or merge it with another draw, and the order in which
the other processes run does not change it. A seed is therefore meant to give
the same stimulus in every build of ``tb_ak_pdc``, and ``top_stim_match``
checks that for one seed.

======================= ===================================================================
Source                  Draws
======================= ===================================================================
``linkN.frames``        clusters, malformed words, slips and the corrupted frame of link N
``linkN.stream``        valid gaps and corrupted words of link N, a gap draw in every cycle
``timing``              random accepts
``zoneN``, ``readout``  ready pattern of each sink
``test``                test sequence of ``tb_ak_pdc``: link offsets, directed clusters,
                        slips, zone stalls and accept bursts
``apb``                 translator entries, table data, and the counter and descriptor
                        reads of ``top_mixed``
``upsets``              backdoor upsets: word, bank and flipped bits
``upsets.late``         upsets that ``top_scrub_drop`` places from its falling-edge process
======================= ===================================================================

Two draws never share one expression, because the order in which operands and
arguments are evaluated is not defined. The logger closes the stimulus log at
the falling edge after the last rising edge, so the records of that edge are in
the log whichever process runs first, and it ends the log with the ``# random``
lines. Two logs of one seed are therefore equal only when every source made
the same draws, the sink ready patterns included, which the log does not show
otherwise.

``top_stim_match`` compares the stimulus logs of ``top_mixed`` and
``top_mixed_sva`` line by line. Both run test ``top_mixed`` at seed 44 over
5,000 crossings, the first in the shared build of ``tb_ak_pdc`` and the second
in the build with every checker of ``dv/sva`` bound, and make runs both before
the comparison. In CI both builds have coverage on (``COVERAGE=1``). The test
fails at the first line that differs, when a log has no end record or no
``# random`` line, and when either run left no PASS or FAIL result.

The comparison of the plain build (``COVERAGE=0``) with the coverage build is
not part of CI, because the plain build of ``tb_ak_pdc`` would add about 15
processor minutes. It was run once for ``top_mixed``: the plain model built for
``make COVERAGE=0 test-top_mixed``, run with the arguments of that target, and
``make COVERAGE=1 test-top_mixed`` wrote stimulus logs that were equal byte for
byte, 2,410,553 lines with 2,390,128 link words, 9,196 APB transfers and 46
random sources, and their stream logs were equal too. The stimulus logs of
``e2e_one_link`` from the two builds were equal as well, and
``make COVERAGE=1 test-top_stim_match`` passed on the same 2,410,553 lines.

The unit testbenches draw from generators of their own as well, one per
stimulus process, and print a ``# random`` line of each before their result.
The store harness testbench is the exception and still draws from
``$urandom``: converted, its stimulus no longer filled the writer's late set,
so the cover point ``c_late_full`` of the harness build went unhit, and the
conversion was taken back.
Every test of the converted unit testbenches passed in the coverage build.
Every test of the centroid, translator, store, zone reader, descriptor table,
merger, writer, trigger-unit and clusterizer testbenches, and at least one
test of each of the others (the common units, control unit, hit map, mask,
parser and link receiver), was run in both builds, with equal run logs. The
checkers ``ak_lrx_fifo_sva`` and ``ak_mrg_flow_sva`` make their free choice
from the LFSR of ``ak_lfsr_sva``, seeded from the test seed and restarted at
every reset.

Normal operation
================

=================== ============================================== ============================================== ==================================================
Test                Stimulus                                       Cover points                                   Pass criteria
=================== ============================================== ============================================== ==================================================
``top_one_link``    One enabled link per format and hit mode,      every word kind, bit offsets 0, 1, 17 and      comparison passes with no timing-dependent
                    in turn, 2,000 crossings at period 12,         31, clusters of one to four rows, groups       crossing after the first 20, every crossing
                    random offset, every zone ready                with every hit mask, overlap rows              early-closed, no flag
``top_target_load`` Sixteen links, fifteen at a mean of 9/16       merger at 0.84 cluster per cycle, equal-age    comparison passes, ``STORE_PEAK`` printed and
                    cluster per crossing and one at 27/16,         round robin, all eight zones in use, event     within the model's peak bounds, end-marker
                    20,000 crossings at period 12, W = 8,          during zone reads                              latency at most ``(W + 1) P + 64`` cycles on
                    L = 1,000, accepts at random 1 in 40, zone     hit-map swap and idle-buffer read              every zone, ``HMAP_DROPS`` 0, the idle hit-map
                    and readout sinks at 90 % ready                                                               buffer between two swaps within the model's
                                                                                                                  bounds
``top_window_1``    Target load at W = 1, L = 3                    close at tick ``n + 2``, expiry at age 4,      comparison passes, no incomplete flag on an
                                                                   accepts of age 0 to 4                          on-time crossing
``top_window_30``   Target load at W = 30, L = 1,000, one link     pointer cache with 31 open crossings, close    comparison passes, crossings of the lagging
                    lagging by 25 crossings                        at the latest tick with the mask               link close complete, no late flag
``top_period_8``    Target load at period 8, 20,000 crossings      one tick every 8 cycles against the ticks'     comparison passes, latency bound holds
                                                                   16-cycle transport
``top_period_64``   Target load at period 64, 5,000 crossings      idle merger, long idle gaps on the links       comparison passes, latency bound holds
=================== ============================================== ============================================== ==================================================

Faults and recovery
===================

In the recovery test the link models record every fault they inject and the
first sync word they send after it. The run fails when a crossing near no
fault carries a flag (near means from the crossing before the fault to the
frame of that sync word, and at least two after the fault), when the crossing
that a fault hits carries no receiver or parser flag, and when an unflagged
crossing was not compared with the model. A link counts as realigned when the
crossing of that sync word's frame closes without the incomplete flag and its
end marker leaves within ``3 P + 128`` cycles of the sync word (three periods
for the frame, 64 cycles of transport and 64 for the zone walk).

====================== ============================================== ============================================== ==================================================
Test                   Stimulus                                       Cover points                                   Pass criteria
====================== ============================================== ============================================== ==================================================
``top_recovery``       Target load, 20,000 crossings, one corrupted   CRC token, loss of alignment in a gap, two     comparison passes, every fault flagged, no
                       word per 10,000 on every link, a forced        bad frames in a row, relock at a new offset,   unaffected crossing flagged, every link locked
                       misalignment on one link every 2,000           range token after a lost frame                 again within three crossings of the next sync
                       crossings                                                                                     word
``top_ts_slip``        One link with a time-stamp slip of +2 from     slip flagged on the reported and the expected  every crossing from the slip to the resync
                       crossing 300, resync at 900, the chip's        crossing of every frame, adopt after resync    flagged time stamp on that link, none after
                       counter realigned at the restart
``top_malformed``      Malformed words with good CRCs in every        every malformed case of the parser, context    comparison passes, malformed and time-stamp
                       format and hit mode                            skip to the next context word                  counters of every link equal to the model's,
                                                                                                                     at least the injected count
``top_crossing_wrap``  Crossing counter through 4,095 and 0 twice,    window straddling the wrap, accepts whose      comparison passes across both wraps
                       W = 8, accepts around the wrap                 extension crosses 0
====================== ============================================== ============================================== ==================================================

Trigger and readout
===================

==================== ============================================== ============================================== ==================================================
Test                 Stimulus                                       Cover points                                   Pass criteria
==================== ============================================== ============================================== ==================================================
``top_accept_open``  Accepts of age 0 to W, before the crossing     live accept waiting at the head for close      events carry the full crossing, in accept order
                     closes
``top_expiry``       For each cycle of a strobe period, an accept   age ``L`` live, age ``L + 1`` expired, accept  events of age ``L`` full, of age ``L + 1`` empty
                     of age ``L`` and one of age ``L + 1``, and     in the expiry stage                            and flagged expired, the same-cycle cases in
                     accepts well after expiry, at L = 1,000 with                                                  either form as the model allows, ``STORE_USED``
                     the readout at 30 % ready, and as                                                             within the model's peak and 0 after a quiet tail
                     ``top_expiry_short`` at W 2, L 4, period 64
``top_two_accepts``  Two accepts for one crossing, readout stalled  descriptor copies in two entries, free by the  two full and equal events, store pages freed
                     until the descriptor table has been reused     newest entry, descriptor id reused             once (``STORE_USED`` back to its level)
``top_overflow``     20 accepts one by one into a stalled readout   busy raised and lowered at the threshold,      busy low up to 12 held entries and high from 13,
                     with ``L1_BUSY_THRESH`` at 12, then three      queue full, overflow events after the newest   busy low again at the trailer that leaves 12
                     bursts of 40 accepts with the readout stalled  entry                                          held, overflow events empty with id ``0x3FF`` and
                                                                                                                   flag 10, exactly 32 accepts queued per burst and
                                                                                                                   none after the first overflow, event numbers
                                                                                                                   continuous, ``FLAG_COUNT`` 10 to 12 and ``EVENTS``
                                                                                                                   equal to the events sent
``top_expired_read`` A live accept held by a stalled readout past   hand-over, expiry mark, APB read of a handed   descriptors read over table 4 valid, with the
                     its crossing's expiry at L = 100, a crossing   over, an expired and a freed descriptor        model's count and the expired bit set, the held
                     left to expire, table 4 reads of both, later                                                  event full, every later accept an empty event
                     accepts of both, the readout released, the                                                    flagged expired
                     handed-over entry read and accepted again
==================== ============================================== ============================================== ==================================================

Store, tables and reset
=======================

====================== ============================================== ============================================== ==================================================
Test                   Stimulus                                       Cover points                                   Pass criteria
====================== ============================================== ============================================== ==================================================
``top_store_full``     48 clusters per crossing over 12 links at      full store while a zone read holds a bank and  comparison passes, ``FULL_DROPS`` within the
                       period 64 with L = 1,000, random accepts,      expiry splices pages back                      model's bounds and equal to the records missing
                       zone outputs stalled for four crossings when                                                  on the zones, every crossing that lost a record
                       expiry starts, then a quiet tail                                                              flagged store full, ``FLAG_COUNT`` 7 equal to the
                                                                                                                     flagged crossings, ``STORE_USED`` 0 at the end
``top_resync_event``   Resync written while an event of 40 records    event finished with its own data, later        comparison passes, restart at the marked strobe,
                       is being read at period 64, marked strobe      accepts empty with the resync flag             event numbers restart at 0
                       45,000 cycles later
``top_table_swap``     Translator swap under target load with links   clusters of one crossing on both sides of      every record of a crossing below ``S`` from the
                       of delays 1 to 6 crossings                     the swap, shadow write refused while pending   old table and from ``S`` on from the new one,
                                                                                                                     PSLVERR and no wait state for the refused write
``top_table_first``    Table write in the first cycle after the       write held until the sweep ends                the written entry reads back after the sweep
                       release edge
``top_desc_table``     Every descriptor read over APB (table 4) at    table reads during closes, expiry and scrub    valid, crossing bits, count and flags as the
                       crossing 300 with L = 100 and the scrubber                                                    model predicts for closed crossings, expired
                       every 8 cycles, then a write to table 4                                                       only after age ``L + 1``, head, tail and page
                                                                                                                     before the tail consistent with the count, never
                                                                                                                     written entries 0, PSLVERR on the write and on
                                                                                                                     ``SCRUB.INTERVAL`` 7
``top_reset_traffic``  Reset asserted at target load, then traffic    reset during frames, events and zone walks     every output at its reset value, comparison
                       again                                                                                         passes from the new era
``top_counters``       Sixteen links in group mode sending the same   masked pixels of one group word and of every   every counter within the model's bounds, event
                       frames, a fully masked group on every link     link in one cycle, sweep discards of every     counters equal to the events seen on the
                       every 8 crossings, accepts at random, one      link in one cycle, receiver log entry of a     readout port, one log entry of cause 17 with
                       frame of 64 body words on links 6 and 11 at    frame too long                                 zero detail per link for each frame that the
                       crossing 200, error log drained 60 crossings                                                  model counts as too long, on the crossing current
                       later                                                                                         within 24 cycles of the cut, nothing lost
``top_masked_links``   Sixteen links in fixed single mode at one      masked pixels of every link in one cycle       every counter within the model's bounds,
                       offset and period 24, every fourth crossing    (``masked_every_link``), consecutive masked    ``MASKED_HITS`` and the per-link counters equal
                       the same frame on every link: ten four-row     clusters of a link sharing one mask read, in   to the model's, comparison passes
                       clusters in a masked word of a device in bank  each of the four banks
                       ``l mod 4``, then two stored clusters
``top_cut_frame_end``  A four-row run split over two frames of one    cluster cut by the frame end                   comparison passes, the model sends both halves
                       link every 20 crossings                                                                       uncut
``top_cut_crc``        The same split with the second frame           frame lost to a CRC error after a split run    comparison passes, the first half uncut, the
                       corrupted                                                                                     second lost
``top_upsets``         Scrubber off, backdoor single and double       corrected and uncorrectable flags per record,  comparison passes with the upset crossings
                       upsets in stored records and their page links  quarantined chain of an uncorrectable          tolerated as the model lists them, the model's
                       read by a later accept, in descriptors, and in descriptor                                     required flags on every crossing and event that
                       translator and mask words looked up after the                                                 read an upset, ``ECC_*`` equal to the model's
                       upset, the error log popped after each group                                                  count of reads of upset words, ``RETIRED`` equal
                       of upsets and through the quiet tail                                                          to the pages of the chains quarantined with a
                                                                                                                     correctable descriptor, ``STORE_USED`` after the
                                                                                                                     tail equal to ``RETIRED`` plus the pages of the
                                                                                                                     chains of uncorrectable descriptors, and
                                                                                                                     ``IRQ_STATUS.RETIRED`` set after any quarantine
``top_scrub``          Scrubber at ``SCRUB.INTERVAL`` 8, four links   scrub read and write-back in every SECDED      every single upset logged once as corrected
                       at 9/16 cluster per crossing, period 24,       memory, uncorrectable word left alone, table   with its source and address and written back
                       single and double backdoor upsets in free      write between a scrub read and its             to its original word, every double logged
                       pages far down their lists (links, record      write-back                                     uncorrectable at most once per pass and left
                       slots, check bits), in descriptors not yet                                                    as upset, ``ECC_CORRECTED`` and
                       written, and in both translator copies and the                                                ``ECC_UNCORRECTABLE`` equal to the log, no ECC
                       mask banks for devices no link sends, then                                                    entry without an upset, every timed table
                       mask table writes timed around the scrub                                                      write kept, comparison passes
                       write-back of upset words
``top_upsets_free``    Scrubber off, four links at 9/16 cluster per   corrected pop, pop of an uncorrectable link,   every link logged once with its cause,
                       crossing, L = 1,000, single upsets in the      retired list skipped by pops and splices,      comparison passes with no store-full flag
                       links of all four free lists and doubles on    store full with every list retired, frees      before the last lists retire, ``RETIRED`` equal
                       lists 1 and 3 a few pops ahead of the heads,   quarantined                                    to the rest of lists 1 and 3, no splice onto
                       doubles on lists 0 and 2 after frees have                                                     lists 1 and 3, splices in turn onto lists 0
                       been spliced onto them, then a quiet tail                                                     and 2, store-full drops afterwards, ``RETIRED``
                                                                                                                     and ``STORE_USED`` 4,096 at the end
``top_scrub_drop``     Scrubber at ``SCRUB.INTERVAL`` 8 under the     store scrub write-back dropped because a port  at least one store write-back dropped, every
                       target load for 14,000 crossings (seed 44),    write came after the scrub read, while the     dropped word holding the data of the port write,
                       and a single backdoor upset on the next free   read returns and while the write-back waits    comparison passes
                       slot of each page that took a record in the    for an idle cycle
                       last six crossings, placed as the scrubber is
                       about to read that slot
====================== ============================================== ============================================== ==================================================

The reference does not say which record of a page gives a walk its link, so
the model cannot tell whether a walk that reads an uncorrectable record stops
there. ``top_upsets`` takes the event's own answer: a chain counts as
quarantined with a correctable descriptor exactly when the event that read
the upset was cut short of its header count. The chain of an uncorrectable
descriptor is held without a count, so ``STORE_USED`` keeps its pages after
the tail.

Resets and clears
=================

The interface reference names six sequences that clear state: the assertion
of ``ak_rst_n`` with its release edge, the initialization sweep that follows
it, the resync from ``CTRL.RESYNC`` to the restart at the marked strobe, the
disable and enable of a link (the receiver is held in Hunt, and the parser
enters adopt mode with its pointer reloaded), ``CTRL.COUNTER_CLEAR`` and
``CTRL.ERRLOG_CLEAR``. Each is run alone, in traffic, and followed by an APB
access that starts in the first cycle after it ends. After a link enable or a
clear, which are APB writes themselves, the APB driver starts the next
transfer with its setup phase in the cycle right after the access phase of the
write, as APB4 allows.

=================== ======================================== ======================================== ========================================
Sequence            Alone                                    In traffic                               Access in the first cycle after
=================== ======================================== ======================================== ========================================
Reset and release   ``top_table_first``, ``top_reset_first`` ``e2e_reset``, ``top_reset_traffic``     ``e2e_reset`` (ID read in traffic),
edge                                                                                                  ``top_reset_traffic`` (register write in
                                                                                                      traffic), ``top_table_first`` (table
                                                                                                      write), ``top_reset_first`` (register
                                                                                                      write, then every register)
Initialization      start of every test,                     ``e2e_reset``, ``top_reset_traffic``     ``top_reset_first`` (table write and the
sweep               ``top_table_first``,                     (strobes, accepts and link words in the  first link words at the sweep end),
                    ``top_reset_first``                      sweep)                                   ``top_reset_traffic`` (table write in
                                                                                                      traffic)
Resync              ``top_resync_first`` (first resync)      ``e2e_resync``, ``top_resync_event``,    ``top_resync_first`` (``IRQ_STATUS``
                                                             ``top_ts_slip``, ``top_resync_first``    write after the first resync, table
                                                             (second resync), ``top_mixed``           write after the second)
Link disable and    ``top_link_restart`` (link 2, no         ``top_link_restart`` (link 5),           ``top_link_restart`` (``LINK_ENABLE``
enable              strobes)                                 ``top_link_midframe``                    after the disable, ``LINK_FORMAT`` or
                                                                                                      ``HIT_MODE`` after the enable),
                                                                                                      ``top_link_midframe`` (``LINK_ENABLE``)
Counter clear       ``top_clear_first``                      ``top_clear_first``                      ``top_clear_first`` (counter reads)
Error-log clear     ``top_clear_first``                      ``top_clear_first`` (log full and        ``top_clear_first`` (log reads, and
                                                             taking entries)                          ``ERRLOG_STATUS`` in traffic)
=================== ======================================== ======================================== ========================================

====================== ============================================== ============================================== ==================================================
Test                   Stimulus                                       Cover points                                   Pass criteria
====================== ============================================== ============================================== ==================================================
``top_reset_first``    Four links, then strobes, accepts and link     register write from the cycle after the        the write with no wait state, every register at
                       words stopped and reset asserted for 8         release edge, table write from the cycle       its reset value (``STATUS`` BUSY only) during the
                       cycles, ``MON_PERIOD`` written from the first  after the sweep end, first link words at       sweep, ``SWEEP_DISCARDS`` equal to the link words
                       cycle after the release edge, links driven     edge 4,090 after the release edge              sampled after the release edge and before edge
                       again from edge 4,090 and a translator write                                                  4,096, ``STATUS`` READY only, ``STORE_USED`` 0,
                       from the cycle after edge 4,096                                                               descriptor, mask and active translator entries
                                                                                                                     0, the written entry reads back, comparison
                                                                                                                     passes from the new era
``top_resync_first``   Four links, a resync with no hits and no       register write and table write in the first    ``ak_irq_o`` rising within 2 cycles of the
                       accepts, then one in traffic, each marked      cycle after the restart, ``RESYNC_DONE``       restart, ``RESYNC_DONE`` cleared by the write
                       45,000 cycles after its write, with a          interrupt                                      after the first resync and still set after the
                       ``IRQ_STATUS`` clear or a translator write                                                    second, ``CROSSING``, ``STORE_USED`` and
                       from the cycle after the marked strobe                                                        ``RETIRED`` 0, configuration kept, no descriptor
                                                                                                                     of the top 120 entries naming records, the
                                                                                                                     written entry reads back, comparison passes
``top_link_restart``   Eight links, link 2 disabled and enabled with  link out of the progress and the incomplete    good frames unchanged while disabled, comparison
                       no strobes, link 5 for 30 crossings in         mask while disabled, adopt mode and pointer    passes, with no incomplete flag on the crossings
                       traffic, each link changing its format or hit  reload at enable, format change right after    open at the disable
                       mode while disabled                            the enable
``top_link_midframe``  Four links at 4 clusters per crossing and      receiver held in Hunt from a disable inside a  ``LINK_ENABLE`` read back in the first cycle
                       period 24, 18 disables inside a frame, enabled frame, a partial frame after the enable        after each write, comparison passes, per-link
                       again inside the same frame or one to two      dropped without a token, relock on the next    good-frame, CRC, loss and frame-too-long counters
                       crossings later, half of them with the link    sync word                                      equal to the model's, every disable and enable
                       sending no word while it is off                                                               inside a frame
``top_clear_first``    Four links, link 1 silent for W + 4 crossings  counter and log clears with nothing            counters 0 (raw words at most the cycles since
                       to fill the error log with incomplete          counting, counter clear at a close             the clear), log empty and ``ERRLOG_NONEMPTY``
                       crossings, then both clears with no strobes    (``counter_clear_at_close``) and at an event   clear, in traffic ``CLOSED`` and ``EVENTS`` at
                       and link 1 disabled and enabled again, counter (``counter_clear_at_event``), log clear while  most what happened since the clear, the log
                       clears every other cycle for 60 crossings in   the log is full and takes entries              full before the clear and ``ERRLOG_STATUS.FILL``
                       traffic with an accept every crossing, then a                                                 at most one entry per cycle after it, no entry
                       log clear in traffic after link 2 has been                                                    from before the clear read after it beyond the
                       silent for W + 40 crossings, and the log read                                                 18 that the writer's queues hold, every entry
                       out 8 crossings after the clear                                                               an incomplete close of link 2 on a crossing the
                                                                                                                     model closes incomplete, in crossing order, and
                                                                                                                     every incomplete close that the model places
                                                                                                                     after the clear present, the counters after the
                                                                                                                     last clear within the model's closes, its stored
                                                                                                                     hits and the accepts and events on the ports,
                                                                                                                     comparison passes
====================== ============================================== ============================================== ==================================================

The equality checks of ``top_reset_first`` and ``top_resync_first`` are
themselves checked with deliberate testbench bugs in
``dv/mutants/planted_tests.patch``: the quiet reset is never asserted, and
``CTRL`` is written with ``COUNTER_CLEAR`` instead of ``RESYNC``. You run them
with ``BUILD=build dv/mutants/planted_tests.sh``, which applies the patch to a
fresh worktree under the build folder, runs both tests there and fails unless
both end in failed checks with no watchdog. ``dv/mutants/planted_tests.txt``
records the outcome of the last run.

Mixed traffic
=============

``top_mixed`` runs every disturbance at once at the target load, so that
faults which only meet under load are found. Each is drawn from the seed:
corrupted words on every link at 20 to 150 per million, one forced
misalignment, accepts at random with bursts of 5 to 40, zone stalls of one to
six crossings on one zone or on all, counter and descriptor reads, one
translator swap and one resync. The end-marker bound of `Latency` in the
interface reference holds only while every zone is ready and the store runs at
the rates of its Budgets section, so the check leaves out a crossing whose bound
meets a stall, or which ticks within eight stall lengths after it (the backlog
of a stall drains at 0.16 cluster per cycle at the target load). While that
backlog drains, the zone reader runs above those rates, and the reference gives
no bound for the end markers of that time, so none is checked. You can leave parts out with ``+mixed_skip=`` and the words
``faults``, ``bursts``, ``stalls``, ``reads``, ``swap`` and ``resync`` to narrow a
failure down.

=================== ============================================== ============================================== ==================================================
Test                Stimulus                                       Cover points                                   Pass criteria
=================== ============================================== ============================================== ==================================================
``top_mixed``       5,000 crossings at period 12, W = 8, sixteen   faults, bursts, stalls, APB reads, a swap and  comparison passes with the model's flags, every
                    links at the target load with the              a resync in one run                            end marker outside a stall within
                    disturbances above, sinks at 90 % ready                                                       ``(W + 1) P + 64`` cycles, every counter within
                                                                                                                  the model's bounds, counters read in traffic
                                                                                                                  never falling, descriptors read in traffic as the
                                                                                                                  model predicts, every disturbance present
=================== ============================================== ============================================== ==================================================

Formal proofs
=============

The SymbiYosys proofs in ``dv/formal`` check the properties that simulation
misses most easily. Each proof reads the RTL with the slang front end of Yosys
through a small wrapper that starts the unit in reset, constrains its inputs
and binds the same checker that the unit tests bind. You run them all with::

   make formal

The target runs at most four proofs at a time (``FORMAL_JOBS``), prints a line
as each starts and ends, and finishes with ``formal: N proved, N failed``. A
proof counts as proved only when SymbiYosys reports PASS. A failed or
undecided proof, a time-out (``FORMAL_TIMEOUT``, 1,560 s by default), a missing
tool or a crash counts as failed, and the target then exits non-zero. A failed
proof that ``dv/known_failures.txt`` lists as ``formal-<name>`` is reported as
a known failure and not counted as failed, as a listed test is. ``make
formal-<name>`` runs one proof, and its log is ``build/formal/<name>.log``.

The time-out catches a solver that hangs, not a slow one. The proofs run beside
the test builds of ``make check``, and ``mrg_oldest``, which took 271 s in one
earlier run, ran past an earlier limit of 420 s there.

The frame FIFO proof runs ``ak_lrx_fifo`` at a depth of 4 behind the
behavioural model of its two-port RAM, under the rules of the frame stage (a
marker is written with its commit, and a drop writes nothing). The merger
proofs run ``ak_mrg`` at its full size, with the crossing counter stepping by
at most one per cycle. The flow checker follows one cluster that the solver
picks and compares its crossing and four more of its bits, which is enough to
tell two clusters apart because the merger never reads the others. The flow
proof is a k-induction of depth 3. Its step is closed by a helper assertion in
the wrapper (``a_helper``), which is proved with it: the checker's count of
clusters of each link equals the clusters of that link held in its queue, its
head, the grant stage and the output slice, and the followed cluster sits at
its counted place among them. The oldest-first property holds for ages up to
``LEVELS`` (31), above which all heads share the top class and the slower tree
orders them. The store proofs
and their input rules are described in the store harness guide.

The trigger unit proofs run ``ak_l1`` alone inside the wrapper
``ak_l1_formal``. The solver drives the descriptor table port, the store read
port and the writer's free port within the handshake and latency rules of the
interface reference, and it drives every other input within the rules below.
Ports are connected by name, so an output that the unit gains can be left
open in the wrapper. The proofs run at these sizes:

=================== ======= ===================================================
Parameter           Value   Effect
=================== ======= ===================================================
``QUEUE_DEPTH``     4       an accept takes no entry while 4 entries are held
``PAGES``           8       two pages per bank
``CN_W``            4       16 crossing numbers
``CID_W``           2       4 descriptors
``LATENCY_W``       2       ``L`` up to 3
``OVF_W``           2       up to 3 accepts without an entry are answered
``OUT_DEPTH``       4       4 beats in the readout FIFO
``STARVE``          1       ``STARVE_LIMIT`` of the grant and free rules
=================== ======= ===================================================

=================== =============================================================
Input               Rule
=================== =============================================================
reset               asserted in the first cycle only
configuration       held from reset
crossing counter    steps by one at a strobe, and is set anew at a restart
writer crossing     steps by one, never past the counter, and is set with it
resync              a restart only while the hold or its effect lasts
descriptor table    an answer only while a read is requested
store               a grant only to a requesting bank, and every read returned
                    3 cycles after its grant
accepts             none that the reference answers with no event, that is a
                    fourth in a row that takes no entry
sink, free port     ready in any cycle
=================== =============================================================

``l1_order`` proves by k-induction that the readout carries exactly one event
per accept, in accept order. The wrapper numbers the accepts from zero after
reset and after every restart, as the reference does, and counts the accepts
still owed an event. ``a_order_owed`` fails on a header that no accept is owed,
and ``a_order_number`` fails on a header whose event number is not the next
one owed. Because the numbers are consecutive and fewer than 256 events are
ever owed, a lost, repeated or reordered event breaks one of the two. In this
proof a restart comes only after every event owed has left whole and after
the unit was seen idle in the resync. The step is
closed by seven helper assertions (``a_helper_*``), proved with it. They place
every event owed, in order and with consecutive numbers, in the readout FIFO,
the beat stage, the reader's pending overflow events, the queue entries with
the accepts counted on each, and the two input stages. They also tie the
reader's room count, the held count and the overflow flag to the same beats,
and keep store reads in flight to the walk. With the reader's overflow events
numbered one further in a copy of the RTL, the induction step fails, which
``make formal`` counts as a failed proof. The matching concurrent checks of
``ak_l1_sva`` are ``a_event_order``, ``a_event_has_accept``,
``a_reader_room``, ``a_reader_reads``, ``a_reader_overflow_flag`` and
``a_held_count``. The checker numbers every accept from the accept port and
the restart input alone, from 0 after reset and again from 0 at a restart,
with overflowed and lost accepts using up a number, and ``a_event_order``
compares each event header with that number. ``a_accept_stages`` ties the
unit's two accept stages to the port, and ``a_lost_rule`` compares the unit's
lost flag with one the checker derives from its own held and lag counts. On
copies of the RTL with the restart ignored by the numbering, or an accept that
finds every entry held numbered one further, the checker fired in
``l1_restart_count``, ``l1_restart_twice`` and ``l1_resync`` (and
``l1_overflow``, ``l1_lost`` for the second), where the earlier checker, which
took the expected number from the unit's own stage-2 register, stayed silent
for the first. Which accept counts as the first after a restart (the one in
stage 1 in the restart cycle) follows the RTL and the proof wrapper, and no
unit test puts an accept in that cycle.

``l1_lag_range`` holds the writer back a whole counter range and sends an
accept in every cycle across the step of the lag from 4,095 to 4,096, checking
the busy level in every cycle and that no accept at or above the limit takes an
entry. The unit reads the lag's step from the low bits of the crossing
difference, and ``a_lag_move`` and ``a_lag_restart`` check what that relies on:
the lag moves by at most one per cycle outside a restart, and is below the busy
level in the cycle after one. ``a_lag_levels`` compares the unit's busy and
limit levels in every cycle with those of a lag that the checker follows as a
64-bit integer from the steps of both crossing numbers, and from the two
numbers themselves in a resync and in the cycle after a restart.

Three unit tests step the crossing counter in every cycle to reach long
stalls. ``l1_lag_long`` holds the writer until the lag is 69,932 crossings,
past 17 counter ranges, then stops the counter and releases the writer, so the
lag falls by one per cycle. Busy is checked in every cycle against the lag two
cycles before. Accepts on the way up and at lags from 69,000 down to 500 must
overflow at and above the limit and take an entry below it. A copy of the unit
with a wrap count that saturates at 15 takes an entry for the accept at a lag
of 10,000.
``l1_age_long`` stalls the zone reader until the expiry engine is 143,860
crossings behind, then stops the counter and releases the zone reader. The
engine must pass every crossing older than ``L`` with no pause of 20,000
cycles, and a live accept after the catch-up must get its full event. A copy
whose engine counts at most 31 wraps stops 16,424 crossings behind.
``l1_lag_resync`` starts a resync with the writer 4,596 crossings behind and an
accept in every cycle around its start. The accepts judged before the resync
overflow, and those judged from its first cycle on are resync accepts, because
the lag then counts again from the two crossing numbers (500 crossings). The
testbench judges each accept with the resync level that the unit samples at
the edge that moves the accept into its second stage.
``l1_lag_jitter`` holds the writer and then steps the counter, the writer,
both or neither at random in every cycle, 2,000 cycles each around lags of
4,096, 8,192 and 12,288, so the lag crosses each edge up and down in
consecutive cycles (63 to 85 times in each direction). Each round ends with a
step up across the edge and straight down again, and the writer alone then
brings the lag 2,200 crossings below the edge. ``a_lag_levels`` and the busy
watch check both levels in every cycle. A copy of the unit that clears its wrap
flag when the lag wraps down in the cycle after a wrap up gives a limit level
of 0 at a lag of 6,079.

``l1_restart`` is the same check with a restart allowed at any point of a
resync after the unit's idle, as the sequencer allows it. The numbers start
again at zero after a restart, so the trigger unit marks the first accept
numbered after each one. When that accept takes no entry and is counted
behind earlier accepts, on the newest entry or among the reader's pending
overflow events, the count keeps the place of this break, and its events from
the break on are numbered from zero. A count keeps one break. The idle of a
resync waits until every accept judged before the resync has its event
started, so a count that holds a break has been read out before the next
restart can come. Without that wait the proof failed at step 17 (330 s, run
alone), with restarts in consecutive cycles that broke one count twice.
With the wait and the restart held back until the idle, ``abc bmc3`` found no
failure in steps 0 to 17 and reached the 1,500 s time-out in step 18. The
proof is now a k-induction on ``smtbmc bitwuzla`` at induction depth 2, at a
4-entry queue, 8 pages, 16 crossings, a 2-bit overflow count and 4 readout
FIFO beats. The wrapper tracks the first accept after each restart and the
number of the last header at the sink, and shares the helper invariants of
``l1_order``, which follow every owed event in order through restarts and
breaks. ``a_helper_break`` adds that a count holds at most one break, none
while the next accept is the first after a restart and none once the unit was
idle in the resync, that the trigger unit's owed count equals the events not
yet started, and that during a resync the count owed from before it covers
every event ahead of a break. It is asserted, not assumed. Run alone through
``make formal-l1_restart`` at a load average of 18 to 24 it was proved in
190 s. ``l1_restart_cover`` reaches a restart with two events owed, a break in
the queue and in the reader, and an overflow event numbered 0 for the first
accept after a restart. The proof still assumes no lost accepts, and restarts
only after the idle. Three copies of the RTL with the fault planted (the queue
or the reader never keeping a break, and the idle not waiting for the owed
events) each failed the induction in 8 to 10 s.

The unit test ``l1_restart_twice`` runs two resyncs with the readout
stalled. In each, 32 entries are held and one accept is counted on the newest
before the resync. The test checks that ``ak_l1_idle`` stays low for 400
cycles while the readout is stalled, releases the readout, and checks at the
idle that at most 8 of the events owed from before the resync (what the
readout FIFO holds) have not reached the sink. Between the idle and the
restart it stalls the readout again, fills the 32 entries and counts one more
accept on the newest, and after the restart it counts 2 accepts there,
numbered from zero. Every event is checked in order after the release. The
earlier form of the test, whose two resyncs passed their idle with the
readout still stalled, failed on the unit before this wait with event 35
numbered 2 where its accept had 0. ``l1_restart_count`` runs the same resync with 2 and
then no accept counted before the restart and 3 and 2 after it. In every test
that binds ``ak_l1_sva`` (``l1_*`` and ``harness_*``), ``a_restart_unbroken``
fails when a restart finds a queue entry or the reader still holding the
break of the restart before it.

``l1_lost`` drops the rule that keeps lost accepts out and checks the one
that defines them. With ``OVF_W`` of 2, at most 3 accepts in a row that take
no entry are answered, and ``a_lost_no_event`` fails on an event for the
fourth. On the earlier reader, which limited its pending overflow events
rather than the run of accepts, it failed at step 16: with the writer lag at
its limit, the queue empty and the sink taking the overflow events, the fourth
accept in a row was counted among the pending events and got an event. The
trigger unit now counts the run of accepts without an entry since the last
one that took an entry, and ``l1_lost`` passes to depth 20 (876 s at a load
average of about 13).

In simulation, ``l1_lost_drop`` loses 300 accepts, one per cycle, while a walk
reports a corrected error in each of 14 records. The 14 lost accepts that find
the unit's lost-accept entry still waiting behind those results are counted in
``ACCEPTS_LOST`` and raise ``ak_l1_log_drop``, and the other 286 are logged
with their crossing and crossing id. The test fails when no entry is dropped.

``l1_bound`` checks the readout latency of the interface reference,
``96 + (STARVE_LIMIT + 1) * N`` ready cycles from an event's start to its
trailer, on one accept that the solver picks. It counts the cycles with
``ak_ro_tready`` high from the latest of the accept, the trailer before it and
the close of its crossing when the accept was live and the crossing open.
``a_event_bound`` of ``ak_pdc_chain_sva`` checks the same bound in simulation
of the whole block. The proof adds these input rules:

=================== ============================================================
Input               Rule
=================== ============================================================
state               after the sweep, no resync, no ECC error and no bad link
strobes             at least 48 cycles apart, and no accept in a strobe cycle
descriptor table    every read answered within 15 cycles of its request
                    (``AK_DT_WAIT_MAX`` and ``AK_DT_READ_LATENCY``)
store               every read granted within ``STARVE + 1`` cycles
free port           every command taken within ``STARVE + 2`` cycles
descriptors         a record count of at most 5, so a walk spans up to two
                    pages
closes              in order, each after the tick of its crossing and only once
                    the expiry engine has passed the crossing 4 before it
zone reader         finishes closed crossings in order
=================== ============================================================

The strobe spacing keeps the expiry engine, which may take ``40 + 2 *
STARVE_LIMIT`` cycles per crossing, from falling a whole counter range behind
at 16 crossing numbers.

``l1_bound`` is bounded. An event of ``N`` records breaks the bound only after
``97 + 2 N`` ready cycles, so a run to depth 100 reaches only events that
start within the first two cycles after reset, with the unit otherwise idle.
With the fixed part of the bound lowered from 96 to 20 cycles in a copy of the
wrapper, the run fails at step 24, so the count and the check work on the
events that it reaches. Deeper runs grow too slow for ``make formal``. A run
to depth 110 spent about three minutes on step 100 alone and was stopped after
six more minutes in step 101. Two induction attempts on the bound did not
close. A k-induction of length 4 failed because the wrapper's cycle count of
the picked accept can start at any value in an unreachable state, and
bounding it would need an invariant that ties the count to the progress of
the queue, the reader and both ports. IC3 (``abc pdr``) had not converged at
frame 12 when its limit of 1,500 s stopped it. The readout latency is
therefore not proved.

``l1_cover`` reaches an overflow event behind a queued one, a resync event and
the trailer of a walk under the rules of ``l1_order``, to show that its
assumptions leave those paths open.

Page ownership is also checked on the free-list manager alone
(``wr_free_own``) and the window on the writer (``wr_window``). The bounded
harness proofs ``store_own``, ``store_event`` and ``store_late`` check that
the units work together in the first cycles after reset. ``wr_window`` is a
k-induction of depth 1 with the ``bitwuzla`` solver, closed by the wrapper's
helper assertion ``a_inv_window``, and ``yices`` did not finish its step within
7 minutes. ``wr_free_own`` is bounded, because its induction step did not
finish with any of the three solvers. The store harness guide gives the runs.

A bounded proof checks every input sequence of up to its depth in cycles from
reset and nothing beyond it. An induction proof holds for every reachable
state.

======================== ======================== =============== ========== ===== ======== ================
Property                 Checker                  Proof           Kind       Depth Time (s) Simulation tests
======================== ======================== =============== ========== ===== ======== ================
``a_fifo_count``         ``ak_lrx_fifo_sva``      ``lrx_fifo``    induction  –     132      ``lrx_*``
``a_fifo_order``         ``ak_lrx_fifo_sva``      ``lrx_fifo``    induction  –     132      ``lrx_*``
``a_fifo_ram_collision`` ``ak_lrx_fifo_sva``      ``lrx_fifo``    induction  –     132      ``lrx_*``
``a_mrg_flow_count``     ``ak_mrg_flow_sva``      ``mrg_flow``    induction  3     416      ``mrg_*``
``a_mrg_flow_order``     ``ak_mrg_flow_sva``      ``mrg_flow``    induction  3     416      ``mrg_*``
``a_mrg_oldest``         ``ak_mrg_flow_sva``      ``mrg_oldest``  induction  3     375      ``mrg_*``
``a_own_sweep``          ``ak_store_harness_sva`` ``store_own``   bounded    20    293      ``harness_*``
``a_own_pop``            ``ak_store_harness_sva`` ``store_own``   bounded    20    293      ``harness_*``
``a_own_pop_data``       ``ak_store_harness_sva`` ``store_own``   bounded    20    293      ``harness_*``
``a_own_write``          ``ak_store_harness_sva`` ``store_own``   bounded    20    293      ``harness_*``
``a_own_close``          ``ak_store_harness_sva`` ``store_own``   bounded    20    293      ``harness_*``
``a_own_free``           ``ak_store_harness_sva`` ``store_own``   bounded    20    293      ``harness_*``
``a_own_splice``         ``ak_store_harness_sva`` ``store_own``   bounded    20    293      ``harness_*``
``a_own_read``           ``ak_store_harness_sva`` ``store_own``   bounded    20    293      ``harness_*``
``a_own_lists``          ``ak_store_harness_sva`` ``store_own``   bounded    20    293      ``harness_*``
``a_own_used``           ``ak_store_harness_sva`` ``store_own``   bounded    20    293      ``harness_*``
``a_event_order``        ``ak_store_harness_sva`` ``store_event`` bounded    20    947      ``harness_*``
``a_accept_capacity``    ``ak_store_harness_sva`` ``store_event`` bounded    20    947      ``harness_*``
``a_event_bound``        ``ak_store_harness_sva`` none            not proved                ``harness_*``
``a_no_late_store``      ``ak_store_harness_sva`` ``store_late``  bounded    22    178      ``harness_*``
``a_order_owed``         ``ak_l1_formal``         ``l1_order``    induction  2     11       ``l1_*``, ``harness_*``
``a_order_number``       ``ak_l1_formal``         ``l1_order``    induction  2     11       ``l1_*``, ``harness_*``
``a_helper_*`` (7)       ``ak_l1_formal``         ``l1_order``    induction  2     11       ``l1_*``, ``harness_*``
``c_order_*`` (3)        ``ak_l1_formal``         ``l1_cover``    cover      20    32       none
``a_order_number``       ``ak_l1_formal``         ``l1_restart``  induction  2     190      ``l1_restart_*``
``a_lost_no_event``      ``ak_l1_formal``         ``l1_lost``     bounded    20    618      ``l1_lost``
``a_bound_event``        ``ak_l1_formal``         ``l1_bound``    bounded    100   262      ``l1_*``, ``harness_*``
``a_take_buffer``        ``ak_wr_free_formal``    ``wr_free_own`` bounded    20    95       none
``a_pop_head``           ``ak_wr_free_formal``    ``wr_free_own`` bounded    20    95       none
``a_splice_tail``        ``ak_wr_free_formal``    ``wr_free_own`` bounded    20    95       none
``a_write_splice``       ``ak_wr_free_formal``    ``wr_free_own`` bounded    20    95       none
``a_window_store``       ``ak_wr_window_formal``  ``wr_window``   induction  1     39       ``wr_*``, ``harness_*``
======================== ======================== =============== ========== ===== ======== ================

The times are wall-clock seconds of the ``make formal`` run inside a local
``.ci/run`` of this tree (four proofs at a time beside the tests on 8 cores).
In that run ``l1_order`` and ``wr_free_own`` failed because their wrappers
did not yet follow the trigger unit's run count and the free-list manager's
new crossing-id port. After the fix they were run alone and took 11 s and
95 s. ``l1_restart`` was run alone as the k-induction above and was proved in
190 s. In an earlier tree, ``l1_order``,
``l1_bound``, ``l1_cover`` and ``l1_lost`` were run alone and passed in 11 s,
31 s, 18 s and 266 s. ``mrg_flow`` is a k-induction whose step is closed by the wrapper's
``a_helper`` (see above), and ``mrg_oldest`` leaves that helper out.

``store_event`` ran to depth 22 and failed ``a_event_order`` at step 19. With
the proof's 4-entry trigger queue, an accept that found every entry held while
the only queued entry left for the reader was counted on that entry after the
reader had taken its overflow count, so its overflow event was never sent. The
trigger unit now counts such an accept on the reader's pending overflow
events, as it does while the writer lags at its limit, and the proof holds to
depth 20. Depth 22 then did not finish within the 1,500 s time-out on the
loaded machine (step 21 alone was still running after 850 s), so the proof
runs to depth 20, with the time of a run of ``make formal-store_event`` alone
in the table.

At depth 20, ``wr_free_own`` does not reach a list that is down to its last page:
a copy of ``ak_wr_free`` that pops a list's last page still passes it, while a
copy whose take leaves the page in the buffer fails the helper
``a_inv_buffer`` at step 17, and ``a_take_buffer`` at step 18 when the helpers
are left out. The ownership properties of ``wr_free_own`` run in no simulation
test. The harness checker checks the same moves at the writer's ports in the
harness tests (``a_own_pop``, ``a_own_write`` and ``a_own_splice``).

The store proofs are bounded and do not cover a page's whole life, which ends
at step 38 at the earliest. The store harness guide gives the measurement and
the deeper and inductive runs that did not finish in the time that ``make
formal`` allows. ``a_event_bound`` checks the readout latency of the interface
reference, at least 96 ready cycles after an event's start, so no store proof
can reach it and it is left out of them rather than passed without being
tested. The harness tests check it, and their longest event took 35 ready
cycles.

Every property also runs as a concurrent assertion in simulation, in the tests
named in the last column.

Unit checkers at the top level
==============================

The checkers of ``dv/sva`` carry their own bind statements, and one build of
the testbench compiles all of them with the block. Three runs share that
build, so the checkers see the mixed disturbances, the target load and the
link faults together: ``top_mixed_sva`` is ``top_mixed`` with its seed,
``e2e_load_sva`` is the target load of ``e2e_load`` over 2,000 crossings, and
``e2e_recovery_sva`` is ``e2e_recovery`` with its seed over 8,000 crossings.
They have the pass criteria of the runs they repeat, and a checker that fires
fails the run.

The return of a chain after expiry runs through the trigger unit and the
writer's free-list manager, so no unit checker sees all of it. The checker
``ak_pdc_chain_sva`` is bound into ``ak_pdc`` and only the builds of the whole
block compile it. It follows every chain from the due edge of its crossing, or
from the transfer of the trailer of the event that owns it, through the free
command to the grant of its splice write, and checks the two bounds of the
interface reference (Expiry) at the ``STARVE_LIMIT`` in force:

============================================ ==========================
Chain                                        In a free list within
============================================ ==========================
taken by no accept, from the due edge        ``44 + 4 * STARVE_LIMIT``
handed over, from its event's trailer        ``2 * STARVE_LIMIT + 3``
============================================ ==========================

Quarantined chains, chains on the way during a resync and every chain freed
after the first ECC report of the run are left out, because the reference
states the bounds only without them. The run prints how many chains of each
kind were checked and the worst figure.

Bus, readback, writer lag and long backlogs
===========================================

These cases live in ``dv/e2e/ak_e2e_bus_cases.svh`` and are checked by
``dv/e2e/ak_e2e_bus_check.py`` after the model and the comparison. The model
bounds the writer lag from the logged zone stalls: during a stall it lies
between the strobes since the stall began less 64 and those strobes plus 2,
and after the stall it falls back to 0 by the ``C`` record, or else within 16
cycles per lagging crossing. After a stall of more than 992 crossings the
expiry engine can still hold the writer, so the model adds 72 cycles per
lagging crossing to the ``C`` record.
An accept whose lower bound is at the limit (1,984) must be a trigger overflow,
one whose upper bound is below it is judged as usual, and crossings open during
a stall or before the writer has caught up are not compared. Every case with
accepts also runs the readout bound of the trigger checker.

====================== ============================================== ============================================== ==================================================
Test                   Stimulus                                       Cover points                                   Pass criteria
====================== ============================================== ============================================== ==================================================
``top_swap_no_wait``   Swap named 2,000 crossings ahead, strobe       shadow write while a swap is pending, second   every shadow write refused with PSLVERR and no
                       stopped, resync written over APB, restart at   swap request, table reads with the strobe      wait state, ``TBL_ADDR`` and the entry unchanged,
                       a marked strobe, period 8                      stopped, resync with a pending swap            resync waits for the mark, swap still pending
``top_swap_restart``   As ``top_swap_no_wait``, with the marked       restart as soon as the resync waits for its    the same, and every end marker after the restart
                       strobe sent as soon as ``RESYNC_WAIT_MARK``    mark                                           within ``(W + 1) P + 64``
                       reads 1
``top_xlt_readback``   Target load, 2,200 crossings, both translator  continuous table reads beside full lookups     comparison passes, no late hit or drop, end
                       copies read in turn throughout                                                                markers within ``(W + 1) P + 64``, every entry
                                                                                                                     read as written, at least 2,000 crossings read
``top_writer_lag``     Zone outputs stalled for 2,200 crossings with  live accepts ahead of the writer, lag beyond   no live accept answered expired, overflow events
                       the links disabled, accepts at lags 200 to     the busy level and at the limit, the engine's  at the limit, ``STATUS.L1_BUSY`` against the lag,
                       2,100, period 8                                hold on the writer in the catch-up             readout bound, end markers of the catch-up at
                                                                                                                     most ``56 + 2 * STARVE_LIMIT`` cycles apart plus
                                                                                                                     one per record
``top_link_backlog``   Zone outputs stalled for 300 crossings with    frames that wait more than 255 crossings,      overflows and no time-stamp error on either link,
                       two links running, then every word of link 1   a loss of more than 2,047 frames, error-log    one log entry of link 1 on the first crossing of
                       corrupted for 2,100 crossings, period 8        entries of a link                              the model's 32-crossing range and none for open
                                                                                                                     crossings, comparison after the recovery
``top_xlt_write_load`` Sixteen links in fixed single mode at period   shadow writes beside a merger with every link  every entry reads back as written, no hold at the
                       64, W 24, every 20 crossings a burst of 60     backlogged, a read of the entry right after    translator input in a shadow write or without a
                       single hits per link, shadow writes chained    its write, holds at the translator input by    read or downstream stall, at most one held cycle
                       with a read of each entry, 256 entries per     read and by downstream stall, two swaps        per read and one in 16, half the writes with every
                       round, a swap after each of two rounds                                                        link backlogged, later clusters on the written
                                                                                                                     entries, comparison passes
====================== ============================================== ============================================== ==================================================

Accept loss and slipped links
=============================

These cases live in ``dv/e2e/ak_e2e_limit_cases.svh`` and are checked by
``dv/e2e/ak_e2e_limit_check.py`` after the model and the comparison. The model
answers at most 1,023 accepts that take no entry between two that take one.
It counts the run of such accepts from the last accept that surely took an
entry, and an accept beyond 1,023 then carries a ``lost`` outcome, which the
comparator passes over when the next event does not match it. The case checker
knows that the readout was stalled, so it checks the exact split of the burst.

A slipped link that sends old hits at close to one per cycle holds the heads of
every other link, because the merger grants the oldest head first. Their
clusters and frame ends wait, progress comes late, and so does every early
close, by an amount that the reference does not bound. The slipped links
therefore name crossings ``W + 2`` and ``W + 3`` before their marker, so each
hit is committed after tick ``n + W + 1`` of its crossing ``n`` and is late
whatever the merger's order and the progress. The checker confirms this for
every hit of the model's decoded clusters before it compares ``LATE_HITS``
with the hits sent. It checks the end-marker bound of the reference and reports
the longest wait of an early close, without a bound of its own.

====================== ============================================== ============================================== ==================================================
Test                   Stimulus                                       Cover points                                   Pass criteria
====================== ============================================== ============================================== ==================================================
``top_accepts_lost``   Four links, error log cleared and the readout  queue full with 1,023 overflow events          the first 32 accepts full events, the next
                       stalled at crossing 60, then 1,155 accepts,    pending, accepts with no event, log full of    1,023 overflow events, the rest no event,
                       one per cycle, of ages 10 to 41, the readout   their entries                                  ``ACCEPTS_LOST`` 100 while stalled, the log full
                       released, and one accept after the drain                                                      with the first lost accepts in order (cause 10,
                                                                                                                     source 21, the current crossing, the accept's
                                                                                                                     crossing id) and the rest counted in ``LOST``,
                                                                                                                     event numbers counting the lost accepts,
                                                                                                                     ``ACCEPTS`` equal to ``EVENTS`` plus
                                                                                                                     ``ACCEPTS_LOST`` after the drain, readout bound,
                                                                                                                     comparison passes
``top_slipped_link``   Four links at period 64, link 0 in fixed       late flags of two crossings in turn at about   every hit of link 0 committed after its
                       single mode sending 60 hits per frame, all     one per cycle beside closes, early closes      crossing's latest close, every crossing closed
                       for the crossings ``W + 2`` and ``W + 3``      held back by merger progress                   with its end marker on all eight zones, ``CLOSED``
                       before its marker, accepts of age 4 to 40 at                                                  and ``LATE_HITS`` equal to the model's, every hit
                       random                                                                                        of link 0 late, end markers within
                                                                                                                     ``(W + 1) P + 64``, events that read a crossing
                                                                                                                     after its late hits carry the late flag,
                                                                                                                     comparison passes
``top_slipped_pair``   As ``top_slipped_link`` with links 0 and 1     late flags with no gap between frames          as ``top_slipped_link``
                       slipped, 30 hits per frame each, link 1
                       delayed by half a period so that its frames
                       fill the gaps between those of link 0
====================== ============================================== ============================================== ==================================================

Token floods
============

These cases live in ``dv/e2e/ak_e2e_flood_cases.svh`` and are checked by
``dv/e2e/ak_e2e_flood_check.py`` after the model and the comparison. In each
of them every link raises more error tokens than the merger can pass, because
a slipped frame costs a token on ``e``, one on ``m`` while its age is 1 to 32
and one for each hit. The zone outputs and the readout are ready in every
cycle and no accept is sent, so the end-marker bound of the interface reference
applies to every crossing whose tick ``n + W + 1`` has come. The case process
pops the error log whenever it holds an entry, and the checker reads the
entries from the stimulus log.

The model predicts few crossings exactly in a flood. Its error-log entries are
mostly possible rather than sure, so the checker also holds the log against
the zones: every crossing ended with the incomplete flag needs an incomplete
close in the log unless ``LOST`` covers it, and every incomplete close must
name a crossing ended with that flag and a nonzero mask.

======================= ============================================= =================================================
Test                    Stimulus                                      Pass criteria
======================= ============================================= =================================================
``top_flood_gap``       Default registers, sixteen links in fixed     every end marker on every zone within
                        single mode at 0.4 clusters a crossing, the   ``(W + 1) P + 64``, one more cycle per record of
                        frames of crossings 16 to 18 left out so that a crossing closed at its latest tick, no
                        every later marker names ``e + 3``,           crossing flagged with a link FIFO overflow and
                        ``LINK_ENABLE`` 0x0001 three edges after      no overflow counted, per-link counters,
                        strobe 31 and 0xFFFF two edges after strobe   ``LATE_HITS``, ``FULL_DROPS``, ``CLOSED`` and
                        48                                            ``FLAG_COUNT`` as the model and the zones give
                                                                      them, every error-log entry predicted, every
                                                                      sure one present unless lost, comparison passes
``top_flood_window``    Period 16, sixteen links at 0.6 clusters a    as ``top_flood_gap``, with the bound of the
                        crossing in mixed formats, eight rounds in    largest window
                        which the frames stop for three crossings
                        and resume slipped, ``WINDOW`` lowered to 3
                        to 6 before the resume and restored after
                        it, then the links disabled for 24 crossings
                        and enabled again
``top_flood_slipped``   Period 24, sixteen links sending empty        as ``top_flood_gap``, and a time-stamp error
                        frames whose markers name the crossing        counted on every link for each slipped frame
                        before their own from crossing 50, 2,500
                        crossings
======================= ============================================= =================================================

The links of ``top_flood_window`` stay disabled until the tokens that their
parsers have already taken can have gone out. A frame that a parser still holds
at the enable could be decoded after it and be adopted, and the links would
then stay slipped. ``top_flood_slipped`` needs no disable, because a frame that
waits long enough in its FIFO has a marker older than 32 crossings and raises
one token, which the merger can pass at period 24.

``top_flood_stall`` runs the slipped flood of ``top_flood_slipped`` and stalls
every zone output for 40 crossings, from strobe 100, after which the outputs
are ready in every cycle. The end-marker bound holds only while every zone
output is ready, so it is applied from 64 crossings after the release. By then
the writer has had well over the 16 cycles per held crossing that the model
allows it to catch up. A link held back in the stall can overflow its FIFO,
so only crossings from that point on must be free of the overflow flag.

======================= ============================================= =================================================
Test                    Stimulus                                      Pass criteria
======================= ============================================= =================================================
``top_flood_stall``     Period 24, sixteen links sending empty        every end marker of a crossing ticked 64 or more
                        frames whose markers name the crossing        crossings after the release within
                        before their own from crossing 50, every      ``(W + 1) P + 64``, one more cycle per record of
                        zone output stalled from strobe 100 to 140    a crossing closed at its latest tick, no
                        and then ready for good, 480 crossings        overflow flag on those crossings, and the other
                                                                      criteria of ``top_flood_slipped``
======================= ============================================= =================================================

Error log under a flood of closed crossings
-------------------------------------------

``top_flood_log`` fills the writer's side of the error log with both kinds of
entry that the writer raises at the merger's rate. Every link is delayed by 12
crossings, past the latest close at tick ``n + W + 1``, so every crossing
closes incomplete with mask 0xFFFF. From crossing 20 on, every marker names the
crossing before its own, and each frame then raises two time-stamp tokens on
crossings that have already closed. The 32 tokens of a crossing take every
one of the 32 beats that the ticks leave free at period 33. The frames stop 40
crossings before the end, so that every token reaches the writer after the
latest tick of the crossing it names. The model then leaves no entry open
except the close of crossing 0, which has no strobe, and the checker counts
that entry as raised once it has been read.

The case process reads ``ERRLOG0`` and ``ERRLOG1`` in back-to-back transfers,
which pop an entry every 4 cycles against 33 entries raised a crossing. The log
therefore fills, and most entries are counted in ``LOST``. The testbench sums
the writer's drop output (``dut.u_wr.ak_wr_log_drop``) in every cycle. You can
change the lag and the first slipped crossing with ``+lag`` and
``+slip_from``.

======================= ============================================= =================================================
Test                    Stimulus                                      Pass criteria
======================= ============================================= =================================================
``top_flood_log``       Period 33, sixteen links sending empty        entries read plus ``LOST`` equal the entries the
                        frames 12 crossings late, markers one         model raises, every entry read raised by the
                        crossing back from crossing 20, frames        model with its cause, source, crossing and
                        stopped 40 crossings before the end, 500      detail, incomplete closes read in crossing order
                        crossings, the log read back to back          and the tokens of every link in its order, no
                                                                      drop by the writer's queue, no close read after
                                                                      a token of a later crossing, at least ``P - 3``
                                                                      tokens of closed crossings a crossing, ``LOST``
                                                                      not zero, and the checks of ``top_flood_gap``
                                                                      except the error-log ones
======================= ============================================= =================================================

A resync in a flood
-------------------

``top_flood_resync`` writes ``CTRL.RESYNC`` in the middle of a flood and lowers
``WINDOW`` twice after the restart while the flood has started again. Every
link leaves out the frames of crossings 16 to 18 of each run, because the link
models count their crossings from 0 again at the marked strobe. The case then
disables every link until the tokens that their parsers hold have gone out, so
that the run ends on adopted links and no link FIFO overflows, which the model
does not predict. Besides the flood checks, the resync checks of
``dv/e2e/ak_e2e_resync_check.py`` run, and the comparison runs in its resync
mode.

The end-marker bound applies to the crossings ticked from the restart on and to
those whose bound runs out before the resync write. The crossings between the
write and the restart are held to a normal close or to the resync close, as
described in `Resync end markers and strobe periods`_.

======================= ============================================= =================================================
Test                    Stimulus                                      Pass criteria
======================= ============================================= =================================================
``top_flood_resync``    Default registers, sixteen links in mixed     as ``top_flood_gap`` on the crossings that the
                        formats, the even links at 0.25 clusters a    bound applies to, an end marker on every zone for
                        crossing, the frames of crossings 16 to 18    every crossing that the restart owes, each held
                        of each run left out, ``CTRL.RESYNC``         to its normal close ahead of the first resync
                        within a period after strobe 50 and the       close and to the resync close from it on,
                        first strobe marked once                      ``RESYNC_WAIT_MARK`` within ``AK_RESYNC_MAX``,
                        ``RESYNC_WAIT_MARK`` reads 1, ``WINDOW``      one empty resync event for the accept sent in the
                        lowered to 3 to 6 at crossings 24 and 30 of   resync, the new crossing 0 as the model gives it,
                        the new run and restored four crossings       ``LATE_HITS`` within the model, comparison passes
                        later, ``LINK_ENABLE`` 0 at crossing 37 and
                        0xFFFF at crossing 61, 320 crossings
======================= ============================================= =================================================

Writer lag past the crossing range, WINDOW changes and rejected markers
=======================================================================

These cases live in ``dv/e2e/ak_e2e_window_cases.svh`` and are checked by
``dv/e2e/ak_e2e_window_check.py``. The file claims its test names when the
testbench starts and runs each case beside the main traffic loop, so the
testbench needs only its include line. Once the logs are closed, the case
process runs its checker, and for the ``WINDOW`` and adopt-mode cases the model
before it.

The checker names crossings by counting end markers, because every crossing
ends with exactly one end marker on each zone in order, and a lag past 4,096
crossings repeats every crossing id four times. ``top_lag_wrap`` stops the
strobe once the zones have run 400 crossings after the release, so the lag can
only fall, and it bounds the catch-up by the gap of the interface reference
(Writer lag) between end markers. It then waits ``(1024 - L) * 72`` cycles,
after which the expiry engine has passed every crossing of age ``L + 1`` or
more. For the first ``1023 - L`` crossings after the strobe resumes, a close
cannot wait for the engine, so the end-marker bound applies to them.

``top_lag_wrap_running`` shares the stall, the release and the accepts of
young crossings with ``top_lag_wrap`` but keeps the strobe running through the
catch-up. At period 8 the reference gives no bound on such a catch-up, because
a gap of ``56 + 2 * STARVE_LIMIT`` cycles between end markers is longer than
the period. The case therefore waits for the return as long as the reference
allows for the catch-up with the strobe stopped, ``(lag + 2) * (56 + 2 *
STARVE_LIMIT)`` cycles (46,222 strobes for a stall of 4,200), and it ends the
run 1,100 crossings after the return, so that every descriptor is used once
more. Every crossing from the first after the release whose end markers meet
``(W + 1) P + 64`` on every zone must meet that bound. At the engine's pace the
latency then falls by a few cycles per crossing, so the lag counts as back at 0
or 1 from the first crossing whose latency is within one strobe period of the
lowest latency of the crossings after it, and the gap bound of the catch-up
applies up to there.

``top_lag_stall_long`` runs the same catch-up after a stall of 65,664
crossings, which leaves a lag of at least 65,600 crossings, past any 16-bit
count of the lag or of the waiting ticks. It sends no accepts. The strobe runs
at period 64 from the release to shorten the catch-up and at period 8 again
from the return. Each crossing is then held to ``(W + 1) P + 64`` with the
period over its own window, from its strobe to the tick that closes it at the
latest, and the few crossings whose window holds a change of the period are
left out of that bound. Both running cases end the catch-up early when no end
marker has come for 416 cycles (four gaps of the catch-up and the transport)
while crossings wait, because the writer has then stopped. The run goes on for
100 crossings more, and the checker names the zone, the cycle of its last end
marker and the crossings left open.

Both checkers bound the writer lag at an accept or a status read from the end
markers. The writer has taken the tick of every crossing that has ended, and
not the tick that closes the first crossing that has no end marker 64 cycles
later. Up to 64 closed crossings can wait in the zone FIFOs of a stalled
output, and the lower bound leaves them out. An accept whose lag is surely at
the limit must get a trigger-overflow event, and one whose lag is surely below
it a full event.

The reference does not say from which crossing a write of ``WINDOW`` takes
effect. The model therefore leaves every crossing that is open at such a
write undecided and lists the records that the links sent to it before their
frame ends. A crossing that closes without the incomplete flag must hold all
of them. ``top_window_lower_sva`` runs the same case in the build with every
unit checker bound, where no checker may fire.

======================== ============================================== ============================================== ==================================================
Test                     Stimulus                                       Cover points                                   Pass criteria
======================== ============================================== ============================================== ==================================================
``top_lag_wrap``         One link of empty frames at period 8, zone     writer lag past 4,096 crossings, catch-up      the lag above 4,096 at the release, end markers
                         outputs stalled for 4,200 crossings, released  across the crossing range, expiry engine       of the catch-up at most ``56 + 2 * STARVE_LIMIT``
                         for good, 400 more crossings, strobe stopped   pacing the writer                              cycles apart plus one per record, every crossing
                         until the writer has caught up, then 200                                                      up to the stop closed, ``ak_busy_o`` and
                         crossings with accepts of ages 2 to 12                                                        ``STATUS.L1_BUSY`` low after the catch-up,
                                                                                                                       end markers within ``(W + 1) P + 64`` and
                                                                                                                       unflagged, every accept a full event within the
                                                                                                                       readout bound
``top_lag_wrap_running`` As ``top_lag_wrap``, with the strobe running   catch-up against a running strobe at period 8, end markers of the catch-up within the gap of
                         through the catch-up, accepts of ages 5 and 12 accepts at and below the lag limit while the   ``top_lag_wrap``, the return within the wait, then
                         at 100 and 600 crossings after the release,    writer lags                                    every crossing within ``(W + 1) P + 64`` and
                         one of age 3 once fewer than 1,500 crossings                                                  unflagged for 1,100 crossings, exactly one end
                         are open, then 1,100 crossings with accepts of                                                marker per crossing and zone in order, overflow
                         ages 2 to 12                                                                                  events at the limit, full events below it, each
                                                                                                                       within the readout bound
``top_lag_stall_long``   One link of empty frames at period 8, zone     writer lag and waiting ticks past a 16-bit     the lag at least 65,600 at the release, end
                         outputs stalled for 65,664 crossings,          count, catch-up against a running strobe at    markers of the catch-up within the gap of
                         released for good with the strobe at period    period 64, expiry engine pacing the writer     ``top_lag_wrap``, the return within the wait,
                         64, period 8 again from the return for 1,100                                                  then every crossing within ``(W + 1) P + 64``
                         crossings, no accepts                                                                         and unflagged for 1,100 crossings, exactly one
                                                                                                                       end marker per crossing and zone in order,
                                                                                                                       ``ak_busy_o`` and ``STATUS.L1_BUSY`` set in
                                                                                                                       the stall and clear after the return
``top_window_lower``     Sixteen links at 0.6 cluster per crossing,     WINDOW write while crossings are open, incom-  no record that a link did not send, every
                         period 16, eight times: links stopped after a  plete flag from a shorter window               crossing open at a write that closes without the
                         strobe, ``WINDOW`` lowered to 1, 3 or 2 30 to                                                 incomplete flag holds every record sent to it
                         40 cycles later, restored, links restarted                                                    before its links' frame ends, comparison passes
``top_adopt_reject``     Link 7 alone in fixed single mode at period    open cluster at the end of a frame whose       each cluster stored in its crossing, which closes
                         24, W 4, markers naming the crossing two       marker adopt mode rejects                      incomplete, ``LATE_HITS`` equal to the model's
                         ahead, four times a two-hit cluster in frame                                                  (0), comparison passes
                         ``s``, eight empty frames and a one-hit
                         cluster in frame ``s + 9``
``top_stall_swap``       Sixteen fixed single-mode links at 0.3         swap requested during a zone stall, clusters   every cluster below ``S`` that reaches the zones
                         cluster per crossing, period 8, W 4, zone      of crossings below ``S`` held through a stall  translated with the copy active at the request,
                         outputs stalled from crossing 3 for 4,300      past the crossing range                        from ``S`` on with the new copy, the checks of the
                         strobes, shadow entries rewritten from                                                        traffic stall, ``SWAP_PENDING`` clear and
                         crossing 303, ``XLT_SWAP_CN`` 985 and                                                         ``SWAP_DONE`` set at the end
                         ``CTRL.SWAP`` at crossing 885
======================== ============================================== ============================================== ==================================================

Resync end markers and strobe periods
=====================================

These cases live in ``dv/e2e/ak_e2e_resync_cases.svh`` and are checked by
``dv/e2e/ak_e2e_resync_check.py`` after the model and the comparison. Eight
links run light traffic and a resync is written with every output ready. The
testbench polls ``STATUS`` and logs the first read of ``RESYNC_WAIT_MARK`` as
an ``M`` record, which settles the restart at the next marked strobe.

The model leaves the crossings ticked between the write and the restart
optional, and the crossings open at the write optional when the run ends
within ``AK_RESYNC_MAX`` of the write. In every top-level test with a
resync, the top-level check makes both kinds required before it compares:
each gets exactly one end marker on every zone output, in crossing order
(``ak_resync.py`` in the model).

The writer closes as usual until step 3 of the resync (interface reference,
Resync), so each of these crossings can close in one of two ways. A normal
close is the one that the model gives when it runs the log again without the
resync but with the front end stopped at the write, and it is compared with
those records, flags and error-log entries. A resync close carries the resync
flag, and one ticked in the resync carries no records. The writer switches
from the first to the second once, in crossing order. The check takes the
first crossing whose end marker carries the resync flag on any zone as the
switch, then holds every crossing ahead of it to its normal close and every
crossing from it on to the resync close. A crossing ahead of the switch that
the model cannot close normally before the restart therefore fails the
comparison. The check reports the switch of every resync, and for every resync
and zone the crossings with no end marker or with more than one, and the
longest time from the tick of a crossing closed with the resync flag to its
end marker, which it does not bound. A second end marker of an old crossing 0
that comes right before the new crossing 0 has the same crossing id and is
taken for the new one, so the comparison and not this check rejects it.

The case checker adds checks of its own. ``RESYNC_WAIT_MARK`` must read 1
within ``AK_RESYNC_MAX`` of the write. Every accept must get exactly one
event, in accept order, numbered from 0 after the reset and after each
restart, and an accept sampled from the edge of the write to the marked
strobe must get an empty event flagged resync. After every restart whose new
crossing 0 the model predicts, that crossing must have one end marker on every
zone output, none of them before the model's earliest close (the frame ends
of every enabled link, or the tick ``W + 1``), with the model's records and
flags, and ``LATE_HITS`` must lie within the model's sure and timing-dependent
late hits. The checker names each restart whose new crossing 0 it leaves out,
and it fails when it can check none.

The cases behind a crossing 0 write ``CTRL.RESYNC`` once every link's frame
of crossing 0 is in and before any frame of crossing 1 can arrive, so the
restart reloads completion pointers that all stand at crossing 0. The
testbench waits until every driven link model has sent its frame of crossing
0, and the write completes 12 edges after the last marker reaches the port.
A write later than the strobe of crossing 2 fails the test. These
cases draw their strobe period and window from the seed, so each seed runs
different timing.

The period case runs once per strobe period, because a block that never
reaches step 8 stays in the resync until a reset. At a period where
``RESYNC_WAIT_MARK`` has not been read 45,000 cycles after the write, the
strobe is marked anyway, which the model takes as the restart.

The chained case writes ``CTRL.RESYNC`` at a set distance from the marked
strobe that ends the resync before it. The distance is counted from the edge
that samples the marked strobe to the edge that completes the write. A write
at distance 0 falls in the resync that the strobe ends, so the model ignores
it, and the testbench expects ``RESYNC_BUSY`` clear 40 cycles later. When the
block ignores a write at any other distance, the testbench reports it and
writes again, so the next distance still follows a restart.

=========================== ========================================= ============================================ =============================================
Test                        Stimulus                                  Cover points                                 Pass criteria
=========================== ========================================= ============================================ =============================================
``top_resync_markers``      Period 12, empty frames for ``W + 4``     restart during the catch-up after the        ``RESYNC_WAIT_MARK`` within 40,000 cycles of
                            crossings, resync at crossing 150 marked  descriptor sweep, restart long after it      the write, every crossing ticked before each
                            at the first strobe after                                                              restart with one end marker on all eight zones
                            ``RESYNC_WAIT_MARK`` reads 1, a second                                                 in order, after the restart ``CROSSING``,
                            at crossing 400 marked 100 to 199                                                      ``STATUS``, ``RESYNC_DONE``, ``STORE_USED``
                            crossings later                                                                        and ``RETIRED`` as the reference gives them,
                                                                                                                   events as above, comparison passes
``top_resync_periods_pP``   Empty frames for ``W + 4`` crossings,     resync at the shortest strobe periods        as ``top_resync_markers``
                            one resync at crossing 100, marked at
                            the first strobe after
                            ``RESYNC_WAIT_MARK`` reads 1, at period
                            ``P`` of 8, 9, 10, 11, 12 and 64
``top_resync_again``        Period 12, traffic throughout, ten        resync written 1, 2, 3, 4, 6, 13, 30 and 40  as ``top_resync_markers``, with
                            resyncs from crossing 60, each marked at  edges after a restart, write on the          ``RESYNC_BUSY`` set after each write and clear
                            the first strobe after                    marked strobe, accept with the marked        40 cycles after a write at distance 0, ten
                            ``RESYNC_WAIT_MARK``, the next            strobe                                       restarts
                            ``CTRL.RESYNC`` completing 0, 1, 2, 3,
                            4, 30, 13, 40 and 6 edges after the
                            marked strobe (a new resync after the
                            write at 0), accepts of ages 0 to
                            ``W + 2`` and older before and after
``top_resync_old_zero``     Period 8, traffic throughout, resync at   restart with the old run's tick of crossing  as ``top_resync_again``, the old crossing 0
                            crossing 3,850 held until the counter     0 on its way to the writer                   ending with the resync flag ahead of the new
                            wraps to 0, the next strobe marked with                                                crossing 0, two restarts
                            an accept, a second resync 2 edges later
``top_resync_zero_again``   Sixteen links at 0.3 cluster per          restart early in a run with every            as ``top_resync_again``, the new crossing 0
                            crossing, period 34 to 50 and W 4 to 10   completion pointer at crossing 0             of the second restart ending no earlier than
                            from the seed, L 40, an accept about                                                   the frame ends of every link, with every
                            every 6 crossings, resync at crossing                                                  record and no late hit, two restarts
                            20, the next ``CTRL.RESYNC`` written
                            after the frames of the new crossing 0
``top_resync_zero_wrap``    Sixteen links at 0.4 cluster per          restart after the counter's wrap with every  as ``top_resync_zero_again``, one restart
                            crossing, period 8 up to crossing 4,093   completion pointer at crossing 0
                            and 64 after it, W 2 to 10 from the
                            seed, L 100, resync written after the
                            frames of crossing 0 past the wrap
=========================== ========================================= ============================================ =============================================

Component self-tests
====================

The components and the model have their own tests, which run without the
block:

================= ===================================================================================
Test              What it checks
================= ===================================================================================
``tb_link``       Five link models (each format and hit mode, offsets 0 to 31, corrupted words,
                  slips, valid gaps, late clusters) against an independent checker, the Poisson load
                  of the target, nine sinks at 90 % and 50 % ready, the APB driver, and the model on
                  the logged stimulus against the faults that the link models injected
``tb_link_p8``    The same at period 8
``tb_link_p64``   The same at period 64
``tb_refmodel``   Check values of both CRCs, the centroid against the exact center, the zone code
                  table, the marker table cases, clustering, the mask, late hits, expiry, the queue,
                  the end markers of the crossings ticked in a resync (a restart behind an old
                  crossing 0 among them), the normal closes ahead of the first resync close and the
                  resync closes from it on, the completion pointers and the close of the new crossing
                  0 after a restart behind a crossing 0 early in a run and past the wrap, and the
                  comparator
================= ===================================================================================

You run them with ``make BUILD=build-tb test-tb_link`` and the like, or all
with ``make BUILD=build-tb test``.

Error-log queues
================

Two unit tests fill the queues in front of the error log, which no top-level
test fills:

========================== =========================================================================
Test                       What it checks
========================== =========================================================================
``wr_log_full``            Tokens of closed crossings in every free beat of 100 crossings, late hits,
                           and a flipped check bit in every descriptor entry and every list page read
                           with a scrub interval of 1, so that the writer's 16-entry queue fills and
                           free-list entries wait. A model of the queue, fed with the entries offered
                           at its ports, must match its fill in every cycle and its drop count
                           (``ak_wr_log_drop``) at the end. The test fails unless the queue was full,
                           an entry was dropped and a free-list entry waited.
``csr_errlog_sources``     A writer run of one entry per cycle beside two entries of each of eight
                           other sources in the run's first cycles, once with 32 entries in all and
                           once with 56. Nothing may be lost while the log has room, ``LOST`` must
                           count exactly the entries beyond 32, and the writer's entries must be read
                           back in order from its first.
========================== =========================================================================

Resync write after a restart
============================

The control unit's test ``csr_resync_again`` completes a ``CTRL.RESYNC``
write 0, 1, 2 and 3 edges after the marked strobe that ends a resync, with
the units answering each step after a fixed delay. The write on the marked
strobe's edge must be ignored and ``STATUS`` must then read ``0x001``. Every
later write must start a new resync, with ``STATUS`` reading ``0x00B`` and
``IRQ_STATUS.RESYNC_DONE`` set, which then runs to its own restart. The
testbench model of the sequencer takes a write in the cycle of the restart
pulse as a new resync, so ``ak_resync_hold`` must stay high across that
restart, and the test checks the distance from the restart to each write.

Free take wait
==============

``a_free_taken`` of ``ak_pdc_chain_sva`` checks both bounds of the interface
reference (Expiry) for the writer to take a free command, ``STARVE_LIMIT + 2``
cycles, or ``STARVE_LIMIT + 4`` when a store bank had several starved requests
at once during the wait. The writer's unit test ``wr_free_wait`` checks both
bounds too. It sends expiry frees back to back while
trigger-unit reads, late flags and a scrub interval of 1 keep the descriptor
table busy and zone reads hold the banks, so many frees wait for the
expiry-mark register. Each free that is not a quarantine must be taken within
``STARVE_LIMIT + 2`` cycles of its first offered cycle, or ``STARVE_LIMIT + 4``
when the arbiter of its splice bank had several starved requests at once
during the wait. The test fails unless 1,000 frees were checked and 50 of them
waited for the expiry-mark register.

Checker cases
=============

Every checker of ``dv/sva`` must hold on every input that the interface
reference allows. Four runs of the build with every checker bound add register
writes and sink settings to a base test while its traffic runs
(``dv/e2e/ak_e2e_checker_cases.svh``, chosen with ``+chk=``). Each of them
fails on a checker that takes a legal change of configuration for a fault.

============================= ================ ==========================================================
Test                          Base test        Stimulus
============================= ================ ==========================================================
``top_chk_rx_disable_sva``    ``e2e_w1``       Link 5 lags 20 crossings and the zone outputs stall, so
                                               the other parsers have words waiting. ``LINK_ENABLE`` is
                                               then written to 0x0001 between frames. The run fails
                                               when no disabled link had a word waiting.
``top_chk_scrub_lower_sva``   ``e2e_one_link`` ``SCRUB.INTERVAL`` 65,535 for 3,600 cycles, then 16, 8,
                                               65,535, 8, 768, 8 and 16.
``top_chk_starve_max_sva``    ``e2e_w1``       ``STARVE_LIMIT`` 255 at period 64, W 3 and L 8, about 48
                                               records a crossing, an accept about every 8 cycles and
                                               zone outputs ready 3 cycles in 4.
``top_chk_starve_change_sva`` ``e2e_w1``       The same traffic with an accept about every 80 cycles.
                                               ``STARVE_LIMIT`` goes from 7 to 1 ten times, 1,100
                                               cycles apart, and then alternately to 1 and 16 every 20
                                               to 60 cycles.
============================= ================ ==========================================================

A bound that depends on ``STARVE_LIMIT`` takes the largest value that the
register held during the wait it bounds, and the wider figures of the
interface reference (Expiry, Readout latency) apply when a store bank had
several starved requests at once during that wait. A scrub read of the
descriptor table is due once the cycles since the previous read reach the
interval in force, so a lowered interval makes it due at once.

Coverage
========

Every test model is built with line and cover-point coverage, and each test
writes its own coverage file, ``build/tests/NAME/coverage.dat``, in the same
run that decides its verdict. You run the tests, then merge and check their
coverage::

   make test
   make coverage

``make coverage`` reads the coverage file of every test in ``TESTS`` and fails
when one is missing or unreadable, naming each such test with its result, exit
code and last error. A test that stops at a failed check still writes its file,
because the coverage build replaces the runtime's fatal stop
(``dv/coverage/ak_coverage_exit.cpp``, built with ``VL_USER_FATAL``) with one
that writes the file first, so a failed test, a known failure included, counts
up to its stop. It merges the files with ``verilator_coverage`` into
``build/coverage/merged.dat``, writes an LCOV file
(``build/coverage/coverage.info``) and annotated sources
(``build/coverage/annotated``), applies the exclusions and prints the figures of
each unit (folder of ``rtl/``), of each file and in total, the largest runs of
missed lines, the exclusions and every cover point with its count. The report
is kept in ``build/coverage/report.txt``. ``COVERAGE=0`` builds plain models in
a build folder of their own, as the mutant runner does.

``make check`` runs the tests with coverage on and then ``make coverage`` on
the files of that run, which counts as one check.

Build cost
----------

Only line coverage (``--coverage-line``, which also places the branch points)
and the cover properties (``--coverage-user``) are built, and toggle coverage
is not. Every model is compiled with ``-O1`` for its run-time code and ``-O0``
for its one-time code instead of Verilator's default ``-Os``. A generated file
over 8 MB is compiled at ``-O0`` as well (``dv/scripts/large_files.mk``).
Verilator puts the main process of ``tb_ak_pdc``, one coroutine, alone in such a
file, and ``-O1`` took about 11 processor minutes on it against 1 minute at
``-O0``, while ``e2e_wrap`` ran in the same time with the same output. The 43
tests of ``tb_ak_pdc`` that do not bind every checker share one build, which
makes only the memory words public for the backdoor (``dv/e2e/ak_e2e_backdoor.vlt``)
instead of every signal. Each build prints its wall and processor time, and
``ccache`` shares compiled objects between builds where it is installed. The
mutant runner builds the first mutant of each model before the others, so the
later mutants of that model compile only the files that their change touches.

The largest model is ``tb_ak_pdc``. Its generated C++ holds the testbench's
main process as one coroutine of about 142,000 lines in a single file, which
one compiler job must take alone, so that file sets the build's wall time on
any number of cores. The figures below were taken with ``ccache`` off and two
compiler jobs, on the shared machine at a load average of 11 to 26 on 8 cores,
so the wall times are long against the processor times.

=========================================================== ======== ======= ===========
Build of ``tb_ak_pdc``                                      Wall (s) CPU (s) Peak memory
=========================================================== ======== ======= ===========
Plain, ``-Os``, every signal public (backdoor build before) 2,749    2,977   1.5 GB
Line and cover-point coverage, ``-O1``, memory words public 1,899    1,221   1.5 GB
The same with every checker of ``dv/sva`` bound             2,532    1,268   not taken
=========================================================== ======== ======= ===========

The last row is the build of ``top_mixed_sva`` and ``e2e_load_sva`` (``make
build-model-top_mixed_sva``), taken at a load average of 18 to 33, with a new
``ccache`` folder that held only the Verilator run-time objects, and before the
coroutine file was moved to ``-O0``. A run with the arguments of ``e2e_wrap``
on that build took 70 s of processor time, 38 s of them in the simulation and
the rest in the reference model and the checks.

The same model built with coverage, ``-Os`` and every signal public took
5,600 s of wall time in the full coverage run of the merged tree. The shared
build also runs faster: ``e2e_wrap`` took 31 s of processor time in it against
65 s in the plain build with every signal public.

Known misses
------------

A cover point that no test of the CI set hits is listed in
``dv/coverage/known_misses.txt`` as its name, a tab and the reason. The report
shows it as a known miss with that reason, and it does not fail the check. A
listed point that is hit is named in the report so that its line can be
removed, and a line that names no cover point of the data fails. Any other
unhit cover point fails the check.

How lines and branches are counted
----------------------------------

Only the files under ``rtl/`` are counted. The testbenches, checkers and models
are built with line coverage off (``dv/coverage/ak_coverage.vlt``), which also
keeps their cost out of the runs. Verilator's line coverage places one point
on each statement block of a process and one on each arm of an ``if``, of a
``case`` and of a conditional operator, and each point names the source lines
it spans. The figures are taken from these points:

* A line counts when a point spans it, and it is hit when any point that spans
  it is hit in any instance. Continuous assignments without a conditional
  operator carry no point, so they are in neither figure.
* A branch is one arm: the taken and the not-taken side of every ``if`` (an
  ``if`` without ``else`` has a point for its empty side), every ``case`` item
  including a written ``default``, and both sides of every ``?:``. Statement
  blocks are not branches. An arm is hit when it is hit in any instance or
  parameter set.
* Toggle and expression coverage are not collected.

The summary of ``verilator_coverage`` and the branch records of the LCOV file
are not used for the figures. The summary splits the points by the page they
are filed under rather than by their kind, so an ``if`` arm counts as a line
in one place and as a branch in another, and Verilator 5.052 writes branch
records only for lines that carry more than one point and totals their hits
as 0.

The target is 90 % of lines and 90 % of branches in every unit and in total.
``make coverage`` fails below it, when a file of ``rtl/`` is built by no test,
when an exclusion no longer matches a line with a point, when a cover point is
never hit and is not a known miss, and when a cover module has no point at all
(its bind target is in no build).

Exclusions
----------

Every exclusion is a line of ``dv/coverage/exclusions.txt``, written as
``file | line text | reason``. It leaves out every point on a line of that file
that contains the text, so edits elsewhere in the file do not move it. The
reason must say why the code cannot run in the block or at the sizes it is
built with (unreachable by design, a parameter value the block does not use, a
debug path). Code that the tests do not reach is never excluded; it needs a
test.

Cover points
------------

The cover points of the tables above are written as cover properties and
covergroups in bind files of their own, beside the unit checkers:

============================ ================ ===========================================================
File                         Bound to         Cover points
============================ ================ ===========================================================
``dv/sva/ak_cover_pdc.sv``   ``ak_pdc``       beats on each of the eight zones, an event during zone
                                              reads, busy raised and lowered, strobe periods of 8 and 64,
                                              an idle merger, ticks with an incomplete mask and with a
                                              disabled link, discards and masked pixels on every link in
                                              one cycle, late hits, a full store during a zone read with
                                              a chain coming back, expired and quarantined chains, a cut
                                              zone walk, corrected and uncorrectable words of the store,
                                              translator, mask, descriptor table and free-list links, the
                                              swap, a descriptor read at a close, the hit-map swap, reset
                                              during events, zone walks and frames, an APB write with its
                                              setup phase in the cycle after the release edge and one in
                                              the sweep, the first link words at edge 4,090 after the
                                              release edge, a resync during an event and the
                                              ``RESYNC_DONE`` interrupt
``dv/sva/ak_cover_pdc.sv``   ``ak_csr``       counter clear alone, at a close and at an event, error-log
                                              clear
``dv/sva/ak_cover_pdc.sv``   ``ak_csr_apb``   shadow translator write refused with PSLVERR during a
                                              pending swap
``dv/sva/ak_cover_pdc.sv``   ``ak_mon_hmap``  table read of the idle hit-map buffer
``dv/sva/ak_cover_front.sv`` ``ak_lrx_frame`` lock offsets 0, 1, 17 and 31, CRC token, second bad frame
                                              in a row, alignment lost in a gap, relock at a new offset
``dv/sva/ak_cover_front.sv`` ``ak_prs``       every word kind in each format, tokens, each malformed
                                              case, context skip, adopted marker, range after a lost
                                              frame, flagged slip
``dv/sva/ak_cover_front.sv`` ``ak_clu``       clusters of one to four rows, groups with each of the 15
                                              hit masks, a cluster cut by the frame end
``dv/sva/ak_cover_mrg.sv``   ``ak_mrg``       equal-age heads under round robin, 84 clusters or more in a
                                              block of 100 cycles
``dv/sva/ak_cover_l1.sv``    ``ak_l1``        accept ages 0 to 4, live at age ``L``, expired at
                                              ``L + 1``, an accept in the expiry stage, an accept whose
                                              extended crossing lies before the wrap of the counter to 0,
                                              an accept during a resync, a full queue, busy with room, a
                                              live accept at the head of an idle reader waiting for its
                                              crossing to close
``dv/sva/ak_cover_l1.sv``    ``ak_l1_queue``  one descriptor copied into two queued accepts
``dv/sva/ak_cover_store.sv`` ``ak_wr_cache``  31 open crossings, early close, close at the latest tick,
                                              oldest open crossing before the counter wrap and the
                                              newest after it
``dv/sva/ak_cover_store.sv`` ``ak_wr_free``   a retired list passed over by a pop and by a splice in its
                                              turn, a full store with every list retired
``dv/sva/ak_cover_store.sv`` ``ak_scrub``     write-back, corrected and uncorrectable words, a write
                                              between the scrub read and its write-back
============================ ================ ===========================================================

A cover point counts the hits of every instance it is bound to, in every test,
the unit tests included. The cover properties of the unit checkers are listed
in the report too and must be hit as well.

Netlist checks
==============

The netlist checks run the synthesized ``ak_pdc`` with the macro models of
``dv/models``. The reset and upset checks run in Icarus with the ASAP7 cell
models of the flow, because only a four-state simulator shows an output left
unknown. The reference-model run uses Verilator, because Icarus takes about
three seconds a cycle on the block. Verilator did not finish the block with the
cell models, so ``dv/netlist/ak_netlist_gates.tcl`` first writes a gate-level
form of the netlist, in which yosys replaces every cell by the gates of its
liberty function and keeps the units and the macros. That model trusts the
liberty functions of the RVT cells, which the Icarus checks do not use. The
macro models of the platform cannot be used, because their write ORs the new
word into the old one. The checks are not part of CI. You run them after
``make synth`` with ``make netlist``, or on another netlist with
``make netlist NETLIST=<path>``. A missing netlist, simulator, liberty file or
model fails every check, and the run ends with ``netlist: N passed, N failed``.
``NETLIST_CHECKS`` names the checks to run (for example
``NETLIST_CHECKS=netlist_model``), and every other check is counted as failed.
The Icarus model, whose build peaks at about 6.8 GB, is built only when an
Icarus check is named.
The gate mapping, the verilation and the C++ build run alone and one after the
other, each printing its time and peak memory, and the three simulations then
run two at a time. On the block the gate mapping takes about 3 minutes with a
peak of 6,289 MB, the verilation about 9 minutes with 8,352 MB and the C++
build about 3 minutes with ``JOBS=4``, so you need about 10 GB free. A build is reused
while the netlist, testbench, liberty files, models, options and tool versions
are the same.

================== ========= =====================================================================
Check              Simulator What it checks
================== ========= =====================================================================
``netlist_model``  Verilator ``dv/netlist/ak_netlist_stim.py`` writes input vectors: reset for 10
                             cycles from unknown state, the sweep, and then 300 crossings at P = 12
                             with one frame per link and crossing, each link at a random bit
                             offset. Links 0 to 3 carry up to two hits a frame and the others send
                             empty frames, and every fifth crossing is accepted. The testbench
                             applies the vectors, logs what it drove and every beat of the zone
                             and readout streams in the formats of the top-level testbench, and
                             checks that the control outputs are known from the third cycle of
                             reset. It reads ``ID`` right after the release edge,
                             ``STATUS.READY``, ``WINDOW`` and ``LATENCY`` after the sweep and
                             ``ACCEPTS`` at the end. The transaction model then runs on the logged
                             stimulus, and the comparison of the top-level tests, with the
                             end-marker latency bound, must find no mismatch. The translator
                             tables keep their reset values, so every hit goes to zone 1.
                             Verilator is a two-state simulator, so the run starts from random
                             state (``+verilator+rand+reset+2``), and its unknown-value checks
                             cannot fail. ``netlist_xreset`` covers them.
                             ``NETLIST_CROSSINGS`` sets another number of crossings. The run
                             takes about 30 seconds on the block.
``netlist_xreset`` Icarus    Every flip-flop and macro word starts unknown. Reset is asserted for 8
                             cycles and released, and at every falling edge from the first one in
                             reset to the end of the run ``ak_pready_o``, ``ak_pslverr_o``,
                             ``ak_busy_o``, ``ak_irq_o``, ``ak_zone_tvalid_o`` and
                             ``ak_ro_tvalid_o`` must be 0 or 1. In reset, at the two edges of the
                             synchronizer and after the release edge they must hold the values of
                             the reset table in the interface reference. The run reads ID in the
                             first cycle after the release edge, sends strobes, accepts and link
                             words, and ends 300 cycles after the release edge, inside the sweep
                             (``NETLIST_CYCLES`` sets another length).
``netlist_tmr``    Icarus    The output of one flip-flop of one copy of a triplicated register is
                             forced to its inverse, the flip-flop being found by instance name in
                             the netlist. With ``IRQ_ENABLE.TMR`` upset in one copy, ``IRQ_ENABLE``
                             must read and take writes correctly and ``ak_irq_o`` stay low, while
                             ``IRQ_STATUS.TMR`` and ``TMR_ERRORS`` record the mismatch. With a
                             ``LATENCY`` bit upset in one copy, ``LATENCY`` must read 12 and a
                             ``WINDOW`` write of 10 must pass its range check. The same bit forced
                             in two copies must then raise ``ak_irq_o``, change ``LATENCY`` and
                             refuse that write, which shows that the forced flip-flops drive the
                             voter.
================== ========= =====================================================================

``make netlist-csr`` runs ``netlist_xreset`` and ``netlist_tmr`` on a netlist of
``ak_csr`` alone (``make synth SYNTH_TOP=ak_csr``), in which the unit's own
control outputs (strobe, ready, swap and resync requests, table requests) must
also be known. It takes a few minutes, so you can use it to try the checks
before a synthesis of the block.
