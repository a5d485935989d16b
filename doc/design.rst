===================
Ackee-PDC unit plan
===================

This document fixes the connections between the units of Ackee-PDC, so that
each unit can be built and tested on its own and then wired by name in
``ak_pdc``. The behaviour at the block's ports is specified in the interface
reference. Record layouts and field positions are the localparams of
``rtl/include/ak_pdc_defs.vh``.

Conventions
===========

Every unit runs on ``ak_clk`` and ``ak_rst_n`` (the synchronized reset from
``ak_rst_sync`` in the top). A stream between units is a valid and ready pair
and a payload named after the producing unit. A beat moves when both are high,
and once valid is high the payload holds until it moves. Status and event
outputs are one-cycle pulses without backpressure. Vectors of per-link or
per-bank signals are packed, element ``i`` in bits ``[i*W +: W]``.

Pipeline registers carry a stage suffix (``_s1``, ``_s2`` and so on, counted
from the unit's input). Each unit has its assertions in a checker module
``ak_<unit>_sva`` in ``dv/sva``, attached with ``bind``.

Data path
=========

================ ========================== ===================================================
From, to         Signals                    Payload
================ ========================== ===================================================
ak_lrx, ak_prs   ``ak_rx_valid``,           ``ak_rx_word[32:0]``: ``{token, word}``. Committed body
                 ``ak_rx_ready``            words and markers, and error tokens with the causes
                                            of the receiver in ``word[3:0]``. ``ak_rx_cn[11:0]``:
                                            the crossing in which the word was written
ak_prs, ak_clu   inside ``ak_link``         pixel hits and tokens
ak_clu, ak_mrg   ``ak_lb_valid[16]``,       ``ak_lb_data[16x60]``: link beats (``AK_LBEAT_*``)
                 ``ak_lb_ready[16]``
ak_mrg, ak_xlt   ``ak_mrg_valid``,          ``ak_mrg_clu_valid``, ``ak_mrg_clu[57:0]``,
                 ``ak_mrg_ready``           ``ak_mrg_tick_valid``, ``ak_mrg_tick_cn[11:0]``,
                                            ``ak_mrg_tick_mask[15:0]``, ``ak_mrg_prog_valid``,
                                            ``ak_mrg_prog_cn[11:0]``, ``ak_mrg_tok_valid``,
                                            ``ak_mrg_tok[43:0]``
ak_xlt, ak_com   ``ak_xlt_valid``,          the merger's side bands renamed ``ak_xlt_*``,
                 ``ak_xlt_ready``           ``ak_xlt_clu_valid``, ``ak_xlt_clu[57:0]`` (ECC flags
                                            ORed in), ``ak_xlt_entry[63:0]`` (corrected entry)
ak_com, ak_wr    ``ak_com_valid``,          the side bands renamed ``ak_com_*``,
                 ``ak_com_ready``           ``ak_com_hit_valid``, ``ak_com_hit[69:0]``
ak_wr, ak_zrd    ``ak_desc_valid``,         ``ak_desc[63:0]``, ``ak_desc_cn[11:0]``,
                 ``ak_desc_ready``          ``ak_desc_resync`` (closed by a resync): closed
                                            crossings in close order
================ ========================== ===================================================

A beat between the merger and the writer may carry a cluster and any of the
three side bands at once, except that a beat with a tick or a repeated tick
carries no token. Within a beat the cluster comes first, then the token, then
the progress, then the tick.

A tick's mask is formed by the merger for the crossing that its window names
when it forms the tick, and the writer cuts the crossing that its own window
names when it takes the tick. After every write of ``WINDOW`` the merger
therefore sends its last tick once more, with a mask formed under the new
window. The writer takes a tick of its current crossing as such a repeat and
opens nothing for it.
It counts the writes whose repeat has not yet arrived, and until then it also
flags a crossing cut at its tick incomplete while the progress has not reached
that crossing, because a tick formed before the write carries the mask of an
older crossing. A crossing that a lowered window passes before its own tick has
cut it gets no mask, and it is flagged incomplete when it is cut unless the
progress has reached it. The writer closes a crossing by age against the window
it held at the last tick it took, so a write closes nothing before the next
tick, and a write that is undone before that tick closes nothing at all.

The merger counts the ticks that wait for a beat in 48 bits, as far as the
writer lag is counted, so every strobe within the range of the writer lag gets
its own tick in order. The ticks of the running crossing range are counted
apart as well, and that count is the age of the last tick sent. Whether a
count is zero or one, and whether the age is 2,048 or more, is held in
registers beside the counts, loaded from their next values, so no compare of a
count lies in the beat selection.

Each link keeps the distance of its completion pointer behind the last tick
sent, signed, in 49 bits. Every tick sent adds one to it. A frame end or range
token taken, a link enable and a restart load a new distance, formed from the
crossing's 12-bit age and the age of the last tick sent, whose high part is
one of two values shared by every link. A distance of 32 or more is held,
because only the next take can lower it. Ahead of the last tick the distance
is exact however many ticks wait, as it is after a zone stall in which the
links kept sending empty frames. The tick mask compares the five low bits of
the distance with the window, beside a sign flag and a flag for 32 or more, so
it is exact however long the ticks wait.

The loads of the distance and the pointer start from registers, to meet the
clock at the reduced layout size. Each link queue registers the 12-bit age of
its head's crossing against the crossing that the merger registers in the
same edge, chosen by the pop like the head itself, so the age is exact in the
cycle the head is seen. A link enable reaches the pointers only through two
registers (``enable_q`` and ``enable_s2``). The pointer is reloaded in the
cycle after the enable rises, to ``cn_q`` less one, which is the crossing
before the one current at the enable. In that cycle the link counts in neither
the incomplete mask nor the progress, because its distance is still the old
one. A disable takes the link out of both one cycle after the port falls.

A link head is dropped when its registered age reaches 1,984 crossings
(parameter ``HEAD_AGE_MAX``), and so is a cluster held in the grant register, which goes first because it is
ahead of its link's head. At most one cluster is
dropped per cycle, and ``ak_mrg_drop`` feeds ``LATE_HITS`` through a summed
counter input of the control unit. Every item in the merger is therefore less
than half the crossing range old, and its 12-bit age is exact. A cluster rides
ahead of a waiting tick when its age is at least the age of the last tick
sent, since the waiting tick is one crossing newer. A tick whose age is 2,048
or more is older than every item.

The translator judges a cluster against ``S`` by this limit. A cluster enters
the merger's output slice at most 1,985 crossings old by ``ak_cn``, and the
slice holds the offered beat and one beat behind it, which enters within a
strobe of the start of the wait. The translator keeps the judgement made at
the start of each wait for both beats, however long the wait lasts. A
``HEAD_AGE_MAX`` above 2,015 or a deeper output slice makes that judgement
inexact.

Each link keeps the newest crossing that it has dropped and holds frame ends
and range tokens at its head until the last tick sent is at least 31 crossings
(``AK_WINDOW_MAX + 1``) newer. That tick closes the dropped crossing under any
window, so a ``WINDOW`` write while a frame end waits cannot release it before
the writer has cut the crossing. If the dropped crossing turns 2,048 crossings
old first, which takes a link that sends nothing for 64 crossings, its 12-bit
age no longer compares, and the link waits until the last tick sent is at most
2,017 crossings old. That is never earlier than the exact release and can be
later.

An error or range token goes out once the tick of its last crossing has gone
out, judged by the crossing's 12-bit age against the age of the last tick
sent. The progress is the last tick sent less the largest distance over the
enabled links, each limited to 31. It is never newer than the last tick sent
and never older than the crossing 31 behind it, which every window has closed,
so the writer's 12-bit compares of the progress with its open crossings hold
however long a link is held, and a link held that far back holds the progress
at that crossing. Progress does not wait for a repeated tick.

A token is requested only in a beat that takes no tick and no repeated tick.
A token that was wanted in a tick beat sets ``token_turn_q``, which holds ticks
and repeated ticks in the next beat and lets the token go. After a zone stall
the waiting ticks would otherwise leave in every beat and hold every token for
the whole drain. A tick therefore waits at most one beat for each tick ahead of
it, and a token at most one beat for a repeated tick.

Link front end
--------------

Each link has its own front end, ``ak_link`` (parameter ``LINK``), which
contains the receiver ``ak_lrx``, the parser ``ak_prs`` and the clusterizer
``ak_clu`` of that link and collects the link's counter events. ``ak_pdc``
places sixteen of them in the generate loop ``u_front``, so the units of link
``i`` are ``u_front[i].u_link.u_lrx``, ``u_prs`` and ``u_clu``. The streams
between the three units stay inside ``ak_link``. Besides ``ak_clk``,
``ak_rst_n``, ``ak_cn``, ``ak_resync_hold`` and ``ak_resync_restart`` from the
shared inputs, its ports are:

========================= ====== =============================================
Signal                    Width  Meaning
========================= ====== =============================================
``ak_link_data``          32     link word, from ``ak_link_data_i``
``ak_link_valid``         1      from ``ak_link_valid_i``
``ak_cfg_enable``         1      the link's bit of ``LINK_ENABLE``
``ak_cfg_format``         1      the link's bit of ``LINK_FORMAT``
``ak_cfg_group``          1      the link's bit of ``HIT_MODE``
``ak_ready``              1      ``ak_link_open`` of ``ak_pdc``, links open
``ak_mask_*``                    the link's mask port of ``ak_mon``
``ak_lb_*``                      the link's beats to ``ak_mrg``
``ak_rx_fill``            7      frame FIFO fill, to ``ak_mrg``
``ak_rx_locked``          1      receiver locked
``ak_link_evt``           8      per-link counter events, in register order
``ak_discard_evt``        1      to ``SWEEP_DISCARDS``
``ak_masked_evt``         3      to ``MASKED_HITS``
``ak_log_valid``          1      the receiver's error-log entry is valid
``ak_log``                38     the receiver's error-log entry
``ak_link_idle``          1      receiver, parser and clusterizer all idle
========================= ====== =============================================

The parser sends the clusterizer a frame end for every good marker. When adopt
mode rejects the marker, the frame end carries ``AK_PITEM_QUIET_BIT``. It
closes the open cluster like any frame end, but the clusterizer sends nothing
for it, so no progress and no flag reach the merger.

Each clusterizer reads the noisy-pixel mask through its own lookup port of
``ak_mon``. A request is a one-cycle pulse that uses up one of the
clusterizer's ``AK_MASK_CREDITS`` (4) credits, and ``ak_mon_mask`` queues it
in a port queue of the same depth, so a queue never refuses a request. Every
signal of the port is driven from registers, and ``ak_mon_mask`` takes
``ak_mask_req`` and ``ak_mask_addr`` into a register of each port before any
decode, so no path passes through either unit in one cycle and the bank
arbiters see no port delay.

========================= ====== =============================================
Signal                    Width  Meaning
========================= ====== =============================================
``ak_mask_req``           1      one read, sent while a credit is left
``ak_mask_addr``          13     ``{device[1:0], device[5:2], column,
                                 row[7:6]}``, bank first, with the request
``ak_mask_gnt``           1      one credit back, in the cycle after the bank
                                 took the read
``ak_mask_rvalid``        1      the answer, ``AK_MASK_ANSWER_DELAY`` (1)
                                 cycle after its credit
``ak_mask_rdata``         64     corrected mask word
``ak_mask_corr``          1      corrected error in the word
``ak_mask_unc``           1      uncorrectable error in the word
``ak_mask_flush``         1      a bank write in this cycle, shared by all
                                 ports. The clusterizers drop the word they
                                 reuse.
========================= ====== =============================================

Each bank takes one read per cycle from the heads of the port queues, round
robin, after the table port. A registered request that finds its port queue
empty is offered to its bank in the cycle after it was sent, and is queued only
when the bank does not take it. The bank drives its RAM in the cycle of the
grant, straight from the port registers, the port queues and its own table and
scrub registers, and registers the access only beside the RAM output, so the
port register costs a read no cycle. A read on a free bank is therefore
answered three cycles after its request, and its credit is back in use three
cycles after it was spent, so four credits keep one read per cycle going on
one port (``front_mon_mask`` sends 64 reads from one port in 64 cycles). A
clusterizer then takes one item per cycle while its reads wait at most one
cycle for their banks.

A table write flushes the clusterizer tags in the cycle after its RAM write,
which is the cycle of its ack. A read sent after that cycle reaches its bank
later still, so it returns the new word, as ``front_mon_mask`` checks for every
lookup. ``make front-port-paths`` lists every path from an input to an output
port of ``ak_prs``, ``ak_clu``, ``ak_link`` and ``ak_mon`` and fails on one
through the mask port.

Shared inputs
=============

``ak_csr`` drives these to every unit that needs them. Configuration is the
voted output of the triplicated registers.

========================= ====== ====================================================
Signal                    Width  Meaning
========================= ====== ====================================================
``ak_strobe``             1      crossing strobe, registered from the port
``ak_cn``                 12     current crossing, changes in the cycle after a strobe
``ak_ready``              1      initialization sweep done
``ak_cfg_link_enable``    16     ``LINK_ENABLE``
``ak_cfg_link_format``    16     ``LINK_FORMAT``
``ak_cfg_hit_mode``       16     ``HIT_MODE``
``ak_cfg_window``         5      ``WINDOW``
``ak_cfg_latency``        10     ``LATENCY``
``ak_cfg_starve``         8      ``STARVE_LIMIT``
``ak_cfg_scrub_enable``   1      ``SCRUB.ENABLE``
``ak_cfg_scrub_interval`` 16     ``SCRUB.INTERVAL``
``ak_resync_hold``        1      from the resync write to the restart: stop committing
                                 link frames
``ak_resync_close``       1      from step 3 to the restart: close open crossings, and
                                 answer accepts with resync events
``ak_resync_finish``      1      from step 4 to the restart, to the zone reader only
``ak_resync_rebuild``     1      step 7, held until ``ak_rebuild_done``
``ak_resync_restart``     1      one-cycle pulse at the restart strobe
========================= ====== ====================================================

A resync written in the cycle of ``ak_resync_restart``, one edge after the
marked strobe, goes straight from step 8 to the drain. ``ak_resync_hold`` then
stays high across the restart, and ``ak_resync_close``, ``ak_resync_finish``
and ``ak_resync_rebuild`` fall at the restart as usual. Every unit acts on the
restart pulse itself and never on a fall of the hold.

The crossing counter and the resync sequencer's state are triplicated
registers in ``ak_csr``. So that no voter drives the logic of more than one
unit, ``ak_pdc`` gives each consumer group its own register copy of ``ak_cn``
and of the resync levels it uses. The groups are each link front end, the
monitor, the merger, the translator, the centroid, the writer, the store, the
zone reader and the trigger unit. A copy loads the value that the voted
register loads (``ak_cn_next``, ``ak_resync_hold_next``,
``ak_resync_close_next``, ``ak_resync_finish_next`` and
``ak_resync_rebuild_next`` from ``ak_csr``), so
it changes in the same cycle as the voted value and every unit sees the timing
of the table above. An upset copy is corrected at the next clock edge. The
copies carry the ``keep`` attribute, so that synthesis does not merge them.
``ak_csr`` itself, for its registers and the error log, reads the voted
values.

Units answer the resync levels with ``ak_front_idle``, ``ak_wr_idle``,
``ak_zrd_idle``, ``ak_l1_idle`` and ``ak_rebuild_done``, each raised only once the
unit has seen its level and holds none of the work that the step drains. Work
that the strobes go on making during a resync is not counted, because at a
strobe period of 8 cycles some of it is always in flight and the step would
never end. The sequencer in ``ak_csr``
takes these inputs no earlier than the fourth cycle after it changes a level
(``AK_RESYNC_SETTLE``), so up to three register stages may lie between a level
and the idle input, those in ``ak_pdc`` included. It does not wait a fixed
quiet time.
Within the front end, clusterizer ``i`` raises ``ak_clu_idle[i]`` under
``ak_resync_hold`` once its queues, its outstanding mask reads, its open
cluster and its output register are empty.
``ak_lrx_idle`` and ``ak_prs_idle`` answer ``ak_resync_hold`` in the same way,
and ``ak_link`` ANDs the three into ``ak_link_idle``. ``ak_front_idle`` is
formed in ``ak_pdc`` from the sixteen ``ak_link_idle`` bits, ``ak_mrg_idle``,
``ak_xlt_idle`` and ``ak_com_idle``.
``ak_l1`` counts the events it owes and has not started, keeps that count as
it stood when the resync began, and counts the kept value down as events
start. The kept count follows the live one while the trigger unit is not in a
resync, and the restart pulse takes the unit out of the resync for one cycle,
so a resync that starts with the restart takes its own count as well.
``ak_l1_idle`` waits for the kept count to reach zero besides the event in
progress, the free port, the table read and the expiry engine,
so accepts that arrive during the resync never hold the rebuild.
``ak_wr`` raises ``ak_rebuild_done`` only when the free lists have been
rebuilt, the descriptor sweep has ended and every crossing ticked so far has
closed, and holds it until the restart. A resync close that writes no
descriptor needs only room in the close FIFO, so the writer keeps closing the
newly ticked crossings during the sweep.
The sweep starts in the first cycle of ``ak_resync_rebuild`` and the rebuild
as soon as no list access is in flight, so the two run side by side, and each
runs once per resync however long the level is held. The restart can therefore
follow the first marked strobe after ``STATUS.RESYNC_WAIT_MARK`` is set.
The translator and the centroid report ``ak_xlt_idle`` and ``ak_com_idle``.
Each is high in every cycle that follows a cycle of ``ak_resync_hold`` and in
which the unit holds no accepted beat that carries a cluster or a token. A
beat that carries only a tick or progress is not counted. The merger sends a
tick at every strobe, and a progress beat as well while no enabled link moves,
and a tick spends about 11 cycles in the two units. The writer takes both
after ``ak_resync_close`` as well.
The zone reader counts the crossings it has taken and not yet finished, keeps
that count as it stood when ``ak_resync_finish`` rose, and counts the kept
value down as crossings finish. ``ak_zrd_idle`` is high in every
cycle in which ``ak_resync_close`` is high and was high in the cycle before,
``ak_resync_finish`` was high in the cycle before and the kept count is zero.
The writer is idle when step 4 begins, so the count covers every crossing
closed up to step 3. The empty crossings that the writer closes at every tick
from then on are not waited for, and they read no page, so the rebuild can
run beside them. Their end markers still reach every zone output in crossing
order.
Once ``ak_resync_close`` has fallen, the zone reader reports no finish of a
crossing closed by a resync on ``ak_zrd_done_valid`` and
``ak_zrd_badlink_valid``, although its end markers are still sent. Such a
crossing was ticked before the restart, and the restart has already reset the
finished pointer of ``ak_l1``.

Ticks of the old crossing range may still be on their way at the restart. The
merger sends the ticks still waiting in its counter ahead of tick 0, with no
mask, and holds every cluster behind them, because each cluster it meets then
belongs to the new run. Tick 0 carries a restart flag (``ak_mrg_tick_restart``),
which the translator and the centroid pass on beside the tick, since an old
tick of crossing 0 can come ahead of it. The writer closes the crossings of the
old ticks as resync crossings (``ak_desc_resync`` set) and starts its own
crossings again at the flagged tick. These late closes, and a close registered
in the cycle of the restart pulse, are not reported on ``ak_wr_closed_valid``,
because the trigger unit's closed pointer has already restarted.

The merger forms its progress from the pointers' distances in two register
stages, so the stages show a reloaded pointer two cycles after the reload. In those two cycles after the restart, a link enable or a reset the
merger sends no progress. Otherwise an old pointer of crossing 0 would pass
for an advance on the progress of 4,095 that the restart sets, and the writer
would close the new crossing 0 before any link had sent its frame.

Memories and their ports
========================

Each memory is owned by one unit, which also runs its sweep and its scrub
(``ak_scrub`` from ``rtl/common``), so no memory is reached over a long path.
APB table accesses reach the owner through a table port of this form:

========================= ====== =============================================
Signal                    Width  Meaning
========================= ====== =============================================
``ak_tbl_req``            1      request, held until ``ak_tbl_ack``
``ak_tbl_we``             1      write
``ak_tbl_sel``            3      table number
``ak_tbl_idx``            24     index
``ak_tbl_wdata``          64     write data
``ak_tbl_ack``            1      one-cycle done
``ak_tbl_rdata``          64     corrected read data, valid with the ack
``ak_tbl_corr``           1      corrected error in the read
``ak_tbl_unc``            1      uncorrectable error in the read
========================= ====== =============================================

Macros
------

RAMs are instantiated through two wrappers in ``rtl/common``, which keep a
behavioural array for simulation and map to the ASAP7 macros when
``AK_ASAP7`` is defined (as ``make synth`` does). ``ak_ram_sp`` (one port)
uses ``fakeram7_2048x39`` or ``fakeram7_256x256`` tiles for arrays of more
than 4,096 bits. ``ak_ram_tp`` (one write port and one read port, read data
registered and held until the next read) uses ``fakeregfile_64x64`` tiles when
their bits are at least half used. The macro's output is valid only in the
cycle after a read, so ``ak_ram_tp_regfile`` holds it in a register. A read of
the word written in the same cycle is undefined in the macro, and users must
never make one. The simulation models of the macros are in ``dv/models``,
because the platform's own models have the wrong write behaviour or pins.

The frame FIFO of each receiver is a 64-word ``ak_ram_tp`` of 45 bits (the
33-bit word and the crossing of its write), so it takes one
``fakeregfile_64x64``. Its pointers, counts and output timing are unchanged,
so the receiver still writes one word per cycle with commit and rollback and
the parser still reads one word per cycle.

The hit map's update queues stay in flip-flops, because every entry is
compared and merged in the cycle of an update. Their entries hold one quarter
of a word (64 rows, plus the three rows that a cluster can reach beyond it)
instead of the whole 256-bit word. At the target load a queue held at most
four of its six entries in ``csr_hmap_rate``, and that run merged only 15 of
its 162,804 updates with whole-word entries and 2 with quarter entries. The
depth of six is kept, and the run still drops no update.

No input of the hit map reaches a RAM or an update queue in one cycle. The
buffers swap at the strobe, but a bank clears the new active buffer, and drops
what it still holds for it, in the cycle after the swap. No update of the new
period can reach a bank before then, because every cluster is registered on its
way in. A table 3 read takes its bank, word and chunk into registers when it is
accepted, so the read costs no extra cycle.

Unit synthesis (``make synth SYNTH_TOP=<unit>``) gave these cell counts:

=========== ============================== =================== ===================
Unit        Change                         Before              After
=========== ============================== =================== ===================
``ak_lrx``  frame FIFO in the macro        14,411 cells        2,487 cells, 1 macro
            (33-bit entries)
``ak_link`` frame FIFO in the macro        24,125 cells        12,458 cells,
            (45-bit entries), parser                           1 macro
``ak_mon``  quarter-word queue entries     179,872 cells,      112,392 cells,
            in the hit map                 24 macros           24 macros
``u_hmap``  the hit map alone              164,775 cells,      97,542 cells,
                                           16 macros           16 macros
=========== ============================== =================== ===================

Sixteen links and the hit map therefore save about 254,000 cells of the block,
and add sixteen macros. ``make synth`` of the whole block counts 596,240 cells
and 62 macros, against 848,890 cells and 46 macros before these changes.

-----------

``ak_sto`` has four requester ports, ``zrd``, ``wrq`` (the writer's record
queues), ``fl`` (the free-list manager and sweep) and ``l1``, in that priority,
and its own scrubber below them. The writer lets a pop go ahead of its own
record writes by holding back the ``wrq`` request of that bank (interface
reference, Bank arbitration), so the store's order stays fixed. Each port has,
per bank ``b``:

========================= ====== =============================================
Signal                    Width  Meaning
========================= ====== =============================================
``ak_<p>_req[b]``         1      request, held until granted
``ak_<p>_we[b]``          1      write
``ak_<p>_addr[b]``        12     word address ``{page index, slot}``
``ak_<p>_wdata[b]``       64     record
``ak_<p>_gnt[b]``         1      granted this cycle
``ak_<p>_rvalid[b]``      1      read data, exactly 3 cycles after the grant
``ak_<p>_rdata[b]``       64     corrected record
``ak_<p>_corr[b]``        1      corrected error
``ak_<p>_unc[b]``         1      uncorrectable error
========================= ====== =============================================

The bank RAM instances are ``u_bank[b].u_ram`` (``ak_ram_sp``), whose array
``mem`` the testbench may upset. The store registers each granted access and
applies it to the RAM in the next cycle, so a write granted in cycle ``t`` is
in ``mem`` after the rising edge that ends cycle ``t + 1``, and a read granted
in cycle ``t`` sees ``mem`` as it is at that edge. ``ak_sto`` reports the bank
each port is granted, so the writer can steer allocation away from busy banks.

Writer, zone reader and trigger unit
------------------------------------

========================= ====== ==================== ===============================================
Signal                    Width  From, to             Meaning
========================= ====== ==================== ===============================================
``ak_zrd_bank``           4      ak_zrd, ak_wr        banks the zone reader is reading
``ak_zrd_done_valid``     1      ak_zrd, ak_l1        crossing finished on every zone FIFO
``ak_zrd_done_cn``        12     ak_zrd, ak_l1
``ak_zrd_badlink_valid``  1      ak_zrd, ak_l1        the walk of this crossing met an
                                                      uncorrectable link
``ak_l1_bank``            4      ak_l1, ak_wr         banks the trigger unit is reading
``ak_wr_cn``              12     ak_wr, ak_l1, ak_xlt the writer's current crossing
``ak_wr_closed_valid``    1      ak_wr, ak_l1, ak_xlt a crossing closed
``ak_wr_closed_cn``       12     ak_wr, ak_l1, ak_xlt
``ak_l1_dt_*``                   ak_l1, ak_wr         descriptor-table read port, table-port form
``ak_l1_free_valid``      1      ak_l1, ak_wr         splice this chain (held until ready)
``ak_l1_free_ready``      1      ak_wr, ak_l1
``ak_l1_free_head``       12     ak_l1, ak_wr
``ak_l1_free_tail``       12     ak_l1, ak_wr
``ak_l1_free_quarantine`` 1      ak_l1, ak_wr         retire the chain instead of splicing it
``ak_l1_free_expire``     1      ak_l1, ak_wr         also mark the descriptor of ``ak_l1_free_cn``
                                                      expired
``ak_l1_free_cn``         12     ak_l1, ak_wr
``ak_l1_free_count``      14     ak_l1, ak_wr         records in the chain, 0 to mark the descriptor only,
                                                      or with quarantine set, a chain whose descriptor was
                                                      uncorrectable (head and tail 0)
``ak_l1_expiry_cn``       12     ak_l1, ak_wr         next crossing of the expiry engine, which gates
                                                      the close of that crossing plus 1,024
``ak_l1_expiry_frozen``   1      ak_l1, ak_wr         the expiry engine is frozen by a resync
``ak_l1_lag_limit``       1      ak_l1, ak_xlt        the writer lag is at its limit or above
========================= ====== ==================== ===============================================

Inside the writer, the free-list manager chooses the next page one cycle
ahead and holds it in a pick register (interface reference, Free lists). The
choice reads registered state only: the page buffer, a flag per record queue
that at least two entries are free (``ak_room`` of ``ak_wr_queue``) and the
banks that the readers held in the previous cycle (``busy_q``). Two choices
are made in every cycle, one as if the current pick were taken and one as if
it were not, and the take selects between them.

A pop that returns an uncorrectable link retires its list. The list keeps its
count less the page that the return moves into the buffer, and a chain spliced
onto that list in the cycle of the return is retired with it.
``ak_store_used``, ``ak_store_retired`` and ``ak_store_peak`` are registers,
and they count the list from the cycle after the return. Because the return
comes from the store late in the cycle, the next values of both counts and of
the peak are formed for each of the sixteen sets of lists that may retire, from
registers and the chain, and the return only selects one set. The peak register
takes the new count whenever the count rises above it, so it never reads below
the count.

The writer keeps the last progress it has taken and closes an open crossing
early once that progress has reached it, comparing the two in 12 bits. The
merger sends progress only when it advances, so the writer's copy can stay
unchanged for any number of crossings while its 12-bit age wraps. Once the copy
is 32 or more crossings behind the writer's current crossing it reaches no open
crossing, because the pointer cache holds none that old, and the writer marks
it stale (``prog_stale_q``) until the next progress, a reset or the resync
restart. A stale copy closes nothing early, and it counts as behind every
crossing cut at its tick while a ``WINDOW`` write waits for its repeated tick.
The age steps by one per tick and reaches 32 long before it can wrap. A copy
whose 12-bit age is 2,048 or more counts as ahead of the current crossing. The
compare is therefore exact for every progress that arrives fewer than 2,048
crossings behind or ahead of the writer's current crossing.

The trigger unit reads the writer lag from ``ak_cn`` and ``ak_wr_cn``, which
arrive late in the cycle, and the expiry engine reads its age from ``ak_cn``.
Both are taken from the 12-bit difference of the crossing numbers, and a step
between all ones and zero counts a wrap, so the lag is counted in 48 bits and
the engine's age in 49 bits without saturating. The late wrap step only loads
two step registers and a flag that the wrap count is not zero. The wide count
follows the step registers one cycle later, and the flag is updated from
compares of the registered count, so no wide count or compare lies on a path
from the crossing inputs. At the first cycle of a resync and in the cycle
after a restart the unit drops the wrap count, and the lag starts again from
the two crossing numbers.

An uncorrectable link found by the trigger unit's walk is always in the chain
of the queue head, and the head holds a copy of the chain exactly when the
expiry engine has passed its crossing. The report therefore goes to the engine
only while the head holds no copy. Otherwise it goes to the entry whose copy has
the head's tail page, which is the entry that frees the chain. Neither choice
rests on the distance between crossing numbers, so a readout stall of any
length cannot send the report to another crossing.

The descriptor table applies every access to its RAM in the cycle of its
grant, with no register in front of the macro, so a read returns 3 cycles
after its grant and its write-back takes the port 3 cycles after it, as the
interface reference (Descriptors) states. The write word is selected by
registers alone. It is the word of a write-back, a close or a sweep when one
of them holds the port, and the trigger unit's word otherwise, which is
written only when its write is granted. Neither the arbiter nor the scrub compare therefore
reaches the encoder or the macro's write data. The compare of
``SCRUB.INTERVAL`` drives only the last gates of the address, the enable and
the write enable, where it picks the scrubber's address over a turn.

Events to the control unit
==========================

Counters and the error log live in ``ak_csr``. Units send one-cycle pulses,
one per counter, and error-log entries as ``ak_<unit>_log_valid`` with
``ak_<unit>_log[37:0]`` = ``{detail[15:0], source[4:0], cause[4:0],
crossing[11:0]}``. There is no backpressure. ``ak_csr`` keeps a two-entry
queue per source and counts the entries it has to drop. Each link receiver
has its own log port (``ak_lrx_log``, source = link number). The queue of the
writer's port (``LOG_WR_PORT``, behind the links, the mask, the hit map and
the translator) is taken whenever it holds an entry, and the other queues in
turn in the remaining cycles, so the writer's queue never holds more than one
entry and never drops.

A read of a SECDED memory is counted and logged once, by the unit that made
it, because that unit knows the crossing. The store reports only its
scrubber's results, and the zone reader, the free-list manager and the trigger
unit report the store reads they make. The descriptor table reports the reads
of late flags, expired marks, APB and its scrubber. The trigger unit reports
its own descriptor reads, which the table leaves out of its report.

Inside the writer, the close, the descriptor table, tokens of closed crossings
and the free-list manager share one log port, which ``ak_wr_log`` drives from a
16-entry queue. The close, the table and the tokens cannot be held, so each
entry of theirs enters the queue in the cycle it is raised, in that order
within a cycle, and the queue sends its oldest entry in every cycle. A token is
never held back, because that would stall the cluster stream.

The free-list manager keeps one pending entry per list and one for a retired
chain, and holds each until the queue takes it, which happens only while the
queue holds at most two entries. A list does not pop, and no chain is retired,
while the entry before it waits, so the ECC results of several lists in one
cycle are all logged. An entry that finds the queue full is dropped, and
``ak_wr_log_drop[1:0]`` carries the number dropped in a cycle. ``ak_csr`` adds
it to ``ERRLOG_STATUS.LOST`` like the drops of its own queues, under the same
saturation and clear.

The trigger unit holds one entry for each of its descriptor results,
quarantines and lost accepts, and sends the walk's ECC results ahead of them.
An accept that gets no event raises ``ak_l1_cnt_lost`` and an entry of cause
10. A further lost accept that finds that entry still waiting is dropped and
raises ``ak_l1_log_drop``, which ``ak_csr`` counts in ``LOST`` beside the
writer's drops.

Where several sources feed one counter, each keeps its own input to
``ak_csr``, which adds them in a two-stage adder tree:

======================= ================================= =====================
Input                   Sources                           Counter
======================= ================================= =====================
``ak_ecc_corr_evt[13]`` translator, writer (one per free   ``ECC_CORRECTED``
                        list and one for the descriptor
                        table), store, zone reader,
                        trigger unit, mask banks
``ak_ecc_unc_evt[13]``  as above                          ``ECC_UNCORRECTABLE``
``ak_discard_evt[16]``  link receivers                    ``SWEEP_DISCARDS``
``ak_masked_evt[16x3]`` clusterizers, pixels per beat     ``MASKED_HITS``
``ak_late_evt``         merger, clusters dropped at the   ``LATE_HITS``
                        age limit, beside the writer's
                        late hits
======================= ================================= =====================

Layout
======

The block is too large for one layout on the available machines, so ``make
pnr`` lays it out unit by unit (``PNR_UNITS`` in ``rtl/synth.mk``), each unit
from its own file list with the one configuration of ``syn/config.mk`` and the
one SDC of ``syn/constraints.sdc``. ``syn/pnr_units.sh`` sets the core
utilization and placement density of each unit.

A path between two units is split in half. Every unit port gives the logic
outside half the period at most (input and output delay, maximum, 1,111 ps),
less half the skew allowed between the trees of two units (50 ps of 100 ps).
The inside shares of the two units on a path then add up to one period less
that skew. Because the port delays and the unit's registers share ``ak_clk``,
the skew is added to every maximum port delay and subtracted from every
minimum one, so the minimum delays are -50 ps. Each side then holds its own
part of a path and counts on nothing from the far side. The block's own ports
keep a budget of 20 % of the period at most and 5 % at least, also in the
layout of the unit that they reach (the link inputs of ``ak_link``, the zone
ports of ``ak_zrd``, the trigger and readout ports of ``ak_l1``, and the ``_i``
and ``_o`` ports of ``ak_csr``).

Some paths pass from an input port of a unit straight to one of its output
ports in the same cycle, and the half-period rule would leave the unit nothing
for them. Their ports are named in groups per unit in ``syn/constraints.sdc``
and split the period by thirds (one unit passed through) or quarters (two).
Every port of a group gives the logic outside the share below, and the shares
along each assembled path add up to one period at most. The top-level logic
between units (the AND of the idle flags into ``ak_front_idle`` and the
concatenation of the log ports) gets no share of its own.

=============================== ============================================= ========================================
Path                            Assembled path                                Share outside each unit port
=============================== ============================================= ========================================
Store request and grant         requester register, ``ak_sto`` ``ak_*_req``   ``ak_sto`` requests and grants 1/3, the
                                to the bank arbiter and ``ak_*_gnt``,         requesters' ``ak_fl_req``, ``ak_wrq_req``,
                                requester register                            ``ak_l1_req``, ``ak_zrd_req`` and their
                                                                              grants 2/3
Table read                      ``ak_csr`` ``ak_tbl_sel``, the table mux of   ``ak_tbl_sel``, ``ak_tbl_ack``,
                                ``ak_mon``, ``ak_xlt`` or ``ak_wr``, its      ``ak_tbl_rdata``, ``ak_tbl_corr`` and
                                ``ak_tbl_rdata``, ``ak_tbl_ack``,             ``ak_tbl_unc`` 1/3 in the three units and
                                ``ak_tbl_corr``, ``ak_tbl_unc``, read-data    2/3 in ``ak_csr``
                                register of ``ak_csr``
L1 free list                    ``ak_l1`` free-list registers,                ``ak_l1_free_*`` 1/3 in ``ak_wr`` and 2/3
                                ``ak_l1_free_*`` through ``ak_wr`` to         in ``ak_l1``
                                ``ak_l1_free_ready``, ``ak_l1`` register
Expiry freeze                   top-level hold copy, ``ak_l1``                ``ak_resync_hold`` and
                                ``ak_resync_hold`` to                         ``ak_l1_expiry_frozen`` 1/3 in ``ak_l1``,
                                ``ak_l1_expiry_frozen``, ``ak_wr`` register   ``ak_l1_expiry_frozen`` 2/3 in ``ak_wr``
Link log                        top-level crossing-number copy, ``ak_link``   ``ak_cn`` and ``ak_log`` 1/3 in
                                ``ak_cn`` to ``ak_log``, ``ak_csr`` log       ``ak_link``, ``ak_log`` 2/3 in ``ak_csr``
                                register
Front idle                      top-level hold copy, ``ak_link``              ``ak_resync_hold`` 1/4 and
                                ``ak_resync_hold`` to ``ak_link_idle``,       ``ak_link_idle`` 2/4 in ``ak_link``, the
                                ``ak_front_idle``, ``ak_csr`` to              idle inputs of ``ak_csr`` 2/4,
                                ``ak_resync_*_next``, top-level copies        ``ak_resync_hold_next``,
                                                                              ``ak_resync_rebuild_next``,
                                                                              ``ak_resync_close_next`` and
                                                                              ``ak_resync_finish_next`` 1/4
Reader idle                     ``ak_wr`` ``ak_desc_valid`` register or the   ``ak_desc_valid`` 3/4 in ``ak_wr``,
                                top-level close copy, ``ak_zrd`` to           ``ak_desc_valid`` and ``ak_resync_close``
                                ``ak_zrd_idle``, ``ak_csr`` to                1/4 and ``ak_zrd_idle`` 2/4 in
                                ``ak_resync_*_next``, top-level copies        ``ak_zrd``, ``ak_csr`` as above
=============================== ============================================= ========================================

The other idle inputs of ``ak_csr`` (``ak_l1_idle``, ``ak_wr_idle``,
``ak_rebuild_done``) come from registers at the half-period rule, so with the
quarter inside ``ak_csr`` and the quarter left to the top-level copy their
path adds up to one period. ``ak_resync_close`` also reaches the
``ak_zrd_badlink_valid`` and ``ak_zrd_done_valid`` outputs of ``ak_zrd``, which
keep half the period, so that path adds up to one period as well. The mask
lookup port (``ak_mask_req``, ``ak_mask_addr``, ``ak_mask_gnt``) has no group.

The rule assumes that the mean insertion delays of any two unit trees, taken at
the unit registers, differ by 100 ps at most. The block's clock tree must
balance the units to that figure. Where two trees differ by more, the shares
of a path between them no longer add up to one period.

Inside ``ak_pdc`` the register on the far side of a unit port hangs off a tree
like the unit's own, so the port delays of a unit count from its own tree.
Until clock-tree synthesis they are taken from the ideal ``ak_clk``. After it
the flow runs ``syn/cts_latency.tcl`` in place of its own repair step. The
script picks the register clock pin whose insertion delay at the slow corner is
nearest the mean of the tree (the reference pin) and writes its name to
``clock_reference`` in the unit's folder. It then reads the port delays back
through ``write_sdc`` and issues each again with ``-reference_pin`` on that pin,
so that a port delay counts from the propagated clock at the reference pin, at
each corner with that corner's own arrival there, and in every later stage with
that stage's parasitics. Last, it repairs setup and hold. The layout report
names the reference pin and its clock arrival at both corners after routing
(``latency_WC``, ``latency_BC``). The pin is chosen from placement-stage wire
estimates, so after routing it is near the mean of the tree but not exactly at
it.

Hold is repaired to 70 ps above zero by default (``HOLD_SLACK_MARGIN`` in
``syn/config.mk``), because routing moved the hold slack of the macro
write-data pins of ``ak_xlt`` by more than 60 ps after the repair.
``syn/pnr_units.sh`` lowers the margin to 20 ps for ``ak_com``, ``ak_csr``,
``ak_l1``, ``ak_link``, ``ak_mrg``, ``ak_sto`` and ``ak_zrd``, and to 30 ps
for ``ak_mon`` and ``ak_wr``, whose routed layouts at 20 ps left -0.8 ps and
-7.3 ps of hold at the fast corner on input paths into a port register and a
macro write-data pin. ``ak_xlt`` repairs to 50 ps, because its table read port
reaches the table macros' address and enable pins in the grant cycle, the
macros' clock arrives 75 to 90 ps after the reference pin at the fast corner,
and detailed routing moved that hold slack by up to 51 ps from the repair. A
margin of 60 ps or more stops the repair at the flow's buffer limit. In ``ak_link``, ``ak_mon``, ``ak_wr``,
``ak_xlt`` and ``ak_zrd`` the 70 ps margin put between 1,925 and 6,875
endpoints below it, and in ``ak_sto``, whose bank access registers drive the
macro pins, the repair left -50.8 ps on a macro address pin after 4,137
buffers. In each the repair stopped at the flow's buffer limit.

The reset synchronizer keeps one copy of its last stage for the registers of
the top level and one for each unit instance, and every copy takes the first
stage on the same edge, so all trees are released on the same clock edge. A
unit's ``ak_rst_n`` is driven by its copy alone, which is placed at the unit's
edge. The port therefore gives the logic outside 10 % of the period at most
(222 ps, the copy's clock-to-output delay and its wire) plus the skew, and
-50 ps at least, and the unit's reset tree gets the rest. Recovery and removal
are timed in the layouts at both corners, and ``syn/pnr_check.py`` fails a
layout with a negative recovery or removal slack or without these figures.
``make synth`` lists them too, at the slow corner, and fails on neither. Before
placement the reset trees are not buffered and the clock is ideal, so removal
there is negative in every unit (-78 to -93 ps) and is judged only in the
layouts. The block's ``ak_rst_n`` is
not timed, because it only reaches the synchronizer.

``make synth`` lists for each unit its worst paths from input ports and to
output ports, and every path from an input port to an output port.

The store is mostly macros, so its floorplan is set apart. A utilization of 55 %
with an aspect ratio of 0.55 gives a die of 434 by 240 um, in which the macro
placer puts the 16 macros in one row and leaves a channel for the logic, and
``PLACE_PINS_ARGS`` keeps the ports off the bottom edge and off the sides beside
the macros. The default pin placement had put most ports under the macro row.

Every layout and every netlist carries a stamp. It is a hash of the unit's
sources and headers from its file lists, ``syn/config.mk``, the SDC, the
unit's settings and parameters and the flow scripts of ``syn/`` that shape the
result (``syn/stamp.sh``). ``make pnr`` starts a unit from a clean folder when
the folder's stamp is not the tree's, and ``syn/pnr_check.py`` fails a layout
report whose stamp is not the tree's. The report also names the commit the
folder was started from and the reference pin of the port delays. ``make synth`` writes the
stamp beside the netlist, and ``make netlist`` fails when it is missing or is
not the stamp of the tree's full-size top.

Units of more than 40,000 cells are laid out at reduced sizes, set by
parameters of the unit top that ``syn/pnr_units.sh`` passes to synthesis
(``VERILOG_TOP_PARAMS``). The defaults of these parameters are the full-size
design. You can check the size of a choice with ``make synth SYNTH_TOP=<unit>
SYNTH_PARAMS="<name> <value> ..."``, which prints the cells per instance.

The cells below were counted by ``make synth SYNTH_TOP=<unit>`` with and
without ``SYNTH_PARAMS``, the reduced sizes at the commit named beside them and
the full sizes on an earlier tree. The reduced ``ak_mrg`` holds one beat in each
link queue and keeps the 31 age levels (``LEVELS``) that its grant compares
across the links. The reduced ``ak_zrd`` keeps 8 of the 16 entries of each zone
FIFO. Its FIFO pointers wrap by powers of two, so there is no size between
this one and the full one.

=========== =============================================== ========= ======= =========
Unit        Parameters                                      Full size Reduced Counted at
=========== =============================================== ========= ======= =========
``ak_csr``  ``LINK_COUNT_W 12 LOG_PORTS 4 LOG_WR_PORT 3``   59,274    32,292  d60afc1
``ak_l1``   ``QUEUE_DEPTH 16``                              43,568    31,967  d60afc1
``ak_mon``  ``HMAP_CHIPS 8``                                112,649   33,374  3405620
``ak_mrg``  ``QUEUE_DEPTH 1``                               45,947    30,274  c688ffe
``ak_wr``   ``ENTRY_W 3``                                   53,675    39,556  0019ca3
``ak_zrd``  ``FIFO_DEPTH 8``                                67,490    21,071  c0fbaa4
=========== =============================================== ========= ======= =========

The hit map of ``ak_mon`` takes one pair of RAMs, with its queue and engine,
for every eight chips that it holds (``HMAP_CHIPS``, 64 by default). The
reduced ``ak_mon`` holds eight chips in one pair (13,044 cells and 2 macros)
and keeps the full noisy-pixel mask (20,164 cells and 8 macros). Clusters of
the other chips leave no update, and table reads of them return zero. The hit
map's unit tests run at this size too (``csr_hmap_chips8_*``).
