=============
Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second reading of the plan added cases R13 to
R16. The pipelined mask lookup and the interleaved hit map changed the
architecture, and one reviewer with only the requirements and the changed
sections worked cases through both plans before their RTL was written (R17 to
R21). Three later changes (shadow-copy writes beside the translator's lookups,
free pages taken in turn over the lists, and pops ahead of record writes while
the page buffer is low) were reviewed after their RTL had been written, by a
reviewer with only the requirements and the changed sections (R22 to R29).
Those cases are not yet answered in the interface reference, and the fix column
says what the design does today, from a reading of its RTL. Every earlier case
held for the plan, and the plan and the interface reference were changed as
stated, except where the fix column says otherwise. The last column names the tests and runs
that cover the case, and says where a covering test still fails.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A frame for crossing n ends after strobe n+1, so with a short window every crossing closed before its on-time hits arrived.
     - high
     - Early close when every enabled link is complete through n, latest close at tick n+W+1, and a stated transport delay.
     - ``wr_window1``, ``wr_latest``, ``e2e_w1``, ``e2e_load``, ``e2e_w30``.
   * - R2
     - The page link is known only after a page's first read, so short tail pages stalled the walk and end markers missed the latency target.
     - high
     - Descriptors carry the page before the tail, and a zone FIFO takes an end marker and a record in one cycle.
     - ``store_zrd_walk``, ``store_zrd_rate``, the latency checks of ``e2e_load`` and ``e2e_p8``.
   * - R3
     - A table swap at the next tick split one crossing's clusters between two tables.
     - medium
     - The swap names a first crossing S, each cluster picks its copy by its own crossing, and writes to the old copy wait until S-1 has closed.
     - ``mid_xlt_swap``, ``top_table_swap``.
   * - R4
     - An accept at age L-1 was still being enqueued when its crossing expired, so its event carried another crossing's records.
     - high
     - Liveness is decided in the expiry engine's stage with a bypass, and expiry is at age L+1.
     - ``l1_boundary``, ``l1_reuse``, ``top_expiry``, ``top_expiry_short``, Murphi model ``ak_pages``.
   * - R5
     - A frame-end token updated a link's pointer while its last cluster was still in the merger, so that cluster was late and unflagged.
     - medium
     - Tokens pass through the selection pipeline in link order, and pointers change where ticks are inserted.
     - ``mrg_fe_strobe`` and the checker ``ak_mrg_sva``.
   * - R6
     - An event header took its flags from the descriptor, so an uncorrectable record found later went out unflagged.
     - high
     - Event records carry their own ECC flags, and the trailer's flags are authoritative.
     - ``l1_ecc``, ``top_upsets``, ``e2e_upsets``.
   * - R7
     - A double-bit upset in a free-list link made a pop hand a live page to a second crossing.
     - high
     - No ownership move follows an uncorrectable link or descriptor. The list or chain is retired and reclaimed at resync.
     - ``wr_upset``, ``store_zrd_badlink``, ``l1_ecc``, ``top_upsets`` (quarantined descriptor), Murphi model ``ak_pages`` with one upset.
   * - R8
     - During resync the expiry engine spliced chains onto rebuilt lists and later handed one page to two crossings.
     - high
     - The expiry engine and queue frees are frozen from the drain on, and every crossing pointer restarts with the counter.
     - ``wr_resync``, ``l1_resync``, Murphi model ``ak_pages`` with one resync, ``e2e_resync``, ``top_resync_event``.
   * - R9
     - The descriptor's fields came to 76 bits.
     - medium
     - The descriptor keeps two crossing bits and one incomplete flag, and the mask goes to the error log.
     - Descriptor layout in ``ak_pdc_defs.vh``, checked by lint.
   * - R10
     - Pages in the writer's free-page buffer were in no list, chain or readout, so the ownership property failed after the sweep.
     - medium
     - The buffer is the head of the free list.
     - The ownership checker of every ``wr_*`` test, Murphi model ``ak_pages``.
   * - R11
     - A table write in the first cycle after reset was overwritten by the initialization sweep.
     - medium
     - Table accesses wait while the sweep runs.
     - ``mid_xlt_sweep``, ``front_mon_mask``, ``csr_sweep``, ``top_table_first``, ``e2e_reset``.
   * - R12
     - The budgets used 9 clusters per crossing where the target load gives 10.1.
     - medium
     - Budgets and the throughput run use 10.1 clusters per crossing.
     - ``e2e_load``, ``e2e_p8``.
   * - R13
     - One lost frame left its link's completion pointer behind for good, so every later crossing was flagged incomplete.
     - high
     - A range token moves the pointer to the end of its range, and pointers are reloaded at link enable and resync.
     - ``mrg_range``, ``front_prs``, ``chain_crc``, ``e2e_recovery``.
   * - R14
     - A lasting time-stamp slip was flagged once and then stored every hit one crossing late with no flag.
     - high
     - The parser keeps an expected crossing per link and flags the reported and expected crossings of every frame until the link is adopted again.
     - ``front_prs``, ``chain_ts_slip``.
   * - R15
     - The older of two accepts for one crossing met a reused descriptor entry and got an empty event.
     - high
     - The expiry engine copies the descriptor into every matching queue entry that holds no copy yet, and the newest one frees the chain.
     - ``l1_reuse``, ``top_two_accepts``, Murphi model ``ak_pages``.
   * - R16
     - Synthesis merges the three copies of a triplicated register, so one upset changes a configuration bit for good.
     - high
     - The copies carry keep attributes, and a synthesis check counts their flip-flops.
     - ``make tmr-keep-check`` and ``common_tmr``. No netlist upset test yet.
   * - R17
     - A scrub read of a mask word, then an APB table write of the same word, then the scrub write-back put the old word back with valid check bits.
     - medium
     - The write-back is dropped when the table writes the address between the scrub read and the write-back grant, as in the store.
     - Checker rule in ``ak_mon_mask_sva``, ``front_mon_mask`` with the table write at each offset from 1 to 7 cycles after the scrub read.
   * - R18
     - A corrected mask word on a hit that the mask removes flags no crossing, because no cluster carries the flag.
     - low
     - Not fixed. The read is counted and logged. A flag-only token would change the ports of the clusterizer and the merger. Listed as a known issue.
     - None.
   * - R19
     - The property that a lookup is granted within 32 cycles contradicted the initialization sweep, which grants no lookup for 4,096 cycles.
     - low
     - The property runs once the sweep is done, and the load tests start traffic after it.
     - ``ak_mon_mask_sva``, ``front_clu_load``, ``front_clu_load_p8``.
   * - R20
     - With a hit-map period of one crossing at period 8 and one bank overrun, the updates of a finished period never drained before the next swap, so a table read of the idle buffer held PREADY low for good.
     - medium
     - ``MON_PERIOD`` refuses 1, the drain of a finished period is bounded (15 cycles with the six-word queues), and a checker rule holds the bound.
     - ``csr_hmap_drops`` (200 table reads at period 2 with one bank overrun, each wait bounded), ``a_idle_drains``.
   * - R21
     - A cluster of crossing 999 that leaves the merger after the swap at strobe 1,000 lands in the next period, so a map built by crossing number disagrees at every swap.
     - low
     - The interface reference states that a period holds the clusters that pass the merger output between two swaps.
     - ``csr_hmap_swap``, the hit-map comparison of ``e2e_load``.
   * - R22
     - A shadow write made after ``CTRL.SWAP`` is held with PREADY low until crossing S - 1 closes. With S far ahead, a stopped strobe or a resync that needs APB, the bus hangs and only a reset recovers.
     - high
     - A write of table 0 while a swap is pending is refused with PSLVERR and no wait state, and the translator answers a shadow write in that state at once without making it (Table swap).
     - ``mid_xlt_pending`` (S 2,000 crossings ahead, strobe stopped, then a resync hold and a counter restart), ``mid_xlt_swap``, ``csr_swap``, the checker rule ``a_no_crossing_wait``.
   * - R23
     - A pop granted ahead of record writes could overtake the splice onto a list's last page and read its old link, so a page in use would be handed out twice.
     - high
     - Held for the design. The free-list manager keeps one access per bank in flight and issues no pop of a list head whose bank has its request pending, so the pop waits for the splice's grant. The reference's words on a pop meeting a splice still need that rule.
     - ``wr_turns``, ``wr_full``, the page-owner checker of the store harness.
   * - R24
     - A scrub write-back of a translator word could land after an APB write to that word and undo it.
     - high
     - Held for the design. The scrubber drops a write-back when its word was written after the scrub read (Scrubber section), and the translator passes its writes to both copies' scrubbers.
     - ``mid_xlt_scrub`` runs shadow writes beside the scrubbers. The exact race is reached at the top level only in the mask (``top_scrub``).
   * - R25
     - A cluster of a crossing below S that arrives after the swap is done has no specified copy.
     - medium
     - Every cluster looked up after the swap is done uses the new active copy. Such a cluster is late at the writer, which closes crossings in order, so the copy shows only in its ECC result (Table swap).
     - ``mid_xlt_swap`` sends clusters of the eight crossings below ``S`` after the swap is done.
   * - R26
     - A table read costs the merger one cycle, and nothing bounds the read rate, so a continuous readback of both copies at the target load leaves the merger 0.80 cluster per cycle. The translator scrubbers get no cycle while lookups run back to back.
     - medium
     - A read takes a cycle from the merger at most once in 16 cycles and otherwise waits for a cycle without a lookup, so it starts within 18 cycles of its request and any read rate leaves the merger 15 of 16 cycles (Table access). The scrubbers still get no cycle while lookups run back to back.
     - ``mid_xlt_shadow`` (64 spaced and 256 back-to-back reads beside a full stream, cycles lost at most one in 16), the checker rules ``a_read_gap`` and ``a_read_waits``. No top-level run reads the table at the target load.
   * - R27
     - The take rule can be read two ways when a list's oldest page is in a bank whose queue is full or that a reader holds.
     - medium
     - Open in the reference. The design takes from the first list after the last one that has a usable page, the one popped first within that list.
     - ``wr_turns`` checks the design's reading.
   * - R28
     - After the sweep every list head is in bank 0, so taking the lists in turn puts four consecutive pages, 16 records, into one bank until the buffer refills from later pages. The text also does not say that pops in flight return before the rebuild after a resync.
     - medium
     - Open for the bank spread. The design waits for every pop and splice in flight before it rebuilds the lists.
     - The target-load runs meet their latency bounds with this order. No test measures the bank spread of record writes.
   * - R29
     - Several requesters can be starved on one bank at once, and only one takes the next grant, so the others wait past ``STARVE_LIMIT``. A checker written from the words on the boosted pop would fire when a starved requester takes the grant.
     - medium
     - Open in the reference. Among starved requesters the design grants the one refused longest.
     - ``store_sto_arb`` and the store checker bound the waits that the unit tests provoke. No test places five starved requesters on one bank.
