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
The interface reference answers R22, R25, R26, R27, R28 and R29. The other cases
of that review are not yet answered there, and their fix column says what the
design does today, from a reading of its RTL. The pipelined descriptor table
port and the page pick one cycle ahead were reviewed from their changed
sections before their RTL was written (R30 to R36). The repairs of the resync
sequence, the writer lag and ``WINDOW`` writes in the merger and writer, the
mask port and the expiry engine's age were reviewed after their RTL had been
written, by a reviewer with only the plan and the changes (R37 to R41). The timing
changes of the trigger unit's reader, the writer's free-list counts and
descriptor table, the hit map, the translator, the store and the merger were
reviewed against the RTL before them, with small equivalence checks of old
against new logic, and one fault was found (R42). Every earlier case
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
     - Held for the design. The free-list manager keeps one access per bank in flight and issues no pop of a list head whose bank has its request pending, so the pop waits for the splice's grant. The interface reference (Free lists) now states that rule.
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
     - The interface reference (Free lists) now gives the rule. Only the page popped first of each list is a candidate. It qualifies when its bank's record queue had at least two free entries and no reader held the bank, and the reader condition is dropped when no candidate qualifies. A list whose candidate lacks room is passed over with its second page.
     - ``wr_pick_full`` (a zone reader holds a bank until its queue fills), ``wr_pick_read`` (reads on sets of banks, all four at times), and the testbench's prediction of the pick register in every cycle of every ``wr_*`` test.
   * - R28
     - After the sweep every list head is in bank 0, so taking the lists in turn puts four consecutive pages, 16 records, into one bank until the buffer refills from later pages. The text also does not say that pops in flight return before the rebuild after a resync.
     - medium
     - The sweep and every rebuild build list j from the banks j, j + 1, j + 2 and j + 3 within each index, so the four heads lie in four banks and consecutive pages of a list in different banks. The rebuild waits for every pop and splice in flight, as step 7 of the Resync section states.
     - ``wr_spread`` checks that the first four pages taken lie in four banks and that no bank gets more than 8 of the first 16 records, after the sweep and after a resync.
   * - R29
     - Several requesters can be starved on one bank at once, and only one takes the next grant, so the others wait past ``STARVE_LIMIT``. A checker written from the words on the boosted pop would fire when a starved requester takes the grant.
     - medium
     - The interface reference (Bank arbitration) now gives the order and the bound. Starved requests of a bank are granted one per cycle in the order in which their refusals began, ties in priority order. At most three are starved at once, and the i-th of them is refused at most ``STARVE_LIMIT + i - 1`` cycles in a row, so every request is granted within ``STARVE_LIMIT + 3`` cycles. The words on the boosted pop name the record write and the starved trigger-unit request that can take the bank first. Readout latency and Expiry give the bounds that hold while several requests are starved in one bank. The RTL already met the bound and is unchanged.
     - ``store_sto_starve`` puts the four ports and the scrubber on one bank at limits 1, 3, 16 and 255. The zone reader holds the bank while the other three start waiting at nine patterns of offsets, then every port runs at full load. The testbench checks every grant of a starved request against its place and the order, requires three starved at once and fails on four, and requires a scrub read once the ports let go. The store checker asserts the same rules (``a_starved_order``, ``a_starved_bound``, ``a_wait_bound``) in every test that binds it, and fires on an arbiter that grants starved requests in priority order. Five starved requesters cannot occur, because the scrubber is never starved.
   * - R30
     - Two takes in consecutive cycles. The pick for cycle t + 1 is made in cycle t from state that does not yet show the take of cycle t, so the same page is picked again and heads two chains.
     - high
     - The interface reference (Free lists) states that a take is applied to the pick made in the same cycle, so the taken page leaves the candidates and the turn moves past its list. The writer makes two picks from registered state, one with and one without the current pick taken, and the take selects between them.
     - ``wr_take_burst`` (runs of 2, 3 and 4 consecutive takes), in which, as in every ``wr_*`` test, the testbench checks that each taken page was popped since its last take and that the pick register holds the predicted page.
   * - R31
     - An expiry mark of crossing n-1024 is read, the close of n writes the entry in the next cycle, and the mark's write-back then writes the old descriptor, marked expired, over crossing n's.
     - high
     - Each access acts at its grant in grant order. A close that writes an entry after a modifying read's grant drops that read's write-back, and a mark or late flag modifies only a word that names its crossing (interface reference, Descriptors).
     - ``wr_desc_close_rmw`` closes the entry 1, 2 and 3 cycles after a mark or late-flag read (the third is held off the write-back slot) and compares the table with its model. The other ``wr_desc_*`` tests check the same rule in random traffic.
   * - R32
     - A burst of closes holds the port, so a read waits past ``AK_DT_WAIT_MAX``, and the bound left out the forced scrub read and three write-backs in a row.
     - medium
     - The writer makes no close for a write-back's port cycle, nor, while a read waits, in the cycle after a close or a write-back. An exhaustive search of the grant rules, with the forced scrub read and the write-backs in flight, bounds the wait at 12 cycles, so ``AK_DT_WAIT_MAX`` stays 12. Because that rule let modifying reads every other cycle hold closes back without end, the writer stops holding a close back for waiting reads after 6 cycles in a row without close room, which bounds the hold at 7 cycles (``AK_DT_CLOSE_HOLD_MAX``) and leaves the read bounds unchanged.
     - ``dv/wr/desc_port_bound.py`` searches the grant and close rules exhaustively from every state reachable after a sweep (12 cycles for a turn read, 3 port cycles for a forced scrub read, 7 for a close hold), and ``make check`` runs it as ``wr-desc-port-bound`` against the include file. ``wr_desc_close_starve`` drives late flags of two crossings in every cycle beside closes and checks every hold against 7 (28 before the change). ``wr_desc_full`` and ``wr_desc_burst`` run every requester in every cycle with the scrub interval at 0, the second with bursts of 1 to 10 closes, and assert every wait against ``AK_DT_WAIT_MAX`` in the testbench and in the table checker.
   * - R33
     - One close after three write-backs delays a forced scrub read to 20 cycles after its interval, past the 16 + 3 of the scrub bound.
     - low
     - The forced scrub read is placed above the turns in the grant order, and the close rule of R32 keeps a close out of the cycle after a write-back, so the forced read waits at most 3 port cycles.
     - ``wr_desc_scrub_starve`` and ``wr_desc_burst`` starve the scrubber with modifying reads and closes. The testbench and the table checker assert the gap between scrub reads against the interval + 19, and ``e2e_p8`` checks the pass time.
   * - R34
     - A resync in the middle of a read-modify-write lets the write-back restore a valid descriptor after the table has been invalidated, and late flags from before the resync reach the table after it.
     - medium
     - The rebuild drops every write-back in flight and the late flags and expiry marks that wait for the table, the rebuild cycle grants no read, and the writer writes no descriptor during the 1,024-cycle sweep. It closes the crossings ticked then as resync crossings, which write none. The late-flag set was already emptied at the rebuild.
     - ``wr_desc_rebuild`` starts rebuilds while marks and late flags are in flight and checks that no write-back follows them. ``wr_resync`` and ``e2e_resync`` run resyncs in the writer and at the top level.
   * - R35
     - An expiry mark waits for its turn while an event read of the same crossing, from an accept that arrives after the expiry, is granted first and walks a freed chain.
     - high
     - No change to the table. An accept that arrives after the expiry engine has passed its crossing is not live and gets an empty event without a table read (interface reference, Accepts), and the mark is requested only after the engine has passed the crossing. The Descriptors section now says so.
     - ``wr_desc_mark_race`` checks that reads of an entry in every cycle around its mark return the word of their place in grant order. ``top_expiry`` and ``top_desc_table`` cover accepts around expiry at the top level.
   * - R36
     - The pick text needs two free queue entries, but its summary passes over only a candidate whose queue is full, so a model written from the summary takes a candidate with one free entry.
     - low
     - The summary now says that a candidate whose queue has fewer than two free entries is passed over.
     - ``wr_pick_full`` counts takes that passed over a candidate whose queue had exactly one free entry.
   * - R37
     - At a restart the merger output is stalled with old ticks 101 to 104 waiting, and a cluster of new crossing 0 is compared with the old tick number, so it leaves in the beat of old tick 103 and reaches the writer before tick 0, where it is late and crossing 0 closes without it and without the late flag.
     - high
     - A new-run cluster waits until every old tick has left the merger.
     - ``mrg_restart_stall`` fails without the repair (``a_no_cluster_before_tick``).
   * - R38
     - Old ticks 4094, 4095, 0 and 1 are still on their way at a restart, the writer takes old tick 0 as the restart and old tick 1 as a new-run crossing, and the real tick 0 finds entry 0 open and holds the stream for good. With old tick 0 alone late, the real tick 0 is taken as the repeated tick of a ``WINDOW`` write.
     - high
     - The merger marks tick 0 of a restart with a restart flag, which the translator and centroid carry beside the tick, and the writer starts the new run at the flagged tick.
     - ``wr_resync_wrap`` and ``wr_resync_wrap_one`` fail without the repair (crossing 4096 never closes).
   * - R39
     - A close made in the cycle before the restart pulse reaches the trigger unit after its closed pointer has restarted, so an accept for an open crossing of the new run is read at once and answered by an empty event.
     - high
     - A close at the restart pulse is not reported to the trigger unit.
     - ``wr_resync_edge`` fails without the repair (crossing 71 reported closed after the pulse).
   * - R40
     - ``WINDOW`` is lowered and raised again within one strobe period, and the writer's close by age uses the live register, so three crossings close early, flagged incomplete, and their records that arrive in the next periods are late.
     - medium
     - The close by age uses the window in force at the last tick that the writer took, so a write applies from the next tick (interface reference, Window and close).
     - ``wr_window_blip`` fails without the repair. ``top_window_lower`` and ``top_window_lower_sva`` lower the window eight times in traffic.
   * - R41
     - A restart with the merger's count of waiting ticks full wraps the count to zero, so tick 0 is never sent and the writer closes the new run's crossings as resync crossings.
     - medium
     - The count is 48 bits, as wide as the lag count, and does not fill within the block's range (interface reference, Writer lag), so tick 0 follows every old tick.
     - ``mrg_long_stall`` holds 65,600 ticks and ``top_lag_stall_long`` a lag of 65,600 crossings. No test restarts behind a full count, which lies outside the range.
   * - R42
     - A list retires at an uncorrectable pop return and its pages are held one cycle before the free and retired counts, so a splice or a rebuild in the next cycle hides them from ``STORE_USED``, and ``STORE_PEAK`` reads up to a chain's pages low.
     - medium
     - ``STORE_USED`` and ``RETIRED`` add the held pages back from their registers, so they count the list from the cycle after the return.
     - ``wr_upset`` fails without the repair (``RETIRED`` not counting the list in the cycle after the return), and ``wr_upset_traffic`` checks the same. The peak after a splice in that cycle is covered by reasoning and the review's bounded check only.
